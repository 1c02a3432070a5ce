=======================================
Yucay-WS L1 Interface Specification
=======================================

1. Overview
===========

The L1 block serves the memory instructions of one streaming multiprocessor.
Global loads and stores go through a 32 KB write-through data cache, and
shared-memory loads and stores go to a 32 KB scratchpad. Both are held in one
data array of 32 banks. A request carries up to 32 lane addresses. The block
splits it into line accesses (global) or conflict-free bank passes (shared),
and a pending-request table (PRT) tracks line misses and the loads waiting on
them.

The front port speaks the LDST protocol of the issue engine, with credit-based
requests, one accept response per request in request order carrying a mask of
rejected lanes, and load writebacks with valid/ready. The block can therefore
take the place of the LDST model of the Yucay-WS Interface Specification for
loads that have a destination. A load without one must not be sent to the
block, because every load is written back (section 2.4). The back port is a
line-oriented request and response interface towards an L2 slice or a memory.
The block has one clock (``clk``) and one active-low asynchronous reset
(``rst_n``), and it is built and tested without the issue engine.

The sizes of the block are listed below. Names in capitals are constants of
``yws_l1_pkg``. The lane count is the build macro ``YWS_NUM_LANES`` (default
32) so that layout can run at a reduced size.

=============================== ==============================================
Item                            Value
=============================== ==============================================
Lanes per request               32 (``NUM_LANES``)
Warps                           48, numbered 0 to 47 in a 6-bit field
Address and data                32-bit byte address, 32-bit words
Line                            128 bytes, four sectors of 32 bytes
Cache                           32 KB, 64 sets, 4 ways, write-through, no write-allocate
Shared memory                   32 KB, a window per warp
Data array                      32 banks of 512 rows of 32 bits
PRT                             32 line entries (``PRT_ENTRIES``), 64 waiters (``WAITERS``)
Request queue                   4 entries (``REQ_DEPTH``), so 4 credits
Memory request FIFO             8 entries (``MEM_DEPTH``)
Fill buffer                     2 fills (``FILL_DEPTH``)
Writeback records               8 (``RECORDS``)
Accept FIFO                     8 responses (``ACCEPT_DEPTH``)
Fill wait limit                 2 cycles (``FILL_WAIT_LIMIT``)
Hold limit                      1,024 cycles (``HOLD_LIMIT``)
Clock                           2,200 ps on ASAP7
=============================== ==============================================

2. Ports
========

Every valid/ready port below transfers in a cycle where valid and ready are both
high. A valid output is held, with its record unchanged, until it is taken, and
the block requires the same of its valid/ready inputs. Records are packed
structures of ``yws_l1_pkg``, most significant field first, and lane or word
``i`` of a 1,024-bit field is bits ``32i+31`` to ``32i``.

2.1 Clock and reset
-------------------

The clock and reset ports are listed below.

========== ===== ===== ========================================================
Signal     Dir   Width Description
========== ===== ===== ========================================================
``clk``    in    1     Clock
``rst_n``  in    1     Asynchronous reset, active low
========== ===== ===== ========================================================

``rst_n`` is synchronized inside the block. The internal reset is asserted with
``rst_n`` and released at the second rising edge of ``clk`` after ``rst_n``
rises. Section 10 gives the state of every port around reset.

2.2 Request and credits
-----------------------

The request port has no ready. The requester may send a request only while it
holds a credit.

=========================== ===== ============ ================================
Signal                      Dir   Type         Description
=========================== ===== ============ ================================
``ws_l1_req_valid_q``       in    1            Request, one per cycle at most
``ws_l1_req_q``             in    l1_req_t     Request record
``l1_ws_credit_q``          out   1            One credit returned
=========================== ===== ============ ================================

The request record ``l1_req_t`` contains the fields below.

============ ======== ==========================================================
Field        Bits     Meaning
============ ======== ==========================================================
``warp``     6        Warp number
``tag``      3        Tag, returned with the accept response and the writeback
``dst``      8        Destination register, returned with the writeback
``opcode``   6        Operation (section 3.1)
``mask``     32       Lanes requested
``imm``      32       Immediate added to every lane address
``addr``     32 x 32  Lane addresses
``data``     32 x 32  Lane store data
============ ======== ==========================================================

The requester counts credits from zero at reset, adds one for every cycle in
which ``l1_ws_credit_q`` is high and spends one on every request. A credit
returned in cycle ``c`` can be spent from cycle ``c + 1``. After reset the block
returns ``REQ_DEPTH`` credits, one per cycle (section 10). After that it
returns one credit for every request that leaves the request queue, with at
most one pulse per cycle. A credit returns when the request moves on to address
formation, well before its accept response. A request sent without a credit
is a protocol violation, and the behaviour of the block is then undefined.

``tag`` and ``dst`` are not interpreted. A warp may send a load with the tag of
an earlier load of the same warp only once the accept response of the earlier
load has been taken, also when the earlier load has an empty mask. If the
earlier load still owes writebacks, both must carry the same ``dst`` and the
new mask must hold none of the lanes still owed. This is the case when the
issue engine sends the rejected lanes of a load again, and the block may then
write lanes of both back in one transfer. A load sent with that tag before the
earlier accept is taken is a protocol violation, because a replay could then
match the writeback records of both loads. The block opens a writeback record
for every load, an empty one included.

2.3 Accept
----------

Every request gets exactly one accept response.

