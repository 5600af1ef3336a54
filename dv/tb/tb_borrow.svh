  // BUDGET BORROWING: NEIGHBOUR DRIVER AND LINK CHECKER

  // The checker keeps its own exchange state, apart from the C++ model, so that a fault shared by
  // the model and the design still shows.

  localparam int CAP_TICK = 4000;
  localparam logic [11:0] ALB_BUDGET_EFF = 12'h044;
  localparam logic [11:0] ALB_LEASE_W = 12'h048;
  localparam logic [11:0] ALB_LEASE_E = 12'h04C;
  localparam logic [11:0] ALB_LINK_DROPS = 12'h050;
  localparam logic [11:0] ALB_BORROW_CFG = 12'h0B4;
  localparam logic [11:0] ALB_BORROW_REQ = 12'h0B8;
  localparam logic [11:0] ALB_LEND_CFG = 12'h0BC;
  localparam logic [11:0] ALB_LEAK0 = 12'h1C0;
  localparam logic [31:0] ALB_BORROW_EN = 32'h1;
  localparam logic [31:0] ALB_LEND_EN = 32'h2;
  localparam logic [31:0] ALB_WEST_EN = 32'h4;
  localparam logic [31:0] ALB_EAST_EN = 32'h8;
  localparam logic [31:0] ALB_ST_LINK_ERR = 32'h2000;
  localparam int POWER_MAX = 20'hFFFFF;
  localparam int SAMPLE_AT = XCHG_SAMPLE;  // signed copies of the exchange slots
  localparam int REQ_OPEN = XCHG_REQ;
  localparam int REQ_CLOSE = XCHG_REQ_LAST;
  localparam int GRANT_OPEN = XCHG_GRANT;
  localparam int GRANT_CLOSE = XCHG_GRANT_LAST;

  // Scripted messages
  typedef struct packed {
    longint    cycle;  // cycle on i_link
    logic      side;
    link_msg_t msg;
  } link_slot_t;

  typedef struct packed {
    longint      cycle;   // stamped cycle, -1 while only the low word was read
    logic [7:0]  ts_low;  // ts[7:0]
    logic [7:0]  code;
    logic [15:0] data;
  } link_event_t;

  typedef struct packed {
    logic [19:0] budget;
    logic [19:0] alloc;
    logic [16:0] g_in;
    logic [15:0] g_out;
  } tel_borrow_t;

  link_slot_t link_plan[$];
  longint link_cycle = 0;  // last cycle completed at a rising edge

  // Checker state
  logic borrow_check = 1'b0;
  logic free_aligned = 1'b0;  // aligned by FREE_START alone
  logic sync_seen = 1'b0;
  longint grid_origin = 0;
  longint tag_origin = 0;
  logic [31:0] shadow_cfg = '0, active_cfg = '0;
  logic [31:0] shadow_req = '0, active_req = '0;
  logic [31:0] shadow_lend = '0, active_lend = '0;
  logic shadow_cap_en = 1'b1, active_cap_en = 1'b1;
  logic commit_pending = 1'b0;
  longint alloc = POWER_MAX, alloc_pending = POWER_MAX;
  logic alloc_written = 1'b0, pending_written = 1'b0;
  longint effective = POWER_MAX;
  longint lease_in[N_SIDE], lease_out[N_SIDE];
  longint drops_total[N_SIDE], drops_lag[N_SIDE];
  longint last_drop[N_SIDE];  // i_link cycle of the latest drop
  logic link_armed[N_SIDE];
  logic link_err_sticky = 1'b0;
  link_event_t expected_events[$];
  link_event_t seen_events[$];
  tel_borrow_t tel_expected[longint];
  longint tel_checked_ts = -1;
  int borrow_checks = 0;
  int loan_requests = 0;  // exchanges asked for a loan in use, without a cap
  longint power_10 = 0, power_100 = 0;  // estimator values sampled in T-66, set by the test
  int checker_period = 4;  // PERIOD in force, set by the test
  longint gtime_offset = 0;

  // Exchange in progress
  logic capped_seen = 1'b0;  // reason CAP since the last sample
  link_msg_t held_msg[N_SIDE];  // messages of the last cycle, judged in this one
  logic xchg_active = 1'b0;
  longint xchg_tick = 0;
  logic [1:0] xchg_tag = '0;
  logic xchg_asks = 1'b0;
  longint xchg_surplus = 0;
  longint xchg_request = 0;
  logic req_sent[N_SIDE], req_seen[N_SIDE], grant_seen[N_SIDE];
  longint req_amount[N_SIDE], grant_in[N_SIDE], grant_out[N_SIDE];
  link_msg_t out_expected[N_SIDE], out_next[N_SIDE];

  // What the test can read back about the last exchange
  longint last_grant_sent[N_SIDE];  // seen on o_link
  longint last_req_sent[N_SIDE];
  longint last_tick = 0;

  function automatic link_event_t link_event(longint at, logic [7:0] code, logic [15:0] data);
    return '{cycle: at, ts_low: 8'(at + gtime_offset), code: code, data: data};
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic logic [3:0] lease_flags();
    return {lease_out[SIDE_E] > 0, lease_in[SIDE_E] > 0, lease_out[SIDE_W] > 0, lease_in[SIDE_W] > 0};
  endfunction

  function automatic logic side_enabled(int side);
    return side == SIDE_W ? active_cfg[2] : active_cfg[3];
  endfunction

  function automatic string side_name(int side);
    return side == SIDE_W ? "west" : "east";
  endfunction

  task automatic borrow_fail(input string what, input longint expected, input longint seen);
    errors++;
    if (errors <= 20) begin
      $display("[%s] FAILED CASE: borrowing %s\n    at %s\n    link cycle %0d, next tick %0d\n    expected %0d (0x%0h), seen %0d (0x%0h)",
               test_name, what, context_text(), link_cycle, next_tick(), expected, expected,
               seen, seen);
      $error("[%s] borrowing %s", test_name, what);
    end
  endtask

  function automatic void checker_reset();
    free_aligned = 1'b0;
    sync_seen = 1'b0;
    shadow_cfg = '0;
    active_cfg = '0;
    shadow_req = '0;
    active_req = '0;
    shadow_lend = '0;
    active_lend = '0;
    shadow_cap_en = 1'b1;
    active_cap_en = 1'b1;
    commit_pending = 1'b0;
    alloc = POWER_MAX;
    alloc_pending = POWER_MAX;
    alloc_written = 1'b0;
    pending_written = 1'b0;
    effective = POWER_MAX;
    xchg_active = 1'b0;
    capped_seen = 1'b0;
    for (int s = 0; s < N_SIDE; s++) begin
      held_msg[s] = '0;
      lease_in[s] = 0;
      lease_out[s] = 0;
      drops_total[s] = 0;
      drops_lag[s] = 0;
      last_drop[s] = -1000000;
      link_armed[s] = 1'b1;
      out_next[s] = '0;
    end
  endfunction

  function automatic longint next_tick();
    longint phase_in = (link_cycle + 1 - grid_origin) % CAP_TICK;
    return link_cycle + 1 + (phase_in == 0 ? CAP_TICK : CAP_TICK - phase_in);
  endfunction

  // Tag of the exchange before tick T
  function automatic logic [1:0] tag_of(longint tick);
    return 2'(((tick - tag_origin) / CAP_TICK) % 4);
  endfunction

  // NEIGHBOUR DRIVER
  task automatic send_at(input int side, input link_kind_e kind, input logic [1:0] tag,
                         input longint amount, input longint at);
    link_slot_t slot;
    require(at >= link_cycle + 2, $sformatf("link message scheduled for past cycle %0d", at));
    slot.cycle = at;
    slot.side = side[0];
    slot.msg.valid = 1'b1;
    slot.msg.kind = kind;
    slot.msg.tag = tag;
    slot.msg.amount = 16'(amount);
    link_plan.push_back(slot);
  endtask

  // Message in cycle T + offset + delay of the first cap tick T at which that cycle is ahead,
  // the delay standing for the register stages of a long link
  task automatic send(input int side, input link_kind_e kind, input int tag, input longint amount,
                      input int offset, input int delay, output longint tick);
    tick = next_tick();
    while (tick + offset + delay < link_cycle + 2) tick += CAP_TICK;
    send_at(side, kind, tag < 0 ? tag_of(tick) : 2'(tag), amount, tick + offset + delay);
  endtask

  always @(negedge clk) begin
    link_msg_t next_msg[N_SIDE];
    next_msg[SIDE_W] = '0;
    next_msg[SIDE_E] = '0;
    for (int k = link_plan.size() - 1; k >= 0; k--) begin
      if (link_plan[k].cycle == link_cycle + 1) begin
        next_msg[link_plan[k].side] = link_plan[k].msg;
        link_plan.delete(k);
      end else if (link_plan[k].cycle <= link_cycle) begin
        link_plan.delete(k);
      end
    end
    link_in[SIDE_W] <= next_msg[SIDE_W];
    link_in[SIDE_E] <= next_msg[SIDE_E];
  end

  // LINK CHECKER
  task automatic judge(input int side, input link_msg_t msg, input longint at, input logic restart);
    logic drop;
    drop = 1'b0;
    if (!sync_seen || !side_enabled(side) || !xchg_active || restart) drop = 1'b1;
    else if (msg.kind == LINK_REQ) begin
      if (at < xchg_tick - REQ_OPEN || at > xchg_tick - REQ_CLOSE || msg.tag != xchg_tag ||
          req_seen[side])
        drop = 1'b1;
      else begin
        req_seen[side]   = 1'b1;
        req_amount[side] = msg.amount;
      end
    end else begin
      if (at < xchg_tick - GRANT_OPEN || at > xchg_tick - GRANT_CLOSE ||
          msg.tag != xchg_tag || grant_seen[side] || !req_sent[side])
        drop = 1'b1;
      else begin
        grant_seen[side] = 1'b1;
        grant_in[side]   = msg.amount < xchg_request ? msg.amount : xchg_request;
      end
    end
    if (drop) begin
      drops_total[side] = drops_total[side] < 16'hFFFF ? drops_total[side] + 1 : drops_total[side];
      last_drop[side]   = at;
    end
  endtask

  // Tick or restart: the agreed lease, or none, starts
  task automatic start_lease(input logic agreed, input longint at);
    logic [3:0] old_flags;
    old_flags = lease_flags();
    for (int s = 0; s < N_SIDE; s++) begin
      lease_in[s]  = agreed ? grant_in[s] : 0;
      lease_out[s] = agreed ? grant_out[s] : 0;
    end
    if (lease_flags() != old_flags)
      expected_events.push_back(link_event(at + 1, EVT_LEASE, {8'h00, old_flags, lease_flags()}));
  endtask

  task automatic decision_boundary(input longint at, input logic period_bnd);
    if (commit_pending && period_bnd) begin
      active_cfg = shadow_cfg;
      active_req = shadow_req;
      active_lend = shadow_lend;
      active_cap_en = shadow_cap_en;
      commit_pending = 1'b0;
    end
    alloc = alloc_pending;
    if (pending_written) alloc_written = 1'b1;
    effective = clamp(alloc - lease_out[SIDE_W] - lease_out[SIDE_E] + lease_in[SIDE_W] +
                      lease_in[SIDE_E], 0, POWER_MAX);
    tel_expected[longint'(gtime[39:0])] = '{
        budget: 20'(effective),
        alloc: 20'(alloc),
        g_in: 17'(lease_in[SIDE_W] + lease_in[SIDE_E]),
        g_out: 16'(lease_out[SIDE_W] + lease_out[SIDE_E])
    };
  endtask

  always @(posedge clk) begin : link_checker
    logic access_now;
    logic restart;
    logic tick;
    logic period_bnd;
    logic [1:0] log_sides;
    longint at;
    longint apb_expected;
    longint power_max;
    int requests;
    longint count_before;

    link_cycle = link_cycle + 1;
    at = link_cycle;
    gtime_offset = longint'(gtime[39:0]) - at;
    access_now = psel && penable && pready;

    if (verbose)
      for (int s = 0; s < N_SIDE; s++) begin
        if (link_in[s].valid)
          $display("[%s] link %0d %s in  %s tag %0d amount %0d (tick %0d)", test_name, at,
                   side_name(s), link_in[s].kind == LINK_REQ ? "REQ" : "GRANT", link_in[s].tag,
                   link_in[s].amount, next_tick());
        if (link_out[s].valid)
          $display("[%s] link %0d %s out %s tag %0d amount %0d", test_name, at, side_name(s),
                   link_out[s].kind == LINK_REQ ? "REQ" : "GRANT", link_out[s].tag,
                   link_out[s].amount);
      end

    // Outputs and reads of this cycle
    for (int s = 0; s < N_SIDE; s++) begin
      out_expected[s] = out_next[s];
      out_next[s] = '0;
    end
    if (borrow_check && powered && rst_n) begin
      for (int s = 0; s < N_SIDE; s++) begin
        if (link_out[s] !== out_expected[s])
          borrow_fail($sformatf("o_link %s", side_name(s)), out_expected[s], link_out[s]);
        if (link_out[s].valid && link_out[s].kind == LINK_GRANT)
          last_grant_sent[s] = link_out[s].amount;
        if (link_out[s].valid && link_out[s].kind == LINK_REQ) last_req_sent[s] = link_out[s].amount;
      end
      if (access_now && !pwrite) begin
        apb_expected = -1;
        case (paddr)
          ALB_BUDGET_EFF: apb_expected = effective;
          ALB_LEASE_W: apb_expected = {16'(lease_out[SIDE_W]), 16'(lease_in[SIDE_W])};
          ALB_LEASE_E: apb_expected = {16'(lease_out[SIDE_E]), 16'(lease_in[SIDE_E])};
          ALB_LINK_DROPS: apb_expected = {16'(drops_lag[SIDE_E]), 16'(drops_lag[SIDE_W])};
          default: ;
        endcase
        if (apb_expected >= 0) begin
          borrow_checks++;
          if (prdata !== 32'(apb_expected))
            borrow_fail($sformatf("read of 0x%03h", paddr), apb_expected, prdata);
        end
      end
      if (tel_valid && longint'(tel_data.ts) != tel_checked_ts &&
          tel_expected.exists(longint'(tel_data.ts))) begin
        tel_borrow_t want;
        want = tel_expected[longint'(tel_data.ts)];
        tel_checked_ts = longint'(tel_data.ts);
        borrow_checks++;
        if (tel_data.budget !== want.budget) borrow_fail("tel.budget", want.budget, tel_data.budget);
        if (tel_data.alloc !== want.alloc) borrow_fail("tel.alloc", want.alloc, tel_data.alloc);
        if (tel_data.g_in !== want.g_in) borrow_fail("tel.g_in", want.g_in, tel_data.g_in);
        if (tel_data.g_out !== want.g_out) borrow_fail("tel.g_out", want.g_out, tel_data.g_out);
      end
    end

    if (!rst_n) begin
      checker_reset();
    end else begin
      // Syncs and the grid
      restart = 1'b0;
      if (gsync) begin
        if (!sync_seen && !free_aligned) begin
          grid_origin = at;
        end else if ((at - grid_origin) % CAP_TICK != 0 ||
                     (at - grid_origin) % (1000 * checker_period) != 0) begin
          restart = 1'b1;
          grid_origin = at;
        end
        if (restart && xchg_active) xchg_active = 1'b0;
        sync_seen  = 1'b1;
        tag_origin = at;
      end
      // Messages of the last cycle, judged in this one against the flags before a re-arm
      log_sides = '0;
      for (int s = 0; s < N_SIDE; s++)
      if (held_msg[s].valid) begin
        count_before = drops_total[s];
        judge(s, held_msg[s], at - 1, restart);
        if (drops_total[s] != count_before && link_armed[s]) begin
          link_armed[s] = 1'b0;
          log_sides[s]  = 1'b1;
        end else if (drops_total[s] != count_before) link_armed[s] = 1'b0;
      end
      if (log_sides != 0)
        expected_events.push_back(link_event(at + 1, EVT_LINK_ERR, {14'h0, log_sides}));

      tick = (sync_seen || free_aligned) && (at - grid_origin) % CAP_TICK == 0;
      period_bnd = (sync_seen || free_aligned) && (at - grid_origin) % (1000 * checker_period) == 0;

      if (tick) begin
        if (restart || !xchg_active || xchg_tick != at) start_lease(1'b0, at);
        else begin
          start_lease(1'b1, at);
          for (int s = 0; s < N_SIDE; s++)
          if (last_drop[s] < at - SAMPLE_AT - 1) link_armed[s] = 1'b1;
        end
        xchg_active = 1'b0;
        last_tick = at;
      end
      if (tick || period_bnd) decision_boundary(at, period_bnd);

      // Exchange: values of T-66
      if (cmd_reason == RSN_CAP) capped_seen = 1'b1;
      if (sync_seen && (at - grid_origin) % CAP_TICK == CAP_TICK - SAMPLE_AT) begin
        xchg_active  = 1'b1;
        xchg_tick    = at + SAMPLE_AT;
        xchg_tag     = tag_of(xchg_tick);
        power_max    = power_10 > power_100 ? power_10 : power_100;
        xchg_asks    = active_cfg[0] && (capped_seen ||
            lease_in[SIDE_W] + lease_in[SIDE_E] > 0 && power_max > alloc - longint'(active_req[31:16]));
        xchg_request = longint'(active_req[15:0]);
        xchg_surplus = active_cfg[1] && active_cap_en && alloc_written && !capped_seen ?
            clamp(alloc - power_max - longint'(active_lend[15:0]), 0, longint'(active_lend[31:16])) : 0;
        if (xchg_asks && !capped_seen) loan_requests++;
        capped_seen = 1'b0;
        for (int s = 0; s < N_SIDE; s++) begin
          req_sent[s]   = xchg_asks && side_enabled(s);
          req_seen[s]   = 1'b0;
          grant_seen[s] = 1'b0;
          grant_in[s]   = 0;
          grant_out[s]  = 0;
          req_amount[s] = 0;
        end
      end
      if (xchg_active && at == xchg_tick - REQ_OPEN - 1)
        for (int s = 0; s < N_SIDE; s++)
        if (req_sent[s]) out_next[s] = '{valid: 1'b1, kind: LINK_REQ, tag: xchg_tag,
                                           amount: 16'(xchg_request)};
      if (xchg_active && at == xchg_tick - GRANT_OPEN - 1 && !xchg_asks) begin
        requests = int'(req_seen[SIDE_W]) + int'(req_seen[SIDE_E]);
        for (int s = 0; s < N_SIDE; s++)
        if (req_seen[s]) begin
          grant_out[s] = requests == 2 ? (req_amount[s] < xchg_surplus / 2 ? req_amount[s] :
                                          xchg_surplus / 2) :
              (req_amount[s] < xchg_surplus ? req_amount[s] : xchg_surplus);
          out_next[s] = '{valid: 1'b1, kind: LINK_GRANT, tag: xchg_tag, amount: 16'(grant_out[s])};
        end
      end

      // Budget mailbox and configuration writes
      if (budget_valid && budget_ready) begin
        alloc_pending   = longint'(budget);
        pending_written = 1'b1;
      end
      if (access_now && pwrite && !pslverr) begin
        case (paddr)
          ALB_BORROW_CFG: shadow_cfg = pwdata;
          ALB_BORROW_REQ: shadow_req = pwdata;
          ALB_LEND_CFG: shadow_lend = pwdata;
          ALB_CAP_CFG: shadow_cap_en = pwdata[0];
          ALB_CTRL: begin
            if (pwdata[0]) commit_pending = 1'b1;
            if (pwdata[1] && !sync_seen && !free_aligned) begin
              free_aligned = 1'b1;
              grid_origin  = at + 1;
            end
          end
          default: ;
        endcase
      end
    end
    for (int s = 0; s < N_SIDE; s++) begin
      drops_lag[s] = drops_total[s];
      held_msg[s]  = rst_n ? link_in[s] : '0;
    end
  end

  // Records popped from the log, by whoever reads it
  logic [31:0] popped_lo = '0;
  logic popped_open = 1'b0;
  always @(posedge clk) begin
    if (psel && penable && pready && !pwrite && paddr == ALB_EVT_LO) begin
      popped_lo   = prdata;
      popped_open = prdata[23:16] == EVT_LEASE || prdata[23:16] == EVT_LINK_ERR;
      if (popped_open)
        seen_events.push_back('{cycle: -1, ts_low: prdata[31:24], code: prdata[23:16],
                               data: prdata[15:0]});
    end
    if (psel && penable && pready && !pwrite && paddr == ALB_EVT_HI && popped_open) begin
      seen_events[$].cycle = longint'({prdata, popped_lo[31:24]}) - gtime_offset;
      popped_open = 1'b0;
    end
  end
