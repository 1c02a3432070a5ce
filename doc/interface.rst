=====================================
Yucay-WS Interface Specification
=====================================

1. Overview
===========

Yucay-WS is the issue path of one streaming multiprocessor. It holds up to 48
warps of 32 threads, keeps two decoded micro-ops per warp, tracks pending
register writes, picks one warp per scheduler per cycle, gathers source
operands from a banked register file and dispatches instructions to the ALU,
SFU and LDST pipes. Results return on writeback ports and are written to the
register file. Divergent branches are handled by a reconvergence stack per warp.

The block has one clock (``clk``) and one active-low asynchronous reset
(``rst_n``). Two variants are built from the same source by the parameters of
``yws_top``. The wrappers ``yws_single`` and ``yws_dual`` fix them as shown in
the table below.


============================== ========= =========
Parameter                      Single    Dual
============================== ========= =========
``NUM_SCHED`` (schedulers)     1         2
``NUM_BANKS``                  4         8
``BANK_ROWS``                  512       256
``NUM_CU`` (collector units)   8         16
Dispatch ports                 1         2
Warps                          48        48
Lanes per warp                 32        32
============================== ========= =========

Warp ``w`` belongs to scheduler ``w mod NUM_SCHED``. Every group of ports marked
"per scheduler" or "per port" below is a packed array indexed by the scheduler
number, and port ``p`` carries only the warps of scheduler ``p``. The warp and
lane counts are the macros ``YWS_NUM_WARPS`` and ``YWS_NUM_LANES`` (default 48
and 32) so that layout can run at a reduced size.

2. Ports
========

2.1 Clock and reset
-------------------

The clock and reset ports are listed below.

================== ===== ===== ===============================================
Signal             Dir   Width Description
================== ===== ===== ===============================================
``clk``            in    1     Clock
``rst_n``          in    1     Asynchronous reset, active low
``ws_env_rst_n``   out   1     Synchronized reset for every attached model
================== ===== ===== ===============================================

``rst_n`` is synchronized inside the block with an asynchronous assertion and a
release two clock edges later. ``ws_env_rst_n`` is that internal reset. The
fetch unit, the pipes, the LDST unit and the CTA dispatcher must be reset by
``ws_env_rst_n`` and not by ``rst_n``, so that no credit or transfer reaches the
block while its counters are still held.

2.2 Launch and retire
---------------------

The launch port starts one warp. The retire port reports one finished or
faulted warp. Both use valid/ready, and a transfer takes place in a cycle where
both are high.

========================== ===== =========== ===================================
Signal                     Dir   Type        Description
========================== ===== =========== ===================================
``cta_ws_launch_valid_x``  in    1           Launch request
``ws_cta_launch_ready_x``  out   1           High when the named warp slot is free
``cta_ws_launch_x``        in    launch_t    Launch record
``ws_cta_retire_valid_x``  out   1           Retire record offered
``cta_ws_retire_ready_x``  in    1           Retire record taken
``ws_cta_retire_x``        out   retire_t    Retire record
========================== ===== =========== ===================================

The launch record ``launch_t`` contains the fields below.

============= ===== ==========================================================
Field         Bits  Meaning
============= ===== ==========================================================
``warp``      6     Warp slot, 0 to 47
``cta``       4     CTA slot, 0 to 15
``cta_warps`` 6     Number of warps in the CTA, 1 to 48
``pc``        32    Start PC
``mask``      32    Initial active mask, nonzero
``reg_base``  9     First register-file row of the warp in every bank
``reg_count`` 9     Registers of the warp, 1 to 256
============= ===== ==========================================================

``ws_cta_launch_ready_x`` depends only on the state of the slot named by
``cta_ws_launch_x.warp`` and is high when that slot is free and no launch of it
is still being applied. A launch that names a busy slot therefore waits until
the cycle after the slot's retire record is taken. A launch taken in cycle
``t`` is applied in cycle ``t + 1``, and the warp's first fetch request comes no
earlier than cycle ``t + 2``. The
allocation ``reg_base + ceil(reg_count / NUM_BANKS)`` must not exceed
``BANK_ROWS``, and the allocations of resident warps must not overlap. The block
does not check either rule.

