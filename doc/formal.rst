Formal proofs
=============

Ten units carry properties that random simulation hits least often. They
are the arbiter's command register, the event log, the DVFS sequencer, the
slot chain of the scheduler, the droop responder, the borrowing unit,
which is proved as a pair of instances, the issue hint unit, the Vmin
trim unit, the visit counters and the patch table's authentication. Each has its own proof job
under ``formal/``, run by SymbiYosys through Yosys with its built-in slang
front end. ``bash scripts/formal.sh`` runs the jobs (this is the body of
``make formal``), writes everything under ``build/formal/`` and prints one
line per property group with its engine, mode and depth. The jobs are
independent, so four run side by side (``FORMAL_JOBS``, three in CI
beside its other targets), the longest first, and each has a wall-clock
limit of 3,600 s (``FORMAL_JOB_TIMEOUT``). The script exits non-zero when
a group fails, errors, times out or ends undecided. The limit was 1,200 s
until a ``.ci/run`` under a load average of 30 to 50 on eight cores, where
the 19 jobs used 519 processor seconds in 2,194 s and borrow_restart_apart
reached the limit. The limit only catches a hang.

One job is marked for the release. borrow_restart_apart shows the known
counterexample of linked instances with different PERIODs (see "Budget
borrowing" below) and needs about ten minutes of one core to reach it at
depth 70, so ``make formal`` and CI leave it out and ``make release`` runs
it (``FORMAL_SET=release``; ``FORMAL_SET=all`` runs every job).

Structure
---------

Every job folder holds three files and the ``.sby`` script:

* ``alb_<unit>_formal.sv`` is the harness. It instantiates the unit with
  every input free, holds reset in the first cycle and states the input
  assumptions listed below. Reset may be asserted again at any later cycle.
* ``alb_<unit>_check.sv`` is the checker. It receives the unit's ports and
  the internal registers it needs, keeps a small reference or history of its
  own, and computes one flag per property.
* ``alb_<unit>_bind.sv`` binds the checker into every instance of the unit.
  The event log harness instantiates its checker instead, because its
  tracked event is picked by free inputs of the harness.

With ``FORMAL`` defined, the checker states each flag as an immediate
assertion in a clocked ``always`` block, which is the form the proof flow
accepts. Without it, the same flag is a concurrent assertion with an
``$error`` message, so a simulation run checks the same properties. The
units' own concurrent assertions sit behind ``SYNTHESIS``, which the proof
jobs define.

Names follow one pattern. ``f_`` is a property, ``h_`` is a helper
invariant that ties the checker's state to the unit's own so that
induction closes, and ``c_`` is a cover point. Helpers are proved like
properties. Each job also has a cover task that reaches its cover points,
so that no property passes only because its precondition never occurs.

Results
-------

These are the figures of the run of ``make formal`` inside one run of
``.ci/run`` on a fresh clone, on an 8-core machine that also ran the
coverage builds, the mutants and a layout run. Three jobs ran side by side,
the longest first, and the 18 jobs of that run took 574 s in all. The job
list now has 23 jobs (see below, and the trim, visit and patch table
sections for the jobs added since).
"k-induction, depth k" means the base case is checked to depth k from reset
and the induction step closes at k or below, so the property holds at any
depth.

.. list-table::
   :header-rows: 1
   :widths: 18 18 24 10 30

   * - Group
     - Engine
     - Mode, depth
     - Time
     - Result
   * - arb_prove
     - smtbmc yices
     - k-induction, 4
     - 2 s
     - pass
   * - arb_cover
     - smtbmc yices
     - cover, 6
     - 3 s
     - all 3 reached
   * - evlog_prove
     - smtbmc yices
     - k-induction, 3
     - 36 s
     - pass
   * - evlog_cover
     - smtbmc yices
     - cover, 10
     - 6 s
     - all 4 reached
   * - evlog_drop_rule
     - smtbmc yices
     - k-induction, 3
     - 28 s
     - pass
   * - dvfs_prove
     - smtbmc bitwuzla
     - k-induction, 3
     - 90 s
     - pass
   * - dvfs_cover
     - smtbmc bitwuzla
     - cover, 16
     - 34 s, alone
     - all 6 reached
   * - sched_prove
     - smtbmc yices
     - k-induction, 20
     - 4 s
     - pass
   * - sched_cover
     - smtbmc yices
     - cover, 24
     - 2 s
     - all 2 reached
   * - droop_prove
     - smtbmc yices
     - k-induction, 4
     - 7 s
     - pass
   * - droop_cover
     - smtbmc yices
     - cover, 8
     - 2 s
     - all 2 reached
   * - borrow_prove_direct
     - smtbmc yices
     - k-induction, 3
     - 81 s
     - pass
   * - borrow_prove_long
     - smtbmc yices
     - k-induction, 3
     - 353 s
     - pass
   * - borrow_restart_apart
     - smtbmc yices
     - bmc, 72
     - 503 s
     - counterexample at step 70, expected
   * - borrow_cover
     - smtbmc yices
     - cover, 74
     - 89 s
     - all 5 reached
   * - hint_prove
     - abc pdr
     - pdr, unbounded
     - 14 s
     - pass
   * - hint_prove_lead4 (not in ``make formal``)
     - abc pdr
     - pdr, unbounded
     - 534 s
     - pass in the first run, undecided after 1,200 s in the second
   * - hint_cover
     - smtbmc yices
     - cover, 16
     - 10 s
     - all 5 reached

The boot of the sequencer now waits for a second lock before its first VID
request, two cycles more, so ``dvfs_cover`` runs at depth 16 instead of 14.
Both DVFS jobs were run again alone on that RTL, each with
``FORMAL_FILTER`` naming it and ``FORMAL_JOBS=1`` (``make formal``):
``dvfs_prove`` passed by k-induction at depth 3 in 18 s, and ``dvfs_cover``
reached all six covers, the last at step 15, in 34 s. They have not been
run inside ``.ci/run`` since.

Run alone on a quieter machine, ``hint_prove_lead4`` took 58 s and
``borrow_prove_long`` 133 s. Each job then had a limit of 1,200 s. In a second
run of ``.ci/run`` on the same RTL, ``hint_prove_lead4`` was still
undecided at that limit, so it left the job list of ``make formal`` and
runs by hand (``sby -f formal/hint/hint.sby prove_lead4``). ``make formal``
keeps ``hint_prove`` at the smaller size, which closed in 11 to 14 s in
every run.

The hint unit, the counters of the trim unit and the visit counters run at
reduced sizes (see their sections). Every other proof runs at the shipped
sizes (16 P-states, 11 event sources with two-entry queues, a 128-record
FIFO, a 1,000-cycle grid and 400-cycle windows). The long counters of the scheduler
are covered by helper invariants rather than by depth.

Limit arbiter
-------------

The checker keeps the ceilings, command, reason, decision and slot-15 load
of the previous cycle. From them it forms the command that the
specification requires, which is the minimum of the base value and every
ceiling, with the lower limit index winning a tie.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_cmd_ceiling``
     - The command never exceeds any ceiling registered in the cycle before.
   * - ``f_rise_on_load``
     - The command rises only in the cycle after a slot-15 load.
   * - ``f_cmd_next``
     - ``o_cmd_next`` equals the command of the next cycle.
   * - ``f_cmd_min``
     - The command equals the reference minimum.
   * - ``f_reason_limit`` and ``f_reason``
     - Whenever a ceiling binds, the reason is the code of the binding limit, and otherwise it is the decision's reason on a load and unchanged between loads.
   * - ``f_emerg``
     - The emergency flag is set exactly when a limit binds and lowers the command.

No input is constrained. The slot vector, the ceilings' sources and the
configuration are free in every cycle, which covers a limit landing in any
slot, and more than the scheduler can produce.

Event log
---------

For every source the checker counts accepted events and the FIFO writes
taken from that source's queue, modulo 8. One accepted event, chosen by
free inputs, is then followed. Its sequence number within its source names
the queue write that must carry it, and after that write the number of
records ahead of it names the pop that must return it. Because the choice
is free, the result holds for every event.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_queue_conserve``
     - Accepted minus written equals the queue fill for every source, so no queue loses or repeats an event.
   * - ``f_drop_only_full`` and ``f_drops_counted``
     - An event is dropped only when its queue holds two entries, and every drop is counted in ``o_drops`` (saturating).
   * - ``f_track_content``
     - The write due for the tracked event carries its timestamp, code and data, which proves order within a source and a single write.
   * - ``f_pop_content``
     - The pop due for the tracked record returns it unchanged.
   * - ``f_count_range``, ``f_no_write_full``, ``f_no_pop_empty``, ``f_pop_head_valid``
     - The FIFO count stays within 0 to 128, nothing is written when full without a pop in the same cycle, nothing is popped when empty, and a pop always finds a valid head.
   * - ``f_write_rule``
     - A record is written exactly in the cycles in which one is due (EPOCH, OVERFLOW or a queue entry), the FIFO has room and the cycle does not follow a pop that found two or more records.
   * - ``f_write_pick``
     - The record written is EPOCH when one is due, else OVERFLOW with the drops of earlier cycles when no queue is full, else the oldest entry of the first non-empty queue.
   * - ``f_sts_ovf``
     - The EVT_OVF set strobe is high exactly in the cycles with a drop.

The helpers place the tracked event in its queue slot, in its RAM word
(read through the macro model) or in the head register, tie the count to
the pointers, and tie the checker's own EPOCH, OVERFLOW and fetch state to
the unit's. Global time, events and the pick are free. One assumption
models the register file. Pop requests are never in consecutive cycles,
because an APB access takes a setup and an access cycle.

Drop rule. An event meets a full queue only when the queue holds two
entries at the start of the cycle and neither is written to the FIFO in
that cycle, as the specification states. The ``drop_rule`` task proves that
the unit drops exactly those events, by k-induction at depth 3, which
closes with the writer reference of the main proof.

DVFS sequencer
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_ratio_bound``
     - The requested FLL ratio never exceeds the trimmed maxratio of the settled VID, over the sequencer's table copy and the trims in force (the ratio of the highest P-state whose VID less its trim in force is at most the settled VID, or P0's ratio when there is none).
   * - ``f_settled_rise``
     - The settled VID rises only in the cycle after a settle wait ends on an acknowledge with the current tag (not during boot) or on its timeout, and then becomes the requested VID.
   * - ``f_reg_pulse``, ``f_reg_tag``, ``f_fll_tag``
     - A regulator request is one cycle long, and each request on either port comes with the next tag while the tag never moves without one.
   * - ``f_no_step_in_wait``
     - While a lock or settle wait is pending (a lock wait whose target ratio is not below the requested one, or a settle wait whose target VID is the requested one), the next cycle has no VID request, no gate or retention change and no ratio rise. The brake, a lowering redirect and a lock-timeout retry may still request a ratio that is not higher.
   * - ``f_limit_register``
     - The registered ratio limit that the raise decision reads equals the trimmed maxratio of the settled VID in every cycle.
   * - ``f_settle_in_run``
     - A settle wait is pending only while a transition is in flight, so an adoption never meets one.
   * - ``f_step_event_single``
     - REDIRECT (trim redirects included), TABLE_ADOPT and DVFS_DONE are never due in one cycle, so the step lane loses none of them.
   * - ``f_reg_clear_of_settle_end``
     - No VID request falls in the cycle in which the previous settle wait ends by its timeout. The checker marks a wait that goes on through a cycle with one cycle of its timeout left. An acknowledge in the cycle of a new request carries the superseded tag, so only the timeout can end a wait there.
   * - ``f_one_transition``, ``f_done_event``
     - While a transition is in flight, its target and latched trim change only with a REDIRECT, and it ends only by going idle with DVFS_DONE and the settled P-state equal to its target. DVFS_DONE comes with nothing else. So a trim move, like any other start, begins only when no transition is in flight.
   * - ``f_no_down_in_droop``
     - A transition that starts from idle toward the settled P-state with a latched trim above that state's trim in force (a downward trim move) starts only in a cycle with droop level 0. The brake's resync start is excluded, because it is not a trim move.
   * - ``f_brake_ratio``
     - When the synchronized brake is high in cycle c, the requested ratio in c+1 is at most the brake ratio of c, whatever the step. This is the sequencer's side of the rule that the FLL ratio is at most the brake ratio from 3 cycles after the pin for as long as it is high.
   * - ``f_boot_no_vid``
     - Until the boot's second lock no VID is requested and the requested VID keeps its reset value 0.

