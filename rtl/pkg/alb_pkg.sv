// Shared widths, types and configuration structs of the power control unit.
package alb_pkg;

  // CLOCK AND TIMEBASE
  localparam int unsigned GTIME_W = 64;
  localparam int unsigned TS_W = 40;  // event timestamp
  localparam int unsigned EPOCH_W = GTIME_W - TS_W;
  localparam int unsigned GRID_CYCLES = 1000;  // 2.5 us
  localparam int unsigned WINDOW_CYCLES = 400;  // 1 us
  localparam int unsigned CAP_TICK_STEPS = 4;  // 10 us
  localparam int unsigned PERIOD_W = 7;
  localparam int unsigned PERIOD_MIN = 1;
  localparam int unsigned PERIOD_MAX = 64;
  localparam int unsigned PERIOD_DEFAULT = 4;
  localparam int unsigned SLOT_CMD = 16;  // command leaves at B+16
  localparam int unsigned EST_LATENCY = 64;  // window end to estimator results

  // P-STATES
  localparam int unsigned N_PSTATE = 16;
  localparam int unsigned PSTATE_W = 4;
  localparam int unsigned VID_W = 8;
  localparam int unsigned RATIO_W = 10;
  localparam int unsigned FACTOR_W = 16;  // UQ1.15
  localparam int unsigned TAG_W = 4;
  localparam int unsigned PSTATE_RET = 0;  // state-retentive
  localparam int unsigned PSTATE_IDLE = 1;  // clock-gated idle
  localparam int unsigned PSTATE_ACTIVE_MIN = 2;
  localparam int unsigned BOOT_PSTATE_DEFAULT = 2;

  typedef logic [PSTATE_W-1:0] pstate_t;
  typedef logic [VID_W-1:0] vid_t;
  typedef logic [RATIO_W-1:0] ratio_t;
  typedef logic [FACTOR_W-1:0] factor_t;
  typedef logic [TAG_W-1:0] tag_t;

  typedef enum logic [1:0] {
    MODE_ACTIVE = 2'd0,
    MODE_IDLE   = 2'd1,
    MODE_RET    = 2'd2
  } pmode_e;

  typedef struct packed {
    factor_t vleak;  // voltage leakage factor
    factor_t v2;  // V squared factor
    ratio_t  ratio;
    vid_t    vid;
  } pstate_entry_t;

  typedef pstate_entry_t [N_PSTATE-1:0] pstate_table_t;

  // DROOP
  localparam int unsigned N_MARGIN = 4;
  localparam int unsigned MARGIN_CODE_W = 32;
  localparam int unsigned MARGIN_W = 6;  // 0 to 32 ones
  localparam int unsigned N_DROOP_LEVEL = 3;
  localparam int unsigned DROOP_LEVEL_W = 2;
  localparam int unsigned DROOP_HOLD_W = 16;

  typedef logic [MARGIN_W-1:0] margin_t;
  typedef logic [DROOP_LEVEL_W-1:0] droop_level_t;
  typedef logic [N_MARGIN-1:0][MARGIN_CODE_W-1:0] margin_codes_t;

  // ESTIMATOR
  localparam int unsigned N_EVENT = 32;
  localparam int unsigned EVENT_INC_W = 4;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned N_LEAK_SEG = 16;
  localparam int unsigned TEMP_W = 12;
  localparam int unsigned POWER_W = 20;  // milliwatts
  localparam int unsigned UTIL_W = 16;
  localparam int unsigned EWMA_FRAC_W = 12;
  localparam int unsigned EWMA_SHIFT_W = 4;
  localparam int unsigned EWMA_COEF_W = 16;
  localparam int unsigned DYN_SHIFT = 12;
  localparam int unsigned UTIL_SHIFT = 2;

  typedef logic [N_EVENT-1:0][EVENT_INC_W-1:0] event_incs_t;
  typedef logic [TEMP_W-1:0] temp_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [UTIL_W-1:0] util_t;

  // QUANTIZER AND POLICY
  localparam int unsigned N_UTIL_EDGE = 7;
  localparam int unsigned N_TEMP_EDGE = 7;
  localparam int unsigned N_HEAD_EDGE = 3;
  localparam int unsigned HEAD_W = POWER_W + 1;  // signed headroom
  localparam int unsigned POLICY_IDX_W = 12;
  localparam int unsigned POLICY_DEPTH = 4096;
  localparam int unsigned ROM_ENTRY_W = 6;
  localparam int unsigned PATCH_ENTRY_W = 8;
  localparam int unsigned PATCH_WORD_W = 128;
  localparam int unsigned PATCH_WORDS = 256;
  localparam int unsigned PATCH_ADDR_W = 8;
  localparam int unsigned PATCH_LANES = PATCH_WORD_W / PATCH_ENTRY_W;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned CRC_CHECK_CYCLES = 264;  // ARM write to check result
  localparam int unsigned THROTTLE_W = 2;

  typedef logic [POLICY_IDX_W-1:0] policy_idx_t;

  typedef struct packed {
    logic                  parity;    // even parity over the six bits
    logic [THROTTLE_W-1:0] throttle;
    logic [2:0]            delta;     // two's complement, -4 invalid
  } policy_entry_t;

  typedef struct packed {
    logic          patch_valid;  // 0: ROM entry applies
    logic          reserved;
    policy_entry_t entry;
  } patch_entry_t;

  // POWER PREDICTION
  localparam int unsigned RECIP_W = 16;  // RR, 2^22 / ratio
  localparam int unsigned ACT_W = 24;  // activity per core cycle, scaled to a ratio of 1,024
  localparam int unsigned ACT_FRAC_W = 8;  // fraction bits of the activity EWMA
  localparam int unsigned PRED_MOVE = 191;  // window end to the move of the working copy
  localparam int unsigned PRED_HOLD = 5;  // D, windows that a used window waits to enter
  localparam int unsigned PRED_BUSY_W = $clog2(WINDOW_CYCLES + 1);  // busy cycles of a window
  localparam int unsigned PRED_BUSY_SHIFT = 3;  // EWMA shift of the busy share U
  localparam int unsigned PRED_BUSY_JUMP = 2;  // U loads a block share more than U / 4 away
  localparam int unsigned PRED_BUSY_SCALE = 8389;  // block busy sum to UQ1.15, over 2^10
  localparam int unsigned PRED_SHARE_W = 16;  // U, UQ1.15
  localparam int unsigned PRED_QUIET = 5;  // windows without a stretch before a launch's stretch
  localparam int unsigned PRED_FRESH = 20;  // cap ticks that a state stays fresh
  localparam int unsigned PRED_AGE_W = 5;  // ages of 0 to PRED_FRESH + 1
  localparam int unsigned PRED_BAND_SHIFT = 3;  // band of 32 / 256 of the old activity
  localparam int unsigned PRED_ACT_INIT = 48000;  // ACT_INIT reset value
  localparam int unsigned GROUP_WINDOWS = 10;  // windows 10g to 10g + 9 of one cap tick period
  localparam int unsigned GROUP_MIN = 3;  // windows of one state that a group needs to enter
  localparam int unsigned GROUP_ACT_W = 28;  // sum of a over a group
  localparam int unsigned GROUP_BUSY_W = 12;  // sum of busy over a group
  localparam int unsigned GROUP_CNT_W = 4;
  localparam int unsigned BLOCK_ERR_SHIFT = 4;  // EB = (block sum of x - block sum of P1us) / 16
  localparam int unsigned BLOCK_ERR_W = 21;  // EB, signed

  typedef logic signed [BLOCK_ERR_W-1:0] block_err_t;

  typedef power_t [N_PSTATE-1:0] pred_table_t;

  // CAP CONTROLLER
  localparam int unsigned ERR_W = 16;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned CORR_W = 32;  // correction I, signed mW
  localparam int unsigned CORR_FRAC_W = 8;
  localparam int unsigned CORR_CLAMP_SHIFT = 3;  // |I| at most E / 8
  localparam int unsigned PAT_LEN = 10;  // cap ticks in one pattern
  localparam int unsigned PAT_W = 4;  // count n and position j

  typedef logic signed [CORR_W-1:0] corr_t;

  // CAP_STATE image: [3:0] lo, [7:4] n, [11:8] j, [12] valid bit of the table
  typedef struct packed {
    logic             valid;
    logic [PAT_W-1:0] pos;
    logic [PAT_W-1:0] count;
    pstate_t          lo;
  } cap_state_t;

  // LIMITS AND REASONS
  localparam int unsigned REASON_W = 4;
  localparam int unsigned N_LIMIT = 8;

  typedef enum logic [REASON_W-1:0] {
    RSN_POLICY   = 4'd0,
    RSN_CAP      = 4'd1,
    RSN_FLOOR    = 4'd2,
    RSN_SAFE     = 4'd3,
    RSN_BOOT     = 4'd4,
    RSN_BRAKE    = 4'd8,
    RSN_TRIP     = 4'd9,
    RSN_DROOP    = 4'd10,
    RSN_ILIM     = 4'd11,
    RSN_THROTTLE = 4'd12,
    RSN_PEAK     = 4'd13,
    RSN_VMAX     = 4'd14,
    RSN_STALE    = 4'd15
  } reason_e;

  // Limit bit positions, highest tie priority first
  localparam int unsigned LIM_BRAKE = 0;
  localparam int unsigned LIM_TRIP = 1;
  localparam int unsigned LIM_DROOP = 2;
  localparam int unsigned LIM_ILIM = 3;
  localparam int unsigned LIM_THROTTLE = 4;
  localparam int unsigned LIM_PEAK = 5;
  localparam int unsigned LIM_VMAX = 6;
  localparam int unsigned LIM_STALE = 7;

  // EVENTS
  localparam int unsigned EVT_CODE_W = 8;
  localparam int unsigned EVT_DATA_W = 16;
  localparam int unsigned EVT_REC_W = TS_W + EVT_CODE_W + EVT_DATA_W;
  localparam int unsigned EVT_DEPTH = 128;
  localparam int unsigned EVT_PTR_W = 7;
  localparam int unsigned EVT_PEND_DEPTH = 2;
  localparam int unsigned N_EVT_SRC = 13;  // SCHED to HINT, then TRIM and VISIT
  localparam int unsigned EVT_SRC_W = $clog2(N_EVT_SRC);

  typedef enum logic [EVT_CODE_W-1:0] {
    EVT_NONE         = 8'h00,
    EVT_EPOCH        = 8'h01,
    EVT_OVERFLOW     = 8'h02,
    EVT_RESYNC       = 8'h03,
    EVT_CFG_COMMIT   = 8'h04,
    EVT_CFG_ERR      = 8'h05,
    EVT_DROOP        = 8'h10,
    EVT_LIMIT_ON     = 8'h21,
    EVT_PARITY       = 8'h30,
    EVT_CRC_FAIL     = 8'h31,
    EVT_PATCH_SWITCH = 8'h32,
    EVT_PATCH_REVERT = 8'h33,
    EVT_AUTH_FAIL    = 8'h34,
    EVT_DVFS_DONE    = 8'h40,
    EVT_LOCK_TMO     = 8'h42,
    EVT_REDIRECT     = 8'h43,
    EVT_TABLE_ADOPT  = 8'h44,
    EVT_TEL_DROP     = 8'h50,
    EVT_LEASE        = 8'h60,
    EVT_LINK_ERR     = 8'h61,
    EVT_HINT_CLIP    = 8'h70,
    EVT_TRIM_BACKOFF = 8'h80,
    EVT_VISIT_ECC    = 8'h90
  } evt_code_e;

  typedef struct packed {
    logic                  valid;
    logic [EVT_CODE_W-1:0] code;
    logic [EVT_DATA_W-1:0] data;
  } evt_t;

  typedef struct packed {
    logic [TS_W-1:0]       ts;
    logic [EVT_CODE_W-1:0] code;
    logic [EVT_DATA_W-1:0] data;
  } evt_rec_t;

  // Event source order in the log
  localparam int unsigned SRC_SCHED = 0;
  localparam int unsigned SRC_DROOP = 1;
  localparam int unsigned SRC_ARB = 2;
  localparam int unsigned SRC_DVFS = 3;
  localparam int unsigned SRC_DVFS_LOCK = 4;
  localparam int unsigned SRC_POLICY = 5;
  localparam int unsigned SRC_REGS = 6;
  localparam int unsigned SRC_BTPORT = 7;
  localparam int unsigned SRC_LEASE = 8;
  localparam int unsigned SRC_LINK = 9;
  localparam int unsigned SRC_HINT = 10;

  // Sequencer event lanes
  localparam int unsigned N_DVFS_EVT = 2;
  localparam int unsigned DVFS_EVT_STEP = 0;  // REDIRECT, TABLE_ADOPT, DVFS_DONE
  localparam int unsigned DVFS_EVT_LOCK = 1;  // LOCK_TMO

  // STATUS BITS
  localparam int unsigned STATUS_W = 32;
  localparam int unsigned STS_CFG_ERR = 0;
  localparam int unsigned STS_PARITY_ERR = 1;
  localparam int unsigned STS_CRC_ERR = 2;
  localparam int unsigned STS_LOCK_TMO = 3;
  localparam int unsigned STS_EVT_OVF = 5;
  localparam int unsigned STS_HIST_OVF = 6;
  localparam int unsigned STS_TEL_DROP = 7;
  localparam int unsigned STS_RESYNC = 8;
  localparam int unsigned STS_THERM_LOST = 9;
  localparam int unsigned STS_EMERG = 10;
  localparam int unsigned STS_PATCH_SWITCH = 11;
  localparam int unsigned STS_DROOP = 12;
  localparam int unsigned STS_LINK_ERR = 13;
  localparam int unsigned STS_HINT_OVF = 14;
  localparam int unsigned STS_HINT_CLIP = 15;
  localparam int unsigned STS_LIMIT_LSB = 16;

  // PATCH PORT STATE
  typedef enum logic [1:0] {
    PATCH_IDLE   = 2'd0,
    PATCH_CHECK  = 2'd1,
    PATCH_ARMED  = 2'd2,
    PATCH_REVERT = 2'd3
  } patch_state_e;

  typedef struct packed {
    logic         check_fail;
    logic         check_ok;
    logic         fallback;
    logic         bank;
    logic         active;
    patch_state_e state;
  } patch_status_t;

  // HISTOGRAMS
  localparam int unsigned HIST_W = 48;
  localparam int unsigned N_HIST_BIN = N_PSTATE + 4 + 4;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // BUDGET AND TELEMETRY
  localparam int unsigned INSTANCE_ID_W = 8;
  localparam int unsigned TEL_DROP_W = 8;

  // BUDGET BORROWING
  localparam int unsigned N_SIDE = 2;
  localparam int unsigned SIDE_W = 0;  // west link side
  localparam int unsigned SIDE_E = 1;  // east link side
  localparam int unsigned LINK_TAG_W = 2;
  localparam int unsigned LINK_AMT_W = 16;  // milliwatts
  localparam int unsigned GIN_W = LINK_AMT_W + 1;  // sum over both sides
  localparam int unsigned LINK_DROP_W = 16;
  localparam int unsigned XCHG_SAMPLE = 66;  // cycles before the cap tick: values sampled
  localparam int unsigned XCHG_REQ = 64;  // REQ on o_link
  localparam int unsigned XCHG_REQ_LAST = 50;  // last i_link cycle for a REQ
  localparam int unsigned XCHG_GRANT = 48;  // GRANT on o_link, first i_link cycle for it
  localparam int unsigned XCHG_GRANT_LAST = 34;  // last i_link cycle for a GRANT

  typedef logic [LINK_AMT_W-1:0] link_amt_t;

  typedef enum logic {
    LINK_REQ   = 1'b0,
    LINK_GRANT = 1'b1
  } link_kind_e;

  typedef struct packed {
    logic                  valid;
    link_kind_e            kind;
    logic [LINK_TAG_W-1:0] tag;
    link_amt_t             amount;
  } link_msg_t;

  typedef struct packed {
    link_amt_t lend_max;
    link_amt_t lend_margin;
    link_amt_t hyst;
    link_amt_t req;
    logic      east_en;
    logic      west_en;
    logic      lend_en;
    logic      borrow_en;
  } borrow_cfg_t;

  typedef struct packed {
    link_amt_t [N_SIDE-1:0] g_out;  // lent to each side
    link_amt_t [N_SIDE-1:0] g_in;   // borrowed from each side
  } lease_t;

  // ISSUE HINTS
  localparam int unsigned HINT_LEAD_W = 5;
  localparam int unsigned HINT_STEP_W = 4;
  localparam int unsigned HINT_PRE_W = 4;
  localparam int unsigned HINT_HOLD_W = 5;  // HOLD - 1
  localparam int unsigned HINT_DELAY = 3;  // port to o_pre_stretch
  localparam int unsigned HINT_VEC_W = 64;  // schedule vector
  localparam int unsigned HINT_ALLOW_CYCLES = 400;  // allowance window
  localparam int unsigned HINT_DUTY_W = 9;
  localparam int unsigned HINT_CNT_W = 48;
  localparam int unsigned N_HINT_CNT = 11;

  // Hint counter index
  localparam int unsigned HCNT_VALID = 0;
  localparam int unsigned HCNT_TAKEN = 1;
  localparam int unsigned HCNT_ABSORBED = 2;
  localparam int unsigned HCNT_LATE = 3;
  localparam int unsigned HCNT_GATED = 4;
  localparam int unsigned HCNT_PSTATE = 5;
  localparam int unsigned HCNT_STEP = 6;
  localparam int unsigned HCNT_CLIPPED = 7;
  localparam int unsigned HCNT_PRE_CYCLES = 8;
  localparam int unsigned HCNT_DROOP_PRE = 9;
  localparam int unsigned HCNT_DROOP_BARE = 10;

  typedef logic [HINT_CNT_W-1:0] hint_cnt_t;

  typedef struct packed {
    logic                   valid;
    logic [HINT_LEAD_W-1:0] lead;
    logic [HINT_STEP_W-1:0] step;  // step + 1 sixteenths of the array
  } issue_hint_t;

  typedef struct packed {
    logic                   en;
    logic [HINT_STEP_W-1:0] step_min;
    pstate_t                pstate_min;
    logic [HINT_PRE_W-1:0]  pre;
    logic [HINT_HOLD_W-1:0] hold_m1;  // HOLD - 1
    logic [HINT_DUTY_W-1:0] duty_max;
  } hint_cfg_t;


  // VMIN TRIM
  localparam int unsigned SRC_TRIM = 11;  // event source, after HINT
  localparam int unsigned STS_TRIM_OVF = 24;
  localparam int unsigned STS_TRIM_BACKOFF = 25;
  localparam int unsigned TRIM_W = 4;  // trim of one P-state, VID steps
  localparam int unsigned TRIM_CLEAN_W = 8;  // TRIM_CLEAN and the clean-time counts, windows
  localparam int unsigned TRIM_BLANK_W = 4;  // TRIM_BLANK, windows
  localparam int unsigned TRIM_HYST_W = 5;  // TRIM_UP_HYST, margin counts
  localparam int unsigned TRIM_HOLD_W = 8;  // TRIM_HOLDOFF and the hold-off count, windows
  localparam int unsigned HEADROOM_W = MARGIN_W + 1;  // signed margin minus target
  localparam int unsigned TRIM_RSQ_W = 20;  // round(2^32 / VID^2)
  localparam int unsigned TRIM_F2_W = 16;  // V^2 ratio, UQ1.15, at most 0x8000
  localparam int unsigned TRIM_SQ_W = 2 * VID_W;  // (VID - g)^2
  localparam int unsigned TRIM_Q_W = TRIM_SQ_W + TRIM_RSQ_W;  // (VID - g)^2 x RSQ
  localparam int unsigned TRIM_CNT_W = 48;
  localparam int unsigned N_TRIM_CNT = 4;
  localparam int unsigned TRIM_CORR_CYCLES = 399;  // window start to corrected factors ready
  localparam int unsigned TRIM_STAY = 10;  // cap ticks at one command before a rise may stay
  localparam int unsigned TRIM_STAY_W = $clog2(TRIM_STAY + 1);

  // Trim counter index
  localparam int unsigned TCNT_RISE = 0;
  localparam int unsigned TCNT_FALL = 1;
  localparam int unsigned TCNT_BACKOFF = 2;
  localparam int unsigned TCNT_CLEAR = 3;

  typedef logic [TRIM_W-1:0] trim_t;
  typedef trim_t [N_PSTATE-1:0] trim_vec_t;  // entries 0 and 1 are always 0
  typedef vid_t [N_PSTATE-1:0] vid_col_t;
  typedef ratio_t [N_PSTATE-1:0] ratio_col_t;
  typedef logic signed [HEADROOM_W-1:0] headroom_t;
  typedef logic [TRIM_CNT_W-1:0] trim_cnt_t;

  // Active TRIM_CFG, TRIM_CFG2 and TRIM_TARGET
  typedef struct packed {
    logic                                  en;
    logic [N_MARGIN-1:0]                   mask;
    trim_t                                 max;
    trim_t                                 backoff;
    vid_t                                  vid_min;
    logic [TRIM_CLEAN_W-1:0]               clean;
    logic [TRIM_BLANK_W-1:0]               blank;
    logic [TRIM_HYST_W-1:0]                up_hyst;
    temp_t                                 temp_band;
    logic [TRIM_HOLD_W-1:0]                holdoff;
    logic [N_MARGIN-1:0][MARGIN_W-1:0]     target;  // [sensor]
  } trim_cfg_t;

  // Active TRIM_RSQ and TRIM_LR, indexed by P-state; entries 0 and 1 are 0 and unused
  typedef struct packed {
    logic [N_PSTATE-1:0][TRIM_RSQ_W-1:0] rsq;  // reciprocal of VID^2, round(2^32 / VID^2)
    factor_t [N_PSTATE-1:0]              lr;   // leakage ratio per VID step, UQ1.15
  } trim_fac_t;

  // Sequencer to alb_trim, alb_est and alb_regs
  typedef struct packed {
    vid_col_t  vid;     // VID column of the sequencer's table copy
    trim_vec_t in_force;  // trims in force
    pstate_t   target;  // target T, equal to the settled P-state while idle
    logic      adopt;   // table copy of an adoption in this cycle (combinational)
  } trim_seq_t;

  // alb_trim to alb_regs
  typedef struct packed {
    trim_vec_t                       req;      // requested trims
    trim_cnt_t [N_TRIM_CNT-1:0]      cnt;      // counters in TCNT order
    logic [N_TRIM_CNT-1:0]           cnt_ovf;  // sticky overflow bits
    logic                            sts_ovf;  // an overflow bit rose
    logic                            sts_backoff;  // a TRIM_BACKOFF record was raised
    logic [TRIM_HOLD_W-1:0]          holdoff;  // hold-off count, windows
  } trim_stat_t;

  // Estimator factor correction (alb_est_trim to alb_est_counters)
  typedef struct packed {
    logic [N_PSTATE-1:0] bypass;  // trim in force at the latch was 0: use the table entry
    factor_t [N_PSTATE-1:0] v2;   // corrected V2
    factor_t [N_PSTATE-1:0] vleak;  // corrected VLEAK
  } trim_corr_t;

  // RESET TRIM FACTORS: RSQ = round(2^32 / VID^2), LR = round(2^15 x ((VID - 8) / VID)^(3/8))
  // for the reset table; P0 and P1 are never trimmed and keep 0.
  function automatic trim_fac_t default_trim_fac();
    trim_fac_t f;
    f = '0;
    f.rsq[2]  = 20'd354956;  f.lr[2]  = 16'd31853;
    f.rsq[3]  = 20'd324761;  f.lr[3]  = 16'd31894;
    f.rsq[4]  = 20'd298262;  f.lr[4]  = 16'd31931;
    f.rsq[5]  = 20'd274878;  f.lr[5]  = 16'd31965;
    f.rsq[6]  = 20'd254140;  f.lr[6]  = 16'd31997;
    f.rsq[7]  = 20'd235664;  f.lr[7]  = 16'd32026;
    f.rsq[8]  = 20'd219131;  f.lr[8]  = 16'd32053;
    f.rsq[9]  = 20'd204279;  f.lr[9]  = 16'd32078;
    f.rsq[10] = 20'd190887;  f.lr[10] = 16'd32101;
    f.rsq[11] = 20'd178771;  f.lr[11] = 16'd32123;
    f.rsq[12] = 20'd167772;  f.lr[12] = 16'd32144;
    f.rsq[13] = 20'd157758;  f.lr[13] = 16'd32163;
    f.rsq[14] = 20'd148615;  f.lr[14] = 16'd32181;
    f.rsq[15] = 20'd132561;  f.lr[15] = 16'd32214;
    return f;
  endfunction

  typedef struct packed {
    logic [INSTANCE_ID_W-1:0] instance_id;
    logic [TS_W-1:0]          ts;           // global time of boundary B
    logic                     period_bnd;
    logic                     cap_tick;
    logic                     emerg;
    logic [REASON_W-1:0]      reason;
    pstate_t                  cmd;
    pstate_t                  settled;
    pstate_t                  cap_ceil;
    temp_t                    temp;
    power_t                   p100;
    power_t                   budget;       // effective budget E of cycle B
    logic [TEL_DROP_W-1:0]    drops;
    power_t                   alloc;        // allocation A of cycle B
    logic [GIN_W-1:0]         g_in;
    link_amt_t                g_out;
    logic [11:0]              reserved;
  } tel_rec_t;


  // VISIT COUNTERS
  localparam int unsigned SRC_VISIT = 12;  // event source, after TRIM
  localparam int unsigned STS_VISIT_ECC = 26;
  localparam int unsigned VISIT_ENTRIES = POLICY_DEPTH;
  localparam int unsigned VISIT_ADDR_W = POLICY_IDX_W;
  localparam int unsigned VISIT_COUNT_W = 32;
  localparam int unsigned VISIT_CHECK_W = 6;
  localparam int unsigned VISIT_WORD_W = VISIT_COUNT_W + VISIT_CHECK_W + 1;  // {p, c, d}
  localparam int unsigned VISIT_SMALL_W = 16;  // refused, changes, saturating and error counts
  localparam int unsigned VISIT_TABLE_W = 3;  // PATCH_STATUS bits 4:2
  localparam int unsigned VISIT_TABLE_LSB = 2;
  localparam int unsigned VISIT_HANDOVER = 4;  // taken swap at B to the readout in B+4
  localparam int unsigned VISIT_REG_SEL_W = 4;  // word offset inside 0x700 to 0x73C

  // Word offsets of the visit registers from 0x700
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_CTRL = VISIT_REG_SEL_W'(0);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_STATUS = VISIT_REG_SEL_W'(1);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_ADDR = VISIT_REG_SEL_W'(2);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_DATA = VISIT_REG_SEL_W'(3);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_COUNTED = VISIT_REG_SEL_W'(4);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_MISSED = VISIT_REG_SEL_W'(5);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_FIRST_LO = VISIT_REG_SEL_W'(6);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_FIRST_HI = VISIT_REG_SEL_W'(7);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_LAST_LO = VISIT_REG_SEL_W'(8);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_LAST_HI = VISIT_REG_SEL_W'(9);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_TABLE = VISIT_REG_SEL_W'(10);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_CRC = VISIT_REG_SEL_W'(11);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_ERRS = VISIT_REG_SEL_W'(12);
  localparam logic [VISIT_REG_SEL_W-1:0] VREG_SAT = VISIT_REG_SEL_W'(13);
  localparam int unsigned N_VREG = 14;

  typedef logic [VISIT_COUNT_W-1:0] visit_count_t;
  typedef logic [VISIT_WORD_W-1:0] visit_word_t;
  typedef logic [VISIT_CHECK_W-1:0] visit_check_t;
  typedef visit_check_t [VISIT_COUNT_W-1:0] visit_columns_t;

  // Active VISIT_CFG
  typedef struct packed {logic en;} visit_cfg_t;

  // Register file to alb_visit; the write strobes pulse in the access's completing cycle
  typedef struct packed {
    logic                       swap;
    logic                       clear;
    logic                       addr_we;
    logic [VISIT_ADDR_W-1:0]    addr_data;
    logic [VISIT_ADDR_W-1:0]    addr_mask;  // byte strobes of the write
    logic                       data_rd;    // VISIT_DATA read in its access phase
    logic [VISIT_REG_SEL_W-1:0] sel;        // register of the access phase
  } visit_req_t;

  // alb_visit to the register file
  typedef struct packed {
    logic                  ready;  // a VISIT_DATA read completes in this cycle
    logic                  error;  // and returns PSLVERR
    logic [APB_DATA_W-1:0] rdata;  // image of the selected register
  } visit_rsp_t;

  typedef struct packed {
    visit_count_t data;        // corrected count, or the raw count after a double-bit error
    logic         single_err;
    logic         double_err;
  } visit_check_result_t;

  // SECDED CODE
  // Column of data bit k: the k-th 6-bit value with two or more bits set
  function automatic visit_columns_t visit_columns();
    visit_columns_t cols;
    int unsigned    k;
    int unsigned    ones;
    cols = '0;
    k    = 0;
    for (int unsigned v = 3; v < 64; v++) begin
      ones = 0;
      for (int unsigned j = 0; j < VISIT_CHECK_W; j++) ones += (v >> j) & 1;
      if (ones >= 2 && k < VISIT_COUNT_W) begin
        cols[k] = visit_check_t'(v);
        k++;
      end
    end
    return cols;
  endfunction

  localparam visit_columns_t VISIT_H = visit_columns();

  function automatic visit_check_t visit_check_bits(input visit_count_t d);
    visit_check_t c;
    c = '0;
    for (int unsigned k = 0; k < VISIT_COUNT_W; k++) begin
      if (d[k]) c ^= VISIT_H[k];
    end
    return c;
  endfunction

  function automatic visit_word_t visit_encode(input visit_count_t d);
    visit_check_t c;
    c = visit_check_bits(d);
    return {^{c, d}, c, d};
  endfunction

  function automatic visit_check_result_t visit_decode(input visit_word_t w);
    visit_check_result_t r;
    visit_count_t        d;
    visit_check_t        s;
    logic                q;
    logic                column;
    d      = w[VISIT_COUNT_W-1:0];
    s      = w[VISIT_WORD_W-2:VISIT_COUNT_W] ^ visit_check_bits(d);
    q      = ^w;
    column = 1'b0;
    for (int unsigned k = 0; k < VISIT_COUNT_W; k++) begin
      if (s == VISIT_H[k]) begin
        d[k]   = !d[k];
        column = 1'b1;
      end
    end
    r.single_err = q && (s == '0 || $countones(s) == 1 || column);
    r.double_err = !r.single_err && (s != '0 || q);
    r.data       = r.single_err ? d : w[VISIT_COUNT_W-1:0];
    return r;
  endfunction


  // AUTHENTICATED PATCH TABLES
  localparam int unsigned STS_AUTH_FAIL = 27;
  localparam int unsigned AUTH_KEY_W = 256;
  localparam int unsigned AUTH_TAG_W = 256;  // HMAC-SHA-256 tag
  localparam int unsigned AUTH_VERSION_W = 32;
  localparam int unsigned AUTH_FAIL_COUNT_W = 8;
  localparam int unsigned AUTH_ENGINE_CYCLES = 4694;  // engine start to done
  localparam int unsigned AUTH_RESULT_CYCLES = 4960;  // ARM write to tag result
  localparam int unsigned AUTH_REASON_LSB = 12;  // AUTH_FAIL data: reason, then version[11:0]

  typedef logic [AUTH_KEY_W-1:0] auth_key_t;
  typedef logic [AUTH_TAG_W-1:0] auth_tag_t;
  typedef logic [AUTH_VERSION_W-1:0] auth_version_t;

  typedef enum logic [1:0] {
    AUTH_RSN_NONE    = 2'd0,
    AUTH_RSN_TAG     = 2'd1,
    AUTH_RSN_VERSION = 2'd2,
    AUTH_RSN_KEY     = 2'd3
  } auth_reason_e;

  typedef enum logic [1:0] {
    AUTH_RES_NONE = 2'd0,
    AUTH_RES_PASS = 2'd1,
    AUTH_RES_FAIL = 2'd2
  } auth_result_e;

  // Phase of a check that includes a tag check
  typedef enum logic [1:0] {
    AUTH_PHASE_CRC   = 2'd0,  // CRC read, or no check
    AUTH_PHASE_WAIT  = 2'd1,  // CRC matched
    AUTH_PHASE_START = 2'd2,  // engine start pulse
    AUTH_PHASE_TAG   = 2'd3   // engine running
  } auth_phase_e;

  typedef struct packed {
    logic [AUTH_FAIL_COUNT_W-1:0] fail_count;  // saturating
    auth_reason_e                 reason;      // of the last failure
    auth_result_e                 result;      // of the last tag check
    logic                         flag;        // active table authenticated
    logic                         running;     // tag check running
    logic                         key_valid;
    logic                         lock;        // AUTH_CTRL.LOCK
    logic                         required;    // strap or LOCK
  } auth_status_t;


  // PER-UNIT ACTIVE CONFIGURATION
  typedef struct packed {
    logic [N_MARGIN-1:0][N_DROOP_LEVEL-1:0][MARGIN_W-1:0] th;    // [sensor][level-1]
    logic [N_MARGIN-1:0][N_DROOP_LEVEL-1:0][MARGIN_W-1:0] gth;   // guard set
    margin_t                                              hyst;
    logic [DROOP_HOLD_W-1:0]                              hold;
  } droop_cfg_t;

  typedef struct packed {
    logic [N_EVENT-1:0][WEIGHT_W-1:0] weight;
    logic [N_LEAK_SEG-1:0][15:0]      leak_base;
    logic [N_LEAK_SEG-1:0][15:0]      leak_slope;
    logic [EWMA_SHIFT_W-1:0]          k_p10;
    logic [EWMA_SHIFT_W-1:0]          k_p100;
    logic [EWMA_SHIFT_W-1:0]          k_p1ms;
    logic [EWMA_SHIFT_W-1:0]          k_util;
    logic [EWMA_SHIFT_W-1:0]          k_act;
    logic [EWMA_COEF_W-1:0]           m_p10;
    logic [EWMA_COEF_W-1:0]           m_p100;
    logic [EWMA_COEF_W-1:0]           m_p1ms;
    logic [EWMA_COEF_W-1:0]           m_util;
    logic [ACT_W-1:0]                 act_init;  // PRED_CFG
  } est_cfg_t;

  typedef struct packed {
    logic [N_UTIL_EDGE-1:0][UTIL_W-1:0] util_edge;
    util_t                              util_hyst;
    logic [N_TEMP_EDGE-1:0][TEMP_W-1:0] temp_edge;
    temp_t                              temp_hyst;
    logic [N_HEAD_EDGE-1:0][HEAD_W-1:0] head_edge;  // signed
    logic [HEAD_W-2:0]                  head_hyst;
  } quant_cfg_t;

  typedef struct packed {
    pstate_t               policy_min;
    pstate_t               safe_pstate;
    logic [THROTTLE_W-1:0] safe_throttle;
  } policy_cfg_t;

  typedef struct packed {
    logic                     en;
    logic signed [GAIN_W-1:0] kp;
    logic signed [GAIN_W-1:0] ki;
    logic [3:0]               eshift;
  } cap_cfg_t;

  typedef struct packed {
    pstate_t     qos_floor;
    temp_t       throt_temp;
    temp_t       trip_temp;
    temp_t       therm_hyst;
    pstate_t     throt_pstate;
    pstate_t     trip_pstate;
    pstate_t     ilim_pstate;
    logic [15:0] ilim_hold;
    power_t      peak_power;
    pstate_t     peak_pstate;
    vid_t        vmax;
    logic [3:0]  stale_periods;
    pstate_t     stale_pstate;
    pstate_t     brake_pstate;
    pstate_t     droop_pstate;
  } arb_cfg_t;

  typedef struct packed {
    logic [7:0] slew_cps;  // cycles per VID step
    logic [15:0] settle_margin;
    logic [15:0] lock_timeout;
  } dvfs_cfg_t;

  // DEFAULT P-STATE TABLE
  function automatic pstate_table_t default_pstate_table();
    pstate_table_t t;
    t[0]  = '{vleak: 16'd2877, v2: 16'd6473, ratio: 10'd50, vid: 8'd80};
    t[1]  = '{vleak: 16'd5619, v2: 16'd10114, ratio: 10'd100, vid: 8'd100};
    t[2]  = '{vleak: 16'd7478, v2: 16'd12237, ratio: 10'd150, vid: 8'd110};
    t[3]  = '{vleak: 16'd8545, v2: 16'd13375, ratio: 10'd200, vid: 8'd115};
    t[4]  = '{vleak: 16'd9709, v2: 16'd14564, ratio: 10'd250, vid: 8'd120};
    t[5]  = '{vleak: 16'd10974, v2: 16'd15802, ratio: 10'd300, vid: 8'd125};
    t[6]  = '{vleak: 16'd12344, v2: 16'd17092, ratio: 10'd350, vid: 8'd130};
    t[7]  = '{vleak: 16'd13824, v2: 16'd18432, ratio: 10'd400, vid: 8'd135};
    t[8]  = '{vleak: 16'd15418, v2: 16'd19823, ratio: 10'd450, vid: 8'd140};
    t[9]  = '{vleak: 16'd17129, v2: 16'd21264, ratio: 10'd500, vid: 8'd145};
    t[10] = '{vleak: 16'd18963, v2: 16'd22756, ratio: 10'd550, vid: 8'd150};
    t[11] = '{vleak: 16'd20923, v2: 16'd24298, ratio: 10'd600, vid: 8'd155};
    t[12] = '{vleak: 16'd23014, v2: 16'd25891, ratio: 10'd650, vid: 8'd160};
    t[13] = '{vleak: 16'd25240, v2: 16'd27534, ratio: 10'd700, vid: 8'd165};
    t[14] = '{vleak: 16'd27604, v2: 16'd29228, ratio: 10'd750, vid: 8'd170};
    t[15] = '{vleak: 16'd32768, v2: 16'd32768, ratio: 10'd800, vid: 8'd180};
    return t;
  endfunction

  function automatic pmode_e pstate_mode(pstate_t p);
    if (p == pstate_t'(PSTATE_RET)) return MODE_RET;
    if (p == pstate_t'(PSTATE_IDLE)) return MODE_IDLE;
    return MODE_ACTIVE;
  endfunction

  // Ratio of the highest P-state whose trimmed VID is at most v, else the ratio of P0
  function automatic ratio_t trimmed_max_ratio(input vid_t v, input vid_col_t vids,
                                               input trim_vec_t trims, input ratio_col_t ratios);
    ratio_t ratio;
    vid_t   trimmed;
    ratio = ratios[0];
    for (int unsigned p = 1; p < N_PSTATE; p++) begin
      trimmed = vids[p] - vid_t'(trims[p]);
      if (trimmed <= v) ratio = ratios[p];
    end
    return ratio;
  endfunction

endpackage
