// Patch banks with their APB loader, CRC check and bank switch.
module alb_policy_patch
  import alb_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_period_bnd,
    // LOOKUP
    input  logic                             i_lookup_read,
    input  logic          [PATCH_ADDR_W-1:0] i_lookup_addr,
    output logic          [PATCH_WORD_W-1:0] o_lookup_word,
    output logic                             o_active,
    output logic                             o_fallback,
    // LOADER AND CONTROL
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
    // EVENTS, ONE CYCLE BEFORE THEY SHOW
    output logic                             o_crc_fail_now,
    output logic          [  EVT_DATA_W-1:0] o_crc_result,
    output logic                             o_switch_now,
    output logic                             o_switch_bank,
    output logic                             o_revert_now,
    // AUTHENTICATION
    input  logic                             i_auth_required,
    input  logic                             i_auth_key_valid,
    input  auth_version_t                    i_auth_floor_fuse,
    input  auth_version_t                    i_patch_version,
    input  logic                             i_auth_lock_set,
    input  logic                             i_auth_floor_we,
    input  auth_version_t                    i_auth_floor_wdata,
    output auth_version_t                    o_auth_floor,
    output logic                             o_tag_locked,
    output auth_status_t                     o_auth_status,
    output logic                             o_auth_fail_now,
    output logic          [  EVT_DATA_W-1:0] o_auth_fail_data,
    // ENGINE
    output logic                             o_engine_start,
    output logic                             o_engine_drop,
    input  logic                             i_engine_read,
    input  logic          [PATCH_ADDR_W-1:0] i_engine_addr,
    output logic          [PATCH_WORD_W-1:0] o_engine_word,
    input  logic                             i_engine_done,
    input  logic                             i_engine_tag_ok,
    input  logic                             i_engine_key_ok
);

  localparam int unsigned N_BANK = 2;
  localparam int unsigned LOAD_LANES = PATCH_WORD_W / APB_DATA_W;
  localparam int unsigned LANE_W = $clog2(LOAD_LANES);
  localparam int unsigned CHECK_COUNT_W = $clog2(CRC_CHECK_CYCLES);
  // The ARM pulse shows in A+1 and the counter starts at 0 in A+2, so the result register loads
  // in A+263 and shows in A+264.
  localparam int unsigned RESULT_COUNT = CRC_CHECK_CYCLES - 3;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LOAD_LANES - 1);
  localparam logic [AUTH_FAIL_COUNT_W-1:0] FAIL_COUNT_MAX = '1;

  // CHECK AND SWITCH STATE
  patch_state_e state_r;
  patch_state_e state_nxt;
  logic active_r;
  logic bank_r;
  logic fallback_r;
  logic check_ok_r;
  logic check_fail_r;
  logic switch_ready_r;
  logic [CHECK_COUNT_W-1:0] count_r;
  logic [CRC_W-1:0] crc_calc_r;

  // AUTHENTICATION STATE
  auth_phase_e phase_r;
  auth_phase_e phase_nxt;
  logic lock_r;
  logic tag_check_r;  // the check of this ARM includes a tag check
  logic flag_r;  // active table authenticated
  auth_version_t floor_r;
  auth_result_e result_r;
  auth_reason_e reason_r;
  logic [AUTH_FAIL_COUNT_W-1:0] fail_count_r;
  logic key_valid_r;

  // LOADER STATE
  logic [PATCH_ADDR_W-1:0] addr_r;
  logic [LANE_W-1:0] lane_r;
  logic [LOAD_LANES-2:0][APB_DATA_W-1:0] word_r;  // lanes 0 to 2, lane 3 goes straight in

  // REQUESTS
  logic check_busy;
  logic cancel_req;
  logic revert_req;
  logic arm_req;
  logic check_drop;
  logic load_open;
  logic load_write;
  logic check_read;
  logic engine_read;
  logic read_valid_r;
  logic lookup_open;
  logic lookup_read;
  logic lookup_bank_r;
  logic result_now;
  logic crc_match;
  logic switch_try;
  logic switch_now;
  logic revert_take;
  logic rom_force;
  logic revert_now;
  logic [CRC_W-1:0] crc_state;
  logic [CRC_W-1:0] crc_final;

  // AUTHENTICATION
  logic required;
  logic unsigned_drop;
  logic tag_result;
  logic floor_ok;
  auth_reason_e tag_reason;
  logic tag_pass;
  logic version_refuse;
  logic auth_fail;
  auth_reason_e fail_reason;
  logic floor_up_switch;
  logic floor_up_write;

  // BANKS
  logic [N_BANK-1:0] bank_en;
  logic [N_BANK-1:0] bank_we;
  logic [N_BANK-1:0][PATCH_ADDR_W-1:0] bank_addr;
  logic [N_BANK-1:0][PATCH_WORD_W-1:0] bank_rdata;
  logic [PATCH_WORD_W-1:0] load_word;

  // REQUEST RESOLUTION
  // The newest request wins: CANCEL drops whatever is pending, REVERT drops a check or a pending
  // switch, ARM drops a pending revert. Bits written together act as CANCEL, then REVERT, then
  // ARM, so the last of them decides the state. An ARM while busy is refused at the register
  // port, and is ignored here as well.
  assign check_busy = (state_r == PATCH_CHECK) || (state_r == PATCH_ARMED);
  assign cancel_req = i_patch_cancel;
  assign revert_req = i_patch_revert;
  assign arm_req = i_patch_arm && !check_busy;
  assign check_drop = cancel_req || revert_req;

  assign o_patch_locked = check_busy || arm_req;
  assign load_open = !o_patch_locked;
  assign load_write = i_patch_data_we && load_open && (lane_r == LAST_LANE);
  assign check_read = (state_r == PATCH_CHECK) && (phase_r == AUTH_PHASE_CRC) &&
      (count_r < CHECK_COUNT_W'(PATCH_WORDS));
  assign engine_read = i_engine_read && (phase_r == AUTH_PHASE_TAG);

  // AUTH REQUIRED
  // A LOCK pulse acts in its own cycle, so no boundary or ARM in that cycle sees it clear.
  assign required = i_auth_required || lock_r || i_auth_lock_set;

  // A check or pending switch that began without a tag check cannot finish once AUTH is required
  assign unsigned_drop = required && check_busy && !tag_check_r;

  // An unauthenticated table is never read while AUTH is required, even in the few cycles
  // between a LOCK and the boundary that shows the ROM in use.
  assign lookup_open = active_r && (flag_r || !required);
  assign lookup_read = i_lookup_read && lookup_open;

  // CRC RESULT
  assign crc_final = ~crc_state;
  assign crc_match = (crc_final == i_patch_crc_exp);
  assign result_now = (state_r == PATCH_CHECK) && (phase_r == AUTH_PHASE_CRC) &&
      (count_r == CHECK_COUNT_W'(RESULT_COUNT)) && !check_drop && !unsigned_drop;

  // TAG RESULT
  // The version is judged against both floors and an AUTH_FLOOR write of this cycle, so a floor
  // raise that lands in the result or switch cycle counts.
  assign floor_ok = (i_patch_version >= floor_r) && (i_patch_version >= i_auth_floor_fuse) &&
      !(i_auth_floor_we && (i_patch_version < i_auth_floor_wdata));
  assign tag_result = (state_r == PATCH_CHECK) && (phase_r == AUTH_PHASE_TAG) && i_engine_done &&
      !check_drop;

  always_comb begin
    if (!i_engine_key_ok) begin
      tag_reason = AUTH_RSN_KEY;
    end else if (!i_engine_tag_ok) begin
      tag_reason = AUTH_RSN_TAG;
    end else if (!floor_ok) begin
      tag_reason = AUTH_RSN_VERSION;
    end else begin
      tag_reason = AUTH_RSN_NONE;
    end
  end

  assign tag_pass = (tag_reason == AUTH_RSN_NONE);

  // SWITCH AND REVERT
  // A boundary in the cycle the pass first shows must not switch, so the switch also needs the
  // pass to have shown in the cycle before. A tag-checked switch is judged again against the
  // floor, and one that began without a tag check is dropped by unsigned_drop instead.
  assign switch_try = i_period_bnd && (state_r == PATCH_ARMED) && switch_ready_r && !check_drop;
  assign switch_now = switch_try && (tag_check_r ? floor_ok : !required);
  assign version_refuse = switch_try && tag_check_r && !floor_ok;
  assign revert_take = i_period_bnd && !arm_req &&
      (revert_req || ((state_r == PATCH_REVERT) && !cancel_req));

  // While AUTH is required an active table without the flag gives way to the ROM at every
  // boundary. It is a condition on the lookup, not a request, so no CANCEL or ARM drops it.
  assign rom_force = i_period_bnd && required && active_r && !flag_r && !switch_now;
  assign revert_now = revert_take || rom_force;

  assign auth_fail = (tag_result && !tag_pass) || version_refuse;
  assign fail_reason = version_refuse ? AUTH_RSN_VERSION : tag_reason;

  // NEXT STATE
  always_comb begin
    state_nxt = state_r;
    if (arm_req) begin
      state_nxt = PATCH_CHECK;
    end else if (revert_req) begin
      state_nxt = PATCH_REVERT;
    end else if (cancel_req || unsigned_drop) begin
      state_nxt = PATCH_IDLE;
    end else if (result_now) begin
      if (!crc_match) begin
        state_nxt = PATCH_IDLE;
      end else if (!tag_check_r) begin
        state_nxt = PATCH_ARMED;
      end
    end else if (tag_result) begin
      state_nxt = tag_pass ? PATCH_ARMED : PATCH_IDLE;
    end else if (switch_now || version_refuse) begin
      state_nxt = PATCH_IDLE;
    end
    if (revert_take) state_nxt = PATCH_IDLE;
  end

  always_comb begin
    phase_nxt = phase_r;
    case (phase_r)
      AUTH_PHASE_CRC: if (result_now && crc_match && tag_check_r) phase_nxt = AUTH_PHASE_WAIT;
      AUTH_PHASE_WAIT: phase_nxt = AUTH_PHASE_START;
      AUTH_PHASE_START: phase_nxt = AUTH_PHASE_TAG;
      AUTH_PHASE_TAG: if (tag_result) phase_nxt = AUTH_PHASE_CRC;
      default: phase_nxt = AUTH_PHASE_CRC;
    endcase
    if (state_nxt != PATCH_CHECK) phase_nxt = AUTH_PHASE_CRC;
  end

  // CHECK AND SWITCH REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= PATCH_IDLE;
      phase_r        <= AUTH_PHASE_CRC;
      active_r       <= 1'b0;
      bank_r         <= 1'b1;
      fallback_r     <= 1'b0;
      check_ok_r     <= 1'b0;
      check_fail_r   <= 1'b0;
      switch_ready_r <= 1'b0;
      count_r        <= '0;
      crc_calc_r     <= '0;
      read_valid_r   <= 1'b0;
      tag_check_r    <= 1'b0;
      flag_r         <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      phase_r        <= phase_nxt;
      switch_ready_r <= (state_r == PATCH_ARMED);
      read_valid_r   <= check_read;

      if (arm_req) begin
        count_r <= '0;
      end else if ((state_r == PATCH_CHECK) && (phase_r == AUTH_PHASE_CRC)) begin
        count_r <= count_r + 1'b1;
      end

      if (arm_req) tag_check_r <= required;

      // A tag-checked CRC match shows nothing until the tag result
      if (arm_req) begin
        check_ok_r   <= 1'b0;
        check_fail_r <= 1'b0;
      end else if (result_now) begin
        check_ok_r   <= crc_match && !tag_check_r;
        check_fail_r <= !crc_match;
        crc_calc_r   <= crc_final;
      end else if (tag_result) begin
        check_ok_r   <= tag_pass;
        check_fail_r <= !tag_pass;
      end else if (version_refuse) begin
        check_ok_r   <= 1'b0;
        check_fail_r <= 1'b1;
      end

      if (switch_now) begin
        active_r <= 1'b1;
        bank_r   <= !bank_r;
        flag_r   <= tag_check_r;
      end else if (revert_now) begin
        active_r <= 1'b0;
        flag_r   <= 1'b0;
      end

      // A refused tag or version keeps the table in use, so only the CRC sets fallback
      if (switch_now || revert_now) begin
        fallback_r <= 1'b0;
      end else if (result_now && !crc_match) begin
        fallback_r <= 1'b1;
      end
    end
  end

  // AUTHENTICATION REGISTERS
  // AUTH_FLOOR only rises. An authenticated switch lifts it to the version, which is never below
  // a floor write of the same cycle because floor_ok held.
  assign floor_up_switch = switch_now && tag_check_r && (i_patch_version > floor_r);
  assign floor_up_write  = i_auth_floor_we && (i_auth_floor_wdata > floor_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r       <= 1'b0;
      floor_r      <= '0;
      result_r     <= AUTH_RES_NONE;
      reason_r     <= AUTH_RSN_NONE;
      fail_count_r <= '0;
      key_valid_r  <= 1'b0;
    end else begin
      key_valid_r <= i_auth_key_valid;
      if (i_auth_lock_set) lock_r <= 1'b1;

      if (floor_up_switch) begin
        floor_r <= i_patch_version;
      end else if (floor_up_write) begin
        floor_r <= i_auth_floor_wdata;
      end

      if (arm_req) begin
        result_r <= AUTH_RES_NONE;
      end else if (tag_result && tag_pass) begin
        result_r <= AUTH_RES_PASS;
      end else if (auth_fail) begin
        result_r <= AUTH_RES_FAIL;
      end

      if (auth_fail) begin
        reason_r <= fail_reason;
        if (fail_count_r != FAIL_COUNT_MAX) fail_count_r <= fail_count_r + 1'b1;
      end
    end
  end

  // LOADER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      lane_r <= '0;
    end else if (i_patch_addr_rst) begin
      addr_r <= '0;
      lane_r <= '0;
    end else if (i_patch_addr_we && load_open) begin
      addr_r <= i_patch_addr;
      lane_r <= '0;
    end else if (i_patch_data_we && load_open) begin
      lane_r <= lane_r + 1'b1;
      if (lane_r == LAST_LANE) addr_r <= addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LOAD_LANES - 1; lane++) begin
      if (i_patch_data_we && load_open && (lane_r == LANE_W'(lane))) word_r[lane] <= i_patch_wdata;
    end
  end

  assign load_word = {i_patch_wdata, word_r};

  // BANK PORTS
  // The lookup owns the active bank. The loader, the CRC read and the engine share the other
  // one, and the patch state keeps them to separate phases.
  for (genvar b = 0; b < N_BANK; b++) begin : g_bank
    logic lookup_side;
    assign lookup_side = (bank_r == 1'(unsigned'(b)));

    always_comb begin
      if (lookup_side) begin
        bank_en[b]   = lookup_read;
        bank_we[b]   = 1'b0;
        bank_addr[b] = i_lookup_addr;
      end else begin
        bank_en[b] = load_write || check_read || engine_read;
        bank_we[b] = load_write;
        if (load_write) begin
          bank_addr[b] = addr_r;
        end else if (engine_read) begin
          bank_addr[b] = i_engine_addr;
        end else begin
          bank_addr[b] = count_r[PATCH_ADDR_W-1:0];
        end
      end
    end

    alb_ram_sp #(
        .DEPTH(PATCH_WORDS),
        .WIDTH(PATCH_WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(load_word),
        .o_rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (lookup_read) lookup_bank_r <= bank_r;
  end

  assign o_lookup_word = bank_rdata[lookup_bank_r];

  // CRC
  alb_policy_crc u_crc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (arm_req),
      .i_word_valid(read_valid_r),
      .i_word      (bank_rdata[!bank_r]),
      .o_crc       (crc_state)
  );

  // ENGINE
  assign o_engine_start = (phase_r == AUTH_PHASE_START) && !check_drop;
  assign o_engine_drop = (phase_r == AUTH_PHASE_TAG) && check_drop;
  assign o_engine_word = bank_rdata[!bank_r];

  // OUTPUTS
  assign o_active = lookup_open;
  assign o_fallback = fallback_r;
  assign o_patch_status = '{
          check_fail: check_fail_r,
          check_ok: check_ok_r,
          fallback: fallback_r,
          bank: bank_r,
          active: active_r,
          state: state_r
      };
  assign o_patch_addr = {lane_r, addr_r};
  assign o_patch_crc_calc = crc_calc_r;
  assign o_crc_fail_now = result_now && !crc_match;
  assign o_crc_result = crc_final[EVT_DATA_W-1:0];
  assign o_switch_now = switch_now;
  assign o_switch_bank = !bank_r;
  assign o_revert_now = revert_now;

  assign o_auth_floor = floor_r;
  assign o_tag_locked = (check_busy && tag_check_r) || (arm_req && required);
  assign o_auth_status = '{
          fail_count: fail_count_r,
          reason: reason_r,
          result: result_r,
          flag: flag_r,
          running: (state_r == PATCH_CHECK) && tag_check_r,
          key_valid: key_valid_r,
          lock: lock_r,
          required: i_auth_required || lock_r
      };
  assign o_auth_fail_now = auth_fail;
  assign o_auth_fail_data = {
    (EVT_DATA_W - AUTH_REASON_LSB)'(fail_reason), i_patch_version[AUTH_REASON_LSB-1:0]
  };

  if (RESULT_COUNT < PATCH_WORDS + 3) begin : g_check_too_short
    $error("alb_policy_patch: CRC_CHECK_CYCLES leaves no room for the bank read");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each requester's bank is worked out apart from the port muxes, the check's from the ARM.
  logic              check_bank_r;
  logic [N_BANK-1:0] lookup_hit;
  logic [N_BANK-1:0] side_hit;

  always_ff @(posedge i_clk) begin
    if (arm_req) check_bank_r <= !bank_r;
  end

  for (genvar b = 0; b < N_BANK; b++) begin : g_hit
    assign lookup_hit[b] = lookup_read && (bank_r == 1'(unsigned'(b)));
    assign side_hit[b] = (load_write && (bank_r != 1'(unsigned'(b)))) ||
        ((check_read || engine_read) && (check_bank_r == 1'(unsigned'(b))));
  end

  a_bank_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lookup_hit & side_hit) == '0)
  else $error("policy: lookup and patch port on one bank");

  a_load_check_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(load_write && (check_read || engine_read)))
  else $error("policy: loader write during the check");

  a_crc_engine_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(check_read && engine_read))
  else $error("policy: CRC read and engine read in one cycle");

  logic [CHECK_COUNT_W-1:0] arm_age_r;
  logic                     result_shown;
  logic                     result_shown_r;
  logic                     armed_before_r;
  logic                     switch_before_r;
  logic                     bank_before_r;
  logic                     rst_n_before_r;

  assign result_shown = o_patch_status.check_ok || o_patch_status.check_fail;

  always_ff @(posedge i_clk) begin
    arm_age_r       <= arm_req ? '0 : arm_age_r + 1'b1;
    result_shown_r  <= result_shown;
    armed_before_r  <= (state_r == PATCH_ARMED);
    switch_before_r <= switch_now;
    bank_before_r   <= bank_r;
    rst_n_before_r  <= i_rst_n;
  end

  a_result_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_now |-> arm_age_r == CHECK_COUNT_W'(CRC_CHECK_CYCLES - 3))
  else $error("policy: CRC result not %0d cycles after ARM", CRC_CHECK_CYCLES);

  // Without AUTH the CRC result shows at A+264 as released
  a_result_comes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arm_req && !required ##1 (!i_patch_cancel && !i_patch_revert && !required)
      [* (CRC_CHECK_CYCLES - 2)] |=> result_shown && !result_shown_r)
  else $error("policy: CRC result missing at ARM + %0d", CRC_CHECK_CYCLES);

  a_switch_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    switch_now |-> i_period_bnd && check_ok_r && armed_before_r)
  else $error("policy: bank switch outside a period boundary or without a passed check");

  a_bank_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rst_n_before_r && (bank_r != bank_before_r) |-> switch_before_r)
  else $error("policy: bank changed without a switch");

  a_no_load_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_write |-> !check_busy)
  else $error("policy: loader write while locked");

  // Tag check timing, counted from the ARM pulse in A+1
  localparam int unsigned AUTH_AGE_W = $clog2(AUTH_RESULT_CYCLES + 1);

  logic          [AUTH_AGE_W-1:0] auth_age_r;
  logic                           tag_passed_r;  // the pending switch passed its tag check
  auth_version_t                  floor_before_r;

  always_ff @(posedge i_clk) begin
    if (arm_req) begin
      auth_age_r <= '0;
    end else if (auth_age_r != '1) begin
      auth_age_r <= auth_age_r + 1'b1;
    end
    if (!i_rst_n || arm_req) begin
      tag_passed_r <= 1'b0;
    end else if (tag_result) begin
      tag_passed_r <= i_engine_tag_ok && i_engine_key_ok;
    end
    floor_before_r <= floor_r;
  end

  a_start_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_engine_start |-> auth_age_r == AUTH_AGE_W'(CRC_CHECK_CYCLES - 1))
  else $error("policy: engine start not in ARM + %0d", CRC_CHECK_CYCLES + 1);

  a_tag_result_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_result |-> auth_age_r == AUTH_AGE_W'(AUTH_RESULT_CYCLES - 3))
  else $error("policy: tag result not in ARM + %0d", AUTH_RESULT_CYCLES);

  a_tag_result_comes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_engine_start ##1 !check_drop [* AUTH_ENGINE_CYCLES] |-> tag_result)
  else $error("policy: no engine result %0d cycles after its start", AUTH_ENGINE_CYCLES);

  a_switch_needs_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    switch_now && required |-> tag_check_r && tag_passed_r && floor_ok)
  else $error("policy: switch with AUTH required and no tag pass");

  a_lookup_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_read && required |-> flag_r)
  else $error("policy: lookup of an unauthenticated table with AUTH required");

  a_flag_needs_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    switch_now && tag_check_r |-> tag_passed_r)
  else $error("policy: authenticated flag set without a tag pass");

  a_floor_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rst_n_before_r |-> floor_r >= floor_before_r)
  else $error("policy: AUTH_FLOOR fell");

  a_no_fallback_on_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_result && !revert_now |=> $stable(
      fallback_r
  ))
  else $error("policy: a tag result changed fallback");
`endif

endmodule
