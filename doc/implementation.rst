Albufeira-PCU implementation
============================

The block is taken to the ASAP7 PDK on its one clock, the 400 MHz reference
clock (2,500 ps). Synthesis of the full design gives 97,135 cells, which is
over the 40,000 cells up to which a block is laid out whole. We therefore
lay out alb_pcu unit by unit. All thirteen units go through the OpenROAD flow
scripts from one configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). The full-size design is synthesized and timed at
the slow corner, proved equal to its RTL and simulated at gate level.

The tools and the step that each one runs are listed in ``tools/README.rst``.

Constraints
-----------

The same SDC constrains the full design and every unit. A unit's ports get
the same budget as the ports of alb_pcu, which is pessimistic for the many
unit ports that face a register of the neighbouring unit.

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
proves the netlist equal to the RTL. No path has negative setup slack in the
static timing report of the netlist, before any layout sizing, and
synthesis also meets the clock by its own estimate of the layout (wires,
clock tree and port buffers). The report does not time hold, which is
repaired and timed in the layout of each unit.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Target
   * - Cells (registers)
     - 97,135 (22,231)
     - ``make synth``
   * - Cell area, macros included
     - 30,629.2 um\ :sup:`2`
     - ``make synth``
   * - Macros
     - 2 fakeram_256x128, 1 fakeram7_128x64, 4 fakeram7_2048x39
     - ``make synth``
   * - Worst setup slack, WC, timing report
     - +6.8 ps (``i_gsync`` into ``u_dvfs.tgt_vid_r[7]``)
     - ``make synth``
   * - Total negative slack, WC, timing report
     - 0
     - ``make synth``
   * - Setup slack by the synthesis layout estimate
     - +13 ps (``u_regs.index_r`` to ``o_prdata``)
     - ``make synth``
   * - Netlist against RTL
     - equivalent
     - ``make synth``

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
reciprocal divider, the second boxcar and the cap controller. No path
misses the clock with it, so no RTL was changed for timing. The worst path
now runs from ``i_gsync`` into the sequencer's trimmed target VID
(``u_dvfs.tgt_vid_r[7]``, +6.8 ps). None of the ten worst endpoints of the
report lies in the estimator, the cap controller or the register file, so
every path that ends there has at least +89 ps. By the layout estimate the
register read to ``o_prdata`` is still the latest path (+13 ps).

The MAC, the trim correction and the prediction then had three copies of
the same split multiplier, and these now share one module,
``alb_est_mul``, instantiated behind each unit's operand registers. The
logic and the cycle of every product are unchanged. The product registers
are now named ``u_est.u_mac.u_mul.prod_r`` and likewise under ``u_trim``
and ``u_pred``. ``make synth`` gives the same figures as above (97,135
cells, worst +6.8 ps into ``u_dvfs.tgt_vid_r[7]``), and the netlist is
equal to the RTL. The layout of alb_est has not been run again since.

Layout
------

``make pnr`` synthesizes each unit, lays it out to a routed design with
fill, times it at both corners on the extracted parasitics, and proves the
routed netlist equal to the unit's RTL. It then synthesizes alb_pcu again
and runs the gate-level tests. A unit passes when every net is routed, the
router reports no DRC violation, no setup or hold slack is negative at WC
or BC, and the equivalence check ends with a proof. Every unit passes.

For this tree the four units whose RTL changed since release 1.3 were
laid out again from the final RTL, with ``bash tools/pnr.sh alb_visit
alb_est alb_regs alb_cap`` (the unit step of ``make pnr`` for those
units). Each passes: every net routed, router DRC 0, no negative setup or
hold slack at WC or BC, and each routed netlist equal to its RTL.

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 18 18 18

   * - Unit
     - Nets
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
   * - alb_visit (four macros)
     - 9,812
     - +177.5
     - +73.9
     - +736.3
     - +10.8
   * - alb_est
     - 44,747
     - +411.7
     - +88.5
     - +1,121.4
     - +17.1
   * - alb_regs
     - 73,615
     - +116.9
     - +75.2
     - +641.5
     - +16.3
   * - alb_cap
     - 3,549
     - +558.1
     - +87.8
     - +811.1
     - +19.2

