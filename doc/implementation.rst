Albufeira-PCU implementation
============================

The block is taken to the ASAP7 PDK on its one clock, the 400 MHz reference
clock (2,500 ps). Synthesis of the full design gives about 108,000 cells,
which is over the 40,000 cells up to which a block is laid out whole. We
therefore lay out alb_pcu unit by unit. All fourteen units go through the OpenROAD flow
scripts from one configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). The full-size design is synthesized and timed at
the slow corner, proved equal to its RTL and simulated at gate level.

The tools and the step that each one runs are listed in ``tools/README.rst``.

Constraints
-----------

The same SDC constrains the full design and every unit. A unit's ports get
the same budget as the ports of alb_pcu. Between two units that budget is
pessimistic only where one side of the boundary is a register at the port,
as at most unit ports. Where both sides have logic it bounds nothing. Each
unit may then spend up to 1,700 ps on its side (2,500 ps less one 750 ps
port delay and the 50 ps uncertainty), and a unit that passes an input
through logic to an output up to 950 ps. A joined path can therefore be
longer than the clock while every unit meets its budget. Such paths are
listed under "Paths through several units".

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - Constraint
     - Value
     - Applies to
   * - Clock ``clk``
     - 2,500 ps
     - ``i_clk``
   * - Clock uncertainty
     - 50 ps
     - setup and hold
   * - Input delay, maximum and minimum
     - 750 ps and 20 ps
     - every input except ``i_clk`` and ``i_pwr_brake``
   * - Output delay, maximum and minimum
     - 750 ps and 20 ps
     - every output
   * - Output load
     - 2 fF
     - every output
   * - Driving cell
     - BUFx2_ASAP7_75t_R
     - every timed input
   * - False path
     - from ``i_pwr_brake``
     - alb_pcu only

The false path is the one timing exception. The power brake is
asynchronous to ``i_clk`` and enters only through the two-flop synchronizer
(alb_sync), so no timing relation to the clock exists at the pin.

Paths through several units
---------------------------

A bit-level trace of the elaborated RTL of release 1.5 followed every path
that starts at ``i_gsync`` and passes only logic. ``i_gsync`` enters
alb_sched, whose alignment and restart terms (``sync_start``, ``restart``)
form ``o_slot[15:0]``, ``o_slot_period``, ``o_slot_cap``, ``o_win_start``,
``o_xchg`` and ``o_restart`` in the same cycle, because a restart masks the
slot chain in its own cycle. The chains below carry no register.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - From ``i_gsync`` through
     - then through
     - to
   * - alb_sched (slots 10 to 15 and the cap kind)
     - alb_cap (``o_ceil``, the ceiling shown in slots 10 to 15 of a cap
       tick), then alb_regs (read of LIVE)
     - ``o_prdata[23:20]``, a port of alb_pcu
   * - the same
     - alb_cap (``o_ceil``)
     - ``capped_r`` and ``capped_reason_r`` of alb_arb, and the ceiling
       field of ``tel_data_r`` in alb_btport
   * - alb_sched (slot 15)
     - alb_arb (``o_cmd_next``, the command of the load slot)
     - alb_dvfs ``tgt_r``, ``tgt_vid_r``, ``tgt_ratio_r``,
       ``tgt_trim_r``, ``fll_ratio_r``, ``fll_req_r``, ``fll_tag_r``,
       ``lock_cnt_r``, ``lock_wait_r`` and the step-lane ``evt_r``
   * - alb_sched (any output above)
     - none
     - registers of alb_est (``i_win_start``), alb_quant, alb_policy (with
       its patch unit and the enables of both patch RAMs), alb_cap (with
       its three register files), alb_arb (with ``cmd_r``, ``valid_r``
       and ``emerg_r`` through its own ``o_cmd_next``), alb_btport,
       alb_borrow (through ``i_xchg``, ``i_bnd``, ``i_bnd_cap`` and
       ``i_restart``), alb_trim (``i_win_start``, ``i_slot_bnd``,
       ``i_slot_cap``), alb_visit and alb_regs (the commit: COMMIT_REQ,
       STATUS, the active copies and the REGS event)

