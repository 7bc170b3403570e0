Design review
=============

The microarchitecture was reviewed twice before the RTL was written, by reviewers who had only the requirements and the plan, and its later changes (the predictor, the acquire check, atomics and fences, the register-only violation filter and the store buffer) once more. The reviewers worked concrete cases through the plan and reported the faults they could show. Each row below is one such case, with the change that was made and the test or run that covers it. A test that still fails is listed in :doc:`known_issues`.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 36 12 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A store commits in the cycle a load is allocated. The load keeps the store's bit in its snapshot mask, the SQ wraps, and a younger store to the same address is allocated into that entry. The load then forwards younger data or waits on it forever.
     - data corruption, hang
     - The column of an SQ op that commits is cleared in every mask row, including a row written in the same cycle, before any reader sees the row, and a checker holds that every set mask bit names a live older SQ op.
     - ``review_commit_snapshot``, and the mask checker in every test
   * - A load forwards from store X in SQ 5 and X commits. A store Y that is older than the load but younger than X then resolves to the same address. Compared by SQ index relative to the head, X now looks younger than Y, so the reverse search skips the load, which retires X's stale value.
     - data corruption
     - The LQ records the forward source as the store's ROB position, or as the store buffer, which is older than every SQ op. The reverse search compares ROB positions.
     - ``review_forward_source``
   * - A load links to SQ entry k in S1 while k's data is transferred in the same cycle, or a fill for its MSHR arrives between S1 and S3, or the last fills arrive while it waits for any MSHR. A one-cycle wake-up passes before the wait is recorded and the load never reissues.
     - hang
     - Every wait is a level on current state. Fills seen from S1 on are compared with the tag when the miss is recorded, and any fill in that window ends a wait for a free MSHR.
     - ``review_wake_data_s1``, ``review_wake_data_s2``, ``review_wake_data_s3``, ``review_wake_fill_s1``, ``review_wake_fill_s2``, ``review_wake_fill_s3``
   * - A younger load forwards from store X, X drains, a remote write invalidates the line, and the older load to the same address then misses and reads the new value. The younger load was not marked because it took forwarded data.
     - data corruption
     - An invalidation or eviction marks every LQ entry on the line that has passed S1, whatever its data source.
     - ``review_forward_marked``
   * - Store-buffering litmus with ``fence w,r`` on two harts. Each later load performs early and is marked by the other hart's store, but the check ran only for fences whose predecessor set contains R, so both loads return 0.
     - data corruption
     - The acquire check runs for every FENCE whose successor set contains R, for FENCE.TSO and for atomics with aq.
     - ``fence_litmus_sb``
   * - An 8-byte load at line offset 60. The first pass reads stale bytes of the first line, the second pass overwrites the LQ entry with the second line, and an older store to the first line then resolves without a flush.
     - data corruption
     - The LQ entry keeps a split flag and both halves. The reverse search, marking and the load-load check use both, and a replay of either half redoes both.
     - ``review_split_load``, ``line_crossing``
   * - Every output is registered, so dispatch ready cannot fall in the flush cycle. A group dispatched in that cycle meets the tail rollback and leaves entries past the new tail.
     - hang
     - Dispatch valid must be low in a flush cycle, a group offered then is not allocated, and the tails roll back at the end of the flush cycle.
     - the port checker in every test, ``flush_then_dispatch``
   * - S1 as first planned (address fan-out to the SQ, store buffer and LQ, 50-bit compare, circular youngest-older select, outcome, load-load pick, LQ write) takes about 3.0 ns against a 2.5 ns clock.
     - clock miss
     - S1 keeps only the search and the select. The outcome, the load-load check and the forward-source record move to S2, and the reverse search filters on the source in A2. The address register is duplicated, and the select is two leading-one detectors on a mask split at the load's own SQ position.
     - ``make synth`` at full size: the S1 search and select path has 621 ps of slack at 2.5 ns (static timing, before layout)
   * - Three loads linked to one store, or older loads woken by a fill in the same cycle. The third load reaches S1 three cycles after the data. The pick, the LQ read and the port mux in one cycle also take about 2.7 ns.
     - target miss
     - The pick runs in the cycle of the event, the picked entry is read in the next cycle (S0 of the reissue), and S1 follows. The two-cycle figure is stated for a load among the two oldest ready loads.
     - ``latency_data_wake``, ``latency_contended``
   * - A load allocated in cycle D with its address in D+1 reaches S1 in D+2 before the predictor answers, replays and misses the load-to-use target. If 12.5% of loads did so, throughput would stop at 87.5%.
     - target miss
     - The SSIT is addressed from the dispatch port in D, the answer is in the LQ entry by the end of D+2, and the check is in S2.
     - ``mdp_addr_next``
   * - Training needs the current store-set IDs of both PCs, which are two more reads of SSIT replicas already busy with four lookups, and a store dispatched again after the flush can read the old row and violate again.
     - cannot be built, extra violations
     - Each LQ and SQ entry keeps its store-set ID, so training only writes. A small write buffer in front of the SSIT replicas bypasses into the lookups.
     - ``mdp_loop`` (target 4) and ``mdp_redispatch``
   * - The store buffer drains one entry a cycle, which equals the store-address rate, so every burst of commits and every idle cycle is lost for good.
     - target miss
     - The buffer drains up to two entries a cycle through two store lanes, in order. The throughput stimulus is naturally aligned.
     - ``drain_two_lanes``, and the target-3 measurement in ``throughput``
   * - A line-crossing load makes two passes down its pipe and writes back in 5 cycles.
     - target scope
     - None in the microarchitecture, because the second half could only share the cycle on the other pipe through a combinational path from the address port to that pipe's ready. Target 1 applies to accesses inside one line, and the 5 cycles are stated.
     - ``latency_line_crossing``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 36 12 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An 8-byte load at page offset 0xFFC whose two pages are not contiguous in physical memory. With one physical address on the port the second half is taken as the next physical line, so it reads or writes an unrelated page, and a fault on the second page cannot be reported.
     - data corruption
     - The load and store address ports carry the physical page number of the second page (``ppn2``), and their fault flag covers both pages. The second half of a page-crossing access uses that page for its search, marking, L1D access and drain.
     - ``page_crossing``
   * - LR reads x and sets the reservation. SC finds it valid and raises its request, which the L1D holds off while another hart invalidates the line and writes x. The L1D then accepts the SC, which writes over the other hart's value and reports no failure.
     - data corruption
     - The L1D keeps the reservation, sets it at LR's array read and checks it in the same step as the SC write. The response carries the SC outcome.
     - ``model_sc_remote``
   * - The LFST names SQ 5 for a store that committed long ago. A load of that set and a younger store that reuses SQ 5 are dispatched together, the load waits for SQ 5's address, and that store needs the load's result. The same reuse can leave a load linked to store data that falls again.
     - hang
     - Every wait on an SQ index is qualified by the load's own mask bit for that entry. A clear bit means the store has committed, which ends the wait.
     - ``review_link_reuse`` for the data link and ``mdp_stale_index`` for the predicted wait
   * - An AMO at the ROB head has been accepted by the L1D when the ROB flushes from that position for an interrupt. The L1D performs the AMO, and it is performed again after it is fetched again.
     - data corruption
     - Once an SC or AMO is at the ROB head, the ROB must not flush its position until it commits unless it completed with an exception. A checker flags such a flush.
     - ``model_amo_head_flush`` and the port checker in every test
   * - A plain LR of x waits for the ROB head while a younger load of x completes with 0. Another hart writes x=1 and the younger load is marked, and the LR then returns 1. The LR does not pass through S2, so no load-load check is made, and without aq no acquire check either.
     - data corruption (RVWMO)
     - Every LR runs the acquire check, with or without aq, and any flush request it raises is output no later than its completion.
     - ``model_lr_load``
   * - The SQ tail is 10 and SQ 9 holds an older store of x=1. One group holds a store of x=2, allocated SQ 10, followed by a load of x. With the mask split at the allocation cycle's tail, bit 9 is in the lower part and bit 10 in the upper part, and the select prefers the lower part, so the load returns 1.
     - data corruption
     - Each load's mask is split at its own SQ position, which is the tail plus the number of older SQ ops in its group.
     - ``review_group_split``

