==============================
Yucay-WS Verification Plan
==============================

1. Testbench
============

The top-level testbench ``tb_top`` instantiates ``yws_top`` with the
parameters of either variant and surrounds it with bus-functional models
written as modules with tasks. Every model is reset by ``ws_env_rst_n``.

============ ================== =====================================================
Model        Module             Behaviour
============ ================== =====================================================
Fetch        ``yws_fetch_bfm``  Program image, fixed or random latency, one response per cycle, per-warp order kept
ALU          ``yws_alu_bfm``    Fixed latency, credits, computes the test ALU opcodes
SFU          ``yws_sfu_bfm``    Variable latency, rate-limited credits, out-of-order completion
LDST         ``yws_ldst_bfm``   Memory, accept responses with random or directed rejects, load writebacks in random lane groups
CTA          ``yws_cta_bfm``    Launches with gaps and held launches, retire with random ready
APB          ``yws_apb_bfm``    Register read and write tasks
============ ================== =====================================================

Every model reports its handshakes to one transaction-level reference model
(``yws_model_pkg``). The model was written from the interface specification
without reading the RTL. It keeps every thread's registers and the memories,
runs each warp's program through the reconvergence rules of the specification,
and predicts each warp's sequence of PC and mask at dispatch, every operand,
every writeback lane and every retire record. It checks the three invariants
of the block:

- every active thread executes each instruction on its path exactly once and
  in program order, replays included,
- no instruction reads or overwrites a register with a pending write, which
  shows as a wrong operand or a wrong final value,
- every divergent thread reconverges at its stack entry's PC, which shows as a
  wrong PC or mask at dispatch.

It also checks the CTA barrier order and reports a read of a never-written
register as an error of the test program. Programs come from ``yws_prog_pkg``,
which holds the random straight-line and structured generators, the fixed
performance workload and the directed kernels.

A test passes when the model reports no error and no program error, every
launched warp has retired, no assertion has fired and the run prints
``TEST PASSED``. A watchdog fails a test when 20,000 cycles pass without a
dispatch, writeback or retire.

2. Assertions
=============

Every unit has a checker module in ``rtl/chk``, bound to the unit by a
``bind`` statement and compiled into every unit and top-level test. The
checkers hold 118 labelled concurrent assertions on handshake stability, FIFO
levels, credit counts, one outstanding LDST request per collector unit, state
transitions of the warp table, stack depth, the dependency masks and the bank
port rules. The harness adds checks that every valid and ready output is low
in reset and that no control output is unknown.

3. Unit Testbenches
===================

The hardest units have testbenches of their own, each against its own small
model written from the specification. They are listed below.

============== ========================================================================
Testbench      Content
============== ========================================================================
``ibuf``       Fault causes, CTRL normalization, redirect with responses in flight, launch, random traffic
``scoreboard`` Same-cycle fill, issue and release cases, WAW, random traffic at 48 warps
``stack``      Nesting to 16 and overflow, merge loop, 32-iteration loop, divergent exits, random events
``warp_ctrl``  Barriers with exited, late and faulting warps, drain before counting, retire order
``collector``  Operand data, read-once, credits, replay of all lanes on one bank, resolver, dual allocation rules
``writeback``  Urgent rule in both outcomes, full FIFO under a busy bank, lane groups, drops of free entries
``csr``        Reset values, counters, clear bits, logs, PSLVERR
``model``      Hand-worked execution scripts that the reference model must accept, and wrong ones it must reject
============== ========================================================================

4. Top-level Tests
==================

The top-level tests are listed in ``dv/tests/tests.list`` and run on both
variants. The list below names the groups.

