// Budget lending and borrowing with the west and east neighbours, one lease per cap tick.
module alb_borrow
  import alb_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_gsync,
    input  logic                                        i_xchg,         // cycle T-66 of an exchange
    input  logic                                        i_bnd,          // decision boundary
    input  logic                                        i_bnd_cap,      // boundary is a cap tick
    input  logic                                        i_restart,      // restarting sync
    input  borrow_cfg_t                                 i_cfg,
    input  logic                                        i_cap_en,
    input  power_t                                      i_alloc_pend,   // A from the next boundary
    input  power_t                                      i_alloc,        // A in force
    input  logic                                        i_alloc_mbox,   // A came from a transfer
    input  power_t                                      i_p10,
    input  power_t                                      i_p100,
    input  logic        [REASON_W-1:0]                  i_cmd_reason,
    output link_msg_t                                   o_link_w,
    input  link_msg_t                                   i_link_w,
    output link_msg_t                                   o_link_e,
    input  link_msg_t                                   i_link_e,
    output power_t                                      o_eff,
    output lease_t                                      o_lease,
    output logic        [  N_SIDE-1:0][LINK_DROP_W-1:0] o_drops,
    output evt_t                                        o_evt_lease,
    output evt_t                                        o_evt_link,
    output logic                                        o_sts_link_err
);

  localparam int unsigned LEFT_W = $clog2(XCHG_SAMPLE + 1);
  localparam int unsigned OFFSET_W = POWER_W + 1;  // A less a configured margin, signed
  localparam int unsigned SURPLUS_W = POWER_W + 2;  // A less a margin less a power, signed
  localparam int unsigned DELTA_W = GIN_W + 1;  // G_in less G_out, signed
  localparam int unsigned EFF_SUM_W = POWER_W + 2;
  localparam int unsigned N_FLAG = 2 * N_SIDE;

  typedef logic [LEFT_W-1:0] left_t;
  typedef logic [N_FLAG-1:0] flags_t;

  // Cycles of an exchange, counted down to the cap tick T
  localparam left_t LEFT_FIRST = left_t'(XCHG_SAMPLE - 1);
  localparam left_t LEFT_ASK = left_t'(XCHG_REQ + 1);  // REQ register loads
  localparam left_t LEFT_SURPLUS = left_t'(XCHG_REQ);
  localparam left_t LEFT_REQ_FIRST = left_t'(XCHG_REQ - 1);  // judging cycles
  localparam left_t LEFT_REQ_LAST = left_t'(XCHG_REQ_LAST - 1);
  localparam left_t LEFT_GRANT = left_t'(XCHG_GRANT + 1);  // GRANT register loads
  localparam left_t LEFT_GRANT_FIRST = left_t'(XCHG_GRANT - 1);
  localparam left_t LEFT_GRANT_LAST = left_t'(XCHG_GRANT_LAST - 1);
  localparam left_t LEFT_TICK = '0;

  localparam power_t EFF_RESET = '1;
  localparam logic [LINK_DROP_W-1:0] DROPS_MAX = '1;

  function automatic flags_t lease_flags(lease_t lease);
    return {
      lease.g_out[SIDE_E] != '0,
      lease.g_in[SIDE_E] != '0,
      lease.g_out[SIDE_W] != '0,
      lease.g_in[SIDE_W] != '0
    };
  endfunction

  // INPUT REGISTERS
  link_msg_t [N_SIDE-1:0] link_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_in_r <= '0;
    end else begin
      link_in_r[SIDE_W] <= i_link_w;
      link_in_r[SIDE_E] <= i_link_e;
    end
  end

  // SYNC AND TAG COUNT
  logic                  synced_r;
  logic [LINK_TAG_W-1:0] tick_cnt_r;  // cap ticks since the latest sync

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r   <= 1'b0;
      tick_cnt_r <= '0;
    end else begin
      if (i_gsync) begin
        synced_r <= 1'b1;
      end
      if (i_gsync) begin
        tick_cnt_r <= '0;
      end else if (i_bnd && i_bnd_cap) begin
        tick_cnt_r <= tick_cnt_r + 1'b1;
      end
    end
  end

  // EXCHANGE COUNTDOWN
  logic  active_r;
  left_t left_r;

  logic  start;
  logic  live;
  logic  complete;

  assign start = i_xchg && synced_r && !i_restart;
  assign live = active_r && !i_restart && !start;  // a new strobe abandons the old exchange
  assign complete = live && left_r == LEFT_TICK && i_bnd && i_bnd_cap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      left_r   <= '0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
        left_r   <= LEFT_FIRST;
      end else if (active_r) begin
        active_r <= live && left_r != LEFT_TICK;
        left_r   <= left_r - 1'b1;
      end
    end
  end

  // SAMPLES OF T-66
  logic                         borrow_en_r;
  logic        [    N_SIDE-1:0] side_en_r;
  link_amt_t                    req_r;  // R
  link_amt_t                    lend_max_r;
  logic        [LINK_TAG_W-1:0] tag_r;
  power_t                       power_max_r;
  logic signed [  OFFSET_W-1:0] alloc_hyst_r;
  logic signed [  OFFSET_W-1:0] alloc_margin_r;
  logic                         capped_r;
  logic                         cap_seen_r;  // reason CAP since the last sample
  logic                         loan_r;
  logic                         lend_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      borrow_en_r    <= 1'b0;
      side_en_r      <= '0;
      req_r          <= '0;
      lend_max_r     <= '0;
      tag_r          <= '0;
      power_max_r    <= '0;
      alloc_hyst_r   <= '0;
      alloc_margin_r <= '0;
      capped_r       <= 1'b0;
      loan_r         <= 1'b0;
      lend_ok_r      <= 1'b0;
    end else if (start) begin
      borrow_en_r       <= i_cfg.borrow_en;
      side_en_r[SIDE_W] <= i_cfg.west_en;
      side_en_r[SIDE_E] <= i_cfg.east_en;
      req_r             <= i_cfg.req;
      lend_max_r        <= i_cfg.lend_max;
      tag_r             <= tick_cnt_r + 1'b1;
      power_max_r       <= (i_p10 > i_p100) ? i_p10 : i_p100;
      alloc_hyst_r      <= $signed({1'b0, i_alloc}) - $signed(OFFSET_W'(i_cfg.hyst));
      alloc_margin_r    <= $signed({1'b0, i_alloc}) - $signed(OFFSET_W'(i_cfg.lend_margin));
      capped_r          <= cap_seen_r || i_cmd_reason == RSN_CAP;
      loan_r            <= o_lease.g_in != '0;
      lend_ok_r         <= i_cfg.lend_en && i_cap_en && i_alloc_mbox && !cap_seen_r
          && i_cmd_reason != RSN_CAP;
    end
  end

  // A capped decision anywhere in the lease counts, so that a cap that alternates between two
  // P-states cannot hide from a single sample cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_seen_r <= 1'b0;
    end else if (start) begin
      cap_seen_r <= 1'b0;
    end else if (i_cmd_reason == RSN_CAP) begin
      cap_seen_r <= 1'b1;
    end
  end

  // REQUEST AND SURPLUS
  logic                        borrower_r;
  logic        [  N_SIDE-1:0] req_send;
  logic signed [SURPLUS_W-1:0] surplus_r;
  link_amt_t                   lend_r;  // S

  logic                        ask;
  logic                        ask_slot;

  assign ask_slot = live && left_r == LEFT_ASK;
  assign ask = borrow_en_r && (capped_r || (loan_r && $signed({1'b0, power_max_r}) > alloc_hyst_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      borrower_r <= 1'b0;
      surplus_r  <= '0;
      lend_r     <= '0;
    end else begin
      if (start) begin
        borrower_r <= 1'b0;
      end else if (ask_slot) begin
        borrower_r <= |req_send;
      end
      if (ask_slot) begin
        surplus_r <= $signed({alloc_margin_r[OFFSET_W-1], alloc_margin_r}) -
            $signed({2'b0, power_max_r});
      end
      if (live && left_r == LEFT_SURPLUS) begin
        if (!lend_ok_r || surplus_r < 0) begin
          lend_r <= '0;
        end else if (surplus_r > $signed(SURPLUS_W'(lend_max_r))) begin
          lend_r <= lend_max_r;
        end else begin
          lend_r <= link_amt_t'(surplus_r);
        end
      end
    end
  end

  // MESSAGE JUDGING
  // A message is judged one cycle after it is on i_link, from the input register.
  logic                   req_window;
  logic                   grant_window;
  logic                   grant_slot;

  logic      [N_SIDE-1:0] req_take;
  logic      [N_SIDE-1:0] grant_take;
  logic      [N_SIDE-1:0] drop;
  logic      [N_SIDE-1:0] req_seen;
  logic      [N_SIDE-1:0] grant_send;
  link_amt_t [N_SIDE-1:0] req_amount;
  link_amt_t [N_SIDE-1:0] grant_amount;
  link_amt_t [N_SIDE-1:0] borrowed;
  link_amt_t              share_half;
  link_amt_t [N_SIDE-1:0] grant_half;
  link_amt_t [N_SIDE-1:0] grant_full;

  logic      [N_SIDE-1:0] req_got_r;
  logic      [N_SIDE-1:0] req_sent_r;
  logic      [N_SIDE-1:0] grant_got_r;
  link_amt_t [N_SIDE-1:0] req_amt_r;
  link_amt_t [N_SIDE-1:0] g_in_r;
  link_amt_t [N_SIDE-1:0] g_out_r;

  assign req_window   = live && left_r <= LEFT_REQ_FIRST && left_r >= LEFT_REQ_LAST;
  assign grant_window = live && left_r <= LEFT_GRANT_FIRST && left_r >= LEFT_GRANT_LAST;
  assign grant_slot   = live && left_r == LEFT_GRANT && !borrower_r;

  always_comb begin
    for (int unsigned s = 0; s < N_SIDE; s++) begin
      req_take[s] = link_in_r[s].valid && link_in_r[s].kind == LINK_REQ && side_en_r[s]
          && link_in_r[s].tag == tag_r && req_window && !req_got_r[s];
      grant_take[s] = link_in_r[s].valid && link_in_r[s].kind == LINK_GRANT && side_en_r[s]
          && link_in_r[s].tag == tag_r && grant_window && req_sent_r[s] && !grant_got_r[s];
      drop[s] = link_in_r[s].valid && !req_take[s] && !grant_take[s];
    end
  end

  // GRANT DECISION
  // A REQ judged in T-49 still counts, so the grant takes its amount straight from the input
  // register. Both bounded amounts are compared from registers, and whether both sides asked,
  // which waits on the sync through the judging window, only picks one of them.
  always_comb begin
    for (int unsigned s = 0; s < N_SIDE; s++) begin
      req_seen[s]   = req_got_r[s] || req_take[s];
      req_amount[s] = req_got_r[s] ? req_amt_r[s] : link_in_r[s].amount;
    end
    share_half = lend_r >> 1;
    for (int unsigned s = 0; s < N_SIDE; s++) begin
      grant_half[s]   = (req_amount[s] < share_half) ? req_amount[s] : share_half;
      grant_full[s]   = (req_amount[s] < lend_r) ? req_amount[s] : lend_r;
      grant_send[s]   = grant_slot && req_seen[s];
      grant_amount[s] = (&req_seen) ? grant_half[s] : grant_full[s];
      req_send[s]     = ask_slot && ask && side_en_r[s];
      borrowed[s]     = (link_in_r[s].amount < req_r) ? link_in_r[s].amount : req_r;
    end
  end

  // EXCHANGE STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_got_r   <= '0;
      req_sent_r  <= '0;
      grant_got_r <= '0;
      req_amt_r   <= '0;
      g_in_r      <= '0;
      g_out_r     <= '0;
    end else if (start) begin
      req_got_r   <= '0;
      req_sent_r  <= '0;
      grant_got_r <= '0;
      req_amt_r   <= '0;
      g_in_r      <= '0;
      g_out_r     <= '0;
    end else begin
      for (int unsigned s = 0; s < N_SIDE; s++) begin
        if (req_send[s]) begin
          req_sent_r[s] <= 1'b1;
        end
        if (req_take[s]) begin
          req_got_r[s] <= 1'b1;
          req_amt_r[s] <= link_in_r[s].amount;
        end
        if (grant_send[s]) begin
          g_out_r[s] <= grant_amount[s];
        end
        if (grant_take[s]) begin
          grant_got_r[s] <= 1'b1;
          g_in_r[s]      <= borrowed[s];
        end
      end
    end
  end

  // OUTPUT REGISTERS
  link_msg_t [N_SIDE-1:0] link_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_out_r <= '0;
    end else begin
      for (int unsigned s = 0; s < N_SIDE; s++) begin
        link_out_r[s] <= '0;
        if (req_send[s]) begin
          link_out_r[s].valid  <= 1'b1;
          link_out_r[s].kind   <= LINK_REQ;
          link_out_r[s].tag    <= tag_r;
          link_out_r[s].amount <= req_r;
        end else if (grant_send[s]) begin
          link_out_r[s].valid  <= 1'b1;
          link_out_r[s].kind   <= LINK_GRANT;
          link_out_r[s].tag    <= tag_r;
          link_out_r[s].amount <= grant_amount[s];
        end
      end
    end
  end

  assign o_link_w = link_out_r[SIDE_W];
  assign o_link_e = link_out_r[SIDE_E];

  // LEASE DELTA
  // The sums settle by T-30, long before the cap tick uses them.
  logic        [    GIN_W-1:0] g_in_sum_r;
  logic        [    GIN_W-1:0] g_out_sum_r;
  logic signed [  DELTA_W-1:0] delta_new_r;
  logic signed [  DELTA_W-1:0] delta_cur_r;
  lease_t                      lease_r;

  lease_t                      lease_nxt;
  logic signed [  DELTA_W-1:0] delta_nxt;

  always_comb begin
    lease_nxt = '0;
    delta_nxt = '0;
    if (complete) begin
      lease_nxt.g_in  = g_in_r;
      lease_nxt.g_out = g_out_r;
      delta_nxt       = delta_new_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_in_sum_r  <= '0;
      g_out_sum_r <= '0;
      delta_new_r <= '0;
      delta_cur_r <= '0;
      lease_r     <= '0;
    end else begin
      g_in_sum_r  <= GIN_W'(g_in_r[SIDE_W]) + GIN_W'(g_in_r[SIDE_E]);
      g_out_sum_r <= GIN_W'(g_out_r[SIDE_W]) + GIN_W'(g_out_r[SIDE_E]);
      delta_new_r <= $signed({1'b0, g_in_sum_r}) - $signed({1'b0, g_out_sum_r});
      if (i_bnd && i_bnd_cap) begin
        lease_r     <= lease_nxt;
        delta_cur_r <= delta_nxt;
      end
    end
  end

  assign o_lease = lease_r;

  // EFFECTIVE BUDGET
  // Both sums are formed ahead of the boundary terms, which arrive late from the sync pin, and
  // the boundary only selects among them.
  power_t eff_r;
  power_t eff_cur;
  power_t eff_new;
  power_t eff_nxt;

  function automatic power_t clamp_eff(power_t alloc, logic signed [DELTA_W-1:0] delta);
    logic signed [EFF_SUM_W-1:0] sum;
    sum = $signed({2'b0, alloc}) + EFF_SUM_W'(delta);
    if (sum < 0) return '0;
    if (sum[POWER_W]) return EFF_RESET;
    return power_t'(sum);
  endfunction

  assign eff_cur = clamp_eff(i_alloc_pend, delta_cur_r);
  assign eff_new = clamp_eff(i_alloc_pend, delta_new_r);

  always_comb begin
    eff_nxt = eff_cur;
    if (i_bnd_cap) begin
      eff_nxt = complete ? eff_new : i_alloc_pend;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eff_r <= EFF_RESET;
    end else if (i_bnd) begin
      eff_r <= eff_nxt;
    end
  end

  assign o_eff = eff_r;

  // DROPS AND LINK_ERR
  logic [N_SIDE-1:0][LINK_DROP_W-1:0] drops_r;
  logic [N_SIDE-1:0]                  armed_r;
  logic [N_SIDE-1:0]                  clean_r;
  logic [N_SIDE-1:0]                  link_err_r;

  logic [N_SIDE-1:0]                  link_err;

  assign link_err = drop & armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_r    <= '0;
      armed_r    <= '1;
      clean_r    <= '0;
      link_err_r <= '0;
    end else begin
      for (int unsigned s = 0; s < N_SIDE; s++) begin
        if (drop[s] && drops_r[s] != DROPS_MAX) begin
          drops_r[s] <= drops_r[s] + 1'b1;
        end

        if (start) begin
          clean_r[s] <= !drop[s];
        end else if (drop[s]) begin
          clean_r[s] <= 1'b0;
        end

        // A drop judged in the cap tick itself wins over the re-arm.
        if (drop[s]) begin
          armed_r[s] <= 1'b0;
        end else if (complete && clean_r[s]) begin
          armed_r[s] <= 1'b1;
        end
      end
      link_err_r <= link_err;
    end
  end

  assign o_drops        = drops_r;
  assign o_sts_link_err = |link_err_r;

  always_comb begin
    o_evt_link       = '0;
    o_evt_link.valid = |link_err_r;
    o_evt_link.code  = EVT_LINK_ERR;
    o_evt_link.data  = EVT_DATA_W'(link_err_r);
  end

  // LEASE EVENT
  logic   lease_evt_r;
  flags_t flags_old_r;
  flags_t flags_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lease_evt_r <= 1'b0;
      flags_old_r <= '0;
      flags_new_r <= '0;
    end else begin
      lease_evt_r <= i_bnd && i_bnd_cap && lease_flags(lease_nxt) != lease_flags(lease_r);
      flags_old_r <= lease_flags(lease_r);
      flags_new_r <= lease_flags(lease_nxt);
    end
  end

  always_comb begin
    o_evt_lease       = '0;
    o_evt_lease.valid = lease_evt_r;
    o_evt_lease.code  = EVT_LEASE;
    o_evt_lease.data  = EVT_DATA_W'({flags_old_r, flags_new_r});
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned REQ_DELAY = XCHG_SAMPLE - XCHG_REQ;
  localparam int unsigned GRANT_DELAY = XCHG_SAMPLE - XCHG_GRANT;
  localparam int unsigned AGE_W = $clog2(XCHG_SAMPLE + 1);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic                        alive_q;
  logic                        synced_q;
  logic        [    AGE_W-1:0] xchg_age_q;  // cycles since the latest i_xchg
  logic                        req_out_q;  // a REQ left since the latest i_xchg
  power_t                      alloc_q;
  link_amt_t   [   N_SIDE-1:0] req_sent_q;
  link_amt_t   [   N_SIDE-1:0] grant_sent_q;
  link_amt_t   [   N_SIDE-1:0] lease_req_q;  // R sent for the lease in force
  logic signed [EFF_SUM_W-1:0] eff_model;
  link_msg_t   [   N_SIDE-1:0] link_out;
  logic        [ LINK_AMT_W:0] grant_total;

  assign link_out[SIDE_W] = o_link_w;
  assign link_out[SIDE_E] = o_link_e;
  assign eff_model = $signed(
      {2'b0, i_alloc}
  ) + $signed(
      EFF_SUM_W'(o_lease.g_in[SIDE_W]) + EFF_SUM_W'(o_lease.g_in[SIDE_E])
  ) - $signed(
      EFF_SUM_W'(o_lease.g_out[SIDE_W]) + EFF_SUM_W'(o_lease.g_out[SIDE_E])
  );
  assign grant_total = (o_link_w.valid && o_link_w.kind == LINK_GRANT ? (LINK_AMT_W + 1)'(
      o_link_w.amount) : '0) + (o_link_e.valid && o_link_e.kind == LINK_GRANT ? (LINK_AMT_W + 1)'(
      o_link_e.amount) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_q      <= 1'b0;
      synced_q     <= 1'b0;
      xchg_age_q   <= AGE_MAX;
      req_out_q    <= 1'b0;
      alloc_q      <= EFF_RESET;
      req_sent_q   <= '0;
      grant_sent_q <= '0;
      lease_req_q  <= '0;
    end else begin
      alive_q <= 1'b1;
      if (i_gsync) begin
        synced_q <= 1'b1;
      end
      if (i_bnd) begin
        alloc_q <= i_alloc_pend;
      end
      if (i_xchg) begin
        xchg_age_q <= AGE_W'(1);
      end else if (xchg_age_q != AGE_MAX) begin
        xchg_age_q <= xchg_age_q + 1'b1;
      end
      if (i_xchg) begin
        req_out_q    <= 1'b0;
        req_sent_q   <= '0;
        grant_sent_q <= '0;
      end else begin
        for (int unsigned s = 0; s < N_SIDE; s++) begin
          if (link_out[s].valid && link_out[s].kind == LINK_REQ) begin
            req_out_q     <= 1'b1;
            req_sent_q[s] <= link_out[s].amount;
          end
          if (link_out[s].valid && link_out[s].kind == LINK_GRANT) begin
            grant_sent_q[s] <= link_out[s].amount;
          end
        end
      end
      if (i_bnd && i_bnd_cap) begin
        if (complete) begin
          lease_req_q <= req_sent_q;
        end else begin
          lease_req_q <= '0;
        end
      end
    end
  end

  for (genvar s = 0; s < N_SIDE; s++) begin : g_side_checks
    a_link_one_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_out[s].valid |=> !link_out[s].valid)
    else $error("borrow: link message valid for more than one cycle");

    a_req_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_out[s].valid && link_out[s].kind == LINK_REQ |-> xchg_age_q == AGE_W'(REQ_DELAY))
    else $error("borrow: REQ outside T-64");

    a_grant_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_out[s].valid && link_out[s].kind == LINK_GRANT
        |-> xchg_age_q == AGE_W'(GRANT_DELAY))
    else $error("borrow: GRANT outside T-48");

    a_grant_not_borrower :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_out[s].valid && link_out[s].kind == LINK_GRANT |-> !req_out_q)
    else $error("borrow: REQ and GRANT sent in one exchange");

    a_grant_after_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_out[s].valid && link_out[s].kind == LINK_GRANT |-> req_got_r[s])
    else $error("borrow: GRANT on a side whose REQ was not accepted");

    a_grant_within_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_out[s].valid && link_out[s].kind == LINK_GRANT |-> link_out[s].amount <= req_amt_r[s])
    else $error("borrow: GRANT above the accepted REQ");

    a_link_synced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) link_out[s].valid |-> synced_q)
    else $error("borrow: message sent before a sync");

    a_g_in_within_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lease.g_in[s] <= lease_req_q[s])
    else $error("borrow: G_in above the REQ sent");
  end

  a_grant_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_total <= (LINK_AMT_W + 1)'(lend_max_r))
  else $error("borrow: GRANTs of one exchange above LEND_MAX");

  a_lease_g_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_q && $past(
      complete
  ) |-> o_lease.g_out == $past(
      grant_sent_q
  ))
  else $error("borrow: G_out of the new lease differs from the GRANTs sent");

  a_eff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc == alloc_q |-> o_eff == (eff_model < 0 ? '0
                                     : eff_model > $signed(
      EFF_SUM_W'(EFF_RESET)
  ) ? EFF_RESET : power_t'(eff_model)))
  else $error("borrow: E differs from A - G_out + G_in of the lease in force");

  a_lease_at_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lease_flags(
      o_lease
  ) != $past(
      lease_flags(o_lease)
  ) |-> !alive_q || $past(
      i_bnd && i_bnd_cap
  ))
  else $error("borrow: lease flags changed away from a cap tick or reset");

  a_lease_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alive_q |-> o_evt_lease.valid == (lease_flags(
      o_lease
  ) != $past(
      lease_flags(o_lease)
  )))
  else $error("borrow: LEASE event does not match a change of the lease flags");

  a_link_err_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_link.valid |-> o_sts_link_err && o_evt_link.data[N_SIDE-1:0] != '0)
  else $error("borrow: LINK_ERR event without a side");
`endif

endmodule
