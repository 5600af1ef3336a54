// Droop level reference and output latency checks, bound into alb_droop.
module alb_droop_check
  import alb_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input margin_codes_t                    i_margin_code,
    input droop_cfg_t                       i_cfg,
    input logic                             i_vtrans,
    input logic                             o_stretch,
    input logic                             o_throttle,
    input droop_level_t                     o_level,
    input margin_codes_t                    code_r,
    input logic                             code_valid_r,
    input logic          [DROOP_HOLD_W-1:0] hold_cnt_r
);

  localparam int unsigned REL_W = MARGIN_W + 1;
  localparam int unsigned HOLD_CNT_W = DROOP_HOLD_W + 1;

  // CODE PIPELINE
  margin_codes_t code_q;
  logic          code_valid_q;
  logic          alive_r;

  always_ff @(posedge i_clk) begin
    code_q <= i_margin_code;
    if (!i_rst_n) begin
      code_valid_q <= 1'b0;
      alive_r      <= 1'b0;
    end else begin
      code_valid_q <= 1'b1;
      alive_r      <= 1'b1;
    end
  end

  // RAW LEVEL AND RELEASE
  // Thresholds and the guard select of the compare cycle apply to the code of the cycle before.
  droop_level_t                                                 raw;
  droop_level_t                                                 level_ref_r;
  droop_level_t                                                 release_index;
  logic                                                         release_all;
  margin_t      [N_MARGIN-1:0]                                  margin;
  logic         [N_MARGIN-1:0][N_DROOP_LEVEL-1:0][MARGIN_W-1:0] thresh;

  assign thresh = i_vtrans ? i_cfg.gth : i_cfg.th;
  assign release_index = (level_ref_r == '0) ? '0 : level_ref_r - 1'b1;

  always_comb begin
    raw = '0;
    release_all = (level_ref_r != '0);
    for (int unsigned s = 0; s < N_MARGIN; s++) begin
      margin[s] = margin_t'($countones(code_q[s]));
      for (int unsigned l = 1; l <= N_DROOP_LEVEL; l++) begin
        if (margin[s] < thresh[s][l-1] && droop_level_t'(l) > raw) raw = droop_level_t'(l);
      end
      if (REL_W'(margin[s]) < REL_W'(thresh[s][release_index]) + REL_W'(i_cfg.hyst)) begin
        release_all = 1'b0;
      end
    end
  end

  // REFERENCE LEVEL
  logic [DROOP_HOLD_W-1:0] hold_ref_r;
  logic [  HOLD_CNT_W-1:0] hold_next;
  logic [  HOLD_CNT_W-1:0] hold_need;

  assign hold_next = HOLD_CNT_W'(hold_ref_r) + 1'b1;
  assign hold_need = (i_cfg.hold == '0) ? HOLD_CNT_W'(1) : HOLD_CNT_W'(i_cfg.hold);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_ref_r <= '0;
      hold_ref_r  <= '0;
    end else begin
      hold_ref_r <= '0;
      if (code_valid_q) begin
        if (raw > level_ref_r) begin
          level_ref_r <= raw;
        end else if (release_all) begin
          if (hold_next >= hold_need) level_ref_r <= level_ref_r - 1'b1;
          else hold_ref_r <= DROOP_HOLD_W'(hold_next);
        end
      end
    end
  end

  // CROSSING HISTORY
  droop_level_t raw_q;  // crossing two cycles back
  droop_level_t raw_qq;  // crossing three cycles back
  droop_level_t level_q;
  logic         stretch_q;
  logic         throttle_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_q  <= '0;
      raw_qq <= '0;
    end else begin
      raw_q  <= code_valid_q ? raw : '0;
      raw_qq <= raw_q;
    end
    level_q    <= o_level;
    stretch_q  <= o_stretch;
    throttle_q <= o_throttle;
  end

  // PROPERTIES
  // The first three tie the reference to the unit's own state and let induction close.
  logic ok_code;
  logic ok_hold;
  logic ok_raw_held;
  logic ok_level_ref;
  logic ok_stretch_two;
  logic ok_stretch_no_early;
  logic ok_throttle_three;
  logic ok_throttle_no_early;
  logic ok_stretch_level;
  logic ok_throttle_level;
  logic ok_release_one;

  always_comb begin
    ok_code              = code_valid_r == code_valid_q && (!code_valid_q || code_r == code_q);
    ok_hold              = !alive_r || hold_cnt_r == hold_ref_r;
    ok_raw_held          = !alive_r || level_ref_r >= raw_q;
    ok_level_ref         = !alive_r || o_level == level_ref_r;
    ok_stretch_two       = !alive_r || raw_q == '0 || o_stretch;
    ok_stretch_no_early  = !alive_r || !o_stretch || stretch_q || raw_q != '0;
    ok_throttle_three    = !alive_r || raw_qq < 2'd2 || o_throttle;
    ok_throttle_no_early = !alive_r || !o_throttle || throttle_q || raw_qq >= 2'd2;
    ok_stretch_level     = !alive_r || o_stretch == (o_level != '0);
    ok_throttle_level    = !alive_r || !code_valid_q || o_throttle == (level_q >= 2'd2);
    ok_release_one       = !alive_r || o_level >= level_q || o_level == level_q - 1'b1;
  end

`ifdef FORMAL
  // FORMAL FORM
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      h_code : assert (ok_code);
      h_hold : assert (ok_hold);
      h_raw_held : assert (ok_raw_held);
      f_level_ref : assert (ok_level_ref);
      f_stretch_two : assert (ok_stretch_two);
      f_stretch_no_early : assert (ok_stretch_no_early);
      f_throttle_three : assert (ok_throttle_three);
      f_throttle_no_early : assert (ok_throttle_no_early);
      f_stretch_level : assert (ok_stretch_level);
      f_throttle_level : assert (ok_throttle_level);
      f_release_one : assert (ok_release_one);
    end
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (i_rst_n && alive_r) begin
      c_throttle : cover (o_throttle && !throttle_q);
      c_release : cover (o_level < level_q);
    end
  end
`else
  // SIMULATION FORM
  a_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_code)
  else $error("droop check: input register differs from the sampled code");

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_hold)
  else $error("droop check: hold counter differs from the reference");

  a_raw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_raw_held)
  else $error("droop check: reference level below the crossing two cycles back");

  a_level_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_level_ref)
  else $error("droop check: level differs from the reference");

  a_stretch_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_stretch_two)
  else $error("droop check: stretch missing 2 cycles after a crossing");

  a_stretch_no_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_stretch_no_early)
  else $error("droop check: stretch rose without a crossing 2 cycles earlier");

  a_throttle_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_throttle_three)
  else $error("droop check: throttle missing 3 cycles after a level-2 crossing");

  a_throttle_no_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_throttle_no_early)
  else $error("droop check: throttle rose without a level-2 crossing 3 cycles earlier");

  a_stretch_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_stretch_level)
  else $error("droop check: stretch is not level 1 or above");

  a_throttle_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_throttle_level)
  else $error("droop check: throttle is not the previous level 2 or above");

  a_release_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_release_one)
  else $error("droop check: level released by more than one step");
`endif

endmodule
