// Proof harness of two borrowing units back to back, each under its own well-formed schedule.
module alb_borrow_formal
  import alb_pkg::*;
#(
    parameter int unsigned LINK_STAGES = 0,
    localparam int unsigned N_INST = 2
) (
    input logic                                   i_clk,
    input logic        [N_INST-1:0]               i_rst_n,
    input logic                                   i_gsync,
    input logic        [N_INST-1:0]               i_xchg,
    input logic        [N_INST-1:0]               i_bnd,
    input logic        [N_INST-1:0]               i_bnd_cap,
    input logic        [N_INST-1:0]               i_restart,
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
  // span is the checker's count of cycles since each unit's i_xchg, 0 outside an exchange. The
  // gaps between exchanges and boundaries, at least 934 cycles on the chip, may be as short as
  // one cycle here. Each unit keeps to the rules of its own scheduler. The two schedules are
  // tied only while both units have stayed out of reset since a sync that both saw, because
  // from such a sync both schedulers count one grid.
  logic [N_INST-1:0][SPAN_W-1:0] span;
  logic                          common;

  assign span   = u_pair.u_pair_chk.span_r;
  assign common = u_pair.u_pair_chk.common_r;

  always_comb begin
    for (int i = 0; i < N_INST; i++) begin
      if (i_restart[i]) assume (i_bnd[i] && i_bnd_cap[i] && i_gsync);
      if (i_gsync) assume (i_bnd[i] && i_bnd_cap[i]);
      if (i_bnd_cap[i]) assume (i_bnd[i]);
      if (i_xchg[i]) assume (!i_bnd[i] && span[i] == '0);
      if (span[i] != '0 && span[i] != SPAN_END && i_bnd[i]) assume (i_restart[i]);
      if (span[i] == SPAN_END) assume (i_bnd[i] && i_bnd_cap[i]);
    end

    // Period boundaries may differ, cap ticks, exchanges and restarts may not.
    if (common) begin
      assume (i_xchg[0] == i_xchg[1]);
      assume (i_bnd_cap[0] == i_bnd_cap[1]);
`ifndef BORROW_RESTART_APART
      assume (i_restart[0] == i_restart[1]);
`endif
    end
  end

`ifdef BORROW_COVER
  // COVER SCHEDULE
  // One sync and one exchange at fixed cycles, quiet outer links and resets only once the lease
  // has started. The search then stays short enough for the solver. The same schedule serves the
  // search for a restart that reaches one unit only.
  localparam int unsigned COUNT_W = 8;
  localparam logic [COUNT_W-1:0] SYNC_AT = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] XCHG_AT = SYNC_AT + 1'b1;
  localparam logic [COUNT_W-1:0] TICK_AT = XCHG_AT + COUNT_W'(XCHG_SAMPLE);

  logic [COUNT_W-1:0] count_r = '0;

  always_ff @(posedge i_clk) begin
    if (count_r != '1) count_r <= count_r + 1'b1;
  end

  always_comb begin
`ifdef BORROW_RESTART_APART
    // A second sync at the cap tick that restarts A's scheduler and not B's, as a sync off A's
    // period phase and on B's does when the two PERIOD settings differ.
    assume (i_restart == {1'b0, count_r == TICK_AT});
    assume (i_gsync == (count_r == SYNC_AT || count_r == TICK_AT));
`else
    assume (i_restart == '0);
    assume (i_gsync == (count_r == SYNC_AT));
`endif
    assume (i_xchg == {N_INST{count_r == XCHG_AT}});
    assume (i_bnd == {N_INST{count_r == SYNC_AT || count_r == TICK_AT}});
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
