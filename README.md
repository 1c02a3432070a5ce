# Yucay-WS

Yucay-WS is a 48-warp, 32-lane SIMT issue engine for the streaming
multiprocessor of a compute GPU. It buffers two decoded micro-ops per warp,
tracks pending register writes in a small table per warp, handles divergence
with a 16-entry reconvergence stack per warp, schedules greedy-then-oldest,
and collects operands from a 256 KB banked register file for dispatch to the
ALU, SFU and LDST pipes. Two variants are built from one source. The
repository also holds the first companion block, the L1 data cache and shared
memory `yws_l1`, which is built and tested on its own (see below).

| Variant | Schedulers | Banks | Collector units | Dispatch ports | Top module   |
|---------|------------|-------|-----------------|----------------|--------------|
| Single  | 1          | 4     | 8               | 1              | `yws_single` |
| Dual    | 2          | 8     | 16              | 2              | `yws_dual`   |

## Block diagram

```
            launch / retire                               APB3
                  |                                         |
          +-------v--------+                         +------v------+
          |  warp control  |                         |  control    |
          |  CTA barriers  |                         |  registers  |
          +-------+--------+                         +-------------+
                  | launch
 fetch  +---------v---------+    redirect    +---------------+
 <----->| instruction buffer|<---------------| reconvergence |
        +----+---------+----+                | stack (RAM)   |
             |         | fill                +---^-------^---+
             |   +-----v------+                  |       |
             |   | scoreboard |<--- release      |       |
             |   +---^---+----+    (writeback)   |       |
             |       |   |                       |       |
        +----v-------+---v-----------------------v---+   | branch
        |  warp scheduler: select (S), issue (I)     |   | outcome
        +----------------------+---------------------+   |
                               | issue                   |
        +----------------------v-------------------------+--+
        | operand collector: units, bank arbiter, crossbar  |---> ALU / SFU / LDST
        | dispatch ports, LDST accept, branch resolver      |<--- credits, accepts
        +------------+-----------------------^--------------+
                     | read                  | read data
        +------------v-----------------------+--------------+
        | register file: 4 or 8 banks x 32 lane-sliced RAMs |
        +------------^--------------------------------------+
                     | write
        +------------+--------------------------------------+
        | writeback: write FIFOs, bank write arbitration,   |<--- ALU / SFU / LDST
        | scoreboard release                                |     writeback
        +---------------------------------------------------+
```

## Features

- Two instruction slots per warp with sequential fetch-ahead and redirect.
- Pending-write table of six entries per warp with lane counts, checked
  against three sources and one destination. No bit per physical register.
- Reconvergence stack of 16 entries per warp in RAM, with the skip and merge
  rules of the specification, EXIT while divergent and precise faults.
- Greedy-then-oldest selection over the scheduler's warps (48, or 24 per
  scheduler in the dual variant) one cycle ahead of issue, from
  registered state, with the issue checked again in its own cycle, so one
  warp can issue on consecutive cycles. CTA barriers, launch and retire.
- Register file of 64K 32-bit registers in 1,024-bit rows with warp-swizzled
  placement, on `fakeram7_256x32` macros in synthesis. Each bank registers
  its read and write requests itself, so every macro pin is driven from its
  own bank's flops, the data pins directly and the address and enable pins
  through one mux or gate.
- Operand collector with oldest-first bank arbitration, read-once of repeated
  sources, in-order dispatch per warp and credit-based registered dispatch.
- Write FIFOs where reads win a bank unless the write is urgent, release at
  the register-file write, LDST replay of rejected lanes.
- APB3 control registers with identification, fault log and performance
  counters (`sw/yws_regs.h`).

The ports, micro-op format, ordering rules and registers are specified in
`doc/interface.rst`. The units are described in `doc/microarchitecture.rst`,
the design review in `doc/design_review.rst`, the protocol models in
`doc/protocol_models.rst` and the planted test faults in `doc/mutants.rst`.

## L1 data cache and shared memory

`yws_l1` is the first companion block. It serves the memory instructions of
one streaming multiprocessor with a 32 KB write-through data cache and a 32 KB
scratchpad in one array of 32 banks, and it is built and tested without the
issue engine. Its front port speaks the issue engine's LDST protocol (credits,
one accept response per request with a reject mask, load writeback), and its
back port is a line-oriented request, fill and acknowledge interface towards an
L2 slice or a memory.

```
 request  +-------------------+  credits
 -------->|  request intake   |-------->
          |  Q, A1, A2        |<-------- window
          +---------+---------+
                    | one request at a time
          +---------v---------+  replays  +------------------------+
          |  coalescer, C     |<----------|  pending-request table |
          |  line groups,     |           |  32 entries, 64 waiters|
     +--->|  shared passes    |           +-----------^------------+
     |    +---------+---------+                       |
     |              | access, fill                    |
     |    +---------v---------------------------------+------------+
     |    |  lookup, T1 and T2: tags, valid, reserved, pLRU, PRT   |
     |    +------+--------------------+-------------------+--------+
     |           | requests           | bank command      | accepts, lanes
     |    +------v-----------+ +------v-------+   +-------v----------+
     |    | memory interface | | data array   |   | response, W      |
     +----| FIFO of 8, fill  | | D1, D2       |-->| accept FIFO,     |---> accept
  fills,  | buffer, write    | | 32 banks     |   | writeback records|---> writeback
  slots   | count            | +--------------+   +------------------+
          +--+-----------^---+              lane data
             |           |
    memory request    fill, write acknowledge
```

Features:

