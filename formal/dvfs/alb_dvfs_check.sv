// Ratio bound, request pulse, settle, wait and trim checks of the sequencer, bound into alb_dvfs.
module alb_dvfs_check
  import alb_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_reg_ack,
    input tag_t                          i_reg_ack_tag,
    input logic                          o_reg_req,
    input tag_t                          o_reg_tag,
    input logic                          o_fll_req,
    input ratio_t                        o_fll_ratio,
    input tag_t                          o_fll_tag,
    input logic                          o_clk_gate,
    input logic                          o_retain,
    input evt_t         [N_DVFS_EVT-1:0] o_evt,
    input droop_level_t                  i_droop_level,
    input logic                          i_brake,
    input ratio_t                        brake_ratio_r,
    input logic         [           1:0] boot_lock_r,
    input vid_t         [  N_PSTATE-1:0] tab_vid_r,
    input ratio_t       [  N_PSTATE-1:0] tab_ratio_r,
    input logic         [           1:0] phase_r,
    input pstate_t                       tgt_r,
    input vid_t                          tgt_vid_r,
    input ratio_t                        tgt_ratio_r,
    input trim_t                         tgt_trim_r,
    input pstate_t                       settled_r,
    input trim_vec_t                     force_r,
    input logic                          resync_r,
    input vid_t                          settled_vid_r,
    input ratio_t                        limit_ratio_r,
    input vid_t                          reg_vid_r,
    input logic                          vid_wait_r,
    input logic                          lock_wait_r,
    input logic                          boot_r,
    input logic         [     2*VID_W:0] settle_cnt_r,
    input logic                          redirect,
    input logic                          adopt_copy,
    input logic                          engine_done
);

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_RUN = 2'd1;
  localparam logic [1:0] BOOT_LOCKS_DONE = 2'd3;

  // RATIO LIMIT OF THE SETTLED VID
  // The highest P-state whose VID less its trim in force is at most the settled VID sets the
  // limit, P0 when none is.
  ratio_t limit_ratio;
  vid_t   trimmed_vid [N_PSTATE];

  always_comb begin
    limit_ratio = tab_ratio_r[0];
    for (int unsigned p = 0; p < N_PSTATE; p++) begin
      trimmed_vid[p] = tab_vid_r[p] - vid_t'(force_r[p]);
    end
    for (int unsigned p = 1; p < N_PSTATE; p++) begin
      if (trimmed_vid[p] <= settled_vid_r) limit_ratio = tab_ratio_r[p];
    end
  end

  function automatic vid_t trimmed_vid_of(input vid_t vid, input trim_t trim);
    return vid - vid_t'(trim);
  endfunction

  // STEP LANE EVENTS
  logic evt_redirect;
  logic evt_done;

  assign evt_redirect = o_evt[DVFS_EVT_STEP].valid && o_evt[DVFS_EVT_STEP].code == EVT_REDIRECT;
  assign evt_done = o_evt[DVFS_EVT_STEP].valid && o_evt[DVFS_EVT_STEP].code == EVT_DVFS_DONE;

  // WAIT IN FLIGHT
  // A lock wait holds while the target ratio is not below the requested one, a settle wait
  // while the target VID is the requested one.
  logic waiting;
  logic settle_end;
  logic settle_end_next;

  assign waiting = (phase_r == PHASE_RUN) &&
      ((lock_wait_r && tgt_ratio_r >= o_fll_ratio) || (vid_wait_r && reg_vid_r == tgt_vid_r));

  // Only an acknowledge with the current tag after boot, or the timeout, ends a settle wait.
  assign settle_end = vid_wait_r &&
      ((i_reg_ack && i_reg_ack_tag == o_reg_tag && !boot_r) || settle_cnt_r == '0);

  // A wait that goes on through this cycle ends by its timeout in the next one.
  assign settle_end_next = vid_wait_r && !settle_end && settle_cnt_r == (2 * VID_W + 1)'(1'b1);

  // PREVIOUS CYCLE
  logic   alive_r;
  logic   reg_req_q;
  tag_t   reg_tag_q;
  tag_t   fll_tag_q;
  ratio_t fll_ratio_q;
  logic   gate_q;
  logic   retain_q;
  logic   waiting_q;
  vid_t   settled_vid_q;
  vid_t   reg_vid_q;
  logic   settle_end_q;
  logic   settle_end_next_q;
  logic [1:0] phase_q;
  pstate_t tgt_q;
  trim_t   tgt_trim_q;
  pstate_t settled_q;
  trim_vec_t force_q;
  logic    resync_q;
  droop_level_t droop_q;
  logic    brake_q;
  ratio_t  brake_ratio_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alive_r <= 1'b0;
    else alive_r <= 1'b1;
    reg_req_q         <= o_reg_req;
    reg_tag_q         <= o_reg_tag;
    fll_tag_q         <= o_fll_tag;
    fll_ratio_q       <= o_fll_ratio;
    gate_q            <= o_clk_gate;
    retain_q          <= o_retain;
    waiting_q         <= waiting;
    settled_vid_q     <= settled_vid_r;
    reg_vid_q         <= reg_vid_r;
    settle_end_q      <= settle_end;
    settle_end_next_q <= settle_end_next;
    phase_q           <= phase_r;
    tgt_q             <= tgt_r;
    tgt_trim_q        <= tgt_trim_r;
    settled_q         <= settled_r;
    force_q           <= force_r;
    resync_q          <= resync_r;
    droop_q           <= i_droop_level;
    brake_q           <= i_brake;
    brake_ratio_q     <= brake_ratio_r;
  end

  // PROPERTIES
  // The first two, with the table order below, keep the target entry in step with the copy and
  // the settled VID under the requested one. They let the ratio bound close by induction.
  logic ok_target_entry;
  logic ok_settled_bound;
  logic ok_ratio_bound;
  logic ok_reg_pulse;
  logic ok_reg_tag;
  logic ok_fll_tag;
  logic ok_no_step_in_wait;
  logic ok_settled_rise;
  logic ok_limit_register;
  logic ok_settle_in_run;
  logic ok_step_event_single;
  logic ok_reg_clear_of_settle_end;
  logic ok_trim_entry;
  logic ok_idle_settled;
  logic ok_force_bound;
  logic ok_one_transition;
  logic ok_done_event;
  logic ok_no_down_in_droop;
  logic ok_brake_ratio;
  logic ok_boot_no_vid;

  always_comb begin
    ok_target_entry = tgt_vid_r == trimmed_vid_of(tab_vid_r[tgt_r], tgt_trim_r) &&
        tgt_ratio_r == tab_ratio_r[tgt_r];
    ok_trim_entry = tgt_trim_r <= tab_vid_r[tgt_r] &&
        (pstate_mode(tgt_r) == MODE_ACTIVE || tgt_trim_r == '0);
    ok_idle_settled = phase_r != PHASE_IDLE ||
        (settled_vid_r == trimmed_vid[settled_r] && o_fll_ratio <= tab_ratio_r[settled_r]);
    ok_force_bound = force_r[0] == '0 && force_r[1] == '0;
    for (int unsigned p = 2; p < N_PSTATE; p++) begin
      if (force_r[p] > tab_vid_r[p]) ok_force_bound = 1'b0;
    end
    // A transition in flight keeps its target and trim until a redirect, and ends only with
    // DVFS_DONE, so a trim move never starts beside another transition.
    ok_one_transition = !alive_r || phase_q != PHASE_RUN ||
        ((phase_r == PHASE_RUN) ? (tgt_r == tgt_q && tgt_trim_r == tgt_trim_q) || evt_redirect
                                 : phase_r == PHASE_IDLE && evt_done && settled_r == tgt_q);
    ok_done_event = !alive_r || !evt_done || (phase_q == PHASE_RUN && phase_r == PHASE_IDLE);
    ok_no_down_in_droop = !alive_r ||
        !(phase_q == PHASE_IDLE && phase_r == PHASE_RUN && !resync_q && tgt_r == settled_q &&
          tgt_trim_r > force_q[settled_q]) || droop_q == '0;
    ok_settled_bound = settled_vid_r <= reg_vid_r;
    ok_ratio_bound = o_fll_ratio <= limit_ratio;
    ok_reg_pulse = !alive_r || !(o_reg_req && reg_req_q);
    ok_reg_tag = !alive_r || (o_reg_req ? o_reg_tag == reg_tag_q + 1'b1 : o_reg_tag == reg_tag_q);
    ok_fll_tag = !alive_r || (o_fll_req ? o_fll_tag == fll_tag_q + 1'b1 : o_fll_tag == fll_tag_q);
    ok_no_step_in_wait = !alive_r || !waiting_q || (!o_reg_req && o_clk_gate == gate_q &&
                                                    o_retain == retain_q && o_fll_ratio <= fll_ratio_q);
    ok_settled_rise = !alive_r || settled_vid_r <= settled_vid_q ||
        (settle_end_q && settled_vid_r == reg_vid_q);
    ok_limit_register = limit_ratio_r == limit_ratio;
    ok_settle_in_run = !vid_wait_r || phase_r == PHASE_RUN;
    ok_step_event_single = !(redirect && adopt_copy) && !(redirect && engine_done) &&
        !(adopt_copy && engine_done);
    ok_reg_clear_of_settle_end = !alive_r || !(o_reg_req && settle_end_next_q);
    // The brake of the previous cycle bounds the requested ratio, whatever the step.
    ok_brake_ratio = !alive_r || !brake_q || o_fll_ratio <= brake_ratio_q;
    ok_boot_no_vid = boot_lock_r == BOOT_LOCKS_DONE || (!o_reg_req && reg_vid_r == '0);
  end

`ifdef FORMAL
  // TABLE ORDER
  // An input rule that the register file enforces at commit. The proof assumes it, and a unit
  // testbench may break it on purpose, so it has no simulation twin.
  logic ok_tab_ordered;

  always_comb begin
    ok_tab_ordered = 1'b1;
    for (int unsigned p = 1; p < N_PSTATE; p++) begin
      if (tab_vid_r[p] < tab_vid_r[p-1] || tab_ratio_r[p] < tab_ratio_r[p-1]) begin
        ok_tab_ordered = 1'b0;
      end
    end
  end

  // FORMAL FORM
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      h_tab_ordered : assert (ok_tab_ordered);
      h_target_entry : assert (ok_target_entry);
      h_settled_bound : assert (ok_settled_bound);
      h_trim_entry : assert (ok_trim_entry);
      h_idle_settled : assert (ok_idle_settled);
      h_force_bound : assert (ok_force_bound);
      f_ratio_bound : assert (ok_ratio_bound);
      f_reg_pulse : assert (ok_reg_pulse);
      f_reg_tag : assert (ok_reg_tag);
      f_fll_tag : assert (ok_fll_tag);
      f_no_step_in_wait : assert (ok_no_step_in_wait);
      f_settled_rise : assert (ok_settled_rise);
      f_limit_register : assert (ok_limit_register);
      f_settle_in_run : assert (ok_settle_in_run);
      f_step_event_single : assert (ok_step_event_single);
      f_reg_clear_of_settle_end : assert (ok_reg_clear_of_settle_end);
      f_one_transition : assert (ok_one_transition);
      f_done_event : assert (ok_done_event);
      f_no_down_in_droop : assert (ok_no_down_in_droop);
      f_brake_ratio : assert (ok_brake_ratio);
      f_boot_no_vid : assert (ok_boot_no_vid);
    end
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (i_rst_n && alive_r) begin
      c_ratio_raise : cover (o_fll_ratio > fll_ratio_q);
      c_wait : cover (waiting_q && o_fll_req);
      c_abandoned_settle_end : cover (settle_end_next_q && reg_vid_r != tgt_vid_r);
      c_trim_move :
      cover (phase_q == PHASE_IDLE && phase_r == PHASE_RUN && tgt_r == settled_q &&
                           tgt_trim_r != force_q[settled_q]);
      c_trim_redirect :
      cover (evt_redirect && o_evt[DVFS_EVT_STEP].data[7:0] ==
                               {tgt_r, tgt_r} && tgt_trim_r < tgt_trim_q);
      c_force_down : cover (force_r[settled_r] > force_q[settled_r] && o_reg_req);
    end
  end
`else
  // SIMULATION FORM
  a_target_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_target_entry)
  else $error("dvfs check: target VID or ratio differs from the table copy");

  a_settled_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_settled_bound)
  else $error("dvfs check: settled VID above the requested VID");

  a_ratio_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_ratio_bound)
  else $error("dvfs check: requested ratio above maxratio of the settled VID");

  a_reg_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_reg_pulse)
  else $error("dvfs check: regulator request longer than one cycle");

  a_reg_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_reg_tag)
  else $error("dvfs check: regulator tag does not step once per request");

  a_fll_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_fll_tag)
  else $error("dvfs check: FLL tag does not step once per request");

  a_no_step_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_no_step_in_wait)
  else $error("dvfs check: a step was taken while a wait was pending");

  a_settled_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_settled_rise)
  else $error("dvfs check: settled VID rose without a settle acknowledge or timeout");

  a_limit_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_limit_register)
  else $error("dvfs check: registered ratio limit differs from the settled VID's entry");

  a_settle_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_settle_in_run)
  else $error("dvfs check: settle wait outside a transition");

  a_step_event_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_step_event_single)
  else $error("dvfs check: two step-lane events in one cycle");

  a_reg_clear_of_settle_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_reg_clear_of_settle_end)
  else $error("dvfs check: VID request in the cycle in which the previous settle wait ends");

  a_trim_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_trim_entry)
  else $error("dvfs check: latched trim above the target VID or on P0 or P1");

  a_idle_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_idle_settled)
  else $error("dvfs check: idle with the rail off the settled P-state's trimmed VID");

  a_force_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_force_bound)
  else $error("dvfs check: trim in force on P0 or P1 or above the VID");

  a_one_transition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_one_transition)
  else $error("dvfs check: target or trim changed in flight without a redirect");

  a_done_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_done_event)
  else $error("dvfs check: DVFS_DONE without the end of a transition");

  a_no_down_in_droop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_no_down_in_droop)
  else $error("dvfs check: downward trim move started at droop level 1 or above");

  a_brake_ratio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_brake_ratio)
  else $error("dvfs check: requested ratio above the brake ratio while the brake is high");

  a_boot_no_vid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_boot_no_vid)
  else $error("dvfs check: VID requested before the second boot lock");
`endif

endmodule
