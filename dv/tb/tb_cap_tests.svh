  // CAP CEILING PATTERN (CAP_CFG.MOD set, interface.rst "Ceiling pattern")
  //
  // Every cycle is compared against the model as in every tb_top test; the tasks below add
  // explicit checks of the pattern that do not depend on the model: the ceiling is the base plus
  // SPREAD[n][j], j steps by one at every stepped cap tick and by nothing else, a settled loop
  // repeats every ten ticks with a constant count and a constant boxcar, and the state holds
  // where the specification says it holds.
  //
  // The plant is deterministic: a fixed number of events per cycle (cap_load) and a constant
  // temperature, so that the power of each window depends on the settled P-state alone, and
  // POLICY_MIN = 15, so that the ceiling sets the command at every tick. With 64 events per cycle
  // and 800 (0x320) from the sensor the reset table gives P1us of about 2832, 3117, 3417, 3734
  // and 4067 mW at P2 to P6.

  import "DPI-C" function int alb_model_cap_state();
  import "DPI-C" function int alb_model_power_box();
  import "DPI-C" function int alb_model_cap_integrator();

  localparam int CAP_LOAD = 64;
  localparam logic [31:0] CAP_CFG_MOD_ON = 32'h0100_0141;  // reset value: EN, ESHIFT 4, MOD, BAND 0x100
  localparam logic [31:0] CAP_CFG_MOD_OFF = 32'h0100_0041;
  // KP = 0 leaves c on the integrator alone, so that a held integrator holds the count; the
  // reset gains (KP 0x200) are run as well and their count reported (see doc/verification.rst)
  localparam logic [31:0] CAP_GAIN_SETTLE = 32'h0060_0000;
  localparam logic [31:0] CAP_GAIN_RESET = 32'h0060_0200;
  int cap_power[7] = '{0, 0, 2832, 3117, 3417, 3734, 4067};

  // Background reads of the cap registers, for the tests of this file only
  logic cap_traffic = 1'b0;
  logic [11:0] cap_traffic_addr[] = '{ALB_CAP_STATE, ALB_POWER_BOX, ALB_CAP_CFG, ALB_LIVE,
                                      ALB_POWER_100US, ALB_CAP_GAIN};
  initial begin
    logic [31:0] data;
    forever begin
      @(negedge clk);
      if (cap_traffic && rst_n) begin
        apb_read(cap_traffic_addr[$urandom_range(cap_traffic_addr.size()-1)], data);
        repeat ($urandom_range(40)) @(negedge clk);
      end
    end
  end

  // Ceilings of the cap ticks as telemetry carries them
  int cap_tel_ceil[$];
  logic [39:0] cap_tel_ts = '1;
  always @(posedge clk) begin
    if (!rst_n) cap_tel_ceil.delete();
    else if (tel_valid && tel_ready && tel_data.cap_tick && tel_data.ts != cap_tel_ts) begin
      cap_tel_ceil.push_back(int'(tel_data.cap_ceil));
      cap_tel_ts = tel_data.ts;
    end
  end

  function automatic int cap_spread(int n, int j);
    return ((j + 1) * n) / 10 - (j * n) / 10;
  endfunction

  typedef struct {
    int base, n, j, band;
    int ceil;  // LIVE.CAP_CEIL
    int box;  // POWER_BOX
    logic [31:0] word;
  } cap_sample_t;

  function automatic string cap_text(cap_sample_t s);
    return $sformatf("base %0d n %0d j %0d band %0d ceiling %0d P100B %0d", s.base, s.n, s.j,
                     s.band, s.ceil, s.box);
  endfunction

  // Until the model has stepped the next decision boundary (every one is a cap tick at PERIOD 4)
  task automatic wait_next_tick();
    longint b0 = alb_model_last_boundary();
    while (alb_model_last_boundary() == b0) @(negedge clk);
  endtask

  // Cap state after this tick's write-back (B+16), read at B+offset
  task automatic cap_read(input int offset, output cap_sample_t s);
    logic [31:0] data;
    wait_offset(offset);
    apb_read(ALB_CAP_STATE, data);
    s.word = data;
    s.base = int'(data[3:0]);
    s.n    = int'(data[7:4]);
    s.j    = int'(data[11:8]);
    s.band = int'(data[12]);
    require(data[31:13] == '0, $sformatf("CAP_STATE reserved bits set: 0x%08h", data));
    require(s.n <= 10 && s.j <= 9, $sformatf("CAP_STATE out of range: 0x%08h", data));
    apb_read(ALB_LIVE, data);
    s.ceil = int'(data[23:20]);
    apb_read(ALB_POWER_BOX, data);
    require(data[31:20] == '0, $sformatf("POWER_BOX above 20 bits: 0x%08h", data));
    s.box = int'(data[19:0]);
  endtask

  // One sample per cap tick
  task automatic cap_sample(output cap_sample_t s);
    wait_next_tick();
    cap_read(24, s);
  endtask

  task automatic cap_budget(input int mw);
    @(negedge clk);
    budget <= power_t'(mw);
    budget_valid <= 1'b1;
    @(negedge clk);
    budget_valid <= 1'b0;
  endtask

  // Budget between the powers of P-states lo and lo + 1, at a random share of the step
  function automatic int cap_pick_budget(int lo);
    int step = cap_power[lo+1] - cap_power[lo];
    return cap_power[lo] + step * $urandom_range(80, 20) / 100;
  endfunction

  task automatic cap_setup(input int budget_mw, input logic [31:0] gain);
    max_cycles = 2_500_000;
    start_common(4);
    tel_ready_pct = 100;
    event_sum = CAP_LOAD;
    apb_write(ALB_POLICY_CFG, 32'h02F);  // POLICY_MIN 15: the ceiling sets the command
    apb_write(ALB_CAP_GAIN, gain);
    commit();
    cap_budget(budget_mw);
  endtask

  // Until the count has held for `need` ticks in a row
  task automatic cap_settle(input int max_ticks, input int need, output logic settled);
    cap_sample_t s;
    int prev_n = -1, same = 0;
    settled = 1'b0;
    for (int t = 0; t < max_ticks && !settled; t++) begin
      cap_sample(s);
      same = (s.n == prev_n) ? same + 1 : 1;
      prev_n = s.n;
      settled = same >= need;
    end
  endtask

  // The pattern rules over consecutive ticks, and, once settled, the period of ten
  task automatic cap_check_pattern(input int ticks, input logic settled_loop, output cap_sample_t last);
    cap_sample_t s[$];
    int uppers;
    int tel_first;
    for (int t = 0; t < ticks; t++) begin
      cap_sample(last);
      s.push_back(last);
    end
    for (int t = 0; t < ticks; t++) begin
      if (t > 0)
        require(s[t].j == (s[t-1].j + 1) % 10, $sformatf(
                "tick %0d: j %0d after %0d", t, s[t].j, s[t-1].j));
      require(s[t].ceil == ((s[t].base + cap_spread(s[t].n, (s[t].j + 9) % 10)) > 15 ? 15 :
                            s[t].base + cap_spread(s[t].n, (s[t].j + 9) % 10)),
              $sformatf("tick %0d: ceiling is not base + SPREAD[n][j]: %s", t, cap_text(s[t])));
      if (!settled_loop) continue;
      require(s[t].n == s[0].n && s[t].base == s[0].base, $sformatf(
              "settled loop: count or base moved at tick %0d: %s, first %s", t, cap_text(s[t]),
              cap_text(s[0])));
      require(s[t].box == s[0].box, $sformatf(
              "settled loop: boxcar moved at tick %0d: %0d, first %0d", t, s[t].box, s[0].box));
      if (t >= 10)
        require(s[t].ceil == s[t-10].ceil, $sformatf(
                "settled loop: ceiling %0d at tick %0d, %0d ten ticks earlier", s[t].ceil, t,
                s[t-10].ceil));
      if (t >= 9 && s[t].base < 15) begin
        uppers = 0;
        for (int u = t - 9; u <= t; u++) uppers += int'(s[u].ceil == s[u].base + 1);
        require(uppers == s[t].n, $sformatf(
                "settled loop: %0d upper ticks in the ten up to tick %0d, count %0d", uppers, t,
                s[t].n));
      end
    end
    // The same period on the telemetry records of the same ticks
    if (settled_loop && cap_tel_ceil.size() >= ticks) begin
      tel_first = cap_tel_ceil.size() - ticks;
      for (int t = 10; t < ticks; t++)
        require(cap_tel_ceil[tel_first+t] == cap_tel_ceil[tel_first+t-10], $sformatf(
                "settled loop: telemetry ceiling %0d at tick %0d, %0d ten ticks earlier",
                cap_tel_ceil[tel_first+t], t, cap_tel_ceil[tel_first+t-10]));
    end
    if (settled_loop)
      $display("[%s] settled pattern over %0d ticks: %s, error %0d mW of budget", test_name, ticks,
               cap_text(last), int'(budget) - last.box);
  endtask

  // A settled loop at a budget between the P-states of the pair, checked over 30 ticks
  task automatic cap_run_settled(input int lo, output cap_sample_t last);
    logic settled;
    cap_settle(120, 12, settled);
    require(settled, $sformatf("cap loop not settled on one count within 120 ticks (budget %0d)",
                               budget));
    cap_check_pattern(30, settled, last);
  endtask

  // j after `ticks` ticks in which the cap must hold its state
  task automatic cap_expect_held(input int ticks, input cap_sample_t held, input string why);
    cap_sample_t s;
    for (int t = 0; t < ticks; t++) begin
      cap_sample(s);
      require(s.j == held.j && s.n == held.n && s.base == held.base, $sformatf(
              "%s: cap state moved from %s to %s", why, cap_text(held), cap_text(s)));
    end
  endtask

  // TESTS
  // Budget between two P-states: the loop settles on one count, the pattern repeats every ten
  // ticks with CAP_STATE.n constant and the boxcar constant. Then the reset gains at the same
  // budget, whose count is reported.
  task automatic test_cap_pattern();
    cap_sample_t last, s;
    int lo = 2 + $urandom_range(2);
    int counts[11];
    int moves = 0, prev_n = -1;
    cap_setup(cap_pick_budget(lo), CAP_GAIN_SETTLE);
    cap_traffic = 1'b1;
    phase = $sformatf("settle between P%0d and P%0d, budget %0d", lo, lo + 1, budget);
    cap_run_settled(lo, last);
    require(last.base == lo, $sformatf("settled on base %0d, expected P%0d", last.base, lo));
    require(last.band == 1, "settled loop without the band holding the integrator");
    phase = "reset gains at the same budget";
    apb_write(ALB_CAP_GAIN, CAP_GAIN_RESET);
    commit();
    for (int t = 0; t < 60; t++) begin
      cap_sample(s);
      counts[s.n]++;
      if (prev_n >= 0 && s.n != prev_n) moves++;
      prev_n = s.n;
    end
    $display("[%s] reset gains at budget %0d: count moved %0d times in 60 ticks, counts %p",
             test_name, budget, moves, counts);
    cap_traffic = 1'b0;
  endtask

  // MOD cleared: the released law; n and j hold while it runs and the pattern resumes from them
  task automatic test_cap_mod_off();
    cap_sample_t held, s;
    logic settled;
    cap_setup(cap_pick_budget(3), CAP_GAIN_SETTLE);
    cap_traffic = 1'b1;
    cap_settle(120, 12, settled);
    phase = "MOD cleared at a commit";
    apb_write(ALB_CAP_CFG, CAP_CFG_MOD_OFF);
    cap_sample(held);
    commit();
    for (int t = 0; t < 40; t++) begin
      cap_sample(s);
      require(s.n == held.n && s.j == held.j, $sformatf(
              "MOD clear moved n or j: %s, held %s", cap_text(s), cap_text(held)));
      require(s.band == 0 || t == 0, $sformatf("MOD clear with the band flag set: %s",
                                               cap_text(s)));
    end
    phase = "released law with the reset gains";
    apb_write(ALB_CAP_GAIN, CAP_GAIN_RESET);
    commit();
    repeat (30) cap_sample(s);
    phase = "MOD set again";
    apb_write(ALB_CAP_GAIN, CAP_GAIN_SETTLE);
    apb_write(ALB_CAP_CFG, CAP_CFG_MOD_ON);
    commit();
    // The first ticks after the commit step on from the held position
    for (int t = 0; t < 20; t++) begin
      cap_sample(s);
      if (s.j != held.j) break;
    end
    require(s.j == (held.j + 1) % 10, $sformatf(
            "pattern did not resume at j %0d: %s", (held.j + 1) % 10, cap_text(s)));
    cap_check_pattern(20, 1'b0, s);
    cap_traffic = 1'b0;
  endtask

  // EN cleared and set in mid-pattern: j, n, base and the integrator hold, then the pattern
  // resumes where it stopped
  task automatic test_cap_en_toggle();
    cap_sample_t held, s;
    logic settled;
    int integ;
    cap_setup(cap_pick_budget(2), CAP_GAIN_SETTLE);
    cap_traffic = 1'b1;
    cap_settle(120, 12, settled);
    for (int rep = 0; rep < 3; rep++) begin
      phase = $sformatf("EN cleared %0d", rep);
      repeat ($urandom_range(1, 7)) cap_sample(s);
      apb_write(ALB_CAP_CFG, CAP_CFG_MOD_ON & ~32'h1);
      commit();
      wait_next_tick();
      wait_offset(24);
      cap_read(24, held);
      require(held.ceil == 15, $sformatf("ceiling %0d with EN clear", held.ceil));
      integ = alb_model_cap_integrator();
      cap_expect_held(5 + rep * 4, held, "EN clear");
      require(alb_model_cap_integrator() == integ, "model integrator moved with EN clear");
      phase = $sformatf("EN set again %0d", rep);
      apb_write(ALB_CAP_CFG, CAP_CFG_MOD_ON);
      commit();
      wait_next_tick();
      cap_read(24, s);
      require(s.j == (held.j + 1) % 10, $sformatf(
              "pattern did not resume after EN: %s, held %s", cap_text(s), cap_text(held)));
      cap_check_pattern(12, 1'b0, s);
    end
    cap_traffic = 1'b0;
  endtask

  // Restarting sync in B+1..B+15 of a cap tick: the tick is abandoned and the cap state stays;
  // the tick at the sync steps with the next position. A sync at B+16 or later is not abandoning.
  task automatic test_cap_resync_pattern();
    cap_sample_t held, s;
    logic settled;
    int offsets[8] = '{1, 15, 8, 16, 2, 14, 500, 3999};
    longint b;
    cap_setup(cap_pick_budget(3), CAP_GAIN_SETTLE);
    cap_settle(120, 12, settled);
    for (int rep = 0; rep < 8; rep++) begin
      int off;
      off = offsets[rep];
      phase = $sformatf("restarting sync at B+%0d", off);
      cap_sample(held);
      wait_next_tick();
      b = alb_model_last_boundary();
      wait_model_cycle(b + off);
      gsync = 1'b1;
      @(negedge clk);
      gsync = 1'b0;
      wait_offset(24);
      cap_read(24, s);
      if (off <= 15)
        require(s.j == (held.j + 1) % 10, $sformatf(
                "sync at B+%0d: the sync's tick did not step from the position before B: %s, before %s",
                off, cap_text(s), cap_text(held)));
      else
        require(s.j == (held.j + 2) % 10, $sformatf(
                "sync at B+%0d: expected two steps: %s, before %s", off, cap_text(s),
                cap_text(held)));
      cap_check_pattern(10, 1'b0, s);
    end
    // The pattern settles again with the ticks on the new grid
    cap_check_pattern(12, 1'b0, s);
  endtask

  // Budget commit at the tick with j = 9: the count comes from the new budget and sets the last
  // position, and the next tick starts again at j = 0
  task automatic test_cap_budget_j9();
    cap_sample_t s;
    logic settled;
    int lo = 2 + $urandom_range(1);
    cap_setup(cap_pick_budget(lo), CAP_GAIN_SETTLE);
    cap_traffic = 1'b1;
    cap_settle(120, 12, settled);
    for (int rep = 0; rep < 4; rep++) begin
      phase = $sformatf("budget commit at j = 9, %0d", rep);
      do cap_sample(s); while (s.j != 9);
      // pending before the next boundary, so committed at the tick with j = 9
      wait_offset(900 + 20 * rep);
      cap_budget(rep % 2 ? cap_power[lo] + 20 : cap_power[lo+1] - 20);
      wait_next_tick();
      cap_read(24, s);
      require(s.j == 0, $sformatf("j after the tick with j = 9: %s", cap_text(s)));
      cap_check_pattern(15, 1'b0, s);
    end
    phase = "budget back between the pair";
    cap_budget(cap_pick_budget(lo));
    cap_run_settled(lo, s);
    cap_traffic = 1'b0;
  endtask

  // A budget step or a load step that changes the base in mid-pattern: the new base and count
  // apply at the position reached, the pattern does not restart
  task automatic test_cap_base_change();
    cap_sample_t held, s;
    logic settled;
    cap_setup(cap_pick_budget(2), CAP_GAIN_RESET);
    cap_traffic = 1'b1;
    cap_settle(120, 10, settled);
    for (int rep = 0; rep < 6; rep++) begin
      phase = $sformatf("base change %0d", rep);
      cap_sample(held);
      repeat ($urandom_range(4)) cap_sample(held);
      case (rep % 3)
        0: cap_budget(cap_pick_budget((held.base >= 4 || held.base < 2) ? 2 : held.base + 1));
        1: event_sum = CAP_LOAD + 32 - 48 * $urandom_range(1);  // load step
        default: cap_budget(cap_pick_budget(2 + $urandom_range(2)));
      endcase
      // Until the base moves, every tick steps j by one from where it was
      for (int t = 0; t < 40; t++) begin
        cap_sample(s);
        require(s.j == (held.j + 1) % 10, $sformatf(
                "j did not step by one across a change: %s after %s", cap_text(s),
                cap_text(held)));
        if (s.base != held.base) begin
          $display("[%s] base %0d to %0d at j %0d (n %0d)", test_name, held.base, s.base, s.j,
                   s.n);
          break;
        end
        held = s;
      end
      cap_check_pattern(10, 1'b0, s);
      event_sum = CAP_LOAD;
    end
    cap_traffic = 1'b0;
  endtask

  // CAP_CFG commit at a cap tick changing MOD, BAND and the gains: the tick of B uses them
  task automatic test_cap_cfg_commit();
    cap_sample_t held, s;
    logic settled;
    logic [31:0] cfgs[6] = '{
        32'h01FF_0141,  // widest band: the band holds at the tick of the commit
        32'h0000_0141,  // no band
        32'h0100_0041,  // MOD cleared: j and n do not step at the tick of the commit
        32'h0080_0131,  // MOD set again, ESHIFT 3, BAND 0x80
        32'h0100_0141,  // reset value
        32'h0010_0151  // ESHIFT 5, BAND 0x10
    };
    logic [31:0] gains[6] = '{
        32'h0060_0000,
        32'h0120_0100,
        32'h0060_0200,
        32'h0030_0040,
        32'h0060_0200,
        32'h0200_0000
    };
    cap_setup(cap_pick_budget(3), CAP_GAIN_SETTLE);
    cap_traffic = 1'b1;
    cap_settle(120, 12, settled);
    for (int rep = 0; rep < 6; rep++) begin
      phase = $sformatf("CAP_CFG 0x%08h CAP_GAIN 0x%08h committed at a cap tick", cfgs[rep],
                        gains[rep]);
      cap_sample(held);
      apb_write(ALB_CAP_CFG, cfgs[rep]);
      apb_write(ALB_CAP_GAIN, gains[rep]);
      commit();
      wait_next_tick();
      cap_read(24, s);
      if (cfgs[rep][8])
        require(s.j == (held.j + 1) % 10, $sformatf(
                "MOD set at the commit tick, j did not step: %s after %s", cap_text(s),
                cap_text(held)));
      else
        require(s.j == held.j && s.n == held.n && s.band == 0, $sformatf(
                "MOD cleared at the commit tick, j, n or the band flag moved: %s after %s",
                cap_text(s), cap_text(held)));
      if (rep == 0)
        require(s.band == 1, $sformatf("BAND 0x1FF at the commit tick did not hold: %s",
                                       cap_text(s)));
      repeat (12) cap_sample(s);
    end
    cap_traffic = 1'b0;
  endtask

  // Reset in mid-pattern, with a CAP_STATE or POWER_BOX read whose setup phase is the first
  // cycle after reset; the pattern starts again at j = 0 and the boxcar at 0
  task automatic test_cap_reset_pattern();
    cap_sample_t s;
    logic settled;
    logic [31:0] data;
    bit one_cycle = $test$plusargs("RESET1");  // resets of one cycle, else of two to four
    cap_setup(cap_pick_budget(2), CAP_GAIN_SETTLE);
    for (int rep = 0; rep < 3; rep++) begin
      phase = $sformatf("pattern before reset %0d", rep);
      cap_settle(40, 10, settled);
      repeat ($urandom_range(1, 9)) cap_sample(s);
      wait_cycles($urandom_range(3990));
      phase = $sformatf("reset in mid-pattern %0d", rep);
      reset_with_access(one_cycle ? 1 : $urandom_range(2, 4), rep % 2 ? ALB_POWER_BOX : ALB_CAP_STATE);
      apb_read(ALB_CAP_STATE, data);
      require(data == 32'h00F, $sformatf("CAP_STATE 0x%08h after reset", data));
      apb_read(ALB_POWER_BOX, data);
      require(data == 0, $sformatf("POWER_BOX %0d after reset", data));
      apb_read(ALB_CAP_CFG, data);
      require(data == CAP_CFG_MOD_ON, $sformatf("CAP_CFG 0x%08h after reset", data));
      wait_cycles(30);
      pulse_sync();
      cap_read(24, s);
      // reset set j and n to 0, and the tick at S0 stepped once
      require(s.j == 1, $sformatf("first tick after reset and sync: %s", cap_text(s)));
      wait_boot();
      apb_write(ALB_POLICY_CFG, 32'h02F);
      apb_write(ALB_CAP_GAIN, CAP_GAIN_SETTLE);
      commit();
      cap_budget(cap_pick_budget(2 + rep % 3));
    end
    phase = "settled after the last reset";
    cap_run_settled(2, s);
  endtask

  // APB reads of CAP_STATE and POWER_BOX around the cycles their values change: CAP_STATE from
  // B+16 of a cap tick, POWER_BOX from S0+400(k+1)+72 of a block ending with window k

  task automatic test_cap_regs();
    cap_sample_t s;
    logic settled;
    logic [31:0] data, prev;
    longint b, s0, k, t_box;
    int changes = 0;
    cap_setup(cap_pick_budget(3), CAP_GAIN_RESET);
    // Two reads of one master are at least three cycles apart, so the last cycle of the old
    // value and the first of the new one are read on alternate ticks
    for (int rep = 0; rep < 12; rep++) begin
      phase = $sformatf("CAP_STATE around B+16, %0d", rep);
      wait_next_tick();
      b = alb_model_last_boundary();
      apb_read_in(ALB_CAP_STATE, prev, b + (rep % 2 ? 12 : 15));
      apb_read_in(ALB_CAP_STATE, data, b + (rep % 2 ? 16 : 19));
      require(data[11:8] == (prev[11:8] + 1) % 10, $sformatf(
              "CAP_STATE 0x%03h at B+%0d, 0x%03h at B+%0d", prev, rep % 2 ? 12 : 15, data,
              rep % 2 ? 16 : 19));
      if (data[11:8] != prev[11:8]) changes++;
      phase = $sformatf("POWER_BOX around its result cycle, %0d", rep);
      s0 = alb_model_s0();
      k = (alb_model_cycle() - s0) / 400;
      k = k + ((8 - k % 10) + 10) % 10;  // window that ends the next block
      t_box = s0 + 400 * (k + 1) + 72;
      apb_read_in(ALB_POWER_BOX, prev, t_box - (rep % 2 ? 4 : 1));
      apb_read_in(ALB_POWER_BOX, data, t_box + (rep % 2 ? 0 : 3));
    end
    require(changes == 12, $sformatf("CAP_STATE.j changed across B+16 in only %0d of 12 ticks",
                                     changes));
    phase = "reads in the first cycle after reset";
    wait_cycles($urandom_range(2000));
    reset_with_access(2, ALB_CAP_STATE);
    wait_cycles(5);
    reset_with_access(3, ALB_POWER_BOX);
    wait_cycles(5);
    reset_with_access(1, ALB_CAP_CFG);
    wait_cycles(30);
    pulse_sync();
    wait_boot();
    cap_traffic = 1'b1;
    apb_write(ALB_POLICY_CFG, 32'h02F);
    commit();
    cap_budget(cap_pick_budget(2));
    repeat (30) cap_sample(s);
    cap_traffic = 1'b0;
  endtask
