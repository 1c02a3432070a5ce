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
            launch / retire                     APB3
                  |                               |
          +-------v--------+               +------v------+
          |  warp control  |               |  control    |
          |  CTA barriers  |               |  registers  |
          +-------+--------+               +-------------+
                  |
 fetch  +---------v---------+   per scheduler
 <----->| instruction buffer|---+------------------+
        +---------+---------+   |                  |
                  |        +----v-------+   +------v--------+
                  |        | scoreboard |   | reconvergence |
                  |        +----+-------+   | stack (RAM)   |
                  |             |           +------+--------+
        +---------v-------------v------------------v--------+
        |   warp scheduler: select (S), then issue (I)      |
        +------------------------+--------------------------+
                                 | issue
        +------------------------v--------------------------+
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
- Greedy-then-oldest selection over 48 warps one cycle ahead of issue, from
  registered state, with the issue checked again in its own cycle, so one
  warp can issue on consecutive cycles. CTA barriers, launch and retire.
- Register file of 64K 32-bit registers in 1,024-bit rows with warp-swizzled
  placement, on `fakeram7_256x32` macros in synthesis. Each bank registers
  its read and write requests itself, so every macro pin is driven from a flop
  of its own bank.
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
          |  shared passes    |<--+       +-----------^------------+
          +---------+---------+   | fills             |
                    | access      |                   |
          +---------v-------------+-------------------+------------+
          |  lookup, T1 and T2: tags, valid, reserved, pLRU, PRT   |
          +------+----------------------+-------------------+------+
                 | bank command         | reads, writes     | accepts, lanes
          +------v-------+      +-------v----------+  +-----v------------+
          | data array   |      | memory interface |  | response, W      |
          | D1, D2       |----->| FIFO of 8, fill  |  | accept FIFO,     |---> accept
          | 32 banks     | lane | buffer, write    |  | writeback records|---> writeback
          +--------------+ data | count            |  +------------------+
                                +--+-----------^---+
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
- Writeback records reserved for every load between C and T2, so a stalled
  writeback port never keeps a request from being accepted.
- A resource hold that gives a rejected warp the next free entry, waiter or
  way, which bounds its wait.
- APB3 registers with identification, counters and an error log with its
  interrupt (`sw/yws_l1_regs.h`).

The L1 is specified in `doc/l1/interface.rst` and described in
`doc/l1/microarchitecture.rst`. Its design review is `doc/l1/design_review.rst`,
its protocol models are in `doc/l1/protocol_models.rst` and its planted test
faults in `doc/l1/mutants.rst`.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
its solvers, GNU make, Python 3 and a C++ compiler. The test command is

```
make lint test elab coverage formal mutants-check
```

`make lint` runs Verilator `-Wall` and slang on both variants and on the L1,
`make test` builds and runs the unit testbenches and the top-level tests listed
in `dv/tests/tests.list` on both variants and in `dv/l1/tests/tests.list` on
the L1, and `make elab` reads each whole design with Yosys and fails on a
latch, a combinational loop or a driver conflict.
`make coverage` rebuilds every test with Verilator line, branch and user
coverage, merges the results of both variants and fails below 90 % of lines or
branches or on a cover point that is not hit (`doc/verification.rst`, section
6). `make formal` runs the SymbiYosys proofs of `dv/formal` (section 7), none
of them bounded. Coverage and proofs cover the issue engine only. `make
mutants-check` rebuilds every planted fault of `doc/mutants.rst` and
`doc/l1/mutants.rst` recorded as killed and fails if one survives. `.ci/run`
runs all of these in turn and prints the closing count.

Five targets run outside CI. `make model` runs the Murphi protocol models of
both blocks with Rumur (Debian package `rumur`). `make mutants` reruns every
planted fault and records the results in the two tables. `make synth`
synthesizes both variants and the L1 at full size (`SYNTH_TOPS` selects them)
with the OpenROAD flow on ASAP7 at 2,200 ps and times them at the slow and fast
corners, once as mapped and once after the flow's port buffering and
`repair_design`, still unplaced.

