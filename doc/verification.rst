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

Each test sets the knobs of the models for its purpose. A plusarg of the
same name then overrides any knob, so a run can be repeated with other
timing without a change to the test. The knobs are listed below. Latencies
and delays are in cycles, rates in percent.

========================================================== =======================================================================
Plusargs                                                   Knob
========================================================== =======================================================================
``TEST``, ``SEED``                                         Test name and seed of the program generators and the model timing
``FETCH_LAT_MIN``, ``FETCH_LAT_MAX``                       Fetch latency range
``FETCH_READY_PCT``, ``FETCH_GAP_PCT``                     Fetch request ready rate and response gap rate
``ALU_LAT``, ``ALU_CREDITS``                               ALU latency and initial credits
``SFU_LAT_MIN``, ``SFU_LAT_MAX``, ``SFU_CREDITS``          SFU latency range and initial credits
``SFU_CREDIT_INTERVAL``                                    Fewest cycles between two SFU credits
``LDST_CREDITS``, ``LDST_LAT_MIN``, ``LDST_LAT_MAX``       LDST initial credits and load writeback latency range
``LDST_ACCEPT_MIN``, ``LDST_ACCEPT_MAX``                   Delay from dispatch to accept response
``LDST_ACCEPT_GAP_PCT``                                    Rate of cycles in which a due accept response is held back
``LDST_MODE``                                              Rejects: 0 random, 1 every lane but the lowest, 2 the whole mask ``LDST_REJECT_TIMES`` times and then none
``LDST_REJECT_PCT``, ``LDST_FULL_REJECT_PCT``              Rates of partial and whole-mask rejects in mode 0
``LDST_ONE_TRANSFER``                                      Each accepted part of a load written back as one transfer
``CREDIT_GAP_PCT``, ``WB_GAP_PCT``                         Rates of held credits and held writebacks
``WB_STALL_ON``, ``WB_STALL_OFF``                          Writeback stall period, cycles stalled and cycles free
``LAUNCH_GAP_PCT``, ``RETIRE_READY_PCT``                   Launch gap rate and retire ready rate
``HOLD_LAUNCH``, ``HOLD_COUNT``, ``HOLD_CYCLES``           Launches held back while later ones go ahead
``WATCHDOG``, ``MAX_CYCLES``                               Watchdog and cycle limit
========================================================== =======================================================================

2. Assertions
=============

Every unit has a checker module in ``rtl/chk``, bound to the unit by a
``bind`` statement and compiled into every unit and top-level test. The
checkers hold 199 labelled concurrent assertions on handshake stability, FIFO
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
``sched``      Launch order, resource and scoreboard terms of the ready rule, reconvergence PC and faults, selection and issue in separate cycles, random traffic
``warp_ctrl``  Barriers with exited, late and faulting warps, drain before counting, retire order
``collector``  Operand data, read-once, credits, replay of all lanes on one bank, resolver, dual allocation rules
``writeback``  Urgent rule in both outcomes, full FIFO under a busy bank, lane groups, every FIFO of every port on one bank, drops of free entries
``csr``        Reset values, counters, clear bits, logs, PSLVERR
``model``      Hand-worked execution scripts that the reference model must accept, and wrong ones it must reject
============== ========================================================================

The ``collector`` and ``sched`` testbenches instantiate the unit in both
variants, and the ``ibuf`` and ``warp_ctrl`` testbenches run it with two
schedulers. The ``writeback`` and ``csr`` testbenches take the variant as
parameters with the single values as defaults, and are built and run a
second time with the dual values (two ports, 8 banks, 256 rows and 16
collector units) as ``writeback_dual`` and ``csr_dual``, so ``make test``
runs 11 unit testbenches. In the dual variant the writeback testbench drives
six write FIFOs and the control-register testbench checks ``ISSUED1`` and
``UNITS_HELD1``. The ``stack`` and ``scoreboard`` testbenches run with one
scheduler, and the scoreboard with the four release ports of the single
variant.

4. Top-level Tests
==================

The top-level tests are listed in ``dv/tests/tests.list`` and run on both
variants. The list below names the groups.

