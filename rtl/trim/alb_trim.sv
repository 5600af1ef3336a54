// Vmin trim: requested trims from window headroom, clean counts, rises, backoffs and clears.
module alb_trim
  import alb_pkg::*;
#(
    parameter int unsigned CNT_W = TRIM_CNT_W
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // ACTIVE CONFIGURATION
    input  trim_cfg_t                       i_cfg,
    input  logic                            i_hint_en,
    input  logic          [HINT_DUTY_W-1:0] i_duty_max,
    // MARGIN CODES AND DROOP
    input  margin_codes_t                   i_code,
    input  logic                            i_code_valid,
    input  droop_level_t                    i_droop_level,
    input  logic                            i_pre_stretch,
    // SCHEDULE
    input  logic                            i_win_start,
    input  logic                            i_slot_bnd,
    input  logic                            i_slot_cap,
    input  logic                            i_slot_cmd,
    // SEQUENCER
    input  logic                            i_busy,
    input  pstate_t                         i_settled,
    input  logic                            i_clk_gate,
    input  trim_seq_t                       i_seq,
    // COMMAND REGISTER
    input  pstate_t                         i_cmd,
    input  logic          [   REASON_W-1:0] i_cmd_reason,
    // TEMPERATURE
    input  logic                            i_stale,
    input  temp_t                           i_temp,
    // COUNTER CONTROL
    input  logic                            i_cnt_freeze,
    input  logic                            i_cnt_clear,
    // OUTPUTS
    output trim_vec_t                       o_trim,
    output trim_stat_t                      o_stat,
    output evt_t                            o_evt
);

  localparam int unsigned POP_W = $clog2(MARGIN_CODE_W + 1);
  localparam int unsigned FIRST_ACTIVE = 2;
  localparam int unsigned QUIET_W = TRIM_BLANK_W;
  localparam int unsigned CLEAN_MAX = (1 << TRIM_CLEAN_W) - 1;
  localparam int unsigned DUTY_RESET = 80;  // reset DUTY_MAX of HINT_DUTY
  localparam headroom_t H_TOP = headroom_t'((1 << (HEADROOM_W - 1)) - 1);  // no monitor counted

  localparam int unsigned POP_LEVELS = $clog2(MARGIN_CODE_W);

  typedef logic [TRIM_CLEAN_W-1:0] clean_t;
  typedef logic [QUIET_W-1:0] quiet_t;
  typedef logic [MARGIN_CODE_W-1:0] code_t;

  // Balanced adder tree
  function automatic logic [POP_W-1:0] popcount(input code_t bits);
    logic [POP_LEVELS:0][MARGIN_CODE_W-1:0][POP_W-1:0] sum;
    sum = '0;
    for (int unsigned b = 0; b < MARGIN_CODE_W; b++) sum[0][b] = POP_W'(bits[b]);
    for (int unsigned level = 1; level <= POP_LEVELS; level++) begin
      for (int unsigned b = 0; b < (MARGIN_CODE_W >> level); b++) begin
        sum[level][b] = sum[level-1][2*b] + sum[level-1][2*b+1];
      end
    end
    return sum[POP_LEVELS][0];
  endfunction

  function automatic headroom_t hmin(input headroom_t a, input headroom_t b);
    return (a < b) ? a : b;
  endfunction

  // HEADROOM PER MONITOR
  // The minimum over the monitors is left to the next stage, so the popcount and subtract stand
  // alone in this one. The window decision compares the last cycle's four headrooms directly.
  headroom_t [N_MARGIN-1:0] hs_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < N_MARGIN; s++) begin
      if (!i_rst_n) begin
        hs_r[s] <= H_TOP;
      end else if (i_code_valid && i_cfg.mask[s]) begin
        hs_r[s] <= headroom_t'({1'b0, popcount(i_code[s])}) - headroom_t'({1'b0, i_cfg.target[s]});
      end else begin
        hs_r[s] <= H_TOP;
      end
    end
  end

  // CYCLE CONDITIONS
  // Two stages, so that in every cycle they describe the same cycle as hs_r.
  typedef struct packed {
    logic    en;
    logic    ungated;
    logic    busy;
    logic    calm;  // L 0, no pre-stretch, temperature fresh
    pstate_t settled;
  } cond_t;

  cond_t cond_now;
  cond_t cond_q;
  cond_t cond_r;

  always_comb begin
    cond_now.en      = i_cfg.en;
    cond_now.ungated = !i_clk_gate;
    cond_now.busy    = i_busy;
    cond_now.calm    = (i_droop_level == '0) && !i_pre_stretch && !i_stale;
    cond_now.settled = i_settled;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cond_q <= '0;
      cond_r <= '0;
    end else begin
      cond_q <= cond_now;
      cond_r <= cond_q;
    end
  end

  // WINDOW GRID
  logic win_seen_r;  // a window start has been seen
  logic win_next_r;  // cycle after a window start, which restarts the accumulators
  logic win_dec_r;  // the same, with a whole window before it

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_seen_r <= 1'b0;
      win_next_r <= 1'b0;
      win_dec_r  <= 1'b0;
    end else begin
      win_seen_r <= win_seen_r || i_win_start;
      win_next_r <= i_win_start;
      win_dec_r  <= i_win_start && win_seen_r;
    end
  end

  // WINDOW ACCUMULATORS
  headroom_t h_last;
  headroom_t acc_h_r;
  logic      acc_first_r;
  logic      acc_en_r;
  logic      acc_ungated_r;
  logic      acc_busy_r;
  logic      acc_calm_r;
  logic      acc_same_r;
  pstate_t   acc_state_r;
  logic      same_last;

  assign h_last = hmin(hmin(hs_r[0], hs_r[1]), hmin(hs_r[2], hs_r[3]));
  assign same_last = acc_same_r && (acc_first_r || acc_state_r == cond_r.settled);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || win_next_r) begin
      acc_h_r       <= H_TOP;
      acc_first_r   <= 1'b1;
      acc_en_r      <= 1'b1;
      acc_ungated_r <= 1'b1;
      acc_busy_r    <= 1'b0;
      acc_calm_r    <= 1'b1;
      acc_same_r    <= 1'b1;
      acc_state_r   <= '0;
    end else begin
      acc_h_r       <= hmin(acc_h_r, h_last);
      acc_first_r   <= 1'b0;
      acc_en_r      <= acc_en_r && cond_r.en;
      acc_ungated_r <= acc_ungated_r && cond_r.ungated;
      acc_busy_r    <= acc_busy_r || cond_r.busy;
      acc_calm_r    <= acc_calm_r && cond_r.calm;
      acc_same_r    <= same_last;
      acc_state_r   <= cond_r.settled;
    end
  end

  // WINDOW DECISION
  // In E_w+1 the accumulators hold the cycles of window w up to its second last and hs_r and
  // cond_r its last. The headroom tests look at both without forming H_w.
  quiet_t  quiet_r;
  logic    win_busy;
  logic    win_at;
  logic    win_fall;
  logic    win_clean;
  logic    h_below_zero;
  logic    h_above_hyst;
  pstate_t win_state;

  headroom_t hyst;

  assign hyst = headroom_t'({1'b0, i_cfg.up_hyst});

  always_comb begin
    h_below_zero = acc_h_r < 0;
    h_above_hyst = acc_h_r >= hyst;
    for (int unsigned s = 0; s < N_MARGIN; s++) begin
      if (hs_r[s] < 0) h_below_zero = 1'b1;
      if (hs_r[s] < hyst) h_above_hyst = 1'b0;
    end
  end

  assign win_state = cond_r.settled;
  assign win_busy = acc_busy_r || cond_r.busy;
  assign win_at = win_dec_r && i_cfg.en && acc_en_r && cond_r.en && same_last &&
      (win_state >= pstate_t'(FIRST_ACTIVE)) && acc_ungated_r && cond_r.ungated && !win_busy &&
      (quiet_r >= i_cfg.blank);
  assign win_fall = win_at && h_below_zero;
  assign win_clean = win_at && !h_below_zero && acc_calm_r && cond_r.calm && h_above_hyst;

  // Whole windows since the latest busy cycle. Windows before the first count as quiet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else if (i_win_start && !win_seen_r) begin
      quiet_r <= '1;
    end else if (win_dec_r) begin
      if (win_busy) quiet_r <= '0;
      else if (quiet_r != '1) quiet_r <= quiet_r + 1'b1;
    end
  end

  // DROOP RISE AND BACKOFF
  droop_level_t                   lvl_prev_r;
  logic                           droop_rise;
  logic                           backoff;
  logic                           backoff_all;  // level 2 or 3 clears the trim
  pstate_t                        back_state;
  logic         [TRIM_HOLD_W-1:0] hold_r;

  assign droop_rise = i_droop_level > lvl_prev_r;
  assign back_state = i_seq.target;
  assign backoff = droop_rise && i_cfg.en && (back_state >= pstate_t'(FIRST_ACTIVE));
  assign backoff_all = i_droop_level >= droop_level_t'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lvl_prev_r <= '0;
    else lvl_prev_r <= i_droop_level;
  end

  // Hold-off count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_cfg.en) begin
      hold_r <= '0;
    end else if (backoff) begin
      hold_r <= i_cfg.holdoff;
    end else if (i_win_start && hold_r != '0) begin
      hold_r <= hold_r - 1'b1;
    end
  end

  // CAP TICK
  logic cap_kind_r;
  logic cap_tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cap_kind_r <= 1'b0;
    else if (i_slot_bnd) cap_kind_r <= i_slot_cap;
  end

  assign cap_tick = i_slot_cmd && cap_kind_r;

  // STAY COUNT
  // Cap ticks in a row at one settled P-state, counted at every tick whatever else holds.
  typedef logic [TRIM_STAY_W-1:0] stay_t;

  localparam stay_t STAY_FULL = stay_t'(TRIM_STAY);

  stay_t   stay_r;
  stay_t   stay_now;
  pstate_t stay_state_r;
  logic    leave_ok;
  logic    cap_bound;

  assign stay_now = (i_settled != stay_state_r) ? stay_t'(1) :
      (stay_r == STAY_FULL) ? STAY_FULL : stay_r + 1'b1;
  assign leave_ok = (i_cmd != i_settled) || (stay_now == STAY_FULL);
  assign cap_bound = i_cmd_reason == REASON_W'(RSN_CAP);

  // GLOBAL CLEARS
  logic                   hint_en_prev_r;
  logic [HINT_DUTY_W-1:0] duty_prev_r;
  logic                   clear_all;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hint_en_prev_r <= 1'b0;
      duty_prev_r    <= HINT_DUTY_W'(DUTY_RESET);
    end else begin
      hint_en_prev_r <= i_hint_en;
      duty_prev_r    <= i_duty_max;
    end
  end

  assign clear_all = !i_cfg.en || (hint_en_prev_r && !i_hint_en) || (i_duty_max < duty_prev_r) ||
      i_stale || i_seq.adopt;

  // PER STATE
  trim_vec_t                          t_r;
  clean_t    [N_PSTATE-1:0]           n_r;
  temp_t     [N_PSTATE-1:0]           tt_r;
  trim_t     [N_PSTATE-1:0]           bound;
  logic      [N_PSTATE-1:0]           clear_k;
  logic      [N_PSTATE-1:0]           fall_k;
  logic      [N_PSTATE-1:0]           step_k;
  logic      [N_PSTATE-1:0]           back_k;
  logic      [N_PSTATE-1:0]           rise_k;
  logic      [N_PSTATE-1:0]           adjacent_ok;
  trim_vec_t                          t_nxt;
  clean_t    [N_PSTATE-1:0]           n_nxt;
  logic      [N_PSTATE-1:0][ VID_W:0] room;
  logic      [N_PSTATE-1:0][TEMP_W:0] temp_diff;
  logic      [N_PSTATE-1:0][TRIM_W:0] sub;
  logic      [N_PSTATE-1:0]           band;
  trim_t                              back_step;
  clean_t                             clean_min;
  logic                               rise_ok;

  assign back_step = backoff_all ? '1 : i_cfg.backoff;
  assign clean_min = (i_cfg.clean == '0) ? clean_t'(1) : i_cfg.clean;

  // Every condition of a rise but those of the state itself
  assign rise_ok = cap_tick && i_cfg.en && !i_busy && (i_droop_level == '0) && !i_stale &&
      (hold_r == '0) && (i_settled >= pstate_t'(FIRST_ACTIVE)) && leave_ok;

  // Under a cap decision a rise keeps t_k at most one above t_(k+1)
  always_comb begin
    adjacent_ok[N_PSTATE-1] = 1'b1;
    for (int unsigned k = 0; k < N_PSTATE - 1; k++) begin
      adjacent_ok[k] = !cap_bound || (t_r[k] <= t_r[k+1]);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < N_PSTATE; k++) begin
      // Bound of the cycle
      room[k] = {1'b0, i_seq.vid[k]} - {1'b0, i_cfg.vid_min};
      if (room[k][VID_W]) bound[k] = '0;
      else if (room[k][VID_W-1:0] < VID_W'(i_cfg.max)) bound[k] = trim_t'(room[k]);
      else bound[k] = i_cfg.max;

      // Temperature band
      temp_diff[k] = (i_temp >= tt_r[k]) ? {1'b0, i_temp} - {1'b0, tt_r[k]} :
          {1'b0, tt_r[k]} - {1'b0, i_temp};
      band[k] = (t_r[k] != '0) && (temp_diff[k] > {1'b0, i_cfg.temp_band});

      // Causes
      clear_k[k] = clear_all || band[k];
      fall_k[k] = win_fall && (win_state == pstate_t'(k));
      step_k[k] = win_at && !win_fall && (win_state == pstate_t'(k));
      back_k[k] = backoff && (back_state == pstate_t'(k));
      rise_k[k]  = rise_ok && (i_settled == pstate_t'(k)) && (i_seq.in_force[k] == t_r[k]) &&
          (n_r[k] >= clean_min) && (t_r[k] < bound[k]) && adjacent_ok[k] && !clear_k[k] &&
          !fall_k[k] && !back_k[k];

      // Combined by the priority of the clears
      sub[k] = (TRIM_W + 1)'(fall_k[k]) + (back_k[k] ? {1'b0, back_step} : '0);
      if (clear_k[k] || (back_k[k] && backoff_all)) t_nxt[k] = '0;
      else if (rise_k[k]) t_nxt[k] = t_r[k] + 1'b1;
      else if ({1'b0, t_r[k]} > sub[k]) t_nxt[k] = t_r[k] - trim_t'(sub[k]);
      else t_nxt[k] = '0;
      if (t_nxt[k] > bound[k]) t_nxt[k] = bound[k];

      // A rise restarts the count even when its window ends in the same cycle
      if (clear_k[k] || fall_k[k] || back_k[k] || rise_k[k]) n_nxt[k] = '0;
      else if (step_k[k] && !win_clean) n_nxt[k] = '0;
      else if (step_k[k] && n_r[k] != clean_t'(CLEAN_MAX)) n_nxt[k] = n_r[k] + 1'b1;
      else n_nxt[k] = n_r[k];

      if (k < FIRST_ACTIVE) begin
        t_nxt[k] = '0;
        n_nxt[k] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_r  <= '0;
      n_r  <= '0;
      tt_r <= '0;
    end else begin
      t_r <= t_nxt;
      n_r <= n_nxt;
      for (int unsigned k = FIRST_ACTIVE; k < N_PSTATE; k++) begin
        if (rise_k[k]) tt_r[k] <= i_temp;
      end
    end
  end

  assign o_trim = t_r;

  // Stay count, restarted by a rise
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stay_r       <= '0;
      stay_state_r <= '0;
    end else if (cap_tick) begin
      stay_r       <= (|rise_k) ? '0 : stay_now;
      stay_state_r <= i_settled;
    end
  end

  // BACKOFF RECORD
  logic                  evt_r;
  logic [EVT_DATA_W-1:0] evt_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r      <= 1'b0;
      evt_data_r <= '0;
    end else begin
      evt_r      <= backoff && (hold_r == '0);
      evt_data_r <= EVT_DATA_W'({back_state, 2'b00, i_droop_level});
    end
  end

  always_comb begin
    o_evt       = '0;
    o_evt.valid = evt_r;
    o_evt.code  = EVT_TRIM_BACKOFF;
    o_evt.data  = evt_data_r;
  end

  // COUNTERS
  logic [N_TRIM_CNT-1:0]            cnt_event;
  logic [N_TRIM_CNT-1:0][CNT_W-1:0] cnt;
  logic [N_TRIM_CNT-1:0]            cnt_ovf;
  logic                             cnt_ovf_up;

  always_comb begin
    cnt_event               = '0;
    cnt_event[TCNT_RISE]    = |rise_k;
    cnt_event[TCNT_FALL]    = win_fall && !clear_k[win_state] && (t_r[win_state] != '0);
    cnt_event[TCNT_BACKOFF] = backoff;
    for (int unsigned k = FIRST_ACTIVE; k < N_PSTATE; k++) begin
      if (clear_k[k] && t_r[k] != '0) cnt_event[TCNT_CLEAR] = 1'b1;
    end
  end

  alb_hint_cnt #(
      .N    (N_TRIM_CNT),
      .WIDTH(CNT_W)
  ) u_cnt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_inc   (i_cnt_freeze ? '0 : cnt_event),
      .i_clear (i_cnt_clear),
      .o_value (cnt),
      .o_ovf   (cnt_ovf),
      .o_ovf_up(cnt_ovf_up)
  );

  always_comb begin
    o_stat             = '0;
    o_stat.req         = t_r;
    o_stat.cnt_ovf     = cnt_ovf;
    o_stat.sts_ovf     = cnt_ovf_up;
    o_stat.sts_backoff = evt_r;
    o_stat.holdoff     = hold_r;
    for (int unsigned c = 0; c < N_TRIM_CNT; c++) o_stat.cnt[c][CNT_W-1:0] = cnt[c];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Window starts since the latest backoff, saturating at the largest TRIM_HOLDOFF
  logic [TRIM_HOLD_W-1:0] chk_starts_r;
  logic [TRIM_HOLD_W-1:0] chk_holdoff_r;
  logic                   chk_armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_cfg.en) begin
      chk_armed_r   <= 1'b0;
      chk_starts_r  <= '0;
      chk_holdoff_r <= '0;
    end else if (backoff) begin
      chk_armed_r   <= 1'b1;
      chk_starts_r  <= '0;
      chk_holdoff_r <= i_cfg.holdoff;
    end else if (i_win_start && chk_starts_r != '1) begin
      chk_starts_r <= chk_starts_r + 1'b1;
    end
  end

  for (genvar k = 0; k < N_PSTATE; k++) begin : g_chk
    if (k < FIRST_ACTIVE) begin : g_fixed
      a_trim_fixed :
      assert property (@(posedge i_clk) 1'b1 |=> t_r[k] == '0 && n_r[k] == '0)
      else $error("trim: P%0d has a trim or a count", k);
    end else begin : g_active
      a_trim_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> t_r[k] <= $past(bound[k]))
      else $error("trim: t of P%0d above its bound", k);

      a_trim_disabled :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cfg.en |=> t_r[k] == '0 &&
          n_r[k] == '0)
      else $error("trim: t or n of P%0d nonzero after TRIM_EN clear", k);

      a_rise_one_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) t_r[k] < t_nxt[k] |->
          t_nxt[k] == t_r[k] + 1'b1 && cap_tick && hold_r == '0)
      else $error("trim: P%0d rose other than by one at a cap tick outside the hold-off", k);

      a_no_rise_in_holdoff :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) t_r[k] < t_nxt[k] |->
          !chk_armed_r || chk_starts_r >= chk_holdoff_r)
      else $error("trim: P%0d rose within TRIM_HOLDOFF window starts of a backoff", k);

      a_rise_only_idle :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) t_r[k] < t_nxt[k] |->
          !i_busy && i_droop_level == '0 && i_seq.in_force[k] == t_r[k])
      else $error("trim: P%0d rose while busy, in droop or with a move pending", k);

      a_rise_on_leave :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          t_r[k] < t_nxt[k] && i_cmd == pstate_t'(k) |-> stay_now == STAY_FULL)
      else $error("trim: P%0d rose while the command stayed before %0d ticks", k, TRIM_STAY);

      if (k < N_PSTATE - 1) begin : g_upper
        a_rise_adjacent :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            t_r[k] < t_nxt[k] && i_cmd_reason == REASON_W'(RSN_CAP) |->
            {1'b0, t_nxt[k]} <= {1'b0, t_r[k+1]} + 1'b1)
        else $error("trim: a rise under a cap decision left P%0d two above P%0d", k, k + 1);
      end

      a_fall_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) t_nxt[k] < t_r[k] |->
          clear_k[k] || back_k[k] || fall_k[k] || t_nxt[k] == bound[k])
      else $error("trim: P%0d fell with no cause", k);

      a_fall_one :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          fall_k[k] && !back_k[k] && !clear_k[k] && t_r[k] != '0 |->
          t_nxt[k] == ((t_r[k] - 1'b1 < bound[k]) ? t_r[k] - 1'b1 : bound[k]))
      else $error("trim: a fall of P%0d did not lower it by one", k);

      a_count_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          n_nxt[k] == '0 || n_nxt[k] == n_r[k] || (step_k[k] && win_clean && n_nxt[k] == n_r[k] + 1'b1))
      else $error("trim: clean count of P%0d moved other than by a window", k);

      a_count_window :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) n_nxt[k] != n_r[k] && n_nxt[k] != '0
          |-> win_dec_r)
      else $error("trim: clean count of P%0d stepped outside a window decision", k);
    end
  end

  a_holdoff_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) backoff && hold_r == '0 |=> o_evt.valid)
  else $error("trim: no TRIM_BACKOFF record for a backoff at hold-off 0");

  a_backoff_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.valid |-> $past(
      droop_rise && i_cfg.en && i_seq.target >= pstate_t'(FIRST_ACTIVE) && hold_r == '0
  ))
  else $error("trim: TRIM_BACKOFF record without a logged backoff the cycle before");

  a_holdoff_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) backoff |=> hold_r == $past(
      i_cfg.holdoff
  ))
  else $error("trim: hold-off count not loaded by a backoff");

  a_holdoff_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cfg.en |=> hold_r == '0)
  else $error("trim: hold-off count nonzero after TRIM_EN clear");

  a_stay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stay_r <= STAY_FULL)
  else $error("trim: stay count past %0d", TRIM_STAY);

  a_one_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rise_k))
  else $error("trim: more than one state rose in a cycle");
`endif

endmodule
