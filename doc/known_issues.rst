Known issues
============

Each line is a failing test, a weakness of the tests, a check that is not run yet, or a target that is missed or not measured, with its reason.

Failing tests
-------------

Failing tests are marked ``known`` in their test list, run in ``make test`` without failing it, and are listed here with their reason.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``throughput`` (``dv/tests/tests.txt``)
     - target 3 is missed. The test uses 93.89% of the two-load, one-store slots on seed 1 in ``make test`` (35,504 cycles, 4,339 bank refusals), against 95%, and 93.60% to 93.89% (mean 93.73%) over seeds 1 to 8 in runs of the same test outside the list. When the two loads of a cycle need one L1D bank, pipe 1 is refused and the load is reissued in a later pipe slot. The test keeps both pipes busy, so every refusal costs one load slot and the share is loads / (loads + refusals). The test's loads, new or reissued, fall in the eight banks at random, so two of them meet one time in eight and the expected share is 15/16 (93.75%). This is a mean and not a bound. A run of this length is expected to scatter around it by about 0.09 percentage points (one standard deviation), and seeds 1 to 8 scatter by 0.10. If a reissued load never met a bank again, the mean would rise only to 17/18 (94.4%). The load timing of the interface sends the address of ``la0`` to pipe 0 and of ``la1`` to pipe 1 in the next cycle, so the unit has no choice of pairs. Reaching 95% needs more L1D banks (16 banks give an expected share of 31/32, or 96.9%) or loads paired by bank from three or more candidates, which gives up the four-cycle load-to-use of a held load

Weaknesses of the tests
-----------------------

.. list-table::
   :header-rows: 1

   * - Weakness
     - State
   * - the drop rule of the predictor's write buffer
     - ``mdp_write_buffer`` makes store-load requests in planned cycles, each replacing the one before, and checks at the ports which trainings are kept. No directed test makes trainings in consecutive cycles whose load or store already had a set, or a request that follows a flush which cancelled the one before, so those reach the buffer only in the random predictor tests
   * - the coalescing barrier of an LR, SC or AMO
     - not visible at the ports, because these ops execute only with the store buffer empty, so no older entry is left for them to close. Only fences are tested as barriers in simulation. The proof ``sb_order_coal1`` lets every kind of SQ op commit with entries in the buffer, which is more than the port rules allow, and proves at 9 entries that each op that is not a store closes every entry to merges
   * - the reissue progress bound at the shipped sizes
     - the formal bound of four cycles holds only while ``LQ_ENTRIES`` / 2 is at most five cycles, the earliest return of a picked load. At the reduced and full sizes the port rules allow ten older loads that keep replaying to take every pick, so no fixed bound is proved there, and bounces and flushes are not bounded by the harness. The simulation checker asserts that the oldest ready load is always picked
   * - the joins of the flush request chain
     - ``sq_a1``, ``lq_search`` and ``replay_flush`` prove the steps from A0 to A3 one unit at a time, and ``lq_candidates`` proves of ``chl_lq`` the rules that ``replay_flush`` takes for its candidates. The chain is still not one proof. The LQ head of the candidate harness is its own record, which follows the rules under which ``alloc_queues`` proves the head of ``chl_alloc``, and the two are joined by that argument only. The rule that a held ``fr_rob`` stays within 256 positions of ``rob_head`` is a rule of the ROB and is assumed. The proofs of the chain run at ``LQ_ENTRIES`` = 8 and ``SQ_ENTRIES`` = 4, so the full size, whose LQ of 96 entries wraps at a size that is not a power of two, is covered by the checkers in simulation only (``a_flush_a3`` and the ``a_cand_`` assertions of the LQ checker)
   * - the choice of the youngest of two store buffer entries that could take a merge
     - not reached by ``sb_order_coal1``. At its 9 entries a commit is taken with at most five entries in the buffer, so only the fifth can take a merge. The proof rests the choice on the open bits, which it asserts for every entry, and the scoreboard models the choice in simulation at 16 entries. At 16 entries an earlier form of the harness was not decided within 10 minutes in a run by hand, and the present form has not been run at that size
   * - generate branches that no shipped build takes
     - have no coverage points, so line and branch coverage does not count them. The unsupported-shape stop of the RAM wrapper is the only such branch
   * - an atomic result beside due store completions
     - ``timing_completion_lanes`` runs stores only. An LR, SC, AMO or fence result takes ``cpl0`` and can hold a due store back a cycle, and that case is checked only by the port checker, which asserts the lower bounds and the order of the two ports but not the cycle of each completion
   * - flushes between two ops at the queue tails
     - ``timing_rollback`` flushes at the ROB position of an op, because the testbench takes a directed flush position from its program. A flush position in a gap between two ops kills the same entries as a flush at the younger op, and only the random flushes of other tests place one there

