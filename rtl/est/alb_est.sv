// Activity power estimator: window power, its EWMAs and boxcar, and the predicted power table.
module alb_est
  import alb_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  event_incs_t   i_event_inc,
    input  logic          i_win_start,
    input  est_cfg_t      i_cfg,
    input  pstate_table_t i_table,
    /* verilator lint_off UNUSEDSIGNAL */  // the target is for the trim unit
    input  trim_seq_t     i_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  trim_vec_t     i_trim_req,
    input  trim_fac_t     i_trim_fac,
    input  ratio_col_t    i_table_ratio,  // ratios of the sequencer's table copy
    input  pstate_t       i_settled,
    input  logic          i_busy,
    input  logic          i_gated,
    input  logic          i_stretch,
    input  logic          i_work_pend,
    input  temp_t         i_temp,
    input  corr_t         i_cap_corr,
    input  pred_table_t   i_tick_pp,      // cap controller's copy of the latest tick
    input  logic          i_tick_valid,
    output power_t        o_p1us,
    output power_t        o_p10,
    output power_t        o_p100,
    output power_t        o_p1ms,
    output util_t         o_util,
    output power_t        o_p100b,
    output power_t        o_ppb,
    output block_err_t    o_block_err,
    output pred_table_t   o_pp,
    output logic          o_pp_valid,
    output logic          o_result
);

  localparam int unsigned OFFSET_W = TEMP_W - unsigned'($clog2(N_LEAK_SEG));
  localparam int unsigned BLOCK_SUM_W = POWER_W + 4;  // ten windows of 2^20-1
  localparam int unsigned BLOCK_DIFF_W = BLOCK_SUM_W + 1;

  logic                                         window_end;
  logic                                         list_busy;
  logic        [     N_EVENT-1:0][ COUNT_W-1:0] snap_count;
  logic        [     N_EVENT-1:0][WEIGHT_W-1:0] snap_weight;
  logic        [            15:0]               snap_base;
  logic        [            15:0]               snap_slope;
  logic        [    OFFSET_W-1:0]               snap_offset;
  factor_t                                      snap_v2;
  factor_t                                      snap_vleak;
  logic        [EWMA_SHIFT_W-1:0]               snap_k_p10;
  logic        [EWMA_SHIFT_W-1:0]               snap_k_p100;
  logic        [EWMA_SHIFT_W-1:0]               snap_k_p1ms;
  logic        [EWMA_SHIFT_W-1:0]               snap_k_util;
  logic        [EWMA_SHIFT_W-1:0]               snap_k_act;
  logic        [ EWMA_COEF_W-1:0]               snap_m_p10;
  logic        [ EWMA_COEF_W-1:0]               snap_m_p100;
  logic        [ EWMA_COEF_W-1:0]               snap_m_p1ms;
  logic        [ EWMA_COEF_W-1:0]               snap_m_util;
  trim_corr_t                                   corr;
  trim_corr_t                                   corr_req;
  logic        [            31:0]               list_s;
  logic        [            15:0]               list_lt;
  power_t                                       box_in;
  logic        [ BLOCK_SUM_W-1:0]               p_block;  // block sum of P1us
  logic        [ BLOCK_SUM_W-1:0]               x_block;  // block sum of the PPB input
  logic                                         p_load;
  logic                                         x_load;
  logic signed [BLOCK_DIFF_W-1:0]               block_diff;
  block_err_t                                   block_err_r;

  // TRIM CORRECTION
  alb_est_trim u_trim (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_win_start(i_win_start),
      .i_force    (i_seq.in_force),
      .i_vid      (i_seq.vid),
      .i_table    (i_table),
      .i_fac      (i_trim_fac),
      .o_corr     (corr)
  );

  // The table is placed from the requested trims, which a rise changes ahead of the rail.
  alb_est_trim u_trim_req (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_win_start(i_win_start),
      .i_force    (i_trim_req),
      .i_vid      (i_seq.vid),
      .i_table    (i_table),
      .i_fac      (i_trim_fac),
      .o_corr     (corr_req)
  );

  // COUNTERS AND SNAPSHOT
  alb_est_counters u_counters (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_event_inc  (i_event_inc),
      .i_win_start  (i_win_start),
      .i_cfg        (i_cfg),
      .i_table      (i_table),
      .i_corr       (corr),
      .i_settled    (i_settled),
      .i_temp       (i_temp),
      .o_window_end (window_end),
      .o_count      (snap_count),
      .o_weight     (snap_weight),
      .o_leak_base  (snap_base),
      .o_leak_slope (snap_slope),
      .o_temp_offset(snap_offset),
      .o_v2         (snap_v2),
      .o_vleak      (snap_vleak),
      .o_k_p10      (snap_k_p10),
      .o_k_p100     (snap_k_p100),
      .o_k_p1ms     (snap_k_p1ms),
      .o_k_util     (snap_k_util),
      .o_k_act      (snap_k_act),
      .o_m_p10      (snap_m_p10),
      .o_m_p100     (snap_m_p100),
      .o_m_p1ms     (snap_m_p1ms),
      .o_m_util     (snap_m_util)
  );

  // OPERATION LIST
  alb_est_mac u_mac (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (window_end),
      .i_count      (snap_count),
      .i_weight     (snap_weight),
      .i_leak_base  (snap_base),
      .i_leak_slope (snap_slope),
      .i_temp_offset(snap_offset),
      .i_v2         (snap_v2),
      .i_vleak      (snap_vleak),
      .i_k_p10      (snap_k_p10),
      .i_k_p100     (snap_k_p100),
      .i_k_p1ms     (snap_k_p1ms),
      .i_k_util     (snap_k_util),
      .i_m_p10      (snap_m_p10),
      .i_m_p100     (snap_m_p100),
      .i_m_p1ms     (snap_m_p1ms),
      .i_m_util     (snap_m_util),
      .o_busy       (list_busy),
      .o_s          (list_s),
      .o_lt         (list_lt),
      .o_p1us       (o_p1us),
      .o_p10        (o_p10),
      .o_p100       (o_p100),
      .o_p1ms       (o_p1ms),
      .o_util       (o_util),
      .o_result     (o_result)
  );

  // POWER PREDICTION
  alb_est_pred u_pred (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_win_start (i_win_start),
      .i_window_end(window_end),
      .i_busy      (i_busy),
      .i_gated     (i_gated),
      .i_stretch   (i_stretch),
      .i_work_pend (i_work_pend),
      .i_settled   (i_settled),
      .i_adopt     (i_seq.adopt),
      .i_ratio     (i_table_ratio),
      .i_table     (i_table),
      .i_corr      (corr_req),
      .i_k_act     (snap_k_act),
      .i_act_init  (i_cfg.act_init),
      .i_result    (o_result),
      .i_s         (list_s),
      .i_lt        (list_lt),
      .i_p1us      (o_p1us),
      .i_cap_corr  (i_cap_corr),
      .i_tick_pp   (i_tick_pp),
      .i_tick_valid(i_tick_valid),
      .o_pp        (o_pp),
      .o_valid     (o_pp_valid),
      .o_box_in    (box_in)
  );

  // 100 US BOXCARS
  alb_est_box #(
      .BLK_W(BLOCK_SUM_W)
  ) u_box (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_result(o_result),
      .i_p1us  (o_p1us),
      .o_p100b (o_p100b),
      .o_block (p_block),
      .o_load  (p_load)
  );

  // PPB takes the corrected prediction of a used window and the measured power of any other.
  alb_est_box #(
      .BLK_W(BLOCK_SUM_W)
  ) u_pred_box (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_result(o_result),
      .i_p1us  (box_in),
      .o_p100b (o_ppb),
      .o_block (x_block),
      .o_load  (x_load)
  );

  // BLOCK ERROR
  // EB loads with PPB, from the two sums of the block that has just ended. The shift is
  // arithmetic, which rounds toward minus infinity.
  assign block_diff = $signed({1'b0, x_block}) - $signed({1'b0, p_block});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_err_r <= '0;
    end else if (x_load) begin
      block_err_r <= block_err_t'(block_diff >>> BLOCK_ERR_SHIFT);
    end
  end

  assign o_block_err = block_err_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end |-> !list_busy)
  else $error("estimator snapshot bank reloaded while the operation list reads it");

  a_result_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result |=> !o_result);

  a_result_only_after_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result |-> !list_busy);

  if (BLOCK_DIFF_W - BLOCK_ERR_SHIFT != BLOCK_ERR_W) begin : g_block_err_check
    $fatal(1, "block error width does not match its difference");
  end

  // Both boxcars count the same results, so their blocks end together.
  a_boxes_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_load == p_load)
  else $error("PPB and P100B boxcars load in different cycles");

  longint block_expect;

  assign block_expect = (longint'(x_block) - longint'(p_block)) >>> BLOCK_ERR_SHIFT;

  a_block_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_load |=> longint'(o_block_err)
      == $past(
      block_expect
  ))
  else $error("block error %0d, expected %0d", o_block_err, $past(block_expect));

  a_block_error_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_block_err
  ) |-> $past(
      x_load
  ) || $past(
      !i_rst_n
  ))
  else $error("block error changed other than with PPB");
`endif

endmodule