Each of these paths is timed only by the full-size synthesis, which is not
routed, and is untimed after layout. Paths from ``i_gsync`` into alb_sched's
own registers, and into alb_borrow's through its own ``i_gsync`` port, stay
in one unit and are timed in its layout. In the timing report of ``make
synth`` on release 1.5 the worst of the chains, ``i_gsync`` into
``u_dvfs.tgt_vid_r[7]``, is the worst path of the design (+59.9 ps). An
earlier build missed the clock by 143 ps on the chain into the effective
budget of alb_borrow (see "Full-size synthesis").

The same trace found other unit outputs that are driven through logic into
logic of the next unit. Their paths are untimed after layout in the same
way:

* ``o_visit_req``, ``o_hint_clear`` and ``o_trim_clear`` of alb_regs,
  formed from ``i_psel`` and ``i_penable`` in the access cycle and taken by
  alb_visit, alb_hint and alb_trim
* ``o_rsp`` of alb_visit, logic of its request, which alb_regs takes into
  ``o_pready``, ``o_prdata`` and ``o_pslverr`` (``u_visit.view_r`` to
  ``o_prdata[7]`` is the +2 ps layout estimate of the authenticated patch
  tables build under "Full-size synthesis")
* ``o_patch_locked``, ``o_tag_locked`` and ``o_auth_status`` of alb_policy
* ``o_sts_ovf``, ``o_allow_left`` and ``o_duty_max`` of alb_hint
* ``o_stat`` of alb_trim
* ``o_busy`` and ``o_seq`` of alb_dvfs
* ``o_evt_link`` and ``o_sts_link_err`` of alb_borrow

Layout settings
---------------

``syn/config.mk`` takes ``DESIGN_NAME`` from the command line and holds the
following settings for every unit:

* Corners WC (slow) and BC (fast), with setup and hold timed at both. WC
  drives synthesis and placement.
* Core utilization 45 %, aspect ratio 1, core margin 2 um and placement
  density 0.60. alb_policy uses 30 %, because its two patch RAMs
  (fakeram_256x128, 84 um tall) must fit side by side.
* The RAM macros fakeram_256x128 and fakeram7_128x64 with their LEF and
  Liberty views, a 2 um halo, and no GDS of their own.
* Pins on every track of M4 and M5. alb_arb has 1,062 port bits and
  would not get enough pin places at the default spacing of two tracks.
* Hold repaired to 20 ps past zero. A post-CTS step (``syn/post_cts.tcl``)
  repeats hold repair with a buffer cap of 60 % of the cells, because the
  flow's own repair stops at 20 % and alb_est needs more for its wide
  configuration input.

Full-size synthesis
-------------------

``make synth`` synthesizes alb_pcu at the slow corner (RVT cells, SS
libraries), writes the timing report to ``build/synth/synth.log`` and
proves the netlist equal to the RTL. Synthesis builds the netlist against a
setup uncertainty of 300 ps, the 50 ps of the SDC and a guard band of
250 ps, and then reads the SDC again, so that the report times the netlist
against the constraints alone. The guard band is needed because area
recovery leaves many paths within a few picoseconds of the period by the
build's own layout estimate, and adder paths came out up to 180 ps later in
the timing report than in that estimate (see below). A larger guard band
only tightens the target of the build; the clock stays at 2,500 ps. The
report does not time hold, which is repaired and timed in the layout of
each unit. ``make synth`` fails when the worst setup slack of the report is
negative or cannot be read (``tools/synth_slack.sh``).

On this tree, with the group sums, the widened group divider and the
block error of the cap law, and with the build aimed at a setup
uncertainty of 300 ps (a guard band of 250 ps above the constraints' 50
ps), ``make synth`` gave 115,573 cells (26,250 registers), a cell area of
33,339.6 um\ :sup:`2`, a worst setup slack of +111.9 ps in the timing
report with no negative slack, +17 ps by the synthesis layout estimate,
and a netlist proved equal to the RTL. At the former aim of 250 ps the
same RTL gave 115,913 cells and a worst setup slack of -71.8 ps, on the
hash round of the authentication engine, whose adders came out as a
ripple chain; that unit is unchanged. The second trim
correction alone synthesizes to about 6,800 cells and 1,777 registers.

