module tb_trim_unit;
  import alb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int DEFAULT_CYCLES = 600000;
  localparam int N_SIZE = 2;
  localparam int FIRST_ACTIVE = 2;
  localparam int unsigned CNT_BITS[N_SIZE] = '{TRIM_CNT_W, 5};

  logic clk = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  // INPUTS, SHARED BY BOTH UNITS
  logic                            rst_n;
  trim_cfg_t                       cfg;
  logic                            hint_en;
  logic          [HINT_DUTY_W-1:0] duty_max;
  margin_codes_t                   code;
  logic                            code_valid;
  droop_level_t                    level;
  logic                            pre_stretch;
  logic                            win_start;
  logic                            slot_bnd;
  logic                            slot_cap;
  logic                            slot_cmd;
  logic                            busy;
  pstate_t                         settled;
  logic                            clk_gate;
  trim_seq_t                       seq;
  pstate_t                         cmd;
  logic          [   REASON_W-1:0] cmd_reason;
  logic                            stale;
  temp_t                           temp;
  logic                            cnt_freeze;
  logic                            cnt_clear;

  trim_vec_t                       trim        [N_SIZE];
  trim_stat_t                      stat        [N_SIZE];
  evt_t                            evt         [N_SIZE];

  for (genvar z = 0; z < N_SIZE; z++) begin : g_dut
    alb_trim #(
        .CNT_W(CNT_BITS[z])
    ) u_dut (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_cfg        (cfg),
        .i_hint_en    (hint_en),
        .i_duty_max   (duty_max),
        .i_code       (code),
        .i_code_valid (code_valid),
        .i_droop_level(level),
        .i_pre_stretch(pre_stretch),
        .i_win_start  (win_start),
        .i_slot_bnd   (slot_bnd),
        .i_slot_cap   (slot_cap),
        .i_slot_cmd   (slot_cmd),
        .i_busy       (busy),
        .i_settled    (settled),
        .i_clk_gate   (clk_gate),
        .i_seq        (seq),
        .i_cmd        (cmd),
        .i_cmd_reason (cmd_reason),
        .i_stale      (stale),
        .i_temp       (temp),
        .i_cnt_freeze (cnt_freeze),
        .i_cnt_clear  (cnt_clear),
        .o_trim       (trim[z]),
        .o_stat       (stat[z]),
        .o_evt        (evt[z])
    );
  end

  // REFERENCE MODEL
  // Written from the Vmin trim section of the specification. step() takes the inputs of one
  // cycle and the state visible in it, and leaves the state visible in the next. Windows are
  // kept as lists of cycle records and judged whole.
  typedef struct {
    bit en;
    int settled;
    bit gate;
    bit busy;
    int level;
    bit pre;
    bit stale;
    int h;
  } rec_t;

  class trim_model;
    int unsigned cnt_w;
    int t[N_PSTATE];
    int n[N_PSTATE];
    int tt[N_PSTATE];
    int hold;
    int stay;  // cap ticks in a row at stay_state
    int stay_state;
    longint unsigned cnt[N_TRIM_CNT];
    bit ovf[N_TRIM_CNT];
    bit evt_valid;
    int evt_data;
    bit sts_ovf;  // combinational, for the cycle of the latest step

    // history
    int level_prev;
    bit hint_en_prev;
    int duty_prev;
    bit seen;
    bit judge_next;
    rec_t cur[$];
    rec_t closed[$];
    bit busy_hist[$];  // busy flag of every judged window, oldest first
    bit kind_at[int];  // cap kind of the boundary in each cycle

    // reached cases
    int falls, cleans, rises, backoffs, logged, clears, band_clears, cuts, saturated;
    int leave_rises, stay_rises, stay_waits, adjacent_waits, free_rises;

    function new(int unsigned width);
      cnt_w = width;
      reset();
      falls = 0;
      cleans = 0;
      rises = 0;
      backoffs = 0;
      logged = 0;
      clears = 0;
      band_clears = 0;
      cuts = 0;
      saturated = 0;
      leave_rises = 0;
      stay_rises = 0;
      stay_waits = 0;
      adjacent_waits = 0;
      free_rises = 0;
    endfunction

    function void reset();
      for (int k = 0; k < N_PSTATE; k++) begin
        t[k]  = 0;
        n[k]  = 0;
        tt[k] = 0;
      end
      hold = 0;
      stay = 0;
      stay_state = 0;
      for (int i = 0; i < N_TRIM_CNT; i++) begin
        cnt[i] = 0;
        ovf[i] = 0;
      end
      evt_valid = 0;
      evt_data = 0;
      level_prev = 0;
      hint_en_prev = 0;
      duty_prev = 80;
      seen = 0;
      judge_next = 0;
      cur.delete();
      closed.delete();
      busy_hist.delete();
      kind_at.delete();
    endfunction

    function int bound(int k, trim_cfg_t c, trim_seq_t s);
      int room;
      if (k < FIRST_ACTIVE) return 0;
      room = int'(s.vid[k]) - int'(c.vid_min);
      if (room < 0) return 0;
      return (room < int'(c.max)) ? room : int'(c.max);
    endfunction

    function int headroom(margin_codes_t cd, trim_cfg_t c);
      int h = 1000;
      for (int s = 0; s < N_MARGIN; s++) begin
        if (c.mask[s]) begin
          int v = $countones(cd[s]) - int'(c.target[s]);
          if (v < h) h = v;
        end
      end
      return h;
    endfunction

    function void step(int unsigned cycle, bit rst, trim_cfg_t c, bit hen, int duty,
                       margin_codes_t cd, bit cvalid, int lvl, bit pre, bit ws, bit bnd, bit cap,
                       bit cmd, bit bsy, int sett, bit gate, trim_seq_t s, int command, int reason,
                       bit stl, int tmp, bit freeze, bit clr);
      int b[N_PSTATE];
      int t_new[N_PSTATE];
      int n_new[N_PSTATE];
      bit clear_k[N_PSTATE];
      bit fall_k[N_PSTATE];
      bit back_k[N_PSTATE];
      bit step_k[N_PSTATE];
      bit clean_k[N_PSTATE];
      bit rise_k[N_PSTATE];
      bit inc[N_TRIM_CNT];
      bit clear_all, backoff, fall_any, at, clean, tick, base, leave, adjacent;
      int at_k, h_w, back_t, d_state, stay_new;
      rec_t r;

      sts_ovf = 0;
      if (!rst) begin
        reset();
        return;
      end

      // Headroom of the code presented in the cycle before
      if (cur.size() != 0) cur[$].h = cvalid ? headroom(cd, c) : 1000;

      // Window w judged in E_w+1, with every record complete
      at = 0;
      clean = 0;
      fall_any = 0;
      at_k = -1;
      if (judge_next) begin
        bit all_en = 1, same = 1, ungated = 1, any_busy = 0, calm = 1, quiet = 1;
        h_w = 1000;
        foreach (closed[i]) begin
          all_en &= closed[i].en;
          same &= closed[i].settled == closed[0].settled;
          ungated &= !closed[i].gate;
          any_busy |= closed[i].busy;
          calm &= closed[i].level == 0 && !closed[i].pre && !closed[i].stale;
          if (closed[i].h < h_w) h_w = closed[i].h;
        end
        for (int back = 1; back <= int'(c.blank); back++) begin
          if (busy_hist.size() >= back && busy_hist[busy_hist.size()-back]) quiet = 0;
        end
        at = all_en && c.en && same && closed[0].settled >= FIRST_ACTIVE && ungated && !any_busy &&
            quiet;
        at_k = at ? closed[0].settled : -1;
        fall_any = at && h_w < 0;
        clean = at && !fall_any && calm && h_w >= int'(c.up_hyst);
        busy_hist.push_back(any_busy);
        if (fall_any) falls++;
        if (clean) cleans++;
      end
      judge_next = 0;

      // Window grid and records
      if (ws) begin
        if (seen) begin
          closed = cur;
          judge_next = 1;
        end
        cur.delete();
        seen = 1;
      end
      if (seen) begin
        r.en = c.en;
        r.settled = sett;
        r.gate = gate;
        r.busy = bsy;
        r.level = lvl;
        r.pre = pre;
        r.stale = stl;
        r.h = 1000;
        cur.push_back(r);
      end

      // Causes of the cycle
      if (bnd) kind_at[cycle] = cap;
      d_state = sett;
      backoff = lvl > level_prev && c.en && int'(s.target) >= FIRST_ACTIVE;
      back_t = int'(s.target);
      clear_all = !c.en || (hint_en_prev && !hen) || duty < duty_prev || stl || s.adopt;
      for (int k = 0; k < N_PSTATE; k++) begin
        int diff;
        b[k] = bound(k, c, s);
        diff = tmp - tt[k];
        if (diff < 0) diff = -diff;
        clear_k[k] = k >= FIRST_ACTIVE && (clear_all || (t[k] > 0 && diff > int'(c.temp_band)));
        if (k >= FIRST_ACTIVE && !clear_all && t[k] > 0 && diff > int'(c.temp_band)) band_clears++;
        fall_k[k]  = fall_any && at_k == k;
        step_k[k]  = at && !fall_any && at_k == k;
        clean_k[k] = clean && at_k == k;
        back_k[k]  = backoff && back_t == k;
        rise_k[k]  = 0;
      end
      // Rise, with the stay count of the ticks at one settled P-state
      tick = cmd && kind_at.exists(cycle - SLOT_CMD) && kind_at[cycle-SLOT_CMD];
      stay_new = (sett != stay_state) ? 1 : (stay < 10) ? stay + 1 : 10;
      leave = command != sett || stay_new == 10;
      adjacent = reason != int'(RSN_CAP) || sett == N_PSTATE - 1 || t[sett] <= t[sett+1];
      base = tick && c.en && !bsy && d_state >= FIRST_ACTIVE &&
          int'(s.in_force[d_state]) == t[d_state] &&
          n[d_state] >= ((c.clean == 0) ? 1 : int'(c.clean)) && hold == 0 && lvl == 0 && !stl &&
          t[d_state] + 1 <= b[d_state] && !fall_k[d_state] && !back_k[d_state] &&
          !clear_k[d_state];
      if (base && leave && adjacent) begin
        rise_k[d_state] = 1;
        if (command != sett) leave_rises++;
        else stay_rises++;
        if (reason != int'(RSN_CAP)) free_rises++;
      end
      if (base && !leave) stay_waits++;
      if (base && leave && !adjacent) adjacent_waits++;
      if (tick) begin
        stay = rise_k[d_state] ? 0 : stay_new;
        stay_state = sett;
      end
      kind_at.delete(cycle - SLOT_CMD);

      // Combined by the rule of the clears
      for (int k = 0; k < N_PSTATE; k++) begin
        t_new[k] = t[k];
        n_new[k] = n[k];
        if (k < FIRST_ACTIVE) continue;
        if (clear_k[k]) begin
          t_new[k] = 0;
          n_new[k] = 0;
        end else if (rise_k[k]) begin
          t_new[k] = t[k] + 1;
          n_new[k] = 0;
        end else begin
          int dec = (fall_k[k] ? 1 : 0);
          if (back_k[k]) dec += (lvl >= 2) ? 100 : int'(c.backoff);
          t_new[k] = (t[k] > dec) ? t[k] - dec : 0;
          if (fall_k[k] || back_k[k]) n_new[k] = 0;
          else if (step_k[k]) n_new[k] = clean_k[k] ? ((n[k] < 255) ? n[k] + 1 : 255) : 0;
        end
        if (t_new[k] > b[k]) begin
          t_new[k] = b[k];
          cuts++;
        end
      end

      // Counters
      for (int i = 0; i < N_TRIM_CNT; i++) inc[i] = 0;
      for (int k = FIRST_ACTIVE; k < N_PSTATE; k++) begin
        if (rise_k[k]) inc[TCNT_RISE] = 1;
        if (fall_k[k] && !clear_k[k] && t[k] > 0) inc[TCNT_FALL] = 1;
        if (clear_k[k] && t[k] > 0) inc[TCNT_CLEAR] = 1;
      end
      inc[TCNT_BACKOFF] = backoff;
      if (inc[TCNT_RISE]) rises++;
      if (inc[TCNT_CLEAR]) clears++;
      if (backoff) backoffs++;
      for (int i = 0; i < N_TRIM_CNT; i++) begin
        longint unsigned top = (longint'(1) << cnt_w) - 1;
        if (clr) begin
          cnt[i] = 0;
          ovf[i] = 0;
        end else if (inc[i] && !freeze) begin
          if (cnt[i] == top) begin
            if (!ovf[i]) begin
              sts_ovf = 1;
              saturated++;
            end
            ovf[i] = 1;
          end else begin
            cnt[i]++;
          end
        end
      end

      // Event and hold-off
      evt_valid = backoff && hold == 0;
      evt_data  = back_t * 16 + lvl;
      if (evt_valid) logged++;
      if (!c.en) hold = 0;
      else if (backoff) hold = int'(c.holdoff);
      else if (ws && hold > 0) hold--;

      for (int k = 0; k < N_PSTATE; k++) begin
        if (rise_k[k]) tt[k] = tmp;
        t[k] = t_new[k];
        n[k] = n_new[k];
      end
      level_prev = lvl;
      hint_en_prev = hen;
      duty_prev = duty;
    endfunction
  endclass

  trim_model   model      [N_SIZE];

  // STIMULUS
  int unsigned cycle;
  int unsigned phase;
  int unsigned window_len;
  int unsigned slot_age;
  int unsigned reset_left;
  int unsigned reset_len;
  int unsigned droop_left;
  int unsigned busy_left;
  int unsigned low_left;
  logic        rst_prev;

  function automatic logic [MARGIN_CODE_W-1:0] thermometer(int unsigned ones);
    return (ones >= MARGIN_CODE_W) ? '1 : (MARGIN_CODE_W'(1) << ones) - 1'b1;
  endfunction

  task automatic random_cfg();
    cfg.en = $urandom_range(7) != 0;
    cfg.mask = N_MARGIN'($urandom_range(1, (1 << N_MARGIN) - 1));
    cfg.max = trim_t'($urandom);
    cfg.backoff = trim_t'($urandom_range(4));
    cfg.vid_min = vid_t'(90 + $urandom_range(40));
    cfg.clean = TRIM_CLEAN_W'($urandom_range(3));
    cfg.blank = TRIM_BLANK_W'($urandom_range(3));
    cfg.up_hyst = TRIM_HYST_W'($urandom_range(4));
    cfg.temp_band = temp_t'($urandom_range(40));
    cfg.holdoff = TRIM_HOLD_W'(($urandom_range(7) == 0) ? 0 : 1 + $urandom_range(7));
    for (int s = 0; s < N_MARGIN; s++) cfg.target[s] = MARGIN_W'(18 + $urandom_range(8));
  endtask

  // Inputs of one cycle, driven after the falling edge
  task automatic drive_cycle();
    if (reset_left != 0) begin
      reset_left--;
    end else if (reset_len != 0) begin
      reset_len--;
    end else begin
      reset_left = 20000 + $urandom_range(180000);
      reset_len  = 1 + $urandom_range(3);
    end
    rst_prev = rst_n;
    rst_n = reset_left != 0;

    if ($urandom_range(7999) == 0) random_cfg();
    if ($urandom_range(9999) == 0) hint_en = !hint_en;
    if ($urandom_range(9999) == 0) duty_max = HINT_DUTY_W'($urandom_range(60, 100));

    win_start = phase == 0;
    phase = (phase + 1) % window_len;
    slot_bnd = slot_age == 0;
    slot_cmd = slot_age == SLOT_CMD && $urandom_range(15) != 0;
    slot_cap = slot_bnd ? 1'($urandom_range(1)) : slot_cap;
    slot_age = (slot_age + 1) % 40;

    if (low_left != 0) low_left--;
    else if ($urandom_range(9999) == 0) low_left = 1 + $urandom_range(50);
    code_valid = rst_prev;
    for (int s = 0; s < N_MARGIN; s++) begin
      code[s] = thermometer(low_left != 0 ? 14 + $urandom_range(14) : 25 + $urandom_range(7));
      if ($urandom_range(29999) == 0) code[s] = $urandom;
    end

    if (droop_left != 0) begin
      droop_left--;
      if (level != 2'd3 && $urandom_range(29) == 0) begin
        level = level + 1'b1;
        droop_left += 5;
      end else if (droop_left == 0) begin
        level = level - 1'b1;
        droop_left = (level != '0) ? 5 + $urandom_range(20) : 0;
      end
    end else if ($urandom_range(4999) == 0) begin
      level = droop_level_t'($urandom_range(1, 3));
      droop_left = 5 + $urandom_range(40);
    end
    pre_stretch = $urandom_range(49999) < 2;

    if (busy_left != 0) begin
      busy_left--;
      if (busy_left == 0) settled = seq.target;
    end else if ($urandom_range(9999) == 0) begin
      busy_left  = 10 + $urandom_range(200);
      seq.target = pstate_t'($urandom);
    end else if (seq.in_force[settled] != trim[0][settled] && $urandom_range(7) == 0) begin
      busy_left = 1 + $urandom_range(20);
    end
    busy = busy_left != 0;
    if (!busy) begin
      for (int k = 0; k < N_PSTATE; k++) begin
        if (k != settled || $urandom_range(3) == 0) seq.in_force[k] = trim[0][k];
      end
    end
    seq.adopt = $urandom_range(39999) == 0;
    if ($urandom_range(19999) == 0) begin
      for (int k = 0; k < N_PSTATE; k++) seq.vid[k] = vid_t'(80 + $urandom_range(100));
    end
    clk_gate = $urandom_range(9999) < 2;

    // Command register: a new decision at every boundary, mostly the settled P-state
    if (slot_bnd) begin
      cmd = ($urandom_range(3) == 0) ? pstate_t'($urandom) : settled;
      cmd_reason = ($urandom_range(1) == 0) ? REASON_W'(RSN_CAP) : REASON_W'(RSN_POLICY);
    end

    if ($urandom_range(99) == 0) temp = temp + temp_t'($urandom_range(6)) - 4'd3;
    if (stale) stale = $urandom_range(99) != 0;
    else stale = $urandom_range(29999) == 0;

    cnt_freeze = $urandom_range(255) == 0;
    cnt_clear  = $urandom_range(199999) == 0;
  endtask

  // CHECK
  int unsigned errors;

  task automatic compare(int z);
    trim_model m = model[z];
    for (int k = 0; k < N_PSTATE; k++) begin
      if (int'(trim[z][k]) != m.t[k]) begin
        if (errors < 20)
          $error("cycle %0d size %0d: t[%0d] %0d, expected %0d", cycle, z, k, trim[z][k], m.t[k]);
        errors++;
      end
    end
    if (stat[z].req != trim[z] || int'(stat[z].holdoff) != m.hold) begin
      if (errors < 20)
        $error("cycle %0d size %0d: hold-off %0d, expected %0d", cycle, z, stat[z].holdoff, m.hold);
      errors++;
    end
    for (int i = 0; i < N_TRIM_CNT; i++) begin
      if (stat[z].cnt[i] != TRIM_CNT_W'(m.cnt[i]) || stat[z].cnt_ovf[i] != m.ovf[i]) begin
        if (errors < 20)
          $error(
              "cycle %0d size %0d: counter %0d %0d (ovf %0b), expected %0d (ovf %0b)",
              cycle,
              z,
              i,
              stat[z].cnt[i],
              stat[z].cnt_ovf[i],
              m.cnt[i],
              m.ovf[i]
          );
        errors++;
      end
    end
    if (evt[z].valid != m.evt_valid || stat[z].sts_backoff != m.evt_valid ||
        (m.evt_valid && (evt[z].code != EVT_TRIM_BACKOFF ||
                         int'(evt[z].data) != m.evt_data))) begin
      if (errors < 20)
        $error(
            "cycle %0d size %0d: event %0b data %0h, expected %0b data %0h",
            cycle,
            z,
            evt[z].valid,
            evt[z].data,
            m.evt_valid,
            m.evt_data
        );
      errors++;
    end
  endtask

  // RUN
  int unsigned total_cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = DEFAULT_CYCLES;
    for (int z = 0; z < N_SIZE; z++) model[z] = new(CNT_BITS[z]);
    errors      = 0;
    rst_n       = 1'b0;
    cfg         = '0;
    hint_en     = 1'b1;
    duty_max    = HINT_DUTY_W'(80);
    code        = '0;
    code_valid  = 1'b0;
    level       = '0;
    pre_stretch = 1'b0;
    win_start   = 1'b0;
    slot_bnd    = 1'b0;
    slot_cap    = 1'b0;
    slot_cmd    = 1'b0;
    busy        = 1'b0;
    settled     = pstate_t'(6);
    clk_gate    = 1'b0;
    seq         = '0;
    seq.target  = pstate_t'(6);
    cmd         = pstate_t'(6);
    cmd_reason  = REASON_W'(RSN_POLICY);
    for (int k = 0; k < N_PSTATE; k++) seq.vid[k] = vid_t'(100 + 4 * k);
    stale      = 1'b0;
    temp       = temp_t'(800);
    cnt_freeze = 1'b0;
    cnt_clear  = 1'b0;
    random_cfg();
    cfg.en     = 1'b1;
    window_len = ($urandom_range(1) == 0) ? WINDOW_CYCLES : 40 + $urandom_range(60);
    phase      = 5;
    slot_age   = 3;
    reset_left = 0;
    reset_len  = 2;
    droop_left = 0;
    busy_left  = 0;
    low_left   = 0;
    rst_prev   = 1'b0;

    for (cycle = 0; cycle < total_cycles; cycle++) begin
      @(negedge clk);
      if (cycle > 1) for (int z = 0; z < N_SIZE; z++) compare(z);
      drive_cycle();
      #1;
      for (int z = 0; z < N_SIZE; z++) begin
        model[z].step(cycle, rst_n, cfg, hint_en, duty_max, code, code_valid, level, pre_stretch,
                      win_start, slot_bnd, slot_cap, slot_cmd, busy, settled, clk_gate, seq,
                      int'(cmd), int'(cmd_reason), stale, temp, cnt_freeze, cnt_clear);
        if (rst_n && stat[z].sts_ovf != model[z].sts_ovf) begin
          if (errors < 20)
            $error(
                "cycle %0d size %0d: sts_ovf %0b, expected %0b",
                cycle,
                z,
                stat[z].sts_ovf,
                model[z].sts_ovf
            );
          errors++;
        end
      end
    end

    $display("window %0d cycles: falls %0d clean windows %0d rises %0d backoffs %0d logged %0d",
             window_len, model[0].falls, model[0].cleans, model[0].rises, model[0].backoffs,
             model[0].logged);
    $display("clear cycles %0d band clears %0d bound cuts %0d saturations (short counters) %0d",
             model[0].clears, model[0].band_clears, model[0].cuts, model[1].saturated);
    $display("rises: leaving %0d, staying %0d, not CAP %0d; held: stay %0d, adjacency %0d",
             model[0].leave_rises, model[0].stay_rises, model[0].free_rises, model[0].stay_waits,
             model[0].adjacent_waits);
    if (model[0].falls == 0 || model[0].cleans == 0 || model[0].rises == 0 ||
        model[0].leave_rises == 0 || model[0].stay_rises == 0 || model[0].free_rises == 0 ||
        model[0].stay_waits == 0 || model[0].adjacent_waits == 0 ||
        model[0].backoffs == model[0].logged || model[0].logged == 0 || model[0].clears == 0 ||
        model[1].saturated == 0) begin
      $error("a case was never reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
