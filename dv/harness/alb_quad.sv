// Four power control units on one clock, timebase and sync, for the C++ harness.
module alb_quad
  import alb_pkg::*;
#(
    parameter int unsigned N_INST      = 4,
    parameter int unsigned LINK_STAGES = 4   // most register stages the chip may add to a link
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n         [N_INST],
    input  logic          [   GTIME_W-1:0] i_gtime,
    input  logic                           i_gsync,
    // APB4
    input  logic                           i_psel          [N_INST],
    input  logic                           i_penable       [N_INST],
    input  logic                           i_pwrite        [N_INST],
    input  logic          [APB_ADDR_W-1:0] i_paddr         [N_INST],
    input  logic          [APB_DATA_W-1:0] i_pwdata        [N_INST],
    input  logic          [APB_STRB_W-1:0] i_pstrb         [N_INST],
    input  logic          [           2:0] i_pprot         [N_INST],
    output logic          [APB_DATA_W-1:0] o_prdata        [N_INST],
    output logic                           o_pready        [N_INST],
    output logic                           o_pslverr       [N_INST],
    output logic                           o_irq           [N_INST],
    // SENSORS AND COUNTERS
    input  margin_codes_t                  i_margin_code   [N_INST],
    input  event_incs_t                    i_event_inc     [N_INST],
    output logic                           o_therm_req     [N_INST],
    input  logic                           i_therm_ack     [N_INST],
    input  temp_t                          i_therm_temp    [N_INST],
    // REGULATOR
    output logic                           o_reg_req       [N_INST],
    output vid_t                           o_reg_vid       [N_INST],
    output tag_t                           o_reg_tag       [N_INST],
    input  logic                           i_reg_ack       [N_INST],
    input  tag_t                           i_reg_ack_tag   [N_INST],
    input  logic                           i_reg_ilim      [N_INST],
    // FLL
    output logic                           o_fll_req       [N_INST],
    output ratio_t                         o_fll_ratio     [N_INST],
    output tag_t                           o_fll_tag       [N_INST],
    input  logic                           i_fll_lock      [N_INST],
    input  tag_t                           i_fll_lock_tag  [N_INST],
    // CLUSTER CONTROL
    output logic                           o_clk_gate      [N_INST],
    output logic                           o_retain        [N_INST],
    output logic                           o_droop_stretch [N_INST],
    output logic                           o_droop_throttle[N_INST],
    output logic          [THROTTLE_W-1:0] o_issue_throttle[N_INST],
    input  issue_hint_t                    i_issue_hint    [N_INST],
    output logic                           o_pre_stretch   [N_INST],
    input  logic                           i_pwr_brake     [N_INST],
    input  logic                           i_work_pend     [N_INST],
    // AUTHENTICATION
    input  logic          [AUTH_KEY_W-1:0] i_auth_key      [N_INST],
    input  logic                           i_auth_key_valid[N_INST],
    input  logic                           i_auth_required [N_INST],
    input  logic      [AUTH_VERSION_W-1:0] i_auth_floor    [N_INST],
    // BUDGET AND TELEMETRY
    input  logic                           i_budget_valid  [N_INST],
    output logic                           o_budget_ready  [N_INST],
    input  power_t                         i_budget        [N_INST],
    output logic                           o_tel_valid     [N_INST],
    input  logic                           i_tel_ready     [N_INST],
    output tel_rec_t                       o_tel_data      [N_INST],
    // LINKS, as sent and as received by each instance
    output link_msg_t                      o_link_w        [N_INST],
    output link_msg_t                      o_link_e        [N_INST],
    output link_msg_t                      o_link_w_rx     [N_INST],
    output link_msg_t                      o_link_e_rx     [N_INST],
    // COMMAND OBSERVATION
    output logic                           o_cmd_valid     [N_INST],
    output pstate_t                        o_cmd_pstate    [N_INST],
    output logic          [  REASON_W-1:0] o_cmd_reason    [N_INST],
    output logic                           o_cmd_emerg     [N_INST],
    output pstate_t                        o_settled_pstate[N_INST]
);

  // LINK DELAY
  int unsigned link_delay;

  initial begin
    link_delay = 0;
    void'($value$plusargs("link_delay=%d", link_delay));
    if (link_delay > LINK_STAGES) $fatal(1, "link_delay %0d above %0d", link_delay, LINK_STAGES);
  end

  // CHAIN
  // Link k joins the east side of instance k to the west side of instance k+1. The outer sides
  // of the first and last instance are tied to 0.
  link_msg_t east_pipe[N_INST-1][LINK_STAGES];
  link_msg_t west_pipe[N_INST-1][LINK_STAGES];

  for (genvar k = 0; k < N_INST - 1; k++) begin : g_link
    always_ff @(posedge i_clk) begin
      east_pipe[k][0] <= o_link_e[k];
      west_pipe[k][0] <= o_link_w[k+1];
      for (int s = 1; s < LINK_STAGES; s++) begin
        east_pipe[k][s] <= east_pipe[k][s-1];
        west_pipe[k][s] <= west_pipe[k][s-1];
      end
    end

    assign o_link_w_rx[k+1] = (link_delay == 0) ? o_link_e[k] : east_pipe[k][link_delay-1];
    assign o_link_e_rx[k]   = (link_delay == 0) ? o_link_w[k+1] : west_pipe[k][link_delay-1];
  end

  assign o_link_w_rx[0]        = '0;
  assign o_link_e_rx[N_INST-1] = '0;

  for (genvar n = 0; n < N_INST; n++) begin : g_inst
    alb_pcu u_pcu (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n[n]),
        .i_gtime         (i_gtime),
        .i_gsync         (i_gsync),
        .i_instance_id   (INSTANCE_ID_W'(n)),
        .i_psel          (i_psel[n]),
        .i_penable       (i_penable[n]),
        .i_pwrite        (i_pwrite[n]),
        .i_paddr         (i_paddr[n]),
        .i_pwdata        (i_pwdata[n]),
        .i_pstrb         (i_pstrb[n]),
        .i_pprot         (i_pprot[n]),
        .o_prdata        (o_prdata[n]),
        .o_pready        (o_pready[n]),
        .o_pslverr       (o_pslverr[n]),
        .o_irq           (o_irq[n]),
        .i_margin_code   (i_margin_code[n]),
        .i_event_inc     (i_event_inc[n]),
        .o_therm_req     (o_therm_req[n]),
        .i_therm_ack     (i_therm_ack[n]),
        .i_therm_temp    (i_therm_temp[n]),
        .o_reg_req       (o_reg_req[n]),
        .o_reg_vid       (o_reg_vid[n]),
        .o_reg_tag       (o_reg_tag[n]),
        .i_reg_ack       (i_reg_ack[n]),
        .i_reg_ack_tag   (i_reg_ack_tag[n]),
        .i_reg_ilim      (i_reg_ilim[n]),
        .o_fll_req       (o_fll_req[n]),
        .o_fll_ratio     (o_fll_ratio[n]),
        .o_fll_tag       (o_fll_tag[n]),
        .i_fll_lock      (i_fll_lock[n]),
        .i_fll_lock_tag  (i_fll_lock_tag[n]),
        .o_clk_gate      (o_clk_gate[n]),
        .o_retain        (o_retain[n]),
        .o_droop_stretch (o_droop_stretch[n]),
        .o_droop_throttle(o_droop_throttle[n]),
        .o_issue_throttle(o_issue_throttle[n]),
        .i_pwr_brake     (i_pwr_brake[n]),
        .i_work_pend     (i_work_pend[n]),
        .i_auth_key      (i_auth_key[n]),
        .i_auth_key_valid(i_auth_key_valid[n]),
        .i_auth_required (i_auth_required[n]),
        .i_auth_floor    (i_auth_floor[n]),
        .i_issue_hint    (i_issue_hint[n]),
        .o_pre_stretch   (o_pre_stretch[n]),
        .i_budget_valid  (i_budget_valid[n]),
        .o_budget_ready  (o_budget_ready[n]),
        .i_budget        (i_budget[n]),
        .o_tel_valid     (o_tel_valid[n]),
        .i_tel_ready     (i_tel_ready[n]),
        .o_tel_data      (o_tel_data[n]),
        .o_link_w        (o_link_w[n]),
        .i_link_w        (o_link_w_rx[n]),
        .o_link_e        (o_link_e[n]),
        .i_link_e        (o_link_e_rx[n]),
        .o_cmd_valid     (o_cmd_valid[n]),
        .o_cmd_pstate    (o_cmd_pstate[n]),
        .o_cmd_reason    (o_cmd_reason[n]),
        .o_cmd_emerg     (o_cmd_emerg[n]),
        .o_settled_pstate(o_settled_pstate[n])
    );
  end

endmodule
