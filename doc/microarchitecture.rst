==============================
Yucay-WS Microarchitecture
==============================

1. Organization
===============

The block is built from the units below. Units marked per scheduler are
instantiated once for each scheduler and see only that scheduler's warps, which
they number locally (local warp ``l`` of scheduler ``s`` is global warp
``l * NUM_SCHED + s``). The shared units use global warp numbers, and
``yws_top`` converts between the two.

====================== ============================ ===============================================
Unit                   Module                       Holds
====================== ============================ ===============================================
Instruction buffer     ``yws_ibuf``                 two micro-op slots per warp, fetch PC, in-flight count, epoch, fetch arbiter
Scoreboard             ``yws_scoreboard``           six pending-write entries per warp, dependency mask per slot
Reconvergence stack    ``yws_stack``                stack RAM, current mask and reconvergence PC, depth, exited mask
Warp scheduler         ``yws_sched``                control-pending bits, age matrix, ready formation, issue
Warp control           ``yws_warp_ctrl``            warp table, CTA slots and barriers, retire
Operand collector      ``yws_collector``            collector units, bank arbiter, crossbar, dispatch ports, branch resolver
Register file          ``yws_regfile``              banks of lane-sliced single-port RAMs
Writeback              ``yws_writeback``            write FIFOs, bank write arbitration, release
Control registers      ``yws_csr``                  APB3 slave, counters, fault log
====================== ============================ ===============================================

RAMs sit behind ``yws_ram_1rw``, a behavioural array in simulation that is
built from ``fakeram7_256x32`` macros when ``YWS_ASAP7`` is defined. The reset
is synchronized by ``yws_reset_sync``. Allocation order, for warps and for
collector units, is kept by ``yws_age_matrix``.

2. Pipeline
===========

An instruction without bank conflicts moves through the stages below. Each
stage is one cycle, and signal names carry the stage as a suffix.

====== ============================== =====================================================
Stage  Unit                           Work
====== ============================== =====================================================
F      instruction buffer             the fetch arbiter picks a warp with a free slot and sends ``{warp, pc, tag}``
R      instruction buffer, scoreboard the response is written to its reserved slot, the dependency mask and the slot fault are computed
I      scheduler                      the greedy or oldest ready warp issues, a collector unit and a pending-write entry are allocated, the slot is freed
C1     collector                      bank arbitration, RAM address and enable
C2     register file, collector       RAM data through the crossbar into the collector unit
D      collector                      the oldest ready unit of each port moves into the port output register
W      writeback                      bank write and scoreboard release
====== ============================== =====================================================

Selection and issue take one cycle (stage I). Every effect of an issue is
registered at the end of that cycle, so the ready logic sees the issued warp's
next slot, its new dependency bits and its control-pending bit in the next
cycle, and one warp can issue on consecutive cycles without forwarding.

3. Front End
============

Each warp has two slots in first-in order. The fetch arbiter sends one request
per cycle for a warp whose valid slots and outstanding requests number fewer
than two, in round-robin order over the running warps. The tag returned with the
response holds an epoch bit, the reserved slot and the local warp. A redirect
or a launch clears both slots, loads the fetch PC and toggles the epoch, so a
response with the old epoch only lowers the in-flight count.

At fill the CTRL micro-op fields that the block ignores are cleared, and the
slot fault is computed (undefined CTRL opcode first, then a register at or
above the warp's count). The scoreboard compares the filled micro-op against
the warp's pending-write entries in the same cycle. An entry allocated by a
same-cycle issue of the warp is included and an entry released in that cycle is
excluded, so the stored dependency mask is exact. Each slot keeps a copy of its
register fields, so an issue can set the new entry's bit in the other slot. A
release lowers the lanes remaining by the popcount of the written lanes, and at
zero the entry is freed and its bit cleared in both slots in the same cycle.
Two release ports never name one entry in one cycle, because an entry names one
register, which lives in one bank.

4. Scheduling and Control Flow
==============================

A warp is ready when it is running, its head slot is valid and has no fault,
its control-pending bit is clear, the head's PC differs from its current
reconvergence PC, its dependency mask is empty, a pending-write entry is free if
it needs one, and the resource of its kind is available. ALU, SFU, LDST and
conditional BRA instructions need a collector unit. An unconditional BRA and
EXIT need the stack's event register. BAR needs the warp to hold no collector
unit. The warp issued last wins if it is ready, and otherwise the age matrix
picks the ready warp launched earliest.

The stack unit handles one event at a time per scheduler, with a resolved
branch first, then an EXIT or jump from issue, then reconvergence pops in
round-robin order. Every warp has at most one event in progress because of its
control-pending bit, so no event waits in a queue. A divergent branch reads the
top entry when a merge is possible and then writes up to two entries. A pop
reads the top entry and repeats while the new mask is empty.

Warp control keeps each warp in FREE, ACTIVE, BARRIER, DRAIN or REPORT. The
barrier check is registered, so a released warp issues two cycles after the
last arrival. One warp per cycle leaves DRAIN, which keeps every CTA count to a
single increment per cycle, and the retire record is registered.

In the dual variant the collector offers units to both schedulers each cycle.
A scheduler holding 12 units is refused. When exactly one unit is free it is
offered to the scheduler holding fewer, and on a tie the offer alternates from
one tied cycle to the next. Scheduler 0 takes the lowest free unit and
scheduler 1 the highest, so two allocations in one cycle never collide.

5. Operand Collection and Dispatch
==================================

Bank and row of every source are computed when a collector unit is allocated.
Each cycle every bank grants one pending read, oldest unit first and lowest
operand within the unit, unless an urgent write holds the bank. The RAM returns
the row one cycle later, and the crossbar writes it into every operand slot of
the unit that names that register, so a register named twice is read once. The
bank-free minimum collection latency is therefore 2 cycles.

A unit is ready when its operands are present, no older unit holds its warp and
it is not waiting for an LDST accept. Each port moves its oldest ready unit
whose pipe has a credit into the port output register. Credits and accept
responses are registered on entry, so no pipe input reaches the selection or
the payload multiplexer in the same cycle. ALU and SFU units are freed at that
move and a BRA unit when it enters the branch resolver, and the freed unit can
be allocated again in the same cycle. An LDST unit waits for its accept
response, which arrives in dispatch order and is matched through a FIFO of unit
numbers per port.

6. Writeback
============

Each writeback input feeds a four-entry FIFO, and the bank and row are computed
on entry. A FIFO head writes its bank in any cycle in which the bank grants no
read. It becomes urgent when its FIFO is full or it has waited 8 cycles, and an
urgent head takes the bank from the reads. Urgency is computed from registered
state, so the arbiter's read grant can feed the write selection in the same
cycle without a loop. The scoreboard release is issued in the cycle of the RAM
write.

7. Storage
==========

The main storage of the single variant is listed below.

========================== ================================ ================
Item                       Organization                     Implementation
========================== ================================ ================
Register file              4 banks x 32 lanes x 512 x 32    256 RAM macros
Stack                      768 x 96                         9 RAM macros
Instruction slots          48 x 2 x 142 bits                flops
Pending-write entries      48 x 6 x 15 bits                 flops
Collector operands         8 x 3 x 1,024 bits               flops
Write FIFOs                3 x 4 x 1,079 bits               flops
Dispatch output register   about 3,250 bits                 flops
========================== ================================ ================

The dual variant has 8 banks of 256 rows (again 256 macros), sixteen collector
units and twice the FIFOs and output registers. Each of its two stacks needs
384 entries of 96 bits and is built as 512 x 96 (6 macros), because the macro
is 256 words deep. The top 128 entries are never addressed.
