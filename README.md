# Albufeira-PCU

Albufeira-PCU is the power control unit of one tensor cluster of an
inference accelerator. One instance runs per cluster on the shared 400 MHz
reference clock. It answers rail droop at a fixed latency, decides a
P-state on a fixed schedule from a policy table, a power cap and hard
limits, and sequences the regulator, the FLL, the clock gate and retention
so that frequency never runs ahead of voltage.

This tree carries release 1.5 (VERSION register 0x00010500), release 1.4
with authenticated patch tables and a cap law that learns from working
windows only, with five mends on top: a cap law that also learns loads
that stretch or briefly idle every window, EWMAs whose time constants are
10 us, 100 us and 1 ms, a boot that moves the rail only after the lock of
a second request of P0's ratio, a brake that holds a ratio raise, and a
synthesis step that fails on negative setup slack. On top of these, the
cap law learns the activity per busy cycle and scales the table by the
busy share of the load, and a Vmin trim rises when the cap leaves its
state (or after ten cap ticks at it), so a trim never changes during a
visit and the table takes the requested trims. The activity now enters
once per group of ten windows (one cap tick period), a group at a state
that went stale loads that state's activity, and the cap integrates the
newest 10 us block's error of the prediction (EB) instead of the 100 us
boxcar difference. The estimator keeps a table of the power that the
cluster would draw at every P-state, and the cap controller sets its
P-state ceiling from that table, with a correction that integrates the
error of the prediction. The activity behind the table is kept per
P-state, so events that do not follow the core clock (memory-bound work)
are predicted at every state. Windows without any cycle of work pending,
the windows just before them and the window after them teach it nothing,
so an idle gap does not send the ceiling to P15, while a load whose queue
empties for part of every window is learned through its busy share. Until the first working window
after reset the table forms from ACT_INIT. Patch tables can be
authenticated by an HMAC-SHA-256 tag before they switch in (off while the
strap `i_auth_required` is low and AUTH_CTRL.LOCK is clear, so the
released behaviour holds by default). Visit counters and Vmin trim are off
after reset, and the 100 us boxcar of the estimated power is readable in
POWER_BOX. What is open is listed in `doc/known_issues.rst`.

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
              +----+----+              | HMAC tag |       |           |
                   |                   +-----+----+       |           |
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
  V squared scaling, a 16-segment leakage PWL, EWMAs (a shift and a 16-bit
  coefficient each) at 10 us, 100 us and
  1 ms, and a table of the power predicted at every P-state from the
  activity per core cycle, formed at every window end and moved in one
  cycle.
- Quantizer with hysteresis, 4,096-entry generated policy ROM with parity,
  two APB-loaded patch banks with a CRC-32 check and a switch at a period
  boundary, safe fallback.
