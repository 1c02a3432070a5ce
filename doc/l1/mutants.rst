================================
Yucay-WS L1 Mutation Table
================================

1. Purpose
==========

Every row below is a deliberate bug planted to test the L1 testbenches. A
fault is applied only to a copy of the RTL under ``build/mutants_l1/<id>/``,
and the product source in ``rtl/`` is never changed. The test named in the row
is built from that copy and run. A test that fails on the fault kills it, and a
test that still passes lets it survive.

The rows are drawn and run by the same tool as the issue engine's table, with
the eligible lines, operators and kill rules of the Yucay-WS Mutation Table
(sections 2 and 3.1).

::

   dv/tools/mutants --block l1 draw 1   # add the rows of draw 1
   dv/tools/mutants --block l1 run      # run every row, record the results
   dv/tools/mutants --block l1 run --check

2. Draw
=======

The eligible lines of each unit are shuffled by GNU ``shuf`` with a random
source made from a fixed seed. The 30 rows are spread over the units roughly
by size and split evenly between control and data logic. A test named
``top:<name>`` is a top-level test of ``dv/l1/tests/tests.list`` run on seed
1, and any other test is the unit testbench of that name under ``dv/l1/unit``.

======= =========================== ============================================
Draw    Seed                        Units (control, data) and test
======= =========================== ============================================
1       ``yws-l1-mutants-draw-1``   req (2, 2) ``top:ops_each``,
                                    coalesce (3, 2) ``coalesce``,
                                    tag (2, 2) ``lookup``, prt (3, 2) ``lookup``,
                                    data (1, 2) ``top:random``,
                                    mem (1, 2) ``top:random``,
                                    resp (2, 2) ``resp``,
                                    csr (1, 1) ``top:csr_regs``
======= =========================== ============================================

3. Table
========

3.1 Tests given after a run
---------------------------

L03 and L04 survived ``top:ops_each`` and were given the request intake's
unit test, ``req``. L24 survived ``top:random``, whose memory model sends no
acknowledge error on its default settings, and was given ``top:fill_error``,
which reads the error count of each cause. ``top:protocol_errors`` kills it as
well. A unit's rows join ``make mutants-check`` once its test passes on the
unmutated RTL.

3.2 Waived rows
---------------

A row whose fault changes no output is waived with its reason here, and
``make mutants-check`` does not run it. L28 is the only waived row.

L28 resets a record's accepted flag to one instead of zero. The flag is read
only for a record that is valid or that the gather stage writes, and a record
becomes either only when it is opened, which writes the flag in both designs.
An accept that leaves for a record sets the flag in both designs as well.
Until a record is first opened, its flag therefore reaches no output. The row
survived ``resp`` and the whole top-level list of the RTL before the
progress-hold change, in which only ``perf_miss_stream`` failed, as it then
did without the fault. Its
equivalence is proved with eqy from the reset state of each design. The record
control flops are kept out of the cut points, so every partition that reads
them holds them whole and is proved by PDR. The proof passes on all 997
partitions, 317 of them by PDR. As a check of the setup, the same run with a
leaving accept clearing the flag instead finds 317 partitions that differ.

::

   dv/tools/mutants --block l1 run L28
   eqy -f -d build/eqy_l28 dv/l1/equiv/resp_l28.eqy