=========================== ===== ============== ==============================
Signal                      Dir   Type           Description
=========================== ===== ============== ==============================
``l1_ws_accept_valid_a``    out   1              Accept response offered
``ws_l1_accept_ready_a``    in    1              Accept response taken
``l1_ws_accept_a``          out   l1_accept_t    ``{warp, tag, reject}``
=========================== ===== ============== ==============================

Responses leave in request order. A response is offered no earlier than six
cycles after its request (``t + 6`` for a request in cycle ``t``). ``reject``
(32 bits) holds the lanes that were not accepted and is a subset of the
request's ``mask``. An accepted lane has taken effect, or will take effect as
section 5 describes. A rejected lane has no effect, and the requester is
expected to send it again (section 6). Only lanes of LD and LD_BYPASS can be
rejected.

2.4 Writeback
-------------

Loads return their data on the writeback port.

=========================== ===== ========== ==================================
Signal                      Dir   Type       Description
=========================== ===== ========== ==================================
``l1_ws_wb_valid_w``        out   1          Writeback offered
``ws_l1_wb_ready_w``        in    1          Writeback taken
``l1_ws_wb_w``              out   l1_wb_t    ``{warp, tag, dst, mask, data}``
=========================== ===== ========== ==================================

Every accepted lane of an LD, LD_SHARED or LD_BYPASS is written back exactly
once, with the request's ``warp``, ``tag`` and ``dst``. Lanes may be grouped
into writebacks in any way and written back in any order, and ``mask`` is never
empty. A lane is written back no earlier than the cycle in which the accept
response of its request is taken. Lanes with an address error are accepted and
write back zero. Data of lanes outside ``mask`` is undefined. Stores, FENCE and
undefined opcodes have no writeback.

The block writes the lanes that a load finds in the array back together, after
its accept response. Lanes that wait for a fill are written back when their
waiter is replayed, alone or together with lanes of a later request of the
same warp and tag (section 2.2).

2.5 Shared-memory window
------------------------

Each warp has a shared-memory window, written on the window port when its CTA
is launched.

=========================== ===== ============== ==============================
Signal                      Dir   Type           Description
=========================== ===== ============== ==============================
``cta_l1_window_valid_x``   in    1              Window write
``l1_cta_window_ready_x``   out   1              High whenever out of reset
``cta_l1_window_x``         in    l1_window_t    ``{warp, base, size}``
=========================== ===== ============== ==============================

``base`` (8 bits) and ``size`` (9 bits) count 128-byte units. Reset leaves
every window at base 0 and size 0, so every shared lane is out of its window
until the window is written. A request sent after the cycle of the window
handshake uses the new window. A request already sent may use either window.
Windows of different warps may overlap, and warp numbers 48 to 63 always have
an empty window.

2.6 Memory request
------------------

Reads and writes leave on one valid/ready port, in the order of the decisions
that made them (section 5.1).

=========================== ===== ============== ==============================
Signal                      Dir   Type           Description
=========================== ===== ============== ==============================
``l1_mem_req_valid_m``      out   1              Request offered
``mem_l1_req_ready_m``      in    1              Request taken
``l1_mem_req_m``            out   l1_mem_req_t   Request record
=========================== ===== ============== ==============================

The request record ``l1_mem_req_t`` contains the fields below.

============ ========= ========================================================
Field        Bits      Meaning
============ ========= ========================================================
``write``    1         0 for a read, 1 for a write
``line``     25        Line address (byte address bits 31 to 7)
``sectors``  4         Sectors a read returns, nonzero
``id``       5         PRT entry of a read, returned with the fill
``words``    32        Words a write stores, nonzero
``data``     32 x 32   Data of a write, word ``b`` of the line in position ``b``
============ ========= ========================================================

Fields not used by the request's kind are undefined. Several reads with one
``id`` can be outstanding, and their sector masks are then disjoint.

2.7 Memory fill
---------------

The memory side answers every read with one fill.

=========================== ===== ============ ================================
Signal                      Dir   Type         Description
=========================== ===== ============ ================================
``mem_l1_fill_valid_m``     in    1            Fill offered
``l1_mem_fill_ready_m``     out   1            Fill taken
``mem_l1_fill_m``           in    l1_fill_t    ``{id, sectors, error, data}``
=========================== ===== ============ ================================

A fill carries the ``id`` and the ``sectors`` of its read, with every sector of
the read in one beat. Word ``b`` of the line is in position ``b`` of ``data``,
and words outside ``sectors`` are ignored. ``error`` marks data that memory
could not deliver. ``l1_mem_fill_ready_m`` is high while the fill buffer has
space and is never low for more than ``FILL_WAIT_LIMIT + 1`` consecutive
cycles out of reset (section 7.4).

2.8 Write acknowledge
---------------------

The memory side acknowledges every write once it has been performed, that is
once every later read of the line, from any agent, returns it.

=========================== ===== ===== =======================================
Signal                      Dir   Width Description
=========================== ===== ===== =======================================
``mem_l1_ack_valid_m``      in    1     One write acknowledged, always taken
``mem_l1_ack_error_m``      in    1     The write failed
=========================== ===== ===== =======================================

Acknowledgements carry no id. They may come in any order relative to fills and
to other acknowledgements, with any latency.

2.9 Control registers and interrupt
-----------------------------------