- Global loads and stores through a 64-set, 4-way cache of 128-byte lines with
  four 32-byte sectors, write-through and no write-allocate, allocation on a
  load miss, pseudo-LRU among unreserved ways, and a resident tag that
  reserves its own way, so a line is never held in two ways.
- LD_BYPASS for data written elsewhere, and FENCE, which waits at C for every
  earlier write to be acknowledged and then invalidates every valid line.
- Shared-memory loads and stores through a window per warp. An N-way bank
  conflict takes exactly N passes, and broadcast lanes are served together.
- A pending-request table of 32 line entries and 64 waiters, with merges,
  fills of every requested sector in one beat, one replay per cycle, and a
  store that closes an entry so that no younger load sees data fetched before
  it.
- Writeback records reserved for every load between C and T2, so a request
  that has passed C is decided and accepted while the writeback port is
  stalled. New loads and replays wait while all `RECORDS` records are taken.
- A progress hold that passes among the warps rejected for a resource in warp
  order and keeps one entry, one waiter and one way of its set for the holder,
  while other warps allocate from the rest. A warp whose rejects are all for
  resources completes within the bound of the specification, and the rejects
  that end a hold are listed under the known issues.
- APB3 registers with identification, counters and an error log with its
  interrupt (`sw/yws_l1_regs.h`).

The L1 is specified in `doc/l1/interface.rst` and described in
`doc/l1/microarchitecture.rst`. Its design review is `doc/l1/design_review.rst`,
its protocol models are in `doc/l1/protocol_models.rst`, its verification
plan, cover points and proofs in `doc/l1/verification.rst` and its planted
test faults in `doc/l1/mutants.rst`.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
its solvers, GNU make, Python 3 and a C++ compiler. The test command is

```
make lint test elab coverage formal mutants-check
```

`make lint` runs Verilator `-Wall` and slang on both variants and on the L1,
`make test` builds and runs the unit testbenches and the top-level tests listed
in `dv/tests/tests.list` on both variants and in `dv/l1/tests/tests.list` on
the L1, at 32 lanes, again at the 4 lanes of the L1 unit layouts, and a third
time at the layout sizes of the lookup and the memory interface (8 sets, 16 PRT
entries and a memory request FIFO of depth 2, at 4 lanes, read from
`syn/config.mk`), where the lookup and memory-interface unit testbenches run
as well (`make l1-reduced`). `L1_LANES`, `L1_SETS`, `L1_PRT_ENTRIES` and
`L1_MEM_DEPTH` build the L1 at other sizes. `make elab` reads each whole
design with Yosys and fails on a latch, a combinational loop or a driver
conflict.
Every simulation of `make test` is built with Verilator line, branch and
user coverage, and each run writes its own data file. `make coverage` merges
the data of the runs that passed, apart for the issue engine and the L1, and
fails for either block below 90 % of lines or branches or on a cover point
that is not hit (`doc/verification.rst`, section 6, and
`doc/l1/verification.rst`, section 5). `make formal` runs the SymbiYosys
proofs of `dv/formal`, nine of the issue engine and 19 of the L1, none of
them bounded (`doc/verification.rst`, section 7, and `doc/l1/verification.rst`,
section 6). `make mutants-check` rebuilds every planted fault of
`doc/mutants.rst` and `doc/l1/mutants.rst` recorded as killed and fails if one
survives. `.ci/run` runs lint, elaboration and the tests first, then the
coverage report, and then the planted faults beside the proofs, and prints
the closing count. It keeps a compiler cache (Debian package `ccache`) in its
build folder, so a top-level planted fault recompiles only the files of the
module it changes. Unit rows are built without coverage and do not share the
test builds' cache.

Five targets run outside CI. `make model` runs the Murphi protocol models of
both blocks with Rumur (Debian package `rumur`). `make mutants` reruns every
planted fault and records the results in the two tables. `make synth`
synthesizes both variants and the L1 at full size with the OpenROAD flow on
ASAP7 at 2,200 ps and times them at the slow and fast corners, as mapped,
after the flow's port buffering and `repair_design`, and after its hold
repair, still unplaced. Each top starts afresh and prints the commit it was
built from. A top fails on a latch, a latch or loop warning, a missing macro,
a `check_setup` finding once the synchronizer's exception is removed, or a
negative or unparsed slack after the hold repair. `make -j3 synth` runs the
three tops side by side, and a run that leaves one out (`SYNTH_TOPS`) fails.

`make pnr` lays out the block unit by unit at a reduced size of 4 warps and 2
lanes, from the same `syn/config.mk` and `syn/constraints.sdc`. The whole
single variant is about 68,000 cells at that size, and routing a 60,000-cell
trial of it needed more than this machine's memory, so each unit of the single
variant is laid out as its own top, with the register file and the stack on
`fakeram7_256x32` macros. In a unit the `rst_n` port is an ordinary timed
input, and the tops' reset synchronizer is laid out as a unit of its own.
Every dual unit whose parameters differ is laid out as well, the second
scheduler's instruction buffer among them (`ibuf_sched1`). The dual
collector is 111,325 cells at this size, about four times the single collector,
whose detailed routing already peaks at 8.5 GB, so it is laid out by its own
modules (allocation, units, bank arbiter, crossbar, dispatch, accept, credit,
age matrix, and the status module that holds its unit events, counters and
protocol errors). Its units, dispatch, crossbar and bank arbiter carry far more
port bits than their cells' perimeter holds, so their die side is set from the
pin count, and they are placed for wire length only.

