============================
Yucay-WS L1 Design Review
============================

1. Scope
========

The plan of the L1 block was reviewed before design work by a reviewer who had
no part in it and was given the requirements, the plan and the LDST protocol of
the issue engine. The reviewer worked concrete cases through the plan and
reported the faults that could be shown. Findings L1-DR-1 to L1-DR-6 were
fixed in the plan before the RTL was written. L1-DR-7 and L1-DR-8 were found
later in a review of the tag unit and of the reject and progress rules, and
L1-DR-9 by the streaming-miss measurement. They were fixed in the RTL.
L1-DR-10 was found while the response unit was proved, and L1-DR-11 while the
input rules were written as assertions. Both were fixed in the
specification. Every fix is part of the Yucay-WS L1 Interface Specification.

2. Findings
===========

Each finding is listed below with its failing case, its severity, the fix and
the test or run that covers it. Test names are top-level tests of
``dv/l1/tests/tests.list`` unless a make target is named.

.. list-table::
   :header-rows: 1
   :widths: 8 34 7 29 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1-DR-1
     - LD_SHARED with even lanes on word A and odd lanes on word B, both in
       bank 0. With a pass rule of "no conflict against any lower remaining
       lane", lane 2 is held back by lane 1, every pass serves one lane and a
       2-way conflict takes 32 passes.
     - High
     - A pass serves, in each bank, the lowest remaining lane and every
       remaining lane that names the same word, from same-bank and same-word
       matrices formed at stage A.
     - ``shared_conflict_n`` (every N from 1 to 32 with broadcast lanes
       interleaved), ``shared_broadcast_store``, ``perf_conflict``
   * - L1-DR-2
     - A load of 32 lines that all hit reaches W long before its last access
       is decided. With writebacks held behind the accept, W fills, stalls C
       and the last access never reaches T2. A FENCE holding the accept
       stream while other warps' hits fill W stalls C as well, so fills are
       not written and the acknowledgement the FENCE waits for stays behind
       a fill.
     - High
     - W gathers the lanes of an unaccepted load into one record, reserved
       for every load between C and T2. FENCE waits at C instead of holding
       accepts, and fills and replays pass it. Write acknowledgements have
       their own input, always taken.
     - ``wb_stall_uncoalesced``, ``fence_fill_before_ack``, ``fence_writes``
   * - L1-DR-3
     - One sector per fill beat needs four 8-bank writes per line and a
       coalesced replay all 32 banks, so a line takes 5 array cycles, exactly
       the 0.2 lines per cycle then targeted, before any bubble.
     - High
     - A fill beat carries every sector of its read and is written in one
       cycle beside an access that uses none of its banks. A line takes two
       array cycles, the 32-entry PRT (about 0.29 lines per cycle at a
       100-cycle latency) is the limit, and the target is 0.25.
     - ``perf_miss_stream``
   * - L1-DR-4
     - Line L is valid in way 2 with sectors 0 and 1. A load of sectors 1 and
       2 misses sector 2 with no entry and takes a pseudo-LRU victim, way 0.
       L is then held in two ways, a hit reads one row for sectors held in
       two, and stores update one copy.
     - High
     - A miss whose tag is held reserves its own way and keeps its valid
       sectors. Only a tag miss takes a victim. An assertion allows at most
       one tag match per set.
     - ``partial_line`` (partial miss, then hits across both sector groups,
       with a store between them), tag unit checker
   * - L1-DR-5
     - Streaming misses write the tag RAM at T2 while the next access reads it
       at T1. A waiter write at T2 can meet a replay read, and a list append
       also writes the old tail's pointer. The reused RAM wrapper needs a
       depth that is a multiple of 256.
     - Medium
     - Tags and list pointers are flops. Waiter records are in a one-read
       one-write RAM on ``fakeregfile_64x64`` tiles behind a new wrapper.
     - ``streaming_one_set``, ``merge_during_replay``, unit test
       ``ram_1r1w``
   * - L1-DR-6
     - LD X misses and is accepted, then the same warp stores X. A memory that
       applies the write on arrival but takes the fill data when it answers
       returns the store's value to the older load.
     - Medium
     - The memory side executes the requests of a line in arrival order, so a
       read returns exactly the writes that arrived before it. The memory
       model of the testbench takes a read's data when the read arrives.
     - ``store_pending_fill`` (LD X miss, then ST X from one warp, with the
       fill delayed past the write)
   * - L1-DR-7
     - 48 warps stream load misses to distinct lines behind a 100-cycle
       memory. The PRT fills, warp 3 is rejected and a hold for warp 3
       starts. Entries free over the next cycles, yet every miss of another
       warp is rejected (``REJECT_HELD``) until warp 3 resends, for up to
       ``HOLD_LIMIT`` cycles.
     - High
     - A hold keeps only one entry, one waiter and one way of the holder's
       recorded set, which is all its access lacks. Other warps allocate from
       the rest and are rejected (``REJECT_HELD``) only for the last free one.
     - ``progress_flood``, ``progress_others_allocate``, tag unit checker
       (last entry, waiter and way kept for the holder), unit test ``lookup``
   * - L1-DR-8
     - A warp rejected with ``REJECT_HELD`` takes the next hold only if its
       retry is the first access rejected for a resource after the hold ends,
       so under a steady flood one warp can be passed over without limit. An
       LDST instruction whose lanes are rejected keeps its collector unit
       until accepted, so the starved warp stops its whole CTA at the next
       barrier.
     - High
     - Every waiting warp is recorded, and the hold passes to the first
       waiting warp after the last holder in warp order. Every waiting warp
       holds within ``(NUM_WARPS - 1) x (HOLD_LIMIT + 2) + 2`` cycles of its
       first reject (see L1-PM-3).
     - ``progress_flood``, ``progress_rotation``, tag unit checker (turn
       order, start within two cycles, wait bound), unit test ``lookup``
   * - L1-DR-9
     - 48 warps stream load misses behind a 100-cycle memory, and rejected
       lanes are sent again at once. Every cycle forms a load access that
       uses all 32 banks, so no fill can be paired. Each fill waits the fill
       wait limit of 4 cycles and is then written alone, one line per 5
       cycles, which caps the stream at 0.2 lines per cycle against its 0.25
       target.
     - High
     - ``FILL_WAIT_LIMIT`` is 2 cycles, so a fill is written within 3 cycles
       of reaching the head of the fill buffer, and ``B`` falls to
       ``L + 520``.
     - ``perf_miss_stream``, coalescer checker (fill wait bound), unit test
       ``coalesce``
   * - L1-DR-10
     - Warp 3 sends load A with tag 2 and lanes 0 to 15, which miss. Before
       A's accept response is taken, it sends load B with tag 2, the same
       ``dst`` and lanes 16 to 31. A's waiters are replayed while both
       writeback records are open, and each replayed lane matches both
       records, so it is written back twice.
     - Medium
     - The specification allows a load to reuse a tag that an earlier load
       still owes writebacks for only after the earlier accept response has
       been taken, as the issue engine does when it resends rejected lanes.
       A load sent earlier is a protocol violation.
     - ``make formal`` (``l1_resp``, a bounded run with the single-match
       property added finds the case at step 4 without the rule), response
       checker (``a_replay_match_single``), ``resend_gather``
   * - L1-DR-11
     - Warp 3 sends a load with tag 2 and an empty mask. Before its accept
       response is taken, it sends a one-lane load with tag 2 that misses.
       The empty load owes no writeback, so the rule of L1-DR-10 as first
       written allowed this, but the block opens a writeback record for the
       empty load as well, and the replayed lane matches both records.
     - Medium
     - The specification requires the earlier accept to be taken before any
       load reuses its tag, an empty load included.
     - Top-level checker (``a_tag_reuse_accepted``), shown to fire on this
       sequence in a directed run that is not in the test list;
       ``a_replay_match_single``

