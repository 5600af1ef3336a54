// Lease, conservation and handshake checks on two borrowing units joined back to back.
module alb_borrow_pair_chk
  import alb_pkg::*;
#(
    parameter int unsigned LINK_STAGES = 0,
    localparam int unsigned N_INST = 2,
    localparam int unsigned N_DIR = 2
) (
    input logic i_clk,
    input logic [N_INST-1:0] i_rst_n,
    input logic i_gsync,
    input logic [N_INST-1:0] i_xchg,
    input logic [N_INST-1:0] i_bnd,
    input logic [N_INST-1:0] i_bnd_cap,
    input logic [N_INST-1:0] i_restart,
    input link_msg_t [N_INST-1:0][N_SIDE-1:0] i_link_out,  // every side's o_link, [instance][side]
    input link_msg_t [N_DIR-1:0][LINK_STAGES:0] i_stage,  // link stages, [direction][stage]
    input power_t [N_INST-1:0] i_alloc,
    input power_t [N_INST-1:0] i_eff,
    input lease_t [N_INST-1:0] i_lease,
    // unit state for the helpers
    input link_msg_t [N_INST-1:0][N_SIDE-1:0] i_link_in,
    input logic [N_INST-1:0] i_active,
    input logic [N_INST-1:0][$clog2(XCHG_SAMPLE + 1)-1:0] i_left,
    input logic [N_INST-1:0] i_synced,
    input logic [N_INST-1:0][LINK_TAG_W-1:0] i_tick_count,
    input logic [N_INST-1:0][LINK_TAG_W-1:0] i_tag,
    input logic [N_INST-1:0] i_borrower,
    input logic [N_INST-1:0][N_SIDE-1:0] i_req_sent,
    input link_amt_t [N_INST-1:0][N_SIDE-1:0] i_g_in_pend,
    input link_amt_t [N_INST-1:0][N_SIDE-1:0] i_g_out_pend,
    input logic [N_INST-1:0][GIN_W:0] i_delta,
    input logic [N_INST-1:0][GIN_W:0] i_delta_pend,
    input logic [N_INST-1:0][GIN_W-1:0] i_g_in_sum,
    input logic [N_INST-1:0][GIN_W-1:0] i_g_out_sum
);

  localparam int unsigned INST_A = 0;
  localparam int unsigned INST_B = 1;
  localparam int unsigned DIR_AB = 0;  // A lends east, B borrows from the west
  localparam int unsigned DIR_BA = 1;  // B lends west, A borrows from the east
  localparam int unsigned SPAN_W = 7;
  localparam int unsigned SUM_W = POWER_W + 4;

  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [SUM_W-1:0] sum_t;

  localparam span_t SPAN_END = span_t'(XCHG_SAMPLE);
  localparam span_t SPAN_REQ = span_t'(XCHG_SAMPLE - XCHG_REQ);
  localparam span_t SPAN_GRANT = span_t'(XCHG_SAMPLE - XCHG_GRANT);
  localparam span_t SPAN_SETTLED = span_t'(XCHG_SAMPLE - XCHG_GRANT_LAST + 4);  // lease delta formed

  // Lender and borrower of each direction
  localparam int unsigned LENDER[N_DIR] = '{INST_A, INST_B};
  localparam int unsigned LENDER_SIDE[N_DIR] = '{SIDE_E, SIDE_W};
  localparam int unsigned BORROWER[N_DIR] = '{INST_B, INST_A};
  localparam int unsigned BORROWER_SIDE[N_DIR] = '{SIDE_W, SIDE_E};

  // The checker starts over only when both units are held in reset.
  logic              chk_rst;
  logic              alive_r;
  logic [N_INST-1:0] cap_tick;

  assign chk_rst = !i_rst_n[INST_A] && !i_rst_n[INST_B];

  always_comb begin
    for (int i = 0; i < N_INST; i++) cap_tick[i] = i_bnd[i] && i_bnd_cap[i];
  end

  always_ff @(posedge i_clk) begin
    if (chk_rst) alive_r <= 1'b0;
    else alive_r <= 1'b1;
  end

  // COMMON SCHEDULE
  // common_r is set by a sync that both units see out of reset and cleared by either reset. While
  // it is set the two schedulers run one grid, so the harness ties their schedules together.
  logic common_r;

  always_ff @(posedge i_clk) begin
    if (chk_rst || i_rst_n != '1) common_r <= 1'b0;
    else if (i_gsync) common_r <= 1'b1;
  end

  // EXCHANGE SPAN AND TAG
  // span_r counts the cycles since the unit's i_xchg, so the cap tick that ends the exchange
  // sees 66. A unit reset ends the count, because it resets the unit's scheduler too.
  span_t [N_INST-1:0]                 span_r;
  logic  [N_INST-1:0][LINK_TAG_W-1:0] tick_count_r;
  logic  [N_INST-1:0][LINK_TAG_W-1:0] xchg_tag_r;
  logic  [N_INST-1:0]                 xchg_done;  // a cap tick that completes an exchange

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_INST; i++) begin
      if (chk_rst) begin
        span_r[i]       <= '0;
        tick_count_r[i] <= '0;
        xchg_tag_r[i]   <= '0;
      end else begin
        if (!i_rst_n[i]) span_r[i] <= '0;
        else if (i_xchg[i]) span_r[i] <= span_t'(1);
        else if (i_bnd[i]) span_r[i] <= '0;
        else if (span_r[i] != '0 && span_r[i] != SPAN_END) span_r[i] <= span_r[i] + 1'b1;

        if (i_gsync) tick_count_r[i] <= '0;
        else if (cap_tick[i]) tick_count_r[i] <= tick_count_r[i] + 1'b1;

        if (i_xchg[i]) xchg_tag_r[i] <= tick_count_r[i] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N_INST; i++) begin
      xchg_done[i] = cap_tick[i] && !i_restart[i] && span_r[i] == SPAN_END;
    end
  end

  // MESSAGES SENT IN THE EXCHANGE
  // Each unit's messages since its own i_xchg. grant_amt_r holds the amount of each side's GRANT,
  // and rst_seen_r marks a unit reset since the exchange began.
  logic      [N_INST-1:0][N_SIDE-1:0] req_sent_r;
  logic      [N_INST-1:0][N_SIDE-1:0] grant_sent_r;
  link_amt_t [N_INST-1:0][N_SIDE-1:0] grant_amt_r;
  logic      [N_INST-1:0]             rst_seen_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_INST; i++) begin
      if (chk_rst || i_xchg[i]) rst_seen_r[i] <= !i_rst_n[i];
      else if (!i_rst_n[i]) rst_seen_r[i] <= 1'b1;

      for (int s = 0; s < N_SIDE; s++) begin
        if (chk_rst || i_xchg[i]) begin
          req_sent_r[i][s]   <= 1'b0;
          grant_sent_r[i][s] <= 1'b0;
          grant_amt_r[i][s]  <= '0;
        end else if (i_link_out[i][s].valid) begin
          if (i_link_out[i][s].kind == LINK_REQ) begin
            req_sent_r[i][s] <= 1'b1;
          end else begin
            grant_sent_r[i][s] <= 1'b1;
            grant_amt_r[i][s]  <= i_link_out[i][s].amount;
          end
        end
      end
    end
  end

  // The same, with the message on the link in this cycle
  logic      [N_INST-1:0][N_SIDE-1:0] req_now;
  logic      [N_INST-1:0][N_SIDE-1:0] grant_now;
  link_amt_t [N_INST-1:0][N_SIDE-1:0] grant_amt_now;

  always_comb begin
    for (int i = 0; i < N_INST; i++) begin
      for (int s = 0; s < N_SIDE; s++) begin
        link_msg_t msg;

        msg = i_link_out[i][s];
        req_now[i][s] = req_sent_r[i][s] || (msg.valid && msg.kind == LINK_REQ);
        grant_now[i][s] = grant_sent_r[i][s] || (msg.valid && msg.kind == LINK_GRANT);
        grant_amt_now[i][s] = (msg.valid && msg.kind == LINK_GRANT) ? msg.amount
            : grant_amt_r[i][s];
      end
    end
  end

  // GRANTS SEEN BY EACH BORROWER
  // The lender's GRANT on the link toward the borrower since the borrower's own i_xchg, and a
  // lender reset since then. A lone reset can move the two schedules apart, so the borrower's
  // exchange, not the lender's, decides what backs its G_in.
  logic      [N_DIR-1:0] dgrant_sent_r;
  link_amt_t [N_DIR-1:0] dgrant_amt_r;
  logic      [N_DIR-1:0] drst_seen_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DIR; d++) begin
      link_msg_t msg;

      msg = i_link_out[LENDER[d]][LENDER_SIDE[d]];
      if (chk_rst || i_xchg[BORROWER[d]]) begin
        dgrant_sent_r[d] <= 1'b0;
        dgrant_amt_r[d]  <= '0;
        drst_seen_r[d]   <= !i_rst_n[LENDER[d]];
      end else begin
        if (msg.valid && msg.kind == LINK_GRANT) begin
          dgrant_sent_r[d] <= 1'b1;
          dgrant_amt_r[d]  <= msg.amount;
        end
        if (!i_rst_n[LENDER[d]]) drst_seen_r[d] <= 1'b1;
      end
    end
  end

  // LEASE HISTORY PER DIRECTION
  // sent_in_r is the GRANT behind the borrower's lease in force, from the borrower's cap tick,
  // and lost_r marks a lender reset during that lease or its exchange. sent_out_r and
  // lost_out_r are the same for the lender's lease, from the lender's cap tick.
  link_amt_t [N_DIR-1:0] sent_in_r;
  logic      [N_DIR-1:0] lost_r;
  link_amt_t [N_DIR-1:0] sent_out_r;
  logic      [N_DIR-1:0] lost_out_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DIR; d++) begin
      if (chk_rst) begin
        sent_in_r[d] <= '0;
        lost_r[d]    <= 1'b0;
      end else if (cap_tick[BORROWER[d]]) begin
        sent_in_r[d] <= xchg_done[BORROWER[d]] ? dgrant_amt_r[d] : '0;
        lost_r[d]    <= xchg_done[BORROWER[d]] && (drst_seen_r[d] || !i_rst_n[LENDER[d]]);
      end else if (!i_rst_n[LENDER[d]]) begin
        lost_r[d] <= 1'b1;
      end

      if (chk_rst) begin
        sent_out_r[d] <= '0;
        lost_out_r[d] <= 1'b0;
      end else if (cap_tick[LENDER[d]]) begin
        sent_out_r[d] <= xchg_done[LENDER[d]] ? grant_amt_r[LENDER[d]][LENDER_SIDE[d]] : '0;
        lost_out_r[d] <= xchg_done[LENDER[d]] && (rst_seen_r[LENDER[d]] || !i_rst_n[LENDER[d]]);
      end else if (!i_rst_n[LENDER[d]]) begin
        lost_out_r[d] <= 1'b1;
      end
    end
  end

  // CONSERVATION TERMS
  // The bound is E_A + E_B + G_out to the outer sides <= A_A + A_B + G_in from the outer sides +
  // the allowed excess, which is each unit's G_out above its A and the GRANT of a lost lender.
  // The proof takes it as the sum of one term per unit and one per direction, each at most 0,
  // because yices does not close the whole sum in one inequality.
  typedef logic signed [SUM_W-1:0] term_t;

  term_t [N_INST-1:0] unit_term;
  term_t [ N_DIR-1:0] dir_term;
  term_t              total_term;
  sum_t               eff_side;
  sum_t               alloc_side;

  always_comb begin
    for (int i = 0; i < N_INST; i++) begin
      term_t g_in;
      term_t g_out;
      term_t alloc;
      term_t excess;

      g_in         = term_t'(i_lease[i].g_in[SIDE_W]) + term_t'(i_lease[i].g_in[SIDE_E]);
      g_out        = term_t'(i_lease[i].g_out[SIDE_W]) + term_t'(i_lease[i].g_out[SIDE_E]);
      alloc        = term_t'(i_alloc[i]);
      excess       = (g_out > alloc) ? g_out - alloc : '0;
      unit_term[i] = term_t'(i_eff[i]) + g_out - alloc - g_in - excess;
    end
    for (int d = 0; d < N_DIR; d++) begin
      dir_term[d] = term_t'(i_lease[BORROWER[d]].g_in[BORROWER_SIDE[d]]) -
          term_t'(i_lease[LENDER[d]].g_out[LENDER_SIDE[d]]) -
          (lost_r[d] ? term_t'(sent_in_r[d]) : '0);
    end
    total_term = unit_term[INST_A] + unit_term[INST_B] + dir_term[DIR_AB] + dir_term[DIR_BA];
  end

  // The same bound written out, for the simulation form and the cover
  always_comb begin
    eff_side   = '0;
    alloc_side = '0;
    for (int i = 0; i < N_INST; i++) begin
      sum_t g_out;

      g_out      = sum_t'(i_lease[i].g_out[SIDE_W]) + sum_t'(i_lease[i].g_out[SIDE_E]);
      eff_side   = eff_side + sum_t'(i_eff[i]);
      alloc_side = alloc_side + sum_t'(i_alloc[i]);
      if (g_out > sum_t'(i_alloc[i])) alloc_side = alloc_side + g_out - sum_t'(i_alloc[i]);
    end
    eff_side   = eff_side + sum_t'(i_lease[INST_A].g_out[SIDE_W]) +
        sum_t'(i_lease[INST_B].g_out[SIDE_E]);
    alloc_side = alloc_side + sum_t'(i_lease[INST_A].g_in[SIDE_W]) +
        sum_t'(i_lease[INST_B].g_in[SIDE_E]);
    for (int d = 0; d < N_DIR; d++) begin
      if (lost_r[d]) alloc_side = alloc_side + sum_t'(sent_in_r[d]);
    end
  end

  // PROPERTIES
  logic [ N_DIR-1:0]             ok_gin_sent;
  logic [ N_DIR-1:0]             ok_gout_sent;
  logic [ N_DIR-1:0]             ok_no_double;
  logic                          ok_conserve;
  logic                          ok_conserve_sum;
  logic [N_INST-1:0]             ok_unit_term;
  logic [ N_DIR-1:0]             ok_dir_term;
  logic [N_INST-1:0][N_SIDE-1:0] ok_req_cycle;
  logic [N_INST-1:0][N_SIDE-1:0] ok_grant_cycle;
  logic [N_INST-1:0][N_SIDE-1:0] ok_one_msg;
  logic [N_INST-1:0][N_SIDE-1:0] ok_msg_tag;
  logic [N_INST-1:0]             ok_req_or_grant;

  always_comb begin
    for (int d = 0; d < N_DIR; d++) begin
      link_amt_t g_in;
      link_amt_t g_out;

      g_in            = i_lease[BORROWER[d]].g_in[BORROWER_SIDE[d]];
      g_out           = i_lease[LENDER[d]].g_out[LENDER_SIDE[d]];
      ok_gin_sent[d]  = g_in <= sent_in_r[d];
      ok_gout_sent[d] = lost_out_r[d] || g_out == sent_out_r[d];
      ok_no_double[d] = lost_r[d] || g_in <= g_out;
    end

    ok_conserve_sum = eff_side <= alloc_side;
    ok_conserve = total_term <= 0;
    for (int i = 0; i < N_INST; i++) ok_unit_term[i] = unit_term[i] <= 0;
    for (int d = 0; d < N_DIR; d++) ok_dir_term[d] = dir_term[d] <= 0;

    for (int i = 0; i < N_INST; i++) begin
      for (int s = 0; s < N_SIDE; s++) begin
        link_msg_t msg;

        msg = i_link_out[i][s];
        ok_req_cycle[i][s] = !msg.valid || msg.kind != LINK_REQ || span_r[i] == SPAN_REQ;
        ok_grant_cycle[i][s] = !msg.valid || msg.kind != LINK_GRANT || span_r[i] == SPAN_GRANT;
        ok_one_msg[i][s]     = !msg.valid ||
            (msg.kind == LINK_REQ ? !req_sent_r[i][s] : !grant_sent_r[i][s]);
        ok_msg_tag[i][s] = !msg.valid || msg.tag == xchg_tag_r[i];
      end
      ok_req_or_grant[i] = !(|req_sent_r[i] && |grant_sent_r[i]);
    end
  end

  // HELPERS
  // They tie the checker's history to the units' exchange state, so that induction closes.
  logic [N_INST-1:0] ok_h_active;
  logic [N_INST-1:0] ok_h_tick;
  logic [N_INST-1:0] ok_h_sent;
  logic [N_INST-1:0] ok_h_idle;
  logic [N_INST-1:0] ok_h_lease;
  logic [ N_DIR-1:0] ok_h_gin;
  logic              ok_h_hist;
  logic              ok_h_common;

  always_comb begin
    ok_h_hist = 1'b1;
    for (int i = 0; i < N_INST; i++) begin
      logic signed [SUM_W-1:0] eff_model;
      logic        [GIN_W-1:0] g_in_sum;
      logic        [GIN_W-1:0] g_out_sum;
      power_t                  eff_clamped;

      if (span_r[i] > SPAN_END) ok_h_hist = 1'b0;
      ok_h_active[i] = !i_active[i] ||
          (span_r[i] != '0 && i_synced[i] && i_tag[i] == xchg_tag_r[i] &&
           (SPAN_W + 1)'(span_r[i]) + (SPAN_W + 1)'(i_left[i]) == (SPAN_W + 1)'(SPAN_END));
      ok_h_tick[i] = !i_synced[i] || i_tick_count[i] == tick_count_r[i];
      ok_h_sent[i] = !i_active[i] ||
          (i_req_sent[i] == req_now[i] && (i_req_sent[i] == '0 || i_borrower[i]) &&
           i_g_out_pend[i] == grant_amt_now[i]);
      ok_h_idle[i] = i_active[i] || rst_seen_r[i] || span_r[i] == '0 || grant_now[i] == '0;
      for (int s = 0; s < N_SIDE; s++) begin
        if (i_link_out[i][s].valid && !i_active[i]) ok_h_active[i] = 1'b0;
        if (!grant_sent_r[i][s] && grant_amt_r[i][s] != '0) ok_h_hist = 1'b0;
        if (span_r[i] != '0 && req_sent_r[i][s] && span_r[i] <= SPAN_REQ) ok_h_hist = 1'b0;
        if (span_r[i] != '0 && grant_sent_r[i][s] && span_r[i] <= SPAN_GRANT) ok_h_hist = 1'b0;
      end

      g_in_sum  = GIN_W'(i_g_in_pend[i][SIDE_W]) + GIN_W'(i_g_in_pend[i][SIDE_E]);
      g_out_sum = GIN_W'(i_g_out_pend[i][SIDE_W]) + GIN_W'(i_g_out_pend[i][SIDE_E]);
      if (i_active[i] && span_r[i] >= SPAN_SETTLED &&
          (i_g_in_sum[i] != g_in_sum || i_g_out_sum[i] != g_out_sum ||
           i_delta_pend[i] != (GIN_W + 1)'({1'b0, g_in_sum} - {1'b0, g_out_sum})))
        ok_h_sent[i] = 1'b0;

      g_in_sum = GIN_W'(i_lease[i].g_in[SIDE_W]) + GIN_W'(i_lease[i].g_in[SIDE_E]);
      g_out_sum = GIN_W'(i_lease[i].g_out[SIDE_W]) + GIN_W'(i_lease[i].g_out[SIDE_E]);
      eff_model = $signed(SUM_W'(i_alloc[i])) + $signed(SUM_W'(g_in_sum)) -
          $signed(SUM_W'(g_out_sum));
      if (eff_model < 0) eff_clamped = '0;
      else if (eff_model > $signed(SUM_W'({POWER_W{1'b1}}))) eff_clamped = '1;
      else eff_clamped = power_t'(eff_model);
      ok_h_lease[i] = i_delta[i] == (GIN_W + 1)'({1'b0, g_in_sum} - {1'b0, g_out_sum}) &&
          i_eff[i] == eff_clamped && (i_synced[i] || i_lease[i] == '0);
    end

    for (int d = 0; d < N_DIR; d++) begin
      link_amt_t amount;
      logic      sent;
      span_t     span;

      amount = dgrant_amt_r[d];
      sent   = dgrant_sent_r[d];
      span   = span_r[BORROWER[d]];
      if (!sent && amount != '0) ok_h_hist = 1'b0;
      if (sent && !drst_seen_r[d] && !i_synced[LENDER[d]]) ok_h_hist = 1'b0;
      ok_h_gin[d] = !i_active[BORROWER[d]] || i_g_in_pend[BORROWER[d]][BORROWER_SIDE[d]] <= amount;

      // A GRANT p cycles down the link toward a synced borrower left the lender p cycles ago,
      // or before the borrower's exchange began, and then it leaves the link before any grant
      // window.
      for (int p = 1; p <= LINK_STAGES + 1; p++) begin
        link_msg_t msg;

        msg = (p <= LINK_STAGES) ? i_stage[d][p] : i_link_in[BORROWER[d]][BORROWER_SIDE[d]];
        if (i_synced[BORROWER[d]] && msg.valid && msg.kind == LINK_GRANT &&
            span > span_t'(p) && !(span == SPAN_GRANT + span_t'(p) && sent && msg.amount == amount))
          ok_h_gin[d] = 1'b0;
      end
    end

    // Two synced units share a sync that both saw, and from it one schedule.
    ok_h_common = !(i_synced[INST_A] && i_synced[INST_B]) || common_r;
    if (common_r) begin
      if (span_r[INST_A] != span_r[INST_B] || tick_count_r[INST_A] != tick_count_r[INST_B])
        ok_h_common = 1'b0;
      if (span_r[INST_A] != '0 &&
          (xchg_tag_r[INST_A] != xchg_tag_r[INST_B] || rst_seen_r != '0 || drst_seen_r != '0))
        ok_h_common = 1'b0;
      for (int d = 0; d < N_DIR; d++) begin
        if (span_r[INST_A] != '0 &&
            (dgrant_sent_r[d] != grant_sent_r[LENDER[d]][LENDER_SIDE[d]] ||
             dgrant_amt_r[d] != grant_amt_r[LENDER[d]][LENDER_SIDE[d]]))
          ok_h_common = 1'b0;
        if (!lost_r[d] && i_lease[BORROWER[d]].g_in[BORROWER_SIDE[d]] != '0 &&
            (lost_out_r[d] || sent_in_r[d] != sent_out_r[d]))
          ok_h_common = 1'b0;
      end
    end
  end

  // REACHABILITY
  logic [N_DIR-1:0] cv_lease;
  logic [N_DIR-1:0] cv_lost_lease;
  logic             cv_excess;

  always_comb begin
    for (int d = 0; d < N_DIR; d++) begin
      cv_lease[d]      = i_lease[BORROWER[d]].g_in[BORROWER_SIDE[d]] != '0;
      cv_lost_lease[d] = cv_lease[d] && lost_r[d] && i_rst_n[LENDER[d]];
    end
    cv_excess = cv_lost_lease != '0 &&
        sum_t'(i_eff[INST_A]) + sum_t'(i_eff[INST_B]) > sum_t'(i_alloc[INST_A]) + sum_t'(i_alloc[INST_B]);
  end

`ifdef FORMAL
  // FORMAL FORM
  always @(posedge i_clk) begin
    if (!chk_rst && alive_r) begin
      h_active : assert (&ok_h_active);
      h_tick : assert (&ok_h_tick);
      h_sent : assert (&ok_h_sent);
      h_idle : assert (&ok_h_idle);
      h_lease : assert (&ok_h_lease);
      h_gin : assert (&ok_h_gin);
      h_hist : assert (ok_h_hist);
      h_common : assert (ok_h_common);
      f_gin_sent_ab : assert (ok_gin_sent[DIR_AB]);
      f_gin_sent_ba : assert (ok_gin_sent[DIR_BA]);
      f_gout_sent_ab : assert (ok_gout_sent[DIR_AB]);
      f_gout_sent_ba : assert (ok_gout_sent[DIR_BA]);
      f_no_double_ab : assert (ok_no_double[DIR_AB]);
      f_no_double_ba : assert (ok_no_double[DIR_BA]);
      f_unit_term : assert (&ok_unit_term);
      f_dir_term : assert (&ok_dir_term);
      f_conserve : assert (ok_conserve);
      f_req_cycle : assert (&ok_req_cycle);
      f_grant_cycle : assert (&ok_grant_cycle);
      f_one_msg : assert (&ok_one_msg);
      f_msg_tag : assert (&ok_msg_tag);
      f_req_or_grant : assert (&ok_req_or_grant);
    end
  end

  always @(posedge i_clk) begin
    if (!chk_rst && alive_r) begin
      c_lease_ab : cover (cv_lease[DIR_AB]);
      c_lease_ba : cover (cv_lease[DIR_BA]);
      c_lost_lease_ab : cover (cv_lost_lease[DIR_AB]);
      c_lost_lease_ba : cover (cv_lost_lease[DIR_BA]);
      c_excess : cover (cv_excess);
    end
  end
`else
  // SIMULATION FORM
  a_helpers :
  assert property (@(posedge i_clk) disable iff (chk_rst)
      alive_r |-> &ok_h_active && &ok_h_tick && &ok_h_sent && &ok_h_idle && &ok_h_lease &&
      &ok_h_gin && ok_h_hist && ok_h_common)
  else $error("borrow pair check: unit exchange state out of step with the checker");

  a_gin_sent :
  assert property (@(posedge i_clk) disable iff (chk_rst) alive_r |-> &ok_gin_sent)
  else $error("borrow pair check: G_in above the GRANT sent for this lease");

  a_gout_sent :
  assert property (@(posedge i_clk) disable iff (chk_rst) alive_r |-> &ok_gout_sent)
  else $error("borrow pair check: G_out differs from the GRANT sent for this lease");

  a_no_double :
  assert property (@(posedge i_clk) disable iff (chk_rst) alive_r |-> &ok_no_double)
  else $error("borrow pair check: G_in above the lender's G_out");

  a_conserve :
  assert property (@(posedge i_clk) disable iff (chk_rst)
      alive_r |-> ok_conserve && ok_conserve_sum && &ok_unit_term && &ok_dir_term)
  else $error("borrow pair check: sum of E above the allocations and allowed excess");

  a_req_cycle :
  assert property (@(posedge i_clk) disable iff (chk_rst) alive_r |-> &ok_req_cycle)
  else $error("borrow pair check: REQ outside cycle T-64 of an exchange");

  a_grant_cycle :
  assert property (@(posedge i_clk) disable iff (chk_rst) alive_r |-> &ok_grant_cycle)
  else $error("borrow pair check: GRANT outside cycle T-48 of an exchange");

  a_one_msg :
  assert property (@(posedge i_clk) disable iff (chk_rst) alive_r |-> &ok_one_msg)
  else $error("borrow pair check: second message of one kind on a side in an exchange");

  a_msg_tag :
  assert property (@(posedge i_clk) disable iff (chk_rst) alive_r |-> &ok_msg_tag)
  else $error("borrow pair check: message without the exchange's tag");

  a_req_or_grant :
  assert property (@(posedge i_clk) disable iff (chk_rst) alive_r |-> &ok_req_or_grant)
  else $error("borrow pair check: REQ and GRANT from one unit in an exchange");

  c_lease_ab :
  cover property (@(posedge i_clk) disable iff (chk_rst) cv_lease[DIR_AB]);

  c_lease_ba :
  cover property (@(posedge i_clk) disable iff (chk_rst) cv_lease[DIR_BA]);

  c_lost_lease :
  cover property (@(posedge i_clk) disable iff (chk_rst) cv_lost_lease != '0);

  c_excess :
  cover property (@(posedge i_clk) disable iff (chk_rst) cv_excess);
`endif

endmodule
