Known issues
============

Each line is a missed target, a check that was not run or has a gap, a
feature not yet built or a weakness found by a probe or by reasoning, with
its reason. Harness cap_step_p4_gapload_s87, cap_step_p4_gapload_long
and cap_step_p4_gapload_long_s111 (see "Cap target") and tb_top
pred_gap_every_window (see "Verification") are marked as known failures.
One proof job, which ``make release`` runs, is an expected
counterexample.

Implementation
--------------

* The block is laid out unit by unit, not whole, because it synthesizes to
  about 111,000 cells. Paths between units are timed after layout only
  against the port budgets of the SDC (see the next line). No DRC deck
  beyond the router's own check and no LVS were run.
* The paths listed in ``doc/implementation.rst``, "Paths through several
  units", are untimed after layout. They have logic on both sides of a unit
  boundary, which the 750 ps port budgets of the unit layouts do not bound,
  and only the unrouted full-size synthesis times them. They are the
  chains from ``i_gsync`` through the restart and slot logic of alb_sched
  and the paths from the APB inputs and from unit outputs that are driven
  through logic. On release 1.5 the worst of them, ``i_gsync`` into
  ``u_dvfs.tgt_vid_r[7]``, was the worst path of the design in the timing
  report of ``make synth`` (+59.9 ps with the 200 ps guard band). On this
  tree the worst path of that report is the product into the busy-count
  divider of alb_est_pred (+74.0 ps), and the slack of the ``i_gsync``
  paths was not looked up.
* Without a guard band, synthesis of the full design met the clock only by
  its own layout estimate (+7, +4 and 0 ps in three builds), while the
  timing report of the netlist showed negative slack that moved between
  unrelated paths from build to build (-110 ps in alb_est_mac, -56 ps in
  alb_cap, -93 ps from alb_dvfs into alb_trim). Synthesis built with a
  100 ps setup guard band for release 1.4 (+33.4 ps in the timing report,
  +6 ps by the layout estimate). With the authentication engine that band
  left the round add of alb_auth_sha and paths of alb_dvfs and alb_cap up
  to 64.4 ps short, 130 to 180 ps later than the build's estimate, so the
  band is now 200 ps. With it this tree gives +74.0 ps in the timing
  report and +36 ps by the layout estimate (``make synth``). The margin rests on
  the guard band, because area recovery trades spare time for area across
  the whole design.
* alb_regs.sv is 658 lines with its ports and assertions, just past the
  600 lines of logic at which a file is split. Its configuration copies
  were split off into alb_regs_cfg and alb_regs_cfg_tables.
* Hold is repaired to 20 ps past zero at the unit ports, against a 20 ps
  minimum input delay. This margin was chosen, not measured.
* Hold repair against the 50 ps uncertainty pads most short register paths
  and many unit inputs. In layout trials on the RTL before the per-state
  activity it put about 31,000 hold buffers into alb_est and 29,000 into
  alb_regs, and alb_est ended at 81% utilization against a floorplan
  target of 45%, which leaves little room for growth of that unit. With
  20 ps of hold uncertainty the same trials needed 40% (alb_est) and 65%
  (alb_regs) fewer buffers and still passed. The uncertainty was kept.
* Only the synthesized netlist, not a routed one, is simulated at gate
  level, without delays, and only with the e2e test and the reset check.
* Synthesized alone against the port budgets, alb_regs meets 2.5 ns at
  ``o_prdata`` by only a few picoseconds by the layout estimate. At the top
  level both ends of that path are registers, but bits 23:20 of a LIVE read
  come from ``i_gsync`` in the same cycle (see above).

Cap target
----------