=========================== =====================================================================
Test                        Content
=========================== =====================================================================
``smoke``                   4 warps of short straight-line code
``straight``                48 warps, 40 registers, random straight-line code with loads and stores, backpressure on every port, seeds 1 to 3, and seed 11 with whole-mask rejects
``structured``              Random nested if and else, loops with lane-dependent trip counts, divergent break and continue, barriers and divergent exits, seeds 1 to 3
``reset_alone``             Reset with nothing running, then a launch in the first cycle after reset
``reset_mid``               Reset with loads and stores in flight and writebacks queued, then relaunch
``reset_first_cycle``       Credits, launch and a fetch at the first cycles after reset, one credit per pipe so a lost credit hangs
``csr``                     Identification, configuration, counters, clear and error responses
``perf``                    The performance workload of the specification, measured in the control registers
``collect_min``             One warp reads registers on distinct banks with no write in flight, with one, two and three sources, and the mean collection latency must equal the bank-free minimum
``issue_back_to_back``      One warp runs independent ALU instructions with fetch answered in one cycle and must issue 2 instructions every 6 cycles (fetch latency plus 5) within 4 instructions over a 1,200-cycle window, with at least three quarters of the pairs dispatched on consecutive cycles
``issue_dependent_chain``   Every instruction reads the destination of the one before, through the ALU, SFU and loads, with a one-cycle ALU
``redirect_in_select``      Jumps, uniform branches and divergent branches back to back in a loop, with fetch answered in one cycle
``launch_in_select``        Two slots retire and are relaunched twelve times while eight warps issue, launches on consecutive cycles, first fetch at least two cycles after the launch
``fault_while_selected``    Register range faults and undefined opcodes right behind runs of independent instructions, at a jump target and with writes pending
``reset_in_issue``          Reset while every port dispatches on every cycle, three times, each followed by a launch and an APB read in the first cycle after reset
``reset_busy``              Reset while a launch waits on a busy slot, a retire is refused, an APB access is in its setup phase and fetch, dispatch, accept and writeback are all valid, then a launch and the APB access in the first cycle after reset
``unit_reuse``              Three warps per collector unit with scarce credits, nearly every unit held, no port idle for 500 cycles
``dual_contested_unit``     Dual variant only. Scheduler 0 contests every unit and then runs alone, at most 12 units held on average by either scheduler in every 200-cycle window, and both schedulers issue in every contested window
``directed_div_*``          If and else, nesting to exactly 16, overflow at 17, 32-iteration loop, continue and break loop
``directed_exit_*``         EXIT in both arms, EXIT then work, EXIT at depth 3
``directed_fault_*``        Register range, undefined opcode, faults after the final EXIT, fault at the reconvergence PC
``directed_*_rpc``          Do-while at the end of an if with fast fetch, arm ending just before the reconvergence PC with the stack busy
``directed_barrier_*``      Exited warps, late launches, a faulting warp, a store and EXIT before another warp's load
``directed_ldst_*``         Store and load with 32 lanes rejected one lane per pass
``directed_wb_*``           Writebacks held back then released against reads on one bank
``regfile_full``            Warps allocated up to exactly the bank rows with register counts from 1 to 256, r255 faulting at count 255 and legal at 256, and 32-lane stores and loads rejected onto one bank
``perr_dropped``            Writebacks to free entries of a live warp, a retired slot and a never-launched slot, an accept with nothing outstanding and a credit above 31, each dropped and logged in ``PERR_INFO``
``cta_reuse``               CTA slots reused with 2, 3 and 48 warps, late launches, and warps exited and split before the barrier
``div_base_rpc``            A branch reconverging at ``0xFFFF_FFFF``, with the path entry alone at depth 0 and the entry naming the reserved PC popped empty
``retire_order``            Several warps waiting to retire, lowest first, with a held record staying first
``csr_unaligned``           Register addresses that are not a multiple of four answer with ``PSLVERR`` and have no effect
=========================== =====================================================================

Random tests use fixed seeds, random initial flop and RAM contents
(Verilator ``--x-initial unique`` with ``+verilator+rand+reset+2``) and random
valid and ready timing on every port.

4.1 Seeds
---------

A run passes its seed to ``+SEED`` and ``+verilator+seed``. The seed chooses
the program of a random test and the port timing of every test, while a
directed test builds the same program on every seed. The seeds of the list
are given below.

=============================================== ====================== ==================
Tests                                           Seeds                  Runs per variant
=============================================== ====================== ==================
``straight``                                    1, 2, 3 and 11         4
``structured``                                  1, 2 and 3             3
``perf``                                        1                      1
Every other test                                1 and 2                2 each
=============================================== ====================== ==================

The ``perf`` test stays on seed 1, because the specification measures its
workload on fixed seeds. The list holds 90 runs of the single variant and 92
of the dual variant, which adds ``dual_contested_unit``, so ``make test``
runs 182 top-level runs and 11 unit testbenches.

4.2 Soak Runs
-------------

The seeded tests are also run outside CI on new seeds in both variants, at
most four runs at a time. The random tests run in the timing modes below,
which set the knobs of section 1 by plusarg, and the other tests run with
their own knobs on seeds of their own. A failing run is reduced to its test,
variant, seed, plusargs, first error cycle and the check that fired, and its
seed is not added to the list.

===== ===================================================================================================
Mode  Plusargs
===== ===================================================================================================
m0    None, the knobs of the test
m1    ``+LDST_MODE=1``, every lane of a request but the lowest rejected
m2    ``+LDST_MODE=2``, the whole mask rejected three times and then accepted
m3    One-cycle ALU, SFU 1 to 3, loads 1 to 4, fetch 1, accept after 1 cycle, 31 credits, no gaps
m4    ALU 12, SFU 20 to 80, loads 60 to 200, fetch 2 to 12, one credit per pipe, 40 % credit and writeback gaps, accept 1 to 8
m5    Writeback stalled 48 cycles in every 96, 50 % partial and 10 % whole-mask rejects, ALU 2, loads 2 to 10
m6    Whole mask rejected seven times, one-cycle ALU, SFU 1 to 2, fetch 1 to 6
m7    Fetch 1 to 30 with 30 % request ready, 5 % retire ready, 80 % launch gaps, accept 1 to 20, an SFU credit every 5 cycles
m8    One lane per pass with loads 1 to 2, one-cycle ALU and SFU, 31 ALU and LDST credits, no credit gaps
m9    90 % accept gaps, accept 1 to 30, whole mask rejected 20 times, 31 LDST credits
m10   SFU 1 to 200 with 31 credits, one-cycle ALU with 31 credits, no credit gaps
m11   Writeback stalled 200 cycles in every 210, 31 credits on every pipe, no credit gaps
===== ===================================================================================================

