Microarchitecture
=================

``chl_lsq`` holds the loads and stores of the core between dispatch and retirement, lets loads run ahead of older stores whose addresses are unknown, and catches every wrong guess. The mechanisms follow "LSQ memory disambiguation" (reference article), sections on address and data readiness, age masks, the store queue search, predictor-guided speculation, the reverse load queue search and recovery.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Holds
     - Does
   * - Allocation and age
     - ``chl_alloc``
     - LQ and SQ head and tail pointers
     - allocates up to two LQ and two SQ entries a cycle, builds each load's snapshot mask, advances the heads on commit and rolls the tails back on a flush
   * - Store queue
     - ``chl_sq``
     - 64 entries of op, ROB position, line address, byte range, address-ready, data, data-ready, exception, a copy of the six entries from the head
     - store address and data ports, the search by both load pipes, the youngest-older select, the completion port, the head op for the atomic unit
   * - Load pipe
     - ``chl_ldpipe`` (two)
     - stage registers S1 to S4
     - SQ and store buffer search beside the L1D access, forwarding, alignment, outcome, writeback
   * - Load queue
     - ``chl_lq``
     - 96 entries of ROB position, op, address, byte range, snapshot mask and own SQ position, state, forward source, wait condition
     - entry state for the pipes and the replay unit, the flush kill vector
   * - Replay
     - ``chl_replay``
     - flush request register
     - readiness of every waiting load, the oldest-first reissue of two loads a cycle, the flush request and the predictor's training
   * - Commit and store buffer
     - ``chl_sb``
     - 16 doubleword entries of address, data, byte mask and open bit, the staged images of the two head entries
     - retires up to two SQ ops a cycle into the buffer, merges stores of one doubleword, and drains it in order through two L1D store lanes
   * - Atomics and fences
     - ``chl_atomic``
     - the op in execution, its request and result
     - executes LR, SC, AMOs, FENCE and FENCE.TSO at the head of both queues through the L1D atomic port, signals acquire ops to the load queue
   * - Memory dependence predictor
     - ``chl_mdp``
     - store-set table of ``MDP_ENTRIES`` entries in four replicas, their valid bits, a four-entry write buffer, the set and PC index of every LQ and SQ entry, the clear counter
     - lookup at allocation, the predicted-wait check of both load pipes, training, periodic clear
   * - RAM wrapper
     - ``chl_ram_1r1w``
     - one read and one write port
     - maps an array over 4,096 bits to the register-file macro and builds smaller ones from flops
   * - Registers
     - ``chl_regs``
     - control and counters
     - the register block
   * - Oldest-first picker
     - ``chl_pick_oldest``
     -
     - the first and second requests counting circularly from a head index

The top ``chl_lsq`` holds no logic. The shared constants are in ``rtl/include/chl_defs.vh`` and the age compare in ``rtl/include/chl_age.vh``.

Ages and snapshot masks
-----------------------

The LQ and the SQ are circular and in program order, so age inside one queue follows from the head pointer. Between the queues age comes from ROB positions. Each load carries a snapshot mask with one bit for each SQ entry. At allocation it holds the circular range from the SQ head up to the load's own SQ position, which is the SQ tail plus the number of SQ ops in the load's dispatch group that are older by ROB position. When an SQ op commits its column is cleared in every row, including a row written in the same cycle. The LQ applies that clear one cycle later on the read side of each row, so a row as read never holds a committed op. A set bit therefore always names a live SQ op older than the load, which a checker asserts in every test.

The load also keeps its own SQ position. The load pipe splits the mask there into older entries below the position and older entries at or above it, which are the ones from before the SQ index wrapped. The youngest older store is then the highest set bit of the lower part or, when that part is empty, the highest set bit of the upper part. Splitting at the load's own position rather than at the allocation cycle's tail matters when a store of the same group is older than the load.

Load pipe
---------

A load enters S0 from its address port or as a reissue from the LQ. A reissue has priority, and the port of that pipe is not ready in that cycle, because the replay unit decides the reissue one cycle ahead. In S0 the LQ entry is read for the ROB position, op, mask and own SQ position, and the split mask is formed.

S1 holds only the search. Every SQ entry compares its line address and byte range with the load and is qualified by the load's mask and its own address-ready bit, and the two leading-one detectors select the youngest older match as a one-hot vector. The store buffer is searched in parallel and selects its youngest overlapping entry. An older SQ op without an address is flagged. The L1D request goes out from the S1 registers, and the address and byte range are recorded in the LQ entry at the end of S1.

S2 reads the selected entry through the one-hot vector and decides whether the load forwards or waits. A store selected in S1 keeps its data until S2 has read it, because an SQ entry is not allocated again until two cycles after it commits and a buffer entry is not reused until two cycles after it drains. The forward source is recorded in the LQ as the store's ROB position or as the store buffer.