The port delays of every layout are budgeted against its own clock tree. They
are taken from a virtual clock, `clk_io`, that stands for the flops of the
neighbouring blocks. Before clock tree synthesis both clocks are ideal. Once
the tree is built, and before its hold repair, `syn/pre_cts.tcl` moves every
port delay onto `clk` itself, taken at the clock pin of the flop nearest the
middle of the unit's own flops at both corners (`-reference_pin`). The
neighbouring flops are then clocked at each corner's own mid-tree delay, so
the 5 % and 30 % port delays keep their share of the cycle at WC and at BC. A
unit without flops keeps `clk_io` on the ideal clock. A layout passes with
every net routed, no router DRC violation and no negative setup or hold slack
at either corner, with a minimum and a maximum delay on every port, every
clock at 2,200 ps, no timing exception in its final constraints, and no
unconstrained endpoint, unclocked register or loop (`check_setup`). `make
pnr` passes only when every unit of the three blocks passed in that run at
the layout size, and it deletes each unit's earlier result before it starts.
The register file's macros are packed with narrow halos,
because the detailed router's memory grows with the die. The tree and routing
steps legalize their repair buffers as far as placement does
(`syn/legalize.tcl`), because a hold buffer on an input is placed at its pin
on the die edge, where macros can stand against the core edge.

`make pnr` lays out the seven L1 units as well, each as its own top of a third
flow variant, `l1`, at 4 lanes (`PNR_L1_LANES`), with the same rules. A line
keeps its 32 words at any lane count, so the memory interface and the lookup,
which hold line-wide FIFOs, the tag array and the PRT, stay above 70,000 cells
at 4 lanes. The memory interface is therefore laid out with a memory request
FIFO of depth 2 (`YWS_L1_MEM_DEPTH`), and the lookup with 8 sets and 16 PRT
entries (`YWS_L1_SETS`, `YWS_L1_PRT_ENTRIES`). The product uses
the defaults (8, 64 and 32), and `make test` simulates the layout sizes as
well.

`make gls` synthesizes the single variant at 4 warps and 2 lanes with the
flow's synthesis step and the same configuration (about 68,000 cells and 19
macros), without a layout run, and prints which netlist it ran. It checks in
Icarus that the netlist leaves reset from unknown values with every control
output known, then runs the `smoke` test on the RTL of that size and on the
netlist in Verilator. In the Verilator run the netlist's two flop cells use the
models in `dv/gls/cells` instead of the library's table-based models, because
Verilator 5.052 updates those tables at the clock edge in a way that lets the
next flop of a chain take the new value, so a stage is lost.
`dv/gls/tb_gls_cells.sv` checks both sets of models on flop chains first.
The netlist's instances are counted against the synthesis statistics, every
simulation has a time limit and its exit status is judged, and a port width
or missing pin between the testbench and the netlist fails the netlist build.
On commit `7b0d122` the netlist had 67,752 cells and 19 macros, and all four
steps passed.

For the L1, `make gls` synthesizes `yws_l1` at 2 lanes in the same way. The
L1 is reduced by its lane count alone, and its line-wide request queue, tag
array and pending-request table do not shrink with it, so
the netlist has 207,238 cells, 64 `fakeram7_256x32` macros and one
`fakeregfile_64x64` macro. It is checked in Icarus to leave reset from unknown
values with its valids, readies, credit, interrupt and APB ready and error
known and low in reset, to return its four credits and to answer an
identification read. The top-level test `ops_each` is then run on the RTL of
that size and on the netlist in Verilator, with the checkers left out of the
netlist build. `smoke` is not used, because it reads shared words that only 32
lanes write. On commit `7b0d122` all five L1 steps passed, 28 of their 31
minutes in the synthesis and the netlist's test. `make -j2 gls` runs the
engine and the L1 side by side, which took 32 minutes beside two synthesis
runs. A run that leaves a block out (`GLS_BLOCKS`) or changes a size or the
test fails.

## Measured results

Each figure below names the make target that measured it and the commit it
was measured on. The sections that follow give the detail.

| Figure                                  | Make target           | Commit                      | Result                                                      |
|-----------------------------------------|-----------------------|-----------------------------|-------------------------------------------------------------|
| Engine issue rate and latency           | `make test` (`perf`)  | `7d30b34`                   | single 0.862, dual 1.696 per cycle; latency 4.028 and 4.212 |
| L1 performance tests                    | `make test` (`perf_*`) | `7d30b34`                  | all five targets met                                        |
| Engine full-size synthesis              | `make synth`          | `7b0d122`                   | after the hold repair, no negative setup, hold, recovery or removal slack at WC or BC |
| L1 full-size synthesis                  | `make synth`          | `7b0d122`                   | after the hold repair, no negative setup, hold, recovery or removal slack at WC or BC |
| Unit layouts                            | `make pnr`            | per row of the layout tables | 27 of 28 engine units and 5 of 7 L1 units pass at WC and BC |
| Line, branch and cover-point coverage   | `make coverage`       | `7d30b34`                   | engine 100.0 / 99.7 %, L1 98.8 / 98.8 %, every point hit    |
| Proofs                                  | `make formal`         | `7d30b34`                   | 28 of 28, none bounded                                      |
| Gate-level runs                         | `make gls`            | `7b0d122`                   | engine 4 of 4 steps, L1 5 of 5 steps                        |
| Planted faults                          | `make mutants-check`  | `7d30b34`                   | 58 of 58 recorded kills                                     |

The figures below were measured by `make test`, in the top-level test `perf`
on the fixed performance workload of the specification (seed 1, a 20,000-cycle
window after 2,000 cycles of warm-up), and read from the control-register
counters, on commit `7d30b34`.

