Verification
============

The top-level testbench (module ``tb``) runs ``chl_lsq`` between bus-functional models of the core and of the L1D, and checks every result against a program-order reference model. The testbench and the reference model are written from :doc:`interface` alone. The same sources run in the simulator and in Verilator 5.052 with ``--timing --assert``.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Model
     - Module
     - Ports driven
     - Behaviour
   * - ROB, dispatch and scoreboard
     - ``tb_rob``
     - dispatch, commit, flush, ``rob_head``
     - builds the program, dispatches groups of up to two loads and two SQ ops in program order, commits up to two loads and two SQ ops a cycle after their results, flushes for its own reasons and on request, and checks every transfer it sees
   * - Address generation
     - ``tb_agu``
     - ``la0``, ``la1``, ``sa``, ``sd``
     - sends each load address on either port and each store address and data independently, each a chosen number of cycles after dispatch, holding valid until the transfer. ``ppn2`` is the page of the last byte, or the page that the program maps there
   * - L1D
     - ``tb_l1d``
     - L1D load ports, fill, store lanes, atomic port
     - answers load requests exactly two cycles after acceptance, keeps the memory image and the presence of each line, applies drained stores, performs LR, SC and AMOs with a reservation, and makes the remote writes of other harts
   * - Coherence source
     - ``tb_coh``
     - ``coh``
     - invalidates or evicts random lines of the program, never a line with a miss outstanding, or a line that a test names
   * - Register port
     - ``tb`` (tasks)
     - ``reg``
     - reads and writes registers between clock edges
   * - Port checker
     - ``chl_lsq_port_chk``
     - none
     - bound into ``chl_lsq``, holds a shadow of both queues built from the port transfers and asserts the port rules

The models share their state through the package ``tb_pkg``. Monitors sample at the rising edge of ``clk`` and drivers change their inputs at the falling edge, so a value sampled at an edge is the value of the cycle that edge ends. ``tb_pkg::cyc`` numbers the cycles. Reset is asserted between edges and released one time unit after a rising edge, as the output of a reset synchronizer would be. At reset every model and bound checker drops the requests it holds outstanding, as the unit does, and the L1D model sends no response, fill or atomic answer for requests taken before it.

The models change the shared state with blocking assignments, so they do not run as processes of their own. ``tb`` has one process for each edge, which calls the models' tasks for that edge in the order ROB, address generation, L1D, coherence. A model therefore sees the updates that the models before it made at the same edge, whatever order the simulator gives the processes of a time step. Until a rising edge has found ``rst_n`` low the models drive every valid low, take no sample and run no check, because the outputs of the unit and the state of the models are not defined before reset. This matters in the runs from random initial state, in which the first falling edge can come at time 0.

Random numbers come from the testbench's own generator rather than from ``$urandom``. It keeps one stream for the test's code and one for each model, all seeded from ``+SEED``, and the edge tasks select their model's stream. Verilator shares one generator among all processes, so the draws of each model would otherwise depend on the order in which the processes of a time step run, which changes with the build options (coverage, for example). With its own streams the testbench makes the same draws for a seed in both simulators.

Programs
~~~~~~~~

A program is a list of loads and stores in program order. Random programs draw the kind, the size (byte to doubleword), the sign and a line from a pool of 3 to 16 lines. Pool lines come in groups that differ only in bit 49, or in one random bit between 10 and 48, of the line address, so a compare of part of the address would forward wrongly. Accesses are naturally aligned unless a test asks for accesses misaligned inside a line or crossing a line. Store data is a full 64-bit register value, and only its low bytes are stored. The fields of the op word that a load or store does not use (aq, rl, fence sets, AMO function, and the sign bit of a store) are random. ROB positions advance by one or, in 30% of ops, by one to three more, which stands for other instructions between memory ops. At most 256 positions are in flight. Random ops take their PCs from a pool of 64.

Ops that a directed test pushes itself take the predictor table indices in turn and get a 4-byte aligned PC of that index (``pc[k:1] ^ pc[2k:k+1]`` with k the index width), so no op shares an index with an op pushed before it until the table has been gone through. Every store-load request marks as possibly trained the index of its load and of every older SQ op that had not committed four cycles before it, and the turn passes over marked indices. A load of a later round is therefore never predicted from a training of an earlier round, whatever the random stream. The exceptions are an op pushed before the request that trains its index, which needs more ops pushed at once than the table has entries, and an op pushed when every index is marked. The stats line of each run gives the number of such ops and of those that had to take a marked index. The predictor tests keep the pool and their fixed PCs, since they rely on PCs that repeat.

Three small pools of lines are kept apart. Error lines, on which every L1D access reports an error, are only read. A forward from a store would hide the error, so the expected outcome of a load touching an error line is always cause 5. Remote lines are only read by the program and written by other harts (below). A non-aliasing program takes a new line for every op.

Programs can also hold LR, SC and AMOs (word or doubleword, every AMO function, random aq and rl), FENCE with random predecessor and successor sets, and FENCE.TSO. Random atomics use the plain lines of the pool and, at the error-load rate, the error lines. An SC takes the address of the last LR in 70% of cases. Atomics are misaligned at a quarter of the rate of other accesses and take address faults at the same rate.

The speculative random tests other than ``rand_nonalias_spec`` and ``rand_remote_spec`` add three lines around a page boundary: the last line of a page, the first line of the next page, and the first line of a third page. A line-crossing access that starts in the last line maps its second half to the third page (through ``ppn2``) in 60% of cases and to the next page otherwise, so second halves alias with plain accesses of both pages. A quarter of their stores get their address 4 to 24 cycles later than drawn, so that younger loads run ahead of them.

Reference model
~~~~~~~~~~~~~~~

The reference model is a memory image written in program order at commit. Every byte of an access has its own physical address: the bytes in the first page follow ``addr``, and the bytes past the page boundary lie in page ``ppn2`` at the same page offset. When a store commits its bytes enter the image, and the doublewords it touches (one or two, in byte order) join the list of expected drains. When a load commits, its written-back value must equal the bytes of the image at its addresses, sign- or zero-extended as its op says. After a reset the image is copied from the L1D model, because stores still in the store buffer are lost.

An op that completes with an exception is not committed. When it reaches the ROB head its cause is checked and the ROB flushes from its position. The expected cause is the injected one for an address generation fault and 5 for a load that touches an error line, in that order of priority. Line-crossing accesses execute and take no exception. The op then leaves the program and the younger ops are dispatched again.

The ROB never flushes at an SC or AMO that is at its head unless that op completed with an exception. A random or directed flush that would do so is held back and counted, and a directed one is made once the op has committed. An LR at the head may be flushed. Random flushes pick any dispatched op younger than the ops committing in that cycle, the oldest unretired op in a quarter of them, and sometimes a position between two memory ops. After the flush the younger ops are either dispatched again or replaced by new random ops. A flush request is answered by a flush at ``fr_rob`` 0 to 4 cycles after the ROB first sees it (0 is the cycle in which ``fr_valid`` rises), and the ops from ``fr_rob`` on are dispatched again. No op at or younger than a request is committed meanwhile. A request replaced by an older one restarts the delay.

Remote writes
~~~~~~~~~~~~~

Each byte of a remote line holds its initial image value XOR the version number of the line, which starts at 0. An invalidation of a remote line raises the version by one, up to 255, and rewrites the whole line in the L1D model at the end of the transfer cycle, so requests accepted in that cycle read the old version and later ones miss. An eviction leaves the value. A load of a remote line is not compared with the image, since its value depends on when it performed. Its bytes must decode to one version, no newer than the line's current version and no older than the version at its dispatch, and for each byte address the versions that committed loads return must never decrease in program order. Directed tests can also name one doubleword of any line and a new value for it, written with the next invalidation of that line.

Store lanes and coalescing
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each store lane of the L1D model stalls on its own random draw, and ``l1st1_ready`` is raised only in a cycle in which ``l1st0_ready`` is raised. The scoreboard and the port checker count a transfer on either lane from that lane's own valid and ready. The port checker also covers both lanes valid while lane 0 is held.

The list of expected drains holds one element for each store buffer entry, in the order in which the entries were written, and applies the merge rules of the specification at each commit. Each element records its commit cycle and whether an LR, SC, AMO or fence has committed after it. While ``SB_COALESCE`` is 1 and COALESCE_DISABLE, as last written, is 0, a committed doubleword looks for the youngest element of the same doubleword that was written in an earlier cycle. It is merged into that element when at least four elements are older, counting those transferred in the commit cycle itself, and when no LR, SC, AMO or fence has closed the element. Otherwise it takes a new element at the tail. Elements written in the commit cycle are never targets, so two stores committed in one cycle either both merge into one older element, the younger last, or both take new elements. A fence in slot 0 closes every element before the store in slot 1 looks for its target. A write of CTRL applies to commits from the cycle after its transfer.

The merged bytes replace the element's bytes, the element drains once with the union of both masks, and every store in it must drain no earlier than the second cycle after its own commit. The scoreboard counts merges and refused merges (the youngest element of the doubleword was near the head or closed). It also checks the room of the buffer from the list: never more than ``SB_ENTRIES`` elements, and ``cm_ready`` low when fewer than four are free. The port checker keeps its own count while coalescing is off. A store committed with coalescing on stops that count until the count drains to zero, because a merge leaves it above the entries in use.

Atomics
~~~~~~~

The L1D model takes atomic requests with ready low in 30% of cycles, performs each 0 to 2 cycles after taking it, and answers 1 to 6 cycles after performing it, in request order. LR sets the reservation on its line. SC writes only when the reservation names its line, and every SC clears it, as does an invalidation or eviction of the line. The stores of this hart leave it. Each step is applied to the L1D image and to the reference image together, after a check that both images agree on the bytes it touches. Since every older store has committed by then, a disagreement means the request went out before the store buffer drained. A word answer carries random upper bytes, so the unit itself must sign-extend.

The completion of an LR, SC or AMO must carry the answer of the op's own request, which is the last request the L1D took: the old value sign-extended from the access size for LR and AMOs, and 0 or 1 for SC. A fence completes with 0. A misaligned LR takes cause 4 and a misaligned SC or AMO cause 6, with no request. On an error line the L1D model answers with ``l1at_rsp_err``, and the op takes cause 5 (LR) or 7 (SC, AMO).

An op that runs the acquire check (a FENCE whose successor set contains R, FENCE.TSO, any LR, an SC or AMO with aq) runs it two cycles before its completion C, and the check counts the marks of invalidations transferred up to C-3. Once the op has committed, every later load of a remote line must return a version no older than the one current at the end of C-3.

Checks
------

.. list-table:: Scoreboard checks
   :header-rows: 1

   * - Check
     - Rule
   * - load value
     - equal to the reference image at commit, or for a remote line a version as described above, and for a trace equal to the value of the reference simulator as well
   * - exception
     - present exactly when expected, with the expected cause
   * - writeback
     - names a live load by LQ index and ROB position, once per dispatch, no earlier than 4 cycles after its address (5 for a line-crossing load without a fault), never before the address
   * - completion
     - names a live SQ op, once per dispatch, after its address (none for a fence), after its data (store, SC, AMO) unless it takes an exception at its address, with data 0 for a store or fence and, for LR, SC and AMOs, the answer of the op's own L1D request
   * - atomic request
     - each request names the op at the ROB head, with its kind, address, size, AMO function and, for SC and AMOs, its data, and is aligned. No SC or AMO is sent twice. A request that matches no op is taken only from an LR that was flushed at the head
   * - atomic image
     - the L1D image and the reference image agree on the bytes of each atomic when the L1D model performs it
   * - acquire
     - loads of remote lines after an acquire op return versions no older than the one current at the end of the cycle before its check
   * - drain stream
     - each lane transfer, counted from that lane's own valid and ready, equals the next expected doubleword (address, mask and masked data), lane 1 only with lane 0, no doubleword earlier than the second cycle after its commit, and none left over
   * - memory
     - at the end of a program the L1D image equals the reference image
   * - fixed latency
     - a load inside one line, with no address fault, whose older stores all had their addresses by its address cycle N, is written back on its own pipe in N+4 when either no older store or store buffer entry overlaps it and its L1D request in N+1 was accepted and hit, or the youngest overlapping older store covers it and had its data by N+1 (in the SQ), or the youngest overlapping store buffer entry covers it
   * - S1 request
     - such a load without an overlapping store makes an L1D request of its own address and size in N+1
   * - store resolved past a load
     - a store address transferred in cycle N passes a younger load when they share a byte that the load read in a pass whose S1 was in cycle N or earlier, and no store between them in program order that also shares a byte with the load had its address before that S1. For a line-crossing load each half needs such a store of its own, known at that half's S1, because the load records the older of its two forward sources. The final S1 of a load written back in cycle W is W-3, and W-4 for the first half of a line-crossing load
   * - flush request deadline
     - when a store address of cycle N passes a load that is live and written back by N+3, ``fr_valid`` is high in N+3 with ``fr_rob`` at or older than the oldest such load, also when a flush between N and N+3 cancelled an earlier request. A line-crossing load whose first pass was in S1 in cycle N is written back in N+4, and the request must then name it or an older load in N+4
   * - committed loads
     - no load commits that the address of a store, SC or AMO passed, whatever its value
   * - flush request
     - cause 0 or 1, and cause 2 only once an op that runs the acquire check has been dispatched since reset
   * - conservative mode
     - no store-load flush request for a load whose first S1, the cycle after its address, was in a cycle in which CONSERVATIVE was 1. A write in cycle W applies from W+1, and a load that waits keeps its wait when the bit is cleared
   * - counters
     - LOADS and STORES equal the loads and stores committed since reset. LR, SC, AMOs and fences count in neither
   * - empty queues
     - after the program, held loads and stores are dispatched until ``dp_ready`` falls. Exactly ``SQ_ENTRIES`` stores and as many loads must be taken, and a flush then removes them
   * - progress
     - a watchdog fails the test when nothing commits for 3,000 cycles while ops are in flight, or when the test passes its cycle budget