S3 takes the L1D response, chooses forwarded or cache data, aligns and extends it, and writes the outcome into the LQ entry. S4 drives the writeback. The outcome table is in :doc:`interface`.

Waits and reissue
-----------------

A load that cannot complete records a wait condition in its LQ entry. Every condition is a level on current state, so a wake-up cannot pass before the wait is recorded:

.. list-table::
   :header-rows: 1

   * - Wait
     - Ready when
   * - bank conflict
     - at once
   * - store data of SQ entry k
     - k has its data, or the load's mask bit k is clear (k has committed), or k's data is transferred in this cycle
   * - commit of SQ entry k
     - the load's mask bit k is clear
   * - drain of buffer entry j
     - j holds no undrained store
   * - older store addresses
     - every SQ entry in the load's mask has its address
   * - fill of MSHR tag t
     - a fill of t has been seen since the wait was recorded
   * - any fill
     - any fill has been seen since the wait was recorded

A fill is an event, so the load pipe compares the fills of the load's S1, S2 and S3 cycles with the tag of a miss, and a load whose fill has already arrived records no wait. From the cycle after S3 the LQ entry holds the wait, and the replay unit keeps a fill-seen bit for each waiting entry until the entry is picked. The bit is needed because one fill can wake more loads than the two that are picked in its cycle.

Each cycle the replay unit picks the two oldest ready loads, counting from the LQ head, and sends the oldest to pipe 0. The pick uses the events of the same cycle, so a load waiting for store data that is transferred in cycle M is read in M+1 and is in S1 in M+2. The LQ entries take the two picks as one-hot vectors, so that the path from the store data port to the entry state holds no index encoder and decoder. Pipe 0 always carries the oldest ready load and wins L1D bank conflicts, so the oldest load cannot starve. No pick is made in a flush cycle.

Speculation and the reverse search
----------------------------------

With CTRL.CONSERVATIVE at 0 a load ignores older stores whose addresses are unknown, and the store address pipe catches every wrong guess:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - A0
     - N
     - store address transfer. The SQ entry's address and byte range are written at the end of the cycle, and the A1 registers are loaded
   * - A1
     - N+1
     - reverse search of the LQ: loads younger than the store (its column of the snapshot masks) that have searched and whose halves overlap either half of the store
   * - A2
     - N+2
     - drop loads that wait to reissue, and loads whose forward source is a store at least as young as this one, both read from registers. The replay unit picks the oldest remaining load
   * - A3
     - N+3
     - flush request output, and the earliest store completion

A load's searched flag is set when its S1 is recorded and cleared when it enters a wait or is killed. A load in S1 in cycle N did not see the new address, and its record at the end of N makes it visible to A1 in N+1. A load in S1 in N+1 or later sees the address itself. The forward source is recorded at the end of S2 as a ROB position, so a store that has already committed is still compared correctly. A line-crossing load whose first pass was in S1 in cycle N records its forward source one cycle later than other loads, so its candidate is held to A3, where the source is compared with the store's ROB position, and its flush request goes out in N+4. A held candidate is dropped when its entry is killed or committed before A3, because the entry can be allocated again by then.

The filter reads only registers, because the L1D response arrives too late in the cycle to pass through the filter and the pick. A wait decided before that response (in S2, on a store or on older store addresses, or by the first half of a line-crossing load) is known from the S3 registers and removes the load. A load that S3 sends to a wait on the L1D response in the cycle of its filter stays a candidate and is flushed, although its reissue would have searched again. This costs a refetch and never a wrong value.

The replay unit holds one flush request. A new candidate replaces it when it is older, and a flush at or older than the held position cancels it. The request has four sources: the store-load candidates of A2 and A3, the load-load candidates of the two pipes and the acquire candidates. A load that is a candidate of several kinds is requested as store-load before load-load before acquire. The compares of every entry with the held position and the flush position are made beside the pick, so the picked one-hot vector meets them in an AND-OR and otherwise only selects ``fr_rob``. A flush that cancels the held request does not stop a surviving candidate of the same cycle from raising a new one.

Every store-load request that is raised or replaces the held one also trains the predictor. In the cycle in which the request is first output, ``rp_train_valid`` is high for one cycle with the load's LQ index (``rp_train_lq_idx``) and the SQ index of the store whose address found it (``rp_train_sq_idx``). A candidate killed by a flush in its own cycle raises no request and trains nothing.

Coherence ordering
------------------

An invalidation or eviction transferred in cycle N is registered and, in N+1, marks every searched LQ entry on that line, in either half. A load in S2 compares its line with every younger entry of the LQ that is searched and marked, and the oldest match becomes a load-load candidate in the next cycle. Forwarded loads are marked like the others, because an older load of the same address may still read the new value from the L1D.