| Figure                                   | Target       | Single | Dual          |
|------------------------------------------|--------------|--------|---------------|
| Instructions issued per cycle            | 0.85 / 1.6   | 0.862  | 1.696         |
| Instructions issued per cycle, per port  |              | 0.862  | 0.854 / 0.842 |
| Mean collection latency (cycles)         | at most 4.5  | 4.028  | 4.212         |
| Mean collector units held per scheduler  |              | 5.86   | 5.93 / 6.14   |

The bank-free minimum collection latency is 3 cycles, so the targets allow 4.5
cycles. The top-level test `collect_min` measures that minimum through the same
counters and finds exactly 3.0 for one, two and three sources.

Both variants and the L1 were synthesized at full size and timed by `make
-j3 synth` (OpenROAD flow on ASAP7, hierarchical mapping with the area script)
on commit `7b0d122`, at 2,200 ps with the port delays of
`syn/constraints.sdc`. The netlist is timed three times before placement, at
the slow corner WC and the fast corner BC, for setup and hold: as mapped,
after the flow's port buffering and its pre-placement `repair_design`, which
builds buffer trees on high-fanout nets by gain, and after the flow's hold
repair. The clock is ideal and there are no wires. The paths from the reset
synchronizer are left out as mapped, because its output is then one
unbuffered net, and are timed after the repair, recovery and removal
included. The verdict is taken on the netlist after the hold repair.

| Figure                                              | Single             | Dual               | L1                 |
|-----------------------------------------------------|--------------------|--------------------|--------------------|
| Cells, macros included                              | 660,046            | 1,785,615          | 522,001            |
| Area (um2), macros included                         | 178,203            | 291,094            | 87,654             |
| `fakeram7_256x32` macros, `fakeregfile_64x64` tiles | 265, 0             | 268, 0             | 64, 4              |
| Latches                                             | 0                  | 0                  | 0                  |
| Setup WC, mapped (ps)                               | -1,533.1           | -99.1              | +392.3             |
| Hold BC, mapped (ps)                                | +1.7               | -1.7               | -1.7               |
| Setup WC, repaired (ps)                             | +254.6             | +248.0             | +303.4             |
| Setup BC, repaired (ps)                             | +596.2             | +636.0             | +600.5             |
| Hold WC, repaired (ps)                              | +71.4              | +71.4              | +71.9              |
| Hold BC, repaired (ps)                              | +12.3              | +12.0              | +10.8              |
| Setup WC, BC after the hold repair (ps)             | +254.6, +596.2     | +248.0, +636.0     | +303.4, +600.5     |
| Hold WC, BC after the hold repair (ps)              | +71.4, +12.3       | +71.4, +12.0       | +71.9, +10.8       |
| Reset recovery WC, BC (ps)                          | +1,939.3, +2,067.7 | +1,941.6, +2,069.3 | +1,933.9, +2,065.2 |
| Reset removal WC, BC (ps)                           | +171.3, +84.3      | +170.5, +83.6      | +176.0, +86.5      |
| Reset data paths, setup WC, BC (ps)                 | +405.3, +1,241.9   | +411.0, +1,319.5   | +969.4, +1,262.4   |
| Reset data paths, hold WC, BC (ps)                  | +71.9, +33.1       | +71.9, +33.1       | +71.9, +33.1       |
| Verdict                                             | pass               | pass               | pass               |
| Synthesis, timing run time (min)                    | 37, 10             | 71, 23             | 24, 6              |

As mapped, the failing paths are electrical. In the single variant a bank's
write-valid register drives 137 macro address pins through one inverter, and
the flow's buffering repairs it. After the repair, the worst setup path of the
single variant runs from the instruction buffer's head slot to the warp
control's end-PC registers (+254.6 ps at WC), and that of the L1 is its APB
read path from the address to `l1_apb_prdata_x` (+303 ps). The worst hold
paths of both end on write-data pins of a register-file macro or an L1
waiter-record tile that a flop drives directly. The synchronized reset reaches
the flops through a tree of gain buffers, and its worst recovery path, five
cells long, takes 268 ps of the cycle in the single variant and 273 ps in the
L1.

In the dual variant the worst path as mapped runs from the stack's event
register through unbuffered nets back to itself, and as mapped
register-file write-data pins miss hold by up to 1.7 ps (-12,165.8 ps in
total). After the repair the worst setup path runs from a collector unit's
valid flag to its row register in the collector's units module (+248.0 ps at
WC), and the write-data pins keep +12.0 ps of hold at BC, so the hold repair
has nothing left to do. The three tops ran side by side, beside `make -j2 gls`
and `.ci/run`.

`make pnr` gave the unit layouts below (4 warps, 2 lanes, 2,200 ps). Each
layout is timed for setup and hold at the slow corner WC and the fast corner
BC. Cells are counted after synthesis and in the final layout, without
filler, tap and decap cells. Each row names the commit it was laid out on,
and the engine RTL of every row is that of this README. At `67e7a8b` the
reference pin was the flop nearest the middle of the clock latency report's
range, which sits at the early end of each corner's flops, and from
`986bc2b` on it is taken from the flops' own arrivals, as described above.
From `a5e5f51` on, the tree and routing steps legalize with the placement
step's reach, and from `b1f5321` on the dual units module and the L1 lookup
have their pins on two layers in each direction. The rows were run two to
five flows at a time beside other builds. The clock period, the wider check
for timing exceptions and the `check_setup` findings have judged the rows of
`83a4343` and later, and the L1 lookup's row, and not the older rows, which
were not run again.

