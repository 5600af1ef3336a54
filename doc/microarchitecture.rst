Albufeira-PCU microarchitecture
===============================

The block is split into fourteen units under ``alb_pcu``. We keep three kinds of
work apart so that none can delay another. The fast path (droop responder,
limit ceilings, command register, brake path of the sequencer) runs every
cycle at fixed latency. The decision path runs on fixed slots after each
decision boundary. Background work (estimator windows, registers, event
log, histograms, patch loading, telemetry) has no way to move a slot.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Unit
     - Module
     - Job
   * - Timebase and scheduler
     - alb_sched
     - sync alignment, grid, period and cap-tick counters, slot chain,
       estimator window grid, exchange strobe
   * - Droop responder
     - alb_droop
     - margin popcount, level logic, stretch and throttle outputs
   * - Activity power estimator
     - alb_est
     - window counters, snapshot bank, one pipelined 16x16 MAC, leakage
       PWL, EWMAs with a coefficient and a shift each, 100 us boxcars P100B and PPB (alb_est_box), predicted
       power table (alb_est_pred, alb_est_recip), two-stage multiplier
       (alb_est_mul)
   * - State quantizer
     - alb_quant
     - bins with hysteresis, policy index
   * - Policy engine
     - alb_policy
     - ROM, two patch banks in RAM, loader, CRC-32 check, tag check
       sequencing and authentication state (alb_policy_patch), HMAC-SHA-256
       engine (alb_auth), proposal
   * - Cap controller
     - alb_cap
     - correction of the prediction, pair and count from the predicted
       table, ten-tick ceiling pattern
   * - Limit arbiter
     - alb_arb
     - thermal monitor, limit ceilings, decision value, command register
   * - DVFS sequencer
     - alb_dvfs
     - ordered V, F, gate and retention steps, brake fast path
   * - Budget and telemetry port
     - alb_btport
     - budget mailbox, telemetry record
   * - Budget borrowing
     - alb_borrow
     - link exchange with both neighbours, lease, effective budget
   * - Issue hints
     - alb_hint
     - hint judging, schedule vector, stretch allowance, hint counters and
       HINT_CLIP event
   * - Vmin trim
     - alb_trim
     - headroom from the margin codes, clean-time counts, rises, falls,
       backoffs and clears of the requested trims, trim counters and
       TRIM_BACKOFF event
   * - Visit counters
     - alb_visit
     - per-state visit counts in two SECDED-coded RAM banks, increment,
       sweeps, swaps, epoch fields, readout and VISIT_ECC event
   * - Registers and event log
     - alb_regs
     - APB4 slave, shadow and active configuration (alb_regs_cfg and
       alb_regs_cfg_tables), status, event FIFO, residency histograms

Shared pieces are ``alb_pkg`` (types, widths, configuration structs, codes),
``alb_sync`` (two-flop synchronizer), ``alb_ram_sp`` (one-port RAM wrapper
that maps 256 x 128, 128 x 64 and 2048 x 39 arrays to the ASAP7 fakeram
macros) and the generated policy ROM table.

Slot chain
----------

``alb_sched`` drives ``o_slot[16:0]``. Bit k is high in cycle B+k of a
decision boundary B. Bit 0 is combinational from ``i_gsync`` in a sync
cycle and registered otherwise. ``o_slot_period`` and ``o_slot_cap`` give
the kind of the latest boundary, valid from cycle B until the next
boundary. On a restarting sync in cycle S', bits 1 to 15 are masked in S'
and cleared, so the units never see the rest of an abandoned schedule.
Bit 16 of an earlier boundary still fires.

Every unit acts only on slot bits, so its pipeline restarts cleanly on a
new boundary. The slots are:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Slot
     - Action
   * - 0
     - registers commit (period boundary with COMMIT_REQ); budget commit
       and effective budget load; each consumer latches its measurement
       inputs at the end of the cycle
   * - 1 to 3
     - quantizer; index valid from B+4
   * - 1 to 9
     - cap controller; ceiling for this decision valid from B+10
   * - 4 to 8
     - policy ROM and patch read at period boundaries; at other decision
       boundaries slots 7 and 8 apply a held raise again; proposal valid
       from B+9; PARITY event in B+9
   * - 10 to 14
     - arbiter: cap bound, QoS floor, decision value
   * - 15
     - command register load; quantizer, policy and cap write back their
       state
   * - 16
     - command visible; telemetry load, record visible from B+17

Configuration and budget that a unit uses during a schedule are read from
the active copies in B+1 or later, because they commit at the end of B.
Measurements are latched in B. State that must survive to the next
boundary (bins, proposal, the correction I, lo, n, j, ceiling) is written
back only at slot 15, so an abandoned decision leaves it untouched. Between a unit's
result slot and slot 15 the unit shows the new value on its output; outside
its schedule it shows the written-back value.

The cap controller takes the predicted table, its valid bit and the block
error EB in slot 0 (``pp_r``, 16 x 20 flops), so a table move in B or later is not
seen by the tick of B. The same copy and its valid bit leave the unit as
``o_tick_pp`` and ``o_tick_valid`` for the PPB input of the estimator, so
the table that placed a window's ceiling is the one that PPB compares with
its power. The correction needs two products, KI x e and KP x e,
each formed as two 16x8 partial products in one slot and their sum with the
ESHIFT shift in the next. The chain fits slots 1 to 9:

.. list-table::
   :header-rows: 1

   * - Slot
     - Cap controller
   * - 1
     - e = EB saturated from 21 to 16 bits; budget E latched; the fifteen
       steps PP[q+1] - PP[q]
   * - 2
     - partial products of e by KI and by KP; L = floor(E / 8) x 2^8
   * - 3
     - iterm and pterm, each with the ESHIFT shift after its sum
   * - 4
     - I + iterm; L + pterm and pterm - L beside it
   * - 5
     - clamp of I to [-L, L], and I + pterm for the clamped I, chosen from
       the three sums of slot 4
   * - 6
     - E' = E + floor((I + pterm) / 2^8), clamped to 0 to 2^20 - 1
   * - 7
     - sixteen compares E' - PP[q] in parallel; lo, and every difference
       E' - PP[q] registered
   * - 8
     - E' - PP[lo] and the step of lo picked by lo; 20 (E' - PP[lo]) and
       (2k - 1) x step for k = 1 to 10, as shifts and adds (at most three
       terms)
   * - 9
     - ten compares, n as the length of their thermometer code, ceiling lo
       + 1 when j < n, else lo (15 while EN or the valid bit is clear)

The clamp compares I + iterm with L and -L while slot 5 adds pterm, so no
compare follows an add in one slot. CAP_STATE shows ``lo_r``, ``count_r``
and ``pos_r``, which change only at slot 15, and the valid bit of the
estimator as it stands. ``pos_r`` clears on ``i_restart`` of the scheduler,
which carries no slot 15, so a restart and a write-back never meet.

The boxcar in ``alb_est_box`` takes P1us and the result strobe of the
operation list. A phase counter counts results from reset (the block ends
at phase 8, so the first block has nine windows) and ignores a resync. The
stages after the result cycle R, one add or one multiply each:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Boxcar
   * - R
     - block sum = accumulator + P1us (24 bits); the accumulator restarts
   * - R+1
     - newest minus oldest block sum (25 bits, signed); the ten block
       registers (10 x 24 flops) shift
   * - R+2
     - BX + difference (27 bits)
   * - R+3
     - BX[15:0] x 5243, bits 16 and up kept (13 bits)
   * - R+4
     - BX[26:16] x 5243 (24 bits)
   * - R+5
     - sum of the two parts, shifted right by 3 (22 bits)
   * - R+6
     - (idle)
   * - R+7
     - clamp to 2^20-1 into the output register, visible from R+8, that is
       S0+400(k+1)+72

The low 16 bits of BX[15:0] x 5243 cannot carry into bit 19 of the
product, so they are dropped. BX stays the sum of the ten block registers,
which start at 0, so a block that has not ended counts 0.

A second instance of ``alb_est_box`` forms PPB on the same result strobe.
Its input is the corrected prediction of the window when the window was
steady and the tick copy valid at its end, and P1us otherwise, so both
boxcars cover the same windows and blocks.

The block error is formed beside the two instances from their block sums
of cycle R. XS - PS (25 bits, signed) is taken in R+1, and its arithmetic
shift right by 4 (21 bits) loads the EB register with PPB, so EB is
visible from R+8 and holds to the next block end. The register is cleared
by reset only. EB, not PPB or P100B, goes to ``alb_cap``.

Fast path
---------

The droop responder has three registers on the stretch path: input
register, compare and level logic into the level register, whose decode is
``o_droop_stretch``. The throttle output has one more register. The guard
set select is the sequencer's registered voltage-transition flag, so no
controller state adds logic to this path.

The arbiter registers every limit ceiling each cycle and feeds them to the
one writer of the command register. ``o_cmd_next`` is the combinational
next value of that register. The sequencer uses it to withhold a frequency
raise in the cycle in which a limit lands. It reaches only the raise
decision and the redirect of a held raise. A step already chosen is
cancelled only by a command below the target, which comes from registers.
The sequencer also keeps maxratio of its settled VID in a register, loaded
from the same terms as the settled VID, so the table search is not in
front of the raise decision.

A redirect can leave a settle wait running for a VID that is no longer the
target. The step that requests the new VID is held in the cycle before that
wait's timeout ends and in the cycle in which the wait ends. The request
register loads one cycle after the step, so no request shows in the end
cycle. The new request shows two cycles after it at the earliest and counts
its timeout from the raised bound.