The retire record ``retire_t`` contains ``warp`` (6 bits), ``cta`` (4 bits),
``status`` (3 bits) and ``pc`` (32 bits). The status codes are listed below.

====== ========================= =================================================
Code   Name                      PC reported
====== ========================= =================================================
0      ``STATUS_EXIT``           PC of the last EXIT executed by the warp
1      ``STATUS_REG_RANGE``      PC of the instruction naming a register out of range
2      ``STATUS_BAD_OPCODE``     PC of the undefined CTRL instruction
3      ``STATUS_STACK_OVERFLOW`` PC of the branch that needed too many entries
====== ========================= =================================================

When several warps wait to retire, the lowest warp number is offered first. The
record is held stable until it is taken.

2.3 Fetch (per scheduler)
-------------------------

Each scheduler has a fetch request and a fetch response port, both valid/ready.

========================= ===== ============ ===================================
Signal                    Dir   Type         Description
========================= ===== ============ ===================================
``ws_fe_req_valid_f``     out   1            Fetch request
``fe_ws_req_ready_f``     in    1            Request taken
``ws_fe_req_f``           out   fetch_req_t  ``{warp, pc, tag}``
``fe_ws_rsp_valid_r``     in    1            Fetch response
``ws_fe_rsp_ready_r``     out   1            High whenever the block is out of reset
``fe_ws_rsp_r``           in    fetch_rsp_t  ``{tag, uop}``
========================= ===== ============ ===================================

The request carries the global warp number, the PC and an 8-bit tag. The tag is
opaque to the fetch unit, which must return it unchanged with the micro-op
stored at that PC. Responses for one warp must return in request order.
Responses for different warps may return in any order. The block issues at most
one request per cycle per scheduler and never has more than two requests of one
warp outstanding. A request is held, with its record, until it is taken. A
response is accepted in the cycle it is offered.

Fetch runs ahead sequentially along the PC. A taken branch, a divergence or a
reconvergence pop redirects the warp, and every response still in flight for it
is then discarded when it arrives. A response is registered at the port and
fills its slot one cycle later, so a response that arrives in the cycle of a
redirect of its warp, or in the cycle before, is discarded. The fetch unit
never sees a cancellation and must answer every request.

Each warp has two instruction slots. A slot is reserved when its request is
offered and freed when its instruction issues. When an issue frees a slot in
cycle ``t``, the instruction fetched into that slot issues no earlier than
cycle ``t + L + 5``, where ``L`` is the fetch latency from the request handshake
to the response. A warp alone therefore sustains at most two instructions every
``L + 5`` cycles, and its two buffered instructions issue on consecutive cycles
when they are independent.

2.4 Dispatch (per port)
-----------------------

Each port has one valid per pipe, a shared registered payload and one credit
input per pipe.

========================= ===== ============ ===================================
Signal                    Dir   Type         Description
========================= ===== ============ ===================================
``ws_alu_valid_d``        out   1            Instruction for the ALU
``ws_sfu_valid_d``        out   1            Instruction for the SFU
``ws_ldst_valid_d``       out   1            Instruction for the LDST unit
``ws_pipe_payload_d``     out   dispatch_t   Payload, valid with one of the three
``alu_ws_credit_d``       in    1            One ALU credit returned
``sfu_ws_credit_d``       in    1            One SFU credit returned
``ldst_ws_credit_d``      in    1            One LDST credit returned
========================= ===== ============ ===================================