3.3 Rows
--------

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
   * - L01
     - rtl/l1/yws_l1_req.sv
     - 96
     - ``assign credit_send       = credit_pending_q != '0;``
     - ``assign credit_send       = credit_pending_q == '0;``
     - ne_to_eq
     - control
     - top:ops_each
     - killed
   * - L02
     - rtl/l1/yws_l1_req.sv
     - 265
     - ``assign lane_misaligned[lane] = op_checked && a1_q.mask[lane] && (address[1:0] != 2'b00);``
     - ``assign lane_misaligned[lane] = op_checked && a1_q.mask[lane] && (address[1:0] == 2'b00);``
     - ne_to_eq
     - control
     - top:ops_each
     - killed
   * - L03
     - rtl/l1/yws_l1_req.sv
     - 326
     - ``assign error_lane[k] = |(error_lowest & lanes_with_bit);``
     - ``assign error_lane[k] = |(error_lowest | lanes_with_bit);``
     - bitand_to_or
     - data
     - req
     - killed
   * - L04
     - rtl/l1/yws_l1_req.sv
     - 354
     - ``error_d.cause   = |(error_lowest & lane_misaligned) ? ERROR_MISALIGNED : ERROR_WINDOW;``
     - ``error_d.cause   = |(error_lowest & lane_misaligned) ? ERROR_WINDOW : ERROR_MISALIGNED;``
     - swap_arms
     - data
     - req
     - killed
   * - L05
     - rtl/l1/yws_l1_coalesce.sv
     - 218
     - ``assign need_slot = head_kind == ACCESS_GLOBAL;``
     - ``assign need_slot = head_kind != ACCESS_GLOBAL;``
     - eq_to_ne
     - data
     - coalesce
     - killed
   * - L06
     - rtl/l1/yws_l1_coalesce.sv
     - 252
     - ``assign fill_go = mem_co_fill_valid_c && (fill_urgent || !access_go || !fill_overlap);``
     - ``assign fill_go = mem_co_fill_valid_c || (fill_urgent || !access_go || !fill_overlap);``
     - and_to_or
     - control
     - coalesce
     - killed
   * - L07
     - rtl/l1/yws_l1_coalesce.sv
     - 285
     - ``remaining_q <= remaining & ~head_lanes;``
     - ``remaining_q <= remaining | ~head_lanes;``
     - bitand_to_or
     - control
     - coalesce
     - killed
   * - L08
     - rtl/l1/yws_l1_coalesce.sv
     - 133
     - ``line_tree[LEAVES+leaf] = lowest_lane[leaf] ? head.line[leaf] : '0;``
     - ``line_tree[LEAVES+leaf] = lowest_lane[leaf] ? '0 : head.line[leaf];``
     - swap_arms
     - control
     - coalesce
     - killed
   * - L09
     - rtl/l1/yws_l1_coalesce.sv
     - 125
     - ``assign global_lanes[lane] = remaining[lane] && |(lowest_lane & same_line[lane]);``
     - ``assign global_lanes[lane] = remaining[lane] || |(lowest_lane & same_line[lane]);``
     - and_to_or
     - data
     - coalesce
     - killed
   * - L10
     - rtl/l1/yws_l1_tag.sv
     - 347
     - ``reserved_q[s][w] <= 1'b0;``
     - ``reserved_q[s][w] <= 1'b1;``
     - zero_to_one
     - control
     - lookup
     - killed
   * - L11
     - rtl/l1/yws_l1_tag.sv
     - 235
     - ``(resource_cause_t2 != REJECT_HELD);``
     - ``(resource_cause_t2 == REJECT_HELD);``
     - ne_to_eq
     - control
     - lookup
     - killed
   * - L12
     - rtl/l1/yws_l1_tag.sv
     - 75
     - ``index |= onehot[w] ? way_t'(w) : '0;``
     - ``index |= onehot[w] ? '0 : way_t'(w);``
     - swap_arms
     - data
     - lookup
     - killed
   * - L13
     - rtl/l1/yws_l1_tag.sv
     - 395
     - ``hold_count_q  <= hold_start_t2 ? '0 : hold_count_q + 1'b1;``
     - ``hold_count_q  <= hold_start_t2 ? hold_count_q + 1'b1 : '0;``
     - swap_arms
     - data
     - lookup
     - killed
   * - L14
     - rtl/l1/yws_l1_prt.sv
     - 301
     - ``if (allocate_here) begin``
     - ``if (1'b1) begin``
     - enable_to_one
     - control
     - lookup
     - killed
   * - L15
     - rtl/l1/yws_l1_prt.sv
     - 301
     - ``end else if (release_onehot_t2[e]) begin``
     - ``end else if (1'b1) begin``
     - enable_to_one
     - control
     - lookup
     - killed
   * - L16
     - rtl/l1/yws_l1_prt.sv
     - 245
     - ``((lkp_prt_fill_sectors_t2 & entry_arrived_q[lkp_prt_fill_id_t2]) != '0));``
     - ``((lkp_prt_fill_sectors_t2 | entry_arrived_q[lkp_prt_fill_id_t2]) != '0));``
     - bitand_to_or
     - control
     - lookup
     - killed
   * - L17
     - rtl/l1/yws_l1_prt.sv
     - 109
     - ``index |= onehot[w] ? waiter_t'(w) : '0;``
     - ``index |= onehot[w] ? '0 : waiter_t'(w);``
     - swap_arms
     - data
     - lookup
     - killed
   * - L18
     - rtl/l1/yws_l1_prt.sv
     - 228
     - ``assign prt_lkp_read_id_t2      = prt_tag_entry_hit_t2 ? match_entry_t2 : free_entry_t2;``
     - ``assign prt_lkp_read_id_t2      = prt_tag_entry_hit_t2 ? free_entry_t2 : match_entry_t2;``
     - swap_arms
     - data
     - lookup
     - killed
   * - L19
     - rtl/l1/yws_l1_data.sv
     - 89
     - ``assign wdata = fill_bank_d1[b] ? cmd_d1.fill_data[b] : cmd_d1.data[b];``
     - ``assign wdata = fill_bank_d1[b] ? cmd_d1.data[b] : cmd_d1.fill_data[b];``
     - swap_arms
     - data
     - top:random
     - killed
   * - L20
     - rtl/l1/yws_l1_data.sv
     - 86
     - ``row = {1'b0, SHARED_ROW_W'(cmd_d1.fill_row)};``
     - ``row = {1'b1, SHARED_ROW_W'(cmd_d1.fill_row)};``
     - zero_to_one
     - data
     - top:random
     - killed
   * - L21
     - rtl/l1/yws_l1_data.sv
     - 80
     - ``if (fill_bank_d1[b]) begin``
     - ``if (1'b1) begin``
     - enable_to_one
     - control
     - top:random
     - killed
   * - L22
     - rtl/l1/yws_l1_mem.sv
     - 166
     - ``assign mem_co_writes_idle_c = (writes_q == '0) && !write_push;``
     - ``assign mem_co_writes_idle_c = (writes_q == '0) && write_push;``
     - drop_not
     - control
     - top:random
     - killed
   * - L23
     - rtl/l1/yws_l1_mem.sv
     - 152
     - ``assign ack_taken          = mem_l1_ack_valid_m && !ack_protocol_error;``
     - ``assign ack_taken          = mem_l1_ack_valid_m && ack_protocol_error;``
     - drop_not
     - data
     - top:random
     - killed
   * - L24
     - rtl/l1/yws_l1_mem.sv
     - 217
     - ``error_d.cause = ack_protocol_error ? ERROR_ACK_PROTOCOL : ERROR_ACK;``
     - ``error_d.cause = ack_protocol_error ? ERROR_ACK : ERROR_ACK_PROTOCOL;``
     - swap_arms
     - data
     - top:fill_error
     - killed
   * - L25
     - rtl/l1/yws_l1_resp.sv
     - 194
     - ``assign gather_lanes_d2 = pending_lanes_q | pending_zero_q;``
     - ``assign gather_lanes_d2 = pending_lanes_q & pending_zero_q;``
     - bitor_to_and
     - data
     - resp
     - killed
   * - L26
     - rtl/l1/yws_l1_resp.sv
     - 224
     - ``assign release_data_d2   = (pending_complete_q ? pending_d2 : '0) & record_accepted_q;``
     - ``assign release_data_d2   = (pending_complete_q ? pending_d2 : '0) | record_accepted_q;``
     - bitand_to_or
     - data
     - resp
     - killed
   * - L27
     - rtl/l1/yws_l1_resp.sv
     - 260
     - ``assign second_en = push_data_d2 && (queue_second == record_t'(i));``
     - ``assign second_en = push_data_d2 && (queue_second != record_t'(i));``
     - eq_to_ne
     - control
     - resp
     - killed
   * - L28
     - rtl/l1/yws_l1_resp.sv
     - 321
     - ``record_accepted_q[r] <= 1'b0;``
     - ``record_accepted_q[r] <= 1'b1;``
     - zero_to_one
     - control
     - resp
     - waived
   * - L29
     - rtl/l1/yws_l1_csr.sv
     - 171
     - ``ADDR_CTRL:       reg_writable = 1'b1;``
     - ``ADDR_CTRL:       reg_writable = 1'b0;``
     - one_to_zero
     - control
     - top:csr_regs
     - killed
   * - L30
     - rtl/l1/yws_l1_csr.sv
     - 183
     - ``assign l1_apb_prdata_x = (apb_access && !apb_l1_pwrite_x) ? reg_read_data : '0;``
     - ``assign l1_apb_prdata_x = (apb_access && !apb_l1_pwrite_x) ? '0 : reg_read_data;``
     - swap_arms
     - data
     - top:csr_regs
     - killed

4. Results
==========

Results are given in the README with the commit they were measured on.

.. draws done: 1