- Cap controller on the predicted power: the two P-states whose predicted
  powers enclose the budget and a run of n upper ticks in every ten, so the
  ceiling pattern repeats every 100 us. The prediction takes an activity
  per busy cycle for every P-state, scaled by the busy share of the
  load's 10 us blocks, and learned only from windows with work pending in
  at least one cycle, five
  windows after they end and only if none of those is idle or holds the
  stretch of a launch (a stretched window with no stretch in the five
  windows before the one just ahead of it), and never from the window
  after an idle one. Such windows are summed per group of ten, one cap
  tick period, and a group of three or more windows of one state enters
  as one activity (sum of a times 400 over the sum of busy cycles, from a
  sequential divider), so a load that changes within 10 us is averaged
  over whole periods. A state that has not been visited for 20 cap ticks
  takes the activity of the nearest state that has, and the next group
  there loads its own. A correction integrates the block error EB, the
  newest 10 us block's sum of the corrected predictions (the terms of PPB,
  taken from the table of the latest cap tick) less its sum of measured
  power (the terms of P100B, which POWER_BOX shows), so a transient enters
  it once, and it needs no hold
  when a limit, the QoS floor or the policy sets the command. Until the
  first table after reset (formed from ACT_INIT in PRED_CFG) or a table
  adoption the ceiling is P15.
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
  clean windows when the cap leaves the state or has held it for ten
  ticks (under a CAP decision never above the trim of the state above
  plus one), lowers it when a window's smallest headroom is negative,
  and backs it off or clears it at once at a droop entry, with a hold-off.
  The sequencer keeps the trim in force per state, requests the trimmed
  VID, moves the rail by trim moves (never downward at droop level 1 or
  above) and holds frequency to the ratio the trimmed table allows at the
  settled VID. The estimator scales V squared exactly and leakage by a
  ratio per step for the trim in force, and its table of predicted
  powers for the requested trims. Temperature band, stale sensor,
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
- Authenticated patch tables: while the strap `i_auth_required` is high
  or AUTH_CTRL.LOCK is set, a patch bank switches in only after its CRC
  matches and an HMAC-SHA-256 tag over a 64-byte header (format, version,
  CRC) and the 4,096 table bytes equals PATCH_TAG0 to 7, with a version at
  or above the rollback floor (the larger of AUTH_FLOOR and the fuse input
  `i_auth_floor`). The key comes from a sideload port and never reaches
  APB. The engine (one SHA-256 round a cycle, 69 compressions) reads the
  inactive bank beside the CRC path, and the result shows exactly 4,960
  cycles after ARM. A failed check logs AUTH_FAIL with its reason (TAG,
  VERSION, KEY) and keeps the table in use. The bank in use carries an
  authenticated flag, and while authentication is required a bank without
  it is never looked up. Registers holding the key, hash state or computed
  tag are cleared at the end of a check, at a drop and at reset.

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

CI runs every unit test, most tb_top lines, and the harness tests of the
released targets, the corner cases, borrow_cap_target, borrow_b1_settled
and cap_step_p4_mem. `make release` runs what CI leaves out: the cap step
campaign, the energy and launch-count runs, the released targets with
hints, trims or the memory-bound profile on, b16_shortest_auth, the
harness visit readout, the harness runs with the whole event log
compared, the borrowing protocol, B-1, long-link and random harness runs,
tb_top b16_2000, hint_flood, the long cap lines and 34 other tb_top lines
outside the targets and corner cases, the proof job that shows the known
counterexample of linked instances with different PERIODs, extra seeds of
tb_top lines, the other simulator's runs of most tb_top lines, the
Verilator runs of seven pred lines (their checks run in CI under the other
simulator), and the Verilator runs of testbenches that CI already runs
without the formal checks bound in. A mark at the end of a manifest line
says which of its runs wait for the release. The list, the marks and the
date each set was last run are in `doc/verification.rst`, "CI and release
runs". `make release`, `make synth`, `make pnr` and `make sweep` (a
closed-loop run of the C++ model against the harness plants over about
325 budgets at each of the QoS floors P2, P3 and P4) and `make
capcases-suite` (the C++ model in closed loop on a counter stimulus: gaps
in every window, loads that alternate within 10 us, load steps) run
outside CI, before a release. Only the sweep runs the double-precision
model of the cap law.

## Measured results

The targets are the customer's figures. Each result names the test and the
make target that runs it. The cap, estimator and campaign figures are from
the harness lines under Verilator on the RTL of this tree (CI lines in its
`.ci/run`, the others in one run of every cap line), and the model
figures from `make sweep` and `make capcases-suite` on this tree. The
droop, schedule and borrowing figures are from release 1.4. A line
marked `make release` runs outside CI.

