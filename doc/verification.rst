Top-level verification plan
===========================

The top-level testbench ``dv/tb/tb_top.sv`` drives one ``alb_pcu`` with
behavioural plants (regulator, FLL, thermal sensor) and compares it every
cycle with the C++ transaction-level model in ``dv/model``, which is written
from the interface specification alone. The model is stepped through DPI-C
with the inputs of each cycle and predicts the outputs of the next one.

The model also predicts the DVFS sequencer, one decision a cycle as the
specification's "Sequencer cycles" section gives it. From the command it
predicts, the brake pin, the droop level, the committed P-state table and
the sequencer configuration, and from the settle acknowledges and lock
indications that the plants return, it predicts every sequencer port in
every cycle: ``o_reg_req``, ``o_reg_vid``, ``o_reg_tag``, ``o_fll_req``,
``o_fll_ratio``, ``o_fll_tag``, ``o_clk_gate``, ``o_retain`` and
``o_settled_pstate``, and the events DVFS_DONE, LOCK_TMO, REDIRECT and
TABLE_ADOPT with their stamps and data. The settled P-state that the
quantizer, the estimator, telemetry, LIVE and the histograms use is the
model's own. The voltage-transition flag is high from the cycle of a
predicted VID request to the cycle in which its wait ends and selects the
guard set in the model's droop responder, so it is compared through the
droop outputs.

The model also runs the budget borrowing of its instance. It takes
``i_link_w`` and ``i_link_e`` as the design's ports show them in every
cycle, keeps its own cap-tick position and tag count, samples the exchange
values at T-66, judges every message in the cycle after it shows on the
port, and predicts ``o_link_w`` and ``o_link_e``, the lease, the effective
budget E that the quantizer, the cap controller and telemetry use, the
drop counters, LINK_ERR and LEASE. With BORROW_CFG at 0 and nothing on the
link inputs it predicts the released behaviour. The model's self-test
(``model_selftest``) joins model instances in a chain with 0 to 4 extra
link stages and checks cases worked by hand from the specification: a lone
grant, two requesters, request and grant windows one cycle either side,
wrong tags, second messages on a side, LINK_ERR once per run and its
re-arm, drops judged in a re-arming tick and in a restart cycle, a restart
during an exchange, the clamps of E, a capped lender, a lender whose
mailbox was never written, a FREE_START instance and a reset in mid-lease.
A capped borrower runs flat out at P2 from reset. Its first table is formed
from ACT_INIT at the end of window 0 and the next ones from the flat-out
activity once window 0 has entered at the end of window 5, and in both
every active state's predicted power lies above its budget. The tick at the first sync has no table yet,
so the first exchange with a capped borrower is the second one. The case
near the top of the budget range also sets every event weight to its
maximum. model_selftest passes under both simulators (``make test
TESTS='^model_selftest$'``).

The self-test also checks the cap law against values worked by hand from
the specification: the reciprocals, factors, window activity, activity
EWMA and predicted powers of the table, the count of upper ticks on both
sides of a rounding tie, and cap ticks on a table of 1,000 + 500q mW with
no error, with a positive and a negative error, with I at its clamp, at
the wrap of j, above PP[15], below PP[0], with CAP_CFG.EN clear and with
the valid bit 0.

For the EWMAs it checks steps worked by hand at the reset coefficients of
P10, P100 and P1ms, a fall rounded toward minus infinity, M = 0 and the
largest M at shift 0. On the whole model it checks the reset values of
EST_K, EST_EWMA0 and EST_EWMA1, PSLVERR at 0x258, the five results of the
first two windows of a constant load, and M = 0 for P10, P100 and U10
committed at the boundary S0+4000. Window 9 must still move the three, and
from window 10 on they must hold while P1ms follows a doubled load.

The prediction is checked the same way, on a predictor alone with every
ratio at 512 and every V2 at 1.0, so that a window's activity is twice its
count and PP[q] is half of a_q. The cases are:

* no table before the first entry with ACT_INIT at 0, and otherwise a
  first table from ACT_INIT at the end of window 0 that moves 192 cycles
  later;
* window k entering at the end of window k + 5, held windows dropped by
  the first stretched window after reset and by an idle one, and a window
  with work pending low in 199 cycles that is used;
* stretches in windows 6, 7, 8, 14, 20 and 27, of which 6 (the first after
  six windows without one), 7 (the window after it) and 27 (after six
  windows without one) are unclean and drop the held windows, while 8, 14
  and 20 are clean;
* the idle threshold, with work pending low in 199 and in 200 cycles;
* a stale state filled from the nearest fresh one, with ties going to the
  lower state;
* a step of A[p] of exactly 32/256 of its value, which keeps the other
  states fresh, and a larger one, which ends their freshness;
* ages after 12, 13, 16, 18 and 500 block ends, with both states fresh
  after 12 and every state on the single activity after the others, and
  the first entry after the gap;
* a reset with four windows held back, after which the first window to
  enter is the first one after the reset;
* PPB over a block of idle windows, which enter their prediction (and,
  with the sweep option, their measured power);
* the law of release 1.4 (a hold of one window, idle windows used, the
  single activity).

On the whole model it checks PRED_CFG's reset value, a commit of
ACT_INIT = 0 that holds back the first table, and the idle rule on the
port cycles of ``i_work_pend``: windows with work pending low in their
first or last 200 cycles are idle and windows with 199 are not, so a
window grid one cycle late or early fails the check.

The model also runs the issue-hint unit (``alb_model_hint.cpp``, a class
that the main model owns and steps once a cycle). It takes
``i_issue_hint``, ``o_clk_gate`` and ``o_settled_pstate`` from the ports,
the command and the droop level from its own prediction and the active
HINT_CFG and HINT_DUTY from its own configuration. It judges every hint in
the cycle after it, charges it in the cycle after that and predicts
``o_pre_stretch``, the eleven counters, HINT_STATUS, STATUS.HINT_OVF and
STATUS.HINT_CLIP, and the HINT_CLIP records. The self-test adds hint cases
worked by hand: a lone window, leads 0 and 5 below PRE + 3, a late hint, a
level hint, the three refusals, the allowance running out with its
HINT_CLIP record, and a clear and a freeze.

The model also runs the Vmin trim unit (``alb_model_trim.cpp``). It is
stepped after the model's sequencer in every cycle, from values taken at
the start of the cycle: the margin codes, the droop level of the cycle and
the one before, ``o_pre_stretch``, the STALE limit, the latest
temperature, the active trim and hint configuration, and the sequencer's
target, busy bit, settled P-state, clock gate, table copy and trims in
force. It keeps the window accumulators, the clean counts, the trim
temperatures, the hold-off count and the four counters, and predicts every
requested trim, the TRIM_BACKOFF records, STATUS bits 24 and 25 and the
trim registers. The model's sequencer latches the trim of each transition,
keeps the trims in force, starts trim moves, makes trim redirects and
forms maxratio over the trimmed VIDs. The estimator latches the corrected
factors at every window start. A commit that breaks the trim target rule
is refused. With TRIM_EN clear every trim stays 0 and the model is the
released one. The self-test adds the corrected factors of P2 and P4 worked
by hand and a run of the trim unit alone: clean counts, two rises at their
cap ticks, a backoff with its record and hold-off, a second one inside the
hold-off, a fall, a clear by the temperature band and TRIM_EN cleared.

The model also runs the visit counters (``alb_model_visit.cpp``). It is
stepped after the patch state of the cycle is known and before the event
log, from the period boundary of the cycle, the load in B+15 of a period
boundary with the index that the policy looked up, the active VISIT_EN and
the APB access of the cycle. It keeps the 39-bit words of both banks with
its own SECDED encoder and decoder, the increment (read in B+16, count in
B+18, write-back in B+19), both sweeps, the swap, the fetch ahead of
VISIT_DATA and the epoch fields of each bank. It predicts every visit
register, whether a VISIT_DATA access phase completes, its PSLVERR,
STATUS.VISIT_ECC and the VISIT_ECC records. A testbench that writes a word
into a macro model, or flips bits of one, passes the new word to the model
(``alb_model_visit_deposit``). With VISIT_EN clear every completed period
boundary only counts as missed, so the released tests see the released
model. The self-test adds the code (the columns, words worked by hand and
every single- and double-bit flip of six counts) and a run of one instance
worked by hand: a boundary inside the reset sweep, a visit and its
write-back, a single-bit error corrected by an increment, a swap with its
status and epoch fields, the wait states of a read in B+4 and after a
VISIT_ADDR write, a double-bit error with its record, a refused swap, and
CLEAR with a swap refused during its sweep.

The model also runs the authenticated patch tables. ``alb_model_auth.cpp``
holds SHA-256 and HMAC-SHA-256, written from the Secure Hash Standard
(sections 5 and 6.2) and The Keyed-Hash Message Authentication Code (HMAC)
(section 4), and the tag of a table under its header. The model takes the
strap, the key, its valid bit and the fuse floor from the ports and
``i_pprot`` with every access. The strap and the fuse floor pass one
register in the model, loaded in reset too, so every use in a cycle takes
the pins of the cycle before, the read of AUTH_STATUS.REQUIRED included. A
strap that rises acts as a LOCK write of its cycle that leaves LOCK clear.
It drops a CRC-only check or its pending switch, and in A+263 it acts after
the CRC result, as LOCK does. At ARM the model decides whether the check
includes the tag check. In A+265 it copies the key and its valid bit and
computes the tag over the inactive bank, and in A+4959 it forms the result
that shows in A+4960, with the first failed condition in the order KEY, TAG,
VERSION as its reason. It keeps LOCK, AUTH_FLOOR, PATCH_VERSION, PATCH_TAG0
to PATCH_TAG7, the last result, the reason, the failure count and the
authenticated flag of the bank in use. From these it predicts AUTH_STATUS,
the tag lock and PSLVERR of the new registers, AUTH_FAIL and
STATUS.AUTH_FAIL, the switch, the refusal at the switch boundary after a
floor raise, the authenticated-flag revert and the lookup of every period
boundary. The lookup is redone with the ROM entry in B+4 when LOCK, set in B
to B+3, or the strap of B+3 leaves a bank with a clear flag in use, in the
same way as the fallback of B+4 is applied.

With the strap low and LOCK clear the released behaviour is kept, with
three changes that follow the specification and reach released cases:

- A PATCH_CTRL request or LOCK written in A+263 acts after the CRC result,
  so the result shows in A+264 and the request then acts on the state that
  the result left. The earlier model dropped the check instead. No released
  test writes in A+263.
- Policy events due in one cycle are stamped one a cycle in the order
  PARITY, CRC_FAIL, PATCH_SWITCH, PATCH_REVERT, AUTH_FAIL. This replaces
  the rule for PARITY meeting CRC_FAIL and gives the same stamps there.
- The banks keep their contents through a reset in the model as in the
  design, so PATCH_CRC_CALC and the tag of a bank loaded before a reset are
  compared after it. A word whose last PATCH_DATA write completed in the
  two cycles before a reset is taken as unknown, because the write may not
  have reached the macro.

The testbench reaches the authentication part of the model through these
DPI-C functions. The port values that they set are kept through
``alb_model_reset``, and ``i_pprot`` starts at 3'b010, the value that
``tb_top`` drove before the authentication tests.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Function
     - Use
   * - ``alb_model_set_auth(required, key_valid, floor)``
     - ``i_auth_required``, ``i_auth_key_valid`` and ``i_auth_floor`` from
       the next step on
   * - ``alb_model_set_auth_key(k, word)``
     - key word k, ``i_auth_key[255-32k -: 32]``, k = 0 to 7
   * - ``alb_model_set_prot(prot)``
     - ``i_pprot`` of the next access, set before ``alb_model_apb_masked``
       answers it and kept for the step
   * - ``alb_model_auth_status()``
     - AUTH_STATUS as the model holds it in the current cycle
   * - ``alb_model_auth_floor()``, ``alb_model_auth_floor_effective()``
     - AUTH_FLOOR, and the larger of it and the last ``i_auth_floor``
   * - ``alb_model_auth_required()``, ``alb_model_auth_flag()``,
       ``alb_model_tag_running()``, ``alb_model_tag_locked()``,
       ``alb_model_active_bank()``
     - authentication required, flag of the active bank, tag computation
       between A+265 and its result, tag lock, bank marked active
   * - ``alb_model_bank_tag(bank, version, crc, k)``
     - word k of the tag of a bank's contents under the key set on the
       ports, as PATCH_TAGk takes it
   * - ``alb_model_bank_crc(bank)``
     - CRC-32 of a bank's contents

The self-test adds authentication cases worked from the specification:
the tag of the specification's example table, a pass and its switch with
the cycles of the CRC result, the key copy and the result, the tag lock and
AUTH_FLOOR after the switch, failures for a flipped tag bit, a key not
valid in A+265 alone and a version below the fuse floor, with their
records and the cycle of STATUS.AUTH_FAIL, the order of the reasons, CANCEL
in A+4958 and A+4959, CANCEL in A+263 with and without the tag check, LOCK
in A+263 of a CRC-only check, a floor raise between a pass and its switch,
LOCK with a CRC-only table in use followed by CANCEL (one PATCH_REVERT),
LOCK dropping a CRC-only check, and a refusal meeting the
authenticated-flag revert at one boundary (PATCH_REVERT in B+1, AUTH_FAIL
in B+2). For the pins taken one cycle late it adds the strap rising in A
(tag check) and in A+1 (the CRC-only check dropped), falling in A
(CRC-only check) and in A+1 (the tag check runs on), and the fuse floor
first presented in A+4958 (refused at the result) and in A+4959 (refused at
the switch boundary).

Tests are listed in ``dv/tb/tests.list`` and run in both simulators on fixed
seeds. Every test ends by waiting up to 3,000 cycles for the sequencer to go
idle and draining the event log, so every record logged in the run is
compared, and then with a sweep of the status, live, patch, telemetry drop
and event count registers, all 24 histogram bins, HINT_STATUS and the 22
words of the hint counters, so those reads are compared in every run.

Known-answer check of the hash
------------------------------

The lines ``auth_kat_s1`` and ``auth_kat_s2`` of ``dv/model/tests.list``
run ``tb_auth_kat``, whose one DPI-C call runs
``dv/model/alb_auth_vectors.py`` with the line's seed and compares the
model with every vector that the script writes from Python's ``hashlib``
and ``hmac``:

- the SHA-256 examples of the Secure Hash Standard ("abc" in one block and
  the 56-byte message in two)
- the HMAC-SHA-256 test cases 1 to 4, 6 and 7 of Identifiers and Test
  Vectors for HMAC-SHA-224, HMAC-SHA-256, HMAC-SHA-384, and HMAC-SHA-512
  (section 4). Case 5 truncates the tag and is left out.
- SHA-256 of 134 random messages: the lengths 0, 1, 55, 56, 57, 63, 64,
  65, 119, 120, 127, 128, 129 and 4,160 bytes, then 120 lengths drawn from
  0 to 3,000
- HMAC-SHA-256 of the same lengths, with keys of 32 bytes mostly and of 0
  to 199 bytes otherwise
- the tags of six tables under the block's header, with random keys,
  versions and expected CRCs, one of them all zero

The script checks its published values against ``hashlib`` and ``hmac``
before it writes them, so a value typed wrongly stops it. A script that
does not run, or that writes fewer vectors than the published ones, fails
the test. A run takes about half a second under Verilator and a few
seconds under the team simulator.

With the authentication model in place we reran the model's own lines and
the released lines that touch the patch table. The tb_top lines ran on
commits f0c3213 and b79ad57, the harness lines with the harness of commit
610a77d, whose instances tie the new ports low except in
b16_shortest_auth.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Lines
     - Simulators
     - Result
   * - model_selftest, auth_kat_s1, auth_kat_s2
     - team simulator, Verilator
     - pass
   * - e2e, parity_fallback, reg_reset, parity_crc, patch_arm_locked,
       visit_patch
     - Verilator
     - pass
   * - b16_shortest, patch_ctrl_apart, b16_shortest_auth
     - Verilator
     - pass

Checks
------

Each cycle the testbench compares with the model:

- ``o_cmd_valid``, ``o_cmd_pstate``, ``o_cmd_reason``, ``o_cmd_emerg``,
  ``o_issue_throttle``, the droop outputs, ``o_pre_stretch``,
  ``o_therm_req``, ``o_budget_ready``, ``o_tel_valid`` and ``o_irq``;
- ``o_link_w`` and ``o_link_e``, taken at the design's ports, with the
  link inputs fed to the model from the same ports;
- every field of a valid telemetry record, including alloc, g_in and g_out;
- ``o_pslverr`` of every access, and the read data of every register the
  model predicts, LIVE's busy, settled and cap ceiling fields and
  EVT_COUNT (record count and drop count) included;
- ``o_pready`` in every access phase from the third cycle out of reset,
  so the wait states of VISIT_DATA reads and the absence of any other wait
  state are compared;
- the nine sequencer ports listed above, in every cycle out of reset;
- each EVT_LO read against the oldest record in the model's FIFO in that
  cycle (code, data and low timestamp byte, or 0 when the model's FIFO is
  empty), and each EVT_HI read against bits 63:32 of the record the model
  popped last. The model's FIFO follows the writer, room, RAM port and drop
  rules of the specification's "Event log" section, so the records, their
  order and the drop count are compared exactly, also while the FIFO is
  full and the pending queues drop.

The invariants, checked every cycle in every test, are:

- the command never exceeds the smallest limit ceiling of the cycle before;
- the plant FLL ratio never exceeds ``maxratio`` of the plant rail VID in
  the sequencer's own table copy;
- an FLL request that raises the ratio never exceeds the ratio of the
  command in that cycle, and never leaves while the model's settle wait is
  open;
- no VID request is lowered while a lock wait is open, and no regulator and
  FLL request leave in one cycle;
- a VID below P2's is requested only with the clock gated, and one below
  P1's only with retention on; retention is never on with the clock running;
- a droop crossing raises the stretch 2 cycles and the throttle 3 cycles
  later, judged by the guard set when the model's voltage-transition flag is
  high;
- request, ready and valid outputs are low in reset, and ready is low in the
  first cycle after it;
- a command that differs from the settled P-state is reached within 12,000
  cycles;
- the cycles with ``o_pre_stretch`` high in an allowance window are at most
  the DUTY_MAX in force in it plus 60 (the window phase and DUTY_MAX come
  from the model).

The FLL plant sets a new ratio at once and locks 16 to 64 cycles later,
unless a test gives it a lock latency L. It then takes a request two cycles
after it shows, moves its output linearly to the new ratio until r+2+L for a
request shown in r, and locks with the request's tag in r+2+L. A newer
request that it takes drops the ramp and the lock of the older one. The
regulator plant can also draw the cycles of each VID step at random between
two bounds, or settle in a fixed time. Both plants keep their state across a
reset of the block, as the regulator and FLL outside it do.

The sequencer's table copy in the testbench follows the adoption rule: a
committed table becomes the reference only after the sequencer has been idle
and then either a VID request, a ratio raise or the lock of the adoption's
ratio drop is seen, or 3,000 cycles have passed.

A failure prints the case (cycle, offset from the last boundary, test phase,
the stimulus pins, the command, settled state, rail and ratios, expected and
seen) before ``$error``, because the simulator may stop at the first error.

Bus traffic
-----------

The APB driver of ``tb_top`` serves one agent at a time. A directed
transfer starts its setup phase at the next falling edge and is followed by
one to four idle cycles, so directed timing does not move when the random
traffic changes.

The random lines issue their background traffic in bursts of one to four
picks instead. Each transfer of a burst after the first follows the one
before back to back with a probability of 50%, with PSEL held high from the
completing access phase into the next setup phase, and otherwise after one
to four idle cycles. In those idle cycles the burst gives up the bus, so
the directed agents and the other random threads can take it. The draws
come from the seed of the test. A pick is one of:

- a read of a register that the model predicts, from the background list;
- a STATUS W1C, IRQ_EN or CTRL histogram write (10%, where the line has
  writes);
- an EVT_LO pop (15%);
- a VISIT_ADDR write to a random entry followed by one to three VISIT_DATA
  reads (15%).

A VISIT_DATA read set up in the cycle after its VISIT_ADDR write waits one
cycle for the fetch, so the random lines reach the wait states of the
readout.

A pop meets a record write only if the log holds a record and the write
falls in the pop's cycle, and in these lines records are rare (20 to 150 a
run). Two rules make the meeting reachable:

- A random pop is replaced by an EVT_COUNT read when the model's FIFO would
  be left empty, so one record stays in the log between pops.
- Pops are timed to writes that the testbench can foresee from the ports
  and the model's predicted state. A droop level change is stamped in the
  cycle it shows, DVFS_DONE in the first cycle with the sequencer idle,
  RESYNC in the cycle after a sync, the commit and patch records in B+1
  and TEL_DROP in B+17. Each is written in the cycle after its stamp unless
  another record goes first. In the stamp cycle a burst that holds the bus
  at a back-to-back junction, or a watcher when the bus is free, sends
  out the setup phase of a pop at once, so its access phase is the write
  cycle.

These lines opt in: e2e, b16_2000, reset_midtraffic (with reset_busy),
resync, hint_random, trim_random and visit_random, each with its other
seeds. evt_burst and evt_epoch pop the first 200 records after each burst
in bursts of one to four EVT_LO reads with the same mix of back-to-back and
idle junctions. The harness line b16_shortest mixes its queued transfers in
the same way (see "Harness tests").

Every test checks the transfer rules of APB4. A setup phase, and an access
phase with PREADY low, must be followed by an access phase with the same
address, direction, data and strobes, and a held bus must carry the next
setup phase. PREADY itself is compared with the model (see "Checks").

Each run prints four counts:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Count
     - Definition
   * - transfers
     - access phases completed out of reset
   * - back to back
     - setup phases in the cycle after a completed access phase
   * - waited reads
     - VISIT_DATA reads with PREADY low in one or more cycles of their
       access phase, counting only cycles from the third cycle out of
       reset (the wait of a read set up in the first cycle after reset is
       a reset case, not a fetch)
   * - pops meeting a write
     - EVT_LO reads that complete in a cycle with one or more records held
       at its start, so that they pop, and in which a record is also
       written into the FIFO. The write is not visible at the ports, so it
       is taken from the model, whose FIFO is compared record by record.
       A pop meets a write when the model's record count after the cycle
       equals the count at its start.

Results
~~~~~~~

The table gives the counts of one run of each line under Verilator on the
seed of its manifest line, and b16_shortest summed over its four instances.
The share is the back-to-back count over the transfers. Before these
changes the random traffic had no back-to-back transfer, and a waited
VISIT_DATA read or a pop meeting a write came only from the directed tests
(visit_random's readouts were already back to back).

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 18 28

   * - Line
     - Transfers
     - Back to back
     - Waited reads
     - Pops meeting a write
   * - e2e
     - 18,445
     - 34%
     - 1,033
     - 28
   * - reset_midtraffic
     - 17,054
     - 34%
     - 867
     - 9
   * - resync
     - 12,029
     - 37%
     - 1,022
     - 1
   * - hint_random
     - 20,064
     - 24%
     - 715
     - 29
   * - trim_random
     - 23,522
     - 37%
     - 1,937
     - 6
   * - visit_random
     - 26,049
     - 64%
     - 555
     - 2
   * - evt_burst
     - 518
     - 23%
     - 0
     - 14
   * - b16_shortest (harness)
     - 2,352,138
     - 48%
     - 19,140
     - 26

Every line reaches both cases except evt_burst, whose bursts hold pops
only and which reads no visit register, so it has no waited read. Its pops
meet writes while the log is full, as the specification's full-FIFO case
describes. resync and visit_random meet few writes because their runs log
only 21 and 33 records, most of them in cycles that the testbench does not
foresee. Under the team simulator the counts differ because its random
draws differ (e2e 28 against 27 pops meeting a write, reset_midtraffic 9
against 6, visit_random 2 against 4). The other seeds of these lines
(e2e_s2, e2e_s3, reset_midtraffic_s2, reset_midtraffic_s3, reset_busy,
resync_s2, hint_random_s2, hint_random_s3, trim_random_s2, visit_random_s2
and evt_epoch) pass under the team simulator, with 404 to 1,905 waited
reads and 2 to 28 pops meeting a write each, evt_epoch again without
waited reads. b16_2000 passes under the team simulator with 406,509
transfers, 36% back to back and 33,168 waited reads, but no pop met a
write. The other seeds and b16_2000 were not run under Verilator.
b16_shortest_hints passes. b16_shortest_trim waits up to 20,000 cycles for
its final trim register reads, because a whole patch load with idle gaps
can be queued ahead of them, and then passes. Of the other harness lines,
which now compare PREADY too, droop_latency, sync_cycle_access,
reset_sync_edges, patch_ctrl_apart and patch_ctrl_together pass, and the
rest were not run.

Run times of the affected lines, in seconds, before and after the change,
on the shared machine (load averages from 3 to 40, so differences of a
third are within the noise). The team simulator runs only e2e,
reset_midtraffic and visit_random of these lines in CI, and the others were
not timed under it.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Line
     - Verilator before
     - Verilator after
     - Team simulator before
     - Team simulator after
   * - e2e
     - 72.0
     - 62.1
     - 15.2
     - 19.7
   * - reset_midtraffic
     - 70.0
     - 68.0
     - 35.4
     - 17.3
   * - resync
     - 43.7
     - 38.1
     - not timed
     - not timed
   * - hint_random
     - 67.8
     - 61.0
     - not timed
     - not timed
   * - trim_random
     - 79.5
     - 79.9
     - not timed
     - not timed
   * - visit_random
     - 62.1
     - 63.1
     - 37.2
     - 20.8
   * - evt_burst
     - 7.3
     - 7.5
     - not timed
     - not timed
   * - b16_shortest
     - 337.4
     - 388.9
     - Verilator only
     - Verilator only

b16_shortest took 15% longer, within the noise, while it completed 2.35
million transfers instead of 3.08 million, because its patch loads now
wait in idle gaps too. The Verilator build of ``tb_top`` took 1,376 s
before and 671 s and 1,028 s in two builds after, which shows the spread
of the machine's load.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - e2e, e2e_s2, e2e_s3
     - Random activity, temperature, budget, work pending and droop dips
       with background register traffic, W1C and IRQ_EN writes and
       histogram freeze and clear. e2e_s3 runs PERIOD 6, so cap-only
       boundaries occur.
   * - b16_2000
     - 2,000 consecutive shortest periods with APB traffic, patch loads,
       budget updates and current-limit pulses. Every command is checked at
       B+16.
   * - dr2_budget_edge
     - Budget transfers, shadow writes with COMMIT_REQ pending, and
       COMMIT_REQ writes completing in B-1, B and B+1, twice each. The
       completions are counted per slot and printed, and a slot with none
       fails the test.
   * - dr3_limit_sweep
     - Trip (a forced thermal answer), brake pin and current-limit alert
       first visible in every cycle from B+10 to B+17, checked against the
       model's ceiling in that cycle and counted per slot.
   * - dr4_trip_sweep
     - A raise whose settle acknowledge is held by the regulator and
       released in a chosen cycle, with the trip visible from 3 cycles
       before to 3 after it. The cycle distance is measured and must match.
   * - dr5_emerg_raise
     - Current limit and droop level 3 at 17 points across a P3 to P12 raise
       with a regulator of 16 cycles a step.
   * - dr7_table_commit
     - Table commits while idle with the settled entry moved up, down and to
       a lower ratio, during a raise and during a lowering, then a restore.
       At least five adoptions must be seen.
   * - dr10_brake
     - The brake pin at 13 points of each of six transitions (raise,
       lowering, into and out of P1 and P0). Pin to FLL request is measured
       where the requested ratio is above the brake ratio. It must be
       exactly 3 cycles.
   * - dr13_droop_hold
     - Droop level 1 held from the VID request of a raise, then a lower
       decision that must complete while the droop holds. Trip into P1 and
       brake into P0 during raises must end gated and retained. A regulator
       that echoes the superseded tag 3 cycles after a redirect.
   * - droop_vraise
     - Margins between the normal and guard thresholds from 3 cycles before
       to 3 after the VID request and the settle acknowledge of a raise,
       and during the slew. At least five guard-only crossings must be seen.
   * - work_pend
     - A cluster in P1 with no activity and the cap disabled gets exactly
       P2 at B+16 when work is pending at B, and drops back when it ends.
       Then under a current limit to P1, and under the cap.
   * - cap_floor
     - A low budget with high activity so that the cap binds (reason CAP),
       then a QoS floor above the ceiling (reason FLOOR), the cap disabled
       and enabled again.
   * - limits_rare
     - The throttle and peak limits, a refused commit of an unordered
       table (CFG_ERR) and a silent FLL (LOCK_TMO and retries).
   * - reset_midtraffic, _s2, _s3
     - Six resets in mid-traffic with the regulator mid-slew, each with an
       APB read whose setup phase is the first cycle after reset (it must
       take one wait state), and a full register sweep after the first.
   * - reg_reset
     - Every register against the reset column of the register table and
       against the model, after reset, after writes with random strobes to
       every address, and after a second reset in mid-operation.
   * - status_irq
     - THERM_LOST set by a replacing request and a W1C in the cycle before,
       in and after the set. IRQ_EN set to every bit, then to THERM_LOST
       alone.
   * - status_cfg_err
     - A P-state table with P5 above P6, refused at four period boundaries.
       After a W1C of CFG_ERR, STATUS is read in B, B+1 or B+2, and the bit
       must read 0 in B and 1 from B+1, the cycle in which CFG_ERR is
       stamped.
   * - hist
     - Residency histograms over four phases. With HIST_FREEZE set the three
       group sums must be equal and stable. Clear while frozen, clear meeting
       an increment, and random freeze and clear under traffic.
   * - tel_drop
     - Telemetry never taken for 262 decisions (the counter saturates at
       255 and every TEL_DROP record is checked), then taken half the time.
   * - sat_hist, sat_hist_w1c
     - Start values just below 2^48 - 1 in the three bins that count at P8
       and in one idle bin. The bins saturate and stay there, with HIST_HI
       bit 31, STATUS.HIST_OVF and ``o_irq`` set. Then a W1C while frozen,
       a clear while frozen, a clear while saturated bins count, a carry
       into the high word and a reset. sat_hist_w1c adds a W1C of
       HIST_OVF while saturated bins keep counting, a case the
       specification leaves open (known issue).
   * - sat_evt_drops
     - The drop counter and the count of the next OVERFLOW record start
       just below 0xFFFF while a burst holds the log full. Both saturate,
       the OVERFLOW record carries 0xFFFF, and a second burst leaves the
       total at 0xFFFF while its own OVERFLOW record counts from zero. A
       reset clears the total.
   * - sat_tel_drops
     - The telemetry drop counter starts at 250 with telemetry never taken.
       It stops at 255, the record and every TEL_DROP record carry 255, a
       drop at saturation sets STATUS.TEL_DROP again after a W1C, and a
       reset clears the counter.
   * - lock_tmo_redirect
     - A raise to P12 whose FLL stays silent, with a current-limit pin that
       lowers the command so that REDIRECT falls from two cycles before to
       two after the LOCK_TMO of the raise. REDIRECT must be logged one
       cycle after the lowered command first shows, and LOCK_TMO one cycle
       after the timeout wherever the redirect does not end the wait first.
       In the cycle where they meet, both must be logged and REDIRECT must
       pop first. No drop may be counted.
   * - lock_at_timeout
     - A lock with the current tag one cycle before, in and after the cycle
       in which its wait times out. Before and in that cycle, the raise
       completes with no LOCK_TMO. After, LOCK_TMO is stamped and the late
       lock is ignored.
   * - adopt_at_timeout
     - The lock of a table adoption's ratio drop one cycle before, in and
       after the cycle in which its wait times out, with the same checks
       as lock_at_timeout for LOCK_TMO and TABLE_ADOPT.
   * - redirect_at_done
     - A current limit that lowers the command from two cycles before to
       three after the cycle in which a raise completes. Every change of
       ``o_settled_pstate`` must have its DVFS_DONE record with the new
       P-state, and no drop may be counted.
   * - boot_stale_lock_l186, _l754, _rand
     - The FLL plant with a lock latency L (186, 754, or two draws from 20
       to 1,200 on seed 7) and a regulator of 2 to 4 cycles a step. P3 and
       P4 alternate until the FLL tag is 0, then a raise to P15 requests
       ratio 800 with tag 1 in cycle r, and ``i_rst_n`` is held low for two
       cycles so that the lock of that request (r+2+L) arrives in the
       cycle of the boot's first request, and in a second round one cycle
       later. The test requires the boot request and the old lock in those
       cycles. Its own check compares the plant ratio in every cycle with
       maxratio of the plant rail over the reset table, independent of the
       model.
   * - brake_sweep_raise
     - BRAKE_PSTATE 9 (ratio 500) at PERIOD 1, with plants fixed in time (FLL
       latency 40, 2 cycles a VID step, settle 6). The brake pin rises in
       every cycle from B+12 to the end of a raise from P3 to P11 and is
       held for 30 cycles, and a current-limit pulse takes the cluster back
       to P3 between raises. The pin must meet every distance from 3 cycles
       before to 3 after the raise's settle acknowledge. A check
       independent of the model requires ``o_fll_ratio`` at or below 500 in
       every cycle whose third cycle before had the pin high.
   * - brake_sweep_adopt
     - The plants and the check of brake_sweep_raise, with the pin in every
       cycle from B-2 to B+52 of commits that move the settled P11 between
       ratios 600 and 640 (above the brake ratio) and the settled P8
       between 450 and 480 (below it), 220 adoptions in all. An adoption
       never requests a ratio above the one in force, so this line also
       passed on the design before the brake hold and cannot show that fault.
   * - brake_sweep_boot
     - The pin held through a reset and rising within four cycles of every
       boot step, with the check at the reset brake ratio (P2, 150). No boot
       request can exceed that ratio, so the test checks the model and the
       pin rule through the boot but cannot show a brake fault there.
   * - parity_crc
     - A patch whose entries at settled P2 fail parity, so that every period
       boundary logs PARITY in B+9, and a check of a patch with a wrong CRC
       armed so that CRC_FAIL falls due in B+8, B+9 (twice) and B+10. Due in
       B+9, it must be stamped B+10 and pop after PARITY, and a STATUS read
       in B+10 must show PARITY_ERR without CRC_ERR. Marked as a known
       failure: the design sets STATUS.CRC_ERR one cycle before CRC_FAIL is
       stamped, so the read in B+10 returns it set. In a local run without
       that read, every record matched the model.
   * - parity_fallback
     - A patch with parity faults switched on a boundary, a patch with a bad
       CRC (fallback), a revert, a cancelled check and a good patch, with
       PATCH_STATUS polled throughout.
   * - patch_arm_locked
     - PATCH_CTRL writes that hold ARM together with CANCEL, REVERT,
       ADDR_RST or all of them, while a check runs and while its switch is
       pending. Each must give PSLVERR and change nothing, so the check goes
       on, the switch lands at its boundary and PATCH_ADDR keeps its value.
       ADDR_RST alone is accepted while locked. Once unlocked, ARM with
       CANCEL starts a check.
   * - patch_crc_a263
     - Four CRC-only checks in which PATCH_CRC is replaced in A+262 or
       A+263, from a wrong value to the right one and the other way. The
       write of A+262 decides the result and the write of A+263 does not.
   * - quant_hyst
     - Fixed activity that moves U10 inside and across the first two
       utilization edges and their hysteresis, with temperature and budget
       moving across theirs. U10 is printed per step.
   * - evt_burst, evt_epoch
     - A sync every cycle, a droop level change every cycle and a limit
       rising every cycle for 300 cycles, twice. The FIFO must be full, the
       drop counter non-zero and EVT_OVF set. The log is then drained with
       every record, the OVERFLOW records and the counts compared. The
       first 200 records go in bursts of one to four pops, half of them
       back to back (see "Bus traffic"). evt_epoch starts the global time
       below a 2^40 boundary.
   * - evt_pop_full
     - Three rounds of a full log read back to back or with gaps of up to
       four cycles while syncs, droop level changes and limits raise events,
       so that freed slots meet full pending queues, and a fourth round with
       syncs alone and back-to-back reads from an empty log, so that every
       write after a pop meets the record fetch. EVT_COUNT is read during
       the reads and ``o_irq`` is enabled on EVT_OVF.
   * - stale_sensor
     - A thermal sensor silent for four periods under a QoS floor of P8, so
       the STALE limit must become active and lower the command.
   * - est_commit
     - Weights, EWMA shifts and EWMA coefficients committed by a restarting
       sync in the cycle before, in and after the first cycle of a window.
       A window must use the configuration visible in the first cycle of
       the next one.
   * - ewma_tau, ewma_tau_1ms
     - The EWMA time constants, measured from register reads alone (see
       "EWMA time constants").
   * - resync
     - Syncs on a full boundary, on a plain grid step, in B+1 to B+15, in
       B+16 and off the grid.
   * - resync_parity
     - A patch that fails parity at settled P2, so that every period
       boundary logs PARITY in B+9, and restarting syncs S' in B+1, B+8,
       B+9, B+10 and B+15. The PARITY record of B must be missing for B+1
       and B+8 and present for the others, and S' logs its own in S'+9.
   * - borrow_lend_one
     - The instance lends on one REQ at a time: GRANT of min(R, S) at T-48
       with S from A, P10, P100, LEND_MARGIN and LEND_MAX of T-66, with S
       at LEND_MAX, below R and 0, and 0 to 4 extra link stages. Lease
       registers and E are read at T+1.
   * - borrow_lend_two
     - REQs on both sides get min(R, floor(S/2)) each, with S even and odd.
       Then the instance is capped and asks, and a REQ it receives in the
       same exchange is accepted and left unanswered.
   * - borrow_ask
     - A capped instance sends REQ of R at T-64 on both sides. GRANTs at
       T-48 and T-34, one above R, give G_in and E = A + G_in. Then the cap
       is lifted and a wide BORROW_HYST keeps a loan in use asking, until
       a narrow one stops it.
   * - borrow_windows
     - REQs at T-65, T-64, T-50 and T-49 and GRANTs at T-49, T-48, T-34 and
       T-33, wrong tags, second messages, a disabled side and a GRANT to a
       lender. LINK_DROPS is read before and at c+2, LINK_ERR is logged once
       per run and again after a clean exchange, with STATUS bit 13 and
       ``o_irq``.
   * - borrow_first_cycle
     - Link messages in the last two cycles of a reset, lost without a
       count, and in the first and second cycle after it, counted from the
       third, then an instance aligned by FREE_START that sends
       nothing and drops REQs until its first sync, and lends after it.
   * - borrow_tag_sync
     - Tags 1, 2, 3, 0, 1 after a sync, a wrong tag on the other side each
       time, and the count restarting at a sync on a cap tick.
   * - borrow_resync
     - PERIOD 3 so that a cap tick can restart. Restarting syncs at T-58,
       T-40, T-1 and at T itself end the lease in force, start none, and
       drop the late messages of the abandoned exchange.
   * - borrow_commit
     - PERIOD 1. A commit at the tick that starts a lease leaves the lease
       as agreed and applies from the next exchange. Transfers inside a
       lease change E at the next grid step, with E clamped at 0 when A is
       below G_out.
   * - borrow_b5
     - A lender whose mailbox was never written, one with CAP_CFG.EN clear
       and one with LEND_EN clear all grant 0, and one with a written budget
       grants R.
   * - borrow_lease_evt
     - Lease flags that start, change amount, add a side, lose a side and
       end, then a lender with S below R whose G_out moves at every tick
       without a LEASE record.
   * - borrow_off
     - BORROW_CFG at 0 with random REQs and GRANTs on both links every few
       cycles, budget updates and register traffic. ``o_link`` stays 0, E
       equals A, every message is counted as a drop and LINK_ERR is logged
       once per side.

Borrowing tests in tb_top
-------------------------

The borrowing tests (``dv/tb/tb_borrow.svh`` and ``tb_borrow_tests.svh``)
play both neighbours. A script places a REQ or GRANT with a tag and amount
in a cycle counted from the next cap tick, plus 0 to 4 cycles for extra
link stages, and an automatic lender can answer every REQ the instance
sends. Besides the model compare, a link checker in the testbench keeps
its own copy of the exchange rules of the interface specification for one
instance: alignment and the tag count, the values sampled at T-66 (the
estimator powers come from POWER_10US and POWER_100US read between T-336
and T-66, where they hold), the windows, drops and LINK_ERR flags, the
lease and E. It compares ``o_link`` in every cycle, every read of
BUDGET_EFF, LEASE_W, LEASE_E and LINK_DROPS (read at random in the
background), the borrowing fields of every telemetry record, and at the end
of the test the LEASE and LINK_ERR records with their full timestamps. The
checker reads the command reason from ``o_cmd_reason`` and the allocation
from the mailbox port, both of which the model compare covers.

Issue hint tests in tb_top
--------------------------

The hint tests (``dv/tb/tb_hint.svh`` and ``tb_hint_tests.svh``) drive
``i_issue_hint`` at falling edges. Besides single hints and streams drawn
at random, an engine model presents a level hint for one step. With lead
L it shows lead L, counts it down in every cycle that passes for the
engine and drops valid in the cycle after the issue, which is the first
cycle with lead 0 that passes. A cycle passes when ``o_pre_stretch`` and
``o_droop_stretch`` are both low, and while either is high every second
cycle passes, as for a stretch that doubles the cluster period. With
following switched off every cycle passes.

Every cycle is compared with the model as in the other tests. The directed
tests also check values worked out from the stimulus alone:

- the exact cycles of ``o_pre_stretch``, from the hint cycle, lead, PRE and
  HOLD (and, for a level hint, from the issue cycle that the engine model
  reports);
- counter values, read with HINT_FREEZE set, from the number of hints and
  their expected outcomes, the refusals judged from the port values of the
  cycle after each hint as recorded by the testbench;
- AL and DUTY_MAX in HINT_STATUS at chosen cycles;
- the number and data of HINT_CLIP records and the LIMIT_ON record of a
  trip, counted as the log is drained;
- the crossing cycle of each droop dip, taken from the margin codes, and
  ``o_droop_stretch`` and ``o_droop_throttle`` exactly 2 and 3 cycles after
  it.

Unless a test says otherwise it runs at PERIOD 1, writes HINT_CFG and
HINT_DUTY, commits them and starts once the DUTY_MAX is in force.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - What it drives
     - What it checks
   * - hint_exact
     - Single hints with leads 24, 31, 5 and 3 under PRE/HOLD 8/8, 0/1 and
       15/32 (the last with STEP_MIN 15 and a full-array step)
     - each window exactly, from max(I - PRE, h + 3) to I + HOLD - 1, and
       VALID, TAKEN and PRE_CYCLES
   * - hint_level
     - Level hints from the engine model: lead 20 not following the
       stretch, lead 20 following its own pre-stretch, lead 31 slowed by a
       droop stretch, and lead 12 started inside an earlier hint's window
     - the stretch from the first window cycle to HOLD - 1 cycles after the
       real issue and low after it, a later issue when followed, one TAKEN
       and 20 ABSORBED without following, VALID over all
   * - hint_late
     - Leads 0, 1 and 2 under HOLD 1 to 4
     - late exactly when lead + HOLD <= 3, otherwise the window from h + 3,
       and the LATE and TAKEN counts
   * - hint_every
     - A hint in every cycle for 12,000 cycles with random steps, random
       leads, counting leads and held leads, DUTY_MAX 80, background
       reads of the hint registers
     - VALID 12,000 and STEP equal to the hints with a step below 8
   * - hint_overlap
     - Overlapping, absorbed and adjacent windows in one allowance window,
       then three launches of one step hinted in every cycle (review row
       H-3)
     - one joined stretch, AL 27 of 64 after 37 charged cycles, TAKEN,
       ABSORBED and PRE_CYCLES, then 3 taken, 60 absorbed and none clipped
   * - hint_clip
     - DUTY_MAX 40: two windows taken, one clipped, one of exactly the 8
       cycles left; three clipping windows in a row; a clean window; a
       clipping window again
     - STATUS.HINT_CLIP and ``o_irq``, one HINT_CLIP record with data 1,
       one for the run of three, one with data 8 for the last
   * - hint_flood
     - PERIOD 4, DUTY_MAX 80, a hint with a random lead in every cycle for
       400,000 cycles (1 ms), then a temperature above TRIP_TEMP (H-6)
     - one HINT_CLIP record, no dropped event, the trip's LIMIT_ON record
       in the log
   * - hint_allow_edge
     - Windows of 10 cycles under DUTY_MAX 30, with hints charged in the
       last and the first cycle of an allowance window, once with AL 10
       and once with AL 0 left, then the same two charges under DUTY_MAX 5
     - HINT_STATUS read in those cycles (AL 10, then AL 30), taken and
       clipped exactly as the allowance of the charge cycle allows, and a
       single HINT_CLIP record with data 1 for the two clips
   * - hint_duty
     - DUTY_MAX 200 lowered to 40 and 40 raised to 300 by commits in mid
       allowance window, with 32-cycle windows charged before and after
       the commit (H-2), then commits placed by restarting syncs in the
       last and in the first cycle of an allowance window
     - AL and DUTY_MAX in force unchanged until the next window start,
       then the new DUTY_MAX, and the clip after the raise. A commit in the
       last cycle is in force from the next cycle, one in the first cycle
       only from the window after
   * - hint_refuse
     - Steps 7 and 8 against STEP_MIN 8, hints under a VMAX limit at P8
       with PSTATE_MIN 9, hints at P1, and a hint in every cycle while the
       cluster is ungated
     - STEP, PSTATE and GATED counts, each hint judged by ``o_clk_gate``
       of the cycle after it
   * - hint_raise
     - A raise from P3 to P12 with a regulator of 16 cycles a step and
       PSTATE_MIN 8, a hint every 25 cycles (H-8)
     - hints refused before the raise and passed while the settled P-state
       is below 8 and the command is 12, at least 5 of those
   * - hint_commit
     - A commit clearing HINT_EN while a window runs, hints in B - 1 and B,
       then a commit setting it with PRE 0 and HOLD 4
     - the scheduled stretch runs out, the hint of B - 1 is judged with the
       old setting and that of B with the new, VALID and TAKEN
   * - hint_reset
     - Resets in mid-window, once with the hint held through the reset and
       its first cycles after, an APB read of HINT_STATUS in the first
       cycle after reset
     - ``o_pre_stretch`` low from the second reset cycle on and not
       resumed, every hint counter 0 after the reset, hints counted again
       after the next configuration
   * - hint_droop
     - Level-2 margin dips placed so that the droop entry falls in the
       first, second, middle and last cycles of a pre-stretch and just
       after it
     - the droop outputs 2 and 3 cycles after each crossing, DROOP_PRE and
       DROOP_BARE by where each entry fell
   * - hint_sat
     - Start values deposited near 2^48 - 1 (H-9), HINT_OVF enabled in
       IRQ_EN, a W1C while saturated counters count, a second counter
       saturating, freeze, a clear while frozen, a clear in the cycle an
       overflow bit would rise, a reset
     - saturation, overflow bits, the carry into the high word,
       STATUS.HINT_OVF and ``o_irq``, the status bit set only by an
       overflow bit that rises and is not cleared in that cycle
   * - hint_random, _s2, _s3
     - 14 rounds of random HINT_CFG and HINT_DUTY commits, hint streams,
       level hints, droop dips, gating to P1 and back, resets with a hint
       held through them, register traffic with hint freeze and clear
     - the model compare and the allowance bound

Review rows H-1 to H-9 are covered by hint_level (H-1), hint_duty (H-2),
hint_overlap (H-3), hint_late (H-4), hint_exact with a full-array step
under STEP_MIN 15 (H-5, the batch launch is the harness's), hint_flood
(H-6), hint_raise (H-8) and hint_sat (H-9). H-7 is a formal run.

Where the specification is open, the model and the tests take these
readings:

- A clipped hint counts toward the allowance window of the cycle in which
  it is charged (h + 2), which is also the window whose AL it met.
  hint_allow_edge checks this at both edges of a window.
- HINT_CLEAR written while HINT_FREEZE is set clears the counters, as
  HIST_CLEAR does for the histograms.
- An overflow bit that a HINT_CLEAR of the same cycle zeroes never rose, so
  it does not set STATUS.HINT_OVF.

Results
~~~~~~~

The hint tests were run with ``python3 tools/run_tests.py --filter
'^(hint_.*|model_selftest|reg_reset|dr7_table_commit)$'`` under the team
simulator and under Verilator. Every hint test passes in both simulators.
There was no mismatch with the model in any of them, and the allowance
bound held in every allowance window. The figures below are from the team
simulator. Under Verilator the random draws differ, so the cycle counts
differ slightly.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Test
     - Cycles compared
     - Cycles with o_pre_stretch high
     - Register reads compared
   * - hint_exact
     - 10,493
     - 214
     - 143
   * - hint_level
     - 6,885
     - 121
     - 121
   * - hint_late
     - 10,990
     - 10
     - 165
   * - hint_every
     - 18,443
     - 2,409
     - 629
   * - hint_overlap
     - 6,477
     - 85
     - 122
   * - hint_clip
     - 10,045
     - 168
     - 101
   * - hint_flood
     - 410,267
     - 79,447
     - 78
   * - hint_allow_edge
     - 10,324
     - 70
     - 123
   * - hint_duty
     - 11,087
     - 192
     - 128
   * - hint_refuse
     - 12,990
     - 52
     - 143
   * - hint_raise
     - 10,623
     - 1,776
     - 98
   * - hint_commit
     - 9,824
     - 60
     - 121
   * - hint_reset
     - 17,276
     - 77
     - 145
   * - hint_droop
     - 8,694
     - 282
     - 99
   * - hint_sat
     - 11,693
     - 98
     - 123
   * - hint_random
     - 85,709
     - 12,749
     - 10,272
   * - hint_random_s2
     - 78,913
     - 18,290
     - 9,457
   * - hint_random_s3
     - 81,038
     - 9,954
     - 9,620

With the hint files in place, every tb_top test and the model self-test
(70 runs) passed under the team simulator. Under Verilator
dr7_table_commit then failed on an event-log comparison that did not
involve hints, from the sequencer windows of the model of that time. With
the exact sequencer and event-log model every tb_top test passes under
both simulators in ``make test``.

Cap registers and mode changes in tb_top
----------------------------------------

The cap tests (``dv/tb/tb_cap_tests.svh``) run the cap under a binding
budget through EN changes, configuration commits, resyncs and resets, and
read CAP_STATE and POWER_BOX around the cycles their values change
(interface specification, "Cap controller", "Estimator" and "Where
requests meet"). Every cycle is compared with the model as in the other
tests, APB reads included. The plant is deterministic: 64 events a cycle
with work pending throughout and a constant temperature, so that the
power of a window depends on the settled P-state alone (about 2832, 3117, 3417, 3734 and 4067 mW at P2 to
P6 with the reset table), and POLICY_MIN 15, so that the ceiling sets the
command at every tick. Budgets are drawn between the powers of two
P-states at 20 to 80% of the step, and the reset gains are used. CAP_STATE,
LIVE and POWER_BOX are read at B+24 of every sampled tick, and CAP_STATE,
POWER_BOX, CAP_CFG, CAP_GAIN, LIVE and POWER_100US at random in the
background.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - cap_en_toggle
     - EN cleared at a commit three times under the cap, for 5, 9 and 13
       ticks: the ceiling reads 15, CAP_STATE and the model's correction I
       hold; EN is then set again for 12 ticks.
   * - cap_resync
     - Restarting syncs at B+1, B+2, B+8, B+14 and B+15 of a cap tick
       (the tick is abandoned) and at B+16, B+500 and B+3999.
   * - cap_cfg_commit
     - Six commits at a cap tick of CAP_CFG and CAP_GAIN together, with
       ESHIFT 3, 4 and 5, EN clear, a KP of 0 and other gains. Two of the
       writes set every reserved bit of CAP_CFG, and every write must read
       back with the reserved bits 0.
   * - cap_reset, _1c
     - Three resets of two to four cycles (_1c: of one cycle) under the
       cap, each with a read of CAP_STATE or POWER_BOX whose setup phase is
       the first cycle after reset. CAP_STATE reads 0x00F, POWER_BOX 0 and
       CAP_CFG 0x081, and the cap binds again after a new budget.
   * - cap_regs
     - CAP_STATE read at B+12 and B+16, or B+15 and B+19 (the last cycle of
       the old value and the first of the new), with budget steps between
       pairs so that lo moves at some ticks, and POWER_BOX read 4 and
       0, or 1 cycle before and 3 after S0+400(k+1)+72 of a block end, on
       12 ticks. Then resets of 2, 3 and 1 cycles with a read of CAP_STATE,
       POWER_BOX or CAP_CFG in the first cycle after reset.

reg_reset checks the reset values 0x081 of CAP_CFG, 0x66662000 of CAP_GAIN,
0x13963 of EST_K, 0xA306C2E5 of EST_EWMA0, 0xC2E58302 of EST_EWMA1, 0 of
POWER_BOX and 0x00F of CAP_STATE.

In the run of ``make test TEST_SET=all TEST_SIMS=verilator`` on commit
214ec03, the six cap tests above, cap_floor, the tb_top borrowing lines and
every harness line passed (68 runs). Under Verilator the cap tests above
took 66 to 207 s each. reg_reset, with the reset values above, and
model_selftest pass under both simulators in ``make test``.

Finding on the boxcar
~~~~~~~~~~~~~~~~~~~~~

On the first merge of the RTL, the assertion ``a_result_at_72`` of
``alb_est_box`` failed whenever ``i_rst_n`` was low for exactly one cycle
while P100B was not 0, in both simulators. P100B itself was right: it read 0
from the first cycle after reset in the model, at the port and through
POWER_BOX, as the specification requires, and the model compare passed. The
assertion counted the clear at reset as a change outside a block end.
Resets of two cycles or more passed. It was met by est_boxcar_reset1 and the
one-cycle variant of the cap reset test (now cap_reset_1c), which make such
resets on purpose, and by the released
runs reset_midtraffic, reset_midtraffic_s3, reset_busy, hint_random and
hint_random_s3, whose random resets of one cycle met a non-zero P100B. The
assertion was corrected on the RTL branch, and all seven runs pass; the two
one-cycle runs stay in the manifests.

EWMA time constants in tb_top
-----------------------------

The lines ewma_tau and ewma_tau_1ms (``dv/tb/tb_ewma_tests.svh``) measure
the time constants of P10, P100, P1ms and U10 from register reads alone,
beside the model compare of every tb_top test. QOS_FLOOR 8 and a VMAX of
140 hold the command at P8, the sensor answers 800 and every counter
counts the same number of events per cycle, so P1us is constant between
load steps (2,846 mW at 32 events a cycle and 20,269 mW at 320). The test
reads POWER_1US, POWER_10US, POWER_100US, POWER_1MS and UTIL 80 cycles
after the end of every window.

The load steps from 32 to 320 events a cycle ten cycles before window s,
so that window s is the first one with the new load in every cycle. For
each output y with input x (P1us, or a quarter of the events of a window
for U10) the test finds the first n for which the reading after window
s - 1 + n has covered 1 - 1/e of the distance from the reading after
window s - 1 to x. A first-order response covers that fraction after the
same number of windows from any starting state, so the averages need not
have settled before the step. At the reset coefficients the exact EWMA is
within 0.1 mW of the target in the window nearest its time constant, and
the outputs are truncated to 1 mW, so the crossing can come one window
late. We check:

- P10 and U10 within 9 to 11 windows and P100 within 99 to 101, after the
  first step;
- P1ms within 990 to 1,010 windows in ewma_tau_1ms, which runs 1,016
  windows past the step. ewma_tau runs 211 windows and fits the time
  constant -211 / ln(1 - f) to the fraction f covered, which must lie
  within 990 to 1,010;
- the reset values of EST_K, EST_EWMA0 and EST_EWMA1, a write of all ones
  to EST_EWMA0 and of 0 to EST_EWMA1 read back whole, and the reset values
  written again before any commit;
- M = 0 for all four, committed at a boundary five windows after the load
  falls back to 32 events a cycle. Each output must move in the window
  before the boundary and hold in the 21 windows from it;
- a committed M_p10 of 25570 (19.9999 windows) with the other coefficients
  at reset, and a second step to 320 events a cycle. The P10 crossing must
  lie within one window of the window in which the exact EWMA of that M
  crosses (20), and U10 within 9 to 11.

Results
~~~~~~~

With ``make test TEST_SET=all TESTS='^ewma_tau'`` under the team simulator on this
tree both lines passed with no mismatch against the model. On the tree
before the coefficients (shifts only, EST_K reset 0x13A63) both failed, as
they must: the reset values and the coefficient write were wrong, M = 0 did
not hold P1ms and U10, and the model compare failed from the first cap
decision on. The figures are the window of the crossing.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Output
     - Expected
     - This tree
     - Shifts only
     - Exact EWMA
   * - P10
     - 9 to 11
     - 11
     - 8
     - 10
   * - P100
     - 99 to 101
     - 100
     - 64
     - 101
   * - P1ms (ewma_tau_1ms)
     - 990 to 1,010
     - 1,001
     - not within 1,016
     - 1,000
   * - P1ms fitted (ewma_tau)
     - 990 to 1,010
     - 1,000.0
     - 1,023.7
     - 999.99
   * - U10
     - 9 to 11
     - 10
     - 8
     - 10
   * - P10 at M_p10 25570
     - 19 to 21
     - 21
     - 8
     - 20

ewma_tau runs 141,964 cycles and ewma_tau_1ms 465,962. Under the team
simulator they took 7.5 s and 10.9 s of wall-clock time each, the compile
included, so both run in CI under it. ewma_tau_1ms carries
``verilator-at-release``, because it reaches the RTL lines of ewma_tau
over three times as many cycles. Neither line was timed under Verilator.

Predicted-power cap law in tb_top
---------------------------------

The tests of ``dv/tb/tb_pred_tests.svh`` run the cap law of "Power
prediction" and "Cap controller" in the interface specification, compared
with the model in every cycle as every tb_top test is. Their load follows
the cluster clock: a cycle carries 12 events (13 or 14 after a load step)
for every 50 of the FLL ratio of the model's settled P-state, and none
with the clock gated. The activity per core cycle is then the same at
every P-state, and the prediction is exact up to its rounding. The ratio
is taken from the model, so that a design that strays from it still sees
the load that the case was written for. The last part of
pred_c1_cut_raise adds 24 events a cycle that do not follow the clock,
which biases the prediction. The temperature is constant (800 from the
sensor), PERIOD is 4, POLICY_MIN is 15 so that the ceiling sets the
command, and the reset gains are used unless a test says otherwise.
Budgets are placed at a share of the step between two entries of the
model's table, which is stimulus only.

Work is pending (``i_work_pend`` high) whenever the load runs, so every
steady window of the lines from pred_c1_cut_raise to pred_live_resync is
used. Those lines start once the model reports that a window has entered
the activity, so their budgets are placed on a learned table and not on
the one formed from ACT_INIT. The C-1 and C-2 lines hold CAP_CFG.EN clear
from the tick at S0+4000 until the windows predicted from ACT_INIT have
left the boxcar (the block of window 8 leaves it at window 108), because
those windows put a prediction error of their own into PPB and I would
otherwise start from about 2% of E. In pred_c4_resync_forming and
pred_adopt_move the load steps 2,250 cycles before the window end, in the
window that enters the activity there D = 5 windows later.

The lines of review rows I-1 to I-4, M-1 and M-2 drive ``i_work_pend``
from a profile of the testbench. While no work is pending the load is 1
event per 50 of ratio and the events that do not follow the clock stop.
The profiles are:

- dips: work pending low for 1 to 12 cycles at a drawn point of every
  window, with the events at the idle load in those cycles;
- bubbles: one idle window in every ten, with work pending low from 4
  cycles before the window to 4 cycles after it;
- phases: a drain in which work stays pending while the load falls
  linearly to the idle load, an idle span, and a launch at a given load.

The cap's error e is the block error EB, the error of the latest block
alone, so a transient error enters I at one tick. The activity enters per
group of ten windows, a group needs GROUP_MIN = 3 windows of one state,
and the reset gains are KP 8192 and KI 26214. The lines of review rows
G-1 to G-3 (``dv/tb/tb_load_tests.svh``) give every event counter L x
ratio / 800 events a cycle on average, with the ratio of the model's
settled P-state, so L 15 fills the counters at a ratio of 800. A gap holds work pending low with no events, and starts 20 cycles
or more into its window. Budgets are placed at a share of PRED(lo) to
PRED(lo + 1) as the design shows them. From 300 us after the last step to
450 us, these lines require the mean of POWER_1US over the latest 100
windows within 3% of the budget at every window end, and a command span
of at most one P-state in every 100 us block, beside the checks of the
cap ticks below. Their phases before the step are 300 us, where the
harness lines of the same loads hold them for 500 us.

The tests read the model's age of every state at mid-window to count the
window ends at which a state below FRESH went to FRESH + 1, which only the
band (or a reset) does, and print the count as band ends.

At every cap tick B that a test samples, it reads CAP_STATE in B+16, then
CAP_CORR, LIVE, BUDGET_EFF and POWER_BOX, and all sixteen PRED registers
in a span that holds no table move, before B or after B+16. The model
checks every read. The testbench also checks, from the specification
alone:

- the ceiling in LIVE is 15 while CAP_CFG.EN is clear or the valid bit is
  0, and 15 with n = 0 when lo is 15. Otherwise it is lo + 1 exactly when
  the position before the tick, (j - 1) mod 10, is below n;
- I lies within plus or minus floor(E / 8) x 2^8;
- lo and n formed from the PRED values, BUDGET_EFF, the new I and the
  proportional term (E' = E + floor((I + pterm) / 2^8), the highest q with
  PP[q] <= E', then the ten compares) equal CAP_STATE. EB is not visible
  at the ports, so with KP set the test recovers e from the step of I
  since the tick before, which fixes it for KI of 256 and more. A step
  that no error gives fails, and the check is skipped where the step is
  unknown (the tick before was not read, or I sits at its clamp);
- where a test asks for it, POWER_BOX lies within 3% of E at every tick
  from the 31st after a budget step (300 us), and I within 2% of E. With an
  exact prediction I has nothing to remove, so a larger I would show an
  integrator of some other error.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it covers
   * - pred_c1_cut_raise
     - Review row C-1. From the reset budget (lo 15), a cut into P3/P4 at
       30% of the step and a raise into P6/P7 at 60%, for 33 ticks each
       with the 3% and 2% checks, then 20 ticks of a cut into P2/P3 with
       the biased load and KP 3277 (0.05). EN is clear from S0+4000 to
       S0+44000, as described above.
   * - pred_c2_vmax_lo, pred_c2_floor_hi, pred_c2_prop_lo
     - Review row C-2. The budget 40% into P3/P4 with the command held for
       25 ticks at lo by the Vmax limit (VMAX 115), at hi by QOS_FLOOR 4,
       or at lo by the proposal (POLICY_MIN 3 and every utilization edge at
       0xFFFF, so the policy lowers). At least one tick must find the
       pattern overridden. The hold then ends with a budget step (a raise
       into P5/P6, a cut into P2/P3 and a raise into P6/P7), and 36 ticks
       follow with the 3% check. I stays within 2% of E throughout. EN is
       clear from S0+4000 to S0+44000, as described above.
   * - pred_c3_early_budget, pred_c3_early_budget_floor1
     - Review row C-3. A budget of 250 mW (below PP[1]), POLICY_CFG, and
       QOS_FLOOR 0 or 1 with COMMIT_REQ, all written before the first sync,
       so that S0 commits them. Until the first table every tick reads the
       valid bit 0, ceiling 15, lo 15, n, j and I 0, and a command of P2 or
       above. Then 8 ticks at the low budget, in which lo must reach 0 and
       the command stays at or above the floor, and a raise into P3/P4 for
       34 ticks. The same follows a reset of one to four cycles in
       mid-pattern, with CAP_STATE read in the first cycle after it and the
       budget and configuration written again before the realigning sync.
   * - pred_c4_resync_forming
     - Review row C-4. Nine restarting syncs at S0+400(k+1)+d for d = 0,
       1, 2, 72, 191, 192, 190, 100 and one drawn from 3 to 189, each after
       a load step (12 to 14 events per 50 of ratio, or back) 2,250 cycles
       before the window end, in the window that enters the activity there,
       so that the table moved at +191 differs from the one before. The
       tick at the sync must read the old table whole for d up to 191 and
       the new one for 192 (through the check of lo and n), and j reads 1
       after it. Five ticks follow each sync.
   * - pred_en_toggle
     - EN cleared at a commit three times, for 4, 6 and 8 ticks. The
       ceiling is 15, CAP_STATE and CAP_CORR hold, and a load and budget
       step while EN is clear must change the PRED table. The first tick
       with EN set again must step j from the held value.
   * - pred_trim
     - Trims enabled under the cap (TRIM_CLEAN 2, TRIM_BLANK 1, hold-off 4)
       until the trims in force at P3 and P4 add up to four steps or more,
       then TRIM_CLEAR. The table takes the corrected factors (through the
       PRED reads).
   * - pred_adopt
     - Four table adoptions under a cap in P5/P6, the ratio of P5 moved
       between 300 and 290. Right after TABLE_ADOPT, CAP_STATE reads the
       valid bit 0 and PRED(5) its old value. The test requires one
       adoption stamped inside the forming of a table (the first, with the
       ticks on the window grid) and one outside it (after a resync 250
       cycles past a window end). After the third a
       restarting sync puts a cap tick inside the time without a table:
       ceiling 15, lo, n and I held, and j 0.
   * - pred_reset
     - Four resets in mid-pattern (n of 1 to 9), of one to four cycles,
       with CAP_STATE, CAP_CORR or a PRED register read in the first cycle
       after reset. CAP_STATE must read 0x00F, CAP_CORR and every PRED 0,
       and CAP_CFG, CAP_GAIN and EST_K their reset values.
   * - pred_regs
     - CAP_STATE or CAP_CORR read at B+15 and B+18, or B+12 and B+16, and a
       PRED register at S0+400(k+1)+191 and +194, or +189 and +192, on ten
       ticks with k_act 3. Writes to CAP_CORR, CAP_STATE and PRED (PSLVERR),
       CAP_CFG and EST_K written with all ones (they read back 0xF1 and
       0xFFFFF), and reads in the first cycle after reset.
   * - pred_clamps
     - The weights raised sixteenfold and the activity frozen with k_act 15
       while the load drops to 1 and then rises to 14 events per 50 of
       ratio, so that e passes the 16-bit error range both ways.
       I must sit at +floor(E / 8) x 2^8 after the drop and at the negative
       clamp after the rise. Then KP 32767 at ESHIFT 0 must take E' below
       zero, so that at least one tick reads lo 0 and n 0 with a valid
       table. The line covers the three clamps of alb_cap that no other
       test reaches, and it runs under Verilator in CI and under the team
       simulator at release.
   * - pred_adopt_move
     - Eight table adoptions with TABLE_ADOPT stamped at S0+400(k+1)+190,
       +191, +192 and +193, twice each. A restarting sync places the next
       cap tick B so that the commit at B, with the sequencer idle, stamps
       the adoption in B+4 at the wanted offset, and the load steps 2,250
       cycles before the window end, in the window that enters the activity
       there, so that the table formed there differs from the one in use.
       The ratio of P15 alternates between 800 and 790, so no ratio drop
       delays the adoption. CAP_STATE is read in the
       cycle before the stamp (valid bit 1) or in the stamp cycle (valid
       bit 0), and PRED after it. For stamps up to +192 all sixteen PRED
       values must equal those read before the window end, and for +193 at
       least one must differ. Three cap ticks follow each adoption once
       the valid bit is 1 again.
   * - pred_live_ceiling
     - LIVE read at every third cycle from B to B+17 of a cap tick, the
       start rotating over three ticks, so that every cycle of the span is
       read. Each tick also reads LIVE at B-3 and B+20, which tell whether
       the ceiling moved and which way. Thirty ticks of a P3/P4 pattern,
       six budget steps between P2/P3 and P7/P8, and six commits that clear
       and set CAP_CFG.EN in turn. The test requires a read in each of the
       18 cycles for a cut and a raise of the ceiling by the law, and for a
       commit that clears EN and one that sets it.
   * - pred_live_resync, pred_live_resync_late
     - Twelve cap ticks that move the ceiling (budgets alternating between
       P2/P3 and P7/P8), each followed by a restarting sync S' at B+1, +3,
       +5 or +9, or with +LATE at B+10, +11, +12 or +15. LIVE is read at
       every third cycle from B-3 to S'+20, starting one cycle later every
       four ticks. The first line covers a tick cut before its ceiling
       shows, the second one that shows its ceiling until the sync and the
       old one from the sync on. The second line first found the
       specification and the model showing the tick's ceiling up to B+15,
       where the design returns to the old one in the sync's cycle. The
       abandoned tick's ceiling then stands for nothing, so the
       specification and the model were changed to the design's behaviour.
       The model answers a read before it takes the inputs of the read's
       cycle, so it cannot see a sync in that cycle. tb_top therefore does
       not compare the ceiling field of LIVE in a read cycle that carries
       the sync, and prints the number of such reads at the end of the
       test (see ``doc/known_issues.rst``).
   * - pred_i1_dips
     - Review row I-1. The dips profile at 12 events per 50 of ratio with
       the budget in P3/P4, then load steps to 14 and to 9. Eleven ticks
       after each step, PP[lo] must have moved by 5% or more the way of the
       step, so windows with a dip are learned. A budget step into P4/P5
       follows with 35 ticks and the 3% check.
   * - pred_i1_bubbles
     - Review row I-1. The bubbles profile (a 1 us gap every 10 us) after a
       budget step into P3/P4 and after a load step from 12 to 14, 36
       ticks each with the 3% check. Idle windows enter PPB with their
       prediction, so I must learn the cost of the bubbles.
   * - pred_i2_drain
     - Review row I-2. Four phases with drains of 400, 1,000 and 1,600
       cycles and one drawn from 400 to 1,600, each ending in an idle gap of
       20, 40, 60 or 150 us that starts at a window end or a drawn cycle
       after it, then a launch at the same load. At the last tick before
       each launch every PP[q] of P2 to P15 must be within 2% of the table
       before the drain, so no drain window entered. After 150 us no state
       is fresh and every state takes the single activity. Eight ticks
       follow each launch, and 35 with the 3% check follow the last.
   * - pred_i3_boot
     - Review row I-3. Four boots with no work pending, the configuration
       written before the sync that S0 commits. After power-up with
       ACT_INIT at its reset value, the tick at S0 reads the valid bit 0
       and every later idle tick 1, and the budget is placed in P3/P4 of
       that table. The launch is then followed by 37 ticks with the
       ceiling below 15 and the 3% check, with ACT_INIT 0 committed after
       the 12th, which must leave the table forming. A reset with ACT_INIT 0
       must give the valid bit 0, ceiling 15 and every PRED 0 while idle.
       ACT_INIT 48,000 committed while idle must give exactly the table of
       the power-up, and 0 committed again must leave it unchanged. A reset
       with ACT_INIT 24,000, then 96,000 committed while idle, gives a third
       and a fourth table: for P2 to P15 PP(96,000) - PP(48,000) must equal
       twice PP(48,000) - PP(24,000) within 3 mW, and PP[0] and PP[1] must
       not change. A last reset with ACT_INIT 0 launches with no table: the
       valid bit must read 0 until the window of the launch has entered D
       windows after its end and its table has moved, and 1 from then on.
   * - pred_i4_gaps, pred_i4_gap_long
     - Review row I-4. A load of 8 events per 50 of ratio and 24 events a
       cycle that do not follow the clock, so the activity per core cycle
       falls as the P-state rises. Before each gap the cluster works for 6
       ticks in P3/P4 and 4 ticks in a pair above (P7/P8 or P9/P10 in the
       run). Then no window enters for FRESH + 1, 16, 18 and FRESH ticks,
       or 300 ticks with +LONG: the idle span holds 10G - 6 windows from a
       window end. At the last tick before the launch PP[3] must lie below
       its value before the gap by half the drop of the activity from P3 to
       lo at least, so P3 is stale and takes the activity of a state above
       it. After the gaps longer than FRESH + 1 ticks the model must show
       every age at FRESH + 1. Five ticks of work at the pair of before the
       gap follow.
   * - pred_m1_gated_hold, pred_m1_gated_hold_floor1
     - Review row M-1. After 8 ticks in P3/P4, QOS_FLOOR 0 or 1 and a budget
       halfway between PP[0] and PP[1], with work pending, for 24 ticks: from
       the second tick the valid bit must read 1, lo 0, the ceiling and the
       command 1 or below. Then 12 ticks with the budget in P1/P2 and the
       valid bit 1, and a raise into P3/P4 with 35 ticks and the 3% check.
   * - pred_m2_idle_launch
     - Review row M-2. The phases profile with the budget in P6/P7: a load
       step from 12 to 8 events per 50 of ratio, which moves the activity of
       a fresh state past the band, then a drain of 1,000 cycles, a 40 us
       gap and a launch at 12, and a drain of 1,600 cycles, a 60 us gap and
       a launch held for 35 ticks with the 3% check. The six ticks after
       the load step must hold a band end. Then POLICY_CFG goes back to its
       reset value, so that
       the policy walks down through two more gaps of 30 and 50 us, and the
       lowest command in the gaps is printed.
   * - pred_busy_share
     - Busy share at P15 with no binding budget and 10 events per 50 of
       ratio, with no events while work pending is low. A window with all
       400 cycles low must leave PP[15] within 0.2% of the table before it
       after its block ends. A window with one busy cycle that carries 20
       events per 50 of ratio is not idle, and the table formed when it
       enters must show PP[15] raised by 2% or more, half the dynamic
       part because k_act is 1. That rise sets the scale of the later
       checks. After the block of that window (3,601 busy cycles) U takes a
       step of an eighth towards 0.9, so PP[15] must fall by 0.5 to 2.3%
       of the dynamic part once the entry has decayed. A block of ten
       windows with 100 busy cycles each makes U jump to a quarter (PP[15]
       down by 65% of the dynamic part or more), a block with one idle
       window must leave it there, and a full block must bring PP[15] back
       within 0.5% of the first table, formed at U of 1.0. Each planned window is
       low in the cycle before it and after it, so that its busy count
       does not depend on the cycle in which the design samples
       ``i_work_pend``.
   * - pred_busy_tick_table
     - 12 events per 50 of ratio in windows 0 to 4 of every ten from S0 and
       7 in windows 5 to 9, so that the table moves between cap ticks at a
       fixed place in the pattern. A budget in P8/P9 and then one 30% into
       P6/P7, 36 ticks each with the 3% check, with I, CAP_STATE and PRED
       compared with the model, which forms PPB from the table of the
       latest cap tick.
   * - pred_alt_phase
     - Review row G-1. POLICY_CFG 0x02F, L 7.5 alternating with 0.3 L in
       turns of five windows, the level changing 336 cycles into a window.
       After 300 us the budget is placed 16% into P11/P12, the load moves
       to L 15 in the same pattern, and 300 us later back to L 7.5, the
       step that the target check follows.
   * - pred_load_step_floor
     - Review row G-2. QOS_FLOOR 2 with the reset policy, L 15 for 300 us,
       then the budget placed 15% into P4/P5 (7,608 mW at 60 degC) with
       the load falling to L 5.25, and L 15 again 300 us later.
   * - pred_gap_every_window
     - Review row G-3. POLICY_CFG 0x02F, L 4 for 300 us, the budget
       halfway into P8/P9, and 300 us later L 15 with one gap of 200 to
       260 cycles in every window. It misses the 3% check on its seed
       (3.43% at 328 us after the step) with no mismatch against the model
       and is marked as a known failure.

Results
~~~~~~~

The sixteen lines were run under both simulators with ``make test
TEST_SET=all TESTS='^pred_'`` on the design
that carries the predicted-power law. All 32 runs passed, with no mismatch
against the model and no failed check of the list above, except the two of
pred_live_resync_late before the change of the specification described
above. After that change the line failed again under the team simulator,
on LIVE reads made in the cycle of the sync at B+10 and B+11, which the
model cannot answer. The comparison of the ceiling field in those reads
was then dropped as described above. With that change pred_live_resync,
pred_live_resync_late, pred_live_ceiling, pred_adopt_move, resync, e2e and
reg_reset passed under both simulators (``make test TEST_SET=all
TESTS='^(pred_live|pred_adopt_move$|resync$|e2e$|reg_reset$)'``), each
LIVE resync line leaving four reads in a sync cycle uncompared. The figures below
are from the Verilator runs. The team simulator's differ only in the
largest I and the worst target figure, by a few hundredths, because the
random APB gaps differ.

.. list-table::
   :header-rows: 1
   :widths: 28 10 12 22 28

   * - Test
     - Ticks read
     - lo and n recomputed
     - Target checks, worst
     - Largest abs(I)
   * - pred_c1_cut_raise
     - 92
     - 71
     - 6, 0.04%
     - 32.1 mW (biased load)
   * - pred_c2_vmax_lo
     - 63
     - 62
     - 6, 0.02%
     - 0.8 mW
   * - pred_c2_floor_hi
     - 63
     - 62
     - 6, 0.00%
     - 0.5 mW
   * - pred_c2_prop_lo
     - 63
     - 62
     - 6, 0.00%
     - 0.7 mW
   * - pred_c3_early_budget
     - 88
     - 86
     - 8, 0.04%
     - 0.5 mW
   * - pred_c3_early_budget_floor1
     - 88
     - 86
     - 8, 0.04%
     - 0.3 mW
   * - pred_c4_resync_forming
     - 68
     - 67
     - none
     - 5.6 mW
   * - pred_en_toggle
     - 64
     - 45
     - none
     - 24.1 mW
   * - pred_trim
     - 37
     - 36
     - none
     - 5.5 mW
   * - pred_adopt
     - 59
     - 53
     - none
     - 0.7 mW
   * - pred_reset
     - 56
     - 55
     - none
     - 0.4 mW
   * - pred_regs
     - 39
     - 37
     - none
     - 0.6 mW
   * - pred_adopt_move
     - 46
     - 45
     - none
     - 3.8 mW
   * - pred_live_ceiling
     - 18
     - 17
     - none
     - 0.4 mW
   * - pred_live_resync
     - 36
     - 35
     - none
     - 0.3 mW

In the C-2 lines the Vmax limit overrode the pattern on 8 ticks, the floor
on 14 and the proposal on 8. An integrator of E - P100B would have moved I
by about 30 mW a tick during those holds (a tenth of the 310 mW between E
and the held P3), far past the 2% bound, while I stayed under 1 mW. In both
C-3 lines the tick at S0 read the valid bit 0 with the command at P2 or
above, and the first table was in use at the next tick, after power-up and
after the reset. pred_adopt stamped its adoptions 3, 253, 288 and 366
cycles after a window end, so one fell inside the forming of a table. In
pred_trim the trims rose at P4 only (12 steps in force), and the pair
stayed P3/P4. pred_regs held 9 ticks with E' on a compare, on the pair
P3/P4 (a step of 776 mW). In pred_adopt_move no PRED value changed after
the stamps at +190, +191 and +192, and 14 of the 16 changed after the
stamp at +193. The ticks read by pred_live_ceiling and pred_live_resync
count only those sampled for the checks above, not the ticks around which
LIVE was read.

To check that the two new lines reach what they were written for, we ran
them under the team simulator on copies of the tree whose model moved the
table in the adoption's own cycle, or showed a tick's ceiling in LIVE only
from B+16. pred_adopt_move failed on the PRED reads after the stamp at
+192, and pred_live_ceiling on LIVE reads from B+10 to B+15.

To check that the compares are reached, we ran pred_c1_cut_raise and
pred_regs under the team simulator on a copy of the tree whose model
counted k with a strict compare (20 (E' - PP[lo]) > (2k - 1) step).
pred_c1_cut_raise passed, because none of its ticks fell on a compare.
pred_regs failed at its first tie, on the CAP_STATE read and the command,
and for that reason holds the ticks on a compare with KI 0.

In the latest run the lines took 27 to 198 s each under Verilator on a
loaded machine, and 11 to 32 s under the team simulator.

pred_clamps was added later and run under the team simulator with ``make
test TEST_SET=all TESTS='^pred_clamps$'`` and in the coverage run of
"Coverage". It passed
in both simulators with no mismatch against the model. The correction I
reached both clamps, and E' fell below PP[0] on 11 ticks (70 ticks read,
57 with lo and n recomputed, largest abs(I) 7,939 mW). It took 18 to 26 s
under the team simulator and 120 processor seconds under Verilator with
coverage.

Results with idle windows and the per-state activity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the law of "Power prediction" built in the design and the model, we
ran every pred and cap line of tb_top under the team simulator with
``make test TEST_SET=all
TESTS='^(pred|cap)'`` with the team simulator alone. All 33 runs passed (the sixteen released pred
lines, the nine new ones, cap_floor and the six cap lines), with no
mismatch against the model and no failed check. Before the changes to the
released lines described above, pred_c1_cut_raise and the three C-2 lines
failed on the 2% bound of I (I reached 64 to 65 mW, 2.3 to 2.4% of E,
in the ticks after the cut, from the windows predicted from ACT_INIT),
and pred_adopt_move failed at the stamp at +193 because its load step no
longer fell in the window that enters at that window end. The cap lines
passed both with work pending low, when every window is idle and their
table is formed from ACT_INIT throughout, and with it high.

.. list-table::
   :header-rows: 1
   :widths: 28 10 12 22 28

   * - Test
     - Ticks read
     - lo and n recomputed
     - Target checks, worst
     - Largest abs(I)
   * - pred_i1_dips
     - 67
     - 67
     - 5, 0.24%
     - 81.2 mW
   * - pred_i1_bubbles
     - 74
     - 74
     - 12, 1.19%
     - 319.8 mW
   * - pred_i2_drain
     - 98
     - 98
     - 5, 0.00%
     - 356.0 mW
   * - pred_i3_boot
     - 83
     - 73
     - 7, 0.91%
     - 1,605.5 mW
   * - pred_i4_gaps
     - 117
     - 117
     - none
     - 1,102.0 mW
   * - pred_i4_gap_long
     - 316
     - 316
     - none
     - 1,102.0 mW
   * - pred_m1_gated_hold
     - 81
     - 81
     - 5, 0.00%
     - 65.4 mW
   * - pred_m1_gated_hold_floor1
     - 81
     - 81
     - 5, 0.00%
     - 65.3 mW
   * - pred_m2_idle_launch
     - 99
     - 99
     - 5, 0.21%
     - 707.0 mW

In pred_i1_dips 650 windows held a dip, and PP[lo] rose from 2,430 to
2,743 mW (P3) after the step to 14 and fell from 3,624 to 2,554 mW (P4)
after the step to 9. pred_i1_bubbles ran 72 idle windows, and I rose to
320 mW to cover their cost. In pred_i2_drain every table at a launch
equalled the one before its drain. In pred_i3_boot the tables from
ACT_INIT 24,000, 48,000 and 96,000 gave PP[15] of 20,687, 39,437 and
76,937 mW. Steady idle windows enter PPB with their prediction, so while
the cluster idles on the table from ACT_INIT the correction integrates the
error of that table: I reached 1,605 mW while the budget was still
0xFFFFF, and the clamp to E / 8 held it once the budget was written. The
launch after power-up still met the 3% check from 300 us (worst 0.91%).
In pred_i4_gaps PP[3] fell from 2,790 to 2,300 mW (bound 2,491) after
the gaps of 12, 16 and 18 ticks, and from 3,116 to 2,167 mW (bound 2,715,
pair P9/P10) after the gap of 13 ticks, as after the 300 ticks of
pred_i4_gap_long. Both M-1 lines read 23 gated ticks with the valid bit 1
and the ceiling at 1 or below. pred_m2_idle_launch saw 4 band ends, one
of them after the load step, and the policy walked down to P4 in the
gaps with POLICY_CFG at its reset value. The budgets at 50% of a step
give n = 5 with an exact prediction, which is why several lines read a
worst target figure of 0.00%.

Under the team simulator the new lines took 9 to 14 s each and
pred_i4_gap_long 19 to 22 s of wall-clock time, two at a time on a
machine shared with other work (two runs, with the same figures). They
carry no mark in the manifest, so CI runs them under both simulators.
We also ran the nine new lines under Verilator, without coverage
(``python3 tools/run_tests.py --set all --sims verilator --filter
'^pred_(i1|i2|i3|i4|m1|m2)' --jobs 2``), on the tree just before the
last merge of the design, which changed one line of the prediction's
list check. All nine passed, in 138 to 240 s each and 647 s for
pred_i4_gap_long (2,088 s in all), after a build of 536 s.

Vmin trim tests in tb_top
-------------------------

The trim tests (``dv/tb/tb_trim_tests.svh``) hold the command at one
P-state with QOS_FLOOR at 15 and the VMAX limit at that state's VID, so the
sequencer rests there and every window can be at that state. They run at
PERIOD 1 with TRIM_EN set by a commit, usually with TRIM_CLEAN 1 and
TRIM_BLANK 0. With the command held at one state a trim rises at every
tenth cap tick, when the stay count reaches 10, so the waits for a rise
allow ten ticks per rise and three more for entering the state. The margin codes
come from the testbench knob ``margin_level`` (ones per monitor). At the
reset value of 32 ones every monitor has a headroom of 6 against the reset
TRIM_TARGET of 26, so windows are clean unless a test lowers a code. A test
that needs a code in a given cycle sets the knob just after the clock edge
that starts the cycle, so the falling-edge driver presents it in that
cycle.

Every cycle is compared with the model as in the other tests, and with
trims the model also predicts the trimmed VID requests, the trims in force,
the trim moves and redirects, the TRIM_BACKOFF records, the corrected
estimator factors (through POWER_1US and the telemetry), STATUS bits 24 and
25, ``o_irq`` and the trim registers. The directed tests also check values
worked out from the stimulus alone:

- the cycle of a rise, by reading TRIM_REQ in B+16 of the cap tick (old
  value) and by the trim move's VID request in B+19 with VID_k - t_k;
- the cycle of a fall's upward request (E_w+4), of a backoff (C+3 for a
  crossing presented in C) and of the higher VID request of a trim redirect
  (C+5);
- the cycle of a clear by commit (B+2) and of the request of the table VID
  that follows (B+4);
- the trim counters against the number of rises, falls, backoffs and
  clears that the stimulus makes;
- the corrected V2 and VLEAK of every state at every trim from 1 to 15,
  computed by a second implementation of "Trim correction" written in the
  testbench, against the model.

Two invariants of ``tb_top`` take the trims into account. The bound on the
plant's ratio is maxratio over VID_j - f_j, with the trims in force from the
model, and after a reset that finds a trim in force it waits for the boot's
first lock, because the plants still run at the trimmed point while the
design has forgotten it. The floor on a requested VID with the clock running
is VID_2 less the trim latched by the transition. With TRIM_EN clear both
are the released checks, and the model keeps every trim at 0.

.. list-table::
   :header-rows: 1
   :widths: 20 42 38

   * - Test
     - What it drives
     - What it checks
   * - trim_clean_rise
     - P4, TRIM_CLEAN 3, TRIM_BLANK 1, three rises
     - the second and third rise at B+17 of the tenth cap tick after the
       rise before, with the clean count at 3 or more and no rise in
       between, the trim move's request in B+19, TRIM_REQ and TRIM_FORCE,
       RISES
   * - trim_dither_rise
     - a load that follows the core clock, with work pending; the budget
       set between the measured P3 and P4 power so that the cap's ceiling
       pattern alternates P3 and P4 (T-2)
     - both states' trims rise while the command moves between them
   * - trim_fall
     - one window with 24 ones on a monitor (headroom -2)
     - t_k - 1 at E_w+2, the upward request at E_w+4, FALLS
   * - trim_backoff_levels
     - crossings to level 1, 2 and 3 with trims in force, IRQ_EN bit 25
     - t_k lowered by TRIM_BACKOFF or cleared in C+3, the hold-off loaded,
       the records and their data, STATUS.TRIM_BACKOFF and ``o_irq``
   * - trim_holdoff
     - TRIM_HOLDOFF 20 and a second crossing inside the hold-off
     - the count runs down once per window, no rise while it is above 0,
       the second backoff counted and not logged, the rise after it
   * - trim_droop_move
     - a crossing during a downward move's settle wait (slew 200); a
       crossing presented in B+15 of a rise with TRIM_BACKOFF 0 (T-3)
     - the backoff in C+3 and the higher VID requested in C+5; no downward
       move while the level is 1, and the move once it is 0
   * - trim_hints_clear
     - HINT_EN set while trims rise, then HINT_EN cleared, then DUTY_MAX
       lowered, each by a commit (T-4)
     - every trim 0 in B+2, the upward move, CLEARS
   * - trim_stretch_restart
     - a hint every 150 cycles with PSTATE_MIN 0 (T-4)
     - the clean count stays 0 and no trim rises while every window has a
       stretched cycle; rises resume when the hints stop
   * - trim_bounds
     - TRIM_MAX 2, then TRIM_VID_MIN 119 and 121 at P4 (VID 120)
     - the trim stops at TRIM_MAX and follows the lower bound without a
       count
   * - trim_temp_band
     - the plant temperature moved 150 and then 200 from the trim
       temperature, TRIM_TEMP_BAND 160
     - no clear inside the band, a clear past it, CLEARS
   * - trim_stale
     - a silent thermal sensor, then answers again
     - every trim 0 while stale, no rise until the sensor answers
   * - trim_refused_commit
     - TRIM_EN with TRIM_MASK 0; TARGET_0 equal to GTH1 + HYST; the same
       with monitor 0 masked out
     - CFG_ERR and STATUS.CFG_ERR for the first two, TRIM_EN still clear,
       the third accepted
   * - trim_disable
     - TRIM_EN cleared by a commit with a trim of 3 in force
     - every trim 0 in B+2, the table VID requested in B+4, no hold-off
       and no rise after
   * - trim_table_commit
     - a table commit with trims in force
     - TABLE_ADOPT clears every requested trim and every trim in force
   * - trim_redirect_trip, trim_redirect_brake
     - a trip (an answer forced into the cap tick's thermal request, which
       the plant holds) or the brake, 41 cycles after the downward move's
       request
     - the command drops while the move's settle wait is open, and the
       move is redirected to P2 with P2's trim
   * - trim_rise_cmd_change
     - the VMAX limit raised by a commit at a cap tick B
     - the rise of P4 in the B+16 in which the command first shows P5,
       and the new trim latched on the return to P4
   * - trim_reset_move
     - a reset in a downward move's settle wait with the regulator
       mid-slew, and a read of TRIM_FORCE_LO in the first cycle after it
     - the untrimmed boot, every trim 0
   * - trim_first_access
     - reads of six trim registers whose setup phase is the first cycle
       after reset
     - one wait state, the reset values
   * - trim_est_factor
     - the factor table, then P4 trimmed from 1 to 15 at a fixed activity
       (T-5)
     - the testbench reference against the model for every state and
       trim, and POWER_1US and POWER_10US bit for bit
   * - trim_rise_leave
     - P4 held by the VMAX limit under a POLICY decision (POLICY_MIN 15,
       cap off, floor 0), TRIM_CLEAN 1; the limit raised to P5 three
       ticks after a rise and lowered again
     - no rise in the nine ticks after a rise while the command stays,
       the rise at the tenth (B+16 and B+19), t_4 = 2 above t_5 + 1; the
       rise of P4 in the B+16 in which the command first shows P5 with
       its trim in force unchanged, and VID_4 - 3 requested on the return
   * - trim_table_requested
     - as trim_rise_leave without the stay checks
     - PRED of P4 from the tables of the two windows around that rise,
       while P5 runs and f_4 is 2, changed by the ratio of the factors of
       trims 2 and 3 from the testbench reference (within 1% below and
       0.5% above)
   * - trim_adjacent_cap
     - the cap pattern of trim_dither_rise with POLICY_MIN 15, so the
       decision is CAP, TRIM_CLEAN 2, 60 ticks
     - every rise of k under CAP from t_k <= t_(k+1), t_4 <= t_5 + 1 and
       t_3 <= t_4 + 1 at every tick, two rises or more, and two ticks or
       more that leave a state with every other rise condition met and
       are held by the bound
   * - trim_random, _s2
     - 40 random steps: P-state pins, trim configuration commits, margin
       dips to 23 to 25, droop bursts, temperatures, hints, TRIM_CLEAR and
       TRIM_FREEZE, register traffic
     - the model compare, and that the trim of the settled P-state changed

trim_dither_rise was written under the single activity with a fixed event
rate (64 events a cycle). Under the per-state activity of "Power
prediction" it failed with no mismatch against the model, and the model's
trace, taken before the idle threshold of 64 cycles, showed why. With events that do not follow the core clock the power
at P3 and P4 differs only by the V squared and leakage factors, so the
table held PP[3] = 3,116 and PP[4] = 3,417 mW, and each trim at P4 took
about 60 mW off PP[4]. The pattern began at P4 (n of 5 to 9 from the
correction left by the windows predicted from ACT_INIT), P4 collected the
first six trims, and PP[4] fell to PP[3]. lo then became 4, the pattern
moved to P4/P5 and later P5/P6, and P3 was never visited with trims
enabled (P3 0 ticks, P4 15, trims P3 0 and P4 15). The line now drives
13 events a cycle for every 50 of FLL ratio with work pending, as the pred
lines do, so both states learn one activity per core cycle and the step
PP[4] - PP[3] is 835 mW, as the test assumed. Its checks are unchanged.

Review rows T-2 to T-5 are covered by trim_dither_rise and trim_clean_rise
(T-2), trim_droop_move, trim_backoff_levels and trim_holdoff (T-3),
trim_hints_clear and trim_stretch_restart (T-4) and trim_est_factor (T-5).

Where the specification is open, the model and the tests take these
readings:

- The target rule of a commit (TRIM_MASK 0, or a masked-in TARGET_s not
  above GTH1 + HYST) refuses a commit only when the shadow TRIM_EN is set,
  so a released configuration is never refused.
- A clear by the temperature band counts in CLEARS like the other clears.
- T is the sequencer's target register in every cycle, so during a table
  adoption it is the settled P-state.

Results
~~~~~~~

The trim tests were run under Verilator on a branch that merges the trim
unit, the trimmed sequencer, the estimator correction and the trim
registers. All 22 runs pass, with no mismatch against the model. The
figures below are the model's trim counters at the end of each run (the
random runs write TRIM_CLEAR and TRIM_FREEZE, so theirs cover only the tail)
and the cycles and register reads compared.

.. list-table::
   :header-rows: 1
   :widths: 28 30 22 20

   * - Test
     - Rises, falls, backoffs, clears
     - Cycles compared
     - Reads compared
   * - trim_clean_rise
     - 3, 0, 0, 0
     - 16,796
     - 107
   * - trim_dither_rise
     - 15, 0, 0, 0
     - 76,860
     - 95
   * - trim_fall
     - 2, 1, 0, 0
     - 13,579
     - 95
   * - trim_backoff_levels
     - 5, 0, 3, 0
     - 24,944
     - 130
   * - trim_holdoff
     - 4, 0, 2, 0
     - 28,737
     - 351
   * - trim_droop_move
     - 3, 0, 2, 0
     - 17,244
     - 93
   * - trim_hints_clear
     - 3, 0, 0, 2
     - 17,808
     - 97
   * - trim_stretch_restart
     - 2, 0, 0, 0
     - 28,760
     - 93
   * - trim_bounds
     - 2, 0, 0, 0
     - 30,794
     - 97
   * - trim_temp_band
     - 3, 0, 0, 1
     - 16,765
     - 95
   * - trim_stale
     - 3, 0, 0, 1
     - 28,769
     - 93
   * - trim_refused_commit
     - 1, 0, 0, 0
     - 20,769
     - 96
   * - trim_disable
     - 3, 0, 0, 1
     - 25,802
     - 95
   * - trim_table_commit
     - 4, 0, 0, 1
     - 20,784
     - 93
   * - trim_redirect_trip
     - 2, 0, 0, 1
     - 17,842
     - 93
   * - trim_redirect_brake
     - 2, 0, 0, 0
     - 17,634
     - 93
   * - trim_rise_cmd_change
     - 2, 0, 0, 0
     - 13,853
     - 93
   * - trim_reset_move
     - counters reset
     - 16,948
     - 94
   * - trim_first_access
     - counters reset
     - 12,964
     - 99
   * - trim_est_factor
     - 15, 0, 0, 0
     - 65,651
     - 123
   * - trim_random
     - 19, 1, 4, 1
     - 122,275
     - 11,177
   * - trim_random_s2
     - 22, 1, 3, 2
     - 108,847
     - 9,919

The cap law of these runs was the released one. With the predicted-power
law, trim_dither_rise passes under both simulators (``make test
TEST_SET=all TESTS='^trim_dither_rise$'``): one rise at P3 and one at P4,
in 52,816 cycles and 95 reads under Verilator. With idle windows and the
per-state activity, and the load that follows the core clock, it passes
under the team simulator (``make test TEST_SET=all
TESTS='^trim_dither_rise$'``) with no mismatch. With a window idle
on any cycle without work pending it gave three rises at P4 and one at P3
in 64,808 cycles, and with the idle threshold of 64 cycles and the window
after an idle one left out it gives five rises at P3 and one at P4 in
48,816 cycles, both with 95 reads.

The released tb_top lines were run under Verilator with the trim model in
place and TRIM_EN clear. Before the cap tests were merged, 72 released lines
ran and all passed except reset_midtraffic, reset_midtraffic_s3, reset_busy
and hint_random, which then stopped on the boxcar assertion a_result_at_72
and pass since its correction (see "Finding on the boxcar"). After the merge a second run was stopped
for time after 22 lines had passed: ten released lines (b16_2000,
dr10_brake and its second seed, e2e_s2, e2e_s3, tel_drop, quant_hyst,
hint_flood, hint_random_s2 and borrow_lease_evt), ten cap lines and both
trim_random lines. The 22 trim lines and the model
self-test also pass under the team simulator. Under the team simulator the 79
released and cap lines of ``dv/tb/tests.list`` that were not then marked
as known failures all passed with the trim model and TRIM_EN clear.

Visit counter tests in tb_top
-----------------------------

The visit tests (``dv/tb/tb_visit_tests.svh``) run at PERIOD 1 with
VISIT_EN set by a commit, so every grid step is a visit. Every cycle is
compared with the model as in the other tests, which covers every visit
register read, PSLVERR, STATUS bit 26, ``o_irq`` and the VISIT_ECC records.
We add three checks:

- ``o_pready`` in every access phase of a VISIT_DATA read, so the wait
  states are compared cycle by cycle;
- every word of the four macro models against the model's words, read
  through the design hierarchy
  (``u_visit.g_bank[b].g_half[h].u_ram.g_macro_2048x39.u_macro.mem``), after
  each readout, at the end of every test, in every cycle from B+15 to B+21
  of four visits of visit_epochs (so the write-back is seen in exactly
  B+19) and at points inside a clear sweep and a reset sweep (so the
  sweep's address order is seen);
- a readout of the whole held bank (4,096 VISIT_DATA reads back to back)
  after each epoch, whose counts must add up to VISIT_COUNTED when the epoch
  has no error, deposit or saturation.

Errors and counts near 2^32 - 1 are written into the macro models with the
testbench's own SECDED encoder, which is written apart from the model's.
The directed tests also check values worked out from the stimulus alone,
such as the cycle in which a read completes, the status bits in a given
cycle and the refused-swap count.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Covers
   * - visit_epochs
     - three epochs of mixed activity, temperature and budget, each swapped,
       read out whole and cleared, with register traffic beside them
   * - visit_swap_edges
     - SWAP written in B (judged at the next boundary), in B+16 (the
       increment of B stays in the old bank) and in B-1; a VISIT_DATA read
       in B+2 and a VISIT_ADDR write in B+2 of a taken swap, both completing
       in B+6
   * - visit_refuse
     - V-3: a swap refused with the held bank not clear, CLEAR at W and
       SWAP at W+2 on a clear bank, CLEAR completing in B-1 with a swap
       pending, and a swap taken when the sweep's last write is in B-1
   * - visit_sweep_access
     - V-1: CLEAR at W and VISIT_ADDR at W+2, VISIT_DATA during the clear
       sweep and during the reset sweep, the cleared bank read back whole
   * - visit_wrap
     - V-2: a read that wraps to entry 0 holding 1,234, CLEAR and a swap,
       then a read without a new VISIT_ADDR that returns the new held
       bank's count
   * - visit_resync_swap
     - V-4: a restarting sync at B+16 to B+19 with a swap pending, and at
       B+20 and B+21; the visit of B stays in the old epoch
   * - visit_resync
     - restarts in B+1, B+7 and B+15 (B is no visit) and at B+16 (the visit
       counts)
   * - visit_patch
     - a patch switch and a revert inside an epoch, a switch, a revert and
       a fallback entry at the boundary of a swap (in the new epoch's start
       table, in neither epoch's changes)
   * - visit_saturate
     - counts of 2^32 - 2 and of 2^32 - 1 with a flipped bit deposited at
       the visited entry
   * - visit_ecc
     - single- and double-bit errors in both banks, on the increment and on
       the readout, with STATUS.VISIT_ECC, ``o_irq`` and the records
   * - visit_reset_mid
     - a reset in B+17 of an increment and a reset during a clear sweep,
       with accesses in the first cycle after each reset
   * - visit_first_access
     - VISIT_DATA and VISIT_STATUS in the first cycle after reset, the reset
       values in the reset sweep, a swap taken at a first sync in R+2049
   * - visit_sweep_edge
     - a first sync whose B+15 is the sweep's last cycle R+2048 (missed) or
       R+2049 (counted)
   * - visit_enable
     - VISIT_EN set by a commit at B (B counts) and cleared by one at B2
       (B2 is missed)
   * - visit_clear_fetch
     - CLEAR during a bulk read with an entry valid and with a fetch in
       flight, and CLEAR in B, B+2 and B+3 of a taken swap (the sweep
       starts in B+4 on the new held bank)
   * - visit_read_at_swap
     - a VISIT_DATA read in the boundary cycle of a taken swap, with an
       entry valid
   * - visit_random
     - random SWAP, CLEAR, VISIT_ADDR, VISIT_DATA bursts, VISIT_CFG commits,
       writes across 0x700 to 0x734, bit flips in both banks, restarting
       syncs and a reset in mid-traffic

Two cover groups count the VISIT_DATA outcomes (no wait state, waited,
PSLVERR in a sweep, PSLVERR on a double-bit error) and the swap outcomes
(taken, refused).

Results
~~~~~~~

``make test TESTS=visit`` on the branch that merges the visit unit runs the
18 lines of ``tb_top`` and the two lines of the unit testbench under both
simulators, and all 40 runs pass with no mismatch against the model. The
figures below are from the Verilator runs: the visits that the model
counted (over every reset of the run), the swaps taken and refused, the
VISIT_DATA reads compared (each with its wait states) and the cycles
compared.

On the same branch, with VISIT_EN clear as after reset, 16 released lines
of ``tb_top`` and the model self-test were run under both simulators with
``make test`` and a filter, and all 34 runs pass: e2e, e2e_s2, reg_reset,
status_irq, evt_burst, evt_pop_full, parity_fallback, parity_crc, resync,
reset_midtraffic, hint_random, trim_random, trim_first_access, cap_regs,
borrow_first_cycle and patch_arm_locked. The other released lines were not
run on that branch.

.. list-table::
   :header-rows: 1
   :widths: 24 12 14 16 18 16

   * - Test
     - Visits
     - Swaps taken, refused
     - VISIT_DATA reads
     - Cycles compared
     - Run time (s)
   * - visit_epochs
     - 100
     - 3, 0
     - 12,288
     - 104,941
     - 30.3
   * - visit_swap_edges
     - 47
     - 4, 0
     - 16,386
     - 51,952
     - 15.5
   * - visit_refuse
     - 25
     - 2, 3
     - 4,096
     - 29,944
     - 8.2
   * - visit_sweep_access
     - 33
     - 1, 0
     - 12,298
     - 48,053
     - 14.5
   * - visit_wrap
     - 17
     - 2, 0
     - 4,099
     - 21,750
     - 6.9
   * - visit_resync_swap
     - 59
     - 6, 0
     - 8,192
     - 57,936
     - 18.0
   * - visit_resync
     - 81
     - 6, 0
     - 24,576
     - 84,095
     - 23.8
   * - visit_patch
     - 58
     - 6, 0
     - 4,096
     - 62,935
     - 18.3
   * - visit_saturate
     - 35
     - 2, 0
     - 8,194
     - 39,976
     - 11.2
   * - visit_ecc
     - 39
     - 2, 0
     - 8,198
     - 44,017
     - 12.5
   * - visit_reset_mid
     - 17
     - 1, 0
     - 8,193
     - 55,693
     - 14.3
   * - visit_first_access
     - 4
     - 1, 0
     - 3
     - 9,951
     - 3.3
   * - visit_sweep_edge
     - 5
     - 2, 0
     - 0
     - 10,618
     - 2.4
   * - visit_enable
     - 8
     - 2, 0
     - 8,192
     - 47,997
     - 13.8
   * - visit_clear_fetch
     - 72
     - 5, 0
     - 20,783
     - 76,931
     - 20.9
   * - visit_read_at_swap
     - 13
     - 1, 0
     - 4,098
     - 17,951
     - 5.6
   * - visit_random
     - 66
     - 4, 3
     - 13,449
     - 95,007
     - 28.4
   * - visit_random_s2
     - 16
     - 4, 2
     - 9,316
     - 99,874
     - 26.4

Authenticated patch tables in tb_top
------------------------------------

The authentication tests (``dv/tb/tb_auth_tests.svh``) drive the strap,
the key, its valid bit and the fuse floor from variables of ``tb_top``,
and ``i_pprot`` with every access. ``i_pprot`` is 3'b010 (non-secure)
except in the accesses that a test makes secure. The released tests keep
the strap low, the key 0 and invalid, the fuse floor 0 and ``i_pprot`` at
3'b010, as before. The same values reach the model in every cycle before
it answers the access of the cycle and steps, so every read and PSLVERR,
STATUS.AUTH_FAIL, ``o_irq``, every record and the lookup of every period
boundary are compared as in the other tests. Four lines change the strap
and the fuse floor while the block runs, in the cycles next to those that
use them, which the specification now defines.

The testbench keeps its own copy of every table it loads and computes the
expected tag of each check from it with the model's HMAC
(``dv/tb/tb_auth_dpi.cpp`` hands the key, the table and the header to
``alb::auth_tag``). At the start of every test the function is checked
against the example of the specification's "Message and tag" section.
Tables are drawn from the line's seed with 60% of the entries valid (100%
for the table that LOCK must push out), and a valid entry moves the
proposal by two P-states, so a lookup of the wrong table shows in the
command at most indexes.

We add three checks of our own to the model comparison:

- the numbers of the specification, worked from the ARM cycle A alone:
  RUNNING set and no result in A+4957, the result and reason in A+4960,
  AUTH_FAIL stamped A+4960 (B+1 for a refusal at the switch boundary) with
  its reason and PATCH_VERSION[11:0], PATCH_SWITCH stamped B+1 at the first
  period boundary B >= A+4961, and the bank in use after it;
- PSLVERR of every write that a test expects to be accepted or refused,
  and the value read back after a refused one;
- a scan of every read of these tests for the eight words of the key, and
  for the eight words of every tag that the block computes but that was
  never written over APB, or that a reset has cleared from PATCH_TAGk. A
  hit fails the test whatever the model predicts.

The drop and lock cases place their request in an exact cycle relative to
A or to a boundary B. The APB driver needs three cycles between two access
cycles, so two accesses that a case places are never closer than that. A
new strap or fuse floor is placed in the same way, from a given cycle on,
and takes no bus cycle, so it can fall next to a placed access.

The background reads of these tests take a list of registers that does not
hold EVT_LO, because the released background reads pop the log and would
take the records that a test checks. auth_random keeps the released reads
and writes. Records keep coming while the sequencer moves, so a record that
the model holds after the log has read empty twice is waited for over up
to 400 more reads before it counts as missing.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Covers
   * - auth_pass
     - end to end with the strap high: version 1 into bank 0, version 5
       into bank 1, each raising AUTH_FLOOR at its switch, version 4
       refused below the floor with no fallback, and version 5 at the
       floor passing, with register traffic beside them
   * - auth_refuse
     - one table refused for one flipped tag bit, a changed version, a tag
       over another CRC, a tag under a key with one bit flipped and one
       flipped table bit (with PATCH_CRC following it, so only the tag can
       refuse it), then passed under its own header; the failure count,
       STATUS.AUTH_FAIL and ``o_irq`` with IRQ_EN bit 27
   * - auth_key
     - ``i_auth_key_valid`` low in A+265 only (KEY), low in A+264 and from
       A+266 (pass), another key on the port outside A+265 (pass) and in
       A+265 only (TAG); a version below the floor alone (VERSION), with a
       wrong tag (TAG) and with the key invalid as well (KEY); KEY_VALID
       while idle
   * - auth_drop
     - CANCEL and REVERT each written in A+262, A+263, A+264, A+265,
       A+266, A+4958 and A+4959 of a check of an authentic table: RUNNING
       and state in W+3, no result, event or count for a drop, and for
       A+4959 the pass read in A+4962 and no switch
   * - auth_arm_boundary
     - authentication required by LOCK with the strap low; ARM in B-1, B
       and B+1, and so that the tag result shows in B-1, B and B+1, each
       switching at the first boundary at or after A+4961
   * - auth_locked_writes
     - writes of PATCH_DATA, PATCH_ADDR, PATCH_CRC, PATCH_VERSION,
       PATCH_TAG0 to PATCH_TAG7 and a second ARM, secure and not, in the
       CRC part, in the tag part and with the switch pending, each refused
       and leaving its register; LOCK written in the tag part; the
       registers writable after the switch and after a refusal
   * - auth_crc_only_write
     - A-4: strap low, PATCH_CRC corrected in A+10 (match and switch) and
       spoiled in A+200 (CRC_FAIL and fallback), PATCH_VERSION and
       PATCH_TAGk written during the check, RUNNING and REQUIRED clear
   * - auth_secure
     - AUTH_CTRL and AUTH_FLOOR written with ``i_pprot`` 3'b010, 3'b011 and
       3'b111 (refused) and 3'b000, 3'b100 and 3'b101 (accepted); AUTH_FLOOR
       lower (refused), equal and 0x80000000 (accepted); LOCK = 0 and LOCK
       written again; LOCK three cycles before an ARM, so the check is a
       tag check with PATCH_CRC locked
   * - auth_lock_unauth
     - A-1: a table switched in by CRC only with the strap low, then LOCK
       followed by CANCEL, by an ARM of a bad-tag table whose request cycle
       is the boundary, or by nothing, and LOCK in B+3 and B+4; the bank in
       B-2, the ROM in B+2 and after three more periods, one PATCH_REVERT
   * - auth_lock_crc
     - LOCK in A+100, A+262, A+263, A+264, A+265 and A+400 of a CRC-only
       check, each after a reset: no switch, no PATCH_SWITCH, the ROM in use
   * - auth_rollback
     - A-2: version 3, then version 7, version 3 refused; a reset with the
       fuse floor at 0 (version 3 from the kept bank passes) and at 7
       (refused, then version 7 passes)
   * - auth_floor_raise
     - A-2: AUTH_FLOOR raised after the pass, in A+4958, in A+4959 and in
       B-1 above the version (refused, at A+4960 or at B), and in B-1 to the
       version and below it (switch taken); ``i_auth_floor`` raised above
       the version in B-1 with a bank in use (refused at B, the bank stays)
   * - auth_reset_scan
     - resets in A+2500, in the key copy A+265 and in the result cycle
       A+4960, with a read and a secure LOCK write in the first cycle
       after reset and a read of all 1,024 addresses after each reset and
       once in a check
   * - auth_random
     - 14 checks of four tables with good and bad tags and versions about
       the floor, CANCEL and REVERT in any cycle up to A+5060, LOCK, floor
       writes, the key invalid around A+265, and resets with a new strap
       and a risen fuse floor; seeds 1 and 2
   * - auth_strap_arm
     - the strap rising and falling in A-1, A, A+1 and A+2 of an ARM:
       RUNNING and REQUIRED in A+4 and PATCH_STATUS in A+267 as the strap
       of A gives them; tag checks run to their pass and switch with the
       flag set, CRC-only checks switch with the flag clear when the strap
       is low, and a rise in A+1 or A+2 drops the CRC-only check
   * - auth_strap_boundary
     - a table switched in by CRC only, then the strap rising in B-1, B,
       B+3 and B+4 and in three cases falling again in B+4, B'-1 or B'
       (B' the next boundary): PATCH_STATUS in B+2, the bank or the ROM
       two periods on, and the one PATCH_REVERT at B+1 or B'+1 or none; every
       entry of the tables holds delta -2 and throttle 3, which no ROM entry
       has, so a lookup of the bank and one of the ROM give different
       decisions
   * - auth_fuse_edge
     - ``i_auth_floor`` risen above the version in A+4957, A+4958, A+4959
       and A+4960 (refused at the result for the first two, at the
       boundary for the others), to the version in A+4958 and B-1 (taken),
       and above it in B-2 and B-1 (refused at B) and B and B+1 (taken);
       the result read in A+4960, AUTH_FAIL stamps, AUTH_FLOOR after each
       switch
   * - auth_pin_reset
     - AUTH_STATUS read in the cycle in which the strap rises or falls
       (the old value) and in the cycle after (the new one), and with LOCK
       set (1); resets with the strap set in reset and changed in the first
       cycles after it, with the first access, set up in the first cycle
       after reset, a read of AUTH_STATUS (REQUIRED as the strap of the
       second cycle) or an ARM (a tag check as the strap of the third,
       dropped by a rise in the fourth)

One cover group counts the results and reasons read from AUTH_STATUS.

auth_pass and auth_arm_boundary (the requirements' corner case of a switch
requested on a boundary cycle) run in CI under both simulators, and so do
auth_strap_arm, auth_strap_boundary, auth_fuse_edge and auth_pin_reset.
auth_random_s2 runs at release, and the other lines run under Verilator in
CI and under the team simulator at release.

Results
~~~~~~~

On commit 8583056 the 15 lines were run under both simulators with
``python3 tools/run_tests.py --set all --jobs 2`` and a filter on their
names, and all 30 runs pass with no mismatch against the model and no
failed check of the testbench. The released lines e2e, reg_reset,
reset_midtraffic, parity_fallback, parity_crc, patch_arm_locked and
visit_patch, which run with the strap low, passed in the same run under
both simulators. The other released lines were not run on this commit.
auth_floor_raise gained its case of ``i_auth_floor`` in commit e098810 and
was run again there under both simulators, and passed. Its row below is
from that run, made under a load average of about 7.

The figures are from the Verilator runs: the cycles compared, the reads
compared, and the records compared by the model's log checker. The run
times are wall-clock seconds under a load average of 20 to 26 on the eight
cores, so they are higher than on an idle machine. The 14 lines that run
under Verilator in CI took 395 s and the two CI runs of the team simulator
43 s, so the marks of the manifest add 16 runs and at most about 440
processor seconds to ``make test``. The coverage target runs the same
Verilator lines instrumented, which we did not time.

.. list-table::
   :header-rows: 1
   :widths: 26 16 14 12 16 16

   * - Test
     - Cycles compared
     - Reads
     - Records
     - Verilator (s)
     - Team simulator (s)
   * - auth_pass
     - 48,765
     - 3,702
     - 21
     - 25.0
     - 19.5
   * - auth_refuse
     - 46,713
     - 4,108
     - 19
     - 26.0
     - 24.4
   * - auth_key
     - 44,940
     - 3,938
     - 18
     - 24.2
     - 30.5
   * - auth_drop
     - 92,719
     - 8,992
     - 20
     - 46.4
     - 26.9
   * - auth_arm_boundary
     - 60,704
     - 5,250
     - 20
     - 33.4
     - 23.4
   * - auth_locked_writes
     - 24,243
     - 1,382
     - 15
     - 13.2
     - 21.4
   * - auth_crc_only_write
     - 19,179
     - 940
     - 19
     - 9.5
     - 19.4
   * - auth_secure
     - 15,897
     - 926
     - 16
     - 7.2
     - 17.3
   * - auth_lock_unauth
     - 61,191
     - 5,275
     - 65
     - 32.0
     - 29.8
   * - auth_lock_crc
     - 52,363
     - 4,692
     - 47
     - 27.2
     - 24.5
   * - auth_rollback
     - 55,001
     - 4,649
     - 42
     - 26.0
     - 24.0
   * - auth_floor_raise
     - 59,722
     - 5,150
     - 20
     - 20.7
     - 24.6
   * - auth_reset_scan
     - 25,319
     - 4,688
     - 5
     - 13.2
     - 26.8
   * - auth_random
     - 148,279
     - 8,850
     - 59
     - 83.4
     - 36.3
   * - auth_random_s2
     - 145,693
     - 8,604
     - 38
     - 81.7
     - 33.9

The random line on seed 1 saw 5 passes and 3 failures among its 14 checks
under Verilator (6 and 3 under the team simulator, which draws a different
stream), with 3 requests against a running check and 3 resets. Seed 2 saw
6 passes and 4 failures, 3 requests and one reset. The other checks were
dropped, cut by a reset, or ran CRC-only after a reset with the strap low.
auth_reset_scan compared 4,605 reads with 16 secret words, the key and the
tag of its table.

To see that the checks are reached, we ran three changed copies of the tree
under the team simulator, none of them committed. With ``i_auth_required``
tied low at the design alone, auth_refuse failed with 37 failed cases.
With one key bit flipped at the design alone, auth_pass failed with 29.
With a key word written to PATCH_VERSION and read back, the secret scan
failed auth_pass.

The strap and the fuse floor now pass one register each, and the model
takes them one cycle late. On that tree we ran every line whose name
begins with auth, 26 lines of three manifests, and model_selftest under the
team simulator alone (``python3 tools/run_tests.py --set all --jobs 2`` with
a filter on the names, the Verilator runs left out), and all 27 runs pass.
auth_strap_boundary was run again after its tables took throttle 3, and
passed. The four new lines passed on seed 7 as well, in a run kept out of
the manifest. The four new lines and auth_floor_raise, whose fuse case now
reads the tag result too, were then run under Verilator and passed. Their
figures follow, under a load average of 5 to 11. The released lines were
not run on this tree. In CI the four lines add eight runs of about 98 s
under Verilator and 24 s under the team simulator.

.. list-table::
   :header-rows: 1
   :widths: 26 16 14 12 16 16

   * - Test
     - Cycles compared
     - Reads
     - Records
     - Verilator (s)
     - Team simulator (s)
   * - auth_strap_arm
     - 51,721
     - 4,299
     - 20
     - 28.8
     - 6.2
   * - auth_strap_boundary
     - 31,744
     - 2,215
     - 36
     - 17.6
     - 6.1
   * - auth_fuse_edge
     - 80,718
     - 7,361
     - 23
     - 45.0
     - 6.7
   * - auth_pin_reset
     - 10,552
     - 382
     - 3
     - 6.2
     - 4.9
   * - auth_floor_raise
     - 59,719
     - 5,152
     - 20
     - 30.8
     - 6.3

To see that the four lines reach the new rule, we ran them under the team
simulator on a copy of the tree with the RTL of commit 0ce2aae, before the
registers, none of it committed. Each line failed there, on reads compared
with the model and on checks of its own: a strap that rose in A+1 or fell
in A+1 changed the kind of check, AUTH_STATUS.REQUIRED followed the strap
of its own cycle, a strap that rose in B reverted at B, and a fuse floor
first presented in A+4959 refused at the result and one presented in B
refused at the switch. The cases with the strap rising in B-1 and in
B+4 of auth_strap_boundary passed on that copy as well. A copy of the
model that took the strap of B+4 for the lookup rule failed that line on
``o_cmd_pstate`` and ``o_issue_throttle``, so the B+4 case is observed.

We read the too-late rule of the specification as leaving RESULT at 1 after
the request has dropped the pending switch, so auth_drop checks it in
A+4962. The model reads it the same way.

Estimator and droop responder testbenches
-----------------------------------------

``dv/units/droop/tb_droop.sv`` and ``dv/units/est/tb_est.sv`` drive one
unit each and compare every output in every cycle with a reference written
in the testbench. Their tests are listed in the two ``tests.list`` files
and run in both simulators.

The droop reference is a class that takes the inputs of one cycle and
returns the stretch, throttle, level, DROOP event and status strobe of the
next, following the droop responder section of the interface
specification. The testbench also measures the latency of every fresh
crossing from the unit's outputs alone and fails unless every stretch comes
at 2 cycles and every throttle at 3. At the end of a run it fails if any of
these was not reached:

- every rise between levels 0 to 3 and every step down by one level;
- margins one below and at each threshold of each monitor, level and set;
- a rise made only by the guard set;
- a counted code with a margin exactly at threshold plus HYST, and a code
  one below that stops the count;
- a hold count broken before it reached HOLD, and step-downs with HOLD 0,
  with HOLD of 2 or more and under the guard set;
- a margin that is below threshold plus HYST but would pass it if the sum
  were cut to the 6-bit width of the fields.

The estimator reference (``est_ref.cpp``) computes each window in the order
of the specification, with the same clamps and rounding, and the testbench
compares all five results bit for bit in the cycle they are due and checks
that they hold otherwise. It also keeps the 100 us boxcar: block sums of the
windows since reset, blocks ending with every window k for which k mod 10 = 8,
BX over the ten latest and P100B = min(floor(BX x 5243 / 2^19), 2^20 - 1).
The testbench compares ``o_p100b`` bit for bit in cycle S0+400(k+1)+72 of
every block end, checks that it holds in every other cycle, is 0 in and
after reset, and that a result cut by reset never shows. Every run reports
the P100B results checked, the blocks, the clamped blocks and the results
cut by reset. A double-precision version bounds the fixed-point
one, within 0.5% for values above 200 times the truncation bound printed in
the log and within that bound below. Its EWMAs move by exactly
M / 2^(k+16) of the difference. The floor of a fixed-point step loses less
than 2^-12 mW, so the bound of an EWMA takes 2^(k+4) / M at the smallest
M / 2^(k+16) of the run, beside the error of its input and 1 mW for the
output truncation. The random tests end with a report from
the fixed-point reference and fail unless a D of 2^32 or more, an event sum
of 2^16 or more, the dynamic, leakage and P1us clamps, all 16 leakage
segments with a slope term, all 16 P-states and, for each EWMA, an update
rounded up, one rounded down, one held by M = 0 with the input away from the
state and one with M of 2^15 or more were reached. The configuration draws
give each M its reset value, 0, 1, a value below 256 or any 16-bit value.
The report also counts the updates at each shift. The clamps of s at 2^32-1
and of A at 65535 cannot be reached with 16-bit weights and at most 15
events a cycle, because D / 2^12 stays below 3.1 million and A below
48,000.

The testbench also compares the predicted table, its valid bit and PPB with
the fixed-point model in every cycle. It drives bursts of stretched cycles
(1 to 64 cycles, about one start in 1,000 cycles) and of transitions in
flight (1 to 200 cycles, about one in 4,000), with calm stretches of 2,000
to 12,000 cycles between them in which neither these nor state changes
occur, so that windows live through the hold of five windows and enter.
Work pending dips for 1 to 8 cycles about once in 500 cycles, and for 300
to 1,200 cycles in one dip of ten. Idle phases run for 400 to 6,000 cycles,
three in four of them without work pending, and a drain keeps work pending
while the activity falls. ACT_INIT is drawn as 0, its reset value, any
24-bit value or a value below 4,000. A random test fails unless each of
these was reached: a window that entered, a window end at which a
stretched window dropped held windows and one at which an idle window did,
an idle window, a stretched window entered in PPB as predicted, a table
formed from ACT_INIT, an entry that ended the freshness of other states, a
table with a state filled from another and one whose fill was decided by a
tie.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - droop_rand_s1 to _s3, droop_long_s7
     - A level-3 crossing in the first cycle after reset, a release with a
       short hold and one with HOLD 0, a guard-only case, then random
       margins near the thresholds and release points with bubbles, random
       configurations with thresholds and HYST over their whole field
       widths, the guard select held or toggled and resets of one to three
       cycles in mid-traffic. The run ends with a hold of 65535 codes that
       is first broken one code short of the count.
   * - est_seed1 to est_seed3
     - 800 windows of random activity phases in four segments, the first
       three ended by a reset inside a window, configuration and state
       changes at the window edges and during the operation list, and
       windows that start in the first cycle after reset.
   * - est_ewma_carry
     - For each EWMA shift from 0 to 15, one window at shift 12 and
       M = 65535 that sets the state and one whose update ends exactly at
       a carry, so that 2^-12 mW more input would change P10, P100 and
       P1ms. The reference finds the two inputs and the coefficient of each
       shift by a search that starts at 65534 - 2311k and takes the reset
       coefficients at shifts 3, 6 and 9. The testbench checks in the
       fixed-point reference that every one of these 48 updates is at a
       carry. All of them have a positive difference d.
   * - est_boxcar, est_boxcar_reset1
     - Windows that start in the first cycle after reset, 125 of them at the
       largest P1us, so that P100B reaches its clamp (the first block holds
       9 windows, so the eleventh block end is the first with 100 windows).
       Then ten runs from reset, each cut by a reset 64, 68, 70, 71, 72 or
       73 cycles after the start that ends a block (the first, second and
       third after reset), in mid-block or in the first window, and one
       after 110 windows. The resets last two to four cycles, and one cycle
       in est_boxcar_reset1.
   * - est_pred_ages
     - A load held at P6 and P7 in turn, a drain with work pending, then an
       idle gap of 11, 13, 16, 18 and 300 cap ticks that walks the settled
       state from P6 to P3, and a launch at P7 at another activity. The last
       gap of 13 ticks starts at reset, so its first tables come from
       ACT_INIT. The test fails unless the model has both load states fresh
       after the gap of 11 ticks and none after the longer ones, and unless
       a table was formed from ACT_INIT and one from the single activity
       with no state fresh.
   * - est_pred_band
     - Counter 0 alone with a weight of 2^12 and a ratio of 512 at P6 and
       P7, so that a_k is twice the count, and k_act 0, so that every entry
       replaces A[p]. With P6 and P7 fresh, A[7] steps from 1,600 to 1,800,
       exactly the band of 1,600 x 32 / 256, which must leave P6 fresh, and
       after a reset to 1,801, which must end its freshness. The test fails
       unless the model counts no state made stale in the first case and
       one in the second.

The unit ports are not in the specification. The testbenches take
``i_win_start`` as high in the first cycle of a window and ``i_vtrans`` as
the sequencer's voltage-transition flag itself. At the block ports the
top-level testbench compares the droop outputs with the model every cycle,
and the estimator results through register reads and telemetry records.

We read both references line by line against the droop responder and
estimator sections of the interface specification, the P-state table and
the reset values of the DROOP_TH, DROOP_GTH, DROOP_REL, EST_K, EST_W and
LEAK registers. The RTL was not read. Every threshold, level rule, guard
select, hold rule and output latency of the droop reference, and every
width, clamp, rounding and step order of the estimator reference, agrees
with the specification, so no expected value was changed. One point is
open in the specification. When HOLD is lowered below a count already
running, the reference steps down on the next counted code, reading
"reaches" as "has reached".

We also checked the stimulus against the same sections. The coverage checks
above were added, and the droop stimulus was widened to thresholds and HYST
over their whole fields, a release with HOLD 0 and a release after a HOLD
of 65535. The unit matched its reference in every added case.

Counter deposits
----------------

Saturation at 2^48 - 1 or 0xFFFF cannot be reached by counting in a
simulation, so the saturation tests write a start value into the counter
register of the design with a nonblocking hierarchical assignment at a
falling edge, and the same value into the model through DPI-C. Both then
count on from one state and every later read is compared as usual. The
file list ``dv/tb/files.f`` defines ``TB_RTL_DEPOSIT`` for these writes.
Without it, as in a netlist run, a deposit fails the test. The design has
no port, parameter or define for this.

The hint counters (hint_sat) are deposited in the same way, into
``u_dut.u_hint.u_cnt``. Start values keep the low half of a counter below
all ones, because the high half steps on a registered flag of the low half
that a deposit does not set. Assertions in that scope are switched off
with ``$assertoff`` for the three cycles after each deposit.

Cover points
------------

The covergroups are in ``tb_top.sv`` and are read from the simulator's
coverage data (``--coverage-user``). They use plain coverpoints only.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Covergroup
     - Bins
     - Hit by
   * - cg_command.reason
     - every reason code (POLICY, CAP, FLOOR, SAFE, BOOT and the eight
       limits), sampled on o_cmd_valid and after reset
     - e2e (POLICY, BOOT), cap_floor (CAP, FLOOR), parity_fallback (SAFE),
       dr3_limit_sweep, dr5_emerg_raise, limits_rare, stale_sensor (limits)
   * - cg_command.emerg
     - load, lowered
     - every test; lowered by the dr tests
   * - cg_limit.limit, cg_limit.limit_x_emerg
     - each limit binding, at a load and as a lowering
     - dr3_limit_sweep and dr10_brake (BRAKE), dr4_trip_sweep (TRIP),
       dr5_emerg_raise (DROOP, ILIM), dr3_limit_sweep (DROOP at a load,
       with droop level 3 held across B+16), limits_rare (THROTTLE, PEAK),
       dr10_brake (VMAX), stale_sensor (STALE)
   * - cg_droop.move
     - every rise (0 to 1, 2, 3; 1 to 2, 3; 2 to 3) and every step down
     - e2e, hist, status_irq, evt_burst
   * - cg_sequencer.step
     - VID up and down, ratio up and down, gate, ungate, retention on and
       off, as seen on the ports
     - dr10_brake, dr13_droop_hold
   * - cg_boundary.kind
     - cap tick only, period boundary only, both
     - e2e_s3 (cap only), dr2_budget_edge, every PERIOD 1 test
   * - cg_resync.offset
     - full boundary, plain grid step, B+1 to B+15, B+16, later in the
       period, off the grid
     - resync, evt_burst, est_commit
   * - cg_patch.state, cg_patch.result
     - idle, checking, switch pending, revert pending; no result, passed,
       failed
     - parity_fallback, b16_2000
   * - cg_event.code
     - every event code
     - evt_burst (OVERFLOW, RESYNC), parity_fallback (patch codes),
       limits_rare (CFG_ERR, LOCK_TMO), dr7_table_commit (TABLE_ADOPT),
       tel_drop (TEL_DROP), e2e (DROOP, LIMIT_ON)

Sequencer timing
----------------

Every sequencer cycle is exact. The model takes one decision a cycle by the
rules of the specification's "Sequencer cycles" section and predicts the
ports and the stamps of the next cycle, so these are compared in the cycle
in which they are due:

- every regulator and FLL request, with its VID or ratio and tag, and the
  held values between requests;
- every change of ``o_clk_gate``, ``o_retain`` and ``o_settled_pstate``;
- DVFS_DONE, REDIRECT, TABLE_ADOPT and LOCK_TMO, stamped in the cycle after
  the decision, with their data (TABLE_ADOPT 0, LOCK_TMO the tag of the
  request that timed out), and STATUS.LOCK_TMO one cycle after the stamp;
- LIVE's busy bit, which reads 0 from the cycle in which DVFS_DONE is
  stamped;
- the boot: both requests of P0's ratio, the first one in the first cycle
  after reset, and every step after them.

Sequencer records take FIFO slots and meet full pending queues like every
other source, so a record of any source is in the same place in the
model's log as in the design's. A missing or extra sequencer record
therefore fails at the read of its slot, not only where it changes a
count.

Beyond the manifest seeds, the exact comparison ran dr5_emerg_raise on
seeds 1 to 50 in both simulators, and dr2_budget_edge, dr3_limit_sweep,
dr4_trip_sweep, dr7_table_commit, dr10_brake, dr13_droop_hold,
droop_vraise, stale_sensor, reset_midtraffic, parity_fallback,
lock_tmo_redirect, lock_at_timeout, redirect_at_done, adopt_at_timeout and
evt_pop_full on seeds 1 to 50 under Verilator and 1 to 6 under the other
simulator (dr2 to dr10 also on 7 to 10 or 11). Every run passed except
dr10_brake on seed 22 under Verilator, which stopped at an assertion of
the sequencer on a voltage move with the clock running while the settled
P-state was P1, in a raise out of P1 that the brake redirected to P2 after
the ungate. The ports agreed with the model. The steps allow that move,
because the ungate had come after the voltage and ratio reached an active
entry, so the assertion was stricter than the ordering rule. It now judges
a VID request by its target, and a second assertion checks the ungate
(design review row R4-8). The manifest keeps the run as dr10_brake_s22.
Its top-level draws changed when the hint tests were added and no longer
reach the case, so the unit test dvfs_brake_ungate drives it on purpose.

Decisions where the specification is open
-----------------------------------------

- A sticky STATUS bit shows in the cycle after the event that sets it is
  stamped (for THERM_LOST, in the cycle after it is set, that is two cycles
  after the replacing request). A W1C in the stamp cycle therefore meets the
  set, and the bit stays set.
- A PERIOD write is judged on bits 6:0 after byte strobes. Upper bits are
  ignored.
- With CAP_CFG.EN clear the cap state holds and the LIVE ceiling reads 15.
- The patch banks are not cleared at reset, so the CRC of a bank that was
  not loaded in full since the start of the run (CRC_FAIL data and
  PATCH_CRC_CALC) is not compared.
- The sequencer's table copy is compared with the committed table on VID
  and ratio only.
- A message on a link input while ``i_rst_n`` is low is lost with the input
  register and is not counted. Counting starts with a message in the first
  cycle after reset.
- Three readings taken here were later written into the specification:
  REDIRECT is stamped in the cycle after the lower command first shows
  (lock_tmo_redirect checks that cycle), a lock with the current tag in the
  cycle in which its wait times out ends the wait with no LOCK_TMO
  (lock_at_timeout), and STATUS.HIST_OVF is set only when a bin's overflow
  bit goes from 0 to 1, so it stays clear after a W1C while a saturated bin
  keeps counting (sat_hist_w1c).

Four-instance harness
---------------------

The harness (``dv/harness``) is a Verilator model of ``alb_quad.sv``, four
``alb_pcu`` instances on one clock, ``i_gtime`` and ``i_gsync``, driven from
C++ plant models: a regulator with latency, slew and settle, an FLL with lock
time, a thermal RC network, margin monitors driven by a current-step model,
and an activity generator built from inference phases. Each instance has its
own reset, APB driver, budget mailbox and plants. It runs only under
Verilator, because it is a C++ program.

The instances are joined in a chain through their link ports. The east side
of instance i feeds the west side of instance i+1 and the other way round,
and the outer sides of instances 0 and 3 are tied to 0. Every link direction
carries 0 to 4 extra register stages, the specification's maximum, chosen
per run with ``+link_delay=N`` (0 by default). ``alb_quad.sv`` also brings
out what each instance receives, so the harness sees both ends of a link.

Every instance has its own copy of the transaction-level model in
``dv/model``, the one that ``tb_top`` steps through DPI-C, with sequencer
prediction switched on as in ``tb_top``. The harness feeds it in every cycle
with the port traffic of its instance: reset, global time and sync, instance
number, completed APB accesses, budget mailbox, telemetry ready, margin codes
(from which the model forms the droop level), event increments, thermal
acknowledge and temperature, current-limit alert, brake pin, work pending,
the settle acknowledge and lock with their tags that the plants return, and
the sequencer outputs of the cycle, which the model checks against its own
prediction. The settled P-state that the model's quantizer, estimator,
telemetry, LIVE and histograms use is its own. The plants answer the design,
so the model sees exactly what the instance sees. A comparison starts in the
cycle after the first reset cycle.

Margin monitor plant
~~~~~~~~~~~~~~~~~~~~

The margin monitors follow the rail, the clock and the temperature, so
that the table VIDs hold a known guard band that a Vmin trim can find.

Plant assumption. At the FLL's actual ratio the silicon needs the VID of
the reset P-state table, interpolated linearly in ratio between P-states,
less a guard band G. G is 10 VID steps at 60 degC. Where the table VID is
180 it shrinks by 0.02 steps per kelvin above 60 degC, at VID 130 it is
flat, and at VID 80 it grows by the same slope, linear in the table VID
between, so a hot cluster needs more voltage at the top of the table and
less at the bottom. From 40 to 100 degC G stays within 0.8 steps of 10.
The plant's silicon keeps the reset table even when a test commits
another one.

Each monitor then reads::

   margin = nominal + (VID - need - 10) - step gain x current step

rounded and held to 0 to 32, where VID is the regulator model's actual
rail (not the request), need is the VID above at the FLL's actual ratio
and the junction temperature of the thermal model, and the current step
is the fast part of a load current step as a fraction of the full-array
current, after a follower with a 60-cycle time constant. In 15% of cycles
the margin moves by one count either way, and 20% of codes carry one
bubble that keeps the count.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - Nominal margin (sensors 0 to 3)
     - 27, 26, 27 and 28 counts
   * - Margin per VID step above the need
     - 1 count
   * - Guard band G at 60 degC
     - 10 VID steps (50 mV)
   * - Change of G with temperature
     - -0.02 steps/K at table VID 180, 0 at 130, +0.02 at 80
   * - Step gain
     - 14 counts per full-load step (18 in droop_latency and hint_launch,
       10 in model_random, 0 in corner_droop_vraise)

A rail at the table VID at 60 degC therefore reads the released nominal
margins, and a rail at the need reads 16 to 18 counts, about the reset
level-2 threshold. A trim of t steps lowers every margin by t counts.
The released plant added instead up to 3 counts, one per 50 ratio units
by which the ratio lay below the ``maxratio`` of the rail. A rail above
the need of the present ratio, as in the middle of a transition, now reads
one count more per step, which saturates at 32 within four to six steps.

Every harness test also integrates the plant power of each instance
(dynamic and leakage, as in the 100 us average) over the run as its
energy, and for every cycle adds the table VID less the trim in force and
the rail's actual VID to the sums of the settled P-state
(``o_settled_pstate``). trim_energy prints them as energy per instance and
as mean VIDs per P-state.

Model comparison
~~~~~~~~~~~~~~~~

In every cycle of every harness test, and for each instance, we compare with
the model:

- ``o_cmd_valid``, ``o_cmd_pstate``, ``o_cmd_reason`` and ``o_cmd_emerg``,
  so every command is checked for value, reason, emergency flag and cycle
- for each decision the model loads, that it leaves exactly at B+16 of the
  model's boundary
- ``o_issue_throttle``, ``o_droop_stretch``, ``o_droop_throttle``,
  ``o_therm_req``, ``o_budget_ready``, ``o_tel_valid`` and ``o_irq``
- every field of each telemetry record, the allocation and lease amounts
  included
- ``o_pslverr`` of every APB access, and the read data of every register
  whose value the model fixes in that cycle, under the model's mask
  (EVT_COUNT, STATUS.EVT_OVF and the sequencer busy bit of LIVE included)
- ``o_pready`` in every access phase from the third cycle out of reset
- the nine sequencer ports in every cycle, as in ``tb_top`` (see
  "Sequencer timing")
- each record popped through EVT_LO and the EVT_HI read after it, where the
  background traffic reads them

The sequencer checks are made inside the model, and the popped records are
checked by the log checker in ``dv/model``, so ``tb_top`` and the harness
share one copy of that logic. Every test ends by stopping the stimulus,
waiting up to 3,000 cycles for every sequencer to go idle and reading each
log until the design's and the model's are empty in the same cycle, then
reading STATUS and EVT_COUNT. A record predicted and not read within 600
reads fails the test. The event log is compared from the first cycle to
the last, drops and OVERFLOW records included, in every test.

A mismatch fails the test and prints the instance, the cycle, and the
expected and seen values (for a command, the offset from the last boundary
too). Each test prints how many commands, telemetry records, APB accesses,
regulator and FLL requests, gate and retention changes, settled P-state
changes and event records (and of those, sequencer records) were compared,
and fails if no decision, no sequencer request or no event record was
compared. It also prints the bus counts of "Bus traffic": access phases
with PREADY compared, transfers back to back, waited VISIT_DATA reads and
pops meeting a record write, summed over the instances.

Each instance's APB driver keeps a queue. Without idle mixing, a queued
transfer always follows the one before back to back, and the bus idles
only when the queue is empty. b16_shortest mixes in idle gaps (see
"Harness tests").

Plant and invariant checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness keeps checks of its own, written from the specification
independently of the model:

- every command at B+16 of a boundary predicted by the harness's own
  timebase, and no rise outside B+16
- the telemetry record against the harness's snapshot of B
- the command against every limit ceiling of the cycle before, and the FLL
  ratio at most the brake ratio 3 cycles after the pin
- the requested and the plant FLL ratio at most ``maxratio`` of the plant's
  rail with the trims in force in every cycle, that is at most the ratio of
  the highest P-state whose VID less its trim in force is at most the
  rail's actual VID, and a frequency raise at most that ratio of the
  settled VID. The trims in force of a cycle are those that the
  instance's model predicts for it (``trims_in_force`` of the lane), so
  with TRIM_EN clear they are 0 and the check is the released one.
- no VID request during a lock wait, no frequency raise before the settle
  acknowledge or timeout, above the command's ratio or with droop level 1 or
  above, and no gate or retention change during a handshake
- no VID request at or above the requested VID while the settle wait of an
  untrimmed request is open. A trimmed request (the model's latched trim
  above 0) can be cut by a higher VID, from a trim redirect or from a
  redirect to a lower P-state with a smaller trim, so its wait is exempt
- the droop outputs against a level model of the margin codes
- estimator reads against the fixed-point and double-precision models,
  which follow "Trim correction" of the specification (see below). The
  double-precision EWMAs move by exactly M / 2^(k+16) of the difference in
  every window, so the 0.5% bound is taken against the exact EWMA of the
  specified coefficient and not against its time constant
- P100B of the model at every cap tick against the harness's own boxcar
  and its double-precision bound (see "Cap step campaign")
- instances with the same sync history load their commands in the same
  cycles

Borrowing checks
~~~~~~~~~~~~~~~~

A lease tracker per instance follows the exchange from the link ports alone.
It works out the cap ticks and the tag from the harness's timebase and
judges every received message by the rules of "Dropped messages". It fails
a test on a message sent outside the REQ slot (T-64) or the GRANT slot
(T-48), a wrong tag, a REQ with a side or BORROW_EN clear or an amount other
than BORROW_REQ, a GRANT from a borrower or to a side whose REQ was not
accepted, an accepted REQ left unanswered, and a GRANT above LEND_MAX, its
half share or the REQ. A GRANT above 0 from a lender without LEND_EN,
CAP_CFG.EN or a budget written since reset fails too. The lease the
tracker derives must match the telemetry of every decision: ``g_in``,
``g_out``, ``alloc`` against the harness's own allocation, and the budget
field against clamp(A - G_out + G_in, 0, 0xFFFFF).

The conservation check runs at every decision boundary of any instance,
once the records of that boundary are in, because a mailbox commit can
change A, and with it E, at any boundary inside a lease. Each instance
counts with the budgets of its own latest boundary at or before that
cycle. The sum of the telemetry budget fields must not exceed the sum of
the budgets that the harness's allocator handed out. An instance whose
allocation has not come from a transfer since reset, or that has been
reset since its latest boundary, counts its handed-out budget on both
sides, so it drops out of the comparison, and an unwritten mailbox never
backs a loan. Two excesses are allowed, each exactly:

- the G_out of the leases that a lender lost to a reset: the lease in force
  from the reset to the cap tick that ends it, and a lease whose GRANT was
  sent before the reset from its own tick to the tick after
- G_out - A for a lender whose allocation at this boundary is below the
  G_out of the lease in force

Any other excess fails the test with the boundary and the three sums. Each
test prints how many boundaries were checked, how many were skipped
because an instance's latest boundary showed no budgets (a decision
abandoned by a restarting sync, or cut off by a reset before its
telemetry), and the largest accounted excess.

Issue hints
~~~~~~~~~~~

``alb_quad.sv`` gives every instance its own ``i_issue_hint`` and brings
out its ``o_pre_stretch``, both driven and read from the C++ side. With
``+hints=on`` or ``+hints=off`` the activity generator presents a level
hint ahead of every launch. A launch is the end of an idle phase, a rise of
a held level by a sixteenth of the array or more that a test asks for, or,
with a held level, the end of a 200-cycle bubble at idle that the generator
inserts every 8,000 engine cycles. The launch waits behind its hint for a
lead drawn from 12 to 31 engine cycles. The hint shows the lead left,
counts it down in every engine cycle, keeps valid with lead 0 until the
engine cycle in which the step issues, and drops valid in the next cycle.
Its step is round(16 x (new level - present level)) - 1, limited to 0 to
15, so a launch from idle to the full array is 15. While the hint is shown
``i_work_pend`` is high.

Plant assumption. A stretched cluster clock runs at half its rate, so one
engine cycle passes in every second reference cycle while
``o_pre_stretch`` or ``o_droop_stretch`` is high. The engine's progress
slows by that factor: the lead of a pending hint, the phase counts and a
launch ramp, and with the ramp the current step that drives the margin
monitors. The event rate and the current at a given point of the ramp are
kept, because a stretch lasts a few dozen cycles and halving the current
would turn every droop release into a new current step. The same
assumption holds in both hint modes, and a stretch from the droop
responder slows the engine as well.

With ``+hints=on`` the harness writes HINT_CFG (HINT_EN, STEP_MIN 8,
PSTATE_MIN 4, PRE 12, HOLD 32) and HINT_DUTY (DUTY_MAX 120) in the first
cycle and commits them. With ``+hints=off`` HINT_CFG keeps its reset value,
so the port carries the same hints and the unit ignores them. Without
``+hints`` the port stays idle and the plant is the released one, so the
released tests run as before.

The model takes ``i_issue_hint`` with the other inputs, and ``o_pre_stretch``
is compared with it in every cycle of every harness test, for each
instance. The harness also counts from the ports, since the last reset of
each instance, the cycles with ``o_pre_stretch`` high and the droop
entries, that is the rises of ``o_droop_stretch``, each marked by
``o_pre_stretch`` in the same cycle. An entry is at a launch when it falls
between the first cycle of the launch's hint and 240 cycles after its
issue. At the end of a hint test the harness reads the eleven hint
counters. The model compares every read, and the harness checks
PRE_CYCLES, DROOP_PRE and DROOP_BARE against its own counts of the cycles
before the read completed. A hint test fails if no launch was hinted, if
with HINT_EN set no hint was taken, or if with HINT_EN clear a hint was
counted or ``o_pre_stretch`` rose. ``droop_latency`` with hints also
counts the crossings whose crossing cycle had ``o_pre_stretch`` high, and
needs 20 of them.

Vmin trim in the harness
~~~~~~~~~~~~~~~~~~~~~~~~

The lane reads the trims in force of each cycle and the VIDs of the
sequencer's table copy from its instance's model before the model steps.
The frequency check against the rail, the mean trimmed VID per P-state and
the estimator reference use them.

The harness's estimator latches, in the first cycle of every window, the
trim in force of every active P-state and computes the corrected V2 and
VLEAK factors by the fixed-point steps of "Trim correction" (the squared
trimmed VID times TRIM_RSQ, then g sequential products of TRIM_LR), from
the committed table and the active TRIM_RSQ and TRIM_LR of that cycle. A
window whose P-state had a trim in force in its first cycle uses them.
Beside them it keeps V2 x ((VID - g) / VID)^2 and VLEAK x (LR / 2^15)^g in
real arithmetic for the double-precision results. The boxcar bound of a
window with corrected factors also holds the distance of the rounded
factors from the real ones, times the real dynamic and leakage sums.

With ``+trim=on`` a released test writes, in the first cycle, the droop
thresholds of trim_energy (15, 12 and 9, guard set 16, 13 and 10),
TRIM_TARGET 7 counts below each nominal margin, TRIM_CFG with TRIM_EN and
TRIM_CLEAN 1, and TRIM_CFG2 with TRIM_BLANK 1 and TRIM_HOLDOFF 2, the other
fields at reset, and commits them. At the end it reads the four trim
counters and the trims in force of every instance, prints them with the
trim moves seen at the ports (VID requests while the command is the
settled active P-state, within four cycles of an idle sequencer), the
cycles settled with a trim in force and the windows with corrected
factors, and fails if no trim rose. droop_latency pauses its directed
droops in the second half of every 100 us with trim on, because every
droop backs the trim off and restarts the clean count.

Trim under a binding cap
~~~~~~~~~~~~~~~~~~~~~~~~

The cap_trim_clean lines run the trim with margins that never limit it.
Every monitor reads 30 to 32 ones whatever the rail (nominal 31, no
dependence on the VID and no current step), so against the reset
TRIM_TARGET of 26 every window at a state is clean and each trim rises as
fast as the rules of "Rises" let it, up to TRIM_MAX. Each instance runs PERIOD 4,
QoS floor 2, utilization edges 100 to 700, a junction at 60 degC and a
held level of 0.6 (9 events a cycle at P15 on the MAC counters, following
the core clock). TRIM_CFG has TRIM_EN, TRIM_BACKOFF 2, TRIM_CLEAN from
``+trim_clean`` (the reset value of 50 without it) and the other fields at
reset, and TRIM_CFG2 is 0x000A0021 (TRIM_BLANK 1, TRIM_UP_HYST 2, the
reset temperature band, hold-off 0), committed in the first cycle. The
budget starts at 1.2 times the power at P15. After 500 us each instance
takes a budget drawn from the seed, 10% to 90% into a pair from P3/P4 to
P12/P13 at level 0.6. After another 600 us the level steps to a drawn
0.75 to 0.95 or 0.35 to 0.5 with the budget held. Every 100 us average
from 300 us to 600 us after each step must lie within 3% of the budget,
and the commands of the last 100 us of each stretch may span one P-state.
A stretch whose budget lies outside the powers at P2 and P15 with the trims
in force is not measured. Six measured stretches and one rise are
required. The test also prints, for the report only, the pair that holds
the budget with the trims in force at the end and its half tick share.

The cap_trim_clean lines have not been run on the design under the rise
rule of "Vmin trim".

``make sweep`` with the trim options (see "Closed-loop cap sweep") runs the
same configuration on the model alone: the budget grid at QoS floor P3 and
level 0.6 (48 budgets, 600 us of start budget with the trims rising, then a
cut or a raise, measured from 300 us to 900 us after the step), the same
grid with every budget held for 5 ms, and the 48 load steps of
``--cases=load``. The runs were::

   build/sweep/sweep --jobs=8 --floors=3 --budgets=48 --levels=0.6 \
       --trim-cfg=CFG --trim-cfg2=CFG2 --margins=clean
   build/sweep/sweep --jobs=8 --floors=3 --budgets=48 --levels=0.6 \
       --trim-cfg=CFG --trim-cfg2=CFG2 --margins=clean --measure-us=5000
   build/sweep/sweep --jobs=8 --cases=load --trim-cfg=CFG \
       --trim-cfg2=CFG2 --margins=clean

``make sweep SWEEP_ARGS='...'`` runs the same with ``SWEEP_JOBS`` jobs.
The base configuration is TRIM_CFG 0xNN642FF1 (TRIM_CLEAN NN in
hexadecimal, TRIM_MAX 15, TRIM_BACKOFF 2, TRIM_VID_MIN 100) and TRIM_CFG2
0x000A0021 (TRIM_BLANK 1, TRIM_UP_HYST 2, hold-off 0), and every other row
changes the fields it names. The plant rows leave out ``--margins=clean``,
so the margin monitors of the harness plant limit the trims and droops
back them off.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 16 16 16

   * - Setting
     - TRIM_CFG
     - TRIM_CFG2
     - Budget grid: measured, over 3%, worst
     - 5 ms holds: measured, over 3%, worst
     - Load steps: over 3%, worst
   * - Trims off
     - reset
     - reset
     - 48, 0, 1.40%
     - 48, 0, 1.59%
     - 0, 2.77%
   * - TRIM_CLEAN 2
     - 0x02642FF1
     - 0x000A0021
     - 45, 0, 1.54%
     - 44, 0, 2.44%
     - 0, 2.69%
   * - TRIM_CLEAN 50
     - 0x32642FF1
     - 0x000A0021
     - 46, 0, 2.62%
     - 44, 0, 2.67%
     - 0, 2.76%
   * - TRIM_CLEAN 255
     - 0xFF642FF1
     - 0x000A0021
     - 48, 0, 2.35%
     - 45, 0, 2.61%
     - 0, 2.75%
   * - TRIM_MAX 4, TRIM_CLEAN 2
     - 0x026424F1
     - 0x000A0021
     - 47, 0, 1.52%
     - 47, 0, 2.22%
     - 0, 2.74%
   * - TRIM_MAX 4, TRIM_CLEAN 50
     - 0x326424F1
     - 0x000A0021
     - 47, 0, 2.62%
     - 47, 0, 2.68%
     - 0, 2.76%
   * - TRIM_MAX 4, TRIM_CLEAN 255
     - 0xFF6424F1
     - 0x000A0021
     - 48, 0, 2.35%
     - 47, 0, 2.61%
     - 0, 2.75%
   * - TRIM_BLANK 0, TRIM_CLEAN 2
     - 0x02642FF1
     - 0x000A0020
     - 45, 0, 1.54%
     - 44, 0, 2.44%
     - 0, 2.69%
   * - TRIM_BLANK 0, TRIM_CLEAN 50
     - 0x32642FF1
     - 0x000A0020
     - 46, 0, 2.62%
     - 44, 0, 2.67%
     - 0, 2.76%
   * - TRIM_BLANK 3, TRIM_CLEAN 2
     - 0x02642FF1
     - 0x000A0023
     - 45, 0, 1.54%
     - 44, 0, 2.44%
     - 0, 2.69%
   * - TRIM_BLANK 3, TRIM_CLEAN 50
     - 0x32642FF1
     - 0x000A0023
     - 46, 0, 2.62%
     - 44, 0, 2.67%
     - 0, 2.76%
   * - TRIM_UP_HYST 0, TRIM_CLEAN 2
     - 0x02642FF1
     - 0x000A0001
     - 45, 0, 1.54%
     - 44, 0, 2.44%
     - 0, 2.69%
   * - TRIM_UP_HYST 0, TRIM_CLEAN 50
     - 0x32642FF1
     - 0x000A0001
     - 46, 0, 2.62%
     - 44, 0, 2.67%
     - 0, 2.76%
   * - TRIM_UP_HYST 5, TRIM_CLEAN 2
     - 0x02642FF1
     - 0x000A0051
     - 48, 0, 1.39%
     - 48, 0, 1.69%
     - 0, 2.75%
   * - TRIM_UP_HYST 5, TRIM_CLEAN 50
     - 0x32642FF1
     - 0x000A0051
     - 48, 0, 1.39%
     - 48, 0, 1.69%
     - 0, 2.75%
   * - TRIM_BACKOFF 1, TRIM_CLEAN 2
     - 0x02641FF1
     - 0x000A0021
     - 45, 0, 1.54%
     - 44, 0, 2.44%
     - 0, 2.69%
   * - TRIM_BACKOFF 1, TRIM_CLEAN 50
     - 0x32641FF1
     - 0x000A0021
     - 46, 0, 2.62%
     - 44, 0, 2.67%
     - 0, 2.76%
   * - Hold-off 8, TRIM_CLEAN 2
     - 0x02642FF1
     - 0x080A0021
     - 45, 0, 1.54%
     - 44, 0, 2.44%
     - 0, 2.69%
   * - Hold-off 8, TRIM_CLEAN 50
     - 0x32642FF1
     - 0x080A0021
     - 46, 0, 2.62%
     - 44, 0, 2.67%
     - 0, 2.76%
   * - Plant margins, TRIM_CLEAN 2
     - 0x02642FF1
     - 0x000A0021
     - 48, 0, 1.40%
     - 48, 0, 1.59%
     - 0, 2.77%
   * - Plant margins, TRIM_CLEAN 50
     - 0x32642FF1
     - 0x000A0021
     - 48, 0, 1.40%
     - 48, 0, 1.59%
     - 0, 2.77%
   * - Plant margins, TRIM_BACKOFF 1, hold-off 8, TRIM_CLEAN 2
     - 0x02641FF1
     - 0x080A0021
     - 48, 0, 1.40%
     - 48, 0, 1.59%
     - 0, 2.77%

No run of this rule had a span of more than one P-state or a
double-precision check outside its bound. With TRIM_EN clear the grid ``--floors=3 --budgets=48
--levels=0.6,1.0`` and ``--cases=load`` print the same output as under the
rule of release 1.5, line for line. TRIM_UP_HYST 5 lies above the headroom
of 4 to 6 counts that these margins give, and the plant's monitors read 26
to 28 against the reset TRIM_TARGET of 26, so in those rows no trim rises.
TRIM_BLANK, TRIM_BACKOFF and the hold-off change no figure with these
margins, because the stay count and the command, not the clean count, set
when a trim rises, and no droop occurs.

The model selftest works both new conditions through by hand. A unit held
at P4 by a command of P4 with a reason other than CAP rises at the tenth,
twentieth and thirtieth rise slot to t_4 = 3 with t_5 = 0, so a cluster that
the policy holds at one state keeps gaining trims. With reason CAP the same
unit stays at 3 and its stay count at 10. A command that leaves P4 under CAP
takes one rise from t_4 = t_5 = 0 and none after it.

We tried these rules in the model before the present one, as sweep
options that commit ba0e874 still has. A cell gives the runs over 3% at
TRIM_CLEAN 2, 50 and 255, then the worst 100 us average of them, and a dash
marks a value that was not run.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Rule
     - Budget grid
     - Load steps
     - 5 ms holds
   * - Rule of release 1.5 (a rise at any tick, the table from the trims in force, ``--trim-law=released``)
     - 28, 5, 0; 6.08%
     - 33, 10, 0; 7.74%
     - 28, 12, 4; 6.08%
   * - At most one rise in ten cap ticks at a state
     - 0, -, -; 2.45%
     - 2, -, -; 4.57%
     - -
   * - No rise above t_(k+1) + 1, at every tick
     - 1, 0, -; 3.12%
     - 0, 2, -; 3.36%
     - 1, 0, -; 3.12%
   * - Both bounds above
     - 0, 0, -; 1.65%
     - 1, 1, -; 3.02%
     - 0, 0, -; 2.30%
   * - Table from the requested trims
     - 27, -, -; 6.15%
     - -
     - -
   * - Downward trim move only in B+16 of a tick whose command is the state
     - 41, -, -; 5.21%
     - -
     - -
   * - Table from the requested trims, downward move only at a tick
     - 36, 3, 0; 5.62%
     - 42, 13, 0; 11.73%
     - 36, 15, 3; 5.62%
   * - Rise on leaving, table from the requested trims
     - 4, 1, 0; 3.77%
     - 9, 10, 0; 5.68%
     - 10, 16, 8; 4.60%
   * - Rise on leaving, no rise above t_(k+1) + 1 at every tick
     - 0, 0, 0; 2.63%
     - 1, 2, 1; 4.26%
     - 0, 0, 0; 2.67%
   * - Rise on leaving, table from the requested trims, no rise above t_(k+1) + 1 at every tick
     - 0, 0, 0; 2.62%
     - 0, 0, 1; 3.46%
     - 0, 0, 0; 2.67%
   * - The same with t_(k+1) + 2
     - 0, 0, 0; 2.44%
     - 2, 1, 0; 5.47%
     - 0, 0, 0; 2.62%

Memory-bound activity
~~~~~~~~~~~~~~~~~~~~~

Memory-bound work (decode, weight streaming) issues part of its events at
a rate set by memory bandwidth, not by the cluster clock, so its activity
per core cycle rises as the frequency falls. With ``+mem=on`` the activity
generator runs such a profile. Each compute phase draws its kind:

* memory-bound with probability 0.5, with a share uniform in 0.4 to 0.7
* compute-bound otherwise, with a share uniform in 0 to 0.1

Without phases, where a test holds a level as the cap lines do, every
level that the test sets starts a compute phase and draws again, and a
budget step alone does not. The draws come from a generator of their own,
seeded from the test's seed and the instance, so every other draw of the
lane is the one it makes without the profile.

Of the events of a phase at intensity l and FLL ratio r, a share s keeps
the rate that it has at P15 in every reference cycle, and the rest scales
with the ratio as before::

   rate = 15 x l x mix x ((1 - s) x r / 800 + s)

The shared part stops while the clock is gated and keeps its rate in a
stretched cycle, as the rest does. The share stays with the drain and the
idle gap after its phase until the next phase draws. The power at a
P-state that the cap lines and the campaign take as the need of a load
uses the same share. Without ``+mem`` the share is 0 and the plant is the
released one. The released lines est_accuracy and cap_step_p4 gave the
same log, line for line, before and after the profile was added.

The lines of the profile ran under the law of the specification with
``make test TEST_SET=all TEST_SIMS=verilator TESTS='_mem$'``, and every
one passed with no mismatch against the model:

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Line
     - Figure
     - Shares drawn
   * - cap_step_p4_mem
     - worst 100 us average 2.78%, span one P-state
     - 0.020 to 0.668
   * - cap_step_p64_mem
     - worst 100 us average 2.95%, span one P-state
     - 0.031 to 0.642
   * - est_accuracy_mem
     - 27,960 reads bit-exact, 0.18% from the double-precision model
     - per phase
   * - b16_shortest_mem
     - 8,004 commands, every one 16 cycles after its boundary
     - per phase
   * - cap_campaign_p4_mem
     - 5 stretches measured, 1 not reachable, worst 1.26%, span one
     - 0.045 to 0.585
   * - cap_campaign_floor3_mem
     - 7 measured, 1 not reachable, worst 1.84%, span one
     - 0.004 to 0.615
   * - cap_campaign_floor2_mem
     - 7 measured, 1 not reachable, worst 2.19%, span one
     - 0.030 to 0.626

The worst windows of the two cap_step lines are those of instance 2,
which drew a memory-bound share of 0.57 and runs in P6 to P10.

With the idle windows and the per-state activity of "Power prediction" we
ran the released _mem lines again with ``python3 tools/run_tests.py --set
release --sims verilator --jobs 3`` and their names in ``--filter``, before
and after the idle threshold of 64 cycles, with the same figures. All
passed with no mismatch against the model. The cap figures changed to
0.94% for cap_step_p64_mem (instance 2 again, share 0.573), 1.25% for
cap_campaign_p4_mem, 1.90% for cap_campaign_floor3_mem and 1.08% for
cap_campaign_floor2_mem, each with the same stretches measured and not
reachable and a span of one P-state. est_accuracy_mem read 27,960 values
bit-exact at 0.18% and b16_shortest_mem 8,004 commands, as before.
cap_step_p4_mem, a CI line, was not run here. The sweep
finds the misses of this law at some budgets of the lowest pairs after a
cut, which these seeds do not place (see ``doc/known_issues.rst``).

Harness tests
~~~~~~~~~~~~~

The tests are listed in ``dv/harness/tests.list``, one seed each.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it covers
   * - droop_latency
     - 1,500 us of droops of 1 to 12 cycles on random monitors, with brake
       and current-limit pulses, budget updates and background APB traffic.
       Stretch and throttle latency of at least 1,000 crossings. The event
       log is left open from the first dropped event.
   * - droop_latency_log
     - droop_latency with the whole event log compared. Marked as a known
       failure (see below).
   * - b16_shortest
     - 2,000 consecutive periods at PERIOD 1 with background APB traffic,
       patch loads and switches and budget updates. One instance takes
       telemetry 30% of the time. Visit counting runs, and the background
       traffic adds VISIT_ADDR writes followed by one to three VISIT_DATA
       reads. A queued transfer follows the one before back to back with a
       probability of 50%, else after one to three idle cycles.
   * - cap_step_p4, cap_step_p64
     - Load and budget steps at PERIOD 4 and 64. The 100 us average power
       must stay within 3% of budget from 300 us after each step, and the
       command span within one P-state.
   * - est_accuracy
     - Estimator reads with different weights and shifts per instance,
       EWMA coefficients away from the reset ones on instance 2 (M_p10
       12345, M_p100 and M_p1ms 65535, M_util 40000) and two off-grid
       syncs.
   * - corner_droop_vraise
     - A droop a few cycles into every VID raise, half of them crossing only
       the guard set. Two instances settle by timeout.
   * - corner_trip_before_fraise
     - A trip from 3 cycles before to 3 cycles after the settle acknowledge
       that allows a frequency raise, four times at each offset.
   * - corner_stale3
     - A thermal sensor silent until STALE binds at the third silent
       period boundary, then answering again, at PERIOD 4, 1 and 7.
   * - corner_reset_midslew
     - Resets of 1 to 40 cycles in mid-period while the regulator slews,
       each followed by an APB read in the first cycle after reset.
   * - corner_reset_stale_lock
     - The FLL runs on through the reset and locks 186 or 754 cycles after
       it takes a request. Each instance goes between P3 and P4 until its
       FLL tag is 0, raises to P15 (ratio 800, tag 1) and is reset for two
       cycles so that the lock of that request lands in the cycle of the
       boot's first request (instances 0 and 1) or one cycle later (2 and
       3). The test fails unless both land as placed. In every other line
       the FLL plant takes the design's ratio during a reset.
   * - dr9_period_skew
     - PERIOD written at different times in each instance. The boundaries
       must be the same in every instance after the next sync.
   * - model_random
     - 2,000 us at PERIOD 1, 2, 4 and 5 with limit, floor, policy and cap
       settings rewritten and committed every 62.5 us, forced temperatures,
       silent sensor spells, brake and current-limit pulses, droops, patch
       loads with changed and parity-faulty entries and some with a wrong
       CRC, patch reverts and cancels, histogram freeze and clear, random
       register reads, a restarting sync in B+5 of a cap tick, another in
       B+16, and a sync on a full boundary. Register traffic starts after
       S0, because a read in S0 is the open case of sync_cycle_access. The
       event log is left open from the first dropped event.
   * - model_random_log
     - model_random with the whole event log compared. Marked as a known
       failure (see below).
   * - reset_sync_edges
     - Three instances leave reset so that a sync falls in their last reset
       cycle, in the first cycle after reset and in the second. The first
       is ignored and the other two align.
   * - patch_ctrl_apart
     - PATCH_CTRL requests written one at a time so that they meet: a
       revert cancelled before its boundary, a check cancelled or reverted,
       a pending revert dropped by ARM, reverts and cancels with nothing
       pending, and a revert out of fallback.
   * - patch_ctrl_together
     - ARM, REVERT and CANCEL written together in each combination, and
       REVERT with ARM over a pending revert.
   * - sync_cycle_access
     - Register reads and writes completing in S0, in later sync cycles, in
       the cycle of a restarting sync and in a boundary with a commit.
   * - borrow_b1
     - A capped instance beside an idle lender. Its need is measured
       uncapped, then A is set 2.8 W below it with R = 3 W. The first REQ
       must come at the first exchange after the first CAP command and the
       loan must start at that tick. From 300 us on, for 1 ms, the 100 us
       average must stay within 3% of E, the command within one P-state in
       every 100 us block and E constant. With ``+trace=1`` the borrower's
       telemetry is printed at every decision from the loan on, beside the
       harness's own 100 us average and the steady need of the load.
   * - borrow_b1_direct
     - The set-up of borrow_b1 with borrowing off. One cap tick after the
       first CAP command the budget is raised through the mailbox to A + R
       or to 1.5% below the power at P15, whichever is lower, so that the
       cap holds the average just below the top P-state after a cut and a
       raise 10 us apart. The same checks run from 300 us after the raise
       is in force.
   * - borrow_b1_settled
     - The case of borrow_b1 from a settled cap.
       The need at P15 is read warm, after 1 ms at load, and A is set
       2.5 W below it, so E = A + 3 W lies 0.5 W above it. The borrower
       runs capped at A with borrowing off for 600 us before BORROW_CFG is
       committed. It must ask at the first exchange after the commit and be
       granted. Every lease must then carry the full loan, E must stay at
       A + R, and from 300 us after the first loan, for ten 100 us blocks,
       every block average must be within 3% of E and the command must
       span at most one P-state.
   * - borrow_cap_target
     - The cap target under borrowing where the cap binds. The borrower
       runs a full load with A 38 W, capped between P13 and P14, and
       borrows R = 3 W from an idle lender (E 41 W, against a need of
       46.7 W at P15). From 300 us after the first lease with a loan, for
       ten 100 us blocks, every block average must be within 3% of E, the
       command must span at most one P-state in every block, and E must
       stay at A + R from the first loan on.
   * - borrow_lender_step
     - The lender's load steps from idle to full. It must stop lending
       within 200 us, lend nothing more while loaded and hold its own
       budget within 3% from 300 us after the step.
   * - borrow_two_ask
     - Both neighbours ask one lender. It must lend to both sides, neither
       above half of LEND_MAX.
   * - borrow_all_capped
     - Every instance capped with borrowing and lending on. Requests are
       sent and no GRANT is.
   * - borrow_reset_each
     - Each instance reset alone in mid-lease, in its own phase, each reset
       ending in the cycle a REQ or GRANT reaches it, with one extra link
       stage. Lender 1 is reset after its GRANT (first bounded case),
       borrowers 0 and 2 after their REQ, lender 3 inside a lease. A sync on
       the grid realigns each.
   * - borrow_realign
     - The middle lender reset and realigned by a sync on the grid for its
       neighbours. Lending on both its links must resume, and LINK_ERR must
       be logged at most twice (once per side) for the run of drops while it
       was unaligned. Then instance 0 is reset and aligned by FREE_START with
       no sync to follow, and must run no exchange.
   * - borrow_chain_resync
     - At PERIOD 3, a restarting sync 40 cycles before a cap tick and one on
       a cap tick that is no period boundary. Every lease must end at each
       sync and loans must start again later.
   * - borrow_latency4, borrow_latency2
     - borrow_b1's exchange with 4 and 2 extra link stages, at a load of
       0.7 instead of 0.8, with the same checks of the 100 us average and
       the command span.
   * - borrow_b3
     - A lender reset after its GRANT, then its allocation lowered below its
       G_out at the tick that starts a lease and inside another lease. Both
       bounded cases must be seen at a cap tick and accounted.
   * - borrow_b4
     - 3 ms with a lender whose surplus is about 2 W against two REQs of
       3 W. The lender's log is not read during the run, and EVT_COUNT must
       show no dropped event before the final drain. LEASE records are
       counted.
   * - borrow_chain_b5
     - A lender whose mailbox was never written, and one with CAP_CFG.EN
       clear, must answer every REQ with a GRANT of 0.
   * - hint_launch_on, hint_launch_off
     - 1,000 us of inference phases with idle spells of 1,000 to 4,000
       cycles and fast launches (16 to 64 cycles to a level of 0.8 to 1.0),
       each behind a hint, on one seed with HINT_EN set and clear, a sync
       every 40 us and one reset of each instance at its own time. The
       droop entries at launches are reported as a measured figure, not a
       target.
   * - trim_energy_on, trim_energy_off
     - 4,000 us of inference phases on one seed (compute phases of 500 us
       to 1 ms between idle spells of 20 to 100 us), warm at 60 degC, with
       instances 0 and 1 uncapped and 2 and 3 under budgets of 22 W and
       17 W. Both lines lower the droop thresholds to 15, 12 and 9 (guard
       set 16, 13 and 10). trim_energy_on also sets TRIM_TARGET to 7 counts
       below each nominal margin (20, 19, 20 and 21) and TRIM_EN, with the
       other trim fields at reset, and trim_energy_off leaves every trim
       register at reset. The test prints the plant energy of each
       instance and, per P-state, the share of settled cycles, the mean
       trimmed VID and the mean rail VID, per instance the mean trim and
       the mean rail below the table over P2 to P15, and with trim on the
       four trim counters and the trims in force at the end. These are
       measured figures, not targets (see "Results with Vmin trim").
   * - trim_hints_on
     - trim_energy_on on the same seed with ``+hints=on``, for trims with
       pre-stretched launches.
   * - droop_latency_trim, b16_shortest_trim, cap_step_p4_trim,
       est_accuracy_trim
     - The released target tests on their seeds with ``+trim=on`` (see
       "Vmin trim in the harness"). Each must also see one trim rise or
       more.
   * - droop_latency_hints, b16_shortest_hints, cap_step_p4_hints,
       est_accuracy_hints
     - The released target tests on their seeds with ``+hints=on``. The
       droop test must also see 20 crossings inside a pre-stretch. The
       released lines run without hints.
   * - cap_campaign_p1, cap_campaign_p4, cap_campaign_p64
     - The cap step campaign (below) at PERIOD 1, 4 and 64. Instance 1
       borrows from an idle instance 0, and instances 2 and 3 run with
       borrowing off.
   * - cap_campaign_p4_all, cap_campaign_p4_s44
     - The campaign at PERIOD 4 on all four instances, borrowing off, on
       two seeds.
   * - cap_campaign_floor3, cap_campaign_floor3_s51,
       cap_campaign_floor3_s52, cap_campaign_floor3_p1,
       cap_campaign_floor3_p64
     - The campaign with the QoS floor at P3 instead of P4: three seeds at
       PERIOD 4 (s52 with borrowing), one at PERIOD 1 with borrowing and one
       at PERIOD 64.
   * - cap_campaign_floor2, cap_campaign_floor2_s62, cap_campaign_floor2_s63,
       cap_campaign_floor2_p1, cap_campaign_floor2_p64
     - The campaign with the QoS floor at P2: three seeds at PERIOD 4 (s62
       with borrowing), one at PERIOD 1 with borrowing and one at PERIOD 64.
   * - cap_campaign_floor1
     - The campaign with the QoS floor at P1, at PERIOD 4, borrowing off. Its
       budgets near the floor lie between the powers at P1 and P2, a pair
       that the specification does not hold to 3% (see "Cap step campaign").
   * - visit_counts
     - 1,500 us of inference phases at PERIOD 1 (compute phases of 4,000 to
       40,000 cycles at a level of 0.3 to 1.0 between idle spells of 1,000
       to 8,000 cycles), VISIT_EN set and committed in the first cycle, with
       budgets of 60, 30, 22 and 17 W and junctions at 45 to 90 degC. Each
       instance then sets SWAP, polls VISIT_STATUS until EPOCH_READY, reads
       VISIT_COUNTED, writes VISIT_ADDR 0 and reads all 4,096 entries
       through VISIT_DATA. Every entry must equal the count of the model's
       held bank at that index, no read may return PSLVERR, and the entries
       must add up to VISIT_COUNTED. The number of distinct states visited
       per instance is reported as a measured figure (see "Results with
       visit counters").
   * - b16_shortest_auth
     - b16_shortest on its seed with ``+auth=on``. Every instance has
       ``i_auth_required`` high from reset, a random key with
       ``i_auth_key_valid`` high and a fuse floor of 0 to 4 of its own.
       Every patch load writes PATCH_VERSION and PATCH_TAG0 to PATCH_TAG7
       before ARM, with the tag that the model's HMAC gives for the table,
       version and CRC that the load wrote. One load in eight has one tag
       bit flipped. Of the others, about one in eight takes a version one
       to three below the effective floor, and the rest a version from the
       floor to two above it. Once PATCH_STATUS reads state 0 after an ARM,
       the harness reads AUTH_STATUS and requires the expected result and
       reason, its own failure count and the authenticated flag. The test
       needs four passes or more and one refusal for each reason, besides
       the targets of b16_shortest.
   * - cap_step_p4_mem, cap_step_p64_mem, est_accuracy_mem,
       b16_shortest_mem
     - The released target tests on their seeds with ``+mem=on`` (see
       "Memory-bound activity"). cap_step_p4_mem runs in CI.
   * - cap_campaign_p4_mem, cap_campaign_floor3_mem,
       cap_campaign_floor2_mem
     - The cap step campaign with ``+mem=on`` at QoS floors P4 (borrowing
       on), P3 and P2, on the seeds of cap_campaign_p4,
       cap_campaign_floor3 and cap_campaign_floor2.
   * - cap_step_p4_bubble
     - cap_step_p4 with ``+gaps=on``: every held load stops for 1 us in
       every 10 us, with work pending low and no events, and ramps back
       over 120 cycles. The gap covers one estimator window at instances 0
       and 2 and spans two at instances 1 and 3, and starts 400 or 600
       cycles after a cap tick, so that every decision boundary sees work
       pending. The 3% target and the span apply as in cap_step_p4.
   * - cap_idle_gap
     - Inference phases of 100 to 300 us between idle gaps of 20 to 60 us
       at level 1.0 or 0.7, QoS floor 2, utilization edges 100 to 700,
       with the budget 30% or 70% into P3/P4, P6/P7 or P10/P11. The
       largest excess of a 100 us average over the budget from 300 us
       after it is reported, not required, because no load holds for
       300 us. Three launches or more per instance, the budget in effect
       and the model comparison are required.
   * - cap_step_p4_hintload, cap_step_p4_droopload, cap_step_p4_dipload
     - A held load at 8/15 of a full array (5/15 for dipload) at PERIOD 4,
       QoS floor 0 and utilization edges 100 to 700, with no budget for
       500 us after the first sync. The budget is then placed 50, 25, 75
       and 50% into the model's PRED of P8 and P9 on instances 0 to 3,
       and 400 us later the load steps to 11/15 (12/15) on instances 0 to
       2 and back to 8/15 (0.6) on instance 3. From the step on the
       activity generator presents a full-array hint every 200 to 300
       cycles with HINT_EN and PSTATE_MIN 2 committed 20 us before it
       (hintload), a level-1 droop of 2 to 10 cycles on one monitor
       every 297 to 363 cycles (droopload), or a gap of 70 to 90 cycles
       with work pending low and no events in every estimator window
       (dipload). Every 100 us average from 300 us to 900 us after the
       step must lie within 3% of the budget, with a span of one P-state
       in every 100 us block, and the budget between the powers at P2
       and P15 of the load after the step.
   * - cap_step_p4_gapload (CI), _s86, _s87, cap_step_p4_gapload_short
       (CI), _s88
     - The reset configuration with POLICY_CFG 0x02F, so the ceiling alone
       sets the command, at PERIOD 4 and 60 degC. A held load of 4/15 of a
       full array (4 events a cycle on the MAC counters at P15) with work
       pending. After 500 us the budget of every instance is placed midway
       between PRED(8) and PRED(9) as read over APB, and 400 us later the
       load steps to a full array (15 events a cycle at P15). From the
       step every estimator window holds one gap of 200 to 260 cycles
       (100 to 150 for _short), drawn per window and inside it, with work
       pending low and no events. Every 100 us average from 300 us to
       600 us after the step must lie within 3% of the budget, with the
       span and budget checks of the lines above and the model
       comparison. Seed 87 misses the target (3.54%) and is marked as a
       known failure.
   * - cap_step_p4_gapload_long (CI), _s111
     - Review row G-3. This line and the next five (``+test=cap_count_load``)
       drive the event counters straight, with the sensor held at 60 degC
       and PERIOD 4. While the clock runs and work is pending each counter
       takes L x ratio / 800 events a cycle on average, or L x ((1 - f) x
       ratio / 800 + f) with a share f at a fixed rate. The mean of
       POWER_1US over the latest 100 windows must lie within 3% of the
       budget at every window from 300 to 600 us after the step, with a
       span of one P-state in every 100 us block. Here POLICY_CFG is
       0x02F, L is 4 for 500 us after the first sync, the budget is placed
       halfway between PRED(8) and PRED(9), and 400 us later L 15 starts
       with one gap of 300 to 360 cycles in every window. Both seeds miss
       the target (about 5.4%) and are marked as known failures.
   * - cap_step_p4_altload_p11 (CI), _s113
     - Review row G-1, load (a). POLICY_CFG 0x02F and a level alternating
       with 0.3 of itself every five windows, the change 336 cycles into a
       window. 500 us at L 7.5, the budget placed 16% into P11/P12, 500 us
       at L 15, then the step to L 7.5.
   * - cap_step_p4_altload_p4 (CI), _s115
     - Review row G-1, load (b). As _p11 with L 7.5 stepping to 15, a
       factor of 0.55, the change 151 cycles into a window, QOS_FLOOR 3
       and the budget 82% into P4/P5.
   * - cap_step_p4_altload_p12 (CI), _s117
     - Review row G-4, load (c). As _p11 with L 15 stepping to 5.25, a
       factor of 0.43 every two windows, the change 269 cycles into a
       window, QOS_FLOOR 2 and the budget halfway into P12/P13.
   * - cap_step_p4_stepload (CI), _s119
     - Review row G-2. The reset policy with QOS_FLOOR 2, 500 us at L 15,
       a budget of 7,608 mW, 500 us at L 5.25, then the step to L 15.
   * - cap_step_p4_stepload_share (CI), _s121
     - Review row G-5. As stepload with L 5 stepping to 10, half of the
       events at a fixed rate (``+share=0.5``) and the budget 12% into
       P7/P8.
   * - cap_trim_clean50 (CI), cap_trim_clean50_s91, _s92, _s93, _s97,
       _s101, cap_trim_clean2, cap_trim_clean2_s91, _s92, _s93
     - Vmin trim under a binding cap with margins that never limit the
       trim, at the reset TRIM_CLEAN of 50 windows and at 2 (see "Trim
       under a binding cap").
   * - cap_trim_clean2_b3627 (CI), cap_trim_clean2_b3627_s91 to _s95
     - The clean2 case with the budget of every instance set to
       3,627 mW by ``+budget=3627`` (34% into P3/P4 at level 0.6), on
       six seeds. The load steps are drawn as in the other lines.

Cap step campaign
~~~~~~~~~~~~~~~~~

The campaign checks the cap target after budget and load steps. Each
stepping instance runs a busy cluster whose utilization edges (100 to 700)
make the policy ask for a raise at every activity level, so that the cap
sets the command, with a QoS floor at P4, or P3, P2 or P1 with ``+floor``.
Each floor from P2 to P4 runs three seeds or more at PERIOD 4 and one seed
each at PERIOD 1 and PERIOD 64, with borrowing on some lines and off on
others. Its plan is drawn from the test's seed:

- a start of 500 us at one activity level and budget, which is not
  measured because it begins at reset;
- two pairs of steps, each pair 10 to 200 us apart and followed by 550 to
  620 us of hold. A pair is two budget steps, a load step then a budget
  step, a budget step then a load step under that budget, or two load
  steps with a budget step at the second;
- activity levels of 0.25, 0.35, 0.5, 0.7 and 1.0 of the full MAC array,
  where a load step changes the level, and so the power at every P-state,
  by a factor of 0.5 to 2;
- budgets placed on a log scale between 1.06 times the power at the floor
  P-state and 0.985 times the power at P15 for the level in force, a fifth
  of them within the lowest 5% of that scale and a fifth within the
  highest 5%.

The power at a P-state is computed by the harness from the activity
generator's counter mix, the weights, the table and the junction
temperature of the moment. A borrowing instance gets an allocation R below
the placed budget, so that its effective budget E with the loan lands on
it. Every stretch of constant E and activity level that lasts 400 us or
more, after the start, is measured from 300 us after it begins to its end:

- the harness's own 100 us average of the plant power, sampled every
  microsecond, must stay within 3% of E;
- the command must span at most one P-state in every 100 us block.

A stretch is not measured when E lies outside the powers at the floor
P-state and at P15 at any sample, which can happen after a load step under
a kept budget. Each stretch prints its level, E, the two bounding powers,
the pair of adjacent P-states whose powers hold E and that pair's half
tick share, the worst error and the span, and the test prints the count of
measured and unreachable stretches and fails with fewer than four measured.

The half tick share of a pair b, b + 1 is (P(b+1) - P(b)) / (20 P(b)): the
largest distance of the nearest count of upper ticks out of ten from a
budget of the pair, taken at the pair's lowest budget (specification, "Cap
controller"). From the reset table and the harness plant (the activity mix,
weights 1024, leakage 1000 + 300 per segment, at activity levels 0.25 to
1.0 and a junction of 40 to 80 C) it is:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Pair
     - Half tick share
     - At level 1.0, 60 C
   * - P0/P1 (QoS floor 0)
     - 4.77%
     - 4.77%
   * - P1/P2
     - 10.72 to 53.46%
     - 44.32%
   * - P2/P3
     - 1.62 to 2.11%
     - 2.07%
   * - P3/P4
     - 1.39 to 1.70%
     - 1.68%
   * - P4/P5
     - 1.23 to 1.44%
     - 1.43%
   * - P5/P6 to P13/P14
     - 0.65 to 1.26%, falling with b
     - 1.25 to 0.68%
   * - P14/P15
     - 0.97 to 0.98%
     - 0.98%

With the leakage left out (dynamic power only, ratio x V squared) P2/P3 is
2.29%. Only P1/P2, and P0/P1 where the floor is P0, exceed 3%. A stretch
whose E lies in such a pair (the P1 floor of cap_campaign_floor1) is
measured and printed with the pair's share, counted apart
(``_wide_pair_steps``, ``_wide_pair_power_error`` and
``_wide_pair_half_share`` in the metrics) and only its span is required;
the 3% target applies to every other stretch.

The figures below are from ``make test TEST_SET=all TEST_SIMS=verilator``
with the harness lines named in ``TESTS``, on the tree with the prediction
fix for launch windows and for the window before a stretch (commit
214ec03), read from the "campaign inst" lines of each log. The 42 harness
lines of the cap, borrowing, hint, trim and visit figures were run again
in the same way on the tree that lands, after three timing restructurings
(see ``doc/implementation.rst``), and every line passed with the same
figures. A stretch is counted once, and its worst 100 us average
is its largest distance from the budget over all samples from 300 us on.
Every line passes, and none is marked as a known failure. No comparison
with the model failed in any line, and the boxcar stayed within its
double-precision bound. The harness does not run the double-precision
model of the predicted-power law (only ``make sweep`` does). It checks the
law through the commands and register reads that it compares with the
fixed-point model, and does not bound I, E' or n in real arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 16 18 16

   * - Test
     - Stretches measured
     - Not reachable
     - Worst 100 us average
     - Worst, idle windows and per-state activity
     - Widest span
   * - cap_campaign_p1
     - 4
     - 2
     - 0.97%
     - 2.15%
     - 1 P-state
   * - cap_campaign_p4
     - 5
     - 1
     - 0.94%
     - 0.97%
     - 1 P-state
   * - cap_campaign_p64
     - 5
     - 1
     - 0.79%
     - 0.73%
     - 1 P-state
   * - cap_campaign_p4_all
     - 6
     - 2
     - 1.16%
     - 1.31%
     - 1 P-state
   * - cap_campaign_p4_s44
     - 8
     - 0
     - 1.00%
     - 0.95%
     - 1 P-state
   * - cap_campaign_floor3
     - 7
     - 1
     - 0.65%
     - 0.68%
     - 1 P-state
   * - cap_campaign_floor3_s51
     - 8
     - 0
     - 0.90%
     - 0.86%
     - 1 P-state
   * - cap_campaign_floor3_s52
     - 5
     - 1
     - 0.92%
     - 1.05%
     - 1 P-state
   * - cap_campaign_floor3_p1
     - 6
     - 0
     - 0.94%
     - 0.93%
     - 1 P-state
   * - cap_campaign_floor3_p64
     - 7
     - 1
     - 1.40%
     - 1.56%
     - 1 P-state
   * - cap_campaign_floor2
     - 7
     - 1
     - 0.96%
     - 1.71%
     - 1 P-state
   * - cap_campaign_floor2_s62
     - 6
     - 0
     - 1.61%
     - 1.52%
     - 1 P-state
   * - cap_campaign_floor2_s63
     - 8
     - 0
     - 1.06%
     - 1.06%
     - 1 P-state
   * - cap_campaign_floor2_p1
     - 5
     - 1
     - 1.51%
     - 1.45%
     - 1 P-state
   * - cap_campaign_floor2_p64
     - 8
     - 0
     - 1.05%
     - 1.12%
     - 1 P-state
   * - cap_campaign_floor1
     - 5
     - 0
     - 0.94%
     - 1.06%
     - 1 P-state

cap_campaign_floor1 also measured three stretches between the powers at P1
and P2, counted apart: 6.76%, 12.09% and 11.78% from the budget beside
half tick shares of 17.60%, 17.67% and 13.05%, with spans of one, zero and
zero P-states. Only their span is required, so the line passes. Each of
the sixteen lines took 49 to 67 s in that run.

The column of the idle windows and the per-state activity of "Power
prediction" is from ``python3 tools/run_tests.py --set release --sims
verilator --jobs 3`` with the campaign, borrowing, _trim, _hints and _mem
lines named in ``--filter``, once with a window idle on any cycle without
work pending and once with the idle threshold of 64 cycles and the window
after an idle one left out. Both runs gave the same figures. All sixteen
lines passed with no mismatch against the model, the same stretches
measured and not reachable as above, and a widest span of one P-state. The largest change is in cap_campaign_p1,
where the stretch of the borrowing instance 1 at level 0.50 on the pair
P7/P8 (half tick share 0.99%) reached 2.15%, and in cap_campaign_floor2
(1.71%). The three stretches of cap_campaign_floor1 between P1 and P2 gave
7.50%, 18.27% and 11.56% beside half tick shares of 17.60%, 17.66% and
13.05%, with spans of one, one and zero P-states, so the second now lies
beyond its half tick share. Each line took 42 to 48 s.

cap_campaign_p64 measures one stretch fewer than it did under the cap law
of release 1.3. From 1,272 us the borrowing instance 1 stayed at E = A = 664 mW, below the
power at its P4 floor (2,139 mW at level 0.25), with no loan, so the
stretch was not reachable. We take this to be because the new law puts the
ceiling below the floor at the tick that takes the budget, so the command
has the reason FLOOR and never CAP, and the instance never counts as
capped for a request (specification, "Budget borrowing"). The line keeps
no trace of the reasons that would confirm it.

The harness also checks the 100 us boxcar against its own estimator model
(``dv/harness/estimator.cpp``). It keeps the block sums of its fixed-point
P1us and forms P100B as the specification does, and beside it the real
average of the double-precision P1us of the same windows. At every cap tick
the P100B of the model in cycle B must equal the harness's (a POWER_BOX
read, where a test reads the estimator, must equal it too), and lie within
truncation / 100 + 1 + 3e-5 x real of the real average, where truncation is
the sum over the boxcar's windows of V2[p] / 2^15 + VLEAK[p] / 2^15 + 2,
the floors of the dynamic and leakage terms, plus the rounding of corrected
factors for a window with a trim in force. The fixed P100B is at most that
far below the real average and at most 2.3e-5 times it above (5243 / 2^19
is 1.0000229 / 100). A tick outside the bound fails the test, and each
test prints the ticks checked, the misses and the largest share of the
tolerance used. In the campaign runs the boxcar used at most 85% of its
tolerance.

Closed-loop cap cases
~~~~~~~~~~~~~~~~~~~~~

``make capcases`` (outside CI) builds ``dv/harness/capcases.cpp`` and runs
the model of one instance with the harness regulator and FLL, at 60 degC,
on a counter stimulus. In every cycle with the clock running and work
pending each counter gets a random count with mean L x ratio / 800, or with
a fixed share f of the events not following the clock, L x ((1 - f) x
ratio / 800 + f). The families are gaps of drawn length in every window
after a step (gap), a load that alternates between L and a x L every h
windows (alt), a load step (step), and a 1 us gap every 10 us (bubble).
The runner checks the mean of POWER_1US over the latest 100 windows at
every window end from 300 to 600 us after the step, and the command span
per 100 us block, and counts the seeds over 3%. ``--self=1`` measures the
average against its own mean instead of the budget, with the cap not
binding. ``CAPCASE_ARGS`` passes the options.

``make capcases-suite`` runs every line of ``scripts/capcases_suite.sh``
with ``CAPCASE_ARGS`` added to each, so ``CAPCASE_ARGS='--group=0
--block-error=0 --busy-jump=3 --cap-gain=0x19990000 --fresh=12'`` runs the
per-window law, the law before the group entry. Each seed counts once.

.. list-table::
   :header-rows: 1
   :widths: 16 52 16 16

   * - Line
     - Case
     - Over 3%, worst
     - Per-window law
   * - gap200
     - gaps of 200 to 260 cycles after a step from L 4 to 15
     - 6 of 12, 4.25%
     - 4 of 12, 4.86%
   * - gap300
     - gaps of 300 to 360 cycles, the same step
     - 10 of 12, 7.01%
     - 12 of 12, 11.51%
   * - gap200before
     - gap200 with the gaps running before the step
     - 5 of 12, 3.32%
     - 2 of 12, 3.28%
   * - gap300before
     - gap300 with the gaps running before the step
     - 10 of 12, 6.78%
     - 12 of 12, 6.96%
   * - alt_a
     - load (a): L 15 to 7.5, a = 0.3, h = 5, 2 seeds
     - 0 of 2, 0.88%
     - 2 of 2, 17.74%
   * - alt_b
     - load (b): L 7.5 to 15, a = 0.55, h = 5, floor 3, 2 seeds
     - 0 of 2, 0.49%
     - 2 of 2, 8.13%
   * - alt_c
     - load (c): L 15 to 5.25, a = 0.43, h = 2, floor 2, 2 seeds
     - 0 of 2, 0.89%
     - 2 of 2, 2.67%
   * - alt_h5
     - h = 5 at random offsets
     - 0 of 12, 0.92%
     - 12 of 12, 15.76%
   * - alt_h125
     - h of 1, 2 or 5 at random offsets, floor 2
     - 0 of 12, 2.58%
     - 9 of 12, 10.96%
   * - alt_h2
     - h = 2 at random offsets, floor 2
     - 4 of 12, 3.19%
     - 12 of 12, 4.36%
   * - alt_h3
     - h = 3 at random offsets, floor 2
     - 6 of 12, 4.72%
     - 12 of 12, 13.76%
   * - alt_h4
     - h = 4 at random offsets, floor 2
     - 11 of 12, 4.54%
     - 12 of 12, 12.50%
   * - step_floor2
     - L 5.25 to 15 at floor 2, budget 7,608 mW, 4 seeds
     - 0 of 4, 1.43%
     - 0 of 4, 1.41%
   * - step_down
     - L 15 to 7 at floor 2, 6 seeds
     - 0 of 6, 1.04%
     -
   * - step_share
     - L 5 to 10 with a fixed share of 0.5, floor 2, 6 seeds
     - 0 of 6, 0.83%
     -
   * - bubble2
     - a 1 us gap every 10 us at floor 2, 6 seeds
     - 2 of 6, 3.87%
     - 2 of 6, 6.75%
   * - bubble3
     - the same at floor 3, 6 seeds
     - 0 of 6, 0.86%
     - 2 of 6, 5.77%
   * - gap200_self
     - gap200 at P15, against its own mean
     - 0 of 12, 2.72%
     -
   * - gap300_self
     - gap300 at P15, against its own mean
     - 11 of 12, 5.14%
     -

The per-window column was run from an earlier list of the suite, whose
other step lines differ from these. The _self lines do not depend on the
law.

Closed-loop cap sweep
~~~~~~~~~~~~~~~~~~~~~

``make sweep`` (outside CI, about 5 minutes on three idle cores and three
times that on a loaded machine; ``SWEEP_JOBS`` sets the jobs, 3 by
default) builds ``dv/harness/sweep.cpp`` and runs the C++ model of one
instance, in place of the design, in a closed loop with the harness
plant models: regulator, FLL, thermal network and sensor, activity
generator and margin monitors, borrowing off. The model's outputs and its
predicted sequencer ports drive the plants, and the plants' answers are its
inputs of the cycle, as the harness gives them to the design, so the model
steps exactly as it does beside the design. The only change to the model
is an accessor of its predicted sequencer ports. Each run starts from reset
with the campaign's set-up (utilization edges 100 to 700, the QoS floor,
PERIOD 4, reset cap configuration unless ``SWEEP_ARGS`` overrides it),
holds a start budget for 600 us and steps to the budget under test. It
measures every sliding 100 us window of the plant's power, cycle by cycle,
from 300 us to 900 us after the step, against 3% of the budget, and the
command span of every 100 us block against one P-state. Budgets are placed
evenly across each adjacent pair of P-states from the floor to P15, about
325 a floor (25 a pair at P2, 27 at P3, 30 at P4), at activity levels 1.0,
0.7, 0.5 and 0.35 in turn, half of them reached by a cut from 0.985 times
the power at P15 and half by a raise from 1.06 times the power at the
floor. The run prints the half tick share of every pair, each miss, and per
floor and per pair the worst window; the full list goes to
``build/sweep/sweep.log``. It exits 1 if a budget of a pair whose half tick
share is under 3% misses, or a span exceeds one P-state, and 2 if it could
not run (a sequencer disagreement, a budget not taken, nothing measured) or
a check of the double-precision model below left its bound.

``SWEEP_ARGS`` takes ``--floors=2,3,4``, ``--budgets=325`` (per floor),
``--levels=``, ``--pair=b``, ``--cap-cfg=``, ``--cap-gain=`` and
``--est-k=`` (register values), ``--run=i`` and ``--name=`` (to pick runs)
and ``--trace=1``, which prints E, E', I, PPB, P100B, lo, n, j and the two
table entries at every tick. Three more options replace or change the
budget grid:

* ``--cases=holds`` replaces the budget grid by 64 runs in which the
  command is held at lo or hi of the budget's pair before a step: Vmax at
  P14 (VMAX 170) with the budget halfway between the powers at P14 and P15,
  then a cut into P5/P6 or P9/P10; a P4 floor with the budget in P3/P4, then
  a raise into P6/P7; a P4 floor with the budget 10% into P4/P5, then a raise
  into P7/P8; the proposal held at P8 or P9 (POLICY_MIN 8 or 9 with every
  utilization edge at 0xFFFF) with the budget in P8/P9, then the edges and
  POLICY_MIN restored with a cut into P5/P6 or a raise into P11/P12. Each
  case runs at the four levels and at 30% and 70% into the pair of the step.
* ``--cases=load`` runs 48 load steps with the budget held: the level moves
  at the step (0.35 to 1.0, 1.0 to 0.35, 0.5 to 1.0, 1.0 to 0.5, 0.5 to 0.7
  and back), with the budget at 20%, 50% and 80% into a pair at the level
  after the step, at floors P2 and P3.
* ``--fixed-share=x`` scales the generator's events by (1 - x) + x 800 /
  ratio, in the estimator's inputs and in the plant's power alike, so that
  a share x of the events at P15 does not follow the core clock. The
  activity per core cycle then depends on the P-state. The budget grid is
  placed with the same scaling.
* ``--hints=1`` runs the hint plant of the harness's ``_hints`` lines (see
  "Issue hints"): HINT_CFG and HINT_DUTY as written there, a level hint
  ahead of every launch, a bubble of 200 engine cycles every 8,000, and the
  engine slowed by a stretch.
* ``--memory=1`` runs the memory-bound profile of the harness (see
  "Memory-bound activity") in the activity generator itself. Each run draws
  its share as a compute phase does, from a generator seeded by the run's
  number, and a load step of ``--cases=load`` draws again. The budgets are
  placed with the share of the run. It cannot be combined with
  ``--fixed-share``.
* ``--cases=gated`` runs long gated holds at every level of
  ``--levels``: a start at 0.985 times the power at P15, then a cut to 30%
  or 70% into P0/P1 or P1/P2 at QoS floor 0 or 1, held for 900 us with the
  load on, so that every state loses its freshness. The half tick shares of both pairs are over 3%, so only the
  span is required, and the case prints the commands seen.
* ``--cases=idle`` runs loads of inference phases at every level of
  ``--levels`` (compute phases of 100 to 300 us between idle gaps of 20 to 60 us, with
  their launch and drain ramps) with the budget 30% or 70% into P3/P4,
  P6/P7 or P10/P11 at QoS floor 2. With ``--memory=1`` every compute
  phase draws its share, and the budget is placed with the first draw.
  An idle gap leaves the average below
  the budget by its own cost, so this case reads only the excess of each
  sliding 100 us window over the budget, and the span is not required.
* ``--cases=floorhold`` starts every run at 0.9 times the power at the
  QoS floor, so that the floor holds the command for 600 us, then raises
  the budget to 5%, 14%, 86% and 95% into every pair from the floor to
  P15, at the floors of ``--floors`` and every level of ``--levels``.
  At 14% and 86% the count is 1 or 9, so a partner state that the hold
  left stale can pin it at 0 or 10.
* ``--law=state`` runs the per-state activity of the specification and
  ``--law=single`` predicts every state from the single activity, with
  ``--fresh=`` (FRESH in ticks of ten windows, 20 by default),
  ``--band=`` (the band in 1/256 of the state's activity, 32 by default),
  ``--band-mode=end`` or ``scale`` and ``--stale=keep`` or ``load`` (a
  window at a stale state averages into its old activity or loads it).
* ``--cases=idledrain`` runs the idle case with every drain at the
  plant's longest, 1,600 cycles, in which work stays pending while the
  activity falls.
* ``--cases=bubble`` holds the load with a gap of 1 us every 10 us, in
  which work pending is low and no event is counted, and the level ramps
  back over 120 cycles after each gap. The budget lies 30% or 70% into
  P3/P4, P6/P7 or P10/P11 at QoS floor 2, reached by a cut and by a raise
  as on the budget grid, and the powers of the pair are taken with the
  events of 88.5% of the cycles. In the cases ``bubble_p3`` and the like
  the gap covers one estimator window (the second of each cap tick), and
  in ``bubble_split_p3`` and the like it covers the second half of that
  window and the first half of the next. No cap tick falls in a gap, so
  every decision boundary sees work pending. ``--gap-shift=k`` (0 to 7)
  moves both gaps k windows later. The target is measured as on the
  grid.
* ``--cases=dip`` runs the same budgets with a held load whose work
  pending drops for 3 to 20 cycles, at a drawn place, in every 400
  cycles, while the events go on. No window is idle.
* ``--cases=launch`` starts from reset with the budget 30% or 70% into
  P3/P4, P6/P7 or P10/P11 at QoS floor 2, sent in the first cycle after
  reset, and leaves the cluster idle (work pending low) until a launch to
  the level 20 or 60 us after the first sync. In ``launch_p3`` and the
  like the idle runs at the plant's level of 0.03, at which the policy
  holds P2, and in ``launch_warm_p3`` and the like at 0.1, the highest
  level with work pending low, at which the policy raises the command
  while no work is pending. It reads the excess of
  every sliding 100 us window over the budget for 600 us from the launch,
  the command in the launch cycle, and the first cycle after reset from
  which the table is valid. A run whose table never becomes valid counts
  as a miss.
* ``--trim-cfg=`` and ``--trim-cfg2=`` write TRIM_CFG and TRIM_CFG2 with
  the start configuration, and ``--margins=clean`` holds every monitor at
  30 to 32 ones whatever the rail, as the cap_trim_clean lines do. A run
  whose TRIM_CFG is not committed cannot be measured. A budget is then
  reachable between the powers at the floor and at P15 with their trims
  in force, and ``--trace=1`` also prints the trims in force, the rises,
  the clears and the temperature at every tick. ``--measure-us=`` ends
  the measured stretch that many microseconds after the step (900 by
  default).
* ``--hold=D`` (5 by default), ``--idle-rule=1`` or ``0`` and
  ``--idle-box=pred`` or ``measured`` set the rule for idle windows: a
  used window enters the activity only after D clean windows, with the
  rule none of them idle and idle windows left out, and an idle window
  enters PPB as predicted or as measured. ``--act-init=N`` writes
  PRED_CFG.ACT_INIT over its reset value of 48,000.

* ``--group=0`` enters the activity per window instead of per group,
  ``--group-min=`` sets GROUP_MIN (3), ``--block-error=0`` takes e =
  PPB - P100B instead of EB, ``--busy-jump=`` sets PRED_BUSY_JUMP (2) and
  ``--cap-gain=`` writes CAP_GAIN. ``--group=0 --block-error=0
  --busy-jump=3 --cap-gain=0x19990000 --fresh=12`` is the per-window law,
  the law before the group entry.

Without these options the sweep runs the law of the specification (the
per-state activity, D = 5, the rule, idle windows as predicted, the group
entry and the block error).
``--law=single --hold=1 --idle-rule=0 --act-init=0`` is the law of
release 1.4, and ``--budgets=20`` with those options gave the same log,
run for run, as the tree before the idle rule.

An option given twice takes its last value, so ``SWEEP_ARGS`` can give
``--log=`` in place of ``build/sweep/sweep.log``.

The sweep runs the double-precision model of the cap law
(``PredReference`` in ``dv/harness/reference.cpp``) beside every run. It
recomputes the activity at every used window, every table formed and I,
E' and n at every cap tick (the bounds are given in the specification).

Sweep results
~~~~~~~~~~~~~

The law was chosen on the figures below, measured by ``make sweep`` on the
tree before the law changed. The model then held the released law (the
integrator, base band and 8-bit dither) beside the predicted-power law, and
the sweep ran either one on the same budgets, seeds and plants. The
released law is no longer in the model or in the sweep, so its column
cannot be measured again and stands as the comparison that decided the
change. ``make sweep`` now runs the predicted-power law alone. The
figures of this section were taken under the single activity of release
1.4, which ``--law=single --hold=1 --idle-rule=0 --act-init=0`` gives on
this tree.

979 budgets at the reset values (KP 0, KI 6553, ESHIFT 8, k_act 1):

.. list-table::
   :header-rows: 1
   :widths: 12 12 38 38

   * - QoS floor
     - Budgets
     - Released law, over 3% and worst window
     - Predicted-power law, over 3% and worst window
   * - P2
     - 325
     - 17, 5.29% (P2/P3, cut, 310 us)
     - 0, 1.89% (P2/P3, level 1.0, 4,100 mW, cut, 300 us)
   * - P3
     - 324
     - 6, 4.53% (P3/P4, cut, 300 us)
     - 0, 1.56% (P3/P4, level 1.0, 5,116 mW, cut, 899 us)
   * - P4
     - 330
     - 1, 3.55% (P4/P5, cut, 310 us)
     - 0, 1.46% (P4/P5, level 0.7, 5,015 mW, cut, 300 us)

Under the predicted-power law no command spans more than one P-state in a
100 us block (5, 2 and 2 runs under the released law), and ``make sweep``
exits 0. The released law missed in pairs whose half tick share is under
3%, so the sweep exited 1 on it. Of the double-precision checks, none left
its bound over 1,470,891 used windows, 1,503,002 tables and 149,787 cap
ticks, and the largest shares of a bound used were 48% (a), 57% (PP), 100%
(I, which is a floor of exactly 1/256 mW) and 100% (n, a count rounded half
up). I stayed within 0.222 mW of an integrator run in real arithmetic from
reset.

The hold and load cases, each over 3% and the worst window:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``SWEEP_ARGS``
     - Released law
     - Predicted-power law
   * - ``--cases=holds`` (64 runs)
     - 0, 2.63% (Vmax at P14, cut into P5/P6)
     - 0, 1.12% (proposal at P8 or P9, cut into P5/P6)
   * - ``--cases=load`` (48 runs)
     - 0, 2.41% (0.5 to 0.7, P5/P6)
     - 0, 1.61% (1.0 to 0.35, P3/P4)
   * - ``--fixed-share=0.1 --budgets=48`` (144 runs)
     - 3, 1 and 0 at P2, P3 and P4; 4.20%, 3.67% and 1.76%
     - 6, 4 and 2 at P2, P3 and P4; 4.69%, 4.03% and 3.59%

We chose the reset values with ``--cases=load``, where the correction
matters most, because the plant of the budget grid has no error of
prediction for the correction to remove. With ESHIFT 8, KI sets the share
of PPB - P100B added to I at every tick (KI 6553 is 0.1). The worst
windows of the 48 load steps were 1.77% at KI 3277 (0.05), 1.61% at KI
6553 and 2.17% at KI 13107 (0.2), with none over 3%. At KI 6553 the
activity shift gave 1.55% at k_act 0, 1.61% at 1 and 1.58% at 2, and KP
6553 gave 1.58%. A loop whose error is a boxcar of ten ticks settles
fastest near a gain of 0.1 a tick, without overshoot. KP stays 0, because
a proportional term on the boxcar error improved nothing that we measured,
and k_act stays 1, which halves the noise of one window in the table at
the cost of one window of delay after a load step. These scans ran before
the merge of the ceiling pattern removal, on the same law.

With windows that hold a stretched cycle left out of the used windows,
harness line cap_step_p4_hints under Verilator moved from 5.6% to 10.4%
(commands up to P9..P14) down to 3.39%, still over 3%, with a span of two
P-states. Every 100 us average then lies below its budget. We then tried a
slower activity shift, k_act 3, in the model and the design. It left
cap_step_p4_hints at 3.40% and slowed the answer to a load step, so
k_act stays 1. The sweep figures of the model with the stretch exclusion
at both shifts were:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``make sweep``
     - k_act 1, over 3% and worst window
     - k_act 3, over 3% and worst window
   * - ``--budgets=40`` (119 budgets)
     - 0, 1.44% (P2/P3, level 0.5, cut)
     - 0, 1.44% (P2/P3, level 0.5, cut)
   * - ``--cases=load`` (48 runs)
     - 0, 1.61% (1.0 to 0.35, P3/P4)
     - 0, 2.75% (0.35 to 1.0, P6/P7)

No run left a double-precision bound and no command spanned more than one
P-state in a 100 us block. After the released law was taken out of the
model and the sweep, ``make sweep SWEEP_JOBS=2`` with
``SWEEP_ARGS='--budgets=40'`` and with ``SWEEP_ARGS='--cases=load'`` gave
the k_act 1 column again, and every run of both logs was the same as on the
tree before, figure for figure.

We then traced cap_step_p4_hints per window and per cap tick from the
model that the harness compares with the design, on seed 3. Two causes
came out of the trace, and neither lies in the plant or its measurement.
Over the worst window the mean of P1us was 25,117.9 mW and the plant's own
average 25,119.1 mW, stretched windows included, because the plant keeps
the event rate of a stretched cycle.

* The worst window, 3.39% below 26,000 mW on instance 2, 489 us after the
  second step, held lo 11 and n 0 at every tick, with E' 72 mW above
  PP[11]. Its 100 windows were 93 used windows at 25,759 mW on average and
  7 stretched windows at 16,604 mW, each with a launch after a bubble. The
  stretched windows entered their measured power in PPB and in P100B
  alike, so PPB - P100B stayed within 41 mW and I between -8 and -15 mW,
  while they alone cost 2.5% of the budget. The rounding of n cost 0.3%
  and the used windows 0.6%.
* The span of two P-states came from the window before a launch. On
  instance 3 a window that held the start of a bubble but not its stretch
  (P1us 16,187 mW against 27,200 mW) was used, and at k_act 1 it cut the
  activity from 51,150 to 40,165. The tick that read the table two windows
  later found PP[12] 2.6% low and n 5 instead of 3, and the command went
  to P13 for one tick.

The law now enters PP[p] - I in PPB for every window held at one active
state, stretched or not, and lets a used window enter the activity at the
next window end only if that window is clean (specification, "Power
prediction"). The sweep with the hint plant, ``make sweep
SWEEP_ARGS='--hints=1 --floors=4 --budgets=22
--levels=1.0,0.85'``, measured the two changes of the model alone and
together. The first change alone raised I to the cost of the launches but
kept the glitches of the table, and the second alone kept the cost hidden
from I.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Law, ``--hints=1`` (22 budgets)
     - Over 3%, worst window
     - Spans over one P-state
   * - Before the change
     - 13, 4.09% (P4/P5, level 0.85, cut)
     - 17
   * - Stretched windows in PPB as predicted, alone
     - 12, 6.49% (P12/P13, level 1.0, cut)
     - 19
   * - Window before a stretch left out, alone
     - 1, 3.27% (P13/P14, level 0.85, cut)
     - 0
   * - Both
     - 0, 1.49% (P8/P9, level 1.0, cut)
     - 0

With both changes in the model and the design, the sweeps and harness
lines gave the figures below. The sweeps ran with ``SWEEP_JOBS=2`` and
left no double-precision bound. Their earlier column repeats the figures
recorded above, of the stretch exclusion at k_act 1 for ``--budgets=40``
and ``--cases=load`` and of the first hold cases for ``--cases=holds``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Sweep, ``make sweep SWEEP_ARGS=...``
     - Before, over 3% and worst window
     - After, over 3% and worst window
   * - ``--budgets=40`` (119 budgets)
     - 0, 1.44% (P2/P3, level 0.5, cut)
     - 0, 1.52% (P4/P5, level 1.0, 7,039 mW, cut)
   * - ``--cases=load`` (48 runs)
     - 0, 1.61% (1.0 to 0.35, P3/P4)
     - 0, 1.62% (1.0 to 0.35, P3/P4)
   * - ``--cases=holds`` (64 runs)
     - 0, 1.12% (proposal at P8 or P9, cut into P5/P6)
     - 0, 1.12% (proposal at P8 or P9, cut into P5/P6)

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Harness line, Verilator
     - Before
     - After
   * - cap_step_p4_hints
     - 3.39%, span two P-states (fails)
     - 1.44%, span one P-state
   * - cap_step_p4
     - not recorded under this law
     - 0.80%, span one P-state
   * - cap_step_p64
     - not recorded under this law
     - 0.78%, span one P-state
   * - cap_step_p4_trim
     - not recorded under this law
     - 0.80%, span one P-state

The harness lines are from ``make test TEST_SET=all TEST_SIMS=verilator
TESTS='^cap_step_p(4|64)(_hints|_trim)?$'``, and every one passed with no
mismatch against the model. In cap_step_p4_hints the 100 us averages at
the ends of the steps now lie on both sides of their budgets. In the hint
sweep the largest I of a run from 300 us after its step was between 218
and 1,297 mW, the cost of the launches at that run's P-states, far inside
the clamp of an eighth of the budget.

After the change ``make sweep SWEEP_JOBS=2`` (979
budgets) gave the same worst windows as the table of the 979 budgets above:
none over 3%, 1.89%, 1.56% and 1.46% at floors P2, P3 and P4, and no span
over one P-state. None of 1,469,914 entering windows, 1,502,023 tables and
149,787 cap ticks left its double-precision bound, and I stayed within
0.233 mW of a real integrator. The sixteen harness cap campaign lines
were run after the change and all pass (see "Cap step campaign").

The table is formed at every window end, not at every block end. With the
table formed once a block, a load step left up to ten windows predicted
with the old activity, so I wound by up to 12% of the budget and unwound
over the next 200 us. Two of the 48 load steps missed (3.86% and 3.83%,
0.35 to 1.0 with the budget halfway into P3/P4), and both met the target
with the table formed at every window end.

With ``--fixed-share=0.1`` the predicted-power law is worse than the
law of release 1.3 (last row above; every worst window is 12.5% into the
pair, level 1.0, about 300 us after a cut). The run was repeated on the
tree that lands, after the change for launch windows, and gave the same
6, 4 and 2 budgets over 3% and worst windows of 4.69%, 4.03% and 3.59%.
The tables formed
after windows at lo and at hi then differ by the difference in activity per
core cycle, so n moves between two values from tick to tick while PPB -
P100B stays near 0 and I does not remove the offset (see
``doc/known_issues.rst``).

Sweep results with memory-bound activity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The law of the specification forms every entry of PP from one activity
per core cycle. When part of the events keeps its rate per reference
cycle, the activity per core cycle is higher at lower P-states, so a
table formed after windows at lo is wrong at hi and one formed after
windows at hi is wrong at lo (see ``doc/known_issues.rst``). We measured
that law on such loads beside a per-state activity, which ``--law=state``
runs in the model's law function (``dv/model/alb_model_pred.cpp``). At
the time the specification and the design kept the single activity. The
sweep now runs the rule for idle windows by default, so the figures of
this section need ``--hold=1 --idle-rule=0 --act-init=0`` beside the
options given, and ``--law=single`` where no law is named.

The per-state law changes only how the table takes its activity:

* A used window at p that enters the activity also updates A[p], a 32-bit
  EWMA with 8 fraction bits of the same a_k, shift K and rounding as the
  single activity. The first window at p since reset loads A[p] = a_k x
  2^8.
* The window stamps p with the tick count, the number of ten-window blocks
  of the estimator's grid since reset (incremented where the block sums
  of PPB close). p is fresh while the tick count less its stamp is at most
  FRESH.
* For q = 2 to 15, PP[q] takes a = floor(A[q] / 2^8) if q is fresh, else
  that of the fresh state nearest to q (the lower one of two at the same
  distance), and with no state fresh the single activity, which every
  entering window still updates. The rest of the table is unchanged.
* An entering window at p that was fresh before it, and that moves A[p]
  by more than floor(A_old x BAND / 2^8), ends the freshness of every other
  state. A window at a stale p refreshes p alone. With
  ``--band-mode=scale`` it multiplies instead the A of every other fresh
  state by A_new / A_old (floor, 64-bit product) and leaves the stamps.
* The valid bit keeps its meaning (reset and a table adoption clear it,
  the next move sets it), and the correction, PPB, the ceiling rule and
  the schedule are unchanged.

The double-precision model follows every A[p] in real arithmetic over the
same entering windows, takes the freshness and fill of each entry from the
fixed-point law, and holds each A[p] to 0.05% plus 3 counts and each
PP[q] to 0.1% plus 3 mW, as for the single activity. No run of the
tables below left either bound.

The two laws ran on the same 144 budgets (``--budgets=48``, 52, 48 and 44
at floors P2, P3 and P4), seeds and plants, with the per-state law at
FRESH 12, BAND 32 and ``--band-mode=end``. Every figure below is from
``make sweep SWEEP_JOBS=2 SWEEP_ARGS='--budgets=48 ...'`` with the options
of its row, and ``--law=state --fresh=12 --band=32`` for the per-state
column. Each cell gives the budgets over 3% at floors P2, P3 and P4, then
the worst windows.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Load
     - Single activity (the specification)
     - Per-state activity
   * - Share 0 (no option)
     - 0, 0, 0; 2.03%, 1.61%, 1.39%
     - 0, 0, 0; 2.03%, 1.61%, 1.53%
   * - ``--fixed-share=0.1``
     - 6, 4, 2; 4.69%, 4.03%, 3.59%
     - 0, 0, 0; 1.55%, 1.72%, 1.51%
   * - ``--fixed-share=0.3``
     - 11, 9, 8; 6.80%, 6.23%, 5.89%
     - 0, 0, 0; 1.30%, 1.23%, 1.13%
   * - ``--fixed-share=0.5``
     - 11, 8, 7; 7.91%, 6.15%, 5.87%
     - 0, 0, 0; 0.97%, 0.96%, 1.56%
   * - ``--memory=1``
     - 10, 7, 4; 7.68%, 6.75%, 5.20%
     - 0, 0, 0; 0.97%, 0.93%, 1.79%

No command spanned more than one P-state in a 100 us block under either
law, and no run left a double-precision bound. Every worst window of the
single activity with a share lies 12.5% into P2/P3, P3/P4, P4/P5 or P5/P6
at level 1.0, 300 to 342 us after a cut, as in the known issue. The
figures of the single activity at ``--fixed-share=0.1`` repeat the counts
and worst windows recorded above for the same options. Under the per-state law the
worst windows lie 12.5% to 62.5% into pairs from P2/P3 to P6/P7, at
levels 0.5 to 1.0. At share 0 both laws give the same worst window at
floors P2 and P3, and the per-state law is 0.14 points worse at P4
(1.53% against 1.39%, the same budget, a different window).

The cases of the design review (rows M-1 to M-3) and the load steps ran
on the same two laws, with ``make sweep SWEEP_JOBS=2 SWEEP_ARGS=...`` and
the options of each row (``--law=state --fresh=12 --band=32`` for the
per-state column):

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - ``SWEEP_ARGS``
     - Single activity
     - Per-state activity
   * - ``--cases=gated --levels=1.0,0.5`` (16 runs)
     - commands P0..P1 at floor 0 in P0/P1, P1..P2 in P1/P2 at both
       floors, P1 alone at floor 1 with the budget below it, span one
       P-state, worst 7.24% in P0/P1 (half tick share 4.77%) and 2.94% in
       P1/P2
     - the same, run for run
   * - ``--cases=floorhold --levels=0.7 --fixed-share=0.5`` (144 runs)
     - 8, 7 and 5 over 3% at floors P2, P3 and P4, worst 6.64%
     - 0, 0 and 0, worst 2.12% (P4/P5, 14% into the pair, 300 us after
       the raise)
   * - ``--cases=floorhold --levels=0.7`` (144 runs)
     - 0, 0 and 0, worst 1.48% (1.23% at P4)
     - 0, 0 and 0, worst 1.48% (1.22% at P4)
   * - ``--cases=load --fixed-share=0.3`` (48 runs)
     - 12 over 3%, worst 6.36% (0.35 to 1.0, P3/P4)
     - 0 over 3%, worst 2.34% (1.0 to 0.35, P6/P7)
   * - ``--cases=idle --levels=1.0,0.7`` (12 runs), largest excess over
       the budget in P3/P4, P6/P7 and P10/P11
     - 56.89%, 31.38% and 12.55%
     - 126.81%, 34.02% and 51.46%
   * - the same with ``--fixed-share=0.1``
     - 62.04%, 29.86% and 12.28%
     - 109.16%, 37.82% and 14.60%
   * - the same with ``--fixed-share=0.3``
     - 47.17%, 24.78% and 12.45%
     - 61.64%, 27.15% and 18.84%
   * - the same with ``--fixed-share=0.5``
     - 30.59%, 22.39% and 9.43%
     - 105.00%, 64.40% and 12.37%
   * - the same with ``--memory=1``
     - 103.54%, 27.05% and 11.89%
     - 103.75%, 82.06% and 10.06%

No command spanned more than one P-state in a 100 us block of the gated,
floor-hold and load cases, and no run left a double-precision bound. In
the gated holds no state stays fresh, every entry takes the single
activity and the per-state law behaves as the single one, so the valid
bit never falls and the ceiling never goes to 15 (M-1). After the floor
hold the partner state of the budget's pair is stale and filled from the
floor state, and the 14% and 86% budgets are where a pinned count would
show. At share 0.5 none was pinned at P2/P3 (n 1..2 and 9 at the two
budgets), and the worst window of the case lies at the start of the
measured stretch (M-3).

The idle-gap case (M-2) is not a measure of the 3% target, because every
launch is a load step that leaves no 300 us to settle, and each idle gap
puts the average below the budget. It reads only the excess. Under both
laws the idle activity brings the ceiling to 15 during a gap, the policy
raises the command by up to three states a period while no work is
pending, and the launch then runs at a high state until the table and I
catch up. The per-state law is worse there in 14 of the 15 pairs and loads, by 0.2
to 74 points on the worst run of a pair, and better by 1.8 points only in
P10/P11 with ``--memory=1``. A state that the gap walked through
keeps the idle activity as the base of its EWMA after the launch, so the
law takes longer than the single activity to bring the pair down. A
band of 16 or 64 gave the same figures as 32. Loading a stale state's
activity from its window (``--stale=load``) gave 117.96%, 46.19% and
12.55% at share 0 and 95.16%, 50.70% and 10.36% at share 0.5, still
above the single activity in P3/P4 and P6/P7. Scaling the other fresh states
(``--band-mode=scale``) made the load steps worse (10 of 48 over 3%,
worst 20.99%, a span of five P-states at share 0.3) and the idle case
worse still, and its fixed-point activities drifted outside the
double-precision bound in the idle case (``make sweep`` exits 2), so it
is not a candidate. We keep BAND 32 and the end of freshness.

Gate. The per-state law met the target at floors P2 to P4 on the first
attempt: no budget over 3% and no span over one P-state at shares 0, 0.1,
0.3 and 0.5 and with the memory-bound profile, on the 144 budgets above,
so no second attempt was made. On the full grid, ``make sweep
SWEEP_JOBS=2 SWEEP_ARGS='--fixed-share=0.5 --law=state --fresh=12
--band=32'`` (979 budgets) gave none over 3% and worst windows of 1.79%,
1.91% and 1.51% at floors P2, P3 and P4 (P2/P3 at level 0.5, P3/P4 at
level 0.35 and P4/P5 at level 0.5, all after a cut), with no span over
one P-state and no check outside a double-precision bound over 1,468,064
entering windows, 1,502,031 tables and 149,787 cap ticks. The other
shares and the memory-bound profile ran on the 144 budgets only, because
the full grid takes about 30 minutes on two jobs of the shared machine.
When these figures were taken the law was not in the specification, the
design or the model's default, and the idle-gap excess above (row M-2)
was open. The section below measures the law with the rule for idle
windows, which the specification now gives.

Sweep results with idle windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rule for idle windows (design review rows I-1 to I-4) leaves a window
with work pending low in all its cycles out of the activity, lets a used
window enter only after D clean windows that are not idle, and starts the
table from ACT_INIT. We ran it in the model's law function under both
activities, with this sweep built against the model of commit 60d9e77
before that commit was merged into this tree. After the merge ``make
sweep`` built the same binary and gave the same logs for
``--cases=bubble`` and for ``--cases=idle --idle-box=measured``. Every row
below gives the options of ``make sweep SWEEP_JOBS=3 SWEEP_ARGS='...'``
(``--law=state`` or ``single``, ``--hold=D``, ``--idle-rule=1`` and
``--idle-box=pred`` or ``measured``, ACT_INIT at its reset value of
48,000). The released rule is ``--hold=1 --idle-rule=0``. None of the runs
of this section left a double-precision bound (at most 43% of the
bound of a and 51% of that of PP used), and no run was broken.

We chose D first, on the idle-gap case with every drain at 1,600 cycles
and on the gate at share 0.5, with idle windows entering PPB as predicted.
The figures give the budgets over 3% at floors P2, P3 and P4 and the worst
windows, and the largest excess in P3/P4, P6/P7 and P10/P11:

.. list-table::
   :header-rows: 1
   :widths: 8 23 23 23 23

   * - D
     - ``--budgets=48 --fixed-share=0.5``, per-state
     - The same, single
     - ``--cases=idledrain --levels=1.0,0.7``, per-state
     - The same, single
   * - 3
     - 0, 0, 0; 1.03%, 0.89%, 0.88%
     - 12, 9, 7; 7.89%, 6.13%, 5.83%
     - 19.52%, 18.16%, 17.10%
     - 17.15%, 20.91%, 18.71%
   * - 4
     - 0, 0, 0; 1.97%, 1.69%, 0.88%
     - 12, 9, 7; 7.88%, 6.13%, 5.83%
     - 18.56%, 14.58%, 17.38%
     - 18.56%, 14.58%, 15.72%
   * - 5
     - 0, 0, 0; 1.97%, 1.69%, 0.90%
     - 13, 9, 7; 7.88%, 6.13%, 5.83%
     - 16.76%, 14.68%, 13.35%
     - 16.76%, 14.68%, 13.35%
   * - 6
     - 0, 0, 0; 2.34%, 1.89%, 1.57%
     - 14, 11, 8; 7.82%, 6.13%, 5.87%
     - 20.17%, 14.68%, 20.77%
     - 20.17%, 14.68%, 14.11%

No budget of the gate spanned more than one P-state. D = 5 gives the
smallest worst drain excess under both activities, and the per-state law
meets the gate at every D. The load steps at share 0.3 (``--cases=load
--fixed-share=0.3``, per-state) are the one case that prefers a short
hold: none of 48 over 3% at D = 3 (worst 2.50%), and 2 over at D = 4 and
5 (3.51% and 3.56%, 0.35 to 1.0 in P6/P7) and 4 at D = 6 (4.17%). The
longer hold lets the launch's first windows teach the activity later.

The full set at D = 5, idle windows entering PPB as predicted, gave:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - ``SWEEP_ARGS``
     - Per-state activity
     - Single activity
   * - ``--budgets=48`` (144 runs)
     - 0, 0, 0; 2.01%, 1.75%, 1.42%
     - 0, 0, 0; 2.03%, 1.75%, 1.42%
   * - ``--budgets=48 --fixed-share=0.1``
     - 0, 0, 0; 1.99%, 1.35%, 1.14%
     - 6, 3, 2; 4.71%, 4.04%, 3.54%
   * - ``--budgets=48 --fixed-share=0.3``
     - 0, 0, 0; 1.36%, 1.23%, 1.09%
     - 12, 10, 8; 8.66%, 6.28%, 5.88%
   * - ``--budgets=48 --fixed-share=0.5``
     - 0, 0, 0; 1.97%, 1.69%, 0.90%
     - 13, 9, 7; 7.88%, 6.13%, 5.83%
   * - ``--budgets=48 --memory=1``
     - 0, 0, 0; 2.39%, 1.69%, 1.40%
     - 10, 10, 5; 7.65%, 6.77%, 5.21%
   * - ``--cases=gated --levels=1.0,0.5`` (16 runs)
     - span one P-state, worst 7.92% in P0/P1 (half tick share 4.77%),
       3.37% in P1/P2
     - span one P-state, worst 5.77% in P0/P1, 3.37% in P1/P2
   * - ``--cases=floorhold --levels=0.7`` (144 runs)
     - 0, 0, 0, worst 1.48%
     - 0, 0, 0, worst 1.48%
   * - the same with ``--fixed-share=0.5``
     - 0, 0, 0, worst 1.99%
     - 24, 20, 14, worst 8.11%
   * - ``--cases=load`` (48 runs)
     - 0 over 3%, worst 2.74%
     - 0 over 3%, worst 2.80%
   * - the same with ``--fixed-share=0.3``
     - 2 over 3%, worst 3.56% (0.35 to 1.0, P6/P7)
     - 15 over 3%, worst 6.45%
   * - ``--cases=dip`` (48 runs)
     - 0 over 3%, worst 1.45%
     - 0 over 3%, worst 1.45%

No command spanned more than one P-state in a 100 us block of these runs.
The per-state law with the rule meets the gate (no budget over 3% and no
span over one P-state at floors P2 to P4 at every share), and the dip of
work pending for a few cycles in every window costs nothing, because such
a window is not idle and is learned as before.

Idle-gap case. The largest excess of a sliding 100 us average over the
budget in P3/P4, P6/P7 and P10/P11 (``--cases=idle --levels=1.0,0.7``
with the share of each row; the last row is ``--cases=idledrain``), under
the released rule and at D = 5 with each boxcar entry of an idle window:

.. list-table::
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - Share
     - Released, single
     - Released, per-state
     - Predicted, single
     - Predicted, per-state
     - Measured, single
     - Measured, per-state
   * - 0
     - 56.89, 31.38, 12.55
     - 126.81, 34.02, 51.46
     - 13.70, 13.77, 13.34
     - 14.51, 15.91, 13.60
     - 5.71, 5.97, 5.72
     - 5.32, 6.50, 4.79
   * - 0.1
     - 62.04, 29.86, 12.28
     - 109.16, 37.82, 14.60
     - 16.29, 17.08, 14.46
     - 16.26, 15.95, 17.27
     - 6.22, 6.97, 5.33
     - 4.01, 3.37, 5.33
   * - 0.3
     - 47.17, 24.78, 12.45
     - 61.64, 27.15, 18.84
     - 19.38, 17.57, 15.02
     - 16.90, 15.62, 14.94
     - 5.31, 4.47, 3.70
     - 8.03, 2.88, 3.14
   * - 0.5
     - 30.59, 22.39, 9.43
     - 105.00, 64.40, 12.37
     - 19.93, 15.61, 15.73
     - 14.46, 14.33, 14.48
     - 9.66, 4.83, 4.16
     - 6.30, 7.68, 4.34
   * - memory
     - 103.54, 27.05, 11.89
     - 103.75, 82.06, 10.06
     - 87.08, 28.00, 18.01
     - 86.83, 22.48, 14.98
     - 84.29, 15.49, 4.37
     - 84.29, 10.28, 6.89
   * - drain
     - 66.42, 30.40, 11.56
     - 171.27, 52.31, 15.48
     - 16.76, 14.68, 13.35
     - 16.76, 14.68, 13.35
     - 8.68, 3.57, 5.66
     - 8.68, 3.57, 5.66

The rule removes the climb to P15 in a gap under both activities. With
idle windows entering PPB as predicted, I winds up to its clamp of an
eighth of the budget during a gap, because every idle window adds its
prediction to PPB and only its idle power to P100B, and the launch then
runs that much over the budget until I unwinds. Entered as measured, an
idle window adds the same to both and the excess falls to about a third.
The per-state law's worst excess in a pair is never more than 2.9 points
above the single law's (P10/P11 at share 0.1 predicted, P3/P4 at 0.3 and
P6/P7 at 0.5 measured), so no change was tried for it. The memory-bound
P3/P4 figure (84 to 87%) comes from one run, budget 5,048 mW at level
0.7, placed with its first phase's share of 0.05. A later memory-bound
phase draws 9,140 mW at P2 (PP[2] in the trace), the command sits at the
QoS floor, P2, through the whole worst window, and the power at the
floor is over the budget, so no law can meet it. The idle case places
its budget with the first share only, so this run is out of reach for
that phase without being counted as such.

Launch after reset and held loads with gaps (``--cases=launch`` and
``--cases=bubble``, 96 runs each, at D = 5). The single activity gave the
same launch figures. With the gap on one window and idle windows as
predicted, 5 of its 48 bubble runs went over 3% (worst 3.35% above), and
its other bubble figures lie within 1.6 points of these:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Case, per-state activity
     - Released rule
     - Predicted
     - Measured
   * - launch, idle at 0.03, largest excess
     - 0.16%
     - 13.81%
     - 2.68%
   * - launch, idle at 0.1, largest excess
     - 124.44% (46.07% single)
     - 16.68%
     - 3.77%
   * - first valid table after reset
     - 6.21 to 7.21 us
     - 2.21 us
     - 2.21 us
   * - launch, idle at 0.1, ``--act-init=0``
     -
     - 57.84%, table from the launch
     - 57.84%, table from the launch
   * - bubble, gap on one window, worst window
     - 11.46% below, 48 of 48 over 3%
     - 2.58% above, none over 3%
     - 10.42% below, 48 of 48 over 3%
   * - bubble, gap across two windows
     - 10.60% below, 48 of 48
     - 14.28% above, 48 of 48
     - 14.31% above, 48 of 48

Under the released rule the windows of an idle start teach the table, so
a cluster that idles at P2 launches well, while one that idles where the
policy raises the command launches from up to P11 against a table of idle
power. With the rule and ACT_INIT the table is valid 2.21 us after reset
and the command at the launch is the policy's, P2 to P11. With ACT_INIT
written to 0 no table forms until windows of the launch enter (27.21 to
68.21 us after reset), the ceiling stays at 15 through the idle start,
and the launch after a raising idle runs up to 57.84% over (row I-3). With idle
windows as predicted, I has wound up over the idle start, as in the gap.

The bubble case fails for a reason that no value of D removes. A gap
that covers one estimator window leaves it out, but a gap across two
windows leaves two windows at about half and a third of the activity,
which are not idle and enter. With k_act 1 they pull the activity down
for a few windows, and the cap reads the table once a tick, at a fixed
phase of a load that repeats every tick. Whether that snapshot holds the
dip depends on D and on where the gap lies. We moved the gaps away from
the cap tick by whole windows (``--gap-shift=0`` to ``7``, ``--cases=bubble
--levels=1.0,0.5``, 48 runs each):

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Gap starts after the tick (windows)
     - D = 4, on one window
     - D = 4, across two
     - D = 5, on one window
     - D = 5, across two
   * - 1
     - 1.21%
     - 1.21%
     - 2.64% above
     - 14.25% above
   * - 2
     - 3.07% above
     - 14.26% above
     - 7.45% above
     - 58.78% above
   * - 3
     - 7.57% above
     - 62.64% above
     - 1.68%
     - 18.83% above
   * - 4
     - 2.10%
     - 19.81% above
     - 2.11%
     - 11.44% below
   * - 5
     - 2.10%
     - 11.43% below
     - 2.10%
     - 11.47% below
   * - 6
     - 1.22%
     - 10.77% below
     - 1.71%
     - 10.77% below
   * - 7
     - 2.14%
     - 10.77% below
     - 2.00%
     - 10.24% below
   * - 8
     - 3.35% above
     - 11.99% below
     - 3.35% above
     - 11.95% below

At D = 4 the figures are nearly those of D = 5 one window later, so the
pass of D = 4 at the sweep's own gap position is luck. At D = 5, with
the gap on one window, the law meets the target at six of eight
positions. Across two windows it meets it at none: where the snapshot
catches the dip the average lies up to 59% above the budget, and
elsewhere the dip lowers PPB with P100B and the average lies 10 to 11%
below, as under the released rule. A slower activity at D = 5 and the
first three phases gave worst windows of 5.6 to 21.3% with the gap
across two windows at EST_K.k_act 2, and 2.6 to 8.6% at k_act 3 and 4,
and k_act 3 put 11 of 48 load steps over 3% (``--cases=load``, worst
13.43%), so it is no remedy.

Recommendation. D = 5, which the specification already gives. Idle
windows should enter PPB as predicted, because that is the only form
that meets the bubble case with the gap on one window, and a form must
meet the gate and the bubble case to be built. The per-state law with
the rule meets the gate at every share. It does not meet the bubble case
when the gap lies across two windows, at any of eight positions at D = 5
with idle windows as predicted (D = 4 met it at one), nor at the one
position run as measured, nor at two of eight positions with the gap on
one window as predicted, and with idle windows as predicted its idle-gap
excess is 13 to 17% (87% with the memory-bound profile) against 3 to 8%
as measured. The harness line cap_step_p4_bubble places the gap across
two windows on instances 1 and 3, and with the design of the rule they
ran 14.08 to 14.34% above the budget.

Idle threshold
^^^^^^^^^^^^^^

A gap of 1 us across two windows leaves work pending low in about half of
the cycles of each, so neither window is idle when idle means all 400
cycles. We made the threshold an option of the model's law
(``--idle-low=N``, a window is idle if ``i_work_pend`` was low in at least
N of its 400 cycles). At N = 400 the model is bit-identical to the rule
above, which we checked on the logs of ``--cases=bubble --levels=1.0,0.5
--gap-shift=1`` and of ``--cases=launch`` before and after the change.
Every row below is ``make sweep SWEEP_JOBS=3 SWEEP_ARGS='...'`` at D = 5,
with idle windows entering PPB as predicted and ACT_INIT at its reset
value, and the per-state activity unless ``--law=single`` is named.

The bubble case at every gap position was run with ``--cases=bubble
--levels=1.0,0.5 --law=L --idle-low=N --gap-shift=S``. Each entry covers 24
runs and gives the worst window, above or below the budget, with the
number of runs over 3% where there are any. A threshold below 400 changes
nothing with the gap on one window, because the windows around it have
work pending in every cycle, and N = 32 and N = 64 gave the same figures
at every position.

.. list-table::
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - ``--gap-shift``
     - Per-state, on one window, N = 400, 64 or 32
     - Per-state, across two, N = 400
     - Per-state, across two, N = 64 or 32
     - Single, on one window, N = 400 or 64
     - Single, across two, N = 400
     - Single, across two, N = 64
   * - 0
     - 2.64% above
     - 14.25% above (24)
     - 1.30% above
     - 3.35% above (4)
     - 14.35% above (24)
     - 1.30% above
   * - 1
     - 7.45% above (19)
     - 58.78% above (24)
     - 1.29% above
     - 8.05% above (24)
     - 58.78% above (24)
     - 1.72% above
   * - 2
     - 1.68% below
     - 18.83% above (24)
     - 1.29% above
     - 1.68% below
     - 18.83% above (24)
     - 1.29% above
   * - 3
     - 2.11% below
     - 11.44% below (24)
     - 1.73% above
     - 1.66% below
     - 11.44% below (24)
     - 1.73% above
   * - 4
     - 2.10% below
     - 11.47% below (24)
     - 1.27% above
     - 1.71% below
     - 11.51% below (24)
     - 1.27% above
   * - 5
     - 1.71% below
     - 10.77% below (24)
     - 1.30% above
     - 2.08% below
     - 11.42% below (24)
     - 1.49% above
   * - 6
     - 2.00% above
     - 10.24% below (15)
     - 1.46% above
     - 2.06% below
     - 11.47% below (24)
     - 1.46% above
   * - 7
     - 3.35% above (2)
     - 11.95% below (24)
     - 1.29% above
     - 2.10% below
     - 10.50% below (24)
     - 1.29% above

With N = 64 or 32 both halves of a split gap are idle, and the gap across
two windows lies within 1.73% of the budget at every position under both
activities. The gap on one window still misses at two positions under
each activity, at shifts 1 and 7 under the per-state law and at shifts 0
and 1 under the single one, so the single activity does no better on the
bubble case.

We chose N = 64 over 32 on the dips of work pending. The plant draws a dip
of 3 to 20 cycles in every 400 of its own cycles, which are not aligned
with the estimator windows, so one window can hold two dips and up to 40
low cycles. At N = 32 such windows are idle and drop the windows held back
before them. The windows that entered the activity are counted by the
double-precision check, summed over the runs of a row. The idle-gap
entries give the largest excess in P3/P4, P6/P7 and P10/P11.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - ``SWEEP_ARGS`` with ``--idle-low=N``
     - N = 400
     - N = 64
     - N = 32
   * - ``--cases=dip`` (48 runs)
     - 0 over 3%, worst 1.45%, 70,100 windows entered
     - the same as at 400
     - 0 over 3%, worst 1.45%, 61,136 windows entered
   * - ``--cases=load --fixed-share=0.3 --dips=1`` (48 runs)
     - 2 over 3%, worst 3.57%, 70,305 windows entered
     - the same as at 400
     - 3 over 3%, worst 4.44% (load_down_p3), 60,892 windows entered
   * - ``--cases=load --fixed-share=0.3``
     - 2 over 3%, worst 3.56% (0.35 to 1.0, P6/P7)
     - the same as at 400
     - not run
   * - ``--cases=load``
     - 0 over 3%, worst 2.74%
     - the same as at 400
     - not run
   * - ``--cases=idledrain --levels=1.0,0.7``
     - 16.76, 14.68, 13.35
     - 13.93, 12.24, 13.35
     - 13.93, 12.24, 13.35
   * - ``--cases=idle --levels=1.0,0.7``
     - 14.51, 15.91, 13.60
     - 13.70, 13.58, 13.34
     - not run
   * - ``--cases=launch`` (96 runs)
     - largest excess 13.81% (idle at 0.03) and 16.68% (idle at 0.1),
       table valid 2.21 us after reset
     - the same as at 400
     - not run

At N = 64 the same windows enter as at 400 in the dip case and in the load
steps with dips, so every window with a dip is still learned and the table
follows a load step as before. The idle threshold also trims the idle-gap
excess a little, because the window in which a gap starts is now idle, so
it drops the held drain windows one window earlier and one fewer enters.
The gate at N = 64 gave the figures of the full set at D = 5 above, to the
last digit, with no budget over 3% and no span over one P-state at floors
P2 to P4:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - ``SWEEP_ARGS``
     - Per-state activity, N = 64
   * - ``--budgets=48 --idle-low=64``
     - 0, 0, 0; 2.01%, 1.75%, 1.42%
   * - ``--budgets=48 --fixed-share=0.1 --idle-low=64``
     - 0, 0, 0; 1.99%, 1.35%, 1.14%
   * - ``--budgets=48 --fixed-share=0.3 --idle-low=64``
     - 0, 0, 0; 1.36%, 1.23%, 1.09%
   * - ``--budgets=48 --fixed-share=0.5 --idle-low=64``
     - 0, 0, 0; 1.97%, 1.69%, 0.90%
   * - ``--budgets=48 --memory=1 --idle-low=64``
     - 0, 0, 0; 2.39%, 1.69%, 1.40%

No run of this subsection left a double-precision bound, and no run was
broken.

The two positions that still miss with the gap on one window come from
the window after the gap. The plant ramps the level back over 120 cycles,
half of them without events, so that window counts about 85% of the
level's events. It is not idle and it enters, and with k_act 1 it lowers
A[p] of its state by about 7.5% and PP by about 6%. The next three
windows bring it back, and the five after them are dropped by the next
gap, so the table repeats the same dip at the same phase of every tick.
The correction cannot remove it. I holds PPB at P100B (6,032 mW against
6,032 mW in the run below), which cancels the error of the table averaged
over a tick, while the ceiling and the count read one snapshot of the
table per tick. At shift 1 the snapshot falls just after the dip (run 2,
bubble_p3 at level 1.0, 70% into the pair, cut, ``--cases=bubble
--levels=1.0,0.5 --idle-low=64 --gap-shift=1 --run=2 --trace=1``), where
PP[3] and PP[4] read 4,681 and 6,252 mW against 4,990 and 6,670 mW at
shifts 2 to 4, so the count rises from 7 to 10 and the average runs 7.2%
over the budget. At shift 7 (``--gap-shift=7 --run=9``, bubble_p6 at level
1.0, 30% into the pair, raise) the snapshot catches the dip in PP[6] (10,042 mW against
10,730 mW at shifts 0 to 4) and the count rises by one. The miss belongs
to the law. The case only shows it by repeating at the tick's period and
phase, and a snapshot of a table that moves within a tick errs in the
same way for any load that does so. To confirm the cause we added a
model option that keeps the window after an idle window out of the used
windows, without dropping the held ones (``--skip-after-idle=1``). With
``--idle-low=64 --skip-after-idle=1`` the bubble case at ``--gap-shift=0``
to ``7`` gave worst windows of 1.28 to 1.67% above the budget with the
gap on one window and 1.27 to 1.30% above across two, and no run over 3%.
At all four levels (the same options without ``--levels``, 48 runs on
one window and 48 across two at each shift) they were 1.39 to 1.67% and
1.40 to 1.91% above, again with no run over 3%.

The same options gave the worst windows and counts over 3% of
``--idle-low=64`` alone, to the last digit, on the five gate rows above,
on the load steps at share 0 and at 0.3 with and without dips, on the dip
case, on the launch and on both idle-gap cases. In the dip case 70,064
windows entered instead of 70,100, and we did not trace which windows
were left out.

Recommendation. An idle threshold of 64 cycles. With it the per-state law
meets the gate at every share with the figures of the rule at 400, still
learns every window with a dip, and meets the bubble case with the gap
across two windows at all eight positions (worst 1.73%). It does not meet
the bubble case at every position, because with the gap on one window it
misses at shift 1 (19 of 24 runs, worst 7.45%) and at shift 7 (2 runs,
3.35%), as at 400. The single activity does no better on the bubble case
(misses at shifts 0 and 1, worst 8.05%), and at 64 it misses the gate at
shares 0.1 to 0.5 and with the memory-bound profile with the figures of
the full set above at 400 (the five gate rows with ``--law=single
--idle-low=64``). The per-state law met the gate and the
bubble case at every position only with the window after an idle window
left out as well.

Decision. The specification and the design take the per-state activity
with D = 5, an idle window at 64 or more cycles without work pending, the
window after an idle one left out of the used windows, idle windows in PPB
as predicted and ACT_INIT at 48,000. These are the defaults of the model's
law and of ``make sweep``. With them the law meets the 144-budget gate at
every share and the bubble case at every gap position (figures of
``--idle-low=64 --skip-after-idle=1`` above). Harness cap_step_p4_bubble
(``make test``) measured 1.00% on the design, with the gap on one window
at instances 0 and 2 and across two at instances 1 and 3, and cap_idle_gap
a largest excess of 13.35% after a launch.

Sweep results with stretched and briefly idle loads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Under the law of release 1.5 a load that stretches the clock in every
window, or whose queue empties for 64 cycles or more in every window,
teaches the activity nothing after a load step. No used window finds five
clean windows that are not idle after it, so the table keeps the old load
and I stops at its clamp of an eighth of the budget. Four sweep cases build
such loads from a load step under a held budget. The budget is placed in a
pair at the level before the step, and every sliding 100 us window from
300 us to 900 us after the step is held to 3% of it:

* ``--cases=hintload``: a full-array hint into the held level every 200 to
  300 cycles, with HINT_EN in force from 20 us before the step, PSTATE_MIN
  2 and the other HINT_CFG fields at reset. At the reset PSTATE_MIN of 8
  the hints are refused once the cap has taken the command below P8, the
  windows there are clean, and the law of release 1.5 met the target, so
  the case lowers it. ``--cases=hintsparse`` is the same with 800 to 1,200
  cycles between hints.
* ``--cases=droopload``: a level-1 droop of 2 to 10 cycles on one monitor
  every 297 to 363 cycles, released by the reset hysteresis and hold, so
  that up to 146 cycles of a window are stretched.
* ``--cases=dipload``: one gap of 70 to 90 cycles with work pending low
  and no events in every estimator window.

Each case runs 21 steps: from 8/15 to 11/15 of the full load and back
(5/15 to 12/15 and back for dipload) with the budget 25, 50 and 75% into
P8/P9, and two more steps up and two down in other pairs at the same three
places. Four dipload steps down leave the budget above the power at P15
and are not reachable. The harness lines cap_step_p4_hintload,
cap_step_p4_droopload and cap_step_p4_dipload make the step from 8/15 to
11/15 (5/15 to 12/15) on three instances and a step down on the fourth,
with the budget placed in the model's PRED of P8 and P9 after the first
load is learned. On the design of release 1.5 (``make test
TESTS='^cap_step_p4_(hint|droop|dip)load$' TEST_SIMS=verilator``) they
failed with worst 100 us averages 17.59%, 17.55% and 56.02% from the
budget. No window entered the activity from 300 us after the step, and
the model matched the design in every cycle.

Every row below is ``make sweep SWEEP_JOBS=2 SWEEP_ARGS='...'`` with the
case's own options and the law's options in the first column, and gives
the steps over 3% of those reachable and the worst window. The last column
is the hint plant of cap_step_p4_hints (``--hints=1 --floors=4
--budgets=22 --levels=1.0,0.85``), where a bubble of 200 cycles with work
pending precedes every hinted relaunch, with its budgets over 3%, spans
over one P-state and worst window. ``--stretch-max=T`` keeps a window clean
with up to T stretched cycles, and ``--stretch-quiet=Q`` keeps a stretched
window k clean if one of windows k-Q-1 to k-2 was stretched.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 14 14 20

   * - Law options
     - hintload
     - hintsparse
     - droopload
     - dipload
     - ``--hints=1``
   * - ``--idle-low=64 --stretch-quiet=0`` (release 1.5)
     - 21 of 21, 63.42%
     - 21 of 21, 63.47%
     - 21 of 21, 63.42%
     - 14 of 17, 57.28%
     - 0, 0, 1.48%
   * - ``--idle-low=200 --stretch-quiet=0``
     - 21, 63.42%
     - 21, 63.47%
     - 21, 63.42%
     - 0, 2.65%
     - 0, 0, 1.48%
   * - ``--idle-low=200 --stretch-quiet=0 --stretch-max=32``
     - 21, 63.42%
     - 0, 1.51%
     - 21, 63.42%
     - 0, 2.65%
     - 1, 3, 4.00%
   * - ``--idle-low=200 --stretch-quiet=0 --stretch-max=64``
     - 0, 1.51%
     - 0, 1.51%
     - 21, 63.42%
     - 0, 2.65%
     - 15, 16, 11.62%
   * - ``--idle-low=200 --stretch-quiet=0 --stretch-max=160``
     - 0, 1.51%
     - 0, 1.51%
     - 0, 1.48%
     - 0, 2.65%
     - 20, 20, 10.83%
   * - ``--idle-low=200 --stretch-quiet=3``
     - 0, 1.46%
     - 0, 1.48%
     - 0, 1.49%
     - 0, 2.69%, one span of two
     - 0, 0, 1.48%
   * - ``--idle-low=200 --stretch-quiet=5``
     - 0, 1.46%
     - 0, 1.48%
     - 0, 1.49%
     - 0, 2.65%, one span of two
     - 0, 0, 1.48%
   * - ``--idle-low=200 --stretch-quiet=8``
     - 0, 1.46%
     - 0, 1.48%
     - 0, 1.49%
     - 0, 2.65%, one span of two
     - 0, 0, 1.48%

An idle threshold of 200 cycles alone mends the dips, because a window
with one gap of 70 to 90 cycles is then learned with the gap in its count.
A threshold on the stretched cycles of a window cannot mend both stretched
loads without breaking the hint plant. A relaunch's stretch there (PRE 12,
HOLD 32) lasts about 56 cycles and is often split between two windows,
while a window of hintload holds up to 48 stretched cycles and one of
droopload up to 146. At T = 32 the split stretches pass and one budget of
the hint plant misses, and at 64 and 160 most relaunches pass. The window
of the bubble before the relaunch then enters at a third to three quarters
of the level's activity, A of its state falls by up to 30%, and the ticks
that read the table move lo between P4 and P6 (the T = 64 row with
``--run=1 --trace=1``). The rule that the sweep chose looks back instead. A stretch after five
windows without one is a launch, and only the window in which it starts
and the next one are unclean. A load that stretches every few windows
always has a stretched window two to six windows back. A first form of
the option, which the model no longer has, left out only the window in
which the stretch starts (an earlier stretch in windows k-5 to k-1) and
put one budget of the hint plant over 3% (3.59%). There a relaunch's
stretch began in the last cycles of the window of its bubble and went on
into the next window, which then entered at 87% of the activity. Q = 3, 5
and 8 gave the same figures but for the dipload steps, and we took Q = D =
5.

The chosen law (``--idle-low=200 --stretch-quiet=5``, now the defaults of
the model and of ``make sweep``) gave the same summaries as the law of
release 1.5, figure for figure, on every case of the gate and of the
released harness lines that the sweep covers, and the same number of
entering windows on every one of them except the two idle-gap cases (50
and 51 more of about 15,000):

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - ``SWEEP_ARGS`` with ``--idle-low=200 --stretch-quiet=5``
     - Both laws
   * - ``--budgets=48`` and with ``--fixed-share=0.1``, ``0.3``, ``0.5``
       and ``--memory=1`` (144 runs each)
     - 0, 0, 0 over 3% and no span over one P-state at floors P2, P3 and
       P4; worst 2.01/1.75/1.42%, 1.99/1.35/1.14%, 1.36/1.23/1.09%,
       1.97/1.69/0.90% and 2.39/1.69/1.40%
   * - ``--cases=bubble --gap-shift=S``, S = 0 to 7 (96 runs each)
     - none over 3%, worst 1.39 to 1.67% on one window and 1.40 to 1.91%
       across two
   * - ``--cases=idle --levels=1.0,0.7``
     - largest excess 13.70, 13.58 and 13.34% in P3/P4, P6/P7, P10/P11
   * - ``--cases=idledrain --levels=1.0,0.7``
     - 13.93, 12.24 and 13.35%
   * - ``--cases=load`` (48 runs)
     - 0 over 3%, worst 2.74%
   * - ``--cases=load --fixed-share=0.3``, and with ``--dips=1``
     - 2 over 3%, worst 3.56% and 3.57% (0.35 to 1.0, P6/P7)
   * - ``--cases=holds`` (64 runs)
     - 0 over 3%, worst 1.05%
   * - ``--cases=dip`` (48 runs)
     - 0 over 3%, worst 1.45%
   * - ``--cases=launch`` (96 runs)
     - largest excess 13.81% (idle at 0.03) and 16.68% (idle at 0.1), table
       valid 2.21 us after reset
   * - ``--cases=gated --levels=1.0,0.5`` (16 runs)
     - span one P-state, worst 7.92% in P0/P1, 3.37% in P1/P2
   * - ``--cases=floorhold --levels=0.7`` (144 runs)
     - 0 over 3%, worst 1.48%
   * - ``--hints=1 --floors=4 --budgets=22 --levels=1.0,0.85``
     - 0 over 3%, no span over one P-state, worst 1.48%

No run of this subsection left a double-precision bound (at most 41% of
the bound of a and 51% of that of PP used), and no run was broken.

One dipload step spans two P-states in one 100 us block under every Q
(the step from 0.7 to 0.85 of the load with the budget 75% into P12/P13
at 0.7, 23,727 mW; ``--cases=dipload --run=11 --trace=1``). At 0.85 the
budget lies within the read-to-read noise of PP[13], which the dips of 70
to 90 cycles give at k_act 1 (23,407 to 23,718 mW over the run), so lo
moves between 12 with n of 8 to 10 and 13 with n of 0 or 1, and the block
from 400 us to 500 us after the step holds a tick at P12 and one at P14.
Its worst window is 2.33%. The ceiling rule, not the learning of the
load, makes the span, and the case is listed in the known issues.

Decision. The specification takes an idle threshold of 200 cycles and a
stretched window k that is clean when one of windows k-6 to k-2 was
stretched, with the clamp of I unchanged, because these meet the target
on all three loads and change no figure of the gate, the bubble case or
the released cases. On the RTL of this law the harness lines gave the
figures below (``make test
TESTS='^(cap_step_p4_(hint|droop|dip)load|cap_step_p4|cap_step_p64|cap_step_p4_bubble|cap_idle_gap|cap_step_p4_mem|est_accuracy|b16_shortest)$'
TEST_SIMS=verilator``). All ten passed with no mismatch against the model,
est_accuracy at 0.23% from the double-precision model and b16_shortest
with every command at exactly 16 cycles. The column of release 1.5 is
that of ``make test`` on the release 1.5 tree. The 26 pred lines of
tb_top passed on the same RTL under the team simulator alone (``make test
TEST_SET=all TESTS='^pred_'``), with no mismatch against the model.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Harness line
     - Release 1.5
     - This law
   * - cap_step_p4_hintload
     - 17.59% (fails)
     - 1.06%, span one P-state
   * - cap_step_p4_droopload
     - 17.55% (fails)
     - 1.13%, span one P-state
   * - cap_step_p4_dipload
     - 56.02% (fails)
     - 2.11%, span one P-state
   * - cap_step_p4
     - 0.79%
     - 0.79%
   * - cap_step_p64
     - 0.84%
     - 0.84%
   * - cap_step_p4_bubble
     - 1.00%
     - 1.00%
   * - cap_step_p4_mem
     - 0.54%
     - 0.54%
   * - cap_idle_gap, largest excess
     - 13.35%
     - 13.35%



Sweep results with loads that idle part of every window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cap law of "Power prediction" learns the activity per busy cycle and
scales the table by the busy share U, and PPB takes its prediction from the
copy of the table made at each cap tick. ``--cases=gapload`` runs the
load steps of dipload with one gap per window in which ``i_work_pend`` is
low and no events arrive, of a length drawn from ``--dip-min`` to
``--dip-max`` cycles. We ran every case below with ``make sweep
SWEEP_JOBS=8 SWEEP_ARGS='...'``, once with the law of the specification
and once with ``--law-busy=0`` added, which selects the law of release 1.5
(idle at 200 low cycles, the activity per window, U held at 1.0, PPB from
the live table). Each entry gives the runs over 3% and the worst 100 us
window from 300 us after the step, over the reachable runs. For the idle
cases it gives the largest excess over the budget after the launch, to
which the 3% target does not apply.

.. list-table::
   :header-rows: 1
   :widths: 46 14 20 20

   * - ``SWEEP_ARGS``
     - Reachable runs
     - Busy-share law
     - Release 1.5 law
   * - ``--cases=gapload --dip-min=100 --dip-max=150``
     - 15
     - 2, 3.35%
     - 13, 5.93%
   * - ``--cases=gapload --dip-min=200 --dip-max=260``
     - 15
     - 7, 4.15%
     - 15, 47.86%
   * - ``--cases=gapload --dip-min=300 --dip-max=380``
     - 7
     - 7, 10.64%
     - 7, 58.13%
   * - ``--cases=dipload``
     - 17
     - 1, 3.23%
     - 0, 2.79%
   * - ``--cases=load``
     - 48
     - 2, 3.88%
     - 0, 2.77%
   * - ``--cases=idle`` (largest excess)
     - 24
     - 24, 13.95%
     - 24, 13.95%
   * - ``--cases=idledrain`` (largest excess)
     - 24
     - 24, 13.80%
     - 24, 13.80%
   * - ``--cases=bubble --gap-shift=0``
     - 96
     - 0, 1.97%
     - 0, 1.62%
   * - ``--cases=bubble --gap-shift=2``
     - 96
     - 0, 1.91%
     - 0, 1.66%
   * - ``--cases=bubble --gap-shift=4``
     - 96
     - 0, 1.70%
     - 0, 1.67%
   * - ``--cases=bubble --gap-shift=6``
     - 96
     - 5, 3.77%
     - 0, 1.54%
   * - ``--cases=hintload``
     - 21
     - 0, 2.21%
     - 0, 1.53%
   * - ``--cases=droopload``
     - 21
     - 0, 2.16%
     - 0, 1.53%
   * - ``--floors=3 --budgets=48 --levels=0.6,1.0``
     - 48
     - 0, 1.40%
     - 0, 1.40%

No run left a double-precision bound. The largest shares of a bound used
were 99% of that of a and 90% of that of PP, both in the gapload case
with gaps of 300 to 380 cycles, where a window of 20 to 100 busy cycles
multiplies the floor of a_k by up to 20 in ab_k. Every other case used at
most 47% and 69%.

The law brings the gapload case with gaps of 200 to 260 cycles from 47.86%
to 4.15%, but does not meet the target on every step. With gaps of 300 to
380 cycles every reachable step is over 3%, and their commands span two to
four P-states in one 100 us block (lo from 8 to 15). The
bubble case with the gap across two windows at a shift of 6 windows and
the load steps into P3/P4 at level 1.0 are over 3% under this law and not
under the law of release 1.5.

Sweep results with the group entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the sweeps of the law of the specification, with the activity
entered per group, the load of a stale state's activity, the block error
and the constants GROUP_MIN 3, FRESH 20 and KP 8192, beside the per-window
law on the same
runner. Each row is ``make sweep`` with the options given in
``SWEEP_ARGS``. idle and launch read only the excess over the budget,
where the 3% target does not apply. No run left a double-precision bound.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - ``SWEEP_ARGS``
     - Over 3%, worst
     - Per-window law
   * - (none, the grid)
     - 0, 1.90%
     - 0, 1.88%
   * - ``--memory=1``
     - 4, 4.33%
     - 0, 2.33%
   * - ``--cases=load``
     - 0, 1.47%
     - 2, 3.88%
   * - ``--cases=bubble``
     - 0, 2.66%
     - 0, 1.97%
   * - ``--cases=bubble --gap-shift=6``
     - 0, 2.92%
     - 5, 3.77%
   * - ``--cases=dipload``
     - 0, 1.96%
     - 1, 3.23%
   * - ``--cases=gapload``
     - 0, 2.09%
     - 0, 2.37%
   * - ``--cases=holds``
     - 0, 1.03%
     -
   * - ``--cases=load --trim-cfg=0x32642FF1 --trim-cfg2=0x000A0021
       --margins=clean``
     - 0, 2.50%
     - 0, 2.77%
   * - ``--floors=3 --budgets=48 --levels=0.6 --trim-cfg=0x32642FF1
       --trim-cfg2=0x000A0021 --margins=clean``
     - 0, 2.62%
     -
   * - ``--cases=idle`` (excess)
     - 24, 8.38%
     - 24, 13.95%
   * - ``--cases=launch`` (excess)
     - 46, 8.47%
     - 68 of 96, 16.68%

The four misses of the memory-bound grid and their cause are in
``doc/known_issues.rst``, "Cap target".

Results
~~~~~~~

The counts below are from the harness tests of ``make test``, summed over
the four instances, and include the final drain of the logs. A command is a
cycle in which the model or the design raises ``o_cmd_valid``. These
counts were taken in release 1.1 and were not taken again, and there was
then no mismatch outside the four known failures of that release.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Test
     - Commands
     - At B+16
     - Lowered by a limit
     - Telemetry records
     - APB accesses
   * - droop_latency
     - 1,070
     - 600
     - 470
     - 600
     - 309,636
   * - b16_shortest
     - 8,004
     - 8,004
     - 0
     - 8,004
     - 3,076,895
   * - cap_step_p4
     - 804
     - 804
     - 0
     - 804
     - 450
   * - cap_step_p64
     - 804
     - 804
     - 0
     - 804
     - 433
   * - est_accuracy
     - 569
     - 568
     - 1
     - 568
     - 28,115
   * - corner_droop_vraise
     - 780
     - 640
     - 140
     - 640
     - 596
   * - corner_trip_before_fraise
     - 112
     - 84
     - 28
     - 84
     - 205
   * - corner_stale3
     - 729
     - 668
     - 61
     - 668
     - 448
   * - corner_reset_midslew
     - 540
     - 540
     - 0
     - 540
     - 811
   * - dr9_period_skew
     - 212
     - 212
     - 0
     - 212
     - 105
   * - model_random
     - 2,069
     - 1,728
     - 341
     - 1,728
     - 802,014
   * - reset_sync_edges
     - 58
     - 58
     - 0
     - 58
     - 81
   * - patch_ctrl_apart
     - 28
     - 28
     - 0
     - 28
     - 146

The sequencer and the event log, from the same runs. These figures were
taken before the sequencer and the event log were compared exactly, when
every request was compared for value and tag and every change for its
cycle window.

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 16 18

   * - Test
     - Regulator / FLL requests
     - Gate and retention changes
     - Settled P-state changes
     - Event records (sequencer)
   * - droop_latency
     - 979 / 817
     - 8
     - 555
     - 626 (10)
   * - b16_shortest
     - 2,271 / 2,271
     - 8
     - 2,267
     - 8,495 (2,271)
   * - cap_step_p4
     - 430 / 434
     - 8
     - 429
     - 394 (380)
   * - cap_step_p64
     - 392 / 396
     - 8
     - 392
     - 377 (368)
   * - est_accuracy
     - 71 / 71
     - 8
     - 67
     - 101 (71)
   * - corner_droop_vraise
     - 547 / 335
     - 8
     - 331
     - 544 (170)
   * - corner_trip_before_fraise
     - 109 / 94
     - 8
     - 78
     - 145 (109)
   * - corner_stale3
     - 386 / 390
     - 8
     - 386
     - 394 (332)
   * - corner_reset_midslew
     - 205 / 211
     - 160
     - 131
     - 9 (4)
   * - dr9_period_skew
     - 32 / 36
     - 8
     - 32
     - 40 (32)
   * - model_random
     - 823 / 677
     - 14
     - 468
     - 2,564 (64)
   * - reset_sync_edges
     - 37 / 43
     - 14
     - 36
     - 38 (34)
   * - patch_ctrl_apart
     - 28 / 28
     - 8
     - 24
     - 40 (28)

With the exact sequencer and event-log comparison, the four runs that keep
the log full while it is read back gave these figures (harness built by
Verilator, manifest seeds). Every sequencer port was compared in every
cycle and every record in FIFO order, with no mismatch.

.. list-table::
   :header-rows: 1
   :widths: 26 22 22 30

   * - Test
     - Regulator / FLL requests
     - Event records (sequencer)
     - OVERFLOW records (drops counted)
   * - droop_latency
     - 989 / 816
     - 34,490 (1,000)
     - 2,568 (35,198)
   * - droop_latency_log
     - 995 / 844
     - 34,637 (988)
     - 2,570 (35,038)
   * - model_random
     - 830 / 685
     - 31,467 (615)
     - 725 (18,268)
   * - model_random_log
     - 1,283 / 1,030
     - 31,499 (929)
     - 633 (18,063)

Results with issue hints
~~~~~~~~~~~~~~~~~~~~~~~~

The figures below are from the harness runs of one ``.ci/run`` on a fresh
clone (instrumented Verilator build, ``make coverage`` and ``make test``),
summed over the four instances. Every test passed, with no mismatch of
``o_pre_stretch`` or of any other compared value, and every counter read
agreed with the harness's own count.

Droop entries at launches on seed 40, with HINT_EN set and clear. They are
measured figures. The specification sets no target for them. The entries
are the harness's counts over the whole run. The counters cover only the
time since each instance's own reset, and the harness checked them against
its counts for the same span.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - hint_launch_on
     - hint_launch_off
   * - launches, each behind a hint
     - 164
     - 164
   * - droop entries at launches, ``o_pre_stretch`` high
     - 24
     - 0
   * - droop entries at launches, ``o_pre_stretch`` low
     - 97
     - 133
   * - DROOP_PRE, DROOP_BARE since the last reset
     - 14, 46
     - 0, 65
   * - hints counted, taken, absorbed since the last reset
     - 2,529, 886, 1,563
     - 0, 0, 0
   * - refused for the clock gate and for the P-state since the last reset
     - 29, 51
     - 0, 0
   * - PRE_CYCLES since the last reset
     - 3,872
     - 0
   * - reference cycles with the engine slowed
     - 23,456
     - 17,227

With hints on, 24 of the 121 entries at launches found the clock already
stretched, against none of 133 with hints off. The harness does not record
where in a launch an entry falls. Under the plant assumption a ramp slowed
inside the window resumes at full rate when the window closes, which we
take to be why most entries still find the clock running. PRE, HOLD and
the plant were not tuned.

The table above is from the cap law of release 1.3. In the run of ``make
test TEST_SET=all TEST_SIMS=verilator`` on commit 214ec03, under the
predicted-power law, hint_launch_on counted 169 launches and 9 of its 108
droop entries at launches with ``o_pre_stretch`` high, and hint_launch_off
159 launches and 114 entries, none with it high. Both passed.

The released targets with hints on, from ``make test TEST_SET=all
TEST_SIMS=verilator`` on the tree with the prediction fix for launch
windows (commit 214ec03). Every line passed with no mismatch against the
model.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Target figure
     - Hint traffic
   * - droop_latency_hints
     - 14,320 crossings, stretch at exactly 2 and throttle at exactly 3
       cycles, 38 of them with ``o_pre_stretch`` high in the crossing
       cycle
     - 143 launches, 1,641 hints taken, DROOP_PRE 37
   * - b16_shortest_hints
     - 8,004 commands, every one at B+16, none missed
     - 142 launches, 1,733 taken
   * - cap_step_p4_hints
     - worst 100 us average 1.44% from budget, span one P-state (1.41%
       with idle windows and the per-state activity)
     - 386 launches, 4,892 taken
   * - est_accuracy_hints
     - 27,960 reads bit-exact to the fixed-point model, at most 0.173%
       from the double-precision one
     - 38 launches, 403 taken

The figure in parentheses is from ``python3 tools/run_tests.py --set
release --sims verilator --jobs 3`` with the four _hints lines in
``--filter``, on the tree with idle windows and the per-state activity,
before and after the idle threshold of 64 cycles, with the same figures.
All four passed with no mismatch against the model.

Before the prediction fix cap_step_p4_hints missed the cap target at
3.39% with a span of two P-states (see "Closed-loop cap sweep" for the
trace and the fix). b16_shortest_hints once stopped on "hint counter reads
did not finish", because the harness read the hint counters while the
background APB traffic and the patch loads still ran and then waited at
most 20,000 cycles for the APB queues of all four instances to be empty at
once. The background accesses now stop before the counter reads, and the
line passes.

Results with Vmin trim
~~~~~~~~~~~~~~~~~~~~~~

The figures below are from ``make test TESTS='^trim_energy_o(n|ff)$'`` (the
Verilator runs of trim_energy_on and trim_energy_off), 4,000 us of the
same phased load on seed 60. They are measured figures, not targets. Both
runs passed with no mismatch against the model and no harness check
error, and the estimator's boxcar stayed within its double-precision bound.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Instance
     - Energy, trim on
     - Energy, trim off
     - Change
   * - 0 (uncapped)
     - 128.076 mJ
     - 139.896 mJ
     - -8.45%
   * - 1 (uncapped)
     - 135.633 mJ
     - 146.342 mJ
     - -7.32%
   * - 2 (22 W budget)
     - 83.495 mJ
     - 83.238 mJ
     - +0.31%
   * - 3 (17 W budget)
     - 63.914 mJ
     - 64.455 mJ
     - -0.84%
   * - All four
     - 411.117 mJ
     - 433.932 mJ
     - -5.26%

With trim on the mean trim over the cycles settled at P2 to P15 was 3.61,
3.68, 2.91 and 3.19 VID steps for instances 0 to 3. The trim counters
read 5, 5, 21 and 19 rises, one fall each, and no backoff or clear. The
energy of the capped instances hardly moves, which we take to be because
the cap holds their power at the budget and the lower VIDs let them run
at higher P-states. Over all four instances P13 and P14 take 9.3% of the
settled cycles with trim on against 3.4% with trim off.

The mean trimmed VID (table VID less the trim in force) and the mean rail
VID per settled P-state, over all four instances, are in the next table.
P0 to P8 had no trim in force on this seed (P0 and P1 never have one), so
their trimmed VID is the table VID. With trim off every trimmed VID is
the table VID.

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 16 16 16 16

   * - P
     - Table VID
     - Share on / off
     - Trimmed VID, on
     - Rail VID, on
     - Rail VID, off
     - Trim, steps
   * - P9
     - 145
     - 3.1% / 9.2%
     - 143.10
     - 143.32
     - 145.07
     - 1.90
   * - P10
     - 150
     - 15.2% / 9.8%
     - 146.39
     - 146.52
     - 150.08
     - 3.61
   * - P11
     - 155
     - 12.0% / 14.0%
     - 151.78
     - 151.85
     - 155.11
     - 3.22
   * - P12
     - 160
     - 10.1% / 10.8%
     - 156.99
     - 157.06
     - 160.02
     - 3.01
   * - P13
     - 165
     - 6.0% / 2.3%
     - 162.30
     - 162.41
     - 165.09
     - 2.70
   * - P14
     - 170
     - 3.3% / 1.1%
     - 168.04
     - 168.07
     - 170.18
     - 1.96
   * - P15
     - 180
     - 47.6% / 47.4%
     - 176.18
     - 176.18
     - 180.00
     - 3.82

The energy table and the VID table above were taken under the cap law of
release 1.3 and were not taken again. In the run of ``make test
TEST_SET=all TEST_SIMS=verilator`` on commit 214ec03, under the
predicted-power law, trim_energy_on and trim_energy_off passed with a total
of 410.918 mJ against 418.916 mJ (-1.9%), instance 1 -8.1% and the other three
+0.3% to +4.1%, and mean trims of 3.42 to 4.26 steps. We have not
analysed why the energy of instance 0 no longer falls with trim on.

The released targets with trim on, from the same run, all passed:

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Target figure
     - Trim traffic
   * - droop_latency_trim
     - 5,789 crossings, stretch at exactly 2 and throttle at exactly 3
       cycles
     - 245 rises, 63 trim moves, 6,402 backoffs
   * - b16_shortest_trim
     - 8,004 commands, every one at B+16, none missed
     - 258 rises, 161 trim moves
   * - cap_step_p4_trim
     - worst 100 us average 0.80% from budget, span one P-state (also
       0.80% with idle windows and the per-state activity)
     - 80 rises, 46 trim moves
   * - est_accuracy_trim
     - 27,960 reads bit-exact to the fixed-point model, at most 0.232%
       from the double-precision one
     - 102 rises, 69 trim moves, 5,143 windows with corrected factors

The figure in parentheses is from ``python3 tools/run_tests.py --set
release --sims verilator --jobs 3`` with the four _trim lines in
``--filter``, on the tree with idle windows and the per-state activity,
before and after the idle threshold of 64 cycles, with the same figures.
All four passed with no mismatch against the model.

trim_hints_on runs the trim_energy_on load with hints on. In the same run
it passed, with mean trims of 3.39 to 3.59 steps and 43 rises, and its
energy (391.517 mJ)
is not compared with the runs above because the hints change the plant.

Results with visit counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below are from the Verilator run of visit_counts on seed 70 in
``make test TEST_SET=all TEST_SIMS=verilator`` on commit 214ec03, under the
predicted-power law. The numbers of states are
measured figures, not targets. Each instance counted 599 visits, one per
period boundary from the commit of VISIT_EN to the swap, and every one of
the 4,096 entries of each held bank equalled the model's count at its
index, with no PSLVERR. The 16,779 APB accesses of the run, the entry
reads among them, were also compared with the model access by access, with
no mismatch, and no harness check failed.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Instance
     - Budget
     - Junction
     - Visits
     - States visited
   * - 0
     - 60 W
     - 45 degC
     - 599
     - 22
   * - 1
     - 30 W
     - 60 degC
     - 599
     - 25
   * - 2
     - 22 W
     - 75 degC
     - 599
     - 25
   * - 3
     - 17 W
     - 90 degC
     - 599
     - 45

The instances differ in both budget and junction temperature, so the
figures show one load spread over four operating points, not the effect
of either alone. The run takes 611,799 cycles. Its Verilator run time was
60 s in that run and 42 and 201 s in two earlier runs of the same test and
seed, depending on the load of the shared machine.

Results with authenticated patch tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

b16_shortest_auth passed in two Verilator runs with
``python3 tools/run_tests.py --filter '^b16_shortest_auth$' --sims
verilator``, the second on commit 7c46b76, with the same figures. Summed over the four instances,
the 8,004 commands all issued at B+16 and equalled the model, and the
model compared 1,855,679 APB accesses and 9,544 event records with no
mismatch. Of 1,032 authenticated loads, 764 passed and switched in, 159
were refused with reason TAG and 109 with reason VERSION, each as the
harness expected. The runs took 439 s and 248 s of wall-clock time at load
averages of about 22 and 12 on eight cores, so the line is marked
``release`` beside the other b16_shortest lines with a feature on.

With the new ports tied low, b16_shortest (237 s) and patch_ctrl_apart
passed again on the harness with these changes.

Known failures
~~~~~~~~~~~~~~

Harness cap_step_p4_gapload_s87, cap_step_p4_gapload_long and _s111 and
tb_top pred_gap_every_window are marked as known failures of the cap
target (``doc/known_issues.rst``). cap_step_p4_bubble was marked under
an earlier rule for idle windows and has passed since the window after an
idle one was left out of the activity. Four campaign lines were marked as known failures under the cap law of release
1.3. Their marks were removed, and the stretches that missed then end as
follows:

.. list-table::
   :header-rows: 1
   :widths: 30 36 17 17

   * - Test
     - Stretch
     - Release 1.3 law
     - Predicted-power law
   * - cap_campaign_floor2
     - P2/P3, the worst of two
     - 3.51%
     - 0.47%
   * - cap_campaign_floor2_s62
     - P2/P3, the worst of two
     - 3.79%
     - 1.61%
   * - cap_campaign_floor2_p64
     - P2/P3
     - 3.82%
     - 0.63%
   * - cap_campaign_floor3_s51
     - P3/P4, 5,695 mW at level 1.0
     - 3.29%
     - 0.41%
   * - cap_campaign_floor3_s51
     - P3/P4, 3,098 mW at level 0.5
     - 3.09%
     - 0.67%

cap_step_p4_hints and b16_shortest_hints, which failed before the
prediction fix and the harness fix, pass (see "Results with issue hints").

Cap target after a cut and a raise
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

borrow_b1 and borrow_b1_direct take a budget cut and, 10 us later, a raise
to just below the need at P15. An earlier integrator law let the ceiling
fall to P11 by the raise, and the 100 us average stayed more than 3% below
the new budget until 460 to 470 us after it. Under the predicted-power
law the ceiling is formed from the prediction at the tick that takes the
budget, so it stands at P15 from the first decision after the raise. The
figures below are from ``make test TEST_SET=all TEST_SIMS=verilator`` on
commit 214ec03, with these lines named in ``TESTS``. Every line passed.

- borrow_b1. The uncapped need is read as 37.8 W, so A is 35.0 W and E
  38.0 W, above the warm need at P15 (37.8 W). The loan starts at the
  first exchange after the first CAP command, 10 us after the cut, and
  every lease carries it. The command is P15 at every decision from the
  loan on, and from 300 us the 100 us average stays within 0.42% of E.
- borrow_b1_direct. The raise goes to 37.2 W, 1.5% below the need at P15.
  The ceiling is P15 on nine ticks of ten and P14 on the tenth, and from
  300 us on the 100 us average stays within 0.10% of the budget, with the
  command spanning one P-state.

The borrow_b1 set-up alone does not reach the case of a budget just below
the need at P15, because the uncapped need that it reads places E above the
warm need. borrow_b1_direct therefore raises to 1.5% below the need at P15,
and the campaign places a fifth of its budgets within the top 5% of the
range. The other cap lines of borrowing and the cap step lines gave:

- borrow_b1_settled. The warm need at P15 is 37.8 W, so A is 35.3 W and E
  38.3 W. Capped at A, the borrower holds its average 0.14% from A on P14
  and P15. It asks at the first exchange after the commit, because a CAP
  decision anywhere since the previous exchange counts (design review
  R5-2), and is granted at once. All 130 leases from the first loan carry
  the full 3 W, E stays at 38.3 W, and every block average is 1.18 to
  1.25% below E with the command on P15.
- borrow_cap_target. The worst 100 us block average is 0.38% from E, the
  worst sliding 100 us average, sampled every microsecond, 0.38%, and the
  command spans P14 to P15 in every block.
- borrow_lender_step. The lender's policy raises it from P2 to P9 in
  steps of one or two P-states over the first 40 us after the load step,
  with the reason POLICY. The cap ceiling is P9 from the second exchange,
  and the command first has the reason CAP 50 us after the step. The
  surplus falls to 1.82 W at the fifth exchange and to 0 at the sixth, so
  the first lease with G_out = 0 starts 60 us after the step. The lender
  holds its own budget within 0.09%.
- borrow_latency4 and borrow_latency2. The worst 100 us average is 0.49%
  from E in both, with the command on P15.
- cap_step_p4 and cap_step_p64. The worst 100 us average is 0.80% and
  0.78% from the budget, and the command spans one P-state.

With hints on, cap_step_p4 measures 1.44% with a span of one P-state (see
"Results with issue hints"), and with Vmin trim on 0.80% (see "Results
with Vmin trim").

Running the tests
-----------------

Every test is one line of a manifest (``dv/**/tests.list``)::

    NAME TOP FILELIST SEED [PLUSARGS...] [MARK...]

Verilator builds each testbench once per file list and runs every seed
from that build. The team simulator compiles with each run. Harness lines
run under Verilator only, and every other line runs under both simulators.
A test starts as soon as its own build is done, the longest runs first.
``make test TESTS=REGEX`` runs the matching tests only.

CI and release runs
~~~~~~~~~~~~~~~~~~~

CI must finish within its 120-minute limit on a two-core machine, so we
size it at 6,500 processor seconds or less and 30 minutes or less on eight
cores. A line without a mark runs in CI. Three marks at the end of a line
leave some of its runs to ``make release``, which runs outside CI beside
``make sweep`` before each release:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Mark
     - Runs left to ``make release``
   * - ``release``
     - every run of the line
   * - ``other-at-release``
     - the runs of the simulators other than Verilator (the team simulator)
   * - ``verilator-at-release``
     - the Verilator run
   * - ``xfail``
     - none (it marks a known issue, as before, and may follow the others)

``make test`` makes the CI runs, ``make release`` exactly the runs that
CI leaves out, and ``make test TEST_SET=all`` every run. ``make mutants``
runs each row's test whatever its marks, except the rows with an
equivalence proof, whose test and proof run in ``make release``
(``scripts/mutants.py run --proof-rows only``). A new test is one new line,
which runs in CI under both simulators. We mark it when CI would outgrow
its size otherwise, in this order:

* ``release`` for a measured figure that no target requires (energy,
  launch counts), a released target repeated with a feature on (the
  ``_hints`` and ``_trim`` lines), another seed of a line that stays in
  CI, and the cap step campaign.
* ``other-at-release`` for a tb_top line that is neither a target, a
  corner case of the requirements nor the end-to-end test. Verilator
  still runs it in CI and counts its coverage.
* ``verilator-at-release`` for a testbench whose Verilator build adds no
  coverage of the RTL, such as a testbench with the formal checks bound in
  (``formal/sim_*.f``) that CI already runs without them. The properties
  must run in the team simulator, so CI keeps that run.

Every released target keeps its own test in CI: the harness tests
droop_latency, b16_shortest, cap_step_p4, cap_step_p64 and est_accuracy,
the corner cases (harness corner_droop_vraise, corner_trip_before_fraise,
corner_stale3 and corner_reset_midslew, tb_top droop_vraise,
dr4_trip_sweep, stale_sensor, reset_midtraffic and parity_fallback), and
the tests behind two of the borrowing figures of the README
(borrow_cap_target and borrow_b1_settled). The conservation
check runs in every harness test. The visit counters keep their unit
testbench, the simulation twin of their proof and every tb_top visit
line under Verilator but swap_edges, resync_swap, enable and
clear_fetch, with visit_epochs and visit_random also under the team
simulator.
cap_step_p4_mem is a released target repeated with a feature on, but it
stays in CI (about 74 s under Verilator) because it is the only
harness line in CI whose events do not all follow the core clock.

Seven pred lines carry ``verilator-at-release`` and nine more carry
``release``, although their testbench is tb_top (see "CI time" for the
second group). Without their Verilator runs the rest
of the CI set reaches the same lines, branches and cover points (taken
from the coverage data of "Coverage"), while those runs take 66 to 158
processor seconds each with coverage. The team simulator keeps their
checks in CI at about 18 processor seconds a line. pred_clamps is needed for three lines of
alb_cap, so it keeps its Verilator run and leaves the other simulator's to
the release.

brake_sweep_adopt and brake_sweep_boot also carry ``verilator-at-release``.
Their Verilator runs took 184 and 102 s without coverage, while the team
simulator runs them in CI in about 10 s each. Whether the rest of the CI set
reaches the same lines and branches without them was not measured.

.. list-table:: Runs of each manifest
   :header-rows: 1
   :widths: 22 39 39

   * - Manifest
     - In CI (286 runs)
     - At release only (280 runs)
   * - ``dv/harness``
     - 19 lines under Verilator: the targets, corner cases and borrowing
       figures above, dr9_period_skew, reset_sync_edges,
       sync_cycle_access, the two patch_ctrl lines, cap_step_p4_mem,
       cap_step_p4_bubble and cap_idle_gap
     - 53 lines: visit_counts, every cap_campaign line, trim_energy_on and _off,
       trim_hints_on, hint_launch_on and _off, the eight ``_hints`` and
       ``_trim`` lines of released targets, b16_shortest_auth, the ``_mem`` lines other than
       cap_step_p4_mem, droop_latency_log,
       model_random and model_random_log, borrow_b1, borrow_b1_direct,
       borrow_latency4, borrow_latency2 and the borrowing protocol lines (borrow_lender_step, borrow_two_ask,
       borrow_all_capped, borrow_reset_each, borrow_realign,
       borrow_chain_resync, borrow_b3, borrow_b4, borrow_chain_b5)
   * - ``dv/tb``
     - 99 lines under Verilator; e2e, model_selftest, droop_vraise,
       dr4_trip_sweep, dr10_brake, stale_sensor, reset_midtraffic,
       parity_fallback, cap_floor, reg_reset, status_cfg_err,
       resync_parity, patch_crc_a263, visit_epochs, visit_random,
       auth_pass, auth_arm_boundary and the four strap and fuse lines
       (auth_strap_arm, auth_strap_boundary, auth_fuse_edge,
       auth_pin_reset) also under the team simulator, and sixteen pred
       lines (c1_cut_raise, c2_vmax_lo, c3_early_budget, c4_resync_forming,
       trim, adopt, reset and the nine lines of idle windows, pred_i1_dips
       to pred_m2_idle_launch) and ewma_tau_1ms under the team simulator
       only
     - b16_2000, hint_flood, cap_cfg_commit, cap_en_toggle, cap_resync,
       cap_reset, cap_reset_1c, cap_regs, dr10_brake_s22, dr2_budget_edge,
       dr5_emerg_raise, dr13_droop_hold, work_pend, est_commit, hist,
       tel_drop, quant_hyst, reset_busy, the _s2 and _s3 seeds of the
       random lines but e2e_s3, nine borrowing lines (lend_two, ask,
       windows, first_cycle, tag_sync, resync, commit, b5, lease_evt),
       trim_dither_rise, trim_est_factor, four visit lines (swap_edges,
       resync_swap, enable, clear_fetch) and the nine pred lines not run in
       CI under both simulators, the sixteen pred lines of CI and
       ewma_tau_1ms under Verilator, and the other lines under the team
       simulator
   * - ``dv/units`` and ``dv/model``
     - every line under both simulators
     - none
   * - ``dv/formal``
     - under the team simulator formal_chk_e2e, formal_chk_visit_random,
       formal_chk_auth_random and the first seed of the unit checker
       lines, and formal_chk_borrow_s1, formal_chk_hint_s1, formal_chk_trim_s1 and
       formal_chk_visit_s1 under Verilator
     - the second seeds (the _s2 lines) and the other tb_top checker
       lines (evt_burst, visit_resync_swap, visit_ecc,
       visit_sweep_access, auth_pass, auth_lock_unauth) under both
       simulators, and the
       Verilator runs of the tb_top, dvfs, droop and visit unit lines,
       whose testbenches and seeds CI already runs without the checks
       bound in

``make release`` last ran as one target on a fresh clone of this tree
(commit c6ca030), in 67 minutes on eight cores beside other jobs. Its
results and the runs made again alone are in ``doc/known_issues.rst``,
"Verification". The figures below are of the earlier run on a fresh
clone of release 1.4.

``make release`` ran as one target on a fresh clone of release 1.4
(commit 2c9a9a0, with the back-to-back bus traffic of the testbenches and
before the authenticated patch tables), with ``CI=true``, beside other
jobs on the eight cores at a load average of 10 to 30 and at a lower
scheduling priority than they had. It took 2,702 s and 10,796 processor
seconds (user 10,493, system 303):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Result
   * - Release proof job
     - borrow_restart_apart gave its expected counterexample at depth 70
       (109 s)
   * - Release test runs
     - 205 of 206 passed. b16_shortest_trim failed with "trim register
       reads did not finish": with the new bus mix its last trim register
       reads waited behind a queued patch load for longer than the 2,000
       cycles that the harness allowed. The harness now allows 20,000
       cycles, as for the hint reads (commit 3f75ed7), and the line passed
       alone under Verilator on the tree with the authenticated patch
       tables (``tools/run_tests.py --set all --sims verilator --filter
       '^b16_shortest_trim$'``).
   * - Mutant rows with an equivalence proof
     - 9 proved equivalent, 2 waivers, 405 s
   * - Exit code
     - 2, from the one failed run

A trial of the same target on the tree before the bus change (commit
a96b0db) passed every part (206 of 206 runs, the same proofs) in 3,412 s
and 11,197 processor seconds at a still lower priority. The release lines
added since then (b16_shortest_auth, auth_random_s2, the other-simulator
runs of the tb_top auth lines and the ``_mem`` harness lines) have not run
in one ``make release``. Their own runs are given in "Authenticated patch
tables in tb_top", the harness results of b16_shortest_auth and
"Memory-bound activity".

``.ci/run`` starts ``make formal`` and ``make mutants`` on three jobs each
and runs ``make lint``, ``make elab``, ``make coverage`` and ``make test``
beside them. The coverage run builds tb_top, the unit testbenches and the
formal unit checks with instrumentation, and the harness without it, to
save the cost of the instrumented harness runs. The coverage target must
then be reached by tb_top and the unit tests alone (see "Coverage"). It also makes every uninstrumented run of the CI set while
its builds compile, and keeps the results. ``make test REUSE_COVERAGE=1``
then takes every result that the coverage run made from the same sources
(marked "(coverage run)") and runs the rest. At the end ``.ci/run``
prints the log, wall-clock time and processor time (user and system, over
all processes) of every target, and the sum of processor time over all
targets. The processor time is the better figure on a shared machine,
because the wall-clock time of a target grows with the load that other
jobs put on the cores.

Several test runners may work in one tree at once, as the base runs of
``make mutants`` do, and they share the team simulator's work folder and
the table of run times. The runner creates each link of that folder with
an exclusive create and accepts a link that already leads to the same
place. Every file that runners share is written to a temporary name and
renamed. Two runners never build one Verilator folder at the same time.
A run that cannot start still fails. Every scratch path lies inside the
clone, so two clones can run CI at once.

CI time
~~~~~~~

On the tree with the five mends of release 1.5 (310 CI runs) one
``.ci/run`` on a fresh clone (CI=true, empty HOME) passed in 1,283 s and
6,386 processor s on eight cores, beside ``make synth`` and ``make pnr``
(formal 463 s, mutants 302 s, coverage 1,280 s). No two-core run was made.

On the release 1.5 tree (281 CI runs) one ``.ci/run`` on a fresh clone
(CI=true, an empty HOME) on eight cores passed in 2,343 s and 8,523
processor seconds: lint 4 s and 3 processor seconds, elab 0 and 0, formal
614 and 626, mutants 425 and 785, coverage 2,337 and 7,109 (98.4% of
lines, 98.9% of branches, 107 of 107 cover points), and test reported the
280 results of the coverage run. A ``make release`` at the lowest
scheduling priority ran beside it for its first 28 minutes and was then
stopped, and a run of the release set under the team simulator (three
jobs) ran beside its last 14 minutes, so the wall-clock time is not that of
an idle machine. The largest part is the instrumented tb_top build, whose
C++ compile took about 20 minutes of this run under that load. The run on two cores
was not made. From the processor seconds it needs at least 71 minutes
there, and the single-threaded steps of the tb_top build add to that.

Before the strap and reset cases of auth_pin_reset moved to their own file
list (``doc/known_issues.rst``), the Verilator pass of the tb_top build did
not finish within 28 minutes in an earlier ``.ci/run`` of this tree, which
was stopped with it. Without those cases the Verilator pass takes about 5
minutes.

Before the split, the ``.ci/run`` of release 1.3 took 2,038 s on eight
cores and about 16,000 processor seconds (coverage 13,307, of which 6,247
for the instrumented harness lines and 3,048 for the other simulator's
runs, mutants 2,043, formal 639). On two cores that is over two hours.

After the split and the moves to ``make release`` described above, one
``.ci/run`` on a fresh clone (CI=true, an empty HOME) on eight cores gave
the figures below, while a layout run of four units used part of the
machine for its second half. That run had 260 CI runs; the second seeds
of the random tb_top and checker lines then went to the release, which
leaves 249.

.. list-table::
   :header-rows: 1
   :widths: 16 14 18 52

   * - Target
     - Seconds
     - Processor seconds
     - Result
   * - lint
     - 5
     - 4
     - pass
   * - elab
     - 0
     - 0
     - pass
   * - formal
     - 744
     - 664
     - 20 jobs pass
   * - mutants
     - 803
     - 1,584
     - 59 killed, 5 proved equivalent, 1 waived
   * - coverage
     - 928
     - 4,211
     - 260 runs pass; 96.1% of lines, 99.1% of branches, 100 of 100
       cover points
   * - test
     - 0
     - 0
     - every result taken from the coverage run
   * - all
     - 935
     - 6,463
     - pass

The next ``.ci/run``, on a fresh clone of the tree with the second seeds
moved (249 CI runs), on an otherwise idle machine, passed in 601 s and
4,365 processor seconds: lint 3, elab 0, formal 469 (456 s), mutants
1,020 (518 s), coverage 2,873 (595 s, 96.1% of lines, 99.1% of branches,
100 of 100 cover points), test 0. The processor time of the first run is
higher because its jobs shared the cores with the layout run. So CI takes
10 to 16 minutes on eight cores and 4,400 to 6,500 processor seconds,
inside the size of 6,500 and the 30 minutes; on two cores the processor
time alone is 37 to 54 minutes. The harness line visit_counts and the
proofs of the equivalent mutants have since left CI (below). The next runs
to leave it are the Verilator runs of tb_top lines outside the targets and
corner cases.

The first twelve pred lines of tb_top came with the predicted-power law,
after both runs above. We timed them
with ``make test TESTS='^pred_'`` (both simulators, no instrumentation) and
with the runner of ``make coverage`` on those lines alone
(``tools/run_tests.py --coverage --set ci --sims verilator --filter
'^pred_'``), at a load average of 13 to 17 on eight cores, with the tb_top
builds already made. The processor seconds of each run, with its child
processes, were:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test
     - Team simulator
     - Verilator
     - Verilator, instrumented
   * - pred_c1_cut_raise
     - 14
     - 137
     - 142
   * - pred_c2_vmax_lo
     - 12
     - 98
     - 103
   * - pred_c2_floor_hi
     - 15
     - 96
     - 104
   * - pred_c2_prop_lo
     - 15
     - 90
     - 105
   * - pred_c3_early_budget
     - 18
     - 115
     - 126
   * - pred_c3_early_budget_floor1
     - 19
     - 115
     - 129
   * - pred_c4_resync_forming
     - 19
     - 93
     - 97
   * - pred_en_toggle
     - 18
     - 95
     - 99
   * - pred_trim
     - 10
     - 61
     - 59
   * - pred_adopt
     - 17
     - 94
     - 94
   * - pred_reset
     - 15
     - 92
     - 90
   * - pred_regs
     - 14
     - 89
     - 84
   * - All twelve
     - 186
     - 1,175
     - 1,230

On the tree with the predicted-power law, the coverage run of "Coverage"
(273 runs, before pred_clamps and the marks above, with the other
simulator's runs, on three jobs) took 2,719 s and 5,207 processor seconds,
while other jobs kept the load average of the eight cores between 16 and
33. Measured afterwards with ``/usr/bin/time`` at a load average of about
8, the Verilator runs of the thirteen pred lines with
coverage took 1,480 processor seconds (pred_clamps 120) and their runs
under the team simulator 230. Unmarked, the twelve pred lines of the
merge would add about 1,570 processor seconds to the coverage target, and
CI would come to about 6,450 on an idle machine. With the marks, CI keeps
about 330 of them. ``make mutants`` gains seven rows and the proofs of M70,
M73, M83 and M84 (224 processor seconds, see ``doc/mutants.rst``), so we
expect about 5,100 processor seconds for ``.ci/run`` on an idle machine.

Two ``.ci/run`` were made on fresh clones of the tree with the
predicted-power law, on an otherwise idle machine. The first, with every
mutant row in ``make mutants`` and the lines of the manifests as they came
with the law, passed in 1,125 s and 7,236 processor seconds: lint 4, elab
0, formal 583, mutants 1,464, coverage 5,185. That is over the size of
6,500, so the rows with an equivalence proof moved to ``make release``
(see ``doc/mutants.rst``), and dr10_brake_s22 and the harness line
visit_counts moved there too. The second run, on the tree that lands,
passed in 905 s and 5,425 processor seconds: lint 3, elab 0, formal 466
(411 s), mutants 484 (265 s), coverage 4,472 (900 s, 264 runs, 98.5% of
lines, 98.8% of branches, 100 of 100 cover points), test 0. On two cores
the processor time alone is about 45 minutes.

Before the law, the ``.ci/run`` above took 601 s and 4,365 processor
seconds on eight idle cores, and a later one on the same tree 952 s and
4,720 processor seconds under the load of other jobs.

Three ``.ci/run`` were made on fresh clones of the tree with the
authenticated patch tables and the memory-bound profile (CI=true, an empty
HOME). All passed. Each run took the processor seconds below, which are
over the size of 6,500:

.. list-table::
   :header-rows: 1
   :widths: 14 14 10 10 10 10 12 20

   * - Commit
     - CI runs
     - formal
     - mutants
     - coverage
     - all
     - Seconds
     - Load
   * - 5f9503a
     - 298
     - 617
     - 967
     - 6,449
     - 8,037
     - 1,435
     - other jobs for the first half
   * - c61b45a
     - 279
     - 534
     - 866
     - 5,310
     - 6,713
     - 1,168
     - none
   * - acab11a
     - 258
     - 616
     - 953
     - 5,535
     - 7,108
     - 1,284
     - none

Coverage was 91.0% of lines before the exclusion of the round constant
table of alb_auth_sha and 98.3% after it (774 of 787 points), and 98.8%
of branches (988 of 1,000), in each run. Between the first two runs 17
tb_top lines and 2 checker lines, and between the last two 19 tb_top lines
and 4 checker lines, moved to ``make release`` (see "Runs of each
manifest"), but the third run took more processor time than the second
with 21 runs fewer. On this machine the figure of one tree varies by a
few hundred seconds from run to run, which is larger than what the moves
saved. The new work adds the auth tb_top lines (about 440 processor
seconds), eleven mutant rows, the patch proof, cap_step_p4_mem (about 110
s) and a larger tb_top build. The second and third runs lost two cover
points, both reached only by dr3_limit_sweep among the moved lines, so
that line keeps its Verilator run in CI and dr5_emerg_raise moved
instead. That last change of marks has not been through a ``.ci/run``.

We then looked at the share of the team simulator, which compiles the
testbench and its C++ model with every run. Its runs of the CI set (88
runs, 23 of them on tb_top) took 103 s and 265 processor seconds on three
jobs, at a load average of 8 to 12 on eight cores from other work. The
command was ``/usr/bin/time python3 tools/run_tests.py --set ci --jobs
3`` with ``--sims`` naming the team simulator alone. A compile kept across
those runs could therefore save at most a part of 265 processor seconds,
about 3% of a ``.ci/run``, because 136 of the 159 tb_top runs under the
team simulator are made at release only.

The simulator can keep its compiled work in a cache folder. In our trials
it stored nothing for a design that loads DPI C code, whether the C code
was compiled with the run or given as a library built beforehand. Every
testbench with the C++ model (tb_top, tb_est, tb_auth, tb_auth_kat and
the model self-test) is such a design. For tb_dvfs, which has no C code,
the cache was filled by the first run and reused by later ones, also by
three runs started at once against one folder, and an edit of a bench
file and of an RTL file in a scratch copy under ``build/`` was picked up
by the next run. A tb_dvfs run takes only 0.1 to 0.4 processor seconds,
so there is nothing to gain. The runner does not use the cache.

We timed four tb_top lines three times each, with ``/usr/bin/time``
around the command that the runner makes, in the runner's work folder of
the team simulator. Every run passed, and the printed results of the
three forms were identical. The mean processor seconds of a run were:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Test
     - As the runner makes it
     - With a cache folder
     - Model built beforehand
   * - e2e
     - 8.5
     - 8.6
     - 4.3
   * - cap_floor
     - 9.3
     - 9.3
     - 4.9
   * - dr4_trip_sweep
     - 6.2
     - 6.2
     - 2.2
   * - work_pend
     - 6.7
     - 6.8
     - 2.8

About 4 processor seconds of every tb_top run go to compiling the C++
model (eight files at -O1 in one compiler call). Building it once per
file list would save about 120 processor seconds in the CI set (94 on
tb_top, the rest on the other benches with the model) and about 560 at
release. It was not taken, because the runner would then compile the
model itself, with flags copied from the simulator, and hand the
simulator a file list without the C++ files. A change of the simulator's
own compile would then go unnoticed by the tests.

Coverage
--------

``make coverage`` builds tb_top, the unit testbenches and the formal unit
checks with line, branch and user coverage, runs the CI set of their
lines, merges the data and reports the RTL under ``rtl/`` (the behavioural
RAM models excluded, because the macros are black boxes in synthesis).
The harness is built plain (``UNINSTRUMENTED`` in the Makefile), and an
empty ``UNINSTRUMENTED`` measures it again. Without the harness, tb_top and the unit tests of the CI set
reach 96.1% of lines (622 of 647 points, 16 excluded) and 99.1% of
branches (844 of 852) against a target of 90% on each, and hit all 100
cover points, in the ``.ci/run`` of "CI time". alb_visit reaches 100% of
its lines (47 of 47) and 98.6% of its branches (71 of 72). Every exclusion
is listed with its reason in ``dv/coverage/exclusions.txt``. The report,
with the hit count of every cover point above, is written to
``build/coverage/report.txt``.

On the tree with the predicted-power law we ran the commands of ``make
coverage`` with three jobs and the other simulator's runs, as ``.ci/run``
does (``make coverage RUN_ALL_SIMS=1`` with three jobs).
reg_reset and model_selftest failed on stale expected values (the reset
values of CAP_CFG, CAP_GAIN and EST_K, and a self-test of the borrowing
model that relied on the released cap law) and were left out. The other
runs reached 96.8% of lines (655 of 677) and 98.5% of branches (892 of
906), and alb_cap only 88.9% of its lines, because no test reached the
error clamp at +2^15 - 1 mW, the clamp of I at -E / 8 or E' below zero.
After the two fixes and the new line pred_clamps, their three Verilator
runs were made on the same instrumented build and merged with the others,
which gave 98.5% of lines (667 of 677) and 99.0% of branches (897 of 906).
The changed units measured as follows:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - File
     - Lines before
     - Branches before
     - Lines after
     - Branches after
   * - alb_cap
     - 88.9% (24/27)
     - 100% (38/38)
     - 100% (27/27)
     - 100% (38/38)
   * - alb_est
     - no points
     - no points
     - no points
     - no points
   * - alb_est_pred
     - 97.6% (41/42)
     - 97.9% (47/48)
     - 97.6% (41/42)
     - 97.9% (47/48)
   * - alb_est_recip
     - 100% (8/8)
     - 100% (16/16)
     - 100% (8/8)
     - 100% (16/16)
   * - alb_est_mac
     - 100% (39/39)
     - 97.8% (45/46)
     - 100% (39/39)
     - 97.8% (45/46)
   * - alb_est_counters
     - 100% (6/6)
     - 100% (14/14)
     - 100% (6/6)
     - 100% (14/14)
   * - alb_regs
     - 100% (56/56)
     - 95.2% (40/42)
     - 100% (56/56)
     - 100% (42/42)
   * - alb_regs_cfg
     - 96.2% (51/53)
     - 93.8% (15/16)
     - 100% (53/53)
     - 100% (16/16)
   * - alb_regs_cfg_tables
     - 80.0% (28/35)
     - 92.3% (24/26)
     - 100% (35/35)
     - 100% (26/26)

The gaps of the register files before were reg_reset's writes and reads,
which the failing run did not count. Two points of alb_est_pred stay
unreached, and neither can be reached. The saturation of F (line 320) never
binds, because a 10-bit ratio times a 16-bit V2' gives at most 65,471
after the rounding, below the clamp of 65,535. The default item of the
write-stage case (line 328) is a code that no destination uses.

Unit testbenches of the policy engine and the sequencer
-------------------------------------------------------

``dv/units/policy/tb_policy.sv`` drives ``alb_policy`` with a stand-in for
the slot chain and for the patch strobes of the register file. A cycle model
in the testbench predicts every output, and each one is compared in every
cycle: the proposal with its throttle and reason, the PATCH_STATUS fields,
PATCH_ADDR with its next lane, PATCH_CRC_CALC, the fallback flag, the event
and the three status pulses. The lock output is compared in the cycle of
each strobe. A strobe reaches the unit in the cycle after its access cycle
A. The model's CRC-32 is checked against the standard check value before
the run.

``dv/units/dvfs/tb_dvfs.sv`` drives ``alb_dvfs`` with an arbiter stand-in, a
regulator model (slew, settle delay, no acknowledge, acknowledges with the
previous tag or for a superseded request) and an FLL model (lock time, no
lock, a stale lock before each real one, and a take delay of up to 4
cycles from a request to the cycle in which the model takes it). A
scoreboard follows the settled VID bound, the settle and lock waits, the
target and the sequencer's table copy, and checks in every cycle that the
ports keep the rules of the sequencer section of the specification. Beside it, ``dvfs_ref.sv`` is a
cycle-exact reference written from the decision rules of "Sequencer cycles"
in the specification. It predicts every request with its VID or ratio and
tag, the clock gate, retention, the settled P-state, the busy and
voltage-transition flags, both event lanes with their data and the
lock-timeout status pulse, and the testbench compares all of them in every
cycle. The specification gives no brake ratio for the first cycle after
reset, so a run whose synchronized brake is high in that cycle is not
compared until its next reset. No shipped test does this. Each test prints
the cycles, requests and events compared.

Three tests cover the boot's two lock waits and the brake on a raise:

* ``dvfs_boot_oldlock`` and ``dvfs_boot_oldlock_slow`` (lock times 186 and
  754 cycles, take delay 2) bring the FLL tag to 0, raise to P15 so that
  its request carries tag 1, and reset the sequencer alone for two cycles,
  timed so that the old lock arrives in each cycle from the first cycle
  after the reset to three cycles after it. They check the FLL output
  against maxratio of the rail in every cycle, with the clock gated too.
* ``dvfs_brake_raise`` sets BRAKE_PSTATE 9 and raises the synchronized
  brake from 3 cycles before to 3 cycles after the cycle in which step 6 of
  a raise from P5 to P11 is decided.

In every test the scoreboard checks that the requested ratio is at most the
brake ratio of the cycle before whenever the brake was high in it, that no
VID is requested before the second boot lock, and that the second request
of P0's ratio shows two cycles after the first lock. The random tests leave
the gated check of the FLL output off, because after a reset the scoreboard
judges the rail by the reset table while the FLL may still hold a ratio
that a committed random table allowed.

``dv/units/trim/tb_trim_unit.sv`` drives ``alb_trim`` with random margin
codes, droop levels, window starts, cap ticks, sequencer states,
temperatures and configuration commits, and compares in every cycle the
requested trims, the hold-off count, the four counters with their overflow
bits, the overflow pulse and the TRIM_BACKOFF records with a reference in
the testbench that keeps each window as a record and applies the rules of
"Vmin trim" at the window's end. It runs at the shipped 48-bit counters
and at 5-bit counters, which saturate within a run (``trim_ref_s1`` to
``_s4``). The reference was written beside the unit by its designer, from
the specification, so it is not independent of the RTL in the way the
C++ model is. tb_top compares every trim with the model as well.

The trims reach the sequencer as an input of requested trims. Every run
ties them to 0 except the three ``dvfs_trim_random`` runs, which take the
random mix of ``dvfs_random`` and change the trims in about 2 or 6 cycles
of 100. A change sets the trim of a random active state to a value from 0
to the smaller of 15 and its VID in the table copy, and half of the changes
during a transition lower the target's trim, so that trim redirects happen.
Every trim is 0 from the cycle after an adoption's copy, as the trim unit
clears them. With trims the reference also latches the target's trim,
keeps the trims in force by the rules of "Trims" in the specification and
starts the trim moves and trim redirects, and the testbench compares the
trims in force, the target and the VID column of the table copy in every
cycle. The scoreboard keeps its own trims in force and judges VID requests,
retention release, ungating, DONE and the frequency bounds against the
trimmed VIDs. It requires a trim redirect when the target's trim falls
below the latched one, and a trim move within three idle cycles when one
is due. Each trim run prints its trim moves and trim redirects, about 60 to
180 and 90 to 480 per run.

One scoreboard check was too strict. During an adoption it expected every
FLL request to carry the adoption's ratio, also the retry of a lock
timeout after a later commit had changed the committed table. The retry
keeps the requested ratio, so that check now leaves the retry to the
lock-timeout check.

Review against the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both testbenches were written together with their units. We read their
reference code and checks line by line against the Policy, Patch table,
Sequencer, Registers and "Where requests meet" sections of the interface
specification, without reading the RTL, and changed the following.

Policy engine:

- PATCH_CTRL bits written together act one after the other in the order
  CANCEL, REVERT, ARM, so the last one wins. The reference let CANCEL
  override REVERT and ARM, and REVERT override ARM.
- A status pulse is expected in the cycle its event is stamped. When PARITY
  and CRC_FAIL fall due in one cycle, CRC_ERR now follows CRC_FAIL into the
  next cycle.
- All 4,096 ROM entries are looked up once from settled P-state 8, so that
  no delta is clipped, and compared with the rule.
- A faulty patch entry is looked up on purpose. PARITY used to come only
  from the collision scenario.
- The random mix writes one PATCH_CTRL request bit at a time, and ARM is
  never combined with other bits while the port is locked, because the
  register file refuses such a write whole. Bits written together are
  driven in their own test.

Sequencer:

- Tags count up by one per request on each port, and VID, ratio and tag hold
  between requests. Both tags are 0 in the first cycle after reset, and P0's
  ratio is requested with tag 1 in the second.
- No VID request falls in the cycle in which a settle wait ends by its
  timeout. A VID that is already requested is not requested again while its
  wait is open. A ratio that is already requested is not requested again
  while its lock wait is open, except by the lock-timeout retry. The retry
  keeps the ratio, or takes the lower ratio of a REDIRECT raised in the same
  cycle.
- An adoption lowers the ratio to what the new table allows at the settled
  VID, and TABLE_ADOPT comes only after that lock.
- A raise held at step 6 by droop or by a lower next command must be
  redirected to a higher command within three cycles.
- The brake ratio is taken from the table copy of the previous cycle, and
  the cycle of a TABLE_ADOPT is no longer left out of the brake check.
- A VID request with the clock running is an error only when the target is
  P0 or P1. The old check also refused it when the settled P-state was P0
  or P1, which the steps allow once step 7 has ungated and a redirect
  follows.

Two checks were left as they were. LOCK_TMO is expected to carry the tag of
the request that timed out, which the specification does not state. A
lowering of the ratio is bounded by the maxratio checks and the step 8
check, and is compared with the target's ratio only at a redirect.

Where the specification is open, the testbenches take these readings:

- A VID above the settled VID is a raise for the settle timeout, and any
  other VID is a lowering counted from the previous requested VID.
- A lock that arrives in the cycle in which the lock timeout is reached
  counts, and no retry follows.
- For the held raise at a cap tick, "outside fallback" is judged at the
  lookup of the period boundary.
- A committed table that differs from the copy only in V2 or VLEAK is not
  adopted.
- PATCH_CRC is not written during a check, because the specification does
  not say which value the check compares.

Results
~~~~~~~

The review found four tests that failed on the design as it then stood.
Each disagreement was fixed in the RTL (design review rows R4-2, R4-3 and
R4-5), and the four tests now pass in both simulators with no ``xfail``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Failure found, now fixed
   * - policy_ctrl_together
     - CANCEL and REVERT written together from idle left the port idle
       instead of a pending revert, and ARM written with another bit
       started no check. The harness test patch_ctrl_together failed on the
       same rule.
   * - policy_evt_collision
     - The CRC_ERR pulse came in the cycle of PARITY, one cycle before
       CRC_FAIL was stamped.
   * - dvfs_emerg_late, dvfs_random_3
     - A VID request after a redirect landed in the cycle in which the
       previous settle wait ended by its timeout. dvfs_random_3 showed it
       only under Verilator, because the other simulator draws a different
       stimulus stream.

Authentication engine testbench
-------------------------------

``dv/units/auth/tb_auth.sv`` drives ``alb_auth`` alone. A behavioural bank
of 256 words of 128 bits answers a read in the next cycle and returns
random data in a cycle after no read, so that a word used without a read is
caught. The expected tag of each check is the model's HMAC-SHA-256
(``alb_model_auth.cpp``, reached through ``dv/units/auth/auth_dpi.cpp``)
of the bank, the key, the version and the CRC as they stand in the start
cycle.

A reference in the testbench follows the engine from its ports alone and is
compared with it in every cycle:

- ``o_busy`` in engine cycles 1 to 4,694 and ``o_done`` in cycle 4,694
  exactly, with no ``o_done`` after a drop in cycles 1 to 4,694 (the done
  cycle included) or after a reset;
- at done, ``o_key_ok`` equal to ``i_key_valid`` of the start cycle and,
  with it high, ``o_tag_ok`` equal to the comparison of the model's tag
  with ``i_tag_exp``;
- bank reads only while ``o_busy`` is high, and all 256 words read in every
  check that completes;
- the registers that the microarchitecture notes list as key-bearing
  (``key_r``, ``u_sha.chain_r``, ``u_sha.a_r`` to ``u_sha.h_r``,
  ``u_sha.ahead_r`` and ``u_sha.window_r``), read by hierarchical
  reference, are zero in every cycle in which no check runs, from the first
  edge of a reset on. An unknown bit counts as nonzero.

The same registers must hold something nonzero in engine cycle 2 of some
check, so that the references are known to reach live state. While a check
runs, ``i_key`` changes about every 16 cycles, ``i_key_valid`` about every
32 and ``i_start`` pulses about once in 128 cycles, so the key copy and the
ignored start are exercised in every check.

Two things are not compared. The first cycle with ``i_rst_n`` low still
shows the state before the reset edge, so its outputs are left out, and a
reset in the done cycle may show the result or not. ``o_tag_ok`` is left
out when the key was invalid at start, because the specification gives
only the reason KEY for that case.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - auth_unit_rand_s1, auth_unit_rand_s2
     - 20 checks each on random tables (8% with one entry set, 4% all zero
       or all 0xFF), keys, versions and CRCs, half with the right tag and
       half with one bit flipped in a random tag word, and the key invalid
       at start in one check in seven. 30% of the checks are abandoned in a
       random engine cycle by a drop or a reset of 1 to 3 cycles and
       started again at once or up to 40 cycles later. One check in three
       starts in the cycle after the previous done, and a quarter of the
       gaps between checks carry a drop.
   * - auth_unit_edges
     - the all-zero and all-0xFF tables, entry 0, entry 4,095 and a random
       entry set to 1, one bit flipped in each of PATCH_TAG0 to PATCH_TAG7,
       the key invalid in the start cycle only and valid in it only,
       ``i_start`` in the done cycle (ignored) and in the cycle after it,
       and ``i_drop`` together with ``i_start`` while idle (the check runs)
   * - auth_unit_drops
     - a drop in 27 engine cycles placed on the engine's schedule: 1, 2,
       the last preload cycle, the load, first round and middle of the key
       block, the header block, the first bank read and the cycle its data
       arrives, a table block, the last bank read and the chaining update
       after it, the padding block, both outer compressions, the last
       chaining update, the compare, the wait after it, 4,693 and 4,694.
       Each drop is followed by a new check started in the next cycle.
   * - auth_unit_reset
     - a reset of 1 to 3 cycles in 11 of those cycles, each followed by a
       check started in the first cycle after reset

Results
~~~~~~~

The five lines passed under both simulators in ``python3
tools/run_tests.py --filter '^auth_unit'`` under both simulators on the
authentication tree, with no ``xfail``. The two simulators draw different
stimulus streams from the same seed, so the counts of the random lines
differ between them. The times are wall-clock seconds on a shared machine
with a load average of about 20 on eight cores.

.. list-table::
   :header-rows: 1
   :widths: 22 26 22 15 15

   * - Test
     - Checks completed (Verilator, team simulator)
     - Abandoned by a drop or reset
     - Verilator
     - Team simulator
   * - auth_unit_rand_s1
     - 20, 20
     - 4, 6
     - 1.2 s
     - 4.2 s
   * - auth_unit_rand_s2
     - 20, 20
     - 4, 6
     - 1.3 s
     - 3.1 s
   * - auth_unit_edges
     - 19, 19
     - 0, 0
     - 1.0 s
     - 4.6 s
   * - auth_unit_drops
     - 27, 27
     - 27, 27
     - 2.4 s
     - 5.5 s
   * - auth_unit_reset
     - 11, 11
     - 11, 11
     - 1.0 s
     - 3.5 s

Every completed check gave the expected ``o_key_ok`` and ``o_tag_ok`` in
engine cycle 4,694, every word was read while ``o_busy`` was high, and the
key-bearing registers read zero in every idle cycle compared. A second
run on commit 7c46b76, at a load average of about 12, passed as well in
0.3 to 1.3 s a line under Verilator and 2.0 to 2.8 s under the team
simulator. The Verilator build of the testbench takes about 100 s.
