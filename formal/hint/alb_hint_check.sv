// Hint schedule and allowance judge, built from the unit's inputs alone.
module alb_hint_check
  import alb_pkg::*;
#(
    parameter int unsigned ALLOW_CYCLES = HINT_ALLOW_CYCLES,
    parameter int unsigned LEAD_W       = HINT_LEAD_W,
    parameter int unsigned HOLD_W       = HINT_HOLD_W
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_hint_valid,
    input logic    [     LEAD_W-1:0] i_hint_lead,
    input logic    [HINT_STEP_W-1:0] i_hint_step,
    input logic                      i_cfg_en,
    input logic    [HINT_STEP_W-1:0] i_cfg_step_min,
    input pstate_t                   i_cfg_pstate_min,
    input logic    [ HINT_PRE_W-1:0] i_cfg_pre,
    input logic    [     HOLD_W-1:0] i_cfg_hold_m1,
    input logic    [HINT_DUTY_W-1:0] i_cfg_duty_max,
    input logic                      i_clk_gate,
    input pstate_t                   i_settled,
    input pstate_t                   i_cmd,
    input logic                      o_pre_stretch,
    input logic    [HINT_DUTY_W-1:0] o_allow_left,
    input logic    [HINT_DUTY_W-1:0] o_duty_max
);

  localparam int unsigned LEAD_MAX = (1 << LEAD_W) - 1;
  localparam int unsigned HOLD_MAX = 1 << HOLD_W;
  localparam int unsigned TAIL = LEAD_MAX + HOLD_MAX - HINT_DELAY;  // latest cycle after a charge
  localparam int unsigned SCHED_W = LEAD_MAX + HOLD_MAX;
  localparam int unsigned WIDEST = (LEAD_W > HOLD_W) ? LEAD_W : HOLD_W;
  localparam int unsigned OFFSET_W = ((WIDEST > HINT_PRE_W) ? WIDEST : HINT_PRE_W) + 2;
  localparam int unsigned COUNT_W = $clog2(SCHED_W + 1);
  localparam int unsigned PHASE_W = $clog2(ALLOW_CYCLES);
  localparam int unsigned WIN_CNT_W = $clog2(ALLOW_CYCLES + 1);
  localparam int unsigned DUTY_W = HINT_DUTY_W;
  localparam int unsigned BOUND_W = DUTY_W + 2;

  typedef logic [SCHED_W-1:0] sched_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  // HINT OF THE CYCLE BEFORE
  // A hint in a reset cycle is dropped with the register.
  logic                   hint_valid_r;
  logic [     LEAD_W-1:0] hint_lead_r;
  logic [HINT_STEP_W-1:0] hint_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hint_valid_r <= 1'b0;
      hint_lead_r  <= '0;
      hint_step_r  <= '0;
    end else begin
      hint_valid_r <= i_hint_valid;
      hint_lead_r  <= i_hint_lead;
      hint_step_r  <= i_hint_step;
    end
  end

  // JUDGE
  // Judged one cycle after the port with the values of that cycle. Offsets count from the
  // hint's own cycle h, and the mask is laid out from the charge cycle h+2 on.
  offset_t lead;
  offset_t hold;
  offset_t win_start;
  offset_t win_end;
  logic    refused;
  logic    late;
  sched_t  mask;

  assign lead = offset_t'(hint_lead_r);
  assign hold = offset_t'(i_cfg_hold_m1) + 1'b1;
  assign win_end = lead + hold - 1'b1;
  assign win_start = (lead >= offset_t'(i_cfg_pre) + offset_t'(HINT_DELAY)) ?
      lead - offset_t'(i_cfg_pre) : offset_t'(HINT_DELAY);

  always_comb begin
    refused = !i_cfg_en || i_clk_gate ||
        (i_settled < i_cfg_pstate_min && i_cmd < i_cfg_pstate_min) || hint_step_r < i_cfg_step_min;
    late = win_end < win_start;
    mask = '0;
    for (int unsigned k = 0; k < SCHED_W; k++) begin
      if (offset_t'(k + 2) >= win_start && offset_t'(k + 2) <= win_end) mask[k] = 1'b1;
    end
  end

  logic   cand_r;
  sched_t cand_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r      <= 1'b0;
      cand_mask_r <= '0;
    end else begin
      cand_r      <= hint_valid_r && !refused && !late;
      cand_mask_r <= mask;
    end
  end

  // ALLOWANCE AND CHARGE
  // Bit k of sched_r is the cycle k cycles ahead of this one.
  logic   [PHASE_W-1:0] phase_r;
  logic   [ DUTY_W-1:0] left_r;
  sched_t               sched_r;
  sched_t               fresh;
  logic   [COUNT_W-1:0] fresh_count;
  logic   [ DUTY_W-1:0] left;
  logic                 win_first;
  logic                 take;
  logic                 clip;

  assign win_first = phase_r == '0;
  assign left = win_first ? i_cfg_duty_max : left_r;
  assign fresh = cand_mask_r & ~sched_r;
  assign fresh_count = COUNT_W'($countones(fresh));
  assign take = cand_r && fresh_count != '0 && BOUND_W'(fresh_count) <= BOUND_W'(left);
  assign clip = cand_r && fresh_count != '0 && !take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      left_r  <= '0;
      sched_r <= '0;
    end else begin
      phase_r <= (phase_r == PHASE_W'(ALLOW_CYCLES - 1)) ? '0 : phase_r + 1'b1;
      left_r  <= take ? left - DUTY_W'(fresh_count) : left;
      sched_r <= (sched_r | (take ? cand_mask_r : '0)) >> 1;
    end
  end

  // STRETCH COUNT PER ALLOWANCE WINDOW
  // Counted from the output alone, against the DUTY_MAX of the window's first cycle.
  logic [WIN_CNT_W-1:0] win_count_r;
  logic [   DUTY_W-1:0] win_duty_r;
  logic [WIN_CNT_W-1:0] win_count;
  logic [   DUTY_W-1:0] win_duty;

  assign win_count = (win_first ? '0 : win_count_r) + WIN_CNT_W'(o_pre_stretch);
  assign win_duty  = win_first ? i_cfg_duty_max : win_duty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_count_r <= '0;
      win_duty_r  <= '0;
    end else begin
      win_count_r <= win_count;
      win_duty_r  <= win_duty;
    end
  end

  // PROPERTIES
  // The first cycle of a run precedes every reset edge, so nothing is compared in it. The
  // testbench and the proof harness both hold reset in that cycle.
  logic first_r = 1'b1;
  logic alive_r;
  logic pre_q;
  logic ok_only_window;
  logic ok_whole_window;
  logic ok_bound;
  logic ok_allow_left;
  logic ok_duty_max;

  always @(posedge i_clk) first_r <= 1'b0;

  always_ff @(posedge i_clk) begin
    alive_r <= i_rst_n;
    pre_q   <= o_pre_stretch;
  end

  always_comb begin
    ok_only_window = first_r || !o_pre_stretch || sched_r[0];
    ok_whole_window = first_r || !sched_r[0] || o_pre_stretch;
    ok_bound = first_r || !i_rst_n || BOUND_W'(win_count) <= BOUND_W'(win_duty) + BOUND_W'(TAIL);
    ok_allow_left = first_r || !i_rst_n || o_allow_left == left;
    ok_duty_max = first_r || !i_rst_n || o_duty_max == win_duty;
  end

`ifdef FORMAL
  // FORMAL FORM
  always @(posedge i_clk) begin
    f_only_window : assert (ok_only_window);
    f_whole_window : assert (ok_whole_window);
    f_allow_bound : assert (ok_bound);
    f_allow_left : assert (ok_allow_left);
    f_duty_max : assert (ok_duty_max);
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (i_rst_n && alive_r) begin
      c_taken : cover (take);
      c_clipped : cover (clip);
      c_absorbed : cover (cand_r && fresh_count == '0);
      c_across_window : cover (win_first && o_pre_stretch && pre_q);
      c_above_duty : cover (BOUND_W'(win_count) > BOUND_W'(win_duty) + 1'b1);
    end
  end
`else
  // SIMULATION FORM
  a_only_window :
  assert property (@(posedge i_clk) ok_only_window)
  else $error("hint check: o_pre_stretch high outside every taken window");

  a_whole_window :
  assert property (@(posedge i_clk) ok_whole_window)
  else $error("hint check: o_pre_stretch low inside a taken window");

  a_allow_left :
  assert property (@(posedge i_clk) ok_allow_left)
  else $error("hint check: allowance left %0d, expected %0d", o_allow_left, left);

  a_duty_max :
  assert property (@(posedge i_clk) ok_duty_max)
  else $error("hint check: DUTY_MAX in force %0d, expected %0d", o_duty_max, win_duty);

  a_allow_bound :
  assert property (@(posedge i_clk) ok_bound)
  else
    $error(
        "hint check: %0d stretched cycles in an allowance window, bound %0d + %0d",
        win_count,
        win_duty,
        TAIL
    );

  // Counts of reached cases for the testbench's end-of-run check
  int unsigned seen_taken;
  int unsigned seen_clipped;
  int unsigned seen_absorbed;
  int unsigned seen_across;
  int unsigned seen_above_duty;

  initial begin
    seen_taken      = 0;
    seen_clipped    = 0;
    seen_absorbed   = 0;
    seen_across     = 0;
    seen_above_duty = 0;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && alive_r) begin
      if (take) seen_taken++;
      if (clip) seen_clipped++;
      if (cand_r && fresh_count == '0) seen_absorbed++;
      if (win_first && o_pre_stretch && pre_q) seen_across++;
      if (BOUND_W'(win_count) > BOUND_W'(win_duty) + 1'b1) seen_above_duty++;
    end
  end
`endif

endmodule
