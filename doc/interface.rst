Interface
=========

``chl_lsq`` has one clock (``clk``) and one active-low asynchronous reset (``rst_n``). Every output is driven from a register, and no input reaches an output through logic alone. A transfer on a valid/ready port happens in the cycle in which valid and ready are both high at the rising edge of ``clk`` that ends it. Cycle numbers below count from that cycle (cycle N), and "output in cycle N+k" means the output is valid during cycle N+k.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LQ_ENTRIES``
     - 96
     - load queue entries
   * - ``SQ_ENTRIES``
     - 64
     - store queue entries (stores, LR, SC, AMOs and fences)
   * - ``SB_ENTRIES``
     - 16
     - committed store buffer entries, one doubleword each
   * - ``MDP_ENTRIES``
     - 1024
     - store-set identifier table entries
   * - ``MDP_EN``
     - 1
     - 1 builds the memory dependence predictor, 0 leaves it out
   * - ``SB_COALESCE``
     - 1
     - 1 builds store buffer coalescing, 0 leaves it out

The reduced build sets ``LQ_ENTRIES`` = 16, ``SQ_ENTRIES`` = 8, ``SB_ENTRIES`` = 4 and ``MDP_ENTRIES`` = 64. The layout build takes the same queue sizes with ``MDP_ENTRIES`` = 1024, so that its predictor table is held in the register-file macros of the RAM wrapper. Index widths are the ceiling of the base-2 logarithm of the entry count (7, 6 and 4 bits at full size). A pointer is an index plus a wrap bit.

Encodings
---------

ROB positions are 9 bits: an 8-bit index into the 256-entry ROB and a wrap bit (bit 8). Position A is older than position B when their wrap bits are equal and A's index is lower, or their wrap bits differ and A's index is higher. The core never has more than 256 instructions in flight, so every pair of live positions compares correctly.

Physical addresses are 56 bits. A line is 64 bytes, so a line address is bits 55:6 and a doubleword address is bits 55:3.