3. Findings of the Protocol Models
==================================

The message and pipeline models of the Yucay-WS L1 Protocol Models (section 6)
found the faults below in rules that the plan left open. Their other
counterexamples come from rules changed on purpose to show that the checks can
fail, and each of them is a directed test of its own.

.. list-table::
   :header-rows: 1
   :widths: 8 34 7 29 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1-PM-1
     - With the memory request port not ready, W1 stores to X and W0 misses
       on Y in the next cycle. Two cycles later the FIFO holds the store, Y's
       read is at T2, and C admits W1's miss on X because one slot is free.
       The miss meets a full FIFO at T2, and a request is lost or the miss
       must be rejected for space.
     - High
     - Every global access reserves a memory request slot at C and pushes at
       most one request. An unused slot is returned at T2.
     - Memory interface checker (no push into a full FIFO), coalescer
       checker (slot taken only when free), ``random_stress`` (memory request
       port held not ready), pipeline model
   * - L1-PM-2
     - The plan pairs a fill with an access that uses no banks, such as a
       miss or a store without a hit. Hit and miss are known only at T2, so C
       cannot tell, and a fill paired with what turns out to be a hit writes
       a bank that the hit reads in the same cycle.
     - Medium
     - C pairs a fill only with an access none of whose lanes lies in a bank
       the fill writes, hit or miss. Otherwise the fill waits, and after
       ``FILL_WAIT_LIMIT`` cycles it takes a cycle alone.
     - Coalescer checker (fill wait bound, urgent fill alone), data array
       checker (one use per bank and cycle), ``perf_miss_stream``
   * - L1-PM-3
     - W1 and W0 take both waiter records of line X, whose fill is held, and
       are rejected in cycles 6 and 7. The first hold starts in cycle 8 and
       goes to W0, first in turn, and expires after cycle 9. With no hold in
       cycle 10, W1 has waited four cycles, the bound for two warps and a
       hold limit of 2.
     - Low
     - The wait bound counted ``HOLD_LIMIT + 2`` cycles per earlier holder and
       left out the first hold's start, up to two cycles after the reject.
       The specification's bound is now ``(NUM_WARPS - 1) x (HOLD_LIMIT + 2)
       + 2`` cycles. The acceptance bound of ``NUM_WARPS x (HOLD_LIMIT + 2)``
       cycles already allowed for it.
     - Pipeline model (wait bound invariant), tag unit checker
       (``a_wait_bound``)
   * - L1-PM-4
     - W1 is rejected for the last waiter on line Y and holds. A second
       entry frees, so W0's bypass load of Y is not held and closes a new
       entry for Y. W1's resend is rejected with ``REJECT_CLOSED``, which is
       not a resource reject, so the hold ends and W1 stops waiting. At a
       read latency of 2 it is accepted in cycle 17 of the hold, past the
       acceptance bound of 16. With one waiter record a ``REJECT_COMPLETE``
       ends the hold in the same way.
     - Medium
     - Open. The specification's acceptance bound assumes that a holder
       meets only resource rejects. Either the hold must last through
       ``REJECT_CLOSED`` and ``REJECT_COMPLETE``, or the bound must count
       the wait again after them. Listed in the README's known issues.
     - Pipeline model (configurations ``latency`` and ``one_waiter`` of
       ``make model``, both failing)
