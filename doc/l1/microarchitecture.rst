=================================
Yucay-WS L1 Microarchitecture
=================================

1. Organization
===============

The L1 block is built from the units below. Each unit is one module, and the
top ``yws_l1`` only connects them. Signal names carry the stage that registers
them as a suffix (``_q``, ``_a``, ``_c``, ``_t1``, ``_t2``, ``_d1``, ``_d2``,
``_w``, ``_m`` for the memory side and ``_x`` for none).

====================== ======================== ==============================================================
Unit                   Module                   Holds
====================== ======================== ==============================================================
Request intake         ``yws_l1_req``           request queue, credits, lane address add, checks, window table, shared matrices
Coalescer              ``yws_l1_coalesce``      access formation, reservations, FENCE wait, arbitration of fills, replays and accesses
Store route            ``yws_l1_store_route``   highest lane's data for every word or bank
Lookup                 ``yws_l1_lookup``        T1 and T2 registers, the tag unit and the PRT, T2 commands
Tag unit               ``yws_l1_tag``           tags, valid and reserved bits, pseudo-LRU, hit and miss, the decision
PRT                    ``yws_l1_prt``           line entries, waiter lists, waiter RAM, replays, fill checks
Data array             ``yws_l1_data``          32 banks, bank address crossbar, lane data crossbar
Memory interface       ``yws_l1_mem``           memory request FIFO, slot count, write count, fill buffer
Response               ``yws_l1_resp``          accept FIFO, writeback records, writeback port
Control registers      ``yws_l1_csr``           APB3 slave, counters, error log, interrupt
====================== ======================== ==============================================================

The RAM wrappers ``yws_ram_1rw`` and ``yws_ram_1r1w``, the FIFO
``yws_fifo``, ``yws_lowest_set`` and the reset synchronizer ``yws_reset_sync``
are shared with the issue engine. Both RAM wrappers are behavioural arrays in
simulation and macro tilings when ``YWS_ASAP7`` is defined.

2. Pipeline
===========

A request handshaken in cycle ``t`` moves through the stages below when
nothing stalls it.

====== ======= ==================== ==============================================================
Stage  Cycle   Unit                 Work
====== ======= ==================== ==============================================================
Q      t       request intake       push into the 4-entry request queue
A1     t+1     request intake       queue head, lane address add ``addr[l] + imm``, registered
A2     t+2     request intake       opcode decode, alignment and window checks, line, bank and row per lane, same-bank and same-word matrices, registered
C      t+3     coalescer            access formation, reservations, choice of replay, access and fill
T1     t+4     lookup               set index and line to the tag unit and PRT, view of the set and the line's entry
T2     t+5     lookup               hit and miss, decision, state update, memory request, data and response commands, registered
D1     t+6     data array           bank addresses and enables, reads, store and fill writes, memory FIFO push
D2     t+7     data array           bank words routed to lanes, into the writeback record
W      t+8     response             record released to the writeback port
====== ======= ==================== ==============================================================

The queue, the A1 register and the A2 register form a pipeline with
valid/ready between them and no bubble. C holds the head request while it
forms its accesses and takes the next request in the cycle its last access
leaves, so a request of one access leaves C in one cycle. From C onwards the
pipeline never stalls. Each access leaves C with the reservations it needs and
then advances one stage per cycle.

3. Request Intake
=================

The request queue has ``REQ_DEPTH`` entries. A pending-credit counter starts
at ``REQ_DEPTH`` in reset and gains one for every request that leaves the
queue, and a registered pulse on ``l1_ws_credit_q`` spends one per cycle.

A1 adds the immediate to every lane address. A2 reads the warp's window from a
table of 48 registers, written from the window port, and checks every lane. A
window base is a whole number of rows, so the shared bank of a lane is its own
word bits and only the row takes an add. A2 also forms, for shared requests,
the same-bank and same-word matrices over every pair of performed lanes, and
it reports at most one error per request, for its lowest lane with an error.

4. Coalescer
============

4.1 Access formation
--------------------

A global access takes every remaining lane in the line of the lowest remaining
lane. A shared pass takes a lane when the lowest remaining lane of its bank
names the same word, which is one AND-OR over a row of each matrix, so every
bank serves one word per pass. The store route picks, for every word of a
global line or every bank of a shared pass, the data of the highest lane that
names it. A request with no performed lane and a request with an undefined
opcode take one access of kind ``ACCESS_NONE``, and a FENCE one access of kind
``ACCESS_FENCE``.