A soak ran 2,996 runs on the RTL of commit ``d1a9d46``, listed below
by test. The random tests ran in every mode, ``smoke``, ``csr``,
``reset_alone`` and ``reset_first_cycle`` in modes m0 to m6, ``reset_mid``
in modes m0 to m6 and m9 to m11, and every other test in mode m0. The
divergence, exit, collection and issue-rate tests ran on seeds 2 to 6, and
the barrier, fault, replay, writeback, reconvergence-PC and issue-pipeline
tests on seeds 2 to 6 and 30 to 49.

=================================================== ===== ========== ======== ====== ======
Tests                                               Seeds Seed range Single   Dual   Failed
=================================================== ===== ========== ======== ====== ======
``straight``                                        213   100-539    214      250    0
``structured``                                      213   100-539    213      251    0
``smoke``, ``csr``                                  25    2-26       50       50     0
``reset_mid``                                       96    2-428      96       96     0
``reset_alone``, ``reset_first_cycle``              95    2-99       190      190    0
``reset_in_issue``                                  75    2-99       75       75     0
``reset_busy``                                      75    2-99       126      125    20
``perf``                                            5     2-6        5        5      0
Directed and issue-pipeline tests (28, dual 29)     25    2-49       480      505    0
Total                                                                1,449    1,547  20
=================================================== ===== ========== ======== ====== ======

Every failure was one testbench error. ``reset_busy`` checks that the launch
queued during reset is taken on the first edge after it, but the test leaves
the launch gap rate at 20 %, so the CTA model could hold that launch back
for one or two cycles. It failed on 13 of 55 seeds in the single variant
and 7 of 55 in the dual variant, always with the first launch one or two
edges late and no other check firing. The CTA model now offers a launch
queued in reset in the first cycle after it. After the change,
``reset_busy`` passed on seeds 30 to 99 in both variants, the 20 failing
seeds included, as did the whole list of section 4.1. No run showed a wrong
operand, a wrong writeback, a wrong PC or mask, a lost retire or a hang.

A later soak ran 1,537 runs on the RTL of commit ``cbf29ec``, two at a time,
on seeds from 1000 up, which no earlier soak used. ``straight``,
``structured`` and ``smoke`` ran on 150 seeds each in mode m0, and
``straight`` and ``structured`` once more in modes m1 to m11 on seeds 1150 to
1205. Every other test of the list ran on seeds 1000 to 1004 in mode m0. The
mode plusargs were written again from the table above. Every run passed, 767
in the single variant and 770 in the dual variant. The ``perf`` runs among
them measured 0.860 to 0.864 instructions per cycle in the single variant and
1.686 to 1.695 in the dual variant.

The last soak ran 2,240 runs on the RTL of commit ``d44e1a7``, that of this
document, one at a time with the plusargs of the list and without coverage.
In the single variant every test of the list but ``perf`` ran on seeds 7000
to 7039 (1,760 runs). In the dual variant ``straight`` (also with
``+LDST_MODE=2``),
``structured``, ``smoke``, ``csr``, the five reset tests, ``unit_reuse`` and
``dual_contested_unit`` ran on seeds 8000 to 8039 (480 runs). Every run
passed.

5. Protocol Models
==================

Two Murphi models check the LDST replay protocol and the scoreboard pipeline
(``make model``, outside CI). They are described in
``doc/protocol_models.rst``.

6. Coverage
===========

6.1 Runs
--------

Every simulation build of ``make test`` is made with Verilator
``--coverage-line`` and ``--coverage-user``, so the coverage data comes from
the test runs themselves and no test is built or run a second time. Each unit
testbench and each line of a top-level list writes its own data file next to
its log. ``make coverage`` merges the data files of the runs that passed with
``verilator_coverage --write`` and reports the merged file with
``dv/tools/coverage``. When the runs are missing, or older than their
binaries or lists, ``make coverage`` builds and runs them first. A run that
fails is left out of the merge and named in the output, and the target then
fails.

The issue engine and the L1 are merged and reported apart. Each block is
judged over the files of its own list, with its own exclusions and cover
labels, as given below.

====== ========================================================= =================== ================================= =======================
Block  Runs merged                                               Files counted       Exclusions                        Cover labels searched
====== ========================================================= =================== ================================= =======================
Engine Unit testbenches of ``dv/unit``, with the dual builds of  ``rtl/yws.f``       ``dv/coverage/exclusions.txt``    ``rtl/chk``, ``dv/tb``
       ``writeback`` and ``csr``, and ``dv/tests/tests.list``
       on both variants