Review of the later changes
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 12 32 20

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - The replay unit picks a store-load candidate in cycle P and outputs the request and the training in P+1. The ROB flushes in that same cycle, and the store and the load are dispatched again in P+2. Their lookups read the table before the training is written, so the store gets no set, the load is not predicted, and the pair violates again.
     - extra violation
     - A lookup compares its registered index with the whole training write buffer again in the cycle after its table read, so it sees every training whose request was output in the cycle before the lookup. The clear rule is stated through the same buffer.
     - the bound predictor checker (``a_lookup_sees_training``) in every test, ``mdp_redispatch``, ``mdp_loop``
   * - Trainings output in T, T+1, T+2, T+4 and T+5. The specification kept the last one because it follows only one training in consecutive cycles, while the four-entry write buffer has three writes left after its drain and drops it.
     - specification gap
     - The specification states the occupancy rule of the buffer (two writes for each training, one drained a cycle, a training kept when at most two writes remain after the drain of the next cycle), because no buffer depth makes a rule on consecutive cycles exact.
     - the bound predictor checker (``a_wbuf_rule``) in every test, ``mdp_write_buffer``
   * - A load is allocated while CTRL.MDP_DISABLE is 1 and its PC has a set. A store then resolves past it and the request trains. The specification gave the load no set for training, while the predictor used the set and so merged three PCs into one set.
     - specification gap
     - MDP_DISABLE clears only the predicted bit of a load. The load keeps its set, and training uses it.
     - ``mdp_disable``
   * - Two harts run ``sw x; fence w,r; lw y`` and ``sw y; fence w,r; lw x``. Both loads read 0 early, both stores drain, and both fences run their acquire checks before either hart's invalidation arrives, so both loads retire with 0, which RVWMO forbids.
     - data corruption (RVWMO)
     - None in the unit. The L1D contract now requires exclusive ownership for a store-lane or atomic write and delivers the invalidation of every other copy no later than the write's transfer cycle, so the other hart's acquire check sees it.
     - ``fence_litmus_sb`` with the coherence model of the testbench
   * - A line-crossing load has its first pass in S1 in the cycle of an older overlapping store's address, and the store's data is there. The store completes in N+3 and the flush request, held to A3, goes out in N+4, while the specification said that a store never completes before the request its address causes.
     - specification gap
     - The specification states the one-cycle exception. The request is never later than the load's own writeback, so the ROB still sees it before the load can retire.
     - ``flush_crossing_source``, ``meet_store_addr``