4.2 Arbitration
---------------

One access leaves C per cycle, chosen by the priority below. A fill is written
in D1 of the cycle it is paired with.

===== ========================================================================
Order Choice
===== ========================================================================
1     The oldest buffered fill alone, when it has waited ``FILL_WAIT_LIMIT`` cycles
2     A waiter replay from the PRT, when a writeback record is free
3     The next access of the head request, when its reservations are available
4     The oldest buffered fill alone, when nothing else goes
===== ========================================================================

The fill also rides with the replay or the access of choices 2 and 3 when the
banks of its sectors and the banks of the access's lanes do not overlap. Hit
or miss is known only at T2, so every lane counts, even one that will miss. The
overlap is formed from registered inputs, the fill's sectors against the top
two bank bits of every lane, so it adds one AND and one reduction behind the
grouping. A FENCE or an empty access uses no bank and always takes the fill
along. At most one access and one fill reach the banks in a cycle, and never
in one bank, so the banks never arbitrate. The wait count of the oldest fill
clears whenever it goes, so every fill is written within
``FILL_WAIT_LIMIT + 1`` cycles of reaching the head of the fill buffer.

4.3 Reservations and stalls
---------------------------

An access takes its reservations with one-cycle pulses as it leaves C. The
first access of every request takes an accept slot, the first access of a load
also takes a writeback record, a replay takes a record and every global access
takes a memory request slot. A global access pushes at most one request, so
the slots reserved for the accesses in T1 and T2 keep every push inside the
FIFO. Checking only that the FIFO is not full at C would let a third access
meet a full FIFO at T2. An access whose reservation is not available
stays in C. A replay that waits for a record lets an access of the head request
go ahead if that access needs nothing unavailable.

A FENCE leaves C only when the memory interface reports no write outstanding
and no global store is in T1 or T2. The coalescer keeps this two-stage store
history itself, because a store reaches the memory FIFO only in D1. The memory
interface counts a write pushed in the current cycle as outstanding already, so
a store in D1 is covered by its report. These reservations and the FENCE wait are the only stalls
of the block. None of them holds back fills, replays or write
acknowledgements.

5. Lookup
=========

5.1 Tag unit and PRT
--------------------

The tags, sector valid bits, reserved bits and the pseudo-LRU bits (3 per set)
are flops, 64 sets of 4 ways. The PRT keeps its 32 line entries (state, line,
way, sectors requested, sectors arrived) and the head, tail and next pointers
of its waiter lists in flops, and the 64 waiter records in ``yws_ram_1r1w``,
so a waiter can be written at T2 in the cycle a replay reads another one.

At T1 the access's set and line select the view of the set and the line's
entry. At T2 the tag unit decides the access as the Yucay-WS L1 Interface
Specification (section 4.2) states, the PRT allocates, merges, closes and
frees, and the fill of the cycle marks its sectors arrived. The result is
registered into three commands for D1: the data-array command, the response
command and the memory request.

5.2 Forwarding from T2 to T1
----------------------------

State written at T2 is merged into the view taken at T1 before it is
registered, so the access that reaches T2 next sees every decision ahead of
it. The paths are listed below.

==================================== ==========================================================
State written at T2                  Seen by the access in T1
==================================== ==========================================================
Tag replaced by a victim             the new tag and no valid sector in that way
Valid bits set by a fill             the set's valid bits, when the fill's row is in its set
Valid bits cleared                   by a store, an LD_BYPASS or a victim in its set, and by a FENCE in every set
Reserved bit set or cleared          by an allocation, or by the last replay of an entry
Pseudo-LRU bits                      the set's next victim
Entry allocated                      a matching entry for its line, open or closed
Entry closed                         by a store to its line, or by a FENCE for every entry
Sectors requested and arrived        the entry's sectors, so completion is exact
Entry retired                        no entry for its line
Free entries, waiters and counts     the allocations and releases of the cycle
Waiting bits and recorded sets       the bit and set written by the decided access
Hold                                 the warp holding, its recorded set and the start of its count
==================================== ==========================================================

The tag unit's checker compares the registered view with the flops in every
cycle, so a missing path shows up as an assertion.

5.3 Replays and retirement
--------------------------