L1     Unit testbenches of ``dv/l1/unit``, with the ASAP7 build  ``rtl/l1/yws_l1.f`` ``dv/coverage/l1_exclusions.txt`` ``rtl/l1/chk``,
       of ``ram_1r1w``, and ``dv/l1/tests/tests.list``                                                                 ``dv/l1/tb``
====== ========================================================= =================== ================================= =======================

Points in the checkers and the testbenches are left out of the line and
branch figures (``dv/coverage/coverage.vlt``). The files
``yws_reset_sync.sv``, ``yws_ram_1rw.sv``, ``yws_fifo.sv`` and
``yws_lowest_set.sv`` are in both lists, and each block counts them over its
own runs only. A new RTL file is picked up from the file list without any
change to the target.

6.2 Figures
-----------

The figures are computed from the merged data file as follows.

- A point is identified by its file, line, column, type and comment. Counts
  of one point in different instances, variants and runs are added, so a
  point is hit when any instance in any run hits it.
- The line figure counts the points of type ``line`` (page ``v_line``).
  Verilator places one on each block of statements, on the first line of the
  block, and names it by comment: ``block`` for the body of a process,
  ``case`` for each case item, the default included, and ``if``, ``elsif``
  and ``else`` for the arms of an ``if`` chain that carry no branch point.
  The figure counts blocks, not source lines, and a continuous assignment
  carries no point.
- The branch figure counts the points of type ``branch`` (page
  ``v_branch``): the ``if`` and ``else`` outcome of each ``if`` statement,
  and the ``cond_then`` and ``cond_else`` outcome of each conditional
  operator. Case items count as lines, not branches.
- Each figure is the number of points hit over the number of points, per RTL
  file and in total, after exclusions. Code that is not elaborated in either
  variant carries no point and is not counted.
- Any other point type in an RTL file, an unparsed line of the data file or
  a missing data file of a passing run fails the target.

The total of each block must reach 90 % for lines and 90 % for branches. A
miss prints the figure and fails the target. ``.ci/run`` counts six checks,
the lines, branches and cover points of each block.

6.3 Exclusions
--------------

Exclusions are kept in ``dv/coverage/exclusions.txt`` for the issue engine
and in ``dv/coverage/l1_exclusions.txt`` for the L1, one line each, as file,
kind, a text of the source line and the reason. The kind is ``line``
or ``branch``, optionally with the point's comment (``branch:if``). A point
is left out when it is of that kind and its source line in that file
contains the text, so an exclusion follows its line when the file is edited.
A text written as ``above >> text`` also needs ``above`` in the line before.
An exclusion that matches no point fails the target. Only code that no
shipped configuration can reach is excluded. The L1 has no exclusions. The
exclusions of the issue engine are listed below.

==================== ========================================== =============================================================================
File                 Points                                     Reason
==================== ========================================== =============================================================================
``yws_stack.sv``     Depth-0 arms of the EXIT and POP decisions The stack checker asserts that no pop is decided at depth 0 (``a_pop_depth``)
``yws_stack.sv``     Default arm of the engine state            The state is reset and only written with its five named states
``yws_warp_ctrl.sv`` Default arm of the warp state              The state is reset and only written with its five named states
==================== ========================================== =============================================================================

6.4 Cover Points
----------------

Every cover point of the test plan is a ``cover property`` in the trailing
section of a bound checker or a covergroup in the testbench. The hit counts
are read from the merged data file, because ``get_coverage()`` returns 0 in
Verilator. Counts of one point over its instances (ports, banks) and runs are
added. Every point in a block's data must be hit. The labels are found by
scanning the block's checker and testbench files, not taken from a list, so
a new point is checked as soon as it is written. A ``cover property`` label,
covergroup name or coverpoint label that is found there but missing from the
block's data fails the target. The points of the issue engine are listed
below. The L1 points are listed with the L1 results in section 6.6.

