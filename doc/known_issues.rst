Known issues
============

Each line is a feature of the specification that is not built yet, a check that is not run yet, or a target that is missed or not measured, with its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - State
   * - ``flush_wait_s3``
     - fails in every round. A load in S1 in the cycle N of an older store's address that goes to a wait in S3 (N+2, or N+3 for a line-crossing load), after a refused request or a miss, gets no store-load flush request, although the specification keeps it a candidate of that store. The load reissues and returns the right value, so only the request and its count in FLUSH_STORE_LOAD are missing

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
     - not measured, because the predictor is not trained yet
   * - 400 MHz at the ASAP7 slow corner
     - not measured after layout. ``make synth`` at full size meets the clock in static timing with 19 ps to spare after a 50 ps setup margin, and its estimate of the layout with 27 ps. No layout has been run
