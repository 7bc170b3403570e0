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
   * - directed tests of the protocol model cases that need atomics or fences (:doc:`verification`, Protocol model cases)
     - waiting for those ops
   * - line and branch coverage, formal proofs, layout (``make pnr``) and equivalence of the routed netlist
     - not written yet. CI runs lint, the tests, the elaboration check and the mutants

Failing tests
-------------

These tests are marked ``known`` in the test list, so their failure does not fail ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - State
   * - ``mdp_loop``
     - fails because the predictor is not built. The loop keeps violating about once per iteration, so the run stops at the 20th violation after the first 1,000 iterations
   * - ``mdp_redispatch``
     - fails because the predictor is not built. The load of the iteration after the first violation violates again after it is dispatched again
   * - ``mdp_addr_next``
     - fails because the predictor is not built, so the aliasing pair is not learned
   * - ``mdp_clear``
     - fails because the predictor is not built, so the aliasing pair is not learned
   * - ``mdp_disable``
     - fails because the predictor is not built, so the aliasing pair is not learned
   * - ``pred_wait``
     - fails in the default and the ``coal0`` build because the predictor is not built, so the aliasing pair is not learned. It passes in the builds without the predictor
   * - ``mdp_stale_index``
     - fails in the default and the reduced build because the predictor is not built, so the aliasing pair is not learned. It passes in the build without the predictor
   * - ``rand_mdp_spec``
     - fails in the default and the reduced build because the predictor is not built, so PRED_WAIT stays 0. It passes in the build without the predictor

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - below one violation per 1,000 iterations of an aliasing loop with the predictor
     - missed, because the predictor is not built (``mdp_loop`` in ``make test``)
   * - 400 MHz at the ASAP7 slow corner
     - missed. ``make synth`` at full size gives a worst setup slack of -186 ps in static timing with a 50 ps setup margin (118 failing endpoints), while its estimate of the layout meets the clock with 14 ps to spare. The failing paths run from the L1D response of S3 through the A2 filter into the flush request register, from the SQ head pointer through the commit shift into the store buffer entries, and from store data through the reissue pick into the LQ state (-21 ps). No layout has been run
