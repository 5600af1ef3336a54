// Proof harness of the sequencer with free commands, handshakes, table and trims.
module alb_dvfs_formal
  import alb_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  dvfs_cfg_t                      i_cfg,
    input  pstate_table_t                  i_table,
    input  logic                           i_table_commit,
    input  pstate_t                        i_brake_pstate,
    input  pstate_t                        i_cmd,
    input  pstate_t                        i_cmd_next,
    input  droop_level_t                   i_droop_level,
    input  logic                           i_brake,
    input  trim_vec_t                      i_trim,
    input  logic                           i_reg_ack,
    input  tag_t                           i_reg_ack_tag,
    input  logic                           i_fll_lock,
    input  tag_t                           i_fll_lock_tag,
    output logic                           o_reg_req,
    output vid_t                           o_reg_vid,
    output tag_t                           o_reg_tag,
    output logic                           o_fll_req,
    output ratio_t                         o_fll_ratio,
    output tag_t                           o_fll_tag,
    output logic                           o_clk_gate,
    output logic                           o_retain,
    output pstate_t                        o_settled,
    output logic                           o_busy,
    output logic                           o_vtrans,
    output evt_t          [N_DVFS_EVT-1:0] o_evt,
    output logic                           o_sts_lock_tmo,
    output trim_seq_t                      o_seq
);

  // RESET
  // The initial value holds reset in the first cycle of every trace.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // ORDERED TABLE
  // Only a table with VID and ratio non-decreasing from P0 to P15 is ever committed.
  always_comb begin
    for (int unsigned p = 1; p < N_PSTATE; p++) begin
      assume (i_table[p].vid >= i_table[p-1].vid && i_table[p].ratio >= i_table[p-1].ratio);
    end
  end

  // TRIMS WITHIN THEIR BOUNDS
  // The trim unit keeps every trim at or below its bound, so never above the VID of the
  // sequencer's copy, and P0 and P1 untrimmed. Any other sequence of trims is allowed.
  always_comb begin
    assume (i_trim[0] == '0 && i_trim[1] == '0);
    for (int unsigned p = 2; p < N_PSTATE; p++) begin
      assume (i_trim[p] <= o_seq.vid[p]);
    end
  end

  // CONFIGURATION CHANGES ONLY AT A COMMIT
  pstate_table_t table_q;
  dvfs_cfg_t     cfg_q;
  logic          rst_n_q;

  always_ff @(posedge i_clk) begin
    table_q <= i_table;
    cfg_q   <= i_cfg;
    rst_n_q <= i_rst_n;
  end

  always_comb begin
    if (!init_r && rst_n_q && !i_table_commit) assume (i_table == table_q && i_cfg == cfg_q);
  end

  // UNIT
  alb_dvfs u_dvfs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_table       (i_table),
      .i_table_commit(i_table_commit),
      .i_brake_pstate(i_brake_pstate),
      .i_cmd         (i_cmd),
      .i_cmd_next    (i_cmd_next),
      .i_droop_level (i_droop_level),
      .i_brake       (i_brake),
      .i_trim        (i_trim),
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
      .o_settled     (o_settled),
      .o_busy        (o_busy),
      .o_vtrans      (o_vtrans),
      .o_evt         (o_evt),
      .o_sts_lock_tmo(o_sts_lock_tmo),
      .o_seq         (o_seq)
  );

endmodule
