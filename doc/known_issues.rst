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
   * - acquire check (flush request cause 2)
     - not built. The atomic unit signals every acquire op, but the load queue does not yet look for marked younger loads, so a FENCE, FENCE.TSO, LR or aq atomic flushes nothing and a younger load can keep a value older than the op allows
   * - store buffer coalescing (``SB_COALESCE``, CTRL.COALESCE_DISABLE)
     - not built. Every retired doubleword takes its own entry

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - directed tests of the protocol model cases that need atomics or fences (:doc:`verification`, Protocol model cases)
     - waiting for an L1D atomic model in the top-level testbench
   * - LR, SC, AMOs and fences in the top-level testbench
     - not run. The testbench dispatches none of them and its L1D model refuses atomic requests. The atomic unit runs alone in its own testbench, and the store queue parts (the head ready bit, the result on ``cpl0``, the completion of a faulting or misaligned atomic, no search match and no reverse search for an LR, the wait of a younger load on an SC or AMO) have bound assertions that no test reaches yet
   * - deliberate faults in ``chl_atomic``
     - not drawn, because the mutant script runs its faults against the top-level tests, which dispatch no atomics or fences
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