======================== =====================================================================
Test                     Content
======================== =====================================================================
``smoke``                4 warps of short straight-line code
``straight``             48 warps, 40 registers, random straight-line code with loads and stores, backpressure on every port, seeds 1 to 3, and seed 11 with whole-mask rejects
``structured``           Random nested if and else, loops with lane-dependent trip counts, divergent break and continue, barriers and divergent exits, seeds 1 to 3
``reset_alone``          Reset with nothing running, then a launch in the first cycle after reset
``reset_mid``            Reset with loads and stores in flight and writebacks queued, then relaunch
``reset_first_cycle``    Credits, launch and a fetch at the first cycles after reset, one credit per pipe so a lost credit hangs
``csr``                  Identification, configuration, counters, clear and error responses
``perf``                 The performance workload of the specification, measured in the control registers
``directed_div_*``       If and else, nesting to exactly 16, overflow at 17, 32-iteration loop, continue and break loop
``directed_exit_*``      EXIT in both arms, EXIT then work, EXIT at depth 3
``directed_fault_*``     Register range, undefined opcode, faults after the final EXIT, fault at the reconvergence PC
``directed_*_rpc``       Do-while at the end of an if with fast fetch, arm ending just before the reconvergence PC with the stack busy
``directed_barrier_*``   Exited warps, late launches, a faulting warp, a store and EXIT before another warp's load
``directed_ldst_*``      Store and load with 32 lanes rejected one lane per pass
``directed_wb_*``        Writebacks held back then released against reads on one bank
======================== =====================================================================

Random tests use fixed seeds, random initial flop and RAM contents
(Verilator ``--x-initial unique`` with ``+verilator+rand+reset+2``) and random
valid and ready timing on every port.

5. Protocol Models
==================

Two Murphi models check the LDST replay protocol and the scoreboard pipeline
(``make model``, outside CI). They are described in
``doc/protocol_models.rst``.

6. Formal Proofs
================

The proofs run under SymbiYosys (``make formal``) on each unit built at a
reduced size, with ``YWS_NUM_LANES`` set to 4 and ``YWS_NUM_WARPS`` set to 2.
Each harness in ``dv/formal`` drives the unit's ports with constrained free
inputs and states its properties as immediate assertions. Every property
also exists as a concurrent assertion with the same label in the unit's bound
checker, where it runs at full size in every unit and top-level test. An
unbounded proof uses ``abc pdr``. A bounded proof uses ``smtbmc`` and holds
only up to its stated depth in cycles from reset. A failed, undecided or
timed-out proof fails the run, and each proof counts once in the CI total.
The runner allows 540 s per proof and runs two proofs at a time.

The stack proof replaces the RAM wrapper with a model that keeps one
symbolic word and returns free data for every other address, so the stack
logic is proved for any contents of the words it does not watch. The FIFO,
accept and collector proofs follow one freely chosen entry, unit or lane.
The harness inputs are constrained to the rules that the units' checkers
assert on their inputs, for example one stack event per warp, barrier
arrivals and warp ends from ACTIVE warps only, and reject masks inside the
request mask.

The proofs, their sizes and the results of the last run are listed below.
Times are wall-clock seconds on a shared machine.

====================== ========================================== ================ ===== ====== =======
Proof                  Size                                       Engine           Depth Result Time, s
====================== ========================================== ================ ===== ====== =======
``stack``              2 warps, 4 lanes, 16 entries               abc pdr          none  PASS   160
``fifo``               8-bit entries, 4 deep                      abc pdr          none  PASS   3
``oc_accept``          4 collector units                          abc pdr          none  PASS   6
``scoreboard_release`` 2 warps, 4 lanes, 2 release ports          abc pdr          none  PASS   3
``scoreboard_issue``   2 warps, 4 lanes, 2 release ports          smtbmc bitwuzla  10    PASS   52
``writeback``          2 warps, 4 lanes, 2 banks, 3 FIFOs         smtbmc yices     20    PASS   111
``warp_ctrl``          2 warps, 2 CTAs                            abc pdr          none  PASS   10
``collector``          2 warps, 4 lanes, 2 banks, 2 units         smtbmc boolector 12    PASS   143
====================== ========================================== ================ ===== ====== =======

The whole run took 314 s of wall-clock time with two proofs at a time.

The properties are listed below by label.

