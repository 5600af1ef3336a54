module tb_est;
  import alb_pkg::*;

  // REFERENCE MODELS
  import "DPI-C" function void est_dpi_reset();
  import "DPI-C" function void est_dpi_set_weight(
    input int index,
    input int weight
  );
  import "DPI-C" function void est_dpi_set_leak(
    input int segment,
    input int base,
    input int slope
  );
  import "DPI-C" function void est_dpi_set_pstate(
    input int pstate,
    input int v2,
    input int vleak
  );
  import "DPI-C" function void est_dpi_set_shifts(
    input int k_p10,
    input int k_p100,
    input int k_p1ms,
    input int k_util
  );
  import "DPI-C" function void est_dpi_set_coeffs(
    input int m_p10,
    input int m_p100,
    input int m_p1ms,
    input int m_util
  );
  import "DPI-C" function void est_dpi_set_count(
    input int index,
    input int count
  );
  import "DPI-C" function void est_dpi_window(
    input int pstate,
    input int temp
  );
  import "DPI-C" function int est_dpi_fixed(input int which);
  import "DPI-C" function int est_dpi_at_carry(input int which);
  import "DPI-C" function int est_dpi_carry_case(
    input  int shift,
    output int coeff,
    output int first,
    output int second
  );
  import "DPI-C" function int est_dpi_cover(
    input int item,
    input int index
  );
  import "DPI-C" function real est_dpi_real(input int which);
  import "DPI-C" function int est_dpi_block_end();
  import "DPI-C" function int est_dpi_p100b();
  import "DPI-C" function int est_dpi_box_cover(input int item);
  import "DPI-C" function void est_pred_reset();
  import "DPI-C" function void est_pred_set_ratio(
    input int pstate,
    input int ratio
  );
  import "DPI-C" function void est_pred_set_act_init(input int value);
  import "DPI-C" function void est_pred_set_work_pend(input int pending);
  import "DPI-C" function void est_pred_window(
    input int k_act,
    input int pstate
  );
  import "DPI-C" function void est_pred_cycle(
    input int aligned,
    input int win_start,
    input int settled,
    input int busy,
    input int stretch
  );
  import "DPI-C" function int est_pred_pp(input int q);
  import "DPI-C" function int est_pred_valid();
  import "DPI-C" function int est_pred_ppb();
  import "DPI-C" function int est_pred_block_error();
  import "DPI-C" function int est_pred_cover(input int item);
  import "DPI-C" function int est_pred_age(input int q);
  import "DPI-C" function void est_pred_tick();
  import "DPI-C" function int est_pred_share();
  import "DPI-C" function int est_pred_ref_state_activity(input int q);
  import "DPI-C" function int est_pred_ref_mismatches();

  localparam int N_OUT = 5;  // P1us, P10, P100, P1ms, U10
  localparam int OUT_P1US = 0;
  localparam int OUT_UTIL = 4;
  localparam int CLK_HALF = 5;
  localparam int N_SEGMENT = 4;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_ERRORS = 20;
  localparam real REL_TOL = 0.005;
  localparam real REL_MARGIN = 1.0 / REL_TOL;
  localparam int TICK_PERIOD = 4000;  // cap ticks at PERIOD 4
  localparam int TICK_OFFSET = 137;
  localparam int CARRY_FULL_CYCLES = 273;  // 273 x 15 + 1 = 4096 events on counter 0
  localparam int CARRY_PRESET_SHIFT = 12;
  localparam int CARRY_PRESET_COEFF = 65535;
  localparam int N_SHIFT = 16;
  localparam int BOX_LATENCY = 72;  // window end to P100B (interface.rst, "Estimator")

  typedef enum int {
    PH_IDLE,
    PH_BURST,
    PH_STEADY,
    PH_DRAIN,
    PH_RANDOM,
    PH_FULL
  } phase_e;

  // DUT
  logic          clk;
  logic          rst_n;
  event_incs_t   event_inc;
  logic          win_start;
  est_cfg_t      cfg;
  pstate_table_t ptable;
  pstate_t       settled;
  logic          busy;
  logic          stretch;
  logic          work_pend;
  temp_t         temp;
  power_t        p1us;
  power_t        p10;
  power_t        p100;
  power_t        p1ms;
  util_t         util;
  power_t        p100b;
  power_t        ppb;
  block_err_t    block_err;
  pred_table_t   pp;
  logic          pp_valid;
  logic          result;
  ratio_col_t    table_ratio;  // the sequencer's copy, taken from the table in reset
  logic          cap_tick;
  pred_table_t   tick_pp;  // the cap controller's copy of the table at its ticks
  logic          tick_valid;

  alb_est dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_event_inc  (event_inc),
      .i_win_start  (win_start),
      .i_cfg        (cfg),
      .i_table      (ptable),
      .i_seq        ('0),
      .i_trim_req   ('0),
      .i_trim_fac   (default_trim_fac()),
      .i_table_ratio(table_ratio),
      .i_settled    (settled),
      .i_busy       (busy),
      .i_gated      (1'b0),
      .i_stretch    (stretch),
      .i_work_pend  (work_pend),
      .i_temp       (temp),
      .i_cap_corr   ('0),
      .i_tick_pp    (tick_pp),
      .i_tick_valid (tick_valid),
      .o_p1us       (p1us),
      .o_p10        (p10),
      .o_p100       (p100),
      .o_p1ms       (p1ms),
      .o_util       (util),
      .o_p100b      (p100b),
      .o_ppb        (ppb),
      .o_block_err  (block_err),
      .o_pp         (pp),
      .o_pp_valid   (pp_valid),
      .o_result     (result)
  );

  initial clk = 1'b0;
  always #CLK_HALF clk = ~clk;

  initial begin
    #(longint'(WATCHDOG_CYCLES) * 2 * CLK_HALF);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // TESTBENCH STATE
  int          cycle;
  bit          rst_prev;
  bit          aligned;
  int unsigned window_count                                                           [N_EVENT];
  int          prev_settled;
  int          prev_temp;
  int          stretch_left;
  int          busy_left;
  int          dip_left;
  bit          calm;  // no state change, stretch or transition, so that windows enter
  int          calm_left;
  bit          phase_pend;  // work pending through the phase, dips aside

  bit          pending;
  int          due_cycle;
  int          expect_fixed                                                           [  N_OUT];
  real         expect_real                                                            [  N_OUT];
  int          held                                                                   [  N_OUT];
  // boxcar: P100B due at a block end, and the value shown until then
  bit          box_pending;
  int          box_due;
  int          box_expect;
  int          box_held;
  int          box_checks;
  int          box_hold_checks;
  int          box_cut;
  real         ewma_slack                                                             [  N_OUT];

  phase_e      phase;
  int          phase_left;
  int          level16;  // activity level in 1/16 events per cycle
  int          steady_level                                                           [N_EVENT];

  int          errors;
  int          windows_checked;
  int          exact_checks;
  int          hold_checks;
  int          reset_checks;
  int          rel_checks;
  int          abs_checks;
  int          lists_cut;
  real         worst_rel;

  function automatic int observed(int which);
    case (which)
      0: return int'(p1us);
      1: return int'(p10);
      2: return int'(p100);
      3: return int'(p1ms);
      default: return int'(util);
    endcase
  endfunction

  function automatic string out_name(int which);
    case (which)
      0: return "P1us";
      1: return "P10";
      2: return "P100";
      3: return "P1ms";
      default: return "U10";
    endcase
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  // CONFIGURATION DRAWS
  task automatic draw_weights();
    int kind = $urandom_range(3);
    for (int i = 0; i < N_EVENT; i++) begin
      case (kind)
        0: cfg.weight[i] = 16'd1024;
        1: cfg.weight[i] = 16'($urandom_range(4095));
        2: cfg.weight[i] = 16'($urandom);
        default: cfg.weight[i] = ($urandom_range(3) == 0) ? 16'($urandom) : 16'd0;
      endcase
    end
  endtask

  task automatic draw_leak();
    int kind = $urandom_range(2);
    for (int g = 0; g < N_LEAK_SEG; g++) begin
      case (kind)
        0: begin
          cfg.leak_base[g]  = 16'(1000 + 300 * g);
          cfg.leak_slope[g] = 16'd300;
        end
        1: begin
          cfg.leak_base[g]  = 16'($urandom_range(8000));
          cfg.leak_slope[g] = 16'($urandom_range(4000));
        end
        default: begin
          cfg.leak_base[g]  = 16'($urandom);
          cfg.leak_slope[g] = 16'($urandom);
        end
      endcase
    end
  endtask

  task automatic draw_table();
    if ($urandom_range(1) == 0) begin
      ptable = default_pstate_table();
    end else begin
      for (int p = 0; p < N_PSTATE; p++) begin
        ptable[p].vid   = vid_t'($urandom);
        ptable[p].ratio = ratio_t'($urandom);
        ptable[p].v2    = factor_t'($urandom);
        ptable[p].vleak = factor_t'($urandom);
      end
    end
  endtask

  task automatic draw_act_init();
    case ($urandom_range(
        3
    ))
      0: cfg.act_init = '0;
      1: cfg.act_init = ACT_W'(PRED_ACT_INIT);
      2: cfg.act_init = ACT_W'($urandom);
      default: cfg.act_init = ACT_W'($urandom_range(4000));
    endcase
  endtask

  function automatic logic [EWMA_COEF_W-1:0] draw_coeff();
    int kind = $urandom_range(9);
    case (kind)
      0: return '0;
      1: return '1;
      2: return EWMA_COEF_W'($urandom_range(255));
      default: return EWMA_COEF_W'($urandom);
    endcase
  endfunction

  task automatic draw_shifts();
    int kind = $urandom_range(9);
    cfg.k_act = 4'($urandom);
    draw_act_init();
    if (kind < 2) begin
      cfg.k_p10  = 4'd3;
      cfg.k_p100 = 4'd6;
      cfg.k_p1ms = 4'd9;
      cfg.k_util = 4'd3;
      cfg.m_p10  = 16'd49893;
      cfg.m_p100 = 16'd41734;
      cfg.m_p1ms = 16'd33538;
      cfg.m_util = 16'd49893;
    end else if (kind < 8) begin
      cfg.k_p10  = 4'($urandom_range(12));
      cfg.k_p100 = 4'($urandom_range(12));
      cfg.k_p1ms = 4'($urandom_range(12));
      cfg.k_util = 4'($urandom_range(12));
      cfg.m_p10  = draw_coeff();
      cfg.m_p100 = draw_coeff();
      cfg.m_p1ms = draw_coeff();
      cfg.m_util = draw_coeff();
    end else begin
      cfg.k_p10  = 4'($urandom);
      cfg.k_p100 = 4'($urandom);
      cfg.k_p1ms = 4'($urandom);
      cfg.k_util = 4'($urandom);
      cfg.m_p10  = 16'($urandom);
      cfg.m_p100 = 16'($urandom);
      cfg.m_p1ms = 16'($urandom);
      cfg.m_util = 16'($urandom);
    end
  endtask

  task automatic draw_config_part();
    case ($urandom_range(
        3
    ))
      0: draw_weights();
      1: draw_leak();
      2: draw_table();
      default: draw_shifts();
    endcase
  endtask

  task automatic draw_state();
    if ($urandom_range(1) == 0) settled = pstate_t'($urandom);
    else temp = temp_t'($urandom);
  endtask

  // ACTIVITY PHASES
  // An idle phase runs for up to fifteen windows and mostly has no work pending, so it holds idle
  // windows. A drain keeps work pending while the activity falls.
  task automatic next_phase();
    phase      = phase_e'($urandom_range(int'(PH_FULL)));
    phase_left = (phase == PH_IDLE) ? $urandom_range(6000, 400) : $urandom_range(2000, 50);
    phase_pend = (phase == PH_IDLE) ? ($urandom_range(3) == 0) : 1'b1;
    for (int i = 0; i < N_EVENT; i++) steady_level[i] = $urandom_range(15);
  endtask

  function automatic int clip_inc(int value);
    if (value < 0) return 0;
    if (value > 15) return 15;
    return value;
  endfunction

  task automatic drive_activity();
    if (phase_left == 0) next_phase();
    phase_left--;
    case (phase)
      PH_BURST: level16 = (level16 + 8 > 240) ? 240 : level16 + 8;
      PH_DRAIN: level16 = (level16 < 4) ? 0 : level16 - 4;
      default:  ;
    endcase
    for (int i = 0; i < N_EVENT; i++) begin
      case (phase)
        PH_IDLE: event_inc[i] = ($urandom_range(63) == 0) ? 4'd1 : 4'd0;
        PH_BURST, PH_DRAIN: event_inc[i] = 4'(clip_inc(level16 / 16 + int'($urandom_range(2)) - 1));
        PH_STEADY: event_inc[i] = 4'(clip_inc(steady_level[i] + int'($urandom_range(2)) - 1));
        PH_FULL: event_inc[i] = 4'd15;
        default: event_inc[i] = 4'($urandom);
      endcase
    end
  endtask

  // Stretch and transition bursts, so that windows are held, held and stretched, or neither.
  // Work pending dips for a few cycles between kernels, and outside the calm stretches now and
  // then for a window or more. A calm stretch lasts ten to sixty windows, so that whole groups
  // of used windows form and enter.
  task automatic drive_flags();
    if (calm_left == 0) begin
      calm      = !calm;
      calm_left = calm ? $urandom_range(24000, 4000) : $urandom_range(4000, 400);
    end
    calm_left--;
    if (!calm && stretch_left == 0 && $urandom_range(999) == 0) begin
      stretch_left = $urandom_range(64, 1);
    end
    if (!calm && busy_left == 0 && $urandom_range(3999) == 0) busy_left = $urandom_range(200, 1);
    if (dip_left == 0 && $urandom_range(499) == 0) begin
      dip_left = (!calm && $urandom_range(4) == 0) ? $urandom_range(1200, 300) :
          $urandom_range(8, 1);
    end
    stretch   = stretch_left != 0;
    busy      = busy_left != 0;
    work_pend = phase_pend && dip_left == 0;
    if (stretch_left != 0) stretch_left--;
    if (busy_left != 0) busy_left--;
    if (dip_left != 0) dip_left--;
  endtask

  // SCOREBOARD
  task automatic push_config();
    for (int i = 0; i < N_EVENT; i++) est_dpi_set_weight(i, int'(cfg.weight[i]));
    for (int g = 0; g < N_LEAK_SEG; g++) begin
      est_dpi_set_leak(g, int'(cfg.leak_base[g]), int'(cfg.leak_slope[g]));
    end
    for (int p = 0; p < N_PSTATE; p++) begin
      est_dpi_set_pstate(p, int'(ptable[p].v2), int'(ptable[p].vleak));
    end
    est_dpi_set_shifts(int'(cfg.k_p10), int'(cfg.k_p100), int'(cfg.k_p1ms), int'(cfg.k_util));
    est_dpi_set_coeffs(int'(cfg.m_p10), int'(cfg.m_p100), int'(cfg.m_p1ms), int'(cfg.m_util));
  endtask

  // The configuration of the boundary cycle applies, with the counts, P-state
  // and temperature of the window's last cycle.
  task automatic finish_window();
    int shifts[N_OUT];
    int coeffs[N_OUT];
    if (pending) fail("window ended while a result was still pending");
    for (int i = 0; i < N_EVENT; i++) est_dpi_set_count(i, int'(window_count[i]));
    push_config();
    est_dpi_window(prev_settled, prev_temp);
    if (est_dpi_block_end() != 0) begin
      if (box_pending) fail("block ended while a P100B was still pending");
      box_pending = 1'b1;
      box_due     = cycle + BOX_LATENCY;
      box_expect  = est_dpi_p100b();
    end
    for (int j = 0; j < N_OUT; j++) begin
      expect_fixed[j] = est_dpi_fixed(j);
      expect_real[j]  = est_dpi_real(j);
    end
    shifts = '{0, int'(cfg.k_p10), int'(cfg.k_p100), int'(cfg.k_p1ms), int'(cfg.k_util)};
    coeffs = '{0, int'(cfg.m_p10), int'(cfg.m_p100), int'(cfg.m_p1ms), int'(cfg.m_util)};
    for (int j = 1; j < N_OUT; j++) begin
      if (coeffs[j] != 0 && 2.0 ** (shifts[j] + 4) / coeffs[j] > ewma_slack[j]) begin
        ewma_slack[j] = 2.0 ** (shifts[j] + 4) / coeffs[j];
      end
    end
    pending   = 1'b1;
    due_cycle = cycle + int'(EST_LATENCY);
  endtask

  // Worst-case gap between the fixed-point and the real model. P1us loses
  // under 6 mW to four truncations (V2 and VLEAK may be up to 2.0). The floor
  // of an EWMA step loses under 2^-12 mW, so the state lags by at most
  // 2^-12 / alpha = 2^(k+4) / M, taken at the smallest alpha of the run, and
  // the output truncation adds 1.
  function automatic real error_bound(int which);
    real input_bound = (which == OUT_UTIL) ? 1.0 : 6.0;
    if (which == OUT_P1US) return input_bound;
    return input_bound + 1.0 + ewma_slack[which];
  endfunction

  task automatic check_real();
    for (int j = 0; j < N_OUT; j++) begin
      real bound = error_bound(j);
      real diff = expect_real[j] - real'(expect_fixed[j]);
      if (diff < 0.0) diff = -diff;
      if (expect_real[j] >= REL_MARGIN * bound) begin
        rel_checks++;
        if (diff / expect_real[j] > worst_rel) worst_rel = diff / expect_real[j];
        if (diff > REL_TOL * expect_real[j]) begin
          fail($sformatf(
               "%s %0d is %f from the real model's %f",
               out_name(
                   j
               ),
               expect_fixed[j],
               diff,
               expect_real[j]
               ));
        end
      end else begin
        abs_checks++;
        if (diff > bound) begin
          fail($sformatf(
               "%s %0d is %f from the real model's %f (bound %f)",
               out_name(
                   j
               ),
               expect_fixed[j],
               diff,
               expect_real[j],
               bound
               ));
        end
      end
    end
  endtask

  // P100B changes only in the cycle the specification gives, S0+400(k+1)+72
  // for a block that ends with window k, and is 0 in and after reset.
  task automatic check_box();
    if (!rst_prev) begin
      if (p100b !== '0) fail($sformatf("P100B %0d not 0 after reset", p100b));
      if (box_pending) box_cut++;
      box_pending = 1'b0;
      box_held    = 0;
    end else if (box_pending && cycle == box_due) begin
      box_checks++;
      if (int'(p100b) != box_expect) begin
        fail($sformatf("P100B is %0d, fixed-point model %0d", p100b, box_expect));
      end
      box_held    = box_expect;
      box_pending = 1'b0;
    end else begin
      box_hold_checks++;
      if (int'(p100b) != box_held) begin
        fail($sformatf(
             "P100B changed to %0d outside its result cycle (holds %0d%s)",
             p100b,
             box_held,
             box_pending ? $sformatf(
                 ", due in cycle %0d", box_due
             ) : ""
             ));
      end
    end
  endtask

  // PREDICTED TABLE
  // The table, its valid bit, PPB and the block error against the fixed-point model in every
  // cycle. No transition or gating reaches this bench, so a window is used when its P-state held
  // in all its cycles.
  int pred_checks = 0;
  int ref_mismatches = 0;

  task automatic check_pred();
    pred_checks++;
    if (pp_valid !== (est_pred_valid() != 0)) begin
      fail($sformatf("table valid bit %b, fixed-point model %0d", pp_valid, est_pred_valid()));
    end
    for (int q = 0; q < N_PSTATE; q++) begin
      if (pp[q] !== power_t'(est_pred_pp(q))) begin
        fail($sformatf("PP[%0d] is %0d, fixed-point model %0d", q, pp[q], est_pred_pp(q)));
      end
    end
    if (ppb !== power_t'(est_pred_ppb())) begin
      fail($sformatf("PPB is %0d, fixed-point model %0d", ppb, est_pred_ppb()));
    end
    if (block_err !== block_err_t'(est_pred_block_error())) begin
      fail($sformatf("block error is %0d, reference %0d", block_err, est_pred_block_error()));
    end
  endtask

  task automatic check_outputs();
    check_pred();
    check_box();
    if (!rst_prev) begin
      reset_checks++;
      if (result) fail("o_result high in reset");
      for (int j = 0; j < N_OUT; j++) begin
        if (observed(j) != 0) fail($sformatf("%s not 0 after reset", out_name(j)));
        held[j] = 0;
      end
      if (pending) lists_cut++;
      pending = 1'b0;
    end else if (pending && cycle == due_cycle) begin
      windows_checked++;
      if (!result) fail("o_result missing in the result cycle");
      for (int j = 0; j < N_OUT; j++) begin
        exact_checks++;
        if (observed(j) != expect_fixed[j]) begin
          fail($sformatf(
               "%s is %0d, fixed-point model %0d", out_name(j), observed(j), expect_fixed[j]));
        end
        held[j] = expect_fixed[j];
      end
      check_real();
      pending = 1'b0;
    end else begin
      hold_checks++;
      if (result) fail("o_result outside the result cycle");
      for (int j = 0; j < N_OUT; j++) begin
        if (observed(j) != held[j]) begin
          fail($sformatf("%s changed to %0d outside the result cycle", out_name(j), observed(j)));
        end
      end
    end
  endtask

  task automatic account();
    if (!rst_n) begin
      aligned = 1'b0;
      est_dpi_reset();
      est_pred_reset();
      for (int q = 0; q < N_PSTATE; q++) begin
        table_ratio[q] = ptable[q].ratio;
        est_pred_set_ratio(q, int'(ptable[q].ratio));
      end
      for (int j = 0; j < N_OUT; j++) ewma_slack[j] = 0.0;
    end else if (win_start) begin
      if (aligned) begin
        int last_settled = prev_settled;
        finish_window();
        est_pred_set_act_init(int'(cfg.act_init));
        est_pred_window(int'(cfg.k_act), last_settled);
        if (est_pred_ref_mismatches() != ref_mismatches) begin
          ref_mismatches = est_pred_ref_mismatches();
          fail("activity or age of the reference differs from the fixed-point model");
        end
      end
      aligned = 1'b1;
      for (int i = 0; i < N_EVENT; i++) window_count[i] = int'(event_inc[i]);
    end else if (aligned) begin
      for (int i = 0; i < N_EVENT; i++) window_count[i] += int'(event_inc[i]);
    end
    cap_tick = rst_n && cycle % TICK_PERIOD == TICK_OFFSET;
    if (cap_tick) est_pred_tick();
    if (rst_n) begin
      est_pred_set_work_pend(int'(work_pend));
      est_pred_cycle(int'(aligned), int'(win_start), int'(settled), int'(busy), int'(stretch));
    end
    prev_settled = int'(settled);
    prev_temp    = int'(temp);
  endtask

  // One cycle: check what the DUT shows, then drive the cycle's inputs. A
  // change of configuration or state may be forced in this cycle.
  task automatic tick(bit reset, bit start, bit force_config, bit force_state);
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n     = !reset;
    win_start = start;
    drive_activity();
    drive_flags();
    if (force_config || $urandom_range(1999) == 0) draw_config_part();
    if (!calm && (force_state || $urandom_range(99) == 0)) draw_state();
    account();
    rst_prev = rst_n;
  endtask

  // EWMA CARRY CASES
  // Counter 0 counts exactly 2^12 events, V2 is 1.0 and the leakage table is
  // zero, so P1us equals W[0]. From a zero state, window A at shift 12 and
  // M = 65535 leaves the state at its P1us less one (in 2^-12 mW). Window B
  // at shift k then ends on a fraction of 0xFFF with a product remainder of
  // at least 2^(k+16) - M, so 2^-12 mW more input would carry into the 20-bit
  // output. The reference finds the two inputs and M for each shift.
  task automatic set_carry_config(int power, int shift, int coeff);
    cfg.weight[0] = WEIGHT_W'(power);
    cfg.k_p10     = EWMA_SHIFT_W'(shift);
    cfg.k_p100    = EWMA_SHIFT_W'(shift);
    cfg.k_p1ms    = EWMA_SHIFT_W'(shift);
    cfg.m_p10     = EWMA_COEF_W'(coeff);
    cfg.m_p100    = EWMA_COEF_W'(coeff);
    cfg.m_p1ms    = EWMA_COEF_W'(coeff);
  endtask

  // The configuration for a window is set in its second cycle, so the
  // previous window has already taken its own at the boundary.
  task automatic carry_tick(bit reset, int pos, int power, int shift, int coeff);
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n     = !reset;
    win_start = !reset && pos == 0;
    event_inc = '0;
    if (!reset && pos >= 0 && pos < CARRY_FULL_CYCLES) event_inc[0] = 4'd15;
    else if (!reset && pos == CARRY_FULL_CYCLES) event_inc[0] = 4'd1;
    if (pos == 1) set_carry_config(power, shift, coeff);
    account();
    rst_prev = rst_n;
  endtask

  task automatic run_carry();
    int carries = 0;
    int p1us_b;
    int coeff, first, second;
    settled = pstate_t'(N_PSTATE - 1);
    temp    = '0;
    ptable  = default_pstate_table();
    for (int i = 0; i < N_EVENT; i++) cfg.weight[i] = '0;
    for (int g = 0; g < N_LEAK_SEG; g++) begin
      cfg.leak_base[g]  = '0;
      cfg.leak_slope[g] = '0;
    end
    cfg.k_util = EWMA_SHIFT_W'(3);
    cfg.m_util = EWMA_COEF_W'(49893);
    cfg.k_act  = EWMA_SHIFT_W'(1);
    if (ptable[N_PSTATE-1].v2 != factor_t'(16'h8000)) fail("V2 of P15 is not 1.0");

    for (int k = 0; k < N_SHIFT; k++) begin
      if (est_dpi_carry_case(k, coeff, first, second) == 0) begin
        fail($sformatf("shift %0d: no carry case found", k));
        continue;
      end
      repeat (3) carry_tick(1'b1, -1, 0, 0, 0);

      // window A presets the state, window B lands on the carry
      for (int pos = 0; pos < int'(WINDOW_CYCLES); pos++) begin
        carry_tick(1'b0, pos, first, CARRY_PRESET_SHIFT, CARRY_PRESET_COEFF);
      end
      for (int pos = 0; pos < int'(WINDOW_CYCLES); pos++) begin
        carry_tick(1'b0, pos, second, k, coeff);
      end
      carry_tick(1'b0, 0, 0, 0, 0);
      p1us_b = est_dpi_fixed(OUT_P1US);
      if (p1us_b != second) fail($sformatf("shift %0d: window B has P1us %0d", k, p1us_b));
      for (int j = 1; j < OUT_UTIL; j++) begin
        if (est_dpi_at_carry(j) != 0) carries++;
        else fail($sformatf("shift %0d: %s of window B is not at a carry", k, out_name(j)));
      end
      $display("tb_est: shift %0d, M %0d, P1us %0d then %0d, P10 P100 P1ms expected %0d", k, coeff,
               first, second, est_dpi_fixed(1));

      // result of window B, compared at its due cycle
      for (int pos = 1; pos <= int'(EST_LATENCY) + 2; pos++) carry_tick(1'b0, pos, 0, 0, 0);
    end

    $display("tb_est: %0d EWMA updates at a carry", carries);
    if (carries != 3 * N_SHIFT) fail("not every carry case was reached");
  endtask

  // BOXCAR CASES
  // One cycle with every counter at 15 events (full) or at random activity,
  // and no random change of configuration or state.
  task automatic box_tick(bit reset, bit start, bit full);
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n     = !reset;
    win_start = start;
    if (full) for (int i = 0; i < N_EVENT; i++) event_inc[i] = 4'd15;
    else drive_activity();
    account();
    rst_prev = rst_n;
  endtask

  // Windows start in the first cycle after reset; 125 windows at the largest
  // P1us fill the boxcar (the first block holds 9 windows), so that P100B
  // reaches its clamp. Then resets cut the first blocks after reset around
  // the P100B result cycle of a block end and in mid-block.
  localparam int N_BOX_CUT = 10;
  int box_cut_windows[N_BOX_CUT] = '{9, 9, 9, 19, 19, 29, 14, 10, 0, 110};
  int box_cut_pos[N_BOX_CUT] = '{71, 72, 64, 68, 73, 70, 200, 1, 100, 300};

  task automatic run_box();
    int results_before;
    ptable  = default_pstate_table();
    settled = pstate_t'(N_PSTATE - 1);
    temp    = '0;
    for (int i = 0; i < N_EVENT; i++) cfg.weight[i] = 16'hFFFF;
    repeat (3) box_tick(1'b1, 1'b0, 1'b1);
    for (int w = 0; w < 125; w++) begin
      for (int pos = 0; pos < int'(WINDOW_CYCLES); pos++) box_tick(1'b0, pos == 0, 1'b1);
    end
    box_tick(1'b0, 1'b1, 1'b1);
    repeat (BOX_LATENCY + 2) box_tick(1'b0, 1'b0, 1'b1);
    if (est_dpi_box_cover(1) == 0) fail("P100B did not reach its clamp");
    $display("tb_est: saturated boxcar, P100B %0d after %0d blocks", p100b, est_dpi_box_cover(0));

    draw_weights();
    repeat (3) tick(1'b1, 1'b0, 1'b0, 1'b0);
    for (int c = 0; c < N_BOX_CUT; c++) begin
      results_before = box_checks;
      repeat ((c % 2) ? 0 : $urandom_range(300)) tick(1'b0, 1'b0, 1'b0, 1'b0);
      run_windows(box_cut_windows[c], box_cut_pos[c]);
      // +reset1: resets of one cycle, which clear a non-zero P100B
      repeat ($test$plusargs("reset1") ? 1 : $urandom_range(4, 2)) tick(1'b1, 1'b0, 1'b0, 1'b0);
      $display("tb_est: reset %0d cycles after window start %0d, %0d P100B results before it",
               box_cut_pos[c], box_cut_windows[c], box_checks - results_before);
    end
  endtask

  // AGE CASES
  // A load held at two neighbouring states for a whole group of ten windows each in turn keeps
  // both fresh. Then an idle gap of a given number of cap ticks (ten windows each) walks the
  // settled state down, and a launch at another activity follows. The last gap starts at reset.
  // Every case is a whole number of groups long, so each load group lines up with a group of the
  // estimator. The table is compared with the model in every cycle, so the ages show through the
  // fill of the first tables after the launch.
  localparam int N_AGE_GAP = 6;
  localparam int TICK_WINDOWS = 10;
  int age_gaps[N_AGE_GAP] = '{
      PRED_FRESH - 1,
      PRED_FRESH + 1,
      2 ** PRED_AGE_W,
      2 ** PRED_AGE_W + 2,
      300,
      PRED_FRESH + 1
  };
  int age_gap_fresh[N_AGE_GAP];

  task automatic age_tick(bit reset, bit start, int level, bit pend, int state);
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n     = !reset;
    win_start = start;
    settled   = pstate_t'(state);
    for (int i = 0; i < N_EVENT; i++) begin
      event_inc[i] = 4'(clip_inc(level + int'($urandom_range(2)) - 1));
    end
    stretch   = 1'b0;
    busy      = 1'b0;
    work_pend = pend;
    account();
    rst_prev = rst_n;
  endtask

  task automatic age_windows(int windows, int state, int level, bit pend);
    for (int w = 0; w < windows; w++) begin
      for (int pos = 0; pos < int'(WINDOW_CYCLES); pos++) begin
        age_tick(1'b0, pos == 0, level, pend, state);
      end
    end
  endtask

  task automatic run_ages();
    int low;
    int high;
    ptable = default_pstate_table();
    temp   = temp_t'(900);
    draw_weights();
    draw_leak();
    cfg.k_act = EWMA_SHIFT_W'(1);
    repeat (3) age_tick(1'b1, 1'b0, 0, 1'b1, 6);
    for (int g = 0; g < N_AGE_GAP; g++) begin
      low  = $urandom_range(5, 2);
      high = $urandom_range(15, 9);
      // held load at P6 and P7, a group each in turn, and a drain with work pending that is too
      // short to enter; the last case boots idle from reset instead, on ACT_INIT
      if (g == N_AGE_GAP - 1) begin
        repeat (3) age_tick(1'b1, 1'b0, 0, 1'b1, 6);
      end else begin
        for (int t = 0; t < 4; t++) begin
          age_windows(TICK_WINDOWS, 6, high, 1'b1);
          age_windows(TICK_WINDOWS, 7, high, 1'b1);
        end
        age_windows(TICK_WINDOWS, 6, low, 1'b1);
      end
      // the gap walks from P6 to P3
      for (int w = 0; w < age_gaps[g] * TICK_WINDOWS; w++) begin
        age_windows(1, 6 - (3 * w) / (age_gaps[g] * TICK_WINDOWS), 0, 1'b0);
      end
      // launch at P7, above the states of the gap, at a new activity
      age_windows(1, 7, (g % 2 == 0) ? high - 4 : low + 2, 1'b1);
      age_gap_fresh[g] = 0;
      for (int q = PSTATE_ACTIVE_MIN; q < N_PSTATE; q++) begin
        if (est_pred_age(q) <= PRED_FRESH) age_gap_fresh[g]++;
      end
      age_windows(3 * TICK_WINDOWS - 1, 7, (g % 2 == 0) ? high - 4 : low + 2, 1'b1);
      age_windows(TICK_WINDOWS, 5, high, 1'b1);
      $display("tb_est: idle gap of %0d ticks, %0d states fresh at its end", age_gaps[g],
               age_gap_fresh[g]);
    end
    // The last group to enter before a gap enters before the gap's first window end, so once the
    // gap's own window ends have passed, every age is at least the gap's length in ticks.
    for (int g = 0; g < N_AGE_GAP; g++) begin
      if ((age_gaps[g] > PRED_FRESH) != (age_gap_fresh[g] == 0)) begin
        fail($sformatf("gap of %0d ticks left %0d states fresh", age_gaps[g], age_gap_fresh[g]));
      end
    end
  endtask

  // BAND CASES
  // Counter 0 alone with a weight of 2^12, so s is its count, and a ratio of 512 at P6 and P7, so
  // a_k is twice the count. Work is pending in every cycle and each load covers a whole group, so
  // a group enters with the a_k of its windows. With k_act 0 every entry replaces A[p], and a step
  // from 1,600 to 1,800 moves A[7] by exactly 1,600 x 32 / 256. That step must leave P6 fresh, and
  // a step to 1,801 must end its freshness, which shows in PP[6] once P6 takes the fill from P7.
  localparam int BAND_RATIO = 512;
  localparam int BAND_BASE = 800;  // count of a window at P7, a_k = 1,600

  task automatic band_tick(bit reset, bit start, int count, int pos, int state);
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n        = !reset;
    win_start    = start;
    settled      = pstate_t'(state);
    event_inc    = '0;
    event_inc[0] = 4'(count / int'(WINDOW_CYCLES) + ((pos < count % int'(WINDOW_CYCLES)) ? 1 : 0));
    stretch      = 1'b0;
    busy         = 1'b0;
    work_pend    = 1'b1;
    account();
    rst_prev = rst_n;
  endtask

  task automatic band_windows(int windows, int state, int count);
    for (int w = 0; w < windows; w++) begin
      for (int pos = 0; pos < int'(WINDOW_CYCLES); pos++) begin
        band_tick(1'b0, pos == 0, count, pos, state);
      end
    end
  endtask

  task automatic run_band();
    int kills[2];
    int kills_before;
    ptable = default_pstate_table();
    ptable[6].ratio = ratio_t'(BAND_RATIO);
    ptable[7].ratio = ratio_t'(BAND_RATIO);
    temp = temp_t'(900);
    for (int i = 0; i < N_EVENT; i++) cfg.weight[i] = '0;
    cfg.weight[0] = 16'd4096;
    cfg.k_act     = '0;
    for (int step = 0; step < 2; step++) begin
      repeat (3) band_tick(1'b1, 1'b0, 0, 0, 6);
      band_windows(TICK_WINDOWS, 6, BAND_BASE / 2);
      band_windows(TICK_WINDOWS, 7, BAND_BASE);
      kills_before = est_pred_cover(7);
      band_windows(TICK_WINDOWS, 7, BAND_BASE + BAND_BASE / 8 + step);
      band_windows(TICK_WINDOWS, 6, BAND_BASE / 2);
      kills[step] = est_pred_cover(7) - kills_before;
      $display("tb_est: A[7] step of %0d over a band of %0d, %0d other states made stale",
               2 * (BAND_BASE / 8 + step), 2 * BAND_BASE / 8, kills[step]);
    end
    if (kills[0] != 0 || kills[1] == 0) fail("a band case was not placed in the model");
  endtask

  // GROUP CASES
  // Every counter at one level and weight 0xFFFF, k_act 0, and loads that line up with the groups
  // of the estimator. A window with a transition in its first cycle is not used but drops nothing,
  // so it sets how many windows a group holds. The last windows of the run only let the closes
  // before them happen.
  localparam int GROUP_LOW = 4;  // events per cycle on every counter
  localparam int GROUP_FULL = 15;
  localparam int GROUP_FEW_BUSY = 50;  // cycles with work pending, so that ab saturates
  localparam int GROUP_ENTRIES = 3;

  task automatic group_tick(bit reset, int pos, int state, int level, int pend_cycles, bit moving);
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n     = !reset;
    win_start = !reset && pos == 0;
    settled   = pstate_t'(state);
    for (int i = 0; i < N_EVENT; i++) event_inc[i] = 4'(level);
    stretch   = 1'b0;
    busy      = moving && pos == 0;
    work_pend = pos < pend_cycles;
    account();
    rst_prev = rst_n;
  endtask

  // The first `moving` windows hold a transition.
  task automatic group_windows(int windows, int state, int level, int pend_cycles, int moving);
    for (int w = 0; w < windows; w++) begin
      for (int pos = 0; pos < int'(WINDOW_CYCLES); pos++) begin
        group_tick(1'b0, pos, state, level, pend_cycles, w < moving);
      end
    end
  endtask

  task automatic run_groups();
    int entered;
    int partial;
    int saturated;
    int restarts;
    int entered_before;
    int saturated_before;
    int restarts_before;
    int partial_before;
    ptable = default_pstate_table();
    temp   = temp_t'(900);
    for (int i = 0; i < N_EVENT; i++) cfg.weight[i] = '1;
    cfg.k_act = '0;
    entered_before = est_pred_cover(0);
    restarts_before = est_pred_cover(16);
    partial_before = est_pred_cover(17);
    saturated_before = est_pred_cover(18);
    repeat (3) group_tick(1'b1, -1, 7, 0, 0, 1'b0);
    // GROUP_MIN - 1 windows of the group are used and do not enter, then GROUP_MIN that do
    group_windows(TICK_WINDOWS, 7, GROUP_LOW, WINDOW_CYCLES, TICK_WINDOWS - GROUP_MIN + 1);
    group_windows(TICK_WINDOWS, 7, GROUP_LOW, WINDOW_CYCLES, TICK_WINDOWS - GROUP_MIN);
    // full activity with work pending in few cycles, which enters with ab saturated
    group_windows(TICK_WINDOWS, 7, GROUP_FULL, GROUP_FEW_BUSY, 0);
    // windows at P6, then GROUP_MIN - 1 at P7, whose first add empties the sums, so nothing enters
    group_windows(TICK_WINDOWS - GROUP_MIN + 1, 6, GROUP_LOW, WINDOW_CYCLES, 0);
    group_windows(GROUP_MIN - 1, 7, GROUP_LOW, WINDOW_CYCLES, 0);
    group_windows(2 * TICK_WINDOWS, 7, GROUP_LOW, WINDOW_CYCLES, 0);
    entered   = est_pred_cover(0) - entered_before;
    partial   = est_pred_cover(17) - partial_before;
    saturated = est_pred_cover(18) - saturated_before;
    restarts  = est_pred_cover(16) - restarts_before;
    $display("tb_est: %0d groups entered, %0d with fewer than ten windows, %0d with ab saturated",
             entered, partial, saturated);
    $display("tb_est: %0d adds emptied the sums of another state", restarts);
    if (entered != GROUP_ENTRIES || partial == 0 || saturated == 0 || restarts == 0) begin
      fail("a group case was not placed in the model");
    end
  endtask

  // STALE STATE CASES
  // Counter 0 alone as in the band cases, with V2 65535 and no leakage at P6 and P7, so F and FU
  // are 32,768 and PP[7] = floor(A[7] / 2^8) while P7 is fresh. P7 learns 1,600, P6 holds 800 for
  // the rest of the gap, and P7 returns at 2,200 with k_act 1. After 20 block ends P7 is still
  // fresh and steps to 1,900, and after 21 it is stale and loads 2,200.
  localparam int STALE_OLD = 800;  // count of a window at P7, a_k = 1,600
  localparam int STALE_NEW = 1100;
  localparam int STALE_OTHER = 400;

  task automatic run_stale();
    int expected;
    int loads;
    int steps;
    ptable = default_pstate_table();
    for (int q = 6; q <= 7; q++) begin
      ptable[q].ratio = ratio_t'(BAND_RATIO);
      ptable[q].v2    = '1;
      ptable[q].vleak = '0;
    end
    temp = temp_t'(900);
    for (int i = 0; i < N_EVENT; i++) cfg.weight[i] = '0;
    cfg.weight[0] = 16'd4096;
    cfg.k_act     = EWMA_SHIFT_W'(1);

    // group 0 at P7, groups 1 to gap - 1 at P6, group gap at P7
    for (int gap = PRED_FRESH; gap <= PRED_FRESH + 1; gap++) begin
      loads = est_pred_cover(19);
      steps = est_pred_cover(20);
      repeat (3) band_tick(1'b1, 1'b0, 0, 0, 6);
      band_windows(TICK_WINDOWS, 7, STALE_OLD);
      band_windows((gap - 1) * TICK_WINDOWS, 6, STALE_OTHER);
      band_windows(TICK_WINDOWS, 7, STALE_NEW);
      band_windows(2 * TICK_WINDOWS, 6, STALE_OTHER);

      expected = (gap > PRED_FRESH) ? 2 * STALE_NEW : STALE_OLD + STALE_NEW;
      $display("tb_est: P7 back after %0d block ends, PP[7] %0d, expected %0d", gap, pp[7],
               expected);
      if (pp[7] !== power_t'(expected)) begin
        fail($sformatf("PP[7] is %0d after %0d block ends, expected %0d", pp[7], gap, expected));
      end
      if (est_pred_ref_state_activity(7) != expected << ACT_FRAC_W) begin
        fail($sformatf("reference A[7] is %0d, expected %0d", est_pred_ref_state_activity(7),
                       expected << ACT_FRAC_W));
      end
      if (gap > PRED_FRESH && est_pred_cover(19) != loads + 1) fail("P7 was not loaded stale");
      if (gap == PRED_FRESH && est_pred_cover(20) != steps + 1) fail("P7 did not step at FRESH");
    end
  endtask

  // STIMULUS COVERAGE
  // Counted in the fixed-point model over every window of the run
  task automatic report_coverage();
    int segments = 0;
    int pstates = 0;
    int shifts[4];
    int wide_d;
    int wide_events;
    string line;
    string name;
    for (int n = 0; n < N_LEAK_SEG; n++) if (est_dpi_cover(3, n) != 0) segments++;
    for (int n = 0; n < N_PSTATE; n++) if (est_dpi_cover(4, n) != 0) pstates++;
    $display("tb_est: clamped windows: dyn %0d, lt %0d, P1us %0d", est_dpi_cover(0, 0),
             est_dpi_cover(1, 0), est_dpi_cover(2, 0));
    wide_d      = est_dpi_cover(8, 0);
    wide_events = est_dpi_cover(9, 0);
    $display("tb_est: windows with D over 32 bits %0d, event sum over 16 bits %0d", wide_d,
             wide_events);
    if (wide_d == 0 || wide_events == 0) fail("a wide sum was not reached");
    $display("tb_est: %0d of 16 leakage segments with a slope term, %0d of 16 P-states", segments,
             pstates);
    if (segments != N_LEAK_SEG || pstates != N_PSTATE) fail("a segment or P-state was not reached");
    for (int n = 0; n < 3; n++) if (est_dpi_cover(n, 0) == 0) fail("a clamp was not reached");
    for (int j = 0; j < 4; j++) begin
      shifts[j] = 0;
      line = "";
      for (int k = 0; k < N_SHIFT; k++) begin
        if (est_dpi_cover(7, 16 * j + k) != 0) shifts[j]++;
        line = {line, $sformatf(" %0d", est_dpi_cover(7, 16 * j + k))};
      end
      $display("tb_est: %s rounded up %0d, down %0d; %0d of 16 shifts, updates per shift%s",
               out_name(j + 1), est_dpi_cover(5, j), est_dpi_cover(6, j), shifts[j], line);
      name = out_name(j + 1);
      $display("tb_est: %s held by M = 0 in %0d updates, M of 2^15 or more in %0d", name,
               est_dpi_cover(10, j), est_dpi_cover(11, j));
      if (est_dpi_cover(5, j) == 0 || est_dpi_cover(6, j) == 0) begin
        fail($sformatf("%s was not rounded both ways", out_name(j + 1)));
      end
      if (est_dpi_cover(10, j) == 0 || est_dpi_cover(11, j) == 0) begin
        fail($sformatf("%s was not held by M = 0 or not run at a large M", out_name(j + 1)));
      end
    end
  endtask

  // SEQUENCE
  // Windows of 400 cycles from a first start that comes a random time after
  // reset (or in the first cycle after it). Every segment but the last ends
  // with a reset inside a window, often while the operation list runs.
  task automatic run_windows(int windows, int cut);
    int config_pos;
    int state_pos;
    for (int w = 0; w <= windows; w++) begin
      config_pos = pick_position();
      state_pos  = pick_position();
      for (int pos = 0; pos < int'(WINDOW_CYCLES); pos++) begin
        if (w == windows && pos == cut) return;
        tick(1'b0, pos == 0, pos == config_pos, pos == state_pos);
      end
    end
  endtask

  function automatic int pick_position();
    case ($urandom_range(
        5
    ))
      0: return int'(WINDOW_CYCLES) - 1;
      1: return 0;
      2: return $urandom_range(int'(EST_LATENCY), 1);
      3: return $urandom_range(int'(WINDOW_CYCLES) - 1);
      default: return -1;
    endcase
  endfunction

  initial begin
    int total_windows;
    int windows;
    int pre_cycles;
    int cut;
    bit windows_run;
    bit pred_reached;

    if (!$value$plusargs("windows=%d", total_windows)) total_windows = 1600;
    windows_run  = 1'b0;

    cfg.k_act    = EWMA_SHIFT_W'(1);
    cfg.act_init = ACT_W'(PRED_ACT_INIT);
    cycle        = 0;
    errors       = 0;
    rst_n        = 1'b0;
    rst_prev     = 1'b0;
    win_start    = 1'b0;
    event_inc    = '0;
    settled      = '0;
    busy         = 1'b0;
    stretch      = 1'b0;
    busy_left    = 0;
    stretch_left = 0;
    dip_left     = 0;
    calm         = 1'b0;
    calm_left    = 0;
    work_pend    = 1'b1;
    cap_tick     = 1'b0;
    phase_pend   = 1'b1;
    temp         = '0;
    level16      = 0;
    pending      = 1'b0;
    aligned      = 1'b0;
    for (int j = 0; j < N_OUT; j++) held[j] = 0;
    draw_weights();
    draw_leak();
    draw_table();
    draw_shifts();
    next_phase();
    est_dpi_reset();

    if ($test$plusargs("carry")) run_carry();
    else if ($test$plusargs("box")) run_box();
    else if ($test$plusargs("ages")) run_ages();
    else if ($test$plusargs("band")) run_band();
    else if ($test$plusargs("groups")) run_groups();
    else if ($test$plusargs("stale")) run_stale();
    else begin
      windows_run = 1'b1;
      for (int segment = 0; segment < N_SEGMENT; segment++) begin
        repeat ($urandom_range(
            6, 2
        )) begin
          tick(1'b1, $urandom_range(3) == 0, 1'b0, 1'b0);
        end

        // The second segment starts its windows in the first cycle after reset.
        pre_cycles = (segment == 1) ? 0 : $urandom_range(900);
        repeat (pre_cycles) tick(1'b0, 1'b0, 1'b0, 1'b0);

        windows = total_windows / N_SEGMENT;
        if (segment == N_SEGMENT - 1) begin
          cut = int'(EST_LATENCY) + 8;
        end else if ($urandom_range(2) != 0) begin
          cut = $urandom_range(int'(EST_LATENCY), 1);
        end else begin
          cut = $urandom_range(int'(WINDOW_CYCLES) - 1, 1);
        end
        run_windows(windows, cut);
      end
      report_coverage();
    end

    $display(
        "tb_est: %0d windows checked bit for bit (%0d values, %0d hold cycles, %0d reset cycles)",
        windows_checked, exact_checks, hold_checks, reset_checks);
    $display("tb_est: %0d lists cut by reset", lists_cut);
    $display(
        "tb_est: predicted table, valid bit, PPB and block error compared in %0d cycles, %0d groups entered into the activity, %0d table moves",
        pred_checks, est_pred_cover(0), est_pred_cover(1));
    $display(
        "tb_est: %0d window ends dropped held windows for a stretch, %0d for an idle window (%0d idle windows), %0d stretched windows entered into PPB as predicted",
        est_pred_cover(2), est_pred_cover(5), est_pred_cover(4), est_pred_cover(3));
    $display(
        "tb_est: tables from ACT_INIT %0d, from the single activity with no state fresh %0d, with a filled state %0d, with a fill decided by a tie %0d; %0d entries ended other states' freshness",
        est_pred_cover(6), est_pred_cover(9), est_pred_cover(8), est_pred_cover(10),
        est_pred_cover(7));
    $display(
        "tb_est: P100B %0d results bit for bit in their cycle (%0d blocks, %0d clamped), %0d hold cycles, %0d results cut by reset",
        box_checks, est_dpi_box_cover(0), est_dpi_box_cover(1), box_hold_checks, box_cut);
    $display("tb_est: real model, %0d values within 0.5%% (worst %f%%), %0d under the floor",
             rel_checks, worst_rel * 100.0, abs_checks);
    $display(
        "tb_est: the floor is 200 x the bound (P1us 6 mW, EWMA 7 + 2^(k+4) / M mW, U10 2 + 2^(k+4) / M)");
    $display(
        "tb_est: %0d used windows with work pending in part of their cycles, busy share set at %0d block ends (%0d jumps), U now %0d",
        est_pred_cover(11), est_pred_cover(12), est_pred_cover(13), est_pred_share());
    $display(
        "tb_est: block error not 0 at %0d block ends (%0d below 0); %0d adds emptied the sums of another state, %0d groups entered with fewer than ten windows",
        est_pred_cover(14), est_pred_cover(15), est_pred_cover(16), est_pred_cover(17));
    $display("tb_est: %0d groups loaded a stale state, %0d stepped a state aged FRESH",
             est_pred_cover(19), est_pred_cover(20));
    if (!$test$plusargs("carry") && box_checks == 0) fail("no P100B result was checked");
    if (windows_run && (est_pred_cover(11) == 0 || est_pred_cover(12) == 0)) begin
      fail("no partly busy window entered or no block set the busy share");
    end
    if (windows_run && (est_pred_cover(
            14
        ) == 0 || est_pred_cover(
            15
        ) == 0 || est_pred_cover(
            16
        ) == 0 || est_pred_cover(
            17
        ) == 0)) begin
      fail("no block error of each sign, group restart or partial group was reached");
    end
    // A table with no state fresh after an entry needs a gap of over FRESH ticks, which only the
    // age cases place.
    pred_reached = 1'b1;
    for (int item = 0; item <= 10; item++) begin
      if (item != 9 && est_pred_cover(item) == 0) pred_reached = 1'b0;
    end
    if (windows_run && !pred_reached) fail("a prediction case above was not reached");
    if ($test$plusargs("ages") && (est_pred_cover(6) == 0 || est_pred_cover(9) == 0)) begin
      fail("no table formed from ACT_INIT or from the single activity");
    end
    if (errors == 0 && windows_checked > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

  // CAP TICK SNAPSHOT
  // Placed after the stimulus process so that the simulator seeds it as before.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_pp    <= '0;
      tick_valid <= 1'b0;
    end else if (cap_tick) begin
      tick_pp    <= pp;
      tick_valid <= pp_valid;
    end
  end

endmodule
