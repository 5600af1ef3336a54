// Trim bounds, hold-off and rise judge, built from the unit's ports alone.
module alb_trim_check
  import alb_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input trim_cfg_t    i_cfg,
    input droop_level_t i_droop_level,
    input logic         i_win_start,
    input logic         i_slot_bnd,
    input logic         i_slot_cap,
    input logic         i_slot_cmd,
    input trim_seq_t    i_seq,
    input trim_vec_t    o_trim,
    input trim_stat_t   o_stat,
    input evt_t         o_evt
);

  localparam int unsigned FIRST_ACTIVE = 2;

  // BOUND OF EVERY STATE
  trim_vec_t bound;

  always_comb begin
    for (int unsigned k = 0; k < N_PSTATE; k++) begin
      if (k < FIRST_ACTIVE || i_seq.vid[k] < i_cfg.vid_min) bound[k] = '0;
      else if (i_seq.vid[k] - i_cfg.vid_min >= vid_t'(i_cfg.max)) bound[k] = i_cfg.max;
      else bound[k] = trim_t'(i_seq.vid[k] - i_cfg.vid_min);
    end
  end

  // OWN HOLD-OFF COUNT
  droop_level_t                   level_q;
  logic                           backoff;
  logic         [TRIM_HOLD_W-1:0] hold_r;

  assign backoff = i_cfg.en && i_droop_level > level_q && i_seq.target >= pstate_t'(FIRST_ACTIVE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_q <= '0;
      hold_r  <= '0;
    end else begin
      level_q <= i_droop_level;
      if (!i_cfg.en) hold_r <= '0;
      else if (backoff) hold_r <= i_cfg.holdoff;
      else if (i_win_start && hold_r != '0) hold_r <= hold_r - 1'b1;
    end
  end

  // CAP TICK
  logic kind_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) kind_r <= 1'b0;
    else if (i_slot_bnd) kind_r <= i_slot_cap;
  end

  // CYCLE BEFORE
  // Inputs of the cycle before, against which the outputs of this cycle are judged.
  trim_vec_t                   trim_q;
  trim_vec_t                   bound_q;
  logic                        en_q;
  logic                        tick_q;
  logic                        level_zero_q;
  logic                        logged_q;
  logic      [ EVT_DATA_W-1:0] data_q;
  logic      [TRIM_HOLD_W-1:0] hold_q;
  logic                        alive_r;

  always_ff @(posedge i_clk) begin
    alive_r      <= i_rst_n;
    trim_q       <= o_trim;
    bound_q      <= bound;
    en_q         <= i_cfg.en;
    tick_q       <= i_slot_cmd && kind_r;
    level_zero_q <= i_droop_level == '0;
    logged_q     <= backoff && hold_r == '0;
    data_q       <= EVT_DATA_W'({i_seq.target, 2'b00, i_droop_level});
    hold_q       <= o_stat.holdoff;
  end

  // PROPERTIES
  // The first cycle of a run precedes every reset edge, so nothing is compared in it. The
  // testbench and the proof harness both hold reset in that cycle.
  logic first_r = 1'b1;
  logic judged;
  logic ok_bound;
  logic ok_disabled;
  logic ok_holdoff;
  logic ok_rise_step;
  logic ok_rise_tick;
  logic ok_rise_holdoff;
  logic ok_rise_droop;
  logic ok_event;
  logic rise;

  always @(posedge i_clk) first_r <= 1'b0;

  assign judged = !first_r && i_rst_n && alive_r;

  always_comb begin
    ok_bound = 1'b1;
    ok_disabled = 1'b1;
    ok_rise_step = 1'b1;
    rise = 1'b0;
    for (int unsigned k = 0; k < N_PSTATE; k++) begin
      if (o_trim[k] > bound_q[k]) ok_bound = 1'b0;
      if (!en_q && o_trim[k] != '0) ok_disabled = 1'b0;
      if (o_trim[k] > trim_q[k]) begin
        rise = 1'b1;
        if (o_trim[k] != trim_q[k] + 1'b1) ok_rise_step = 1'b0;
      end
    end
    ok_bound = !judged || ok_bound;
    ok_disabled = !judged || ok_disabled;
    ok_rise_step = !judged || ok_rise_step;
    ok_holdoff = first_r || !i_rst_n || o_stat.holdoff == hold_r;
    ok_rise_tick = !judged || !rise || tick_q;
    // Judged on the port's count, which ok_holdoff ties to the own count
    ok_rise_holdoff = !judged || !rise || hold_q == '0;
    ok_rise_droop = !judged || !rise || level_zero_q;
    ok_event        = !judged || (o_evt.valid == logged_q &&
        (!o_evt.valid || (o_evt.code == EVT_TRIM_BACKOFF && o_evt.data == data_q)));
  end

`ifdef FORMAL
  // FORMAL FORM
  always @(posedge i_clk) begin
    f_bound : assert (ok_bound);
    f_disabled : assert (ok_disabled);
    f_holdoff : assert (ok_holdoff);
    f_rise_step : assert (ok_rise_step);
    f_rise_tick : assert (ok_rise_tick);
    f_rise_holdoff : assert (ok_rise_holdoff);
    f_rise_droop : assert (ok_rise_droop);
    f_event : assert (ok_event);
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (judged) begin
      c_rise : cover (rise);
      c_logged : cover (o_evt.valid);
      c_unlogged : cover (backoff && hold_r != '0);
      c_trim_two : cover (o_trim[FIRST_ACTIVE] == trim_t'(2));
    end
  end
`else
  // SIMULATION FORM
  a_bound :
  assert property (@(posedge i_clk) ok_bound)
  else $error("trim check: a trim above the bound of the cycle before");

  a_disabled :
  assert property (@(posedge i_clk) ok_disabled)
  else $error("trim check: a trim above 0 after a cycle with TRIM_EN clear");

  a_holdoff :
  assert property (@(posedge i_clk) ok_holdoff)
  else $error("trim check: hold-off count %0d, expected %0d", o_stat.holdoff, hold_r);

  a_rise_step :
  assert property (@(posedge i_clk) ok_rise_step)
  else $error("trim check: a trim rose by more than one");

  a_rise_tick :
  assert property (@(posedge i_clk) ok_rise_tick)
  else $error("trim check: a rise away from B+17 of a cap tick");

  a_rise_holdoff :
  assert property (@(posedge i_clk) ok_rise_holdoff)
  else $error("trim check: a rise inside the hold-off");

  a_rise_droop :
  assert property (@(posedge i_clk) ok_rise_droop)
  else $error("trim check: a rise judged at droop level 1 or above");

  a_event :
  assert property (@(posedge i_clk) ok_event)
  else $error("trim check: TRIM_BACKOFF record out of step with the backoffs");

  // Counts of reached cases for the testbench's end-of-run check
  int unsigned seen_rise;
  int unsigned seen_logged;
  int unsigned seen_unlogged;
  int unsigned seen_fall;

  initial begin
    seen_rise     = 0;
    seen_logged   = 0;
    seen_unlogged = 0;
    seen_fall     = 0;
  end

  always @(posedge i_clk) begin
    if (judged) begin
      if (rise) seen_rise++;
      if (o_evt.valid) seen_logged++;
      if (backoff && hold_r != '0) seen_unlogged++;
      for (int unsigned k = 0; k < N_PSTATE; k++) begin
        if (o_trim[k] != '0 && o_trim[k] < trim_q[k] && en_q) seen_fall++;
      end
    end
  end
`endif

endmodule
