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
Register file          ``yws_regfile``              banks of lane-sliced single-port RAMs, request registers of each bank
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
F      instruction buffer             the fetch arbiter picks a warp with room from registered state and loads the request register
R0     instruction buffer             the fetch response is registered at the port
R      instruction buffer, scoreboard the registered response fills its slot, the dependency mask and the slot fault are computed
S      scheduler                      the greedy or oldest warp is selected from registered state into a one-hot register
I      scheduler                      the selected warp's head issues if it is ready now, a collector unit and a pending-write entry are allocated, the slot is freed
C1     collector, writeback           bank arbitration of reads and the bank write choice, both registered in the register file
C2     register file                  RAM access from the bank's request registers, RAM write, FIFO pop and scoreboard release
C3     collector                      RAM data through the crossbar into the collector unit
D      collector                      the oldest ready unit of each port moves into the port output register
====== ============================== =====================================================

Selection and issue take two cycles. Stage S works only from registered state
and predicts which warps can issue in the next cycle. Stage I checks the
selected warp's head against the same registered state in its own cycle, with
the single-cycle ready rule of section 4, and issues it only if it is ready
now. A selection whose head is not ready is dropped without any effect, so the
prediction affects throughput only and never correctness.

For the warp in stage I, stage S judges the slot behind its head as if the head
issues now. That slot must be valid and free of faults, its PC must differ from
the current reconvergence PC, the head must not be a BRA, EXIT or BAR, its
dependency mask must be clear, and it must not read or write the head's
destination when the head allocates an entry. Two free entries are needed when
both write, and its resource must still be there after the head takes its own.
A warp with independent code therefore issues on consecutive cycles. For every
other warp stage S uses the ready rule with the collector's unit hint, which
also counts a unit expected to free in this cycle (a ready ALU or SFU unit
whose pipe has a credit, or an LDST unit whose registered accept is empty).

The greedy warp seen by stage S is the warp issuing in stage I when there is
one, and otherwise the warp issued last. The issue effects are registered at
the end of stage I, so the next stage I sees the new dependency bits, the new
control-pending bit and the next slot.

3. Front End
============

Each warp has two slots in first-in order. The fetch arbiter sends one request
per cycle for a warp whose valid slots and outstanding requests number fewer
than two, in round-robin order over the running warps, and it reads registered
state only. The tag returned with the response holds an epoch bit, the reserved
slot and the local warp. A redirect or a launch clears both slots, loads the
fetch PC and toggles the epoch, so a response with the old epoch only lowers
the in-flight count. The arbiter does not mask a warp restarted in the same
cycle. Such a request carries the old epoch and is dropped on return, while the
restart takes the fetch PC, the epoch and the slots and the request still
counts in flight.

A slot is reserved when its request is offered and freed when its instruction
issues. When an issue frees a slot in cycle t, the instruction fetched into it
issues no earlier than cycle t + L + 5, where L is the fetch latency, so a warp
alone sustains at most two instructions every L + 5 cycles.

