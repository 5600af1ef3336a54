// Reset check of alb_pcu from an all-unknown start, for the gate-level netlist.
`timescale 1ns / 1ps

module tb_reset_x;
  import alb_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;
  localparam int WATCHDOG_CYCLES = 200;

  // CLOCK AND RESET
  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // DUT PORTS
  logic                      irq;
  logic                      pready;
  logic                      pslverr;
  logic                      therm_req;
  logic                      reg_req;
  vid_t                      reg_vid;
  tag_t                      reg_tag;
  logic                      fll_req;
  ratio_t                    fll_ratio;
  tag_t                      fll_tag;
  logic                      clk_gate;
  logic                      retain;
  logic                      droop_stretch;
  logic                      pre_stretch;
  logic                      droop_throttle;
  logic     [THROTTLE_W-1:0] issue_throttle;
  logic                      budget_ready;
  logic                      tel_valid;
  logic                      cmd_valid;
  pstate_t                   cmd_pstate;
  logic     [  REASON_W-1:0] cmd_reason;
  logic                      cmd_emerg;
  pstate_t                   settled_pstate;
  link_msg_t                 link_w;
  link_msg_t                 link_e;

  // The data buses are read only with their valid, so the reset check leaves them out
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [APB_DATA_W-1:0] prdata;
  tel_rec_t                  tel_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Inputs are held idle and known, so that every unknown seen at an output
  // comes from a register that reset did not reach.
  alb_pcu u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_gtime         (64'd0),
      .i_gsync         (1'b0),
      .i_instance_id   (8'd0),
      .i_psel          (1'b0),
      .i_penable       (1'b0),
      .i_pwrite        (1'b0),
      .i_paddr         ('0),
      .i_pwdata        ('0),
      .i_pstrb         ('0),
      .i_pprot         (3'b000),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .i_margin_code   ('1),
      .i_event_inc     ('0),
      .o_therm_req     (therm_req),
      .i_therm_ack     (1'b0),
      .i_therm_temp    ('0),
      .o_reg_req       (reg_req),
      .o_reg_vid       (reg_vid),
      .o_reg_tag       (reg_tag),
      .i_reg_ack       (1'b0),
      .i_reg_ack_tag   ('0),
      .i_reg_ilim      (1'b0),
      .o_fll_req       (fll_req),
      .o_fll_ratio     (fll_ratio),
      .o_fll_tag       (fll_tag),
      .i_fll_lock      (1'b0),
      .i_fll_lock_tag  ('0),
      .o_clk_gate      (clk_gate),
      .o_retain        (retain),
      .o_droop_stretch (droop_stretch),
      .o_droop_throttle(droop_throttle),
      .o_issue_throttle(issue_throttle),
      .i_pwr_brake     (1'b0),
      .i_work_pend     (1'b0),
      .i_issue_hint    (issue_hint_t'(0)),
      .o_pre_stretch   (pre_stretch),
      .i_budget_valid  (1'b0),
      .o_budget_ready  (budget_ready),
      .i_budget        ('0),
      .o_tel_valid     (tel_valid),
      .i_tel_ready     (1'b0),
      .o_tel_data      (tel_data),
      .o_link_w        (link_w),
      .i_link_w        ('0),
      .o_link_e        (link_e),
      .i_link_e        ('0),
      .i_auth_key      ('0),
      .i_auth_key_valid(1'b0),
      .i_auth_required (1'b0),
      .i_auth_floor    ('0),
      .o_cmd_valid     (cmd_valid),
      .o_cmd_pstate    (cmd_pstate),
      .o_cmd_reason    (cmd_reason),
      .o_cmd_emerg     (cmd_emerg),
      .o_settled_pstate(settled_pstate)
  );

  // CONTROL OUTPUTS
  int errors = 0;

  task automatic check_known(string phase, int cycle);
    if ($isunknown(
            {
              pready,
              pslverr,
              irq,
              therm_req,
              reg_req,
              reg_vid,
              reg_tag,
              fll_req,
              fll_ratio,
              fll_tag,
              clk_gate,
              retain,
              droop_stretch,
              pre_stretch,
              droop_throttle,
              issue_throttle,
              budget_ready,
              tel_valid,
              cmd_valid,
              cmd_pstate,
              cmd_reason,
              cmd_emerg,
              settled_pstate,
              link_w,
              link_e
            }
        )) begin
      errors++;
      $error(
          "%s cycle %0d: unknown control output (pready %b pslverr %b irq %b therm_req %b reg_req %b reg_vid %h reg_tag %h fll_req %b fll_ratio %h fll_tag %h clk_gate %b retain %b stretch %b pre_stretch %b throttle %b issue %b budget_ready %b tel_valid %b cmd_valid %b cmd %h reason %h emerg %b settled %h link_w %h link_e %h)",
          phase, cycle, pready, pslverr, irq, therm_req, reg_req, reg_vid, reg_tag, fll_req,
          fll_ratio, fll_tag, clk_gate, retain, droop_stretch, pre_stretch, droop_throttle, issue_throttle,
          budget_ready, tel_valid, cmd_valid, cmd_pstate, cmd_reason, cmd_emerg, settled_pstate,
          link_w, link_e);
    end
  endtask

  // Request outputs and both ready outputs must also be low during reset
  task automatic check_reset_values(int cycle);
    if ({therm_req, reg_req, fll_req, tel_valid, cmd_valid, pready, budget_ready, link_w.valid,
         link_e.valid, pre_stretch} !== '0) begin
      errors++;
      $error("reset cycle %0d: a request, ready or stretch output is not low", cycle);
    end
  endtask

  // SEQUENCE
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.1;
    for (int cycle = 0; cycle < 2; cycle++) begin
      check_known("reset", cycle);
      check_reset_values(cycle);
      @(posedge clk);
      #0.1;
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1;
      check_known("after reset", cycle);
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d checks failed", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