========================== ====================== ====================================================================================================================
Point                      Written in             Hit when
========================== ====================== ====================================================================================================================
``c_stack_depth_full``     ``yws_stack_chk``      A warp's stack depth reaches 16
``c_exit_while_divergent`` ``yws_stack_chk``      The stack takes an EXIT event from a warp at a depth above 0
``c_barrier_with_exited``  ``yws_warp_ctrl_chk``  A CTA's barrier count is complete with finished warps in it
``c_fault_reg_range``      ``yws_warp_ctrl_chk``  A retire record with the register-range fault is accepted
``c_fault_bad_opcode``     ``yws_warp_ctrl_chk``  A retire record with the undefined-opcode fault is accepted
``c_fault_stack_overflow`` ``yws_warp_ctrl_chk``  A retire record with the stack-overflow fault is accepted
``c_perr_wb_free_entry``   ``yws_writeback_chk``  A writeback naming a free pending-write entry is dropped and logged
``c_perr_accept_none``     ``yws_collector_chk``  An accept response with no request outstanding is logged
``c_perr_credit_over``     ``yws_collector_chk``  A credit above the counter's limit is logged
``c_credit_out_alu``       ``yws_collector_chk``  A port's ALU credit count falls to zero
``c_credit_out_sfu``       ``yws_collector_chk``  A port's SFU credit count falls to zero
``c_credit_out_ldst``      ``yws_collector_chk``  A port's LDST credit count falls to zero
``c_wb_fifo_full``         ``yws_writeback_chk``  A write FIFO is full
``c_read_wins_bank``       ``yws_writeback_chk``  A bank grants a read while a FIFO head waits for it and no write is urgent
``c_urgent_beats_read``    ``yws_collector_chk``  An urgent write takes a bank on which a read is pending
``c_urgent_by_age``        ``yws_writeback_chk``  A bank's write is urgent and no full FIFO without a write in flight heads for it
``c_urgent_by_full``       ``yws_writeback_chk``  A bank's write is urgent because a full FIFO without a write in flight heads for it
``c_reject_whole_mask``    ``yws_collector_chk``  An accept response rejects every lane of its request
``c_reject_all_lanes``     ``yws_collector_chk``  An accept response rejects all 32 lanes
``c_replay_all_lanes``     ``yws_collector_chk``  A 32-lane request completes on its 32nd pass, one lane per pass
``c_dual_contested_unit``  ``yws_collector_chk``  Dual variant: a unit is allocated while one is free and neither scheduler is at its cap
``c_dual_held_cap``        ``yws_collector_chk``  Dual variant: a scheduler holds 12 units while a unit is free
``cg_reset_busy``          ``tb_top``             Reset is asserted while launch, retire, fetch request and response, dispatch, accept, writeback and APB are all busy
========================== ====================== ====================================================================================================================

The cover points reach signals of the unit outside the checker ports by
upward references to the unit (for example ``yws_collector.arb_conflict_c1``),
so the checker port lists stay as they are.

6.5 Results
-----------

The figures below were measured by ``make coverage`` inside ``.ci/run`` on
commit ``890b320``. All 11 unit runs (the dual builds of ``writeback`` and
``csr`` included) and all 182 top-level runs of ``dv/tests/tests.list``
passed, and their 193 data files were merged. Files that hold only
declarations, continuous assignments and instances carry no point and are
left out of the table. Hits and points are given after the exclusions of
section 6.3.

================== ========= ===== ========= =====
File                   Lines     %  Branches     %
================== ========= ===== ========= =====
yws_reset_sync.sv      1 / 1 100.0     2 / 2 100.0
yws_ram_1rw.sv         1 / 1 100.0     4 / 4 100.0
yws_fifo.sv            7 / 7 100.0   10 / 10 100.0
yws_age_matrix.sv      4 / 4 100.0     2 / 2 100.0
yws_ibuf.sv          33 / 33 100.0   38 / 38 100.0
yws_scoreboard.sv    27 / 27 100.0   22 / 22 100.0
yws_stack.sv         41 / 41 100.0   52 / 52 100.0
yws_sched.sv         18 / 18 100.0   22 / 22 100.0
yws_warp_ctrl.sv     47 / 47 100.0   50 / 50 100.0
yws_oc_alloc.sv      18 / 18 100.0     8 / 8 100.0
yws_oc_units.sv      29 / 29 100.0   32 / 32 100.0
yws_oc_bank_arb.sv   20 / 20 100.0      none
yws_oc_xbar.sv         3 / 3 100.0     2 / 2 100.0
yws_oc_credit.sv       3 / 3 100.0     6 / 6 100.0
yws_oc_accept.sv     13 / 13 100.0   14 / 14 100.0
yws_oc_dispatch.sv   13 / 13 100.0   12 / 12 100.0
yws_oc_status.sv     22 / 22 100.0     8 / 8 100.0
yws_rf_bank.sv         3 / 3 100.0     8 / 8 100.0
yws_writeback.sv     13 / 13 100.0   22 / 22 100.0
yws_csr.sv           33 / 33 100.0   31 / 32  96.9
yws_top.sv             3 / 3 100.0      none
Total              352 / 352 100.0 345 / 346  99.7
================== ========= ===== ========= =====

Both targets are met and all 23 cover points are hit. The one branch point
that was not hit is listed below. It is not excluded.

===================== ==== =============================== ====================================================================
File                  Line Point                           Reason
===================== ==== =============================== ====================================================================
``yws_csr.sv``        319  Fault count saturated           Needs more than four billion faulted warps
===================== ==== =============================== ====================================================================

6.6 L1 Results
--------------

``make coverage`` reports the L1 apart from the issue engine. Its figures,
unhit points and cover points are given in the Yucay-WS L1 Verification Plan,
section 5.3.

7. Formal Proofs
================

The proofs run under SymbiYosys (``make formal``) on each unit built at a
reduced size, with ``YWS_NUM_LANES`` set to 4 and ``YWS_NUM_WARPS`` set to 2.
Each harness in ``dv/formal`` resets the unit in its first cycle, drives the
unit's ports with constrained free inputs and states its properties as
immediate assertions. Every property also exists as a concurrent assertion
with the same label in the unit's bound checker, where it runs at full size
in every unit and top-level test. The exception is the collector proof's
credit property ``a_fv_oc_credit_held``, which reads a count of the pipe's own
and exists only in the harness.

