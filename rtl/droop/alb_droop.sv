// Droop responder: margin popcount, droop level with held release, stretch and throttle.
module alb_droop
  import alb_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  margin_codes_t i_margin_code,
    input  droop_cfg_t    i_cfg,
    input  logic          i_vtrans,
    output logic          o_stretch,
    output logic          o_throttle,
    output droop_level_t  o_level,
    output evt_t          o_evt,
    output logic          o_sts_droop,
    output margin_codes_t o_code,
    output logic          o_code_valid
);

  localparam int unsigned REL_W = MARGIN_W + 1;  // threshold plus hysteresis
  localparam int unsigned HOLD_CNT_W = DROOP_HOLD_W + 1;

  typedef logic [N_DROOP_LEVEL-1:0][MARGIN_W-1:0] thresholds_t;

  function automatic margin_t popcount(input logic [MARGIN_CODE_W-1:0] code);
    logic [15:0][1:0] sum2;
    logic [ 7:0][2:0] sum4;
    logic [ 3:0][3:0] sum8;
    logic [ 1:0][4:0] sum16;
    for (int i = 0; i < 16; i++) sum2[i] = 2'(code[2*i]) + 2'(code[2*i+1]);
    for (int i = 0; i < 8; i++) sum4[i] = 3'(sum2[2*i]) + 3'(sum2[2*i+1]);
    for (int i = 0; i < 4; i++) sum8[i] = 4'(sum4[2*i]) + 4'(sum4[2*i+1]);
    for (int i = 0; i < 2; i++) sum16[i] = 5'(sum8[2*i]) + 5'(sum8[2*i+1]);
    return margin_t'(sum16[0]) + margin_t'(sum16[1]);
  endfunction

  // INPUT REGISTER
  margin_codes_t code_r;
  logic code_valid_r;

  always_ff @(posedge i_clk) begin
    code_r <= i_margin_code;
  end

  // A code sampled while in reset is dropped, so the first code after reset
  // does not compare against stale data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) code_valid_r <= 1'b0;
    else code_valid_r <= 1'b1;
  end

  // The trim unit takes the codes from here and counts them itself
  assign o_code       = code_r;
  assign o_code_valid = code_valid_r;

  // COMPARE
  droop_level_t level_r;
  logic [DROOP_HOLD_W-1:0] hold_cnt_r;

  margin_t [N_MARGIN-1:0] margin;
  thresholds_t [N_MARGIN-1:0] thresh;
  droop_level_t [N_MARGIN-1:0] sensor_level;
  logic [N_MARGIN-1:0][REL_W-1:0] release_thresh;
  logic [N_MARGIN-1:0] sensor_clear;
  droop_level_t raw_level;
  logic release_ok;

  always_comb begin
    raw_level = '0;
    for (int unsigned s = 0; s < N_MARGIN; s++) begin
      margin[s] = popcount(code_r[s]);
      thresh[s] = i_vtrans ? i_cfg.gth[s] : i_cfg.th[s];

      sensor_level[s] = '0;
      for (int unsigned l = 0; l < N_DROOP_LEVEL; l++) begin
        if (margin[s] < thresh[s][l]) sensor_level[s] = droop_level_t'(l + 1);
      end
      if (sensor_level[s] > raw_level) raw_level = sensor_level[s];

      // Release margin against the current level, level 0 never releases
      case (level_r)
        2'd1: release_thresh[s] = REL_W'(thresh[s][0]) + REL_W'(i_cfg.hyst);
        2'd2: release_thresh[s] = REL_W'(thresh[s][1]) + REL_W'(i_cfg.hyst);
        default: release_thresh[s] = REL_W'(thresh[s][2]) + REL_W'(i_cfg.hyst);
      endcase
      sensor_clear[s] = (level_r != '0) && (REL_W'(margin[s]) >= release_thresh[s]);
    end
    release_ok = &sensor_clear;
  end

  // LEVEL AND HOLD COUNTER
  droop_level_t level_nxt;
  logic [DROOP_HOLD_W-1:0] hold_cnt_nxt;
  logic [HOLD_CNT_W-1:0] hold_count;
  logic [HOLD_CNT_W-1:0] hold_limit;

  always_comb begin
    hold_count = HOLD_CNT_W'(hold_cnt_r) + 1'b1;
    hold_limit = (i_cfg.hold == '0) ? HOLD_CNT_W'(1) : HOLD_CNT_W'(i_cfg.hold);
    level_nxt = level_r;
    hold_cnt_nxt = '0;

    if (code_valid_r) begin
      if (raw_level > level_r) begin
        level_nxt = raw_level;
      end else if (release_ok) begin
        if (hold_count >= hold_limit) level_nxt = level_r - 1'b1;
        else hold_cnt_nxt = DROOP_HOLD_W'(hold_count);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r    <= '0;
      hold_cnt_r <= '0;
    end else begin
      level_r    <= level_nxt;
      hold_cnt_r <= hold_cnt_nxt;
    end
  end

  // OUTPUTS
  logic stretch_r;
  logic throttle_r;
  evt_t evt_r;
  logic sts_droop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stretch_r   <= 1'b0;
      throttle_r  <= 1'b0;
      evt_r       <= '0;
      sts_droop_r <= 1'b0;
    end else begin
      stretch_r   <= level_nxt != '0;
      throttle_r  <= level_r >= droop_level_t'(2);
      evt_r.valid <= level_nxt != level_r;
      evt_r.code  <= EVT_DROOP;
      evt_r.data  <= EVT_DATA_W'(level_nxt);
      sts_droop_r <= (level_r == '0) && (level_nxt != '0);
    end
  end

  assign o_stretch   = stretch_r;
  assign o_throttle  = throttle_r;
  assign o_level     = level_r;
  assign o_evt       = evt_r;
  assign o_sts_droop = sts_droop_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow of the input pipeline, levels taken straight from the code
  margin_codes_t shadow_code_r;
  logic shadow_valid_r;
  droop_level_t shadow_raw;
  droop_level_t shadow_raw_r;
  droop_level_t shadow_raw_q;
  logic alive_r;

  always_comb begin
    shadow_raw = '0;
    for (int unsigned s = 0; s < N_MARGIN; s++) begin
      for (int unsigned l = N_DROOP_LEVEL; l >= 1; l--) begin
        if (margin_t'($countones(
                shadow_code_r[s]
            )) < (i_vtrans ? i_cfg.gth[s][l-1] : i_cfg.th[s][l-1]) && l > shadow_raw)
          shadow_raw = droop_level_t'(l);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    shadow_code_r <= i_margin_code;
    if (!i_rst_n) begin
      shadow_valid_r <= 1'b0;
      shadow_raw_r   <= '0;
      shadow_raw_q   <= '0;
      alive_r        <= 1'b0;
    end else begin
      shadow_valid_r <= 1'b1;
      shadow_raw_r   <= shadow_valid_r ? shadow_raw : '0;
      shadow_raw_q   <= shadow_raw_r;
      alive_r        <= 1'b1;
    end
  end

  a_stretch_in_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_raw_r >= 1 |-> o_stretch)
  else $error("droop: stretch missing 2 cycles after a crossing");

  a_stretch_no_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r && o_stretch && !$past(
      o_stretch
  ) |-> shadow_raw_r >= 1)
  else $error("droop: stretch rose without a crossing 2 cycles earlier");

  a_throttle_in_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_raw_q >= 2 |-> o_throttle)
  else $error("droop: throttle missing 3 cycles after a crossing");

  a_throttle_no_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r && o_throttle && !$past(
      o_throttle
  ) |-> shadow_raw_q >= 2)
  else $error("droop: throttle rose without a level-2 crossing 3 cycles earlier");

  a_release_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r && level_r < $past(
      level_r
  ) |-> level_r == $past(
      level_r
  ) - 1'b1)
  else $error("droop: level released by more than one step");

  // The trim unit sees exactly the code the responder compares, one cycle late
  a_code_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shadow_valid_r |-> o_code_valid && o_code == shadow_code_r)
  else $error("droop: code port differs from the code presented the cycle before");
`endif

endmodule
