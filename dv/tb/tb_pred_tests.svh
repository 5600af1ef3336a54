  // PREDICTED-POWER CAP LAW TESTS

  localparam logic [11:0] ALB_UTIL_EDGE0 = 12'h200;
  localparam logic [31:0] PRED_CAP_CFG = 32'h0000_0081;  // EN, ESHIFT 8
  localparam logic [31:0] PRED_CAP_GAIN = 32'h6666_2000;  // KP 8192, KI 26214
  localparam int PRED_KP = 8192;  // CAP_GAIN.KP reset
  localparam int PRED_KI = 26214;  // CAP_GAIN.KI reset
  localparam logic [31:0] PRED_EST_K = 32'h0001_3963;
  localparam int PRED_TICK = 4000;
  localparam int PRED_WINDOW = 400;
  localparam int PRED_VISIBLE = 192;  // window end to the moved table
  localparam int PRED_SETTLE_TICKS = 30;  // 300 us
  localparam int PRED_LOW_BUDGET = 250;  // between PP[0] and PP[1] at 800 from the sensor
  localparam int PRED_HOLD = 5;  // D, windows that a used window waits for
  localparam int PRED_GROUP_MIN = 3;  // windows of one state that a group needs to enter
  localparam int PRED_FRESH = 20;  // ticks
  localparam int PRED_ACT_INIT_RESET = 48000;
  // A window enters D windows after its end, so a load step meant for the window that enters at
  // a window end comes this much earlier than the one window of the released law
  localparam int PRED_STEP_LEAD = (PRED_HOLD - 1) * PRED_WINDOW;

  import "DPI-C" function void alb_model_pred_cap(
    output int corr,
    output int lo,
    output int n,
    output int j,
    output int ceiling,
    output int valid
  );
  import "DPI-C" function int alb_model_pred_pp(int q);
  import "DPI-C" function int alb_model_pred_entered();

  // Load that follows the cluster clock: pred_load events per cycle for every 50 of FLL ratio, so
  // that the activity per core cycle is the same at every P-state and the prediction is exact to
  // its rounding. pred_fixed adds events that do not scale, which biases the prediction, and
  // stops while no work is pending. The ratio is that of the model's settled P-state, so that a
  // design that strays from the model still sees the load that the case was written for.
  int pred_load = 0;
  int pred_fixed = 0;

  // WORK PENDING
  // Work is pending while the load runs, unless a profile drives it. A profile also sets the load,
  // pred_work_load while work is pending and PRED_IDLE_LOAD while it is not.
  typedef enum int {
    PRED_WORK_OFF,  // tests of other files drive i_work_pend
    PRED_WORK_LOAD,  // pending while pred_load is on
    PRED_WORK_DIPS,  // low for 1 to pred_dip_max cycles once in every window
    PRED_WORK_BUBBLES,  // one idle window in every ten
    PRED_WORK_PHASE  // drain, idle span and launch at the cycles below
  } pred_work_t;

  localparam int PRED_IDLE_LOAD = 1;
  localparam int PRED_BUBBLE_MARGIN = 4;  // low cycles on each side of the idle window
  localparam longint PRED_NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  pred_work_t pred_work = PRED_WORK_OFF;
  int pred_work_load = 12;
  int pred_launch_load = 12;  // load from pred_launch on
  int pred_dip_max = 12;
  int pred_dip_at = 0;
  int pred_dip_len = 0;
  int pred_bubble_slot = 0;  // window of each ten that is idle
  longint pred_drain_start = PRED_NEVER;
  longint pred_idle_start = PRED_NEVER;
  longint pred_launch = 0;
  int pred_dips = 0;
  int pred_bubbles = 0;
  int pred_gaps = 0;

  task automatic pred_work_step();
    longint c, offset, position;
    logic busy = 1'b1;
    int load = pred_work_load;
    if (pred_work == PRED_WORK_OFF) return;
    if (pred_work == PRED_WORK_LOAD) begin
      work_pend = pred_load > 0;
      return;
    end
    c = alb_model_cycle();
    offset = c - alb_model_s0();
    position = offset >= 0 ? offset % PRED_WINDOW : 0;
    case (pred_work)
      PRED_WORK_DIPS: begin
        if (offset >= 0 && position == 0) begin
          pred_dip_len = $urandom_range(1, pred_dip_max);
          pred_dip_at  = $urandom_range(PRED_WINDOW - 1 - pred_dip_len);
          pred_dips++;
        end
        busy = position < pred_dip_at || position >= pred_dip_at + pred_dip_len;
      end
      PRED_WORK_BUBBLES: begin
        position = offset - PRED_WINDOW * pred_bubble_slot + PRED_BUBBLE_MARGIN;
        position = position >= 0 ? position % PRED_TICK : PRED_TICK;
        busy = position >= PRED_WINDOW + 2 * PRED_BUBBLE_MARGIN;
        if (position == 0) pred_bubbles++;
      end
      default: begin
        busy = c < pred_idle_start || c >= pred_launch;
        if (c >= pred_launch) load = pred_launch_load;
        else if (c >= pred_drain_start && busy)
          load = pred_work_load - (pred_work_load - PRED_IDLE_LOAD) *
              int'(c - pred_drain_start) / int'(pred_idle_start - pred_drain_start);
      end
    endcase
    work_pend = busy;
    pred_load = busy ? load : PRED_IDLE_LOAD;
  endtask

  // The model's ages at mid-window. A state that goes from below FRESH to FRESH + 1 at one window
  // end was ended by the band (or by a reset), which tells that a case reached the band.
  import "DPI-C" function int alb_model_pred_age(int q);
  int pred_age_seen[16] = '{default: 0};
  int pred_band_ends = 0;

  task automatic pred_watch_ages();
    longint offset = alb_model_cycle() - alb_model_s0();
    logic band = 1'b0;
    int age;
    if (offset < 0 || offset % PRED_WINDOW != PRED_WINDOW / 2) return;
    for (int q = 2; q < 16; q++) begin
      age = alb_model_pred_age(q);
      if (age == PRED_FRESH + 1 && pred_age_seen[q] < PRED_FRESH) band = 1'b1;
      pred_age_seen[q] = age;
    end
    pred_band_ends += int'(band);
  endtask

  always @(negedge clk) begin
    int settled;
    pred_work_step();
    if (pred_work != PRED_WORK_OFF) pred_watch_ages();
    settled = alb_model_settled();
    if (pred_load > 0)
      event_sum <= settled < 2 ? 0 : alb_model_pst_ratio(settled) * pred_load / 50 +
          (work_pend ? pred_fixed : 0);
  end

  // CHECK STATE
  logic pred_enabled = 1'b1;  // CAP_CFG.EN as committed
  logic pred_law_on = 1'b1;  // lo and n recomputed from PRED; off while a test sets KP
  int pred_kp = PRED_KP;  // gains as committed
  int pred_ki = PRED_KI;
  longint pred_prev_b = -1;  // the tick read before, and its I
  int pred_prev_corr = 0;
  int pred_law_skips = 0;
  logic pred_adopting = 1'b0;  // an adoption may clear the valid bit between B and the read
  logic pred_settle = 1'b0;  // P100B within 3% of E from 300 us after a step
  int pred_since_step = 0;
  int pred_corr_limit_pct = 0;  // |I| bound in percent of E, 0 for the clamp alone
  int pred_law_checks = 0;
  int pred_ties = 0;  // law checks with E' on a compare of lo or n
  int pred_settle_checks = 0;
  int pred_ticks = 0;
  real pred_worst = 0.0;
  real pred_corr_peak = 0.0;

  typedef struct {
    longint b;
    int lo;
    int n;
    int j;
    logic valid;
    int corr;  // I, 2^-8 mW
    int ceiling;  // LIVE.CAP_CEIL
    int budget;  // BUDGET_EFF
    int box;  // POWER_BOX
    int cmd;
  } pred_sample_t;

  function automatic string pred_text(pred_sample_t s);
    return $sformatf("lo %0d n %0d j %0d valid %0b I %0d/256 ceiling %0d E %0d P100B %0d", s.lo,
                     s.n, s.j, s.valid, s.corr, s.ceiling, s.budget, s.box);
  endfunction

  function automatic logic pred_model_valid();
    int corr, lo, n, j, ceiling, valid;
    alb_model_pred_cap(corr, lo, n, j, ceiling, valid);
    return valid != 0;
  endfunction

  // Budget at a share of the predicted step from lo to lo + 1, from the table in use
  function automatic int pred_pick(int lo, int share_pct);
    int low = alb_model_pred_pp(lo), high = alb_model_pred_pp(lo + 1);
    return low + (high - low) * share_pct / 100;
  endfunction

  // First cycle after the given one from which a table moved at a window end is visible
  function automatic longint pred_next_move(input longint after);
    longint s0 = alb_model_s0();
    if (after < s0 + PRED_WINDOW + PRED_VISIBLE) return s0 + PRED_WINDOW + PRED_VISIBLE;
    return s0 + ((after - s0 - PRED_VISIBLE) / PRED_WINDOW + 1) * PRED_WINDOW + PRED_VISIBLE;
  endfunction

  function automatic logic pred_move_in(input longint first, input longint last);
    return pred_next_move(first) <= last;
  endfunction

  // Ceiling law from the table, the budget and the new I, with KP 0
  function automatic void pred_law(input int budget_mw, input int corr, input int pp[16],
                                   output int lo, output int n);
    longint e_eff = longint'(budget_mw) + (longint'(corr) >>> 8);
    if (e_eff < 0) e_eff = 0;
    if (e_eff > 20'hFFFFF) e_eff = 20'hFFFFF;
    lo = 0;
    for (int q = 0; q < 16; q++) if (longint'(pp[q]) <= e_eff) lo = q;
    n = 0;
    if (longint'(pp[lo]) == e_eff) pred_ties++;
    if (lo < 15 && longint'(pp[lo]) <= e_eff)
      for (int k = 1; k <= 10; k++) begin
        if (20 * (e_eff - pp[lo]) >= (2 * k - 1) * longint'(pp[lo+1] - pp[lo])) n++;
        if (20 * (e_eff - pp[lo]) == (2 * k - 1) * longint'(pp[lo+1] - pp[lo])) pred_ties++;
      end
  endfunction

  // REGISTER ACCESS
  task automatic pred_read_table(output int pp[16]);
    logic [31:0] data;
    for (int q = 0; q < 16; q++) begin
      apb_read(ALB_PRED0 + 12'(4 * q), data);
      require(data[31:20] == '0, $sformatf("PRED(%0d) above 20 bits: 0x%08h", q, data));
      pp[q] = int'(data[19:0]);
    end
  endtask

  // State after the tick of b, read from B+16
  task automatic pred_read_state(input longint b, output pred_sample_t s);
    logic [31:0] data;
    require(alb_model_cycle() <= b + 14, $sformatf("CAP_STATE read of B+16 missed, B = %0d", b));
    s.b = b;
    apb_read_in(ALB_CAP_STATE, data, b + 16);
    s.cmd = int'(cmd_pstate);
    require(data[31:13] == '0, $sformatf("CAP_STATE reserved bits set: 0x%08h", data));
    s.lo = int'(data[3:0]);
    s.n = int'(data[7:4]);
    s.j = int'(data[11:8]);
    s.valid = data[12];
    apb_read(ALB_CAP_CORR, data);
    s.corr = int'(data);
    apb_read(ALB_LIVE, data);
    s.ceiling = int'(data[23:20]);
    apb_read(ALB_BUDGET_EFF, data);
    s.budget = int'(data[19:0]);
    apb_read(ALB_POWER_BOX, data);
    s.box = int'(data[19:0]);
  endtask

  // The block error is not visible at the ports, so with KP set the proportional term of a tick
  // is formed from the error that moved I since the tick before, floor(KI x e / 2^8), which fixes
  // e for KI of 256 and more. Returns 1 with the term, 0 where the step is unknown (the tick before
  // was not read, or I sits at its clamp), and 2 where no error gives the step.
  function automatic int pred_pterm(input pred_sample_t s, output int pterm);
    longint limit = longint'(s.budget / 8) * 256;
    longint step = longint'(s.corr) - longint'(pred_prev_corr);
    longint guess;
    pterm = 0;
    if (pred_kp == 0) return 1;
    if (pred_ki < 256 || pred_prev_b != s.b - PRED_TICK) return 0;
    if (longint'(s.corr) == limit || longint'(s.corr) == -limit) return 0;
    guess = step * 256 / pred_ki;
    for (longint e = guess - 2; e <= guess + 2; e++)
      if (e >= -32768 && e <= 32767 && ((longint'(pred_ki) * e) >>> 8) == step) begin
        pterm = int'((longint'(pred_kp) * e) >>> 8);
        return 1;
      end
    return 2;
  endfunction

  // CHECKS FROM THE SPECIFICATION
  task automatic pred_check(input pred_sample_t s, input logic have_table, input int pp[16]);
    int lo, n, found, pterm;
    longint limit = longint'(s.budget / 8) * 256;
    real err;
    require(s.n <= 10 && s.j <= 9, $sformatf("CAP_STATE out of range: %s", pred_text(s)));
    require(longint'(s.corr) <= limit && longint'(s.corr) >= -limit, $sformatf(
            "I outside the clamp of E / 8: %s", pred_text(s)));
    if ($itor(s.corr < 0 ? -s.corr : s.corr) / 256.0 > pred_corr_peak)
      pred_corr_peak = $itor(s.corr < 0 ? -s.corr : s.corr) / 256.0;
    if (pred_corr_limit_pct > 0)
      require(longint'(s.corr < 0 ? -s.corr : s.corr) * 100 <=
                  longint'(s.budget) * 256 * pred_corr_limit_pct,
              $sformatf("I above %0d%% of E with an exact prediction: %s", pred_corr_limit_pct,
                        pred_text(s)));

    // Ceiling from the state
    if (!pred_enabled || (!s.valid && !pred_adopting))
      require(s.ceiling == 15, $sformatf("ceiling not 15 with EN %0b and the table invalid: %s",
                                         pred_enabled, pred_text(s)));
    else if (s.valid && s.lo == 15)
      require(s.ceiling == 15 && s.n == 0, $sformatf("lo 15 with a pattern: %s", pred_text(s)));
    else if (s.valid)
      require(s.ceiling == ((s.j + 9) % 10 < s.n ? s.lo + 1 : s.lo), $sformatf(
              "ceiling off the pattern position: %s", pred_text(s)));

    // lo and n from the table that B read
    if (have_table && pred_enabled && s.valid && pred_law_on && !pred_adopting) begin
      found = pred_pterm(s, pterm);
      require(found != 2, $sformatf("I moved by %0d/256, which no error gives at KI %0d: %s",
                                    s.corr - pred_prev_corr, pred_ki, pred_text(s)));
      if (found == 1) begin
        pred_law(s.budget, s.corr + pterm, pp, lo, n);
        require(s.lo == lo && s.n == n, $sformatf(
                "lo %0d n %0d from the table, E, I and a proportional term of %0d/256: %s", lo, n,
                pterm, pred_text(s)));
        pred_law_checks++;
      end else pred_law_skips++;
    end

    // Target after a step
    if (pred_settle && pred_since_step > PRED_SETTLE_TICKS && s.lo < 15 && s.budget > 0) begin
      err = $itor(s.box - s.budget) / $itor(s.budget);
      if (err < 0) err = -err;
      if (err > pred_worst) pred_worst = err;
      pred_settle_checks++;
      require(err <= 0.03, $sformatf("P100B %.2f%% from E %0d ticks after the step: %s",
                                     100.0 * err, pred_since_step, pred_text(s)));
    end
  endtask

  // One cap tick at b, with a restarting sync in b when asked. The table that b reads is taken
  // before b or after B+16, whichever span holds no move.
  task automatic pred_tick_at(input longint b, input logic sync, output pred_sample_t s);
    int pp[16];
    logic have_table = 1'b0;
    longint start;
    if (pred_law_on && !pred_move_in(b - 150, b) && alb_model_cycle() < b - 150) begin
      wait_model_cycle(b - 150);
      start = alb_model_cycle();
      pred_read_table(pp);
      have_table = alb_model_cycle() < b && !pred_move_in(start, b);
    end
    if (sync) begin
      require(alb_model_cycle() <= b, $sformatf("sync cycle %0d passed", b));
      wait_model_cycle(b);
      gsync = 1'b1;
      @(negedge clk);
      gsync = 1'b0;
    end
    wait_model_cycle(b + 1);
    require(alb_model_last_boundary() == b, $sformatf(
            "no cap tick in cycle %0d (latest boundary %0d)", b, alb_model_last_boundary()));
    pred_read_state(b, s);
    if (pred_law_on && !have_table) begin
      pred_read_table(pp);
      have_table = !pred_move_in(b, alb_model_cycle());
    end
    pred_since_step++;
    pred_ticks++;
    pred_check(s, have_table, pp);
    pred_prev_b = s.b;
    pred_prev_corr = s.corr;
  endtask

  task automatic pred_tick(output pred_sample_t s);
    pred_tick_at(alb_model_last_boundary() + PRED_TICK, 1'b0, s);
  endtask

  task automatic pred_ticks_run(input int count);
    pred_sample_t s;
    repeat (count) pred_tick(s);
  endtask

  // STIMULUS
  task automatic pred_budget(input int mw);
    @(negedge clk);
    budget <= power_t'(mw);
    budget_valid <= 1'b1;
    @(negedge clk);
    budget_valid <= 1'b0;
    pred_since_step = 0;
  endtask

  // Configuration written after the reads of a tick, so that the next tick commits it
  task automatic pred_gains(input int kp, input int ki);
    apb_write(ALB_CAP_GAIN, (32'(ki) << 16) | 32'(kp & 16'hFFFF));
    commit();
    pred_kp = kp;
    pred_ki = ki;
    pred_law_on = kp == 0;
  endtask

  // Configuration before the sync: the commit request and the budget are taken at S0
  task automatic pred_config_early(input int floor, input int budget_mw);
    apb_write(ALB_POLICY_CFG, 32'h02F);  // POLICY_MIN 15: the ceiling sets the command
    apb_write(ALB_QOS_FLOOR, floor);
    commit();
    pred_budget(budget_mw);
  endtask

  // Until the table in use holds the activity of the load, not ACT_INIT
  task automatic pred_wait_valid(input int ticks);
    pred_sample_t s;
    for (int t = 0; t < ticks && !(pred_model_valid() && alb_model_pred_entered() != 0); t++)
      pred_tick(s);
    require(pred_model_valid() && alb_model_pred_entered() != 0, $sformatf(
            "no predicted table from a window after %0d cap ticks", ticks));
    pred_tick(s);
  endtask

  // With pred_exact_start set, CAP_CFG.EN stays clear from the tick at S0+4000 to the one at
  // S0+16000, so that I starts from 0 with an exact prediction. The first group that enters closes
  // at window 16 or 26 (the boot transition can leave group 0 short), so window 29 is the last that
  // can be predicted from a table of ACT_INIT, and the block error of its block is taken at
  // S0+16000.
  logic pred_exact_start = 1'b0;
  localparam int PRED_EXACT_TICKS = 5;  // first tick with EN set, in ticks from S0

  task automatic pred_start(input int load);
    pred_sample_t s;
    max_cycles = 2_000_000;
    pred_load = load;
    start_common(4);
    apb_write(ALB_POLICY_CFG, 32'h02F);
    if (pred_exact_start) apb_write(ALB_CAP_CFG, PRED_CAP_CFG & ~32'h1);
    commit();
    if (pred_exact_start) begin
      require(alb_model_cycle() < alb_model_s0() + PRED_TICK - 10,
              "EN not cleared before the tick at S0+4000");
      pred_enabled = 1'b0;
      while (alb_model_last_boundary() + PRED_TICK < alb_model_s0() + PRED_EXACT_TICKS * PRED_TICK)
        pred_tick(s);
      apb_write(ALB_CAP_CFG, PRED_CAP_CFG);
      commit();
      pred_enabled = 1'b1;
    end
    pred_wait_valid(10);
  endtask

  // TESTS
  // A cut from no cap to P3/P4 and a raise to P6/P7 with an exact prediction, then a cut and a
  // raise with a biased one and KP set, I read at every tick
  task automatic test_pred_c1();
    pred_sample_t s;
    pred_exact_start = 1'b1;
    pred_start(12);
    tel_ready_pct = 70;
    phase = "C-1 budget above P15";
    repeat (4) pred_tick(s);
    require(s.lo == 15 && s.ceiling == 15, $sformatf("cap binding at the reset budget: %s",
                                                    pred_text(s)));
    pred_settle = 1'b1;
    pred_corr_limit_pct = 2;
    phase = "C-1 cut to P3/P4";
    pred_budget(pred_pick(3, 30));
    pred_ticks_run(33);
    phase = "C-1 raise to P6/P7";
    pred_budget(pred_pick(6, 60));
    pred_ticks_run(33);

    // A share of the events that does not scale with the clock, and a proportional term
    pred_settle = 1'b0;
    pred_corr_limit_pct = 0;
    pred_fixed = 24;
    phase = "C-1 cut to P2/P3 with a biased prediction and KP";
    pred_gains(3277, PRED_KI);
    pred_budget(pred_pick(2, 50));
    pred_ticks_run(20);
    pred_gains(0, PRED_KI);
  endtask

  // A limit, the floor or the proposal holds the command at lo or hi, then the hold ends with a
  // budget step. The prediction is exact, so I must stay small throughout.
  task automatic test_pred_c2();
    pred_sample_t s;
    string hold = "vmax";
    int held = 0;
    void'($value$plusargs("HOLD=%s", hold));
    pred_exact_start = 1'b1;
    pred_start(12);
    tel_ready_pct = 80;
    pred_corr_limit_pct = 2;
    phase = $sformatf("C-2 %s hold", hold);
    pred_budget(pred_pick(3, 40));
    case (hold)
      "vmax": vmax_limit(115);  // P3, lo of the pair
      "floor": begin
        apb_write(ALB_QOS_FLOOR, 4);
        commit();
      end
      default: begin
        // Utilization bin 0 gives delta -1, so the proposal sits at POLICY_MIN = lo
        for (int j = 0; j < 7; j++) apb_write(ALB_UTIL_EDGE0 + 12'(4 * j), 32'hFFFF);
        apb_write(ALB_POLICY_CFG, 32'h023);
        commit();
      end
    endcase
    for (int t = 0; t < 25; t++) begin
      pred_tick(s);
      if (t > 2 && s.valid && s.lo == 3 && s.n > 0 && s.n < 10)
        case (hold)
          "floor": held += int'(s.ceiling == 3 && s.cmd == 4);
          default: held += int'(s.ceiling == 4 && s.cmd == 3);
        endcase
    end
    require(held > 0, $sformatf("the %s never overrode the pattern of P3/P4", hold));
    phase = $sformatf("C-2 step after the %s hold", hold);
    case (hold)
      "vmax": begin
        vmax_limit(255);
        pred_budget(pred_pick(5, 50));
      end
      "floor": begin
        apb_write(ALB_QOS_FLOOR, 0);
        commit();
        pred_budget(pred_pick(2, 50));
      end
      default: begin
        apb_write(ALB_POLICY_CFG, 32'h02F);
        commit();
        pred_budget(pred_pick(6, 30));
      end
    endcase
    pred_settle = 1'b1;
    pred_ticks_run(36);
    $display("[%s] ticks overridden by the %s: %0d", test_name, hold, held);
  endtask

  // Budget written before the first sync, and again before the sync that realigns a reset
  // instance. Until the first table the ceiling is 15 and the cap state holds its reset value.
  task automatic test_pred_c3();
    pred_sample_t s;
    int floor = $test$plusargs("FLOOR1") ? 1 : 0;
    int early_ticks, low;
    logic [31:0] data;
    max_cycles = 2_000_000;
    pred_load = 12;
    foreach (margin_level[m]) margin_level[m] = 32;
    tel_ready_pct = 80;
    for (int rep = 0; rep < 2; rep++) begin
      phase = $sformatf("C-3 budget before the sync, floor %0d, %s", floor,
                        rep == 0 ? "power-up" : "reset in mid-pattern");
      if (rep == 0) begin
        do_reset(5);
        @(negedge clk);
        check_enable = 1'b1;
      end else begin
        wait_cycles($urandom_range(3999));
        reset_with_access($urandom_range(1, 4), ALB_CAP_STATE);
        apb_read(ALB_CAP_STATE, data);
        require(data == 32'h00F, $sformatf("CAP_STATE 0x%08h after reset", data));
        apb_read(ALB_CAP_CORR, data);
        require(data == 0, $sformatf("CAP_CORR 0x%08h after reset", data));
      end
      pred_since_step = 0;
      pred_settle = 1'b0;
      pred_config_early(floor, PRED_LOW_BUDGET);
      wait_cycles(40);
      pulse_sync();

      // Boot and the first table, from the tick at S0 on
      early_ticks = 0;
      pred_tick_at(alb_model_last_boundary(), 1'b0, s);
      while (!s.valid && early_ticks < 12) begin
        early_ticks++;
        require(s.ceiling == 15 && s.lo == 15 && s.n == 0 && s.j == 0 && s.corr == 0 && s.cmd >= 2,
                $sformatf("before the first table: %s, command P%0d", pred_text(s), s.cmd));
        pred_tick(s);
      end
      require(s.valid, "no table after the first sync");
      $display("[%s] first table at cap tick %0d", test_name, early_ticks);

      // Low budget: the pattern of P0/P1, or P1 held by the floor
      low = 0;
      for (int t = 0; t < 8; t++) begin
        pred_tick(s);
        low += int'(s.lo == 0 && s.valid);
        require(int'(s.cmd) >= floor, $sformatf("command P%0d below the floor", s.cmd));
      end
      require(low > 0, "the budget below PP[1] never set lo to 0");

      phase = $sformatf("C-3 raise to P3/P4, floor %0d", floor);
      pred_settle = 1'b1;
      pred_budget(pred_pick(3, 40));
      pred_ticks_run(34);
    end
  endtask

  // Restarting syncs that put B inside the forming of a table, S0+400(k+1)+d for d up to 192,
  // each after a load step in the window that enters at that window end, so that the table moved
  // at d = 191 differs
  task automatic test_pred_c4();
    pred_sample_t s;
    int offsets[9] = '{0, 1, 2, 72, 191, 192, 190, 100, 0};
    longint s0, w, restart;
    pred_start(12);
    tel_ready_pct = 80;
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(12);
    offsets[8] = $urandom_range(3, 189);
    for (int rep = 0; rep < 9; rep++) begin
      int d = offsets[rep];
      s0 = alb_model_s0();
      restart = alb_model_last_boundary();
      w = s0 + PRED_WINDOW * ((alb_model_cycle() + 1500 + PRED_STEP_LEAD - s0) / PRED_WINDOW + 1);
      // Not a full boundary of the running grid, and not inside a tick's schedule
      while ((w + d - restart) % PRED_TICK < 40) w += PRED_WINDOW;
      phase = $sformatf("C-4 restarting sync at S0+400(k+1)+%0d", d);
      wait_model_cycle(w - 650 - PRED_STEP_LEAD);
      pred_load = pred_load == 12 ? 14 : 12;
      pred_tick_at(w + d, 1'b1, s);
      require(s.j == 1 || !s.valid, $sformatf("j after the tick at a restarting sync: %s",
                                              pred_text(s)));
      pred_ticks_run(5);
    end
  endtask

  // CAP_CFG.EN cleared and set under a binding cap: the ceiling is 15 and I, lo, n and j hold
  // while the table goes on; the first tick with EN set steps from the held state
  task automatic test_pred_en();
    pred_sample_t held, s;
    int table_before[16], table_after[16];
    logic moved;
    pred_start(12);
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(12);
    for (int rep = 0; rep < 3; rep++) begin
      phase = $sformatf("EN cleared %0d", rep);
      repeat ($urandom_range(1, 6)) pred_tick(held);
      apb_write(ALB_CAP_CFG, PRED_CAP_CFG & ~32'h1);
      commit();
      pred_enabled = 1'b0;
      pred_read_table(table_before);
      for (int t = 0; t < 4 + 2 * rep; t++) begin
        pred_tick(s);
        require(s.lo == held.lo && s.n == held.n && s.j == held.j && s.corr == held.corr,
                $sformatf("EN clear: state moved from %s to %s", pred_text(held), pred_text(s)));
        if (t == 1) begin
          pred_load = pred_load == 12 ? 13 : 12;
          pred_budget(pred_pick(3, 30 + 20 * rep));
        end
      end
      pred_read_table(table_after);
      moved = 1'b0;
      for (int q = 2; q < 16; q++) if (table_after[q] != table_before[q]) moved = 1'b1;
      require(moved, "the table did not follow a load step with EN clear");
      phase = $sformatf("EN set again %0d", rep);
      apb_write(ALB_CAP_CFG, PRED_CAP_CFG);
      commit();
      pred_enabled = 1'b1;
      pred_tick(s);
      require(s.j == (held.j + 1) % 10 || !s.valid, $sformatf(
              "first tick with EN set: %s, held %s", pred_text(s), pred_text(held)));
      pred_ticks_run(6);
    end
  endtask

  // Trims in force at both states of the pair, three steps in all
  function automatic logic pred_trims_up();
    int low = alb_model_trim_force(3), high = alb_model_trim_force(4);
    int upper = alb_model_trim_force(5);
    return (low > 0 && high > 0 && low + high >= 3) || (high > 0 && upper > 0 && high + upper >= 3);
  endfunction

  // Trims rising at P3 and P4 under a binding cap, then cleared at once: the table takes the
  // corrected factors of each window's latch
  task automatic test_pred_trim();
    pred_sample_t s;
    pred_start(12);
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(10);
    phase = "trims rise under the cap";
    trim_commit(trim_cfg_word(2), trim_cfg2_word(1, 4));
    // A rise under CAP never leaves a trim more than one above the next state's, so with P5 at
    // 0 the pair can reach 2 at P3 and 1 at P4. A trim lowers the power of its state, so the pair
    // can also move up and leave P3 untrimmed.
    for (int t = 0; t < 30 && !pred_trims_up(); t++) pred_tick(s);
    require(pred_trims_up(), $sformatf("trims in force under the cap: P3 %0d, P4 %0d, P5 %0d",
                                       alb_model_trim_force(3), alb_model_trim_force(4),
                                       alb_model_trim_force(5)));
    pred_ticks_run(8);
    $display("[%s] trims in force: P3 %0d, P4 %0d, P5 %0d, pair P%0d/P%0d", test_name,
             alb_model_trim_force(3), alb_model_trim_force(4), alb_model_trim_force(5), s.lo,
             s.lo + 1);
    read_trim_all();
    phase = "trims cleared under the cap";
    apb_write(ALB_CTRL, ALB_CTRL_TRIM_CLEAR);
    pred_ticks_run(12);
    read_trim_all();
  endtask

  // Until the valid bit falls, with PRED(5) read after every move. The table in use moves at
  // every window end, so the value that the adoption must leave readable is that of the last read
  // with no move between it and the adoption, which takes place in the cycle before the stamp.
  task automatic pred_adopt_watch(output longint stamp, output int old_pred,
                                  output longint old_read);
    logic adopted = 1'b0;
    logic [31:0] data;
    longint target;
    stamp = -1;
    old_pred = 0;
    old_read = -1;
    fork
      begin
        for (int k = 0; k < 12000 && pred_model_valid(); k++) @(negedge clk);
        stamp = alb_model_cycle() - 1;
        adopted = 1'b1;
      end
      while (!adopted) begin
        target = pred_next_move(alb_model_cycle()) + 4;
        while (!adopted && alb_model_cycle() < target - 2) @(negedge clk);
        if (!adopted) begin
          pred_read_at(ALB_PRED0 + 12'(4 * 5), target, data);
          if (!adopted || target < stamp) begin
            old_pred = int'(data[19:0]);
            old_read = target;
          end
        end
      end
    join
    if (old_read >= 0 && pred_move_in(old_read + 1, stamp - 1)) old_read = -1;
  endtask

  // Table adoptions under a binding cap: one stamped inside the forming of a table, one outside
  // it after a resync, and one followed by a restarting sync whose tick finds the valid bit 0
  task automatic test_pred_adopt();
    pred_sample_t s, held;
    int ratio, old_pred;
    logic [31:0] data;
    longint stamp, s0, w, old_read;
    int in_forming = 0, out_forming = 0;
    pred_start(12);
    tel_ready_pct = 80;
    pred_budget(pred_pick(5, 50));
    pred_ticks_run(12);
    for (int rep = 0; rep < 4; rep++) begin
      phase = $sformatf("table adoption %0d", rep);
      if (rep == 1) begin
        // Ticks 250 cycles past a window end, so that the adoption lands outside the forming
        s0 = alb_model_s0();
        w = s0 + PRED_WINDOW * ((alb_model_cycle() + 1500 - s0) / PRED_WINDOW + 1);
        while ((w + 250 - alb_model_last_boundary()) % PRED_TICK < 40) w += PRED_WINDOW;
        pred_tick_at(w + 250, 1'b1, s);
        pred_ticks_run(3);
      end
      pred_tick(held);
      ratio = rep % 2 ? 300 : 290;
      write_entry(5, 125, ratio);
      commit();
      pred_adopting = 1'b1;
      pred_adopt_watch(stamp, old_pred, old_read);
      require(!pred_model_valid(), "no table adoption after the commit");
      apb_read(ALB_CAP_STATE, data);
      require(!data[12], $sformatf("CAP_STATE 0x%08h after TABLE_ADOPT", data));
      held.lo = int'(data[3:0]);
      held.n = int'(data[7:4]);
      apb_read(ALB_CAP_CORR, data);
      held.corr = int'(data);
      apb_read(ALB_PRED0 + 12'(4 * 5), data);
      require(old_read >= 0, "no PRED(5) read after the last move before the adoption");
      require(int'(data) == old_pred, $sformatf(
              "PRED(5) %0d right after the adoption, %0d in cycle %0d before it", data, old_pred,
              old_read));
      if ((stamp - alb_model_s0()) % PRED_WINDOW <= PRED_VISIBLE) in_forming++;
      else out_forming++;
      $display("[%s] adoption %0d stamped %0d cycles after a window end", test_name, rep,
               (stamp - alb_model_s0()) % PRED_WINDOW);
      if (rep == 2) begin
        phase = "restarting sync while the table is invalid";
        pred_tick_at(alb_model_cycle() + 60, 1'b1, s);
        require(!s.valid && s.ceiling == 15 && s.lo == held.lo && s.n == held.n && s.j == 0 &&
                    s.corr == held.corr, $sformatf(
                "tick with the table invalid: %s, before %s", pred_text(s), pred_text(held)));
      end
      for (int k = 0; k < 3000 && !pred_model_valid(); k++) @(negedge clk);
      require(pred_model_valid(), "no table after the adoption");
      pred_tick(s);
      pred_adopting = 1'b0;
      pred_ticks_run(8);
    end
    $display("[%s] adoptions inside the forming %0d, outside %0d", test_name,
             in_forming, out_forming);
    require(in_forming > 0 && out_forming > 0, "adoptions not both inside and outside the forming");
  endtask

  // Resets in mid-pattern, each with an access in the first cycle after it
  task automatic test_pred_reset();
    pred_sample_t s;
    logic [31:0] data;
    int corr, lo, n, j, ceiling, valid, next_budget;
    logic [11:0] first[3] = '{ALB_CAP_STATE, ALB_CAP_CORR, ALB_PRED0};
    pred_start(12);
    pred_budget(pred_pick(3, 50));
    for (int rep = 0; rep < 4; rep++) begin
      phase = $sformatf("pattern before reset %0d", rep);
      pred_ticks_run($urandom_range(8, 12));
      alb_model_pred_cap(corr, lo, n, j, ceiling, valid);
      require(n > 0 && n < 10, $sformatf("no pattern before the reset: n %0d", n));
      next_budget = pred_pick(3, 20 + 20 * rep);
      wait_cycles($urandom_range(3990));
      phase = $sformatf("reset %0d in mid-pattern, j %0d of n %0d", rep, j, n);
      reset_with_access(rep == 3 ? 1 : $urandom_range(2, 4),
                        first[rep%3] + 12'(rep == 2 ? 4 * $urandom_range(15) : 0));
      apb_read(ALB_CAP_STATE, data);
      require(data == 32'h00F, $sformatf("CAP_STATE 0x%08h after reset", data));
      apb_read(ALB_CAP_CORR, data);
      require(data == 0, $sformatf("CAP_CORR 0x%08h after reset", data));
      for (int q = 0; q < 16; q++) begin
        apb_read(ALB_PRED0 + 12'(4 * q), data);
        require(data == 0, $sformatf("PRED(%0d) 0x%08h after reset", q, data));
      end
      apb_read(ALB_CAP_CFG, data);
      require(data == PRED_CAP_CFG, $sformatf("CAP_CFG 0x%08h after reset", data));
      apb_read(ALB_CAP_GAIN, data);
      require(data == PRED_CAP_GAIN, $sformatf("CAP_GAIN 0x%08h after reset", data));
      apb_read(ALB_EST_K, data);
      require(data == PRED_EST_K, $sformatf("EST_K 0x%08h after reset", data));
      pred_config_early(0, next_budget);
      wait_cycles(30);
      pulse_sync();
      wait_boot();
      pred_wait_valid(10);
    end
    pred_ticks_run(10);
  endtask

  // Reads around the cycles in which the values change: CAP_STATE and CAP_CORR at B+15 and B+16,
  // PRED in the move cycle and the one after; writes to the read-only registers; CAP_CFG and
  // EST_K field masks, and a change of the activity shift
  task automatic test_pred_regs();
    pred_sample_t s;
    logic [31:0] data, prev;
    longint b, w;
    int q;
    int lo, step, ties;
    max_cycles = 2_000_000;
    pred_load = 12;
    start_common(4);
    tel_ready_pct = 80;
    apb_write(ALB_POLICY_CFG, 32'h02F);
    apb_write(ALB_CAP_GAIN, 32'h0);  // I stays 0 from reset, so E' = E
    commit();
    pred_kp = 0;
    pred_ki = 0;
    pred_wait_valid(10);

    // Budgets on the compares: E = PP[lo] + step / 4 puts 20 (E' - PP[lo]) on 5 step (k = 3)
    phase = "budgets on the compares of lo and n";
    lo = 2;
    for (int q = 13; q >= 2; q--) begin
      step = alb_model_pred_pp(q + 1) - alb_model_pred_pp(q);
      if (step % 4 == 0) lo = q;
    end
    step = alb_model_pred_pp(lo + 1) - alb_model_pred_pp(lo);
    ties = pred_ties;
    pred_budget(alb_model_pred_pp(lo) + step / 4);
    pred_ticks_run(5);
    pred_budget(alb_model_pred_pp(lo));
    pred_ticks_run(3);
    pred_tick(s);
    require(s.corr == 0, $sformatf("I moved with KI 0: %s", pred_text(s)));
    $display("[%s] ticks on a compare in P%0d/P%0d (step %0d mW): %0d", test_name, lo, lo + 1,
             step, pred_ties - ties);
    require(pred_ties > ties, "no tick with E' on a compare");
    pred_gains(0, PRED_KI);
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(4);

    phase = "writes to the read-only cap registers";
    apb_write(ALB_CAP_CORR, 32'h1234_5678);
    apb_write(ALB_CAP_STATE, 32'h0000_0FFF);
    apb_write(ALB_PRED0 + 12'h3C, 32'h000F_FFFF);
    apb_write(ALB_CAP_CFG, 32'hFFFF_FFFF);
    apb_read(ALB_CAP_CFG, data);
    require(data == 32'h0000_00F1, $sformatf("CAP_CFG reads 0x%08h after all ones", data));
    apb_write(ALB_CAP_CFG, PRED_CAP_CFG);
    apb_write(ALB_EST_K, 32'hFFFF_FFFF);
    apb_read(ALB_EST_K, data);
    require(data == 32'h000F_FFFF, $sformatf("EST_K reads 0x%08h after all ones", data));
    apb_write(ALB_EST_K, PRED_EST_K | 32'h0002_0000);  // k_act 3
    commit();
    for (int rep = 0; rep < 10; rep++) begin
      phase = $sformatf("CAP_STATE and CAP_CORR around B+16, %0d", rep);
      if (rep == 5) pred_budget(pred_pick(4, 30));
      b = alb_model_last_boundary() + PRED_TICK;
      apb_read_in(rep % 2 ? ALB_CAP_CORR : ALB_CAP_STATE, prev, b + (rep % 2 ? 12 : 15));
      apb_read_in(rep % 2 ? ALB_CAP_CORR : ALB_CAP_STATE, data, b + (rep % 2 ? 16 : 18));
      phase = $sformatf("PRED around its move, %0d", rep);
      w = alb_model_s0() + PRED_WINDOW * ((alb_model_cycle() + 20 - alb_model_s0()) / PRED_WINDOW
          + 1);
      q = $urandom_range(2, 15);
      apb_read_in(ALB_PRED0 + 12'(4 * q), prev, w + (rep % 2 ? 189 : 191));
      apb_read_in(ALB_PRED0 + 12'(4 * q), data, w + (rep % 2 ? 192 : 194));
      pred_tick(s);
    end
    phase = "k_act back to its reset value";
    apb_write(ALB_EST_K, PRED_EST_K);
    commit();
    pred_ticks_run(4);
    phase = "reads in the first cycle after reset";
    wait_cycles($urandom_range(2000));
    reset_with_access(2, ALB_CAP_CORR);
    wait_cycles(5);
    reset_with_access(1, ALB_PRED0 + 12'(4 * $urandom_range(15)));
    wait_cycles(30);
    pulse_sync();
    wait_boot();
    apb_write(ALB_POLICY_CFG, 32'h02F);
    commit();
    pred_wait_valid(10);
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(8);
  endtask

  // Ticks in which I must reach one clamp. The peak limit holds the cluster below P15 while the
  // power is high, and P15 stays fresh with the activity it had before, so once the limit lets go
  // the error can turn and take I away from the clamp again.
  task automatic pred_clamp_ticks(input int count, input logic upper);
    pred_sample_t s;
    int reached = 0;
    repeat (count) begin
      pred_tick(s);
      reached += int'(s.corr == (upper ? 1 : -1) * (s.budget / 8 * 256));
    end
    require(reached > 0, $sformatf("I never at its %s clamp in %0d ticks: %s",
                                   upper ? "upper" : "lower", count, pred_text(s)));
    $display("[%s] ticks at the %s clamp: %0d of %0d", test_name, upper ? "upper" : "lower",
             reached, count);
  endtask

  // Prediction errors beyond the 16-bit error range in both directions, with the activity frozen
  // by k_act 15 while the load moves: I runs into both clamps, and a full proportional term at
  // ESHIFT 0 takes E' below zero
  task automatic test_pred_clamps();
    pred_sample_t s;
    int floor_ticks = 0;
    pred_start(12);
    tel_ready_pct = 80;
    phase = "weights raised sixteenfold";
    for (int j = 0; j < 16; j++) apb_write(12'h180 + 12'(4 * j), 32'h4000_4000);
    commit();
    pred_ticks_run(4);
    pred_budget(pred_pick(5, 50));
    pred_ticks_run(6);

    phase = "load dropped under a frozen activity";
    apb_write(ALB_EST_K, PRED_EST_K | 32'h000E_0000);
    commit();
    pred_ticks_run(1);
    pred_load = 1;
    pred_clamp_ticks(15, 1'b1);

    phase = "load raised under a frozen activity";
    apb_write(ALB_EST_K, PRED_EST_K);
    commit();
    pred_ticks_run(4);
    apb_write(ALB_EST_K, PRED_EST_K | 32'h000E_0000);
    commit();
    pred_ticks_run(1);
    pred_load = 14;
    pred_clamp_ticks(15, 1'b0);

    phase = "full proportional term at ESHIFT 0";
    apb_write(ALB_CAP_CFG, 32'h01);
    pred_gains(32767, PRED_KI);
    for (int t = 0; t < 12; t++) begin
      pred_tick(s);
      floor_ticks += int'(s.valid && s.lo == 0 && s.n == 0);
    end
    require(floor_ticks > 0, "E' never fell below PP[0]");

    phase = "gains, shift, weights and load back";
    apb_write(ALB_CAP_CFG, PRED_CAP_CFG);
    apb_write(ALB_EST_K, PRED_EST_K);
    for (int j = 0; j < 16; j++) apb_write(12'h180 + 12'(4 * j), 32'h0400_0400);
    pred_gains(0, PRED_KI);
    pred_load = 12;
    pred_ticks_run(10);
    $display("[%s] ticks with E' below PP[0]: %0d", test_name, floor_ticks);
  endtask

  // Read whose access phase must land in the given cycle
  task automatic pred_read_at(input logic [11:0] addr, input longint target,
                              output logic [31:0] data);
    require(alb_model_cycle() <= target - 2, $sformatf(
            "read of 0x%03h in cycle %0d missed (model at %0d)", addr, target, alb_model_cycle()));
    apb_read_in(addr, data, target);
  endtask

  // Restart whose next tick B stamps an adoption committed at B in B+4 = S0+400(10g+16)+d, d cycles
  // after the window end at which group g enters
  function automatic longint pred_group_restart(input int d);
    longint s0 = alb_model_s0();
    longint m = (alb_model_cycle() + 3000 - s0) / PRED_WINDOW + 1;
    while (m % 10 != 6) m++;
    return s0 + PRED_WINDOW * m + d - 4;
  endfunction

  // Table adoptions stamped at S0+400(k+1)+d for d = 190 to 193. A restart at a chosen phase puts
  // the next tick B so that B + 4, the stamp of an adoption committed at B while idle, falls there.
  // A group enters at that window end, and its windows run at another load, so the table formed
  // there differs from the one in use. CAP_STATE is read in the cycle before the stamp, or in the
  // stamp cycle, and PRED after it.
  task automatic test_pred_adopt_move();
    pred_sample_t s;
    int offsets[4] = '{190, 191, 192, 193};
    int table_before[16], table_after[16];
    logic [31:0] data;
    longint restart, b, w, stamp;
    int d, q, differ;
    logic in_stamp;
    pred_start(12);
    tel_ready_pct = 80;
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(12);
    for (int rep = 0; rep < 8; rep++) begin
      d = offsets[rep%4];
      in_stamp = rep >= 4;
      phase = $sformatf("restart for an adoption at S0+400(k+1)+%0d", d);
      // A restart in the schedule of a tick of the running grid would abandon it, so the grid is
      // moved by half a tick first
      restart = pred_group_restart(d);
      if ((restart - alb_model_last_boundary()) % PRED_TICK < 40) begin
        pred_tick_at(alb_model_last_boundary() + PRED_TICK / 2, 1'b1, s);
        restart = pred_group_restart(d);
      end
      b = restart + PRED_TICK;
      stamp = b + 4;
      w = stamp - d;
      wait_model_cycle(w - 16 * PRED_WINDOW + 1);
      pred_load = pred_load == 12 ? 14 : 12;
      pred_tick_at(restart, 1'b1, s);

      phase = $sformatf("adoption stamped at S0+400(k+1)+%0d, reads %s", d,
                        in_stamp ? "in the stamp cycle" : "before the stamp");
      write_entry(15, 180, rep % 2 ? 800 : 790);
      commit();
      wait_model_cycle(w - 200);
      pred_read_table(table_before);
      require(pred_model_valid() && alb_model_seq_busy() == 0, $sformatf(
              "valid bit %0b, sequencer busy %0d before the adoption", pred_model_valid(),
              alb_model_seq_busy()));
      pred_adopting = 1'b1;
      q = $urandom_range(2, 15);
      if (in_stamp) begin
        pred_read_at(ALB_CAP_STATE, stamp, data);
        require(!data[12], $sformatf("CAP_STATE 0x%08h in the stamp cycle", data));
        pred_read_at(ALB_PRED0 + 12'(4 * q), stamp + 3, data);
      end else begin
        pred_read_at(ALB_CAP_STATE, stamp - 1, data);
        require(data[12], $sformatf("CAP_STATE 0x%08h in the cycle before the stamp", data));
        pred_read_at(ALB_PRED0 + 12'(4 * q), stamp + 2, data);
      end
      pred_read_table(table_after);
      apb_read(ALB_CAP_STATE, data);
      require(!data[12], $sformatf("CAP_STATE 0x%08h after the stamp", data));

      // From the stamp on the table stays as it was unless the move came first
      differ = 0;
      for (int k = 0; k < 16; k++) differ += int'(table_after[k] != table_before[k]);
      if (d <= 192)
        require(differ == 0, $sformatf("PRED changed in %0d states after an adoption stamped at +%0d",
                                       differ, d));
      else
        require(differ > 0, "the table moved at +191 equals the one before the load step");
      $display("[%s] adoption stamped at +%0d: %0d PRED values changed", test_name, d, differ);

      phase = $sformatf("cap ticks after the adoption at +%0d", d);
      for (int k = 0; k < 3000 && !pred_model_valid(); k++) @(negedge clk);
      require(pred_model_valid(), "no table after the adoption");
      pred_adopting = 1'b0;
      pred_ticks_run(3);
    end
  endtask

  // LIVE read in each cycle from B to B+17 of cap ticks that move the ceiling, a third of the
  // cycles per tick. The changes come from the pattern, from budget cuts and raises, and from
  // commits that clear and set CAP_CFG.EN.
  typedef enum int {
    LIVE_CUT,
    LIVE_RAISE,
    LIVE_EN_CLEAR,
    LIVE_EN_SET
  } pred_live_kind_t;
  int pred_live_hits[4][18];

  // Reads at B-3, at every third cycle from B+first to B+17, and at B+20. A tick that commits EN
  // counts as that kind, any other by the direction of the change.
  task automatic pred_live_tick(input int first, input logic en_commit);
    longint b = alb_model_last_boundary() + PRED_TICK;
    logic [31:0] data;
    int ceiling_before, ceiling_after;
    pred_live_kind_t kind;
    pred_read_at(ALB_LIVE, b - 3, data);
    ceiling_before = int'(data[23:20]);
    for (int offset = first; offset <= 17; offset += 3) pred_read_at(ALB_LIVE, b + offset, data);
    pred_read_at(ALB_LIVE, b + 20, data);
    ceiling_after = int'(data[23:20]);
    if (ceiling_before == ceiling_after) return;
    if (en_commit) kind = pred_enabled ? LIVE_EN_SET : LIVE_EN_CLEAR;
    else kind = ceiling_after < ceiling_before ? LIVE_CUT : LIVE_RAISE;
    for (int offset = first; offset <= 17; offset += 3) pred_live_hits[kind][offset]++;
  endtask

  task automatic test_pred_live();
    string names[4] = '{"cut", "raise", "commit clearing EN", "commit setting EN"};
    int missing;
    pred_start(12);
    tel_ready_pct = 80;
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(10);

    phase = "LIVE around the ticks of a pattern";
    for (int t = 0; t < 30; t++) pred_live_tick(t % 3, 1'b0);

    phase = "LIVE around budget cuts and raises";
    for (int t = 0; t < 6; t++) begin
      pred_budget(t % 2 ? pred_pick(7, 50) : pred_pick(2, 50));
      pred_live_tick(t % 3, 1'b0);
    end

    phase = "LIVE around commits of CAP_CFG.EN";
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(3);
    for (int t = 0; t < 6; t++) begin
      apb_write(ALB_CAP_CFG, t % 2 ? PRED_CAP_CFG : PRED_CAP_CFG & ~32'h1);
      commit();
      pred_enabled = t % 2 == 1;
      pred_live_tick(t % 3, 1'b1);
    end
    pred_ticks_run(3);

    missing = 0;
    for (int k = 0; k < 4; k++)
      for (int offset = 0; offset <= 17; offset++)
        if (pred_live_hits[k][offset] == 0) begin
          $display("[%s] no LIVE read in B+%0d of a tick with a %s", test_name, offset, names[k]);
          missing++;
        end
    require(missing == 0, $sformatf("%0d cycles of B to B+17 not read around a change", missing));
  endtask

  // Restarting syncs at B+o of cap ticks that move the ceiling, with LIVE read at every third
  // cycle from B to S'+20. A sync in B+1 to B+9 cuts the tick before its ceiling shows, and with
  // +LATE one in B+10 to B+15 lets it show until the sync.
  task automatic test_pred_live_resync();
    int early[4] = '{1, 3, 5, 9};
    int late[4] = '{10, 12, 15, 11};
    logic [31:0] data;
    longint b, restart;
    int o;
    pred_start(12);
    tel_ready_pct = 80;
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(10);
    for (int rep = 0; rep < 12; rep++) begin
      o = $test$plusargs("LATE") ? late[rep%4] : early[rep%4];
      phase = $sformatf("LIVE around a restarting sync at B+%0d", o);
      pred_budget(rep % 2 ? pred_pick(7, 50) : pred_pick(2, 50));
      b = alb_model_last_boundary() + PRED_TICK;
      restart = b + o;
      fork
        begin
          wait_model_cycle(restart);
          gsync = 1'b1;
          @(negedge clk);
          gsync = 1'b0;
        end
        for (longint c = b - 3 + rep / 4; c <= restart + 20; c += 3) pred_read_at(ALB_LIVE, c, data);
      join
      require(alb_model_last_boundary() == restart, $sformatf(
              "no restart in cycle %0d (latest boundary %0d)", restart, alb_model_last_boundary()));
      pred_ticks_run(2);
    end
  endtask

  // IDLE WINDOWS, FIRST ACTIVITY AND PER-STATE ACTIVITY
  // Helpers shared by the tests of review rows I-1 to I-4, M-1 and M-2
  task automatic pred_work_set(input pred_work_t mode, input int load);
    pred_work_load = load;
    pred_launch_load = load;
    pred_drain_start = PRED_NEVER;
    pred_idle_start = PRED_NEVER;
    pred_launch = 0;
    pred_work = mode;
  endtask

  // Idle from now until pred_launch_now
  task automatic pred_idle_now();
    pred_drain_start = 0;
    pred_idle_start = 0;
    pred_launch = PRED_NEVER;
    pred_work = PRED_WORK_PHASE;
  endtask

  // A load step outside a gap
  task automatic pred_load_step(input int load);
    pred_work_load = load;
    pred_launch_load = load;
  endtask

  task automatic pred_launch_now(output longint launch);
    launch = alb_model_cycle() + 1;
    pred_launch = launch;
  endtask

  task automatic pred_ticks_last(input int count, output pred_sample_t s);
    repeat (count) pred_tick(s);
  endtask

  // Ticks with the target check from now, a load or budget step before them
  task automatic pred_settle_run(input int count);
    pred_settle = 1'b1;
    pred_since_step = 0;
    pred_ticks_run(count);
    pred_settle = 1'b0;
  endtask

  // Largest change of PP[2] to PP[15] from one table to the other, in tenths of a percent
  function automatic int pred_change(input int from[16], input int to[16]);
    int worst = 0, change;
    for (int q = 2; q < 16; q++) begin
      change = from[q] == 0 ? 1000 : (to[q] > from[q] ? to[q] - from[q] : from[q] - to[q]) * 1000
          / from[q];
      if (change > worst) worst = change;
    end
    return worst;
  endfunction

  function automatic string pred_table_text(input int pp[16]);
    string text = "";
    for (int q = 0; q < 16; q++) text = {text, $sformatf(" %0d", pp[q])};
    return text;
  endfunction

  // A drain of the given cycles with work pending, an idle span, and work again at launch_load.
  // With aligned set the idle span starts at a window end. The tables are those of the tick
  // before the drain and of the last tick before the launch.
  task automatic pred_gap(input int drain, input longint idle, input logic aligned,
                          input int launch_load, output int prior[16], output int at_launch[16]);
    pred_sample_t s;
    longint s0 = alb_model_s0();
    longint start;
    start = s0 + PRED_WINDOW * ((alb_model_cycle() + drain + 2 * PRED_WINDOW - s0) / PRED_WINDOW);
    if (!aligned) start += $urandom_range(1, PRED_WINDOW - 1);
    pred_launch_load = launch_load;
    pred_drain_start = start - drain;
    pred_idle_start = start;
    pred_launch = start + idle;
    pred_work = PRED_WORK_PHASE;
    pred_gaps++;
    pred_read_table(prior);
    at_launch = prior;
    while (alb_model_last_boundary() + PRED_TICK <= pred_launch) begin
      pred_tick(s);
      if (alb_model_cycle() + 200 < pred_launch) pred_read_table(at_launch);
    end
    pred_work_load = launch_load;
  endtask

  // I-1: a dip of work pending of 1 to 12 cycles in every window, with load steps up and down.
  // Within a pattern of ten ticks the lo state of the pair must have taken the new load.
  task automatic test_pred_i1_dips();
    pred_sample_t s;
    int prior[16], after[16];
    int loads[2] = '{14, 9};
    int change;
    pred_start(12);
    tel_ready_pct = 80;
    pred_work_set(PRED_WORK_DIPS, 12);
    phase = "I-1 dips of work pending in every window";
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(8);
    foreach (loads[k]) begin
      phase = $sformatf("I-1 load step from %0d to %0d with dips", pred_work_load, loads[k]);
      pred_read_table(prior);
      pred_load_step(loads[k]);
      pred_ticks_last(11, s);
      pred_read_table(after);
      change = (after[s.lo] - prior[s.lo]) * 1000 / prior[s.lo];
      $display("[%s] load %0d: PP[%0d] %0d to %0d", test_name, loads[k], s.lo, prior[s.lo],
               after[s.lo]);
      require(s.valid && s.lo >= 2 && (k == 0 ? change >= 50 : change <= -50), $sformatf(
              "the table did not follow a load step with dips: PP[%0d] %0d to %0d, %s", s.lo,
              prior[s.lo], after[s.lo], pred_text(s)));
    end
    phase = "I-1 budget step with dips";
    pred_budget(pred_pick(4, 50));
    pred_settle_run(PRED_SETTLE_TICKS + 5);
  endtask

  // I-1: a held load with an idle window (1 us and a few cycles) in every ten, after a budget
  // step and after a load step, with the 3% target from 300 us on
  task automatic test_pred_i1_bubbles();
    pred_start(12);
    tel_ready_pct = 80;
    pred_bubble_slot = $urandom_range(9);
    pred_work_set(PRED_WORK_BUBBLES, 12);
    phase = "I-1 held load with a 1 us gap every 10 us";
    pred_budget(pred_pick(3, 50));
    pred_settle_run(PRED_SETTLE_TICKS + 6);
    phase = "I-1 load step with a 1 us gap every 10 us";
    pred_load_step(14);
    pred_settle_run(PRED_SETTLE_TICKS + 6);
  endtask

  // I-2: phase drains of 400 to 1,600 cycles with work pending, each ending in an idle gap of 20
  // to 150 us, then a launch. No drain window may enter, so the table at the launch must be the
  // one before the drain, also after a gap that leaves every state stale.
  task automatic test_pred_i2();
    int drains[4] = '{400, 1000, 1600, 0};
    int gaps_us[4] = '{20, 40, 60, 150};
    int prior[16], at_launch[16];
    int change;
    max_cycles = 2_500_000;
    drains[3] = $urandom_range(400, 1600);
    pred_start(12);
    tel_ready_pct = 80;
    pred_work_set(PRED_WORK_PHASE, 12);
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(10);
    foreach (drains[rep]) begin
      phase = $sformatf("I-2 drain of %0d cycles and a gap of %0d us", drains[rep], gaps_us[rep]);
      pred_gap(drains[rep], 400 * gaps_us[rep], rep % 2 == 0, 12, prior, at_launch);
      change = pred_change(prior, at_launch);
      $display("[%s] drain %0d, gap %0d us: table at the launch within %0d.%0d%% of the one before",
               test_name, drains[rep], gaps_us[rep], change / 10, change % 10);
      require(change <= 20, $sformatf("the drain taught the activity: before%s, at the launch%s",
                                      pred_table_text(prior), pred_table_text(at_launch)));
      phase = $sformatf("I-2 launch after a gap of %0d us", gaps_us[rep]);
      if (rep < 3) pred_ticks_run(8);
    end
    pred_settle_run(PRED_SETTLE_TICKS + 5);
  endtask

  // Reset or power-up with the cluster idle, PRED_CFG and the configuration written before the
  // sync that S0 commits, and the tick at S0
  task automatic pred_boot(input logic power_up, input int act_init, input int budget_mw,
                           output pred_sample_t s);
    logic [31:0] data;
    pred_idle_now();
    if (power_up) begin
      do_reset(5);
      @(negedge clk);
      check_enable = 1'b1;
    end else begin
      wait_cycles($urandom_range(3999));
      reset_with_access($urandom_range(1, 4), ALB_CAP_STATE);
    end
    pred_idle_now();
    apb_read(ALB_PRED_CFG, data);
    require(data == PRED_ACT_INIT_RESET, $sformatf("PRED_CFG 0x%08h after reset", data));
    if (act_init != PRED_ACT_INIT_RESET) apb_write(ALB_PRED_CFG, act_init);
    pred_config_early(0, budget_mw);
    wait_cycles(40);
    pulse_sync();
    pred_tick_at(alb_model_last_boundary(), 1'b0, s);
    require(!s.valid && s.ceiling == 15, $sformatf("tick at S0 after reset: %s", pred_text(s)));
  endtask

  // Idle ticks after a boot or a commit of PRED_CFG: a table from ACT_INIT or none at all
  task automatic pred_idle_ticks(input int count, input logic with_table, output int pp[16]);
    pred_sample_t s;
    repeat (count) begin
      pred_tick(s);
      pred_read_table(pp);
      require(s.valid == with_table, $sformatf("valid bit %0b while idle: %s", s.valid, pred_text(s)));
      if (!with_table)
        foreach (pp[q])
          require(pp[q] == 0, $sformatf("PRED without a table:%s", pred_table_text(pp)));
    end
  endtask

  // PRED_CFG written and committed at the next tick
  task automatic pred_act_init(input int act_init);
    pred_sample_t s;
    apb_write(ALB_PRED_CFG, act_init);
    commit();
    pred_tick(s);
  endtask

  // Ticks with the ceiling below 15 at every tick whose snapshot holds a table. The valid bit of
  // CAP_STATE, read at B+16, must be 1 from first_table on.
  task automatic pred_table_ticks(input int count, input longint first_table);
    pred_sample_t s;
    repeat (count) begin
      pred_tick(s);
      require(s.valid == (s.b + 16 >= first_table), $sformatf(
              "valid bit %0b at B = %0d, first table due at %0d: %s", s.valid, s.b, first_table,
              pred_text(s)));
      require(s.b < first_table || s.ceiling < 15, $sformatf("ceiling 15 with a table: %s",
                                                            pred_text(s)));
    end
  endtask

  // Work from the next cycle. From no table, the first table moves PRED_VISIBLE cycles after the
  // close of the first group that enters.
  task automatic pred_launch_ticks(input int count, input logic no_table);
    longint launch, first, group, first_table = 0;
    pred_launch_now(launch);
    pred_since_step = 0;
    // The window of the launch follows an idle one and is left out. The first group that holds
    // GROUP_MIN used windows enters one window after its last could.
    if (no_table) begin
      first = (launch - alb_model_s0()) / PRED_WINDOW + 1;
      group = first / 10 + (first % 10 > 10 - PRED_GROUP_MIN ? 1 : 0);
      first_table = alb_model_s0() + PRED_WINDOW * (10 * group + 16) + PRED_VISIBLE;
    end
    pred_table_ticks(count, first_table);
  endtask

  // Launch in the middle of a window, placed so that the first group after the launch keeps the
  // given number of used windows
  task automatic pred_launch_in_group(input int windows, input int count);
    longint s0 = alb_model_s0();
    longint w = (alb_model_cycle() - s0) / PRED_WINDOW + 1;
    while ((w + 1) % 10 != (10 - windows) % 10) w++;
    wait_model_cycle(s0 + PRED_WINDOW * w + PRED_WINDOW / 2);
    pred_launch_ticks(count, 1'b1);
  endtask

  // I-3: reset, idle and a launch, with the first table from ACT_INIT at its reset value, at 0
  // and at 24,000 and 96,000. The dynamic part of every PP is linear in the activity, so the
  // three tables of a non-zero ACT_INIT must lie on a line, and P0 and P1 must not move.
  task automatic test_pred_i3();
    pred_sample_t s;
    int t24[16], t48[16], t96[16], pp[16];
    int boot_budget, step, bend;
    max_cycles = 2_000_000;
    pred_load = 12;
    tel_ready_pct = 80;
    foreach (margin_level[m]) margin_level[m] = 32;

    phase = "I-3 power-up idle, ACT_INIT at its reset value";
    pred_boot(1'b1, PRED_ACT_INIT_RESET, 20'hFFFFF, s);
    pred_idle_ticks(3, 1'b1, t48);
    boot_budget = pred_pick(3, 50);
    pred_budget(boot_budget);
    pred_idle_ticks(2, 1'b1, pp);
    require(pred_change(t48, pp) == 0, "the table from ACT_INIT moved while idle");
    phase = "I-3 launch after the power-up";
    pred_load_step(12);
    pred_settle = 1'b1;
    pred_launch_ticks(12, 1'b0);
    phase = "I-3 ACT_INIT 0 committed after windows entered";
    pred_act_init(0);
    pred_table_ticks(PRED_SETTLE_TICKS - 6, 0);
    pred_settle = 1'b0;

    phase = "I-3 reset with ACT_INIT 0 committed at S0";
    pred_boot(1'b0, 0, boot_budget, s);
    pred_idle_ticks(3, 1'b0, pp);
    phase = "I-3 ACT_INIT 48,000 committed while idle";
    pred_act_init(PRED_ACT_INIT_RESET);
    pred_idle_ticks(2, 1'b1, pp);
    require(pred_change(t48, pp) == 0 && pp[0] == t48[0] && pp[1] == t48[1], $sformatf(
            "table from ACT_INIT 48,000 committed while idle%s, after power-up%s",
            pred_table_text(pp), pred_table_text(t48)));
    phase = "I-3 ACT_INIT 0 committed again while idle";
    pred_act_init(0);
    pred_idle_ticks(2, 1'b1, pp);
    require(pred_change(t48, pp) == 0, "the table moved with ACT_INIT 0 and no window entered");
    pred_launch_ticks(6, 1'b0);

    phase = "I-3 reset with ACT_INIT 24,000 committed at S0";
    pred_boot(1'b0, 24000, boot_budget, s);
    pred_idle_ticks(3, 1'b1, t24);
    phase = "I-3 ACT_INIT 96,000 committed while idle";
    pred_act_init(96000);
    pred_idle_ticks(2, 1'b1, t96);
    for (int q = 0; q < 16; q++) begin
      step = t48[q] - t24[q];
      bend = (t96[q] - t48[q]) - 2 * step;
      require((q < 2 ? step == 0 && t96[q] == t48[q] : step > 0) && bend >= -3 && bend <= 3,
              $sformatf("PP[%0d] from ACT_INIT 24,000, 48,000 and 96,000: %0d, %0d, %0d", q,
                        t24[q], t48[q], t96[q]));
    end
    $display("[%s] PP[15] from ACT_INIT 24,000, 48,000 and 96,000: %0d, %0d, %0d", test_name,
             t24[15], t48[15], t96[15]);
    pred_launch_ticks(6, 1'b0);

    // No table until a group enters, first with exactly GROUP_MIN windows left in the group of the
    // launch and then with one fewer
    phase = "I-3 reset with ACT_INIT 0, launch with GROUP_MIN windows left in its group";
    pred_boot(1'b0, 0, boot_budget, s);
    pred_idle_ticks(2, 1'b0, pp);
    pred_launch_in_group(PRED_GROUP_MIN, 8);
    phase = "I-3 reset with ACT_INIT 0, launch with GROUP_MIN - 1 windows left in its group";
    pred_boot(1'b0, 0, boot_budget, s);
    pred_idle_ticks(2, 1'b0, pp);
    pred_launch_in_group(PRED_GROUP_MIN - 1, 8);
  endtask

  // I-4: gaps with no entering window of FRESH + 1, 32, 34 and FRESH ticks, or with +LONG of 300.
  // A share of the events does not follow the clock, so the activity per core cycle falls from
  // P3 upwards. P3 and P4 are learned, then a pair above them, and the gap follows. Through the
  // gap P3 goes stale, so at the launch PP[3] must take the lower activity of a state above it.
  task automatic test_pred_i4();
    pred_sample_t s;
    int gaps[$];
    int prior[16], at_launch[16], unused[16];
    int lo;
    real a3, a_lo, limit;
    if ($test$plusargs("LONG")) gaps = '{300};
    else gaps = '{PRED_FRESH + 1, 32, 34, PRED_FRESH};
    max_cycles = 1_000_000 + 4000 * (gaps.sum() + 40 * gaps.size());
    pred_start(8);
    tel_ready_pct = 80;
    pred_fixed = 24;
    pred_work_set(PRED_WORK_PHASE, 8);
    foreach (gaps[g]) begin
      phase = $sformatf("I-4 pair P3/P4 before a gap of %0d ticks", gaps[g]);
      pred_budget(pred_pick(3, 50));
      pred_ticks_run(6);
      phase = $sformatf("I-4 pair above P4 before a gap of %0d ticks", gaps[g]);
      pred_budget(pred_pick(7, 50));
      pred_ticks_last(4, s);
      lo = s.lo;
      require(lo >= 5, $sformatf("pair too low before the gap: %s", pred_text(s)));
      phase = $sformatf("I-4 gap of %0d ticks with no entering window", gaps[g]);
      pred_read_table(prior);
      pred_gap(0, PRED_WINDOW * (10 * gaps[g] - PRED_HOLD - 1), 1'b1, 8, unused, at_launch);
      a3 = 8.0 + 24.0 * 50.0 / alb_model_pst_ratio(3);
      a_lo = 8.0 + 24.0 * 50.0 / alb_model_pst_ratio(lo);
      limit = prior[3] * (1.0 - (1.0 - a_lo / a3) / 2.0);
      $display("[%s] gap %0d ticks: PP[3] %0d before, %0d at the launch, limit %.0f (P%0d/P%0d)",
               test_name, gaps[g], prior[3], at_launch[3], limit, lo, lo + 1);
      require(at_launch[3] < limit, $sformatf(
              "P3 still fresh after a gap of %0d ticks: PP[3] %0d before, %0d at the launch",
              gaps[g], prior[3], at_launch[3]));
      // Beyond FRESH + 1 ticks the launch must find every state stale, or the gap missed its case
      if (gaps[g] > PRED_FRESH + 1)
        for (int q = 2; q < 16; q++)
          require(pred_age_seen[q] == PRED_FRESH + 1, $sformatf(
                  "model age of P%0d %0d at the launch after a gap of %0d ticks", q,
                  pred_age_seen[q], gaps[g]));
      phase = $sformatf("I-4 work after a gap of %0d ticks", gaps[g]);
      pred_ticks_run(5);
    end
  endtask

  // M-1: the cluster held gated (P0/P1, or P1 with +FLOOR1) for longer than FRESH ticks with
  // work pending. The valid bit must stay 1 and the ceiling at 1 or below, then a budget in P1/P2
  // and a raise into P3/P4 with the 3% target.
  task automatic test_pred_m1();
    pred_sample_t s;
    int floor = $test$plusargs("FLOOR1") ? 1 : 0;
    int gated = 0;
    pred_start(12);
    tel_ready_pct = 80;
    pred_budget(pred_pick(3, 50));
    pred_ticks_run(8);
    phase = $sformatf("M-1 gated hold at floor %0d", floor);
    apb_write(ALB_QOS_FLOOR, floor);
    commit();
    pred_budget((alb_model_pred_pp(0) + alb_model_pred_pp(1)) / 2);
    for (int t = 0; t < 2 * PRED_FRESH; t++) begin
      pred_tick(s);
      if (t > 0) begin
        require(s.valid && s.lo == 0 && s.ceiling <= 1 && s.cmd <= 1, $sformatf(
                "gated hold, tick %0d: %s, command P%0d", t, pred_text(s), s.cmd));
        gated++;
      end
    end
    phase = $sformatf("M-1 budget in P1/P2 after the hold, floor %0d", floor);
    pred_budget(pred_pick(1, 50));
    for (int t = 0; t < PRED_FRESH; t++) begin
      pred_tick(s);
      require(s.valid && s.ceiling <= 2, $sformatf("budget in P1/P2: %s", pred_text(s)));
    end
    phase = $sformatf("M-1 raise to P3/P4 after the hold, floor %0d", floor);
    pred_budget(pred_pick(3, 50));
    pred_settle_run(PRED_SETTLE_TICKS + 5);
    $display("[%s] gated ticks with the valid bit 1: %0d", test_name, gated);
  endtask

  // M-2: work, a load step that moves the activity past the band, then drains, idle gaps and
  // launches, first with the ceiling setting the command and then with the policy free to walk
  // down through the gap. The last launch of the first part holds for the 3% target.
  task automatic test_pred_m2();
    int prior[16], at_launch[16];
    int walked = 15;
    int bands;
    max_cycles = 2_500_000;
    pred_start(12);
    tel_ready_pct = 80;
    pred_work_set(PRED_WORK_PHASE, 12);
    pred_budget(pred_pick(6, 50));
    pred_ticks_run(10);
    phase = "M-2 load step past the band";
    bands = pred_band_ends;
    pred_load_step(8);
    pred_ticks_run(6);
    require(pred_band_ends > bands, "the load step moved no activity past the band");
    phase = "M-2 drain, 40 us gap and launch";
    pred_gap(1000, 40 * 400, 1'b0, 12, prior, at_launch);
    pred_ticks_run(8);
    phase = "M-2 drain, 60 us gap and held launch";
    pred_gap(1600, 60 * 400, 1'b1, 12, prior, at_launch);
    pred_settle_run(PRED_SETTLE_TICKS + 5);

    phase = "M-2 policy free through the gap";
    apb_write(ALB_POLICY_CFG, 32'h021);
    commit();
    pred_ticks_run(4);
    for (int rep = 0; rep < 2; rep++) begin
      phase = $sformatf("M-2 drain, gap and launch %0d with the policy free", rep);
      fork
        pred_gap(800, (30 + 20 * rep) * 400, rep == 0, 12, prior, at_launch);
        begin
          @(negedge clk);
          while (alb_model_cycle() < pred_launch) begin
            if (cmd_pstate < walked) walked = int'(cmd_pstate);
            @(negedge clk);
          end
        end
      join
      pred_ticks_run(8);
    end
    $display("[%s] lowest command in the gaps with the policy free: P%0d", test_name, walked);
  endtask

  task automatic run_pred_test(input string name);
    pred_work = PRED_WORK_LOAD;
    case (name)
      "pred_c1_cut_raise": test_pred_c1();
      "pred_c2_hold_step": test_pred_c2();
      "pred_c3_early_budget": test_pred_c3();
      "pred_c4_resync_forming": test_pred_c4();
      "pred_en_toggle": test_pred_en();
      "pred_trim": test_pred_trim();
      "pred_adopt": test_pred_adopt();
      "pred_reset": test_pred_reset();
      "pred_regs": test_pred_regs();
      "pred_clamps": test_pred_clamps();
      "pred_adopt_move": test_pred_adopt_move();
      "pred_live_ceiling": test_pred_live();
      "pred_live_resync": test_pred_live_resync();
      "pred_i1_dips": test_pred_i1_dips();
      "pred_i1_bubbles": test_pred_i1_bubbles();
      "pred_i2_drain": test_pred_i2();
      "pred_i3_boot": test_pred_i3();
      "pred_i4_gaps": test_pred_i4();
      "pred_m1_gated_hold": test_pred_m1();
      "pred_m2_idle_launch": test_pred_m2();
      "pred_busy_share": test_pred_busy_share();
      "pred_busy_tick_table": test_pred_busy_tick_table();
      "pred_alt_phase": test_load_alt_phase();
      "pred_load_step_floor": test_load_step_floor();
      "pred_gap_every_window": test_load_gap_every_window();
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase
    pred_work = PRED_WORK_LOAD;
    pred_load = 0;
    $display(
        "[%s] cap ticks %0d, law checks %0d (%0d skipped), target checks %0d (worst %.2f%%), largest |I| %.1f mW",
        name, pred_ticks, pred_law_checks, pred_law_skips, pred_settle_checks,
        100.0 * pred_worst, pred_corr_peak);
    if (pred_dips + pred_bubbles + pred_gaps > 0)
      $display("[%s] windows with a dip %0d, idle bubble windows %0d, gaps %0d, band ends %0d",
               name, pred_dips, pred_bubbles, pred_gaps, pred_band_ends);
  endtask