At most one of the three valids is high in a cycle, for one cycle, and the pipe
must take the instruction. The payload ``dispatch_t`` contains ``warp`` (global,
6 bits), ``tag`` (3 bits), ``pc``, the micro-op ``uop``, ``mask`` (the lanes to
execute) and ``operand[3]``, the 1,024-bit values of sources 0 to 2 with lane
``l`` in bits ``32l+31`` to ``32l``. Operands of invalid sources and lanes
outside the mask are undefined.

Each pipe holds a credit counter in the block, cleared by reset. A pipe grants
its initial credits after ``ws_env_rst_n`` rises and returns one credit for each
instruction it can take again, with at most one pulse per cycle. A pipe may
hold at most 31 credits outstanding. A pulse that would exceed that is a
protocol error (``PERR_CREDIT_OVER``), is dropped and is recorded. Credits and
accept responses are registered before they take part in dispatch selection, so
a credit returned in cycle ``t`` can first be used in cycle ``t + 1``.

Instructions of one warp are dispatched in program order. CTRL instructions
never appear at dispatch.

2.5 LDST accept (per port)
--------------------------

The LDST unit answers every LDST dispatch with one accept response.

============================ ===== ======= =====================================
Signal                       Dir   Type    Description
============================ ===== ======= =====================================
``ldst_ws_accept_valid_d``   in    1       Accept response
``ws_ldst_accept_ready_d``   out   1       High whenever the block is out of reset
``ldst_ws_reject_mask_d``    in    32      Lanes rejected, a subset of the request mask
============================ ===== ======= =====================================

Responses come in dispatch order on that port, at least one cycle after the
dispatch. An empty reject mask completes the request. Otherwise the rejected
lanes are dispatched again later as the same instruction (same PC, tag and
operands, mask equal to the reject mask) before any younger instruction of that
warp. A reject of the whole mask is legal, and progress is then the LDST unit's
responsibility. An accept response with no request outstanding on that port is
a protocol error (``PERR_ACCEPT_NONE``) and is dropped.

2.6 Writeback (per port and pipe)
---------------------------------

Each port has three writeback inputs, index 0 for the ALU, 1 for the SFU and 2
for the LDST unit. They use valid/ready, and valid with its record must be held
until ready.

=========================== ===== ===== ==========================================
Signal                      Dir   Type  Description
=========================== ===== ===== ==========================================
``pipe_ws_wb_valid_w``      in    1     Writeback offered
``ws_pipe_wb_ready_w``      out   1     Writeback taken
``pipe_ws_wb_w``            in    wb_t  ``{warp, tag, dst, mask, data}``
=========================== ===== ===== ==========================================

An ALU or SFU instruction with a destination produces exactly one writeback with
the dispatched mask. An instruction without a destination produces none. A load
writes back every accepted lane exactly once, in any grouping and any order,
with the tag and destination of its dispatch, and never before the accept
response that accepted the lane. The ``tag`` names the
pending-write entry of the warp. A writeback naming an entry that is not pending
is a protocol error (``PERR_WB_FREE_ENTRY``). It is taken, dropped and recorded.

2.7 Control registers
---------------------

The control registers are reached through an APB3 slave with a 12-bit byte
address and 32-bit data. ``ws_apb_pready_x`` is high whenever the block is out
of reset, so every access completes in its access phase. Read data and
``ws_apb_pslverr_x`` are driven in the access phase. The signals are ``apb_ws_psel_x``,
``apb_ws_penable_x``, ``apb_ws_pwrite_x``, ``apb_ws_paddr_x``,
``apb_ws_pwdata_x``, ``ws_apb_prdata_x``, ``ws_apb_pready_x`` and
``ws_apb_pslverr_x``. The register map is in section 7.

3. Micro-op Format
==================

The decoded micro-op ``uop_t`` is 108 bits wide. Its fields are listed below,
most significant first.

