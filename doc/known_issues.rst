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
   * - ``coalesce_pair``, ``coalesce_toggle``, ``coalesce_forward``, ``rand_coalesce_spec``, ``rand_coalesce_dense_spec``
     - fail, because the store buffer does not merge (coalescing is not built). The first lane transfer of a doubleword that two stores wrote carries only the older store's bytes

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - directed tests of the protocol model cases that need atomics or fences (:doc:`verification`, Protocol model cases)
     - waiting for an L1D atomic model in the top-level testbench
   * - LR, SC, AMOs and fences in the top-level testbench
     - not run. The testbench dispatches none of them and its L1D model refuses atomic requests. The atomic unit runs alone in its own testbench, and the store queue parts (the head ready bit, the result on ``cpl0``, the completion of a faulting or misaligned atomic, no search match and no reverse search for an LR, the wait of a younger load on an SC or AMO) and the acquire check have bound assertions that no test reaches yet
   * - deliberate faults in ``chl_atomic``
     - not drawn, because the mutant script runs its faults against the top-level tests, which dispatch no atomics or fences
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