| Target | Result | Measured by |
|---|---|---|
| Level-1 and level-2 droop response exactly 2 and 3 cycles after every crossing, under any other traffic | 14,400 crossings on four instances, every one at 2 and 3 cycles; with hints on, 14,320, 38 of them inside a pre-stretch; with trims on and in force, 5,789 (245 trim rises) | harness droop_latency, `make test`; droop_latency_hints, droop_latency_trim, `make release` |
| Every command exactly 16 cycles after its boundary over 2,000 consecutive shortest periods with APB, patch and budget traffic | 8,004 commands on four instances at PERIOD 1, all at B+16 and all equal to the reference model's, with 2,664 patch switches and 33,455 budget updates running; the same with hints on, with trims on (258 rises, 161 trim moves), with the memory-bound profile, and with authentication required on all four instances and 1,032 authenticated loads (764 switched in, 159 refused for their tag, 109 for their version) | harness b16_shortest, `make test`; b16_shortest_hints, b16_shortest_trim, b16_shortest_mem, b16_shortest_auth, `make release` |
| 100 us average power within 3% of budget from 300 us after a load or budget step, no oscillation wider than one P-state | Worst 100 us average 1.05% (PERIOD 4) and 1.07% (PERIOD 64) from the budget, span one P-state; 2.36% with hints on and 1.33% with trims on; 0.68% with a 1 us gap in the load every 10 us. Twenty-one campaign lines at QoS floors P1 to P4, PERIOD 1, 4 and 64, with and without borrowing and with the memory-bound profile: every measured stretch within 3% (worst 1.44%), span one P-state; budgets between the powers at P1 and P2 are out of reach of any pattern of ten ticks, and only their span is required (see `doc/known_issues.rst`). With the memory-bound profile 0.49% (PERIOD 4) and 0.58% (PERIOD 64). With a load that stretches or briefly idles every window after a load step (issue hints about every 250 cycles, level-1 droops about every 330 cycles, or a 70 to 90 cycle gap without work pending in every window), 0.98%, 0.98% and 2.03%. On a counter load with POWER_1US as the measure: loads that alternate between two levels every five or two windows 0.50% to 0.90% (17.8%, 8.2% and a span of two P-states on the law before this tree), a load step at QoS floor P2 1.42% (4.11% before), the same with half of the events at a fixed rate 0.36%. With a gap of 100 to 150 cycles in every window after a step from 4 to 15 events a cycle, 2.75% and 2.55%. The target is missed with a gap of 200 to 260 cycles on two of three seeds (cap_step_p4_gapload, 4.30%, 3.69% and 2.92%, against 5.85%, 4.62% and 3.53% before) and with a gap of 300 to 360 cycles (cap_step_p4_gapload_long, 5.41% and 6.51%, span two P-states), listed in `doc/known_issues.rst`. With Vmin trims rising as fast as clean margins let them under a binding cap, every cap_trim_clean line at TRIM_CLEAN 2 and 50 meets the target (worst 2.78%). After idle gaps of 20 to 60 us, where no load holds for 300 us and the target does not apply, the largest 100 us average after a launch is 8.55% over the budget | harness cap_step_p4, cap_step_p64, cap_step_p4_mem, cap_step_p4_bubble, cap_step_p4_hintload, cap_step_p4_droopload, cap_step_p4_dipload, cap_step_p4_gapload_short, cap_step_p4_gapload (known failure), cap_step_p4_gapload_long (known failure), cap_step_p4_altload_p11, _p4 and _p12, cap_step_p4_stepload, cap_step_p4_stepload_share, cap_trim_clean50, cap_trim_clean2_b3627 and cap_idle_gap, `make test`; the other seeds, cap_step_p4_hints, cap_step_p4_trim, cap_step_p64_mem and the cap_campaign lines, `make release` |
| The same, with the C++ model in closed loop with the harness plants | On the 979-budget grid at floors P2, P3 and P4 none over 3% and no span over one P-state (worst 1.90%); with the harness's memory-bound profile 4 of 975 over 3% (worst 4.33%, see `doc/known_issues.rst`); 48 load steps within 1.47%, and within 2.50% with trims rising under clean margins; held loads with a 1 us gap every 10 us within 2.66% (2.92% with the gap across two windows); dip and gap loads within 1.96% and 2.09%. On a counter stimulus, loads that alternate every five windows or every one, two or five at random offsets meet 3% on every seed (worst 2.58%), with two-, three- and four-window periods at random offsets 4, 6 and 11 of 12 seeds miss (worst 4.72%), and gaps of 200 to 260 and 300 to 360 cycles in every window miss on 6 and 10 of 12 seeds (worst 4.25% and 7.01%; the second load's own 100 us average varies by up to 5.14% at a fixed P15) | `make sweep` with `--memory=1`, `--cases=load`, `--cases=bubble`, `--cases=dipload`, `--cases=gapload` and the trim options of `doc/verification.rst`; `make capcases-suite` |
| Estimator bit-exact to the fixed-point model and within 0.5% of the double-precision one | 27,960 reads bit-exact, worst 0.190% against the exact EWMA of the specified coefficients; 0.174% with hints on, 0.190% with trims on and 0.186% with the memory-bound profile. In tb_top ewma_tau and ewma_tau_1ms the step responses of P10, P100, U10 and P1ms reach 1 - 1/e after 11, 100, 10 and 1,001 windows | harness est_accuracy, tb_top ewma_tau and ewma_tau_1ms, `make test`; est_accuracy_hints, est_accuracy_trim, est_accuracy_mem, `make release` |
| With borrowing: 100 us average within 3% of the effective budget from 300 us, no oscillation wider than one P-state | Worst 0.38% with the need above A + R and 1.25% in the B-1 case (need between A and A + R), 0.42% and 0.10% after a cut and a raise, 0.49% over long links, span one P-state or less | harness borrow_cap_target, borrow_b1_settled, `make test`; borrow_b1, borrow_b1_direct, borrow_latency4, borrow_latency2, `make release` |
| With borrowing: sum of effective budgets at most the sum handed out, outside the two bounded cases | 16,244 decision boundaries checked over the 50 harness lines of that run, with the chain joined, and no excess outside the bounded cases | harness conservation check in every harness test, `make test` and `make release` |

