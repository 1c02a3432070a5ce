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
6). `make formal` runs the SymbiYosys proofs of `dv/formal` (section 7), none
of them bounded. `make mutants-check` rebuilds every planted fault of
`doc/mutants.rst` recorded as killed and fails if one survives. `.ci/run` runs
all of these and prints the closing count.

Five targets run outside CI. `make model` runs the Murphi protocol models with
Rumur (Debian package `rumur`). `make mutants` reruns every planted fault and
records the results in `doc/mutants.rst`. `make synth` synthesizes both
variants at full size with the OpenROAD flow on ASAP7 at 2,200 ps and times
them at the slow and fast corners, once as mapped and once after the flow's
port buffering and `repair_design`, still unplaced.

`make pnr` lays out the block unit by unit at a reduced size of 4 warps and 2
lanes, from the same `syn/config.mk` and `syn/constraints.sdc`. The whole
single variant is about 66,000 cells at that size, and routing a 60,000-cell
trial of it needed more than this machine's memory, so each unit of the single
variant is laid out as its own top, with the register file and the stack on
`fakeram7_256x32` macros. In a unit the `rst_n` port is an ordinary timed
input. The dual variant's register file and writeback are laid out as well.
Its collector is left out, because at this size it is 111,325 cells after
synthesis, about four times the single collector, whose detailed routing
already peaks at 8.5 GB.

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

Both variants were synthesized at full size by `make synth` on the RTL of this
README (OpenROAD flow on ASAP7, hierarchical mapping with the area script) and
timed at 2,200 ps with the port delays of `syn/constraints.sdc`. The netlist is
timed twice before placement: as mapped, and after the flow's port buffering
and `repair_design`, still without placement or wires.

| Figure                                        | Single        | Dual          |
|-----------------------------------------------|---------------|---------------|
| Cells, macros included                        | 635,865       | 1,732,410     |
| Area (um2), macros included                   | 174,524       | 283,291       |
| `fakeram7_256x32` macros                      | 265           | 268           |
| Worst setup slack, slow corner, mapped (ps)   | -2,086        | -108          |
| Total negative setup slack, mapped (ps)       | -8,844,977    | -30,415       |
| Worst setup slack, slow corner, repaired (ps) | +137          | +130          |
| Total negative setup slack, repaired (ps)     | 0             | 0             |
| Worst hold slack, fast corner (ps)            | +24           | +13           |
| Latches                                       | 0             | 0             |
| Synthesis run time (min)                      | 15            | 34            |

As mapped, the failing paths are electrical. In the single variant single gates
drive a whole bank's macro address pins (a write-valid register through one
inverter to 130 loads), and in the dual variant two unbuffered nets, of about
800 and 580 ps, lie on a path from the stack's event register through the
scheduler and back. The flow's buffering repairs both. After it, the worst setup path of the single variant
ends at the register-file macro address pins (+137 ps), and that of the dual
variant is the launch-ready port path from `cta_ws_launch_x` to
`ws_cta_launch_ready_x` (+130 ps), which the specification makes combinational
and which gets 40 % of the cycle between the port delays. The collector's
held and free unit counts are kept in registers, so the dual variant's former
worst path, from collector occupancy through the count adders and the offer
into the issue stage, no longer limits it.

`make pnr` gave the unit layouts below (4 warps, 2 lanes, 2,200 ps, slow
corner WC for setup and fast corner BC for hold, two flow threads per unit).
Cells are counted after synthesis and in the final layout, without filler,
tap and decap cells.

