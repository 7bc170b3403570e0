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

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - directed tests of the protocol model cases that need atomics or fences (:doc:`verification`, Protocol model cases)
     - waiting for those ops
   * - tests with coalescing on (CTRL.COALESCE_DISABLE = 0)
     - not written yet. Every test in ``dv/tests/tests.txt`` sets the bit at its start, so ``make test`` does not exercise merging. The bound store buffer checker models the merges and checks every lane transfer against that model whenever the bit is 0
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
     - missed. ``make synth`` at full size gives a worst setup slack of -260 ps in static timing with a 50 ps setup margin (40 failing endpoints), while its estimate of the layout meets the clock with 27 ps to spare. The failing paths run from the L1D response of S3 through the A2 filter into the flush request register, from store data through the reissue pick into the LQ state (-31 ps), and from the SQ head pointer through the completion pick into the completion registers (-16 ps). The SQ head pointer also drives the read of the four head entries for commit staging, which adds to its load. No layout has been run
