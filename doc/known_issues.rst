Known issues
============

Each line is a failing test, a weakness of the tests, a check that is not run yet, or a target that is missed or not measured, with its reason.

Failing tests
-------------

Failing tests are marked ``known`` in ``dv/tests/tests.txt``, run in ``make test`` without failing it, and are listed here with their reason.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``ctrl_conservative_edge`` (seed 1)
     - CONSERVATIVE written as 1 in the cycle of a load's address transfer (S0) must apply to that load, which enters S1 in the next cycle, after the write has taken effect. The load instead runs in speculative mode and writes back 4 cycles after its address while an older store has no address. The rounds with the write in S0-1 and S1 pass
   * - ``ctrl_traffic`` (seed 3 reduced, seed 5 ``coal0``)
     - the same case under traffic. In seed 3 the write comes in cycle 111, the load's address in 111, and the load (op 46) writes back in 115 although an older store address comes in 126. In seed 5 the load (op 787) enters S1 in 818, writes back in 821, and an older store address comes in 837

Weaknesses of the tests
-----------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - State
   * - the drop rule of the predictor's write buffer
     - no port-level test makes trainings in consecutive cycles on purpose. ``mdp_redispatch`` tests the lookup 1 to 4 cycles after a single training, and the random predictor tests reach the rest at random
   * - the coalescing barrier of an LR, SC or AMO
     - not visible at the ports, because these ops execute only with the store buffer empty, so no older entry is left for them to close. Only fences are tested as barriers
   * - store data taken from the data port into the SQ head window
     - not reached by any test. It serves a store that commits two cycles after its data transfer, and the testbench's ROB commits no earlier than the cycle after a completion, so no earlier than three cycles after the data. With the port path removed from a copy of the RTL, ``rand_mixed_spec`` (seed 1), ``throughput``, ``fwd_store_buffer`` and ``rand_atomic_spec`` (seed 1) still pass in the team simulator
   * - ``reset_traffic`` on other seeds
     - on some seeds the load pipe checker compares a response with a request accepted before a reset in mid-traffic, whose response the reset L1D model never sends, so the run ends with an error. The listed seed passes

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - line and branch coverage, formal proofs, layout (``make pnr``) and equivalence of the routed netlist
     - not written yet. CI runs lint, the tests, the elaboration check and the mutants
   * - the protocol models (``make model``)
     - run outside CI, as the models' own target

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - 400 MHz at the ASAP7 slow corner
     - not measured after layout. ``make synth`` at full size meets the clock in static timing with 43 ps to spare after a 50 ps setup margin, and its estimate of the layout with 1 ps. Results move by up to about 190 ps between runs on paths that a change does not touch, and the worst path (``dp_ld0_rob`` into the link bits of the LQ entries) was at -42 ps in one earlier run of the same logic, so the margin is not settled until layout. No layout has been run
