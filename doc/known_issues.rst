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
     - not built. Loads speculate blindly whatever ``MDP_EN`` says. The parameter, the register fields and the counter exist, and the counter stays 0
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
   * - line and branch coverage, formal proofs, layout (``make pnr``) and equivalence of the routed netlist
     - not written yet. CI runs lint, the tests, the elaboration check and the mutants

Failing tests
-------------

These tests are marked ``known`` in ``dv/tests/tests.txt``, so they run in ``make test`` without failing it.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``amo_functions``, ``lr_sc``, ``sc_reservation_loss``, ``atomic_exceptions``, ``amo_load_wait``, ``rand_atomic_spec``, ``rand_atomic_local_spec``
     - LR, SC and AMOs are not built, so no request reaches the atomic port and the ops never complete
   * - ``fence_acquire``, ``fence_litmus_sb``
     - fences and the acquire check are not built
   * - ``model_fence_forward``, ``model_lr_load``, ``model_amo_head_flush``, ``model_sc_remote``, ``model_fence_mark``, ``model_drain_invalidate``
     - the protocol model cases need LR, SC, AMOs, fences or the acquire check, which are not built

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - below one violation per 1,000 iterations of an aliasing loop with the predictor
     - not measured, because the predictor is not built
   * - 400 MHz at the ASAP7 slow corner
     - missed. ``make synth`` at full size gives a worst setup slack of -186 ps in static timing with a 50 ps setup margin (118 failing endpoints), while its estimate of the layout meets the clock with 14 ps to spare. The failing paths run from the L1D response of S3 through the A2 filter into the flush request register, from the SQ head pointer through the commit shift into the store buffer entries, and from store data through the reissue pick into the LQ state (-21 ps). No layout has been run
