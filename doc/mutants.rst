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

The first operator match on the line is changed. A row keeps the line
number of the draw until a later change moves its text, and the number is
then updated in the table (the text is the key). The test of each row was
chosen after the draw and before the first run: the unit's own test where
one exists (droop, estimator, sequencer), otherwise the top-level test that
exercises the feature.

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
- Rows for a unit added later are drawn from that unit alone with ``draw
  --unit UNIT --count N``, half control and half data as before.
- Rows for a file added later to an existing unit are drawn from that file
  alone with ``draw --file rtl/UNIT/FILE.sv --count N``, in the same way.

Running
-------

``python3 scripts/mutants.py run --sims SIM`` works as follows (``--sims``
is passed to the test runner and may also come from ``MUTANT_SIMS``):

#. The repository's ``rtl/``, ``dv/``, ``sw/`` and ``tools/`` are copied
   once to ``build/mutants/base/``. Every mutant is copied from this
   snapshot, so edits that land in the work tree during a run cannot change
   the testbench under a mutant.
#. Each distinct test of the table runs on the snapshot, several side by
   side in the same tree. A row whose test fails there is reported as not
   run. The test runner is safe for this (see ``doc/verification.rst``,
   "CI and release runs"). Before that was so, two base runs could both
   try to create the links of the simulator's work folder, and the one
   that lost stopped with FileExistsError before simulating, so that its
   rows were reported as not run.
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
   mutant's copy as gate. A passing proof makes the row equivalent. Such a
   row is expected to survive, so its proof starts together with its test
   and the rows with a proof start before the others. The proof's result
   counts only when the test passes. A failed proof is reported with its
   exit code (or time-out) and the path of its log. eqy runs without the
   variables of the make that started the script, because it runs make of
   its own, which would otherwise join the outer make's job server and
   take its command-line variables.

``make mutants`` leaves the rows with a proof out (``--proof-rows skip``)
and names them, and ``make release`` runs them alone (``--proof-rows
only``). In the ``.ci/run`` of the tree with the predicted-power law,
``make mutants`` took 1,464 processor seconds with these rows and 484
without them, in the next ``.ci/run``.

The rows run side by side, as many as ``--jobs`` (``MUTANT_JOBS`` in
``make mutants``, by default the number of cores, and three in CI beside
its other targets).

The command prints one line per row and a summary, and keeps the results in
``build/mutants/results.tsv``. It exits non-zero when a survivor has no
waiver, when more than two rows are waived, or when a row could not be run.
Not built and line gone rows are reported but do not fail the run, because
the fix for them is to take the row out of the table.

Results
-------

