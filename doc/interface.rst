Albufeira-PCU interface specification
=====================================

alb_pcu is the power control unit of one tensor cluster. It runs on the
shared 400 MHz reference clock ``i_clk`` (2.5 ns) and has one synchronous
active-low reset ``i_rst_n``. It turns margin codes, activity counts,
temperature, a budget and register settings into a P-state command, and
drives the regulator, the FLL, the cluster clock gate and the retention
control so that the command is reached safely.

The block is verified from this document. Widths and types are in
``alb_pkg``, register offsets and codes in ``sw/include/alb_pcu_regs.h``.

Conventions
-----------

We number clock cycles. A value "in cycle c" is what a port or register
shows during cycle c. An input presented in cycle c is sampled at the
rising edge that ends cycle c. A register loaded from it shows the new value
in cycle c+1. Every output is driven from a register unless stated
otherwise, so the latencies below are exact.

P-states are 4-bit numbers, P0 to P15. A higher number is a higher
operating point. "min" and "max" on P-states compare the numbers.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 22 12 14 52

   * - Parameter
     - Default
     - Range
     - Meaning
   * - BOOT_PSTATE
     - 2 (P2)
     - 0 to 15, any ``pstate_t``
     - Target of the boot transition and reset value of the command
       register

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 12 52

   * - Port
     - Dir
     - Width
     - Reset value
     - Meaning
   * - i_clk
     - in
     - 1
     -
     - 400 MHz reference clock
   * - i_rst_n
     - in
     - 1
     -
     - synchronous active-low reset
   * - i_gtime
     - in
     - 64
     -
     - global time, one count per cycle, same in every instance
   * - i_gsync
     - in
     - 1
     -
     - global sync pulse, one cycle, synchronous to i_clk
   * - i_instance_id
     - in
     - 8
     -
     - strap, read in INSTANCE and telemetry
   * - i_psel, i_penable, i_pwrite
     - in
     - 1
     -
     - APB4 slave control
   * - i_paddr
     - in
     - 12
     -
     - byte address, bits 1:0 ignored
   * - i_pwdata, o_prdata
     - in/out
     - 32
     - o_prdata 0
     - APB4 data
   * - i_pstrb
     - in
     - 4
     -
     - byte strobes of a write
   * - i_pprot
     - in
     - 3
     -
     - bit 1 marks a non-secure access (see AUTH_CTRL and AUTH_FLOOR); bits
       0 and 2 are ignored
   * - o_pready
     - out
     - 1
     - 0
     - APB4 ready
   * - o_pslverr
     - out
     - 1
     - 0
     - APB4 error, valid with o_pready
   * - o_irq
     - out
     - 1
     - 0
     - OR of STATUS bits enabled in IRQ_EN
   * - i_margin_code
     - in
     - 4 x 32
     -
     - thermometer codes of the four timing-margin monitors, every cycle
   * - i_event_inc
     - in
     - 32 x 4
     -
     - activity events this cycle, 0 to 15 per counter
   * - o_therm_req
     - out
     - 1
     - 0
     - one-cycle temperature sample request
   * - i_therm_ack
     - in
     - 1
     -
     - one-cycle sample acknowledge
   * - i_therm_temp
     - in
     - 12
     -
     - temperature with i_therm_ack, 1/16 degC per count
   * - o_reg_req
     - out
     - 1
     - 0
     - one-cycle regulator request strobe
   * - o_reg_vid
     - out
     - 8
     - 0
     - requested VID, held between requests
   * - o_reg_tag
     - out
     - 4
     - 0
     - tag of the latest regulator request
   * - i_reg_ack, i_reg_ack_tag
     - in
     - 1, 4
     -
     - one-cycle settle acknowledge echoing the request tag
   * - i_reg_ilim
     - in
     - 1
     -
     - regulator current-limit alert, level, synchronous
   * - o_fll_req
     - out
     - 1
     - 0
     - one-cycle FLL request strobe
   * - o_fll_ratio
     - out
     - 10
     - ratio of default P0 (50)
     - requested FLL ratio, held between requests
   * - o_fll_tag
     - out
     - 4
     - 0
     - tag of the latest FLL request
   * - i_fll_lock, i_fll_lock_tag
     - in
     - 1, 4
     -
     - one-cycle lock indication echoing the request tag
   * - o_clk_gate
     - out
     - 1
     - 1
     - cluster clock gated
   * - o_retain
     - out
     - 1
     - 1
     - cluster state retention asserted
   * - o_droop_stretch
     - out
     - 1
     - 0
     - droop level 1 or above: clock stretch request
   * - o_droop_throttle
     - out
     - 1
     - 0
     - droop level 2 or above: tensor-issue throttle
   * - o_issue_throttle
     - out
     - 2
     - 0
     - issue throttle level from the policy
   * - i_pwr_brake
     - in
     - 1
     -
     - board power brake, asynchronous, active high
   * - i_work_pend
     - in
     - 1
     -
     - work pending, from the cluster's ungated logic, synchronous
   * - i_issue_hint
     - in
     - issue_hint_t
     -
     - issue hint from the tensor engine: valid, lead (5 bits), step (4 bits)
   * - o_pre_stretch
     - out
     - 1
     - 0
     - pre-emptive clock stretch request from issue hints
   * - i_budget_valid, i_budget
     - in
     - 1, 20
     -
     - budget mailbox, milliwatts
   * - o_budget_ready
     - out
     - 1
     - 0
     - budget mailbox ready
   * - o_link_w, o_link_e
     - out
     - link_msg_t
     - 0
     - link message to the west and east neighbour
   * - i_link_w, i_link_e
     - in
     - link_msg_t
     -
     - link message from the west and east neighbour, 0 on an unused side
   * - o_tel_valid
     - out
     - 1
     - 0
     - telemetry record valid
   * - i_tel_ready
     - in
     - 1
     -
     - telemetry taken when valid and ready
   * - o_tel_data
     - out
     - tel_rec_t
     - 0
     - telemetry record
   * - o_cmd_valid
     - out
     - 1
     - 0
     - a decision issued or a limit lowered the command this cycle
   * - o_cmd_pstate
     - out
     - 4
     - BOOT_PSTATE
     - command register
   * - o_cmd_reason
     - out
     - 4
     - 4 (BOOT)
     - reason code of the command
   * - o_cmd_emerg
     - out
     - 1
     - 0
     - the command was lowered by a limit this cycle
   * - o_settled_pstate
     - out
     - 4
     - 0
     - P-state the sequencer last completed
   * - i_auth_key
     - in
     - 256
     -
     - patch authentication key from the key manager, key byte 0 in bits
       255:248
   * - i_auth_key_valid
     - in
     - 1
     -
     - the key is valid
   * - i_auth_required
     - in
     - 1
     -
     - strap: authentication required, used one cycle late
   * - i_auth_floor
     - in
     - 32
     -
     - rollback floor from the fuse-backed counter, used one cycle late

Reset
-----

There is one clock domain and one reset. While ``i_rst_n`` is low every
register takes its reset value. In the first cycle after ``i_rst_n`` rises,
``o_pready`` and ``o_budget_ready`` are still low. From the second cycle on
APB accesses complete with the wait states given below and the budget
mailbox is always ready. No port accepts a transfer while ``i_rst_n`` is
low or in the first cycle after. An APB access whose setup phase falls in
the first cycle after reset completes one cycle late with its normal result.
Request outputs (``o_therm_req``, ``o_reg_req``, ``o_fll_req``,
``o_tel_valid``, ``o_cmd_valid``) and both link outputs are low during
reset.

After reset the sequencer boots as described under "Sequencer", the command
register holds BOOT_PSTATE with reason BOOT, the scheduler waits for the
first ``i_gsync``, and every configuration register holds its reset value in
both its shadow and its active copy. Every requested trim and every trim in
force is 0 (see "Vmin trim"). The power brake synchronizer is reset too, so
a brake held through reset takes effect as stated under "Limits". What a
reset does to the patch table's authentication is given under "Authenticated
patch tables".

Timebase and decision schedule
------------------------------

Time is laid on a grid of 1,000 cycles (2.5 us). Until the scheduler is
aligned there are no grid steps, no windows and no decisions.

* Alignment: the first cycle in which ``i_gsync`` is high after reset is
  cycle S0. It is a grid step, a period boundary and a cap tick. Writing
  CTRL.FREE_START while not aligned makes the cycle after the write's access
  cycle S0 instead. FREE_START is ignored once aligned, and also when its
  access cycle is the cycle of the first sync. After a FREE_START
  alignment PERIOD_ACT keeps its value until the next ``i_gsync``.
  LIVE.aligned reads 1 from S0+1, whether S0 came from a sync or from
  FREE_START, and after a sync S0 PERIOD_ACT shows the new PERIOD from S0+1
  as well.
* Grid steps are at S + 1000k, where S is the latest restart (S0 or a
  restarting sync, below).
* A period boundary is every PERIOD-th grid step from S. A cap tick is every
  4th grid step from S (10 us). A decision boundary B is a grid step that is
  a period boundary, a cap tick or both.
* PERIOD is 1 to 64 grid steps (2.5 to 160 us). The PERIOD register is a
  shadow that becomes active at every ``i_gsync`` cycle, including S0, and
  counts from that cycle.
* A later ``i_gsync`` in a cycle that is a grid step, a period boundary and a
  cap tick at once changes nothing but PERIOD. A sync in any other cycle S'
  restarts: S' becomes a grid step, period boundary and cap tick, a RESYNC
  event is stamped S'+1 and STATUS.RESYNC is set. If S' falls in B+1 to
  B+15 of an earlier boundary B, that decision is abandoned: no command is
  loaded for it, no telemetry record is sent, and the quantizer bins, the
  proposal and the cap state stay as they were before B. The PARITY event
  of B's lookup (stamped B+9) is dropped if S' falls in B+1 to B+8 and
  logged if S' falls later.
* Estimator windows are 400 cycles from S0 (S0 + 400k). A restarting sync
  never moves them.

Each decision boundary B runs this fixed schedule. No APB, patch, budget or
telemetry traffic can move it.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - B
     - commit of the shadow configuration (period boundaries with
       CTRL.COMMIT_REQ set), commit of the pending budget (every decision
       boundary), snapshot of the measurements listed below
   * - B+1 to B+15
     - quantizer and policy lookup (period boundaries), policy raise
       (other decision boundaries), cap controller (cap ticks), decision
       value
   * - B+15
     - command register loads; the decision and the ceilings of B+15 meet
   * - B+16
     - ``o_cmd_valid`` high, ``o_cmd_pstate`` and ``o_cmd_reason`` show the
       new command, ``o_issue_throttle`` updates
   * - B+17
     - telemetry record visible

The snapshot in cycle B takes the values visible in cycle B of the 10 us
utilization, the 100 us power, the boxcars P100B and PPB, the block error
EB, the predicted
table PP with its valid bit, the latest temperature, the settled P-state
and ``i_work_pend``, and the budget and configuration as committed at B.
A write that completes in cycle B (APB access phase or budget transfer in
cycle B) is not part of the commit at B.

Configuration and commit
------------------------

Every configuration register has a shadow copy that APB reads and writes and
an active copy that the units use. Control, status, data-port and clear
registers act at once and have no shadow.

* The shadowed registers (offsets 0x080 to 0x2FF) are committed together at
  the first period boundary B at which CTRL.COMMIT_REQ is set, that is, set
  by an access completed in cycle B-1 or earlier. The active copy shows the
  new values from B+1. CTRL.COMMIT_REQ reads 0 from B+1 unless it is
  written again in B.
* A commit is refused whole if the shadow P-state table breaks the order
  rule (VID and ratio must be non-decreasing from P0 to P15) or the shadow
  trim configuration breaks the target rule of "Vmin trim". A refused
  commit clears COMMIT_REQ, sets STATUS.CFG_ERR and logs CFG_ERR. A good
  one logs CFG_COMMIT. Both are events of source REGS, stamped B+1.
* PERIOD becomes active at syncs only (see above) and ignores COMMIT_REQ.
* A write to PERIOD outside 1 to 64 gives PSLVERR and changes nothing.

P-state table
~~~~~~~~~~~~~

The table has 16 entries of VID (8 bits), FLL ratio (10 bits), V squared
factor and voltage leakage factor (16 bits each, UQ1.15, 0x8000 is 1.0). P0
is state-retentive, P1 clock-gated idle, P2 to P15 are active. The mode of
an entry follows from its number. The reset table is:

.. list-table::
   :header-rows: 1

   * - P
     - VID
     - Ratio
     - V2
     - Vleak
   * - 0
     - 80
     - 50
     - 6473
     - 2877
   * - 1
     - 100
     - 100
     - 10114
     - 5619
   * - 2
     - 110
     - 150
     - 12237
     - 7478
   * - 3
     - 115
     - 200
     - 13375
     - 8545
   * - 4
     - 120
     - 250
     - 14564
     - 9709
   * - 5
     - 125
     - 300
     - 15802
     - 10974
   * - 6
     - 130
     - 350
     - 17092
     - 12344
   * - 7
     - 135
     - 400
     - 18432
     - 13824
   * - 8
     - 140
     - 450
     - 19823
     - 15418
   * - 9
     - 145
     - 500
     - 21264
     - 17129
   * - 10
     - 150
     - 550
     - 22756
     - 18963
   * - 11
     - 155
     - 600
     - 24298
     - 20923
   * - 12
     - 160
     - 650
     - 25891
     - 23014
   * - 13
     - 165
     - 700
     - 27534
     - 25240
   * - 14
     - 170
     - 750
     - 29228
     - 27604
   * - 15
     - 180
     - 800
     - 32768
     - 32768

For the plant models a VID step is 5 mV (VID 180 is 0.9 V) and an FLL ratio
step is 2 MHz. ``maxratio(v)`` is the ratio of the highest P-state whose VID
is at most v, or the ratio of P0 if there is none.

Droop responder
---------------

The margin of monitor s in cycle c is the number of ones in
``i_margin_code[s]`` in cycle c (0 to 32), so a bubble in the code cannot
hide a crossing. Each monitor has thresholds TH[s][1..3] and a guard set
GTH[s][1..3]. The sensor level is 3 if margin < TH3, else 2 if margin < TH2,
else 1 if margin < TH1, else 0. The raw level of cycle c is the largest
sensor level. The guard set is used for a code presented in cycle c when the
sequencer's voltage-transition flag is high in cycle c+1 (see
"Sequencer").

The droop level L is a register. With raw level R of cycle c, L in cycle
c+2 is:

* R if R > L(c+1), and the hold counter is cleared;
* otherwise, if L(c+1) > 0 and every monitor's margin in cycle c is at
  least its threshold for level L(c+1) plus HYST (in the selected set), the
  hold counter counts the code; when it reaches max(HOLD, 1) consecutive
  codes, L steps down by one and the counter is cleared;
* otherwise L holds and the counter is cleared.

A code presented in a cycle in which ``i_rst_n`` is low is ignored. The
thresholds, HYST and HOLD applied to a code presented in cycle c are those
active in cycle c+1.

``o_droop_stretch`` in cycle c is (L(c) >= 1). ``o_droop_throttle`` in cycle
c is (L(c-1) >= 2). So a crossing in cycle C raises the stretch in cycle C+2
and the throttle in cycle C+3, whatever the rest of the block does. Level 3
is the DROOP limit. Every change of L logs DROOP with data L, stamped in the
first cycle the new L is visible, and a rise from 0 sets STATUS.DROOP.

Estimator
---------

Window k covers the events presented in cycles S0+400k to S0+400k+399.
Each of the 32 counters adds ``i_event_inc[i]`` every cycle (16 bits; it
cannot overflow). For window k let cnt[i] be the counts, p the settled
P-state and T the latest temperature, both as visible in cycle S0+400k+399.
The weights W, BASE, SLOPE, the EST_K shifts and the EWMA coefficients
(EST_EWMA0 and EST_EWMA1) used for window k are those visible in cycle
S0+400(k+1). V2[p] and VLEAK[p] are the factors of p for window k under
"Trim correction" below, which are the table entries visible in cycle
S0+400(k+1) whenever p has no trim in force. All
arithmetic below is exact unsigned integer arithmetic unless stated, and
``/`` is division with the result rounded down.

* D = sum over i of cnt[i] x W[i]
* s = min(D / 2^12, 2^32-1)
* dyn = min(s x V2[p] / 2^15, 2^20-1)
* seg = T[11:8], off = T[7:0]
* lt = min(BASE[seg] + SLOPE[seg] x off / 2^8, 65535)
* leak = lt x VLEAK[p] / 2^15
* P1us = min(dyn + leak, 2^20-1), milliwatts
* A = min((sum over i of cnt[i]) / 4, 65535)

The EWMAs keep 12 fraction bits. Each has a shift k (an EST_K field) and a
16-bit coefficient M (an EST_EWMA0 or EST_EWMA1 field). For an input x the
state y (unsigned, 32 bits for power, 28 for utilization) becomes
y + floor(d x M / 2^(k+16)), where d = x x 2^12 - y is signed, the product
is exact and the division is rounded toward minus infinity. The time
constant is 1 / -ln(1 - M / 2^(k+16)) windows, and M = 0 holds the state.
The outputs are y / 2^12.

.. list-table::
   :header-rows: 1

   * - Output
     - Input
     - Shift
     - Coefficient
     - Reset k, M
     - Time constant at reset
   * - P10 (10 us power)
     - P1us
     - k_p10
     - M_p10
     - 3, 49893
     - 9.9999 us
   * - P100 (100 us power)
     - P1us
     - k_p100
     - M_p100
     - 6, 41734
     - 100.0001 us
   * - P1ms (1 ms power)
     - P1us
     - k_p1ms
     - M_p1ms
     - 9, 33538
     - 999.99 us
   * - U10 (10 us utilization)
     - A
     - k_util
     - M_util
     - 3, 49893
     - 9.9999 us

The results of window k (P1us, P10, P100, P1ms, U10) are visible from cycle
S0+400(k+1)+64 and hold until the next window's results. All are 0 after
reset. The EWMA states keep their values across a resync.

Beside the EWMAs the estimator keeps a 100 us boxcar of P1us, which
POWER_BOX shows. Windows are grouped in blocks, and a block ends with every
window k for which k mod 10 = 8, so the first block after reset holds
windows 0 to 8 and every later one ten windows. The block sum is the sum of
P1us over the block's windows (24 bits). At the end of the block that ends
with window k:

* BX = the sum of the ten latest block sums, this one included (27 bits);
  a block that has not ended since reset counts 0
* P100B = min(floor(BX x 5243 / 2^19), 2^20-1), milliwatts

P100B is visible from cycle S0+400(k+1)+72 and holds until the next block
ends. The block sums and P100B are 0 after reset and keep their values
across a resync. The constant 5243 / 2^19 is 1/100 to within 0.003%.

Trim correction
~~~~~~~~~~~~~~~

The V2 and VLEAK factors of a P-state with a trim in force (see "Vmin
trim") are corrected so that the estimate follows the lowered rail: V2 by
((VID - g) / VID)^2 exactly up to rounding, and VLEAK by a ratio per VID
step raised to the power g. No divider is used: TRIM_RSQ gives a reciprocal
of VID^2 per state and TRIM_LR the leakage ratio per step.

In the first cycle W = S0+400w of every window w the estimator latches, for
every active P-state k: g_k = f_k, the trim in force of k; r_k = t_k, the
requested trim of k; VID_k of the sequencer's table copy; V2_k and VLEAK_k
of the committed table; RSQ_k and LR_k of the active TRIM_RSQ and TRIM_LR.
From these it computes two sets of factors with the same steps. The
estimate's factors V2'_k and VLEAK'_k use g = g_k for every k with g_k >=
1, and the table's factors V2"_k and VLEAK"_k use g = r_k for every k with
r_k >= 1 (see "Power prediction"). The steps are, in order:

* d = VID_k - g (8 bits; d = 0 if VID_k < g)
* q = d^2 x RSQ_k (16 x 20 bits, 36 bits, exact)
* F2 = min(floor((q + 2^16) / 2^17), 32768) (UQ1.15, rounded half up)
* V2'_k = floor((V2_k x F2 + 2^14) / 2^15) (16 bits, at most V2_k)
* G_0 = 32768, and for j = 0 to g - 1:
  G_(j+1) = min(floor((G_j x LR_k + 2^14) / 2^15), 32768) (UQ1.15, g
  sequential products)
* VLEAK'_k = floor((VLEAK_k x G_g + 2^14) / 2^15) (16 bits, at most
  VLEAK_k)

with V2"_k and VLEAK"_k in place of V2'_k and VLEAK'_k for g = r_k. All
products are exact before the stated rounding. Both sets are ready
by cycle W+399 and hold until the results of the next window replace them
after its first cycle, so the snapshot in cycle S0+400(w+1) reads those of
window w's latch. Window w then uses, for its P-state p:

* V2'_p and VLEAK'_p, if p is active and g_p >= 1 in the latch of cycle
  S0+400w;
* otherwise V2[p] and VLEAK[p] of the table as visible in cycle
  S0+400(w+1), exactly as without trims.