.. list-table:: Port checker assertions
   :header-rows: 1

   * - Group
     - Rule
   * - reset
     - every ready and every valid output low while ``rst_n`` is low. Every ready high in the first cycle after reset. ``sa_ready``, ``sd_ready``, ``coh_ready`` and ``reg_req_ready`` high in every cycle after it
   * - dispatch
     - ``dp_valid`` low in a flush cycle. Slot 1 only with slot 0, kind 0 in load slots and kinds 1 to 6 in SQ slots, slot 0 older than slot 1, every op younger than every live entry. The index outputs equal the shadow tails in every cycle
   * - dispatch ready
     - ``dp_ready`` high exactly when at least two LQ and two SQ entries are free, with LQ entries freed by commit or flush counted from the next cycle and SQ entries freed by commit from the second cycle
   * - addresses and data
     - a load address only for a live entry without one, a store address only for a live store, SC, AMO or LR without one, store data only for a live store, SC or AMO without it
   * - results
     - writebacks for live loads not yet written back, no earlier than 4 cycles (5 for a line-crossing load) after the address of the same dispatch, one load on one pipe. Completions for live SQ ops not yet completed, after the address and the data (the address alone for a completion with an exception), no earlier than 3 cycles after the address and, without an exception, 2 after the data, and the older on ``cpl0``. A fence, and an atomic without an exception, completes only on ``cpl0``, as the SQ head at ``rob_head`` with the store buffer empty when it needs the drain, and an atomic only after its request
   * - flush request
     - ``fr_rob`` names a live load that has its address, and ``fr_cause`` is not 3. The request stays until a flush at or older than ``fr_rob``, moves only to an older load, and in the cycle after such a flush is low or names another load
   * - flush of every entry
     - after a flush that leaves no entry except the ones committing in that cycle, the next cycle has no writeback, completion or flush request, and ``dp_ready`` is high
   * - core rules
     - commits only of loads written back and SQ ops completed (stores without exception), no flush at or older than a committing op, no flush of an SC or AMO at the ROB head that did not complete with an exception (a completion with an exception in the flush cycle counts)
   * - store buffer
     - with coalescing off, and no store committed with it on since the count was last zero, committed doublewords never exceed ``SB_ENTRIES``, and ``cm_ready`` is low when fewer than four entries are free
   * - L1D load ports
     - a response exactly two cycles after each accepted request and at no other time (a property of the L1D model)
   * - store lanes
     - lane 0 keeps valid and payload until taken. Lane 1 keeps them while lane 0 is not taken, and its entry moves to lane 0 when lane 0 is taken alone. Lane 1 valid and taken only with lane 0. ``l1st1_ready`` high only with ``l1st0_ready`` (a property of the L1D model)
   * - atomic port
     - valid and payload held until taken. A new request only for the SQ head at ``rob_head``, of the head's kind, with its address (and data for SC and AMOs), with the store buffer empty, with no other request outstanding, and at most one per SQ entry. A response only while a request is outstanding (a property of the L1D model)
   * - registers
     - read data in the cycle after each read and at no other time

Tests
-----

Every test resets the unit, sets CTRL for its mode, runs, waits until every op has committed and every store has drained, and then runs the end checks above. The speculative random tests (``rand_*_spec``), the traces (``spike_*``) and the ``ctrl_`` tests write CTRL with its reset value, so they run in the shipped configuration with merging on. The same name with the suffix ``_nocoal`` (for example ``rand_mixed_spec_nocoal``) runs the test with COALESCE_DISABLE set. Every other test writes CTRL with COALESCE_DISABLE set and CONSERVATIVE as the test's mode says (the register test first checks the reset values), and the coalescing tests clear COALESCE_DISABLE after that write. ``regs`` skips the counter check because it writes the counters. The tests that existed before speculation was built, and ``line_crossing``, run in conservative mode. ``throughput`` runs in speculative mode (CONSERVATIVE = 0, the reset value), in which target 3 is measured, and so does every other test. The plusarg ``+CONSERVATIVE`` or ``+CONSERVATIVE=1`` runs any test in conservative mode, and ``+CONSERVATIVE=0`` in speculative mode.