============== ===== =========================================================
Field          Bits  Meaning
============== ===== =========================================================
``unit``       2     0 ALU, 1 SFU, 2 LDST, 3 CTRL
``opcode``     6     Opcode within the unit
``dst_valid``  1     Instruction writes ``dst``
``dst``        8     Destination register
``src_valid``  3     Source ``i`` is read when bit ``i`` is set
``src``        24    Source registers, source 0 in the low byte
``imm``        32    Immediate
``rpc``        32    Reconvergence PC of a BRA
============== ===== =========================================================

The block interprets only the CTRL opcodes and the register fields. ALU, SFU and
LDST opcodes and the immediate pass through to the pipes. PCs count
instructions, so the next sequential instruction is at ``pc + 1``. The CTRL
opcodes are listed below. Every other CTRL opcode is undefined.

====== ========= =============================================================
Code   Name      Behaviour
====== ========= =============================================================
0      ``NOP``   No effect
1      ``BRA``   Branch to ``imm``, reconverging at ``rpc``
2      ``EXIT``  The active lanes finish
3      ``BAR``   CTA barrier
====== ========= =============================================================

For a CTRL micro-op only source 0 of a BRA is used. Every other register field
of a CTRL micro-op is ignored, and it is neither range-checked nor tracked. A BRA
without source 0 is an unconditional jump. A BRA with source 0 is conditional,
and a lane takes it when its source 0 value is nonzero. The reconvergence PC
``0xFFFF_FFFF`` is reserved for the base context, and no instruction may be
placed there.

4. Execution Rules
==================

4.1 Issue and dependencies
--------------------------

Each scheduler issues at most one instruction per cycle. The warp is chosen
one cycle ahead, from the state registered at the end of the previous cycle: the
warp issued last, counting the one issuing in that cycle, if it is predicted
ready, and otherwise the predicted-ready warp launched earliest. The chosen
warp's next instruction issues only if it is ready in the issue cycle itself, so
a cycle can stay empty while other warps are ready, and no rule below depends on
the choice. Each warp has six pending-write entries. An instruction with a
destination takes an entry at issue, and the entry is released when every lane
of the instruction has been written to the register file. An instruction is not
issued while any entry of its warp names one of its valid sources (RAW) or its
destination (WAW), or while it needs an entry and none is free. The register
file write and the release happen in one cycle, so a dependent instruction can
issue in the next cycle and reads the new value.

Source operands are read while the instruction waits in a collector unit. An
instruction is dispatched only when no older instruction of its warp still holds
a collector unit, so a younger write never reaches the register file before an
older read of the same register. An LDST instruction holds its collector unit
until its last accept response.

A BAR issues only when its warp holds no collector unit, so every older store of
the warp has been accepted when the barrier counts it.

4.2 Divergence and reconvergence
--------------------------------

Each warp has a current context (active mask and reconvergence PC), a stack of
16 entries ``{pc, rpc, mask}``, a depth from 0 to 16 and an exited mask. At
launch the current mask is the launch mask, the current reconvergence PC is
``0xFFFF_FFFF`` and the depth is 0.

A conditional BRA at ``pc`` with target ``T`` and reconvergence PC ``R``
divides the current mask into taken lanes ``Tk`` and not-taken lanes ``Nt``.
When ``Tk`` is empty the warp continues at ``pc + 1``, and when ``Nt`` is empty
it continues at ``T``. In both cases, and for an unconditional BRA, which always
continues at ``T``, no stack state changes. A divergent branch, where both sets
are nonempty, is applied in the order of the table below with ``rpc_cur`` and
``mask_cur`` the current context.

====================== ======================================== ============================================
Step                   Condition                                Action
====================== ======================================== ============================================
Reconvergence entry    ``R`` differs from ``rpc_cur``           push ``{R, rpc_cur, mask_cur}``
Path entry             ``pc + 1`` and ``T`` differ from ``R``   push ``{pc + 1, R, Nt}``, or merge
New context            ``T`` differs from ``R``                 current ``{Tk, R}``, continue at ``T``
New context            ``T`` equals ``R``                       current ``{Nt, R}``, continue at ``pc + 1``
====================== ======================================== ============================================