================================= ====================== ==============================================================
Label                             Proof                  Property
================================= ====================== ==============================================================
``a_fv_stack_depth_max``          ``stack``              Every warp's depth stays within 0 to 16
``a_fv_stack_work_depth_max``     ``stack``              The engine's working depth stays within 0 to 16
``a_fv_stack_write_top``          ``stack``              No write lands below the top entry of the warp
``a_fv_stack_pop_pushed``         ``stack``              A popped entry was written since launch and equals the entry last written at that depth
``a_fv_stack_pop_live``           ``stack``              A pop reads an entry below the warp's depth
``a_fv_stack_overflow_clean``     ``stack``              An overflow fault writes no entry and changes no context in its event
``a_fv_fifo_count``               ``fifo``               Pushes equal pops plus occupancy
``a_fv_fifo_level``               ``fifo``               Occupancy never exceeds the depth
``a_fv_fifo_full_empty``          ``fifo``               Full and empty are never both asserted
``a_fv_fifo_tracked_held``        ``fifo``               A tracked entry stays in the FIFO until popped
``a_fv_fifo_order``               ``fifo``               Entries leave in push order with their data
``a_fv_accept_count``             ``oc_accept``          Requests in equal answers out plus occupancy
``a_fv_accept_level``             ``oc_accept``          Occupancy never exceeds the unit count
``a_fv_accept_full_empty``        ``oc_accept``          Full and empty are never both asserted
``a_fv_accept_push_room``         ``oc_accept``          No request is pushed into a full FIFO
``a_fv_accept_one_unit``          ``oc_accept``          An answer names at most one unit
``a_fv_accept_outstanding``       ``oc_accept``          An answer names a unit with a request outstanding
``a_fv_accept_order``             ``oc_accept``          Answers follow request order
``a_fv_sb_release_once``          ``scoreboard_release`` An entry is valid exactly while lanes are still owed, so it is freed once, after its last lane
``a_fv_sb_lane_count``            ``scoreboard_release`` The stored lane count equals the lanes still owed
``a_fv_sb_issue_clear``           ``scoreboard_issue``   No issue while a source or the destination matches a pending entry of the warp
``a_fv_wb_urgent_bound``          ``writeback``          A FIFO head is written within 11 cycles
``a_fv_wb_fifo_count``            ``writeback``          Accepted writebacks equal bank writes plus occupancy
``a_fv_wb_push_room``             ``writeback``          No writeback is pushed into a full FIFO
``a_fv_wb_release_count``         ``writeback``          The release count equals the lanes written
``a_fv_wb_tracked_write``         ``writeback``          A tracked writeback is written once, in order, with its warp, tag and mask
``a_fv_wc_barrier_all_arrived``   ``warp_ctrl``          A barrier releases with no warp of the CTA still ACTIVE or DRAIN
``a_fv_wc_barrier_all_launched``  ``warp_ctrl``          A barrier releases only after every warp of the CTA has launched
``a_fv_oc_alloc_once``            ``collector``          A unit is allocated only when free, and once per cycle
``a_fv_oc_bank_port``             ``collector``          One read per bank and cycle, none on a bank with an urgent write
``a_fv_oc_warp_order``            ``collector``          A unit dispatches only when it is the oldest unit of its warp
``a_fv_oc_read_bound``            ``collector``          A pending read is granted within 5 cycles in which its bank is not urgent
``a_fv_oc_lane_once``             ``collector``          Each LDST lane is accepted once and only if requested
``a_fv_oc_lane_all``              ``collector``          An LDST unit frees only after every lane has been accepted
``a_fv_oc_free_empty``            ``collector``          An LDST unit frees only on an empty reject mask
``a_fv_oc_replay_mask``           ``collector``          After a replay the mask is the held mask less the accepted lanes
``a_fv_oc_whole_reject``          ``collector``          A whole-mask reject keeps the unit with its mask
================================= ====================== ==============================================================

In the checkers the write FIFO and accept labels are checked on every FIFO
of the writeback and on the accept FIFO of every dispatch port. The read
wait bound at full size is ``(NUM_CU - 1) * 3 + 2`` cycles.

7. Not Yet Run
==============

Line and branch coverage and the gate-level run of the synthesized netlist
are not yet set up, so no coverage figure is claimed. The read wait bound
leaves out cycles in which the bank holds an urgent write. How many such
cycles a read can meet is not proved, because writeback pipes that keep
refilling FIFOs aimed at one bank keep that bank urgent.
