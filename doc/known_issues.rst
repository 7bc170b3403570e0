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
   * - ``amo_functions``
     - LR, SC and AMOs are not built. No request reaches the atomic port, the first AMO never completes and the watchdog ends the run
   * - ``lr_sc``
     - the first LR never completes
   * - ``sc_reservation_loss``
     - the first LR never completes
   * - ``atomic_exceptions``
     - the misaligned LR never completes, since the unit raises no exception for it
   * - ``amo_load_wait``
     - the AMO never completes
   * - ``fence_acquire``
     - fences and the acquire check are not built, so the first fence never completes
   * - ``fence_litmus_sb``
     - the fence of the first iteration never completes
   * - ``rand_atomic_spec``
     - the first LR, SC or AMO of the program never completes
   * - ``rand_atomic_local_spec``
     - the first LR, SC or AMO of the program never completes
   * - ``model_fence_forward``
     - the fence never completes
   * - ``model_lr_load``
     - the loads after the LR wait for it although an LR overlaps no load, and the LR never completes
   * - ``model_amo_head_flush``
     - the AMO never completes
   * - ``model_sc_remote``
     - the first LR never completes
   * - ``model_fence_mark``
     - the fence never completes
   * - ``model_drain_invalidate``
     - the fence never completes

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