The control registers are reached through an APB3 slave with a 12-bit byte
address and 32-bit data. The signals are ``apb_l1_psel_x``,
``apb_l1_penable_x``, ``apb_l1_pwrite_x``, ``apb_l1_paddr_x``,
``apb_l1_pwdata_x``, ``l1_apb_prdata_x``, ``l1_apb_pready_x`` and
``l1_apb_pslverr_x``. ``l1_apb_pready_x`` is high whenever the block is out of
reset, so every access completes in its access phase, and read data and
``l1_apb_pslverr_x`` are driven in the access phase only (zero otherwise). The
level output ``l1_irq_error_x`` is high while the error log holds an error. The
register map is in section 9.

3. Operations
=============

3.1 Opcodes
-----------

The opcodes are listed below. Every other value of ``opcode`` is undefined.

====== ================= =======================================================
Code   Name              Effect
====== ================= =======================================================
0      ``LD``            Global load through the cache, allocating on a miss
1      ``ST``            Global store, written through to memory. It updates
                         the cached words of valid sectors and never allocates.
2      ``LD_SHARED``     Shared-memory load
3      ``ST_SHARED``     Shared-memory store
4      ``LD_BYPASS``     Global load served by a read of its own from memory and
                         never from a cached copy. It leaves its sectors invalid.
5      ``FENCE``         Waits until every write of an earlier store has been
                         acknowledged, then invalidates every cached line
====== ================= =======================================================

FENCE gives release and acquire ordering at device scope, and LD_BYPASS is
meant for flags and other data written by other agents. A FENCE ignores its
mask, addresses, data and immediate, its reject mask is empty and it has no
writeback. A request with an undefined opcode has every requested lane
accepted and no effect, and it is logged (section 8).

3.2 Lane addresses
------------------

The address of lane ``l`` is ``a = addr[l] + imm``, modulo 2\ :sup:`32`. A
lane is performed when it is in ``mask`` and has no address error. A lane of
any defined opcode except FENCE is misaligned when ``a[1:0]`` is not zero.

A global lane names line ``a[31:7]``, word ``a[6:2]`` of the line and sector
``a[6:5]``. A line is held in set ``line[5:0]`` with tag ``line[24:6]``.

A shared lane is an offset into its warp's window. It is out of the window when
``a >= size x 128`` (unsigned). Otherwise it names shared word
``w = (base x 32 + a[14:2]) mod 8192``, held in bank ``w mod 32`` at row
``w div 32`` of the shared half of the array. A window larger than 256 units
therefore wraps around the shared memory. Shared memory is a separate address
space and never aliases global memory.

A misaligned lane, and a shared lane out of its window, is accepted and not
performed. A load lane of that kind writes back zero.

3.3 Loads and stores
--------------------

A performed load lane returns its word, with the value given by section 5.2.
Several lanes of one load that name one word all return it. A performed store
lane writes ``data[l]`` to its word. When several lanes of one store name one
word, the highest of them is written, for global and shared stores alike.

4. Cache and Pending-Request Table
==================================

4.1 State
---------

Each way of each set holds a tag, a valid bit per sector and a reserved bit. A
way holds its line only while it is reserved or has a valid sector. Otherwise
it is empty and its tag never matches, so a FENCE leaves every unreserved way
empty. A line is held in at most one way. Lines are never dirty, since every
store is written through.

A PRT entry tracks one line with reads outstanding. It holds the line, the
reserved way, the sectors requested and the sectors arrived, its waiters, and a
state that is open or closed. An open entry accepts new waiters, and its fills
make their sectors valid. A closed entry accepts no waiter, its fills leave
their sectors invalid, and a load to its line is rejected. An entry is complete
when every requested sector has arrived. A line has at most one entry, and the
entry's way stays reserved until the entry retires.

A waiter holds the warp, tag, destination, lanes and word of each lane of a
load waiting for a fill. The waiter of an LD holds only its lanes on missing
sectors, and the waiter of an LD_BYPASS holds every lane.

The rules of sections 4 and 5 were checked on small configurations by the
models of the Yucay-WS L1 Protocol Models, which also fixed the details that
sections 4.2, 4.3 and 7.3 state.

4.2 Decisions
-------------

Every access is decided in one step, in the order of section 5.1. The needed
sectors of a global access are the sectors its lanes name. A sector hits when
the line's tag is held in a way and the sector is valid there. The decision of
a global load (LD) is listed below. The rows are checked from the top, and
each reject names its cause (section 6.1).

============================================= =================================================
Line state at the decision                    Outcome
============================================= =================================================
Entry closed                                  Every lane rejected (``REJECT_CLOSED``).
Entry open and complete                       Hit lanes served. Miss lanes rejected
                                              (``REJECT_COMPLETE``).
Entry open, not complete                      Hit lanes served. Miss lanes join the entry as
                                              one waiter. Sectors they need that the entry has
                                              not requested are added to it and read with one
                                              READ of that entry. Without a waiter, miss lanes
                                              are rejected (``REJECT_HELD``, ``REJECT_WAITER``).
No entry, every needed sector hits            Every lane served.
No entry, some needed sector misses           Hit lanes served. An entry (open) and a waiter are
                                              allocated for the miss lanes, a way is reserved
                                              and one READ fetches the missing sectors. Without
                                              them, miss lanes are rejected with the first of
                                              ``REJECT_HELD``, ``REJECT_WAY``, ``REJECT_ENTRY``
                                              and ``REJECT_WAITER`` that applies.
