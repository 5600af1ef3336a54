// Proof harness of the limit arbiter with free inputs.
module alb_arb_formal
  import alb_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [    SLOT_CMD:0] i_slot,
    input  logic                           i_slot_period,
    input  logic                           i_win_start,
    input  arb_cfg_t                       i_cfg,
    input  pstate_table_t                  i_table,
    input  pstate_t                        i_prop,
    input  logic          [  REASON_W-1:0] i_prop_reason,
    input  logic          [THROTTLE_W-1:0] i_prop_throttle,
    input  pstate_t                        i_cap_ceil,
    input  logic                           i_therm_ack,
    input  temp_t                          i_therm_temp,
    input  logic                           i_reg_ilim,
    input  logic                           i_brake,
    input  droop_level_t                   i_droop_level,
    input  power_t                         i_p1us,
    input  logic                           i_est_result,
    output logic                           o_therm_req,
    output temp_t                          o_temp,
    output pstate_t                        o_cmd,
    output pstate_t                        o_cmd_next,
    output logic          [  REASON_W-1:0] o_cmd_reason,
    output logic                           o_cmd_emerg,
    output logic                           o_cmd_valid,
    output logic          [THROTTLE_W-1:0] o_issue_throttle,
    output logic          [   N_LIMIT-1:0] o_limit_active,
    output logic          [   N_LIMIT-1:0] o_limit_rise,
    output evt_t                           o_evt,
    output logic                           o_sts_therm_lost,
    output logic                           o_sts_emerg
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // UNIT
  alb_arb u_arb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (i_slot),
      .i_slot_period   (i_slot_period),
      .i_win_start     (i_win_start),
      .i_cfg           (i_cfg),
      .i_table         (i_table),
      .i_prop          (i_prop),
      .i_prop_reason   (i_prop_reason),
      .i_prop_throttle (i_prop_throttle),
      .i_cap_ceil      (i_cap_ceil),
      .i_therm_ack     (i_therm_ack),
      .i_therm_temp    (i_therm_temp),
      .i_reg_ilim      (i_reg_ilim),
      .i_brake         (i_brake),
      .i_droop_level   (i_droop_level),
      .i_p1us          (i_p1us),
      .i_est_result    (i_est_result),
      .o_therm_req     (o_therm_req),
      .o_temp          (o_temp),
      .o_cmd           (o_cmd),
      .o_cmd_next      (o_cmd_next),
      .o_cmd_reason    (o_cmd_reason),
      .o_cmd_emerg     (o_cmd_emerg),
      .o_cmd_valid     (o_cmd_valid),
      .o_issue_throttle(o_issue_throttle),
      .o_limit_active  (o_limit_active),
      .o_limit_rise    (o_limit_rise),
      .o_evt           (o_evt),
      .o_sts_therm_lost(o_sts_therm_lost),
      .o_sts_emerg     (o_sts_emerg)
  );

endmodule
