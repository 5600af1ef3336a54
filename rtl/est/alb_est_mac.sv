// Estimator operation list on one pipelined 16x16 multiplier, with P1us and the EWMAs.
module alb_est_mac
  import alb_pkg::*;
(
    input  logic                                                             i_clk,
    input  logic                                                             i_rst_n,
    input  logic                                                             i_start,
    input  logic    [                             N_EVENT-1:0][ COUNT_W-1:0] i_count,
    input  logic    [                             N_EVENT-1:0][WEIGHT_W-1:0] i_weight,
    input  logic    [                                    15:0]               i_leak_base,
    input  logic    [                                    15:0]               i_leak_slope,
    input  logic    [TEMP_W-unsigned'($clog2(N_LEAK_SEG))-1:0]               i_temp_offset,
    input  factor_t                                                          i_v2,
    input  factor_t                                                          i_vleak,
    input  logic    [                        EWMA_SHIFT_W-1:0]               i_k_p10,
    input  logic    [                        EWMA_SHIFT_W-1:0]               i_k_p100,
    input  logic    [                        EWMA_SHIFT_W-1:0]               i_k_p1ms,
    input  logic    [                        EWMA_SHIFT_W-1:0]               i_k_util,
    input  logic    [                         EWMA_COEF_W-1:0]               i_m_p10,
    input  logic    [                         EWMA_COEF_W-1:0]               i_m_p100,
    input  logic    [                         EWMA_COEF_W-1:0]               i_m_p1ms,
    input  logic    [                         EWMA_COEF_W-1:0]               i_m_util,
    output logic                                                             o_busy,
    output logic    [                                    31:0]               o_s,
    output logic    [                                    15:0]               o_lt,
    output power_t                                                           o_p1us,
    output power_t                                                           o_p10,
    output power_t                                                           o_p100,
    output power_t                                                           o_p1ms,
    output util_t                                                            o_util,
    output logic                                                             o_result
);

  // WIDTHS
  localparam int unsigned MUL_W = 16;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned INDEX_W = $clog2(N_EVENT);
  localparam int unsigned D_W = COUNT_W + WEIGHT_W + INDEX_W;  // exact weighted sum
  localparam int unsigned S_W = D_W - DYN_SHIFT;
  localparam int unsigned ACC_W = S_W + FACTOR_W;
  localparam int unsigned SUM_W = COUNT_W + INDEX_W;
  localparam int unsigned FACTOR_FRAC_W = FACTOR_W - 1;
  localparam int unsigned LT_W = 16;
  localparam int unsigned LT_FRAC_W = 8;
  localparam int unsigned LEAK_W = LT_W + FACTOR_W - FACTOR_FRAC_W;
  localparam int unsigned Y_W = POWER_W + EWMA_FRAC_W;  // power state; utilization uses the low bits
  localparam int unsigned UTIL_Y_W = UTIL_W + EWMA_FRAC_W;
  localparam int unsigned DIFF_W = Y_W + 1;
  localparam int unsigned STEP_W = $clog2(EST_LATENCY);

  // OPERATION LIST
  // S_W is at most 32, so the clamp of s at 2^32-1 can never bind and s is
  // a plain slice of the accumulator.
  localparam int unsigned MUL_LATENCY = 3;  // operands, partial products, product
  localparam int unsigned STEP_SLOPE = N_EVENT;
  localparam int unsigned STEP_V2_LO = N_EVENT + MUL_LATENCY;  // D settles in the accumulator
  localparam int unsigned STEP_V2_HI = STEP_V2_LO + 1;
  localparam int unsigned STEP_LEAK = STEP_V2_HI + 1;
  localparam int unsigned STEP_DYN = STEP_V2_HI + MUL_LATENCY + 1;
  localparam int unsigned STEP_P1US = STEP_DYN + 1;
  localparam int unsigned STEP_EWMA = STEP_P1US + 1;
  localparam int unsigned N_EWMA = 4;
  localparam int unsigned EWMA_SPACING = 2;  // multiplier slots per update
  localparam int unsigned EWMA_STAGES = 7;  // difference to state write
  localparam int unsigned STEP_EWMA_LAST = STEP_EWMA + EWMA_SPACING * (N_EWMA - 1) + EWMA_STAGES;
  localparam int unsigned STEP_COMMIT = EST_LATENCY - 2;

  typedef enum logic [2:0] {
    DEST_NONE,
    DEST_ACC_LOAD,
    DEST_ACC_ADD,
    DEST_ACC_ADD_HI,
    DEST_LT,
    DEST_LEAK,
    DEST_EWMA_LO,
    DEST_EWMA_HI
  } dest_e;

  typedef enum logic [1:0] {
    EWMA_P10,
    EWMA_P100,
    EWMA_P1MS,
    EWMA_UTIL
  } ewma_e;

  // SEQUENCER
  logic                           busy_r;
  logic        [      STEP_W-1:0] step_r;
  logic        [      STEP_W-1:0] step_nxt;
  logic        [     INDEX_W-1:0] index;
  logic                           in_products;

  // MULTIPLIER AND ACCUMULATOR
  logic        [       MUL_W-1:0] op_a;
  logic        [       MUL_W-1:0] op_b;
  dest_e                          op_dest;
  logic        [       MUL_W-1:0] mul_a_r;
  logic        [       MUL_W-1:0] mul_b_r;
  dest_e                          mul_dest_r;
  dest_e                          part_dest_r;
  logic        [      PROD_W-1:0] prod_r;
  dest_e                          prod_dest_r;
  logic        [       ACC_W-1:0] acc_r;
  logic                           acc_carry_r;  // carry into bit 32 a cycle late
  logic        [       SUM_W-1:0] sum_r;

  // POWER TERMS
  logic        [          LT_W:0] lt_full;
  logic        [        LT_W-1:0] lt_r;
  logic        [      LEAK_W-1:0] leak_r;
  power_t                         dyn_r;
  power_t                         p1us_r;
  util_t                          activity_r;
  logic        [         S_W-1:0] s_r;  // scaled weighted count, for the prediction
  logic        [       POWER_W:0] p1us_full;

  // EWMA
  logic                           ewma_issue;
  ewma_e                          ewma_sel;
  ewma_e                          ewma_sel_r;
  logic        [      N_EWMA-1:0] ewma_hot_r;  // one-hot copy of the select for the multiplexer
  logic        [         Y_W-1:0] ewma_x;
  logic        [         Y_W-1:0] ewma_y;
  logic        [ EWMA_COEF_W-1:0] ewma_m;
  logic        [EWMA_SHIFT_W-1:0] ewma_k;
  logic signed [      DIFF_W-1:0] ewma_diff;
  logic signed [      DIFF_W-1:0] diff_r;
  logic        [ EWMA_COEF_W-1:0] coef_r;
  logic                           diff_valid_r;  // slot of the low half of the difference
  logic                           diff_high_r;  // slot of the high half
  ewma_e                          diff_sel_r;
  logic signed [   EWMA_COEF_W:0] corr_r;  // -M for a negative difference, else 0
  ewma_e                          corr_sel_r;
  logic signed [      DIFF_W-1:0] part_r;
  ewma_e                          part_sel_r;
  logic signed [      DIFF_W-1:0] quot_r;  // floor(d x M / 2^16)
  logic                           quot_valid_r;
  ewma_e                          quot_sel_r;
  logic        [         Y_W-1:0] inc_r;  // mod 2^32 is enough, the sum is in range
  logic                           inc_valid_r;
  ewma_e                          inc_sel_r;
  logic        [         Y_W-1:0] ewma_sum;
  logic        [         Y_W-1:0] y_p10_r;
  logic        [         Y_W-1:0] y_p100_r;
  logic        [         Y_W-1:0] y_p1ms_r;
  logic        [    UTIL_Y_W-1:0] y_util_r;

  // OUTPUTS
  power_t                         out_p1us_r;
  power_t                         out_p10_r;
  power_t                         out_p100_r;
  power_t                         out_p1ms_r;
  util_t                          out_util_r;
  logic                           result_r;

  // STEP COUNTER
  // The list is padded to a fixed length so that the results always land
  // EST_LATENCY cycles after the window end.
  always_comb begin
    step_nxt = step_r;
    if (i_start) step_nxt = '0;
    else if (busy_r) step_nxt = step_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else begin
      if (i_start) busy_r <= 1'b1;
      else if (busy_r) busy_r <= (step_r != STEP_W'(STEP_COMMIT));
      step_r <= step_nxt;
    end
  end

  assign index       = step_r[INDEX_W-1:0];
  assign in_products = busy_r && (step_r < STEP_W'(N_EVENT));

  // OPERAND SELECT
  always_comb begin
    op_a    = '0;
    op_b    = '0;
    op_dest = DEST_NONE;
    if (in_products) begin
      op_a    = i_count[index];
      op_b    = i_weight[index];
      op_dest = (step_r == '0) ? DEST_ACC_LOAD : DEST_ACC_ADD;
    end else if (diff_valid_r) begin
      op_a    = diff_r[MUL_W-1:0];
      op_b    = coef_r;
      op_dest = DEST_EWMA_LO;
    end else if (diff_high_r) begin
      op_a    = diff_r[2*MUL_W-1:MUL_W];
      op_b    = coef_r;
      op_dest = DEST_EWMA_HI;
    end else if (busy_r) begin
      case (step_r)
        STEP_W'(STEP_SLOPE): begin
          op_a    = i_leak_slope;
          op_b    = MUL_W'(i_temp_offset);
          op_dest = DEST_LT;
        end
        STEP_W'(STEP_V2_LO): begin
          op_a    = acc_r[DYN_SHIFT+:MUL_W];
          op_b    = i_v2;
          op_dest = DEST_ACC_LOAD;
        end
        STEP_W'(STEP_V2_HI): begin
          op_a    = MUL_W'(acc_r[DYN_SHIFT+MUL_W+:S_W-MUL_W]);
          op_b    = i_v2;
          op_dest = DEST_ACC_ADD_HI;
        end
        STEP_W'(STEP_LEAK): begin
          op_a    = lt_r;
          op_b    = i_vleak;
          op_dest = DEST_LEAK;
        end
        default: ;
      endcase
    end
  end

  // MULTIPLY STAGES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_dest_r  <= DEST_NONE;
      part_dest_r <= DEST_NONE;
      prod_dest_r <= DEST_NONE;
    end else begin
      mul_dest_r  <= op_dest;
      part_dest_r <= mul_dest_r;
      prod_dest_r <= part_dest_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_a_r <= op_a;
    mul_b_r <= op_b;
  end

  alb_est_mul #(
      .MUL_W(MUL_W)
  ) u_mul (
      .i_clk (i_clk),
      .i_a   (mul_a_r),
      .i_b   (mul_b_r),
      .o_prod(prod_r)
  );

  // ACCUMULATE STAGE
  assign lt_full = (LT_W + 1)'(i_leak_base) + (LT_W + 1)'(prod_r >> LT_FRAC_W);

  // A product add stops its carry at bit 32 and adds it to the upper bits in the next cycle,
  // because the full ripple chain does not fit. The upper bits are first read two cycles later.
  always_ff @(posedge i_clk) begin
    acc_carry_r <= 1'b0;
    if (acc_carry_r) acc_r[ACC_W-1:PROD_W] <= acc_r[ACC_W-1:PROD_W] + 1'b1;
    case (prod_dest_r)
      DEST_ACC_LOAD:   acc_r <= ACC_W'(prod_r);
      DEST_ACC_ADD:    {acc_carry_r, acc_r[PROD_W-1:0]} <= acc_r[PROD_W-1:0] + prod_r;
      DEST_ACC_ADD_HI: acc_r[ACC_W-1:MUL_W] <= acc_r[ACC_W-1:MUL_W] + (ACC_W - MUL_W)'(prod_r);
      DEST_LT:         lt_r <= lt_full[LT_W] ? '1 : lt_full[LT_W-1:0];
      DEST_LEAK:       leak_r <= prod_r[FACTOR_FRAC_W+:LEAK_W];
      DEST_EWMA_LO:    part_r <= $signed({corr_r, prod_r[PROD_W-1:MUL_W]});
      DEST_EWMA_HI:    quot_r <= part_r + $signed({1'b0, prod_r});
      DEST_NONE:       ;
      default:         ;
    endcase
  end

  // ACTIVITY SUM
  always_ff @(posedge i_clk) begin
    if (in_products) begin
      sum_r <= ((step_r == '0) ? '0 : sum_r) + SUM_W'(op_a);
    end
  end

  // DYNAMIC POWER, P1US AND ACTIVITY
  assign p1us_full = (POWER_W + 1)'(dyn_r) + (POWER_W + 1)'(leak_r);

  always_ff @(posedge i_clk) begin
    if (busy_r && step_r == STEP_W'(STEP_V2_HI)) s_r <= acc_r[DYN_SHIFT+:S_W];
    if (busy_r && step_r == STEP_W'(STEP_DYN)) begin
      dyn_r <= (|acc_r[ACC_W-1:FACTOR_FRAC_W+POWER_W]) ? '1 : acc_r[FACTOR_FRAC_W+:POWER_W];
    end
    if (busy_r && step_r == STEP_W'(STEP_P1US)) begin
      p1us_r     <= p1us_full[POWER_W] ? '1 : p1us_full[POWER_W-1:0];
      activity_r <= (|sum_r[SUM_W-1:UTIL_SHIFT+UTIL_W]) ? '1 : sum_r[UTIL_SHIFT+:UTIL_W];
    end
  end

  // EWMA DIFFERENCE STAGE
  // The four updates share one subtract stage, the multiplier and one add stage. Each takes two
  // multiplier slots, so the differences are formed every other step.
  assign ewma_issue = |ewma_hot_r;

  // The operand select is decoded from the next step a cycle ahead, so the 32-bit operand
  // multiplexer is driven from a register and the subtract keeps the cycle. The multiplexer
  // takes a one-hot copy, because synthesis merges the encoded select with the step counter,
  // whose load then slows the decode.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ewma_sel_r <= EWMA_P10;
      ewma_hot_r <= '0;
    end else begin
      ewma_hot_r <= '0;
      for (int unsigned e = 0; e < N_EWMA; e++) begin
        if (busy_r && step_nxt == STEP_W'(STEP_EWMA + EWMA_SPACING * e)) begin
          ewma_sel_r    <= ewma_e'(e);
          ewma_hot_r[e] <= 1'b1;
        end
      end
    end
  end

  assign ewma_sel = ewma_sel_r;

  always_comb begin
    ewma_x = {p1us_r, EWMA_FRAC_W'(0)};
    ewma_y = y_p10_r;
    ewma_m = i_m_p10;
    if (ewma_hot_r[EWMA_P100]) begin
      ewma_y = y_p100_r;
      ewma_m = i_m_p100;
    end else if (ewma_hot_r[EWMA_P1MS]) begin
      ewma_y = y_p1ms_r;
      ewma_m = i_m_p1ms;
    end else if (ewma_hot_r[EWMA_UTIL]) begin
      ewma_x = Y_W'({activity_r, EWMA_FRAC_W'(0)});
      ewma_y = Y_W'(y_util_r);
      ewma_m = i_m_util;
    end
  end

  assign ewma_diff = $signed({1'b0, ewma_x}) - $signed({1'b0, ewma_y});

  always_ff @(posedge i_clk) begin
    if (ewma_issue) begin
      diff_r <= ewma_diff;
      coef_r <= ewma_m;
    end
  end

  // EWMA PRODUCT
  // d x M is taken as d[15:0] x M and d[31:16] x M, and the sign bit of d adds -M x 2^32. The
  // low 16 bits of the product cannot change floor(d x M / 2^(k+16)), so only its upper half is
  // kept, and the sign term fills the bits above it without an add.
  always_ff @(posedge i_clk) begin
    if (diff_high_r) corr_r <= -$signed({1'b0, coef_r &{EWMA_COEF_W{diff_r[DIFF_W-1]}}});
  end

  always_comb begin
    ewma_k = i_k_p10;
    if (quot_sel_r == EWMA_P100) ewma_k = i_k_p100;
    else if (quot_sel_r == EWMA_P1MS) ewma_k = i_k_p1ms;
    else if (quot_sel_r == EWMA_UTIL) ewma_k = i_k_util;
  end

  // The arithmetic shift rounds toward minus infinity.
  always_ff @(posedge i_clk) begin
    if (quot_valid_r) inc_r <= Y_W'(unsigned'(quot_r >>> ewma_k));
  end

  // EWMA PIPELINE CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
      diff_high_r  <= 1'b0;
      diff_sel_r   <= EWMA_P10;
      corr_sel_r   <= EWMA_P10;
      part_sel_r   <= EWMA_P10;
      quot_valid_r <= 1'b0;
      quot_sel_r   <= EWMA_P10;
      inc_valid_r  <= 1'b0;
      inc_sel_r    <= EWMA_P10;
    end else begin
      diff_valid_r <= ewma_issue;
      diff_high_r  <= diff_valid_r;
      if (ewma_issue) diff_sel_r <= ewma_sel;
      if (diff_high_r) corr_sel_r <= diff_sel_r;
      if (prod_dest_r == DEST_EWMA_LO) part_sel_r <= corr_sel_r;
      quot_valid_r <= prod_dest_r == DEST_EWMA_HI;
      if (prod_dest_r == DEST_EWMA_HI) quot_sel_r <= part_sel_r;
      inc_valid_r <= quot_valid_r;
      if (quot_valid_r) inc_sel_r <= quot_sel_r;
    end
  end

  // EWMA STATE UPDATE
  always_comb begin
    ewma_sum = y_p10_r + inc_r;
    if (inc_sel_r == EWMA_P100) ewma_sum = y_p100_r + inc_r;
    else if (inc_sel_r == EWMA_P1MS) ewma_sum = y_p1ms_r + inc_r;
    else if (inc_sel_r == EWMA_UTIL) ewma_sum = Y_W'(y_util_r) + inc_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y_p10_r  <= '0;
      y_p100_r <= '0;
      y_p1ms_r <= '0;
      y_util_r <= '0;
    end else if (inc_valid_r) begin
      if (inc_sel_r == EWMA_P10) y_p10_r <= ewma_sum;
      else if (inc_sel_r == EWMA_P100) y_p100_r <= ewma_sum;
      else if (inc_sel_r == EWMA_P1MS) y_p1ms_r <= ewma_sum;
      else y_util_r <= ewma_sum[UTIL_Y_W-1:0];
    end
  end

  // RESULT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_p1us_r <= '0;
      out_p10_r  <= '0;
      out_p100_r <= '0;
      out_p1ms_r <= '0;
      out_util_r <= '0;
      result_r   <= 1'b0;
    end else begin
      result_r <= busy_r && (step_r == STEP_W'(STEP_COMMIT));
      if (busy_r && (step_r == STEP_W'(STEP_COMMIT))) begin
        out_p1us_r <= p1us_r;
        out_p10_r  <= y_p10_r[EWMA_FRAC_W+:POWER_W];
        out_p100_r <= y_p100_r[EWMA_FRAC_W+:POWER_W];
        out_p1ms_r <= y_p1ms_r[EWMA_FRAC_W+:POWER_W];
        out_util_r <= y_util_r[EWMA_FRAC_W+:UTIL_W];
      end
    end
  end

  assign o_busy   = busy_r;
  assign o_s      = 32'(s_r);
  assign o_lt     = lt_r;
  assign o_p1us   = out_p1us_r;
  assign o_p10    = out_p10_r;
  assign o_p100   = out_p100_r;
  assign o_p1ms   = out_p1ms_r;
  assign o_util   = out_util_r;
  assign o_result = result_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  if (STEP_EWMA_LAST >= STEP_COMMIT || STEP_EWMA <= STEP_LEAK || ACC_W < D_W || S_W > 32
      || DIFF_W != 2 * MUL_W + 1 || EWMA_COEF_W != MUL_W) begin : g_list_check
    $fatal(1, "estimator operation list does not fit its widths or EST_LATENCY");
  end

  a_issue_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (op_dest != DEST_NONE) |-> busy_r);

  a_carry_before_high_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (prod_dest_r == DEST_ACC_ADD_HI) |-> !acc_carry_r);

  // Each read of a multiplier result waits for the operations in flight
  a_acc_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && (step_r == STEP_W'(STEP_V2_LO) || step_r == STEP_W'(STEP_DYN)) |->
      !(mul_dest_r inside {DEST_ACC_LOAD, DEST_ACC_ADD, DEST_ACC_ADD_HI})
      && !(part_dest_r inside {DEST_ACC_LOAD, DEST_ACC_ADD, DEST_ACC_ADD_HI})
      && !(prod_dest_r inside {DEST_ACC_LOAD, DEST_ACC_ADD, DEST_ACC_ADD_HI}))
  else $error("estimator: accumulator read with a product in flight");

  a_leak_terms_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && (step_r == STEP_W'(STEP_LEAK) || step_r == STEP_W'(STEP_P1US)) |->
      !(mul_dest_r inside {DEST_LT, DEST_LEAK}) && !(part_dest_r inside {DEST_LT, DEST_LEAK})
      && !(prod_dest_r inside {DEST_LT, DEST_LEAK}))
  else $error("estimator: leakage term read with a product in flight");

  a_ewma_issue_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ewma_issue |-> busy_r && step_r == STEP_W'(STEP_EWMA) + STEP_W'(EWMA_SPACING) * STEP_W'(ewma_sel_r))
  else $error("estimator: EWMA difference formed outside its step");

  a_ewma_hot_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ewma_hot_r == (ewma_issue ? (N_EWMA'(1'b1) << ewma_sel_r) : '0))
  else $error("estimator: one-hot EWMA select disagrees with the encoded one");

  // The sign term and the low half must still belong to the product that reads them
  a_ewma_corr_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (prod_dest_r == DEST_EWMA_LO) |-> $past(
      diff_high_r, 2
  ) && !$past(
      diff_high_r
  ))
  else $error("estimator: EWMA sign term out of step");

  a_ewma_part_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (prod_dest_r == DEST_EWMA_HI) |-> $past(
      prod_dest_r == DEST_EWMA_LO
  ))
  else $error("estimator: EWMA product halves out of step");

  a_ewma_slots_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (diff_valid_r || diff_high_r) |-> busy_r && !in_products
      && !(step_r inside {STEP_W'(STEP_SLOPE), STEP_W'(STEP_V2_LO), STEP_W'(STEP_V2_HI),
                          STEP_W'(STEP_LEAK)}))
  else $error("estimator: EWMA product meets another operation");

  a_ewma_before_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_valid_r |-> busy_r && step_r < STEP_W'(STEP_COMMIT))
  else $error("estimator: EWMA state written after the results were taken");

  // Every update moves the state toward its input and never past it
  logic [Y_W-1:0] ewma_target;
  logic [Y_W-1:0] ewma_old;

  always_comb begin
    ewma_target = {p1us_r, EWMA_FRAC_W'(0)};
    ewma_old    = y_p10_r;
    if (inc_sel_r == EWMA_P100) ewma_old = y_p100_r;
    else if (inc_sel_r == EWMA_P1MS) ewma_old = y_p1ms_r;
    else if (inc_sel_r == EWMA_UTIL) begin
      ewma_target = Y_W'({activity_r, EWMA_FRAC_W'(0)});
      ewma_old    = Y_W'(y_util_r);
    end
  end

  a_ewma_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_valid_r |-> (ewma_sum >= ewma_old && ewma_sum <= ewma_target)
      || (ewma_sum <= ewma_old && ewma_sum >= ewma_target))
  else $error("estimator: EWMA state left the range between its state and input");
`endif

endmodule