The atomic unit reports an acquire op (a FENCE with R in its successor set, FENCE.TSO, any LR, or an SC or AMO with aq) that is about to complete with a one-cycle pulse in cycle C on ``at_acq_valid`` and its ROB position on ``at_acq_rob``. The LQ registers both, and in C+1 every marked entry younger than the op is an acquire candidate. The marks read in C+1 include those that an invalidation transferred in C-1 wrote at the end of C. The replay unit writes the request at the end of C+1, so ``fr_valid`` is output in C+2, and the atomic unit completes the op no earlier than C+2. The request is counted in FLUSH_ORDER.

Line-crossing accesses
----------------------

A load that crosses a line runs two passes on its own pipe in consecutive cycles, the first half in S0 in cycle N and the second in N+1, and writes back in N+5. The second line is the next line of the page, or line 0 of the page ``ppn2`` when the access crosses a page. The address port of that pipe is not ready in N+1. A reissue picked for the same S0 cycle is refused (bounced) and returns to the LQ as ready, because the picker cannot see the port's transfer in time. Each pass searches with its own half, and the halves merge in S3 of the second pass. When either half must wait, the whole load waits and both passes run again. A line-crossing store keeps one SQ entry with both halves and a split flag. The search matches either half, a load never forwards from it, and the store buffer receives one entry for each doubleword.

Predictor
---------

``chl_mdp`` follows store sets, as in "LSQ memory disambiguation" (reference article), section on predictor-guided speculation. The store-set table (SSIT) maps the PC index from the allocation unit to an 8-bit set ID. Four lookups a cycle (two loads and two SQ ops) each have their own replica of the table behind ``chl_ram_1r1w``, and every replica receives the same writes. The valid bits are kept in flops beside the replicas, so the periodic clear takes one cycle.

.. list-table:: Lookup
   :header-rows: 1

   * - Cycle
     - Work
   * - D
     - the PC indices of the allocated slots address the replicas and the valid bits, and are compared with the write that drains in D
   * - D+1
     - the registered indices are compared with every write in the buffer. The youngest buffered write of the same index gives the slot its set, then the write drained in D, then the read data. The set, its valid bit and the PC index are written into the LQ or SQ entry at the end of the cycle

The buffer of D+1 holds every write that has not reached the table, including the two of a training taken in D, so a lookup sees the training whose request was output in D-1. The write drained in D is the only one that the compare in D+1 cannot see, and the read of its row in D is not defined by the macro, which is why D compares it. The compares in D+1 start from registers and run beside the macro read.

The load keeps a predicted bit, which is the valid bit of its lookup unless CTRL.MDP_DISABLE was set in cycle D. The load keeps its set either way, because training reads it. Among SQ ops only stores, SC and AMOs keep a valid set. The earliest S0 of a load is in D+1, so the answer is always there by the load's first S1.

The last-fetched-store table of the reference design is replaced by these per-entry sets. In S0 the predictor reads the set and the predicted bit of the load through the LQ index of the stage and registers them, and in S1 it compares the set with the set of every SQ entry. The answer of a load can be written at the end of its first S0, so an answer written into the entry at the end of S0 is registered in place of the read, and S1 works with exactly what the entry holds in S1. A store holds the load when it has the same set, its bit is set in the mask that the load carries down the pipe, and its address is not ready. These are the stores that the search in the same cycle treats as unknown, so an address that the search misses always holds a predicted load of its set. The hold vector and its part below the load's own SQ position are registered, and S2 picks the youngest holding store with the same two leading-one detectors as the youngest-older select. The load pipe gives the predicted wait priority over the search result, after the fault and the conservative wait. A predicted wait is decided in S2 and is therefore among the waits that S3 knows before the L1D response, so a predicted load that waits in the cycle of a store's A2 filter leaves the reverse-search candidates instead of being flushed.

A stale mask bit in the pipe names a store that has committed after the S0 read. Such a store has its address, and its SQ entry is not allocated again before the load leaves S2, so it never holds the load. The wait condition in the replay unit uses the LQ entry's link bit, which is the current mask bit of the waited store, so a store that commits or whose index is reused releases the load.

Training takes the LQ and SQ indices of the violation that the replay unit picks, one cycle after the pick, and reads the PC indices and sets that the two entries were given at allocation. Both PC indices are then written with one set. The replicas have one write port, so the two writes go through a four-entry write buffer that drains one entry a cycle. A training needs two free places after the drain of its cycle and is dropped otherwise. A deeper buffer would not give a simpler drop rule, because trainings can come in every cycle and the backlog of a burst carries across single idle cycles.

The clear counter counts cycles up to MDP_CLEAR and then clears every valid bit. A drain in the cycle of the clear sets its bit again, so every write that drains in or after the cycle of the clear survives it.