The proof assumes that the committed table has VID and ratio
non-decreasing from P0 to P15, which the register file enforces at commit, and the table and the
sequencer configuration change only in a cycle with ``i_table_commit``
high or right after reset. Commands, next commands, droop level, brake,
acknowledges, locks and tags are free. The requested trims are free in
every cycle within the bounds that the trim unit keeps: 0 for P0 and P1,
and for every other state at most 15 and at most its VID in the table copy.
The helpers keep the table copy ordered, the target's VID equal to its
entry in the copy less the latched trim and its ratio equal to its entry,
the latched trim 0 for P0 and P1, every trim in force at most its VID and 0
for P0 and P1, the settled VID at or below the requested one, and, while
idle, the settled VID equal to the settled state's trimmed VID with the
requested ratio at or below that state's ratio.

The proof runs at the shipped size, with sixteen P-states and 4-bit trims,
because the trimmed searches did not slow it much.

The table order has no simulation twin. The DVFS unit testbench commits
tables that the register file would refuse, and the proof does not cover
them.

Scheduler
---------

The checker counts the cycles since the latest boundary (``o_slot[0]``),
grid step and window start.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_slot_onehot``
     - At most one of slots 1 to 15 is high.
   * - ``f_slot_chain``
     - Slot k (1 to 15) is high exactly k cycles after the latest boundary. A restarting sync is a new boundary, so the chain of the abandoned one stops there.
   * - ``f_chain_reaches_16``, ``f_slot16_from_bnd``
     - Slot 16 follows every boundary after 16 cycles unless a restart arrives first, and fires only then or in the cycle of a restart at B+16.
   * - ``f_bnd_spacing``
     - Boundaries are at least 1,000 cycles apart unless ``i_gsync`` restarts the grid.
   * - ``f_win_spacing``
     - Window starts are exactly 400 cycles apart, whatever syncs arrive.

