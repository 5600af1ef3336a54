Known issues
============

Each line is a failing test, a missed target, a check that was not run, a
feature not yet built or a weakness found by a probe or by reasoning, with
its reason. The tests of ``make test`` that are marked as known failures
(``xfail``) are each listed below, and one proof job, which ``make
release`` runs, is an expected counterexample.

Implementation
--------------

* The block is laid out unit by unit, not whole, because it synthesizes to
  about 83,000 cells. Paths between units are timed only against the port
  budgets of the SDC. No DRC deck beyond the router's own check and no LVS
  were run.
* Of the fourteen units, only alb_visit, alb_est, alb_regs and alb_cap
  were laid out again after release 1.3 (``tools/pnr.sh`` with those four
  units), and the other ten keep the layout figures of release 1.3, so the
  layout is not from one run of ``make pnr`` over every unit.
* The synthesis and layout figures are of the tree before the
  predicted-power cap law was merged. That merge rewrote alb_cap, added
  the prediction and the reciprocal divider to alb_est, changed alb_regs
  and added the table's ratio port to alb_dvfs. No run of ``make synth``
  or ``make pnr`` on this RTL is recorded.
* alb_regs.sv is 658 lines with its ports and assertions, just past the
  600 lines of logic at which a file is split. Its configuration copies
  were split off into alb_regs_cfg and alb_regs_cfg_tables.
* Hold is repaired to 20 ps past zero at the unit ports, against a 20 ps
  minimum input delay. This margin was chosen, not measured.
* Only the synthesized netlist, not a routed one, is simulated at gate
  level, without delays, and only with the e2e test and the reset check.
* Synthesized alone against the port budgets, alb_regs meets 2.5 ns at
  ``o_prdata`` by only a few picoseconds by the layout estimate. At the top
  level both ends of that path are registers.
* The full-size synthesis meets 2.5 ns with little margin: +6.8 ps in the
  timing report from ``i_gsync`` into the sequencer's target VID and +13 ps
  by the layout estimate (``make synth``). Synthesis trades spare time
  for area across the whole design, so a change in one unit moves the
  slack of others by tens of picoseconds. Five paths were restructured to
  get there (the sequencer's trimmed ratio limit and settle count, the
  borrowing grant compare and the two estimator multipliers), without a
  change of cycle at the ports.

Cap target
----------

* When the activity per core cycle depends on the P-state, the correction
  of the predicted-power law does not remove the offset that this leaves.
  The tables formed after windows at lo and at hi differ, the count n moves
  between two values from tick to tick, and PPB - P100B stays near 0
  because each window is predicted from a table formed after windows at its
  own state. With a tenth of the events at P15 not following the clock,
  ``make sweep SWEEP_ARGS="--fixed-share=0.1 --budgets=48"``
  (144 budgets) gives 6, 4 and 2 over 3% at floors P2, P3 and P4 (worst
  4.69%, P2/P3, 12.5% into the pair, about 300 us after a cut), against
  3, 1 and 0 for the dithered law that it replaced on the same budgets
  (worst 4.20%). The harness plants scale every event with the core clock,
  so no campaign line shows it. The figures are in ``doc/verification.rst``,
  "Predicted-power law in the sweep".
* Harness cap_step_p4_hints (``make release``) misses the target: the
  worst 100 us average is 3.39% from the budget, with a command span of
  two P-states, and every 100 us average lies below the budget. Two
  attempts are recorded in ``doc/verification.rst``, "Predicted-power law
  in the sweep". Leaving windows with a stretched cluster clock out of the
  used windows brought the line down to 3.39% from 5.6 to 10.4% (commands
  up to P9 to P14), and a slower activity shift (k_act 3) left it at 3.40%
  and slowed the answer to a load step, so k_act stays 1. The manifest
  line is not marked as a known failure, so ``make release`` fails on it.
* Four harness campaign lines are marked as known failures from the
  dithered law: cap_campaign_floor2 (one P2/P3 stretch, 3.51%),
  cap_campaign_floor2_s62 (P2/P3, 3.79%), cap_campaign_floor2_p64 (P2/P3,
  3.82%) and cap_campaign_floor3_s51 (two P3/P4 stretches, 3.29% and
  3.09%). No run of them with the predicted-power law is recorded, so
  whether they still miss is not known. The model of the law meets the
  target on all 979 budgets of ``make sweep``
  (worst 1.89%).
* No run of the other harness cap lines (cap_step_p4, cap_step_p64, the
  cap_campaign lines, the borrowing cap lines and cap_step_p4_trim) with the
  predicted-power law is recorded in ``doc/verification.rst``. Their
  figures there, and in the README where so marked, are from the dithered
  law.