With ``MDP_EN`` at 0 the top leaves ``chl_mdp`` out and ties the predicted wait of both pipes to 0.

The training indices are registered one-hot, which keeps their decode off the path from the LQ and SQ set reads into the write buffer. ``make synth`` at full size times the predictor's own paths as a group of their own (see Timing).

RAM wrapper
-----------

``chl_ram_1r1w`` has one read port, whose data is valid in the cycle after the address, and one write port with a write enable for each byte (``wmask``, one bit for every started byte of the width). An array of 4,096 bits or less is built from flops. A larger one is mapped to the 128-by-64 register-file macro of the ASAP7 platform in one of two ways. A narrow array packs as many entries into a 64-bit row as fit, each written through its own slice of the bit mask. A 64-bit array whose depth is a multiple of 128 is split over several macros by its upper address bits, with the byte enables widened into the bit mask, and the read data is taken from the macro that the registered upper address bits name. The predictor's full-size table (1,024 entries of 8 bits) fills one macro, and each bank of the full-size L1 data cache (512 doublewords) takes four. The reduced build's table (64 entries) and the small cache's banks use flops. Shapes that fit neither mapping stop the elaboration. The simulation model of the macro is in ``dv/ram`` and returns unknown data for bits written in the cycle of a read of the same row. Synthesis treats the macro as a black box with its Liberty timing.

Commit and store buffer
-----------------------

The ROB commits up to two loads and two SQ ops a cycle. ``cm_ready`` is a register, high while at least four buffer entries are free. A retired store becomes one image for each doubleword it touches, which holds the doubleword address, the data shifted into doubleword position and a byte mask. Each buffer entry holds one image and an open bit.

The images are built a cycle ahead of the commit, from a copy of the SQ head that is registered one more cycle earlier. In every cycle the SQ registers the six entries from its head, which hold the four entries from the head of the next cycle whether zero, one or two SQ ops commit. Store data needs no path of its own into the window. Data transferred in cycle M reaches the entry at the end of M, the store's completion is output in M+2 at the earliest, and the ROB commits it no earlier than M+3, by which time the window has read the entry. The buffer registers the commit count of each cycle, and in the next cycle it uses that count to pick the four window entries from the new head. It builds the images of all four and, at the end of the cycle, registers the images of the two entries that will be at the head in the next cycle, chosen by the number of SQ ops that commit in this cycle. The decode of the head pointer and the 64-entry read therefore end in the window registers, and the image stage starts from registers.

A store completes no earlier than two cycles after its data transfer and three cycles after its address transfer, and it commits only after its completion. The copy used for a commit in cycle N is registered at the end of cycle N-2, so it holds the address and the data from the entry. An op allocated in cycle N-2 or later cannot commit in cycle N either, so a stale copy is never used. The commit cycle holds the merge compare, the allocation and the entry write.

Doublewords that do not merge are written into consecutive entries from the tail, in commit order. A commit writes only free entries and merges only into valid ones, so the valid bit of an entry selects between the two sources ahead of the late write and merge decisions.

With ``SB_COALESCE`` = 1 each of the four staged images is compared with the address of every entry. An entry takes a merge when it is valid and open, is not one of the four entries at the head, and CTRL.COALESCE_DISABLE is 0. The open bit is set when an entry is written, unless an LR, SC, AMO or fence commits after it in the same cycle. It is cleared when such an op commits or when a newer entry of the same doubleword is written. At most one entry of a doubleword is therefore open, and that entry is the youngest, so a merge needs no priority select. The four entries at the head are left out because the lanes reload from them at the end of every cycle, and a merge there would change a waiting lane's payload. The two stores of one cycle are compared only with the entries present at the start of the cycle, which keeps their own compare off the allocation path. When both merge into one entry, the bytes of the younger store are written last. ``SB_COALESCE`` = 0 builds none of this logic. The rules as seen at the ports are in :doc:`interface` (Coalescing).

The buffer drains its head on lane 0 and the next entry on lane 1, in order and exactly once. Lane 1 is valid only while lane 0 is, and its transfer is counted from its own valid and ready. Both lanes reload from the buffer every cycle, which moves the lane 1 entry to lane 0 after a lane 0 transfer alone.

Every buffered store is older than every load in the LQ, so an SQ match always takes precedence over a buffer match. A merge can change an entry between a load's S1 search and its S2 read only with bytes of a store that commits in the S1 cycle. That store is still in the load's SQ mask in S1, so it wins the search when it overlaps the load, and otherwise the bytes the load reads are unchanged.

Atomics and fences
------------------