The figures below are from ``make synth`` on the RTL of release 1.5 and on
the RTL of the authenticated patch tables before the strap and fuse
registers and the per-state activity, both with the 200 ps guard band.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Figure
     - Release 1.5
     - Authenticated patch tables
   * - Cells (registers)
     - 111,438 (25,243)
     - 108,213 (24,288)
   * - Cell area, macros included
     - 32,629.8 um\ :sup:`2`
     - 32,091.2 um\ :sup:`2`
   * - Macros
     - 2 fakeram_256x128, 1 fakeram7_128x64, 4 fakeram7_2048x39
     - the same
   * - Worst setup slack, WC, timing report
     - +59.9 ps (``i_gsync`` into ``u_dvfs.tgt_vid_r[7]``)
     - +49.6 ps (``u_policy.u_auth.u_sha.index_r[2]`` into
       ``ahead_r[31]``)
   * - Total negative slack, WC, timing report
     - 0
     - 0
   * - Setup slack by the synthesis layout estimate
     - +8 ps (``u_regs.index_r`` to ``o_prdata[27]``)
     - +2 ps (``u_visit.view_r`` to ``o_prdata[7]``)
   * - Netlist against RTL
     - equivalent (411 s)
     - equivalent

The per-state activity, its ages and the hold queue of the estimator add
about 870 registers to alb_est.

Vmin trim and the cap boxcar added about 20,000 cells. Synthesis trades spare time for area
across the whole design, so three paths that had met the clock missed it
after the trim units came in, and were restructured with no change of
cycle: the sequencer's trimmed ratio limit keeps its two candidate
searches apart (keep attributes) so that the acknowledge tag only picks
between them, the settle count has one multiply and add per case (boot,
raise, lower) with the VID compare picking the result, and the borrowing
unit compares the grant against both the half and the full share from
registers, so that the late ``i_gsync`` terms only pick one.

Three groups of paths missed the clock in earlier versions of the RTL and
were fixed there, with the behaviour at every port unchanged:

* The sequencer kept its raise decision behind a search of the table copy
  for the ratio limit of the settled VID. That limit is now a register
  (``limit_ratio_r``), loaded from the same terms as the settled VID, and an
  assertion checks that it always equals the search.
* Each gain product of the cap controller was one 16x16 multiply followed
  by the product register's input logic. The product now takes two slots:
  two 16x8 partial products are registered in the first and added in the
  second. KI goes first, so the integrator add keeps its slot.
* The event log precomputes its drop counts for both outcomes of the FIFO
  writer, and the estimator accumulator writes bits 31:0 and registers the
  carry into bits 40:32 for the next cycle.

A fourth group came with budget borrowing. The effective budget register
of alb_borrow selected its lease delta by the boundary terms, which arrive
late from ``i_gsync`` through the scheduler's restart logic, and then added
it to the allocation (-143 ps). Both sums are now formed ahead of the
boundary terms, which only select among them.

Release 1.2 adds the hint unit and changes the cap controller and the
event log. The hint unit's charge stage (popcount of 64 bits, a compare
against the allowance and the OR into the schedule vector) is one stage,
and the cap controller's three products share one multiplier over slots 1
to 9, each stage holding one add or half a product. The worst remaining
paths are in the estimator's MAC (+24.3 ps in the timing report) and, by
the layout estimate, the path from ``i_gsync`` through the register file's
read to ``o_prdata`` (+25 ps). These figures were measured by ``make
synth`` on the release RTL.

The visit counter brought the design to about 82,000 cells, and the two
estimator multipliers then missed the clock by their 16x16 products alone
(-33.6 ps into ``u_est.u_mac.prod_r[30]`` and -22.6 ps into
``u_est.u_trim.prod_r[30]``). Both now register two 16x8 partial products
and add them in the next cycle, with the results at the same cycles:

* The MAC's operation list starts V2 one step later and shifts the rest
  with it, which its spare steps before the commit allow. Assertions check
  that no product bound for the accumulator or the leakage terms is still
  in flight when the list reads them.
* The trim correction runs three lanes instead of two, so a lane's product
  is back exactly at its next slot. The longest run (trim 15 in every
  active state) ends about 315 cycles after the latch, within the 399 the
  corrected factors are given, and an assertion checks that every slot
  reads the product of its own lane.

After these changes ``make synth`` reported no negative slack. The worst path
was the EWMA difference (``u_est.u_mac.diff_r``, +42.1 ps), and by the layout
estimate the register read to ``o_prdata`` (+5 ps).