The path entry is merged instead of pushed when no reconvergence entry is pushed
by this branch, the depth is nonzero and the top entry already holds ``pc + 1``
and ``R``. The top entry's mask then gains ``Nt`` and no entry is added. This
keeps a loop with a divergent ``continue`` at one entry however many passes
diverge. When the entries needed exceed the free entries (depth plus the entries
pushed is above 16), the branch raises ``STATUS_STACK_OVERFLOW`` and no state
changes.

When the next instruction of a warp is at the current reconvergence PC, the
warp pops instead of executing it. The top entry is read, the new current mask
is its mask without the exited lanes, the current reconvergence PC becomes the
entry's ``rpc``, the depth drops by one and the warp continues at the entry's
``pc``. A pop that leaves an empty mask pops again. The stack never pops below
depth 0.

EXIT adds the current mask to the exited mask. When the exited mask covers the
launch mask the warp has finished. Otherwise the warp pops as above.

4.3 CTA barriers
----------------

A CTA slot becomes active at the first launch that names it, records
``cta_warps``, and returns to idle when that many warps of it have retired. A
BAR counts one arrival for the CTA when it issues, and the warp then waits. The
waiting warps are released when the arrivals plus the finished warps of the CTA
equal ``cta_warps``, and the arrival count then restarts. A warp counts as
finished, whether it exited or faulted, only once it holds no collector unit,
no pending write and no fetch in flight. Warps of a CTA may be launched late,
and the barrier then waits for them.

4.4 Faults
----------

Two faults are found when a micro-op is stored in its slot and act only when it
becomes the warp's next instruction. They are a source or destination register
at or above the warp's ``reg_count`` (``STATUS_REG_RANGE``) and an undefined
CTRL opcode (``STATUS_BAD_OPCODE``, which takes precedence). A slot fault acts
only when the warp is running (not waiting at a barrier), has no branch, EXIT or
pop in progress, and the slot's PC differs from the current reconvergence PC. An
instruction at the reconvergence PC only starts a pop, and its fault acts later
if it is reached again outside reconvergence. A stack overflow acts when the
branch is resolved. In every case the faulting instruction and everything
younger have no effect, and older instructions complete.

A finished or faulted warp stops issuing and drains until it holds no collector
unit, no pending write and no fetch in flight. It then offers its retire record,
and its slot is free from the cycle after the record is taken. Faults are also
entered in the fault log (section 7).

5. Contention and Ordering
==========================

The outcome where two requests meet on one resource is listed below.

================================== ===================================================================
Case                               Outcome
================================== ===================================================================
Bank read and bank write           The read wins unless the write is urgent. A write is urgent when its FIFO is full with no write in flight or its FIFO head has waited 8 cycles.
Two writes to one bank             One per cycle, urgent first, then a rotating choice among FIFO heads. The order between different pipes is free.
Lane groups of one load            Disjoint lanes, written in any order.
Fill, issue and release            A fill sees an entry allocated in the same cycle and not an entry released in that cycle.
Fetch response and redirect        A response meeting a redirect of its warp is discarded.
Launch into a busy slot            The launch waits (ready low) until the slot is free.
Two schedulers, one free unit      The unit goes to the scheduler holding fewer units. A scheduler never holds more than 12 of 16 units. A unit freed in one cycle is offered from the next.
Several warps ready                Chosen one cycle ahead: the last-issued warp first, then the warp launched earliest.
Several warps to retire            The lowest warp number first.
Several collector units ready      The unit allocated earliest.
================================== ===================================================================

A write FIFO of four entries sits behind every writeback input, so writeback
ready drops only when that FIFO is full and its head is not written to the
register file in that cycle.

6. Register Placement
=====================

Register ``r`` of warp ``w`` is held in bank ``(r + w) mod NUM_BANKS`` at row
``reg_base(w) + (r div NUM_BANKS)``. Lane ``l`` of the register is bits
``32l+31`` to ``32l`` of the row. Register contents are undefined at launch and
are not changed by reset, so every program must write a register before reading
it.

