================================
Yucay-WS L1 Protocol Models
================================

1. Models
=========

Two Murphi models check the line protocol of the L1 against the rules of the
Yucay-WS L1 Interface Specification and the Yucay-WS L1 Microarchitecture
(cache behaviour, PRT, pipeline and memory interface). They are explicit-state
models checked with Rumur, and they model the rules, not the RTL. Every idle
field (a free entry or waiter record, an empty stage, a sector with no valid
or arrived data, a way that holds no line) is undefined, so idle values never
split states.

The files are listed below.

===================================== ============================================
File                                  Content
===================================== ============================================
``dv/l1/murphi/yws_l1_messages.m``    One line: messages, PRT entry, data order
``dv/l1/murphi/yws_l1_pipeline.m``    One set: T1 to D1, cycle by cycle
===================================== ============================================

``make model`` runs both with the issue engine's runner,
``dv/murphi/run_models.sh out_dir model.m ...``, which writes the generated C,
the checkers and their logs to ``build/l1model``. The pipeline model also runs
in four further configurations (section 3.2), each a copy of the model in that
folder with some constants changed, and a constant missing from the model
stops the copy. Each checker is compiled with ``cc -O2 -mcx16``, runs with two
threads and stuttering deadlock detection, and is stopped after 900 s for the
L1 (``MODEL_TIME_LIMIT``, 300 s by default). The script exits non-zero if a
tool is missing, if a checker reports an error, a deadlock or a liveness
failure, or if it is cut off. Its last line is ``N passed, N failed``. Rumur is
installed from the Debian package ``rumur``.

2. Message Model
================

2.1 Contents
------------

The model holds one line of the cache with its tag, sector valid bits and row
data, the PRT entry of the line (free, open or closed, sectors requested and
arrived), the waiter records, the memory request FIFO with its write count,
and the memory as its environment. Each access is decided atomically and in
request order, which is what the T2 stage provides. The steps are listed below.

=================== ==============================================================
Step                Behaviour
=================== ==============================================================
Decide              Either warp sends LD, LD_BYPASS or ST on any nonempty set of
                    sectors, or FENCE. A rejected access changes nothing, so the
                    warp may send it again or anything else. A decision that
                    would enqueue a request waits while the FIFO is full.
Memory executes     The FIFO head is executed. A read takes the memory data at
                    this point, and a write updates memory and owes one
                    acknowledgement.
Fill                Any executed read returns, in any order.
Acknowledge         Any owed acknowledgement returns, unordered against fills.
Replay              Once every requested sector has arrived, any waiter record
                    of the entry is replayed from the row. The last replay
                    retires the entry and ends the reservation.
Evict               A line with no entry may lose its way to another line.
=================== ==============================================================

A load is checked at each lane it returns. Its value must be no older than the
warp's own latest store to that sector decided before it, no older than the
newest write when the warp last passed a FENCE, and no younger than the newest
write decided before the load. The last bound is stronger than program order
and holds because memory executes the requests of a line in arrival order.

2.2 Size
--------

The size of the model is listed below.

=============================== ======= =========================================
Item                            Value   Reason
=============================== ======= =========================================
Warps                           2       Two requesters on one line (symmetric)
Sectors                         2       Partial hits, merges that add a read
Waiter records                  2       A merge and a full waiter list
Stores per run                  2       Two versions, so order is visible
Memory request FIFO             2       FIFO-full stalls
Reads held by memory            2       Fills out of order
=============================== ======= =========================================

2.3 Properties
--------------

The checks are listed below by the name the checker reports. A message that the
receiving state does not expect is an error.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Check
     - Kind
     - Meaning
   * - fill for a free entry
     - error
     - Every fill names a live entry
   * - fill for a sector not requested
     - error
     - A fill carries only sectors requested and not yet arrived
   * - write acknowledgement with none outstanding
     - error
     - The write count never goes below zero
   * - load older than program order allows
     - assertion
     - Own earlier store and passed FENCE bound every load lane
   * - load returns a younger write
     - assertion
     - No lane sees a write decided after its load
   * - hit on an invalid sector
     - assertion
     - Lanes served at once sit on valid sectors
   * - FENCE passes an unacknowledged write
     - assertion
     - Memory holds every decided write when a FENCE is decided
   * - memory request FIFO overflow
     - assertion
     - A decision never enqueues into a full FIFO
   * - valid sector holds the newest write
     - invariant
     - A valid sector never holds stale data
   * - entry reserves the line, waiter without an entry, arrived sectors were
       requested, open entry marks arrived sectors valid, waiter sectors
       requested, valid sectors only on a present tag
     - invariant
     - PRT and tag bookkeeping
   * - write count matches writes in flight
     - invariant
     - The FENCE counter equals writes queued plus acknowledgements owed
   * - entry retires
     - liveness
     - From every state the entry can retire
   * - writes acknowledged
     - liveness
     - From every state the write count can reach zero

