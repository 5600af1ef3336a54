// Proof harness of the hint unit with every input free, at a size the parameters choose.
module alb_hint_formal
  import alb_pkg::*;
#(
    parameter int unsigned ALLOW_CYCLES = 12,
    parameter int unsigned LEAD_W       = 3,
    parameter int unsigned HOLD_W       = 2,
    parameter int unsigned VEC_W        = 16,
    parameter int unsigned CNT_W        = 8
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_hint_valid,
    input logic         [     LEAD_W-1:0] i_hint_lead,
    input logic         [HINT_STEP_W-1:0] i_hint_step,
    input logic                           i_cfg_en,
    input logic         [HINT_STEP_W-1:0] i_cfg_step_min,
    input pstate_t                        i_cfg_pstate_min,
    input logic         [ HINT_PRE_W-1:0] i_cfg_pre,
    input logic         [     HOLD_W-1:0] i_cfg_hold_m1,
    input logic         [HINT_DUTY_W-1:0] i_cfg_duty_max,
    input logic                           i_clk_gate,
    input pstate_t                        i_settled,
    input pstate_t                        i_cmd,
    input droop_level_t                   i_droop_level,
    input logic                           i_cnt_freeze,
    input logic                           i_cnt_clear
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // UNIT
  logic                   pre_stretch;
  logic [HINT_DUTY_W-1:0] allow_left;
  logic [HINT_DUTY_W-1:0] duty_max;

  alb_hint #(
      .ALLOW_CYCLES(ALLOW_CYCLES),
      .LEAD_W      (LEAD_W),
      .HOLD_W      (HOLD_W),
      .VEC_W       (VEC_W),
      .CNT_W       (CNT_W)
  ) u_hint (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hint_valid    (i_hint_valid),
      .i_hint_lead     (i_hint_lead),
      .i_hint_step     (i_hint_step),
      .i_cfg_en        (i_cfg_en),
      .i_cfg_step_min  (i_cfg_step_min),
      .i_cfg_pstate_min(i_cfg_pstate_min),
      .i_cfg_pre       (i_cfg_pre),
      .i_cfg_hold_m1   (i_cfg_hold_m1),
      .i_cfg_duty_max  (i_cfg_duty_max),
      .i_clk_gate      (i_clk_gate),
      .i_settled       (i_settled),
      .i_cmd           (i_cmd),
      .i_droop_level   (i_droop_level),
      .i_cnt_freeze    (i_cnt_freeze),
      .i_cnt_clear     (i_cnt_clear),
      .o_pre_stretch   (pre_stretch),
      .o_allow_left    (allow_left),
      .o_duty_max      (duty_max),
      .o_cnt           (),
      .o_cnt_ovf       (),
      .o_evt           (),
      .o_sts_ovf       (),
      .o_sts_clip      ()
  );

  // JUDGE
  alb_hint_check #(
      .ALLOW_CYCLES(ALLOW_CYCLES),
      .LEAD_W      (LEAD_W),
      .HOLD_W      (HOLD_W)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hint_valid    (i_hint_valid),
      .i_hint_lead     (i_hint_lead),
      .i_hint_step     (i_hint_step),
      .i_cfg_en        (i_cfg_en),
      .i_cfg_step_min  (i_cfg_step_min),
      .i_cfg_pstate_min(i_cfg_pstate_min),
      .i_cfg_pre       (i_cfg_pre),
      .i_cfg_hold_m1   (i_cfg_hold_m1),
      .i_cfg_duty_max  (i_cfg_duty_max),
      .i_clk_gate      (i_clk_gate),
      .i_settled       (i_settled),
      .i_cmd           (i_cmd),
      .o_pre_stretch   (pre_stretch),
      .o_allow_left    (allow_left),
      .o_duty_max      (duty_max)
  );

endmodule