So a trim in force that changes in cycle x reaches the estimate of the first
window w with S0+400w >= x, whose P1us is visible from S0+400(w+1)+64. A
window whose P-state's trim in force changes inside it uses the trim of its
first cycle. With TRIM_EN clear since reset no trim is ever in force and
every window uses the table entries.

RSQ_k is meant to be round(2^32 / VID_k^2), which fits 20 bits for VID_k
>= 65, and then F2 is within one count of 2^15 x ((VID_k - g) / VID_k)^2.
LR_k is the leakage ratio of one VID step in UQ1.15. The reset values are
those of the reset table with LR_k = round(2^15 x ((VID_k - 8) /
VID_k)^(3/8)), which matches the table's cubic VLEAK exactly at g = 8, to
0.1% at g = 1 and to 1.6% at g = 15. The double-precision model computes
V2_k x ((VID_k - g) / VID_k)^2 and VLEAK_k x (LR_k / 2^15)^g in real
arithmetic with the same g, p and windows.

.. list-table::
   :header-rows: 1

   * - P
     - VID
     - RSQ reset
     - LR reset
   * - 2
     - 110
     - 354956
     - 31853
   * - 3
     - 115
     - 324761
     - 31894
   * - 4
     - 120
     - 298262
     - 31931
   * - 5
     - 125
     - 274878
     - 31965
   * - 6
     - 130
     - 254140
     - 31997
   * - 7
     - 135
     - 235664
     - 32026
   * - 8
     - 140
     - 219131
     - 32053
   * - 9
     - 145
     - 204279
     - 32078
   * - 10
     - 150
     - 190887
     - 32101
   * - 11
     - 155
     - 178771
     - 32123
   * - 12
     - 160
     - 167772
     - 32144
   * - 13
     - 165
     - 157758
     - 32163
   * - 14
     - 170
     - 148615
     - 32181
   * - 15
     - 180
     - 132561
     - 32214

Power prediction
~~~~~~~~~~~~~~~~

Beside the window power the estimator keeps a table PP[q] of the power
that the cluster would draw at each P-state q with the present activity and
temperature, and the cap controller places its ceiling from it. The events
of a window scale with the core clock, so the scaled weighted count s of a
window, divided by the FLL ratio of its P-state, is an activity per core
cycle that does not depend on the P-state. The division is done once per
table adoption by a divider that forms a reciprocal of every ratio, and the
window path only multiplies.

In this section R[q] is the FLL ratio of P-state q in the sequencer's table
copy, as it stands in the cycle in which a reciprocal run starts and, for
the table of window k, in cycle S0+400(k+1). s, lt, p and P1us are those
of window k under "Estimator".

Reciprocals. RR[q] = min(floor(2^22 / R[q]), 65535) for every q (16 bits;
a ratio of 64 or less gives 65535). A restoring divider forms them, P0
first, in 17 cycles a state. A run that starts in cycle c replaces all
sixteen RR at once, and they are in use from cycle c+272. A run starts in
the first cycle after reset and in the cycle in which TABLE_ADOPT is
stamped. From that cycle until its run is in use, RR is incomplete.

Steady, idle and used windows. Window k is steady if, in each of its 400
cycles, the settled P-state was the same active state p (P2 to P15), the
cluster clock was ungated and no transition was in flight
(LIVE.IN_FLIGHT clear, which covers a table adoption), and RR is complete in
cycle S0+400(k+1). A cycle is stretched if o_droop_stretch or
o_pre_stretch is high in it. A window is stretched if at least one of its
cycles was stretched, and a window before the first window after reset
counts as not stretched. Window k is clean if it is not stretched, or if at
least one of windows k-6 to k-2 was stretched. The busy count busy_k (0 to
400) is the number of cycles S0+400k to S0+400k+399, the cycles whose
events window k counts, in which ``i_work_pend`` was high. Window k is idle
if busy_k = 0. A window that is steady, clean and not idle is used, unless
the window before it was idle (the first window after reset has none). That
window holds the ramp of the load back after the gap, so it is left out as
well, but it drops no held window.

The prediction stands for the power that the cluster draws while it works
under its present load. The activity is therefore learned per busy cycle,
and the share of busy cycles enters the table separately as the busy share
U, so a load whose queue empties for part of every window (a stream of
kernels) is learned whatever that part is. A load that stretches the clock
every few windows (issue hints or short droops) is learned with the stretch
in the count, because that is what the cluster draws under it. A gap of a
microsecond that lies on one window makes it idle, and one that lies across
two windows leaves both busy for part of the window. A window that is not
clean holds a stretch that
follows at least five windows without one, or follows such a window, and
such a stretch is taken as a launch. A stretched cycle halves the progress
of the cores, so these windows would understate the activity of the load
that the launch starts.

An idle window never teaches the activity. Neither do the windows just
before a gap or a launch. At the end of a phase work stays pending for up
to a few windows while the activity falls, and a launch's stretch starts
within a few hundred cycles of the end of its gap. So a used window k
passes its hold at the window end S0+400(k+D+1), with D = 5, and only if
each of windows k+1 to k+D is clean and not idle, whether it is steady or
not. A window that does not pass its hold leaves the activity, the ages
and the group sums alone. A used window whose hold has not ended when a
reset arrives is dropped. A resync and a table adoption change nothing
here, and the stretched windows before a resync count for the windows
after it.

Groups. The activity is learned from groups of ten windows and not from
single windows. A load that changes within 10 us has a different activity
in each phase. An activity taken per window follows the latest windows
(k_act is 1), and a cap tick copies a table formed at the same place of
the load's pattern every time, so it sees one phase of the load. A group
of a whole tick period averages every phase. Group g holds windows 10g to
10g+9, counted from S0 like the windows, so a group covers the windows of
one cap tick period unless a restarting sync has moved the ticks.

The estimator keeps the group sums GA (28 bits), GB (12 bits) and GN (4
bits), with the state GP and the group that the sums belong to. At the
window end S0+400(k+D+1) at which a used window k at state p passes its
hold:

* a_k = min(floor(s x RR[p] / 2^12), 2^24-1), the window's count scaled to
  an FLL ratio of 1,024, with RR as complete in S0+400(k+1)
* if the sums are not empty and belong to another group or another state,
  they are emptied
* GA becomes GA + a_k, GB becomes GB + busy_k and GN becomes GN + 1, GP
  becomes p, and the sums belong to group floor(k / 10)

The add changes no activity and no age. A group closes at the window end
S0+400(10g+16), one window end after the last window of group g can pass
its hold, and before the window that passes its hold at the same window
end (window 10g+10, of group g+1) is added. At the close:

* if GN >= GROUP_MIN and GB >= 1, the group enters at state GP with
  ab_G = min(floor(GA x 400 / GB), 2^24-1), its activity per busy cycle
* in every case the sums are emptied

A group whose windows changed state keeps only those after the last
change, and a group that lost windows to the hold keeps the rest, so it
enters only if at least GROUP_MIN windows of one state remain. ab_G is
needed only at the close, one window after the last add at
S0+400(10g+15), so a sequential divider can form it within that window.
Reset empties the sums. A resync and a table adoption leave them alone.

Activity. The estimator keeps a single activity A and an activity A[q] for
every active state q (P2 to P15). When a group enters at state p at the
window end S0+400(10g+16):

* the first group to enter after reset loads A = ab_G x 2^8, and every
  later one gives A + floor((ab_G x 2^8 - A) / 2^K), in signed arithmetic
  with the division rounded toward minus infinity, where K is EST_K.k_act
  as visible in S0+400(10g+16)
