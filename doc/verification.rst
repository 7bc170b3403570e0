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
     - builds the program, dispatches groups of up to two loads and two SQ ops in program order, commits up to two loads and two SQ ops a cycle after their results, flushes, answers flush requests, and checks every transfer it sees
   * - Address generation
     - ``tb_agu``
     - ``la0``, ``la1``, ``sa``, ``sd``
     - sends each load address on either port and each store address and data independently, each a chosen number of cycles after dispatch, holding valid until the transfer
   * - L1D
     - ``tb_l1d``
     - L1D load ports, fill, store lanes, atomic port
     - answers load requests exactly two cycles after acceptance, keeps the memory image and the presence of each line, and applies drained stores
   * - Coherence source
     - ``tb_coh``
     - ``coh``
     - invalidates or evicts random lines of the program, never a line with a miss outstanding
   * - Register port
     - ``tb`` (tasks)
     - ``reg``
     - reads and writes registers between clock edges
   * - Port checker
     - ``chl_lsq_port_chk``
     - none
     - bound into ``chl_lsq``, holds a shadow of both queues built from the port transfers and asserts the port rules

The models share their state through the package ``tb_pkg``. Monitors sample at the rising edge of ``clk`` and drivers change their inputs at the falling edge, so a value sampled at an edge is the value of the cycle that edge ends. ``tb_pkg::cyc`` numbers the cycles. Reset is asserted between edges and released one time unit after a rising edge, as the output of a reset synchronizer would be. Each test seeds the random generator once from ``+SEED`` with ``$urandom(seed)``.

Programs
~~~~~~~~

A program is a list of loads and stores in program order. Random programs draw the kind, the size (byte to doubleword), the sign and a line from a pool of 3 to 16 lines. Pool lines come in groups that differ only in bit 49, or in one random bit between 10 and 48, of the line address, so a compare of part of the address would forward wrongly. Accesses are naturally aligned unless a test asks for accesses misaligned inside a line or crossing a line. Store data is a full 64-bit register value, and only its low bytes are stored. The fields of the op word that a load or store does not use (aq, rl, fence sets, AMO function, and the sign bit of a store) are random. ROB positions advance by one or, in 30% of ops, by one to three more, which stands for other instructions between memory ops. At most 256 positions are in flight. PCs come from a pool of 64.

Two small pools of lines are kept apart. Error lines, on which every L1D access reports an error, are only read. A forward from a store would hide the error, so the expected outcome of a load from an error line is always cause 5. A non-aliasing program takes a new line for every op.

Reference model
~~~~~~~~~~~~~~~

The reference model is a memory image written in program order at commit. When a store commits its bytes enter the image, and the doublewords it touches (one or two) join the list of expected drains. When a load commits, its written-back value must equal the bytes of the image at its address, sign- or zero-extended as its op says. After a reset the image is copied from the L1D model, because stores still in the store buffer are lost.

An op that completes with an exception is not committed. When it reaches the ROB head its cause is checked and the ROB flushes from its position. The expected cause is the injected one for an address generation fault, 4 or 6 for a line-crossing access, and 5 for a load from an error line, in that order of priority. The op then leaves the program and the younger ops are dispatched again.

Random flushes pick any dispatched op younger than the ops committing in that cycle, the oldest unretired op in a quarter of them, and sometimes a position between two memory ops. After the flush the younger ops are either dispatched again or replaced by new random ops. A flush request (``fr_valid``) is answered by a flush at ``fr_rob`` one to four cycles later, and no op at or younger than ``fr_rob`` is committed meanwhile.

Checks
------

