// State quantizer: snapshot measurements to a policy index, with hysteresis on every bin.
module alb_quant
  import alb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [SLOT_CMD:0] i_slot,
    input  logic                     i_slot_period,
    input  quant_cfg_t               i_cfg,
    input  util_t                    i_util,
    input  temp_t                    i_temp,
    input  power_t                   i_p100,
    input  power_t                   i_budget,
    input  pstate_t                  i_settled,
    output policy_idx_t              o_index
);

  localparam int unsigned UBIN_W = $clog2(N_UTIL_EDGE + 1);
  localparam int unsigned TBIN_W = $clog2(N_TEMP_EDGE + 1);
  localparam int unsigned HBIN_W = $clog2(N_HEAD_EDGE + 1);
  localparam int unsigned UCMP_W = UTIL_W + 2;  // v - h and v + h without wrap
  localparam int unsigned TCMP_W = TEMP_W + 2;
  localparam int unsigned HCMP_W = HEAD_W + 2;
  localparam int unsigned SLOT_UPDATE = 15;

  // Bin rule: move up to the number of edges passed by more than the
  // hysteresis, or down to the number still reached within it.
  function automatic logic [UBIN_W-1:0] next_bin(
      input logic [UBIN_W-1:0] up, input logic [UBIN_W-1:0] dn, input logic [UBIN_W-1:0] bin);
    if (up > bin) return up;
    if (dn < bin) return dn;
    return bin;
  endfunction

  logic                     snap;
  logic                     step_diff;
  logic                     step_count;
  logic                     step_index;
  logic                     step_update;

  // SNAPSHOT
  util_t                    util_r;
  temp_t                    temp_r;
  power_t                   p100_r;
  pstate_t                  settled_r;

  // STAGE 1
  logic signed [HEAD_W-1:0] head_r;
  logic signed [UCMP_W-1:0] util_lo_r;  // v - h
  logic signed [UCMP_W-1:0] util_hi_r;  // v + h
  logic signed [TCMP_W-1:0] temp_lo_r;
  logic signed [TCMP_W-1:0] temp_hi_r;

  // STAGE 2
  logic signed [HCMP_W-1:0] head_lo_r;
  logic signed [HCMP_W-1:0] head_hi_r;
  logic        [UBIN_W-1:0] util_up;
  logic        [UBIN_W-1:0] util_dn;
  logic        [TBIN_W-1:0] temp_up;
  logic        [TBIN_W-1:0] temp_dn;
  logic        [UBIN_W-1:0] util_up_r;
  logic        [UBIN_W-1:0] util_dn_r;
  logic        [TBIN_W-1:0] temp_up_r;
  logic        [TBIN_W-1:0] temp_dn_r;

  // STAGE 3 AND BIN STATE
  logic        [HBIN_W-1:0] head_up;
  logic        [HBIN_W-1:0] head_dn;
  logic        [UBIN_W-1:0] util_bin_nxt;
  logic        [TBIN_W-1:0] temp_bin_nxt;
  logic        [HBIN_W-1:0] head_bin_nxt;
  logic        [UBIN_W-1:0] util_bin_new_r;
  logic        [TBIN_W-1:0] temp_bin_new_r;
  logic        [HBIN_W-1:0] head_bin_new_r;
  logic        [UBIN_W-1:0] util_bin_r;
  logic        [TBIN_W-1:0] temp_bin_r;
  logic        [HBIN_W-1:0] head_bin_r;
  policy_idx_t              index_r;

  // PERIOD SCHEDULE
  assign snap        = i_slot[0] & i_slot_period;
  assign step_diff   = i_slot[1] & i_slot_period;
  assign step_count  = i_slot[2] & i_slot_period;
  assign step_index  = i_slot[3] & i_slot_period;
  assign step_update = i_slot[SLOT_UPDATE] & i_slot_period;

  // SNAPSHOT IN B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      util_r    <= '0;
      temp_r    <= '0;
      p100_r    <= '0;
      settled_r <= '0;
    end else if (snap) begin
      util_r    <= i_util;
      temp_r    <= i_temp;
      p100_r    <= i_p100;
      settled_r <= i_settled;
    end
  end

  // STAGE 1: HEADROOM AND HYSTERESIS BANDS
  // Budget and configuration commit at the end of B, so they are read from
  // B+1 on.
  always_ff @(posedge i_clk) begin
    if (step_diff) begin
      head_r    <= $signed({1'b0, i_budget}) - $signed({1'b0, p100_r});
      util_lo_r <= $signed(UCMP_W'(util_r)) - $signed(UCMP_W'(i_cfg.util_hyst));
      util_hi_r <= $signed(UCMP_W'(util_r)) + $signed(UCMP_W'(i_cfg.util_hyst));
      temp_lo_r <= $signed(TCMP_W'(temp_r)) - $signed(TCMP_W'(i_cfg.temp_hyst));
      temp_hi_r <= $signed(TCMP_W'(temp_r)) + $signed(TCMP_W'(i_cfg.temp_hyst));
    end
  end

  // STAGE 2: UTILIZATION AND TEMPERATURE EDGE COUNTS
  always_comb begin
    util_up = '0;
    util_dn = '0;
    for (int unsigned j = 0; j < N_UTIL_EDGE; j++) begin
      util_up += UBIN_W'(util_lo_r > $signed(UCMP_W'(i_cfg.util_edge[j])));
      util_dn += UBIN_W'(util_hi_r >= $signed(UCMP_W'(i_cfg.util_edge[j])));
    end
    temp_up = '0;
    temp_dn = '0;
    for (int unsigned j = 0; j < N_TEMP_EDGE; j++) begin
      temp_up += TBIN_W'(temp_lo_r > $signed(TCMP_W'(i_cfg.temp_edge[j])));
      temp_dn += TBIN_W'(temp_hi_r >= $signed(TCMP_W'(i_cfg.temp_edge[j])));
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_count) begin
      util_up_r <= util_up;
      util_dn_r <= util_dn;
      temp_up_r <= temp_up;
      temp_dn_r <= temp_dn;
      head_lo_r <= HCMP_W'(head_r) - $signed(HCMP_W'(i_cfg.head_hyst));
      head_hi_r <= HCMP_W'(head_r) + $signed(HCMP_W'(i_cfg.head_hyst));
    end
  end

  // STAGE 3: HEADROOM EDGE COUNTS AND NEW BINS
  always_comb begin
    head_up = '0;
    head_dn = '0;
    for (int unsigned j = 0; j < N_HEAD_EDGE; j++) begin
      head_up += HBIN_W'(head_lo_r > HCMP_W'($signed(i_cfg.head_edge[j])));
      head_dn += HBIN_W'(head_hi_r >= HCMP_W'($signed(i_cfg.head_edge[j])));
    end
  end

  assign util_bin_nxt = next_bin(util_up_r, util_dn_r, util_bin_r);
  assign temp_bin_nxt = next_bin(temp_up_r, temp_dn_r, temp_bin_r);
  assign head_bin_nxt = HBIN_W'(next_bin(UBIN_W'(head_up), UBIN_W'(head_dn), UBIN_W'(head_bin_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
    end else if (step_index) begin
      index_r <= {util_bin_nxt, temp_bin_nxt, head_bin_nxt, settled_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_index) begin
      util_bin_new_r <= util_bin_nxt;
      temp_bin_new_r <= temp_bin_nxt;
      head_bin_new_r <= head_bin_nxt;
    end
  end

  // BIN WRITE-BACK
  // Bins change only at slot 15, so a decision abandoned by a resync leaves
  // them as they were before its boundary.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      util_bin_r <= '0;
      temp_bin_r <= '0;
      head_bin_r <= '0;
    end else if (step_update) begin
      util_bin_r <= util_bin_new_r;
      temp_bin_r <= temp_bin_new_r;
      head_bin_r <= head_bin_new_r;
    end
  end

  assign o_index = index_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic decided_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) decided_r <= 1'b0;
    else if (step_index) decided_r <= 1'b1;
    else if (step_update || snap) decided_r <= 1'b0;
  end

  a_update_after_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_update |-> decided_r);

  a_index_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      step_index
  ) |-> $stable(
      o_index
  ));
`endif

endmodule
