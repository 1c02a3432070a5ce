=================================
Yucay-WS L1 Verification Plan
=================================

1. Testbench
============

1.1 Models
----------

The top-level testbench ``tb_l1`` instantiates ``yws_l1`` at the sizes of
its build (section 3.5) and drives every port from a bus-functional model written as a module with
tasks. The models share the block's reset, so a reset drops every transfer
in flight on either side, as the Yucay-WS L1 Interface Specification
(section 10) requires. The models are listed below.

============== ========================== ==============================================================================
Model          Module                     Behaviour
============== ========================== ==============================================================================
Requester      ``yws_l1_requester_bfm``   Credit count, one queue per warp in program order, resend of rejected lanes with the same tag and destination, accept and writeback ready with random gaps and stalls
Memory         ``yws_l1_mem_bfm``         Line memory with preloads, fixed or random read latency, fills in or out of order, fills held per line, error bits, held or delayed acknowledgements, injected fills and acknowledgements
Window         ``yws_l1_window_bfm``      Window writes, with valid allowed to rise in reset and held until taken
APB            ``yws_apb_bfm``            Register read and write tasks, shared with the issue engine testbench
============== ========================== ==============================================================================

The harness checks that every valid and ready output is low while internal
reset is asserted, that each port comes out of reset in the cycle the
specification gives, and that no window ready, APB ready or interrupt output
is unknown out of reset. A watchdog fails a run when 20,000 cycles pass with
work pending and no progress, and at 4,000,000 cycles.

1.2 Reference model
-------------------

Every handshake is reported to a transaction-level reference model
(``yws_l1_model_pkg``). The model keeps global and shared memory in accept
order and predicts every accept response, every writeback lane and every
memory write. It checks the following:

- accept responses leave in request order, no earlier than six cycles after
  their request, and reject only lanes of LD and LD_BYPASS,
- every accepted load lane is written back exactly once, with its warp, tag
  and destination, never before its accept response, and with the value of
  the last store accepted before it (zero for a lane with an address error),
- every write carries the words and data its store gives, and every read is
  needed by an accepted load,
- a FENCE is accepted only after every write decided before it has been
  acknowledged,
- at the end of a run no request, load lane or write is left over.

Writeback grouping and order, memory requests to different lines, fills and
acknowledgements are free orderings. A preload made during traffic stands for
a write by another agent, so the old and the new value are both allowed until
a FENCE sent after the preload. A write cut short by reset leaves its words
with any value.

A run passes when the model reports no mismatch, no assertion has fired, the
block is idle at the end with every credit returned and every write received,
and the run prints ``TEST PASSED``.

1.3 Knobs
---------

Each test sets the models' knobs for its purpose, and a plusarg of the same
name overrides the knob for a rerun with other timing. The plusargs are
listed below. Latencies are in cycles and rates in percent.

====================================== ========================================================
Plusargs                               Knob
====================================== ========================================================
``TEST``, ``SEED``                     Test name and seed of every random draw
``MEM_LAT_MIN``, ``MEM_LAT_MAX``       Read latency range
``MEM_READY_PCT``                      Memory request ready rate
``FILL_REORDER``                       Fills returned out of request order
``FILL_ERROR_PCT``, ``ACK_ERROR_PCT``  Rates of fills and acknowledgements with the error bit
``WB_READY_PCT``, ``ACCEPT_READY_PCT`` Writeback and accept ready rates
``WATCHDOG``, ``MAX_CYCLES``           Watchdog and cycle limit
====================================== ========================================================

2. Unit Testbenches
===================

The units with the most state have testbenches of their own, each against a
small model written from the specification. Every unit testbench compiles
the bound checkers of its units. They are listed below.

============== =============================================================================================
Testbench      Content
============== =============================================================================================
``req``        Four credits in the four cycles after reset, back-to-back throughput, random requests with addresses near the window end, misaligned lanes, immediates and window writes
``coalesce``   Global grouping, shared passes with N-way conflicts and broadcast lanes, empty requests, fill pairing, replays, FENCE, random traffic with and without a reset in its middle
``lookup``     Hit and miss, merges, every reject cause, stores on pending entries, victims, bypass loads, FENCE, streaming into one set, merges during replays, fill errors, hold limit, hold keeping and rotation, reset in traffic, random traffic
``mem``        FIFO held full and drained one request per cycle, every split of queued and reserved slots at the limit, writes up to 1,015 unacknowledged and then 1,023, fill buffer full, fills and acknowledgements passing an 800-cycle request stall, long back-pressure, fill and acknowledge errors and strays, reset with traffic in flight, random traffic
``resp``       Hit latency and throughput, uncoalesced loads with the writeback port held, replays gathering into a held record, record capacity after traffic
``csr``        Every register and unaligned addresses for read and write, counters, clears meeting events and errors
``ram_1r1w``   Every address written and read, read and write of one address in one cycle, random traffic, in the behavioural build and in the ASAP7 macro build (``ram_1r1w_asap7``)
``data``       Whole-line fills and shared stores of every row, every bank alone, the first and last rows of both halves, word masks, read after write and write after read of one word in consecutive cycles, fills beside reads and writes in the same row, the passes of N-way shared conflicts, idle commands with random fields, random traffic and a reset in traffic, in the behavioural build and in the ASAP7 macro build (``data_asap7``)
============== =============================================================================================

The reference model has a self-test of its own (``tb_l1_model``), which
feeds it hand-written sequences that it must accept and faulty ones that it
must reject.

3. Top-level Tests
==================

The top-level tests are listed in ``dv/l1/tests/tests.list``. Every directed
and rule test runs with seeds 1 and 2, the random test with seeds 1 to 4,
the stress test with seeds 1 and 2 and each performance test with seed 1,
107 runs in all. A line ending in ``known:`` and a reason marks a known
failure, and none is listed.

3.1 Directed
------------

The directed tests each set up one situation of the specification and check
the ports, the counters and the model. They are listed below.

============================= =================================================================================
Test                          Content
============================= =================================================================================
``smoke``                     Miss, hit, store and load of one line, then a shared store and loads
``ops_each``                  One request of every opcode, with the request, read, write, fill and replay counters
``hit_basic``                 Coalesced, reversed, broadcast and one-sector hits, each written back eight cycles after its request
``miss_basic``                One-sector miss, then a request over two lines, with the sectors of every read
``merge_basic``               Two loads merge into one entry, one of them adding a read of a new sector
``partial_line``              A sector miss on a resident line stays in its way, and stores update it
``reject_entries``            Every entry taken, then a miss rejected for ``REJECT_ENTRY``
``reject_waiters``            Every waiter taken, then a merge rejected for ``REJECT_WAITER``
``reject_ways``               Five lines of one set in one request, the fifth rejected for ``REJECT_WAY``
``reject_closed``             A store closes an entry with a fill pending, and a later load is rejected for ``REJECT_CLOSED``
``reject_complete``           A later access reaches a complete entry whose replays wait for records (``REJECT_COMPLETE``)
``progress_flood``            Forty warps flood a full table, and the watched warp gets in within the progress bound
``progress_rotation``         One free entry passes from holder to holder, with one warp resending late
``progress_others_allocate``  Other warps allocate and merge while a slow holder keeps the last entry
``store_pending_fill``        A store to a line whose fill is pending, and older loads return the data from before it
``store_pending_replay``      A store to a line whose replays wait for writeback records
``fence_writes``              A FENCE waits for a held acknowledgement, with hits around it and the writeback port held low
``fence_fill_before_ack``     Misses ahead of a FENCE fill and write back while it waits for an acknowledgement
``bypass_valid``              LD_BYPASS on a valid line reads memory and leaves its sectors invalid
``bypass_entry``              LD_BYPASS on a line with an entry is rejected for ``REJECT_BYPASS``
``shared_conflict_n``         Shared loads with an N-way conflict in one bank for every N from 1 to 32, then in two banks, then stores
``shared_broadcast_store``    Shared stores with every lane on one word, then on four words
``misaligned``                Load, store and shared lanes off word boundaries, with the error log and counts
``out_of_window``             Shared lanes past the window end, with the error log and counts
``bad_opcode``                Four undefined opcodes are accepted, have no effect and are logged
``fill_error``                Fills with the error bit deliver their data and leave the sectors invalid
``protocol_errors``           A fill for a free entry and an acknowledgement with no write
``wb_stall_uncoalesced``      Uncoalesced hits from eight warps with the writeback port held low for 2,000 cycles
``streaming_one_set``         Twenty-four lines of one set loaded back to back, in fixed and random latency
``merge_during_replay``       Loads merge into one entry while another entry replays sixteen waiters
``reset_mid``                 Reset three times with requests, fills and writebacks in flight, then shared and global traffic
``reset_first_cycle``         Requests, a window write and an APB read wait through reset and go in the first cycle allowed, and an acknowledgement sent in reset is ignored
``csr_regs``                  Register map, unmapped addresses, clears and counters
============================= =================================================================================