7.1 Method
----------

Two engines are used. ``abc pdr`` decides a property for every reachable
state. ``smtbmc`` in prove mode uses k-induction. Its base case checks every
assertion from reset up to the stated depth, and its induction step shows
that any run of that many cycles in which every assertion holds is followed
by a cycle in which they still hold, so the result also covers every
reachable state. No proof runs bounded. A failed, undecided or timed-out
proof fails the run, and each proof counts once in the CI total. The runner
allows 1,200 s per proof and runs two proofs at a time. In CI the proofs run
beside the planted-fault builds, which is why the limit is more than twice
the longest proof run alone (``stack``, 310 s).

The scoreboard issue property is not inductive on its own, because the
induction step may start in an unreachable state whose dependency mask misses
a pending register. The issue proof therefore also asserts the two release
properties and four invariants of the unit (``a_fv_sb_entry_reg``,
``a_fv_sb_slot_fields``, ``a_fv_sb_cross`` and ``a_fv_sb_dep_cover`` in
section 7.4). With all of them the induction succeeds at depth 1, and the proof
runs at depth 3. The invariants are checked in simulation as well, like every
other property.

The stack proof replaces the RAM wrapper with a model that keeps one
symbolic word and returns free data for every other address, so the stack
logic is proved for any contents of the words it does not watch. The FIFO,
accept and collector proofs follow one freely chosen entry, unit or lane.

The collector harness is built with one scheduler (``collector_single``) or
with two (``collector_dual``), the second being the dual variant's allocation
with its offer rule. Both tasks use 2 units and run ``abc pdr`` on the same
properties, with the held count and the offer checked per scheduler. In the
dual task scheduler 0 allocates warp 0 and scheduler 1 warp 1, so the task
also proves that two allocations in one cycle take distinct units, that a
single free unit is offered only to the scheduler holding none, and the bank,
order and LDST properties with units of both ports competing. The cap of 12
units per scheduler cannot bind with 2 units.

The allocator keeps its held and free unit counts in registers, and
``a_held_registered`` and ``a_free_registered`` compare them with a recount
of the unit state in every cycle. With 2 units the counts range over 0 to 2.
A cycle in which one port frees two units and allocates a third needs at
least 3 units, so neither task covers that update, which is checked in
simulation only. A trial of the dual task with 4 units is reported in
section 7.3.

The credit rule of the interface specification (section 2.4) is stated on a
count kept in the harness for each port and pipe: credits returned less
instructions received. A credit pulse is assumed only while that count is
below 31, so the assumption reads no design state. The proof also asserts
``a_fv_oc_credit_held``: the harness count equals the design's credit
counter plus its credit input register plus the instruction in the dispatch
output register. This ties the pipe's view to the counter, so a credit is
never lost or made, and gives ``abc pdr`` the relation between the two
counts.

The proofs follow the two-cycle register-file pipeline. The collector
grants a bank in C1 and the bank registers the request and drives the RAM pins
in C2, and the writeback chooses its write in C1, and the bank writes the RAM
in C2 while the writeback pops the FIFO and releases the scoreboard entry. The
harnesses copy the bank's request flops where a property needs the C2 value. Every access to a bank port is
therefore counted in C2. A write FIFO that is full takes a writeback in the
cycle its head writes the RAM, and a writeback for a free pending-write entry
is queued and leaves without a write, which the tracked-write property checks
as well.

7.2 Assumptions
---------------

Each harness constrains its inputs to the rules below, which the neighbouring
units follow. Every harness also assumes that the warp, entry, CTA and FIFO
numbers it is given lie below their counts at the proof size. No other
assumption is made. Both scoreboard proofs use one harness.

====================== ====================================================================================================================
Proof                  Assumptions
====================== ====================================================================================================================
``stack``              A warp with an event, branch or pop grant outstanding starts no other and raises no pop request
                       (``a_one_event_per_warp``). No branch or pop grant starts in the cycle of an issue event of the same warp
                       (``a_one_start_per_warp``). A warp is launched only with nothing outstanding or starting. Taken lanes lie
                       within the active lanes, and a branch or event not yet accepted is held with its payload. The watched RAM
                       word lies inside the stack.
``fifo``               No push into a full FIFO unless its head is popped in that cycle, and no pop of an empty FIFO.
``oc_accept``          A push names exactly one unit, and a unit has at most one request outstanding.
``scoreboard_*``       A fill goes to an empty slot, and an issue comes from a filled slot whose dependency mask is clear. An issue
                       carries 1 to 4 lanes and allocates only while the warp has a free entry. A release names a pending entry
                       with a nonzero lane count no larger than the lanes still owed (``a_release_underflow``), and no two release
                       ports name one entry in a cycle (``a_release_distinct``).
``writeback``          The collector grants no read on a bank whose write is urgent, which the collector proof states in
                       ``a_fv_oc_bank_port``.