Every accepted load lane is returned exactly once because a lane is either
served at its decision or held by exactly one waiter record, which is replayed
once and freed. The entry cannot retire while a record is held.

2.4 Left out
------------

The parts of the block outside the model are listed below.

================================== ==============================================
Left out                           Reason
================================== ==============================================
Other lines, ways, entries         Covered by the pipeline model
Other writers to memory            One L1 only. The line is then coherent with
                                   memory for its own writes, so the FENCE
                                   invalidation and the purpose of LD_BYPASS are
                                   not observable (see section 5)
Shared memory, errors, reset       Outside the line protocol
Lanes within a sector              A sector stands for its lanes
Pipeline timing                    Covered by the pipeline model
================================== ==============================================

3. Pipeline Model
=================

3.1 Contents
------------

The model holds one set with two ways (tag, sector valid bits, reserved bit,
row data) and its pseudo-LRU bit, two PRT entries with their waiter lists, two
waiter records, the T1 and T2 registers, the memory request FIFO, the progress
hold with the waiting bit of each warp and the turn order, and the memory. One
rule step is one clock cycle. In each cycle, C takes a fill offered by memory,
else the next replay, else a new access or none, and the access at T2 is
decided and performs its D1 bank reads and writes.

The D1 work is applied in the cycle of T2. The array is read and written only
at D1, in T2 order, and no T2 decision reads the array, so this folding loses
no ordering. T2 decides on the tables as the previous T2 left them, which is
the T1 read with the T2 write of the same cycle forwarded. Memory executes the
FIFO head between cycles and holds up to two executed reads, which it offers
in any order. The timed configurations of section 3.2 fix these delays
instead.

The access shapes are listed below. Lines are a scalarset of three.

===== ============================ ===============================================
Shape Access                       Purpose
===== ============================ ===============================================
0     LD of sector 0               Miss, hit, allocation, merge
1     LD of both sectors           Partial miss on a present line, merge with a
                                   new read
2     ST of sector 0               Close, valid clear, store hit (one per run)
3     LD_BYPASS of sector 0        Closed entry on a line that keeps sector 1
===== ============================ ===============================================

A warp sends its next access only after its previous one has left T2, as the
issue engine waits for the accept. A rejected LD serves its lanes on valid
sectors at once, as the Interface Specification (section 4.2) requires, except
on a closed entry, which rejects every lane. A warp whose access was rejected
sends its rejected lanes again before any other access, as the issue engine
does. A new or resent access waits at C while a replay is pending, because C
takes the replay first, and while the memory request FIFO has no room for it.
The FIFO is the only stall of the plan that the model contains.

Every decision names its reject cause, in the order of the Yucay-WS L1
Interface Specification (section 4.2), and the hold follows section 6.2 of that
document. The hold rules of the model are listed below.

=================== ==============================================================
Rule                Model
=================== ==============================================================
Waiting             A warp starts waiting at the T2 decision of an access rejected
                    with ``REJECT_ENTRY``, ``REJECT_WAITER``, ``REJECT_WAY`` or
                    ``REJECT_HELD``, and stops at the decision of an access with
                    none of these causes.
Start               Between cycles, while no hold is active and a warp waits. The
                    hold goes to the first waiting warp after the last holder in
                    the turn order, the last holder itself coming last. The first
                    hold after reset may go to any waiting warp, because any of
                    them can be warp 0.
Start time          Any cycle up to two cycles after the first warp starts waiting
                    or after the previous hold ends. A cycle that would pass this
                    limit cannot be taken until the hold starts.
Kept resources      An access of another warp that would take the last free
                    entry, waiter or unreserved way is rejected with
                    ``REJECT_HELD``, ahead of the other resource causes. The
                    holder's accesses are decided normally.
End                 At the decision of a holder's access with no resource reject,
                    or ``HOLD_LIMIT`` cycles after the start. After an expiry the
                    holder keeps waiting.
=================== ==============================================================

A hold that expires ends ``HOLD_LIMIT`` cycles after its start, which is the
first cycle without it. A hold ended by use ends in the cycle of the holder's
decision, and a warp starts waiting in the cycle of its reject. Counted from
these points, two cycles without a hold may follow an expiry, and one may
follow a use or a first reject. While a warp waits, a cycle may pass with
nothing at C, T1 or T2, so a hold can run out while no access is sent.

The turn order is kept as the warp that follows each warp, one cycle through
all of them, built at reset. It stands for increasing warp numbers with the
wrap to warp 0, and it needs no warp numbers, so the warps remain a scalarset
at any count. At most one hold is active by construction, since the model has
a single holder register.