``i_gsync`` and ``i_free_start`` are free, and PERIOD is assumed to be 1
to 64 in every sync cycle. The helpers tie the grid and window counters to
the checker's cycle counts, which is what lets induction prove 400- and
1,000-cycle spacings at depth 20. ``abc pdr`` did not converge on this job
within five minutes and is not used.

Droop responder
---------------

The checker holds a reference of the droop level written from the
specification's rule. The level rises at once to the raw level of the code
sampled one cycle back and is released by one level after the hold count,
with thresholds, guard select, hysteresis and hold taken in the compare
cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_level_ref``
     - The droop level equals the reference in every cycle.
   * - ``f_stretch_two`` and ``f_stretch_no_early``
     - A crossing raises the stretch exactly 2 cycles later, and the stretch never rises without one.
   * - ``f_throttle_three`` and ``f_throttle_no_early``
     - A level-2 crossing raises the throttle exactly 3 cycles later, and the throttle never rises without one.
   * - ``f_stretch_level`` and ``f_throttle_level``
     - Stretch is level 1 or above, and throttle is level 2 or above of the cycle before.
   * - ``f_release_one``
     - The level falls by one step at a time.

Codes, thresholds, guard set, hysteresis, hold count and the guard select
are free in every cycle.

Budget borrowing pair
---------------------

The borrowing unit is proved as two instances joined back to back, because
its properties concern what one instance sends and what the other counts.
``alb_borrow_pair`` joins the east side of instance A to the west side of
instance B with ``LINK_STAGES`` register stages in each direction, ahead of
the receiver's own input register. The stages are not reset. The pair also
stands in for the budget port. A loads the pending value at every boundary
and resets to 0xFFFFF, and the transfer flag is set at a boundary whose
pending value came from a transfer. The checker ``alb_borrow_pair_chk`` is
bound into the pair and reads both instances' exchange registers for its
helpers.