The layout of alb_visit took 266 s, of alb_est 365 s, of alb_regs 322 s
and of alb_cap 67 s, beside a run of ``.ci/run``. The other ten units have
the RTL of release 1.3.

The merge of the predicted-power law changed alb_regs again (the
``CAP_CORR`` word and the 16-entry ``PRED`` read path). In the ``make pnr``
run of that tree, alb_regs missed setup at WC by 5.1 ps into
``u_evlog.drops_r[0]``, and every other unit passed. The path starts at an
event valid bit of ``i_evt`` with its 750 ps input delay. The same bit
reaches the pending queue counters through little logic, so hold repair puts
11 buffers (411 ps at WC) on the input, ahead of the drop count and the
16-bit saturating add. The merge added only 8 registers to the unit, and its
clock tree kept five levels (9,649 sinks against 9,641). At BC the register
that sets the hold chain is clocked 140.4 ps after the port against 128.7 ps
before the merge, and the drop path was already the tightest WC path of the
unit before (+116.9 ps).

We now add each cycle's drops, at most 13, to the low four bits of the drop
and overflow counts only. The upper twelve bits are incremented from the
registers ahead of the event inputs and picked by the low carry, which also
saturates the count. Every register holds the same value in every cycle as
before, and the routed netlist is proved equal to the RTL. The unit step of
``make pnr`` (``bash tools/pnr.sh alb_regs``) gives the second row below.
The drop path now has +422.1 ps at WC, and the worst WC setup path runs from
``i_patch_locked`` into the residency histograms.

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
317 s of layout beside other runs.

The run of release 1.3 laid out all thirteen units of that release from its
final RTL in one ``make pnr``: every net routed, router DRC 0, no negative setup or
hold slack at WC or BC (worst setup +25.7 ps at ``o_seq`` of alb_dvfs,
WC; worst hold +15.4 ps, alb_policy, BC), every routed netlist equal to
its RTL, and the gate-level e2e and reset checks passed. alb_trim has
9,021 nets, setup +42.4 ps and hold +96.4 ps at WC, setup +506.8 ps and
hold +18.9 ps at BC. The table below holds the per-unit figures of the
release 1.2 run and was not taken again.

.. list-table::
   :header-rows: 1
   :widths: 12 9 10 10 9 9 9 9 6 10 7

   * - Unit
     - Cells
     - Synthesis area (um\ :sup:`2`)
     - Layout area (um\ :sup:`2`)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Router DRC
     - Nets, all routed
     - Equal to RTL
   * - alb_regs
     - 32,479
     - 4,937.0
     - 7,403
     - 204.4
     - 35.4
     - 681.3
     - 17.1
     - 0
     - 62,138
     - yes
   * - alb_borrow
     - 2,274
     - 324.1
     - 494
     - 297.0
     - 91.5
     - 1,020.6
     - 19.6
     - 0
     - 4,592
     - yes
   * - alb_est
     - 9,549
     - 1,345.6
     - 2,307
     - 450.4
     - 95.5
     - 1,120.0
     - 18.4
     - 0
     - 22,183
     - yes
   * - alb_dvfs
     - 3,240
     - 430.2
     - 648
     - 63.7
     - 94.9
     - 916.0
     - 19.6
     - 0
     - 6,214
     - yes
   * - alb_policy
     - 2,282
     - 3,089.5
     - 3,416
     - 599.1
     - 97.7
     - 786.7
     - 15.4
     - 0
     - 5,064
     - yes
   * - alb_cap
     - 2,205
     - 297.1
     - 387
     - 544.5
     - 88.4
     - 815.9
     - 18.8
     - 0
     - 3,537
     - yes
   * - alb_quant
     - 1,415
     - 203.8
     - 316
     - 535.7
     - 84.5
     - 1,136.1
     - 19.6
     - 0
     - 3,219
     - yes
   * - alb_arb
     - 839
     - 103.6
     - 174
     - 453.1
     - 80.3
     - 710.1
     - 20.8
     - 0
     - 1,993
     - yes
   * - alb_btport
     - 1,050
     - 150.1
     - 293
     - 711.1
     - 83.7
     - 1,230.8
     - 19.9
     - 0
     - 2,997
     - yes
   * - alb_droop
     - 731
     - 114.0
     - 215
     - 775.3
     - 90.8
     - 1,254.9
     - 20.1
     - 0
     - 2,413
     - yes
   * - alb_sched
     - 307
     - 38.4
     - 54
     - 519.0
     - 97.7
     - 745.1
     - 19.8
     - 0
     - 493
     - yes
   * - alb_hint
     - 3,818
     - 478.2
     - 647
     - 43.4
     - 84.9
     - 518.2
     - 18.5
     - 0
     - 5,907
     - yes

