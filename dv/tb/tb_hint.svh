  // ISSUE HINTS: ENGINE MODEL, MONITORS AND HELPERS

  localparam logic [11:0] ALB_HINT_STATUS = 12'h054;
  localparam logic [11:0] ALB_HINT_CFG = 12'h0E0;
  localparam logic [11:0] ALB_HINT_DUTY = 12'h0E4;
  localparam logic [11:0] ALB_HINT_CNT_LO0 = 12'h600;
  localparam logic [31:0] ALB_CTRL_HINT_FREEZE = 32'h10;
  localparam logic [31:0] ALB_CTRL_HINT_CLEAR = 32'h20;
  localparam logic [31:0] ALB_ST_HINT_OVF = 32'h4000;
  localparam logic [31:0] ALB_ST_HINT_CLIP = 32'h8000;
  localparam int ALB_EVT_HINT_CLIP = 8'h70;
  localparam int ALB_EVT_LIMIT_ON = 8'h21;
  localparam int ALLOW_CYCLES = 400;
  localparam int HINT_LAG = 3;  // port to o_pre_stretch
  localparam longint HINT_CNT_MAX = 64'h0000_FFFF_FFFF_FFFF;

  // Counter index
  localparam int HC_VALID = 0;
  localparam int HC_TAKEN = 1;
  localparam int HC_ABSORBED = 2;
  localparam int HC_LATE = 3;
  localparam int HC_GATED = 4;
  localparam int HC_PSTATE = 5;
  localparam int HC_STEP = 6;
  localparam int HC_CLIPPED = 7;
  localparam int HC_PRE_CYCLES = 8;
  localparam int HC_DROOP_PRE = 9;
  localparam int HC_DROOP_BARE = 10;

  import "DPI-C" function longint alb_model_hint_count(input int counter);
  import "DPI-C" function int alb_model_hint_duty();
  import "DPI-C" function int alb_model_hint_phase();
  import "DPI-C" function void alb_model_deposit_hint(
    input int     counter,
    input longint count
  );

  // Port values of every model cycle while recording, for exact window and judging checks
  logic stretch_log[longint];
  logic gate_log[longint];
  int pstate_log[longint];  // max(settled P-state, command)
  int settled_log[longint];
  logic [1:0] droop_log[longint];  // {o_droop_throttle, o_droop_stretch}
  longint crossing_log[$];  // cycles whose margin code crosses a level-1 threshold from quiet
  logic stretch_record = 1'b0;
  logic quiet_prev = 1'b1;
  int clip_records = 0;
  int clip_record_data[$];
  int trip_records = 0;
  int stretch_cycles_seen = 0;

  // At a falling edge the outputs of the present cycle are stable, and margin_code still holds the
  // code presented in the cycle before.
  always @(negedge clk) begin
    if (stretch_record) begin
      automatic logic quiet = 1'b1;
      automatic longint now = alb_model_cycle();
      stretch_log[now] = pre_stretch;
      gate_log[now] = clk_gate;
      pstate_log[now] = settled_pstate > cmd_pstate ? int'(settled_pstate) : int'(cmd_pstate);
      settled_log[now] = int'(settled_pstate);
      droop_log[now] = {droop_throttle, droop_stretch};
      for (int s = 0; s < N_MARGIN; s++) if ($countones(margin_code[s]) < 20) quiet = 1'b0;
      if (!quiet && quiet_prev && rst_n) crossing_log.push_back(now - 1);
      quiet_prev = quiet;
    end
  end

  // Background reads of the hint registers and freeze and clear writes
  logic hint_traffic = 1'b0;
  logic hint_traffic_writes = 1'b1;

  initial begin
    logic [31:0] data;
    forever begin
      @(negedge clk);
      if (hint_traffic && rst_n) begin
        case (hint_traffic_writes ? $urandom_range(11) : $urandom_range(3, 11))
          0: apb_write(ALB_CTRL, ALB_CTRL_HINT_CLEAR);
          1: apb_write(ALB_CTRL, ALB_CTRL_HINT_FREEZE);
          2: apb_write(ALB_CTRL, 32'h0);
          3: apb_read(ALB_CTRL, data);
          4, 5: apb_read(ALB_HINT_STATUS, data);
          default: apb_read(ALB_HINT_CNT_LO0 + 12'(4 * $urandom_range(21)), data);
        endcase
        repeat ($urandom_range(12)) @(negedge clk);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && pre_stretch === 1'b1) stretch_cycles_seen++;
    if (psel && penable && pready && !pwrite && paddr == ALB_EVT_LO) begin
      if (prdata[23:16] == 8'(ALB_EVT_HINT_CLIP)) begin
        clip_records++;
        clip_record_data.push_back(int'(prdata[15:0]));
      end
      if (prdata[23:16] == 8'(ALB_EVT_LIMIT_ON) && prdata[1]) trip_records++;
    end
  end

  function automatic issue_hint_t hint_word(input int lead, input int size);
    issue_hint_t word;
    word.valid = 1'b1;
    word.lead  = HINT_LEAD_W'(lead);
    word.step  = HINT_STEP_W'(size);
    return word;
  endfunction

  function automatic logic [31:0] hint_cfg_word(input int step_min, input int pstate_min, input int pre,
                                                input int hold);
    return 32'h1 | (32'(step_min) << 4) | (32'(pstate_min) << 8) | (32'(pre) << 12) |
        (32'(hold - 1) << 16);
  endfunction

  // One hint in the next cycle, then nothing
  task automatic hint_once(input int lead, input int size);
    @(negedge clk);
    issue_hint <= hint_word(lead, size);
    @(negedge clk);
    issue_hint <= issue_hint_t'(0);
  endtask

  // The hint of the current cycle, set at a falling edge; returns its model cycle
  function automatic longint hint_now(input int lead, input int size);
    issue_hint <= hint_word(lead, size);
    return alb_model_cycle();
  endfunction

  // Engine model: a level hint for one step. With follow set, the engine counts lead down only in
  // the reference cycles in which one of its own cycles passes. It returns the first hint cycle and
  // the issue cycle, the first cycle with lead 0 that passes. The hint is dropped in the cycle
  // after.
  task automatic engine_step(input int lead, input int size, input logic follow, output longint first,
                             output longint issue);
    int remaining = lead;
    logic stretched;
    logic passes;
    logic half = 1'b0;
    @(negedge clk);
    first = alb_model_cycle();
    forever begin
      issue_hint <= hint_word(remaining, size);
      // A stretch doubles the cluster period, so every second stretched cycle passes.
      stretched = follow && (pre_stretch === 1'b1 || droop_stretch === 1'b1);
      passes = !stretched || half;
      half = stretched && !half;
      if (remaining == 0 && passes) begin
        issue = alb_model_cycle();
        @(negedge clk);
        issue_hint <= issue_hint_t'(0);
        break;
      end
      if (passes) remaining--;
      @(negedge clk);
    end
  endtask

  // Writes HINT_CFG and HINT_DUTY, commits them and waits until the new DUTY_MAX is in force
  task automatic hint_configure(input logic [31:0] cfg, input int duty, input int period_cycles);
    apb_write(ALB_HINT_CFG, cfg);
    apb_write(ALB_HINT_DUTY, duty);
    commit();
    wait_cycles(period_cycles + 40);
    while (alb_model_hint_phase() != 1) @(negedge clk);
  endtask

  // Until the charge of a hint presented now falls in the given allowance phase
  task automatic wait_hint_phase(input int phase_at_charge);
    int target = (phase_at_charge + ALLOW_CYCLES - 2) % ALLOW_CYCLES;
    while (alb_model_hint_phase() != target) @(negedge clk);
  endtask

  task automatic read_hint_counter(input int counter, output longint count, output logic overflow);
    logic [31:0] low, high;
    apb_read(ALB_HINT_CNT_LO0 + 12'(8 * counter), low);
    apb_read(ALB_HINT_CNT_LO0 + 12'(8 * counter + 4), high);
    count = {high[15:0], low};
    overflow = high[31];
  endtask

  // Frozen reads of every counter, each compared with the model by the scoreboard and with the
  // expected value where one is given (-1 for none)
  task automatic expect_hint_counts(input longint expected[11]);
    longint count;
    logic overflow;
    apb_write(ALB_CTRL, ALB_CTRL_HINT_FREEZE);
    wait_cycles(4);
    for (int n = 0; n < 11; n++) begin
      read_hint_counter(n, count, overflow);
      if (expected[n] >= 0)
        require(count == expected[n], $sformatf(
                "hint counter %0d reads %0d, expected %0d", n, count, expected[n]));
    end
    apb_write(ALB_CTRL, 32'h0);
  endtask

  task automatic read_hint_all();
    logic [31:0] data;
    apb_read(ALB_HINT_STATUS, data);
    for (int n = 0; n < 22; n++) apb_read(ALB_HINT_CNT_LO0 + 12'(4 * n), data);
  endtask

  task automatic clear_hint_counters();
    apb_write(ALB_CTRL, ALB_CTRL_HINT_CLEAR);
    wait_cycles(2);
  endtask

  // o_pre_stretch must be high exactly in [first, last] among the recorded cycles [from, to]
  task automatic expect_stretch(input longint from, input longint to, input longint first,
                                input longint last, input string what);
    int wrong = 0;
    longint example = -1;
    for (longint c = from; c <= to; c++) begin
      logic expected = c >= first && c <= last;
      if (!stretch_log.exists(c) || stretch_log[c] !== expected) begin
        wrong++;
        if (example < 0) example = c;
      end
    end
    require(wrong == 0, $sformatf(
            "%s: o_pre_stretch must be high exactly in %0d..%0d; %0d cycles differ, first at %0d",
            what, first, last, wrong, example));
  endtask

  // Counts the cycles with o_pre_stretch high among the recorded cycles [from, to]
  function automatic int stretch_count(input longint from, input longint to);
    int high = 0;
    for (longint c = from; c <= to; c++) if (stretch_log.exists(c) && stretch_log[c] === 1'b1) high++;
    return high;
  endfunction

  // Hint counter deposit into the design's counter register, and the same value into the model
`ifdef TB_RTL_DEPOSIT
  // A deposit is not a count, so assertions in the counter scope are off for the cycles that
  // compare across it.
  task automatic deposit_hint(input int counter, input longint count);
    @(negedge clk);
    $assertoff(0, u_dut.u_hint.u_cnt);
    u_dut.u_hint.u_cnt.lo_r[counter] <= count[31:0];
    u_dut.u_hint.u_cnt.hi_r[counter] <= count[47:32];
    alb_model_deposit_hint(counter, count);
    repeat (3) @(negedge clk);
    $asserton(0, u_dut.u_hint.u_cnt);
  endtask
`else
  task automatic deposit_hint(input int counter, input longint count);
    require(1'b0, "hint counter deposit needs the RTL hierarchy");
  endtask
`endif

  // Allowance bound, checked in every test: the stretched cycles of an allowance window are at most
  // its DUTY_MAX plus 60 cycles charged in the window before
  int window_stretch = 0;
  int window_duty = 80;
  int bound_checks = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      window_stretch = 0;
    end else begin
      if (alb_model_hint_phase() == 0) begin
        if (window_stretch > window_duty + 60 && check_enable)
          invariant($sformatf(
                    "%0d stretched cycles in an allowance window with DUTY_MAX %0d",
                    window_stretch,
                    window_duty
                    ));
        bound_checks++;
        window_stretch = 0;
      end else begin
        window_duty = alb_model_hint_duty();
      end
      if (pre_stretch === 1'b1) window_stretch++;
    end
  end

  final begin
    if (test_name.len() >= 4 && test_name.substr(0, 3) == "hint")
      $display("[%s] o_pre_stretch high in %0d cycles, %0d allowance windows bounded, %0d droop entries",
               test_name, stretch_cycles_seen, bound_checks,
               alb_model_hint_count(HC_DROOP_PRE) + alb_model_hint_count(HC_DROOP_BARE));
  end

  // Completed APB accesses, printed with +VERBOSE
  always @(posedge clk) begin
    if (verbose && psel && penable && pready)
      $display("[%s] cycle %0d model %0d apb %s 0x%03h data 0x%08h err %0b", test_name, cycle,
               alb_model_cycle(), pwrite ? "write" : "read", paddr, pwrite ? pwdata : prdata,
               pslverr);
  end