.. list-table:: Scoreboard checks
   :header-rows: 1

   * - Check
     - Rule
   * - load value
     - equal to the reference image at commit
   * - exception
     - present exactly when expected, with the expected cause
   * - writeback
     - names a live load by LQ index and ROB position, once per dispatch, no earlier than 4 cycles after its address, never before the address
   * - completion
     - names a live store, once per dispatch, after its address, after its data unless it takes an exception at its address, with data 0 when it has no exception
   * - drain stream
     - each lane transfer equals the next expected doubleword (address, mask and masked data), lane 1 only with lane 0, no doubleword earlier than the second cycle after its commit, and none left over
   * - memory
     - at the end of a program the L1D image equals the reference image
   * - fixed latency
     - a load inside one line, with no address fault, whose older stores all had their addresses by its address cycle N, is written back on its own pipe in N+4 when either no older store or store buffer entry overlaps it and its L1D request in N+1 was accepted and hit, or the youngest overlapping older store covers it and had its data by N+1 (in the SQ), or the youngest overlapping store buffer entry covers it
   * - S1 request
     - such a load without an overlapping store makes an L1D request of its own address and size in N+1
   * - conservative mode
     - no store-load flush request for a load that entered S1 after CONSERVATIVE was written
   * - counters
     - LOADS and STORES equal the loads and stores committed since reset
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
     - ``dp_ready`` high exactly when two LQ and two SQ entries are free, with LQ entries freed by commit or flush counted from the next cycle and SQ entries freed by commit from the second cycle
   * - addresses and data
     - a load address only for a live entry without one, a store address only for a live store, SC, AMO or LR without one, store data only for a live store, SC or AMO without it
   * - results
     - writebacks for live loads not yet written back, one load on one pipe. Completions for live SQ ops not yet completed, after the address and the data (the address alone for a completion with an exception), no earlier than 3 cycles after the address and, without an exception, 2 after the data, and the older on ``cpl0``
   * - flush request
     - ``fr_rob`` names a live load. The request stays until a flush at or older than ``fr_rob``, and moves only to an older load
   * - core rules
     - commits only of loads written back and SQ ops completed (stores without exception), no flush at or older than a committing op, no flush of an SC or AMO at the ROB head that did not complete with an exception
   * - store buffer
     - with coalescing off, committed doublewords never exceed ``SB_ENTRIES``, and ``cm_ready`` is low when fewer than four entries are free
   * - L1D load ports
     - a response exactly two cycles after each accepted request and at no other time (a property of the L1D model)
   * - store lanes
     - lane 0 keeps valid and payload until taken. Lane 1 keeps them while lane 0 is not taken, and its entry moves to lane 0 when lane 0 is taken alone. Lane 1 valid and taken only with lane 0
   * - atomic port
     - valid and payload held until taken. The L1D model fails the test on any atomic request, since no atomic op is dispatched
   * - registers
     - read data in the cycle after each read and at no other time

Tests
-----