The activity enters per group of ten windows, a group at a stale state
loads its activity, the cap integrates the block error EB, and the
constants are GROUP_MIN 3, FRESH 20 and the CAP_GAIN reset of KP 8192 and
KI 26214. The model figures below come from
``make capcases-suite`` (closed loop on a counter stimulus, 12 seeds
unless stated, lines named as in ``doc/verification.rst``, "Closed-loop
cap cases") and from ``make sweep`` with the options given. No sweep run
left the double-precision bounds. The per-window law is the law before
the group entry, which both runners select with ``--group=0
--block-error=0 --busy-jump=3 --cap-gain=0x19990000 --fresh=12``.

These cases miss the 3% target:

* Gaps of 300 to 360 cycles without work pending in every window, after a
  step from 4 to 15 events a cycle (gap300): 10 of 12 seeds over 3%,
  worst 7.01%. The load itself sets the limit. At a fixed P15 its own
  100 us average varies by up to 5.14% from its mean (gap300_self, 11 of
  12 over 3%), so a law that keeps the command on one pair cannot hold
  3% there. Harness cap_step_p4_gapload_long and _s111 miss at 5.41% and
  6.51% and are marked as known failures.
* Gaps of 200 to 260 cycles (gap200): 6 of 12 seeds over 3%, worst 4.25%,
  where the per-window law gave 4 of 12 at 4.86% on the same runner. The
  load's own average varies by up to 2.72% here (gap200_self), which
  leaves the law little room. With the gaps running before the step as
  well (gap200before) 5 of 12 miss, worst 3.32%. On the harness plant
  cap_step_p4_gapload misses at 4.30% and _s86 at 3.69%, and both are
  marked as known failures, while _s87 meets it at 2.92% and the
  _short lines (gaps of 100 to 150 cycles) at 2.55% and 2.75%. tb_top
  pred_gap_every_window is a known failure too (see "Verification").
* Loads that alternate between two levels every h windows at random
  offsets miss on 4 of 12 seeds with h = 2 (alt_h2, worst 3.19%), on 6 of
  12 with h = 3 (alt_h3, 4.72%) and on 11 of 12 with h = 4 (alt_h4,
  4.54%). A group averages
  a pattern exactly only when its period divides ten windows (h of 1 or
  5). With a period of 4, 6 or 8 windows the share of each level differs
  from group to group, and the table moves with it. The per-window law
  put 12 of 12 over in each (4.36%, 13.76% and 12.50%).
* A held load with a 1 us gap every 10 us at QoS floor 2 (bubble2): 2 of
  6 over 3%, worst 3.87%. The cause was not analysed. At floor 3 none miss (bubble3, 0.86%), and
  ``make sweep SWEEP_ARGS='--cases=bubble'`` puts none over (2.66%, and
  2.92% with ``--gap-shift=6``).
* The memory-bound grid, ``make sweep SWEEP_ARGS='--memory=1'``: 4 of 975
  budgets over 3%, worst 4.33%. They are floor P2 with the pairs P5/P6
  (3.96%), P6/P7 (3.31%) and P8/P9 (3.00%), and floor P3 with P4/P5
  (4.33%), all cuts at level 0.5 with the budget about 10% into the pair.
  The upper state is stale and filled from a neighbour whose activity per
  core cycle is higher under the memory-bound share, so n stays low. When
  the pattern visits the upper state, its prediction error enters EB once
  and I overshoots (traced with ``--memory=1 --run=354 --trace=1``). The
  per-window law put none over on this grid (worst 2.33%). Loading a
  stale state's activity changes none of the four. Entering the windows
  of a stale state in PPB as measured put none of them over in the model,
  but put one load step of ``--cases=load``, ``--cases=gapload`` and the
  trimmed ``--cases=load`` each over 3% at exactly 300 us, so the
  specification does not take it.
* A cluster that idles after reset runs on the table of ACT_INIT, a full
  array's activity, and its steady idle windows enter that prediction in
  PPB, so I can reach its clamp (an eighth of the budget) before the first
  budget. The first 100 us after a budget cut can then sit about 12% over
  the budget. The 3% target from 300 us is met.

Cases where the target does not apply or cannot be met:

* Idle gaps of 20 to 60 us between phases wind I up in the same way, and
  the launch after a gap runs above the budget until I has come back. No
  load holds for 300 us, so only the excess is recorded: ``make sweep``
  with ``--cases=idle`` gives a worst 100 us excess of 8.38% (13.95% on
  the per-window law) and ``--cases=launch`` 8.47% (16.68%). Harness
  cap_idle_gap reads 8.55%. Entering
  an idle window's measured power instead left a held load with a 1 us
  gap every 10 us 10.42% under the budget on an earlier law, so the
  specification keeps the prediction.
* In the idle-gap case with the memory-bound profile one run lay 84 to
  87% over its budget in P3/P4 on an earlier law. Its budget is
  placed from the share of the first phase and lies below the power at
  the QoS floor P2 in a later memory-bound phase, so no law can meet it.
* Budgets between the powers at P1 and P2 (a QoS floor of P1) are out of
  reach of any pattern of ten ticks per 100 us. The half tick share of
  that pair is 10.7 to 53.5% of the budget (44.3% at level 1.0 and 60 C),
  and 4.77% for P0/P1 with a floor of P0. Harness cap_campaign_floor1
  (``make release``) measures three such stretches and requires only their
  span:

  - 545 mW at level 0.35, 6.76% from the budget beside a half tick share
    of 17.60%, span one P-state;
  - 387 mW at level 0.35, 12.09% beside 17.67%, span zero;
  - 387 mW at level 0.25, 11.78% beside 13.05%, span zero.

  The specification's "Cap controller" gives P2/P3 as about 2.1%. With the
  harness plant's leakage it is 1.62 to 2.11% (2.29% with the dynamic
  power only).
