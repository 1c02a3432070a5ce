=============================
Yucay-WS Protocol Models
=============================

1. Models
=========

Two Murphi models check the protocols of the block against the rules of the
Yucay-WS Interface Specification (sections 2.5, 2.6, 4.1, 5 and 8) and the
Yucay-WS Microarchitecture (sections 3 and 5). They are explicit-state models
checked with Rumur, and they model the specification, not the RTL. Every field
that is idle (a free unit, a free entry, an empty slot or queue position) is
undefined, so idle values never split states.

The files are listed below.

=================================== ==============================================
File                                Content
=================================== ==============================================
``dv/murphi/yws_ldst_replay.m``     LDST accept, replay, writeback and release
``dv/murphi/yws_scoreboard.m``      Scoreboard fill, issue and release, per cycle
``dv/murphi/run_models.sh``         Generates, compiles and runs both checkers
=================================== ==============================================

``run_models.sh [out_dir]`` writes the generated C, the checkers and their logs
to ``build/model`` unless another folder is given. Each checker is compiled with
``cc -O2 -mcx16``, runs with two threads and stuttering deadlock detection, and
is stopped after 300 s. The script exits non-zero if a tool is missing, if a
checker reports an error, a deadlock or a liveness failure, or if it is cut off.
Its last line is ``N passed, N failed``. Rumur is installed from the Debian
package ``rumur``.

2. LDST Replay Model
====================

2.1 Contents
------------

The model holds one LDST port with its accept FIFO, the collector units, the
pending-write table of each warp, and the LDST unit as its environment. Each
warp runs the same three instructions and is relaunched when it has drained.
The program is listed below.

===== ======================= ===================================================
PC    Instruction             Purpose
===== ======================= ===================================================
0     load ``r0``             Pending-write entry, accept, replay and writeback
1     store of ``r0``         RAW on the load, replay with operands kept
2     load ``r0``             WAW on PC 0, WAR on PC 1
===== ======================= ===================================================

The steps of the model are listed below. Each is one atomic rule.

=================== ==============================================================
Step                Behaviour
=================== ==============================================================
Issue               A free unit (lowest first) takes the warp's next instruction.
                    A load takes the warp's free entry with lanes remaining equal
                    to the popcount of the launch mask. Issue waits while an entry
                    names the store's source or the load's destination.
Collect             The unit reads its source once. Operands are kept across
                    every replay.
Dispatch            A ready unit with no older unit of its warp sends one request
                    and pushes its number into the accept FIFO. A unit waiting
                    for its accept is not ready. Any ready unit may go first.
LDST decision       The oldest undecided request gets any reject subset of its
                    mask. Accepted load lanes become owed writebacks.
Accept response     The head decision reaches the block. An empty reject frees
                    the unit. Otherwise the unit mask becomes the reject mask and
                    the unit is ready again.
Writeback           Any nonempty subset of the owed lanes of an entry is written.
                    Lanes remaining drop by its popcount and the entry is
                    released at zero.
Relaunch            A warp past PC 2 with no unit and no entry restarts with any
                    nonzero mask.
Reset               Once per run, while a request or a pending write is
                    outstanding. Units, FIFO, entries, requests, decisions and
                    owed lanes are cleared on both sides, and both warps
                    relaunch with any masks.
=================== ==============================================================

A decision may reach the block after some of its lanes have been written back,
because the interface does not order the two.

2.2 Size
--------

The model uses the smallest size at which two requests are outstanding on the
port together, as listed below. One warp is not enough, because its younger
units wait behind the one awaiting its accept.

=============================== ======= =========================================
Item                            Value   Reason
=============================== ======= =========================================
Warps                           2       Two requests in the accept FIFO at once
Collector units                 2       One request from each warp
Lanes                           2       Partial rejects and split writebacks
Pending-write entries per warp  1       The program never has two writes pending
Whole-mask rejects              1       Per instruction, so progress is checkable
Resets                          1       A reset leads back to the launch states
=============================== ======= =========================================

2.3 Properties
--------------

