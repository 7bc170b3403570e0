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
     - 64 entries of op, ROB position, line address, byte range, address-ready, data, data-ready, exception
     - store address and data ports, the search by both load pipes, the youngest-older select, the completion port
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
     - readiness of every waiting load, the oldest-first reissue of two loads a cycle, the flush request
   * - Commit and store buffer
     - ``chl_sb``
     - 16 doubleword entries of address, data, byte mask and open bit, the staged images of the two head entries
     - retires up to two SQ ops a cycle into the buffer, merges stores of one doubleword, and drains it in order through two L1D store lanes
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

The LQ and the SQ are circular and in program order, so age inside one queue follows from the head pointer. Between the queues age comes from ROB positions. Each load carries a snapshot mask with one bit for each SQ entry. At allocation it holds the circular range from the SQ head, advanced past the SQ ops that commit in the same cycle, up to the load's own SQ position, which is the SQ tail plus the number of SQ ops in the load's dispatch group that are older by ROB position. When an SQ op commits its column is cleared in every row, and the clear wins over a row written in the same cycle. A set bit therefore always names a live SQ op older than the load, which a checker asserts in every test.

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

Each cycle the replay unit picks the two oldest ready loads, counting from the LQ head, and sends the oldest to pipe 0. The pick uses the events of the same cycle, so a load waiting for store data that is transferred in cycle M is read in M+1 and is in S1 in M+2. Pipe 0 always carries the oldest ready load and wins L1D bank conflicts, so the oldest load cannot starve. No pick is made in a flush cycle.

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
     - drop loads that now wait to reissue, and loads whose forward source is a store at least as young as this one. The replay unit picks the oldest remaining load
   * - A3
     - N+3
     - flush request output, and the earliest store completion

A load's searched flag is set when its S1 is recorded and cleared when it enters a wait or is killed. A load in S1 in cycle N did not see the new address, and its record at the end of N makes it visible to A1 in N+1. A load in S1 in N+1 or later sees the address itself. The forward source is recorded at the end of S2 as a ROB position, so a store that has already committed is still compared correctly. A line-crossing load whose first pass was in S1 in cycle N learns its outcome one cycle later than other loads, so its candidate is held to A3 and its flush request goes out in N+4.

The replay unit holds one flush request. A new candidate replaces it when it is older, and a flush at or older than the held position cancels it. The request has three sources, which are the A2 candidates and the load-load candidates of the two pipes.

Coherence ordering
------------------

An invalidation or eviction transferred in cycle N is registered and, in N+1, marks every searched LQ entry on that line, in either half. A load in S2 compares its line with every younger entry of the LQ that is searched and marked, and the oldest match becomes a load-load candidate in the next cycle. Forwarded loads are marked like the others, because an older load of the same address may still read the new value from the L1D.

Line-crossing accesses
----------------------

A load that crosses a line runs two passes on its own pipe in consecutive cycles, the first half in S0 in cycle N and the second in N+1, and writes back in N+5. The second line is the next line of the page, or line 0 of the page ``ppn2`` when the access crosses a page. The address port of that pipe is not ready in N+1. A reissue picked for the same S0 cycle is refused (bounced) and returns to the LQ as ready, because the picker cannot see the port's transfer in time. Each pass searches with its own half, and the halves merge in S3 of the second pass. When either half must wait, the whole load waits and both passes run again. A line-crossing store keeps one SQ entry with both halves and a split flag. The search matches either half, a load never forwards from it, and the store buffer receives one entry for each doubleword.

Commit and store buffer
-----------------------

The ROB commits up to two loads and two SQ ops a cycle. ``cm_ready`` is a register, high while at least four buffer entries are free. A retired store becomes one image for each doubleword it touches, which holds the doubleword address, the data shifted into doubleword position and a byte mask. Each buffer entry holds one image and an open bit.

The images are built a cycle ahead of the commit. The SQ exports the four entries from its head, and the buffer builds the images of all four in every cycle. At the end of the cycle it registers the images of the two entries that will be at the head in the next cycle, chosen by the number of SQ ops that commit in this cycle. A store has its address and data at least a cycle before its commit, so the registered images are complete, and the SQ read and the shift stay out of the commit cycle. The commit cycle holds the merge compare, the allocation and the entry write.

Doublewords that do not merge are written into consecutive entries from the tail, in commit order. A commit writes only free entries and merges only into valid ones, so the valid bit of an entry selects between the two sources ahead of the late write and merge decisions.

With ``SB_COALESCE`` = 1 each of the four staged images is compared with the address of every entry. An entry takes a merge when it is valid and open, is not one of the four entries at the head, and CTRL.COALESCE_DISABLE is 0. The open bit is set when an entry is written, unless an LR, SC, AMO or fence commits after it in the same cycle. It is cleared when such an op commits or when a newer entry of the same doubleword is written. At most one entry of a doubleword is therefore open, and that entry is the youngest, so a merge needs no priority select. The four entries at the head are left out because the lanes reload from them at the end of every cycle, and a merge there would change a waiting lane's payload. The two stores of one cycle are compared only with the entries present at the start of the cycle, which keeps their own compare off the allocation path. When both merge into one entry, the bytes of the younger store are written last. ``SB_COALESCE`` = 0 builds none of this logic. The rules as seen at the ports are in :doc:`interface` (Coalescing).

The buffer drains its head on lane 0 and the next entry on lane 1, in order and exactly once. Lane 1 is valid only while lane 0 is, and its transfer is counted from its own valid and ready. Both lanes reload from the buffer every cycle, which moves the lane 1 entry to lane 0 after a lane 0 transfer alone.

Every buffered store is older than every load in the LQ, so an SQ match always takes precedence over a buffer match. A merge can change an entry between a load's S1 search and its S2 read only with bytes of a store that commits in the S1 cycle. That store is still in the load's SQ mask in S1, so it wins the search when it overlaps the load, and otherwise the bytes the load reads are unchanged.

Flush
-----

A flush kills every LQ and SQ entry at or younger than the flush position. The LQ and the SQ form kill vectors from their ROB positions, and the allocation unit moves each tail to the first killed entry counting from the head at the end of the cycle. Every pipe stage compares its own ROB position and drops a killed load, and writes from the pipes to killed entries are ignored. The store buffer holds only retired stores and is never flushed.

Timing
------

At 2.5 ns a stage holds about two 32-bit adds of logic at the slow corner. The critical stages are S1 (address fan-out to 64 SQ and 16 buffer entries, 50-bit compares, range compares, mask and the two leading-one detectors), the reissue pick over 96 entries, the reverse search with the violation pick, and the tail rollback after a flush. ``make synth`` at full size reports these worst paths, in static timing with ideal clocks and a 50 ps setup margin:

.. list-table::
   :header-rows: 1

   * - Path
     - From, to
     - Slack
   * - S1 search and select
     - S1 byte range register of a load pipe, S2 one-hot select register
     - +488 ps
   * - reissue pick
     - LQ wait argument, S0 index register of a reissue
     - +601 ps
   * - tail rollback
     - ``fl_rob``, LQ tail register
     - +97 ps
   * - reverse search and violation pick
     - L1D response of S3, flush request register
     - -186 ps
   * - commit into the store buffer
     - staged head image, store buffer mask register (the group includes the SQ head read into the staged images)
     - +57 ps
   * - wake-up into the LQ state
     - ``sd_valid``, LQ entry state
     - -21 ps

The reverse search itself (A1 to A2) has more than 1 ns of slack. The failing path enters the A2 filter late, because a load that S3 sends to a wait in the A2 cycle must not be flushed.