* At PERIOD 64 from reset, the first period boundary sees no utilization
  and the policy holds P3 for 160 us, so the first budget after reset is
  met only after about 350 us. The campaign measures steps, not the start.

Weaknesses of the law and of its checks:

* The hold of D = 5 windows costs some load steps in which part of the
  events does not follow the core clock. On an earlier law ``make
  sweep SWEEP_ARGS='--cases=load --fixed-share=0.3'`` put 2 of 48 steps
  over 3% (worst 3.56%), where D = 3 put none over. D = 5 was kept because
  it gives the smallest excess after idle gaps with the longest drain.
* A stretched window is unclean only if no window two to six before it was
  stretched, so a load that stretches the clock once in seven windows or
  less often teaches the activity only the windows that five unstretched
  windows follow. Loads with a hint every 250 or 1,000 cycles or with a
  level-1 droop every 330 cycles are learned and met the target on an
  earlier law (``make sweep`` cases hintload and droopload, worst 2.21%).
* With ``--band-mode=scale``, a sweep option that the specification does
  not use, the fixed-point activities leave the double-precision bound in
  the idle-gap case, because each scaling carries the error of the scaling
  state's activity into every other state.
* The harness plant keeps the event rate of a stretched cycle, so it does
  not exercise the reason why the windows of a launch's stretch are left
  out of the used windows (a stretched cycle halves the progress of the
  cores, and the window would understate the activity per core cycle).
  With the harness plant that rule only removes the glitches of the table
  that the trace of cap_step_p4_hints showed. Nor does it show what a load
  that stretches every few windows teaches the table under a plant that
  halves the events of a stretched cycle. Such a table holds the power
  drawn under the stretch, which is what the cap needs while the stretch
  goes on, and lies low by up to half the stretched share of a window for
  the few windows after the stretch stops.
* A used window passes its hold only if the next five windows are clean
  and not idle, and the window after an idle one is left out. A launch
  whose ramp lasts longer than a window after its gap, with no stretch,
  would let the later ramp windows into their group and pull the activity
  down. No plant makes such a load.
