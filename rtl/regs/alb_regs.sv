// APB4 register file with shadowed configuration, status, event log and residency histograms.
module alb_regs
  import alb_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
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
    // TIMEBASE
    input  logic          [      GTIME_W-1:0] i_gtime,
    input  logic          [INSTANCE_ID_W-1:0] i_instance_id,
    input  logic          [       SLOT_CMD:0] i_slot,
    input  logic                              i_slot_period,
    input  logic          [     PERIOD_W-1:0] i_period_act,
    output logic          [     PERIOD_W-1:0] o_period_shadow,
    output logic                              o_free_start,
    // ACTIVE CONFIGURATION
    output droop_cfg_t                        o_droop_cfg,
    output est_cfg_t                          o_est_cfg,
    output quant_cfg_t                        o_quant_cfg,
    output policy_cfg_t                       o_policy_cfg,
    output cap_cfg_t                          o_cap_cfg,
    output arb_cfg_t                          o_arb_cfg,
    output dvfs_cfg_t                         o_dvfs_cfg,
    output borrow_cfg_t                       o_borrow_cfg,
    output hint_cfg_t                         o_hint_cfg,
    output trim_cfg_t                         o_trim_cfg,
    output trim_fac_t                         o_trim_fac,
    output visit_cfg_t                        o_visit_cfg,
    output pstate_table_t                     o_pstate_table,
    output logic                              o_cfg_committed,
    // PATCH PORT
    output logic                              o_patch_data_we,
    output logic          [   APB_DATA_W-1:0] o_patch_wdata,
    output logic                              o_patch_addr_we,
    output logic          [ PATCH_ADDR_W-1:0] o_patch_addr,
    output logic                              o_patch_arm,
    output logic                              o_patch_revert,
    output logic                              o_patch_cancel,
    output logic                              o_patch_addr_rst,
    output logic          [        CRC_W-1:0] o_patch_crc_exp,
    input  logic                              i_patch_locked,
    input  patch_status_t                     i_patch_status,
    input  logic          [ PATCH_ADDR_W+1:0] i_patch_addr,
    input  logic          [        CRC_W-1:0] i_patch_crc_calc,
    // PATCH AUTHENTICATION
    output auth_version_t                     o_patch_version,
    output auth_tag_t                         o_patch_tag,
    output logic                              o_auth_lock_set,
    output logic                              o_auth_floor_we,
    output auth_version_t                     o_auth_floor_wdata,
    input  auth_version_t                     i_auth_floor,
    input  logic                              i_tag_locked,
    input  auth_status_t                      i_auth_status,
    // EVENTS, STATUS AND MEASUREMENTS
    input  evt_t          [    N_EVT_SRC-1:0] i_evt,
    input  logic          [     STATUS_W-1:0] i_sts_set,
    input  logic          [   APB_DATA_W-1:0] i_live,
    input  temp_t                             i_temp,
    input  power_t                            i_budget_act,
    input  power_t                            i_p1us,
    input  power_t                            i_p10,
    input  power_t                            i_p100,
    input  power_t                            i_p1ms,
    input  power_t                            i_p100b,
    input  cap_state_t                        i_cap_state,
    input  corr_t                             i_cap_corr,
    input  pred_table_t                       i_pp,
    input  util_t                             i_util,
    input  logic          [   TEL_DROP_W-1:0] i_tel_drops,
    input  power_t                            i_eff,
    input  lease_t                            i_lease,
    input  logic          [  LINK_DROP_W-1:0] i_link_drops_w,
    input  logic          [  LINK_DROP_W-1:0] i_link_drops_e,
    // ISSUE HINT COUNTERS
    output logic                              o_hint_freeze,
    output logic                              o_hint_clear,
    input  logic          [  HINT_DUTY_W-1:0] i_hint_allow,
    input  logic          [  HINT_DUTY_W-1:0] i_hint_duty,
    input  hint_cnt_t     [   N_HINT_CNT-1:0] i_hint_cnt,
    input  logic          [   N_HINT_CNT-1:0] i_hint_cnt_ovf,
    // VMIN TRIM
    output logic                              o_trim_freeze,
    output logic                              o_trim_clear,
    input  trim_stat_t                        i_trim_stat,
    input  trim_vec_t                         i_trim_force,
    // VISIT COUNTERS
    output visit_req_t                        o_visit_req,
    input  visit_rsp_t                        i_visit_rsp,
    // HISTOGRAM INPUTS
    input  pstate_t                           i_settled,
    input  droop_level_t                      i_droop_level,
    input  logic          [   THROTTLE_W-1:0] i_issue_throttle
);

  localparam int unsigned IDX_W = APB_ADDR_W - 2;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  localparam word_t ID_VALUE = 32'h414C_4250;
  localparam word_t VERSION_VALUE = 32'h0001_0500;
  localparam word_t STATUS_MASK = 32'h0FFF_FFEF;

  // WORD INDICES
  localparam idx_t IdxId = idx_t'('h000 >> 2);
  localparam idx_t IdxVersion = idx_t'('h004 >> 2);
  localparam idx_t IdxInstance = idx_t'('h008 >> 2);
  localparam idx_t IdxCtrl = idx_t'('h00C >> 2);
  localparam idx_t IdxStatus = idx_t'('h010 >> 2);
  localparam idx_t IdxIrqEn = idx_t'('h014 >> 2);
  localparam idx_t IdxLive = idx_t'('h018 >> 2);
  localparam idx_t IdxTemp = idx_t'('h01C >> 2);
  localparam idx_t IdxPeriod = idx_t'('h020 >> 2);
  localparam idx_t IdxPeriodAct = idx_t'('h024 >> 2);
  localparam idx_t IdxBudgetAct = idx_t'('h028 >> 2);
  localparam idx_t IdxPower1us = idx_t'('h02C >> 2);
  localparam idx_t IdxPower10us = idx_t'('h030 >> 2);
  localparam idx_t IdxPower100us = idx_t'('h034 >> 2);
  localparam idx_t IdxPower1ms = idx_t'('h038 >> 2);
  localparam idx_t IdxUtil = idx_t'('h03C >> 2);
  localparam idx_t IdxTelDrops = idx_t'('h040 >> 2);
  localparam idx_t IdxBudgetEff = idx_t'('h044 >> 2);
  localparam idx_t IdxLeaseW = idx_t'('h048 >> 2);
  localparam idx_t IdxLeaseE = idx_t'('h04C >> 2);
  localparam idx_t IdxLinkDrops = idx_t'('h050 >> 2);
  localparam idx_t IdxHintStatus = idx_t'('h054 >> 2);
  localparam idx_t IdxPowerBox = idx_t'('h058 >> 2);
  localparam idx_t IdxCapState = idx_t'('h05C >> 2);
  localparam idx_t IdxTrimReqLo = idx_t'('h060 >> 2);
  localparam idx_t IdxTrimReqHi = idx_t'('h064 >> 2);
  localparam idx_t IdxTrimForceLo = idx_t'('h068 >> 2);
  localparam idx_t IdxTrimForceHi = idx_t'('h06C >> 2);
  localparam idx_t IdxTrimStatus = idx_t'('h070 >> 2);
  localparam idx_t IdxCapCorr = idx_t'('h074 >> 2);
  localparam idx_t IdxPatchCtrl = idx_t'('h300 >> 2);
  localparam idx_t IdxPatchStatus = idx_t'('h304 >> 2);
  localparam idx_t IdxPatchAddr = idx_t'('h308 >> 2);
  localparam idx_t IdxPatchData = idx_t'('h30C >> 2);
  localparam idx_t IdxPatchCrc = idx_t'('h310 >> 2);
  localparam idx_t IdxPatchCrcCalc = idx_t'('h314 >> 2);
  localparam idx_t IdxEvtCount = idx_t'('h400 >> 2);
  localparam idx_t IdxEvtLo = idx_t'('h404 >> 2);
  localparam idx_t IdxEvtHi = idx_t'('h408 >> 2);
  localparam idx_t IdxHist = idx_t'('h500 >> 2);
  localparam idx_t IdxHistEnd = IdxHist + idx_t'(2 * N_HIST_BIN);
  localparam idx_t IdxHintCnt = idx_t'('h600 >> 2);
  localparam idx_t IdxHintCntEnd = IdxHintCnt + idx_t'(2 * N_HINT_CNT);
  localparam idx_t IdxTrimCnt = idx_t'('h680 >> 2);
  localparam idx_t IdxTrimCntEnd = IdxTrimCnt + idx_t'(2 * N_TRIM_CNT);
  localparam idx_t IdxVisit = idx_t'('h700 >> 2);
  localparam idx_t IdxVisitCtrl = IdxVisit + idx_t'(VREG_CTRL);
  localparam idx_t IdxVisitAddr = IdxVisit + idx_t'(VREG_ADDR);
  localparam idx_t IdxVisitData = IdxVisit + idx_t'(VREG_DATA);
  localparam idx_t IdxVisitEnd = IdxVisit + idx_t'(N_VREG);
  localparam idx_t IdxPred = idx_t'('h780 >> 2);
  localparam idx_t IdxPredEnd = IdxPred + idx_t'(N_PSTATE);

  // CTRL BITS
  localparam int unsigned CTRL_COMMIT_REQ = 0;
  localparam int unsigned CTRL_FREE_START = 1;
  localparam int unsigned CTRL_HIST_FREEZE = 2;
  localparam int unsigned CTRL_HIST_CLEAR = 3;
  localparam int unsigned CTRL_HINT_FREEZE = 4;
  localparam int unsigned CTRL_HINT_CLEAR = 5;
  localparam int unsigned CTRL_TRIM_FREEZE = 6;
  localparam int unsigned CTRL_TRIM_CLEAR = 7;

  localparam int unsigned TRIMS_PER_WORD = APB_DATA_W / TRIM_W;

  // PATCH_CTRL BITS
  localparam int unsigned PCTRL_ARM = 0;
  localparam int unsigned PCTRL_REVERT = 1;
  localparam int unsigned PCTRL_CANCEL = 2;
  localparam int unsigned PCTRL_ADDR_RST = 3;

  // VISIT_CTRL BITS
  localparam int unsigned VCTRL_SWAP = 0;
  localparam int unsigned VCTRL_CLEAR = 1;

  // APB PIPELINE
  logic                             enable_r;  // low in the first cycle after reset
  logic                             acc_r;  // an access is in its access phase
  logic                             visit_read_r;  // and it is a VISIT_DATA read
  logic                             pready;
  logic                             visit_error;
  logic                             decode;
  idx_t                             dec_index;
  logic                             dec_mapped;
  logic                             dec_writable;
  logic                             dec_error;
  idx_t                             index_r;
  logic                             write_r;
  word_t                            wdata_r;
  logic  [          APB_STRB_W-1:0] strb_r;
  logic                             error_r;
  logic                             cfg_sel_r;
  logic                             auth_sel_r;
  logic                             access;
  logic                             lock_error;
  logic                             access_error;
  logic                             wr_en;
  logic                             rd_en;
  word_t                            wmask;
  word_t                            rdata;

  // CONTROL REGISTERS
  logic                             commit_req_r;
  logic                             commit_fire;
  logic                             hist_freeze_r;
  logic                             hist_clear;
  logic                             hint_freeze_r;
  logic                             hint_clear;
  logic                             trim_freeze_r;
  logic                             trim_clear;
  logic                             free_start_r;
  word_t                            status_r;
  word_t                            status_set;
  word_t                            status_clr;
  word_t                            irq_en_r;
  logic  [            PERIOD_W-1:0] period_r;
  logic  [               CRC_W-1:0] patch_crc_r;
  logic                             patch_data_we_r;
  word_t                            patch_wdata_r;
  logic                             patch_addr_we_r;
  logic  [        PATCH_ADDR_W-1:0] patch_addr_r;
  logic                             patch_arm_r;
  logic                             patch_revert_r;
  logic                             patch_cancel_r;
  logic                             patch_addr_rst_r;
  logic  [EVT_REC_W-APB_DATA_W-1:0] evt_hi_r;

  // SUBUNIT SIGNALS
  logic                             cfg_dec_hit;
  word_t                            cfg_rdata;
  logic                             cfg_err;
  logic                             auth_dec_hit;
  logic                             auth_dec_error;
  word_t                            auth_rdata;
  logic                             auth_error;
  evt_t                             cfg_evt;
  evt_t  [           N_EVT_SRC-1:0] evt_all;
  logic  [           EVT_REC_W-1:0] evt_head;
  logic  [             EVT_PTR_W:0] evt_count;
  logic  [          EVT_DATA_W-1:0] evt_drops;
  logic                             evt_pop_req;
  logic                             evt_ovf;
  word_t                            hist_rdata;
  logic                             hist_ovf;
  logic  [                     5:0] hist_offset;
  logic  [                     5:0] hint_offset;
  word_t                            hint_rdata;
  logic  [                     2:0] trim_offset;
  word_t                            trim_rdata;
  trim_vec_t                        trim_req;
  trim_vec_t                        trim_force;

  // Only the non-secure bit of the protection attributes is used, byte lanes of the address are
  // ignored, the later slot bits belong to other units, the REGS event source is generated here,
  // and the trim STATUS pulses come in through i_sts_set.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             unused;
  assign unused = ^{i_pprot[2], i_pprot[0], i_paddr[1:0], i_slot[SLOT_CMD:1], i_evt[SRC_REGS],
      i_trim_stat.sts_ovf, i_trim_stat.sts_backoff};
  /* verilator lint_on UNUSEDSIGNAL */

  // ADDRESS DECODE
  function automatic logic in_range(idx_t index, idx_t first, idx_t last);
    return (index >= first) && (index <= last);
  endfunction

  assign dec_index = i_paddr[APB_ADDR_W-1:2];
  assign dec_mapped = in_range(
      dec_index, IdxId, IdxCapCorr
  ) || cfg_dec_hit || auth_dec_hit || in_range(
      dec_index, IdxPatchCtrl, IdxPatchCrcCalc
  ) || in_range(
      dec_index, IdxEvtCount, IdxEvtHi
  ) || (dec_index >= IdxHist && dec_index < IdxHistEnd) ||
      (dec_index >= IdxHintCnt && dec_index < IdxHintCntEnd) ||
      (dec_index >= IdxTrimCnt && dec_index < IdxTrimCntEnd) ||
      (dec_index >= IdxVisit && dec_index < IdxVisitEnd) ||
      (dec_index >= IdxPred && dec_index < IdxPredEnd);
  assign dec_writable = cfg_dec_hit || auth_dec_hit || (dec_index == IdxCtrl) ||
      (dec_index == IdxStatus) || (dec_index == IdxIrqEn) || (dec_index == IdxPeriod) || (dec_index == IdxPatchCtrl) ||
      (dec_index == IdxPatchAddr) || (dec_index == IdxPatchData) || (dec_index == IdxPatchCrc) ||
      (dec_index == IdxVisitCtrl) || (dec_index == IdxVisitAddr);

  always_comb begin
    dec_error = !dec_mapped || (i_pwrite && !dec_writable) || auth_dec_error;
    if (i_pwrite && dec_index == IdxPeriod && i_pstrb[0]) begin
      if (i_pwdata[PERIOD_W-1:0] < PERIOD_W'(PERIOD_MIN) ||
          i_pwdata[PERIOD_W-1:0] > PERIOD_W'(PERIOD_MAX))
        dec_error = 1'b1;
    end
    if (i_pwrite && dec_index == IdxPatchData && i_pstrb != '1) dec_error = 1'b1;
  end

  // HANDSHAKE
  // Every access spends its setup cycle in decode and completes in the next cycle, except a
  // VISIT_DATA read, which waits in its access phase until the counters have its entry.
  assign decode = i_psel && enable_r && !acc_r;
  assign pready = acc_r && (!visit_read_r || i_visit_rsp.ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      acc_r        <= 1'b0;
      visit_read_r <= 1'b0;
      index_r      <= '0;
      write_r      <= 1'b0;
      wdata_r      <= '0;
      strb_r       <= '0;
      error_r      <= 1'b0;
      cfg_sel_r    <= 1'b0;
      auth_sel_r   <= 1'b0;
    end else begin
      enable_r <= 1'b1;
      acc_r    <= decode || (acc_r && !pready);
      if (decode) begin
        index_r      <= dec_index;
        write_r      <= i_pwrite;
        wdata_r      <= i_pwdata;
        strb_r       <= i_pstrb;
        error_r      <= dec_error;
        cfg_sel_r    <= cfg_dec_hit;
        auth_sel_r   <= auth_dec_hit;
        visit_read_r <= !i_pwrite && !dec_error && (dec_index == IdxVisitData);
      end
    end
  end

  // ACCESS PHASE
  // The patch lock is checked in the completing cycle, so a lock that drops or rises between
  // setup and access is judged as it stands when the access completes.
  assign access = pready && i_psel && i_penable;
  assign lock_error = write_r && ((i_patch_locked && ((index_r == IdxPatchData) ||
      (index_r == IdxPatchAddr) || (index_r == IdxPatchCtrl && strb_r[0] && wdata_r[PCTRL_ARM]))) ||
      (i_tag_locked && (index_r == IdxPatchCrc)));
  assign visit_error = visit_read_r && i_visit_rsp.error;
  assign access_error = error_r || lock_error || visit_error || auth_error;
  assign wr_en = access && write_r && !access_error;
  assign rd_en = access && !write_r && !access_error;

  for (genvar b = 0; b < APB_STRB_W; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{strb_r[b]}};
  end

  // CONTROL AND STATUS
  assign commit_fire = i_slot[0] && i_slot_period && commit_req_r;
  assign hist_clear  = wr_en && (index_r == IdxCtrl) && strb_r[0] && wdata_r[CTRL_HIST_CLEAR];
  assign hint_clear  = wr_en && (index_r == IdxCtrl) && strb_r[0] && wdata_r[CTRL_HINT_CLEAR];
  assign trim_clear  = wr_en && (index_r == IdxCtrl) && strb_r[0] && wdata_r[CTRL_TRIM_CLEAR];
  assign evt_pop_req = rd_en && (index_r == IdxEvtLo);

  // VISIT COUNTER PORT
  always_comb begin
    o_visit_req           = '0;
    o_visit_req.swap      = wr_en && (index_r == IdxVisitCtrl) && strb_r[0] && wdata_r[VCTRL_SWAP];
    o_visit_req.clear     = wr_en && (index_r == IdxVisitCtrl) && strb_r[0] && wdata_r[VCTRL_CLEAR];
    o_visit_req.addr_we   = wr_en && (index_r == IdxVisitAddr) && (strb_r[1:0] != '0);
    o_visit_req.addr_data = wdata_r[VISIT_ADDR_W-1:0];
    o_visit_req.addr_mask = wmask[VISIT_ADDR_W-1:0];
    o_visit_req.data_rd   = acc_r && visit_read_r && i_psel && i_penable;
    o_visit_req.sel       = index_r[VISIT_REG_SEL_W-1:0];
  end

  always_comb begin
    status_set               = i_sts_set;
    status_set[STS_CFG_ERR]  = cfg_err;
    status_set[STS_EVT_OVF]  = evt_ovf;
    status_set[STS_HIST_OVF] = hist_ovf;
    status_clr               = '0;
    if (wr_en && index_r == IdxStatus) status_clr = wdata_r & wmask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_req_r     <= 1'b0;
      hist_freeze_r    <= 1'b0;
      hint_freeze_r    <= 1'b0;
      trim_freeze_r    <= 1'b0;
      free_start_r     <= 1'b0;
      status_r         <= '0;
      irq_en_r         <= '0;
      period_r         <= PERIOD_W'(PERIOD_DEFAULT);
      patch_crc_r      <= '0;
      patch_data_we_r  <= 1'b0;
      patch_wdata_r    <= '0;
      patch_addr_we_r  <= 1'b0;
      patch_addr_r     <= '0;
      patch_arm_r      <= 1'b0;
      patch_revert_r   <= 1'b0;
      patch_cancel_r   <= 1'b0;
      patch_addr_rst_r <= 1'b0;
      evt_hi_r         <= '0;
    end else begin
      // A COMMIT_REQ written in the commit cycle asks for the next boundary, so the set wins.
      if (wr_en && index_r == IdxCtrl && strb_r[0] && wdata_r[CTRL_COMMIT_REQ]) begin
        commit_req_r <= 1'b1;
      end else if (commit_fire) begin
        commit_req_r <= 1'b0;
      end
      if (wr_en && index_r == IdxCtrl && strb_r[0]) begin
        hist_freeze_r <= wdata_r[CTRL_HIST_FREEZE];
        hint_freeze_r <= wdata_r[CTRL_HINT_FREEZE];
        trim_freeze_r <= wdata_r[CTRL_TRIM_FREEZE];
      end
      free_start_r <= wr_en && (index_r == IdxCtrl) && strb_r[0] && wdata_r[CTRL_FREE_START];

      status_r <= ((status_r & ~status_clr) | status_set) & STATUS_MASK;
      if (wr_en && index_r == IdxIrqEn) begin
        irq_en_r <= ((irq_en_r & ~wmask) | (wdata_r & wmask)) & STATUS_MASK;
      end
      if (wr_en && index_r == IdxPeriod && strb_r[0]) period_r <= wdata_r[PERIOD_W-1:0];

      // PATCH PORT
      if (wr_en && index_r == IdxPatchCrc) begin
        patch_crc_r <= (patch_crc_r & ~wmask) | (wdata_r & wmask);
      end
      patch_data_we_r <= wr_en && (index_r == IdxPatchData);
      if (wr_en && index_r == IdxPatchData) patch_wdata_r <= wdata_r;
      patch_addr_we_r <= wr_en && (index_r == IdxPatchAddr) && strb_r[0];
      if (wr_en && index_r == IdxPatchAddr && strb_r[0]) begin
        patch_addr_r <= wdata_r[PATCH_ADDR_W-1:0];
      end
      patch_arm_r <= wr_en && (index_r == IdxPatchCtrl) && strb_r[0] && wdata_r[PCTRL_ARM];
      patch_revert_r <= wr_en && (index_r == IdxPatchCtrl) && strb_r[0] && wdata_r[PCTRL_REVERT];
      patch_cancel_r <= wr_en && (index_r == IdxPatchCtrl) && strb_r[0] && wdata_r[PCTRL_CANCEL];
      patch_addr_rst_r <= wr_en && (index_r == IdxPatchCtrl) && strb_r[0] &&
          wdata_r[PCTRL_ADDR_RST];

      // EVENT LOG READ
      if (evt_pop_req && evt_count != '0) evt_hi_r <= evt_head[EVT_REC_W-1:APB_DATA_W];
    end
  end

  // READ MUX
  // A read returns the values visible in its completing cycle. Two fields reach o_prdata with no
  // register on the way: the cap ceiling in LIVE[23:20] follows i_gsync of that cycle, and the
  // VISIT_DATA response is logic of the request that alb_visit takes in the access cycle.
  assign hist_offset = 6'(index_r - IdxHist);
  assign hint_offset = 6'(index_r - IdxHintCnt);

  always_comb begin
    hint_rdata = '0;
    if (hint_offset[5:1] < 5'(N_HINT_CNT)) begin
      if (hint_offset[0]) begin
        hint_rdata[HINT_CNT_W-APB_DATA_W-1:0] = i_hint_cnt[hint_offset[4:1]][HINT_CNT_W-1:APB_DATA_W];
        hint_rdata[APB_DATA_W-1] = i_hint_cnt_ovf[hint_offset[4:1]];
      end else begin
        hint_rdata = i_hint_cnt[hint_offset[4:1]][APB_DATA_W-1:0];
      end
    end
  end

  // Trims of P0 and P1 read 0 whatever drives them
  always_comb begin
    trim_req   = i_trim_stat.req;
    trim_force = i_trim_force;
    for (int unsigned k = 0; k < PSTATE_ACTIVE_MIN; k++) begin
      trim_req[k]   = '0;
      trim_force[k] = '0;
    end
  end

  assign trim_offset = 3'(index_r - IdxTrimCnt);

  always_comb begin
    trim_rdata = '0;
    if (trim_offset[0]) begin
      trim_rdata[TRIM_CNT_W-APB_DATA_W-1:0] = i_trim_stat.cnt[trim_offset[2:1]][TRIM_CNT_W-1:APB_DATA_W];
      trim_rdata[APB_DATA_W-1] = i_trim_stat.cnt_ovf[trim_offset[2:1]];
    end else begin
      trim_rdata = i_trim_stat.cnt[trim_offset[2:1]][APB_DATA_W-1:0];
    end
  end

  always_comb begin
    rdata = '0;
    case (index_r)
      IdxId:           rdata = ID_VALUE;
      IdxVersion:      rdata = VERSION_VALUE;
      IdxInstance:     rdata[INSTANCE_ID_W-1:0] = i_instance_id;
      IdxCtrl: begin
        rdata[CTRL_COMMIT_REQ]  = commit_req_r;
        rdata[CTRL_HIST_FREEZE] = hist_freeze_r;
        rdata[CTRL_HINT_FREEZE] = hint_freeze_r;
        rdata[CTRL_TRIM_FREEZE] = trim_freeze_r;
      end
      IdxStatus:       rdata = status_r;
      IdxIrqEn:        rdata = irq_en_r;
      IdxLive:         rdata = i_live;
      IdxTemp:         rdata[TEMP_W-1:0] = i_temp;
      IdxPeriod:       rdata[PERIOD_W-1:0] = period_r;
      IdxPeriodAct:    rdata[PERIOD_W-1:0] = i_period_act;
      IdxBudgetAct:    rdata[POWER_W-1:0] = i_budget_act;
      IdxPower1us:     rdata[POWER_W-1:0] = i_p1us;
      IdxPower10us:    rdata[POWER_W-1:0] = i_p10;
      IdxPower100us:   rdata[POWER_W-1:0] = i_p100;
      IdxPower1ms:     rdata[POWER_W-1:0] = i_p1ms;
      IdxUtil:         rdata[UTIL_W-1:0] = i_util;
      IdxTelDrops:     rdata[TEL_DROP_W-1:0] = i_tel_drops;
      IdxBudgetEff:    rdata[POWER_W-1:0] = i_eff;
      IdxLeaseW:       rdata = {i_lease.g_out[SIDE_W], i_lease.g_in[SIDE_W]};
      IdxLeaseE:       rdata = {i_lease.g_out[SIDE_E], i_lease.g_in[SIDE_E]};
      IdxLinkDrops:    rdata = {i_link_drops_e, i_link_drops_w};
      IdxHintStatus: begin
        rdata[HINT_DUTY_W-1:0] = i_hint_allow;
        rdata[16+:HINT_DUTY_W] = i_hint_duty;
      end
      IdxPowerBox:     rdata[POWER_W-1:0] = i_p100b;
      IdxCapState:     rdata[$bits(cap_state_t)-1:0] = i_cap_state;
      IdxTrimReqLo:    rdata = word_t'(trim_req[TRIMS_PER_WORD-1:0]);
      IdxTrimReqHi:    rdata = word_t'(trim_req[N_PSTATE-1:TRIMS_PER_WORD]);
      IdxTrimForceLo:  rdata = word_t'(trim_force[TRIMS_PER_WORD-1:0]);
      IdxTrimForceHi:  rdata = word_t'(trim_force[N_PSTATE-1:TRIMS_PER_WORD]);
      IdxTrimStatus:   rdata[TRIM_HOLD_W-1:0] = i_trim_stat.holdoff;
      IdxCapCorr:      rdata = unsigned'(i_cap_corr);
      IdxPatchStatus:  rdata[$bits(patch_status_t)-1:0] = i_patch_status;
      IdxPatchAddr:    rdata[PATCH_ADDR_W+1:0] = i_patch_addr;
      IdxPatchCrc:     rdata = patch_crc_r;
      IdxPatchCrcCalc: rdata = i_patch_crc_calc;
      IdxEvtCount: begin
        rdata[EVT_PTR_W:0]               = evt_count;
        rdata[APB_DATA_W-1:APB_DATA_W/2] = evt_drops;
      end
      IdxEvtLo:        rdata = (evt_count != '0) ? evt_head[APB_DATA_W-1:0] : '0;
      IdxEvtHi:        rdata = evt_hi_r;
      default: begin
        if (cfg_sel_r) rdata = cfg_rdata;
        else if (auth_sel_r) rdata = auth_rdata;
        else if (index_r >= IdxHist && index_r < IdxHistEnd) rdata = hist_rdata;
        else if (index_r >= IdxHintCnt && index_r < IdxHintCntEnd) rdata = hint_rdata;
        else if (index_r >= IdxTrimCnt && index_r < IdxTrimCntEnd) rdata = trim_rdata;
        else if (index_r >= IdxVisit && index_r < IdxVisitEnd) rdata = i_visit_rsp.rdata;
        else if (index_r >= IdxPred && index_r < IdxPredEnd) rdata = word_t'(i_pp[index_r[3:0]]);
      end
    endcase
  end

  // OUTPUTS
  // A VISIT_DATA read with a double-bit error returns its raw count beside PSLVERR
  assign o_prdata         = (pready && !write_r && !error_r && !lock_error) ? rdata : '0;
  assign o_pready         = pready;
  assign o_pslverr        = pready && access_error;
  assign o_irq            = |(status_r & irq_en_r);
  assign o_period_shadow  = period_r;
  assign o_free_start     = free_start_r;
  assign o_hint_freeze    = hint_freeze_r;
  assign o_hint_clear     = hint_clear;
  assign o_trim_freeze    = trim_freeze_r;
  assign o_trim_clear     = trim_clear;
  assign o_patch_data_we  = patch_data_we_r;
  assign o_patch_wdata    = patch_wdata_r;
  assign o_patch_addr_we  = patch_addr_we_r;
  assign o_patch_addr     = patch_addr_r;
  assign o_patch_arm      = patch_arm_r;
  assign o_patch_revert   = patch_revert_r;
  assign o_patch_cancel   = patch_cancel_r;
  assign o_patch_addr_rst = patch_addr_rst_r;
  assign o_patch_crc_exp  = patch_crc_r;

  // CONFIGURATION
  alb_regs_cfg u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dec_index   (dec_index),
      .o_dec_hit     (cfg_dec_hit),
      .i_index       (index_r),
      .i_we          (wr_en && cfg_sel_r),
      .i_wdata       (wdata_r),
      .i_wmask       (wmask),
      .o_rdata       (cfg_rdata),
      .i_commit      (commit_fire),
      .o_cfg_err     (cfg_err),
      .o_committed   (o_cfg_committed),
      .o_evt         (cfg_evt),
      .o_droop_cfg   (o_droop_cfg),
      .o_est_cfg     (o_est_cfg),
      .o_quant_cfg   (o_quant_cfg),
      .o_policy_cfg  (o_policy_cfg),
      .o_cap_cfg     (o_cap_cfg),
      .o_arb_cfg     (o_arb_cfg),
      .o_dvfs_cfg    (o_dvfs_cfg),
      .o_borrow_cfg  (o_borrow_cfg),
      .o_hint_cfg    (o_hint_cfg),
      .o_trim_cfg    (o_trim_cfg),
      .o_trim_fac    (o_trim_fac),
      .o_visit_cfg   (o_visit_cfg),
      .o_pstate_table(o_pstate_table)
  );

  // PATCH AUTHENTICATION
  alb_regs_auth u_auth (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dec_index    (dec_index),
      .i_dec_write    (i_pwrite),
      .i_dec_nonsecure(i_pprot[1]),
      .o_dec_hit      (auth_dec_hit),
      .o_dec_error    (auth_dec_error),
      .i_sel          (auth_sel_r),
      .i_index        (index_r),
      .i_write        (write_r),
      .i_we           (wr_en && auth_sel_r),
      .i_wdata        (wdata_r),
      .i_wmask        (wmask),
      .o_rdata        (auth_rdata),
      .o_error        (auth_error),
      .o_patch_version(o_patch_version),
      .o_patch_tag    (o_patch_tag),
      .o_lock_set     (o_auth_lock_set),
      .o_floor_we     (o_auth_floor_we),
      .o_floor_wdata  (o_auth_floor_wdata),
      .i_floor        (i_auth_floor),
      .i_tag_locked   (i_tag_locked),
      .i_status       (i_auth_status)
  );

  // EVENT LOG
  always_comb begin
    evt_all           = i_evt;
    evt_all[SRC_REGS] = cfg_evt;
  end

  alb_regs_evlog u_evlog (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_gtime  (i_gtime),
      .i_evt    (evt_all),
      .i_pop_req(evt_pop_req),
      .o_head   (evt_head),
      .o_count  (evt_count),
      .o_drops  (evt_drops),
      .o_sts_ovf(evt_ovf)
  );

  // RESIDENCY HISTOGRAMS
  alb_regs_hist u_hist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_settled       (i_settled),
      .i_droop_level   (i_droop_level),
      .i_issue_throttle(i_issue_throttle),
      .i_freeze        (hist_freeze_r),
      .i_clear         (hist_clear),
      .i_rd_bin        (hist_offset[5:1]),
      .i_rd_hi         (hist_offset[0]),
      .o_rd_data       (hist_rdata),
      .o_sts_ovf       (hist_ovf)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decode && !(!i_pwrite && !dec_error && dec_index == IdxVisitData) |=> o_pready);

  a_wait_visit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_r && !o_pready |-> visit_read_r);

  a_no_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready ##1 !o_pready);

  a_prdata_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_pready || write_r |-> o_prdata == '0);

  a_pslverr_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_status_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (status_r & ~STATUS_MASK) == '0);

  a_trim_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trim_clear |=> !o_trim_clear);

  a_trim_low_states_read_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pready && !write_r && !access_error &&
      (index_r == IdxTrimReqLo || index_r == IdxTrimForceLo)
      |-> o_prdata[PSTATE_ACTIVE_MIN*TRIM_W-1:0] == '0);

  a_pulses_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_patch_arm || o_patch_data_we || o_free_start |=> !o_patch_arm && !o_patch_data_we &&
      !o_free_start);
`endif

endmodule
