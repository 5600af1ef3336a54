// Random cluster, droop and configuration traffic for the trim unit at the shipped and proof sizes.
module tb_trim;
  import alb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int DEFAULT_CYCLES = 400000;
  localparam int N_SIZE = 2;
  localparam int BOUNDARY = 40;  // cycles between decision boundaries

  // Shipped size, then the size of the proof. The proof size also runs short windows.
  localparam int unsigned CNT_BITS[N_SIZE] = '{TRIM_CNT_W, 8};
  localparam int unsigned WINDOW[N_SIZE] = '{WINDOW_CYCLES, 40};

  logic clk = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  // STIMULUS STATE
  typedef struct {
    logic                   rst_n;
    trim_cfg_t              cfg;
    logic                   hint_en;
    logic [HINT_DUTY_W-1:0] duty_max;
    margin_codes_t          code;
    logic                   code_valid;
    droop_level_t           droop_level;
    logic                   pre_stretch;
    logic                   win_start;
    logic                   slot_bnd;
    logic                   slot_cap;
    logic                   slot_cmd;
    logic                   busy;
    pstate_t                settled;
    logic                   clk_gate;
    trim_seq_t              seq;
    pstate_t                cmd;
    logic [REASON_W-1:0]    cmd_reason;
    logic                   stale;
    temp_t                  temp;
    logic                   cnt_freeze;
    logic                   cnt_clear;
  } drive_t;

  drive_t     drive[N_SIZE];
  trim_vec_t  trim [N_SIZE];
  trim_stat_t stat [N_SIZE];
  evt_t       evt  [N_SIZE];

  // UNITS AND JUDGES
  for (genvar z = 0; z < N_SIZE; z++) begin : g_size
    alb_trim #(
        .CNT_W(CNT_BITS[z])
    ) u_trim (
        .i_clk        (clk),
        .i_rst_n      (drive[z].rst_n),
        .i_cfg        (drive[z].cfg),
        .i_hint_en    (drive[z].hint_en),
        .i_duty_max   (drive[z].duty_max),
        .i_code       (drive[z].code),
        .i_code_valid (drive[z].code_valid),
        .i_droop_level(drive[z].droop_level),
        .i_pre_stretch(drive[z].pre_stretch),
        .i_win_start  (drive[z].win_start),
        .i_slot_bnd   (drive[z].slot_bnd),
        .i_slot_cap   (drive[z].slot_cap),
        .i_slot_cmd   (drive[z].slot_cmd),
        .i_busy       (drive[z].busy),
        .i_settled    (drive[z].settled),
        .i_clk_gate   (drive[z].clk_gate),
        .i_seq        (drive[z].seq),
        .i_cmd        (drive[z].cmd),
        .i_cmd_reason (drive[z].cmd_reason),
        .i_stale      (drive[z].stale),
        .i_temp       (drive[z].temp),
        .i_cnt_freeze (drive[z].cnt_freeze),
        .i_cnt_clear  (drive[z].cnt_clear),
        .o_trim       (trim[z]),
        .o_stat       (stat[z]),
        .o_evt        (evt[z])
    );

    alb_trim_check u_check (
        .i_clk        (clk),
        .i_rst_n      (drive[z].rst_n),
        .i_cfg        (drive[z].cfg),
        .i_droop_level(drive[z].droop_level),
        .i_win_start  (drive[z].win_start),
        .i_slot_bnd   (drive[z].slot_bnd),
        .i_slot_cap   (drive[z].slot_cap),
        .i_slot_cmd   (drive[z].slot_cmd),
        .i_seq        (drive[z].seq),
        .o_trim       (trim[z]),
        .o_stat       (stat[z]),
        .o_evt        (evt[z])
    );
  end

  // GENERATOR
  int unsigned phase     [N_SIZE];
  int unsigned slot_age  [N_SIZE];
  int unsigned reset_left[N_SIZE];
  int unsigned reset_len [N_SIZE];
  int unsigned droop_left[N_SIZE];
  int unsigned busy_left [N_SIZE];
  int unsigned low_left  [N_SIZE];

  // Configuration that lets trims climb within a few windows, with the odd hostile value
  task automatic random_cfg(int z);
    drive[z].cfg.en = $urandom_range(7) != 0;
    drive[z].cfg.mask = N_MARGIN'($urandom_range(1, (1 << N_MARGIN) - 1));
    drive[z].cfg.max = trim_t'($urandom);
    drive[z].cfg.backoff = trim_t'($urandom_range(4));
    drive[z].cfg.vid_min = vid_t'(90 + $urandom_range(40));
    drive[z].cfg.clean = TRIM_CLEAN_W'($urandom_range(3));
    drive[z].cfg.blank = TRIM_BLANK_W'($urandom_range(2));
    drive[z].cfg.up_hyst = TRIM_HYST_W'($urandom_range(4));
    drive[z].cfg.temp_band = temp_t'($urandom_range(300));
    drive[z].cfg.holdoff = TRIM_HOLD_W'(($urandom_range(7) == 0) ? 0 : 1 + $urandom_range(7));
    for (int s = 0; s < N_MARGIN; s++) drive[z].cfg.target[s] = MARGIN_W'(18 + $urandom_range(8));
  endtask

  function automatic logic [MARGIN_CODE_W-1:0] thermometer(int unsigned ones);
    return (ones >= MARGIN_CODE_W) ? '1 : (MARGIN_CODE_W'(1) << ones) - 1'b1;
  endfunction

  task automatic step_size(int z);
    // Reset of 1 to 4 cycles every 5,000 to 50,000 cycles
    if (reset_left[z] != 0) begin
      reset_left[z]--;
    end else if (reset_len[z] != 0) begin
      reset_len[z]--;
    end else begin
      reset_left[z] = 5000 + $urandom_range(45000);
      reset_len[z]  = 1 + $urandom_range(3);
    end
    drive[z].rst_n = reset_left[z] != 0;

    // Configuration, as a commit would change it
    if ($urandom_range(9999) == 0) random_cfg(z);
    if ($urandom_range(19999) == 0) drive[z].hint_en = !drive[z].hint_en;
    if ($urandom_range(19999) == 0) drive[z].duty_max = HINT_DUTY_W'($urandom_range(60, 100));

    // Window grid and decision boundaries, half of them cap ticks
    drive[z].win_start = phase[z] == 0;
    phase[z] = (phase[z] + 1) % WINDOW[z];
    drive[z].slot_bnd = slot_age[z] == 0;
    drive[z].slot_cmd = slot_age[z] == SLOT_CMD && $urandom_range(15) != 0;
    if (drive[z].slot_bnd) drive[z].slot_cap = $urandom_range(1);
    slot_age[z] = (slot_age[z] + 1) % BOUNDARY;

    // Margin codes: mostly above the targets, with spells near or below them
    if (low_left[z] != 0) low_left[z]--;
    else if ($urandom_range(19999) == 0) low_left[z] = 1 + $urandom_range(50);
    drive[z].code_valid = 1'b1;
    for (int s = 0; s < N_MARGIN; s++) begin
      drive[z].code[s] =
          thermometer(low_left[z] != 0 ? 14 + $urandom_range(14) : 26 + $urandom_range(6));
      if ($urandom_range(49999) == 0) drive[z].code[s] = $urandom;
    end

    // Droop: rises of one or two levels, held a while, then a step down at a time
    if (droop_left[z] != 0) begin
      droop_left[z]--;
      if (drive[z].droop_level != 2'd3 && $urandom_range(29) == 0) begin
        drive[z].droop_level = drive[z].droop_level + 1'b1;
        droop_left[z] += 5;
      end else if (droop_left[z] == 0) begin
        drive[z].droop_level = drive[z].droop_level - 1'b1;
        droop_left[z] = (drive[z].droop_level != '0) ? 5 + $urandom_range(20) : 0;
      end
    end else if ($urandom_range(9999) == 0) begin
      drive[z].droop_level = droop_level_t'($urandom_range(1, 3));
      droop_left[z] = 5 + $urandom_range(40);
    end
    drive[z].pre_stretch = $urandom_range(99999) < 3;

    // Sequencer: a transition now and then, and trims in force following the requests
    if (busy_left[z] != 0) begin
      busy_left[z]--;
      if (busy_left[z] == 0) drive[z].settled = drive[z].seq.target;
    end else if ($urandom_range(19999) == 0) begin
      busy_left[z] = 10 + $urandom_range(200);
      drive[z].seq.target = pstate_t'($urandom);
    end else if (drive[z].seq.in_force[drive[z].settled] != trim[z][drive[z].settled] &&
                 $urandom_range(
            7
        ) == 0) begin
      busy_left[z] = 1 + $urandom_range(20);
    end
    drive[z].busy = busy_left[z] != 0;
    if (!drive[z].busy) begin
      for (int k = 0; k < N_PSTATE; k++) begin
        if (k != drive[z].settled || $urandom_range(3) == 0) drive[z].seq.in_force[k] = trim[z][k];
      end
    end
    drive[z].seq.adopt = $urandom_range(49999) == 0;
    if ($urandom_range(29999) == 0) begin
      for (int k = 0; k < N_PSTATE; k++) drive[z].seq.vid[k] = vid_t'(80 + $urandom_range(100));
    end
    drive[z].clk_gate = $urandom_range(9999) < 2;

    // Command register: a new decision at every boundary, mostly the settled P-state
    if (drive[z].slot_bnd) begin
      drive[z].cmd = ($urandom_range(3) == 0) ? pstate_t'($urandom) : drive[z].settled;
      drive[z].cmd_reason = ($urandom_range(1) == 0) ? REASON_W'(RSN_CAP) : REASON_W'(RSN_POLICY);
    end

    // Temperature: a slow walk with stale spells
    if ($urandom_range(199) == 0) drive[z].temp = drive[z].temp + temp_t'($urandom_range(8)) - 4'd4;
    if (drive[z].stale) drive[z].stale = $urandom_range(99) != 0;
    else drive[z].stale = $urandom_range(39999) == 0;

    drive[z].cnt_freeze = $urandom_range(255) == 0;
    drive[z].cnt_clear  = $urandom_range(20000) == 0;
  endtask

  // RUN
  int unsigned total_cycles;
  int unsigned errors;

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = DEFAULT_CYCLES;
    for (int z = 0; z < N_SIZE; z++) begin
      drive[z]            = '{default: '0};
      drive[z].duty_max   = HINT_DUTY_W'(80);
      drive[z].temp       = temp_t'(800);
      drive[z].settled    = pstate_t'(6);
      drive[z].seq.target = pstate_t'(6);
      for (int k = 0; k < N_PSTATE; k++) drive[z].seq.vid[k] = vid_t'(100 + 4 * k);
      random_cfg(z);
      drive[z].cfg.en = 1'b1;
      phase[z]        = 7;
      slot_age[z]     = 3;
      reset_left[z]   = 0;
      reset_len[z]    = 2;
      droop_left[z]   = 0;
      busy_left[z]    = 0;
      low_left[z]     = 0;
    end

    for (int c = 0; c < total_cycles; c++) begin
      @(negedge clk);
      for (int z = 0; z < N_SIZE; z++) step_size(z);
    end
    @(negedge clk);

    errors = 0;
    for (int z = 0; z < N_SIZE; z++) begin
      $display("size %0d: rises %0d, logged backoffs %0d, unlogged %0d, lowered trims %0d", z,
               z == 0 ? g_size[0].u_check.seen_rise : g_size[1].u_check.seen_rise,
               z == 0 ? g_size[0].u_check.seen_logged : g_size[1].u_check.seen_logged,
               z == 0 ? g_size[0].u_check.seen_unlogged : g_size[1].u_check.seen_unlogged,
               z == 0 ? g_size[0].u_check.seen_fall : g_size[1].u_check.seen_fall);
    end
    if (g_size[0].u_check.seen_rise == 0 || g_size[0].u_check.seen_logged == 0 ||
        g_size[0].u_check.seen_unlogged == 0 || g_size[0].u_check.seen_fall == 0 ||
        g_size[1].u_check.seen_rise == 0 || g_size[1].u_check.seen_logged == 0 ||
        g_size[1].u_check.seen_unlogged == 0 || g_size[1].u_check.seen_fall == 0) begin
      $error("a case of the properties was never reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