| Unit                | Commit  | Cells, synthesis / layout | Macros | Area (um2) | Utilization (%) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | DRC | Unrouted | Run time (min) | Result     |
|---------------------|---------|---------------------------|--------|------------|-----------------|---------------|---------------|--------------|--------------|-----|----------|----------------|------------|
| Single, reset_sync  | 890b320 | 5 / 12                    | 0      | 3          | 8               | +1,391.2      | +1,472.9      | +73.6        | +33.8        | 0   | 0        | 14             | pass       |
| Single, collector   | 890b320 | 27,752 / 26,377           | 0      | 3,910      | 53              | +324.9        | +623.6        | +60.5        | +26.2        | 0   | 0        | 97             | pass       |
| Single, ibuf        | 986bc2b | 8,661 / 9,931             | 0      | 1,309      | 40              | +329.2        | +637.8        | +103.1       | +47.6        | 0   | 0        | 21             | pass       |
| Single, scoreboard  | 986bc2b | 4,813 / 5,000             | 0      | 654        | 37              | +616.0        | +1,111.7      | +89.9        | +39.4        | 0   | 0        | 10             | pass       |
| Single, stack       | 986bc2b | 3,784 / 4,254             | 3      | 1,625      | 21              | +508.1        | +703.2        | +70.5        | +9.1         | 0   | 0        | 13             | pass       |
| Single, sched       | 986bc2b | 2,123 / 3,228             | 0      | 325        | 17              | +143.8        | +530.5        | +88.5        | +40.0        | 0   | 0        | 10             | pass       |
| Single, warp_ctrl   | 986bc2b | 5,720 / 6,514             | 0      | 837        | 39              | +656.0        | +766.1        | +93.9        | +42.0        | 0   | 0        | 16             | pass       |
| Single, writeback   | 986bc2b | 10,237 / 10,378           | 0      | 1,300      | 37              | +357.3        | +646.5        | +90.6        | +40.7        | 0   | 0        | 21             | pass       |
| Single, csr         | 67e7a8b | 2,520 / 2,963             | 0      | 369        | 39              | +241.6        | +590.3        | +82.1        | +37.2        | 0   | 0        | 10             | pass       |
| Single, regfile     | 986bc2b | 2,469 / 3,323             | 16     | 6,048      | 46              | +1,077.5      | +1,216.3      | +70.2        | +2.7         | 0   | 0        | 13             | pass       |
| Dual, ibuf          | 986bc2b | 4,873 / 5,580             | 0      | 737        | 40              | +292.1        | +621.3        | +100.3       | +46.1        | 0   | 0        | 11             | pass       |
| Dual, ibuf_sched1   | be93427 | 4,804 / 5,517             | 0      | 730        | 40              | +213.1        | +567.2        | +95.0        | +41.6        | 0   | 0        | 63             | pass       |
| Dual, scoreboard    | 67e7a8b | 3,088 / 3,261             | 0      | 406        | 38              | +662.9        | +1,156.1      | +102.6       | +46.4        | 0   | 0        | 11             | pass       |
| Dual, stack         | 986bc2b | 3,054 / 3,375             | 3      | 1,521      | 21              | +603.3        | +733.7        | +88.4        | +35.9        | 0   | 0        | 14             | pass       |
| Dual, sched         | 67e7a8b | 1,322 / 1,787             | 0      | 176        | 16              | +234.7        | +581.1        | +100.2       | +43.8        | 0   | 0        | 8              | pass       |
| Dual, warp_ctrl     | 986bc2b | 6,333 / 7,188             | 0      | 906        | 39              | +534.3        | +761.9        | +91.8        | +42.2        | 0   | 0        | 14             | pass       |
| Dual, writeback     | 67e7a8b | 23,280 / 23,124           | 0      | 2,889      | 36              | +26.3         | +577.4        | +81.7        | +37.1        | 0   | 0        | 48             | pass       |
| Dual, csr           | 986bc2b | 2,996 / 3,494             | 0      | 437        | 39              | +97.7         | +540.6        | +81.3        | +37.0        | 0   | 0        | 11             | pass       |
| Dual, regfile       | 986bc2b | 3,049 / 5,130             | 16     | 6,285      | 47              | +1,066.0      | +1,263.1      | +62.3        | +3.8         | 0   | 0        | 19             | pass       |
| Dual, oc_alloc      | 67e7a8b | 973 / 1,331               | 0      | 132        | 45              | +227.1        | +582.2        | +115.9       | +51.9        | 0   | 0        | 4              | pass       |
| Dual, oc_units      | b1f5321 | 26,195 / none             | 0      |            |                 |               |               |              |              |     |          |                | unfinished |
| Dual, oc_bank_arb   | 83a4343 | 14,403 / 15,173           | 0      | 1,490      | 34              | +15.7         | +467.6        | +345.4       | +276.7       | 0   | 0        | 69             | pass       |
| Dual, oc_xbar       | 18726e4 | 54,400 / 52,892           | 0      | 4,872      | 31              | +342.8        | +574.0        | +372.1       | +291.3       | 0   | 0        | 66             | pass       |
| Dual, oc_dispatch   | 18726e4 | 8,501 / 14,405            | 0      | 1,489      | 30              | +49.4         | +477.4        | +100.2       | +49.8        | 0   | 0        | 36             | pass       |
| Dual, oc_accept     | 986bc2b | 537 / 582                 | 0      | 78         | 39              | +750.6        | +823.4        | +105.0       | +50.9        | 0   | 0        | 4              | pass       |
| Dual, oc_credit     | 67e7a8b | 48 / 64                   | 0      | 9          | 46              | +716.3        | +802.9        | +106.7       | +62.0        | 0   | 0        | 3              | pass       |
| Dual, age_matrix    | 67e7a8b | 933 / 1,225               | 0      | 136        | 42              | +577.7        | +745.0        | +112.6       | +54.5        | 0   | 0        | 5              | pass       |
| Dual, oc_status     | 890b320 | 721 / 1,172               | 0      | 108        | 54              | +319.6        | +617.6        | +101.7       | +46.0        | 0   | 0        | 7              | pass       |

