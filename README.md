# Yucay-WS

Yucay-WS is a 48-warp, 32-lane SIMT issue engine for the streaming
multiprocessor of a compute GPU. It buffers two decoded micro-ops per warp,
tracks pending register writes in a small table per warp, handles divergence
with a 16-entry reconvergence stack per warp, schedules greedy-then-oldest,
and collects operands from a 256 KB banked register file for dispatch to the
ALU, SFU and LDST pipes. Two variants are built from one source.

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
  placement, on `fakeram7_256x32` macros in synthesis, whose macro pins are
  driven from registers.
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

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
its solvers, GNU make, Python 3 and a C++ compiler. The test command is

```
make lint test elab coverage formal mutants-check
```

`make lint` runs Verilator `-Wall` and slang on both variants, `make test`
builds and runs the unit testbenches and the top-level tests listed in
`dv/tests/tests.list` on both variants, and `make elab` reads the whole design
with Yosys and fails on a latch, a combinational loop or a driver conflict.
`make coverage` rebuilds every test with Verilator line, branch and user
coverage, merges the results of both variants and fails below 90 % of lines or
branches or on a cover point that is not hit (`doc/verification.rst`, section
6). `make formal` runs the SymbiYosys proofs of `dv/formal` (section 7).
`make mutants-check` rebuilds every planted fault of `doc/mutants.rst`
recorded as killed and fails if one survives. `.ci/run` runs all of these and
prints the closing count.

Five targets run outside CI. `make model` runs the Murphi protocol models with
Rumur (Debian package `rumur`). `make mutants` reruns every planted fault and
records the results in `doc/mutants.rst`. `make synth` synthesizes both
variants at full size with the OpenROAD flow on ASAP7 at 2,200 ps and times
them at the slow and fast corners, once as mapped and once after the flow's
port buffering and `repair_design`, still unplaced. `make pnr` runs the stock
flow to a routed layout at a reduced size (4 warps, 2 lanes, single variant),
and `make gls` runs the synthesized netlist of that size from unknown initial
values in Icarus and through the `smoke` test in Verilator.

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

Both variants were synthesized at full size by `make synth` (OpenROAD flow on
ASAP7, hierarchical mapping with the area script, the configuration that
`make pnr` also uses) and timed at 2,200 ps with the port delays of
`syn/constraints.sdc`. The netlist is timed twice before placement: as mapped,
and after the flow's port buffering and `repair_design`, still without
placement or wires. The single variant was run on the RTL of this README. The
dual variant was run on the RTL before three later changes (the spare-unit
hint, the decoded launch ready and the removal of the dual offer's tie rule),
which touch only a few gates of the allocation offer and the launch port.

| Figure                                      | Single        | Dual          |
|---------------------------------------------|---------------|---------------|
| Cells, macros included                      | 635,826       | 1,732,522     |
| Area (um2), macros included                 | 174,535       | 283,291       |
| `fakeram7_256x32` macros                    | 265           | 268           |
| Worst setup slack, slow corner, mapped (ps) | -2,086        | -402          |
| Total negative setup slack, mapped (ps)     | -8,833,496    | -345,823      |
| Worst setup slack, slow corner, repaired (ps) | +137        | -402          |
| Total negative setup slack, repaired (ps)   | 0             | -318,215      |
| Worst hold slack, fast corner, mapped (ps)  | +24           | +13           |
| Latches                                     | 0             | 0             |
| Synthesis run time (min)                    | 14            | 34            |

As mapped, the worst paths of the single variant are single gates that drive
a whole bank's macro address pins (a write-valid register through one inverter
to 130 loads, and one NAND2 to 64 macro pins). These are electrical, and they
are what the flow's buffering repairs. After the port buffers are inserted and
10 gates are resized, the single variant has no negative setup slack at the
slow corner (worst +137 ps, at the register-file macro address pins), and its
worst hold slack at the fast corner stays +24 ps. In the dual variant the
failing paths after repair run from the collector units' occupancy through
the held-unit counts and the dual offer rule into the scheduler's issue stage
and on to the allocated unit's row registers, a logic path of about 2.6 ns.

