=========================
Yucay-WS Design Review
=========================

1. Scope
========

The plan of the block was reviewed before design work by reviewers who had no
part in it and were given only the requirements and the plan. They worked
concrete cases through it, recomputed its budgets and reported the faults they
could show. A second reading of the plan against the requirements added five
cases. Every finding below was fixed in the plan before the RTL was written,
and the fix is part of the specification (Yucay-WS Interface Specification).

2. Findings
===========

Each finding is listed below with its failing case, its severity, the fix and
the test or run that covers it. Test names are top-level tests of
``dv/tests/tests.list``, run on both variants, unless a unit testbench or a
make target is named. Every covering test named below passes in the current
regression (``make test``).

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A loop back edge issues at the end of a divergent if, fetch-ahead puts
       the reconvergence PC at the head, and the pop acts before the branch
       resolves, so the other lanes run the loop. A fill fault behind a BRA or
       EXIT acts on a PC that no thread reaches.
     - High
     - A control-pending bit per warp, set at BRA or EXIT issue and at pop
       start, cleared when the event and its redirect are done. While set, the
       head is ignored for issue, pop and fault.
     - ``directed_dowhile_end_of_if``, ``directed_fault_after_exit``
   * - DR-2
     - The instruction at the reconvergence PC issues under the taken mask
       while the pop waits for the stack RAM, then issues again under the
       merged mask. The instruction after an EXIT issues under exited lanes.
     - High
     - A head at the current reconvergence PC is never ready. EXIT sets
       control-pending.
     - ``directed_arm_ends_before_rpc``, ``directed_exit_if_then_work``
   * - DR-3
     - Every divergent loop iteration pushes two entries, so a loop with a
       lane-dependent trip count overflows after eight divergent passes.
     - High
     - The reconvergence entry is pushed only when ``R`` differs from the
       current reconvergence PC, and the path entry only when neither
       ``pc + 1`` nor ``T`` equals ``R``. Overflow counts the entries needed.
     - ``directed_div_loop32``, ``directed_div_nested16``,
       ``directed_div_overflow``, unit test ``stack``
   * - DR-4
     - All lanes exit while divergent. The second EXIT pops to an empty mask at
       depth 0 and the warp never finishes, or it finishes at depth 0 with live
       lanes waiting in entries.
     - High
     - A warp finishes exactly when its exited mask covers its launch mask.
       The stack never pops below depth 0.
     - ``directed_exit_both_arms``, ``directed_exit_if_then_work``,
       ``directed_exit_depth3``, unit test ``stack``
   * - DR-5
     - An LDST unit is still the oldest ready unit the cycle after its
       dispatch and dispatches again, so 64 lanes write back and the
       pending-write entry is released early.
     - High
     - An LDST unit is not ready from its dispatch until its accept response.
       A nonempty reject mask makes it ready again.
     - Collector checker assertion (one request outstanding per unit), all
       tests with LDST traffic
   * - DR-6
     - Reset in mid-traffic leaves a stale accept and a stale writeback that
       hit a relaunched warp. A valid-only accept port cannot refuse a transfer
       in reset.
     - High
     - The accept port has ready, low in reset. Every attached model shares
       the block's reset and drops its transfers. A writeback to a free entry
       is dropped and logged.
     - ``reset_mid``, ``reset_first_cycle``, ``reset_alone``
   * - DR-7
     - With writes taking a contended bank first, a read loses its slot with
       probability 0.21 per cycle and the mean collection latency comes to
       about 1.8 cycles above the minimum against 1.5 allowed.
     - High
     - Reads win. Each writeback input has a four-entry FIFO whose head writes
       when its bank grants no read, and wins when the FIFO is full or the
       head has waited 8 cycles. Release stays at the RAM write.
     - ``perf`` (collection latency), ``directed_wb_contention``, unit test
       ``writeback``
   * - DR-8
     - One writeback per lane puts 4.8 writes per load on the banks and caps
       the rate at 0.52 (single) and 1.03 (dual) instructions per cycle.
     - Medium
     - The performance workload writes each accepted part of a load back as
       one transfer. Other groupings stay legal and are tested.
     - ``perf``, ``straight`` (random lane groups)
   * - DR-9
     - In the dual variant a fixed-priority collector allocation gives
       scheduler 0 twelve units and scheduler 1 four, for 1.50 to 1.57
       instructions per cycle against 1.6.
     - Medium
     - A contested unit goes to the scheduler holding fewer units, with the
       cap of 12 kept.
     - ``perf`` on the dual variant
   * - DR-10
     - Eight collector units leave almost no margin for 0.85 instructions per
       cycle.
     - Medium
     - A unit is freed when its instruction moves into the port output
       register. Since the two-stage issue (PR-3) it is offered again from the
       next cycle, and the selection stage counts a unit expected to free in
       its own cycle.
     - ``perf`` on the single variant
   * - DR-11
     - Dispatch was a combinational path from a pipe ready through the
       selection and a 3,000-bit mux to the outputs.
     - Medium
     - Credits per pipe and a registered payload per port. Pipe inputs are
       registered before selection.
     - ``make synth`` timing report of the single variant, before the
       two-stage issue. Paths from the credit and accept inputs ended in
       registers with 1,397 ps of slack and the dispatch outputs left
       registers with 1,422 ps, at the slow corner before placement. The
       current figures are in the README.
   * - DR-12
     - The workload and the random tests read registers never written, which
       the model cannot predict.
     - Medium
     - Register contents are undefined at launch. Every program writes before
       reading and the model reports a read of a never-written register as a
       test-program error.
     - Model check in every top-level test
   * - SR-1
     - A warp stores to ``X`` and exits while its store waits for replay.
       EXIT does not wait for collector units, the warp counts as finished and
       releases a barrier, and another warp loads ``X`` before the replayed
       store is accepted.
     - High
     - A finished or faulted warp counts towards its CTA barrier only when it
       leaves DRAIN, that is when it holds no collector unit, no pending write
       and no fetch in flight.
     - ``directed_barrier_store_exit``, unit test ``warp_ctrl``
   * - SR-2
     - A loop with a divergent ``continue`` pushes one path entry per pass with
       the same PC and reconvergence PC, and overflows after 15 passes at one
       level of nesting.
     - High
     - A path entry equal to the top entry in PC and reconvergence PC is
       merged into it and needs no new entry.
     - ``directed_div_continue_break``, unit test ``stack``
   * - SR-3
     - Pipes reset by the raw reset return credits while the block's own
       synchronized reset still holds the credit counters, and those credits
       are lost for good.
     - High
     - The block outputs its synchronized reset (``ws_env_rst_n``) and every
       attached model must take it.
     - ``reset_first_cycle`` (credits granted in the first cycle after
       ``ws_env_rst_n`` rises)
   * - SR-4
     - A warp waiting at a barrier faults on its next slot, counts as both
       arrived and finished, and releases the barrier early.
     - High
     - A slot fault acts only when the warp is running, never in BARRIER.
     - ``directed_barrier_fault``, unit test ``warp_ctrl``
   * - SR-5
     - The instruction at the reconvergence PC names a register out of range.
       The fault acts at the head while the not-taken lanes still wait in
       their path entry, so their instructions never run.
     - High
     - A head at the current reconvergence PC only starts a pop. Its fault
       acts once it is reached with a PC that differs from the current
       reconvergence PC.
     - ``directed_fault_at_rpc``

