// Command register checks of the limit arbiter, bound into alb_arb.
module alb_arb_check
  import alb_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic    [  SLOT_CMD:0] i_slot,
    input pstate_t                o_cmd,
    input pstate_t                o_cmd_next,
    input logic    [REASON_W-1:0] o_cmd_reason,
    input logic                   o_cmd_emerg,
    input pstate_t [ N_LIMIT-1:0] ceil_r,
    input pstate_t                decision_r,
    input logic    [REASON_W-1:0] decision_reason_r
);

  localparam int unsigned SLOT_LOAD = SLOT_CMD - 1;

  typedef logic [REASON_W-1:0] reason_t;

  function automatic reason_t limit_code(input int unsigned index);
    case (index)
      LIM_BRAKE:    return RSN_BRAKE;
      LIM_TRIP:     return RSN_TRIP;
      LIM_DROOP:    return RSN_DROOP;
      LIM_ILIM:     return RSN_ILIM;
      LIM_THROTTLE: return RSN_THROTTLE;
      LIM_PEAK:     return RSN_PEAK;
      LIM_VMAX:     return RSN_VMAX;
      default:      return RSN_STALE;
    endcase
  endfunction

  // PREVIOUS CYCLE
  logic                  alive_r;
  pstate_t [N_LIMIT-1:0] ceil_q;
  pstate_t               cmd_q;
  pstate_t               cmd_next_q;
  reason_t               reason_q;
  logic                  load_q;
  pstate_t               decision_q;
  reason_t               decision_reason_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alive_r <= 1'b0;
    else alive_r <= 1'b1;
    ceil_q            <= ceil_r;
    cmd_q             <= o_cmd;
    cmd_next_q        <= o_cmd_next;
    reason_q          <= o_cmd_reason;
    load_q            <= i_slot[SLOT_LOAD];
    decision_q        <= decision_r;
    decision_reason_q <= decision_reason_r;
  end

  // REFERENCE COMMAND
  // Smallest ceiling of the previous cycle, the lower limit index wins a tie.
  pstate_t     base;
  pstate_t     lowest;
  int unsigned lowest_index;
  logic        binds;
  pstate_t     cmd_expect;
  reason_t     reason_expect;

  always_comb begin
    base = load_q ? decision_q : cmd_q;
    lowest = ceil_q[0];
    lowest_index = 0;
    for (int unsigned i = 1; i < N_LIMIT; i++) begin
      if (ceil_q[i] < lowest) begin
        lowest = ceil_q[i];
        lowest_index = i;
      end
    end
    binds = lowest < base;
    cmd_expect = binds ? lowest : base;
    if (binds) reason_expect = limit_code(lowest_index);
    else if (load_q) reason_expect = decision_reason_q;
    else reason_expect = reason_q;
  end

  // PROPERTIES
  logic ok_cmd_ceiling;
  logic ok_cmd_next;
  logic ok_rise_on_load;
  logic ok_cmd_min;
  logic ok_reason_limit;
  logic ok_reason;
  logic ok_emerg;

  always_comb begin
    ok_cmd_ceiling = 1'b1;
    for (int unsigned i = 0; i < N_LIMIT; i++) begin
      if (o_cmd > ceil_q[i]) ok_cmd_ceiling = 1'b0;
    end
    ok_cmd_ceiling  = !alive_r || ok_cmd_ceiling;
    ok_cmd_next     = !alive_r || o_cmd == cmd_next_q;
    ok_rise_on_load = !alive_r || o_cmd <= cmd_q || load_q;
    ok_cmd_min      = !alive_r || o_cmd == cmd_expect;
    ok_reason_limit = !alive_r || !binds || o_cmd_reason == reason_expect;
    ok_reason       = !alive_r || o_cmd_reason == reason_expect;
    ok_emerg        = !alive_r || o_cmd_emerg == (binds && o_cmd < cmd_q);
  end

`ifdef FORMAL
  // FORMAL FORM
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      f_cmd_ceiling : assert (ok_cmd_ceiling);
      f_cmd_next : assert (ok_cmd_next);
      f_rise_on_load : assert (ok_rise_on_load);
      f_cmd_min : assert (ok_cmd_min);
      f_reason_limit : assert (ok_reason_limit);
      f_reason : assert (ok_reason);
      f_emerg : assert (ok_emerg);
    end
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (i_rst_n && alive_r) begin
      c_limit_on_load : cover (binds && load_q);
      c_rise : cover (o_cmd > cmd_q);
      c_emerg : cover (o_cmd_emerg);
    end
  end
`else
  // SIMULATION FORM
  a_cmd_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_cmd_ceiling)
  else $error("arb check: command above a ceiling of the previous cycle");

  a_cmd_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_cmd_next)
  else $error("arb check: command differs from the previous next command");

  a_rise_on_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_rise_on_load)
  else $error("arb check: command rose without a load in the cycle before");

  a_cmd_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_cmd_min)
  else $error("arb check: command is not min(base, ceilings of the previous cycle)");

  a_reason_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_reason_limit)
  else $error("arb check: reason is not the code of the binding limit");

  a_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_reason)
  else $error("arb check: reason differs from the reference");

  a_emerg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_emerg)
  else $error("arb check: emergency flag differs from a binding lowering");
`endif

endmodule