``chl_atomic`` executes one op at a time, always the SQ head. The SQ drives the op, ROB position, address and data of its head entry to the atomic unit (``sq_head0_*``) and adds ``sq_at_ready``, which is high when the head holds an LR, SC, AMO or fence that has its address and data, has not completed, and took no exception at its address. The atomic unit starts the op when that bit is high, the entry's ROB position equals ``rob_head``, the store buffer is empty where the op needs it, no flush is transferred and the unit is idle. The start decision is one 9-bit compare after the head read, and everything after it runs from registers:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - start
     - H
     - conditions above. The request payload is registered from the head entry
   * - request
     - H+1 on
     - ``l1at_req_valid`` held until the L1D takes it
   * - finish
     - R+1, or H+1 for a fence
     - the response of cycle R is registered as the result: the old value sign-extended from the access size, the SC failure bit, or an access fault. An acquire op pulses ``at_acq_valid`` with its ROB position
   * - hand-over
     - R+2, or H+2
     - ``at_cpl_valid`` to the SQ, which sets the entry's completed bit and registers the result on ``cpl0``
   * - completion
     - R+3, or H+3
     - ``cpl0`` output

The acquire pulse comes two cycles before the completion is output, which is the time the load queue takes to turn a marked younger load into a flush request. An LR, SC or AMO whose address faulted or is misaligned never starts. It completes through the store completion pick like a faulting store, so the exception timing is the same for every SQ op. The SQ head is older than every store, so an atomic result always takes ``cpl0`` and the second store of the pick waits a cycle.

The unit keeps the ROB position of its op and compares it with every flush. A killed op in the finish stage is not handed over. A killed LR keeps its request on the port until it is taken and marks the response to be dropped, and the unit counts as busy until that response, so the port never has two requests outstanding. The ROB never flushes an SC or AMO at its head, so the same logic only ever drops the response of an LR.

The rl bit needs no logic. An op starts only at the ROB head, after every older op has retired, and an LR, SC or AMO also waits until the store buffer has drained the older stores.

An LR gets no range in the SQ and starts no store address pipe, so no load matches it and its address runs no reverse search. An SC or AMO keeps its range like a store: a younger load that selects it reads a kind other than store in S2 and waits for its commit, and its address runs the reverse search like a store address. A committed atomic or fence writes no store buffer entry, because the buffer takes only entries of kind store.

Flush
-----

A flush kills every LQ and SQ entry at or younger than the flush position. The LQ and the SQ form kill vectors from their ROB positions, and the allocation unit moves each tail to the first killed entry counting from the head at the end of the cycle. Every pipe stage compares its own ROB position and drops a killed load, and writes from the pipes to killed entries are ignored. The store buffer holds only retired stores and is never flushed.

Timing
------

At 2.5 ns a stage holds about two 32-bit adds of logic at the slow corner. The critical stages are S1 (address fan-out to 64 SQ and 16 buffer entries, 50-bit compares, range compares, mask and the two leading-one detectors), the reissue pick over 96 entries, the violation pick, the tail rollback after a flush and the commit into the store buffer. ``make synth`` at full size prints the worst path of each group below, in static timing with ideal clocks, wires by fan-out alone and a 50 ps setup margin, before any repair. The constraints place input arrivals 600 ps after the clock edge, and the L1D-facing outputs must be valid 150 ps after the clock edge at their register clock pins, which is the reference for that group's slack:

.. list-table::
   :header-rows: 1

   * - Group
     - Latest path
     - Cells
     - Slack
   * - any path (worst of the design)
     - ``dp_sq1_rob``, ``mask_stored`` bit of an LQ entry
     - 17
     - -21 ps
   * - L1D-facing outputs
     - store lane 0 valid register, ``l1st0_valid``
     - 1
     - +23 ps
   * - commit into the store buffer (latest between registers)
     - store buffer head image register, store buffer mask register
     - 26
     - +30 ps
   * - tail rollback
     - ``fl_rob``, LQ tail register
     - 23
     - +50 ps
   * - into the SQ
     - ``sa_idx``, SQ entry end byte
     - 26
     - +113 ps
   * - into the LQ state
     - ``fl_valid``, LQ entry state
     - 14
     - +180 ps
   * - flush request
     - ``fl_rob``, flush request ROB position register
     - 21
     - +287 ps
   * - reissue pick
     - LQ wait argument, S0 valid register of a reissue on load pipe 1
     - 34
     - +384 ps
   * - wake-up and fill into the LQ state
     - ``sd_valid``, LQ entry state
     - 26
     - +401 ps
   * - SQ completion pick
     - SQ entry op, second completion register
     - 36
     - +408 ps
   * - S1 search and select
     - S1 start byte register of load pipe 0, S2 one-hot select register
     - 33
     - +410 ps
   * - predictor
     - ``look_lq_idx1_l1`` register, ``lp1_set_s1`` register, both in the predictor
     - 20
     - +791 ps