Each instance has its own schedule inputs (``i_xchg``, ``i_bnd``,
``i_bnd_cap`` and ``i_restart``), and the two share ``i_gsync``, which is
one pin on the chip. Their resets are independent, and every other input of
each instance is free in every cycle: configuration, pending A, transfer
flag, P10, P100, command reason, and the outer link inputs (A's west side
and B's east side). Both are held in reset in the first cycle. Each
schedule keeps to the rules of its own scheduler:

* a restart comes with a sync, a sync with a cap tick and a cap tick with a
  boundary, for each instance whether or not it is aligned,
* ``i_xchg`` never falls on a boundary or inside an exchange,
* the cap tick follows ``i_xchg`` after exactly 66 cycles, and the only
  boundary in between is a restart, which abandons the exchange,
* a reset ends the instance's exchange count, because it resets the
  scheduler too,
* restarts, syncs at a cap tick, cap ticks without an exchange and other
  boundaries are otherwise free.

The two schedules are tied only by what the specification guarantees. From
a sync that both instances see out of reset until either is reset, both
schedulers count one grid, so their exchanges, cap ticks and restarts fall
in the same cycles. Period boundaries that are not cap ticks may still
differ, because PERIOD is set per instance. Outside such a stretch, after a
lone reset, each schedule is free, also with exchanges and cap ticks of its
own, until the next sync that both see.

That a restart reaches both instances in one cycle is taken from the
specification's borrowing section, not from the timebase. Under the
timebase rules alone it does not hold. A sync on a cap tick that is a
period boundary for B and not for A (PERIOD 4 on B, 3 on A) restarts A's
scheduler and not B's. The task ``restart_apart`` drops that assumption and
runs one such sync on a fixed schedule (the cover task's, with the second
sync at the cap tick that ends the exchange). It finds a counterexample at
step 70. A abandons the exchange and starts no lease while B completes it
and keeps its G_in, so the sum of E exceeds the sum of A by the GRANT for a
whole lease, outside the two bounded cases. The task is listed in
``scripts/formal.sh`` as an expected failure and stays so until the unit or
the specification changes.

On the chip exchanges are at least 4,000 cycles apart and boundaries 1,000.
Here every gap is free and may be as short as one cycle, so a lease may end
and the next exchange start in the following cycle. The chip's gaps are
among those allowed, and no depth is spent on them.

The checker follows each exchange from the ports. For each instance it
counts the cycles since its own ``i_xchg`` and the cap ticks since the
latest sync, and records every message that each side sends. For each
direction it also records the GRANTs that reach the link since the
borrower's ``i_xchg``, and keeps two things per lease: the GRANT behind the
lease in force and whether the lender was reset during that lease or its
exchange. Such a lease is called lost below. The borrower's lease is
followed from the borrower's cap ticks and the lender's from the lender's,
because after a lone reset the two fall in different cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_req_cycle`` and ``f_grant_cycle``
     - A REQ leaves only in cycle T-64 and a GRANT only in cycle T-48 of an exchange that has not been abandoned.
   * - ``f_one_msg``
     - Each side sends at most one REQ and one GRANT in an exchange.
   * - ``f_req_or_grant``
     - No instance sends both a REQ and a GRANT in one exchange.
   * - ``f_msg_tag``
     - Every message carries the exchange's tag.
   * - ``f_gin_sent_ab`` and ``f_gin_sent_ba``
     - The borrower's G_in from the link never exceeds the GRANT that the lender sent for that lease, whether the lease is lost or not.
   * - ``f_gout_sent_ab`` and ``f_gout_sent_ba``
     - Unless the lease is lost, the lender's G_out to the link equals the GRANT it sent.
   * - ``f_no_double_ab`` and ``f_no_double_ba``
     - Unless the lease is lost, the borrower's G_in never exceeds the lender's G_out for the same lease.
   * - ``f_conserve``
     - E_A + E_B + G_out to the outer sides is at most A_A + A_B + G_in from the outer sides + the allowed excess.

The allowed excess is G_out - A for each instance whose allocation is below
its G_out, and the GRANT behind each lost lease, which are the two bounded
cases of the specification. The outer sides count as budget received and
budget given away, because the neighbours beyond them are not modelled. A
is the allocation in force, so the bound is checked in every cycle and for
every instance, whether or not its A came from a transfer. E clamped at
0xFFFFF only lowers the left side and needs no term.

The conservation sum as written was not closed by the solver: induction
was still at its step 4 after five minutes. The checker therefore forms one
term per instance (E + G_out - A - G_in - its excess) and one per direction
(G_in - G_out - the lost GRANT), proves each at most 0 (``f_unit_term`` and
``f_dir_term``), and states ``f_conserve`` as their sum at most 0. That sum
is the inequality above with its terms regrouped. The simulation form also
checks the sum as written.

The helpers tie the unit's exchange countdown, tag, REQ and borrower flags
and pending G_out to the checker's records, keep the pending G_in at or
below the GRANT sent, and state E = clamp(A + G_in - G_out) of the lease in
force and an empty lease for an instance that has not seen a sync since
reset. A GRANT found p stages down a link toward a synced borrower either
left the lender p cycles earlier in the borrower's exchange or predates that
exchange and leaves the link before any grant window opens. A GRANT
recorded for a borrower's exchange came from a lender that is still synced
unless it was reset since. ``h_common`` states that two synced instances
share a sync that both saw, and that while they do, their exchange counts,
tags, message records and the GRANT behind a borrower's lease agree.

Both proofs close at depth 3. ``prove_direct`` has no extra stages and
``prove_long`` has four, the most the specification allows. The cover task
reaches a lease in each direction, a lender reset during a lease while the
borrower keeps its G_in in each direction, and a cycle in which the sum of
E exceeds the sum of A. It runs on one fixed schedule (a sync in cycle 1,
``i_xchg`` in cycle 2 and the cap tick in cycle 68) with quiet outer links
and no reset before the cap tick, and reaches every point by step 71. With
the schedule free, the search had reached step 52 after 70 s, each step
slower than the last, and was stopped.

The pair's simulation twin is ``tb_borrow_pair``. It runs one pair with a
direct link and one with four stages for 1,000,000 cycles, with
configuration and inputs redrawn at random, resets of 1 to 4 cycles every
500 to 8,500 cycles per instance and random messages on the outer links. A
random chip schedule follows the assumptions above. An instance takes it
from a sync that it sees out of reset until its next reset, and runs a
random schedule of its own in between, so most resets are lone resets
followed by a realigning sync. It fails unless each pair reaches a lease in
each direction, a lost lease, an excess, a G_out above A, an exchange on
an instance's own schedule and a sync that realigns one instance beside
another that follows the chip's schedule.

Issue hint unit
---------------

The checker ``alb_hint_check`` is a judge of its own, written from the
section "Issue hints" of the interface specification with no view of the
unit's registers. It takes the unit's inputs and keeps the hint of the
previous cycle, judges it in the next cycle with the configuration, gate,
settled P-state and command of that cycle, and charges it one cycle later
against its own allowance. Its schedule is a vector that shifts every
cycle, bit k standing for the cycle k ahead, so the judge's stretch in a
cycle is bit 0. Its allowance windows start at the first cycle out of
reset, and AL takes the DUTY_MAX of each window's first cycle. A separate
count, made from ``o_pre_stretch`` alone, adds the stretched cycles of each
allowance window.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_only_window``
     - ``o_pre_stretch`` is high only in a cycle that lies in the window of a hint the judge took.
   * - ``f_whole_window``
     - ``o_pre_stretch`` is high in every cycle of every window the judge took.
   * - ``f_allow_bound``
     - The stretched cycles of an allowance window are at most the DUTY_MAX of its first cycle plus the latest window cycle after a charge (60 at the shipped size, 8 at the proof size).
   * - ``f_allow_left`` and ``f_duty_max``
     - ``o_allow_left`` equals the judge's AL and ``o_duty_max`` the DUTY_MAX in force, which HINT_STATUS shows.

Because the judge decides from the inputs which hints are taken, the first
two properties together state that the unit's stretch is the
specification's in every cycle. The last two are what let the proof close
without reading the unit's schedule vector. Every input is free in every
cycle, including the configuration, so DUTY_MAX may change in any cycle
and not only at a commit. Reset is held in the first cycle and may come
again at any later cycle.

The proof runs at two reduced sizes, the second by hand only (see
"Results"). ``prove`` has ALLOW_CYCLES 12,
LEAD_W 3 (leads 0 to 7), HOLD_W 2 (HOLD 1 to 4) and VEC_W 16.
``prove_lead4`` has ALLOW_CYCLES 20, LEAD_W 4 (leads 0 to 15), HOLD_W 2
and VEC_W 32, so that leads above PRE + 3 for every PRE are in it too. PRE
keeps its 4 bits and DUTY_MAX its 9, so PRE above the largest lead and
DUTY_MAX above the window length are in both. ``abc pdr`` proves all five
properties at each size with no bound. The reduced sizes leave out leads
of 16 to 31, HOLD of 5 to 32, the 400-cycle window and the 48-bit
counters, whose values the properties do not read. At ALLOW_CYCLES 24,
LEAD_W 4, HOLD_W 3 and VEC_W 32, in a run on the unit before its last
width fix, ``abc pdr`` had not converged after 15 minutes and ``abc bmc3`` needed 72 s for its first 7 steps, so that size is
not in the job. The cover task runs at the size of ``prove``.

The cover task reaches a taken, a clipped and an absorbed hint by step 5, a
stretch that runs across an allowance window start at step 14, and an
allowance window with more stretched cycles than its DUTY_MAX plus one at
step 15.

The simulation twin ``tb_hint`` drives one unit at the shipped size and one
at the proof size, each with its own judge, for 1,000,000 cycles. Its
stimulus alternates quiet spells, level hints that count down to an issue
and hold their lead in random cycles, and floods of random hints, with
resets of 1 to 4 cycles every 500 to 5,000 cycles, configuration changes,
DUTY_MAX changed in any cycle and random gate, settled P-state, command
and droop level. It fails unless each unit reaches a taken, a clipped and
an absorbed hint, a stretch across a window start and a window above its
DUTY_MAX.

Vmin trim unit
--------------

The checker ``alb_trim_check`` is written from the ports of alb_trim and
the section "Vmin trim" of the interface specification. It keeps its own
hold-off count from the droop levels and window starts it sees, and the
requested trims of the previous cycle. The job ``trim`` proves it by
``abc pdr``, so the properties hold at any depth, with the counters at 8
bits (``CNT_W``); every other width is the shipped one. The cover task
reaches a rise by step 6 and a trim of 2 by step 8 (depth 16).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_bound``
     - Every requested trim is at most min(TRIM_MAX, VID_k - TRIM_VID_MIN)
       of the state (0 below TRIM_VID_MIN), and P0 and P1 are never
       trimmed.
   * - ``f_disabled``
     - With TRIM_EN clear no trim is above 0 in the next cycle.
   * - ``f_holdoff``
     - The hold-off count of the unit equals the checker's own.
   * - ``f_rise_step``
     - A trim rises by one step at most.
   * - ``f_rise_tick``
     - A trim rises only in the cycle after B+16 of a cap tick.
   * - ``f_rise_holdoff``
     - No trim rises while the hold-off count is above 0.
   * - ``f_rise_droop``
     - No trim rises at a droop level of 1 or above.
   * - ``f_event``
     - A TRIM_BACKOFF record leaves only for a droop rise found with the
       hold-off count at 0.

The rule that no downward trim move starts at a droop level of 1 or above
belongs to the sequencer and is ``f_no_down_in_droop`` of its proof. A
commit that changes TRIM_MAX or TRIM_VID_MIN, the clean counts, falls and
the temperature band are left to the unit testbench (``dv/units/trim``,
against its own reference) and to tb_top, which compares every trim with
the model. The same properties run as concurrent assertions in the
simulation lines ``formal_chk_trim_s1`` and ``_s2``.

Visit counters
--------------

The job ``visit`` proves alb_visit at 16 entries (``ENTRIES``), so each
of the four macros holds 8 words and a sweep takes 8 cycles. The checker
``alb_visit_check`` is written from the section "Visit counters" of the
interface specification and sees the unit's macro pins, its four
requesters per macro, the live bank and the counted and missed fields of
both epochs. It follows every completed decision from its boundary B,
with the bank that is live in B+1 and the index that the policy reads in
B+4, through the read in B+16 to the write-back in B+19. It decodes the
word read in B+17 with a SECDED code of its own and keeps its own count of
the reset sweep.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_inc_read``
     - In B+16 of a counted decision the increment reads the entry's
       address in the entry's macro of the bank latched at B.
   * - ``f_inc_write``
     - In B+19 the increment writes that address with the code of
       min(d + 1, 2^32 - 1), where d is the corrected count of the word
       read in B+17, or with the code of 1 when that word has a
       double-bit error.
   * - ``f_write_origin``, ``f_write_zero``
     - Every other macro write comes from the sweep requester and writes
       the zero word.
   * - ``f_sweep_not_live``
     - Outside the reset sweep no write other than a due write-back lands
       on the live bank or on the bank of a counted decision between B+16
       and B+19.
   * - ``f_reset_sweep``
     - In R+1+a (a = 0 to 7) every macro is written at address a with the
       zero word.
   * - ``f_epoch``
     - B+17 shows, in the bank latched at B, one more counted visit and
       the same missed count when the decision is counted, and one more
       missed visit and the same counted count otherwise (saturating at
       2^32 - 1). A decision whose B+15 falls in the reset sweep is
       missed.
   * - ``f_one_requester``
     - No macro has two of its requesters (sweep, increment read,
       write-back, readout fetch) in one cycle.
   * - ``f_swap_asked``
     - The live bank changes only in the cycle after a period boundary B
       with a SWAP pending (written in an access completing before B) and
       no sweep writing in B.

Together these give the statement of the plan as restated after review:
after the reset sweep every completed decision with VISIT_EN set changes
exactly one entry of the bank latched at its boundary, to min(count + 1,
2^32 - 1) or to 1 on a double-bit error, and no other entry of either
bank; a decision during the reset sweep changes no entry and is counted
as missed; the sweep never drives the live bank; and no cycle drives one
macro from two requesters. Entries of the held bank are changed only by
a sweep writing zero, and no swap is taken while a sweep runs.

Environment:

* The register side (``i_req``) is free in every cycle, including
  combinations that the register file never sends, such as SWAP, CLEAR,
  a VISIT_ADDR write and a VISIT_DATA read in one cycle. VISIT_EN, the
  index, the table state, the CRC and the global time are free as well.
* The slot strobes come from a chain in the harness. Slot k (1 to 15) is
  high k cycles after the latest boundary and slot 16 also in the cycle of
  a restart at B+16, as ``f_slot_chain`` of the scheduler's proof states.
  Boundaries come in any cycle. One inside the chain of another is a
  restarting sync and therefore a period boundary, and a cap tick alone
  comes 17 cycles or more after the latest boundary.
* The chain runs on through resets of the unit, which the scheduler does
  not do. At 16 entries the reset sweep lasts 8 cycles, shorter than a
  schedule, and only this way can a decision complete inside it. A
  decision that runs across a reset counts in bank 0, which the reset
  makes live, as the unit counts it.
* ``formal/visit/alb_ram_sp.sv`` stands in for the RAM wrapper. A read
  returns a free word and holds it until the next read. This stands for a
  stored word that may have been upset at any time since it was written,
  so clean, corrected and uncorrectable words and counts at or near
  saturation are all in the proof, and no memory is. The properties
  therefore speak of the word read in B+17. That this word is the entry's
  stored word follows from the wrapper being a plain one-port RAM and from
  ``f_write_origin`` and ``f_sweep_not_live``, which keep every other
  writer off the entry from B+16 to B+19.

The proof is by k-induction with ``smtbmc yices`` at depth 24: the base
case runs 24 steps from reset, which reaches the first write-back (step
21), and the induction step closes at 24 or below, so the properties hold
at any depth at this size. Four helpers are proved with them.
``h_view`` keeps the readout bank on the held bank except in B+1 to B+3 of
a taken swap, and ``h_asked`` ties the unit's pending SWAP to the
checker's own. ``h_add`` and ``h_write`` hold the count of a due write-back
in B+18 and B+19 to the expected one, so that the two encoders are
compared in a single step. Without those two the induction step had not
finished after 3 minutes. ``abc pdr`` had not converged after 13 minutes
on an earlier form of the harness and is not used. The cover task
(depth 40) reaches a readout fetch by step 10, a clear sweep by step 11,
a swap taken with an increment in flight and a decision missed in the
reset sweep by step 19, and a write-back, a corrected word, an
uncorrectable word and a saturated count by step 21.

.. list-table::
   :header-rows: 1
   :widths: 18 18 24 10 30

   * - Group
     - Engine
     - Mode, depth
     - Time
     - Result
   * - visit_prove
     - smtbmc yices
     - k-induction, 24
     - 81 s
     - pass
   * - visit_cover
     - smtbmc yices
     - cover, 40
     - 13 s
     - all 8 reached

These times are from ``make formal FORMAL_FILTER='^visit'`` on an 8-core
machine whose load average was about 30 from other runs, with the two
jobs side by side. An earlier run of the same jobs, before ``f_swap_asked``
and ``h_asked`` were added, took 183 s for the proof on the same machine.

The live bank in ``f_sweep_not_live`` is the unit's own register, and the
checker keeps only the SWAP request and the sweeps' writes of the swap
rule. That a swap is refused unless HELD_CLEAR reads 1, the deferred
CLEAR, the readout data, its wait states and PSLVERR, the epoch fields
other than the counts, and the VISIT_ECC event are left to the unit
testbench (``dv/units/visit``), to tb_top against the model and to the
harness. The shipped size of 4,096 entries is not proved. It runs in
simulation (below).

Patch table
-----------

The job ``patch`` proves ``alb_policy_patch`` at its shipped size with the
engine left out. The engine's ``o_done``, ``o_tag_ok``, ``o_key_ok``,
read strobe and read address are free inputs of the harness, so a result
may come in any cycle of the tag phase and with any value. The checker
``alb_patch_check`` is written from "Authenticated patch tables" of the
interface specification. From the unit's ports and bank pins it keeps its
own LOCK, bank in use, authenticated flag, AUTH_FLOOR, the bank of the
latest accepted ARM, whether that bank has been written since, and whether
an engine start of this check was followed by a pass with no CANCEL or
REVERT in between.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``f_switch_pass``
     - A switch in a cycle with authentication required follows a tag and
       key pass of an engine run that the unit started for the check of
       the bank that switches in, after its latest ARM, with no CANCEL or
       REVERT since.
   * - ``f_switch_clean``
     - That bank has not been written since its ARM.
   * - ``f_switch_floor``
     - PATCH_VERSION in the switch cycle is at or above AUTH_FLOOR,
       ``i_auth_floor`` and the value of a floor write of the same cycle.
   * - ``f_lookup_flag``
     - With authentication required, no read of the bank in use happens
       unless a bank is in use and its authenticated flag is set (A-1 of
       the design review).
   * - ``f_active_flag``
     - With authentication required, the lookup is told to use the patch
       bank only under the same condition.
   * - ``f_floor``
     - AUTH_FLOOR equals the checker's own floor, which only rises, by
       writes and by switches of a passed check.

Nine helpers (``h_``) tie the checker's bank, flag, LOCK, pass and
written bits to the unit's state, phase and ``tag_check_r``, and with them
k-induction closes at depth 4.

Environment:

* Every input is free in every cycle, including the strap, the LOCK and
  floor-write pulses, ``i_auth_floor`` and PATCH_CTRL pulses that the
  register file never sends together.
* PATCH_VERSION changes only in a cycle after one in which the unit's
  ``o_tag_locked`` was low, because the register file refuses the write
  otherwise. This is the only assumption.
* The banks are ``formal/visit/alb_ram_sp.sv``, whose read data is free,
  so the CRC may match or not in any check.

.. list-table::
   :header-rows: 1
   :widths: 18 18 24 10 30

   * - Group
     - Engine
     - Mode, depth
     - Time
     - Result
   * - patch_prove
     - smtbmc yices
     - k-induction, 4
     - 1 s
     - pass
   * - patch_cover
     - smtbmc yices
     - cover, 272
     - 55 s
     - all 3 reached

Both times are from ``FORMAL_JOBS=2 FORMAL_FILTER='^patch' bash
scripts/formal.sh`` (the body of ``make formal``) on the shared 8-core
machine under a load average of about 5. An earlier run of the proof
alone took 9 s under a load average of about 25. ``abc pdr`` had proved
two of the properties and was still working on the others after two
minutes, before the helpers were written, and is not used.

The cover task runs at the shipped size, with 256-word banks and the
264-cycle CRC check, so a tag-checked switch lies about 270 steps deep.
With every input free a cover run had reached only step 64 after 80 s.
The task therefore defines ``PATCH_COVER``, which puts the harness on a
fixed schedule:

* reset in the first cycle only and one ARM in the next, with the strap
  high;
* no CANCEL, REVERT, LOCK pulse, AUTH_FLOOR write, load, lookup or engine
  read;
* the read data, the expected CRC, PATCH_VERSION, the fuse floor, the
  period boundaries and the engine's done, tag and key results stay free,
  so the engine's result may come in the first cycle of the tag phase.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - Cover point
     - Case
     - Step
   * - ``c_tag_refused``
     - The engine refuses the tag of a check whose CRC matched.
     - 267
   * - ``c_switch_tag``
     - A switch with authentication required, after a tag and key pass of
       its check.
     - 269
   * - ``c_version_refused``
     - A check with a tag pass is refused at its boundary, and the unit
       shows a FAIL result with reason VERSION.
     - 270

The depth of 272 leaves two steps past the last of them. Every cover point
must be reached, or the task fails. This is a cover and not a proof. It
shows that the switch and both refusals can be reached on this schedule,
so the switch properties of ``patch_prove`` do not hold only because no
tag-checked switch occurs. It says nothing about the cases the schedule
leaves out, which the proof covers. A cover run at depth 269 ended with
``c_switch_tag`` and ``c_version_refused`` unreached and failed. On a copy
of the unit whose tag-checked switch never takes place, the cover task
failed with ``c_switch_tag`` unreached (the proof passes on that copy,
because a switch that never happens breaks none of its properties).

Before the cover task, four one-line faults were put into a copy of the
unit and each made the proof fail: a switch that ignores the tag check
(``f_switch_pass``), a lookup gate without the flag
(``f_lookup_flag``, ``f_active_flag``), a floor compare without
``i_auth_floor`` (``f_switch_floor``) and a loader that ignores the lock
(``h_clean``). The same properties run as concurrent assertions bound into
tb_top through ``formal/sim_top.f``. ``formal_chk_e2e`` passed under
Verilator with the checker bound and no checker message. Its strap is low
and LOCK stays clear, so there only ``f_floor`` and the helpers are
exercised. ``formal_chk_auth_pass``, ``formal_chk_auth_lock_unauth`` and
``formal_chk_auth_random`` run the checker through authenticated
switches, refusals, drops, LOCK with an unauthenticated table in use and
the revert of the flag rule. All three passed under both simulators with
no message from the checker.

Left out: the key copy cycle, the reason precedence, the failure count,
the event stamps and the cycle numbers A+265 and A+4960, which the unit's
own assertions and tb_top against the model cover. That the engine's
result is the HMAC of the bank is the engine testbench's job.

Checking the checkers
---------------------

Each job was run against copies of the RTL with one-line faults, 15 in all
(for example a tie that binds at equal ceilings, an emergency flag without
a lowering, a release to level 0, an unmasked restart, a 399-cycle window,
a settled VID that jumps on request, a settle wait that does not hold the
steps, a redirect's VID request held only in the cycle an abandoned settle
wait ends, a lost lowering step, a registered ratio limit that misses a table
adoption, a queue shift that loses order, a write into a full FIFO and a
wrong head load). Every fault ended the proof without a
pass.

The borrowing pair was run the same way against eight faults: a G_out
recorded at half the GRANT, a borrower that also grants, a restart that
does not abandon the exchange, a cap tick that forms E from the old lease,
a tag one lower, an E that wraps below 0 instead of clamping, a G_in not
clamped to R, and an exchange started without a sync since reset. With the
schedule of each instance its own, seven of them failed ``prove_direct`` in
its induction step, because the base case reaches only 3 cycles. The G_in
that is not clamped to R passed it. Inside the pair a lender never grants
more than the R it received, so the clamp binds only on a GRANT from an
outer side, which the bound counts as budget received. That fault and the
exchange without a sync were run in ``tb_borrow_pair`` (seeds 1 and 2, in
Verilator) and both failed, the first by the unit's own assertion on a
GRANT from an outer side and the second by the pair checker's helpers. The
first seven faults were run in ``tb_borrow_pair`` with seed 1 before the
schedules were split, and every one failed there. In three of them the
unit's own assertions fired first. With those left out (``SYNTHESIS``
defined), the pair checker stopped the run as well.