Issue hints and Vmin trim have no target of their own. On one seed of
1,000 us with a launch behind every hint, 9 of 108 droop entries at
launches found the clock already stretched with hints on, against 114
entries at launches with hints off (harness hint_launch_on and
hint_launch_off, `make release`). With trims on, the plant's energy over
4,000 us of a phased load fell by 1.9% over four instances and by 8.1% on
instance 1, with mean trims of 3.4 to 4.3 VID steps (harness
trim_energy_on and trim_energy_off, `make release`). The harness plant's
margin monitors give the table VIDs a guard band of 10 steps. PRE, HOLD
and the trim configuration were not tuned.

The visit counters have no target of their own either. In harness
visit_counts (`make test`) every instance counted 599 visits over 1,500 us
of phased load at PERIOD 1, and after a swap all 4,096 entries of each held
bank matched the model's counts, with no PSLVERR. The four instances
visited 22, 25, 25 and 45 distinct policy states.

The authenticated patch tables have no target of their own either. In
harness b16_shortest_auth (`make release`) all four instances require
authentication, and of 1,032 authenticated loads 764 passed and switched
in, 159 were refused for their tag and 109 for their version, each as the
model predicted, with every command at B+16. The 15 tb_top auth lines
(`make test`, one of them in `make release`) cover a pass and a switch,
a flipped bit in the table, the header, the tag and the key, drops at
every phase of the check and at the cycle that comes too late, locked and
non-secure writes, LOCK over an unauthenticated table, rollback across a
reset with the fuse floor at 0 and 7, and a scan of every register for
the key and the computed tag. The model's SHA-256 and HMAC are checked
against Python's hashlib and hmac in `make test`.

In every harness test each instance runs beside its own copy of the C++
transaction-level model, which predicts every command, telemetry record,
APB response, sequencer request and step, link message, pre-stretch cycle,
trim and event record to the cycle. The tests above compared them with no
mismatch. The four instances are joined in a chain through their link
ports, with 0 to 4 extra register stages on every link.

Other checks:

