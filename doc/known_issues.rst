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
   * - generate branches that no shipped build takes
     - have no coverage points, so line and branch coverage does not count them. The unsupported-shape stop of the RAM wrapper is the only such branch

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - formal proofs, layout (``make pnr``) and equivalence of the routed netlist
     - not written yet. CI runs lint, the tests, the elaboration check and the mutants
   * - line and branch coverage and the cover points (``make coverage``)
     - written, and not yet run over the whole list. No coverage figure or cover point hit has been measured, and none of the new cover points has been seen hit in either simulator. A smoke test with the cover checker bound passes in the simulator. Verilator elaborates the five shipped builds with it, and no Verilator run with coverage has finished. The target is not part of the CI command yet
   * - the protocol models (``make model``)
     - run outside CI, as the models' own target

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - line and branch coverage of ``rtl/``, 90% each
     - not measured. ``make coverage`` fails until a run of the list has left a coverage file for every test line
   * - 400 MHz at the ASAP7 slow corner
     - not measured after layout. ``make synth`` at full size meets the clock in static timing with 43 ps to spare after a 50 ps setup margin, and its estimate of the layout with 1 ps. Results move by up to about 190 ps between runs on paths that a change does not touch, and the worst path (``dp_ld0_rob`` into the link bits of the LQ entries) was at -42 ps in one earlier run of the same logic, so the margin is not settled until layout. No layout has been run
