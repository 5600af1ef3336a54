Known issues
============

Each line is a failing test, a missed target, a check that was not run or a
weakness found by a probe or by reasoning, with its reason. No test of
``make test`` is marked as a known failure today.

Implementation
--------------

* The full-size netlist misses 2.5 ns by 15.5 ps in the static timing report
  before layout sizing (``make synth``), in the sequencer target registers
  and the cap multiplier products. The synthesis layout estimate meets the
  clock with 24 ps to spare. The units were laid out and met timing
  (``make pnr``) before the last two timing fixes in the event log and the
  estimator, and were not laid out again after them.
* The block is laid out unit by unit, not whole, because it synthesizes to
  about 49,500 cells. Paths between units are timed only against the port
  budgets of the SDC. No DRC deck beyond the router's own check and no LVS
  were run.
* Hold is repaired to 20 ps past zero at the unit ports, against a 20 ps
  minimum input delay. This margin was chosen, not measured.

Verification
------------

* The unit testbenches of the droop responder, estimator, policy engine and
  sequencer were written together with their units, from the
  specification. Their expected values come from references written in the
  testbenches, so a misreading shared by a unit and its testbench is not
  caught there. The top-level model, the top-level tests and the
  four-instance harness were written from the specification without
  reading the RTL.
* The top-level model takes the settled P-state and the regulator handshake
  from the design as observed inputs and does not predict the sequencer
  cycle by cycle. Sequencer events (codes 0x40 to 0x44) are not compared.
  The sequencer is checked by invariants, plant models, formal proofs and
  its own unit testbench.
* The harness checks commands against the limits and invariants only. It
  does not run the transaction-level model.
* Histogram saturation at 2^48, HIST_OVF and the 16-bit saturation of the
  event drop and overflow counters are not reached by any test. Design
  review DR-12 asks for a forced start value in a unit test, and the
  register file has no unit testbench.
* The cap gains (KP 256, KI 48) were chosen for a plant gain of about 3.5 W
  per P-state with the reset estimator weights. A cluster with a very
  different gain converges more slowly. At a 160 us period a lowering by
  the policy still acts once a period; only raises follow the cap tick.
* The sequencer logs at most one event a cycle. A lower-priority event that
  falls in the same cycle as another is not logged and not counted.
* Mutant M33 (a 2^-12 mW offset on one EWMA input) survives its test and
  is waived, because no directed estimator test drives an EWMA fraction to
  a carry.
* The simulator's line coverage does not count a ``return`` inside a
  function, so two functions in alb_arb and alb_quant show uncovered lines
  that the cover points show are reached.
