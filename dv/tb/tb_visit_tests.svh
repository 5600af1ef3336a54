  // VISIT COUNTER TESTS

  localparam logic [11:0] ALB_VISIT_CFG = 12'h0FC;
  localparam logic [11:0] ALB_VISIT_CTRL = 12'h700;
  localparam logic [11:0] ALB_VISIT_STATUS = 12'h704;
  localparam logic [11:0] ALB_VISIT_COUNTED = 12'h710;
  localparam logic [11:0] ALB_VISIT_MISSED = 12'h714;
  localparam logic [11:0] ALB_VISIT_FIRST_LO = 12'h718;
  localparam logic [11:0] ALB_VISIT_LAST_LO = 12'h720;
  localparam logic [11:0] ALB_VISIT_TABLE = 12'h728;
  localparam logic [11:0] ALB_VISIT_CRC = 12'h72C;
  localparam logic [11:0] ALB_VISIT_ERRS = 12'h730;
  localparam logic [11:0] ALB_VISIT_SAT = 12'h734;
  localparam logic [31:0] ALB_VISIT_SWAP = 32'h1;
  localparam logic [31:0] ALB_VISIT_CLEAR = 32'h2;
  localparam logic [31:0] ALB_ST_VISIT_ECC = 32'h0400_0000;
  localparam int ALB_EVT_VISIT_ECC = 8'h90;
  localparam int VISIT_SWEEP_CYCLES = 2048;

  // VISIT_STATUS bits
  localparam int VST_SWEEP = 0;
  localparam int VST_HELD_CLEAR = 1;
  localparam int VST_EPOCH_READY = 2;
  localparam int VST_SWAP_PEND = 3;
  localparam int VST_LIVE = 4;

  // Model state and totals (alb_model_visit_state, alb_model_visit_total)
  localparam int VS_LIVE = 0;
  localparam int VS_READOUT = 1;
  localparam int VS_SWEEP = 2;
  localparam int VS_RESET_SWEEP = 3;
  localparam int VS_HELD_CLEAR = 4;
  localparam int VS_EPOCH_READY = 5;
  localparam int VS_SWAP_PEND = 6;
  localparam int VS_INC = 7;
  localparam int VS_ADDR = 8;
  localparam int VS_VALID = 9;
  localparam int VS_INDEX = 10;
  localparam int VS_BANK = 11;
  localparam int VT_INCREMENTS = 0;
  localparam int VT_MISSED = 1;
  localparam int VT_TAKEN = 2;
  localparam int VT_REFUSED = 3;
  localparam int VT_SWEEPS = 4;
  localparam int VT_READS = 5;
  localparam int VT_ERRORS = 6;

  import "DPI-C" function int alb_model_apb_ready(
    input int addr,
    input int write
  );
  import "DPI-C" function longint alb_model_visit_word(
    input int bank,
    input int entry
  );
  import "DPI-C" function void alb_model_visit_deposit(
    input int bank,
    input int entry,
    input longint word
  );
  import "DPI-C" function longint alb_model_visit_encode(input int count);
  import "DPI-C" function int alb_model_visit_state(input int what);
  import "DPI-C" function longint alb_model_visit_total(input int what);

  longint visit_r1 = 0;  // model cycle of the first cycle after the latest reset
  longint visit_gtime_offset = 0;  // i_gtime less the model cycle
  int visit_wait_now = 0;  // wait states of the VISIT_DATA read in progress
  int visit_outcomes[4];  // VISIT_DATA reads: no wait, waited, PSLVERR in a sweep, double-bit PSLVERR
  int visit_macro_checks = 0;
  int visit_entries_read = 0;
  logic visit_traffic = 1'b0;  // random reads of the visit registers beside the test
  logic visit_traffic_data = 1'b0;  // and VISIT_DATA reads among them

  // Coverage of the readout and of the swap outcomes
  int cov_visit_read;
  int cov_visit_swap;
  longint visit_taken_seen = 0;
  longint visit_refused_seen = 0;

  covergroup cg_visit_read;
    outcome: coverpoint cov_visit_read {
      bins no_wait = {0};
      bins waited = {1};
      bins sweep_error = {2};
      bins double_error = {3};
    }
  endgroup

  covergroup cg_visit_swap;
    outcome: coverpoint cov_visit_swap {bins taken = {0}; bins refused = {1};}
  endgroup

  cg_visit_read cov_visit_reads = new();
  cg_visit_swap cov_visit_swaps = new();

  // Called every cycle before the model steps: PREADY of every VISIT_DATA access phase
  task automatic visit_cycle_check();
    int ready;
    if (rst_n && since_reset == 1) visit_r1 = alb_model_cycle();
    visit_gtime_offset = longint'(gtime) - alb_model_cycle();
    if (!(check_enable && powered)) return;
    if (psel && penable && since_reset > 2) begin
      ready = alb_model_apb_ready(int'(paddr), int'(pwrite));
      if (pready !== 1'(ready))
        mismatch($sformatf("PREADY of an access phase to 0x%03h", paddr), ready, pready);
    end
    if (psel && penable && !pwrite && paddr == ALB_VISIT_DATA && since_reset > 2) begin
      if (pready) begin
        cov_visit_read = !pslverr ? (visit_wait_now == 0 ? 0 : 1) :
            (alb_model_visit_state(VS_SWEEP) != 0 ? 2 : 3);
        visit_outcomes[cov_visit_read]++;
        cov_visit_reads.sample();
        visit_wait_now = 0;
      end else begin
        visit_wait_now++;
      end
    end
    if (alb_model_visit_total(VT_TAKEN) != visit_taken_seen) begin
      cov_visit_swap = 0;
      cov_visit_swaps.sample();
      visit_taken_seen = alb_model_visit_total(VT_TAKEN);
    end
    if (alb_model_visit_total(VT_REFUSED) != visit_refused_seen) begin
      cov_visit_swap = 1;
      cov_visit_swaps.sample();
      visit_refused_seen = alb_model_visit_total(VT_REFUSED);
    end
  endtask

  // CODE AND MACROS
  // SECDED encoder of the testbench, apart from the model's
  function automatic logic [38:0] visit_code(input logic [31:0] count);
    logic [5:0] check = '0;
    int k = 0;
    for (int column = 3; column < 64 && k < 32; column++) begin
      if ($countones(6'(column)) >= 2) begin
        if (count[k]) check ^= 6'(column);
        k++;
      end
    end
    return {^{check, count}, check, count};
  endfunction

  // The macros are reached through the RTL hierarchy, which a netlist does not keep
`ifdef TB_RTL_DEPOSIT
  function automatic logic [38:0] visit_macro(input int bank, input int entry);
    logic [10:0] word = 11'(entry);
    case ({bank[0], entry[11]})
      2'b00: return u_dut.u_visit.g_bank[0].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[word];
      2'b01: return u_dut.u_visit.g_bank[0].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[word];
      2'b10: return u_dut.u_visit.g_bank[1].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[word];
      default: return u_dut.u_visit.g_bank[1].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[word];
    endcase
  endfunction

  // Deposit into the design's macro and tell the model, at a negedge
  task automatic visit_poke(input int bank, input int entry, input logic [38:0] value);
    logic [10:0] word = 11'(entry);
    case ({bank[0], entry[11]})
      2'b00: u_dut.u_visit.g_bank[0].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[word] = value;
      2'b01: u_dut.u_visit.g_bank[0].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[word] = value;
      2'b10: u_dut.u_visit.g_bank[1].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[word] = value;
      default: u_dut.u_visit.g_bank[1].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[word] = value;
    endcase
    alb_model_visit_deposit(bank, entry, longint'(value));
  endtask
`else
  function automatic logic [38:0] visit_macro(input int bank, input int entry);
    $error("visit macro access needs the RTL hierarchy");
    return '0;
  endfunction

  task automatic visit_poke(input int bank, input int entry, input logic [38:0] value);
    require(1'b0, "visit macro deposit needs the RTL hierarchy");
  endtask
`endif

  task automatic visit_flip(input int bank, input int entry, input int bit_a, input int bit_b = -1);
    logic [38:0] value = visit_macro(bank, entry);
    value[bit_a] = ~value[bit_a];
    if (bit_b >= 0) value[bit_b] = ~value[bit_b];
    visit_poke(bank, entry, value);
  endtask

  // Every word of the four macros against the model
  task automatic visit_compare_macros(input string what);
    int bad = 0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int entry = 0; entry < 4096; entry++) begin
        logic [38:0] seen = visit_macro(bank, entry);
        logic [38:0] expected = 39'(alb_model_visit_word(bank, entry));
        if (seen !== expected) begin
          bad++;
          if (bad <= 4)
            mismatch($sformatf("%s: macro word of bank %0d entry %0d", what, bank, entry),
                     longint'(expected), longint'(seen));
        end
      end
    end
    visit_macro_checks++;
  endtask

  // SEQUENCE HELPERS
  task automatic visit_enable(input logic on);
    apb_write(ALB_VISIT_CFG, 32'(on));
    commit();
  endtask

  task automatic visit_start(input int period);
    start_common(period);
    tel_ready_pct = 100;
    visit_enable(1'b1);
    wait_cycles(1000 * period + 40);
  endtask

  task automatic visit_wait(input int what, input int value, input int limit, input string name);
    int k = 0;
    while (alb_model_visit_state(what) != value && k < limit) begin
      @(negedge clk);
      k++;
    end
    require(alb_model_visit_state(what) == value, $sformatf("%s not reached in %0d cycles", name, limit));
  endtask

  // A sync in the given model cycle
  task automatic visit_sync_at(input longint target);
    while (alb_model_cycle() < target) @(negedge clk);
    require(alb_model_cycle() == target, $sformatf("sync cycle %0d missed", target));
    gsync <= 1'b1;
    @(negedge clk);
    gsync <= 1'b0;
  endtask

  function automatic longint visit_gtime(input longint model_cycle);
    return model_cycle + visit_gtime_offset;
  endfunction

  // Access whose access phase starts in the given model cycle; the completing cycle is returned
  task automatic visit_access_at(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                                 input longint target, output logic [31:0] rdata, output logic err,
                                 output longint done);
    apb_acquire();
    while (alb_model_cycle() < target - 2) @(negedge clk);
    require(alb_model_cycle() == target - 2, $sformatf("access cycle %0d missed", target));
    apb_cycle(write, addr, wdata, 4'hF, rdata, err);
    done = alb_model_cycle() - 1;
    apb_busy = 1'b0;
  endtask

  // Two writes with no idle cycle between them, the second completing two cycles after the first
  task automatic visit_write_pair(input logic [11:0] addr_a, input logic [31:0] data_a,
                                  input logic [11:0] addr_b, input logic [31:0] data_b);
    apb_acquire();
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= addr_a;
    pwdata <= data_a;
    pstrb <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    @(negedge clk);
    penable <= 1'b0;
    paddr <= addr_b;
    pwdata <= data_b;
    @(negedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 1'b0;
  endtask

  // Back-to-back VISIT_DATA reads, from VISIT_ADDR = start when set_addr is given. The sum and
  // the number of non-zero counts exclude reads with PSLVERR.
  task automatic visit_burst(input int start, input int count, input logic set_addr, output longint sum,
                             output int nonzero, output int bad);
    logic [31:0] rdata;
    logic err;
    sum = 0;
    nonzero = 0;
    bad = 0;
    apb_acquire();
    if (set_addr) apb_cycle(1'b1, ALB_VISIT_ADDR, 32'(start), 4'hF, rdata, err);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= ALB_VISIT_DATA;
    pstrb <= 4'h0;
    for (int k = 0; k < count; k++) begin
      @(negedge clk);
      penable <= 1'b1;
      do @(posedge clk); while (!pready);
      if (pslverr) begin
        bad++;
      end else begin
        sum += longint'(prdata);
        nonzero += int'(prdata != 0);
      end
      @(negedge clk);
      penable <= 1'b0;
    end
    psel <= 1'b0;
    visit_entries_read += count;
    apb_busy = 1'b0;
  endtask

  task automatic visit_read_fields();
    logic [31:0] data;
    for (int a = 'h704; a <= 'h734; a += 4) if (a != 'h70C) apb_read(12'(a), data);
  endtask

  task automatic visit_swap_wait();
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    visit_wait(VS_EPOCH_READY, 1, 70000, "EPOCH_READY after SWAP");
  endtask

  task automatic visit_clear_wait();
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_CLEAR);
    wait_cycles(2);
    visit_wait(VS_HELD_CLEAR, 1, VISIT_SWEEP_CYCLES + 100, "HELD_CLEAR after CLEAR");
  endtask

  // Epoch fields and every entry of the held bank. Without errors, deposits and saturation the
  // counts of the bank add up to VISIT_COUNTED.
  task automatic visit_readout(input logic check_sum);
    logic [31:0] counted;
    longint sum;
    int nonzero, bad;
    visit_read_fields();
    visit_burst(0, 4096, 1'b1, sum, nonzero, bad);
    apb_read(ALB_VISIT_COUNTED, counted);
    $display("[%s] held bank %0d: %0d states visited, %0d visits, %0d read errors", test_name,
             alb_model_visit_state(VS_READOUT), nonzero, sum, bad);
    if (check_sum) begin
      require(bad == 0, "PSLVERR in a readout without injected errors");
      require(sum == longint'(counted), $sformatf(
              "held bank counts add up to %0d, VISIT_COUNTED reads %0d", sum, counted));
    end
    visit_compare_macros(phase);
  endtask

  // Reset whose first cycle after reset carries an access setup, as tb_top's own
  task automatic visit_reset(input int cycles, input logic [11:0] addr);
    reset_with_access(cycles, addr);
  endtask

  // The cluster goes towards P1 before a reset, as in the released reset tests
  task automatic visit_prepare_reset();
    policy_to_p1();
    for (int k = 0; k < 12000 && !(cmd_pstate == 4'd1 && settled_pstate == 4'd1); k++) @(negedge clk);
  endtask

  // Fixed activity and temperature with the command held at P15 by the QoS floor, so that every
  // period boundary looks up the same entry. U10 follows the load with a time constant of 10
  // windows, so the hold also waits until U10 is within 64 of its input, because a utilization edge
  // crossed later would move the index in mid-test.
  task automatic visit_hold_state(input int events, input int temp);
    logic [31:0] data;
    int settle = 0;
    event_sum = events;
    plant_temp = 12'(temp);
    apb_write(ALB_QOS_FLOOR, 32'd15);
    commit();
    wait_settled(20000);
    wait_cycles(4000);
    apb_read(ALB_UTIL, data);
    while (settle < 100 && (int'(data[15:0]) - 100 * events > 64 ||
                            100 * events - int'(data[15:0]) > 64)) begin
      wait_cycles(400);
      apb_read(ALB_UTIL, data);
      settle++;
    end
    require(settle < 100, $sformatf("U10 %0d not within 64 of %0d", data[15:0], 100 * events));
  endtask

  // Values read in the reset sweep against the register table
  task automatic visit_check_reset_values();
    logic [31:0] data;
    apb_read(ALB_VISIT_STATUS, data);
    require(data == 32'h1, $sformatf("VISIT_STATUS reads 0x%08h in the reset sweep", data));
    for (int a = 'h700; a <= 'h734; a += 4) begin
      if (a == 'h704 || a == 'h70C) continue;
      apb_read(12'(a), data);
      require(data == 0, $sformatf("visit register 0x%03h reads 0x%08h after reset", a, data));
    end
    apb_read(ALB_VISIT_CFG, data);
    require(data == 0, "VISIT_CFG not 0 after reset");
  endtask

  // BACKGROUND READS
  logic [11:0] visit_traffic_addr[] = '{
      ALB_VISIT_STATUS,
      ALB_VISIT_ADDR,
      ALB_VISIT_COUNTED,
      ALB_VISIT_MISSED,
      ALB_VISIT_FIRST_LO,
      ALB_VISIT_LAST_LO,
      ALB_VISIT_TABLE,
      ALB_VISIT_CRC,
      ALB_VISIT_ERRS,
      ALB_VISIT_SAT,
      ALB_VISIT_CFG,
      ALB_STATUS
  };

  initial begin
    logic [31:0] data;
    forever begin
      @(negedge clk);
      if (visit_traffic && rst_n && since_reset > 2) begin
        if (visit_traffic_data && $urandom_range(3) == 0) apb_read(ALB_VISIT_DATA, data);
        else apb_read(12'(visit_traffic_addr[$urandom_range(visit_traffic_addr.size()-1)]), data);
        repeat ($urandom_range(40)) @(negedge clk);
      end
    end
  end

  // TESTS

  // Macros compared in every cycle from B+15 to B+21 of the next boundary, so that the
  // write-back of the increment is seen in exactly B+19
  task automatic visit_watch_increment();
    longint b;
    wait_offset(300);
    b = alb_model_last_boundary() + 1000;
    for (longint c = b + 15; c <= b + 21; c++) begin
      wait_model_cycle(c);
      visit_compare_macros($sformatf("%s, B+%0d", phase, c - b));
    end
  endtask

  // Three epochs of mixed activity at PERIOD 1, each read out whole, then cleared
  task automatic test_visit_epochs();
    visit_start(1);
    traffic = 1'b1;
    visit_traffic = 1'b1;
    budget_pct = 2;
    visit_watch_increment();
    for (int epoch = 0; epoch < 3; epoch++) begin
      for (int k = 0; k < 4; k++) begin
        activity_max = $urandom_range(15);
        plant_temp = 12'(600 + $urandom_range(900));
        budget_value = 20'(1000 + $urandom_range(4000));
        work_pend = 1'($urandom_range(1));
        phase = $sformatf("epoch %0d phase %0d", epoch, k);
        wait_cycles(5000);
      end
      visit_watch_increment();
      phase = $sformatf("epoch %0d readout", epoch);
      visit_swap_wait();
      visit_readout(1'b1);
      visit_clear_wait();
    end
  endtask

  // SWAP written in B, in B+16 and in B-1; reads and address writes in B+1 to B+3 of a taken swap
  task automatic test_visit_swap_edges();
    logic [31:0] data;
    logic err;
    longint b, done;
    visit_start(1);
    activity_max = 8;

    phase = "SWAP written in the boundary cycle";
    wait_offset(300);
    b = alb_model_last_boundary() + 1000;
    apb_write_in(ALB_VISIT_CTRL, ALB_VISIT_SWAP, b);
    apb_read_in(ALB_VISIT_STATUS, data, b + 3);
    require(data[VST_LIVE] == 1'b0 && data[VST_SWAP_PEND], $sformatf(
            "SWAP written in B: VISIT_STATUS 0x%08h in B+3", data));
    apb_read_in(ALB_VISIT_STATUS, data, b + 1001);
    require(data[VST_LIVE] && !data[VST_SWAP_PEND], $sformatf(
            "SWAP written in B: VISIT_STATUS 0x%08h at the next boundary + 1", data));
    visit_wait(VS_EPOCH_READY, 1, 10, "EPOCH_READY");
    visit_readout(1'b1);
    visit_clear_wait();

    phase = "SWAP written in B+16";
    wait_offset(5);
    b = alb_model_last_boundary();
    apb_write_in(ALB_VISIT_CTRL, ALB_VISIT_SWAP, b + 16);
    apb_read_in(ALB_VISIT_STATUS, data, b + 1000);
    require(data[VST_LIVE] && data[VST_SWAP_PEND], $sformatf(
            "SWAP written in B+16: VISIT_STATUS 0x%08h in the next boundary", data));
    wait_model_cycle(b + 1004);
    apb_read(ALB_VISIT_LAST_LO, data);
    require(data == 32'(visit_gtime(b)), $sformatf(
            "visit of B not the latest of the old bank: VISIT_LAST_LO 0x%08h, B at 0x%08h", data,
            32'(visit_gtime(b))));
    visit_readout(1'b1);
    visit_clear_wait();

    phase = "SWAP in B-1, VISIT_DATA read in B+2";
    wait_offset(300);
    b = alb_model_last_boundary() + 1000;
    apb_write_in(ALB_VISIT_CTRL, ALB_VISIT_SWAP, b - 1);
    visit_access_at(1'b0, ALB_VISIT_DATA, 0, b + 2, data, err, done);
    require(done == b + 6 && !err, $sformatf("read in B+2 completed in B+%0d", done - b));
    visit_readout(1'b1);
    visit_clear_wait();

    phase = "SWAP, then VISIT_ADDR written in B+2";
    wait_offset(300);
    b = alb_model_last_boundary() + 1000;
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    visit_access_at(1'b1, ALB_VISIT_ADDR, 32'(alb_model_visit_state(VS_INDEX)), b + 2, data, err, done);
    visit_access_at(1'b0, ALB_VISIT_DATA, 0, b + 5, data, err, done);
    require(done == b + 6, $sformatf("read in B+5 after an address write in B+2 completed in B+%0d", done - b));
    apb_read(ALB_VISIT_ADDR, data);
    visit_readout(1'b1);
  endtask

  // V-3: swaps refused while the held bank is not clear and while a sweep runs
  task automatic test_visit_refuse();
    logic [31:0] data;
    longint b;
    visit_start(1);
    activity_max = 6;
    wait_cycles(3000);
    visit_swap_wait();

    phase = "SWAP with the held bank not clear";
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    wait_offset(5);
    apb_read(ALB_VISIT_STATUS, data);
    require(data[31:16] == 16'd1 && !data[VST_SWAP_PEND] && data[VST_LIVE], $sformatf(
            "VISIT_STATUS 0x%08h after a refused swap", data));

    phase = "CLEAR at W on a clear bank, SWAP at W+2, boundary inside the sweep";
    visit_clear_wait();
    wait_offset(100);
    visit_write_pair(ALB_VISIT_CTRL, ALB_VISIT_CLEAR, ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    wait_offset(5);
    apb_read(ALB_VISIT_STATUS, data);
    require(data[31:16] == 16'd2 && data[VST_SWEEP] && data[VST_LIVE], $sformatf(
            "VISIT_STATUS 0x%08h after a swap in a sweep", data));
    visit_wait(VS_HELD_CLEAR, 1, VISIT_SWEEP_CYCLES + 10, "end of the sweep");

    phase = "CLEAR completing in B-1 with a swap pending";
    wait_offset(100);
    b = alb_model_last_boundary() + 1000;
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    apb_write_in(ALB_VISIT_CTRL, ALB_VISIT_CLEAR, b - 1);
    apb_read_in(ALB_VISIT_STATUS, data, b + 2);
    require(data[31:16] == 16'd3 && data[VST_SWEEP] && data[VST_LIVE], $sformatf(
            "VISIT_STATUS 0x%08h in B+2 after CLEAR in B-1", data));
    visit_wait(VS_HELD_CLEAR, 1, VISIT_SWEEP_CYCLES + 10, "end of the sweep");

    phase = "sweep ending in B-1 with a swap pending";
    wait_offset(300);
    b = alb_model_last_boundary() + 3000;
    apb_write_in(ALB_VISIT_CTRL, ALB_VISIT_CLEAR, b - 1 - VISIT_SWEEP_CYCLES);
    wait_model_cycle(b - 500);
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    apb_read_in(ALB_VISIT_STATUS, data, b);
    require(data[VST_HELD_CLEAR] && !data[VST_SWEEP] && data[VST_SWAP_PEND], $sformatf(
            "VISIT_STATUS 0x%08h in B after a sweep ending in B-1", data));
    apb_read_in(ALB_VISIT_STATUS, data, b + 3);
    require(!data[VST_LIVE] && data[31:16] == 16'd3, $sformatf(
            "swap after a sweep ending in B-1 not taken: VISIT_STATUS 0x%08h", data));
    visit_wait(VS_EPOCH_READY, 1, 10, "EPOCH_READY");
    visit_readout(1'b1);
  endtask

  // V-1: VISIT_ADDR and VISIT_DATA during the clear sweep and the reset sweep
  task automatic test_visit_sweep_access();
    logic [31:0] data;
    logic err;
    longint sum;
    int nonzero, bad;
    visit_start(1);
    activity_max = 10;
    plant_temp = 12'd1000;
    wait_cycles(8000);
    visit_swap_wait();
    visit_readout(1'b1);

    phase = "CLEAR at W, VISIT_ADDR at W+2";
    visit_write_pair(ALB_VISIT_CTRL, ALB_VISIT_CLEAR, ALB_VISIT_ADDR, 32'd0);
    for (int k = 0; k < 6; k++) begin
      apb_xfer(1'b0, ALB_VISIT_DATA, '0, 4'h0, data, err);
      require(err && data == 0, "VISIT_DATA read in the clear sweep without PSLVERR");
      wait_cycles($urandom_range(100, 300));
      visit_compare_macros($sformatf("%s, inside the sweep", phase));
    end
    apb_write(ALB_VISIT_ADDR, 32'd4000);
    apb_read(ALB_VISIT_ADDR, data);
    require(data == 32'd4000, "VISIT_ADDR write in a sweep did not load the address");
    visit_wait(VS_HELD_CLEAR, 1, VISIT_SWEEP_CYCLES + 10, "end of the sweep");
    visit_burst(0, 4096, 1'b0, sum, nonzero, bad);
    require(sum == 0 && bad == 0, $sformatf("cleared bank holds %0d counts", sum));
    visit_compare_macros(phase);

    phase = "VISIT_ADDR and VISIT_DATA in the reset sweep";
    visit_prepare_reset();
    visit_reset(2, ALB_VISIT_ADDR);
    apb_write(ALB_VISIT_ADDR, 32'd17);
    for (int k = 0; k < 4; k++) begin
      apb_xfer(1'b0, ALB_VISIT_DATA, '0, 4'h0, data, err);
      require(err, "VISIT_DATA read in the reset sweep without PSLVERR");
      wait_cycles($urandom_range(200, 400));
      visit_compare_macros($sformatf("%s, inside the sweep", phase));
    end
    apb_read(ALB_VISIT_ADDR, data);
    require(data == 32'd17, "VISIT_ADDR changed in the reset sweep");
    visit_wait(VS_RESET_SWEEP, 0, VISIT_SWEEP_CYCLES, "end of the reset sweep");
    wait_cycles(4);
    visit_burst(0, 4096, 1'b0, sum, nonzero, bad);
    require(sum == 0 && bad == 0, "bank not zero after the reset sweep");
    visit_compare_macros(phase);
    wait_cycles(30);
    pulse_sync();
    wait_boot();
  endtask

  // V-2: a read that wraps to entry 0, CLEAR and a swap, then a read without a new VISIT_ADDR
  task automatic test_visit_wrap();
    logic [31:0] data;
    longint sum;
    int nonzero, bad;
    visit_start(1);
    activity_max = 4;
    wait_cycles(4000);
    visit_swap_wait();
    visit_readout(1'b1);

    phase = "wrap to entry 0";
    visit_poke(alb_model_visit_state(VS_READOUT), 0, visit_code(32'd1234));
    visit_poke(alb_model_visit_state(VS_LIVE), 0, visit_code(32'd777));
    visit_burst(4094, 2, 1'b1, sum, nonzero, bad);
    apb_read(ALB_VISIT_ADDR, data);
    require(data == 0, "VISIT_ADDR did not wrap to 0");
    phase = "CLEAR and swap after the wrap";
    visit_clear_wait();
    visit_swap_wait();
    visit_burst(0, 1, 1'b0, sum, nonzero, bad);
    require(sum == 777 && bad == 0, $sformatf(
            "first read after CLEAR and swap returned %0d, not the new held bank's 777", sum));
    visit_read_fields();
    visit_compare_macros(phase);
  endtask

  // V-4: a restarting sync at B+16 to B+19 with a swap pending, and at B+20 and B+21 past the
  // write-back
  task automatic test_visit_resync_swap();
    logic [31:0] data;
    longint b;
    visit_start(1);
    activity_max = 12;
    for (int offset = 16; offset <= 21; offset++) begin
      phase = $sformatf("restart at B+%0d with a swap pending", offset);
      plant_temp = 12'(700 + 100 * (offset - 16));
      wait_cycles(2500);
      wait_offset(100);
      b = alb_model_last_boundary() + 1000;
      apb_write_in(ALB_VISIT_CTRL, ALB_VISIT_SWAP, b + 5);
      visit_sync_at(b + offset);
      visit_wait(VS_EPOCH_READY, 1, 10, "EPOCH_READY after the restart");
      apb_read(ALB_VISIT_LAST_LO, data);
      require(data == 32'(visit_gtime(b)), $sformatf(
              "visit of B missing from the old epoch: VISIT_LAST_LO 0x%08h, B at 0x%08h", data,
              32'(visit_gtime(b))));
      if (offset == 16 || offset == 19) visit_readout(1'b1);
      else visit_read_fields();
      visit_clear_wait();
    end
  endtask

  // Restarts in B+1 to B+15 (no visit) and at B+16 (the visit counts)
  task automatic test_visit_resync();
    longint b;
    int offsets[] = '{1, 7, 15, 16, 15, 16};
    visit_start(1);
    activity_max = 9;
    foreach (offsets[k]) begin
      phase = $sformatf("restart at B+%0d", offsets[k]);
      plant_temp = 12'(650 + 150 * k);
      wait_offset(500);
      b = alb_model_last_boundary() + 1000;
      visit_sync_at(b + offsets[k]);
      wait_cycles(1200);
      visit_swap_wait();
      visit_readout(1'b1);
      visit_clear_wait();
    end
  endtask

  // Patch switch, revert and fallback inside an epoch and at the boundary of a swap
  task automatic test_visit_patch();
    logic [31:0] data;
    longint b;
    visit_start(1);
    activity_max = 8;
    traffic = 1'b1;

    phase = "switch and revert inside an epoch";
    load_patch(0, 0, 1'b1);
    wait_cycles(3000);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_REVERT);
    wait_cycles(3000);
    visit_swap_wait();
    visit_read_fields();
    apb_read(ALB_VISIT_TABLE, data);
    require(data[31:16] == 16'd2, $sformatf("two table changes expected, VISIT_TABLE 0x%08h", data));
    visit_clear_wait();

    phase = "switch at the boundary of a swap";
    load_patch(0, 0, 1'b0);
    wait_offset(400);
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_ARM);
    b = alb_model_last_boundary() + 1000;
    visit_wait(VS_EPOCH_READY, 1, 3000, "EPOCH_READY");
    apb_read(ALB_VISIT_TABLE, data);
    require(data[31:16] == 16'd0, $sformatf("switch at the swap counted in the old epoch: 0x%08h", data));
    visit_clear_wait();
    wait_cycles(3000);
    visit_swap_wait();
    visit_read_fields();
    apb_read(ALB_VISIT_TABLE, data);
    require(data[2:0] == 3'b011 && data[31:16] == 16'd0, $sformatf(
            "epoch started by a switch at its swap: VISIT_TABLE 0x%08h", data));
    apb_read(ALB_VISIT_CRC, data);
    visit_clear_wait();

    phase = "revert at the boundary of a swap";
    wait_offset(400);
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_REVERT);
    visit_wait(VS_EPOCH_READY, 1, 3000, "EPOCH_READY");
    visit_read_fields();
    visit_clear_wait();

    phase = "fallback entry inside an epoch, and at the boundary of a swap";
    load_patch(0, 1, 1'b1);
    wait_cycles(2000);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_REVERT);
    wait_cycles(2000);
    load_patch(0, 1, 1'b0);
    wait_offset(300);
    b = alb_model_last_boundary() + 1000;
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    apb_write_in(ALB_PATCH_CTRL, ALB_PATCH_ARM, b + 2 - 264);
    visit_wait(VS_EPOCH_READY, 1, 3000, "EPOCH_READY");
    visit_read_fields();
    apb_read(ALB_VISIT_TABLE, data);
    require(data[31:16] == 16'd2, $sformatf("fallback entry and exit, VISIT_TABLE 0x%08h", data));
    visit_clear_wait();
    wait_cycles(2000);
    visit_swap_wait();
    visit_read_fields();
    apb_read(ALB_VISIT_TABLE, data);
    require(data[2:0] == 3'b110 && data[31:16] == 16'd0, $sformatf(
            "epoch started in fallback: VISIT_TABLE 0x%08h", data));
    visit_readout(1'b1);
  endtask

  // Counts deposited near 2^32 - 1 at the visited entry, with and without a single-bit error
  task automatic test_visit_saturate();
    logic [31:0] data;
    int bank, entry;
    visit_start(1);
    visit_hold_state(40, 900);
    for (int k = 0; k < 2; k++) begin
      phase = k == 0 ? "deposit 2^32 - 2" : "deposit 2^32 - 1 with a flipped bit";
      wait_offset(100);
      bank  = alb_model_visit_state(VS_BANK);
      entry = alb_model_visit_state(VS_INDEX);
      if (k == 0) visit_poke(bank, entry, visit_code(32'hFFFF_FFFE));
      else begin
        visit_poke(bank, entry, visit_code(32'hFFFF_FFFF));
        visit_flip(bank, entry, 7);
      end
      wait_cycles(3000);
      require(alb_model_visit_state(VS_INDEX) == entry, "index moved during the saturation run");
      visit_swap_wait();
      apb_read(ALB_VISIT_SAT, data);
      require(data[15:0] == 16'(k == 0 ? 2 : 3), $sformatf("VISIT_SAT reads %0d", data[15:0]));
      apb_write(ALB_VISIT_ADDR, 32'(entry));
      apb_read(ALB_VISIT_DATA, data);
      require(data == 32'hFFFF_FFFF, $sformatf("saturated entry reads 0x%08h", data));
      visit_readout(1'b0);
      visit_clear_wait();
    end
  endtask

  // Single- and double-bit errors in both banks, on the increment and on the readout
  task automatic test_visit_ecc();
    logic [31:0] data;
    logic err;
    int bank, entry;
    int entries[4];
    logic [31:0] counts[4];
    visit_start(1);
    visit_hold_state(64, 1100);
    apb_write(ALB_IRQ_EN, ALB_ST_VISIT_ECC);
    for (int round = 0; round < 2; round++) begin
      phase = $sformatf("errors on the increment, live bank %0d", alb_model_visit_state(VS_LIVE));
      wait_offset(100);
      bank  = alb_model_visit_state(VS_BANK);
      entry = alb_model_visit_state(VS_INDEX);
      visit_flip(bank, entry, 38 - 13 * round);
      wait_cycles(1000);
      visit_flip(bank, entry, 3 + round, 35);
      wait_cycles(1000);
      apb_read(ALB_STATUS, data);
      require((data & ALB_ST_VISIT_ECC) != 0, "STATUS.VISIT_ECC not set by a double-bit error");
      require(irq, "o_irq not raised by VISIT_ECC");
      apb_write(ALB_STATUS, ALB_ST_VISIT_ECC);
      wait_cycles(2000);
      visit_flip(bank, entry, 20, 21);
      wait_cycles(1000);
      visit_swap_wait();

      phase = $sformatf("errors on the readout of bank %0d", alb_model_visit_state(VS_READOUT));
      for (int k = 0; k < 4; k++) begin
        entries[k] = (entry + 1000 * k + $urandom_range(99)) % 4096;
        counts[k] = k == 0 ? 32'(alb_model_visit_word(alb_model_visit_state(VS_READOUT), entry)) : 32'(1000 + k);
        if (k != 0) visit_poke(alb_model_visit_state(VS_READOUT), entries[k], visit_code(counts[k]));
      end
      visit_flip(alb_model_visit_state(VS_READOUT), entries[1], 0);
      visit_flip(alb_model_visit_state(VS_READOUT), entries[2], 33, 38);
      visit_flip(alb_model_visit_state(VS_READOUT), entries[3], 31);
      for (int k = 1; k < 4; k++) begin
        apb_write(ALB_VISIT_ADDR, 32'(entries[k]));
        apb_xfer(1'b0, ALB_VISIT_DATA, '0, 4'h0, data, err);
        require(err == (k == 2), $sformatf("PSLVERR %0b reading entry %0d", err, entries[k]));
        require(data == counts[k], $sformatf("entry %0d read 0x%08h, wrote 0x%08h", entries[k], data, counts[k]));
      end
      visit_readout(1'b0);
      visit_clear_wait();
    end
  endtask

  // Reset during an increment and during a clear sweep
  task automatic test_visit_reset_mid();
    logic [31:0] data;
    longint sum;
    int nonzero, bad;
    visit_start(1);
    activity_max = 10;
    traffic = 1'b1;
    visit_traffic = 1'b1;
    wait_cycles(4000);
    visit_prepare_reset();
    wait_cycles(500);

    phase = "reset in B+17, inside an increment";
    traffic = 1'b0;
    visit_traffic = 1'b0;
    wait_offset(16);
    require(alb_model_visit_state(VS_INC) == 1, "no increment in flight at B+16");
    visit_reset(1, ALB_VISIT_STATUS);
    visit_check_reset_values();
    visit_wait(VS_RESET_SWEEP, 0, VISIT_SWEEP_CYCLES, "end of the reset sweep");
    wait_cycles(4);
    visit_burst(0, 4096, 1'b1, sum, nonzero, bad);
    require(sum == 0 && bad == 0, "held bank not zero after a reset in an increment");
    visit_compare_macros(phase);
    wait_cycles(30);
    pulse_sync();
    wait_boot();
    visit_enable(1'b1);
    traffic = 1'b1;
    visit_traffic = 1'b1;
    wait_cycles(5000);
    visit_swap_wait();
    visit_readout(1'b1);
    visit_prepare_reset();

    phase = "reset inside a clear sweep";
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_CLEAR);
    wait_cycles($urandom_range(300, 1500));
    traffic = 1'b0;
    visit_traffic = 1'b0;
    visit_reset(3, ALB_VISIT_DATA);
    apb_read(ALB_VISIT_STATUS, data);
    visit_wait(VS_RESET_SWEEP, 0, VISIT_SWEEP_CYCLES, "end of the reset sweep");
    wait_cycles(4);
    visit_compare_macros(phase);
    wait_cycles(30);
    pulse_sync();
    wait_boot();
  endtask

  // Accesses in the first cycle after reset, register values in the reset sweep, and a swap taken
  // at a first sync in R+2049, the cycle after the sweep's last write
  task automatic test_visit_first_access();
    logic [31:0] data;
    logic err;
    foreach (margin_level[s]) margin_level[s] = 32;
    check_enable = 1'b1;
    tel_ready_pct = 100;

    phase = "VISIT_DATA in the first cycle after reset";
    visit_reset(5, ALB_VISIT_DATA);
    visit_check_reset_values();
    apb_write(ALB_VISIT_ADDR, 32'd77);
    apb_xfer(1'b0, ALB_VISIT_DATA, '0, 4'h0, data, err);
    require(err, "VISIT_DATA read in the reset sweep without PSLVERR");
    apb_write(ALB_PERIOD, 1);
    visit_enable(1'b1);
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    visit_sync_at(visit_r1 + VISIT_SWEEP_CYCLES);
    apb_read_in(ALB_VISIT_STATUS, data, visit_r1 + VISIT_SWEEP_CYCLES + 5);
    require(data[VST_LIVE] && data[VST_EPOCH_READY], $sformatf(
            "swap at the first sync in R+2049 not taken: VISIT_STATUS 0x%08h", data));
    visit_read_fields();
    apb_read(ALB_VISIT_DATA, data);
    wait_boot();
    wait_cycles(3000);

    phase = "VISIT_STATUS in the first cycle after a reset in mid-traffic";
    visit_reset(3, ALB_VISIT_STATUS);
    visit_check_reset_values();
    wait_cycles(30);
    pulse_sync();
    wait_boot();
  endtask

  // A first sync with B+15 in the sweep's last cycle R+2048 (missed) and in R+2049 (counted)
  task automatic test_visit_sweep_edge();
    logic [31:0] data;
    foreach (margin_level[s]) margin_level[s] = 32;
    check_enable = 1'b1;
    tel_ready_pct = 100;
    for (int k = 0; k < 2; k++) begin
      phase = $sformatf("first boundary with B+15 = R+%0d", 2048 + k);
      visit_reset(k == 0 ? 5 : 3, ALB_ID);
      apb_write(ALB_PERIOD, 1);
      visit_enable(1'b1);
      visit_sync_at(visit_r1 + 2032 + k);
      apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
      visit_wait(VS_EPOCH_READY, 1, 1100, "EPOCH_READY");
      apb_read(ALB_VISIT_MISSED, data);
      require(data == 32'(1 - k), $sformatf("VISIT_MISSED reads %0d", data));
      apb_read(ALB_VISIT_COUNTED, data);
      require(data == 32'(k), $sformatf("VISIT_COUNTED reads %0d", data));
      visit_read_fields();
      wait_boot();
      wait_cycles(3000 - 1100);
    end
  endtask

  // VISIT_EN set by a commit at B counts B; cleared by a commit at B2, B2 is missed
  task automatic test_visit_enable();
    logic [31:0] data;
    longint b;
    start_common(1);
    tel_ready_pct = 100;
    activity_max = 7;
    traffic = 1'b1;
    wait_cycles(3500);
    for (int k = 0; k < 2; k++) begin
      phase = $sformatf("VISIT_EN set at B, round %0d", k);
      apb_write(ALB_VISIT_CFG, 32'h1);
      wait_offset(200);
      b = alb_model_last_boundary() + 1000;
      apb_write_in(ALB_CTRL, ALB_CTRL_COMMIT_REQ, b - 1);
      wait_model_cycle(b + 3100);
      phase = $sformatf("VISIT_EN cleared at B2, round %0d", k);
      apb_write(ALB_VISIT_CFG, 32'h0);
      apb_write_in(ALB_CTRL, ALB_CTRL_COMMIT_REQ, b + 4000 - 1);
      wait_cycles(3000);
      visit_swap_wait();
      visit_read_fields();
      apb_read(ALB_VISIT_COUNTED, data);
      require(data == 32'd4, $sformatf("VISIT_COUNTED reads %0d, expected B to B2 - 1000", data));
      visit_readout(1'b1);
      visit_clear_wait();
    end
  endtask

  // CLEAR during a bulk read, with an entry valid and with a fetch in flight; CLEAR in B to B+3
  // of a taken swap
  task automatic test_visit_clear_fetch();
    logic [31:0] data;
    logic err;
    longint sum, b, done;
    int nonzero, bad;
    int offsets[] = '{0, 2, 3};
    visit_start(1);
    activity_max = 11;
    wait_cycles(6000);
    visit_swap_wait();

    phase = "CLEAR during a bulk read, entry valid";
    visit_burst(0, 700, 1'b1, sum, nonzero, bad);
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_CLEAR);
    visit_burst(0, 3, 1'b0, sum, nonzero, bad);
    require(bad == 3, "VISIT_DATA in a sweep without PSLVERR");
    visit_wait(VS_HELD_CLEAR, 1, VISIT_SWEEP_CYCLES + 10, "end of the sweep");
    visit_burst(0, 4096 - 700, 1'b0, sum, nonzero, bad);
    require(sum == 0 && bad == 0, "entries after a CLEAR in a bulk read not zero");

    phase = "CLEAR during a bulk read, fetch in flight";
    wait_cycles(3000);
    visit_swap_wait();
    visit_burst(0, 300, 1'b1, sum, nonzero, bad);
    visit_write_pair(ALB_VISIT_ADDR, 32'(alb_model_visit_state(VS_INDEX)), ALB_VISIT_CTRL, ALB_VISIT_CLEAR);
    visit_wait(VS_HELD_CLEAR, 1, VISIT_SWEEP_CYCLES + 10, "end of the sweep");
    visit_burst(0, 4096, 1'b0, sum, nonzero, bad);
    require(sum == 0 && bad == 0, "entries after a CLEAR with a fetch in flight not zero");
    visit_compare_macros(phase);

    foreach (offsets[k]) begin
      phase = $sformatf("CLEAR in B+%0d of a taken swap", offsets[k]);
      wait_cycles(1500);
      wait_offset(300);
      b = alb_model_last_boundary() + 1000;
      apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
      visit_access_at(1'b1, ALB_VISIT_CTRL, ALB_VISIT_CLEAR, b + offsets[k], data, err, done);
      apb_read_in(ALB_VISIT_STATUS, data, b + (offsets[k] == 0 ? 4 : offsets[k] + 3));
      require(data[VST_SWEEP] && !data[VST_EPOCH_READY], $sformatf(
              "deferred clear: VISIT_STATUS 0x%08h after CLEAR in B+%0d", data, offsets[k]));
      require(alb_model_visit_total(VT_TAKEN) == longint'(3 + k), "swap not taken");
      visit_wait(VS_HELD_CLEAR, 1, VISIT_SWEEP_CYCLES + 10, "end of the deferred sweep");
      visit_burst(0, 4096, 1'b1, sum, nonzero, bad);
      require(sum == 0 && bad == 0, "deferred clear left counts");
    end
    visit_compare_macros(phase);
  endtask

  // A VISIT_DATA read in the boundary cycle of a taken swap, with an entry valid. The
  // specification drops the entry at B without saying whether a read in B still takes it; this
  // test follows the reading that it does, and that its fetch of the next entry is dropped.
  task automatic test_visit_read_at_swap();
    logic [31:0] data;
    logic err;
    longint b, done;
    visit_start(1);
    activity_max = 5;
    wait_cycles(3000);
    phase = "VISIT_DATA read in B of a taken swap";
    wait_offset(300);
    b = alb_model_last_boundary() + 1000;
    visit_poke(alb_model_visit_state(VS_READOUT), 300, visit_code(32'd55));
    visit_poke(alb_model_visit_state(VS_LIVE), 301, visit_code(32'd66));
    apb_write(ALB_VISIT_ADDR, 32'd300);
    apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
    visit_access_at(1'b0, ALB_VISIT_DATA, 0, b, data, err, done);
    require(done == b && data == 32'd55, $sformatf("read in B completed in B+%0d with %0d", done - b, data));
    apb_xfer(1'b0, ALB_VISIT_DATA, '0, 4'h0, data, err);
    require(data == 32'd66, $sformatf("next read returned %0d, not entry 301 of the new held bank", data));
    visit_readout(1'b0);
  endtask

  // Random visit traffic with reads and writes of every visit register, error injection,
  // restarting syncs, patch loads and a reset in mid-traffic
  task automatic test_visit_random();
    logic [31:0] data;
    logic err;
    longint sum;
    int nonzero, bad;
    visit_start(1);
    traffic = 1'b1;
    traffic_writes = 1'b1;
    visit_traffic = 1'b1;
    visit_traffic_data = 1'b1;
    traffic_visit = 1'b1;
    back_to_back_pct = 50;
    budget_pct = 2;
    for (int step = 0; step < 40; step++) begin
      int action = $urandom_range(11);
      phase = $sformatf("random step %0d action %0d", step, action);
      activity_max = $urandom_range(15);
      plant_temp = 12'(600 + $urandom_range(900));
      case (action)
        0: apb_write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
        1: apb_write(ALB_VISIT_CTRL, ALB_VISIT_CLEAR);
        2: apb_write(ALB_VISIT_CTRL, 32'($urandom_range(3)));
        3: apb_xfer(1'b1, ALB_VISIT_ADDR, $urandom(), 4'($urandom_range(1, 15)), data, err);
        4: visit_burst($urandom_range(4095), $urandom_range(1, 300), 1'($urandom_range(1)), sum,
                       nonzero, bad);
        5: visit_read_fields();
        6: begin
          apb_write(ALB_VISIT_CFG, 32'($urandom_range(7)));
          commit();
        end
        7: visit_flip($urandom_range(1), $urandom_range(4095), $urandom_range(38),
                      $urandom_range(1) ? int'($urandom_range(38)) : -1);
        8: begin
          wait_offset($urandom_range(1, 40));
          pulse_sync();
        end
        9: apb_xfer(1'b1, 12'($urandom_range('h700, 'h734) & 12'hFFC), $urandom(), 4'hF, data, err);
        10: begin
          if (alb_model_visit_state(VS_HELD_CLEAR) != 0) begin
            visit_swap_wait();
            visit_readout(1'b0);
          end else if (alb_model_visit_state(VS_SWEEP) == 0) begin
            visit_clear_wait();
          end
        end
        default: visit_flip(alb_model_visit_state(VS_BANK), alb_model_visit_state(VS_INDEX),
                            $urandom_range(38), $urandom_range(1) ? int'($urandom_range(38)) : -1);
      endcase
      wait_cycles($urandom_range(200, 2500));
      if (step == 25) begin
        phase = "reset in mid-traffic";
        visit_prepare_reset();
        traffic = 1'b0;
        visit_traffic = 1'b0;
        visit_reset($urandom_range(1, 4), step % 2 ? ALB_VISIT_DATA : ALB_VISIT_STATUS);
        traffic = 1'b1;
        visit_traffic = 1'b1;
        wait_cycles(30);
        pulse_sync();
        wait_boot();
        visit_enable(1'b1);
      end
    end
    visit_traffic = 1'b0;
    traffic = 1'b0;
    wait_cycles(100);
    visit_compare_macros("end of the random run");
  endtask

  task automatic run_visit_test(input string name);
    case (name)
      "visit_epochs": test_visit_epochs();
      "visit_swap_edges": test_visit_swap_edges();
      "visit_refuse": test_visit_refuse();
      "visit_sweep_access": test_visit_sweep_access();
      "visit_wrap": test_visit_wrap();
      "visit_resync_swap": test_visit_resync_swap();
      "visit_resync": test_visit_resync();
      "visit_patch": test_visit_patch();
      "visit_saturate": test_visit_saturate();
      "visit_ecc": test_visit_ecc();
      "visit_reset_mid": test_visit_reset_mid();
      "visit_first_access": test_visit_first_access();
      "visit_sweep_edge": test_visit_sweep_edge();
      "visit_enable": test_visit_enable();
      "visit_clear_fetch": test_visit_clear_fetch();
      "visit_read_at_swap": test_visit_read_at_swap();
      "visit_random": test_visit_random();
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase
    visit_traffic = 1'b0;
    if (alb_model_visit_state(VS_RESET_SWEEP) == 0) visit_compare_macros("end of the test");
    $display(
        "[%s] visits %0d, missed %0d, swaps %0d taken and %0d refused, sweeps %0d, entries read %0d, errors found %0d, macro compares %0d",
        name, alb_model_visit_total(VT_INCREMENTS), alb_model_visit_total(VT_MISSED),
        alb_model_visit_total(VT_TAKEN), alb_model_visit_total(VT_REFUSED),
        alb_model_visit_total(VT_SWEEPS), visit_entries_read, alb_model_visit_total(VT_ERRORS),
        visit_macro_checks);
    $display("[%s] VISIT_DATA reads: %0d without wait, %0d waited, %0d in a sweep, %0d double-bit",
             name, visit_outcomes[0], visit_outcomes[1], visit_outcomes[2], visit_outcomes[3]);
  endtask