* The harness tests do not run the double-precision model of the
  predicted-power law (activity, table, I, E' and n), which runs in ``make
  sweep`` only. They bound the boxcar against the real average of the
  same windows, and they still bound the relative error of the dithered
  law, which the model computes beside the new law and nothing in the
  design uses. I, lo, n, j and PP are exact integer arithmetic, and
  tb_top compares them with the design through CAP_STATE, CAP_CORR and
  PRED.
* ``make sweep`` without ``SWEEP_ARGS=--law=predict`` no longer runs the
  dithered law. The sweep selects a law only for ``--law=predict``, and
  the model's own default is now the predicted-power law, so the default
  ``--law=released`` runs the new law at its reset values but without its
  double-precision checks, and labels the run as the released law. The
  released-law figures in ``doc/verification.rst`` were taken on a tree
  whose model defaulted to the dithered law, and cannot be taken again in
  this tree without a change of the sweep.
* Budgets between the powers at P1 and P2 (a QoS floor of P1) are out of
  reach of any pattern of ten ticks per 100 us. The half tick share of
  that pair is 10.7 to 53.5% of the budget (44.3% at level 1.0 and 60 C),
  and 4.77% for P0/P1 with a floor of P0. Under the dithered law
  cap_campaign_floor1 measured three such stretches and requires only their
  span, which was one P-state in each:

  - 545 mW at level 0.35, 14.72% from the budget beside a half tick share
    of 17.60%;
  - 387 mW at level 0.35, 19.97% beside 17.67%;
  - 387 mW at level 0.25, 36.05% beside 13.05%.

  The last two lie above their half tick share, and we have not analysed
  why. The specification's "Cap controller" gives P2/P3 as about 2.1%.
  With the harness plant's leakage it is 1.62 to 2.11% (2.29% with the
  dynamic power only).
* At PERIOD 64 from reset, the first period boundary sees no utilization
  and the policy holds P3 for 160 us, so the first budget after reset is
  met only after about 350 us. The campaign measures steps, not the start.
* Under the dithered law the borrow_b1 set-up no longer reached the case
  of a budget just below the need at P15 on its own, because the faster
  climb raised the need it measures. borrow_b1_direct raises to 1.5% below
  the need at P15 to keep that case covered.

Borrowing
---------

* Linked instances must run the same PERIOD. With different PERIODs a sync
  can restart one neighbour and not the other, the restarting one abandons
  the exchange while the other completes it, and a borrower keeps a GRANT
  that no G_out backs for one lease. The proof job borrow_restart_apart
  (``make release``) shows the counterexample and is listed as an expected
  failure. The design
  does not detect the case.
* The harness conservation check skips a boundary whose decision was
  abandoned by a restarting sync or cut off by a reset before its
  telemetry (one boundary in the suite).

Verification
------------

* The hint proof at its second reduced size (``prove_lead4``: ALLOW_CYCLES
  20, LEAD_W 4, VEC_W 32) passed in 58 s alone and in 534 s in one run of
  ``.ci/run``, but was undecided after the 1,200 s job limit in another,
  on the same RTL. It is not in ``make formal`` and runs by hand. The job
  in ``make formal`` proves the same properties at ALLOW_CYCLES 12, LEAD_W
  3 and VEC_W 16.

* The sequencer unit reference does not compare a run whose brake is high
  in the first cycle after reset, because the specification gives no brake
  ratio there. This cannot happen at the top level.
* The data of a CRC_FAIL record is not compared when the checked bank was
  not loaded in full since reset, because the RAM content and so its CRC
  are unknown.
* The tb_top engine model of the issue hint tests lets one engine cycle
  pass in every second reference cycle while the clock is stretched. The
  model judges hints from the design's own ``o_clk_gate`` and
  ``o_settled_pstate``, so a fault on those ports is caught only by the
  sequencer comparison.
* The summary line of the random hint test prints the model's droop-entry
  counts, which are wrong after a HINT_CLEAR. The compared registers are
  not affected.
* Seed sweeps were run once, outside ``make test``: tb_top dr5_emerg_raise
  on seeds 1 to 50 under both simulators, and 15 other corner and
  design-review tests on seeds 1 to 50 under Verilator (735 runs) and on
  seeds 1 to 6 (up to 11 for some) under the other simulator. Only seed 22
  of dr10_brake failed, and it is now a manifest line. The LIMIT_ON record
  that release 1.1 could not explain came from the model's optional
  sequencer records (design review R6-1), and no seed of the present
  testbench reproduces the old draw.
* In CI the Verilator results of the tb_top and unit lines of ``make
  test`` come from the instrumented builds of ``make coverage``, and the
  harness runs from a plain build. The uninstrumented builds of tb_top and
  the unit testbenches run only when ``make test`` is run alone.
