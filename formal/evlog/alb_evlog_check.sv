// Event log accounting and one tracked event from its queue to its pop, attached to
// alb_regs_evlog.
module alb_evlog_check
  import alb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [TS_W-1:0] i_ts,  // timestamp bits of global time
    input logic [EPOCH_W-1:0] i_epoch,  // global time above the timestamp bits
    input evt_t [N_EVT_SRC-1:0] i_evt,
    input logic i_pick,  // follow this cycle's event
    input logic [EVT_SRC_W-1:0] i_pick_src,
    input evt_rec_t [N_EVT_SRC-1:0][EVT_PEND_DEPTH-1:0] pend_r,
    input logic [N_EVT_SRC-1:0][1:0] pend_cnt_r,
    input logic [N_EVT_SRC-1:0] drop,
    input logic epoch_pend_r,
    input logic [EPOCH_W-1:0] epoch_val_r,
    input logic [EVT_DATA_W-1:0] ovf_cnt_r,
    input logic o_sts_ovf,
    input logic do_write,
    input logic take_pend,
    input logic [EVT_SRC_W-1:0] take_src,
    input evt_rec_t wrec,
    input logic pop,
    input logic [EVT_PTR_W:0] o_count,
    input logic [EVT_DATA_W-1:0] o_drops,
    input evt_rec_t o_head,
    input logic head_valid_r,
    input logic [EVT_PTR_W-1:0] rd_ptr_r,
    input logic [EVT_PTR_W-1:0] wr_ptr_r,
    input logic i_word_valid,  // i_track_word is read
    input evt_rec_t i_track_word,  // RAM at o_track_addr
    output logic [EVT_PTR_W-1:0] o_track_addr
);

  localparam int unsigned SEQ_W = 3;
  localparam int unsigned FIFO_COUNT_W = EVT_PTR_W + 1;
  localparam logic [EVT_PTR_W:0] FIFO_FULL = FIFO_COUNT_W'(EVT_DEPTH);

  typedef logic [SEQ_W-1:0] seq_t;

  // PER-SOURCE ACCOUNTING
  // Accepted events and queue writes are counted modulo 8 for every source. Their difference
  // must always be the queue fill.
  logic [N_EVT_SRC-1:0] accepted;
  logic [N_EVT_SRC-1:0] written;
  seq_t [N_EVT_SRC-1:0] acc_cnt_r;
  seq_t [N_EVT_SRC-1:0] wr_cnt_r;

  always_comb begin
    for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
      accepted[s] = i_evt[s].valid && !drop[s];
      written[s]  = do_write && take_pend && (take_src == EVT_SRC_W'(s));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_cnt_r <= '0;
      wr_cnt_r  <= '0;
    end else begin
      for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
        acc_cnt_r[s] <= acc_cnt_r[s] + seq_t'(accepted[s]);
        wr_cnt_r[s]  <= wr_cnt_r[s] + seq_t'(written[s]);
      end
    end
  end

  // DROP COUNT
  logic [EVT_DATA_W-1:0] drops_ref_r;
  logic [  EVT_DATA_W:0] drops_sum;

  always_comb begin
    drops_sum = {1'b0, drops_ref_r};
    for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
      drops_sum = drops_sum + (EVT_DATA_W + 1)'(drop[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drops_ref_r <= '0;
    else drops_ref_r <= drops_sum[EVT_DATA_W] ? '1 : drops_sum[EVT_DATA_W-1:0];
  end

  // TRACKED EVENT IN ITS QUEUE
  // The sequence number of the event within its source picks the queue write that must carry
  // it, so order within the source and a single write are checked together.
  logic                     track_r;
  logic                     fifo_track_r;
  logic     [EVT_SRC_W-1:0] track_src_r;
  seq_t                     track_seq_r;
  evt_rec_t                 track_rec_r;
  logic                     track_start;
  logic                     track_write;
  seq_t                     track_ahead;  // queue writes still due before the tracked one

  assign track_start = !track_r && !fifo_track_r && i_pick && (int'(i_pick_src) < N_EVT_SRC) &&
      accepted[i_pick_src];
  assign track_ahead = track_seq_r - wr_cnt_r[track_src_r];
  assign track_write = track_r && written[track_src_r] && (track_ahead == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r     <= 1'b0;
      track_src_r <= '0;
      track_seq_r <= '0;
      track_rec_r <= '0;
    end else if (track_start) begin
      track_r <= 1'b1;
      track_src_r <= i_pick_src;
      track_seq_r <= acc_cnt_r[i_pick_src];
      track_rec_r <= '{ts: i_ts, code: i_evt[i_pick_src].code, data: i_evt[i_pick_src].data};
    end else if (track_write) begin
      track_r <= 1'b0;
    end
  end

  // TRACKED RECORD IN THE FIFO
  // After its write the record has a known number of records ahead of it. Each pop takes one,
  // and the pop that finds none ahead must return the record.
  logic     [EVT_PTR_W:0] fifo_ahead_r;
  evt_rec_t               fifo_rec_r;
  logic                   fifo_pop;

  assign fifo_pop = fifo_track_r && pop && (fifo_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_track_r <= 1'b0;
      fifo_ahead_r <= '0;
      fifo_rec_r   <= '0;
    end else if (track_write) begin
      fifo_track_r <= 1'b1;
      fifo_ahead_r <= o_count - FIFO_COUNT_W'(pop);
      fifo_rec_r   <= track_rec_r;
    end else if (fifo_pop) begin
      fifo_track_r <= 1'b0;
    end else if (fifo_track_r && pop) begin
      fifo_ahead_r <= fifo_ahead_r - 1'b1;
    end
  end

  assign o_track_addr = rd_ptr_r + fifo_ahead_r[EVT_PTR_W-1:0];

  // WRITER REFERENCE
  // A record is written exactly when one is due, the FIFO has room and the RAM port is not taken
  // by the head fetch in the cycle after a pop that found two or more records. EPOCH goes first,
  // then OVERFLOW unless a queue is full, then the first non-empty queue.
  logic                  fetch_r;
  logic                  epoch_seen_r;
  logic [   EPOCH_W-1:0] epoch_prev_r;
  logic                  epoch_due_r;
  logic [   EPOCH_W-1:0] epoch_ref_r;
  logic [EVT_DATA_W-1:0] ovf_ref_r;
  logic [  EVT_DATA_W:0] ovf_sum;
  logic                  epoch_change;
  logic                  any_full;
  logic                  any_pend;
  logic [ EVT_SRC_W-1:0] first_src;
  logic                  ovf_due;
  logic                  room;
  logic                  write_due;
  logic                  epoch_written;
  logic                  ovf_written;

  always_comb begin
    any_full  = 1'b0;
    any_pend  = 1'b0;
    first_src = '0;
    for (int s = int'(N_EVT_SRC) - 1; s >= 0; s--) begin
      if (pend_cnt_r[s] == 2'(EVT_PEND_DEPTH)) any_full = 1'b1;
      if (pend_cnt_r[s] != '0) begin
        any_pend  = 1'b1;
        first_src = EVT_SRC_W'(unsigned'(s));
      end
    end
  end

  assign epoch_change = !epoch_seen_r || (i_epoch != epoch_prev_r);
  assign ovf_due = (ovf_ref_r != '0) && !any_full;
  assign room = (o_count != FIFO_FULL) || pop;
  assign write_due = (epoch_due_r || ovf_due || any_pend) && room && !fetch_r;
  assign epoch_written = do_write && epoch_due_r;
  assign ovf_written = do_write && !epoch_due_r && ovf_due;

  always_comb begin
    ovf_sum = ovf_written ? '0 : {1'b0, ovf_ref_r};
    for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
      ovf_sum = ovf_sum + (EVT_DATA_W + 1)'(drop[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r      <= 1'b0;
      epoch_seen_r <= 1'b0;
      epoch_prev_r <= '0;
      epoch_due_r  <= 1'b0;
      epoch_ref_r  <= '0;
      ovf_ref_r    <= '0;
    end else begin
      fetch_r      <= pop && (o_count >= FIFO_COUNT_W'(2));
      epoch_seen_r <= 1'b1;
      epoch_prev_r <= i_epoch;
      if (epoch_change) begin
        epoch_due_r <= 1'b1;
        epoch_ref_r <= i_epoch;
      end else if (epoch_written) begin
        epoch_due_r <= 1'b0;
      end
      ovf_ref_r <= ovf_sum[EVT_DATA_W] ? '1 : ovf_sum[EVT_DATA_W-1:0];
    end
  end

  // PROPERTIES
  // The ones before ok_queue_conserve place the tracked event in a queue slot, a RAM word or
  // the head register, and let induction close.
  logic [N_EVT_SRC-1:0] queue_fill_ok;
  logic [N_EVT_SRC-1:0] drop_full_ok;
  logic                 pend_in_range;

  always_comb begin
    pend_in_range = 1'b1;
    for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
      queue_fill_ok[s] = acc_cnt_r[s] - wr_cnt_r[s] == seq_t'(pend_cnt_r[s]);
      drop_full_ok[s]  = !drop[s] || (i_evt[s].valid && pend_cnt_r[s] == 2'(EVT_PEND_DEPTH));
      if (pend_cnt_r[s] > 2'(EVT_PEND_DEPTH)) pend_in_range = 1'b0;
    end
  end

  logic ok_pointers;
  logic ok_head_count;
  logic ok_pend_range;
  logic ok_track_in_queue;
  logic ok_fifo_ahead;
  logic ok_fifo_ram;
  logic ok_fifo_head;
  logic ok_queue_conserve;
  logic ok_drops_counted;
  logic ok_drop_only_full;
  logic ok_count_range;
  logic ok_no_write_full;
  logic ok_no_pop_empty;
  logic ok_pop_head_valid;
  logic ok_track_content;
  logic ok_pop_content;
  logic ok_writer_state;
  logic ok_write_rule;
  logic ok_write_pick;
  logic ok_sts_ovf;

  always_comb begin
    ok_pointers = o_count[EVT_PTR_W-1:0] == wr_ptr_r - rd_ptr_r;
    ok_head_count = !head_valid_r || o_count != '0;
    ok_pend_range = pend_in_range;
    ok_track_in_queue = !track_r || ((int'(track_src_r) < N_EVT_SRC) &&
                                     (2'(track_ahead) < pend_cnt_r[track_src_r]) &&
                                     (track_ahead < seq_t'(EVT_PEND_DEPTH)) &&
                                     (pend_r[track_src_r][track_ahead[0]] == track_rec_r));
    ok_fifo_ahead = !fifo_track_r || fifo_ahead_r < o_count;
    ok_fifo_ram = !fifo_track_r || !i_word_valid || i_track_word == fifo_rec_r;
    ok_fifo_head = !fifo_track_r || fifo_ahead_r != '0 || !head_valid_r || o_head == fifo_rec_r;

    ok_queue_conserve = &queue_fill_ok;
    ok_drops_counted = o_drops == drops_ref_r;
    ok_drop_only_full = &drop_full_ok;
    ok_count_range = o_count <= FIFO_FULL;
    ok_no_write_full = !do_write || o_count != FIFO_FULL || pop;
    ok_no_pop_empty = !pop || o_count != '0;
    ok_pop_head_valid = !pop || head_valid_r;
    ok_track_content = !track_write || wrec == track_rec_r;
    ok_pop_content = !fifo_pop || o_head == fifo_rec_r;

    ok_writer_state = (fetch_r == (!head_valid_r && o_count != '0)) &&
        (epoch_due_r == epoch_pend_r) && (!epoch_due_r || epoch_ref_r == epoch_val_r) &&
        (epoch_seen_r || !epoch_due_r) && (ovf_ref_r == ovf_cnt_r);
    ok_write_rule = do_write == write_due;
    if (epoch_written) begin
      ok_write_pick = wrec == evt_rec_t'{ts: TS_W'(epoch_ref_r), code: EVT_EPOCH, data: '0};
    end else if (ovf_written) begin
      ok_write_pick = wrec == evt_rec_t'{ts: i_ts, code: EVT_OVERFLOW, data: ovf_ref_r};
    end else begin
      ok_write_pick = !do_write || (take_pend && take_src == first_src);
    end
    ok_sts_ovf = o_sts_ovf == |drop;
  end

`ifdef FORMAL
  // FORMAL FORM
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      h_pointers : assert (ok_pointers);
      h_head_count : assert (ok_head_count);
      h_pend_range : assert (ok_pend_range);
      h_track_in_queue : assert (ok_track_in_queue);
      h_fifo_ahead : assert (ok_fifo_ahead);
      h_fifo_ram : assert (ok_fifo_ram);
      h_fifo_head : assert (ok_fifo_head);
      f_queue_conserve : assert (ok_queue_conserve);
      f_drops_counted : assert (ok_drops_counted);
      f_drop_only_full : assert (ok_drop_only_full);
      f_count_range : assert (ok_count_range);
      f_no_write_full : assert (ok_no_write_full);
      f_no_pop_empty : assert (ok_no_pop_empty);
      f_pop_head_valid : assert (ok_pop_head_valid);
      f_track_content : assert (ok_track_content);
      f_pop_content : assert (ok_pop_content);
      h_writer_state : assert (ok_writer_state);
      f_write_rule : assert (ok_write_rule);
      f_write_pick : assert (ok_write_pick);
      f_sts_ovf : assert (ok_sts_ovf);
    end
  end

  // REACHABILITY
  logic alive_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alive_r <= 1'b0;
    else alive_r <= 1'b1;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && alive_r) begin
      c_drop : cover (|drop);
      c_pop_tracked : cover (fifo_pop);
      c_fetch_hold : cover (fetch_r && (epoch_due_r || ovf_due || any_pend) && room);
      c_ovf_written : cover (ovf_written);
    end
  end

  // An event meets a full queue only when neither of its two entries is written out in the same
  // cycle.
`ifdef EVLOG_DROP_RULE
  logic [N_EVT_SRC-1:0] drop_rule_ok;

  always_comb begin
    for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
      drop_rule_ok[s] = drop[s] == (i_evt[s].valid && pend_cnt_r[s] == 2'(EVT_PEND_DEPTH) &&
          !written[s]);
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      f_drop_rule : assert (&drop_rule_ok);
    end
  end
`endif
`else
  // SIMULATION FORM
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pointers && ok_head_count)
  else $error("evlog check: FIFO count differs from the pointers or the head");

  a_pend_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pend_range)
  else $error("evlog check: pending queue over two entries");

  a_track_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ok_track_in_queue && ok_fifo_ahead && ok_fifo_ram && ok_fifo_head)
  else $error("evlog check: tracked event not where its position says");

  a_queue_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_queue_conserve)
  else $error("evlog check: accepted events and queue writes do not match the queue fill");

  a_drops_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_drops_counted)
  else $error("evlog check: drop counter differs from the dropped events");

  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_drop_only_full)
  else $error("evlog check: event dropped with room in its queue");

  a_fifo_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ok_count_range && ok_no_write_full && ok_no_pop_empty && ok_pop_head_valid)
  else $error("evlog check: FIFO written when full, popped when empty or popped without a head");

  a_track_content :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_track_content)
  else $error("evlog check: tracked event written out of order or altered");

  a_pop_content :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pop_content)
  else $error("evlog check: tracked record popped out of order or altered");

  a_writer_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_writer_state)
  else $error("evlog check: fetch, EPOCH or OVERFLOW state differs from the reference");

  a_write_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_write_rule && ok_write_pick)
  else $error("evlog check: record written in the wrong cycle or of the wrong priority");

  a_sts_ovf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_sts_ovf)
  else $error("evlog check: EVT_OVF set without a drop or missed on one");
`endif

endmodule