| Unit                | Cells, synthesis / layout | Macros | Area (um2) | Utilization (%) | Worst setup, WC (ps) | Worst hold, BC (ps) | DRC | Unrouted | Run time (min) | Result |
|---------------------|---------------------------|--------|------------|-----------------|----------------------|---------------------|-----|----------|----------------|--------|
| Single, collector   | 28,122 / 27,889           | 0      | 4,023      | 54              | +348                 | +26                 | 0   | 0        | 97             | pass   |
| Single, ibuf        | 8,661 / 10,152            | 0      | 1,325      | 40              | +331                 | +48                 | 0   | 0        | 43             | pass   |
| Single, scoreboard  | 4,813 / 5,003             | 0      | 655        | 37              | +766                 | +39                 | 0   | 0        | 20             | pass   |
| Single, stack       | 3,784 / 4,756             | 3      | 1,662      | 22              | +505                 | +10                 | 0   | 0        | 21             | pass   |
| Single, sched       | 2,123 / 3,228             | 0      | 325        | 17              | +144                 | +40                 | 0   | 0        | 15             | pass   |
| Single, warp_ctrl   | 5,720 / 6,523             | 0      | 838        | 39              | +642                 | +42                 | 0   | 0        | 42             | pass   |
| Single, writeback   | 9,868 / 9,305             | 0      | 1,204      | 38              | +470                 | +39                 | 0   | 0        | 27             | pass   |
| Single, csr         | 2,520 / 3,015             | 0      | 373        | 40              | +240                 | +37                 | 0   | 0        | 13             | pass   |
| Single, regfile     | 1,036 / none              | 16     |            | 18              |                      | -216 at CTS         |     |          |                | fail   |
| Dual, regfile       | 256 / none                | 16     |            | 18              |                      | -359 at CTS         |     |          |                | fail   |
| Dual, writeback     |                           | 0      |            |                 |                      |                     |     |          |                | not finished |

No unit has negative total setup slack. The register file fails in clock tree
synthesis, where the hold repair stops at its buffer limit (see the known
issues), so it has no routed figure.

`.ci/run` on a clean clone of commit `ff234af` with an empty home directory
gave the figures below. That commit differs from this README's commit only in
the layout scripts and this file. The run counted 214 passed and 0 failed in
49 minutes.

| Check                                          | Result                                   |
|------------------------------------------------|------------------------------------------|
| `make lint`, `make elab`, both variants        | 4 of 4 passed                            |
| `make test`, 11 unit and 158 top-level runs    | 169 passed, 0 failed                     |
| `make coverage`, lines                         | 100.0 % (352 of 352), target 90 %        |
| `make coverage`, branches                      | 99.4 % (344 of 346), target 90 %         |
| `make coverage`, cover points                  | 23 of 23 hit                             |
| `make formal`, SymbiYosys proofs               | 9 of 9 proved, none bounded              |
| `make mutants-check`, planted faults           | 29 killed, M31 waived                    |

## Known issues

- `make pnr` fails, after two attempts: a layout of the whole single variant at
  4 warps and 2 lanes, stopped by the machine's memory in detailed routing,
  and the unit-by-unit layout above. Eight of the nine units of the single
  variant pass. The register file does not pass clock tree synthesis in
  either variant. Its write data and address ports drive macro pins directly,
  and a unit's port delays are taken from the ideal clock while the macro
  clock pins sit behind the clock tree, so the hold repair stops at its buffer
  limit with hold violations at 680 macro pins in the single variant (worst
  -216 ps, at write-data pins) and 672 in the dual variant (worst -359 ps). In
  the block those pins are driven from registers of the writeback and the
  collector on the same clock tree. The next step is to reference the port
  delays of a unit layout to its clock tree, or to lay out the register file
  with those registers, and then to rerun every unit. The dual writeback had
  not finished routing when these figures were taken, and the dual collector
  has not been laid out (see above). Release 1.0 has not been made, because a
  release must pass `make pnr`.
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
  races between warps, which holds for every test program here.
- `perf` runs on seed 1 only, because the specification measures its workload
  on fixed seeds, and every other directed test runs on seeds 1 and 2. The
  stack and scoreboard unit testbenches run with one scheduler only, the
  scoreboard with the single variant's four release ports.
