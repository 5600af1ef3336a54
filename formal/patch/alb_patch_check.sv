// Judge of the patch unit's authentication rules, built from its ports and bank pins.
module alb_patch_check
  import alb_pkg::*;
#(
    localparam int unsigned N_BANK = 2
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    // requests and strap
    input logic                       i_auth_required,
    input logic                       i_auth_lock_set,
    input logic                       i_patch_arm,
    input logic                       i_patch_cancel,
    input logic                       i_patch_revert,
    // floors and version
    input auth_version_t              i_patch_version,
    input auth_version_t              i_auth_floor_fuse,
    input logic                       i_auth_floor_we,
    input auth_version_t              i_auth_floor_wdata,
    input auth_version_t              o_auth_floor,
    // engine
    input logic                       o_engine_start,
    input logic                       o_engine_drop,
    input logic                       i_engine_done,
    input logic                       i_engine_tag_ok,
    input logic                       i_engine_key_ok,
    // patch state and bank pins
    input patch_status_t              o_patch_status,
    input auth_status_t               o_auth_status,
    input logic                       o_active,
    input logic                       o_switch_now,
    input logic                       o_revert_now,
    input logic          [N_BANK-1:0] bank_en,
    input logic          [N_BANK-1:0] bank_we,
    // internal state, for the helpers only
    input patch_state_e               state_r,
    input auth_phase_e                phase_r,
    input logic                       tag_check_r,
    input logic                       lock_r
);

  // SHADOW STATE
  logic                       lock_q;
  logic                       bank_q;  // bank in use or marked active
  logic                       active_q;
  logic                       flag_q;
  logic                       check_bank_q;  // bank of the latest accepted ARM
  logic                       started_q;  // engine started for this check and not dropped
  logic                       pass_q;  // tag and key pass for this check
  logic          [N_BANK-1:0] written_q;  // bank written since its latest ARM
  auth_version_t              floor_q;

  logic                       required;
  logic                       busy;
  logic                       arm_take;
  logic                       drop_req;
  logic                       engine_pass;
  auth_version_t              write_floor;
  logic                       version_ok;
  logic                       lookup_read;

  // DERIVED
  assign required = i_auth_required || lock_q || i_auth_lock_set;
  assign busy = (o_patch_status.state == PATCH_CHECK) || (o_patch_status.state == PATCH_ARMED);
  assign arm_take = i_patch_arm && !busy;
  assign drop_req = i_patch_cancel || i_patch_revert;
  assign engine_pass = started_q && i_engine_done && i_engine_tag_ok && i_engine_key_ok &&
      !drop_req;
  assign write_floor = i_auth_floor_we ? i_auth_floor_wdata : '0;
  assign version_ok = (i_patch_version >= floor_q) && (i_patch_version >= i_auth_floor_fuse) &&
      (i_patch_version >= write_floor);
  assign lookup_read = bank_en[bank_q];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_q       <= 1'b0;
      bank_q       <= 1'b1;
      active_q     <= 1'b0;
      flag_q       <= 1'b0;
      check_bank_q <= 1'b0;
      started_q    <= 1'b0;
      pass_q       <= 1'b0;
      written_q    <= '1;
      floor_q      <= '0;
    end else begin
      if (i_auth_lock_set) lock_q <= 1'b1;

      for (int unsigned b = 0; b < N_BANK; b++) begin
        if (bank_en[b] && bank_we[b]) written_q[b] <= 1'b1;
      end
      if (arm_take) begin
        check_bank_q       <= !bank_q;
        written_q[!bank_q] <= 1'b0;
      end

      if (o_engine_start) begin
        started_q <= 1'b1;
      end else if (arm_take || drop_req || o_engine_drop || i_engine_done) begin
        started_q <= 1'b0;
      end

      if (arm_take || drop_req) begin
        pass_q <= 1'b0;
      end else if (engine_pass) begin
        pass_q <= 1'b1;
      end

      if (o_switch_now) begin
        bank_q   <= !bank_q;
        active_q <= 1'b1;
        flag_q   <= pass_q;
      end else if (o_revert_now) begin
        active_q <= 1'b0;
        flag_q   <= 1'b0;
      end

      if (o_switch_now && pass_q && (i_patch_version > floor_q)) begin
        floor_q <= i_patch_version;
      end else if (i_auth_floor_we && (i_auth_floor_wdata > floor_q)) begin
        floor_q <= i_auth_floor_wdata;
      end
    end
  end

  // RULES
  logic ok_switch_pass;
  logic ok_switch_clean;
  logic ok_switch_floor;
  logic ok_lookup_flag;
  logic ok_active_flag;
  logic ok_floor;
  logic hold_bank;
  logic hold_active;
  logic hold_flag;
  logic hold_lock;
  logic hold_started;
  logic hold_pass;
  logic hold_check_bank;
  logic hold_clean;
  logic hold_phase;

  always_comb begin
    ok_switch_pass = !(o_switch_now && required) || (pass_q && (check_bank_q == !bank_q));
    ok_switch_clean = !(o_switch_now && required) || !written_q[!bank_q];
    ok_switch_floor = !(o_switch_now && required) || version_ok;
    ok_lookup_flag = !(lookup_read && required) || (active_q && flag_q);
    ok_active_flag = !(o_active && required) || (active_q && flag_q);
    ok_floor = (o_auth_floor == floor_q);
    hold_bank = (o_patch_status.bank == bank_q);
    hold_active = (o_patch_status.active == active_q);
    hold_flag = (o_auth_status.flag == flag_q);
    hold_lock = (lock_r == lock_q);
    hold_started = (started_q == (phase_r == AUTH_PHASE_TAG));
    hold_pass = (!((state_r == PATCH_ARMED) && tag_check_r) || pass_q) &&
        !(pass_q && ((state_r == PATCH_CHECK) || (busy && !tag_check_r)));
    hold_check_bank = !busy || (check_bank_q == !bank_q);
    hold_clean = !busy || !written_q[!bank_q];
    hold_phase = (phase_r == AUTH_PHASE_CRC) || ((state_r == PATCH_CHECK) && tag_check_r);
  end