The checks are listed below by the name the checker reports. A message that the
receiving state does not expect is an error.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Check
     - Kind
     - Meaning
   * - second request from one unit
     - assertion
     - At most one request per unit
   * - one request per waiting unit
     - invariant
     - A unit waits exactly while its number is in the accept FIFO
   * - accept FIFO matches requests
     - invariant
     - The FIFO and the LDST unit hold the same requests in the same order
   * - accept out of request order
     - assertion
     - Each accept goes to the unit of the oldest request
   * - accept with no request outstanding
     - error
     - No accept without a request
   * - accept for a unit not waiting
     - assertion
     - Only a waiting unit takes an accept
   * - lane accepted twice
     - assertion
     - The lanes accepted for one instruction are disjoint
   * - lane lost at accept
     - assertion
     - A unit is freed only when every lane of its mask was accepted
   * - writeback to a free entry
     - error
     - No writeback after the release, nor across a reset
   * - lane written twice
     - assertion
     - Each accepted lane is written exactly once
   * - lanes remaining below zero
     - assertion
     - Never more lanes written than the entry counts
   * - release before every lane written
     - assertion
     - The entry is released only when every lane is written, and only once
   * - lanes remaining match lanes unwritten
     - invariant
     - The counter equals the lanes still to be written
   * - owed lanes belong to a live entry
     - invariant
     - No writeback is owed to a released entry
   * - read of an unwritten register
     - assertion
     - The program writes before it reads
   * - operand read out of program order
     - assertion
     - A read sees the youngest older write of each lane
   * - write out of program order
     - assertion
     - A write follows the older write of the same register
   * - warp completes
     - liveness
     - From every state each warp can finish its program
   * - entry released
     - liveness
     - From every state each entry can be released

Liveness here means that a path exists on which the LDST unit accepts, so the
checks hold when the LDST unit eventually accepts. The bound on whole-mask
rejects keeps the state space finite and does not hide a deadlock, because the
liveness properties ask only for one path.

2.4 Left out
------------

The parts of the block outside the model are listed below.

================================== ==============================================
Left out                           Reason
================================== ==============================================
Second port, dual variant          Ports share no accept FIFO or unit state
Credits, output register           They delay a dispatch but never reorder it
ALU and SFU traffic                No accept response, covered by the scoreboard
                                   model
Divergence                         The mask is fixed for each launch
Write FIFOs, bank arbitration      A writeback is applied at its RAM write, where
                                   the release happens
Store data and memory              The store's operand is checked when read,
                                   and it is never read again
Unit age order                     Any ready unit may dispatch, which includes
                                   the oldest-first choice
================================== ==============================================

3. Scoreboard Model
===================

3.1 Contents
------------

The model holds one warp in one scheduler: the two instruction slots with their
head pointer, the reservation pointer, the fetch requests in flight with their
epoch, the pending-write table, the control-pending bit, and the stack as its
environment. Every rule step is one clock cycle in which all inputs are chosen
together, so the same-cycle rules are exercised directly.

The inputs of a cycle are listed below.

=================== ==============================================================
Input               Choice
=================== ==============================================================
Fetch request       Taken when valid slots plus requests in flight are below two.
                    It reserves the slot at the reservation pointer.
Fetch response      None, dropped (old epoch, or met by a redirect), or a fill of
                    any micro-op: a branch with or without a condition, or an
                    operation reading zero, one or two registers with or without
                    a destination.
Issue               Only when the head is ready, with 1 or 2 active lanes. A
                    branch is chosen to fall through or to redirect.
Release             None, or one pending entry written with 1 or 2 lanes.
Stack               Done, redirect and done, or redirect now and done later,
                    while control-pending is set. A redirecting branch always
                    redirects.
=================== ==============================================================

The rules applied in the cycle are listed below.

=================== ==============================================================
Rule                Behaviour
=================== ==============================================================
Ready               Head valid, control-pending clear, dependency mask empty, and
                    a free entry (registered state) if the head has a destination