When a fill completes an open or closed entry at T2, the PRT walks the entry's
list and offers one waiter per cycle on the replay port, with the entry's row
and a flag on the last waiter. The first replay reaches C no earlier than the
cycle after the fill's T2, so it reads the row after the fill has written it.
A replay passes T1 and T2 without a decision, reads its lanes' words from the
row at D1 and frees its waiter record as it passes T2. The last replay retires
the entry and clears the way's reserved bit.

5.4 Progress hold
-----------------

The tag unit keeps a waiting bit and a recorded set for each of the 48 warps,
written at T2 by every decided access of that warp. The hold is an active bit,
the holder's warp number and recorded set, and a count of the cycles since it
started, limited to ``HOLD_LIMIT``. Between holds the warp number keeps the
last holder, and its reset value of 47 makes the first search start at warp 0.

The next holder is found with ``yws_lowest_set`` among the waiting warps above
the last holder, else among all waiting warps. Two such searches run from the
flops, one over every waiting warp and one without the warp decided at T2. The
decision only selects between them, taking the second when the decided warp
stops waiting in that cycle, so no search lies behind the decision. The hold
starts in the cycle after the search, which is why it can start two cycles
after a warp's first reject.

An access of another warp is checked against what the hold keeps, as the
Yucay-WS L1 Interface Specification states (section 6.2). To keep these checks off the T2 decision's
critical path, every term they use comes from a flop. The PRT keeps counts of
its free entries and free waiters beside its free masks, moved by the
allocations, merges, replays and retirements of T2, so that two free is a
compare of the count. The holder's recorded set has a flop of its own, and the
unreserved ways of the access's set come from the view registered at T1.

6. Data Array
=============

The array has 32 banks of 512 rows of 32 bits. Each bank is one
``yws_ram_1rw`` of depth 512, built from two ``fakeram7_256x32`` macros in the
ASAP7 build. Rows 0 to 255 hold the cache, at row ``{set, way}``, and rows 256
to 511 hold shared memory. At D1 each bank gets at most one of an access read,
an access write and a fill write. The macros return read data in D2, and the
lane crossbar routes the word of bank ``bank[l]`` to lane ``l`` in the same
cycle, so the record in W is loaded from D2 directly.

7. Memory Interface
===================

Reads and writes are pushed at D1 into one FIFO of ``MEM_DEPTH`` requests and
leave on the memory request port in that order. A slot is free when the FIFO
entries plus the slots taken at C and not yet pushed or returned are fewer
than ``MEM_DEPTH``. An access that took a slot and sends nothing returns it at
T2. Writes are counted at their push and uncounted by acknowledgements, and
new slots are refused while more than 1,015 writes are unacknowledged so that
the 10-bit count cannot overflow. The fill buffer holds ``FILL_DEPTH`` fills,
and its ready is high while it has space.

8. Response
===========

The accept FIFO holds ``ACCEPT_DEPTH`` responses, and a slot is reserved at C
for every request. The reject mask of a request is the OR of its accesses'
reject lanes, and the response is pushed when the command of its last access
arrives from T2.

``RECORDS`` writeback records gather loads. A load's record opens at its first
access and gathers the data and zero lanes of each of its accesses. A replay
gathers into its warp's open record when that record has the same tag and is
not yet accepted, and takes its own record otherwise. A record is released to
the writeback queue once its last access's data is in and its accept response
has left the port, or, for a replay's own record, once its data is in. A
record with no lanes is freed without a writeback. Records leave in release
order. Because a record is reserved at C for every load between C and T2, a
request that has passed C reaches T2 and is accepted while the writeback port
is stalled. New loads and replays wait at C while every record is taken.

9. Storage
==========

The main storage is listed below.

========================== ================================ ================
Item                       Organization                     Implementation
========================== ================================ ================
Data array                 32 banks x 512 x 32              64 RAM macros
Waiter records             64 records                       1R1W tiles
Tags, valid, reserved      64 sets x 4 ways x 24 bits       flops
Pseudo-LRU                 64 x 3                           flops
PRT entries                32 entries                       flops
Request queue              4 requests of 2,135 bits         flops
Writeback records          8 records of 1,024 bits of data  flops
Memory request FIFO        8 requests of 1,091 bits         flops
Fill buffer                2 fills of 1,034 bits            flops
Counters                   31 x 32                          flops
========================== ================================ ================