7. Control Registers
====================

The register map is listed below. Counters are 32 bits, wrap, and count while
``COUNT_ENABLE`` is set. An access to an unmapped address or a write to a
read-only register sets ``ws_apb_pslverr_x`` and has no effect. Bit fields are
given in ``sw/yws_regs.h``.

======= ================== ===== ======================================================
Offset  Name               Type  Content
======= ================== ===== ======================================================
0x000   ``ID``             RO    ``0x5957_5300`` plus the number of schedulers
0x004   ``CONFIG``         RO    [7:0] warps, [15:8] lanes, [19:16] schedulers, [23:20] log2 banks, [31:24] collector units
0x008   ``CTRL``           RW    [0] ``COUNT_ENABLE`` (reset 1), [1] ``COUNT_CLEAR``, [2] ``FAULT_CLEAR``, both write-one and self-clearing
0x010   ``FAULT_COUNT``    RO    Faults logged, saturating
0x014   ``FAULT_INFO``     RO    Last fault: [5:0] warp, [11:8] CTA, [18:16] status, [31] valid
0x018   ``FAULT_PC``       RO    PC of the last fault
0x01C   ``PERR_INFO``      RO    [15:0] protocol errors, saturating, [17:16] last kind, [31] valid
0x040   ``CYCLES``         RO    Cycles counted
0x044   ``ISSUED0``        RO    Instructions issued by scheduler 0, CTRL included
0x048   ``ISSUED1``        RO    Instructions issued by scheduler 1 (0 in the single variant)
0x04C   ``COLLECT_SUM``    RO    Sum over cycles of the collector units still collecting
0x050   ``COLLECT_COUNT``  RO    Collections completed (instructions with a register source)
0x054   ``BANK_CONFLICTS`` RO    Sum over cycles of the banks with a read request left waiting
0x058   ``REPLAYS``        RO    Accept responses with a nonempty reject mask
0x05C   ``UNITS_HELD0``    RO    Sum over cycles of the collector units held by scheduler 0
0x060   ``UNITS_HELD1``    RO    Sum over cycles of the collector units held by scheduler 1 (0 in the single variant)
======= ================== ===== ======================================================

The protocol error kinds are 0 for a writeback to a free entry, 1 for an accept
with no request outstanding and 2 for a credit overflow. The collector reports
kinds 1 and 2, and the writeback unit reports kind 0. A writeback error shows in
``PERR_INFO`` from the third cycle after its transfer. An accept or credit error
shows from the fourth cycle after its pulse, because the pulse is registered
first. The errors of one source that first show in one cycle add one to the
count, whatever the number of its ports and inputs in error. Two credit
overflows in one cycle therefore count one, and six writebacks to free entries
in two cycles count two. When errors of both sources first show in one cycle
the count rises by two and the collector's kind is kept (an accept error in
cycle ``t`` and a writeback error in cycle ``t + 1`` count two with kind 1).

``FAULT_CLEAR`` clears ``FAULT_COUNT``, ``FAULT_INFO``, ``FAULT_PC`` and
``PERR_INFO``. Written in cycle ``C``, it clears the protocol errors that show
by cycle ``C + 1`` and keeps those that show later. An accept error in cycle
``A`` is kept by a clear in cycle ``A + 2`` and cleared by one in cycle
``A + 3``.

An event reaches the counters two cycles after it happens. ``COUNT_CLEAR``
written in cycle ``C`` drops every event of cycle ``C`` and earlier and counts
every later one. An accept response is registered first and is an event of the
cycle after its transfer, so an accept response with rejected lanes taken in
cycle ``C`` is still counted in ``REPLAYS``. When the write keeps
``COUNT_ENABLE`` set, ``CYCLES`` read in cycle ``C + k`` returns ``k - 2`` for
``k`` of 2 or more. An address that is not a multiple of four is unmapped.

