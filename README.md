# Albufeira-PCU

Albufeira-PCU is the power control unit of one tensor cluster of an
inference accelerator. One instance runs per cluster on the shared 400 MHz
reference clock. It answers rail droop at a fixed latency, decides a
P-state on a fixed schedule from a policy table, a power cap and hard
limits, and sequences the regulator, the FLL, the clock gate and retention
so that frequency never runs ahead of voltage.

This tree is release 1.3 (VERSION register 0x00010300) with two changes
that are not yet a release. Per-state visit counters for policy retraining
are added, off after reset. The cap law of release 1.3, a PI loop with a
dithered fractional ceiling, is replaced by a predicted-power law: the
estimator keeps a table of the power that the cluster would draw at every
P-state, and the cap controller sets its P-state ceiling from that table,
with a correction that integrates the error of the prediction. The ceiling
pattern of CAP_CFG.MOD and BAND is gone with the old law. Vmin trim is off
after reset, and the 100 us boxcar of the estimated power is readable in
POWER_BOX. The new law has been measured in the top-level tests and in the
closed-loop sweep of the model. Of the harness cap lines only
cap_step_p4_hints has a recorded run with it, and it misses the cap
target. What is open is listed in `doc/known_issues.rst`.

```
            i_margin_code  i_event_inc   i_therm_*   i_budget_*   APB4
                 |             |             |            |          |
            +----v----+   +----v----+        |      +-----v----+ +---v-----+
            | droop   |   | est     |        |      | btport   | | regs    |
            | 2/3 cyc |   | MAC,PWL |        |      | mailbox, | | config, |
            +--+---+--+   | EWMAs,  |        |      | telemetry| | events, |
   o_droop_*<--+   |      | PP table|        |      +-----+----+ | hist    |
                   |      +----+----+        |            |      +----+----+
   i_gtime,   +----v----+ +----v----+  +-----v----+       |           |
   i_gsync -->| sched   | | quant   |->| policy   |       |   active config
              | B..B+16 | +---------+  | ROM+patch|       |           |
              +----+----+              +-----+----+       |           |
                   | slots  +---------+      |            |           |
                   +------->| cap     |------+            |           |
                            | PP pair,|      |            |           |
                            | n, corr |      |            |           |
                            +----+----+      |            |           |
   i_pwr_brake -> sync --------->+-----------v------------v--+        |
   i_reg_ilim ------------------>| arb: limits, command reg  |<-------+
                                 +-------------+-------------+
                                               | cmd, cmd_next
                                        +------v------+
                                        | dvfs        |--> o_reg_*, o_fll_*,
                                        | V/F/gate/ret|    o_clk_gate, o_retain
                                        +-------------+
   i_issue_hint --> +-----------+
                    | hint      |--> o_pre_stretch
   droop level, --->| window,   |
   P-state, gate    | allowance |
                    +-----------+
   margin codes     +-----------+
   (droop input --->| trim      |--> trims per P-state to dvfs (trimmed
   register), cap   | clean time|    VIDs, trim moves) and to est (V^2 and
   tick, windows    | rise, fall|    leakage factors of the lowered rail)
                    +-----------+
   policy index,    +-----------+
   B..B+15, patch ->| visit     |--> counts per policy state in two banks
   state, i_gtime   | 2 x 2     |    of SECDED-coded RAM (live and held),
                    | macros    |    read through the visit registers
                    +-----------+
```

## Features

- Droop responder: four 32-bit margin codes, per-sensor thresholds for
  three levels with a guard set during voltage transitions, clock-stretch
  request exactly 2 cycles and issue throttle exactly 3 cycles after a
  crossing, release by hysteresis and hold count one level at a time.
- Decision schedule on a 2.5 us grid aligned to a global sync: PERIOD of
  2.5 to 160 us, a fixed 10 us cap tick, every command exactly 16 cycles
  after its boundary.
- Activity power estimator: 32 window counters, one pipelined 16x16 MAC,
  V squared scaling, a 16-segment leakage PWL, EWMAs at 10 us, 100 us and
  1 ms, and a table of the power predicted at every P-state from the
  activity per core cycle, formed at every window end and moved in one
  cycle.
- Quantizer with hysteresis, 4,096-entry generated policy ROM with parity,
  two APB-loaded patch banks with a CRC-32 check and a switch at a period
  boundary, safe fallback.