`make pnr` lays out the block unit by unit at a reduced size of 4 warps and 2
lanes, from the same `syn/config.mk` and `syn/constraints.sdc`. The whole
single variant is about 66,000 cells at that size, and routing a 60,000-cell
trial of it needed more than this machine's memory, so each unit of the single
variant is laid out as its own top, with the register file and the stack on
`fakeram7_256x32` macros. In a unit the `rst_n` port is an ordinary timed
input. Every dual unit whose parameters differ is laid out as well. The dual
collector is 111,325 cells at this size, about four times the single collector,
whose detailed routing already peaks at 8.5 GB, so it is laid out by its own
modules (allocation, units, bank arbiter, crossbar, dispatch, accept, credit
and age matrix). Its units, dispatch, crossbar and bank arbiter carry far more
port bits than their cells' perimeter holds, so their die side is set from the
pin count, and they are placed for wire length only.

`make gls` synthesizes the single variant at 4 warps and 2 lanes with the
flow's synthesis step and the same configuration (about 66,200 cells and 19
macros), without a layout run, and prints which netlist it ran. It checks in
Icarus that the netlist leaves reset from unknown values with every control
output known, then runs the `smoke` test on the RTL of that size and on the
netlist in Verilator. In the Verilator run the netlist's two flop cells use the
models in `dv/gls/cells` instead of the library's table-based models, because
Verilator 5.052 updates those tables at the clock edge in a way that lets the
next flop of a chain take the new value, so a stage is lost.
`dv/gls/tb_gls_cells.sv` checks both sets of models on flop chains first. On
the RTL of this README the netlist had 66,230 cells and 19 macros, and all four
steps passed in 12 minutes.

## Measured results

The figures below were measured by `make test`, in the top-level test `perf`
on the fixed performance workload of the specification (seed 1, a 20,000-cycle
window after 2,000 cycles of warm-up), and read from the control-register
counters.

| Figure                                   | Target       | Single | Dual          |
|------------------------------------------|--------------|--------|---------------|
| Instructions issued per cycle            | 0.85 / 1.6   | 0.862  | 1.696         |
| Instructions issued per cycle, per port  |              | 0.862  | 0.854 / 0.842 |
| Mean collection latency (cycles)         | at most 4.5  | 4.028  | 4.212         |
| Mean collector units held per scheduler  |              | 5.86   | 5.93 / 6.14   |

The bank-free minimum collection latency is 3 cycles, so the targets allow 4.5
cycles. The top-level test `collect_min` measures that minimum through the same
counters and finds exactly 3.0 for one, two and three sources.

Both variants were synthesized at full size by `make synth` on the RTL of
commit `62d0bef`, the first with the register-file banks registering their own
requests (OpenROAD flow on ASAP7, hierarchical mapping with the area script),
and timed at 2,200 ps with the port delays of `syn/constraints.sdc`. The
netlist is timed twice before placement: as mapped, and after the flow's port
buffering and `repair_design`, still without placement or wires.

| Figure                                        | Single        | Dual          |
|-----------------------------------------------|---------------|---------------|
| Cells, macros included                        | 660,068       | 1,783,816     |
| Area (um2), macros included                   | 178,173       | 290,897       |
| `fakeram7_256x32` macros                      | 265           | 268           |
| Worst setup slack, slow corner, mapped (ps)   | -1,533        | -99           |
| Total negative setup slack, mapped (ps)       | -3,213,575    | -25,565       |
| Worst setup slack, slow corner, repaired (ps) | +226          | +132          |
| Total negative setup slack, repaired (ps)     | 0             | 0             |
| Worst hold slack, fast corner (ps)            | +1.7          | -1.7          |
| Latches                                       | 0             | 0             |
| Synthesis run time (min)                      | 25            | 61            |

As mapped, the failing paths are electrical. In the single variant a bank's
write-valid register drives 137 macro address pins through one inverter, and
in the dual variant the worst path runs from the stack's event register
through unbuffered nets back to itself. The flow's buffering repairs them.
After it, the worst setup path of the single variant is the APB path from
`apb_ws_paddr_x` to `ws_apb_prdata_x` (+226 ps), and that of the dual variant
the launch-ready port path from `cta_ws_launch_x` to `ws_cta_launch_ready_x`
(+132 ps), which the specification makes combinational and which gets 40 % of
the cycle between the port delays. The hold figures are those of
the ideal clock. The register-file write data now runs from a bank flop
straight to a macro pin, which leaves 1.7 ps of hold slack in the single
variant and 1.7 ps too little in the dual variant (see the known issues). The
synthesis run times were taken with two other flows running on the machine.