The last run of ``make mutants`` before the merge described at the end of
this section was in a run of ``.ci/run`` on a fresh clone: 45 rows, 41
killed, 4 proved equivalent and none waived, in 372 s on three jobs beside
the other CI targets. Rows whose line moved since the draw were found by
their text and applied there. Three drawn rows left the table: M27 and M28
did not build (they select outside their vector), and the line of M29 was
rewritten by the cap-loop change. M31 to M33 were drawn in their place as
data rows. M25 left the table later, because its line was removed together
with slot 17 of the slot chain, which no unit used. M34 was drawn in its
place as a data row, with ``policy_evt_collision`` as its test, because that
test makes two policy events due in one cycle. M32 left the table when the
cap law changed, because its line was rewritten with the relative cap error.
M22 left the table when the sequencer's settle count was split into one
multiply per case for timing, because its line is gone.
Five rows that survived the first run (M02, M07, M18, M20, M29) had their
test replaced by a top-level test added since, which kills them. M33
survived ``est_seed1`` and now runs against ``est_ewma_carry`` (see "The
EWMA carry test" below), which kills it in both simulators. M35 to M42 were
drawn from alb_borrow alone when the unit was added. Their test is
``formal_chk_borrow_s1``, the simulation of two alb_borrow units back to
back with random inputs, schedule and resets, which checks the pair
properties of ``doc/formal.rst`` and the unit's own assertions. The copy of
the repository for each row therefore includes ``formal/``. The line of M36
was moved from 354 to 368 after a later change to alb_borrow gave its text a
second place in the assertions, where the script could no longer find it by
its text alone. M43 to M50 were drawn from the hint unit alone with ``draw
--unit hint --count 8``, four control and four data rows. The six rows in
the schedule and allowance logic run against ``formal_chk_hint_s1``, the
simulation of the unit with the judge of ``doc/formal.rst``. M44, in the
DROOP_PRE count, runs against ``hint_droop`` and M46, in the counters' reset
and clear, against ``hint_reset``. These eight rows were first run alone
with ``python3 scripts/mutants.py run --ids '^(M4[3-9]|M50)$'`` under the
team simulator, and all eight were killed. The judge stopped M43, M45 and
M47 to M49, the model compare of ``hint_droop`` stopped M44, and the unit's
own assertions stopped M46 and M50 first.

After the merge of the cap ceiling pattern, the estimator boxcar and trim
correction, the Vmin trim unit and the trimmed sequencer, every row was
looked up in the merged RTL by its text, as ``run`` does. No line was gone,
so no row left the table. 25 rows had moved, and their line numbers were
updated in the table and below. M36 and M38 still stand on their recorded
lines, although their text also occurs elsewhere in alb_borrow.

M51 to M66 were then drawn one unit at a time with ``draw --unit UNIT
--count N``: two rows from cap, eight from trim, four from dvfs and two from
est. The draw picks from the whole unit, and both cap rows and all four dvfs
rows landed on lines older than the ceiling pattern and the sequencer's
trims: the policy hold and integrator top of alb_cap, and the redirect,
engine select, FLL tag and ADOPT phase code of alb_dvfs. The trim rows run
against ``trim_ref_s1``, the unit testbench with its reference, the dvfs
rows against ``dvfs_trim_random_1`` and the est rows, which both fell in
alb_est_trim, against ``est_trim_seed1``. The cap rows first ran against
tests of the cap ceiling pattern, which has since been removed (see below).

The new rows were run under the team simulator with ``python3
scripts/mutants.py run --ids 'M5[1-9]|M6[0-6]' --jobs 3``. In that run
eleven rows were killed by their test (M53 to M55, M57 to M63 and M65),
M56, M64 and M66 survived, and M51 and M52 were not run, because their
first test failed without a fault. M51 and M52 were then run alone against
a second test of the ceiling pattern, which killed both. M64 and M66 now
have proofs and M56 is waived (see "Equivalent mutants" and "Waived
mutant" below).

A last run of the sixteen rows with these tests and proofs, with the same
command, gave 13 killed, 2 proved equivalent and M56 survived as waived, in
294 s on three jobs. M61, M63 and M65 were run again with ``--keep``, and
their logs show a failed compare against the unit reference.

M01 to M50 were then run again on the merged RTL under the team simulator
with ``--ids 'M[0-4][0-9]|M50' --jobs 3``. Every test passed without a
fault, every row was applied on its updated line, and the result of every
row is the one it had before the merge: 41 killed and 4 proved equivalent,
in 438 s. The table below holds the results of these two runs.

The cap ceiling pattern, its dead band and the fields MOD and BAND of
CAP_CFG were then removed from alb_cap and the register file. No row's line
was gone, so no row left the table. M07, M19, M51 and M52 moved in
alb_cap.sv, and their line numbers were updated in the table and below.
The pattern tests left the manifest, so M51 and M52 now run against
``cap_en_toggle``, which runs the cap from reset under a binding budget.
``python3 scripts/mutants.py run --ids '^(M51|M52)$' --jobs 2`` under the
team simulator ran the test on the snapshot without a fault and then killed
both rows, each applied on its new line, in 75 s.

M31 left the table when the estimator's EWMA operand select was decoded
a cycle ahead into a register for timing, because its line is gone, and
its proof folder went with it. The multiplier of alb_est_mac and alb_est_trim
was then split into two registered 16 x 8 partial products. Fourteen rows
had moved and their line numbers were updated in the table.

The rows of alb_visit were drawn from that unit alone with ``draw --unit
visit --count 8`` and its replacements. Four of the drawn data rows did not
build (they index a bit above their vector) and left the table before the
table was committed, so the unit's share is M75 to M80, four control and
two data rows. M75 to M79 run against ``visit_unit_s1``, the unit's own
testbench. M80, which keeps bit 11 of VISIT_ADDR on a write that clears it,
survived ``visit_unit_s1`` and ``visit_sweep_access`` and runs against
``visit_random``, whose random VISIT_ADDR writes and reads are compared with
the model. The rows were run alone under the team simulator with ``python3
scripts/mutants.py run --ids ROWS``, as ``make mutants`` runs them.

When the predicted-power cap law was merged, M07, M19, M51 and M52 left the
table, because their lines in alb_cap went with the dither law. M74, drawn
from the step counter of alb_est_mac with the law, left it before its first
run, because that line was rewritten for the split product. M67 to M73 were
drawn with the law from est, borrow, dvfs and cap. That draw gave
alb_est_recip no row, so M81 to M84 were drawn from that file alone with
``draw --file rtl/est/alb_est_recip.sv --count 4``, two control and two data
rows, with ``est_seed1`` as their test.

M67 to M73, M81 to M84 and the older rows of the estimator (M08, M17, M33,
M65, M66) were then run on the merged RTL under the team simulator with
``python3 scripts/mutants.py run --ids '^M(08|17|33|6[5-9]|7[0-3]|8[1-4])$'
--jobs 2`` in 196 s. Eight rows were killed (M08, M33, M65,
M67 to M69, M71 and M81), M17, M66 and M83 were proved equivalent, and M70,
M72, M73, M82 and M84 survived:

- M72 compares 20 (E' - PP[lo]) with 17 instead of 15 times the step for
  k = 8, which changes n only where E' lies between 75% and 85% of the
  step. ``cap_floor`` never ticks there. ``pred_reset`` puts its last budget
  at 80% of the step above P3 and fails on M72 at the CAP_STATE read and at
  its own check of lo and n, so the row then ran against ``pred_reset``.
- M70 widens a cast in the block sum of alb_est_box and M83 a part-select
  in the divider's shift. Both results are cut back to the same width, and
  eqy proves both as it does M17.
- M73 resets load_r of alb_est_pred to 1, and M84 counts the divider's bit
  counter down (0, 31, 30 to 16), which reaches 16 after as many cycles.
  Both are equivalent from reset only (see "Equivalent mutants").
- M82 resets ready_r of the divider to 1 and is waived (see "Waived
  mutants").

The five rows were run again with their proofs and the new test of M72 with
``--ids '^M(70|72|73|82|84)$' --jobs 1``, which gave M72 killed, M70, M73
and M84 proved equivalent and M82 survived as waived, in 318 s. Every other
row of the table keeps the result of the last ``.ci/run`` before the
merge.

The multiply stages of alb_est_mac, alb_est_pred and alb_est_trim then
moved into one module, alb_est_mul, which each of them instantiates. No
row's line was gone. Seven rows had moved (M08, M17, M33, M65 to M67 and
M73), and their line numbers were updated in the table. The text of M65
occurs several times in alb_est_trim, so the script finds that row only on
its recorded line. The proofs of M17, M66 and M73 now read alb_est_mul.sv with
their unit.

Two timing restructurings followed. alb_cap now registers every gap of the
tick's compares at the pair slot, and the line of M72 went with that
change, so M72 left the table. M85 was drawn in its place with ``draw
--file rtl/cap/alb_cap.sv --count 1 --kind data`` and runs against
``cap_floor``. The one-hot EWMA select of alb_est_mac and the gap
registers moved the lines of M08, M17, M33 and M71, and their line numbers
were updated in the table. The proof of M73 failed after the prediction
change that lets a used window enter the activity one window later, because
the activity update is now qualified by enter_r. Its configuration now
leaves enter_r unmatched in place of used_r, with the same argument. The
rows of the changed lines were run again under the team simulator with
``python3 scripts/mutants.py run --ids '^M(71|73|85|08|17|33)$'``: M08, M33, M71 and M85
were killed and M17 and M73 proved equivalent. Every other row keeps the
result of the last run that included it, and the full ``make mutants`` of
this tree runs in CI.

The authenticated patch tables added the unit auth (alb_auth and its
SHA-256 core alb_auth_sha) and the register block alb_regs_auth, and
changed alb_policy_patch and alb_policy. We drew ten rows for them, five
control and five data, before any of them was run:

- M86 to M89 with ``draw --unit auth --count 4``;
- M90 and M91 with ``draw --file rtl/regs/alb_regs_auth.sv --count 2``;
- M92 and M93 from alb_policy_patch and M94 and M95 from alb_policy, each
  pair as ``draw --file FILE --count 2`` would draw it from the lines that
  ``git diff -U0 2789b74`` marks as added in the file. The script has no
  option for such a pool, so its draw was called with the narrower pool
  and the same seed, shuffle, operator rule and numbering.

Like every row of the table, each of them is a deliberate test bug that
``run`` applies to a copy of the RTL under ``build/mutants/``. The engine
rows run against the engine testbench (``auth_unit_*``), and the others
against the tb_top lines of the feature or the policy unit tests. The first
run, with ``python3 scripts/mutants.py run --ids '^M(8[6-9]|9[0-5])$'
--jobs 2`` under the team simulator, took 88 s.

M93 did not build, because it widens the part-select of count_r past its
nine bits, which slang refuses. It left the table. The added lines of
alb_policy_patch hold no other data line, and on that line the operator
rule gives the same fault again. M96 was therefore drawn in its place with
``draw --count 1 --kind data`` from the added lines of all five files,
while M93 was still in the table. It fell on the chaining update of H4 in
alb_auth_sha and runs against ``auth_unit_rand_s2``. The ten rows were then
run with ``--ids '^M(8[6-9]|9[0-2]|9[4-6])$' --keep`` in 76 s. Nine were
killed, and every kill was read in the logs:

- the engine testbench stopped M86 at an early ``o_done``, M87 at the
  engine's own assertion that key and result are cleared after a check,
  and M88, M89 and M96 at a tag that did not match;
- ``auth_reset_scan`` stopped M90 at its read of 0x360, one word past
  PATCH_TAG7, which must end with PSLVERR;
- ``auth_pass`` stopped M92 at PATCH_STATUS, because every check was
  dropped, and ``auth_refuse`` stopped M94 at EVT_COUNT;
- ``policy_evt_collision`` stopped M95 at the CRC and switch status
  pulses.

M91 survived. It adds the index of PATCH_TAG0 instead of subtracting it
when a tag word is selected, which selects the same word. Its proof is in
``formal/mutants/M91/`` (see "Equivalent mutants"), so ``make mutants``
leaves the row to the release run like the other proof rows.

Every row of the table was then looked up in this tree as ``run`` does.
M13, M16, M21, M26 and M34 had moved, and their line numbers were updated
in the table. Nothing else in these rows changed. The line of M03, the
enable of the check side of a bank in alb_policy_patch, is gone, because
the engine read now joins the load write and the check read there. M03
therefore left the table. M97 was drawn in its place with ``draw --unit
policy --count 1 --kind control``. It fell on the tag pass of
alb_policy_patch, where it turns ``==`` into ``!=`` in the compare of the
tag reason with NONE, and runs against ``auth_pass``, whose authentic
tables must switch. The table was committed with M97 before its first run.

When the message schedule of alb_auth_sha was given its registered sum one
shift ahead, M88 and M96 moved, and their line numbers were updated in the
table in the same way.

The rows that moved or were drawn here (M13, M16, M21, M26, M34 and M97)
were then run under the team simulator with ``python3 scripts/mutants.py
run --ids '^(M13|M16|M21|M26|M34|M97)$' --jobs 2 --keep`` in
110 s. Every test passed on the snapshot, and every row was applied on its
recorded line. Five rows were killed, and every kill was read in the logs:

- ``parity_fallback`` stopped M13 at PATCH_STATUS and M21 at PATCH_CRC,
  where the narrowed byte mask had left bit 7 of every byte clear;
- ``parity_fallback`` stopped M16, which selects lookup entries with five
  index bits instead of four, at STATUS, whose read carried unknown bits
  (the message prints them as zero, so expected and seen look alike);
- ``policy_evt_collision`` stopped M34 at the switch status pulse, where
  the event it expected did not come;
- ``auth_pass`` stopped M97 at AUTH_STATUS, because the authentic table
  of version 1 was refused.

M26 survived its test, as before, but its proof failed, because
alb_policy now contains the authentication engine (alb_auth), which the
configuration did not read. The engine is now read and black-boxed on
both sides, as the ROM and the patch unit already were, because M26 does
not touch it. With that configuration eqy proves M26 in 57 s, and it fails
(eqy exit code 2) on a copy whose clamp keeps ``stepped[PSTATE_W:1]``.

The ten rows with a proof (M17, M24, M26, M64, M66, M70, M73, M83, M84 and
M91) were then run as the release runs them, with ``python3
scripts/mutants.py run --proof-rows only --jobs 3`` under the team simulator. Every
test passed on the snapshot, and all ten rows were proved equivalent in
597 s. The proof of M64 set that time, with 399 processor seconds.

Last, the whole table was run as ``make mutants`` runs it in CI, with
``python3 scripts/mutants.py run --jobs 3 --proof-rows skip`` under the team simulator,
on the committed tree. It left the ten proof rows to the release run and
ran the other 72. All 30 tests passed on the snapshot, every row was
applied on its recorded line, and the summary was ``70 killed, 2 survived
(waived); 2 waivers; 770 s``, with exit code 0. The run took 1,038
processor seconds on a shared eight-core machine with a load average of 25
to 30.

When alb_policy gained its registers for the strap and the fuse floor,
the lines of M16, M26, M34, M94 and M95 moved down, and their numbers were
updated in the table. These five rows were then run with ``python3
scripts/mutants.py run --ids '^(M16|M26|M34|M94|M95)$' --jobs 2`` under the
team simulator. Every test passed on the snapshot, every row was applied on
its recorded line, and the summary was ``1 equivalent, 4 killed; 2
waivers; 32 s``, the same results as before. The table below holds the
results of these runs.

The per-state activity of the prediction then moved the line of M73 to
alb_est_pred.sv:244 and added alb_est_pred_act, whose ``i_enter`` port is
driven by enter_r. eqy matched that port by name and cut it free, so the
partition of the single activity saw an entering window without a window
end and the proof failed. The configuration now reads alb_est_pred_act.sv
on both sides and leaves ``u_act.i_enter`` unmatched beside enter_r, with
the same argument. The proof run of the mutation script for row M73 alone then gave M73 proved equivalent in
128 s. No other row's line moved.

The history of stretched windows in the clean rule moved the lines of M73,
M102 and M103 of alb_est_pred.sv down by 14, and their numbers were updated
in the table. The seven rows of the prediction were then run with
``python3 scripts/mutants.py run --ids '^M(73|98|99|100|101|102|103)$'
--jobs 2`` under the team simulator, against the model of the same rule.
Every test passed on the snapshot, and the summary was ``1 equivalent, 6
killed; 2 waivers; 163 s``, the same results as before.

The activity per group of ten windows moved the lines of M73, M102 and
M103 of alb_est_pred.sv down by 51 and the line of M70 of alb_est_box.sv
down by 3, and their numbers were updated in the table. No row's line was
gone, and the widened divider in alb_est_busy_div holds no row. With
``python3 scripts/mutants.py run --ids '^M(70|102|103)$' --proof-rows all
--jobs 3`` under the team simulator, every test passed on the snapshot,
M70 was proved equivalent and M102 and M103 were killed by ``est_seed1``,
in 18 s. The proof of M73 was run alone with eqy on a copy of the changed
RTL with the row applied and passed in 209 s. Its test, ``cap_floor``, is a
top-level line and was not run with this change.

With the groups, the cap law also set GROUP_MIN to 3, gave the cap the
block error EB as its error and changed the reset gains in CAP_GAIN. Every
row was then looked up in this tree as ``run`` does. Each one stands on its
recorded line, so no number changed and no row left the table.

M104 to M111 were added for the new logic, and the table was committed with
them before their first run. Like every row, each is a deliberate test bug
that ``run`` applies to a copy of the RTL. Six were drawn with the script's
seed, shuffle and operator rule from the logic lines that ``git diff -w -U0
8e408a3`` marks as added, as ``draw --file FILE`` would draw them from that
narrower pool: three from alb_est_pred (``--count 3``), two from
alb_est_busy_div (``--count 2``) and one control row from alb_cap (``--count
1 --kind control``). The scan of the script cannot reach the block error or
the reset gains, because it leaves out lines with a system function (the
``$signed`` casts of the block difference in alb_est) and the localparam
that holds the reset values of alb_regs_cfg. M110 and M111 were therefore
placed on these two lines by hand, and their faults follow the same rule
(the operator at the row number modulo the operators that apply).

.. list-table::
   :header-rows: 1
   :widths: 8 26 42 24

   * - ID
     - Line
     - Fault
     - Test
   * - M104
     - alb_est_pred.sv:305
     - entry 0 of the hold is written at every product of the list except
       the one of a_k
     - est_seed1
   * - M105
     - alb_est_pred.sv:314
     - an add empties the sums whenever they hold a window, so a group never
       holds more than one
     - est_pred_groups
   * - M106
     - alb_est_pred.sv:299
     - the hold's shift takes one entry too few, so the oldest held a_k
       reads 0
     - est_seed1
   * - M107
     - alb_est_busy_div.sv:91
     - the divider's remainder moves while it is idle instead of in the
       divide steps
     - est_pred_groups
   * - M108
     - alb_est_busy_div.sv:82
     - the dividend is formed as 23 GA instead of 25 GA
     - est_pred_groups
   * - M109
     - alb_cap.sv:174
     - the upper saturation of EB into e is inverted
     - cap_floor
   * - M110
     - alb_est.sv:216
     - the two block sums are added, so EB loses its sign
     - est_seed1
   * - M111
     - alb_regs_cfg.sv:90
     - KP resets to 8191 instead of 8192
     - reg_reset

No row stands on the entry condition of a group (GROUP_MIN and GB of at
least 1), the quotient saturation of the divider, where no operator of the
list applies, or the shift and load enable of EB. ``est_pred_groups``
places groups at GROUP_MIN - 1 and GROUP_MIN windows and one with a
saturated quotient, and every estimator test compares EB with the model in
each cycle.

The new rows and the rows of the changed files (M30, M70, M71, M73, M85,
M102 and M103) were run under the team simulator with ``python3
scripts/mutants.py run --ids '^M(30|70|71|73|85|102|103|10[4-9]|11[01])$'
--jobs 4 --keep`` in 446 s. ``est_pred_groups`` failed on the snapshot,
because its group case still held the windows of GROUP_MIN 8. The case
now builds its groups from GROUP_MIN, with GROUP_MIN - 1 windows at P7
after the change of state, so three groups enter as before. The fixed case
passes under the team simulator and Verilator. The other five tests passed on the
snapshot. Ten rows were killed (M30, M71, M85, M102 to M104, M106 and
M109 to M111), M70 and M73 were proved equivalent, and M105, M107 and M108
were not run. After the fix of the case, ``--ids '^M(105|107|108)$' --jobs
3 --keep`` killed all three in 28 s. Every kill was read in the logs:

- the compare of the predicted table with the fixed-point model stopped
  M104 to M108, and the compare of EB stopped M110, each in its unit test.
  The unit's own assertions fired first on M105 (a window added to the sums
  of another group) and on M107 and M108 (the divider's quotient);
- ``cap_floor`` stopped M109 at the cap's assertion that e is the saturated
  EB and then at its read of CAP_CORR, M71 at CAP_STATE and M85 at the
  cap's ceiling assertion and the command compare;
- ``reg_reset`` stopped M111 at the reset value of CAP_GAIN, and ``e2e``
  stopped M30 at its read of EVT_COUNT.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 22 26

   * - ID
     - Line
     - Kind
     - Test
     - Result
   * - M01
     - alb_regs_evlog.sv:117
     - control
     - evt_epoch
     - killed
   * - M02
     - alb_arb.sv:134
     - control
     - limits_rare
     - killed
   * - M04
     - alb_btport.sv:114
     - control
     - e2e
     - killed
   * - M05
     - alb_dvfs.sv:297
     - control
     - dvfs_random_1
     - killed
   * - M06
     - alb_sched.sv:80
     - control
     - resync
     - killed
   * - M08
     - alb_est_mac.sv:421
     - control
     - est_seed1
     - killed
   * - M09
     - alb_droop.sv:77
     - control
     - droop_rand_s1
     - killed
   * - M10
     - alb_quant.sv:132
     - control
     - quant_hyst
     - killed
   * - M11
     - alb_regs_evlog.sv:196
     - control
     - evt_epoch
     - killed
   * - M12
     - alb_arb.sv:150
     - control
     - stale_sensor
     - killed
   * - M13
     - alb_policy_patch.sv:258
     - control
     - parity_fallback
     - killed
   * - M14
     - alb_btport.sv:57
     - control
     - dr2_budget_edge
     - killed
   * - M15
     - alb_dvfs.sv:421
     - control
     - dvfs_random_1
     - killed
   * - M16
     - alb_policy.sv:195
     - data
     - parity_fallback
     - killed
   * - M17
     - alb_est_mac.sv:407
     - data
     - est_seed1
     - equivalent
   * - M18
     - alb_arb.sv:268
     - data
     - limits_rare
     - killed
   * - M20
     - alb_quant.sv:81
     - data
     - e2e
     - killed
   * - M21
     - alb_regs.sv:355
     - data
     - parity_fallback
     - killed
   * - M23
     - alb_droop.sv:82
     - data
     - droop_rand_s1
     - killed
   * - M24
     - alb_btport.sv:91
     - data
     - e2e
     - equivalent
   * - M26
     - alb_policy.sv:229
     - data
     - e2e
     - equivalent
   * - M30
     - alb_regs_cfg.sv:72
     - data
     - e2e
     - killed
   * - M33
     - alb_est_mac.sv:319
     - data
     - est_ewma_carry
     - killed
   * - M34
     - alb_policy.sv:372
     - data
     - policy_evt_collision
     - killed
   * - M35
     - alb_borrow.sv:393
     - control
     - formal_chk_borrow_s1
     - killed
   * - M36
     - alb_borrow.sv:373
     - control
     - formal_chk_borrow_s1
     - killed
   * - M37
     - alb_borrow.sv:403
     - control
     - formal_chk_borrow_s1
     - killed
   * - M38
     - alb_borrow.sv:89
     - control
     - formal_chk_borrow_s1
     - killed
   * - M39
     - alb_borrow.sv:157
     - data
     - formal_chk_borrow_s1
     - killed
   * - M40
     - alb_borrow.sv:371
     - data
     - formal_chk_borrow_s1
     - killed
   * - M41
     - alb_borrow.sv:370
     - data
     - formal_chk_borrow_s1
     - killed
   * - M42
     - alb_borrow.sv:92
     - data
     - formal_chk_borrow_s1
     - killed
   * - M43
     - alb_hint.sv:113
     - control
     - formal_chk_hint_s1
     - killed
   * - M44
     - alb_hint.sv:275
     - control
     - hint_droop
     - killed
   * - M45
     - alb_hint.sv:85
     - control
     - formal_chk_hint_s1
     - killed
   * - M46
     - alb_hint_cnt.sv:37
     - control
     - hint_reset
     - killed
   * - M47
     - alb_hint.sv:112
     - data
     - formal_chk_hint_s1
     - killed
   * - M48
     - alb_hint.sv:115
     - data
     - formal_chk_hint_s1
     - killed
   * - M49
     - alb_hint.sv:117
     - data
     - formal_chk_hint_s1
     - killed
   * - M50
     - alb_hint.sv:72
     - data
     - formal_chk_hint_s1
     - killed
   * - M53
     - alb_trim.sv:356
     - control
     - trim_ref_s1
     - killed
   * - M54
     - alb_trim.sv:355
     - control
     - trim_ref_s1
     - killed
   * - M55
     - alb_trim.sv:358
     - control
     - trim_ref_s1
     - killed
   * - M56
     - alb_trim.sv:131
     - control
     - trim_ref_s1
     - survived (waived)
   * - M57
     - alb_trim.sv:63
     - data
     - trim_ref_s1
     - killed
   * - M58
     - alb_trim.sv:246
     - data
     - trim_ref_s1
     - killed
   * - M59
     - alb_trim.sv:335
     - data
     - trim_ref_s1
     - killed
   * - M60
     - alb_trim.sv:83
     - data
     - trim_ref_s1
     - killed
   * - M61
     - alb_dvfs.sv:319
     - control
     - dvfs_trim_random_1
     - killed
   * - M62
     - alb_dvfs.sv:314
     - control
     - dvfs_trim_random_1
     - killed
   * - M63
     - alb_dvfs.sv:417
     - data
     - dvfs_trim_random_1
     - killed
   * - M64
     - alb_dvfs.sv:49
     - data
     - dvfs_trim_random_1
     - equivalent
   * - M65
     - alb_est_trim.sv:194
     - control
     - est_trim_seed1
     - killed
   * - M66
     - alb_est_trim.sv:183
     - data
     - est_trim_seed1
     - equivalent
   * - M67
     - alb_est_trim.sv:226
     - control
     - est_trim_seed1
     - killed
   * - M68
     - alb_borrow.sv:264
     - control
     - formal_chk_borrow_s1
     - killed
   * - M69
     - alb_dvfs.sv:186
     - data
     - dvfs_random_1
     - killed
   * - M70
     - alb_est_box.sv:69
     - data
     - est_boxcar
     - equivalent
   * - M71
     - alb_cap.sv:243
     - control
     - cap_floor
     - killed
   * - M73
     - alb_est_pred.sv:433
     - control
     - cap_floor
     - equivalent
   * - M75
     - alb_visit.sv:283
     - control
     - visit_unit_s1
     - killed
   * - M76
     - alb_visit.sv:282
     - control
     - visit_unit_s1
     - killed
   * - M77
     - alb_visit.sv:291
     - control
     - visit_unit_s1
     - killed
   * - M78
     - alb_visit.sv:325
     - control
     - visit_unit_s1
     - killed
   * - M79
     - alb_visit.sv:497
     - data
     - visit_unit_s1
     - killed
   * - M80
     - alb_visit.sv:326
     - data
     - visit_random
     - killed
   * - M81
     - alb_est_recip.sv:73
     - control
     - est_seed1
     - killed
   * - M82
     - alb_est_recip.sv:51
     - control
     - est_seed1
     - survived (waived)
   * - M83
     - alb_est_recip.sv:37
     - data
     - est_seed1
     - equivalent
   * - M84
     - alb_est_recip.sv:66
     - data
     - est_seed1
     - equivalent
   * - M85
     - alb_cap.sv:247
     - data
     - cap_floor
     - killed
   * - M86
     - alb_auth.sv:142
     - control
     - auth_unit_rand_s1
     - killed
   * - M87
     - alb_auth.sv:175
     - control
     - auth_unit_drops
     - killed
   * - M88
     - alb_auth_sha.sv:194
     - data
     - auth_unit_edges
     - killed
   * - M89
     - alb_auth.sv:259
     - data
     - auth_unit_rand_s1
     - killed
   * - M90
     - alb_regs_auth.sv:79
     - control
     - auth_reset_scan
     - killed
   * - M91
     - alb_regs_auth.sv:91
     - data
     - auth_pass
     - equivalent
   * - M92
     - alb_policy_patch.sv:164
     - control
     - auth_pass
     - killed
   * - M94
     - alb_policy.sv:383
     - control
     - auth_refuse
     - killed
   * - M95
     - alb_policy.sv:396
     - data
     - policy_evt_collision
     - killed
   * - M96
     - alb_auth_sha.sv:232
     - data
     - auth_unit_rand_s2
     - killed
   * - M97
     - alb_policy_patch.sv:197
     - control
     - auth_pass
     - killed
   * - M98
     - alb_est_pred_act.sv:188
     - control
     - est_seed1
     - killed
   * - M99
     - alb_est_pred_act.sv:138
     - control
     - est_seed1
     - killed
   * - M100
     - alb_est_pred_act.sv:185
     - data
     - est_seed1
     - killed
   * - M101
     - alb_est_pred_act.sv:125
     - data
     - est_pred_band
     - killed
   * - M102
     - alb_est_pred.sv:665
     - control
     - est_seed1
     - killed
   * - M103
     - alb_est_pred.sv:478
     - data
     - est_seed1
     - killed
   * - M104
     - alb_est_pred.sv:305
     - control
     - est_seed1
     - killed
   * - M105
     - alb_est_pred.sv:314
     - control
     - est_pred_groups
     - killed
   * - M106
     - alb_est_pred.sv:299
     - data
     - est_seed1
     - killed
   * - M107
     - alb_est_busy_div.sv:91
     - control
     - est_pred_groups
     - killed
   * - M108
     - alb_est_busy_div.sv:82
     - data
     - est_pred_groups
     - killed
   * - M109
     - alb_cap.sv:174
     - control
     - cap_floor
     - killed
   * - M110
     - alb_est.sv:216
     - data
     - est_seed1
     - killed
   * - M111
     - alb_regs_cfg.sv:90
     - data
     - reg_reset
     - killed

In numbers: 96 rows, 84 killed, 10 proved equivalent (M17, M24, M26, M64,
M66, M70, M73, M83, M84, M91) and two waived (M56, M82), which is the
limit.

M98 to M103 were drawn for the per-state activity of the estimator, four
with ``draw --file rtl/est/alb_est_pred_act.sv --count 4`` from the new
file and two with ``draw --file rtl/est/alb_est_pred.sv --count 2`` from
the file that holds the idle windows and the hold queue, and the table was
committed with them before their first run. They fell on the fill scan
(M98 and M100), the first-entry flag of a state (M99), the band (M101),
the valid bit at a table adoption (M102) and the list step counter
(M103). M101 runs against ``est_pred_band``, the unit line with a step of
a state's activity exactly at the band, and the others against
``est_seed1``. All six were killed under the team simulator
(``python3 scripts/mutants.py run --ids '^M(98|99|100|101|102|103)$'``).
When the idle threshold and the window after an idle one went into
alb_est_pred, M73, M102 and M103 moved and their line numbers were
updated, M102 and M103 were killed again and M73 was proved equivalent
again (171 s).

Equivalent mutants
------------------

Seven data mutants (M17, M24, M26, M31, M66, M70, M83) widen a part-select
or a cast on the right of an assignment to a narrower register or wire. The extra bit is cut
off again, so the result is the same. eqy proves each of them equal to the
unchanged unit, with the configuration in ``formal/mutants/<ID>/``. The
proofs of M17, M26, M31 and M66 split the unit into 144 to 284
partitions. Each partition goes to Yosys's SAT induction (eqy strategy
``sat``, depth 2) first and to sby only if that leaves it unproved. In
our runs the SAT induction proved every partition, and M26 took 35
processor seconds instead of 292 with sby alone.

M64 moves PH_ADOPT of the sequencer's phase enum from 2 to 3, a code that no
other phase uses. The phase register is internal and is only compared with
the named codes, so its encoding cannot be seen outside alb_dvfs. eqy
matches registers bit by bit, so its proof first has both sides extract the
phase register as a state machine and recode it one-hot. The FSM passes find
the same three states on both sides and give ADOPT the same bit, so the two
versions meet in the same state bits. The extraction keeps only the codes
that the logic assigns, which are those reachable from reset, so the proof
holds from reset, as the tests do. The same configuration fails, as it must,
on a copy that carries M63 as well. The proof of M66 collects each table bus
of alb_est_trim into one partition, because eqy would otherwise split them
into about 1,900 partitions of a few bits each.

M73 and M84 are equivalent from reset only. M73 resets load_r of
alb_est_pred to 1. load_r is read only by the activity update of an
entering window, and enter_r, which marks the window as entering, is set
only at a window end, which also writes load_r, so the reset value is never
read. M84 counts
the divider's bit counter down from 0 (0, 31, 30 to 16), which reaches 16
after as many cycles as the count up, and nothing else reads the counter.
Matched bit by bit, both registers differ from the first cycle, so each
proof leaves its registers unmatched (load_r and enter_r, or bit_r) and gives
them their own reset value on each side as the initial value, which is the
state after any reset. Every other register starts in any state. Depth-2
induction cannot close such a partition, because the two registers may
differ for any number of cycles before they are read, so those partitions
go to sby's PDR engine (``abc pdr``), which finds the invariant by itself:
load_r agrees whenever enter_r is set, and the two counts stay each other's
negative modulo 32. Each configuration fails, as it must, on a copy that
also carries a real fault on the same register (load_r set at every window
end, or the counter stepped by 2). The proofs of M73
and M84 take 127 and 46 processor seconds, of which each PDR run takes
about 2 s, and those of M70 and M83 take 10 and 41.

M91 changes the tag word select of alb_regs_auth from ``i_index -
IdxPatchTag`` to ``i_index + IdxPatchTag``. The select keeps three bits,
and IdxPatchTag (0xD0, the word index of 0x340) is a multiple of eight, so
both give the same word for every index. The proof in
``formal/mutants/M91/`` has the same form as that of M24 (the unit and the
package read on each side, one merged partition, sby at depth 2 with
bitwuzla). ``python3 scripts/mutants.py run --ids '^M91$' --proof-rows
only --jobs 2`` under the team simulator, as the release runs it, gave M91 equivalent
in 54 s, and the proof took 17 s of it beside the test. The same
configuration fails, as it must, with eqy exit code 2 on a copy whose
select is ``i_index + IdxPatchTag + 1'b1``.

Waived mutants
--------------

M56 sets the reset value of win_dec_r in alb_trim to 1. In the first cycle
after a reset cond_r is still zero, so no window decision can be taken, and
the only effect is one extra count of quiet_r. The first window start after
a reset always finds win_seen_r clear and sets quiet_r to all ones in both
versions, so nothing downstream differs. The row is therefore equivalent
from reset, but eqy starts each partition in any state, where the two reset
values differ, and cannot show it. No test can kill it.

M82 sets the reset value of ready_r in alb_est_recip to 1, so the
reciprocals count as complete during the first run after a reset, while
they still read 0. ready_r is read only at a window end. After a reset the
first window starts at the aligning sync, and the first window end comes
400 cycles later, after the 272 cycles of the run, so no window can be used
with incomplete reciprocals. The row is equivalent at the block's ports,
but the unit takes the window start as a free input, so no proof of the
unit can show it, and no test of the specified behaviour can kill it.
With M56 it is the second waiver, which is the limit of the table.

The EWMA carry test
-------------------

M33 adds 2^-12 mW to the P1us input of an EWMA update. The difference
reaches a 20-bit output only when the update lands exactly on a carry,
which the random estimator tests never produced. ``est_ewma_carry`` sets
the state with one window at shift 12 and then runs, for each shift k from
1 to 15, a window whose update ends on a fraction of 0xFFF with a division
remainder of 2^k - 1. The P1us values of both windows are set exactly
through one counter of 2^12 events, its weight, V2 of 1.0 and a zero
leakage table. The testbench asks the fixed-point model whether each update
of P10, P100 and P1ms sits at a carry, and fails if one does not. With M33
applied, P10, P100 and P1ms read 10003 in the first case where the model
gives 10002. Shift 0 is left out, because a single update at shift 0 lands
on the input exactly and cannot carry.

Run time
--------

In one ``.ci/run`` on a fresh clone, after CI and the release runs were
split and the proofs above changed, ``make mutants`` took 636 s and 1,463
processor seconds on three jobs, beside the other CI targets on a shared
eight-core machine (load average 25 to 49). The release 1.3 run had taken
2,043 processor seconds. The six proofs took 623 processor seconds, 445 of
them for M64, whose single partition goes to sby alone, and 94 for M66.
M17, M24, M26 and M31 took 11 to 30 s each. M64 starts with the first rows
and sets the wall-clock time of the target. Rows run as many at a time as
``--jobs`` gives (``MUTANT_JOBS``), and ``.ci/run`` gives three.