.. list-table:: Directed tests
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``smoke``
     - 300 random ops on four lines that always hit
   * - ``fwd_full``
     - a doubleword store, then every aligned byte, halfword, word and doubleword load inside it, on a present and on an absent line, plus a word store under a byte load and a misaligned halfword store under a byte and a halfword load. Each load must forward in 4 cycles
   * - ``fwd_partial``
     - a store that covers part of a load (a byte, a word across a doubleword boundary, a halfword). The load must not finish while the store is in the SQ or in the store buffer, and writes back after the drain
   * - ``fwd_span``
     - a load that spans two stores (two halfwords, two words, two halfwords across a doubleword boundary). It writes back after the younger store drains
   * - ``fwd_store_buffer``
     - a committed store held in the store buffer serves a covered load in 4 cycles. A drain in the load's S1 still forwards, a drain in its S0 sends it to the L1D, and both write back in 4 cycles
   * - ``fwd_store_buffer_pipe1``
     - a committed store held in the store buffer (a doubleword on a present and on an absent line, a word at offset 4, a word at offset 1, a byte at offset 7) serves every load inside it, of each size at each byte offset, signed and unsigned, with the address sent on ``la1``. Each load must write back on ``wb1`` in 4 cycles. The second half repeats this while the same loads of another held doubleword run on ``la0``
   * - ``sb_wrap_forward``
     - two committed stores of one doubleword, the younger a doubleword or a word, are held in the store buffer while a load inside the younger store and a doubleword load search it. The first must forward the younger store's bytes in 4 cycles. The second must do the same when the younger store covers it, and otherwise write back only after the younger store drains. Each repetition starts from reset and first commits and drains 0 to ``SB_ENTRIES`` filler stores, with both shapes at every count, so that one repetition places the two stores on either side of the buffer's wrap point
   * - ``latency_hit``
     - one L1D hit. Prints ``latency: l1-hit 4 cycles`` and checks 4
   * - ``latency_forward``
     - one full forward. Prints ``latency: full-forward 4 cycles`` and checks 4
   * - ``latency_data_wake``
     - one load linked to a store whose data comes in cycle M. Checks its S1 (L1D request) in M+2 and its writeback in M+5, and prints them
   * - ``latency_contended``
     - eight loads linked to one store. Checks the two oldest in S1 in M+2, writeback 3 cycles after S1, at most two reissues a cycle, oldest first, and prints the distribution
   * - ``latency_line_crossing``
     - four line-crossing loads (8 bytes at offset 60 and 57, 4 at 62, 2 at 63) on both pipes, both lines present. Each must be written back in N+5 and request its first line in N+1 and its second line in N+2 on its own pipe. Prints ``latency: line-crossing N cycles``
   * - ``latency_flush_request``
     - a load runs ahead of an older store of its address and completes, then the store address comes in cycle N. Four rounds with different sizes, the last with two such loads, of which the older must be named first. The store-load request must come by N+3, and ``flush request: N cycles after the store address`` is printed for each round. FLUSH_STORE_LOAD must then read 4 and FLUSH_ORDER 0
   * - ``throughput``
     - 100,000 naturally aligned, non-aliasing ops, two loads and one store in each group of three, all L1D accesses hitting, in speculative mode. The L1D model keeps its bank rule, so pipe 1 is refused when both pipes need one bank. Prints the share of two-load, one-store address slots used between the first and the last address transfer, the bank refusals and the cycles, and checks at least 95%. It fails that check and is marked ``known`` (see :doc:`known_issues`)
   * - ``review_commit_snapshot``
     - a store commits in the cycle a load is allocated, the SQ tail comes round to that store's entry, and a younger store of the same address lands in it, with its data (round 1) and without it (round 2). The load must return the committed value and must not wait for the younger store
   * - ``review_wake_data_s1`` to ``_s3``
     - store data arrives in the S1, S2 or S3 cycle of a load linked to it. The load must complete, and with data in S1 it must forward in 4 cycles
   * - ``review_wake_fill_s1`` to ``_s3``
     - the fill of a miss arrives in the S1, S2 or S3 cycle of a second load, whose request in S1 misses on the same tag (two rounds, four MSHRs) or finds no MSHR free (two rounds, one MSHR). Both loads must complete. The first load must make exactly two L1D requests, and the second two with the same tag, or three with one MSHR, its second request missing on its own line in the MSHR that the fill freed. REPLAY_MISS must then be exactly 2 or 3 higher, with the miss whose fill came in S1 to S3 counted, and REPLAY_BANK unchanged. The counters are checked after the last round. Prints ``wake:`` with the two replay counts of each round
   * - ``split_fill_s3``
     - a line-crossing load (8 bytes at offset 60 and 57, 4 at 62, 2 at 63) with its address in cycle N, four rounds on each pipe, whose first half misses with tag T. The fill of T comes in N+4, the S3 cycle of the second half, with the second half hitting or missing on another tag that is filled in N+5. Two bracketing rounds bring the fill of T in N+3 and N+5 with the second half hitting. The requests in N+1 and N+2, the miss of the first half in N+3, the answer of the second half in N+4 and the fill are checked at the ports. Let F be the later of N+4 and the last fill. The wait is recorded at the end of N+4 and ends at most one cycle after its fill, so the load must be in S1 again by F+3 and written back by F+7, with the reference model's data. REPLAY_MISS must then be exactly 1 higher, and REPLAY_BANK, REPLAY_DATA, REPLAY_ADDR, REPLAY_OVERLAP, FORWARDS and PRED_WAIT unchanged. The counters are checked after the last round. Prints ``split:`` with the cycles and the two replay counts of each round
   * - ``review_link_reuse``
     - a load linked to store data waits behind twelve older loads of a missing line and up to 24 older loads woken by the same data (one at the reduced size). Every older store address comes before the loads search. The L1D refuses every load request while one fill wakes the twelve, the data comes, the store commits and its SQ entry goes to a younger store without data, so the refused loads keep both pipes busy. The load's reissue must be in S1 no earlier than three cycles after that allocation, and the load must return the committed value. REPLAY_DATA must then read one for each load of the store's line and REPLAY_ADDR 0
   * - ``review_group_split``
     - the SQ tail is at 10 and SQ 9 holds an older store of x=1. One group holds a store of x=2 and a younger load of x, which must return 2. A second round does the same across the SQ wrap
   * - ``review_forward_source``
     - load L forwards from store X while an older-than-L, younger-than-X store Y of the same address has no address. X commits (and drains, or in round 2 stays in the store buffer), then Y's address comes in cycle N. L must be named by a store-load request by N+3 and must return Y's data
   * - ``review_forward_marked``
     - the younger of two loads of one address forwards from an older store, the store commits and drains, an invalidation writes a new value into the doubleword, and the older load then reads it from the L1D. The younger load must be named by a load-load request and both must return the new value. Round 2 uses a word inside the doubleword for the younger load
   * - ``review_split_load``
     - an 8-byte load at line offset 60 completes in 5 cycles while an older store to its first line (a word at 60, or a doubleword at 56) or to its second line (a word at 0) has no address. When the store address comes in cycle N the load must be named by a store-load request by N+3
   * - ``flush_then_dispatch``
     - 30 flushes at the oldest, the youngest and random positions of a running program, with a group offered in the next cycle. When ``dp_ready`` is high then, the flushed op must be allocated again in that cycle
   * - ``drain_two_lanes``
     - a store buffer filled while the lanes are held drains two entries in one cycle, and lane 1 is held for one cycle while lane 0 is taken. Then 48 doubleword stores commit while lane 0 stalls in 30% of cycles and lane 1 in 50%, each on its own draw. The run must show two-lane drains, lane 1 held while lane 0 is taken, and both lanes held, and prints ``drain: random stalls`` with their counts
   * - ``fill_wake_many``
     - six loads wait for one fill. All must complete, the two oldest with S1 no later than 3 cycles after the fill, oldest first
   * - ``meet_data_in_s2``
     - store data arrives in the S2 cycle of a linked load (cycle N). The wait is recorded at the end of S3, so the reissue must be in S1 in N+4 and written back in N+7
   * - ``conservative_wait``
     - a load on each pipe in turn is placed behind older stores whose addresses are held: a store of another line, a store that covers the load, and two stores whose addresses arrive one at a time, the older last. Up to the last older address transfer (cycle A) the load makes at most one L1D request and does not write back, and it writes back between A+4 and A+7. REPLAY_ADDR must be exactly 1 higher and REPLAY_BANK unchanged, read during the wait and after the load commits. At the end REPLAY_DATA, REPLAY_MISS and REPLAY_OVERLAP must also be unchanged, and FORWARDS 1 higher when the store covers the load. Two more rounds transfer the covering store's address in the load's S1 cycle, and the load must wait for it and then forward
   * - ``flush_linked_store``
     - a load waits for the data of an older store and a flush kills the store. In round 1 both come back, the data is still held, and the load must wait again and complete with the store's data once it comes. In round 2 they are replaced by a store without data and a load of another address in the same SQ and LQ entries, and that load must complete within 40 cycles while the data is held
   * - ``meet_store_addr``
     - a store address comes in the S0 or the S1 cycle (N) of a younger load of its address, on either pipe, with the store data already present. Two more rounds use an 8-byte load at line offset 60 and a store address in the S1 cycle of its first pass, with the store in the first line or in the second. The load must either be named by a store-load request by N+3 (N+4 for the line-crossing load and a store in its first line) or have returned its committed value in its first writeback
   * - ``order_invalidate``
     - the younger of two loads of one remote line performs, an invalidation with a remote write (round 1), an eviction (round 2) or an invalidation with the loads on two doublewords of the line (round 3) follows, and the older load then performs. The younger load must be named by a load-load request and must commit the line's latest version
   * - ``flush_crossing_source``
     - an 8-byte load at line offset 60 takes its halves from different sources, and a byte store S between them in age gets its address in cycle N after the load has written back. Five rounds: an older store X on the first half and a younger Y on the second with S on Y's half, the L1D on the first half and Y on the second with S on either half, a store buffer entry on the first half and Y on the second with S on Y's half, and Y on the first half and X on the second with S on Y's half. The first writeback must show the planned sources, and each round must raise a store-load request for the load by N+3
   * - ``flush_cancel_candidate``
     - loads L1 and L2, of two lines, each run ahead of an older store of their doubleword. The address of L2's store raises a store-load request for L2, which the ROB holds unanswered, and the address of L1's store then comes in cycle N. A flush at ``fr_rob`` or at L2's store, both younger than L1, comes in N, N+1, N+2 or N+3 and cancels the request. The request for L1 must still be output by N+3. Each op takes a predictor index of its own (Programs), so that no load is predicted to wait for a store whose address the test holds
   * - ``flush_wait_s3``
     - a load's address comes in cycle N-1 and the address of an older store of its doubleword in N, so the load is in S1 in N and in S3 in N+2. Its L1D request is refused (rounds 1 and 2) or misses (rounds 3 and 4), on pipe 0 and pipe 1, so the load goes to a wait in S3. A store-load request for it must be output by N+3, and FLUSH_STORE_LOAD must read one more after each round. Rounds 5 and 6 do the same with an 8-byte load at line offset 60 and a store of its first half, whose second pass is refused or misses in N+1, so the load goes to a wait in S3 in N+3. Its request must be output by N+4
   * - ``coalesce_pair``
     - with four filler entries of another line held behind the lanes, stores of one doubleword commit one per cycle: two words, a doubleword then a halfword inside it, three stores, a byte then a store of another doubleword then a doubleword over the byte, and a line-crossing doubleword over two words, whose halves merge into two entries. Each round must make the planned number of merges. A last round commits two stores back to back into an empty buffer with the lanes held, and the second must be refused. The lane transfers must match the entries
   * - ``coalesce_draining``
     - a word store commits behind 0, 1, 2, 3 or 4 filler entries on held lanes, so its entry is on lane 0, on lane 1, among the four head entries or just behind them, and a store of the same doubleword then commits. The merge must be refused in the first four cases and taken in the last
   * - ``coalesce_barrier``
     - with four filler entries on held lanes, two word stores of one doubleword commit with a ``fence r,rw`` or a FENCE.TSO between them, the fence committed alone or in the cycle of the younger store. The merge must be refused in each case, and taken in a first round without a fence. These fences do not wait for the drain, so the lanes can stay held. An LR, SC or AMO executes only with the store buffer empty, so no older entry is left for it to close
   * - ``coalesce_toggle``
     - COALESCE_DISABLE is written in the commit cycle of the first or of the second of two word stores of one doubleword committed back to back behind four filler entries, turning merging on or off. A write in the first commit's cycle decides the second store, and one in the second commit's cycle does not. Then 3,000 random ops on two lines run while the bit is written with a random value every 20 to 120 cycles
   * - ``coalesce_forward``
     - two stores of one doubleword (two words, or a doubleword and a halfword inside it) merge behind four filler entries on the held lanes. Every load inside the doubleword, of each size and alignment, on either pipe, must forward from the merged entry in 4 cycles
   * - ``coalesce_drain_commit``
     - with four filler entries on held lanes, a word store makes the target entry, and a word or halfword store of its doubleword, or that store and a byte store in the same cycle, then commits in cycle N. The lanes are opened for one cycle, on lane 0 alone or on both. Six rounds open them in N, so that one or two older entries of the target drain in the commit cycle and the merge must be taken, three in N-1, where it must be refused, and three in N+1, where it must be taken. Each round checks the cycles of its commit and its drains, and the test prints how many rounds drained in the commit cycle and fails when none did. The lane transfers must match the entries
   * - ``ctrl_conservative_edge``
     - a load of one doubleword behind an older store of another doubleword whose address is held, on a present line. CONSERVATIVE is written in the cycle before the load's address transfer (S0-1), in the cycle after it (its S1) and in that cycle itself (S0), once from 0 to 1 and once from 1 to 0, in that order. A write in S0-1 or S0 decides the load's mode and one in S1 does not. A load in conservative mode must not write back within 15 cycles, and one in speculative mode must write back 4 cycles after its address
   * - ``page_crossing``
     - 8-byte accesses at page offset 0xFFC whose second page (``ppn2``) is not the next page. Loads through that mapping and through the plain one must return their own bytes, and the second half must be read from the ``ppn2`` page. A store through the mapping is read back through both pages and must drain into the ``ppn2`` page. The same store with a late address must then flush a younger load of its second half by N+3
   * - ``rob_wrap``
     - a group whose ROB positions cross 511 to 0, and another crossing 255 to 256, holding older and younger stores and loads of two addresses, then flushes at the wrapped position and before it, then 1,500 random ops starting at position 500
   * - ``line_crossing``
     - loads and stores that cross a line, with the second line present (rounds 1 and 3) or absent (round 2), among misaligned accesses inside a line, and loads of both lines of the crossing stores after them. No access may take an exception, every value and drain must match the reference model, and each crossing load must request the L1D at its own address and at the start of its second line
   * - ``exceptions``
     - address generation faults on loads and stores with various causes, and loads of error lines (present and absent), which complete with cause 5
   * - ``regs``
     - reset values, BUILD, writes and reads of CTRL, MDP_CLEAR and every counter, unmapped offsets, then LOADS, STORES and FORWARDS after five forwarded loads, LOADS wrapping from 0xFFFF_FFFF, and one replay of each kind (REPLAY_MISS, REPLAY_ADDR, REPLAY_DATA and REPLAY_BANK exactly 1, REPLAY_OVERLAP 1 or 2), with both flush counters 0
   * - ``reset_traffic``
     - three times, reset asserted at a random point of a cycle in the middle of random traffic with misses, flushes and invalidations, and a fourth time with every op committed and the store buffer drained. In the first cycle after reset a group of two loads and two stores, an invalidation and a register read are offered and must be taken. Both load addresses (on ``la0`` and ``la1``), a store address and store data are offered in the second cycle, the first in which the interface allows them, and must be taken then. A new program then runs to its end checks
   * - ``commit_after_data``
     - a store of random size gets its address, then its data in cycle M, and the ROB commits it in M+3, the cycle after its earliest completion. Up to five older stores commit in the cycles just before it, or the last of them with it, so that the store reaches the SQ head only then. Rounds whose older commits would leave fewer than four store buffer entries free are skipped (all but two in the reduced build). The commit must fall in M+3, and a doubleword load sent after the commit and another sent after the drain must return the store's bytes
   * - ``timing_link_group``
     - loads dispatched in one group with one or two older stores, or in the group right after them, each covered by one of those stores, whose data is sent 0, 1, 2, 3 or 5 cycles after the load's address (cycle L). Five shapes: a store and a load, two stores and a load of the older one, store, load, store and load on one doubleword (the first load must not take the younger store), two stores with two loads in the next cycle, and two stores with two loads that take them in reverse order. The group's first store takes the last, the first or the second-to-last SQ entry, so the stores and the loads' own SQ positions straddle the index wrap, and an older store of the first load's doubleword holds the entry before it. A load with its data in L or L+1 must forward in L+4. With the data in cycle M after that, the load must be in S1 again by M+4 (data in its S2), by M+3 (data in its S3, whose wait is recorded at the end of M) or by M+2 (data after S3, the bound of ``latency_data_wake``), and write back three cycles after that S1. Every load must return its own store's bytes within 60 cycles, REPLAY_DATA must rise by one for each load with its data after L+1 and REPLAY_ADDR must stay
   * - ``timing_rollback``
     - 32 flushes over four fillings of the queues: the LQ one entry short of full with six stores, the SQ one entry short of full with six loads, both one entry short, and five loads with five stores. The heads are placed so that both tails end at most two entries past the index wrap, and the ROB positions of each round cross from 511 to 0 or from 255 to 256 within its last three ops. The flush kills the youngest load, the op before or after it, the youngest store, the op before or after it, the three youngest loads, or every op, while up to two of the oldest ops commit in the flush cycle. In the next cycle the index outputs must show the entries of the oldest killed load and SQ op (the old tails where none is killed), ``dp_ready`` must be high exactly when at least two entries of each queue are free, counting the SQ ops committed in the flush cycle as held, and the group offered then (the killed ops, or in every other round four new ops at the flushed positions) must be allocated exactly when ``dp_ready`` is high. Every op must then execute and retire against the reference model
   * - ``timing_completion_lanes``
     - stores only, each committed as soon as it completes, so the SQ head moves by up to two entries a cycle right behind the completions. Eight bursts of ``SQ_ENTRIES`` / 2 - 1 pairs, each a store whose address comes in cycle C and one whose data comes in C+1, which are due together in C+3, one pair a cycle. The older store of a pair is the one completed by its address in four bursts and by its data in the other four, and two bursts end with a store whose faulting address completes it before its data comes. Then 384 stores (300 in the reduced build) of random size whose addresses and data come on their own draws, 1.5% of them with address faults of random causes. In every cycle ``cpl0`` must show the oldest live store that is due and has not completed, and ``cpl1`` the next one, with its ROB position, exception, cause and data 0, and no other completion may be output (in a flush cycle a killed store may be left out). The run must reach 8 two-completion cycles right after another, 8 beside a commit of two stores, older completions due by address and by data, and two exceptions

``line_crossing`` replaces ``line_crossing_exception``, which expected line-crossing accesses to complete with an address-misaligned exception. The specification now executes them as two halves, so that expectation no longer holds.

