// Proof harness of the droop responder with free codes, thresholds and guard select.
module alb_droop_formal
  import alb_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  margin_codes_t i_margin_code,
    input  droop_cfg_t    i_cfg,
    input  logic          i_vtrans,
    output logic          o_stretch,
    output logic          o_throttle,
    output droop_level_t  o_level,
    output evt_t          o_evt,
    output logic          o_sts_droop
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // UNIT
  alb_droop u_droop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_margin_code(i_margin_code),
      .i_cfg        (i_cfg),
      .i_vtrans     (i_vtrans),
      .o_stretch    (o_stretch),
      .o_throttle   (o_throttle),
      .o_level      (o_level),
      .o_evt        (o_evt),
      .o_sts_droop  (o_sts_droop)
  );

endmodule