The hint proof was run on the copies of the six mutant rows of the hint
unit that change its schedule or allowance (M43, M45 and M47 to M50 of
``doc/mutants.rst``). ``prove`` found a counterexample for every one, by
step 6, and still passed with M44 and M46, which change only the counters.

The visit proof was run on copies of alb_visit with one-line faults, 14
in all, the first 13 before ``f_swap_asked`` was added. Nine ended in a
counterexample from reset:

* a swap taken at a boundary with no SWAP pending (``f_swap_asked``);
* a clear sweep that latches the live bank (``f_sweep_not_live``);
* a decision counted while the reset sweep runs, and a VISIT_ADDR fetch
  issued during a sweep (``f_one_requester``);
* a missed decision not counted during the reset sweep (``f_epoch``);
* an increment that wraps past 2^32 - 1, and one that adds one to the raw
  count of an uncorrectable word (``h_add``);
* a write-back into the bank live in B+17 instead of the one latched at B
  (``f_inc_write``);
* a readout bank that moves one cycle late after a swap (``h_view``).

A bank latched before the swap decision of B failed the induction step on
``f_epoch`` and so ended undecided, which ``make formal`` reports as a
failure. Its counterexample from reset needs a swap after the reset sweep
and a decision after that, and a bounded run to 30 steps found it on
``f_inc_read`` at step 26. Four faults passed, and each was found to
change nothing that the unit does or shows. Dropping ``!sweep_r`` from the
swap condition changes nothing, because HELD_CLEAR is low in every cycle
of a sweep. Dropping it from the VISIT_DATA read, or rewriting the fetch
condition around the read, changes nothing, because no entry is valid
during a sweep. A read that asks for both macros of the bank adds a read
of the other macro of the live bank, which nothing reads back.