`ifdef FORMAL
  // FORMAL FORM
  logic first_r = 1'b1;

  always @(posedge i_clk) first_r <= 1'b0;

  always @(posedge i_clk) begin
    if (!first_r && i_rst_n) begin
      f_switch_pass : assert (ok_switch_pass);
      f_switch_clean : assert (ok_switch_clean);
      f_switch_floor : assert (ok_switch_floor);
      f_lookup_flag : assert (ok_lookup_flag);
      f_active_flag : assert (ok_active_flag);
      f_floor : assert (ok_floor);
      h_bank : assert (hold_bank);
      h_active : assert (hold_active);
      h_flag : assert (hold_flag);
      h_lock : assert (hold_lock);
      h_started : assert (hold_started);
      h_pass : assert (hold_pass);
      h_check_bank : assert (hold_check_bank);
      h_clean : assert (hold_clean);
      h_phase : assert (hold_phase);
    end
  end

  // REACHABILITY
  // A refused switch is seen in the cycle after its boundary, once the unit shows the reason.
  logic armed_pass_r;

  always @(posedge i_clk) begin
    armed_pass_r <= i_rst_n && pass_q && !drop_req && !o_switch_now &&
        (o_patch_status.state == PATCH_ARMED);
  end

  always @(posedge i_clk) begin
    if (!first_r && i_rst_n) begin
      c_switch_tag : cover (o_switch_now && required && pass_q);
      c_tag_refused : cover (started_q && i_engine_done && !drop_req && !i_engine_tag_ok);
      c_version_refused :
      cover (armed_pass_r && (o_patch_status.state == PATCH_IDLE) &&
             (o_auth_status.result == AUTH_RES_FAIL) && (o_auth_status.reason == AUTH_RSN_VERSION));
    end
  end
`else
  // SIMULATION FORM
  a_switch_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_switch_pass)
  else $error("patch check: switch with AUTH required and no tag pass for the bank");

  a_switch_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_switch_clean)
  else $error("patch check: switch of a bank written since its ARM");

  a_switch_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_switch_floor)
  else $error("patch check: switch of version %0d below the effective floor", i_patch_version);

  a_lookup_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_lookup_flag)
  else $error("patch check: lookup of a bank whose authenticated flag is clear");

  a_active_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_active_flag)
  else $error("patch check: patch lookup enabled for a bank whose authenticated flag is clear");

  a_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_floor)
  else $error("patch check: AUTH_FLOOR %0d, expected %0d", o_auth_floor, floor_q);

  a_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_bank && hold_active && hold_flag && hold_lock && hold_started && hold_pass &&
      hold_check_bank && hold_clean && hold_phase)
  else $error("patch check: unit state differs from the shadow state");
`endif

endmodule