Every test resets the unit, writes CTRL with CONSERVATIVE and COALESCE_DISABLE set (the register test first checks the reset values), runs, waits until every op has committed and every store has drained, and then runs the end checks above. ``regs`` skips the counter check because it writes the counters.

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
   * - ``throughput``
     - 100,000 naturally aligned, non-aliasing ops, two loads and one store in each group of three, all L1D accesses hitting. Prints the share of two-load, one-store address slots used between the first and the last address transfer, and checks at least 95%
   * - ``review_commit_snapshot``
     - a store commits in the cycle a load is allocated, the SQ tail comes round to that store's entry, and a younger store of the same address lands in it, with its data (round 1) and without it (round 2). The load must return the committed value and must not wait for the younger store
   * - ``review_wake_data_s1`` to ``_s3``
     - store data arrives in the S1, S2 or S3 cycle of a load linked to it. The load must complete, and with data in S1 it must forward in 4 cycles
   * - ``review_wake_fill_s1`` to ``_s3``
     - the fill of a miss arrives in the S1, S2 or S3 cycle of a second load waiting for the same tag, and of a load waiting for any MSHR. Both must complete
   * - ``review_link_reuse``
     - a load linked to store data is queued behind up to 24 older loads woken by the same data while the store commits and its SQ entry goes to a younger store without data. The load must complete with the committed value
   * - ``review_group_split``
     - the SQ tail is at 10 and SQ 9 holds an older store of x=1. One group holds a store of x=2 and a younger load of x, which must return 2. A second round does the same across the SQ wrap
   * - ``flush_then_dispatch``
     - 30 flushes at the oldest, the youngest and random positions of a running program, with a group offered in the next cycle. When ``dp_ready`` is high then, the flushed op must be allocated again in that cycle
   * - ``drain_two_lanes``
     - a store buffer filled while the lanes are held drains two entries in one cycle, and lane 1 is held for one cycle while lane 0 is taken
   * - ``fill_wake_many``
     - six loads wait for one fill. All must complete, the two oldest with S1 no later than 3 cycles after the fill, oldest first
   * - ``meet_data_in_s2``
     - store data arrives in the S2 cycle of a linked load (cycle N). The wait is recorded at the end of S3, so the reissue must be in S1 in N+4 and written back in N+7
   * - ``conservative_wait``
     - a load on each pipe in turn is placed behind older stores whose addresses are held: a store of another line, a store that covers the load, and two stores whose addresses arrive one at a time, the older last. Up to the last older address transfer (cycle A) the load makes at most one L1D request and does not write back, and it writes back between A+4 and A+7. REPLAY_ADDR must be exactly 1 higher and REPLAY_BANK unchanged, read during the wait and after the load commits. At the end REPLAY_DATA, REPLAY_MISS and REPLAY_OVERLAP must also be unchanged, and FORWARDS 1 higher when the store covers the load. Two more rounds transfer the covering store's address in the load's S1 cycle, and the load must wait for it and then forward
   * - ``rob_wrap``
     - a group whose ROB positions cross 511 to 0, and another crossing 255 to 256, holding older and younger stores and loads of two addresses, then flushes at the wrapped position and before it, then 1,500 random ops starting at position 500
   * - ``line_crossing_exception``
     - loads and stores that cross a line complete with cause 4 or 6, make no L1D request and drain nothing, among misaligned accesses inside a line that must succeed
   * - ``exceptions``
     - address generation faults on loads and stores with various causes, and loads of error lines (present and absent), which complete with cause 5
   * - ``regs``
     - reset values, BUILD, writes and reads of CTRL, MDP_CLEAR and every counter, unmapped offsets, then LOADS, STORES and FORWARDS after five forwarded loads, LOADS wrapping from 0xFFFF_FFFF, and one replay of each kind (REPLAY_MISS, REPLAY_ADDR, REPLAY_DATA and REPLAY_BANK exactly 1, REPLAY_OVERLAP 1 or 2), with both flush counters 0
   * - ``reset_traffic``
     - three times, reset asserted at a random point of a cycle in the middle of random traffic with misses, flushes and invalidations. In the first cycle after reset a dispatch group, an invalidation and a register read are offered and must be taken, and a new program runs to its end checks

.. list-table:: Random tests
   :header-rows: 1

   * - Test
     - Program
   * - ``rand_basic``
     - 3,000 ops, random idle cycles on the dispatch, address, data and commit ports, store lane backpressure, misses with 1 to 8 MSHRs and fills 3 to 60 cycles late, bank refusals, no flushes or faults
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

Each random test also draws its load share, idle rates, address and data delays, MSHR count, fill latency and backpressure from the seed. The list runs the random tests on several seeds, ``smoke``, ``rand_inline`` and ``rand_mixed`` from random initial state (flag ``randinit``), and a set of random and directed tests in the reduced build (flag ``reduced``), where ``review_group_split`` uses SQ 2 for the tail.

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
   * - throughput
     - ``throughput``
     - ``throughput: P% of two-load, one-store slots``
   * - latency under random traffic
     - every test
     - ``stats:`` lines with the loads checked at 4 cycles and the histogram of address-to-writeback cycles

Cover points
------------

