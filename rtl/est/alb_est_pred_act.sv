// Activity of every active P-state, its age, and the fill of stale states from the nearest fresh one.
module alb_est_pred_act
  import alb_pkg::*;
#(
    parameter int unsigned PICK_FIRST = 24  // i_start to the first pick of an active state
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,  // first step of the list
    input logic i_enter,  // a window enters at the list's window end
    input pstate_t i_state,  // its P-state
    input logic [ACT_W-1:0] i_act,  // its a_k
    input logic [EWMA_SHIFT_W-1:0] i_k_act,
    input logic i_block_end,  // the list's window ends a block
    input logic i_pick,  // take the activity of i_q
    input pstate_t i_q,
    input logic [ACT_W-1:0] i_fill,  // activity when no state is fresh
    output logic [ACT_W-1:0] o_act  // activity of the state picked last
);

  // WIDTHS AND CONSTANTS
  localparam int unsigned A_W = ACT_W + ACT_FRAC_W;  // 24.8
  localparam int unsigned N_ACTIVE = N_PSTATE - PSTATE_ACTIVE_MIN;
  localparam pstate_t ACTIVE_MIN = pstate_t'(PSTATE_ACTIVE_MIN);
  localparam pstate_t ACTIVE_MAX = pstate_t'(N_PSTATE - 1);

  typedef logic [PRED_AGE_W-1:0] age_t;

  localparam age_t AGE_FRESH = age_t'(PRED_FRESH);
  localparam age_t AGE_STALE = age_t'(PRED_FRESH + 1);

  // UPDATE STEPS
  // Counted from i_start. The band test is a subtract and a compare, so they take separate steps.
  localparam int unsigned UP_READ = 0;  // A[p] before the entry, freshness of p
  localparam int unsigned UP_DIFF = 1;  // EWMA difference, shifted
  localparam int unsigned UP_EWMA = 2;  // A[p] written, magnitude of the change
  localparam int unsigned UP_CMP = 3;  // change against the band
  localparam int unsigned UP_BAND = 4;  // other fresh states made stale
  localparam int unsigned UP_STAMP = 5;  // age of p cleared
  localparam int unsigned UP_BLOCK = 6;  // ages rise at a block end, the fill scan starts
  localparam int unsigned N_UPDATE = UP_BLOCK + 1;

  // ACTIVITIES AND AGES
  logic [N_PSTATE-1:PSTATE_ACTIVE_MIN][A_W-1:0] act_r;
  logic [N_PSTATE-1:PSTATE_ACTIVE_MIN] seen_r;  // a window has entered at the state
  age_t [N_PSTATE-1:PSTATE_ACTIVE_MIN] age_r;
  logic [N_PSTATE-1:0] fresh;

  // ENTRY
  logic [N_UPDATE-1:1] upd_r;
  logic [N_UPDATE-1:0] upd;
  logic [A_W-1:0] before_r;  // A[p] before the entry
  logic was_fresh_r;
  logic load_r;  // the first entry at p, or one at a stale p, loads A[p]
  logic signed [A_W:0] act_diff;
  logic signed [A_W:0] diff_r;
  logic [A_W:0] change_r;  // |A[p] after - A[p] before|
  logic [A_W-1:0] band_r;
  logic over_r;

  // FILL SCAN
  pstate_t scan_r;  // next state the scan looks at, or the fresh state it found
  logic scan_run_r;
  logic found_r;  // scan_r is the nearest fresh state above cur_r
  pstate_t cur_r;  // nearest fresh state at or below the states picked so far
  logic cur_ok_r;
  logic pick_fresh;
  pstate_t source;
  logic source_ok;
  /* verilator lint_off UNUSEDSIGNAL */  // the table takes no fraction bits
  logic [A_W-1:0] source_act;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ACT_W-1:0] act_q_r;

  function automatic logic [A_W-1:0] act_of(
      input logic [N_PSTATE-1:PSTATE_ACTIVE_MIN][A_W-1:0] acts, input pstate_t q);
    logic [A_W-1:0] value;
    value = '0;
    for (int unsigned s = PSTATE_ACTIVE_MIN; s < N_PSTATE; s++) begin
      if (q == pstate_t'(s)) value = acts[s];
    end
    return value;
  endfunction

  function automatic logic seen_of(input logic [N_PSTATE-1:PSTATE_ACTIVE_MIN] seen,
                                   input pstate_t q);
    logic value;
    value = 1'b0;
    for (int unsigned s = PSTATE_ACTIVE_MIN; s < N_PSTATE; s++) begin
      if (q == pstate_t'(s)) value = seen[s];
    end
    return value;
  endfunction

  // FRESH STATES
  always_comb begin
    fresh = '0;
    for (int unsigned q = PSTATE_ACTIVE_MIN; q < N_PSTATE; q++) fresh[q] = age_r[q] <= AGE_FRESH;
  end

  // UPDATE STROBES
  assign upd = {upd_r, i_start};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_r <= '0;
    end else begin
      upd_r <= upd[N_UPDATE-2:0];
    end
  end

  // EWMA OF THE ENTERING STATE
  // The difference is shifted arithmetically, which rounds toward minus infinity.
  assign act_diff = $signed({1'b0, i_act, ACT_FRAC_W'(0)}) - $signed({1'b0, before_r});

  always_ff @(posedge i_clk) begin
    if (upd[UP_READ]) begin
      before_r    <= act_of(act_r, i_state);
      was_fresh_r <= fresh[i_state];
      load_r      <= !seen_of(seen_r, i_state) || !fresh[i_state];
    end
    if (upd[UP_DIFF]) diff_r <= act_diff >>> i_k_act;
    if (upd[UP_EWMA]) begin
      change_r <= diff_r[A_W] ? unsigned'(-diff_r) : unsigned'(diff_r);
      band_r   <= before_r >> PRED_BAND_SHIFT;
    end
    if (upd[UP_CMP]) over_r <= change_r > (A_W + 1)'(band_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r  <= '0;
      seen_r <= '0;
    end else if (upd[UP_EWMA] && i_enter) begin
      for (int unsigned q = PSTATE_ACTIVE_MIN; q < N_PSTATE; q++) begin
        if (i_state == pstate_t'(q)) begin
          act_r[q]  <= load_r ? {i_act, ACT_FRAC_W'(0)} : before_r + diff_r[A_W-1:0];
          seen_r[q] <= 1'b1;
        end
      end
    end
  end

  // AGES
  // A load change ends the freshness of the other fresh states first, then the entering state
  // is stamped, then a block end ages every state that has not saturated.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned q = PSTATE_ACTIVE_MIN; q < N_PSTATE; q++) age_r[q] <= AGE_STALE;
    end else begin
      for (int unsigned q = PSTATE_ACTIVE_MIN; q < N_PSTATE; q++) begin
        if (upd[UP_BAND] && i_enter && was_fresh_r && over_r && fresh[q] &&
            i_state != pstate_t'(q)) begin
          age_r[q] <= AGE_STALE;
        end
        if (upd[UP_STAMP] && i_enter && i_state == pstate_t'(q)) age_r[q] <= '0;
        if (upd[UP_BLOCK] && i_block_end && age_r[q] != AGE_STALE) age_r[q] <= age_r[q] + 1'b1;
      end
    end
  end

  // FILL SCAN
  // The table walks the states upward. The scan looks one state a cycle for the next fresh state
  // above the latest fresh one picked and stops there. A state that is not fresh takes the nearer
  // of the two, the lower one on a tie. Six steps a state leave the scan far enough ahead that a
  // fresh state nearer than cur_r is always found before the pick.
  assign pick_fresh = i_pick && fresh[i_q];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r     <= ACTIVE_MIN;
      scan_run_r <= 1'b0;
      found_r    <= 1'b0;
      cur_r      <= ACTIVE_MIN;
      cur_ok_r   <= 1'b0;
    end else if (upd[UP_BLOCK]) begin
      scan_r     <= ACTIVE_MIN;
      scan_run_r <= 1'b1;
      found_r    <= 1'b0;
      cur_ok_r   <= 1'b0;
    end else if (pick_fresh) begin
      cur_r      <= i_q;
      cur_ok_r   <= 1'b1;
      found_r    <= 1'b0;
      scan_r     <= i_q + 1'b1;
      scan_run_r <= i_q != ACTIVE_MAX;
    end else if (scan_run_r && !found_r) begin
      if (fresh[scan_r]) found_r <= 1'b1;
      else if (scan_r == ACTIVE_MAX) scan_run_r <= 1'b0;
      else scan_r <= scan_r + 1'b1;
    end
  end

  always_comb begin
    source    = cur_r;
    source_ok = cur_ok_r;
    if (fresh[i_q]) begin
      source    = i_q;
      source_ok = 1'b1;
    end else if (found_r && (!cur_ok_r || (i_q - cur_r) > (scan_r - i_q))) begin
      source    = scan_r;
      source_ok = 1'b1;
    end
  end

  assign source_act = act_of(act_r, source);

  always_ff @(posedge i_clk) begin
    if (i_pick) act_q_r <= source_ok ? source_act[A_W-1:ACT_FRAC_W] : i_fill;
  end

  assign o_act = act_q_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  if (PICK_FIRST < N_UPDATE + N_ACTIVE) begin : g_scan_check
    $fatal(1, "fill scan does not reach the last state before the first pick");
  end

  logic [N_PSTATE-1:PSTATE_ACTIVE_MIN][A_W-1:0] act_q;
  age_t [N_PSTATE-1:PSTATE_ACTIVE_MIN] age_q;
  logic [N_UPDATE-1:0] upd_q;
  logic enter_q;
  pstate_t state_q;
  logic rst_q;

  always_ff @(posedge i_clk) begin
    act_q   <= act_r;
    age_q   <= age_r;
    upd_q   <= upd;
    enter_q <= i_enter;
    state_q <= i_state;
    rst_q   <= !i_rst_n;
  end

  a_enter_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_enter |->
      i_state >= ACTIVE_MIN)
  else $error("window entered at a state without an activity");

  a_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |upd[N_UPDATE-1:1] |->
      $stable(i_enter) && (!i_enter || ($stable(i_state) && $stable(i_act))) &&
      $stable(i_k_act) && $stable(i_block_end))
  else $error("entry inputs changed during the update steps");

  for (genvar q = PSTATE_ACTIVE_MIN; q < N_PSTATE; q++) begin : g_state
    a_age_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[q] <= AGE_STALE)
    else $error("age of P%0d is %0d, above FRESH + 1", q, age_r[q]);

    a_age_at_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[q] != age_q[q] |->
        rst_q || upd_q[UP_BAND] || upd_q[UP_STAMP] || upd_q[UP_BLOCK])
    else $error("age of P%0d changed outside the update steps of a window end", q);

    a_activity_own_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) act_r[q] != act_q[q] |->
        rst_q || (upd_q[UP_EWMA] && enter_q && state_q == pstate_t'(q)))
    else $error("activity of P%0d changed outside its own entry step", q);
  end

  // Any fresh state nearer than the latest fresh pick lies below scan_r when the scan still runs.
  a_scan_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick && i_q >= ACTIVE_MIN && !fresh[i_q] && !found_r && scan_run_r |->
      cur_ok_r && 32'(scan_r) >= 2 * 32'(i_q) - 32'(cur_r))
  else $error("fill of P%0d picked before the scan passed its nearer side", i_q);

  a_pick_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> !(|upd))
  else $error("table pick during the update steps");
`endif

endmodule