In the same run 191 endpoints fail, with a total negative slack of -3,145 ps. Every one is bit 19 or bit 27 of the ``mask_stored`` register of an LQ entry (96 and 95 endpoints), reached from the input ``dp_sq1_rob``. The static figures leave that port unbuffered, and on the worst path its bit 2 drives 65 pins with a 420 ps transition. The design has 376,620 cells in 53,181 um2, 48,066 of them flops, and four register-file macros, which hold the predictor's tables. It has no latch.

The synthesis estimate of the layout in ``make synth`` buffers the large fan-outs that the static figures leave unbuffered and adds the clock tree. It misses the clock by 36 ps on the output ``l1at_req_size[1]`` of the atomic unit. Counted from the clock edge at the registers, the register and one inverter deliver the output at 150 ps, and the estimate requires it at 114 ps. The estimate's report does not break down the 36 ps by which its requirement falls short of the 150 ps budget. It has +121 ps from the inputs, on a path from ``l1fill_tag`` through two inverters of 105 loads each into the ``la_ready`` register of load pipe 1, and +148 ps between registers, from the S0 second-pass flag of load pipe 1 into its S1 split register.

Synthesis gives the same result for the same RTL, but an edit of one unit has moved paths in others by as much as 334 ps in ``make synth``. In an earlier run a change of the SQ completion request alone took the store buffer commit from +100 ps to -234 ps, and the SQ head mask, reached from ``cm_valid``, to -180 ps. A slack smaller than such a move is therefore not settled until the full size is laid out, which has not been done.

The store buffer prepares every commit from registered state. For one and for two retiring ops it forms the write enables of the entries, the merged data and mask of each entry, the tail index and the entry count, and ``cm_valid`` with ``cm_sq_cnt`` only selects among them at the registers. The store lane ready inputs select in the same way among the counts after zero, one and two drains and their compares with the ready limit. The merge compares read the registered head images. The four oldest entries take no merge, and they are marked in a register that rotates with the head by the number of drains, so the head index is not decoded on the merge path. The latest path runs from a head image register through the merge compares, the allocation of new entries and the write enable of an entry into a mask register. The head image registers drive every entry's compare unbuffered, which is where most of the remaining delay lies.

The SQ completion pick reads the entries at or above the head from a mask register. Because the commits are always the oldest entries, the next mask is the present one with the committed entries cleared. A commit of the last entry wraps the head, and the mask is then set again except for entry 0 when it commits in the same cycle. Neither the head decode nor the commit count is on the path into the mask register or into the completion registers. The store address port forms the last byte and the alignment of the access for every size from the address alone, and the size read from the entry only selects among them.

The link bit of an LQ entry is registered from the entry's held mask row, so the snapshot mask written at allocation does not reach its 64:1 select. A row allocated in the cycle before has no wait yet, and its link bit is stale for that cycle only. The SQ ops that commit in a cycle are cleared from the mask rows a cycle later, on the read side of the rows and of the link bits, and the allocation unit builds each snapshot from the SQ head of the cycle, so the commit reaches no row write. The LQ decodes its entry writes without the kill and the commit, which the state update applies last. The allocation unit takes the first killed entry of the LQ and of the SQ where the kill vector rises, or the head when a full queue is killed, because the killed entries are always the young end of a queue. The checker of the allocation unit asserts this shape of both kill vectors.

The L1D response of S3 has no path to the flush request register, because the A2 and A3 filters read registers only. The store data port reaches the LQ state through the per-entry wake compare and the pick, and the one-hot picks spare it an index encoder and decoder.

L1 data cache
-------------

``chl_l1d`` serves the LSQ's L1D ports and keeps its lines coherent with the L2 through the MESI protocol of :doc:`interface`. The tags stay in flops, because a load must find its hit way in its request cycle to read the data array at the end of it. The data array is eight banks of one doubleword, one per address bits 5:3, each a 1R1W RAM of ``L1D_SETS`` x ``L1D_WAYS`` doublewords with byte write enables. At full size a bank is 512 x 64 bits and the RAM wrapper builds it from four ``fakeregfile_128x64`` macros, whose bit write mask gives the byte enables, so the array is 32 macros.