3.2 Random and performance
--------------------------

The random test (``random``) runs up to 48 warps with every opcode and
undefined ones over a read-only region, a private region per warp and lines
whose sectors are owned by different warps, so that no word is stored by one
warp and loaded by another. Lanes are coalesced or scattered, with a
misaligned lane now and then and a few shared lanes outside the window.
Windows are resized between phases, and the error and request counters are
compared with the model at the end. The stress test (``random_stress``) draws
new memory, writeback and accept timing, stalls, error rates and issue order
at every phase and at random points inside it.

The seeded tests are also soaked outside CI on seeds that the list does not
use. A soak ran on the RTL of commit ``cbf29ec``, two runs at a time.
Each directed and rule test ran on seeds 101 to 105 at 32 and at 4 lanes
(480 runs), ``random`` on 52 seeds and ``random_stress`` on 51 at 32 lanes,
and each of them on 41 seeds at 4 lanes. One run failed, ``random_stress``
at 4 lanes on seed 1029. A read was sent to memory just before a store's
write to the same word, and the memory model reported the word's default
value to the reference model as another agent's write, which a later FENCE
made the only allowed value. The memory model now reports such a default as the
word's first value. That run, the random lines of the list and eight new
seeds then passed at both lane counts. The other runs were made before the
fix, which makes the check stricter, and were not repeated.

The last soak ran 388 runs on commit ``b1f5321``, whose L1 RTL, checkers
and testbench are those of commit ``0c41e20``, two runs at a time on seeds
from 2000 up. Each of the 48 directed and rule tests ran on seeds 2000 to
2002 at 32 and at 4 lanes (288 runs), and ``random`` and ``random_stress``
each on seeds 2000 to 2029 at 32 lanes and 2000 to 2019 at 4 lanes. Every
run passed. The random runs checked about 616,000 requests and 4.5 million
lanes against the reference model. The performance tests were not run.

The performance tests run the workloads of the specification (section 11.2)
and fail when a target of section 11.1 is missed: ``perf_hit``,
``perf_shared``, ``perf_conflict``, ``perf_latency`` and
``perf_miss_stream``.

3.3 Contention and error rules
------------------------------

These tests place events in chosen cycles to reach the contention and error
rows of the specification (sections 5.6 and 8). They are listed below.

======================== ===================================================================================
Test                     Content
======================== ===================================================================================
``fence_open_entry``     A FENCE closes an entry with a fill pending, and a FENCE waiting for a write lets a fill through
``victim_after_hit``     Hits on every way of a set, then misses that take every way, and the hits read the old lines
``fill_race_sweep``      A store, load, bypass load or FENCE sent one cycle later on every pass, meeting the read, the fill, the replay and the retirement
``closed_entry_fills``   Two reads of one entry filled in either order around a store, then a bypass load that closes a valid line
``write_ack_limit``      With acknowledgements held, writes stop with 1,016 to 1,024 unacknowledged, and a FENCE behind them waits for every acknowledgement
``errors_same_cycle``    Request, fill and acknowledge errors placed to reach the log in one cycle or in nearby cycles, and an acknowledge error swept across an ``ERROR_CLEAR``
======================== ===================================================================================

3.4 Limits, stalls and races
----------------------------

These tests drive the block to the limits of the specification and hold its
ports, so that each cover point of the plan is reached on purpose rather than
by a random seed. They are listed below.

========================== ===================================================================================
Test                       Content
========================== ===================================================================================
``fill_pair_force``        Hit streams with fills arriving, so that fills pair with accesses on other banks, wait out their limit behind all-bank accesses and fill the fill buffer
``hold_expire``            The holder of the progress hold never resends, so the hold runs out and passes to the next waiting warp before the old holder
``wb_stall_records``       The writeback port is held until the block stops accepting loads, then released, and every accepted lane is written back once
``merge_partial_fill``     A load merges into an entry after one of its fills has arrived, hitting the arrived sector and adding a read
``reset_busy``             Reset while a FENCE waits, while a hold runs, with the writeback records full and with the memory port stalled, with an acknowledge in every reset
``resend_gather``          A resend with the same tag is held unaccepted while the other lanes of its load are replayed, and both come back in one writeback
``accept_stall_full``      The accept port is held until the accept FIFO is full and credits run out, then drained
``shared_conflict_random`` Every conflict degree from 1 to 32, store and load, on random banks, rows, windows and offsets, each in exactly N passes
``error_clear_sources``    Errors of all three sources swept across an ``ERROR_CLEAR``, with every error either logged after the clear or cleared
========================== ===================================================================================

3.5 Sizes
---------

``make test`` runs the list three times, each build in a folder of its own,
at the sizes below. The third run takes the lane count, the set count, the
PRT entries and the memory request FIFO depth of the L1 unit layouts from the
flow configuration, and the lookup and memory-interface unit testbenches run
at those sizes with it (``make l1-reduced``). Only the first run is merged
into coverage (section 5).

============ ===== ==== =========== ======= =========== ================
Run          Lanes Sets PRT entries Waiters Memory FIFO Build folder
============ ===== ==== =========== ======= =========== ================
Default      32    64   32          64      8           ``l1``
Layout lanes 4     64   32          64      8           ``l1_lanes4``
Layout sizes 4     8    16          64      2           ``l1_reduced``
============ ===== ==== =========== ======= =========== ================

The tests take every figure that depends on these sizes from ``yws_l1_pkg``.
Tests name sets 0 to 63, and with fewer sets the upper part of a set number
goes into the tag, so each set number keeps a line of its own. New memory
slots are refused while more than 1,023 less ``MEM_DEPTH`` writes are
unacknowledged, which is 1,015 at the default depth and 1,021 at a depth of
2. Away from the default sizes the performance tests print their figures
without a target. Every global hit holds a memory slot from C, and two slots
give one hit every other cycle, so below four slots ``fill_pair_force`` does
not expect the fill buffer to fill in its burst pass.

4. Assertions
=============

4.1 Checkers
------------

Every L1 unit has a checker module in ``rtl/l1/chk``, bound to the unit by a
``bind`` statement and compiled into every unit and top-level test. A further
checker, ``yws_l1_chk``, is bound to ``yws_l1`` itself for the rules that span
the ports of two units, and is compiled into the top-level tests only. The RAM
wrappers keep the checkers they have in the issue engine. The checkers are
listed below.