Simulation twins
----------------

The concurrent forms run in any testbench that compiles the checkers and
their binds. The file lists are:

* ``formal/sim_top.f`` adds the first five checkers and the visit judge to
  the top-level testbench.
* ``formal/sim_dvfs.f`` and ``formal/sim_droop.f`` add one checker to the
  unit testbench of its unit.
* ``formal/sim_borrow.f`` builds ``tb_borrow_pair`` with the pair checker,
  run as ``formal_chk_borrow_s1`` and ``formal_chk_borrow_s2``.
* ``formal/sim_hint.f`` builds ``tb_hint`` with the hint judge, run as
  ``formal_chk_hint_s1`` and ``formal_chk_hint_s2``.
* ``formal/visit/sim.f`` binds the visit judge into every alb_visit.
  ``formal/sim_top.f`` adds it to tb_top, run by ``formal_chk_e2e`` and the
  ``formal_chk_visit_*`` lines on four tb_top visit tests.
  ``formal/sim_visit_unit.f`` adds it to the visit unit testbench
  (``formal_chk_visit_unit_s1`` and ``_s2``).
* ``formal/sim_visit.f`` builds ``tb_visit_twin``, which drives one
  alb_visit at the proof size of 16 entries (flops) and one at the shipped
  4,096 (the macro model) for 300,000 cycles, run as
  ``formal_chk_visit_s1`` and ``formal_chk_visit_s2``. Boundaries come
  every 17 to 96 cycles with restarting syncs anywhere up to B+20, most
  indices fall on a few entries, and SWAP, CLEAR, VISIT_ADDR writes,
  VISIT_DATA reads held until they complete and random register requests
  arrive in random cycles, with resets of 1 to 4 cycles. About one cycle in
  300 a stored word gets one or two flipped bits or the code of a count
  within 2 of saturation, written into the macro model. The test fails
  unless each size reaches a write-back, a corrected and an uncorrectable
  word, a saturated count, a missed decision and a swap.

