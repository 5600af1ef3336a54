Design review
=============

The plan was reviewed against the requirements by working concrete cases
through it. Rows DR-1 to DR-13 come from the first review, R2-1 to R2-6 from
a second reading of the plan, R3-1 to R3-4 from the design of the
event log, the harness measurements and the top-level tests, and R4-1 to
R4-8 from the comparison of the design with the reference model and the
review of the unit testbenches against the specification. Rows B-1 to B-5
come from the review of the budget borrowing plan, and R5-1 and R5-2 from
the four-instance borrowing tests. Rows D-1 to D-4 come from the work on
the dithered cap law of release 1.3 after a budget cut and a raise, and
C-1 to C-4 from the review of the predicted-power law that replaced it.
The dithered law is no longer in the design, so the fixes of D-1 to D-4
left with it, and so did the coverage of those rows. R6-1 to R6-5 come from the exact
sequencer and event-log comparison, the split borrowing schedules and the
run-time work, H-1 to H-9 from the review of the issue hint plan, and
T-1 to T-5 from the review of the cap ceiling pattern, since removed, and
the Vmin trim plan, V-1 to V-5 from the review of the per-state visit
counters, A-1 to A-4 from the review of the authenticated patch tables,
M-1 to M-3 from the review of a per-state activity for work that
does not follow the core clock, and I-1 to I-4 from the review of idle
windows, the first activity and the per-state activity in the design.
S-1 to S-6 come from a review of the release 1.5 tree against the
requirements' targets, invariants and sign-off rules, and G-1 to G-7 from
the closed-loop cap cases of the model (``make capcases`` and ``make
capcases-suite``) with loads that alternate within 10 us, load steps and
gaps in every window, from ``make sweep`` with a held load that idles
one window in every ten, and from the harness cap campaign.
Rows M-1 to M-3 were first covered by sweep runs of the model
(``doc/verification.rst``, "Sweep results with memory-bound activity");
with the law built, tb_top lines cover M-1, M-2 and I-1 to I-4.
Each row gives the failing case, its severity, the fix now in the
specification and the test or run that covers it. Tests are named as
``manifest test`` and run by ``make test``, or by ``make release`` where
the manifest line says so, unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - With a 160 us period the cap decides at most twice before 300 us and
       each 100 us window holds one P-state, 8 to 17% off budget.
     - High
     - 2.5 us grid, PERIOD of 1 to 64 grid steps, a fixed 10 us cap tick,
       decision boundary at a period boundary or cap tick, dithered
       fractional ceiling.
     - harness cap_step_p4, cap_step_p64 (they met the target only after
       the change of row R3-2). The dithered ceiling was later replaced by
       the predicted-power pattern of rows C-1 to C-4, under which both
       lines meet the target (0.80% and 0.78%, span one P-state).
   * - DR-2
     - A budget written just before boundary B is read by the snapshot at B
       before it commits, so the first decision to use it is one boundary
       late.
     - Medium
     - The decision of B uses what is committed at B, budget included.
     - tb_top dr2_budget_edge
   * - DR-3
     - A trip sampled at B+14 or B+15 and the scheduled load both write the
       command register; if the load wins, a command above the trip ceiling
       issues.
     - High
     - One writer: every cycle the command register loads the minimum of
       the decision (at the load) or itself and every registered ceiling.
     - tb_top dr3_limit_sweep; assertion a_cmd_below_ceiling in alb_arb;
       ``make formal`` arb_prove
   * - DR-4
     - A settle acknowledge and a trip one cycle apart let the frequency
       raise leave after the trip, then reverse.
     - High
     - A frequency raise is withheld in any cycle in which the arbiter's
       next command is below the raise's target.
     - tb_top dr4_trip_sweep; dvfs dvfs_trip_sweep; harness
       corner_trip_before_fraise
   * - DR-5
     - P5 settled, raise to P10 in flight, current limit caps to P8: the
       VID is retargeted down, the settled VID jumps, the timeout is zero
       and the ratio rises while the rail is short.
     - High
     - The settled VID is a lower bound, lowered on every VID request and
       raised only by a matching acknowledge or a timeout counted from the
       bound; redirects are classified against the requested ratio.
     - tb_top dr5_emerg_raise; dvfs dvfs_emerg_phases, dvfs_emerg_noack,
       dvfs_emerg_late; assertion a_ratio_bound; ``make formal`` dvfs_prove
   * - DR-6
     - Reset during P0 with the rail at retention VID: the boot drives ratio
       and VID together and the FLL locks while the rail still climbs.
     - High
     - Reset values clock gated, retention on, lowest ratio; the boot is a
       P0 exit with a full-range slew wait that ignores acknowledges.
     - tb_top reset_midtraffic (three seeds); harness corner_reset_midslew;
       dvfs dvfs_reset, dvfs_boot_rail_high
   * - DR-7
     - A commit changes the settled entry of the table: the settled point
       is above what the new table allows, and an in-flight transition
       mixes entries.
     - High
     - The sequencer keeps its own table copy, latches each target's entry
       and adopts a new table only when idle, ratio first.
     - tb_top dr7_table_commit; dvfs dvfs_table
   * - DR-8
     - Syncs at every boundary of a 1,000-cycle period cut a window to 200
       cycles and the estimate reads 17% low.
     - High
     - The window grid is set by the first sync and never moved; the
       snapshot bank is never reloaded while the operation list reads it.
     - tb_top resync, resync_s2; est est_seed1 to est_seed3; assertion
       a_win_spacing in alb_sched; ``make formal`` sched_prove
   * - DR-9
     - A PERIOD write lands before a boundary in one instance and after it
       in another, and their decisions drift apart.
     - Medium-high
     - Timebase fields commit only on a sync pulse.
     - harness dr9_period_skew
   * - DR-10
     - Brake pin to FLL request through two synchronizer flops, the arbiter
       and the sequencer takes more than 4 cycles.
     - Medium
     - Brake fast path: the FLL request register loads the brake ratio
       directly from the synchronizer output.
     - tb_top dr10_brake (pin to FLL request measured at 3 cycles); dvfs
       dvfs_brake
   * - DR-11
     - Arbiter and droop events in one cycle and another arbiter event: a
       one-deep pending register loses one uncounted and stamps another
       late.
     - Medium
     - Stamp at the strobe, two-entry pending queues per source, every drop
       counted and logged.
     - tb_top evt_burst; ``make formal`` evlog_prove
   * - DR-12
     - 40-bit timestamps wrap after 45.8 minutes; 40-bit residency
       counters wrap in under an hour.
     - Low
     - Epoch record with time bits 63:40; 48-bit saturating histograms with
       an overflow bit.
     - tb_top evt_epoch; tb_top sat_hist, sat_evt_drops and
       sat_tel_drops, which deposit start values below saturation into the
       counter registers at the top level, because the register file has no
       unit testbench; sat_hist_w1c (see R4-7)
   * - DR-13
     - A stuck droop level 1 blocks later lowerings; an emergency into P1 or
       P0 skips gating; 2-bit tags alias.
     - Medium
     - A droop-held raise can be redirected; redirects into P1 and P0 take
       the gate and retention steps; 4-bit tags.
     - tb_top dr13_droop_hold; dvfs dvfs_droop, dvfs_idle_states,
       dvfs_review_oldtag
   * - R2-1
     - A normal lowering during a raise becomes pending while the frequency
       step is withheld because the command is below the target, so the
       sequencer never finishes and never lowers.
     - High
     - A command below the in-flight target redirects the transition at
       once, whatever lowered it.
     - dvfs dvfs_review; tb_top dr5_emerg_raise
   * - R2-2
     - An emergency redirect classified against the settled state keeps a
       ratio above what the new VID allows, or raises the ratio on a rail
       that is going down.
     - High
     - Redirects compare the new ratio with the requested ratio; a lower
       ratio is requested first, a higher one only at step 6.
     - dvfs dvfs_review; assertion a_vid_lower in alb_dvfs
   * - R2-3
     - A trip whose ceiling is above an already lowered command raises no
       emergency, and the sequencer keeps a high frequency during a raise.
     - High
     - The earlier lowering already redirected the transition (R2-1), so
       the frequency is at or below the command's ratio.
     - dvfs dvfs_review; tb_top dr4_trip_sweep
   * - R2-4
     - A clock-gated cluster produces no events, so utilization stays zero
       and the policy never leaves P1 when work arrives.
     - Medium
     - New input ``i_work_pend``: while it is high at B the proposal is at
       least P2, still under the cap and every limit.
     - tb_top work_pend
   * - R2-5
     - A patch bank written after its CRC check and before the switch goes
       live unchecked.
     - High
     - Patch data and address writes get PSLVERR from ARM until the switch,
       refusal or cancel.
     - policy policy_rand_s1 to policy_rand_s3; tb_top parity_fallback
   * - R2-6
     - The shadow configuration commits at every boundary, so a half-written
       table goes live or raises a false error.
     - High
     - Commit only at a period boundary with CTRL.COMMIT_REQ set by
       software after its last write.
     - tb_top dr2_budget_edge, dr7_table_commit
   * - R3-1
     - A source raising an event every cycle into a log that once dropped
       an event turns every free slot into an OVERFLOW record, so every
       later event is dropped.
     - Medium
     - OVERFLOW waits while any pending queue is full.
     - tb_top evt_burst
   * - R3-2
     - The policy moved the P-state on headroom every period, so it acted as
       a second integrating power controller on the lagged 100 us average
       and fought the cap; the cap integrator wound up while the policy held
       the command; at a 160 us period the proposal rose too slowly to give
       the cap anything to bound. The 100 us average missed the budget by 36
       to 58%.
     - High
     - Headroom moves no P-state in the ROM rule; a held raise is applied
       again at every cap tick; the integrator rises only while the cap sets
       the command and is kept within one P-state of a command the policy
       holds; the ceiling dithers in a band of two P-states; P100 shift 6
       and gains KP 256, KI 48. The proposal still only bounds from below
       what the cap bounds from above, and limits still win. The
       integrator rule and the gains were changed again by D-1 and D-2,
       and the whole law was then replaced (C-1 to C-4). The ROM rule, the
       held raise and the ceiling above the proposal stay.
     - harness cap_step_p4, cap_step_p64 (both within 3% under the
       predicted-power law)
   * - R3-3
     - Reset in mid-traffic while the FLL runs at a high ratio: the FLL is
       not reset with the block, the boot assumes the reset ratio and lowers
       the rail to the boot VID while the cluster still runs fast.
     - High
     - In the first cycle out of reset the sequencer requests P0's ratio
       and waits for its lock, then requests it again with the next tag and
       waits for that lock before the first VID request (row S-3).
     - tb_top reset_busy, reset_midtraffic, boot_stale_lock_l186;
       harness corner_reset_midslew
   * - R3-4
     - The policy entry held for raises at cap ticks survived a reset, so
       the first cap tick after reset raised the proposal from a stale
       entry.
     - Medium
     - The held entry is reset with the rest of the control state.
     - tb_top reset_midtraffic; policy policy_rand_s1 to policy_rand_s3
   * - R4-1
     - A lock timeout and a redirect in one cycle: the sequencer raised one
       event a cycle, so REDIRECT was neither logged nor counted.
     - Medium
     - The sequencer has two event lanes, and LOCK_TMO has its own source
       in the event log (eight sources). Both records are written with the
       same timestamp.
     - tb_top lock_tmo_redirect; dvfs dvfs_lock_redirect; assertion
       a_step_event_single in alb_dvfs
   * - R4-2
     - PATCH_CTRL bits written together: CANCEL won over REVERT and ARM,
       and REVERT over ARM, against the rule that they act in the order
       CANCEL, REVERT, ARM.
     - Low
     - The request resolution follows the written order, so the last bit
       decides.
     - policy policy_ctrl_together; harness patch_ctrl_together
   * - R4-3
     - PARITY and CRC_FAIL due in one cycle: STATUS.CRC_ERR was set in the
       cycle of PARITY, one cycle before CRC_FAIL was stamped.
     - Low
     - Each policy status bit pulses in the cycle its event is stamped.
     - policy policy_evt_collision
   * - R4-4
     - A LIVE read completing in S0 returned aligned 1 with the old
       PERIOD_ACT and BUDGET_ACT.
     - Low
     - LIVE.aligned reads 1 from S0+1, like every register loaded in S0.
     - harness sync_cycle_access
   * - R4-5
     - A redirect abandons a settle wait whose timeout ends one cycle later:
       the next VID request showed in the cycle in which the old wait ended,
       which the specification forbids.
     - Medium
     - The VID step is also held while a pending settle wait has one cycle
       left.
     - dvfs dvfs_emerg_late, dvfs_random_3; assertion
       a_vid_clear_of_settle_end; ``make formal`` dvfs_prove
   * - R4-6
     - Slot 17 of the slot chain was read by nothing, so a fault in it could
       not be seen at any port and its mutant could not be killed.
     - Low
     - The slot chain ends at the command slot.
     - ``make mutants`` (the row left the table with its line)
   * - R4-7
     - A saturated histogram bin that keeps counting after STATUS.HIST_OVF
       is cleared: the specification did not say whether the bit is set
       again in every cycle, which would keep o_irq up for good.
     - Low
     - STATUS.HIST_OVF is set only when an overflow bit goes from 0 to 1.
     - tb_top sat_hist_w1c
   * - R4-8
     - A brake that acts in the cycle in which the ungate of a raise out of
       P1 shows holds step 8, and its redirect to P2 requests P2's VID with
       the clock running while the settled P-state is still P1. The steps
       allow this, because the ungate came after the voltage and ratio had
       reached the raise's active entry, but an assertion in the sequencer
       also judged a VID request by the settled P-state and failed.
     - Low
     - No design change. The assertion judges a VID request by its target
       only, and a new assertion checks that the clock is ungated only
       after the voltage and ratio have reached an active entry.
     - dvfs dvfs_brake_ungate; assertions a_gate_on_move and
       a_ungate_settled in alb_dvfs
   * - B-1
     - A borrower with A = 10 W that needs 11 W beside an idle neighbour,
       with R = 3 W, is capped, asks and gets 13 W. The cap lifts, the
       reason turns POLICY and it stops asking, so the lease lapses and it
       is capped again. E becomes a square wave between A and A + R with a
       period of about 40 us and P100 stays 5 to 19% from E.
     - High
     - A borrower also asks while it holds a loan that it uses: G_in above
       0 and max(P10, P100) > A - BORROW_HYST.
     - harness borrow_b1_settled (E steady, 100 us average within 3% of E
       from 300 us, no oscillation wider than one P-state) and
       borrow_cap_target; tb_top borrow_ask; harness borrow_b1, the same
       case right after a budget cut. These harness lines pass under the
       predicted-power law.
   * - B-2
     - One instance reset and realigned by a sync that is on the grid,
       period and cap tick of its neighbour keeps a tag count that differs
       from the neighbour's for good, so every message is dropped and
       LINK_ERR floods the log. Two FREE_START instances also start a few
       cycles apart.
     - High
     - The tag count restarts in every ``i_gsync`` cycle, only instances
       aligned by a sync take part, LINK_ERR is logged once per run of
       drops and drops are counted.
     - harness borrow_realign; tb_top borrow_tag_sync, borrow_first_cycle
   * - B-3
     - An exchange at T+16 fixes a grant almost a full tick before its
       lease, so a lender reset after the grant, or an allocation cut below
       G_out, leaves the sum of E above the sum of A for up to 20 us.
     - Medium
     - The exchange runs in the last 66 cycles before the tick that starts
       its lease, so each case lasts at most one lease plus 48 cycles.
     - harness borrow_b3, borrow_reset_each (conservation accounted
       exactly); ``make formal`` borrow_prove_direct, borrow_prove_long
   * - B-4
     - LEASE logged on every change of G_in or G_out: a lender with S below
       R changes G_out at nearly every tick, the event FIFO stays full and
       LIMIT_ON, DROOP and RESYNC events are dropped.
     - Medium
     - LEASE only when a lease on a side starts or ends; amounts in status
       registers and telemetry.
     - harness borrow_b4; tb_top borrow_lease_evt
   * - B-5
     - A lender whose mailbox was never written (A = 0xFFFFF) or whose cap
       is disabled lends LEND_MAX for good, backing the loan with budget it
       never enforced, and a check that sums the A registers passes.
     - Medium
     - Lend only with CAP_CFG.EN set and an allocation that came from a
       budget transfer; the harness sums the allocator's handouts.
     - harness borrow_chain_b5; tb_top borrow_b5
   * - R5-1
     - A lender whose load steps up is held near A - G_out by its own cap,
       so its surplus stays near G_out - LEND_MARGIN and it keeps lending
       for several exchanges (2.5 W still lent 200 us after the step).
     - Medium
     - A capped lender (R5-2) has no surplus.
     - harness borrow_lender_step
   * - R5-2
     - A borrower held at A by a cap that alternates P14 (reason CAP) and
       P15 (reason POLICY) asked only at the exchanges whose T-66 fell on a
       CAP decision, the third after borrowing was enabled in one run.
     - Medium
     - An instance counts as capped in an exchange when the reason was CAP
       in any cycle since the previous exchange's T-66.
     - harness borrow_b1_settled
   * - D-1
     - A budget cut and, 10 us later, a raise to just below the need at
       P15: the ceiling falls to P11 and the integrator rises only on ticks
       where the ceiling sets the command, with a small error near the top
       P-state, so the 100 us average stays 3.7 to 5.3% below the budget
       until 460 to 470 us after the raise.
     - High
     - The integrator moves at every cap tick unless a limit sets the
       command, and is clamped to one P-state above the command only while
       the policy holds the command below the ceiling.
     - None now. The dithered law was replaced by the predicted-power law
       (C-1 to C-4), and this fix left with it. Harness borrow_b1,
       borrow_b1_direct and the cap_campaign lines covered it under the
       old law. They stay in the manifest and pass under the new law. A
       cut followed by a raise under the new law is covered by C-1.
   * - D-2
     - Gains in milliwatts: a cluster at about 0.5 W per P-state (low
       activity, low P-states) converges about 15 times slower than one at
       7 W per P-state, so a step at low power needs more than 600 us.
     - High
     - The error is taken relative to the budget through its octave and a
       16-entry reciprocal table, with no divider; CAP_GAIN resets to KP
       512, KI 96.
     - None now. The relative error and its reciprocal table left the
       design with the dithered law. The new law's gains act on PPB -
       P100B in milliwatts, with I clamped to a share of E (C-1, C-2).
   * - D-3
     - c moves from 5.9 to 6.14, the base moves to 6 carrying a dither sum
       near 1, and the command goes P7 and then P5 in one 100 us block
       (span 2).
     - Medium
     - The dither restarts on a change of base, and the base band widens
       to 3/16 P-state.
     - None now. The base, the base band and the dither left the design
       with the dithered law. The span check of every harness cap line
       and of ``make sweep`` applies to the new law.
   * - D-4
     - A large cut drives the ceiling down to the proposal, so the reason
       reads POLICY, and the released clamp to one P-state above the
       command cuts the integrator from 9.7 to 3.0, leaving a climb of
       about 150 us.
     - Medium
     - The clamp applies only while the ceiling is above the command.
     - None now. The clamp left the design and the model with the
       dithered law.
   * - C-1
     - Level 0.7, floor P2, a cut from 32,707 mW to 4,336 mW: the
       prediction places the ceiling on P3/P4 at once, but a correction
       that integrates E - P100B sums about -154,000 mW ticks over the ten
       ticks by which the boxcar lags, and at a gain of 0.01 a tick the
       ceiling falls to P2/P3 and the 100 us average is 31% low at 300 us.
       Any gain that removes a 5% bias of the prediction within 300 us
       winds up in this way.
     - High
     - I integrates PPB - P100B, where PPB is the boxcar of the corrected
       prediction PP[p] - I for the state each window ran at, over the same
       windows and blocks as P100B. A step of E, lo or n moves both alike.
       I is signed with 8 fraction bits, and the reset gain is KI 6553 at
       ESHIFT 8 (0.1 a tick) with KP 0 (since rows G-2 and G-4, KI 26214
       and KP 8192).
     - tb_top pred_c1_cut_raise: from the reset budget, a cut into P3/P4
       and a raise into P6/P7, 33 ticks each. At every tick CAP_STATE,
       CAP_CORR, BUDGET_EFF, POWER_BOX and all sixteen PRED are read and
       compared with the model, the ceiling in LIVE is checked against j
       and n, lo and n are recomputed from PRED, E and I,
       I must stay within 2% of E, and POWER_BOX within 3% of E from the
       31st tick after each step. Then a cut into P2/P3 with a biased load
       and KP 3277. ``make sweep`` (979 budgets
       at floors P2 to P4, every sliding 100 us window of the plant
       power). Harness cap_campaign lines (``make release``, all sixteen
       within 3%). tb_top pred_live_ceiling: LIVE read in every cycle
       from B to B+17 of ticks that cut and raise the ceiling.
   * - C-2
     - A limit (Vmax at P14 with E between PP[14] and PP[15]), the QoS
       floor (P4 with E just above PP[4]) or the proposal at lo or hi: the
       reason alternates with the pattern, an integrator of the budget
       error held on the ticks that the cap does not set winds by a whole
       step, and a later cut lands on P5/P6 (60% over) or a raise stays 10%
       low.
     - High
     - The error is the predictor's, not the budget's, so I moves at every
       tick whoever sets the command and needs no hold. This is the
       anti-windup. I is clamped to plus or minus floor(E / 8) mW.
     - tb_top pred_c2_vmax_lo (VMAX 115 holds lo), pred_c2_floor_hi
       (QOS_FLOOR 4 holds hi) and pred_c2_prop_lo (the proposal at lo),
       with the budget 40% into P3/P4: 25 ticks in which at least one tick
       must find the pattern overridden and I must stay within 2% of E,
       then the hold ends with a budget step and 36 ticks follow with
       POWER_BOX within 3% of E from the 31st. ``make sweep
       SWEEP_ARGS="--cases=holds"`` (64 runs with Vmax, the
       floor or the proposal at lo or hi before a step). tb_top
       pred_clamps: I driven to both of its clamps.
   * - C-3
     - After reset, with a table that has no PP[q] at or below E' and a
       budget written before the first sync: lo = 0, n = 0, the ceiling
       is P0 and the boot goes to P0. Every later window is gated, so no
       prediction is ever formed and the cluster stays in P0.
     - High
     - A valid bit of the table, cleared by reset and by a table adoption
       and set by the next move. While it is clear the ceiling is 15 and I,
       lo, n and j hold. PP reads 0 after reset, and the bit shows in
       CAP_STATE.
     - tb_top pred_c3_early_budget and pred_c3_early_budget_floor1: a
       budget below PP[1] and QOS_FLOOR 0 or 1 written before the first
       sync. Until the first table every tick must read the valid bit 0,
       ceiling 15, lo 15, n, j and I 0 with a command of P2 or above; then
       lo must reach 0 with the command at or above the floor, and a raise
       into P3/P4 is held to 3% (POWER_BOX). The same follows a reset of
       one to four cycles in mid-pattern, with CAP_STATE read in the first
       cycle after it and the budget written again before the realigning
       sync. pred_adopt: after each of four adoptions CAP_STATE reads the
       valid bit 0 and PRED(5) its old value, and a cap tick at a
       restarting sync with the bit 0 gives ceiling 15 with lo, n and I
       held. pred_adopt_move: adoptions stamped at +190 to +193 of a
       window end, the valid bit read in the cycle before the stamp and in
       it. pred_reset: four resets in mid-pattern with an access in the
       first cycle after each, and every cap register at its reset
       value.
   * - C-4
     - After a restarting sync whose phase puts the snapshot of a cap tick
       inside the rewrite of PP, a load step gives a snapshot with new
       PP[0..3] and old PP[4..15]. With E' = 5,940 mW lo becomes P6 instead
       of P3 for one tick.
     - Low
     - The table is formed in a working copy and moved to the one that the
       cap reads in one cycle, S0+400(k+1)+191, so a snapshot holds one
       whole table whatever the phase of the ticks.
     - tb_top pred_c4_resync_forming: nine restarting syncs at
       S0+400(k+1)+d for d = 0, 1, 2, 72, 100, 190, 191, 192 and one drawn
       from 3 to 189, each 250 cycles after a load step. The tick at the
       sync must find lo and n of the whole old table up to d = 191 and of
       the new one at 192, and j reads 1 after it. pred_regs: PRED read at
       +189 and +192, or +191 and +194, of a window end, on both sides of
       the move. tb_top pred_live_resync and pred_live_resync_late: LIVE
       around restarting syncs from B+1 to B+15 of ticks that move the
       ceiling, except the ceiling field in the sync's own cycle (see
       ``doc/known_issues.rst``). est est_seed1 to est_seed3 compare PP,
       its valid bit and PPB with the fixed-point model in every cycle.
   * - R6-1
     - A raise completes in the cycle a limit lowers the command (tb_top
       dr5_emerg_raise on an earlier random draw): the model accepted
       DVFS_DONE inside a window and took a REDIRECT as optional, the
       optional record held a slot in the model's FIFO, and after overflow
       the two logs kept different records.
     - Medium
     - The specification gives one sequencer decision a cycle, the cycle of
       every request, step and event, and the data of TABLE_ADOPT and
       LOCK_TMO; the model predicts every sequencer port and stamp, and
       records are compared in FIFO order.
     - tb_top dr5_emerg_raise (50 seeds under both simulators),
       redirect_at_done, lock_tmo_redirect, lock_at_timeout,
       adopt_at_timeout, dr7_table_commit, dr10_brake, dr13_droop_hold;
       harness droop_latency, model_random; dvfs unit tests against
       dvfs_ref
   * - R6-2
     - With the log full and EVT_LO freeing one slot at a time,
       STATUS.EVT_OVF rose in the model one or two cycles before the
       design, and whether a record was written could depend on an APB
       read being in its setup phase.
     - Medium
     - EVT_OVF and the drop count in the cycle after a drop, the writer's
       pick from the state at the start of the cycle, and a head fetch in
       the cycle after every pop that leaves a record in the RAM, in which
       the writer holds; EVT_LO takes no wait state.
     - tb_top evt_pop_full, evt_burst, sat_evt_drops; harness
       droop_latency_log, model_random_log; ``make formal`` evlog_prove
       (f_write_rule, f_write_pick, f_sts_ovf), evlog_drop_rule
   * - R6-3
     - An idle sequencer cycle that dropped a table commit with unchanged
       VID and ratio columns started no transition, so a command met in
       that cycle started one cycle late.
     - Low
     - The commit is dropped and the transition starts in the same cycle.
     - dvfs unit tests dvfs_random_1 to dvfs_random_4 against dvfs_ref
   * - R6-4
     - The two-unit borrowing proof gave both units one schedule even after
       only one was reset. With a schedule per unit, a sync that restarts
       one neighbour and not the other (different PERIODs) leaves a
       borrower with a GRANT that no G_out backs for one lease.
     - Medium
     - Each unit has its own schedule, tied only from a sync that both see.
       Linked instances must run the same PERIOD (specification, "Resets
       and syncs"); the case with different PERIODs is kept as a known
       issue.
     - ``make formal`` borrow_prove_direct, borrow_prove_long (split
       schedules), borrow_restart_apart (expected counterexample)
   * - R6-5
     - The conservation check ran at cap ticks only, although a mailbox
       commit changes A at any decision boundary, so an excess inside a
       lease was not measured.
     - Medium
     - The harness checks at every decision boundary and accounts the lost
       lease in force up to the tick that ends it.
     - harness borrow_b3, borrow_reset_each, borrow_realign and every other
       harness test
   * - H-1
     - Hint at h with lead 20, PRE 8 and HOLD 8 and a stretch that doubles
       the cluster period: the window h+12 to h+27 ends before the step,
       which issues at h+28 into a full-speed clock.
     - High
     - The hint is a level, held while the step is pending, with the lead
       counted down only for engine cycles that pass; every cycle is
       judged, so the window follows the moving issue cycle.
     - tb_top hint_level; harness hint_launch_on (lead counted in cluster
       cycles, launch delayed while stretched)
   * - H-2
     - A commit lowers DUTY_MAX from 200 to 40 in mid-window after 160
       cycles were reserved, and 160 stretched cycles exceed the bound.
     - High
     - A committed DUTY_MAX is taken only at an allowance window start.
     - tb_top hint_duty; ``make formal`` hint_prove (allowance bound with
       DUTY_MAX changed at any commit)
   * - H-3
     - One step hinted in every cycle with leads 20, 19, 18 naming one
       issue cycle: four hints reserve 64 cycles for a 16-cycle stretch and
       a second launch in the window is refused.
     - Medium
     - A hint is charged only its new cycles; a hint with none is absorbed
       without charge and counted.
     - tb_top hint_every, hint_overlap
   * - H-4
     - Lead 0 with HOLD 1 or 2: the window is empty, but the hint is
       counted as taken and charged.
     - Low
     - An empty window is refused as late; the charge is the new cycles.
     - tb_top hint_late
   * - H-5
     - A step field of 0 to 15 sixteenths cannot name idle to full array.
     - Low
     - step encodes step + 1 sixteenths, so 15 is the full array.
     - harness hint_launch_on (launch from idle hinted with step 15)
   * - H-6
     - A source clipped in every allowance window logs one HINT_CLIP a
       microsecond and fills the log in 128 us, so later trip, limit and
       droop records are dropped.
     - High
     - HINT_CLIP only for the first clipping window after one without
       clips, with its count.
     - tb_top hint_clip, hint_flood (1 ms flood, then a thermal trip whose
       record reaches the log)
   * - H-7
     - The allowance bound needs over 800 cycles from reset with a 64-bit
       vector, too deep for a proof in CI.
     - Medium
     - Window length, lead and HOLD widths and vector width are parameters;
       the proof runs at a reduced size and states its depth.
     - ``make formal`` hint_prove, hint_cover (sizes and depths in
       ``doc/formal.rst``)
   * - H-8
     - Raise from P3 to P15 with PSTATE_MIN 8: the settled P-state stays 3
       through the lock wait while the clock ramps toward P15 speed, and
       full-array hints are refused.
     - Low
     - PSTATE_MIN is compared with the higher of the settled P-state and
       the command.
     - tb_top hint_raise
   * - H-9
     - 32-bit counters of hint cycles saturate in about 11 seconds.
     - Low
     - 48-bit saturating counters with a sticky overflow bit, freeze and
       clear.
     - tb_top hint_sat
   * - T-1
     - Budget between P3 and P4 of the reset table that needs three upper
       ticks in ten. The 100 us EWMA (time constant about 64 us) swings with
       the dither pattern, the proportional term moves the ceiling by
       several counts within one pattern, the count wanders from 0 to 4 and
       sliding 100 us windows reach 3.3 to 3.5% from the budget.
     - High
     - A ceiling pattern was built in the RTL and the model for this case:
       a loop on a 100 us boxcar of P1us, a count of upper ticks out of ten
       placed from a fixed spread table, and a dead band. It measured far
       worse than the dithered law (``make sweep``: 263, 243 and 243 budgets
       over 3% at QoS floors P2, P3 and P4, worst 21.48%, against 15, 8 and
       2 for the dither on the same plant), so it was removed with its
       register fields. The boxcar stays in POWER_BOX. The dithered law
       was in turn replaced by the predicted-power law, whose pattern is
       one run of n upper ticks in every ten and whose correction works on
       the boxcar (C-1 to C-4).
     - ``make sweep`` of the predicted-power law (the dithered law was
       measured by ``make sweep`` on the tree before the law changed); est
       unit est_boxcar. The harness cap_campaign lines at QoS floors P1 to
       P4 pass under the predicted-power law.
   * - T-2
     - Cap dithering P3/P4 with three upper ticks in ten and a trim decided
       on whole intervals of four ticks, needing two clean intervals in a
       row: the command changes at ticks 0 and 3 of every ten, so no state
       has two clean intervals in a row and no trim rises, though P3 is
       held 60% of the time.
     - Medium
     - A clean count per state in 1 us windows; a window at no state
       leaves every count alone, only a failure at the state restarts its
       count; rises are judged at B+16 of every cap tick once the count
       reaches TRIM_CLEAN.
     - tb_top trim_clean_rise, and trim_dither_rise (both trims rise while
       the cap's pattern moves the command between P3 and P4, Verilator in
       ``make test``, the team simulator in ``make release``);
       harness trim_energy_on (mean trimmed VID per P-state, two of the
       four instances capped) and cap_step_p4_trim (the cap target with
       trims on, one rise or more required)
   * - T-3
     - Long decision interval: a downward move starts, a launch during its
       settle wait crosses the guard threshold to level 3, the DROOP limit
       drops the command, and on the return the same trimmed VID is
       latched again because the backoff waits for the next decision.
     - Medium
     - No downward trim move starts at droop level 1 or above; a droop rise
       backs off (level 1) or clears (level 2 or 3) the target's trim in
       the next cycle and starts the hold-off; a trim below the latched
       one redirects the transition at once to the higher VID.
     - tb_top trim_droop_move, trim_backoff_levels, trim_holdoff;
       ``make formal`` trim_prove (no downward move at level 1 or above,
       no rise inside the hold-off)
   * - T-4
     - P10 with a hinted launch every 20 us: every launch is pre-stretched,
       the windows are droop-free and the trim climbs; a clipped or late
       hint, or HINT_EN cleared, lets one launch run unstretched on the
       lowered rail into level 2 or 3.
     - Medium
     - A window with ``o_pre_stretch`` high in any cycle restarts the
       state's clean count; a commit that clears HINT_EN or lowers
       DUTY_MAX clears every trim from B+2.
     - tb_top trim_hints_clear, trim_stretch_restart; harness
       trim_hints_on
   * - T-5
     - P4 (VID 120) trimmed by 15 steps with a linear V^2 slope per step:
       the factor is 2.0% low and a linear leakage slope 4 to 8% low, so
       the estimate is about 2.5% low and the plant can sit over 3% above
       the budget.
     - Low
     - V2 scaled by ((VID - g) / VID)^2 from a per-state reciprocal of
       VID^2 (TRIM_RSQ, within one count of exact), VLEAK by a per-state
       ratio per step (TRIM_LR) to the power g with rounding per product;
       computed at every window start from the trims in force and used by
       the next window end; the double model computes the same in real
       arithmetic.
     - tb_top trim_est_factor (bit-exact against the fixed-point model at
       g = 1 to 15 for every state); harness est_accuracy and the cap
       campaign with trims on
   * - V-1
     - CLEAR at W, then VISIT_ADDR at W+2: the fetch of entry 0 and the
       sweep's write of word 1 or 2 meet on one macro with no arbiter. If
       the fetch wins, a word keeps its old count in a bank reported clear.
       The same holds for an access in the first cycle after reset, during
       the reset sweep.
     - High
     - While any sweep runs, a VISIT_ADDR write only loads the address and
       VISIT_DATA gives PSLVERR without a fetch; one request multiplexer per
       held macro, sweep first; proof with APB unconstrained.
     - tb_top visit_sweep_access, visit_first_access, visit_clear_fetch;
       ``make formal`` visit proof (no two requesters on a macro)
   * - V-2
     - A bulk read wraps to entry 0 and fetches the count 1,234 of epoch N;
       CLEAR and a swap follow, and the first VISIT_DATA of the next
       readout returns 1,234 from a bank that was cleared and is now live.
     - Medium
     - The fetched entry is dropped when a sweep starts or a swap is taken,
       and the entry at VISIT_ADDR is fetched again after the sweep and in
       B+4 of the swap.
     - tb_top visit_wrap, visit_clear_fetch
   * - V-3
     - CLEAR at W, then SWAP at W+2 on a bank already clear, PERIOD 1: the
       swap is taken with most of the sweep still to run, which then zeroes
       either the new live bank's increments or unread entries of the held
       bank.
     - High
     - The clear flag drops when a sweep starts and rises when it ends, so
       a swap is refused while any sweep runs; the sweep latches its bank at
       its start; proof that the sweep never drives the live bank.
     - tb_top visit_refuse, visit_random; ``make formal`` visit proof (the
       sweep never on the live bank)
   * - V-4
     - A restarting sync at B+16 with SWAP pending takes the swap while the
       increment of B is in flight: its write-back lands in a bank already
       handed to the readout and meets a fetch, or the visit of B moves
       into the next epoch.
     - Medium
     - The bank of a visit is latched with its index at B; the old bank
       passes to the readout, to CLEAR and to EPOCH_READY in B+4 of the
       swap, after its last increment has written back.
     - tb_top visit_resync_swap (restart at B+16 to B+21, epoch fields and
       held bank against the model)
   * - V-5
     - The planned proof that every completed decision adds one to one
       entry is false for a saturated entry, a double-bit error (restart at
       1) and a decision during the reset sweep, and cannot close under
       induction from macros that are not reset.
     - Low
     - Restated: after the reset sweep each counted decision changes exactly
       one entry of the bank latched at B, to min(count + 1, 2^32 - 1) or
       to 1 on a double-bit error, and no other entry; during the sweep
       none, and the decision is counted as missed.
     - ``make formal`` visit proof at 16 entries; tb_top visit_saturate,
       visit_ecc, visit_sweep_edge
   * - A-1
     - Strap low, a table U switched in by CRC only, then LOCK before the
       next boundary, which leaves a revert to the ROM pending. CANCEL, or
       an ARM of the other bank with a bad tag, drops that revert, and U
       stays in use for good with authentication required.
     - High
     - The bank in use carries an authenticated flag, set only by a switch
       whose check passed a tag check. While authentication is required and
       the flag is clear, every lookup takes the ROM and the revert is taken
       at the next boundary. Both are conditions on the state, so no request
       can drop them.
     - tb_top auth_lock_unauth (LOCK followed by CANCEL, by an ARM with a bad
       tag in B-1 and by nothing, and LOCK in B+3 and B+4), auth_lock_crc;
       ``make formal`` patch proof
   * - A-2
     - Version 7 switches in and AUTH_FLOOR becomes 7. A reset returns
       AUTH_FLOOR to 0, and the bank that still holds the authentic version
       3 is armed again with its tag, so version 3 runs after version 7.
     - High
     - The effective floor is the largest of AUTH_FLOOR and the fuse input
       ``i_auth_floor``, which a reset does not touch. The version is
       compared again at the switch boundary, so a floor raised between a
       pass and its switch refuses the switch.
     - tb_top auth_rollback (fuse floor 0 and 7 after the reset),
       auth_floor_raise, auth_fuse_edge (fuse floor raised between the pass
       and its switch)
   * - A-3
     - One upset of the bank-select or LOCK flop bypasses authentication
       whatever guards the pass result, so a multi-bit pass code protects
       nothing.
     - Medium
     - None in the design. Fault injection and other physical attacks are
       outside the threat model, and the design claims no upset hardening.
     - None, because the claim was removed
   * - A-4
     - Strap low, ARM in A, PATCH_CRC written in A+10. The released design
       accepts the write and compares the new value, while a lock without a
       mode condition would refuse it.
     - Low
     - PATCH_CRC, PATCH_VERSION and PATCH_TAG0 to PATCH_TAG7 are locked only
       while the running check includes the tag check.
     - tb_top auth_crc_only_write, the released patch lines
   * - M-1
     - QoS floor 0, the budget between PP[0] and PP[1], the cluster gated
       for longer than FRESH ticks: no state is fresh. If the valid bit
       followed freshness, the ceiling would go to 15, pending work would
       raise the command to P2, a used window would set valid again, and
       a P0 to P2 swing would repeat every FRESH + 2 ticks. At floor 1 the
       same adds a P2 tick worth 21% of the budget.
     - High
     - The valid bit keeps its meaning (reset and table adoption only).
       With no state fresh every entry takes the single activity, which
       every entering window still updates.
     - ``make sweep SWEEP_ARGS='--cases=gated --levels=1.0,0.5'`` with and
       without ``--law=state``: 900 us gated holds at floors 0 and 1 with
       the budget in P0/P1 and P1/P2, commands within P0..P1 or P1..P2,
       span one P-state, the same run for run under both laws. tb_top
       pred_m1_gated_hold and pred_m1_gated_hold_floor1 (24 gated ticks
       at floors 0 and 1 with the valid bit 1 and the ceiling at 1 or
       below, ceiling compared with the model at every tick).
   * - M-2
     - Share 0, level 0.8, the budget at 5,200 mW in P6/P7 with n = 5. A
       40 us idle gap walks the policy from P6 to P4 and stamps P6, P5 and
       P4 with the idle activity while P7 keeps the compute activity.
       After the launch PP[6] reads 175 mW, n = 9, and the average is 8.7%
       over for up to seven ticks.
     - Medium
     - An entering window at a fresh state that moves its activity by
       more than BAND / 256 of its old value ends the freshness of every
       other state, which takes the fill until it is visited again. The
       sweep keeps BAND 32 (16 and 64 gave the same figures) and rejects
       scaling the other states.
     - ``make sweep SWEEP_ARGS='--cases=idle --levels=1.0,0.7'`` at shares
       0 to 0.5 and with ``--memory=1``, and ``--cases=load`` at share 0.3.
       The load steps meet the target under the per-state law (none of 48
       over 3%, against 12 under the single activity), but the idle-gap
       excess was larger than under the single activity in 14 of 15 pairs
       and loads before idle windows were left out. With the rule of row
       I-1 to I-4 the largest excess at a launch after an idle gap is 13.3
       to 13.9% in P3/P4 under both activities, against up to 126.81%
       before (``--cases=idle`` and ``--cases=idledrain``, "Sweep results
       with idle windows" in ``doc/verification.rst``); harness
       cap_idle_gap prints it. tb_top pred_m2_idle_launch (a load step past the band, drains, idle
       gaps and launches, with the policy free to walk down in the last
       two gaps; PRED, CAP_STATE and CAP_CORR compared with the model at
       every tick).
   * - M-3
     - Share 0.5, floor P2, the budget below PP[2] for longer than FRESH
       ticks, then raised to 14% into P2/P3: P3 is stale and filled from
       P2, its step reads 2,596 mW instead of 854, n = 0 holds for good,
       and the average stays 2.1% under the budget (1.6% over for n = 10
       with lo stale).
     - Low
     - None in the law. A forced probe tick at the partner would put up
       to a whole tick share (about 4% at P2/P3) over the budget in its
       window, more than the pinned error.
     - ``make sweep SWEEP_ARGS='--cases=floorhold --levels=0.7
       --fixed-share=0.5'`` (5%, 14%, 86% and 95% into every pair after
       600 us at the floor, floors P2 to P4) with ``--law=state``: none of
       144 over 3%, worst 2.12%, and at 14% and 86% into P2/P3 the count
       was 1..2 and 9, not pinned. At share 0 the same case gave none
       over 3%, worst 1.48%.
   * - I-1
     - A window counts as busy only if work is pending in all its cycles.
       A stream of kernels that empties the queue for a cycle between
       kernels leaves no busy window, so from reset no table forms and the
       ceiling stays at 15, and with a table a load step is never learned
       while the correction sees no error. A held load with a 1 us gap
       every 10 us entered as measured leaves the average about 10% under
       the budget.
     - High
     - A window is idle only if work pending was low in at least 64 of
       its 400 cycles, so a stream of kernels with short gaps is learned.
       Idle windows, the windows held back before them and the window
       after an idle one leave the activity alone. Every steady window,
       idle or not, enters its prediction in PPB. The first form of the
       rule, idle only with work pending low in all 400 cycles, missed the
       held-load case by 10 to 59% with the gap across two windows, and
       by up to 7.45% at two gap positions on one window, where the
       window after the gap holds the ramp of the load back.
     - tb_top pred_i1_dips (a dip of 1 to 12 cycles in every window, load
       steps learned within a pattern, 3% after a budget step) and
       pred_i1_bubbles (a 1 us gap every 10 us, 3% from 300 us after a
       budget step and a load step); harness cap_step_p4_bubble (gap on
       one window and across two); ``make sweep SWEEP_ARGS='--cases=bubble
       --levels=1.0,0.5 --gap-shift=S'`` for S = 0 to 7 and
       ``--cases=dip``
   * - I-2
     - Work pending stays high through a drain of 400 to 1,600 cycles at
       the end of a phase. Drain windows at 0.91, 0.60 and 0.27 of the
       compute activity enter, the activity falls to 0.52, the band ends
       the partner's freshness, lo becomes P6 with the budget in P3/P4,
       and the launch runs at about 1.9 times the budget.
     - Medium
     - A used window enters only if each of the next D = 5 windows is
       clean and not idle, and then at the end of the last of them.
     - tb_top pred_i2_drain (drains of 400 to 1,600 cycles into gaps of 20
       to 150 us, the table at each launch within 2% of the one before
       the drain, compared with the model at every tick); ``make sweep
       SWEEP_ARGS='--cases=idledrain --levels=1.0,0.7'`` with D = 3 to 6
   * - I-3
     - After reset the cluster idles, no window is used, no table forms,
       the ceiling is 15 and the policy climbs, so the first launch after
       boot runs at P15, about eight times a P3/P4 budget, for well over
       10 us.
     - Medium
     - ACT_INIT (PRED_CFG, reset value 48,000) is the activity until a
       window has entered after reset, and the first table forms from it
       at the first window end at which the reciprocals are complete.
     - tb_top pred_i3_boot (the first table from ACT_INIT at its reset
       value, 0, 24,000 and 96,000, commits of ACT_INIT while idle and
       after windows entered, launches with and without a table); ``make
       sweep SWEEP_ARGS='--cases=launch'`` with and without
       ``--act-init=0``
   * - I-4
     - With stamps of four bits and a modular age, an 18-tick pause makes
       the states of before the pause look two ticks old. A state last
       learned at 0.35 of the load comes back fresh while the load is 1.0,
       lo jumps to P10 and the cluster draws about 2.3 times the budget.
     - Medium
     - An age counter per state, cleared by an entering window at that
       state and saturating at FRESH + 1.
     - tb_top pred_i4_gaps (gaps with no entering window of FRESH + 1, 16,
       18 and FRESH ticks) and pred_i4_gap_long (300 ticks), PRED compared
       with the model at every tick and PP[3] required to take the
       activity of a state above it; estimator unit line est_pred_ages
   * - S-1
     - Issue hints about every 250 cycles, level-1 droops of 2 to 10 cycles
       about every 330 cycles, or a gap of 70 to 90 cycles without work
       pending in every window: every window is stretched or idle, no
       window enters the activity after a load step, the correction sits at
       its clamp and the 100 us average lies 16 to 56% above the budget.
       With a window idle at 200 cycles without work pending, a gap of 200
       to 260 cycles in every window gives the same, 29.9 to 32.3% above.
     - High
     - A window is idle only with no cycle of work pending, the activity
       is learned per busy cycle and the busy share U of the blocks scales
       the table, and PPB takes each window's prediction from the table of
       the latest cap tick. A stretched window is clean unless none of the
       five windows before the previous one was stretched, so only a
       launch's stretch holds windows back.
     - harness cap_step_p4_hintload, cap_step_p4_droopload,
       cap_step_p4_dipload, cap_step_p4_gapload_short;
       cap_step_p4_gapload (gaps of 200 to 260 cycles) is a known failure,
       5.85% against 30.34% before; ``make sweep
       SWEEP_ARGS='--cases=gapload'`` (and hintload, hintsparse,
       droopload, dipload)
   * - S-2
     - TRIM_CLEAN of 2 windows: every state that the ceiling pattern visits
       gains a trim step at every cap tick of its visit, and the pattern is
       placed from a table one trim step behind, 3.1 to 6.2% off the budget
       for more than 300 us.
     - Medium
     - A rise needs the command to leave the state or ten cap ticks at it,
       and under CAP no trim above that of the state above plus one. The
       table takes the factors of the requested trims ("Vmin trim",
       "Rises").
     - harness cap_trim_clean50, cap_trim_clean2, cap_trim_clean2_b3627
       (worst 2.59%); model selftest; ``make sweep`` with ``--trim-cfg``
       and ``--margins=clean``; tb_top trim_rise_leave,
       trim_table_requested and trim_adjacent_cap (known failures until
       run on this design)
   * - S-3
     - A reset of the block alone while a raise waits for its lock: the old
       lock carries the boot's first tag and ends the boot's lock wait, and
       the rail falls while the FLL still runs near the old ratio, for up to
       653 cycles above the ratio that the rail allows.
     - High
     - The boot requests P0's ratio twice and moves the rail only after the
       lock of the second request. "Boot" states what the FLL must do for
       this to hold (locks in order, and at most one older request locks
       after a newer one shows).
     - tb_top boot_stale_lock_l186, boot_stale_lock_l754,
       boot_stale_lock_rand; dvfs dvfs_boot_oldlock,
       dvfs_boot_oldlock_slow; ``make formal`` dvfs_prove (f_boot_no_vid)
   * - S-4
     - The brake pin rises so that a raise's step 6 is decided two cycles
       later: the FLL is asked for the raise's ratio, above the brake ratio,
       three cycles after the pin.
     - High
     - Step 6 to a ratio above the brake ratio is held while the
       synchronized brake is high, and no other source of a request raises
       the ratio.
     - tb_top brake_sweep_raise, brake_sweep_adopt, brake_sweep_boot; dvfs
       dvfs_brake_raise; ``make formal`` dvfs_prove (f_brake_ratio)
   * - S-5
     - An EWMA of shift k once per microsecond has a time constant of
       1 / -ln(1 - 2^-k) windows, 7.5, 63.5 and 1,023.5 us at the reset
       shifts, and no shift gives 10 or 100 us.
     - Medium
     - Each EWMA takes a 16-bit coefficient M beside its shift (EST_EWMA0
       and EST_EWMA1), with reset values that give 10 us, 100 us and 1 ms.
     - tb_top ewma_tau, ewma_tau_1ms; est est_seed1 to est_seed3
   * - S-6
     - Paths from ``i_gsync`` pass through alb_sched, alb_cap and alb_arb
       into registers of other units and into ``o_prdata`` with no
       register, and every unit is laid out against its own port budgets,
       so the layout does not time them. ``make synth`` passed whatever its
       slack.
     - Medium
     - ``make synth`` fails on a negative or missing worst setup slack, and
       its report is the timing of these paths. They are listed as untimed
       after layout (``doc/implementation.rst``, "Paths through several
       units", and ``doc/known_issues.rst``).
     - ``make synth``
   * - G-1
     - A load that alternates between two levels within 10 us (15 and 4.5
       events a cycle, five windows each): the activity follows each window
       at k_act 1, every cap tick copies a table formed in the same phase,
       the table is biased by up to 27%, and I sits at its clamp with the
       100 us average 17.7% under the budget.
     - High
     - The activity enters per group of ten windows (one cap tick period),
       with ab_G = GA x 400 / GB over the windows of one state that passed
       their hold, and only with at least GROUP_MIN of them.
     - harness cap_step_p4_altload_p11, _p4 (harness figure pending);
       tb_top pred_alt_phase; ``make capcases-suite`` lines alt_a and
       alt_b: 0.88% and 0.49% (17.74% and 8.13% on the per-window law),
       alt_h5 at random offsets 0 of 12 over 3% (12 of 12 on the per-window
       law).
   * - G-2
     - A load step under the group entry: with e = PPB - P100B the error of
       the windows after the step stays in the boxcar for ten ticks, I
       integrates it at every one of them and winds towards its clamp. The
       load step from 5.25 to 15 events a cycle at QoS floor 2 put 4 of 4
       seeds over 3% (worst 6.60% at KI 6553, 9.65% at KI 26214).
     - High
     - The cap takes e = EB, the error of the latest block alone, so a
       transient enters I once. KI is 26214 at reset, so I takes a quarter
       of the block's mean error per window at each tick.
     - harness cap_step_p4_stepload (harness figure pending); tb_top
       pred_load_step_floor; ``make capcases-suite`` lines step_floor2
       (1.42%) and step_down (1.04%).
   * - G-3
     - A gap of 200 to 360 cycles without work pending in every window: the
       busy count of a block varies by about 8% from block to block, U
       loads every block that is more than an eighth away, and the table
       follows the noise of the gaps.
     - Medium
     - PRED_BUSY_JUMP = 2: U loads v only when they differ by more than a
       quarter of U, and otherwise takes an eighth of the difference. The
       target is still missed, and ``doc/known_issues.rst``, "Cap target",
       gives the figures and the limit set by the load.
     - harness cap_step_p4_gapload lines, cap_step_p4_gapload_long and
       _s111; tb_top pred_gap_every_window; ``make capcases-suite`` lines
       gap200 and gap300.
   * - G-4
     - A level that alternates with 0.43 of itself every two windows,
       after a step from 15 to 5.25 events a cycle, with the budget in
       P12/P13 at QoS floor 2: with KP 0 the cap settled on the integral of
       EB alone, and both seeds missed by 0.13 points (3.13%).
     - Low
     - CAP_GAIN resets to KP 8192, so the proportional term adds 0.125 EB
       to E' of each tick beside the integral.
     - harness cap_step_p4_altload_p12 (harness figure pending); ``make
       capcases-suite`` line alt_c: 0 of 2 over 3%, worst 0.89%.
   * - G-5
     - Load step from 5 to 10 events a cycle with half the events at a
       fixed rate, QoS floor 2, the budget in P7/P8: the upper state of the
       pattern, visited on one tick in ten, went stale at FRESH 12 while n
       dropped to 0, its entry jumped to its neighbour's activity, and 2
       of 6 seeds missed (worst 3.62%).
     - Medium
     - FRESH = 20 (ages of 0 to 21, five bits), so the upper state stays
       fresh through such a stretch.
     - harness cap_step_p4_stepload_share (harness figure pending); ``make
       capcases-suite`` line step_share: 0 of 6 over 3%, worst 0.83%.
   * - G-6
     - A held load with a 1 us gap every 10 us from the start: a group
       keeps exactly three windows of one state (the idle window, the
       window after it and the five windows before the next idle one are
       left out), so with GROUP_MIN 8 no group ever entered and A stayed
       at ACT_INIT. ``make sweep SWEEP_ARGS='--cases=bubble'`` put 36 of
       96 runs over 3% (worst 53%).
     - High
     - GROUP_MIN = 3. A load without idle windows fills whole groups, so
       nothing else changes.
     - ``make sweep`` with ``--cases=bubble``: none over 3%, worst 2.66%
       (2.92% with ``--gap-shift=6``); harness cap_step_p4_bubble.
   * - G-7
     - A load step under a held budget near the QoS floor: the band rule
       leaves the other states stale, and the first group at such a state
       took only half a step from the activity of the old load. One group
       is all that a visit of one tick brings, so the entry stayed wrong
       for several visits, and each visit's error entered I as well. The
       harness cap_campaign_floor2 lines (seeds 61 to 65) missed 3% by up
       to 6.76%, where the law with one window entering at a time met it.
     - High
     - A group that enters at a state that is not fresh loads A[p], as the
       first group after reset does.
     - Harness cap_campaign_floor2, _s62, _s63, _p1 and _p64 (``make
       release``) within 3%; ``make sweep`` and ``make capcases-suite``
       as in ``doc/known_issues.rst``.
