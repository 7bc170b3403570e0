Known issues
============

Each line is a feature of the specification that is not built yet, a check that is not run yet, or a target that is missed or not measured, with its reason.

Failing tests
-------------

These tests are marked ``known`` in ``dv/tests/tests.txt``, so they run in ``make test`` without failing it.

.. list-table::
   :header-rows: 1

   * - Test
     - State

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - predicted waits, training and the clear of the predictor at the ports
     - no top-level test yet. In every test the bound checker of ``chl_mdp`` compares each lookup with a reference copy of the table, and the replay checker checks the training outputs at every store-load request
   * - line and branch coverage, formal proofs, layout (``make pnr``) and equivalence of the routed netlist
     - not written yet. CI runs lint, the tests, the elaboration check and the mutants

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - below one violation per 1,000 iterations of an aliasing loop with the predictor
     - not measured, because the predictor is not trained yet
   * - 400 MHz at the ASAP7 slow corner
     - not measured after layout. ``make synth`` at full size meets the clock in static timing with 19 ps to spare after a 50 ps setup margin, and its estimate of the layout with 27 ps. No layout has been run
