Protocol models
===============

The ordering and replay protocol of the LSQ is checked with two Murphi models
in ``dv/model``, and the coherence protocol of the L1 data cache with two more
(`Cache message model`_). The message model (``chl_msg.m``) follows every message
between the unit and its neighbours at the smallest size where requests
collide, with no notion of cycles. The pipeline model (``chl_pipe.m``) steps
the unit cycle by cycle with its LQ, SQ and store-buffer tables, the load
stages S0 to S4, the store-address stages A0 to A3, and only the stalls and
bypasses that the architecture states. Both are explored exhaustively by
Rumur. ``make model`` runs them through ``dv/model/run.sh``, which writes the
generated verifiers and their logs to a build folder (first argument, default
``build/model``), prints one line per model, and fails on any error, any cover
point left unreached, a build failure or a run longer than five minutes. The
target is not part of CI.

Every rule below under `Rules`_ was a decision made while writing the models.
Where a rule changed the protocol, the model of the protocol without it is
recorded under `Counterexamples`_ with its failing trace.

Message model
-------------

Contents
~~~~~~~~

A program of four ops is dispatched in order and may be flushed and
re-dispatched. Each op owns its LQ or SQ entry, so entry indices play no part
here (the pipeline model covers them). The environment sends the messages of
the unit's ports in any order its contract allows:

* dispatch of the rest of the program as one group;
* load address, store address and store data, once per dispatched op;
* L1D load access with its hit or miss response, and fills;
* the L1D atomic port for LR, SC and AMOs (request, L1D step, response);
* commit by the ROB, in order, of completed ops;
* store-buffer drain to the L1D store port, in order;
* flush requests from the unit and flushes from the ROB, plus one flush from
  the ROB at any live position (an interrupt or mispredict);
* one write by another hart, which invalidates the line if the L1D holds it,
  and one eviction.

A message that the receiving state does not expect (store data for an entry
that has its data, an address for an entry that has its address, an atomic
response with no request outstanding) stops the run with an error.

The load search follows the architecture. A load takes the youngest older SQ
store that overlaps it, then the youngest overlapping store-buffer entry,
then the L1D. A full cover with data forwards, a full cover without data
waits on that entry's data, and a partial cover, an SC or an AMO waits until
the store has left the SQ and the buffer. When an older store address is
unknown, the load may proceed, wait for every older address (conservative
mode) or wait on one older store (a prediction); all three are explored. A
fill that arrives between a miss and its response readies the load at the
response. Invalidations and evictions mark every load that has passed its
search, whatever its data source. Loads check younger marked loads when they
issue. FENCE, LR and AMOs with aq check younger marked loads when they
complete. A resolving store flushes the oldest younger overlapping load that
has passed its search, unless that load forwarded from a younger store by ROB
position. The store buffer may coalesce a committing store into its youngest
entry, so both builds of the buffer are covered.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Program
     - two loads and two SQ ops, in five of the six orders
   * - SQ op pairs
     - store and store, store and FENCE, FENCE and store, LR and SC,
       AMO.aq and store, store and AMO
   * - Addresses
     - one line of two bytes; a load reads byte 0 or both bytes; the two
       stores of a store and store program write byte 0 each, byte 0 and
       byte 1 in either order, or byte 0 and both bytes in either order;
       every other SQ op and the other hart's write cover both bytes
   * - Store buffer
     - two entries
   * - MSHR
     - one
   * - Events
     - one ROB flush, or one remote write and one eviction, chosen per
       program; store and store programs get only the second choice

Checks
~~~~~~

Each value carries the identity of the write that produced it, and every
write that reaches memory gets a coherence rank.

* Data: a retired load, LR or AMO returns the youngest older store in program
  order or a write ranked after it, never a younger store.
* Same-address order: a retired load never returns a write ranked before the
  one returned by an older load, LR or AMO to the same byte.
* Fences and acquire: a load after a FENCE or an AMO with aq returns a write
  ranked no lower than memory when that op completed.
