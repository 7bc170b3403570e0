Known issues
============

Each line is a failing test, a weakness of the tests, a check that is not run yet, or a target that is missed or not measured, with its reason.

Failing tests
-------------

No test of ``dv/tests/tests.txt`` is marked ``known``. Failing tests are marked so there, run in ``make test`` without failing it, and are listed here with their reason.

Weaknesses of the tests
-----------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - State
   * - a predictor lookup that misses the training of the previous cycle
     - caught by the bound predictor checker (``a_lookup_sees_training``), not by a port-level test. ``mdp_redispatch`` also passes on a design with that fault, because the testbench's ROB rarely dispatches the flushed pair again in the cycle after the request
   * - coalescing rounds in which an older entry of the merge target drains in the commit cycle
     - reached only by the random coalescing tests, not by a directed round
   * - the coalescing barrier of an LR, SC or AMO
     - not visible at the ports, because these ops execute only with the store buffer empty, so no older entry is left for them to close. Only fences are tested as barriers
   * - store data taken from the data port into the SQ head window
     - not reached by any test. It serves a store that commits two cycles after its data transfer, and the testbench's ROB commits no earlier than the cycle after a completion, so no earlier than three cycles after the data. With the port path removed from a copy of the RTL, ``rand_mixed_spec`` (seed 1), ``throughput``, ``fwd_store_buffer`` and ``rand_atomic_spec`` (seed 1) still pass in the team simulator
   * - ``reset_traffic`` on other seeds
     - on some seeds the load pipe checker compares a response with a request accepted before a reset in mid-traffic, whose response the reset L1D model never sends, so the run ends with an error. The listed seed passes

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - line and branch coverage, formal proofs
     - not written yet. CI runs lint, the tests, the elaboration check and the mutants
   * - layout, equivalence of the routed netlist and the gate-level run (``make pnr``)
     - run outside CI, on the layout build only (reduced queues, full predictor table). The full design, about 398,000 cells, is not laid out. The gate-level run leaves out the bound checkers, because they name internal signals that the netlist lacks. It passes on the synthesized netlist of the current RTL
   * - equivalence of the routed netlist
     - not proved yet. No layout that routes without violations has reached the check. The same job on the synthesized netlist of the layout build of the current RTL ends with exit status 0, with the four macros compared at their pins
   * - the protocol models (``make model``)
     - run outside CI, as the models' own target

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - layout without router violations
     - missed. Every net is routed, but 6 violations are left on M4 at one pin of a predictor macro, on a net that leaves the pin column of the last macro in a row of four. The macros stood 2 um apart there, and their pins face the neighbouring macro. ``syn/pnr/macros.tcl`` now stands them in one column at the right edge of the core, with their pins toward the cells and on the routing tracks of M4 and M5. A column whose pins were off the M5 tracks still had 26 violations at the pins after seven router iterations, and the layout with the pins on the tracks has not finished yet
   * - 400 MHz at the ASAP7 slow corner, layout build
     - met after layout, in the layout with the 6 router violations, whose RTL came before the reduced SQ head port and the predictor read in S0. The worst slack is +392 ps for setup and +55 ps for hold at WC, and +1,216 ps and +20 ps at BC, with extracted wires and a propagated clock. The current RTL has not been laid out. Its synthesis at the layout size meets the clock in static timing with 421 ps to spare after a 50 ps setup margin, and its estimate of the layout with 243 ps
   * - 400 MHz at the ASAP7 slow corner, full size
     - not measured after layout. ``make synth`` at full size meets the clock in static timing with 43 ps to spare after a 50 ps setup margin, and its estimate of the layout with 1 ps. Results move by up to about 190 ps between runs on paths that a change does not touch, and the worst path (``dp_ld0_rob`` into the link bits of the LQ entries) was at -42 ps in one earlier run of the same logic, so the margin is not settled until layout. The full size has not been laid out
