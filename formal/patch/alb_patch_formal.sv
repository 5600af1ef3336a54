// Proof harness of the patch unit with the register side and the engine's results free.
module alb_patch_formal
  import alb_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_period_bnd,
    input logic                             i_lookup_read,
    input logic          [PATCH_ADDR_W-1:0] i_lookup_addr,
    input logic                             i_patch_data_we,
    input logic          [  APB_DATA_W-1:0] i_patch_wdata,
    input logic                             i_patch_addr_we,
    input logic          [PATCH_ADDR_W-1:0] i_patch_addr,
    input logic                             i_patch_arm,
    input logic                             i_patch_revert,
    input logic                             i_patch_cancel,
    input logic                             i_patch_addr_rst,
    input logic          [       CRC_W-1:0] i_patch_crc_exp,
    input logic                             i_auth_required,
    input logic                             i_auth_key_valid,
    input auth_version_t                    i_auth_floor_fuse,
    input auth_version_t                    i_patch_version,
    input logic                             i_auth_lock_set,
    input logic                             i_auth_floor_we,
    input auth_version_t                    i_auth_floor_wdata,
    input logic                             i_engine_read,
    input logic          [PATCH_ADDR_W-1:0] i_engine_addr,
    input logic                             i_engine_done,
    input logic                             i_engine_tag_ok,
    input logic                             i_engine_key_ok
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // REGISTER FILE
  // The register file refuses a PATCH_VERSION write while the unit reports the tag lock, so the
  // version moves only in a cycle after one without the lock.
  logic          tag_locked;
  logic          locked_before_r;
  auth_version_t version_before_r;

  always_ff @(posedge i_clk) begin
    locked_before_r  <= tag_locked && !init_r;
    version_before_r <= i_patch_version;
  end

  always_comb begin
    if (locked_before_r) assume (i_patch_version == version_before_r);
  end

`ifdef PATCH_COVER
  // COVER SCHEDULE
  // One ARM right after reset with AUTH required, and no other request, load or lookup. The
  // engine's result stays free, so it may come in the first cycle of the tag phase. A tag-checked
  // switch is then about 270 cycles deep, which a free environment does not reach in time.
  localparam int unsigned COUNT_W = 9;
  localparam logic [COUNT_W-1:0] ARM_AT = COUNT_W'(1);

  logic [COUNT_W-1:0] count_r = '0;

  always_ff @(posedge i_clk) begin
    if (count_r != '1) count_r <= count_r + 1'b1;
  end

  always_comb begin
    if (count_r != '0) assume (i_rst_n);
    assume (i_patch_arm == (count_r == ARM_AT));
    assume (!i_patch_cancel && !i_patch_revert);
    assume (!i_patch_data_we && !i_patch_addr_we && !i_patch_addr_rst);
    assume (!i_lookup_read && !i_engine_read);
    assume (i_auth_required && !i_auth_lock_set && !i_auth_floor_we);
  end
`endif

  // UNIT
  logic          [PATCH_WORD_W-1:0] lookup_word;
  logic                             active;
  logic                             fallback;
  logic                             patch_locked;
  patch_status_t                    patch_status;
  logic          [PATCH_ADDR_W+1:0] patch_addr;
  logic          [       CRC_W-1:0] patch_crc_calc;
  logic                             crc_fail_now;
  logic          [  EVT_DATA_W-1:0] crc_result;
  logic                             switch_now;
  logic                             switch_bank;
  logic                             revert_now;
  auth_version_t                    auth_floor;
  auth_status_t                     auth_status;
  logic                             auth_fail_now;
  logic          [  EVT_DATA_W-1:0] auth_fail_data;
  logic                             engine_start;
  logic                             engine_drop;
  logic          [PATCH_WORD_W-1:0] engine_word;

  alb_policy_patch u_patch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_period_bnd      (i_period_bnd),
      .i_lookup_read     (i_lookup_read),
      .i_lookup_addr     (i_lookup_addr),
      .o_lookup_word     (lookup_word),
      .o_active          (active),
      .o_fallback        (fallback),
      .i_patch_data_we   (i_patch_data_we),
      .i_patch_wdata     (i_patch_wdata),
      .i_patch_addr_we   (i_patch_addr_we),
      .i_patch_addr      (i_patch_addr),
      .i_patch_arm       (i_patch_arm),
      .i_patch_revert    (i_patch_revert),
      .i_patch_cancel    (i_patch_cancel),
      .i_patch_addr_rst  (i_patch_addr_rst),
      .i_patch_crc_exp   (i_patch_crc_exp),
      .o_patch_locked    (patch_locked),
      .o_patch_status    (patch_status),
      .o_patch_addr      (patch_addr),
      .o_patch_crc_calc  (patch_crc_calc),
      .o_crc_fail_now    (crc_fail_now),
      .o_crc_result      (crc_result),
      .o_switch_now      (switch_now),
      .o_switch_bank     (switch_bank),
      .o_revert_now      (revert_now),
      .i_auth_required   (i_auth_required),
      .i_auth_key_valid  (i_auth_key_valid),
      .i_auth_floor_fuse (i_auth_floor_fuse),
      .i_patch_version   (i_patch_version),
      .i_auth_lock_set   (i_auth_lock_set),
      .i_auth_floor_we   (i_auth_floor_we),
      .i_auth_floor_wdata(i_auth_floor_wdata),
      .o_auth_floor      (auth_floor),
      .o_tag_locked      (tag_locked),
      .o_auth_status     (auth_status),
      .o_auth_fail_now   (auth_fail_now),
      .o_auth_fail_data  (auth_fail_data),
      .o_engine_start    (engine_start),
      .o_engine_drop     (engine_drop),
      .i_engine_read     (i_engine_read),
      .i_engine_addr     (i_engine_addr),
      .o_engine_word     (engine_word),
      .i_engine_done     (i_engine_done),
      .i_engine_tag_ok   (i_engine_tag_ok),
      .i_engine_key_ok   (i_engine_key_ok)
  );

  // JUDGE
  alb_patch_check u_check (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_auth_required   (i_auth_required),
      .i_auth_lock_set   (i_auth_lock_set),
      .i_patch_arm       (i_patch_arm),
      .i_patch_cancel    (i_patch_cancel),
      .i_patch_revert    (i_patch_revert),
      .i_patch_version   (i_patch_version),
      .i_auth_floor_fuse (i_auth_floor_fuse),
      .i_auth_floor_we   (i_auth_floor_we),
      .i_auth_floor_wdata(i_auth_floor_wdata),
      .o_auth_floor      (auth_floor),
      .o_engine_start    (engine_start),
      .o_engine_drop     (engine_drop),
      .i_engine_done     (i_engine_done),
      .i_engine_tag_ok   (i_engine_tag_ok),
      .i_engine_key_ok   (i_engine_key_ok),
      .o_patch_status    (patch_status),
      .o_auth_status     (auth_status),
      .o_active          (active),
      .o_switch_now      (switch_now),
      .o_revert_now      (revert_now),
      .bank_en           (u_patch.bank_en),
      .bank_we           (u_patch.bank_we),
      .state_r           (u_patch.state_r),
      .phase_r           (u_patch.phase_r),
      .tag_check_r       (u_patch.tag_check_r),
      .lock_r            (u_patch.lock_r)
  );

endmodule