``formal_chk_visit_s1`` and ``_s2`` passed in both simulators. In each of
the four runs each size reached 1,250 to 4,043 write-backs, 13 to 31
corrected and 15 to 32 uncorrectable words, 33 to 122 saturated counts
and 62 to 328 swaps. ``formal_chk_visit_unit_s1`` and ``_s2``,
``formal_chk_e2e`` (VISIT_EN clear, so only missed decisions) and
``formal_chk_visit_random``, ``_resync_swap``, ``_ecc`` and
``_sweep_access`` passed in both simulators as well, with no judge
message.

In simulation the event log tracks an event whenever ``i_gtime[3:0]`` is 5,
from the source given by ``i_gtime[6:4]``. The RAM-word helper is off
there, because the checker has no view of the macro's contents.

With the checkers bound, all 21 DVFS and 4 droop unit tests passed in both
simulators, and so did the top-level tests e2e (seeds 1 and 3),
reset_midtraffic, evt_burst and resync. No checker message was raised in
any of these runs. ``formal_chk_borrow_s1`` and ``formal_chk_borrow_s2``
passed in both simulators, and so did ``formal_chk_hint_s1`` and
``formal_chk_hint_s2`` under ``make test TESTS='^formal_chk_hint'``. In
each of the four hint runs the shipped-size unit took about 33,000 hints,
clipped about 110,000 and had about 280 stretches across a window start.