.. list-table:: Random tests
   :header-rows: 1

   * - Test
     - Program
   * - ``rand_basic``
     - 3,000 ops, random idle cycles on the dispatch, address, data and commit ports, independent backpressure on the two store lanes (lane 0 stalls in 0 to 40% of cycles, and lane 1 in 0 to 50% of the cycles in which lane 0 is ready), misses with 1 to 8 MSHRs and fills 3 to 60 cycles late, bank refusals, no flushes or faults
   * - ``rand_mixed``
     - as ``rand_basic`` with 10% of accesses misaligned inside a line, 0.8% crossing a line, 0.6% address faults, 1% error-line loads, a random flush in 0.8% of cycles and an invalidation or eviction in 2%
   * - ``rand_flush``
     - 2,000 ops as ``rand_mixed`` with a flush in 6% of cycles
   * - ``rand_misaligned``
     - as ``rand_mixed`` with 40% misaligned and 4% line-crossing accesses
   * - ``rand_inline``
     - as ``rand_mixed`` with no line-crossing access
   * - ``rand_nonalias``
     - 4,000 non-aliasing ops with every access hitting
   * - ``rand_*_spec``
     - the same programs in speculative mode. Except ``rand_nonalias_spec`` they add the page-boundary lines and late store addresses, and except ``rand_basic_spec`` and ``rand_nonalias_spec`` two remote lines that take 15% of the loads
   * - ``*_nocoal``
     - the test before the suffix with COALESCE_DISABLE set, so that the same programs also run with merging off
   * - ``ctrl_traffic``
     - 4,000 random ops from reset on 2 to 4 lines and the page-boundary lines, 55% stores, 10% misaligned and 0.8% line-crossing accesses, 30% late store addresses, flushes in 0.6% of cycles, invalidations, lane 0 stalled in 30 to 70% of cycles, PCs from a pool of eight and MDP_CLEAR at 500 to 3,000. CTRL is written every 10 to 150 cycles, or in the next cycle in 15% of the writes, and each of CONSERVATIVE, MDP_DISABLE and COALESCE_DISABLE flips at a write with a chance of 40%, and at least 5 times in the run. The scoreboard follows each write from the cycle after it, for merges and for the conservative check. A load whose first S1 was in conservative mode must also write back no earlier than 4 cycles after the last older store address that it did not have at that S1. Once every load allocated before a write that sets MDP_DISABLE has left, PRED_WAIT is read, and it must read the same just before the write that clears the bit. At the end the run must show loads held in conservative mode and store-load requests, with the predictor PRED_WAIT above 0 and at least one such window (without it PRED_WAIT at 0), and where merges are possible at least one merge
   * - ``ctrl_traffic_speculative``
     - ``ctrl_traffic`` with CONSERVATIVE left at 0 and no check that conservative mode was reached, so that MDP_DISABLE and COALESCE_DISABLE are also flipped under traffic with speculation on in every build
   * - ``rand_coalesce_spec``
     - ``rand_mixed_spec`` with merging on. At least one merge must occur
   * - ``rand_coalesce_dense_spec``
     - 3,000 ops on two lines, 65% stores, 10% misaligned and 0.8% line-crossing accesses, late store addresses, flushes in 0.8% of cycles and lane 0 stalled in 30 to 70% of cycles, with merging on
   * - ``rand_remote_spec``
     - 2,500 ops on 3 to 6 lines and two remote lines that take half of the loads, an invalidation or eviction in 6% of cycles (half of them on remote lines), late store addresses, a flush in 0.4% of cycles and flush requests answered 0 to 6 cycles late. At least 10 remote writes and 500 remote loads must occur
   * - ``spike_list``, ``spike_memmove``, ``spike_mixed``, ``spike_recurse``
     - the memory operations of a program traced by the reference simulator (see below), in speculative mode with the timing of the random tests, an invalidation or eviction of a traced line in 1% of cycles and a flush in 0.2%. Every committed load must return the trace's value, and every load of the trace must commit

Each random test also draws its load share, idle rates, address and data delays, MSHR count, fill latency and backpressure from the seed. The list runs the random tests on several seeds, ``smoke``, ``rand_inline``, ``rand_mixed`` and ``rand_mixed_spec`` from random initial state (flag ``randinit``), and a set of random and directed tests in the reduced build (flag ``reduced``), where ``review_group_split`` uses SQ 2 for the tail.

Atomics and fences
~~~~~~~~~~~~~~~~~~

These tests run in speculative mode. The ``model_`` tests are the protocol model cases below.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``amo_functions``
     - every AMO function on words (at both word offsets) and doublewords, with random aq and rl, each after a store of the old value and before a load of the address. Two of the three operand pairs per function have the sign bit set in only one of the two values. Each AMO must return the old value sign-extended and the load the function's result
   * - ``lr_sc``
     - LR and SC pairs (doubleword, and word with LR.aq and SC.rl) must succeed. An SC without a reservation, a second SC after a successful one, an SC of another line and the SC after it must fail. An SC after a store of this hart to the reserved line must succeed. Each LR must return the value in memory before it
   * - ``sc_reservation_loss``
     - an LR commits, then an invalidation (round 1) or eviction (round 2) of its line comes while the SC waits behind a held load. The SC must fail. An invalidation of another line (round 3) leaves the SC to succeed. Round 4 invalidates the line with a new value, and a younger load must return that value
   * - ``atomic_exceptions``
     - misaligned LR (cause 4), SC and AMOs (cause 6, one of them crossing a line), LR, SC and AMO on error lines (5, 7, 7), and an AMO and an LR with address faults. Exactly 9 exceptions, a request for each error-line atomic with an error answer and for the last AMO, and none for the others
   * - ``amo_load_wait``
     - younger loads overlapping an AMO, a word AMO (a word, a byte inside and a doubleword around it), a successful SC and a failing SC, with their addresses after the atomic's. While an older load holds the atomic off the head the loads must not write back, no writeback may come before the atomic's commit, and REPLAY_OVERLAP must rise by at least the number of loads
   * - ``fence_acquire``
     - for FENCE rw,rw, r,r and w,r, FENCE.TSO, LR, LR.aq, AMO.aq and SC.aq held off the head by an older load, a younger load of a remote line performs, an invalidation marks it, and the older load is then released. The load must be named by an acquire request no later than the op's completion and must return the new version. FLUSH_ORDER must then read 8
   * - ``fence_litmus_sb``
     - store buffering with ``fence w,r``: this hart stores x, fences and loads y, and the other hart (the coherence source) writes y, which is a remote line, and reads x from the L1D right after. 300 iterations with random address, data, commit and drain timing and the remote write 0 to 24 cycles after the load's dispatch. No iteration may have both harts read the old value, and at least one must have the other hart read the old x while the load was flushed by an acquire request
   * - ``rand_atomic_spec``
     - as ``rand_mixed_spec`` with 8% of ops LR, SC, AMOs and fences. At least 50 atomic requests must be made
   * - ``rand_atomic_local_spec``
     - the same without remote lines, so no value changes behind the program and the acquire check decides nothing
   * - ``model_fence_forward``
     - a store, a held load, ``fence rw,rw`` and a load of the store's address that forwards, on a present and an absent line. After the store drains the other hart writes the address, and the held load is then released. The forwarded load must be named by an acquire request and return the new value
   * - ``model_lr_load``
     - LR x behind a held load, two loads of x that perform early, then SC x. The other hart writes x and the held load is released. The first load must be named by an acquire request by the LR's completion, the LR and both loads must return the new value, and the SC must succeed
   * - ``model_amo_head_flush``
     - an AMO.aq at the head is held from committing after its completion while the ROB asks for a flush at its position. The flush must be held back and the AMO sent once. After the commit the flush is made at the next op, and the later load of the AMO's address must return the AMO's result
   * - ``model_sc_remote``
     - LR x commits, the SC's request is held on the atomic port, and the other hart writes x 2 or 1 cycles before, in, or 1 or 2 cycles after the cycle in which the L1D takes the SC, performing it in that cycle (rounds 1 to 5) or 0 to 3 cycles later (rounds 6 to 8). The SC must fail exactly when the write came before the step, and a younger load must return the other hart's value
   * - ``model_fence_mark``
     - a ``fence r,r`` is held off the head by an older load while a younger load of a remote line performs. The older load is released and the invalidation is sent 0 to 13 cycles later. The fence's completion does not follow the release by a fixed delay, so rounds with delays of 0 to 7 are repeated, up to 48 times, until C-3 and C-2 have both been met. When the invalidation comes three or more cycles before the fence's completion C, the load must be named by an acquire request by C and return the new version. The sweep must place the invalidation in C-3, whose mark is written in the cycle of the check, and in C-2
   * - ``model_drain_invalidate``
     - a store, ``fence rw,rw`` and a load of its address that forwards from the SQ (round 1) or from the store buffer (round 2). The store's drain and the other hart's write of the line happen in one cycle. The load must be named by an acquire request and return the other hart's value

Predictor tests
~~~~~~~~~~~~~~~

The predictor tests run one aliasing loop. Each iteration is a doubleword store and a younger load of a random size inside it, the store at PC 0x8000_2404 and the load at PC 0x8000_3A58, whose table indices differ at both table sizes. The store address is sent 10 cycles after dispatch and its data 1 to 3 cycles after, and the load address in the cycle after dispatch, so a load that is not predicted runs ahead of its store and is flushed. Iteration i uses doubleword i mod 8 of pool line (i / 8) mod 4, and every line is present. A violation is a store-load flush request, counted for the iteration of the load that it names. Ops outside the pair use PC 0x8000_51F0. Most tests first learn the pair: 30 iterations from reset, of which at least one must violate and none of the last 20, or without prediction at least 27 must violate.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``mdp_loop``
     - 3,000 iterations with MDP_DISABLE set, which must make at least 500 violations per 1,000 iterations after the first 1,000 and leave PRED_WAIT unchanged. Then, from reset and with the predictor, 21,000 iterations, which must make fewer than 20 violations after the first 1,000 (target 4). The run stops at the 20th. PRED_WAIT must be at least the number of retired loads whose address came before their store's address, and FLUSH_STORE_LOAD must equal the number of store-load requests seen. Without the predictor only the first part runs, with CTRL at its reset value
   * - ``mdp_redispatch``
     - 300 iterations from reset in full dispatch groups. At least two younger ops must be in flight when the first violation is requested, and no load dispatched after that request may be named by another store-load request. Then twelve rounds of four iterations, each round with a new store and load PC, whose table indices are 32 + 2r and 33 + 2r at both table sizes. The later stores of a round get their addresses 20 cycles after dispatch, so the first request (cycle T) names iteration 0, and the ROB flushes in T. The flushed load and the store and load of the next iteration must be dispatched again in one group in T+1 (six rounds), T+2, T+3 or T+4 (two rounds each), and no load of the round dispatched after T may be named by a store-load request
   * - ``mdp_addr_next``
     - after learning, a store of the set and then a load of the pair with its address in the cycle after its dispatch, alternating the pipes. When the store address is already known the load must write back 4 cycles after its address, whether the store covers it or lies in the next doubleword, and PRED_WAIT must stay. When the store address is held the load must not write back for 20 cycles, must write back 6 or 7 cycles after the store address, and PRED_WAIT must rise by 1
   * - ``mdp_clear``
     - MDP_CLEAR is set to 5,000 just after reset and the pair is learned. A run of 10 iterations from cycle 4,600 after reset must not violate, and one from cycle 5,100 must violate in its first iteration. The same holds around cycle 10,000. With MDP_CLEAR then written as 0, a run from cycle 15,100 must not violate
   * - ``mdp_disable``
     - after learning, at least 18 of 20 iterations must violate with MDP_DISABLE set and PRED_WAIT must stay. After the bit is cleared none of 30 iterations may violate, and PRED_WAIT must rise at least once for every load that searched before its store's address. Three rounds then change MDP_DISABLE between the allocation of a held store of the set, the allocation of a load of its address and that load's address transfer. The load must wait and raise PRED_WAIT by 1 exactly when it was allocated with the bit clear, whatever the store saw, and a load that does not wait must be flushed
   * - ``pred_wait``
     - after learning, eight rounds with a held store of the set, a load of the pair and a load outside the set. Two rounds add a store outside the set between the held store and the load that covers the load, two add an older store of the set, also held and released after the younger one, and two use an 8-byte load at line offset 60 behind a store at offset 56. The load outside the set must write back while the stores are held and the predicted load must not. PRED_WAIT must rise by 1, 1, 2 and 1 in the four kinds of round, and then wrap from 0xFFFF_FFFF to 0. Without the predictor no load may wait, PRED_WAIT must stay, and the rounds without the covering store must flush their load. A last round in conservative mode must raise REPLAY_ADDR by 1 and leave PRED_WAIT, in every build
   * - ``mdp_stale_index``
     - the protocol model case of a stale store-set entry. After learning, a load of the pair must wait for an older held store of the set (without the predictor, it must not). Then in three rounds a store of the set commits from SQ k, stores outside the set bring the tail round to k, and a load of the pair and a younger store at SQ k follow. The younger store is outside the set, of the set in the load's group, or of the set in the next group, and its address is held. The load must write back within 30 cycles of its address
   * - ``mdp_write_buffer``
     - store-load requests in consecutive cycles, without the aliasing loop. Each round holds up to eight pairs (six in the reduced build) of a doubleword store and a younger load inside it, each pair on its own doubleword and at its own table indices, 16r + 2i for the store and one more for the load. The loads perform while the store addresses are held, and the ROB then holds every request unanswered while the store addresses are sent in planned cycles, youngest pair first, so that each request names an older load and replaces the last. The first round places the requests in T, T+1, T+2, T+4 and T+5, the example of the specification, the next two make six and eight (six in the reduced build) requests in consecutive cycles, and the rest draw gaps of one to four cycles, for eight rounds in all (four in the reduced build). The testbench replays the write buffer over the output cycles of every store-load request since reset to decide which trainings are kept. A flush at the oldest store of the round, in the cycle of its last request or up to 4 cycles later, dispatches every pair again with the store addresses held, so their lookups also read trainings still in the buffer. The load of a kept pair must not write back within 20 cycles, and the load of a dropped pair must write back. The stores then get their addresses, youngest first. Only the loads of dropped pairs may be named by store-load requests, each at least once, and the loads of kept pairs must write back. Over the round PRED_WAIT must rise by the number of kept pairs and FLUSH_STORE_LOAD by the number of store-load requests seen. The run fails when a store address, a request or the flush misses its planned cycle
   * - ``rand_mdp_spec``
     - 4,000 random ops in speculative mode on 3 to 6 lines with PCs from a pool of eight, so that loads and stores share PCs and sets form and merge. 40% of stores get late addresses, with flushes, invalidations and the random timing of the other random tests. MDP_CLEAR is set to 500 to 3,000 cycles, and every 100 to 400 cycles CTRL is written with MDP_DISABLE set (30%) or clear. Every load is checked against the reference model, and at the end PRED_WAIT must be above 0 with the predictor and 0 without it
   * - ``regs_fields``
     - BUILD of the build under test, every value of CTRL bits 2:0, MDP_CLEAR at 0, 1, 0xFFFF_FFFF, 0x8000_0000 and a random value, BUILD after two writes, a PRED_WAIT write, and CTRL, MDP_CLEAR, PRED_WAIT and BUILD after a reset that follows writes. Then 200 random ops

