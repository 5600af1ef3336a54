module tb_dvfs;
  import alb_pkg::*;
  import dvfs_tb_pkg::*;

  localparam pstate_t BOOT = pstate_t'(BOOT_PSTATE_DEFAULT);
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam pstate_t NO_CEIL = pstate_t'(N_PSTATE - 1);

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  // STIMULUS
  dvfs_cfg_t cfg;
  pstate_table_t table_act;
  logic table_commit;
  pstate_t brake_pstate;
  pstate_t decision;  // decision value before limits
  pstate_t emerg_ceil;  // lowest live limit ceiling other than the brake
  logic brake;  // synchronized brake as the sequencer sees it
  logic brake_ceil_r;  // arbiter's registered brake limit
  droop_level_t droop;
  pstate_t cmd;
  pstate_t cmd_next;

  int reg_cps;
  int reg_ack_delay;
  int reg_mode;
  int fll_lock_cycles;
  int fll_mode;
  int fll_take_delay;
  logic preset;
  vid_t preset_vid;
  ratio_t preset_ratio;
  int trim_rate;  // trim changes per 1000 cycles, 0 ties every trim to 0
  trim_vec_t trim;

  // Arbiter stand-in: the command register loads the minimum of the decision and the ceilings.
  always_comb begin
    cmd_next = decision;
    if (emerg_ceil < cmd_next) cmd_next = emerg_ceil;
    if (brake_ceil_r && brake_pstate < cmd_next) cmd_next = brake_pstate;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd          <= BOOT;
      brake_ceil_r <= 1'b0;
    end else begin
      cmd          <= cmd_next;
      brake_ceil_r <= brake;
    end
  end

  // DUT AND PLANT
  logic reg_req;
  vid_t reg_vid;
  tag_t reg_tag;
  logic reg_ack;
  tag_t reg_ack_tag;
  vid_t rail;
  logic fll_req;
  ratio_t fll_ratio;
  tag_t fll_tag;
  logic fll_lock;
  tag_t fll_lock_tag;
  ratio_t fll_freq;
  logic clk_gate;
  logic retain;
  pstate_t settled;
  logic busy;
  logic vtrans;
  evt_t [N_DVFS_EVT-1:0] evt;
  logic sts_lock_tmo;
  trim_seq_t seq;

  alb_dvfs u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_table       (table_act),
      .i_table_commit(table_commit),
      .i_brake_pstate(brake_pstate),
      .i_cmd         (cmd),
      .i_cmd_next    (cmd_next),
      .i_droop_level (droop),
      .i_brake       (brake),
      .i_trim        (trim),
      .o_reg_req     (reg_req),
      .o_reg_vid     (reg_vid),
      .o_reg_tag     (reg_tag),
      .i_reg_ack     (reg_ack),
      .i_reg_ack_tag (reg_ack_tag),
      .o_fll_req     (fll_req),
      .o_fll_ratio   (fll_ratio),
      .o_fll_tag     (fll_tag),
      .i_fll_lock    (fll_lock),
      .i_fll_lock_tag(fll_lock_tag),
      .o_clk_gate    (clk_gate),
      .o_retain      (retain),
      .o_settled     (settled),
      .o_busy        (busy),
      .o_vtrans      (vtrans),
      .o_evt         (evt),
      .o_sts_lock_tmo(sts_lock_tmo),
      .o_seq         (seq)
  );

  dvfs_reg_model u_reg (
      .i_clk            (clk),
      .i_preset         (preset),
      .i_preset_vid     (preset_vid),
      .i_cycles_per_step(reg_cps),
      .i_ack_delay      (reg_ack_delay),
      .i_mode           (reg_mode),
      .i_req            (reg_req),
      .i_vid            (reg_vid),
      .i_tag            (reg_tag),
      .o_ack            (reg_ack),
      .o_ack_tag        (reg_ack_tag),
      .o_rail           (rail)
  );

  dvfs_fll_model u_fll (
      .i_clk         (clk),
      .i_preset      (preset),
      .i_preset_ratio(preset_ratio),
      .i_lock_cycles (fll_lock_cycles),
      .i_mode        (fll_mode),
      .i_take_delay  (fll_take_delay),
      .i_req         (fll_req),
      .i_ratio       (fll_ratio),
      .i_tag         (fll_tag),
      .o_lock        (fll_lock),
      .o_lock_tag    (fll_lock_tag),
      .o_freq        (fll_freq)
  );

  // EXACT REFERENCE
  logic                       ref_reg_req;
  vid_t                       ref_reg_vid;
  tag_t                       ref_reg_tag;
  logic                       ref_fll_req;
  ratio_t                     ref_fll_ratio;
  tag_t                       ref_fll_tag;
  logic                       ref_clk_gate;
  logic                       ref_retain;
  pstate_t                    ref_settled;
  logic                       ref_busy;
  logic                       ref_vtrans;
  evt_t      [N_DVFS_EVT-1:0] ref_evt;
  logic                       ref_sts_lock_tmo;
  logic                       ref_brake_known;
  trim_vec_t                  ref_force;
  pstate_t                    ref_target;
  vid_col_t                   ref_copy_vid;

  // TRIM STIMULUS
  // Random requested trims within their bounds, all 0 from the cycle after an adoption's copy
  // as the trim unit clears them. Half of the changes in flight lower the target's trim, so
  // that transitions meet trim redirects.
  always @(posedge clk) begin
    if (!rst_n || trim_rate == 0 || seq.adopt) begin
      trim <= '0;
    end else if (int'($urandom_range(999)) < trim_rate) begin
      automatic trim_vec_t next = trim;
      automatic int k = 2 + int'($urandom_range(N_PSTATE - 3));
      automatic int bound = (int'(ref_copy_vid[k]) < 15) ? int'(ref_copy_vid[k]) : 15;
      if (busy && seq.target >= 2 && $urandom_range(1) == 0) begin
        k = int'(seq.target);
        next[k] = trim_t'($urandom_range(int'(trim[k])));
      end else begin
        next[k] = trim_t'($urandom_range(bound));
      end
      trim <= next;
    end
  end

  dvfs_ref u_ref (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_table       (table_act),
      .i_table_commit(table_commit),
      .i_brake_pstate(brake_pstate),
      .i_cmd         (cmd),
      .i_cmd_next    (cmd_next),
      .i_droop_level (droop),
      .i_brake       (brake),
      .i_trim        (trim),
      .i_reg_ack     (reg_ack),
      .i_reg_ack_tag (reg_ack_tag),
      .i_fll_lock    (fll_lock),
      .i_fll_lock_tag(fll_lock_tag),
      .o_reg_req     (ref_reg_req),
      .o_reg_vid     (ref_reg_vid),
      .o_reg_tag     (ref_reg_tag),
      .o_fll_req     (ref_fll_req),
      .o_fll_ratio   (ref_fll_ratio),
      .o_fll_tag     (ref_fll_tag),
      .o_clk_gate    (ref_clk_gate),
      .o_retain      (ref_retain),
      .o_settled     (ref_settled),
      .o_busy        (ref_busy),
      .o_vtrans      (ref_vtrans),
      .o_evt         (ref_evt),
      .o_sts_lock_tmo(ref_sts_lock_tmo),
      .o_brake_known (ref_brake_known),
      .o_force       (ref_force),
      .o_target      (ref_target),
      .o_copy_vid    (ref_copy_vid)
  );

  // Every port and event is compared in every cycle from the first reset on, unless the brake
  // was high in the first cycle after a reset, where the specification leaves the brake ratio
  // open. Such a run compares again from its next reset.
  bit     ref_started;
  longint ref_cycles;
  int     ref_requests;
  int     ref_events;
  int     ref_mismatches;
  int     ref_skipped;

  always @(posedge clk) begin
    if (!rst_n) ref_started <= 1'b1;
  end

  always @(negedge clk) begin
    if (ref_started && !ref_brake_known) ref_skipped++;
    if (ref_started && ref_brake_known) begin
      ref_cycles++;
      if (ref_reg_req) ref_requests++;
      if (ref_fll_req) ref_requests++;
      for (int l = 0; l < N_DVFS_EVT; l++) if (ref_evt[l].valid) ref_events++;
      if ({reg_req, reg_vid, reg_tag, fll_req, fll_ratio, fll_tag, clk_gate, retain, settled, busy,
           vtrans, evt, sts_lock_tmo} !== {ref_reg_req, ref_reg_vid, ref_reg_tag, ref_fll_req,
           ref_fll_ratio, ref_fll_tag, ref_clk_gate, ref_retain, ref_settled, ref_busy, ref_vtrans,
           ref_evt, ref_sts_lock_tmo} || {seq.in_force, seq.target, seq.vid} !==
          {ref_force, ref_target, ref_copy_vid}) begin
        ref_mismatches++;
        if (ref_mismatches <= 10)
          fail($sformatf(
               "exact reference: reg %0b/%0d/%0d fll %0b/%0d/%0d gate %0b ret %0b settled %0d busy %0b vtrans %0b evt %h/%h tmo %0b, expected reg %0b/%0d/%0d fll %0b/%0d/%0d gate %0b ret %0b settled %0d busy %0b vtrans %0b evt %h/%h tmo %0b",
               reg_req,
               reg_vid,
               reg_tag,
               fll_req,
               fll_ratio,
               fll_tag,
               clk_gate,
               retain,
               settled,
               busy,
               vtrans,
               evt[DVFS_EVT_STEP],
               evt[DVFS_EVT_LOCK],
               sts_lock_tmo,
               ref_reg_req,
               ref_reg_vid,
               ref_reg_tag,
               ref_fll_req,
               ref_fll_ratio,
               ref_fll_tag,
               ref_clk_gate,
               ref_retain,
               ref_settled,
               ref_busy,
               ref_vtrans,
               ref_evt[DVFS_EVT_STEP],
               ref_evt[DVFS_EVT_LOCK],
               ref_sts_lock_tmo
               ));
        if (ref_mismatches <= 10 && {seq.in_force, seq.target} !== {ref_force, ref_target})
          fail($sformatf(
               "exact reference: trims in force %h target %0d, expected %h target %0d",
               seq.in_force,
               seq.target,
               ref_force,
               ref_target
               ));
        else errors++;
      end
    end
  end

  // REFERENCE HELPERS
  function automatic int max_ratio(input pstate_table_t t, input int v);
    int r;
    r = int'(t[0].ratio);
    for (int p = 1; p < N_PSTATE; p++) if (int'(t[p].vid) <= v) r = int'(t[p].ratio);
    return r;
  endfunction

  // Ratio of the highest P-state whose VID less its trim in force is at most v
  function automatic int trimmed_max_ratio(input pstate_table_t t, input int f[N_PSTATE],
                                           input int v);
    int r;
    r = int'(t[0].ratio);
    for (int p = 1; p < N_PSTATE; p++) if (int'(t[p].vid) - f[p] <= v) r = int'(t[p].ratio);
    return r;
  endfunction

  function automatic int trim_of(input trim_vec_t t, input int p);
    return p >= 2 ? int'(t[p]) : 0;
  endfunction

  function automatic int settle_cycles(input dvfs_cfg_t c, input int steps);
    return steps * int'(c.slew_cps) + int'(c.settle_margin);
  endfunction

  function automatic bit table_same(input pstate_table_t a, input pstate_table_t b);
    for (int p = 0; p < N_PSTATE; p++) begin
      if (a[p].vid != b[p].vid || a[p].ratio != b[p].ratio) return 1'b0;
    end
    return 1'b1;
  endfunction

  // SCOREBOARD STATE
  int errors;
  bit trace;
  // FLL output against the rail with the clock gated too. The random tests leave it off, because
  // after a reset the scoreboard judges the rail by the reset table while the FLL may still hold a
  // ratio that a committed table allowed.
  bit check_gated_freq;
  int redirects;
  int dones;
  int lock_tmos;
  int lock_redirects;  // lock timeout and redirect in one cycle
  int adopts;
  int brake_hits;
  int trim_moves;
  int trim_redirects;

  pstate_table_t sb_table;  // table the sequencer should be working from
  int sb_bound;  // settled VID lower bound
  int sb_last_vid;
  bit sb_vwait;
  int sb_vtimer;
  bit sb_boot;
  bit sb_lwait;
  int sb_lcnt;
  int sb_target;
  bit sb_adopting;
  bit sb_pend;  // committed table waiting for adoption
  bit sb_resync;
  bit sb_expect_tmo;
  tag_t sb_tmo_tag;
  bit sb_expect_brake;
  ratio_t sb_brake_ratio;
  int sb_idle_wait;
  bit sb_alive;
  int sb_boot_locks;  // locks with the current tag since reset, counted to 2
  longint sb_boot_second;  // cycle in which the second boot request is due

  // Previous-cycle samples
  bit p_busy;
  pstate_t p_cmd;
  pstate_t p_cmd_next;
  pstate_t p_settled;
  droop_level_t p_droop;
  ratio_t p_ratio;
  vid_t p_vid;
  bit p_gate;
  bit p_retain;
  bit p_vwait;
  bit p_lwait;
  int p_bound;
  int p_target;
  bit p_adopting;
  bit p_brake_hit;
  bit p_brake;
  pstate_table_t p_table_in;
  pstate_t p_brake_pstate;  // the sequencer registers the brake ratio
  bit p_pend;
  bit p_table_commit;
  tag_t p_reg_tag;
  tag_t p_fll_tag;
  pstate_table_t p_sb_table;  // table copy of the previous cycle
  int sb_out_cycles;  // cycles since reset, counted to 2
  int sb_hold_wait;  // cycles a held raise stays below a higher command
  int sb_trim;  // trim latched with the target
  int sb_force[N_PSTATE];  // trims in force
  int p_trim;
  trim_vec_t p_trims;  // requested trims of the previous cycle

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // CHECKERS
  always @(posedge clk) begin
    automatic evt_t step = evt[DVFS_EVT_STEP];
    automatic evt_t lock = evt[DVFS_EVT_LOCK];
    automatic bit   evt_tmo = lock.valid && lock.code == EVT_LOCK_TMO;
    automatic bit   evt_redirect = step.valid && step.code == EVT_REDIRECT;
    automatic bit   evt_adopt = step.valid && step.code == EVT_TABLE_ADOPT;
    automatic bit   evt_done = step.valid && step.code == EVT_DVFS_DONE;
    automatic bit   raise;
    automatic bit   brake_hit;
    if (!rst_n) begin
      sb_table        = default_pstate_table();
      sb_bound        = 0;
      sb_last_vid     = 0;
      sb_vwait        = 1'b0;
      sb_vtimer       = 0;
      sb_boot         = 1'b1;
      sb_lwait        = 1'b0;
      sb_lcnt         = 0;
      sb_target       = int'(BOOT);
      sb_adopting     = 1'b0;
      sb_pend         = 1'b0;
      sb_resync       = 1'b0;
      sb_expect_tmo   = 1'b0;
      sb_expect_brake = 1'b0;
      sb_idle_wait    = 0;
      sb_alive        = 1'b0;
      sb_boot_locks   = 0;
      sb_boot_second  = -1;
      p_busy          = 1'b1;
      p_settled       = pstate_t'(PSTATE_RET);
      p_ratio         = sb_table[0].ratio;
      p_vid           = '0;
      p_gate          = 1'b1;
      p_retain        = 1'b1;
      p_vwait         = 1'b0;
      p_lwait         = 1'b0;
      p_bound         = 0;
      p_target        = int'(BOOT);
      p_adopting      = 1'b0;
      p_brake_hit     = 1'b0;
      p_brake         = 1'b0;
      p_cmd           = BOOT;
      p_cmd_next      = BOOT;
      p_droop         = '0;
      p_table_in      = table_act;
      p_brake_pstate  = brake_pstate;
      p_pend          = 1'b0;
      p_table_commit  = 1'b0;
      p_reg_tag       = '0;
      p_fll_tag       = '0;
      p_sb_table      = sb_table;
      sb_out_cycles   = 0;
      sb_hold_wait    = 0;
      sb_trim         = 0;
      p_trim          = 0;
      p_trims         = '0;
      foreach (sb_force[p]) sb_force[p] = 0;
    end else begin
      // Reset values in the first cycle
      if (!sb_alive) begin
        if (!(clk_gate && retain && fll_ratio == 10'd50 && reg_vid == '0 && settled == 0 &&
              !reg_req && !fll_req && reg_tag == '0 && fll_tag == '0))
          fail("outputs differ from their reset values after reset");
        sb_alive = 1'b1;
      end

      // Event lanes
      if (lock.valid && !evt_tmo) fail($sformatf("code %h on the lock lane", lock.code));
      if (step.valid && !(evt_redirect || evt_adopt || evt_done))
        fail($sformatf("code %h on the step lane", step.code));

      // Boot lowers the FLL to P0's ratio before anything else
      if (sb_out_cycles == 1 && !(fll_req && fll_ratio == sb_table[0].ratio && fll_tag == 4'd1))
        fail("P0's ratio not requested with a new tag in the second cycle out of reset");
      if (sb_out_cycles < 2) sb_out_cycles++;
      if (cycle == sb_boot_second && !(fll_req && fll_ratio == sb_table[0].ratio))
        fail("P0's ratio not requested again two cycles after the first boot lock");

      // Tags count per port; VID and ratio hold between requests
      if (reg_req ? reg_tag != p_reg_tag + 4'd1 : (reg_tag != p_reg_tag || reg_vid != p_vid))
        fail($sformatf(
             "regulator request VID %0d tag %0d after tag %0d", reg_vid, reg_tag, p_reg_tag));
      if (fll_req ? fll_tag != p_fll_tag + 4'd1 : (fll_tag != p_fll_tag || fll_ratio != p_ratio))
        fail($sformatf("FLL request ratio %0d tag %0d after tag %0d", fll_ratio, fll_tag, p_fll_tag
             ));

      // Expected lock timeout and brake request from the previous cycle
      if (sb_expect_tmo) begin
        if (!(evt_tmo && lock.data == 16'(sb_tmo_tag) && sts_lock_tmo && fll_req))
          fail($sformatf("lock timeout of tag %0d not logged and retried", sb_tmo_tag));
        lock_tmos++;
      end else if (evt_tmo || sts_lock_tmo) begin
        fail("unexpected lock timeout");
      end
      if (p_brake_hit) begin
        if (!(fll_req && fll_ratio == sb_brake_ratio))
          fail($sformatf("brake request missing: ratio %0d, expected %0d", fll_ratio, sb_brake_ratio
               ));
        brake_hits++;
      end

      // Settled VID bound, requests first
      if (reg_req) begin
        automatic int v = int'(reg_vid);
        automatic int steps;
        if (sb_boot) steps = 255;
        else if (v > sb_bound) steps = v - sb_bound;
        else steps = sb_last_vid - v;
        if (sb_trim > sb_force[sb_target]) sb_force[sb_target] = sb_trim;
        if (p_lwait) fail("VID request while an FLL request is unlocked");
        if (sb_boot_locks < 2) fail("VID request before the second boot lock");
        if (sb_vwait && sb_vtimer == 0)
          fail("VID request in the cycle its previous settle wait ends");
        if (sb_vwait && v == int'(p_vid))
          fail("settle wait restarted for the VID already requested");
        if (v < int'(p_vid) && int'(fll_ratio) > trimmed_max_ratio(sb_table, sb_force, v))
          fail("VID lowered below what the requested ratio needs");
        if (sb_adopting) fail("VID request during table adoption");
        if (pstate_mode(pstate_t'(p_target)) != MODE_ACTIVE && !p_gate)
          fail("voltage moved toward P1 or P0 with the clock running");
        if (p_target == 0 && !p_retain) fail("voltage moved into P0 without retention");
        if (v != int'(sb_table[p_target].vid) - p_trim)
          fail("VID request is not the target's trimmed VID");
        if (v < sb_bound) sb_bound = v;
        sb_vwait    = 1'b1;
        sb_vtimer   = settle_cycles(cfg, steps);
        sb_last_vid = v;
      end
      if (vtrans != sb_vwait)
        fail($sformatf("voltage-transition flag %0b, expected %0b", vtrans, sb_vwait));

      // The brake of the previous cycle bounds the ratio of this one
      if (p_brake && fll_ratio > sb_brake_ratio)
        fail(
            $sformatf(
            "ratio %0d above the brake ratio %0d while the brake is high", fll_ratio, sb_brake_ratio
            ));

      // FLL requests and lock
      if (fll_req) begin
        automatic int adopt_ratio = max_ratio(p_table_in, sb_bound);
        raise = fll_ratio > p_ratio;
        if (raise) begin
          if (p_lwait || p_vwait) fail("ratio raised with a request still outstanding");
          if (p_droop != 0) fail("ratio raised while the droop level is not 0");
          if (p_cmd_next < pstate_t'(p_target)) fail("ratio raised while next command is lower");
          if (int'(fll_ratio) != int'(sb_table[p_target].ratio))
            fail("ratio raise is not the target's ratio");
          if (p_adopting) fail("ratio raised during table adoption");
        end else if (sb_expect_tmo && evt_redirect && fll_ratio < p_ratio) begin
          // A redirect in the timeout cycle lowers the one request that follows
          if (int'(fll_ratio) != int'(sb_table[step.data[3:0]].ratio))
            fail("lock timeout retry lowered to a ratio other than the redirect target's");
        end else if (sb_expect_tmo && fll_ratio != p_ratio) begin
          fail("lock timeout retried with another ratio");
        end else if (p_lwait && fll_ratio == p_ratio && !sb_expect_tmo) begin
          fail("lock wait restarted for the ratio already requested");
        end else if (sb_adopting && !p_brake_hit && !sb_expect_tmo &&
                     int'(fll_ratio) != adopt_ratio) begin
          fail($sformatf("adoption lowered the ratio to %0d, not %0d", fll_ratio, adopt_ratio));
        end
        sb_lwait = 1'b1;
        sb_lcnt  = 0;
      end
      sb_expect_tmo = 1'b0;
      if (sb_lwait) begin
        if (fll_lock && fll_lock_tag == fll_tag) begin
          sb_lwait = 1'b0;
          if (sb_boot_locks < 2) begin
            sb_boot_locks++;
            if (sb_boot_locks == 1) sb_boot_second = cycle + 2;
          end
        end else if (sb_lcnt >= int'(cfg.lock_timeout)) begin
          sb_expect_tmo = 1'b1;
          sb_tmo_tag    = fll_tag;
        end else begin
          sb_lcnt++;
        end
      end

      // Frequency bounds against the settled bound and the real rail
      if (int'(fll_ratio) > trimmed_max_ratio(sb_table, sb_force, sb_bound))
        fail($sformatf(
             "ratio %0d above maxratio %0d of settled VID %0d",
             fll_ratio,
             trimmed_max_ratio(
                 sb_table, sb_force, sb_bound
             ),
             sb_bound
             ));
      if (int'(fll_ratio) > trimmed_max_ratio(sb_table, sb_force, int'(rail)))
        fail($sformatf("ratio %0d above maxratio of rail VID %0d", fll_ratio, rail));
      if (!clk_gate && int'(fll_freq) > trimmed_max_ratio(sb_table, sb_force, int'(rail)))
        fail($sformatf("running clock at %0d above maxratio of rail VID %0d", fll_freq, rail));
      if (check_gated_freq && int'(fll_freq) > trimmed_max_ratio(sb_table, sb_force, int'(rail)))
        fail($sformatf("FLL output %0d above maxratio of rail VID %0d", fll_freq, rail));

      // Gate and retention order
      if (retain && !clk_gate) fail("retention on with the clock running");
      if (clk_gate && !p_gate) begin
        if (p_target > 1) fail("clock gated for an active target");
        if (p_lwait || int'(p_ratio) > int'(sb_table[p_target].ratio))
          fail("clock gated before the ratio came down");
      end
      if (retain && !p_retain) begin
        if (p_target != 0) fail("retention asserted for a target other than P0");
        if (!p_gate || p_lwait) fail("retention asserted before gating or lock");
      end
      if (!retain && p_retain) begin
        if (p_target == 0) fail("retention released for P0");
        if (p_vwait || p_bound != int'(sb_table[p_target].vid) - p_trim)
          fail("retention released before the voltage settled");
      end
      if (!clk_gate && p_gate) begin
        if (p_target < 2 || p_retain) fail("clock ungated into an idle or retentive state");
        if (p_lwait || p_vwait || int'(p_ratio) != int'(sb_table[p_target].ratio) ||
            p_bound != int'(sb_table[p_target].vid) - p_trim)
          fail("clock ungated before voltage and ratio settled");
      end

      // Target reference
      if (busy && !p_busy) begin
        if (p_pend && !table_same(p_table_in, sb_table)) begin
          sb_adopting = 1'b1;
        end else begin
          if (p_cmd == p_settled && !sb_resync && !(p_settled >= 2 && trim_of(
                  p_trims, int'(p_settled)
              ) != sb_force[p_settled] && (trim_of(
                  p_trims, int'(p_settled)
              ) < sb_force[p_settled] || p_droop == 0)))
            fail("transition started with the command at the settled P-state and no trim move due");
          if (p_cmd == p_settled && !sb_resync) trim_moves++;
          sb_target = int'(p_cmd);
          sb_trim   = trim_of(p_trims, int'(p_cmd));
          sb_resync = 1'b0;
        end
      end
      if (evt_adopt) begin
        if (!sb_adopting) fail("table adopted outside an adoption");
        if (p_lwait) fail("table adopted before the lock of its ratio drop");
        sb_table    = p_table_in;
        sb_adopting = 1'b0;
        sb_pend     = p_table_commit;
        sb_target   = int'(p_cmd);
        sb_trim     = 0;
        foreach (sb_force[p]) sb_force[p] = 0;
        sb_resync = 1'b0;
        adopts++;
        if (int'(fll_ratio) > max_ratio(sb_table, sb_bound))
          fail("table adopted with the ratio above what it allows");
      end
      if (evt_redirect) begin
        automatic int old_target = int'(step.data[7:4]);
        automatic int new_target = int'(step.data[3:0]);
        if (!p_busy || p_adopting) fail("redirect while idle or adopting");
        if (old_target != p_target) fail("redirect from a target other than the current one");
        if (new_target == old_target) begin
          // Trim redirect
          if (trim_of(p_trims, old_target) >= p_trim) fail("trim redirect with no fallen trim");
          if (int'(p_cmd) < old_target) fail("trim redirect where the command redirects");
          if (fll_req && !p_brake_hit && !sb_expect_tmo) fail("trim redirect requested a ratio");
          trim_redirects++;
        end else if (new_target != int'(p_cmd)) begin
          fail("redirect to a P-state other than the command");
        end else if (new_target > old_target) begin
          if (!(p_droop != 0 || p_cmd_next < pstate_t'(old_target) ||
                (p_brake && sb_table[old_target].ratio > sb_brake_ratio)) ||
              int'(p_ratio) >= int'(sb_table[old_target].ratio) || p_lwait || p_vwait)
            fail("upward redirect of a raise not held at its ratio step");
        end else if (int'(sb_table[new_target].ratio) < int'(p_ratio) && !p_brake_hit) begin
          if (!(fll_req && int'(fll_ratio) == int'(sb_table[new_target].ratio)))
            fail("redirect did not lower the ratio at once");
        end
        sb_target = new_target;
        sb_trim   = trim_of(p_trims, new_target);
        redirects++;
        if (evt_tmo) lock_redirects++;
      end else if (p_busy && !p_adopting && int'(p_cmd) < p_target && !evt_done) begin
        fail($sformatf("command P%0d below target P%0d did not redirect", p_cmd, p_target));
      end else if (p_busy && !p_adopting && trim_of(p_trims, p_target) < p_trim && !evt_done) begin
        fail($sformatf("trim of P%0d below the latched %0d did not redirect", p_target, p_trim));
      end
      if (evt_redirect && evt_done) fail("two events in one cycle");

      // A raise held at its ratio step goes to a higher command too
      if (busy && !sb_adopting && !evt_redirect && sb_target >= 2 && int'(cmd) > sb_target &&
          (droop != 0 || int'(cmd_next) < sb_target) && !sb_vwait && !sb_lwait && !retain &&
          int'(reg_vid) == int'(sb_table[sb_target].vid) - sb_trim &&
          sb_bound == int'(sb_table[sb_target].vid) - sb_trim &&
          int'(fll_ratio) < int'(sb_table[sb_target].ratio)) begin
        sb_hold_wait++;
      end else begin
        sb_hold_wait = 0;
      end
      if (sb_hold_wait > 3) fail("raise held at its ratio step not redirected to a higher command");
      if (evt_done) begin
        if (int'(step.data) != sb_target)
          fail($sformatf("done P%0d, expected target P%0d", step.data, sb_target));
        if (busy || int'(settled) != sb_target) fail("done without settled P-state and idle");
        if (int'(fll_ratio) != int'(sb_table[sb_target].ratio) ||
            int'(reg_vid) != int'(sb_table[sb_target].vid) - sb_trim ||
            p_bound != int'(reg_vid) || p_vwait || p_lwait)
          fail("done before voltage and ratio reached the target entry");
        if (clk_gate != (sb_target < 2) || retain != (sb_target == 0))
          fail("done with the wrong gate or retention state");
        dones++;
      end else if (!busy && p_busy) begin
        fail("sequencer went idle without DVFS_DONE");
      end
      if (settled != p_settled && !evt_done) fail("settled P-state moved without DVFS_DONE");

      // Idle progress
      if (!busy && (cmd != settled || (settled >= 2 && trim_of(
              trim, int'(settled)
          ) != sb_force[settled] && (trim_of(
              trim, int'(settled)
          ) < sb_force[settled] || droop == 0)))) begin
        sb_idle_wait++;
        if (sb_idle_wait > 2)
          fail("idle with the command away from the settled P-state or a trim move due");
      end else begin
        sb_idle_wait = 0;
      end

      // Brake fast path for the next cycle
      brake_hit = brake && fll_ratio > p_sb_table[p_brake_pstate].ratio;
      sb_brake_ratio = p_sb_table[p_brake_pstate].ratio;
      if (brake_hit && !busy) sb_resync = 1'b1;

      if (trace)
        $display(
            "%0d cmd %0d/%0d T %0d u %0d f %0d/%0d t %0d busy %0b set %0d | reg %0b %0d t%0d ack %0b t%0d vt %0b/%0b tm %0d bnd %0d rail %0d | fll %0b %0d t%0d lk %0b t%0d lw %0b | g %0b r %0b evt %0b %h %h lock %0b %h",
            cycle,
            cmd,
            cmd_next,
            sb_target,
            sb_trim,
            sb_force[sb_target],
            seq.in_force[sb_target],
            trim[sb_target],
            busy,
            settled,
            reg_req,
            reg_vid,
            reg_tag,
            reg_ack,
            reg_ack_tag,
            vtrans,
            sb_vwait,
            sb_vtimer,
            sb_bound,
            rail,
            fll_req,
            fll_ratio,
            fll_tag,
            fll_lock,
            fll_lock_tag,
            sb_lwait,
            clk_gate,
            retain,
            step.valid,
            step.code,
            step.data,
            lock.valid,
            lock.data
        );

      // Trims in force for the next cycle: a target whose trimmed VID the rail already holds,
      // and the decay while idle
      if (busy && !sb_adopting && !sb_vwait &&
          int'(reg_vid) == int'(sb_table[sb_target].vid) - sb_trim &&
          sb_bound == int'(sb_table[sb_target].vid) - sb_trim)
        sb_force[sb_target] = sb_trim;
      if (!busy) begin
        for (int p = 2; p < N_PSTATE; p++) begin
          if (p != int'(settled) && trim_of(trim, p) < sb_force[p]) sb_force[p] = trim_of(trim, p);
        end
      end

      // Settle completion takes effect from the next cycle
      p_vwait = sb_vwait;
      p_bound = sb_bound;
      if (sb_vwait) begin
        if ((reg_ack && reg_ack_tag == reg_tag && !sb_boot) || sb_vtimer == 0) begin
          if (int'(reg_vid) == int'(sb_table[sb_target].vid) - sb_trim)
            sb_force[sb_target] = sb_trim;
          sb_vwait = 1'b0;
          sb_bound = int'(reg_vid);
          sb_boot  = 1'b0;
        end else begin
          sb_vtimer--;
        end
      end

      // Adoption flag for the next cycle
      p_pend = sb_pend;
      if (!busy && sb_pend && table_same(table_act, sb_table)) sb_pend = 1'b0;
      if (table_commit) sb_pend = 1'b1;
      p_table_commit = table_commit;

      p_busy         = busy;
      p_cmd          = cmd;
      p_cmd_next     = cmd_next;
      p_settled      = settled;
      p_droop        = droop;
      p_ratio        = fll_ratio;
      p_vid          = reg_vid;
      p_gate         = clk_gate;
      p_retain       = retain;
      p_lwait        = sb_lwait;
      p_target       = sb_target;
      p_trim         = sb_trim;
      p_trims        = trim;
      p_adopting     = sb_adopting;
      p_brake_hit    = brake_hit;
      p_brake        = brake;
      p_table_in     = table_act;
      p_brake_pstate = brake_pstate;
      p_reg_tag      = reg_tag;
      p_fll_tag      = fll_tag;
      p_sb_table     = sb_table;
    end
  end

  // SCENARIO HELPERS
  task automatic tick(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apply_reset(input int n);
    rst_n = 1'b0;
    tick(n);
    table_act  = default_pstate_table();
    decision   = BOOT;
    emerg_ceil = NO_CEIL;
    brake      = 1'b0;
    droop      = '0;
    rst_n      = 1'b1;
  endtask

  task automatic wait_settled(input int limit);
    int stable;
    stable = 0;
    for (int i = 0; i < limit; i++) begin
      tick(1);
      if (!busy && settled == cmd && !sb_lwait && !sb_vwait) stable++;
      else stable = 0;
      if (stable >= 4) return;
    end
    fail($sformatf(
         "not settled at P%0d after %0d cycles (settled P%0d, busy %0b)", cmd, limit, settled, busy
         ));
  endtask

  task automatic go(input int p, input int limit = 20000);
    decision = pstate_t'(p);
    wait_settled(limit);
  endtask

  task automatic wait_reg_req(input int limit);
    for (int i = 0; i < limit; i++) begin
      tick(1);
      if (reg_req) return;
    end
    fail("no regulator request");
  endtask

  // Returns in the cycle before a lock timeout, by the reference count, so that a next command
  // set now is in the command register in the timeout cycle.
  task automatic wait_lock_expiry(input int limit);
    for (int i = 0; i < limit; i++) begin
      tick(1);
      if (sb_lwait && sb_lcnt == int'(cfg.lock_timeout) - 1) return;
    end
    fail("no lock wait reached its timeout");
  endtask

  task automatic wait_fll_ratio(input int ratio, input int limit);
    for (int i = 0; i < limit; i++) begin
      tick(1);
      if (fll_req && int'(fll_ratio) == ratio) return;
    end
    fail($sformatf("no FLL request for ratio %0d", ratio));
  endtask

  task automatic commit(input pstate_table_t t);
    table_act    = t;
    table_commit = 1'b1;
    tick(1);
    table_commit = 1'b0;
  endtask

  function automatic pstate_table_t random_table();
    pstate_table_t t;
    int v;
    int r;
    v = 60 + int'($urandom_range(40));
    r = 30 + int'($urandom_range(40));
    for (int p = 0; p < N_PSTATE; p++) begin
      t[p].vid   = vid_t'(v);
      t[p].ratio = ratio_t'(r);
      t[p].v2    = 16'h4000;
      t[p].vleak = 16'h4000;
      v += int'($urandom_range(8));
      r += int'($urandom_range(55));
    end
    return t;
  endfunction

  // DIRECTED SCENARIOS
  task automatic test_boot();
    wait_settled(5000);
    if (settled != BOOT || fll_ratio != 10'd150 || reg_vid != 8'd110 || clk_gate || retain)
      fail("boot did not end in P2 ungated");
    go(15);
    go(0);
    go(1);
    go(9);
  endtask

  // A lower decision in every phase of a raise, normal and emergency.
  task automatic test_review();
    int delays[8] = '{0, 5, 20, 60, 100, 140, 170, 200};
    for (int kind = 0; kind < 2; kind++) begin
      foreach (delays[i]) begin
        go(5);
        decision = 10;
        wait_reg_req(50);
        tick(delays[i]);
        if (kind == 0) decision = 6;
        else emerg_ceil = 8;
        wait_settled(5000);
        emerg_ceil = NO_CEIL;
        go(5);
      end
    end

    // Emergency after the ratio step of a raise has left: the ratio falls at once
    go(5);
    decision = 10;
    wait_fll_ratio(int'(sb_table[10].ratio), 2000);
    emerg_ceil = 8;
    wait_settled(5000);
    emerg_ceil = NO_CEIL;

    // A trip that does not move the command after a normal lowering already did
    go(5);
    decision = 10;
    wait_fll_ratio(int'(sb_table[10].ratio), 2000);
    decision = 6;
    tick(3);
    emerg_ceil = 6;
    if (int'(fll_ratio) > int'(sb_table[6].ratio))
      fail("frequency still above the lowered command at the trip");
    wait_settled(5000);
    emerg_ceil = NO_CEIL;
  endtask

  // Trip swept across the settle acknowledge of a raise.
  task automatic test_trip_sweep();
    int ack_offset;
    go(5);
    decision = 10;
    wait_reg_req(50);
    ack_offset = 0;
    while (!(reg_ack && reg_ack_tag == reg_tag)) begin
      tick(1);
      ack_offset++;
    end
    wait_settled(5000);
    $display("settle acknowledge %0d cycles after the VID request", ack_offset);
    for (int offset = -3; offset <= 3; offset++) begin
      int peak;
      go(5);
      decision = 10;
      wait_reg_req(50);
      tick(ack_offset + offset);
      emerg_ceil = 6;
      peak = 0;
      for (int i = 0; i < 3000 && (busy || settled != 6); i++) begin
        tick(1);
        if (int'(fll_ratio) > peak) peak = int'(fll_ratio);
      end
      $display("trip at acknowledge offset %0d: highest ratio after the trip %0d", offset, peak);
      if (offset <= 0 && peak > int'(sb_table[6].ratio))
        fail("frequency raise not withheld for a trip before the acknowledge");
      wait_settled(3000);
      emerg_ceil = NO_CEIL;
    end
  endtask

  // Emergency lowering in every phase of a slow raise.
  task automatic test_emerg_phases();
    for (int delay = 0; delay < 320; delay += 7) begin
      go(5);
      decision = 12;
      tick(delay);
      case (delay % 3)
        0: emerg_ceil = 8;
        1: emerg_ceil = 4;
        default: emerg_ceil = 1;
      endcase
      wait_settled(5000);
      emerg_ceil = NO_CEIL;
    end
  endtask

  task automatic test_table();
    pstate_table_t up;
    pstate_table_t down;
    pstate_table_t t;
    up = default_pstate_table();
    up[8].vid = 150;
    up[9].vid = 150;
    up[7].ratio = 420;
    down = default_pstate_table();
    down[8].vid = 136;
    down[8].ratio = 470;

    // Idle, settled entry changed up and down
    go(8);
    commit(up);
    wait_settled(5000);
    if (reg_vid != 150 || fll_ratio != 450) fail("P8 not moved to its new entry");
    commit(down);
    wait_settled(5000);
    if (reg_vid != 136 || fll_ratio != 470) fail("P8 not moved to its new entry");
    commit(down);
    wait_settled(5000);

    // During a raise and a lowering
    commit(default_pstate_table());
    go(4);
    decision = 12;
    tick(60);
    t = default_pstate_table();
    t[12].vid = 168;
    t[12].ratio = 690;
    commit(t);
    wait_settled(5000);
    if (reg_vid != 168 || fll_ratio != 690) fail("P12 not at its new entry");
    decision = 3;
    tick(20);
    t[3].vid   = 112;
    t[3].ratio = 180;
    commit(t);
    wait_settled(5000);
    if (reg_vid != 112 || fll_ratio != 180) fail("P3 not at its new entry");
    for (int i = 0; i < 12; i++) begin
      decision = pstate_t'($urandom_range(15));
      tick(int'($urandom_range(150)));
      commit(random_table());
      wait_settled(8000);
    end
    commit(default_pstate_table());
    wait_settled(5000);
  endtask

  // Brake in every step of a raise and of a lowering into P1.
  task automatic test_brake();
    for (int pass = 0; pass < 2; pass++) begin
      brake_pstate = (pass == 0) ? 2 : 0;
      for (int delay = 0; delay < 300; delay += 5) begin
        go(3);
        decision = 13;
        tick(delay);
        brake = 1'b1;
        tick(40 + delay % 13);
        brake = 1'b0;
        wait_settled(5000);
        go(13);
        decision = 1;
        tick(delay);
        brake = 1'b1;
        tick(40);
        brake = 1'b0;
        wait_settled(5000);
      end
    end
    brake_pstate = 2;
  endtask

  // Brake around the ungate of a raise out of P1, from the lock of its ratio step (l) to two
  // cycles after the ungate (l+2). Acting in l+2, the brake holds step 8, so the redirect finds
  // the clock running while the settled P-state is still P1.
  task automatic test_brake_ungate();
    int targets[3] = '{12, 5, 15};
    for (int pass = 0; pass < 2; pass++) begin
      brake_pstate = (pass == 0) ? 2 : 0;
      foreach (targets[i]) begin
        for (int offset = 0; offset <= 4; offset++) begin
          go(1);
          decision = pstate_t'(targets[i]);
          wait_fll_ratio(int'(sb_table[targets[i]].ratio), 5000);
          while (!(fll_lock && fll_lock_tag == fll_tag)) tick(1);
          tick(offset);
          if (offset == 2 && !(busy && !clk_gate && settled == 1))
            fail("ungate out of P1 not in the second cycle after the lock");
          brake = 1'b1;
          tick(40);
          brake = 1'b0;
          wait_settled(5000);
          go(targets[i]);
        end
      end
    end
    brake_pstate = 2;
  endtask

  // Droop level 1 holds a raise, then newer decisions redirect it.
  task automatic test_droop();
    go(2);
    droop = 1;
    decision = 12;
    tick(400);
    if (!busy || int'(fll_ratio) > int'(sb_table[2].ratio)) fail("raise not held by droop");
    decision = 8;
    tick(300);
    decision = 14;
    tick(400);
    decision = 1;
    wait_settled(5000);
    decision = 10;
    tick(200);
    droop = 0;
    wait_settled(5000);
  endtask

  // Redirects into P1 by a trip and into P0 by the brake during raises.
  task automatic test_idle_states();
    for (int delay = 0; delay < 250; delay += 25) begin
      go(5);
      decision = 12;
      tick(delay);
      emerg_ceil = 1;
      wait_settled(5000);
      if (!clk_gate || retain) fail("P1 not gated");
      emerg_ceil = NO_CEIL;
      decision   = 12;
      tick(delay);
      brake_pstate = 0;
      tick(1);
      brake = 1'b1;
      wait_settled(5000);
      if (!clk_gate || !retain) fail("P0 not retained");
      brake = 1'b0;
      brake_pstate = 2;
      go(9);
    end
  endtask

  // Reset in mid-slew up and down, with a command in the first cycle after reset.
  task automatic test_reset();
    for (int i = 0; i < 6; i++) begin
      go(2);
      decision = (i % 2 == 0) ? 15 : 0;
      if (i % 2 == 1) begin
        go(15);
        decision = 0;
      end
      tick(40 + 30 * i);
      apply_reset(3);
      decision = pstate_t'(4 + i);
      wait_settled(5000);
    end
  endtask

  // A reset of the sequencer alone while a raise to P15 waits for its lock with tag 1, timed so
  // that the old lock arrives from the first cycle after the reset (R1) to R1+3, the first boot
  // request showing in R1+1. The FLL takes requests 2 cycles after they show, so the old request
  // can still lock until R1+3.
  task automatic test_boot_oldlock();
    longint shown;
    int lock_delay;
    fll_take_delay   = 2;
    check_gated_freq = 1'b1;
    for (int late = -1; late <= 2; late++) begin
      // Bring the FLL tag to 0, so that the raise to P15 carries tag 1
      go(3);
      while (fll_tag != '0) go((settled == 3) ? 4 : 3);
      decision = 15;
      wait_fll_ratio(int'(sb_table[15].ratio), 5000);
      if (fll_tag != 4'd1) fail("raise to P15 does not carry FLL tag 1");
      shown = cycle;
      while (!(fll_lock && fll_lock_tag == 4'd1)) tick(1);
      lock_delay = int'(cycle - shown);
      wait_settled(5000);

      // The same raise, cut by a reset held low for two cycles
      go(3);
      while (fll_tag != '0) go((settled == 3) ? 4 : 3);
      decision = 15;
      wait_fll_ratio(int'(sb_table[15].ratio), 5000);
      tick(lock_delay - 3 - late);
      apply_reset(2);
      tick(1 + late);
      if (!(fll_lock && fll_lock_tag == 4'd1))
        fail($sformatf("old lock not in cycle R1+%0d", 1 + late));
      wait_settled(10000);
      if (settled != BOOT || int'(fll_freq) != int'(sb_table[BOOT].ratio))
        fail("boot did not end in P2 with the FLL at its ratio");
    end
    fll_take_delay   = 0;
    check_gated_freq = 1'b0;
  endtask

  // The brake rises while the ratio step of a raise from P5 to P11 is decided, and in the cycles
  // around it. BRAKE_PSTATE 9 has a ratio between those of P5 and P11.
  task automatic test_brake_raise();
    longint set;
    int request_delay;
    brake_pstate = 9;
    go(5);
    decision = 11;
    set = cycle;
    wait_fll_ratio(int'(sb_table[11].ratio), 5000);
    request_delay = int'(cycle - set);
    wait_settled(5000);
    for (int offset = -3; offset <= 3; offset++) begin
      go(5);
      decision = 11;
      tick(request_delay - 1 + offset);
      brake = 1'b1;
      tick(40);
      brake = 1'b0;
      wait_settled(5000);
    end
    brake_pstate = 2;
  endtask

  // Superseded VID requests still acknowledged late with their older tags.
  task automatic test_late_ack();
    reg_mode = REG_STALE;
    for (int delay = 0; delay < 200; delay += 11) begin
      go(5);
      decision = 13;
      tick(delay);
      decision = 9;
      tick(7);
      decision = 11;
      tick(delay % 5);
      decision = 7;
      wait_settled(5000);
      decision = 3;
      tick(delay / 2);
      decision = 1;
      wait_settled(5000);
    end
    reg_mode = REG_NORMAL;
  endtask

  task automatic test_lock_timeout();
    go(4);
    fll_mode = FLL_NOLOCK;
    decision = 9;
    tick(int'(cfg.lock_timeout) * 3 + 600);
    fll_mode = FLL_NORMAL;
    wait_settled(5000);
    fll_mode = FLL_NOLOCK;
    decision = 3;
    tick(int'(cfg.lock_timeout) * 2 + 100);
    fll_mode = FLL_NORMAL;
    wait_settled(5000);
    if (lock_tmos < 4) fail("lock timeouts not seen");
  endtask

  // A command below the target lands in the cycle of a lock timeout, in the ratio step of a raise
  // and in the first step of a lowering. Both events must show in the next cycle.
  task automatic test_lock_redirect();
    int start [4] = '{4, 4, 12, 9};
    int target[4] = '{12, 12, 5, 14};
    int lower [4] = '{6, 2, 2, 7};
    for (int i = 0; i < 4; i++) begin
      int seen;
      go(start[i]);
      seen = lock_redirects;
      fll_mode = FLL_NOLOCK;
      decision = pstate_t'(target[i]);
      wait_lock_expiry(5000);
      if (i % 2 == 0) emerg_ceil = pstate_t'(lower[i]);
      else decision = pstate_t'(lower[i]);
      tick(3);
      if (lock_redirects != seen + 1)
        fail($sformatf(
             "P%0d to P%0d: no lock timeout and redirect in one cycle", start[i], target[i]));
      tick(int'(cfg.lock_timeout) + 20);
      fll_mode = FLL_NORMAL;
      wait_settled(5000);
      emerg_ceil = NO_CEIL;
    end
  endtask

  // Random decisions, limits, brake, droop, table commits and plant behaviour.
  task automatic test_random(input int actions);
    for (int i = 0; i < actions; i++) begin
      int pick;
      pick = int'($urandom_range(99));
      if (pick < 40) decision = pstate_t'($urandom_range(15));
      else if (pick < 55)
        emerg_ceil = ($urandom_range(1) == 0) ? NO_CEIL : pstate_t'($urandom_range(15));
      else if (pick < 62) brake = !brake;
      else if (pick < 72) droop = ($urandom_range(3) == 0) ? droop_level_t'($urandom_range(3)) : '0;
      else if (pick < 77) commit(($urandom_range(2) == 0) ? sb_table : random_table());
      else if (pick < 85) begin
        reg_mode = int'($urandom_range(3));
        reg_cps = 1 + int'($urandom_range(int'(cfg.slew_cps) - 1));
        reg_ack_delay = ($urandom_range(3) == 0) ? int'($urandom_range(200)) : 0;
      end else if (pick < 92) begin
        fll_mode = ($urandom_range(4) == 0) ? int'($urandom_range(2)) : FLL_NORMAL;
        fll_lock_cycles = 1 + int'($urandom_range(int'(cfg.lock_timeout) / 2));
      end else if (pick < 93) begin
        apply_reset(1 + int'($urandom_range(4)));
      end
      tick(1 + int'($urandom_range(($urandom_range(3) == 0) ? 600 : 60)));
    end
    emerg_ceil = NO_CEIL;
    brake = 1'b0;
    droop = '0;
    fll_mode = FLL_NORMAL;
    fll_lock_cycles = 20;
    go(int'($urandom_range(15)), 40000);
  endtask

  // MAIN
  initial begin
    string name;
    int seed;
    int value;
    cycle = 0;
    errors = 0;
    redirects = 0;
    dones = 0;
    lock_tmos = 0;
    lock_redirects = 0;
    adopts = 0;
    brake_hits = 0;
    trim_moves = 0;
    trim_redirects = 0;
    if (!$value$plusargs("test=%s", name)) name = "boot";
    trace = $test$plusargs("trace");

    // Seeded stimulus stream
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    cfg.slew_cps      = 8'd4;
    cfg.settle_margin = 16'd40;
    cfg.lock_timeout  = 16'd400;
    if ($value$plusargs("slew=%d", value)) cfg.slew_cps = 8'(value);
    if ($value$plusargs("margin=%d", value)) cfg.settle_margin = 16'(value);
    if ($value$plusargs("lock_timeout=%d", value)) cfg.lock_timeout = 16'(value);
    reg_cps = int'(cfg.slew_cps);
    reg_ack_delay = 0;
    reg_mode = REG_NORMAL;
    fll_lock_cycles = 30;
    fll_mode = FLL_NORMAL;
    fll_take_delay = 0;
    check_gated_freq = 1'b0;
    if ($value$plusargs("reg_cps=%d", value)) reg_cps = value;
    if ($value$plusargs("reg_ack_delay=%d", value)) reg_ack_delay = value;
    if ($value$plusargs("reg_mode=%d", value)) reg_mode = value;
    if ($value$plusargs("fll_lock=%d", value)) fll_lock_cycles = value;
    if ($value$plusargs("fll_mode=%d", value)) fll_mode = value;
    trim_rate = 0;
    if ($value$plusargs("trim=%d", value)) trim_rate = value;

    table_act    = default_pstate_table();
    table_commit = 1'b0;
    brake_pstate = 2;
    decision     = BOOT;
    emerg_ceil   = NO_CEIL;
    brake        = 1'b0;
    droop        = '0;
    preset_vid   = 8'd140;
    preset_ratio = 10'd450;
    if ($value$plusargs("rail=%d", value)) preset_vid = 8'(value);

    // Plant starts where the last run left it, the sequencer from reset
    rst_n  = 1'b0;
    preset = 1'b1;
    tick(2);
    preset = 1'b0;
    tick(2);
    apply_reset(1);

    case (name)
      "boot": test_boot();
      "review": test_review();
      "trip_sweep": test_trip_sweep();
      "emerg_phases": test_emerg_phases();
      "table": test_table();
      "brake": test_brake();
      "brake_ungate": test_brake_ungate();
      "droop": test_droop();
      "idle_states": test_idle_states();
      "reset": test_reset();
      "late_ack": test_late_ack();
      "lock_timeout": test_lock_timeout();
      "lock_redirect": test_lock_redirect();
      "boot_oldlock": test_boot_oldlock();
      "brake_raise": test_brake_raise();
      "random": test_random(1500);
      default: fail($sformatf("unknown test %s", name));
    endcase
    tick(10);

    $display(
        "%s: %0d cycles, %0d done, %0d redirects, %0d lock timeouts, %0d both in one cycle, %0d adoptions, %0d brake requests",
        name, cycle, dones, redirects, lock_tmos, lock_redirects, adopts, brake_hits);
    if (trim_rate != 0)
      $display("trims: %0d trim moves, %0d trim redirects", trim_moves, trim_redirects);
    $display(
        "exact reference: %0d cycles compared, %0d requests, %0d events, %0d mismatches, %0d cycles not compared",
        ref_cycles, ref_requests, ref_events, ref_mismatches, ref_skipped);
    if (ref_cycles == 0) fail("exact reference compared no cycle");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