- Cap controller on the predicted power: the two P-states whose predicted
  powers enclose the budget and a run of n upper ticks in every ten, so the
  ceiling pattern repeats every 100 us. A correction integrates the error of
  the prediction against the measured power over the same 100 us boxcar
  windows (PPB against P100B, which POWER_BOX shows), so it needs no hold
  when a limit, the QoS floor or the policy sets the command. Until the
  first table after reset or a table adoption the ceiling is P15.
  CAP_STATE, CAP_CORR and PRED show the pattern, the correction and the
  table.
- Eight hard limits (brake, trip, droop level 3, current limit, thermal
  throttle, peak power, Vmax, stale sensor) that always win, with reason
  codes and a single-writer command register.
- DVFS sequencer with a settled-VID lower bound, tags, redirect of a
  transition in flight, table adoption, a brake fast path and a safe boot,
  every request, step and event at a cycle that the specification gives.
- APB4 registers with shadowed configuration committed on request at a
  period boundary, a 128-record timestamped event log whose overflow
  behaviour is exact to the cycle, and 48-bit residency histograms.
- Budget borrowing: two link ports to the west and east neighbours carry a
  request and grant exchange in the last 66 cycles before each cap tick. A
  capped instance borrows budget that an idle neighbour leaves unused for
  exactly one 10 us lease, and its effective budget (allocation less lent
  plus borrowed) replaces the allocation in the decision path. The sum of
  effective budgets never exceeds the sum handed out, except in two
  bounded cases (a lender reset, an allocation cut below the amount lent).
  Linked instances must run the same PERIOD.
- Issue hints: the tensor engine holds a level hint (lead, step size) while
  a large step is pending. Every cycle is judged, and a taken hint raises
  `o_pre_stretch` from PRE cycles before the issue cycle to HOLD cycles
  after it through a 64-bit schedule vector. A 400-cycle allowance bounds
  the stretched cycles, eleven 48-bit counters show what happened to the
  hints, and a flood of clipped hints logs one HINT_CLIP record. Nothing
  flows from it into the droop responder.
- Vmin trim: a trim unit counts ones in the margin codes beside the droop
  responder, keeps a clean-time count per active P-state in 1 us windows,
  raises a state's trim by one VID step at a cap tick after TRIM_CLEAN
  clean windows, lowers it when a window's smallest headroom is negative,
  and backs it off or clears it at once at a droop entry, with a hold-off.
  The sequencer keeps the trim in force per state, requests the trimmed
  VID, moves the rail by trim moves (never downward at droop level 1 or
  above) and holds frequency to the ratio the trimmed table allows at the
  settled VID. The estimator scales V squared exactly and leakage by a
  ratio per step for the trim in force. Temperature band, stale sensor,
  table adoption and hint changes clear the trims; four 48-bit counters
  and a TRIM_BACKOFF record show what happened.
- Visit counters: with VISIT_EN set, every period boundary whose decision
  completes adds one to a 32-bit saturating count at the policy index it
  looked up, in the live one of two banks of 4,096 entries (two 2048 x 39
  one-port macros each, with a SECDED code per entry). A swap at a period
  boundary hands the live bank to the readout once its last increment has
  written back, software reads it entry by entry through VISIT_ADDR and
  VISIT_DATA with the next entry fetched ahead, and CLEAR sweeps it. Each
  epoch keeps its counted and missed visits, the times of its first and
  last visit, the policy table at its start and its changes, saturating
  increments and corrected and uncorrected errors. Both banks are swept
  after reset, and nothing of it reaches the decision path.

## Layout

| Folder | Content |
|---|---|
| rtl/ | SystemVerilog, one folder per unit; `alb_pcu_sim.f` (simulation, with macro models) and `alb_pcu_syn.f` (synthesis) |
| sw/include/ | `alb_pcu_regs.h`, the register header |
| doc/ | specification (`interface.rst`), microarchitecture, design review, verification plan, known issues |
| dv/ | unit testbenches, the top-level testbench, the C++ model, the four-instance harness |
| syn/ | constraints and layout settings |
| scripts/ | the policy ROM generator and helper scripts |
| tools/ | everything that names the team's tools; see `tools/README.rst` |

## Building and testing

The test command is `make test`, which makes the CI runs of every manifest
under both simulators (the harness under Verilator only). A single test
runs with `make test TESTS=e2e`. CI runs `bash .ci/run`, which installs
what it needs and runs `make lint`, `make elab`, `make formal`, `make
mutants`, `make coverage` and `make test`, and prints the wall-clock and
processor time of each target and the processor time of all of them. In
CI the coverage target makes every run of the CI set once, and `make test
REUSE_COVERAGE=1` reports those runs, so no test runs twice.