Checks not run yet
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - layout, equivalence of the routed netlist and the gate-level run (``make pnr``)
     - run outside CI, on the layout build only (reduced queues, full predictor table in four register-file macros). The full design, about 376,000 cells, is not laid out. The gate-level run leaves out the bound checkers, because they name internal signals that the netlist lacks
   * - the protocol models (``make model``)
     - run outside CI, as the models' own target

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - 400 MHz at the ASAP7 slow corner, full size, with room for the layout
     - missed in static timing before repair, not measured after layout. ``make synth`` gives a worst slack of -21 ps after the 50 ps setup margin, with 191 failing endpoints, every one a ``mask_stored`` register of the LQ entries reached from ``dp_sq1_rob``. That input has a BUFx2 driver and a fan-out that synthesis does not buffer before repair. The latest path between registers is the store buffer commit, from a head image register through the merge compares into a mask register, with +30 ps, and the L1D-facing outputs meet their 150 ps launch budget with +23 ps. The synthesis estimate of the layout misses the clock by 36 ps, on ``l1at_req_size[1]`` against the launch budget. The aim of about 150 ps on every path is missed on the store buffer commit after two restructurings, and an edit of one unit has been seen to move that path by 334 ps, so it stays at risk until the merge compares are made a cycle earlier. Per-group copies of the head images were tried and made the path worse
   * - 150 ps launch budget of the L1D-facing outputs
     - met by the layout build with +21 ps at WC, and by the full size in ``make synth`` with +23 ps but not in its estimate of the layout (above). The budget is set by the platform's flip-flop with asynchronous reset, which takes about 100 ps from clock to output at WC, and its output inverter. The 30 ps wire allowance to the cache is assumed, because no floorplan places the two blocks, and the 65 ps transition that the cache's constraints give these inputs was taken from the layout build, while the LSQ's constraints do not bound it

L1 data cache
-------------

.. list-table::
   :header-rows: 1

   * - Issue
     - State
   * - the LSQ on the cache
     - not built yet. No testbench wires ``chl_lsq`` to ``chl_l1d``, so the LSQ's tests, the Spike traces, the litmus tests of two harts and the LSQ's targets on a warm cache have not run through the cache. The LSQ's tests use the testbench's L1D model
   * - 400 MHz at the ASAP7 slow corner, cache at full size
     - missed in static timing before repair. ``make synth-l1d`` gives a worst slack of -46 ps after the 50 ps setup margin, with 12 failing endpoints: ten age bits of the MSHRs (``ms_older``) through the allocation of a new miss, and ``l1ld{0,1}_req_ready`` (-37 ps) through the bank decode and the set compares with the registered write sets, now timed from the LSQ's arrival at 180 ps. The synthesis estimate of the layout misses the clock by 146 ps, from the address register of the atomic unit through the set compare of its write into ``l1ld1_req_ready``. Synthesis moves these paths by up to about 130 ps between runs of RTL that differ in a few gates, so a figure of one run says little about a small change. The cure for the ready is a grant that compares the request's set with write sets decoded a cycle ahead, and for the AMO a write one cycle later, which moves the atomic write and the rule that no grant enters in the cycle after an atomic step
   * - layout of the cache
     - not made
   * - grant rate
     - one grant is accepted in four cycles at most, because the GrantAck of a grant is output in its M2 from a single register. A burst of misses therefore fills at one line in four cycles
   * - refusals of the load ports
     - the testbench checks that a load is refused in every case that the specification requires, but that a refusal has one of the listed causes only in the quiet system of ``bw_load_hits``
   * - victim choice, turn order of the maintenance pipeline and depth of the snoop response queue
     - not checked at the ports. The tags checker compares the victim with a reference of the pseudo-LRU, and the maintenance checker holds the credits of the queues
   * - length of the LR hold
     - ``atomic_lr_hold`` checks that the hold exists and ends within 16 cycles of an LR with LR_HOLD at 8, not its exact length
   * - counters of the cache
     - checked by their totals once the system is idle, not cycle by cycle
   * - cover properties of the store-lane checker
     - not in the cache's list of cover points, so ``make coverage`` does not require them
   * - the cache's pipeline model
     - ``dv/model/chl_l1d_pipe.m`` passes when the model checker is run on it by hand (600,774 states) but is not yet in ``make model`` or :doc:`protocol_model`, because it differs from the specification in one rule: it answers only the first snoop of a writeback entry from the entry and later ones "not held", which its L2 without a directory needs, while the specification, the message model and the RTL answer every snoop from the entry. Its L2 is to be given a directory before it joins. It has one set and no atomic unit, so it cannot show faults that need operations of other sets or atomic steps, such as the two that the cache's repair tests ``repair_getm_atomic_bank`` and ``repair_getm_atomic_starve`` cover
   * - line coverage of the atomic unit
     - four line points of ``chl_l1d_atomic.v`` are not reached in ``make coverage``: the half-word arm of ``sign_extend``, the byte and half-word arms of ``size_mask`` and the default arm of the AMO function. The atomic port carries only word and doubleword requests and the nine defined AMO functions, which ``a_request_legal`` of the atomic checker asserts, so no legal request reaches them. They are neither excluded nor removed from the RTL. The byte arm of ``sign_extend`` counts as covered only because the size register resets to a byte and the function is evaluated before any request
   * - an atomic step and a store lane that wait on one GetM grant
     - the atomic step that waited on a GetM grant may enter MA in the cycle after the grant's M2, and a store lane that waited on the same grant then loses its ready cycle of N+5 and is protected by the four-cycle snoop hold alone. The LSQ never offers an LR, SC or AMO while a store buffer entry is undrained, so only another client of the cache can make the case, and no test makes it
   * - the store-lane guarantees against other clients
     - ``repair_getm_atomic_bank`` offers an AMO beside a waiting store-lane payload, which the LSQ never does, and the cache is mended for it. No other such combination of the atomic port and the store lanes has been searched for
   * - the error drops in the random cache tests
     - the testbench's store model counts every transfer on a line that once had an error grant as a drop, so the random tests cannot see a late drop. ``repair_err_record_taken`` and ``repair_err_record_boundary`` check it on lane 0 only