The single register file's worst BC hold slack (+2.7 ps) is on write-data
pins of a macro that a bank flop drives directly. The dual register file is
repaired with a hold margin of 15 ps at the tree and after global routing
(`syn/config.mk`), and keeps +3.8 ps there. Without the margin it missed hold
by 9.7 ps at BC.

The dual crossbar and bank arbiter have no flops, so every path of theirs
runs from port to port in the 40 % of the cycle that the two port delays
leave, on the ideal `clk_io`. The bank arbiter offers each bank every unit
that has a pending source on it and runs the age check on those bits, while
the lowest source of each unit and bank is picked beside it. Its worst path
runs from the pending reads through the age check to the register-file read
rows, with +15.7 ps left at WC. When the age check waited for the choice of
source and the per-source grants, the arbiter missed setup by 80.6 ps.

The dual units and dispatch modules have their cells packed in a core in the
middle of the die (120 um and 70 um, `syn/config.mk`). Spread over the whole
die, the dispatch module missed setup by 68.3 ps at WC and hold by 56.6 ps at
BC, and with the 70 um core it passes. The units module's pins are placed on
two layers in each direction, which brings its die from the 330 um that one
layer needs down to 180 um. On the 330 um die the repair after global routing
did not finish in four hours, and on the 180 um die it took under a minute.

The run times of the crossbar and the L1 memory interface include detailed
routing runs that were stopped for memory and restarted from global routing.

`make pnr` gave the L1 unit layouts below, at 4 lanes and with the same
rules, budget and corners, each on the L1 RTL of this README. The lookup has
its pins on two layers in each direction on a die of 35 %. The data array's
macros are placed in a fixed array in the middle of its core
(`syn/l1_data_macros.tcl`), with its pins on the top and bottom edges.

| Unit                | Commit  | Cells, synthesis / layout | Macros | Area (um2) | Utilization (%) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | DRC | Unrouted | Run time (min) | Result     |
|---------------------|---------|---------------------------|--------|------------|-----------------|---------------|---------------|--------------|--------------|-----|----------|----------------|------------|
| L1, csr             | 986bc2b | 9,801 / 11,011            | 0      | 1,320      | 38              | +77.3         | +519.1        | +98.3        | +44.5        | 0   | 0        | 24             | pass       |
| L1, resp            | 986bc2b | 7,718 / 7,802             | 0      | 1,153      | 37              | +415.5        | +1,039.9      | +85.7        | +37.6        | 0   | 0        | 19             | pass       |
| L1, req             | 986bc2b | 17,421 / 16,833           | 0      | 2,328      | 38              | +831.2        | +1,211.0      | +88.3        | +39.6        | 0   | 0        | 29             | pass       |
| L1, coalesce        | 986bc2b | 18,420 / 19,949           | 0      | 2,797      | 19              | +156.2        | +546.2        | +76.1        | +33.7        | 0   | 0        | 51             | pass       |
| L1, lookup          | e3050e6 | 37,191 / 42,157           | 1      | 6,312      | 39              | +440.6        | +1,044.7      | +18.4        | -2.7         | 0   | 0        | 117            | fail       |
| L1, data            | ab76335 | 16,665 / none             | 64     |            |                 |               |               |              |              |     |          |                | unfinished |
| L1, mem             | 18726e4 | 27,658 / 26,696           | 0      | 3,577      | 18              | +602.3        | +754.5        | +101.7       | +51.2        | 0   | 0        | 38             | pass       |

The lookup misses hold at BC by 2.7 ps (total -8.8 ps) at six write-data
pins of a waiter-record tile that flops drive directly. It met hold after
global routing and lost it in detailed routing, as the dual register file did
before its hold margin. It is therefore repaired with a hold margin of 25 ps
at the tree and after global routing (`syn/config.mk`), which inserted 12
hold buffers. Without the margin it missed hold by 8.9 ps.

The data array needed no hold buffers at the tree with its macro array, and
passed global routing with no overflow, with +341.7 ps of setup and +59.7 ps
of hold after the repair that follows it, the worse corner of each. Its detailed routing was stopped twice when this
machine's memory ran short beside another layout, the second time at 15.6 GB
and 80 % of its first pass.

The L1 performance tests of `make test` measure the targets of the L1
specification on its fixed workloads (seed 1), and fail below them.

| Figure                                              | Target            | Measured | Test               |
|-----------------------------------------------------|-------------------|----------|--------------------|
| Coalesced global load hits (requests per cycle)     | at least 0.95     | 1.000    | `perf_hit`         |
| Conflict-free shared loads and stores (per cycle)   | at least 0.95     | 1.000    | `perf_shared`      |
| Shared N-way conflicts, N = 1 to 32, passes         | exactly N         | N        | `perf_conflict`    |
| Load hit latency, request to writeback (cycles)     | exactly 8         | 8        | `perf_latency`     |
| Streaming load misses, 100-cycle memory (lines per cycle) | at least 0.25 | 0.279  | `perf_miss_stream` |

These figures were measured on commit `7d30b34`. The streaming-miss figure was
0.201 before the fill wait limit was cut from 4 to 2 cycles. With every cycle
taken by a rejected all-bank load resent at once, each fill waited the full
limit and was then written alone.