3.2 Size
--------

The size of the model is listed below. A run has four accesses, resent ones
included, then starts again once it has drained. Rejected accesses that the
run has no access left to send again are dropped at the restart.

=============================== ======= =========================================
Item                            Value   Reason
=============================== ======= =========================================
Warps                           2       Two accesses back to back at T1 and T2,
                                        two warps waiting for the hold
Hold limit (``HOLD_LIMIT``)     2       Holds that end by use and by expiry
Wait bound                      6       ``(WARPS - 1) x (HOLD_LIMIT + 2) + 2``
                                        cycles, the specification's bound
Lines                           3       Both ways reserved with a third line
                                        missing
Ways, entries, waiter records   2       As the plan's smallest colliding table
Sectors                         2       Partial miss on a present tag
Memory request FIFO             2       Full with two accesses in flight
Reads held by memory            2       Fills out of order
Accesses per run                4       Longest run that finishes in time
Stores per run                  1       One new value per run
=============================== ======= =========================================

A run of six accesses with a three-deep FIFO was cut off at 290 s, with 5.66
million states explored by one of its two threads, so the run was cut to four
accesses and the FIFO to two entries. With the hold added, resends that did
not count against the run gave more than 9 million states. A hold limit of 3
gave 5,570,814 states in 163 s, against 4,724,083 states in 127 s for a limit
of 2, both with the wait bound raised by two cycles, so the limit was set to 2
to keep the run well inside the 300 s cut-off.

The configurations are listed below. The first is the model as written, and
the others are made by ``make model``.

================ ============================================ ================================
Configuration    Constants changed                            Purpose
================ ============================================ ================================
Base             none                                         Safety rules and the wait bound
                                                              under any memory and resend
                                                              timing
``timed``        ``TIMED``, ``HOLD_LIMIT`` 12                 Acceptance bounds, read latency
                                                              of 1 cycle
``latency``      ``TIMED``, ``HOLD_LIMIT`` 13,                Acceptance bounds, read latency
                 ``READ_LATENCY`` 2                           of 2 cycles
``one_waiter``   ``TIMED``, ``HOLD_LIMIT`` 10, ``RECORDS`` 1  Acceptance bounds, one waiter
                                                              record
``three_warps``  ``WARPS`` 3, ``RECORDS`` 1                   Turn order of three warps
================ ============================================ ================================

In a timed configuration the environment meets the terms under which the
Interface Specification (section 6.3) bounds the time a holder needs. The
memory request port is always ready, so the FIFO head is executed in every
cycle. Memory offers each fill at most ``READ_LATENCY`` cycles after its
read's handshake, and C takes it then, because C takes a fill first. Every
warp sends its rejected lanes again at most ``RESEND_DELAY`` cycles (1 in all
three) after the reject's decision, or as soon after as C takes a new access.
These resends fall outside the run's count of accesses, so no rejected lane is
dropped, and a run starts again only once none is left. The hold limit is one
cycle above ``B``, the smallest value that the specification's condition
``B < HOLD_LIMIT`` allows.

The specification's bounds are taken at the size of the model as listed below.
A fill goes alone and first at C, so each outstanding fill costs one cycle,
where the specification allows ``FILL_WAIT_LIMIT + 1``. The pipeline depth is
that of C, T1 and T2.

=========================== ===================================== ======= ========= ============
Bound                       In the model                          timed   latency   one_waiter
=========================== ===================================== ======= ========= ============
Kept resources free (``B``) ``FIFO_DEPTH + L + ENTRIES x SECTORS  11      12        9
                            + 2 x RECORDS``
Holder accepted             ``B + R + 3``                         15      16        13
Lanes of one line accepted  ``WARPS x (HOLD_LIMIT + 2)``          28      30        24
=========================== ===================================== ======= ========= ============

The holder's count starts when the warp's first hold starts, and the one-line
count at its first reject for a resource or for the hold. Both run until an
access of the warp is decided with no lane rejected, also after the hold has
ended, and a count that reaches its bound fails the check.

The three-warp configuration is not timed, and its wait bound is 10 cycles.
It has one waiter record, so that one miss takes it and the other three
accesses of a run can leave all three warps waiting. A warp is then passed
over by both others before it holds, which a probe of the checker showed to
be reached. Two earlier runs, made before rejected loads served their hit
lanes, did not reach it. With two waiter records, untimed, four accesses leave
at most two warps waiting, and that run took 890 s on one thread for
17,050,829 states. Timed, with five accesses, it passed every check with
3,439,381 states in 341 s, but no state had three warps waiting, because the
entries free too quickly.

3.3 Properties
--------------

