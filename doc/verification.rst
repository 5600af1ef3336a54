Top-level verification plan
===========================

The top-level testbench ``dv/tb/tb_top.sv`` drives one ``alb_pcu`` with
behavioural plants (regulator, FLL, thermal sensor) and compares it every
cycle with the C++ transaction-level model in ``dv/model``, which is written
from the interface specification alone. The model is stepped through DPI-C
with the inputs of each cycle and predicts the outputs of the next one. The
sequencer is the one unit it does not model: its regulator and FLL
handshakes are taken as observed, and the testbench checks them against
invariants instead.

Tests are listed in ``dv/tb/tests.list`` and run in both simulators on fixed
seeds. Every test ends with a sweep of the status, live, patch, telemetry
drop and event count registers and all 24 histogram bins, so those reads are
compared in every run.

Checks
------

Each cycle the testbench compares with the model:

- ``o_cmd_valid``, ``o_cmd_pstate``, ``o_cmd_reason``, ``o_cmd_emerg``,
  ``o_issue_throttle``, the droop outputs, ``o_therm_req``,
  ``o_budget_ready``, ``o_tel_valid`` and ``o_irq``;
- every field of a valid telemetry record;
- ``o_pslverr`` of every access, and the read data of every register the
  model predicts (all but the sequencer busy bit of LIVE, and the cap
  ceiling field of LIVE from B to B+16 of a cap tick, where the
  specification leaves its update cycle open);
- EVT_COUNT, whenever no sequencer record can be in the FIFO;
- each popped event record (code, data, low timestamp byte, and the high
  word in the following EVT_HI read). Sequencer records (0x40 to 0x44) are
  not predicted and are skipped.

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
  cycles.

The sequencer's table copy in the testbench follows the adoption rule: a
committed table becomes the reference only after the sequencer has been idle
and then either a VID request, a ratio raise or the lock of the adoption's
ratio drop is seen, or 3,000 cycles have passed.

A failure prints the case (cycle, offset from the last boundary, test phase,
the stimulus pins, the command, settled state, rail and ratios, expected and
seen) before ``$error``, because the simulator may stop at the first error.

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
       in which its wait times out. Before, the raise completes with no
       LOCK_TMO. After, LOCK_TMO is stamped and the late lock is ignored. In
       the timeout cycle itself only the absence of drops and the source
       order are checked.
   * - adopt_at_timeout
     - The lock of a table adoption's ratio drop one cycle before, in and
       after the cycle in which its wait times out, with the same checks
       as lock_at_timeout for LOCK_TMO and TABLE_ADOPT.
   * - redirect_at_done
     - A current limit that lowers the command from two cycles before to
       three after the cycle in which a raise completes. Every change of
       ``o_settled_pstate`` must have its DVFS_DONE record with the new
       P-state, and no drop may be counted.
   * - parity_fallback
     - A patch with parity faults switched on a boundary, a patch with a bad
       CRC (fallback), a revert, a cancelled check and a good patch, with
       PATCH_STATUS polled throughout.
   * - quant_hyst
     - Fixed activity that moves U10 inside and across the first two
       utilization edges and their hysteresis, with temperature and budget
       moving across theirs. U10 is printed per step.
   * - evt_burst, evt_epoch
     - A sync every cycle, a droop level change every cycle and a limit
       rising every cycle for 300 cycles, twice, with the sequencer held
       still so that the FIFO count stays predictable. The FIFO must be full, the
       drop counter non-zero and EVT_OVF set. The log is then drained with
       every record, the OVERFLOW records and the counts compared. evt_epoch
       starts the global time below a 2^40 boundary.
   * - stale_sensor
     - A thermal sensor silent for four periods under a QoS floor of P8, so
       the STALE limit must become active and lower the command.
   * - est_commit
     - Weights and EWMA shifts committed by a restarting sync in the cycle
       before, in and after the first cycle of a window. A window must use
       the configuration visible in the first cycle of the next one.
   * - resync
     - Syncs on a full boundary, on a plain grid step, in B+1 to B+15, in
       B+16 and off the grid.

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
       dr5_emerg_raise (DROOP, ILIM), limits_rare (THROTTLE, PEAK),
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

Decisions where the specification is open
-----------------------------------------

- A sticky STATUS bit shows in the cycle after the event that sets it is
  stamped (for THERM_LOST, in the cycle after it is set, that is two cycles
  after the replacing request). A W1C in the stamp cycle therefore meets the
  set, and the bit stays set.
- A PERIOD write is judged on bits 6:0 after byte strobes. Upper bits are
  ignored.
- With CAP_CFG.EN clear the cap state holds and the LIVE ceiling reads 15.
- The OVERFLOW record waits while any pending queue holds two entries after
  the cycle's new events are queued.
- REDIRECT is taken to be stamped in the cycle after the lowered command
  first shows, the same step as from a lock timeout to LOCK_TMO.
  lock_tmo_redirect checks that cycle.
- A lock with the current tag in the cycle in which its wait times out is
  not given an outcome. lock_at_timeout checks only that nothing is lost in
  that case.
- Whether a saturated histogram bin that keeps counting sets
  STATUS.HIST_OVF again after a W1C is not stated. The model sets it again
  on the next count. sat_hist_w1c compares the design with the model there.

Coverage
--------

``make coverage`` builds every testbench and the harness with line, branch
and user coverage, runs every test, merges the data and reports the RTL
under ``rtl/`` (the behavioural RAM models excluded, because the macros are
black boxes in synthesis). The last run measured 97.7% of lines (347 of 355
points, 16 excluded) and 98.5% of branches (461 of 468), against a target
of 90% on each. Every exclusion is listed with its reason in
``dv/coverage/exclusions.txt``. The report, with the hit count of every
cover point above, is written to ``build/coverage/report.txt``.