`.ci/run` was run on a clean clone of commit `7d30b34` with an empty home
directory, held to 5 of the machine's 8 cores and beside the dual variant's
full-size synthesis. It took 39 minutes (lint, elaboration and tests 16,
coverage under 1, planted faults beside the proofs 22) and closed with 624
passed and 0 failed. Later commits change documents only.

| Check                                             | Result on `7d30b34`                           |
|---------------------------------------------------|-----------------------------------------------|
| `make lint`, `make elab`, both variants and L1    | 6 of 6 passed                                 |
| `make test`, engine and L1 unit and top-level runs | 526 passed, 0 failed                         |
| `make coverage`, engine                           | lines 100.0 % (352 of 352), branches 99.7 % (345 of 346), 23 of 23 cover points |
| `make coverage`, L1                               | lines 98.8 % (248 of 251), branches 98.8 % (334 of 338), 94 of 94 cover points |
| `make formal`, 9 engine and 19 L1 proofs          | 28 passed, 0 failed, none bounded             |
| `make mutants-check`, 29 engine and 29 L1 rows    | 58 killed                                     |

The L1 top-level runs are the list at 32 lanes, at 4 lanes and at the layout
sizes, and the 12 unit runs are the ten L1 unit testbenches and the lookup and
memory-interface testbenches at the layout sizes.

## Known issues

- `make pnr` fails, because every unit of both variants and of the L1 must
  pass it. On the layouts of the tables above, 27 of 28 engine units and
  5 of 7 L1 units pass.
  - The L1 lookup misses hold by 2.7 ps at BC (total -8.8 ps) at six
    write-data pins of a waiter-record tile, which lost more than its 25 ps
    hold margin between global and detailed routing. It missed by 8.9 ps
    without the margin. A wider margin has not been run. On its earlier 195 um
    die, with pins on one layer, three runs of its detailed routing were
    stopped for memory, the last at 19.4 GB.
  - The L1 data array has no finished layout here. On its first two attempts
    its macros stood in rows against the core edge, and the 2,856 hold buffers
    on its write-data inputs, placed at the pins on that edge, left global
    routing with 300 overflowed edges. With its macros in a fixed array
    (`ab76335`) it passes global routing with +341.7 ps of setup and +59.7 ps
    of hold. Its detailed routing reached 15.6 GB at 80 % of its first pass,
    and both runs of it were stopped for memory beside another layout.
  - The dual collector's units module has no finished layout here. On its
    180 um die with pins on two layers (`b1f5321`) it passes global routing
    with +502.1 ps of setup at WC and +23.2 ps of hold at BC. Its detailed
    routing, stopped once for memory beside the lookup's, was run again and
    ended its third pass with 1,710 violations after 92 minutes, where it was
    stopped, and it has not been run again. On its earlier 330 um die it failed
    clock tree synthesis (worst hold -28 ps at the repair's buffer limit), and
    with the 120 um core in that die the repair after global routing did not
    finish in four hours.
- The tops' own logic is in no layout. It renames warp numbers between the
  schedulers and the shared units and, in the dual variant, picks each
  release and launch for its scheduler by the low bit of the warp number.
- A net that is partly routed, with some wire but an open, is not counted as
  unrouted by `make pnr`, which counts the nets without any wire. Whether the
  router's violation count includes such an open has not been checked.
- The macro libraries (`fakeram7_256x32` and, in the L1, `fakeregfile_64x64`)
  are characterized at one typical condition only (0.7 V, 25 C), and `make
  synth` and the final timing of `make pnr` read the same file for both
  corners. OpenSTA warns that the library already exists (STA-1140) and keeps
  a second library of that name for BC. A netlist of one `fakeram7_256x32`
  timed that way gave a library hold time of 0.05 ns at WC and at BC. Macro
  pins are therefore timed with the same figures at both corners, and the
  worst BC hold slacks that end on macro write-data pins do not stand for a
  fast-corner macro.
- No design-rule check covers the layout after filler insertion, so `make
  pnr` judges DRC by the router's count before it. The flow's KLayout deck
  for ASAP7 (its `drc` target) was run on the `make pnr` layouts of the dual
  credit and accept modules of commit `b1f5321`. No violation involved a
  filler cell. The deck flags violations inside library cells and power-grid
  via cells, which it flags on the same cells alone too, and 2 and 24 in the
  units' own routing, at via landings next to cell pins (M1, V1) and at an M4
  overlap of 1 nm, which the ASAP7 technology LEF does not ask of the router.
  On the single stack the deck ran out of this machine's time and memory
  (26 minutes and 8.9 GB without finishing), so it is not part of `make
  pnr`.
- Output port checks take the reference pin's late arrival as the capture
  edge for setup and its early arrival for hold, which is in the outputs'
  favour by that pin's own spread of early and late arrival (6.7 ps at WC
  and 3.0 ps at BC on the dual accept module). Input checks take the other
  side. The port delays are not reduced by it.
- The L1's per-warp progress bound is loose. Every waiting warp may hold for
  up to `HOLD_LIMIT` cycles before a given warp's turn, so the specification
  bounds a warp whose rejected lanes lie in one line at 49,248 cycles, and
  `k` times that for `k` lines. The longest waits measured were 1,710 cycles
  for 19 lines (`progress_flood`) and 1,018 cycles for one line
  (`progress_rotation`).
- The L1 pipeline protocol model (`make model`, outside CI) fails the
  specification's acceptance bound for a holder in two of its
  configurations. A holder's resend that is rejected with `REJECT_CLOSED`
  (a bypass load of another warp closed a new entry for its line) or
  `REJECT_COMPLETE` (its entry completed) is not a resource reject, so the
  hold ends and the warp stops waiting, and it was accepted after 17 cycles
  where the bound gives 16 (`latency`), or not within the bound at all with
  one waiter record (`one_waiter`). The specification keeps its bound, and
  the fix, keeping the hold through those rejects or counting the wait again
  after them, has not been made. The same rejects can send a warp behind
  every other waiting warp again, so no starvation bound is shown for a warp
  that meets them.
