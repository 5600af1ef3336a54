  // CAP TARGET UNDER LOAD PATTERNS

  // Level L in hundredths: every counter takes L x ratio / 800 events a cycle on average, with the
  // ratio of the model's settled P-state, so L 15 fills all 32 counters at a ratio of 800. The
  // second phase of an alternating load runs at load_alt_pct of the level. From load_gap_from on
  // every window holds one gap of load_gap_min to load_gap_max cycles, starting 20 cycles or more
  // into the window, with work pending low and no events.
  logic load_on = 1'b0;
  int load_level = 0;
  int load_alt_windows = 0;  // windows per phase, 0 for a held level
  int load_alt_pct = 100;
  int load_alt_offset = 0;  // cycles into a window at which the level changes
  int load_gap_min = 0;
  int load_gap_max = 0;
  longint load_gap_from = PRED_NEVER;
  int load_gap_at = 0;
  int load_gap_len = 0;
  int load_gaps = 0;
  int load_residue = 0;

  localparam int LOAD_EVENT_SCALE = 2500;  // 100 x 800 / 32
  localparam int LOAD_WINDOWS_100US = 100;

  always @(negedge clk) begin
    longint offset;
    int position, level, settled;
    logic pend;
    if (load_on) begin
      offset = alb_model_cycle() - alb_model_s0();
      position = offset >= 0 ? int'(offset % PRED_WINDOW) : 0;
      level = load_level;
      if (load_alt_windows > 0 && offset >= load_alt_offset &&
          ((offset - load_alt_offset) / (PRED_WINDOW * load_alt_windows)) % 2 == 1)
        level = load_level * load_alt_pct / 100;
      pend = 1'b1;
      if (offset >= 0 && alb_model_cycle() >= load_gap_from) begin
        if (position == 0) begin
          load_gap_len = $urandom_range(load_gap_min, load_gap_max);
          load_gap_at  = $urandom_range(20, PRED_WINDOW - load_gap_len);
          load_gaps++;
        end
        pend = position < load_gap_at || position >= load_gap_at + load_gap_len;
      end
      work_pend = pend;
      settled = alb_model_settled();
      if (pend && settled >= 2) load_residue += alb_model_pst_ratio(settled) * level;
      event_sum <= load_residue / LOAD_EVENT_SCALE;
      load_residue = load_residue % LOAD_EVENT_SCALE;
    end
  end

  // A reset of the design brings the gains back and leaves no tick before the next
  always @(negedge clk)
    if (!rst_n) begin
      pred_kp = PRED_KP;
      pred_ki = PRED_KI;
      pred_law_on = 1'b1;
      pred_prev_b = -1;
    end

  // TARGET CHECK
  // From 300 us to last_us after the step: at every window end the mean of POWER_1US over the
  // latest 100 windows within 3% of the budget, and the command span of every 100 us block from
  // 300 us at most one P-state. POWER_1US of a window is read 100 cycles after its end and must be
  // taken before the next result shows 64 cycles after the following window end.
  int load_checks = 0;
  int load_span_worst = 0;
  real load_worst = 0.0;

  task automatic load_watch_power(input longint step, input longint last, input int budget_mw);
    int ring[LOAD_WINDOWS_100US];
    int filled = 0, slot = 0;
    longint sum = 0, w;
    logic [31:0] data;
    real mean, err;
    w = alb_model_s0() + PRED_WINDOW * ((step - alb_model_s0()) / PRED_WINDOW + 1);
    for (; w <= last; w += PRED_WINDOW) begin
      wait_model_cycle(w + 100);
      apb_read(ALB_POWER_1US, data);
      require(alb_model_cycle() < w + PRED_WINDOW + 64, $sformatf(
              "POWER_1US of the window ending in %0d read too late, in %0d", w, alb_model_cycle()));
      if (filled == LOAD_WINDOWS_100US) sum -= ring[slot];
      else filled++;
      ring[slot] = int'(data[19:0]);
      sum += ring[slot];
      slot = (slot + 1) % LOAD_WINDOWS_100US;
      if (w >= step + 300 * 400 && filled == LOAD_WINDOWS_100US) begin
        mean = $itor(sum) / LOAD_WINDOWS_100US;
        err = (mean - budget_mw) / budget_mw;
        if (err < 0) err = -err;
        if (err > load_worst) load_worst = err;
        load_checks++;
        require(err <= 0.03, $sformatf(
                "100 us average %.1f mW, %.2f%% from the budget %0d mW, %0d us after the step",
                mean, 100.0 * (mean - budget_mw) / budget_mw, budget_mw, (w - step) / 400));
      end
    end
  endtask

  task automatic load_watch_span(input longint step, input longint last);
    longint block_end;
    int low, high;
    wait_model_cycle(step + 300 * 400);
    while (alb_model_cycle() < last) begin
      block_end = alb_model_cycle() + 100 * 400;
      low = 15;
      high = 0;
      while (alb_model_cycle() < block_end && alb_model_cycle() < last) begin
        if (int'(cmd_pstate) < low) low = int'(cmd_pstate);
        if (int'(cmd_pstate) > high) high = int'(cmd_pstate);
        @(negedge clk);
      end
      if (high - low > load_span_worst) load_span_worst = high - low;
      require(high - low <= 1, $sformatf(
              "command from P%0d to P%0d in the 100 us block ending in %0d", low, high,
              alb_model_cycle()));
    end
  endtask

  // Cap ticks with the checks of tb_pred_tests.svh while the target is watched up to last_us
  task automatic load_settle(input longint step, input int last_us, input int budget_mw);
    longint last = step + longint'(last_us) * 400;
    fork
      load_watch_power(step, last, budget_mw);
      load_watch_span(step, last);
      while (alb_model_last_boundary() + PRED_TICK + 200 < last) pred_ticks_run(1);
    join
    $display(
        "[%s] budget %0d mW: %0d target checks from 300 to %0d us, worst %.2f%%, widest span %0d",
        test_name, budget_mw, load_checks, last_us, 100.0 * load_worst, load_span_worst);
  endtask

  // SET-UP
  task automatic load_start(input logic policy_free, input int floor);
    max_cycles = 700_000;
    pred_work = PRED_WORK_OFF;
    pred_load = 0;
    tel_ready_pct = 80;
    load_on = 1'b1;
    start_common(4);
    if (!policy_free) apb_write(ALB_POLICY_CFG, 32'h02F);
    if (floor > 0) apb_write(ALB_QOS_FLOOR, floor);
    commit();
  endtask

  // Budget at a share of PRED(lo) to PRED(lo + 1) as the design shows them
  task automatic load_budget(input int lo, input int share_pct, output int budget_mw,
                             output longint step);
    int pp[16];
    pred_read_table(pp);
    budget_mw = pp[lo] + (pp[lo+1] - pp[lo]) * share_pct / 100;
    $display("[%s] PRED(%0d) %0d, PRED(%0d) %0d, budget %0d mW", test_name, lo, pp[lo], lo + 1,
             pp[lo+1], budget_mw);
    pred_budget(budget_mw);
    step = alb_model_cycle();
  endtask

  task automatic load_wait_us(input longint from, input int micro);
    wait_model_cycle(from + longint'(micro) * 400);
  endtask

  // TESTS
  // L 7.5 and 2.25 in turns of five windows, the level changing 336 cycles into a window, and
  // the same pattern at L 15. The budget is placed 16% into P11/P12 as PRED shows it 300 us into
  // the load at 7.5, the load moves to 15 with the budget, and back to 7.5 300 us later. The
  // phases before the step are 300 us where the target cases hold them for 500, and the average
  // is checked from 300 to 450 us after the step.
  task automatic test_load_alt_phase();
    int budget_mw;
    longint s0, placed, step;
    load_level = 750;
    load_alt_windows = 5;
    load_alt_pct = 30;
    load_alt_offset = 336;
    load_start(1'b0, 0);
    s0 = alb_model_s0();

    phase = "alternating load at L 7.5";
    load_wait_us(s0, 300);
    load_budget(11, 16, budget_mw, placed);

    phase = "alternating load at L 15";
    load_level = 1500;
    load_wait_us(placed, 300);

    phase = "alternating load back at L 7.5";
    load_level = 750;
    step = alb_model_cycle();
    load_settle(step, 450, budget_mw);
  endtask

  // QOS_FLOOR 2 and the policy at its reset configuration. L 15 for 300 us, the budget placed 15%
  // into P4/P5 of that table (7,608 mW at 60 C) with the load falling to L 5.25, and L 15 again
  // 300 us later. The phases are 300 us where the target cases hold them for 500, and the average
  // is checked from 300 to 450 us after the last step.
  task automatic test_load_step_floor();
    int budget_mw;
    longint s0, placed, step;
    load_level = 1500;
    load_start(1'b1, 2);
    s0 = alb_model_s0();

    phase = "held load at L 15";
    load_wait_us(s0, 300);
    load_budget(4, 15, budget_mw, placed);
    load_level = 525;

    phase = "held load at L 5.25";
    load_wait_us(placed, 300);

    phase = "held load back at L 15";
    load_level = 1500;
    step = alb_model_cycle();
    load_settle(step, 450, budget_mw);
  endtask

  // L 4 for 300 us, the budget placed halfway into P8/P9 of that table, and 300 us later L 15
  // with one gap of 200 to 260 cycles in every window. The target cases hold L 4 for 500 us and
  // the budget for 400 before the step, and the average is checked from 300 to 450 us after it.
  task automatic test_load_gap_every_window();
    int budget_mw;
    longint s0, placed, step;
    load_level = 400;
    load_gap_min = 200;
    load_gap_max = 260;
    load_start(1'b0, 0);
    s0 = alb_model_s0();

    phase = "held load at L 4";
    load_wait_us(s0, 300);
    load_budget(8, 50, budget_mw, placed);
    load_wait_us(placed, 300);

    phase = "L 15 with a gap in every window";
    load_level = 1500;
    step = alb_model_cycle();
    load_gap_from = step;
    load_settle(step, 450, budget_mw);
    $display("[%s] windows with a gap: %0d", test_name, load_gaps);
  endtask
