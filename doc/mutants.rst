=============================
Yucay-WS Mutation Table
=============================

1. Purpose
==========

Every row below is a deliberate bug planted to test the testbenches. A fault
is applied only to a copy of the RTL under ``build/mutants/<id>/``, and the
product source in ``rtl/`` is never changed. The unit test named in the row is
built from that copy and run. A test that fails on the fault kills it, and a
test that still passes lets it survive. A surviving fault marks a hole in the
verification, which is closed by a new test or by an equivalence proof.

The faults are drawn and run by ``dv/tools/mutants`` as shown below.

::

   dv/tools/mutants draw 1              # add the rows of draw 1
   dv/tools/mutants run                 # run every row, record the results
   dv/tools/mutants run --check --tests ibuf,stack

2. Draw
=======

2.1 Eligible lines
------------------

A line is eligible when at least one operator of section 2.2 applies to its
code. Comments, declarations, module and instance port lists, assertions,
system tasks, loop headers and reset conditions are not eligible. Lines in a
condition (``if``, ``case``) and lines that drive a handshake, enable or state
signal are control logic, and every other line is data logic.

2.2 Operators
-------------

The fault of a row is one operator from the fixed list in the table below,
chosen by the seeded hash of the file and line among the operators that apply.
Only the first match on the line is changed.

================= ======================================== =================
Operator          Change                                   Example
================= ======================================== =================
``eq_to_ne``      ``==`` becomes ``!=``                    compare
``ne_to_eq``      ``!=`` becomes ``==``                    compare
``and_to_or``     ``&&`` becomes ``||``                    condition
``or_to_and``     ``||`` becomes ``&&``                    condition
``bitor_to_and``  binary ``|`` becomes ``&``               mask merge
``bitand_to_or``  binary ``&`` becomes ``|``               mask filter
``drop_not``      a ``!`` is removed                       condition
``lt_to_le``      ``<`` becomes ``<=``                     bound
``gt_to_ge``      ``>`` becomes ``>=``                     bound
``ge_to_gt``      ``>=`` becomes ``>``                     bound
``plus1_to_2``    ``+ 1`` or ``+ 1'b1`` becomes ``+ 2``    counter
``minus1_to_2``   ``- 1`` or ``- 1'b1`` becomes ``- 2``    counter
``one_to_zero``   ``1'b1`` becomes ``1'b0``                constant
``zero_to_one``   ``1'b0`` becomes ``1'b1``                constant
``swap_arms``     the two arms of ``?:`` are exchanged     select
``enable_to_one`` the signal in ``if (en) begin`` is 1'b1  flop enable
================= ======================================== =================

2.3 Draws
---------

The eligible lines of each unit are shuffled by GNU ``shuf`` with a random
source made from a fixed seed, so every draw can be repeated. The 30 rows are
spread over the units roughly by size and split evenly between control and
data logic. The collector files were drawn second, after they stopped
changing. A later draw only adds rows. The split of selection and issue
removed the lines of M06 (warp control), M10 (instruction buffer) and M26
(dispatch), so those rows left the table, and draw 3 adds one row for each in
the same unit and of the same kind. Rows whose lines only moved keep their
identity with the new line number.

======= ======================== ===========================================
Draw    Seed                     Units (control, data)
======= ======================== ===========================================
1       ``yws-mutants-draw-1``   stack (2, 2), warp_ctrl (2, 2), ibuf (2, 1),
                                 sched (1, 1), csr (1, 1), scoreboard (1, 1),
                                 writeback (1, 1), fifo (0, 1)
2       ``yws-mutants-draw-2``   collector files and age matrix (5, 5)
3       ``yws-mutants-draw-3``   warp_ctrl (1, 0), ibuf (1, 0),
                                 collector files and age matrix (0, 1)
======= ======================== ===========================================

3. Mutants
==========

3.1 Kill rules
--------------

A unit test passes when its run exits 0, prints the line ``TEST PASSED`` and
prints no ``%Error``. A mutant is killed only by a failing check, that is a
testbench check, a bound checker assertion or the testbench cycle watchdog. A
build error, a wall-clock time-out of 1,800 s or a simulator error such as a
loop that does not converge is no kill. A row that does not build, or whose
line is gone from the RTL, leaves the table.

3.2 Waived rows
---------------