- The pipeline model checks the hold's turn order at three warps only untimed
  and with one waiter record, and the acceptance bounds only at read latencies
  of 1 and 2 with every resend one cycle after its reject. Four or more warps
  are not modelled, and the model picks the next holder when the hold starts,
  where the tag unit searches one cycle earlier.
- The L1 memory interface and lookup are laid out at a reduced size, the
  memory interface with a request FIFO of depth 2 and the lookup with 8 sets
  and 16 PRT entries (27,658 and 37,191 cells after synthesis at 4 lanes).
  With the product's sizes they are 76,788 and 78,413 cells at 4 lanes, more
  than this machine lays out beside other runs. Their layout timing and area
  do not stand for the full-size units.
- The L1's PRT list proof at 16 and 32 entries is split into four tasks
  (one waiter, one pair of waiters, one entry, the whole unit), each taking
  the others' properties as given only from the previous cycle. That they
  make up one induction together is argued in the L1 verification plan
  (section 6.1.1), not checked by a tool. The tag unit, the memory interface
  and the response unit are proved at full size apart from the lane count.
- A replay matching one writeback record rests on the rule that a load
  reuses a tag only after the earlier accept response has been taken, an
  empty load included. The block has no hardware check of its requester for
  it. The top-level checker `yws_l1_chk` flags a break at the request port in
  simulation, as it does for the other input rules of the specification.
- Between two progress holds nothing is kept for any warp for up to two
  cycles, so the entry kept for a holder whose hold runs out can be taken by
  any warp, not only the next in turn. The specification's wording allows
  this. `hold_expire` keeps the other warps quiet while the hold passes, so it
  does not check which warp takes the entry in that gap.
- The specification does not state how many requests can be inside the L1
  once their credits have returned. Up to 14 were seen (`accept_stall_full`).
- All 30 L1 planted faults have been run. 29 are killed, and L28 survives
  and is waived with an equivalence proof (`doc/l1/mutants.rst`).
- The L1 top-level list runs at 32 and 4 lanes and at the layout sizes in
  `make test`, and passed at 2 lanes too when run by hand (107 of 107 runs at
  each). Below 32 lanes the conflict sweeps stop at the lane count, and away
  from the default sizes the performance tests report their figures without
  targets. At the layout sizes `perf_hit` measured 0.500 and
  `perf_miss_stream` 0.140, because every global access holds a memory
  request slot and two slots give one access every other cycle. For the same
  reason `fill_pair_force` does not fill the fill buffer there, and says so
  instead of failing. The layout-size runs are not merged into coverage. The
  memory-interface testbench runs with 16 PRT entries at the layout sizes,
  where that unit's own layout keeps 32. The L1 gate-level run still uses
  `ops_each`.
- The specification gives the limit of unacknowledged writes, 1,015, for the
  default memory FIFO depth only. No memory request slot is given while more
  than 1,023 less `MEM_DEPTH` writes are unacknowledged, so at most 1,023 are
  ever unacknowledged. The memory interface's layout build, with a FIFO of
  depth 2, gives no slot above 1,021, and the tests follow that rule.
- No netlist has been placed at full size, so wire delays are not in any
  `make synth` figure, and neither variant meets 2,200 ps as mapped (-1,533.1
  ps in the single variant and -99.1 ps in the dual at WC). Both meet it only
  after the flow's port buffering and `repair_design`. The synchronized reset is timed
  there through the buffer tree that `repair_design` builds before
  placement, and no top is laid out, so its recovery and removal have not
  been timed on a placed tree with wires.
- `.ci/run` has been timed beside other long runs only. Its last two runs
  took 39 minutes on 5 of the machine's 8 cores, and an earlier one 64
  minutes, above the 45 minutes it is kept to.
- The gate-level `smoke` run uses the flop models of `dv/gls/cells` in place of
  the library's own, for the reason given above. Only the Icarus reset check
  runs on the library's flop models, because the top-level testbench does not
  compile in Icarus 13.
- The dual variant has no gate-level run in `make gls`, which synthesizes
  the single variant only (`GLS_VARIANTS`).
- The single variant's rate (0.862) is within 0.012 of its target, and the dual
  variant's mean collection latency (4.212 cycles) within 0.29 cycles of its
  limit.
- Most proofs run at 2 warps and the collector proofs at 2 units, so the
  registered unit counts are proved only over that range, and their update
  when one scheduler frees two units and allocates a third in one cycle is
  checked in simulation only. The collector's read-wait bound leaves out
  cycles in which the bank holds an urgent write, because writeback pipes that
  keep refilling FIFOs aimed at one bank keep it urgent. How long a read can
  wait behind urgent writes is not proved.
- A redirect toggles a one-bit fetch epoch. This is enough only because a warp
  cannot be redirected again before every older response has returned, which
  the instruction-buffer checker asserts (`a_restart_no_stale`).
- The reference model assumes that programs using shared memory are free of
  races between warps, which holds for every test program here. The L1 model
  makes the same assumption for global and shared memory, and assumes that
  only the block writes the memory behind it.
- `perf` runs on seed 1 only, because the specification measures its workload
  on fixed seeds, and every other directed test runs on seeds 1 and 2. The
  stack and scoreboard unit testbenches run with one scheduler only, the
  scoreboard with the single variant's four release ports.