======================== ===============================================================================
Checker                  Checks
======================== ===============================================================================
``yws_l1_chk``           Tag reuse by the requester, against the accepts taken and the lanes still owed writebacks
``yws_l1_req_chk``       Credits conserved and never spent without one, no request in reset, window write held while stalled, queue levels, outputs quiet in reset, A record held while stalled, error events, shared matrices
``yws_l1_coalesce_chk``  Handshakes held, one access per cycle, reservations only when available, every lane leaving exactly once, N passes for an N-way conflict, FENCE only with writes idle, fill wait bound, fill and access in different banks, store data of the highest lane
``yws_l1_tag_chk``       A line in one way, forwarded view equal to the flops, victims unreserved, decision lanes, waiting warps and recorded sets, hold turn order, hold start, end and limit, resources kept for the holder
``yws_l1_prt_chk``       A line in one entry, forwarded match, allocation into a free entry, merges into open pending entries, waiter lists from head to tail, free counts, replays only of complete entries, last flag
``yws_l1_data_chk``      Known commands, one of read, write and fill per bank, shared rows per bank
``yws_l1_mem_chk``       FIFO levels, slot reservations never beyond the FIFO, request held while stalled, reads of one entry on disjoint sectors, fill held while stalled, every fill the sectors of one open read, fill buffer ready and handshake, write count within its range
``yws_l1_resp_chk``      Record and accept slot reservations, record gathering, lanes written once, ports held while stalled, writeback only after its accept
``yws_l1_csr_chk``       APB3 protocol, error log order and clear, interrupt level, every error counted, counter step and clear
======================== ===============================================================================

4.2 Input Rules
---------------

The rules that the Yucay-WS L1 Interface Specification places on the
requester, the memory side, the window port and the APB host are checked by
the assertions below, each in the checker of the unit that first sees the
port. The section is that of the specification which states the rule.

===================================================================== ======= ============================ =======================
Rule                                                                  Section Assertion                    Checker
===================================================================== ======= ============================ =======================
A request is sent only while the requester holds a credit             2.2     ``a_request_with_credit``    ``yws_l1_req_chk``
No request is sent while internal reset is asserted                   2.2, 10 ``a_request_in_reset``       ``yws_l1_req_chk``
A load of a tag still owed writebacks waits for the earlier accept    2.2     ``a_tag_reuse_accepted``     ``yws_l1_chk``
Such a load carries the destination of the earlier load               2.2     ``a_tag_reuse_dst``          ``yws_l1_chk``
Such a load names none of the lanes still owed                        2.2     ``a_tag_reuse_disjoint``     ``yws_l1_chk``
A window write is held until taken                                    2, 2.5  ``a_window_valid_held``      ``yws_l1_req_chk``
A waiting window write keeps its record                               2, 2.5  ``a_window_payload_held``    ``yws_l1_req_chk``
A fill is held until taken                                            2, 2.7  ``a_fill_valid_held``        ``yws_l1_mem_chk``
A waiting fill keeps its record                                       2, 2.7  ``a_fill_payload_held``      ``yws_l1_mem_chk``
A fill carries every sector of one read, and no other                 2.7     ``a_fill_whole_read``        ``yws_l1_mem_chk``
PENABLE is high only with PSEL                                        2.9     ``a_penable_with_psel``      ``yws_l1_csr_chk``
An access phase follows a setup phase                                 2.9     ``a_access_after_setup``     ``yws_l1_csr_chk``
A setup phase is followed by an access phase                          2.9     ``a_setup_then_access``      ``yws_l1_csr_chk``
Address, direction and write data are held from setup to access       2.9     ``a_request_stable``         ``yws_l1_csr_chk``
PENABLE falls after an access completes                               2.9     ``a_penable_drops``          ``yws_l1_csr_chk``
===================================================================== ======= ============================ =======================

The tag reuse checks follow every load from its request to its accept and
count the accepted lanes of each warp and tag until they are written back.
Lanes are owed from the accept that accepts them, and before its accept a
load with lanes counts as owing them all. An accept or a writeback taken in
the cycle of the new request counts as done, because the request reaches the
writeback records well after that cycle. The rule names disjoint masks, and
the checks read this as the new mask against the lanes still owed, since a
resend carries lanes of the earlier request's mask.

The rule also holds after a load with an empty mask, which owes no writeback
but still opens a writeback record. Without it, a one-lane miss sent on the
same tag before the empty load's accept is taken replays into both records
and fails ``a_replay_match_single``, while every other input check stays
quiet. ``a_tag_reuse_accepted`` flags that request at the port.

A fill is checked against the reads that left the memory request port and have
not been filled. A fill for an entry with no open read, or with a sector
outside the open reads, is not checked, because the block takes, drops and
logs it as ``ERROR_FILL_PROTOCOL`` and the tests inject such fills on purpose.
For the same reason an acknowledgement with no write outstanding is left to
``ERROR_ACK_PROTOCOL``. The rules of the specification (section 5.5) that
every read gets a fill and every write an acknowledgement are checked at the
end of each run, when the block must be idle. That a read returns the writes
that reached memory before it, and that no fill or acknowledgement follows
reset for a request made before it, cannot be told apart at the ports from a
write by another agent or from a protocol error, so they have no assertion.
The reference model checks every load value instead.

5. Coverage
===========

5.1 Runs
--------

Every simulation of ``make test`` is built with Verilator ``--coverage-line``
and ``--coverage-user``, so the L1's unit testbenches (with the ASAP7 builds of
``ram_1r1w`` and ``data``) and every line of ``dv/l1/tests/tests.list`` write a data file of
their own. ``make coverage`` merges the files of the runs that passed with
``verilator_coverage --write`` and reports the line and branch figures over
the files of ``rtl/l1/yws_l1.f``, apart from the issue engine's, with the
exclusions of ``dv/coverage/l1_exclusions.txt``, which is empty. Every
``cover property`` label in ``rtl/l1/chk`` must be in the merged data and hit.
The method is that of the issue engine (Yucay-WS Verification Plan,
section 6). The block must reach 90 % of its lines and 90 % of its branches.

5.2 Cover points
----------------

Every point below is a ``cover property`` in the trailing section of a bound
checker. Points reach unit signals outside the checker ports by upward
references to the unit (for example ``yws_l1_req.lane_misaligned``). Hit
counts are read from the merged data file, because ``get_coverage()``
returns 0 in Verilator. Every point must be hit.