============================================= =================================================

A reject of an LD never includes a lane on a valid sector, except for
``REJECT_CLOSED``, which rejects every lane of the access. An LD_BYPASS access
is accepted or rejected as a whole. A READ names only sectors that its entry has not requested before, with the
entry as ``id``.

A miss whose tag is held reserves that way and keeps its valid sectors. Only a
miss whose tag is not held takes a victim, chosen by a tree pseudo-LRU among
the unreserved ways of the set. The victim gets the new tag and loses every
valid bit, and no write is needed since it is never dirty. An LD that is served
or waits, and an LD_BYPASS that allocates, make their way the most recently
used. Stores leave the pseudo-LRU unchanged. Which unreserved way is chosen is
otherwise left to the implementation, and ``REJECT_WAY`` means that all four
ways of the set are reserved.

The other global operations are decided as follows:

* ST is never rejected and sends one WRITE (line, words, data) per access. When
  the line has an entry, open or closed, the store is written through only. It
  closes the entry and clears the valid bits of the sectors it writes. When the
  line has no entry, the store also writes its words that lie in valid sectors
  into the array.
* LD_BYPASS never hits and never merges. When its line has an entry, every lane
  is rejected (``REJECT_BYPASS``). Otherwise it allocates a closed entry and a
  waiter, reserves a way as a miss does, clears the valid bits of every needed
  sector and reads them all. Without the resources, every lane is rejected for
  the first cause that applies, as for LD.
* FENCE clears every valid bit and closes every open entry.

Shared accesses and requests with no performed lane are never rejected.

4.3 Fills and replays
---------------------

A fill is decided like an access. It marks its sectors arrived and, one cycle
later, writes its data into the entry's row, whether or not the fill carries an
error. When the entry is open and the fill has no error, its sectors become
valid. When the entry becomes complete, its waiters are replayed one at a time,
the first no earlier than the cycle after the fill's decision, in an order
left to the implementation. A replay reads its lanes from the entry's row and
writes them back. Each waiter is freed at its replay's decision, and the
decision of the last replay retires the entry and ends the way's reservation.
The data a waiter returns is therefore the data of the fills of its entry,
whatever the entry's state and whatever has been stored to the line since.

5. Ordering
===========

5.1 Request order
-----------------

Requests are processed in the order they are sent. Each request is split into
accesses, one per line for a global request and one per shared pass, and all
accesses of one request are decided before any access of the next request.
Fills and waiter replays may come between them, but they make no decisions.
The accesses of a global request are formed in the order of their lowest
lanes. Reads and writes reach the memory request port in decision order. A
request with no performed lane, or an undefined opcode, takes one empty access
so that its accept response stays in order.

5.2 Load values
---------------

The accepted lanes of every request act in request order, as if each request
were performed at once. So a performed load lane returns the value of the last
store lane to its word that was accepted in an earlier request, and it never
sees a store of a later request. This holds for shared memory from any warp,
and for global memory that only the block writes.

Global data written by other agents is seen as follows. An LD lane returns the
value its word held in memory when some read of its line, sent by the block
after the last FENCE decided before the LD (or after reset), arrived at the
memory side, unless a later store of the block to that word was accepted before
the LD, in which case it returns that store's value. An LD_BYPASS lane returns
the value its word held when the read sent for it arrived.

5.3 FENCE
---------

A FENCE is held before its access is formed until every write of the stores
accepted before it has been acknowledged. Its access then clears every valid bit and closes every open entry,
and its accept response follows as for any request. When the accept response
of a FENCE is offered:

* every write of a store accepted before the FENCE has been acknowledged, and
* every LD accepted after the FENCE returns data from reads sent after the
  FENCE's decision, or from stores accepted after it.

A FENCE waits for writes only. Reads outstanding at the FENCE complete
normally and their waiters get their data. The invalidation can only be seen
with data that other agents write, because the cached copy of a line always
holds the block's own writes. Fills, waiter replays and write
acknowledgements pass a waiting FENCE, but requests behind it wait with it.

5.4 Writeback order
-------------------

Writebacks leave in any order with respect to requests and to each other,
subject only to the rules of section 2.4. A writeback is never offered before
the accept response of every request whose lanes it carries has been taken.

5.5 Memory side
---------------

The block requires the following of the memory side:

* Requests to one line are executed in the order they arrive. A read returns
  exactly the writes to that line that arrived before it, and none that arrived
  after it. Requests to different lines may be executed in any order.
* Every read is answered by one fill with its ``id`` and ``sectors``, with any
  latency and in any order among reads.
* Every write is acknowledged once, with any latency, in any order with fills.
* After reset, no fill or acknowledgement is sent for a request made before it.

The block sends a read and a write of one line in decision order, so a load
decided before a store to its line never returns the store's value, however
late its fill returns.

5.6 Contention
--------------