Builds
~~~~~~

The flags of a test line choose the build. ``reduced`` sets the reduced sizes (``+define+CHL_REDUCED``), ``mdp0`` sets ``MDP_EN`` to 0 (``+define+CHL_MDP_EN=0``) and ``coal0`` sets ``SB_COALESCE`` to 0 (``+define+CHL_SB_COALESCE=0``). The testbench package reads the defines and passes the parameters to the unit, and Verilator builds one binary for each combination that the list uses. Besides the default and the reduced build, each of the other three shipped builds runs ``smoke``, two speculative random programs, ``regs`` and ``regs_fields``. ``ctrl_traffic`` and ``ctrl_traffic_speculative`` run in all five builds. ``coalesce_drain_commit`` needs room for four older entries and a target, so it runs only at full size with coalescing. The builds without the predictor also run ``mdp_loop``, and the one with coalescing also ``pred_wait``, ``mdp_stale_index`` and ``rand_mdp_spec``, to show that no load is predicted, and the build without coalescing runs ``pred_wait`` and ``mdp_write_buffer`` with the predictor.

Gate-level run
~~~~~~~~~~~~~~

``make pnr`` runs ``smoke`` (seed 1) on the synthesized netlist of the layout build, in the simulator with the PDK's cell models and without their timing. The file list ``dv/tb_gate.f`` holds the testbench without the bound checkers, which name internal signals that a flat netlist lacks, and the macro model from ``dv/ram``. The make target adds the netlist and the cell models. ``CHL_NETLIST`` instantiates the unit without parameters, and ``CHL_MDP_ENTRIES`` sets the predictor table to 1024 entries beside ``CHL_REDUCED``. Every register of the netlist and every row of the macro model starts unknown.

The module ``tb_known_outputs``, bound into ``tb``, samples the valid and ready outputs of every port (``dp_ready``, ``la0_ready``, ``la1_ready``, ``sa_ready``, ``sd_ready``, ``wb0_valid``, ``wb1_valid``, ``cpl0_valid``, ``cpl1_valid``, ``fr_valid``, ``cm_ready``, the five L1D request valids, ``coh_ready``, ``reg_req_ready`` and ``reg_rsp_valid``) on each falling clock edge from the first reset onward while ``rst_n`` is high, and fails the run on a value other than 0 or 1. The run passes with exit status 0, the pass line of the test, no error and at least one checked cycle.

Reference-simulator traces
~~~~~~~~~~~~~~~~~~~~~~~~~~

The programs in ``dv/tests/cases/spike`` (overlapping memory moves, list walks, recursion with stack spills, and a mix of load and store sizes) were compiled and run in the reference simulator, and each trace lists their memory operations in program order. After two comment lines, ``M addr dw`` lines give the initial doublewords, then ``L addr size s|u value pc`` and ``S addr size data pc`` lines give the loads and stores. The test loads the ``M`` lines into the L1D model and the reference image, and dispatches the operations as one program with the traced PCs, keeping up to 512 ops ahead of the oldest one. The trace is found beside the testbench sources through ``__FILE__``, and ``+TRACE=path`` reads another file.

SQ unit testbench
-----------------

``tb_sq`` (``dv/unit/sq``) runs ``chl_sq`` alone, with stores only, against a model of its entries. In every cycle it checks the search result of both load pipes (the hit, the youngest older store that shares a byte with the load, and an older store without an address), the S2 read port, the kill vector, the address and data ready vectors, the completions, the head read port and the head window. A directed part covers matches inside and outside the load's mask, byte ranges that touch without sharing a byte, an address written in the search cycle, data written in S1, a faulting store, a commit in the search cycle, entries on both sides of the index wrap, a flush beside a commit and a full queue. It is followed by 6,000 random cycles of allocations, address and data transfers in any order, commits, flushes and searches. The list runs ``sq_unit`` with two seeds at full size, once at the reduced size and once from random initial state.

Atomic unit testbench
---------------------

``tb_atomic`` (``dv/unit/atomic``) runs ``chl_atomic`` alone with its bound checker. The testbench plays the SQ head, the ROB head, the store buffer's empty flag, flushes and an L1D that executes the atomic port with a reservation, a response 1 to 6 cycles after the request and random refusals. A random program of 600 LR, SC, AMO, FENCE and FENCE.TSO ops with random sizes, aq, rl and fence sets runs through it. Each op's address and data arrive at random times, and the ROB head sometimes names an older instruction first. For every op the testbench works out the first cycle in which the interface allows it to execute and checks the request in the next cycle, its payload, the result, the completion cycle and the acquire pulse in the cycle before the hand-over. The reservation is lost at random, so SCs fail too.

.. list-table::
   :header-rows: 1

   * - Test
     - Adds
   * - ``atomic_unit``
     - flushes at the op (LR and fences at any time, SC and AMO only before they reach the ROB head) or younger than it in 4% of cycles
   * - ``atomic_errors``
     - L1D errors on 15% of requests, after which the ROB flushes the op
   * - ``atomic_flush``
     - flushes in 15% of cycles, so that many LRs are killed with their request outstanding

Formal proofs
-------------

``make formal`` proves properties of single units at small sizes with SymbiYosys. Each task is one file ``dv/formal/<task>.sby`` with a harness ``dv/formal/<harness>.sv`` that instantiates the unit, leaves its inputs free within the rules listed below and asserts the properties as immediate assertions, because the SystemVerilog front end of Yosys takes no sequences in a proof. The same properties are concurrent assertions in the unit's bound checker, so every test runs them as well. The target runs every task in parallel with a wall-time limit of 1,200 s each (``FORMAL_TIMEOUT``), the longest first (``dv/formal/first.txt``), prints one line for each task with its engine, result (proved, bounded at depth N, covered, FAIL, ERROR or TIMEOUT) and time, and passes only when every task ends with PASS. A task in mode prove runs k-induction, so its result holds for every depth. A task named ``_cover`` reaches every cover statement of its harness, which shows that the conditions of the properties occur.

.. list-table:: Proved properties
   :header-rows: 1

   * - Property
     - Task
     - Checker assertions
     - Engine
     - Result
   * - no LQ entry is allocated while valid, and no SQ entry while valid or in the cycle after its commit
     - ``alloc_queues``
     - ``a_lq0_alloc_free``, ``a_lq1_alloc_free``, ``a_sq0_alloc_free``, ``a_sq1_alloc_free``
     - smtbmc, Bitwuzla
     - proved, k-induction at depth 3
   * - the valid entries of each queue are exactly those from its head to its tail, the count never exceeds the size, the commit vectors name the oldest live entries, and the queue order of live entries is their ROB order
     - ``alloc_queues``
     - ``a_lq_valid_range``, ``a_sq_valid_range``, ``a_lq_commit_vector``, ``a_sq_commit_vector``
     - smtbmc, Bitwuzla
     - proved, k-induction at depth 3
   * - after a flush that kills every entry not committing in its cycle, both queues are empty
     - ``alloc_queues``
     - ``a_flush_empties``
     - smtbmc, Bitwuzla
     - proved, k-induction at depth 3
   * - every set bit of a live load's snapshot mask names a live SQ op older than the load, and every live older SQ op has its bit set, across wrap, a commit in the allocation cycle and a flush
     - ``alloc_queues``
     - ``a_mask_older``, ``a_mask_complete``
     - smtbmc, Bitwuzla
     - proved, k-induction at depth 3
   * - each lane transfer is the oldest committed doubleword not yet transferred, with its address, mask and data, so every doubleword drains exactly once and in the order of the entries
     - ``sb_order_coal0``, ``sb_order_coal1``
     - ``a_lane0_order``, ``a_lane1_order``, ``a_pending``
     - smtbmc, Bitwuzla
     - proved with ``SB_COALESCE`` = 0 at 8 entries (k-induction at depth 2) and with ``SB_COALESCE`` = 1 at 9 entries (k-induction at depth 1)
   * - a committed doubleword merges only into the youngest entry of its doubleword that was in the buffer at the start of the commit cycle, has four older entries and no later LR, SC, AMO or fence, and only while COALESCE_DISABLE is 0, and otherwise takes a new entry in commit order
     - ``sb_order_coal1``
     - ``a_lane0_order``, ``a_lane1_order``, ``a_occupancy_step``
     - smtbmc, Bitwuzla
     - proved at 9 entries, k-induction at depth 1
   * - lane 0 is valid exactly when an entry has been in the buffer since the previous cycle and lane 1 when two have, and ``cm_ready`` is high exactly when at least four entries are free
     - ``sb_order_coal0``, ``sb_order_coal1``
     - ``a_lane0_settled``, ``a_lane1_settled``, ``a_cm_ready_room``, ``a_cm_ready_rises``
     - smtbmc, Bitwuzla
     - proved with ``SB_COALESCE`` = 0 at 8 entries (k-induction at depth 2) and with ``SB_COALESCE`` = 1 at 9 entries (k-induction at depth 1)
   * - no store buffer entry is written while it is valid
     - ``sb_order_coal0``, ``sb_order_coal1``
     - ``a_write_free``
     - smtbmc, Bitwuzla
     - proved with ``SB_COALESCE`` = 0 at 8 entries (k-induction at depth 2) and with ``SB_COALESCE`` = 1 at 9 entries (k-induction at depth 1)
   * - reachability: a wrap of both tails, a load allocated in a cycle in which two SQ ops commit, a flush of every entry with both queues holding entries, a dispatch taken after it, two drains from a full buffer, a merge, two stores merging into one entry, a fence in slot 0 beside a store
     - ``alloc_queues_cover``, ``sb_order_cover``
     - ``c_flush_all``, ``c_alloc_in_commit``, ``c_lanes_full``, ``c_merge``, ``c_merge_both_stores``
     - smtbmc, Bitwuzla
     - ``alloc_queues_cover`` covered at depth 12 (every cover reached by step 8), ``sb_order_cover`` covered at 9 entries and depth 10 (every cover reached by step 6)

In a run of ``make formal`` with ``JOBS=6`` on six cores of a machine that was running other jobs, every task passed and the target took 259 s. That is the time of ``sb_order_coal1`` (259 s), which starts first and is still running when the other tasks have finished on the remaining five jobs. The other tasks of this section and of the cache took 94 s (``sb_order_coal0``), 75 s (``mshr_rules``), 39 s (``alloc_queues`` and ``sb_order_cover``), 29 s (``mshr_rules_cover``), 18 s (``alloc_queues_cover``), 16 s (``store_lanes``) and 9 s (``store_lanes_cover``). ``sb_order_coal1`` was the only task above the aim of three minutes, and it spends nearly all of its time in the single induction step. The runner starts the tasks of ``dv/formal/first.txt`` first, in that order, and then the others by their time in the previous run in the same build folder, longest first.

``alloc_queues`` runs ``chl_alloc`` with ``LQ_ENTRIES`` = 6, so that the LQ wraps at a size that is not a power of two as at full size, and ``SQ_ENTRIES`` = 4. ``sb_order_coal0`` runs ``chl_sb`` with ``SB_ENTRIES`` = 8 and ``SB_COALESCE`` = 0. A commit needs four free entries and a merge four older entries, so a merge needs at least nine entries. ``sb_order_coal1`` and ``sb_order_cover`` therefore run with ``SB_ENTRIES`` = 9 and ``SB_COALESCE`` = 1, where the buffer also wraps at a size that is not a power of two. At the reduced size of 4 nothing can merge, and a cover run at 8 entries reached no merge. A commit is taken with at most five entries in the buffer at 9 entries, so only the fifth entry can take a merge, and the proof never meets two entries that both have four older ones. Which of two such entries takes the merge rests on the open bits, which are asserted against the expected entries for every entry.

