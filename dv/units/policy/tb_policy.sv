// Unit testbench of the policy engine against a cycle model written from the specification.
module tb_policy;
  import alb_pkg::*;

  localparam longint MAX_CYCLES = 1_500_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned N_SLOT = SLOT_CMD + 1;
  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam longint RESULT_AFTER_ARM = longint'(CRC_CHECK_CYCLES);  // from the access cycle A
  localparam longint SWITCH_AFTER_ARM = longint'(CRC_CHECK_CYCLES) + 1;

  typedef enum int {
    TABLE_DENSE,
    TABLE_SPARSE,
    TABLE_FAULTY
  } table_kind_e;

  typedef struct {
    logic [EVT_CODE_W-1:0] code;
    logic [EVT_DATA_W-1:0] data;
  } event_t;

  // DUT PORTS
  logic                             clk = 1'b0;
  logic                             rst_n;
  logic          [      N_SLOT-1:0] slot;
  logic                             slot_period;
  policy_cfg_t                      cfg;
  policy_idx_t                      index;
  pstate_t                          settled;
  logic                             work_pend;
  logic                             patch_data_we;
  logic          [  APB_DATA_W-1:0] patch_wdata;
  logic                             patch_addr_we;
  logic          [PATCH_ADDR_W-1:0] patch_addr;
  logic                             patch_arm;
  logic                             patch_revert;
  logic                             patch_cancel;
  logic                             patch_addr_rst;
  logic          [       CRC_W-1:0] patch_crc_exp;
  logic                             patch_locked;
  patch_status_t                    patch_status;
  logic          [PATCH_ADDR_W+1:0] patch_addr_out;
  logic          [       CRC_W-1:0] patch_crc_calc;
  pstate_t                          prop;
  logic          [    REASON_W-1:0] prop_reason;
  logic          [  THROTTLE_W-1:0] prop_throttle;
  logic                             fallback;
  evt_t                             evt;
  logic                             sts_parity;
  logic                             sts_crc;
  logic                             sts_switch;

  always #5 clk = ~clk;

  alb_policy u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_slot            (slot),
      .i_slot_period     (slot_period),
      .i_cfg             (cfg),
      .i_index           (index),
      .i_settled         (settled),
      .i_work_pend       (work_pend),
      .i_patch_data_we   (patch_data_we),
      .i_patch_wdata     (patch_wdata),
      .i_patch_addr_we   (patch_addr_we),
      .i_patch_addr      (patch_addr),
      .i_patch_arm       (patch_arm),
      .i_patch_revert    (patch_revert),
      .i_patch_cancel    (patch_cancel),
      .i_patch_addr_rst  (patch_addr_rst),
      .i_patch_crc_exp   (patch_crc_exp),
      .o_patch_locked    (patch_locked),
      .o_patch_status    (patch_status),
      .o_patch_addr      (patch_addr_out),
      .o_patch_crc_calc  (patch_crc_calc),
      .i_auth_required   (1'b0),
      .i_auth_key        ('0),
      .i_auth_key_valid  (1'b0),
      .i_auth_floor_fuse ('0),
      .i_patch_version   ('0),
      .i_patch_tag       ('0),
      .i_auth_lock_set   (1'b0),
      .i_auth_floor_we   (1'b0),
      .i_auth_floor_wdata('0),
      .o_auth_floor      (),
      .o_tag_locked      (),
      .o_auth_status     (),
      .o_prop            (prop),
      .o_prop_reason     (prop_reason),
      .o_prop_throttle   (prop_throttle),
      .o_fallback        (fallback),
      .o_evt             (evt),
      .o_sts_parity      (sts_parity),
      .o_sts_crc         (sts_crc),
      .o_sts_switch      (sts_switch),
      .o_sts_auth_fail   ()
  );

  // TEST STATE
  longint              cycle = 0;
  int                  errors = 0;

  // SCHEDULE STAND-IN
  int                  since = 1000;
  logic                kind_period = 1'b0;
  longint              next_boundary = 0;
  bit                  auto_boundaries = 1'b1;
  longint              forced_boundaries      [$];
  pstate_t             settled_at_boundary;
  policy_idx_t         index_hold = '0;
  bit                  force_index = 1'b0;
  policy_idx_t         forced_index;
  policy_idx_t         sweep_indices          [$];
  bit                  hold_inputs = 1'b0;

  // PATCH REQUESTS FOR THE NEXT CYCLE
  bit                  req_data_we;
  logic         [31:0] req_wdata;
  bit                  req_addr_we;
  logic         [ 7:0] req_addr;
  bit                  req_arm;
  bit                  req_revert;
  bit                  req_cancel;
  bit                  req_addr_rst;
  bit                  hold_reset = 1'b1;
  logic         [31:0] crc_exp_next = '0;

  // REFERENCE MODEL
  bit                  model_valid = 1'b0;
  logic         [ 7:0] bank_mem               [2] [POLICY_DEPTH];
  bit                  word_known             [2] [ PATCH_WORDS];
  patch_state_e        m_state;
  bit                  m_active;
  bit                  m_bank;
  bit                  m_fallback;
  bit                  m_ok;
  bit                  m_fail;
  logic         [31:0] m_crc_calc;
  logic         [ 7:0] m_addr;
  logic         [ 1:0] m_lane;
  logic         [31:0] m_lanes                [3];
  longint              m_arm_access;
  pstate_t             m_prop;
  logic         [ 3:0] m_reason;
  logic         [ 1:0] m_throttle;
  pstate_t             m_prop_kept;
  logic         [ 3:0] m_reason_kept;
  logic         [ 1:0] m_throttle_kept;
  pstate_t             m_snap_settled;
  bit                  m_snap_work;
  pstate_t             m_next_prop;
  logic         [ 3:0] m_next_reason;
  logic         [ 1:0] m_next_throttle;
  bit                  m_next_faulty;
  int                  m_next_raise;
  int                  m_raise;
  policy_idx_t         m_next_index;
  bit                  m_sts_parity;
  bit                  m_sts_crc;
  bit                  m_sts_switch;
  bit                  m_evt_valid;
  event_t              m_evt;
  event_t              m_queue                [$];
  longint              m_last_switch;
  longint              m_last_result;

  // COVERAGE COUNTS
  int                  n_boundaries = 0;
  int                  n_restarts = 0;
  int                  n_patch_lookups = 0;
  int                  n_parity = 0;
  int                  n_safe = 0;
  int                  n_work_raise = 0;
  int                  n_raise_again = 0;
  int                  n_switch = 0;
  int                  n_crc_fail = 0;
  int                  n_crc_pass = 0;
  int                  n_revert = 0;
  int                  n_cancel = 0;
  int                  n_refused_writes = 0;
  int                  n_collisions = 0;
  int                  n_resets = 0;

  // Known-issue case run alone, from +probe
  string               probe = "";

  // SPECIFICATION FUNCTIONS
  function automatic logic [5:0] rule_entry(policy_idx_t idx);
    int util = int'(idx[11:9]);
    int temp = int'(idx[8:6]);
    int head = int'(idx[5:4]);
    int pstate = int'(idx[3:0]);
    int delta;
    int throttle;
    logic [4:0] low;
    if (temp == 7) delta = -3;
    else if (temp == 6) delta = 0;
    else if (util <= 1 && pstate >= 3) delta = -1;
    else if (util >= 6) delta = 2;
    else if (util >= 4) delta = 1;
    else delta = 0;
    if (temp == 7) throttle = 2;
    else if (temp == 6 || head == 0) throttle = 1;
    else throttle = 0;
    low = {2'(throttle), 3'(delta)};
    return {^low, low};
  endfunction

  function automatic bit entry_faulty(logic [5:0] entry);
    return (^entry) == 1'b1 || entry[2:0] == 3'b100;
  endfunction

  function automatic logic [31:0] crc_update(logic [31:0] crc, logic [7:0] value);
    logic [31:0] next = crc ^ {24'h0, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? ((next >> 1) ^ POLY) : (next >> 1);
    end
    return next;
  endfunction

  function automatic logic [31:0] crc_of_bank(bit bank);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int entry = 0; entry < POLICY_DEPTH; entry++) crc = crc_update(crc, bank_mem[bank][entry]);
    return ~crc;
  endfunction

  function automatic logic [31:0] crc_of_bytes(logic [7:0] bytes[POLICY_DEPTH]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int entry = 0; entry < POLICY_DEPTH; entry++) crc = crc_update(crc, bytes[entry]);
    return ~crc;
  endfunction

  function automatic bit bank_known(bit bank);
    for (int word = 0; word < PATCH_WORDS; word++) if (!word_known[bank][word]) return 1'b0;
    return 1'b1;
  endfunction

  // Proposal of one lookup, from the index, the snapshot and the patch state visible in B+4
  function automatic void lookup(input policy_idx_t idx, output pstate_t result,
                                 output logic [3:0] reason, output logic [1:0] throttle,
                                 output bit faulty, output int raise);
    logic [5:0] entry = rule_entry(idx);
    int         level;
    if (m_active && bank_mem[m_bank][idx][7]) begin
      entry = bank_mem[m_bank][idx][5:0];
      n_patch_lookups++;
    end
    faulty = entry_faulty(entry);
    raise  = 0;
    if (faulty || m_fallback) begin
      level = int'(cfg.safe_pstate);
      throttle = cfg.safe_throttle;
      reason = RSN_SAFE;
    end else begin
      level = int'(m_snap_settled) + int'($signed(entry[2:0]));
      if (level < int'(cfg.policy_min)) level = int'(cfg.policy_min);
      if (level > N_PSTATE - 1) level = N_PSTATE - 1;
      throttle = entry[4:3];
      reason   = RSN_POLICY;
      if (int'($signed(entry[2:0])) > 0) raise = int'($signed(entry[2:0]));
    end
    if (m_snap_work && level < PSTATE_ACTIVE_MIN) begin
      level = PSTATE_ACTIVE_MIN;
      n_work_raise++;
    end
    result = pstate_t'(level);
  endfunction

  // Held raise of the last period entry, applied again at a boundary that is not a period boundary
  function automatic pstate_t raise_again();
    int level = int'(m_snap_settled) + m_raise;
    if (level < int'(cfg.policy_min)) level = int'(cfg.policy_min);
    if (level > N_PSTATE - 1) level = N_PSTATE - 1;
    if (m_snap_work && level < PSTATE_ACTIVE_MIN) level = PSTATE_ACTIVE_MIN;
    return pstate_t'(level);
  endfunction

  function automatic void model_reset();
    model_valid = 1'b1;
    m_state = PATCH_IDLE;
    m_active = 1'b0;
    m_bank = 1'b1;
    m_fallback = 1'b0;
    m_ok = 1'b0;
    m_fail = 1'b0;
    m_crc_calc = '0;
    m_addr = '0;
    m_lane = '0;
    m_prop = pstate_t'(PSTATE_ACTIVE_MIN);
    m_reason = RSN_POLICY;
    m_throttle = '0;
    m_prop_kept = m_prop;
    m_reason_kept = m_reason;
    m_throttle_kept = m_throttle;
    m_raise = 0;
    m_sts_parity = 1'b0;
    m_sts_crc = 1'b0;
    m_sts_switch = 1'b0;
    m_evt_valid = 1'b0;
    m_queue.delete();
  endfunction

  function automatic bit model_busy();
    return m_state == PATCH_CHECK || m_state == PATCH_ARMED;
  endfunction

  // ARM acts after CANCEL and REVERT of the same write, so only the lock can refuse it
  function automatic bit model_arm_taken();
    return patch_arm && !model_busy();
  endfunction

  // One clock edge of the model: the inputs of this cycle give what shows in the next
  function automatic void model_step();
    bit                  boundary;
    bit                  arm_taken;
    bit                  port_open;
    patch_state_e        state_next;
    event_t              arrivals   [$];
    logic         [31:0] crc;

    if (!rst_n) begin
      model_reset();
      return;
    end
    if (!model_valid) return;

    boundary = slot[0] && slot_period;
    arm_taken = model_arm_taken();
    port_open = !(model_busy() || arm_taken);
    m_sts_parity = 1'b0;
    m_sts_crc = 1'b0;
    m_sts_switch = 1'b0;

    // Lookup, with the patch state as it shows in this cycle
    if (slot[0]) begin
      m_snap_settled = settled;
      m_snap_work = work_pend;
    end
    if (slot[4] && slot_period) begin
      lookup(index, m_next_prop, m_next_reason, m_next_throttle, m_next_faulty, m_next_raise);
      m_next_index = index;
    end
    if (slot[15]) begin
      m_prop_kept = m_prop;
      m_reason_kept = m_reason;
      m_throttle_kept = m_throttle;
      if (slot_period) m_raise = m_next_raise;
    end
    if (slot[0]) begin
      m_prop = m_prop_kept;
      m_reason = m_reason_kept;
      m_throttle = m_throttle_kept;
    end else if (slot[8] && slot_period) begin
      m_prop = m_next_prop;
      m_reason = m_next_reason;
      m_throttle = m_next_throttle;
      if (m_next_reason == RSN_SAFE) n_safe++;
      if (m_next_faulty) begin
        arrivals.push_back('{code: EVT_PARITY, data: EVT_DATA_W'(m_next_index)});
        n_parity++;
      end
    end else if (slot[8] && m_raise > 0) begin
      m_prop = raise_again();
      n_raise_again++;
    end

    // Loader
    if (patch_addr_rst) begin
      m_addr = '0;
      m_lane = '0;
    end else if (patch_addr_we && port_open) begin
      m_addr = patch_addr;
      m_lane = '0;
    end else if (patch_data_we && port_open) begin
      if (m_lane == 2'd3) begin
        for (int lane = 0; lane < 4; lane++) begin
          for (int part = 0; part < 4; part++) begin
            bank_mem[!m_bank][16*m_addr+4*lane+part] = (lane == 3) ?
                patch_wdata[8*part+:8] : m_lanes[lane][8*part+:8];
          end
        end
        word_known[!m_bank][m_addr] = 1'b1;
        m_addr++;
      end else begin
        m_lanes[m_lane] = patch_wdata;
      end
      m_lane++;
    end
    if ((patch_addr_we || patch_data_we) && !port_open) n_refused_writes++;

    // Check, switch and revert
    state_next = m_state;
    if (patch_cancel) begin
      if (m_state != PATCH_IDLE) n_cancel++;
      state_next = PATCH_IDLE;
    end
    if (patch_revert) state_next = PATCH_REVERT;
    if (arm_taken) begin
      state_next = PATCH_CHECK;
      m_arm_access = cycle - 1;
      m_ok = 1'b0;
      m_fail = 1'b0;
    end else if (state_next == PATCH_CHECK && cycle == m_arm_access + RESULT_AFTER_ARM - 1) begin
      crc = crc_of_bank(!m_bank);
      m_crc_calc = crc;
      m_last_result = cycle + 1;
      if (crc == patch_crc_exp) begin
        m_ok = 1'b1;
        state_next = PATCH_ARMED;
        n_crc_pass++;
      end else begin
        m_fail = 1'b1;
        m_fallback = 1'b1;
        state_next = PATCH_IDLE;
        arrivals.push_back('{code: EVT_CRC_FAIL, data: crc[15:0]});
        n_crc_fail++;
      end
    end else if (state_next == PATCH_ARMED && boundary &&
                 cycle >= m_arm_access + SWITCH_AFTER_ARM) begin
      m_bank = !m_bank;
      m_active = 1'b1;
      m_fallback = 1'b0;
      state_next = PATCH_IDLE;
      arrivals.push_back('{code: EVT_PATCH_SWITCH, data: EVT_DATA_W'(m_bank)});
      m_last_switch = cycle;
      n_switch++;
    end else if (state_next == PATCH_REVERT && boundary) begin
      m_active   = 1'b0;
      m_fallback = 1'b0;
      state_next = PATCH_IDLE;
      arrivals.push_back('{code: EVT_PATCH_REVERT, data: '0});
      n_revert++;
    end
    m_state = state_next;

    // One event a cycle, in arrival order
    if (arrivals.size() > 1) n_collisions++;
    foreach (arrivals[i]) m_queue.push_back(arrivals[i]);
    // A status bit is set by the event in the cycle it is stamped, also when it was held back
    m_evt_valid = m_queue.size() > 0;
    if (m_evt_valid) begin
      m_evt = m_queue.pop_front();
      m_sts_parity = m_evt.code == EVT_PARITY;
      m_sts_crc = m_evt.code == EVT_CRC_FAIL;
      m_sts_switch = m_evt.code == EVT_PATCH_SWITCH;
    end
  endfunction

  // CHECKS
  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  task automatic check_outputs();
    patch_status_t expected_status;
    if (!model_valid) return;
    expected_status = '{
        check_fail: m_fail,
        check_ok: m_ok,
        fallback: m_fallback,
        bank: m_bank,
        active: m_active,
        state: m_state
    };
    if (prop !== m_prop || prop_reason !== m_reason || prop_throttle !== m_throttle) begin
      fail($sformatf(
           "proposal %0d/%0d/%0d, expected %0d/%0d/%0d",
           prop,
           prop_reason,
           prop_throttle,
           m_prop,
           m_reason,
           m_throttle
           ));
    end
    if (patch_status !== expected_status) begin
      fail($sformatf("patch status %02h, expected %02h", patch_status, expected_status));
    end
    if (patch_addr_out !== {m_lane, m_addr}) begin
      fail($sformatf("patch address %03h, expected %03h", patch_addr_out, {m_lane, m_addr}));
    end
    if (patch_crc_calc !== m_crc_calc) begin
      fail($sformatf("CRC %08h, expected %08h", patch_crc_calc, m_crc_calc));
    end
    if (fallback !== m_fallback) fail("fallback flag");
    if (sts_parity !== m_sts_parity) fail("parity status pulse");
    if (sts_crc !== m_sts_crc) fail("CRC status pulse");
    if (sts_switch !== m_sts_switch) fail("switch status pulse");
    if (evt.valid !== m_evt_valid) begin
      fail($sformatf("event valid %b, expected %b (code %02h)", evt.valid, m_evt_valid, m_evt.code
           ));
    end else if (m_evt_valid && (evt.code !== m_evt.code || evt.data !== m_evt.data)) begin
      fail($sformatf(
           "event %02h/%04h, expected %02h/%04h", evt.code, evt.data, m_evt.code, m_evt.data));
    end
  endtask

  task automatic check_lock();
    if (!model_valid) return;
    if (patch_locked !== (model_busy() || model_arm_taken())) begin
      fail($sformatf("lock %b, expected %b", patch_locked, model_busy() || model_arm_taken()));
    end
  endtask

  // STIMULUS
  function automatic void plan_boundary();
    if ($urandom_range(99) < 8) next_boundary = cycle + longint'($urandom_range(15, 1));
    else next_boundary = cycle + longint'($urandom_range(400, 20));
  endfunction

  task automatic drive_schedule();
    bit boundary = 1'b0;
    bit period = 1'b1;
    while (forced_boundaries.size() > 0 && forced_boundaries[0] < cycle) begin
      void'(forced_boundaries.pop_front());
    end
    if (!rst_n) begin
      since = 1000;
      kind_period = 1'b0;
      next_boundary = cycle + 1 + longint'($urandom_range(30));
    end else if (forced_boundaries.size() > 0 && forced_boundaries[0] == cycle) begin
      void'(forced_boundaries.pop_front());
      boundary = 1'b1;
    end else if (auto_boundaries && cycle >= next_boundary) begin
      boundary = 1'b1;
      period   = ($urandom_range(4) != 0);
      plan_boundary();
    end
    if (boundary) begin
      if (since < 16) begin
        n_restarts++;
        period = 1'b1;
      end
      since = 0;
      kind_period = period;
      n_boundaries++;
    end else if (since < 1000) begin
      since++;
    end
    slot = '0;
    if (since < N_SLOT) slot[since] = 1'b1;
    slot_period = kind_period;

    if (hold_inputs) begin
      settled   = pstate_t'(8);
      work_pend = 1'b0;
    end else begin
      if ($urandom_range(19) == 0) settled = pstate_t'($urandom_range(N_PSTATE - 1));
      if ($urandom_range(9) == 0) work_pend = !work_pend;
    end
    if (boundary && kind_period) settled_at_boundary = settled;
    if (since == 1 && kind_period && $urandom_range(3) == 0) begin
      cfg = '{
          policy_min: pstate_t'($urandom_range(4)),
          safe_pstate: pstate_t'($urandom_range(N_PSTATE - 1)),
          safe_throttle: THROTTLE_W'($urandom_range(3))
      };
    end
    if (since == 4 && kind_period) begin
      index_hold = {3'($urandom), 3'($urandom), 2'($urandom), settled_at_boundary};
      // Aim half the lookups at written patch entries while a bank is in use
      for (int attempt = 0; attempt < 16 && m_active && $urandom_range(1); attempt++) begin
        index_hold = policy_idx_t'($urandom);
        if (bank_mem[m_bank][index_hold][7]) break;
      end
      if (sweep_indices.size() > 0) index_hold = sweep_indices.pop_front();
      if (force_index) index_hold = forced_index;
      force_index = 1'b0;
    end
    index = (since < 4) ? policy_idx_t'($urandom) : index_hold;
  endtask

  // Drivers, checks and model run in their own processes, because a tick that inlines them at
  // every call site makes the compiled testbench too large to build in reasonable time.
  always @(negedge clk) begin
    check_outputs();
    rst_n = !hold_reset;
    patch_crc_exp = crc_exp_next;
    drive_schedule();
    patch_data_we = req_data_we;
    patch_wdata = req_data_we ? req_wdata : $urandom;
    patch_addr_we = req_addr_we;
    patch_addr = req_addr_we ? req_addr : 8'($urandom);
    patch_arm = req_arm;
    patch_revert = req_revert;
    patch_cancel = req_cancel;
    patch_addr_rst = req_addr_rst;
    #1;
    check_lock();
  end

  always @(posedge clk) begin
    model_step();
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  task automatic tick();
    longint now = cycle;
    wait (cycle == now + 1);
    {req_data_we, req_addr_we, req_arm, req_revert, req_cancel, req_addr_rst} = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  // Registers accept an access every second cycle at best
  task automatic gap();
    idle($urandom_range(2, 1));
  endtask

  task automatic write_data(logic [31:0] value);
    req_data_we = 1'b1;
    req_wdata   = value;
    tick();
    gap();
  endtask

  task automatic write_addr(logic [7:0] value);
    req_addr_we = 1'b1;
    req_addr = value;
    tick();
    gap();
  endtask

  task automatic write_ctrl(bit arm, bit revert, bit cancel, bit addr_rst);
    req_arm = arm;
    req_revert = revert;
    req_cancel = cancel;
    req_addr_rst = addr_rst;
    tick();
    gap();
  endtask

  task automatic reset(int cycles);
    hold_reset = 1'b1;
    n_resets++;
    idle(cycles);
    hold_reset = 1'b0;
  endtask

  function automatic void make_table(table_kind_e kind, output logic [7:0] bytes[POLICY_DEPTH]);
    logic [5:0] entry;
    for (int i = 0; i < POLICY_DEPTH; i++) begin
      entry = {1'b0, 2'($urandom_range(2)), 3'($urandom_range(3) - $urandom_range(3))};
      entry[5] = ^entry[4:0];
      bytes[i] = {1'b1, 1'($urandom), entry};
      if (kind != TABLE_DENSE && $urandom_range(9) != 0) bytes[i][7] = 1'b0;
      if (kind == TABLE_FAULTY && $urandom_range(29) == 0) bytes[i][5] = !bytes[i][5];
      if (kind == TABLE_FAULTY && $urandom_range(29) == 0) bytes[i][5:0] = {^3'b100, 2'b00, 3'b100};
      if ($urandom_range(9) == 0) bytes[i][6] = !bytes[i][6];
    end
  endfunction

  // Writes the whole table from a random start word; stops early after a number of data writes
  task automatic load_table(logic [7:0] bytes[POLICY_DEPTH], int stop_after = -1);
    logic [7:0] start = 8'($urandom);
    logic [7:0] word;
    int         writes = 0;
    if ($urandom_range(3) == 0) begin
      write_ctrl(1'b0, 1'b0, 1'b0, 1'b1);
      start = '0;
    end else begin
      write_addr(start);
    end
    for (int count = 0; count < PATCH_WORDS; count++) begin
      word = start + 8'(count);
      for (int lane = 0; lane < 4; lane++) begin
        if (writes == stop_after) return;
        write_data({
                   bytes[16*word+4*lane+3],
                   bytes[16*word+4*lane+2],
                   bytes[16*word+4*lane+1],
                   bytes[16*word+4*lane]
                   });
        writes++;
      end
    end
  endtask

  task automatic load_new(table_kind_e kind, output logic [31:0] crc);
    logic [7:0] bytes[POLICY_DEPTH];
    make_table(kind, bytes);
    load_table(bytes);
    crc = crc_of_bytes(bytes);
  endtask

  // ARM, then wait for the result; returns the access cycle
  task automatic arm_and_wait(logic [31:0] expected, output longint access);
    crc_exp_next = expected;
    if (!bank_known(!m_bank)) $fatal(1, "stimulus: ARM on a bank with unwritten words");
    req_arm = 1'b1;
    access  = cycle - 1;
    tick();
    while (cycle < access + RESULT_AFTER_ARM + 1) tick();
  endtask

  task automatic wait_switch();
    while (m_state == PATCH_ARMED) tick();
  endtask

  task automatic expect_result(bit pass, string what);
    if (pass && !m_ok || !pass && !m_fail) fail({"stimulus: unexpected check result in ", what});
  endtask

  // Runs the next period boundaries under test control
  task automatic own_schedule(longint at[$]);
    auto_boundaries   = 1'b0;
    forced_boundaries = at;
  endtask

  task automatic free_schedule();
    forced_boundaries.delete();
    auto_boundaries = 1'b1;
    plan_boundary();
  endtask

  // SCENARIOS
  task automatic scenario_rom(int boundaries);
    int target = n_boundaries + boundaries;
    while (n_boundaries < target) tick();
  endtask

  // Every ROM entry once, from a mid-range settled P-state so that each delta shows unclipped
  task automatic scenario_rom_sweep();
    longint at[$];
    if (m_active || m_fallback || model_busy()) fail("stimulus: ROM sweep without the ROM in use");
    hold_inputs = 1'b1;
    idle(20);
    for (int entry = 0; entry < POLICY_DEPTH; entry++) begin
      at.push_back(cycle + 2 + 20 * longint'(entry));
      sweep_indices.push_back(policy_idx_t'(entry));
    end
    own_schedule(at);
    while (forced_boundaries.size() > 0) tick();
    idle(20);
    if (sweep_indices.size() > 0) fail("stimulus: ROM sweep did not reach every index");
    hold_inputs = 1'b0;
    free_schedule();
  endtask

  task automatic scenario_switch(table_kind_e kind);
    logic   [31:0] crc;
    longint        access;
    load_new(kind, crc);
    arm_and_wait(crc, access);
    expect_result(1'b1, "switch");
    wait_switch();
    scenario_rom(60);
  endtask

  // ARM written in a boundary cycle, with one more boundary during the check
  task automatic scenario_arm_on_boundary();
    logic   [31:0] crc;
    longint        access;
    longint        at     [$];
    load_new(TABLE_SPARSE, crc);
    idle(40);
    access = cycle + 30;
    at = {access, access + 100, access + SWITCH_AFTER_ARM};
    own_schedule(at);
    while (cycle < access + 1) tick();
    crc_exp_next = crc;
    req_arm = 1'b1;
    tick();
    while (m_state != PATCH_IDLE) tick();
    if (m_last_switch != at[2]) begin
      fail($sformatf("stimulus: switch at %0d, expected %0d", m_last_switch, at[2]));
    end
    free_schedule();
    scenario_rom(4);
  endtask

  // The ARM lands so that the result shows in a boundary cycle, which must not switch
  task automatic scenario_late_arm();
    logic   [31:0] crc;
    longint        access;
    longint        at     [$];
    load_new(TABLE_DENSE, crc);
    access = cycle + 20;
    at = {access + SWITCH_AFTER_ARM - 1, access + SWITCH_AFTER_ARM + 60};
    own_schedule(at);
    while (cycle < access + 1) tick();
    crc_exp_next = crc;
    req_arm = 1'b1;
    tick();
    while (m_state != PATCH_IDLE) tick();
    if (m_last_switch != at[1]) begin
      fail($sformatf("stimulus: late switch at %0d, expected %0d", m_last_switch, at[1]));
    end

    load_new(TABLE_DENSE, crc);
    access = cycle + 20;
    at = {access + SWITCH_AFTER_ARM, access + SWITCH_AFTER_ARM + 60};
    own_schedule(at);
    while (cycle < access + 1) tick();
    crc_exp_next = crc;
    req_arm = 1'b1;
    tick();
    while (m_state != PATCH_IDLE) tick();
    if (m_last_switch != at[0]) begin
      fail($sformatf("stimulus: switch at %0d, expected %0d", m_last_switch, at[0]));
    end
    free_schedule();
  endtask

  task automatic scenario_crc_fail();
    logic   [31:0] crc;
    longint        access;
    load_new(TABLE_DENSE, crc);
    arm_and_wait(crc ^ (32'h1 << $urandom_range(31)), access);
    expect_result(1'b0, "CRC failure");
    scenario_rom(6);
    write_ctrl(1'b0, 1'b1, 1'b0, 1'b0);
    while (m_state == PATCH_REVERT) tick();
    scenario_rom(3);
  endtask

  task automatic scenario_cancel();
    logic   [31:0] crc;
    longint        access;
    longint        none   [$];
    load_new(TABLE_SPARSE, crc);
    crc_exp_next = crc;
    req_arm = 1'b1;
    tick();
    idle($urandom_range(250, 1));
    write_data($urandom);
    write_addr(8'($urandom));
    write_ctrl(1'b1, 1'b0, 1'b0, 1'b0);
    write_ctrl(1'b0, 1'b0, 1'b1, 1'b0);
    idle(300);

    arm_and_wait(crc, access);
    expect_result(1'b1, "cancel of a pending switch");
    own_schedule(none);
    idle(20);
    write_ctrl(1'b0, 1'b0, 1'b1, 1'b0);
    free_schedule();
    scenario_rom(3);

    req_arm = 1'b1;
    tick();
    idle($urandom_range(200, 1));
    write_ctrl(1'b0, 1'b1, 1'b0, 1'b0);
    idle(300);
  endtask

  function automatic bit find_faulty(output policy_idx_t faulty_index);
    for (int i = 0; i < POLICY_DEPTH; i++) begin
      if (m_active && bank_mem[m_bank][i][7] && entry_faulty(bank_mem[m_bank][i][5:0])) begin
        faulty_index = policy_idx_t'(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Lookups of a faulty patch entry
  task automatic scenario_parity();
    policy_idx_t faulty_index;
    if (!find_faulty(faulty_index)) begin
      fail("stimulus: no faulty entry in the active bank");
      return;
    end
    repeat (3) begin
      force_index  = 1'b1;
      forced_index = faulty_index;
      while (force_index) tick();
      idle(12);
    end
  endtask

  // PARITY of a lookup and CRC_FAIL of a check due in one cycle
  task automatic scenario_collision();
    logic        [31:0] crc;
    longint             access;
    policy_idx_t        faulty_index;
    load_new(TABLE_FAULTY, crc);
    arm_and_wait(crc, access);
    wait_switch();
    if (!find_faulty(faulty_index)) fail("stimulus: no faulty entry for the collision");
    load_new(TABLE_DENSE, crc);
    access = cycle + 10;
    own_schedule({access + RESULT_AFTER_ARM - 9});
    while (cycle < access + 1) tick();
    crc_exp_next = ~crc;
    req_arm = 1'b1;
    tick();
    while (cycle < access + RESULT_AFTER_ARM - 6) begin
      force_index  = 1'b1;
      forced_index = faulty_index;
      tick();
    end
    idle(20);
    free_schedule();
    write_ctrl(1'b0, 1'b1, 1'b0, 1'b0);
    while (m_state == PATCH_REVERT) tick();
  endtask

  // Requests that meet a period boundary or the result in one cycle
  task automatic scenario_meet();
    logic   [31:0] crc;
    longint        access;
    longint        pulse;
    load_new(TABLE_DENSE, crc);

    // ARM in the boundary cycle that would carry a pending revert
    write_ctrl(1'b0, 1'b1, 1'b0, 1'b0);
    pulse = cycle + 5;
    own_schedule({pulse});
    while (cycle < pulse) tick();
    crc_exp_next = crc;
    req_arm = 1'b1;
    tick();
    if (m_state != PATCH_CHECK) fail("stimulus: ARM did not replace the pending revert");

    // REVERT, then CANCEL, in the boundary cycle of a pending switch
    while (m_state == PATCH_CHECK) tick();
    pulse = cycle + 3;
    own_schedule({pulse});
    while (cycle < pulse) tick();
    req_revert = 1'b1;
    tick();
    if (m_active || m_state != PATCH_IDLE) fail("stimulus: REVERT in the switch cycle");

    arm_and_wait(crc, access);
    pulse = cycle + 3;
    own_schedule({pulse});
    while (cycle < pulse) tick();
    req_cancel = 1'b1;
    tick();
    if (m_state != PATCH_IDLE) fail("stimulus: CANCEL in the switch cycle");

    // CANCEL, then REVERT, in the cycle the result is formed
    for (int round = 0; round < 2; round++) begin
      access = cycle + 2;
      while (cycle < access + 1) tick();
      req_arm = 1'b1;
      tick();
      while (cycle < access + RESULT_AFTER_ARM - 1) tick();
      if (round == 0) req_cancel = 1'b1;
      else req_revert = 1'b1;
      tick();
      idle(3);
    end
    free_schedule();
    while (m_state != PATCH_IDLE) tick();
    scenario_rom(3);
  endtask

  // CANCEL, REVERT and ARM written together, from idle and with a revert pending
  task automatic scenario_ctrl_together();
    logic   [31:0] crc;
    longint        none    [$];
    int            together[4] = '{3, 5, 6, 7};  // bit 0 CANCEL, bit 1 REVERT, bit 2 ARM
    for (int from_revert = 0; from_revert < 2; from_revert++) begin
      foreach (together[i]) begin
        load_new(TABLE_DENSE, crc);
        crc_exp_next = crc;
        own_schedule(none);
        idle(20);
        if (from_revert != 0) write_ctrl(1'b0, 1'b1, 1'b0, 1'b0);
        write_ctrl(together[i][2], together[i][1], together[i][0], 1'b0);
        free_schedule();
        while (m_state != PATCH_IDLE) tick();
        scenario_rom(2);
      end
    end
  endtask

  task automatic scenario_reset_in_load();
    logic [7:0] bytes[POLICY_DEPTH];
    make_table(TABLE_DENSE, bytes);
    load_table(bytes, 4 * $urandom_range(40) + 2);
    reset($urandom_range(4, 1));
    write_addr(8'($urandom));
    scenario_rom(2);
  endtask

  task automatic scenario_reset_in_check();
    logic [31:0] crc;
    load_new(TABLE_DENSE, crc);
    crc_exp_next = crc;
    req_arm = 1'b1;
    tick();
    idle($urandom_range(262, 1));
    reset($urandom_range(3, 1));
    req_data_we = 1'b1;
    req_wdata   = $urandom;
    tick();
    gap();
    scenario_rom(3);
  endtask

  // Random mix of port operations on a free-running schedule
  task automatic scenario_soak(int operations);
    logic   [31:0] crc;
    longint        access;
    for (int op = 0; op < operations; op++) begin
      case ($urandom_range(
          11
      ))
        0, 1: begin
          load_new(table_kind_e'($urandom_range(2)), crc);
          if (!model_busy()) arm_and_wait(($urandom_range(3) == 0) ? ~crc : crc, access);
        end
        2: if (!model_busy() && bank_known(!m_bank)) arm_and_wait($urandom, access);
        3: write_ctrl(1'b0, 1'b1, 1'b0, 1'b0);
        4: write_ctrl(1'b0, 1'b0, 1'b1, 1'b0);
        5: begin
          // One request bit a write; a second ARM is refused whole at the register port
          int pick = $urandom_range(2);
          bit arm = pick == 0 && (model_busy() || bank_known(!m_bank));
          write_ctrl(arm, pick == 1, pick == 2, !(arm && model_busy()) && 1'($urandom));
        end
        6: write_addr(8'($urandom));
        7: repeat ($urandom_range(9, 1)) write_data($urandom);
        8: scenario_rom($urandom_range(6, 1));
        9: idle($urandom_range(300, 1));
        10: if ($urandom_range(5) == 0) reset($urandom_range(3, 1));
        default: write_ctrl(1'b0, 1'b0, 1'b0, 1'b1);
      endcase
    end
  endtask

  // MAIN
  initial begin : main
    int soak_operations;
    soak_operations = 60;
    void'($value$plusargs("soak=%d", soak_operations));
    if (!$value$plusargs("probe=%s", probe)) probe = "";
    rst_n = 1'b0;
    hold_reset = 1'b1;
    slot = '0;
    slot_period = 1'b0;
    cfg = '{policy_min: 4'd1, safe_pstate: 4'd2, safe_throttle: 2'd0};
    index = '0;
    settled = '0;
    work_pend = 1'b0;
    patch_crc_exp = '0;
    {req_data_we, req_addr_we, req_arm, req_revert, req_cancel, req_addr_rst} = '0;
    foreach (word_known[bank, word]) word_known[bank][word] = 1'b0;

    // Model self-checks
    begin : self_check
      logic [31:0] crc;
      string check;
      crc   = 32'hFFFF_FFFF;
      check = "123456789";
      for (int i = 0; i < check.len(); i++) crc = crc_update(crc, check[i]);
      if (~crc != 32'hCBF4_3926) fail("model CRC-32 check value");
      for (int i = 0; i < POLICY_DEPTH; i++) begin
        if (entry_faulty(rule_entry(policy_idx_t'(i)))) fail("model ROM rule gives a faulty entry");
      end
    end

    reset(4);
    write_addr(8'h5A);
    scenario_rom(40);

    // Cases that fail on a known issue run alone
    if (probe == "collision") begin
      scenario_collision();
    end else if (probe == "ctrl_together") begin
      scenario_ctrl_together();
    end else begin
      scenario_rom_sweep();
      scenario_switch(TABLE_DENSE);
      scenario_switch(TABLE_SPARSE);
      scenario_arm_on_boundary();
      scenario_late_arm();
      scenario_crc_fail();
      scenario_cancel();
      scenario_meet();
      scenario_reset_in_load();
      scenario_reset_in_check();
      scenario_switch(TABLE_FAULTY);
      scenario_parity();
      scenario_soak(soak_operations);
    end
    scenario_rom(10);

    $display("cycles %0d, boundaries %0d (restarts %0d), patch lookups %0d, SAFE %0d, parity %0d",
             cycle, n_boundaries, n_restarts, n_patch_lookups, n_safe, n_parity);
    $display("switches %0d, CRC pass %0d, fail %0d, reverts %0d, cancels %0d, refused %0d",
             n_switch, n_crc_pass, n_crc_fail, n_revert, n_cancel, n_refused_writes);
    $display("event collisions %0d, work raises %0d, raises again %0d, resets %0d", n_collisions,
             n_work_raise, n_raise_again, n_resets);
    if (probe == "collision" && n_collisions == 0 ||
        probe == "ctrl_together" && (n_switch == 0 || n_revert == 0) ||
        probe == "" && (n_switch == 0 || n_crc_fail == 0 || n_parity == 0 || n_revert == 0 ||
                        n_cancel == 0 || n_restarts == 0 || n_refused_writes == 0 ||
                        n_work_raise == 0 || n_raise_again == 0)) begin
      fail("a scenario did not happen");
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