Issue               Pop the head, allocate the lowest free entry with the lane
                    count, set the new entry's bit in the other slot if that
                    slot is valid and reads or writes the register, set
                    control-pending for a branch
Release             Lanes remaining drop, and at zero the entry is freed and its
                    bit cleared in both slots
Fill                Mask from the entries valid at the end of the cycle, which
                    holds the entry allocated in the cycle and not the entry
                    released in it
Redirect            Both slots invalid, epoch toggled, reservation pointer set to
                    the head pointer
=================== ==============================================================

3.2 Size
--------

The size of the model is listed below. Two entries and three registers is the
smallest table in which an instruction can wait for a free entry while no
pending write names its registers.

=============================== ======= =========================================
Item                            Value   Reason
=============================== ======= =========================================
Warps                           1       The tables and same-cycle rules are per
                                        warp
Slots                           2       As built
Pending-write entries           2       Table full with a register still free
Registers                       3       One more than the entries
Lanes                           2       Partial releases
Sources per micro-op            2       A mask with two bits from sources
=============================== ======= =========================================

Registers are a scalarset, so register renaming is folded by symmetry
reduction.

3.3 Properties
--------------

The checks are listed below by the name the checker reports. RAW and WAW are
judged against the writes still owed by the pipes, which the model keeps apart
from the table.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Check
     - Kind
     - Meaning
   * - RAW: source written by an older instruction
     - assertion
     - No issue while an older write to a source is owed
   * - WAW: destination written by an older instruction
     - assertion
     - No issue while an older write to the destination is owed
   * - issue past an unresolved taken branch
     - assertion
     - Nothing fetched behind a redirecting branch issues
   * - release of an entry the pipes do not owe
     - assertion
     - A release names a pending entry of the same register
   * - no free entry
     - error
     - An issue with a destination finds a free entry
   * - fill into a valid slot
     - assertion
     - A fill never overwrites a slot
   * - dependency bits name valid entries
     - invariant
     - No bit of a valid slot names a free entry
   * - table matches writes owed
     - invariant
     - Register and lanes remaining agree with the pipes
   * - head holds the oldest micro-op
     - invariant
     - Slots issue in fetch order
   * - reserved slots are free
     - invariant
     - A live request reserves an empty slot
   * - control pending while a branch is unresolved
     - invariant
     - The bit is set exactly while a branch is outstanding
   * - table drains with a ready head
     - liveness
     - From every state every entry can be released and the head can become
       ready

3.4 Left out
------------

The parts of the block outside the model are listed below.

================================== ==============================================
Left out                           Reason
================================== ==============================================
Second warp                        Two warps share only the issue and fetch
                                   arbiters, and the state count would be
                                   roughly squared
Third source                       The mask is an OR of compares per register
Two releases in one cycle          They name different entries, whose updates
                                   are independent
Pops and EXIT                      They set and clear the same control-pending
                                   bit as a branch
Faults, warp states, collector     Outside the scoreboard protocol
Register values                    Order is judged from the owed writes
================================== ==============================================

4. Decisions
============

Writing the models required the decisions below. Each is consistent with the
specification, and the ones marked as new are not stated there.

==== ======================================================== =================
No.  Decision                                                 Status
==== ======================================================== =================
1    A load writeback may arrive before the accept response   New
     that accepted its lanes. The entry can then be released
     and taken again while the unit still waits, which is
     safe because accepts are matched by FIFO order, never
     by tag.
2    Whole-mask rejects are bounded by the LDST unit. The     Stated
     models prove progress only for a bounded number.
3    The launch mask is nonzero. Under an empty mask a load   Stated, needs a
     takes an entry with zero lanes remaining that no         launch checker
     writeback ever releases.
4    Write-after-read safety for a replayed store comes only  Stated
     from in-order dispatch per warp. The scoreboard has no
     WAR check.
5    The issue-time bit update applies only to a slot that    New
     was valid at the start of the cycle. A slot filled in
     the same cycle takes the fill mask, which already holds
     the new entry.
