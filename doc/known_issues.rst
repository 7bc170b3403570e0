Known issues
============

Each line is a feature of the specification that is not built yet, a test that fails, or a target that is missed, with its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - speculative execution of loads past older unknown store addresses (CTRL.CONSERVATIVE = 0)
     - not built. Every load waits until all older store addresses are known, whatever the bit says, so no store-load violation can occur
   * - store address pipe A1 to A3 with the reverse search of the LQ and the store-load flush request
     - not built. ``fr_valid`` stays low
   * - invalidation and eviction marking, the load-load check and the acquire check
     - not built. Coherence requests are accepted and have no effect, so same-address load-load order under a remote write is not kept
   * - line-crossing accesses (two halves, ``ppn2``)
     - not built. A line-crossing load or store completes with an address-misaligned exception and makes no memory access
   * - memory dependence predictor (``MDP_EN``, CTRL.MDP_DISABLE, MDP_CLEAR, PRED_WAIT)
     - not built. The parameter, the register fields and the counter exist, and the counter stays 0
   * - LR, SC, AMOs, FENCE and FENCE.TSO
     - not built. They must not be dispatched, and the atomic port stays idle
   * - store buffer coalescing (``SB_COALESCE``, CTRL.COALESCE_DISABLE)
     - not built. Every retired doubleword takes its own entry
   * - FLUSH_STORE_LOAD and FLUSH_ORDER counters
     - stay 0, since no flush request is raised

Targets not yet measured
------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - flush request within 3 cycles of a store address resolving against a performed younger load
     - not measured, because the reverse search is not built
   * - 95% of two-load, one-store issue slots over 100,000 non-aliasing operations
     - not measured
   * - below one violation per 1,000 iterations of an aliasing loop with the predictor
     - not measured, because the predictor is not built
   * - 400 MHz at the ASAP7 slow corner
     - the full design has not been synthesized (``make synth``)