`make pnr` gave the unit layouts below (4 warps, 2 lanes, 2,200 ps, slow
corner WC for setup and fast corner BC for hold). Cells are counted after
synthesis and in the final layout, without filler, tap and decap cells. The
single units were laid out with two flow threads on the RTL before the
register-file banks took over the request registers (commit `ff234af`). Of the
units that change touched, the writeback and both register files were laid
out again on commit `62d0bef` and the collector was not. The dual units were
laid out on commit `844675c`, and their RTL is unchanged since. These runs had
three flow threads each, with two other flows running. A dual
unit whose parameters differ and that has no row was not run.

| Unit                | Cells, synthesis / layout | Macros | Area (um2) | Utilization (%) | Worst setup, WC (ps) | Worst hold, BC (ps) | DRC | Unrouted | Run time (min) | Result |
|---------------------|---------------------------|--------|------------|-----------------|----------------------|---------------------|-----|----------|----------------|--------|
| Single, collector   | 28,122 / 27,889           | 0      | 4,023      | 54              | +348                 | +26                 | 0   | 0        | 97             | pass   |
| Single, ibuf        | 8,661 / 10,152            | 0      | 1,325      | 40              | +331                 | +48                 | 0   | 0        | 43             | pass   |
| Single, scoreboard  | 4,813 / 5,003             | 0      | 655        | 37              | +766                 | +39                 | 0   | 0        | 20             | pass   |
| Single, stack       | 3,784 / 4,756             | 3      | 1,662      | 22              | +505                 | +10                 | 0   | 0        | 21             | pass   |
| Single, sched       | 2,123 / 3,228             | 0      | 325        | 17              | +144                 | +40                 | 0   | 0        | 15             | pass   |
| Single, warp_ctrl   | 5,720 / 6,523             | 0      | 838        | 39              | +642                 | +42                 | 0   | 0        | 42             | pass   |
| Single, writeback   | 10,237 / 10,676           | 0      | 1,322      | 37              | +203                 | +40                 | 0   | 0        | 59             | pass   |
| Single, csr         | 2,520 / 3,015             | 0      | 373        | 40              | +240                 | +37                 | 0   | 0        | 13             | pass   |
| Single, regfile     | 2,469 / none              | 16     |            | 18              |                      | -161 at CTS         |     |          |                | fail   |
| Dual, ibuf          | 4,873 / 5,582             | 0      | 738        | 40              | +290                 | +46                 | 0   | 0        | 21             | pass   |
| Dual, scoreboard    | 3,088 / 3,261             | 0      | 406        | 38              | +793                 | +46                 | 0   | 0        | 36             | pass   |
| Dual, warp_ctrl     | 6,333 / 7,195             | 0      | 906        | 39              | +627                 | +42                 | 0   | 0        | 51             | pass   |
| Dual, regfile       | 3,049 / none              | 16     |            | 18              |                      | -243 at CTS         |     |          |                | fail   |
| Dual, oc_accept     | 537 / 582                 | 0      | 78         | 39              | +751                 | +51                 | 0   | 0        | 6              | pass   |
| Dual, oc_credit     | 48 / 64                   | 0      | 9          | 46              | +716                 | +62                 | 0   | 0        | 4              | pass   |
| Dual, age_matrix    | 933 / 1,225               | 0      | 136        | 42              | +578                 | +55                 | 0   | 0        | 7              | pass   |
| Dual, oc_units      | 26,195 / none             | 0      |            | 4               |                      |                     |     |          | 58             | stopped |

No unit has negative total setup slack. Both register files fail in clock tree
synthesis, where the hold repair stops at its buffer limit (see the known
issues), so they have no routed figure. The dual collector's units module
spent an hour in routability-driven global placement, reverting to its
snapshot over 0.3 % of tiles at its pin-dense edges, and was stopped. The pin-bound
modules have since been set to be placed for wire length only, and that
configuration has not been run.

The L1 performance tests of `make test` measure the targets of the L1
specification on its fixed workloads (seed 1), and fail below them.

| Figure                                              | Target            | Measured | Test               |
|-----------------------------------------------------|-------------------|----------|--------------------|
| Coalesced global load hits (requests per cycle)     | at least 0.95     | 1.000    | `perf_hit`         |
| Conflict-free shared loads and stores (per cycle)   | at least 0.95     | 1.000    | `perf_shared`      |
| Shared N-way conflicts, N = 1 to 32, passes         | exactly N         | N        | `perf_conflict`    |
| Load hit latency, request to writeback (cycles)     | at most 8, stated | 8        | `perf_latency`     |
| Streaming load misses, 100-cycle memory (lines per cycle) | at least 0.25 | 0.201  | `perf_miss_stream` |

The streaming-miss figure misses its target (see the known issues). The L1
has not been synthesized yet.

