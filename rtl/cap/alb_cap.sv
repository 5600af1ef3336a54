// Power cap: a ceiling pattern from the predicted power table with a correction for its error.
module alb_cap
  import alb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The schedule ends at the write-back slot, so slot 16 is not used here.
    input  logic        [SLOT_CMD:0] i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_slot_cap,
    input  logic                     i_restart,
    input  cap_cfg_t                 i_cfg,
    input  power_t                   i_budget,
    input  pred_table_t              i_pp,
    input  logic                     i_pp_valid,
    input  block_err_t               i_block_err,
    output pstate_t                  o_ceil,
    output cap_state_t               o_state,
    output corr_t                    o_corr,
    output pred_table_t              o_tick_pp,    // table as the latest tick saw it
    output logic                     o_tick_valid
);

  // WIDTHS
  localparam int unsigned DIFF_W = POWER_W + 1;  // difference of two powers, signed
  localparam int unsigned PROD_W = 2 * ERR_W;
  localparam int unsigned SPLIT_W = ERR_W / 2;  // low byte of the error, unsigned
  localparam int unsigned PART_LO_W = GAIN_W + SPLIT_W + 1;
  localparam int unsigned PART_HI_W = GAIN_W + ERR_W - SPLIT_W;
  localparam int unsigned SUM_W = CORR_W + 2;  // I plus both terms
  localparam int unsigned EFF_W = SUM_W - CORR_FRAC_W + 1;
  localparam int unsigned MULT_W = POWER_W + 5;  // up to 20 times a power

  localparam pstate_t CEIL_MAX = '1;
  localparam logic signed [ERR_W-1:0] E16_MAX = $signed({1'b0, {(ERR_W - 1) {1'b1}}});
  localparam logic signed [ERR_W-1:0] E16_MIN = $signed({1'b1, {(ERR_W - 1) {1'b0}}});
  localparam logic [PAT_W-1:0] POS_LAST = PAT_W'(PAT_LEN - 1);

  // Pipeline slots of a cap tick
  localparam int unsigned S_ERR = 1;
  localparam int unsigned S_PART = 2;
  localparam int unsigned S_TERM = 3;
  localparam int unsigned S_ISUM = 4;
  localparam int unsigned S_CLAMP = 5;
  localparam int unsigned S_EFF = 6;
  localparam int unsigned S_PAIR = 7;
  localparam int unsigned S_MULT = 8;
  localparam int unsigned S_CEIL = 9;
  localparam int unsigned S_SHOW = 10;
  localparam int unsigned S_WRITE = 15;

  // STATE
  corr_t corr_r;
  pstate_t lo_r;
  logic [PAT_W-1:0] count_r;
  logic [PAT_W-1:0] pos_r;
  pstate_t ceil_r;

  // BOUNDARY SNAPSHOT
  pred_table_t pp_r;
  logic valid_r;
  block_err_t block_err_r;

  // PIPELINE
  power_t budget_r;
  logic signed [GAIN_W-1:0] ki_r;
  logic signed [GAIN_W-1:0] kp_r;
  logic [3:0] eshift_r;
  logic signed [DIFF_W-1:0] step_r[N_PSTATE];  // PP[q+1] - PP[q], 0 above P15
  logic signed [ERR_W-1:0] err_r;
  logic signed [PART_LO_W-1:0] ipart_lo_r;
  logic signed [PART_HI_W-1:0] ipart_hi_r;
  logic signed [PART_LO_W-1:0] ppart_lo_r;
  logic signed [PART_HI_W-1:0] ppart_hi_r;
  logic signed [PROD_W-1:0] iterm_r;
  logic signed [PROD_W-1:0] pterm_r;
  logic signed [SUM_W-1:0] isum_r;
  logic signed [SUM_W-1:0] above_r;  // L plus pterm
  logic signed [SUM_W-1:0] below_r;  // -L plus pterm
  logic signed [SUM_W-1:0] limit_r;
  corr_t corr_new_r;
  logic signed [SUM_W-1:0] total_r;  // new I plus pterm
  power_t eff_r;
  pstate_t lo_new_r;
  logic pair_ok_r;  // PP[lo] <= E' and lo below 15
  power_t gap_all_r[N_PSTATE];  // E' - PP[q], low bits
  power_t gap_pick;  // E' - PP[lo]
  power_t span_pick;  // PP[lo+1] - PP[lo]
  logic [MULT_W-1:0] gap20_r;
  logic [MULT_W-1:0] mult_r[PAT_LEN];  // (2k - 1) x span, k = 1 to 10
  logic [PAT_W-1:0] count_new_r;
  pstate_t ceil_new_r;

  logic signed [PROD_W-1:0] iprod;
  logic signed [PROD_W-1:0] pprod;
  logic signed [SUM_W-1:0] isum;
  logic signed [SUM_W-1:0] total;
  logic signed [EFF_W-1:0] eff_sum;
  logic [N_PSTATE-1:0] fits;
  logic signed [DIFF_W-1:0] gap_q[N_PSTATE];
  pstate_t lo;
  logic [PAT_LEN-1:0] reached;
  logic [PAT_W-1:0] count;
  logic tick_show;
  logic steps;

  assign steps = i_cfg.en && valid_r;

  // BOUNDARY SNAPSHOT
  // A table move in B is not seen by the tick of B, so the tick never reads half a table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pp_r        <= '0;
      valid_r     <= 1'b0;
      block_err_r <= '0;
    end else if (i_slot[0] && i_slot_cap) begin
      pp_r        <= i_pp;
      valid_r     <= i_pp_valid;
      block_err_r <= i_block_err;
    end
  end

  // PRODUCTS
  // Each product is formed from two byte products in one slot and their sum in the next,
  // because the whole 16x16 product with its shift misses the clock.
  assign iprod   = $signed({ipart_hi_r, {SPLIT_W{1'b0}}}) + PROD_W'(ipart_lo_r);
  assign pprod   = $signed({ppart_hi_r, {SPLIT_W{1'b0}}}) + PROD_W'(ppart_lo_r);

  // CORRECTION
  // The clamp to [-L, L] selects between three sums formed beside it, so the slot holds one
  // add and the compares run in parallel.
  assign isum    = $signed(SUM_W'(corr_r)) + SUM_W'(iterm_r);
  assign total   = isum_r + SUM_W'(pterm_r);
  assign eff_sum = EFF_W'($signed({1'b0, budget_r})) + EFF_W'(total_r >>> CORR_FRAC_W);

  // PAIR
  always_comb begin
    lo = '0;
    for (int unsigned q = 0; q < N_PSTATE; q++) begin
      gap_q[q] = $signed({1'b0, eff_r}) - $signed({1'b0, pp_r[q]});
      fits[q]  = !gap_q[q][DIFF_W-1];
      if (fits[q]) lo = pstate_t'(q);
    end
  end

  // PAIR SELECT
  // Every gap is registered at the pair slot and the one of lo is picked in the next, because
  // the compares, the choice of lo and a 16-way select of the gap miss the clock in one slot.
  assign gap_pick  = gap_all_r[lo_new_r];
  assign span_pick = step_r[lo_new_r][POWER_W-1:0];

  // COUNT
  // The compares form a thermometer code, so n is the number of ones.
  always_comb begin
    count = '0;
    for (int unsigned k = 0; k < PAT_LEN; k++) begin
      reached[k] = gap20_r >= mult_r[k];
      if (reached[k]) count = PAT_W'(k + 1);
    end
  end

  // Datapath registers carry no reset. Each is written on its own slot before any later
  // slot of the same tick reads it.
  always_ff @(posedge i_clk) begin
    if (i_slot_cap) begin
      // The gains are copied a slot ahead of the products so that the configuration
      // registers, which fan out across the block, do not drive the multipliers.
      if (i_slot[S_ERR]) begin
        budget_r <= i_budget;
        ki_r     <= i_cfg.ki;
        kp_r     <= i_cfg.kp;
        eshift_r <= i_cfg.eshift;
        if (block_err_r > BLOCK_ERR_W'(E16_MAX)) err_r <= E16_MAX;
        else if (block_err_r < BLOCK_ERR_W'(E16_MIN)) err_r <= E16_MIN;
        else err_r <= $signed(block_err_r[ERR_W-1:0]);
        for (int unsigned q = 0; q < N_PSTATE - 1; q++) begin
          step_r[q] <= $signed({1'b0, pp_r[q+1]}) - $signed({1'b0, pp_r[q]});
        end
        step_r[N_PSTATE-1] <= '0;
      end

      if (i_slot[S_PART]) begin
        ipart_lo_r <= ki_r * $signed({{(ERR_W - SPLIT_W) {1'b0}}, err_r[SPLIT_W-1:0]});
        ipart_hi_r <= ki_r * $signed({{SPLIT_W{err_r[ERR_W-1]}}, err_r[ERR_W-1:SPLIT_W]});
        ppart_lo_r <= kp_r * $signed({{(ERR_W - SPLIT_W) {1'b0}}, err_r[SPLIT_W-1:0]});
        ppart_hi_r <= kp_r * $signed({{SPLIT_W{err_r[ERR_W-1]}}, err_r[ERR_W-1:SPLIT_W]});
        limit_r    <= $signed(SUM_W'({budget_r[POWER_W-1:CORR_CLAMP_SHIFT], CORR_FRAC_W'(0)}));
      end

      if (i_slot[S_TERM]) begin
        iterm_r <= iprod >>> eshift_r;
        pterm_r <= pprod >>> eshift_r;
      end

      if (i_slot[S_ISUM]) begin
        isum_r  <= isum;
        above_r <= limit_r + SUM_W'(pterm_r);
        below_r <= SUM_W'(pterm_r) - limit_r;
      end

      if (i_slot[S_CLAMP]) begin
        if (isum_r > limit_r) begin
          corr_new_r <= CORR_W'(limit_r);
          total_r    <= above_r;
        end else if (isum_r < -limit_r) begin
          corr_new_r <= CORR_W'(-limit_r);
          total_r    <= below_r;
        end else begin
          corr_new_r <= CORR_W'(isum_r);
          total_r    <= total;
        end
      end

      if (i_slot[S_EFF]) begin
        if (eff_sum < 0) eff_r <= '0;
        else if (|eff_sum[EFF_W-2:POWER_W]) eff_r <= '1;
        else eff_r <= eff_sum[POWER_W-1:0];
      end

      if (i_slot[S_PAIR]) begin
        lo_new_r  <= lo;
        pair_ok_r <= fits[lo] && (lo != CEIL_MAX);
        for (int unsigned q = 0; q < N_PSTATE; q++) gap_all_r[q] <= gap_q[q][POWER_W-1:0];
      end

      // Constant multiples as shifts and adds
      if (i_slot[S_MULT]) begin
        gap20_r   <= {gap_pick, 4'b0} + {2'b0, gap_pick, 2'b0};
        mult_r[0] <= MULT_W'(span_pick);
        mult_r[1] <= MULT_W'({span_pick, 1'b0}) + MULT_W'(span_pick);
        mult_r[2] <= MULT_W'({span_pick, 2'b0}) + MULT_W'(span_pick);
        mult_r[3] <= MULT_W'({span_pick, 3'b0}) - MULT_W'(span_pick);
        mult_r[4] <= MULT_W'({span_pick, 3'b0}) + MULT_W'(span_pick);
        mult_r[5] <= MULT_W'({span_pick, 3'b0}) + MULT_W'({span_pick, 1'b0}) + MULT_W'(span_pick);
        mult_r[6] <= MULT_W'({span_pick, 3'b0}) + MULT_W'({span_pick, 2'b0}) + MULT_W'(span_pick);
        mult_r[7] <= MULT_W'({span_pick, 4'b0}) - MULT_W'(span_pick);
        mult_r[8] <= MULT_W'({span_pick, 4'b0}) + MULT_W'(span_pick);
        mult_r[9] <= MULT_W'({span_pick, 4'b0}) + MULT_W'({span_pick, 1'b0}) + MULT_W'(span_pick);
      end

      if (i_slot[S_CEIL]) begin
        count_new_r <= pair_ok_r ? count : '0;
        if (!steps) begin
          ceil_new_r <= CEIL_MAX;
        end else if (pair_ok_r && pos_r < count) begin
          ceil_new_r <= lo_new_r + 1'b1;
        end else begin
          ceil_new_r <= lo_new_r;
        end
      end
    end
  end

  // WRITE-BACK
  // State moves only at the write-back slot, so a tick abandoned by a resync leaves it as it
  // was before the boundary. A restart's own cycle carries no write-back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r  <= '0;
      lo_r    <= CEIL_MAX;
      count_r <= '0;
      pos_r   <= '0;
      ceil_r  <= CEIL_MAX;
    end else begin
      if (i_slot_cap && i_slot[S_WRITE]) begin
        ceil_r <= ceil_new_r;
        if (steps) begin
          corr_r  <= corr_new_r;
          lo_r    <= lo_new_r;
          count_r <= count_new_r;
        end
      end
      if (i_restart) begin
        pos_r <= '0;
      end else if (i_slot_cap && i_slot[S_WRITE] && steps) begin
        pos_r <= (pos_r == POS_LAST) ? '0 : pos_r + 1'b1;
      end
    end
  end

  // CEILING OUTPUT
  assign tick_show = i_slot_cap && (|i_slot[S_WRITE:S_SHOW]);

  always_comb begin
    if (!i_cfg.en) begin
      o_ceil = CEIL_MAX;
    end else if (tick_show) begin
      o_ceil = ceil_new_r;
    end else begin
      o_ceil = ceil_r;
    end
  end

  // CAP_STATE AND CAP_CORR
  assign o_state = '{valid: i_pp_valid, pos: pos_r, count: count_r, lo: lo_r};
  assign o_corr  = corr_r;

  // TICK SNAPSHOT
  assign o_tick_pp    = pp_r;
  assign o_tick_valid = valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  pstate_t ceil_q;
  logic    en_q;
  logic    show_q;
  logic    rst_q;
  corr_t   corr_q;
  logic    write_q;  // write-back of a stepping tick
  logic    error_q;  // error slot
  block_err_t block_err_q;

  always_ff @(posedge i_clk) begin
    ceil_q      <= o_ceil;
    en_q        <= i_cfg.en;
    show_q      <= tick_show;
    rst_q       <= !i_rst_n;
    corr_q      <= corr_r;
    write_q     <= i_slot_cap && i_slot[S_WRITE] && steps;
    error_q     <= i_slot_cap && i_slot[S_ERR];
    block_err_q <= block_err_r;
  end

  a_ceil_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ceil != ceil_q |-> (i_slot_cap && i_slot[S_SHOW]) || show_q || i_cfg.en != en_q || rst_q)
  else $error("cap ceiling changed outside its schedule");

  a_ceil_max_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_cap && i_slot[S_WRITE] && !steps |-> ceil_new_r == CEIL_MAX)
  else $error("cap ceiling below 15 while disabled or without a valid table");

  a_ceil_in_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_cap && i_slot[S_WRITE] && steps |-> ceil_new_r == lo_new_r
      || ceil_new_r == lo_new_r + 1'b1)
  else $error("cap ceiling neither lo nor hi at write-back");

  a_corr_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_cap && i_slot[S_WRITE] && steps |-> SUM_W'(corr_new_r) <= limit_r
      && SUM_W'(corr_new_r) >= -limit_r)
  else $error("cap correction outside its clamp");

  a_corr_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) corr_r != corr_q |-> write_q || rst_q)
  else $error("cap correction moved outside a write-back");

  a_err_saturated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      error_q |-> BLOCK_ERR_W'(err_r) == block_err_q
      || (err_r == E16_MAX && block_err_q > BLOCK_ERR_W'(E16_MAX))
      || (err_r == E16_MIN && block_err_q < BLOCK_ERR_W'(E16_MIN)))
  else $error("cap error is not the saturated block error");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= PAT_W'(PAT_LEN))
  else $error("upper tick count above ten");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_r <= POS_LAST)
  else $error("pattern position outside 0 to 9");

  a_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_cap && i_slot[S_CEIL] && pair_ok_r |-> $onehot0(
      reached + 1'b1
  ))
  else $error("count compares not monotonic");
`endif

endmodule