The outcome where two requests meet on one line, set, entry, bank or word is
listed below. Where the table says the order is free, either order can occur
and both are correct.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Lanes of one load on one word
     - Every such lane returns the word.
   * - Lanes of one store on one word
     - The highest lane is written, global or shared.
   * - Load and store of different requests on one word
     - Request order decides (section 5.2).
   * - Store to a line whose entry has a fill pending or replays pending
     - Written through only. The entry closes, the store's sectors become
       invalid, older waiters return the data of their fills, and younger LD
       lanes on the line are rejected (``REJECT_CLOSED``) until the entry
       retires.
   * - LD missing on a line with an open, incomplete entry
     - Miss lanes wait on the entry as a new waiter, with a READ for sectors
       not yet requested.
   * - LD missing on a line with an open, complete entry
     - Hit lanes served, miss lanes rejected (``REJECT_COMPLETE``).
   * - LD or LD_BYPASS on a line with a closed entry
     - Every lane rejected (``REJECT_CLOSED`` or ``REJECT_BYPASS``).
   * - LD_BYPASS on a line with an open entry
     - Every lane rejected (``REJECT_BYPASS``).
   * - LD_BYPASS on a line with valid sectors and no entry
     - Its sectors become invalid and the line gets a closed entry, so LD
       lanes on the line are rejected until it retires.
   * - Miss on a line whose tag is held with other sectors valid
     - The same way is reserved and its valid sectors are kept.
   * - Misses to more lines of one set than free ways
     - The first four, in decision order, reserve ways and the rest are
       rejected (``REJECT_WAY``) until a reservation ends.
   * - Two misses for the last free entry or waiter
     - The first in decision order allocates, and the second is rejected
       (``REJECT_ENTRY`` or ``REJECT_WAITER``) and its warp waits for a hold
       (section 6.2).
   * - Any allocating access of a warp while another warp holds
     - Decided normally, except that lanes that would take the last free
       entry or waiter, and a tag miss that would take the last unreserved
       way of the holder's recorded set, are rejected (``REJECT_HELD``,
       section 6.2). Hits, stores and shared accesses go ahead.
   * - Victim line and a hit decided before the miss that takes it
     - The hit reads the old line before the fill can reach the row.
   * - Fill and an access decided in the same cycle on one line
     - The order is free. The values returned are the same either way, and only
       the reject outcome of the access can differ.
   * - Fill and access on one bank
     - Never in one cycle. A fill is written beside an access only when they
       share no bank, and otherwise waits (section 7.4).
   * - Global accesses while the memory request FIFO is nearly full
     - Each is formed only with a slot reserved for it. The others wait at
       formation, and no request is rejected or lost.
   * - Two fills of one entry
     - Any order. The entry is complete when the last requested sector arrives.
   * - Fill of an entry closed by a store or a FENCE
     - Data written to the row and delivered to the waiters, sectors left
       invalid.
   * - Shared lanes of one request in one bank on N different words
     - N passes, each serving one word per bank and every lane naming it.
   * - Shared store and a later shared load on one word, any warps
     - The load returns the store's data.
   * - FENCE and outstanding writes
     - The FENCE and every request behind it wait. Fills, replays and
       acknowledgements pass.
   * - Window write and a request of that warp
     - Requests sent after the window handshake use the new window, requests
       already sent either window.
   * - Fill and write acknowledgement in one cycle
     - Both taken, independently.
   * - Errors from several sources in one cycle
     - All are counted. The log keeps the request error first, then a fill
       error, then an acknowledge error (section 8).
   * - Counter clear and a counted event in one cycle
     - The event is counted after the clear.

6. Rejects and Progress
=======================

6.1 Reject causes
-----------------

A rejected lane has no effect. The requester is expected to send rejected lanes
again as a new request of the same warp, as the issue engine does. The reject
causes are listed below with their counter index (section 9).

===== ===================== ===========================================================
Index Name                  Cause
===== ===================== ===========================================================
0     ``REJECT_ENTRY``      No free PRT entry
1     ``REJECT_WAITER``     No free waiter
2     ``REJECT_WAY``        Every way of the set reserved
3     ``REJECT_CLOSED``     LD on a line with a closed entry
4     ``REJECT_COMPLETE``   LD missing on a line whose open entry is complete
5     ``REJECT_HELD``       Another warp holds the progress hold
6     ``REJECT_BYPASS``     LD_BYPASS on a line with an entry
===== ===================== ===========================================================

6.2 Progress hold
-----------------

A resource that frees while many warps retry must not be taken each time by
another warp, so the block keeps one of each resource for one waiting warp at
a time and passes this hold from warp to warp in a fixed order. In this
section a resource reject is a lane rejected for ``REJECT_ENTRY``,
``REJECT_WAITER`` or ``REJECT_WAY``.

A warp starts waiting when one of its accesses is decided with lanes rejected
for a resource or for ``REJECT_HELD``. It stops waiting when one of its
accesses is decided with no lane rejected for any of these four causes. The
set of the warp's last access rejected for one of them is recorded for the
warp.

At most one warp holds. When no hold is active and at least one warp waits,
the hold passes to the first waiting warp after the last holder, in increasing
warp number and wrapping around from warp 47 to warp 0. After reset the search
starts at warp 0. A hold starts at most two cycles after the previous one ends
or after the first warp starts waiting.

While warp ``h`` holds, exactly one PRT entry, one waiter and one way of
``h``'s recorded set are kept for ``h`` as soon as each is free. An access of
another warp is decided as section 4.2 states, except that the lanes listed
below are rejected with ``REJECT_HELD``, which is checked before the other
resource causes.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Lanes of another warp's access
     - Rejected with ``REJECT_HELD`` when
   * - Lanes that would allocate an entry
     - Fewer than two entries are free
   * - Lanes that need a waiter, to allocate or to merge
     - Fewer than two waiters are free
   * - Lanes that would reserve a way of ``h``'s recorded set, on a tag
       hit or a tag miss
     - Fewer than two ways of that set are unreserved

