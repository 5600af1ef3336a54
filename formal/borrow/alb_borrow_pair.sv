// Two borrowing units joined back to back, east side of A to west side of B.
module alb_borrow_pair
  import alb_pkg::*;
#(
    parameter int unsigned LINK_STAGES = 0,  // extra register stages on each direction, 0 to 4
    localparam int unsigned N_INST = 2
) (
    input logic i_clk,
    input logic [N_INST-1:0] i_rst_n,
    input logic i_gsync,  // one sync pin for both
    input logic [N_INST-1:0] i_xchg,  // each instance's own schedule
    input logic [N_INST-1:0] i_bnd,
    input logic [N_INST-1:0] i_bnd_cap,
    input logic [N_INST-1:0] i_restart,
    input borrow_cfg_t [N_INST-1:0] i_cfg,
    input logic [N_INST-1:0] i_cap_en,
    input power_t [N_INST-1:0] i_alloc_pend,
    input logic [N_INST-1:0] i_alloc_xfer,  // the pending value came from a budget transfer
    input power_t [N_INST-1:0] i_p10,
    input power_t [N_INST-1:0] i_p100,
    input logic [N_INST-1:0][REASON_W-1:0] i_cmd_reason,
    input link_msg_t i_link_outer_w,  // into A from its west
    input link_msg_t i_link_outer_e,  // into B from its east
    output link_msg_t o_link_outer_w,
    output link_msg_t o_link_outer_e,
    output power_t [N_INST-1:0] o_alloc,
    output logic [N_INST-1:0] o_alloc_mbox,
    output power_t [N_INST-1:0] o_eff,
    output lease_t [N_INST-1:0] o_lease
);

  localparam int unsigned INST_A = 0;
  localparam int unsigned INST_B = 1;

  // ALLOCATION IN FORCE
  // Stands in for the budget port: the pending value is committed at every boundary.
  power_t [N_INST-1:0] alloc_r;
  logic   [N_INST-1:0] mbox_r;

  for (genvar i = 0; i < N_INST; i++) begin : g_alloc
    always_ff @(posedge i_clk) begin
      if (!i_rst_n[i]) begin
        alloc_r[i] <= '1;
        mbox_r[i]  <= 1'b0;
      end else if (i_bnd[i]) begin
        alloc_r[i] <= i_alloc_pend[i];
        mbox_r[i]  <= mbox_r[i] || i_alloc_xfer[i];
      end
    end
  end

  assign o_alloc      = alloc_r;
  assign o_alloc_mbox = mbox_r;

  // LINK STAGES
  // Not reset, like the chip's repeater flops.
  link_msg_t [LINK_STAGES:0] a_to_b;
  link_msg_t [LINK_STAGES:0] b_to_a;
  link_msg_t                 link_a_e;
  link_msg_t                 link_b_w;

  assign a_to_b[0] = link_a_e;
  assign b_to_a[0] = link_b_w;

  for (genvar k = 1; k <= LINK_STAGES; k++) begin : g_stage
    always_ff @(posedge i_clk) begin
      a_to_b[k] <= a_to_b[k-1];
      b_to_a[k] <= b_to_a[k-1];
    end
  end

  // UNITS
  alb_borrow u_a (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n[INST_A]),
      .i_gsync       (i_gsync),
      .i_xchg        (i_xchg[INST_A]),
      .i_bnd         (i_bnd[INST_A]),
      .i_bnd_cap     (i_bnd_cap[INST_A]),
      .i_restart     (i_restart[INST_A]),
      .i_cfg         (i_cfg[INST_A]),
      .i_cap_en      (i_cap_en[INST_A]),
      .i_alloc_pend  (i_alloc_pend[INST_A]),
      .i_alloc       (alloc_r[INST_A]),
      .i_alloc_mbox  (mbox_r[INST_A]),
      .i_p10         (i_p10[INST_A]),
      .i_p100        (i_p100[INST_A]),
      .i_cmd_reason  (i_cmd_reason[INST_A]),
      .o_link_w      (o_link_outer_w),
      .i_link_w      (i_link_outer_w),
      .o_link_e      (link_a_e),
      .i_link_e      (b_to_a[LINK_STAGES]),
      .o_eff         (o_eff[INST_A]),
      .o_lease       (o_lease[INST_A]),
      .o_drops       (),
      .o_evt_lease   (),
      .o_evt_link    (),
      .o_sts_link_err()
  );

  alb_borrow u_b (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n[INST_B]),
      .i_gsync       (i_gsync),
      .i_xchg        (i_xchg[INST_B]),
      .i_bnd         (i_bnd[INST_B]),
      .i_bnd_cap     (i_bnd_cap[INST_B]),
      .i_restart     (i_restart[INST_B]),
      .i_cfg         (i_cfg[INST_B]),
      .i_cap_en      (i_cap_en[INST_B]),
      .i_alloc_pend  (i_alloc_pend[INST_B]),
      .i_alloc       (alloc_r[INST_B]),
      .i_alloc_mbox  (mbox_r[INST_B]),
      .i_p10         (i_p10[INST_B]),
      .i_p100        (i_p100[INST_B]),
      .i_cmd_reason  (i_cmd_reason[INST_B]),
      .o_link_w      (link_b_w),
      .i_link_w      (a_to_b[LINK_STAGES]),
      .o_link_e      (o_link_outer_e),
      .i_link_e      (i_link_outer_e),
      .o_eff         (o_eff[INST_B]),
      .o_lease       (o_lease[INST_B]),
      .o_drops       (),
      .o_evt_lease   (),
      .o_evt_link    (),
      .o_sts_link_err()
  );

endmodule
