// Per-state visit counters in two banks of SECDED-coded RAM, with sweeps, swaps and readout.
module alb_visit
  import alb_pkg::*;
#(
    parameter  int unsigned ENTRIES = VISIT_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // SCHEDULE
    input  logic          [ SLOT_CMD:0] i_slot,
    input  logic                        i_slot_period,
    input  logic          [GTIME_W-1:0] i_gtime,
    input  visit_cfg_t                  i_cfg,
    // POLICY
    input  policy_idx_t                 i_index,
    input  patch_status_t               i_patch_status,
    input  logic          [  CRC_W-1:0] i_patch_crc_calc,
    // REGISTER FILE
    input  visit_req_t                  i_req,
    output visit_rsp_t                  o_rsp,
    // EVENTS AND STATUS
    output evt_t                        o_evt,
    output logic                        o_sts_ecc
);

  localparam int unsigned N_BANK = 2;
  localparam int unsigned N_HALF = 2;
  localparam int unsigned HALF = ENTRIES / N_HALF;  // words per macro
  localparam int unsigned WORD_W = ENTRY_W - 1;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned SLOT_INDEX = 4;  // the policy reads the index in B+4
  localparam int unsigned SLOT_LOAD = SLOT_CMD - 1;  // the command register loads in B+15

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [WORD_W-1:0] word_addr_t;
  typedef logic [VISIT_SMALL_W-1:0] small_t;
  typedef logic [VISIT_TABLE_W-1:0] table_t;
  typedef logic [PHASE_W-1:0] phase_t;

  typedef struct packed {
    visit_count_t       counted;
    visit_count_t       missed;
    logic [GTIME_W-1:0] first;
    logic [GTIME_W-1:0] last;
    table_t             start_table;
    logic [CRC_W-1:0]   start_crc;
    small_t             changes;
    small_t             saturating;
    small_t             single_err;
    small_t             double_err;
  } epoch_t;

  // Phases after a taken swap at B: 1 to 3 are B+1 to B+3, 4 is B+4
  localparam phase_t PHASE_IDLE = phase_t'(0);
  localparam phase_t PHASE_HANDOVER = phase_t'(VISIT_HANDOVER - 1);
  localparam phase_t PHASE_RESTART = phase_t'(VISIT_HANDOVER);

  function automatic visit_count_t count_inc(visit_count_t value);
    return (&value) ? value : value + 1'b1;
  endfunction

  function automatic small_t small_add(small_t value, logic [1:0] step);
    logic [VISIT_SMALL_W:0] sum;
    sum = {1'b0, value} + (VISIT_SMALL_W + 1)'(step);
    return sum[VISIT_SMALL_W] ? '1 : sum[VISIT_SMALL_W-1:0];
  endfunction

  // SCHEDULE STROBES
  logic bnd;
  logic index_take;
  logic visit_done;
  logic count_now;

  // BANKS AND SWAP
  logic live_r;
  logic view_r;  // bank of the readout and the epoch registers
  logic swap_pend_r;
  logic swap_judge;
  logic swap_take;
  logic swap_refuse;
  phase_t phase_r;
  logic in_window;  // B+1 to B+3 of a taken swap
  small_t refused_r;
  logic epoch_ready_r;

  // SWEEPS
  logic sweep_r;
  logic sweep_all_r;  // reset sweep, all four macros
  logic sweep_bank_r;
  word_addr_t sweep_addr_r;
  logic sweep_last;
  logic held_clear_r;
  logic clear_defer_r;
  logic clear_req;
  logic clear_start;
  logic reset_sweep;

  // INCREMENT PIPELINE
  logic bnd_bank_r;
  logic [GTIME_W-1:0] bnd_time_r;
  entry_t index_r;
  logic read_valid_r;  // B+16
  logic miss_r;  // B+16
  logic check_valid_r;  // B+17
  logic check_bank_r;
  entry_t check_index_r;
  visit_word_t check_word;
  visit_check_result_t check_result;
  logic add_valid_r;  // B+18
  logic add_bank_r;
  entry_t add_index_r;
  visit_count_t add_data_r;
  logic add_single_r;
  logic add_double_r;
  logic add_sat;
  visit_count_t add_result;
  logic write_valid_r;  // B+19
  logic write_bank_r;
  entry_t write_index_r;
  visit_count_t write_count_r;
  evt_t evt_r;

  // READOUT
  entry_t addr_r;
  entry_t addr_next;
  logic addr_fetch_r;
  logic refetch_r;
  logic read_done;
  logic fetch_req;
  entry_t fetch_addr;
  logic fetch_drop;
  logic flight_r;
  logic flight_bank_r;
  logic flight_half_r;
  visit_check_result_t fetch_result;
  logic entry_valid_r;
  visit_count_t entry_data_r;
  logic entry_single_r;
  logic entry_double_r;

  // TABLE TRACKING
  table_t table_now;
  table_t table_prev_r;
  logic first_r;  // first cycle out of reset
  logic table_change;
  logic [CRC_W-1:0] crc_active_r;
  logic [CRC_W-1:0] crc_now;
  logic [CRC_W-1:0] table_crc;

  // EPOCHS
  epoch_t [N_BANK-1:0] epoch_r;
  epoch_t view_epoch;

  // MACROS
  logic [N_BANK-1:0][N_HALF-1:0] ram_en;
  logic [N_BANK-1:0][N_HALF-1:0] ram_we;
  word_addr_t [N_BANK-1:0][N_HALF-1:0] ram_addr;
  visit_word_t [N_BANK-1:0][N_HALF-1:0] ram_wdata;
  visit_word_t [N_BANK-1:0][N_HALF-1:0] ram_rdata;
  logic [N_BANK-1:0][N_HALF-1:0] hit_sweep;
  logic [N_BANK-1:0][N_HALF-1:0] hit_read;
  logic [N_BANK-1:0][N_HALF-1:0] hit_write;
  logic [N_BANK-1:0][N_HALF-1:0] hit_fetch;
  visit_word_t write_word;

  // The index keeps its twelve bits at full size; a reduced size uses the low ones.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused      = ^{i_slot, i_patch_status, i_index, i_req.addr_data, i_req.addr_mask};
  /* verilator lint_on UNUSEDSIGNAL */

  // SCHEDULE STROBES
  assign bnd         = i_slot[0] && i_slot_period;
  assign index_take  = i_slot[SLOT_INDEX] && i_slot_period;
  assign visit_done  = i_slot[SLOT_LOAD] && i_slot_period;
  assign reset_sweep = sweep_r && sweep_all_r;
  assign count_now   = visit_done && i_cfg.en && !reset_sweep;

  // SWAP
  assign swap_judge  = bnd && swap_pend_r;
  assign swap_take   = swap_judge && held_clear_r && !sweep_r;
  assign swap_refuse = swap_judge && !swap_take;
  assign in_window   = (phase_r != PHASE_IDLE) && (phase_r < PHASE_RESTART);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r        <= 1'b0;
      view_r        <= 1'b1;
      swap_pend_r   <= 1'b0;
      phase_r       <= PHASE_IDLE;
      refused_r     <= '0;
      epoch_ready_r <= 1'b0;
    end else begin
      // A SWAP written in the judging cycle asks for the next boundary
      if (i_req.swap) swap_pend_r <= 1'b1;
      else if (swap_judge) swap_pend_r <= 1'b0;

      if (swap_take) live_r <= !live_r;
      if (swap_refuse) refused_r <= small_add(refused_r, 2'd1);

      if (swap_take) phase_r <= phase_t'(1);
      else if (phase_r == PHASE_RESTART) phase_r <= PHASE_IDLE;
      else if (phase_r != PHASE_IDLE) phase_r <= phase_r + 1'b1;

      // The old live bank passes to the readout once its last increment has written back
      if (phase_r == PHASE_HANDOVER) view_r <= !live_r;

      if (clear_start) epoch_ready_r <= 1'b0;
      else if (phase_r == PHASE_HANDOVER) epoch_ready_r <= 1'b1;
    end
  end

  // SWEEPS
  // A CLEAR that meets a taken swap waits for the handover, so it sweeps the bank that has
  // just been handed to the readout and never the bank that has just gone live.
  assign clear_req = i_req.clear && !sweep_r && !clear_defer_r;
  assign clear_start = (clear_req && !swap_take && !in_window) ||
      (clear_req && phase_r == PHASE_HANDOVER) || (clear_defer_r && phase_r == PHASE_HANDOVER);
  assign sweep_last = sweep_r && (sweep_addr_r == word_addr_t'(HALF - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r       <= 1'b1;
      sweep_all_r   <= 1'b1;
      sweep_bank_r  <= 1'b0;
      sweep_addr_r  <= '0;
      held_clear_r  <= 1'b0;
      clear_defer_r <= 1'b0;
    end else begin
      if (clear_start) begin
        sweep_r       <= 1'b1;
        sweep_all_r   <= 1'b0;
        sweep_bank_r  <= !live_r;
        sweep_addr_r  <= '0;
        held_clear_r  <= 1'b0;
        clear_defer_r <= 1'b0;
      end else begin
        if (sweep_last) begin
          sweep_r      <= 1'b0;
          held_clear_r <= 1'b1;
        end else if (sweep_r) begin
          sweep_addr_r <= sweep_addr_r + 1'b1;
        end
        if (swap_take) held_clear_r <= 1'b0;
        if (clear_req && (swap_take || in_window)) clear_defer_r <= 1'b1;
      end
    end
  end

  // BOUNDARY LATCHES
  // The bank is taken with the swap decision of B, so a visit stays in the epoch of its own
  // boundary even when a restarting sync takes a swap while its increment runs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bnd_bank_r <= 1'b0;
      bnd_time_r <= '0;
      index_r    <= '0;
    end else begin
      if (bnd) begin
        bnd_bank_r <= swap_take ? !live_r : live_r;
        bnd_time_r <= i_gtime;
      end
      if (index_take) index_r <= i_index[ENTRY_W-1:0];
    end
  end

  // INCREMENT PIPELINE
  // B+16 reads, B+17 checks, B+18 adds, B+19 writes back. Boundaries are at least 16 cycles
  // apart, so the next read never meets this write and no bypass is needed.
  assign check_word   = ram_rdata[check_bank_r][check_index_r[ENTRY_W-1]];
  assign check_result = visit_decode(check_word);
  assign add_sat      = !add_double_r && (&add_data_r);
  assign add_result   = add_double_r ? visit_count_t'(1) : count_inc(add_data_r);
  assign write_word   = visit_encode(write_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r  <= 1'b0;
      miss_r        <= 1'b0;
      check_valid_r <= 1'b0;
      add_valid_r   <= 1'b0;
      write_valid_r <= 1'b0;
      evt_r         <= '0;
    end else begin
      read_valid_r  <= count_now;
      miss_r        <= visit_done && !count_now;
      check_valid_r <= read_valid_r;
      add_valid_r   <= check_valid_r;
      write_valid_r <= add_valid_r;
      evt_r.valid   <= check_valid_r && check_result.double_err;
      evt_r.code    <= EVT_VISIT_ECC;
      evt_r.data    <= EVT_DATA_W'({check_bank_r, VISIT_ADDR_W'(check_index_r)});
    end
  end

  always_ff @(posedge i_clk) begin
    check_bank_r  <= bnd_bank_r;
    check_index_r <= index_r;
    add_bank_r    <= check_bank_r;
    add_index_r   <= check_index_r;
    add_data_r    <= check_result.data;
    add_single_r  <= check_result.single_err;
    add_double_r  <= check_result.double_err;
    write_bank_r  <= add_bank_r;
    write_index_r <= add_index_r;
    write_count_r <= add_result;
  end

  assign o_evt = evt_r;
  assign o_sts_ecc = evt_r.valid;

  // READOUT
  // An entry is fetched ahead of the read. Every event that could make it stale drops it,
  // and a fetch follows at the sweep's end, in B+4 of a swap or after an address write.
  assign read_done = i_req.data_rd && entry_valid_r && !sweep_r;
  assign fetch_req  = read_done ||
      (!sweep_r && !in_window && (addr_fetch_r || refetch_r || phase_r == PHASE_RESTART));
  assign fetch_addr = read_done ? addr_r + 1'b1 : addr_r;
  assign fetch_drop = swap_take || i_req.addr_we || clear_start;
  assign fetch_result = visit_decode(ram_rdata[flight_bank_r][flight_half_r]);

  always_comb begin
    addr_next = addr_r;
    if (i_req.addr_we) begin
      addr_next = (addr_r & ~i_req.addr_mask[ENTRY_W-1:0]) |
          (i_req.addr_data[ENTRY_W-1:0] & i_req.addr_mask[ENTRY_W-1:0]);
    end else if (read_done) begin
      addr_next = addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r        <= '0;
      addr_fetch_r  <= 1'b0;
      refetch_r     <= 1'b0;
      flight_r      <= 1'b0;
      flight_bank_r <= 1'b0;
      flight_half_r <= 1'b0;
      entry_valid_r <= 1'b0;
    end else begin
      addr_r        <= addr_next;
      addr_fetch_r  <= i_req.addr_we;
      refetch_r     <= sweep_last && !clear_start;
      flight_r      <= fetch_req && !fetch_drop;
      flight_bank_r <= view_r;
      flight_half_r <= fetch_addr[ENTRY_W-1];

      if (fetch_drop || sweep_r || in_window) entry_valid_r <= 1'b0;
      else if (flight_r) entry_valid_r <= 1'b1;
      else if (read_done) entry_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_data_r   <= '0;
      entry_single_r <= 1'b0;
      entry_double_r <= 1'b0;
    end else if (flight_r) begin
      entry_data_r   <= fetch_result.data;
      entry_single_r <= fetch_result.single_err;
      entry_double_r <= fetch_result.double_err;
    end
  end

  // TABLE TRACKING
  assign table_now = i_patch_status[VISIT_TABLE_LSB+:VISIT_TABLE_W];
  assign table_change = !first_r && (table_now != table_prev_r);
  assign crc_now      = (table_now[1:0] != table_prev_r[1:0] && table_now[0]) ? i_patch_crc_calc
                                                                               : crc_active_r;
  assign table_crc = table_now[0] ? crc_now : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r      <= 1'b1;
      table_prev_r <= '0;
      crc_active_r <= '0;
    end else begin
      first_r      <= 1'b0;
      table_prev_r <= table_now;
      crc_active_r <= crc_now;
    end
  end

  // EPOCH FIELDS
  for (genvar b = 0; b < N_BANK; b++) begin : g_epoch
    localparam logic BANK = (b == 1);

    logic zero;
    logic restart;
    logic visit_here;
    logic add_here;
    logic read_here;
    logic change_here;

    assign zero        = clear_start && (live_r != BANK);
    assign restart     = (phase_r == PHASE_RESTART && live_r == BANK) || (first_r && b == 0);
    assign visit_here  = (read_valid_r || miss_r) && bnd_bank_r == BANK;
    assign add_here    = add_valid_r && add_bank_r == BANK;
    assign read_here   = read_done && view_r == BANK;
    assign change_here = table_change && phase_r == PHASE_IDLE && live_r == BANK;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        epoch_r[b] <= '0;
      end else if (zero) begin
        epoch_r[b] <= '0;
      end else if (restart) begin
        epoch_r[b]             <= '0;
        epoch_r[b].start_table <= table_now;
        epoch_r[b].start_crc   <= table_crc;
      end else begin
        if (visit_here && read_valid_r) begin
          epoch_r[b].counted <= count_inc(epoch_r[b].counted);
          epoch_r[b].last    <= bnd_time_r;
          if (epoch_r[b].counted == '0) epoch_r[b].first <= bnd_time_r;
        end
        if (visit_here && miss_r) epoch_r[b].missed <= count_inc(epoch_r[b].missed);
        if (add_here) epoch_r[b].saturating <= small_add(epoch_r[b].saturating, {1'b0, add_sat});
        if (add_here || read_here) begin
          epoch_r[b].single_err <= small_add(
              epoch_r[b].single_err, 2'(add_here && add_single_r) + 2'(read_here && entry_single_r)
          );
          epoch_r[b].double_err <= small_add(
              epoch_r[b].double_err, 2'(add_here && add_double_r) + 2'(read_here && entry_double_r)
          );
        end
        if (change_here) epoch_r[b].changes <= small_add(epoch_r[b].changes, 2'd1);
      end
    end
  end

  // REGISTER IMAGE
  assign view_epoch = epoch_r[view_r];

  always_comb begin
    o_rsp       = '0;
    o_rsp.ready = sweep_r || entry_valid_r;
    o_rsp.error = sweep_r || (entry_valid_r && entry_double_r);
    case (i_req.sel)
      VREG_STATUS: begin
        o_rsp.rdata[0]     = sweep_r;
        o_rsp.rdata[1]     = held_clear_r;
        o_rsp.rdata[2]     = epoch_ready_r;
        o_rsp.rdata[3]     = swap_pend_r;
        o_rsp.rdata[4]     = live_r;
        o_rsp.rdata[31:16] = refused_r;
      end
      VREG_ADDR:     o_rsp.rdata[ENTRY_W-1:0] = addr_r;
      VREG_DATA:     o_rsp.rdata = sweep_r ? '0 : entry_data_r;
      VREG_COUNTED:  o_rsp.rdata = view_epoch.counted;
      VREG_MISSED:   o_rsp.rdata = view_epoch.missed;
      VREG_FIRST_LO: o_rsp.rdata = view_epoch.first[31:0];
      VREG_FIRST_HI: o_rsp.rdata = view_epoch.first[63:32];
      VREG_LAST_LO:  o_rsp.rdata = view_epoch.last[31:0];
      VREG_LAST_HI:  o_rsp.rdata = view_epoch.last[63:32];
      VREG_TABLE: begin
        o_rsp.rdata[VISIT_TABLE_W-1:0] = view_epoch.start_table;
        o_rsp.rdata[31:16]             = view_epoch.changes;
      end
      VREG_CRC:      o_rsp.rdata = view_epoch.start_crc;
      VREG_ERRS:     o_rsp.rdata = {view_epoch.double_err, view_epoch.single_err};
      VREG_SAT:      o_rsp.rdata[VISIT_SMALL_W-1:0] = view_epoch.saturating;
      default:       o_rsp.rdata = '0;
    endcase
  end

  // MACROS
  // One request multiplexer per macro, the sweep first. The increment owns the bank latched
  // at its boundary, the fetch the readout bank, and no fetch starts while a sweep runs.
  for (genvar b = 0; b < N_BANK; b++) begin : g_bank
    for (genvar h = 0; h < N_HALF; h++) begin : g_half
      localparam logic BANK = (b == 1);
      localparam logic HALF_BIT = (h == 1);

      assign hit_sweep[b][h] = sweep_r && (sweep_all_r || sweep_bank_r == BANK);
      assign hit_read[b][h] = read_valid_r && bnd_bank_r == BANK && index_r[ENTRY_W-1] == HALF_BIT;
      assign hit_write[b][h] = write_valid_r && write_bank_r == BANK &&
          write_index_r[ENTRY_W-1] == HALF_BIT;
      assign hit_fetch[b][h] = fetch_req && view_r == BANK && fetch_addr[ENTRY_W-1] == HALF_BIT;

      always_comb begin
        ram_en[b][h]    = 1'b1;
        ram_we[b][h]    = 1'b0;
        ram_addr[b][h]  = fetch_addr[WORD_W-1:0];
        ram_wdata[b][h] = '0;
        if (hit_sweep[b][h]) begin
          ram_we[b][h]   = 1'b1;
          ram_addr[b][h] = sweep_addr_r;
        end else if (hit_write[b][h]) begin
          ram_we[b][h]    = 1'b1;
          ram_addr[b][h]  = write_index_r[WORD_W-1:0];
          ram_wdata[b][h] = write_word;
        end else if (hit_read[b][h]) begin
          ram_addr[b][h] = index_r[WORD_W-1:0];
        end else if (!hit_fetch[b][h]) begin
          ram_en[b][h] = 1'b0;
        end
      end

      alb_ram_sp #(
          .DEPTH(HALF),
          .WIDTH(VISIT_WORD_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[b][h]),
          .i_we   (ram_we[b][h]),
          .i_addr (ram_addr[b][h]),
          .i_wdata(ram_wdata[b][h]),
          .o_rdata(ram_rdata[b][h])
      );
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [N_BANK-1:0][N_HALF-1:0] requesters_ok;

  always_comb begin
    for (int unsigned b = 0; b < N_BANK; b++) begin
      for (int unsigned h = 0; h < N_HALF; h++) begin
        requesters_ok[b][h] =
            $onehot0({hit_sweep[b][h], hit_read[b][h], hit_write[b][h], hit_fetch[b][h]});
      end
    end
  end

  a_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &requesters_ok)
  else $error("visit: two requesters on one macro");

  a_sweep_not_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_r && !sweep_all_r |-> sweep_bank_r != live_r)
  else $error("visit: clear sweep on the live bank");

  a_sweep_not_incremented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_r && !sweep_all_r |-> !(read_valid_r && bnd_bank_r == sweep_bank_r)
                                  && !(write_valid_r && write_bank_r == sweep_bank_r))
  else $error("visit: increment in the bank being swept");

  a_one_increment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {read_valid_r, check_valid_r, add_valid_r, write_valid_r}
  ))
  else $error("visit: two increments in flight");

  a_visit_pipeline_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      visit_done |-> !read_valid_r && !check_valid_r && !add_valid_r && !write_valid_r)
  else $error("visit: decision completes while an increment is in flight");

  a_written_back_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r |-> ##3 write_valid_r && write_index_r == $past(
      index_r, 3
  ) && write_bank_r == $past(
      bnd_bank_r, 3
  ))
  else $error("visit: counted visit not written back to its entry");

  a_write_from_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_valid_r |-> $past(read_valid_r, 3))
  else $error("visit: write-back without a read");

  a_swap_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_take |-> phase_r == PHASE_IDLE)
  else $error("visit: swap taken during a handover");

  a_readout_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sweep_r && !in_window && phase_r != PHASE_RESTART
      |-> entry_valid_r || flight_r || addr_fetch_r || refetch_r)
  else $error("visit: readout holds no entry and fetches none");

  a_fetch_held_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_req |-> !sweep_r)
  else $error("visit: fetch during a sweep");
`endif

endmodule
