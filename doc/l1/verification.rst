=================================
Yucay-WS L1 Verification Plan
=================================

1. Testbench
============

1.1 Models
----------

The top-level testbench ``tb_l1`` instantiates ``yws_l1`` at 32 lanes and
drives every port from a bus-functional model written as a module with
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
``resp``       Hit latency and throughput, uncoalesced loads with the writeback port held, replays gathering into a held record, record capacity after traffic
``csr``        Every register and unaligned addresses for read and write, counters, clears meeting events and errors
``ram_1r1w``   Every address written and read, read and write of one address in one cycle, random traffic, in the behavioural build and in the ASAP7 macro build (``ram_1r1w_asap7``)
============== =============================================================================================

The reference model has a self-test of its own (``tb_l1_model``), which
feeds it hand-written sequences that it must accept and faulty ones that it
must reject.

3. Top-level Tests
==================

The top-level tests are listed in ``dv/l1/tests/tests.list``. Every directed
and rule test runs with seeds 1 and 2, the random test with seeds 1 to 4,
the stress test with seeds 1 and 2 and each performance test with seed 1,
89 runs in all. A line ending in ``known:`` and a reason marks a known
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
``write_ack_limit``      Stores stop at 1,016 unacknowledged writes, and a FENCE behind them waits for every acknowledgement
``errors_same_cycle``    Request, fill and acknowledge errors placed to reach the log in one cycle or in nearby cycles, and an acknowledge error swept across an ``ERROR_CLEAR``
======================== ===================================================================================

4. Assertions
=============

Every L1 unit has a checker module in ``rtl/l1/chk``, bound to the unit by a
``bind`` statement and compiled into every unit and top-level test. The RAM
wrappers keep the checkers they have in the issue engine. The checkers are
listed below.

======================== ===============================================================================
Checker                  Checks
======================== ===============================================================================
``yws_l1_req_chk``       Credits conserved and never spent without one, queue levels, outputs quiet in reset, A record held while stalled, error events, shared matrices
``yws_l1_coalesce_chk``  Handshakes held, one access per cycle, reservations only when available, every lane leaving exactly once, N passes for an N-way conflict, FENCE only with writes idle, fill wait bound, fill and access in different banks, store data of the highest lane
``yws_l1_tag_chk``       A line in one way, forwarded view equal to the flops, victims unreserved, decision lanes, waiting warps and recorded sets, hold turn order, hold start, end and limit, resources kept for the holder
``yws_l1_prt_chk``       A line in one entry, forwarded match, allocation into a free entry, merges into open pending entries, waiter lists from head to tail, free counts, replays only of complete entries, last flag
``yws_l1_data_chk``      Known commands, one of read, write and fill per bank, shared rows per bank
``yws_l1_mem_chk``       FIFO levels, slot reservations never beyond the FIFO, request held while stalled, fill buffer ready and handshake, write count within its range
``yws_l1_resp_chk``      Record and accept slot reservations, record gathering, lanes written once, ports held while stalled, writeback only after its accept
``yws_l1_csr_chk``       APB3 protocol, error log order and clear, interrupt level, every error counted, counter step and clear
======================== ===============================================================================

5. Coverage
===========

5.1 Runs
--------

Coverage is measured on a second build of ``tb_l1`` with Verilator
``--coverage-line`` and ``--coverage-user`` and the configuration of the
issue engine's coverage build. Every line of ``dv/l1/tests/tests.list`` runs
with a data file of its own (``+verilator+coverage+file+``), the files of the
runs that pass are merged with ``verilator_coverage --write``, and
``dv/tools/coverage report`` gives the line and branch figures over the files
of ``rtl/l1/yws_l1.f``.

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

The coverage figures and the hit count of every point are given by
``make coverage``.

6. Formal Proofs
================

The proof results are given by ``make formal``.