Review of the L1 data cache
---------------------------

The plan of the L1 data cache was reviewed before its RTL was written by a reviewer who had the requirements, the plan and the LSQ's L1D contract of :doc:`interface`. The rows name the cache testbench test that covers each case.

.. list-table::
   :header-rows: 1
   :widths: 36 12 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A grant of line X fills in M2 and its MSHR is freed at the end of M2. A load of X that looked up the old tags in that cycle misses, finds no MSHR in its C2 and acquires X again while the cache holds it, and for a line granted E the directory then sees a request from the owner. A load accepted in M1 that merges in the fill cycle is no fault, because the LSQ counts a fill from the load's request cycle on.
     - protocol violation
     - The MSHR stays matchable in the cycle after its fill, so such a load merges and gets the tag, which the LSQ counts. Every load is also refused in M2, because the fill writes every bank of its set.
     - ``review_l1_fill_window`` and the pipeline model
   * - A grant chooses victim V in E in M0 while a store lane to V transfers in the same cycle on a lookup result that says E, and V becomes M. M1 acts on its lookup of M0, evicts a clean line with no readout and sends PutE, and the store is lost. With the store in M1 instead, the readout and the write meet on one word.
     - data corruption
     - Store lanes are not ready for a set from M0 to the end of M1 of a maintenance operation on it. The operation's set is known in its MA cycle, so the registered readies drop in time.
     - ``review_l2_victim_store`` and the pipeline model
   * - Line X is in S and a GetM of X is outstanding for a store. A grant of another line of the set evicts X with a PutS. The L2 serves the GetM first and records the cache as the owner, then receives a PutS from its owner and may drop the ownership.
     - coherence violation
     - Lines in S are evicted silently, with no message and no writeback entry, and the L2 serves a request from a cache that it still lists as a sharer like any other.
     - ``review_l3_silent_evict`` and the message model
   * - A reviewer read the platform's single-port ``fakeram7_128x64`` and concluded that ASAP7 offers no macro with a read and a write in one cycle or with byte enables.
     - none
     - No change. The banks use ``fakeregfile_128x64``, which has a read port, a write port and a bit write mask, as the LSQ's predictor table does, and a bank is never read and written at one word in one cycle.
     - the bound data checker in every cache test, ``make synth`` of the cache (not run yet)
   * - A store-lane ready formed in the transfer cycle from a 50-bit compare of the lane address with a lookup register, and the load-port readies that depend on the lane writes, arrive later than the 600 ps after the clock edge that the LSQ's constraints give its inputs.
     - clock miss, contract violation
     - Lane readiness is decided a cycle ahead from one lookup result per lane position, and the readies are registers. Loads are refused on the registered set and bank of a lane write. After a two-lane transfer the lanes wait a cycle, which keeps one doubleword a cycle.
     - ``lane_bandwidth``, ``make synth`` of the cache (not run yet)