CI runs every unit test, the tb_top lines but for a few long or extra
ones, and the harness tests of the released targets, the corner cases and
two of the borrowing figures below, plus the harness visit readout. `make
release` runs what CI leaves out: the cap step campaign, the energy and
launch-count runs, the released targets with hints or trims on, the
harness runs with the whole event log compared, the borrowing protocol,
B-1, long-link and random harness runs, tb_top b16_2000, hint_flood and
five long cap lines, the proof job that shows the known counterexample of
linked instances with different PERIODs, six
extra seeds of tb_top lines, the other simulator's runs of most tb_top
lines, and the Verilator runs of testbenches that CI already runs without
the formal checks bound in. A mark at the end of a manifest line
says which of its runs wait for the release. The list, the marks and the
date each set was last run are in `doc/verification.rst`, "CI and release
runs". `make release`, `make synth`, `make pnr` and `make sweep` (a
closed-loop run of the C++ model against the harness plants over about
325 budgets at each of the QoS floors P2, P3 and P4) run outside CI,
before a release. The sweep also runs the double-precision model of the cap law.

## Measured results

The targets are the customer's figures. Each result names the test and the
make target that runs it now. The target figures are from the `.ci/run` of
release 1.3, when every manifest line ran in CI, except where a row says
otherwise. The tests of the released targets that CI runs passed again in
a `.ci/run` of this tree before the predicted-power law was merged. Every
figure below is from before that merge, except the figures of the cap row
that are marked as of the new law.

| Target | Result | Measured by |
|---|---|---|
| Level-1 and level-2 droop response exactly 2 and 3 cycles after every crossing, under any other traffic | 14,400 crossings on four instances, every one at 2 and 3 cycles; with hints on, 14,320, 38 of them inside a pre-stretch; with trims on and in force, 5,773 (246 trim rises) | harness droop_latency, `make test`; droop_latency_hints, droop_latency_trim, `make release` |
| Every command exactly 16 cycles after its boundary over 2,000 consecutive shortest periods with APB, patch and budget traffic | 8,004 commands on four instances at PERIOD 1, all at B+16 and all equal to the reference model's, with 2,664 patch switches and 33,238 budget updates running; the same with hints on, and with trims on (282 rises, 116 trim moves) | harness b16_shortest, `make test`; b16_shortest_hints, b16_shortest_trim, `make release` |
| 100 us average power within 3% of budget from 300 us after a load or budget step, no oscillation wider than one P-state | New law, model in closed loop with the harness plants: every sliding 100 us window of 979 budgets at floors P2, P3 and P4 within 3% (worst 1.89%, 1.56% and 1.46%), command span one P-state; 64 runs with a limit, the floor or the proposal holding the command before a step within 1.12%, and 48 load steps within 1.61%. New law in the design: the twelve tb_top pred lines pass against the model, with the estimator's 100 us boxcar within 0.04% of the budget from 300 us after each step under a load that scales with the clock. Missed with the new law: harness cap_step_p4_hints, 3.39% with a span of two P-states; with a tenth of the events not following the clock the sweep finds 6, 4 and 2 budgets over 3% at floors P2, P3 and P4, of 48 each (worst 4.69%). The other harness cap lines were last measured under the dithered law, and no run of them with the new one is recorded. See `doc/known_issues.rst` | `make sweep`, with `--cases=holds`, `--cases=load` and `--fixed-share=0.1 --budgets=48`; tb_top pred_c1_cut_raise to pred_regs, `make test`; harness cap_step_p4_hints, `make release` |
| Estimator bit-exact to the fixed-point model and within 0.5% of the double-precision one | 27,960 reads bit-exact, worst 0.232%, 0.173% with hints on, 0.232% with trims on (5,143 windows with corrected factors) | harness est_accuracy, `make test`; est_accuracy_hints, est_accuracy_trim, `make release` |
| With borrowing: 100 us average within 3% of the effective budget from 300 us, no oscillation wider than one P-state | under the dithered law, with no recorded run under the new one: worst 1.50% with the need above A + R, 1.26% in the B-1 case (need between A and A + R), 0.52% and 0.53% over long links, span one P-state | harness borrow_cap_target, borrow_b1_settled, `make test`; borrow_latency4, borrow_latency2, `make release` |
| With borrowing: sum of effective budgets at most the sum handed out, outside the two bounded cases | 18,083 decision boundaries checked over the harness tests with the chain joined, no excess outside the bounded cases | harness conservation check in every harness test, `make test` |