* Store-load order: no load retires with data taken before an older
  overlapping store resolved, from a store older than that one.
* Atomics: an SC succeeds only if memory still holds the value its LR read,
  and its result agrees with whether it wrote.
* Drain: every committed store reaches memory exactly once and in program
  order, and the buffer holds only committed stores.
* Flush requests always name a live load.
* Deadlock: every reachable state either finishes the program or has an
  enabled step. The remote write and eviction cannot enable a step that was
  not already enabled, and the flush is run without them, so no hang is
  hidden by an optional event.

Cover points confirm that the collisions of interest are reached: each of the
flushing checks fires, an SC fails after losing its reservation, a store
coalesces, a load forwards from the buffer, a fill beats the miss response,
loads wait on data and on a drain, and an executed SC or AMO sits at the head
while the ROB could flush.

Left out
~~~~~~~~

Programs with both loads ahead of both SQ ops, loads of byte 1 alone, the
other store byte patterns, and the extra ROB flush in store and store
programs were left out to keep the run within five minutes. Also left out
are line-crossing accesses, FENCE.TSO and fences other than
``fence rw,rw``, LR with aq, exceptions, bank conflicts, reset, the register
block, more than one line, and the timing of every message (the pipeline
model covers timing).

Pipeline model
--------------

Contents
~~~~~~~~

Each rule of the model is one clock cycle. The values written in a cycle are
seen from the next cycle, as in the RTL. In one cycle the environment may make
one transfer on the core ports (dispatch of the next group, a load address,
a store address or store data), one L1D or coherence event (a fill, the remote
write of line A, an eviction of line A) and one ROB flush (at the unit's
request, or at a live SQ op). The ROB retires up to two completed ops every
cycle it can, and the store buffer drains up to two entries every cycle its
port is ready. The port is not ready for a line with a fill outstanding.

The model holds the tables the RTL holds: LQ entries with ROB position,
address, snapshot mask, split point, predicted SQ index, stage, recorded
address, forward source, wait condition and mark; SQ entries with address,
``addr_ready``, ``data_ready`` and completion; store-buffer entries; the A1
and A2 latches with the candidate vector; the flush request register; the
L1D lines, MSHR and memory. The timing follows the architecture:

* S1 searches with the masks and addresses of the start of the cycle, selects
  the youngest older match with two leading-one detectors split at the load's
  split point, accesses the L1D and records the address at the end of the
  cycle. S2 reads the selected entry, runs the predictor and load-load
  checks and records the forward source. S3 completes or writes the wait
  condition. S4 writes back.
* A0 writes the store address at the end of the cycle. A1 searches the loads
  recorded by then, A2 drops loads that forwarded from a younger store by ROB
  position and picks the oldest, and A3 outputs the flush request and the
  store completion.
* Waits are levels, qualified by the snapshot-mask bit of the SQ entry they
  name. Store data and fills wake waiting loads in the cycle they arrive, the
  two oldest ready loads are picked in that cycle and enter S0 in the next.
* An invalidation or eviction transferred in cycle N changes L1D accesses
  from N+1 and marks recorded loads in N+1.
* A flush kills in one cycle, drops the pipe stages, picks, candidates and
  requests of killed entries, and rolls both tails back. Transfers in that
  cycle for killed ops are dropped.
* An SQ entry keeps its contents for two cycles after commit, so a load that
  selected it in S1 reads it in S2. A store-buffer entry is reused no earlier
  than two cycles after it drains.

ROB positions start at 2 in a four-entry ROB, so every run compares ages
across the wrap.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Tables
     - LQ 2, SQ 2, store buffer 2, ROB 4, one MSHR, two load pipes
   * - Addresses
     - two lines (A and B); every access covers its whole line
   * - Programs (``|`` ends a dispatch group)
     - ``S0 | S1 L0 | L1``; ``S0 | L0 S1 | S2`` where S1 takes its address
       and data from L0 and L0 has a predicted SQ index (none, 0 or 1);
       ``S0 | FENCE | L0 L1``. L1, and S0 of the fence program, use line A
       or B; every other op uses line A
   * - Events
     - one flush at an SQ op, or one remote write and one eviction of line A,
       chosen per program

