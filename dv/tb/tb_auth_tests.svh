  // AUTHENTICATED PATCH TABLE TESTS

  localparam logic [11:0] ALB_PATCH_VERSION = 12'h320;
  localparam logic [11:0] ALB_AUTH_CTRL = 12'h324;
  localparam logic [11:0] ALB_AUTH_FLOOR = 12'h328;
  localparam logic [11:0] ALB_AUTH_STATUS = 12'h32C;
  localparam logic [11:0] ALB_PATCH_TAG0 = 12'h340;
  localparam logic [31:0] ALB_AUTH_LOCK = 32'h1;
  localparam logic [31:0] ALB_ST_AUTH_FAIL = 32'h0800_0000;
  localparam int AUTH_EVT_FAIL = 8'h34;
  localparam int AUTH_EVT_SWITCH = 8'h32;
  localparam int AUTH_EVT_REVERT = 8'h33;

  // Cycles after the ARM access A
  localparam int AUTH_CRC_DUE = 264;
  localparam int AUTH_KEY_COPY = 265;
  localparam int AUTH_DUE = 4960;

  localparam logic [2:0] PROT_SECURE = 3'b000;
  localparam logic [2:0] PROT_NONSECURE = 3'b010;

  // AUTH_STATUS fields
  localparam int AST_REQUIRED = 0;
  localparam int AST_LOCK = 1;
  localparam int AST_KEY_VALID = 2;
  localparam int AST_RUNNING = 3;
  localparam int AST_FLAG = 4;
  localparam int RES_NONE = 0;
  localparam int RES_PASS = 1;
  localparam int RES_FAIL = 2;
  localparam int RSN_NONE = 0;
  localparam int RSN_TAG = 1;
  localparam int RSN_VERSION = 2;
  localparam int RSN_KEY = 3;

  // Requests that meet a check (auth_drop)
  localparam int DROP_CANCEL = 0;
  localparam int DROP_REVERT = 1;

  import "DPI-C" function void tb_auth_key_word(
    input int k,
    input int word
  );
  import "DPI-C" function void tb_auth_table_byte(
    input int index,
    input int value
  );
  import "DPI-C" function int tb_auth_tag_word(
    input int version,
    input int crc,
    input int k
  );

  import "DPI-C" function void alb_model_set_auth(
    input int required,
    input int key_valid,
    input int floor
  );
  import "DPI-C" function void alb_model_set_auth_key(
    input int k,
    input int word
  );
  import "DPI-C" function void alb_model_set_prot(input int prot);
  import "DPI-C" function int alb_model_active_bank();

  logic [255:0] auth_key_sent = '0;

  // Called every cycle before the model answers the access of the cycle and steps
  task automatic auth_model_inputs();
    alb_model_set_prot(int'(pprot));
    alb_model_set_auth(int'(auth_required), int'(auth_key_valid), int'(auth_floor));
    if (auth_key != auth_key_sent) begin
      for (int k = 0; k < 8; k++) alb_model_set_auth_key(k, int'(auth_key[255-32*k-:32]));
      auth_key_sent = auth_key;
    end
  endtask

  localparam int AUTH_SLOTS = 4;

  logic [7:0] auth_tables[AUTH_SLOTS][4096];  // tables as the testbench wrote or will write them
  logic [31:0] auth_crc[AUTH_SLOTS];
  logic [255:0] auth_key_good;  // key that the port holds unless a test changes it
  int auth_period_cycles = 1000;
  longint auth_arm_cycle = -1;  // model cycle of the latest ARM access that a test placed
  longint auth_arm_gtime = -1;  // and its i_gtime

  // SECRET SCAN
  // Every read is compared with the words of the key and of every tag that only the block has
  // computed. A hit is a leak, whatever the model says.
  logic [31:0] auth_secrets[$];
  logic auth_scan = 1'b0;
  int auth_scan_reads = 0;

  function automatic void auth_secret_add(input logic [255:0] value);
    for (int k = 0; k < 8; k++) auth_secrets.push_back(value[255-32*k-:32]);
  endfunction

  always @(posedge clk) begin
    if (auth_scan && rst_n && psel && penable && pready && !pwrite) begin
      auth_scan_reads++;
      foreach (auth_secrets[k])
      if (prdata === auth_secrets[k])
        invariant($sformatf("read of 0x%03h shows secret word 0x%08h", paddr, prdata));
    end
  end

  // BACKGROUND READS
  // Registers that the model predicts, the patch and authentication registers among them. None
  // pops the log, so the records that a test checks stay there for it.
  logic auth_traffic = 1'b0;
  logic [11:0] auth_traffic_addr[] = '{
      ALB_STATUS,
      ALB_LIVE,
      ALB_IRQ_EN,
      ALB_BUDGET_ACT,
      ALB_POWER_10US,
      ALB_CAP_STATE,
      ALB_EVT_COUNT,
      ALB_PATCH_STATUS,
      ALB_PATCH_ADDR,
      ALB_PATCH_CRC,
      ALB_PATCH_CRC_CALC,
      ALB_PATCH_VERSION,
      ALB_AUTH_CTRL,
      ALB_AUTH_FLOOR,
      ALB_AUTH_STATUS,
      ALB_AUTH_STATUS,
      ALB_PATCH_TAG0,
      ALB_PATCH_TAG0 + 12'h1C
  };

  initial begin
    logic [31:0] data;
    forever begin
      @(negedge clk);
      if (auth_traffic && rst_n) begin
        apb_read(auth_traffic_addr[$urandom_range(auth_traffic_addr.size()-1)], data);
        repeat ($urandom_range(8)) @(negedge clk);
      end
    end
  end

  // COVERAGE
  int cov_auth_result;
  int cov_auth_reason;

  covergroup cg_auth;
    result: coverpoint cov_auth_result {bins none = {0}; bins passed = {1}; bins failed = {2};}
    reason: coverpoint cov_auth_reason {
      bins none = {0}; bins tag = {1}; bins version = {2}; bins key = {3};
    }
  endgroup

  cg_auth cov_auth = new();

  always @(posedge clk) begin
    if (check_enable && rst_n && psel && penable && pready && !pwrite && paddr == ALB_AUTH_STATUS)
    begin
      cov_auth_result = int'(prdata[6:5]);
      cov_auth_reason = int'(prdata[9:8]);
      cov_auth.sample();
    end
  end

  // TABLES, TAGS AND KEYS
  function automatic logic [7:0] auth_entry(input int delta, input int throttle);
    logic [5:0] bits;
    bits = {1'b0, 2'(throttle), 3'(delta)};
    bits[5] = ^bits[4:0];
    return {2'b10, bits};
  endfunction

  // Valid entries move the proposal by two states, so a lookup of the wrong table shows in the
  // command at almost every index.
  task automatic auth_make_table(input int slot, input int valid_pct);
    logic [31:0] crc;
    for (int i = 0; i < 4096; i++) begin
      if ($urandom_range(99) < valid_pct)
        auth_tables[slot][i] = auth_entry($urandom_range(1) ? 2 : -2, $urandom_range(1));
      else auth_tables[slot][i] = 8'h00;
    end
    auth_crc[slot] = auth_table_crc(slot);
  endtask

  // Every entry valid and alike. No ROM entry has throttle 3, so with it a lookup of the table
  // and one of the ROM give different decisions.
  task automatic auth_fill_table(input int slot, input int delta, input int throttle);
    for (int i = 0; i < 4096; i++) auth_tables[slot][i] = auth_entry(delta, throttle);
    auth_crc[slot] = auth_table_crc(slot);
  endtask

  function automatic logic [31:0] auth_table_crc(input int slot);
    logic [31:0] crc = 32'hFFFFFFFF;
    for (int i = 0; i < 4096; i++) begin
      crc = crc ^ 32'(auth_tables[slot][i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic logic [255:0] auth_random_key();
    logic [255:0] key;
    for (int k = 0; k < 8; k++) begin
      logic [31:0] word;
      do word = $urandom(); while (word[31:24] == 8'h00 || word[31:24] == 8'hFF);
      key[255-32*k-:32] = word;
    end
    return key;
  endfunction

  // Tag of a table slot under a header and key, from the model's HMAC
  function automatic logic [255:0] auth_tag(input int slot, input logic [31:0] version,
                                            input logic [31:0] crc, input logic [255:0] key);
    logic [255:0] tag;
    for (int k = 0; k < 8; k++) tb_auth_key_word(k, int'(key[255-32*k-:32]));
    for (int i = 0; i < 4096; i++) tb_auth_table_byte(i, int'(auth_tables[slot][i]));
    for (int k = 0; k < 8; k++) tag[255-32*k-:32] = 32'(tb_auth_tag_word(int'(version), int'(crc), k));
    return tag;
  endfunction

  // The example of the specification's "Message and tag": key bytes equal to their index, every
  // entry 0, version 1
  task automatic auth_example_check();
    logic [255:0] key, expected;
    for (int b = 0; b < 32; b++) key[255-8*b-:8] = 8'(b);
    for (int i = 0; i < 4096; i++) auth_tables[0][i] = 8'h00;
    expected = {
      32'hB2014E79,
      32'h4C686BCD,
      32'h5571DD28,
      32'h6D3751B3,
      32'hD08110B1,
      32'hDD4110E7,
      32'h1D0B2286,
      32'hA0A2DAC6
    };
    require(auth_table_crc(0) == 32'hC71C0011, "CRC of the zero table differs from the example");
    require(auth_tag(0, 1, 32'hC71C0011, key) == expected,
            "tag of the specification's example differs");
  endtask

  function automatic logic [255:0] auth_good_tag(input int slot, input logic [31:0] version);
    return auth_tag(slot, version, auth_crc[slot], auth_key_good);
  endfunction

  // BUS HELPERS
  task automatic auth_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [2:0] prot, output logic [31:0] rdata, output logic err);
    apb_acquire();
    pprot = prot;
    apb_cycle(write, addr, wdata, 4'hF, rdata, err);
    pprot = PROT_NONSECURE;
    repeat ($urandom_range(2)) @(negedge clk);
    apb_busy = 1'b0;
  endtask

  // Access placed in the given model cycle. A placement that the bus cannot make fails the test.
  task automatic auth_access_at(input logic write, input logic [11:0] addr,
                                input logic [31:0] wdata, input logic [2:0] prot, input longint at,
                                output logic [31:0] rdata, output logic err);
    rdata = '0;
    err   = 1'b0;
    while (alb_model_cycle() < at - 12) @(negedge clk);
    apb_acquire();
    if (alb_model_cycle() > at - 2) begin
      require(1'b0, $sformatf("access of 0x%03h for cycle %0d placed late", addr, at));
      apb_busy = 1'b0;
      return;
    end
    while (alb_model_cycle() < at - 2) @(negedge clk);
    pprot = prot;
    apb_cycle(write, addr, wdata, 4'hF, rdata, err);
    pprot = PROT_NONSECURE;
    apb_busy = 1'b0;
  endtask

  task automatic auth_write_at(input logic [11:0] addr, input logic [31:0] data, input longint at);
    logic [31:0] rdata;
    logic err;
    auth_access_at(1'b1, addr, data, PROT_NONSECURE, at, rdata, err);
  endtask

  task automatic auth_read_at(input logic [11:0] addr, input longint at, output logic [31:0] data);
    logic err;
    auth_access_at(1'b0, addr, '0, PROT_NONSECURE, at, data, err);
  endtask

  // Strap and fuse floor presented from a model cycle on
  task automatic auth_pins_at(input longint at, input logic strap, input logic [31:0] fuse);
    wait_model_cycle(at);
    require(alb_model_cycle() == at, $sformatf("pins for cycle %0d placed late", at));
    auth_required = strap;
    auth_floor = fuse;
  endtask

  task automatic auth_secure_write(input logic [11:0] addr, input logic [31:0] data,
                                   output logic err);
    logic [31:0] rdata;
    auth_access(1'b1, addr, data, PROT_SECURE, rdata, err);
  endtask

  // Write that must be accepted or refused as the test says
  task automatic auth_write_expect(input logic [11:0] addr, input logic [31:0] data,
                                   input logic [2:0] prot, input logic refused, input string what);
    logic [31:0] rdata;
    logic err;
    auth_access(1'b1, addr, data, prot, rdata, err);
    require(err === refused, $sformatf("%s: write of 0x%08h to 0x%03h %s", what, data, addr,
                                       refused ? "accepted" : "refused"));
  endtask

  task automatic auth_lock();
    auth_write_expect(ALB_AUTH_CTRL, ALB_AUTH_LOCK, PROT_SECURE, 1'b0, "LOCK");
  endtask

  // Fills the inactive bank with a table slot, back to back
  task automatic auth_load(input int slot);
    logic [31:0] rdata;
    logic err;
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_ADDR_RST);
    apb_acquire();
    for (int w = 0; w < 256; w++) begin
      for (int lane = 0; lane < 4; lane++) begin
        apb_cycle(1'b1, ALB_PATCH_DATA, {
                  auth_tables[slot][w*16+lane*4+3],
                  auth_tables[slot][w*16+lane*4+2],
                  auth_tables[slot][w*16+lane*4+1],
                  auth_tables[slot][w*16+lane*4]
                  }, 4'hF, rdata, err);
        require(!err, $sformatf("PATCH_DATA write %0d of the load refused", 4 * w + lane));
      end
    end
    apb_busy = 1'b0;
  endtask

  // Rewrites the one word of the inactive bank that holds an entry
  task automatic auth_load_word(input int slot, input int entry);
    int w = entry / 16;
    apb_write(ALB_PATCH_ADDR, 32'(w));
    for (int lane = 0; lane < 4; lane++)
    apb_write(ALB_PATCH_DATA, {
              auth_tables[slot][w*16+lane*4+3],
              auth_tables[slot][w*16+lane*4+2],
              auth_tables[slot][w*16+lane*4+1],
              auth_tables[slot][w*16+lane*4]
              });
  endtask

  task automatic auth_header(input logic [31:0] version, input logic [31:0] crc,
                             input logic [255:0] tag);
    apb_write(ALB_PATCH_VERSION, version);
    apb_write(ALB_PATCH_CRC, crc);
    for (int k = 0; k < 8; k++) apb_write(ALB_PATCH_TAG0 + 12'(4 * k), tag[255-32*k-:32]);
  endtask

  task automatic auth_good_header(input int slot, input logic [31:0] version);
    auth_header(version, auth_crc[slot], auth_good_tag(slot, version));
  endtask

  // ARM placed in a model cycle, at least some cycles ahead
  task automatic auth_arm_at(input longint at);
    arm_time = -1;
    auth_write_at(ALB_PATCH_CTRL, ALB_PATCH_ARM, at);
    require(arm_time >= 0, $sformatf("ARM for cycle %0d not seen", at));
    auth_arm_cycle = at;
    auth_arm_gtime = arm_time;
  endtask

  task automatic auth_arm();
    auth_arm_at(alb_model_cycle() + 20);
  endtask

  // First period boundary at or after a model cycle
  function automatic longint auth_boundary_from(input longint at);
    longint last = alb_model_last_boundary();
    if (at <= last) return last - auth_period_cycles * ((last - at) / auth_period_cycles);
    return last + auth_period_cycles * ((at - last + auth_period_cycles - 1) / auth_period_cycles);
  endfunction

  // ARM placed so that the tag result shows in the given cycle of a period
  task automatic auth_arm_result_at(input int offset);
    longint boundary = auth_boundary_from(alb_model_cycle() + 40 + AUTH_DUE - offset);
    auth_arm_at(boundary - AUTH_DUE + offset);
  endtask

  // AUTH_STATUS read shortly before the tag result and in the result cycle. Placed accesses are
  // at least three cycles apart.
  task automatic auth_expect_result(input int result, input int reason);
    logic [31:0] previous, after;
    longint a = auth_arm_cycle;
    auth_read_at(ALB_AUTH_STATUS, a + AUTH_DUE - 3, previous);
    auth_read_at(ALB_AUTH_STATUS, a + AUTH_DUE, after);
    require(previous[AST_RUNNING] == 1'b1, $sformatf(
            "AUTH_STATUS 0x%08h in A+%0d, tag check not running", previous, AUTH_DUE - 3));
    require(previous[6:5] == 2'(RES_NONE), $sformatf(
            "AUTH_STATUS 0x%08h in A+%0d, a result shows early", previous, AUTH_DUE - 3));
    require(after[AST_RUNNING] == 1'b0 && after[6:5] == 2'(result), $sformatf(
            "AUTH_STATUS 0x%08h in A+%0d, expected result %0d", after, AUTH_DUE, result));
    if (result == RES_FAIL)
      require(after[9:8] == 2'(reason), $sformatf(
              "AUTH_STATUS 0x%08h in A+%0d, expected reason %0d", after, AUTH_DUE, reason));
  endtask

  // Pops the log into the record list. Records keep coming while the sequencer moves, so a
  // record that the model holds after two empty reads is waited for a little before it counts
  // as missing.
  task automatic auth_pop_records();
    logic [31:0] low, high;
    int empty = 0;
    seq_record_count = 0;
    for (int k = 0; k < 600 && (empty < 2 || alb_model_evt_pending() != 0 && k < 400); k++) begin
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

  // Records since the latest ARM: AUTH_FAIL, PATCH_SWITCH and PATCH_REVERT as expected. A CRC-only
  // check passes with due set to AUTH_CRC_DUE.
  task automatic auth_expect_records(input int reason, input logic [31:0] version,
                                     input logic switched, input int due = AUTH_DUE);
    int fail_record, switch_record;
    longint offset = auth_arm_gtime - auth_arm_cycle;
    longint boundary = auth_boundary_from(auth_arm_cycle + due + 1);
    auth_pop_records();
    fail_record   = find_record(AUTH_EVT_FAIL, auth_arm_gtime);
    switch_record = find_record(AUTH_EVT_SWITCH, auth_arm_gtime);
    if (reason == RSN_NONE) begin
      require(fail_record < 0, "AUTH_FAIL logged for a check that passed");
    end else begin
      require(fail_record >= 0, "no AUTH_FAIL record");
      if (fail_record >= 0) begin
        require(seq_record_time[fail_record] == auth_arm_gtime + AUTH_DUE, $sformatf(
                "AUTH_FAIL stamped %0d, expected A+%0d = %0d", seq_record_time[fail_record],
                AUTH_DUE, auth_arm_gtime + AUTH_DUE));
        require(seq_record_data[fail_record] == int'({4'(reason), version[11:0]}), $sformatf(
                "AUTH_FAIL data 0x%04h, expected reason %0d version 0x%03h",
                seq_record_data[fail_record], reason, version[11:0]));
      end
    end
    if (switched) begin
      require(switch_record >= 0, "no PATCH_SWITCH record");
      if (switch_record >= 0)
        require(seq_record_time[switch_record] == boundary + offset + 1, $sformatf(
                "PATCH_SWITCH stamped %0d, expected B+1 = %0d", seq_record_time[switch_record],
                boundary + offset + 1));
    end else begin
      require(switch_record < 0, "PATCH_SWITCH logged for a table that must not switch");
    end
  endtask

  // A full check of the inactive bank: ARM, result, records after the boundary that would switch
  task automatic auth_check(input int result, input int reason, input logic [31:0] version);
    auth_arm();
    auth_expect_result(result, reason);
    wait_model_cycle(auth_boundary_from(auth_arm_cycle + AUTH_DUE + 1) + 20);
    auth_expect_records(result == RES_PASS ? RSN_NONE : reason, version, result == RES_PASS);
  endtask

  task automatic auth_status(output logic [31:0] data);
    apb_read(ALB_AUTH_STATUS, data);
  endtask

  task automatic patch_status_expect(input logic active, input int bank, input string what);
    logic [31:0] data;
    apb_read(ALB_PATCH_STATUS, data);
    require(data[2] == active && (!active || data[3] == 1'(bank)), $sformatf(
            "%s: PATCH_STATUS 0x%08h, expected %s", what, data,
            active ? $sformatf("bank %0d active", bank) : "the ROM in use"));
  endtask

  task automatic auth_read_regs();
    logic [31:0] data;
    apb_read(ALB_AUTH_STATUS, data);
    apb_read(ALB_AUTH_CTRL, data);
    apb_read(ALB_AUTH_FLOOR, data);
    apb_read(ALB_PATCH_VERSION, data);
    for (int k = 0; k < 8; k++) apb_read(ALB_PATCH_TAG0 + 12'(4 * k), data);
    apb_read(ALB_PATCH_STATUS, data);
  endtask

  // Every address of the map, EVT_LO included, back to back
  task automatic auth_read_every_address();
    logic [31:0] data;
    logic err;
    apb_acquire();
    for (int a = 0; a < 'h1000; a += 4) apb_cycle(1'b0, 12'(a), '0, 4'h0, data, err);
    apb_busy = 1'b0;
  endtask

  // RESET AND START
  // Strap and fuse floor take new values in the second reset cycle. The first access after reset
  // has its setup phase in the first cycle out of reset and its access cycle two cycles later.
  longint auth_released_at = -1;  // model cycle of the first cycle after the latest reset
  event auth_released;
  logic [31:0] auth_reset_rdata;  // PRDATA of the first access after it

  task automatic auth_reset(input int cycles, input logic strap, input logic [31:0] fuse,
                            input logic write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [2:0] prot);
    longint start;
    traffic = 1'b0;
    auth_traffic = 1'b0;
    apb_acquire();
    @(negedge clk);
    rst_n   <= 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
    auth_required = strap;
    auth_floor    = fuse;
    repeat (cycles) @(negedge clk);
    rst_n  <= 1'b1;
    psel   <= 1'b1;
    pwrite <= write;
    paddr  <= addr;
    pwdata <= data;
    pstrb  <= write ? 4'hF : 4'h0;
    pprot = prot;
    start = cycle;
    auth_released_at = alb_model_cycle();
    ->auth_released;
    @(negedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    auth_reset_rdata = prdata;
    require(cycle - start == 2, $sformatf(
            "first access after reset completed %0d cycles after setup, expected 2", cycle - start
            ));
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pprot = PROT_NONSECURE;
    apb_busy = 1'b0;
  endtask

  // PERIOD returns to its reset value with the reset, so it is written again before the sync
  task automatic auth_boot();
    int steps = auth_period_cycles / 1000;
    wait_cycles(10);
    if (steps != 4) apb_write(ALB_PERIOD, steps);
    wait_cycles(20);
    pulse_sync();
    wait_boot();
  endtask

  task automatic auth_start(input int period, input logic strap, input logic [31:0] fuse);
    auth_key_good = auth_random_key();
    auth_key = auth_key_good;
    auth_key_valid = 1'b1;
    auth_required = strap;
    auth_floor = fuse;
    auth_secret_add(auth_key_good);
    auth_scan = 1'b1;
    auth_example_check();
    auth_period_cycles = 1000 * period;
    start_common(period);
    tel_ready_pct = 100;
  endtask

  // END TO END
  // Two authentic tables switch in turn and raise the floor, one below the floor is refused and
  // one at the floor passes.
  task automatic test_auth_pass();
    logic [31:0] data;
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    for (int slot = 0; slot < 3; slot++) auth_make_table(slot, 60);

    phase = "version 1 in bank 0";
    auth_load(0);
    auth_good_header(0, 1);
    auth_check(RES_PASS, RSN_NONE, 1);
    patch_status_expect(1'b1, 0, phase);
    auth_status(data);
    require(data[AST_FLAG] && data[AST_REQUIRED] && data[AST_KEY_VALID], $sformatf(
            "AUTH_STATUS 0x%08h after the switch of an authentic table", data));
    apb_read(ALB_AUTH_FLOOR, data);
    require(data == 1, $sformatf("AUTH_FLOOR %0d after the switch of version 1", data));
    wait_cycles(3000);

    phase = "version 5 in bank 1";
    auth_load(1);
    auth_good_header(1, 5);
    auth_check(RES_PASS, RSN_NONE, 5);
    patch_status_expect(1'b1, 1, phase);
    apb_read(ALB_AUTH_FLOOR, data);
    require(data == 5, $sformatf("AUTH_FLOOR %0d after the switch of version 5", data));
    wait_cycles(3000);

    phase = "version 4 below the floor";
    auth_load(2);
    auth_good_header(2, 4);
    auth_check(RES_FAIL, RSN_VERSION, 4);
    patch_status_expect(1'b1, 1, phase);
    apb_read(ALB_PATCH_STATUS, data);
    require(!data[4] && data[6], $sformatf("PATCH_STATUS 0x%08h after a refused version", data));
    wait_cycles(2000);

    phase = "version 5 at the floor";
    auth_good_header(2, 5);
    auth_check(RES_PASS, RSN_NONE, 5);
    patch_status_expect(1'b1, 0, phase);
    auth_status(data);
    require(data[23:16] == 8'd1 && data[9:8] == 2'(RSN_VERSION), $sformatf(
            "AUTH_STATUS 0x%08h, expected one failure with reason VERSION", data));
    wait_cycles(3000);
  endtask

  // REFUSALS
  // One table in the inactive bank, checked under a wrong tag, header fields, key and one
  // flipped bit, then passed under its own header.
  task automatic test_auth_refuse();
    logic [31:0] data;
    logic [255:0] good, tag;
    int entry, bit_index;
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    apb_write(ALB_IRQ_EN, ALB_ST_AUTH_FAIL);
    auth_make_table(0, 60);
    auth_load(0);
    good = auth_good_tag(0, 3);

    phase = "one bit of the tag";
    tag = good;
    tag[$urandom_range(255)] ^= 1'b1;
    auth_header(3, auth_crc[0], tag);
    auth_check(RES_FAIL, RSN_TAG, 3);

    phase = "version in the header";
    auth_header(4, auth_crc[0], good);
    auth_check(RES_FAIL, RSN_TAG, 4);

    phase = "CRC in the header";
    tag = auth_tag(0, 3, auth_crc[0] ^ (32'h1 << $urandom_range(31)), auth_key_good);
    auth_header(3, auth_crc[0], tag);
    auth_check(RES_FAIL, RSN_TAG, 3);

    phase = "one bit of the key";
    tag = auth_tag(0, 3, auth_crc[0], auth_key_good ^ (256'h1 << $urandom_range(255)));
    auth_header(3, auth_crc[0], tag);
    auth_check(RES_FAIL, RSN_TAG, 3);

    // The CRC register follows the flipped bit, so only the tag can refuse it
    phase = "one bit of the table";
    entry = $urandom_range(4095);
    bit_index = $urandom_range(7);
    auth_tables[0][entry][bit_index] ^= 1'b1;
    auth_load_word(0, entry);
    auth_header(3, auth_table_crc(0), good);
    auth_check(RES_FAIL, RSN_TAG, 3);
    patch_status_expect(1'b0, 0, "after five refusals");
    apb_read(ALB_PATCH_STATUS, data);
    require(!data[4], "fallback set by a refused tag");
    auth_status(data);
    require(data[23:16] == 8'd5 && data[9:8] == 2'(RSN_TAG), $sformatf(
            "AUTH_STATUS 0x%08h after five refusals for the tag", data));
    apb_write(ALB_STATUS, ALB_ST_AUTH_FAIL);

    phase = "table restored";
    auth_tables[0][entry][bit_index] ^= 1'b1;
    auth_load_word(0, entry);
    auth_header(3, auth_crc[0], good);
    auth_check(RES_PASS, RSN_NONE, 3);
    patch_status_expect(1'b1, 0, phase);
    wait_cycles(3000);
  endtask

  // KEY COPY
  // The key and its valid bit count only in A+265: invalid there fails with KEY, invalid or
  // another key everywhere else passes. KEY wins over TAG, TAG over VERSION.
  task automatic key_window(input longint from, input longint to, input logic valid,
                            input logic [255:0] key);
    wait_model_cycle(from);
    auth_key_valid = valid;
    auth_key = key;
    wait_model_cycle(to + 1);
    auth_key_valid = 1'b1;
    auth_key = auth_key_good;
  endtask

  task automatic cancel_pending();
    logic [31:0] data;
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_CANCEL);
    apb_read(ALB_PATCH_STATUS, data);
    require(data[1:0] == 2'(PATCH_IDLE), $sformatf(
            "PATCH_STATUS 0x%08h after CANCEL of a pending switch", data));
  endtask

  task automatic test_auth_key();
    logic [31:0] data;
    logic [255:0] good, other;
    longint a;
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_load(0);
    good  = auth_good_tag(0, 2);
    other = auth_random_key();
    auth_secret_add(other);
    auth_header(2, auth_crc[0], good);

    phase = "key invalid in A+265 only";
    a = alb_model_cycle() + 30;
    fork
      auth_arm_at(a);
      key_window(a + AUTH_KEY_COPY, a + AUTH_KEY_COPY, 1'b0, auth_key_good);
    join
    auth_expect_result(RES_FAIL, RSN_KEY);
    wait_cycles(100);
    auth_expect_records(RSN_KEY, 2, 1'b0);

    phase = "key invalid in A+264 and from A+266";
    a = alb_model_cycle() + 30;
    fork
      auth_arm_at(a);
      key_window(a + AUTH_KEY_COPY - 1, a + AUTH_KEY_COPY - 1, 1'b0, auth_key_good);
      key_window(a + AUTH_KEY_COPY + 1, a + 2000, 1'b0, auth_key_good);
    join
    auth_expect_result(RES_PASS, RSN_NONE);
    cancel_pending();

    phase = "another key outside A+265";
    a = alb_model_cycle() + 30;
    fork
      auth_arm_at(a);
      begin
        key_window(a - 5, a + AUTH_KEY_COPY - 1, 1'b1, other);
        key_window(a + AUTH_KEY_COPY + 1, a + 3000, 1'b1, other);
      end
    join
    auth_expect_result(RES_PASS, RSN_NONE);
    cancel_pending();

    phase = "another key in A+265";
    a = alb_model_cycle() + 30;
    fork
      auth_arm_at(a);
      key_window(a + AUTH_KEY_COPY, a + AUTH_KEY_COPY, 1'b1, other);
    join
    auth_expect_result(RES_FAIL, RSN_TAG);

    // Precedence, with the floor above the version
    phase = "version below the floor";
    auth_write_expect(ALB_AUTH_FLOOR, 9, PROT_SECURE, 1'b0, phase);
    auth_check(RES_FAIL, RSN_VERSION, 2);

    phase = "version below the floor and a wrong tag";
    auth_header(2, auth_crc[0], ~good);
    auth_check(RES_FAIL, RSN_TAG, 2);

    phase = "version below the floor, a wrong tag and the key invalid";
    a = alb_model_cycle() + 30;
    fork
      auth_arm_at(a);
      key_window(a + AUTH_KEY_COPY, a + AUTH_KEY_COPY, 1'b0, auth_key_good);
    join
    auth_expect_result(RES_FAIL, RSN_KEY);
    wait_cycles(100);
    auth_expect_records(RSN_KEY, 2, 1'b0);
    auth_status(data);
    require(data[23:16] == 8'd5, $sformatf("failure count %0d, expected 5", data[23:16]));

    phase = "key invalid while idle";
    auth_key_valid = 1'b0;
    wait_cycles(50);
    auth_status(data);
    require(!data[AST_KEY_VALID], $sformatf("AUTH_STATUS 0x%08h with the key invalid", data));
    auth_key_valid = 1'b1;
    wait_cycles(50);
    auth_status(data);
    require(data[AST_KEY_VALID], $sformatf("AUTH_STATUS 0x%08h with the key valid", data));
  endtask

  // CANCEL AND REVERT AGAINST THE CHECK
  // Each request is written in one cycle of a check of an authentic table: the last cycle that
  // drops the CRC part, the first that lets the CRC result show, the key copy and its
  // neighbours, the last cycle that drops the tag check and the first that comes too late.
  task automatic test_auth_drop();
    int offsets[] = '{AUTH_CRC_DUE - 2, AUTH_CRC_DUE - 1, AUTH_CRC_DUE, AUTH_KEY_COPY,
                      AUTH_KEY_COPY + 1, AUTH_DUE - 2, AUTH_DUE - 1};
    logic [31:0] data;
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_load(0);
    auth_good_header(0, 1);
    for (int kind = DROP_CANCEL; kind <= DROP_REVERT; kind++) begin
      foreach (offsets[k]) begin
        logic late = offsets[k] == AUTH_DUE - 1;
        logic [31:0] request = kind == DROP_CANCEL ? ALB_PATCH_CANCEL : ALB_PATCH_REVERT;
        phase = $sformatf("%s in A+%0d", kind == DROP_CANCEL ? "CANCEL" : "REVERT", offsets[k]);
        wait_offset(100);
        auth_pop_records();
        auth_arm();
        auth_write_at(ALB_PATCH_CTRL, request, auth_arm_cycle + offsets[k]);
        if (offsets[k] >= AUTH_CRC_DUE && !late) begin
          auth_read_at(ALB_AUTH_STATUS, auth_arm_cycle + offsets[k] + 3, data);
          require(!data[AST_RUNNING] && data[6:5] == 2'(RES_NONE), $sformatf(
                  "AUTH_STATUS 0x%08h three cycles after the request", data));
          apb_read(ALB_PATCH_STATUS, data);
          require(data[1:0] != 2'(PATCH_CHECKING), $sformatf(
                  "PATCH_STATUS 0x%08h after the request", data));
        end
        if (late) begin
          auth_read_at(ALB_AUTH_STATUS, auth_arm_cycle + AUTH_DUE + 2, data);
          require(data[6:5] == 2'(RES_PASS), $sformatf(
                  "AUTH_STATUS 0x%08h in A+%0d after a request that came too late", data,
                  AUTH_DUE + 2));
        end
        wait_model_cycle(auth_boundary_from(auth_arm_cycle + AUTH_DUE + 1) + 20);
        auth_status(data);
        require(!data[AST_RUNNING] && (late || data[6:5] == 2'(RES_NONE)), $sformatf(
                "AUTH_STATUS 0x%08h after the request", data));
        require(data[23:16] == 8'd0, "failure counted for a dropped check");
        auth_expect_records(RSN_NONE, 1, 1'b0);
        patch_status_expect(1'b0, 0, phase);
      end
    end
  endtask

  // ARM IN A BOUNDARY CYCLE
  // LOCK makes authentication required. Two authentic tables of one version switch in turn,
  // armed in a boundary cycle and its neighbours, and so that the tag result shows one cycle
  // before, in and one cycle after a boundary.
  task automatic test_auth_arm_boundary();
    int offsets[] = '{0, -1, 1, 39, 40, 41};
    logic [31:0] data;
    int slot = 0;
    auth_start(1, 1'b0, 0);
    auth_traffic = 1'b1;
    auth_lock();
    auth_status(data);
    require(data[AST_REQUIRED] && data[AST_LOCK], $sformatf(
            "AUTH_STATUS 0x%08h after LOCK with the strap low", data));
    auth_make_table(0, 60);
    auth_make_table(1, 60);
    auth_load(0);
    auth_good_header(0, 6);
    auth_check(RES_PASS, RSN_NONE, 6);
    auth_load(1);
    slot = 1;
    foreach (offsets[k]) begin
      longint boundary;
      phase = $sformatf("ARM in B%s", signed_text(offsets[k]));
      auth_good_header(slot, 6);
      boundary = alb_model_last_boundary() + 2 * auth_period_cycles;
      auth_arm_at(boundary + offsets[k]);
      auth_expect_result(RES_PASS, RSN_NONE);
      wait_model_cycle(auth_boundary_from(auth_arm_cycle + AUTH_DUE + 1) + 20);
      auth_expect_records(RSN_NONE, 6, 1'b1);
      patch_status_expect(1'b1, slot, phase);
      slot ^= 1;
    end
  endtask

  // LOCKED REGISTERS
  // Writes of every register that a check with the tag check locks, in its CRC part, in its tag
  // part and with its switch pending: each refused, secure or not, leaving the register as it was.
  task automatic locked_writes(input string when, input logic short_list);
    logic [31:0] data;
    logic [11:0] addrs[$];
    addrs.push_back(ALB_PATCH_DATA);
    addrs.push_back(ALB_PATCH_ADDR);
    addrs.push_back(ALB_PATCH_CRC);
    addrs.push_back(ALB_PATCH_VERSION);
    addrs.push_back(ALB_PATCH_TAG0);
    if (short_list) addrs.push_back(ALB_PATCH_TAG0 + 12'h1C);
    else for (int k = 1; k < 8; k++) addrs.push_back(ALB_PATCH_TAG0 + 12'(4 * k));
    foreach (addrs[k]) begin
      logic [31:0] previous;
      if (addrs[k] != ALB_PATCH_DATA) apb_read(addrs[k], previous);
      auth_write_expect(addrs[k], $urandom(), PROT_NONSECURE, 1'b1, when);
      if (!short_list) auth_write_expect(addrs[k], $urandom(), PROT_SECURE, 1'b1, when);
      if (addrs[k] != ALB_PATCH_DATA) begin
        apb_read(addrs[k], data);
        require(data == previous, $sformatf(
                "%s: 0x%03h reads 0x%08h after a refused write, was 0x%08h", when, addrs[k], data,
                previous));
      end
    end
    auth_write_expect(ALB_PATCH_CTRL, ALB_PATCH_ARM, PROT_NONSECURE, 1'b1, when);
  endtask

  task automatic test_auth_locked_writes();
    logic [31:0] data;
    logic [255:0] good;
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_load(0);
    good = auth_good_tag(0, 1);
    auth_good_header(0, 1);

    // The result shows early in a period, so the switch stays pending for most of it
    auth_traffic = 1'b0;
    auth_arm_result_at(60);
    phase = "writes in the CRC part";
    locked_writes(phase, 1'b1);
    require(alb_model_cycle() < auth_arm_cycle + AUTH_CRC_DUE, "writes did not fit the CRC part");
    auth_traffic = 1'b1;

    phase = "writes in the tag part";
    wait_model_cycle(auth_arm_cycle + 1000);
    locked_writes(phase, 1'b0);
    auth_write_expect(ALB_AUTH_CTRL, ALB_AUTH_LOCK, PROT_SECURE, 1'b0, "LOCK in the tag part");
    auth_expect_result(RES_PASS, RSN_NONE);

    phase = "writes with the switch pending";
    locked_writes(phase, 1'b0);
    apb_read(ALB_PATCH_STATUS, data);
    require(data[1:0] == 2'(PATCH_SWITCH_PENDING), $sformatf(
            "PATCH_STATUS 0x%08h after the writes with the switch pending", data));
    wait_model_cycle(auth_boundary_from(auth_arm_cycle + AUTH_DUE + 1) + 20);
    auth_expect_records(RSN_NONE, 1, 1'b1);

    phase = "writes after the switch";
    auth_write_expect(ALB_PATCH_CRC, 32'h1234_5678, PROT_NONSECURE, 1'b0, phase);
    auth_write_expect(ALB_PATCH_VERSION, 32'h2, PROT_NONSECURE, 1'b0, phase);
    for (int k = 0; k < 8; k++)
    auth_write_expect(ALB_PATCH_TAG0 + 12'(4 * k), $urandom(), PROT_NONSECURE, 1'b0, phase);
    auth_write_expect(ALB_PATCH_ADDR, 32'h5, PROT_NONSECURE, 1'b0, phase);
    auth_read_regs();

    // A check that fails opens the registers at its result
    phase = "writes in a check that will fail";
    auth_make_table(1, 60);
    auth_load(1);
    auth_header(1, auth_crc[1], good);
    auth_arm();
    wait_model_cycle(auth_arm_cycle + 2000);
    locked_writes(phase, 1'b0);
    auth_expect_result(RES_FAIL, RSN_TAG);
    phase = "writes after a refusal";
    auth_write_expect(ALB_PATCH_VERSION, 32'h3, PROT_NONSECURE, 1'b0, phase);
    auth_write_expect(ALB_PATCH_TAG0, 32'h0, PROT_NONSECURE, 1'b0, phase);
    auth_write_expect(ALB_PATCH_CRC, 32'h0, PROT_NONSECURE, 1'b0, phase);
    auth_write_expect(ALB_PATCH_ADDR, 32'h0, PROT_NONSECURE, 1'b0, phase);
    wait_cycles(1200);
  endtask

  // PATCH_CRC IN A CHECK WITHOUT AUTHENTICATION
  // With the strap low and no LOCK, PATCH_CRC, PATCH_VERSION and PATCH_TAGk stay writable in a
  // check, and the CRC is compared as it stands at the result.
  task automatic test_auth_crc_only_write();
    logic [31:0] data;
    logic err;
    auth_start(1, 1'b0, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_make_table(1, 60);

    phase = "PATCH_CRC corrected in A+10";
    auth_load(0);
    auth_header(0, ~auth_crc[0], '0);
    auth_arm();
    auth_access_at(1'b1, ALB_PATCH_CRC, auth_crc[0], PROT_NONSECURE, auth_arm_cycle + 10, data,
                   err);
    require(err === 1'b0, "PATCH_CRC write in A+10 of a CRC-only check refused");
    auth_write_expect(ALB_PATCH_VERSION, 32'h77, PROT_NONSECURE, 1'b0, phase);
    auth_write_expect(ALB_PATCH_TAG0 + 12'h8, 32'h5A5A_0001, PROT_NONSECURE, 1'b0, phase);
    auth_read_at(ALB_PATCH_STATUS, auth_arm_cycle + AUTH_CRC_DUE, data);
    require(data[5], $sformatf(
            "PATCH_STATUS 0x%08h in A+264, the corrected CRC did not match", data));
    auth_read_at(ALB_AUTH_STATUS, auth_arm_cycle + AUTH_KEY_COPY + 2, data);
    require(!data[AST_RUNNING] && !data[AST_REQUIRED], $sformatf(
            "AUTH_STATUS 0x%08h in a check without authentication", data));
    wait_model_cycle(auth_boundary_from(auth_arm_cycle + AUTH_CRC_DUE + 1) + 20);
    patch_status_expect(1'b1, 0, phase);
    wait_cycles(2000);

    phase = "PATCH_CRC spoiled in A+200";
    auth_load(1);
    auth_header(0, auth_crc[1], '0);
    auth_arm();
    auth_access_at(1'b1, ALB_PATCH_CRC, auth_crc[1] ^ 32'h8000_0000, PROT_NONSECURE,
                   auth_arm_cycle + 200, data, err);
    require(err === 1'b0, "PATCH_CRC write in A+200 of a CRC-only check refused");
    auth_read_at(ALB_PATCH_STATUS, auth_arm_cycle + AUTH_CRC_DUE, data);
    require(data[6] && data[4], $sformatf(
            "PATCH_STATUS 0x%08h in A+264, the spoiled CRC matched or no fallback", data));
    wait_cycles(3000);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_REVERT);
    wait_cycles(2000);
    auth_status(data);
    require(data[23:16] == 0 && data[6:5] == 2'(RES_NONE), $sformatf(
            "AUTH_STATUS 0x%08h after CRC-only checks", data));
  endtask

  // SECURE REGISTERS
  task automatic test_auth_secure();
    logic [31:0] data;
    logic err;
    auth_start(1, 1'b0, 0);
    auth_traffic = 1'b1;

    phase = "non-secure AUTH_CTRL and AUTH_FLOOR";
    auth_write_expect(ALB_AUTH_CTRL, ALB_AUTH_LOCK, PROT_NONSECURE, 1'b1, phase);
    auth_write_expect(ALB_AUTH_CTRL, ALB_AUTH_LOCK, 3'b111, 1'b1, phase);
    auth_write_expect(ALB_AUTH_FLOOR, 32'h10, PROT_NONSECURE, 1'b1, phase);
    auth_write_expect(ALB_AUTH_FLOOR, 32'h10, 3'b011, 1'b1, phase);
    auth_status(data);
    require(!data[AST_LOCK] && !data[AST_REQUIRED], $sformatf(
            "AUTH_STATUS 0x%08h after non-secure LOCK writes", data));
    apb_read(ALB_AUTH_FLOOR, data);
    require(data == 0, $sformatf("AUTH_FLOOR 0x%08h after non-secure writes", data));

    phase = "secure AUTH_FLOOR";
    auth_write_expect(ALB_AUTH_FLOOR, 32'h10, 3'b101, 1'b0, phase);
    auth_write_expect(ALB_AUTH_FLOOR, 32'h0F, PROT_SECURE, 1'b1, "lower AUTH_FLOOR");
    auth_write_expect(ALB_AUTH_FLOOR, 32'h10, PROT_SECURE, 1'b0, "equal AUTH_FLOOR");
    auth_write_expect(ALB_AUTH_FLOOR, 32'h8000_0000, PROT_SECURE, 1'b0, phase);
    auth_write_expect(ALB_AUTH_FLOOR, 32'h10, PROT_SECURE, 1'b1, "lower AUTH_FLOOR");
    auth_write_expect(ALB_AUTH_FLOOR, 32'h7FFF_FFFF, PROT_NONSECURE, 1'b1, phase);
    apb_read(ALB_AUTH_FLOOR, data);
    require(data == 32'h8000_0000, $sformatf("AUTH_FLOOR 0x%08h, expected 0x80000000", data));

    phase = "AUTH_STATUS written";
    auth_access(1'b1, ALB_AUTH_STATUS, 32'hFFFF_FFFF, PROT_SECURE, data, err);
    auth_status(data);

    phase = "secure LOCK";
    auth_write_expect(ALB_AUTH_CTRL, 32'h0, PROT_SECURE, 1'b0, phase);
    auth_status(data);
    require(!data[AST_LOCK], "LOCK set by a write of 0");

    // LOCK three cycles before the ARM, so the check includes the tag check
    phase = "LOCK in the access before the ARM";
    auth_make_table(0, 60);
    auth_load(0);
    auth_good_header(0, 32'h8000_0000);
    auth_traffic = 1'b0;
    auth_access_at(1'b1, ALB_AUTH_CTRL, ALB_AUTH_LOCK, 3'b100, alb_model_cycle() + 20, data, err);
    require(err === 1'b0, "secure LOCK refused");
    auth_arm_at(alb_model_cycle() + 2);
    auth_read_at(ALB_AUTH_STATUS, auth_arm_cycle + 3, data);
    require(data[AST_LOCK] && data[AST_REQUIRED] && data[AST_RUNNING], $sformatf(
            "AUTH_STATUS 0x%08h in A+3 of an ARM after LOCK", data));
    auth_access_at(1'b1, ALB_PATCH_CRC, 32'h0, PROT_NONSECURE, auth_arm_cycle + 10, data, err);
    require(err === 1'b1, "PATCH_CRC written in a check that LOCK made a tag check");
    auth_traffic = 1'b1;
    auth_write_expect(ALB_AUTH_CTRL, 32'h0, PROT_SECURE, 1'b0, "LOCK cleared");
    auth_write_expect(ALB_AUTH_CTRL, ALB_AUTH_LOCK, PROT_SECURE, 1'b0, "LOCK again");
    apb_read(ALB_AUTH_CTRL, data);
    require(data[0], "LOCK cleared by a write of 0");
    auth_write_expect(ALB_AUTH_CTRL, 32'h0, PROT_NONSECURE, 1'b1, phase);
    auth_expect_result(RES_PASS, RSN_NONE);
    wait_model_cycle(auth_boundary_from(auth_arm_cycle + AUTH_DUE + 1) + 20);
    auth_expect_records(RSN_NONE, 32'h8000_0000, 1'b1);

    // Registers that are not secure take writes of either kind
    phase = "header writes of either kind";
    auth_write_expect(ALB_PATCH_VERSION, 32'h21, PROT_NONSECURE, 1'b0, phase);
    auth_write_expect(ALB_PATCH_TAG0 + 12'h1C, 32'h21, PROT_NONSECURE, 1'b0, phase);
    auth_write_expect(ALB_PATCH_VERSION, 32'h22, PROT_SECURE, 1'b0, phase);
    auth_read_regs();
    wait_cycles(2000);
  endtask

  // LOCK WITH A TABLE THAT NO TAG CHECKED
  // With the strap low a table U switches in by CRC only. LOCK follows, then CANCEL, an ARM of a
  // table with a bad tag whose request cycle is the boundary, or nothing, before the next
  // boundary. LOCK is also written in B+3, where the lookup of B already takes the ROM, and in
  // B+4, where it does not. From the revert on every lookup takes the ROM, and PATCH_REVERT is
  // logged once.
  task automatic test_auth_lock_unauth();
    string names[5] = '{"CANCEL", "an ARM with a bad tag", "nothing", "nothing, LOCK in B+3",
                        "nothing, LOCK in B+4"};
    logic [31:0] data;
    logic err;
    auth_start(1, 1'b0, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 100);
    auth_make_table(1, 60);
    foreach (names[follow]) begin
      longint locked_at, boundary;
      int reverts = 0;
      phase = $sformatf("LOCK with U active, then %s", names[follow]);
      if (follow > 0) begin
        auth_reset(3, 1'b0, 0, 1'b0, ALB_AUTH_STATUS, 0, PROT_NONSECURE);
        auth_traffic = 1'b1;
        auth_boot();
      end

      // U is still in bank 0 after a reset
      if (follow == 0) auth_load(0);
      auth_header(0, auth_crc[0], '0);
      auth_arm();
      wait_model_cycle(auth_boundary_from(auth_arm_cycle + AUTH_CRC_DUE + 1) + 20);
      patch_status_expect(1'b1, 0, "table switched in by CRC only");
      if (follow == 1) begin
        auth_load(1);
        auth_header(1, auth_crc[1], ~auth_good_tag(1, 1));
      end
      auth_pop_records();

      wait_offset(100);
      boundary = alb_model_last_boundary() + auth_period_cycles;
      locked_at = follow == 3 ? boundary + 3 : follow == 4 ? boundary + 4 : boundary - 700;
      auth_access_at(1'b1, ALB_AUTH_CTRL, ALB_AUTH_LOCK, PROT_SECURE, locked_at, data, err);
      require(err === 1'b0, "secure LOCK refused");
      boundary = auth_boundary_from(locked_at + 1);
      case (follow)
        0: begin
          apb_write(ALB_PATCH_CTRL, ALB_PATCH_CANCEL);
          require(alb_model_cycle() < boundary, "CANCEL not before the boundary");
        end
        1: auth_arm_at(boundary - 1);
        default: ;
      endcase
      if (follow != 1) begin
        auth_read_at(ALB_PATCH_STATUS, boundary - 2, data);
        require(data[2] && !data[3], $sformatf(
                "%s: PATCH_STATUS 0x%08h in B-2, expected bank 0", phase, data));
      end
      auth_read_at(ALB_PATCH_STATUS, boundary + 2, data);
      require(!data[2], $sformatf("%s: PATCH_STATUS 0x%08h in B+2, expected the ROM", phase,
                                  data));
      auth_status(data);
      require(data[AST_REQUIRED] && !data[AST_FLAG], $sformatf(
              "AUTH_STATUS 0x%08h with the ROM in use", data));
      if (follow == 1) auth_expect_result(RES_FAIL, RSN_TAG);
      wait_cycles(3 * auth_period_cycles);
      patch_status_expect(1'b0, 0, {phase, ", three periods later"});
      auth_pop_records();
      for (int k = 0; k < seq_record_count; k++)
      if (seq_record_code[k] == AUTH_EVT_REVERT) reverts++;
      require(reverts == 1, $sformatf("%0d PATCH_REVERT records after LOCK, expected 1", reverts));
    end
  endtask

  // LOCK IN A CRC-ONLY CHECK
  // LOCK meets a CRC-only check in its running part, around its result and with its switch
  // pending. The check or switch is dropped and the ROM stays in use. Each case starts from a
  // reset, because LOCK holds until one.
  task automatic test_auth_lock_crc();
    int offsets[] = '{100, AUTH_CRC_DUE - 2, AUTH_CRC_DUE - 1, AUTH_CRC_DUE, AUTH_CRC_DUE + 1, 400};
    logic [31:0] data;
    logic err;
    auth_start(1, 1'b0, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 100);
    foreach (offsets[k]) begin
      longint boundary;
      phase = $sformatf("LOCK in A+%0d of a CRC-only check", offsets[k]);
      if (k > 0) begin
        auth_reset(2, 1'b0, 0, 1'b0, ALB_PATCH_STATUS, 0, PROT_NONSECURE);
        auth_traffic = 1'b1;
        auth_boot();
      end else begin
        auth_load(0);
      end
      auth_header(0, auth_crc[0], '0);
      auth_pop_records();
      // Armed early in a period, so the switch would fall on the next boundary
      wait_offset(50);
      auth_arm();
      auth_access_at(1'b1, ALB_AUTH_CTRL, ALB_AUTH_LOCK, PROT_SECURE, auth_arm_cycle + offsets[k],
                     data, err);
      require(err === 1'b0, "secure LOCK refused");
      boundary = auth_boundary_from(auth_arm_cycle + AUTH_CRC_DUE + 1);
      wait_model_cycle(boundary + 20);
      apb_read(ALB_PATCH_STATUS, data);
      require(data[1:0] == 2'(PATCH_IDLE) && !data[2], $sformatf(
              "PATCH_STATUS 0x%08h after LOCK", data));
      wait_cycles(2 * auth_period_cycles);
      patch_status_expect(1'b0, 0, phase);
      auth_status(data);
      require(data[AST_REQUIRED] && !data[AST_RUNNING] && data[6:5] == 2'(RES_NONE), $sformatf(
              "AUTH_STATUS 0x%08h after LOCK dropped a CRC-only check", data));
      auth_pop_records();
      require(find_record(AUTH_EVT_SWITCH, auth_arm_gtime) < 0,
              "PATCH_SWITCH of a CRC-only check after LOCK");
    end
  endtask

  // ROLLBACK AFTER A RESET
  // Version 7 switches in after version 3. A reset returns AUTH_FLOOR to 0, and bank 0, which
  // still holds version 3, is armed again under its own header: with the fuse floor at 0 it
  // passes, with the fuse floor at 7 it is refused.
  task automatic test_auth_rollback();
    logic [31:0] data;
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_make_table(1, 60);

    phase = "version 3, then version 7";
    auth_load(0);
    auth_good_header(0, 3);
    auth_check(RES_PASS, RSN_NONE, 3);
    auth_load(1);
    auth_good_header(1, 7);
    auth_check(RES_PASS, RSN_NONE, 7);
    apb_read(ALB_AUTH_FLOOR, data);
    require(data == 7, $sformatf("AUTH_FLOOR %0d after version 7", data));
    phase = "version 3 again before the reset";
    auth_good_header(0, 3);
    auth_check(RES_FAIL, RSN_VERSION, 3);

    for (int fuse = 0; fuse <= 7; fuse += 7) begin
      phase = $sformatf("version 3 after a reset, fuse floor %0d", fuse);
      auth_reset(4, 1'b1, 32'(fuse), 1'b0, ALB_AUTH_FLOOR, 0, PROT_NONSECURE);
      auth_traffic = 1'b1;
      auth_boot();
      apb_read(ALB_AUTH_FLOOR, data);
      require(data == 0, $sformatf("AUTH_FLOOR %0d after reset", data));
      patch_status_expect(1'b0, 0, "after reset");
      auth_good_header(0, 3);
      if (fuse == 0) begin
        auth_check(RES_PASS, RSN_NONE, 3);
        patch_status_expect(1'b1, 0, phase);
      end else begin
        auth_check(RES_FAIL, RSN_VERSION, 3);
        patch_status_expect(1'b0, 0, phase);
        phase = "version 7 with the fuse floor at 7";
        auth_good_header(0, 7);
        auth_check(RES_PASS, RSN_NONE, 7);
        patch_status_expect(1'b1, 0, phase);
      end
    end
  endtask

  // FLOOR RAISED AROUND A CHECK
  // AUTH_FLOOR written after the pass, in the last two cycles before the result and in the
  // cycle before the boundary of the switch, or the fuse floor risen near the result or the
  // boundary. Each case takes a version above the floor that the cases before it left.
  localparam int FLOOR_AFTER_PASS = 0;
  localparam int FLOOR_BEFORE_RESULT = 1;
  localparam int FLOOR_AT_RESULT = 2;
  localparam int FLOOR_BEFORE_BOUNDARY = 3;
  localparam int FUSE_NEAR_BOUNDARY = 4;  // i_auth_floor risen in B+shift
  localparam int FUSE_NEAR_RESULT = 5;  // i_auth_floor risen in A+4960+shift

  // Last cycle in which an AUTH_FLOOR write or a new i_auth_floor reaches the tag result
  localparam int AUTH_FLOOR_SEEN = AUTH_DUE - 2;

  task automatic floor_case(input int slot, input int version, input int floor_value,
                            input int when, input logic taken, input int shift = -1);
    longint boundary, floor_write_at;
    logic [31:0] data, floor_before, status_before;
    logic err, at_result;
    logic fuse = when == FUSE_NEAR_BOUNDARY || when == FUSE_NEAR_RESULT;
    int record;
    phase = $sformatf("version %0d, %s %0d %s", version, fuse ? "fuse floor" : "AUTH_FLOOR",
                      floor_value, when == FLOOR_AFTER_PASS ? "after the pass" :
                      when == FLOOR_BEFORE_RESULT ? "in A+4958" :
                      when == FLOOR_AT_RESULT ? "in A+4959" :
                      when == FUSE_NEAR_RESULT ? $sformatf("in A+%0d", AUTH_DUE + shift) :
                      $sformatf("in B%s", signed_text(shift)));
    apb_read(ALB_AUTH_FLOOR, floor_before);
    apb_read(ALB_PATCH_STATUS, status_before);
    auth_good_header(slot, 32'(version));
    auth_pop_records();
    auth_arm_result_at(40);
    boundary = auth_arm_cycle + AUTH_DUE - 40 + auth_period_cycles;
    case (when)
      FLOOR_AFTER_PASS: floor_write_at = auth_arm_cycle + AUTH_DUE + 200;
      FLOOR_BEFORE_RESULT: floor_write_at = auth_arm_cycle + AUTH_DUE - 2;
      FLOOR_AT_RESULT: floor_write_at = auth_arm_cycle + AUTH_DUE - 1;
      FUSE_NEAR_RESULT: floor_write_at = auth_arm_cycle + AUTH_DUE + shift;
      default: floor_write_at = boundary + shift;
    endcase
    at_result = !taken && floor_write_at <= auth_arm_cycle + AUTH_FLOOR_SEEN;
    if (fuse) begin
      fork
        auth_pins_at(floor_write_at, auth_required, 32'(floor_value));
        auth_expect_result(at_result ? RES_FAIL : RES_PASS, RSN_VERSION);
      join
    end else begin
      auth_access_at(1'b1, ALB_AUTH_FLOOR, 32'(floor_value), PROT_SECURE, floor_write_at, data,
                     err);
      require(err === 1'b0, "secure AUTH_FLOOR write refused");
    end
    wait_model_cycle(boundary + 20);
    if (taken) patch_status_expect(1'b1, slot, phase);
    else patch_status_expect(status_before[2], int'(status_before[3]), phase);
    auth_pop_records();
    record = find_record(AUTH_EVT_FAIL, auth_arm_gtime);
    if (taken) begin
      require(record < 0, "AUTH_FAIL for a switch that was taken");
    end else begin
      longint due = at_result ? auth_arm_gtime + AUTH_DUE :
          boundary + auth_arm_gtime - auth_arm_cycle + 1;
      require(record >= 0 && seq_record_data[record] == int'({4'(RSN_VERSION), 12'(version)}),
              "no AUTH_FAIL with reason VERSION");
      if (record >= 0)
        require(seq_record_time[record] == due, $sformatf(
                "AUTH_FAIL stamped %0d, expected %0d", seq_record_time[record], due));
    end
    require((find_record(AUTH_EVT_SWITCH, auth_arm_gtime) >= 0) == taken, $sformatf(
            "PATCH_SWITCH %s", taken ? "missing" : "logged for a version below the floor"));
    apb_read(ALB_AUTH_FLOOR, data);
    if (fuse) floor_value = int'(floor_before);
    require(data == 32'(taken && version > floor_value ? version : floor_value), $sformatf(
            "AUTH_FLOOR %0d after the boundary", data));
    auth_status(data);
    require(data[6:5] == 2'(taken ? RES_PASS : RES_FAIL), $sformatf(
            "AUTH_STATUS 0x%08h after the boundary", data));
  endtask

  task automatic test_auth_floor_raise();
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_make_table(1, 60);
    auth_load(0);
    floor_case(0, 8, 9, FLOOR_AFTER_PASS, 1'b0);
    floor_case(0, 10, 11, FLOOR_BEFORE_RESULT, 1'b0);
    floor_case(0, 12, 13, FLOOR_AT_RESULT, 1'b0);
    floor_case(0, 14, 15, FLOOR_BEFORE_BOUNDARY, 1'b0);
    floor_case(0, 16, 16, FLOOR_BEFORE_BOUNDARY, 1'b1);
    auth_load(1);
    floor_case(1, 20, 18, FLOOR_BEFORE_BOUNDARY, 1'b1);
    floor_case(0, 21, 22, FUSE_NEAR_BOUNDARY, 1'b0);
  endtask

  // RESET IN A CHECK
  // Resets in the tag check, at the key copy and in the result cycle, each followed by an
  // access in the first cycle and a read of every address. No read may show a word of the key
  // or of a tag that the block computed. The first check carries its own tag, which becomes a
  // secret once the reset has cleared PATCH_TAGk. The others carry a tag that was never
  // written, so the computed one is a secret from the start.
  task automatic test_auth_reset_scan();
    int offsets[] = '{2500, AUTH_KEY_COPY, AUTH_DUE};
    logic [31:0] data;
    logic [255:0] good;
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_load(0);
    good = auth_good_tag(0, 1);
    foreach (offsets[k]) begin
      phase = $sformatf("reset in A+%0d", offsets[k]);
      auth_header(1, auth_crc[0], k == 0 ? good : ~good);
      auth_traffic = 1'b0;
      auth_arm();
      if (k == 2) begin
        phase = "every address in the tag check";
        auth_read_every_address();
        phase = $sformatf("reset in A+%0d", offsets[k]);
      end
      auth_traffic = k != 1;
      wait_model_cycle(auth_arm_cycle + offsets[k] - 30);
      auth_traffic = 1'b0;
      wait_model_cycle(auth_arm_cycle + offsets[k] - 1);
      auth_reset(2 + k, 1'b1, 0, k == 2, k == 2 ? ALB_AUTH_CTRL : ALB_AUTH_STATUS,
                 ALB_AUTH_LOCK, PROT_SECURE);
      if (k == 0) auth_secret_add(good);
      phase = $sformatf("every address after a reset in A+%0d", offsets[k]);
      auth_read_every_address();
      auth_read_regs();
      auth_traffic = 1'b1;
      auth_boot();
      patch_status_expect(1'b0, 0, phase);
      auth_status(data);
      require(data[6:5] == 2'(RES_NONE) && data[23:16] == 0 && !data[AST_RUNNING], $sformatf(
              "AUTH_STATUS 0x%08h after reset", data));
    end
    $display("[%s] %0d reads scanned for %0d secret words", test_name, auth_scan_reads,
             auth_secrets.size());
  endtask

  // FUSE FLOOR NEAR THE RESULT AND THE BOUNDARY
  // i_auth_floor risen above the version in A+4957 to A+4960 and in B-2 to B+1, and to the
  // version itself in A+4958 and B-1. The result sees the pin of A+4958 and the switch that of B-1.
  task automatic test_auth_fuse_edge();
    auth_start(1, 1'b1, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_make_table(1, 60);
    auth_load(0);
    floor_case(0, 2, 3, FUSE_NEAR_RESULT, 1'b0, -3);
    floor_case(0, 4, 5, FUSE_NEAR_RESULT, 1'b0, -2);
    floor_case(0, 6, 7, FUSE_NEAR_RESULT, 1'b0, -1);
    floor_case(0, 8, 9, FUSE_NEAR_RESULT, 1'b0, 0);
    floor_case(0, 10, 10, FUSE_NEAR_RESULT, 1'b1, -2);
    auth_load(1);
    floor_case(1, 12, 13, FUSE_NEAR_BOUNDARY, 1'b0, -2);
    floor_case(1, 14, 15, FUSE_NEAR_BOUNDARY, 1'b0, -1);
    floor_case(1, 16, 17, FUSE_NEAR_BOUNDARY, 1'b1, 0);
    floor_case(0, 18, 19, FUSE_NEAR_BOUNDARY, 1'b1, 1);
    floor_case(1, 20, 20, FUSE_NEAR_BOUNDARY, 1'b1, -1);
  endtask

  // STRAP AROUND AN ARM
  // The strap rises or falls in A-1, A, A+1 or A+2 of an ARM. Its value in A alone sets the kind
  // of check. A tag check runs to its pass and switch whatever the strap does next. A CRC-only
  // check switches with the strap low, and a rise in A+1 or A+2 drops it as a LOCK written there
  // would. Table slot k is loaded into bank k.
  logic auth_bank_loaded[2] = '{2{1'b0}};

  task automatic auth_load_inactive(output int slot);
    slot = alb_model_active_bank() ^ 1;
    if (!auth_bank_loaded[slot]) auth_load(slot);
    auth_bank_loaded[slot] = 1'b1;
  endtask

  task automatic strap_arm_case(input logic rise, input int shift, input int version);
    logic [31:0] data, status_before;
    logic tag = rise ? shift <= 0 : shift >= 1;
    logic dropped = rise && shift >= 1;
    int slot, due;
    longint a;
    phase = $sformatf("strap %s in A%s", rise ? "rising" : "falling", signed_text(shift));

    // A rise here reverts a table that switched in by CRC only, so a period passes first
    if (auth_required != !rise) begin
      auth_required = !rise;
      wait_cycles(auth_period_cycles + 50);
    end
    auth_load_inactive(slot);
    auth_good_header(slot, 32'(version));
    apb_read(ALB_PATCH_STATUS, status_before);
    auth_pop_records();

    // Early in a period, so that no boundary falls near the CRC result
    wait_offset(100);
    a = alb_model_cycle() + 30;
    auth_traffic = 1'b0;
    fork
      auth_pins_at(a + shift, rise, auth_floor);
      begin
        auth_arm_at(a);
        auth_read_at(ALB_AUTH_STATUS, a + 4, data);
      end
    join
    auth_traffic = 1'b1;
    require(data[AST_RUNNING] == tag && data[AST_REQUIRED] == rise, $sformatf(
            "%s: AUTH_STATUS 0x%08h in A+4, expected %s", phase, data,
            tag ? "a tag check" : "no tag check"));
    auth_read_at(ALB_PATCH_STATUS, a + AUTH_CRC_DUE + 3, data);
    require(
        data[1:0] == 2'(tag ? PATCH_CHECKING : dropped ? PATCH_IDLE : PATCH_SWITCH_PENDING) &&
            data[5] == !(tag || dropped) && !data[6],
        $sformatf("%s: PATCH_STATUS 0x%08h in A+%0d", phase, data, AUTH_CRC_DUE + 3));

    if (tag) auth_expect_result(RES_PASS, RSN_NONE);
    due = tag ? AUTH_DUE : AUTH_CRC_DUE;
    wait_model_cycle(auth_boundary_from(a + due + 1) + 20);
    auth_expect_records(RSN_NONE, 32'(version), !dropped, due);
    if (dropped) begin
      patch_status_expect(status_before[2], int'(status_before[3]), phase);
    end else begin
      patch_status_expect(1'b1, slot, phase);
      auth_status(data);
      require(data[AST_FLAG] == tag, $sformatf(
              "%s: AUTH_STATUS 0x%08h after the switch", phase, data));
    end
  endtask

  task automatic test_auth_strap_arm();
    logic rises[8] = '{1, 1, 1, 1, 0, 0, 0, 0};
    int shifts[8] = '{-1, 0, 1, 2, 1, 2, -1, 0};
    auth_start(1, 1'b0, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_make_table(1, 60);
    foreach (rises[k]) strap_arm_case(rises[k], shifts[k], k + 1);
  endtask

  // STRAP AROUND A BOUNDARY
  // A table switched in by CRC only with the strap low, then the strap rising in B-1, B, B+3 or
  // B+4 of the next boundary B, and in three cases falling again. The table reverts at the first
  // boundary whose cycle before has the strap high, the lookup of B reads the ROM when the strap
  // is high in B+3, and a fall before the next boundary leaves the table in use for good.
  localparam int STRAP_HELD = -1000;

  task automatic strap_boundary_case(input int rise_at, input int fall_at);
    logic [31:0] data;
    longint b, revert_at, offset;
    int slot, reverts = 0, record = -1;
    phase = $sformatf("strap rising in B%s%s", signed_text(rise_at),
                      fall_at == STRAP_HELD ? "" : $sformatf(", falling in B%s",
                                                             signed_text(fall_at)));
    if (auth_required) begin
      auth_required = 1'b0;
      wait_cycles(20);
    end
    auth_load_inactive(slot);
    auth_header(32'(slot + 1), auth_crc[slot], '0);
    auth_arm();
    offset = auth_arm_gtime - auth_arm_cycle;
    wait_model_cycle(auth_boundary_from(auth_arm_cycle + AUTH_CRC_DUE + 1) + 20);
    patch_status_expect(1'b1, slot, "table switched in by CRC only");
    auth_pop_records();

    wait_offset(100);
    b = alb_model_last_boundary() + auth_period_cycles;
    if (rise_at < 0) revert_at = b;
    else if (fall_at == STRAP_HELD || fall_at >= auth_period_cycles)
      revert_at = b + auth_period_cycles;
    else revert_at = -1;
    fork
      auth_pins_at(b + rise_at, 1'b1, auth_floor);
      if (fall_at != STRAP_HELD) auth_pins_at(b + fall_at, 1'b0, auth_floor);
      begin
        auth_read_at(ALB_PATCH_STATUS, b + 2, data);
        require(data[2] == (revert_at != b), $sformatf(
                "%s: PATCH_STATUS 0x%08h in B+2", phase, data));
      end
    join
    wait_model_cycle(b + 2 * auth_period_cycles + 20);
    patch_status_expect(revert_at < 0, slot, phase);
    auth_pop_records();
    for (int k = 0; k < seq_record_count; k++)
    if (seq_record_code[k] == AUTH_EVT_REVERT) begin
      reverts++;
      record = k;
    end
    require(reverts == (revert_at < 0 ? 0 : 1), $sformatf(
            "%s: %0d PATCH_REVERT records", phase, reverts));
    if (revert_at >= 0 && reverts == 1)
      require(seq_record_time[record] == revert_at + offset + 1, $sformatf(
              "%s: PATCH_REVERT stamped %0d, expected %0d", phase, seq_record_time[record],
              revert_at + offset + 1));
  endtask

  task automatic test_auth_strap_boundary();
    auth_start(1, 1'b0, 0);
    auth_traffic = 1'b1;
    auth_fill_table(0, -2, 3);
    auth_fill_table(1, -2, 3);
    strap_boundary_case(-1, STRAP_HELD);
    strap_boundary_case(0, STRAP_HELD);
    strap_boundary_case(3, auth_period_cycles);
    strap_boundary_case(4, auth_period_cycles - 1);
    strap_boundary_case(0, 4);
  endtask

`ifdef TB_AUTH_PIN_RESET
  // STRAP READ BACK AND RESET
  // AUTH_STATUS read in the cycle in which the strap rises or falls shows the strap of the cycle
  // before, read in the cycle after it the new one, and with LOCK set REQUIRED stays 1. Resets
  // follow with the strap set in reset and changed in the first cycles after it. The first access,
  // whose access cycle is the third cycle after reset, reads AUTH_STATUS or ARMs a check of the
  // table kept in bank 0 (CRC 0 after reset, so the CRC refuses it). No port shows a use of the
  // strap in the first cycle after reset itself.
  task automatic pin_reset_case(input logic pins[5], input logic arm);
    logic [31:0] data;
    longint a;
    phase = $sformatf("strap %0b in reset, then %0b %0b %0b %0b, first access %s", pins[0],
                      pins[1], pins[2], pins[3], pins[4], arm ? "ARM" : "a read of AUTH_STATUS");
    fork
      auth_reset(3, pins[0], auth_floor, arm, arm ? ALB_PATCH_CTRL : ALB_AUTH_STATUS,
                 arm ? ALB_PATCH_ARM : 0, PROT_NONSECURE);
      begin
        @(auth_released);
        for (int k = 1; k < 5; k++) begin
          auth_required = pins[k];
          @(negedge clk);
        end
      end
    join
    auth_traffic = 1'b1;
    if (!arm) begin
      require(auth_reset_rdata[AST_REQUIRED] == pins[2], $sformatf(
              "%s: AUTH_STATUS 0x%08h", phase, auth_reset_rdata));
      wait_cycles(100);
      return;
    end
    a = auth_released_at + 2;
    auth_read_at(ALB_AUTH_STATUS, a + 4, data);
    require(data[AST_RUNNING] == pins[3], $sformatf("%s: AUTH_STATUS 0x%08h in A+4", phase, data));
    auth_read_at(ALB_PATCH_STATUS, a + AUTH_CRC_DUE + 6, data);
    require((data[5] || data[6]) == (pins[3] || !pins[4]), $sformatf(
            "%s: PATCH_STATUS 0x%08h in A+%0d", phase, data, AUTH_CRC_DUE + 6));
    wait_cycles(100);
  endtask

  task automatic test_auth_pin_reset();
    logic reads[4][5] = '{
        '{1, 1, 1, 0, 0},
        '{1, 1, 0, 1, 1},
        '{0, 0, 1, 0, 0},
        '{0, 1, 0, 0, 0}
    };
    logic arms[3][5] = '{'{1, 1, 1, 1, 0}, '{0, 0, 0, 0, 1}, '{1, 1, 1, 0, 0}};
    logic [31:0] data;
    auth_start(1, 1'b0, 0);
    auth_traffic = 1'b1;
    auth_make_table(0, 60);
    auth_load(0);

    for (int k = 0; k < 6; k++) begin
      logic value = k % 2 == 0;
      logic locked = k >= 4;
      int shift = k < 2 ? 0 : 1;
      longint at;
      if (k == 4) auth_lock();
      phase = $sformatf("AUTH_STATUS read in the cycle %s the strap %s%s", shift == 0 ? "in which" :
                        "after", value ? "rises" : "falls", locked ? ", LOCK set" : "");
      at = alb_model_cycle() + 30;
      fork
        auth_pins_at(at, value, auth_floor);
        auth_read_at(ALB_AUTH_STATUS, at + shift, data);
      join
      require(data[AST_REQUIRED] == (locked || (shift == 0 ? !value : value)), $sformatf(
              "%s: AUTH_STATUS 0x%08h", phase, data));
      wait_cycles(20);
    end

    foreach (reads[k]) pin_reset_case(reads[k], 1'b0);
    foreach (arms[k]) pin_reset_case(arms[k], 1'b1);
    auth_boot();
  endtask

`else
  // Built only from dv/tb/files_pin_reset.f, which defines TB_AUTH_PIN_RESET. With these cases
  // in the test sequence the Verilator build of tb_top took several times longer.
  task automatic test_auth_pin_reset();
    require(1'b0, "auth_pin_reset needs the build of dv/tb/files_pin_reset.f");
  endtask
`endif

  // RANDOM LINE
  // Loads with good and bad tags, versions about the floor, requests in any cycle of a check,
  // LOCK, floor writes, the key invalid around the copy and resets, from the line's seed.
  task automatic test_auth_random();
    int passes = 0, fails = 0, drops = 0, resets = 0;
    logic [31:0] data;
    logic err;
    logic strap = 1'b1;
    auth_start(1, 1'b1, 0);
    traffic = 1'b1;
    traffic_writes = 1'b1;
    for (int slot = 0; slot < AUTH_SLOTS; slot++) auth_make_table(slot, 20 + 20 * slot);
    for (int step = 0; step < 14; step++) begin
      int slot = $urandom_range(AUTH_SLOTS - 1);
      int kind = $urandom_range(9);
      logic [31:0] floor_now, version;
      logic [255:0] tag;
      phase = $sformatf("random step %0d", step);
      apb_read(ALB_AUTH_FLOOR, floor_now);
      if (floor_now < auth_floor) floor_now = auth_floor;
      version = floor_now + $urandom_range(2);
      if (kind == 9 && floor_now > 0) version = floor_now - 1;
      tag = auth_good_tag(slot, version);
      if (kind == 8) tag[$urandom_range(255)] ^= 1'b1;
      auth_load(slot);
      auth_header(version, auth_crc[slot], tag);
      auth_pop_records();
      auth_arm();
      fork
        if ($urandom_range(5) == 0)
          key_window(auth_arm_cycle + AUTH_KEY_COPY - $urandom_range(1),
                     auth_arm_cycle + AUTH_KEY_COPY + $urandom_range(1), 1'b0, auth_key_good);
        begin
          case ($urandom_range(7))
            0: begin
              auth_write_at(ALB_PATCH_CTRL, ALB_PATCH_CANCEL,
                            auth_arm_cycle + $urandom_range(20, AUTH_DUE + 100));
              drops++;
            end
            1: begin
              auth_write_at(ALB_PATCH_CTRL, ALB_PATCH_REVERT,
                            auth_arm_cycle + $urandom_range(20, AUTH_DUE + 100));
              drops++;
            end
            2: begin
              wait_model_cycle(auth_arm_cycle + $urandom_range(20, AUTH_DUE + 100));
              if (!strap) auth_lock();
              else auth_access(1'b1, ALB_AUTH_FLOOR, floor_now + $urandom_range(1), PROT_SECURE,
                               data, err);
            end
            3: begin
              wait_model_cycle(auth_arm_cycle + $urandom_range(20, AUTH_DUE + 100));
              strap = 1'($urandom_range(1));
              auth_reset($urandom_range(1, 4), strap, auth_floor + $urandom_range(1),
                         1'($urandom_range(1)), ALB_AUTH_CTRL, ALB_AUTH_LOCK,
                         $urandom_range(1) ? PROT_SECURE : PROT_NONSECURE);
              traffic = 1'b1;
              auth_boot();
              resets++;
            end
            default: ;
          endcase
        end
      join
      wait_model_cycle(auth_arm_cycle + AUTH_DUE + auth_period_cycles + 20);
      auth_status(data);
      if (data[6:5] == 2'(RES_PASS)) passes++;
      if (data[6:5] == 2'(RES_FAIL)) fails++;
      auth_read_regs();
      wait_cycles($urandom_range(2000));
    end
    $display("[%s] checks 14: passed %0d, failed %0d, requests against a check %0d, resets %0d",
             test_name, passes, fails, drops, resets);
    require(passes > 0 && fails > 0, "random line saw no pass or no failure");
  endtask

  task automatic run_auth_test(input string name);
    case (name)
      "auth_pass": test_auth_pass();
      "auth_refuse": test_auth_refuse();
      "auth_key": test_auth_key();
      "auth_drop": test_auth_drop();
      "auth_arm_boundary": test_auth_arm_boundary();
      "auth_locked_writes": test_auth_locked_writes();
      "auth_crc_only_write": test_auth_crc_only_write();
      "auth_secure": test_auth_secure();
      "auth_lock_unauth": test_auth_lock_unauth();
      "auth_lock_crc": test_auth_lock_crc();
      "auth_rollback": test_auth_rollback();
      "auth_floor_raise": test_auth_floor_raise();
      "auth_reset_scan": test_auth_reset_scan();
      "auth_random": test_auth_random();
      "auth_fuse_edge": test_auth_fuse_edge();
      "auth_strap_arm": test_auth_strap_arm();
      "auth_strap_boundary": test_auth_strap_boundary();
      "auth_pin_reset": test_auth_pin_reset();
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase
    traffic = 1'b0;
    auth_traffic = 1'b0;
    auth_key = auth_key_good;
    auth_key_valid = 1'b1;
    auth_read_regs();
    $display("[%s] reads scanned for the key and computed tags: %0d", name, auth_scan_reads);
  endtask