The response is registered at the port (R0) before any use. At fill the CTRL
micro-op fields that the block ignores are cleared, and the slot fault is
computed (undefined CTRL opcode first, then a register at or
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
unit. This is the rule that stage I checks. Collector-unit availability comes
from registered collector state only, so a unit freed in one cycle is offered
from the next. Stage S picks the greedy warp if it is predicted ready, and
otherwise the age matrix picks the predicted-ready warp launched earliest.

The stack unit handles one event at a time per scheduler, with a resolved
branch first, then an EXIT or jump from issue, then reconvergence pops in
round-robin order. Every warp has at most one event in progress because of its
control-pending bit, so no event waits in a queue. A divergent branch reads the
top entry when a merge is possible and then writes up to two entries. A pop
reads the top entry and repeats while the new mask is empty.

Warp control keeps each warp in FREE, ACTIVE, BARRIER, DRAIN or REPORT. A
launch record is registered when it is taken and applied one cycle later, and a
launch that names a slot with a registered launch pending is not taken. A warp
leaves ACTIVE the cycle after its BAR issues. The arrivals are registered on
entry and counted one cycle later, and the release compares registered counts,
so a released warp issues again three cycles after the last BAR issues. The
scheduler also holds a warp that issued BAR, for issue, pop start and head
fault alike, until warp control shows the warp not active, so the hold does not
depend on the latency of the arrival path. One warp per cycle leaves DRAIN,
which keeps every CTA count to a single increment per cycle, and the retire
record is registered.

In the dual variant the collector offers units to both schedulers each cycle,
from registered state. A scheduler holding 12 units is refused. When exactly
one unit is free it is offered to the scheduler holding fewer. A tie cannot
occur then, because 15 held units never split evenly, so no tie rule is
needed. Scheduler 0 takes the lowest free unit and scheduler 1 the highest, so
two allocations in one cycle never collide.

The number of units held by each scheduler and the number of free units are
kept in registers in both variants. At the end of every cycle they are stepped
by that cycle's allocations and by the units freed at a move or an accept, so a
scheduler gains at most one unit and loses at most two per cycle. The offer,
the cap, the unit and spare hints and the occupancy counters read these
registers through compares, and no adder over the units lies between the unit
state and the issue stage. The late allocation only selects between counts
summed in advance. The collector's bound checker compares every count with a
recount of the unit state in every cycle.

5. Operand Collection and Dispatch
==================================

Bank and row of every source are computed when a collector unit is allocated.
Each cycle every bank grants one pending read, oldest unit first and lowest
operand within the unit, unless an urgent write holds the bank. The grant and
the row go to the register file in C1, and the bank registers them and drives
its RAM pins from those flops in the next cycle (C2). The RAM returns the row
one cycle later (C3), and the crossbar writes it into every operand slot of the
unit that names that register, so a register named twice is read once. The
bank-free minimum collection latency is therefore 3 cycles.

A unit is ready when its operands are present, no older unit holds its warp and
it is not waiting for an LDST accept. Each port moves its oldest ready unit
whose pipe has a credit into the port output register. Credits and accept
responses are registered on entry, so no pipe input reaches the selection or
the payload multiplexer in the same cycle. ALU and SFU units are freed at that
move and a BRA unit when it enters the branch resolver. A freed unit is offered
again from the next cycle. An LDST unit waits for its accept response, which
arrives in dispatch order and is matched through a FIFO of unit numbers per
port, and it is freed one cycle after the accept handshake.

6. Writeback
============

Each writeback input feeds a four-entry FIFO. The entry keeps the raw
destination, and the row and lane count are formed from the registered entry.
A writeback naming a free pending-write entry is taken, marked and later
dropped without a write or a release. A FIFO candidate writes its bank in any
cycle in which the bank grants no read. It becomes urgent when its FIFO is full
with nothing in flight or it has waited 8 cycles, and an urgent candidate takes
the bank from the reads. Urgency is computed from registered state, so the
arbiter's read grant can feed the write selection in the same cycle without a
loop.

The bank write is chosen in C1, and the row, lane mask and data of the winning
candidate go to the register file, whose bank registers them. In C2 the bank
writes the RAM from those flops, and the writeback pops the FIFO head and
releases the scoreboard entry in the same cycle. The writeback keeps its own
copy of the write valid flop and the release fields for this, so no signal
returns from the register file. The head stays in its FIFO until C2, and while
it is in flight the entry behind it competes, so one FIFO can write every
cycle, and a full FIFO whose head is written in this cycle takes a new
writeback at the same edge. A dependent instruction issued after the
release reads the bank no earlier than three cycles later, so it reads the new
value.

Each register-file bank owns the flops in front of its RAM pins, listed below,
so no port of the register file reaches a macro pin in the cycle it arrives.
The macros see these flops through the row multiplexer, which takes the write
row when a write is valid and the read row otherwise, and through the lane
enables. A bank is never given a read and a write in one cycle.

========================= ===== ==================================================
Register                  Reset Loaded
========================= ===== ==================================================
``read_valid_q``          yes   every cycle from ``oc_rf_read_valid_c1``
``read_row_q``            no    from ``oc_rf_read_row_c1`` when the read is valid
``write_valid_q``         yes   every cycle from ``wb_rf_write_valid_c1``
``write_row_q``           no    from ``wb_rf_write_row_c1`` when the write is valid
``write_mask_q``          no    from ``wb_rf_write_mask_c1`` when the write is valid
``write_data_q``          no    from ``wb_rf_write_data_c1`` when the write is valid
========================= ===== ==================================================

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
Write FIFOs                3 x 4 x 1,076 bits               flops
Bank request registers     4 x 1,076 bits                   flops
Dispatch output register   about 3,250 bits                 flops
========================== ================================ ================

The dual variant has 8 banks of 256 rows (again 256 macros), sixteen collector
units and twice the FIFOs and output registers. Each of its two stacks needs
384 entries of 96 bits and is built as 512 x 96 (6 macros), because the macro
is 256 words deep. The top 128 entries are never addressed.