* A[p] is updated from ab_G in the same way, except that it is loaded,
  A[p] = ab_G x 2^8, by the first group to enter at p after reset and by
  a group that enters at p while p is not fresh (under "Ages", before this
  window end's changes). Every other group takes the same step with the
  same K.

A state that went stale holds the activity of an earlier load. One group
is all that a visit of one tick brings, so a step toward that old value
would leave the entry wrong for several visits, and the error would enter
the correction I as well.

A and every A[q] are 32 bits with 8 fraction bits. They are 0 after reset
and keep their values across a resync and a table adoption. Until a group
has entered after reset, the single activity is ACT_INIT (PRED_CFG), so the
first table forms about a microsecond after reset and a cluster that boots
idle does not launch at P15.

Ages. Every active state q has an age g[q] of 0 to FRESH + 1 cap ticks,
with FRESH = 20. A state is fresh while g[q] <= FRESH. The upper state of
a pattern with one upper tick then stays fresh while n drops to 0 for a
stretch, and its entry does not jump to its neighbour's activity and back.
Every age is FRESH + 1 after reset, so no state is fresh. An age never
wraps, and a gap of any length leaves every state stale. At a window end
S0+400(k+1) the ages change in this order:

1. If a group enters at state p and p was fresh before this window end,
   and A[p] after the entry differs from A[p] before it by more than
   floor(A[p] x 32 / 2^8) of the value before, every other fresh state gets
   age FRESH + 1. A load changed, and the other states keep the activity of
   the old load until they are visited again.
2. If a group enters at p, g[p] becomes 0.
3. If window k ends a block (k mod 10 = 8, as for P100B), every age below
   FRESH + 1 rises by one.

A group closes at window ends with k mod 10 = 5, so an entry and a block
end never fall on one window end.

A cap pattern visits both states of its pair within ten ticks, so both stay
fresh. Through an idle gap no group enters, and every state keeps the
activity of the last group that entered at it until a group enters there
again and loads it.

Busy share. U (16 bits, 1.0 = 32,768) is the share of busy cycles of the
load. It is formed over the blocks of P100B, and BS is the sum of busy_k
over every window of a block, whatever the window's state, transition,
gate or stretch (12 bits, at most 4,000). A block counts if it holds ten
windows and none of them is idle, so the first block after reset never
counts. At the end of a block that counts, at the window end at which the
block's PPB sum is formed and before that window end's table:

* v = min(floor(BS x 8389 / 2^10), 32768), so BS = 4,000 gives 32,768
* if no block has counted since reset, or \|v - U\| > floor(U / 2^PRED_BUSY_JUMP),
  U becomes v
* otherwise U becomes U + floor((v - U) / 2^PRED_BUSY_SHIFT), in signed
  arithmetic with the division rounded toward minus infinity

A block that does not count leaves U alone. U is 32,768 after reset and
keeps its value across a resync and a table adoption. The constants are
fixed in the design and have no register field.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Use
   * - PRED_BUSY_SHIFT
     - 3
     - step of U, (v - U) / 8
   * - PRED_BUSY_JUMP
     - 2
     - U loads v when they differ by more than U / 4
   * - GROUP_MIN
     - 3
     - windows of one state that a group needs to enter. A held load with
       one idle window in every tick period leaves three per group.

Activity of a state. The table formed at S0+400(k+1) takes, with the
activities and ages after that window end's updates:

* a = floor(A / 2^8) if a group has entered since reset, else ACT_INIT as
  visible in S0+400(k+1)
* for an active state q that is fresh, a_q = floor(A[q] / 2^8)
* for an active state q that is not fresh, a_q = floor(A[r] / 2^8), with r
  the fresh state nearest to q, the lower one of two at the same distance
* a_q = a for every active q when no state is fresh

Table. At every window end S0+400(k+1) at which RR is complete, and a
group has entered since reset or ACT_INIT is not 0, the estimator forms the
table in a working copy after the updates of this window end. It uses a_q,
lt of window k, R[q], and factors V2"[q] and VLEAK"[q] of the requested
trims. For an active q with r_q >= 1 in window k's latch these are V2"_q
and VLEAK"_q under "Trim correction", and otherwise the table entries
visible in S0+400(k+1). Window k's own estimate keeps the factors of the
trim in force.

* F[q] = min(floor((R[q] x V2"[q] + 2^9) / 2^10), 65535)
* FU[q] = floor(F[q] x U / 2^15), with U after this window end's update
  (FU[q] = F[q] at U = 32,768)
* dyn[q] = floor(a_q x FU[q] / 2^15) for q = 2 to 15, and 0 for P0 and P1,
  whose clock is gated
* leak[q] = floor(lt x VLEAK"[q] / 2^15)
* PP[q] = min(dyn[q] + leak[q], 2^20-1), milliwatts

With ACT_INIT = 0 no table forms until a group has entered, as before the
first activity was added.

Every product is exact before the stated rounding. The working copy moves
to the table that the cap controller reads in one cycle, S0+400(k+1)+191,
and the new table is visible from S0+400(k+1)+192. A snapshot in any
cycle therefore holds one whole table. The list takes two 16 x 16 products
for a_k, five for each state (F, FU, a in two halves, the leakage) and
fits well inside the 400 cycles of a window with the window's own list.

The valid bit of the table is cleared by reset and by a table adoption,
and set by the next move. An adoption takes place in the cycle before
TABLE_ADOPT is stamped. It clears the valid bit from the stamp cycle on and
drops every move due in its own cycle or later. With TABLE_ADOPT stamped
in S0+400(k+1) to S0+400(k+1)+192 the table formed at S0+400(k+1) is
therefore never moved and PRED keeps the old values, while a stamp in
S0+400(k+1)+193 to S0+400(k+1)+399 finds the new table moved and leaves it
readable.
PP reads 0 after reset, and an adoption leaves the table that it finds
readable until the next move. A resync changes nothing here.

Predicted boxcar. Beside P100B the estimator keeps PPB over the same
windows and blocks, with each window's P1us replaced by its corrected
prediction where the window was steady. The prediction is taken from PT,
the copy of the table and its valid bit that the cap controller makes at
every cap tick (see "Cap controller"):

* x_k = min(max(PT[p] - floor(I / 2^8), 0), 2^20-1) if window k is steady
  (clean or not, idle or not) and PT is valid in cycle S0+400(k+1), with
  PT and the cap controller's correction I as visible in that cycle
* x_k = P1us of window k otherwise (a window in transition, gated, at P0
  or P1, or before the first copy of a valid table)

A window is thus compared with the table that placed its ceiling, and a
table that moves after that tick shows as an error of the prediction,
where the table of the window end would hide it.

The block sums (24 bits), BX (27 bits) and PPB = min(floor(BX x 5243 /
2^19), 2^20-1) are formed from x_k exactly as P100B from P1us, and PPB is
visible from S0+400(k+1)+72 together with P100B. A window in transition or
gated enters the same value in both, so it adds no error. A stretched
window at one state enters its prediction, because the power that a launch
and its idle gap cost at that state is an error of the prediction that the
correction must remove. Entered as measured, it would leave the 100 us
average below the budget by that cost. The same holds for an idle window
inside a held load (a 1 us gap every 10 us), so the rules of the activity
change nothing here. PPB is 0 after reset and keeps its value across a
resync.

Block error. At every block end the estimator also forms the error of the
prediction over that block alone, which the cap controller integrates. With
XS the block sum of x_k (24 bits, the one that enters PPB) and PS the block
sum of P1us of the same block (24 bits, the one that enters P100B):

* EB = floor((XS - PS) / 16), signed, an arithmetic shift of the 25-bit
  difference rounded toward minus infinity (21 bits)

EB is visible from S0+400(k+1)+72 together with PPB and P100B and holds
until the next block ends. It is 0 after reset and keeps its value across
a resync.

The double-precision model takes the same windows into the same groups,
the same groups that enter, the same ages and the same source state of
each a_q. It computes RR as 2^22 / R[q], the activity of a group as the
sum over its windows of s x 1024 / R[p], times 400 and divided by the sum
of busy_k, and the activities in real arithmetic. U is a real EWMA of v / 32768 with
the fixed-point v, over the blocks that counted, loaded where the
fixed-point U loaded, and the table takes F[q] x U in real arithmetic with
the same temperature and factors. The fixed-point activity stays within 0.05%
plus 3 counts of it and every PP[q] within 0.1% plus 3 mW.

Quantizer
---------

At each period boundary the quantizer forms a 12-bit policy index from the
snapshot. Utilization (U10, 16 bits) and temperature (12 bits) have 8 bins
with 7 edges each, headroom H = budget - P100 (21 bits signed) has 4 bins
with 3 edges (signed), and the P-state is its own 16 bins. For a dimension
with value v, edges e[j] and hysteresis h, and current bin b:

* up = number of edges with v > e[j] + h
* dn = number of edges with v + h >= e[j]
* the new bin is up if up > b, else dn if dn < b, else b

The comparisons are exact (no wrap). The bins reset to 0 and change only at
period boundaries. The index is {ubin[2:0], tbin[2:0], hbin[1:0], p[3:0]}
with p the snapshot settled P-state.

Policy
------

The ROM has 4,096 entries of {parity, throttle[1:0], delta[2:0]}, delta in
two's complement. An entry is faulty if the XOR of its six bits is 1 or its
delta is -4. The ROM is generated by ``scripts/gen_policy_rom.py`` from this
rule, for index fields u, t, h, p, taking the first line that matches:

.. list-table::
   :header-rows: 1

   * - Condition
     - delta
   * - t = 7
     - -3
   * - t = 6
     - 0
   * - u <= 1 and p >= 3
     - -1
   * - u >= 6
     - +2
   * - u >= 4
     - +1
   * - otherwise
     - 0

The throttle is 2 if t = 7, else 1 if t = 6 or h = 0, else 0. The parity bit
makes the XOR of the six bits 0. Headroom moves no P-state in the ROM
table, because the cap controller holds power to the budget and the
proposal only has to stay above its ceiling.

At each period boundary the policy reads the entry at the index. When a
patch bank is active and its entry at the index has bit 7 (valid) set, the
patch entry's bits 5:0 replace the ROM entry. Then:

* a faulty entry gives proposal SAFE_PSTATE, throttle SAFE_THROTTLE and
  reason SAFE, logs PARITY with data = index (stamped B+9) and sets
  STATUS.PARITY_ERR;
* in fallback (after a CRC failure, below) the proposal is SAFE_PSTATE,
  throttle SAFE_THROTTLE, reason SAFE;
* otherwise the proposal is min(max(p + delta, POLICY_MIN), 15), with the
  entry's throttle and reason POLICY;
* if ``i_work_pend`` was high in cycle B, the proposal is raised to at least
  P2; the reason is unchanged.

The lookup of boundary B uses the patch state (patch active, bank,
fallback) as visible in cycle B+4. Proposal, throttle and reason hold until
the next period boundary, with one exception. At a decision boundary that is
not a period boundary, the entry of the last period boundary is applied
again if it has delta > 0, was not faulty and was looked up outside
fallback. The proposal then becomes min(max(p + delta, POLICY_MIN), 15)
with p the settled P-state snapshot of this boundary, raised to at least P2
if ``i_work_pend`` was high in its cycle B. Throttle and reason stay. So a
raise follows the cap ceiling up at every cap tick, while a lowering acts
once a period. After reset proposal, throttle and reason are P2, 0 and
POLICY.

Patch table
~~~~~~~~~~~

Two banks of 4,096 8-bit entries are kept as 256 words of 128 bits. Entry i
is byte i[3:0] of word i[11:4]. Software loads the inactive bank through
PATCH_ADDR and PATCH_DATA: four writes to PATCH_DATA fill bits 31:0, 63:32,
95:64 and 127:96 of the word at PATCH_ADDR; the fourth writes the word and
increments PATCH_ADDR (wrapping at 256). Writing PATCH_ADDR sets the word
address and restarts at bits 31:0. After reset the ROM is in use, bank 1 is
marked active and loads go to bank 0.

Writing PATCH_CTRL.ARM starts a check of the inactive bank. The check
computes CRC-32 (IEEE 802.3: reflected, polynomial 0xEDB88320, initial value
and final XOR 0xFFFFFFFF) over the 4,096 entry bytes in index order. Its
result is visible in PATCH_STATUS and PATCH_CRC_CALC exactly 264 cycles
after the ARM write's access cycle A, in cycle A+264. It is compared with
PATCH_CRC as it stands in A+263, so a PATCH_CRC write that completes in
A+263 or later does not take part.

* On a match with PATCH_CRC the bank switches at the first period boundary
  B >= A+265. The lookup of B uses the new bank, fallback is cleared,
  PATCH_SWITCH (data = new bank) is stamped B+1 and STATUS.PATCH_SWITCH is
  set.
* On a mismatch the switch is refused, fallback is set, CRC_FAIL (data =
  CRC[15:0]) is stamped A+264 and STATUS.CRC_ERR is set.
* PATCH_CTRL.REVERT returns to the ROM at the next period boundary (lookup
  of that boundary uses the ROM), clears fallback and logs PATCH_REVERT
  stamped B+1.
* PATCH_CTRL.CANCEL drops a check or a switch that has not happened yet.
* ARM clears PATCH_STATUS bits 5 and 6 until the new result.
* Requests meet as follows, the newest winning: CANCEL drops a check, a
  pending switch or a pending revert; REVERT drops a check or a pending
  switch; ARM drops a pending revert. Bits written together act in the order
  CANCEL, REVERT, ARM. A REVERT written in access cycle W takes effect at
  the first period boundary B >= W+1. A CANCEL or REVERT written in A+262
  drops the check and no result is shown. PATCH_REVERT carries data 0.
* PATCH_CTRL.ADDR_RST sets PATCH_ADDR to 0 and restarts at bits 31:0, while
  the port is locked as well.
* The banks are not cleared at reset, so a table is loaded in full before
  ARM.
* From the ARM write until the switch, refusal or cancel, PATCH_DATA and
  PATCH_ADDR writes give PSLVERR and change nothing, and so does a
  PATCH_CTRL write with ARM set, whatever other bits it holds. A PATCH_DATA
  write with i_pstrb other than 0xF gives PSLVERR. A PATCH_ADDR write with
  i_pstrb[0] low changes nothing.

The lookup reads only the active bank and loads and checks touch only the
inactive one, so they never meet.

Authenticated patch tables
~~~~~~~~~~~~~~~~~~~~~~~~~~

Authentication protects the policy against a compromised loader. While it
is required, a patch table enters the policy only with a tag that was made
with a key which the APB side never sees, and only with a version at or
above the rollback floor. The ROM is trusted, and REVERT to it stays
allowed.

Authentication is required in cycle c when ``i_auth_required`` was high in
cycle c-1 or AUTH_CTRL.LOCK is set in cycle c. With ``i_auth_required`` low
and LOCK clear the patch table behaves exactly as described above. The
authentication registers can then be written and read, but they change
nothing in the policy, the event log or STATUS, and AUTH_FLOOR rises only
by writes.

The block expects this of the chip:

* ``i_auth_required`` is a strap, set before ``i_rst_n`` rises and held.
* ``i_auth_key`` and ``i_auth_key_valid`` come from the chip's key manager.
  They are read only in the key-copy cycle A+265 of a check (below).
* ``i_auth_floor`` is the chip's fuse-backed anti-rollback counter. It may
  only rise. A floor that survives a reset is kept there, not in the block.

Each of ``i_auth_required`` and ``i_auth_floor`` passes exactly one register
at the block's edge. The register loads the pin in every cycle, also while
``i_rst_n`` is low, and has no reset value. Every use in cycle c, the read
of AUTH_STATUS.REQUIRED included, takes the pin value of cycle c-1, and in
the first cycle after reset that is the value of the last reset cycle. A
pin that changes while ``i_rst_n`` is high therefore acts one cycle late:

* A strap that rises in cycle c (high in c, low in c-1) requires
  authentication from c+1. It has the effects of a LOCK write accepted in
  access cycle c (see "LOCK"), except that LOCK stays clear.
* A strap that falls in cycle c ends the requirement from c+1 unless LOCK
  is set. A check keeps the kind it started with, so a check with the tag
  check runs on and its pass switches as usual. The two rules of
  "Authenticated flag" no longer hold from c+1, so a lookup whose cycle B+4
  is c+1 or later reads a bank in use whose flag is clear, and no boundary
  from c+1 on reverts it.
* A value of ``i_auth_floor`` presented in cycle c takes part in the
  effective floor of cycle c+1 (see "Rollback floor").

Message and tag
^^^^^^^^^^^^^^^

The tag is HMAC-SHA-256, as defined in FIPS 198-1 "The Keyed-Hash Message
Authentication Code (HMAC)", section 4, over the SHA-256 hash function of
FIPS 180-4 "Secure Hash Standard", section 6.2. The key is the 32 bytes of
``i_auth_key``, key byte 0 in bits 255:248 and byte 31 in bits 7:0. Being
shorter than the 64-byte block, it is padded with zero bytes as FIPS 198-1
section 4 describes.

The message is 4,160 bytes: a 64-byte header, then the 4,096 entry bytes
of the inactive bank in index order, the bytes that the CRC covers.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Message bytes
     - Content
   * - 0 to 3
     - 0x41, 0x4C, 0x42, 0x54 ("ALBT")
   * - 4 to 7
     - PATCH_VERSION, most significant byte first
   * - 8 to 11
     - PATCH_CRC (the expected CRC register), most significant byte first
   * - 12 to 63
     - 0
   * - 64 + i, i = 0 to 4,095
     - entry i, which is bits 8 i[3:0] + 7 to 8 i[3:0] of bank word i[11:4]

The tag is the 32-byte HMAC output. PATCH_TAGk holds tag bytes 4k to 4k+3,
byte 4k in bits 31:24, so PATCH_TAG0 to PATCH_TAG7 are the eight words of
the final SHA-256 hash value, H0 to H7. The block computes 69 compressions
(67 for the inner hash, 2 for the outer), which sets the check's length.

Example: with ``i_auth_key`` = 0x000102...1F (key bytes 0 to 31 equal to
their index), every entry 0, PATCH_VERSION 1 and PATCH_CRC 0xC71C0011 (the
CRC of that table), the tag words PATCH_TAG0 to PATCH_TAG7 are
0xB2014E79, 0x4C686BCD, 0x5571DD28, 0x6D3751B3, 0xD08110B1, 0xDD4110E7,
0x1D0B2286 and 0xA0A2DAC6.

Check, result and switch
^^^^^^^^^^^^^^^^^^^^^^^^

A check includes the tag check when authentication is required in cycle
A+1, the cycle after the ARM write's access cycle A. Put otherwise, it does
when ``i_auth_required`` is high in cycle A or LOCK was written in an
earlier access than the ARM. A check without the tag check is a CRC-only
check and runs as described under "Patch table". AUTH_STATUS.RUNNING reads
1 while a check with the tag check runs, from A+2 to the last cycle in
which PATCH_STATUS reads state 1.

A check with the tag check runs as follows.

* The CRC part is unchanged. PATCH_CRC_CALC shows the CRC in A+264. On a
  mismatch the switch is refused as above (fallback, CRC_FAIL stamped A+264,
  STATUS.CRC_ERR, PATCH_STATUS bit 6) and the tag check does not start.
* On a match nothing else changes in A+264: PATCH_STATUS keeps state 1 and
  bits 5 and 6 at 0. In A+265 the block copies the key from ``i_auth_key``
  and samples ``i_auth_key_valid``. It then reads the inactive bank again
  and computes the tag.
* The result is visible in cycle A+4960. The check passes when
  ``i_auth_key_valid`` was high in A+265, the computed tag equals
  PATCH_TAG0 to PATCH_TAG7, and PATCH_VERSION is at or above the effective
  floor (below) of cycle A+4959. Otherwise it fails with the reason of the
  first condition in the order KEY, TAG, VERSION that does not hold. With
  the key invalid the check still runs its full length.
* On a pass, PATCH_STATUS shows state 2 and bit 5 and AUTH_STATUS.RESULT
  reads 1 (pass) from A+4960. The bank switches at the first period
  boundary B >= A+4961, with everything a CRC switch does (the lookup of B
  uses the new bank, fallback is cleared, PATCH_SWITCH stamped B+1,
  STATUS.PATCH_SWITCH). In addition the new bank's authenticated flag is set
  and AUTH_FLOOR becomes the larger of AUTH_FLOOR and PATCH_VERSION, both
  from B+1.
* On a fail, PATCH_STATUS shows state 0 and bit 6 from A+4960, AUTH_STATUS
  shows RESULT 2 (fail) and the reason, and the failure count rises by one.
  AUTH_FAIL is stamped A+4960 and STATUS.AUTH_FAIL is set. The table in use
  stays in use and fallback does not change, because the refused table never
  ran.
* At the boundary B of a switch the version is compared again with the
  effective floor of cycle B. If the floor has risen above PATCH_VERSION
  since the pass, the switch is refused with reason VERSION: no switch,
  PATCH_STATUS state 0, bit 5 cleared and bit 6 set, AUTH_STATUS RESULT 2
  with reason VERSION and the count raised, all from B+1, and AUTH_FAIL
  stamped B+1 with STATUS.AUTH_FAIL.

AUTH_FAIL carries data[15:12] = reason and data[11:0] = PATCH_VERSION[11:0].
The reason codes are 1 TAG, 2 VERSION and 3 KEY (0 is none). An ARM clears
AUTH_STATUS.RESULT to 0 from A+2, as it clears PATCH_STATUS bits 5 and 6.
The reason field keeps the reason of the latest failure, and the failure
count counts failures of every reason, saturating at 255. Neither is
cleared by an ARM.

Requests during a check. CANCEL and REVERT act on a check with the tag
check as on a CRC-only check, in every cycle of it.

* Written in an access cycle W from A+1 to A+262, they drop the check before
  the CRC result, as above.
* Written in A+263, the CRC result still shows in A+264. A mismatch is
  handled as above. After a match the tag check is dropped and no tag
  result is shown.
* Written in A+264 to A+4958, they drop the tag check. No tag result, no
  event and no count follow. AUTH_STATUS.RUNNING reads 0 from W+2.
  PATCH_STATUS then shows state 0 after a CANCEL and state 3 (revert
  pending) after a REVERT.
* Written in A+4959, they come too late. The result shows in A+4960 with
  its event and count, and then the request acts on the state that the
  result left: CANCEL drops a pending switch, and REVERT drops it and
  reverts at the first period boundary at or after A+4960.

A drop, the end of a check and a reset clear every register of the block
that holds the key, a padded key, a hash state or the computed tag.

Locks. In every cycle from A+1 to the last cycle in which PATCH_STATUS
reads state 1 or 2, writes of PATCH_DATA, PATCH_ADDR and a second ARM give
PSLVERR, as above. When the check includes the tag check, writes of
PATCH_CRC, PATCH_VERSION and PATCH_TAG0 to PATCH_TAG7 give PSLVERR in the
same cycles and change nothing, so the values that were checked are the
values that switch in. During a CRC-only check these registers stay
writable.

Authenticated flag
^^^^^^^^^^^^^^^^^^

The bank in use carries an authenticated flag. A switch whose check passed
a tag check sets it, and every other switch clears it. AUTH_STATUS.FLAG
shows the flag while a bank is in use and reads 0 while the ROM is.

Two rules keep an unauthenticated table out of the policy once
authentication is required. They are conditions on the state, not pending
requests, so CANCEL, ARM and a failed check cannot drop them.

* The lookup of a period boundary B reads the patch bank only if, in cycle
  B+4, a bank is in use and its flag is set or authentication is not
  required. Otherwise the lookup uses the ROM entry. Fallback applies as
  visible in B+4 either way.
* At a period boundary B at which authentication is required, a bank is in
  use, its flag is clear and no switch is taken, the block reverts to the
  ROM as REVERT does: PATCH_STATUS bit 2 reads 0 from B+1, fallback is
  cleared and PATCH_REVERT (data 0) is stamped B+1. A check, a pending
  switch and a pending REVERT are left in place. A pending REVERT taken at
  the same boundary makes one revert with one PATCH_REVERT. Because the ROM
  is in use afterwards, this revert happens once.

Rollback floor
^^^^^^^^^^^^^^

The effective floor in cycle c is the largest of AUTH_FLOOR in c, the value
of ``i_auth_floor`` in c-1 and the value of an AUTH_FLOOR write that acts in
c, compared as unsigned 32-bit numbers. AUTH_FLOOR is 0 after reset and
never falls. It is raised in two ways:

* a switch at boundary B sets it to the larger of itself and the switched
  table's PATCH_VERSION from B+1;
* a secure write accepted in access cycle W acts in W+1, like a PATCH_CTRL
  write, and sets it to the larger of itself and the written value from
  W+2. A write whose value, after byte strobes, is below AUTH_FLOOR as it
  reads in W gives PSLVERR and changes nothing.

A raise between a pass and its switch that puts PATCH_VERSION below the
effective floor of the switch's boundary refuses the switch with reason
VERSION, as described above. The tag result of A+4960 is judged against
``i_auth_floor`` of A+4958, and a switch at boundary B against
``i_auth_floor`` of B-1. A raise of the pin first presented from A+4959 to
B-1 is therefore seen at the switch and not at the result.

LOCK
^^^^

AUTH_CTRL.LOCK makes authentication required until the next reset. A
secure write of LOCK = 1 accepted in access cycle W acts in cycle W+1, like
a PATCH_CTRL write: authentication is required from W+1, and LOCK reads 1
from W+2. In W+1 it drops a CRC-only check and the pending switch of a
CRC-only check, as a CANCEL written in W would. A pending REVERT stays. An
ARM written after W includes the tag check. With a bank in use that
switched in without a tag check, the two rules of "Authenticated flag" then
move the lookup to the ROM: every lookup whose cycle B+4 is W+1 or later
uses the ROM entry, and the revert is taken at the first period boundary at
or after W+1.

AUTH_CTRL and AUTH_FLOOR take only secure writes, with ``i_pprot[1]`` = 0
in the access. A write with ``i_pprot[1]`` = 1 gives PSLVERR and changes
nothing. Every register can be read by any access.

Reset
^^^^^

A reset drops a check with or without the tag check and clears every
register that holds key material. The banks keep their contents. The patch
state returns to its reset value (ROM in use, bank 1 marked active, no
fallback, authenticated flag clear), so a table that was authenticated
before the reset is used again only after a new check. PATCH_VERSION,
PATCH_TAG0 to PATCH_TAG7 and AUTH_FLOOR read 0, LOCK is clear, and
AUTH_STATUS shows no result, no reason and a failure count of 0. In the
first cycle after reset the effective floor is ``i_auth_floor`` and
authentication is required if ``i_auth_required`` is high, both as
presented in the last reset cycle.

Cap controller
--------------

The cap controller bounds the proposal with a P-state ceiling that it sets
at every cap tick from the prediction of "Power prediction". It picks the
two adjacent P-states lo and hi = lo + 1 whose predicted powers enclose the
budget and a count n of the next ten ticks at hi, so that the prediction
averaged over ten ticks meets the budget to within half a tick's share of
the step between the two. A correction I is added to the budget first. I
integrates the block error EB of "Power prediction", the error of the
prediction against the estimate over the latest block, so the 100 us
average meets the budget in steady state and a step of the budget needs no
integration at all.

At a cap tick B the controller reads the snapshot of B: the effective
budget E committed at B, the table PP with its valid bit, and EB, all as
visible in cycle B, and CAP_CFG and CAP_GAIN as committed at B. Its
state is the correction I (32 bits signed, milliwatts with 8 fraction
bits), lo, n and the pattern position j.

The copy of PP and the valid bit taken at B is PT, which the estimator's
PPB reads. PT is shown from B+1 until the next tick replaces it. Every cap
tick takes the copy, whether CAP_CFG.EN is set or not and also when a
restarting sync later abandons the tick. Reset clears PT to 0 and not
valid, and a table adoption leaves it as it is. With CAP_CFG.EN set and the valid
bit 1 the tick computes, in this order:

* e = EB, saturated to [-32768, 32767]
* pterm = floor(KP x e / 2^ESHIFT) and iterm = floor(KI x e / 2^ESHIFT),
  signed 16 x 16 products with arithmetic shifts, in units of 2^-8 mW
* L = floor(E / 8) x 2^8, and I becomes clamp(I + iterm, -L, L)
* E' = clamp(E + floor((I + pterm) / 2^8), 0, 2^20-1) with the new I
* lo = the highest q with PP[q] <= E', or 0 if there is none
* n = 0 if lo = 15 or PP[lo] > E'; otherwise n is the number of k from 1
  to 10 with 20 (E' - PP[lo]) >= (2k - 1)(PP[lo+1] - PP[lo]), which is
  10 (E' - PP[lo]) / (PP[lo+1] - PP[lo]) rounded half up, from ten
  parallel compares
* the ceiling is lo + 1 if j < n, else lo
* j becomes (j + 1) mod 10

The n upper ticks form one run at the start of every ten, so the pattern
repeats every 100 us, every sliding 100 us window of a settled pattern
holds n upper ticks, and the rail moves twice per 100 us. A new lo or n
applies from the tick that computes it, at the position j reached. A budget
committed at B sets lo and n at the tick of B.

EB holds the error of each block's prediction once. A transient error,
such as that of the windows after a load step, therefore enters I at one
tick, where PPB - P100B would hold it for the ten ticks that its windows
stay in the boxcar and I would integrate it ten times. A step of E, lo or
n moves the prediction and the estimate of a window alike, so it adds no
error. In steady state I moves until every block's prediction meets its
estimate, so PPB equals P100B and lies within half a tick's share of the
step PP[lo+1] - PP[lo] of E. At the reset gains (KP 8192, KI 26214,
ESHIFT 8) I moves by 0.4 EB per tick, a quarter of the block's mean error
per window, and the proportional term adds 0.125 EB to E' of that tick.
The error keeps its meaning whichever of the cap, the policy, the QoS
floor or a limit sets the command, so I moves at every tick with no hold
for a saturated limiter, and the clamp to an eighth of the budget bounds
it. This assumes that the activity per core cycle is the same at lo and
hi. Where it differs, the tables formed after windows at lo and at hi
differ, n moves between ticks and e does not show the offset.

The double-precision model recomputes I, E' and n at every tick in real
arithmetic from the same e, table and state. I is within
1/256 mW of it, E' within 1 mW plus 2/256 and n within 0.5 of the real
count formed from the fixed-point E'.

Holds and restarts:

* With CAP_CFG.EN clear the ceiling seen by the decision is 15, and I,
  lo, n and j hold. A tick with EN set again steps from the held values.
* With EN set and the valid bit 0 the ceiling is 15, and I, lo, n and j
  hold. This covers the time from reset to the first table, so a budget
  written before the first sync cannot hold the cluster in P0.
* A restarting sync in B+1 to B+15 abandons the tick of B, so I, lo, n
  and j stay as they were before B. At every restarting sync j becomes 0,
  and the cap tick at the sync steps with j = 0.
* Reset sets I to 0, lo to 15, n and j to 0, and the ceiling to 15.

A cap tick with EN clear or the valid bit 0 also sets the ceiling to 15,
and the ceiling holds between cap ticks. A decision boundary that is not a
cap tick therefore uses 15 while EN is clear and the ceiling of the latest
cap tick otherwise. If EN is cleared and set again with no cap tick in
between, that is the ceiling of the last tick before the clear.

CAP_STATE and CAP_CORR show lo, n, j and I as they stand after the
write-back of the latest cap tick, from B+16, and CAP_STATE shows the
valid bit as visible in the cycle of the read.

Between P1 (gated idle) and P2 of the reset table half a tick's share is
over 3% of every budget between the two powers, so budgets in that pair
cannot be held to 3% by a pattern of ten ticks in 100 us. For every other
pair of the reset table it is under 3%; the largest, P2 to P3, is about
2.1% at a budget equal to the power at P2.

Decision value
--------------

At every decision boundary the decision is formed from the proposal and the
cap ceiling as they stand after this boundary's updates:

* capped = min(proposal, ceiling), reason CAP if the ceiling is below the
  proposal, else the proposal's reason
* decision = max(capped, QOS_FLOOR), reason FLOOR if QOS_FLOOR > capped

Limits
------

Each limit has an active flag and a ceiling, both registers. An inactive
limit's ceiling is 15.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Limit
     - Active
     - Ceiling
   * - BRAKE
     - synchronized ``i_pwr_brake``: pin high in cycle c shows active in
       cycle c+3
     - BRAKE_PSTATE
   * - TRIP
     - set by an accepted temperature >= TRIP_TEMP, cleared by one below
       TRIP_TEMP - THERM_HYST (floor 0); visible the cycle after the ack
     - TRIP_PSTATE
   * - DROOP
     - droop level 3 in cycle c shows active in cycle c+1
     - DROOP_PSTATE
   * - ILIM
     - ``i_reg_ilim`` high in cycle c, or the hold counter non-zero in
       cycle c, shows active in c+1; the counter loads ILIM_HOLD while the
       alert is high and counts down to 0 otherwise
     - ILIM_PSTATE
   * - THROTTLE
     - as TRIP with THROT_TEMP
     - THROT_PSTATE
   * - PEAK
     - at each estimator result, P1us > PEAK_POWER; visible the cycle after
       the result and held until the next result
     - PEAK_PSTATE
   * - VMAX
     - ceiling below 15; for a commit at B, visible from B+2
     - highest P-state whose VID <= VMAX, or 0
   * - STALE
     - at a period boundary with no accepted temperature since the previous
       one, a counter increments; active while it is >= STALE_PERIODS
       (0 disables); an accepted temperature clears it; visible next cycle
     - STALE_PSTATE

A limit's ceiling follows a change of its P-state field with the same
delay as VMAX. An acknowledge in cycle c counts toward the period boundary
at c+1 or later. An acknowledge accepted in a period boundary cycle clears
the STALE counter, and that boundary does not increment it. The counter
saturates at 15. At S0 the counter counts the time since reset as a period.
Every limit that becomes active sets its sticky bit in STATUS[23:16]. A
limit that lowers the command sets STATUS.EMERG, which reads 1 from the
cycle after ``o_cmd_emerg`` is high. One LIMIT_ON event per
cycle carries data[7:0] = the limits that became active in that cycle and
data[15:8] = all active limits, stamped in the cycle they first show active.

Thermal sensor. A one-cycle ``o_therm_req`` leaves in cycle S0+400k+1 for
every window k. An ``i_therm_ack`` in a later cycle while the request is
outstanding is accepted: ``i_therm_temp`` becomes the latest temperature,
visible the next cycle, and the request is answered. An acknowledge with no
request outstanding is ignored. A request still outstanding at the next
request is replaced. STATUS.THERM_LOST reads 1 from cycle r+2 for a
replacing request in cycle r. The latest temperature
resets to 0.

Command register
----------------

The command register has one writer. With load(c) true in cycle B+15 of a
decision that was not abandoned, and base(c) = decision if load(c) else
cmd(c):

* cmd(c+1) = min(base(c), every limit ceiling in cycle c)
* reason(c+1) = the code of the limit with the smallest ceiling below
  base(c), ties broken BRAKE, TRIP, DROOP, ILIM, THROTTLE, PEAK, VMAX,
  STALE; if no ceiling is below base(c), the decision's reason on a load,
  else reason(c)
* emerg(c+1) = a limit binds and cmd(c+1) < cmd(c)
* ``o_cmd_valid(c+1)`` = load(c) or emerg(c+1)

So the command never exceeds the ceilings of the cycle before, a limit that
lands in cycle B+15 still wins over the load, a limit landing in B+16 lowers
the command in B+17, and the command rises only at B+16.

Sequencer
---------

The sequencer moves the regulator, FLL, clock gate and retention from the
settled state toward the command. It keeps its own copy of the P-state table
and latches the target's trimmed VID, ratio, mode and trim u (see "Trims"
below; with TRIM_EN clear u is 0 and the trimmed VID is the table VID).

Steps. A transition to target T with entry (V, R, mode), V the trimmed
VID, takes the first applicable step of this list, one at a time:

1. the requested ratio is above R: request R and wait for lock;
2. T is P0 or P1 and the clock is not gated: gate;
3. T is P0 and retention is off: assert retention;
4. the requested VID or the settled VID differs from V: request V and wait
   for settle;
5. T is not P0 and retention is on: release retention;
6. the requested ratio is below R: request R, when allowed, and wait for
   lock;
7. T is active and the clock is gated: ungate;
8. otherwise the transition is done: the settled P-state becomes T (logs
   DVFS_DONE with data T).

This raises voltage before frequency, lowers frequency before voltage,
gates before the voltage moves when entering P1, and gates, then retains,
then lowers the voltage when entering P0. Leaving reverses the order.

Handshakes. A request pulses ``o_reg_req`` or ``o_fll_req`` for one cycle
with a new tag (incremented per port, 4 bits) and holds VID or ratio. Only
an acknowledge or lock carrying the current tag counts. The settle wait
ends on an acknowledge or on a timeout of N = abs(V - V0) x SLEW_CPS +
SETTLE_MARGIN cycles, where V0 is the settled VID if V is above it (a
raise) and the previous requested VID otherwise. N is formed in the cycle
before the request with the SLEW_CPS and SETTLE_MARGIN active in that
cycle. A lock wait that reaches LOCK_TIMEOUT cycles logs LOCK_TMO, sets
STATUS.LOCK_TMO and re-issues the same ratio with a new tag. LOCK_TIMEOUT
is compared with its active value in every cycle of the wait.

Settled VID. The settled VID is a lower bound on the rail. Every VID request
sets it to min(settled VID, V). It becomes V only on the settle acknowledge
with the current tag or on the timeout. A VID request made while a settle
wait is open abandons that wait, and the bound does not rise for it. Step 6
is allowed only when maxratio(settled VID) >= R, the droop level is 0, the
arbiter's next command is not below T, and R is at most the brake ratio or
the synchronized brake is low. In every cycle the requested
ratio is at most maxratio(settled VID), with maxratio over the sequencer's
table copy and the trims in force of that cycle (see "Trims"). The
voltage-transition flag is high from the cycle of a VID request to the
cycle in which its wait ends, both included.

Trims. When the sequencer starts or redirects a transition to T in cycle c,
it latches u = t_T, the requested trim of T in cycle c (see "Vmin trim"),
and V = VID_T - u with VID_T from its table copy. u is 0 for P0 and P1 and
for the transition that an adoption's copy starts. The sequencer keeps, per
P-state j, the trim in force f_j (0 to 15; f_0 = f_1 = 0), and
maxratio(v) is the ratio of the highest P-state j whose VID_j - f_j is at
most v, or the ratio of P0 if there is none. f changes only as follows,
each in the cycle stated:

* a VID request for T that shows in cycle r sets f_T to max(f_T, u) from
  r, so a lower trimmed VID is in force in the cycle its request leaves,
  the cycle in which the settled VID falls to it;
* a settle wait that ends in cycle e while the requested VID equals the
  target's V sets f_T to u from e+1, the cycle in which the settled VID
  rises to V, so a higher trimmed VID is in force only when its settle wait
  ends;
* in a cycle c of a transition in flight with no settle wait open and both
  the requested and the settled VID equal to V, f_T becomes u from c+1 (a
  target whose trimmed VID the rail already holds, so step 4 has nothing
  to do);
* in an idle cycle c, f_j becomes min(f_j, t_j) from c+1 for every j other
  than the settled P-state;
* an adoption's copy in cycle c sets every f_j to 0 from c+1.

So the invariant holds in its trimmed form: in every cycle the requested
ratio is at most maxratio(settled VID) over VID_j - f_j. The VMAX limit
compares the untrimmed table VIDs.

Trim moves. When the sequencer is idle at an active k, the command is k and
t_k differs from f_k, it starts a trim move: a transition to k with u =
t_k. The ratio, gate and retention already fit k, so the move takes step 4
alone, the request of V = VID_k - t_k, and then step 8 (DVFS_DONE with data
k). A downward move (t_k > f_k) does not start in a cycle in which the
droop level is 1 or above. A trim move is a transition like any other: it
is in flight and busy, one at a time, superseded and redirected by the
rules below, with the voltage-transition flag and the guard set during its
settle wait.

Trim redirect. While a transition to T is in flight and t_T has fallen
below the latched u, the transition is redirected to T with u = t_T and
V = VID_T - u (REDIRECT, data T x 16 + T). So a fall, backoff or clear
during a downward move redirects it at once to the new, higher VID.

Targets. A transition is in flight from its start to its step 8. When
idle and the command differs from the settled P-state, or a trim move is
due, the sequencer starts a transition to the command. While a transition is in flight:

* a command below T redirects the transition to the command (REDIRECT,
  data {old T, new T}); a lock wait goes on only if the new ratio is not
  below the requested one, and a settle wait only if the new VID equals the
  requested one; otherwise a lower ratio is requested at once and the steps
  continue from the top;
* a command above T waits; when the transition completes, the sequencer
  starts a transition to the command as it is then, so only the newest
  decision is kept;
* a raise held at step 6 is redirected to the command when the command
  differs from T, whether it is above or below T;
* a requested trim of T below u redirects the transition to T with the
  lower trim (trim redirect, above).

Brake fast path. In a cycle in which the synchronized brake is high and the
requested ratio is above the brake ratio, the FLL request register loads
the brake ratio with a new tag. The brake ratio is the ratio of
BRAKE_PSTATE in the table copy, both as they were in the cycle before. The
request shows in cycle p+3 for a pin high in cycle p. The sequencer then
waits for its lock. The command drops in p+4 and the sequencer redirects on
it as on any lower command.

While the synchronized brake is high, no FLL request carries a ratio above
the brake ratio. Step 6 with R above the brake ratio is held until the
brake falls, as a raise held for any other reason, so the rules for a held
raise under "Targets" apply to it. Every other source of a request keeps
the ratio at or below the requested one or loads the brake ratio:

* step 1 and a redirect request a ratio below the requested one;
* an adoption's drop requests a ratio below the requested one;
* the boot's two requests carry P0's ratio, which is the requested ratio
  throughout them;
* a lock timeout re-issues the requested ratio, or the ratio loaded with it
  in that cycle;
* a trim move, a trim redirect, a start and a table copy request no ratio.

So for a synchronized brake high in cycle c (the pin high in c-2), the
requested ratio in c+1 is at most the brake ratio of the decision of c,
whatever the step. A pin high from p on therefore holds ``o_fll_ratio`` at
or below the brake ratio from p+3 for as long as it stays high.

Table adoption. A committed table that differs from the sequencer's copy in
a VID or a ratio is adopted only while idle: first the ratio drops to what
the new table allows at the settled VID with every trim in force taken as
0, under the old table, and its lock is awaited; then the new table is
copied (TABLE_ADOPT), every trim in force becomes 0 and the trim unit
clears every requested trim; then a transition to the command starts, even
when the command is the settled P-state, with u = 0. A
command change during an adoption waits for that transition, and a lower
command does not cut the adoption short. A commit that changes neither
column is dropped without a transition.

Boot. Out of reset the clock is gated, retention is on, the requested ratio
is P0's (50), the requested VID, both tags, the settled VID, the settled
P-state, every trim in force and u are 0, and a transition to BOOT_PSTATE
is in flight. The FLL and the regulator are not reset with the block,
so the FLL may still run at the ratio it had before the reset, and a
request made before the reset may still lock after it, with any tag.

The boot therefore requests P0's ratio twice before any VID request. It
requests P0's ratio and waits for a lock with that request's tag (the first
boot lock), then requests P0's ratio again with the next tag and waits for
a lock with that tag (the second boot lock). No VID is requested before the
second boot lock. Until its first settle wait ends, every VID wait is the
full range, 255 x SLEW_CPS + SETTLE_MARGIN cycles, and acknowledges are
ignored. The boot then releases retention, sets the ratio, waits for lock
and ungates.

The FLL must meet these rules, on which the boot relies:

* it locks the requests it takes in order, and sends no lock for a request
  after the lock of a newer one;
* after a request has shown, it sends a lock for at most one request older
  than that one, because a new request supersedes the older ones.

A lock of a request made before the reset can then end the first boot wait,
but never the second, so the voltage moves only once the FLL has reached
P0's ratio. Without the second rule an FLL that still holds two requests
from before the reset, with tags 1 and 2, could end both waits.

A lock timeout in either boot wait logs LOCK_TMO and re-issues P0's ratio
with the next tag, as in any lock wait, and that same wait then goes on for
the new tag. A timeout in the first wait therefore does not count as the
first boot lock, and one in the second wait does not count as the second.
The boot lock waits are part of the transition, so a lower command
redirects them as any other. Because P0's ratio is the lowest of the reset
table, which the copy holds throughout the boot, the new target's ratio is
never below the requested one, so no ratio is requested for the redirect
and the open wait goes on. A redirect changes T and nothing else of the
boot: the second request, the second boot lock and every step after it
follow as without the redirect, toward the new T.

Events. The sequencer has two event lanes, and each raises at most one
event a cycle. Both lanes feed the event log as sources of their own, so
every sequencer event is logged or counted as a drop.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Event
     - Lane
     - Data
   * - DVFS_DONE
     - DVFS
     - T, the new settled P-state
   * - REDIRECT
     - DVFS
     - old T x 16 + new T (T x 16 + T for a trim redirect)
   * - TABLE_ADOPT
     - DVFS
     - 0
   * - LOCK_TMO
     - DVFS_LOCK
     - the tag of the request that timed out (0 to 15)

REDIRECT, TABLE_ADOPT and DVFS_DONE never fall in one cycle, because a
redirect needs a transition in flight that does not complete in that cycle,
and a table is copied only while no transition is in flight. A lock timeout
can fall in the cycle of a REDIRECT, never in that of a DVFS_DONE or
TABLE_ADOPT, because both need the lock wait to be over.

Sequencer cycles
~~~~~~~~~~~~~~~~

The sequencer makes one decision in every cycle. In cycle c it reads its
own state and these inputs of cycle c: the command cmd(c)
(``o_cmd_pstate``), the arbiter's next command cmd(c+1), the droop level
L(c), the synchronized brake (the pin of cycle c-2), the settle acknowledge
and the lock with their tags, the committed table and the active DVFS
configuration. What it decides shows in cycle c+1: a request on
``o_reg_req`` or ``o_fll_req``, a new value of ``o_clk_gate``,
``o_retain`` or ``o_settled_pstate``, and an event, which is stamped c+1.
LIVE's busy bit in cycle c is 1 while a transition or an adoption is in
flight in c, so it reads 0 from the cycle in which DVFS_DONE is stamped.

We use these terms for cycle c:

* A lock wait is open from the cycle r in which an FLL request shows to the
  cycle of a lock with its tag, both included. Its count is c - r.
* A settle wait is open from the cycle r in which a VID request shows to
  the cycle in which it ends, both included. It ends in the cycle of an
  acknowledge with the current tag (outside the boot) or in r+N, when its
  count N - (c - r) reaches 0.
* The transition waits while a lock wait is open and R is not below the
  requested ratio, or a settle wait is open and V equals the requested VID.
* The brake acts when the synchronized brake is high and the requested
  ratio is above the brake ratio. It holds a raise when the synchronized
  brake is high and R is above the brake ratio.
* The boot phase is first from cycle 0 to the cycle of the first boot lock,
  due in the cycle after it, second from the cycle in which the second
  request shows to the cycle of the second boot lock, and done from the
  cycle after that on, all bounds included.

The decision of cycle c follows these rules:

1. Steps. While a transition is in flight, the first applicable step is
   taken, unless the transition waits, the brake acts, or the boot phase is
   not done in c. Step 4 is not taken while the open settle wait ends
   in c or has count 1 (a VID request never shows in the cycle in which
   the previous settle wait ends), and step 6 is not taken while it is not
   allowed (the raise is held, which includes a raise held by the brake).
   In either case no step is taken in c.
   Step 8 completes the transition: the settled P-state shows T, DVFS_DONE
   is stamped and the sequencer is idle, all from c+1.
2. Redirect. While a transition is in flight and step 8 is not taken in c,
   it is redirected if cmd(c) < T, or if the raise is held in c and
   cmd(c) differs from T. T becomes cmd(c), with its entry from the table
   copy and u = t_cmd(c), and REDIRECT is stamped c+1. A redirect to a lower
   command cancels the step of cycle c. If the new ratio is below the
   requested one and the brake does not act, the FLL request loads the new
   ratio in c. If it is not redirected to the command and t_T(c) < u, it
   is redirected to T with u = t_T(c) (trim redirect): REDIRECT with data
   T x 16 + T is stamped c+1 and the step of cycle c is cancelled; no
   ratio is requested for it.
3. Brake. When the brake acts, the FLL request loads the brake ratio and
   no step or adoption step is taken in c. No rule loads a ratio above the
   brake ratio in a cycle in which the synchronized brake is high. If the
   sequencer is idle and starts nothing in c, the next idle cycle starts a
   transition to the command even when it equals the settled P-state.
4. Lock timeout. When a lock wait is open, no lock with the current tag
   arrives in c and its count is at least LOCK_TIMEOUT, LOCK_TMO is stamped
   c+1 and the FLL request loads in c. It carries the brake ratio, the
   redirect's ratio or step 1's ratio when one of these loads in c, and the
   requested ratio otherwise, so exactly one request leaves. The boot phase
   does not change on a timeout.
5. Boot. In cycle 0 the FLL request loads P0's ratio. In a cycle in which
   the boot phase is first and the open lock wait ends on a lock with the
   current tag, the phase is due from c+1. In a cycle in which it is due,
   the FLL request loads P0's ratio and the phase is second from c+1. In a
   cycle in which it is second and the open lock wait ends on a lock with
   the current tag, it is done from c+1.
6. Idle. If an adoption is pending and the committed table differs from
   the copy in a VID or a ratio, the adoption runs from c+1. Otherwise a
   pending adoption is dropped, and if cmd(c) differs from the settled
   P-state, or the brake made a transition due, or a trim move is due (the
   settled P-state k is active, cmd(c) = k, t_k(c) differs from f_k, and
   t_k(c) < f_k or L(c) = 0), a transition to cmd(c) with u = t_cmd(c)
   starts and is in flight from c+1.
7. Adoption. In a cycle with no open lock wait in which the brake does not
   act, the FLL request loads maxratio(settled VID) of the new table, with
   every trim in force taken as 0, if the requested ratio is above it.
   Otherwise the new table is copied, TABLE_ADOPT is stamped c+1, every
   f_j is 0 from c+1, and a transition to cmd(c), with its entry from the
   new table and u = 0, is in flight from c+1.
8. Trims in force. f changes as listed under "Trims" above, from the cycle
   stated there. In cycle c the sequencer reads t(c), the requested trims
   of cycle c, and step 6 compares R with maxratio(settled VID) over the
   trims in force of cycle c.

A commit at B that changes the configuration (CFG_COMMIT) makes an
adoption pending from B+2, whatever the sequencer is doing. A transition in
flight runs to its end first.

The table below gives the result of these rules for each cause. Cycle 0 is
the first cycle after reset, r is the cycle in which a request shows, l the
cycle of a lock with the current tag and e the cycle in which a settle wait
ends.

.. list-table::
   :header-rows: 1
   :widths: 46 34 20

   * - Cause
     - Result
     - Cycle
   * - idle, the command differs from the settled P-state, first in cycle c
       (B+16 for a decision)
     - first step of the transition
     - c+2
   * - lock with the current tag in l, transition in flight
     - next step, or settled P-state and DVFS_DONE
     - l+2
   * - settle wait ends in e
     - next step, or settled P-state and DVFS_DONE
     - e+2
   * - gate or retention change shows in g
     - next step, or settled P-state and DVFS_DONE
     - g+1
   * - step 4 due in cycle c while the open settle wait of another VID
       (left by a redirect) ends in c or runs out in c+1
     - VID request, e the end of that wait
     - e+2
   * - FLL request in r with no lock by r+LOCK_TIMEOUT
     - LOCK_TMO and the retry
     - r+LOCK_TIMEOUT+1
   * - LOCK_TMO stamped in t
     - STATUS.LOCK_TMO reads 1
     - t+1
   * - command below T first shows in c, transition in flight and not
       completing in c
     - REDIRECT, and the lower ratio if it is below the requested one
     - c+1
   * - the same, no lower ratio requested
     - next step for the new T
     - c+2
   * - command differs from T in a cycle c in which the raise is held
     - REDIRECT
     - c+1
   * - held raise, c the first cycle in which step 6 is allowed
     - ratio request
     - c+1
   * - DVFS_DONE stamped in x, command then differing from the new settled
       P-state
     - first step of the next transition
     - x+2
   * - brake pin high in p, the brake acts in p+2
     - brake ratio request
     - p+3
   * - brake pin high from p on, step 6 with R above the brake ratio due in
       any cycle c from p+2 while the synchronized brake is high
     - no request; the raise is held and is redirected on a command
       differing from T (REDIRECT)
     - c+1
   * - commit at B with a changed VID or ratio, sequencer idle in B+2
     - adoption's ratio drop, or TABLE_ADOPT
     - B+4
   * - lock of the adoption's ratio drop in l
     - TABLE_ADOPT
     - l+2
   * - TABLE_ADOPT stamped in t
     - first step of the transition
     - t+1
   * - idle at active k, command k, t_k first differs from f_k in c, and
       t_k < f_k or L(c) = 0
     - trim move's VID request (step 4)
     - c+2
   * - VID request with u > f_T shows in r
     - f_T = u, settled VID = V
     - r
   * - settle wait ends in e, requested VID equal to V
     - f_T = u, settled VID = V
     - e+1
   * - t_T first below u in c, transition in flight, not completing in c,
       cmd(c) not below T and the raise not held with cmd(c) differing
       from T
     - REDIRECT (T x 16 + T)
     - c+1
   * - the same
     - VID request of the higher VID (unless the open settle wait ends in
       c+1 or has count 1 in c+1)
     - c+2

The boot runs as follows with no lower command, no brake and no lock
timeout. N0 is 255 x SLEW_CPS + SETTLE_MARGIN (1,060 cycles with the reset
configuration).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Step
   * - 0
     - reset values as above, busy; no step is taken
   * - 1
     - FLL request, ratio 50, tag 1
   * - l1+2, l1 the lock with tag 1 (the first boot lock)
     - FLL request, ratio 50, tag 2
   * - l2+2, l2 the lock with tag 2 (the second boot lock)
     - VID request, VID of BOOT_PSTATE, tag 1
   * - e+2, e = l2+2+N0
     - ``o_retain`` low
   * - e+3
     - FLL request, ratio of BOOT_PSTATE, tag 3, if step 6 is allowed in e+2
   * - l3+2, l3 the lock with tag 3
     - ``o_clk_gate`` low
   * - l3+3
     - settled P-state BOOT_PSTATE, DVFS_DONE (data BOOT_PSTATE), idle

A lock with tag 1 from a request made before the reset, arriving in cycle 1
or later, is the first boot lock. A lock timeout in the first wait moves
the tags of every later row on by one, and so does one in the second
wait.

Budget and telemetry
--------------------

A budget transfer (``i_budget_valid`` and ``o_budget_ready`` high in cycle
c) sets the pending budget, visible in c+1. At every decision boundary B the
pending budget visible in B becomes active. Both reset to 0xFFFFF.

A telemetry record is loaded at the end of B+16 for every issued decision
and shows from B+17. It holds until taken (``o_tel_valid`` and
``i_tel_ready`` high in one cycle). If a record is still valid and not taken
in cycle B+16, the new one replaces it, the drop counter increments
(saturating at 255), STATUS.TEL_DROP is set and TEL_DROP (data = drop count)
is stamped B+17. The port never stalls the schedule.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - instance_id
     - ``i_instance_id``
   * - ts
     - ``i_gtime[39:0]`` in cycle B
   * - period_bnd, cap_tick
     - kind of boundary
   * - emerg, reason, cmd
     - command register in cycle B+16
   * - settled
     - settled P-state in cycle B+16
   * - cap_ceil
     - cap ceiling after this boundary
   * - temp, p100
     - snapshot of cycle B
   * - budget
     - effective budget E committed at B (the allocation when no lease is
       in force)
   * - drops
     - drop counter including this record's drop, if any
   * - alloc
     - allocation A committed at B
   * - g_in, g_out
     - amounts borrowed (sum of both sides) and lent by the lease in force
       from B

Budget borrowing
----------------

A capped cluster may run on budget that an adjacent cluster leaves unused,
without the allocator in the loop. Each instance has two link sides, west
and east. The chip joins the east side of instance i to the west side of
instance i+1, in a chain or a ring, and ties the inputs of an unused side
to 0. Every instance still enforces the budget that the allocator handed
out, except for what it has lent or borrowed for the current lease, and the
sum of the budgets the instances enforce never exceeds the sum handed out
except in the two cases bounded below.

Everything here is off after reset (BORROW_CFG is 0). An instance with
BORROW_CFG at 0 sends nothing on its links, its effective budget equals its
allocation, and it behaves as the rest of this document states without
this section.

Link messages
~~~~~~~~~~~~~

A side carries one ``link_msg_t`` a cycle in each direction (``o_link_w``
and ``i_link_w``, ``o_link_e`` and ``i_link_e``).

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - valid
     - 19
     - a message is present this cycle
   * - kind
     - 18
     - 0 REQ, 1 GRANT
   * - tag
     - 17:16
     - the lease the message belongs to, see below
   * - amount
     - 15:0
     - milliwatts

Outputs are registers and every message is valid for exactly one cycle.
The receiver registers ``i_link_w`` and ``i_link_e`` before it uses them,
and the chip may add up to four register stages on a long link. A message
on ``o_link`` in cycle c is therefore on the neighbour's ``i_link`` in one
cycle from c to c+4, and the one-way latency from the cycle in which the
sender decides to the cycle in which the receiver holds the message is 2
to 6 cycles. A message on ``i_link`` in cycle c is judged in cycle c+1.
The rules below give cycles on the ports.

Lease and exchange
~~~~~~~~~~~~~~~~~~

A lease covers exactly one cap-tick interval, from a cap tick T to the next
cap tick. It is agreed in an exchange in the last 66 cycles before T. The
exchange has its own cycles and never touches the decision schedule of
"Timebase and decision schedule". All instances share ``i_clk`` and
``i_gsync``, so both ends of a link run the same exchange cycles.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Step
   * - T-66
     - The values used by the exchange are sampled: A, P10, P100, the
       command reason, the current lease and the active configuration.
   * - T-64
     - A borrower sends REQ with amount BORROW_REQ on each enabled side.
   * - T-64 to T-50
     - REQ messages on ``i_link`` with the exchange's tag are accepted.
   * - T-48
     - A lender sends GRANT to every side whose REQ it accepted.
   * - T-48 to T-34
     - GRANT messages on ``i_link`` with the exchange's tag, on a side
       that was sent a REQ, are accepted.
   * - T
     - The lease starts on both ends. The effective budget E, BUDGET_EFF,
       LEASE_W and LEASE_E take the new lease from T+1.

An instance takes part in exchanges once it has seen ``i_gsync`` since
reset. An instance aligned by FREE_START alone, or not aligned, sends
nothing and drops every message it receives. Exchanges run before every
cap tick T that follows its alignment by at least one cap-tick interval,
so the first lease after a sync S starts at S+4000.

The tag of an exchange is 1 + the number of cap ticks after the latest
``i_gsync`` cycle and before the exchange, modulo 4. The count restarts in
every ``i_gsync`` cycle, whether that sync restarts the grid or not. The
first exchange after a sync therefore carries tag 1, and after any sync
every instance that takes part agrees on the tag.

Request. An instance is capped in an exchange when the command's reason
was CAP in any cycle after the previous exchange's T-66 (or after reset) up
to and including this T-66. It asks when BORROW_EN is set and either it is
capped, or, from the values of T-66, it holds a loan that it uses: G_in of
the current lease is above 0 and max(P10, P100) > A - BORROW_HYST
(signed). A cap that alternates between two P-states sets the reason to
CAP only at some decisions, so a single sample cycle would miss it. It then sends REQ with R = BORROW_REQ on each side whose enable
is set. An instance that sends a REQ is a borrower in this exchange and
never grants in it. A REQ it receives is accepted and left unanswered.

Grant. An instance that sent no REQ answers each REQ it accepted with one
GRANT on the same side in cycle T-48, also when the amount is 0. Its
surplus is

* S = clamp(A - max(P10, P100) - LEND_MARGIN, 0, LEND_MAX) from the values
  of T-66, if LEND_EN and CAP_CFG.EN are set, A has come from a budget
  transfer since reset (the transfer committed at a decision boundary) and
  the instance is not capped in this exchange,
* S = 0 otherwise.

A lender that is capped needs its whole allocation, and its measured power
is held near A - G_out by its own cap, so without the reason term it would
keep lending G_out - LEND_MARGIN after its load rises.

With one accepted REQ of amount R the grant is min(R, S). With a REQ on
each side, each side's grant is min(R of that side, floor(S/2)). G_out of
the new lease, per side, is the amount sent.

Borrowed amount. A GRANT is clamped to the R that was sent on its side.
G_in of the new lease, per side, is that clamped amount, or 0 where no
GRANT was accepted. G_in is the sum over both sides (17 bits) and G_out the
sum of the amounts lent (at most LEND_MAX, so 16 bits).

Effective budget. E = clamp(A - G_out + G_in, 0, 0xFFFFF), with A the
allocation committed at the boundary and G_out, G_in of the lease in force
from that boundary. E is formed at every decision boundary and replaces the
budget in the snapshot at B, so the quantizer's headroom, the cap error
and the telemetry's budget field use E. A mailbox transfer changes A, and
with it E, at the next decision boundary, inside a lease too. With no lease
E = A.

A lease ends at the next cap tick, where the next lease (possibly empty)
starts. A cap tick without a completed exchange starts an empty lease.
Configuration commits never end a lease. A commit at T takes effect for the
exchange before the next cap tick, and the lease agreed before T runs to
its end.

Dropped messages
~~~~~~~~~~~~~~~~

A valid message on ``i_link`` of a side is dropped when:

* the instance does not take part (not aligned by a sync), or the side's
  enable is clear,
* it is a REQ outside cycles T-64 to T-50 of an exchange, carries another
  tag, or arrives on a side that already had a REQ accepted in the
  exchange,
* it is a GRANT outside cycles T-48 to T-34, carries another tag, arrives
  on a side that already had a GRANT accepted in the exchange, or arrives
  on a side that was sent no REQ in the exchange,
* it is judged in the cycle of a restarting sync.

Each drop increments the side's 16-bit counter in LINK_DROPS (saturating)
from cycle c+2 for a message in cycle c. Each side has a LINK_ERR flag,
set after reset. A drop on a side whose flag is set clears the flag, sets
STATUS.LINK_ERR and logs LINK_ERR stamped c+2, data[0] for west and data[1]
for east, both bits when both sides log in one cycle. The flag is set again
at a cap tick T that completes an exchange in which nothing was dropped on
that side in judging cycles T-66 to T-1. A drop judged in cycle T itself
is judged against the flag before the re-arm and leaves the flag clear.

Lease events
~~~~~~~~~~~~

A side has a lease in, or out, while its G_in, or G_out, is above 0. When
the four flags {east out, east in, west out, west in} change at a cap tick,
a restarting sync or a sync that ends an exchange, LEASE is logged stamped
one cycle later, with data[3:0] the flags from that cycle and data[7:4] the
flags before it. A change of amount without a change of flags is not
logged, and the status registers and telemetry show amounts. Reset clears
the lease without an event.

Resets and syncs
~~~~~~~~~~~~~~~~

* A restarting sync in cycle S' reaches every instance in the same cycle.
  Each abandons an exchange in progress, including one whose tick is S'
  itself, and the lease in force ends at S' without a successor.
* Instances joined by a link must run the same PERIOD, so that a sync
  restarts both or neither. PERIOD becomes active only at a sync, so the
  same value written into both takes effect in both in one cycle. With
  different PERIODs a sync can land on the period phase of one neighbour
  and restart the other. The restarting one abandons the exchange while the
  other completes it, and the bound under "Conservation" then fails for up
  to one lease.
* A sync that is on the grid, period and cap tick changes nothing here
  except the tag count.
* A reset clears the lease, the exchange, the drop counters and the tag.
  The instance restarts with E = A and takes part again from its next sync.
  Messages that reach it meanwhile are dropped and counted.

Conservation
~~~~~~~~~~~~

At every decision boundary, the sum over the instances of E is at most the sum of
the budgets the allocator handed out. For an instance whose A has not come
from a budget transfer since reset the handed-out budget counts in place of
its E. Two cases can exceed this, each for at most one lease plus the 48
cycles from a GRANT to its lease:

* A lender reset after it sent a GRANT. It restarts with E = A while the
  borrower keeps the grant. The excess is at most the G_out of the lender's
  lost leases (the lease in force and one agreed for the next tick), and
  ends at the cap tick that ends the last of them, at most 4,048 cycles
  after the reset.
* An allocation lowered below G_out inside a lease. E clamps at 0, and the
  excess G_out - A lasts from the boundary that commits A until the lease
  ends, at most 4,000 cycles.

Borrower resets, dropped GRANTs and a clamp at 0xFFFFF only lower the sum.

Issue hints
-----------

The tensor engine's issue stage knows a few cycles ahead that a large step
in active lanes will issue. It tells the block on ``i_issue_hint``, and the
block raises ``o_pre_stretch`` from PRE cycles before the step until HOLD
cycles after it, so that the first edge of the droop meets a slowed clock.
The clock generator stretches the cluster clock while ``o_pre_stretch`` or
``o_droop_stretch`` is high. ``o_pre_stretch`` is a separate output, and
nothing in this section feeds the droop responder, so ``o_droop_stretch``
and ``o_droop_throttle`` keep the timing of "Droop responder" under any hint
traffic.

With HINT_CFG.HINT_EN clear, hints are ignored, ``o_pre_stretch`` stays low
once the stretch already scheduled has run out, and the counters of hints
(HINT_VALID to HINT_CLIPPED) do not move.
HINT_EN is clear after reset, so the block then behaves as the rest of this
document states without this section.

The hint port
~~~~~~~~~~~~~

``i_issue_hint`` is a level {valid, lead, step}, synchronous to ``i_clk``.
The engine holds valid high in every cycle while a large step is pending and
drops it, or moves on to the next step, in the cycle after the step issues.
lead is the number of cycles from the present cycle to the step's first
issue cycle as the engine now expects it (0 to 31). The engine counts lead
down only for its own cycles that actually pass, so while the cluster clock
is stretched lead holds and the issue cycle it names moves later. step gives
the size of the step as step + 1 sixteenths of the MAC array, so 15 is the
full array. The port has no backpressure and the block never stalls the
engine.

Judging a hint
~~~~~~~~~~~~~~

Every cycle h in which valid is high is a hint of its own, judged with the
values visible in cycle h+1: the active HINT_CFG, ``o_clk_gate``, the
settled P-state (``o_settled_pstate``) and the command (``o_cmd_pstate``).
With HINT_EN clear the hint is ignored. Otherwise it is counted in
HINT_VALID and has exactly one outcome, checked in this order:

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Outcome
     - Condition
     - Counter
   * - gated
     - ``o_clk_gate`` is high
     - HINT_GATED
   * - P-state
     - max(settled P-state, command) < PSTATE_MIN
     - HINT_PSTATE
   * - step
     - step < STEP_MIN
     - HINT_STEP
   * - late
     - the window below is empty
     - HINT_LATE
   * - absorbed
     - the window has no new cycle
     - HINT_ABSORBED
   * - clipped
     - the new cycles exceed the allowance left
     - HINT_CLIPPED
   * - taken
     - otherwise
     - HINT_TAKEN

The command is the P-state that the sequencer moves toward, so during a
raise the P-state test uses the target and not the settled point, whose
clock may already run near the target's speed.

Window. A hint in cycle h with lead L names the issue cycle I = h + L. Its
window is the cycles from max(I - PRE, h + 3) to I + HOLD - 1, both
included. The window is empty when L + HOLD <= 3, and a hint with lead
below PRE + 3 loses the first cycles of its window by design. The last
cycle of a window is at most h + 62.

New cycles. The schedule is the set of cycles in which ``o_pre_stretch``
will be high. It is the union of the windows of all taken hints. The new
cycles of a hint are the cycles of its window that the schedule does not
hold once every hint of an earlier cycle has been judged. A taken hint adds
its window to the schedule.

Timing. ``o_pre_stretch`` is high in cycle c exactly when c is in the
schedule as it stands after the hints of cycles up to c - 3 have been
judged. A taken hint of cycle h with L - PRE >= 3 therefore raises
``o_pre_stretch`` in cycle h + L - PRE, and one with a shorter lead in cycle
h + 3. A reset clears the schedule, so a window cut by a reset does not
resume.

A level hint held over several cycles names the same issue cycle while the
clock runs, so its later cycles are absorbed. When a stretch holds lead for
a cycle, the issue cycle moves one later and the window gains one new cycle
at its end, which is charged. The stretch therefore ends HOLD cycles after
the real issue cycle.

Allowance
~~~~~~~~~

A hint source that misbehaves must not hold the clock stretched. Allowance
windows of 400 cycles are counted from the end of reset: the first cycle in
which ``i_rst_n`` is high starts window 0, and window k starts 400k cycles
later. The phase has no meaning outside this unit and does not follow the
grid or ``i_gsync``.

The allowance left, AL, is set to the DUTY_MAX visible in the first cycle of
each window. A committed DUTY_MAX is therefore taken only at a window start,
and lowering it in mid-window cannot raise the stretch above the bound
below. The hint of cycle h is charged in cycle h + 2 against AL of that
cycle: with n new cycles (n > 0) it is taken if n <= AL, and AL becomes
AL - n in the next cycle, unless that cycle starts a window. A clipped,
absorbed or refused hint charges nothing. A window taken in one allowance
window runs to its end in the next.

Bound. A charge in cycle t adds cycles no later than t + 60, so the cycles
with ``o_pre_stretch`` high in an allowance window are at most its DUTY_MAX
plus 60 cycles of windows charged in the window before.

Counters and events
~~~~~~~~~~~~~~~~~~~

Eleven counters of 48 bits, in HINT_CNT_LO and HINT_CNT_HI, count:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - n
     - Name
     - Counts
   * - 0
     - HINT_VALID
     - hints judged with HINT_EN set
   * - 1
     - HINT_TAKEN
     - taken hints
   * - 2
     - HINT_ABSORBED
     - hints with no new cycle
   * - 3
     - HINT_LATE
     - hints with an empty window
   * - 4
     - HINT_GATED
     - hints refused for the clock gate
   * - 5
     - HINT_PSTATE
     - hints refused for the P-state
   * - 6
     - HINT_STEP
     - hints refused for the step
   * - 7
     - HINT_CLIPPED
     - hints clipped by the allowance
   * - 8
     - PRE_CYCLES
     - cycles with ``o_pre_stretch`` high
   * - 9
     - DROOP_PRE
     - droop entries that found ``o_pre_stretch`` high
   * - 10
     - DROOP_BARE
     - droop entries that found ``o_pre_stretch`` low

A droop entry is a cycle c in which the droop level L(c) of "Droop
responder" is 1 or above and L(c-1) was 0, that is, a rise of
``o_droop_stretch``. It is counted in DROOP_PRE if ``o_pre_stretch`` is high
in cycle c, else in DROOP_BARE. PRE_CYCLES, DROOP_PRE and DROOP_BARE count
whatever HINT_EN is.

The hint of cycle h is counted in a read completed in cycle h + 3 or later.
A cycle c with ``o_pre_stretch`` high, and a droop entry in cycle c, are
counted in a read completed in cycle c + 1 or later.

The counters behave as the residency histograms, with their own controls.
They saturate at 2^48 - 1 and set their sticky overflow bit (HINT_CNT_HI
bit 31). STATUS.HINT_OVF is set only when an overflow bit goes from 0 to 1.
While CTRL.HINT_FREEZE is set no counter counts. CTRL.HINT_CLEAR zeroes
every counter and overflow bit in the next cycle, also while frozen, and a
clear and an increment in the same cycle leave 0. The counters are read
live.

HINT_CLIP. An allowance window with at least one clipped hint, following a
window without one or starting at the end of reset, logs HINT_CLIP in the
first cycle of the next window, with data = the number of hints clipped in
it (at most 400). The next window with clips logs nothing while every
window between has clips, so a flood of hints gives one record and the
counters hold the rest. STATUS.HINT_CLIP is set with the record. An
allowance window cut by a reset logs nothing. HINT is the eleventh source
of the event log, after LINK.

HINT_STATUS shows AL as a hint charged in the read cycle would see it, and
the DUTY_MAX in force for the present allowance window.

Reset and configuration
~~~~~~~~~~~~~~~~~~~~~~~

``o_pre_stretch`` is low during reset and the schedule is cleared. A hint
presented in a cycle in which ``i_rst_n`` is low is ignored. A hint in the
first cycle after reset is judged in the second with the reset
configuration, which has HINT_EN clear. The counters, AL, the allowance
phase and the clip state are reset.

HINT_CFG and HINT_DUTY are shadowed and committed with the rest. A commit
at B changes how hints of cycle B and later are judged, while DUTY_MAX
waits for the next allowance window start. Stretch already in the schedule
runs out whatever the new configuration says.

Vmin trim
---------

The table VIDs carry a guard band for the slowest silicon, the hottest
corner and aging. The trim lowers the VID of an active P-state one step at a
time while the timing margin that the cluster actually has stays above a
target, and raises it again when the margin falls short or the rail droops.
The trim unit decides the trims, the sequencer puts them on the rail (see
"Sequencer") and the estimator corrects its factors for them (see
"Estimator").

With TRIM_CFG.TRIM_EN clear every trim is 0, the sequencer requests the
table VIDs, the estimator uses the table factors, the trim counters do not
move and no TRIM_BACKOFF is logged. TRIM_EN is clear after reset, so the
block then behaves as the rest of this document states without this
section.

Terms
~~~~~

* Each active P-state k (P2 to P15) has a requested trim t_k of 0 to 15 VID
  steps, kept by the trim unit, and a trim in force f_k, kept by the
  sequencer. t_0, t_1, f_0 and f_1 are always 0.
* VID_k is the VID of k in the sequencer's table copy. The trimmed VID of k
  is VID_k - t_k.
* The bound of k is b_k = min(TRIM_MAX, VID_k - TRIM_VID_MIN), or 0 if
  VID_k < TRIM_VID_MIN. A t_k above the b_k of cycle c is set to b_k from
  c+1, which no counter counts. A rise never passes b_k.
* E_w = S0+400(w+1) is the first cycle after estimator window w.
* T is the sequencer's target, which equals the settled P-state while the
  sequencer is idle. Busy is LIVE's busy bit: a transition, a trim move or
  an adoption is in flight.
* L(c) is the droop level of "Droop responder" in cycle c. A droop rise is
  a cycle c with L(c) > L(c-1).
* Stale means that the STALE limit is active. The temperature is the latest
  temperature.

All values of this section are those visible in the cycle named, and the
configuration is the active one.

Measurement
~~~~~~~~~~~

The headroom of monitor s for the code presented in cycle c is
h_s(c) = margin_s(c) - TARGET_s (signed, -63 to 32), with the margin of
"Droop responder" and the TRIM_TARGET active in cycle c+1. The headroom of
the code, h(c), is the smallest h_s(c) over the monitors whose TRIM_MASK bit
is set in cycle c+1. The smallest headroom of window w, H_w, is the
smallest h(c) over the codes presented in the cycles of window w, S0+400w to
S0+400w+399.

The trim unit takes the codes from the droop responder's input register and
counts the ones itself, so the droop path has the same logic, load and
timing with trims as without, and nothing of the trim unit reaches the droop
responder.

Clean time
~~~~~~~~~~

Window w is at k, for an active k, when all of these hold:

* TRIM_EN is set in every cycle of window w and in E_w+1;
* in every cycle of window w the settled P-state is k and ``o_clk_gate`` is
  low;
* busy is 0 in every cycle of windows w - TRIM_BLANK to w (windows before
  window 0 count as not busy), so no window that starts within TRIM_BLANK
  windows after the end of a transition is at any state.

A window at k is clean when also, in every cycle of it, L is 0,
``o_pre_stretch`` is low and the temperature is not stale, and H_w >=
TRIM_UP_HYST.

Each active k has a clean count n_k of 0 to 255 windows. In cycle E_w+1,
for the k at which window w is, if any:

* if H_w < 0, the window is a fall: t_k becomes t_k - 1 if t_k > 0, and n_k
  becomes 0;
* otherwise, if the window is not clean, n_k becomes 0;
* otherwise n_k becomes min(n_k + 1, 255).

Both show from E_w+2. A window that is at no state changes no count, so a
state keeps its count while the cap moves the cluster to another state and
back. Stretched cycles, droop and a stale temperature restart the count of
the state at which they happen, because the margin shown under a stretched
clock is bought by the slower clock.

Rises
~~~~~

A rise slot is cycle d = B+16 of a cap tick B whose decision is not
abandoned. In d, ``o_cmd_pstate`` and ``o_cmd_reason`` show the command
that the tick loaded in B+15. For k the settled P-state in d, t_k rises by
one when in d:

* TRIM_EN is set, busy is 0 and k is active;
* f_k = t_k;
* n_k >= max(TRIM_CLEAN, 1);
* the hold-off count is 0, L(d) = 0 and the temperature is not stale;
* t_k + 1 <= b_k;
* ``o_cmd_pstate`` differs from k, or the stay count s(d) below is 10;
* ``o_cmd_reason`` is not CAP, or k = 15, or t_k <= t_(k+1);
* no fall, backoff or clear applies to k in d.

Then t_k + 1 and n_k = 0 show from d+1, and the trim temperature TT_k takes
the temperature of cycle d. A rise changes nothing of the command or of
B+16. The sequencer puts the new trim on the rail by a trim move if the
command is k. Otherwise the transition that the command starts leaves k
at its old trim, and the next transition into k latches the new one, so
under a cap pattern a trim changes between visits to its state and never
during one.

The trim unit keeps a stay count S (0 to 10) and the settled P-state K of
the latest rise slot. In every rise slot d, for k the settled P-state in d
(P0 and P1 included):

* s(d) = min(S + 1, 10) if k = K, and 1 otherwise;
* from d+1, S is 0 if t_k rises in d and s(d) otherwise, and K is k.

S and K change in no other cycle. They count whatever TRIM_EN and the other
conditions are, and no fall, backoff or clear changes them. A state that
the command holds therefore rises at most once in ten
cap ticks, and a state that the command leaves can rise at every visit.

The condition on t_(k+1) keeps the cap from moving its pair up to a state
whose trim lags, because a rise under CAP never leaves t_k more than one
above t_(k+1). With any other reason it does not apply, so the trim of a
state at which the policy, the QoS floor or a limit holds the cluster is
bounded by b_k alone.

Backoff and hold-off
~~~~~~~~~~~~~~~~~~~~

A droop rise in cycle c, with TRIM_EN set in c and T of cycle c active, is
a backoff at T:

* t_T becomes t_T - min(t_T, TRIM_BACKOFF) if L(c) = 1, and 0 if L(c) >= 2;
* n_T becomes 0;
* the hold-off count loads TRIM_HOLDOFF.

All three show from c+1. If the hold-off count was 0 in c, a TRIM_BACKOFF
record with data T x 16 + L(c) is stamped c+1 and STATUS.TRIM_BACKOFF reads
1 from c+2. A backoff inside the hold-off of an earlier one is counted and
not logged, so a droopy load cannot flood the log. A rise of the level
within a droop (1 to 2, 2 to 3) is a backoff of its own, which clears t_T.

The hold-off count (0 to 255) decreases by one in every window start cycle
S0+400w in which it is above 0 and no backoff loads it. No rise takes place
while it is above 0. A droop crossing on the code presented in cycle C
raises L in C+2, so its backoff shows in C+3.

T is the target because during a transition the rail moves toward the
target's trimmed VID, and while idle T is the settled P-state.

Clears
~~~~~~

Every t_k and every n_k is 0 from cycle c+1 when in cycle c:

* TRIM_EN is clear;
* HINT_EN is clear and was set in c-1, or DUTY_MAX is below its value in
  c-1, so a commit at B that clears HINT_EN or lowers DUTY_MAX clears every
  trim from B+2, because a trim learned under pre-stretched launches would
  meet an unstretched one;
* the temperature is stale;
* the sequencer copies an adopted table (TABLE_ADOPT stamped c+1), so every
  requested trim and every trim in force is 0 from the cycle in which
  TABLE_ADOPT is stamped.

While TRIM_EN is clear the hold-off count is 0 as well.

A t_k above 0 and its n_k are 0 from c+1 when the temperature of cycle c
differs from TT_k by more than TRIM_TEMP_BAND. While the temperature is
stale no trim is above 0, so rises wait until the sensor answers again.

In one cycle and for one k: a clear wins, and a fall or backoff that meets
it is not applied; otherwise a fall and a backoff both apply, t_k becoming
max(t_k - 1 - (the backoff's step), 0), or 0 for a backoff at level 2 or 3;
a rise applies only alone.

Trim moves
~~~~~~~~~~

The sequencer starts a trim move when it is idle at an active k, the
command is k and t_k differs from f_k. A downward move (t_k > f_k) does not
start in a cycle with L >= 1. The move requests the trimmed VID of k and
ends with DVFS_DONE (data k). A fall, backoff or clear that lowers t_T below
the trim that the transition in flight latched redirects it at once to the
higher VID. The rules and cycles are under "Sequencer".

Counters and events
~~~~~~~~~~~~~~~~~~~

Four counters of 48 bits, in TRIM_CNT_LO and TRIM_CNT_HI, count:

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - n
     - Name
     - Counts
   * - 0
     - RISES
     - rises
   * - 1
     - FALLS
     - falls that lowered a trim above 0 and met no clear
   * - 2
     - BACKOFFS
     - backoffs, logged or not
   * - 3
     - CLEARS
     - cycles in which a clear sets at least one trim above 0 to 0

A change decided in cycle c (shown from c+1) is counted in a read completed
in cycle c+1 or later. The counters behave as the hint counters, with their
own controls. They saturate at 2^48 - 1 and set their sticky overflow bit
(TRIM_CNT_HI bit 31), and STATUS.TRIM_OVF is set only when an overflow bit
goes from 0 to 1. While CTRL.TRIM_FREEZE is set no counter counts.
CTRL.TRIM_CLEAR zeroes every counter and overflow bit in the next cycle,
also while frozen, and a clear and an increment in the same cycle leave 0.

TRIM is the twelfth source of the event log, after HINT. Its only event is
TRIM_BACKOFF.

TRIM_REQ_LO and TRIM_REQ_HI show t_k, TRIM_FORCE_LO and TRIM_FORCE_HI show
f_k, and TRIM_STATUS shows the hold-off count, each as visible in the cycle
in which the read completes.

Trim cycles
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 46 34 20

   * - Cause
     - Result
     - Cycle
   * - window w at k with H_w < 0
     - t_k - 1 (if above 0), n_k 0; FALLS
     - E_w+2
   * - window w at k, H_w >= 0
     - n_k steps or restarts
     - E_w+2
   * - cap tick B, rise conditions met in B+16
     - t_k + 1, n_k 0, TT_k; RISES
     - B+17
   * - rise slot B+16 of cap tick B
     - S (0 after a rise, else s(B+16)) and K
     - B+17
   * - droop rise in c, T active, TRIM_EN set
     - t_T lowered or 0, n_T 0, hold-off loaded; BACKOFFS
     - c+1
   * - the same, hold-off count 0 in c
     - TRIM_BACKOFF stamped; STATUS.TRIM_BACKOFF reads 1 in c+2
     - c+1
   * - commit at B that clears TRIM_EN or HINT_EN or lowers DUTY_MAX
     - every t_k and n_k 0; CLEARS if a trim was above 0
     - B+2
   * - temperature stale first in c
     - every t_k and n_k 0
     - c+1
   * - temperature accepted in a, differing from TT_k by more than
       TRIM_TEMP_BAND
     - t_k and n_k 0
     - a+2
   * - TABLE_ADOPT stamped in x
     - every t_k and every f_k 0
     - x
   * - t_k first differs from f_k in c, sequencer idle at k, command k,
       L(c) = 0 or t_k < f_k
     - trim move's VID request
     - c+2
   * - window w at k is a fall, sequencer idle at k and t_k = f_k before
     - trim move's VID request
     - E_w+4
   * - rise at B+16 with ``o_cmd_pstate`` k, L(B+17) = 0
     - trim move's VID request; f_k + 1 and the settled VID lowered
     - B+19
   * - VID request of a downward move shows in r
     - f_k = u and settled VID = VID_k - u
     - r
   * - settle wait of an upward move ends in e
     - f_k = u and settled VID = VID_k - u; DVFS_DONE in e+2
     - e+1
   * - t_T first below the latched trim u in c, transition in flight and
       not completing in c, no redirect to the command in c
     - REDIRECT (data T x 16 + T); VID request of the higher VID in c+2
       unless an open settle wait ends in c+1 or has count 1 there
     - c+1
   * - trim in force of the settled P-state changes, first visible in x
     - the estimate of the first window w with S0+400w >= x uses it; its
       P1us is visible from S0+400(w+1)+64
     - 
   * - requested trim t_q changes, first visible in x
     - the table formed at the end of the first window w with S0+400w >= x
       uses it; visible from S0+400(w+1)+192
     - 

Reset and configuration
~~~~~~~~~~~~~~~~~~~~~~~

A reset sets every t_k, f_k, n_k and TT_k, the stay count S and its state
K, the hold-off count, the counters and their overflow bits to 0 and both
sets of the estimator's corrected factors to the table's. A trim move cut by a reset does not resume: the boot requests the
untrimmed VID of BOOT_PSTATE with the full-range wait of "Sequencer".

TRIM_CFG, TRIM_CFG2, TRIM_TARGET, TRIM_RSQ and TRIM_LR are shadowed and
committed with the rest. By the target rule a commit at B is refused whole,
as under "Configuration and commit", when the shadow TRIM_EN is set and
either TRIM_MASK is 0 or a monitor s with its TRIM_MASK bit set has
TARGET_s not above GTH1 of s plus HYST (shadow DROOP_GTH and DROOP_REL).
During a trim move the guard set applies, and such a target would trip the
droop responder at every downward step.

Visit counters
--------------

The visit counters record how often the cluster visited each of the 4,096
policy states, so that the policy can be retrained offline on real
traffic. Counting runs in one bank while software reads a finished epoch
from the other, so no visit is lost to a readout.

Visits
~~~~~~

A visit is a period boundary B whose decision completes, that is, one
whose command register loads in B+15 because no restarting sync falls in
B+1 to B+15. Decision boundaries that are only cap ticks are not visits.
The visit's index is the 12-bit index that the policy looked up for B (see
"Quantizer" and "Policy").

A completed period boundary is counted when VISIT_CFG.VISIT_EN is set in
the active configuration visible in cycle B+15 and the reset sweep (below)
writes no address in B+15 or later, that is B+15 >= R+2049. Otherwise it is missed. A boundary abandoned by a
restarting sync is neither counted nor missed. VISIT_EN is clear after
reset, so the block behaves as without the counters until software sets it
and commits.

Banks and entries
~~~~~~~~~~~~~~~~~

There are two banks, 0 and 1, of 4,096 entries. At any time one bank is
live and the other is held. Visits are counted only in the live bank, and
the readout and the clear sweep touch only the held bank. After reset bank
0 is live.

An entry is a 39-bit word {p, c[5:0], d[31:0]}: the 32-bit count d, six
check bits c and an overall parity bit p. Entry i of a bank is word i[10:0]
of the bank's macro i[11]. Each bank therefore takes two one-port macros of
2,048 words of 39 bits, and a macro's read data appears in the cycle after
its read request.

The code is a SECDED Hamming code. Data bit k (0 to 31) has the 6-bit column
H[k], the k-th value in increasing order of the 6-bit values with two or
more bits set (3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17, ... 31, 33, 34,
35, 36, 37, 38):

* c[j] is the XOR of the d[k] with H[k] bit j set;
* p is the XOR of all 38 bits of d and c.

A zero count encodes to the all-zero word. A stored word {p, c, d} is
checked with the syndrome s = c XOR (the check bits computed from d) and q
= the XOR of all 39 stored bits:

* s = 0 and q = 0: no error;
* q = 1 and s = 0, s a power of two, or s = H[k] for some k: a single-bit
  error, corrected (flip d[k] if s = H[k]; otherwise d is correct);
* any other case (q = 0 with s not 0, or q = 1 with s not a column and not
  a power of two): a double-bit error, not corrected.

Increment
~~~~~~~~~

Every counted visit makes one read-modify-write of its entry in the bank
latched at B, which is the live bank after any swap taken at B (see
"Epochs"):

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - B
     - the bank is latched
   * - B+16
     - read request of the entry
   * - B+17
     - the word is checked and corrected
   * - B+18
     - the count is incremented: d + 1, or d if d = 2^32 - 1
       (saturating), or 1 after a double-bit error
   * - B+19
     - write request of the new count with its code

A single-bit error is corrected in the written word and counted. A
double-bit error restarts the count at 1, is counted, sets STATUS.VISIT_ECC
(readable from B+19) and logs VISIT_ECC stamped B+18 with data {3'b0, bank,
index[11:0]}. A count already at 2^32 - 1 stays there and the increment is
counted as saturating.

Boundaries are at least 16 cycles apart even across a restarting sync, so
the increment of B has written back before the next one reads, and there
is no bypass.

Sweeps
~~~~~~

The macros are not reset. A sweep writes the all-zero word to every
address of its macros, one address a cycle.

* The reset sweep writes address a of all four macros in cycle R+1+a (a =
  0 to 2,047), where R+1 is the first cycle with ``i_rst_n`` high. It runs
  from R+1 to R+2048.
* VISIT_CTRL.CLEAR written in an access completing in cycle c starts the
  clear sweep of the held bank in s = c+1, except in the cycles B to B+3
  of a swap taken at B, where it starts in B+4 (on the new held bank).
  The sweep writes address a of both macros of that bank in cycle s+a and
  runs from s to s+2047. The bank is latched at s, so the sweep never
  touches the live bank.
* A CLEAR written while a sweep runs, or while a deferred clear waits,
  does nothing more.

A sweep runs in every cycle of those ranges. HELD_CLEAR reads 0 from the
first cycle of a clear sweep and 1 from the cycle after its last write. It
reads 1 after the reset sweep, and 0 from B+1 of a taken swap. The held
epoch fields (below) read 0 from the first cycle of a clear sweep.

Epochs
~~~~~~

VISIT_CTRL.SWAP written in an access completing in cycle c asks for a swap
at the first period boundary B >= c+1. SWAP_PEND reads 1 from c+1 to B. At
B the swap is taken if HELD_CLEAR reads 1 in B and no sweep runs in B;
otherwise it is refused: nothing changes, the refused count in
VISIT_STATUS increments (saturating at 0xFFFF, readable from B+1) and
SWAP_PEND clears. A swap is judged at a period boundary whether or not its
decision later completes.

A taken swap makes the held bank live for the visit of B and every later
one, and passes the old live bank to the readout in cycle B+4, after its
last increment has written back (a restarting sync S' = B0+16 to B0+19 may
take a swap while the increment of B0 is still in flight, and that
increment stays in the old bank). From B+4 the readout reads the new held
bank, its epoch fields show in the registers below, and EPOCH_READY reads 1.
EPOCH_READY clears at the first cycle of a clear sweep, so it stays 0 in
B+4 when a CLEAR written in B to B+3 starts its sweep there. Software therefore
sets SWAP, waits for EPOCH_READY, reads the entries and the epoch fields,
writes CLEAR and waits for HELD_CLEAR before the next SWAP.

Each bank keeps the fields of its epoch. They start at reset (all zero
in both banks, bank 0's table as visible in R+1), and at a taken swap B
the new live bank's fields restart in B+4 (all zero, the table as visible
in B+4). The registers below show the fields of the bank that the readout
reads: the held bank, and from B+4 of a taken swap the new held bank.
After a swap taken at B the old bank is live up to cycle B and the new one
from B+1.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - counted
     - visits counted, 32 bits, saturating; updated in B+16
   * - missed
     - completed period boundaries missed (VISIT_EN clear, or the reset
       sweep not ended), 32 bits, saturating; updated in B+16
   * - first, last
     - ``i_gtime`` in cycle B of the first and the latest counted visit, 64
       bits each, 0 while none; updated in B+16
   * - table
     - the policy table at the start: PATCH_STATUS bits 4:2 (fallback,
       active bank, patch active), and the CRC of the active patch bank
       (0 when the ROM is in use)
   * - changes
     - changes of PATCH_STATUS bits 4:2 between one cycle and the next
       during the epoch, 16 bits, saturating
   * - saturating
     - increments that found 2^32 - 1, 16 bits, saturating; updated in
       B+18
   * - single, double
     - single- and double-bit errors found in the bank's words by its
       increments (updated in B+18) and by VISIT_DATA reads (updated in the
       read's completing cycle), 16 bits each, saturating
   * - (all)
     - readable from the cycle after the update

A change of PATCH_STATUS bits 4:2 first visible in cycle x counts in the
epoch that is live in x, except that the epoch starting at B counts no
change visible in B+1 to B+4, which its start table already shows. So a
patch switch, a revert or a fallback entry or exit at the boundary of a
swap is in the new epoch's start table and in neither epoch's changes. The
CRC of the active patch bank is PATCH_CRC_CALC as visible in the latest
cycle in which bits 3:2 changed to a state with the patch active.

Readout
~~~~~~~

VISIT_ADDR (12 bits) selects an entry of the held bank and VISIT_DATA
returns its count. The entry at VISIT_ADDR is fetched ahead of the read: a
fetch issued in cycle f reads the macro in f and makes the entry valid from
f+2. Fetches are issued as follows:

* a VISIT_ADDR write completing in cycle c drops the fetched entry and
  issues a fetch of the new address in c+1;
* a VISIT_DATA read that completes in cycle c with a valid entry
  increments VISIT_ADDR (wrapping from 4,095 to 0) and issues the fetch of
  the next address in c;
* in the cycle after a sweep's last write, and in B+4 of a taken swap, the
  entry at VISIT_ADDR is fetched.

The fetched entry, and a fetch in flight, are dropped at the first cycle of
a sweep and at a taken swap's boundary B, where a fetch issued in B itself
is dropped too. While a sweep runs, and in B+1 to
B+3 of a taken swap, no fetch is issued and a VISIT_ADDR write only loads
the address; the fetch follows at the sweep's end or in B+4.

A VISIT_DATA read whose access phase is in cycle a:

* completes in a with PSLVERR and data 0 if a sweep runs in a (no address
  change and no fetch);
* else completes in a if the entry is valid in a, with the corrected count
  (single-bit error) or the raw count d with PSLVERR (double-bit error),
  and counts the error in the held epoch;
* else waits, and the same rules apply in the next cycle.

A read that completes in the boundary cycle B of a taken swap returns the
entry fetched from the old held bank, and the fetch that it issues in B is
dropped. Back-to-back reads of successive entries therefore complete with
no wait state once the first fetch is done, and a read whose setup phase is
in the cycle after a VISIT_ADDR write has one wait state. A VISIT_ADDR
write whose byte strobes cover none of bits 11:0 changes nothing and issues
no fetch. A clear sweep that starts in B+4 of a taken swap holds back that
cycle's fetch until the sweep ends, and EPOCH_READY then reads 0 from B+4.

Reset and configuration
~~~~~~~~~~~~~~~~~~~~~~~

Reset makes bank 0 live, clears SWAP_PEND, the deferred clear, the fetched
entry, VISIT_ADDR and every epoch field and count, and starts the reset
sweep. HELD_CLEAR reads 0 during the reset sweep and 1 after it.
EPOCH_READY reads 0. VISIT_CFG is shadowed and committed like the rest of
the configuration. VISIT_CTRL, VISIT_ADDR and VISIT_DATA act at once. The
counters never move the decision path, the command or B+16.

Event log
---------

Records are 64 bits: {ts[39:0], code[7:0], data[15:0]}. Each of the
thirteen sources (in order SCHED, DROOP, ARB, DVFS, DVFS_LOCK, POLICY, REGS,
BTPORT, LEASE, LINK, HINT, TRIM, VISIT) raises at most one event a cycle. DVFS and DVFS_LOCK are the
sequencer's step and lock lanes. An event is stamped in the cycle given for
it in this document, and its ts is ``i_gtime[39:0]`` of that cycle.

Pending queues. Every source has its own two-entry pending queue. An event
stamped in cycle c enters its queue at the end of c, so it can be written to
the FIFO from c+1 on. It is dropped when its queue holds two entries at the
start of c and neither of them is written to the FIFO in c. A queue never
drops an event for any other reason, and a full FIFO only stops the queues
from draining.

Writer. At most one record a cycle is written to a 128-entry FIFO. In cycle
c the candidates are taken from the state at the start of c, in this
priority:

* EPOCH, when due (below);
* OVERFLOW, when events have been dropped since the last OVERFLOW record and
  no pending queue holds two entries at the start of c;
* the oldest entry of the first non-empty queue in source order.

The candidate is written in c if the FIFO has room and the FIFO's RAM port
is free in c. There is room when fewer than 128 records are held at the
start of c, or when an EVT_LO read pops a record in c. The port is not free
in the cycle after a pop that found two or more records at the start of its
cycle, because the RAM then fetches the next oldest record for EVT_LO. A
candidate that is not written stays due and competes again in the next
cycle.

OVERFLOW waits while a queue is full so that a source raising an event
every cycle cannot turn every freed slot into another drop. The OVERFLOW
record written in cycle c has ts = ``i_gtime[39:0]`` of c and data = the
number of events dropped in cycles before c since the previous OVERFLOW
record, saturating at 0xFFFF. Drops in c itself count toward the next one.

An EPOCH record (ts = {16'b0, ``i_gtime[63:40]``}, data 0) is due from the
second cycle out of reset, with ``i_gtime[63:40]`` of the first, and from
the cycle after any cycle in which ``i_gtime[63:40]`` differs from its value
in the cycle before, with the new value. A change while one is due replaces
its value.

Drops. Every dropped event increments the drop count in EVT_COUNT (bits
31:16, saturating at 0xFFFF, visible from c+1 for a drop in c) and sets
STATUS.EVT_OVF. The bit reads 1 from cycle c+1 for an event dropped in
cycle c, so ``o_irq`` rises in c+1 when IRQ_EN.EVT_OVF is set.

Full FIFO. With 128 records held, a record is written only in a cycle in
which EVT_LO pops one. The freed slot goes to the candidate of the pop cycle
p, by the priority above. If none is due at the start of p, no record is
written in p+1 (the fetch), and the slot goes to the first candidate from
p+2 on. Sequencer events take slots and are dropped by the same rules as
every other source, at the stamps given under "Sequencer".

Reading EVT_LO pops the oldest record, returns bits 31:0 and latches bits
63:32 for EVT_HI. An empty FIFO (no record held at the start of the cycle)
reads 0 and pops nothing. A pop and a write in one cycle both take place,
and EVT_COUNT bits 7:0 in cycle c give the records held at the start of c.

Residency histograms
--------------------

Every cycle out of reset, unless CTRL.HIST_FREEZE is set, the bins of the
settled P-state, the droop level and ``o_issue_throttle`` each count one.
Counters are 48 bits, saturate, and set a sticky overflow bit (HIST_HI bit
31) and STATUS.HIST_OVF. STATUS.HIST_OVF is set only when an overflow bit
goes from 0 to 1, so after a W1C it stays clear while a saturated bin keeps
counting, until another bin overflows or the bins are cleared. CTRL.HIST_CLEAR zeroes every counter and overflow
bit in the next cycle; a clear and an increment in the same cycle leave 0.
A count read in cycle c includes every cycle before c. HIST_LO and HIST_HI
are read live, so software sets HIST_FREEZE to read a coherent 48-bit
value.

Registers
---------

APB4 accesses complete with no wait state, except in the first cycle after
reset and for VISIT_DATA reads (see "Visit counters"). A read returns the values visible in the cycle in
which it completes, and a write is visible from the next cycle. The patch
lock is judged in the completing cycle. ``o_pready``, ``o_prdata``,
``o_pslverr`` and ``o_irq`` are driven from registers through logic, not
straight from a register. PSLVERR is returned for an unmapped address, a
write to a read-only register, PERIOD out of range, the patch port
cases above, the cases of "Authenticated patch tables" and the VISIT_DATA
cases of "Visit counters"; such writes change nothing. The authentication
cases are judged in the completing cycle, like the patch lock. Reads of write-only registers
return 0. Byte strobes apply to every writable register except PATCH_DATA.
W1S bits set on 1 and ignore 0. In STATUS a hardware set and a W1C clear in
the same cycle leave the bit set. A sticky STATUS bit reads 1 from the cycle
after its event is stamped. The exception is CFG_ERR, which reads 1 from
its stamp cycle B+1. The PERIOD range check applies to bits 6:0 after byte
strobes, and bits 31:7 are ignored.

LIVE's cap ceiling field shows the ceiling that a cap tick B computes in
B+10 to B+15, and the ceiling written back by the latest completed tick in
every other cycle. A tick abandoned by a restarting sync S' in B+10 to
B+15 shows its ceiling up to S' - 1 and the old one again from S', and a
tick abandoned in B+1 to B+9 shows none. A read of the field in B+10 to
B+15 therefore depends on ``i_gsync`` in the same cycle, with no register
between them.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x414C4250
     -
   * - 0x004
     - VERSION
     - RO
     - 0x00010500
     -
   * - 0x008
     - INSTANCE
     - RO
     - strap
     - [7:0] i_instance_id
   * - 0x00C
     - CTRL
     - RW
     - 0
     - [0] COMMIT_REQ (W1S, cleared at commit), [1] FREE_START (W1S, reads
       0), [2] HIST_FREEZE (RW), [3] HIST_CLEAR (W1S, reads 0), [4]
       HINT_FREEZE (RW), [5] HINT_CLEAR (W1S, reads 0), [6] TRIM_FREEZE
       (RW), [7] TRIM_CLEAR (W1S, reads 0)
   * - 0x010
     - STATUS
     - W1C
     - 0
     - [0] CFG_ERR, [1] PARITY_ERR, [2] CRC_ERR, [3] LOCK_TMO, [5]
       EVT_OVF, [6] HIST_OVF, [7] TEL_DROP, [8] RESYNC, [9] THERM_LOST,
       [10] EMERG, [11] PATCH_SWITCH, [12] DROOP, [13] LINK_ERR, [14]
       HINT_OVF, [15] HINT_CLIP, [23:16] limit sticky bits, [24]
       TRIM_OVF, [25] TRIM_BACKOFF, [26] VISIT_ECC, [27] AUTH_FAIL
   * - 0x014
     - IRQ_EN
     - RW
     - 0
     - same layout as STATUS
   * - 0x018
     - LIVE
     - RO
     -
     - [3:0] command, [7:4] reason, [11:8] settled P-state, [13:12] droop
       level, [14] sequencer busy, [15] policy fallback, [16] aligned,
       [23:20] cap ceiling (15 while the committed CAP_CFG.EN is clear),
       [31:24] active limits
   * - 0x01C
     - TEMP
     - RO
     - 0
     - [11:0] latest temperature
   * - 0x020
     - PERIOD
     - RW
     - 4
     - [6:0] grid steps, 1 to 64, active at the next sync
   * - 0x024
     - PERIOD_ACT
     - RO
     - 4
     - [6:0]
   * - 0x028
     - BUDGET_ACT
     - RO
     - 0xFFFFF
     - [19:0] allocation A committed at the last decision boundary, mW
   * - 0x02C to 0x038
     - POWER_1US, POWER_10US, POWER_100US, POWER_1MS
     - RO
     - 0
     - [19:0] P1us, P10, P100, P1ms
   * - 0x03C
     - UTIL
     - RO
     - 0
     - [15:0] U10
   * - 0x040
     - TEL_DROPS
     - RO
     - 0
     - [7:0] telemetry drop counter
   * - 0x044
     - BUDGET_EFF
     - RO
     - 0xFFFFF
     - [19:0] effective budget E, mW
   * - 0x048
     - LEASE_W
     - RO
     - 0
     - [15:0] G_in from the west side, [31:16] G_out to the west side, of
       the lease in force
   * - 0x04C
     - LEASE_E
     - RO
     - 0
     - the same for the east side
   * - 0x050
     - LINK_DROPS
     - RO
     - 0
     - [15:0] messages dropped on the west side, [31:16] on the east side,
       saturating
   * - 0x054
     - HINT_STATUS
     - RO
     - see text
     - [8:0] allowance left AL, [24:16] DUTY_MAX in force
   * - 0x058
     - POWER_BOX
     - RO
     - 0
     - [19:0] P100B, the 100 us boxcar
   * - 0x05C
     - CAP_STATE
     - RO
     - 0x00F
     - [3:0] lo, [7:4] count n, [11:8] pattern position j, [12] valid bit
       of the predicted table
   * - 0x060
     - TRIM_REQ_LO
     - RO
     - 0
     - [4n+3:4n] requested trim t_n of P-state n, n = 0 to 7 (t_0 and t_1
       read 0)
   * - 0x064
     - TRIM_REQ_HI
     - RO
     - 0
     - [4n-29:4n-32] t_n, n = 8 to 15
   * - 0x068
     - TRIM_FORCE_LO
     - RO
     - 0
     - [4n+3:4n] trim in force f_n, n = 0 to 7 (f_0 and f_1 read 0)
   * - 0x06C
     - TRIM_FORCE_HI
     - RO
     - 0
     - [4n-29:4n-32] f_n, n = 8 to 15
   * - 0x070
     - TRIM_STATUS
     - RO
     - 0
     - [7:0] hold-off count, windows
   * - 0x074
     - CAP_CORR
     - RO
     - 0
     - [31:0] correction I, two's complement, milliwatts with 8 fraction
       bits
   * - 0x080
     - POLICY_CFG
     - RW shadow
     - 0x021
     - [3:0] POLICY_MIN (1), [7:4] SAFE_PSTATE (2), [9:8] SAFE_THROTTLE (0)
   * - 0x084
     - QOS_FLOOR
     - RW shadow
     - 0
     - [3:0]
   * - 0x088
     - CAP_CFG
     - RW shadow
     - 0x081
     - [0] EN (1), [7:4] ESHIFT (8), the right shift of the cap products;
       the other bits read 0 and ignore writes
   * - 0x08C
     - CAP_GAIN
     - RW shadow
     - 0x66662000
     - [15:0] KP (8192), [31:16] KI (26214), both signed
   * - 0x090
     - THERM_TEMP
     - RW shadow
     - 0x069005F0
     - [11:0] THROT_TEMP (1520, 95 degC), [27:16] TRIP_TEMP (1680, 105
       degC)
   * - 0x094
     - THERM_CFG
     - RW shadow
     - 0x43280020
     - [11:0] THERM_HYST (32), [19:16] THROT_PSTATE (8), [23:20]
       TRIP_PSTATE (2), [27:24] STALE_PERIODS (3), [31:28] STALE_PSTATE (4)
   * - 0x098
     - ILIM_CFG
     - RW shadow
     - 0x0FA00006
     - [3:0] ILIM_PSTATE (6), [31:16] ILIM_HOLD (4000)
   * - 0x09C
     - PEAK_CFG
     - RW shadow
     - 0x0A00EA60
     - [19:0] PEAK_POWER (60000 mW), [27:24] PEAK_PSTATE (10)
   * - 0x0A0
     - LIMIT_CFG
     - RW shadow
     - 0x52FF
     - [7:0] VMAX (255), [11:8] BRAKE_PSTATE (2), [15:12] DROOP_PSTATE (5)
   * - 0x0A4
     - DVFS_CFG
     - RW shadow
     - 0x00280004
     - [7:0] SLEW_CPS (4), [31:16] SETTLE_MARGIN (40)
   * - 0x0A8
     - DVFS_LOCK
     - RW shadow
     - 0x07D0
     - [15:0] LOCK_TIMEOUT (2000)
   * - 0x0AC
     - EST_K
     - RW shadow
     - 0x13963
     - [3:0] k_p10 (3), [7:4] k_p100 (6), [11:8] k_p1ms (9), [15:12]
       k_util (3), [19:16] k_act (1), the shift of the activity EWMA
   * - 0x0B0
     - DROOP_REL
     - RW shadow
     - 0x00400002
     - [5:0] HYST (2), [31:16] HOLD (64)
   * - 0x0B4
     - BORROW_CFG
     - RW shadow
     - 0
     - [0] BORROW_EN, [1] LEND_EN, [2] WEST_EN, [3] EAST_EN
   * - 0x0B8
     - BORROW_REQ
     - RW shadow
     - 0
     - [15:0] BORROW_REQ (R, mW), [31:16] BORROW_HYST (mW)
   * - 0x0BC
     - LEND_CFG
     - RW shadow
     - 0
     - [15:0] LEND_MARGIN (mW), [31:16] LEND_MAX (mW)
   * - 0x0C0 + 4s
     - DROOP_TH
     - RW shadow
     - 0x000C1014
     - [5:0] TH1 (20), [13:8] TH2 (16), [21:16] TH3 (12)
   * - 0x0D0 + 4s
     - DROOP_GTH
     - RW shadow
     - 0x000E1216
     - [5:0] GTH1 (22), [13:8] GTH2 (18), [21:16] GTH3 (14)
   * - 0x0E0
     - HINT_CFG
     - RW shadow
     - 0x00078880
     - [0] HINT_EN (0), [7:4] STEP_MIN (8), [11:8] PSTATE_MIN (8), [15:12]
       PRE (8), [20:16] HOLD - 1 (HOLD 8)
   * - 0x0E4
     - HINT_DUTY
     - RW shadow
     - 0x50
     - [8:0] DUTY_MAX (80 cycles per allowance window)
   * - 0x0E8
     - TRIM_CFG
     - RW shadow
     - 0x32642FF0
     - [0] TRIM_EN (0), [7:4] TRIM_MASK (0xF), monitors whose headroom
       counts, [11:8] TRIM_MAX (15), [15:12] TRIM_BACKOFF (2), VID steps,
       [23:16] TRIM_VID_MIN (100), [31:24] TRIM_CLEAN (50 windows)
   * - 0x0EC
     - TRIM_CFG2
     - RW shadow
     - 0x640A0022
     - [3:0] TRIM_BLANK (2 windows), [8:4] TRIM_UP_HYST (2 margin counts),
       [23:12] TRIM_TEMP_BAND (160, 10 degC), [31:24] TRIM_HOLDOFF (100
       windows)
   * - 0x0F0
     - TRIM_TARGET
     - RW shadow
     - 0x1A1A1A1A
     - [5:0] TARGET_0, [13:8] TARGET_1, [21:16] TARGET_2, [29:24] TARGET_3
       (26 each), margin target of each monitor
   * - 0x0F4
     - PRED_CFG
     - RW shadow
     - 0xBB80
     - [23:0] ACT_INIT (48,000), the activity until the first group enters
       after reset (15 events a cycle on every counter under the reset
       weights at a ratio of 1,024); 0 forms no table until then
   * - 0x0FC
     - VISIT_CFG
     - RW shadow
     - 0
     - [0] VISIT_EN
   * - 0x100 + 8n
     - PST_A
     - RW shadow
     - table
     - [7:0] VID, [25:16] ratio
   * - 0x104 + 8n
     - PST_B
     - RW shadow
     - table
     - [15:0] V2, [31:16] VLEAK
   * - 0x180 + 4j
     - EST_W
     - RW shadow
     - 0x04000400
     - [15:0] W[2j], [31:16] W[2j+1] (1024 each)
   * - 0x1C0 + 4g
     - LEAK
     - RW shadow
     - base 1000 + 300g, slope 300
     - [15:0] BASE[g], [31:16] SLOPE[g]
   * - 0x200 + 4j
     - UTIL_EDGE
     - RW shadow
     - 1000 (j+1)
     - [15:0], j = 0 to 6
   * - 0x21C
     - UTIL_HYST
     - RW shadow
     - 100
     - [15:0]
   * - 0x220 + 4j
     - TEMP_EDGE
     - RW shadow
     - 640 + 160j
     - [11:0], j = 0 to 6
   * - 0x23C
     - TEMP_HYST
     - RW shadow
     - 16
     - [11:0]
   * - 0x240 + 4j
     - HEAD_EDGE
     - RW shadow
     - -2000, 0, 2000
     - [20:0] signed, j = 0 to 2
   * - 0x24C
     - HEAD_HYST
     - RW shadow
     - 200
     - [19:0]
   * - 0x250
     - EST_EWMA0
     - RW shadow
     - 0xA306C2E5
     - [15:0] M_p10 (49893), [31:16] M_p100 (41734)
   * - 0x254
     - EST_EWMA1
     - RW shadow
     - 0xC2E58302
     - [15:0] M_p1ms (33538), [31:16] M_util (49893)
   * - 0x280 + 4n
     - TRIM_RSQ
     - RW shadow
     - round(2^32 / VID_n^2) of the reset table
     - [19:0] RSQ_n, n = 2 to 15 (0x288 to 0x2BC); n = 0 and 1 are
       unmapped
   * - 0x2C0 + 4n
     - TRIM_LR
     - RW shadow
     - see "Trim correction"
     - [15:0] LR_n, UQ1.15, n = 2 to 15 (0x2C8 to 0x2FC); n = 0 and 1 are
       unmapped
   * - 0x300
     - PATCH_CTRL
     - W1S
     - 0
     - [0] ARM, [1] REVERT, [2] CANCEL, [3] ADDR_RST; reads 0
   * - 0x304
     - PATCH_STATUS
     - RO
     - 0x8
     - [1:0] state (0 idle, 1 checking, 2 switch pending, 3 revert
       pending), [2] patch active, [3] active bank, [4] fallback, [5] last
       check passed, [6] last check failed
   * - 0x308
     - PATCH_ADDR
     - RW
     - 0
     - [7:0] word address, [9:8] next lane (RO)
   * - 0x30C
     - PATCH_DATA
     - WO
     -
     - data port
   * - 0x310
     - PATCH_CRC
     - RW
     - 0
     - expected CRC-32
   * - 0x314
     - PATCH_CRC_CALC
     - RO
     - 0
     - CRC-32 of the last check
   * - 0x320
     - PATCH_VERSION
     - RW
     - 0
     - version of the table in the inactive bank, message bytes 4 to 7
   * - 0x324
     - AUTH_CTRL
     - RW, secure writes
     - 0
     - [0] LOCK (W1S, cleared only by reset)
   * - 0x328
     - AUTH_FLOOR
     - RW, secure writes
     - 0
     - rollback floor, only rises
   * - 0x32C
     - AUTH_STATUS
     - RO
     - strap in [0]
     - [0] REQUIRED (``i_auth_required`` of the cycle before, or LOCK),
       [1] LOCK, [2] KEY_VALID
       (``i_auth_key_valid`` of the cycle before), [3] RUNNING (tag check
       running), [4] FLAG (bank in use and its authenticated flag), [6:5]
       RESULT of the last check (0 none, 1 pass, 2 fail), [9:8] REASON of
       the latest failure (0 none, 1 TAG, 2 VERSION, 3 KEY), [23:16] FAILS
       (failures counted, saturating at 255)
   * - 0x340 + 4k
     - PATCH_TAG
     - RW
     - 0
     - expected tag bytes 4k to 4k+3, byte 4k in bits 31:24, k = 0 to 7
   * - 0x400
     - EVT_COUNT
     - RO
     - 0
     - [7:0] records in the FIFO, [31:16] dropped events (saturating)
   * - 0x404
     - EVT_LO
     - RO, pops
     - 0
     - record bits 31:0
   * - 0x408
     - EVT_HI
     - RO
     - 0
     - record bits 63:32 of the last pop
   * - 0x500 + 8b
     - HIST_LO
     - RO
     - 0
     - bin b bits 31:0; b = P-state 0 to 15, droop level 16 to 19, issue
       throttle 20 to 23
   * - 0x504 + 8b
     - HIST_HI
     - RO
     - 0
     - [15:0] bin bits 47:32, [31] overflow

   * - 0x600 + 8n
     - HINT_CNT_LO
     - RO
     - 0
     - hint counter n bits 31:0, n = 0 to 10 as under "Issue hints"
   * - 0x604 + 8n
     - HINT_CNT_HI
     - RO
     - 0
     - [15:0] counter bits 47:32, [31] overflow
   * - 0x680 + 8n
     - TRIM_CNT_LO
     - RO
     - 0
     - trim counter n bits 31:0, n = 0 to 3 as under "Vmin trim"
   * - 0x684 + 8n
     - TRIM_CNT_HI
     - RO
     - 0
     - [15:0] counter bits 47:32, [31] overflow
   * - 0x700
     - VISIT_CTRL
     - W1S
     - 0
     - [0] SWAP, [1] CLEAR; reads 0
   * - 0x704
     - VISIT_STATUS
     - RO
     - 0x1
     - [0] SWEEP (a sweep runs), [1] HELD_CLEAR, [2] EPOCH_READY, [3]
       SWAP_PEND, [4] live bank, [31:16] refused swaps (saturating)
   * - 0x708
     - VISIT_ADDR
     - RW
     - 0
     - [11:0] entry of the held bank
   * - 0x70C
     - VISIT_DATA
     - RO, reads ahead
     - 0
     - count of the entry at VISIT_ADDR (see "Readout")
   * - 0x710
     - VISIT_COUNTED
     - RO
     - 0
     - held epoch: visits counted
   * - 0x714
     - VISIT_MISSED
     - RO
     - 0
     - held epoch: visits missed
   * - 0x718
     - VISIT_FIRST_LO
     - RO
     - 0
     - held epoch: time of the first counted visit, bits 31:0
   * - 0x71C
     - VISIT_FIRST_HI
     - RO
     - 0
     - bits 63:32
   * - 0x720
     - VISIT_LAST_LO
     - RO
     - 0
     - held epoch: time of the latest counted visit, bits 31:0
   * - 0x724
     - VISIT_LAST_HI
     - RO
     - 0
     - bits 63:32
   * - 0x728
     - VISIT_TABLE
     - RO
     - 0
     - held epoch: [2:0] table at the start (PATCH_STATUS bits 4:2), [31:16]
       table changes
   * - 0x72C
     - VISIT_CRC
     - RO
     - 0
     - held epoch: CRC of the active patch bank at the start, 0 for the ROM
   * - 0x730
     - VISIT_ERRS
     - RO
     - 0
     - held epoch: [15:0] single-bit errors, [31:16] double-bit errors
   * - 0x734
     - VISIT_SAT
     - RO
     - 0
     - held epoch: [15:0] saturating increments
   * - 0x780 + 4q
     - PRED
     - RO
     - 0
     - [19:0] PP[q] of the table in use, q = 0 to 15

CTRL.COMMIT_REQ, FREE_START, HIST_CLEAR, HINT_FREEZE, HINT_CLEAR,
TRIM_FREEZE and TRIM_CLEAR act at once. STATUS bit 4 and other gaps read 0. The reset value of
HINT_STATUS is AL 80 and DUTY_MAX 80.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - APB write to a shadow register in cycle B
     - not in the commit at B; committed at a later commit
   * - COMMIT_REQ written in cycle B of a period boundary
     - committed at the next period boundary
   * - budget transfer in cycle B
     - active at the next decision boundary
   * - PATCH_CTRL.ARM written in a boundary cycle B
     - check result at B+264; switch at the first period boundary at or
       after B+265
   * - sync on a boundary that is grid step, period boundary and cap tick
     - no change except PERIOD
   * - sync in any other cycle
     - restart at that cycle; a decision in B+1 to B+15 is abandoned
   * - limit ceiling visible in B+15
     - bounds the command loaded for B+16
   * - limit ceiling visible in B+16
     - command issues at B+16, lowered in B+17 with o_cmd_emerg
   * - brake during any sequencer step
     - FLL ratio at most the brake ratio from 3 cycles after the pin for
       as long as it is high; the sequencer redirects to the command
   * - brake pin high in p and a raise's step 6 due in p+2 or later
     - no ratio above the brake ratio is requested; the raise is held
       until the brake falls or the command redirects it
   * - lock of a request made before a reset, arriving after it
     - may end the boot's first lock wait, never its second; no VID is
       requested before the second
   * - command below T during a boot lock wait
     - REDIRECT; the open wait goes on with no new ratio, and the boot's
       second request and second lock still come before any VID request
   * - event written and EVT_LO popped in one cycle
     - both happen, order kept
   * - EVT_LO pops in cycle p with the FIFO full
     - the candidate due at the start of p is written in p; with none due,
       nothing is written in p+1 and the first candidate from p+2 on takes
       the slot
   * - EVT_LO pops in cycle p with two or more records held
     - no record is written in p+1, and the next EVT_LO read has no wait
       state
   * - event stamped in c meets a queue of two entries
     - taken if one of them is written in c, else dropped; STATUS.EVT_OVF
       and ``o_irq`` (if enabled) rise in c+1
   * - OVERFLOW due and a pending queue full at the start of the cycle
     - the queue's oldest entry (or an earlier queue's) is written and
       OVERFLOW waits
   * - EPOCH and OVERFLOW or a queued event due in one cycle
     - EPOCH is written first
   * - STATUS W1C and a hardware set of the same bit in one cycle
     - bit stays set
   * - HIST_CLEAR and an increment in one cycle
     - the counter is 0
   * - APB access whose setup phase is the first cycle after reset
     - one wait state, then the normal result
   * - two limits active in one cycle with the same ceiling
     - reason by tie priority
   * - LOCK_TMO and REDIRECT raised in one cycle
     - two records with the same timestamp, REDIRECT (source DVFS) written
       before LOCK_TMO (source DVFS_LOCK). An event that meets its full
       queue is dropped and counted alone. One FLL request follows, with
       the redirect's ratio if that is lower than the requested one.
   * - command below T in the cycle in which step 8 is taken
     - the transition completes; the transition to the lower command
       starts from idle, with its first step 3 cycles after the command
       first shows
   * - brake acting in the cycle of a redirect to a lower command
     - REDIRECT and the brake ratio request; the new target's lower ratio,
       if still needed, is requested by step 1 one cycle later
   * - configuration commit during a transition
     - the adoption waits for DVFS_DONE (stamped x); the adoption's ratio
       drop or TABLE_ADOPT shows in x+2
   * - commit that leaves every VID and ratio as they are
     - dropped in the first idle cycle, which may start a transition
   * - settle acknowledge with the current tag in the cycle of the timeout
     - one end of the wait
   * - POLICY events due in one cycle
     - stamped one a cycle in the order PARITY, CRC_FAIL, PATCH_SWITCH,
       PATCH_REVERT, AUTH_FAIL, each STATUS bit with its own event's stamp.
       The pairs that can meet are PARITY (B+9) with CRC_FAIL (A+264) or
       AUTH_FAIL (A+4960), and PATCH_REVERT of the authenticated-flag rule
       (B+1) with CRC_FAIL (A+264) or AUTH_FAIL (A+4960 or a refusal's B+1).
       AUTH_STATUS and PATCH_STATUS show a result in its own cycle whatever
       its event's stamp
   * - PATCH_CTRL.ARM written in a boundary cycle B with authentication
       required
     - CRC result at B+264, tag result at B+4960, switch at the first
       period boundary at or after B+4961
   * - LOCK written in an earlier access than an ARM
     - the check includes the tag check
   * - LOCK written in W from A+1 to A+262 of a CRC-only check
     - the check is dropped in W+1 and no result is shown
   * - LOCK written in W from A+263 on, while a CRC-only check shows state
       1 or 2
     - the CRC result shows in A+264 if W = A+263; a pending switch is
       dropped in W+1
   * - LOCK written in B-1, with the switch of a CRC-only check due at the
       period boundary B
     - the switch is not taken; with a bank in use whose flag is clear the
       revert is taken at B
   * - LOCK written in B-1 or earlier, with a bank in use whose flag is
       clear
     - revert at B, PATCH_REVERT stamped B+1
   * - LOCK written in B to B+3, with a bank in use whose flag is clear
     - the lookup of B uses the ROM; PATCH_STATUS shows the bank in use
       until the revert at the next period boundary
   * - LOCK with a bank in use whose flag is clear, then CANCEL, an ARM that
       will fail its tag check, or nothing, before the next period boundary
     - the revert is taken at that boundary in every case; a check started
       by the ARM runs on
   * - ARM whose request cycle A+1 is a period boundary at which the
       authenticated-flag revert is due
     - the revert is taken and the check starts; an ARM drops only a
       pending REVERT
   * - period boundary with the authenticated-flag revert due while a tag
       check runs
     - the revert is taken and the check runs on; a pass switches at a
       later boundary
   * - switch refused with reason VERSION at a period boundary B at which a
       bank is in use whose flag is clear, with authentication required
     - the revert is taken at B; PATCH_REVERT is stamped B+1 and AUTH_FAIL
       B+2
   * - LOCK written while a check with the tag check runs or its switch is
       pending, or LOCK written again
     - LOCK stays set; nothing else changes
   * - ``i_auth_required`` high first in cycle c
     - as a LOCK written in access cycle c in each case above, with LOCK
       clear
   * - ``i_auth_required`` high in the ARM's access cycle A and low in A+1
     - the check includes the tag check and runs to its result
   * - ``i_auth_required`` low in A and high from A+1
     - CRC-only check, dropped in A+2; PATCH_STATUS state reads 0 from A+3
   * - ``i_auth_required`` low first in cycle c, LOCK clear
     - no requirement from c+1; a check keeps its kind; no revert of the
       authenticated-flag rule at a boundary from c+1 on
   * - period boundary in A+4960, the cycle in which a pass first shows
     - no switch at it; the switch is taken at the next period boundary
   * - CANCEL or REVERT whose request cycle is the period boundary B of the
       switch after a pass
     - the switch is not taken, as for a CRC-only check; REVERT reverts at B
   * - CANCEL whose request cycle is a period boundary at which the
       authenticated-flag revert is due
     - the revert is taken
   * - CANCEL or REVERT written in A+263 of a check with the tag check
     - the CRC result shows in A+264; after a match the tag check is
       dropped, after a mismatch the refusal stands
   * - CANCEL or REVERT written in A+264 (request in the key-copy cycle)
       or up to A+4958
     - the tag check is dropped; no tag result, no AUTH_FAIL, no count
   * - CANCEL or REVERT written in A+4959
     - too late: the result shows in A+4960 with its event, then the
       request acts on the pending switch as above
   * - AUTH_FLOOR written in W up to A+4958 during a check with the tag
       check, or ``i_auth_floor`` risen by A+4958
     - the new floor takes part in the comparison of A+4959
   * - AUTH_FLOOR written from A+4959 up to B-1, where B is the boundary of
       the pending switch, or ``i_auth_floor`` risen from A+4959 up to B-1
     - compared at B; a version below the effective floor of B is refused
       with reason VERSION
   * - AUTH_FLOOR written in B-1 at or below PATCH_VERSION, with a switch
       at the period boundary B
     - the switch is taken; AUTH_FLOOR is PATCH_VERSION from B+1
   * - write of PATCH_CRC, PATCH_VERSION or PATCH_TAGk during a check with
       the tag check
     - PSLVERR from A+1 to the last cycle of state 1 or 2: up to B for a
       switch at B, up to A+4959 for a failure, up to W+1 for a drop
       written in W
   * - write of PATCH_CRC, PATCH_VERSION or PATCH_TAGk during a CRC-only
       check
     - accepted, but a PATCH_CRC write that completes in A+263 or later is
       not compared
   * - write of AUTH_CTRL or AUTH_FLOOR with ``i_pprot[1]`` = 1
     - PSLVERR, nothing changes
   * - secure write of AUTH_FLOOR below AUTH_FLOOR, after byte strobes
     - PSLVERR, nothing changes; a write of the same value is accepted
   * - ``i_auth_key_valid`` low only in A+265
     - the check fails with reason KEY at A+4960
   * - ``i_auth_key_valid`` high only in A+265
     - the key is valid for this check
   * - reset during a check with the tag check
     - the check is dropped, key material is cleared, and the block leaves
       reset with the ROM in use and the values given under "Reset" of
       "Authenticated patch tables"
   * - thermal acknowledge in the cycle of a new request
     - answers the old request if one is outstanding, else ignored; the new
       request is then outstanding
   * - REQ from both sides in one exchange
     - a lender grants each side min(R of that side, floor(S/2)); a
       borrower accepts both and answers neither
   * - REQ received by an instance that sent REQ in the same exchange
     - accepted, not answered, not a drop; the sender's G_in from that side
       is 0
   * - GRANT sent, then the lender is reset
     - the borrower keeps the grant to the end of its lease; first bounded
       case under "Conservation"
   * - GRANT sent, then the borrower is reset
     - the grant is lost with the reset; the lender keeps G_out to the end
       of the lease
   * - GRANT reaching an instance in reset or not yet aligned by a sync
     - lost without a count while ``i_rst_n`` is low; dropped and counted
       once out of reset. A message on ``i_link`` in the first cycle after
       reset is judged in the second and counted from the third
   * - mailbox transfer during a lease
     - A and E change at the next decision boundary, the lease amounts
       stay; E clamps at 0 if A < G_out (second bounded case)
   * - configuration commit at the cap tick T that starts a lease
     - the lease runs as agreed; the new configuration applies from the
       next exchange. Commits fall on period boundaries, which are grid
       steps, so none falls inside T-66 to T-1
   * - restarting sync during an exchange or at its cap tick
     - the exchange is abandoned, the lease in force ends at the sync, no
       lease starts there
   * - budget commit at a cap tick B
     - E of the tick is the new budget; the clamp of I, E', lo, n and the
       ceiling of B follow from it
   * - budget commit at a period boundary that is not a cap tick
     - the decision uses the ceiling of the latest cap tick; the new E
       enters at the next cap tick
   * - table move in cycle B-1 or in cycle B of a cap tick
     - B reads the new table after a move in B-1 and the old one after a
       move in B; never part of each
   * - restarting sync at B = S0+400(k+1)+d with d = 0 to 191, inside
       the forming of window k's table
     - B reads, whole, the table in use before the move (that of window
       k - 1 where one was formed); window k's table moves at
       S0+400(k+1)+191 as planned and is in use from S0+400(k+1)+192. The
       window grid and the forming do not move; j becomes 0 and the tick
       at the sync steps with j = 0
   * - restarting sync at B = S0+400(k+1)+d with d = 192 to 399
     - B reads window k's table
   * - table adoption while a table is formed (TABLE_ADOPT stamped in
       S0+400(k+1) to S0+400(k+1)+192)
     - the move is dropped, also one due in the adoption's own cycle
       (stamp at +192); PRED keeps the old values and the valid bit reads 0
       from the stamp cycle; no table until RR is complete again and a
       window end follows
   * - TABLE_ADOPT stamped in S0+400(k+1)+193
     - the move has taken place; PRED shows the new table, and the valid
       bit reads 1 in +192 and 0 from +193
   * - requested trim changed while a table is formed
     - the table keeps the factors of window k's latch; the change reaches
       the table formed at the end of the first window whose latch holds it
   * - CAP_CFG.EN cleared at B
     - the ceiling of B is 15; I, lo, n and j hold; the table, the copy PT
       of B and PPB go on
   * - CAP_CFG.EN set again at B
     - the tick of B steps from the held I, lo, n and j
   * - CAP_CFG or CAP_GAIN commit at a cap tick B
     - the tick of B uses the new gains and shift
   * - valid bit 0 at a cap tick (after reset or an adoption)
     - ceiling 15; I, lo, n and j hold
   * - CAP_CFG.EN cleared at a period boundary B that is not a cap tick
     - the decision of B and of every boundary while EN is clear uses
       ceiling 15; the next cap tick holds I, lo, n and j and sets the
       ceiling to 15
   * - CAP_CFG.EN set again at a period boundary B that is not a cap tick
     - the decision of B uses the ceiling of the latest cap tick, 15 if a
       tick ran while EN was clear; the next cap tick steps from the held
       I, lo, n and j
   * - reset during a cap tick's schedule, the forming of a table or a
       reciprocal run
     - the tick is abandoned and the run, the working copy and a pending
       move are dropped. I, lo, n, j and the ceiling take their reset
       values (0, 15, 0, 0, 15), PP, PPB, EB, A and every A[q] are 0,
       every age is FRESH + 1, the held-back windows are dropped, the group
       sums are empty, the valid bit
       is 0, PT is 0 and not valid, and U is 32,768. A new run starts in the first cycle after reset, and the first
       table is formed at the first window end at which RR is complete, from
       ACT_INIT (or, with ACT_INIT = 0, once a group has entered)
   * - access to CAP_STATE, CAP_CORR or PRED in the first cycle after
       reset
     - one wait state, then 0x00F, 0 and 0
   * - restarting sync in B+1 to B+15 of a cap tick
     - the tick is abandoned and I, lo, n and j stay, while PT keeps the
       copy of B; j becomes 0 and the cap tick at the sync steps with j = 0
   * - restarting sync outside a tick's schedule
     - j becomes 0; the cap tick at the sync steps with j = 0
   * - hint valid in every cycle
     - each cycle is judged; a level hint that names one issue cycle is
       taken once and absorbed after, and a hint that moves the issue cycle
       is charged only its new cycles
   * - configuration commit at B while a hint window runs
     - hints of cycle B and later are judged with the new HINT_CFG; the
       window already scheduled runs out; DUTY_MAX applies from the next
       allowance window start
   * - hint charged in the first or the last cycle of an allowance window
     - in the first cycle AL is the new window's DUTY_MAX; in the last
       cycle the old window's AL applies, and the next cycle restores AL
   * - hint in the cycle ``o_clk_gate`` changes
     - judged by ``o_clk_gate`` in the cycle after the hint
   * - raise that crosses PSTATE_MIN while the settled P-state is below it
     - the command, the raise's target, decides: a hint of cycle h passes
       the P-state test when the command visible in h+1 is at least
       PSTATE_MIN, whatever the settled P-state
   * - droop crossing inside a pre-stretch
     - ``o_droop_stretch`` 2 cycles and ``o_droop_throttle`` 3 cycles after
       the crossing, as without hints; the entry counts in DROOP_PRE
   * - HINT_CLEAR and an increment in one cycle
     - the counter is 0
   * - rise due in B+16, in which the command first shows a value other
       than the settled P-state k
     - the sequencer is idle in B+16, so the rise takes place (t_k + 1
       from B+17); the transition to the new command starts in B+16 with
       that command's trim, and t_k + 1 is latched at the next transition
       to k
   * - rise due in B+16 while a transition or trim move is in flight, or
       t_k differs from f_k
     - no rise at this tick
   * - droop rise in the cycle c in which a downward move takes step 4
     - the request shows in c+1 with f_k and the settled VID lowered; the
       backoff lowers t_k from c+1; if t_k is then below u, REDIRECT in c+2
       and the request of the higher VID in c+3 (unless the new wait ends
       in c+2 or has count 1 there), whose settle wait's end puts the
       higher VID in force
   * - droop level 1 or above in the idle cycle in which a downward move
       would start
     - the move does not start; it starts in the first idle cycle with
       level 0 if t_k is still above f_k, and an upward move (after a
       backoff) starts at once
   * - commit at B that clears every trim while a move to k with u > 0 is
       in flight
     - t_k is 0 from B+2, REDIRECT in B+3 and the request of VID_k in B+4
       unless the open settle wait ends in B+3 or has count 1 there; with
       u = 0 the move runs on
   * - table commit while trims are in force
     - the adoption waits for the sequencer to be idle as without trims;
       its ratio drop takes every trim in force as 0; TABLE_ADOPT clears
       every requested trim and every trim in force in its stamp cycle
   * - fall of t_T in the cycle c of a redirect to a lower command
     - the redirect to the command wins and latches u = t_cmd(c); a fall of
       the new target's trim visible in c+1 redirects again, REDIRECT in
       c+1 and in c+2
   * - fall or backoff in the cycle in which the trim move completes
       (step 8)
     - the move completes (DVFS_DONE); the sequencer is idle with t_k
       below f_k and starts an upward move in the next cycle
   * - thermal trip, limit or brake during a trim move
     - the command drops below k, the move is redirected to the command as
       any transition, with the command's trim
   * - fall and backoff of one state in one cycle
     - both apply, t_k - 1 - the backoff's step, floored at 0; both counted
   * - clear and a fall or backoff of one state in one cycle
     - t_k is 0; the fall is neither applied nor counted; the backoff is
       counted and logged by its rule
   * - cap tick rise and droop rise in one cycle
     - no rise (the level is not 0); the backoff applies
   * - TRIM_CLEAR and an increment in one cycle
     - the counter is 0
   * - commit at B that sets TRIM_EN
     - windows that started before B+1 are at no state; the first window
       that can count starts after B
   * - VISIT_CTRL.SWAP written in a period boundary cycle B
     - judged at the next period boundary
   * - VISIT_CTRL.SWAP written in B+16 (the read cycle of an increment)
     - the increment runs in the bank latched at B; the swap is judged at
       the next period boundary
   * - VISIT_CTRL.SWAP written while a sweep runs, or in the cycle before
       a clear sweep starts at the boundary
     - refused at the boundary if the sweep runs in B or HELD_CLEAR reads 0
       in B
   * - VISIT_CTRL.CLEAR in B to B+3 of a taken swap
     - the clear sweep starts in B+4 on the new held bank
   * - VISIT_CTRL.CLEAR while a fetch is in flight or an entry is valid
     - both dropped at the sweep's first cycle; the entry at VISIT_ADDR is
       fetched again in the cycle after the sweep's last write
   * - VISIT_ADDR write during a sweep or in B+1 to B+3 of a taken swap
     - the address loads; no fetch until the sweep ends or B+4
   * - VISIT_DATA read during a sweep (reset or clear)
     - PSLVERR, data 0, no fetch, VISIT_ADDR unchanged
   * - VISIT_DATA read in B+1 to B+3 of a taken swap
     - waits; completes from B+6 with the entry of the new held bank
   * - restarting sync S' in B+16 to B+19 with a swap pending
     - the swap is taken at S'; the increment of B writes back in the old
       bank, which passes to the readout in S'+4 with B's visit in its
       epoch
   * - restarting sync in B+1 to B+15
     - B is no visit; S' is a period boundary of its own
   * - patch switch, revert or fallback change at the boundary of a swap
     - in the new epoch's start table, in neither epoch's changes
   * - VISIT_CFG commit at B setting VISIT_EN
     - B itself is counted (VISIT_EN is read in B+15)
   * - access in the first cycle after reset to VISIT_DATA
     - completes one cycle late with PSLVERR (reset sweep)