The assumptions are the port rules of :doc:`interface`. For ``chl_alloc`` they come from Dispatch, Commit and ROB head, Flush request and flush, and Encodings: slot 1 only with slot 0, slot 0 older than slot 1, every op of a group younger than every live op, no dispatch in a flush cycle, at most two commits of each kind and no more than the queue holds, no flush older than a committing op, and every live ROB position and the flush position within 256 positions of the oldest live op. The harness keeps the valid bits, ROB positions and mask rows as :doc:`architecture` (Ages and snapshot masks, Flush) says the LQ and the SQ keep them, and forms the kill vectors from the ROB positions. The proof therefore covers ``chl_alloc`` and not the entry logic of ``chl_lq`` and ``chl_sq``, which the checkers watch in simulation. For ``chl_sb`` they come from Commit and ROB head, L1D store lanes and Coalescing: at most two SQ ops a commit, committed ops of kinds 1 to 6, committed stores of 1, 2, 4 or 8 bytes whose range is split exactly when it leaves the line, ``l1st1_ready`` only with ``l1st0_ready``, and no commit in the first two cycles after reset, before an op can have been allocated. The SQ head window is free in every cycle, and the ops that commit in cycle N are those that the window of cycle N-1 holds past the commits of cycles N-2 and N-1, which is the window contract of :doc:`architecture` (Commit and store buffer). An image taken from any other cycle's window would therefore fail. COALESCE_DISABLE and both lane readies are free in every cycle, and the load searches, which change no state, are held idle.

The induction is helped by asserted invariants on internal state, which are proved with the properties: for ``chl_alloc`` the index outputs against the tails and the pointer ranges, for ``chl_sb`` the entries, open bits, head pointer, tail pointer and count against the expected entries, the staged head images against the ops they were taken from, and the registered commit count. The harness also asserts that the entries held since the previous cycle never outnumber the expected entries. The expected entries of the store buffer harness sit in a circular buffer of their own that wraps at ``SB_ENTRIES``. For each one the harness records whether an LR, SC, AMO or fence has committed after it and whether a later doubleword of the same address has taken a new entry. Entries drain in the order they were written, so an entry that no later write has superseded is the youngest entry of its doubleword, as the rule of :doc:`interface` (Coalescing) requires. The open bit of every valid entry must be set exactly when neither has happened.

Flush requests, progress and atomics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each harness in ``dv/formal`` instantiates its unit with ``LQ_ENTRIES`` = 8, ``SQ_ENTRIES`` = 4, ``SB_ENTRIES`` = 4 and ``MDP_ENTRIES`` = 64, holds ``rst_n`` low in the first cycle only, and drives every other input freely within the rules listed below. Each task is one ``.sby`` file, run by ``make formal`` with ``dv/formal`` as the working folder. The times in the table are those of the run of ``make formal`` given under Formal proofs above. A task ending in ``_cover`` runs the cover statements of the harness of the same name and passes only when every one is reached, which shows that the antecedents of its properties occur.

.. list-table::
   :header-rows: 1

   * - Property
     - Task
     - Engine
     - Result
     - Time
   * - a store address transferred in cycle N for a live store, SC or AMO, with no fault, naturally aligned when it is an SC or AMO, and not killed by a flush in N, is in A1 in N+1 with its SQ index, ROB position, line, byte range and split flag, and with its second line and end when it is split. A1 is valid in no other cycle, so an op killed by a flush in the cycle of its transfer, an LR and an op with a fault or a misaligned SC or AMO never reach A1
     - ``sq_a1``
     - smtbmc bitwuzla
     - proved, k-induction of depth 5
     - 2 s
   * - a store address in A1 that overlaps a younger load which has passed S1 makes that load a store-load candidate in A2, unless in A2 the load waits, leaves for a wait known before the L1D response, or forwarded from a store at least as young as this one
     - ``lq_search``
     - smtbmc bitwuzla
     - proved, k-induction of depth 3
     - 6 s
   * - a store-load candidate of the A2 filter that no flush of its own cycle kills is requested in A3: ``fr_valid`` is high and ``fr_rob`` is its position or an older one
     - ``replay_flush``
     - smtbmc bitwuzla
     - proved, k-induction of depth 2
     - 12 s
   * - the request of each cycle is at or older than every candidate of any cause of the cycle before that survived that cycle's flush, so the held request is never younger than a pending candidate
     - ``replay_flush``
     - smtbmc bitwuzla
     - proved, k-induction of depth 2
     - (same task)
   * - a held request that no flush cancels stays valid at the same or an older position
     - ``replay_flush``
     - smtbmc bitwuzla
     - proved, k-induction of depth 2
     - (same task)
   * - every store-load, load-load and acquire candidate of ``chl_lq`` is a valid entry within the 256 positions from ``rob_head``, is killed exactly when a flush is at or older than it, and is older than every candidate placed after it counting from the LQ head
     - ``lq_candidates``
     - smtbmc bitwuzla
     - proved, k-induction of depth 2
     - 45 s
   * - a load that is ready in four cycles in a row, none of them with a flush or a bounce, is picked in one of them
     - ``replay_progress``
     - smtbmc yices
     - proved, k-induction of depth 3
     - 2 s
   * - the atomic port never raises a request while one is outstanding (from its transfer up to and including its response), nor in the cycle after a response
     - ``atomic_port``
     - smtbmc yices
     - proved, k-induction of depth 4
     - 1 s
   * - an SC or AMO request is raised only in the cycle after the op was the SQ head at ``rob_head`` with the store buffer empty and no flush
     - ``atomic_port``
     - smtbmc yices
     - proved, k-induction of depth 4
     - (same task)
   * - mutant m15 changes no output of ``chl_lq`` except ``lq_wait_arg`` and ``lq_link_mask``, and these two agree for every entry that waits with a kind other than WAIT_NONE
     - ``lq_m15_equiv``
     - smtbmc bitwuzla
     - proved, k-induction of depth 2
     - 62 s
   * - ``chl_replay`` fed with those two vectors from either copy gives equal outputs
     - ``replay_m15_equiv``
     - smtbmc bitwuzla
     - proved, k-induction of depth 2
     - 4 s
   * - covers of the harnesses above
     - ``lq_search_cover``, ``replay_flush_cover``, ``replay_progress_cover``, ``atomic_port_cover``, ``lq_m15_equiv_cover``
     - smtbmc yices (``lq_m15_equiv_cover`` smtbmc bitwuzla)
     - every cover reached within depth 5, 5, 5, 5 and 4
     - 8 s, 5 s, 2 s, 3 s and 31 s
   * - covers of the A0 to A1 harness: a store within one line, split stores within a page and across pages, an SC, an AMO, A1 valid in two cycles in a row, a transfer beside a flush that spares its op, a transfer dropped by a flush that kills its op, a store in A1 killed by a flush in that cycle, and transfers of an LR, of an op with a fault and of a misaligned atomic op
     - ``sq_a1_cover``
     - smtbmc yices
     - every cover reached within depth 4
     - 3 s
   * - covers of the candidate harness: a store-load candidate that is not at the LQ head, two store-load candidates next to each other after the head has moved, a load-load candidate killed by a flush, a load-load candidate of pipe 1 with the queue full, and an acquire candidate beside a flush that spares it
     - ``lq_candidates_cover``
     - smtbmc yices
     - every cover reached within depth 5
     - 14 s

The A0 to A1 harness drives ``chl_sq`` and keeps its own record of the ROB position, kind and size of each entry, taken from the allocation inputs. Its rules come from Dispatch, Commit and ROB head, Flush request and flush, and Store address and store data in :doc:`interface`: slot 1 only with slot 0 and on another entry, allocation only of free entries and never in a flush cycle, kinds 1 to 6, commits only of live entries that the flush of the cycle does not kill, and at most one address transfer for each live store, LR, SC or AMO, which may name an op that the flush of the same cycle kills. ROB positions, ``sa_fault``, ``sa_ppn2``, the store data, the load searches and the atomic results are free. The harness derives the expected A1 contents from the address and the op's size without the queue's logic. The last byte is the address plus the size less one, and the op is split when that byte lies in another line. The first half then ends at byte 63, and the second line is the line of the last byte, or ``sa_ppn2`` with the last byte's line bits within the page when the last byte lies in another page. The second line and end are compared only for a split op, because the A1 search reads them only then. Helper invariants equate the valid bits, ROB positions, kinds and sizes of the entries with the harness's record.

A flush in cycle N that kills the op of a store address transferred in N drops the transfer, as :doc:`interface` (Flush request and flush) requires, and A1 is not valid in N+1. A flush in N+1 does not clear A1. A store killed in N+1 is still in A1 in that cycle (``sq_a1_cover`` reaches this case), but every load it could find is younger and killed by the same flush, so ``lq_search`` makes no candidate of it.

The search harness drives ``chl_lq`` with free inputs and reads the recorded halves, mask row and forward source of each entry. The flush-request harness drives ``chl_replay`` with the candidate vectors, ROB positions and kill vector that ``chl_lq`` would present. Its inputs follow three rules. Every candidate position, ``fl_rob`` of a flush and a held ``fr_rob`` lie within the 256 positions from ``rob_head``, because the core never has more instructions in flight. Candidates are in program order counting from the LQ head, because entries are allocated in order. A candidate is killed exactly when a flush is at or older than it. The three proofs chain to the three-cycle flush request of the requirements. ``sq_a1`` puts a store address transferred in cycle N into A1 in N+1 with the line and byte range of the transfer. ``lq_search`` leaves its A1 inputs free, so it holds for whatever A1 carries, and gives the candidate in A2 in N+2 for each younger overlapping load that has passed S1 and is not dropped by the A2 filter. ``replay_flush`` then gives ``fr_valid`` in N+3 with ``fr_rob`` at or older than that load, unless a flush in N+1 or N+2 kills the load. The links are proved one unit at a time and meet at the ports of ``chl_lsq``, which holds no logic. ``lq_candidates`` proves of ``chl_lq`` the rules that ``replay_flush`` takes for its candidate inputs. The rule on a held ``fr_rob`` is one of the ROB, which commits nothing at or younger than ``fr_rob`` while the request is valid, and is not a property of ``chl_lq``. What remains outside the proofs is listed in :doc:`known_issues`. A line-crossing load whose first pass was in S1 in N is held to A3 and is not covered by ``lq_search``, but its candidate in A3 is covered by ``replay_flush`` like any other. The chain from A1 to A3 is also asserted in simulation (``a_flush_a3`` in the LQ checker).

The candidate harness drives ``chl_lq`` under the rules of Dispatch, Commit and ROB head, and Flush request and flush in :doc:`interface`, and leaves the load pipes, the store address stage, the coherence port and the acquire check free. It keeps its own record of the LQ head, the number of entries and the ROB position of each entry, taken from the allocation, commit and flush inputs. One or two entries are allocated at the tail, slot 1 only with slot 0, never in a flush cycle and never beyond the size of the queue. Each allocated load is younger than every live load, and slot 1 is younger than slot 0. Up to two entries are committed from the head, never more than the queue holds and never one that the flush of the cycle kills. Every live position, every allocated position and ``fl_rob`` of a flush lie within the 256 positions from ``rob_head``, which is free in every cycle. The properties are asserted for all three kinds of candidate together, and the order is asserted for every pair of entries. Helper invariants equate the valid bits and ROB positions of the entries with the record, keep the record in ROB order from its head, and tie the searched and marked bits and the load-load candidates to valid entries. The record's head stands for the ``alloc_lq_head`` that ``chl_replay`` receives. ``alloc_queues`` proves that the valid LQ entries of ``chl_alloc`` run from its head to its tail and that its commit vectors name the oldest live entries, which is how the record moves, but the two are not joined in one proof. The search and candidate harnesses share the declarations and the instance of ``chl_lq`` (``dv/formal/lq_harness.vh``), and the m15 harness shares their input declarations (``dv/formal/lq_inputs.vh``).

The LQ checker asserts the same rules in every test with the ``alloc_lq_head`` and ``rob_head`` of ``chl_lsq`` (``a_cand_live``, ``a_cand_in_flight``, ``a_cand_kill`` and ``a_cand_order``). ``a_cand_order`` compares each candidate with the nearest older candidate counting from the head, to avoid a check for each pair of the 96 entries. Together with ``a_cand_in_flight`` this gives the order of every pair. A run in which ``a_cand_order`` was changed to fire on every candidate after the first failed in ``latency_flush_request`` 1, so that test reaches two candidates in one cycle.

The progress bound is ``LQ_ENTRIES`` / 2 = 4 cycles. The progress harness treats ``lq_waiting`` as the ready vector and gives the LQ and load pipe behaviour as rules: a picked load does not wait in the four cycles after its pick, unless its pick is bounced in the next cycle, when it may wait again from the cycle after the bounce. Each pipe bounces at most every other cycle, and only a pick of the cycle before. The LQ head moves forward only and never past a load that waits or is in the pipe. A ready load is passed over only when two older loads are picked, and no older load can be picked twice within four cycles without a bounce, so the seven older entries fill at most seven of the eight picks in four cycles. The bound is tight (the cover of three cycles passed over is reached). A bounce lets an older load be picked again two cycles later, which lengthens the wait of a younger one, and a flush cycle makes no pick. Neither is bounded by the harness. The bound holds only while ``LQ_ENTRIES`` / 2 is at most five cycles, the earliest return of a picked load. At the full and reduced sizes the rules allow ten older loads that keep replaying to take every pick, so no fixed bound follows from them there. The oldest ready load is always picked (``a_oldest`` in the replay checker).

