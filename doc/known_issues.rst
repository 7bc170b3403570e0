Known issues
============

Each line is a feature of the specification that is not built yet, a check that is not run yet, or a target that is missed or not measured, with its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - training of the memory dependence predictor
     - not connected. The replay unit does not yet give the LQ and SQ indices of the violation it picks, so the training input of ``chl_mdp`` is tied to 0, the table stays empty, no load is predicted and PRED_WAIT stays 0. Lookup, the predicted wait, the write buffer and the clear are built
   * - LR, SC, AMOs, FENCE and FENCE.TSO, the L1D atomic port and the acquire check (flush request cause 2)
     - not built. These ops must not be dispatched, and the atomic port stays idle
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
   * - predicted waits, training and the clear of the predictor at the ports
     - not exercised, because the training input is tied to 0 (above). In every test the bound checker of ``chl_mdp`` compares each lookup with a reference copy of the table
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
     - missed. ``make synth`` at full size gives a worst setup slack of -186 ps in static timing with a 50 ps setup margin (118 failing endpoints), while its estimate of the layout meets the clock with 14 ps to spare. The failing paths run from the L1D response of S3 through the A2 filter into the flush request register, from the SQ head pointer through the commit shift into the store buffer entries, and from store data through the reissue pick into the LQ state (-21 ps). No layout has been run
