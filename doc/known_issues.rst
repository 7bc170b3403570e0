Known issues
============

Each line is a failing test, a weakness of the tests, a check that is not run yet, or a target that is missed or not measured, with its reason.

Failing tests
-------------

Failing tests are marked ``known`` in ``dv/tests/tests.txt``, run in ``make test`` without failing it, and are listed here with their reason.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``ctrl_conservative_edge`` (seed 1)
     - CONSERVATIVE written as 1 in the cycle of a load's address transfer (S0) must apply to that load, which enters S1 in the next cycle, after the write has taken effect. The load instead runs in speculative mode and writes back 4 cycles after its address while an older store has no address. The rounds with the write in S0-1 and S1 pass in the simulator
   * - ``ctrl_traffic`` (seeds 1, 2, 4 ``mdp0``, 5 ``coal0`` and 6 ``mdp0,coal0``)
     - the same case under traffic, seen in the simulator. In seeds 1, 2, 4 and 6 CONSERVATIVE is written as 1 in the address cycle of the load. Seed 1: write in cycle 3355, the load (op 3496) writes back in 3359, an older store address comes in 3373. Seed 2: write in 147, the load (op 168) writes back in 151, an older address comes in 154. Seed 4: write in 1163, the load (op 1212) writes back in 1167, an older address comes in 1165. Seed 6: write in 2006, the load (op 2012) writes back in 2010, an older address comes in 2020. In seed 5 the load (op 1177) entered S1 in conservative mode in cycle 1277 and is named by a store-load request. Seed 3 in the reduced build does not meet the case and passes. ``ctrl_traffic_speculative`` keeps the other two fields under test meanwhile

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
   * - generate branches that no shipped build takes
     - have no coverage points, so line and branch coverage does not count them. The unsupported-shape stop of the RAM wrapper is the only such branch

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - line and branch coverage and the cover points (``make coverage``)
     - written, and not yet run over the whole list. No coverage figure or cover point hit has been measured, and none of the new cover points has been seen hit in either simulator. A smoke test with the cover checker bound passes in the simulator. Verilator elaborates the five shipped builds with it, and no Verilator run with coverage has finished. The target is not part of the CI command yet
   * - ``make formal``
     - not in CI yet, and it fails until ``sb_order_coal1`` and ``sb_order_cover`` have been decided. Both now run at ``SB_ENTRIES`` = 16, the smallest power of two at which a merge is possible, and have not been run at that size. On the shared machine the store buffer tasks take about as long as the per-task limit of 600 s or longer (``sb_order_coal0`` took 594 s, ``sb_order_coal1`` was still in its one-step induction after 15 minutes), most of it in the front end and the induction, so the target has not been timed as a whole
   * - layout, equivalence of the routed netlist and the gate-level run (``make pnr``)
     - run outside CI, on the layout build only (reduced queues, full predictor table). The full design, about 398,000 cells, is not laid out. The gate-level run leaves out the bound checkers, because they name internal signals that the netlist lacks. It passes on the synthesized netlist of the current RTL
   * - equivalence of the routed netlist
     - not proved yet. No layout that routes without violations has reached the check. The same job on the synthesized netlist of the layout build of the current RTL ends with exit status 0, with the four macros compared at their pins
   * - the protocol models (``make model``)
     - run outside CI, as the models' own target
   * - Verilator runs of the ``ctrl_`` tests, ``coalesce_drain_commit``, the redispatch rounds of ``mdp_redispatch``, the ``_nocoal`` lines and the speculative random tests with merging on
     - not seen yet. Only part of these lines has run, in the simulator alone, because the Verilator builds did not finish in the time given to them

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - line and branch coverage of ``rtl/``, 90% each
     - not measured. ``make coverage`` fails until a run of the list has left a coverage file for every test line
   * - layout without router violations
     - missed. Every net is routed, but 6 violations are left on M4 at one pin of a predictor macro, on a net that leaves the pin column of the last macro in a row of four. The macros stood 2 um apart there, and their pins face the neighbouring macro. ``syn/pnr/macros.tcl`` now stands them in one column at the right edge of the core, with their pins toward the cells and on the routing tracks of M4 and M5. A column whose pins were off the M5 tracks still had 26 violations at the pins after seven router iterations, and the layout with the pins on the tracks has not finished yet
   * - 400 MHz at the ASAP7 slow corner, layout build
     - met after layout, in the layout with the 6 router violations, whose RTL came before the reduced SQ head port and the predictor read in S0. The worst slack is +392 ps for setup and +55 ps for hold at WC, and +1,216 ps and +20 ps at BC, with extracted wires and a propagated clock. The current RTL has not been laid out. Its synthesis at the layout size meets the clock in static timing with 421 ps to spare after a 50 ps setup margin, and its estimate of the layout with 243 ps
   * - 400 MHz at the ASAP7 slow corner, full size
     - not measured after layout. ``make synth`` at full size meets the clock in static timing with 43 ps to spare after a 50 ps setup margin, and its estimate of the layout with 1 ps. Results move by up to about 190 ps between runs on paths that a change does not touch, and the worst path (``dp_ld0_rob`` into the link bits of the LQ entries) was at -42 ps in one earlier run of the same logic, so the margin is not settled until layout. The full size has not been laid out
