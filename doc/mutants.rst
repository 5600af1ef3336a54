Mutation check
==============

The mutation check measures whether the tests notice a wrong line of RTL.
Each mutant is a deliberate test bug: a one-line change to one unit file,
applied to a copy of the repository under ``build/mutants/<ID>/`` and never
to ``rtl/``. The copy is then built and run against the one test that
should catch the fault. The product has no switch, define or parameter that
turns a mutant on.

The mutants live in one table, ``dv/mutants/mutants.tsv``, which is
committed before any run. ``scripts/mutants.py`` draws its rows and runs
them.

Drawing the lines
-----------------

We draw from the logic lines of the unit files (``rtl/<unit>/*.sv``). The
shared package, the common wrappers and macros, the top level and the
generated ``rtl/policy/alb_policy_rom.sv`` are left out, because they
contain no unit logic or are generated. Inside a unit file the script skips
declarations, port lists, instance connections, loop headers, everything
between ```ifndef SYNTHESIS`` and ```endif`` (the assertions) and the
``if (!i_rst_n)`` line itself, which every test would kill in the first
cycles. Reset values stay in the pool.

Each remaining line is classed as one of two kinds:

- control: an ``if`` or ``else if`` condition, a case item, or an
  assignment whose right side holds a comparison, a logical operator or a
  ``?:``, or whose target is a state, valid, enable or handshake flag;
- data: an assignment with arithmetic, a shift, a part-select width or a
  constant.

A line qualifies only when at least one operator of its kind applies to it.
Both pools are shuffled once with ``shuf --random-source=<(yes 20261220)``.
The shuffled lines are then taken one unit at a time in turn, so that the
rows spread over every unit, until half of the rows are control lines and
half are data lines.

The fault of a row comes from a fixed list of operators. The operators of
the line's kind that change the line are listed in the order below, and the
row takes the one at position (row number modulo their count). The
assignment target and the assignment operator are never changed.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Kind
     - Operator
     - Change
   * - control
     - eq_to_ne, ne_to_eq
     - ``==`` to ``!=`` and back
   * - control
     - lt_to_le, le_to_lt, gt_to_ge, ge_to_gt
     - strict and non-strict comparisons swapped
   * - control
     - and_to_or, or_to_and
     - ``&&`` to ``||`` and back
   * - control
     - negate_if
     - ``if (c)`` to ``if (!(c))``
   * - control
     - one_to_zero, zero_to_one
     - ``1'b1`` to ``1'b0`` and back
   * - control
     - swap_ternary
     - the two arms of a single ``?:`` swapped
   * - data
     - add_to_sub, sub_to_add
     - ``+`` to ``-`` and back, part-select bounds included
   * - data
     - const_inc, const_dec
     - the first decimal constant plus or minus one
   * - data
     - shl_to_shr, shr_to_shl
     - ``<<`` to ``>>`` and back

The first operator match on the line is changed. Line numbers are those of
the draw. The test of each row was chosen by hand after the draw and before
the first run: the unit's own test where one exists (droop, estimator,
sequencer), otherwise the top-level test that exercises the feature.

Table rules
-----------

- The table starts with a comment line saying that every row is a
  deliberate test bug, followed by the header ``id file line kind old new
  test waiver``.
- ``old`` and ``new`` are the whole line without its indentation.
- A row leaves the table only when its mutant does not build or its line is
  gone. Every other change is an added row. ``draw`` only appends. It skips
  lines that already have a row, and it stops without writing when the
  comment or header line has been changed.
- ``waiver`` stays empty unless the row is waived, and then holds the
  reason. At most two rows may be waived.
- A replacement for a row that left is drawn with ``draw --count N --kind
  KIND``, so the control and data halves stay even.

Running
-------

``python3 scripts/mutants.py run --sims SIM`` works as follows (``--sims``
is passed to the test runner and may also come from ``MUTANT_SIMS``):

#. The repository's ``rtl/``, ``dv/``, ``sw/`` and ``tools/`` are copied
   once to ``build/mutants/base/``. Every mutant is copied from this
   snapshot, so edits that land in the work tree during a run cannot change
   the testbench under a mutant.
#. Each distinct test of the table runs on the snapshot. A row whose test
   fails there is reported as not run.
#. Each row gets a fresh copy. The old text must still be on the recorded
   line. If it has moved and occurs exactly once in the file, the copy is
   changed there and the new line number is reported. Otherwise the row is
   reported as line gone.
#. The whole RTL list is elaborated with slang. A mutant that fails here is
   reported as not built, because a build error is no kill.
#. The row's test runs through ``tools/run_tests.py --filter '^TEST$'``
   inside the copy, with a wall-clock limit of 300 s. Any test failure
   within the limit is a kill, the testbench's cycle watchdog included. The
   limit itself gives a time-out, which counts as not run.
#. A survivor that has a proof in ``formal/mutants/<ID>/<ID>.eqy`` is
   handed to eqy, with the snapshot's unchanged RTL as gold and the
   mutant's copy as gate. A passing proof makes the row equivalent.

The command prints one line per row and a summary, and keeps the results in
``build/mutants/results.tsv``. It exits non-zero when a survivor has no
waiver, when more than two rows are waived, or when a row could not be run.
Not built and line gone rows are reported but do not fail the run, because
the fix for them is to take the row out of the table.

Results
-------

The table below is the last run of the 30 drawn rows, on a snapshot of
the work tree in which every listed test passed first. Line numbers are
those of the draw. Four rows were found on a moved line (M03, M13, M16 and
M26, two lines down) and applied there.

.. list-table::
   :header-rows: 1
   :widths: 6 26 8 30 16 14

   * - ID
     - Line
     - Kind
     - Fault
     - Test
     - Result
   * - M01
     - alb_regs_evlog.sv:123
     - control
     - epoch change ``||`` to ``&&``
     - evt_epoch
     - killed
   * - M02
     - alb_arb.sv:134
     - control
     - Vmax compare ``<=`` to ``<``
     - e2e
     - survived
   * - M03
     - alb_policy_patch.sv:220
     - control
     - bank enable ``||`` to ``&&``
     - parity_fallback
     - killed
   * - M04
     - alb_btport.sv:101
     - control
     - telemetry take ``&&`` to ``||``
     - e2e
     - killed
   * - M05
     - alb_dvfs.sv:242
     - control
     - frequency raise never issued
     - dvfs_random_1
     - killed
   * - M06
     - alb_sched.sv:77
     - control
     - cap tick ``||`` to ``&&``
     - resync
     - killed
   * - M07
     - alb_cap.sv:82
     - control
     - cap step ``&&`` to ``||``
     - e2e
     - survived
   * - M08
     - alb_est_mac.sv:304
     - control
     - result strobe ``==`` to ``!=``
     - est_seed1
     - killed
   * - M09
     - alb_droop.sv:71
     - control
     - highest sensor level condition negated
     - droop_rand_s1
     - killed
   * - M10
     - alb_quant.sv:132
     - control
     - bin count step negated
     - quant_hyst
     - killed
   * - M11
     - alb_regs_evlog.sv:205
     - control
     - epoch record condition negated
     - evt_epoch
     - killed
   * - M12
     - alb_arb.sv:150
     - control
     - stale counter clear negated
     - stale_sensor
     - killed
   * - M13
     - alb_policy_patch.sv:136
     - control
     - reset value of the bank select
     - parity_fallback
     - killed
   * - M14
     - alb_btport.sv:49
     - control
     - budget ready held low
     - dr2_budget_edge
     - killed
   * - M15
     - alb_dvfs.sv:331
     - control
     - lock wait never ends on lock
     - dvfs_random_1
     - killed
   * - M16
     - alb_policy.sv:156
     - data
     - patch lane index ``[3:0]`` to ``[4:0]``
     - parity_fallback
     - killed
   * - M17
     - alb_est_mac.sv:290
     - data
     - utilization EWMA select ``[W-1:0]`` to ``[W-0:0]``
     - est_seed1
     - equivalent
   * - M18
     - alb_arb.sv:268
     - data
     - limit index ``2 * i`` to ``3 * i``
     - dr3_limit_sweep
     - survived
   * - M19
     - alb_cap.sv:155
     - data
     - PI sum ``+`` to ``-``
     - e2e
     - killed
   * - M20
     - alb_quant.sv:81
     - data
     - snapshot slot 0 to 1
     - quant_hyst
     - survived
   * - M21
     - alb_regs.sv:266
     - data
     - write mask ``{8{}}`` to ``{7{}}``
     - parity_fallback
     - killed
   * - M22
     - alb_dvfs.sv:157
     - data
     - lowering settle steps ``-`` to ``+``
     - dvfs_emerg_noack
     - killed
   * - M23
     - alb_droop.sv:76
     - data
     - case item ``2'd2`` to ``2'd1``
     - droop_rand_s1
     - killed
   * - M24
     - alb_btport.sv:79
     - data
     - timestamp select ``[TS_W-1:0]`` to ``[TS_W+1:0]``
     - e2e
     - equivalent
   * - M25
     - alb_sched.sv:163
     - data
     - slot shift ``[SLOT_LAST-1:0]`` to ``[SLOT_LAST-2:0]``
     - e2e
     - survived, waived
   * - M26
     - alb_policy.sv:185
     - data
     - clamp select ``[PSTATE_W-1:0]`` to ``[PSTATE_W-0:0]``
     - e2e
     - equivalent
   * - M27
     - alb_est_mac.sv:141
     - data
     - index select ``[INDEX_W-1:0]`` to ``[INDEX_W+1:0]``
     - est_seed1
     - not built
   * - M28
     - alb_arb.sv:281
     - data
     - ``tree2_ceil[1]`` to ``tree2_ceil[2]``
     - dr3_limit_sweep
     - not built
   * - M29
     - alb_cap.sv:95
     - data
     - dither select ``[F-1:0]`` to ``[F+1:0]``
     - e2e
     - survived
   * - M30
     - alb_regs_cfg.sv:68
     - data
     - reset droop level-3 threshold 12 to 13
     - e2e
     - killed

In numbers: 19 killed, 3 equivalent, 5 survived, 1 survived and waived, and
2 not built. M27 and M28 select bits or elements outside their vector,
which slang refuses, so both rows must leave the table and two data rows be
drawn in their place.

Equivalent mutants
------------------

Three data mutants widen a part-select on the right of an assignment to a
narrower register. The extra bit is cut off again by the assignment, so the
register gets the same value. eqy proves each of them equal to the
unchanged unit, with the configuration in ``formal/mutants/<ID>/``:

- M17 (``alb_est_mac``) and M26 (``alb_policy``, with the ROM and the
  patch banks as black boxes, which are the same in gold and gate) use the
  default partitioning;
- M24 (``alb_btport``) merges all partitions into one, which takes seconds.

M25 shifts the slot chain into a register one bit narrower, so slot 17 is
never raised while slots 1 to 16 are unchanged. Slot 17 is read only by the
unused-signal reduction in ``alb_regs``, so no port can see the change. The
proof has to cover the whole of ``alb_pcu`` for that reason, and it did not
finish. With the default partitioning the design falls into about 25,000
partitions, merging them crashed the partitioner, and the grouped
configuration now in ``formal/mutants/M25/`` had not closed its first
partition after 16 minutes. M25 is therefore waived with that reason, and
``run`` does not start its proof.

Survivors
---------

Each survivor needs a case that its listed test lacks. The top-level
testbench owns all of them, because the arbiter, cap controller and
quantizer have no testbench of their own. Each item ends with the
top-level tests, including those added after the table was drawn, that
kill the mutant when the whole suite runs against it.

- M02: e2e never writes VMAX, so its reset value (255) lies above every
  VID. A test must set VMAX exactly to the VID of an active P-state below
  the proposal and check that the command stops at that P-state with the
  Vmax reason. Killed by dr4_trip_sweep, dr5_emerg_raise, dr7_table_commit,
  dr10_brake, dr13_droop_hold, droop_vraise and limits_rare.
- M07: the cap steps only on cap ticks. At the default PERIOD of 4 grid
  steps every boundary is a cap tick, so e2e cannot tell. Killed by
  b16_2000 (PERIOD 1), cap_floor and quant_hyst.
- M18: the fault changes the reason code reported for droop level 3,
  thermal throttle and Vmax when they bind. dr3_limit_sweep only injects
  the trip, the brake and the current limit, whose reasons come through
  the other arm of the tree. Killed by the same tests as M02, which all
  bind the Vmax limit.
- M20: the quantizer samples its inputs one cycle late. quant_hyst never
  changes a measurement in the boundary cycle. Killed by e2e, e2e_s2,
  e2e_s3, dr2_budget_edge, b16_2000, dr13_droop_hold, cap_floor and
  limits_rare.
- M29: the dither adds the integer LSB of the ceiling into its carry, so
  the ceiling is one step off on some ticks. e2e runs with the cap slack.
  Killed by b16_2000 and cap_floor.

The test column is part of the committed table and was not changed after
the run. Every survivor is killed by a test that exists now, so each row
can name that test in the next landing (M02 and M18 limits_rare, M07 and
M29 cap_floor, M20 e2e), after which the run must be repeated.

M12 survived the first run, when stale_sensor kept the command below the
stale ceiling. The stronger stale_sensor that landed since kills it.

Only M25 is waived.

Run time
--------

The last run took 6 minutes on two cores while other jobs loaded the
machine. The 30 test runs take about one minute of that, and the rest is
the proofs of M17 and M26 (about three and five minutes). M24 takes
seconds. Rows run two at a time by default (``--jobs``).