`.ci/run` was started on a clean clone of commit `4907bb6` with an empty home
directory, on a machine that was also running two layout flows and other
builds, and with the proofs and planted faults run beside the other steps.
It counted 298 passed and 2 failed in 52 minutes. That commit
lacks a later correction to the expected FENCE wait of `fence_writes`, and on
the README's commit the whole L1 top-level list was run again with `make`
(72 passed, 0 failed, `perf_miss_stream` known). CI now runs the proofs and
planted faults alone, after the other steps.

| Check                                             | Result                                        |
|---------------------------------------------------|-----------------------------------------------|
| `make lint`, `make elab`, both variants and L1    | 6 of 6 passed                                 |
| `make test`, engine: 11 unit and 158 top-level    | 169 passed, 0 failed                          |
| `make test`, L1: 7 unit and 73 top-level runs     | 77 passed, 1 failed (`fence_writes@2`), 2 known |
| `make formal`, SymbiYosys proofs                  | 8 of 9 proved, `stack` cut off at 540 s       |
| `make coverage`, lines                            | 100.0 % (350 of 350), target 90 %             |
| `make coverage`, branches                         | 99.4 % (344 of 346), target 90 %              |
| `make coverage`, cover points                     | 23 of 23 hit                                  |
| `make mutants-check`, planted faults              | 35 killed (29 engine, 6 L1), M31 waived       |

On the README's commit L03 and L04, killed by the request intake's unit test,
join the check as well. The `stack` proof passed alone in earlier runs and in the register-file work of
this README's change, and timed out here only beside the test builds.

## Known issues

- `make pnr` fails, and release 1.0 has not been made, because a release must
  pass `make pnr` on every unit of both variants. The register file has failed
  twice. With its ports driving the macro pins it stopped in clock tree
  synthesis with hold violations at 680 pins (single, worst -216 ps) and 672
  (dual, -359 ps). Now that each bank registers its own requests it stops at
  the same step, at the buffer limit of the hold repair, with 635 endpoints
  left (single, worst -161 ps after 2,226 buffers) and 968 (dual, -243 ps after
  2,491 buffers), at the bank's request flops. The cause is the same in both
  runs. A unit's port delays are taken from the ideal clock, while the clock
  tree of a die spread around 16 macros reaches its flops about 400 ps later.
  The next step is a port-delay budget against an estimated clock latency, on
  a virtual clock with `-source` latency, for every unit, after which every
  unit must be laid out again.
- The dual collector has been laid out only in part. Its accept, credit and
  age-matrix modules pass, and its units module was stopped after an hour in
  routability-driven global placement. Its allocation, bank arbiter, crossbar
  and dispatch modules, the dual stack, scheduler, control registers and
  writeback, and the single collector on the current RTL have not been run.
- `make synth` of the dual variant leaves -1.7 ps of hold slack at the fast
  corner with the ideal clock, on register-file write-data pins that a bank
  flop now drives directly. The single variant keeps +1.7 ps there. Layout
  repairs such paths after clock tree synthesis, but `make synth` does not.
- The L1 misses its streaming-miss target, 0.201 lines per cycle against 0.25
  (`perf_miss_stream`, first attempt). While a progress hold is active, an
  entry that frees waits for the held warp's resend before it is allocated
  again, and 3,509 of 6,011 requests are rejected resends. A hold that keeps
  only the next free entry for its warp is the likely fix.
- `perf_miss_stream` is the only L1 test listed as a known failure in
  `dv/l1/tests/tests.list`, for the reason above.
- The L1 progress hold bounds the wait of the warp that holds it. Another
  rejected warp can in principle be passed over again, as the L1
  specification states.
- The L1 has no line and branch coverage, no formal proofs and no full-size
  synthesis yet. Of its 30 planted faults, eight have been run and are killed:
  L01 and L02 by `ops_each`, L03 and L04 by the request intake's unit test
  after they survived `ops_each`, and L05 to L08 by the coalescer's unit test.
  The other 22 rows are pending. Its data array and memory interface have no unit testbench of their
  own and are tested at the top level only.
- No netlist has been placed at full size, so wire delays are not in any
  `make synth` figure, and the single variant meets 2,200 ps only after the
  flow's port buffering and `repair_design`.
- The gate-level `smoke` run uses the flop models of `dv/gls/cells` in place of
  the library's own, for the reason given above. Only the Icarus reset check
  runs on the library's flop models, because the top-level testbench does not
  compile in Icarus 13.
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