Checks
~~~~~~

The data, same-address order, fence, store-load order and drain checks of the
message model apply, by line. In addition:

* every set snapshot-mask bit names a valid SQ op older than the load;
* every live op holds exactly its own LQ or SQ entry, and the entries between
  each head and tail are exactly the live ones, after every flush;
* ROB age compares agree with program order at every flush;
* deadlock: a state whose every step leaves it unchanged is an error, and the
  finished program toggles a flag so that it is not one.

Cover points confirm the corner cases: a store resolves while a younger
same-line load is in S1; an invalidation between two same-line loads that
performed out of order triggers the load-load flush; a flush kills a store
whose data a load waits on; store data arrives while its load is in S1, S2 or
S3; a fill lands while a missing load is in S1, S2 or S3, and wakes a load
that found no free MSHR; an invalidation marks a forwarded load; the reverse
search flushes a load whose forward source has committed; two older stores
match one load; the predictor names an SQ entry outside the snapshot; a store
commits in the cycle a load is allocated; a fence flushes a load marked in its
own cycle.

Left out
~~~~~~~~

Programs with S1 or S2 on line B were left out to keep the run within five
minutes. Also left out are partial overlaps and the drain wait, LR, SC and
AMOs, store-buffer coalescing and conservative mode, whose protocol the
message model checks, and line-crossing accesses, bank conflicts, more than
one MSHR, reset and the registers. Each load address arrives on the pipe
numbered like its LQ entry, and at most one transfer a cycle is made on the
core ports, which leaves out two load addresses in one cycle (two replays can
still enter S1 together). The ROB always retires as early as it can.

Rules
-----

The specification must state each of these rules. The first column is the
name the counterexamples use.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Statement
   * - R1
     - The L1D keeps a line valid after a store-port write to it (write
       allocate), so a later remote write to the line is reported on the
       coherence port. A remote write to a line the L1D does not hold is not
       reported.
   * - R2
     - When a store-port write and a coherence transfer meet on one line in
       one cycle, the L1D performs the write first, then the invalidation,
       and the invalidation marks loads as usual.
   * - R3
     - The acquire check of a FENCE, LR or AMO includes the marks that an
       invalidation or eviction transferred in the previous cycle writes in
       the current cycle.
   * - R4
     - A load's snapshot mask is split at the load's own SQ position, the SQ
       tail plus the number of older SQ ops in its dispatch group, never at
       the tail of the allocation cycle.
   * - R5
     - Every wait on an SQ index (linked data or predicted address) and the
       S2 predictor check are qualified by the load's snapshot-mask bit for
       that entry. A clear bit counts as satisfied, so a load never waits on
       a younger store that reused the index.
   * - R6
     - LR, with or without aq, runs the acquire check when it completes, so
       a younger same-address load marked by an invalidation is flushed no
       later than the LR's completion.
   * - R7
     - From the cycle an SC or AMO is at the ROB head until it commits, the
       ROB does not flush its position, unless it completed with an
       exception. An LR at the head may be flushed, and the unit drops its
       late atomic response.
   * - R8
     - The L1D holds the reservation. LR sets it in the L1D step that reads
       memory; an invalidation or eviction of the line, or any SC, clears
       it. The SC reservation check and the SC write are one L1D step, and
       the atomic response carries success or failure.
   * - R9
     - An SQ entry keeps its address, data and ``data_ready`` until it is
       reused, two cycles after commit. A load that selected it in S1 in the
       commit cycle forwards its data and records the store's ROB position as
       its forward source.
   * - R10
     - Fills are compared from S1 through S3 inclusive. A miss with an MSHR
       is ready at S3 if a fill with its tag was seen in that window; a miss
       without an MSHR is ready if any fill was seen.
   * - R11
     - A load that waits on an SC or AMO as its youngest older match is
       released when that op commits, whether or not an SC wrote.
   * - R12
     - In a flush cycle, transfers on the load-address, store-address and
       store-data ports for killed ops are dropped without error. Flush
       requests produced in that cycle for killed loads are discarded, the
       reverse-search candidates of killed loads are cleared, and a killed
       store leaves the store-address pipe.
   * - R13
     - The ROB does not commit an op at or younger than a visible flush
       request, and never commits an op in the cycle it flushes that op.
   * - R14
     - The unit makes progress when a store's address and data arrive only
       after every older load has written back, and when the L1D store port
       holds ready low for a line with a fill outstanding.
   * - R15
     - LR, SC and AMOs take their address through the store-address port, SC
       and AMOs their operand through the store-data port. A FENCE has
       neither and is complete on execution.