The checks are listed below by the name the checker reports.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Check
     - Kind
     - Meaning
   * - line in two ways
     - invariant
     - At most one way of the set holds a line
   * - reserved way victimized
     - assertion
     - A victim is never a reserved way
   * - line in two entries
     - invariant
     - At most one PRT entry per line
   * - way reserved exactly by its entry, entry line matches its way
     - invariant
     - Reservation and entry agree
   * - open entry marks arrived sectors valid
     - invariant
     - Fill rule of an open entry
   * - valid sector holds the newest write
     - invariant
     - No stale valid data
   * - load returns a younger write, load older than its own store
     - assertion
     - Data of every lane read at D1, hit or replay
   * - fill for a free entry, fill for a sector not requested
     - error
     - Unexpected fills
   * - memory request FIFO overflow
     - assertion
     - An access never meets a full FIFO at T2
   * - waiter list overflow, replay of a free waiter record, entry retires
       with replays left, waiter record on a live list
     - assertion, invariant
     - Waiter list and replay order
   * - lane written back twice, accepted lanes owed match waiter records
     - assertion, invariant
     - Every accepted load lane is returned exactly once
   * - another warp took the held entry, another warp took the held waiter,
       another warp took the held way
     - assertion
     - While a hold lasts, only the holder takes the last free entry, waiter
       or unreserved way
   * - holder rejected with its resources free
     - assertion
     - The holder can take what the hold keeps for it
   * - hold kept by a warp that does not wait
     - invariant
     - A hold ends at the decision that stops its holder waiting
   * - cycle past the hold's start
     - assertion
     - No cycle passes the latest start of a hold
   * - waiting warp passed over twice
     - assertion
     - Before a waiting warp holds, every other warp holds at most once
   * - waiting warp without the hold past the bound
     - invariant
     - A waiting warp holds within the wait bound of its first reject
       (section 3.5)
   * - kept resources not free within the bound of the hold's start
     - invariant, timed
     - The entry, waiter and way kept for a holder are all free once the
       hold has lasted ``B`` cycles
   * - holder not accepted within the acceptance bound
     - invariant, timed
     - Every rejected lane of a holder is accepted within ``B + R`` cycles of
       its first hold's start plus the pipeline depth (section 3.6)
   * - rejected access not accepted within the bound for one line
     - invariant, timed
     - Rejected lanes of one line are accepted within
       ``WARPS x (HOLD_LIMIT + 2)`` cycles of the first reject
   * - memory holds more reads than the model
     - assertion, timed
     - Two read slots suffice for a memory that is always ready. This is a
       limit of the model, not a rule of the block

The hold count is a range of ``0`` to ``HOLD_LIMIT - 1``, so a hold that
outlived its limit would stop the checker with a range error.

Deadlock is checked by stuttering detection. Resends and cycles that pass
while a warp waits make paths infinite, so a state from which a waiting warp
can never be served is not reported as a deadlock. A Rumur liveness property
that every rejected access is accepted was tried on a version with resends
outside the run's count. Its search ended at 9.23 million states in 234 s, but
the liveness pass then proved about 2,000 states per second with 8.8 million
left, so the property was removed. Acceptance is checked instead by the counts
of the timed configurations, which turn the specification's bounds into
safety properties. In the other configurations memory and resends may wait
without limit, and the wait bound shows only that the hold reaches every
waiting warp.

To show that the hold checks can fail, the model was run with one rule
changed. The runs are listed below. The
states at the first error vary from run to run, because two threads search
in parallel.

.. list-table::
   :header-rows: 1
   :widths: 44 42 14

   * - Change
     - First error
     - States
   * - An allocation of the other warp ignores the hold
     - another warp took the held entry
     - 83,263
   * - A merge of the other warp ignores the hold
     - another warp took the held waiter
     - 481,413
   * - An expired hold starts again for its holder
     - waiting warp without the hold past the bound
     - 40,802
   * - A hold is not ended by its holder's accepted access
     - hold kept by a warp that does not wait
     - 849,610
   * - The hold goes to the last holder while it waits
     - waiting warp passed over twice
     - 718,413
   * - The holder's own accesses are checked against the hold
     - holder rejected with its resources free
     - 106,425
   * - A first reject allows two cycles without a hold
     - waiting warp without the hold past the bound
     - 1,669,868
   * - The search for the next holder starts two warps after the last
       holder (``three_warps``)
     - waiting warp passed over twice
     - 1,864,837
   * - The wait bound one cycle lower (``three_warps``)
     - waiting warp without the hold past the bound
     - 6,401,316
   * - The acceptance bound one cycle lower, 14 (``timed``)
     - holder not accepted within the acceptance bound
     - 201,250
   * - ``B`` of the kept-resources check lowered from 11 to 4 (``timed``)
     - kept resources not free within the bound of the hold's start
     - 96,482
   * - The one-line bound lowered from 28 to 14 (``timed``)
     - rejected access not accepted within the bound for one line
     - 201,249
   * - Hit lanes of a rejected LD served but not counted as accepted
     - accepted lanes owed match waiter records
     - 13,327

