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
   * - the drop rule of the predictor's write buffer
     - no port-level test makes trainings in consecutive cycles on purpose. ``mdp_redispatch`` tests the lookup 1 to 4 cycles after a single training, and the random predictor tests reach the rest at random
   * - the coalescing barrier of an LR, SC or AMO
     - not visible at the ports, because these ops execute only with the store buffer empty, so no older entry is left for them to close. Only fences are tested as barriers
   * - the reissue progress bound at the shipped sizes
     - the formal bound of four cycles holds only while ``LQ_ENTRIES`` / 2 is at most five cycles, the earliest return of a picked load. At the reduced and full sizes the port rules allow ten older loads that keep replaying to take every pick, so no fixed bound is proved there, and bounces and flushes are not bounded by the harness. The simulation checker asserts that the oldest ready load is always picked
   * - the A0 to A1 step of the flush request chain
     - the register from a store address transfer into A1 of the store address pipe is not part of any proof. The proofs cover A1 to A3, and the chain from the transfer is asserted in simulation (``a_flush_a3``)
   * - predictor entries in directed tests
     - the directed tests draw their PCs from the pool of 64, and many hold a store's address while they wait for a younger load. When a PC of the round was trained in an earlier round, the load can be predicted to wait for that store, and the test stops with no result for the load. This is a failure of the test, not of the unit. With the present random streams every line of the list passes in the simulator, and every line of the full, reduced and mdp0 builds passes in Verilator. The coal0 and mdp0,coal0 lines have not been run in Verilator with them. Only ``flush_cancel_candidate`` gives its ops PCs of their own
   * - generate branches that no shipped build takes
     - have no coverage points, so line and branch coverage does not count them. The unsupported-shape stop of the RAM wrapper is the only such branch

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - line and branch coverage and the cover points (``make coverage``)
     - written and not yet run over the whole list, so it is not part of CI. The Verilator builds with line and user coverage did not finish compiling on a shared machine, and the script has only been run on small coverage files made by hand, on which it merges, parses and fails as it should. No coverage figure and no cover point hit has been measured. The cover checker is bound in every test of ``make test`` in both simulators, so its points compile and run, but their hits are counted only by the coverage build. ``make test`` writes no coverage files, and ``make coverage`` runs the list again with them
   * - ``make formal``
     - not in CI yet, because it fails while ``sb_order_coal1`` is undecided. At ``SB_ENTRIES`` = 16, the smallest power of two at which a merge is possible, its base case passes and its induction had not been decided after 10 minutes, when the run was stopped. ``sb_order_cover`` passes at that size in 76 s and reaches every cover, merges included. Every other task is proved or covered (see the test plan), but ``make formal`` has not been timed as a whole on an idle machine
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
   * - CI (``.ci/run``) within half an hour on eight cores
     - missed. A run on a clean clone took 61 minutes on this machine while a layout and two proofs ran beside it for part of the time: lint 82 s, test 1,319 s, elab under 1 s and mutants 2,227 s. The simulator now compiles each build once, but the five Verilator builds of the testbench each hold a source file that takes about ten minutes to compile, and every mutant is a Verilator build of its own. A machine with two cores has not been timed
   * - line and branch coverage of ``rtl/``, 90% each
     - not measured. ``make coverage`` fails until a run of the list has left a coverage file for every test line
   * - layout without router violations
     - missed. The best layout, of the RTL before the reduced SQ head port and the predictor read in S0, with the macros placed by the flow's own placer, routes every net and leaves 6 violations on M4 at one pin of a predictor macro. The current RTL has been laid out twice and leaves more. With the macros in one column at the right edge of the core and their pins on the M4 and M5 tracks (``syn/pnr/macros.tcl``, the committed setting), the router stops with 1,311 violations after five rounds and unrouted nets. With the flow's own macro placement it ends with 349 violations after four rounds, and the final report refuses the parasitics because of 47 shorts. In every case the violations lie at the pins of the register-file macros, so the pin access of the macros, not congestion of the cells, is what the next attempt must solve
   * - 400 MHz at the ASAP7 slow corner, layout build
     - met after layout, in the layout with the 6 router violations, whose RTL came before the reduced SQ head port and the predictor read in S0. The worst slack is +392 ps for setup and +55 ps for hold at WC, and +1,216 ps and +20 ps at BC, with extracted wires and a propagated clock. The current RTL has not been laid out. Its synthesis at the layout size meets the clock in static timing with 421 ps to spare after a 50 ps setup margin, and its estimate of the layout with 243 ps
   * - 400 MHz at the ASAP7 slow corner, full size
     - missed in static timing before repair. ``make synth`` of the current RTL at full size gives a worst slack of -154 ps after a 50 ps setup margin, with 1,023 failing endpoints. All but one are the store buffer entries, reached from ``cm_valid`` through the commit allocation, whose logic has not changed since the run that met with 43 ps to spare, so the synthesis result moves this much between runs. The estimate of the layout meets the clock with 10 ps to spare, and its latest path runs from ``dp_sq1_rob`` into the link bits of the LQ entries. The set compare of S1, which was on the latest path of the earlier estimate, now starts from registers of the predictor, and every path from those has at least 755 ps to spare in static timing. The full size has not been laid out, and the commit path has not been restructured