The brake input passes ``alb_sync``. Its output feeds both the arbiter's
brake ceiling and the sequencer's FLL request register, which loads the
brake ratio (precomputed every cycle from the sequencer's table copy)
directly.

The same output holds step 6 (``brake_hold``) while the target ratio is
above the brake ratio. Every other source of an FLL request lowers or
repeats the requested ratio: step 1, a redirect, an adoption's drop, the
boot's requests and a lock-timeout retry. So no ratio above the brake
ratio is requested in the cycle after a synchronized brake, whatever the
step (``a_brake_ratio``). The hold is a compare of two registers and
reaches only the raise decision.

Sequencer boot
--------------

The FLL and the regulator are not reset with the block, and both tags
restart at 0, so a request made before a reset can lock after it with the
boot's first tag. The boot therefore waits for two locks of P0's ratio
before the voltage moves. ``boot_lock_r`` has four states:

* first: P0's ratio is requested in the first cycle after reset, and the
  state waits for a lock with the current tag;
* due: P0's ratio is requested again with the next tag;
* second: the state waits for a lock with that tag;
* done: the step list runs.

The step list is held until done, so the first VID request shows two
cycles after the second lock. The specification requires the FLL to lock
in order and, once a request has shown, to send at most one lock of an
older request, so an old lock can end the first wait but not the second.
A lock timeout re-issues P0's ratio and leaves ``boot_lock_r`` as it is.
A redirect changes only the target, because P0's ratio is the lowest of
the reset table and no redirect can request a lower one.
``a_boot_no_vid`` checks that no VID is requested and the ratio stays
P0's before done.

Budget borrowing
----------------

``alb_borrow`` runs the link exchange, holds the lease and forms the
effective budget E. It sits between the budget port, which supplies A, and
the users of the budget. The scheduler's exchange strobe ``i_xchg`` marks
cycle T-66 of every exchange, and the unit counts the remaining cycles down
to the cap tick in ``left_r``. An exchange starts only once the unit has
seen ``i_gsync`` since reset. A restarting sync, a new strobe or a cap tick
that does not arrive when the count reaches 0 ends it.

Both link inputs pass one input register, so a message on ``i_link`` in
cycle c is judged in c+1. Both link outputs are registers and carry a
message for exactly one cycle. We keep one add or compare on every path
between registers, which the idle cycles of the exchange allow:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work
   * - T-66
     - sample the side enables, R, LEND_MAX, the tag, the lend condition,
       whether the reason is CAP and whether the lease in force has G_in;
       load max(P10, P100), A - BORROW_HYST and A - LEND_MARGIN
   * - T-65
     - compare max(P10, P100) with A - BORROW_HYST and load the REQ
       registers; form A - LEND_MARGIN - max(P10, P100)
   * - T-64
     - clamp the surplus to 0 and LEND_MAX into S (0 without the lend
       condition)
   * - T-63 to T-49
     - judge REQs; keep the first accepted R of each side
   * - T-49
     - pick S, or S shifted right by one with a REQ on both sides, take
       the minimum with each R (a REQ judged in this cycle included) and
       load the GRANT registers and G_out
   * - T-47 to T-33
     - judge GRANTs; G_in of a side is the GRANT clamped to R
   * - T-32 to T-30
     - sum G_in, sum G_out, then their difference (the lease delta)
   * - T
     - load the lease, or an empty one, and E from ``i_alloc_pend`` plus
       the delta in one add
   * - T+1
     - LEASE event when the four lease flags changed

E loads at every ``i_bnd``. At a cap tick it takes the delta of the lease
that starts there, at a restart 0, and at any other boundary the delta of
the lease in force, which is kept in its own register. The clamp to 0 and
0xFFFFF reads only the top bits of the sum.

A message that is judged and neither accepted as a REQ nor as a GRANT is a
drop. The side's counter loads in the judging cycle, so it shows the drop
from c+2, and the LINK_ERR event and status pulse come from a register
loaded in the same cycle. Each side has an arm flag, set at reset. A drop
clears it, and a cap tick that completes an exchange sets it again when
the side had no drop from T-66 to T-1. A drop judged in T takes priority
over the re-arm.

The registers of the unit:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Contents
   * - ``link_in_r``, ``link_out_r``
     - link input and output registers, reset 0
   * - ``synced_r``, ``tick_cnt_r``
     - sync seen since reset, cap ticks since the latest sync
   * - ``active_r``, ``left_r``
     - exchange in progress, cycles left to T
   * - samples of T-66
     - ``borrow_en_r``, ``side_en_r``, ``req_r``, ``lend_max_r``,
       ``tag_r``, ``power_max_r``, ``alloc_hyst_r``, ``alloc_margin_r``,
       ``capped_r``, ``loan_r``, ``lend_ok_r``
   * - ``borrower_r``, ``surplus_r``, ``lend_r``
     - REQ sent in this exchange, surplus before the clamp, S
   * - ``req_sent_r``, ``req_got_r``, ``grant_got_r``
     - per side: REQ sent, REQ accepted, GRANT accepted
   * - ``req_amt_r``, ``g_in_r``, ``g_out_r``
     - per side: accepted R, G_in and G_out of the lease being agreed
   * - ``g_in_sum_r``, ``g_out_sum_r``, ``delta_new_r``
     - delta of the lease being agreed
   * - ``lease_r``, ``delta_cur_r``
     - lease in force and its delta
   * - ``eff_r``
     - E, reset 0xFFFFF
   * - ``drops_r``, ``armed_r``, ``clean_r``, ``link_err_r``
     - drop counters, LINK_ERR arm flags, no drop in this exchange,
       LINK_ERR pulse
   * - ``lease_evt_r``, ``flags_old_r``, ``flags_new_r``
     - LEASE event and its data

Every register is reset. The assertions at the end of the module check:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Check
   * - ``a_link_one_cycle``
     - a message on ``o_link`` is valid for one cycle
   * - ``a_req_slot``, ``a_grant_slot``
     - a REQ leaves 2 cycles and a GRANT 18 cycles after the latest
       ``i_xchg`` (T-64 and T-48)
   * - ``a_grant_not_borrower``
     - no GRANT after a REQ from the same exchange
   * - ``a_grant_after_req``
     - a GRANT goes only to a side whose REQ was accepted
   * - ``a_grant_within_req``, ``a_grant_total``
     - a GRANT is at most the accepted R, and the GRANTs of one cycle sum
       to at most LEND_MAX
   * - ``a_link_synced``
     - nothing is sent before the first sync after reset
   * - ``a_g_in_within_req``
     - G_in of the lease in force is at most the R sent for it, taken
       from ``o_link``
   * - ``a_lease_g_out``
     - G_out of a new lease equals the GRANTs sent on ``o_link``
   * - ``a_eff``
     - E equals clamp(A - G_out + G_in) of ``o_lease``, in every cycle in
       which ``i_alloc`` equals the ``i_alloc_pend`` of the latest
       boundary (the budget port's contract)
   * - ``a_lease_at_tick``, ``a_lease_event``
     - the lease flags change only in the cycle after a cap-tick boundary
       or a reset, and a LEASE event comes exactly when they change
   * - ``a_link_err_event``
     - a LINK_ERR event names a side and comes with the status pulse

Apart from ``a_eff``, the assertions make no assumption on the link
inputs or on the other units.

Borrowing at the top level
--------------------------

The budget port keeps the pending budget and the allocation A as before
and passes both to ``alb_borrow``, with a flag that is set at the first
decision boundary whose commit takes a budget from the mailbox. The
borrowing unit holds the effective budget E in its own register. E loads at every decision boundary
from the pending budget and the lease in force from that boundary, so it
shows from B+1 exactly like A did. The quantizer and the cap controller
take E in place of A. With BORROW_CFG at 0 there is never a lease and E
equals A in every cycle.

The exchange runs outside the slot chain. ``alb_sched`` raises
``o_xchg`` in cycle T-66 of every cap tick T once aligned, which is the
cycle in which the grid counter reads 65 and the cap counter reads 0. The
strobe is suppressed in a restart cycle, because a restart moves T. The
scheduler also exports its restart term as ``o_restart``, so that the
borrowing unit ends a lease in the same cycle as the slot chain restarts.

The telemetry record no longer keeps a budget snapshot. E, A and the lease
amounts are registers loaded at B that hold to the next boundary, so the
record reads them at B+16. A restart in B+1 to B+15 sends no record, and
one in B+16 changes them only from B+17.

The registers add three shadowed words (BORROW_CFG, BORROW_REQ, LEND_CFG)
to the block at 0x080, committed with the rest into one ``borrow_cfg_t``,
and four read-only words that read the borrowing unit's registers directly.
The event log takes eleven sources, with LEASE and LINK after the eight
released ones and HINT last, so the released order and priorities are
kept. The source
index of the writer is 4 bits wide.

Issue hints
-----------

``alb_hint`` sits beside the droop responder and shares nothing with it.
It reads the hint port, its active configuration, ``o_clk_gate``, the
settled P-state, the command register and the droop level, and drives
``o_pre_stretch``. The droop level feeds only the two entry counters, and
no signal of the unit goes to the droop responder or the sequencer, so the
droop path has the same logic and timing with or without hints.

A hint of cycle h moves through three registered stages:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - h
     - the port is sampled into ``hint_valid_r``, ``hint_lead_r`` and
       ``hint_step_r``, which are cleared in reset
   * - h+1
     - judging from the values visible in h+1: HINT_EN, ``o_clk_gate``,
       the settled P-state and the command against PSTATE_MIN, the step
       against STEP_MIN, and the empty window; the first and last cycle of
       the window as offsets from h+2, decoded into a mask
   * - h+2
     - charge: the new cycles (mask and not vector), their popcount n and
       AL - n; taken, absorbed or clipped; the vector takes the new cycles
       and shifts; every counter steps
   * - h+3
     - the earliest cycle in which the hint shows on ``o_pre_stretch`` and
       in a counter read

Bit k of the schedule vector ``vec_r`` stands for the cycle k cycles after
the present one. The vector shifts down by one every cycle, after a taken
hint has ORed in its new cycles, and ``o_pre_stretch`` is bit 0, so the
output comes straight from a flop. A charge in cycle t sets offsets 1 to
60 at most, so bits 61 to 63 stay 0 and synthesis removes them. A refused
hint never reaches the vector.

The charge stage is a loop, because the new cycles of the next hint depend
on whether this one is taken, so it cannot be split. Its path is the AND
with the vector, a balanced adder tree that counts 64 bits in six levels,
one subtract of at most 10 bits whose sign bit gives n <= AL and whose
result is the next AL, and the select of the 64 vector bits. The allowance
mux (AL or DUTY_MAX at a window start) and the mask are ready from
registers. The counter increments are already formed from registers and
the outcome only selects them. Synthesized alone at the slow corner, with
the port budgets of the block's constraints scaled to the clock, the unit
meets a 1.6 ns clock by the layout estimate and misses a 1.3 ns clock on
the path from the vector through the charge to the HINT_CLIP register
(109 ps short in the timing report), so the stage takes about 1.4 ns of
the 2.5 ns cycle.

The allowance phase ``phase_r`` counts 0 to 399 from the end of reset, and
``win_start_r`` marks the first cycle of each window, including the first
cycle after reset. AL as a charge sees it is DUTY_MAX in a window start and
``al_r`` otherwise, and ``duty_r`` keeps the DUTY_MAX taken at the start.
Both are what HINT_STATUS reads. The clip count of the running window
``clip_cnt_r`` and the flag ``clip_prev_r`` (the window before had clips)
are settled in the last cycle of a window, which loads the HINT_CLIP event
register, so the record and STATUS.HINT_CLIP come in the first cycle of
the next window.

The eleven counters are in ``alb_hint_cnt``. Like the residency
histograms, each is a 32-bit low half and a 16-bit high half that steps on
a registered all-ones flag of the low half. HINT_FREEZE masks the
increments in ``alb_hint``, and HINT_CLEAR wins over an increment in the
same cycle. STATUS.HINT_OVF is the OR of the counters whose overflow bit
rises in the cycle, not counting a cleared one.

Window length, lead and HOLD widths, vector width and counter width are
parameters, so that a proof can run the unit at a small size:

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Rule
   * - ``ALLOW_CYCLES``
     - 400
     - above the latest window offset
   * - ``LEAD_W``, ``HOLD_W``
     - 5, 5
     - the latest window offset is 2^LEAD_W + 2^HOLD_W - 4 (60)
   * - ``VEC_W``
     - 64
     - above the latest window offset
   * - ``CNT_W``
     - 48
     - 2 or more

The ports carry the fields of ``issue_hint_t`` and ``hint_cfg_t`` one by
one, so that the widths follow the parameters:

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_hint_valid``, ``i_hint_lead``, ``i_hint_step``
     - in
     - 1, LEAD_W, 4
     - the hint port
   * - ``i_cfg_en``, ``i_cfg_step_min``, ``i_cfg_pstate_min``,
       ``i_cfg_pre``, ``i_cfg_hold_m1``, ``i_cfg_duty_max``
     - in
     - 1, 4, 4, 4, HOLD_W, 9
     - active HINT_CFG and HINT_DUTY (HOLD - 1)
   * - ``i_clk_gate``, ``i_settled``, ``i_cmd``
     - in
     - 1, 4, 4
     - ``o_clk_gate``, settled P-state and command register
   * - ``i_droop_level``
     - in
     - 2
     - droop level of the responder
   * - ``i_cnt_freeze``, ``i_cnt_clear``
     - in
     - 1, 1
     - CTRL.HINT_FREEZE, and the CTRL.HINT_CLEAR write pulse
   * - ``o_pre_stretch``
     - out
     - 1
     - bit 0 of the schedule vector
   * - ``o_allow_left``, ``o_duty_max``
     - out
     - 9, 9
     - AL as a charge in this cycle sees it, DUTY_MAX in force
   * - ``o_cnt``, ``o_cnt_ovf``
     - out
     - 11 x CNT_W, 11
     - the counters in HCNT order and their overflow bits
   * - ``o_evt``, ``o_sts_clip``
     - out
     - evt_t, 1
     - HINT_CLIP record and its status pulse
   * - ``o_sts_ovf``
     - out
     - 1
     - a counter overflow bit rose

The assertions at the end of ``alb_hint`` keep their own record of taken
windows by age, rebuilt from the window offsets and not from the mask, and
their own allowance phase:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Check
   * - ``a_vec_reset``
     - the vector is 0 after a reset cycle
   * - ``a_stretch_in_window``, ``a_window_stretched``
     - ``o_pre_stretch`` is high exactly in the cycles of taken windows
   * - ``a_vec_beyond_window``
     - no vector bit past the latest window offset is set
   * - ``a_charge_within_allowance``, ``a_allowance_within_duty``
     - a charge is at most AL, and AL at most the DUTY_MAX in force
   * - ``a_duty_taken_at_start``
     - the DUTY_MAX in force changes only at an allowance window start
   * - ``a_allowance_bound``
     - the cycles with ``o_pre_stretch`` high in an allowance window are
       at most its DUTY_MAX plus the latest window offset (60)
   * - ``a_one_outcome``, ``a_no_outcome_unjudged``
     - a judged hint has exactly one outcome, and nothing else has one
   * - ``a_clip_event_at_start``
     - HINT_CLIP comes only in the first cycle of a window, with a count

``alb_hint_cnt`` checks that a counter never decreases or steps by more
than one except at a clear, that the overflow bit is sticky and set only
at saturation, and that a clear leaves 0.

The registers add HINT_CFG and HINT_DUTY to the shadowed block, committed
into one ``hint_cfg_t``. CTRL bit 4 is a register and bit 5 a pulse in the
completing cycle of the write. HINT_STATUS and the counters at 0x600 read
the unit's registers through the read mux, and STATUS bits 14 and 15 take
the unit's pulses. HINT is the eleventh event source, after LINK.

Vmin trim
---------

The trim is split over four units so that each can be built alone against
the ports below. ``alb_trim`` (``rtl/trim/alb_trim.sv``) decides the
requested trims t. ``alb_dvfs`` latches them with its targets, keeps the
trims in force f and runs trim moves. ``alb_est_trim``
(``rtl/est/alb_est_trim.sv``, inside ``alb_est``) corrects the factors.
``alb_regs`` holds the configuration, the counters' read port and the TRIM
event source. The cycles are those of the interface specification, section
"Vmin trim"; a signal "in c" is the value a unit sees in cycle c.

alb_trim
~~~~~~~~

``alb_trim`` reads the codes from the droop responder's input register and
counts the ones with its own popcount, so the droop responder gains one
load on that register and nothing else. No output of ``alb_trim`` goes to
``alb_droop``. It has these stages:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - c+1
     - ``i_code`` holds the code presented in c: four popcounts and four
       subtracts of TARGET_s, loaded into ``hs_r`` (one headroom per
       monitor, the top value 63 for a monitor outside TRIM_MASK); the
       per-cycle conditions of cycle c (settled P-state, ``o_clk_gate``,
       busy, L, ``o_pre_stretch``, stale, TRIM_EN) pass through two
       registers, so both describe cycle c in c+2
   * - c+2
     - the minimum h(c) of the four ``hs_r`` is folded into the window
       accumulators
   * - E_w+1
     - the window accumulators hold cycles S0+400w to S0+400w+398 and
       ``hs_r`` and the condition registers hold cycle S0+400w+399: H_w < 0
       and H_w >= TRIM_UP_HYST are tested on the accumulated minimum and on
       each of the four headrooms of the last cycle, window w's state k,
       fall and clean are decided and t_k and n_k load; the accumulators
       restart with the cycle S0+400(w+1)
   * - d = B+16
     - rise judged from the values of d (``i_slot_cmd`` with the cap-tick
       kind latched at ``i_slot_bnd``), with the command register and its
       reason of d and the stay count; t_k, n_k, TT_k and the stay count
       load
   * - c (droop rise)
     - L(c) > L(c-1) with the registered L(c-1): backoff at T of
       ``i_seq.target``, hold-off load, event register load
   * - c (clears)
     - TRIM_EN clear, the HINT_EN or DUTY_MAX drop against registered
       copies of cycle c-1, stale, ``i_seq.adopt``, and per k the
       temperature band; bound clip against b_k of cycle c
   * - every cycle
     - the new t_k, n_k, TT_k and hold-off combine the causes of the cycle
       by the rule of "Clears" and load at the end of it, so every change
       decided in c shows in c+1

The stay count ``stay_r`` (0 to 10) counts the cap ticks in a row at one
settled P-state, with ``stay_state_r`` holding the settled P-state of the
latest tick. In every cap tick's d it forms the count of d, which is 1 when
the settled P-state differs from ``stay_state_r`` and otherwise the
registered count plus one, saturating at 10. A rise at k in d needs one of
two things:

* the command (``i_cmd``) differs from k, so the trim changes while the
  cluster leaves k and the next visit latches it;
* the count of d is 10, so a command held at k still gains its trim.

The count loads 0 after a rise and the count of d otherwise. It moves at
every cap tick whatever TRIM_EN and the other rise conditions say, so it
matches the reference model bit for bit. When ``i_cmd_reason`` is CAP a rise
at k below P15 also needs t_k <= t_(k+1), so a cap pattern that alternates
between k and k+1 never trims the lower state more than one step past the
upper one. These terms are 4-bit compares beside the existing rise terms and
add no stage.

The blanking keeps ``quiet_r``, the number of whole windows since the
latest busy cycle (saturating at 15): a window is eligible when it has no
busy cycle and ``quiet_r`` at its start is at least TRIM_BLANK. The first
window start sets ``quiet_r`` to 15, because windows before window 0 count
as not busy. The popcount and the minimum sit in separate stages, so the
popcount stage holds no more than a 32-bit count and a 7-bit subtract. The
registers are ``t_r`` (14 x 4), ``n_r`` (14 x 8), ``tt_r`` (14 x 12),
``hs_r`` (4 x 7), ``hold_r`` (8), ``quiet_r`` (4), ``stay_r`` (4),
``stay_state_r`` (4), the window accumulators, ``lvl_prev_r``,
``hint_en_prev_r``, ``duty_prev_r``, ``cap_kind_r`` and the event
register; all are reset to 0 (``hint_en_prev_r`` and ``duty_prev_r`` to
the reset HINT_CFG). The four counters are an ``alb_hint_cnt`` with N = N_TRIM_CNT
and WIDTH = TRIM_CNT_W (saturating, sticky overflow, clear; the freeze
masks the increments in ``alb_trim``). The parameter CNT_W of ``alb_trim``
(default TRIM_CNT_W) sets WIDTH, so the proof can run with short counters.

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

   * - Port
     - Dir
     - Type
     - Meaning and cycle
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock and synchronous reset
   * - ``i_cfg``
     - in
     - trim_cfg_t
     - active TRIM_CFG, TRIM_CFG2 and TRIM_TARGET from ``alb_regs``; a
       commit at B shows from B+1
   * - ``i_hint_en``, ``i_duty_max``
     - in
     - logic, [HINT_DUTY_W-1:0]
     - active HINT_CFG.HINT_EN and DUTY_MAX (``hint_cfg_t`` fields of
       ``alb_regs``), from B+1 of a commit
   * - ``i_code``
     - in
     - margin_codes_t
     - ``o_code`` of ``alb_droop``: in cycle c+1 the code presented in c
   * - ``i_code_valid``
     - in
     - logic
     - ``o_code_valid`` of ``alb_droop``: ``i_code`` holds a code
       presented out of reset
   * - ``i_droop_level``
     - in
     - droop_level_t
     - L(c) in cycle c (``o_level`` of ``alb_droop``)
   * - ``i_pre_stretch``
     - in
     - logic
     - ``o_pre_stretch`` of ``alb_hint`` in c
   * - ``i_win_start``
     - in
     - logic
     - ``o_win_start`` of ``alb_sched``: high in S0+400w
   * - ``i_slot_bnd``, ``i_slot_cap``, ``i_slot_cmd``
     - in
     - logic, logic, logic
     - ``o_slot[0]``, ``o_slot_cap`` and ``o_slot[SLOT_CMD]`` of
       ``alb_sched``: cycle B, kind of B (latched in B), cycle B+16 of a
       decision not abandoned
   * - ``i_busy``, ``i_settled``, ``i_clk_gate``
     - in
     - logic, pstate_t, logic
     - ``o_busy``, ``o_settled`` and ``o_clk_gate`` of ``alb_dvfs`` in c
   * - ``i_seq``
     - in
     - trim_seq_t
     - ``o_seq`` of ``alb_dvfs``: VID column of the table copy, trims in
       force f, target T, all registers of cycle c, and ``adopt``, high
       (combinational) in the copy cycle of an adoption
   * - ``i_cmd``, ``i_cmd_reason``
     - in
     - pstate_t, [REASON_W-1:0]
     - ``o_cmd`` and ``o_cmd_reason`` of ``alb_arb`` in c (command
       register), read in d = B+16, the first cycle that shows the decision
       of B
   * - ``i_stale``
     - in
     - logic
     - ``o_limit_active[LIM_STALE]`` of ``alb_arb`` in c
   * - ``i_temp``
     - in
     - temp_t
     - ``o_temp`` of ``alb_arb``: latest temperature in c (a+1 for an
       acknowledge accepted in a)
   * - ``i_cnt_freeze``, ``i_cnt_clear``
     - in
     - logic, logic
     - CTRL.TRIM_FREEZE, and the CTRL.TRIM_CLEAR write pulse in the
       completing cycle of the write
   * - ``o_trim``
     - out
     - trim_vec_t
     - requested trims t, register; a change decided in c shows in c+1;
       entries 0 and 1 are 0
   * - ``o_stat``
     - out
     - trim_stat_t
     - ``req`` (= ``o_trim``), the four counters and overflow bits, the
       hold-off count (registers), ``sts_ovf`` (an overflow bit rose) and
       ``sts_backoff`` (high with ``o_evt`` for a logged TRIM_BACKOFF)
   * - ``o_evt``
     - out
     - evt_t
     - TRIM_BACKOFF record, valid for one cycle, in c+1 for a droop rise in
       c; the register file stamps it in that cycle

The assertions at the end of ``alb_trim`` check:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Check
   * - ``a_trim_bound``
     - t_k <= b_k of the cycle before, t_0 = t_1 = 0, and every t_k is 0
       while TRIM_EN was clear in the cycle before
   * - ``a_rise_one_step``
     - a t_k rises by at most one, only in cycle B+17 of a cap tick, never
       while the hold-off count is above 0
   * - ``a_no_rise_in_holdoff``
     - no rise within TRIM_HOLDOFF window starts after a backoff
   * - ``a_backoff_event``
     - a TRIM_BACKOFF record comes exactly with a droop rise of the cycle
       before at an active target, with the hold-off count 0 then
   * - ``a_rise_only_idle``
     - a rise comes only with busy 0, L = 0 and f_k = t_k in the cycle
       before
   * - ``a_rise_on_leave``
     - no rise at k while the command is k, unless the stay count of the
       cycle is 10
   * - ``a_rise_adjacent``
     - a rise under a command of reason CAP leaves t_k at most t_(k+1) + 1
   * - ``a_stay_range``
     - the stay count never passes 10

alb_dvfs
~~~~~~~~

The sequencer latches ``tgt_trim_r`` (u) with ``tgt_r`` and
``tgt_vid_r`` = VID_T - u at every start and redirect, and keeps
``force_r`` (16 x 4, entries 0 and 1 fixed at 0). The trim redirect is one
more redirect term, ``i_trim[tgt_r] < tgt_trim_r``, which cancels the step
of the cycle like ``cmd_below`` and requests no ratio. The idle start gains
the term "settled P-state active, ``i_cmd`` = settled, ``i_trim[settled]``
differs from ``force_r[settled]``, and the droop level is 0 or the trim
falls". ``limit_ratio_r`` becomes maxratio over VID - ``force_r``, loaded
from ``settled_vid_nxt`` and ``force_nxt`` so that it stays equal to
maxratio of the registered settled VID and trims in force every cycle
(``a_settled_limit``). The adoption's ratio drop uses maxratio of the new
table with zero trims. ``a_ratio_bound`` checks the trimmed invariant, and
``a_no_down_in_droop`` that no trim move with u above the trim in force
starts while the droop level is 1 or above.

``force_r`` and ``limit_ratio_r`` sit in ``alb_dvfs_force``
(``rtl/dvfs/alb_dvfs_force.sv``), instantiated once in ``alb_dvfs``. It runs
two trimmed searches on registers and ``i_trim`` only: one for a VID
request (the lower of the target's V and the settled VID, with f_T raised
to u) and one for a settle end, a target whose V the rail already holds or
an idle cycle (the requested or settled VID, with f_T set to u or the idle
decay). The step decode then selects a finished result, so the compare
chain adds no depth behind it. Both results carry the ``keep`` attribute.
Without it, synthesis shares one search between the two and places the
select in front of it, so the regulator's acknowledge tag reaches the
subtracts and the limit misses the clock at the slow corner. The module
asserts ``a_settled_limit`` and that f_0 and f_1 stay 0.

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

   * - Port
     - Dir
     - Type
     - Meaning and cycle
   * - ``i_trim``
     - in
     - trim_vec_t
     - ``o_trim`` of ``alb_trim``: requested trims t(c) in cycle c, read at
       starts, redirects and the idle trim-move test
   * - ``o_seq``
     - out
     - trim_seq_t
     - ``vid`` = ``tab_vid_r``, ``in_force`` = ``force_r``, ``target`` =
       ``tgt_r`` (registers); ``adopt`` = the combinational copy term of an
       adoption (high in cycle c, TABLE_ADOPT stamped c+1)

``i_droop_level`` (already a port) also gates the start of a downward trim
move. No other port changes.

alb_est and alb_est_trim
~~~~~~~~~~~~~~~~~~~~~~~~

``alb_est_trim`` latches its inputs at every ``i_win_start`` and computes
the corrected factors of the fourteen active states on its own instance of
``alb_est_mul``. It does not use the estimator's MAC. q is taken as two
products, p0 = d^2 x RSQ[15:0] and p1 = d^2 x RSQ[19:16], and F2 is then
floor((p0[31:16] + p1 + 1) / 2), which equals the rounding of q / 2^17.
A state takes 5 + g products (d^2, p0, p1, V2', g leakage steps, VLEAK')
in 6 + g slots, the last of which writes its results.

Three lanes share the multiplier in turn, each taking the states of one
residue of the index mod 3. The operand registers load only on an issue,
and ``alb_est_mul`` takes two more cycles to the product, so a lane's
product is back three cycles after its operands were issued, which is the
lane's next slot. The rounding and clamp of one product and the operand
choice of the next therefore fit in one cycle beside the multiplier stages
(``a_product_of_own_lane`` checks the lane of every product read). With
every state at a trim of 15 the last results are written in cycle W+314,
well inside the window (``a_run_length`` checks 399). A state with no trim in force switches to
bypass at the latch; a trimmed state updates bypass, V2' and VLEAK' together
when its last product is rounded.

``alb_est`` holds two instances. ``u_trim`` latches the trims in force and
feeds the window's own estimate. ``u_trim_req`` latches the requested trims
t (``i_trim_req``) in the same cycle and feeds only ``alb_est_pred``, whose
table takes the factors of every state at its requested trim. A rise shows
in t at once while f follows after the trim move, so the table is placed
from the trims that the next visits will run at. Both instances have the
same schedule and finish by W+314. With TRIM_EN clear both latch zero trims
and bypass every state. The second instance costs one more ``alb_est_mul``
with its latch and result registers, which synthesis at the slow corner
puts at 6,788 cells (1,777 registers). One instance cannot take both jobs,
because a window with every state at a trim of 15 needs 280 products of
each and the multiplier gives one a cycle.

``alb_est_counters`` takes, at the snapshot of a window
end, ``i_table[settled_r].v2`` and ``.vleak`` when ``bypass[settled_r]``
is set, and ``v2[settled_r]`` and ``vleak[settled_r]`` of the correction
otherwise; nothing else of the operation list changes.

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

   * - Port
     - Dir
     - Type
     - Meaning and cycle
   * - ``alb_est``: ``i_seq``
     - in
     - trim_seq_t
     - ``o_seq`` of ``alb_dvfs``; ``vid`` and ``in_force`` are used,
       latched at ``i_win_start``, and ``adopt`` starts the divider and
       clears the table's valid bit
   * - ``alb_est``: ``i_trim_req``
     - in
     - trim_vec_t
     - ``o_trim`` of ``alb_trim``: requested trims t, latched at
       ``i_win_start`` by ``u_trim_req`` for the table
   * - ``alb_est``: ``i_trim_fac``
     - in
     - trim_fac_t
     - active TRIM_RSQ and TRIM_LR from ``alb_regs``
   * - ``alb_est_trim``: ``i_clk``, ``i_rst_n``, ``i_win_start``
     - in
     - logic
     - clock, reset, and the window start S0+400w, the latch cycle
   * - ``alb_est_trim``: ``i_force``, ``i_vid``
     - in
     - trim_vec_t, vid_col_t
     - trims in force and the VID column of the sequencer's copy
   * - ``alb_est_trim``: ``i_table``, ``i_fac``
     - in
     - pstate_table_t, trim_fac_t
     - committed table (V2, VLEAK) and the active trim factors
   * - ``alb_est_trim``: ``o_corr``
     - out
     - trim_corr_t
     - registers: in cycle S0+400(w+1) the results of the latch of cycle
       S0+400w, changed only after that cycle; ``bypass[k]`` set when g_k
       was 0 (always for k = 0, 1); reset: every bypass set, factors 0
   * - ``alb_est_counters``: ``i_corr``
     - in
     - trim_corr_t
     - ``o_corr`` of ``u_trim``, read at the window end with the P-state of
       the window's last cycle
   * - ``alb_est_pred``: ``i_corr``
     - in
     - trim_corr_t
     - ``o_corr`` of ``u_trim_req``, read at the window end for every state
       of the table

EWMA updates
~~~~~~~~~~~~

The four EWMAs of ``alb_est_mac`` share the operation list's multiplier.
Step s of the list is cycle S0+400(k+1)+1+s. An update takes two slots,
d[15:0] x M and d[31:16] x M, and the updates of P10, P100, P1ms and U10
start at steps 42, 44, 46 and 48. The sign bit of d adds -M x 2^32 to the
product. We form -M while the high half is issued and place it above the
upper half of the low product, so the sign costs no add. The low 16 bits
of the product cannot change floor(d x M / 2^(k+16)) and are dropped. An
update that starts at step b runs as follows:

.. list-table::
   :header-rows: 1

   * - Step
     - Stage
   * - b
     - d = x x 2^12 - y (33 bits, signed) and M of the EWMA registered
   * - b+1
     - d[15:0] x M issued
   * - b+2
     - d[31:16] x M issued; -M, or 0 for d >= 0, registered
   * - b+4
     - low product: the sign term above its upper half (33 bits)
   * - b+5
     - high product added: floor(d x M / 2^16) (33 bits)
   * - b+6
     - arithmetic shift right by k
   * - b+7
     - state y plus the shifted value (32 bits)

The last state write is at step 55 and the results are taken at step 62
(``STEP_COMMIT``), so they are visible from S0+400(k+1)+64 as before and
no second multiplier is needed. Assertions check that the two halves and
the sign term of one update meet, that no update slot meets another
operation of the list, that every update ends before ``STEP_COMMIT``, and
that each new state lies between the old state and its input.

alb_est_pred and alb_est_recip
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``alb_est_recip`` forms RR for the sixteen ratios of the sequencer's copy
on a restoring divider. A state takes 17 cycles, one to load the divisor
with the remainder 64 that bits 22 to 16 of 2^22 leave, and sixteen that
take one quotient bit each. The results collect in a work register and all
sixteen RR change together in the last cycle of the run, c+271. A run
starts in the first cycle out of reset and in the cycle after the
adoption's copy strobe ``o_seq.adopt`` (the TABLE_ADOPT stamp cycle), and a
new adoption restarts a run in progress.

``alb_est_pred`` qualifies each window with two flags and a count. The
held flag is cleared by any cycle in flight, gated or at another settled
P-state than the window's first, and the stretched flag is set by any
stretched cycle. The busy count (PRED_BUSY_W = 9 bits) counts the cycles
with ``i_work_pend`` high and stops at 400, and a window whose count is 0 is
idle. The stretch input is the OR of the registered
``o_droop_stretch`` and ``o_pre_stretch`` at the top level, so the droop
responder only gains a fan-out. ``i_work_pend`` comes straight from the
port like ``i_event_inc``, and the count restarts in the window's first
cycle, the one whose events open the count, so both cover the same 400 port
cycles. A flag registered at each window end keeps whether the window was
idle, and the window after an idle one is not used.

A shift register of PRED_QUIET + 1 = 6 bits takes the stretched flag at
every window end, so at the end of window k it holds windows k-1 to k-6.
Window k is clean unless it is stretched and bits 1 to 5 (windows k-2 to
k-6) are all clear. The stretch of a launch after five quiet windows
therefore leaves its own window out, and the next one if that is
stretched as well, while a load that stretches every few windows (issue
hints, short droops) keeps its windows clean and is learned. Reset clears the register, and a resync does not
touch it.

Used windows (held, clean, not idle, not after an idle window, active, RR
complete) wait in a queue of PRED_HOLD = 5 entries, each with a valid bit,
the P-state, a_k and busy_k. The list of the new entry's window forms its
a_k in step 4 and writes it into entry 0. At a window end the queue
shifts by one, a window that is not clean or is idle clears every valid
bit behind it, and the oldest entry passes its hold if it is still valid
and the window just ended is clean and not idle.

An entry that passes its hold is added to the group sums: GA
(GROUP_ACT_W = 28 bits), GB (GROUP_BUSY_W = 12 bits), GN (GROUP_CNT_W = 4
bits), the state GP and the group number. The sums are
cleared first when they hold another group or another state. At the window
ends with k mod 10 = 5 the group closes before the add of that window end:
it enters if GN >= GROUP_MIN (3) and GB >= 1, and the sums clear either
way.

``alb_est_busy_div`` forms ab_G = min(GA x 400 / GB, 2^24 - 1). It starts
at the window end of the group's last add, S0+400(10g+15), forms the
37-bit dividend GA x 400 in two adds (256 GA + 128 GA, then 16 GA),
divides it by the 12-bit GB in 37 restoring steps, one bit a cycle, and
saturates the quotient to 24 bits. The run ends well inside the one window
that the close leaves it. The entering group is copied to its own
register at the close, because the sums clear before the list reads them.

At the window end the module also latches the entry bit, the window's
P-state, the ratio column and the factors V2' and VLEAK' of every state (the trim
correction's or the table's, as ``bypass`` says), PP of the window's state
from the cap controller's tick copy and that copy's valid bit, the
correction I, ACT_INIT and whether the window ends a block. The block
phase counts window ends from reset, as ``alb_est_box`` counts results. The list then runs on a 16x16 multiplier of its own
with a registered operand stage, two 16x8 partial products in the next
stage and their sum in the one after, so it never meets the MAC's list and
a product is written three steps after its issue. Step 0 is S0+400(k+1)+65, after the window's s and lt are in the
MAC's registers. k_act comes from the snapshot bank of
``alb_est_counters``, which takes it at the window end with the other
shifts.

.. list-table::
   :header-rows: 1

   * - Step
     - Prediction
   * - 0, 1
     - s[15:0] x RR[p] and s[24:16] x RR[p]; beside them the EWMA difference
       of the entering ab_G with its arithmetic shift, then the add (or the
       load of the first entering group) into the single activity A
   * - 0 to 6
     - the update steps of ``alb_est_pred_act`` (below)
   * - 2
     - BS x 8389 for the busy share, BS the busy sum of the block that the
       window ends
   * - 4
     - a_k = (high product x 2^4 + bits 31:12 of the low one), saturated to
       24 bits, into entry 0 of the queue
   * - 5 to 8
     - v = min(product / 2^10, 2^15); v - U, U - v and U / 4; the jump
       compare and U + (v - U) / 8; U written if the block counts
   * - 10 + 6q
     - R[q] x V2'[q]; F[q] rounded in the write stage by adding bit 9 of the
       product to bits 25:10
   * - 12 + 6q, 13 + 6q
     - a_(q-1)[15:0] x FU[q-1] and a_(q-1)[23:16] x FU[q-1]; leak plus the
       low part, then PP = that plus twice the high part, saturated to
       2^20 - 1 (not issued for q = 0)
   * - 14 + 6q
     - F[q] x U, FU[q] = bits 30:15 of the product; a_q picked from the fill
       scan into the operand register
   * - 15 + 6q
     - lt x VLEAK'[q]
   * - 108, 109
     - a_15 x FU[15] in two halves, in a seventeenth slot without F, FU or
       leakage
   * - 126
     - the working copy moves to the table, S0+400(k+1)+191

FU[q] is written in step 17 + 6q, one step too late for the two halves of
a_q x FU[q] to follow in slot q, so they are issued in the first steps of
slot q + 1 while the leakage of q is still in its register. The last state
writes its entry in step 112. The move takes place only if
RR was complete at the window end and a group has entered (at this window
end or earlier) or ACT_INIT was not 0, and
a ``o_seq.adopt`` in any cycle up to the move cancels it and clears the
valid bit. PPB's input for a held window, clean or not, is clamp(PT[p] -
floor(I / 2^8)) from the tick copy PT and I latched at the window end, if
that copy was valid, formed two cycles later and taken by the boxcar with
the result strobe.

The busy share U (UQ1.15, reset 2^15) is kept beside the queue. At every
window end the busy count is added to the open block's sum (12 bits), and
an idle window marks the block. At the window end of a block end the sum
and whether the block counts are latched: it counts if it holds ten
windows (the first block after reset holds nine) and none was idle. Steps
2 to 8 above then set U, loading v at the first counting block after reset
or when \|v - U\| > U / 4 (PRED_BUSY_JUMP = 2), and otherwise adding
(v - U) / 2^3 with an arithmetic shift (PRED_BUSY_SHIFT = 3). Each step
holds one add or compare of at most 17 bits. U is written in step 8, before
the first F x U in step 14, so the table of a block end takes the new U.
With work pending in every cycle, GB = 400 GN, ab_G is the group's mean
a_k, v = 2^15 and FU = F.

``alb_est_pred_act`` keeps the activity A[q] (24.8) and the age of every
active state (PRED_AGE_W = 5 bits, 0 to FRESH + 1 = 21) and picks the
activity of each state for the table. Its
update steps start with the list and run once per window end:

.. list-table::
   :header-rows: 1

   * - Step
     - Update
   * - 0
     - A[p] of the entering state, whether p is fresh and whether a group
       has entered at p before
   * - 1
     - EWMA difference with its arithmetic shift by k_act
   * - 2
     - A[p] written (loaded for the first group at p), and \|change\|
   * - 3
     - \|change\| compared with A[p] / 8 of the value before
   * - 4
     - every other fresh state gets age FRESH + 1, if p was fresh and the
       change is over the band
   * - 5
     - the age of p cleared
   * - 6
     - at a block end every age below FRESH + 1 rises by one; the fill scan
       starts

The band test is a subtract in step 2 and a compare in step 3, so neither
shares a cycle with the EWMA add. Only the entering state's A changes, and
only in step 2 of an entry.

The fill is resolved while the table walks the states upward, without a
16-way search. A scan register walks the fresh vector one state a cycle
from P2 and stops at the first fresh state it finds. In the pick slot of
state q the module takes q itself if q is fresh, and otherwise the nearer of
the latest fresh state picked below q and the state where the scan stopped,
the lower one on a tie. A fresh q also restarts the scan just above q.
A state picked six cycles after the one before leaves the scan far enough
ahead, so a fresh state above q that is nearer than the one below is always
found by q's pick (``a_scan_ahead`` checks it). When neither side has a
fresh state the pick takes floor(A / 2^8), or ACT_INIT until a group has
entered. The first active pick is in step 26 and the scan has passed P15
by step 20.

The per-state activity added about 870 flops to ``alb_est``: 14 activities of 32
bits, 14 ages of 4 bits and 14 first-window bits, the queue (5 x 29 bits)
and the entering copy, ACT_INIT, the update pipeline (about 170 bits) and
the scan. A synthesis of ``alb_est`` alone at the slow corner and 2.5 ns
(``bash tools/synth.sh alb_est DIR``) gave 7,959 registers and 4,667 um2
with 4 ps of setup slack, against 7,092 registers, 4,140 um2 and 13 ps
without the per-state activity. The worst path is the add of the single
activity A, which synthesis builds as a ripple adder because it has the
time. These figures predate the busy share, its divider and the FU
products, which add about 260 flops, the group sums and the fifth bit of
every age, and have not been taken again.

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

   * - Port
     - Dir
     - Type
     - Meaning and cycle
   * - ``alb_est``: ``i_table_ratio``
     - in
     - ratio_col_t
     - ``o_table_ratio`` of ``alb_dvfs``, the ratios of the sequencer's copy
   * - ``alb_est``: ``i_busy``, ``i_gated``
     - in
     - logic
     - ``o_busy`` of ``alb_dvfs`` (LIVE.IN_FLIGHT) and ``o_clk_gate``, sampled
       in every cycle of a window
   * - ``alb_est``: ``i_work_pend``
     - in
     - logic
     - ``i_work_pend`` of the top level, sampled in every cycle of a window
       for the busy count
   * - ``alb_est``: ``i_cap_corr``
     - in
     - corr_t
     - correction I of ``alb_cap``, latched at the window end for PPB
   * - ``alb_est``: ``i_tick_pp``, ``i_tick_valid``
     - in
     - pred_table_t, logic
     - ``o_tick_pp`` and ``o_tick_valid`` of ``alb_cap``, the table and valid
       bit seen by the latest cap tick B, held from B+1; latched at the window
       end for PPB
   * - ``alb_est``: ``o_pp``, ``o_pp_valid``
     - out
     - pred_table_t, logic
     - registers: the table in use, changed only at a move, and its valid bit
   * - ``alb_est``: ``o_ppb``
     - out
     - power_t
     - register: PPB, visible from S0+400(k+1)+72 like P100B

alb_est_mul
~~~~~~~~~~~

The MAC, the trim correction and the prediction each have one instance of
``alb_est_mul``, an unsigned 16 x 16 multiplier in two stages (parameter
``MUL_W``, 16 in every instance). A full product does not fit one cycle at
the slow corner, so the first stage registers the two 16 x 8 partial
products of the operands and the second adds them into the product
register. Each user keeps its operand registers
and the destination and state tags that travel beside the product, so a
product appears three cycles after its operands were chosen, one cycle in
the user's operand register and two in the multiplier. None of the stages
has a reset.

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

   * - Port
     - Dir
     - Type
     - Meaning and cycle
   * - ``i_a``, ``i_b``
     - in
     - logic [15:0]
     - operands, from the user's operand registers in cycle c
   * - ``o_prod``
     - out
     - logic [31:0]
     - register: ``i_a`` x ``i_b`` of cycle c, visible in cycle c+2

The assertion ``a_product`` compares each product with the whole product of
the operands two cycles before.

alb_regs and alb_regs_cfg
~~~~~~~~~~~~~~~~~~~~~~~~~

``alb_regs_cfg`` adds the shadowed words TRIM_CFG, TRIM_CFG2, TRIM_TARGET
(0x0E8 to 0x0F0) and the blocks TRIM_RSQ (0x288 to 0x2BC) and TRIM_LR
(0x2C8 to 0x2FC), committed into one ``trim_cfg_t`` and one
``trim_fac_t``; the words of n = 0 and 1 are not decoded. The commit check
becomes ``order_ok && target_ok``, with ``target_ok`` false when the
shadow TRIM_EN is set and TRIM_MASK is 0 or a masked-in TARGET_s is at
most GTH1_s + HYST of the shadow droop configuration. ``alb_regs`` adds
the read-only words at 0x060 to 0x070 and 0x680 to 0x69C, CTRL bits 6
(register) and 7 (pulse in the completing cycle), STATUS bits 24 and 25
(STATUS_MASK 0x03FF_FFEF), and the twelfth event source: ``N_EVT_SRC``
becomes 12 and ``i_evt[SRC_TRIM]`` is ``o_evt`` of
``alb_trim``. The source index stays 4 bits.

PRED_CFG (0x0F4) is a word of ``alb_regs_cfg_tables``. Its ACT_INIT field
is part of ``est_cfg_t`` (``act_init``), so it has a shadow and an active
copy and commits with EST_K and the weights. Reads return the shadow.

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

   * - Port
     - Dir
     - Type
     - Meaning and cycle
   * - ``o_trim_cfg``
     - out
     - trim_cfg_t
     - active trim configuration, from B+1 of a commit
   * - ``o_trim_fac``
     - out
     - trim_fac_t
     - active TRIM_RSQ and TRIM_LR, from B+1 of a commit
   * - ``o_trim_freeze``, ``o_trim_clear``
     - out
     - logic, logic
     - CTRL.TRIM_FREEZE, and the TRIM_CLEAR pulse in the completing cycle
   * - ``i_trim_stat``
     - in
     - trim_stat_t
     - ``o_stat`` of ``alb_trim``: TRIM_REQ, counters, TRIM_STATUS, and
       the STATUS pulses for bits 24 and 25
   * - ``i_trim_force``
     - in
     - trim_vec_t
     - ``o_seq.in_force`` of ``alb_dvfs``, read by TRIM_FORCE

alb_droop, alb_hint and the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``alb_droop`` gains two outputs straight from its input register:
``o_code`` (margin_codes_t, ``code_r``) and ``o_code_valid`` (logic,
``code_valid_r``). Its logic does not change. ``alb_hint`` is unchanged.
``alb_pcu`` instantiates ``alb_trim`` and connects the ports above; STATUS
bits 24 and 25 of ``i_sts_set`` are ``o_stat.sts_ovf`` and
``o_stat.sts_backoff``. ``rtl/trim/alb_trim.sv`` and
``rtl/est/alb_est_trim.sv`` join the file lists.

Visit counters
--------------

``alb_visit`` sits beside the policy engine. It reads the slot strobes, the
quantizer's index, PATCH_STATUS bits 4:2, PATCH_CRC_CALC, ``i_gtime`` and
the active VISIT_CFG, and drives only its four RAMs and the register file.
Nothing of it reaches the decision path, so B+16 and the command do not
depend on it. The parameter ``ENTRIES`` (4,096) sets the bank size, and the
sweep length is ``ENTRIES / 2``. The formal proof runs it at 16 entries,
where ``alb_ram_sp`` keeps the 8 x 39 arrays in flops.

Banks. Bank b, half h is ``g_bank[b].g_half[h].u_ram``, an ``alb_ram_sp``
of 2,048 x 39 (fakeram7_2048x39). Entry i is word i[10:0] of half i[11].
The words are {p, c, d} in the SECDED code of the specification, encoded
and checked by ``visit_encode`` and ``visit_decode`` in ``alb_pkg``.

Increment. The counters keep their own copies of what a visit needs, so
the next boundary can overwrite the latches while an increment runs:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - B
     - ``bnd_bank_r`` takes the live bank after the swap decision of B,
       ``bnd_time_r`` takes ``i_gtime``
   * - B+4
     - ``index_r`` takes the index, in the slot in which the policy reads it
   * - B+15
     - the command slot of a period boundary decides counted (VISIT_EN set
       and the reset sweep over) or missed
   * - B+16
     - read request; counted, missed, first and last of the epoch of
       ``bnd_bank_r`` update
   * - B+17
     - ``visit_decode`` of the word, registered with its error flags
   * - B+18
     - d + 1 with saturation, or 1 after a double-bit error; saturating and
       error counts update; ``evt_r`` shows VISIT_ECC
   * - B+19
     - write request of ``visit_encode`` of the new count

Sweeps. One counter serves both sweeps. Its reset values (running, all
four macros, address 0) make the reset sweep write address 0 in R+1. A
clear sweep latches ``!live_r`` at its start. HELD_CLEAR is a register set
at the end of the last sweep cycle and cleared by a clear start and by a
taken swap.

Swaps. A taken swap flips ``live_r`` at the end of B and starts a phase
counter that reads 1 to 4 in B+1 to B+4. Phase 3 moves ``view_r`` (the
bank of the readout and of the epoch registers) to the old live bank,
sets EPOCH_READY and starts a CLEAR that arrived in B to B+3. Phase 4
restarts the new live bank's fields with the table visible in B+4 and
fetches the entry at VISIT_ADDR.

Readout. VISIT_ADDR lives in ``addr_r``. A fetch reads the RAM of
``view_r``, and in the next cycle ``visit_decode`` of the read data is
registered as the entry with its error flags. A swap taken in the cycle,
a VISIT_ADDR write, a clear start, a running sweep and phases 1 to 3 clear
the entry and cancel a fetch in flight. The entry is fetched again one
cycle after an address write, after a sweep's last write and in phase 4.

Request multiplexers. Each RAM takes, in this order, the sweep, the
write-back, the increment's read and the fetch. Assertions check that at
most one of them asks in any cycle, that a clear sweep never runs on the
live bank or meets an increment, that one increment is in flight at a
time and none at a decision's completion, that each counted visit is
written back to its own bank and entry three cycles after its read, and
that the readout always holds an entry or has one on the way outside
sweeps and swaps.

Register port. ``alb_regs`` sends ``visit_req_t``: SWAP, CLEAR and
VISIT_ADDR write pulses in the completing cycle, the address with its byte
mask, the VISIT_DATA read in its access phase and the word offset of the
access. ``alb_visit`` returns ``visit_rsp_t``: the image of that register,
and for VISIT_DATA whether the read completes (a sweep runs or the entry
is valid) and whether it returns PSLVERR. The APB handshake holds
``acc_r`` through the access phase and raises ``o_pready`` when the
access is not a VISIT_DATA read or the counters report it complete, so
every other register keeps its single access cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

   * - Port
     - Dir
     - Type
     - Meaning and cycle
   * - ``i_slot``, ``i_slot_period``
     - in
     - logic
     - slot strobes of ``alb_sched``; slots 0, 4 and 15 of period
       boundaries are used
   * - ``i_gtime``
     - in
     - logic [63:0]
     - global time, sampled at B
   * - ``i_cfg``
     - in
     - visit_cfg_t
     - active VISIT_CFG, read in B+15
   * - ``i_index``
     - in
     - policy_idx_t
     - index of the quantizer, sampled at B+4
   * - ``i_patch_status``, ``i_patch_crc_calc``
     - in
     - patch_status_t, logic [31:0]
     - table state of the policy engine, every cycle
   * - ``i_req``
     - in
     - visit_req_t
     - register requests, above
   * - ``o_rsp``
     - out
     - visit_rsp_t
     - register image and VISIT_DATA completion, from registers through
       logic
   * - ``o_evt``, ``o_sts_ecc``
     - out
     - evt_t, logic
     - VISIT_ECC and the STATUS bit 26 pulse, in B+18

``alb_regs_cfg`` adds VISIT_CFG (0x0FC). Its copies of the estimator
configuration (EST_K included), the quantizer edges, the P-state table and
the trim factors moved to ``alb_regs_cfg_tables``, which also makes the
table order check. The commit strobe and the refusal stay in
``alb_regs_cfg``. STATUS_MASK becomes 0x07FF_FFEF and ``N_EVT_SRC`` 13,
with ``i_evt[SRC_VISIT]`` from ``alb_visit``.

Patch table
-----------

``alb_policy_patch`` holds the two banks, the loader, the CRC check, the
sequencing of the tag check, the bank switch and the authentication state
(LOCK, AUTH_FLOOR, the authenticated flag and the AUTH_STATUS fields).
``alb_policy`` holds the lookup pipeline, the event merge, the engine
``u_auth`` and the samples of the strap and the fuse floor. The key goes
from the top-level port straight to the engine and never enters the patch
unit. The engine's version, CRC and tag inputs come straight from
PATCH_VERSION, PATCH_CRC and PATCH_TAG0 to PATCH_TAG7, which the register
file keeps still while ``o_tag_locked`` is high, so the unit keeps no copy
of them.

The check runs in the states of PATCH_STATUS (``state_r``) with a phase
``phase_r`` (``auth_phase_e``) inside state 1. A CRC-only check never
leaves the CRC phase, so with the strap low and LOCK clear every register
of the released unit moves as before and the new ones stay at their reset
values, apart from AUTH_FLOOR, which follows accepted writes, and
``key_valid_r``, which follows ``i_auth_key_valid``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Step of a check with the tag check
   * - A+1
     - ARM pulse; ``tag_check_r`` takes ``required``, the counter and the
       CRC restart, RESULT and PATCH_STATUS bits 5 and 6 clear
   * - A+2 to A+257
     - CRC read of bank words 0 to 255 on the inactive bank's port
   * - A+263
     - CRC result registered (shows in A+264); on a match the phase moves
       to WAIT and PATCH_STATUS stays in state 1 with bits 5 and 6 clear
   * - A+264
     - phase START
   * - A+265
     - ``o_engine_start``, unless a CANCEL or REVERT pulse falls in the same
       cycle; the engine copies the key
   * - A+266 to A+4959
     - phase TAG; engine reads are muxed onto the inactive bank's port
   * - A+4959
     - ``i_engine_done`` with ``i_engine_tag_ok`` and ``i_engine_key_ok``;
       the result, reason, count and AUTH_FAIL are registered (show in
       A+4960)
   * - B >= A+4961
     - switch at a period boundary, with the floor judged again in B

Bank port. The lookup owns the active bank. The inactive bank's port goes
to the loader outside a check, to the CRC read in the CRC phase and to the
engine in the TAG phase, so the three never meet. The engine's read data
is the inactive bank's read data, the same bus that feeds the CRC.

Requests. CANCEL and REVERT keep their released precedence over the check.
In the TAG phase they also pulse ``o_engine_drop``, and a pulse in A+4959
suppresses the result in the cycle of ``i_engine_done``. ``required`` is
the strap sample, LOCK, or the LOCK pulse of this cycle, so a LOCK acts in
W+1 for the ARM decision, the drop of a CRC-only check (``unsigned_drop``),
the lookup gate and the revert rule alike.

Floor. ``floor_ok`` compares PATCH_VERSION with AUTH_FLOOR, the fuse sample
and the value of a floor write in this cycle, in three 32-bit compares side
by side rather than through a maximum, so the check is one compare deep.
AUTH_FLOOR itself never falls: a switch raises it to a higher version, a
write to a higher value, and a write that arrives below a floor raised
since its access changes nothing.

Flag and lookup. ``flag_r`` is set by a switch of a check with the tag
check and cleared by every other switch and by a revert, so it reads as
AUTH_STATUS.AUTH directly. ``o_active`` to the lookup pipeline is
``active_r && (flag_r || !required)``, which also gates the bank read, so
no lookup reads an unauthenticated bank even between a LOCK and the next
boundary. The revert of the flag rule (``rom_force``) shares
``revert_now`` with REVERT, so both give one PATCH_REVERT, and it changes
no request state.

Events. AUTH_FAIL is the fifth kind of the POLICY event merge, after
PATCH_REVERT, with its own pending register, and its STATUS bit pulses as
it is stamped (``o_sts_auth_fail``).

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Reset
     - Meaning
   * - ``phase_r``
     - CRC
     - phase of a check with the tag check
   * - ``tag_check_r``
     - 0
     - the check of the latest ARM includes the tag check
   * - ``flag_r``
     - 0
     - authenticated flag of the bank in use
   * - ``lock_r``
     - 0
     - AUTH_CTRL.LOCK
   * - ``floor_r``
     - 0
     - AUTH_FLOOR
   * - ``result_r``, ``reason_r``
     - 0
     - RESULT and REASON of AUTH_STATUS
   * - ``fail_count_r``
     - 0
     - FAIL_COUNT, saturating at 255
   * - ``key_valid_r``
     - 0
     - ``i_auth_key_valid`` of the cycle before, for KEY_VALID

Strap and fuse samples. ``alb_policy`` registers ``i_auth_required`` and
``i_auth_floor`` once each (``auth_required_r``, ``auth_floor_fuse_r``) and
hands only the samples to the patch unit. AUTH_STATUS.REQUIRED, the ARM
decision, the flag rules and ``floor_ok`` therefore all see the pin of the
cycle before, and the strap reaches ``o_prdata`` only through its register.
The two flops load in every cycle, reset included, and have no reset,
because a reset value of not required would let an ARM in the first cycle
after reset start a CRC-only check.

The unit's own assertions check the start and result cycles, that
a switch with authentication required follows a tag pass at or above the
floor, that no lookup with authentication required reads a bank without
the flag, that AUTH_FLOOR never falls and that the engine reads only while
busy on held inputs. The formal proofs document describes the proof of
the same rules ("Patch table").

Authentication engine
---------------------

``alb_auth`` computes the HMAC-SHA-256 tag of a patch table and compares
it with PATCH_TAG0..7. HMAC follows The Keyed-Hash Message Authentication
Code (HMAC), section 4, and the compression follows the Secure Hash
Standard, section 6.2. It sits in ``alb_policy`` as ``u_auth`` beside the
patch unit, which starts and drops it, holds its version, CRC and tag
inputs and lends it the bank port of the inactive bank. The engine is a
sequencer around one compression core, ``alb_auth_sha``.

Compression core. The core does one round per cycle. We form h + K[t] +
W[t] of the next round one cycle ahead in ``ahead_r``, from g (which
becomes h) or from H7 of the chaining source in the load cycle. A round
then adds ``ahead_r``, Sigma1(e) and Ch(e,f,g), plus d for the new e and
Sigma0(a) and Maj(a,b,c) for the new a. Each of the two sums is one
carry-save tree and one 32-bit carry-propagate add. The message schedule
rolls through the 16-word ``window_r``. In every shift the new top word is
sigma1 of word 14 plus ``schedule_sum_r``, which holds word 9, word 0 and
sigma0 of word 1. We form that sum one shift ahead from words 10, 2 and 1
with one carry-save step and one add. This is exact because a group load
writes only words 12 to 15, and it leaves one add in each schedule cycle.
The round constants are a case table indexed by ``index_r``. The chaining
update takes its own cycle with eight adds in parallel.

A compression takes 66 slots:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Slot
     - Step
   * - 0
     - working variables load from the chaining source, ``ahead_r`` takes
       round 0
   * - 1 to 64
     - rounds 0 to 63
   * - 65
     - chaining update into ``chain_r``
   * - 0 to 63
     - the window shifts (W[t+1] is at the bottom during round t)
   * - 50, 54, 58, 62
     - bank read of the next block's word q = 0 to 3 (table blocks only)
   * - 51, 55, 59, 63
     - message words 4q to 4q+3 of the next block replace the top four
       window words

From slot 48 on the schedule words that a shift produces are never used,
so the next block enters the window there. After slot 63 the window holds
that block's words 0 to 15 in order, and it stands still in slots 64 and
65, so the next load finds them with no gap.

Message blocks. The hash reads 69 blocks. The chaining source is the
initial hash value for blocks 0 and 67 and ``chain_r`` for the others.
Block 67 therefore leaves ``chain_r`` untouched until its chaining update,
which keeps the inner digest there for block 68 to read.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Block
     - Words
   * - 0
     - key XOR 0x36 bytes, formed from ``key_r`` as it enters the window
   * - 1
     - header: 0x414C4254, PATCH_VERSION, PATCH_CRC, 13 zero words
   * - 2 to 65
     - table block b = n - 2, bank words 4b to 4b+3; message word 4q+k is
       bits 32k+31:32k of bank word 4b+q with its bytes reversed
   * - 66
     - inner padding: 0x80000000, 14 zero words, 33,792
   * - 67
     - key XOR 0x5C bytes
   * - 68
     - inner digest from ``chain_r``, 0x80000000, 6 zero words, 768

Schedule. Engine cycle 0 carries the start pulse, in which ``key_r`` copies
``i_key`` and ``key_ok_r`` samples ``i_key_valid``. Cycles 1 to 16 preload
block 0 into the window with slots 48 to 63. Slot s of compression n (n = 0
to 68) falls in engine cycle 17 + 66n + s, so the last chaining update is
in cycle 4570. The tag is compared in cycle 4571 and the result registered,
and the engine then waits with its datapath cleared until ``o_done`` in
cycle 4694.

Bank reads. Compression n (1 to 64) reads bank word 4(n-1)+q in cycle
17 + 66n + 50 + 4q, so the reads run in ascending address order from cycle
133 to cycle 4303, one read for each of the 256 words. The read data is
used in the cycle it arrives, so the engine keeps no copy of a bank word.

Cleared registers. The registers below hold key material, the chaining
value, the working variables, the schedule or the computed tag. Every one
is cleared by reset, by a drop and in every cycle from engine cycle 4571
to 4694, so each reads zero from the cycle after ``o_done``, after a drop
and after reset. Names are relative to ``alb_auth`` (``u_policy.u_auth`` at
the top level).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Register
     - Bits
     - Contents
   * - ``key_r``
     - 256
     - key copied at start
   * - ``u_sha.chain_r``
     - 256
     - chaining value, inner digest, computed tag
   * - ``u_sha.a_r`` to ``u_sha.h_r``
     - 8 x 32
     - working variables
   * - ``u_sha.ahead_r``
     - 32
     - h + K[t] + W[t] of the next round
   * - ``u_sha.window_r``
     - 16 x 32
     - message schedule and the padded key blocks
   * - ``u_sha.schedule_sum_r``
     - 32
     - part of the next schedule word

``tag_ok_r`` and ``key_ok_r`` hold the two result bits from the compare
to ``o_done`` and are cleared with it and by a drop. ``o_done``,
``o_tag_ok`` and ``o_key_ok`` are gated by ``i_drop`` in the done cycle,
because a drop in cycle 4694 must still suppress the result.

Area. The engine has 1,376 flops, of which 1,344 are the registers in the
table above. We keep no padded key, no message buffer and no digest
buffer:

- the key XOR ipad and opad words are formed as they enter the window;
- a bank word is read once, in the cycle before its four words enter the
  window, and used as it arrives;
- a block enters the top of the schedule window as the previous block's
  last rounds free it, so one 512-bit window serves both;
- the inner digest waits in ``chain_r`` while block 67 chains from the
  initial hash value.

The unit synthesized alone at the ASAP7 slow corner and 2.5 ns gives 6,880
cells and 990.9 um2, with 40% of the area in flops. The slowest paths are
the round adds into ``a_r`` and ``e_r``, with 63 ps of setup slack. The
schedule paths into ``window_r`` and ``schedule_sum_r`` have 290 ps.
``i_drop`` clears about 1,350 flops in the cycle it arrives, so it has a
wide fanout, with 300 ps of slack from an input delay of 30% of the period.

Authentication registers
------------------------

``alb_regs_auth`` holds PATCH_VERSION and PATCH_TAG0 to PATCH_TAG7 in
flops, decodes 0x320 to 0x32C and 0x340 to 0x35C and forms their read
data. ``alb_regs`` hands it the decode index, the write bit and
``i_pprot[1]`` in the setup cycle and the registered access in the
completing cycle, in the same way as ``alb_regs_cfg``.

* Errors. A write of AUTH_STATUS and a non-secure write of AUTH_CTRL or
  AUTH_FLOOR are decode errors, found in the setup cycle. An AUTH_FLOOR
  value below ``i_auth_floor`` and a write under ``i_tag_locked`` are
  judged in the completing cycle, like the patch lock. The PATCH_CRC case
  sits in ``lock_error`` of ``alb_regs``, beside the PATCH_DATA lock.
* Requests. The LOCK pulse and the floor write (with the value after byte
  strobes) leave from flops in the cycle after the access, like the
  PATCH_CTRL pulses. We keep them registered because ``o_tag_locked`` of
  the patch unit depends on the LOCK pulse, and a pulse taken from the
  completing cycle would close a loop through the PSLVERR logic.
* State. LOCK, AUTH_FLOOR and the status fields have one owner, the patch
  unit. AUTH_CTRL, AUTH_FLOOR and AUTH_STATUS read its ``o_auth_status``
  and ``o_auth_floor``, and the register file keeps no copy.
* STATUS bit 27 comes from ``o_sts_auth_fail`` of ``alb_policy`` through
  ``i_sts_set``, and STATUS_MASK becomes 0x0FFF_FFEF.

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port of ``alb_regs``
     - Dir
     - Type
     - Meaning and cycle
   * - ``o_patch_version``
     - out
     - auth_version_t
     - PATCH_VERSION, from the cycle after a write
   * - ``o_patch_tag``
     - out
     - auth_tag_t
     - PATCH_TAG7 to PATCH_TAG0, PATCH_TAG0 in bits 255:224
   * - ``o_auth_lock_set``
     - out
     - logic
     - accepted secure write of LOCK = 1, pulse in W+1
   * - ``o_auth_floor_we``, ``o_auth_floor_wdata``
     - out
     - logic, auth_version_t
     - accepted secure AUTH_FLOOR write and its value, pulse in W+1
   * - ``i_auth_floor``
     - in
     - auth_version_t
     - AUTH_FLOOR of the patch unit
   * - ``i_tag_locked``
     - in
     - logic
     - PATCH_CRC, PATCH_VERSION and PATCH_TAGk writes give PSLVERR
   * - ``i_auth_status``
     - in
     - auth_status_t
     - LOCK, the strap sample and the result fields of AUTH_STATUS

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Implementation
   * - policy ROM
     - 4,096 x 6
     - generated constant table
   * - patch banks
     - 2 x 256 x 128
     - two alb_ram_sp, fakeram_256x128
   * - event FIFO
     - 128 x 64
     - alb_ram_sp, fakeram7_128x64
   * - visit counts
     - 2 x 4,096 x 39
     - four alb_ram_sp, fakeram7_2048x39
   * - visit epoch fields
     - 2 x 291
     - flops
   * - window counters and snapshot bank
     - 2 x 32 x 16
     - flops
   * - boxcar block sums and BX
     - 10 x 24 + 27
     - flops
   * - estimator configuration snapshot
     - 36 x 16 + 72
     - flops
   * - hint counters
     - 11 x 49
     - flops
   * - hint schedule vector
     - 64
     - flops (61 used)
   * - requested trims, clean counts, trim temperatures
     - 14 x (4 + 8 + 12)
     - flops
   * - trims in force
     - 14 x 4
     - flops
   * - trim counters
     - 4 x 49
     - flops
   * - trim correction: latch and results
     - 14 x (4 + 8 + 16 + 16 + 20 + 16) + 14 x 33
     - flops

The event FIFO's RAM has one port for the writer and for the head record
that EVT_LO returns. The head sits in a register, or in the RAM's read
register after a fetch. A pop that leaves an older record in the RAM
fetches it in the next cycle, and the writer holds in that cycle. EVT_LO
reads are at least two cycles apart, so the head is always there for the
next one and no read waits, and which cycles can write depends on pops
alone.
