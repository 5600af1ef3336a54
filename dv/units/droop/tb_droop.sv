module tb_droop;
  import alb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int DEFAULT_CYCLES = 40000;
  localparam int MAX_LATENCY = 8;  // a crossing left unanswered this long is an error
  localparam int HOLD_MAX = 65535;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  margin_codes_t code;
  droop_cfg_t cfg;
  logic vtrans;
  logic stretch;
  logic throttle;
  droop_level_t level;
  evt_t evt;
  logic sts_droop;

  always #HALF_PERIOD clk = ~clk;

  alb_droop u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_margin_code(code),
      .i_cfg        (cfg),
      .i_vtrans     (vtrans),
      .o_stretch    (stretch),
      .o_throttle   (throttle),
      .o_level      (level),
      .o_evt        (evt),
      .o_sts_droop  (sts_droop)
  );

  // REFERENCE MODEL
  // Written from the droop responder section of the specification. step()
  // takes the inputs presented in one cycle and returns what the outputs
  // must show in the next.
  class droop_model;
    int level;  // L of the current cycle
    int hold_count;
    int prev_margin[N_MARGIN];
    bit prev_valid;
    int last_raw;  // raw level of the code compared in the latest step, -1 if none

    // stimulus coverage
    int guard_only_rises;  // a rise that the normal set would not have made
    int release_at_edge;  // a counted code with a margin exactly at threshold plus HYST
    int blocked_at_edge;  // a code that stops the count with a margin one below it
    int hold_broken;  // a count cleared before it reached HOLD
    int steps_hold_zero;
    int steps_hold_long;  // HOLD of 2 or more
    int steps_guard;
    int wide_release;  // a margin that would pass threshold plus HYST cut to 6 bits

    function void reset();
      level = 0;
      hold_count = 0;
      prev_valid = 0;
      last_raw = -1;
    endfunction

    static function int threshold(droop_cfg_t c, bit guard, int s, int l);
      return guard ? int'(c.gth[s][l-1]) : int'(c.th[s][l-1]);
    endfunction

    static function int raw_level(droop_cfg_t c, bit guard, int margin[N_MARGIN]);
      int raw = 0;
      for (int s = 0; s < N_MARGIN; s++) begin
        int sensor = 0;
        if (margin[s] < threshold(c, guard, s, 3)) sensor = 3;
        else if (margin[s] < threshold(c, guard, s, 2)) sensor = 2;
        else if (margin[s] < threshold(c, guard, s, 1)) sensor = 1;
        if (sensor > raw) raw = sensor;
      end
      return raw;
    endfunction

    function void step(input bit rst_n, input int margin[N_MARGIN], input bit guard,
                       input droop_cfg_t c, output bit exp_stretch, output bit exp_throttle,
                       output int exp_level, output bit exp_evt, output bit exp_sts);
      int new_level = level;
      int new_hold = 0;
      last_raw = -1;
      if (!rst_n) begin
        reset();
        exp_stretch = 0;
        exp_throttle = 0;
        exp_level = 0;
        exp_evt = 0;
        exp_sts = 0;
        return;
      end
      if (prev_valid) begin
        int raw = raw_level(c, guard, prev_margin);
        last_raw = raw;
        if (raw > level) begin
          new_level = raw;
          if (guard && raw_level(c, 1'b0, prev_margin) <= level) guard_only_rises++;
        end else if (level > 0) begin
          bit clear = 1;
          bit at_edge = 0;
          bit below_edge = 0;
          for (int s = 0; s < N_MARGIN; s++) begin
            int release_margin = threshold(c, guard, s, level) + int'(c.hyst);
            if (prev_margin[s] < release_margin) clear = 0;
            if (prev_margin[s] == release_margin) at_edge = 1;
            if (prev_margin[s] == release_margin - 1) below_edge = 1;
            if (release_margin > 63 && prev_margin[s] >= release_margin - 64) wide_release++;
          end
          if (clear) begin
            int limit = (c.hold == 0) ? 1 : int'(c.hold);
            if (at_edge) release_at_edge++;
            if (hold_count + 1 >= limit) begin
              new_level = level - 1;
              if (c.hold == 0) steps_hold_zero++;
              if (c.hold >= 2) steps_hold_long++;
              if (guard) steps_guard++;
            end else begin
              new_hold = hold_count + 1;
            end
          end else begin
            if (below_edge) blocked_at_edge++;
            if (hold_count > 0) hold_broken++;
          end
        end
      end
      exp_stretch = new_level >= 1;
      exp_throttle = level >= 2;
      exp_level = new_level;
      exp_evt = new_level != level;
      exp_sts = level == 0 && new_level > 0;
      level = new_level;
      hold_count = new_hold;
      prev_margin = margin;
      prev_valid = 1;
    endfunction
  endclass

  // STIMULUS HELPERS
  typedef enum int {
    MODE_QUIET,
    MODE_NEAR,
    MODE_RELEASE,
    MODE_BLIP,
    MODE_NOISE
  } traffic_e;

  function automatic logic [MARGIN_CODE_W-1:0] thermometer(int ones);
    logic [MARGIN_CODE_W-1:0] value = '0;
    for (int i = 0; i < MARGIN_CODE_W; i++) value[i] = i < ones;
    return value;
  endfunction

  // Bubbles swap a one below the edge with a zero above it, which keeps the
  // count, or flip a single bit near the edge, which moves it by one.
  function automatic logic [MARGIN_CODE_W-1:0] bubbled(int ones);
    logic [MARGIN_CODE_W-1:0] value;
    int swaps;
    int low;
    int high;
    if (ones < 0) ones = 0;
    if (ones > MARGIN_CODE_W) ones = MARGIN_CODE_W;
    value = thermometer(ones);
    swaps = $urandom_range(3);
    for (int n = 0; n < swaps; n++) begin
      if (ones > 0 && ones < MARGIN_CODE_W) begin
        low = ones - 1 - int'($urandom_range(ones > 4 ? 3 : ones - 1));
        high = ones + int'($urandom_range(MARGIN_CODE_W - ones > 4 ? 3 : MARGIN_CODE_W - ones - 1));
        if (value[low] && !value[high]) begin
          value[low]  = 1'b0;
          value[high] = 1'b1;
        end
      end
    end
    if ($urandom_range(7) == 0) begin
      low = ones - 2 + int'($urandom_range(3));
      if (low >= 0 && low < MARGIN_CODE_W) value[low] = ~value[low];
    end
    return value;
  endfunction

  function automatic droop_cfg_t random_cfg();
    droop_cfg_t c;
    int t3;
    int t2;
    int t1;
    for (int s = 0; s < N_MARGIN; s++) begin
      if ($urandom_range(9) == 0) begin
        for (int l = 0; l < N_DROOP_LEVEL; l++) begin
          c.th[s][l]  = margin_t'($urandom_range(63));
          c.gth[s][l] = margin_t'($urandom_range(63));
        end
      end else begin
        t3 = 3 + $urandom_range(10);
        t2 = t3 + 1 + $urandom_range(5);
        t1 = t2 + 1 + $urandom_range(5);
        c.th[s][0] = margin_t'(t1);
        c.th[s][1] = margin_t'(t2);
        c.th[s][2] = margin_t'(t3);
        for (int l = 0; l < N_DROOP_LEVEL; l++) begin
          c.gth[s][l] = margin_t'(int'(c.th[s][l]) + $urandom_range(4));
        end
      end
    end
    c.hyst = margin_t'(($urandom_range(7) == 0) ? $urandom_range(63) : $urandom_range(6));
    case ($urandom_range(
        5
    ))
      0: c.hold = '0;
      1: c.hold = 16'd1;
      2: c.hold = 16'(2 + $urandom_range(3));
      3: c.hold = 16'(8 + $urandom_range(24));
      4: c.hold = 16'd64;
      default: c.hold = 16'($urandom_range(12));
    endcase
    return c;
  endfunction

  function automatic droop_cfg_t reset_cfg();
    droop_cfg_t c;
    for (int s = 0; s < N_MARGIN; s++) begin
      c.th[s]  = {6'd12, 6'd16, 6'd20};
      c.gth[s] = {6'd14, 6'd18, 6'd22};
    end
    c.hyst = 6'd2;
    c.hold = 16'd64;
    return c;
  endfunction

  // Margin for one sensor: near a threshold of either set, around the
  // release point of the current level, or clear of every threshold.
  function automatic int pick_margin(traffic_e mode, droop_cfg_t c, int s, int current);
    int l = 1 + $urandom_range(2);
    bit guard = 1'($urandom_range(1));
    int thr = droop_model::threshold(c, guard, s, l);
    int top = droop_model::threshold(c, guard, s, 1) + int'(c.hyst) + 2;
    case (mode)
      MODE_QUIET: return top + $urandom_range(4);
      MODE_NEAR: return thr - 2 + int'($urandom_range(4));
      MODE_RELEASE: begin
        if (current == 0 || $urandom_range(15) == 0) return thr - 1 + int'($urandom_range(2));
        thr = droop_model::threshold(c, guard, s, current) + int'(c.hyst);
        return thr - 1 + int'($urandom_range(3));
      end
      MODE_BLIP: begin
        if ($urandom_range(40) == 0) return thr - 1 - int'($urandom_range(1));
        return top + $urandom_range(2);
      end
      default: return $urandom_range(MARGIN_CODE_W);
    endcase
  endfunction

  // CHECKING AND COVERAGE
  droop_model model = new();
  int errors = 0;
  int cycle = 0;
  int checks = 0;
  int stretch_crossings = 0;
  int throttle_crossings = 0;
  int stretch_latency[MAX_LATENCY+1];
  int throttle_latency[MAX_LATENCY+1];
  int pending_stretch[$];
  int pending_throttle[$];
  int edge_hits[N_MARGIN][N_DROOP_LEVEL][2][2];  // sensor, level, guard, below or at
  int transitions[4][4];
  int guard_cycles = 0;
  int resets = 0;
  int cancelled = 0;

  bit exp_stretch = 0;
  bit exp_throttle = 0;
  int exp_level = 0;
  bit exp_evt = 0;
  bit exp_sts = 0;

  task automatic check_outputs();
    checks++;
    if ($isunknown({stretch, throttle, level, evt.valid, sts_droop})) begin
      $error("cycle %0d: unknown output", cycle);
      errors++;
      return;
    end
    if (stretch !== exp_stretch || throttle !== exp_throttle || int'(level) != exp_level ||
        evt.valid !== exp_evt || sts_droop !== exp_sts) begin
      $error("cycle %0d: stretch %0b/%0b throttle %0b/%0b level %0d/%0d evt %0b/%0b sts %0b/%0b",
             cycle, stretch, exp_stretch, throttle, exp_throttle, level, exp_level, evt.valid,
             exp_evt, sts_droop, exp_sts);
      errors++;
    end
    if (evt.valid && (evt.code != EVT_DROOP || int'(evt.data) != exp_level)) begin
      $error("cycle %0d: DROOP event code %0h data %0d, expected level %0d", cycle, evt.code,
             evt.data, exp_level);
      errors++;
    end
  endtask

  // Latency of fresh crossings, taken from the DUT outputs alone
  task automatic measure_latency();
    int keep[$];
    keep = {};
    foreach (pending_stretch[i]) begin
      int latency = cycle - pending_stretch[i];
      if (stretch) stretch_latency[latency>MAX_LATENCY?MAX_LATENCY : latency]++;
      else if (latency >= MAX_LATENCY) begin
        $error("cycle %0d: no stretch for the crossing of cycle %0d", cycle, pending_stretch[i]);
        errors++;
      end else keep.push_back(pending_stretch[i]);
    end
    pending_stretch = keep;
    keep = {};
    foreach (pending_throttle[i]) begin
      int latency = cycle - pending_throttle[i];
      if (throttle) throttle_latency[latency>MAX_LATENCY?MAX_LATENCY : latency]++;
      else if (latency >= MAX_LATENCY) begin
        $error("cycle %0d: no throttle for the crossing of cycle %0d", cycle, pending_throttle[i]);
        errors++;
      end else keep.push_back(pending_throttle[i]);
    end
    pending_throttle = keep;
  endtask

  task automatic cover_edges(int margin[N_MARGIN], bit guard);
    for (int s = 0; s < N_MARGIN; s++) begin
      for (int l = 1; l <= N_DROOP_LEVEL; l++) begin
        int thr = droop_model::threshold(cfg, guard, s, l);
        if (margin[s] == thr - 1) edge_hits[s][l-1][guard][0]++;
        if (margin[s] == thr) edge_hits[s][l-1][guard][1]++;
      end
    end
  endtask

  // One cycle: check the outputs of this cycle, then present this cycle's
  // inputs and advance the model.
  int prev_margin[N_MARGIN];
  bit prev_valid = 0;
  int level_before;

  task automatic cycle_step(bit next_rst_n, margin_codes_t next_code, bit next_vtrans,
                            droop_cfg_t next_cfg);
    int margin[N_MARGIN];
    @(negedge clk);
    check_outputs();
    measure_latency();

    rst_n  = next_rst_n;
    code   = next_code;
    vtrans = next_vtrans;
    cfg    = next_cfg;
    for (int s = 0; s < N_MARGIN; s++) margin[s] = $countones(code[s]);
    // A reset cancels responses still in flight
    if (!rst_n) begin
      resets++;
      cancelled += pending_stretch.size() + pending_throttle.size();
      stretch_crossings -= pending_stretch.size();
      throttle_crossings -= pending_throttle.size();
      pending_stretch.delete();
      pending_throttle.delete();
    end

    // The code compared now is the one presented last cycle
    if (rst_n && prev_valid) cover_edges(prev_margin, vtrans);
    if (rst_n && prev_valid && vtrans) guard_cycles++;

    level_before = model.level;
    model.step(rst_n, margin, vtrans, cfg, exp_stretch, exp_throttle, exp_level, exp_evt, exp_sts);
    if (model.last_raw >= 1 && level_before == 0) begin
      pending_stretch.push_back(cycle - 1);
      stretch_crossings++;
    end
    if (model.last_raw >= 2 && level_before < 2) begin
      pending_throttle.push_back(cycle - 1);
      throttle_crossings++;
    end
    if (exp_level != level_before) transitions[level_before][exp_level]++;

    prev_margin = margin;
    prev_valid  = rst_n;
    cycle++;
  endtask

  function automatic margin_codes_t quiet_codes();
    margin_codes_t value;
    for (int s = 0; s < N_MARGIN; s++) value[s] = '1;
    return value;
  endfunction

  // TEST SEQUENCE
  int total_cycles;
  droop_cfg_t run_cfg;
  traffic_e mode;
  int mode_left;
  int cfg_left;
  int reset_left;
  int vtrans_rate;
  bit run_vtrans;
  margin_codes_t run_code;

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = DEFAULT_CYCLES;
    rst_n  = 1'b0;
    code   = '0;
    vtrans = 1'b0;
    cfg    = reset_cfg();
    model.reset();
    foreach (stretch_latency[i]) begin
      stretch_latency[i]  = 0;
      throttle_latency[i] = 0;
    end

    // Reset, then a level-3 crossing in the first cycle after reset
    repeat (3) cycle_step(1'b0, quiet_codes(), 1'b0, reset_cfg());
    run_code = quiet_codes();
    run_code[2] = thermometer(5);
    cycle_step(1'b1, run_code, 1'b0, reset_cfg());
    repeat (4) cycle_step(1'b1, quiet_codes(), 1'b0, reset_cfg());

    // Release from level 3 with a short hold, one step per hold count
    run_cfg = reset_cfg();
    run_cfg.hold = 16'd3;
    repeat (20) cycle_step(1'b1, quiet_codes(), 1'b0, run_cfg);

    // Release from level 2 with HOLD 0, which counts as 1
    run_cfg.hold = '0;
    run_code = quiet_codes();
    run_code[0] = thermometer(14);
    cycle_step(1'b1, run_code, 1'b0, run_cfg);
    repeat (8) cycle_step(1'b1, quiet_codes(), 1'b0, run_cfg);
    run_cfg.hold = 16'd3;

    // Guard set alone: margin 21 is clear of TH1 and inside GTH1
    run_code = quiet_codes();
    run_code[1] = thermometer(21);
    repeat (3) cycle_step(1'b1, run_code, 1'b1, run_cfg);
    repeat (3) cycle_step(1'b1, run_code, 1'b0, run_cfg);
    repeat (12) cycle_step(1'b1, quiet_codes(), 1'b0, run_cfg);

    // Random traffic
    run_cfg = random_cfg();
    mode = MODE_NEAR;
    mode_left = 0;
    cfg_left = 2000;
    reset_left = 3000 + $urandom_range(4000);
    vtrans_rate = 0;
    run_vtrans = 1'b0;
    while (cycle < total_cycles) begin
      if (mode_left == 0) begin
        mode = traffic_e'($urandom_range(MODE_NOISE));
        mode_left = 20 + $urandom_range(400);
        vtrans_rate = $urandom_range(3);
      end
      mode_left--;
      if (cfg_left == 0) begin
        run_cfg  = random_cfg();
        cfg_left = 500 + $urandom_range(4000);
      end
      cfg_left--;

      // Reset in mid-traffic, one to three cycles long
      if (reset_left == 0) begin
        automatic int length = 1 + $urandom_range(2);
        for (int i = 0; i < length; i++) begin
          for (int s = 0; s < N_MARGIN; s++) begin
            run_code[s] = bubbled(pick_margin(MODE_NEAR, run_cfg, s, 0));
          end
          cycle_step(1'b0, run_code, 1'($urandom_range(1)), run_cfg);
        end
        reset_left = 3000 + $urandom_range(6000);
      end
      reset_left--;

      // Guard set: long stretches, occasional per-cycle toggling
      case (vtrans_rate)
        0: run_vtrans = 1'b0;
        1: if ($urandom_range(200) == 0) run_vtrans = ~run_vtrans;
        2: if ($urandom_range(20) == 0) run_vtrans = ~run_vtrans;
        default: run_vtrans = 1'($urandom_range(1));
      endcase

      for (int s = 0; s < N_MARGIN; s++) begin
        run_code[s] = bubbled(pick_margin(mode, run_cfg, s, model.level));
      end
      if (mode == MODE_NOISE && $urandom_range(3) == 0) run_code[$urandom_range(3)] = $urandom;
      cycle_step(1'b1, run_code, run_vtrans, run_cfg);
    end
    repeat (MAX_LATENCY + 2) cycle_step(1'b1, quiet_codes(), 1'b0, run_cfg);

    // Largest HOLD: one code short of the count is broken, then the full count
    run_cfg = reset_cfg();
    run_cfg.hold = 16'(HOLD_MAX);
    repeat (2) cycle_step(1'b0, quiet_codes(), 1'b0, run_cfg);
    cycle_step(1'b1, quiet_codes(), 1'b0, run_cfg);
    run_code = quiet_codes();
    run_code[3] = thermometer(18);
    cycle_step(1'b1, run_code, 1'b0, run_cfg);
    repeat (HOLD_MAX - 1) cycle_step(1'b1, quiet_codes(), 1'b0, run_cfg);
    cycle_step(1'b1, run_code, 1'b0, run_cfg);
    if (model.level != 1) begin
      $error("level %0d before the hold of %0d codes ended", model.level, HOLD_MAX);
      errors++;
    end
    repeat (HOLD_MAX + 4) cycle_step(1'b1, quiet_codes(), 1'b0, run_cfg);
    if (model.level != 0) begin
      $error("no release after a hold of %0d codes", HOLD_MAX);
      errors++;
    end

    // RESULTS
    $display("cycles %0d, checks %0d, resets %0d, guard-set compares %0d", cycle, checks, resets,
             guard_cycles);
    $display("stretch crossings %0d, throttle crossings %0d, cancelled by reset %0d",
             stretch_crossings, throttle_crossings, cancelled);
    for (int i = 0; i <= MAX_LATENCY; i++) begin
      if (stretch_latency[i] != 0 || throttle_latency[i] != 0)
        $display(
            "  latency %0d: stretch %0d, throttle %0d", i, stretch_latency[i], throttle_latency[i]
        );
    end
    if (stretch_latency[2] != stretch_crossings || throttle_latency[3] != throttle_crossings) begin
      $error("crossing latency: %0d of %0d stretches at 2 cycles, %0d of %0d throttles at 3",
             stretch_latency[2], stretch_crossings, throttle_latency[3], throttle_crossings);
      errors++;
    end
    for (int from = 0; from < 4; from ++) begin
      for (int to = 0; to < 4; to++) begin
        if (from != to) begin
          $display("  level %0d -> %0d: %0d", from, to, transitions[from][to]);
          if (to > from || to == from - 1) begin
            if (transitions[from][to] == 0) begin
              $error("level change %0d -> %0d never seen", from, to);
              errors++;
            end
          end else if (transitions[from][to] != 0 && to != 0) begin
            $error("release %0d -> %0d skipped a level", from, to);
            errors++;
          end
        end
      end
    end
    $display("guard-only rises %0d, step-downs with HOLD 0 %0d, HOLD 2 or more %0d, guard set %0d",
             model.guard_only_rises, model.steps_hold_zero, model.steps_hold_long,
             model.steps_guard);
    $display("release codes at the edge %0d, blocked one below %0d, hold counts broken %0d",
             model.release_at_edge, model.blocked_at_edge, model.hold_broken);
    $display("margins that pass threshold plus HYST only if cut to 6 bits: %0d",
             model.wide_release);
    if (model.guard_only_rises == 0 || model.steps_hold_zero == 0 || model.steps_hold_long == 0 ||
        model.steps_guard == 0 || model.release_at_edge == 0 || model.blocked_at_edge == 0 ||
        model.hold_broken == 0 || model.wide_release == 0) begin
      $error("a guard, hysteresis or hold case was not reached");
      errors++;
    end
    for (int s = 0; s < N_MARGIN; s++) begin
      for (int l = 0; l < N_DROOP_LEVEL; l++) begin
        for (int g = 0; g < 2; g++) begin
          if (edge_hits[s][l][g][0] == 0 || edge_hits[s][l][g][1] == 0) begin
            $error("sensor %0d level %0d %s threshold not hit on both sides", s, l + 1,
                   g != 0 ? "guard" : "normal");
            errors++;
          end
        end
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = DEFAULT_CYCLES;
    repeat (limit + 3 * HOLD_MAX + 1000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
