Known issues
============

Each line is a failing test, a missed target, a check that was not run, a
feature not yet built or a weakness found by a probe or by reasoning, with
its reason. Three tests of ``make test`` are marked as known failures
(``xfail``), in the four-instance harness, and one job of ``make formal``
is an expected counterexample.

Implementation
--------------

* The block is laid out unit by unit, not whole, because it synthesizes to
  about 58,800 cells. Paths between units are timed only against the port
  budgets of the SDC. No DRC deck beyond the router's own check and no LVS
  were run.
* Hold is repaired to 20 ps past zero at the unit ports, against a 20 ps
  minimum input delay. This margin was chosen, not measured.
* Only the synthesized netlist, not a routed one, is simulated at gate
  level, without delays, and only with the e2e test and the reset check.
* Synthesized alone against the port budgets, alb_regs meets 2.5 ns at
  ``o_prdata`` by only a few picoseconds by the layout estimate. At the top
  level both ends of that path are registers.

Cap target
----------

* harness cap_campaign_floor3_s51 fails. With the QoS floor at P3, two
  budgets 10% and 12% above the power at P3 end 3.04% and 3.31% from the
  budget, with the command on P3 and P4. A step from P3 to P4 is a third of
  the power, and with ten cap ticks in 100 us one tick more or less at P4
  moves the average by about 3.3%, so the dither of the cap ceiling cannot
  always hold 3% there. A closed-loop run of the model found 9 of 325 such
  budgets over 3% (worst 3.52%) with a P3 floor and none of 323 (worst
  2.95%) with a P4 floor. Only one law change was tried for this case.
* The campaign lines that pass have little margin: 2.85% at a P3 floor and
  2.60% at a P4 floor, over 21 measured budget steps per ``make test``.
* At PERIOD 64 from reset, the first period boundary sees no utilization
  and the policy holds P3 for 160 us, so the first budget after reset is
  met only after about 350 us. The campaign measures steps, not the start.
* The double-precision model bounds the relative error and the two
  products at every cap tick. The integrator and the dither are exact
  integer arithmetic and are compared bit for bit with the design, but are
  not bounded against a real-valued loop.
* The borrow_b1 set-up no longer reaches the case of a budget just below
  the need at P15 on its own, because the faster climb raises the need it
  measures. borrow_b1_direct raises to 1.5% below the need at P15 to keep
  that case covered.

Borrowing
---------

* Linked instances must run the same PERIOD. With different PERIODs a sync
  can restart one neighbour and not the other, the restarting one abandons
  the exchange while the other completes it, and a borrower keeps a GRANT
  that no G_out backs for one lease. ``make formal`` borrow_restart_apart
  shows the counterexample and is listed as an expected failure. The design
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
* In CI the Verilator results of ``make test`` come from the instrumented
  build of ``make coverage``. The uninstrumented Verilator build runs only
  when ``make test`` is run alone.
* The simulator compiles tb_top for every run, about 8 processor-seconds
  each, because its cache did not keep the compiled testbench.
* The simulator's line coverage does not count a ``return`` inside a
  function. The 24 uncovered lines of ``make coverage`` are such returns,
  in the reciprocal table of alb_cap (16) and in a function of alb_arb (8),
  and four of the five uncovered branches are returns in alb_borrow and
  alb_quant. The branches of the reciprocal table's case are all covered.
  The fifth uncovered branch is the saturation of the utilization sum in
  alb_est_mac, which no test reaches.

* harness trim_energy_on and trim_hints_on fail, because the design has no
  Vmin trim yet and the writes of the trim registers return PSLVERR.
  trim_energy_off runs the same load on the same seed. Until the model
  keeps trims, the harness takes every trim in force as 0 in its frequency
  check against the rail and in the mean trimmed VID.

Not built
---------

* Of the later hardware work of the requirements, budget borrowing and
  pre-emptive stretch from issue hints are built. Closed-loop Vmin trim
  from the margin monitors, per-state visit counters for policy retraining
  and authenticated patch tables are not.