================================ ======================= =====================================================================================
Point                            Written in              Hit when
================================ ======================= =====================================================================================
``c_queue_full``                 ``yws_l1_req_chk``      The request queue holds four requests
``c_a_stalled``                  ``yws_l1_req_chk``      The A record waits for the coalescer
``c_window_write``               ``yws_l1_req_chk``      A window write is taken
``c_error_logged``               ``yws_l1_req_chk``      A request reports an address or opcode error
``c_lane_misaligned``            ``yws_l1_req_chk``      A request has a misaligned lane
``c_lane_outside``               ``yws_l1_req_chk``      A shared request has a lane outside its window
``c_lane_both_errors``           ``yws_l1_req_chk``      A shared request has lanes misaligned and outside its window, in one lane or two
``c_store_lane_error``           ``yws_l1_req_chk``      A global or shared store has a lane with an address error
``c_opcode_undefined``           ``yws_l1_req_chk``      A request with an undefined opcode is checked
``c_request_first_cycle``        ``yws_l1_req_chk``      A request arrives in the cycle after the first credit pulse after reset
``c_window_first_cycle``         ``yws_l1_req_chk``      A window write is taken in the first cycle the window port is ready after reset
``c_reset_with_requests``        ``yws_l1_req_chk``      Reset is asserted with requests in the queue or the A stage
``c_fill_paired``                ``yws_l1_coalesce_chk`` A fill is written beside an access or a replay
``c_fill_urgent``                ``yws_l1_coalesce_chk`` A fill at its wait limit takes a cycle alone
``c_fill_with_fence``            ``yws_l1_coalesce_chk`` A fill goes with a FENCE access
``c_fence_waits``                ``yws_l1_coalesce_chk`` A FENCE at the head of C is held
``c_fence_waits_writes``         ``yws_l1_coalesce_chk`` A FENCE at the head of C is held with writes unacknowledged or stores in T1 or T2
``c_head_passes_replay``         ``yws_l1_coalesce_chk`` An access of the head request goes while a replay waits
``c_replay_waits_record``        ``yws_l1_coalesce_chk`` A replay waits because no writeback record is free
``c_global_waits_slot``          ``yws_l1_coalesce_chk`` A global access waits for a memory request slot
``c_global_uncoalesced``         ``yws_l1_coalesce_chk`` A global request takes 32 accesses
``c_shared_full_conflict``       ``yws_l1_coalesce_chk`` A shared request takes 32 passes
``c_shared_conflict_N``          ``yws_l1_coalesce_chk`` A shared request finishes in exactly N passes, one point for each N from 1 to 32
``c_reject_entry``               ``yws_l1_tag_chk``      An access is decided with lanes rejected for ``REJECT_ENTRY``
``c_reject_waiter``              ``yws_l1_tag_chk``      An access is decided with lanes rejected for ``REJECT_WAITER``
``c_reject_way``                 ``yws_l1_tag_chk``      An access is decided with lanes rejected for ``REJECT_WAY``
``c_reject_closed``              ``yws_l1_tag_chk``      An access is decided with lanes rejected for ``REJECT_CLOSED``
``c_reject_complete``            ``yws_l1_tag_chk``      An access is decided with lanes rejected for ``REJECT_COMPLETE``
``c_reject_held``                ``yws_l1_tag_chk``      An access is decided with lanes rejected for ``REJECT_HELD``
``c_reject_bypass``              ``yws_l1_tag_chk``      An access is decided with lanes rejected for ``REJECT_BYPASS``
``c_miss_tag_held``              ``yws_l1_tag_chk``      A miss allocates in the way of its held tag, which has valid sectors
``c_merge_reads``                ``yws_l1_tag_chk``      A merge adds sectors to its entry and sends a read
``c_hold_start``                 ``yws_l1_tag_chk``      A progress hold starts
``c_hold_pass``                  ``yws_l1_tag_chk``      A hold starts for a warp other than the last holder
``c_hold_expire``                ``yws_l1_tag_chk``      A hold reaches ``HOLD_LIMIT`` without its warp getting in
``c_hold_other_allocates``       ``yws_l1_tag_chk``      Another warp allocates an entry while a hold is active
``c_merge_during_replay``        ``yws_l1_prt_chk``      A merge is decided while waiters are being replayed
``c_store_closes_fill_pending``  ``yws_l1_prt_chk``      A store closes an entry with waiters and a fill pending
``c_store_closes_replaying``     ``yws_l1_prt_chk``      A store closes a complete entry whose waiters are not all replayed
``c_fill_closed_entry``          ``yws_l1_prt_chk``      A fill is taken for a closed entry
``c_entries_exhausted``          ``yws_l1_prt_chk``      Every PRT entry is in use
``c_waiters_exhausted``          ``yws_l1_prt_chk``      Every waiter is in use
``c_replay_stalled``             ``yws_l1_prt_chk``      A replay is offered and not taken
``c_reset_with_entries``         ``yws_l1_prt_chk``      Reset is asserted with PRT entries in use
``c_mem_fifo_full``              ``yws_l1_mem_chk``      The memory request FIFO is full
``c_mem_req_stalled``            ``yws_l1_mem_chk``      A memory request waits for ready
``c_fill_buffer_full``           ``yws_l1_mem_chk``      A fill is offered while the fill buffer is full
``c_fill_with_ack``              ``yws_l1_mem_chk``      A fill and a write acknowledgement arrive in one cycle
``c_write_limit``                ``yws_l1_mem_chk``      More than 1,015 writes are unacknowledged
``c_ack_in_reset``               ``yws_l1_mem_chk``      A write acknowledgement arrives in reset
``c_wb_stall_records_full``      ``yws_l1_resp_chk``     The writeback port is stalled with all eight records in use
``c_accept_stalled``             ``yws_l1_resp_chk``     An accept response waits for ready
``c_accept_full``                ``yws_l1_resp_chk``     The accept FIFO is full
``c_replay_joins_record``        ``yws_l1_resp_chk``     A replay gathers into its warp's open record
``c_replay_own_record``          ``yws_l1_resp_chk``     A replay takes a record of its own
``c_error_fill``                 ``yws_l1_csr_chk``      A fill error reaches the log
``c_error_fill_protocol``        ``yws_l1_csr_chk``      A fill protocol error reaches the log
``c_error_ack_protocol``         ``yws_l1_csr_chk``      An acknowledge protocol error reaches the log
``c_error_ack``                  ``yws_l1_csr_chk``      An acknowledge error reaches the log
``c_errors_same_cycle``          ``yws_l1_csr_chk``      Errors of two or three sources reach the log in one cycle
``c_error_during_clear``         ``yws_l1_csr_chk``      An error reaches the log in the cycle of an ``ERROR_CLEAR``
``c_count_during_clear``         ``yws_l1_csr_chk``      A counted event arrives in the cycle of a ``COUNT_CLEAR``
``c_apb_error``                  ``yws_l1_csr_chk``      An APB access ends with ``PSLVERR``
================================ ======================= =====================================================================================

5.3 Results
-----------

The figures below were measured by ``make coverage`` inside ``.ci/run`` on
commit ``7d30b34``, over 10 unit runs and 107 top-level runs, all passing.
Files that hold only declarations carry no point and are left out.

========================= ========= ===== ========= =====
File                          Lines     %  Branches     %
========================= ========= ===== ========= =====
``yws_reset_sync.sv``         1 / 1 100.0     2 / 2 100.0
``yws_ram_1rw.sv``            5 / 5 100.0     8 / 8 100.0
``yws_fifo.sv``               7 / 7 100.0   10 / 10 100.0
``yws_ram_1r1w.sv``           6 / 6 100.0     8 / 8 100.0
``yws_l1_store_route.sv``     3 / 3 100.0     3 / 4  75.0
``yws_l1_req.sv``           30 / 30 100.0   29 / 30  96.7
``yws_l1_coalesce.sv``      25 / 25 100.0   27 / 28  96.4
``yws_l1_tag.sv``           54 / 54 100.0   70 / 70 100.0
``yws_l1_prt.sv``           29 / 29 100.0   64 / 64 100.0
``yws_l1_lookup.sv``        10 / 10 100.0   28 / 28 100.0
``yws_l1_data.sv``          13 / 13 100.0     8 / 8 100.0
``yws_l1_mem.sv``             9 / 9 100.0   18 / 18 100.0
``yws_l1_resp.sv``          31 / 31 100.0   44 / 44 100.0
``yws_l1_csr.sv``           25 / 28  89.3   15 / 16  93.8
Total                     248 / 251  98.8 334 / 338  98.8
========================= ========= ===== ========= =====

Both targets are met and all 94 cover points are hit. The points that were
not hit are listed below. None is excluded.

========================== ======= ===================================== ===========================================================================
File                       Line    Point                                 Reason
========================== ======= ===================================== ===========================================================================
``yws_l1_req.sv``          332     Padding lane of the error address     Taken only when the lane count is not a power of two
``yws_l1_coalesce.sv``     131     Padding lane of the access line       Taken only when the lane count is not a power of two
``yws_l1_store_route.sv``  48      Padding lane of the store route       Taken only when the lane count is not a power of two
``yws_l1_csr.sv``          104-110 Arms of ``counter_offset``            Called only with each counter's constant index, not by traffic. Why the last arm alone is counted was not traced
========================== ======= ===================================== ===========================================================================

6. Formal Proofs
================

``make formal`` runs nineteen proofs of four L1 units under SymbiYosys, beside
the proofs of the issue engine, each on one line of
``dv/formal/proofs.list``. Every proof runs unbounded, by k-induction or by
``abc pdr``, and holds for every reachable state at its size. The proofs of
the tag unit and the PRT are described first, then those of the memory
interface and the response unit.

6.1 Tag Unit and PRT
--------------------

The tag unit ``yws_l1_tag`` and the pending-request table ``yws_l1_prt`` are
proved under SymbiYosys (``make formal``), each on its own, with the ports of
the other unit and of the coalescer driven by the harness. Each harness in
``dv/formal`` resets the unit in its first cycle, registers the access from T1
to T2 as the lookup does, and states its properties as immediate assertions.
Every property also exists as a concurrent assertion with the same label in
the unit's bound checker, where it runs at full size in the lookup unit test
and in every L1 test. The exception is ``a_fv_tag_entry_reserved``, which
compares the unit with the harness's own model of the PRT and exists only in
the harness. Where the PRT harness keeps a sum as a tree of counters (section
6.1.1), the checker adds up the same waiters directly.