Review of the cache repairs
---------------------------

Two faults were found in the cache after its first landing, one by a reviewer's case and one by the pipeline model, and their mends were reviewed in turn by a reviewer who had the specification and the RTL. Each row names the cache test that covers it, which fails on the RTL before the mend.

.. list-table::
   :header-rows: 1
   :widths: 36 12 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Line X has an error record. A store of line Y (absent) is on lane 0 and a doubleword of X on lane 1, looked up while the record stands. Loads of other lines take every free MSHR and then X's record. Y's grant arrives, X's payload moves to lane 0, is accepted and dropped, and no GetM of X is sent.
     - data corruption
     - A lane result keeps the MSHR number of its error record and ends when that MSHR stops being an error record, since the take writes no tag. The ready of the cycle after the take is withdrawn.
     - ``repair_err_record_taken``, ``repair_err_record_boundary``
   * - The first form of that fix ended the verdict in the cycle of the take, from the MSHR allocation of that cycle, which made the lane 1 ready the worst path of the cache (-127 ps).
     - clock miss
     - The verdict reads the registered record flags, and the ready that was registered on the old verdict is withdrawn in the cycle after the take. Lane 1 is never ready beside a verdict of lane 0, so the write strobes and the busy banks need no withdrawal.
     - ``repair_err_record_boundary``, ``make synth-l1d``
   * - A store waits on its GetM. Operations of the line's set use the four cycles of the snoop hold after the grant, so the lane's lookup is dropped or not made, and a snoop then takes the line before the store had a ready cycle, over and over.
     - hang
     - No operation enters MA in the M2 of a GetM grant, and none of its set in the cycle after, so the lane is looked up in N+4 and ready in N+5 for a grant in N.
     - ``repair_getm_grant_hold``, ``repair_getm_snoop_hold`` and the pipeline model
   * - With that fix, an AMO to a line in the store's bank enters MA in the cycle after the GetM grant's MA and writes the bank in N+5, a grant of the set follows, and the store again has no ready cycle before the snoop hold ends.
     - hang
     - No atomic step is accepted while M0 holds a GetM grant.
     - ``repair_getm_atomic_bank``
   * - With the same fix, an AMO waits on its GetM. A snoop of another line of the set wins the first cycle that the set is open again, a grant of another set the next, and the snoop of the AMO's line wins when the hold ends, over and over.
     - hang
     - The atomic step that waited on the grant is exempt from the set rule in the cycle after M2, from a registered flag of the atomic unit's own fill, so it is accepted in the first or second cycle after M2.
     - ``repair_getm_atomic_starve``
