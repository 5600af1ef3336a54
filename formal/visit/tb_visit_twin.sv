// Random schedule, register and upset traffic for the visit counters at the proof and shipped sizes.
module tb_visit_twin;
  import alb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int DEFAULT_CYCLES = 300000;
  localparam int N_SIZE = 2;
  localparam int N_BANK = 2;
  localparam int N_HALF = 2;

  // Proof size, then the shipped size with its macros
  localparam int unsigned SIZE_ENTRIES[N_SIZE] = '{16, VISIT_ENTRIES};
  localparam int unsigned RESET_GAP[N_SIZE] = '{4000, 40000};

  logic clk = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  // STIMULUS STATE
  typedef struct {
    logic             rst_n;
    logic             bnd;
    logic             period;
    visit_cfg_t       cfg;
    policy_idx_t      index;
    patch_status_t    patch_status;
    logic [CRC_W-1:0] crc;
    visit_req_t       req;
  } drive_t;

  drive_t                  drive          [N_SIZE];
  logic       [SLOT_CMD:0] slot           [N_SIZE];
  logic                    slot_period    [N_SIZE];
  visit_rsp_t              rsp            [N_SIZE];
  evt_t                    evt            [N_SIZE];
  logic                    sts_ecc        [N_SIZE];

  // UNITS
  // The judge is bound into every alb_visit. The slot chains start empty once the initial
  // block has run and then ignore resets, as in the proof.
  logic                    started = 1'b0;

  for (genvar z = 0; z < N_SIZE; z++) begin : g_size
    logic [SLOT_CMD:1] chain_r;
    logic              period_r;

    always_ff @(posedge clk) begin
      if (!started) begin
        chain_r  <= '0;
        period_r <= 1'b0;
      end else begin
        chain_r <= {chain_r[SLOT_CMD-1:1] & {(SLOT_CMD - 1) {!drive[z].bnd}}, drive[z].bnd};
        if (drive[z].bnd) period_r <= drive[z].period;
      end
    end

    always_comb begin
      slot[z][0] = drive[z].bnd;
      for (int unsigned k = 1; k < SLOT_CMD; k++) slot[z][k] = chain_r[k] && !drive[z].bnd;
      slot[z][SLOT_CMD] = chain_r[SLOT_CMD];
      slot_period[z] = drive[z].bnd ? drive[z].period : period_r;
    end

    alb_visit #(
        .ENTRIES(SIZE_ENTRIES[z])
    ) u_dut (
        .i_clk           (clk),
        .i_rst_n         (drive[z].rst_n),
        .i_slot          (slot[z]),
        .i_slot_period   (slot_period[z]),
        .i_gtime         (GTIME_W'(0)),
        .i_cfg           (drive[z].cfg),
        .i_index         (drive[z].index),
        .i_patch_status  (drive[z].patch_status),
        .i_patch_crc_calc(drive[z].crc),
        .i_req           (drive[z].req),
        .o_rsp           (rsp[z]),
        .o_evt           (evt[z]),
        .o_sts_ecc       (sts_ecc[z])
    );
  end

  // UPSETS AND DEPOSITS
  // A word of macro (bank, half) is replaced through the macro model, as the testbench of the
  // top level does.
  task automatic poke(int z, int b, int h, int unsigned addr, visit_word_t word);
    if (z == 0) begin
      case ({
        b[0], h[0]
      })
        2'b00:   g_size[0].u_dut.g_bank[0].g_half[0].u_ram.g_flops.mem_r[addr] = word;
        2'b01:   g_size[0].u_dut.g_bank[0].g_half[1].u_ram.g_flops.mem_r[addr] = word;
        2'b10:   g_size[0].u_dut.g_bank[1].g_half[0].u_ram.g_flops.mem_r[addr] = word;
        default: g_size[0].u_dut.g_bank[1].g_half[1].u_ram.g_flops.mem_r[addr] = word;
      endcase
    end else begin
      case ({
        b[0], h[0]
      })
        2'b00: g_size[1].u_dut.g_bank[0].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[addr] = word;
        2'b01: g_size[1].u_dut.g_bank[0].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[addr] = word;
        2'b10: g_size[1].u_dut.g_bank[1].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[addr] = word;
        default: g_size[1].u_dut.g_bank[1].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[addr] = word;
      endcase
    end
  endtask

  function automatic visit_word_t peek(int z, int b, int h, int unsigned addr);
    if (z == 0) begin
      case ({
        b[0], h[0]
      })
        2'b00:   return g_size[0].u_dut.g_bank[0].g_half[0].u_ram.g_flops.mem_r[addr];
        2'b01:   return g_size[0].u_dut.g_bank[0].g_half[1].u_ram.g_flops.mem_r[addr];
        2'b10:   return g_size[0].u_dut.g_bank[1].g_half[0].u_ram.g_flops.mem_r[addr];
        default: return g_size[0].u_dut.g_bank[1].g_half[1].u_ram.g_flops.mem_r[addr];
      endcase
    end
    case ({
      b[0], h[0]
    })
      2'b00:   return g_size[1].u_dut.g_bank[0].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[addr];
      2'b01:   return g_size[1].u_dut.g_bank[0].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[addr];
      2'b10:   return g_size[1].u_dut.g_bank[1].g_half[0].u_ram.g_macro_2048x39.u_macro.mem[addr];
      default: return g_size[1].u_dut.g_bank[1].g_half[1].u_ram.g_macro_2048x39.u_macro.mem[addr];
    endcase
  endfunction

  // GENERATOR
  int unsigned age       [N_SIZE];  // cycles since the latest boundary
  int unsigned spacing   [N_SIZE];
  int unsigned reset_left[N_SIZE];
  int unsigned reset_len [N_SIZE];
  int unsigned hot       [N_SIZE];  // a few indices visited often
  logic        reading   [N_SIZE];
  int unsigned upsets    [N_SIZE];

  task automatic upset(int z);
    int unsigned half_words;
    int unsigned addr;
    int          b;
    int          h;
    visit_word_t word;
    half_words = SIZE_ENTRIES[z] / N_HALF;
    b = $urandom_range(1);
    h = $urandom_range(1);
    // Mostly the hot entries, so that the upset is read back by an increment
    addr = ($urandom_range(3) != 0) ? (hot[z] + $urandom_range(3)) % half_words :
        $urandom_range(half_words - 1);
    word = peek(z, b, h, addr);
    case ($urandom_range(
        3
    ))
      0: word[$urandom_range(VISIT_WORD_W-1)] ^= 1'b1;
      1: begin
        int unsigned first;
        int unsigned second;
        first  = $urandom_range(VISIT_WORD_W - 1);
        second = (first + 1 + $urandom_range(VISIT_WORD_W - 2)) % VISIT_WORD_W;
        word[first] ^= 1'b1;
        word[second] ^= 1'b1;
      end
      default: word = visit_encode(visit_count_t'('1) - visit_count_t'($urandom_range(2)));
    endcase
    poke(z, b, h, addr, word);
    upsets[z]++;
  endtask

  task automatic step_size(int z);
    // Reset of 1 to 4 cycles now and then
    if (reset_left[z] != 0) begin
      reset_left[z]--;
    end else if (reset_len[z] != 0) begin
      reset_len[z]--;
    end else begin
      reset_left[z] = RESET_GAP[z] / 2 + $urandom_range(RESET_GAP[z]);
      reset_len[z]  = 1 + $urandom_range(3);
    end
    drive[z].rst_n = reset_left[z] != 0;

    // Boundaries: a regular spacing, with restarting syncs anywhere in the schedule and cap
    // ticks alone well after a boundary
    drive[z].bnd = 1'b0;
    drive[z].period = 1'b1;
    age[z]++;
    if (age[z] >= spacing[z]) begin
      drive[z].bnd = 1'b1;
      drive[z].period = $urandom_range(4) != 0;
    end else if (age[z] <= 20 && $urandom_range(199) == 0) begin
      drive[z].bnd = 1'b1;
    end
    if (drive[z].bnd) begin
      age[z] = 0;
      if ($urandom_range(49) == 0) spacing[z] = 17 + $urandom_range(80);
    end

    // Configuration and table
    if ($urandom_range(19999) == 0) drive[z].cfg.en = !drive[z].cfg.en;
    if ($urandom_range(4999) == 0) drive[z].patch_status = patch_status_t'($urandom);
    drive[z].crc = $urandom;
    if ($urandom_range(999) == 0) hot[z] = $urandom;
    drive[z].index = ($urandom_range(2) != 0) ? policy_idx_t'(hot[z] + $urandom_range(3)) :
        policy_idx_t'($urandom);

    // Register side: SWAP, CLEAR, address writes and VISIT_DATA reads held until they
    // complete, with the odd request off the bus protocol
    drive[z].req = '0;
    if (reading[z]) begin
      if (rsp[z].ready) reading[z] = 1'b0;
      else drive[z].req.data_rd = 1'b1;
    end
    if (!reading[z]) begin
      case ($urandom_range(
          999
      ))
        0, 1: drive[z].req.swap = 1'b1;
        2: drive[z].req.clear = 1'b1;
        3, 4: begin
          drive[z].req.addr_we   = 1'b1;
          drive[z].req.addr_data = policy_idx_t'($urandom);
          drive[z].req.addr_mask = '1;
        end
        5: drive[z].req = visit_req_t'($urandom);
        default: begin
          if ($urandom_range(19) == 0) begin
            reading[z] = 1'b1;
            drive[z].req.data_rd = 1'b1;
          end
        end
      endcase
    end
    drive[z].req.sel = drive[z].req.data_rd ? VREG_DATA : VREG_STATUS;
    if (!drive[z].rst_n) reading[z] = 1'b0;

    if (drive[z].rst_n && $urandom_range(299) == 0) upset(z);
  endtask

  // RUN
  int unsigned total_cycles;
  int unsigned errors;

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = DEFAULT_CYCLES;
    for (int z = 0; z < N_SIZE; z++) begin
      drive[z]        = '{default: '0};
      drive[z].cfg.en = 1'b1;
      age[z]          = 0;
      spacing[z]      = 24;
      reset_left[z]   = 0;
      reset_len[z]    = 2;
      hot[z]          = $urandom;
      reading[z]      = 1'b0;
      upsets[z]       = 0;
    end

    @(negedge clk);
    started = 1'b1;
    for (int c = 0; c < total_cycles; c++) begin
      @(negedge clk);
      for (int z = 0; z < N_SIZE; z++) step_size(z);
    end
    @(negedge clk);

    errors = 0;
    $display("size 16: %0d upsets; size %0d: %0d upsets", upsets[0], VISIT_ENTRIES, upsets[1]);
    if (g_size[0].u_dut.u_visit_check.seen_write_back == 0 ||
        g_size[0].u_dut.u_visit_check.seen_single == 0 ||
        g_size[0].u_dut.u_visit_check.seen_double == 0 ||
        g_size[0].u_dut.u_visit_check.seen_saturate == 0 ||
        g_size[0].u_dut.u_visit_check.seen_missed == 0 ||
        g_size[0].u_dut.u_visit_check.seen_swap == 0 ||
        g_size[1].u_dut.u_visit_check.seen_write_back == 0 ||
        g_size[1].u_dut.u_visit_check.seen_single == 0 ||
        g_size[1].u_dut.u_visit_check.seen_double == 0 ||
        g_size[1].u_dut.u_visit_check.seen_saturate == 0 ||
        g_size[1].u_dut.u_visit_check.seen_missed == 0 ||
        g_size[1].u_dut.u_visit_check.seen_swap == 0) begin
      $error("a case of the properties was never reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