.. list-table:: Op word (``*_op``, 16 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - 2:0
     - kind
     - 0 load, 1 store, 2 LR, 3 SC, 4 AMO, 5 FENCE, 6 FENCE.TSO
   * - 4:3
     - size
     - 0 byte, 1 halfword, 2 word, 3 doubleword
   * - 5
     - signed
     - loads: 1 sign-extends, 0 zero-extends. LR and AMO results are sign-extended from the access size whatever this bit says
   * - 6
     - aq
     - acquire (LR, SC, AMO)
   * - 7
     - rl
     - release (LR, SC, AMO)
   * - 8, 9
     - pred R, pred W
     - FENCE predecessor set (I and O are not encoded, the unit orders only memory)
   * - 10, 11
     - succ R, succ W
     - FENCE successor set
   * - 15:12
     - AMO function
     - 0 SWAP, 1 ADD, 2 XOR, 3 AND, 4 OR, 5 MIN, 6 MAX, 7 MINU, 8 MAXU

Load slots carry only kind 0. SQ slots carry kinds 1 to 6. Fields that an op does not use are ignored.

.. list-table:: Exception causes (``*_cause``, 5 bits, RISC-V ``mcause`` codes)
   :header-rows: 1

   * - Code
     - Meaning
   * - 4, 6
     - load or store/AMO address misaligned
   * - 5, 7
     - load or store/AMO access fault
   * - 13, 15
     - load or store/AMO page fault

Address generation reports its own faults with whatever cause it chooses. The unit itself reports a cause by whether the op writes memory. A load or an LR gets the load code and a store, SC or AMO gets the store/AMO code: 4 or 6 for a misaligned LR, SC or AMO, and 5 or 7 for an L1D error. This is the rule of the RISC-V formal model, in which LR is a read access.

Ports
-----

Dispatch
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``dp_valid``
     - in
     - 1
     - a dispatch group is offered
   * - ``dp_ready``
     - out
     - 1
     - high when at least two LQ and two SQ entries are free
   * - ``dp_ld{0,1}_valid``
     - in
     - 1
     - load slot holds a load. Slot 1 may be valid only with slot 0
   * - ``dp_ld{0,1}_rob``
     - in
     - 9
     - ROB position of the load
   * - ``dp_ld{0,1}_pc``
     - in
     - 64
     - PC of the load
   * - ``dp_ld{0,1}_op``
     - in
     - 16
     - op word
   * - ``dp_sq{0,1}_valid``, ``_rob``, ``_pc``, ``_op``
     - in
     -
     - the same for the two SQ slots (stores, LR, SC, AMOs, fences)
   * - ``dp_ld{0,1}_idx``
     - out
     - 7
     - LQ index that a load in that slot is given
   * - ``dp_sq{0,1}_idx``
     - out
     - 6
     - SQ index that an op in that slot is given

A group is allocated in cycle N when ``dp_valid`` and ``dp_ready`` are high and ``fl_valid`` is low. Within a group, slot 0 is older than slot 1 among the loads and among the SQ ops, and a load and an SQ op are ordered by their ROB positions. Every op in a group is younger than every op dispatched earlier and not flushed. A load in slot 0 gets ``dp_ld0_idx`` and one in slot 1 gets ``dp_ld1_idx``, which are the two LQ entries at the tail, and the same holds for SQ ops. The index outputs are registers and show the tail during the whole cycle whether or not a group is offered.

``dp_valid`` must be low in a cycle in which ``fl_valid`` is high. A group offered in that cycle is not allocated (a checker flags it). The entries freed by a flush in cycle N can be allocated from cycle N+1.

Load address
~~~~~~~~~~~~

One port for each load pipe (``la0_`` feeds pipe 0, ``la1_`` pipe 1).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``la{0,1}_valid``
     - in
     - 1
     - an address is offered
   * - ``la{0,1}_ready``
     - out
     - 1
     - low in a cycle in which the pipe reissues a load or runs the second half of a line-crossing load, and in the cycle after a flush that killed the first half of a line-crossing load in S0 of that pipe, although no second half runs then
   * - ``la{0,1}_idx``
     - in
     - 7
     - LQ index given at dispatch
   * - ``la{0,1}_addr``
     - in
     - 56
     - physical address of the first byte
   * - ``la{0,1}_ppn2``
     - in
     - 44
     - physical page number of the page that holds the access's last byte. It equals ``addr[55:12]`` unless the access crosses a page
   * - ``la{0,1}_fault``
     - in
     - 1
     - address generation or translation faulted, on either page
   * - ``la{0,1}_cause``
     - in
     - 5
     - exception cause when ``fault`` is high

Each load's address is transferred exactly once, on either port, no earlier than the cycle after its dispatch. An address offered in the cycle of a flush that kills its load is accepted and dropped. After that cycle the core must not offer addresses or store data for killed ops, because their entries can be allocated again from the next cycle.

Store address and store data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``sa_valid``, ``sa_ready``
     - in, out
     - 1
     - store address handshake. Ready is high in every cycle after reset
   * - ``sa_idx``
     - in
     - 6
     - SQ index
   * - ``sa_addr``, ``sa_ppn2``, ``sa_fault``, ``sa_cause``
     - in
     - 56, 44, 1, 5
     - as for a load address
   * - ``sd_valid``, ``sd_ready``
     - in, out
     - 1
     - store data handshake. Ready is high in every cycle after reset
   * - ``sd_idx``
     - in
     - 6
     - SQ index
   * - ``sd_data``
     - in
     - 64
     - store data, right-aligned (bits 7:0 go to the lowest address)

Stores, SC and AMOs receive one address and one data transfer each, in either order, each no earlier than the cycle after dispatch. LR receives an address only, and fences receive neither. Store data for an entry that does not expect it is illegal and flagged by a checker.

Load writeback
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``wb{0,1}_valid``
     - out
     - 1
     - a load of this pipe completes
   * - ``wb{0,1}_rob``
     - out
     - 9
     - its ROB position
   * - ``wb{0,1}_idx``
     - out
     - 7
     - its LQ index
   * - ``wb{0,1}_data``
     - out
     - 64
     - the value, sign- or zero-extended from the access size
   * - ``wb{0,1}_exc``, ``wb{0,1}_cause``
     - out
     - 1, 5
     - exception and cause. Data is undefined when ``exc`` is high

There is no ready. Every load is written back exactly once unless it is flushed first, and the ROB must not commit a load before its writeback. A writeback in the cycle of a flush may belong to a killed load, and the ROB drops it. A load can still be flushed after its writeback (by a flush request of this unit), and then it is written back again after it is dispatched again.

SQ completion
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``cpl{0,1}_valid``
     - out
     - 1
     - an SQ op completes
   * - ``cpl{0,1}_rob``
     - out
     - 9
     - its ROB position
   * - ``cpl{0,1}_exc``, ``cpl{0,1}_cause``
     - out
     - 1, 5
     - exception and cause
   * - ``cpl{0,1}_data``
     - out
     - 64
     - result of LR, SC (0 success, 1 failure) and AMOs, and 0 for other ops and when ``exc`` is high

A store completes once its address and its data have been transferred. A store that takes an exception at its address, because ``sa_fault`` is high, completes once its address has been transferred, whether or not its data has arrived. The completion is output no earlier than cycle N+3 for an address transferred in cycle N and, for a store without an exception, no earlier than cycle M+2 for data transferred in cycle M. An LR, SC, AMO or fence completes after it has executed at the ROB head (see Atomics and fences), and its completion always goes out on ``cpl0``. An LR, SC or AMO that takes an exception at its address, because ``sa_fault`` is high or because it is misaligned, is never executed and completes like a store that takes an exception. The LR and AMO results are the old memory value sign-extended from the access size, and an L1D error gives an access fault with data 0.

Up to two completions go out a cycle, oldest first, and every SQ op completes exactly once unless it is flushed first. When more than two completions are due, the two oldest go out first. The ROB commits an SQ op only after its completion.

Flush request and flush
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fr_valid``
     - out
     - 1
     - the unit asks the ROB to flush
   * - ``fr_rob``
     - out
     - 9
     - the oldest violating load, which is to be flushed and fetched again
   * - ``fr_cause``
     - out
     - 2
     - 0 store-load, 1 load-load, 2 acquire
   * - ``fl_valid``
     - in
     - 1
     - flush
   * - ``fl_rob``
     - in
     - 9
     - that position and every younger one are killed

A flush request stays valid until a flush at or older than ``fr_rob`` is transferred. While it is valid the ROB must not commit the load at ``fr_rob`` or anything younger, and it never commits an op in the cycle in which it flushes it. A newer violation of an older load replaces the request, and a flush younger than ``fr_rob`` leaves it as it is. A flush that cancels the request does not hide a candidate found in the same cycle that survives the flush: that candidate is requested with the timing it would have had without the flush (for a store-load violation, ``fr_valid`` no later than cycle N+3 for a store address transferred in cycle N). The ROB may answer a request with a flush at any later time and may flush for its own reasons at any time.

A flush in cycle N kills every LQ and SQ entry at or younger than ``fl_rob``, drops killed loads in every pipe stage and cancels their waits. Violations found in cycle N for killed loads raise no flush request, and the store address stages of a killed store are dropped. At the end of cycle N both tails point just past the youngest surviving entry, so those entries can be allocated from cycle N+1. The store buffer holds only retired stores and is never flushed. A flush older than an op that commits in the same cycle is illegal, and once an SC or AMO is at the ROB head the ROB must not flush its position until it commits, unless it completed with an exception, because the L1D may already have performed it (a checker flags both). An LR or a fence may be flushed at any time before it commits. The request of a flushed LR stays on the atomic port until it is taken, its response is dropped, and no other atomic op executes before that response has arrived.

Commit and ROB head
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``cm_valid``, ``cm_ready``
     - in, out
     - 1
     - commit handshake
   * - ``cm_ld_cnt``
     - in
     - 2
     - loads retired, 0 to 2, taken from the LQ head
   * - ``cm_sq_cnt``
     - in
     - 2
     - SQ ops retired, 0 to 2, taken from the SQ head
   * - ``rob_head``
     - in
     - 9
     - position of the oldest unretired instruction

``cm_ready`` is high when at least four store buffer entries are free (two stores of two doublewords each). A committed store must have completed without an exception. In cycle N of a commit transfer each doubleword that a retired store touches is written into a new store buffer entry or merged into an older one (see Coalescing), and the SQ entries and the retired LQ entries are freed. LR, SC, AMOs and fences write no entry. A commit and an allocation in the same cycle are both performed. The freed LQ entries count as free from cycle N+1 and the freed SQ entries from cycle N+2, because a load that searched the SQ in cycle N+1 may still read a committed entry in S2.

L1D load ports
~~~~~~~~~~~~~~

One port for each load pipe.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``l1ld{0,1}_req_valid``, ``_req_ready``
     - out, in
     - 1
     - request handshake, in S1 of the load
   * - ``l1ld{0,1}_req_addr``
     - out
     - 56
     - address of the first byte
   * - ``l1ld{0,1}_req_size``
     - out
     - 2
     - access size
   * - ``l1ld{0,1}_rsp_valid``
     - in
     - 1
     - response, exactly two cycles after the request transfer
   * - ``l1ld{0,1}_rsp_status``
     - in
     - 2
     - 0 hit, 1 miss with an MSHR (tag valid), 2 miss with no MSHR free, 3 error
   * - ``l1ld{0,1}_rsp_tag``
     - in
     - 4
     - MSHR tag of a miss
   * - ``l1ld{0,1}_rsp_data``
     - in
     - 64
     - on a hit, the eight bytes of the line that start at the request address, the first in bits 7:0. Bytes past the end of the line are undefined
   * - ``l1fill_valid``, ``l1fill_tag``
     - in
     - 1, 4
     - the line of that MSHR has just been written into the array

A request that is not accepted is a bank conflict, and the load replays. Each half of a line-crossing load is requested at its first byte with the size of the whole load, and the L1D ignores the bytes past the end of the line. The L1D has eight banks selected by address bits 5:3, and an access uses the bank of every doubleword it touches. When both pipes request one bank in one cycle, the L1D accepts pipe 0 and refuses pipe 1, so the oldest load, which is always on pipe 0, is never starved. A fill of tag T in cycle N means that a request accepted from cycle N+1 on hits the line unless the line has been invalidated or evicted since. A miss request reported with tag T is followed by exactly one fill of T. A store transferred on a store lane in cycle N is seen by every load request accepted from cycle N+1 on. The L1D accepts a store-lane transfer or an SC or AMO request only for a line that it holds exclusively, and every invalidation of another hart's copy that the write causes is transferred on that hart's coherence port no later than cycle N, so that the acquire check of either hart sees the other's write. The L1D allocates on a store, so a line written through a store lane is held afterwards and a later write of another hart to it is reported on the coherence port. When a store-lane write and a coherence transfer meet on one line in one cycle, the write is performed first and the invalidation follows. The L1D model must meet the same contract for invalidations (below).

L1D store lanes
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``l1st{0,1}_valid``, ``_ready``
     - out, in
     - 1
     - lane handshake
   * - ``l1st{0,1}_addr``
     - out
     - 53
     - doubleword address
   * - ``l1st{0,1}_data``
     - out
     - 64
     - data, byte i at doubleword offset i
   * - ``l1st{0,1}_mask``
     - out
     - 8
     - bytes to write

The store buffer drains its head on lane 0 and the entry after it on lane 1. Each lane transfers in a cycle in which its own valid and ready are high. The L1D may raise ``l1st1_ready`` only in a cycle in which it also raises ``l1st0_ready``, and the unit raises ``l1st1_valid`` only while ``l1st0_valid`` is high, so lane 1 transfers only in a cycle in which lane 0 also transfers (a checker flags ``l1st1_ready`` high while ``l1st0_ready`` is low). While lane 0 is not taken both lanes keep their payloads. When lane 0 is taken alone, the entry that was on lane 1 moves to lane 0 in the next cycle and lane 1 shows the entry after it. The head is on lane 0, and the entry after it on lane 1, from the second cycle after its commit. Every entry is transferred exactly once, in the order in which the entries were written, and two lanes in one cycle are in order lane 0 then lane 1. While nothing merges, this is one transfer for each committed doubleword, in commit order.

L1D atomic port
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``l1at_req_valid``, ``_ready``
     - out, in
     - 1
     - request handshake
   * - ``l1at_req_kind``
     - out
     - 2
     - 0 LR, 1 SC, 2 AMO
   * - ``l1at_req_fn``
     - out
     - 4
     - AMO function of the op word, 0 for LR and SC
   * - ``l1at_req_addr``, ``l1at_req_size``
     - out
     - 56, 2
     - address and access size of the op, naturally aligned
   * - ``l1at_req_data``
     - out
     - 64
     - SC data or AMO operand, right-aligned as transferred on ``sd_data``, 0 for LR
   * - ``l1at_rsp_valid``
     - in
     - 1
     - response, one for each request, in a cycle after the request transfer
   * - ``l1at_rsp_data``
     - in
     - 64
     - old memory value, right-aligned, for LR and AMOs. Bits above the access size are ignored
   * - ``l1at_rsp_err``
     - in
     - 1
     - access fault, nothing was read or written
   * - ``l1at_rsp_sc_fail``
     - in
     - 1
     - SC did not write. Ignored for LR and AMOs

The unit raises ``l1at_req_valid`` in the cycle after an LR, SC or AMO executes and holds it with an unchanged payload until ``l1at_req_ready`` is high. At most one request is outstanding. A request is outstanding from its transfer up to and including the cycle of its response, and the next request is raised no earlier than two cycles after that response. The L1D performs a request as one indivisible step between its transfer and its response, and every load request accepted after the response cycle sees the result.

The reservation of LR and SC is kept by the L1D, because invalidations reach its array first. LR sets it when it reads the array. An invalidation or eviction of the line, a store to the line from another hart, or any SC clears it. SC checks the reservation and writes in one indivisible step and reports the outcome in ``l1at_rsp_sc_fail``. The unit completes the SC with 0 when that bit is low and 1 when it is high.

Coherence
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``coh_valid``, ``coh_ready``
     - in, out
     - 1
     - handshake. Ready is high in every cycle after reset
   * - ``coh_line``
     - in
     - 50
     - line address
   * - ``coh_kind``
     - in
     - 1
     - 0 invalidation, 1 eviction

An invalidation or eviction transferred in cycle N takes the line out of the L1D for every load request accepted from cycle N+1 on, and a fill that brings the line back is reported after cycle N.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``reg_req_valid``, ``reg_req_ready``
     - in, out
     - 1
     - request handshake. Ready is high in every cycle after reset
   * - ``reg_req_addr``
     - in
     - 8
     - byte offset, a multiple of 4
   * - ``reg_req_write``
     - in
     - 1
     - 1 write, 0 read
   * - ``reg_req_wdata``
     - in
     - 32
     - write data
   * - ``reg_rsp_valid``, ``reg_rsp_rdata``
     - out
     - 1, 32
     - read data, in the cycle after a read transfer

A write takes effect at the end of its transfer cycle. Writes have no response. An offset that is not in the map reads as 0 and ignores writes.

Load timing
-----------

.. list-table:: Load pipe
   :header-rows: 1

   * - Stage
     - Cycle
     - Work seen at the ports
   * - S0
     - N
     - address transfer on ``la``, or a reissue from the LQ (``la_ready`` of that pipe is low)
   * - S1
     - N+1
     - L1D request. Search of the SQ and the store buffer
   * - S2
     - N+2
     - read of the selected store
   * - S3
     - N+3
     - L1D response. Outcome
   * - S4
     - N+4
     - ``wb`` output of a completed load

A load inside one line whose outcome is an L1D hit or a forward is written back in cycle N+4 for an address transferred in cycle N. Any other outcome replays the load. It then waits in the LQ until its wait condition holds, is picked, and runs S0 to S4 again. Up to two loads are picked in a cycle, oldest first, the oldest to pipe 0. A load waiting for store data whose data is transferred in cycle M is in S1 in cycle M+2 and written back in cycle M+5 when it is among the two oldest loads that are ready in cycle M. Other waits end at most one cycle after their condition first holds.

.. list-table:: Outcome of a load
   :header-rows: 1

   * - Search result in S1 and S2
     - Outcome
   * - address generation fault
     - written back with that exception, no L1D access
   * - an older SQ op has no address yet, and CTRL.CONSERVATIVE is 1
     - replay, ready when every older SQ op has its address. With the bit at 0 the search goes on as if that op did not exist. Fences count as having their address
   * - the load is predicted, and an older SQ op of its store set has no address yet (CTRL.CONSERVATIVE at 0)
     - replay, ready when that op has its address or has committed (see Predictor)
   * - the youngest older overlapping SQ op covers every byte, is a store and has its data
     - forward its bytes, whatever the L1D answers
   * - the same, data not yet transferred
     - replay, ready when that store's data is transferred or the store has committed
   * - the youngest older overlapping SQ op covers only part of the load, or is an SC or AMO
     - replay, ready when that op has committed
   * - no older overlapping SQ op, and the youngest overlapping store buffer entry covers every byte
     - forward from the store buffer
   * - no older overlapping SQ op, and the youngest overlapping store buffer entry covers part of the load
     - replay, ready when that entry has drained
   * - no overlapping store, L1D hit
     - L1D data
   * - no overlapping store, L1D miss with tag T
     - replay, ready at the fill of T (a fill of T seen from S1 on counts)
   * - no overlapping store, miss with no MSHR free
     - replay, ready at any fill (a fill seen from S1 on counts)
   * - no overlapping store, request refused (bank conflict)
     - replay, ready at once
   * - no overlapping store, L1D error
     - written back with a load access fault (cause 5)

Overlap means the same line address and at least one common byte. An LR, a fence and an SQ op that took an exception at its address overlap no load. The search looks only at SQ ops older than the load, and every store buffer entry is older than every load in the LQ. A load that is waiting for an SQ op's data or commit and finds that the op has committed reissues and is then served by the store buffer or the L1D.

Ordering
--------

Every load that retires returns, byte by byte, the value of the youngest store older than it in program order, or of memory when there is none. Each retired store is written to the L1D exactly once and in program order, except that coalescing may merge it into an older entry of the same doubleword (see Coalescing). Loads of one hart to the same address appear to perform in program order, and FENCE, FENCE.TSO and the aq and rl bits of atomics order memory as RVWMO defines. The unit keeps these rules by executing loads early and asking for a flush when an early load may have seen a value that program order forbids.

.. list-table:: Flush requests
   :header-rows: 1

   * - Event
     - Loads flushed
     - Cause
   * - a store, SC or AMO address transferred in cycle N overlaps a younger load that has passed S1, did not forward from a store at least as young as this one, and is not waiting to reissue
     - the oldest such load, with ``fr_valid`` output no later than cycle N+3 (N+4 when that load crosses a line and its first pass was in S1 in cycle N)
     - 0
   * - a load in S2 finds a younger load of the same line that has passed S1 and was marked by an invalidation or eviction
     - the oldest such load
     - 1
   * - a FENCE whose successor set contains R, a FENCE.TSO, or any LR, or an SC or AMO with aq completes, and a younger load has passed S1 and was marked
     - the oldest such load, with ``fr_valid`` output no later than the op's completion. The check also counts the marks that an invalidation of the previous cycle is writing in the cycle of the check
     - 2

A load is marked when an invalidation or eviction of its line is transferred after the load passed S1, whether its data came from the L1D or from a store. The mark is set in the cycle after the transfer, so a load in S2 sees marks of transfers two or more cycles earlier. A load that waits to reissue is neither a store-load candidate nor marked, and entering the wait clears its mark. The one exception is a load whose S3 is in cycle N+2 for a store address transferred in cycle N, or in N+3 when it crosses a line and its first pass was in S1 in cycle N, and that goes to a wait there on the L1D response of that cycle (a miss, or a request that was refused): it is still a candidate of that store, and its flush request is output and counted in FLUSH_STORE_LOAD like any other, because the decision is taken from registered state before the L1D answers. A load whose address generation faulted is never a candidate. A line-crossing load records one forward source for both halves, which is the older of the two. A half that read the L1D or the store buffer counts as older than every SQ op, so a load of which either half did not forward from an SQ op is a candidate of every older store that overlaps either half. A store's completion is output no earlier than the flush request its address causes, with one exception: for a line-crossing load held to A3 the request can come one cycle after the store's completion. That request is never later than the load's own writeback, so in every case the ROB sees the request before it can retire the load.

An access that crosses a line is executed as two halves, each inside one line, and a load writes back after both. The first half uses ``addr`` and the second half starts at the next line, whose page is ``addr[55:12]`` when the access stays in one page and ``ppn2`` when it crosses a page. Searches, marks, L1D accesses and drains of the second half use that line. A line-crossing load writes back in cycle N+5.

Atomics and fences
------------------

LR, SC, AMOs, FENCE and FENCE.TSO are dispatched in SQ slots and execute one at a time at the head of both queues. An op executes in the first cycle H in which all of these hold:

* it is the SQ head, which it is from the cycle after the last older SQ op commits;
* ``rob_head`` equals its ROB position;
* an LR, SC or AMO has had its address transferred before H, and an SC or AMO also its data;
* a FENCE with W in its predecessor set, an LR, an SC and an AMO find the store buffer empty, so every committed doubleword has been transferred on a store lane before H;
* ``fl_valid`` is low;
* no request is outstanding on the atomic port.

An LR, SC or AMO raises its request in cycle H+1 and its completion is output in cycle R+3 for a response in cycle R. A fence makes no request and its completion is output in cycle H+3. An LR, SC or AMO that completed with an exception at its address never executes. A committed LR, SC, AMO or fence writes no store buffer entry.

.. list-table::
   :header-rows: 1

   * - Op
     - Waits for an empty store buffer
     - Runs the acquire check
   * - FENCE
     - when W is in its predecessor set
     - when R is in its successor set
   * - FENCE.TSO
     - no
     - yes
   * - LR
     - yes
     - yes
   * - SC, AMO
     - yes
     - when aq is set

The acquire check of an op looks for a younger load that has passed S1 and was marked, and any such load is flushed with cause 2 (see the flush request table). It runs two cycles before the op's completion is output, so ``fr_valid`` is output no later than the completion. The rl bit adds no wait of its own.

An SC or AMO is a store for the load search, so a younger load that overlaps it waits until it has committed, whether or not an SC wrote, and its address starts a reverse search like a store address. An LR and a fence never match a load search and start no reverse search. A younger load of an LR's address may therefore read the L1D before the LR executes, and the LR's acquire check flushes it if its line was invalidated or evicted since.

Predictor
---------

With ``MDP_EN`` at 1 a load that has been flushed for running ahead of a store waits for that store's address the next time it runs. The predictor keeps a table of ``MDP_ENTRIES`` entries, each a valid bit and an 8-bit store-set ID, indexed by a hash of the PC. With ``MDP_ENTRIES`` = 1024 the index is ``pc[10:1] ^ pc[20:11]``, and in general ``pc[k:1] ^ pc[2k:k+1]`` with k the index width.

Lookup
~~~~~~

Every load and SQ op allocated in cycle D looks up the entry of its PC in cycle D. A load whose entry is valid takes the entry's set and is predicted. CTRL.MDP_DISABLE at 1 in cycle D clears only the predicted bit, and the load still keeps the set for training. A store, SC or AMO whose entry is valid belongs to the entry's set, whatever CTRL.MDP_DISABLE says. LR and fences belong to no set. Both answers stay with the LQ or SQ entry until it is freed, so later training, clears and writes of CTRL do not change them.

The lookup in cycle D sees the table as it stands at the start of cycle D, together with every write that is in the write buffer (Training, below) at the start of cycle D or enters it at the end of cycle D. Where several of these name one entry, the lookup sees the latest. A kept training whose flush request was output in cycle D-1 or earlier is therefore seen, unless a clear before cycle D removed its writes, and a training whose request is output in cycle D or later is not. A store and a load that are dispatched again in the cycle after the flush of a trained pair find their new set.

The answer is kept by the end of cycle D+1, before the first S1 of the load (D+2 at the earliest), so no load replays or runs unpredicted for lack of it.

Predicted wait
~~~~~~~~~~~~~~

In S1 of each pass, a predicted load of set S looks for SQ ops that are older than it, belong to S, and have no address yet. An address counts as there when it was transferred before the load's S1 cycle, as for the search. When there is such an op, the load replays with a predicted wait on the youngest of them (outcome table, above). It is ready when that op's address has been transferred or the op has committed, and is picked at the earliest in the cycle after the address transfer. Every pass makes the check again, so a load waits once for each op of its set that is still without an address when it reissues. PRED_WAIT counts every such replay, one for a line-crossing load whichever half found the op.

The check follows the address generation fault and the conservative check, and comes before the search result, so a predicted load waits even when a younger older store covers it. In conservative mode a predicted load always waits for every older address, which hides the predicted wait. Ops of other sets, and loads that are not predicted, run as without the predictor and may be flushed.

Training
~~~~~~~~

Every store-load flush request, which is every count of FLUSH_STORE_LOAD, trains the table with the load and the store it names. The table entries of both PCs are written valid with one set ID:

.. list-table::
   :header-rows: 1

   * - Sets at allocation
     - ID written to both entries
   * - neither the load nor the store had a set
     - the store's table index, truncated or zero-extended to 8 bits
   * - one of them had a set
     - that set
   * - both had a set
     - the lower of the two IDs

The sets are those that the two ops took at their own allocation, not the table's current entries. Training goes on while CTRL.MDP_DISABLE is 1.

The table takes one entry write a cycle, so the writes of a training pass through a buffer of four writes. In every cycle in which the buffer is not empty, its oldest write goes into the table. A training whose request was output in cycle T is kept when at most two writes remain in the buffer after the table write of cycle T+1, and is dropped otherwise. A kept training enters the buffer at the end of cycle T+1, the load's write ahead of the store's, so with an empty buffer the two writes reach the table in cycles T+2 and T+3. For example, of trainings whose requests are output in cycles T, T+1, T+2, T+4 and T+5, the last one is dropped.

Clear
~~~~~

Every valid bit of the table is cleared at the end of the first cycle in which the number of cycles since reset, or since the previous clear, reaches MDP_CLEAR. The first cycle after reset counts as two, so with the reset value the clears come at the end of cycles 0x0F_FFFF, 0x1F_FFFF and so on, numbering the first cycle after reset 1. With MDP_CLEAR = 300 written soon after reset, the first clear comes at the end of cycle 299, so a load allocated in cycle 299 still finds its trained entry and one allocated in cycle 300 finds the table empty. A write of MDP_CLEAR with a value that the running count has already reached makes the clear come at the end of the cycle after the write. MDP_CLEAR at 0 turns the clear off. A write that the buffer puts into the table in the cycle of the clear or later survives the clear, and one that went into the table earlier does not. A lookup in the cycle of a clear sees the table before it.

With ``MDP_EN`` at 0 no load is predicted, PRED_WAIT stays 0, and CTRL.MDP_DISABLE and MDP_CLEAR are kept but have no effect.

Coalescing
----------

With ``SB_COALESCE`` = 1 a committed doubleword can be merged into a store buffer entry instead of taking a new one. A doubleword of a store committed in cycle N is merged into entry E when all of these hold:

.. list-table::
   :header-rows: 1

   * - Condition
     - Rule
   * - enabled
     - CTRL.COALESCE_DISABLE is 0 in cycle N
   * - same doubleword
     - E is the youngest entry that holds the doubleword's address and is in the buffer at the start of cycle N
   * - away from the lanes
     - at least four entries older than E are in the buffer at the start of cycle N
   * - no barrier
     - no LR, SC, AMO, FENCE or FENCE.TSO has committed after the store that wrote E

An entry is in the buffer at the start of cycle N when it was written in cycle N-1 or earlier and was not transferred on a lane before cycle N. A merge writes the store's bytes over those of E and adds them to E's mask. A doubleword that is not merged takes a new entry at the tail. The two doublewords of a store that crosses a doubleword or a line are treated separately, so one can merge while the other takes an entry.

The doublewords of two stores committed in one cycle never merge into each other, because each looks only at entries that were in the buffer at the start of the cycle. When both stores touch one doubleword, either both merge into the same entry, with the bytes of the younger store written last, or both take new entries in commit order. An LR, SC, AMO or fence in commit slot 0 keeps the store in slot 1 from merging, and one in slot 1 keeps the entries written by the store in slot 0 from taking later merges.

A write of COALESCE_DISABLE transferred in cycle W applies to commits from cycle W+1 on. Entries written while the bit was 1 can take merges once it is 0. With ``SB_COALESCE`` = 0 nothing is merged whatever the bit says. With ``SB_ENTRIES`` = 4 (the reduced build) no entry can have four older entries, so nothing is merged either.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - store data and a load's S1 on one SQ entry in cycle N
     - the search sees the entry without data. If the load selects it, S2 finds the data ready in N+1 and forwards
   * - store data and a load's S2 on one SQ entry in cycle N
     - S2 sees no data and the load waits. Its wait is recorded at the end of S3 (cycle N+1), so it is picked in cycle N+2 at the earliest and is in S1 in cycle N+4
   * - store address and a load's S1 in cycle N
     - the search does not see the new address. In conservative mode the load waits for that address
   * - commit and allocation in one cycle
     - both are performed. A load allocated in the cycle in which an older store commits does not count that store as older
   * - commit and flush in one cycle
     - both are performed, and the flush must not kill a committing op
   * - flush and any other transfer in one cycle
     - a load address or store address or data for a killed entry is accepted and dropped. A dispatch group is not allocated. A commit is performed. Writebacks and completions output in the flush cycle may belong to killed ops
   * - a drain and a load search on one doubleword
     - a search in the cycle of the drain transfer still sees the entry and forwards from it. A search in a later cycle misses it and reads the L1D, which holds the store
   * - two loads on one L1D bank in one cycle
     - pipe 0 is accepted and pipe 1 replays
   * - two completions ready in one cycle
     - both go out, the older on ``cpl0``
   * - three or more loads ready in one cycle
     - the two oldest are reissued. The others stay ready and go in later cycles, oldest first

Reset
-----

``rst_n`` is asserted asynchronously and released synchronously to ``clk``. Reset empties the LQ, the SQ and the store buffer, drops every load in the pipes, clears any flush request, clears every valid bit of the predictor's table and sets every register to its reset value. While ``rst_n`` is low every ready and every valid output is low, so no port accepts a transfer. The readies rise in the first cycle after reset is released, which is the cycle that begins at the first rising edge of ``clk`` that finds ``rst_n`` high, and a transfer in that cycle is accepted. The unit has one clock domain, so it is always reset as a whole. The core must reset the ROB, the L1D and the address generation with it, because every in-flight load and store is lost.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CTRL
     - read/write
     - 0
     - bit 0 CONSERVATIVE (1: a load waits until every older store address is known, 0: a load ignores older stores without an address and may be flushed later), bit 1 MDP_DISABLE (1: loads allocated while it is set are not predicted), bit 2 COALESCE_DISABLE (1: no merging in the store buffer, see Coalescing)
   * - 0x04
     - MDP_CLEAR
     - read/write
     - 0x0010_0000
     - cycles between two clears of the predictor's table, 0 for none
   * - 0x08
     - BUILD
     - read only
     - per build
     - bits 7:0 LQ_ENTRIES, 15:8 SQ_ENTRIES, 23:16 SB_ENTRIES, 24 MDP_EN, 25 SB_COALESCE, 31:28 version (1)
   * - 0x10
     - LOADS
     - read/write
     - 0
     - loads committed
   * - 0x14
     - STORES
     - read/write
     - 0
     - stores committed
   * - 0x18
     - FORWARDS
     - read/write
     - 0
     - loads completed with forwarded data (a line-crossing load counts when either half was forwarded)
   * - 0x1C
     - REPLAY_DATA
     - read/write
     - 0
     - replays waiting for store data
   * - 0x20
     - REPLAY_MISS
     - read/write
     - 0
     - replays after an L1D miss, with or without a free MSHR, including a miss whose fill came before the replay
   * - 0x24
     - REPLAY_BANK
     - read/write
     - 0
     - replays after a bank conflict
   * - 0x28
     - REPLAY_OVERLAP
     - read/write
     - 0
     - replays waiting for a partly overlapping store or an atomic to commit or drain
   * - 0x2C
     - REPLAY_ADDR
     - read/write
     - 0
     - replays waiting for older store addresses
   * - 0x30
     - FLUSH_STORE_LOAD
     - read/write
     - 0
     - store-load flush requests
   * - 0x34
     - FLUSH_ORDER
     - read/write
     - 0
     - load-load and acquire flush requests
   * - 0x38
     - PRED_WAIT
     - read/write
     - 0
     - replays waiting for the address of a predicted store

Counters are 32 bits and wrap. An event in cycle N (up to two of one kind) is added at the end of cycle N+1, so a read transferred in N+2 or later sees it. A write loads the written value, and the events added in the same cycle are lost. A change of CONSERVATIVE applies to loads that enter S1 after the write, and a change of MDP_DISABLE to loads allocated after the write (COALESCE_DISABLE is described under Coalescing). A load that is already waiting keeps its wait condition. The C header ``sw/chl_lsq_regs.h`` gives the same map.

L1 data cache
-------------

``chl_l1d`` is the non-blocking L1 data cache under ``chl_lsq``. Its LSQ side is the mirror of the LSQ's L1D ports, fill port, store lanes, atomic port and coherence port, and keeps the contract of those sections unchanged. Its L2 side has seven valid/ready channels to the L2, which is the home of every line and keeps the directory. Lines are kept coherent with the MESI protocol. The cache has one clock (``clk``) and one active-low asynchronous reset (``rst_n``), as the LSQ. A transfer on a valid/ready port happens in the cycle in which valid and ready are both high, and cycle numbers count from that cycle as in the LSQ's chapter. Every output is driven from a register except the readies of the LSQ side and of the L2 channels.

Cache parameters
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``L1D_SETS``
     - 64
     - sets, a power of two, at most 64 so that the set index stays inside the page offset
   * - ``L1D_WAYS``
     - 8
     - ways per set, a power of two from 2
   * - ``L1D_MSHRS``
     - 16
     - miss status holding registers, at most 16 because the LSQ's miss tag has 4 bits
   * - ``L1D_WB_ENTRIES``
     - 2
     - writeback buffer entries

The small build sets 4 sets, 2 ways, 4 MSHRs and 1 writeback entry. A line is 64 bytes. The set index is line address bits ``log2(L1D_SETS)-1:0`` (address bits 11:6 at full size) and the tag is the rest of the line address (44 bits at full size). The data array has eight banks selected by address bits 5:3, one doubleword wide, so a line has one doubleword in every bank.

LSQ side
~~~~~~~~

The signals are those of the LSQ's sections "L1D load ports", "L1D store lanes", "L1D atomic port" and "Coherence", with the opposite directions. The cache adds the choices below.

.. list-table:: Load requests that the cache refuses
   :header-rows: 1

   * - Case
     - Refused
   * - the cache is in reset
     - both pipes
   * - pipe 1 needs a bank that the valid request of pipe 0 needs
     - pipe 1
   * - the maintenance pipeline reads the array in this cycle (M1 of a dirty victim, of a snoop of a line in M, or of an LR or AMO)
     - both pipes
   * - a grant writes its line in this cycle (its M2)
     - both pipes
   * - a bank that the request needs is written in this cycle at the request's set (an atomic write one bank, a store-lane transfer its bank, also one that is dropped on an error record)
     - that pipe
   * - a store lane's ready is withdrawn in this cycle because its error record was taken (below), in the lane's bank at the request's set, although nothing is written
     - that pipe

A request needs the bank of every doubleword that it touches inside its line. Every refusal depends only on the two request addresses and sizes and on registers of the cache, so ``l1ld{0,1}_req_ready`` is a shallow function of the request address. A refused request is a bank conflict for the LSQ.

A load request looks up the tags in C1, the cycle of its transfer, and a hit reads its banks in the same cycle. A miss is compared with the MSHRs, and takes one, in C2, the cycle after the request. The response is output in C3, exactly two cycles after the request transfer.

.. list-table:: Load response
   :header-rows: 1

   * - Status
     - Given when
   * - 0 hit
     - the line is valid (S, E or M) in the tags in C1. The data are the bytes of the access at the request address as the array holds them at the end of C1. The other bytes of ``rsp_data`` read as 0, because the cache reads only the doublewords that the access touches and the LSQ uses only the bytes of the access size. Bytes past the end of the line read as 0 too
   * - 1 miss with tag T
     - the line is not valid, and MSHR T holds the line (merge) or is allocated for it with GetS
   * - 2 miss, no MSHR free
     - the line is not valid, no MSHR holds it, and every MSHR is busy
   * - 3 error
     - the line is not valid and an MSHR holds an error record of it

``rsp_tag`` is 0 on a hit and has no meaning with status 2 or 3, and ``rsp_data`` is kept from the previous response on a miss. Every MSHR rule of this section and of the maintenance table applies to the MSHRs as they stand in the C2 of a miss: the status and the tag, the merge in the cycle of a fill and the cycle after it, the freeing at the end of M2+1 and the taking of a free MSHR or an error record. Two misses of one line in one cycle share one MSHR and get the same tag. When both pipes need a new MSHR for two lines in one cycle, pipe 0 takes the first free one. A miss with tag T is followed by exactly one raise of ``l1fill_valid`` with ``l1fill_tag`` = T, in its C2 or later. An MSHR stays matchable in the cycle of its fill and the cycle after it, so a miss of a load accepted before the tags change merges into it. An MSHR that is filled or turned into an error record raises the fill port in the cycle of its fill, so every load waiting on it reissues. No line is acquired while it is valid in the cache, and no two MSHRs hold one line. A new miss takes a free MSHR, lowest number first, and otherwise an error record, which stops answering at the end of that C2. An MSHR is not taken again before the GrantAck of its last grant has been transferred, and an error record is not taken in the cycle after its error grant's fill, because a load that took it then would count that fill, which came in its C1, as its own.

Store lane readies are decided a cycle ahead and come from registers. ``l1st0_ready`` is high in a cycle when the cache holds the line of the lane 0 payload in E or M, has looked it up since the last change of any tag of its set, holds no maintenance operation of its set in MA or M0 of the previous cycle, and writes nothing else in its bank in this cycle. ``l1st1_ready`` needs the same for its payload and also ``l1st0_ready``, a bank other than lane 0's and a lane 0 payload whose line has no error record. A payload is looked up through the shared tag port in a cycle in which M0 is empty, and both lanes are looked up together when they hold one line, so a lane can be ready in the cycle after its payload appears. After a two-lane transfer the two new payloads wait at least one cycle. A payload whose line is not held exclusively gets an MSHR with GetM and is looked up again after the grant. While the line has a GetS outstanding, the GetM waits for its fill. A payload on a line that has an error record is accepted and dropped (below).

A GetM grant gives the payload that waited on it a ready cycle before the line can be snooped away. For a GetM grant transferred in cycle N, the lane 0 payload that waited on it is looked up in N+4 and ``l1st0_ready`` is high in N+5, and no snoop of the line is accepted before N+8 (maintenance operations, below).

The atomic port takes one request at a time. For a request transferred in cycle A, an LR, an AMO and an SC that writes answer no earlier than cycle A+6, an SC that fails no earlier than A+4, and a request that meets an error record or an error grant in the cycle after it learns of the error. The response data of an SC and of an error are 0. LR, SC and AMOs are of word or doubleword size, naturally aligned, as RISC-V defines them. LR and AMOs need the line in E or M and acquire it with GetM otherwise. SC never acquires: it writes when the reservation is valid on its line and the line is in E or M, and fails otherwise. The reservation is set by an LR when it reads the line and cleared by any SC, by the eviction of the line and by any snoop that finds the line. After an LR, a snoop of the reserved line is not accepted for LR_HOLD cycles while the reservation stands. Results of LR and AMOs are the old memory value, sign-extended from the access size. An AMO of 32 bits works on the word at address bit 2. No snoop and no grant of the line meets an atomic between its read and its write, and every load request accepted after the response cycle sees the write.

The coherence port carries a notice for every valid line that leaves the cache: an invalidation (``coh_kind`` 0) for a snoop ToI and an eviction (``coh_kind`` 1) for a victim of a grant, including a silent eviction of a line in S. A snoop ToS, which leaves a copy in S, sends none. The notice is output in M1 of the operation, and the tags change at the end of that cycle, so a load request accepted from the next cycle misses. ``coh_ready`` must be high whenever ``coh_valid`` is high (a checker flags it otherwise).

L2 channels
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``acq_valid``, ``acq_ready``
     - out, in
     - 1
     - acquire handshake
   * - ``acq_id``
     - out
     - 4
     - MSHR of the request
   * - ``acq_line``
     - out
     - 50
     - line address
   * - ``acq_kind``
     - out
     - 1
     - 0 GetS (read), 1 GetM (ownership)
   * - ``gnt_valid``, ``gnt_ready``
     - in, out
     - 1
     - grant handshake
   * - ``gnt_id``
     - in
     - 4
     - MSHR that the grant answers
   * - ``gnt_perm``
     - in
     - 1
     - 0 S, 1 E
   * - ``gnt_err``
     - in
     - 1
     - 1 the request failed. Permission and data are ignored
   * - ``gnt_data``
     - in
     - 512
     - the line, byte i in bits 8i+7:8i
   * - ``gack_valid``, ``gack_ready``
     - out, in
     - 1
     - GrantAck handshake
   * - ``gack_id``
     - out
     - 4
     - MSHR of the grant
   * - ``snp_valid``, ``snp_ready``
     - in, out
     - 1
     - snoop handshake
   * - ``snp_line``
     - in
     - 50
     - line address
   * - ``snp_kind``
     - in
     - 1
     - 0 ToS (keep at most a shared copy), 1 ToI (keep no copy)
   * - ``srsp_valid``, ``srsp_ready``
     - out, in
     - 1
     - snoop response handshake, one response for each snoop, in snoop order
   * - ``srsp_held``
     - out
     - 1
     - the cache held the line when the snoop reached it
   * - ``srsp_dirty``
     - out
     - 1
     - the line was in M and ``srsp_data`` carries it
   * - ``srsp_data``
     - out
     - 512
     - the line when dirty, 0 otherwise
   * - ``wb_valid``, ``wb_ready``
     - out, in
     - 1
     - writeback handshake
   * - ``wb_line``
     - out
     - 50
     - line address
   * - ``wb_kind``
     - out
     - 1
     - 0 PutE (a clean line in E leaves, no data), 1 PutM (a dirty line leaves, with data)
   * - ``wb_data``
     - out
     - 512
     - the line for PutM, 0 for PutE
   * - ``wback_valid``
     - in
     - 1
     - acknowledges the oldest writeback that has been transferred and not acknowledged

Each channel keeps its own order. There is no order between channels, and no channel waits for another inside the cache in a cycle: ``gnt_ready`` and ``snp_ready`` depend on the state of the cache, never on ``gack_ready``, ``srsp_ready`` or ``wb_ready`` in the same cycle.

Directory rules
~~~~~~~~~~~~~~~

The cache relies on the L2 to keep these rules:

* every acquire gets exactly one grant, which carries the whole line, also a GetM grant to a cache that the directory lists as a sharer. A GetS is granted S, or E when no other cache is listed as owner or sharer (a sharer that evicted its copy silently still counts). A GetM is granted E;
* the L2 serves one transaction of a line at a time. It snoops every other cache that its directory lists for the line (ToS to an owner for a GetS, ToI to the owner and every sharer for a GetM), takes their responses and then grants;
* the L2 sends no snoop of a line to a cache between its grant of that line to the cache and the GrantAck;
* the L2 accepts GrantAcks, snoop responses and writebacks without waiting for the cache to accept a snoop or a grant;
* writebacks are acknowledged in the order they were transferred. A PutM or PutE from a cache that the directory does not list as the owner of the line is stale and is acknowledged with its data dropped and the directory unchanged. The L2 may take a writeback in the middle of a transaction of its line, also from an owner that it has snooped, and then takes the snoop response that follows as usual;
* every grant is acknowledged, an error grant included, and an error grant changes no directory entry of the requester;
* an acquire from a cache that the directory still lists as a sharer (after a silent eviction of S) is served like any other;
* a grant names an MSHR that sent an acquire and has no grant yet, and a WbAck comes only with a writeback outstanding. Anything else is illegal use of the port, which the bound checkers flag.

The cache in turn accepts snoops whatever its MSHRs hold, never sends an acquire of a line while the line is in its writeback buffer, and takes a WbAck in every cycle. An acquire can reach the L2 before the response to a snoop of its line that was sent earlier, because the channels are not ordered, so the L2 judges the owner of a line when it starts to serve an acquire, after the transaction in progress, and then never finds the requester listed as owner. A "not held" response never comes from the listed owner. The message model of :doc:`protocol_model` checks these rules together.

Line states and events
~~~~~~~~~~~~~~~~~~~~~~

A line of the cache is M, E, S or I. Besides the tags, a line can be in the writeback buffer (after a PutM or PutE, until its WbAck) and in an MSHR (GetS or GetM outstanding, or an error record).

.. list-table::
   :header-rows: 1

   * - Event
     - Line state or condition
     - Action
   * - load
     - S, E or M
     - hit
   * - load
     - I, no MSHR of the line
     - GetS in a new MSHR, status 1, or status 2 when every MSHR is busy
   * - load
     - I, MSHR of the line outstanding or filled in this or the previous cycle
     - merge, status 1 with its tag
   * - load
     - I, error record of the line
     - status 3
   * - store-lane payload
     - E or M
     - written at the transfer, E becomes M
   * - store-lane payload
     - S
     - GetM in a new MSHR. The copy stays readable in S until the grant or a snoop
   * - store-lane payload
     - I
     - GetM in a new MSHR, or merged into an outstanding GetM of the line. With a GetS outstanding, the GetM waits for its fill
   * - store-lane payload
     - I, error record of the line
     - accepted, not written, logged in ERR_STATUS and ERR_LINE, ``l1d_err`` raised
   * - LR, AMO
     - E or M
     - performed, E becomes M for an AMO
   * - LR, AMO
     - S or I
     - GetM, then performed after the grant
   * - LR, AMO
     - error record of the line, or an error grant for its GetM
     - response with ``err``, nothing read or written
   * - SC
     - reservation valid on the line, E or M
     - written, E becomes M, ``sc_fail`` 0
   * - SC
     - any other
     - ``sc_fail`` 1, nothing written
   * - grant, no error
     - GetS
     - line installed in S or E in the victim way
   * - grant, no error
     - GetM, copy present in S
     - line installed in E in the way of the copy. No victim
   * - grant, no error
     - GetM, no copy (the copy was invalidated or evicted while the GetM was outstanding)
     - line installed in E in the victim way
   * - victim of a grant
     - I
     - nothing
   * - victim of a grant
     - S
     - evicted silently, with an eviction notice to the LSQ and no message to the L2
   * - victim of a grant
     - E
     - PutE into the writeback buffer, eviction notice
   * - victim of a grant
     - M
     - read out, PutM with the data into the writeback buffer, eviction notice
   * - grant with error
     - any
     - nothing installed, the MSHR becomes an error record of the line, fill port raised, GrantAck sent
   * - snoop ToS
     - M
     - line becomes S, response held and dirty with the data
   * - snoop ToS
     - E or S
     - line becomes or stays S, response held and clean
   * - snoop ToI
     - M
     - line becomes I, response held and dirty with the data, invalidation notice
   * - snoop ToI
     - E or S
     - line becomes I, response held and clean, invalidation notice. A line in S with a GetM outstanding is handled the same, and the grant later brings the data
   * - snoop ToS or ToI
     - I, no writeback entry of the line (an acquire may be outstanding)
     - response not held
   * - snoop ToS or ToI
     - in the writeback buffer
     - response from the entry as if the line were still held: dirty with the data for a PutM, clean for a PutE. The entry stays until its WbAck
   * - snoop
     - line reserved by an LR, hold counter running
     - not accepted until the counter ends or the reservation is cleared
   * - snoop
     - line installed by a GetM grant in the last four cycles
     - not accepted until those four cycles have passed
   * - acquire
     - line in the writeback buffer
     - held in its MSHR until that entry's WbAck
   * - WbAck
     - oldest transferred writeback
     - entry freed

Maintenance operations
~~~~~~~~~~~~~~~~~~~~~~

Grants, snoops and the steps of the atomic unit change the tags through one pipeline. An operation is accepted in cycle MA (the handshake cycle of a grant or snoop) and passes M0, M1 and M2 in the three following cycles. One operation is accepted in a cycle, taken in turn among the three sources. An operation is not accepted while M0 or M1 holds an operation of the same set, so that its lookup in M0 sees the state that the earlier one writes at the end of its M1 or M2. A grant is not accepted in the cycle after an atomic step is accepted, and an atomic step is not accepted while M0 holds a GetM grant, so neither writes a bank in the ready cycle of the other's store lane. No operation is accepted in the M2 of a grant that answers a GetM (an error grant included), so that M0 is free for the lookup of the store lane that waited on it, and in the cycle after that M2 no operation of the grant's set is accepted except the atomic step that waited on the grant. That step is therefore accepted in the first or second cycle after the grant's M2, before the snoop hold of its line ends. A grant also needs a free writeback entry, an empty GrantAck output and no other grant in M0 or M1, so grants are accepted at most one in four cycles and the GrantAck of each is output in its M2. A snoop needs a free slot in the response queue, which holds four responses. The turn moves to the source after the one accepted, so ``gnt_ready`` and ``snp_ready`` also depend on the valid and payload of the other sources.

.. list-table::
   :header-rows: 1

   * - Stage
     - Grant
     - Snoop
     - Atomic step
   * - MA
     - handshake, MSHR line read by ``gnt_id``
     - handshake
     - accepted from the atomic unit
   * - M0
     - tag lookup of the set: copy present in S, or victim (lowest invalid way, else pseudo-LRU)
     - tag lookup, writeback buffer compare
     - tag lookup
   * - M1
     - victim leaves (state I at the end of the cycle), eviction notice, dirty victim read out
     - state written at the end of the cycle, invalidation notice for ToI, M line read out
     - E or M found: E becomes M for an AMO or a successful SC, LR or AMO read one bank
   * - M2
     - line written into all eight banks and its tag installed at the end of the cycle, ``l1fill_valid``, ``gack_valid``, victim into the writeback buffer
     - readout latched into the response queue
     - read data latched
   * - M2+1
     - MSHR freed at the end of the cycle
     - ``srsp_valid``
     - atomic write of one bank
   * - M2+2
     -
     -
     - ``l1at_rsp_valid``

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - Cause in cycle N
     - Output
   * - load request transfer
     - ``l1ld{0,1}_rsp_valid`` in N+2
   * - load request (C1) that misses and allocates an MSHR
     - ``acq_valid`` from N+3 at the earliest, and no later than N+3 when ``acq_ready`` is high and no older MSHR is waiting to send
   * - WbAck of a line whose acquire is held behind its writeback
     - ``acq_valid`` of the held acquire from N+3 at the earliest, and no later than N+3 when ``acq_ready`` is high and no older MSHR is waiting to send
   * - grant transfer (MA)
     - eviction notice in N+2, ``l1fill_valid``, ``gack_valid`` in N+3, loads accepted from N+4 hit, writeback from N+4
   * - snoop transfer (MA)
     - invalidation notice in N+2, ``srsp_valid`` in N+4 when the response queue is empty and ``srsp_ready`` is high
   * - store-lane transfer
     - loads accepted from N+1 read the new bytes
   * - atomic request transfer, line in E or M
     - ``l1at_rsp_valid`` in N+6 at the earliest, when the step is accepted in N+1
   * - register read transfer
     - ``reg_rsp_valid`` in N+1
   * - counted event
     - added at the end of N+1

The cache holds a message that its channel does not take and stalls what depends on it. A grant waits in the L2 while the writeback buffer is full or the GrantAck output is occupied, a snoop while the response queue is full, and a writeback entry leaves the buffer only at its WbAck, so a stalled ``wb_`` channel or late WbAcks end by holding grants.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two load requests on one bank in one cycle
     - pipe 0 is accepted, pipe 1 refused
   * - two load misses of one line in one cycle
     - one MSHR, the same tag on both responses
   * - load misses and a store lane or atomic asking for an MSHR in one cycle
     - the loads take MSHRs first (pipe 0, pipe 1, store lanes, atomic unit), and a request that finds none left looks its line up again. A request for the line of a load miss of the same cycle looks its line up again as well
   * - a load in the M2 (fill cycle) of a grant
     - refused, because the fill writes every bank of its set
   * - a load of a line in M0 or M1 of its grant
     - miss, merged into the grant's MSHR, with the fill in its C2 or later
   * - a load and a store-lane transfer of one word
     - the load is refused in the transfer cycle and reads the new bytes from the next cycle
   * - a store-lane transfer and a grant or snoop on one set
     - a transfer up to the cycle of the operation's MA is performed first, and the operation sees the line in M with the new bytes. From M0 to the end of M1 the lane is not ready for that set
   * - a store-lane transfer and a victim readout or fill on one bank
     - the lanes are not ready in the M2 of a grant, so no lane write meets a fill
   * - a snoop and an atomic on one line
     - the snoop enters no earlier than the atomic's M2, so it sees the write of the atomic and its response carries it
   * - a grant and an atomic write in one cycle
     - cannot happen, because no grant enters in the cycle after an atomic step
   * - a grant and a snoop in one cycle
     - one is accepted, in turn. The order between them is free
   * - a snoop of a line whose WbAck arrives in its MA or M0
     - the snoop finds the writeback entry when the entry is still valid in its M0, and answers "not held" otherwise
   * - two acquires of one line
     - cannot happen: an MSHR of the line merges every later miss and ownership request

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - grant with ``gnt_err``
     - the MSHR becomes an error record of its line. Loads of the line get status 3, LR and AMOs get ``err``, and an SC fails. Store-lane payloads are accepted and dropped, each drop sets ERR_STATUS.STORE_DROPPED (ERR_STATUS.OVERFLOW when it was set already) and raises ``l1d_err``. The record answers until its MSHR is taken for a new miss, which prefers free MSHRs. A payload of the line transferred up to the C2 of that miss (cycle N) may still be dropped. In N+1 the ready of a lane whose payload rests on the record is withdrawn, so the payload is looked up again and gets an MSHR with GetM, and a payload transferred after N is written after its grant
   * - every MSHR busy
     - load status 2. Store lanes and atomics wait
   * - writeback buffer full
     - no grant accepted
   * - ``gack_``, ``srsp_`` or ``wb_`` channel not ready
     - the message is held, never dropped, and the operations that need the output wait
   * - snoop of a line not held
     - response not held, no data
   * - grant for an MSHR that sent no acquire, WbAck with no writeback outstanding, ``coh_ready`` low with a notice
     - illegal use, flagged by the bound checkers. The outcome is undefined

Cache reset
~~~~~~~~~~~

``rst_n`` is asserted asynchronously and released synchronously to ``clk``. Reset makes every line invalid, empties the MSHRs, the writeback buffer and the response queue, drops the reservation and sets every register to its reset value. The data array is not cleared. While ``rst_n`` is low every ready and valid output is low. The readies rise in the first cycle after reset is released, and a transfer in that cycle is accepted. The cache has one clock domain and is reset as a whole. Its LSQ and the L2 must be reset with it, because every outstanding acquire, grant and writeback is lost.

Cache registers
~~~~~~~~~~~~~~~

The register port has the signals and timing of the LSQ's (``reg_req_*``, ``reg_rsp_*``, "Registers" above). An offset that is not in the map reads as 0 and ignores writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - LR_HOLD
     - read/write
     - 64
     - cycles for which a snoop of the reserved line waits after an LR
   * - 0x04
     - ERR_STATUS
     - read, write one to clear
     - 0
     - bit 0 STORE_DROPPED (a store-lane transfer was dropped on an error record, drives ``l1d_err``), bit 1 OVERFLOW (another drop came while bit 0 was set)
   * - 0x08
     - ERR_LINE_LO
     - read only
     - 0
     - line address bits 31:0 of the first drop since bit 0 was last cleared
   * - 0x0C
     - ERR_LINE_HI
     - read only
     - 0
     - line address bits 49:32 of the same drop, in bits 17:0
   * - 0x10
     - BUILD
     - read only
     - per build
     - bits 7:0 L1D_SETS, 15:8 L1D_WAYS, 23:16 L1D_MSHRS, 27:24 L1D_WB_ENTRIES, 31:28 version (1)
   * - 0x20
     - LOAD_HITS
     - read/write
     - 0
     - load responses with status 0
   * - 0x24
     - LOAD_MISSES
     - read/write
     - 0
     - load responses with status 1, 2 or 3
   * - 0x28
     - LOADS_REFUSED
     - read/write
     - 0
     - cycles with a load request valid and not ready, for each pipe
   * - 0x2C
     - STORE_WRITES
     - read/write
     - 0
     - store-lane transfers written into the array
   * - 0x30
     - GETM
     - read/write
     - 0
     - GetM acquires transferred
   * - 0x34
     - FILLS
     - read/write
     - 0
     - raises of the fill port, error grants included
   * - 0x38
     - WRITEBACKS
     - read/write
     - 0
     - writebacks transferred
   * - 0x3C
     - SNOOPS
     - read/write
     - 0
     - snoops transferred
   * - 0x40
     - SNOOP_DIRTY
     - read/write
     - 0
     - snoop responses transferred with data

Counters are 32 bits and wrap. Events of one cycle are added together at the end of the next cycle, and a write loads the written value, losing the events added in that cycle. A dropped store-lane transfer in cycle N sets ERR_STATUS at the end of cycle N, and ``l1d_err`` rises in cycle N+1. A write of 1 to a bit of ERR_STATUS clears it in the cycle after the write, and ``l1d_err`` falls in the same cycle. A drop in the cycle of the clearing write sets the bit again. The C header ``sw/chl_l1d_regs.h`` gives the same map.
