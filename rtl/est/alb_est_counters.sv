// Estimator window counters and the snapshot bank read by the operation list.
module alb_est_counters
  import alb_pkg::*;
(
    input  logic                                                                   i_clk,
    input  logic                                                                   i_rst_n,
    input  event_incs_t                                                            i_event_inc,
    input  logic                                                                   i_win_start,
    /* verilator lint_off UNUSEDSIGNAL */  // ACT_INIT is for the prediction
    input  est_cfg_t                                                               i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only V2 and VLEAK of the table are used here
    input  pstate_table_t                                                          i_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  trim_corr_t                                                             i_corr,
    input  pstate_t                                                                i_settled,
    input  temp_t                                                                  i_temp,
    output logic                                                                   o_window_end,
    output logic          [                             N_EVENT-1:0][ COUNT_W-1:0] o_count,
    output logic          [                             N_EVENT-1:0][WEIGHT_W-1:0] o_weight,
    output logic          [                                    15:0]               o_leak_base,
    output logic          [                                    15:0]               o_leak_slope,
    output logic          [TEMP_W-unsigned'($clog2(N_LEAK_SEG))-1:0]               o_temp_offset,
    output factor_t                                                                o_v2,
    output factor_t                                                                o_vleak,
    output logic          [                        EWMA_SHIFT_W-1:0]               o_k_p10,
    output logic          [                        EWMA_SHIFT_W-1:0]               o_k_p100,
    output logic          [                        EWMA_SHIFT_W-1:0]               o_k_p1ms,
    output logic          [                        EWMA_SHIFT_W-1:0]               o_k_util,
    output logic          [                        EWMA_SHIFT_W-1:0]               o_k_act,
    output logic          [                         EWMA_COEF_W-1:0]               o_m_p10,
    output logic          [                         EWMA_COEF_W-1:0]               o_m_p100,
    output logic          [                         EWMA_COEF_W-1:0]               o_m_p1ms,
    output logic          [                         EWMA_COEF_W-1:0]               o_m_util
);

  localparam int unsigned SEG_W = unsigned'($clog2(N_LEAK_SEG));
  localparam int unsigned OFFSET_W = TEMP_W - SEG_W;

  logic                                     counting_r;
  logic    [     N_EVENT-1:0][ COUNT_W-1:0] count_r;
  pstate_t                                  settled_r;  // as visible in the previous cycle
  temp_t                                    temp_r;
  logic    [       SEG_W-1:0]               segment;
  factor_t                                  v2;
  factor_t                                  vleak;
  factor_t                                  table_v2;
  factor_t                                  table_vleak;

  logic    [     N_EVENT-1:0][ COUNT_W-1:0] snap_count_r;
  logic    [     N_EVENT-1:0][WEIGHT_W-1:0] snap_weight_r;
  logic    [            15:0]               snap_base_r;
  logic    [            15:0]               snap_slope_r;
  logic    [    OFFSET_W-1:0]               snap_offset_r;
  factor_t                                  snap_v2_r;
  factor_t                                  snap_vleak_r;
  logic    [EWMA_SHIFT_W-1:0]               snap_k_p10_r;
  logic    [EWMA_SHIFT_W-1:0]               snap_k_p100_r;
  logic    [EWMA_SHIFT_W-1:0]               snap_k_p1ms_r;
  logic    [EWMA_SHIFT_W-1:0]               snap_k_util_r;
  logic    [EWMA_SHIFT_W-1:0]               snap_k_act_r;
  logic    [ EWMA_COEF_W-1:0]               snap_m_p10_r;
  logic    [ EWMA_COEF_W-1:0]               snap_m_p100_r;
  logic    [ EWMA_COEF_W-1:0]               snap_m_p1ms_r;
  logic    [ EWMA_COEF_W-1:0]               snap_m_util_r;

  // WINDOW COUNTERS
  // Nothing is counted before the first window start. The boundary cycle's
  // events open the new window, so the count restarts at i_event_inc.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r <= 1'b0;
      count_r    <= '0;
    end else begin
      if (i_win_start) counting_r <= 1'b1;
      for (int unsigned i = 0; i < N_EVENT; i++) begin
        if (i_win_start) begin
          count_r[i] <= COUNT_W'(i_event_inc[i]);
        end else if (counting_r) begin
          count_r[i] <= count_r[i] + COUNT_W'(i_event_inc[i]);
        end
      end
    end
  end

  assign o_window_end = i_win_start & counting_r;

  // LAST-CYCLE SAMPLES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
      temp_r    <= '0;
    end else begin
      settled_r <= i_settled;
      temp_r    <= i_temp;
    end
  end

  assign segment     = temp_r[TEMP_W-1-:SEG_W];

  // Corrected factors of the window's P-state, or the table's without a trim
  assign table_v2    = i_table[settled_r].v2;
  assign table_vleak = i_table[settled_r].vleak;
  assign v2          = i_corr.bypass[settled_r] ? table_v2 : i_corr.v2[settled_r];
  assign vleak       = i_corr.bypass[settled_r] ? table_vleak : i_corr.vleak[settled_r];

  // SNAPSHOT BANK
  // Counts, P-state and temperature belong to the window's last cycle. The
  // configuration is taken in the boundary cycle and held for the whole list
  // so that a commit landing inside the list cannot mix two settings.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_count_r  <= '0;
      snap_weight_r <= '0;
      snap_base_r   <= '0;
      snap_slope_r  <= '0;
      snap_offset_r <= '0;
      snap_v2_r     <= '0;
      snap_vleak_r  <= '0;
      snap_k_p10_r  <= '0;
      snap_k_p100_r <= '0;
      snap_k_p1ms_r <= '0;
      snap_k_util_r <= '0;
      snap_k_act_r  <= '0;
      snap_m_p10_r  <= '0;
      snap_m_p100_r <= '0;
      snap_m_p1ms_r <= '0;
      snap_m_util_r <= '0;
    end else if (o_window_end) begin
      snap_count_r  <= count_r;
      snap_weight_r <= i_cfg.weight;
      snap_base_r   <= i_cfg.leak_base[segment];
      snap_slope_r  <= i_cfg.leak_slope[segment];
      snap_offset_r <= temp_r[OFFSET_W-1:0];
      snap_v2_r     <= v2;
      snap_vleak_r  <= vleak;
      snap_k_p10_r  <= i_cfg.k_p10;
      snap_k_p100_r <= i_cfg.k_p100;
      snap_k_p1ms_r <= i_cfg.k_p1ms;
      snap_k_util_r <= i_cfg.k_util;
      snap_k_act_r  <= i_cfg.k_act;
      snap_m_p10_r  <= i_cfg.m_p10;
      snap_m_p100_r <= i_cfg.m_p100;
      snap_m_p1ms_r <= i_cfg.m_p1ms;
      snap_m_util_r <= i_cfg.m_util;
    end
  end

  assign o_count       = snap_count_r;
  assign o_weight      = snap_weight_r;
  assign o_leak_base   = snap_base_r;
  assign o_leak_slope  = snap_slope_r;
  assign o_temp_offset = snap_offset_r;
  assign o_v2          = snap_v2_r;
  assign o_vleak       = snap_vleak_r;
  assign o_k_p10       = snap_k_p10_r;
  assign o_k_p100      = snap_k_p100_r;
  assign o_k_p1ms      = snap_k_p1ms_r;
  assign o_k_util      = snap_k_util_r;
  assign o_k_act       = snap_k_act_r;
  assign o_m_p10       = snap_m_p10_r;
  assign o_m_p100      = snap_m_p100_r;
  assign o_m_p1ms      = snap_m_p1ms_r;
  assign o_m_util      = snap_m_util_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_table_factors_untrimmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_window_end && i_corr.bypass[settled_r]
      |=> snap_v2_r == $past(
      table_v2
  ) && snap_vleak_r == $past(
      table_vleak
  ))
  else $error("window without a trim in force did not take the table factors");

`endif

endmodule
