// Power cap PI loop with anti-windup and a dithered P-state ceiling.
module alb_cap
  import alb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The schedule ends at the write-back slot, so slot 16 is not used here.
    input  logic     [  SLOT_CMD:0] i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_slot_cap,
    input  cap_cfg_t                i_cfg,
    input  power_t                  i_budget,
    input  power_t                  i_p100,
    input  pstate_t                 i_cmd_pstate,
    input  logic     [REASON_W-1:0] i_cmd_reason,
    output pstate_t                 o_ceil
);

  localparam int unsigned INTEG_FRAC_W = 16;
  localparam int unsigned Q_W = PSTATE_W + INTEG_FRAC_W;  // integrator and loop output, Q4.16
  localparam int unsigned DIFF_W = POWER_W + 1;
  localparam int unsigned PROD_W = 2 * ERR_W;
  localparam int unsigned SPLIT_W = ERR_W / 2;  // low byte of e16, multiplied as unsigned
  localparam int unsigned PART_LO_W = GAIN_W + SPLIT_W + 1;
  localparam int unsigned PART_HI_W = GAIN_W + ERR_W - SPLIT_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned CEIL_Q_W = PSTATE_W + CEIL_FRAC_W;  // Q4.8 P-state

  localparam logic [Q_W-1:0] INTEG_RESET = Q_W'('hF0000);
  localparam logic signed [SUM_W-1:0] Q_MAX = SUM_W'({Q_W{1'b1}});
  localparam logic signed [SUM_W-1:0] SAT_HI_LEVEL = SUM_W'(INTEG_RESET);
  localparam logic signed [ERR_W-1:0] E16_MAX = $signed({1'b0, {(ERR_W - 1) {1'b1}}});
  localparam logic signed [ERR_W-1:0] E16_MIN = $signed({1'b1, {(ERR_W - 1) {1'b0}}});
  localparam pstate_t CEIL_MAX = '1;
  localparam logic [CEIL_Q_W:0] BAND = (CEIL_Q_W + 1)'('h20);  // 1/8 P-state
  localparam logic [CEIL_Q_W:0] BAND_ABOVE = (CEIL_Q_W + 1)'('h120);  // one P-state plus BAND

  // Pipeline slots of a cap tick
  localparam int unsigned S_ERR = 1;
  localparam int unsigned S_SHIFT = 2;
  localparam int unsigned S_IPART = 3;
  localparam int unsigned S_PPART = 4;
  localparam int unsigned S_IMUL = 4;
  localparam int unsigned S_PMUL = 5;
  localparam int unsigned S_IADD = 5;
  localparam int unsigned S_ICLAMP = 6;
  localparam int unsigned S_UADD = 7;
  localparam int unsigned S_QUANT = 8;
  localparam int unsigned S_DITHER = 9;
  localparam int unsigned S_SHOW = 10;
  localparam int unsigned S_WRITE = 15;

  // LOOP STATE
  logic        [        Q_W-1:0] integ_r;
  logic        [CEIL_FRAC_W-1:0] dither_r;
  pstate_t                       base_r;
  logic                          sat_hi_r;
  logic                          sat_lo_r;
  pstate_t                       ceil_r;

  // BOUNDARY SNAPSHOT
  power_t                        p100_r;
  logic                          block_up_r;
  logic                          block_dn_r;
  logic                          track_r;
  logic        [     PSTATE_W:0] track_top_r;  // command plus one, integer part of the limit

  // PIPELINE
  logic signed [     DIFF_W-1:0] err_r;
  logic signed [      ERR_W-1:0] e16_r;
  logic signed [     GAIN_W-1:0] gain_r;
  logic signed [  PART_LO_W-1:0] part_lo_r;
  logic signed [  PART_HI_W-1:0] part_hi_r;
  logic signed [     PROD_W-1:0] pterm_r;
  logic signed [     PROD_W-1:0] iterm_r;
  logic signed [      SUM_W-1:0] isum_r;
  logic                          hold_r;
  logic signed [      SUM_W-1:0] integ_max_r;
  logic signed [      SUM_W-1:0] integ_base;
  logic signed [      SUM_W-1:0] integ_new_r;
  logic signed [      SUM_W-1:0] u_r;
  logic        [   CEIL_Q_W-1:0] c_r;
  logic                          sat_hi_new_r;
  logic                          sat_lo_new_r;
  logic        [CEIL_FRAC_W-1:0] dither_new_r;
  pstate_t                       base_new_r;
  pstate_t                       ceil_new_r;

  logic                          step;
  logic signed [     DIFF_W-1:0] err_shift;
  logic signed [  PART_LO_W-1:0] part_lo;
  logic signed [  PART_HI_W-1:0] part_hi;
  logic signed [     PROD_W-1:0] mul_out;
  logic signed [      SUM_W-1:0] integ_ext;
  logic        [     CEIL_Q_W:0] band_lo;
  logic        [     CEIL_Q_W:0] band_hi;
  logic                          rebase;
  pstate_t                       base_next;
  logic        [  CEIL_FRAC_W:0] frac;
  logic        [CEIL_FRAC_W+1:0] dither_sum;
  logic        [     PSTATE_W:0] ceil_sum;
  logic                          show_new;
  logic                          held;

  assign step = i_slot_cap && i_cfg.en;
  assign held = (i_cmd_reason == RSN_POLICY) || (i_cmd_reason == RSN_SAFE)
             || (i_cmd_reason == RSN_BOOT);

  // ERROR SCALING
  assign err_shift = err_r >>> i_cfg.eshift;

  // SHARED MULTIPLIER
  // The gain operand is registered one slot ahead so that no select sits in front of the
  // multiplier. Each product takes two slots, the byte products in the first and their sum in
  // the second, because the whole 16x16 product misses the clock. KI goes first so that iterm
  // is ready for the integrator add.
  assign part_lo = gain_r * $signed({{(ERR_W - SPLIT_W) {1'b0}}, e16_r[SPLIT_W-1:0]});
  assign part_hi = gain_r * $signed({{SPLIT_W{e16_r[ERR_W-1]}}, e16_r[ERR_W-1:SPLIT_W]});
  assign mul_out = $signed({part_hi_r, {SPLIT_W{1'b0}}}) + PROD_W'(part_lo_r);

  assign integ_ext = $signed(SUM_W'(integ_r));

  // INTEGRATOR HOLD
  assign integ_base = hold_r ? integ_ext : isum_r;

  // DITHER
  // The ceiling dithers between base and base + 1. The base follows c only when c leaves
  // [base - 1/8, base + 1 + 1/8], and inside that band c is clamped to [base, base + 1]. Without
  // the band, noise on c around an integer n gives n - 1 and n + 1 in consecutive ticks.
  assign band_lo = {1'b0, c_r} + BAND;
  assign band_hi = {1'b0, base_r, {CEIL_FRAC_W{1'b0}}} + BAND_ABOVE;
  assign rebase = (band_lo < {1'b0, base_r, {CEIL_FRAC_W{1'b0}}}) || ({1'b0, c_r} > band_hi);
  assign base_next = rebase ? c_r[CEIL_Q_W-1:CEIL_FRAC_W] : base_r;

  always_comb begin
    if (!rebase && c_r[CEIL_Q_W-1:CEIL_FRAC_W] < base_r) begin
      frac = '0;
    end else if (!rebase && c_r[CEIL_Q_W-1:CEIL_FRAC_W] > base_r) begin
      frac = (CEIL_FRAC_W + 1)'(1 << CEIL_FRAC_W);
    end else begin
      frac = {1'b0, c_r[CEIL_FRAC_W-1:0]};
    end
  end

  assign dither_sum = {2'b00, dither_r} + {1'b0, frac};
  assign ceil_sum   = {1'b0, base_next} + (PSTATE_W + 1)'(dither_sum[CEIL_FRAC_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p100_r      <= '0;
      block_up_r  <= 1'b0;
      block_dn_r  <= 1'b0;
      track_r     <= 1'b0;
      track_top_r <= '0;
    end else if (i_slot[0] && i_slot_cap) begin
      p100_r      <= i_p100;
      block_up_r  <= i_cmd_reason != RSN_CAP;
      block_dn_r  <= i_cmd_reason == RSN_FLOOR;
      track_r     <= held;
      track_top_r <= {1'b0, i_cmd_pstate} + 1'b1;
    end
  end

  // Datapath registers carry no reset. Each is written on its own slot before any later
  // slot of the same tick reads it.
  always_ff @(posedge i_clk) begin
    if (step) begin
      if (i_slot[S_ERR]) begin
        err_r <= $signed({1'b0, i_budget}) - $signed({1'b0, p100_r});
      end

      if (i_slot[S_SHIFT]) begin
        if (err_shift > DIFF_W'(E16_MAX)) begin
          e16_r <= E16_MAX;
        end else if (err_shift < DIFF_W'(E16_MIN)) begin
          e16_r <= E16_MIN;
        end else begin
          e16_r <= ERR_W'(err_shift);
        end
        gain_r <= i_cfg.ki;
      end
      if (i_slot[S_IPART]) begin
        gain_r <= i_cfg.kp;
      end
      if (i_slot[S_IPART] || i_slot[S_PPART]) begin
        part_lo_r <= part_lo;
        part_hi_r <= part_hi;
      end
      if (i_slot[S_IMUL]) begin
        iterm_r <= mul_out;
      end
      if (i_slot[S_PMUL]) begin
        pterm_r <= mul_out;
      end

      if (i_slot[S_IADD]) begin
        isum_r <= integ_ext + SUM_W'(iterm_r);
        hold_r <= (iterm_r > 0 && (sat_hi_r || block_up_r))
               || (iterm_r < 0 && (sat_lo_r || block_dn_r));
        // While the policy holds the command at or below the ceiling, the integrator is kept
        // within one P-state of the command. A later raise of the proposal then meets a ceiling
        // near the command, not one wound up while the policy ramped.
        if (track_r && !track_top_r[PSTATE_W]) begin
          integ_max_r <= $signed(SUM_W'({track_top_r, {INTEG_FRAC_W{1'b0}}}));
        end else begin
          integ_max_r <= Q_MAX;
        end
      end

      if (i_slot[S_ICLAMP]) begin
        if (integ_base < 0) begin
          integ_new_r <= '0;
        end else if (integ_base > integ_max_r) begin
          integ_new_r <= integ_max_r;
        end else begin
          integ_new_r <= integ_base;
        end
      end

      if (i_slot[S_UADD]) begin
        u_r <= integ_new_r + SUM_W'(pterm_r);
      end

      if (i_slot[S_QUANT]) begin
        sat_hi_new_r <= u_r >= SAT_HI_LEVEL;
        sat_lo_new_r <= u_r <= 0;
        if (u_r < 0) begin
          c_r <= '0;
        end else if (u_r > Q_MAX) begin
          c_r <= '1;
        end else begin
          c_r <= u_r[Q_W-1:Q_W-CEIL_Q_W];
        end
      end

      if (i_slot[S_DITHER]) begin
        dither_new_r <= dither_sum[CEIL_FRAC_W-1:0];
        base_new_r   <= base_next;
        ceil_new_r   <= ceil_sum[PSTATE_W] ? CEIL_MAX : ceil_sum[PSTATE_W-1:0];
      end
    end
  end

  // WRITE-BACK
  // State moves only at the write-back slot, so a schedule abandoned by a resync leaves
  // the loop exactly as it was before the boundary.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      integ_r  <= INTEG_RESET;
      dither_r <= '0;
      base_r   <= CEIL_MAX;
      sat_hi_r <= 1'b0;
      sat_lo_r <= 1'b0;
      ceil_r   <= CEIL_MAX;
    end else if (step && i_slot[S_WRITE]) begin
      integ_r  <= integ_new_r[Q_W-1:0];
      dither_r <= dither_new_r;
      base_r   <= base_new_r;
      sat_hi_r <= sat_hi_new_r;
      sat_lo_r <= sat_lo_new_r;
      ceil_r   <= ceil_new_r;
    end
  end

  // CEILING OUTPUT
  assign show_new = step && (|i_slot[S_WRITE:S_SHOW]);

  always_comb begin
    if (!i_cfg.en) begin
      o_ceil = CEIL_MAX;
    end else if (show_new) begin
      o_ceil = ceil_new_r;
    end else begin
      o_ceil = ceil_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  pstate_t ceil_q;
  logic    en_q;
  logic    in_window_q;
  logic    rst_q;

  always_ff @(posedge i_clk) begin
    ceil_q      <= o_ceil;
    en_q        <= i_cfg.en;
    in_window_q <= i_slot_cap && (|i_slot[S_WRITE:S_SHOW]);
    rst_q       <= !i_rst_n;
  end

  // The ceiling returns to 15 in the first cycle after a reset.
  a_ceil_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ceil != ceil_q |-> (i_slot_cap && i_slot[S_SHOW]) || in_window_q || i_cfg.en != en_q
      || rst_q)
  else $error("cap ceiling changed outside its schedule");

  a_ceil_on_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && i_slot[S_WRITE] |-> ceil_new_r == base_new_r
      || ceil_new_r == base_new_r + 1'b1)
  else $error("cap ceiling neither its dither base nor the next P-state");

  a_integ_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && i_slot[S_WRITE] && track_r |-> integ_new_r <= integ_max_r)
  else $error("integrator above the held command plus one at write-back");

  a_integ_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && i_slot[S_WRITE] |-> integ_new_r >= 0 && integ_new_r <= Q_MAX)
  else $error("integrator outside 0 to 0xFFFFF at write-back");
`endif

endmodule
