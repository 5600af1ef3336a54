// Directed unit testbench of the visit counters against expectations kept from the specification.
module tb_visit;
  import alb_pkg::*;

  localparam int unsigned N_SLOT = SLOT_CMD + 1;
  localparam int unsigned ENTRIES = VISIT_ENTRIES;
  localparam int unsigned HALF = ENTRIES / 2;
  localparam longint SWEEP_CYCLES = longint'(HALF);
  localparam longint GTIME_BASE = 64'h0000_0123_4567_0000;
  localparam longint MAX_CYCLES = 400_000;

  // DUT PORTS
  logic                           clk = 1'b0;
  logic                           rst_n;
  logic          [  N_SLOT-1:0]   slot;
  logic                           slot_period;
  logic          [ GTIME_W-1:0]   gtime;
  visit_cfg_t                     cfg;
  policy_idx_t                    index;
  patch_status_t                  pstat;
  logic          [   CRC_W-1:0]   crc;
  visit_req_t                     req;
  visit_rsp_t                     rsp;
  evt_t                           evt;
  logic                           sts_ecc;

  always #5 clk = ~clk;

  alb_visit dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_slot          (slot),
      .i_slot_period   (slot_period),
      .i_gtime         (gtime),
      .i_cfg           (cfg),
      .i_index         (index),
      .i_patch_status  (pstat),
      .i_patch_crc_calc(crc),
      .i_req           (req),
      .o_rsp           (rsp),
      .o_evt           (evt),
      .o_sts_ecc       (sts_ecc)
  );

  // EXPECTATIONS
  typedef struct {
    longint counted;
    longint missed;
    longint first;
    longint last;
    int     saturating;
    int     single_err;
    int     double_err;
    int     changes;
    int     start_table;
    longint start_crc;
  } epoch_exp_t;

  longint     cyc;
  longint     reset_end;  // R+1
  longint     last_bnd;
  logic       last_kind;
  bit         have_bnd;
  int         errors = 0;

  longint     m_count     [2][ENTRIES];
  epoch_exp_t m_epoch     [2];
  bit         m_live;
  bit         m_view;
  bit         m_held_clear;
  bit         m_sweep;
  bit         m_sweep_all;
  longint     m_sweep_left;
  bit         m_swap_pend;
  int         m_refused;
  bit         m_defer;
  longint     m_swap_at;
  bit         m_epoch_ready;
  bit         m_bnd_bank;
  longint     m_bnd_time;
  int         m_index;
  int         m_ecc_expect;  // cycle of an expected VISIT_ECC, or -1
  int         m_ecc_data;
  int         m_prev_table;
  int         force_index = -1;
  int         target_list[] = '{100, 3000, 2047, 100, 3000};

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endfunction

  function automatic void epoch_zero(int bank);
    m_epoch[bank] = '{default: 0};
  endfunction

  function automatic int table_of(patch_status_t status);
    return int'(status[VISIT_TABLE_LSB+:VISIT_TABLE_W]);
  endfunction

  // The state the model keeps is that of the cycle just ended, taken from the inputs driven in it
  function automatic void model_end_of_cycle();
    bit bnd_period;
    bit take;
    bit in_window;
    int table_now;
    bnd_period = slot[0] && slot_period;
    take = 1'b0;
    in_window = (m_swap_at >= 0) && (cyc >= m_swap_at + 1) && (cyc <= m_swap_at + 3);

    // table changes, before a restart of the live epoch
    table_now = table_of(pstat);
    if (cyc > reset_end && table_now != m_prev_table) begin
      if (!((m_swap_at >= 0) && (cyc >= m_swap_at + 1) && (cyc <= m_swap_at + 4))) begin
        if (m_epoch[m_live].changes < 16'hFFFF) m_epoch[m_live].changes++;
      end
    end
    m_prev_table = table_now;
    if (cyc == reset_end) m_epoch[0].start_table = table_now;

    if (bnd_period && m_swap_pend) begin
      take = m_held_clear && !m_sweep;
      if (take) begin
        m_live       = !m_live;
        m_held_clear = 1'b0;
        m_swap_at    = cyc;
      end else if (m_refused < 16'hFFFF) begin
        m_refused++;
      end
    end
    if (bnd_period) begin
      m_swap_pend = 1'b0;
      m_bnd_bank  = m_live;
      m_bnd_time  = gtime;
    end
    if (req.swap) m_swap_pend = 1'b1;

    if (slot[4] && slot_period) m_index = int'(index);

    if (slot[SLOT_CMD-1] && slot_period) begin
      if (cfg.en && !(m_sweep && m_sweep_all)) begin
        if (m_count[m_bnd_bank][m_index] == 64'hFFFF_FFFF) m_epoch[m_bnd_bank].saturating++;
        else m_count[m_bnd_bank][m_index]++;
        if (m_epoch[m_bnd_bank].counted == 0) m_epoch[m_bnd_bank].first = m_bnd_time;
        m_epoch[m_bnd_bank].last = m_bnd_time;
        m_epoch[m_bnd_bank].counted++;
      end else begin
        m_epoch[m_bnd_bank].missed++;
      end
    end

    // handover and restart of a taken swap
    if (m_swap_at >= 0 && cyc == m_swap_at + 3) begin
      m_view = !m_live;
      m_epoch_ready = 1'b1;
    end
    if (m_swap_at >= 0 && cyc == m_swap_at + 4) begin
      epoch_zero(m_live);
      m_epoch[m_live].start_table = table_now;
      m_epoch[m_live].start_crc   = (table_now & 1) ? longint'(crc) : 0;
    end

    // sweeps
    if (m_sweep) begin
      m_sweep_left--;
      if (m_sweep_left == 0) begin
        m_sweep = 1'b0;
        m_held_clear = 1'b1;
      end
    end
    if ((req.clear && !m_sweep && !m_defer) || (m_defer && m_swap_at >= 0 && cyc == m_swap_at + 3))
    begin
      if (!m_defer && (take || in_window)) begin
        m_defer = 1'b1;
      end else begin
        m_defer       = 1'b0;
        m_sweep       = 1'b1;
        m_sweep_all   = 1'b0;
        m_sweep_left  = SWEEP_CYCLES;
        m_held_clear  = 1'b0;
        m_epoch_ready = 1'b0;
        epoch_zero(!m_live);
        for (int i = 0; i < ENTRIES; i++) m_count[!m_live][i] = 0;
      end
    end
  endfunction

  // CYCLE STEP
  task automatic step(input bit bnd = 1'b0, input bit period = 1'b1);
    longint age;
    model_end_of_cycle();
    @(posedge clk);
    #1;
    cyc++;
    gtime       = GTIME_BASE + cyc;
    index       = (force_index >= 0) ? policy_idx_t'(force_index) : policy_idx_t'($urandom);
    req.swap    = 1'b0;
    req.clear   = 1'b0;
    req.addr_we = 1'b0;
    req.data_rd = 1'b0;
    if (bnd) begin
      last_bnd  = cyc;
      last_kind = period;
      have_bnd  = 1'b1;
    end
    age         = cyc - last_bnd;
    slot        = (have_bnd && age <= SLOT_CMD) ? N_SLOT'(1) << age : '0;
    slot_period = last_kind;
    #1;
    if (m_ecc_expect >= 0 && cyc == m_ecc_expect) begin
      if (!evt.valid || evt.code != EVT_VISIT_ECC || int'(evt.data) != m_ecc_data || !sts_ecc)
        fail($sformatf("VISIT_ECC missing or wrong: valid %0b data %h", evt.valid, evt.data));
      m_ecc_expect = -1;
    end else if (evt.valid) begin
      fail("unexpected VISIT_ECC");
    end
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  // A period boundary followed by its full schedule and a gap
  task automatic boundary(input int gap = 20, input bit period = 1'b1);
    step(1'b1, period);
    steps(gap - 1);
  endtask

  // REGISTER ACCESS
  task automatic reg_image(input logic [VISIT_REG_SEL_W-1:0] sel, output logic [31:0] value);
    req.sel = sel;
    #1;
    value = rsp.rdata;
  endtask

  task automatic read_reg(input logic [VISIT_REG_SEL_W-1:0] sel, output logic [31:0] value);
    req.sel = sel;
    #1;
    value = rsp.rdata;
    step();
  endtask

  // Called in the setup cycle; returns in the cycle after the completing one
  task automatic read_data(output logic [31:0] value, output bit error, output int waits);
    waits = 0;
    step();
    forever begin
      req.sel     = VREG_DATA;
      req.data_rd = 1'b1;
      #1;
      if (rsp.ready) begin
        value = rsp.rdata;
        error = rsp.error;
        break;
      end
      waits++;
      step();
    end
    step();
  endtask

  task automatic write_addr(input int addr);
    req.addr_we   = 1'b1;
    req.addr_data = VISIT_ADDR_W'(addr);
    req.addr_mask = '1;
    step();
  endtask

  task automatic write_ctrl(input bit swap, input bit clear);
    req.swap  = swap;
    req.clear = clear;
    step();
  endtask

  // MACRO MODEL ACCESS
  task automatic deposit(input int bank, input int entry, input logic [VISIT_WORD_W-1:0] word);
    int h;
    int a;
    h = entry / HALF;
    a = entry % HALF;
    case ({bank[0], h[0]})
      2'b00: dut.g_bank[0].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[a] = word;
      2'b01: dut.g_bank[0].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[a] = word;
      2'b10: dut.g_bank[1].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[a] = word;
      default: dut.g_bank[1].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[a] = word;
    endcase
  endtask

  // CHECKS
  task automatic check_status(input string where);
    logic [31:0] status;
    logic [31:0] wanted;
    wanted = {16'(m_refused), 11'b0, m_live, m_swap_pend, m_epoch_ready, m_held_clear, m_sweep};
    reg_image(VREG_STATUS, status);
    if (status !== wanted) fail($sformatf("%s: VISIT_STATUS %h, expected %h", where, status, wanted));
  endtask

  task automatic check_epoch(input string where);
    epoch_exp_t e;
    logic [31:0] v[N_VREG];
    e = m_epoch[m_view];
    for (int r = int'(VREG_COUNTED); r < int'(N_VREG); r++) begin
      reg_image(VISIT_REG_SEL_W'(r), v[r]);
    end
    if (v[VREG_COUNTED] != 32'(e.counted) || v[VREG_MISSED] != 32'(e.missed))
      fail($sformatf("%s: counted %0d missed %0d, expected %0d %0d", where, v[VREG_COUNTED],
                     v[VREG_MISSED], e.counted, e.missed));
    if ({v[VREG_FIRST_HI], v[VREG_FIRST_LO]} != 64'(e.first) ||
        {v[VREG_LAST_HI], v[VREG_LAST_LO]} != 64'(e.last))
      fail($sformatf("%s: first/last %h %h, expected %h %h", where,
                     {v[VREG_FIRST_HI], v[VREG_FIRST_LO]}, {v[VREG_LAST_HI], v[VREG_LAST_LO]},
                     e.first, e.last));
    if (v[VREG_SAT] != 32'(e.saturating) || v[VREG_ERRS] != {16'(e.double_err), 16'(e.single_err)})
      fail($sformatf("%s: sat %h errs %h, expected %0d %0d/%0d", where, v[VREG_SAT],
                     v[VREG_ERRS], e.saturating, e.single_err, e.double_err));
    if (v[VREG_CRC] != 32'(e.start_crc)) fail($sformatf("%s: CRC %h", where, v[VREG_CRC]));
    if (v[VREG_TABLE] != {16'(e.changes), 13'b0, 3'(e.start_table)})
      fail($sformatf("%s: table %h, expected %0d changes from %0d", where, v[VREG_TABLE],
                     e.changes, e.start_table));
  endtask

  // Reads the whole held bank from entry 0 and compares every entry
  task automatic read_bank(input string where, input bit expect_no_waits = 1'b1);
    logic [31:0] value;
    bit          error;
    int          waits;
    int          bad;
    write_addr(0);
    bad = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      read_data(value, error, waits);
      if (i == 0 && waits != 1) fail($sformatf("%s: first read waited %0d cycles", where, waits));
      if (i > 0 && expect_no_waits && waits != 0) begin
        fail($sformatf("%s: read of entry %0d waited %0d cycles", where, i, waits));
      end
      if (error || value != 32'(m_count[m_view][i])) begin
        if (bad < 5) begin
          fail($sformatf("%s: entry %0d reads %0d (error %0b), expected %0d", where, i, value,
                         error, m_count[m_view][i]));
        end
        bad++;
      end
    end
    if (bad > 0) $display("%s: %0d entries wrong", where, bad);
    $display("%s: bank %0d read, %0d visits counted, %0d missed, %0d refused swaps", where, m_view,
             m_epoch[m_view].counted, m_epoch[m_view].missed, m_refused);
  endtask

  task automatic wait_until(input string what, input int limit, ref bit flag);
    int n;
    n = 0;
    while (!flag) begin
      step();
      n++;
      if (n > limit) begin
        fail($sformatf("timeout waiting for %s", what));
        break;
      end
    end
  endtask

  // TEST SEQUENCE
  initial begin
    logic [31:0] value;
    bit          error;
    int          waits;
    int          target;
    cyc = 0;
    have_bnd = 1'b0;
    last_bnd = 0;
    last_kind = 1'b0;
    slot = '0;
    slot_period = 1'b0;
    gtime = GTIME_BASE;
    cfg = '0;
    index = '0;
    pstat = '0;
    crc = 32'hC0DE_0001;
    req = '0;
    m_ecc_expect = -1;
    m_swap_at = -1;
    m_prev_table = 0;
    for (int b = 0; b < 2; b++) begin
      epoch_zero(b);
      for (int i = 0; i < ENTRIES; i++) m_count[b][i] = 0;
    end

    // RESET AND RESET SWEEP
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_end = 1;
    cyc = 1;
    m_live = 0;
    m_view = 1;
    m_held_clear = 0;
    m_sweep = 1;
    m_sweep_all = 1;
    m_sweep_left = SWEEP_CYCLES;
    m_swap_pend = 0;
    m_refused = 0;
    m_defer = 0;
    m_epoch_ready = 0;
    // a VISIT_DATA read in the first cycle out of reset meets the sweep
    req.sel = VREG_DATA;
    req.data_rd = 1'b1;
    #1;
    if (!rsp.ready || !rsp.error || rsp.rdata != '0) fail("read in the first cycle: no PSLVERR");
    check_status("first cycle");
    step();
    cfg.en = 1'b1;
    for (int k = 0; k < 30; k++) boundary(40);  // missed while the sweep runs
    while (cyc < reset_end + SWEEP_CYCLES - 1) step();
    check_status("last sweep cycle");
    step();
    check_status("after the reset sweep");

    // COUNTING IN BANK 0
    for (int k = 0; k < 400; k++) begin
      case ($urandom_range(9))
        0: begin  // abandoned by a restart in B+1 to B+15
          step(1'b1, 1'b1);
          steps($urandom_range(14));
          boundary(16 + $urandom_range(20));
        end
        1: boundary(16 + $urandom_range(20), 1'b0);  // cap tick only
        2: begin
          cfg.en = !cfg.en;
          boundary(16 + $urandom_range(20));
        end
        3: begin
          pstat[VISIT_TABLE_LSB+:VISIT_TABLE_W] = VISIT_TABLE_W'($urandom);
          boundary(16 + $urandom_range(20));
        end
        default: boundary(16 + $urandom_range(30));
      endcase
    end
    cfg.en = 1'b1;
    check_status("before the first swap");

    // SWAP, HANDOVER AND READOUT
    write_ctrl(1'b1, 1'b0);
    steps(3);
    check_status("swap pending");
    boundary(30);
    check_status("after the swap");
    for (int k = 0; k < 50; k++) boundary(16 + $urandom_range(20));
    check_epoch("epoch of bank 0");
    read_bank("bank 0");

    // SWAP REFUSED WHILE THE HELD BANK IS NOT CLEAR, THEN CLEAR AND SWAP
    write_ctrl(1'b1, 1'b0);
    boundary(20);
    check_status("refused swap");
    write_ctrl(1'b0, 1'b1);
    check_status("clear sweep started");
    write_ctrl(1'b1, 1'b0);
    boundary(20);  // refused: the sweep runs
    check_status("swap during the sweep");
    while (!m_held_clear) boundary(40);
    check_status("held bank clear");
    read_bank("cleared bank 0");

    // ERRORS AND SATURATION IN THE LIVE BANK (BANK 1)
    deposit(1, 100, visit_encode(32'd41) ^ (39'd1 << 5));  // single-bit error
    m_count[1][100] = 41;
    deposit(1, 3000, visit_encode(32'd77) ^ (39'd3 << 10));  // double-bit error
    m_count[1][3000] = 0;  // restarts at 1 on the increment
    deposit(1, 2047, visit_encode(32'hFFFF_FFFF));
    m_count[1][2047] = 64'hFFFF_FFFF;
    foreach (target_list[t]) begin
      target = target_list[t];
      force_index = target;
      step(1'b1, 1'b1);
      if (t < 2 && target == 100) m_epoch[1].single_err++;
      if (t < 2 && target == 3000) begin
        m_epoch[1].double_err++;
        m_ecc_expect = int'(cyc) + 18;
        m_ecc_data = (1 << 12) | 3000;
      end
      steps(30);
      force_index = -1;
    end

    // SWAP, THEN READ ERRORS IN THE HELD BANK
    write_ctrl(1'b1, 1'b0);
    boundary(30);
    check_epoch("epoch of bank 1");
    read_bank("bank 1");
    deposit(1, 5, visit_encode(32'd1234) ^ (39'd1 << 38));
    deposit(1, 6, visit_encode(32'd4321) ^ (39'd5 << 20));
    write_addr(5);
    read_data(value, error, waits);
    if (value != 1234 || error) fail($sformatf("single-bit read: %0d error %0b", value, error));
    read_data(value, error, waits);
    if (value != (4321 ^ (5 << 20)) || !error)
      fail($sformatf("double-bit read: %h error %0b", value, error));
    m_epoch[1].single_err++;
    m_epoch[1].double_err++;
    check_epoch("read errors");

    // RESTARTING SYNC IN B+16 TO B+19 WITH A SWAP PENDING
    write_ctrl(1'b0, 1'b1);
    while (!m_held_clear) boundary(40);
    for (int at = 16; at <= 19; at++) begin
      step(1'b1, 1'b1);
      write_ctrl(1'b1, 1'b0);  // written in B, judged at the restart
      steps(at - 2);
      step(1'b1, 1'b1);  // restart: swap taken here, the increment of B stays in the old bank
      steps(30);
      check_epoch($sformatf("restart at B+%0d", at));
      read_bank($sformatf("restart at B+%0d", at));
      write_ctrl(1'b0, 1'b1);
      while (!m_held_clear) boundary(40);
    end

    // CLEAR DURING A BULK READ, ADDRESS WRITE DURING THE SWEEP
    write_addr(10);
    read_data(value, error, waits);
    write_ctrl(1'b0, 1'b1);
    read_data(value, error, waits);
    if (!error || value != 0) fail("read during the clear sweep: no PSLVERR");
    write_addr(20);
    while (!m_held_clear) boundary(40);
    read_data(value, error, waits);
    if (error || value != 0) fail("read after the sweep");

    // SWAP WITH A READ WAITING IN B+1 AND TABLE CHANGES AROUND THE BOUNDARY
    for (int k = 0; k < 20; k++) boundary(16 + $urandom_range(20));
    write_addr(7);
    read_data(value, error, waits);
    write_ctrl(1'b1, 1'b0);
    steps(5);
    step(1'b1, 1'b1);  // swap taken in this cycle B
    pstat[VISIT_TABLE_LSB+:VISIT_TABLE_W] = pstat[VISIT_TABLE_LSB+:VISIT_TABLE_W] ^ 3'b001;
    step();
    pstat[VISIT_TABLE_LSB+:VISIT_TABLE_W] = pstat[VISIT_TABLE_LSB+:VISIT_TABLE_W] ^ 3'b010;
    waits = 0;
    forever begin
      req.sel     = VREG_DATA;
      req.data_rd = 1'b1;
      #1;
      if (rsp.ready) break;
      waits++;
      step();
    end
    if (waits != 5 || rsp.error || rsp.rdata != 32'(m_count[m_view][8]))
      fail($sformatf("read from B+1: %0d waits, data %0d, expected entry 8 = %0d", waits,
                     rsp.rdata, m_count[m_view][8]));
    step();
    pstat[VISIT_TABLE_LSB+:VISIT_TABLE_W] = pstat[VISIT_TABLE_LSB+:VISIT_TABLE_W] ^ 3'b100;
    steps(30);
    check_epoch("held epoch after a swap with table changes");

    // CLEAR IN B+1 OF A TAKEN SWAP STARTS IN B+4
    write_ctrl(1'b0, 1'b1);
    while (!m_held_clear) boundary(40);
    for (int k = 0; k < 20; k++) boundary(16 + $urandom_range(20));
    write_ctrl(1'b1, 1'b0);
    steps(5);
    step(1'b1, 1'b1);
    write_ctrl(1'b0, 1'b1);  // in B: deferred
    steps(2);
    check_status("B+3 with a deferred clear");
    step();
    check_status("B+4 with a deferred clear");
    while (!m_held_clear) boundary(40);
    check_epoch("cleared after a deferred clear");
    read_bank("cleared after a deferred clear");

    steps(50);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
