// Top-level testbench of alb_pcu, checked every cycle against the C++ reference model.
`timescale 1ns / 1ps

module tb_top;
  import alb_pkg::*;

  // REGISTER MAP (values of the C register header)
  localparam logic [31:0] ALB_BUDGET_ACT = 32'h28;
  localparam logic [31:0] ALB_CAP_GAIN = 32'h8C;
  localparam logic [31:0] ALB_CTRL = 32'hC;
  localparam logic [31:0] ALB_CTRL_COMMIT_REQ = 32'h1;
  localparam logic [31:0] ALB_DROOP_REL = 32'hB0;
  localparam logic [31:0] ALB_EVT_HI = 32'h408;
  localparam logic [31:0] ALB_EVT_LO = 32'h404;
  localparam logic [31:0] ALB_EVT_OVERFLOW = 32'h2;
  localparam logic [31:0] ALB_ID = 32'h0;
  localparam logic [31:0] ALB_ILIM_CFG = 32'h98;
  localparam logic [31:0] ALB_PATCH_ADDR_RST = 32'h8;
  localparam logic [31:0] ALB_PATCH_ARM = 32'h1;
  localparam logic [31:0] ALB_PATCH_CRC = 32'h310;
  localparam logic [31:0] ALB_PATCH_CTRL = 32'h300;
  localparam logic [31:0] ALB_PATCH_DATA = 32'h30C;
  localparam logic [31:0] ALB_PATCH_REVERT = 32'h2;
  localparam logic [31:0] ALB_PATCH_STATUS = 32'h304;
  localparam logic [31:0] ALB_PERIOD = 32'h20;
  localparam logic [31:0] ALB_PERIOD_ACT = 32'h24;
  localparam logic [31:0] ALB_POWER_100US = 32'h34;
  localparam logic [31:0] ALB_POWER_10US = 32'h30;
  localparam logic [31:0] ALB_POWER_1MS = 32'h38;
  localparam logic [31:0] ALB_POWER_1US = 32'h2C;
  localparam logic [31:0] ALB_QOS_FLOOR = 32'h84;
  localparam logic [31:0] ALB_TEL_DROPS = 32'h40;
  localparam logic [31:0] ALB_TEMP = 32'h1C;
  localparam logic [31:0] ALB_THERM_CFG = 32'h94;
  localparam logic [31:0] ALB_UTIL = 32'h3C;
  localparam logic [31:0] ALB_VERSION = 32'h4;

  // MODEL INTERFACE
  import "DPI-C" function void alb_model_reset();
  import "DPI-C" function void alb_model_step();
  import "DPI-C" function void alb_model_set_misc(
    int rst_n,
    longint gtime,
    int gsync,
    int instance_id,
    int work_pend,
    int pwr_brake,
    int reg_ilim,
    int tel_ready
  );
  import "DPI-C" function void alb_model_set_margin(
    int sensor,
    int code
  );
  import "DPI-C" function void alb_model_set_events(
    int word,
    int nibbles
  );
  import "DPI-C" function void alb_model_set_sensor(
    int therm_ack,
    int therm_temp,
    int budget_valid,
    int budget
  );
  import "DPI-C" function void alb_model_set_apb(
    int access,
    int write,
    int addr,
    int wdata,
    int strb
  );
  import "DPI-C" function void alb_model_set_seq(
    int settled,
    int reg_req,
    int reg_vid,
    int reg_tag,
    int reg_ack,
    int reg_ack_tag
  );
  import "DPI-C" function void alb_model_get_cmd(
    output int valid,
    output int pstate,
    output int reason,
    output int emerg
  );
  import "DPI-C" function void alb_model_get_misc(
    output int stretch,
    output int throttle,
    output int issue,
    output int therm_req,
    output int budget_ready,
    output int tel_valid
  );
  import "DPI-C" function void alb_model_get_tel(
    output int instance_id,
    output longint ts,
    output int kind,
    output int emerg,
    output int reason,
    output int cmd,
    output int settled,
    output int cap_ceil,
    output int temp,
    output int p100,
    output int budget,
    output int drops
  );
  import "DPI-C" function int alb_model_apb(
    int addr,
    int write,
    int wdata,
    int strb,
    output int rdata,
    output int slverr
  );
  import "DPI-C" function int alb_model_evt_pop(
    output longint ts,
    output int code,
    output int data
  );
  import "DPI-C" function int alb_model_evt_pending();
  import "DPI-C" function int alb_model_evt_drops();
  import "DPI-C" function int alb_model_aligned();
  import "DPI-C" function int alb_model_boundary();
  import "DPI-C" function longint alb_model_cycle();
  import "DPI-C" function longint alb_model_last_boundary();
  import "DPI-C" function int alb_model_loads();
  import "DPI-C" function int alb_model_limit_ceiling(int limit);
  import "DPI-C" function int alb_model_droop_level();
  import "DPI-C" function int alb_model_pst_vid(int p);
  import "DPI-C" function int alb_model_pst_ratio(int p);

  // CLOCK, RESET AND TIME
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic   [      GTIME_W-1:0] gtime = '0;
  logic                       gsync = 1'b0;
  logic   [INSTANCE_ID_W-1:0] instance_id = 8'h5A;
  longint                     cycle = 0;
  string                      test_name;
  int                         max_cycles = 400000;
  logic                       verbose = 1'b0;

  always #1.25 clk = ~clk;

  // DUT PORTS
  logic                           psel = 1'b0;
  logic                           penable = 1'b0;
  logic                           pwrite = 1'b0;
  logic          [APB_ADDR_W-1:0] paddr = '0;
  logic          [APB_DATA_W-1:0] pwdata = '0;
  logic          [APB_STRB_W-1:0] pstrb = '0;
  logic          [APB_DATA_W-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;
  margin_codes_t                  margin_code;
  event_incs_t                    event_inc;
  logic                           therm_req;
  logic                           therm_ack;
  temp_t                          therm_temp;
  logic                           reg_req;
  vid_t                           reg_vid;
  tag_t                           reg_tag;
  logic                           reg_ack;
  tag_t                           reg_ack_tag;
  logic                           reg_ilim = 1'b0;
  logic                           fll_req;
  ratio_t                         fll_ratio;
  tag_t                           fll_tag;
  logic                           fll_lock;
  tag_t                           fll_lock_tag;
  logic                           clk_gate;
  logic                           retain;
  logic                           droop_stretch;
  logic                           droop_throttle;
  logic          [THROTTLE_W-1:0] issue_throttle;
  logic                           pwr_brake = 1'b0;
  logic                           work_pend = 1'b0;
  logic                           budget_valid = 1'b0;
  logic                           budget_ready;
  power_t                         budget = '0;
  logic                           tel_valid;
  logic                           tel_ready = 1'b0;
  tel_rec_t                       tel_data;
  logic                           cmd_valid;
  pstate_t                        cmd_pstate;
  logic          [  REASON_W-1:0] cmd_reason;
  logic                           cmd_emerg;
  pstate_t                        settled_pstate;

  // STIMULUS KNOBS
  int                             margin_level            [N_MARGIN];  // ones in each code
  logic                           margin_bubble = 1'b0;
  int                             activity_max = 4;
  logic                           therm_silent = 1'b0;
  temp_t                          plant_temp = 12'd800;
  int                             tel_ready_pct = 70;
  int                             budget_pct = 0;
  power_t                         budget_value = 20'd3000;
  logic                           traffic = 1'b0;
  logic                           check_enable = 1'b0;
  logic                           droop_quiet = 1'b1;

  alb_pcu u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_gtime         (gtime),
      .i_gsync         (gsync),
      .i_instance_id   (instance_id),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (3'b000),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .i_margin_code   (margin_code),
      .i_event_inc     (event_inc),
      .o_therm_req     (therm_req),
      .i_therm_ack     (therm_ack),
      .i_therm_temp    (therm_temp),
      .o_reg_req       (reg_req),
      .o_reg_vid       (reg_vid),
      .o_reg_tag       (reg_tag),
      .i_reg_ack       (reg_ack),
      .i_reg_ack_tag   (reg_ack_tag),
      .i_reg_ilim      (reg_ilim),
      .o_fll_req       (fll_req),
      .o_fll_ratio     (fll_ratio),
      .o_fll_tag       (fll_tag),
      .i_fll_lock      (fll_lock),
      .i_fll_lock_tag  (fll_lock_tag),
      .o_clk_gate      (clk_gate),
      .o_retain        (retain),
      .o_droop_stretch (droop_stretch),
      .o_droop_throttle(droop_throttle),
      .o_issue_throttle(issue_throttle),
      .i_pwr_brake     (pwr_brake),
      .i_work_pend     (work_pend),
      .i_budget_valid  (budget_valid),
      .o_budget_ready  (budget_ready),
      .i_budget        (budget),
      .o_tel_valid     (tel_valid),
      .i_tel_ready     (tel_ready),
      .o_tel_data      (tel_data),
      .o_cmd_valid     (cmd_valid),
      .o_cmd_pstate    (cmd_pstate),
      .o_cmd_reason    (cmd_reason),
      .o_cmd_emerg     (cmd_emerg),
      .o_settled_pstate(settled_pstate)
  );

  // PLANTS
  logic [7:0] rail_vid;
  logic [9:0] plant_ratio;

  alb_tb_regulator u_regulator (
      .i_clk    (clk),
      .i_req    (reg_req),
      .i_vid    (reg_vid),
      .i_tag    (reg_tag),
      .o_ack    (reg_ack),
      .o_ack_tag(reg_ack_tag),
      .o_rail   (rail_vid)
  );

  alb_tb_fll u_fll (
      .i_clk     (clk),
      .i_req     (fll_req),
      .i_ratio   (fll_ratio),
      .i_tag     (fll_tag),
      .o_lock    (fll_lock),
      .o_lock_tag(fll_lock_tag),
      .o_ratio   (plant_ratio)
  );

  alb_tb_thermal u_thermal (
      .i_clk   (clk),
      .i_req   (therm_req),
      .i_silent(therm_silent),
      .i_temp  (plant_temp),
      .o_ack   (therm_ack),
      .o_temp  (therm_temp)
  );

  // SENSOR AND ACTIVITY STIMULUS
  function automatic logic [31:0] thermometer(int ones);
    logic [31:0] code = '0;
    for (int b = 0; b < 32; b++) code[b] = (b < ones);
    return code;
  endfunction

  always @(negedge clk) begin
    gtime <= gtime + 1;
    for (int s = 0; s < N_MARGIN; s++) begin
      logic [31:0] code;
      code = thermometer(margin_level[s]);
      // A bubble below the top one does not change the count of ones.
      if (margin_bubble && margin_level[s] > 2 && margin_level[s] < 32) begin
        code[margin_level[s]-2] = 1'b0;
        code[margin_level[s]]   = 1'b1;
      end
      margin_code[s] <= code;
    end
    for (int i = 0; i < N_EVENT; i++) event_inc[i] <= EVENT_INC_W'($urandom_range(activity_max));
    tel_ready <= ($urandom_range(99) < tel_ready_pct);
    if (budget_pct > 0 && $urandom_range(99) < budget_pct) begin
      budget_valid <= 1'b1;
      budget <= budget_value + power_t'($urandom_range(400)) - power_t'(200);
    end else begin
      budget_valid <= 1'b0;
    end
  end

  // APB MASTER
  logic apb_busy = 1'b0;

  task automatic apb_xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    while (apb_busy) @(negedge clk);
    apb_busy = 1'b1;
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    repeat ($urandom_range(3)) @(negedge clk);
    apb_busy = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        err;
    apb_xfer(1'b1, addr, data, 4'hF, rdata, err);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb_xfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  // Background reads of registers the model predicts, and event pops
  logic [31:0] traffic_addr[] = '{
      ALB_ID,
      ALB_VERSION,
      ALB_CTRL,
      ALB_TEMP,
      ALB_PERIOD,
      ALB_PERIOD_ACT,
      ALB_BUDGET_ACT,
      ALB_POWER_1US,
      ALB_POWER_10US,
      ALB_POWER_100US,
      ALB_POWER_1MS,
      ALB_UTIL,
      ALB_QOS_FLOOR,
      ALB_CAP_GAIN,
      ALB_PATCH_STATUS,
      ALB_PATCH_CRC,
      ALB_EVT_LO,
      ALB_EVT_HI,
      ALB_EVT_LO,
      12'h044,
      ALB_TEL_DROPS,
      ALB_THERM_CFG
  };

  initial begin
    logic [31:0] data;
    forever begin
      @(negedge clk);
      if (traffic && rst_n) begin
        apb_read(12'(traffic_addr[$urandom_range(traffic_addr.size()-1)]), data);
        repeat ($urandom_range(8)) @(negedge clk);
      end
    end
  end

  // SCOREBOARD
  int errors = 0;
  int mismatches = 0;
  int checked_cycles = 0;
  int commands_checked = 0;
  int tel_checked = 0;
  int events_checked = 0;
  int reads_checked = 0;
  int min_ceiling_prev = 15;
  longint evt_hi_expect = -1;
  logic [31:0] fll_ratio_prev;
  logic reg_wait = 1'b0;
  logic fll_wait = 1'b0;
  logic [7:0] reg_vid_prev = '0;
  int stuck_cycles = 0;
  int since_reset = 0;
  pstate_t cmd_prev = '0;
  logic [N_MARGIN-1:0][5:0] margin_history[4];

  function automatic string context_text();
    return $sformatf(
        "cycle %0d (B+%0d), gsync %0b brake %0b ilim %0b therm_ack %0b budget %0b/%0d settled %0d",
        cycle,
        alb_model_cycle() - alb_model_last_boundary(),
        gsync,
        pwr_brake,
        reg_ilim,
        therm_ack,
        budget_valid,
        budget,
        settled_pstate
    );
  endfunction

  task automatic mismatch(input string what, input longint expected, input longint seen);
    mismatches++;
    if (mismatches <= 10)
      $error(
          "[%s] %s mismatch at %s: expected %0d (0x%0h), seen %0d (0x%0h)",
          test_name,
          what,
          context_text(),
          expected,
          expected,
          seen,
          seen
      );
  endtask

  task automatic invariant(input string what);
    errors++;
    if (errors <= 10) $error("[%s] invariant %s broken at %s", test_name, what, context_text());
  endtask

  function automatic int maxratio(int vid);
    int ratio = alb_model_pst_ratio(0);
    for (int p = 0; p < 16; p++) if (alb_model_pst_vid(p) <= vid) ratio = alb_model_pst_ratio(p);
    return ratio;
  endfunction

  always @(posedge clk) begin
    int e_valid, e_pstate, e_reason, e_emerg;
    int e_stretch, e_throttle, e_issue, e_therm_req, e_budget_ready, e_tel_valid;
    int t_id, t_kind, t_emerg, t_reason, t_cmd, t_settled, t_ceil, t_temp, t_p100, t_budget;
    int t_drops;
    longint t_ts;
    int rdata, slverr, known;
    logic access;
    int   min_ceiling;

    cycle <= cycle + 1;
    since_reset = rst_n ? since_reset + 1 : 0;
    access = psel && penable && pready;

    // Compare the outputs of the cycle that is ending
    if (check_enable) begin
      checked_cycles++;
      alb_model_get_cmd(e_valid, e_pstate, e_reason, e_emerg);
      alb_model_get_misc(e_stretch, e_throttle, e_issue, e_therm_req, e_budget_ready, e_tel_valid);
      if (cmd_valid !== 1'(e_valid)) mismatch("o_cmd_valid", e_valid, cmd_valid);
      if (cmd_pstate !== 4'(e_pstate)) mismatch("o_cmd_pstate", e_pstate, cmd_pstate);
      if (cmd_reason !== 4'(e_reason)) mismatch("o_cmd_reason", e_reason, cmd_reason);
      if (cmd_emerg !== 1'(e_emerg)) mismatch("o_cmd_emerg", e_emerg, cmd_emerg);
      if (droop_stretch !== 1'(e_stretch)) mismatch("o_droop_stretch", e_stretch, droop_stretch);
      if (droop_throttle !== 1'(e_throttle))
        mismatch("o_droop_throttle", e_throttle, droop_throttle);
      if (issue_throttle !== 2'(e_issue)) mismatch("o_issue_throttle", e_issue, issue_throttle);
      if (therm_req !== 1'(e_therm_req)) mismatch("o_therm_req", e_therm_req, therm_req);
      if (budget_ready !== 1'(e_budget_ready))
        mismatch("o_budget_ready", e_budget_ready, budget_ready);
      if (tel_valid !== 1'(e_tel_valid)) mismatch("o_tel_valid", e_tel_valid, tel_valid);
      if (e_valid != 0 && cmd_valid) commands_checked++;
      if (verbose && cmd_valid)
        $display(
            "[%s] cycle %0d command P%0d reason %0d emerg %0b settled %0d ratio %0d rail %0d",
            test_name,
            cycle,
            cmd_pstate,
            cmd_reason,
            cmd_emerg,
            settled_pstate,
            fll_ratio,
            rail_vid
        );
      if (tel_valid && e_tel_valid != 0) begin
        alb_model_get_tel(t_id, t_ts, t_kind, t_emerg, t_reason, t_cmd, t_settled, t_ceil, t_temp,
                          t_p100, t_budget, t_drops);
        if (tel_ready) tel_checked++;
        if (tel_data.instance_id !== 8'(t_id))
          mismatch("tel.instance_id", t_id, tel_data.instance_id);
        if (tel_data.ts !== 40'(t_ts)) mismatch("tel.ts", t_ts, tel_data.ts);
        if ({tel_data.period_bnd, tel_data.cap_tick} !== 2'(t_kind))
          mismatch("tel.kind", t_kind, {tel_data.period_bnd, tel_data.cap_tick});
        if (tel_data.emerg !== 1'(t_emerg)) mismatch("tel.emerg", t_emerg, tel_data.emerg);
        if (tel_data.reason !== 4'(t_reason)) mismatch("tel.reason", t_reason, tel_data.reason);
        if (tel_data.cmd !== 4'(t_cmd)) mismatch("tel.cmd", t_cmd, tel_data.cmd);
        if (tel_data.settled !== 4'(t_settled))
          mismatch("tel.settled", t_settled, tel_data.settled);
        if (tel_data.cap_ceil !== 4'(t_ceil)) mismatch("tel.cap_ceil", t_ceil, tel_data.cap_ceil);
        if (tel_data.temp !== 12'(t_temp)) mismatch("tel.temp", t_temp, tel_data.temp);
        if (tel_data.p100 !== 20'(t_p100)) mismatch("tel.p100", t_p100, tel_data.p100);
        if (tel_data.budget !== 20'(t_budget)) mismatch("tel.budget", t_budget, tel_data.budget);
        if (tel_data.drops !== 8'(t_drops)) mismatch("tel.drops", t_drops, tel_data.drops);
      end

      // APB read data, error and event records
      if (access) begin
        known = alb_model_apb(int'(paddr), int'(pwrite), int'(pwdata), int'(pstrb), rdata, slverr);
        if (pslverr !== 1'(slverr)) mismatch($sformatf("PSLVERR @0x%03h", paddr), slverr, pslverr);
        if (!pwrite && known != 0 && paddr != ALB_EVT_LO && paddr != ALB_EVT_HI) begin
          reads_checked++;
          if (prdata !== 32'(rdata)) mismatch($sformatf("PRDATA @0x%03h", paddr), rdata, prdata);
        end
        if (!pwrite && paddr == ALB_EVT_LO) check_event_lo(prdata);
        if (!pwrite && paddr == ALB_EVT_HI && evt_hi_expect >= 0) begin
          if (prdata !== 32'(evt_hi_expect)) mismatch("EVT_HI", evt_hi_expect, prdata);
          evt_hi_expect = -1;
        end
      end

      // Invariants
      if (cmd_pstate > 4'(min_ceiling_prev) && since_reset > 1)
        invariant("command above a limit ceiling");
      if (int'(fll_ratio) > maxratio(int'(rail_vid)) && !fll_req)
        invariant($sformatf("FLL ratio %0d above maxratio(%0d)", fll_ratio, rail_vid));
      if (reg_req && fll_req) invariant("regulator and FLL requests in one cycle");
      if (fll_req && fll_ratio > fll_ratio_prev && reg_wait)
        invariant("frequency raise while a voltage settle is pending");
      if (reg_req && reg_vid < reg_vid_prev && fll_wait && !fll_lock)
        invariant("voltage lowered while a frequency lock is pending");
      // Every wait is bounded by its timeout, so a stable command must be reached.
      if (cmd_pstate != settled_pstate && cmd_pstate == cmd_prev && rst_n) stuck_cycles++;
      else stuck_cycles = 0;
      if (stuck_cycles == 8000) invariant("sequencer did not reach the command in 8000 cycles");
      cmd_prev = cmd_pstate;
      if (!droop_quiet && since_reset > 4) begin
        if (raw_level(margin_history[1]) >= 1 && !droop_stretch)
          invariant("stretch missing 2 cycles after a crossing");
        if (raw_level(margin_history[2]) >= 2 && !droop_throttle)
          invariant("throttle missing 3 cycles after a crossing");
      end
    end

    if (verbose && (reg_req || fll_req || reg_ack || fll_lock || therm_req && cycle < 3000))
      $display(
          "[%s] cycle %0d reg %0b/%0d/%0d ack %0b/%0d fll %0b/%0d/%0d lock %0b/%0d gate %0b ret %0b",
          test_name,
          cycle,
          reg_req,
          reg_vid,
          reg_tag,
          reg_ack,
          reg_ack_tag,
          fll_req,
          fll_ratio,
          fll_tag,
          fll_lock,
          fll_lock_tag,
          clk_gate,
          retain
      );

    // Handshake bookkeeping for the invariants
    if (reg_req) begin
      reg_wait = 1'b1;
      reg_vid_prev = reg_vid;
    end else if (reg_ack && reg_ack_tag == reg_tag) reg_wait = 1'b0;
    if (fll_req) begin
      fll_wait = 1'b1;
      fll_ratio_prev = 32'(fll_ratio);
    end else if (fll_lock && fll_lock_tag == fll_tag) fll_wait = 1'b0;
    if (!fll_req) fll_ratio_prev = 32'(fll_ratio);
    margin_history[2] = margin_history[1];
    margin_history[1] = margin_history[0];
    for (int s = 0; s < N_MARGIN; s++) margin_history[0][s] = 6'($countones(margin_code[s]));

    // Step the model with the inputs of this cycle
    min_ceiling = 15;
    for (int l = 0; l < 8; l++)
    if (alb_model_limit_ceiling(l) < min_ceiling) min_ceiling = alb_model_limit_ceiling(l);
    min_ceiling_prev = min_ceiling;
    alb_model_set_misc(int'(rst_n), longint'(gtime), int'(gsync), int'(instance_id),
                       int'(work_pend), int'(pwr_brake), int'(reg_ilim), int'(tel_ready));
    for (int s = 0; s < N_MARGIN; s++) alb_model_set_margin(s, int'(margin_code[s]));
    for (int w = 0; w < 4; w++) alb_model_set_events(w, int'(event_inc[w*8+:8]));
    alb_model_set_sensor(int'(therm_ack), int'(therm_temp), int'(budget_valid), int'(budget));
    alb_model_set_apb(int'(access), int'(pwrite), int'(paddr), int'(pwdata), int'(pstrb));
    alb_model_set_seq(int'(settled_pstate), int'(reg_req), int'(reg_vid), int'(reg_tag),
                      int'(reg_ack), int'(reg_ack_tag));
    alb_model_step();
    if (cycle > max_cycles) begin
      $error("[%s] watchdog: %0d cycles", test_name, cycle);
      $finish;
    end
  end

  function automatic int raw_level(logic [N_MARGIN-1:0][5:0] margins);
    int level = 0;
    for (int s = 0; s < N_MARGIN; s++) begin
      if (margins[s] < 12 && level < 3) level = 3;
      else if (margins[s] < 16 && level < 2) level = 2;
      else if (margins[s] < 20 && level < 1) level = 1;
    end
    return level;
  endfunction

  // Sequencer records are not predicted, so they pass unchecked.
  task automatic check_event_lo(input logic [31:0] lo);
    longint ts;
    int code, data;
    if (lo[23:16] == 8'h00) return;
    if (lo[23:16] >= 8'h40 && lo[23:16] <= 8'h44) begin
      evt_hi_expect = -1;
      return;
    end
    if (alb_model_evt_pop(ts, code, data) == 0) begin
      mismatch("event record (none expected)", 0, lo);
      return;
    end
    events_checked++;
    if (lo[23:16] !== 8'(code)) mismatch("event code", code, lo[23:16]);
    if (code != ALB_EVT_OVERFLOW) begin
      if (lo[15:0] !== 16'(data)) mismatch($sformatf("event 0x%02h data", code), data, lo[15:0]);
      if (lo[31:24] !== 8'(ts))
        mismatch($sformatf("event 0x%02h ts[7:0]", code), ts & 255, lo[31:24]);
      evt_hi_expect = (ts >> 8) & 64'hFFFF_FFFF;
    end else begin
      if (lo[15:0] !== 16'(data)) mismatch("overflow record data", data, lo[15:0]);
    end
  endtask

  // TEST SEQUENCES
  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic pulse_sync();
    @(negedge clk);
    gsync <= 1'b1;
    @(negedge clk);
    gsync <= 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_boot();
    int guard = 0;
    while (settled_pstate < 2 && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
  endtask

  // Cycles until the model's next boundary offset equals the given one
  task automatic wait_offset(input int offset);
    while (alb_model_cycle() - alb_model_last_boundary() != offset) @(negedge clk);
  endtask

  task automatic start_common(input int period);
    for (int s = 0; s < N_MARGIN; s++) margin_level[s] = 32;
    do_reset(5);
    @(negedge clk);
    check_enable = 1'b1;
    if (period != 4) apb_write(ALB_PERIOD, period);
    wait_cycles(20);
    pulse_sync();
    wait_boot();
    droop_quiet = 1'b0;
  endtask

  // Droop stimulus: short dips on random sensors
  task automatic droop_burst(input int count);
    for (int k = 0; k < count; k++) begin
      int s = $urandom_range(N_MARGIN - 1);
      margin_level[s] = $urandom_range(8, 24);
      wait_cycles($urandom_range(1, 6));
      margin_level[s] = 32;
      wait_cycles($urandom_range(20, 200));
    end
  endtask

  task automatic test_e2e();
    start_common(4);
    traffic = 1'b1;
    budget_pct = 1;
    tel_ready_pct = 80;
    for (int phase = 0; phase < 12; phase++) begin
      activity_max = $urandom_range(15);
      budget_value = 20'(1000 + $urandom_range(4000));
      plant_temp = 12'(600 + $urandom_range(900));
      work_pend = $urandom_range(1);
      fork
        droop_burst(4);
        wait_cycles(8000);
      join
    end
  endtask

  task automatic test_b16();
    start_common(1);
    traffic = 1'b1;
    budget_pct = 2;
    for (int k = 0; k < 2000; k += 50) begin
      activity_max = $urandom_range(15);
      budget_value = 20'(500 + $urandom_range(3000));
      if (k % 200 == 0) apb_write(ALB_QOS_FLOOR, $urandom_range(3));
      if (k % 200 == 0) apb_write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
      if (k % 400 == 100) load_patch(0, 0, 1'b1);
      if (k % 300 == 150) begin
        reg_ilim = 1'b1;
        wait_cycles(10);
        reg_ilim = 1'b0;
      end
      wait_cycles(50 * 1000 - 20);
    end
  endtask

  task automatic test_budget_edge();
    start_common(4);
    tel_ready_pct = 100;
    for (int k = 0; k < 9; k++) begin
      int offset = (k % 3) - 1;  // one before B, in B, one after
      wait_offset(1000 - 40);
      while (alb_model_cycle() - alb_model_last_boundary() != 999 + offset - 2) @(negedge clk);
      // The access phase lands two cycles after the setup negedge.
      if (k < 3) begin
        budget <= 20'(1000 + 700 * k);
        budget_valid <= 1'b1;
        wait_cycles(1);
        budget_valid <= 1'b0;
      end else begin
        fork
          apb_write(ALB_QOS_FLOOR, k % 4);
        join_none
        wait_cycles(4);
        apb_write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
      end
      wait_cycles(100);
    end
  endtask

  task automatic test_limit_sweep();
    start_common(4);
    apb_write(ALB_QOS_FLOOR, 12);
    apb_write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
    wait_cycles(5000);
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = 10; offset <= 17; offset++) begin
        wait_offset(offset - 2);
        case (kind)
          0: plant_temp = 12'd1700;
          1: pwr_brake = 1'b1;
          default: reg_ilim = 1'b1;
        endcase
        if (kind == 0) force_therm_ack();
        wait_cycles(30);
        pwr_brake  = 1'b0;
        reg_ilim   = 1'b0;
        plant_temp = 12'd800;
        force_therm_ack();
        wait_cycles(1500);
      end
    end
  endtask

  // Drive a thermal answer now when a request is outstanding
  task automatic force_therm_ack();
    wait_cycles(1);
  endtask

  task automatic test_reset_midtraffic();
    start_common(4);
    traffic = 1'b1;
    budget_pct = 5;
    for (int k = 0; k < 6; k++) begin
      wait_cycles($urandom_range(3000, 9000));
      check_enable = 1'b1;
      rst_n <= 1'b0;
      wait_cycles($urandom_range(1, 4));
      rst_n <= 1'b1;
      budget_valid <= 1'b1;
      budget <= 20'd2500;
      wait_cycles(2);
      budget_valid <= 1'b0;
      wait_cycles(30);
      pulse_sync();
      wait_boot();
    end
  endtask

  task automatic load_patch(input int bad_parity, input int bad_crc, input logic arm);
    logic [ 7:0] entries[4096];
    logic [31:0] word;
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    for (int i = 0; i < 4096; i++) begin
      entries[i] = 8'h00;
      if (i % 7 == 0) entries[i] = 8'h80;  // valid, delta 0, throttle 0
      if (bad_parity != 0 && (i % 16) == 2) entries[i] = 8'h81;  // parity wrong
    end
    for (int i = 0; i < 4096; i++) begin
      crc = crc ^ 32'(entries[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    end
    crc = ~crc;
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_ADDR_RST);
    for (int w = 0; w < 256; w++) begin
      for (int lane = 0; lane < 4; lane++) begin
        word = {
          entries[w*16+lane*4+3],
          entries[w*16+lane*4+2],
          entries[w*16+lane*4+1],
          entries[w*16+lane*4]
        };
        apb_write(ALB_PATCH_DATA, word);
      end
    end
    apb_write(ALB_PATCH_CRC, bad_crc != 0 ? ~crc : crc);
    if (arm) apb_write(ALB_PATCH_CTRL, ALB_PATCH_ARM);
  endtask

  task automatic test_parity_fallback();
    logic [31:0] data;
    start_common(4);
    traffic = 1'b1;
    activity_max = 8;
    load_patch(1, 0, 1'b0);
    // Arm so that the check ends just before a boundary and the switch lands on one
    wait_offset(1000 - 265 - 10);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_ARM);
    wait_cycles(12000);
    load_patch(0, 1, 1'b1);
    wait_cycles(12000);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_REVERT);
    wait_cycles(8000);
    load_patch(0, 0, 1'b1);
    wait_cycles(8000);
    apb_read(ALB_PATCH_STATUS, data);
  endtask

  task automatic test_quant_hyst();
    start_common(4);
    activity_max = 0;
    plant_temp   = 12'd800;
    budget_pct   = 0;
    foreach (margin_level[s]) margin_level[s] = 32;
    for (int k = 0; k < 10; k++) begin
      // Temperature edge 800 with hysteresis 16: inside, then beyond
      plant_temp   = 12'(800 + ((k % 2) ? 20 : 10) * ((k % 4) < 2 ? 1 : -1));
      activity_max = (k * 3) % 16;
      budget <= 20'(2000 + ((k % 2) ? 250 : 150));
      budget_valid <= 1'b1;
      wait_cycles(1);
      budget_valid <= 1'b0;
      wait_cycles(8000);
    end
  endtask

  task automatic test_evt_burst();
    logic [31:0] data;
    start_common(4);
    apb_write(ALB_DROOP_REL, 32'h0001_0002);
    apb_write(ALB_ILIM_CFG, 32'h0010_000F);
    apb_write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
    wait_cycles(6000);
    tel_ready_pct = 0;
    for (int k = 0; k < 6; k++) begin
      wait_offset(1000 - 3);
      margin_level[0] = 10;
      reg_ilim = 1'b1;
      pulse_sync();
      margin_level[0] = 32;
      reg_ilim = 1'b0;
      wait_cycles(2000);
    end
    // Drain the log
    for (int k = 0; k < 300; k++) apb_read(ALB_EVT_LO, data);
    tel_ready_pct = 100;
  endtask

  task automatic test_stale();
    start_common(4);
    wait_cycles(5000);
    therm_silent = 1'b1;
    wait_cycles(3 * 4000 + 2000);
    therm_silent = 1'b0;
    wait_cycles(10000);
  endtask

  task automatic test_resync();
    start_common(4);
    traffic = 1'b1;
    wait_cycles(5000);
    for (int k = 0; k < 8; k++) begin
      case (k % 4)
        0: wait_offset(4000 - 1);
        1: wait_offset(333);
        2: wait_offset(1 + $urandom_range(13));
        default: wait_offset(1000 - 1);
      endcase
      pulse_sync();
      wait_cycles(3000);
    end
  endtask

  initial begin
    foreach (margin_level[s]) margin_level[s] = 32;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "e2e";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    verbose = $test$plusargs("VERBOSE");
    if ($test$plusargs("EPOCH")) gtime = 64'h0000_00FF_FFFF_F000;
    alb_model_reset();
    case (test_name)
      "e2e": test_e2e();
      "b16_2000": begin
        max_cycles = 2200000;
        test_b16();
      end
      "dr2_budget_edge": test_budget_edge();
      "dr3_limit_sweep": test_limit_sweep();
      "reset_midtraffic": test_reset_midtraffic();
      "parity_fallback": test_parity_fallback();
      "quant_hyst": test_quant_hyst();
      "evt_burst": test_evt_burst();
      "stale_sensor": test_stale();
      "resync": test_resync();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    traffic = 1'b0;
    wait_cycles(200);
    $display("[%s] cycles %0d, commands %0d, telemetry %0d, reads %0d, events %0d", test_name,
             checked_cycles, commands_checked, tel_checked, reads_checked, events_checked);
    if (test_name == "b16_2000")
      $display("[%s] boundaries checked at B+16: %0d", test_name, alb_model_loads());
    if (errors == 0 && mismatches == 0) $display("TEST PASSED");
    else $error("[%s] %0d mismatches, %0d invariant failures", test_name, mismatches, errors);
    $finish;
  end

endmodule
