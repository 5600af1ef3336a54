// Slot chain, boundary and window spacing checks, bound into alb_sched.
module alb_sched_check
  import alb_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_gsync,
    input logic [               SLOT_CMD:0] o_slot,
    input logic                             o_win_start,
    input logic                             aligned_r,
    input logic [  $clog2(GRID_CYCLES)-1:0] grid_cnt_r,
    input logic                             grid_step_r,
    input logic                             bnd_r,
    input logic [$clog2(WINDOW_CYCLES)-1:0] win_cnt_r,
    input logic                             win_start_r
);

  localparam int unsigned AGE_W = 11;

  typedef logic [AGE_W-1:0] age_t;

  localparam age_t GRID_AGE = age_t'(GRID_CYCLES);
  localparam age_t WINDOW_AGE = age_t'(WINDOW_CYCLES);
  localparam age_t CMD_AGE = age_t'(SLOT_CMD);

  // CYCLES SINCE THE LATEST BOUNDARY, GRID STEP AND WINDOW START
  // Each saturates, so all ones means none since reset.
  age_t bnd_age_r;
  age_t grid_age_r;
  age_t win_age_r;
  logic alive_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bnd_age_r  <= '1;
      grid_age_r <= '1;
      win_age_r  <= '1;
      alive_r    <= 1'b0;
    end else begin
      alive_r <= 1'b1;
      if (o_slot[0]) bnd_age_r <= age_t'(1);
      else if (bnd_age_r != '1) bnd_age_r <= bnd_age_r + 1'b1;
      if (grid_step_r || o_slot[0]) grid_age_r <= age_t'(1);
      else if (grid_age_r != '1) grid_age_r <= grid_age_r + 1'b1;
      if (o_win_start) win_age_r <= age_t'(1);
      else if (win_age_r != '1) win_age_r <= win_age_r + 1'b1;
    end
  end

  age_t                bnd_age;
  logic [SLOT_CMD-1:1] chain_bits;
  logic                chain_follows;  // slots 1 to 15 follow the age of the latest boundary

  assign bnd_age    = o_slot[0] ? '0 : bnd_age_r;
  assign chain_bits = o_slot[SLOT_CMD-1:1];

  always_comb begin
    chain_follows = 1'b1;
    for (int unsigned k = 1; k < SLOT_CMD; k++) begin
      if (o_slot[k] != (bnd_age == age_t'(k))) chain_follows = 1'b0;
    end
  end

  // PROPERTIES
  // The ones before ok_slot_onehot tie the ages to the unit's counters and let induction close.
  logic ok_idle;
  logic ok_grid_age;
  logic ok_grid_cnt;
  logic ok_grid_step;
  logic ok_win_age;
  logic ok_win_cnt;
  logic ok_win_start;
  logic ok_bnd_grid;
  logic ok_bnd_age;
  logic ok_slot_onehot;
  logic ok_slot_chain;
  logic ok_chain_reaches_16;
  logic ok_slot16_from_bnd;
  logic ok_bnd_spacing;
  logic ok_win_spacing;

  always_comb begin
    ok_idle = aligned_r || (bnd_age_r == '1 && grid_age_r == '1 && win_age_r == '1 &&
                            !grid_step_r && !bnd_r && !win_start_r);
    ok_grid_age = !aligned_r || grid_age_r <= GRID_AGE;
    ok_grid_cnt = !aligned_r || grid_age_r == GRID_AGE ||
        age_t'(grid_cnt_r) + grid_age_r == GRID_AGE - 1'b1;
    ok_grid_step = !aligned_r || grid_step_r == (grid_age_r == GRID_AGE);
    ok_win_age = !aligned_r || win_age_r <= WINDOW_AGE;
    ok_win_cnt = !aligned_r || win_age_r == WINDOW_AGE ||
        age_t'(win_cnt_r) + win_age_r == WINDOW_AGE - 1'b1;
    ok_win_start = !aligned_r || win_start_r == (win_age_r == WINDOW_AGE);
    ok_bnd_grid = !bnd_r || grid_step_r;
    ok_bnd_age = bnd_age_r >= grid_age_r;

    ok_slot_onehot = (chain_bits & (chain_bits - 1'b1)) == '0;
    ok_slot_chain = !alive_r || chain_follows;
    ok_chain_reaches_16 = !alive_r || bnd_age != CMD_AGE || o_slot[SLOT_CMD];
    ok_slot16_from_bnd = !alive_r || !o_slot[SLOT_CMD] || bnd_age == CMD_AGE || bnd_age == '0;
    ok_bnd_spacing = !o_slot[0] || bnd_age_r >= GRID_AGE || i_gsync;
    ok_win_spacing = win_age_r == '1 ||
        (o_win_start ? win_age_r == WINDOW_AGE : win_age_r < WINDOW_AGE);
  end

`ifdef FORMAL
  // FORMAL FORM
  always @(posedge i_clk) begin
    if (i_rst_n && alive_r) begin
      h_idle : assert (ok_idle);
      h_grid_age : assert (ok_grid_age);
      h_grid_cnt : assert (ok_grid_cnt);
      h_grid_step : assert (ok_grid_step);
      h_win_age : assert (ok_win_age);
      h_win_cnt : assert (ok_win_cnt);
      h_win_start : assert (ok_win_start);
      h_bnd_grid : assert (ok_bnd_grid);
      h_bnd_age : assert (ok_bnd_age);
      f_slot_onehot : assert (ok_slot_onehot);
      f_slot_chain : assert (ok_slot_chain);
      f_chain_reaches_16 : assert (ok_chain_reaches_16);
      f_slot16_from_bnd : assert (ok_slot16_from_bnd);
      f_bnd_spacing : assert (ok_bnd_spacing);
      f_win_spacing : assert (ok_win_spacing);
    end
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (i_rst_n && alive_r) begin
      c_slot16 : cover (o_slot[SLOT_CMD]);
      c_restart : cover (o_slot[0] && bnd_age_r > '0 && bnd_age_r < CMD_AGE);
    end
  end
`else
  // SIMULATION FORM
  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> ok_idle)
  else $error("sched check: activity before alignment");

  a_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alive_r |-> ok_grid_age && ok_grid_cnt && ok_grid_step)
  else $error("sched check: grid counter out of step with the grid age");

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alive_r |-> ok_win_age && ok_win_cnt && ok_win_start)
  else $error("sched check: window counter out of step with the window age");

  a_bnd_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> ok_bnd_grid && ok_bnd_age)
  else $error("sched check: boundary off a grid step");

  a_slot_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> ok_slot_onehot)
  else $error("sched check: more than one of slots 1 to 15 active");

  a_slot_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> ok_slot_chain)
  else $error("sched check: slots 1 to 15 do not follow the latest boundary");

  a_chain_reaches_16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> ok_chain_reaches_16)
  else $error("sched check: slot 16 missing 16 cycles after a boundary");

  a_slot16_from_bnd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> ok_slot16_from_bnd)
  else $error("sched check: slot 16 without a boundary 16 cycles earlier");

  a_bnd_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> ok_bnd_spacing)
  else $error("sched check: boundary less than one grid step after the last without a sync");

  a_win_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> ok_win_spacing)
  else $error("sched check: window start not 400 cycles after the last one");
`endif

endmodule
