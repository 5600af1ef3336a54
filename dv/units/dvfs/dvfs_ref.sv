// Cycle-exact sequencer reference written from the interface specification.
module dvfs_ref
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
    output logic                           o_brake_known,   // the brake ratio is defined
    output trim_vec_t                      o_force,
    output pstate_t                        o_target,
    output vid_col_t                       o_copy_vid
);

  typedef enum int {
    IDLE,
    RUN,
    ADOPT
  } phase_e;

  function automatic int max_ratio(input pstate_table_t t, input int v);
    int r;
    r = int'(t[0].ratio);
    for (int p = 1; p < N_PSTATE; p++) if (int'(t[p].vid) <= v) r = int'(t[p].ratio);
    return r;
  endfunction

  // TRIMS
  int in_force[N_PSTATE];  // trims in force
  int trim;  // trim latched with the target

  function automatic int requested(input int p);
    return p >= 2 ? int'(i_trim[p]) : 0;
  endfunction

  function automatic int trimmed_max_ratio(input pstate_table_t t, input int v);
    int r;
    r = int'(t[0].ratio);
    for (int p = 1; p < N_PSTATE; p++) if (int'(t[p].vid) - in_force[p] <= v) r = int'(t[p].ratio);
    return r;
  endfunction

  function automatic bit table_differs(input pstate_table_t a, input pstate_table_t b);
    for (int p = 0; p < N_PSTATE; p++) begin
      if (a[p].vid != b[p].vid || a[p].ratio != b[p].ratio) return 1'b1;
    end
    return 1'b0;
  endfunction

  // STATE
  pstate_table_t copy;
  phase_e phase;
  int target;
  int target_vid;
  int target_ratio;
  int settled_vid;
  bit boot;
  bit first;
  int boot_locks;  // 0 first wait, 1 second request due, 2 second wait, 3 done
  bit pending;
  bit resync;
  int brake_ratio;  // -1 until the cycle after reset
  int settle_end;  // cycle in which the settle count reaches 0
  bit settle_open;
  bit lock_open;
  int lock_start;
  int cycle;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy         = default_pstate_table();
      phase        = RUN;
      target       = BOOT_PSTATE_DEFAULT;
      target_vid   = int'(copy[target].vid);
      target_ratio = int'(copy[target].ratio);
      settled_vid  = 0;
      boot         = 1'b1;
      first        = 1'b1;
      boot_locks   = 0;
      pending      = 1'b0;
      resync       = 1'b0;
      brake_ratio  = -1;
      settle_open  = 1'b0;
      settle_end   = 0;
      lock_open    = 1'b0;
      lock_start   = 0;
      cycle        = 0;
      trim         = 0;
      foreach (in_force[p]) in_force[p] = 0;
      o_reg_req      <= 1'b0;
      o_reg_vid      <= '0;
      o_reg_tag      <= '0;
      o_fll_req      <= 1'b0;
      o_fll_ratio    <= copy[0].ratio;
      o_fll_tag      <= '0;
      o_clk_gate     <= 1'b1;
      o_retain       <= 1'b1;
      o_settled      <= '0;
      o_busy         <= 1'b1;
      o_vtrans       <= 1'b0;
      o_evt          <= '0;
      o_sts_lock_tmo <= 1'b0;
      o_brake_known  <= 1'b1;
      o_force        <= '0;
      o_target       <= pstate_t'(target);
      foreach (copy[p]) o_copy_vid[p] <= copy[p].vid;
    end else begin
      automatic int cmd = int'(i_cmd);
      automatic int ratio = int'(o_fll_ratio);
      automatic int vid = int'(o_reg_vid);
      automatic bit gate = o_clk_gate;
      automatic bit retain = o_retain;
      automatic int settled = int'(o_settled);
      automatic bit brake_acts;
      automatic int settle_count;
      automatic bit settle_ends;
      automatic bit lock_now;
      automatic bit waits;
      automatic int fll;  // ratio requested in this cycle, or -1
      automatic bit vid_req = 1'b0;
      automatic bit held = 1'b0;
      automatic bit done = 1'b0;
      automatic bit redirect = 1'b0;
      automatic bit copy_now = 1'b0;
      automatic int start = 0;  // 1 from the copy, 2 from the new table
      automatic bit timeout;
      automatic evt_t step_evt = '0;
      automatic evt_t lock_evt = '0;
      automatic int new_max = max_ratio(i_table, settled_vid);
      automatic phase_e phase_next = phase;
      automatic bit pending_next = pending;
      automatic bit resync_next = resync;
      automatic int target_old = target;
      automatic int trim_old = trim;
      automatic int target_vid_old = target_vid;
      automatic int settled_vid_old = settled_vid;
      automatic bit settle_was_open = settle_open;
      automatic bit trim_move;

      if (i_brake && brake_ratio < 0) o_brake_known <= 1'b0;
      brake_acts = i_brake && brake_ratio >= 0 && ratio > brake_ratio;
      settle_count = settle_end - cycle;
      settle_ends  = settle_open &&
          ((i_reg_ack && i_reg_ack_tag == o_reg_tag && !boot) || settle_count == 0);
      lock_now = i_fll_lock && i_fll_lock_tag == o_fll_tag;
      waits = (lock_open && target_ratio >= ratio) || (settle_open && target_vid == vid);
      fll = -1;

      // Steps
      if (phase == RUN && !waits && !brake_acts && boot_locks == 3) begin
        if (ratio > target_ratio) begin
          fll = target_ratio;
        end else if (target <= 1 && !gate) begin
          gate = 1'b1;
        end else if (target == 0 && !retain) begin
          retain = 1'b1;
        end else if (vid != target_vid || settled_vid != target_vid) begin
          if (!(settle_open && (settle_ends || settle_count == 1))) vid_req = 1'b1;
        end else if (target != 0 && retain) begin
          retain = 1'b0;
        end else if (ratio < target_ratio) begin
          if (trimmed_max_ratio(
                  copy, settled_vid
              ) >= target_ratio && i_droop_level == '0 && int'(i_cmd_next) >= target &&
              !(i_brake && brake_ratio >= 0 && target_ratio > brake_ratio))
            fll = target_ratio;
          else held = 1'b1;
        end else if (target >= 2 && gate) begin
          gate = 1'b0;
        end else begin
          done = 1'b1;
        end
      end

      // Redirect
      if (phase == RUN && !done && (cmd < target || (held && cmd != target))) begin
        redirect = 1'b1;
        if (cmd < target) begin
          fll     = -1;
          vid_req = 1'b0;
          gate    = o_clk_gate;
          retain  = o_retain;
        end
        step_evt = '{valid: 1'b1, code: EVT_REDIRECT, data: 16'(target * 16 + cmd)};
        target = cmd;
        trim = requested(cmd);
        target_vid = int'(copy[cmd].vid) - trim;
        target_ratio = int'(copy[cmd].ratio);
        if (target_ratio < ratio && !brake_acts) fll = target_ratio;
      end

      // Trim redirect: the step is cancelled and no ratio requested
      if (phase == RUN && !done && !redirect && requested(target) < trim) begin
        fll        = -1;
        vid_req    = 1'b0;
        gate       = o_clk_gate;
        retain     = o_retain;
        step_evt   = '{valid: 1'b1, code: EVT_REDIRECT, data: 16'(target * 16 + target)};
        trim       = requested(target);
        target_vid = int'(copy[target].vid) - trim;
      end

      if (done) begin
        settled    = target;
        phase_next = IDLE;
        step_evt   = '{valid: 1'b1, code: EVT_DVFS_DONE, data: 16'(target)};
      end

      // Adoption
      if (phase == ADOPT && !lock_open && !brake_acts) begin
        if (ratio > new_max) begin
          fll = new_max;
        end else begin
          copy_now     = 1'b1;
          pending_next = 1'b0;
          start        = 2;
          step_evt     = '{valid: 1'b1, code: EVT_TABLE_ADOPT, data: '0};
        end
      end

      // Idle
      if (phase == IDLE) begin
        if (pending && table_differs(i_table, copy)) begin
          phase_next = ADOPT;
        end else begin
          pending_next = 1'b0;
          trim_move = settled >= 2 && cmd == settled && requested(settled) != in_force[settled] &&
              (requested(settled) < in_force[settled] || i_droop_level == '0);
          if (cmd != settled || resync || trim_move) start = 1;
        end
      end

      if (start != 0) begin
        phase_next   = RUN;
        target       = cmd;
        trim         = start == 2 ? 0 : requested(cmd);
        target_vid   = int'(start == 2 ? i_table[cmd].vid : copy[cmd].vid) - trim;
        target_ratio = int'(start == 2 ? i_table[cmd].ratio : copy[cmd].ratio);
        resync_next  = 1'b0;
      end
      if (i_table_commit) pending_next = 1'b1;

      // Brake
      if (brake_acts) begin
        fll = brake_ratio;
        if (phase == IDLE && start == 0) resync_next = 1'b1;
      end

      // Lock timeout
      timeout = lock_open && !lock_now && (cycle - lock_start) >= int'(i_cfg.lock_timeout);
      if (timeout) begin
        lock_evt = '{valid: 1'b1, code: EVT_LOCK_TMO, data: 16'(o_fll_tag)};
        if (fll < 0) fll = ratio;
      end
      if (first || boot_locks == 1) fll = ratio;

      // FLL port and boot locks
      o_fll_req <= fll >= 0;
      if (fll >= 0) begin
        o_fll_ratio <= ratio_t'(fll);
        o_fll_tag   <= o_fll_tag + 1'b1;
        lock_open  = 1'b1;
        lock_start = cycle + 1;
        if (boot_locks == 1) boot_locks = 2;
      end else if (lock_now) begin
        if (lock_open && (boot_locks == 0 || boot_locks == 2)) boot_locks++;
        lock_open = 1'b0;
      end

      // Regulator port
      o_reg_req <= vid_req;
      if (vid_req) begin
        automatic int steps;
        if (boot) steps = 255;
        else if (target_vid > settled_vid) steps = target_vid - settled_vid;
        else steps = vid - target_vid;
        o_reg_vid <= vid_t'(target_vid);
        o_reg_tag <= o_reg_tag + 1'b1;
        settle_open = 1'b1;
        settle_end  = cycle + 1 + steps * int'(i_cfg.slew_cps) + int'(i_cfg.settle_margin);
        if (target_vid < settled_vid) settled_vid = target_vid;
      end else if (settle_ends) begin
        settle_open = 1'b0;
        settled_vid = vid;
        boot = 1'b0;
      end

      // Trims in in_force, from the target, trim and VIDs of this cycle
      if (vid_req) begin
        if (trim_old > in_force[target_old]) in_force[target_old] = trim_old;
      end else if (settle_ends) begin
        if (vid == target_vid_old) in_force[target_old] = trim_old;
      end else if (phase == RUN && !settle_was_open && vid == target_vid_old &&
                   settled_vid_old == target_vid_old) begin
        in_force[target_old] = trim_old;
      end
      if (phase == IDLE) begin
        for (int p = 2; p < N_PSTATE; p++) begin
          if (p != int'(o_settled) && requested(p) < in_force[p]) in_force[p] = requested(p);
        end
      end
      if (copy_now) foreach (in_force[p]) in_force[p] = 0;

      brake_ratio = int'(copy[i_brake_pstate].ratio);
      if (copy_now) copy = i_table;
      phase   = phase_next;
      pending = pending_next;
      resync  = resync_next;
      first   = 1'b0;
      cycle++;

      o_clk_gate     <= gate;
      o_retain       <= retain;
      o_settled      <= pstate_t'(settled);
      o_busy         <= phase != IDLE;
      o_vtrans       <= settle_open;
      o_evt          <= '{lock_evt, step_evt};
      o_sts_lock_tmo <= timeout;
      foreach (in_force[p]) o_force[p] <= trim_t'(in_force[p]);
      o_target <= pstate_t'(target);
      foreach (copy[p]) o_copy_vid[p] <= copy[p].vid;
    end
  end

endmodule