The mean collection latency is ``COLLECT_SUM / COLLECT_COUNT``. It is counted
from the cycle a collector unit is allocated to the cycle in which its last
operand is latched, for instructions with at least one register source. The
bank-free minimum is 3 cycles, one for the bank arbiter, one for the RAM access
from the request registered in the bank and one for the RAM data through the
crossbar.

8. Reset
========

There is one clock domain, so reset covers the whole block. While the internal
reset is asserted every valid and ready output is low, no port takes a transfer,
warps are free, collector units are empty, tables and depths are zero and
credit counters are zero. RAM contents are not reset. The first cycle after
``ws_env_rst_n`` rises takes transfers normally. Every transfer in flight across
a port when reset is asserted is dropped on both sides, which is why every
attached model takes ``ws_env_rst_n``.

9. Performance Targets
======================

The targets are measured on one fixed workload, listed below, and the workload
is not tuned after measurement.

============================= ===================================================
Item                          Value
============================= ===================================================
Warps                         48 resident, 40 registers each, straight-line code
Mix                           70 % ALU, 10 % SFU, 15 % load, 5 % store
Sources                       one 10 %, two 60 %, three 30 % (mean 2.2), uniform over registers 0 to 39
Preamble                      each warp writes its 40 registers first, outside the measured window
Fetch                         4-cycle latency, one response per cycle per scheduler
ALU                           always a credit, fixed 4-cycle latency
SFU                           one credit every 2 cycles, latency uniform 8 to 24
LDST                          always a credit, accept after 1 cycle, part of the mask rejected on 10 % of requests, each accepted part of a load written back as one transfer, load latency uniform 20 to 60
Window                        20,000 cycles after a 2,000-cycle warm-up, fixed seeds
============================= ===================================================

The targets are listed below.

========================================= ===========================================
Target                                    Value
========================================= ===========================================
Single variant, instructions per cycle    at least 0.85
Dual variant, instructions per cycle      at least 1.6
Mean collection latency                   at most 1.5 cycles above the bank-free minimum (4.5 cycles)
========================================= ===========================================

10. Test Micro-ops
==================

The testbench gives the pass-through opcodes the meanings below. The block does
not depend on them. ``a``, ``b`` and ``c`` are sources 0, 1 and 2 of a lane.

======= ================ ====================================================
Unit    Opcode           Result
======= ================ ====================================================
ALU     0 MOV            ``imm``
ALU     1 ADD            ``a + b``
ALU     2 SUB            ``a - b``
ALU     3 AND            ``a & b``
ALU     4 OR             ``a | b``
ALU     5 XOR            ``a ^ b``
ALU     6 MAD            ``a * b + c``
ALU     7 ADDI           ``a + imm``
ALU     8 LANEID         lane number
ALU     9 WARPID         global warp number
ALU     10 SLT           1 when ``a < b`` unsigned, else 0
ALU     11 SEQ           1 when ``a == b``, else 0
ALU     12 SHL           ``a << b[4:0]``
ALU     13 SHR           ``a >> b[4:0]``
SFU     0 RCP            ``~a ^ 0x5A5A_5A5A``
SFU     1 ROT            ``a`` rotated left by 7, plus ``b``
SFU     2 HASH           ``(a * 0x9E37_79B1) ^ (b + c)``
LDST    0 LOAD           private word at ``a + imm``
LDST    1 STORE          ``b`` to the private word at ``a + imm``
LDST    2 LOAD_SHARED    shared word at ``(a + imm) mod 4096``
LDST    3 STORE_SHARED   ``b`` to the shared word at ``(a + imm) mod 4096``
======= ================ ====================================================

A private address selects one of 256 words of the thread's own memory, so
threads never share private words. Memory reads and writes happen when the LDST
unit accepts a lane. A word never written reads as a fixed hash of its address.