Not covered
-----------

* Liveness without a bound. A tracked event is proved to leave its queue in
  order when it leaves, not that it leaves while the FIFO stays full, and
  the OVERFLOW record after drops is not followed.
* The APB side of the event log and the cycle in which STATUS.EVT_OVF
  reads 1 belong to the register file tests.
* Order between sources is not proved. Two sequencer records of one cycle
  (REDIRECT on DVFS, LOCK_TMO on DVFS_LOCK) leave in source order because
  the writer takes the lowest non-empty queue.
* The sequencer's step order (voltage before frequency and the gate and
  retention steps) rests on the unit's own assertions and its testbench.
  The proof covers the invariants that the order exists to protect.
* The cycles of trim moves, trim redirects and trims in force are not
  compared with a reference in the unit testbench, which ties the trims to
  0. Only the invariants above are proved for them.
* Period-boundary and cap-tick placement within the grid, and the
  PERIOD commit at a sync, are left to simulation. Only the spacing and the
  slot chain are proved.
* The four droop sensors are not reduced. The popcount of 128 bits is
  cheap for the solvers.
* The pair proof takes from the borrowing section that a restarting sync
  restarts both schedulers. The timebase does not guarantee it when the
  two PERIOD settings differ, and ``restart_apart`` shows that
  conservation then fails.
* The grant amounts (min(R, S) and the split between two sides), the
  request rule, drops, LINK_ERR and the LEASE events are not part of the
  pair proof and are left to the unit's own assertions and to
  simulation.
* A ring or chain of more than two instances, and the bound against the
  budgets the allocator handed out rather than the allocations in force,
  are left to the four-instance harness.
* The hint unit's counters, its HINT_CLIP event and status bits, and the
  droop entry counts are not in the proof. tb_top checks them against the
  model and the four-instance harness against its own counts.
* The hint proof takes the unit's inputs as they come. That the top level
  feeds it the active configuration, ``o_clk_gate``, the settled P-state
  and the command of the same cycle is left to tb_top, which compares
  ``o_pre_stretch`` with the model in every cycle.
