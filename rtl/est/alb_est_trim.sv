// Estimator factor correction for the trims in force, on its own sequential multiplier.
module alb_est_trim
  import alb_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_win_start,
    /* verilator lint_off UNUSEDSIGNAL */  // entries of P0 and P1, table VID and ratio
    input  trim_vec_t     i_force,
    input  vid_col_t      i_vid,
    input  pstate_table_t i_table,
    input  trim_fac_t     i_fac,
    /* verilator lint_on UNUSEDSIGNAL */
    output trim_corr_t    o_corr
);

  localparam int unsigned FIRST = PSTATE_ACTIVE_MIN;
  localparam int unsigned N_LANE = 3;  // P-states by their index mod 3
  localparam int unsigned LANE_W = $clog2(N_LANE);
  localparam int unsigned MUL_W = 16;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned ROUND_W = PROD_W - 1;  // rounded products stay below 2^31
  localparam int unsigned FRAC_W = FACTOR_W - 1;
  localparam int unsigned RSQ_HI_W = TRIM_RSQ_W - MUL_W;
  localparam int unsigned P1_W = TRIM_SQ_W + RSQ_HI_W;
  localparam int unsigned F2_SUM_W = TRIM_Q_W - MUL_W + 1;  // q / 2^16 plus the rounding carry
  localparam logic [MUL_W-1:0] UNITY = MUL_W'(1 << FRAC_W);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_ENTER,
    STEP_SQ,
    STEP_QLO,
    STEP_QHI,
    STEP_V2,
    STEP_LEAK,
    STEP_VLEAK
  } step_e;

  // LATCH OF THE WINDOW START
  trim_t      [N_PSTATE-1:FIRST]                 trim_r;
  vid_t       [N_PSTATE-1:FIRST]                 vid_r;
  factor_t    [N_PSTATE-1:FIRST]                 v2_r;
  factor_t    [N_PSTATE-1:FIRST]                 vleak_r;
  logic       [N_PSTATE-1:FIRST][TRIM_RSQ_W-1:0] rsq_r;
  factor_t    [N_PSTATE-1:FIRST]                 lr_r;

  // The same, padded with zeros for P0 and P1 so that a state index never leaves the array
  trim_t      [    N_PSTATE-1:0]                 trim_all;
  vid_t       [    N_PSTATE-1:0]                 vid_all;
  factor_t    [    N_PSTATE-1:0]                 v2_all;
  factor_t    [    N_PSTATE-1:0]                 vleak_all;
  logic       [    N_PSTATE-1:0][TRIM_RSQ_W-1:0] rsq_all;
  factor_t    [    N_PSTATE-1:0]                 lr_all;

  // LANES
  step_e      [      N_LANE-1:0]                 step_r;
  step_e                                         step_nxt;
  pstate_t    [      N_LANE-1:0]                 state_r;
  pstate_t                                       state_nxt;
  logic       [      N_LANE-1:0][ TRIM_SQ_W-1:0] hold_r;  // d^2, then p0 bits 31:16, then V2'
  logic       [   TRIM_SQ_W-1:0]                 hold_nxt;
  trim_t      [      N_LANE-1:0]                 count_r;  // leakage products issued
  trim_t                                         count_nxt;
  logic       [      LANE_W-1:0]                 lane_r;  // lane whose slot is this cycle
  step_e                                         step_cur;
  pstate_t                                       state_cur;
  logic       [   TRIM_SQ_W-1:0]                 hold_cur;
  trim_t                                         count_cur;
  logic                                          busy;

  // MULTIPLIER
  logic                                          issue;
  logic       [       MUL_W-1:0]                 issue_a;
  logic       [       MUL_W-1:0]                 issue_b;
  logic       [       MUL_W-1:0]                 op_a_r;
  logic       [       MUL_W-1:0]                 op_b_r;
  logic       [      PROD_W-1:0]                 prod_r;

  // SLOT TERMS
  pstate_t                                       state;
  trim_t                                         trim;
  vid_t                                          diff;
  factor_t                                       rounded;
  factor_t                                       gain;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 drops in the halving
  logic       [    F2_SUM_W-1:0]                 f2_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   TRIM_F2_W-1:0]                 f2;
  logic                                          write;
  logic                                          advance;

  trim_corr_t                                    corr_r;

  // INPUT LATCH
  always_ff @(posedge i_clk) begin
    if (i_win_start) begin
      for (int unsigned k = FIRST; k < N_PSTATE; k++) begin
        trim_r[k]  <= i_force[k];
        vid_r[k]   <= i_vid[k];
        v2_r[k]    <= i_table[k].v2;
        vleak_r[k] <= i_table[k].vleak;
        rsq_r[k]   <= i_fac.rsq[k];
        lr_r[k]    <= i_fac.lr[k];
      end
    end
  end

  always_comb begin
    trim_all  = '0;
    vid_all   = '0;
    v2_all    = '0;
    vleak_all = '0;
    rsq_all   = '0;
    lr_all    = '0;
    for (int unsigned k = FIRST; k < N_PSTATE; k++) begin
      trim_all[k]  = trim_r[k];
      vid_all[k]   = vid_r[k];
      v2_all[k]    = v2_r[k];
      vleak_all[k] = vleak_r[k];
      rsq_all[k]   = rsq_r[k];
      lr_all[k]    = lr_r[k];
    end
  end

  // LANE SELECT
  // lane_r counts 0 to 2 in a 2-bit register. The select compares it with each lane, so a
  // value of 3 would read lane 0 and no read can pass the end of the lane arrays.
  always_comb begin
    step_cur  = step_r[0];
    state_cur = state_r[0];
    hold_cur  = hold_r[0];
    count_cur = count_r[0];
    for (int unsigned l = 1; l < N_LANE; l++) begin
      if (lane_r == LANE_W'(l)) begin
        step_cur  = step_r[l];
        state_cur = state_r[l];
        hold_cur  = hold_r[l];
        count_cur = count_r[l];
      end
    end
  end

  // SLOT OF THE CURRENT LANE
  assign state   = state_cur;
  assign trim    = trim_all[state];
  assign diff    = (vid_all[state] >= VID_W'(trim)) ? vid_all[state] - VID_W'(trim) : '0;
  assign rounded = prod_r[ROUND_W-1:FRAC_W] + FACTOR_W'(prod_r[FRAC_W-1]);
  assign gain    = (rounded > UNITY) ? UNITY : rounded;

  // F2 from q = p0 + p1 x 2^16 with p0 = d^2 x RSQ[15:0] and p1 = d^2 x RSQ[19:16]:
  // floor((q + 2^16) / 2^17) is floor((p0[31:16] + p1 + 1) / 2).
  assign f2_sum  = F2_SUM_W'(hold_cur) + F2_SUM_W'(prod_r[P1_W-1:0]) + 1'b1;
  assign f2      = (f2_sum[F2_SUM_W-1:MUL_W] != '0) ? UNITY : f2_sum[MUL_W:1];

  always_comb begin
    step_nxt  = step_cur;
    state_nxt = state;
    hold_nxt  = hold_cur;
    count_nxt = count_cur;
    issue     = 1'b0;
    issue_a   = '0;
    issue_b   = '0;
    write     = 1'b0;
    advance   = 1'b0;

    case (step_cur)
      STEP_IDLE: ;
      STEP_ENTER: begin
        if (trim == '0) begin
          advance = 1'b1;
        end else begin
          issue    = 1'b1;
          issue_a  = MUL_W'(diff);
          issue_b  = MUL_W'(diff);
          step_nxt = STEP_SQ;
        end
      end
      STEP_SQ: begin
        issue    = 1'b1;
        issue_a  = prod_r[TRIM_SQ_W-1:0];
        issue_b  = rsq_all[state][MUL_W-1:0];
        hold_nxt = prod_r[TRIM_SQ_W-1:0];
        step_nxt = STEP_QLO;
      end
      STEP_QLO: begin
        issue    = 1'b1;
        issue_a  = hold_cur;
        issue_b  = MUL_W'(rsq_all[state][TRIM_RSQ_W-1-:RSQ_HI_W]);
        hold_nxt = prod_r[PROD_W-1-:MUL_W];
        step_nxt = STEP_QHI;
      end
      STEP_QHI: begin
        issue    = 1'b1;
        issue_a  = v2_all[state];
        issue_b  = f2;
        step_nxt = STEP_V2;
      end
      STEP_V2: begin
        issue     = 1'b1;
        issue_a   = UNITY;
        issue_b   = lr_all[state];
        hold_nxt  = rounded;
        count_nxt = trim_t'(1);
        step_nxt  = STEP_LEAK;
      end
      STEP_LEAK: begin
        issue = 1'b1;
        if (count_cur < trim) begin
          issue_a   = gain;
          issue_b   = lr_all[state];
          count_nxt = count_cur + 1'b1;
        end else begin
          issue_a  = vleak_all[state];
          issue_b  = gain;
          step_nxt = STEP_VLEAK;
        end
      end
      STEP_VLEAK: begin
        write   = 1'b1;
        advance = 1'b1;
      end
      default:   ;
    endcase

    if (advance) begin
      if (state >= pstate_t'(N_PSTATE - N_LANE)) begin
        step_nxt = STEP_IDLE;
      end else begin
        state_nxt = state + pstate_t'(N_LANE);
        step_nxt  = STEP_ENTER;
      end
    end
  end

  // LANE STATE
  // The lanes take turns on the multiplier, so a lane's product is back in
  // prod_r exactly at its next slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        step_r[l]  <= STEP_IDLE;
        state_r[l] <= pstate_t'(FIRST + l);
      end
      hold_r  <= '0;
      count_r <= '0;
      lane_r  <= '0;
    end else if (i_win_start) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        step_r[l]  <= STEP_ENTER;
        state_r[l] <= pstate_t'(FIRST + l);
      end
      lane_r <= '0;
    end else begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        if (lane_r == LANE_W'(l)) begin
          step_r[l]  <= step_nxt;
          state_r[l] <= state_nxt;
          hold_r[l]  <= hold_nxt;
          count_r[l] <= count_nxt;
        end
      end
      lane_r <= (lane_r == LANE_W'(N_LANE - 1)) ? '0 : lane_r + 1'b1;
    end
  end

  always_comb begin
    busy = 1'b0;
    for (int unsigned l = 0; l < N_LANE; l++) begin
      if (step_r[l] != STEP_IDLE) busy = 1'b1;
    end
  end

  // MULTIPLIER
  // The operand registers carry no reset, which leaves the whole cycle to the rounding of one
  // product and the choice of the next operands. A lane reads the product only in the slot
  // after it issued the operands.
  always_ff @(posedge i_clk) begin
    if (issue) begin
      op_a_r <= issue_a;
      op_b_r <= issue_b;
    end
  end

  alb_est_mul #(
      .MUL_W(MUL_W)
  ) u_mul (
      .i_clk (i_clk),
      .i_a   (op_a_r),
      .i_b   (op_b_r),
      .o_prod(prod_r)
  );

  // CORRECTED FACTORS
  // A state without a trim switches to the table at the latch, one with a
  // trim when both of its factors are ready.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r        <= '0;
      corr_r.bypass <= '1;
    end else if (i_win_start) begin
      for (int unsigned k = FIRST; k < N_PSTATE; k++) begin
        if (i_force[k] == '0) corr_r.bypass[k] <= 1'b1;
      end
    end else if (write) begin
      for (int unsigned k = FIRST; k < N_PSTATE; k++) begin
        if (state == pstate_t'(k)) begin
          corr_r.bypass[k] <= 1'b0;
          corr_r.v2[k]     <= hold_cur;
          corr_r.vleak[k]  <= rounded;
        end
      end
    end
  end

  assign o_corr = corr_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  // Cycles since the latch, and the reset of the cycle before
  int unsigned                          run_age;
  logic                                 live_r;

  // Issuing lane of each multiplier stage, the product last
  logic        [N_LANE-1:0]             issued_r;
  logic        [N_LANE-1:0][LANE_W-1:0] issuer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) issued_r <= '0;
    else issued_r <= {issued_r[N_LANE-2:0], issue};
    issuer_r[0] <= lane_r;
    for (int unsigned k = 1; k < N_LANE; k++) issuer_r[k] <= issuer_r[k-1];
  end

  a_product_of_own_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_win_start && step_cur != STEP_IDLE && step_cur != STEP_ENTER |->
      issued_r[N_LANE-1] && issuer_r[N_LANE-1] == lane_r)
  else $error("trim correction read a product it did not issue");

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_win_start) run_age <= 0;
    else if (run_age < TRIM_CORR_CYCLES) run_age <= run_age + 1;
    live_r <= i_rst_n;
  end

  a_run_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy |-> run_age < TRIM_CORR_CYCLES)
  else $error("trim correction ran past %0d cycles", TRIM_CORR_CYCLES);

  a_done_by_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_start |-> !busy)
  else $error("trim correction still running at the window end");

  a_corr_only_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !busy && !i_win_start |=> $stable(
      o_corr
  ))
  else $error("corrected factors changed outside the correction run");

  a_corr_held_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_start && live_r |-> $stable(
      o_corr
  ))
  else $error("corrected factors changed in the cycle before the snapshot");

  a_untrimmed_low_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_corr.bypass[FIRST-1:0] == '1 && o_corr.v2[FIRST-1:0] == '0
      && o_corr.vleak[FIRST-1:0] == '0);

  a_corr_at_most_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> hold_cur <= v2_all[state] && rounded <= vleak_all[state])
  else $error("corrected factor above the table entry");

  a_lane_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_r < LANE_W'(N_LANE))
  else $error("lane counter past the last lane");

  a_gain_at_most_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (step_cur == STEP_QHI) |-> f2 <= UNITY);

  for (genvar k = FIRST; k < N_PSTATE; k++) begin : g_bypass
    a_bypass_untrimmed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_win_start && i_force[k] == '0 |=> o_corr.bypass[k])
    else $error("P%0d without a trim in force not bypassed", k);
  end
`endif

endmodule
