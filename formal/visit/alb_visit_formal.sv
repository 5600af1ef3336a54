// Proof harness of the visit counters at a reduced size with the register side free.
module alb_visit_formal
  import alb_pkg::*;
#(
    parameter int unsigned ENTRIES = 16
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_bnd,
    input logic                        i_period,
    input logic          [GTIME_W-1:0] i_gtime,
    input visit_cfg_t                  i_cfg,
    input policy_idx_t                 i_index,
    input patch_status_t               i_patch_status,
    input logic          [  CRC_W-1:0] i_patch_crc_calc,
    input visit_req_t                  i_req
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // SLOT CHAIN
  // Slot k (1 to 15) is high k cycles after the latest boundary, and slot 16 also in the cycle
  // of a restart at B+16, as the scheduler's own proof shows. A boundary inside the chain of
  // another is a restarting sync, which is always a period boundary, and a cap tick alone is at
  // least a grid step after the latest boundary. The chain runs on through resets of the unit,
  // so that a decision completes inside the reset sweep, which at this size is shorter than
  // the schedule.
  logic [SLOT_CMD:1] chain_r;
  logic              period_r;
  logic [SLOT_CMD:0] slot;
  logic              slot_period;

  always_ff @(posedge i_clk) begin
    if (init_r) begin
      chain_r  <= '0;
      period_r <= 1'b0;
    end else begin
      chain_r <= {chain_r[SLOT_CMD-1:1] & {(SLOT_CMD - 1) {!i_bnd}}, i_bnd};
      if (i_bnd) period_r <= i_period;
    end
  end

  always_comb begin
    slot[0] = i_bnd;
    for (int unsigned k = 1; k < SLOT_CMD; k++) slot[k] = chain_r[k] && !i_bnd;
    slot[SLOT_CMD] = chain_r[SLOT_CMD];
    slot_period = i_bnd ? i_period : period_r;
  end

  always_comb begin
    if (i_bnd && chain_r != '0) assume (i_period);
  end

  // UNIT
  // The register image and the event stay inside, so that the epoch fields that no property
  // reads drop out of the model.
  visit_rsp_t rsp;
  evt_t       evt;
  logic       sts_ecc;

  alb_visit #(
      .ENTRIES(ENTRIES)
  ) u_visit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (slot),
      .i_slot_period   (slot_period),
      .i_gtime         (i_gtime),
      .i_cfg           (i_cfg),
      .i_index         (i_index),
      .i_patch_status  (i_patch_status),
      .i_patch_crc_calc(i_patch_crc_calc),
      .i_req           (i_req),
      .o_rsp           (rsp),
      .o_evt           (evt),
      .o_sts_ecc       (sts_ecc)
  );

  // JUDGE
  alb_visit_check #(
      .ENTRIES(ENTRIES)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot       (slot),
      .i_slot_period(slot_period),
      .i_visit_en   (i_cfg.en),
      .i_swap       (i_req.swap),
      .i_index      (i_index),
      .ram_en       (u_visit.ram_en),
      .ram_we       (u_visit.ram_we),
      .ram_addr     (u_visit.ram_addr),
      .ram_wdata    (u_visit.ram_wdata),
      .ram_rdata    (u_visit.ram_rdata),
      .hit_sweep    (u_visit.hit_sweep),
      .hit_read     (u_visit.hit_read),
      .hit_write    (u_visit.hit_write),
      .hit_fetch    (u_visit.hit_fetch),
      .live_r       (u_visit.live_r),
      .view_r       (u_visit.view_r),
      .phase_r      (u_visit.phase_r),
      .swap_pend_r  (u_visit.swap_pend_r),
      .add_result   (u_visit.add_result),
      .write_count_r(u_visit.write_count_r),
      .counted      ({u_visit.epoch_r[1].counted, u_visit.epoch_r[0].counted}),
      .missed       ({u_visit.epoch_r[1].missed, u_visit.epoch_r[0].missed})
  );

endmodule
