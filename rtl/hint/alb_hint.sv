// Issue hints: judged windows in a shifting schedule vector, the stretch allowance and counters.
module alb_hint
  import alb_pkg::*;
#(
    parameter int unsigned ALLOW_CYCLES = HINT_ALLOW_CYCLES,
    parameter int unsigned LEAD_W = HINT_LEAD_W,
    parameter int unsigned HOLD_W = HINT_HOLD_W,
    parameter int unsigned VEC_W = HINT_VEC_W,
    parameter int unsigned CNT_W = HINT_CNT_W
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // HINT PORT
    input  logic                                      i_hint_valid,
    input  logic         [     LEAD_W-1:0]            i_hint_lead,
    input  logic         [HINT_STEP_W-1:0]            i_hint_step,
    // ACTIVE CONFIGURATION
    input  logic                                      i_cfg_en,
    input  logic         [HINT_STEP_W-1:0]            i_cfg_step_min,
    input  pstate_t                                   i_cfg_pstate_min,
    input  logic         [ HINT_PRE_W-1:0]            i_cfg_pre,
    input  logic         [     HOLD_W-1:0]            i_cfg_hold_m1,
    input  logic         [HINT_DUTY_W-1:0]            i_cfg_duty_max,
    // CLUSTER STATE
    input  logic                                      i_clk_gate,
    input  pstate_t                                   i_settled,
    input  pstate_t                                   i_cmd,
    input  droop_level_t                              i_droop_level,
    // COUNTER CONTROL
    input  logic                                      i_cnt_freeze,
    input  logic                                      i_cnt_clear,
    // OUTPUTS
    output logic                                      o_pre_stretch,
    output logic         [HINT_DUTY_W-1:0]            o_allow_left,
    output logic         [HINT_DUTY_W-1:0]            o_duty_max,
    output logic         [ N_HINT_CNT-1:0][CNT_W-1:0] o_cnt,
    output logic         [ N_HINT_CNT-1:0]            o_cnt_ovf,
    output evt_t                                      o_evt,
    output logic                                      o_sts_ovf,
    output logic                                      o_sts_clip
);

  // The charge stage is one cycle ahead of o_pre_stretch, so window offsets are counted from it.
  localparam int unsigned CHARGE = HINT_DELAY - 1;
  localparam int unsigned LEAD_MAX = (1 << LEAD_W) - 1;
  localparam int unsigned HOLD_M1_MAX = (1 << HOLD_W) - 1;
  localparam int unsigned END_MAX = LEAD_MAX + HOLD_M1_MAX - CHARGE;  // latest offset, 60
  localparam int unsigned FIELD_W = (LEAD_W > HOLD_W) ? LEAD_W : HOLD_W;
  localparam int unsigned SUM_W = ((FIELD_W > HINT_PRE_W) ? FIELD_W : HINT_PRE_W) + 2;
  localparam int unsigned OFS_W = $clog2(VEC_W);
  localparam int unsigned POP_W = $clog2(VEC_W + 1);
  localparam int unsigned PHASE_W = $clog2(ALLOW_CYCLES);
  localparam int unsigned CLIP_W = $clog2(ALLOW_CYCLES + 1);
  localparam int unsigned DIFF_W = ((HINT_DUTY_W > POP_W) ? HINT_DUTY_W : POP_W) + 1;

  typedef logic [VEC_W-1:0] vec_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [OFS_W-1:0] ofs_t;
  typedef logic [POP_W-1:0] pop_t;
  typedef logic [HINT_DUTY_W-1:0] duty_t;

  localparam int unsigned POP_LEVELS = $clog2(VEC_W);
  localparam int unsigned POP_LEAVES = 1 << POP_LEVELS;

  // Balanced adder tree, so the count is about six adder delays deep for 64 bits
  function automatic pop_t popcount(input vec_t bits);
    pop_t [POP_LEVELS:0][POP_LEAVES-1:0] sum;
    sum = '0;
    for (int unsigned k = 0; k < VEC_W; k++) sum[0][k] = pop_t'(bits[k]);
    for (int unsigned level = 1; level <= POP_LEVELS; level++) begin
      for (int unsigned k = 0; k < (POP_LEAVES >> level); k++) begin
        sum[level][k] = sum[level-1][2*k] + sum[level-1][2*k+1];
      end
    end
    return sum[POP_LEVELS][0];
  endfunction

  // SAMPLE STAGE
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

  // JUDGING STAGE
  logic judged;
  logic gated;
  logic low_pstate;
  logic small_step;
  logic late;
  sum_t lead_hold;  // L + HOLD - 1
  sum_t lead_pre;  // L - PRE when L >= PRE + D
  logic early;
  ofs_t win_first;
  ofs_t win_last;
  vec_t mask;

  assign judged     = hint_valid_r && i_cfg_en;
  assign gated      = i_clk_gate;
  assign low_pstate = (i_settled < i_cfg_pstate_min) && (i_cmd < i_cfg_pstate_min);
  assign small_step = hint_step_r < i_cfg_step_min;
  assign lead_hold  = sum_t'(hint_lead_r) + sum_t'(i_cfg_hold_m1);
  assign late       = lead_hold < sum_t'(HINT_DELAY);
  assign early      = sum_t'(hint_lead_r) >= sum_t'(i_cfg_pre) + sum_t'(HINT_DELAY);
  assign lead_pre   = sum_t'(hint_lead_r) - sum_t'(i_cfg_pre);
  assign win_first  = early ? ofs_t'(lead_pre - sum_t'(CHARGE)) : ofs_t'(1);
  assign win_last   = ofs_t'(lead_hold - sum_t'(CHARGE));

  always_comb begin
    for (int unsigned k = 0; k < VEC_W; k++) begin
      mask[k] = (ofs_t'(k) >= win_first) && (ofs_t'(k) <= win_last);
    end
  end

  logic judged_q;
  logic gated_q;
  logic pstate_q;
  logic step_q;
  logic late_q;
  logic window_q;  // passed every test that needs no schedule
  vec_t mask_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judged_q <= 1'b0;
      gated_q  <= 1'b0;
      pstate_q <= 1'b0;
      step_q   <= 1'b0;
      late_q   <= 1'b0;
      window_q <= 1'b0;
      mask_q   <= '0;
    end else begin
      judged_q <= judged;
      gated_q  <= judged && gated;
      pstate_q <= judged && !gated && low_pstate;
      step_q   <= judged && !gated && !low_pstate && small_step;
      late_q   <= judged && !gated && !low_pstate && !small_step && late;
      window_q <= judged && !gated && !low_pstate && !small_step && !late;
      mask_q   <= mask;
    end
  end

  // ALLOWANCE PHASE
  logic [PHASE_W-1:0] phase_r;
  logic               win_start_r;
  logic               win_end;

  assign win_end = phase_r == PHASE_W'(ALLOW_CYCLES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= '0;
      win_start_r <= 1'b1;
    end else begin
      phase_r     <= win_end ? '0 : phase_r + 1'b1;
      win_start_r <= win_end;
    end
  end

  // CHARGE STAGE
  // This stage is a loop through the vector, so it cannot be split. The sign of AL - n gives
  // the fit and its value the next AL, so one subtract follows the popcount.
  vec_t               vec_r;
  duty_t              al_r;
  duty_t              duty_r;
  duty_t              allow;
  duty_t              duty_force;
  vec_t               fresh;
  pop_t               fresh_cnt;
  logic  [DIFF_W-1:0] allow_diff;
  logic               fits;
  logic               any_fresh;
  logic               taken;
  logic               absorbed;
  logic               clipped;
  vec_t               vec_nxt;

  assign allow      = win_start_r ? i_cfg_duty_max : al_r;
  assign duty_force = win_start_r ? i_cfg_duty_max : duty_r;
  assign fresh      = mask_q & ~vec_r;
  assign fresh_cnt  = popcount(fresh);
  assign any_fresh  = |fresh;
  assign allow_diff = DIFF_W'(allow) - DIFF_W'(fresh_cnt);
  assign fits       = !allow_diff[DIFF_W-1];
  assign taken      = window_q && any_fresh && fits;
  assign absorbed   = window_q && !any_fresh;
  assign clipped    = window_q && any_fresh && !fits;
  assign vec_nxt    = (vec_r | (taken ? fresh : '0)) >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_r  <= '0;
      al_r   <= '0;
      duty_r <= '0;
    end else begin
      vec_r  <= vec_nxt;
      al_r   <= taken ? duty_t'(allow_diff) : allow;
      duty_r <= duty_force;
    end
  end

  assign o_pre_stretch = vec_r[0];
  assign o_allow_left  = allow;
  assign o_duty_max    = duty_force;

  // CLIP EVENT
  logic [CLIP_W-1:0] clip_cnt_r;
  logic [CLIP_W-1:0] clip_total;
  logic              clip_prev_r;  // the window before had clips
  logic              clip_evt_r;
  logic [CLIP_W-1:0] clip_data_r;

  assign clip_total = clipped ? clip_cnt_r + 1'b1 : clip_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_cnt_r  <= '0;
      clip_prev_r <= 1'b0;
      clip_evt_r  <= 1'b0;
      clip_data_r <= '0;
    end else begin
      clip_evt_r <= win_end && (clip_total != '0) && !clip_prev_r;
      if (win_end) begin
        clip_cnt_r  <= '0;
        clip_prev_r <= clip_total != '0;
        clip_data_r <= clip_total;
      end else begin
        clip_cnt_r <= clip_total;
      end
    end
  end

  always_comb begin
    o_evt       = '0;
    o_evt.valid = clip_evt_r;
    o_evt.code  = EVT_HINT_CLIP;
    o_evt.data  = EVT_DATA_W'(clip_data_r);
  end

  assign o_sts_clip = clip_evt_r;

  // COUNTERS
  logic                  droop_on_r;
  logic                  droop_entry;
  logic [N_HINT_CNT-1:0] cnt_event;

  assign droop_entry = (i_droop_level != '0) && !droop_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) droop_on_r <= 1'b0;
    else droop_on_r <= i_droop_level != '0;
  end

  always_comb begin
    cnt_event                  = '0;
    cnt_event[HCNT_VALID]      = judged_q;
    cnt_event[HCNT_TAKEN]      = taken;
    cnt_event[HCNT_ABSORBED]   = absorbed;
    cnt_event[HCNT_LATE]       = late_q;
    cnt_event[HCNT_GATED]      = gated_q;
    cnt_event[HCNT_PSTATE]     = pstate_q;
    cnt_event[HCNT_STEP]       = step_q;
    cnt_event[HCNT_CLIPPED]    = clipped;
    cnt_event[HCNT_PRE_CYCLES] = o_pre_stretch;
    cnt_event[HCNT_DROOP_PRE]  = droop_entry && o_pre_stretch;
    cnt_event[HCNT_DROOP_BARE] = droop_entry && !o_pre_stretch;
  end

  alb_hint_cnt #(
      .N    (N_HINT_CNT),
      .WIDTH(CNT_W)
  ) u_cnt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_inc   (i_cnt_freeze ? '0 : cnt_event),
      .i_clear (i_cnt_clear),
      .o_value (o_cnt),
      .o_ovf   (o_cnt_ovf),
      .o_ovf_up(o_sts_ovf)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  if (VEC_W <= END_MAX) begin : g_vec_too_short
    $error("alb_hint: VEC_W must exceed the latest window offset");
  end
  if (ALLOW_CYCLES <= END_MAX) begin : g_window_too_short
    $error("alb_hint: ALLOW_CYCLES must exceed the latest window offset");
  end

  localparam int unsigned BOUND_W = ((HINT_DUTY_W > PHASE_W) ? HINT_DUTY_W : PHASE_W) + 2;

  // Taken windows by age, rebuilt from the offsets rather than the mask
  ofs_t first_q;
  ofs_t last_q;
  logic [END_MAX:1] shadow_taken_q;
  ofs_t [END_MAX:1] shadow_first_q;
  ofs_t [END_MAX:1] shadow_last_q;
  logic shadow_cover;

  always_comb begin
    shadow_cover = 1'b0;
    for (int unsigned age = 1; age <= END_MAX; age++) begin
      if (shadow_taken_q[age] && ofs_t'(age) >= shadow_first_q[age] &&
          ofs_t'(age) <= shadow_last_q[age])
        shadow_cover = 1'b1;
    end
  end

  // Stretched cycles in the allowance window, with its own phase count
  logic [PHASE_W-1:0] shadow_phase_q;
  duty_t shadow_duty_q;
  logic [PHASE_W:0] shadow_used_q;
  duty_t shadow_duty;
  logic [PHASE_W:0] shadow_used;

  assign shadow_duty = (shadow_phase_q == '0) ? i_cfg_duty_max : shadow_duty_q;
  assign shadow_used = ((shadow_phase_q == '0) ? '0 : shadow_used_q) + (PHASE_W + 1)'(o_pre_stretch);

  always_ff @(posedge i_clk) begin
    first_q <= win_first;
    last_q  <= win_last;
    if (!i_rst_n) begin
      shadow_taken_q <= '0;
      shadow_first_q <= '0;
      shadow_last_q  <= '0;
      shadow_phase_q <= '0;
      shadow_duty_q  <= '0;
      shadow_used_q  <= '0;
    end else begin
      shadow_taken_q <= {shadow_taken_q[END_MAX-1:1], taken};
      shadow_first_q[1] <= first_q;
      shadow_last_q[1] <= last_q;
      for (int unsigned age = 2; age <= END_MAX; age++) begin
        shadow_first_q[age] <= shadow_first_q[age-1];
        shadow_last_q[age]  <= shadow_last_q[age-1];
      end
      shadow_phase_q <= (shadow_phase_q == PHASE_W'(ALLOW_CYCLES - 1)) ? '0 : shadow_phase_q + 1'b1;
      shadow_duty_q <= shadow_duty;
      shadow_used_q <= shadow_used;
    end
  end

  a_vec_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> vec_r == '0)
  else $error("hint: schedule vector not cleared by reset");

  a_stretch_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pre_stretch |-> shadow_cover)
  else $error("hint: o_pre_stretch high outside every taken window");

  a_window_stretched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_cover |-> o_pre_stretch)
  else $error("hint: o_pre_stretch low inside a taken window");

  a_vec_beyond_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_r[VEC_W-1:END_MAX] == '0)
  else $error("hint: schedule vector holds a cycle past the latest window end");

  a_charge_within_allowance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken |-> DIFF_W'(fresh_cnt) <= DIFF_W'(allow))
  else $error("hint: charge above the allowance left");

  a_allowance_within_duty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) allow <= duty_force)
  else $error("hint: allowance left above the DUTY_MAX in force");

  a_duty_taken_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) duty_force == shadow_duty)
  else $error("hint: DUTY_MAX in force changed inside an allowance window");

  a_allowance_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      BOUND_W'(shadow_used) <= BOUND_W'(shadow_duty) + BOUND_W'(END_MAX))
  else $error("hint: stretched cycles of an allowance window above DUTY_MAX + %0d", END_MAX);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) judged_q |-> $onehot(
      {gated_q, pstate_q, step_q, late_q, taken, absorbed, clipped}
  ))
  else $error("hint: a judged hint without exactly one outcome");

  a_no_outcome_unjudged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !judged_q |-> {gated_q, pstate_q, step_q, late_q, window_q} == '0)
  else $error("hint: an outcome without a judged hint");

  a_clip_event_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt.valid |-> win_start_r && o_evt.data != '0)
  else $error("hint: HINT_CLIP away from an allowance window start or with no clips");
`endif

endmodule
