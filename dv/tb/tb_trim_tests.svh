  // VMIN TRIM TESTS

  localparam logic [11:0] ALB_TRIM_REQ_LO = 12'h060;
  localparam logic [11:0] ALB_TRIM_REQ_HI = 12'h064;
  localparam logic [11:0] ALB_TRIM_FORCE_LO = 12'h068;
  localparam logic [11:0] ALB_TRIM_FORCE_HI = 12'h06C;
  localparam logic [11:0] ALB_TRIM_STATUS = 12'h070;
  localparam logic [11:0] ALB_TRIM_CFG = 12'h0E8;
  localparam logic [11:0] ALB_TRIM_CFG2 = 12'h0EC;
  localparam logic [11:0] ALB_TRIM_TARGET = 12'h0F0;
  localparam logic [11:0] ALB_TRIM_RSQ0 = 12'h280;
  localparam logic [11:0] ALB_TRIM_LR0 = 12'h2C0;
  localparam logic [11:0] ALB_TRIM_CNT_LO0 = 12'h680;
  localparam logic [11:0] ALB_DROOP_GTH0 = 12'h0D0;
  localparam logic [31:0] ALB_CTRL_TRIM_FREEZE = 32'h40;
  localparam logic [31:0] ALB_CTRL_TRIM_CLEAR = 32'h80;
  localparam logic [31:0] ALB_ST_CFG_ERR = 32'h1;
  localparam logic [31:0] ALB_ST_TRIM_BACKOFF = 32'h0200_0000;
  localparam int ALB_EVT_TRIM_BACKOFF = 8'h80;
  localparam int ALB_EVT_REDIRECT = 8'h43;
  localparam int ALB_EVT_TABLE_ADOPT = 8'h44;
  localparam int ALB_EVT_CFG_ERR = 8'h05;
  localparam int CAP_TICK_CYCLES = 4000;
  localparam int WINDOW_CYCLES = 400;
  localparam int TABLE_VISIBLE = 192;  // window end to the moved table
  localparam int STAY_TICKS = 10;  // cap ticks between rises while the command stays

  // Counter index
  localparam int TC_RISES = 0;
  localparam int TC_FALLS = 1;
  localparam int TC_BACKOFFS = 2;
  localparam int TC_CLEARS = 3;

  import "DPI-C" function int alb_model_trim_req(input int p);
  import "DPI-C" function int alb_model_trim_clean(input int p);
  import "DPI-C" function int alb_model_trim_holdoff();
  import "DPI-C" function longint alb_model_trim_count(input int counter);
  import "DPI-C" function int alb_model_est_v2();
  import "DPI-C" function int alb_model_est_vleak();
  import "DPI-C" function void alb_model_trim_correct(
    input int vid,
    input int g,
    input int v2,
    input int vleak,
    input int rsq,
    input int lr,
    output int v2_out,
    output int vleak_out
  );

  // Reset P-state table and the reset TRIM_RSQ and TRIM_LR, P2 to P15
  int trim_vid[16] = '{80, 100, 110, 115, 120, 125, 130, 135, 140, 145, 150, 155, 160, 165, 170, 180};
  int trim_v2[16] = '{
      6473, 10114, 12237, 13375, 14564, 15802, 17092, 18432,
      19823, 21264, 22756, 24298, 25891, 27534, 29228, 32768
  };
  int trim_vleak[16] = '{
      2877, 5619, 7478, 8545, 9709, 10974, 12344, 13824,
      15418, 17129, 18963, 20923, 23014, 25240, 27604, 32768
  };
  int trim_rsq[16] = '{
      0, 0, 354956, 324761, 298262, 274878, 254140, 235664,
      219131, 204279, 190887, 178771, 167772, 157758, 148615, 132561
  };
  int trim_lr[16] = '{
      0, 0, 31853, 31894, 31931, 31965, 31997, 32026,
      32053, 32078, 32101, 32123, 32144, 32163, 32181, 32214
  };

  function automatic logic [31:0] trim_cfg_word(input int clean, input int max = 15, input int backoff = 1,
                                                input int vid_min = 100, input int mask = 15,
                                                input logic enable = 1'b1);
    return 32'(enable) | (32'(mask) << 4) | (32'(max) << 8) | (32'(backoff) << 12) |
        (32'(vid_min) << 16) | (32'(clean) << 24);
  endfunction

  function automatic logic [31:0] trim_cfg2_word(input int blank, input int holdoff, input int up_hyst = 2,
                                                 input int band = 160);
    return 32'(blank) | (32'(up_hyst) << 4) | (32'(band) << 12) | (32'(holdoff) << 24);
  endfunction

  // Fixed-point trim correction, written from the specification apart from the model
  function automatic void trim_reference(input int vid, input int g, input int v2, input int vleak,
                                         input int rsq, input int lr, output int v2_out,
                                         output int vleak_out);
    longint d, q, f2, gain;
    if (g == 0) begin
      v2_out = v2;
      vleak_out = vleak;
      return;
    end
    d = vid >= g ? longint'(vid - g) : 0;
    q = d * d * longint'(rsq);
    f2 = (q + (64'd1 << 16)) >>> 17;
    if (f2 > 32768) f2 = 32768;
    v2_out = int'((longint'(v2) * f2 + (64'd1 << 14)) >>> 15);
    gain = 32768;
    for (int j = 0; j < g; j++) begin
      gain = (gain * longint'(lr) + (64'd1 << 14)) >>> 15;
      if (gain > 32768) gain = 32768;
    end
    vleak_out = int'((longint'(vleak) * gain + (64'd1 << 14)) >>> 15);
  endfunction

  // Next cap tick after the given model cycle, with no restarting sync since the alignment
  function automatic longint next_cap_tick(input longint after);
    longint s0 = alb_model_s0();
    return s0 + ((after - s0) / CAP_TICK_CYCLES + 1) * CAP_TICK_CYCLES;
  endfunction

  function automatic longint next_window(input longint after);
    longint s0 = alb_model_s0();
    return s0 + ((after - s0) / WINDOW_CYCLES + 1) * WINDOW_CYCLES;
  endfunction

  function automatic int field4(input logic [31:0] word, input int p);
    return int'((word >> (4 * (p % 8))) & 32'hF);
  endfunction

  // Reads of every trim register, each compared with the model by the scoreboard
  task automatic read_trim_all();
    logic [31:0] data;
    for (int a = 'h60; a <= 'h70; a += 4) apb_read(12'(a), data);
    for (int a = 'hE8; a <= 'hF0; a += 4) apb_read(12'(a), data);
    for (int n = 0; n < 4; n++) begin
      apb_read(ALB_TRIM_CNT_LO0 + 12'(8 * n), data);
      apb_read(ALB_TRIM_CNT_LO0 + 12'(8 * n + 4), data);
    end
  endtask

  task automatic read_trim(input int p, output int requested, output int in_force);
    logic [31:0] data;
    apb_read(p < 8 ? ALB_TRIM_REQ_LO : ALB_TRIM_REQ_HI, data);
    requested = field4(data, p);
    apb_read(p < 8 ? ALB_TRIM_FORCE_LO : ALB_TRIM_FORCE_HI, data);
    in_force = field4(data, p);
  endtask

  task automatic read_trim_count(input int counter, output longint count);
    logic [31:0] low, high;
    apb_read(ALB_TRIM_CNT_LO0 + 12'(8 * counter), low);
    apb_read(ALB_TRIM_CNT_LO0 + 12'(8 * counter + 4), high);
    count = {high[15:0], low};
  endtask

  task automatic expect_trim_count(input int counter, input longint expected, input string what);
    longint count;
    read_trim_count(counter, count);
    require(count == expected, $sformatf("%s: trim counter %0d reads %0d, expected %0d", what, counter,
                                         count, expected));
  endtask

  // The code presented in the given model cycle has the given ones on monitor s. The knob is set
  // after the clock edge that starts the cycle, so the falling-edge driver picks it up in it.
  task automatic present_margin(input int s, input int ones, input longint at);
    while (alb_model_cycle() < at - 1) @(negedge clk);
    @(posedge clk);
    #0.1;
    margin_level[s] = ones;
  endtask

  // Holds the command at P-state p through the floor and the VMAX limit, with the given trim
  // configuration committed, and waits until the sequencer rests there
  task automatic trim_setup(input int p, input logic [31:0] cfg, input logic [31:0] cfg2);
    if (max_cycles < 700000) max_cycles = 700000;
    start_common(1);
    tel_ready_pct = 100;
    apb_write(ALB_TRIM_CFG, cfg);
    apb_write(ALB_TRIM_CFG2, cfg2);
    apb_write(ALB_QOS_FLOOR, 15);
    vmax_limit(trim_vid[p]);
    wait_cycles(1200);
    wait_settled(20000);
  endtask

  task automatic trim_commit(input logic [31:0] cfg, input logic [31:0] cfg2);
    apb_write(ALB_TRIM_CFG, cfg);
    apb_write(ALB_TRIM_CFG2, cfg2);
    commit();
  endtask

  // Until the model's requested trim of p reaches the given value
  task automatic wait_trim(input int p, input int value, input int limit);
    for (int k = 0; k < limit && alb_model_trim_req(p) != value; k++) @(negedge clk);
    require(alb_model_trim_req(p) == value, $sformatf(
            "requested trim of P%0d is %0d, not %0d, after %0d cycles", p, alb_model_trim_req(p),
            value, limit));
  endtask

  // Cycles in which a trim held at one P-state makes the given number of rises, with the ticks of
  // entering the state
  function automatic int held_rises(input int rises);
    return (STAY_TICKS * rises + 3) * CAP_TICK_CYCLES;
  endfunction

  // Until a rise brings the requested trim of p to the given value, and the cap tick of that rise
  task automatic wait_rise(input int p, input int value, output longint tick);
    wait_trim(p, value, held_rises(value - alb_model_trim_req(p)));
    tick = next_cap_tick(alb_model_cycle() - 30);
  endtask

  // Until the trim of p is in force and the sequencer is idle
  task automatic wait_trim_force(input int p, input int limit);
    int stable = 0;
    for (int k = 0; k < limit && stable < 10; k++) begin
      @(negedge clk);
      if (alb_model_trim_force(p) == alb_model_trim_req(p) && alb_model_seq_busy() == 0) stable++;
      else stable = 0;
    end
    require(stable >= 10, $sformatf("trim of P%0d not in force after %0d cycles", p, limit));
  endtask

  // A rise at the first cap tick B whose B+16 has not passed, checked at the ports: TRIM_REQ still
  // shows the old trim in B+16, the trim move's VID request leaves in B+19 with the lowered VID,
  // and the new trim shows after it. A count that reaches TRIM_CLEAN at a window end just before
  // B shows in B+1 and rises in B+16 of that tick.
  task automatic expect_rise_at_tick(input int p, input int old_trim);
    longint tick;
    logic [31:0] data;
    int requested, in_force;
    tick = next_cap_tick(alb_model_cycle() - 17);
    require(alb_model_cycle() + 4 <= tick + 16, "count reached too late to read TRIM_REQ in B+16");
    apb_read_in(p < 8 ? ALB_TRIM_REQ_LO : ALB_TRIM_REQ_HI, data, tick + 16);
    require(field4(data, p) == old_trim, $sformatf("TRIM_REQ in B+16 shows %0d, expected %0d",
                                                   field4(data, p), old_trim));
    wait_model_cycle(tick + 18);
    require(!reg_req, "regulator request before B+19 of a rise");
    @(negedge clk);
    require(reg_req && int'(reg_vid) == trim_vid[p] - old_trim - 1, $sformatf(
            "trim move request in B+19: req %0b VID %0d, expected VID %0d", reg_req, reg_vid,
            trim_vid[p] - old_trim - 1));
    read_trim(p, requested, in_force);
    require(requested == old_trim + 1 && in_force == old_trim + 1, $sformatf(
            "after the rise P%0d reads trim %0d in force %0d, expected %0d", p, requested, in_force,
            old_trim + 1));
  endtask

  // Rises at P4 with TRIM_CLEAN 3 and TRIM_BLANK 1, each at B+17 of the tenth cap tick after the
  // one before
  task automatic test_trim_clean_rise();
    logic [31:0] data;
    longint tick;
    trim_setup(4, trim_cfg_word(3), trim_cfg2_word(1, 4));
    phase = "rise 1";
    wait_rise(4, 1, tick);
    wait_trim_force(4, 2000);
    for (int r = 1; r < 3; r++) begin
      phase = $sformatf("rise %0d", r + 1);
      wait_model_cycle(tick + (STAY_TICKS - 1) * CAP_TICK_CYCLES + 100);
      require(alb_model_trim_req(4) == r, "rise before the tenth tick at P4");
      require(alb_model_trim_clean(4) >= 3, "clean count below 3 before the rise");
      expect_rise_at_tick(4, r);
      tick += STAY_TICKS * CAP_TICK_CYCLES;
      wait_trim_force(4, 2000);
    end
    expect_trim_count(TC_RISES, alb_model_trim_req(4), "one rise per step of the trim");
    require(alb_model_trim_req(4) >= 3, "fewer than three rises");
    expect_trim_count(TC_FALLS, 0, "no fall");
    read_trim_all();
    apb_read(ALB_TRIM_STATUS, data);
  endtask

  // The cap moves the command between P3 and P4 with its ceiling pattern; both states keep
  // their clean counts across the other's ticks and their trims rise
  task automatic test_trim_dither_rise();
    logic [31:0] data;
    int power3, power4, seen3 = 0, seen4 = 0;
    start_common(1);
    tel_ready_pct = 100;
    work_pend = 1'b1;

    // Load that follows the core clock, so that P3 and P4 learn one activity per core cycle and
    // the trims at P4 do not bring its prediction down to that of P3
    pred_load = 13;
    apb_write(ALB_QOS_FLOOR, 15);
    vmax_limit(trim_vid[4]);
    wait_cycles(1200);
    wait_settled(20000);
    wait_cycles(3000);
    apb_read(ALB_POWER_1US, data);
    power4 = int'(data);
    vmax_limit(trim_vid[3]);
    wait_cycles(1200);
    wait_settled(20000);
    wait_cycles(3000);
    apb_read(ALB_POWER_1US, data);
    power3 = int'(data);
    require(power4 > power3, "P4 does not draw more than P3");

    // Trims are enabled only once the ceiling has come down to P3 and P4, so that trims of the
    // states passed on the way do not move the pattern to another pair
    phase = "cap pattern between P3 and P4";
    apb_write(ALB_QOS_FLOOR, 0);
    budget_valid <= 1'b1;
    budget <= power_t'(power3 + (power4 - power3) * 3 / 10);
    @(negedge clk);
    budget_valid <= 1'b0;
    vmax_limit(255);
    for (int k = 0; k < 60 && !(seen3 > 0 && seen4 > 0); k++) begin
      wait_model_cycle(next_cap_tick(alb_model_cycle()) + 30);
      if (settled_pstate == 4'd3) seen3++;
      if (settled_pstate == 4'd4) seen4++;
    end
    require(seen3 > 0 && seen4 > 0, $sformatf("the cap did not reach P3 (%0d ticks) and P4 (%0d)",
                                              seen3, seen4));
    seen3 = 0;
    seen4 = 0;
    trim_commit(trim_cfg_word(2), trim_cfg2_word(1, 4));
    for (int k = 0; k < 60 && (alb_model_trim_req(3) == 0 || alb_model_trim_req(4) == 0); k++) begin
      wait_model_cycle(next_cap_tick(alb_model_cycle()) + 30);
      if (settled_pstate == 4'd3) seen3++;
      if (settled_pstate == 4'd4) seen4++;
    end
    require(seen3 > 0 && seen4 > 0, $sformatf("the cap did not alternate P3 (%0d ticks) and P4 (%0d)",
                                              seen3, seen4));
    require(alb_model_trim_req(3) > 0 && alb_model_trim_req(4) > 0, $sformatf(
            "trims under the cap pattern: P3 %0d, P4 %0d", alb_model_trim_req(3), alb_model_trim_req(4)));
    read_trim_all();
  endtask

  // A window with headroom below 0 lowers the trim by one at E_w+2; the upward move's request
  // leaves in E_w+4
  task automatic test_trim_fall();
    longint window;
    int trim_before;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 4));
    wait_trim(4, 2, held_rises(2));
    wait_trim_force(4, 2000);
    phase = "fall";
    window = next_window(alb_model_cycle() + 10);
    trim_before = alb_model_trim_req(4);
    present_margin(2, 24, window + 100);
    present_margin(2, 32, window + 300);
    wait_model_cycle(window + WINDOW_CYCLES + 3);
    require(alb_model_trim_req(4) == trim_before - 1, "the fall did not lower the trim by one");
    require(!reg_req, "regulator request before E_w+4 of a fall");
    @(negedge clk);
    require(reg_req && int'(reg_vid) == trim_vid[4] - trim_before + 1, $sformatf(
            "upward move request in E_w+4: req %0b VID %0d", reg_req, reg_vid));
    wait_trim_force(4, 2000);
    expect_trim_count(TC_FALLS, 1, "one fall");
    read_trim_all();
  endtask

  // Backoffs at levels 1, 2 and 3, each logged with its hold-off and STATUS.TRIM_BACKOFF
  task automatic test_trim_backoff_levels();
    logic [31:0] data;
    int ones[3] = '{19, 15, 10};
    longint at;
    int trim_before, backoffs = 0;
    trim_setup(4, trim_cfg_word(1, 15, 1), trim_cfg2_word(0, 2));
    apb_write(ALB_IRQ_EN, ALB_ST_TRIM_BACKOFF);
    for (int level = 1; level <= 3; level++) begin
      phase = $sformatf("backoff at level %0d", level);
      wait_trim(4, 2, held_rises(2));
      wait_trim_force(4, 2000);
      while (alb_model_trim_holdoff() != 0) @(negedge clk);
      apb_write(ALB_STATUS, ALB_ST_TRIM_BACKOFF);
      trim_before = alb_model_trim_req(4);
      at = alb_model_cycle() + 40;
      present_margin(1, ones[level-1], at);
      present_margin(1, 32, at + 3);
      wait_model_cycle(at + 2);
      require(alb_model_droop_level() == level, $sformatf("droop level %0d, expected %0d",
                                                          alb_model_droop_level(), level));
      wait_model_cycle(at + 3);
      require(alb_model_trim_req(4) == (level == 1 ? trim_before - 1 : 0), $sformatf(
              "trim %0d after the backoff from %0d", alb_model_trim_req(4), trim_before));
      require(alb_model_trim_holdoff() == 2, "hold-off not loaded");
      backoffs++;
      wait_cycles(4);
      apb_read(ALB_STATUS, data);
      require(data[25] && irq, "STATUS.TRIM_BACKOFF or the interrupt missing");
      read_trim_all();
    end
    expect_trim_count(TC_BACKOFFS, backoffs, "backoffs");
    drain_log();
  endtask

  // A second backoff inside the hold-off is counted, not logged, and no rise takes place until the
  // count has run down
  task automatic test_trim_holdoff();
    longint at;
    int held;
    trim_setup(4, trim_cfg_word(1, 15, 1), trim_cfg2_word(0, 20));
    wait_trim(4, 3, held_rises(3));
    wait_trim_force(4, 2000);
    phase = "first backoff";
    at = alb_model_cycle() + 40;
    present_margin(0, 19, at);
    present_margin(0, 32, at + 2);
    wait_model_cycle(at + 3);
    require(alb_model_trim_holdoff() == 20, "hold-off not loaded with TRIM_HOLDOFF");
    phase = "second backoff inside the hold-off";
    wait_cycles(1500);
    at = alb_model_cycle() + 40;
    present_margin(0, 19, at);
    present_margin(0, 32, at + 2);
    wait_model_cycle(at + 3);
    held = alb_model_trim_req(4);
    phase = "no rise in the hold-off";
    while (alb_model_trim_holdoff() != 0) begin
      wait_cycles(400);
      read_trim_all();
      if (alb_model_trim_holdoff() != 0)
        require(alb_model_trim_req(4) <= held, "rise while the hold-off count is above 0");
    end
    phase = "rise after the hold-off";
    wait_trim(4, held + 1, held_rises(1));
    expect_trim_count(TC_BACKOFFS, 2, "backoffs");
    drain_log();
  endtask

  // A droop crossing during the settle wait of a downward move: the backoff shows in C+3, the
  // trim redirect in C+4 and the request of the higher VID in C+5
  task automatic test_trim_droop_move();
    longint tick, at;
    trim_setup(4, trim_cfg_word(1, 15, 1), trim_cfg2_word(0, 2));
    set_slow_regulator(200);
    commit();
    wait_rise(4, 1, tick);
    wait_trim_force(4, 4000);
    phase = "droop during the downward move";
    while (alb_model_trim_holdoff() != 0 || alb_model_trim_clean(4) == 0) @(negedge clk);
    tick += STAY_TICKS * CAP_TICK_CYCLES;
    require(alb_model_cycle() + 20 < tick, "conditions of the second rise met too late");
    wait_model_cycle(tick + 19);
    require(reg_req && int'(reg_vid) == trim_vid[4] - 2, "downward move to trim 2 not requested");
    at = tick + 60;
    present_margin(3, 21, at);
    present_margin(3, 32, at + 2);
    wait_model_cycle(at + 3);
    require(alb_model_trim_req(4) == 1, "backoff did not lower the trim in C+3");
    wait_model_cycle(at + 5);
    require(reg_req && int'(reg_vid) == trim_vid[4] - 1, $sformatf(
            "higher VID not requested in C+5: req %0b VID %0d", reg_req, reg_vid));
    wait_trim_force(4, 4000);

    phase = "level 1 from B+17 of a rise";
    apb_write(ALB_TRIM_CFG, trim_cfg_word(1, 15, 0));
    commit();
    wait_cycles(1200);
    while (alb_model_trim_holdoff() != 0 || alb_model_trim_clean(4) == 0 || alb_model_seq_busy() != 0)
      @(negedge clk);
    tick += STAY_TICKS * CAP_TICK_CYCLES;
    require(alb_model_cycle() + 20 < tick, "conditions of the third rise met too late");
    at = tick + 15;
    present_margin(3, 19, at);
    wait_model_cycle(at + 2);
    require(alb_model_droop_level() == 1, "level 1 not reached in B+17");
    require(alb_model_trim_req(4) == alb_model_trim_force(4) + 1, "no rise at B+16 before the droop");
    for (int k = 0; k < 200; k++) begin
      @(negedge clk);
      require(!reg_req, "a downward trim move started at droop level 1");
    end
    present_margin(3, 32, alb_model_cycle() + 2);
    wait_trim_force(4, 4000);
    read_trim_all();
    drain_log();
  endtask

  // Hints on with trims climbing, then HINT_EN cleared and DUTY_MAX lowered by commits
  task automatic test_trim_hints_clear();
    longint boundary;
    logic [31:0] data;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    apb_write(ALB_HINT_CFG, hint_cfg_word(0, 0, 8, 8));
    apb_write(ALB_HINT_DUTY, 200);
    commit();
    wait_trim(4, 2, held_rises(2));
    wait_trim_force(4, 2000);
    phase = "HINT_EN cleared";
    apb_write(ALB_HINT_CFG, 32'h0);
    commit();
    while (alb_model_cycle() - alb_model_last_boundary() != 1) @(negedge clk);
    boundary = alb_model_last_boundary();
    apb_read_in(ALB_TRIM_REQ_LO, data, boundary + 2);
    require(field4(data, 4) == 0, "trim not cleared in B+2 of the commit that clears HINT_EN");
    wait_trim_force(4, 2000);
    expect_trim_count(TC_CLEARS, 1, "one clear");

    phase = "DUTY_MAX lowered";
    apb_write(ALB_HINT_CFG, hint_cfg_word(0, 0, 8, 8));
    commit();
    wait_trim(4, 1, held_rises(1));
    wait_trim_force(4, 2000);
    apb_write(ALB_HINT_DUTY, 100);
    commit();
    while (alb_model_cycle() - alb_model_last_boundary() != 1) @(negedge clk);
    boundary = alb_model_last_boundary();
    apb_read_in(ALB_TRIM_REQ_LO, data, boundary + 2);
    require(field4(data, 4) == 0, "trim not cleared in B+2 of the commit that lowers DUTY_MAX");
    wait_trim_force(4, 2000);
    expect_trim_count(TC_CLEARS, 2, "two clears");
    read_trim_all();
  endtask

  // A stretched cycle in every window keeps the clean count at 0; rises follow once the hints stop
  task automatic test_trim_stretch_restart();
    int start_trim;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    apb_write(ALB_HINT_CFG, hint_cfg_word(0, 0, 8, 8));
    apb_write(ALB_HINT_DUTY, 200);
    commit();
    wait_trim(4, 1, held_rises(1));
    wait_trim_force(4, 2000);
    phase = "a hint in every window";
    start_trim = alb_model_trim_req(4);
    for (int k = 0; k < 120; k++) begin
      hint_once(20, 15);
      wait_cycles(150);
      require(alb_model_trim_clean(4) == 0, "clean count above 0 with a stretch in every window");
    end
    require(alb_model_trim_req(4) == start_trim, "trim rose with a stretch in every window");
    phase = "hints stopped";
    wait_trim(4, start_trim + 1, held_rises(1));
    read_trim_all();
  endtask

  // TRIM_MAX holds the trim at 2; TRIM_VID_MIN above VID - 2 lowers the bound, and the trim follows
  // it from the cycle after without a count
  task automatic test_trim_bounds();
    trim_setup(4, trim_cfg_word(1, 2), trim_cfg2_word(0, 2));
    wait_trim(4, 2, held_rises(2));
    wait_trim_force(4, 2000);
    phase = "TRIM_MAX";
    wait_cycles(2 * CAP_TICK_CYCLES + 100);
    require(alb_model_trim_req(4) == 2, "trim passed TRIM_MAX");
    phase = "TRIM_VID_MIN 119";
    apb_write(ALB_TRIM_CFG, trim_cfg_word(1, 2, 1, 119));
    commit();
    wait_trim(4, 1, 3000);
    wait_trim_force(4, 2000);
    phase = "TRIM_VID_MIN above the VID";
    apb_write(ALB_TRIM_CFG, trim_cfg_word(1, 15, 1, 121));
    commit();
    wait_trim(4, 0, 3000);
    wait_trim_force(4, 2000);
    wait_cycles(2 * CAP_TICK_CYCLES);
    require(alb_model_trim_req(4) == 0, "rise above a bound of 0");
    expect_trim_count(TC_CLEARS, 0, "bound clips are not clears");
    expect_trim_count(TC_FALLS, 0, "bound clips are not falls");
    read_trim_all();
  endtask

  // A temperature past TRIM_TEMP_BAND of the trim temperature clears the trim
  task automatic test_trim_temp_band();
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2, 2, 160));
    plant_temp = 12'd800;
    wait_trim(4, 2, held_rises(2));
    wait_trim_force(4, 2000);
    phase = "temperature within the band";
    plant_temp = 12'd950;
    wait_cycles(1200);
    require(alb_model_trim_req(4) >= 2, "trim cleared inside the band");
    phase = "temperature past the band";
    plant_temp = 12'd1000;
    wait_trim(4, 0, 2000);
    wait_trim_force(4, 2000);
    expect_trim_count(TC_CLEARS, 1, "band clear");
    wait_trim(4, 1, held_rises(1));
    read_trim_all();
  endtask

  // A silent sensor makes the temperature stale, which clears every trim until it answers again
  task automatic test_trim_stale();
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    wait_trim(4, 2, held_rises(2));
    wait_trim_force(4, 2000);
    phase = "sensor silent";
    therm_silent = 1'b1;
    wait_trim(4, 0, 8000);
    wait_cycles(2 * CAP_TICK_CYCLES);
    require(alb_model_trim_req(4) == 0, "rise while the temperature is stale");
    phase = "sensor answers";
    therm_silent = 1'b0;
    wait_trim(4, 1, held_rises(1));
    read_trim_all();
  endtask

  // Commits refused by the target rule leave TRIM_EN clear and log CFG_ERR
  task automatic test_trim_refused_commit();
    logic [31:0] data;
    trim_setup(4, trim_cfg_word(1, 15, 1, 100, 15, 1'b0), trim_cfg2_word(0, 2));
    phase = "TRIM_MASK 0";
    apb_write(ALB_STATUS, ALB_ST_CFG_ERR);
    trim_commit(trim_cfg_word(1, 15, 1, 100, 0), trim_cfg2_word(0, 2));
    wait_cycles(1100);
    apb_read(ALB_STATUS, data);
    require(data[0], "commit with TRIM_MASK 0 not refused");
    phase = "TARGET_0 at GTH1 + HYST";
    apb_write(ALB_STATUS, ALB_ST_CFG_ERR);
    apb_write(ALB_TRIM_TARGET, 32'h1A1A_1A18);
    trim_commit(trim_cfg_word(1), trim_cfg2_word(0, 2));
    wait_cycles(1100);
    apb_read(ALB_STATUS, data);
    require(data[0], "commit with TARGET_0 = GTH1 + HYST not refused");
    wait_cycles(2 * CAP_TICK_CYCLES);
    require(alb_model_trim_req(4) == 0, "trim rose after a refused commit");
    phase = "monitor 0 masked out";
    apb_write(ALB_STATUS, ALB_ST_CFG_ERR);
    trim_commit(trim_cfg_word(1, 15, 1, 100, 14), trim_cfg2_word(0, 2));
    wait_cycles(1100);
    apb_read(ALB_STATUS, data);
    require(!data[0], "commit with the low target masked out refused");
    wait_trim(4, 1, held_rises(1));
    read_trim_all();
    drain_log();
  endtask

  // TRIM_EN cleared with trims in force: every trim is 0 from B+2 and the upward move's request
  // leaves in B+4
  task automatic test_trim_disable();
    longint boundary;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    wait_trim(4, 3, held_rises(3));
    wait_trim_force(4, 2000);
    phase = "TRIM_EN cleared";
    apb_write(ALB_TRIM_CFG, trim_cfg_word(1, 15, 1, 100, 15, 1'b0));
    commit();
    while (alb_model_cycle() - alb_model_last_boundary() != 1) @(negedge clk);
    boundary = alb_model_last_boundary();
    wait_model_cycle(boundary + 2);
    require(alb_model_trim_req(4) == 0, "trim not 0 in B+2");
    wait_model_cycle(boundary + 3);
    require(!reg_req, "request before B+4");
    @(negedge clk);
    require(reg_req && int'(reg_vid) == trim_vid[4], "table VID not requested in B+4");
    wait_trim_force(4, 2000);
    expect_trim_count(TC_CLEARS, 1, "TRIM_EN clear");
    wait_cycles(2 * CAP_TICK_CYCLES);
    require(alb_model_trim_req(4) == 0 && alb_model_trim_holdoff() == 0, "trim or hold-off with TRIM_EN clear");
    read_trim_all();
  endtask

  // A table commit with trims in force: the adoption clears every requested trim and every trim in
  // force in the TABLE_ADOPT cycle
  task automatic test_trim_table_commit();
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    wait_trim(4, 3, held_rises(3));
    wait_trim_force(4, 2000);
    phase = "table commit";
    write_entry(15, 180, 790);
    commit();
    wait_trim(4, 0, 3000);
    require(alb_model_trim_force(4) == 0, "trim in force not cleared with the requested one");
    wait_settled(20000);
    wait_trim(4, 1, held_rises(1));
    read_trim_all();
    drain_log();
  endtask

  // A downward trim move redirected by a thermal trip or by the brake. The thermal plant holds
  // the request of the cap tick so that a forced answer can land in the move's settle wait.
  task automatic test_trim_redirect(input logic brake);
    longint tick;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    set_slow_regulator(200);
    commit();
    wait_rise(4, 1, tick);
    wait_trim_force(4, 4000);
    tick += STAY_TICKS * CAP_TICK_CYCLES;
    wait_model_cycle(tick - 10);
    therm_hold = !brake;
    wait_model_cycle(tick + 19);
    require(reg_req, "downward move not requested");
    wait_model_cycle(tick + 60);
    phase = brake ? "brake during the move" : "thermal trip during the move";
    if (brake) begin
      brake_pstate_cfg = 2;
      pwr_brake = 1'b1;
    end else begin
      plant_temp = 12'd1700;
      force_therm(12'd1700);
      therm_hold = 1'b0;
    end
    for (int k = 0; k < 100 && cmd_pstate != 4'd2; k++) @(negedge clk);
    require(cmd_pstate == 4'd2 && alb_model_seq_busy() != 0 && alb_model_settle_pending() != 0,
            "the command did not drop during the trim move's settle wait");
    wait_settled(20000);
    require(settled_pstate == 4'd2, "the move was not redirected to P2");
    if (brake) pwr_brake = 1'b0;
    else plant_temp = 12'd800;
    wait_cycles(3000);
    wait_settled(20000);
    read_trim_all();
    drain_log();
  endtask

  // The rise due in the B+16 in which the command first leaves k: the trim of k rises, the
  // transition starts to the new command, and the new trim is latched at the next return to k
  task automatic test_trim_rise_cmd_change();
    longint tick;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    wait_trim(4, 1, held_rises(1));
    wait_trim_force(4, 2000);
    phase = "VMAX raised at a cap tick";
    while (alb_model_trim_clean(4) == 0) @(negedge clk);
    tick = next_cap_tick(alb_model_cycle() + 20);
    if (tick - alb_model_cycle() < 1000) tick += CAP_TICK_CYCLES;
    wait_model_cycle(tick - 900);
    apb_write(ALB_LIMIT_CFG, (32'(brake_pstate_cfg) << 8) | 32'h5000 | 32'(trim_vid[5]));
    commit();
    wait_model_cycle(tick + 17);
    require(cmd_pstate == 4'd5, "command did not leave P4 at B+16");
    require(alb_model_trim_req(4) == 2, "rise at the B+16 in which the command leaves P4 missing");
    wait_settled(20000);
    phase = "return to P4";
    vmax_limit(trim_vid[4]);
    wait_settled(20000);
    wait_trim_force(4, 2000);
    require(alb_model_trim_force(4) >= 2, "the risen trim was not latched on the return");
    read_trim_all();
  endtask

  // Reset during a downward trim move with the regulator mid-slew: the boot requests the untrimmed
  // VID of P2 and every trim reads 0
  task automatic test_trim_reset_move();
    longint tick;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    set_slow_regulator(200);
    commit();
    wait_rise(4, 1, tick);
    wait_trim_force(4, 4000);
    tick += STAY_TICKS * CAP_TICK_CYCLES;
    wait_model_cycle(tick + 100);
    require(alb_model_settle_pending() != 0, "no settle wait open at the reset");
    phase = "reset mid-move";
    reset_with_access(3, ALB_TRIM_FORCE_LO);
    // The reset restores SLEW_CPS 4, so the plant follows it to keep the settle timeout honest
    reg_slew = 4;
    wait_cycles(30);
    pulse_sync();
    wait_boot();
    read_trim_all();
    require(alb_model_trim_req(4) == 0 && alb_model_trim_force(4) == 0, "trims after reset");
  endtask

  // An access whose setup phase is the first cycle after reset, to each trim register
  task automatic test_trim_first_access();
    logic [11:0] addrs[6] = '{ALB_TRIM_REQ_LO, ALB_TRIM_FORCE_HI, ALB_TRIM_STATUS, ALB_TRIM_CFG,
                              ALB_TRIM_CFG2, ALB_TRIM_CNT_LO0};
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    wait_trim(4, 1, held_rises(1));
    foreach (addrs[k]) begin
      phase = $sformatf("first access 0x%03h", addrs[k]);
      reset_with_access(2, addrs[k]);
      wait_cycles(10);
    end
    pulse_sync();
    wait_boot();
    read_trim_all();
  endtask

  // Corrected factors: the model against the reference above for every state and trim, then P4
  // trimmed from 1 to 15 with every window's power read back
  task automatic test_trim_est_factor();
    int v2_model, vleak_model, v2_ref, vleak_ref;
    logic [31:0] data;
    int last_g = 0;
    phase = "factor table";
    for (int p = 2; p < 16; p++)
    for (int g = 0; g <= 15; g++) begin
      alb_model_trim_correct(trim_vid[p], g, trim_v2[p], trim_vleak[p], trim_rsq[p], trim_lr[p],
                             v2_model, vleak_model);
      trim_reference(trim_vid[p], g, trim_v2[p], trim_vleak[p], trim_rsq[p], trim_lr[p], v2_ref,
                     vleak_ref);
      if (v2_model != v2_ref || vleak_model != vleak_ref)
        mismatch($sformatf("factors of P%0d at g %0d", p, g), longint'(v2_ref) << 16 | vleak_ref,
                 longint'(v2_model) << 16 | vleak_model);
    end
    event_sum = 96;
    max_cycles = 1000000;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));
    phase = "P4 trimmed step by step";
    for (int g = 1; g <= 15; g++) begin
      wait_trim(4, g, held_rises(1));
      wait_trim_force(4, 2000);
      wait_cycles(2 * WINDOW_CYCLES);
      trim_reference(trim_vid[4], g, trim_v2[4], trim_vleak[4], trim_rsq[4], trim_lr[4], v2_ref,
                     vleak_ref);
      if (alb_model_est_v2() != v2_ref || alb_model_est_vleak() != vleak_ref)
        mismatch($sformatf("estimator factors of P4 at g %0d", g), longint'(v2_ref) << 16 | vleak_ref,
                 longint'(alb_model_est_v2()) << 16 | alb_model_est_vleak());
      apb_read(ALB_POWER_1US, data);
      apb_read(ALB_POWER_10US, data);
      last_g = g;
    end
    require(last_g == 15, "P4 did not reach a trim of 15");
    read_trim_all();
  endtask

  // P-state p held by the VMAX limit under a POLICY decision: POLICY_MIN 15 proposes P15 at every
  // boundary, the cap is off so its ceiling is 15, and the floor is 0
  task automatic trim_policy_setup(input int p, input logic [31:0] cfg, input logic [31:0] cfg2);
    start_common(1);
    tel_ready_pct = 100;
    work_pend = 1'b1;
    pred_load = 13;
    apb_write(ALB_TRIM_CFG, cfg);
    apb_write(ALB_TRIM_CFG2, cfg2);
    apb_write(ALB_POLICY_CFG, 32'h02F);
    apb_write(ALB_CAP_CFG, 32'h080);
    vmax_limit(trim_vid[p]);
    wait_cycles(1200);
    wait_settled(20000);
  endtask

  // Rises at P4 while the command stays there come only at a stay count of 10, and a tick whose
  // command leaves P4 takes the rise at once. The decision is POLICY, so P4 passes t_5 + 1. The
  // table formed while P5 runs takes the risen trim of P4 before it is in force. Without the stay
  // checks the test is trim_table_requested.
  task automatic test_trim_rise_leave(input logic check_stay);
    longint tick, leave;
    logic [31:0] data, table_old, table_new;
    int requested, in_force, trim, vid_seen, ratio_low, ratio_high;
    int v2_old, vleak_old, v2_new, vleak_new;
    max_cycles = 700000;
    trim_policy_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 2));

    phase = "first rise at P4";
    wait_rise(4, 1, tick);
    wait_trim_force(4, 2000);

    // STAY AT P4
    if (check_stay) begin
      for (int j = 1; j < 10; j++) begin
        phase = $sformatf("tick %0d of the stay at P4", j);
        wait_model_cycle(tick + j * CAP_TICK_CYCLES + 20);
        read_trim(4, requested, in_force);
        require(cmd_pstate == 4'd4, "command left P4");
        require(requested == 1 && in_force == 1, $sformatf(
                "P4 reads trim %0d in force %0d while the command stays, expected 1 up to a stay of 10",
                requested, in_force));
      end
      phase = "rise at a stay count of 10";
      wait_model_cycle(tick + 9 * CAP_TICK_CYCLES + 100);
      expect_rise_at_tick(4, 1);
      require(alb_model_trim_req(5) == 0, "P5 has a trim");
      tick += 10 * CAP_TICK_CYCLES;
    end else begin
      wait_rise(4, 2, tick);
    end
    wait_trim_force(4, 2000);

    // LEAVE P4
    phase = "command leaves P4";
    leave = tick + 3 * CAP_TICK_CYCLES;
    wait_model_cycle(leave - 900);
    apb_write(ALB_LIMIT_CFG, (32'(brake_pstate_cfg) << 8) | 32'h5000 | 32'(trim_vid[5]));
    commit();
    apb_read_in(ALB_TRIM_REQ_LO, data, leave + 16);
    trim = field4(data, 4);
    require(trim == 2 || (!check_stay && trim >= 1), $sformatf("TRIM_REQ of P4 in B+16 reads %0d, expected 2",
                                                              trim));
    wait_model_cycle(leave + 17);
    require(cmd_pstate == 4'd5, "command did not leave P4 at B+16");
    read_trim(4, requested, in_force);
    require(requested == trim + 1 && in_force == trim, $sformatf(
            "after the tick that leaves P4 it reads trim %0d in force %0d, expected %0d and %0d", requested,
            in_force, trim + 1, trim));
    require(alb_model_trim_req(5) == 0, "P5 has a trim");

    // TABLE OF P4 WHILE P5 RUNS
    phase = "table from the requested trim";
    apb_read_in(ALB_PRED0 + 12'(4 * 4), table_old, leave + WINDOW_CYCLES + TABLE_VISIBLE + 8);
    apb_read_in(ALB_PRED0 + 12'(4 * 4), table_new, leave + 2 * WINDOW_CYCLES + TABLE_VISIBLE + 8);
    read_trim(4, requested, in_force);
    require(in_force == trim, "trim of P4 in force changed while P5 runs");
    trim_reference(trim_vid[4], trim, trim_v2[4], trim_vleak[4], trim_rsq[4], trim_lr[4], v2_old, vleak_old);
    trim_reference(trim_vid[4], trim + 1, trim_v2[4], trim_vleak[4], trim_rsq[4], trim_lr[4], v2_new,
                   vleak_new);
    ratio_low = 1000 * vleak_new / vleak_old - 10;
    ratio_high = 1000 * v2_new / v2_old + 5;
    $display("[%s] PP[4] %0d mW with trim %0d, %0d mW with trim %0d requested, expected %0d to %0d per mil",
             test_name, table_old, trim, table_new, trim + 1, ratio_low, ratio_high);
    require(table_old > 0 && int'(table_new) * 1000 >= int'(table_old) * ratio_low &&
            int'(table_new) * 1000 <= int'(table_old) * ratio_high, $sformatf(
            "PP[4] went from %0d to %0d mW, expected the factors of trim %0d (%0d to %0d per mil)", table_old,
            table_new, trim + 1, ratio_low, ratio_high));

    // RETURN TO P4
    phase = "return to P4";
    vid_seen = -1;
    vmax_limit(trim_vid[4]);
    for (int k = 0; k < 20000 && !(settled_pstate == 4'd4 && !reg_wait && !fll_wait); k++) begin
      @(negedge clk);
      if (reg_req && cmd_pstate == 4'd4) vid_seen = int'(reg_vid);
    end
    require(vid_seen == trim_vid[4] - trim - 1, $sformatf("return to P4 requested VID %0d, expected %0d",
                                                          vid_seen, trim_vid[4] - trim - 1));
    wait_trim_force(4, 2000);
    read_trim_all();
  endtask

  // Under the cap pattern of P3 and P4 the decision is CAP, so a rise of k waits until t_k <= t_(k+1).
  // P5 is never visited, so P4 stops at 1 and P3 at 2, and ticks that leave P4 with every other
  // condition met are held.
  task automatic test_trim_adjacent_cap();
    logic [31:0] data;
    int power3, power4, held = 0, rises = 0, capped = 0;
    max_cycles = 900000;
    start_common(1);
    tel_ready_pct = 100;
    work_pend = 1'b1;
    pred_load = 13;
    apb_write(ALB_POLICY_CFG, 32'h02F);
    apb_write(ALB_QOS_FLOOR, 15);
    vmax_limit(trim_vid[4]);
    wait_cycles(1200);
    wait_settled(20000);
    wait_cycles(3000);
    apb_read(ALB_POWER_1US, data);
    power4 = int'(data);
    vmax_limit(trim_vid[3]);
    wait_cycles(1200);
    wait_settled(20000);
    wait_cycles(3000);
    apb_read(ALB_POWER_1US, data);
    power3 = int'(data);
    require(power4 > power3, "P4 does not draw more than P3");

    phase = "cap pattern between P3 and P4";
    apb_write(ALB_QOS_FLOOR, 0);
    budget_valid <= 1'b1;
    budget <= power_t'(power3 + (power4 - power3) * 3 / 10);
    @(negedge clk);
    budget_valid <= 1'b0;
    vmax_limit(255);
    wait_cycles(12 * CAP_TICK_CYCLES);
    trim_commit(trim_cfg_word(2), trim_cfg2_word(1, 4));

    for (int j = 0; j < 60; j++) begin
      longint tick = next_cap_tick(alb_model_cycle());
      int k, command, reason, below, above, clean, force_k;
      phase = $sformatf("cap tick %0d", j);
      wait_model_cycle(tick + 16);
      k = int'(settled_pstate);
      command = int'(cmd_pstate);
      reason = int'(cmd_reason);
      below = alb_model_trim_req(k);
      above = k < 15 ? alb_model_trim_req(k + 1) : 0;
      clean = alb_model_trim_clean(k);
      force_k = alb_model_trim_force(k);
      wait_model_cycle(tick + 17);
      if (reason == RSN_CAP) capped++;
      if (alb_model_trim_req(k) == below + 1) begin
        rises++;
        require(reason != RSN_CAP || k == 15 || below <= above, $sformatf(
                "P%0d rose from %0d with t_%0d = %0d under a CAP decision", k, below, k + 1, above));
      end else if (reason == RSN_CAP && command != k && k >= 2 && k < 15 && below > above && clean >= 2 &&
                   force_k == below && alb_model_trim_holdoff() == 0) begin
        held++;
      end
      require(alb_model_trim_req(4) <= alb_model_trim_req(5) + 1 &&
              alb_model_trim_req(3) <= alb_model_trim_req(4) + 1, $sformatf("trims P3 %0d, P4 %0d, P5 %0d under the cap pattern", alb_model_trim_req(3),
                        alb_model_trim_req(4), alb_model_trim_req(5)));
    end
    $display("[%s] %0d ticks with reason CAP, %0d rises, %0d held by the bound, trims P3 %0d P4 %0d P5 %0d",
             test_name, capped, rises, held, alb_model_trim_req(3), alb_model_trim_req(4),
             alb_model_trim_req(5));
    require(capped >= 40, "fewer than 40 of 60 ticks with reason CAP");
    require(rises >= 2, "fewer than two rises");
    require(held >= 2, "no rise held by the bound");
    read_trim_all();
  endtask

  // Random margins, droops, pins, thermal answers, hints and trim settings on a fixed seed
  task automatic test_trim_random();
    logic [31:0] data;
    int peak = 0, changes = 0, last = 0;
    trim_setup(4, trim_cfg_word(1), trim_cfg2_word(0, 4));
    traffic = 1'b1;
    traffic_visit = 1'b1;
    back_to_back_pct = 50;
    fork
      forever begin
        @(negedge clk);
        if (alb_model_trim_req(settled_pstate) > peak) peak = alb_model_trim_req(settled_pstate);
        if (alb_model_trim_req(settled_pstate) != last) changes++;
        last = alb_model_trim_req(settled_pstate);
      end
    join_none
    for (int k = 0; k < 40; k++) begin
      phase = $sformatf("random step %0d", k);
      case ($urandom_range(9))
        0: vmax_limit(trim_vid[$urandom_range(2, 9)]);
        1: trim_commit(trim_cfg_word($urandom_range(1, 3), $urandom_range(1, 15), $urandom_range(0, 3),
                                     $urandom_range(95, 112)),
                       trim_cfg2_word($urandom_range(0, 2), $urandom_range(0, 6), $urandom_range(0, 4),
                                      $urandom_range(40, 200)));
        2: begin
          int s = $urandom_range(3);
          margin_level[s] = $urandom_range(23, 25);
          wait_cycles($urandom_range(50, 600));
          margin_level[s] = 32;
        end
        3: droop_burst($urandom_range(1, 3));
        4: plant_temp = temp_t'($urandom_range(700, 1000));
        5: begin
          apb_write(ALB_HINT_CFG, $urandom_range(1) ? hint_cfg_word(0, 0, 8, 8) : 32'h0);
          commit();
          repeat ($urandom_range(2, 8)) begin
            hint_once($urandom_range(5, 30), 15);
            wait_cycles($urandom_range(100, 900));
          end
        end
        6: apb_write(ALB_CTRL, $urandom_range(3) == 0 ? ALB_CTRL_TRIM_CLEAR : ALB_CTRL_TRIM_FREEZE);
        7: read_trim_all();
        default: wait_cycles($urandom_range(2000, 6000));
      endcase
      wait_cycles($urandom_range(500, 3000));
    end
    traffic = 1'b0;
    disable fork;
    apb_write(ALB_CTRL, 32'h0);
    read_trim_all();
    $display("[%s] largest trim at the settled P-state %0d, changes %0d", test_name, peak, changes);
    require(changes > 0, "the trim of the settled P-state never changed");
  endtask

  task automatic run_trim_test(input string name);
    case (name)
      "trim_clean_rise": test_trim_clean_rise();
      "trim_dither_rise": test_trim_dither_rise();
      "trim_fall": test_trim_fall();
      "trim_backoff_levels": test_trim_backoff_levels();
      "trim_holdoff": test_trim_holdoff();
      "trim_droop_move": test_trim_droop_move();
      "trim_hints_clear": test_trim_hints_clear();
      "trim_stretch_restart": test_trim_stretch_restart();
      "trim_bounds": test_trim_bounds();
      "trim_temp_band": test_trim_temp_band();
      "trim_stale": test_trim_stale();
      "trim_refused_commit": test_trim_refused_commit();
      "trim_disable": test_trim_disable();
      "trim_table_commit": test_trim_table_commit();
      "trim_redirect_trip": test_trim_redirect(1'b0);
      "trim_redirect_brake": test_trim_redirect(1'b1);
      "trim_rise_cmd_change": test_trim_rise_cmd_change();
      "trim_reset_move": test_trim_reset_move();
      "trim_first_access": test_trim_first_access();
      "trim_est_factor": test_trim_est_factor();
      "trim_random": test_trim_random();
      "trim_rise_leave": test_trim_rise_leave(1'b1);
      "trim_table_requested": test_trim_rise_leave(1'b0);
      "trim_adjacent_cap": test_trim_adjacent_cap();
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase
    $display("[%s] trim counters: rises %0d, falls %0d, backoffs %0d, clears %0d", name,
             alb_model_trim_count(TC_RISES), alb_model_trim_count(TC_FALLS),
             alb_model_trim_count(TC_BACKOFFS), alb_model_trim_count(TC_CLEARS));
  endtask
