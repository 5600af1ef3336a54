// Timebase alignment, decision boundaries and the slot chain.
module alb_sched
  import alb_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_gsync,
    input  logic                i_free_start,
    input  logic [PERIOD_W-1:0] i_period_shadow,
    output logic                o_aligned,
    output logic [PERIOD_W-1:0] o_period_act,
    output logic [  SLOT_CMD:0] o_slot,
    output logic                o_slot_period,
    output logic                o_slot_cap,
    output logic                o_win_start,
    output logic                o_xchg,
    output logic                o_restart,
    output evt_t                o_evt,
    output logic                o_sts_resync
);

  localparam int unsigned GRID_CNT_W = $clog2(GRID_CYCLES);
  localparam int unsigned WIN_CNT_W = $clog2(WINDOW_CYCLES);
  localparam int unsigned CAP_CNT_W = $clog2(CAP_TICK_STEPS);
  localparam int unsigned SLOT_KEEP = SLOT_CMD;  // first bit that survives a restart

  localparam logic [GRID_CNT_W-1:0] GRID_RELOAD = GRID_CNT_W'(GRID_CYCLES - 2);
  localparam logic [WIN_CNT_W-1:0] WIN_RELOAD = WIN_CNT_W'(WINDOW_CYCLES - 2);
  localparam logic [CAP_CNT_W-1:0] CAP_RELOAD = CAP_CNT_W'(CAP_TICK_STEPS - 1);
  localparam logic [GRID_CNT_W-1:0] XCHG_CNT = GRID_CNT_W'(XCHG_SAMPLE - 1);

  // STATE
  logic                  aligned_r;
  logic [  PERIOD_W-1:0] period_act_r;
  logic [GRID_CNT_W-1:0] grid_cnt_r;
  logic [  PERIOD_W-1:0] period_left_r;  // grid steps to skip before the next period boundary
  logic [ CAP_CNT_W-1:0] cap_left_r;
  logic                  grid_step_r;
  logic                  period_hit_r;
  logic                  cap_hit_r;
  logic                  bnd_r;
  logic                  kind_period_r;
  logic                  kind_cap_r;
  logic [    SLOT_CMD:1] slot_r;
  logic [ WIN_CNT_W-1:0] win_cnt_r;
  logic                  win_start_r;
  logic                  resync_r;

  logic                  sync_start;
  logic                  all_kinds;
  logic                  restart;
  logic                  sync_bnd;
  logic                  grid_now;
  logic                  period_now;
  logic                  cap_now;
  logic                  bnd_now;
  logic                  win_now;
  logic                  xchg;
  logic [  PERIOD_W-1:0] period_load;

  logic [GRID_CNT_W-1:0] grid_cnt_nxt;
  logic [  PERIOD_W-1:0] period_left_nxt;
  logic [ CAP_CNT_W-1:0] cap_left_nxt;
  logic                  grid_step_nxt;
  logic                  period_hit_nxt;
  logic                  cap_hit_nxt;
  logic [ WIN_CNT_W-1:0] win_cnt_nxt;
  logic                  win_start_nxt;

  // SYNC CLASSIFICATION
  // A sync on a cycle that is a grid step, period boundary and cap tick at once is already
  // on the grid and only refreshes PERIOD. Any other sync after alignment restarts.
  assign sync_start = !aligned_r && (i_gsync || i_free_start);
  assign all_kinds = grid_step_r && period_hit_r && cap_hit_r;
  assign restart = aligned_r && i_gsync && !all_kinds;
  assign sync_bnd = sync_start || restart;

  assign grid_now = grid_step_r || sync_bnd;
  assign period_now = period_hit_r || sync_bnd;
  assign cap_now = cap_hit_r || sync_bnd;
  assign bnd_now = bnd_r || sync_bnd;
  assign win_now = win_start_r || sync_start;

  assign period_load = i_gsync ? i_period_shadow : period_act_r;

  // EXCHANGE STROBE
  // The grid counter reads 0 in the cycle before a grid step, so it reads 65 in cycle T-66
  // of the next cap tick T. A restart in this cycle moves T, so it suppresses the strobe.
  assign xchg = aligned_r && !restart && (grid_cnt_r == XCHG_CNT) && (cap_left_r == '0);

  // GRID, PERIOD AND CAP COUNTERS
  always_comb begin
    grid_cnt_nxt    = grid_now ? GRID_RELOAD : grid_cnt_r - 1'b1;
    period_left_nxt = period_left_r;
    cap_left_nxt    = cap_left_r;
    if (grid_now) begin
      period_left_nxt = period_now ? period_load - 1'b1 : period_left_r - 1'b1;
      cap_left_nxt    = cap_now ? CAP_RELOAD : cap_left_r - 1'b1;
    end

    grid_step_nxt  = aligned_r && !grid_now && (grid_cnt_r == '0);
    period_hit_nxt = grid_step_nxt && (period_left_r == '0);
    cap_hit_nxt    = grid_step_nxt && (cap_left_r == '0);
  end

  // WINDOW GRID
  always_comb begin
    win_cnt_nxt   = win_now ? WIN_RELOAD : win_cnt_r - 1'b1;
    win_start_nxt = aligned_r && !win_now && (win_cnt_r == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aligned_r     <= 1'b0;
      period_act_r  <= PERIOD_W'(PERIOD_DEFAULT);
      grid_cnt_r    <= '0;
      period_left_r <= '0;
      cap_left_r    <= '0;
      grid_step_r   <= 1'b0;
      period_hit_r  <= 1'b0;
      cap_hit_r     <= 1'b0;
      bnd_r         <= 1'b0;
      kind_period_r <= 1'b0;
      kind_cap_r    <= 1'b0;
      win_cnt_r     <= '0;
      win_start_r   <= 1'b0;
      resync_r      <= 1'b0;
    end else begin
      if (sync_start) begin
        aligned_r <= 1'b1;
      end
      if (i_gsync) begin
        period_act_r <= i_period_shadow;
      end

      if (aligned_r || sync_start) begin
        grid_cnt_r    <= grid_cnt_nxt;
        period_left_r <= period_left_nxt;
        cap_left_r    <= cap_left_nxt;
        win_cnt_r     <= win_cnt_nxt;
      end
      grid_step_r  <= grid_step_nxt;
      period_hit_r <= period_hit_nxt;
      cap_hit_r    <= cap_hit_nxt;
      bnd_r        <= period_hit_nxt || cap_hit_nxt;
      win_start_r  <= win_start_nxt;

      if (bnd_now) begin
        kind_period_r <= period_now;
        kind_cap_r    <= cap_now;
      end

      resync_r <= restart;
    end
  end

  // SLOT CHAIN
  // A restart masks the rest of an abandoned schedule in its own cycle and clears it. The
  // command slot of an earlier decision already loaded still runs out.
  always_comb begin
    o_slot                     = '0;
    o_slot[0]                  = bnd_now;
    o_slot[SLOT_KEEP-1:1]      = restart ? '0 : slot_r[SLOT_KEEP-1:1];
    o_slot[SLOT_CMD:SLOT_KEEP] = slot_r[SLOT_CMD:SLOT_KEEP];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= o_slot[SLOT_CMD-1:0];
    end
  end

  // OUTPUTS
  assign o_aligned     = aligned_r;
  assign o_period_act  = period_act_r;
  assign o_slot_period = bnd_now ? period_now : kind_period_r;
  assign o_slot_cap    = bnd_now ? cap_now : kind_cap_r;
  assign o_win_start   = win_now;
  assign o_xchg        = xchg;
  assign o_restart     = restart;
  assign o_sts_resync  = resync_r;

  always_comb begin
    o_evt       = '0;
    o_evt.valid = resync_r;
    o_evt.code  = EVT_RESYNC;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned GAP_W = 12;

  logic [GAP_W-1:0] bnd_gap_q;
  logic [GAP_W-1:0] win_gap_q;
  logic             win_seen_q;
  logic             xchg_wait_q;
  logic [GAP_W-1:0] xchg_left_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bnd_gap_q   <= '1;
      win_gap_q   <= '0;
      win_seen_q  <= 1'b0;
      xchg_wait_q <= 1'b0;
      xchg_left_q <= '0;
    end else begin
      if (o_slot[0]) begin
        bnd_gap_q <= GAP_W'(1);
      end else if (bnd_gap_q != '1) begin
        bnd_gap_q <= bnd_gap_q + 1'b1;
      end
      if (o_win_start) begin
        win_gap_q  <= GAP_W'(1);
        win_seen_q <= 1'b1;
      end else if (win_seen_q) begin
        win_gap_q <= win_gap_q + 1'b1;
      end
      if (o_xchg) begin
        xchg_wait_q <= 1'b1;
        xchg_left_q <= GAP_W'(XCHG_SAMPLE - 1);
      end else if (restart || (xchg_wait_q && xchg_left_q == '0)) begin
        xchg_wait_q <= 1'b0;
      end else if (xchg_wait_q) begin
        xchg_left_q <= xchg_left_q - 1'b1;
      end
    end
  end

  a_bnd_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot[0] && !sync_bnd |-> bnd_gap_q >= GAP_W'(GRID_CYCLES))
  else $error("decision boundaries closer than one grid step");

  a_slot_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_slot[SLOT_KEEP-1:1]))
  else $error("more than one of slots 1 to 15 active");

  a_win_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_seen_q |-> (o_win_start ? win_gap_q == GAP_W'(WINDOW_CYCLES)
                                  : win_gap_q < GAP_W'(WINDOW_CYCLES)))
  else $error("estimator window start not 400 cycles after the last one");

  a_xchg_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xchg |-> !o_restart)
  else $error("exchange strobe in a restart cycle");

  a_xchg_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xchg_wait_q && !restart |-> (xchg_left_q == '0) == (o_slot[0] && o_slot_cap))
  else $error("cap tick not exactly 66 cycles after the exchange strobe");

  a_xchg_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xchg_wait_q && !restart && xchg_left_q != '0 |-> !o_xchg)
  else $error("second exchange strobe before its cap tick");

  a_period_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gsync |-> i_period_shadow >= PERIOD_W'(PERIOD_MIN)
               && i_period_shadow <= PERIOD_W'(PERIOD_MAX))
  else $error("PERIOD outside 1 to 64 at a sync");
`endif

endmodule