| Check | Result | Make target |
|---|---|---|
| Unit, top-level and harness tests of the CI set | 330 runs passed in `.ci/run` on a fresh clone of this tree; the three runs of known-failure lines (cap_step_p4_gapload, cap_step_p4_gapload_long and tb_top pred_gap_every_window) failed as listed in `doc/known_issues.rst` | `make test` |
| Lint (Verilator -Wall, slang) | no warning | `make lint` |
| Elaboration rules (no latch, loop, undriven or multiply driven net, no warning outside the waiver list) | pass, no warning | `make elab` |
| Formal proofs of arbiter, event log, sequencer with trims, scheduler, droop responder, two borrowing units back to back, the hint unit at a reduced size, the Vmin trim unit, the visit counters at 16 entries and the patch unit's authentication rules with the engine's result free | 22 jobs pass; the patch proof closes by k-induction at depth 4 and its cover task reaches a tag-checked switch at step 269 on a fixed schedule; the trim unit proof is unbounded, the sequencer proof with free trims closes by k-induction at depth 3 and the visit proof at depth 24 (depths in `doc/formal.rst`). The expected counterexample of linked instances with different PERIODs is a job of `make release` | `make formal` |
| Line and branch coverage of the RTL | 98.1% of lines (871 of 888 points), 98.8% of branches (1,146 of 1,160) against a target of 90%, from tb_top and the unit tests alone; alb_auth_sha's round constant table is excluded (its entries are `return` statements, which the simulator does not count). All 107 cover points hit | `make coverage` |
| Mutation check, 96 one-line faults | 84 killed and 2 waived in `.ci/run` on this tree, 10 rows with an equivalence proof in `make release` (reasons in `doc/mutants.rst`); rows M104 to M111 stand on the group sums, the group divider, the block error, the cap's saturation of EB and the CAP_GAIN reset | `make mutants`, `make release` |
| Full-size synthesis at the ASAP7 slow corner, 2.5 ns, built with a 250 ps setup guard band | 115,573 cells (26,250 registers); no negative setup slack in the timing report (worst +111.9 ps) and +17 ps by the synthesis layout estimate; netlist equal to the RTL. This report alone times the paths through several units that start at `i_gsync`, and the target fails on a negative worst setup slack | `make synth` |
| Layout of the fourteen units and the authentication engine on its own, WC and BC | One run on the RTL of this tree (commit f21b06b, whose RTL, constraints and tool scripts are those of this tree): every net routed, no router DRC violation, no negative setup or hold slack (worst setup +60.3 ps at WC and +517.0 ps at BC, both alb_trim; worst hold +43.3 ps at WC, alb_regs, and +12.8 ps at BC, alb_est), every routed netlist equal to its RTL; no ECO or metal change. The paths through several units that start at `i_gsync` are not timed after layout | `make pnr` |
| Gate-level simulation of the synthesized netlist | e2e and the start-from-X reset check pass, in the same run | `make pnr` (gate-level step) |

alb_pcu synthesizes to about 116,000 cells, which is over the 40,000 cells up
to which a block is laid out whole, so `make pnr` lays out each of the
fourteen units, and the authentication engine on its own, from one configuration (`syn/config.mk`) and one SDC
(`syn/constraints.sdc`). Results are in `doc/implementation.rst` and the
tools in `tools/README.rst`. `make release`, `make synth`, `make pnr` and
`make sweep` run outside CI. `.ci/run` on a fresh clone of this tree
(commit 24db346, all but the last document changes) passed in 1,785 s and
9,798 processor seconds on eight cores (CI=true, empty HOME), with 330 runs
passed and the three known-failure runs failing as listed. No run on two
cores was made. `make release` ran as one target on a fresh clone of this
tree (commit c6ca030) in 67 minutes; what it showed and the runs made again
alone are in `doc/known_issues.rst`, "Verification". The figures of earlier trees are
in `doc/verification.rst`, "CI time".

Known issues are listed in `doc/known_issues.rst`.
