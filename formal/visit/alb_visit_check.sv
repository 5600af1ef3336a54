// Judge of the visit counters' macro traffic, built from the schedule and the macro pins.
module alb_visit_check
  import alb_pkg::*;
#(
    parameter  int unsigned ENTRIES = VISIT_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned WORD_W  = ENTRY_W - 1,
    localparam int unsigned N_BANK  = 2,
    localparam int unsigned N_HALF  = 2
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic         [SLOT_CMD:0]                         i_slot,
    input logic                                              i_slot_period,
    input logic                                              i_visit_en,
    input logic                                              i_swap,
    input policy_idx_t                                       i_index,
    // macro pins and requesters, [bank][half]
    input logic         [N_BANK-1:0][N_HALF-1:0]             ram_en,
    input logic         [N_BANK-1:0][N_HALF-1:0]             ram_we,
    input logic         [N_BANK-1:0][N_HALF-1:0][WORD_W-1:0] ram_addr,
    input visit_word_t  [N_BANK-1:0][N_HALF-1:0]             ram_wdata,
    input visit_word_t  [N_BANK-1:0][N_HALF-1:0]             ram_rdata,
    input logic         [N_BANK-1:0][N_HALF-1:0]             hit_sweep,
    input logic         [N_BANK-1:0][N_HALF-1:0]             hit_read,
    input logic         [N_BANK-1:0][N_HALF-1:0]             hit_write,
    input logic         [N_BANK-1:0][N_HALF-1:0]             hit_fetch,
    // live and readout banks, the phase after a swap, and the counted and missed fields of each
    // bank's epoch
    input logic                                              live_r,
    input logic                                              view_r,
    input logic         [       2:0]                         phase_r,
    input logic                                              swap_pend_r,
    input visit_count_t [N_BANK-1:0]                         counted,
    input visit_count_t [N_BANK-1:0]                         missed,
    // count of the write-back in B+18 and B+19, for the helpers
    input visit_count_t                                      add_result,
    input visit_count_t                                      write_count_r
);

  localparam int unsigned HALF = ENTRIES / N_HALF;
  localparam int unsigned SLOT_BANK = 1;
  localparam int unsigned SLOT_INDEX = 4;
  localparam int unsigned SLOT_DONE = SLOT_CMD - 1;
  localparam int unsigned N_STAGE = 4;  // B+16 read to B+19 write-back
  localparam int unsigned STAGE_READ = 0;
  localparam int unsigned STAGE_CHECK = 1;
  localparam int unsigned STAGE_WRITE = 3;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [WORD_W-1:0] word_addr_t;

  // OWN SECDED CODE
  // Columns in increasing order of the 6-bit values with two or more ones
  function automatic visit_columns_t columns();
    visit_columns_t table_h;
    int unsigned    k;
    table_h = '0;
    k       = 0;
    for (int unsigned v = 0; v < 64; v++) begin
      if ($countones(v[VISIT_CHECK_W-1:0]) > 1 && k < VISIT_COUNT_W) begin
        table_h[k] = visit_check_t'(v);
        k++;
      end
    end
    return table_h;
  endfunction

  localparam visit_columns_t H = columns();

  function automatic visit_check_t checks(visit_count_t d);
    visit_check_t c;
    for (int unsigned j = 0; j < VISIT_CHECK_W; j++) begin
      c[j] = 1'b0;
      for (int unsigned k = 0; k < VISIT_COUNT_W; k++) c[j] = c[j] ^ (d[k] & H[k][j]);
    end
    return c;
  endfunction

  function automatic visit_word_t encode(visit_count_t d);
    visit_check_t c;
    c = checks(d);
    return {(^c) ^ (^d), c, d};
  endfunction

  // Count that the increment must write for a stored word: 1 after a double-bit error, else the
  // corrected count plus one, saturating
  function automatic visit_count_t next_count(visit_word_t w, output logic single_err,
                                              output logic double_err);
    visit_count_t d;
    visit_check_t s;
    logic         q;
    logic         fixed;
    d          = w[VISIT_COUNT_W-1:0];
    s          = w[VISIT_WORD_W-2:VISIT_COUNT_W] ^ checks(d);
    q          = ^w;
    fixed      = 1'b0;
    single_err = 1'b0;
    double_err = 1'b0;
    if (q) begin
      if (s == '0 || $countones(s) == 1) begin
        single_err = 1'b1;
      end else begin
        for (int unsigned k = 0; k < VISIT_COUNT_W; k++) begin
          if (s == H[k]) begin
            d[k]  = !d[k];
            fixed = 1'b1;
          end
        end
        single_err = fixed;
        double_err = !fixed;
      end
    end else begin
      double_err = s != '0;
    end
    if (double_err) return visit_count_t'(1);
    if (d == '1) return d;
    return d + 1'b1;
  endfunction

  // CYCLE BEFORE
  logic first_r = 1'b1;
  logic alive_r;
  logic bnd_q;
  logic live_q;
  logic asked_r;
  logic asked_q;
  logic sweeping;
  logic sweeping_q;
  visit_count_t [N_BANK-1:0] counted_q;
  visit_count_t [N_BANK-1:0] missed_q;

  always @(posedge i_clk) first_r <= 1'b0;

  always_ff @(posedge i_clk) begin
    alive_r    <= i_rst_n;
    bnd_q      <= i_slot[0] && i_slot_period;
    live_q     <= live_r;
    asked_q    <= asked_r;
    sweeping_q <= sweeping;
    counted_q  <= counted;
    missed_q   <= missed;
  end

  // OWN RESET SWEEP
  // The reset sweep writes address a of every macro in R+1+a.
  logic       reset_sweep_r;
  word_addr_t reset_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_sweep_r <= 1'b1;
      reset_addr_r  <= '0;
    end else if (reset_sweep_r) begin
      if (reset_addr_r == word_addr_t'(HALF - 1)) reset_sweep_r <= 1'b0;
      reset_addr_r <= reset_addr_r + 1'b1;
    end
  end

  // OWN SWAP REQUEST
  // SWAP written in cycle c is judged at the first period boundary from c+1 on.

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) asked_r <= 1'b0;
    else if (i_swap) asked_r <= 1'b1;
    else if (i_slot[0] && i_slot_period) asked_r <= 1'b0;
  end

  // DECISION OF THE LATEST PERIOD BOUNDARY
  // The bank is the live one in B+1, after the swap decision of B. The index is the one the
  // policy reads in B+4. A reset makes bank 0 live, and a decision that runs across it counts
  // there.
  logic   bank_r;
  entry_t index_r;
  logic   done;
  logic   count_now;

  assign done      = i_slot[SLOT_DONE] && i_slot_period;
  assign count_now = done && i_visit_en && !reset_sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r  <= 1'b0;
      index_r <= '0;
    end else begin
      if (i_slot[SLOT_BANK] && i_slot_period) bank_r <= live_r;
      if (i_slot[SLOT_INDEX] && i_slot_period) index_r <= i_index[ENTRY_W-1:0];
    end
  end

  // COMPLETED VISITS, B+16 TO B+19
  logic        [N_STAGE-1:0] stage_r;
  logic        [N_STAGE-1:0] counted_r;
  logic        [N_STAGE-1:0] swept_r;  // missed because the reset sweep ran in B+15
  logic        [N_STAGE-1:0] stage_bank_r;
  entry_t      [N_STAGE-1:0] stage_index_r;
  visit_word_t               word_r;  // stored word, read in B+17

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[N_STAGE-2:0], done};
    end
    counted_r     <= {counted_r[N_STAGE-2:0], count_now};
    swept_r       <= {swept_r[N_STAGE-2:0], done && reset_sweep_r};
    stage_bank_r  <= {stage_bank_r[N_STAGE-2:0], bank_r};
    stage_index_r <= {stage_index_r[N_STAGE-2:0], index_r};
    if (stage_r[STAGE_CHECK]) begin
      word_r <= ram_rdata[stage_bank_r[STAGE_CHECK]][stage_index_r[STAGE_CHECK][ENTRY_W-1]];
    end
  end

  // The stage of a counted visit whose bank is b
  function automatic logic in_flight(logic b);
    for (int unsigned s = 0; s < N_STAGE; s++) begin
      if (stage_r[s] && counted_r[s] && stage_bank_r[s] == b) return 1'b1;
    end
    return 1'b0;
  endfunction

  // EXPECTED WRITE-BACK
  logic         write_due;
  logic         write_bank;
  entry_t       write_index;
  visit_count_t write_count;
  logic         word_single;
  logic         word_double;

  assign write_due   = stage_r[STAGE_WRITE] && counted_r[STAGE_WRITE];
  assign write_bank  = stage_bank_r[STAGE_WRITE];
  assign write_index = stage_index_r[STAGE_WRITE];

  always_comb begin
    write_count = next_count(word_r, word_single, word_double);
  end

  // PROPERTIES
  logic ok_one_requester;
  logic ok_reset_sweep;
  logic ok_sweep_not_live;
  logic ok_write_zero;
  logic ok_write_origin;
  logic ok_inc_read;
  logic ok_inc_write;
  logic ok_epoch;
  logic ok_swap_asked;
  logic hold_view;
  logic hold_add;
  logic hold_asked;
  logic hold_write;
  logic add_due;
  visit_count_t add_count;
  logic add_single;
  logic add_double;
  logic read_due;
  logic read_bank;
  entry_t read_index;
  logic epoch_due;
  logic epoch_bank;

  assign add_due    = stage_r[STAGE_WRITE-1] && counted_r[STAGE_WRITE-1];
  assign read_due   = stage_r[STAGE_READ] && counted_r[STAGE_READ];
  assign read_bank  = stage_bank_r[STAGE_READ];
  assign read_index = stage_index_r[STAGE_READ];
  assign epoch_due  = stage_r[STAGE_CHECK] && alive_r;
  assign epoch_bank = stage_bank_r[STAGE_CHECK];

  always_comb begin
    ok_one_requester = 1'b1;
    ok_reset_sweep = 1'b1;
    ok_sweep_not_live = 1'b1;
    ok_write_zero = 1'b1;
    ok_write_origin = 1'b1;
    ok_inc_read = 1'b1;
    ok_inc_write = 1'b1;
    sweeping = 1'b0;
    for (int unsigned b = 0; b < N_BANK; b++) begin
      for (int unsigned h = 0; h < N_HALF; h++) begin
        logic wb;
        logic sweep_write;
        wb = write_due && write_bank == b[0] && write_index[ENTRY_W-1] == h[0];
        sweep_write = ram_en[b][h] && ram_we[b][h] && !wb && !reset_sweep_r;
        if (ram_en[b][h] && ram_we[b][h] && !wb) sweeping = 1'b1;

        if ($countones(
                {hit_sweep[b][h], hit_read[b][h], hit_write[b][h], hit_fetch[b][h]}
            ) > 1) begin
          ok_one_requester = 1'b0;
        end

        if (reset_sweep_r && !(ram_en[b][h] && ram_we[b][h] && ram_addr[b][h] == reset_addr_r &&
                               ram_wdata[b][h] == '0)) begin
          ok_reset_sweep = 1'b0;
        end

        // Outside the reset sweep, only a clear sweep writes other than a write-back
        if (sweep_write && (b[0] == live_r || in_flight(b[0]))) ok_sweep_not_live = 1'b0;
        if (sweep_write && ram_wdata[b][h] != '0) ok_write_zero = 1'b0;
        if (ram_en[b][h] && ram_we[b][h] && !reset_sweep_r && !wb && !hit_sweep[b][h]) begin
          ok_write_origin = 1'b0;
        end

        if (read_due && read_bank == b[0] && read_index[ENTRY_W-1] == h[0] &&
            !(ram_en[b][h] && !ram_we[b][h] && hit_read[b][h] &&
              ram_addr[b][h] == read_index[WORD_W-1:0])) begin
          ok_inc_read = 1'b0;
        end

        if (wb && !(ram_en[b][h] && ram_we[b][h] && hit_write[b][h] &&
                    ram_addr[b][h] == write_index[WORD_W-1:0] &&
                    ram_wdata[b][h] == encode(
                write_count
            ))) begin
          ok_inc_write = 1'b0;
        end
      end
    end

    // Fields move in B+16, so B+17 shows one more counted or one more missed visit
    ok_epoch = 1'b1;
    if (epoch_due) begin
      if (counted_r[STAGE_CHECK]) begin
        ok_epoch = counted[epoch_bank] == (&counted_q[epoch_bank] ? counted_q[epoch_bank] :
                                           counted_q[epoch_bank] + 1'b1) &&
            missed[epoch_bank] == missed_q[epoch_bank];
      end else begin
        ok_epoch = missed[epoch_bank] == (&missed_q[epoch_bank] ? missed_q[epoch_bank] :
                                          missed_q[epoch_bank] + 1'b1) &&
            counted[epoch_bank] == counted_q[epoch_bank];
      end
    end

    // A swap is taken only at a period boundary with a SWAP pending and no sweep running
    ok_swap_asked = !alive_r || !i_rst_n || live_r == live_q || (bnd_q && asked_q && !sweeping_q);

    // Helpers: the count of a due write-back in B+18 and B+19 is already the one expected, so
    // the code of the written word is compared in a single step
    add_count = next_count(word_r, add_single, add_double);
    hold_add = !add_due || add_result == add_count;
    hold_write = !write_due || write_count_r == write_count;

    // Helper: the unit's pending SWAP is the checker's own
    hold_asked = swap_pend_r == asked_r;

    // Helper: the readout reads the held bank except in B+1 to B+3 of a taken swap
    hold_view = (phase_r >= 3'd1 && phase_r <= 3'd3) ? view_r == live_r : view_r != live_r;

    ok_one_requester = first_r || ok_one_requester;
    ok_reset_sweep = first_r || ok_reset_sweep;
    ok_sweep_not_live = first_r || ok_sweep_not_live;
    ok_write_zero = first_r || ok_write_zero;
    ok_write_origin = first_r || ok_write_origin;
    ok_inc_read = first_r || ok_inc_read;
    ok_inc_write = first_r || ok_inc_write;
    ok_epoch = first_r || ok_epoch;
    ok_swap_asked = first_r || ok_swap_asked;
    hold_view = first_r || hold_view;
    hold_add = first_r || hold_add;
    hold_asked = first_r || hold_asked;
    hold_write = first_r || hold_write;
  end

`ifdef FORMAL
  // FORMAL FORM
  always @(posedge i_clk) begin
    f_one_requester : assert (ok_one_requester);
    f_reset_sweep : assert (ok_reset_sweep);
    f_sweep_not_live : assert (ok_sweep_not_live);
    f_write_zero : assert (ok_write_zero);
    f_write_origin : assert (ok_write_origin);
    f_inc_read : assert (ok_inc_read);
    f_inc_write : assert (ok_inc_write);
    f_epoch : assert (ok_epoch);
    f_swap_asked : assert (ok_swap_asked);
    h_view : assert (hold_view);
    h_add : assert (hold_add);
    h_asked : assert (hold_asked);
    h_write : assert (hold_write);
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (!first_r && i_rst_n) begin
      c_write_back : cover (write_due);
      c_saturate : cover (write_due && !word_double && word_r[VISIT_COUNT_W-1:0] == '1);
      c_single : cover (write_due && word_single);
      c_double : cover (write_due && word_double);
      c_missed_in_sweep : cover (epoch_due && swept_r[STAGE_CHECK]);
      c_clear_sweep : cover (!reset_sweep_r && |hit_sweep);
      c_swap_in_flight : cover (live_r != live_q && (in_flight(1'b0) || in_flight(1'b1)));
      c_fetch : cover (|hit_fetch);
    end
  end
`else
  // SIMULATION FORM
  a_one_requester :
  assert property (@(posedge i_clk) ok_one_requester)
  else $error("visit check: two requesters on one macro");

  a_reset_sweep :
  assert property (@(posedge i_clk) ok_reset_sweep)
  else
    $error(
        "visit check: reset sweep did not write zero to address %0d of every macro", reset_addr_r
    );

  a_sweep_not_live :
  assert property (@(posedge i_clk) ok_sweep_not_live)
  else
    $error("visit check: sweep write to the live bank %0d or to a bank with an increment", live_r);

  a_write_zero :
  assert property (@(posedge i_clk) ok_write_zero)
  else $error("visit check: sweep write of a word other than zero");

  a_write_origin :
  assert property (@(posedge i_clk) ok_write_origin)
  else $error("visit check: macro write by neither a sweep nor a due write-back");

  a_inc_read :
  assert property (@(posedge i_clk) ok_inc_read)
  else $error("visit check: B+16 read of bank %0d entry %0d missing", read_bank, read_index);

  a_inc_write :
  assert property (@(posedge i_clk) ok_inc_write)
  else
    $error(
        "visit check: B+19 write-back of bank %0d entry %0d, expected count %0d",
        write_bank,
        write_index,
        write_count
    );

  a_epoch :
  assert property (@(posedge i_clk) ok_epoch)
  else $error("visit check: counted or missed field of bank %0d out of step", epoch_bank);

  a_swap_asked :
  assert property (@(posedge i_clk) ok_swap_asked)
  else $error("visit check: live bank changed without a pending SWAP at a boundary free of sweeps");

  h_view :
  assert property (@(posedge i_clk) hold_view)
  else
    $error(
        "visit check: readout bank %0d with live bank %0d in phase %0d", view_r, live_r, phase_r
    );

  h_asked :
  assert property (@(posedge i_clk) hold_asked)
  else $error("visit check: SWAP pending %0d, expected %0d", swap_pend_r, asked_r);

  h_add :
  assert property (@(posedge i_clk) hold_add)
  else $error("visit check: B+18 count %0d, expected %0d", add_result, add_count);

  h_write :
  assert property (@(posedge i_clk) hold_write)
  else $error("visit check: B+19 count %0d, expected %0d", write_count_r, write_count);

  // Cases reached, reported at the end of the run
  int unsigned seen_write_back;
  int unsigned seen_missed;
  int unsigned seen_single;
  int unsigned seen_double;
  int unsigned seen_saturate;
  int unsigned seen_swap;

  initial begin
    seen_write_back = 0;
    seen_missed     = 0;
    seen_single     = 0;
    seen_double     = 0;
    seen_saturate   = 0;
    seen_swap       = 0;
  end

  always @(posedge i_clk) begin
    if (!first_r && i_rst_n) begin
      if (write_due) seen_write_back++;
      if (epoch_due && !counted_r[STAGE_CHECK]) seen_missed++;
      if (write_due && word_single) seen_single++;
      if (write_due && word_double) seen_double++;
      if (write_due && !word_double && word_r[VISIT_COUNT_W-1:0] == '1) seen_saturate++;
      if (alive_r && live_r != live_q) seen_swap++;
    end
  end

  final begin
    $display("visit check at %0d entries: %0d write-backs, %0d single, %0d double, %0d saturating",
             ENTRIES, seen_write_back, seen_single, seen_double, seen_saturate);
    $display("visit check at %0d entries: %0d missed, %0d swaps", ENTRIES, seen_missed, seen_swap);
  end
`endif

endmodule