``warp_ctrl``          Barrier arrivals and warp ends come from ACTIVE warps only, never both for one warp in a cycle. A CTA has 1
                       to 2 warps, keeps its size while it is open and launches no more warps than that.
``collector_*``        An allocation comes only while a unit is available, with a nonempty lane mask and a unit other than CTRL,
                       and scheduler ``p`` allocates only warps ``w`` with ``w mod NUM_SCHED = p``. Each port's LDST pipe holds
                       fewer than twice the unit count of requests (4 with 2 units) and answers the oldest, with a reject mask
                       inside its request mask. A bank is written in C2 only if it was urgent or had no read grant in C1
                       (``a_read_grant_blocks_write``). A pipe returns a credit only while it holds fewer than 31, counted in the
                       harness as credits returned less instructions received. No design counter is read by an assumption.
====================== ====================================================================================================================

The limit of 4 LDST requests never binds. With 2 units each port's pipe holds
at most 2, which ``abc pdr`` proves in both tasks when the limit is removed.

7.3 Results
-----------

The proofs, their sizes and their results are listed below. Times are
wall-clock seconds on a shared machine, measured with one proof at a time.
The collector rows were measured on the collector of this document, beside
two synthesis runs. The other rows were measured before the collector's
status module was split out.

====================== ================================================== ======= ===== ====== =======
Proof                  Size                                               Engine  Depth Result Time, s
====================== ================================================== ======= ===== ====== =======
``stack``              2 warps, 4 lanes, 16 entries                       abc pdr none  PASS   135
``fifo``               8-bit entries, 4 deep                              abc pdr none  PASS   3
``oc_accept``          4 collector units                                  abc pdr none  PASS   6
``scoreboard_release`` 2 warps, 4 lanes, 2 release ports                  abc pdr none  PASS   2
``scoreboard_issue``   2 warps, 4 lanes, 2 release ports                  smtbmc  3     PASS   4
``writeback``          2 warps, 4 lanes, 2 banks, 3 FIFOs                 abc pdr none  PASS   41
``warp_ctrl``          2 warps, 2 CTAs                                    abc pdr none  PASS   29
``collector_single``   2 warps, 4 lanes, 2 banks, 2 units, 1 scheduler    abc pdr none  PASS   46
``collector_dual``     2 warps, 4 lanes, 2 banks, 2 units, 2 schedulers   abc pdr none  PASS   42
====================== ================================================== ======= ===== ====== =======

The scoreboard issue proof runs ``smtbmc`` with bitwuzla in prove mode, so its
depth is that of the induction. The whole run took 279 s of wall-clock time
with one proof at a time (``make formal FORMAL_JOBS=1``), before the split. CI runs two at a
time.

Every proof holds for every reachable state. The collector proof used to run
bounded at depth 12, because unbounded it failed ``a_fv_oc_whole_reject`` at
cycle 37, where the harness returned a 32nd ALU credit and the unit raised
its credit-overflow protocol error during a whole-mask replay. The harness
now keeps the credit limit of the interface. With that assumption taken out
again, ``abc pdr`` fails ``a_fv_oc_credit_held`` at step 34, where the pulse
over the limit is dropped. A scratch copy of the allocator that leaves accept
frees out of its free count fails ``a_free_registered`` and ``a_offer_rule``
at step 8.

The dual task was also tried with 4 units and an LDST limit of 8 per port,
which would reach the held and free update with two frees and an allocation
in one cycle. ``abc pdr`` had proved 1 of its 15 assertions when its 420 s
limit stopped it, so that size is not in the run.

7.4 Properties
--------------

The properties are listed below by label.