6.1.1 Method
~~~~~~~~~~~~

Both proofs use ``smtbmc`` with bitwuzla in prove mode, that is k-induction.
The base case checks every assertion from reset up to the stated depth, and
the induction step shows that any run of that many cycles in which every
assertion holds is followed by a cycle in which they still hold. The result
therefore covers every reachable state, and no proof runs bounded. Several
assertions are helper invariants that make the properties inductive. They are
listed in section 6.1.5 with the rest and hold on their own.

The tag proof follows one watched set, chosen freely and held from the first
cycle, so it covers every set. The harness keeps the PRT entries whose lines
lie in the watched set, one for each reserved way with its tag, from the
unit's own allocations and from the releases it drives. The PRT's answer for a
line of the watched set (entry hit and way) comes from these entries, and for
every other set it is a free input. The view registered at T1 is compared with
the flops of the watched set at T2 (``a_view_valid``, ``a_view_reserved``,
``a_view_plru``, ``a_view_match``), so the forwarding paths of the
Yucay-WS L1 Microarchitecture (section 5.2) are proved along with the two
properties.

The PRT harness keeps a model of the waiters built from the unit's own
choices (the free waiter, the entry allocated or matched, the offered waiter).
Each waiter is free, listed in one entry at a position counted from that
entry's head, or in flight between its replay handshake at C and T2. Each
entry counts the waiters it has taken and those it has handed to C. The
unit's head, tail and next pointers must agree with the positions: the head of
an entry not yet walked is at position 0, the tail is at the last position,
and the link of every other listed waiter leads to the waiter at the next
position of the same entry. With unique positions and a count of the listed
waiters per entry, this states that every list runs from its head to its tail,
holds no cycle and shares no waiter with another list, and that the free mask,
the lists and the waiters in flight partition the waiters. The count is needed
because the positions alone bound a list's length only through a chain over
every waiter. Without it the list task at 4 entries and 8 waiters ran for 6
minutes without a result.

The harness also models the two stages after C. A replay taken at C is at T1
in the next cycle and at T2 in the cycle after, with the entry and last flag it
was offered with, and it takes the place of any other access there. A free
access of any kind but ``ACCESS_REPLAY`` fills the stages otherwise.

At 4 entries and 8 waiters the PRT proof is split into three tasks.
``l1_prt_lines`` proves that two live entries never hold one line and that the
match registered at T1 equals the table at T2. ``l1_prt_lists`` takes these
two properties as assumptions and proves the waiter and list properties, each
at every index, in one induction. The line task uses no list property, so the
split is sound. ``l1_prt_turns`` proves the replay order on its own,
following one watched entry.

The list task in this form does not scale, for two reasons. The count of an
entry's listed waiters is a sum over every waiter, of which one or two change
in a cycle, and the solver proves such a step as one adder and slowly. A
64-bit mask with a counter stepped beside it was not proved within 120 s by
bitwuzla, yices or ``abc pdr``. The induction step also takes every property at
every index as its hypothesis, about 2,000 waiter pairs at 64 waiters, and must
rule out a failure at any index. At 8 entries and 16 waiters the list task did
not finish within 600 s, and at 4 entries and 8 waiters ``abc pdr`` did not
finish within 600 s, nor yices and boolector within 300 s.

At 16 and 32 entries with 64 waiters the PRT proof is therefore split into six
tasks for each size, named by the size (``l1_prt_waiters_32`` and so on). Each
list task proves its properties at watched indices, chosen freely and held, so
they hold at every index. It takes as given every property of the previous
cycle, through a register that holds their conjunction for one cycle, but only
at the indices that the cycle's events and the watched indices name. These are
the pushed, offered and next offered waiters, the waiters at T1 and T2, the
watched waiters with the link of the first and the tail of its entry, the head
and tail of the watched entry, the tail of the offered entry, the head of the
entry started, every entry and four waiter pairs. Every property at every index is the goal of one task, and
no task takes a property of its own cycle as given, so by induction over the
cycles the properties hold together in every reachable state. A fact left out
of the given set can make a task fail, but never pass wrongly. The tasks are
listed below.

======================= ==============================================================================
Task                    Goal
======================= ==============================================================================
``l1_prt_waiters_*``    The properties of one watched waiter
``l1_prt_unique_*``     The unique positions of one watched pair of waiters
``l1_prt_entries_*``    The properties of one watched entry, with its list count and length
``l1_prt_unit_*``       The properties of the whole unit, the stages after C and the waiter total
``l1_prt_lines_*``      The line and match properties of one watched pair of entries
``l1_prt_turns_*``      The replay order of one watched entry, as at 4 entries
======================= ==============================================================================

Sums over the waiters or the entries are kept as trees of counters. Each node
of a binary tree is a register of the harness, stepped by the events of the
leaves below it and checked against its two children, so that no step of the
induction needs more than a small adder. The free tree counts the free
waiters, and the entry tree counts, for every live entry, the waiters it has
taken less those it has handed out. Their roots and the waiters in flight add
up to the number of waiters (``a_fv_prt_waiter_total``). This bounds every
list (``a_fv_prt_list_length``), so a merge cannot wrap the harness's length
count, and no count per entry is needed for it. A third tree counts the listed
waiters of the watched entry, and ``a_fv_prt_list_count`` compares its root
with the entry's length less the waiters handed out.

The split list tasks take from the line tasks only what follows from both line
properties, that a lookup at T2 matches at most one entry, and only a live
one. The line tasks at 16 and 32 entries follow a watched pair of entries
instead of every pair.

The replay order gives the bound on a complete entry. The PRT offers a replay
in every cycle after one in which a complete entry waits
(``a_fv_prt_replay_busy``), and a waiting entry is started after at most
``PRT_ENTRIES - 1`` walks of other entries (``a_fv_prt_replay_turn``). An entry
hands out one waiter per handshake, and it retires two cycles after its last
handshake, when the last replay passes T2 (``a_fv_prt_walk_end``,
``a_fv_prt_release_drained``). How long the coalescer holds
``co_prt_replay_ready_c`` low is outside the PRT and is not bounded here.

6.1.2 Sizes
~~~~~~~~~~~

The lane count and the PRT's entry and waiter counts are the sizes of
``yws_l1_pkg`` given by build macros. Both proofs set ``YWS_NUM_LANES`` to 4, so an access can name all four sectors
with lanes that hit and lanes that miss. The lane count does not reach the
PRT's properties.

The tag unit is proved with its full array of 64 sets of 4 ways and the hold
logic of 48 warps. Its sizes are constants of the package, and the proof
follows one set, so it runs in about a minute at full size.

The PRT proof sets ``YWS_L1_PRT_ENTRIES`` and ``YWS_L1_PRT_WAITERS`` to three
sizes: 4 entries and 8 waiters, 16 entries and 64 waiters as in the lookup
layout, and the full size of 32 entries and 64 waiters. The harness stops the
elaboration with an error unless both counts are powers of two, of at least 4
and 8, because the count trees pair their leaves. With 4 entries the turn
order has entries above and below the last one started and wraps, and 8
waiters hold two lists of three with two waiters in flight.

6.1.3 Assumptions
~~~~~~~~~~~~~~~~~

Each harness constrains its inputs to the rules below, which the neighbouring
units follow. No other assumption is made.

====================== ====================================================================================================================
Proof                  Assumptions
====================== ====================================================================================================================
``l1_tag``             A fill and a release in the watched set name a way that holds one of its entries, because the PRT fills and
                       retires only live entries, whose ways stay reserved until the release (Yucay-WS L1 Interface Specification,
                       section 4.1). The checker states this as ``a_fill_reserved`` and ``a_release_reserved``. The PRT's answers for
                       other sets and its closed, complete, requested and free-resource outputs are free.
