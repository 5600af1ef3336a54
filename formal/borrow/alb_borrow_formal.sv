// Proof harness of two borrowing units back to back under a shared, well-formed schedule.
module alb_borrow_formal
  import alb_pkg::*;
#(
    parameter int unsigned LINK_STAGES = 0,
    localparam int unsigned N_INST = 2
) (
    input logic                                   i_clk,
    input logic        [N_INST-1:0]               i_rst_n,
    input logic                                   i_gsync,
    input logic                                   i_xchg,
    input logic                                   i_bnd,
    input logic                                   i_bnd_cap,
    input logic                                   i_restart,
    input borrow_cfg_t [N_INST-1:0]               i_cfg,
    input logic        [N_INST-1:0]               i_cap_en,
    input power_t      [N_INST-1:0]               i_alloc_pend,
    input logic        [N_INST-1:0]               i_alloc_xfer,
    input power_t      [N_INST-1:0]               i_p10,
    input power_t      [N_INST-1:0]               i_p100,
    input logic        [N_INST-1:0][REASON_W-1:0] i_cmd_reason,
    input link_msg_t                              i_link_outer_w,
    input link_msg_t                              i_link_outer_e
);

  localparam int unsigned SPAN_W = 7;
  localparam logic [SPAN_W-1:0] SPAN_END = SPAN_W'(XCHG_SAMPLE);

  // RESET
  // The initial value holds both units in reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (i_rst_n == '0);
  end

  // SCHEDULE
  // span is the checker's count of cycles since i_xchg, 0 outside an exchange. The gaps between
  // exchanges and boundaries, at least 934 cycles on the chip, may be as short as one cycle here.
  logic [SPAN_W-1:0] span;

  assign span = u_pair.u_pair_chk.span_r;

  always_comb begin
    if (i_restart) assume (i_bnd && i_bnd_cap && i_gsync);
    if (i_gsync) assume (i_bnd && i_bnd_cap);
    if (i_bnd_cap) assume (i_bnd);
    if (i_xchg) assume (!i_bnd && span == '0);
    if (span != '0 && span != SPAN_END && i_bnd) assume (i_restart);
    if (span == SPAN_END) assume (i_bnd && i_bnd_cap);
  end

`ifdef BORROW_COVER
  // COVER SCHEDULE
  // One sync and one exchange at fixed cycles, quiet outer links and resets only once the lease
  // has started. The search then stays short enough for the solver.
  localparam int unsigned COUNT_W = 8;
  localparam logic [COUNT_W-1:0] SYNC_AT = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] XCHG_AT = SYNC_AT + 1'b1;
  localparam logic [COUNT_W-1:0] TICK_AT = XCHG_AT + COUNT_W'(XCHG_SAMPLE);

  logic [COUNT_W-1:0] count_r = '0;

  always_ff @(posedge i_clk) begin
    if (count_r != '1) count_r <= count_r + 1'b1;
  end

  always_comb begin
    assume (!i_restart);
    assume (i_gsync == (count_r == SYNC_AT));
    assume (i_xchg == (count_r == XCHG_AT));
    assume (i_bnd == (count_r == SYNC_AT || count_r == TICK_AT));
    assume (!i_link_outer_w.valid && !i_link_outer_e.valid);
    if (count_r != '0 && count_r <= TICK_AT) assume (i_rst_n == '1);
  end
`endif

  // UNITS
  alb_borrow_pair #(
      .LINK_STAGES(LINK_STAGES)
  ) u_pair (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_gsync       (i_gsync),
      .i_xchg        (i_xchg),
      .i_bnd         (i_bnd),
      .i_bnd_cap     (i_bnd_cap),
      .i_restart     (i_restart),
      .i_cfg         (i_cfg),
      .i_cap_en      (i_cap_en),
      .i_alloc_pend  (i_alloc_pend),
      .i_alloc_xfer  (i_alloc_xfer),
      .i_p10         (i_p10),
      .i_p100        (i_p100),
      .i_cmd_reason  (i_cmd_reason),
      .i_link_outer_w(i_link_outer_w),
      .i_link_outer_e(i_link_outer_e),
      .o_link_outer_w(),
      .o_link_outer_e(),
      .o_alloc       (),
      .o_alloc_mbox  (),
      .o_eff         (),
      .o_lease       ()
  );

endmodule
