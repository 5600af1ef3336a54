// Unit testbench of the authentication engine with a behavioural bank and tags from the C++ model.
module tb_auth;
  import alb_pkg::*;

  localparam int unsigned KEY_WORDS = AUTH_KEY_W / 32;
  localparam int unsigned TAG_WORDS = AUTH_TAG_W / 32;
  localparam int unsigned ENTRIES = PATCH_WORDS * PATCH_LANES;
  localparam int unsigned CHECK_CYCLES = AUTH_ENGINE_CYCLES;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  import "DPI-C" function void auth_dpi_key(input int index, input int word);
  import "DPI-C" function void auth_dpi_entry(input int index, input int value);
  import "DPI-C" function void auth_dpi_compute(input int version, input int crc);
  import "DPI-C" function int auth_dpi_tag(input int index);

  // CLOCK
  logic   clk = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  // DUT
  logic                      rst_n;
  logic                      start;
  logic                      drop;
  logic [    AUTH_KEY_W-1:0] key;
  logic                      key_valid;
  logic [AUTH_VERSION_W-1:0] version;
  logic [         CRC_W-1:0] crc;
  logic [    AUTH_TAG_W-1:0] tag_exp;
  logic                      bank_read;
  logic [  PATCH_ADDR_W-1:0] bank_addr;
  logic [  PATCH_WORD_W-1:0] bank_word;
  logic                      busy;
  logic                      done;
  logic                      tag_ok;
  logic                      key_ok;

  alb_auth dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_drop     (drop),
      .i_key      (key),
      .i_key_valid(key_valid),
      .i_version  (version),
      .i_crc      (crc),
      .i_tag_exp  (tag_exp),
      .o_bank_read(bank_read),
      .o_bank_addr(bank_addr),
      .i_bank_word(bank_word),
      .o_busy     (busy),
      .o_done     (done),
      .o_tag_ok   (tag_ok),
      .o_key_ok   (key_ok)
  );

  // BANK
  // A cycle without a read returns noise, so that data taken without a read is caught.
  logic [PATCH_WORD_W-1:0] bank[PATCH_WORDS];

  always @(posedge clk) begin
    if (bank_read === 1'b1) bank_word <= bank[bank_addr];
    else bank_word <= {$urandom, $urandom, $urandom, $urandom};
  end

  function automatic logic [PATCH_ENTRY_W-1:0] entry(input int index);
    return bank[index/PATCH_LANES][PATCH_ENTRY_W*(index%PATCH_LANES)+:PATCH_ENTRY_W];
  endfunction

  // EXPECTED TAG
  // Message layout and byte order as the specification gives them for PATCH_TAG0..7: key byte 0 in
  // bits 255:248, table entry i at byte i of the message body, tag byte 0 in bits 255:248.
  function automatic logic [AUTH_TAG_W-1:0] hmac(input logic [AUTH_KEY_W-1:0] use_key,
                                                 input logic [AUTH_VERSION_W-1:0] use_version,
                                                 input logic [CRC_W-1:0] use_crc);
    logic [AUTH_TAG_W-1:0] result;
    for (int k = 0; k < KEY_WORDS; k++) auth_dpi_key(k, int'(use_key[AUTH_KEY_W-32-32*k+:32]));
    for (int i = 0; i < ENTRIES; i++) auth_dpi_entry(i, int'(entry(i)));
    auth_dpi_compute(int'(use_version), int'(use_crc));
    for (int k = 0; k < TAG_WORDS; k++) result[AUTH_TAG_W-32-32*k+:32] = 32'(auth_dpi_tag(k));
    return result;
  endfunction

  // REFERENCE AND CHECKS
  // Stepped at the falling edge, when this cycle's inputs and outputs are stable, and advanced as
  // the rising edge will take them.
  int                    errors = 0;
  bit                    reset_seen = 1'b0;
  bit                    ref_busy = 1'b0;
  int                    ref_age;  // engine cycle of the present cycle
  bit                    ref_key_valid;
  logic [AUTH_TAG_W-1:0] ref_tag;
  logic [AUTH_TAG_W-1:0] ref_tag_exp;
  logic [AUTH_VERSION_W-1:0] ref_version;
  logic [CRC_W-1:0]      ref_crc;
  bit                    word_read[PATCH_WORDS];
  int                    checks_started = 0;
  int                    checks_done = 0;
  int                    tags_passed = 0;
  int                    tags_refused = 0;
  int                    keys_refused = 0;
  int                    drops_taken = 0;
  int                    resets_taken = 0;
  int                    starts_ignored = 0;
  int                    clear_checks = 0;
  int                    live_checks = 0;
  int                    last_done_ok = 0;  // 1 tag pass, 2 tag refused, 3 key refused

  // KEY-BEARING REGISTERS
  // The list of the microarchitecture notes, "Authentication engine". Returns the names of those
  // not at zero, an unknown bit counting as not zero.
  function automatic string key_state_dirty();
    string names;
    names = "";
    if (dut.key_r !== '0) names = {names, " key_r"};
    if (dut.u_sha.chain_r !== '0) names = {names, " u_sha.chain_r"};
    if (dut.u_sha.a_r !== '0) names = {names, " u_sha.a_r"};
    if (dut.u_sha.b_r !== '0) names = {names, " u_sha.b_r"};
    if (dut.u_sha.c_r !== '0) names = {names, " u_sha.c_r"};
    if (dut.u_sha.d_r !== '0) names = {names, " u_sha.d_r"};
    if (dut.u_sha.e_r !== '0) names = {names, " u_sha.e_r"};
    if (dut.u_sha.f_r !== '0) names = {names, " u_sha.f_r"};
    if (dut.u_sha.g_r !== '0) names = {names, " u_sha.g_r"};
    if (dut.u_sha.h_r !== '0) names = {names, " u_sha.h_r"};
    if (dut.u_sha.ahead_r !== '0) names = {names, " u_sha.ahead_r"};
    if (dut.u_sha.window_r !== '0) names = {names, " u_sha.window_r"};
    if (dut.u_sha.schedule_sum_r !== '0) names = {names, " u_sha.schedule_sum_r"};
    return names;
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // The first cycle with rst_n low still shows the state before the reset, so it is not compared.
  bit reset_before = 1'b0;

  always @(negedge clk) begin
    bit expect_done;
    int missing;
    if (reset_seen && (rst_n === 1'b1 || reset_before)) begin
      expect_done = ref_busy && ref_age == int'(CHECK_CYCLES) && drop !== 1'b1;

      // Control outputs
      if ($isunknown({busy, done, bank_read})) fail("o_busy, o_done or o_bank_read unknown");
      if (bank_read === 1'b1 && $isunknown(bank_addr)) fail("o_bank_addr unknown in a read");
      if (busy !== ref_busy)
        fail($sformatf("o_busy %b, expected %b (engine cycle %0d)", busy, ref_busy, ref_age));
      if (done !== expect_done)
        fail($sformatf("o_done %b, expected %b (engine cycle %0d)", done, expect_done, ref_age));
      if (bank_read === 1'b1 && busy !== 1'b1) fail("bank read while not busy");
      if (bank_read === 1'b1 && ref_busy) word_read[bank_addr] = 1'b1;

      // Result. With the key invalid at start the tag bit is left open, so only o_key_ok is compared.
      if (expect_done) begin
        checks_done++;
        if (key_ok !== ref_key_valid)
          fail($sformatf("o_key_ok %b, expected %b", key_ok, ref_key_valid));
        if (ref_key_valid && tag_ok !== (ref_tag == ref_tag_exp))
          fail($sformatf("o_tag_ok %b, expected %b: tag %h, PATCH_TAG %h", tag_ok,
                         ref_tag == ref_tag_exp, ref_tag, ref_tag_exp));
        missing = 0;
        foreach (word_read[w]) if (!word_read[w]) missing++;
        if (missing > 0) fail($sformatf("%0d bank words not read in the check", missing));
        if (!ref_key_valid) begin
          keys_refused++;
          last_done_ok = 3;
        end else if (ref_tag == ref_tag_exp) begin
          tags_passed++;
          last_done_ok = 1;
        end else begin
          tags_refused++;
          last_done_ok = 2;
        end
      end

      // Key-bearing state reads zero in every cycle in which no check runs
      if (!ref_busy) begin
        string dirty;
        clear_checks++;
        dirty = key_state_dirty();
        if (dirty != "") fail({"key-bearing registers not zero:", dirty});
      end

      // The same names hold the key inside a check, so the comparison above reaches live state
      if (ref_busy && ref_age == 2 && key_state_dirty() != "") live_checks++;

      // Inputs held by the caller
      if (ref_busy && (version !== ref_version || crc !== ref_crc || tag_exp !== ref_tag_exp))
        fail("testbench changed a held input during a check");
    end

    // Advance
    reset_before = rst_n !== 1'b1;
    if (rst_n !== 1'b1) begin
      if (ref_busy) resets_taken++;
      ref_busy   = 1'b0;
      reset_seen = 1'b1;
    end else if (reset_seen && ref_busy) begin
      if (start === 1'b1) starts_ignored++;
      if (drop === 1'b1) drops_taken++;
      if (drop === 1'b1 || ref_age == int'(CHECK_CYCLES)) ref_busy = 1'b0;
      else ref_age++;
    end else if (reset_seen && start === 1'b1) begin
      ref_busy = 1'b1;
      ref_age = 1;
      ref_key_valid = key_valid;
      ref_version = version;
      ref_crc = crc;
      ref_tag_exp = tag_exp;
      ref_tag = hmac(key, version, crc);
      foreach (word_read[w]) word_read[w] = 1'b0;
      checks_started++;
    end
  end

  // STIMULUS
  // Inputs change 1 time unit after the rising edge and hold for the cycle.
  task automatic tick();
    @(posedge clk);
    #1;
    start = 1'b0;
    drop  = 1'b0;
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  function automatic logic [AUTH_KEY_W-1:0] random_key();
    logic [AUTH_KEY_W-1:0] value;
    for (int k = 0; k < KEY_WORDS; k++) value[32*k+:32] = $urandom;
    return value;
  endfunction

  typedef enum {
    TABLE_RANDOM,
    TABLE_ZERO,
    TABLE_ONES,
    TABLE_ONE_ENTRY
  } table_kind_e;

  task automatic fill_table(input table_kind_e kind, input int set_entry = 0);
    if (ref_busy) fail("testbench wrote the bank during a check");
    foreach (bank[w]) begin
      case (kind)
        TABLE_RANDOM: bank[w] = {$urandom, $urandom, $urandom, $urandom};
        TABLE_ONES:   bank[w] = '1;
        default:      bank[w] = '0;
      endcase
    end
    if (kind == TABLE_ONE_ENTRY)
      bank[set_entry/PATCH_LANES][PATCH_ENTRY_W*(set_entry%PATCH_LANES)+:PATCH_ENTRY_W] = 8'h01;
  endtask

  // New key, version and CRC, and PATCH_TAG0..7 right or with one bit flipped in tag word
  // flip_word (word 0 = PATCH_TAG0, bits 255:224)
  task automatic set_check(input int flip_word = -1, input bit valid = 1'b1);
    logic [AUTH_TAG_W-1:0] right;
    key       = random_key();
    key_valid = valid;
    version   = $urandom;
    crc       = $urandom;
    right     = hmac(key, version, crc);
    tag_exp   = right;
    if (flip_word >= 0) tag_exp[AUTH_TAG_W-32-32*flip_word+$urandom_range(31)] ^= 1'b1;
  endtask

  // Pulses i_start in this cycle and leaves the caller in engine cycle 1
  task automatic start_check();
    if (ref_busy) fail("testbench started a check while one runs");
    start = 1'b1;
    tick();
  endtask

  // Runs until the engine is idle. With noise, i_key and i_key_valid change and i_start pulses at
  // random while busy, none of which may touch the check.
  task automatic run_to_end(input bit noise = 1'b1);
    int left;
    left = CHECK_CYCLES + 8;
    while (ref_busy || busy === 1'b1) begin
      if (left-- == 0) begin
        fail("engine still busy after a full check");
        break;
      end
      if (noise && $urandom_range(15) == 0) key = random_key();
      if (noise && $urandom_range(31) == 0) key_valid = $urandom;
      if (noise && $urandom_range(127) == 0) start = 1'b1;
      tick();
    end
  endtask

  // Runs to engine cycle age, so the next input set applies there
  task automatic run_to_age(input int age);
    while (ref_busy && ref_age < age) begin
      if ($urandom_range(15) == 0) key = random_key();
      tick();
    end
    if (!ref_busy || ref_age != age) fail($sformatf("engine cycle %0d not reached", age));
  endtask

  task automatic full_check(input int flip_word = -1, input bit valid = 1'b1,
                            input table_kind_e kind = TABLE_RANDOM, input int set_entry = 0);
    fill_table(kind, set_entry);
    set_check(flip_word, valid);
    start_check();
    run_to_end();
  endtask

  task automatic expect_result(input int wanted, input string what);
    if (last_done_ok != wanted) fail($sformatf("%s: result %0d, expected %0d", what, last_done_ok, wanted));
    last_done_ok = 0;
  endtask

  task automatic reset_pulse(input int length);
    rst_n = 1'b0;
    ticks(length);
    rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_random(input int count);
    int choice;
    for (int n = 0; n < count; n++) begin
      choice = $urandom_range(99);
      if (choice < 8) fill_table(TABLE_ONE_ENTRY, $urandom_range(ENTRIES - 1));
      else if (choice < 12) fill_table(choice[0] ? TABLE_ZERO : TABLE_ONES);
      else fill_table(TABLE_RANDOM);
      set_check($urandom_range(1) ? -1 : $urandom_range(TAG_WORDS - 1), $urandom_range(6) != 0);
      start_check();

      // abandoned by a drop or a reset, then the same check again
      choice = $urandom_range(99);
      if (choice < 30) begin
        run_to_age($urandom_range(1, CHECK_CYCLES));
        if (choice < 18) begin
          drop = 1'b1;
          tick();
        end else begin
          reset_pulse($urandom_range(1, 3));
        end
        if ($urandom_range(1)) ticks($urandom_range(1, 40));
        start_check();
      end
      run_to_end();

      // back to back, or a gap with a drop while idle
      if ($urandom_range(2) != 0) begin
        if ($urandom_range(3) == 0) drop = 1'b1;
        ticks($urandom_range(1, 30));
      end
    end
  endtask

  task automatic test_edges();
    // edge tables with the right tag
    full_check(-1, 1'b1, TABLE_ZERO);
    expect_result(1, "all-zero table");
    full_check(-1, 1'b1, TABLE_ONES);
    expect_result(1, "all-ones table");
    full_check(-1, 1'b1, TABLE_ONE_ENTRY, 0);
    expect_result(1, "entry 0 set");
    full_check(-1, 1'b1, TABLE_ONE_ENTRY, ENTRIES - 1);
    expect_result(1, "last entry set");
    full_check(-1, 1'b1, TABLE_ONE_ENTRY, $urandom_range(1, ENTRIES - 2));
    expect_result(1, "one entry set");

    // one flipped bit in each tag word, back to back on one table
    fill_table(TABLE_RANDOM);
    for (int w = 0; w < TAG_WORDS; w++) begin
      set_check(w);
      start_check();
      run_to_end();
      expect_result(2, $sformatf("bit flipped in PATCH_TAG%0d", w));
    end

    // key invalid in the start cycle only, then valid in it only
    fill_table(TABLE_RANDOM);
    set_check(-1, 1'b0);
    start = 1'b1;
    tick();
    key_valid = 1'b1;
    run_to_end(1'b0);
    expect_result(3, "key invalid at start");
    set_check(-1, 1'b1);
    start = 1'b1;
    tick();
    key_valid = 1'b0;
    run_to_end(1'b0);
    expect_result(1, "key invalid after start");

    // a start in the done cycle is ignored, a start in the next cycle is taken
    set_check(-1);
    start_check();
    run_to_age(CHECK_CYCLES);
    start = 1'b1;
    tick();
    if (busy !== 1'b0) fail("start in the done cycle was taken");
    expect_result(1, "check before a start in its done cycle");
    set_check(2);
    start_check();
    run_to_age(CHECK_CYCLES);
    tick();
    expect_result(2, "check with a bit flipped in PATCH_TAG2");
    set_check(-1);
    start_check();
    run_to_end();
    expect_result(1, "check started in the cycle after done");

    // a drop with the start, while idle, does not stop it
    fill_table(TABLE_RANDOM);
    set_check(-1);
    drop = 1'b1;
    start_check();
    run_to_end();
    expect_result(1, "drop in the start cycle");
  endtask

  // A drop in every phase of the engine's schedule in the microarchitecture notes (compression n
  // from engine cycle 17 + 66n, bank reads from 133 to 4303, compare in 4571), each followed by a
  // check started in the next cycle
  task automatic test_drops();
    int at[$];
    at = '{1, 2, 16, 17, 18, 47, 82, 83, 123, 133, 134, 2017, 2081, 4303, 4306, 4307, 4383, 4439,
           4470, 4505, 4540, 4570, 4571, 4572, 4650, CHECK_CYCLES - 1, CHECK_CYCLES};
    foreach (at[k]) begin
      fill_table(TABLE_RANDOM);
      set_check(-1);
      start_check();
      run_to_age(at[k]);
      drop = 1'b1;
      tick();
      if (busy !== 1'b0 || last_done_ok != 0)
        fail($sformatf("drop in engine cycle %0d: busy %b, result %0d", at[k], busy, last_done_ok));
      set_check($urandom_range(1) ? -1 : $urandom_range(TAG_WORDS - 1));
      start_check();
      run_to_end();
      if (last_done_ok == 0) fail($sformatf("no result after a drop in engine cycle %0d", at[k]));
      last_done_ok = 0;
    end
  endtask

  // Resets of 1 to 3 cycles in the same phases, each followed by a check started in the first
  // cycle after reset. The first cycle of a reset is not compared, so a reset in the done cycle
  // may show the result or not.
  task automatic test_reset();
    int at[$];
    at = '{1, 17, 133, 2017, 4383, 4470, 4540, 4571, 4572, CHECK_CYCLES - 1, CHECK_CYCLES};
    foreach (at[k]) begin
      fill_table(TABLE_RANDOM);
      set_check(-1);
      start_check();
      run_to_age(at[k]);
      reset_pulse(1 + k % 3);
      if (at[k] < CHECK_CYCLES && last_done_ok != 0)
        fail($sformatf("result after a reset in engine cycle %0d", at[k]));
      last_done_ok = 0;
      set_check(-1);
      start_check();
      run_to_end();
      expect_result(1, $sformatf("check after a reset in engine cycle %0d", at[k]));
    end
  endtask

  // SEQUENCE
  initial begin
    string name;
    int    count;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("checks=%d", count)) count = 12;

    rst_n     = 1'b0;
    start     = 1'b0;
    drop      = 1'b0;
    key       = random_key();
    key_valid = 1'b0;
    version   = '0;
    crc       = '0;
    tag_exp   = '0;
    fill_table(TABLE_RANDOM);
    ticks(3);
    rst_n = 1'b1;

    case (name)
      "random": test_random(count);
      "edges":  test_edges();
      "drops":  test_drops();
      "reset":  test_reset();
      default:  fail({"unknown test ", name});
    endcase
    ticks(5);

    $display("auth: %0d checks started, %0d done (%0d tags passed, %0d refused, %0d keys refused)",
             checks_started, checks_done, tags_passed, tags_refused, keys_refused);
    $display("auth: %0d drops and %0d resets in a check, %0d starts ignored", drops_taken,
             resets_taken, starts_ignored);
    $display("auth: key state zero in %0d idle cycles, seen holding a key in %0d checks", clear_checks,
             live_checks);
    if (checks_done == 0) fail("no check completed");
    if (live_checks == 0) fail("key-bearing registers never seen holding a key");
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
