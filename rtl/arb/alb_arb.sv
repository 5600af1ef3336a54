// Limit arbiter: thermal monitor, limit ceilings, decision value and the command register.
module alb_arb
  import alb_pkg::*;
#(
    parameter pstate_t BOOT_PSTATE = pstate_t'(BOOT_PSTATE_DEFAULT)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [    SLOT_CMD:0] i_slot,
    input  logic                           i_slot_period,
    input  logic                           i_win_start,
    input  arb_cfg_t                       i_cfg,
    input  pstate_table_t                  i_table,
    input  pstate_t                        i_prop,
    input  logic          [  REASON_W-1:0] i_prop_reason,
    input  logic          [THROTTLE_W-1:0] i_prop_throttle,
    input  pstate_t                        i_cap_ceil,
    input  logic                           i_therm_ack,
    input  temp_t                          i_therm_temp,
    input  logic                           i_reg_ilim,
    input  logic                           i_brake,
    input  droop_level_t                   i_droop_level,
    input  power_t                         i_p1us,
    input  logic                           i_est_result,
    output logic                           o_therm_req,
    output temp_t                          o_temp,
    output pstate_t                        o_cmd,
    output pstate_t                        o_cmd_next,
    output logic          [  REASON_W-1:0] o_cmd_reason,
    output logic                           o_cmd_emerg,
    output logic                           o_cmd_valid,
    output logic          [THROTTLE_W-1:0] o_issue_throttle,
    output logic          [   N_LIMIT-1:0] o_limit_active,
    output logic          [   N_LIMIT-1:0] o_limit_rise,
    output evt_t                           o_evt,
    output logic                           o_sts_therm_lost,
    output logic                           o_sts_emerg
);

  localparam pstate_t PSTATE_TOP = pstate_t'(N_PSTATE - 1);
  localparam int unsigned STALE_W = 4;
  localparam int unsigned SLOT_CAPPED = 10;
  localparam int unsigned SLOT_FLOORED = 11;
  localparam int unsigned SLOT_LOAD = SLOT_CMD - 1;

  typedef logic [REASON_W-1:0] reason_t;
  typedef logic [$clog2(N_LIMIT)-1:0] limit_index_t;

  localparam pstate_t [N_LIMIT-1:0] CEIL_NONE = '{default: PSTATE_TOP};

  function automatic reason_t limit_reason(input limit_index_t index);
    case (index)
      limit_index_t'(LIM_BRAKE):    return RSN_BRAKE;
      limit_index_t'(LIM_TRIP):     return RSN_TRIP;
      limit_index_t'(LIM_DROOP):    return RSN_DROOP;
      limit_index_t'(LIM_ILIM):     return RSN_ILIM;
      limit_index_t'(LIM_THROTTLE): return RSN_THROTTLE;
      limit_index_t'(LIM_PEAK):     return RSN_PEAK;
      limit_index_t'(LIM_VMAX):     return RSN_VMAX;
      default:                      return RSN_STALE;
    endcase
  endfunction

  // THERMAL MONITOR
  logic  therm_req_r;
  logic  therm_pend_r;
  logic  therm_lost_r;
  temp_t temp_r;
  logic  therm_accept;
  logic  therm_replace;

  assign therm_accept  = i_therm_ack && therm_pend_r;
  assign therm_replace = therm_req_r && therm_pend_r && !therm_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      therm_req_r  <= 1'b0;
      therm_pend_r <= 1'b0;
      therm_lost_r <= 1'b0;
      temp_r       <= '0;
    end else begin
      therm_req_r  <= i_win_start;
      therm_pend_r <= therm_req_r || (therm_pend_r && !therm_accept);
      therm_lost_r <= therm_replace;
      if (therm_accept) temp_r <= i_therm_temp;
    end
  end

  // TEMPERATURE LIMITS
  logic [TEMP_W:0] trip_low;
  logic [TEMP_W:0] throt_low;
  logic trip_nxt;
  logic throt_nxt;
  logic trip_r;
  logic throt_r;

  always_comb begin
    trip_low  = {1'b0, i_cfg.trip_temp} - {1'b0, i_cfg.therm_hyst};
    throt_low = {1'b0, i_cfg.throt_temp} - {1'b0, i_cfg.therm_hyst};
    trip_nxt  = trip_r;
    throt_nxt = throt_r;

    // A negative clear level means the limit only clears on reset
    if (therm_accept) begin
      if (i_therm_temp >= i_cfg.trip_temp) trip_nxt = 1'b1;
      else if (!trip_low[TEMP_W] && i_therm_temp < trip_low[TEMP_W-1:0]) trip_nxt = 1'b0;

      if (i_therm_temp >= i_cfg.throt_temp) throt_nxt = 1'b1;
      else if (!throt_low[TEMP_W] && i_therm_temp < throt_low[TEMP_W-1:0]) throt_nxt = 1'b0;
    end
  end

  // CURRENT LIMIT HOLD
  logic [15:0] ilim_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ilim_cnt_r <= '0;
    else if (i_reg_ilim) ilim_cnt_r <= i_cfg.ilim_hold;
    else if (ilim_cnt_r != '0) ilim_cnt_r <= ilim_cnt_r - 1'b1;
  end

  // PEAK POWER
  logic peak_nxt;
  logic peak_r;

  assign peak_nxt = i_est_result ? (i_p1us > i_cfg.peak_power) : peak_r;

  // VMAX CEILING
  pstate_t vmax_ceil;

  always_comb begin
    vmax_ceil = '0;
    for (int unsigned p = 0; p < N_PSTATE; p++) begin
      if (i_table[p].vid <= i_cfg.vmax) vmax_ceil = pstate_t'(p);
    end
  end

  // STALE SENSOR
  logic period_bnd;
  logic therm_seen_r;
  logic [STALE_W-1:0] stale_cnt_r;
  logic [STALE_W-1:0] stale_cnt_nxt;
  logic stale_nxt;

  assign period_bnd = i_slot[0] && i_slot_period;

  // An acknowledge in a boundary cycle counts toward the next boundary.
  always_comb begin
    stale_cnt_nxt = stale_cnt_r;
    if (therm_accept) stale_cnt_nxt = '0;
    else if (period_bnd && !therm_seen_r && stale_cnt_r != '1) stale_cnt_nxt = stale_cnt_r + 1'b1;
    stale_nxt = (i_cfg.stale_periods != '0) && (stale_cnt_nxt >= i_cfg.stale_periods);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      therm_seen_r <= 1'b0;
      stale_cnt_r  <= '0;
    end else begin
      if (therm_accept) therm_seen_r <= 1'b1;
      else if (period_bnd) therm_seen_r <= 1'b0;
      stale_cnt_r <= stale_cnt_nxt;
    end
  end

  // ACTIVE FLAGS AND CEILINGS
  logic [N_LIMIT-1:0] active_nxt;
  logic [N_LIMIT-1:0] active_r;
  logic [N_LIMIT-1:0] rise_nxt;
  pstate_t [N_LIMIT-1:0] ceil_nxt;
  pstate_t [N_LIMIT-1:0] ceil_r;
  pstate_t [N_LIMIT-1:0] limit_pstate;

  always_comb begin
    active_nxt                 = '0;
    active_nxt[LIM_BRAKE]      = i_brake;
    active_nxt[LIM_TRIP]       = trip_nxt;
    active_nxt[LIM_DROOP]      = i_droop_level == droop_level_t'(N_DROOP_LEVEL);
    active_nxt[LIM_ILIM]       = i_reg_ilim || (ilim_cnt_r != '0);
    active_nxt[LIM_THROTTLE]   = throt_nxt;
    active_nxt[LIM_PEAK]       = peak_nxt;
    active_nxt[LIM_VMAX]       = vmax_ceil != PSTATE_TOP;
    active_nxt[LIM_STALE]      = stale_nxt;

    limit_pstate               = '0;
    limit_pstate[LIM_BRAKE]    = i_cfg.brake_pstate;
    limit_pstate[LIM_TRIP]     = i_cfg.trip_pstate;
    limit_pstate[LIM_DROOP]    = i_cfg.droop_pstate;
    limit_pstate[LIM_ILIM]     = i_cfg.ilim_pstate;
    limit_pstate[LIM_THROTTLE] = i_cfg.throt_pstate;
    limit_pstate[LIM_PEAK]     = i_cfg.peak_pstate;
    limit_pstate[LIM_VMAX]     = vmax_ceil;
    limit_pstate[LIM_STALE]    = i_cfg.stale_pstate;

    for (int unsigned i = 0; i < N_LIMIT; i++) begin
      ceil_nxt[i] = active_nxt[i] ? limit_pstate[i] : PSTATE_TOP;
    end
    rise_nxt = active_nxt & ~active_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trip_r   <= 1'b0;
      throt_r  <= 1'b0;
      peak_r   <= 1'b0;
      active_r <= '0;
      ceil_r   <= CEIL_NONE;
    end else begin
      trip_r   <= trip_nxt;
      throt_r  <= throt_nxt;
      peak_r   <= peak_nxt;
      active_r <= active_nxt;
      ceil_r   <= ceil_nxt;
    end
  end

  // DECISION VALUE
  pstate_t capped_r;
  reason_t capped_reason_r;
  pstate_t decision_r;
  reason_t decision_reason_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capped_r          <= BOOT_PSTATE;
      capped_reason_r   <= RSN_BOOT;
      decision_r        <= BOOT_PSTATE;
      decision_reason_r <= RSN_BOOT;
    end else begin
      if (i_slot[SLOT_CAPPED]) begin
        if (i_cap_ceil < i_prop) begin
          capped_r        <= i_cap_ceil;
          capped_reason_r <= RSN_CAP;
        end else begin
          capped_r        <= i_prop;
          capped_reason_r <= i_prop_reason;
        end
      end
      if (i_slot[SLOT_FLOORED]) begin
        if (i_cfg.qos_floor > capped_r) begin
          decision_r        <= i_cfg.qos_floor;
          decision_reason_r <= RSN_FLOOR;
        end else begin
          decision_r        <= capped_r;
          decision_reason_r <= capped_reason_r;
        end
      end
    end
  end

  // LOWEST CEILING
  // Pairwise tree, the left operand wins a tie so that the lower limit
  // index keeps its priority.
  pstate_t [3:0] tree4_ceil;
  limit_index_t [3:0] tree4_index;
  pstate_t [1:0] tree2_ceil;
  limit_index_t [1:0] tree2_index;
  pstate_t lowest_ceil;
  limit_index_t lowest_index;

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      if (ceil_r[2*i+1] < ceil_r[2*i]) begin
        tree4_ceil[i]  = ceil_r[2*i+1];
        tree4_index[i] = limit_index_t'(2 * i + 1);
      end else begin
        tree4_ceil[i]  = ceil_r[2*i];
        tree4_index[i] = limit_index_t'(2 * i);
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (tree4_ceil[2*i+1] < tree4_ceil[2*i]) begin
        tree2_ceil[i]  = tree4_ceil[2*i+1];
        tree2_index[i] = tree4_index[2*i+1];
      end else begin
        tree2_ceil[i]  = tree4_ceil[2*i];
        tree2_index[i] = tree4_index[2*i];
      end
    end
    if (tree2_ceil[1] < tree2_ceil[0]) begin
      lowest_ceil  = tree2_ceil[1];
      lowest_index = tree2_index[1];
    end else begin
      lowest_ceil  = tree2_ceil[0];
      lowest_index = tree2_index[0];
    end
  end

  // COMMAND REGISTER
  pstate_t cmd_r;
  reason_t reason_r;
  logic emerg_r;
  logic valid_r;
  logic [THROTTLE_W-1:0] issue_r;

  logic load;
  pstate_t base;
  logic binds;
  pstate_t cmd_nxt;
  reason_t reason_nxt;
  logic emerg_nxt;

  always_comb begin
    load = i_slot[SLOT_LOAD];
    base = load ? decision_r : cmd_r;
    binds = lowest_ceil < base;
    cmd_nxt = binds ? lowest_ceil : base;
    if (binds) reason_nxt = limit_reason(lowest_index);
    else if (load) reason_nxt = decision_reason_r;
    else reason_nxt = reason_r;
    emerg_nxt = binds && (cmd_nxt < cmd_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r    <= BOOT_PSTATE;
      reason_r <= RSN_BOOT;
      emerg_r  <= 1'b0;
      valid_r  <= 1'b0;
      issue_r  <= '0;
    end else begin
      cmd_r    <= cmd_nxt;
      reason_r <= reason_nxt;
      emerg_r  <= emerg_nxt;
      valid_r  <= load || emerg_nxt;
      if (load) issue_r <= i_prop_throttle;
    end
  end

  // LIMIT EVENTS
  logic [N_LIMIT-1:0] rise_r;
  evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rise_r <= '0;
      evt_r  <= '0;
    end else begin
      rise_r      <= rise_nxt;
      evt_r.valid <= rise_nxt != '0;
      evt_r.code  <= EVT_LIMIT_ON;
      evt_r.data  <= {active_nxt, rise_nxt};
    end
  end

  // OUTPUTS
  assign o_therm_req      = therm_req_r;
  assign o_temp           = temp_r;
  assign o_cmd            = cmd_r;
  assign o_cmd_next       = cmd_nxt;
  assign o_cmd_reason     = reason_r;
  assign o_cmd_emerg      = emerg_r;
  assign o_cmd_valid      = valid_r;
  assign o_issue_throttle = issue_r;
  assign o_limit_active   = active_r;
  assign o_limit_rise     = rise_r;
  assign o_evt            = evt_r;
  assign o_sts_therm_lost = therm_lost_r;
  assign o_sts_emerg      = emerg_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic alive_r;
  logic [1:0] therm_outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r             <= 1'b0;
      therm_outstanding_r <= '0;
    end else begin
      alive_r <= 1'b1;
      therm_outstanding_r <= therm_outstanding_r + 2'(o_therm_req) - 2'(therm_accept)
          - 2'(therm_replace);
    end
  end

  for (genvar i = 0; i < N_LIMIT; i++) begin : g_ceiling_check
    a_cmd_below_ceiling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> o_cmd <= $past(ceil_r[i]))
    else $error("arb: command above the ceiling of limit %0d", i);
  end

  a_cmd_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r |-> o_cmd == $past(o_cmd_next))
  else $error("arb: command differs from the previous next command");

  a_rise_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r && o_cmd > $past(
      o_cmd
  ) |-> $past(
      i_slot[SLOT_LOAD]
  ))
  else $error("arb: command rose outside a scheduled load");

  a_emerg_lowers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alive_r && o_cmd_emerg |-> o_cmd < $past(
      o_cmd
  ))
  else $error("arb: emergency flag without a lowering");

  a_therm_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) therm_outstanding_r <= 2'd1)
  else $error("arb: more than one thermal request outstanding");

  a_therm_accept_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      therm_accept |-> therm_outstanding_r == 2'd1)
  else $error("arb: thermal acknowledge accepted with no request outstanding");

  a_therm_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_therm_req |=> !o_therm_req)
  else $error("arb: thermal request longer than one cycle");
`endif

endmodule