The port checker covers two writebacks in one cycle, two completions in one cycle, a two-lane drain, lane 1 held while lane 0 is taken, a pipe 1 refusal while pipe 0 requests, a dispatch taken in the cycle after a flush, a commit in a flush cycle, a commit of two loads and two SQ ops, a full dispatch group, both load addresses in one cycle, a load address refused, a dispatch refused, a commit refused, a fill beside a load response, and an invalidation. The ``stats:`` lines of each test count exceptions, flushes (at the oldest op and on request), invalidations, L1D refusals, no-MSHR misses, L1D errors, two-lane drains, held lane 1 cycles and double writebacks. The collisions of the design review are reached by their directed tests, each of which checks that its planned cycle was met.

Readings of the specification
-----------------------------

The testbench takes these readings where the specification leaves room.

- An address generation fault outranks a line crossing, which outranks an L1D error.
- A store whose address faulted still receives its data, and its completion does not wait for it.
- Writebacks and completions output in a flush cycle are dropped when they name a killed op and checked when they name a surviving one.
- CTRL bits 31 to 3 are written as 0 and not checked.
- A store address transferred in cycle A is known from cycle A+1, so a load that waits only for it is ready by A+2 and written back by A+7.

Known issues among the tests
----------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``reset_traffic``
     - passes its own checks, but on some seeds in the simulator the load pipe checker's response-timing assertion compares with a request accepted before a reset in the middle of traffic, whose response the reset L1D does not send, so the run ends with an error

Not built yet
-------------

These tests belong to parts that are not built and stand here as the plan for them.

.. list-table::
   :header-rows: 1

   * - Feature
     - Planned tests
   * - speculative loads and the reverse search
     - random programs with CONSERVATIVE = 0 and late store addresses, the flush request within 3 cycles of a resolving store address (target 2), a store resolving in the same cycle as the S1 of a younger load of its address, and the forward-source case of the design review (a load forwards from X, X commits, an older store Y to the same address resolves)
   * - invalidation marking and load-load order
     - the design review case of a forwarded younger load and a remote write, the ``fence w,r`` store-buffering litmus on two harts driven by the coherence source, same-address loads with remote writes of rising versions
   * - predictor
     - the aliasing loop of target 4, a predicted load with its address in the cycle after dispatch, dispatch right after training, MDP_CLEAR and PRED_WAIT
   * - LR, SC, AMOs and fences
     - the atomic port model with reservations, SC failing after an invalidation, AMO and SC at the ROB head with the flush rule, LR acquire, fences with every predecessor and successor set
   * - coalescing
     - a drain check that accepts merged entries, random programs with COALESCE_DISABLE = 0
   * - line-crossing accesses
     - two-pass loads written back in 5 cycles, the 8-byte load at line offset 60 of the design review, page-crossing accesses with a different ``ppn2``
   * - control changes
     - a CTRL write in the middle of traffic, which applies to loads entering S1 after it

Protocol model cases
--------------------

Each failing trace of the protocol models (:doc:`protocol_model`) is a directed test. The cases that need LR, SC, AMOs or fences wait for those parts, and the table names the test that covers each case today.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - a store, a ``fence rw,rw`` and a load of the same address, the load forwarded before the store drained and another hart's write afterwards
     - planned with fences
   * - an LR and a younger load of the same address, the line written by another hart in between
     - planned with atomics
   * - a flush at the position of an AMO with aq that is at the ROB head
     - planned with atomics (checker)
   * - an SC accepted by the L1D while another hart writes the reserved line
     - planned with atomics
   * - a load in the same dispatch group as an older store, with an older store of the same line in the SQ
     - ``review_group_split``
   * - a stale store-set entry that names an SQ index reused by a younger store
     - planned with the predictor
   * - a fence check in the cycle in which an invalidation mark is written
     - planned with fences
   * - a drain and an invalidation of the same line in one cycle, followed by a fence
     - planned with fences