Cache units
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Holds
     - Does
   * - Tags
     - ``chl_l1d_tags``
     - tag and state of every way, tree pseudo-LRU bits of every set
     - two load lookups and the shared lookup of the maintenance pipeline and the store lanes, state writes, installs, LRU update on hits, writes and installs
   * - Data
     - ``chl_l1d_data``
     - eight banks behind ``chl_ram_1r1w``
     - the load grant and its refusals, read arbitration (maintenance readout, pipe 0, pipe 1), write arbitration (fill, atomic, store lanes)
   * - Load pipes
     - ``chl_l1d_ldpipe`` (two)
     - C2 and C3 registers
     - bank request, lookup, alignment, miss outcome, response
   * - Miss handling
     - ``chl_l1d_mshr``
     - ``L1D_MSHRS`` entries of line, kind, state and age
     - allocation and merging for both load pipes, the store lanes and the atomic unit, the acquire channel in age order, the grant lookup, fill and error events, the hold of acquires behind a writeback of their line
   * - Store lanes
     - ``chl_l1d_store``
     - one lookup result for each lane position
     - lane readiness a cycle ahead, byte-masked writes, E to M, ownership requests, drops on error records
   * - Maintenance pipeline
     - ``chl_l1d_maint``
     - MA to M2 registers, the writeback buffer, the snoop response queue
     - grants, snoops and atomic steps, every tag change other than E to M, coherence notices, the fill port, GrantAcks, writebacks, the LR and grant holds of snoops
   * - Atomics
     - ``chl_l1d_atomic``
     - the request in service, the reservation, the LR hold counter
     - the atomic port, the AMO ALU, SC outcome
   * - Registers
     - ``chl_l1d_regs``
     - LR_HOLD, error log, counters
     - the cache's register block
   * - Top
     - ``chl_l1d``
     - nothing
     - wiring

Signals carry the unit prefix (``tag_``, ``dat_``, ``ld0_``, ``ld1_``, ``st_``, ``ms_``, ``mt_``, ``at_``, ``reg_``) and a stage suffix (``_c1``, ``_c2``, ``_m0``, ``_m1``, ``_m2``). The shared constants are in ``rtl/include/chl_l1d_defs.vh``, which includes the widths and encodings of the memory ports in ``rtl/include/chl_mem.vh`` that the LSQ uses as well.

Cache load pipe
~~~~~~~~~~~~~~~

C1 is the LSQ's S1. The request address gives the set, the tag and the banks of the doublewords that the access touches inside its line. The data unit grants the request unless one of the refusals of :doc:`interface` applies, and every refusal is decided from the two request addresses and from registers: the M1 readout flag, the fill of M2 (which refuses every load), the registered atomic write and the registered store-lane readies with the set and bank of each lane. The lookup compares the tags of the set, and a hit reads its banks at the set and hit way at the end of C1. In C2 the two bank words are selected and the eight bytes at the address are aligned. A miss compares its line with every MSHR in C2 and takes the answer of the miss-handling unit in the same cycle. The response register is written at the end of C2, so the response is output in C3, two cycles after the request.

Maintenance pipeline
~~~~~~~~~~~~~~~~~~~~

Grants, snoops and atomic steps share one pipeline, because each of them reads the state of a set and writes it later. The arbiter takes one operation in a cycle, in turn among the sources that may enter. An operation is held out while M0 or M1 holds an operation of its set, which replaces every bypass: the next operation of a set looks the set up no earlier than the cycle after the one before it has written its state in M1 or installed its line at the end of M2. The cycle of acceptance is MA. Its set is known then, so the registered store-lane readies drop for that set from M0 to the end of M1, and M1 acts on a state that no store changed after M0 looked it up.

M0 looks the set up through the shared port and compares the writeback buffer. M1 writes the state change of a victim or a snooped line, raises the coherence notice from a register set at the end of M0, and reads a dirty line out of all eight banks at the end of the cycle. Every load of such an M1 is refused. For a grant, M2 writes the line into all eight banks, installs the tag with the granted state in the way of a copy present in S or in the victim way, and outputs the fill port and the GrantAck. The MSHR is freed at the end of the next cycle, so a load that looked the old tags up and missed in the cycle before the fill still merges into it. A snoop's readout goes into the response queue in M2. An atomic step reads one bank at the end of M1, the atomic unit computes in the next cycle and writes at its end. A grant is not accepted in the cycle after an atomic step, because its M2 would fall on that write.

Snoops wait behind two holds. After an LR the reserved line is not snooped for LR_HOLD cycles, so that a constrained LR/SC loop succeeds. After a GetM grant the line is not snooped for four cycles, so that the store lane or atomic that asked for it is performed before another hart can take the line away, which would otherwise let two harts take a line from each other without end. The hold alone does not protect the requester, because other operations of the set could use the four cycles and keep its lookup or step out. The arbiter therefore takes nothing in the grant's M2, which leaves M0 free for the store lane's lookup, and nothing of the grant's set in the cycle after except the atomic step that waited on the grant. It also takes no atomic step while a GetM grant is in M0, so that no atomic write lands in the bank of the store lane's ready cycle. The atomic unit flags the fill of its own GetM in M2, and the arbiter registers that flag, so the exemption needs no line compare in front of the pick.

Cache store lanes
~~~~~~~~~~~~~~~~~

