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
    output logic                             o_revert_now
);

  localparam int unsigned N_BANK = 2;
  localparam int unsigned LOAD_LANES = PATCH_WORD_W / APB_DATA_W;
  localparam int unsigned LANE_W = $clog2(LOAD_LANES);
  localparam int unsigned CHECK_COUNT_W = $clog2(CRC_CHECK_CYCLES);
  // The ARM pulse shows in A+1 and the counter starts at 0 in A+2, so the result register loads
  // in A+263 and shows in A+264.
  localparam int unsigned RESULT_COUNT = CRC_CHECK_CYCLES - 3;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LOAD_LANES - 1);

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

  // LOADER STATE
  logic [PATCH_ADDR_W-1:0] addr_r;
  logic [LANE_W-1:0] lane_r;
  logic [LOAD_LANES-2:0][APB_DATA_W-1:0] word_r;  // lanes 0 to 2, lane 3 goes straight in

  // REQUESTS
  logic check_busy;
  logic cancel_req;
  logic revert_req;
  logic arm_req;
  logic load_open;
  logic load_write;
  logic check_read;
  logic read_valid_r;
  logic lookup_read;
  logic lookup_bank_r;
  logic result_now;
  logic crc_match;
  logic switch_now;
  logic revert_now;
  logic [CRC_W-1:0] crc_state;
  logic [CRC_W-1:0] crc_final;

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

  assign o_patch_locked = check_busy || arm_req;
  assign load_open = !o_patch_locked;
  assign load_write = i_patch_data_we && load_open && (lane_r == LAST_LANE);
  assign check_read = (state_r == PATCH_CHECK) && (count_r < CHECK_COUNT_W'(PATCH_WORDS));
  assign lookup_read = i_lookup_read && active_r;

  assign crc_final = ~crc_state;
  assign crc_match = (crc_final == i_patch_crc_exp);
  assign result_now = (state_r == PATCH_CHECK) && (count_r == CHECK_COUNT_W'(RESULT_COUNT)) &&
      !cancel_req && !revert_req;
  // A boundary in the cycle the pass first shows (A+264) must not switch, so the switch also
  // needs the pass to have shown in the cycle before.
  assign switch_now = i_period_bnd && (state_r == PATCH_ARMED) && switch_ready_r &&
      !cancel_req && !revert_req;
  assign revert_now = i_period_bnd && !arm_req &&
      (revert_req || ((state_r == PATCH_REVERT) && !cancel_req));

  // NEXT STATE
  always_comb begin
    state_nxt = state_r;
    if (arm_req) begin
      state_nxt = PATCH_CHECK;
    end else if (revert_req) begin
      state_nxt = PATCH_REVERT;
    end else if (cancel_req) begin
      state_nxt = PATCH_IDLE;
    end else if (result_now) begin
      state_nxt = crc_match ? PATCH_ARMED : PATCH_IDLE;
    end else if (switch_now) begin
      state_nxt = PATCH_IDLE;
    end
    if (revert_now) state_nxt = PATCH_IDLE;
  end

  // CHECK AND SWITCH REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= PATCH_IDLE;
      active_r       <= 1'b0;
      bank_r         <= 1'b1;
      fallback_r     <= 1'b0;
      check_ok_r     <= 1'b0;
      check_fail_r   <= 1'b0;
      switch_ready_r <= 1'b0;
      count_r        <= '0;
      crc_calc_r     <= '0;
      read_valid_r   <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      switch_ready_r <= (state_r == PATCH_ARMED);
      read_valid_r   <= check_read;

      if (arm_req) begin
        count_r <= '0;
      end else if (state_r == PATCH_CHECK) begin
        count_r <= count_r + 1'b1;
      end

      if (arm_req) begin
        check_ok_r   <= 1'b0;
        check_fail_r <= 1'b0;
      end else if (result_now) begin
        check_ok_r   <= crc_match;
        check_fail_r <= !crc_match;
        crc_calc_r   <= crc_final;
      end

      if (switch_now) begin
        active_r <= 1'b1;
        bank_r   <= !bank_r;
      end else if (revert_now) begin
        active_r <= 1'b0;
      end

      if (switch_now || revert_now) begin
        fallback_r <= 1'b0;
      end else if (result_now && !crc_match) begin
        fallback_r <= 1'b1;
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
  // The lookup owns the active bank, the loader and the check share the other one.
  for (genvar b = 0; b < N_BANK; b++) begin : g_bank
    logic lookup_side;
    assign lookup_side = (bank_r == 1'(unsigned'(b)));

    always_comb begin
      if (lookup_side) begin
        bank_en[b]   = lookup_read;
        bank_we[b]   = 1'b0;
        bank_addr[b] = i_lookup_addr;
      end else begin
        bank_en[b]   = load_write || check_read;
        bank_we[b]   = load_write;
        bank_addr[b] = load_write ? addr_r : count_r[PATCH_ADDR_W-1:0];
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

  // OUTPUTS
  assign o_active = active_r;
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
        (check_read && (check_bank_r == 1'(unsigned'(b))));
  end

  a_bank_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lookup_hit & side_hit) == '0)
  else $error("policy: lookup and patch port on one bank");

  a_load_check_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_write && check_read))
  else $error("policy: loader write during the check");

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

  a_result_comes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arm_req ##1 (!i_patch_cancel && !i_patch_revert) [* (CRC_CHECK_CYCLES - 2)] |=>
      result_shown && !result_shown_r)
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
`endif

endmodule
