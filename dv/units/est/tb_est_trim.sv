module tb_est_trim;
  import alb_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int N_WINDOWS = 300;
  localparam int N_RESET_CUTS = 4;
  localparam int MAX_ERRORS = 20;
  localparam int UNITY = 32768;

  typedef enum int {
    MIX_RANDOM,
    MIX_ALL_MAX,
    MIX_NONE,
    MIX_SPARSE,
    MIX_LOW_VID
  } mix_e;

  // DUT
  logic          clk;
  logic          rst_n;
  logic          win_start;
  trim_vec_t     force_in;
  vid_col_t      vid;
  pstate_table_t ptable;
  trim_fac_t     fac;
  trim_corr_t    corr;

  alb_est_trim dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_win_start(win_start),
      .i_force    (force_in),
      .i_vid      (vid),
      .i_table    (ptable),
      .i_fac      (fac),
      .o_corr     (corr)
  );

  initial clk = 1'b0;
  always #CLK_HALF clk = ~clk;

  // REFERENCE
  // Straight from "Trim correction": exact products, then the stated rounding.
  function automatic void correct(input int vid_k, input int g, input int v2, input int vleak,
                                  input longint rsq, input longint lr, output int v2_out,
                                  output int vleak_out, output bit clamped);
    longint d;
    longint q;
    longint f2;
    longint gain;
    d  = (vid_k < g) ? 0 : vid_k - g;
    q  = d * d * rsq;
    f2 = (q + 64'd65536) >> 17;
    clamped = (f2 > UNITY);
    if (clamped) f2 = UNITY;
    v2_out = int'((longint'(v2) * f2 + 16384) >> 15);
    gain   = UNITY;
    for (int j = 0; j < g; j++) begin
      gain = (gain * lr + 16384) >> 15;
      if (gain > UNITY) gain = UNITY;
    end
    vleak_out = int'((longint'(vleak) * gain + 16384) >> 15);
  endfunction

  // STIMULUS
  int errors;
  int checks;
  int trimmed_checks;
  int saturated_f2;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  function automatic int draw_trim(input mix_e mix);
    case (mix)
      MIX_ALL_MAX: return 15;
      MIX_NONE:    return 0;
      MIX_SPARSE:  return ($urandom_range(3) == 0) ? $urandom_range(15, 1) : 0;
      default: begin
        case ($urandom_range(3))
          0: return 0;
          1: return 15;
          default: return $urandom_range(15);
        endcase
      end
    endcase
  endfunction

  task automatic draw_inputs(input mix_e mix);
    for (int k = 0; k < N_PSTATE; k++) begin
      if (k < PSTATE_ACTIVE_MIN) begin
        force_in[k] = '0;
      end else begin
        force_in[k] = trim_t'(draw_trim(mix));
      end
      if (mix == MIX_LOW_VID) vid[k] = vid_t'($urandom_range(20));
      else vid[k] = vid_t'($urandom_range(255, 60));
      ptable[k].v2    = factor_t'($urandom);
      ptable[k].vleak = factor_t'($urandom);
      ptable[k].vid   = vid_t'($urandom);
      ptable[k].ratio = ratio_t'($urandom);
      if ($urandom_range(1) == 0 && vid[k] != 0) begin
        // The intended reciprocal, as software would program it
        fac.rsq[k] = TRIM_RSQ_W'((64'd1 << 32) / (longint'(vid[k]) * vid[k]));
      end else begin
        fac.rsq[k] = TRIM_RSQ_W'($urandom);
      end
      case ($urandom_range(3))
        0:       fac.lr[k] = factor_t'($urandom_range(32767, 31000));
        1:       fac.lr[k] = factor_t'($urandom);
        default: fac.lr[k] = factor_t'($urandom_range(32768));
      endcase
    end
  endtask

  // Expected results of one latch
  logic [N_PSTATE-1:0] exp_bypass;
  int                  exp_v2   [N_PSTATE];
  int                  exp_vleak[N_PSTATE];

  task automatic expect_latch();
    bit clamped;
    for (int k = 0; k < N_PSTATE; k++) begin
      exp_bypass[k] = (force_in[k] == '0);
      if (!exp_bypass[k]) begin
        correct(int'(vid[k]), int'(force_in[k]), int'(ptable[k].v2), int'(ptable[k].vleak),
                longint'(fac.rsq[k]), longint'(fac.lr[k]), exp_v2[k], exp_vleak[k], clamped);
        if (clamped) saturated_f2++;
      end
    end
  endtask

  task automatic check_results(input int window);
    for (int k = 0; k < N_PSTATE; k++) begin
      checks++;
      if (corr.bypass[k] !== exp_bypass[k]) begin
        fail($sformatf("window %0d P%0d: bypass %b, expected %b", window, k, corr.bypass[k],
                       exp_bypass[k]));
      end else if (!exp_bypass[k]) begin
        trimmed_checks++;
        if (int'(corr.v2[k]) != exp_v2[k] || int'(corr.vleak[k]) != exp_vleak[k]) begin
          fail($sformatf("window %0d P%0d g %0d: V2' %0d VLEAK' %0d, expected %0d %0d", window,
                         k, force_in[k], corr.v2[k], corr.vleak[k], exp_v2[k], exp_vleak[k]));
        end
      end
    end
  endtask

  task automatic check_reset_state();
    if (corr.bypass !== '1) fail($sformatf("bypass %h after reset", corr.bypass));
  endtask

  // Inputs move freely after the latch, so only the latched values may count
  task automatic run_window(input int window, input mix_e mix, input int cut);
    draw_inputs(mix);
    expect_latch();
    win_start <= 1'b1;
    @(posedge clk);
    win_start <= 1'b0;
    for (int c = 1; c < int'(WINDOW_CYCLES); c++) begin
      if (c == cut) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        #1 check_reset_state();
        return;
      end
      if ($urandom_range(7) == 0) begin
        #1;
        force_in[$urandom_range(N_PSTATE - 1, PSTATE_ACTIVE_MIN)] = trim_t'($urandom);
        vid[$urandom_range(N_PSTATE - 1)]                     = vid_t'($urandom);
        ptable[$urandom_range(N_PSTATE - 1)].v2               = factor_t'($urandom);
        fac.lr[$urandom_range(N_PSTATE - 1)]                  = factor_t'($urandom);
        fac.rsq[$urandom_range(N_PSTATE - 1)]                 = TRIM_RSQ_W'($urandom);
      end
      @(posedge clk);
    end
    #1 check_results(window);
  endtask

  initial begin
    mix_e mix;
    int   cut;
    errors         = 0;
    checks         = 0;
    trimmed_checks = 0;
    saturated_f2   = 0;
    rst_n          = 1'b0;
    win_start      = 1'b0;
    force_in       = '0;
    vid            = '0;
    ptable         = default_pstate_table();
    fac            = default_trim_fac();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1 check_reset_state();

    for (int w = 0; w < N_WINDOWS; w++) begin
      case (w % 10)
        0:       mix = MIX_ALL_MAX;
        1:       mix = MIX_NONE;
        2:       mix = MIX_SPARSE;
        3:       mix = MIX_LOW_VID;
        default: mix = MIX_RANDOM;
      endcase
      cut = (w % (N_WINDOWS / N_RESET_CUTS) == N_WINDOWS / N_RESET_CUTS - 1) ?
          $urandom_range(WINDOW_CYCLES - 2, 1) : 0;
      run_window(w, mix, cut);
    end

    // Reference table with every state at the largest trim
    ptable = default_pstate_table();
    fac    = default_trim_fac();
    for (int k = 0; k < N_PSTATE; k++) begin
      vid[k]      = ptable[k].vid;
      force_in[k] = (k < PSTATE_ACTIVE_MIN) ? '0 : trim_t'(15);
    end
    expect_latch();
    win_start <= 1'b1;
    @(posedge clk);
    win_start <= 1'b0;
    repeat (WINDOW_CYCLES - 1) @(posedge clk);
    #1 check_results(N_WINDOWS);

    $display("tb_est_trim: %0d entries checked, %0d trimmed, %0d with F2 clamped", checks,
             trimmed_checks, saturated_f2);
    if (trimmed_checks == 0 || saturated_f2 == 0) fail("stimulus missed trimmed or clamped states");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
