// Random hints, configuration and resets for the hint unit at the shipped size and at the proof size.
module tb_hint;
  import alb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int DEFAULT_CYCLES = 1000000;
  localparam int N_SIZE = 2;

  // Shipped size, then the size of the proof
  localparam int unsigned ALLOW[N_SIZE] = '{HINT_ALLOW_CYCLES, 12};
  localparam int unsigned LEAD_BITS[N_SIZE] = '{HINT_LEAD_W, 3};
  localparam int unsigned HOLD_BITS[N_SIZE] = '{HINT_HOLD_W, 2};
  localparam int unsigned VEC_BITS[N_SIZE] = '{HINT_VEC_W, 16};

  logic clk = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  // STIMULUS STATE
  typedef struct {
    logic                   rst_n;
    logic                   hint_valid;
    int unsigned            hint_lead;
    logic [HINT_STEP_W-1:0] hint_step;
    logic                   en;
    logic [HINT_STEP_W-1:0] step_min;
    pstate_t                pstate_min;
    logic [HINT_PRE_W-1:0]  pre;
    int unsigned            hold_m1;
    logic [HINT_DUTY_W-1:0] duty_max;
    logic                   clk_gate;
    pstate_t                settled;
    pstate_t                cmd;
    droop_level_t           droop_level;
    logic                   cnt_freeze;
    logic                   cnt_clear;
  } drive_t;

  drive_t drive[N_SIZE];
  logic pre_stretch[N_SIZE];
  logic [HINT_DUTY_W-1:0] allow_left[N_SIZE];
  logic [HINT_DUTY_W-1:0] duty_max[N_SIZE];

  // UNITS AND JUDGES
  for (genvar z = 0; z < N_SIZE; z++) begin : g_size
    localparam int unsigned LW = LEAD_BITS[z];
    localparam int unsigned HW = HOLD_BITS[z];

    alb_hint #(
        .ALLOW_CYCLES(ALLOW[z]),
        .LEAD_W      (LW),
        .HOLD_W      (HW),
        .VEC_W       (VEC_BITS[z]),
        .CNT_W       (HINT_CNT_W)
    ) u_hint (
        .i_clk           (clk),
        .i_rst_n         (drive[z].rst_n),
        .i_hint_valid    (drive[z].hint_valid),
        .i_hint_lead     (LW'(drive[z].hint_lead)),
        .i_hint_step     (drive[z].hint_step),
        .i_cfg_en        (drive[z].en),
        .i_cfg_step_min  (drive[z].step_min),
        .i_cfg_pstate_min(drive[z].pstate_min),
        .i_cfg_pre       (drive[z].pre),
        .i_cfg_hold_m1   (HW'(drive[z].hold_m1)),
        .i_cfg_duty_max  (drive[z].duty_max),
        .i_clk_gate      (drive[z].clk_gate),
        .i_settled       (drive[z].settled),
        .i_cmd           (drive[z].cmd),
        .i_droop_level   (drive[z].droop_level),
        .i_cnt_freeze    (drive[z].cnt_freeze),
        .i_cnt_clear     (drive[z].cnt_clear),
        .o_pre_stretch   (pre_stretch[z]),
        .o_allow_left    (allow_left[z]),
        .o_duty_max      (duty_max[z]),
        .o_cnt           (),
        .o_cnt_ovf       (),
        .o_evt           (),
        .o_sts_ovf       (),
        .o_sts_clip      ()
    );

    alb_hint_check #(
        .ALLOW_CYCLES(ALLOW[z]),
        .LEAD_W      (LW),
        .HOLD_W      (HW)
    ) u_check (
        .i_clk           (clk),
        .i_rst_n         (drive[z].rst_n),
        .i_hint_valid    (drive[z].hint_valid),
        .i_hint_lead     (LW'(drive[z].hint_lead)),
        .i_hint_step     (drive[z].hint_step),
        .i_cfg_en        (drive[z].en),
        .i_cfg_step_min  (drive[z].step_min),
        .i_cfg_pstate_min(drive[z].pstate_min),
        .i_cfg_pre       (drive[z].pre),
        .i_cfg_hold_m1   (HW'(drive[z].hold_m1)),
        .i_cfg_duty_max  (drive[z].duty_max),
        .i_clk_gate      (drive[z].clk_gate),
        .i_settled       (drive[z].settled),
        .i_cmd           (drive[z].cmd),
        .o_pre_stretch   (pre_stretch[z]),
        .o_allow_left    (allow_left[z]),
        .o_duty_max      (duty_max[z])
    );
  end

  // GENERATOR
  // A source alternates quiet spells, level hints that count down to an issue (holding the lead
  // in random cycles as a stretched engine would), and floods of random hints.
  typedef enum int {
    QUIET,
    LEVEL,
    FLOOD
  } mode_e;

  mode_e       mode      [N_SIZE];
  int unsigned mode_left [N_SIZE];
  int unsigned level_lead[N_SIZE];
  int unsigned reset_left[N_SIZE];
  int unsigned reset_len [N_SIZE];

  function automatic int unsigned lead_max(int z);
    return (1 << LEAD_BITS[z]) - 1;
  endfunction

  function automatic int unsigned hold_max(int z);
    return (1 << HOLD_BITS[z]) - 1;
  endfunction

  // Duty limits from none at all to more than a window holds, mostly near the stretch a few
  // launches need
  function automatic logic [HINT_DUTY_W-1:0] random_duty(int z);
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return HINT_DUTY_W'($urandom);
      2: return HINT_DUTY_W'(ALLOW[z]);
      default: return HINT_DUTY_W'($urandom_range(ALLOW[z] / 2));
    endcase
  endfunction

  task automatic random_cfg(int z);
    drive[z].en         = $urandom_range(7) != 0;
    drive[z].step_min   = HINT_STEP_W'($urandom_range(10));
    drive[z].pstate_min = pstate_t'($urandom_range(8));
    drive[z].pre        = HINT_PRE_W'($urandom);
    drive[z].hold_m1    = $urandom_range(hold_max(z));
  endtask

  task automatic step_size(int z);
    // Reset of 1 to 4 cycles every 500 to 5,000 cycles
    if (reset_left[z] != 0) begin
      reset_left[z]--;
    end else if (reset_len[z] != 0) begin
      reset_len[z]--;
    end else begin
      reset_left[z] = 500 + $urandom_range(4500);
      reset_len[z]  = 1 + $urandom_range(3);
    end
    drive[z].rst_n = reset_left[z] != 0;

    // Configuration, as a commit would change it, and DUTY_MAX at any cycle
    if ($urandom_range(299) == 0) random_cfg(z);
    if ($urandom_range(149) == 0) drive[z].duty_max = random_duty(z);

    // Cluster state
    if ($urandom_range(199) == 0) drive[z].clk_gate = $urandom_range(5) == 0;
    if ($urandom_range(99) == 0) drive[z].settled = pstate_t'($urandom);
    if ($urandom_range(49) == 0) drive[z].cmd = pstate_t'($urandom);
    if ($urandom_range(29) == 0) drive[z].droop_level = droop_level_t'($urandom);
    drive[z].cnt_freeze = $urandom_range(63) == 0;
    drive[z].cnt_clear  = $urandom_range(511) == 0;

    // Hint source
    if (mode_left[z] == 0) begin
      case ($urandom_range(
          5
      ))
        0, 1: begin
          mode[z]      = QUIET;
          mode_left[z] = 1 + $urandom_range(200);
        end
        2, 3, 4: begin
          mode[z]            = LEVEL;
          level_lead[z]      = $urandom_range(lead_max(z));
          mode_left[z]       = 1000;
          drive[z].hint_step = HINT_STEP_W'($urandom);
        end
        default: begin
          mode[z]      = FLOOD;
          mode_left[z] = 1 + $urandom_range(400);
        end
      endcase
    end
    case (mode[z])
      QUIET: begin
        drive[z].hint_valid = 1'b0;
        mode_left[z]--;
      end
      LEVEL: begin
        drive[z].hint_valid = 1'b1;
        drive[z].hint_lead  = level_lead[z];
        // The step issues when the lead reaches 0 in a cycle that the engine runs
        if ($urandom_range(3) != 0) begin
          if (level_lead[z] == 0) mode_left[z] = 0;
          else level_lead[z]--;
        end
      end
      default: begin
        drive[z].hint_valid = $urandom_range(3) != 0;
        drive[z].hint_lead  = $urandom_range(lead_max(z));
        drive[z].hint_step  = HINT_STEP_W'($urandom);
        mode_left[z]--;
      end
    endcase
  endtask

  // RUN
  int unsigned total_cycles;
  int unsigned errors;

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = DEFAULT_CYCLES;
    for (int z = 0; z < N_SIZE; z++) begin
      drive[z]          = '{default: '0};
      drive[z].duty_max = HINT_DUTY_W'(ALLOW[z] / 4);
      random_cfg(z);
      drive[z].en   = 1'b1;
      mode[z]       = QUIET;
      mode_left[z]  = 0;
      reset_left[z] = 0;
      reset_len[z]  = 2;
    end

    for (int c = 0; c < total_cycles; c++) begin
      @(negedge clk);
      for (int z = 0; z < N_SIZE; z++) step_size(z);
    end
    @(negedge clk);

    errors = 0;
    $display(
        "shipped size: taken %0d clipped %0d absorbed %0d across a window start %0d above DUTY_MAX %0d",
        g_size[0].u_check.seen_taken, g_size[0].u_check.seen_clipped,
        g_size[0].u_check.seen_absorbed, g_size[0].u_check.seen_across,
        g_size[0].u_check.seen_above_duty);
    $display(
        "proof size: taken %0d clipped %0d absorbed %0d across a window start %0d above DUTY_MAX %0d",
        g_size[1].u_check.seen_taken, g_size[1].u_check.seen_clipped,
        g_size[1].u_check.seen_absorbed, g_size[1].u_check.seen_across,
        g_size[1].u_check.seen_above_duty);
    if (g_size[0].u_check.seen_taken == 0 || g_size[0].u_check.seen_clipped == 0 ||
        g_size[0].u_check.seen_absorbed == 0 || g_size[0].u_check.seen_across == 0 ||
        g_size[0].u_check.seen_above_duty == 0 || g_size[1].u_check.seen_taken == 0 ||
        g_size[1].u_check.seen_clipped == 0 || g_size[1].u_check.seen_absorbed == 0 ||
        g_size[1].u_check.seen_across == 0 || g_size[1].u_check.seen_above_duty == 0) begin
      $error("a case of the properties was never reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
