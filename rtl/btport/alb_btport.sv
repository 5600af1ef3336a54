// Budget mailbox from the allocator and telemetry record back to it.
module alb_btport
  import alb_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_budget_valid,
    output logic                         o_budget_ready,
    input  power_t                       i_budget,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the boundary and telemetry slots are used here.
    input  logic     [       SLOT_CMD:0] i_slot,
    // The record carries the low timestamp bits; the event log places them with epochs.
    input  logic     [      GTIME_W-1:0] i_gtime,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_slot_period,
    input  logic                         i_slot_cap,
    input  logic     [INSTANCE_ID_W-1:0] i_instance_id,
    input  temp_t                        i_temp,
    input  power_t                       i_p100,
    input  pstate_t                      i_cmd,
    input  logic     [     REASON_W-1:0] i_cmd_reason,
    input  logic                         i_cmd_emerg,
    input  pstate_t                      i_settled,
    input  pstate_t                      i_cap_ceil,
    input  power_t                       i_eff,
    input  lease_t                       i_lease,
    output power_t                       o_budget_pend,
    output power_t                       o_budget_act,
    output logic                         o_alloc_mbox,
    output logic                         o_tel_valid,
    input  logic                         i_tel_ready,
    output tel_rec_t                     o_tel_data,
    output logic     [   TEL_DROP_W-1:0] o_drops,
    output evt_t                         o_evt,
    output logic                         o_sts_tel_drop
);

  localparam power_t BUDGET_RESET = '1;
  localparam int unsigned SLOT_TEL = SLOT_CMD;

  // BUDGET MAILBOX
  logic   ready_r;
  power_t budget_pend_r;
  power_t budget_act_r;
  logic   pend_mbox_r;  // pending budget came from a transfer
  logic   alloc_mbox_r;  // active budget came from a transfer

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      budget_pend_r <= BUDGET_RESET;
      budget_act_r  <= BUDGET_RESET;
      pend_mbox_r   <= 1'b0;
      alloc_mbox_r  <= 1'b0;
    end else begin
      ready_r <= 1'b1;
      if (i_budget_valid && ready_r) begin
        budget_pend_r <= i_budget;
        pend_mbox_r   <= 1'b1;
      end
      if (i_slot[0]) begin
        budget_act_r <= budget_pend_r;
        alloc_mbox_r <= pend_mbox_r;
      end
    end
  end

  assign o_budget_ready = ready_r;
  assign o_budget_pend  = budget_pend_r;
  assign o_budget_act   = budget_act_r;
  assign o_alloc_mbox   = alloc_mbox_r;

  // BOUNDARY SNAPSHOT
  // The effective budget, the allocation and the lease are registers loaded at B that hold
  // to the next boundary, so the record reads them at B+16 instead of keeping a copy.
  logic   [TS_W-1:0] snap_ts_r;
  logic              snap_period_r;
  logic              snap_cap_r;
  temp_t             snap_temp_r;
  power_t            snap_p100_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_ts_r     <= '0;
      snap_period_r <= 1'b0;
      snap_cap_r    <= 1'b0;
      snap_temp_r   <= '0;
      snap_p100_r   <= '0;
    end else if (i_slot[0]) begin
      snap_ts_r     <= i_gtime[TS_W-1:0];
      snap_period_r <= i_slot_period;
      snap_cap_r    <= i_slot_cap;
      snap_temp_r   <= i_temp;
      snap_p100_r   <= i_p100;
    end
  end

  // TELEMETRY RECORD
  logic                      tel_valid_r;
  tel_rec_t                  tel_data_r;
  logic     [TEL_DROP_W-1:0] drops_r;
  logic                      drop_evt_r;

  logic                      tel_load;
  logic                      tel_take;
  logic                      tel_drop;
  logic     [TEL_DROP_W-1:0] drops_nxt;
  logic     [     GIN_W-1:0] g_in_sum;
  logic     [     GIN_W-1:0] g_out_sum;
  tel_rec_t                  tel_nxt;

  assign tel_load  = i_slot[SLOT_TEL];
  assign tel_take  = tel_valid_r && i_tel_ready;
  assign tel_drop  = tel_load && tel_valid_r && !i_tel_ready;
  assign drops_nxt = (tel_drop && drops_r != '1) ? drops_r + 1'b1 : drops_r;
  assign g_in_sum  = GIN_W'(i_lease.g_in[SIDE_W]) + GIN_W'(i_lease.g_in[SIDE_E]);
  assign g_out_sum = GIN_W'(i_lease.g_out[SIDE_W]) + GIN_W'(i_lease.g_out[SIDE_E]);

  always_comb begin
    tel_nxt             = '0;
    tel_nxt.instance_id = i_instance_id;
    tel_nxt.ts          = snap_ts_r;
    tel_nxt.period_bnd  = snap_period_r;
    tel_nxt.cap_tick    = snap_cap_r;
    tel_nxt.emerg       = i_cmd_emerg;
    tel_nxt.reason      = i_cmd_reason;
    tel_nxt.cmd         = i_cmd;
    tel_nxt.settled     = i_settled;
    tel_nxt.cap_ceil    = i_cap_ceil;
    tel_nxt.temp        = snap_temp_r;
    tel_nxt.p100        = snap_p100_r;
    tel_nxt.budget      = i_eff;
    tel_nxt.drops       = drops_nxt;
    tel_nxt.alloc       = budget_act_r;
    tel_nxt.g_in        = g_in_sum;
    tel_nxt.g_out       = g_out_sum[LINK_AMT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tel_valid_r <= 1'b0;
      tel_data_r  <= '0;
      drops_r     <= '0;
      drop_evt_r  <= 1'b0;
    end else begin
      if (tel_load) begin
        tel_valid_r <= 1'b1;
        tel_data_r  <= tel_nxt;
      end else if (tel_take) begin
        tel_valid_r <= 1'b0;
      end
      drops_r    <= drops_nxt;
      drop_evt_r <= tel_drop;
    end
  end

  assign o_tel_valid    = tel_valid_r;
  assign o_tel_data     = tel_data_r;
  assign o_drops        = drops_r;
  assign o_sts_tel_drop = drop_evt_r;

  always_comb begin
    o_evt       = '0;
    o_evt.valid = drop_evt_r;
    o_evt.code  = EVT_TEL_DROP;
    o_evt.data  = EVT_DATA_W'(drops_r);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic     tel_wait_q;
  tel_rec_t tel_data_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tel_wait_q <= 1'b0;
    end else begin
      tel_wait_q <= o_tel_valid && !i_tel_ready && !i_slot[SLOT_TEL];
    end
    tel_data_q <= o_tel_data;
  end

  a_tel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tel_wait_q |-> o_tel_valid && o_tel_data == tel_data_q)
  else $error("telemetry record changed or dropped before it was taken");

  a_no_ready_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_budget_ready)
  else $error("budget mailbox ready in the first cycle after reset");

  a_g_out_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tel_load |-> !g_out_sum[GIN_W-1])
  else $error("amounts lent to both sides do not fit the telemetry field");

  a_mbox_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_mbox |=> o_alloc_mbox)
  else $error("mailbox flag of the allocation cleared outside reset");

  a_drop_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt.valid |-> o_evt.data == EVT_DATA_W'(o_drops) && o_drops != '0)
  else $error("telemetry drop event without a matching drop count");
`endif

endmodule