Issue hints and Vmin trim have no target of their own. On one seed of
1,000 us with a launch behind every hint, 17 of 117 droop entries at
launches found the clock already stretched with hints on, and 120 entries
at launches occurred with hints off (harness hint_launch_on and
hint_launch_off, `make release`). With trims on, the plant's energy over 4,000 us of a
phased load fell by 5.3% over four instances and by 8.5% and 7.3% on the
two uncapped ones, with mean trims of 2.9 to 3.7 VID steps (harness
trim_energy_on and trim_energy_off, `make release`). The harness plant's
margin monitors give the table VIDs a guard band of 10 steps; PRE, HOLD
and the trim configuration were not tuned.

The visit counters have no target of their own either. In harness
visit_counts (`make test`) every instance counted 599 visits over 1,500 us
of phased load at PERIOD 1, and after a swap all 4,096 entries of each held
bank matched the model's counts, with no PSLVERR. The four instances
visited 21, 33, 38 and 63 distinct policy states.

In every harness test each instance runs beside its own copy of the C++
transaction-level model, which predicts every command, telemetry record,
APB response, sequencer request and step, link message, pre-stretch cycle,
trim and event record to the cycle; the tests above compared them with no
mismatch. The four instances are joined in a chain through their link
ports, with 0 to 4 extra register stages on every link.

Other checks:

| Check | Result | Make target |
|---|---|---|
| Unit, top-level and harness tests of the CI set | 262 runs, all passed in the coverage run of this tree, reg_reset, model_selftest and pred_clamps in reruns after their fixes (no known failure is in the CI set) | `make test` |
| Lint (Verilator -Wall, slang) | no warning | `make lint` |
| Elaboration rules (no latch, loop, undriven or multiply driven net) | pass | `make elab` |
| Formal proofs of arbiter, event log, sequencer with trims, scheduler, droop responder, two borrowing units back to back, the hint unit at a reduced size, the Vmin trim unit and the visit counters at 16 entries | 20 jobs pass; the trim unit proof is unbounded, the sequencer proof with free trims closes by k-induction at depth 3 and the visit proof at depth 24; depths in `doc/formal.rst`. The expected counterexample of linked instances with different PERIODs is a job of `make release` | `make formal` |
| Line and branch coverage of the RTL | 98.5% of lines, 99.0% of branches (target 90%), 100 of 100 cover points hit, from tb_top and the unit tests alone; alb_cap 100% of lines and branches, alb_est_pred 97.6% and 97.9%. The uncovered lines are mostly `return` statements of constant-table functions that the simulator does not count | `make coverage` |
| Mutation check, 72 one-line faults | 61 killed, 9 proved equivalent, 2 waived (reasons in `doc/mutants.rst`); the estimator and cap rows on this tree, the others in the last run before the predicted-power law | `make mutants` |
| Full-size synthesis at the ASAP7 slow corner, 2.5 ns | 97,135 cells; no negative setup slack in the timing report (worst +6.8 ps) and +13 ps by the synthesis layout estimate; netlist equal to the RTL | `make synth` |
| Layout of the units, WC and BC | alb_visit with its four macros, alb_est, alb_regs and alb_cap from the RTL before the predicted-power law, whose merge changed alb_est, alb_regs and alb_cap again and added a port to alb_dvfs: every net routed, no router DRC violation, no negative setup or hold slack (worst setup +116.9 ps, worst hold +10.8 ps), each routed netlist equal to its RTL. The other ten units have the RTL of release 1.3 and its figures | `make pnr` (unit step, four units) |
| Gate-level simulation of the synthesized netlist | e2e and the start-from-X reset check pass | `make pnr` (gate-level step) |

alb_pcu synthesizes to about 97,000 cells, which is over the 40,000 cells up
to which a block is laid out whole, so `make pnr` lays out each of the
fourteen units from one configuration (`syn/config.mk`) and one SDC
(`syn/constraints.sdc`). Results are in `doc/implementation.rst` and the
tools in `tools/README.rst`. `make release`, `make synth`, `make pnr` and
`make sweep` run outside CI. The last `.ci/run` on a fresh clone took 601 s
(10 minutes) on eight cores and 4,365 processor seconds. The figures are in
`doc/verification.rst`, "CI time".

Known issues are listed in `doc/known_issues.rst`.