`.ci/run` gave the figures below on commit `a110624`, which differs from this
README's RTL only in the unit count of the collector's offer and counters and
in the mutant waiver. That run counted 140 passed and 1 failed, the failure
being mutant M31, which changes no output and has been waived since
(`doc/mutants.rst`, section 3.2).

| Check                                          | Result                                   |
|------------------------------------------------|------------------------------------------|
| `make lint`, `make elab`, both variants        | 4 of 4 passed                            |
| `make test`, 9 unit and 87 top-level runs      | 96 passed, 0 failed                      |
| `make coverage`, lines                         | 100.0 % (346 of 346), target 90 %        |
| `make coverage`, branches                      | 99.4 % (338 of 340), target 90 %         |
| `make coverage`, cover points                  | 23 of 23 hit                             |
| `make formal`, SymbiYosys proofs               | 8 of 8 proved (3 bounded, depths 10 to 20) |
| `make mutants-check`, planted faults           | 29 killed, M31 waived                    |

## Known issues

- The 2,200 ps clock is met by the single variant only after the flow's port
  buffering and `repair_design` (worst setup slack +137 ps), and as mapped it
  misses by 2,086 ps at unbuffered high-fanout nets. The dual variant misses by
  402 ps even after that repair (total -318,215 ps), on the path from collector
  occupancy through the held-unit counts and the offer rule into the issue
  stage and the allocated unit's row registers. Two attempts were made: the
  split of selection and issue with registered register-file, launch, fetch
  response and barrier inputs, and then the decoded launch ready with the
  buffered timing step in `make synth`. The figures are in the synthesis table
  above. The next RTL step is to keep the held counts, or the offer itself, in
  registers updated from the previous cycle's allocations and frees. No netlist
  has been placed at full size, so wire delays are not in any figure.
- `make pnr` has been run only on the RTL before the two-stage issue, as a
  trial of the flow at 4 warps and 2 lanes (60,166 cells, 19 macros). It was
  placed (worst setup slack -55 ps at the slow corner after placement) and its
  clock tree built, and detailed routing was stopped by the machine's memory
  limit (18.8 GB at 20 % of the first pass), so there is no routed figure. A
  smaller configuration or a unit-by-unit layout is needed here.
- `make gls` fails on the current RTL. On its reduced build (4 warps, 2 lanes)
  the synthesized netlist leaves reset from unknown values in Icarus with every
  control output known, and the RTL `smoke` test at that size passes, but the
  netlist `smoke` run in Verilator stops at cycle 66,500 with a wrong operand
  (warp 1, PC 20003, source 0 reads 0 where the model expects 1). The cause has
  not been found. A race between
  the RAM model and the flop models in a zero-delay run, now that the macro
  pins are driven straight from flops, is suspected and not shown. On the RTL
  before the two-stage issue the same target passed.
- The single variant's rate (0.862) is within 0.012 of its target, and the dual
  variant's mean collection latency (4.212 cycles) within 0.29 cycles of its
  limit.
- Three proofs are bounded (scoreboard issue at depth 10, writeback at 20,
  collector at 12), most proofs run at 2 warps, and the collector's read-wait
  bound leaves out cycles in which the bank holds an urgent write, because
  writeback pipes that keep refilling FIFOs aimed at one bank keep it urgent.
  How long a read can wait behind urgent writes is not proved.
- A redirect toggles a one-bit fetch epoch. This is enough only because a warp
  cannot be redirected again before every older response has returned, which
  the instruction-buffer checker asserts (`a_restart_no_stale`).
- The reference model assumes that programs using shared memory are free of
  races between warps, which holds for every test program here.
- Each directed test runs on one seed, and the writeback and control-register
  unit tests run in CI in the single variant only.
