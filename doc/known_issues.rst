Known issues
============

Each line is a failing test, a weakness of the tests, a check that is not run yet, or a target that is missed or not measured, with its reason.

Failing tests
-------------

No test of ``dv/tests/tests.txt`` is marked ``known``. Failing tests are marked so there, run in ``make test`` without failing it, and are listed here with their reason.

Weaknesses of the tests
-----------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - State
   * - a predictor lookup that misses the training of the previous cycle
     - caught by the bound predictor checker (``a_lookup_sees_training``), not by a port-level test. ``mdp_redispatch`` also passes on a design with that fault, because the testbench's ROB rarely dispatches the flushed pair again in the cycle after the request
   * - coalescing rounds in which an older entry of the merge target drains in the commit cycle
     - reached only by the random coalescing tests, not by a directed round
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
   * - line and branch coverage, layout (``make pnr``) and equivalence of the routed netlist
     - not written yet. CI runs lint, the tests, the elaboration check and the mutants
   * - ``make formal``
     - not in CI yet, and it fails until ``sb_order_coal1`` and ``sb_order_cover`` have been decided. Both now run at ``SB_ENTRIES`` = 16, the smallest power of two at which a merge is possible, and have not been run at that size. On the shared machine the store buffer tasks take about as long as the per-task limit of 600 s or longer (``sb_order_coal0`` took 594 s, ``sb_order_coal1`` was still in its one-step induction after 15 minutes), most of it in the front end and the induction, so the target has not been timed as a whole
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