The lane readies are registers, because the LSQ reads them late in its cycle and a compare of the lane address with the tags would not fit. The store unit keeps the lookup result (way and state) of each lane position. A payload without a result is looked up through the shared tag port in a cycle that M0 leaves free, one line a cycle, and one lookup serves both lanes when they hold one line. A result is dropped when any tag of its set changes, which covers victims, snoops and installs. When lane 0 is taken alone the lane 1 result moves to lane 0 with its payload. A payload whose line is absent or in S asks the MSHRs for a GetM and is looked up again after the grant.

A result that finds an error record keeps the record's MSHR number, and it ends when that MSHR stops being an error record, because taking a record for a new miss writes no tag. The verdict reads the registered record flags of the MSHRs, so it ends in the cycle after the take. The ready of that cycle was registered on the old verdict and is withdrawn by the fallen flag, so no payload is dropped after the take. Lane 1 is never ready beside a verdict of lane 0, so a withdrawal concerns only the verdict's own lane, and the write strobes and the busy banks that refuse loads stay on the registered readies.

Cache timing budget
~~~~~~~~~~~~~~~~~~~

The LSQ's constraints give the load-port readies 600 ps after the clock edge, so the path from the request address through the bank decode, the set compares with the registered write sets and the pipe-0 bank overlap into ``l1ld{0,1}_req_ready`` holds only a few gates. The C1 path runs from the address through the 8-way tag compare of the set to the read address of the banks, and C2 from the bank read data through the 8:1 byte alignment and the 16-way MSHR compare into the response register. The AMO ALU has its own cycle, because a 64-bit add or compare after the bank read would not fit in M2. The snoop and grant readies depend on their channel's line through the MSHR line mux (grants) and the set compares with M0 and M1, and on registers otherwise.

The constraints are in ``syn/chl_l1d.sdc``. The LSQ drives its L1D ports from registers, and its constraints hold them to 150 ps after the clock at their register clock pins. With 30 ps of wire they reach the cache 180 ps after the clock edge, with a 65 ps transition, and every output that the LSQ reads must be valid 600 ps after the edge, where the LSQ's constraints time its inputs. Every other input is driven by a BUFx2 and every output carries the load of four BUFx2 inputs. The L2 channels and the register port have 600 ps at both ends. ``make synth-l1d`` runs ``make synth`` on the cache at its default size and prints the worst path of each group below, in static timing with ideal clocks, wires by fan-out alone and a 50 ps setup margin, before any repair. The figures are those of the present RTL:

.. list-table::
   :header-rows: 1

   * - Group
     - Latest path
     - Cells
     - Slack
   * - MSHR allocation into the age bits (worst of the design)
     - MSHR error flag, ``ms_older`` register
     - 45
     - -46 ps
   * - load-port ready
     - ``l1ld1_req_addr[0]``, ``l1ld1_req_ready``
     - 11
     - -37 ps
   * - AMO ALU into the array write data
     - AMO memory register, write data pin of a bank macro
     - 41
     - +96 ps
   * - store-lane readies
     - ``gnt_id``, lane 0 ready register
     - 24
     - +293 ps
   * - grant and snoop readies
     - ``gnt_id``, ``snp_ready``
     - 15
     - +340 ps
   * - maintenance arbitration into M0
     - ``gnt_id``, M0 line register
     - 20
     - +464 ps
   * - C1, request address to the bank read address
     - ``l1ld0_req_addr[7]``, read address pin of a bank macro
     - 29
     - +576 ps
   * - C2, MSHR answer into the response
     - MSHR error flag, response status register of pipe 1
     - 23
     - +1,202 ps
   * - C2, bank read data into the response
     - bank macro, response data register of pipe 0
     - 9
     - +1,722 ps

Twelve endpoints fail: ten age bits of the MSHRs, through the allocation of a new miss, and the two load-port readies, one from the request address through the bank decode and the bank overlap of the two pipes, and one from the address register of the atomic unit through the set compare of its write. The cache has 157,187 cells, 30,615 of them flops, and 32 macros, with no latch, in 31,422 um2. The synthesis estimate of the layout misses the clock by 146 ps, on a path from the address register of the atomic unit through the set compare of its write into ``l1ld1_req_ready``. The estimate launches that register at the end of the clock tree and times the port from the ideal clock, so a ready that depends on a registered write set has to settle about 275 ps after the edge at the registers. Runs of RTL that differ in a few gates have moved these paths by up to about 130 ps, so the worst group changes between runs.

Two restructurings were made after the first run, which had -57 ps on the AMO path, +4 ps on the load-port ready and an estimate 124 ps short. The word of a 32-bit AMO is now picked and extended as the read data is taken in M2, so the ALU starts from registers, and a grant's fill refuses every load in its M2 instead of only those of its set. A second run with only those changes had -12 ps on the load-port ready as its worst path. The carry into the next bank is now decoded from the offset and size without an adder. The remaining misses are listed in :doc:`known_issues`. The cache has not been laid out.