``l1_prt_*``           The tag unit allocates only for a global access at T2 whose line has no entry, with a free entry and a free
                       waiter. It merges only into the entry of a global access that is open and not complete, with a free waiter. It
                       never allocates and merges in one access, and a store closes only a line with an entry. These are the decision
                       rules of the Yucay-WS L1 Interface Specification (section 4.2), checked in the tag checker by ``a_one_decision``
                       and in the PRT checker by ``a_allocate_free``, ``a_merge_open`` and ``a_close_entry``. An access other than a
                       replay never has kind ``ACCESS_REPLAY``. Fills are free in entry, sectors and error, since the unit checks them
                       itself.
``l1_prt_lists``       The line and match properties proved by ``l1_prt_lines`` (``a_line_one_entry``, ``a_match_forwarded``).
Split list tasks       In ``l1_prt_waiters_*``, ``l1_prt_unique_*``, ``l1_prt_entries_*`` and ``l1_prt_unit_*``, that a lookup at T2
                       matches at most one entry, and only a live one, which follows from the properties proved by the line task of
                       the same size. The properties of the previous cycle at the indices of section 6.1.1, which these four tasks
                       prove together.
====================== ====================================================================================================================

The two-cycle path of a replay from C to T2 is part of the harness, not an
assumption. In the L1 it is checked by ``a_replay_tracked``.

6.1.4 Results
~~~~~~~~~~~~~

The proofs, their sizes and the results of the last run are listed below.
Times are wall-clock seconds from ``make formal`` on a shared machine under
load, with two proofs at a time as in CI. The PRT rows are from one run on
commit ``2b81213``, beside two layout flows, in which all 28 proofs of
``make formal`` passed in 462 s.

====================== ================================================== ======= ===== ====== =======
Proof                  Size                                               Engine  Depth Result Time, s
====================== ================================================== ======= ===== ====== =======
``l1_tag``             4 lanes, 64 sets, 4 ways, 48 warps                 smtbmc  2     PASS   104
``l1_prt_lists``       4 lanes, 4 entries, 8 waiters                      smtbmc  1     PASS   19
``l1_prt_lines``       4 lanes, 4 entries, 8 waiters                      smtbmc  1     PASS   1
``l1_prt_turns``       4 lanes, 4 entries, 8 waiters                      smtbmc  1     PASS   0
``l1_prt_lines_16``    4 lanes, 16 entries, 64 waiters                    smtbmc  1     PASS   6
``l1_prt_turns_16``    4 lanes, 16 entries, 64 waiters                    smtbmc  1     PASS   3
``l1_prt_waiters_16``  4 lanes, 16 entries, 64 waiters                    smtbmc  1     PASS   48
``l1_prt_unique_16``   4 lanes, 16 entries, 64 waiters                    smtbmc  1     PASS   30
``l1_prt_entries_16``  4 lanes, 16 entries, 64 waiters                    smtbmc  1     PASS   42
``l1_prt_unit_16``     4 lanes, 16 entries, 64 waiters                    smtbmc  1     PASS   45
``l1_prt_lines_32``    4 lanes, 32 entries, 64 waiters                    smtbmc  1     PASS   11
``l1_prt_turns_32``    4 lanes, 32 entries, 64 waiters                    smtbmc  1     PASS   6
``l1_prt_waiters_32``  4 lanes, 32 entries, 64 waiters                    smtbmc  1     PASS   95
``l1_prt_unique_32``   4 lanes, 32 entries, 64 waiters                    smtbmc  1     PASS   38
``l1_prt_entries_32``  4 lanes, 32 entries, 64 waiters                    smtbmc  1     PASS   96
``l1_prt_unit_32``     4 lanes, 32 entries, 64 waiters                    smtbmc  1     PASS   140
====================== ================================================== ======= ===== ====== =======

The depth is that of the induction. Every proof holds for every reachable
state. The proofs found no design error. No PRT task used more than 143 s of
processor time (``l1_prt_unit_32``).

Other engines were tried on the split PRT tasks. On ``l1_prt_waiters_16``,
yices, boolector and ``abc pdr`` did not finish within 300 s. On
``l1_prt_lines_32`` yices took 144 s and ``abc pdr`` did not finish within
300 s, and ``abc pdr`` proved ``l1_prt_turns_32`` in 12 s. The PRT tasks
therefore all use bitwuzla.

Scratch copies of the units show that the proofs fail when the design is
wrong. A tag unit whose victim search ignores the reserved bits fails
``a_victim_unreserved`` in the induction, and in a bounded run from reset at
step 6. A PRT whose merges take no waiter fails ``a_fv_prt_waiter_free`` at
step 4 from reset. A PRT that always starts the lowest complete entry fails
``a_fv_prt_replay_turn`` in the induction.

Seven faulty copies of the PRT were run through the six tasks at 16 entries.
Each copy fails at least one task in the induction, each within 20 s, as
listed below.

=============================================== ============================================ =====================================================
Fault                                           Tasks that fail                              Assertions
=============================================== ============================================ =====================================================
A merge takes no waiter                         ``l1_prt_waiters_16``, ``l1_prt_unit_16``    ``a_fv_prt_waiter_free``, ``a_fv_prt_waiter_total``
A merge does not link the old tail              ``l1_prt_waiters_16``                        ``a_fv_prt_list_link``
The last flag of a step compares with the head  ``l1_prt_unit_16``                           ``a_fv_prt_offer``
The lowest complete entry is always first       ``l1_prt_turns_16``                          ``a_fv_prt_replay_turn``
The T1 match ignores a retirement at T2         ``l1_prt_lines_16``                          ``a_match_forwarded``
The tail moves only on an allocation            ``l1_prt_entries_16``                        ``a_fv_prt_list_tail``
A waiter is freed at T1 instead of T2           ``l1_prt_waiters_16``, ``l1_prt_unit_16``    ``a_fv_prt_waiter_free``, ``a_fv_prt_waiter_total``
=============================================== ============================================ =====================================================

6.1.5 Properties
~~~~~~~~~~~~~~~~

The properties are listed below by label. A proof name ending in ``*`` stands
for its tasks at 16 and at 32 entries.