The atomic harness assumes only that a response comes for a request transferred in an earlier cycle and not yet answered.

Mutant m15 resets the wait argument to all ones instead of zero. It is not equivalent at the ports of ``chl_lq`` alone: ``lq_wait_arg`` differs for every entry from the first cycle after reset until the entry first waits on an S3 result, and ``lq_link_mask`` differs once an entry is allocated with a mask in which bit 0 and bit ``SQ_ENTRIES`` - 1 differ. In ``chl_lsq`` only ``chl_replay`` reads these two vectors, and it reads them only for an entry that waits with a kind other than WAIT_NONE, where the two tasks prove them equal and the outputs of ``chl_replay`` identical. The LQ and replay pair is therefore equivalent with and without the fault for every input sequence from reset, and no test at the ports of ``chl_lsq`` can tell them apart. The faulty copy is made at run time by ``mutant_copy.sh`` from the old and new text of the row. The registers without a reset are assumed to power up alike in both copies.

The same properties run in every test of both simulators as concurrent assertions: ``a_fr_covers`` and ``a_pick_within`` in the replay checker, ``a_arg_written`` in the LQ checker, and ``request_after_response`` and ``sc_amo_at_head`` beside ``one_in_flight`` in the atomic checker. The A0 to A1 properties are ``a1_from_transfer``, ``a1_second_half_from_transfer``, ``a1_only_after_transfer`` and ``a1_drops_killed`` in the SQ checker. ``a_pick_within`` ends a run at a flush or when a load is picked again within ``LQ_ENTRIES`` / 2 cycles, which keeps it valid at every size.

L1 data cache proofs
~~~~~~~~~~~~~~~~~~~~

The cache's tasks run at the small size (``L1D_SETS`` = 4, ``L1D_WAYS`` = 2, ``L1D_MSHRS`` = 4, ``L1D_WB_ENTRIES`` = 1). ``mshr_rules`` drives ``chl_l1d_mshr`` with free load misses, ownership requests, acquire readies, fills and writeback entries, and compares it every cycle with a reference of the entries written from the allocation and merge rules of :doc:`interface`. Its GrantAcks are taken in the cycle of their fill, so no id waits for one there. ``store_lanes`` drives ``chl_l1d_store`` with the LSQ's lane rules as assumptions, free MSHR answers, and models of the tags and of the maintenance pipeline from MA to M2 with its same-set rule.

.. list-table::
   :header-rows: 1

   * - Property
     - Task
     - Engine
     - Result
   * - no two busy MSHRs hold one line, every allocated entry is offered on the acquire channel exactly once and freed only after one fill, an entry to send is in the acquire register within three cycles while ``acq_ready`` is high, and every answer to a load miss or an ownership request is the one the rules give
     - ``mshr_rules``
     - smtbmc, Bitwuzla
     - proved, k-induction at depth 3
   * - a store lane writes only a set and way that the tags hold in E or M in that cycle and never a set with a maintenance operation in M0 or M1, lane 1 transfers only with lane 0, every payload is transferred exactly once and in order, and a lane-0 payload on an exclusive line transfers by the cycle after its first cycle on lane 0 while the maintenance pipeline is empty
     - ``store_lanes``
     - smtbmc, Bitwuzla
     - proved, k-induction at depth 6
   * - reachability of merges, two allocations in one cycle, error records taken again, acquires held behind a writeback, and of lane transfers, drops and the move of lane 1 to lane 0
     - ``mshr_rules_cover``, ``store_lanes_cover``
     - smtbmc, Yices
     - covered at depth 8 and 6

The same rules run in every cache test as concurrent assertions of the MSHR and store-lane checkers.

Measurements
------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Line printed
   * - load-to-use on an L1D hit
     - ``latency_hit``
     - ``latency: l1-hit N cycles``
   * - load-to-use on a full forward
     - ``latency_forward``
     - ``latency: full-forward N cycles``
   * - issue after store data
     - ``latency_data_wake``
     - ``latency: store-data issue N cycles``, with S1 and writeback counted from the data cycle M
   * - issue of several linked loads
     - ``latency_contended``
     - ``latency: contended wake``, S1 and writeback cycle of each load after the data
   * - line-crossing load
     - ``latency_line_crossing``
     - ``latency: line-crossing N cycles``
   * - flush request after a store address (target 2)
     - ``latency_flush_request``
     - ``flush request: N cycles after the store address``, one line for each round
   * - throughput (target 3)
     - ``throughput``
     - ``throughput: P% of two-load, one-store slots``
   * - violations of the aliasing loop (target 4)
     - ``mdp_loop``
     - ``target 4: N violations in M iterations after the first 1000``
   * - violations of the same loop without prediction
     - ``mdp_loop``
     - ``target 4, no prediction``, with the number of violations in the 2,000 iterations after the first 1,000
   * - latency under random traffic
     - every test
     - ``stats:`` lines with the loads checked at 4 cycles and the histogram of address-to-writeback cycles

Cover points
------------

Cover points are ``cover property`` statements of the bound checkers. Each point in the tables below must be hit at least once over the top-level list. ``make coverage`` reads their hit counts from the coverage files of the Verilator runs and fails, naming the point, when one is missing or has no hit. The points of the test plan are unlabelled properties of the port checker and are found by a piece of their text (``dv/coverage/cover_points.txt``). The points of the design review cases and of the corner cases of the requirements are labelled properties of ``chl_lsq_cover.sv``, which holds one module for each unit it looks into (``chl_lsq``, ``chl_lq``, ``chl_replay``, ``chl_ldpipe``, ``chl_sq`` and ``chl_mdp``), each bound into that unit.

.. list-table:: Cover points of the test plan (port checker)
   :header-rows: 1

   * - Point
     - Condition
   * - ``two_writebacks``
     - writebacks on both pipes in one cycle
   * - ``two_completions``
     - completions on both ports in one cycle
   * - ``two_lane_drain``
     - both store lanes taken in one cycle
   * - ``lane1_held_lane0_taken``
     - lane 0 taken while lane 1 is valid and held
   * - ``both_lanes_lane0_held``
     - both lanes valid while lane 0 is held
   * - ``pipe1_refused_beside_pipe0``
     - an L1D request of pipe 1 refused while pipe 0 requests
   * - ``dispatch_after_flush``
     - a group taken in the cycle after a flush
   * - ``commit_in_flush_cycle``
     - a commit taken in a flush cycle
   * - ``commit_two_loads_two_sq_ops``
     - a commit of two loads and two SQ ops
   * - ``full_dispatch_group``
     - a group of two loads and two SQ ops taken
   * - ``two_load_addresses``
     - load addresses taken on both ports in one cycle
   * - ``load_address_refused``
     - a load address on ``la0`` refused
   * - ``dispatch_refused``
     - a group offered while ``dp_ready`` is low
   * - ``commit_refused``
     - a commit offered while ``cm_ready`` is low
   * - ``fill_beside_load_response``
     - a fill in the cycle of a load response
   * - ``invalidation``
     - a coherence transfer (invalidation or eviction)
   * - ``flush_request_store_load``
     - a flush request of cause 0
   * - ``flush_request_load_load``
     - a flush request of cause 1
   * - ``flush_request_acquire``
     - a flush request of cause 2, the acquire request of the plan
   * - ``request_replaced_by_older``
     - a held request replaced by an older load
   * - ``flush_as_request_rises``
     - a flush at or older than the request in the cycle ``fr_valid`` rises
   * - ``flush_of_every_entry``
     - a flush that removes every entry of a non-empty queue
   * - ``atomic_request_held``
     - an atomic request held by the L1D
   * - ``sc_failure``
     - an SC answered as failed
   * - ``atomic_error_answer``
     - an atomic answered with an error
   * - ``flush_with_atomic_held``
     - a flush while an atomic request is held

The design review cases that can be seen as a condition of one cycle, or of two cycles in a row, have a point each. The dispatch in a flush cycle and the flush of an SC or AMO at the ROB head are forbidden by the interface, so the port checker asserts them instead. The S1 path length is a timing figure. The store buffer's drain rate is the plan's ``two_lane_drain``, and the store-buffering litmus with ``fence w,r`` of the later review is the first review's case seen from the L1D contract, so both share ``c_acquire_fence_w_r``.

.. list-table:: Cover points of the design review cases (``chl_lsq_cover.sv``)
   :header-rows: 1

   * - Point
     - Unit
     - Condition
     - Review case
   * - ``c_load_alloc_at_store_commit``
     - ``chl_lsq``
     - a load allocated in a cycle in which an SQ op commits
     - commit in the allocation cycle
   * - ``c_resolve_past_sq_forward``
     - ``chl_lq``
     - a store-load candidate whose forward source is an older store in the SQ
     - forward source compared by ROB position
   * - ``c_resolve_past_sb_forward``
     - ``chl_lq``
     - a store-load candidate that forwarded from the store buffer
     - forward source compared by ROB position
   * - ``c_data_in_s1``, ``c_data_in_s2``, ``c_data_in_s3``
     - ``chl_lsq``
     - the data of the store that a load selected, or is about to wait on, transferred in the load's S1, S2 or S3 cycle
     - wake-up before the wait is recorded
   * - ``c_miss_fill_at_s1``, ``c_miss_fill_at_s2``, ``c_miss_fill_at_s3``
     - ``chl_ldpipe``
     - a miss answered in S3 whose MSHR was filled in the load's S1, S2 or S3 cycle
     - wake-up before the wait is recorded
   * - ``c_no_mshr_fill_at_s1``, ``c_no_mshr_fill_at_s2``, ``c_no_mshr_fill_at_s3``
     - ``chl_ldpipe``
     - a no-MSHR miss answered in S3 with a fill in the load's S1, S2 or S3 cycle
     - wake-up before the wait is recorded
   * - ``c_load_load_forwarded``
     - ``chl_lq``
     - a load-load candidate whose data was forwarded
     - forwarded loads are marked
   * - ``c_acquire_fence_w_r``
     - ``chl_lsq``
     - an acquire candidate raised by a FENCE with R in its successor set and no R in its predecessor set
     - store-buffering litmus (both reviews)
   * - ``c_split_first_line_resolve``
     - ``chl_lq``
     - the reverse search finds a line-crossing load through its first line only
     - split load keeps both halves
   * - ``c_split_second_pass``
     - ``chl_lsq``
     - the second pass of a line-crossing load in S1
     - line-crossing load in 5 cycles
   * - ``c_data_wakes_three``
     - ``chl_replay``
     - three or more loads linked to one store woken by its data transfer
     - third linked load
   * - ``c_fill_wakes_three``
     - ``chl_replay``
     - three or more waiting loads woken by one fill
     - older loads woken by a fill
   * - ``c_predicted_at_first_search``
     - ``chl_mdp``
     - a predicted load held by a store in an S1 two cycles after its allocation
     - predictor answer before S2
   * - ``c_lookup_in_write_buffer``
     - ``chl_mdp``
     - a lookup answered from the training write buffer
     - training needs the current sets
   * - ``c_page_cross_remapped``
     - ``chl_ldpipe``
     - a page-crossing load address whose ``ppn2`` is not the next page
     - page-crossing access
   * - ``c_sc_remote_write``
     - ``chl_lsq``
     - a coherence transfer of the line of an SC whose request is valid
     - SC against a remote write
   * - ``c_pred_set_store_younger``
     - ``chl_mdp``
     - a predicted load in S1 while a store of its set without an address is outside its mask
     - stale store-set entry
   * - ``c_data_wait_ends_by_commit``
     - ``chl_replay``
     - a data wait made ready by the load's cleared mask bit while the entry has no data
     - SQ index reused under a data link
   * - ``c_acquire_plain_lr``
     - ``chl_lsq``
     - an acquire candidate raised by an LR without aq
     - LR and a younger load of the same address
   * - ``c_group_store_before_load``
     - ``chl_lsq``
     - a load allocated behind an older SQ op of its own group
     - mask split at the load's own SQ position
   * - ``c_group_store_before_load_wrap``
     - ``chl_lsq``
     - the same, with the load's own SQ position past the index wrap
     - mask split at the load's own SQ position
   * - ``c_flush_at_training``
     - ``chl_lsq``
     - a flush in the cycle of a training, and a group taken in the next cycle
     - lookup in the cycle after the training
   * - ``c_training_two_writes_left``
     - ``chl_mdp``
     - a training kept with two writes left in the buffer after the drain
     - occupancy rule of the write buffer
   * - ``c_training_dropped``
     - ``chl_mdp``
     - a training dropped because the buffer has no room
     - occupancy rule of the write buffer
   * - ``c_train_disabled_load``
     - ``chl_mdp``
     - a training for a load that has a set and was allocated with MDP_DISABLE set
     - training with MDP_DISABLE
   * - ``c_late_candidate_raised``
     - ``chl_replay``
     - a flush request raised from a candidate held to A3
     - line-crossing load meets a store address in S1

