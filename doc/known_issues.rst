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
   * - ``coalesce_pair``, ``coalesce_toggle``, ``coalesce_forward``, ``rand_coalesce_spec`` (seeds 1 and 2), ``rand_coalesce_dense_spec`` (seeds 1 and 2)
     - fail in both simulators. The testbench's drain model was written before the merge rules of the store buffer were specified and merges where the specification does not (for example into one of the four entries at the head). ``coalesce_forward`` also ends with a load that gets no result within 200 cycles, not yet traced to the testbench or the RTL
   * - ``model_fence_mark``
     - fails in the team simulator only, because its sweep never places the invalidation two or three cycles before the fence completion, so the cases it exists for are not reached
   * - ``rand_atomic_local_spec`` (seed 2)
     - fails in the team simulator only. A load that hits the L1D is not written back four cycles after its address, not yet traced to the testbench's expectation or the RTL

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - predicted waits, training and the clear of the predictor at the ports
     - no top-level test yet. In every test the bound checker of ``chl_mdp`` compares each lookup with a reference copy of the table, and the replay checker checks the training outputs at every store-load request
   * - store data taken from the data port into the SQ head window
     - not reached by any test. It serves a store that commits two cycles after its data transfer, and the testbench's ROB commits no earlier than the cycle after a completion, so no earlier than three cycles after the data. With the port path removed from a copy of the RTL, ``rand_mixed_spec`` (seed 1), ``throughput``, ``fwd_store_buffer`` and ``rand_atomic_spec`` (seed 1) still pass in the team simulator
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
     - not measured after layout. ``make synth`` at full size misses the clock in static timing by 42 ps after a 50 ps setup margin, on 23 link bits of LQ entries reached from ``dp_ld0_rob`` through the allocation of the snapshot mask, and its estimate of the layout meets it with 13 ps to spare. No layout has been run