============================ ========================================================= ===================================================================================================================
Label                        Proofs                                                    Property
============================ ========================================================= ===================================================================================================================
``a_line_one_way``           ``l1_tag``                                                A line is never held, reserved or with a valid sector, in two ways of its set
``a_victim_unreserved``      ``l1_tag``                                                An allocation never takes a reserved way, as victim or as the line's own way
``a_view_valid``             ``l1_tag``                                                The valid bits registered at T1 equal the set's flops at T2
``a_view_reserved``          ``l1_tag``                                                The reserved bits registered at T1 equal the set's flops at T2
``a_view_plru``              ``l1_tag``                                                The pseudo-LRU bits registered at T1 equal the set's flops at T2
``a_view_match``             ``l1_tag``                                                The tag match registered at T1 equals the match on the set's flops at T2
``a_fv_tag_entry_reserved``  ``l1_tag``                                                The harness's entries of the watched set are exactly its reserved ways, with their tags
``a_fv_prt_waiter_free``     ``l1_prt_lists``, ``l1_prt_waiters_*``                    A waiter is free in the mask exactly when it is neither listed nor in flight
``a_fv_prt_waiter_flight``   ``l1_prt_lists``, ``l1_prt_waiters_*``, ``l1_prt_unit_*`` The waiters in flight are exactly the replays at T1 and T2, distinct, as the unit tracks them
``a_fv_prt_list_owner``      ``l1_prt_lists``, ``l1_prt_waiters_*``                    A listed waiter belongs to a live entry, between the waiters handed out and the list's end
``a_fv_prt_list_unique``     ``l1_prt_lists``, ``l1_prt_unique_*``                     No two listed waiters hold one position of one entry
``a_fv_prt_list_count``      ``l1_prt_lists``, ``l1_prt_entries_*``                    An entry lists exactly the waiters it took less those it handed out
``a_fv_prt_list_length``     ``l1_prt_entries_*``                                      A live entry has handed out no more waiters than it took, and took no more than there are
``a_fv_prt_waiter_total``    ``l1_prt_unit_*``                                         The waiters that live entries took and have not handed out, those in flight and the free ones add up to all waiters
``a_fv_prt_list_link``       ``l1_prt_lists``, ``l1_prt_waiters_*``                    The link of a listed waiter other than the last leads to the next waiter of its list
``a_fv_prt_list_tail``       ``l1_prt_lists``, ``l1_prt_entries_*``                    The tail of an entry with listed waiters is its last waiter
``a_fv_prt_list_head``       ``l1_prt_lists``, ``l1_prt_entries_*``                    The head of an entry not yet walked is its first waiter, and none has been handed out
``a_fv_prt_offer``           ``l1_prt_lists``, ``l1_prt_unit_*``                       The offered waiter is the next waiter of a walked entry, flagged last exactly when it is
``a_fv_prt_walk_complete``   ``l1_prt_lists``, ``l1_prt_entries_*``                    A walked entry is complete
``a_fv_prt_walk_end``        ``l1_prt_lists``, ``l1_prt_entries_*``                    A walked entry no longer offered has handed out every waiter and has its last replay in flight
``a_fv_prt_flight_entry``    ``l1_prt_lists``, ``l1_prt_entries_*``, ``l1_prt_unit_*`` A replay in flight belongs to a live walked entry, and none follows its entry's last
``a_fv_prt_release_drained`` ``l1_prt_lists``, ``l1_prt_unit_*``                       An entry retires only after every waiter has left it, with no walk of it open
``a_fv_prt_push``            ``l1_prt_lists``, ``l1_prt_unit_*``                       A pushed waiter is free, and it goes to a free entry or to the one matched entry not yet walked
``a_fv_prt_start``           ``l1_prt_lists``, ``l1_prt_unit_*``                       A walk starts only on a live, complete entry not yet walked, from its head and tail
``a_line_one_entry``         ``l1_prt_lines``, ``l1_prt_lines_*``                      Two live entries never hold one line
``a_match_forwarded``        ``l1_prt_lines``, ``l1_prt_lines_*``                      The entry match registered at T1 equals the table at T2
``a_fv_prt_replay_busy``     ``l1_prt_turns``, ``l1_prt_turns_*``                      A replay is offered in every cycle after one in which a complete entry waits
``a_fv_prt_replay_turn``     ``l1_prt_turns``, ``l1_prt_turns_*``                      A waiting complete entry is started after at most ``PRT_ENTRIES - 1`` walks of other entries
============================ ========================================================= ===================================================================================================================

In the checkers every property is checked on every set, entry and waiter at
full size. The checker form of ``a_fv_prt_replay_turn`` keeps a count of the
walks passed for each entry, and the checker forms of the list properties
keep the same model of waiters and positions as the harness, with the stages
after C taken from the replay handshake. The checker forms of
``a_fv_prt_list_count`` and ``a_fv_prt_waiter_total`` add up the waiters
directly, where the split tasks keep trees of counters.

6.2 Memory Interface and Response Unit
--------------------------------------

The memory interface (``yws_l1_mem``) and the response unit
(``yws_l1_resp``) are proved under SymbiYosys with ``make formal``. Each unit
has a harness in ``dv/formal`` (``yws_fv_l1_mem`` and ``yws_fv_l1_resp``)
that resets it in the first cycle, drives its ports with constrained free
inputs and states the properties as immediate assertions. Every property also
exists as a concurrent assertion with the same label in the unit's bound
checker (``yws_l1_mem_chk`` and ``yws_l1_resp_chk``), where it runs at full
size in the response unit testbench and in every L1 top-level test.

6.2.1 Sizes
~~~~~~~~~~~

The memory interface holds no state whose size depends on it, so its proofs
run at full size: a request FIFO of 8 entries (``MEM_DEPTH``) of 1,091 bits,
a 4-bit slot count and a 10-bit write count that refuses new slots above
1,015 outstanding writes. The response proof sets ``YWS_NUM_LANES`` to 2, the
smallest count at which a record can gather part of its mask from one access
and the rest from another while a reject mask holds lanes both set and clear.
Its 8 records (``RECORDS``), 8 accept slots (``ACCEPT_DEPTH``), 8-entry
release queue and the warp, tag and destination fields keep their full size.

6.2.2 Method
~~~~~~~~~~~~

The memory interface is proved in two tasks of one harness. The harness keeps
three reference counts from the handshakes: FIFO entries (pushes less pops),
reserved slots (takes at C less pushes and returns at T2) and outstanding
writes (writes pushed less acknowledgements taken while the count is not
zero). ``l1_mem_count`` runs ``abc pdr`` and proves that the unit's slot,
FIFO and write counts equal these references and stay within their limits.
The write count cannot wrap because a slot is given only while at most 1,015
writes are outstanding and each reserved slot turns into at most one write,
so outstanding writes plus reserved slots never exceed 1,023
(``a_fv_mem_writes_room``).

``l1_mem_order`` follows one freely chosen push to the memory request port,
with a count of the requests ahead of it, and asserts that it leaves unchanged
when that count reaches zero. Any push can be the chosen one, so every request
leaves in push order with its whole record. The FIFO holds 8 records of 1,091
bits, which ``abc pdr`` would have to handle bit by bit, so this task runs
``smtbmc`` with bitwuzla in prove mode at depth 2, with three helper
invariants: the FIFO pointers are apart by the occupancy, the
followed request has fewer requests ahead of it than the FIFO holds, and the
FIFO slot at the read pointer plus that count holds the followed request.

The response proof follows two objects. A freely chosen request is followed
from the command of its last access to the accept port, and its accept must
carry the request's warp and tag, the OR of the reject lanes of all its
accesses and the record its first command opened. A freely chosen record
index is followed through every allocation. The harness marks its data
complete at D2 of the opening request's last command, or at D2 of an
ungathered replay, and marks it accepted when the accept of the opening
request leaves the port, which it finds with its own count of accepts ahead
rather than from the record field of the FIFO entry. A replay's own record is
accepted as it opens. The record must then be released exactly once, in the
first cycle in which both marks hold, and must either be freed in that cycle
when it holds no lanes or enter the release queue once and be freed when its
writeback is taken.

``abc pdr`` did not decide the response proof. A run with every property
stopped at its 900 s limit with 5 of 12 outputs proved, and a run of the
accept properties alone had not finished after about six minutes. The proof therefore
runs ``smtbmc`` with bitwuzla in prove mode and states helper invariants on
the unit's state. Two of them range over every record rather than the
followed one. A record is in the release queue exactly when it is valid,
accepted and complete (``a_fv_resp_queue_records``), which bounds the queue
at 8, and every record's flags, the accepts naming it, the data in D2 and the
load in progress agree (``a_fv_resp_record_state``). With all of them the
induction holds at depth 2.

6.2.3 Assumptions
~~~~~~~~~~~~~~~~~

Each harness constrains its inputs to the rules below, which the coalescer
and the lookup follow. Each assumption is also a checker assertion, named in
the table, so it is checked in simulation. Counts that an assumption reads are
kept in the harness, and no assumption reads a count of the unit.

=============== ================================================================================================================
Proof           Assumptions
=============== ================================================================================================================
``l1_mem_*``    A slot is taken only while ``mem_co_slot_ok_c`` is high (``a_take_when_ok``), because an access whose
                reservation is not available stays in C. A request is pushed or a slot returned only while a slot taken
                at C is outstanding (``a_push_reserved``), and never both in one cycle (``a_push_or_return``), because
                every global access takes one slot and sends at most one request or returns the slot at T2. The memory
                request ready, the fill port, the fill take and the write acknowledge are free, so an acknowledge with
                no write outstanding is also covered.