3. Review of the Two-Stage Issue
================================

Splitting selection from issue, registering the register-file ports and
registering the launch, fetch-response and barrier inputs changed the
architecture, so the new pipeline was reviewed in the same way before its RTL
was merged. The reviewer had no part in the change and worked from the
requirements, the plan and the proposed pipeline. The findings are listed
below in the same form as section 2.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - A write chosen in C1 stays at its FIFO head until the RAM write in C2.
       The next C1 sees the same head with its bank still free and chooses it
       again, so it is written and released twice and the entry behind it is
       popped without a write.
     - High
     - A head in flight is never chosen again. The entry behind it competes
       in its place, and a full FIFO whose head is written takes a new
       writeback at the same edge.
     - Writeback checker assertion (every FIFO entry written exactly once),
       unit test ``writeback``, ``directed_wb_contention``
   * - PR-2
     - BAR issues, and the slot behind it holds a register-range fault. Warp
       control applies the arrival a cycle late, so the fault acts while the
       warp still looks ACTIVE, the warp counts as arrived and finished, and
       the barrier releases a warp that is still running.
     - High
     - The scheduler holds a warp that issued BAR for issue, pop start and
       head fault until warp control shows it not active. Warp control keeps
       every arrived warp out of ACTIVE for at least one cycle.
     - Scheduler and warp-control checker assertions, unit tests ``sched``
       (BAR held for two extra cycles) and ``warp_ctrl``,
       ``directed_barrier_fault``
   * - PR-3
     - With units offered only one cycle after they free, a selection stage
       that sees no free unit picks nothing and the unit waits another cycle
       for the issue stage. Every reuse then costs two cycles and the single
       variant falls to about 0.80 instructions per cycle.
     - High
     - The collector gives stage S a hint that also counts a unit expected to
       free in the current cycle, from registered terms only, so a unit freed
       in cycle ``t`` is allocated in ``t + 1``.
     - ``perf`` on both variants (figures in the README)
   * - PR-4
     - The fetch arbiter no longer masks a warp restarted in the same cycle,
       so a request and a redirect update the fetch PC, the slots and the
       epoch in one cycle, an order that had never run.
     - Medium
     - The redirect or launch takes the fetch PC, the epoch and the slots,
       and the in-flight count still takes the request, whose response
       returns with the old epoch and is dropped.
     - Unit test ``ibuf`` (requests picked in a restart cycle),
       ``redirect_in_select``
   * - PR-5
     - The greedy pointer lags one cycle, so stage S prefers the warp issued
       two cycles ago over the warp in stage I and breaks the stated issue
       order.
     - Medium
     - Stage S takes the warp in stage I as the greedy warp, and the
       specification states the choice as one made a cycle ahead and checked
       again at issue.
     - Unit test ``sched`` (selection against its own model)
   * - PR-6
     - With units offered from registered state, one free unit of 16 means 15
       held, which never splits evenly, so the alternating tie of the dual
       offer rule can no longer occur.
     - Low
     - The specification and the RTL drop the tie rule.
     - Collector checker (offer rule every cycle), unit test ``collector``
       (dual offer checked every cycle)