The accesses of ``h`` are decided normally and may take the last free
resource. When ``h`` is rejected again, its recorded set, and with it the set
of the kept way, follows its latest rejected access.

The hold ends when an access of ``h`` is decided with no resource reject, and
``h`` then stops waiting. Otherwise the hold ends ``HOLD_LIMIT`` cycles after
it started, and ``h`` keeps waiting and takes its next turn after every other
waiting warp.

6.3 Progress bound
------------------

The turn order bounds the wait for a hold whatever the traffic. Before a
waiting warp holds, every other warp holds at most once, for at most
``HOLD_LIMIT`` cycles, and each hold starts at most two cycles after the one
before it. The first of them can also start two cycles after the warp's first
reject. The hold therefore reaches every waiting warp within
``(NUM_WARPS - 1) x (HOLD_LIMIT + 2) + 2`` cycles of its first reject, 48,224
cycles at 48 warps.

The time a holder needs is bounded when the memory request port is always
ready, the fill of every read is ready to be offered at most ``L`` cycles
after the read's handshake and is offered from then on, and the accept and
writeback ports are always ready. Under these conditions the entry, waiter and
way kept for a holder are all free within ``B`` cycles of the hold's start.
The terms of ``B`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Term
     - Cycles
   * - Requests queued ahead in the memory request FIFO
     - ``MEM_DEPTH`` = 8
   * - Read latency
     - ``L``
   * - Fills outstanding (4 reads per entry at most), each taking at most
       ``FILL_WAIT_LIMIT + 1`` cycles to be written
     - 4 x 32 x 3 = 384
   * - Replays of every waiter, two cycles each at most
     - 2 x 64 = 128
   * - Total ``B``
     - ``L + 520``

A holder that resends its rejected lanes within ``R`` cycles of each reject's
accept response completes within ``B + R`` cycles of the hold's start plus the
pipeline depth. ``B`` stays below ``HOLD_LIMIT`` for read latencies up to 503
cycles, and with the fixed latency of 100 cycles used by the tests ``B`` is
620 cycles.

Each access of the holder that is decided without a resource reject ends the
hold, so a holder completes one line per hold. The bounds for one warp that
resends as above are listed below, each counted from the warp's first reject
until its lanes are accepted.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Bound
   * - Rejected lanes in one line
     - ``NUM_WARPS x (HOLD_LIMIT + 2)`` cycles, 49,248 at 48 warps
   * - Rejected lanes spanning ``k`` lines
     - ``k`` times the bound for one line

7. Timing and Flow Control
==========================

7.1 Hit latency
---------------

A load whose lanes all hit in one access (one line for LD, one pass for
LD_SHARED) has ``l1_ws_wb_valid_w`` high eight cycles after its request, so a
request in cycle ``t`` writes back in cycle ``t + 8``. This holds when no
earlier request holds it up in the request queue or at formation, as in an
idle block or a stream of one-access loads, when the accept port takes the
response as it is offered and when the writeback port is ready. Each further access of the request adds one
cycle, so a load of ``k`` accesses that all hit writes back in ``t + 7 + k``.

7.2 Throughput
--------------

The block forms one access per cycle. A request of one access therefore takes
one cycle, a global request one cycle per line it touches and a shared request
one cycle per pass. An ``N``-way bank conflict takes exactly ``N`` passes.

7.3 Stalls
----------

New accesses stop only for the reasons below. None of them holds back fills,
replays or write acknowledgements, so none can close a cycle of waits.

* No accept slot or writeback record is free. They free as the accept and
  writeback ports drain.
* A global access needs a memory request slot and none is free. Every global
  access reserves one slot as it is formed and sends at most one request, so a
  decided request never meets a full FIFO and a miss or a store is never
  rejected or dropped for lack of space. An unused slot is returned at the
  decision. Slots free as the memory request port drains, and none is given
  while more than 1,015 writes are unacknowledged, so at most 1,023 writes are
  ever unacknowledged.
* A FENCE waits for acknowledgements (section 5.3).

A writeback record is reserved for every load between formation and decision,
so a request, once formed, is decided and accepted while the writeback port is
stalled. New loads and replays wait while all ``RECORDS`` records are taken.

7.4 Fill bound
--------------

A fill at the head of the fill buffer is written with an access none of whose
lanes lies in a bank that the fill writes, or alone when no access is formed.
Whether an access hits is known only at its decision, so the test uses the
banks of every lane of the access, and a FENCE or an empty access always takes
the fill along. After waiting
``FILL_WAIT_LIMIT`` cycles it takes the next cycle alone. So every fill is
written within ``FILL_WAIT_LIMIT + 1`` cycles of reaching the head of the fill
buffer, and ``l1_mem_fill_ready_m`` is never low for more than
``FILL_WAIT_LIMIT + 1`` consecutive cycles out of reset.

8. Errors
=========

Errors never stop the block. Each is counted in ``ERROR_COUNT`` for its cause,
and the first one since the log was last cleared is logged with the fields
below. The causes are listed below.

===== ========================== =========================================== ================================
Cause Name                       Case and action                             Logged fields
===== ========================== =========================================== ================================
0     ``ERROR_MISALIGNED``       Lane address not word-aligned. The lane is  warp, tag, lane, lane address
                                 accepted and not performed, and a load lane
                                 writes back zero.
1     ``ERROR_WINDOW``           Shared lane out of its window. Same action. warp, tag, lane, lane address
2     ``ERROR_OPCODE``           Undefined opcode. Every requested lane is   warp, tag, lane 0, address 0
                                 accepted and nothing happens.
3     ``ERROR_FILL``             Fill with ``error`` set. The data is        byte address of the line
                                 written and delivered to the waiters, and   (line x 128), others 0
                                 the sectors stay invalid.
4     ``ERROR_FILL_PROTOCOL``    Fill naming an entry with no read           all zero
                                 outstanding, or a sector not requested or
                                 already arrived. The fill is taken and
                                 dropped, and nothing is written.
5     ``ERROR_ACK_PROTOCOL``     Acknowledge while no write is outstanding   all zero
                                 (sent or queued). Dropped.
6     ``ERROR_ACK``              Acknowledge with ``mem_l1_ack_error_m``.    all zero
                                 It still counts as the acknowledgement.
===== ========================== =========================================== ================================

A request with address errors logs one error, for its lowest lane with an
error, and counts as one error of the cause it logs. The cause is
``ERROR_MISALIGNED`` when that lane is misaligned and ``ERROR_WINDOW``
otherwise, and every lane with an error is handled as the table says.

An error arrives at the log a few cycles after the port transfer that causes
it. It is counted, and can be logged, at the end of the cycle in which it
arrives. The cycle of arrival for a transfer in cycle ``t`` is listed below.

============================ ========================= ===========
Source                       Transfer in cycle ``t``   Arrival
============================ ========================= ===========
Request (causes 0 to 2)      Request sent              ``t + 3``
Fill (causes 3 and 4)        Fill taken                ``t + 4``
Acknowledge (causes 5 and 6) Acknowledgement           ``t + 1``
============================ ========================= ===========

The request figure holds when no earlier request holds the request up in the
request queue or at formation, and the fill figure when the fill buffer is
empty before the fill and no access holds the fill back (section 7.4). Each
cycle of such a wait delays the arrival by one cycle.

When errors of several sources arrive in one cycle, every one is counted, and
the log takes the request error first, then the fill error, then the
acknowledge error. ``l1_irq_error_x`` rises in the cycle after the log takes
an error and stays high until the log is cleared.

9. Control Registers
====================

The register map is listed below. Every register is read-only except CTRL.
Counters are 32 bits wide and wrap. An access to an unmapped address, an
address that is not a multiple of four included, and a write to a read-only
register, set ``l1_apb_pslverr_x`` and have no effect, and a read of an
unmapped address returns zero. Bit fields are given in ``sw/yws_l1_regs.h``.

============== ====================== ======= ===============================================================
Offset         Name                   Reset   Content
============== ====================== ======= ===============================================================
0x000          ``ID``                 see     ``0x594C_3100`` plus the lane count, ``0x594C_3120`` at 32 lanes
0x008          ``CTRL``               0       [0] ``COUNT_CLEAR``, [1] ``ERROR_CLEAR``, both write-one, reads 0
0x010          ``ERROR_INFO``         0       [31] valid, [30:28] cause, [23:16] tag, [13:8] warp, [4:0] lane
0x014          ``ERROR_ADDR``         0       Address of the logged error
0x020 + 4c     ``ERROR_COUNT[c]``     0       Errors of cause ``c``, ``c`` = 0 to 6
0x040          ``CYCLES``             0       Cycles since reset or ``COUNT_CLEAR``
0x044 + 4o     ``REQUESTS[o]``        0       Requests of opcode ``o`` = 0 to 5
0x060          ``ACCESSES``           0       Accesses formed, replays included
0x064          ``REPLAYS``            0       Waiter replays
0x068          ``SECTOR_HITS``        0       Needed sectors found valid by LD accesses
0x06C          ``SECTOR_MISSES``      0       Needed sectors not valid for LD accesses
0x070          ``MERGES``             0       LD accesses that joined an open entry
0x074          ``FILLS``              0       Fills taken, protocol errors excluded
0x078          ``MEM_READS``          0       Reads sent to memory
0x07C          ``MEM_WRITES``         0       Writes sent to memory
0x080          ``CONFLICT_PASSES``    0       Shared accesses after the first of their request
0x084          ``FENCE_WAIT``         0       Cycles a FENCE waited for acknowledgements
0x0A0 + 4c     ``REJECTS[c]``         0       Accesses with lanes rejected for cause ``c`` = 0 to 6
============== ====================== ======= ===============================================================

``COUNT_CLEAR`` zeroes every counter, ``ERROR_COUNT`` and ``CYCLES``
included. ``ERROR_CLEAR`` empties the log (``ERROR_INFO`` and ``ERROR_ADDR``
read zero) and drops ``l1_irq_error_x``. An error that arrives in the cycle of
the clear is logged after it. The tag field uses its low 3 bits. Requests with
an undefined opcode are counted only in ``ERROR_COUNT[2]``.

Counters and the log see events a few cycles after the ports do, and events
reaching them in the cycle of a clear are counted after it. They are exact
when read after 16 idle cycles, with no transfer on any port. A read of
``CYCLES`` in cycle ``t + k``, after a ``COUNT_CLEAR`` written in cycle ``t``,
returns ``k``.

10. Reset
=========

There is one clock domain, so reset covers the whole block. Internal reset
starts when ``rst_n`` falls and ends at the second rising edge of ``clk`` after
it rises. The memory side and the requester share the block's reset, and every
transfer in flight on either side is dropped. The requester restarts its credit
count at zero.

While internal reset is asserted, every valid and ready output is low and no
port takes a transfer. ``l1_ws_credit_q``, ``l1_ws_accept_valid_a``,
``l1_ws_wb_valid_w``, ``l1_cta_window_ready_x``, ``l1_mem_req_valid_m``,
``l1_mem_fill_ready_m``, ``l1_apb_pready_x`` and ``l1_irq_error_x`` are all
low. A write acknowledgement in reset is ignored. Tags, valid and reserved
bits, the PRT, the queues, the writeback records, the windows, the hold, the
counters and the log are reset. RAM contents are not, so shared memory reads
undefined data until it is written. Cached data cannot be seen before it is
filled, since every sector starts invalid.

Counting from the rising edge of ``clk`` at which internal reset ends as edge
0, the ports come out of reset as listed below.

==================================== =========================================
Port                                 First cycle of transfer
==================================== =========================================
Control registers (APB)              The cycle after edge 0
Memory fill                          The cycle after edge 0
Write acknowledge                    The cycle after edge 0
Shared-memory window                 The cycle after edge 1
Credits                              One pulse in each of the four cycles after edges 1 to 4
Request                              The cycle after the first credit pulse
==================================== =========================================

11. Performance Targets
=======================

11.1 Targets
------------

The targets are listed below. Each is measured by one of the fixed workloads of
section 11.2, and the workloads are not tuned after measurement.

================================================== ============================= ====================
Target                                             Value                         Workload
================================================== ============================= ====================
Fully coalesced global load hits                   at least 0.95 requests/cycle  ``perf_hit``
Conflict-free shared loads and stores              at least 0.95 requests/cycle  ``perf_shared``
Shared ``N``-way bank conflict                     exactly ``N`` passes          ``perf_conflict``
Load hit latency, request valid to writeback valid 8 cycles                      ``perf_latency``
Streaming coalesced load misses, 100-cycle memory  at least 0.25 lines/cycle     ``perf_miss_stream``
================================================== ============================= ====================

11.2 Workloads
--------------

Every workload uses the requester and memory below unless it says otherwise.

* Requests are queued per warp in program order. Among the warps that can send,
  the oldest queued request goes, one per cycle while a credit is held.
* A warp sends its next request only after the accept response of its previous
  one. Lanes rejected are sent again, with the same tag and destination, before
  the warp's next request. A load's tag is used again only after every lane of
  the load has been written back.
* Tags of a warp count up modulo 8, and every request has all 32 lanes set.
* A global load of line ``B`` names word ``(l + r) mod 32`` in lane ``l``, with
  ``r`` drawn once per request, so every lane falls on its own bank.
* The accept, writeback and memory request ports are always ready. Memory
  answers every read with a fill 20 cycles after its handshake, in order, and
  never sets an error.
* Random draws use the test's fixed seed.
* A request rate is the number of accept responses less one, divided by the
  cycles from the first accept response of the run to the last.

The workloads are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Workload
     - Definition
     - Measured
   * - ``perf_hit``
     - The 64 lines from ``0x0300_0000`` (one per set) are loaded by one LD
       each and the block is left to drain. The counters are cleared. Then
       2,000 LD requests, request ``j`` from warp ``j mod 48``, each on a line
       drawn from the 64.
     - Request rate. ``SECTOR_MISSES`` stays 0 and ``ACCESSES`` reads 2,000.
   * - ``perf_shared``
     - Warp ``w`` gets window base ``5w`` and size 5, and each of its five
       rows is written by one ST_SHARED. The counters are cleared. Then 2,000
       requests, request ``j`` from warp ``j mod 48``, each LD_SHARED or
       ST_SHARED with equal chance, on a row ``k`` drawn from 0 to 4. Lane
       ``l`` has offset ``128k + 4 ((l + r) mod 32)`` with ``r`` drawn per
       request.
     - Request rate. ``CONFLICT_PASSES`` stays 0 and ``ACCESSES`` reads 2,000.
   * - ``perf_conflict``
     - Warp 0 gets window base 0 and size 32. For each ``N`` from 1 to 32, in
       bank ``b = 5N mod 32``, one ST_SHARED whose lane ``l`` names row
       ``p(l) mod N`` for a random permutation ``p`` of the lanes, then one
       LD_SHARED whose lane ``l`` names row ``l mod N``. Each request is sent
       alone, with the counters cleared before it.
     - ``ACCESSES`` reads ``N`` and ``CONFLICT_PASSES`` ``N - 1`` for every
       request, 64 requests in all.
   * - ``perf_latency``
     - The lines of ``perf_hit`` are loaded. Then 32 LD hits from random
       warps on random lines of the 64, each sent to an idle block 0 to 5
       cycles after the previous one drained, and then 32 more sent one every
       two cycles.
     - The latency of every lane, from request valid to writeback valid, is
       exactly 8 cycles.
   * - ``perf_miss_stream``
     - Memory answers every read 100 cycles after its handshake. 2,000 LD
       requests, request ``j`` from warp ``j mod 48`` on line
       ``0x0400_0000 + 128j``, so every line is new and consecutive lines fall
       in consecutive sets.
     - Lines per cycle, 1,999 divided by the cycles from the first writeback
       to the last.
