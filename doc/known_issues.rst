Known issues
============

Each line is a feature of the specification that is not built yet, a check that is not run yet, or a target that is missed or not measured, with its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - memory dependence predictor (``MDP_EN``, CTRL.MDP_DISABLE, MDP_CLEAR, PRED_WAIT)
     - not built. Loads speculate blindly whatever ``MDP_EN`` says. The parameter, the register fields and the counter exist, and the counter stays 0. The replay unit's training outputs are built and read by nothing
   * - LR, SC, AMOs, FENCE and FENCE.TSO and the L1D atomic port
     - not built. These ops must not be dispatched, and the atomic port stays idle. The acquire check (flush request cause 2) is built in the LQ and the replay unit, and its input from the atomic unit is tied low until that unit exists
   * - store buffer coalescing (``SB_COALESCE``, CTRL.COALESCE_DISABLE)
     - not built. Every retired doubleword takes its own entry

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - directed tests of the protocol model cases that need atomics or fences (:doc:`verification`, Protocol model cases)
     - waiting for those ops
   * - tests of the acquire check and of the training outputs
     - waiting for the atomic unit and the predictor, which drive and read them. Until then the bound checker of the replay unit checks the training outputs at every store-load request, and the acquire assertions of the LQ and replay checkers are not exercised, because the acquire input is tied low
   * - line and branch coverage, formal proofs, layout (``make pnr``) and equivalence of the routed netlist
     - not written yet. CI runs lint, the tests, the elaboration check and the mutants

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - below one violation per 1,000 iterations of an aliasing loop with the predictor
     - not measured, because the predictor is not built
   * - 400 MHz at the ASAP7 slow corner
     - not measured after layout. ``make synth`` at full size meets the clock in static timing with 19 ps to spare after a 50 ps setup margin, and its estimate of the layout with 27 ps. No layout has been run
