// Shadow and active configuration copies with the period-boundary commit.
module alb_regs_cfg
  import alb_pkg::*;
#(
    localparam int unsigned IDX_W = APB_ADDR_W - 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [     IDX_W-1:0] i_dec_index,
    output logic                           o_dec_hit,
    input  logic          [     IDX_W-1:0] i_index,
    input  logic                           i_we,
    input  logic          [APB_DATA_W-1:0] i_wdata,
    input  logic          [APB_DATA_W-1:0] i_wmask,
    output logic          [APB_DATA_W-1:0] o_rdata,
    input  logic                           i_commit,
    output logic                           o_cfg_err,
    output logic                           o_committed,
    output evt_t                           o_evt,
    output droop_cfg_t                     o_droop_cfg,
    output est_cfg_t                       o_est_cfg,
    output quant_cfg_t                     o_quant_cfg,
    output policy_cfg_t                    o_policy_cfg,
    output cap_cfg_t                       o_cap_cfg,
    output arb_cfg_t                       o_arb_cfg,
    output dvfs_cfg_t                      o_dvfs_cfg,
    output borrow_cfg_t                    o_borrow_cfg,
    output hint_cfg_t                      o_hint_cfg,
    output trim_cfg_t                      o_trim_cfg,
    output trim_fac_t                      o_trim_fac,
    output visit_cfg_t                     o_visit_cfg,
    output pstate_table_t                  o_pstate_table
);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  // WORD INDICES
  localparam idx_t IdxPolicyCfg = idx_t'('h080 >> 2);
  localparam idx_t IdxQosFloor = idx_t'('h084 >> 2);
  localparam idx_t IdxCapCfg = idx_t'('h088 >> 2);
  localparam idx_t IdxCapGain = idx_t'('h08C >> 2);
  localparam idx_t IdxThermTemp = idx_t'('h090 >> 2);
  localparam idx_t IdxThermCfg = idx_t'('h094 >> 2);
  localparam idx_t IdxIlimCfg = idx_t'('h098 >> 2);
  localparam idx_t IdxPeakCfg = idx_t'('h09C >> 2);
  localparam idx_t IdxLimitCfg = idx_t'('h0A0 >> 2);
  localparam idx_t IdxDvfsCfg = idx_t'('h0A4 >> 2);
  localparam idx_t IdxDvfsLock = idx_t'('h0A8 >> 2);
  localparam idx_t IdxDroopRel = idx_t'('h0B0 >> 2);
  localparam idx_t IdxBorrowCfg = idx_t'('h0B4 >> 2);
  localparam idx_t IdxBorrowReq = idx_t'('h0B8 >> 2);
  localparam idx_t IdxLendCfg = idx_t'('h0BC >> 2);
  localparam idx_t IdxDroopTh = idx_t'('h0C0 >> 2);
  localparam idx_t IdxDroopGth = idx_t'('h0D0 >> 2);
  localparam idx_t IdxHintCfg = idx_t'('h0E0 >> 2);
  localparam idx_t IdxHintDuty = idx_t'('h0E4 >> 2);
  localparam idx_t IdxTrimCfg = idx_t'('h0E8 >> 2);
  localparam idx_t IdxTrimCfg2 = idx_t'('h0EC >> 2);
  localparam idx_t IdxTrimTarget = idx_t'('h0F0 >> 2);
  localparam idx_t IdxVisitCfg = idx_t'('h0FC >> 2);

  localparam int unsigned N_SINGLE_WORDS = 16;  // 0x080 to 0x0BC
  localparam int unsigned N_HINT_TRIM_WORDS = 5;  // 0x0E0 to 0x0F0

  // RESET VALUES
  function automatic droop_cfg_t droop_reset();
    droop_cfg_t c;
    for (int unsigned s = 0; s < N_MARGIN; s++) begin
      c.th[s][0]  = margin_t'(20);
      c.th[s][1]  = margin_t'(16);
      c.th[s][2]  = margin_t'(12);
      c.gth[s][0] = margin_t'(22);
      c.gth[s][1] = margin_t'(18);
      c.gth[s][2] = margin_t'(14);
    end
    c.hyst = margin_t'(2);
    c.hold = DROOP_HOLD_W'(64);
    return c;
  endfunction

  localparam droop_cfg_t DROOP_RESET = droop_reset();
  localparam policy_cfg_t POLICY_RESET = '{
      policy_min: pstate_t'(1),
      safe_pstate: pstate_t'(2),
      safe_throttle: '0
  };
  localparam cap_cfg_t CAP_RESET = '{
      en: 1'b1,
      kp: GAIN_W'(8192),
      ki: GAIN_W'(26214),
      eshift: 4'd8
  };
  localparam arb_cfg_t ARB_RESET = '{
      qos_floor: pstate_t'(0),
      throt_temp: temp_t'(1520),
      trip_temp: temp_t'(1680),
      therm_hyst: temp_t'(32),
      throt_pstate: pstate_t'(8),
      trip_pstate: pstate_t'(2),
      ilim_pstate: pstate_t'(6),
      ilim_hold: 16'd4000,
      peak_power: power_t'(60000),
      peak_pstate: pstate_t'(10),
      vmax: vid_t'(255),
      stale_periods: 4'd3,
      stale_pstate: pstate_t'(4),
      brake_pstate: pstate_t'(2),
      droop_pstate: pstate_t'(5)
  };
  localparam dvfs_cfg_t DVFS_RESET = '{
      slew_cps: 8'd4,
      settle_margin: 16'd40,
      lock_timeout: 16'd2000
  };
  localparam borrow_cfg_t BORROW_RESET = '0;
  localparam hint_cfg_t HINT_RESET = '{
      en: 1'b0,
      step_min: HINT_STEP_W'(8),
      pstate_min: pstate_t'(8),
      pre: HINT_PRE_W'(8),
      hold_m1: HINT_HOLD_W'(7),
      duty_max: HINT_DUTY_W'(80)
  };
  localparam trim_cfg_t TRIM_RESET = '{
      en: 1'b0,
      mask: '1,
      max: trim_t'(15),
      backoff: trim_t'(2),
      vid_min: vid_t'(100),
      clean: TRIM_CLEAN_W'(50),
      blank: TRIM_BLANK_W'(2),
      up_hyst: TRIM_HYST_W'(2),
      temp_band: temp_t'(160),
      holdoff: TRIM_HOLD_W'(100),
      target: '{default: margin_t'(26)}
  };
  localparam visit_cfg_t VISIT_RESET = '0;

  // SHADOW AND ACTIVE COPIES
  droop_cfg_t droop_sh_r, droop_sh_nxt, droop_act_r;
  policy_cfg_t policy_sh_r, policy_sh_nxt, policy_act_r;
  cap_cfg_t cap_sh_r, cap_sh_nxt, cap_act_r;
  arb_cfg_t arb_sh_r, arb_sh_nxt, arb_act_r;
  dvfs_cfg_t dvfs_sh_r, dvfs_sh_nxt, dvfs_act_r;
  borrow_cfg_t borrow_sh_r, borrow_sh_nxt, borrow_act_r;
  hint_cfg_t hint_sh_r, hint_sh_nxt, hint_act_r;
  trim_cfg_t trim_sh_r, trim_sh_nxt, trim_act_r;
  visit_cfg_t visit_sh_r, visit_sh_nxt, visit_act_r;

  logic        order_ok;
  logic        tables_dec_hit;
  logic        tables_hit;
  word_t       tables_rdata;
  logic        target_ok;
  logic        check_ok;
  logic        commit_ok;
  logic        committed_r;
  evt_t        evt_r;
  word_t       image;
  word_t       wword;
  logic  [1:0] sub;

  // ADDRESS MAP
  function automatic logic in_block(idx_t index, idx_t base, int unsigned count);
    return (index >= base) && (int'(index) < int'(base) + int'(count));
  endfunction

  function automatic logic cfg_hit(idx_t index);
    return in_block(index, IdxPolicyCfg, N_SINGLE_WORDS) ||
        in_block(index, IdxDroopTh, 2 * N_MARGIN) ||
        in_block(index, IdxHintCfg, N_HINT_TRIM_WORDS) || (index == IdxVisitCfg);
  endfunction

  assign o_dec_hit = cfg_hit(i_dec_index) || tables_dec_hit;

  // READ IMAGE
  always_comb begin
    image = '0;
    sub   = '0;
    case (i_index)
      IdxPolicyCfg:
      image[9:0] = {policy_sh_r.safe_throttle, policy_sh_r.safe_pstate, policy_sh_r.policy_min};
      IdxQosFloor: image[3:0] = arb_sh_r.qos_floor;
      IdxCapCfg: begin
        image[0]   = cap_sh_r.en;
        image[7:4] = cap_sh_r.eshift;
      end
      IdxCapGain: image = {cap_sh_r.ki, cap_sh_r.kp};
      IdxThermTemp: begin
        image[11:0]  = arb_sh_r.throt_temp;
        image[27:16] = arb_sh_r.trip_temp;
      end
      IdxThermCfg: begin
        image[11:0]  = arb_sh_r.therm_hyst;
        image[19:16] = arb_sh_r.throt_pstate;
        image[23:20] = arb_sh_r.trip_pstate;
        image[27:24] = arb_sh_r.stale_periods;
        image[31:28] = arb_sh_r.stale_pstate;
      end
      IdxIlimCfg: begin
        image[3:0]   = arb_sh_r.ilim_pstate;
        image[31:16] = arb_sh_r.ilim_hold;
      end
      IdxPeakCfg: begin
        image[19:0]  = arb_sh_r.peak_power;
        image[27:24] = arb_sh_r.peak_pstate;
      end
      IdxLimitCfg: image[15:0] = {arb_sh_r.droop_pstate, arb_sh_r.brake_pstate, arb_sh_r.vmax};
      IdxDvfsCfg: begin
        image[7:0]   = dvfs_sh_r.slew_cps;
        image[31:16] = dvfs_sh_r.settle_margin;
      end
      IdxDvfsLock: image[15:0] = dvfs_sh_r.lock_timeout;
      IdxDroopRel: begin
        image[5:0]   = droop_sh_r.hyst;
        image[31:16] = droop_sh_r.hold;
      end
      IdxBorrowCfg: begin
        image[3:0] = {
          borrow_sh_r.east_en, borrow_sh_r.west_en, borrow_sh_r.lend_en, borrow_sh_r.borrow_en
        };
      end
      IdxBorrowReq: image = {borrow_sh_r.hyst, borrow_sh_r.req};
      IdxLendCfg: image = {borrow_sh_r.lend_max, borrow_sh_r.lend_margin};
      IdxHintCfg: begin
        image[0]     = hint_sh_r.en;
        image[7:4]   = hint_sh_r.step_min;
        image[11:8]  = hint_sh_r.pstate_min;
        image[15:12] = hint_sh_r.pre;
        image[20:16] = hint_sh_r.hold_m1;
      end
      IdxHintDuty: image[HINT_DUTY_W-1:0] = hint_sh_r.duty_max;
      IdxTrimCfg: begin
        image[0]     = trim_sh_r.en;
        image[7:4]   = trim_sh_r.mask;
        image[11:8]  = trim_sh_r.max;
        image[15:12] = trim_sh_r.backoff;
        image[23:16] = trim_sh_r.vid_min;
        image[31:24] = trim_sh_r.clean;
      end
      IdxTrimCfg2: begin
        image[3:0]   = trim_sh_r.blank;
        image[8:4]   = trim_sh_r.up_hyst;
        image[23:12] = trim_sh_r.temp_band;
        image[31:24] = trim_sh_r.holdoff;
      end
      IdxTrimTarget: begin
        image[5:0]   = trim_sh_r.target[0];
        image[13:8]  = trim_sh_r.target[1];
        image[21:16] = trim_sh_r.target[2];
        image[29:24] = trim_sh_r.target[3];
      end
      IdxVisitCfg: image[0] = visit_sh_r.en;
      default: begin
        if (in_block(i_index, IdxDroopTh, N_MARGIN)) begin
          sub          = 2'(i_index - IdxDroopTh);
          image[5:0]   = droop_sh_r.th[sub[1:0]][0];
          image[13:8]  = droop_sh_r.th[sub[1:0]][1];
          image[21:16] = droop_sh_r.th[sub[1:0]][2];
        end else if (in_block(i_index, IdxDroopGth, N_MARGIN)) begin
          sub          = 2'(i_index - IdxDroopGth);
          image[5:0]   = droop_sh_r.gth[sub[1:0]][0];
          image[13:8]  = droop_sh_r.gth[sub[1:0]][1];
          image[21:16] = droop_sh_r.gth[sub[1:0]][2];
        end
      end
    endcase
  end

  assign o_rdata = tables_hit ? tables_rdata : image;

  // SHADOW WRITE
  assign wword   = (image & ~i_wmask) | (i_wdata & i_wmask);

  always_comb begin
    droop_sh_nxt  = droop_sh_r;
    policy_sh_nxt = policy_sh_r;
    cap_sh_nxt    = cap_sh_r;
    arb_sh_nxt    = arb_sh_r;
    dvfs_sh_nxt   = dvfs_sh_r;
    borrow_sh_nxt = borrow_sh_r;
    hint_sh_nxt   = hint_sh_r;
    trim_sh_nxt   = trim_sh_r;
    visit_sh_nxt  = visit_sh_r;
    if (i_we) begin
      case (i_index)
        IdxPolicyCfg: begin
          policy_sh_nxt.policy_min    = wword[3:0];
          policy_sh_nxt.safe_pstate   = wword[7:4];
          policy_sh_nxt.safe_throttle = wword[9:8];
        end
        IdxQosFloor: arb_sh_nxt.qos_floor = wword[3:0];
        IdxCapCfg: begin
          cap_sh_nxt.en     = wword[0];
          cap_sh_nxt.eshift = wword[7:4];
        end
        IdxCapGain: begin
          cap_sh_nxt.kp = signed'(wword[15:0]);
          cap_sh_nxt.ki = signed'(wword[31:16]);
        end
        IdxThermTemp: begin
          arb_sh_nxt.throt_temp = wword[11:0];
          arb_sh_nxt.trip_temp  = wword[27:16];
        end
        IdxThermCfg: begin
          arb_sh_nxt.therm_hyst    = wword[11:0];
          arb_sh_nxt.throt_pstate  = wword[19:16];
          arb_sh_nxt.trip_pstate   = wword[23:20];
          arb_sh_nxt.stale_periods = wword[27:24];
          arb_sh_nxt.stale_pstate  = wword[31:28];
        end
        IdxIlimCfg: begin
          arb_sh_nxt.ilim_pstate = wword[3:0];
          arb_sh_nxt.ilim_hold   = wword[31:16];
        end
        IdxPeakCfg: begin
          arb_sh_nxt.peak_power  = wword[19:0];
          arb_sh_nxt.peak_pstate = wword[27:24];
        end
        IdxLimitCfg: begin
          arb_sh_nxt.vmax         = wword[7:0];
          arb_sh_nxt.brake_pstate = wword[11:8];
          arb_sh_nxt.droop_pstate = wword[15:12];
        end
        IdxDvfsCfg: begin
          dvfs_sh_nxt.slew_cps      = wword[7:0];
          dvfs_sh_nxt.settle_margin = wword[31:16];
        end
        IdxDvfsLock: dvfs_sh_nxt.lock_timeout = wword[15:0];
        IdxDroopRel: begin
          droop_sh_nxt.hyst = wword[5:0];
          droop_sh_nxt.hold = wword[31:16];
        end
        IdxBorrowCfg: begin
          borrow_sh_nxt.borrow_en = wword[0];
          borrow_sh_nxt.lend_en   = wword[1];
          borrow_sh_nxt.west_en   = wword[2];
          borrow_sh_nxt.east_en   = wword[3];
        end
        IdxBorrowReq: begin
          borrow_sh_nxt.req  = wword[15:0];
          borrow_sh_nxt.hyst = wword[31:16];
        end
        IdxLendCfg: begin
          borrow_sh_nxt.lend_margin = wword[15:0];
          borrow_sh_nxt.lend_max    = wword[31:16];
        end
        IdxHintCfg: begin
          hint_sh_nxt.en         = wword[0];
          hint_sh_nxt.step_min   = wword[7:4];
          hint_sh_nxt.pstate_min = wword[11:8];
          hint_sh_nxt.pre        = wword[15:12];
          hint_sh_nxt.hold_m1    = wword[20:16];
        end
        IdxHintDuty: hint_sh_nxt.duty_max = wword[HINT_DUTY_W-1:0];
        IdxTrimCfg: begin
          trim_sh_nxt.en      = wword[0];
          trim_sh_nxt.mask    = wword[7:4];
          trim_sh_nxt.max     = wword[11:8];
          trim_sh_nxt.backoff = wword[15:12];
          trim_sh_nxt.vid_min = wword[23:16];
          trim_sh_nxt.clean   = wword[31:24];
        end
        IdxTrimCfg2: begin
          trim_sh_nxt.blank     = wword[3:0];
          trim_sh_nxt.up_hyst   = wword[8:4];
          trim_sh_nxt.temp_band = wword[23:12];
          trim_sh_nxt.holdoff   = wword[31:24];
        end
        IdxTrimTarget: begin
          trim_sh_nxt.target[0] = wword[5:0];
          trim_sh_nxt.target[1] = wword[13:8];
          trim_sh_nxt.target[2] = wword[21:16];
          trim_sh_nxt.target[3] = wword[29:24];
        end
        IdxVisitCfg: visit_sh_nxt.en = wword[0];
        default: begin
          if (in_block(i_index, IdxDroopTh, N_MARGIN)) begin
            droop_sh_nxt.th[sub[1:0]][0] = wword[5:0];
            droop_sh_nxt.th[sub[1:0]][1] = wword[13:8];
            droop_sh_nxt.th[sub[1:0]][2] = wword[21:16];
          end else if (in_block(i_index, IdxDroopGth, N_MARGIN)) begin
            droop_sh_nxt.gth[sub[1:0]][0] = wword[5:0];
            droop_sh_nxt.gth[sub[1:0]][1] = wword[13:8];
            droop_sh_nxt.gth[sub[1:0]][2] = wword[21:16];
          end
        end
      endcase
    end
  end

  // TABLES
  alb_regs_cfg_tables u_tables (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dec_index   (i_dec_index),
      .o_dec_hit     (tables_dec_hit),
      .i_index       (i_index),
      .o_hit         (tables_hit),
      .i_we          (i_we && tables_hit),
      .i_wdata       (i_wdata),
      .i_wmask       (i_wmask),
      .o_rdata       (tables_rdata),
      .i_commit      (commit_ok),
      .o_order_ok    (order_ok),
      .o_est_cfg     (o_est_cfg),
      .o_quant_cfg   (o_quant_cfg),
      .o_trim_fac    (o_trim_fac),
      .o_pstate_table(o_pstate_table)
  );

  // TRIM TARGET CHECK
  // A masked-in target must stay above the level-1 guard threshold plus the
  // release hysteresis, or every downward trim step would trip the guard set.
  always_comb begin
    target_ok = !(trim_sh_r.en && (trim_sh_r.mask == '0));
    for (int unsigned s = 0; s < N_MARGIN; s++) begin
      if (trim_sh_r.en && trim_sh_r.mask[s] &&
          ({1'b0, trim_sh_r.target[s]} <= {1'b0, droop_sh_r.gth[s][0]} + {1'b0, droop_sh_r.hyst}))
        target_ok = 1'b0;
    end
  end

  assign check_ok  = order_ok && target_ok;
  assign commit_ok = i_commit && check_ok;
  assign o_cfg_err = i_commit && !check_ok;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      droop_sh_r   <= DROOP_RESET;
      policy_sh_r  <= POLICY_RESET;
      cap_sh_r     <= CAP_RESET;
      arb_sh_r     <= ARB_RESET;
      dvfs_sh_r    <= DVFS_RESET;
      borrow_sh_r  <= BORROW_RESET;
      hint_sh_r    <= HINT_RESET;
      trim_sh_r    <= TRIM_RESET;
      visit_sh_r   <= VISIT_RESET;
      droop_act_r  <= DROOP_RESET;
      policy_act_r <= POLICY_RESET;
      cap_act_r    <= CAP_RESET;
      arb_act_r    <= ARB_RESET;
      dvfs_act_r   <= DVFS_RESET;
      borrow_act_r <= BORROW_RESET;
      hint_act_r   <= HINT_RESET;
      trim_act_r   <= TRIM_RESET;
      visit_act_r  <= VISIT_RESET;
      committed_r  <= 1'b0;
      evt_r        <= '0;
    end else begin
      droop_sh_r  <= droop_sh_nxt;
      policy_sh_r <= policy_sh_nxt;
      cap_sh_r    <= cap_sh_nxt;
      arb_sh_r    <= arb_sh_nxt;
      dvfs_sh_r   <= dvfs_sh_nxt;
      borrow_sh_r <= borrow_sh_nxt;
      hint_sh_r   <= hint_sh_nxt;
      trim_sh_r   <= trim_sh_nxt;
      visit_sh_r  <= visit_sh_nxt;

      // The active copy takes the shadow as it stood in the commit cycle, so a write that
      // completes in the same cycle goes to the next commit.
      if (commit_ok) begin
        droop_act_r  <= droop_sh_r;
        policy_act_r <= policy_sh_r;
        cap_act_r    <= cap_sh_r;
        arb_act_r    <= arb_sh_r;
        dvfs_act_r   <= dvfs_sh_r;
        borrow_act_r <= borrow_sh_r;
        hint_act_r   <= hint_sh_r;
        trim_act_r   <= trim_sh_r;
        visit_act_r  <= visit_sh_r;
      end

      committed_r <= commit_ok;
      evt_r.valid <= i_commit;
      evt_r.code  <= check_ok ? EVT_CFG_COMMIT : EVT_CFG_ERR;
      evt_r.data  <= '0;
    end
  end

  // OUTPUTS
  assign o_committed  = committed_r;
  assign o_evt        = evt_r;
  assign o_droop_cfg  = droop_act_r;
  assign o_policy_cfg = policy_act_r;
  assign o_cap_cfg    = cap_act_r;
  assign o_arb_cfg    = arb_act_r;
  assign o_dvfs_cfg   = dvfs_act_r;
  assign o_borrow_cfg = borrow_act_r;
  assign o_hint_cfg   = hint_act_r;
  assign o_trim_cfg   = trim_act_r;
  assign o_visit_cfg  = visit_act_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> cfg_hit(i_index) || tables_hit);

  a_committed_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) committed_r |=> !committed_r);

  a_active_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_ok |=> $stable(
      arb_act_r
  ) && $stable(
      borrow_act_r
  ) && $stable(
      hint_act_r
  ) && $stable(
      trim_act_r
  ) && $stable(
      visit_act_r
  ));

  a_refused_keeps_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && !target_ok |=> $stable(
      trim_act_r
  ) && $stable(
      droop_act_r
  ) && $stable(
      hint_act_r
  ) && $stable(
      visit_act_r
  ) && !committed_r)
  else $error("commit with a bad trim target changed the active copy");
`endif

endmodule