Before the check on the holder's rejects was added, the change in which the
holder's own accesses are checked against the hold found nothing and reached
the same 4,724,083 states as the unchanged model, because no other check
depends on the holder being accepted.

The rows from the search that starts two warps late on were run with one
thread on the model of this document. The others were run before the third
warp and the served hit lanes were added. In the ``timed`` configuration each
bound passes one cycle higher than the value that fails, at 15, 5 and 15. A
holder is therefore accepted at the latest in the 15th cycle of its first
hold, which is exactly the bound, the kept resources are free after at most 5
of the 11 cycles of ``B``, and rejected lanes of one line are accepted within
15 of the 28 cycles allowed. The three-warp wait bound of 10 cycles is also
reached exactly.

3.4 Left out
------------

The parts of the block outside the model are listed below.

================================== ==============================================
Left out                           Reason
================================== ==============================================
FENCE                              Its T2 update is the close and clear of the
                                   message model, forwarded as any T2 write
Writeback port stall               Writeback is always ready
Request queue, coalescer passes    One access per request, on one line
A fill paired with an access       Every fill goes alone (decision 8)
Partial forwarding                 T2 always sees the previous T2 write. No run
                                   without forwarding was made
Shared memory, errors, reset       Outside the tag and PRT protocol
Recorded set of the holder         One set, which is always the holder's
Four or more warps, and three      The three-warp configuration is untimed with
warps with timing                  one waiter record (section 3.2)
Search of the next holder a cycle  The model picks the holder from the waiting
ahead                              bits when the hold starts. The tag unit
                                   searches a cycle earlier, so a warp that
                                   starts waiting in that cycle can be passed
                                   over by a warp after it in the turn order
Other timings of the acceptance    The bounds are checked at read latencies of
bounds                             1 and 2 cycles, a resend delay of 1 cycle,
                                   every warp resending on time and the memory
                                   request port always ready
Acceptance in untimed runs         No property says that a rejected access is
                                   accepted when memory or resends may wait
                                   without limit (section 3.3)
Lanes of a resend                  A resend carries exactly the rejected lanes,
                                   so the requester's rule that a resend holds
                                   no lane still owed is not checked
Runs longer than four accesses     Cut for run time
================================== ==============================================

3.5 Wait bound
--------------

With the wait bound as the Interface Specification (section 6.3) first gave
it, the model failed within its first 1.3 million states in every run made.
One trace is listed below, with W0 and W1 the warps and X one line. Memory executes X's read after cycle 3 and holds its
fill throughout.

===== ==========================================================================
Cycle Event
===== ==========================================================================
1     W1 sends LD of X sector 0.
2     W0 sends LD of X sector 0.
3     W1's LD allocates an entry and the first waiter record.
4     W1 sends LD of X again. W0's LD merges and takes the second record.
5     W0 sends LD of X again. The run's four accesses are spent.
6     W1's LD is rejected (``REJECT_WAITER``), and W1 starts waiting.
7     W0's LD is rejected (``REJECT_WAITER``), and W0 starts waiting. No hold
      is active yet.
8, 9  W0 holds, as the first hold after reset, and the hold expires.
10    No hold, as allowed after an expiry. W1 has gone four cycles without the
      hold since its reject, and the invariant fails.
===== ==========================================================================

By the rules of section 6.2 the hold can start two cycles after W1's reject,
and at that point W0 also waits and comes first in the turn order. W0's hold
lasts ``HOLD_LIMIT`` cycles and W1's can start two cycles after it ends, so W1
holds up to ``(WARPS - 1) x (HOLD_LIMIT + 2) + 2`` cycles after its first
reject, 6 in the model. The bound as first written counted ``HOLD_LIMIT + 2``
cycles for each earlier holder and left out the start delay of the first hold.
The Interface Specification now gives the bound with the two cycles added
(48,224 cycles at 48 warps), and the model and the tag unit checker use it. A
copy of the model with one cycle fewer fails, and the model passes.

The bound as first written holds under two tighter rules, checked on a copy. A
warp that starts waiting in the cycle before a hold starts cannot take that
hold, and at most one cycle without a hold follows an expiry. With both rules
the copy passes at that bound with 3,920,794 states in 79 s, and with either
rule alone it fails.

3.6 Acceptance bound
--------------------

