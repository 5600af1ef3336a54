// Proof harness of the trim unit with every input free and short counters.
module alb_trim_formal
  import alb_pkg::*;
#(
    parameter int unsigned CNT_W = 8
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input trim_cfg_t                       i_cfg,
    input logic                            i_hint_en,
    input logic          [HINT_DUTY_W-1:0] i_duty_max,
    input margin_codes_t                   i_code,
    input logic                            i_code_valid,
    input droop_level_t                    i_droop_level,
    input logic                            i_pre_stretch,
    input logic                            i_win_start,
    input logic                            i_slot_bnd,
    input logic                            i_slot_cap,
    input logic                            i_slot_cmd,
    input logic                            i_busy,
    input pstate_t                         i_settled,
    input logic                            i_clk_gate,
    input trim_seq_t                       i_seq,
    input pstate_t                         i_cmd,
    input logic          [   REASON_W-1:0] i_cmd_reason,
    input logic                            i_stale,
    input temp_t                           i_temp,
    input logic                            i_cnt_freeze,
    input logic                            i_cnt_clear
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // UNIT
  trim_vec_t  trim;
  trim_stat_t stat;
  evt_t       evt;

  alb_trim #(
      .CNT_W(CNT_W)
  ) u_trim (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_hint_en    (i_hint_en),
      .i_duty_max   (i_duty_max),
      .i_code       (i_code),
      .i_code_valid (i_code_valid),
      .i_droop_level(i_droop_level),
      .i_pre_stretch(i_pre_stretch),
      .i_win_start  (i_win_start),
      .i_slot_bnd   (i_slot_bnd),
      .i_slot_cap   (i_slot_cap),
      .i_slot_cmd   (i_slot_cmd),
      .i_busy       (i_busy),
      .i_settled    (i_settled),
      .i_clk_gate   (i_clk_gate),
      .i_seq        (i_seq),
      .i_cmd        (i_cmd),
      .i_cmd_reason (i_cmd_reason),
      .i_stale      (i_stale),
      .i_temp       (i_temp),
      .i_cnt_freeze (i_cnt_freeze),
      .i_cnt_clear  (i_cnt_clear),
      .o_trim       (trim),
      .o_stat       (stat),
      .o_evt        (evt)
  );

  // JUDGE
  alb_trim_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_droop_level(i_droop_level),
      .i_win_start  (i_win_start),
      .i_slot_bnd   (i_slot_bnd),
      .i_slot_cap   (i_slot_cap),
      .i_slot_cmd   (i_slot_cmd),
      .i_seq        (i_seq),
      .o_trim       (trim),
      .o_stat       (stat),
      .o_evt        (evt)
  );

endmodule
