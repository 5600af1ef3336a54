// DVFS sequencer: ordered regulator, FLL, clock-gate and retention steps toward the command.
module alb_dvfs
  import alb_pkg::*;
#(
    parameter pstate_t BOOT_PSTATE = pstate_t'(BOOT_PSTATE_DEFAULT)
) (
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
    output logic                           o_reg_req,
    output vid_t                           o_reg_vid,
    output tag_t                           o_reg_tag,
    input  logic                           i_reg_ack,
    input  tag_t                           i_reg_ack_tag,
    output logic                           o_fll_req,
    output ratio_t                         o_fll_ratio,
    output tag_t                           o_fll_tag,
    input  logic                           i_fll_lock,
    input  tag_t                           i_fll_lock_tag,
    output logic                           o_clk_gate,
    output logic                           o_retain,
    output pstate_t                        o_settled,
    output logic                           o_busy,
    output logic                           o_vtrans,
    output evt_t          [N_DVFS_EVT-1:0] o_evt,
    output logic                           o_sts_lock_tmo,
    output trim_seq_t                      o_seq,
    output ratio_col_t                     o_table_ratio
);

  localparam pstate_table_t DEFAULT_TABLE = default_pstate_table();
  localparam int unsigned SETTLE_CNT_W = 2 * VID_W + 1;  // 255 x 255 + 65535
  localparam int unsigned LOCK_CNT_W = 16;

  typedef vid_t [N_PSTATE-1:0] vid_column_t;
  typedef ratio_t [N_PSTATE-1:0] ratio_column_t;

  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_RUN   = 2'd1,
    PH_ADOPT = 2'd2
  } phase_e;

  typedef enum logic [1:0] {
    BOOT_FIRST  = 2'd0,
    BOOT_DUE    = 2'd1,
    BOOT_SECOND = 2'd2,
    BOOT_DONE   = 2'd3
  } boot_lock_e;

  // Ratio of the highest P-state whose VID is at most v, else the ratio of P0.
  function automatic ratio_t max_ratio(input vid_t v, input vid_column_t vids,
                                       input ratio_column_t ratios);
    ratio_t ratio;
    ratio = ratios[0];
    for (int unsigned p = 1; p < N_PSTATE; p++) begin
      if (vids[p] <= v) ratio = ratios[p];
    end
    return ratio;
  endfunction

  // STATE
  vid_column_t tab_vid_r;
  ratio_column_t tab_ratio_r;
  phase_e phase_r;
  pstate_t tgt_r;
  vid_t tgt_vid_r;  // trimmed VID of the target
  ratio_t tgt_ratio_r;
  trim_t tgt_trim_r;
  pstate_t settled_r;
  vid_t settled_vid_r;
  ratio_t limit_ratio_r;  // maxratio of the settled VID over the trims in force
  trim_vec_t force_r;
  logic gate_r;
  logic retain_r;
  logic boot_r;  // acknowledges ignored until the first settle wait ends
  logic boot_fll_r;  // first cycle out of reset
  boot_lock_e boot_lock_r;
  logic adopt_pend_r;
  logic resync_r;  // brake moved the ratio while idle
  ratio_t brake_ratio_r;

  logic reg_req_r;
  vid_t reg_vid_r;
  tag_t reg_tag_r;
  logic vid_wait_r;
  logic [SETTLE_CNT_W-1:0] settle_cnt_r;

  logic fll_req_r;
  ratio_t fll_ratio_r;
  tag_t fll_tag_r;
  logic lock_wait_r;
  logic [LOCK_CNT_W-1:0] lock_cnt_r;

  evt_t [N_DVFS_EVT-1:0] evt_r;
  logic sts_lock_tmo_r;

  // NEXT STATE
  vid_column_t tab_vid_nxt;
  ratio_column_t tab_ratio_nxt;
  phase_e phase_nxt;
  pstate_t tgt_nxt;
  vid_t tgt_vid_nxt;
  ratio_t tgt_ratio_nxt;
  trim_t tgt_trim_nxt;
  pstate_t settled_nxt;
  vid_t settled_vid_nxt;
  logic gate_nxt;
  logic retain_nxt;
  logic boot_nxt;
  boot_lock_e boot_lock_nxt;
  logic adopt_pend_nxt;
  logic resync_nxt;

  logic reg_req_nxt;
  vid_t reg_vid_nxt;
  tag_t reg_tag_nxt;
  logic vid_wait_nxt;
  logic [SETTLE_CNT_W-1:0] settle_cnt_nxt;

  logic fll_req_nxt;
  ratio_t fll_ratio_nxt;
  tag_t fll_tag_nxt;
  logic lock_wait_nxt;
  logic [LOCK_CNT_W-1:0] lock_cnt_nxt;

  evt_t [N_DVFS_EVT-1:0] evt_nxt;

  // TABLE LOOKUPS
  vid_column_t new_vid;
  ratio_column_t new_ratio;
  logic table_differs;
  ratio_t adopt_ratio;
  pmode_e tgt_mode;
  trim_vec_t trim_req;

  always_comb begin
    for (int unsigned p = 0; p < N_PSTATE; p++) begin
      new_vid[p]   = i_table[p].vid;
      new_ratio[p] = i_table[p].ratio;
    end
  end

  assign table_differs = (new_vid != tab_vid_r) || (new_ratio != tab_ratio_r);
  assign adopt_ratio   = max_ratio(settled_vid_r, new_vid, new_ratio);
  assign tgt_mode      = pstate_mode(tgt_r);

  // P0 and P1 never carry a trim
  always_comb begin
    for (int unsigned p = 0; p < N_PSTATE; p++) begin
      trim_req[p] = (pstate_mode(pstate_t'(p)) == MODE_ACTIVE) ? i_trim[p] : '0;
    end
  end

  // HANDSHAKES
  logic lock_hit;
  logic lock_expired;
  logic settle_hit;
  logic settle_done;
  logic settle_expiring;  // timeout ends in the next cycle
  logic [VID_W-1:0] steps_up;
  logic [VID_W-1:0] steps_down;
  logic [SETTLE_CNT_W-1:0] cycles_boot;
  logic [SETTLE_CNT_W-1:0] cycles_up;
  logic [SETTLE_CNT_W-1:0] cycles_down;
  logic [SETTLE_CNT_W-1:0] settle_cycles;

  assign lock_hit        = i_fll_lock && (i_fll_lock_tag == fll_tag_r);
  assign lock_expired    = lock_wait_r && !lock_hit && (lock_cnt_r >= i_cfg.lock_timeout);
  assign settle_hit      = i_reg_ack && (i_reg_ack_tag == reg_tag_r) && !boot_r;
  assign settle_done     = vid_wait_r && (settle_hit || (settle_cnt_r == '0));
  assign settle_expiring = vid_wait_r && (settle_cnt_r == SETTLE_CNT_W'(1'b1));

  // A raise counts from the settled bound, a lowering from the previous request. Each case
  // has its own multiply, and the VID compare only picks a product, because a compare in
  // front of the multiply does not fit the cycle.
  always_comb begin
    steps_up = tgt_vid_r - settled_vid_r;
    steps_down = reg_vid_r - tgt_vid_r;
    cycles_boot = SETTLE_CNT_W'({VID_W{1'b1}} * i_cfg.slew_cps) +
        SETTLE_CNT_W'(i_cfg.settle_margin);
    cycles_up = SETTLE_CNT_W'(steps_up * i_cfg.slew_cps) + SETTLE_CNT_W'(i_cfg.settle_margin);
    cycles_down = SETTLE_CNT_W'(steps_down * i_cfg.slew_cps) + SETTLE_CNT_W'(i_cfg.settle_margin);
    if (boot_r) settle_cycles = cycles_boot;
    else if (tgt_vid_r > settled_vid_r) settle_cycles = cycles_up;
    else settle_cycles = cycles_down;
  end

  // STEP DECODE
  logic wait_lock;
  logic wait_vid;
  logic engine_wait;
  logic step_ratio_down;
  logic step_gate;
  logic step_retain;
  logic step_vid;
  logic step_release;
  logic step_ratio_up;
  logic step_ungate;
  logic raise_allowed;
  logic cmd_below;
  logic trim_below;
  logic trim_move_due;
  logic brake_hit;
  logic brake_hold;

  // The engine sits on a lock only while the target ratio is not below the
  // requested one, and on a settle only while the target VID is the requested one.
  assign wait_lock = lock_wait_r && (tgt_ratio_r >= fll_ratio_r);
  assign wait_vid = vid_wait_r && (reg_vid_r == tgt_vid_r);
  assign engine_wait = wait_lock || wait_vid;

  assign step_ratio_down = fll_ratio_r > tgt_ratio_r;
  assign step_gate = (tgt_mode != MODE_ACTIVE) && !gate_r;
  assign step_retain = (tgt_mode == MODE_RET) && !retain_r;
  assign step_vid = (reg_vid_r != tgt_vid_r) || (settled_vid_r != tgt_vid_r);
  assign step_release = (tgt_mode != MODE_RET) && retain_r;
  assign step_ratio_up = fll_ratio_r < tgt_ratio_r;
  assign step_ungate = (tgt_mode == MODE_ACTIVE) && gate_r;
  assign raise_allowed   = (limit_ratio_r >= tgt_ratio_r) && (i_droop_level == '0) &&
      (i_cmd_next >= tgt_r) && !brake_hold;
  assign cmd_below = i_cmd < tgt_r;
  assign trim_below = (phase_r == PH_RUN) && (trim_req[tgt_r] < tgt_trim_r);

  // A downward trim move waits for the droop level to fall back to 0, an upward one does not.
  assign trim_move_due = (pstate_mode(
      settled_r
  ) == MODE_ACTIVE) && (i_cmd == settled_r) && (trim_req[settled_r] != force_r[settled_r]) &&
      ((trim_req[settled_r] < force_r[settled_r]) || (i_droop_level == '0));

  assign brake_hit = i_brake && (fll_ratio_r > brake_ratio_r);

  // Every other request source only lowers the ratio or repeats it, so holding step 6 is all
  // that keeps a raise above the brake ratio from leaving while the brake is up.
  assign brake_hold = i_brake && (tgt_ratio_r > brake_ratio_r);

  // SEQUENCER
  logic   engine_fll;
  logic   engine_vid;
  logic   engine_done;
  logic   engine_held;
  logic   redirect;
  logic   trim_redirect;
  logic   redirect_fll;
  logic   adopt_fll;
  logic   adopt_copy;
  logic   start;
  logic   fll_issue;
  ratio_t fll_issue_ratio;

  always_comb begin
    tab_vid_nxt     = tab_vid_r;
    tab_ratio_nxt   = tab_ratio_r;
    phase_nxt       = phase_r;
    tgt_nxt         = tgt_r;
    tgt_vid_nxt     = tgt_vid_r;
    tgt_ratio_nxt   = tgt_ratio_r;
    tgt_trim_nxt    = tgt_trim_r;
    settled_nxt     = settled_r;
    gate_nxt        = gate_r;
    retain_nxt      = retain_r;
    adopt_pend_nxt  = adopt_pend_r;
    resync_nxt      = resync_r;

    engine_fll      = 1'b0;
    engine_vid      = 1'b0;
    engine_done     = 1'b0;
    engine_held     = 1'b0;
    redirect        = 1'b0;
    trim_redirect   = 1'b0;
    redirect_fll    = 1'b0;
    adopt_fll       = 1'b0;
    adopt_copy      = 1'b0;
    start           = 1'b0;
    fll_issue_ratio = fll_ratio_r;

    // Step list
    if (phase_r == PH_RUN && !engine_wait && !brake_hit && (boot_lock_r == BOOT_DONE)) begin
      if (step_ratio_down) engine_fll = 1'b1;
      else if (step_gate) gate_nxt = 1'b1;
      else if (step_retain) retain_nxt = 1'b1;
      else if (step_vid) begin
        // A redirect can leave a settle wait running. Hold the new request until that wait is
        // over, because one issued a cycle before its timeout would show in the cycle it ends,
        // and one issued in the end cycle would count its timeout from the old bound.
        if (!settle_done && !settle_expiring) engine_vid = 1'b1;
      end else if (step_release) retain_nxt = 1'b0;
      else if (step_ratio_up) begin
        if (raise_allowed) engine_fll = 1'b1;
        else engine_held = 1'b1;
      end else if (step_ungate) gate_nxt = 1'b0;
      else engine_done = 1'b1;
    end

    // Redirect
    if (phase_r == PH_RUN && !engine_done) begin
      redirect = cmd_below || (engine_held && (i_cmd != tgt_r));
      trim_redirect = !redirect && trim_below;
    end

    // A redirect takes the cycle, so no step acts in it. A held raise has taken no step, so
    // only a lower command or a fallen trim cancels one, which keeps the late next command off
    // the port paths.
    if (cmd_below || trim_below) begin
      engine_fll = 1'b0;
      engine_vid = 1'b0;
      gate_nxt   = gate_r;
      retain_nxt = retain_r;
    end

    if (redirect) begin
      tgt_nxt       = i_cmd;
      tgt_vid_nxt   = tab_vid_r[i_cmd] - vid_t'(trim_req[i_cmd]);
      tgt_ratio_nxt = tab_ratio_r[i_cmd];
      tgt_trim_nxt  = trim_req[i_cmd];
      redirect_fll  = !brake_hit && (tab_ratio_r[i_cmd] < fll_ratio_r);
    end

    // The ratio already fits the target, so a trim redirect requests none.
    if (trim_redirect) begin
      tgt_vid_nxt  = tab_vid_r[tgt_r] - vid_t'(trim_req[tgt_r]);
      tgt_trim_nxt = trim_req[tgt_r];
    end

    if (engine_done) begin
      settled_nxt = tgt_r;
      phase_nxt   = PH_IDLE;
    end

    // Table adoption
    if (phase_r == PH_ADOPT && !lock_wait_r && !brake_hit) begin
      if (fll_ratio_r > adopt_ratio) adopt_fll = 1'b1;
      else adopt_copy = 1'b1;
    end

    if (adopt_copy) begin
      tab_vid_nxt    = new_vid;
      tab_ratio_nxt  = new_ratio;
      adopt_pend_nxt = 1'b0;
      start          = 1'b1;
    end

    // Idle
    // A commit that leaves the ratio and VID columns as they are is dropped in the same cycle,
    // so it never delays a start.
    if (phase_r == PH_IDLE) begin
      if (adopt_pend_r && table_differs) begin
        phase_nxt = PH_ADOPT;
      end else begin
        adopt_pend_nxt = 1'b0;
        if ((i_cmd != settled_r) || resync_r || trim_move_due) start = 1'b1;
      end
    end

    // The adopted table is read straight from the input in its copy cycle.
    if (start) begin
      phase_nxt     = PH_RUN;
      tgt_nxt       = i_cmd;
      tgt_vid_nxt   = adopt_copy ? new_vid[i_cmd] : tab_vid_r[i_cmd] - vid_t'(trim_req[i_cmd]);
      tgt_ratio_nxt = adopt_copy ? new_ratio[i_cmd] : tab_ratio_r[i_cmd];
      tgt_trim_nxt  = adopt_copy ? '0 : trim_req[i_cmd];
      resync_nxt    = 1'b0;
    end

    if (i_table_commit) adopt_pend_nxt = 1'b1;
    if (brake_hit && phase_r == PH_IDLE && !start) resync_nxt = 1'b1;

    // FLL request source
    if (brake_hit) fll_issue_ratio = brake_ratio_r;
    else if (redirect_fll) fll_issue_ratio = tab_ratio_r[i_cmd];
    else if (engine_fll) fll_issue_ratio = tgt_ratio_r;
    else if (adopt_fll) fll_issue_ratio = adopt_ratio;
  end

  // BOOT LOCKS
  // A request from before the reset can lock with the first boot tag, because both tags restart
  // at 0. The FLL locks in order and lets at most one older request lock after a new one shows,
  // so only the lock of a second request of P0's ratio proves that the FLL has reached it.
  logic lock_end;
  logic boot_issue;

  assign lock_end   = lock_wait_r && lock_hit && !fll_issue;
  assign boot_issue = boot_fll_r || (boot_lock_r == BOOT_DUE);

  always_comb begin
    boot_lock_nxt = boot_lock_r;
    case (boot_lock_r)
      BOOT_FIRST:  if (lock_end) boot_lock_nxt = BOOT_DUE;
      BOOT_DUE:    boot_lock_nxt = BOOT_SECOND;
      BOOT_SECOND: if (lock_end) boot_lock_nxt = BOOT_DONE;
      BOOT_DONE:   ;
      default:     ;
    endcase
  end

  assign fll_issue = brake_hit || redirect_fll || engine_fll || adopt_fll || lock_expired
      || boot_issue;

  // FLL PORT
  always_comb begin
    fll_req_nxt   = 1'b0;
    fll_ratio_nxt = fll_ratio_r;
    fll_tag_nxt   = fll_tag_r;
    lock_wait_nxt = lock_wait_r;
    lock_cnt_nxt  = lock_cnt_r;
    if (fll_issue) begin
      fll_req_nxt   = 1'b1;
      fll_ratio_nxt = fll_issue_ratio;
      fll_tag_nxt   = fll_tag_r + 1'b1;
      lock_wait_nxt = 1'b1;
      lock_cnt_nxt  = '0;
    end else if (lock_hit) begin
      lock_wait_nxt = 1'b0;
    end else if (lock_wait_r) begin
      lock_cnt_nxt = lock_cnt_r + 1'b1;
    end
  end

  // REGULATOR PORT
  always_comb begin
    reg_req_nxt     = 1'b0;
    reg_vid_nxt     = reg_vid_r;
    reg_tag_nxt     = reg_tag_r;
    vid_wait_nxt    = vid_wait_r;
    settle_cnt_nxt  = settle_cnt_r;
    settled_vid_nxt = settled_vid_r;
    boot_nxt        = boot_r;
    if (engine_vid) begin
      reg_req_nxt     = 1'b1;
      reg_vid_nxt     = tgt_vid_r;
      reg_tag_nxt     = reg_tag_r + 1'b1;
      vid_wait_nxt    = 1'b1;
      settle_cnt_nxt  = settle_cycles;
      settled_vid_nxt = (tgt_vid_r < settled_vid_r) ? tgt_vid_r : settled_vid_r;
    end else if (settle_done) begin
      vid_wait_nxt    = 1'b0;
      settled_vid_nxt = reg_vid_r;
      boot_nxt        = 1'b0;
    end else if (vid_wait_r) begin
      settle_cnt_nxt = settle_cnt_r - 1'b1;
    end
  end

  // TRIMS IN FORCE
  // Keep the ratio limit of the settled VID in a register, one cycle ahead of the bound it
  // follows, because the table search is too slow in front of the raise decision. No settle is
  // pending outside a transition, so the copy cycle of an adoption never moves the bound.
  alb_dvfs_force u_force (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tab_vid    (tab_vid_r),
      .i_tab_ratio  (tab_ratio_r),
      .i_trim       (trim_req),
      .i_idle       (phase_r == PH_IDLE),
      .i_run        (phase_r == PH_RUN),
      .i_tgt        (tgt_r),
      .i_tgt_trim   (tgt_trim_r),
      .i_tgt_vid    (tgt_vid_r),
      .i_settled    (settled_r),
      .i_settled_vid(settled_vid_r),
      .i_reg_vid    (reg_vid_r),
      .i_vid_wait   (vid_wait_r),
      .i_vid_req    (engine_vid),
      .i_settle_done(settle_done),
      .i_adopt_copy (adopt_copy),
      .i_adopt_ratio(adopt_ratio),
      .o_force      (force_r),
      .o_limit_ratio(limit_ratio_r)
  );

  // EVENTS
  // A lock timeout can meet a redirect, so it has a lane of its own. The step lane's three
  // events fall in different phases or steps and never meet.
  always_comb begin
    evt_nxt = '0;
    if (redirect) begin
      evt_nxt[DVFS_EVT_STEP].valid = 1'b1;
      evt_nxt[DVFS_EVT_STEP].code  = EVT_REDIRECT;
      evt_nxt[DVFS_EVT_STEP].data  = EVT_DATA_W'({tgt_r, i_cmd});
    end else if (trim_redirect) begin
      evt_nxt[DVFS_EVT_STEP].valid = 1'b1;
      evt_nxt[DVFS_EVT_STEP].code  = EVT_REDIRECT;
      evt_nxt[DVFS_EVT_STEP].data  = EVT_DATA_W'({tgt_r, tgt_r});
    end else if (adopt_copy) begin
      evt_nxt[DVFS_EVT_STEP].valid = 1'b1;
      evt_nxt[DVFS_EVT_STEP].code  = EVT_TABLE_ADOPT;
    end else if (engine_done) begin
      evt_nxt[DVFS_EVT_STEP].valid = 1'b1;
      evt_nxt[DVFS_EVT_STEP].code  = EVT_DVFS_DONE;
      evt_nxt[DVFS_EVT_STEP].data  = EVT_DATA_W'(tgt_r);
    end

    if (lock_expired) begin
      evt_nxt[DVFS_EVT_LOCK].valid = 1'b1;
      evt_nxt[DVFS_EVT_LOCK].code  = EVT_LOCK_TMO;
      evt_nxt[DVFS_EVT_LOCK].data  = EVT_DATA_W'(fll_tag_r);
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < N_PSTATE; p++) begin
        tab_vid_r[p]   <= DEFAULT_TABLE[p].vid;
        tab_ratio_r[p] <= DEFAULT_TABLE[p].ratio;
      end
      phase_r        <= PH_RUN;
      tgt_r          <= BOOT_PSTATE;
      tgt_vid_r      <= DEFAULT_TABLE[BOOT_PSTATE].vid;
      tgt_ratio_r    <= DEFAULT_TABLE[BOOT_PSTATE].ratio;
      tgt_trim_r     <= '0;
      settled_r      <= pstate_t'(PSTATE_RET);
      settled_vid_r  <= '0;
      gate_r         <= 1'b1;
      retain_r       <= 1'b1;
      boot_r         <= 1'b1;
      boot_fll_r     <= 1'b1;
      boot_lock_r    <= BOOT_FIRST;
      adopt_pend_r   <= 1'b0;
      resync_r       <= 1'b0;
      brake_ratio_r  <= DEFAULT_TABLE[PSTATE_RET].ratio;
      reg_req_r      <= 1'b0;
      reg_vid_r      <= '0;
      reg_tag_r      <= '0;
      vid_wait_r     <= 1'b0;
      settle_cnt_r   <= '0;
      fll_req_r      <= 1'b0;
      fll_ratio_r    <= DEFAULT_TABLE[PSTATE_RET].ratio;
      fll_tag_r      <= '0;
      lock_wait_r    <= 1'b0;
      lock_cnt_r     <= '0;
      evt_r          <= '0;
      sts_lock_tmo_r <= 1'b0;
    end else begin
      tab_vid_r      <= tab_vid_nxt;
      tab_ratio_r    <= tab_ratio_nxt;
      phase_r        <= phase_nxt;
      tgt_r          <= tgt_nxt;
      tgt_vid_r      <= tgt_vid_nxt;
      tgt_ratio_r    <= tgt_ratio_nxt;
      tgt_trim_r     <= tgt_trim_nxt;
      settled_r      <= settled_nxt;
      settled_vid_r  <= settled_vid_nxt;
      gate_r         <= gate_nxt;
      retain_r       <= retain_nxt;
      boot_r         <= boot_nxt;
      boot_fll_r     <= 1'b0;
      boot_lock_r    <= boot_lock_nxt;
      adopt_pend_r   <= adopt_pend_nxt;
      resync_r       <= resync_nxt;
      brake_ratio_r  <= tab_ratio_r[i_brake_pstate];
      reg_req_r      <= reg_req_nxt;
      reg_vid_r      <= reg_vid_nxt;
      reg_tag_r      <= reg_tag_nxt;
      vid_wait_r     <= vid_wait_nxt;
      settle_cnt_r   <= settle_cnt_nxt;
      fll_req_r      <= fll_req_nxt;
      fll_ratio_r    <= fll_ratio_nxt;
      fll_tag_r      <= fll_tag_nxt;
      lock_wait_r    <= lock_wait_nxt;
      lock_cnt_r     <= lock_cnt_nxt;
      evt_r          <= evt_nxt;
      sts_lock_tmo_r <= lock_expired;
    end
  end

  // OUTPUTS
  assign o_reg_req      = reg_req_r;
  assign o_reg_vid      = reg_vid_r;
  assign o_reg_tag      = reg_tag_r;
  assign o_fll_req      = fll_req_r;
  assign o_fll_ratio    = fll_ratio_r;
  assign o_fll_tag      = fll_tag_r;
  assign o_clk_gate     = gate_r;
  assign o_retain       = retain_r;
  assign o_settled      = settled_r;
  assign o_busy         = (phase_r != PH_IDLE);
  assign o_vtrans       = vid_wait_r;
  assign o_evt          = evt_r;
  assign o_sts_lock_tmo = sts_lock_tmo_r;

  assign o_seq.vid      = tab_vid_r;
  assign o_table_ratio  = tab_ratio_r;
  assign o_seq.in_force = force_r;
  assign o_seq.target   = tgt_r;
  assign o_seq.adopt    = adopt_copy;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The columns go in as arguments, so that the assertions read their sampled values.
  a_ratio_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fll_ratio_r <= trimmed_max_ratio(
      settled_vid_r, tab_vid_r, force_r, tab_ratio_r
  ))
  else $error("dvfs: requested ratio above the trimmed maxratio of the settled VID");

  a_settle_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vid_wait_r |-> phase_r == PH_RUN)
  else $error("dvfs: settle wait outside a transition");

  a_reg_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_req_r |=> !reg_req_r)
  else $error("dvfs: regulator request longer than one cycle");

  a_reg_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && reg_tag_r != $past(
      reg_tag_r
  ) |-> reg_req_r && reg_tag_r == $past(
      reg_tag_r
  ) + 1'b1)
  else $error("dvfs: regulator tag moved without one request");

  // Back-to-back FLL strobes happen only when the brake follows another request,
  // and each carries its own tag.
  a_fll_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && fll_tag_r != $past(
      fll_tag_r
  ) |-> fll_req_r && fll_tag_r == $past(
      fll_tag_r
  ) + 1'b1)
  else $error("dvfs: FLL tag moved without one request");

  a_fll_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && fll_req_r |-> fll_tag_r != $past(
      fll_tag_r
  ))
  else $error("dvfs: FLL request without a new tag");

  a_vid_lower :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && reg_req_r && reg_vid_r < $past(
      reg_vid_r
  ) |-> fll_ratio_r <= trimmed_max_ratio(
      reg_vid_r, tab_vid_r, force_r, tab_ratio_r
  ))
  else $error("dvfs: VID lowered below what the requested ratio needs");

  a_step_event_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {redirect, trim_redirect, adopt_copy, engine_done}
  ))
  else $error("dvfs: two step-lane events in one cycle");

  a_single_transition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> phase_r != PH_RUN)
  else $error("dvfs: transition started while one is in flight");

  a_trim_redirect_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_redirect |-> phase_r == PH_RUN &&
      !start && trim_req[tgt_r] < tgt_trim_r)
  else $error("dvfs: trim redirect outside a transition");

  // A start toward the settled P-state with a trim above the one in force lowers the rail.
  // The brake's resync is excluded, because that start is not a trim move.
  a_no_down_in_droop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start && phase_r == PH_IDLE &&
      !resync_r && tgt_nxt == settled_r && tgt_trim_nxt > force_r[settled_r] |->
      i_droop_level == '0)
  else $error("dvfs: downward trim move started at droop level 1 or above");

  a_target_trim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pstate_mode(
      tgt_r
  ) != MODE_ACTIVE |-> tgt_trim_r == '0)
  else $error("dvfs: trim latched for P0 or P1");

  // Judge a voltage move by its target alone, and check the exit from P1 or P0 at the ungate.
  // A brake in the cycle in which the ungate of a raise out of P1 shows holds step 8, so its
  // redirect moves the voltage with the clock running while the settled P-state is still P1,
  // from an active entry that the ungate had already reached.
  a_gate_on_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_req_r && pstate_mode(
      tgt_r
  ) != MODE_ACTIVE |-> gate_r)
  else $error("dvfs: voltage moved toward an idle or retentive state with the clock running");

  a_ungate_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      gate_r
  ) && !gate_r |-> pstate_mode(
      tgt_r
  ) == MODE_ACTIVE && !retain_r && !vid_wait_r && !lock_wait_r && reg_vid_r == tgt_vid_r &&
      settled_vid_r == tgt_vid_r && fll_ratio_r == tgt_ratio_r)
  else $error("dvfs: clock ungated before voltage and ratio reached an active entry");

  a_retain_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retain_r |-> gate_r)
  else $error("dvfs: retention asserted with the clock running");

  a_settled_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled_vid_r <= reg_vid_r)
  else $error("dvfs: settled VID above the requested VID");

  // The brake of cycle c bounds the ratio requested in c+1, whatever the step.
  a_brake_ratio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_brake
  ) |-> fll_ratio_r <= $past(
      brake_ratio_r
  ))
  else $error("dvfs: requested ratio above the brake ratio while the brake is high");

  a_boot_no_vid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) boot_lock_r != BOOT_DONE |->
      !reg_req_r && reg_vid_r == '0 && fll_ratio_r == DEFAULT_TABLE[PSTATE_RET].ratio)
  else $error("dvfs: VID requested or ratio moved before the second boot lock");

  a_boot_second_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) boot_lock_r == BOOT_DUE |=>
      fll_req_r && boot_lock_r == BOOT_SECOND)
  else $error("dvfs: second boot request missing");

  a_vid_clear_of_settle_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settle_expiring && !settle_hit |=>
      !reg_req_r)
  else $error("dvfs: VID request in the cycle in which the previous settle wait ends");
`endif

endmodule