The ``latency`` and ``one_waiter`` configurations fail the acceptance bound of
the Interface Specification (section 6.3), and both failures are
disagreements with it. In each, a resend of the holder is decided with a
reject that is not a resource reject, ``REJECT_CLOSED`` or
``REJECT_COMPLETE``. By section 6.2 that decision ends the hold and the holder
stops waiting, so the kept resources are given up before the holder's lanes
are accepted. ``B`` has no term for the wait that follows, and a larger hold
limit does not help, since both configurations fail in the same way with
``HOLD_LIMIT`` at 20. The tag unit ends the hold on the same decisions. Both
cases are known failures of ``make model``.

The first case is listed below, from the ``latency`` configuration (two
warps, read latency 2, resend delay 1, ``HOLD_LIMIT`` 13, bound 16 cycles).
W0 and W1 are the warps, X and Y lines, and cycles are counted from the start
of W1's hold.

====== =========================================================================
Cycle  Event
====== =========================================================================
Before W1 loads X sector 0 and W0 loads both sectors of X, which takes both
       waiter records. W1 then loads Y, is rejected (``REJECT_WAITER``), starts
       waiting and holds.
2, 4   W0 sends LD_BYPASS of Y. It is rejected (``REJECT_HELD``), since fewer
       than two entries and waiters are free, and W0 starts waiting.
3      W1's resend is rejected again (``REJECT_WAITER``).
6      X's last replay retires its entry. Both entries, waiters and ways are
       free.
7      W0's resent LD_BYPASS is not held, since two of each are free. It takes
       a closed entry for Y, and W0 stops waiting.
8      W1's resend is rejected (``REJECT_CLOSED``). The hold ends and W1 stops
       waiting.
10     Y's fill is taken at C, two cycles after its read left.
11, 14 W1's resends are rejected (``REJECT_CLOSED``).
15     W0's replay retires Y's entry.
16     W1's next resend is at T1. It is accepted in cycle 17, past the bound.
====== =========================================================================

The second case is listed below, from the ``one_waiter`` configuration (two
warps, one waiter record, read latency 1, resend delay 1, ``HOLD_LIMIT`` 10,
bound 13 cycles), with cycles counted from the start of W0's first hold.

====== =========================================================================
Cycle  Event
====== =========================================================================
Before W1 loads X sector 0, which takes the only waiter record. W0 loads both
       sectors of X, is rejected (``REJECT_WAITER``), starts waiting and
       holds.
1      X's fill is taken at C.
4      W0's resend is decided after the fill completed X's entry. Its sector 0
       lanes are served and its sector 1 lanes are rejected
       (``REJECT_COMPLETE``). The hold ends and W0 stops waiting.
5      W1 loads Y (sent in cycle 3), is rejected (``REJECT_WAITER``) and
       starts waiting.
6      X's replay retires the entry and frees the record. W1 holds from cycle
       7, as the next waiting warp.
7      W0's resend of sector 1 would take the last record and is rejected
       (``REJECT_HELD``). W0 starts waiting again.
8      W1's resend takes Y's entry and the record, which ends W1's hold. W0
       holds again from cycle 10.
10, 13 W0's resends are rejected (``REJECT_WAITER``), since Y's waiter holds
       the record. After cycle 13 W0's lanes are still not accepted.
====== =========================================================================

The ``timed`` configuration passes, with the holder accepted at the latest in
cycle 15, exactly the bound. With a read latency of 2 the latest acceptance
is in cycle 19 against a bound of 16, and with 3 in cycle 20 against 17 (hold
limit 14).
With the acceptance bound raised to 60 cycles, the ``latency`` and
``one_waiter`` configurations pass every other check, the one-line bound
included, so with two warps the holder that loses its hold still gets its
next turn in time. With more warps it waits behind every other waiting warp
again, and section 6.3 does not allow for that.

4. Decisions
============

Writing the models required the decisions below. Each is allowed by the plan,
and the ones marked as new are not stated there.

==== ======================================================== =================
No.  Decision                                                 Status
==== ======================================================== =================
1    A rejected LD serves its lanes on valid sectors, unless  Stated
     its line's entry is closed, and its resend carries only
     the rejected lanes. The message model, which does not
     count lanes, rejects the whole access.
2    An LD on a line whose entry is closed is rejected even   Stated
     when every needed sector is valid.
3    An LD on a line whose open entry has every requested     New
     sector arrived is served if every needed sector is
     valid. Otherwise its lanes on missing sectors are
     rejected and the others served (decision 1).
4    An allocating LD serves the lanes on valid sectors at    New
     once, and its waiter holds only the lanes on missing
     sectors, as for a merge. The read names only the
     missing sectors. An LD_BYPASS waiter holds every lane.
5    A way holds a line only while it is reserved or has a    New
     valid sector. Otherwise it is empty and its tag never
     matches. The one-match assertion counts only ways that
     hold a line.
