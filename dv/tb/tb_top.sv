// Top-level testbench of alb_pcu, checked every cycle against the C++ reference model.
`timescale 1ns / 1ps

module tb_top;
  import alb_pkg::*;

  // REGISTER MAP (values of the C register header)
  localparam logic [11:0] ALB_ID = 12'h000;
  localparam logic [11:0] ALB_VERSION = 12'h004;
  localparam logic [11:0] ALB_INSTANCE = 12'h008;
  localparam logic [11:0] ALB_CTRL = 12'h00C;
  localparam logic [11:0] ALB_STATUS = 12'h010;
  localparam logic [11:0] ALB_IRQ_EN = 12'h014;
  localparam logic [11:0] ALB_LIVE = 12'h018;
  localparam logic [11:0] ALB_TEMP = 12'h01C;
  localparam logic [11:0] ALB_PERIOD = 12'h020;
  localparam logic [11:0] ALB_PERIOD_ACT = 12'h024;
  localparam logic [11:0] ALB_BUDGET_ACT = 12'h028;
  localparam logic [11:0] ALB_POWER_1US = 12'h02C;
  localparam logic [11:0] ALB_POWER_10US = 12'h030;
  localparam logic [11:0] ALB_POWER_100US = 12'h034;
  localparam logic [11:0] ALB_POWER_1MS = 12'h038;
  localparam logic [11:0] ALB_UTIL = 12'h03C;
  localparam logic [11:0] ALB_TEL_DROPS = 12'h040;
  localparam logic [11:0] ALB_POWER_BOX = 12'h058;
  localparam logic [11:0] ALB_CAP_STATE = 12'h05C;
  localparam logic [11:0] ALB_CAP_CORR = 12'h074;
  localparam logic [11:0] ALB_PRED0 = 12'h780;
  localparam logic [11:0] ALB_POLICY_CFG = 12'h080;
  localparam logic [11:0] ALB_QOS_FLOOR = 12'h084;
  localparam logic [11:0] ALB_CAP_CFG = 12'h088;
  localparam logic [11:0] ALB_CAP_GAIN = 12'h08C;
  localparam logic [11:0] ALB_THERM_TEMP = 12'h090;
  localparam logic [11:0] ALB_THERM_CFG = 12'h094;
  localparam logic [11:0] ALB_ILIM_CFG = 12'h098;
  localparam logic [11:0] ALB_PEAK_CFG = 12'h09C;
  localparam logic [11:0] ALB_LIMIT_CFG = 12'h0A0;
  localparam logic [11:0] ALB_DVFS_CFG = 12'h0A4;
  localparam logic [11:0] ALB_DVFS_LOCK = 12'h0A8;
  localparam logic [11:0] ALB_EST_K = 12'h0AC;
  localparam logic [11:0] ALB_DROOP_REL = 12'h0B0;
  localparam logic [11:0] ALB_PRED_CFG = 12'h0F4;
  localparam logic [11:0] ALB_EST_EWMA0 = 12'h250;
  localparam logic [11:0] ALB_EST_EWMA1 = 12'h254;
  localparam logic [11:0] ALB_PST_A0 = 12'h100;
  localparam logic [11:0] ALB_PATCH_CTRL = 12'h300;
  localparam logic [11:0] ALB_PATCH_STATUS = 12'h304;
  localparam logic [11:0] ALB_PATCH_ADDR = 12'h308;
  localparam logic [11:0] ALB_PATCH_DATA = 12'h30C;
  localparam logic [11:0] ALB_PATCH_CRC = 12'h310;
  localparam logic [11:0] ALB_PATCH_CRC_CALC = 12'h314;
  localparam logic [11:0] ALB_EVT_COUNT = 12'h400;
  localparam logic [11:0] ALB_EVT_LO = 12'h404;
  localparam logic [11:0] ALB_EVT_HI = 12'h408;
  localparam logic [11:0] ALB_HIST_LO0 = 12'h500;
  localparam logic [11:0] ALB_VISIT_ADDR = 12'h708;
  localparam logic [11:0] ALB_VISIT_DATA = 12'h70C;
  localparam logic [31:0] ALB_CTRL_COMMIT_REQ = 32'h1;
  localparam logic [31:0] ALB_CTRL_FREE_START = 32'h2;
  localparam logic [31:0] ALB_CTRL_HIST_FREEZE = 32'h4;
  localparam logic [31:0] ALB_CTRL_HIST_CLEAR = 32'h8;
  localparam logic [31:0] ALB_PATCH_ARM = 32'h1;
  localparam logic [31:0] ALB_PATCH_REVERT = 32'h2;
  localparam logic [31:0] ALB_PATCH_CANCEL = 32'h4;
  localparam logic [31:0] ALB_PATCH_ADDR_RST = 32'h8;
  localparam logic [31:0] ALB_ST_THERM_LOST = 32'h200;
  localparam logic [31:0] ALB_ST_TEL_DROP = 32'h80;
  localparam logic [31:0] ALB_ST_EVT_OVF = 32'h20;
  localparam int ALB_EVT_OVERFLOW = 8'h02;
  localparam int ALB_EVT_TEL_DROP = 8'h50;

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
  import "DPI-C" function void alb_model_set_fll(
    int fll_req,
    int fll_tag,
    int fll_lock,
    int fll_lock_tag
  );
  import "DPI-C" function void alb_model_observe(
    int settled,
    int instance_id
  );
  import "DPI-C" function void alb_model_set_seq_out(
    int fll_ratio,
    int clk_gate,
    int retain
  );
  import "DPI-C" function void alb_model_predict_seq(int on);
  import "DPI-C" function void alb_model_set_hint(int hint);
  import "DPI-C" function int alb_model_pre_stretch();
  import "DPI-C" function int alb_model_seq_mismatch(
    output longint model_cycle,
    output int check,
    output longint expected,
    output longint seen
  );
  import "DPI-C" function string alb_model_seq_check_name(int check);
  import "DPI-C" function void alb_model_evt_lo(int lo);
  import "DPI-C" function void alb_model_evt_hi(int hi);
  import "DPI-C" function int alb_model_finding(
    output string  what,
    output longint expected,
    output longint seen
  );
  import "DPI-C" function int alb_model_evt_checked();
  import "DPI-C" function int alb_model_settled();
  import "DPI-C" function int alb_model_seq_busy();
  import "DPI-C" function int alb_model_seq_steps();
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
  import "DPI-C" function void alb_model_get_tel_lease(
    output int alloc,
    output int g_in,
    output int g_out
  );
  import "DPI-C" function void alb_model_set_link(
    int link_w,
    int link_e
  );
  import "DPI-C" function void alb_model_get_link(
    output int link_w,
    output int link_e
  );
  import "DPI-C" function int alb_model_apb_masked(
    int addr,
    int write,
    int wdata,
    int strb,
    output int rdata,
    output int slverr,
    output int mask
  );
  import "DPI-C" function int alb_model_evt_pending();
  import "DPI-C" function int alb_model_evt_drops();
  import "DPI-C" function int alb_model_fifo_count();
  import "DPI-C" function int alb_model_status();
  import "DPI-C" function int alb_model_irq();
  import "DPI-C" function int alb_model_vtrans();
  import "DPI-C" function int alb_model_settle_pending();
  import "DPI-C" function longint alb_model_hist(int bin);
  import "DPI-C" function int alb_model_aligned();
  import "DPI-C" function int alb_model_boundary();
  import "DPI-C" function longint alb_model_cycle();
  import "DPI-C" function longint alb_model_s0();
  import "DPI-C" function longint alb_model_last_boundary();
  import "DPI-C" function int alb_model_loads();
  import "DPI-C" function int alb_model_limit_ceiling(int limit);
  import "DPI-C" function int alb_model_limit_active();
  import "DPI-C" function int alb_model_droop_level();
  import "DPI-C" function int alb_model_pst_vid(int p);
  import "DPI-C" function int alb_model_pst_ratio(int p);
  import "DPI-C" function int alb_model_trim_force(int p);
  import "DPI-C" function int alb_model_trim_latched();

  // CLOCK, RESET AND TIME
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic   [      GTIME_W-1:0] gtime = '0;
  logic                       gsync = 1'b0;
  logic   [INSTANCE_ID_W-1:0] instance_id = 8'h5A;
  longint                     cycle = 0;
  string                      test_name;
  string                      phase = "start";  // stimulus context for failure reports
  int                         max_cycles = 400000;
  logic                       verbose = 1'b0;

  always #1.25 clk = ~clk;

  // DUT PORTS
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_STRB_W-1:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  margin_codes_t margin_code;
  event_incs_t event_inc;
  logic therm_req;
  logic therm_ack;
  temp_t therm_temp;
  logic plant_therm_ack;
  temp_t plant_therm_temp;
  logic reg_req;
  vid_t reg_vid;
  tag_t reg_tag;
  logic reg_ack;
  tag_t reg_ack_tag;
  logic reg_ilim = 1'b0;
  logic fll_req;
  ratio_t fll_ratio;
  tag_t fll_tag;
  logic fll_lock;
  tag_t fll_lock_tag;
  logic clk_gate;
  logic retain;
  logic droop_stretch;
  logic droop_throttle;
  logic [THROTTLE_W-1:0] issue_throttle;
  logic pwr_brake = 1'b0;
  logic work_pend = 1'b0;
  issue_hint_t issue_hint = issue_hint_t'(0);
  logic pre_stretch;
  logic budget_valid = 1'b0;
  logic budget_ready;
  power_t budget = '0;
  logic tel_valid;
  logic tel_ready = 1'b0;
  tel_rec_t tel_data;
  logic cmd_valid;
  pstate_t cmd_pstate;
  logic [REASON_W-1:0] cmd_reason;
  logic cmd_emerg;
  pstate_t settled_pstate;

  // NEIGHBOUR LINKS (driven by the borrowing tests, tb_borrow.svh)
  link_msg_t link_in[N_SIDE] = '{default: '0};
  link_msg_t link_out[N_SIDE];

  // AUTHENTICATION PORTS AND PPROT (driven by the authentication tests, tb_auth_tests.svh)
  logic [AUTH_KEY_W-1:0] auth_key = '0;
  logic auth_key_valid = 1'b0;
  logic auth_required = 1'b0;
  logic [AUTH_VERSION_W-1:0] auth_floor = '0;
  logic [2:0] pprot = 3'b010;

  // STIMULUS KNOBS
  int margin_level[N_MARGIN];  // ones in each code
  logic margin_bubble = 1'b0;
  int activity_max = 4;
  int event_sum = -1;  // fixed events per cycle over all counters
  logic therm_silent = 1'b0;
  logic therm_hold = 1'b0;
  logic force_ack = 1'b0;
  temp_t force_temp = 12'd800;
  temp_t plant_temp = 12'd800;
  int tel_ready_pct = 70;
  int budget_pct = 0;
  power_t budget_value = 20'd3000;
  logic traffic = 1'b0;
  logic traffic_writes = 1'b0;
  logic traffic_visit = 1'b0;  // VISIT_ADDR writes and VISIT_DATA reads in the random bursts
  logic check_enable = 1'b0;
  logic droop_quiet = 1'b1;
  int reg_slew = 4;
  int reg_slew_max = 0;  // above reg_slew: random cycles per VID step up to this
  int reg_settle = 0;  // fixed cycles from the rail at target to the acknowledge, 0 = random
  int fll_latency = 0;  // ramp and lock time of the FLL plant, 0 = ratio at once
  logic reg_hold_ack = 1'b0;
  logic reg_release = 1'b0;
  int reg_late_ack = 0;
  logic fll_mute = 1'b0;
  int period_steps = 4;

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
      .i_pprot         (pprot),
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
      .i_issue_hint    (issue_hint),
      .o_pre_stretch   (pre_stretch),
      .i_budget_valid  (budget_valid),
      .o_budget_ready  (budget_ready),
      .i_budget        (budget),
      .o_link_w        (link_out[SIDE_W]),
      .i_link_w        (link_in[SIDE_W]),
      .o_link_e        (link_out[SIDE_E]),
      .i_link_e        (link_in[SIDE_E]),
      .o_tel_valid     (tel_valid),
      .i_tel_ready     (tel_ready),
      .o_tel_data      (tel_data),
      .i_auth_key      (auth_key),
      .i_auth_key_valid(auth_key_valid),
      .i_auth_required (auth_required),
      .i_auth_floor    (auth_floor),
      .o_cmd_valid     (cmd_valid),
      .o_cmd_pstate    (cmd_pstate),
      .o_cmd_reason    (cmd_reason),
      .o_cmd_emerg     (cmd_emerg),
      .o_settled_pstate(settled_pstate)
  );

  // PLANTS
  logic [7:0] rail_vid;
  logic [9:0] plant_ratio;
  logic       reg_held;

  alb_tb_regulator u_regulator (
      .i_clk     (clk),
      .i_req     (reg_req && powered),
      .i_vid     (reg_vid),
      .i_tag     (reg_tag),
      .i_slew    (reg_slew),
      .i_slew_max(reg_slew_max),
      .i_settle  (reg_settle),
      .i_hold_ack(reg_hold_ack),
      .i_release (reg_release),
      .i_late_ack(reg_late_ack),
      .o_ack     (reg_ack),
      .o_ack_tag (reg_ack_tag),
      .o_rail    (rail_vid),
      .o_held    (reg_held)
  );

  alb_tb_fll u_fll (
      .i_clk     (clk),
      .i_req     (fll_req && powered),
      .i_ratio   (fll_ratio),
      .i_tag     (fll_tag),
      .i_mute    (fll_mute),
      .i_latency (fll_latency),
      .o_lock    (fll_lock),
      .o_lock_tag(fll_lock_tag),
      .o_ratio   (plant_ratio)
  );

  alb_tb_thermal u_thermal (
      .i_clk   (clk),
      .i_req   (therm_req && powered),
      .i_silent(therm_silent),
      .i_hold  (therm_hold),
      .i_temp  (plant_temp),
      .o_ack   (plant_therm_ack),
      .o_temp  (plant_therm_temp)
  );

  // A forced answer lets a test place a temperature in a chosen cycle.
  assign therm_ack  = plant_therm_ack || force_ack;
  assign therm_temp = force_ack ? force_temp : plant_therm_temp;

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
    for (int i = 0; i < N_EVENT; i++) begin
      if (event_sum >= 0)
        event_inc[i] <= EVENT_INC_W'(event_sum / N_EVENT + (i < event_sum % N_EVENT));
      else event_inc[i] <= EVENT_INC_W'($urandom_range(activity_max));
    end
    tel_ready <= ($urandom_range(99) < tel_ready_pct);
    if (budget_pct > 0 && $urandom_range(99) < budget_pct) begin
      budget_valid <= 1'b1;
      budget <= budget_value + power_t'($urandom_range(400)) - power_t'(200);
    end else if (budget_pct > 0) begin
      budget_valid <= 1'b0;
    end
  end

  // APB MASTER
  logic apb_busy = 1'b0;
  logic apb_held = 1'b0;  // the next setup phase goes out at this negedge, with no idle cycle
  int back_to_back_pct = 0;  // transfers of a random burst that follow with no idle cycle
  logic log_watch = 1'b0;  // pops go out for records foreseen in the next cycle
  int log_level = 0;  // droop level and sequencer busy bit of the cycle that ended last
  int log_busy = 0;

  typedef struct {
    logic write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } apb_op_t;
  typedef apb_op_t apb_ops_t[$];

  task automatic apb_acquire();
    while (apb_busy) @(negedge clk);
    apb_busy = 1'b1;
  endtask

  // Called at a negedge with the bus held: setup in the next cycle, access in the one after. With
  // hold set PSEL stays high, and the caller must start the next apb_cycle at the same negedge.
  task automatic apb_cycle(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                           input logic hold = 1'b0);
    if (apb_held) apb_held = 1'b0;
    else @(negedge clk);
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
    apb_held = hold;
    if (!hold) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  // A burst of transfers. Each one after the first follows back to back with back_to_back_pct
  // percent, else after one to four idle cycles, in which other agents can take the bus. A record
  // that watch_log foresees at a back-to-back junction gets a pop at once.
  task automatic apb_run(input apb_ops_t ops, output logic [31:0] rdata[$]);
    logic [31:0] data;
    logic err, hold;
    rdata = {};
    apb_acquire();
    for (int k = 0; k < ops.size(); k++) begin
      hold = k + 1 < ops.size() && $urandom_range(99) < back_to_back_pct;
      apb_cycle(ops[k].write, ops[k].addr, ops[k].data, ops[k].strb, data, err, hold);
      rdata.push_back(data);
      // Only a held bus takes the pop. Dropping PSEL and raising it again in one time step is
      // left to the order of the simulator, and Verilator keeps it low.
      if (hold && log_foreseen()) begin
        ops.insert(k + 1, apb_op_t'{1'b0, ALB_EVT_LO, '0, 4'h0});
      end else if (!hold && k + 1 < ops.size()) begin
        apb_busy = 1'b0;
        repeat ($urandom_range(3)) @(negedge clk);
        apb_acquire();
      end else if (!hold) begin
        repeat ($urandom_range(3)) @(negedge clk);
      end
    end
    apb_busy = 1'b0;
  endtask

  task automatic apb_xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    apb_acquire();
    apb_cycle(write, addr, wdata, strb, rdata, err);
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

  // Write whose access phase lands in the given model cycle; returns at once if it is too late.
  task automatic apb_write_in(input logic [11:0] addr, input logic [31:0] data,
                              input longint target);
    logic [31:0] rdata;
    logic        err;
    apb_acquire();
    while (alb_model_cycle() < target - 2) @(negedge clk);
    if (alb_model_cycle() == target - 2) apb_cycle(1'b1, addr, data, 4'hF, rdata, err);
    apb_busy = 1'b0;
  endtask

  // Background reads of every register the model predicts, event pops and status writes
  logic [11:0] traffic_addr[] = '{
      ALB_ID,
      ALB_VERSION,
      ALB_INSTANCE,
      ALB_CTRL,
      ALB_STATUS,
      ALB_IRQ_EN,
      ALB_LIVE,
      ALB_LIVE,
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
      ALB_CAP_STATE,
      ALB_CAP_CORR,
      ALB_PRED0,
      12'h794,
      12'h7BC,
      ALB_PATCH_STATUS,
      ALB_PATCH_CRC,
      ALB_PATCH_CRC_CALC,
      ALB_EVT_COUNT,
      ALB_EVT_LO,
      ALB_EVT_HI,
      ALB_EVT_LO,
      12'h044,
      12'h510,
      12'h584,
      ALB_TEL_DROPS,
      ALB_THERM_CFG
  };

  // Random burst of one to four picks: a background read or write, an EVT_LO pop, or a
  // VISIT_ADDR write followed by VISIT_DATA reads
  function automatic apb_ops_t traffic_burst();
    apb_ops_t ops;
    int picks = $urandom_range(1, 4);
    int pops = 0;
    for (int k = 0; k < picks; k++) begin
      int pick = $urandom_range(19);
      if (pick < 2 && traffic_writes) begin
        case ($urandom_range(3))
          0: ops.push_back(apb_op_t'{1'b1, ALB_STATUS, $urandom(), 4'hF});
          1: ops.push_back(apb_op_t'{1'b1, ALB_IRQ_EN, $urandom(), 4'hF});
          2: ops.push_back(apb_op_t'{1'b1, ALB_CTRL, $urandom_range(1) ? ALB_CTRL_HIST_FREEZE : 32'h0, 4'hF});
          default: ops.push_back(apb_op_t'{1'b1, ALB_CTRL, ALB_CTRL_HIST_CLEAR, 4'hF});
        endcase
      end else if (pick < 5 && traffic_visit) begin
        ops.push_back(apb_op_t'{1'b1, ALB_VISIT_ADDR, 32'($urandom_range(4095)), 4'hF});
        repeat ($urandom_range(1, 3)) ops.push_back(apb_op_t'{1'b0, ALB_VISIT_DATA, '0, 4'h0});
      end else begin
        logic [11:0] addr = pick < 8 ? ALB_EVT_LO : traffic_addr[$urandom_range(traffic_addr.size()-1)];
        // One record stays in the log, for the pops of watch_log to meet a write
        if (addr == ALB_EVT_LO && alb_model_fifo_count() <= pops + 1) addr = ALB_EVT_COUNT;
        pops += int'(addr == ALB_EVT_LO);
        ops.push_back(apb_op_t'{1'b0, addr, '0, 4'h0});
      end
    end
    return ops;
  endfunction

  // Pops timed to records that the testbench can foresee: a droop level change is stamped in the
  // cycle it shows, DVFS_DONE in the first cycle with the sequencer idle, RESYNC in the cycle after
  // the sync, and a boundary B stamps the commit and patch records in B+1 and TEL_DROP in B+17.
  // Such a record is written in the cycle after its stamp, so a setup phase that goes out in the
  // stamp cycle lands the pop on that write, and the pop meets it whenever the log holds a record.
  function automatic logic log_foreseen();
    longint offset = alb_model_cycle() - alb_model_last_boundary();
    return log_watch && traffic && rst_n &&
        (alb_model_droop_level() != log_level || alb_model_seq_busy() < log_busy || gsync ||
         offset == 1 || offset == 17);
  endfunction

  task automatic watch_log();
    logic [31:0] data[$];
    apb_ops_t pops;
    log_watch = 1'b1;
    forever begin
      @(negedge clk);
      if (log_foreseen() && !apb_busy && !psel) begin
        pops = {};
        repeat ($urandom_range(1, 3)) pops.push_back(apb_op_t'{1'b0, ALB_EVT_LO, '0, 4'h0});
        apb_held = 1'b1;
        apb_run(pops, data);
      end
    end
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] burst_data[$];
    logic watching = 1'b0;
    forever begin
      @(negedge clk);
      if (traffic && rst_n) begin
        if (back_to_back_pct > 0) begin
          if (!watching) begin
            watching = 1'b1;
            fork
              watch_log();
            join_none
          end
          apb_run(traffic_burst(), burst_data);
        end else if (traffic_writes && $urandom_range(9) == 0) begin
          case ($urandom_range(
              3
          ))
            0: apb_write(ALB_STATUS, $urandom());
            1: apb_write(ALB_IRQ_EN, $urandom());
            2: apb_write(ALB_CTRL, $urandom_range(1) ? ALB_CTRL_HIST_FREEZE : 32'h0);
            default: apb_write(ALB_CTRL, ALB_CTRL_HIST_CLEAR);
          endcase
        end else begin
          apb_read(12'(traffic_addr[$urandom_range(traffic_addr.size()-1)]), data);
        end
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
  int reads_checked = 0;
  int live_sync_unchecked = 0;  // LIVE reads in a sync cycle, ceiling field not compared
  int apb_transfers = 0;
  int apb_back_to_back = 0;  // setup phases in the cycle after a completed access phase
  int apb_wait_cycles = 0;  // of the access phase in progress
  int visit_reads_waited = 0;
  int pops_meeting_write = 0;
  logic access_prev = 1'b0;
  logic apb_open = 1'b0;  // a transfer is set up or waiting
  logic [48:0] apb_request = '0;
  int irq_checked = 0;
  int min_ceiling_prev = 15;
  logic [31:0] fll_ratio_prev = 32'd50;
  logic reg_wait = 1'b0;
  logic fll_wait = 1'b0;
  logic [7:0] reg_vid_prev = '0;
  int stuck_cycles = 0;
  int since_reset = 0;
  int reset_cycles = 0;  // reset edges already seen by the design
  int edge_hits[3][3];  // budget, shadow and COMMIT_REQ completions in B-1, B and B+1
  int edge_kind = -1;
  logic powered = 1'b0;  // the design has seen a reset edge, so its outputs are defined
  pstate_t cmd_prev = '0;
  logic [N_MARGIN-1:0][5:0] margin_history[4];
  int guard_only_hits = 0;
  int brake_pstate_cfg = 2;
  longint brake_rise = -1;
  int brake_ratio_at2 = 0;
  int brake_latency[8];
  logic brake_prev = 1'b0;
  logic [39:0] t_ts_prev = '0;
  logic gate_prev = 1'b1;
  logic retain_prev = 1'b1;
  logic trim_at_reset = 1'b0;  // a trim was in force at the latest reset, until the boot's first lock

  // Sequencer table copy, which follows the adoption rule
  int seq_vid[16];
  int seq_ratio[16];
  logic adopt_pending = 1'b0;
  logic adopt_idle_seen = 1'b0;
  longint adopt_idle_cycle = 0;
  int adoptions = 0;

  function automatic string context_text();
    return $sformatf(
        "cycle %0d (model %0d, B+%0d) phase '%s'\n    gsync %0b brake %0b ilim %0b therm_ack %0b/%0d budget %0b/%0d work %0b\n    cmd P%0d/%0d settled P%0d rail %0d ratio %0d/%0d gate %0b retain %0b droop %0d",
        cycle,
        alb_model_cycle(),
        alb_model_cycle() - alb_model_last_boundary(),
        phase,
        gsync,
        pwr_brake,
        reg_ilim,
        therm_ack,
        therm_temp,
        budget_valid,
        budget,
        work_pend,
        cmd_pstate,
        cmd_reason,
        settled_pstate,
        rail_vid,
        fll_ratio,
        plant_ratio,
        clk_gate,
        retain,
        alb_model_droop_level()
    );
  endfunction

  // The simulator may stop at the first $error, so every failure prints its case first.
  task automatic mismatch(input string what, input longint expected, input longint seen);
    mismatches++;
    if (mismatches <= 10) begin
      $display("[%s] FAILED CASE: %s\n    at %s\n    expected %0d (0x%0h), seen %0d (0x%0h)",
               test_name, what, context_text(), expected, expected, seen, seen);
      $error("[%s] %s mismatch", test_name, what);
    end
  endtask

  task automatic invariant(input string what);
    errors++;
    if (errors <= 10) begin
      $display("[%s] FAILED CASE: invariant %s\n    at %s", test_name, what, context_text());
      $error("[%s] invariant %s broken", test_name, what);
    end
  endtask

  task automatic require(input logic condition, input string what);
    if (!condition) begin
      errors++;
      $display("[%s] FAILED CASE: %s\n    at %s", test_name, what, context_text());
      $error("[%s] %s", test_name, what);
    end
  endtask

  function automatic string signed_text(int value);
    return value < 0 ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  // Over the VIDs lowered by the trims in force
  function automatic int maxratio(int vid);
    int ratio = seq_ratio[0];
    for (int p = 0; p < 16; p++) if (seq_vid[p] - alb_model_trim_force(p) <= vid) ratio = seq_ratio[p];
    return ratio;
  endfunction

  function automatic void seq_table_reset();
    for (int p = 0; p < 16; p++) begin
      seq_vid[p]   = alb_model_pst_vid(p);
      seq_ratio[p] = alb_model_pst_ratio(p);
    end
    adopt_pending = 1'b0;
  endfunction

  function automatic int raw_level(logic [N_MARGIN-1:0][5:0] margins, logic guard);
    int level = 0;
    int th1 = guard ? 22 : 20, th2 = guard ? 18 : 16, th3 = guard ? 14 : 12;
    for (int s = 0; s < N_MARGIN; s++) begin
      if (margins[s] < th3 && level < 3) level = 3;
      else if (margins[s] < th2 && level < 2) level = 2;
      else if (margins[s] < th1 && level < 1) level = 1;
    end
    return level;
  endfunction

  // FUNCTIONAL COVERAGE
  int cov_reason;
  int cov_emerg;
  int droop_loads;  // scheduled loads bound by droop level 3
  int cov_limit;
  int cov_droop_move;
  int cov_step;
  int cov_kind;
  int cov_sync_offset;
  int cov_patch_state;
  int cov_patch_result;
  int cov_event;
  int droop_prev = 0;

  covergroup cg_command;
    reason: coverpoint cov_reason {
      bins policy = {0};
      bins cap = {1};
      bins floor = {2};
      bins safe = {3};
      bins boot = {4};
      bins brake = {8};
      bins trip = {9};
      bins droop = {10};
      bins ilim = {11};
      bins throttle = {12};
      bins peak = {13};
      bins vmax = {14};
      bins stale = {15};
    }
    emerg: coverpoint cov_emerg {bins load = {0}; bins lowered = {1};}
  endgroup

  covergroup cg_limit;
    limit: coverpoint cov_limit {
      bins brake = {0};
      bins trip = {1};
      bins droop = {2};
      bins ilim = {3};
      bins throttle = {4};
      bins peak = {5};
      bins vmax = {6};
      bins stale = {7};
    }
    emerg: coverpoint cov_emerg {bins load = {0}; bins lowered = {1};}
    limit_x_emerg: cross limit, emerg;
  endgroup

  covergroup cg_droop;
    move: coverpoint cov_droop_move {
      bins rise_0_1 = {1};
      bins rise_0_2 = {2};
      bins rise_0_3 = {3};
      bins rise_1_2 = {6};
      bins rise_1_3 = {7};
      bins rise_2_3 = {11};
      bins fall_1_0 = {4};
      bins fall_2_1 = {9};
      bins fall_3_2 = {14};
    }
  endgroup

  covergroup cg_sequencer;
    step: coverpoint cov_step {
      bins vid_up = {0};
      bins vid_down = {1};
      bins ratio_up = {2};
      bins ratio_down = {3};
      bins gate = {4};
      bins ungate = {5};
      bins retain_on = {6};
      bins retain_off = {7};
    }
  endgroup

  covergroup cg_boundary;
    kind: coverpoint cov_kind {bins cap_only = {1}; bins period_only = {2}; bins both = {3};}
  endgroup

  covergroup cg_resync;
    offset: coverpoint cov_sync_offset {
      bins full_boundary = {4000};
      bins grid_step = {1000, 2000, 3000};
      bins abandons = {[1 : 15]};
      bins load_slot = {16};
      bins after_load = {[17 : 999]};
      bins off_grid = {[1001 : 1999], [2001 : 2999], [3001 : 3999]};
    }
  endgroup

  covergroup cg_patch;
    state: coverpoint cov_patch_state {
      bins idle = {0}; bins checking = {1}; bins pending = {2}; bins revert = {3};
    }
    result: coverpoint cov_patch_result {bins none = {0}; bins passed = {1}; bins failed = {2};}
  endgroup

  covergroup cg_event;
    code: coverpoint cov_event {
      bins epoch = {8'h01};
      bins overflow = {8'h02};
      bins resync = {8'h03};
      bins cfg_commit = {8'h04};
      bins cfg_err = {8'h05};
      bins droop = {8'h10};
      bins limit_on = {8'h21};
      bins parity = {8'h30};
      bins crc_fail = {8'h31};
      bins patch_switch = {8'h32};
      bins patch_revert = {8'h33};
      bins dvfs_done = {8'h40};
      bins lock_tmo = {8'h42};
      bins redirect = {8'h43};
      bins table_adopt = {8'h44};
      bins tel_drop = {8'h50};
    }
  endgroup

  cg_command cov_command = new();
  cg_limit cov_limits = new();
  cg_droop cov_droop = new();
  cg_sequencer cov_sequencer = new();
  cg_boundary cov_boundary = new();
  cg_resync cov_resync = new();
  cg_patch cov_patch = new();
  cg_event cov_events = new();

  task automatic sample_step(input int step);
    cov_step = step;
    cov_sequencer.sample();
  endtask

  always @(posedge clk) begin
    int e_valid, e_pstate, e_reason, e_emerg;
    int e_stretch, e_throttle, e_issue, e_therm_req, e_budget_ready, e_tel_valid;
    int t_id, t_kind, t_emerg, t_reason, t_cmd, t_settled, t_ceil, t_temp, t_p100, t_budget;
    int t_drops, t_alloc, t_g_in, t_g_out;
    int e_link_w, e_link_e;
    longint t_ts;
    int rdata, slverr, known, mask;
    logic access;
    int min_ceiling;
    logic differs;
    longint rel;
    int slot;
    logic done;
    longint age;
    int brake_ratio;
    longint seq_cycle, seq_expected, seq_seen;
    int seq_check;
    int fifo_before;
    logic popped;

    cycle <= cycle + 1;
    since_reset  = rst_n ? since_reset + 1 : 0;
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (reset_cycles > 1) powered <= 1'b1;

    // A reset forgets the trims in force while the plants still run at a trimmed point
    if (reset_cycles == 1)
      for (int p = 2; p < 16; p++) if (alb_model_trim_force(p) != 0) trim_at_reset = 1'b1;
    if (rst_n && since_reset > 1 && fll_lock) trim_at_reset = 1'b0;
    access = psel && penable && pready;
    auth_model_inputs();

    // Bus rules and counts. A setup phase or a waiting access phase is followed by an access
    // phase of the same transfer.
    if (apb_held) invariant("APB bus held with no transfer to follow");
    if (penable && !psel) invariant("PENABLE high with PSEL low");
    if (rst_n && apb_open && !(psel && penable && {pwrite, paddr, pwdata, pstrb} == apb_request))
      invariant("APB access phase that does not continue its transfer");
    apb_open = rst_n && psel && !(penable && pready);
    apb_request = {pwrite, paddr, pwdata, pstrb};
    if (psel && !penable && access_prev && rst_n) apb_back_to_back++;
    if (psel && penable && !pready && since_reset > 2) apb_wait_cycles++;
    if (access && rst_n) begin
      apb_transfers++;
      if (!pwrite && paddr == ALB_VISIT_DATA && apb_wait_cycles > 0) visit_reads_waited++;
    end
    if (access || !rst_n) apb_wait_cycles = 0;
    access_prev = access && rst_n;

    // Completions around a boundary, counted before the model steps past this cycle
    rel = alb_model_cycle() - alb_model_last_boundary();
    if (edge_kind >= 0 && rst_n) begin
      slot = rel == 999 ? 0 : rel == 1000 ? 1 : rel == 1 ? 2 : -1;
      done = edge_kind == 0 ? budget_valid && budget_ready :
          psel && penable && pready && pwrite &&
          paddr == (edge_kind == 1 ? ALB_QOS_FLOOR : ALB_CTRL);
      if (done && slot >= 0) edge_hits[edge_kind][slot]++;
    end

    // Port rules in and right after reset
    if (!rst_n && reset_cycles > 1 && (therm_req || reg_req || fll_req || tel_valid || cmd_valid || pready || budget_ready))
      invariant("request, ready or valid output high during reset");
    if (since_reset == 1 && (pready || budget_ready))
      invariant("ready in the first cycle after reset");

    // Sequencer table adoption
    if (rst_n) begin
      differs = 1'b0;
      for (int p = 0; p < 16; p++)
      if (seq_vid[p] != alb_model_pst_vid(p) || seq_ratio[p] != alb_model_pst_ratio(p))
        differs = 1'b1;
      if (differs && !adopt_pending) begin
        adopt_pending   = 1'b1;
        adopt_idle_seen = 1'b0;
      end
      if (adopt_pending && !adopt_idle_seen && !reg_wait && !fll_wait && settled_pstate == cmd_pstate)
      begin
        adopt_idle_seen  = 1'b1;
        adopt_idle_cycle = cycle;
      end
      if (adopt_pending && adopt_idle_seen &&
          (reg_req || (fll_req && fll_ratio > fll_ratio_prev) || cycle > adopt_idle_cycle + 3000)) begin
        for (int p = 0; p < 16; p++) begin
          seq_vid[p]   = alb_model_pst_vid(p);
          seq_ratio[p] = alb_model_pst_ratio(p);
        end
        adopt_pending = 1'b0;
        adoptions++;
      end
    end

    // Compare the outputs of the cycle that is ending
    if (check_enable && powered) begin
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
      if (irq !== 1'(alb_model_irq())) mismatch("o_irq", alb_model_irq(), irq);
      if (pre_stretch !== 1'(alb_model_pre_stretch()))
        mismatch("o_pre_stretch", alb_model_pre_stretch(), pre_stretch);
      irq_checked += int'(irq);

      // Link outputs, taken at the ports so that every test checks them
      alb_model_get_link(e_link_w, e_link_e);
      if (u_dut.o_link_w !== link_msg_t'(e_link_w[19:0]))
        mismatch("o_link_w", e_link_w, u_dut.o_link_w);
      if (u_dut.o_link_e !== link_msg_t'(e_link_e[19:0]))
        mismatch("o_link_e", e_link_e, u_dut.o_link_e);
      if (e_valid != 0 && cmd_valid || since_reset == 2) begin
        commands_checked += int'(cmd_valid);
        cov_reason = int'(cmd_reason);
        cov_emerg  = int'(cmd_emerg);
        cov_command.sample();
        if (cmd_reason >= 4'd8) begin
          cov_limit = int'(cmd_reason) - 8;
          cov_limits.sample();
        end
        if (cmd_valid && cmd_reason == RSN_DROOP && !cmd_emerg) droop_loads++;
      end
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
        alb_model_get_tel_lease(t_alloc, t_g_in, t_g_out);
        if (tel_data.alloc !== 20'(t_alloc)) mismatch("tel.alloc", t_alloc, tel_data.alloc);
        if (tel_data.g_in !== GIN_W'(t_g_in)) mismatch("tel.g_in", t_g_in, tel_data.g_in);
        if (tel_data.g_out !== LINK_AMT_W'(t_g_out)) mismatch("tel.g_out", t_g_out, tel_data.g_out);
        if (tel_data.ts !== t_ts_prev) begin
          cov_kind = t_kind;
          cov_boundary.sample();
        end
        t_ts_prev = tel_data.ts;
      end

      // APB read data, error and event records
      alb_model_observe(int'(settled_pstate), int'(instance_id));
      if (access) begin
        known = alb_model_apb_masked(int'(paddr), int'(pwrite), int'(pwdata), int'(pstrb), rdata,
                                     slverr, mask);
        // The model answers a read before it takes the inputs of the read's cycle, so it cannot
        // see a restarting sync there, which ends an abandoned cap tick's ceiling in LIVE at once.
        if (paddr == ALB_LIVE && gsync) begin
          mask &= ~32'h00F0_0000;
          live_sync_unchecked++;
        end
        if (pslverr !== 1'(slverr))
          mismatch($sformatf("PSLVERR of %s 0x%03h", pwrite ? "write" : "read", paddr), slverr,
                   pslverr);
        if (!pwrite && known != 0 && paddr != ALB_EVT_LO && paddr != ALB_EVT_HI) begin
          reads_checked++;
          if ((prdata & mask) !== (32'(rdata) & mask))
            mismatch($sformatf("PRDATA of 0x%03h (mask 0x%08h)", paddr, mask), rdata & mask,
                     prdata & mask);
        end
        if (!pwrite && paddr == ALB_PATCH_STATUS) begin
          cov_patch_state  = int'(prdata[1:0]);
          cov_patch_result = prdata[5] ? 1 : (prdata[6] ? 2 : 0);
          cov_patch.sample();
        end
        if (!pwrite && paddr == ALB_EVT_LO) check_event_lo(prdata);
        if (!pwrite && paddr == ALB_EVT_HI) begin
          alb_model_evt_hi(int'(prdata));
          report_findings();
        end
      end

      // Invariants
      if (cmd_pstate > 4'(min_ceiling_prev) && since_reset > 1)
        invariant("command above a limit ceiling");
      if (int'(plant_ratio) > maxratio(int'(rail_vid)) && !trim_at_reset)
        invariant($sformatf(
                  "plant ratio %0d above maxratio(%0d) = %0d%s",
                  plant_ratio,
                  rail_vid,
                  maxratio(
                      int'(rail_vid)
                  ),
                  adopt_pending ? " (table adoption pending)" : ""
                  ));
      if (fll_req && fll_ratio > fll_ratio_prev && int'(fll_ratio) > seq_ratio[cmd_pstate])
        invariant($sformatf(
                  "ratio raised to %0d above the ratio of command P%0d", fll_ratio, cmd_pstate));
      if (reg_req && fll_req) invariant("regulator and FLL requests in one cycle");
      if (fll_req && fll_ratio > fll_ratio_prev && alb_model_settle_pending() != 0)
        invariant("frequency raise while a voltage settle is pending");
      if (reg_req && reg_vid < reg_vid_prev && fll_wait && !fll_lock)
        invariant("voltage lowered while a frequency lock is pending");
      if (reg_req && int'(reg_vid) < seq_vid[2] - alb_model_trim_latched() && !clk_gate && since_reset > 1)
        invariant("VID below every active P-state requested with the clock running");
      if (reg_req && int'(reg_vid) < seq_vid[1] && !retain && since_reset > 1)
        invariant("VID below P1 requested without retention");
      if (!clk_gate && retain && rst_n) invariant("retention asserted with the clock running");
      // Every wait is bounded by its timeout, so a stable command must be reached.
      if (cmd_pstate != settled_pstate && cmd_pstate == cmd_prev && rst_n) stuck_cycles++;
      else stuck_cycles = 0;
      if (stuck_cycles == 12000) invariant("sequencer did not reach the command in 12000 cycles");
      cmd_prev = cmd_pstate;
      if (!droop_quiet && since_reset > 4) begin
        if (raw_level(margin_history[1], 1'b0) >= 1 && !droop_stretch)
          invariant("stretch missing 2 cycles after a crossing");
        if (raw_level(margin_history[2], 1'b0) >= 2 && !droop_throttle)
          invariant("throttle missing 3 cycles after a crossing");
        // A code of cycle c is judged by the guard set when the flag is high in c+1.
        if (alb_model_vtrans() != 0 && raw_level(margin_history[1], 1'b1) >= 1) begin
          if (raw_level(margin_history[1], 1'b0) == 0) guard_only_hits++;
          if (!droop_stretch) invariant("stretch missing 2 cycles after a guard-set crossing");
        end
      end

      // Brake pin to FLL request
      if (pwr_brake && !brake_prev) brake_rise = cycle;
      if (!pwr_brake) brake_rise = -1;
      if (brake_rise >= 0) begin
        age = cycle - brake_rise;
        brake_ratio = seq_ratio[brake_pstate_cfg];
        if (age == 2) brake_ratio_at2 = int'(fll_ratio);
        if (age >= 3 && age <= 6 && brake_ratio_at2 > brake_ratio &&
            int'(fll_ratio) <= brake_ratio) begin
          brake_latency[age]++;
          brake_ratio_at2 = 0;
        end
        if (age == 4 && brake_ratio_at2 > brake_ratio && int'(fll_ratio) > brake_ratio)
          invariant(
              $sformatf(
              "FLL ratio %0d above brake ratio %0d 4 cycles after the pin", fll_ratio, brake_ratio
              ));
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

    // Sequencer steps seen on the ports
    if (rst_n && since_reset > 1) begin
      if (reg_req && reg_vid > reg_vid_prev) sample_step(0);
      if (reg_req && reg_vid < reg_vid_prev) sample_step(1);
      if (fll_req && fll_ratio > fll_ratio_prev) sample_step(2);
      if (fll_req && fll_ratio < fll_ratio_prev) sample_step(3);
      if (clk_gate && !gate_prev) sample_step(4);
      if (!clk_gate && gate_prev) sample_step(5);
      if (retain && !retain_prev) sample_step(6);
      if (!retain && retain_prev) sample_step(7);
    end
    gate_prev   = clk_gate;
    retain_prev = retain;
    if (alb_model_droop_level() != droop_prev) begin
      cov_droop_move = droop_prev * 4 + alb_model_droop_level();
      cov_droop.sample();
      droop_prev = alb_model_droop_level();
    end
    if (gsync && alb_model_aligned() != 0) begin
      cov_sync_offset = int'(alb_model_cycle() - alb_model_last_boundary());
      cov_resync.sample();
    end

    // Handshake bookkeeping for the invariants
    if (reg_req) begin
      reg_wait = 1'b1;
      reg_vid_prev = reg_vid;
    end else if (reg_ack && reg_ack_tag == reg_tag) reg_wait = 1'b0;
    if (!rst_n) reg_wait = 1'b0;
    if (fll_req) begin
      fll_wait = 1'b1;
      fll_ratio_prev = 32'(fll_ratio);
    end else if (fll_lock && fll_lock_tag == fll_tag) fll_wait = 1'b0;
    if (!rst_n) fll_wait = 1'b0;
    if (!fll_req) fll_ratio_prev = 32'(fll_ratio);
    if (adopt_pending && adopt_idle_seen && fll_lock && fll_lock_tag == fll_tag && !fll_req) begin
      for (int p = 0; p < 16; p++) begin
        seq_vid[p]   = alb_model_pst_vid(p);
        seq_ratio[p] = alb_model_pst_ratio(p);
      end
      adopt_pending = 1'b0;
      adoptions++;
    end
    margin_history[2] = margin_history[1];
    margin_history[1] = margin_history[0];
    for (int s = 0; s < N_MARGIN; s++) margin_history[0][s] = 6'($countones(margin_code[s]));
    brake_prev  = pwr_brake;

    visit_cycle_check();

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
    alb_model_set_fll(int'(fll_req), int'(fll_tag), int'(fll_lock), int'(fll_lock_tag));
    alb_model_set_seq_out(int'(fll_ratio), int'(clk_gate), int'(retain));
    alb_model_set_link(int'(u_dut.i_link_w), int'(u_dut.i_link_e));
    alb_model_set_hint(int'(issue_hint));
    log_level = alb_model_droop_level();
    log_busy = alb_model_seq_busy();
    fifo_before = alb_model_fifo_count();
    popped = rst_n && access && !pwrite && paddr == ALB_EVT_LO && fifo_before > 0;
    alb_model_step();
    // The pop's record leaves, so an unchanged count means the writer took the cycle too
    if (popped && alb_model_fifo_count() == fifo_before) pops_meeting_write++;
    while (alb_model_seq_mismatch(
        seq_cycle, seq_check, seq_expected, seq_seen
    ) != 0)
    if (check_enable && powered)
      mismatch($sformatf("%s in model cycle %0d", alb_model_seq_check_name(seq_check), seq_cycle),
               seq_expected, seq_seen);
    if (!rst_n) seq_table_reset();
    if (cycle > max_cycles) begin
      $display("[%s] FAILED CASE: watchdog at %s", test_name, context_text());
      $error("[%s] watchdog: %0d cycles", test_name, cycle);
      $finish;
    end
  end


  // Records are checked by the model's log checker, shared with the harness
  task automatic check_event_lo(input logic [31:0] lo);
    if (lo[23:16] != 8'h00) begin
      cov_event = int'(lo[23:16]);
      cov_events.sample();
      if (verbose)
        $display(
            "[%s] cycle %0d event 0x%02h data 0x%04h ts[7:0] %0d",
            test_name,
            cycle,
            lo[23:16],
            lo[15:0],
            lo[31:24]
        );
    end
    alb_model_evt_lo(int'(lo));
    report_findings();
  endtask

  task automatic report_findings();
    string what;
    longint expected, seen;
    while (alb_model_finding(what, expected, seen) != 0) mismatch(what, expected, seen);
  endtask

  // SEQUENCE HELPERS
  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // Reset with an APB read whose setup phase is the first cycle after reset
  task automatic reset_with_access(input int cycles, input logic [11:0] addr);
    longint start;
    apb_acquire();
    @(negedge clk);
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n  <= 1'b1;
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= addr;
    pstrb  <= 4'h0;
    start = cycle;
    @(negedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    require(cycle - start == 2, $sformatf(
            "first access after reset completed %0d cycles after setup, expected 2", cycle - start
            ));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 1'b0;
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

  // Until the model's offset from the latest boundary equals the given one
  task automatic wait_offset(input int offset);
    while (alb_model_cycle() - alb_model_last_boundary() != offset) @(negedge clk);
  endtask

  task automatic wait_model_cycle(input longint target);
    while (alb_model_cycle() < target) @(negedge clk);
  endtask

  // Until the sequencer holds the command with no handshake open
  task automatic wait_settled(input int limit);
    int stable = 0;
    for (int k = 0; k < limit && stable < 20; k++) begin
      @(negedge clk);
      if (settled_pstate == cmd_pstate && !reg_wait && !fll_wait) stable++;
      else stable = 0;
    end
    require(stable >= 20, $sformatf("command P%0d not reached in %0d cycles", cmd_pstate, limit));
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

  task automatic commit();
    apb_write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
  endtask

  // Writes and commits, then waits for the next period boundary to take it
  task automatic commit_and_wait(input int period_cycles);
    commit();
    wait_cycles(period_cycles + 40);
  endtask

  task automatic set_slow_regulator(input int slew);
    reg_slew = slew;
    apb_write(ALB_DVFS_CFG, 32'h0028_0000 | slew);
  endtask

  // Reads the log until it is empty and declares the model's FIFO count exact again
  task automatic drain_log();
    logic [31:0] data;
    int empty = 0;
    for (int k = 0; k < 400 && empty < 2; k++) begin
      apb_read(ALB_EVT_LO, data);
      empty = (data[23:16] == 8'h00) ? empty + 1 : 0;
    end
    if (alb_model_evt_pending() != 0)
      mismatch("records predicted but not in the log", alb_model_evt_pending(), 0);
  endtask

  task automatic read_hist_all();
    logic [31:0] data;
    for (int b = 0; b < 24; b++) begin
      apb_read(ALB_HIST_LO0 + 12'(8 * b), data);
      apb_read(ALB_HIST_LO0 + 12'(8 * b + 4), data);
    end
  endtask

  // Reads every mapped register except the popping EVT_LO
  task automatic read_all_regs();
    logic [31:0] data;
    for (int a = 0; a <= 'h50; a += 4) apb_read(12'(a), data);
    for (int a = 'h80; a <= 'hBC; a += 4) apb_read(12'(a), data);
    for (int a = 'hC0; a < 'hE0; a += 4) apb_read(12'(a), data);
    for (int a = 'h100; a < 'h258; a += 4) apb_read(12'(a), data);
    for (int a = 'h300; a <= 'h314; a += 4) apb_read(12'(a), data);
    apb_read(ALB_EVT_COUNT, data);
    apb_read(ALB_EVT_HI, data);
    read_hist_all();
    apb_read(12'h054, data);
    apb_read(12'h0E0, data);
    apb_read(12'h0E4, data);
    read_hint_all();
  endtask

  task automatic final_checks();
    logic [31:0] data;
    traffic = 1'b0;
    for (int k = 0; k < 3000 && alb_model_seq_busy() != 0; k++) @(negedge clk);
    wait_cycles(20);
    drain_log();
    wait_cycles(10);
    apb_read(ALB_STATUS, data);
    apb_read(ALB_IRQ_EN, data);
    apb_read(ALB_LIVE, data);
    apb_read(ALB_PATCH_STATUS, data);
    apb_read(ALB_TEL_DROPS, data);
    apb_read(ALB_EVT_COUNT, data);
    read_hist_all();
    read_hint_all();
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

  // Thermal answer presented in the current cycle
  task automatic force_therm(input temp_t temp);
    force_temp = temp;
    force_ack  = 1'b1;
    @(negedge clk);
    force_ack = 1'b0;
  endtask

  // Raise and lower through the VMAX limit, with the floor holding the decision high
  task automatic vmax_limit(input int vmax);
    apb_write(ALB_LIMIT_CFG, (32'(brake_pstate_cfg) << 8) | 32'h5000 | 32'(vmax));
    commit();
  endtask

  task automatic wait_command(input int pstate, input int limit);
    for (int k = 0; k < limit && cmd_pstate != 4'(pstate); k++) @(negedge clk);
    require(cmd_pstate == 4'(pstate), $sformatf("command P%0d not issued", pstate));
  endtask

  // TESTS
  task automatic test_e2e();
    start_common(period_steps);
    traffic = 1'b1;
    traffic_writes = 1'b1;
    traffic_visit = 1'b1;
    back_to_back_pct = 50;
    budget_pct = 1;
    tel_ready_pct = 80;
    for (int phase_index = 0; phase_index < 12; phase_index++) begin
      activity_max = $urandom_range(15);
      budget_value = 20'(1000 + $urandom_range(4000));
      plant_temp = 12'(600 + $urandom_range(900));
      work_pend = $urandom_range(1);
      phase = $sformatf("e2e phase %0d", phase_index);
      fork
        droop_burst(4);
        wait_cycles(8000);
      join
    end
  endtask

  task automatic test_b16();
    start_common(1);
    traffic = 1'b1;
    traffic_visit = 1'b1;
    back_to_back_pct = 50;
    budget_pct = 2;
    for (int k = 0; k < 2000; k += 50) begin
      activity_max = $urandom_range(15);
      budget_value = 20'(500 + $urandom_range(3000));
      phase = $sformatf("b16 period %0d", k);
      if (k % 200 == 0) apb_write(ALB_QOS_FLOOR, $urandom_range(3));
      if (k % 200 == 0) commit();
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
    start_common(1);
    tel_ready_pct = 100;
    for (int rep = 0; rep < 2; rep++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          longint target;
          phase = $sformatf("dr2 kind %0d offset %0d", kind, offset);
          wait_offset(100);
          if (kind == 1) commit();
          if (kind == 2) apb_write(ALB_QOS_FLOOR, 32'((rep * 3 + offset + 2) % 5));
          target = alb_model_last_boundary() + 1000 + offset;
          edge_kind = kind;
          if (kind == 0) begin
            wait_model_cycle(target);
            budget <= 20'(800 + 500 * (offset + 1) + 97 * rep);
            budget_valid <= 1'b1;
            @(negedge clk);
            budget_valid <= 1'b0;
          end else begin
            apb_write_in(kind == 1 ? ALB_QOS_FLOOR : ALB_CTRL,
                         kind == 1 ? 32'((offset + 2 + rep) % 4) : ALB_CTRL_COMMIT_REQ, target);
          end
          wait_cycles(4);
          edge_kind = -1;
          wait_cycles(1100);
        end
      end
    end
    for (int kind = 0; kind < 3; kind++) begin
      $display("[%s] %s completions in B-1 %0d, B %0d, B+1 %0d", test_name,
               kind == 0 ? "budget" : kind == 1 ? "shadow" : "commit", edge_hits[kind][0],
               edge_hits[kind][1], edge_hits[kind][2]);
      for (int slot = 0; slot < 3; slot++)
      require(edge_hits[kind][slot] > 0, $sformatf(
              "kind %0d never completed in B%s", kind, signed_text(slot - 1)));
    end
  endtask

  // Trip, brake and current limit first visible in every cycle from B+10 to B+17
  task automatic test_limit_sweep();
    int hits[3][8];
    start_common(1);
    tel_ready_pct = 100;
    apb_write(ALB_QOS_FLOOR, 12);
    apb_write(ALB_ILIM_CFG, 32'h0000_0006);  // no hold, so the alert alone sets the timing
    commit();
    wait_settled(20000);
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = 10; offset <= 17; offset++) begin
        int limit = kind == 0 ? LIM_TRIP : kind == 1 ? LIM_BRAKE : LIM_ILIM;
        phase = $sformatf(
            "dr3 %s first visible in B+%0d",
            kind == 0 ? "trip" : kind == 1 ? "brake" : "ilim",
            offset
        );
        therm_hold = 1'b1;
        wait_offset(500);
        wait_offset(offset - (kind == 1 ? 3 : 1));
        case (kind)
          0: force_therm(12'd1700);
          1: pwr_brake = 1'b1;
          default: reg_ilim = 1'b1;
        endcase
        while (alb_model_cycle() - alb_model_last_boundary() < offset) @(negedge clk);
        if (alb_model_limit_ceiling(limit) < 15) hits[kind][offset-10]++;
        wait_cycles(30);
        pwr_brake  = 1'b0;
        reg_ilim   = 1'b0;
        therm_hold = 1'b0;
        wait_cycles(900);
      end
    end
    for (int kind = 0; kind < 3; kind++) begin
      string line = "";
      for (int offset = 0; offset < 8; offset++) begin
        line = {line, $sformatf(" B+%0d:%0d", offset + 10, hits[kind][offset])};
        require(hits[kind][offset] > 0, $sformatf(
                "limit %0d never first visible in B+%0d", kind, offset + 10));
      end
      $display("[%s] %s%s", test_name, kind == 0 ? "trip " : kind == 1 ? "brake" : "ilim ", line);
    end

    // Droop level 3 held across a scheduled load, which then issues with reason DROOP
    phase = "dr3 droop level 3 held across B+16";
    droop_loads = 0;
    wait_offset(500);
    wait_offset(8);
    margin_level[1] = 10;
    wait_offset(24);
    margin_level[1] = 32;
    wait_cycles(900);
    require(droop_loads > 0, "no scheduled load bound by droop level 3");
  endtask

  // Temperature edges below the plant give bin 7, where the policy lowers to POLICY_MIN (P1)
  task automatic policy_to_p1();
    for (int j = 0; j < 7; j++) apb_write(12'h220 + 12'(4 * j), 32'(100 + 100 * j));
    commit();
  endtask

  // The cluster is held at P1 before every reset, because the FLL keeps its ratio across the
  // reset and the boot lowers the rail without a ratio request. +BUSY leaves it at P2 and above.
  task automatic test_reset_midtraffic();
    bit busy = $test$plusargs("BUSY");
    start_common(4);
    if (!busy) begin
      policy_to_p1();
      wait_command(1, 10000);
    end
    traffic = 1'b1;
    traffic_writes = 1'b1;
    traffic_visit = 1'b1;
    back_to_back_pct = 50;
    budget_pct = 5;
    for (int k = 0; k < 6; k++) begin
      phase = $sformatf("reset %0d", k);
      wait_cycles($urandom_range(3000, 9000));
      traffic = 1'b0;
      reset_with_access($urandom_range(1, 4), k % 2 ? ALB_STATUS : ALB_BUDGET_ACT);
      budget_valid <= 1'b1;
      budget <= 20'd2500;
      wait_cycles(2);
      budget_valid <= 1'b0;
      if (k == 0) read_all_regs();
      traffic = 1'b1;
      wait_cycles(30);
      pulse_sync();
      wait_boot();
      if (!busy) begin
        policy_to_p1();
        wait_command(1, 10000);
      end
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

  task automatic poll_patch_status(input int cycles);
    logic [31:0] data;
    for (int k = 0; k < cycles; k += 50) begin
      apb_read(ALB_PATCH_STATUS, data);
      wait_cycles(45);
    end
  endtask

  task automatic test_parity_fallback();
    logic [31:0] data;
    start_common(4);
    traffic = 1'b1;
    activity_max = 8;
    phase = "patch with parity faults";
    load_patch(1, 0, 1'b0);
    // Arm so that the check ends just before a boundary and the switch lands on one
    wait_offset(4000 - 265 - 10);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_ARM);
    poll_patch_status(1500);
    wait_cycles(10000);
    phase = "patch with a bad CRC";
    load_patch(0, 1, 1'b1);
    poll_patch_status(1500);
    wait_cycles(10000);
    phase = "revert";
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_REVERT);
    poll_patch_status(5000);
    wait_cycles(3000);
    phase = "cancelled check";
    load_patch(0, 0, 1'b1);
    apb_write(ALB_PATCH_CTRL, ALB_PATCH_CANCEL);
    poll_patch_status(600);
    phase = "good patch";
    load_patch(0, 0, 1'b1);
    poll_patch_status(5000);
    wait_cycles(3000);
  endtask

  // PARITY AND CRC_FAIL IN ONE CYCLE

  localparam int EVT_PARITY = 8'h30;
  localparam int EVT_CRC_FAIL = 8'h31;
  localparam logic [31:0] ALB_ST_PARITY_ERR = 32'h2;
  localparam logic [31:0] ALB_ST_CRC_ERR = 32'h4;

  longint arm_time = -1;  // i_gtime of the latest ARM access cycle

  always @(posedge clk)
    if (psel && penable && pready && pwrite && paddr == ALB_PATCH_CTRL && pwdata[0])
      arm_time = longint'(gtime);

  // Read whose access phase lands in the given model cycle; returns at once if it is too late.
  task automatic apb_read_in(input logic [11:0] addr, output logic [31:0] data,
                             input longint target);
    logic err;
    data = '0;
    apb_acquire();
    while (alb_model_cycle() < target - 2) @(negedge clk);
    if (alb_model_cycle() == target - 2) apb_cycle(1'b0, addr, '0, 4'h0, data, err);
    apb_busy = 1'b0;
  endtask

  // The active patch fails parity at every index of settled P2, so every period boundary B logs
  // PARITY in B+9. A check of a patch with a wrong CRC is armed so that its result falls due from
  // one cycle before to one cycle after that PARITY. CRC_FAIL due in B+9 is stamped B+10.
  task automatic test_parity_crc();
    int offsets[] = '{0, -1, 1, 0};
    start_common(1);
    tel_ready_pct = 100;
    activity_max = 0;
    phase = "patch with parity faults";
    load_patch(1, 0, 1'b1);
    wait_cycles(3000);
    phase = "patch with a bad CRC";
    load_patch(0, 1, 1'b0);
    foreach (offsets[k]) begin
      longint boundary, parity_due, crc_due;
      int parity_record, crc_record;
      logic [31:0] data;
      phase = $sformatf("CRC_FAIL due at PARITY%s", signed_text(offsets[k]));
      wait_offset(100);
      drain_log();
      apb_write(ALB_STATUS, ALB_ST_PARITY_ERR | ALB_ST_CRC_ERR);
      wait_offset(200);
      boundary = alb_model_last_boundary() + 1000;
      arm_time = -1;
      apb_write_in(ALB_PATCH_CTRL, ALB_PATCH_ARM, boundary + 9 - 264 + offsets[k]);
      require(arm_time >= 0, "ARM write missed its cycle");

      // STATUS in B+10 shows PARITY_ERR, and CRC_ERR only if CRC_FAIL came first
      apb_read_in(ALB_STATUS, data, boundary + 10);
      require(data[1] == 1'b1 && data[2] == (offsets[k] < 0), $sformatf(
              "STATUS reads 0x%08h in B+10", data));
      wait_cycles(300);
      pop_records();
      expect_no_drops();
      parity_due = arm_time + 264 - offsets[k];
      crc_due = arm_time + 264 + (offsets[k] == 0 ? 1 : 0);
      parity_record = find_record(EVT_PARITY, arm_time);
      crc_record = find_record(EVT_CRC_FAIL, arm_time);
      $display("[%s] offset %0d: ARM %0d, PARITY %0d, CRC_FAIL %0d", test_name, offsets[k],
               arm_time, parity_record >= 0 ? seq_record_time[parity_record] : -1,
               crc_record >= 0 ? seq_record_time[crc_record] : -1);
      require(parity_record >= 0 && seq_record_time[parity_record] == parity_due, $sformatf(
              "PARITY missing or not stamped %0d", parity_due));
      require(crc_record >= 0 && seq_record_time[crc_record] == crc_due, $sformatf(
              "CRC_FAIL missing or not stamped %0d", crc_due));
      if (offsets[k] >= 0) require(parity_record < crc_record, "CRC_FAIL popped before PARITY");
    end
  endtask

  // Utilization sums per cycle around the first two edges (1,000 and 2,000, hysteresis 100)
  task automatic test_quant_hyst();
    int sums[] = '{10, 13, 10, 7, 10, 23, 20, 17, 22, 13};
    logic [31:0] data;
    start_common(1);
    budget_pct = 0;
    tel_ready_pct = 100;
    traffic = 1'b1;
    foreach (margin_level[s]) margin_level[s] = 32;
    for (int k = 0; k < sums.size(); k++) begin
      event_sum = sums[k];
      // Temperature edge 800 with hysteresis 16: inside, then beyond
      plant_temp = 12'(800 + ((k % 2) ? 20 : 10) * ((k % 4) < 2 ? 1 : -1));
      phase = $sformatf("quant util sum %0d temp %0d", sums[k], plant_temp);
      budget <= 20'(2000 + ((k % 2) ? 250 : 150));
      budget_valid <= 1'b1;
      wait_cycles(1);
      budget_valid <= 1'b0;
      wait_cycles(16000);
      apb_read(ALB_UTIL, data);
      $display("[%s] %0d events a cycle: U10 %0d", test_name, sums[k], data);
    end
    event_sum = -1;
  endtask

  // All sources at once, every cycle, until the log is full and every queue drops
  task automatic test_evt_burst();
    logic [31:0] data;
    logic [31:0] popped[$];
    apb_ops_t pops;
    int overflow_records = 0;
    start_common(4);
    back_to_back_pct = 50;
    tel_ready_pct = 100;
    brake_pstate_cfg = 15;
    apb_write(ALB_QOS_FLOOR, 15);
    apb_write(ALB_LIMIT_CFG, 32'hFFFF);
    apb_write(ALB_ILIM_CFG, 32'h0000_000F);
    apb_write(ALB_PEAK_CFG, 32'h0F00_EA60);
    apb_write(ALB_DROOP_REL, 32'h0001_0002);
    apb_write(ALB_THERM_CFG, 32'h4028_0020);  // every restart is a period boundary, so no STALE
    commit();
    wait_command(15, 10000);
    wait_settled(20000);
    wait_cycles(500);
    phase = "drain before the burst";
    drain_log();
    apb_read(ALB_EVT_COUNT, data);
    require(data[7:0] == 0, "log not empty after draining");
    for (int round = 0; round < 2; round++) begin
      phase = $sformatf("burst %0d", round);
      for (int k = 0; k < 300; k++) begin
        gsync = 1'b1;
        margin_level[0] = (k % 4 == 0) ? 10 : 32;
        reg_ilim = (k % 2 == 0);
        pwr_brake = (k % 2 == 1);
        @(negedge clk);
      end
      gsync = 1'b0;
      margin_level[0] = 32;
      reg_ilim = 1'b0;
      pwr_brake = 1'b0;
      wait_cycles(20);
      phase = $sformatf("after burst %0d", round);
      apb_read(ALB_EVT_COUNT, data);
      require(data[7:0] == 8'd128, $sformatf("log holds %0d records after the burst", data[7:0]));
      require(data[31:16] != 0, "no drop counted after the burst");
      apb_read(ALB_STATUS, data);
      require((data & ALB_ST_EVT_OVF) != 0, "STATUS.EVT_OVF not set");
      // Pop a few while the streams are quiet, in bursts with and without idle cycles, then drain
      for (int k = 0; k < 200; k += pops.size()) begin
        pops = {};
        repeat ($urandom_range(1, 4)) pops.push_back(apb_op_t'{1'b0, ALB_EVT_LO, '0, 4'h0});
        apb_run(pops, popped);
        foreach (popped[n]) if (popped[n][23:16] == 8'(ALB_EVT_OVERFLOW)) overflow_records++;
        if ((k + pops.size()) / 40 != k / 40) apb_read(ALB_EVT_COUNT, data);
      end
      drain_log();
      apb_read(ALB_EVT_COUNT, data);
      apb_write(ALB_STATUS, ALB_ST_EVT_OVF);
    end
    $display("[%s] drops %0d, overflow records %0d", test_name, alb_model_evt_drops(),
             overflow_records);
    require(overflow_records >= 2, "no OVERFLOW record after each burst");
  endtask

  // Reads of a full log while every stream raises events, back to back and spaced, so that freed
  // slots meet the record fetch of the cycle after a pop and full pending queues
  task automatic test_evt_pop_full();
    logic [31:0] data;
    start_common(4);
    tel_ready_pct = 100;
    brake_pstate_cfg = 15;
    apb_write(ALB_QOS_FLOOR, 15);
    apb_write(ALB_LIMIT_CFG, 32'hFFFF);
    apb_write(ALB_ILIM_CFG, 32'h0000_000F);
    apb_write(ALB_PEAK_CFG, 32'h0F00_EA60);
    apb_write(ALB_DROOP_REL, 32'h0001_0002);
    apb_write(ALB_THERM_CFG, 32'h4028_0020);
    commit();
    wait_command(15, 10000);
    wait_settled(20000);
    wait_cycles(500);
    drain_log();
    apb_write(ALB_IRQ_EN, ALB_ST_EVT_OVF);
    // Round 3 has a single stream and pops from the start, so the log is not full and every
    // write after a pop meets the fetch
    for (int round = 0; round < 4; round++) begin
      phase = $sformatf("pops of a full log, round %0d", round);
      fork
        for (int k = 0; k < 700; k++) begin
          gsync = (k % (round % 3 + 1) == 0);
          margin_level[0] = (k % 4 == 0 && round < 3) ? 10 : 32;
          reg_ilim = (k % 2 == 0 && round < 3);
          @(negedge clk);
        end
        begin
          wait_cycles(round < 3 ? 160 : 2);
          for (int k = 0; k < (round < 3 ? 150 : 300); k++) begin
            apb_read(ALB_EVT_LO, data);
            if (round > 0 && round < 3) wait_cycles($urandom_range(0, 2 * round));
            if (k % 16 == 0) apb_read(ALB_EVT_COUNT, data);
          end
        end
      join
      gsync = 1'b0;
      margin_level[0] = 32;
      reg_ilim = 1'b0;
      wait_cycles(20);
      apb_read(ALB_EVT_COUNT, data);
      require(data[31:16] != 0, "no drop counted");
      drain_log();
      apb_write(ALB_STATUS, ALB_ST_EVT_OVF);
    end
  endtask

  task automatic test_stale();
    start_common(4);
    traffic = 1'b1;
    apb_write(ALB_QOS_FLOOR, 8);
    commit();
    wait_cycles(5000);
    phase = "sensor silent";
    therm_silent = 1'b1;
    wait_cycles(4 * 4000 + 2000);
    require(alb_model_limit_active() >> 7 != 0, "STALE not active after three silent periods");
    therm_silent = 1'b0;
    phase = "sensor back";
    wait_cycles(10000);
  endtask

  task automatic test_resync();
    start_common(4);
    traffic = 1'b1;
    traffic_visit = 1'b1;
    back_to_back_pct = 50;
    wait_cycles(5000);
    for (int k = 0; k < 12; k++) begin
      phase = $sformatf("resync %0d", k);
      case (k % 6)
        0: wait_offset(4000 - 1);
        1: wait_offset(k < 6 ? 333 : 2500);
        2: wait_offset(1 + $urandom_range(13));
        3: wait_offset(16);
        4: wait_offset(15);
        default: wait_offset(1000 - 1);
      endcase
      pulse_sync();
      wait_cycles(3000);
    end
  endtask

  // Every register after reset, against the model and against the reset column
  function automatic longint reset_value(int addr);
    case (addr)
      'h000: return 32'h414C4250;
      'h004: return 32'h00010500;
      'h008: return 32'(instance_id);
      'h00C, 'h010, 'h014, 'h01C, 'h02C, 'h030, 'h034, 'h038, 'h03C, 'h040: return 0;
      'h048, 'h04C, 'h050, 'h058: return 0;
      'h054: return 32'h0050_0050;
      'h05C: return 32'h00F;
      'h020, 'h024: return 4;
      'h028, 'h044: return 32'hFFFFF;
      'h080: return 32'h021;
      'h084: return 0;
      'h088: return 32'h81;
      'h08C: return 32'h66662000;
      'h090: return 32'h069005F0;
      'h094: return 32'h43280020;
      'h098: return 32'h0FA00006;
      'h09C: return 32'h0A00EA60;
      'h0A0: return 32'h52FF;
      'h0A4: return 32'h00280004;
      'h0A8: return 32'h07D0;
      'h0AC: return 32'h13963;
      'h0B0: return 32'h00400002;
      'h0B4, 'h0B8, 'h0BC: return 0;
      'h0E0: return 32'h0007_8880;
      'h0E4: return 32'h50;
      'h060, 'h064, 'h068, 'h06C, 'h070, 'h074: return 0;
      'h0E8: return 32'h32642FF0;
      'h0EC: return 32'h640A0022;
      'h0F0: return 32'h1A1A1A1A;
      'h300, 'h308, 'h310, 'h314, 'h408: return 0;
      'h304: return 32'h8;
      default: begin
        if (addr >= 'h0C0 && addr < 'h0D0) return 32'h000C1014;
        if (addr >= 'h0D0 && addr < 'h0E0) return 32'h000E1216;
        if (addr >= 'h180 && addr < 'h1C0) return 32'h04000400;
        if (addr >= 'h1C0 && addr < 'h200)
          return (32'd300 << 16) | (1000 + 300 * ((addr - 'h1C0) / 4));
        if (addr >= 'h200 && addr < 'h21C) return 1000 * ((addr - 'h200) / 4 + 1);
        if (addr == 'h21C) return 100;
        if (addr >= 'h220 && addr < 'h23C) return 640 + 160 * ((addr - 'h220) / 4);
        if (addr == 'h23C) return 16;
        if (addr == 'h240) return 32'h1FF830;  // -2000 in 21 bits
        if (addr == 'h244) return 0;
        if (addr == 'h248) return 2000;
        if (addr == 'h24C) return 200;
        if (addr == 'h250) return 32'hA306C2E5;
        if (addr == 'h254) return 32'hC2E58302;
        if (addr >= 'h100 && addr < 'h180) return pst_reset(addr);
        if (addr >= 'h600 && addr < 'h658) return 0;
        if (addr >= 'h288 && addr < 'h2C0) return trim_rsq[(addr-'h280)/4];
        if (addr >= 'h2C8 && addr < 'h300) return trim_lr[(addr-'h2C0)/4];
        if (addr >= 'h680 && addr < 'h6A0) return 0;
        if (addr >= 'h780 && addr < 'h7C0) return 0;
        return -1;
      end
    endcase
  endfunction

  function automatic logic [31:0] pst_reset(int addr);
    int vid[16] = '{80, 100, 110, 115, 120, 125, 130, 135, 140, 145, 150, 155, 160, 165, 170, 180};
    int v2[16] = '{
        6473,
        10114,
        12237,
        13375,
        14564,
        15802,
        17092,
        18432,
        19823,
        21264,
        22756,
        24298,
        25891,
        27534,
        29228,
        32768
    };
    int vleak[16] = '{
        2877,
        5619,
        7478,
        8545,
        9709,
        10974,
        12344,
        13824,
        15418,
        17129,
        18963,
        20923,
        23014,
        25240,
        27604,
        32768
    };
    int n = (addr - 'h100) / 8;
    if (addr % 8 == 0) return 32'(vid[n]) | (32'(50 + 50 * n) << 16);
    return 32'(v2[n]) | (32'(vleak[n]) << 16);
  endfunction

  task automatic check_reset_values();
    logic [31:0] data;
    int checked = 0;
    for (int a = 0; a < 'h320; a += 4) begin
      longint expected = reset_value(a);
      if (expected < 0) continue;
      apb_read(12'(a), data);
      checked++;
      if (data !== 32'(expected)) mismatch($sformatf("reset value of 0x%03h", a), expected, data);
    end
    for (int a = 'h680; a < 'h6A0; a += 4) begin
      apb_read(12'(a), data);
      checked++;
      if (data !== 32'(reset_value(a))) mismatch($sformatf("reset value of 0x%03h", a), 0, data);
    end
    for (int a = 'h600; a < 'h658; a += 4) begin
      apb_read(12'(a), data);
      checked++;
      if (data !== 32'(reset_value(a))) mismatch($sformatf("reset value of 0x%03h", a), 0, data);
    end
    for (int a = 'h780; a < 'h7C0; a += 4) begin
      apb_read(12'(a), data);
      checked++;
      if (data !== 32'(reset_value(a))) mismatch($sformatf("reset value of 0x%03h", a), 0, data);
    end
    $display("[%s] %0d reset values checked against the register table", test_name, checked);
  endtask

  task automatic test_reg_reset();
    logic [31:0] data;
    logic        err;
    for (int s = 0; s < N_MARGIN; s++) margin_level[s] = 32;
    check_enable = 1'b1;
    phase = "first reset";
    reset_with_access(5, ALB_ID);
    check_reset_values();
    read_all_regs();
    phase = "writes everywhere";
    for (int a = 0; a < 'h660; a += 4) begin
      if (a == 'h00C || a == 'h300 || a == 'h30C || a == 'h404) continue;
      apb_xfer(1'b1, 12'(a), $urandom(), 4'($urandom_range(1, 15)), data, err);
    end
    apb_write(ALB_PERIOD, 0);
    apb_write(ALB_PERIOD, 65);
    apb_write(ALB_PERIOD, 7);
    apb_xfer(1'b1, ALB_PATCH_DATA, 32'h1234, 4'h3, data, err);
    apb_write(ALB_IRQ_EN, 32'hFFFF_FFFF);
    read_all_regs();
    phase = "reset in the middle of traffic";
    pulse_sync();
    wait_cycles(3000);
    reset_with_access(3, ALB_PERIOD);
    check_reset_values();
    read_all_regs();
    wait_cycles(20);
    pulse_sync();
    wait_boot();
    read_all_regs();
  endtask

  // THERM_LOST set by a replacing request, met by a W1C one cycle before, in and after it
  task automatic test_status_irq();
    logic [31:0] data;
    int expected_bit[3] = '{1, 1, 0};
    start_common(4);
    apb_write(ALB_IRQ_EN, 32'h00FF_1FEF);
    traffic = 1'b1;
    traffic_writes = 1'b1;
    fork
      droop_burst(6);
    join_none
    wait_cycles(3000);
    traffic = 1'b0;
    traffic_writes = 1'b0;
    wait_cycles(50);
    therm_hold = 1'b1;
    for (int rep = 0; rep < 2; rep++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        longint request;
        phase   = $sformatf("W1C of THERM_LOST at set%s", signed_text(offset));
        request = alb_model_s0() + 400 * ((alb_model_cycle() - alb_model_s0()) / 400 + 2) + 1;
        apb_write_in(ALB_STATUS, ALB_ST_THERM_LOST, request + 1 + offset);
        apb_read(ALB_STATUS, data);
        require(32'(data[9]) == 32'(expected_bit[offset+1]), $sformatf(
                "THERM_LOST reads %0d after a W1C at set%s", data[9], signed_text(offset)));
        wait_cycles(100);
      end
    end
    therm_hold = 1'b0;
    apb_write(ALB_IRQ_EN, 32'h0000_0200);
    wait_cycles(1000);
    apb_write(ALB_STATUS, 32'hFFFF_FFFF);
    apb_read(ALB_STATUS, data);
    apb_write(ALB_IRQ_EN, 32'h0);
    require(irq_checked > 0, "o_irq never high");
  endtask

  task automatic read_group_sums(output longint sums[3]);
    logic [31:0] low, high;
    sums = '{0, 0, 0};
    for (int b = 0; b < 24; b++) begin
      apb_read(ALB_HIST_LO0 + 12'(8 * b), low);
      apb_read(ALB_HIST_LO0 + 12'(8 * b + 4), high);
      sums[b<16?0 : b<20?1 : 2] += {high[15:0], low};
    end
  endtask

  task automatic test_hist();
    logic   [31:0] data;
    longint        sums [3];
    longint        again[3];
    start_common(4);
    tel_ready_pct = 100;
    for (int round = 0; round < 4; round++) begin
      phase = $sformatf("hist round %0d", round);
      activity_max = 4 * round;
      plant_temp = 12'(700 + 250 * round);
      fork
        droop_burst(8);
        wait_cycles(9000);
      join
      // Frozen: each group counts the same cycles, and nothing moves
      apb_write(ALB_CTRL, ALB_CTRL_HIST_FREEZE);
      read_group_sums(sums);
      read_group_sums(again);
      require(sums[0] == sums[1] && sums[1] == sums[2], $sformatf(
              "frozen group sums differ: %0d %0d %0d", sums[0], sums[1], sums[2]));
      require(sums[0] == again[0], "frozen counts moved");
      if (round % 2 == 1) apb_write(ALB_CTRL, ALB_CTRL_HIST_FREEZE | ALB_CTRL_HIST_CLEAR);
      apb_write(ALB_CTRL, 32'h0);
      if (round % 2 == 0) apb_write(ALB_CTRL, ALB_CTRL_HIST_CLEAR);
      read_hist_all();
    end
    traffic = 1'b1;
    traffic_writes = 1'b1;
    wait_cycles(20000);
  endtask

  task automatic test_tel_drop();
    logic [31:0] data;
    start_common(1);
    traffic = 1'b1;
    phase = "telemetry never taken";
    tel_ready_pct = 0;
    wait_cycles(262 * 1000);
    apb_read(ALB_TEL_DROPS, data);
    require(data == 255, $sformatf("TEL_DROPS reads %0d after 260 drops, expected 255", data));
    phase = "telemetry taken half the time";
    tel_ready_pct = 50;
    wait_cycles(20 * 1000);
    tel_ready_pct = 100;
    wait_cycles(5000);
  endtask

  // Trip visible from 3 cycles before to 3 after the settle acknowledge of a raise
  task automatic test_trip_sweep();
    start_common(1);
    tel_ready_pct = 100;
    apb_write(ALB_QOS_FLOOR, 12);
    vmax_limit(115);
    wait_settled(20000);
    for (int delta = -3; delta <= 3; delta++) begin
      longint acknowledge, ack_seen = -1, trip_seen = -1;
      phase = $sformatf("dr4 trip at ack%s", signed_text(delta));
      therm_hold = 1'b1;
      reg_hold_ack = 1'b1;
      vmax_limit(255);
      while (!reg_held) @(negedge clk);
      acknowledge = alb_model_cycle() + 6;
      while (alb_model_cycle() < acknowledge + 5) begin
        if (reg_ack && ack_seen < 0) ack_seen = alb_model_cycle();
        if (alb_model_limit_ceiling(LIM_TRIP) < 15 && trip_seen < 0) trip_seen = alb_model_cycle();
        reg_release = alb_model_cycle() == acknowledge - 1;
        if (alb_model_cycle() == acknowledge + delta - 1) begin
          force_temp = 12'd1700;
          force_ack  = 1'b1;
        end else begin
          force_ack = 1'b0;
        end
        @(negedge clk);
      end
      reg_release  = 1'b0;
      force_ack    = 1'b0;
      reg_hold_ack = 1'b0;
      $display("[%s] settle acknowledge in cycle %0d, trip visible in cycle %0d", test_name,
               ack_seen, trip_seen);
      require(ack_seen >= 0 && trip_seen - ack_seen == delta, $sformatf(
              "trip visible %0d cycles from the settle acknowledge, wanted %0d",
              trip_seen - ack_seen,
              delta
              ));
      wait_cycles(300);
      therm_hold = 1'b0;
      wait_settled(20000);
      vmax_limit(115);
      wait_cycles(1200);
      wait_settled(20000);
    end
  endtask

  // Current limit and droop level 3 at every phase of a raise with a slow regulator
  task automatic test_emerg_raise();
    longint start;
    int duration;
    start_common(1);
    tel_ready_pct = 100;
    set_slow_regulator(16);
    apb_write(ALB_ILIM_CFG, 32'h0032_0008);
    apb_write(ALB_QOS_FLOOR, 12);
    vmax_limit(115);
    wait_settled(20000);
    phase = "dr5 calibration raise";
    vmax_limit(255);
    wait_command(12, 3000);
    start = cycle;
    wait_settled(20000);
    duration = int'(cycle - start);
    $display("[%s] raise P3 to P12 takes %0d cycles", test_name, duration);
    for (int kind = 0; kind < 2; kind++) begin
      for (int k = 0; k <= 16; k++) begin
        int delay = k * duration / 16 + $urandom_range(3);
        vmax_limit(115);
        wait_cycles(1100);
        wait_settled(20000);
        phase = $sformatf("dr5 %s %0d cycles into the raise", kind == 0 ? "ilim" : "droop", delay);
        vmax_limit(255);
        wait_command(12, 3000);
        wait_cycles(delay);
        if (kind == 0) reg_ilim = 1'b1;
        else margin_level[1] = 10;
        wait_cycles(6);
        reg_ilim = 1'b0;
        margin_level[1] = 32;
        wait_settled(30000);
      end
    end
  endtask

  task automatic write_entry(input int p, input int vid, input int ratio);
    apb_write(ALB_PST_A0 + 12'(8 * p), 32'(vid) | (32'(ratio) << 16));
  endtask

  // Table commits while idle, during a raise and during a lowering
  task automatic test_table_commit();
    logic [31:0] data;
    start_common(1);
    tel_ready_pct = 100;
    traffic = 1'b1;
    set_slow_regulator(30);
    apb_write(ALB_QOS_FLOOR, 8);
    commit();
    wait_cycles(1200);
    wait_settled(20000);
    phase = "dr7 idle, settled entry up";
    write_entry(8, 145, 450);
    commit_and_wait(1000);
    wait_settled(20000);
    phase = "dr7 idle, settled entry down";
    write_entry(8, 140, 450);
    write_entry(7, 130, 400);
    commit_and_wait(1000);
    wait_settled(20000);
    phase = "dr7 idle, settled ratio down";
    write_entry(8, 140, 420);
    commit_and_wait(1000);
    wait_settled(20000);
    phase = "dr7 during a raise";
    apb_write(ALB_QOS_FLOOR, 12);
    vmax_limit(115);
    wait_cycles(1200);
    wait_settled(20000);
    vmax_limit(255);
    wait_command(12, 3000);
    write_entry(12, 165, 650);
    commit();
    wait_cycles(2000);
    wait_settled(20000);
    phase = "dr7 during a lowering";
    write_entry(3, 112, 200);
    write_entry(12, 160, 650);
    vmax_limit(115);
    wait_cycles(1200);
    wait_settled(20000);
    phase = "dr7 restore";
    write_entry(3, 115, 200);
    write_entry(7, 135, 400);
    write_entry(8, 140, 450);
    vmax_limit(255);
    wait_cycles(1200);
    wait_settled(20000);
    traffic = 1'b0;
    $display("[%s] table adoptions seen %0d", test_name, adoptions);
    require(adoptions >= 5, "fewer table adoptions than commits");
  endtask

  // Brake pin at every phase of raises, lowerings and entries to P1 and P0
  task automatic test_brake();
    int targets  [6] = '{115, 255, 100, 255, 80, 255};
    int durations[6];
    start_common(1);
    tel_ready_pct = 100;
    apb_write(ALB_QOS_FLOOR, 12);
    vmax_limit(255);
    wait_cycles(1200);
    wait_settled(20000);
    for (int t = 0; t < 6; t++) begin
      longint start;
      vmax_limit(targets[t]);
      start = cycle;
      while (cmd_pstate == settled_pstate && cycle < start + 1200) @(negedge clk);
      start = cycle;
      wait_settled(20000);
      durations[t] = int'(cycle - start);
    end
    for (int t = 0; t < 6; t++) begin
      vmax_limit(targets[(t+5)%6]);
      wait_cycles(1200);
      wait_settled(20000);
      for (int k = 0; k <= 12; k++) begin
        int delay = k < 4 ? k : (k - 3) * durations[t] / 9 + $urandom_range(2);
        longint start;
        phase =
            $sformatf("dr10 brake %0d cycles into transition %0d (VMAX %0d)", delay, t, targets[t]);
        vmax_limit(targets[t]);
        start = cycle;
        while (cmd_pstate == settled_pstate && cycle < start + 1200) @(negedge clk);
        wait_cycles(delay);
        pwr_brake = 1'b1;
        wait_cycles(40);
        pwr_brake = 1'b0;
        wait_settled(20000);
        vmax_limit(targets[(t+5)%6]);
        wait_cycles(1200);
        wait_settled(20000);
      end
    end
    $display("[%s] brake pin to FLL request: 3 cycles %0d, 4 cycles %0d, 5 cycles %0d", test_name,
             brake_latency[3], brake_latency[4], brake_latency[5]);
    require(brake_latency[3] + brake_latency[4] > 10, "too few brake requests measured");
    require(brake_latency[4] == 0,
            "brake request 4 cycles after the pin, where the fast path gives 3");
  endtask

  task automatic raise_from_p3(input int slew);
    apb_write(ALB_QOS_FLOOR, 12);
    vmax_limit(115);
    wait_cycles(1200);
    wait_settled(20000);
    vmax_limit(255);
    wait_command(12, 3000);
  endtask

  task automatic test_droop_hold();
    start_common(1);
    tel_ready_pct = 100;
    // Light traffic keeps utilization in bin 1, so the proposal rests at P2 under the floor
    activity_max  = 1;
    set_slow_regulator(16);
    apb_write(ALB_ILIM_CFG, 32'h0032_0008);
    // Droop level 1 holds a raise at its frequency step, then a lower decision redirects it
    for (int rep = 0; rep < 2; rep++) begin
      phase = $sformatf("dr13 droop hold %0d", rep);
      raise_from_p3(16);
      while (!reg_req) @(negedge clk);
      wait_cycles(20);
      margin_level[2] = 19;
      wait_cycles(600);
      require(settled_pstate != 4'd12, "raise completed while droop level 1 was held");
      apb_write(ALB_QOS_FLOOR, 3);
      commit();
      wait_command(3, 3000);
      wait_settled(6000);
      require(alb_model_droop_level() == 1, "droop level left 1 during the hold");
      margin_level[2] = 32;
      wait_cycles(200);
    end
    // Trip into P1 and brake into P0 during a raise
    apb_write(ALB_THERM_CFG, 32'h4318_0020);
    apb_write(ALB_LIMIT_CFG, 32'h50FF);
    brake_pstate_cfg = 0;
    commit();
    for (int rep = 0; rep < 4; rep++) begin
      phase = $sformatf("dr13 %s during a raise %0d", rep % 2 ? "brake" : "trip", rep);
      raise_from_p3(16);
      wait_cycles(100 + 150 * (rep / 2));
      if (rep % 2 == 0) begin
        therm_hold = 1'b1;
        wait_cycles(400);
        force_therm(12'd1700);
        wait_cycles(1);
        wait_settled(20000);
        require(settled_pstate == 4'd1 && clk_gate && !retain, "trip did not end gated in P1");
        therm_hold = 1'b0;
      end else begin
        pwr_brake = 1'b1;
        wait_cycles(3);
        wait_settled(20000);
        require(settled_pstate == 4'd0 && clk_gate && retain, "brake did not end retained in P0");
        pwr_brake = 1'b0;
      end
      wait_cycles(1500);
      wait_settled(20000);
    end
    // Late acknowledge of a superseded VID request
    apb_write(ALB_THERM_CFG, 32'h4328_0020);
    apb_write(ALB_LIMIT_CFG, 32'h52FF);
    brake_pstate_cfg = 2;
    commit();
    reg_late_ack = 3;
    for (int rep = 0; rep < 3; rep++) begin
      phase = $sformatf("dr13 late acknowledge %0d", rep);
      raise_from_p3(16);
      while (rail_vid < 8'(120 + 3 * rep)) @(negedge clk);
      reg_ilim = 1'b1;
      wait_cycles(20);
      reg_ilim = 1'b0;
      wait_settled(20000);
    end
    reg_late_ack = 0;
  endtask

  // Guard-only dips around the VID request and the settle acknowledge of a raise
  task automatic lower_to_p3();
    reg_hold_ack = 1'b0;
    apb_write(ALB_QOS_FLOOR, 12);
    vmax_limit(115);
    wait_cycles(1200);
    wait_settled(20000);
  endtask

  task automatic raise_held(output longint command_seen);
    reg_hold_ack = 1'b1;
    vmax_limit(255);
    while (!(cmd_valid && cmd_pstate == 4'd12)) @(posedge clk);
    @(negedge clk);
    command_seen = alb_model_cycle();
  endtask

  task automatic release_ack(input int delta, input int level);
    longint acknowledge;
    while (!reg_held) @(negedge clk);
    acknowledge = alb_model_cycle() + 6;
    while (alb_model_cycle() < acknowledge + 6) begin
      reg_release = alb_model_cycle() == acknowledge - 1;
      margin_level[3] = alb_model_cycle() == acknowledge + delta ? level : 32;
      @(negedge clk);
    end
    reg_release = 1'b0;
    margin_level[3] = 32;
  endtask

  task automatic test_droop_vraise();
    longint request_delay, command_seen;
    start_common(1);
    tel_ready_pct = 100;
    set_slow_regulator(14);
    apb_write(ALB_DROOP_REL, 32'h0001_0002);
    commit();
    phase = "droop guard calibration";
    lower_to_p3();
    raise_held(command_seen);
    while (!reg_req) @(negedge clk);
    request_delay = alb_model_cycle() - command_seen;
    $display("[%s] VID request %0d cycles after the command", test_name, request_delay);
    release_ack(100, 32);
    wait_settled(20000);
    for (int delta = -3; delta <= 3; delta++) begin
      phase = $sformatf("droop guard dips at request%s and ack%s", signed_text(delta),
                        signed_text(delta));
      lower_to_p3();
      raise_held(command_seen);
      while (alb_model_cycle() < command_seen + request_delay + delta) @(negedge clk);
      margin_level[3] = 21;
      @(negedge clk);
      margin_level[3] = 32;
      wait_cycles(150);
      margin_level[3] = 17;
      @(negedge clk);
      margin_level[3] = 32;
      release_ack(delta, delta % 2 ? 17 : 21);
      wait_settled(20000);
    end
    reg_hold_ack = 1'b0;
    $display("[%s] crossings of the guard set only: %0d", test_name, guard_only_hits);
    require(guard_only_hits >= 5, "guard-only crossings not hit");
  endtask

  // Cap binding under a low budget, then a QoS floor above the cap
  task automatic test_cap_floor();
    start_common(1);
    tel_ready_pct = 100;
    traffic = 1'b1;
    activity_max = 15;
    apb_write(ALB_CAP_GAIN, 32'h0400_0800);
    commit();
    for (int step = 0; step < 3; step++) begin
      phase = $sformatf("cap budget step %0d", step);
      budget <= step == 1 ? 20'd6000 : 20'd1500;
      budget_valid <= 1'b1;
      @(negedge clk);
      budget_valid <= 1'b0;
      wait_cycles(30000);
    end
    phase = "floor above the cap";
    apb_write(ALB_QOS_FLOOR, 9);
    commit();
    wait_cycles(15000);
    apb_write(ALB_QOS_FLOOR, 0);
    apb_write(ALB_CAP_CFG, 32'h80);
    commit();
    wait_cycles(8000);
    apb_write(ALB_CAP_CFG, 32'h81);
    commit();
    wait_cycles(8000);
  endtask

  // Throttle and peak limits, a refused commit and FLL lock timeouts
  task automatic test_limits_rare();
    logic [31:0] data;
    start_common(1);
    tel_ready_pct = 100;
    apb_write(ALB_QOS_FLOOR, 12);
    commit();
    wait_cycles(1200);
    wait_settled(20000);
    phase = "throttle temperature";
    plant_temp = 12'd1600;
    wait_cycles(4000);
    plant_temp = 12'd800;
    wait_cycles(2000);
    wait_settled(20000);
    phase = "peak power";
    activity_max = 15;
    apb_write(ALB_PEAK_CFG, 32'h0A00_07D0);
    commit();
    wait_cycles(4000);
    apb_write(ALB_PEAK_CFG, 32'h0A00_EA60);
    commit();
    activity_max = 4;
    wait_cycles(2000);
    wait_settled(20000);
    phase = "refused commit";
    apb_write(ALB_PST_A0 + 12'(8 * 5), 32'd200 | (32'd300 << 16));
    commit();
    wait_cycles(1200);
    apb_read(ALB_STATUS, data);
    require(data[0], "STATUS.CFG_ERR not set by an unordered table");
    apb_write(ALB_PST_A0 + 12'(8 * 5), 32'd125 | (32'd300 << 16));
    commit();
    wait_cycles(1200);
    phase = "FLL lock timeouts";
    apb_write(ALB_DVFS_LOCK, 300);
    commit();
    wait_cycles(1200);
    fll_mute = 1'b1;
    vmax_limit(115);
    wait_cycles(2000);
    apb_read(ALB_STATUS, data);
    require(data[3], "STATUS.LOCK_TMO not set by a silent FLL");
    fll_mute = 1'b0;
    wait_settled(20000);
    vmax_limit(255);
    wait_cycles(1200);
    wait_settled(20000);
    drain_log();
  endtask

  // Estimator configuration committed by a restarting sync around the end of a window
  task automatic test_est_commit();
    logic [31:0] data;
    start_common(4);
    tel_ready_pct = 100;
    activity_max  = 12;
    wait_cycles(3000);
    for (int rep = 0; rep < 9; rep++) begin
      int     offset = 398 + rep % 3;
      longint target;
      phase = $sformatf("estimator commit visible at window end%s", signed_text(offset - 399));
      for (int j = 0; j < 16; j++)
      apb_write(12'h180 + 12'(4 * j), rep % 2 ? 32'h0800_0200 : 32'h0400_0400);
      apb_write(ALB_EST_K, rep % 2 ? 32'h2A52 : 32'h3A73);
      apb_write(ALB_EST_EWMA0, rep % 2 ? 32'h8000_FFFF : 32'hA306_C2E5);
      apb_write(ALB_EST_EWMA1, rep % 2 ? 32'h1234_4000 : 32'hC2E5_8302);
      commit();
      target = alb_model_s0() + 400 * ((alb_model_cycle() - alb_model_s0()) / 400 + 2) + offset;
      wait_model_cycle(target);
      gsync = 1'b1;
      @(negedge clk);
      gsync = 1'b0;
      wait_cycles(480);
      apb_read(ALB_POWER_1US, data);
      apb_read(ALB_POWER_10US, data);
      apb_read(ALB_POWER_100US, data);
      apb_read(ALB_POWER_1MS, data);
      apb_read(ALB_UTIL, data);
      wait_cycles(1500);
    end
  endtask

  // P1 with no activity and work pending: at least P2 at the next period boundary
  task automatic test_work_pend();
    start_common(1);
    tel_ready_pct = 100;
    activity_max  = 0;
    apb_write(ALB_CAP_CFG, 32'h40);
    policy_to_p1();
    budget <= 20'd0;
    budget_valid <= 1'b1;
    wait_cycles(1);
    budget_valid <= 1'b0;
    wait_command(1, 20000);
    wait_settled(20000);
    for (int rep = 0; rep < 4; rep++) begin
      phase = $sformatf("work pending %0d", rep);
      wait_offset(200 + 150 * rep);
      work_pend = 1'b1;
      wait_offset(16);
      @(negedge clk);
      require(cmd_pstate == 4'd2 && cmd_reason == 4'(0), $sformatf(
              "work pending in P1 gave P%0d reason %0d at B+16", cmd_pstate, cmd_reason));
      wait_settled(20000);
      work_pend = 1'b0;
      wait_command(1, 3000);
      wait_settled(20000);
    end
    phase = "work pending under a current limit at P1";
    apb_write(ALB_ILIM_CFG, 32'h0010_0001);
    commit();
    wait_cycles(1100);
    reg_ilim  = 1'b1;
    work_pend = 1'b1;
    wait_cycles(2100);
    require(cmd_pstate == 4'd1 && cmd_reason == 4'd11, "work pending lifted the command over ILIM");
    reg_ilim = 1'b0;
    wait_cycles(2000);
    phase = "work pending under the cap";
    work_pend = 1'b0;
    apb_write(ALB_CAP_CFG, 32'h81);
    commit();
    wait_cycles(6000);
    work_pend = 1'b1;
    wait_cycles(9000);
    work_pend = 1'b0;
  endtask

  `include "tb_saturation.svh"
  `include "tb_seq_events.svh"

  initial begin
    foreach (margin_level[s]) margin_level[s] = 32;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "e2e";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("PERIOD=%d", period_steps));
    verbose = $test$plusargs("VERBOSE");
    if ($test$plusargs("EPOCH")) gtime = 64'h0000_00FF_FFFF_F000;
    alb_model_predict_seq(1);
    alb_model_reset();
    seq_table_reset();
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
      "parity_crc": test_parity_crc();
      "quant_hyst": test_quant_hyst();
      "evt_burst": test_evt_burst();
      "evt_pop_full": test_evt_pop_full();
      "stale_sensor": test_stale();
      "resync": test_resync();
      "reg_reset": test_reg_reset();
      "status_irq": test_status_irq();
      "hist": test_hist();
      "tel_drop": test_tel_drop();
      "dr4_trip_sweep": test_trip_sweep();
      "dr5_emerg_raise": test_emerg_raise();
      "dr7_table_commit": test_table_commit();
      "dr10_brake": begin
        max_cycles = 900000;
        test_brake();
      end
      "dr13_droop_hold": test_droop_hold();
      "droop_vraise": test_droop_vraise();
      "work_pend": test_work_pend();
      "cap_floor": test_cap_floor();
      "est_commit": test_est_commit();
      "ewma_tau": test_ewma_tau(1'b0);
      "ewma_tau_1ms": test_ewma_tau(1'b1);
      "limits_rare": test_limits_rare();
      "sat_hist": test_sat_hist();
      "sat_evt_drops": test_sat_evt_drops();
      "sat_tel_drops": test_sat_tel_drops();
      "lock_tmo_redirect": test_lock_tmo_redirect();
      "lock_at_timeout": test_lock_at_timeout();
      "redirect_at_done": test_redirect_at_done();
      "adopt_at_timeout": test_adopt_at_timeout();
      "boot_stale_lock": test_boot_stale_lock();
      "brake_sweep_raise": test_brake_sweep_raise();
      "brake_sweep_adopt": test_brake_sweep_adopt();
      "brake_sweep_boot": test_brake_sweep_boot();
      // Budget borrowing
      "borrow_lend_one": test_borrow_lend_one();
      "borrow_lend_two": test_borrow_lend_two();
      "borrow_ask": test_borrow_ask();
      "borrow_windows": test_borrow_windows();
      "borrow_first_cycle": test_borrow_first_cycle();
      "borrow_tag_sync": test_borrow_tag_sync();
      "borrow_resync": test_borrow_resync();
      "borrow_commit": test_borrow_commit();
      "borrow_b5": test_borrow_b5();
      "borrow_lease_evt": test_borrow_lease_evt();
      "borrow_off": test_borrow_off();
      // Issue hints
      "hint_exact": test_hint_exact();
      "hint_level": test_hint_level();
      "hint_late": test_hint_late();
      "hint_every": test_hint_every();
      "hint_overlap": test_hint_overlap();
      "hint_clip": test_hint_clip();
      "hint_flood": begin
        max_cycles = 700000;
        test_hint_flood();
      end
      "hint_allow_edge": test_hint_allow_edge();
      "hint_duty": test_hint_duty();
      "hint_refuse": test_hint_refuse();
      "hint_raise": test_hint_raise();
      "hint_commit": test_hint_commit();
      "hint_reset": test_hint_reset();
      "hint_droop": test_hint_droop();
      "hint_sat": test_hint_sat();
      "hint_random": test_hint_random();
      "patch_arm_locked": test_patch_arm_locked();
      "patch_crc_a263": test_patch_crc_a263();
      "status_cfg_err": test_status_cfg_err();
      "resync_parity": test_resync_parity();
      // Cap under a binding budget
      "cap_en_toggle": test_cap_en_toggle();
      "cap_resync": test_cap_resync();
      "cap_cfg_commit": test_cap_cfg_commit();
      "cap_reset": test_cap_reset();
      "cap_regs": test_cap_regs();
      default: begin
        if (test_name.len() > 5 && test_name.substr(0, 4) == "trim_") begin
          run_trim_test(test_name);
        end else if (test_name.len() > 6 && test_name.substr(0, 5) == "visit_") begin
          run_visit_test(test_name);
        end else if (test_name.len() > 5 && test_name.substr(0, 4) == "pred_") begin
          run_pred_test(test_name);
        end else if (test_name.len() > 5 && test_name.substr(0, 4) == "auth_") begin
          run_auth_test(test_name);
        end else begin
          $error("unknown test %s", test_name);
          errors++;
        end
      end
    endcase
    traffic = 1'b0;
    phase   = "final register sweep";
    final_checks();
    wait_cycles(200);
    $display(
        "[%s] cycles %0d, commands %0d, telemetry %0d, reads %0d, events %0d, sequencer steps %0d",
        test_name, checked_cycles, commands_checked, tel_checked, reads_checked,
        alb_model_evt_checked(), alb_model_seq_steps());
    if (test_name == "b16_2000")
      $display("[%s] boundaries checked at B+16: %0d", test_name, alb_model_loads());
    $display(
        "[%s] APB transfers %0d, back to back %0d, VISIT_DATA reads waited %0d, EVT_LO pops meeting a record write %0d",
        test_name, apb_transfers, apb_back_to_back, visit_reads_waited, pops_meeting_write);
    if (live_sync_unchecked > 0)
      $display("[%s] LIVE reads in a sync cycle with the cap ceiling not compared: %0d", test_name,
               live_sync_unchecked);
    if (errors == 0 && mismatches == 0) $display("TEST PASSED");
    else $error("[%s] %0d mismatches, %0d invariant failures", test_name, mismatches, errors);
    $finish;
  end

  // Included after the test dispatch, so that the processes created here take no place before
  // it in the simulator's seeding order and the released tests keep their random draws
  `include "tb_borrow.svh"
  `include "tb_borrow_tests.svh"
  `include "tb_hint.svh"
  `include "tb_hint_tests.svh"
  `include "tb_patch_lock.svh"
  `include "tb_cap_tests.svh"
  `include "tb_trim_tests.svh"
  `include "tb_visit_tests.svh"
  `include "tb_pred_tests.svh"
  `include "tb_auth_tests.svh"
  `include "tb_edge_cycles.svh"
  `include "tb_boot_brake_tests.svh"
  `include "tb_ewma_tests.svh"
  `include "tb_busy_tests.svh"

endmodule