* The harness tests do not run the double-precision model of the
  predicted-power law (activity, table, I, E' and n), which runs in ``make
  sweep`` only. They bound the boxcar against the real average of the
  same windows. I, lo, n, j and PP are exact integer arithmetic, and
  tb_top compares them with the design through CAP_STATE, CAP_CORR and
  PRED.
* The borrow_b1 set-up alone does not reach the case of a budget just below
  the need at P15, because the uncapped need that it reads places E above
  the warm need. borrow_b1_direct raises to 1.5% below the need at P15 to
  keep that case covered.

Borrowing
---------

* Linked instances must run the same PERIOD. With different PERIODs a sync
  can restart one neighbour and not the other, the restarting one abandons
  the exchange while the other completes it, and a borrower keeps a GRANT
  that no G_out backs for one lease. The proof job borrow_restart_apart
  (``make release``) shows the counterexample and is listed as an expected
  failure. The design does not detect the case.
* The harness conservation check skips a boundary whose decision was
  abandoned by a restarting sync or cut off by a reset before its
  telemetry (one boundary in the suite).

Verification
------------

* tb_top pred_gap_every_window (L 15 with one gap of 200 to 260 cycles in
  every window, the budget halfway into P8/P9) fails its own 3% check on
  its seed, worst 3.43% at 328 us after the step, with no mismatch against
  the model. It is marked as a known failure and is the gap case of "Cap
  target".
* The model answers an APB read before it takes the inputs of the read's
  cycle, so it cannot see a restarting sync in that cycle, which ends an
  abandoned cap tick's ceiling in LIVE at once. tb_top therefore does not
  compare the ceiling field of LIVE in a read cycle that carries the sync,
  and prints the number of such reads. The ceiling in the sync's own cycle
  is checked by no test. The lines that reach it are pred_live_resync and
  pred_live_resync_late, which leave four such reads each uncompared.
* The last recorded run of the proofs of ``make formal`` on the final
  RTL is its ``.ci/run`` (``doc/verification.rst``, "CI time").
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
* ``make release`` ran as one target on a fresh clone of this tree
  (commit c6ca030, whose RTL is the laid-out one) in 67 minutes on eight
  cores: the proof job of linked instances with different PERIODs showed
  its expected counterexample, the ten mutant rows with an equivalence
  proof were proved, and 298 of the 312 test runs passed, with the three
  known failures as listed. Eleven runs did not pass. Nine tb_top runs
  under Verilator with the formal checks bound in lost their build to the
  memory limit while another tb_top build ran, and all nine passed when
  run again alone after the target. The Verilator build of auth_pin_reset
  ran past the runner's hour beside the other builds, and a second build
  alone was still in the Verilator front end after 24 minutes when this
  tree was submitted, so that run is not shown on this tree. Its run
  under the team simulator passes in ``.ci/run``. formal_chk_trim_s2 fails under Verilator: on seed 2 the
  trim unit's own property testbench never lowers a trim at its first
  size, so one case of its properties is never reached. It passes under
  the team simulator, and seed 1 passes under both. The trim unit is
  unchanged by the cap-law work, and its stimulus was not changed to reach
  the case.
* ``.ci/run`` is not shown to meet 30 minutes on two cores. The run on a
  fresh clone of this tree passed in 1,785 s and 9,798 processor seconds
  on eight cores, part of it beside the layout run. No run was made on two
  cores, where the processor seconds alone come to about 82 minutes, inside
  the 120-minute limit but well above the aim of 30. The largest part is
  the instrumented tb_top build and its runs.
* The team simulator compiles every testbench with every run, because its
  cache folder keeps no design that loads DPI C code, and every testbench
  with the C++ model is one. A tb_top run takes 6 to 9 processor seconds,
  of which about 4 compile the model. In the CI set that comes to about
  120 processor seconds of the 265 that the team simulator's 88 runs take
  (``doc/verification.rst``, "CI time").
* With the cases of auth_pin_reset in the test sequence of tb_top, the
  Verilator build of tb_top did not finish its own passes in 45 minutes,
  against about 4 minutes without them. Leaving the loops of the test
  unrolled or not, moving its fork into a process of its own, running the
  whole test in a process of its own and passing the pins as a packed
  vector each left the build as slow. The cause was not found. The cases
  are therefore built only from ``dv/tb/files_pin_reset.f``, which defines
  ``TB_AUTH_PIN_RESET``, and the line runs in CI under the team simulator
  and under Verilator only in ``make release``.
* The simulator's line coverage does not count a ``return`` inside a
  function. In the ``.ci/run`` of the final RTL coverage was 98.5% of
  lines and 98.8% of branches. Two points of alb_est_pred cannot be
  reached, and the saturation of the utilization sum in alb_est_mac is
  reached by no test.
* The random tb_top lines reach EVT_LO pops that meet a record write
  mostly through pops timed to records the testbench foresees from the
  model's droop level, sequencer busy bit and boundary position. resync
  and visit_random meet one or two writes a run, because they log only 21
  and 33 records, and in its one run b16_2000 (team simulator only) met
  none. The harness line b16_shortest keeps no record in the log for its
  pops and times none of them.
* A process that drops PSEL and raises it again in one time step keeps it
  low under Verilator and high under the team simulator. The tb_top driver
  therefore raises PSEL in the cycle after a completed access phase only
  when it held the bus, and flags PENABLE without PSEL.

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

* With margins that never limit the trim, ``make sweep`` puts no budget
  and no load step over 3% at TRIM_CLEAN 2, 50 and 255, with budgets held
  for 600 us or 5 ms, nor at the other trim settings in
  ``doc/verification.rst``, "Trim under a binding cap" (worst 2.76%,
  ``make sweep SWEEP_ARGS='--cases=load --trim-cfg=0x32642FF1
  --trim-cfg2=0x000A0021 --margins=clean'``). On the design every
  cap_trim_clean harness line passes (worst 2.59%, ``make test
  TEST_SET=all TEST_SIMS=verilator TESTS='^cap_trim_clean'``), where the
  rule of release 1.5 missed on ten of the sixteen lines (up to 7.65%).
  The sweep covered TRIM_CLEAN, TRIM_MAX, TRIM_BLANK, TRIM_UP_HYST,
  TRIM_BACKOFF and the hold-off one field at a time, not every
  combination, and no line varies the boot P-state.
* The three tb_top lines of the rise rule (trim_rise_leave,
  trim_table_requested and trim_adjacent_cap) fail on the design of
  release 1.5 and pass on this one under Verilator (``.ci/run``). Under the
  team simulator they run in ``make release``, which was not run.
* The bound on t_(k+1) applies when ``o_cmd_reason`` shows CAP in the rise
  slot. Where a limit clips a cap pattern, the command carries the limit's
  reason and the bound does not apply. No line runs a cap pattern under a
  clipping limit with trims rising.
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
  part whose monitors read well above the targets. A user chooses them
  from the part's own margins.
* The hold-off is one count for every state, not one per state, so a
  backoff at one state also holds the rises of the others for
  TRIM_HOLDOFF windows.
* Under the predicted-power law, harness trim_energy_on uses 1.9% less
  energy than trim_energy_off over the four instances, against 5.3% under
  the cap law of release 1.3, and instance 0 uses 0.3% more with trims on.
  We have not analysed why.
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

* Every item of the later hardware work of the requirements is built:
  budget borrowing, pre-emptive stretch from issue hints, closed-loop Vmin
  trim, per-state visit counters and authenticated patch tables.

Authenticated patch tables
--------------------------

* Physical attacks (fault injection, probing, power analysis) are out of
  scope. The block's state carries no redundancy against upsets, so one
  upset of the bank select, the authenticated flag or LOCK can bypass
  authentication. Denial of service by the firmware (not loading,
  reverting) is out of scope as well.
* The patch unit's cover task reaches a tag-checked switch, a tag refusal
  and a version refusal only on a fixed schedule (one ARM after reset with
  the strap high and no other request, load or lookup), because with every
  input free a cover run reached step 64 of about 270 in 80 s. Drops,
  LOCK and reverts in the middle of a check are shown to be reachable only
  by the simulation twins of its checker and by faults put into copies of
  the RTL. The proof leaves out the reason precedence, the failure count,
  the event stamps and the exact cycles A+265 and A+4960, which the unit's
  assertions and tb_top against the model check.
* The harness line b16_shortest_auth never lowers ``i_auth_key_valid``,
  sets LOCK, writes AUTH_FLOOR, resets an instance during a check or makes
  a non-secure access. tb_top covers those cases on one instance.
* The model computes the tag of a bank that was not loaded in full since
  the run started over zeros in the words not written, so tests load every
  word before ARM.
* No port shows a use of the strap or the fuse floor in the first cycle
  after reset, because the first access after reset completes in the third
  cycle. tb_top auth_pin_reset checks the strap from that access on, and
  the fuse floor set in reset is seen only at the result of a later check
  (auth_rollback).
* The engine testbench checks that the key-bearing registers read zero by
  their names in ``doc/microarchitecture.rst``. A new register that holds
  key material would be missed until it is added there.
* The engine keeps the key register until the last chaining update of the
  check, although the key is last used by the outer key block about 130
  cycles earlier.