6    A tag miss takes the pseudo-LRU way if unreserved, else  New
     the other way if unreserved, else it is rejected. Loads
     that hit, merge or allocate and LD_BYPASS allocations
     point the pseudo-LRU bit at the other way. Stores leave
     it.
7    A merge that needs sectors not yet requested enqueues    New
     one read for only those sectors, with the entry's id.
8    Hit or miss is known only at T2, so C cannot pair a      New
     fill with a miss or a store without a hit. A fill is
     paired only with an access whose opcode never uses the
     banks (LD_BYPASS, FENCE), and goes alone otherwise. The
     pipeline model sends every fill alone.
9    C takes a fill first, then the next replay (lowest       New
     numbered entry, its list in order), then a new access.
10   A fill updates arrived and valid bits at its T2 and      New
     writes the row at its D1. Replays of the entry start at
     C in the cycle after that T2 at the earliest.
11   C admits a new access only when the FIFO's free slots    New, from the
     exceed the accesses at T1 and T2. Each access enqueues   counterexample
     at most one request.                                     in section 6
12   A waiter record is freed at its replay's T2. The entry   New
     and the way's reservation end at the T2 of the last
     replay.
13   Every field written at T2 is forwarded to the access at  Stated
     T1: tag, valid and reserved bits, pseudo-LRU bit, entry
     state, line, way, sectors requested and arrived, waiter
     lists and free records.
14   A FENCE leaves C once the write count is zero. Its own   New
     warp's stores have passed T2 before the FENCE is sent,
     because a warp sends a request only after the previous
     one is accepted.
==== ======================================================== =================

5. Results
==========

Both models were run by ``make model`` with two checker threads, on an
eight-core machine beside two layout flows, and the whole target took 7 min
50 s with the issue engine's models. The one-thread times and peak memory
come from separate runs of the same files with one thread, also beside the
layout flows. A failing configuration stops at its first error, and the
states it has explored by then vary with the threads. The results are listed
below.

======================== ============ ============ ======= ================== =================================
Model                    States       Rules fired  Time    One thread         Result
======================== ============ ============ ======= ================== =================================
Message                  95,451       343,813      7 s                        No error, liveness proved
Pipeline                 4,747,678    10,142,610   126 s   219 s, 311 MB      No error, no deadlock
Pipeline ``timed``       202,330      338,241      7 s     13 s, 18 MB        No error, no deadlock
Pipeline ``latency``     252,115      370,793      7 s     29 s, 484,394      Acceptance bound broken
                                                           states             (section 3.6)
Pipeline ``one_waiter``  130,274      190,106      4 s     13 s, 244,291      Acceptance bound broken
                                                           states             (section 3.6)
Pipeline ``three_warps`` 7,411,323    15,400,340   192 s   308 s, 542 MB      No error, no deadlock
======================== ============ ============ ======= ================== =================================

Serving the hit lanes of rejected loads took the base configuration from
4,724,083 to 4,747,678 states. The pipeline runs with one rule changed listed
below were made before the hold was added, and the hold's own are listed in
section 3.

To show that the checks can fail, each model was also run with one rule
changed. The runs are listed below. Every run that found an error stopped in
three seconds or less.

======================================== ================================== ========
Change                                   First error                        States
======================================== ================================== ========
Store to a line with an entry writes     load returns a younger write       3,607
the valid words of the row
Fill data read at fill time, not at      load returns a younger write       619
the read's arrival
FENCE does not wait for acknowledgements FENCE passes an unacknowledged     58
                                         write
LD_BYPASS allowed on a line with an      waiter sectors requested           17
entry
Store does not close the entry           valid sector holds the newest      218
                                         write
FENCE keeps the valid bits               none                               102,720
Merge onto an entry whose sectors have   none (message model)               96,757
all arrived
Victim ignores reserved bits             reserved way victimized            21,693
A tag match on a partial miss takes a    line in two ways                   33,151
victim
Merge onto an entry whose sectors have   waiter list overflow               79,484
all arrived
C checks only that the FIFO is not full  memory request FIFO overflow       155
Store keeps the valid bits of an entry   valid sector holds the newest      22,054
                                         write
Fill of a closed entry marks sectors     valid sector holds the newest      2,074
valid                                    write
Entry retires at its first replay        waiter record on a live list       5,515
LD merges onto a closed entry            load older than its own store      77,069
LD hits on a line with a closed entry    none                               707,261
======================================== ================================== ========

Three changes found nothing, and each says something about the rules:

- With one L1 and no other writer, the line stays coherent with memory for its
  own writes, so the FENCE invalidation cannot be observed. The FENCE must be
  tested with writes that reach memory from outside the block.
