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
| Instructions issued per cycle            | 0.85 / 1.6   | 0.889  | 1.752         |
| Instructions issued per cycle, per port  |              | 0.889  | 0.880 / 0.872 |
| Mean collection latency (cycles)         | at most 3.5  | 3.264  | 3.461         |
| Mean collector units held per scheduler  |              | 7.26   | 7.35 / 7.58   |

The bank-free minimum collection latency is 2 cycles, so the targets allow
3.5 cycles.

Both variants were synthesized at full size with the flow configuration of
`make synth` (OpenROAD flow on ASAP7, hierarchical mapping) and timed by its
timing step before placement at 2,200 ps. The results are below.

| Figure                                  | Single        | Dual          |
|-----------------------------------------|---------------|---------------|
| Cells, macros included                  | 575,912       | 1,655,863     |
| Area (um2), macros included             | 168,878       | 276,356       |
| `fakeram7_256x32` macros                | 265           | 268           |
| Worst setup slack, slow corner (ps)     | -1,535        | -1,588        |
| Total negative setup slack, slow (ps)   | -14,018,677   | -20,937,526   |
| Worst hold slack, fast corner (ps)      | +24           | +14           |
| Latches                                 | 0             | 0             |
| Synthesis run time (min)                | 24            | 61            |

## Known issues

- The 2,200 ps clock is not met after synthesis in either variant. In the dual
  variant the worst path (-1,588 ps) runs from a pipe credit counter through
  dispatch selection, the freeing of a collector unit, unit availability and
  the scheduler's issue into a CTA arrival count. In the single variant the
  worst path (-1,535 ps) runs from the launch port through warp control's
  lookup of the named slot's state and into the fetch arbiter of the
  instruction buffer, and the total negative slack shows that many other
  endpoints fail too. In the single variant the worst slack by register group
  is -1,535 ps at the instruction buffer's fetch PCs, -1,432 ps at its slot
  PCs, -1,369 ps at the register-file macro inputs (bank arbiter to RAM
  address), -985 ps at the barrier arrival counts and -899 ps at the
  scoreboard dependency masks. The netlist is timed before placement and
  buffer repair, with area-oriented mapping. No RTL change for timing has been
  made yet.
- Line and branch coverage (`make coverage`), the SymbiYosys proofs
  (`make formal`) and layout (`make pnr`) are not yet built, so no coverage,
  proof or layout figure is claimed.
- The synthesized netlist has not been run from unknown initial values in
  Icarus.
- The dual variant's mean collection latency (3.461 cycles) is within 0.04
  cycles of its limit.
- A redirect toggles a one-bit fetch epoch. This is enough only because a warp
  cannot be redirected again before every older response has returned, which
  the instruction-buffer checker asserts (`a_restart_no_stale`).
- The reference model assumes that programs using shared memory are free of
  races between warps, which holds for every test program here.
- Each directed test runs on one seed, and the writeback and control-register
  unit tests run in CI in the single variant only.
