  // COINCIDING SEQUENCER EVENTS

  localparam int SEQ_LOCK_TIMEOUT = 300;
  localparam int SEQ_RAISE_TARGET = 12;
  localparam int SEQ_ILIM_PSTATE = 8;
  localparam int EVT_DVFS_DONE = 8'h40;
  localparam int EVT_LOCK_TMO = 8'h42;
  localparam int EVT_REDIRECT = 8'h43;
  localparam int EVT_TABLE_ADOPT = 8'h44;
  localparam int SEQ_MAX_RECORDS = 256;

  // Times are i_gtime values, the unit of record timestamps. The monitor runs on the rising
  // edge, so at a falling edge the current cycle is seq_time + 1.
  longint  seq_time = 0;
  logic    seq_watch = 1'b0;
  int      seq_watch_ratio = 0;
  longint  seq_request_time = -1;
  int      seq_request_tag = 0;
  longint  seq_command_drop_time = -1;
  pstate_t seq_command_prev = '0;

  // Changes of the settled P-state while watching
  int      seq_settled_count = 0;
  int      seq_settled_value          [16];
  longint  seq_settled_time           [16];
  pstate_t seq_settled_prev = '0;

  always @(posedge clk) begin
    seq_time = longint'(gtime);
    if (seq_watch && settled_pstate != seq_settled_prev && seq_settled_count < 16) begin
      seq_settled_value[seq_settled_count] = int'(settled_pstate);
      seq_settled_time[seq_settled_count]  = longint'(gtime);
      seq_settled_count++;
    end
    seq_settled_prev = settled_pstate;
    if (seq_watch) begin
      if (fll_req && int'(fll_ratio) == seq_watch_ratio && seq_request_time < 0) begin
        seq_request_time = longint'(gtime);
        seq_request_tag  = int'(fll_tag);
      end
      if (seq_request_time >= 0 && seq_command_drop_time < 0 && cmd_pstate < seq_command_prev)
        seq_command_drop_time = longint'(gtime);
    end
    seq_command_prev = cmd_pstate;
  end

  // Popped records, in log order
  int     seq_record_count;
  int     seq_record_code  [SEQ_MAX_RECORDS];
  int     seq_record_data  [SEQ_MAX_RECORDS];
  longint seq_record_time  [SEQ_MAX_RECORDS];

  task automatic pop_records();
    logic [31:0] low, high;
    int empty = 0;
    seq_record_count = 0;
    for (int k = 0; k < 400 && empty < 2; k++) begin
      apb_read(ALB_EVT_LO, low);
      if (low[23:16] == 8'h00) begin
        empty++;
        continue;
      end
      empty = 0;
      apb_read(ALB_EVT_HI, high);
      if (seq_record_count < SEQ_MAX_RECORDS) begin
        seq_record_code[seq_record_count] = int'(low[23:16]);
        seq_record_data[seq_record_count] = int'(low[15:0]);
        seq_record_time[seq_record_count] = longint'({high, low[31:24]});
        seq_record_count++;
      end
    end
    if (alb_model_evt_pending() != 0)
      mismatch("records predicted but not in the log", alb_model_evt_pending(), 0);
  endtask

  // Index of the first record with this code at or after the time, or -1
  function automatic int find_record(input int code, input longint from_time);
    for (int k = 0; k < seq_record_count; k++)
    if (seq_record_code[k] == code && seq_record_time[k] >= (from_time & 40'hFF_FFFF_FFFF))
      return k;
    return -1;
  endfunction

  task automatic expect_no_drops();
    logic [31:0] data;
    apb_read(ALB_EVT_COUNT, data);
    require(data[31:16] == 0, $sformatf("EVT_COUNT reads 0x%08h, events were dropped", data));
    expect_status(ALB_ST_EVT_OVF, 1'b0, "EVT_OVF");
    for (int k = 0; k < seq_record_count; k++)
      require(seq_record_code[k] != ALB_EVT_OVERFLOW, "OVERFLOW record in the log");
  endtask

  // Records of one cycle leave in source order, and DVFS comes before the lock timeout source.
  task automatic expect_source_order();
    for (int k = 0; k < seq_record_count; k++) begin
      for (int j = k + 1; j < seq_record_count; j++) begin
        if (seq_record_time[j] == seq_record_time[k] && seq_record_code[k] == EVT_LOCK_TMO &&
            seq_record_code[j] >= EVT_DVFS_DONE && seq_record_code[j] <= EVT_TABLE_ADOPT &&
            seq_record_code[j] != EVT_LOCK_TMO)
          require(1'b0, $sformatf(
                  "LOCK_TMO popped before 0x%02h of the same cycle %0d",
                  seq_record_code[j],
                  seq_record_time[k]
                  ));
      end
    end
  endtask

  // Settles at P3 with an empty log, ready for a raise to P12.
  task automatic settle_low();
    vmax_limit(115);
    wait_cycles(1200);
    wait_settled(20000);
    drain_log();
  endtask

  task automatic wait_request(input int limit);
    for (int k = 0; k < limit && seq_request_time < 0; k++) @(negedge clk);
    require(seq_request_time >= 0, $sformatf("no FLL request for ratio %0d", seq_watch_ratio));
  endtask

  // Starts a raise to P12 with the FLL silent and returns once its ratio request is seen.
  task automatic raise_silent();
    seq_request_time = -1;
    seq_command_drop_time = -1;
    seq_settled_count = 0;
    seq_watch_ratio = alb_model_pst_ratio(SEQ_RAISE_TARGET);
    seq_watch = 1'b1;
    fll_mute = 1'b1;
    vmax_limit(255);
    wait_request(5000);
  endtask

  // The lowered command shows two cycles after the current-limit pin, and REDIRECT is stamped in
  // the cycle after that. A lock wait that times out in cycle r + LOCK_TIMEOUT logs LOCK_TMO in
  // the next cycle, so a pin in cycle r + LOCK_TIMEOUT - 2 makes the two fall in one cycle.
  task automatic test_lock_tmo_redirect();
    int coincidences = 0;
    start_common(1);
    tel_ready_pct = 100;
    activity_max  = 0;
    apb_write(ALB_ILIM_CFG, 32'h0032_0000 | SEQ_ILIM_PSTATE);
    apb_write(ALB_DVFS_LOCK, SEQ_LOCK_TIMEOUT);
    apb_write(ALB_QOS_FLOOR, SEQ_RAISE_TARGET);
    for (int offset = -2; offset <= 2; offset++) begin
      longint pin_time, timeout_time, now;
      int lock_record, redirect_record;
      phase = $sformatf("current limit at timeout%s", signed_text(offset));
      settle_low();
      raise_silent();
      timeout_time = seq_request_time + SEQ_LOCK_TIMEOUT + 1;
      pin_time = seq_request_time + SEQ_LOCK_TIMEOUT - 2 + offset;
      do begin
        @(negedge clk);
        now = seq_time + 1;
        reg_ilim = now >= pin_time && now < pin_time + 4;
      end while (now < timeout_time + 10);
      reg_ilim  = 1'b0;
      fll_mute  = 1'b0;
      seq_watch = 1'b0;
      wait_cycles(1500);
      wait_settled(20000);
      pop_records();
      expect_no_drops();
      expect_source_order();
      require(seq_command_drop_time == pin_time + 2, $sformatf(
              "command lowered in cycle %0d, expected %0d", seq_command_drop_time, pin_time + 2));
      lock_record = find_record(EVT_LOCK_TMO, seq_request_time);
      redirect_record = find_record(EVT_REDIRECT, seq_request_time);
      $display("[%s] offset %0d: request %0d, LOCK_TMO %0d, command lowered %0d, REDIRECT %0d",
               test_name, offset, seq_request_time,
               lock_record >= 0 ? seq_record_time[lock_record] : -1, seq_command_drop_time,
               redirect_record >= 0 ? seq_record_time[redirect_record] : -1);
      require(redirect_record >= 0, "no REDIRECT record");
      if (redirect_record >= 0)
        require(seq_record_time[redirect_record] == seq_command_drop_time + 1, $sformatf(
                "REDIRECT stamped %0d, expected the cycle after the lowered command %0d",
                seq_record_time[redirect_record],
                seq_command_drop_time
                ));
      if (offset >= 0) begin
        require(lock_record >= 0, "no LOCK_TMO record");
        if (lock_record >= 0)
          require(seq_record_time[lock_record] == timeout_time, $sformatf(
                  "LOCK_TMO stamped %0d, expected %0d", seq_record_time[lock_record], timeout_time
                  ));
      end
      if (offset == 0 && lock_record >= 0 && redirect_record >= 0) begin
        require(seq_record_time[lock_record] == seq_record_time[redirect_record],
                "LOCK_TMO and REDIRECT not in one cycle");
        require(redirect_record < lock_record, "LOCK_TMO popped before REDIRECT of its cycle");
        if (seq_record_time[lock_record] == seq_record_time[redirect_record]) coincidences++;
      end
    end
    require(coincidences == 1, "LOCK_TMO and REDIRECT never logged in one cycle");
  endtask

  // A lock with the current tag one cycle before, in and after the cycle its wait times out. A
  // lock in the timeout cycle itself ends the wait, so no LOCK_TMO follows it.
  task automatic test_lock_at_timeout();
    start_common(1);
    tel_ready_pct = 100;
    activity_max  = 0;
    apb_write(ALB_DVFS_LOCK, SEQ_LOCK_TIMEOUT);
    apb_write(ALB_QOS_FLOOR, SEQ_RAISE_TARGET);
    for (int offset = -1; offset <= 1; offset++) begin
      longint lock_time, timeout_time, now;
      int lock_record, done_record;
      phase = $sformatf("lock at timeout%s", signed_text(offset));
      settle_low();
      raise_silent();
      timeout_time = seq_request_time + SEQ_LOCK_TIMEOUT + 1;
      lock_time = seq_request_time + SEQ_LOCK_TIMEOUT + offset;
      do begin
        @(negedge clk);
        now = seq_time + 1;
        if (now == lock_time) begin
          force fll_lock = 1'b1;
          force fll_lock_tag = 4'(seq_request_tag);
        end else begin
          release fll_lock;
          release fll_lock_tag;
        end
      end while (now < timeout_time + 10);
      fll_mute  = 1'b0;
      seq_watch = 1'b0;
      wait_cycles(1500);
      wait_settled(20000);
      pop_records();
      expect_no_drops();
      expect_source_order();
      lock_record = find_record(EVT_LOCK_TMO, seq_request_time);
      done_record = find_record(EVT_DVFS_DONE, seq_request_time);
      $display("[%s] offset %0d: request %0d, lock %0d, LOCK_TMO %0d, DVFS_DONE %0d", test_name,
               offset, seq_request_time, lock_time,
               lock_record >= 0 ? seq_record_time[lock_record] : -1,
               done_record >= 0 ? seq_record_time[done_record] : -1);
      require(done_record >= 0, "no DVFS_DONE record");
      if (offset <= 0) require(lock_record < 0, "LOCK_TMO after a lock that came in time");
      if (offset > 0) begin
        require(lock_record >= 0 && seq_record_time[lock_record] == timeout_time, $sformatf(
                "LOCK_TMO missing or not stamped %0d", timeout_time));
        require(done_record < 0 || seq_record_time[done_record] > timeout_time,
                "raise done on a lock that came after the timeout");
      end
    end
  endtask

  // Holds the FLL silent until a lock with the current tag in the given cycle
  task automatic lock_in(input longint lock_time, input longint until_time);
    longint now;
    do begin
      @(negedge clk);
      now = seq_time + 1;
      if (now == lock_time) begin
        force fll_lock = 1'b1;
        force fll_lock_tag = 4'(seq_request_tag);
      end else begin
        release fll_lock;
        release fll_lock_tag;
      end
    end while (now < until_time);
  endtask

  // A lowered command from two cycles before to three after the cycle a raise completes. Only a
  // busy sequencer redirects and step 8 ends the busy time, so the two never share a cycle.
  // Every completed transition must leave its DVFS_DONE with the new settled P-state.
  task automatic test_redirect_at_done();
    longint latency;
    start_common(1);
    tel_ready_pct = 100;
    activity_max  = 0;
    apb_write(ALB_ILIM_CFG, 32'h0032_0000 | SEQ_ILIM_PSTATE);
    apb_write(ALB_QOS_FLOOR, SEQ_RAISE_TARGET);

    // Cycles from the lock to the settled P-state, to aim the current limit
    phase = "completion latency";
    settle_low();
    raise_silent();
    lock_in(seq_request_time + 100, seq_request_time + 200);
    fll_mute = 1'b0;
    require(seq_settled_count > 0 && seq_settled_value[seq_settled_count-1] == SEQ_RAISE_TARGET,
            "raise not done after its lock");
    latency = seq_settled_time[seq_settled_count-1] - (seq_request_time + 100);
    $display("[%s] settled P-state shows %0d cycles after the lock", test_name, latency);

    for (int offset = -2; offset <= 3; offset++) begin
      longint lock_time, pin_time, now;
      int done_records, redirect_record;
      phase = $sformatf("current limit at completion%s", signed_text(offset));
      settle_low();
      raise_silent();
      lock_time = seq_request_time + 100;
      pin_time  = lock_time + latency - 2 + offset;
      fork
        lock_in(lock_time, pin_time + 10);
        begin
          do begin
            @(negedge clk);
            now = seq_time + 1;
            reg_ilim = now >= pin_time && now < pin_time + 4;
          end while (now < pin_time + 10);
          reg_ilim = 1'b0;
        end
      join
      fll_mute = 1'b0;
      wait_cycles(1500);
      wait_settled(20000);
      seq_watch = 1'b0;
      pop_records();
      expect_no_drops();
      expect_source_order();
      done_records = 0;
      for (int k = 0; k < seq_record_count; k++) begin
        if (seq_record_code[k] != EVT_DVFS_DONE || seq_record_time[k] < seq_request_time) continue;
        require(
            done_records < seq_settled_count &&
                seq_record_data[k] == seq_settled_value[done_records],
            $sformatf(
            "DVFS_DONE %0d with data %0d where the settled P-state moved to %0d",
            done_records,
            seq_record_data[k],
            done_records < seq_settled_count ? seq_settled_value[done_records] : -1
            ));
        done_records++;
      end
      redirect_record = find_record(EVT_REDIRECT, seq_request_time);
      $display(
          "[%s] offset %0d: command lowered %0d, settled changes %0d, DVFS_DONE %0d, REDIRECT %0d",
          test_name, offset, seq_command_drop_time, seq_settled_count, done_records,
          redirect_record >= 0 ? seq_record_time[redirect_record] : -1);
      require(done_records == seq_settled_count, $sformatf(
              "%0d DVFS_DONE records for %0d changes of the settled P-state",
              done_records,
              seq_settled_count
              ));
    end
  endtask

  // A table adoption whose ratio drop is locked one cycle before, in and after the cycle in which
  // its wait times out. A lock in the timeout cycle itself counts, so no LOCK_TMO follows it.
  task automatic test_adopt_at_timeout();
    start_common(1);
    tel_ready_pct = 100;
    activity_max  = 0;
    apb_write(ALB_DVFS_LOCK, SEQ_LOCK_TIMEOUT);
    apb_write(ALB_QOS_FLOOR, SEQ_ILIM_PSTATE);
    commit();
    wait_cycles(1200);
    wait_settled(20000);
    for (int offset = -1; offset <= 1; offset++) begin
      longint lock_time, timeout_time;
      int lock_record, adopt_record;
      phase = $sformatf("adoption lock at timeout%s", signed_text(offset));
      drain_log();
      seq_request_time = -1;
      seq_command_drop_time = -1;
      seq_settled_count = 0;
      seq_watch_ratio = 420;
      seq_watch = 1'b1;
      fll_mute = 1'b1;
      write_entry(SEQ_ILIM_PSTATE, 140, 420);
      commit();
      wait_request(3000);
      timeout_time = seq_request_time + SEQ_LOCK_TIMEOUT + 1;
      lock_time = seq_request_time + SEQ_LOCK_TIMEOUT + offset;
      lock_in(lock_time, timeout_time + 10);
      fll_mute  = 1'b0;
      seq_watch = 1'b0;
      wait_cycles(1500);
      wait_settled(20000);
      pop_records();
      expect_no_drops();
      expect_source_order();
      lock_record  = find_record(EVT_LOCK_TMO, seq_request_time);
      adopt_record = find_record(EVT_TABLE_ADOPT, seq_request_time);
      $display("[%s] offset %0d: request %0d, lock %0d, LOCK_TMO %0d, TABLE_ADOPT %0d", test_name,
               offset, seq_request_time, lock_time,
               lock_record >= 0 ? seq_record_time[lock_record] : -1,
               adopt_record >= 0 ? seq_record_time[adopt_record] : -1);
      require(adopt_record >= 0, "no TABLE_ADOPT record");
      if (offset <= 0) require(lock_record < 0, "LOCK_TMO after a lock that came in time");
      if (offset > 0) begin
        require(lock_record >= 0 && seq_record_time[lock_record] == timeout_time, $sformatf(
                "LOCK_TMO missing or not stamped %0d", timeout_time));
        require(adopt_record < 0 || seq_record_time[adopt_record] > timeout_time,
                "table adopted on a lock that came after the timeout");
      end
      write_entry(SEQ_ILIM_PSTATE, 140, 450);
      commit();
      wait_cycles(1200);
      wait_settled(20000);
    end
    require(adoptions >= 6, $sformatf("%0d table adoptions seen, expected 6", adoptions));
  endtask