- A merge onto an entry whose sectors have all arrived is harmless to data in
  the message model, which replays atomically. The pipeline model shows that it
  breaks the waiter list, so the rule is needed for the replay order.
- A hit on a line whose entry is closed returns correct data, because the
  close clears the valid bits of the stored sectors. The rule that matters is
  that no load merges onto a closed entry. Rejecting the hit too (decision 2)
  is kept as the simpler rule.

6. Counterexamples and Directed Tests
=====================================

Each counterexample is listed below with the directed test that should
reproduce it. Warps are W0 and W1, and X, Y and Z are lines of one set. The
first comes from a rule that the plan left out, and the others from rules
already stated. The last two are the acceptance-bound cases of
section 3.6, and their tests are expected to fail against the Interface
Specification as it stands.

==== ===================================================== ==========================================
No.  Counterexample                                        Directed test
==== ===================================================== ==========================================
1    With memory not taking requests, W1 stores to X in    Hold the memory request port not ready,
     cycle 1 and W0 misses on Y in cycle 2. In cycle 4     fill the FIFO to two below its depth, and
     the FIFO holds the store, Y's read is at T2, and C    send three stores or misses from two
     admits W1's miss on X because one slot is free. The   warps back to back. No request is lost
     miss meets a full FIFO at its T2.                     or rejected, and C stalls the third.
2    W1 misses on X and W0 stores to X, closing X's        Miss on X, store to X, miss on Z, return
     entry with its fill held. W1 misses on Z, which       Z's fill only, then miss on Y. Y is
     fills and replays, then misses on Y. The victim is    rejected. X's fill and replay then
     the pseudo-LRU way, which X still reserves.           complete with the old value.
3    W1 misses on Z sector 0, which fills and replays.     Partial-line miss then a load of both
     W1 then loads both sectors of Z. The miss on sector   sectors, with a store between them. Z
     1 takes a victim way, and Z sits in two ways.         keeps one way and every read is newest.
4    W1 misses on X and on Y, both fill, and their         Return a fill and, while its replays are
     replays are pending. Loads of both sectors of Y       pending, send loads that need a sector
     from both warps merge onto Y's entry and overflow     not requested. They are rejected, then
     its waiter list.                                      miss and complete after the retire.
5    W1 misses on X and W0 merges. The fill arrives        Miss and merge, fill returned, then a
     (sector valid, replays pending), W1 stores to X and   store from one warp and a load from the
     W0 loads X. The stored sector stayed valid with the   other before the replays. The older
     old data.                                             loads return the old value, the younger
                                                           load is rejected and then returns the
                                                           store's value.
6    W1 misses on X sector 0 and W0 merges both sectors.   Store between a miss and its fill, with
     W1 stores to X before the fill of sector 0, and       a second read outstanding. After the
     the fill of the closed entry marks the sector valid   retire, a load of X misses and returns
     with the old data.                                    the store's value.
7    W1 misses on both sectors of X and W0 merges sector   Several waiters on one entry. The entry
     0. After the fill both load X again. The entry        retires only after the last replay, and
     retires at its first replay and the second record     every lane is written back once.
     is orphaned.
8    W0 misses on both sectors of Y, W1 stores to Y        Load, store and load of Y with the fill
     sector 0 and then loads it before the fill. The       held. The second load is rejected and
     load merges onto the closed entry and returns the     then returns the store's value.
     fill data, older than its own store.
9    W0 misses on X and then stores to X. Memory reads     Load miss then store from one warp, with
     the fill data when it answers, after the write.       the fill delayed past the write. The load
                                                           returns the old value.
10   W1 misses on X and W0 stores to X. The store writes   Store from another warp while a miss is
     the row, and the replay returns a value younger than  pending. The older load returns the old
     its load.                                             value.
11   An LD_BYPASS on a line with an open entry replaces    LD_BYPASS while an entry of its line is
     the entry's requested sectors, and a pending fill     open or closed. It is rejected.
     names a sector no longer requested.
12   W1 holds for a load of Y. Once two entries are free,  Hold a warp on a full PRT for line Y,
     W0's LD_BYPASS of Y takes a closed entry, and W1's    then send LD_BYPASS or ST to Y from
     resend is rejected (``REJECT_CLOSED``), which ends    another warp as entries free. The time
     the hold (section 3.6).                               until the holder's lanes are accepted
                                                           is checked against the bound.
13   W0 holds for a merge onto X. X's fill completes the   Hold a warp whose load needs a waiter on
     entry, and W0's resend is rejected                    a line with its fill outstanding, return
     (``REJECT_COMPLETE``), which ends the hold. W1 then   the fill, and let another warp miss on
     takes the freed record (section 3.6).                 a second line. The time until the
                                                           holder's lanes are accepted is checked
                                                           against the bound.
==== ===================================================== ==========================================
