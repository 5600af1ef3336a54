Known issues
============

Each line is a failing test, a missed target, a check that was not run, a
feature not yet built or a weakness found by a probe or by reasoning, with
its reason. Four tests of ``make test`` are marked as known failures
(``xfail``), all in the four-instance harness.

Implementation
--------------

* The block is laid out unit by unit, not whole, because it synthesizes to
  about 50,000 cells. Paths between units are timed only against the port
  budgets of the SDC. No DRC deck beyond the router's own check and no LVS
  were run.
* Hold is repaired to 20 ps past zero at the unit ports, against a 20 ps
  minimum input delay. This margin was chosen, not measured.
* Only the synthesized netlist, not a routed one, is simulated at gate
  level, without delays, and only with the e2e test and the reset check.

Verification
------------

* harness droop_latency_log and model_random_log fail. With the event log
  full and EVT_LO reads freeing one slot at a time, STATUS.EVT_OVF (and so
  ``o_irq``) rises in the model one or two cycles before it does in the
  design, and in droop_latency_log one instance keeps other sequencer
  records than the model, because a sequencer stamp that the model places
  inside a window decides which record takes a freed slot. The
  specification gives no cycle for STATUS.EVT_OVF after a drop, so it must
  decide before the model or the design is changed.
* For the same reason, the passing harness tests droop_latency and
  model_random run with ``+log_overflow=open``: from an instance's first
  dropped event until its next reset they compare no event records,
  EVT_COUNT or STATUS.EVT_OVF, and skip ``o_irq`` where only EVT_OVF could
  decide it.
* The specification gives exact cycles for the sequencer's requests only
  in part. Where it gives none, the model accepts a step inside a window
  (up to 4 cycles after the step becomes due, plus 4 for each earlier step
  that shows on no port), so a sequencer that is slower than needed but
  inside its window is not caught. The windows are listed in
  ``doc/verification.rst``.
* The top-level sequencer comparison is looser in four places, each listed
  in ``doc/verification.rst``: a step predicted just before a redirect is
  accepted inside its window, a DVFS_DONE or REDIRECT is optional while a
  command changes inside the window of a step that shows on no port,
  records of other sources stamped within 16 cycles of each other may swap
  in the log, and the drop count is not compared after a sequencer stamp
  window meets a nearly full FIFO.
* The data of TABLE_ADOPT and LOCK_TMO is not compared at the top level,
  because the specification gives none. The sequencer unit testbench
  expects LOCK_TMO to carry the tag of the request that timed out.
* harness borrow_b1 and borrow_b1_direct miss the cap target. After a
  budget cut and, 10 us later, a raise to just below the need at P15 (by a
  loan or through the mailbox), the cap climbs back from P11 slowly,
  because its error is small and its integrator rises only on ticks where
  the ceiling sets the command. The 100 us average stays more than 3%
  below the new budget until about 460 to 470 us after the raise (5.3% and
  3.7% below at 300 to 330 us). The released cap_step tests never place a
  budget this close to the need at P15. Figures and the trace are in
  ``doc/verification.rst``. harness borrow_latency4 and borrow_latency2
  run the same set-up to check the exchange over long links; they print
  the same tracking figure (5.4%) as information and do not check it.
* An event-log mismatch found by a changed random draw is not explained.
  While the borrowing testbench code stood ahead of the test dispatch in
  ``tb_top``, the simulator seeded tb_top dr5_emerg_raise (seed 1)
  differently, and in the final register sweep the design still held a
  LIMIT_ON record (ts[7:0] 0x7A) where the model expected a DROOP record
  (0xCA). The other simulator passed the same test. The code now follows
  the dispatch, so the released draw runs again and passes, and no
  manifest line reproduces the failing draw. It may be a case of the
  looser sequencer and event-log comparison listed above, or a fault in
  the model or the event log.
* The cap gains (KP 256, KI 48) were chosen for a plant gain of about 3.5 W
  per P-state with the reset estimator weights. A cluster with a very
  different gain converges more slowly. At a 160 us period a lowering by
  the policy still acts once a period; only raises follow the cap tick.
* The simulator's line coverage does not count a ``return`` inside a
  function, so two functions in alb_arb and alb_quant show uncovered lines
  that the cover points show are reached.
* No test drives PATCH_CTRL.ARM together with other bits while the patch
  port is locked. The register file refuses such a write whole.
* tb_top dr7_table_commit fails under Verilator (seed 1) with the issue
  hint testbench and RTL, while it passes under Poppy on seeds 1 to 7. A
  commit at B that changes only the ratio of P8 while the cluster is
  settled at P11 makes the model predict TABLE_ADOPT and DVFS_DONE at the
  first cycle of their windows (B+1), so in its FIFO the sequencer queue
  (source 3) goes ahead of CFG_COMMIT (source 6) and CFG_COMMIT enters in
  B+4. The design stamps the sequencer records later in their windows and
  writes CFG_COMMIT in B+2. The background EVT_LO read in B+4 pops
  CFG_COMMIT before the model holds it, and the log checker reports it as
  unexpected. This is a case of the looser sequencer and event-log
  comparison listed above. The draw that places the read in B+4 appeared
  with the issue hint tests, and we did not find which change moved it.

Not built
---------

* The later hardware work of the requirements is built only in part.
  Budget borrowing between neighbouring instances is built. Pre-emptive
  stretch from tensor-engine issue hints, closed-loop Vmin trim from the
  margin monitors, per-state visit counters for policy retraining and
  authenticated patch tables are not.
