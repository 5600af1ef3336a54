// Proof harness of the event log with free events, time and pops.
module alb_evlog_formal
  import alb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [   GTIME_W-1:0] i_gtime,
    input  evt_t [ N_EVT_SRC-1:0] i_evt,
    input  logic                  i_pop_req,
    input  logic                  i_pick,
    input  logic [ EVT_SRC_W-1:0] i_pick_src,
    output logic [ EVT_REC_W-1:0] o_head,
    output logic [   EVT_PTR_W:0] o_count,
    output logic [EVT_DATA_W-1:0] o_drops,
    output logic                  o_sts_ovf
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // READ PROTOCOL
  // An APB access takes a setup and an access cycle, so pop requests are never in consecutive
  // cycles.
  logic pop_req_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pop_req_q <= 1'b0;
    else pop_req_q <= i_pop_req;
  end

  always_comb begin
    if (pop_req_q) assume (!i_pop_req);
  end

  // UNIT
  alb_regs_evlog u_evlog (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_gtime  (i_gtime),
      .i_evt    (i_evt),
      .i_pop_req(i_pop_req),
      .o_head   (o_head),
      .o_count  (o_count),
      .o_drops  (o_drops),
      .o_sts_ovf(o_sts_ovf)
  );

  // CHECKER
  logic [EVT_PTR_W-1:0] track_addr;

  alb_evlog_check u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ts        (i_gtime[TS_W-1:0]),
      .i_epoch     (i_gtime[GTIME_W-1:TS_W]),
      .i_evt       (i_evt),
      .i_pick      (i_pick),
      .i_pick_src  (i_pick_src),
      .pend_r      (u_evlog.pend_r),
      .pend_cnt_r  (u_evlog.pend_cnt_r),
      .drop        (u_evlog.drop),
      .epoch_pend_r(u_evlog.epoch_pend_r),
      .epoch_val_r (u_evlog.epoch_val_r),
      .ovf_cnt_r   (u_evlog.ovf_cnt_r),
      .o_sts_ovf   (u_evlog.o_sts_ovf),
      .do_write    (u_evlog.do_write),
      .take_pend   (u_evlog.take_pend),
      .take_src    (u_evlog.take_src),
      .wrec        (u_evlog.wrec),
      .pop         (u_evlog.pop),
      .o_count     (u_evlog.o_count),
      .o_drops     (u_evlog.o_drops),
      .o_head      (u_evlog.o_head),
      .head_valid_r(u_evlog.head_valid_r),
      .rd_ptr_r    (u_evlog.rd_ptr_r),
      .wr_ptr_r    (u_evlog.wr_ptr_r),
      .i_word_valid(1'b1),
      .i_track_word(u_evlog.u_fifo_ram.g_macro_128x64.u_macro.mem[track_addr]),
      .o_track_addr(track_addr)
  );

endmodule