* No ``.ci/run`` of the tree with the predicted-power law is recorded.
  The last one, on the tree before that merge, passed in 601 s on eight
  cores (``doc/verification.rst``, "CI time").
* ``make release`` has not been run since CI and the release runs were
  split (``doc/verification.rst``, "CI and release runs"). Its runs were
  last made in the ``.ci/run`` of release 1.3, when every line ran in CI.
* The simulator compiles tb_top for every run, about 8 processor-seconds
  each, because its cache did not keep the compiled testbench.
* The simulator's line coverage does not count a ``return`` inside a
  function. In the last recorded ``make coverage``, made before the
  predicted-power law was merged, the 24 uncovered lines are such returns,
  in the reciprocal table of alb_cap (16) and in a function of alb_arb (8),
  and four of the five uncovered branches are returns in alb_borrow and
  alb_quant. The branches of the reciprocal table's case are all covered,
  and the table has since left alb_cap with the dithered law. The fifth
  uncovered branch is the saturation of the utilization sum in
  alb_est_mac, which no test reaches. Coverage of the new cap controller,
  the prediction and the divider is not yet measured.

Visit counters
--------------

* The visit proof (``make formal``, k-induction at depth 24) runs alb_visit
  at 16 entries with a RAM model that returns a free word on every read.
  It shows that each write-back is correct for the word read, that every
  other write is a sweep's zero and that no sweep writes the live bank,
  but not that the word read is the one stored, which rests on the
  wrapper being a plain RAM. The HELD_CLEAR part of the swap rule, the
  deferred CLEAR, the readout data and wait states, the other epoch fields
  and VISIT_ECC are checked in simulation only, and the 4,096-entry size
  is simulated, not proved.
* In the proof the slot chain keeps running through a reset of the unit,
  which the scheduler does not do, because at 16 entries the sweep is
  shorter than a schedule and a decision during the reset sweep could not
  be reached otherwise.
* The unit testbench ``dv/units/visit`` was written by the unit's
  designer, so its expectations are not independent of the RTL. The
  tb_top visit tests and the harness line ``visit_counts`` compare with
  the C++ model, which was written from the specification.
* Most tb_top VISIT_DATA reads find their entry already fetched, because
  the APB driver leaves an idle cycle between accesses. Reads that wait
  are reached only by directed tests.

Vmin trim
---------

* Only a trim move is held back at droop level 1 or above. A transition
  to a trimmed state that starts for another reason (a brake resync, the
  cap moving the command back to the state) latches the state's trim and
  can lower the rail while the droop level is 1, as the specification
  allows. No test shows harm from it, and the guard thresholds still apply
  during its settle wait.
* With the reset trim configuration (TRIM_TARGET 26 on every monitor,
  TRIM_UP_HYST 2) the harness plant, whose monitors read 26 to 28 at the
  table VIDs, never gives a clean window, so no trim rises. The harness
  trim tests lower the droop thresholds and the targets to let the trim
  find the plant's guard band of 10 VID steps. The reset values suit a
  part whose monitors read well above the targets; a user chooses them
  from the part's own margins.
* The hold-off is one count for every state, not one per state, so a
  backoff at one state also holds the rises of the others for
  TRIM_HOLDOFF windows.
* tb_est_trim, the unit test of the estimator's trim correction, was
  written by the correction's designer from the specification's
  arithmetic. It is not independent of the RTL. The top-level tests
  compare the corrected factors with the model, which is.
* droop_latency_trim pauses its directed droops in the second half of
  every 100 us. With the released stimulus every droop backs the trim off
  and restarts the hold-off and the clean count, and no trim ever rose
  (about 13,000 backoffs), so the line would show nothing about trims in
  force.
* b16_shortest_trim first failed on a harness check that took every VID
  request during an open settle wait as a lowering. A trim redirect, or a
  redirect to a state with a smaller trim, asks for a higher VID there, as
  the specification allows, so the check now applies only to requests that
  carry no trim. Whether the request that tripped the old check carried a
  trim was not confirmed.
* Mutant M56 (the reset value of ``win_dec_r`` in alb_trim) is waived: it
  is equivalent from reset, which no test can show and eqy, which starts
  its partitions in any state, cannot prove.
* Mutant M82 (the reset value of ``ready_r`` in alb_est_recip) is waived:
  it is equivalent at the block's ports, because the first window end after
  a reset comes after the reciprocal run, but the unit takes the window
  start as a free input, so no proof of the unit shows it. With M56 the
  table holds two waivers, which is its limit, so the next survivor must be
  killed or proved.

Not built
---------

* Of the later hardware work of the requirements, budget borrowing,
  pre-emptive stretch from issue hints, closed-loop Vmin trim and per-state
  visit counters are built. Authenticated patch tables are not.
