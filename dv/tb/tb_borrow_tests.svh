  // BUDGET BORROWING TESTS

  int auto_grant[N_SIDE] = '{-1, -1};  // neighbour answers every REQ with this amount, -1 off
  int auto_grant_delay = 0;

  // Neighbour as lender: a GRANT 16 cycles after each REQ seen on o_link, plus the delay
  always @(posedge clk) begin
    for (int s = 0; s < N_SIDE; s++)
    if (borrow_check && rst_n && link_out[s].valid && link_out[s].kind == LINK_REQ) begin
      if (auto_grant[s] >= 0) begin
        link_slot_t slot;
        slot.cycle = link_cycle + 1 + 16 + auto_grant_delay;
        slot.side = s[0];
        slot.msg = '{valid: 1'b1, kind: LINK_GRANT, tag: link_out[s].tag,
                     amount: 16'(auto_grant[s])};
        link_plan.push_back(slot);
      end
    end
  end

  // SEQUENCE HELPERS

  // Returns at the falling edge inside the given cycle
  task automatic wait_to(input longint at);
    while (link_cycle + 1 < at) @(negedge clk);
  endtask

  task automatic access_at(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                           input longint at, output logic [31:0] rdata);
    logic err;
    wait_to(at - 8);
    apb_acquire();
    wait_to(at - 2);
    require(link_cycle + 1 == at - 2, $sformatf("APB access for cycle %0d placed late", at));
    apb_cycle(write, addr, wdata, 4'hF, rdata, err);
    apb_busy = 1'b0;
  endtask

  task automatic write_at(input logic [11:0] addr, input logic [31:0] data, input longint at);
    logic [31:0] rdata;
    access_at(1'b1, addr, data, at, rdata);
  endtask

  task automatic read_at(input logic [11:0] addr, input longint at, output logic [31:0] data);
    access_at(1'b0, addr, '0, at, data);
  endtask

  task automatic transfer(input longint value);
    @(negedge clk);
    budget <= 20'(value);
    budget_valid <= 1'b1;
    @(negedge clk);
    budget_valid <= 1'b0;
  endtask

  task automatic sync_at(input longint at);
    wait_to(at);
    gsync <= 1'b1;
    @(negedge clk);
    gsync <= 1'b0;
  endtask

  // Shadow writes and a commit, back once the commit has happened
  task automatic borrow_configure(input logic [31:0] cfg, input logic [31:0] request,
                                  input logic [31:0] lend);
    apb_write(ALB_BORROW_CFG, cfg);
    apb_write(ALB_BORROW_REQ, request);
    apb_write(ALB_LEND_CFG, lend);
    commit();
    while (commit_pending) @(negedge clk);
  endtask

  // Estimator results of the window before T-66 hold from T-336 to T+63, so one read there gives
  // the values the exchange samples.
  task automatic sample_power(input longint tick);
    logic [31:0] data;
    wait_to(tick - 300);
    apb_read(ALB_POWER_10US, data);
    power_10 = longint'(data[19:0]);
    apb_read(ALB_POWER_100US, data);
    power_100 = longint'(data[19:0]);
    require(link_cycle + 1 < tick - SAMPLE_AT, "estimator sample after T-66");
  endtask

  logic power_tracking = 1'b0;
  initial begin
    forever begin
      @(negedge clk);
      if (power_tracking && sync_seen && rst_n &&
          (link_cycle + 1 - grid_origin) % CAP_TICK == CAP_TICK - 320)
        sample_power(link_cycle + 1 + 320);
    end
  end

  // Borrowing registers read at random in the background, each read compared by the checker
  logic borrow_reads = 1'b0;
  initial begin
    logic [11:0] borrow_regs[4] = '{ALB_BUDGET_EFF, ALB_LEASE_W, ALB_LEASE_E, ALB_LINK_DROPS};
    logic [31:0] data;
    forever begin
      @(negedge clk);
      if (borrow_reads && rst_n && !apb_busy) begin
        apb_read(borrow_regs[$urandom_range(3)], data);
        wait_cycles($urandom_range(20, 120));
      end
    end
  end

  // Reset, zero power if asked (no events, no leakage, committed at S0), sync and boot
  task automatic borrow_start(input logic zero_power, input int period);
    for (int s = 0; s < N_MARGIN; s++) margin_level[s] = 32;
    period_steps   = period;
    checker_period = period;
    if (zero_power) event_sum = 0;
    do_reset(5);
    @(negedge clk);
    check_enable = 1'b1;
    borrow_check = 1'b1;
    if (period != 4) apb_write(ALB_PERIOD, period);
    if (zero_power) begin
      for (int g = 0; g < 16; g++) apb_write(ALB_LEAK0 + 12'(4 * g), 32'h0);
      commit();
    end
    wait_cycles(20);
    pulse_sync();
    wait_boot();
    droop_quiet = 1'b0;
    power_tracking = !zero_power;
    borrow_reads = 1'b1;
  endtask

  // Full activity against a low budget, until the cap sets the command
  task automatic make_capped(input longint allocation);
    event_sum = 32 * 8;
    apb_write(ALB_CAP_GAIN, 32'h0400_0800);
    commit();
    transfer(allocation);
    for (int k = 0; k < 200000 && cmd_reason != RSN_CAP; k++) @(negedge clk);
    require(cmd_reason == RSN_CAP, "command not capped");
  endtask

  // Waits to the cycle after the next tick, so that a whole exchange is ahead
  task automatic after_tick();
    wait_to(next_tick() + 1);
  endtask

  // Reads the log to the end, then compares LEASE and LINK_ERR records with the checker's
  task automatic borrow_finish();
    logic [31:0] data;
    int empty = 0;
    wait_cycles(200);
    for (int k = 0; k < 600 && empty < 2; k++) begin
      apb_read(ALB_EVT_LO, data);
      apb_read(ALB_EVT_HI, data);
      empty = popped_lo[23:16] == 8'h00 ? empty + 1 : 0;
    end
    while (expected_events.size() > 0 && expected_events[$].cycle > link_cycle - 100)
      void'(expected_events.pop_back());
    for (int k = 0; k < seen_events.size() || k < expected_events.size(); k++)
      $display("[%s] record %0d: seen 0x%02h/0x%0h stamped %0d, expected 0x%02h/0x%0h stamped %0d",
               test_name, k, k < seen_events.size() ? seen_events[k].code : 8'h0,
               k < seen_events.size() ? seen_events[k].data : 16'h0,
               k < seen_events.size() ? seen_events[k].cycle : -1,
               k < expected_events.size() ? expected_events[k].code : 8'h0,
               k < expected_events.size() ? expected_events[k].data : 16'h0,
               k < expected_events.size() ? expected_events[k].cycle : -1);
    for (int k = 0; k < expected_events.size() || k < seen_events.size(); k++) begin
      if (k >= seen_events.size())
        borrow_fail($sformatf("record 0x%02h data 0x%0h stamped %0d missing",
                              expected_events[k].code, expected_events[k].data,
                              expected_events[k].cycle), 1, 0);
      else if (k >= expected_events.size())
        borrow_fail($sformatf("record 0x%02h data 0x%0h stamped %0d not expected",
                              seen_events[k].code, seen_events[k].data, seen_events[k].cycle), 0,
                    1);
      else if (seen_events[k].code != expected_events[k].code ||
               seen_events[k].data != expected_events[k].data ||
               seen_events[k].ts_low != expected_events[k].ts_low ||
               seen_events[k].cycle >= 0 && seen_events[k].cycle != expected_events[k].cycle)
        borrow_fail($sformatf("record %0d: code 0x%02h data 0x%0h stamped %0d", k,
                              expected_events[k].code, expected_events[k].data,
                              expected_events[k].cycle), expected_events[k].cycle,
                    seen_events[k].cycle);
      if (k >= 12) break;
    end
    $display("[%s] borrowing checks %0d, link records %0d, loan requests %0d", test_name,
             borrow_checks, seen_events.size(), loan_requests);
    require(borrow_checks > 0, "no borrowing register or telemetry compared");
  endtask

  // Lease registers and E right after the tick, against the test's own figures
  task automatic expect_lease(input longint tick, input int side, input longint lent,
                              input longint borrowed, input longint allocation);
    logic [31:0] data;
    longint at = tick + 1 > link_cycle + 3 ? tick + 1 : link_cycle + 3;
    read_at(side == SIDE_W ? ALB_LEASE_W : ALB_LEASE_E, at, data);
    require(data == {16'(lent), 16'(borrowed)}, $sformatf(
            "%s lease from T+1: expected out %0d in %0d, seen 0x%08h", side_name(side), lent,
            borrowed, data));
    read_at(ALB_BUDGET_EFF, at + 3, data);
    require(data[19:0] == 20'(clamp(allocation - lent + borrowed, 0, POWER_MAX)), $sformatf(
            "E from T+1: expected %0d, seen %0d", clamp(allocation - lent + borrowed, 0, POWER_MAX),
            data[19:0]));
  endtask

  function automatic longint surplus(longint allocation, longint margin, longint most);
    longint power_max = power_10 > power_100 ? power_10 : power_100;
    return clamp(allocation - power_max - margin, 0, most);
  endfunction

  function automatic longint smaller(longint a, longint b);
    return a < b ? a : b;
  endfunction

  // TESTS

  // One REQ: GRANT of min(R, S) at T-48, lease and E from T+1
  task automatic test_borrow_lend_one();
    longint tick, margin, most, grant;
    longint request[4] = '{1500, 9000, 60000, 800};
    int delay[4] = '{0, 4, 2, 1};
    borrow_start(1'b0, 4);
    // Low utilization keeps the policy lowering, so the cap never sets the reason and S stays open.
    event_sum = 16;
    margin = 700;
    most = 4000;
    borrow_configure(ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, 32'h0, {16'(most), 16'(margin)});
    for (int k = 0; k < 4; k++) begin
      int side = k % 2;
      longint allocation;
      phase = $sformatf("lend one case %0d", k);
      after_tick();
      sample_power(next_tick());
      allocation = k == 2 ? (power_10 > power_100 ? power_10 : power_100) + margin + 2345 :
          k == 3 ? 100 : 30000;
      transfer(allocation);
      after_tick();
      send(side, LINK_REQ, -1, request[k], -64, delay[k], tick);
      sample_power(tick);
      grant = smaller(request[k], surplus(allocation, margin, most));
      wait_to(tick - 40);
      require(last_grant_sent[side] == grant, $sformatf(
              "grant %0d, expected min(R %0d, S) = %0d", last_grant_sent[side], request[k], grant));
      expect_lease(tick, side, grant, 0, allocation);
      last_grant_sent[side] = -1;
    end
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // REQ on both sides: floor(S/2) each; a REQ met by the instance's own REQ
  task automatic test_borrow_lend_two();
    longint tick, grant_w, grant_e;
    borrow_start(1'b1, 4);
    transfer(10000);
    borrow_configure(ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, 32'h0, {16'd5000, 16'd1000});
    for (int k = 0; k < 2; k++) begin
      phase = $sformatf("lend two case %0d", k);
      if (k == 1)
        borrow_configure(ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, 32'h0, {16'd4999, 16'd1000});
      after_tick();
      send(SIDE_W, LINK_REQ, -1, k == 0 ? 2000 : 3000, -64 + 3, 0, tick);
      send(SIDE_E, LINK_REQ, -1, k == 0 ? 4000 : 3000, -64 + 5, 2, tick);
      grant_w = k == 0 ? 2000 : 2499;
      grant_e = k == 0 ? 2500 : 2499;
      wait_to(tick - 40);
      require(last_grant_sent[SIDE_W] == grant_w && last_grant_sent[SIDE_E] == grant_e, $sformatf(
              "grants %0d and %0d, expected %0d and %0d", last_grant_sent[SIDE_W],
              last_grant_sent[SIDE_E], grant_w, grant_e));
      expect_lease(tick, SIDE_W, grant_w, 0, 10000 - grant_e);
    end

    // The instance borrows: a REQ from the west is accepted and not answered
    phase = "REQ against a borrower";
    borrow_configure(ALB_BORROW_EN | ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, {16'd65535, 16'd1200},
                     {16'd4000, 16'd0});
    auto_grant[SIDE_E] = 700;
    power_tracking = 1'b1;
    make_capped(6000);
    for (int k = 0; k < 3; k++) begin
      after_tick();
      last_grant_sent[SIDE_W] = -1;
      last_req_sent[SIDE_W] = -1;
      send(SIDE_W, LINK_REQ, -1, 900, -64 + 1, 0, tick);
      wait_to(tick + 2);
      require(last_req_sent[SIDE_W] >= 0, "capped instance sent no REQ");
      require(last_grant_sent[SIDE_W] < 0, "borrower answered a REQ");
    end
    auto_grant[SIDE_E] = -1;
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // Borrower: REQ at T-64 on each enabled side, GRANTs clamped to R, E = A + G_in
  task automatic test_borrow_ask();
    longint tick;
    logic [31:0] data;
    borrow_start(1'b0, 4);
    borrow_configure(ALB_BORROW_EN | ALB_WEST_EN | ALB_EAST_EN, {16'd0, 16'd1500}, 32'h0);
    make_capped(9000);
    phase = "capped borrower";
    after_tick();
    tick = next_tick();
    send_at(SIDE_W, LINK_GRANT, tag_of(tick), 800, tick - 48);
    send_at(SIDE_E, LINK_GRANT, tag_of(tick), 3000, tick - 34);
    wait_to(tick - 60);
    require(last_req_sent[SIDE_W] == 1500 && last_req_sent[SIDE_E] == 1500,
            "capped instance sent no REQ of R on both sides");
    expect_lease(tick, SIDE_E, 0, 1500, 9000 + 800);
    read_at(ALB_LEASE_W, tick + 8, data);
    require(data == 32'd800, "west lease in of 800 missing");

    // Loan in use: the cap is lifted, a wide hysteresis keeps the instance asking
    phase = "loan in use";
    auto_grant[SIDE_W] = 1000;
    auto_grant[SIDE_E] = 2000;
    auto_grant_delay = 3;
    apb_write(ALB_BORROW_REQ, {16'd65535, 16'd1500});
    commit();
    transfer(40000);
    wait_cycles(8 * CAP_TICK);
    require(loan_requests > 0, "no REQ sent for a loan in use");

    // Narrow hysteresis: below A - BORROW_HYST the loan is not in use and asking stops
    phase = "loan not in use";
    apb_write(ALB_BORROW_REQ, {16'd0, 16'd1500});
    commit();
    wait_cycles(4 * CAP_TICK);
    auto_grant[SIDE_W] = -1;
    auto_grant[SIDE_E] = -1;
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // Windows, tags, second messages, disabled sides, drop counts and LINK_ERR
  task automatic test_borrow_windows();
    longint tick, first_drop;
    logic [31:0] data;
    borrow_start(1'b0, 4);
    apb_write(ALB_IRQ_EN, ALB_ST_LINK_ERR);
    borrow_configure(ALB_BORROW_EN | ALB_WEST_EN | ALB_EAST_EN, {16'd65535, 16'd2000}, 32'h0);
    make_capped(9000);

    // Edges of the REQ and GRANT windows
    phase = "window edges 1";
    after_tick();
    tick = next_tick();
    send_at(SIDE_W, LINK_REQ, tag_of(tick), 100, tick - 65);
    send_at(SIDE_E, LINK_REQ, tag_of(tick), 100, tick - 64);
    send_at(SIDE_W, LINK_GRANT, tag_of(tick), 500, tick - 48);
    send_at(SIDE_E, LINK_GRANT, tag_of(tick), 1000, tick - 49);
    read_at(ALB_LINK_DROPS, tick - 64, data);
    require(data == 32'h0, "drop counted before c+2");
    read_at(ALB_STATUS, tick - 61, data);
    require(data[13], "STATUS.LINK_ERR not set after the first drop");
    @(negedge clk);
    require(irq, "o_irq not raised by LINK_ERR");
    read_at(ALB_LINK_DROPS, tick - 47, data);
    require(data == 32'h0001_0001, "drops not counted at c+2");
    apb_write(ALB_STATUS, ALB_ST_LINK_ERR);

    phase = "window edges 2";
    after_tick();
    tick = next_tick();
    send_at(SIDE_W, LINK_REQ, tag_of(tick), 100, tick - 50);
    send_at(SIDE_E, LINK_REQ, tag_of(tick), 100, tick - 49);
    send_at(SIDE_W, LINK_GRANT, tag_of(tick), 1000, tick - 34);
    send_at(SIDE_E, LINK_GRANT, tag_of(tick), 700, tick - 33);
    wait_to(tick + 10);
    require(!irq, "o_irq raised again within a run of drops");

    // A clean exchange re-arms both sides
    phase = "clean exchange";
    after_tick();
    tick = next_tick();
    send_at(SIDE_W, LINK_GRANT, tag_of(tick), 600, tick - 40);
    send_at(SIDE_E, LINK_GRANT, tag_of(tick), 600, tick - 40);

    // Wrong tags and second messages, both sides dropping in one cycle
    phase = "tags and repeats";
    after_tick();
    tick = next_tick();
    send_at(SIDE_E, LINK_REQ, tag_of(tick), 100, tick - 62);
    send_at(SIDE_W, LINK_REQ, tag_of(tick) + 2'd1, 100, tick - 60);
    send_at(SIDE_E, LINK_REQ, tag_of(tick), 100, tick - 60);
    send_at(SIDE_W, LINK_GRANT, tag_of(tick) + 2'd3, 900, tick - 44);
    send_at(SIDE_W, LINK_GRANT, tag_of(tick), 900, tick - 43);
    send_at(SIDE_E, LINK_GRANT, tag_of(tick), 400, tick - 45);
    send_at(SIDE_E, LINK_GRANT, tag_of(tick), 800, tick - 41);
    wait_to(tick - 50);
    require(irq, "o_irq not raised after re-arming");

    // West disabled: its messages are dropped and it sends nothing
    phase = "west disabled";
    borrow_configure(ALB_BORROW_EN | ALB_EAST_EN, {16'd65535, 16'd2000}, 32'h0);
    tick = next_tick();
    send_at(SIDE_W, LINK_REQ, tag_of(tick), 100, tick - 60);
    send_at(SIDE_W, LINK_GRANT, tag_of(tick), 500, tick - 40);
    send_at(SIDE_E, LINK_GRANT, tag_of(tick), 500, tick - 40);

    // A lender was sent no GRANT-worthy REQ: a GRANT to it is dropped
    phase = "GRANT without REQ";
    borrow_configure(ALB_WEST_EN | ALB_EAST_EN, 32'h0, 32'h0);
    tick = next_tick();
    send_at(SIDE_W, LINK_GRANT, tag_of(tick), 500, tick - 40);
    send_at(SIDE_E, LINK_REQ, tag_of(tick), 300, tick - 60);
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // A message in the first cycle after reset, and FREE_START alignment without a sync
  task automatic test_borrow_first_cycle();
    longint first, tick, sync_cycle;
    logic [31:0] data;
    borrow_start(1'b1, 4);
    transfer(20000);
    borrow_configure(ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, 32'h0, {16'd3000, 16'd0});
    after_tick();

    phase = "first cycle after reset";
    @(negedge clk);
    rst_n <= 1'b0;
    first = link_cycle + 1 + 6;
    send_at(SIDE_E, LINK_REQ, 2'd1, 100, first - 2);
    send_at(SIDE_W, LINK_GRANT, 2'd1, 100, first - 1);
    send_at(SIDE_W, LINK_REQ, 2'd1, 100, first);
    send_at(SIDE_E, LINK_GRANT, 2'd1, 100, first + 1);
    repeat (6) @(negedge clk);
    rst_n <= 1'b1;
    require(link_cycle + 1 == first, "reset release not in the planned cycle");
    read_at(ALB_LINK_DROPS, first + 2, data);
    require(data == 32'h1, "drop of the first cycle after reset not counted in the third");
    read_at(ALB_LINK_DROPS, first + 5, data);
    require(data == 32'h0001_0001, "drop of the second cycle not counted");

    // FREE_START: a grid and boundaries, but no exchange until the sync
    phase = "FREE_START";
    apb_write(ALB_BORROW_CFG, ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN);
    apb_write(ALB_LEND_CFG, {16'd3000, 16'd0});
    commit();
    apb_write(ALB_CTRL, ALB_CTRL_FREE_START);
    transfer(20000);
    for (int k = 0; k < 3; k++) begin
      after_tick();
      tick = next_tick();
      send_at(SIDE_W, LINK_REQ, tag_of(tick), 500, tick - 60);
      send_at(SIDE_E, LINK_REQ, 2'd1, 500, tick - 60);
    end
    wait_to(next_tick() + 777);
    sync_cycle = link_cycle + 1;
    pulse_sync();
    send_at(SIDE_W, LINK_REQ, 2'd1, 500, sync_cycle + 100);
    tick = sync_cycle + CAP_TICK;
    send_at(SIDE_E, LINK_REQ, 2'd1, 500, tick - 60);
    wait_to(tick - 40);
    require(last_grant_sent[SIDE_E] == 500, "no grant in the first exchange after the sync");
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // Tag 1 after a sync, counting modulo 4, restart of the count at an on-grid sync
  task automatic test_borrow_tag_sync();
    longint tick, old_origin;
    borrow_start(1'b1, 4);
    transfer(20000);
    borrow_configure(ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, 32'h0, {16'd3000, 16'd0});
    for (int k = 0; k < 6; k++) begin
      phase = $sformatf("tag count %0d", k);
      after_tick();
      tick = next_tick();
      require(tag_of(tick) == 2'((tick - tag_origin) / CAP_TICK), "tag arithmetic");
      send_at(SIDE_W, LINK_REQ, tag_of(tick), 100 + k, tick - 60);
      send_at(SIDE_E, LINK_REQ, tag_of(tick) + 2'd1, 100 + k, tick - 59);
    end
    after_tick();
    tick = next_tick();
    while (tag_of(tick) == 2'd0) tick += CAP_TICK;
    phase = "on-grid sync";
    old_origin = tag_origin;
    sync_at(tick);
    require(tag_of(tick + CAP_TICK) == 2'd1, "tag after an on-grid sync");
    for (int k = 0; k < 3; k++) begin
      after_tick();
      tick = next_tick();
      send_at(SIDE_W, LINK_REQ, tag_of(tick), 200 + k, tick - 60);
      send_at(SIDE_E, LINK_REQ, 2'((tick - old_origin) / CAP_TICK), 200 + k, tick - 58);
    end
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // Restarting syncs during an exchange and at its tick
  task automatic test_borrow_resync();
    longint tick, lease_tick;
    logic [31:0] data;
    borrow_start(1'b1, 3);
    transfer(20000);
    borrow_configure(ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, 32'h0, {16'd3000, 16'd0});
    for (int k = 0; k < 4; k++) begin
      phase = $sformatf("resync case %0d", k);
      after_tick();
      lease_tick = next_tick();
      tick = lease_tick + CAP_TICK;
      // A sync at a tick that is also a period boundary would not restart.
      if (k == 2 && ((tick - grid_origin) / CAP_TICK) % 3 == 0) begin
        lease_tick += CAP_TICK;
        tick += CAP_TICK;
      end
      send_at(SIDE_W, LINK_REQ, tag_of(lease_tick), 1000, lease_tick - 60);
      send_at(SIDE_W, LINK_REQ, tag_of(tick), 1000, tick - 60);
      send_at(SIDE_E, LINK_REQ, tag_of(tick), 1200, tick - 55);
      case (k)
        0: sync_at(tick - 40);
        1: sync_at(tick - 58);
        2: sync_at(tick);
        default: sync_at(tick - 1);
      endcase
      send_at(SIDE_E, LINK_GRANT, tag_of(tick), 300, link_cycle + 5);
      read_at(ALB_LINK_DROPS, link_cycle + 12, data);
    end
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // Commit at the tick that starts a lease; mailbox transfers inside a lease
  task automatic test_borrow_commit();
    longint tick;
    logic [31:0] data;
    borrow_start(1'b1, 1);
    transfer(20000);
    borrow_configure(ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, 32'h0, {16'd3000, 16'd0});
    after_tick();
    tick = next_tick();
    phase = "commit at T";
    send_at(SIDE_W, LINK_REQ, tag_of(tick), 5000, tick - 60);
    apb_write(ALB_LEND_CFG, {16'd1000, 16'd0});
    write_at(ALB_CTRL, ALB_CTRL_COMMIT_REQ, tick - 1);
    expect_lease(tick, SIDE_W, 3000, 0, 20000);
    tick = tick + CAP_TICK;
    send_at(SIDE_W, LINK_REQ, tag_of(tick), 5000, tick - 60);
    expect_lease(tick, SIDE_W, 1000, 0, 20000);

    phase = "transfer inside a lease";
    apb_write(ALB_LEND_CFG, {16'd3000, 16'd0});
    commit();
    after_tick();
    tick = next_tick();
    send_at(SIDE_W, LINK_REQ, tag_of(tick), 2500, tick - 60);
    wait_to(tick + 300);
    transfer(12000);
    read_at(ALB_BUDGET_EFF, tick + 1200, data);
    require(data == 32'd9500, "E after A drops to 12000 inside a lease of 2500 out");
    transfer(1000);
    read_at(ALB_BUDGET_EFF, tick + 2200, data);
    require(data == 32'd0, "E does not clamp at 0 when A is below G_out");
    transfer(20000);
    read_at(ALB_BUDGET_EFF, tick + 3200, data);
    require(data == 32'd17500, "E after A rises inside a lease");
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // Lenders that must grant 0
  task automatic test_borrow_b5();
    longint tick;
    borrow_start(1'b1, 4);
    for (int k = 0; k < 4; k++) begin
      phase = $sformatf("B-5 case %0d", k);
      case (k)
        1: transfer(20000);
        2: apb_write(ALB_CAP_CFG, 32'h80);
        3: begin
          apb_write(ALB_CAP_CFG, 32'h81);
          apb_write(ALB_BORROW_CFG, ALB_WEST_EN | ALB_EAST_EN);
        end
        default: apb_write(ALB_BORROW_CFG, ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN);
      endcase
      apb_write(ALB_LEND_CFG, {16'd3000, 16'd0});
      commit();
      after_tick();
      after_tick();
      tick = next_tick();
      send_at(SIDE_W, LINK_REQ, tag_of(tick), 1000, tick - 60);
      wait_to(tick - 40);
      require(last_grant_sent[SIDE_W] == (k == 1 ? 1000 : 0), $sformatf(
              "grant %0d in case %0d", last_grant_sent[SIDE_W], k));
    end
    after_tick();
    borrow_finish();
  endtask

  // LEASE records only when a side's lease starts or ends
  task automatic test_borrow_lease_evt();
    longint tick;
    longint west[6] = '{1000, 2000, 1500, 0, 0, 700};
    longint east[6] = '{0, 0, 800, 500, 0, 0};
    borrow_start(1'b1, 4);
    transfer(20000);
    borrow_configure(ALB_LEND_EN | ALB_WEST_EN | ALB_EAST_EN, 32'h0, {16'd6000, 16'd0});
    for (int k = 0; k < 6; k++) begin
      phase = $sformatf("lease flags %0d", k);
      after_tick();
      tick = next_tick();
      if (west[k] > 0) send_at(SIDE_W, LINK_REQ, tag_of(tick), west[k], tick - 60);
      if (east[k] > 0) send_at(SIDE_E, LINK_REQ, tag_of(tick), east[k], tick - 57);
    end

    // A partial lender: R above S, and S moving with A from tick to tick
    phase = "partial lender";
    for (int k = 0; k < 6; k++) begin
      after_tick();
      tick = next_tick();
      send_at(SIDE_W, LINK_REQ, tag_of(tick), 9000, tick - 60);
      transfer(3000 + 400 * k);
    end
    after_tick();
    after_tick();
    borrow_finish();
  endtask

  // BORROW_CFG at 0 with traffic on both links
  task automatic test_borrow_off();
    logic [31:0] data;
    borrow_start(1'b0, 4);
    traffic = 1'b1;
    budget_pct = 1;
    budget_value = 20'd4000;
    tel_ready_pct = 80;
    for (int k = 0; k < 8000; k++) begin
      send_at(k % 2, link_kind_e'($urandom_range(1)), 2'($urandom_range(3)), $urandom_range(65535),
              link_cycle + 2 + $urandom_range(3));
      wait_cycles($urandom_range(1, 5));
    end
    traffic = 1'b0;
    budget_pct = 0;
    @(negedge clk);
    budget_valid <= 1'b0;
    wait_cycles(20);
    apb_read(ALB_LINK_DROPS, data);
    require(data[15:0] > 16'd1000 && data[31:16] > 16'd1000, "link drops not counted");
    apb_read(ALB_BUDGET_EFF, data);
    apb_read(ALB_LEASE_W, data);
    apb_read(ALB_LEASE_E, data);
    borrow_finish();
  endtask
