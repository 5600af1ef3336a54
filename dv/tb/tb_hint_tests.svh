  // ISSUE HINT TESTS

  task automatic hint_start(input int period);
    start_common(period);
    stretch_record = 1'b1;
    tel_ready_pct  = 100;
  endtask

  function automatic longint window_first(input longint h, input int lead, input int pre);
    return h + (lead - pre >= HINT_LAG ? lead - pre : HINT_LAG);
  endfunction

  // Expected counters, -1 where the test does not fix the value
  function automatic void counts_none(output longint expected[11]);
    foreach (expected[n]) expected[n] = -1;
  endfunction

  // Single hints with lead above and below PRE + 3 under three settings, each window exact
  task automatic test_hint_exact();
    int pres[3] = '{8, 0, 15};
    int holds[3] = '{8, 1, 32};
    int leads[4] = '{24, 31, 5, 3};
    longint h, first, last, expected[11];
    int cycles;
    hint_start(1);
    for (int k = 0; k < 3; k++) begin
      phase = $sformatf("exact PRE %0d HOLD %0d", pres[k], holds[k]);
      // The last setting takes only full-array steps
      hint_configure(hint_cfg_word(k == 2 ? 15 : 8, 0, pres[k], holds[k]), 200, 1000);
      clear_hint_counters();
      cycles = 0;
      foreach (leads[j]) begin
        wait_cycles(60);
        @(negedge clk);
        h = hint_now(leads[j], 15);
        @(negedge clk);
        issue_hint <= issue_hint_t'(0);
        first = window_first(h, leads[j], pres[k]);
        last  = h + leads[j] + holds[k] - 1;
        cycles += int'(last - first + 1);
        wait_cycles(70);
        expect_stretch(h - 2, h + 68, first, last, $sformatf("%s lead %0d", phase, leads[j]));
      end
      counts_none(expected);
      expected[HC_VALID] = 4;
      expected[HC_TAKEN] = 4;
      expected[HC_CLIPPED] = 0;
      expected[HC_PRE_CYCLES] = cycles;
      expected[HC_DROOP_PRE] = 0;
      expect_hint_counts(expected);
    end
  endtask

  // A level hint counting down to its issue, without and with the clock stretched. The window
  // follows the moving issue cycle and ends HOLD cycles after the real issue.
  task automatic test_hint_level();
    longint first, issue, rise, expected[11];
    longint hints = 0;
    hint_start(1);
    hint_configure(hint_cfg_word(8, 0, 8, 8), 300, 1000);
    clear_hint_counters();

    phase = "level hint, clock not stretched";
    engine_step(20, 15, 1'b0, first, issue);
    hints += issue - first + 1;
    wait_cycles(40);
    require(issue == first + 20, "the unstretched engine issued late");
    expect_stretch(first - 2, issue + 30, first + 12, issue + 7, phase);
    counts_none(expected);
    expected[HC_VALID] = 21;
    expected[HC_TAKEN] = 1;
    expected[HC_ABSORBED] = 20;
    expect_hint_counts(expected);

    phase = "level hint, the engine slowed by its own pre-stretch";
    wait_cycles(100);
    engine_step(20, 15, 1'b1, first, issue);
    hints += issue - first + 1;
    wait_cycles(40);
    require(issue > first + 20, "the stretched engine issued on time");
    expect_stretch(first - 2, issue + 30, first + 12, issue + 7, phase);

    phase = "level hint, the engine slowed by a droop stretch";
    wait_cycles(100);
    fork
      engine_step(31, 15, 1'b1, first, issue);
      begin
        wait_cycles(4);
        margin_level[1] = 18;
        wait_cycles(3);
        margin_level[1] = 32;
      end
    join
    hints += issue - first + 1;
    wait_cycles(40);
    rise = first;
    while (rise < issue && stretch_log[rise] !== 1'b1) rise++;
    require(issue > first + 31 && rise < issue, "the droop stretch did not slow the engine");
    expect_stretch(first - 2, issue + 30, rise, issue + 7, phase);
    wait_cycles(300);

    phase = "level hint arriving during an earlier stretch";
    begin
      longint h = 0;
      @(negedge clk);
      h = hint_now(31, 15);
      @(negedge clk);
      issue_hint <= issue_hint_t'(0);
      hints++;
      wait_model_cycle(h + 26);
      engine_step(12, 15, 1'b1, first, issue);
      hints += issue - first + 1;
      wait_cycles(40);
      expect_stretch(h - 2, issue + 30, h + 23, issue + 7, phase);
    end
    counts_none(expected);
    expected[HC_VALID] = hints;
    expected[HC_CLIPPED] = 0;
    expected[HC_LATE] = 0;
    expect_hint_counts(expected);
  endtask

  // Leads 0, 1 and 2 with HOLD 1 to 4: late exactly when lead + HOLD <= 3
  task automatic test_hint_late();
    longint h, first, last, expected[11];
    int late, taken;
    hint_start(1);
    for (int hold = 1; hold <= 4; hold++) begin
      phase = $sformatf("late leads, HOLD %0d", hold);
      hint_configure(hint_cfg_word(0, 0, 8, hold), 100, 1000);
      clear_hint_counters();
      late  = 0;
      taken = 0;
      for (int lead = 0; lead <= 2; lead++) begin
        wait_cycles(30);
        @(negedge clk);
        h = hint_now(lead, 15);
        @(negedge clk);
        issue_hint <= issue_hint_t'(0);
        wait_cycles(40);
        if (lead + hold <= HINT_LAG) begin
          late++;
          expect_stretch(h - 2, h + 38, 1, 0, $sformatf("%s lead %0d", phase, lead));
        end else begin
          taken++;
          first = h + HINT_LAG;
          last  = h + lead + hold - 1;
          expect_stretch(h - 2, h + 38, first, last, $sformatf("%s lead %0d", phase, lead));
        end
      end
      counts_none(expected);
      expected[HC_VALID] = 3;
      expected[HC_LATE] = late;
      expected[HC_TAKEN] = taken;
      expect_hint_counts(expected);
    end
  endtask

  // A hint in every cycle for 12,000 cycles, with random steps and leads, level hints and a lead
  // held for several cycles, under a tight allowance
  task automatic test_hint_every();
    longint expected[11];
    int narrow = 0;
    int size, lead;
    hint_start(1);
    apb_write(ALB_QOS_FLOOR, 4);
    hint_configure(hint_cfg_word(8, 0, 8, 8), 80, 1000);
    clear_hint_counters();
    hint_traffic = 1'b0;
    lead = 31;
    for (int k = 0; k < 12000; k++) begin
      @(negedge clk);
      size = $urandom_range(15);
      case ((k / 1000) % 3)
        0: lead = $urandom_range(31);
        1: lead = lead == 0 ? 31 : lead - 1;
        default: if ($urandom_range(7) == 0) lead = $urandom_range(31);
      endcase
      issue_hint <= hint_word(lead, size);
      if (size < 8) narrow++;
      if (k == 6000) begin
        hint_traffic_writes = 1'b0;
        hint_traffic = 1'b1;
      end
    end
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
    hint_traffic = 1'b0;
    hint_traffic_writes = 1'b1;
    wait_cycles(100);
    counts_none(expected);
    expected[HC_VALID] = 12000;
    expected[HC_GATED] = 0;
    expected[HC_PSTATE] = 0;
    expected[HC_STEP] = narrow;
    expect_hint_counts(expected);
  endtask

  // Overlapping, absorbed and adjacent windows in one allowance window, then one step hinted in
  // every cycle, launched three times in one allowance window
  task automatic test_hint_overlap();
    longint h, first, issue, expected[11];
    logic [31:0] data;
    hint_start(1);
    hint_configure(hint_cfg_word(8, 0, 8, 8), 64, 1000);
    clear_hint_counters();

    phase = "overlapping, absorbed and adjacent";
    wait_hint_phase(20);
    @(negedge clk);
    h = hint_now(20, 15);  // h+12 to h+27, 16 new
    @(negedge clk);
    void'(hint_now(24, 15));  // h+17 to h+32, 5 new
    @(negedge clk);
    void'(hint_now(18, 15));  // h+12 to h+27, absorbed
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
    wait_model_cycle(h + 10);
    void'(hint_now(31, 15));  // h+33 to h+48, adjacent, 16 new
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
    wait_model_cycle(h + 20);
    apb_read(ALB_HINT_STATUS, data);
    require(data[8:0] == 9'd27 && data[24:16] == 9'd64, $sformatf(
            "HINT_STATUS 0x%08h after 37 charged cycles, expected AL 27 of 64", data));
    wait_cycles(60);
    expect_stretch(h - 2, h + 70, h + 12, h + 48, phase);
    counts_none(expected);
    expected[HC_VALID] = 4;
    expected[HC_TAKEN] = 3;
    expected[HC_ABSORBED] = 1;
    expected[HC_PRE_CYCLES] = 37;
    expect_hint_counts(expected);

    phase = "one step hinted in every cycle, three launches";
    clear_hint_counters();
    wait_hint_phase(10);
    for (int launch = 0; launch < 3; launch++) begin
      engine_step(20, 15, 1'b0, first, issue);
      wait_cycles(12);
    end
    wait_cycles(40);
    counts_none(expected);
    expected[HC_VALID] = 63;
    expected[HC_TAKEN] = 3;
    expected[HC_ABSORBED] = 60;
    expected[HC_CLIPPED] = 0;
    expected[HC_PRE_CYCLES] = 48;
    expect_hint_counts(expected);
  endtask

  // The allowance runs out: HINT_CLIP once per run of clipping windows, with its count
  task automatic test_hint_clip();
    longint h, expected[11];
    logic [31:0] data;
    int spacing;
    hint_start(1);
    apb_write(ALB_IRQ_EN, ALB_ST_HINT_CLIP);
    hint_configure(hint_cfg_word(8, 0, 8, 8), 40, 1000);
    clear_hint_counters();
    drain_log();
    clip_records = 0;
    clip_record_data.delete();

    phase = "allowance of 40 runs out";
    wait_hint_phase(20);
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      // 16, 16, 16 (clipped at AL 8) and 8 new cycles
      h = hint_now(k == 3 ? 3 : 20, 15);
      @(negedge clk);
      issue_hint <= issue_hint_t'(0);
      wait_cycles(30);
    end
    counts_none(expected);
    expected[HC_TAKEN] = 3;
    expected[HC_CLIPPED] = 1;
    expect_hint_counts(expected);
    while (alb_model_hint_phase() != 5) @(negedge clk);
    apb_read(ALB_STATUS, data);
    require((data & ALB_ST_HINT_CLIP) != 0, "STATUS.HINT_CLIP not set after a clipping window");
    require(irq === 1'b1, "o_irq low with HINT_CLIP enabled and set");
    apb_write(ALB_STATUS, ALB_ST_HINT_CLIP);
    drain_log();
    require(clip_records == 1 && clip_record_data[0] == 1, $sformatf(
            "%0d HINT_CLIP records after one clipping window", clip_records));

    phase = "three clipping windows in a row, one record";
    clip_records = 0;
    clip_record_data.delete();
    wait_hint_phase(2);
    spacing = 20;
    for (int k = 0; k < 3 * ALLOW_CYCLES / spacing; k++) begin
      @(negedge clk);
      void'(hint_now(20, 15));
      @(negedge clk);
      issue_hint <= issue_hint_t'(0);
      wait_cycles(spacing - 2);
    end
    // A window without clips between two runs
    wait_cycles(2 * ALLOW_CYCLES);
    phase = "a clipping window after a clean one logs again";
    wait_hint_phase(2);
    for (int k = 0; k < 10; k++) begin
      @(negedge clk);
      void'(hint_now(20, 15));
      @(negedge clk);
      issue_hint <= issue_hint_t'(0);
      wait_cycles(spacing - 2);
    end
    wait_cycles(ALLOW_CYCLES + 20);
    apb_read(ALB_STATUS, data);
    require((data & ALB_ST_HINT_CLIP) != 0, "STATUS.HINT_CLIP not set again");
    drain_log();
    require(clip_records == 2, $sformatf(
            "%0d HINT_CLIP records for two runs of clipping windows, expected 2", clip_records));
    // Two taken and eight clipped in the last run
    if (clip_records == 2)
      require(clip_record_data[1] == 8, $sformatf(
              "HINT_CLIP data %0d, expected 8 clipped", clip_record_data[1]));
  endtask

  // A flood of clipped hints for 1 ms, then a thermal trip whose record must reach the log
  task automatic test_hint_flood();
    logic [31:0] data;
    hint_start(4);
    hint_configure(hint_cfg_word(8, 0, 8, 8), 80, 4000);
    drain_log();
    clip_records = 0;
    trip_records = 0;
    phase = "1 ms of hints in every cycle";
    for (int k = 0; k < 400000; k++) begin
      @(negedge clk);
      issue_hint <= hint_word($urandom_range(31), 15);
    end
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
    phase = "thermal trip after the flood";
    plant_temp = 12'd1700;
    wait_cycles(1200);
    plant_temp = 12'd800;
    apb_read(ALB_EVT_COUNT, data);
    require(data[31:16] == 16'd0, $sformatf("%0d events dropped during the flood", data[31:16]));
    drain_log();
    require(clip_records == 1, $sformatf(
            "%0d HINT_CLIP records for one run of clipping windows", clip_records));
    require(trip_records >= 1, "no LIMIT_ON record of the trip after the flood");
  endtask

  // Hints charged in the last and the first cycle of an allowance window
  logic [31:0] edge_status;

  task automatic test_hint_allow_edge();
    longint h, expected[11];
    hint_start(1);
    // Every window is HOLD = 10 cycles long, all of them new
    hint_configure(hint_cfg_word(8, 0, 0, 10), 30, 1000);
    clear_hint_counters();
    for (int round = 0; round < 2; round++) begin
      phase = $sformatf("allowance edge, round %0d", round);
      // Round 0 starts with AL 30 and leaves 10, round 1 starts with 20 and leaves 0
      wait_hint_phase(100);
      for (int k = 0; k < 2; k++) begin
        hint_once(10, 15);
        wait_cycles(30);
      end
      wait_hint_phase(ALLOW_CYCLES - 1);
      h = alb_model_cycle();
      // Read in the charge cycle of the first hint (round 0) or of the second (round 1)
      fork
        apb_read_in(ALB_HINT_STATUS, edge_status, h + 2 + round);
      join_none
      void'(hint_now(3, 15));  // charged in the last cycle, h+3 to h+12
      @(negedge clk);
      void'(hint_now(12, 15));  // charged in the first cycle of the next window, h+13 to h+22
      @(negedge clk);
      issue_hint <= issue_hint_t'(0);
      wait fork;
      if (round == 0)
        require(edge_status[8:0] == 9'd10, $sformatf(
                "AL %0d in the last cycle of the window, expected 10", edge_status[8:0]));
      else
        require(edge_status[8:0] == 9'd30, $sformatf(
                "AL %0d in the first cycle of the window, expected 30", edge_status[8:0]));
      wait_cycles(40);
      if (round == 0) expect_stretch(h - 2, h + 40, h + 3, h + 22, phase);
      else expect_stretch(h - 2, h + 40, h + 13, h + 22, phase);
    end
    counts_none(expected);
    expected[HC_TAKEN] = 4 + 3;
    expected[HC_CLIPPED] = 1;
    expect_hint_counts(expected);

    // Under DUTY_MAX 5 every hint is clipped. A hint charged in the last cycle counts toward the
    // old window's HINT_CLIP and one charged in the first cycle toward the new window's, so the
    // old window's record carries 1.
    phase = "clips charged in the last and the first cycle of an allowance window";
    hint_configure(hint_cfg_word(8, 0, 0, 10), 5, 1000);
    wait_cycles(2 * ALLOW_CYCLES);
    drain_log();
    clip_records = 0;
    clip_record_data.delete();
    clear_hint_counters();
    wait_hint_phase(ALLOW_CYCLES - 1);
    void'(hint_now(3, 15));
    @(negedge clk);
    void'(hint_now(12, 15));
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
    wait_cycles(2 * ALLOW_CYCLES);
    drain_log();
    require(clip_records == 1, $sformatf("%0d HINT_CLIP records, expected 1", clip_records));
    if (clip_records == 1)
      require(clip_record_data[0] == 1, $sformatf(
              "HINT_CLIP data %0d for the window of the last-cycle charge, expected 1",
              clip_record_data[0]));
    counts_none(expected);
    expected[HC_CLIPPED] = 2;
    expected[HC_TAKEN] = 0;
    expect_hint_counts(expected);
  endtask

  // Waits for a period boundary whose allowance phase lies in [low, high] and returns it, with the
  // model just past the boundary before it
  task automatic boundary_in_phase(input int low, input int high, output longint boundary);
    int boundary_phase;
    forever begin
      wait_offset(2);
      boundary = alb_model_last_boundary() + 1000;
      boundary_phase = (alb_model_hint_phase() + 998) % ALLOW_CYCLES;
      if (boundary_phase >= low && boundary_phase <= high) break;
      wait_cycles(10);
    end
  endtask

  // DUTY_MAX lowered and raised by commits in mid allowance window. Boundaries are 1,000 cycles
  // apart, so their allowance phases alternate between two values 200 apart, and one of them lies
  // in 75 to 320.
  task automatic test_hint_duty();
    longint boundary, expected[11];
    logic [31:0] data;
    hint_start(1);
    // Every window is HOLD = 32 cycles long
    hint_configure(hint_cfg_word(8, 0, 0, 32), 200, 1000);
    clear_hint_counters();

    phase = "DUTY_MAX 200 lowered to 40 in mid-window";
    boundary_in_phase(75, 320, boundary);
    apb_write(ALB_HINT_DUTY, 40);
    commit();
    wait_model_cycle(boundary - 72);
    for (int k = 0; k < 4; k++) begin
      if (k == 2) wait_model_cycle(boundary + 2);
      hint_once(3, 15);
      wait_cycles(33);
    end
    apb_read(ALB_HINT_STATUS, data);
    require(data[24:16] == 9'd200 && data[8:0] == 9'd72, $sformatf(
            "HINT_STATUS 0x%08h after four charges, expected AL 72 of DUTY_MAX 200", data));
    while (alb_model_hint_phase() != 2) @(negedge clk);
    apb_read(ALB_HINT_STATUS, data);
    require(data[24:16] == 9'd40, $sformatf(
            "DUTY_MAX %0d at the next window start, expected 40", data[24:16]));
    counts_none(expected);
    expected[HC_TAKEN] = 4;
    expected[HC_CLIPPED] = 0;
    expect_hint_counts(expected);

    phase = "DUTY_MAX 40 raised to 300 in mid-window";
    clear_hint_counters();
    boundary_in_phase(75, 320, boundary);
    apb_write(ALB_HINT_DUTY, 300);
    commit();
    wait_model_cycle(boundary - 60);
    hint_once(3, 15);  // 32 new, AL 40 leaves 8
    wait_model_cycle(boundary + 2);
    hint_once(3, 15);  // clipped, the raise waits for the next window
    wait_cycles(36);
    apb_read(ALB_HINT_STATUS, data);
    require(data[24:16] == 9'd40 && data[8:0] == 9'd8, $sformatf(
            "HINT_STATUS 0x%08h after the raise in mid-window, expected AL 8 of 40", data));
    while (alb_model_hint_phase() != 2) @(negedge clk);
    hint_once(3, 15);
    wait_cycles(10);
    apb_read(ALB_HINT_STATUS, data);
    require(data[24:16] == 9'd300, $sformatf(
            "DUTY_MAX %0d at the next window start, expected 300", data[24:16]));
    counts_none(expected);
    expected[HC_TAKEN] = 2;
    expected[HC_CLIPPED] = 1;
    expect_hint_counts(expected);

    // A restarting sync is a period boundary, so it places a commit in a chosen cycle. DUTY_MAX
    // committed in the last cycle of an allowance window is visible in the first one of the next.
    phase = "DUTY_MAX committed in the last cycle of an allowance window";
    duty_commit_by_sync(ALLOW_CYCLES - 1, 120);
    while (alb_model_hint_phase() != 2) @(negedge clk);
    apb_read(ALB_HINT_STATUS, data);
    require(data[24:16] == 9'd120, $sformatf(
            "DUTY_MAX %0d after a commit in the cycle before the window start, expected 120",
            data[24:16]));
    phase = "DUTY_MAX committed in the first cycle of an allowance window";
    duty_commit_by_sync(0, 160);
    while (alb_model_hint_phase() != 2) @(negedge clk);
    apb_read(ALB_HINT_STATUS, data);
    require(data[24:16] == 9'd120, $sformatf(
            "DUTY_MAX %0d after a commit in the window start, expected 120 until the next",
            data[24:16]));
    wait_cycles(10);
    while (alb_model_hint_phase() != 2) @(negedge clk);
    apb_read(ALB_HINT_STATUS, data);
    require(data[24:16] == 9'd160, $sformatf(
            "DUTY_MAX %0d one window later, expected 160", data[24:16]));
  endtask

  // Writes HINT_DUTY and COMMIT_REQ late in an allowance window with no period boundary before
  // the sync, and restarts the grid by a sync in the given allowance phase
  task automatic duty_commit_by_sync(input int sync_phase, input int duty);
    int start_phase = (sync_phase + ALLOW_CYCLES - 12) % ALLOW_CYCLES;
    forever begin
      while (alb_model_hint_phase() != start_phase) @(negedge clk);
      if (alb_model_last_boundary() + 1000 > alb_model_cycle() + 14) break;
      wait_cycles(20);
    end
    apb_write(ALB_HINT_DUTY, duty);
    commit();
    while (alb_model_hint_phase() != sync_phase) @(negedge clk);
    gsync <= 1'b1;
    @(negedge clk);
    gsync <= 1'b0;
  endtask

  // Hints refused for the step, the P-state and the clock gate, and hints in the cycles around an
  // ungating, each judged by o_clk_gate of the cycle after it
  task automatic test_hint_refuse();
    longint h, first_hint, last_hint, expected[11];
    int gated, pstate;
    hint_start(1);
    hint_configure(hint_cfg_word(8, 0, 8, 8), 200, 1000);
    clear_hint_counters();

    phase = "below STEP_MIN";
    hint_once(20, 7);
    wait_cycles(40);
    hint_once(20, 8);
    wait_cycles(40);
    counts_none(expected);
    expected[HC_VALID] = 2;
    expected[HC_STEP] = 1;
    expected[HC_TAKEN] = 1;
    expect_hint_counts(expected);

    phase = "below PSTATE_MIN";
    vmax_limit(140);  // P8 and below
    wait_cycles(1200);
    wait_settled(20000);
    hint_configure(hint_cfg_word(8, 9, 8, 8), 200, 1000);
    clear_hint_counters();
    for (int k = 0; k < 4; k++) begin
      hint_once(20, 15);
      wait_cycles(40);
    end
    counts_none(expected);
    expected[HC_VALID] = 4;
    expected[HC_PSTATE] = 4;
    expect_hint_counts(expected);
    vmax_limit(255);

    phase = "gated and ungating";
    hint_configure(hint_cfg_word(8, 0, 8, 8), 200, 1000);
    policy_to_p1();
    wait_command(1, 10000);
    wait_settled(20000);
    clear_hint_counters();
    for (int k = 0; k < 3; k++) begin
      hint_once(20, 15);
      wait_cycles(40);
    end
    // Hints in every cycle while the temperature edges are restored and the cluster is ungated
    for (int j = 0; j < 7; j++) apb_write(12'h220 + 12'(4 * j), 32'(640 + 160 * j));
    commit();
    @(negedge clk);
    first_hint = alb_model_cycle();
    while (clk_gate === 1'b1 && alb_model_cycle() < first_hint + 30000) begin
      issue_hint <= hint_word(31, 15);
      @(negedge clk);
    end
    repeat (20) begin
      issue_hint <= hint_word(31, 15);
      @(negedge clk);
    end
    issue_hint <= issue_hint_t'(0);
    last_hint = alb_model_cycle() - 1;
    wait_cycles(10);
    gated = 3;
    pstate = 0;
    for (longint c = first_hint; c <= last_hint; c++) if (gate_log[c+1] === 1'b1) gated++;
    require(gated > 3 && gated < 3 + int'(last_hint - first_hint + 1),
            "the hints did not span the ungating");
    counts_none(expected);
    expected[HC_VALID] = 3 + last_hint - first_hint + 1;
    expected[HC_GATED] = gated;
    expected[HC_PSTATE] = 0;
    expect_hint_counts(expected);
  endtask

  // A raise from P3 to P12 with PSTATE_MIN 8: while the settled P-state is still 3, the command
  // (the raise's target) lets hints pass
  task automatic test_hint_raise();
    longint expected[11];
    longint hint_cycles[$];
    int refused = 0, crossing = 0;
    hint_start(1);
    set_slow_regulator(16);
    hint_configure(hint_cfg_word(8, 8, 8, 8), 400, 1000);
    lower_to_p3();
    clear_hint_counters();
    wait_cycles(1);
    phase = "hints across a raise that passes PSTATE_MIN";
    fork
      begin
        vmax_limit(255);
        wait_command(12, 3000);
      end
      for (int k = 0; k < 120; k++) begin
        @(negedge clk);
        hint_cycles.push_back(hint_now(20, 15));
        @(negedge clk);
        issue_hint <= issue_hint_t'(0);
        wait_cycles(23);
      end
    join
    wait_cycles(10);
    wait_settled(30000);
    // Each hint is judged by the port values of the cycle after it
    foreach (hint_cycles[k]) begin
      longint c = hint_cycles[k] + 1;
      if (pstate_log[c] < 8) refused++;
      else if (settled_log[c] < 8) crossing++;
    end
    require(crossing >= 5, $sformatf(
            "only %0d hints fell in the raise with the settled P-state below 8", crossing));
    require(refused >= 1, "no hint fell before the raise");
    counts_none(expected);
    expected[HC_VALID] = 120;
    expected[HC_PSTATE] = refused;
    expect_hint_counts(expected);
  endtask

  // Commits while a window runs: the scheduled stretch runs out, and hints of the commit cycle B
  // and later are judged with the new HINT_CFG
  task automatic test_hint_commit();
    longint boundary, h, expected[11];
    hint_start(1);
    hint_configure(hint_cfg_word(8, 0, 15, 32), 200, 1000);
    clear_hint_counters();

    phase = "HINT_EN cleared by a commit inside a window";
    wait_offset(2);
    boundary = alb_model_last_boundary() + 1000;
    apb_write(ALB_HINT_CFG, hint_cfg_word(8, 0, 15, 32) & ~32'h1);
    commit();
    wait_model_cycle(boundary - 10);
    h = hint_now(31, 15);  // h+16 to h+62, across the commit
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
    wait_model_cycle(boundary - 1);
    void'(hint_now(31, 15));  // judged in B with the old setting, window to B+61
    @(negedge clk);
    void'(hint_now(31, 15));  // judged in B+1 with HINT_EN clear: ignored
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
    wait_cycles(80);
    expect_stretch(h - 2, boundary + 80, h + 16, boundary + 61, phase);
    counts_none(expected);
    expected[HC_VALID] = 2;
    expect_hint_counts(expected);

    phase = "HINT_EN set by a commit with PRE 0 and HOLD 4";
    clear_hint_counters();
    wait_offset(2);
    boundary = alb_model_last_boundary() + 1000;
    apb_write(ALB_HINT_CFG, hint_cfg_word(8, 0, 0, 4));
    commit();
    wait_model_cycle(boundary - 1);
    void'(hint_now(10, 15));  // ignored
    @(negedge clk);
    void'(hint_now(10, 15));  // B+10 to B+13
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
    wait_cycles(40);
    expect_stretch(boundary - 3, boundary + 40, boundary + 10, boundary + 13, phase);
    counts_none(expected);
    expected[HC_VALID] = 1;
    expected[HC_TAKEN] = 1;
    expect_hint_counts(expected);
  endtask

  // A reset in mid-window, with hints held through the reset and its first cycles after
  task automatic test_hint_reset();
    longint h, reset_at, expected[11];
    hint_start(1);
    hint_configure(hint_cfg_word(8, 0, 15, 32), 200, 1000);
    for (int round = 0; round < 2; round++) begin
      phase = $sformatf("reset in a window, round %0d", round);
      @(negedge clk);
      h = hint_now(31, 15);  // h+16 to h+62
      if (round == 0) begin
        @(negedge clk);
        issue_hint <= issue_hint_t'(0);
      end
      wait_model_cycle(h + 30);
      reset_at = alb_model_cycle() + 1;
      // Round 1 holds the hint through the reset and into the cycles after it
      reset_with_access(3, ALB_HINT_STATUS);
      wait_cycles(20);
      issue_hint <= issue_hint_t'(0);
      wait_cycles(40);
      // The first reset cycle still shows the registered output
      expect_stretch(reset_at + 1, reset_at + 60, 1, 0, phase);
      counts_none(expected);
      foreach (expected[n]) if (n != HC_DROOP_BARE) expected[n] = 0;
      expect_hint_counts(expected);
      // Realign, boot and set the hints up again. The reset restored PERIOD 4.
      apb_write(ALB_PERIOD, 1);
      pulse_sync();
      wait_boot();
      hint_configure(hint_cfg_word(8, 0, 15, 32), 200, 1000);
    end
    phase = "hints after the resets";
    clear_hint_counters();
    hint_once(20, 15);
    wait_cycles(60);
    counts_none(expected);
    expected[HC_VALID] = 1;
    expected[HC_TAKEN] = 1;
    expect_hint_counts(expected);
  endtask

  // Droop crossings inside and outside a pre-stretch: the droop outputs keep their latency, and
  // each entry is counted by the state of o_pre_stretch
  task automatic test_hint_droop();
    longint h, expected[11], crossing, entry;
    int offsets[6] = '{16, 17, 40, 61, 62, 63};
    int in_window = 0, out_window = 0;
    hint_start(1);
    hint_configure(hint_cfg_word(8, 0, 15, 32), 300, 1000);
    clear_hint_counters();
    foreach (offsets[k]) begin
      phase = $sformatf("droop crossing near window offset %0d", offsets[k]);
      crossing_log.delete();
      @(negedge clk);
      h = hint_now(31, 15);  // h+16 to h+62
      @(negedge clk);
      issue_hint <= issue_hint_t'(0);
      // A level-2 dip whose first code falls in h + offset - 2 or the cycle after
      wait_model_cycle(h + offsets[k] - 2);
      margin_level[k%N_MARGIN] = 14;
      @(negedge clk);
      @(negedge clk);
      margin_level[k%N_MARGIN] = 32;
      wait_cycles(400);
      if (crossing_log.size() != 1) begin
        require(1'b0, $sformatf("%0d crossings seen for one dip", crossing_log.size()));
        continue;
      end
      crossing = crossing_log[0];
      entry = crossing + 2;
      require(droop_log[crossing+1][0] == 1'b0 && droop_log[entry][0] == 1'b1, $sformatf(
              "o_droop_stretch not raised exactly 2 cycles after the crossing in %0d", crossing));
      require(droop_log[entry][1] == 1'b0 && droop_log[crossing+3][1] == 1'b1, $sformatf(
              "o_droop_throttle not raised exactly 3 cycles after the crossing in %0d", crossing));
      if (entry >= h + 16 && entry <= h + 62) in_window++;
      else out_window++;
    end
    require(in_window >= 3 && out_window >= 1, $sformatf(
            "%0d entries inside and %0d outside the pre-stretch", in_window, out_window));
    counts_none(expected);
    expected[HC_DROOP_PRE] = in_window;
    expected[HC_DROOP_BARE] = out_window;
    expect_hint_counts(expected);
  endtask

  // Counter saturation from start values deposited in the design and the model
  task automatic test_hint_sat();
    longint count, expected[11];
    logic overflow;
    logic [31:0] data;
    hint_start(1);
    hint_configure(hint_cfg_word(8, 0, 8, 8), 300, 1000);
    apb_write(ALB_IRQ_EN, ALB_ST_HINT_OVF);
    apb_write(ALB_STATUS, 32'hFFFF_FFFF);

    phase = "saturation";
    deposit_hint(HC_VALID, HINT_CNT_MAX - 2);
    // Start values keep the low half below all ones, which the counters reach only by counting
    deposit_hint(HC_TAKEN, HINT_CNT_MAX - 1);
    deposit_hint(HC_PRE_CYCLES, HINT_CNT_MAX - 20);
    deposit_hint(HC_ABSORBED, 64'h0000_0000_FFFF_FFF0);
    for (int k = 0; k < 4; k++) begin
      longint first, issue;
      engine_step(20, 15, 1'b0, first, issue);
      wait_cycles(30);
    end
    read_hint_counter(HC_VALID, count, overflow);
    require(count == HINT_CNT_MAX && overflow, $sformatf(
            "HINT_VALID 0x%012h overflow %0b after saturating", count, overflow));
    read_hint_counter(HC_TAKEN, count, overflow);
    require(count == HINT_CNT_MAX && overflow, "HINT_TAKEN did not set its overflow bit");
    read_hint_counter(HC_PRE_CYCLES, count, overflow);
    require(count == HINT_CNT_MAX && overflow, "PRE_CYCLES did not saturate");
    read_hint_counter(HC_ABSORBED, count, overflow);
    require(count == 64'h0000_0001_0000_0040 && !overflow, $sformatf(
            "HINT_ABSORBED 0x%012h, expected a carry to 0x000100000040", count));
    apb_read(ALB_STATUS, data);
    require((data & ALB_ST_HINT_OVF) != 0 && irq === 1'b1, "STATUS.HINT_OVF or o_irq not set");

    phase = "W1C of HINT_OVF while saturated counters keep counting";
    apb_write(ALB_STATUS, ALB_ST_HINT_OVF);
    hint_once(20, 15);
    wait_cycles(30);
    apb_read(ALB_STATUS, data);
    require((data & ALB_ST_HINT_OVF) == 0, "STATUS.HINT_OVF set again by a saturated counter");
    deposit_hint(HC_LATE, HINT_CNT_MAX - 1);
    apb_write(ALB_HINT_CFG, hint_cfg_word(0, 0, 8, 1));
    commit();
    wait_cycles(1100);
    hint_once(0, 15);
    wait_cycles(10);
    apb_read(ALB_STATUS, data);
    require((data & ALB_ST_HINT_OVF) == 0, "STATUS.HINT_OVF set before the counter saturated");
    hint_once(0, 15);
    wait_cycles(10);
    apb_read(ALB_STATUS, data);
    require((data & ALB_ST_HINT_OVF) != 0, "STATUS.HINT_OVF not set by a second counter");

    phase = "freeze, then clear while frozen";
    apb_write(ALB_CTRL, ALB_CTRL_HINT_FREEZE);
    read_hint_counter(HC_VALID, count, overflow);
    hint_once(20, 15);
    wait_cycles(30);
    read_hint_counter(HC_VALID, count, overflow);
    require(count == HINT_CNT_MAX, "a frozen counter moved");
    apb_write(ALB_CTRL, ALB_CTRL_HINT_FREEZE | ALB_CTRL_HINT_CLEAR);
    apb_write(ALB_CTRL, 32'h0);
    counts_none(expected);
    expected[HC_VALID] = 0;
    expected[HC_TAKEN] = 0;
    expected[HC_ABSORBED] = 0;
    expect_hint_counts(expected);
    read_hint_counter(HC_TAKEN, count, overflow);
    require(!overflow, "HINT_CLEAR left an overflow bit set");

    phase = "a clear in the cycle an overflow bit would rise";
    apb_write(ALB_STATUS, ALB_ST_HINT_OVF);
    begin
      longint h, deposited;
      @(negedge clk);
      h = hint_now(31, 15);  // stretched from h+23 to h+38
      @(negedge clk);
      issue_hint <= issue_hint_t'(0);
      wait_model_cycle(h + 24);
      deposited = alb_model_cycle() + 1;
      // Five stretched cycles reach the maximum, and the sixth would raise the overflow bit
      deposit_hint(HC_PRE_CYCLES, HINT_CNT_MAX - 5);
      apb_write_in(ALB_CTRL, ALB_CTRL_HINT_CLEAR, deposited + 5);
      wait_cycles(30);
      read_hint_counter(HC_PRE_CYCLES, count, overflow);
      require(!overflow && count < 20, $sformatf(
              "PRE_CYCLES 0x%012h overflow %0b after a clear met its overflow", count, overflow));
      apb_read(ALB_STATUS, data);
      require((data & ALB_ST_HINT_OVF) == 0, "STATUS.HINT_OVF set by an overflow that a clear met");
    end

    phase = "reset clears the counters";
    deposit_hint(HC_VALID, HINT_CNT_MAX - 1);
    hint_once(20, 15);
    wait_cycles(10);
    reset_with_access(2, ALB_HINT_CNT_LO0);
    read_hint_counter(HC_VALID, count, overflow);
    require(count == 0 && !overflow, "reset left a hint counter");
    apb_write(ALB_PERIOD, 1);
    pulse_sync();
    wait_boot();
  endtask

  // Random hints, commits, gating, droop and resets in mid-traffic
  task automatic test_hint_random();
    longint first, issue;
    hint_start(1);
    traffic = 1'b1;
    traffic_writes = 1'b1;
    hint_traffic = 1'b1;
    traffic_visit = 1'b1;
    back_to_back_pct = 50;
    budget_pct = 1;
    for (int round = 0; round < 14; round++) begin
      int action = $urandom_range(9);
      phase = $sformatf("random round %0d action %0d", round, action);
      apb_write(ALB_HINT_CFG, ($urandom_range(4) != 0 ? 32'h1 : 32'h0) |
                (32'($urandom_range(15)) << 4) | (32'($urandom_range(10)) << 8) |
                (32'($urandom_range(15)) << 12) | (32'($urandom_range(31)) << 16));
      apb_write(ALB_HINT_DUTY, $urandom_range(511));
      commit();
      if (action == 0) begin
        policy_to_p1();
      end else if (action == 1) begin
        for (int j = 0; j < 7; j++) apb_write(12'h220 + 12'(4 * j), 32'(640 + 160 * j));
        commit();
      end
      fork
        begin
          longint stop = alb_model_cycle() + $urandom_range(3000, 6000);
          while (alb_model_cycle() < stop) begin
            case ($urandom_range(4))
              0: wait_cycles($urandom_range(1, 100));
              1: hint_once($urandom_range(31), $urandom_range(15));
              2: engine_step($urandom_range(31), $urandom_range(15), 1'($urandom_range(1)), first, issue);
              default:
              repeat ($urandom_range(1, 300)) begin
                @(negedge clk);
                issue_hint <= $urandom_range(3) != 0 ?
                    hint_word($urandom_range(31), $urandom_range(15)) : issue_hint_t'(0);
              end
            endcase
          end
          @(negedge clk);
          issue_hint <= issue_hint_t'(0);
        end
        droop_burst(3);
      join
      if (action == 2 || action == 3) begin
        // Reset in mid-traffic, a hint held through it, then realign
        traffic = 1'b0;
        hint_traffic = 1'b0;
        issue_hint <= hint_word($urandom_range(31), 15);
        reset_with_access($urandom_range(1, 4), action == 2 ? ALB_HINT_STATUS : ALB_HINT_CNT_LO0);
        wait_cycles($urandom_range(0, 3));
        issue_hint <= issue_hint_t'(0);
        traffic = 1'b1;
        hint_traffic = 1'b1;
        apb_write(ALB_PERIOD, 1);
        wait_cycles(30);
        pulse_sync();
        wait_boot();
      end
    end
    hint_traffic = 1'b0;
  endtask