6    The mask of an invalid slot is undefined, and a fill     New
     writes the whole mask.
7    A redirect sets the reservation pointer to the head      New
     pointer. A request that handshakes in the redirect
     cycle carries the old epoch and never fills a slot.
8    A branch issues with control-pending set, and the stack  Stated
     redirect comes in the done cycle or earlier.
==== ======================================================== =================

5. Results
==========

Both models were run with ``run_models.sh`` on an eight-core machine shared
with other jobs, with two checker threads. The results are listed below.

=================== ============ ============ ========= ==========================
Model               States       Rules fired  Run time  Result
=================== ============ ============ ========= ==========================
LDST replay         267,788      1,954,260    26 s      No error, liveness proved
Scoreboard          115,520      1,865,176    52 s      No error, liveness proved
=================== ============ ============ ========= ==========================

To show that the checks can fail, each model was also run with one rule changed.
Every run below stopped at the first error, in one second or less.

======================================== ================================== ========
Change                                   First error                        States
======================================== ================================== ========
Empty launch mask allowed                deadlock                           11,649
Unit waiting for its accept is ready     second request from one unit       147
No wait behind an older unit of the warp operand read out of program order  14,839
Reset clears the block but not the LDST  owed lanes belong to a live entry  312
No new-entry bit for the other slot      RAW                                1,236
Control-pending ignored at issue         issue past an unresolved branch    586
Reservation pointer kept at a redirect   head holds the oldest micro-op     1,194
Release leaves the slot bits set         dependency bits name valid entries 1,288
Free-entry condition removed             no free entry                      3,212
======================================== ================================== ========

6. Counterexamples and Top-Level Tests
======================================

Each counterexample is listed below with the top-level test that should
reproduce it. The first and the seventh come from decisions 3 and 7, and the
others from rules already in the specification.

==== ===================================================== ==========================================
No.  Counterexample                                        Top-level test
==== ===================================================== ==========================================
1    Both warps launch with mask 0. Each load takes an     Launch a warp with mask 0 running ``LOAD
     entry with no lanes, the LDST unit accepts nothing,   r0; STORE r0; EXIT``. The launch checker
     and the entry is never released, so the second load   must flag it. Without the checker the
     waits forever.                                        warp never leaves DRAIN.
2    A load is dispatched and dispatched again before its  Loads with the accept delayed by 3 or more
     accept response.                                      cycles while LDST credits are free. The
                                                           checker allows one request per unit.
3    The store waits for its operand while the younger     Store of ``r1`` followed by a load into
     load into the same register dispatches, is accepted   ``r1``, with the store's read delayed by
     and writes, so the store sends the new value.         bank conflicts. Memory must hold the old
                                                           ``r1``.
4    Reset with a load accepted and not written back,      Reset with loads and stores in flight,
     with an LDST unit that keeps its state. The old       relaunch, and a load in the first cycle
     writeback reaches the relaunched warp.                after reset.
5    A writer issues while the other slot holds a branch   A writer followed by a conditional branch
     on its register. The branch was filled earlier and    on its result, both filled before the
     misses the new entry's bit, so it issues too early.   writer issues (issue held back by a full
                                                           collector).
6    A redirecting branch issues and the micro-op fetched  Directed do-while at the end of an if,
     behind it issues before the redirect.                 with short fetch latency, and ``a; EXIT;
                                                           b``.
7    A redirect arrives while a fetch response is still    An unconditional branch with fetch latency
     in flight. New requests reserve slots from the old    of 3 or more cycles, whose target starts
     pointer, the second target instruction lands at the   with a dependent pair (``r1 = r0 + 1;
     head, and it issues before the first.                 r2 = r1 + 1``). Check ``r2``.
8    An entry is freed while a slot still holds its bit,   A load and a consumer filled before the
     and the slot never becomes ready.                     load completes. The consumer must issue.
9    The head with a destination issues with the table     Seven independent loads with destinations
     full.                                                 and long latency. The seventh waits for a
                                                           release.
==== ===================================================== ==========================================