A row that survives because its fault changes no output is waived with its
reason here, and ``make mutants-check`` does not run it. M31 is the only
waived row. It enables the barrier, finish and retire counts of a CTA slot in
every cycle instead of only while the slot is busy or being opened. While the
slot is idle its release is gated off and no warp of it can arrive, finish or
retire, so every count is written with its own value, and the launch that
opens the slot again clears the counts in either case. The fault therefore
changes no output. It was recorded as killed in a run made before the launch
port was decoded, and the later check found it surviving.

3.3 Table
---------

The table below lists every row with the result of its last recorded run.

.. list-table::
   :name: mutant-table
   :header-rows: 1
   :widths: 5 14 5 27 27 9 7 8 8

   * - Id
     - File
     - Line
     - Old text
     - New text
     - Operator
     - Kind
     - Test
     - Result
   * - M01
     - rtl/yws_stack.sv
     - 519
     - ``done_valid     = 1'b1;``
     - ``done_valid     = 1'b0;``
     - one_to_zero
     - control
     - stack
     - killed
   * - M02
     - rtl/yws_stack.sv
     - 476
     - ``ram_access    = 1'b1;``
     - ``ram_access    = 1'b0;``
     - one_to_zero
     - control
     - stack
     - killed
   * - M03
     - rtl/yws_stack.sv
     - 236
     - ``assign branch_not_taken = oc_rs_branch_d.active & ~oc_rs_branch_d.taken;``
     - ``assign branch_not_taken = oc_rs_branch_d.active | ~oc_rs_branch_d.taken;``
     - bitand_to_or
     - data
     - stack
     - killed
   * - M04
     - rtl/yws_stack.sv
     - 612
     - ``ctx_rpc_q[w]   <= launch_hit ? RPC_BASE : ctx_rpc_d;``
     - ``ctx_rpc_q[w]   <= launch_hit ? ctx_rpc_d : RPC_BASE;``
     - swap_arms
     - data
     - stack
     - killed
   * - M05
     - rtl/yws_warp_ctrl.sv
     - 403
     - ``if (end_hit_x[w]) begin``
     - ``if (1'b1) begin``
     - enable_to_one
     - control
     - warp_ctrl
     - killed
   * - M07
     - rtl/yws_warp_ctrl.sv
     - 328
     - ``arrival_count = arrival_count + 1'b1;``
     - ``arrival_count = arrival_count + 1'b0;``
     - one_to_zero
     - data
     - warp_ctrl
     - killed
   * - M08
     - rtl/yws_warp_ctrl.sv
     - 317
     - ``assign retire_inc = retire_fire_x && int'(retire_q.cta) == c;``
     - ``assign retire_inc = retire_fire_x || int'(retire_q.cta) == c;``
     - and_to_or
     - data
     - warp_ctrl
     - killed
   * - M09
     - rtl/yws_ibuf.sv
     - 155
     - ``fill_hit_r[w] = rsp_hit_r[w] && (rsp_tag_r.epoch == epoch_q[w]) && !restart_hit_x[w];``
     - ``fill_hit_r[w] = rsp_hit_r[w] || (rsp_tag_r.epoch == epoch_q[w]) && !restart_hit_x[w];``
     - and_to_or
     - control
     - ibuf
     - killed
   * - M11
     - rtl/yws_ibuf.sv
     - 355
     - ``fetch_pc_d   = launch_hit_x[w] ? wc_ib_launch_pc_x : rs_ib_redirect_pc_x;``
     - ``fetch_pc_d   = launch_hit_x[w] ? rs_ib_redirect_pc_x : wc_ib_launch_pc_x;``
     - swap_arms
     - data
     - ibuf
     - killed
   * - M12
     - rtl/yws_sched.sv
     - 213
     - ``issue_warp_i        = issue_warp_i | warp_t'(w);``
     - ``issue_warp_i        = issue_warp_i & warp_t'(w);``
     - bitor_to_and
     - data
     - sched
     - killed
   * - M13
     - rtl/yws_sched.sv
     - 181
     - ``(head_needs_event_i[w] && rs_sch_event_ready_i) ||``
     - ``(head_needs_event_i[w] || rs_sch_event_ready_i) ||``
     - and_to_or
     - control
     - sched
     - killed
   * - M14
     - rtl/yws_csr.sv
     - 190
     - ``assign count_clear = ctrl_write && apb_ws_pwdata_x[CTRL_COUNT_CLEAR];``
     - ``assign count_clear = ctrl_write || apb_ws_pwdata_x[CTRL_COUNT_CLEAR];``
     - and_to_or
     - control
     - csr
     - killed
   * - M15
     - rtl/yws_csr.sv
     - 185
     - ``assign ws_apb_prdata_x = (apb_access && !apb_ws_pwrite_x) ? reg_read_data : '0;``
     - ``assign ws_apb_prdata_x = (apb_access && !apb_ws_pwrite_x) ? '0 : reg_read_data;``
     - swap_arms
     - data
     - csr
     - killed
   * - M16
     - rtl/yws_scoreboard.sv
     - 218
     - ``assign entry_en = alloc_en | release_hit_w[w][e];``
     - ``assign entry_en = alloc_en & release_hit_w[w][e];``
     - bitor_to_and
     - control
     - scoreboard
     - killed
   * - M17
     - rtl/yws_scoreboard.sv
     - 166
     - ``assign other_flags_r          = flags_q[fill_index_r][!ib_sb_fill_slot_r];``
     - ``assign other_flags_r          = flags_q[fill_index_r][ib_sb_fill_slot_r];``
     - drop_not
     - data
     - scoreboard
     - killed
   * - M18
     - rtl/yws_writeback.sv
     - 262
     - ``assign urgent_target = bank_head_target[b] & head_urgent;``
     - ``assign urgent_target = bank_head_target[b] | head_urgent;``
     - bitand_to_or
     - data
     - writeback
     - killed
   * - M19
     - rtl/yws_writeback.sv
     - 267
     - ``assign candidate_above = candidate & priority_q;``
     - ``assign candidate_above = candidate | priority_q;``
     - bitand_to_or
     - control
     - writeback
     - killed
   * - M20
     - rtl/yws_fifo.sv
     - 80
     - ``read_ptr_q <= read_ptr_q + 1'b1;``
     - ``read_ptr_q <= read_ptr_q + 2;``
     - plus1_to_2
     - data
     - writeback
     - killed
   * - M21
     - rtl/yws_oc_units.sv
     - 258
     - ``if (alloc_en) begin``
     - ``if (1'b1) begin``
     - enable_to_one
     - control
     - collector
     - killed
   * - M22
     - rtl/yws_oc_units.sv
     - 233
     - ``requested_q <= alloc_en ? '0 : requested_q | arb_grant_c1[u];``
     - ``requested_q <= alloc_en ? '0 : requested_q & arb_grant_c1[u];``
     - bitor_to_and
     - control
     - collector
     - killed
   * - M23
     - rtl/yws_oc_accept.sv
     - 111
     - ``count_q <= push_valid_x ? count_q + COUNT_ONE : count_q - COUNT_ONE;``
     - ``count_q <= push_valid_x ? count_q - COUNT_ONE : count_q + COUNT_ONE;``
     - swap_arms
     - data
     - collector
     - killed
   * - M24
     - rtl/yws_oc_units.sv
     - 241
     - ``present_q <= alloc_en ? '0 : present_d;``
     - ``present_q <= alloc_en ? present_d : '0;``
     - swap_arms
     - control
     - collector
     - killed
   * - M25
     - rtl/yws_oc_dispatch.sv
     - 59
     - ``candidate_x[u] = port_unit_x[u] & unit_ready_x[u] & (|(unit_kind_x[u] & target_ok_x));``
     - ``candidate_x[u] = port_unit_x[u] | unit_ready_x[u] & (|(unit_kind_x[u] & target_ok_x));``
     - bitand_to_or
     - control
     - collector
     - killed
   * - M27
     - rtl/yws_oc_units.sv
     - 308
     - ``assign unit_ready_x[u] = valid_q & (state_q == CU_READY) & ~|older_warp_q[u];``
     - ``assign unit_ready_x[u] = valid_q & (state_q != CU_READY) & ~|older_warp_q[u];``
     - eq_to_ne
     - control
     - collector
     - killed
   * - M28
     - rtl/yws_oc_units.sv
     - 149
     - ``alloc_row        = alloc_row | alloc_row_x[p];``
     - ``alloc_row        = alloc_row & alloc_row_x[p];``
     - bitor_to_and
     - data
     - collector
     - killed
   * - M29
     - rtl/yws_oc_units.sv
     - 157
     - ``alloc_kind[alloc_issue.uop.unit] = 1'b1;``
     - ``alloc_kind[alloc_issue.uop.unit] = 1'b0;``
     - one_to_zero
     - data
     - collector
     - killed
   * - M30
     - rtl/yws_oc_units.sv
     - 148
     - ``alloc_bank       = alloc_bank | alloc_bank_x[p];``
     - ``alloc_bank       = alloc_bank & alloc_bank_x[p];``
     - bitor_to_and
     - data
     - collector
     - killed
   * - M31
     - rtl/yws_warp_ctrl.sv
     - 371
     - ``end else if (count_en) begin``
     - ``end else if (1'b1) begin``
     - enable_to_one
     - control
     - warp_ctrl
     - waived
   * - M32
     - rtl/yws_ibuf.sv
     - 180
     - ``if (rsp_uop_r.opcode == CTRL_BRA) begin``
     - ``if (rsp_uop_r.opcode != CTRL_BRA) begin``
     - eq_to_ne
     - control
     - ibuf
     - killed
   * - M33
     - rtl/yws_oc_units.sv
     - 150
     - ``alloc_older_warp = alloc_older_warp | stay_same_warp_x[p];``
     - ``alloc_older_warp = alloc_older_warp & stay_same_warp_x[p];``
     - bitor_to_and
     - data
     - collector
     - killed

4. Results
==========

4.1 Summary
-----------

Every row was run once with the flags of section 5. The table below counts
the rows of each unit by result. Rows on ``yws_fifo.sv`` are run by the
writeback test, and rows on the age matrix, register file and operand
collector files by the collector test.

============== ====== ====== ======== ======== =======
Unit           Rows   Killed Survived No-build No test
============== ====== ====== ======== ======== =======
ibuf           3      3      0        0        0
scoreboard     2      2      0        0        0
stack          4      4      0        0        0
warp_ctrl      4      3      1        0        0
writeback      3      3      0        0        0
csr            2      2      0        0        0
sched          2      2      0        0        0
collector      10     10     0        0        0
**Total**      30     29     1        0        0
============== ====== ====== ======== ======== =======

The surviving row is M31, which is waived (section 3.2). Of the 29 kills, 20
came from a testbench check, 8 from a bound checker assertion (M12, M13, M15,
M16, M19, M20, M23, M25) and one from the testbench cycle watchdog (M24, after
80,000 cycles). The scheduler rows were run after its unit testbench was
added, and that testbench also kills both faults when its checker is left out.
The unmutated RTL passes all eight unit tests with the same flags.

5. Build and Run Time
=====================

A mutant build is a full Verilator build of the unit testbench from the copy,
so the C++ compile sets the cost. The flags are those of the unit tests in the
``Makefile`` without coverage, and the C++ compiler runs at ``-O0``. ``--timing`` stays because every testbench
drives its clock with a delay. The table below gives the measured wall times
of the unmutated tests on the shared machine, at a load average of 5 to 11.

============== ================ ================ ==========
Unit           Build -O1 (s)    Build -O0 (s)    Run (s)
============== ================ ================ ==========
ibuf           246              138              1 to 2
scoreboard     212              130              5 to 20
stack          326              137              1 to 6
warp_ctrl      76                                2
writeback      168                               0
csr            34                                0
collector                       76               12
============== ================ ================ ==========

The C++ compile at ``-O0`` halves the build time and costs little run time,
because the unit runs are short. With three mutants in flight (``xargs -P 3``,
two compile jobs each) the 18 kills of draw 1 took 417 s of wall time and
all 28 kills took 925 s, at a load average near 10. The sum of the single
mutant times was 1166 s for draw 1. M24 alone runs 250 s to 440 s before the
cycle watchdog kills it. In CI the rows run beside the proofs at a lower
priority, where M24 passed 900 s, so the wall-clock time-out is set to
1,800 s.

6. Continuous Integration
=========================

A unit's rows join CI once its unit test passes, and all eight unit tests pass
now. CI runs ``make mutants-check``, which builds and runs every row recorded
as killed and fails when one of them is no longer killed. The table itself is
changed only by ``make mutants``.

.. draws done: 1 2 3
