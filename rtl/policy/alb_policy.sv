// Policy engine: ROM or patch lookup at period boundaries and the patch table port.
module alb_policy
  import alb_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // SCHEDULE
    /* verilator lint_off UNUSEDSIGNAL */  // only the policy slots are used
    input  logic          [      SLOT_CMD:0] i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             i_slot_period,
    input  policy_cfg_t                      i_cfg,
    input  policy_idx_t                      i_index,
    input  pstate_t                          i_settled,
    input  logic                             i_work_pend,
    // PATCH PORT
    input  logic                             i_patch_data_we,
    input  logic          [  APB_DATA_W-1:0] i_patch_wdata,
    input  logic                             i_patch_addr_we,
    input  logic          [PATCH_ADDR_W-1:0] i_patch_addr,
    input  logic                             i_patch_arm,
    input  logic                             i_patch_revert,
    input  logic                             i_patch_cancel,
    input  logic                             i_patch_addr_rst,
    input  logic          [       CRC_W-1:0] i_patch_crc_exp,
    output logic                             o_patch_locked,
    output patch_status_t                    o_patch_status,
    output logic          [PATCH_ADDR_W+1:0] o_patch_addr,
    output logic          [       CRC_W-1:0] o_patch_crc_calc,
    // AUTHENTICATION
    input  logic                             i_auth_required,
    input  auth_key_t                        i_auth_key,
    input  logic                             i_auth_key_valid,
    input  auth_version_t                    i_auth_floor_fuse,
    input  auth_version_t                    i_patch_version,
    input  auth_tag_t                        i_patch_tag,
    input  logic                             i_auth_lock_set,
    input  logic                             i_auth_floor_we,
    input  auth_version_t                    i_auth_floor_wdata,
    output auth_version_t                    o_auth_floor,
    output logic                             o_tag_locked,
    output auth_status_t                     o_auth_status,
    // PROPOSAL
    output pstate_t                          o_prop,
    output logic          [    REASON_W-1:0] o_prop_reason,
    output logic          [  THROTTLE_W-1:0] o_prop_throttle,
    output logic                             o_fallback,
    // EVENTS AND STATUS
    output evt_t                             o_evt,
    output logic                             o_sts_parity,
    output logic                             o_sts_crc,
    output logic                             o_sts_switch,
    output logic                             o_sts_auth_fail
);

  localparam int unsigned SLOT_SNAP = 0;
  localparam int unsigned SLOT_READ = 4;
  localparam int unsigned SLOT_LANE = 5;
  localparam int unsigned SLOT_CHECK = 6;
  localparam int unsigned SLOT_CLAMP = 7;
  localparam int unsigned SLOT_RESULT = 8;
  localparam int unsigned SLOT_WRITEBACK = 15;
  localparam int unsigned STEP_W = PSTATE_W + 2;
  localparam logic [2:0] DELTA_INVALID = 3'b100;
  localparam pstate_t PSTATE_TOP = pstate_t'(N_PSTATE - 1);
  localparam pstate_t PSTATE_WORK = pstate_t'(PSTATE_ACTIVE_MIN);

  // Event kinds, in output priority order
  localparam int unsigned N_KIND = 5;
  localparam int unsigned KIND_PARITY = 0;
  localparam int unsigned KIND_CRC = 1;
  localparam int unsigned KIND_SWITCH = 2;
  localparam int unsigned KIND_REVERT = 3;
  localparam int unsigned KIND_AUTH = 4;

  // SLOT STROBES
  logic                             snap_en;
  logic                             read_en;
  logic                             lane_en;
  logic                             check_en;
  logic                             clamp_en;
  logic                             result_en;
  logic                             writeback_en;
  logic                             raise_en;

  // LOOKUP PIPELINE
  pstate_t                          settled_r;
  logic                             work_pend_r;
  policy_idx_t                      index_r;
  logic                             use_patch_r;
  logic                             fallback_r;
  logic          [ ROM_ENTRY_W-1:0] rom_entry;
  policy_entry_t                    rom_entry_r;
  logic          [PATCH_WORD_W-1:0] lookup_word;
  typedef patch_entry_t [PATCH_LANES-1:0] patch_lanes_t;

  patch_lanes_t                                     lookup_entries;
  logic                                             patch_valid_r;
  policy_entry_t                                    patch_entry_r;
  logic          [  THROTTLE_W-1:0]                 throttle_sel_r;
  logic          [             2:0]                 delta_sel_r;
  logic                                             faulty_r;
  logic signed   [      STEP_W-1:0]                 stepped;
  pstate_t                                          clamped_r;
  logic                                             safe;
  pstate_t                                          chosen;

  // PROPOSAL
  pstate_t                                          prop_r;
  logic          [    REASON_W-1:0]                 reason_r;
  logic          [  THROTTLE_W-1:0]                 throttle_r;
  pstate_t                                          prop_wb_r;
  logic          [    REASON_W-1:0]                 reason_wb_r;
  logic          [  THROTTLE_W-1:0]                 throttle_wb_r;

  // PATCH PORT
  logic                                             patch_active;
  logic                                             patch_fallback;
  logic                                             crc_fail_now;
  logic          [  EVT_DATA_W-1:0]                 crc_result;
  logic                                             switch_now;
  logic                                             switch_bank;
  logic                                             revert_now;
  logic                                             auth_fail_now;
  logic          [  EVT_DATA_W-1:0]                 auth_fail_data;
  logic                                             auth_required_r;  // strap of the cycle before
  auth_version_t                                    auth_floor_fuse_r;  // fuse floor of the cycle before

  // AUTHENTICATION ENGINE
  logic                                             engine_start;
  logic                                             engine_drop;
  logic                                             engine_read;
  logic          [PATCH_ADDR_W-1:0]                 engine_addr;
  logic          [PATCH_WORD_W-1:0]                 engine_word;
  logic                                             engine_busy;
  logic                                             engine_done;
  logic                                             engine_tag_ok;
  logic                                             engine_key_ok;

  // EVENTS
  logic          [      N_KIND-1:0]                 arrive;
  logic          [      N_KIND-1:0]                 pend_r;
  logic          [      N_KIND-1:0]                 ready;
  logic          [      N_KIND-1:0]                 pick;
  logic          [      N_KIND-1:0][EVT_DATA_W-1:0] arrive_data;
  logic          [      N_KIND-1:0][EVT_DATA_W-1:0] pend_data_r;
  logic          [      N_KIND-1:0][EVT_DATA_W-1:0] ready_data;
  evt_t                                             evt_nxt;
  evt_t                                             evt_r;
  logic          [   KIND_SWITCH:0]                 stamped_r;  // REVERT has no status bit
  logic                                             auth_stamped_r;

  assign snap_en = i_slot[SLOT_SNAP] && i_slot_period;
  assign read_en = i_slot[SLOT_READ] && i_slot_period;
  assign lane_en = i_slot[SLOT_LANE] && i_slot_period;
  assign check_en = i_slot[SLOT_CHECK] && i_slot_period;
  assign clamp_en = i_slot[SLOT_CLAMP];
  assign result_en = i_slot[SLOT_RESULT] && i_slot_period;
  assign writeback_en = i_slot[SLOT_WRITEBACK];

  // A raise is re-applied to the settled P-state at every cap tick between period boundaries,
  // so the command can follow the cap ceiling up at the cap's rate. Other entries hold.
  assign raise_en = i_slot[SLOT_RESULT] && !i_slot_period && !safe && delta_sel_r != '0
                 && !delta_sel_r[2];

  // B: SNAPSHOT
  always_ff @(posedge i_clk) begin
    if (i_slot[SLOT_SNAP]) begin
      settled_r   <= i_settled;
      work_pend_r <= i_work_pend;
    end
  end

  // B+4: ROM AND BANK READ
  alb_policy_rom u_rom (
      .i_index(i_index),
      .o_entry(rom_entry)
  );

  always_ff @(posedge i_clk) begin
    if (read_en) begin
      index_r     <= i_index;
      rom_entry_r <= rom_entry;
      use_patch_r <= patch_active;
      fallback_r  <= patch_fallback;
    end
  end

  // B+5: ENTRY SELECT
  assign lookup_entries = patch_lanes_t'(lookup_word);

  always_ff @(posedge i_clk) begin
    if (lane_en) begin
      patch_valid_r <= lookup_entries[index_r[3:0]].patch_valid;
      patch_entry_r <= lookup_entries[index_r[3:0]].entry;
    end
  end

  // B+6: PATCH MERGE AND FAULT CHECK
  // The checked entry is also the held raise of the next cap ticks, so it is reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      throttle_sel_r <= '0;
      delta_sel_r    <= '0;
      faulty_r       <= 1'b0;
    end else if (check_en) begin
      if (use_patch_r && patch_valid_r) begin
        throttle_sel_r <= patch_entry_r.throttle;
        delta_sel_r    <= patch_entry_r.delta;
        faulty_r       <= (^patch_entry_r) || (patch_entry_r.delta == DELTA_INVALID);
      end else begin
        throttle_sel_r <= rom_entry_r.throttle;
        delta_sel_r    <= rom_entry_r.delta;
        faulty_r       <= (^rom_entry_r) || (rom_entry_r.delta == DELTA_INVALID);
      end
    end
  end

  // B+7: STEP AND CLAMP
  assign stepped = signed'({2'b00, settled_r}) + STEP_W'(signed'(delta_sel_r));

  always_ff @(posedge i_clk) begin
    if (clamp_en) begin
      if (stepped < signed'({2'b00, i_cfg.policy_min})) begin
        clamped_r <= i_cfg.policy_min;
      end else if (stepped > signed'({2'b00, PSTATE_TOP})) begin
        clamped_r <= PSTATE_TOP;
      end else begin
        clamped_r <= stepped[PSTATE_W-1:0];
      end
    end
  end

  // B+8: PROPOSAL
  assign safe   = faulty_r || fallback_r;
  assign chosen = safe ? i_cfg.safe_pstate : clamped_r;

  // The result shows from B+9 to B+15 and is kept at slot 15. A restart inside that window skips
  // slot 15, so every boundary first restores the kept value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prop_r        <= PSTATE_WORK;
      reason_r      <= RSN_POLICY;
      throttle_r    <= '0;
      prop_wb_r     <= PSTATE_WORK;
      reason_wb_r   <= RSN_POLICY;
      throttle_wb_r <= '0;
    end else begin
      if (i_slot[SLOT_SNAP]) begin
        prop_r     <= prop_wb_r;
        reason_r   <= reason_wb_r;
        throttle_r <= throttle_wb_r;
      end else if (result_en || raise_en) begin
        prop_r     <= (work_pend_r && (chosen < PSTATE_WORK)) ? PSTATE_WORK : chosen;
        reason_r   <= safe ? RSN_SAFE : RSN_POLICY;
        throttle_r <= safe ? i_cfg.safe_throttle : throttle_sel_r;
      end

      if (writeback_en) begin
        prop_wb_r     <= prop_r;
        reason_wb_r   <= reason_r;
        throttle_wb_r <= throttle_r;
      end
    end
  end

  assign o_prop = prop_r;
  assign o_prop_reason = reason_r;
  assign o_prop_throttle = throttle_r;

  // STRAP AND FUSE SAMPLES
  // Both pins are sampled in every cycle, reset included, and have no reset value. A reset value
  // of not required would let an ARM in the first cycle after reset run a CRC-only check.
  always_ff @(posedge i_clk) begin
    auth_required_r   <= i_auth_required;
    auth_floor_fuse_r <= i_auth_floor_fuse;
  end

  // PATCH TABLE
  alb_policy_patch u_patch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_period_bnd      (snap_en),
      .i_lookup_read     (read_en),
      .i_lookup_addr     (i_index[POLICY_IDX_W-1:4]),
      .o_lookup_word     (lookup_word),
      .o_active          (patch_active),
      .o_fallback        (patch_fallback),
      .i_patch_data_we   (i_patch_data_we),
      .i_patch_wdata     (i_patch_wdata),
      .i_patch_addr_we   (i_patch_addr_we),
      .i_patch_addr      (i_patch_addr),
      .i_patch_arm       (i_patch_arm),
      .i_patch_revert    (i_patch_revert),
      .i_patch_cancel    (i_patch_cancel),
      .i_patch_addr_rst  (i_patch_addr_rst),
      .i_patch_crc_exp   (i_patch_crc_exp),
      .o_patch_locked    (o_patch_locked),
      .o_patch_status    (o_patch_status),
      .o_patch_addr      (o_patch_addr),
      .o_patch_crc_calc  (o_patch_crc_calc),
      .o_crc_fail_now    (crc_fail_now),
      .o_crc_result      (crc_result),
      .o_switch_now      (switch_now),
      .o_switch_bank     (switch_bank),
      .o_revert_now      (revert_now),
      .i_auth_required   (auth_required_r),
      .i_auth_key_valid  (i_auth_key_valid),
      .i_auth_floor_fuse (auth_floor_fuse_r),
      .i_patch_version   (i_patch_version),
      .i_auth_lock_set   (i_auth_lock_set),
      .i_auth_floor_we   (i_auth_floor_we),
      .i_auth_floor_wdata(i_auth_floor_wdata),
      .o_auth_floor      (o_auth_floor),
      .o_tag_locked      (o_tag_locked),
      .o_auth_status     (o_auth_status),
      .o_auth_fail_now   (auth_fail_now),
      .o_auth_fail_data  (auth_fail_data),
      .o_engine_start    (engine_start),
      .o_engine_drop     (engine_drop),
      .i_engine_read     (engine_read),
      .i_engine_addr     (engine_addr),
      .o_engine_word     (engine_word),
      .i_engine_done     (engine_done),
      .i_engine_tag_ok   (engine_tag_ok),
      .i_engine_key_ok   (engine_key_ok)
  );

  // AUTHENTICATION ENGINE
  // Version, CRC and tag come straight from their registers, which are locked for the whole
  // check.
  alb_auth u_auth (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (engine_start),
      .i_drop     (engine_drop),
      .i_key      (i_auth_key),
      .i_key_valid(i_auth_key_valid),
      .i_version  (i_patch_version),
      .i_crc      (i_patch_crc_exp),
      .i_tag_exp  (i_patch_tag),
      .o_bank_read(engine_read),
      .o_bank_addr(engine_addr),
      .i_bank_word(engine_word),
      .o_busy     (engine_busy),
      .o_done     (engine_done),
      .o_tag_ok   (engine_tag_ok),
      .o_key_ok   (engine_key_ok)
  );

  assign o_fallback = patch_fallback;

  // EVENTS
  // PARITY (B+9) and CRC_FAIL (A+264) can land in one cycle. The later kind in priority order
  // waits one cycle in its own pending register, so nothing is dropped.
  assign arrive[KIND_PARITY] = result_en && faulty_r;
  assign arrive[KIND_CRC] = crc_fail_now;
  assign arrive[KIND_SWITCH] = switch_now;
  assign arrive[KIND_REVERT] = revert_now;
  assign arrive[KIND_AUTH] = auth_fail_now;
  assign arrive_data[KIND_PARITY] = EVT_DATA_W'(index_r);
  assign arrive_data[KIND_CRC] = crc_result;
  assign arrive_data[KIND_SWITCH] = EVT_DATA_W'(switch_bank);
  assign arrive_data[KIND_REVERT] = '0;
  assign arrive_data[KIND_AUTH] = auth_fail_data;

  always_comb begin
    ready = pend_r | arrive;
    for (int unsigned kind = 0; kind < N_KIND; kind++) begin
      ready_data[kind] = pend_r[kind] ? pend_data_r[kind] : arrive_data[kind];
    end
    pick = ready & ~(ready - 1'b1);
    evt_nxt = '0;
    if (pick[KIND_PARITY])
      evt_nxt = '{valid: 1'b1, code: EVT_PARITY, data: ready_data[KIND_PARITY]};
    if (pick[KIND_CRC]) evt_nxt = '{valid: 1'b1, code: EVT_CRC_FAIL, data: ready_data[KIND_CRC]};
    if (pick[KIND_SWITCH]) begin
      evt_nxt = '{valid: 1'b1, code: EVT_PATCH_SWITCH, data: ready_data[KIND_SWITCH]};
    end
    if (pick[KIND_REVERT]) begin
      evt_nxt = '{valid: 1'b1, code: EVT_PATCH_REVERT, data: ready_data[KIND_REVERT]};
    end
    if (pick[KIND_AUTH])
      evt_nxt = '{valid: 1'b1, code: EVT_AUTH_FAIL, data: ready_data[KIND_AUTH]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r         <= '0;
      evt_r          <= '0;
      stamped_r      <= '0;
      auth_stamped_r <= 1'b0;
    end else begin
      pend_r         <= ready & ~pick;
      evt_r          <= evt_nxt;
      stamped_r      <= pick[KIND_SWITCH:0];
      auth_stamped_r <= pick[KIND_AUTH];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned kind = 0; kind < N_KIND; kind++) begin
      if (arrive[kind]) pend_data_r[kind] <= arrive_data[kind];
    end
  end

  assign o_evt = evt_r;

  // A status bit pulses in the cycle its event is stamped, which for an event held back behind
  // another is later than its arrival.
  assign o_sts_parity = stamped_r[KIND_PARITY];
  assign o_sts_crc = stamped_r[KIND_CRC];
  assign o_sts_switch = stamped_r[KIND_SWITCH];
  assign o_sts_auth_fail = auth_stamped_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_r & arrive) == '0)
  else $error("policy: event arrived while one of its kind was pending");

  // The proposal moves only after slot 8 of a boundary or at a boundary's restore
  logic    moved_r;
  pstate_t prop_before_r;

  always_ff @(posedge i_clk) begin
    moved_r       <= !i_rst_n || result_en || raise_en || i_slot[SLOT_SNAP];
    prop_before_r <= prop_r;
  end

  a_prop_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !moved_r |-> prop_r == prop_before_r)
  else $error("policy: proposal moved outside its slots");

  // The engine reads its bank only inside its own check, on held inputs
  a_engine_read_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_read |-> engine_busy)
  else $error("policy: engine bank read while idle");

  logic [AUTH_VERSION_W+CRC_W+AUTH_TAG_W-1:0] held_inputs;
  logic [AUTH_VERSION_W+CRC_W+AUTH_TAG_W-1:0] held_inputs_r;

  assign held_inputs = {i_patch_version, i_patch_crc_exp, i_patch_tag};

  always_ff @(posedge i_clk) held_inputs_r <= held_inputs;

  a_engine_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    engine_busy |-> held_inputs == held_inputs_r)
  else $error("policy: version, CRC or tag changed during the tag check");

  a_prop_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_prop_reason == RSN_POLICY || o_prop_reason == RSN_SAFE)
  else $error("policy: proposal reason out of range");
`endif

endmodule