.. list-table:: Cover points of corner cases of the requirements (``chl_lsq_cover.sv``)
   :header-rows: 1

   * - Point
     - Unit
     - Condition
   * - ``c_flush_kills_waited_store``
     - ``chl_lsq``
     - a flush that kills a store whose data a waiting load is linked to
   * - ``c_load_spans_two_stores``
     - ``chl_sq``
     - a load in S1 that shares bytes with two or more older stores inside its line, none of which holds all of it
   * - ``c_flush_across_rob_wrap``
     - ``chl_lq``
     - a flush whose ROB position has the other wrap bit than a live load, so the kill compare crosses the wrap
   * - ``c_store_addr_at_load_s1``
     - ``chl_lsq``
     - a store address taken in the S1 cycle of a younger load of the same doubleword
   * - ``c_invalidation_between_loads``
     - ``chl_lq``
     - a load-load check in S2 that finds a younger performed load marked by an invalidation (not an eviction)

The cache's points are the labelled cover properties of its bound checkers (``dv/checkers/chl_l1d_*_chk.sv``), and of the cache testbench (``dv/cache``) where it has them, listed in ``dv/coverage/cover_points_l1d.txt``. Each must be hit at least once over the cache's list. A label that two checkers use is listed under a name of its own, with the label after the word ``label`` (``c_ldpipe_back_to_back`` and ``c_mshr_back_to_back``).

The ``stats:`` lines of each test count exceptions, flushes (at the oldest op and on request), invalidations, L1D refusals, no-MSHR misses, L1D errors, two-lane drains, held lane 1 cycles, double writebacks, flush requests of each cause, remote writes and remote loads, store buffer merges and refused merges, and COALESCE_DISABLE as the test wrote it at the start. The collisions of the design review are also reached by their directed tests, each of which checks that its planned cycle was met.

Coverage
--------

``make coverage`` measures line and branch coverage of each block over the Verilator runs of its own list, and the hits of its cover points. It reads what ``make test`` left, so each list runs once, and it fails when a coverage file is missing or older than a file of ``rtl/`` or the list. Every Verilator test binary is built with ``--coverage-line --coverage-user``, and each run writes ``coverage.dat`` into its own run folder. Every shipped build contributes through the test lines whose flags choose it, and the runs of the unit testbenches are not read.

.. list-table:: Blocks of ``make coverage``
   :header-rows: 1

   * - Block
     - Units
     - Runs read
     - Cover points and exclusions
     - Output
   * - ``lsq``
     - the files of ``rtl/chl_lsq.f``
     - ``dv/tests/tests.txt`` in ``build/test/verilator/tb``
     - ``cover_points.txt``, ``exclusions.txt``
     - ``build/coverage``
   * - ``l1d``
     - the files of ``rtl/chl_l1d.f``
     - ``dv/cache/tests.txt`` in ``build/test/verilator/tb_cache``
     - ``cover_points_l1d.txt``, ``exclusions_l1d.txt``
     - ``build/coverage_l1d``

Every file of ``rtl/`` must stand in the RTL list of a block. The RAM wrapper ``chl_ram_1r1w.v`` stands in both and is counted in each block from that block's own runs. ``make coverage`` runs ``dv/coverage/coverage.pl --block lsq`` and then ``--block l1d``, and fails when either fails. ``--list`` takes another test list, for a run by hand on a few tests.

``dv/coverage/coverage.pl`` merges the coverage files of the list's runs with ``verilator_coverage``, sums the points of each source location over instances and builds, and reads the lcov report written from the sum. Verilator places its line and branch points on procedural code and on the arms of conditional operators, so a file of wires and instances alone has none. ``chl_lsq.v`` and ``chl_l1d.v`` are such files and are listed without figures. The script fails for any other file of the block that the report does not name. A line is covered when any point on it was reached. A point that shares its line with another point is counted as a branch: the ``if`` and ``else`` arms, which are placed on the line of the ``if``, the arms of conditional operators, and a ``case`` arm beside a conditional operator. A point alone on its line, such as an ``else if`` arm or a ``case`` arm, is counted as a line point only, and the ``block`` records of the report, which repeat the line points, are not counted. A point counts in the builds that elaborate it, so a generate branch is measured by the builds that take it. A generate branch that no shipped build takes has no points and is not counted (the unsupported-shape stop of the RAM wrapper). Only ``rtl/*.v`` and ``rtl/include/*.vh`` are counted, and the testbench, the checkers and the RAM macro model are not.

.. list-table:: Coverage targets and checks
   :header-rows: 1

   * - Check
     - Rule
   * - line coverage
     - at least 90% of the lines of the block's units, after exclusions
   * - branch coverage
     - at least 90% of the branch arms of the block's units, after exclusions
   * - coverage files
     - every test line of the list has a ``coverage.dat`` in its Verilator run folder. A line marked ``known`` whose run stopped before writing one is named in the output and not counted
   * - report
     - the merged report names every file of the block's RTL list and no other ``rtl/*.v`` file, every file of ``rtl/`` is in the RTL list of a block, and every record of the report, the RTL lists and the coverage files is parsed
   * - exclusions
     - every exclusion matches the text on its line and at least one point, and no excluded point was reached
   * - cover points
     - the block's points file names each point once, and every point of it is found in the coverage files and hit at least once

Any failure fails the target, so a missing file, report or record never reads as zero or as a pass. The script prints the figures of each unit and of the block as a whole, and writes the uncovered lines and branches and the runs that hit each cover point into the block's output folder.

Exclusions
~~~~~~~~~~

Every exclusion stands in the block's exclusion file (``dv/coverage/exclusions.txt`` for the LSQ, ``dv/coverage/exclusions_l1d.txt`` for the cache) with the text of its line and the reason the point cannot be reached, and the script applies them. An exclusion of the RAM wrapper applies only to the block whose file holds it. The RTL holds no coverage pragmas. Reachable logic is never excluded: a line or branch that is left uncovered is reached by a new test or removed from the RTL, and only logic that no input sequence reaches is excluded.

Neither file holds an exclusion. The LSQ's list of tests reaches every line and branch point of its shipped builds.

Figures
~~~~~~~

The LSQ figures below were measured by ``make coverage`` over the Verilator runs of the top-level list in every shipped build, in a run of ``.ci/run`` on a clean clone. A line is one of Verilator's line points, which mark the statements of procedural code, so the counts are smaller than the numbers of source lines.

.. list-table:: Line and branch coverage of the LSQ
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``chl_alloc.v``
     - 101 of 101
     - 34 of 34
   * - ``chl_atomic.v``
     - 47 of 47
     - 29 of 29
   * - ``chl_ldpipe.v``
     - 252 of 252
     - 85 of 85
   * - ``chl_lq.v``
     - 172 of 172
     - 89 of 89
   * - ``chl_mdp.v``
     - 156 of 156
     - 77 of 77
   * - ``chl_pick_oldest.v``
     - 5 of 5
     - none
   * - ``chl_ram_1r1w.v``
     - 14 of 14
     - 8 of 8
   * - ``chl_regs.v``
     - 34 of 34
     - 20 of 20
   * - ``chl_replay.v``
     - 60 of 60
     - 19 of 19
   * - ``chl_sb.v``
     - 151 of 151
     - 62 of 62
   * - ``chl_sq.v``
     - 141 of 141
     - 51 of 51
   * - ``chl_sq_search.v``
     - 28 of 28
     - 2 of 2
   * - ``include/chl_age.vh``
     - 3 of 3
     - 2 of 2
   * - ``chl_lsq.v``
     - no points (wires and instances only)
     - no points
   * - ``chl_lsq`` as a whole
     - 1,164 of 1,164 (100%)
     - 478 of 478 (100%)

Every one of the 63 cover points was hit. The fewest hits were those of ``c_data_wakes_three`` (3, in 3 runs), ``c_sc_remote_write`` (6, in 1 run), ``c_late_candidate_raised`` (6, in 4 runs), ``atomic_error_answer`` (8, in 4 runs) and ``flush_with_atomic_held`` (10, in 4 runs). The target writes the hits of every point and the runs that reached it to ``build/coverage/cover_points.txt``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each row is a one-line fault in a unit of ``rtl/``, with the test that must catch it and, for an accepted survivor, the reason. ``make mutants`` runs ``dv/mutants/run.sh``, which applies each fault to a copy of ``rtl/``, builds the copy in the simulator (``MUTANT_SIM=verilator`` builds it in Verilator) and runs the row's test there in the testbench of the unit's block. The faulty line is found by its old text, nearest to the line number of the row. Every test that the rows name also runs on the unchanged design, where it must pass.

.. list-table:: Outcome of a row
   :header-rows: 1

   * - Run
     - Outcome
   * - the test fails on a check, an assertion or the testbench's cycle watchdog
     - killed
   * - the test passes, or runs past the wall-clock limit (300 s)
     - survived
   * - the copy does not build, or the old text is gone
     - neither, and the target fails until the row is mended

A survivor gets a new test or is proved equivalent, and at most two rows of each block carry a waiver. A row leaves the table only when its fault does not build or its line is gone. The table is committed before any run, and a later draw only adds rows.

``dv/mutants/units.txt`` gives each unit the test that its faults run against, whether they run in CI, and its block. A file belongs to the longest unit that its name starts with (``chl_sq_search.v`` to ``chl_sq``). The block chooses the testbench, and the test line of the block's faster build is taken where the list has one.

.. list-table:: Blocks of ``make mutants``
   :header-rows: 1

   * - Block
     - File list
     - Top
     - Test list
     - Build preferred
     - Draw count
   * - ``lsq``
     - ``dv/tb.f``
     - ``tb``
     - ``dv/tests/tests.txt``
     - ``reduced``
     - 30
   * - ``l1d``
     - ``dv/cache/cache.f``
     - ``tb_cache``
     - ``dv/cache/tests.txt``
     - ``small``
     - 16

``dv/mutants/draw.sh --block BLOCK COUNT`` adds rows until the block holds COUNT faults (the draw count above when none is given), half of them in control logic (a condition, or an assignment in an ``always`` block to a register named as state, valid, pointer, count or the like). The lines and operators are drawn by ``shuf`` from the block's units only, with a random source keyed by the block (``chl_lsq mutants`` or ``chl_l1d mutants``), so a block's draw is repeatable and does not change the other's. The block is ``lsq`` when none is given. The cache's test of each unit is a short directed test, so its rows take seconds in the simulator. Both scripts take ``--table FILE`` for a copy of the table.

Readings of the specification
-----------------------------

The testbench takes these readings where the specification leaves room.

- An address generation fault outranks an L1D error.
- A store whose address faulted still receives its data, and its completion does not wait for it.
- Writebacks and completions output in a flush cycle are dropped when they name a killed op and checked when they name a surviving one.
- CTRL bits 31 to 3 are written as 0 and not checked.
- A store address transferred in cycle A is known from cycle A+1, so a load that waits only for it is ready by A+2 and written back by A+7.
- The ROB may answer a flush request in the cycle in which ``fr_valid`` rises.
- The two passes of a line-crossing load are in consecutive cycles on its pipe, including after a reissue, so a load written back in cycle W searched its first half in W-4 and its second half in W-3.
- A line-crossing load touching an error line in either half completes with cause 5, and a crossing access with an address generation fault is written back 4 cycles after its address at the earliest.
- The load-load check works on lines, so two loads of different doublewords of one line are ordered as well.
- The search of a load in S1 in the cycle after an SC or AMO commits can still find that op, so an overlapping load whose address came in the commit cycle may replay instead of writing back in 4 cycles.
- LOADS and STORES count only loads and stores, not LR, SC, AMOs or fences.
- A predicted load whose store address is transferred in cycle A is picked in A+1 or A+2, so it writes back in A+6 or A+7.
- A store-load request that an older one replaces still counts as a violation of the load it named.
- A line-crossing load takes the CONSERVATIVE of the S1 of its first half for both halves, because it enters S1 then.
- A store is due for completion in the later of N+3 and M+2 for its address in cycle N and its data in cycle M, or in N+3 when its address faulted, and the completions due go out in the first cycle they can, two a cycle and oldest first.

Tests that fail, and weaknesses of the tests, are listed in :doc:`known_issues`.

Protocol model cases
--------------------

Each failing trace of the protocol models (:doc:`protocol_model`) is a directed test, and the table names it.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - a store, a ``fence rw,rw`` and a load of the same address, the load forwarded before the store drained and another hart's write afterwards
     - ``model_fence_forward``
   * - an LR and a younger load of the same address, the line written by another hart in between
     - ``model_lr_load``
   * - a flush at the position of an AMO with aq that is at the ROB head
     - ``model_amo_head_flush`` and the port checker
   * - an SC accepted by the L1D while another hart writes the reserved line
     - ``model_sc_remote``
   * - a load in the same dispatch group as an older store, with an older store of the same line in the SQ
     - ``review_group_split``
   * - a stale store-set entry that names an SQ index reused by a younger store
     - ``mdp_stale_index``
   * - a fence check in the cycle in which an invalidation mark is written
     - ``model_fence_mark``
   * - a drain and an invalidation of the same line in one cycle, followed by a fence
     - ``model_drain_invalidate``