================================= ============================================ ==============================================================================================
Label                             Proof                                        Property
================================= ============================================ ==============================================================================================
``a_fv_stack_depth_max``          ``stack``                                    Every warp's depth stays within 0 to 16
``a_fv_stack_work_depth_max``     ``stack``                                    The engine's working depth stays within 0 to 16
``a_fv_stack_write_top``          ``stack``                                    No write lands below the top entry of the warp
``a_fv_stack_pop_pushed``         ``stack``                                    A popped entry was written since launch and equals the entry last written at that depth
``a_fv_stack_pop_live``           ``stack``                                    A pop reads an entry below the warp's depth
``a_fv_stack_overflow_clean``     ``stack``                                    An overflow fault writes no entry and changes no context in its event
``a_fv_fifo_count``               ``fifo``                                     Pushes equal pops plus occupancy
``a_fv_fifo_level``               ``fifo``                                     Occupancy never exceeds the depth
``a_fv_fifo_full_empty``          ``fifo``                                     Full and empty are never both asserted
``a_fv_fifo_tracked_held``        ``fifo``                                     A tracked entry stays in the FIFO until popped
``a_fv_fifo_order``               ``fifo``                                     Entries leave in push order with their data
``a_fv_fifo_next_order``          ``fifo``                                     The entry behind the head is the next one pushed, with its data
``a_fv_fifo_multi``               ``fifo``                                     The second-entry flag is set exactly while two or more entries are held
``a_fv_accept_count``             ``oc_accept``                                Requests in equal answers out plus occupancy
``a_fv_accept_level``             ``oc_accept``                                Occupancy never exceeds the unit count
``a_fv_accept_full_empty``        ``oc_accept``                                Full and empty are never both asserted
``a_fv_accept_push_room``         ``oc_accept``                                No request is pushed into a full FIFO
``a_fv_accept_one_unit``          ``oc_accept``                                An answer names at most one unit
``a_fv_accept_outstanding``       ``oc_accept``                                An answer names a unit with a request outstanding
``a_fv_accept_order``             ``oc_accept``                                Answers follow request order
``a_fv_sb_release_once``          ``scoreboard_release``, ``scoreboard_issue`` An entry is valid exactly while lanes are still owed, so it is freed once, after its last lane
``a_fv_sb_lane_count``            ``scoreboard_release``, ``scoreboard_issue`` The stored lane count equals the lanes still owed
``a_fv_sb_issue_clear``           ``scoreboard_issue``                         No issue while a source or the destination matches a pending entry of the warp
``a_fv_sb_entry_reg``             ``scoreboard_issue``                         A pending entry holds the destination of the instruction that allocated it
``a_fv_sb_slot_fields``           ``scoreboard_issue``                         A filled slot keeps the register fields it was filled with until it issues
``a_fv_sb_cross``                 ``scoreboard_issue``                         A slot's cross flag is set exactly when the other slot's stored fields use its stored destination
``a_fv_sb_dep_cover``             ``scoreboard_issue``                         A filled slot's dependency mask holds every pending entry whose register the slot uses
``a_fv_wb_urgent_bound``          ``writeback``                                A FIFO head is written or dropped within 11 cycles
``a_fv_wb_fifo_count``            ``writeback``                                Accepted writebacks equal FIFO pops plus occupancy
``a_fv_wb_push_room``             ``writeback``                                No writeback is pushed into a full FIFO unless its head leaves in that cycle
``a_fv_wb_release_count``         ``writeback``                                The release count equals the lanes written
``a_fv_wb_tracked_write``         ``writeback``                                A tracked writeback is written once as it leaves, in order, with its warp, tag and mask
``a_fv_wc_barrier_all_arrived``   ``warp_ctrl``                                A barrier releases with no warp of the CTA still ACTIVE or DRAIN
``a_fv_wc_barrier_all_launched``  ``warp_ctrl``                                A barrier releases only after every warp of the CTA has launched
``a_fv_oc_alloc_once``            ``collector_single``, ``collector_dual``     A unit is allocated only when free, and once per cycle
``a_fv_oc_bank_port``             ``collector_single``, ``collector_dual``     One access per bank in C2, writes counted, and the C2 read is the C1 grant with its row
``a_fv_oc_warp_order``            ``collector_single``, ``collector_dual``     A unit dispatches only when it is the oldest unit of its warp
``a_fv_oc_read_bound``            ``collector_single``, ``collector_dual``     A pending read is granted within 5 cycles in which its bank is not urgent
``a_fv_oc_bank_one``              ``collector_single``, ``collector_dual``     Every pending source reads exactly one bank
``a_fv_oc_lane_once``             ``collector_single``, ``collector_dual``     Each LDST lane is accepted once and only if requested
``a_fv_oc_lane_all``              ``collector_single``, ``collector_dual``     An LDST unit frees only after every lane has been accepted
``a_fv_oc_free_empty``            ``collector_single``, ``collector_dual``     An LDST unit frees only on an empty reject mask
``a_fv_oc_replay_mask``           ``collector_single``, ``collector_dual``     After a replay the mask is the held mask less the accepted lanes
``a_fv_oc_whole_reject``          ``collector_single``, ``collector_dual``     A whole-mask reject keeps the unit with its mask, and in the harness raises no protocol error
``a_fv_oc_credit_held``           ``collector_single``, ``collector_dual``     A pipe's held credits equal the counter, the credit register and the dispatch in flight
``a_free_registered``             ``collector_single``, ``collector_dual``     The free unit count register equals the number of units not valid
``a_held_registered``             ``collector_single``, ``collector_dual``     Each scheduler's held count register equals the number of its valid units
``a_offer_rule``                  ``collector_single``, ``collector_dual``     A unit is offered exactly when the offer rule allows it, from registered state
================================= ============================================ ==============================================================================================

In the checkers the write FIFO and accept labels are checked on every FIFO
of the writeback and on the accept FIFO of every dispatch port. The read wait
bound at full size is ``(NUM_CU - 1) * 3 + 2`` cycles. The checker form of
``a_fv_oc_whole_reject`` checks only that the unit is kept. The checker form
of ``a_offer_rule`` also keeps a tie turn for two schedulers that hold equal
counts with one unit free. The harness leaves it out, because the holdings
cannot tie then with an even unit count.

8. Open Points
==============

The read wait bound of the collector proof leaves out cycles in which the
bank holds an urgent write. How many such cycles a read can meet is not
proved, because writeback pipes that keep refilling FIFOs aimed at one bank
keep that bank urgent.
