  // STALE LOCK AT BOOT AND BRAKE DURING A RAISE

  // Reset P-state table, typed in for the checks below so that they do not lean on the model
  localparam int RESET_VID[16] = '{
      80,
      100,
      110,
      115,
      120,
      125,
      130,
      135,
      140,
      145,
      150,
      155,
      160,
      165,
      170,
      180
  };
  localparam int RESET_RATIO[16] = '{
      50,
      100,
      150,
      200,
      250,
      300,
      350,
      400,
      450,
      500,
      550,
      600,
      650,
      700,
      750,
      800
  };

  logic rail_check = 1'b0;  // plant ratio against the reset table at the plant rail
  int rail_over_cycles = 0;
  int rail_over_max = 0;
  int rail_checked = 0;
  int brake_limit = 0;  // brake ratio for the pin check, 0 = off
  int brake_checked = 0;
  int brake_over = 0;
  logic pin_history[4];  // i_pwr_brake of cycles c to c-3

  // Stale lock scenario
  logic stale_watch = 1'b0;
  longint stale_request = -1;  // cycle of the FLL request with ratio 800
  int stale_request_tag = 0;
  longint stale_lock = -1;  // cycle of the plant lock of that request
  int stale_lock_tag = 0;
  longint boot_request = -1;  // cycle of the first FLL request after the reset
  int boot_request_tag = 0;
  longint boot_vid_request = -1;
  longint reset_release = -1;  // first cycle with i_rst_n high

  // Boot steps, in cycles from the first cycle after reset
  logic boot_watch = 1'b0;
  int boot_steps[$];
  logic boot_gate_prev = 1'b1;
  logic boot_retain_prev = 1'b1;
  pstate_t boot_settled_prev = '0;

  // Raise under the brake
  logic raise_watch = 1'b0;
  longint raise_ack = -1;  // settle acknowledge of the raise's VID request

  function automatic int reset_maxratio(int vid);
    int ratio = RESET_RATIO[0];
    for (int p = 0; p < 16; p++) if (RESET_VID[p] <= vid) ratio = RESET_RATIO[p];
    return ratio;
  endfunction

  always @(posedge clk) begin
    int limit;

    // Frequency against the settled rail, every cycle
    if (rail_check && powered) begin
      rail_checked++;
      limit = reset_maxratio(int'(rail_vid));
      if (int'(plant_ratio) > limit) begin
        rail_over_cycles++;
        if (int'(plant_ratio) - limit > rail_over_max) rail_over_max = int'(plant_ratio) - limit;
        if (rail_over_cycles <= 3)
          invariant($sformatf(
                    "FLL plant ratio %0d above %0d, the reset table's maxratio of rail VID %0d",
                    plant_ratio,
                    limit,
                    rail_vid
                    ));
      end
    end

    // A pin high in cycle c-3 holds the requested ratio at or below the brake ratio in c
    for (int k = 3; k > 0; k--) pin_history[k] = pin_history[k-1];
    pin_history[0] = pwr_brake;
    if (brake_limit > 0 && powered && pin_history[3]) begin
      brake_checked++;
      if (int'(fll_ratio) > brake_limit) begin
        brake_over++;
        if (brake_over <= 3)
          invariant($sformatf(
                    "o_fll_ratio %0d above the brake ratio %0d with the pin high 3 cycles before",
                    fll_ratio,
                    brake_limit
                    ));
      end
    end

    if (stale_watch) begin
      if (fll_req && fll_ratio == 10'd800 && stale_request < 0) begin
        stale_request = cycle;
        stale_request_tag = int'(fll_tag);
      end
      if (stale_request >= 0 && stale_lock < 0 && fll_lock) begin
        stale_lock = cycle;
        stale_lock_tag = int'(fll_lock_tag);
      end
      if (reset_release >= 0 && cycle > reset_release && fll_req && boot_request < 0) begin
        boot_request = cycle;
        boot_request_tag = int'(fll_tag);
      end
      if (reset_release >= 0 && cycle > reset_release && reg_req && boot_vid_request < 0)
        boot_vid_request = cycle;
    end

    if (boot_watch && reset_release >= 0 && cycle > reset_release && boot_steps.size() < 8 &&
        (fll_req || reg_req || clk_gate != boot_gate_prev || retain != boot_retain_prev ||
         settled_pstate != boot_settled_prev))
      boot_steps.push_back(int'(cycle - reset_release));
    boot_gate_prev = clk_gate;
    boot_retain_prev = retain;
    boot_settled_prev = settled_pstate;

    if (raise_watch && raise_ack < 0 && reg_ack && reg_ack_tag == reg_tag) raise_ack = cycle;
  end

  // Reset whose first cycle after it is the given one, with i_rst_n low for two cycles
  task automatic reset_until(input longint first);
    while (cycle < first - 2) @(negedge clk);
    rst_n <= 1'b0;
    repeat (2) @(negedge clk);
    rst_n <= 1'b1;
    reset_release = cycle;
  endtask

  // The scheduler and PERIOD restart with the reset
  task automatic align_after_reset();
    wait_cycles(20);
    apb_write(ALB_PERIOD, 1);
    pulse_sync();
  endtask

  task automatic command_and_settle(input int vmax, input int pstate);
    vmax_limit(vmax);
    wait_command(pstate, 3000);
    wait_settled(30000);
  endtask

  // P3 and P4 in turn until the FLL tag is 0, then a raise to P15 with tag 1 and a reset that
  // puts the lock of its ratio 800 in cycle 1 + offset after the reset.
  task automatic stale_lock_round(input int latency, input int offset);
    longint first;
    fll_latency = latency;
    phase = $sformatf("stale lock, L %0d, old lock in cycle %0d after reset", latency, 1 + offset);
    apb_write(ALB_QOS_FLOOR, 15);
    command_and_settle(115, 3);
    while (fll_tag != 4'd0)
      command_and_settle(cmd_pstate == 4'd3 ? 120 : 115, cmd_pstate == 4'd3 ? 4 : 3);

    stale_request = -1;
    stale_lock = -1;
    boot_request = -1;
    boot_vid_request = -1;
    reset_release = -1;
    stale_watch = 1'b1;
    vmax_limit(255);
    while (stale_request < 0) @(negedge clk);
    require(stale_request_tag == 1, $sformatf(
            "raise to P15 requested with tag %0d, wanted 1", stale_request_tag));
    first = stale_request + 1 + latency - offset;
    reset_until(first);

    wait_cycles(4 + offset);
    require(boot_request == first + 1 && boot_request_tag == 1, $sformatf(
            "boot request in cycle %0d with tag %0d, wanted %0d with tag 1",
            boot_request,
            boot_request_tag,
            first + 1
            ));
    require(stale_lock == first + 1 + offset && stale_lock_tag == 1, $sformatf(
            "old lock in cycle %0d with tag %0d, wanted %0d with tag 1",
            stale_lock,
            stale_lock_tag,
            first + 1 + offset
            ));
    align_after_reset();
    wait_boot();
    $display(
        "[%s] L %0d, old lock in cycle %0d after reset: boot VID request in cycle %0d after reset",
        test_name, latency, 1 + offset, boot_vid_request - first);
    stale_watch = 1'b0;
    wait_cycles(200);
  endtask

  // Fixed +LOCK_LATENCY, or two random latencies on the seed, each with the old lock in cycles 1
  // and 2 after the reset
  task automatic test_boot_stale_lock();
    int latency = 0;
    int latencies[$];
    void'($value$plusargs("LOCK_LATENCY=%d", latency));
    if (latency > 0) latencies = '{latency};
    else latencies = '{$urandom_range(20, 1200), $urandom_range(20, 1200)};
    fll_latency = latencies[0];
    reg_slew = 2;
    reg_slew_max = 4;
    rail_check = 1'b1;
    start_common(1);
    tel_ready_pct = 100;
    foreach (latencies[k]) begin
      stale_lock_round(latencies[k], 0);
      stale_lock_round(latencies[k], 1);
    end
    $display("[%s] plant ratio above maxratio of the rail in %0d of %0d cycles, by up to %0d",
             test_name, rail_over_cycles, rail_checked, rail_over_max);
  endtask

  // Brake pin at every cycle of a raise from P3 to P11 with BRAKE_PSTATE 9 (ratio 500). The plants
  // are fixed in time, so every raise runs the same and the pin meets each of its cycles.
  task automatic brake_plants();
    fll_latency = 40;
    reg_slew = 2;
    reg_settle = 6;
    brake_pstate_cfg = 9;
    start_common(1);
    tel_ready_pct = 100;
    apb_write(ALB_ILIM_CFG, 32'h0000_0003);  // P3 with no hold
    apb_write(ALB_QOS_FLOOR, 15);
  endtask

  task automatic drop_to_p3();
    reg_ilim = 1'b1;
    wait_cycles(3);
    reg_ilim = 1'b0;
    wait_command(3, 100);
    wait_settled(20000);
  endtask

  task automatic test_brake_sweep_raise();
    int length = 0;
    int hits[7];
    brake_plants();
    command_and_settle(155, 11);
    drop_to_p3();

    // Calibration raise, from the command at B+16 to DVFS_DONE
    wait_offset(900);
    wait_offset(16);
    for (int k = 0; k < 3000 && settled_pstate != 4'd11; k++) begin
      @(negedge clk);
      length++;
    end
    $display("[%s] raise P3 to P11 done %0d cycles after the command", test_name, length);
    brake_limit = 500;
    for (int pin = -4; pin <= length + 1; pin++) begin
      longint rise;
      phase = $sformatf("brake pin in B+%0d of a raise to P11", 16 + pin);
      drop_to_p3();
      raise_ack   = -1;
      raise_watch = 1'b1;
      wait_offset(900);
      wait_offset(16 + pin);
      rise = cycle;
      pwr_brake = 1'b1;
      wait_cycles(30);
      pwr_brake   = 1'b0;
      raise_watch = 1'b0;
      if (raise_ack >= 0 && rise - raise_ack >= -3 && rise - raise_ack <= 3)
        hits[rise-raise_ack+3]++;
    end
    for (int delta = -3; delta <= 3; delta++)
      require(hits[delta+3] > 0, $sformatf(
              "brake pin never rose %0d cycles from the raise's settle acknowledge", delta));
    $display("[%s] pin checks %0d, ratio above 500 in %0d", test_name, brake_checked, brake_over);
  endtask

  // Brake pin at every cycle of table adoptions that raise and lower the settled P-state's ratio:
  // P11 between 600 and 640, above the brake ratio, and P8 between 450 and 480, below it
  task automatic test_brake_sweep_adopt();
    int pstates[2] = '{11, 8};
    int vids[2] = '{155, 140};
    int low[2] = '{600, 450};
    int high[2] = '{640, 480};
    brake_plants();
    brake_limit = 500;
    for (int c = 0; c < 2; c++) begin
      command_and_settle(vids[c], pstates[c]);
      for (int pin = -2; pin <= 52; pin++) begin
        for (int up = 1; up >= 0; up--) begin
          int ratio = up ? high[c] : low[c];
          string offset = signed_text(pin);
          phase = $sformatf("brake pin in B%s of an adoption of P%0d ratio %0d", offset, pstates[c],
                            ratio);
          wait_offset(500);
          write_entry(pstates[c], vids[c], ratio);
          commit();
          wait_offset(pin <= 0 ? 1000 + pin : pin);
          pwr_brake = 1'b1;
          wait_cycles(30);
          pwr_brake = 1'b0;
          wait_command(pstates[c], 3000);
          wait_settled(20000);
        end
      end
    end
    $display("[%s] pin checks %0d, ratio above 500 in %0d, adoptions seen %0d", test_name,
             brake_checked, brake_over, adoptions);
  endtask

  // Brake pin held through a reset, and rising within four cycles of every boot step
  task automatic test_brake_sweep_boot();
    int pins[$];
    fll_latency = 40;
    reg_slew = 2;
    start_common(1);
    tel_ready_pct = 100;
    brake_limit = RESET_RATIO[2];

    // Calibration boot
    boot_steps = {};
    boot_watch = 1'b1;
    reset_until(cycle + 4);
    while (boot_steps.size() < 8 && cycle < reset_release + 5000) @(negedge clk);
    boot_watch = 1'b0;
    foreach (boot_steps[k])
      $display("[%s] boot step in cycle %0d after reset", test_name, boot_steps[k]);
    for (int pin = -3; pin <= 0; pin++) pins.push_back(pin);
    foreach (boot_steps[k]) for (int d = -4; d <= 4; d++) pins.push_back(boot_steps[k] + d - 3);

    foreach (pins[k]) begin
      longint first;
      phase = $sformatf("brake pin in cycle %0d after reset", pins[k]);
      wait_settled(20000);
      wait_cycles(10);
      first = cycle + 6;
      fork
        reset_until(first);
        begin
          while (cycle < first + pins[k]) @(negedge clk);
          pwr_brake = 1'b1;
          wait_cycles(20);
          pwr_brake = 1'b0;
        end
      join
      align_after_reset();
      wait_boot();
    end
    $display("[%s] pin checks %0d, ratio above %0d in %0d", test_name, brake_checked, brake_limit,
             brake_over);
  endtask