Every figure in the table was measured by ``make pnr``. Cells and
synthesis area are those of the unit's own synthesis. Layout area is the
cell area after routing, hold buffers and macros included. The router's
antenna check and the final report show no antenna, slew, capacitance or
fanout violation in any unit.

Every unit was laid out from the release RTL in one run of ``make pnr``.
The tightest setup path in the layout is the output path of alb_hint to
``o_sts_ovf`` against its port budget, with 43.4 ps to spare at WC,
followed by alb_dvfs with 63.7 ps. At the top level both ends of the first
are registers.

Hold sets most of the layout area. Every unit input has a 20 ps minimum
delay against a clock tree of about 70 ps, and the 50 ps uncertainty also
applies to hold. Hold repair therefore pads most register inputs, and the
layout area of alb_est and alb_regs is 1.5 to 1.7 times their synthesis
area.

Gate-level simulation
---------------------

``make pnr`` runs the synthesized alb_pcu (the netlist of ``make synth``)
in the simulator with the ASAP7 cell models and no timing checks. Every
register starts unknown. ``dv/tb/netlist.f`` replaces the RTL in the
top-level file list with the netlist and the behavioral RAM models. The
netlist of this tree (97,135 cells, with the predicted-power cap law)
passed both tests below with ``bash tools/gls.sh`` after ``make synth``,
e2e in 47 s and the reset check in 9 s. The tb_top visit tests reach the RAM models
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
     - 47 s
   * - reset_x (``tb_reset_x``)
     - from unknown values, every control output is known after 4 reset
       cycles, in 2 cycles of reset and 16 after it, and request and ready
       outputs are low in reset
     - passed
     - 9 s

The reset check covers ``o_pready``, ``o_pslverr``, ``o_irq``, every
request, tag, VID and ratio output, the clock gate, retention, droop and
throttle outputs, ``o_pre_stretch``, ``o_budget_ready``, ``o_tel_valid``,
the command outputs and both link outputs. It leaves out the data buses ``o_prdata`` and ``o_tel_data``,
which are only read with ``o_pready`` and ``o_tel_valid``.

Run times
---------

All times are wall times on 8 cores that were shared with simulation runs
at the time, so they vary between runs.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - Wall time
     - Target
   * - Full-size synthesis, timing report and equivalence
     - 240 s (synthesis 44 s, equivalence 195 s)
     - ``make synth``
   * - Whole layout run, thirteen units and gate-level tests
     - about 30 min, beside a run of ``.ci/run``
     - ``make pnr``
   * - Layout of alb_regs
     - 248 s
     - ``make pnr``
   * - Layout of alb_arb
     - 295 s
     - ``make pnr``
   * - Layout of each other unit
     - 70 s to 143 s
     - ``make pnr``
   * - Equivalence of one routed unit
     - 1 s (alb_btport) to 57 s (alb_dvfs)
     - ``make pnr``
   * - Gate-level tests
     - 28 s
     - ``make pnr``

Not done
--------

* alb_pcu was not laid out whole, and no layout joins the units. Paths
  between units are timed only against the port budgets of the SDC.
* The routed design was not checked by a DRC deck beyond the router's own
  check, and no LVS was run.
* Hold at the unit ports rests on the 20 ps minimum port delay with an
  ideal clock at the neighbouring register. In the joined design the
  launching register sits on the same clock tree, so most of the hold
  buffers at unit inputs would not be needed.
* Only the synthesized netlist, not a routed one, was simulated at gate
  level, and without delays.
* Only one top-level test (e2e, seed 1) runs at gate level.