The predicted-power cap law added about 14,000 cells, mostly in the
prediction unit with its own multiplier and two copies of the table, the
reciprocal divider, the second boxcar and the cap controller. The first
build with it met the clock by +6.8 ps, from ``i_gsync`` into the
sequencer's trimmed target VID.

The MAC, the trim correction and the prediction then had three copies of
the same split multiplier, and these now share one module,
``alb_est_mul``, instantiated behind each unit's operand registers. The
logic and the cycle of every product are unchanged. The product registers
are now named ``u_est.u_mac.u_mul.prod_r`` and likewise under ``u_trim``
and ``u_pred``. ``make synth`` then gave the same figures (97,135 cells,
worst +6.8 ps), and the netlist was equal to the RTL.

Later builds without the guard band showed negative slack that moved
between unrelated paths from build to build, while the layout estimate of
synthesis said that the clock was met (+7, +4 and 0 ps):

* -110 ps in the estimator's MAC (``alb_est_mac``);
* -56 ps in the cap controller (``alb_cap``);
* -93 ps from the sequencer (``alb_dvfs``) into the trim unit
  (``alb_trim``).

We took these as a sign that area recovery leaves too little margin,
rather than as three separate faults, and responded with two changes of
the RTL and the guard band:

* The EWMA operand multiplexer of ``alb_est_mac`` takes a one-hot copy of
  its select.
* ``alb_cap`` registers every gap of the tick's compares at the pair slot,
  and picks the one of lo in the next slot.

The third restructuring of this tree, the split drop count of the event
log, is described under "Layout". The unit, tb_top and harness lines that
reach them passed on the final RTL, and the 42 harness lines of the
targets gave the same figures as on the tree before them (commit
214ec03).

With the guard band, the tree before the event log change gave 99,265
cells, +50.3 ps in the timing report and +28 ps by the layout estimate.
The tree after that change gives the right-hand column of the table above.

The authenticated patch tables add 7,775 cells and 1,222.1 um\ :sup:`2`,
most of them in the HMAC-SHA-256 engine, which alb_policy instantiates as
``u_auth``. Synthesized alone with the same script and constraints
(``bash tools/synth.sh alb_auth DIR``), alb_auth has 6,811 cells, 1,344 of
them registers, and 979.5 um\ :sup:`2`. That is 3.1 % of the cell area of
alb_pcu, 6.3 % of it without the RAM macros, and 6.4 % of its cells.

Built with the 100 ps guard band, the first RTL of the engine missed at
two endpoints of the message schedule of alb_auth_sha (``window_r[511]``,
-8.3 ps, and ``window_r[510]``, -1.7 ps). The new schedule word was formed
in one cycle from small sigma1 of window word 14, words 9 and 0 and small
sigma0 of word 1, through two carry-save steps and a 32-bit add. The sum of
words 9 and 0 and small sigma0 of word 1 is now registered one shift ahead
(``schedule_sum_r``), which is exact because a group load writes only words
12 to 15, so a schedule cycle holds small sigma1 and one add, with no change
of cycle at any port of the engine.

With that change and the 100 ps guard band, the report missed by up to
-64.4 ps on the round add of the engine (``e_r``, ``ahead_r``, ``a_r``) and
on paths of alb_dvfs (-30.4 ps from ``i_gsync``) and alb_cap (-18.0 ps),
while the build's layout estimate gave +12 ps. The same RTL built with a
150 ps guard band missed by -1.8 ps, and with 200 ps it met the clock with
the area unchanged. The misses moved between unrelated units from build to
build, as described above, so we took the 200 ps guard band rather than
restructure each path that one build happened to leave short. The figures
in the table are from that build. The RTL of the group law left the hash
round 71.8 ps short at 200 ps, so the guard band is now 250 ps.

The netlist is proved equal to the RTL. The layout figures below are
from the RTL of release 1.5.

Layout
------

``make pnr`` synthesizes each unit, lays it out to a routed design with
fill, times it at both corners on the extracted parasitics, and proves the
routed netlist equal to the unit's RTL. It then synthesizes alb_pcu again
and runs the gate-level tests. A unit passes when every net is routed, the
router reports no DRC violation, no setup or hold slack is negative at WC
or BC, and the equivalence check ends with a proof.

