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
``issue_back_to_back``      One warp runs independent ALU instructions with fetch answered in one cycle and must issue at least 0.9 instructions per cycle
``issue_dependent_chain``   Every instruction reads the destination of the one before, through the ALU, SFU and loads, with a one-cycle ALU
``redirect_in_select``      Jumps, uniform branches and divergent branches back to back in a loop, with fetch answered in one cycle
``launch_in_select``        Two slots retire and are relaunched twelve times while eight warps issue, launches on consecutive cycles, first fetch at least two cycles after the launch
``fault_while_selected``    Register range faults and undefined opcodes right behind runs of independent instructions, at a jump target and with writes pending
``reset_in_issue``          Reset while every port dispatches on every cycle, three times, each followed by a launch and an APB read in the first cycle after reset
``unit_reuse``              Three warps per collector unit with scarce credits, nearly every unit held, no port idle for 500 cycles
``dual_contested_unit``     Dual variant only. Scheduler 0 contests every unit and then runs alone, at most 12 units held on average by either scheduler in every 200-cycle window, and both schedulers issue in every contested window
``directed_div_*``          If and else, nesting to exactly 16, overflow at 17, 32-iteration loop, continue and break loop
``directed_exit_*``         EXIT in both arms, EXIT then work, EXIT at depth 3
``directed_fault_*``        Register range, undefined opcode, faults after the final EXIT, fault at the reconvergence PC
``directed_*_rpc``          Do-while at the end of an if with fast fetch, arm ending just before the reconvergence PC with the stack busy
``directed_barrier_*``      Exited warps, late launches, a faulting warp, a store and EXIT before another warp's load
``directed_ldst_*``         Store and load with 32 lanes rejected one lane per pass
``directed_wb_*``           Writebacks held back then released against reads on one bank
=========================== =====================================================================

Random tests use fixed seeds, random initial flop and RAM contents
(Verilator ``--x-initial unique`` with ``+verilator+rand+reset+2``) and random
valid and ready timing on every port.

5. Protocol Models
==================

Two Murphi models check the LDST replay protocol and the scoreboard pipeline
(``make model``, outside CI). They are described in
``doc/protocol_models.rst``.

6. Not Yet Run
==============

Line and branch coverage, the SymbiYosys proofs and the gate-level run of the
synthesized netlist are not yet set up, so no coverage or proof figure is
claimed.
