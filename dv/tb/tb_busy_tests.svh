  // BUSY SHARE TESTS

  // Per-window work profile, indexed by the window count from S0. A planned window holds
  // busy_plan[k] cycles with work pending, centred in it, and no events outside them. The last
  // cycle before and the first cycle after a planned window are low as well, so that the window's
  // busy count stays exact if the design samples i_work_pend one cycle from the model's window.
  logic busy_on = 1'b0;
  int busy_load = 10;
  int busy_late_load = 0;  // load of windows 5 to 9 of every ten, 0 for busy_load
  int busy_plan[longint];
  int busy_peak[longint];  // load in the busy cycles of a planned window

  function automatic logic busy_short(input longint window);
    return busy_plan.exists(window) && busy_plan[window] < PRED_WINDOW;
  endfunction

  always @(negedge clk) begin
    longint offset, window;
    int position, start, load, settled;
    logic pend;
    if (busy_on) begin
      offset = alb_model_cycle() - alb_model_s0();
      window = offset >= 0 ? offset / PRED_WINDOW : -1;
      position = offset >= 0 ? int'(offset % PRED_WINDOW) : 0;
      pend = 1'b1;
      load = busy_late_load > 0 && window >= 0 && window % 10 >= 5 ? busy_late_load : busy_load;
      if (busy_plan.exists(window)) begin
        start = (PRED_WINDOW - busy_plan[window]) / 2;
        pend = position >= start && position < start + busy_plan[window];
        if (busy_peak.exists(window)) load = busy_peak[window];
      end
      if ((position == PRED_WINDOW - 1 && busy_short(window + 1)) ||
          (position == 0 && busy_short(window - 1)))
        pend = 1'b0;
      work_pend = pend;
      settled = alb_model_settled();
      event_sum <= pend && settled >= 2 ? alb_model_pst_ratio(settled) * load / 50 : 0;
    end
  end

  // HELPERS
  // First window of a block (k mod 10 = 9) at least two windows ahead
  function automatic longint busy_next_block();
    longint window = (alb_model_cycle() - alb_model_s0()) / PRED_WINDOW + 2;
    while (window % 10 != 9) window++;
    return window;
  endfunction

  // Table formed at the end of window k, read after its move and before the next one
  task automatic busy_table(input longint k, output int pp[16]);
    longint visible = alb_model_s0() + PRED_WINDOW * (k + 1) + PRED_VISIBLE;
    require(alb_model_cycle() < visible, $sformatf("table of window %0d already replaced", k));
    wait_model_cycle(visible + 2);
    pred_read_table(pp);
    require(alb_model_cycle() < visible + PRED_WINDOW, $sformatf(
            "table of window %0d read across the next move", k));
  endtask

  // PP[15] of the table against a reference, in hundredths of a percent
  function automatic int busy_change(input int pp[16], input int ref_pp[16]);
    return (pp[15] - ref_pp[15]) * 10000 / ref_pp[15];
  endfunction

  task automatic busy_report(input string what, input int pp[16], input int ref_pp[16]);
    int change = busy_change(pp, ref_pp);
    $display("[%s] %s: PP[15] %0d, reference %0d, change %s%0d.%02d%%", test_name, what, pp[15],
             ref_pp[15], change < 0 ? "-" : "", (change < 0 ? -change : change) / 100,
             (change < 0 ? -change : change) % 100);
  endtask

  // TESTS
  // Held load at P15 with no binding budget and k_act 0, so that every group that enters loads the
  // activity. An idle window of 400 low cycles, a group of ten windows at twice the load, a window
  // with one busy cycle, a block of ten windows with 100 busy cycles each (U jumps to a quarter), a
  // block that ends with an idle window (U holds) and a full block (U jumps back).
  task automatic test_pred_busy_share();
    int full[16], t0[16], pp[16];
    int peak, change, dynamic, fall;
    longint k, g;
    pred_start(10);
    tel_ready_pct = 80;
    pred_budget(20'hFFFFF);
    apb_write(ALB_EST_K, PRED_EST_K & ~32'h000F_0000);
    commit();
    pred_ticks_run(12);
    pred_work = PRED_WORK_OFF;
    pred_load = 0;
    busy_load = 10;
    busy_on = 1'b1;
    peak = 2 * busy_load;
    if (alb_model_pst_ratio(15) * peak / 50 > 32 * 15) peak = 32 * 15 * 50 / alb_model_pst_ratio(15);

    // Idle window
    phase = "busy share: window with 400 low cycles";
    k = busy_next_block();
    busy_table(k - 2, t0);
    full = t0;
    busy_plan[k] = 0;
    busy_table(k + 9, pp);
    busy_report("block with an idle window", pp, t0);
    change = busy_change(pp, t0);
    require(change >= -20 && change <= 20, $sformatf(
            "table moved by %0d/100%% after a block with an idle window", change));

    // Group at twice the load. It enters one window after its last window could, and its entry
    // sets the dynamic part of PP[15], which the later checks take as their scale.
    phase = "busy share: group of ten windows at twice the load";
    g = busy_next_block() + 1;
    busy_table(g - 2, t0);
    for (int w = 0; w < 10; w++) begin
      busy_plan[g+w] = PRED_WINDOW;
      busy_peak[g+w] = peak;
    end
    busy_table(g + 14, pp);
    change = busy_change(pp, t0);
    require(change >= -20 && change <= 20, $sformatf(
            "group at load %0d entered before its close: PP[15] %0d, before %0d", peak, pp[15],
            t0[15]));
    busy_table(g + 15, pp);
    busy_report($sformatf("entry of a group at load %0d", peak), pp, t0);
    dynamic = (pp[15] - t0[15]) * busy_load / (peak - busy_load);
    $display("[%s] dynamic part of PP[15] from the entry: %0d mW", test_name, dynamic);
    require(pp[15] - t0[15] > t0[15] / 50, $sformatf(
            "group at load %0d of %0d did not enter: PP[15] %0d, before %0d", peak, busy_load,
            pp[15], t0[15]));
    busy_table(g + 25, pp);
    busy_report("entry of the next group at the load", pp, t0);
    change = busy_change(pp, t0);
    require(change >= -20 && change <= 20, $sformatf(
            "the next group at load %0d did not load the activity back: PP[15] %0d, before %0d",
            busy_load, pp[15], t0[15]));

    // One busy cycle. The window is not idle, so its group enters at the same activity and its
    // block of 3,601 busy cycles steps U an eighth of the way to 0.9.
    phase = "busy share: window with 399 low cycles";
    k = busy_next_block();
    busy_table(k - 2, t0);
    busy_plan[k+5] = 1;
    busy_table(k + 9, pp);
    busy_report("block with a window of one busy cycle", pp, t0);
    fall = t0[15] - pp[15];
    require(fall * 10000 >= 50 * dynamic && fall * 10000 <= 230 * dynamic, $sformatf(
            "U not lowered by 1.2%% after a block of 3,601 busy cycles: PP[15] %0d, before %0d, dynamic %0d",
            pp[15], t0[15], dynamic));

    // Jump of U. The activity per busy cycle stays, so PP[15] loses three quarters of its
    // dynamic part and no more.
    phase = "busy share: block of ten windows with 100 busy cycles";
    k = busy_next_block();
    busy_table(k - 2, t0);
    for (int w = 0; w < 10; w++) busy_plan[k+w] = 100;
    busy_table(k + 9, pp);
    busy_report("block of 1,000 busy cycles", pp, t0);
    fall = t0[15] - pp[15];
    require(fall * 100 >= 65 * dynamic && fall * 100 <= 85 * dynamic, $sformatf(
            "U did not jump to a quarter: PP[15] %0d, before %0d, dynamic %0d", pp[15], t0[15],
            dynamic));

    // A block with an idle window holds U. The idle window is the last of the block, so the
    // group of 100 busy cycles a window enters before this block ends.
    phase = "busy share: block with an idle window at U of a quarter";
    k += 10;
    busy_plan[k+9] = 0;
    busy_table(k + 9, pp);
    busy_report("block with an idle window after the jump", pp, t0);
    fall = t0[15] - pp[15];
    require(fall * 100 >= 65 * dynamic && fall * 100 <= 85 * dynamic, $sformatf(
            "U or the activity moved after a block with an idle window: PP[15] %0d, before %0d",
            pp[15], t0[15]));

    // Full block, jump back
    phase = "busy share: full block after the jump";
    k += 10;
    busy_table(k + 9, pp);
    busy_report("full block after the jump", pp, full);
    change = busy_change(pp, full);
    require(change >= -50 && change <= 50, $sformatf(
            "U did not jump back to 1.0 after a full block: PP[15] %0d, at U 1.0 %0d", pp[15],
            full[15]));

    busy_on = 1'b0;
    pred_work = PRED_WORK_LOAD;
    pred_load = busy_load;
    pred_ticks_run(2);
  endtask

  // A load that moves the table between cap ticks: windows 5 to 9 of every ten at another load,
  // under a budget in P8/P9, so that PPB must take every window's prediction from the table of the
  // tick that placed it. Target check and model comparison over 36 ticks.
  task automatic test_pred_busy_tick_table();
    pred_start(10);
    tel_ready_pct = 80;
    pred_work = PRED_WORK_OFF;
    pred_load = 0;
    busy_load = 12;
    busy_late_load = 7;
    busy_on = 1'b1;
    phase = "tick table: load moving within every tick";
    pred_ticks_run(6);
    pred_budget(pred_pick(8, 50));
    pred_settle_run(PRED_SETTLE_TICKS + 6);
    phase = "tick table: budget step with the load moving";
    pred_budget(pred_pick(6, 30));
    pred_settle_run(PRED_SETTLE_TICKS + 6);
    busy_on = 1'b0;
    busy_late_load = 0;
    pred_work = PRED_WORK_LOAD;
    pred_load = 10;
  endtask

  `include "tb_load_tests.svh"
