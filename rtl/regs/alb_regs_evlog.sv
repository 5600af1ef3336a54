// Event log: per-source pending queues, epoch and overflow records, and the 128-record FIFO.
module alb_regs_evlog
  import alb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [   GTIME_W-1:0] i_gtime,
    input  evt_t [ N_EVT_SRC-1:0] i_evt,
    input  logic                  i_pop_req,
    output logic [ EVT_REC_W-1:0] o_head,
    output logic [   EVT_PTR_W:0] o_count,
    output logic [EVT_DATA_W-1:0] o_drops,
    output logic                  o_sts_ovf
);

  localparam int unsigned PEND_CNT_W = $clog2(EVT_PEND_DEPTH + 1);
  localparam int unsigned DROP_SUM_W = $clog2(N_EVT_SRC + 1);

  typedef logic [EVT_DATA_W-1:0] data_t;
  typedef logic [EVT_PTR_W:0] count_t;

  // PENDING QUEUES
  evt_rec_t [N_EVT_SRC-1:0][EVT_PEND_DEPTH-1:0] pend_r;
  logic     [N_EVT_SRC-1:0][    PEND_CNT_W-1:0] pend_cnt_r;
  logic     [N_EVT_SRC-1:0]                     pend_full;
  logic     [N_EVT_SRC-1:0]                     pend_pop;
  logic     [N_EVT_SRC-1:0]                     drop;
  logic     [          1:0][    DROP_SUM_W-1:0] drop_sum;  // without and with a write

  // EPOCH AND OVERFLOW
  logic     [  EPOCH_W-1:0]                     epoch_last_r;
  logic                                         epoch_seen_r;
  logic                                         epoch_change;
  logic                                         epoch_pend_r;
  logic     [  EPOCH_W-1:0]                     epoch_val_r;
  data_t                                        ovf_cnt_r;  // drops since the last OVERFLOW record
  data_t    [          1:0]                     ovf_cnt_nxt;  // without and with a write
  data_t                                        drops_r;  // drops since reset
  data_t    [          1:0]                     drops_nxt;  // without and with a write

  // WRITER
  logic                                         take_epoch;
  logic                                         take_ovf;
  logic                                         take_pend;
  logic     [EVT_SRC_W-1:0]                     take_src;
  evt_rec_t                                     wrec;
  logic                                         wr_avail;
  logic                                         wr_want;
  logic                                         do_write;

  // FIFO
  logic     [EVT_PTR_W-1:0]                     wr_ptr_r;
  logic     [EVT_PTR_W-1:0]                     rd_ptr_r;
  count_t                                       count_r;
  count_t                                       count_nxt;
  logic                                         pop;
  logic                                         do_read;
  evt_rec_t                                     head_r;
  logic                                         head_valid_r;
  logic                                         head_valid_nxt;
  logic                                         head_in_ram_r;
  logic     [EVT_REC_W-1:0]                     ram_rdata;

  // QUEUE STATE
  for (genvar s = 0; s < N_EVT_SRC; s++) begin : g_pend
    evt_rec_t rec;

    assign rec          = '{ts: i_gtime[TS_W-1:0], code: i_evt[s].code, data: i_evt[s].data};
    assign pend_full[s] = (pend_cnt_r[s] == PEND_CNT_W'(EVT_PEND_DEPTH));
    assign pend_pop[s]  = do_write && take_pend && (int'(take_src) == s);
    assign drop[s]      = i_evt[s].valid && pend_full[s] && !pend_pop[s];

    // Entry 0 is the oldest. A pop and a push in one cycle keep the count.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_r[s]     <= '0;
        pend_cnt_r[s] <= '0;
      end else begin
        case ({
          pend_pop[s], i_evt[s].valid && !drop[s]
        })
          2'b01: begin
            pend_r[s][pend_cnt_r[s][0]] <= rec;
            pend_cnt_r[s]               <= pend_cnt_r[s] + 1'b1;
          end
          2'b10: begin
            pend_r[s][0]  <= pend_r[s][1];
            pend_cnt_r[s] <= pend_cnt_r[s] - 1'b1;
          end
          2'b11: begin
            if (pend_cnt_r[s] == PEND_CNT_W'(1'b1)) begin
              pend_r[s][0] <= rec;
            end else begin
              pend_r[s][0] <= pend_r[s][1];
              pend_r[s][1] <= rec;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // DROP COUNTERS
  // The drops are counted for both outcomes of the writer, and do_write picks one at the
  // registers, to keep the late pop request off the adders.
  always_comb begin
    drop_sum = '0;
    for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
      drop_sum[0] = drop_sum[0] + DROP_SUM_W'(i_evt[s].valid && pend_full[s]);
      drop_sum[1] = drop_sum[1] + DROP_SUM_W'(i_evt[s].valid && pend_full[s]
          && !(take_pend && take_src == EVT_SRC_W'(s)));
    end
  end

  // EPOCH TRACKING
  assign epoch_change = !epoch_seen_r || (i_gtime[GTIME_W-1:TS_W] != epoch_last_r);

  // WRITER SELECT
  always_comb begin
    // An OVERFLOW record waits while a pending queue is full, so that a source raising an
    // event every cycle cannot turn every free slot into another drop.
    take_epoch = epoch_pend_r;
    take_ovf   = !epoch_pend_r && (ovf_cnt_r != '0) && (pend_full == '0);
    take_pend  = 1'b0;
    take_src   = '0;
    wrec       = pend_r[0][0];
    for (int s = int'(N_EVT_SRC) - 1; s >= 0; s--) begin
      if (pend_cnt_r[s] != '0) begin
        take_pend = !take_epoch && !take_ovf;
        take_src  = EVT_SRC_W'(unsigned'(s));
        wrec      = pend_r[s][0];
      end
    end

    if (take_epoch) begin
      wrec.ts   = TS_W'(epoch_val_r);
      wrec.code = EVT_EPOCH;
      wrec.data = '0;
    end else if (take_ovf) begin
      wrec.ts   = i_gtime[TS_W-1:0];
      wrec.code = EVT_OVERFLOW;
      wrec.data = ovf_cnt_r;
    end
  end

  assign wr_avail = take_epoch || take_ovf || take_pend;

  // PORT ARBITRATION
  // The head refill takes the RAM port in the cycle after a pop that leaves an older record in
  // the RAM, and the writer holds for that cycle. Pops are at least two cycles apart, so the head
  // is always there for the next EVT_LO read, and which cycles can write depends on pops alone.
  assign pop = i_pop_req && (count_r != '0);
  assign wr_want = wr_avail && ((count_r != count_t'(EVT_DEPTH)) || pop);
  assign do_read = !head_valid_r && (count_r != '0);
  assign do_write = wr_want && !do_read;
  assign count_nxt = count_r + count_t'(do_write) - count_t'(pop);

  always_comb begin
    head_valid_nxt = head_valid_r;
    if (pop) head_valid_nxt = (count_r == count_t'(1)) && do_write;
    else if (do_read) head_valid_nxt = 1'b1;
    else if (count_r == '0 && do_write) head_valid_nxt = 1'b1;
  end

  alb_ram_sp #(
      .DEPTH(EVT_DEPTH),
      .WIDTH(EVT_REC_W)
  ) u_fifo_ram (
      .i_clk  (i_clk),
      .i_en   (do_read || do_write),
      .i_we   (do_write),
      .i_addr (do_write ? wr_ptr_r : rd_ptr_r),
      .i_wdata(wrec),
      .o_rdata(ram_rdata)
  );

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_last_r  <= '0;
      epoch_seen_r  <= 1'b0;
      epoch_pend_r  <= 1'b0;
      epoch_val_r   <= '0;
      ovf_cnt_r     <= '0;
      drops_r       <= '0;
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      count_r       <= '0;
      head_r        <= '0;
      head_valid_r  <= 1'b0;
      head_in_ram_r <= 1'b0;
    end else begin
      epoch_last_r <= i_gtime[GTIME_W-1:TS_W];
      epoch_seen_r <= 1'b1;
      if (epoch_change) begin
        epoch_pend_r <= 1'b1;
        epoch_val_r  <= i_gtime[GTIME_W-1:TS_W];
      end else if (take_epoch && do_write) begin
        epoch_pend_r <= 1'b0;
      end

      ovf_cnt_r <= ovf_cnt_nxt[do_write];
      drops_r   <= drops_nxt[do_write];

      if (do_write) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r      <= count_nxt;

      head_valid_r <= head_valid_nxt;
      if (pop || do_read) head_in_ram_r <= do_read;
      if ((pop && count_r == count_t'(1) && do_write) || (count_r == '0 && do_write)) begin
        head_r        <= wrec;
        head_in_ram_r <= 1'b0;
      end
    end
  end

  // DROP SUMS
  // The event inputs arrive late, so only the low DROP_SUM_W bits of a count are added after
  // them. One cycle adds at most N_EVT_SRC drops, so the low sum carries at most once, and that
  // carry picks an upper part incremented ahead of time or saturates the count.
  function automatic data_t add_drops(data_t count, logic [DROP_SUM_W-1:0] drops);
    logic [DROP_SUM_W:0] low;
    logic [EVT_DATA_W-DROP_SUM_W-1:0] high;

    low  = {1'b0, count[DROP_SUM_W-1:0]} + (DROP_SUM_W + 1)'(drops);
    high = count[EVT_DATA_W-1:DROP_SUM_W];
    if (!low[DROP_SUM_W]) return {high, low[DROP_SUM_W-1:0]};
    if (&high) return '1;
    return {high + 1'b1, low[DROP_SUM_W-1:0]};
  endfunction

  for (genvar w = 0; w < 2; w++) begin : g_drop_sum
    data_t ovf_base;

    // An OVERFLOW record written in this cycle restarts its count
    assign ovf_base = (w == 1 && take_ovf) ? '0 : ovf_cnt_r;

    assign drops_nxt[w] = add_drops(drops_r, drop_sum[w]);
    assign ovf_cnt_nxt[w] = add_drops(ovf_base, drop_sum[w]);
  end

  // OUTPUTS
  assign o_head    = head_in_ram_r ? ram_rdata : head_r;
  assign o_count   = count_r;
  assign o_drops   = drops_r;
  assign o_sts_ovf = |drop;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(EVT_DEPTH));

  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      do_write |-> count_r != count_t'(EVT_DEPTH) || pop);

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_pop_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid_r);

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[EVT_PTR_W-1:0] == wr_ptr_r - rd_ptr_r);

  a_refill_after_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop && count_r >= count_t'(2) |=> do_read && !do_write);

  a_refill_only_after_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pop && count_r >= count_t'(2)) |=> !do_read);

  for (genvar s = 0; s < N_EVT_SRC; s++) begin : g_chk
    a_pend_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pend_cnt_r[s] <= PEND_CNT_W'(EVT_PEND_DEPTH));

    a_drop_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drop[s] |=> drops_r == '1 || drops_r != $past(
        drops_r
    ));

    a_drop_flagged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drop[s] |-> o_sts_ovf);
  end
`endif

endmodule