Results
-------

Measured by ``make model`` on the 8-core build machine while other jobs
shared it (load average 51 to 77), so the times vary with that load:

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time (s)
     - Result
   * - ``chl_msg``
     - 5,641,440
     - 108
     - pass, all cover points reached
   * - ``chl_pipe``
     - 1,091,552
     - 100
     - pass, all cover points reached

Counterexamples
---------------

Each trace below was found by the model without the rule named, and the
model with the rule passes. Steps of the message model are listed in order;
steps of the pipeline model are numbered by cycle. The other hart's write is
called the remote write.

Write without allocate (R1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Program ``sd x; fence rw,rw; ld x; ld``, message model (the last load plays
no part).

#. All three ops are dispatched and the store gets its address and data.
#. The load searches the SQ and forwards the store's data.
#. The store commits and drains, and the L1D does not keep the line.
#. The remote write to x is not reported, since the L1D holds no copy.
#. The fence executes with the buffer empty and finds no marked load.
#. The load retires with the store's data, although the remote write, newer
   than the store and older than the fence, must be seen.

Plain LR (R6)
~~~~~~~~~~~~~

Program ``lr x; ld x; ld x; sc x``, message model.

#. The first ``ld x`` hits and reads the old value while the LR waits for
   the head.
#. The remote write invalidates x and marks the load.
#. The LR executes at the head and reads the new value. Without R6 only an LR
   with aq checks marked loads.
#. The load retires with the old value after an older LR returned the new
   one.

SC or AMO flushed at the head (R7)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Program ``amoadd.aq x; ld; ld; sd``, message model.

#. The AMO executes at the head, writes x and completes.
#. The ROB flushes at the AMO's position before committing it.
#. The AMO is dispatched again and executes again, so x is written twice.

Reservation held in the LSQ (R8)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Program ``lr x; sc x; ld; ld``, message model, with the reservation kept in
the unit and checked there before the SC write is sent to the L1D.

#. The LR executes, sets the reservation and commits.
#. The SC reaches the head, finds the reservation set and sends its write to
   the L1D atomic port.
#. The remote write invalidates x and clears the reservation, too late.
#. The L1D performs the SC write after the remote write and the SC reports
   success, so the LR and SC were not atomic.

Split at the allocation tail (R4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Program ``S0 | S1 L0 | L1``, all on line A, pipeline model.

#. Cycle 0: S0 is dispatched into SQ 0.
#. Cycle 1: S1 and L0 are dispatched. S1 takes SQ 1, and L0's mask holds
   both entries, split at the allocation tail (1).
#. Cycles 2 and 3: S0 and S1 receive address A.
#. Cycle 4: L0 receives address A.
#. Cycle 5: L0 is in S1 and both entries match. The lower detector finds SQ 0
   below the split and selects S0. S0's data arrives.
#. Cycles 6 to 8: L0 forwards S0's data and writes back.
#. L0 retires with S0's data, although S1 is its youngest older store.

Unqualified predicted wait (R5)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Program ``S0 | L0 S1 | S2`` with L0 predicted to depend on SQ 1, pipeline
model. The prediction names SQ 1 because the set's last store was there
before; in this program SQ 1 is S1, which is younger than L0 and takes its
address from L0.

#. Cycles 0 and 1: S0 is dispatched into SQ 0; L0 and S1 are dispatched,
   S1 into SQ 1. L0's mask holds SQ 0 only.
#. Cycle 2: L0 receives address A; it is in S1 in cycle 3.
#. Cycle 4: the S2 predictor check finds SQ 1's address unknown, and L0
   waits for it.
#. S1 waits for L0's result, so neither makes progress. (The model's trace
   first has S0 resolve past L0, which flushes and reissues L0; the reissued
   L0 reaches the same wait.)

Fence check without the pending marks (R3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Program ``S0 | FENCE | L0 L1``, S0 and L0 on line A, pipeline model.

#. Cycles 0 to 2: the three groups are dispatched.
#. Cycle 3: S0 receives address A. Cycle 4: L0 receives address A.
#. Cycle 5: S0's data arrives while L0 is in S1 and selects S0.
#. Cycle 6: S0 commits; L0 forwards in S2.
#. Cycle 7: S0 drains to the L1D and the remote write to A is transferred;
   L0 completes.
#. Cycle 8: the mark for L0 is written; the fence executes at the head with
   the buffer empty, reads only the marks of the start of the cycle and
   flushes nothing.
#. L0 retires with S0's data, although the remote write precedes the fence.

Same-cycle drain and remote write (R2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Same program, pipeline model, with an L1D that decides whether to report a
remote write from the line's state at the start of the cycle.

#. Cycles 0 to 4: the store and fence groups are dispatched, S0 receives
   address A (cycle 2) and data (cycle 4), and the load group is dispatched
   (cycle 3).
#. Cycle 5: L0 receives address A and S0 commits into the store buffer.
#. Cycle 6: L0 is in S1 and selects the buffer entry; the entry drains to
   line A, which the L1D did not hold, and the remote write to A is
   transferred in the same cycle. The L1D keeps the line with the remote
   value and reports nothing.
#. Cycle 7: the fence executes and finds no marked load.
#. L0 retires with S0's data, although the remote write precedes the fence.

Cache message model
-------------------

The MESI protocol between the L1 data cache and the L2 home is checked with a
Murphi model of its messages, run by ``make model`` with the LSQ models. It
holds two caches and the home with its directory, all for one line, and has no
notion of cycles. Rumur explores it exhaustively with deadlock detection on
states that have no enabled step.

Message model contents
~~~~~~~~~~~~~~~~~~~~~~

Each cache holds its line state (M, E, S or I) with the data of its copy, at
most one acquire (GetS, or GetM with or without a copy in S), and at most one
writeback entry (PutM with data, or PutE) that waits for its WbAck. An acquire
requested while the line is in the writeback entry is held and sent when the
WbAck arrives. The free actions of a cache are:

* a load, which reads a copy in M, E or S and otherwise requests GetS unless
  an acquire is outstanding;
* a store, which writes a copy in E or M (the line becomes M) and otherwise
  requests GetM, unless an acquire is outstanding. A store to a line with a
  GetS outstanding waits for that grant;
* an eviction in every valid state, including S with a GetM outstanding. M
  sends PutM with the data, E sends PutE, and S leaves silently.

The cache answers grants, snoops and WbAcks as the table below states. A grant
is installed and acknowledged in one step, and a snoop changes the line and
sends its response in one step.

.. list-table::
   :header-rows: 1

   * - Message
     - Line
     - Action and answer
   * - grant S or E
     - I, or S with GetM outstanding
     - installs the granted state with the grant's data, sends GrantAck
   * - grant with error
     - any
     - installs nothing (a copy in S stays), sends GrantAck
   * - ToS
     - M
     - line to S, held and dirty with the data
   * - ToS
     - E or S
     - line to S, held and clean
   * - ToI
     - M
     - line to I, held and dirty with the data
   * - ToI
     - E, or S with or without a GetM outstanding
     - line to I, held and clean. A GetM stays outstanding and its grant
       brings the data
   * - ToS or ToI
     - I, in the writeback entry
     - held, dirty with the entry's data for PutM, clean for PutE. The entry
       is not changed and answers every snoop the same way until its WbAck
   * - ToS or ToI
     - I, not in the writeback entry
     - not held, whether or not an acquire is outstanding
   * - WbAck
     - writeback outstanding
     - frees the entry and sends an acquire held behind it

The home keeps the memory copy and a directory of one owner (a cache in E or
M) and a set of sharers. It serves one acquire at a time. For a GetS it snoops
the owner with ToS, for a GetM it snoops the owner and every listed sharer
with ToI, never the requester, and it grants once every response has arrived.
A response that is held and dirty writes memory. After ToS a cache that
answered held is listed as a sharer and one that answered not held is
removed, and after ToI the cache is removed. A grant always carries memory.
The home may grant S to any GetS, E to a GetS when no other cache is listed,
E to every GetM, and an error to any acquire. An E grant makes the requester
the owner and clears the sharers, an S grant adds the requester, and an error
grant changes nothing. The home snoops no cache between a grant to it and its
GrantAck, but it may start other transactions, including another acquire of
that cache. It takes GrantAcks, snoop responses and writebacks at any time.
A writeback from the listed owner removes the owner, and a PutM writes
memory. A writeback from any other cache is stale and changes nothing. Every
writeback gets a WbAck.

Each cache has its own seven channels (acquire, grant, GrantAck, snoop, snoop
response, writeback and WbAck). Each channel is in order, and no channel is
ordered against another. A sender waits while a channel is full, so a full
GrantAck or response channel holds back the grant or snoop behind it. A
message that its receiver's state does not expect stops the run with an error:
a grant without an acquire, a GetS grant to a line already held or an S grant
to a GetM, a WbAck without a writeback, a GrantAck without a grant, a snoop
response without a snoop, an acquire from the owner and a response "not held"
from the owner.

Message model sizes
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Caches
     - two, one line
   * - Acquires
     - one outstanding per cache
   * - Writeback entries
     - one per cache
   * - Channels
     - seven per cache, three messages deep
   * - Data
     - a version number from 0 to 3, advanced by one (modulo 4) by every
       store

Message model checks
~~~~~~~~~~~~~~~~~~~~

Every store writes the next version, and the model keeps the latest one.

* Single writer or multiple readers: when a cache holds the line in M or E,
  the other cache holds it in I.
* The directory lists every copy: a cache in M or E is the owner, and a cache
  in S is a sharer or the owner.
* Data: every load returns the latest version. Every dirty snoop response,
  every PutM from the owner and every grant with data carry the latest
  version.
* Every acquire gets exactly one grant, every grant exactly one GrantAck and
  every writeback exactly one WbAck, counted over the channels and the home's
  transaction. An acquire is held only behind a writeback entry.
* Deadlock: no reachable state is without an enabled step. A load of a valid
  copy is always enabled, so this finds only states in which both caches
  wait. The progress properties find a single cache that can no longer
  proceed.
* Progress: from every reachable state, each cache can reach a state in which
  it completes a load (a copy in M, E or S) and one in which it completes a
  store (a copy in M or E). These are Rumur liveness properties.

Cover points confirm that the races are reached: an acquire held behind its
line's WbAck, a store upgrading a copy in S, an eviction of S with its GetM
outstanding, a snoop invalidating S with its GetM outstanding, a GetM grant
replacing the copy in S, a GetS granted E, an error grant, snoops answered
from a PutM and from a PutE entry, a writeback entry answering a second snoop,
a snoop meeting an acquire held behind the writeback, a snoop finding an
acquire outstanding and no copy, an acquire from a listed sharer, the owner's
writeback arriving while its snoop is outstanding, stale PutM and PutE
dropped, a snoop waiting for a GrantAck, and a full GrantAck channel holding
back a grant.

Left out of the message model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model has one line, so victims of other lines, the sharing of the
writeback entries between lines, the in-order WbAck of several entries and a
grant's wait for a free writeback entry are not checked. Also left out are
more than two caches, MSHR merging, the error record after an error grant
(a later load acquires again), the coherence notices to the LSQ, atomics and
the reservation, the LR hold and the grant hold, and every cycle (the cache's
pipeline model covers timing). The home sends ToS only to the owner, so the
answer of a line in S to ToS is never exercised. The progress properties
state that a load and a store can complete, not that a waiting store will
complete under every order of events, which is left to the grant hold and
the pipeline model of the cache. A copy that is stale by a multiple of four stores is not told apart from
a current one, but a copy that is one store behind is, and the model reaches
that case first.

Message rules
~~~~~~~~~~~~~

The specification must state each of these rules.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Statement
   * - R16
     - Every grant without error carries the whole line, also a GetM grant to
       a cache listed as a sharer, and the install writes it over a copy in S.
       The copy may have left by a silent eviction or a snoop while the GetM
       was outstanding.
   * - R17
     - The home grants E to a GetS only when no other cache is listed as
       owner or sharer. A sharer that evicted its copy silently still counts,
       because the directory cannot tell.
   * - R18
     - The home sends no snoop to a cache between a grant to it and its
       GrantAck. Other transactions, and a new acquire from that cache, are
       not held back.
   * - R19
     - Every grant is acknowledged, an error grant included. An error grant
       changes no directory entry of the requester, and the holders removed
       by the snoops of its GetM stay removed.
   * - R20
     - A PutM or PutE from a cache that is not the listed owner is stale. It
       is acknowledged, its data is dropped and the directory is not changed,
       so a cache listed as a sharer stays listed.
   * - R21
     - The home may take a writeback during a transaction, also from an owner
       that it has snooped. The response that follows is taken as usual. The
       model also passes with a home that takes writebacks only between
       transactions.
   * - R22
     - A snoop of a line in the writeback buffer is answered from the buffer
       as if the line were held, dirty with the data for PutM and clean for
       PutE. Every snoop is answered this way until the WbAck, and the entry
       is not changed. A cache that answered ToS from the buffer is listed as
       a sharer. The model also passes when later snoops are answered "not
       held", but that needs a state bit per entry.
   * - R23
     - The cache accepts snoops whatever its MSHRs hold. A line with an
       acquire outstanding and no copy answers "not held", and a copy in S
       with a GetM outstanding is invalidated and answers held and clean.
   * - R24
     - An acquire of a line in the writeback buffer is sent only after that
       entry's WbAck, so the home never receives an acquire from the listed
       owner. The cache accepts a WbAck in every cycle.
   * - R25
     - A line in S is evicted silently. The home never sees a PutS.
   * - R26
     - A response "not held" from the listed owner and an acquire from the
       listed owner are illegal, and the home's checkers flag them.

Message model results
~~~~~~~~~~~~~~~~~~~~~

Measured with the verifier options of ``make model`` (deadlock detection on
states with no enabled step, no state packing) on the 8-core build machine at
a load average of 6:

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time (s)
     - Result
   * - cache message model
     - 171,904
     - 3
     - pass, all cover points reached, progress properties hold

Message counterexamples
~~~~~~~~~~~~~~~~~~~~~~~

The model with the rules above passed at its first complete run. Each trace
below was found by the model with the rule named removed, and each is the
sequence of a directed test. Caches are named A and B, versions v0 to v3.

Snoop before the GrantAck (R18)
'''''''''''''''''''''''''''''''

#. A and B miss on loads and send GetS.
#. The home serves A, which is alone, and grants E.
#. The home serves B and snoops A with ToS before A's GrantAck.
#. The grant has not reached A, which has a GetS outstanding and no copy, so
   A answers "not held".
#. A installs E. The home drops A from the directory, which now misses A's
   exclusive copy, and can grant B another one.

The test ``model_msg_snoop_before_gack`` drives this sequence with the rule in place.

Writeback entry answering "not held" (R22)
''''''''''''''''''''''''''''''''''''''''''

#. A and B send GetS. A is granted E, installs it and stores v1 (M).
#. A evicts the line, and its PutM with v1 waits in the writeback channel.
#. The home serves B and snoops A with ToS.
#. A answers "not held" from its writeback entry. The home keeps memory at v0
   and grants B S with v0, which is stale. (With the home's check of R26 in
   place, the run stops one step earlier at the owner's "not held".)

The test ``race_snoop_writeback`` drives this sequence with the rule in place.

Acquire not held behind the writeback (R24)
'''''''''''''''''''''''''''''''''''''''''''

#. A sends GetS, is granted E and installs it.
#. A evicts the line with PutE, then misses on a load and sends GetS at once.
#. The home takes the GetS before the PutE, from a cache that it still lists
   as the owner, which R26 flags. Without that check the home grants A S
   while it still lists A as the owner.

The test ``race_acquire_writeback`` drives this sequence with the rule in place.

Snoop refused while an acquire is outstanding (R23)
'''''''''''''''''''''''''''''''''''''''''''''''''''

#. A sends GetS and B sends GetM. A is granted S and installs it.
#. A stores, sends GetM for its copy in S, and evicts S silently.
#. The home serves B's GetM and snoops A, still a listed sharer, with ToI.
#. A does not accept the snoop while its GetM is outstanding. The home waits
   for A's response and A waits for the home, so no step is enabled.

The test ``race_snoop_s_getm`` drives this sequence with the rule in place.

Grant without data to a listed sharer (R16)
'''''''''''''''''''''''''''''''''''''''''''

#. A sends GetS, is granted S and installs it.
#. A stores, sends GetM for its copy in S, and evicts S silently.
#. The home sees a GetM from a listed sharer and grants E without data.
#. A has no copy to make E.

The test ``model_msg_grant_to_sharer`` drives this sequence with the rule in place.

E granted over a listed sharer (R17)
''''''''''''''''''''''''''''''''''''

#. A and B send GetS. A is granted S and installs it.
#. The home serves B and, seeing no owner, grants E and clears the sharers.
   The directory no longer lists A's copy in S, and B is about to install E
   beside it.

The test ``model_msg_gets_shared`` drives this sequence with the rule in place.

Stale writeback taken (R20)
'''''''''''''''''''''''''''

#. A sends GetS and B GetM. A is granted E, stores v1 and evicts it with PutM
   v1, then misses on a load (GetS held behind the writeback entry).
#. The home serves B's GetM and snoops A with ToI. A answers from its entry,
   dirty with v1, and the home grants B E with v1.
#. B stores v2 and evicts it with PutM v2, which the home takes from its
   owner, so memory holds v2.
#. The home then takes A's PutM v1 as if it came from the owner, so memory
   holds v1 again.
#. A's WbAck releases its GetS, and the home grants S with v1, which is
   stale.

The test ``model_msg_stale_writeback`` drives this sequence with the rule in place.

Error grant without GrantAck (R19)
''''''''''''''''''''''''''''''''''

#. A sends GetS and B GetM. A is granted S and installs it.
#. A stores, sends GetM for its copy in S, and evicts S silently.
#. The home answers A's GetM with an error grant, and A sends no GrantAck.
#. A misses on a load and sends GetS. The home serves B's GetM and must snoop
   A, still a listed sharer, but waits for A's GrantAck, which never comes.
   A's GetS waits behind B's transaction, so no step is enabled.

The test ``model_msg_error_grant`` drives this sequence with the rule in place.

Eviction of S with PutS (R25)
'''''''''''''''''''''''''''''

#. A sends GetS, is granted S and installs it.
#. A stores and sends GetM for its copy in S.
#. A evicts S with a PutS, which waits in the writeback channel.
#. The home serves the GetM, grants E and lists A as owner. A installs E.
#. The home takes the PutS from its owner and removes A, which holds E.

The test ``review_l3_silent_evict`` drives this sequence with the rule in place.