``make pnr`` on the final RTL of release 1.5 laid out all fourteen units
and the authentication engine on its own (alb_auth, which alb_policy also
holds) in one run of 1,074 s on eight cores. Every unit passes: every net
is routed, the router reports no DRC violation, no setup or hold slack is
negative at WC or BC, and every routed netlist is proved equal to its RTL.
The gate-level tests of the same run passed (see "Gate-level
simulation").

``make pnr`` on the RTL of this tree (run on commit f21b06b, whose RTL,
constraints and tool scripts are those of this tree) laid out the same
fifteen units in one run of 33 minutes beside other simulations. Every
unit passes as above, and the table below gives its figures. The worst
setup slack is +60.3 ps at WC and +517.0 ps at BC (both alb_trim, against
its port budget), and the worst hold slack +43.3 ps at WC (alb_regs) and
+12.8 ps at BC (alb_est). alb_est, with the group sums, the widened
divider and the block error, has 85,466 nets and took 531 s. The
gate-level tests of the same run passed (e2e in 26 s, the reset check in
6 s). No ECO or metal change was made on this layout, and none from an
earlier layout is kept in the tree.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 12 12 12 10 10

   * - Unit
     - Nets
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Router DRC
     - Equal to RTL
   * - alb_est
     - 85,466
     - +430.9
     - +78.0
     - +1,101.8
     - +12.8
     - 0
     - yes
   * - alb_regs
     - 81,249
     - +139.0
     - +43.3
     - +562.4
     - +18.5
     - 0
     - yes
   * - alb_cap
     - 16,092
     - +578.6
     - +51.6
     - +809.7
     - +17.4
     - 0
     - yes
   * - alb_dvfs
     - 8,787
     - +87.1
     - +92.8
     - +534.1
     - +19.4
     - 0
     - yes
   * - alb_arb
     - 1,999
     - +462.6
     - +78.8
     - +712.1
     - +20.5
     - 0
     - yes
   * - alb_sched
     - 482
     - +635.7
     - +87.9
     - +798.6
     - +19.9
     - 0
     - yes
   * - alb_droop
     - 2,681
     - +803.1
     - +90.8
     - +1,269.0
     - +20.3
     - 0
     - yes
   * - alb_quant
     - 3,183
     - +548.5
     - +80.4
     - +1,139.3
     - +19.7
     - 0
     - yes
   * - alb_policy
     - 19,816
     - +214.6
     - +90.0
     - +834.4
     - +14.1
     - 0
     - yes
   * - alb_auth
     - 13,397
     - +293.3
     - +89.4
     - +843.9
     - +15.0
     - 0
     - yes
   * - alb_btport
     - 2,977
     - +728.5
     - +90.2
     - +1,233.8
     - +21.0
     - 0
     - yes
   * - alb_borrow
     - 4,570
     - +344.8
     - +92.8
     - +1,046.5
     - +19.2
     - 0
     - yes
   * - alb_hint
     - 5,809
     - +193.3
     - +85.6
     - +595.9
     - +19.5
     - 0
     - yes
   * - alb_trim
     - 8,944
     - +60.3
     - +97.7
     - +517.0
     - +19.8
     - 0
     - yes
   * - alb_visit
     - 9,331
     - +156.3
     - +84.2
     - +731.5
     - +17.4
     - 0
     - yes


The full run before, on commit 214ec03, without the three timing
restructurings of "Full-size synthesis", routed every unit with no router
DRC violation and proved every routed netlist equal to its RTL, and every
unit met setup and hold except alb_regs.

The alb_regs miss was 5.1 ps at WC into ``u_evlog.drops_r[0]``. The path
starts at an event valid bit of ``i_evt`` with its 750 ps input delay. The
same bit reaches the pending queue counters through little logic, so hold
repair puts 11 buffers (411 ps at WC) on the input, ahead of the drop
count and the 16-bit saturating add. The merge of the predicted-power law
added only 8 registers to the unit, and its clock tree kept five levels
(9,649 sinks against 9,641). At BC the register that sets the hold chain
is clocked 140.4 ps after the port against 128.7 ps before the merge, and
the drop path was already the tightest WC path of the unit before.

We now add each cycle's drops, at most 13, to the low four bits of the drop
and overflow counts only. The upper twelve bits are incremented from the
registers ahead of the event inputs and picked by the low carry, which also
saturates the count. Every register holds the same value in every cycle as
before, and the routed netlist is proved equal to the RTL. The unit step of
``make pnr`` (``bash tools/pnr.sh alb_regs``) on that RTL gives the second
row below. The drop path now has +422.1 ps at WC, and the worst WC setup
path runs from ``i_patch_locked`` into the residency histograms.

.. list-table::
   :header-rows: 1
   :widths: 28 12 15 15 15 15

   * - alb_regs
     - Nets
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
   * - Full-width drop adds
     - 76,385
     - -5.1
     - +43.8
     - +645.7
     - +14.8
   * - Drops added to the low bits
     - 76,256
     - +151.9
     - +76.9
     - +638.9
     - +17.1

Both runs routed every net with no router DRC violation. The second took
317 s of layout beside other runs. In the full run on the final RTL
alb_regs has +147.6 ps of setup slack at WC, into the residency
histograms.

Hold sets most of the layout area. Every unit input has a 20 ps minimum
delay against a clock tree of about 70 ps, and the 50 ps uncertainty also
applies to hold. Hold repair therefore pads most register inputs. In the
run of release 1.2 the layout area of alb_est and alb_regs was 1.5 to 1.7
times their synthesis area.

Gate-level simulation
---------------------

``make pnr`` runs the synthesized alb_pcu (the netlist of ``make synth``)
in the simulator with the ASAP7 cell models and no timing checks. Every
register starts unknown. ``dv/tb/netlist.f`` replaces the RTL in the
top-level file list with the netlist and the behavioral RAM models. In
the ``make pnr`` run of the final RTL, whose synthesis step builds with the
guard band, both tests below passed on the netlist of alb_pcu, e2e in 25 s
and the reset check in 7 s. The tb_top visit tests reach the RAM models
through the RTL hierarchy, so they run on the RTL only.

.. list-table::
   :header-rows: 1
   :widths: 22 48 14 16

   * - Test
     - Check
     - Result
     - Wall time
   * - e2e (``tb_top``, seed 1)
     - the top-level end-to-end test against the C++ reference model
     - passed
     - 25 s
   * - reset_x (``tb_reset_x``)
     - from unknown values, every control output is known after 4 reset
       cycles, in 2 cycles of reset and 16 after it, and request and ready
       outputs are low in reset
     - passed
     - 7 s

The reset check covers ``o_pready``, ``o_pslverr``, ``o_irq``, every
request, tag, VID and ratio output, the clock gate, retention, droop and
throttle outputs, ``o_pre_stretch``, ``o_budget_ready``, ``o_tel_valid``,
the command outputs and both link outputs. It leaves out the data buses ``o_prdata`` and ``o_tel_data``,
which are only read with ``o_pready`` and ``o_tel_valid``.

Run times
---------

All times are wall times on 8 cores that were shared with simulation runs
at the time, so they vary between runs. The layout figures are from the
``make pnr`` and ``make synth`` runs of the final RTL.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - Wall time
     - Target
   * - Full-size synthesis and equivalence
     - synthesis 46 s, equivalence 192 s
     - ``make synth``
   * - Whole layout run, fifteen layouts and gate-level tests
     - 1,074 s
     - ``make pnr``
   * - Layout of alb_regs
     - 162 s
     - ``make pnr``
   * - Layout of alb_est
     - 127 s
     - ``make pnr``
   * - Layout of each other unit
     - 40 s to 75 s
     - ``make pnr``
   * - Equivalence of one routed unit
     - 0 s (alb_arb) to 16 s (alb_dvfs)
     - ``make pnr``
   * - Gate-level tests
     - 35 s
     - ``make pnr``

Not done
--------

* alb_pcu was not laid out whole, and no layout joins the units. Paths
  between units are timed after layout only against the port budgets of
  the SDC, and the paths of "Paths through several units" not at all.
* The routed design was not checked by a DRC deck beyond the router's own
  check, and no LVS was run.
* Hold at the unit ports rests on the 20 ps minimum port delay with an
  ideal clock at the neighbouring register. In the joined design the
  launching register sits on the same clock tree, so most of the hold
  buffers at unit inputs would not be needed.
* Only the synthesized netlist, not a routed one, was simulated at gate
  level, and without delays.
* Only one top-level test (e2e, seed 1) runs at gate level.
