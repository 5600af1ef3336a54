// Per-cluster power control unit: droop response, decision path, limits and DVFS.
module alb_pcu
  import alb_pkg::*;
#(
    parameter pstate_t BOOT_PSTATE = pstate_t'(BOOT_PSTATE_DEFAULT)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // TIMEBASE
    input  logic          [      GTIME_W-1:0] i_gtime,
    input  logic                              i_gsync,
    input  logic          [INSTANCE_ID_W-1:0] i_instance_id,
    // APB4
    input  logic                              i_psel,
    input  logic                              i_penable,
    input  logic                              i_pwrite,
    input  logic          [   APB_ADDR_W-1:0] i_paddr,
    input  logic          [   APB_DATA_W-1:0] i_pwdata,
    input  logic          [   APB_STRB_W-1:0] i_pstrb,
    input  logic          [              2:0] i_pprot,
    output logic          [   APB_DATA_W-1:0] o_prdata,
    output logic                              o_pready,
    output logic                              o_pslverr,
    output logic                              o_irq,
    // SENSORS AND COUNTERS
    input  margin_codes_t                     i_margin_code,
    input  event_incs_t                       i_event_inc,
    output logic                              o_therm_req,
    input  logic                              i_therm_ack,
    input  temp_t                             i_therm_temp,
    // REGULATOR
    output logic                              o_reg_req,
    output vid_t                              o_reg_vid,
    output tag_t                              o_reg_tag,
    input  logic                              i_reg_ack,
    input  tag_t                              i_reg_ack_tag,
    input  logic                              i_reg_ilim,
    // FLL
    output logic                              o_fll_req,
    output ratio_t                            o_fll_ratio,
    output tag_t                              o_fll_tag,
    input  logic                              i_fll_lock,
    input  tag_t                              i_fll_lock_tag,
    // CLUSTER CONTROL
    output logic                              o_clk_gate,
    output logic                              o_retain,
    output logic                              o_droop_stretch,
    output logic                              o_droop_throttle,
    output logic          [   THROTTLE_W-1:0] o_issue_throttle,
    input  logic                              i_pwr_brake,
    input  logic                              i_work_pend,
    // ISSUE HINTS
    input  issue_hint_t                       i_issue_hint,
    output logic                              o_pre_stretch,
    // BUDGET AND TELEMETRY
    input  logic                              i_budget_valid,
    output logic                              o_budget_ready,
    input  power_t                            i_budget,
    output logic                              o_tel_valid,
    input  logic                              i_tel_ready,
    output tel_rec_t                          o_tel_data,
    // BUDGET BORROWING LINKS
    output link_msg_t                         o_link_w,
    input  link_msg_t                         i_link_w,
    output link_msg_t                         o_link_e,
    input  link_msg_t                         i_link_e,
    // PATCH AUTHENTICATION
    input  auth_key_t                         i_auth_key,
    input  logic                              i_auth_key_valid,
    input  logic                              i_auth_required,
    input  auth_version_t                     i_auth_floor,
    // COMMAND OBSERVATION
    output logic                              o_cmd_valid,
    output pstate_t                           o_cmd_pstate,
    output logic          [     REASON_W-1:0] o_cmd_reason,
    output logic                              o_cmd_emerg,
    output pstate_t                           o_settled_pstate
);

  // SCHEDULE
  logic                             aligned;
  logic          [    PERIOD_W-1:0] period_act;
  logic          [    PERIOD_W-1:0] period_shadow;
  logic                             free_start;
  logic          [      SLOT_CMD:0] slot;
  logic                             slot_period;
  logic                             slot_cap;
  logic                             win_start;
  logic                             xchg;
  logic                             restart;

  // ACTIVE CONFIGURATION
  droop_cfg_t                       droop_cfg;
  est_cfg_t                         est_cfg;
  quant_cfg_t                       quant_cfg;
  policy_cfg_t                      policy_cfg;
  cap_cfg_t                         cap_cfg;
  arb_cfg_t                         arb_cfg;
  dvfs_cfg_t                        dvfs_cfg;
  borrow_cfg_t                      borrow_cfg;
  hint_cfg_t                        hint_cfg;
  trim_cfg_t                        trim_cfg;
  trim_fac_t                        trim_fac;
  visit_cfg_t                       visit_cfg;
  pstate_table_t                    pstate_table;
  logic                             cfg_committed;

  // MEASUREMENTS
  power_t                           p1us;
  power_t                           p10;
  power_t                           p100;
  power_t                           p1ms;
  power_t                           p100b;
  /* verilator lint_off UNUSEDSIGNAL */
  // PPB has no reader here since the cap takes the block error EB.
  power_t                           ppb;
  /* verilator lint_on UNUSEDSIGNAL */
  block_err_t                       block_err;
  pred_table_t                      pp;
  logic                             pp_valid;
  pred_table_t                      tick_pp;  // table of the latest cap tick
  logic                             tick_pp_valid;
  util_t                            util;
  logic                             est_result;
  temp_t                            temp;
  power_t                           budget_pend;
  power_t                           budget_act;
  logic                             alloc_mbox;
  power_t                           eff;
  lease_t                           lease;

  // DECISION PATH
  policy_idx_t                      policy_index;
  pstate_t                          prop;
  logic          [    REASON_W-1:0] prop_reason;
  logic          [  THROTTLE_W-1:0] prop_throttle;
  logic                             fallback;
  pstate_t                          cap_ceil;
  cap_state_t                       cap_state;
  corr_t                            cap_corr;

  // COMMAND AND ACTUATION
  pstate_t                          cmd;
  pstate_t                          cmd_next;
  logic          [    REASON_W-1:0] cmd_reason;
  logic                             cmd_emerg;
  logic                             cmd_valid;
  logic          [     N_LIMIT-1:0] limit_active;
  logic          [     N_LIMIT-1:0] limit_rise;
  droop_level_t                     droop_level;
  logic                             brake_sync;
  pstate_t                          settled;
  logic                             dvfs_busy;
  logic                             vtrans;
  logic                             clk_stretch;

  // VMIN TRIM
  margin_codes_t                    margin_code;
  logic                             margin_code_valid;
  trim_vec_t                        trim_req;
  trim_seq_t                        trim_seq;
  ratio_col_t                       table_ratio;
  trim_stat_t                       trim_stat;
  logic                             trim_freeze;
  logic                             trim_clear;

  // PATCH PORT
  logic                             patch_data_we;
  logic          [  APB_DATA_W-1:0] patch_wdata;
  logic                             patch_addr_we;
  logic          [PATCH_ADDR_W-1:0] patch_addr_wdata;
  logic                             patch_arm;
  logic                             patch_revert;
  logic                             patch_cancel;
  logic                             patch_addr_rst;
  logic          [       CRC_W-1:0] patch_crc_exp;
  logic          [       CRC_W-1:0] patch_crc_calc;
  logic                             patch_locked;
  patch_status_t                    patch_status;
  logic          [PATCH_ADDR_W+1:0] patch_addr;
  auth_version_t                    patch_version;
  auth_tag_t                        patch_tag;
  logic                             auth_lock_set;
  logic                             auth_floor_we;
  auth_version_t                    auth_floor_wdata;
  auth_version_t                    auth_floor;
  logic                             tag_locked;
  auth_status_t                     auth_status;

  // EVENTS AND STATUS
  evt_t          [   N_EVT_SRC-1:0] evt;
  evt_t          [  N_DVFS_EVT-1:0] dvfs_evt;
  logic                             sts_resync;
  logic                             sts_droop;
  logic                             sts_therm_lost;
  logic                             sts_emerg;
  logic                             sts_lock_tmo;
  logic                             sts_parity;
  logic                             sts_crc;
  logic                             sts_switch;
  logic                             sts_auth_fail;
  logic                             sts_tel_drop;
  logic                             sts_link_err;
  logic                             sts_hint_ovf;
  logic                             sts_hint_clip;
  logic          [    STATUS_W-1:0] sts_set;
  logic          [  APB_DATA_W-1:0] live;
  logic          [  TEL_DROP_W-1:0] tel_drops;

  // VISIT COUNTERS
  visit_req_t                       visit_req;
  visit_rsp_t                       visit_rsp;
  logic                             sts_visit_ecc;

  // TIMEBASE AND SCHEDULER
  alb_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_gsync        (i_gsync),
      .i_free_start   (free_start),
      .i_period_shadow(period_shadow),
      .o_aligned      (aligned),
      .o_period_act   (period_act),
      .o_slot         (slot),
      .o_slot_period  (slot_period),
      .o_slot_cap     (slot_cap),
      .o_win_start    (win_start),
      .o_xchg         (xchg),
      .o_restart      (restart),
      .o_evt          (evt[SRC_SCHED]),
      .o_sts_resync   (sts_resync)
  );

  // DROOP RESPONDER
  alb_droop u_droop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_margin_code(i_margin_code),
      .i_cfg        (droop_cfg),
      .i_vtrans     (vtrans),
      .o_stretch    (o_droop_stretch),
      .o_throttle   (o_droop_throttle),
      .o_level      (droop_level),
      .o_evt        (evt[SRC_DROOP]),
      .o_sts_droop  (sts_droop),
      .o_code       (margin_code),
      .o_code_valid (margin_code_valid)
  );

  // ACTIVITY POWER ESTIMATOR
  assign clk_stretch = o_droop_stretch || o_pre_stretch;

  alb_est u_est (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_event_inc  (i_event_inc),
      .i_win_start  (win_start),
      .i_cfg        (est_cfg),
      .i_table      (pstate_table),
      .i_seq        (trim_seq),
      .i_trim_req   (trim_req),
      .i_trim_fac   (trim_fac),
      .i_table_ratio(table_ratio),
      .i_settled    (settled),
      .i_busy       (dvfs_busy),
      .i_gated      (o_clk_gate),
      .i_stretch    (clk_stretch),
      .i_work_pend  (i_work_pend),
      .i_temp       (temp),
      .i_cap_corr   (cap_corr),
      .i_tick_pp    (tick_pp),
      .i_tick_valid (tick_pp_valid),
      .o_p1us       (p1us),
      .o_p10        (p10),
      .o_p100       (p100),
      .o_p1ms       (p1ms),
      .o_util       (util),
      .o_p100b      (p100b),
      .o_ppb        (ppb),
      .o_block_err  (block_err),
      .o_pp         (pp),
      .o_pp_valid   (pp_valid),
      .o_result     (est_result)
  );

  // STATE QUANTIZER
  alb_quant u_quant (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot       (slot),
      .i_slot_period(slot_period),
      .i_cfg        (quant_cfg),
      .i_util       (util),
      .i_temp       (temp),
      .i_p100       (p100),
      .i_budget     (eff),
      .i_settled    (settled),
      .o_index      (policy_index)
  );

  // POLICY ENGINE
  alb_policy u_policy (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot            (slot),
      .i_slot_period     (slot_period),
      .i_cfg             (policy_cfg),
      .i_index           (policy_index),
      .i_settled         (settled),
      .i_work_pend       (i_work_pend),
      .i_patch_data_we   (patch_data_we),
      .i_patch_wdata     (patch_wdata),
      .i_patch_addr_we   (patch_addr_we),
      .i_patch_addr      (patch_addr_wdata),
      .i_patch_arm       (patch_arm),
      .i_patch_revert    (patch_revert),
      .i_patch_cancel    (patch_cancel),
      .i_patch_addr_rst  (patch_addr_rst),
      .i_patch_crc_exp   (patch_crc_exp),
      .o_patch_locked    (patch_locked),
      .o_patch_status    (patch_status),
      .o_patch_addr      (patch_addr),
      .o_patch_crc_calc  (patch_crc_calc),
      .i_auth_required   (i_auth_required),
      .i_auth_key        (i_auth_key),
      .i_auth_key_valid  (i_auth_key_valid),
      .i_auth_floor_fuse (i_auth_floor),
      .i_patch_version   (patch_version),
      .i_patch_tag       (patch_tag),
      .i_auth_lock_set   (auth_lock_set),
      .i_auth_floor_we   (auth_floor_we),
      .i_auth_floor_wdata(auth_floor_wdata),
      .o_auth_floor      (auth_floor),
      .o_tag_locked      (tag_locked),
      .o_auth_status     (auth_status),
      .o_prop            (prop),
      .o_prop_reason     (prop_reason),
      .o_prop_throttle   (prop_throttle),
      .o_fallback        (fallback),
      .o_evt             (evt[SRC_POLICY]),
      .o_sts_parity      (sts_parity),
      .o_sts_crc         (sts_crc),
      .o_sts_switch      (sts_switch),
      .o_sts_auth_fail   (sts_auth_fail)
  );

  // CAP CONTROLLER
  alb_cap u_cap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot      (slot),
      .i_slot_cap  (slot_cap),
      .i_restart   (restart),
      .i_cfg       (cap_cfg),
      .i_budget    (eff),
      .i_pp        (pp),
      .i_pp_valid  (pp_valid),
      .i_block_err (block_err),
      .o_ceil      (cap_ceil),
      .o_state     (cap_state),
      .o_corr      (cap_corr),
      .o_tick_pp   (tick_pp),
      .o_tick_valid(tick_pp_valid)
  );

  // POWER BRAKE SYNCHRONIZER
  alb_sync u_brake_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pwr_brake),
      .o_sync (brake_sync)
  );

  // LIMIT ARBITER
  alb_arb #(
      .BOOT_PSTATE(BOOT_PSTATE)
  ) u_arb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (slot),
      .i_slot_period   (slot_period),
      .i_win_start     (win_start),
      .i_cfg           (arb_cfg),
      .i_table         (pstate_table),
      .i_prop          (prop),
      .i_prop_reason   (prop_reason),
      .i_prop_throttle (prop_throttle),
      .i_cap_ceil      (cap_ceil),
      .i_therm_ack     (i_therm_ack),
      .i_therm_temp    (i_therm_temp),
      .i_reg_ilim      (i_reg_ilim),
      .i_brake         (brake_sync),
      .i_droop_level   (droop_level),
      .i_p1us          (p1us),
      .i_est_result    (est_result),
      .o_therm_req     (o_therm_req),
      .o_temp          (temp),
      .o_cmd           (cmd),
      .o_cmd_next      (cmd_next),
      .o_cmd_reason    (cmd_reason),
      .o_cmd_emerg     (cmd_emerg),
      .o_cmd_valid     (cmd_valid),
      .o_issue_throttle(o_issue_throttle),
      .o_limit_active  (limit_active),
      .o_limit_rise    (limit_rise),
      .o_evt           (evt[SRC_ARB]),
      .o_sts_therm_lost(sts_therm_lost),
      .o_sts_emerg     (sts_emerg)
  );

  // DVFS SEQUENCER
  alb_dvfs #(
      .BOOT_PSTATE(BOOT_PSTATE)
  ) u_dvfs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (dvfs_cfg),
      .i_table       (pstate_table),
      .i_table_commit(cfg_committed),
      .i_brake_pstate(arb_cfg.brake_pstate),
      .i_cmd         (cmd),
      .i_cmd_next    (cmd_next),
      .i_droop_level (droop_level),
      .i_brake       (brake_sync),
      .i_trim        (trim_req),
      .o_reg_req     (o_reg_req),
      .o_reg_vid     (o_reg_vid),
      .o_reg_tag     (o_reg_tag),
      .i_reg_ack     (i_reg_ack),
      .i_reg_ack_tag (i_reg_ack_tag),
      .o_fll_req     (o_fll_req),
      .o_fll_ratio   (o_fll_ratio),
      .o_fll_tag     (o_fll_tag),
      .i_fll_lock    (i_fll_lock),
      .i_fll_lock_tag(i_fll_lock_tag),
      .o_clk_gate    (o_clk_gate),
      .o_retain      (o_retain),
      .o_settled     (settled),
      .o_busy        (dvfs_busy),
      .o_vtrans      (vtrans),
      .o_seq         (trim_seq),
      .o_table_ratio (table_ratio),
      .o_evt         (dvfs_evt),
      .o_sts_lock_tmo(sts_lock_tmo)
  );

  // BUDGET AND TELEMETRY PORT
  alb_btport u_btport (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_budget_valid(i_budget_valid),
      .o_budget_ready(o_budget_ready),
      .i_budget      (i_budget),
      .i_slot        (slot),
      .i_slot_period (slot_period),
      .i_slot_cap    (slot_cap),
      .i_gtime       (i_gtime),
      .i_instance_id (i_instance_id),
      .i_temp        (temp),
      .i_p100        (p100),
      .i_cmd         (cmd),
      .i_cmd_reason  (cmd_reason),
      .i_cmd_emerg   (cmd_emerg),
      .i_settled     (settled),
      .i_cap_ceil    (cap_ceil),
      .i_eff         (eff),
      .i_lease       (lease),
      .o_budget_pend (budget_pend),
      .o_budget_act  (budget_act),
      .o_alloc_mbox  (alloc_mbox),
      .o_tel_valid   (o_tel_valid),
      .i_tel_ready   (i_tel_ready),
      .o_tel_data    (o_tel_data),
      .o_drops       (tel_drops),
      .o_evt         (evt[SRC_BTPORT]),
      .o_sts_tel_drop(sts_tel_drop)
  );

  // BUDGET BORROWING
  logic [N_SIDE-1:0][LINK_DROP_W-1:0] link_drops;

  alb_borrow u_borrow (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_gsync       (i_gsync),
      .i_xchg        (xchg),
      .i_bnd         (slot[0]),
      .i_bnd_cap     (slot_cap),
      .i_restart     (restart),
      .i_cfg         (borrow_cfg),
      .i_cap_en      (cap_cfg.en),
      .i_alloc_pend  (budget_pend),
      .i_alloc       (budget_act),
      .i_alloc_mbox  (alloc_mbox),
      .i_p10         (p10),
      .i_p100        (p100),
      .i_cmd_reason  (cmd_reason),
      .o_link_w      (o_link_w),
      .i_link_w      (i_link_w),
      .o_link_e      (o_link_e),
      .i_link_e      (i_link_e),
      .o_eff         (eff),
      .o_lease       (lease),
      .o_drops       (link_drops),
      .o_evt_lease   (evt[SRC_LEASE]),
      .o_evt_link    (evt[SRC_LINK]),
      .o_sts_link_err(sts_link_err)
  );

  // ISSUE HINTS
  // The unit reads the droop level for its entry counters only and drives nothing back, so
  // the droop path is the same with or without hint traffic.
  logic                        hint_freeze;
  logic                        hint_clear;
  logic      [HINT_DUTY_W-1:0] hint_allow;
  logic      [HINT_DUTY_W-1:0] hint_duty;
  hint_cnt_t [ N_HINT_CNT-1:0] hint_cnt;
  logic      [ N_HINT_CNT-1:0] hint_cnt_ovf;

  alb_hint u_hint (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hint_valid    (i_issue_hint.valid),
      .i_hint_lead     (i_issue_hint.lead),
      .i_hint_step     (i_issue_hint.step),
      .i_cfg_en        (hint_cfg.en),
      .i_cfg_step_min  (hint_cfg.step_min),
      .i_cfg_pstate_min(hint_cfg.pstate_min),
      .i_cfg_pre       (hint_cfg.pre),
      .i_cfg_hold_m1   (hint_cfg.hold_m1),
      .i_cfg_duty_max  (hint_cfg.duty_max),
      .i_clk_gate      (o_clk_gate),
      .i_settled       (settled),
      .i_cmd           (cmd),
      .i_droop_level   (droop_level),
      .i_cnt_freeze    (hint_freeze),
      .i_cnt_clear     (hint_clear),
      .o_pre_stretch   (o_pre_stretch),
      .o_allow_left    (hint_allow),
      .o_duty_max      (hint_duty),
      .o_cnt           (hint_cnt),
      .o_cnt_ovf       (hint_cnt_ovf),
      .o_evt           (evt[SRC_HINT]),
      .o_sts_ovf       (sts_hint_ovf),
      .o_sts_clip      (sts_hint_clip)
  );

  // VMIN TRIM
  // The trim unit reads the droop responder's input register and counts the ones itself,
  // and nothing of it drives the droop path.
  alb_trim u_trim (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (trim_cfg),
      .i_hint_en    (hint_cfg.en),
      .i_duty_max   (hint_cfg.duty_max),
      .i_code       (margin_code),
      .i_code_valid (margin_code_valid),
      .i_droop_level(droop_level),
      .i_pre_stretch(o_pre_stretch),
      .i_win_start  (win_start),
      .i_slot_bnd   (slot[0]),
      .i_slot_cap   (slot_cap),
      .i_slot_cmd   (slot[SLOT_CMD]),
      .i_busy       (dvfs_busy),
      .i_settled    (settled),
      .i_clk_gate   (o_clk_gate),
      .i_seq        (trim_seq),
      .i_cmd        (cmd),
      .i_cmd_reason (cmd_reason),
      .i_stale      (limit_active[LIM_STALE]),
      .i_temp       (temp),
      .i_cnt_freeze (trim_freeze),
      .i_cnt_clear  (trim_clear),
      .o_trim       (trim_req),
      .o_stat       (trim_stat),
      .o_evt        (evt[SRC_TRIM])
  );

  // VISIT COUNTERS
  // The counters read the schedule and the policy and drive only the register file, so the
  // decision path and B+16 are the same with or without them.
  alb_visit u_visit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (slot),
      .i_slot_period   (slot_period),
      .i_gtime         (i_gtime),
      .i_cfg           (visit_cfg),
      .i_index         (policy_index),
      .i_patch_status  (patch_status),
      .i_patch_crc_calc(patch_crc_calc),
      .i_req           (visit_req),
      .o_rsp           (visit_rsp),
      .o_evt           (evt[SRC_VISIT]),
      .o_sts_ecc       (sts_visit_ecc)
  );

  // STATUS SET PULSES
  always_comb begin
    sts_set                         = '0;
    sts_set[STS_PARITY_ERR]         = sts_parity;
    sts_set[STS_CRC_ERR]            = sts_crc;
    sts_set[STS_LOCK_TMO]           = sts_lock_tmo;
    sts_set[STS_TEL_DROP]           = sts_tel_drop;
    sts_set[STS_RESYNC]             = sts_resync;
    sts_set[STS_THERM_LOST]         = sts_therm_lost;
    sts_set[STS_EMERG]              = sts_emerg;
    sts_set[STS_PATCH_SWITCH]       = sts_switch;
    sts_set[STS_DROOP]              = sts_droop;
    sts_set[STS_LINK_ERR]           = sts_link_err;
    sts_set[STS_HINT_OVF]           = sts_hint_ovf;
    sts_set[STS_HINT_CLIP]          = sts_hint_clip;
    sts_set[STS_LIMIT_LSB+:N_LIMIT] = limit_rise;
    sts_set[STS_TRIM_OVF]           = trim_stat.sts_ovf;
    sts_set[STS_TRIM_BACKOFF]       = trim_stat.sts_backoff;
    sts_set[STS_VISIT_ECC]          = sts_visit_ecc;
    sts_set[STS_AUTH_FAIL]          = sts_auth_fail;
  end

  // The registers raise their own commit events inside alb_regs
  assign evt[SRC_REGS] = '0;

  // Sequencer lanes
  assign evt[SRC_DVFS] = dvfs_evt[DVFS_EVT_STEP];
  assign evt[SRC_DVFS_LOCK] = dvfs_evt[DVFS_EVT_LOCK];

  // LIVE STATUS
  always_comb begin
    live        = '0;
    live[3:0]   = cmd;
    live[7:4]   = cmd_reason;
    live[11:8]  = settled;
    live[13:12] = droop_level;
    live[14]    = dvfs_busy;
    live[15]    = fallback;
    live[16]    = aligned;
    live[23:20] = cap_ceil;
    live[31:24] = limit_active;
  end

  // REGISTERS, EVENT LOG AND HISTOGRAMS
  alb_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .i_gtime           (i_gtime),
      .i_instance_id     (i_instance_id),
      .i_slot            (slot),
      .i_slot_period     (slot_period),
      .i_period_act      (period_act),
      .o_period_shadow   (period_shadow),
      .o_free_start      (free_start),
      .o_droop_cfg       (droop_cfg),
      .o_est_cfg         (est_cfg),
      .o_quant_cfg       (quant_cfg),
      .o_policy_cfg      (policy_cfg),
      .o_cap_cfg         (cap_cfg),
      .o_arb_cfg         (arb_cfg),
      .o_dvfs_cfg        (dvfs_cfg),
      .o_borrow_cfg      (borrow_cfg),
      .o_hint_cfg        (hint_cfg),
      .o_trim_cfg        (trim_cfg),
      .o_trim_fac        (trim_fac),
      .o_visit_cfg       (visit_cfg),
      .o_pstate_table    (pstate_table),
      .o_cfg_committed   (cfg_committed),
      .o_patch_data_we   (patch_data_we),
      .o_patch_wdata     (patch_wdata),
      .o_patch_addr_we   (patch_addr_we),
      .o_patch_addr      (patch_addr_wdata),
      .o_patch_arm       (patch_arm),
      .o_patch_revert    (patch_revert),
      .o_patch_cancel    (patch_cancel),
      .o_patch_addr_rst  (patch_addr_rst),
      .o_patch_crc_exp   (patch_crc_exp),
      .i_patch_locked    (patch_locked),
      .i_patch_status    (patch_status),
      .i_patch_addr      (patch_addr),
      .i_patch_crc_calc  (patch_crc_calc),
      .o_patch_version   (patch_version),
      .o_patch_tag       (patch_tag),
      .o_auth_lock_set   (auth_lock_set),
      .o_auth_floor_we   (auth_floor_we),
      .o_auth_floor_wdata(auth_floor_wdata),
      .i_auth_floor      (auth_floor),
      .i_tag_locked      (tag_locked),
      .i_auth_status     (auth_status),
      .i_evt             (evt),
      .i_sts_set         (sts_set),
      .i_live            (live),
      .i_temp            (temp),
      .i_budget_act      (budget_act),
      .i_p1us            (p1us),
      .i_p10             (p10),
      .i_p100            (p100),
      .i_p1ms            (p1ms),
      .i_p100b           (p100b),
      .i_cap_state       (cap_state),
      .i_cap_corr        (cap_corr),
      .i_pp              (pp),
      .i_util            (util),
      .i_tel_drops       (tel_drops),
      .i_eff             (eff),
      .i_lease           (lease),
      .i_link_drops_w    (link_drops[SIDE_W]),
      .i_link_drops_e    (link_drops[SIDE_E]),
      .o_hint_freeze     (hint_freeze),
      .o_hint_clear      (hint_clear),
      .i_hint_allow      (hint_allow),
      .i_hint_duty       (hint_duty),
      .i_hint_cnt        (hint_cnt),
      .i_hint_cnt_ovf    (hint_cnt_ovf),
      .o_trim_freeze     (trim_freeze),
      .o_trim_clear      (trim_clear),
      .i_trim_stat       (trim_stat),
      .i_trim_force      (trim_seq.in_force),
      .o_visit_req       (visit_req),
      .i_visit_rsp       (visit_rsp),
      .i_settled         (settled),
      .i_droop_level     (droop_level),
      .i_issue_throttle  (o_issue_throttle)
  );

  // COMMAND OBSERVATION
  assign o_cmd_valid      = cmd_valid;
  assign o_cmd_pstate     = cmd;
  assign o_cmd_reason     = cmd_reason;
  assign o_cmd_emerg      = cmd_emerg;
  assign o_settled_pstate = settled;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_trim_off_no_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !trim_cfg.en |=> trim_req == '0)
  else $error("requested trim above 0 after TRIM_EN clear");

  a_trim_off_no_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !trim_cfg.en |=> !evt[SRC_TRIM].valid)
  else $error("TRIM_BACKOFF logged with TRIM_EN clear");

  a_trim_low_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trim_req[PSTATE_ACTIVE_MIN-1:0] == '0 && trim_seq.in_force[PSTATE_ACTIVE_MIN-1:0] == '0)
  else $error("P0 or P1 has a trim");
`endif

endmodule
