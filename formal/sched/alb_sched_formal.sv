// Proof harness of the scheduler with free sync and free-start inputs.
module alb_sched_formal
  import alb_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_gsync,
    input  logic                i_free_start,
    input  logic [PERIOD_W-1:0] i_period_shadow,
    output logic                o_aligned,
    output logic [PERIOD_W-1:0] o_period_act,
    output logic [  SLOT_CMD:0] o_slot,
    output logic                o_slot_period,
    output logic                o_slot_cap,
    output logic                o_win_start,
    output evt_t                o_evt,
    output logic                o_sts_resync
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // PERIOD RANGE
  always_comb begin
    if (i_gsync)
      assume (i_period_shadow >= PERIOD_W'(PERIOD_MIN) && i_period_shadow <= PERIOD_W'(PERIOD_MAX));
  end

  // UNIT
  alb_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_gsync        (i_gsync),
      .i_free_start   (i_free_start),
      .i_period_shadow(i_period_shadow),
      .o_aligned      (o_aligned),
      .o_period_act   (o_period_act),
      .o_slot         (o_slot),
      .o_slot_period  (o_slot_period),
      .o_slot_cap     (o_slot_cap),
      .o_win_start    (o_win_start),
      .o_evt          (o_evt),
      .o_sts_resync   (o_sts_resync)
  );

endmodule
