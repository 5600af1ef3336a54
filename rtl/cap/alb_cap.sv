// Power cap PI loop on the error relative to the budget, with anti-windup and a dithered ceiling.
module alb_cap
  import alb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The schedule ends at the write-back slot, so slot 16 is not used here.
    input  logic       [  SLOT_CMD:0] i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_slot_cap,
    input  cap_cfg_t                  i_cfg,
    input  power_t                    i_budget,
    input  power_t                    i_p100,
    input  pstate_t                   i_cmd_pstate,
    input  logic       [REASON_W-1:0] i_cmd_reason,
    output pstate_t                   o_ceil,
    output cap_state_t                o_state
);

  localparam int unsigned INTEG_FRAC_W = 16;
  localparam int unsigned Q_W = PSTATE_W + INTEG_FRAC_W;  // integrator and loop output, Q4.16
  localparam int unsigned DIFF_W = POWER_W + 1;
  localparam int unsigned OCTAVE_W = $clog2(POWER_W);
  localparam int unsigned MANT_W = 4;
  localparam int unsigned REL_FRAC_W = 14;  // relative error, Q1.14
  localparam int unsigned SCALED_W = DIFF_W + REL_FRAC_W;
  localparam int unsigned RECIP_FRAC_W = 15;
  localparam int unsigned PROD_W = 2 * ERR_W;
  localparam int unsigned SPLIT_W = ERR_W / 2;  // low byte of the split operand, unsigned
  localparam int unsigned PART_LO_W = GAIN_W + SPLIT_W + 1;
  localparam int unsigned PART_HI_W = GAIN_W + ERR_W - SPLIT_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned CEIL_Q_W = PSTATE_W + CEIL_FRAC_W;  // Q4.8 P-state
  localparam int unsigned BAND_W = CEIL_Q_W + 1;

  localparam logic [Q_W-1:0] INTEG_RESET = Q_W'('hF0000);
  localparam logic [Q_W-1:0] TOP_FREE = '1;
  localparam logic signed [SUM_W-1:0] SAT_HI_LEVEL = SUM_W'(INTEG_RESET);
  localparam logic signed [ERR_W-1:0] E16_MAX = $signed({1'b0, {(ERR_W - 1) {1'b1}}});
  localparam logic signed [ERR_W-1:0] E16_MIN = $signed({1'b1, {(ERR_W - 1) {1'b0}}});
  localparam logic signed [ERR_W-1:0] REL_MAX = ERR_W'(2 ** REL_FRAC_W - 1);
  localparam logic signed [ERR_W-1:0] REL_MIN = -ERR_W'(2 ** REL_FRAC_W);
  localparam pstate_t CEIL_MAX = '1;
  localparam logic [BAND_W-1:0] BAND = BAND_W'('h30);  // 3/16 P-state
  localparam logic [BAND_W-1:0] BAND_ABOVE = BAND_W'('h130);  // one P-state plus BAND

  // Pipeline slots of a cap tick
  localparam int unsigned S_ERR = 1;
  localparam int unsigned S_SCALE = 2;
  localparam int unsigned S_RPART = 3;
  localparam int unsigned S_REL = 4;
  localparam int unsigned S_IPART = 5;
  localparam int unsigned S_IMUL = 6;
  localparam int unsigned S_PPART = 6;
  localparam int unsigned S_HEADROOM = 6;
  localparam int unsigned S_PMUL = 7;
  localparam int unsigned S_INTEG = 7;
  localparam int unsigned S_UADD = 8;
  localparam int unsigned S_CEIL = 9;
  localparam int unsigned S_SHOW = 10;
  localparam int unsigned S_WRITE = 15;

  // Reciprocals of the budget mantissa, round(2^15 / (1 + (2m + 1) / 32))
  function automatic logic [GAIN_W-1:0] recip(logic [MANT_W-1:0] mantissa);
    case (mantissa)
      4'd0: return GAIN_W'(31775);
      4'd1: return GAIN_W'(29959);
      4'd2: return GAIN_W'(28340);
      4'd3: return GAIN_W'(26887);
      4'd4: return GAIN_W'(25575);
      4'd5: return GAIN_W'(24385);
      4'd6: return GAIN_W'(23302);
      4'd7: return GAIN_W'(22310);
      4'd8: return GAIN_W'(21400);
      4'd9: return GAIN_W'(20560);
      4'd10: return GAIN_W'(19784);
      4'd11: return GAIN_W'(19065);
      4'd12: return GAIN_W'(18396);
      4'd13: return GAIN_W'(17772);
      4'd14: return GAIN_W'(17190);
      default: return GAIN_W'(16644);
    endcase
  endfunction

  // LOOP STATE
  logic        [        Q_W-1:0] integ_r;
  logic        [CEIL_FRAC_W-1:0] dither_r;
  pstate_t                       base_r;
  logic                          sat_hi_r;
  logic                          sat_lo_r;
  pstate_t                       ceil_r;

  // BOUNDARY SNAPSHOT
  power_t                        p100_r;
  logic                          limit_r;  // a limit set the command
  logic                          floor_r;  // the QoS floor set the command
  logic        [        Q_W-1:0] top_r;

  // PIPELINE
  logic signed [     DIFF_W-1:0] err_r;
  logic        [   OCTAVE_W-1:0] octave_r;
  logic        [     MANT_W-1:0] mant_r;
  logic signed [      ERR_W-1:0] mul_a_r;  // split operand
  logic signed [     GAIN_W-1:0] mul_b_r;
  logic signed [  PART_LO_W-1:0] part_lo_r;
  logic signed [  PART_HI_W-1:0] part_hi_r;
  logic signed [     PROD_W-1:0] iterm_r;
  logic signed [     PROD_W-1:0] pterm_r;
  logic signed [      SUM_W-1:0] headroom_r;  // top minus integrator
  logic signed [      SUM_W-1:0] integ_new_r;
  logic signed [      SUM_W-1:0] u_r;
  logic                          sat_hi_new_r;
  logic                          sat_lo_new_r;
  logic        [CEIL_FRAC_W-1:0] dither_new_r;
  pstate_t                       base_new_r;
  pstate_t                       ceil_new_r;

  logic                          step;
  logic                          held;
  power_t                        budget_min1;
  logic        [   OCTAVE_W-1:0] octave;
  logic        [     MANT_W-1:0] mant;
  logic signed [   SCALED_W-1:0] scaled;
  logic signed [      ERR_W-1:0] e16;
  logic signed [     PROD_W-1:0] mul_out;
  logic signed [     PROD_W-1:0] mul_shift;
  logic signed [      ERR_W-1:0] rel;
  logic signed [      SUM_W-1:0] integ_ext;
  logic signed [      SUM_W-1:0] top_ext;
  logic signed [      SUM_W-1:0] isum;
  logic                          hold;
  logic        [   CEIL_Q_W-1:0] c;
  logic        [     BAND_W-1:0] base_q;
  logic                          rebase;
  pstate_t                       base_next;
  logic        [  CEIL_FRAC_W:0] dither_sum;
  logic        [     PSTATE_W:0] ceil_sum;
  logic                          show_new;

  assign step = i_slot_cap && i_cfg.en;
  assign held = (i_cmd_reason == RSN_POLICY) || (i_cmd_reason == RSN_SAFE)
             || (i_cmd_reason == RSN_BOOT);

  // BOUNDARY SNAPSHOT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p100_r  <= '0;
      limit_r <= 1'b0;
      floor_r <= 1'b0;
      top_r   <= TOP_FREE;
    end else if (i_slot[0] && i_slot_cap) begin
      p100_r  <= i_p100;
      limit_r <= i_cmd_reason >= RSN_BRAKE;
      floor_r <= i_cmd_reason == RSN_FLOOR;
      if (held && (i_cmd_pstate != CEIL_MAX) && (ceil_r > i_cmd_pstate)) begin
        top_r <= {i_cmd_pstate + 1'b1, {INTEG_FRAC_W{1'b0}}};
      end else begin
        top_r <= TOP_FREE;
      end
    end
  end

  // BUDGET OCTAVE AND MANTISSA
  // The octave is the position of the leading one of max(E, 1), and the mantissa the four bits
  // below it, with zeros shifted in under bit 0.
  assign budget_min1 = (i_budget == '0) ? POWER_W'(1) : i_budget;

  always_comb begin
    octave = '0;
    for (int unsigned b = 0; b < POWER_W; b++) begin
      if (budget_min1[b]) octave = OCTAVE_W'(b);
    end
  end

  assign mant   = MANT_W'({budget_min1, {MANT_W{1'b0}}} >> octave);

  // RELATIVE ERROR SCALING
  // e x 2^14 / 2^n is one right shift, so it is exact for small budgets and rounds down for
  // large ones. The saturation looks at the bits above the 16-bit result, with no compare.
  assign scaled = $signed({err_r, {REL_FRAC_W{1'b0}}}) >>> octave_r;

  always_comb begin
    if (!scaled[SCALED_W-1] && (|scaled[SCALED_W-2:ERR_W-1])) begin
      e16 = E16_MAX;
    end else if (scaled[SCALED_W-1] && !(&scaled[SCALED_W-2:ERR_W-1])) begin
      e16 = E16_MIN;
    end else begin
      e16 = $signed(scaled[ERR_W-1:0]);
    end
  end

  // SHARED MULTIPLIER
  // Operands are registered one slot ahead so that no select sits in front of the multiplier.
  // Each product takes two slots, the byte products in the first and their sum in the second,
  // because the whole 16x16 product misses the clock. A new product can start every slot.
  assign mul_out   = $signed({part_hi_r, {SPLIT_W{1'b0}}}) + PROD_W'(part_lo_r);
  assign mul_shift = mul_out >>> i_cfg.eshift;

  always_comb begin
    if (!mul_out[PROD_W-1] && (|mul_out[PROD_W-2:RECIP_FRAC_W+REL_FRAC_W])) begin
      rel = REL_MAX;
    end else if (mul_out[PROD_W-1] && !(&mul_out[PROD_W-2:RECIP_FRAC_W+REL_FRAC_W])) begin
      rel = REL_MIN;
    end else begin
      rel = $signed(mul_out[RECIP_FRAC_W+ERR_W-1:RECIP_FRAC_W]);
    end
  end

  // INTEGRATOR
  // The clamp at top compares iterm with top minus the integrator, formed a slot earlier, so
  // the compare runs beside the add instead of after it.
  assign integ_ext = $signed(SUM_W'(integ_r));
  assign top_ext = $signed(SUM_W'(top_r));
  assign isum = integ_ext + SUM_W'(iterm_r);
  assign hold = (iterm_r > 0 && (sat_hi_r || limit_r)) || (iterm_r < 0 && (sat_lo_r || floor_r));

  // DITHER
  // The ceiling dithers between base and base + 1. The base follows c only when c leaves
  // [base - 3/16, base + 1 + 3/16], and then the dither restarts from c's fraction.
  assign c = u_r[SUM_W-1] ? '0 : (|u_r[SUM_W-2:Q_W]) ? '1 : u_r[Q_W-1:Q_W-CEIL_Q_W];
  assign base_q = {1'b0, base_r, {CEIL_FRAC_W{1'b0}}};
  assign rebase = ({1'b0, c} + BAND < base_q) || ({1'b0, c} > base_q + BAND_ABOVE);
  assign base_next = rebase ? c[CEIL_Q_W-1:CEIL_FRAC_W] : base_r;

  always_comb begin
    if (rebase) begin
      dither_sum = {1'b0, c[CEIL_FRAC_W-1:0]};
    end else if (c[CEIL_Q_W-1:CEIL_FRAC_W] < base_r) begin
      dither_sum = {1'b0, dither_r};
    end else if (c[CEIL_Q_W-1:CEIL_FRAC_W] > base_r) begin
      dither_sum = {1'b1, dither_r};
    end else begin
      dither_sum = {1'b0, dither_r} + {1'b0, c[CEIL_FRAC_W-1:0]};
    end
  end

  assign ceil_sum = {1'b0, base_next} + (PSTATE_W + 1)'(dither_sum[CEIL_FRAC_W]);

  // Datapath registers carry no reset. Each is written on its own slot before any later
  // slot of the same tick reads it.
  always_ff @(posedge i_clk) begin
    if (step) begin
      if (i_slot[S_ERR]) begin
        err_r    <= $signed({1'b0, i_budget}) - $signed({1'b0, p100_r});
        octave_r <= octave;
        mant_r   <= mant;
      end

      if (i_slot[S_SCALE]) begin
        mul_a_r <= e16;
        mul_b_r <= $signed(recip(mant_r));
      end
      if (i_slot[S_REL]) begin
        mul_a_r <= rel;
        mul_b_r <= i_cfg.ki;
      end
      if (i_slot[S_IPART]) begin
        mul_b_r <= i_cfg.kp;
      end
      if (i_slot[S_RPART] || i_slot[S_IPART] || i_slot[S_PPART]) begin
        part_lo_r <= mul_b_r * $signed({{(ERR_W - SPLIT_W) {1'b0}}, mul_a_r[SPLIT_W-1:0]});
        part_hi_r <= mul_b_r * $signed({{SPLIT_W{mul_a_r[ERR_W-1]}}, mul_a_r[ERR_W-1:SPLIT_W]});
      end
      if (i_slot[S_IMUL]) begin
        iterm_r <= mul_shift;
      end
      if (i_slot[S_PMUL]) begin
        pterm_r <= mul_shift;
      end

      if (i_slot[S_HEADROOM]) begin
        headroom_r <= top_ext - integ_ext;
      end

      if (i_slot[S_INTEG]) begin
        if (hold) begin
          integ_new_r <= (headroom_r < 0) ? top_ext : integ_ext;
        end else if (isum < 0) begin
          integ_new_r <= '0;
        end else if (SUM_W'(iterm_r) > headroom_r) begin
          integ_new_r <= top_ext;
        end else begin
          integ_new_r <= isum;
        end
      end

      if (i_slot[S_UADD]) begin
        u_r <= integ_new_r + SUM_W'(pterm_r);
      end

      if (i_slot[S_CEIL]) begin
        sat_hi_new_r <= u_r >= SAT_HI_LEVEL;
        sat_lo_new_r <= u_r <= 0;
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

  // CAP_STATE, as it stands after the latest write-back
  assign o_state  = '{base: base_r};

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
  else $error("cap ceiling neither its base nor the next P-state at write-back");

  a_rel_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && i_slot[S_REL] |-> (rel >= 0) == (err_r >= 0) || rel == 0)
  else $error("relative cap error of the wrong sign");

  // While the policy holds the command below the ceiling, top is the command plus one.
  a_integ_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && i_slot[S_WRITE] |-> integ_new_r >= 0 && integ_new_r <= top_ext)
  else $error("integrator outside 0 to top at write-back");

  // WRITE-BACK SCHEDULE
  // A tick is stepped and not abandoned when no boundary comes in its cycles B+1 to B+15.
  localparam int unsigned AGE_W = $clog2(S_WRITE + 1);

  logic [AGE_W-1:0] tick_age_q;  // cycles since the latest cap tick, 0 once past slot 15

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_age_q <= '0;
    end else if (i_slot[0]) begin
      tick_age_q <= i_slot_cap ? AGE_W'(1) : '0;
    end else if (tick_age_q != '0) begin
      tick_age_q <= (tick_age_q == AGE_W'(S_WRITE)) ? '0 : tick_age_q + 1'b1;
    end
  end

  a_write_per_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step && i_slot[S_WRITE]) == (tick_age_q == AGE_W'(S_WRITE) && !i_slot[0] && i_cfg.en))
  else $error("cap write-back other than at slot 15 of a stepped, not abandoned tick");
`endif

endmodule