``l1_resp``     A record or an accept slot is taken only while ``resp_co_record_ok_c`` or ``resp_co_accept_ok_c`` is high
                (``a_record_take_ok``, ``a_accept_take_ok``). The first command of a load and every replay hold a record
                reservation (``a_record_consume_reserved``), and the first command of every request holds an accept slot
                (``a_accept_reserved``), because both are reserved at C. The commands of a request arrive from its first
                access to its last with no command of another request between them (``a_request_framing``), and carry
                the request's warp, tag, destination and kind (``a_request_fields``), because every access of a request
                is decided before any access of the next. Replays, lane masks, data and both port readies are free, and
                no rule on warps or tags across requests is assumed.
=============== ================================================================================================================

6.2.4 Results
~~~~~~~~~~~~~

The proofs, their sizes and the results of the last run are listed below.
Times are wall-clock seconds on a shared machine, from ``make formal`` with
two proofs at a time.

================ ================================================= =========== ===== ====== =======
Proof            Size                                              Engine      Depth Result Time, s
================ ================================================= =========== ===== ====== =======
``l1_mem_count`` full size, 8 requests, 10-bit write count         abc pdr     none  PASS   5
``l1_mem_order`` full size, 8 requests of 1,091 bits               smtbmc      2     PASS   103
``l1_resp``      2 lanes, 8 records, 8 accept slots                smtbmc      2     PASS   96
================ ================================================= =========== ===== ====== =======

Both ``smtbmc`` proofs run in prove mode, so their depth is that of the
induction and every result holds for every reachable state. The whole run,
these three proofs with the nine proofs of the issue engine, took 642 s
on the machine of the last run.

Each proof was checked against a scratch copy of the unit with one fault put
in. With new slots refused only above 1,016 outstanding writes,
``l1_mem_count`` fails ``a_fv_mem_writes_room`` at step 1,605. With the FIFO
head taken from the second entry while more than three are held, a bounded run of
``l1_mem_order`` fails ``a_fv_mem_order`` at step 6. With a record released
on its last data before its accept has left, a bounded run of ``l1_resp``
fails ``a_fv_resp_complete_once`` at step 3. With the accept of a load
naming the record of the previous load, it fails ``a_fv_resp_record_state``
and ``a_fv_resp_watch_named`` at step 4.

6.2.5 Properties
~~~~~~~~~~~~~~~~

The properties are listed below by label.

============================ ================================== ===========================================================================================================================================================
Label                        Proof                              Property
============================ ================================== ===========================================================================================================================================================
``a_fv_mem_fifo_count``      ``l1_mem_count``, ``l1_mem_order`` The request FIFO holds exactly the requests pushed and not popped
``a_fv_mem_slot_count``      ``l1_mem_count``, ``l1_mem_order`` The slot count equals the FIFO entries plus the slots reserved and not yet pushed or returned
``a_fv_mem_slot_max``        ``l1_mem_count``, ``l1_mem_order`` Entries plus reserved slots never exceed 8
``a_fv_mem_writes_count``    ``l1_mem_count``                   The write count equals writes pushed less acknowledgements taken, so it never wraps
``a_fv_mem_writes_max``      ``l1_mem_count``                   At most 1,023 writes are outstanding
``a_fv_mem_writes_room``     ``l1_mem_count``                   Outstanding writes plus reserved slots never exceed 1,023
``a_fv_mem_pointer_gap``     ``l1_mem_order``                   The FIFO pointers are apart by the occupancy
``a_fv_mem_tracked_held``    ``l1_mem_order``                   A followed request stays in the FIFO until it leaves
``a_fv_mem_tracked_entry``   ``l1_mem_order``                   The FIFO slot of a followed request holds it unchanged
``a_fv_mem_order``           ``l1_mem_order``                   Requests leave on the memory request port in push order, unchanged
``a_fv_resp_accept_count``   ``l1_resp``                        The accept FIFO holds the accepts pushed and not popped, and the slot count is the slots not yet used plus the request in progress plus the FIFO, at most 8
``a_fv_resp_tracked_held``   ``l1_resp``                        A followed accept stays in the FIFO until it leaves
``a_fv_resp_accept_order``   ``l1_resp``                        Accepts leave in request order with the request's warp, tag and the OR of its rejects, and close the record the request opened
``a_fv_resp_record_count``   ``l1_resp``                        Record reservations equal takes less consuming commands, and reservations plus records in use never exceed 8
``a_fv_resp_record_open``    ``l1_resp``                        A record opens only when free
``a_fv_resp_record_valid``   ``l1_resp``                        A record is valid from its opening to its free
``a_fv_resp_accept_record``  ``l1_resp``                        A record's accept flag is set exactly when the accept of the request that opened it leaves
``a_fv_resp_complete_once``  ``l1_resp``                        A record is released exactly once, in the first cycle in which its last data is in and its accept has left
``a_fv_resp_free_once``      ``l1_resp``                        A record is freed at its release when it has no lanes, otherwise when its writeback is taken, and at no other time
``a_fv_resp_queue_once``     ``l1_resp``                        A released record with lanes is in the release queue exactly once until its writeback
``a_fv_resp_queue_count``    ``l1_resp``                        The release queue never holds more than 8 records
``a_fv_resp_wb_record``      ``l1_resp``                        A writeback is taken only of a queued record, with the warp, tag and destination of the command that opened it
``a_fv_resp_accept_gap``     ``l1_resp``                        The accept FIFO pointers are apart by the occupancy
``a_fv_resp_tracked_entry``  ``l1_resp``                        The FIFO slot of a followed accept holds it unchanged
``a_fv_resp_watch_named``    ``l1_resp``                        A record is named by the accept of its request while that accept is in the FIFO, and by no other
``a_fv_resp_queue_gap``      ``l1_resp``                        The release queue pointers are apart by its count
``a_fv_resp_queue_records``  ``l1_resp``                        A record is in the release queue exactly when it is valid, accepted and complete
``a_fv_resp_record_state``   ``l1_resp``                        Every record's flags, the accepts naming it, its data in D2 and the load in progress agree
``a_fv_resp_request_reject`` ``l1_resp``                        The reject mask held for the request in progress is the OR of its accesses' rejects
``a_fv_resp_request_record`` ``l1_resp``                        The load in progress gathers into the record its first command opened
``a_fv_resp_watch_owned``    ``l1_resp``                        The record of the load in progress has no last data, accept or release yet
``a_fv_resp_watch_waiting``  ``l1_resp``                        A record whose accept is in the FIFO is not accepted and has its last data
``a_fv_resp_watch_flags``    ``l1_resp``                        A valid record's accepted and complete flags and its header follow its life
``a_fv_resp_watch_free``     ``l1_resp``                        A free record has no request, accept, data in D2 or queue entry
``a_fv_resp_watch_pending``  ``l1_resp``                        Data in D2 completes a record only at its last command, and lands only in a valid record that is not accepted unless it is a replay's own
============================ ================================== ===========================================================================================================================================================

The checkers follow every request and every record where the harnesses
follow one. The checker forms of ``a_fv_mem_tracked_held`` and
``a_fv_mem_tracked_entry`` check the FIFO empty flag and every slot against a
reference queue of the pushed requests. The checker forms of the
``a_fv_resp_watch_*`` labels are checked on every record, and the checker
form of ``a_fv_resp_watch_named`` counts the accepts naming a record without
placing them in the FIFO.

6.2.6 Open Points
~~~~~~~~~~~~~~~~~

The proofs cover the record and accept level. That each lane of a record is
gathered once (``a_lanes_written_once``) and that a replay matches at most one
record (``a_replay_match_single``) are checked in simulation only. The second
rests on the rule of the Yucay-WS L1 Interface Specification (section 2.2)
that a load may reuse the tag of an earlier load only after the earlier
accept response has been taken. Without that rule, a bounded run of the
response harness with ``a_replay_match_single`` added finds a replay that
matches two records at step 4, whose lanes would be written back twice. The
issue engine keeps the rule, because an LDST instruction holds its collector
unit until its last accept response, and the L1 requester model waits for
each accept of a warp as well. The top-level checker ``yws_l1_chk`` checks the rule at the
request port (``a_tag_reuse_accepted``, ``a_tag_reuse_dst`` and
``a_tag_reuse_disjoint``, section 4.2).
