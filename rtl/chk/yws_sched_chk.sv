// ============================================================================
// yws_sched_chk.sv : scheduler issue and control-pending assertions
// ============================================================================

module yws_sched_chk
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    localparam int LW        = NUM_WARPS / NUM_SCHED
) (
    input logic clk,
    // Reset is read by disable iff as well as by the async flops of the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Unit ports
    input logic                            wc_sch_launch_valid_x,
    input warp_t                           wc_sch_launch_warp_x,
    input logic        [LW-1:0]            wc_sch_active_x,
    input logic        [LW-1:0]            ib_sch_head_valid_i,
    input logic        [LW-1:0]            ib_sch_head_slot_i,
    input uop_t        [LW-1:0]            ib_sch_head_uop_i,
    input slot_fault_e [LW-1:0]            ib_sch_head_fault_i,
    input pc_t         [LW-1:0]            ib_sch_head_pc_i,
    input logic        [LW-1:0]            sb_sch_free_valid_i,
    input logic        [LW-1:0][SLOTS-1:0] sb_sch_dep_clear_i,
    input logic        [LW-1:0]            oc_sch_cu_held_i,
    input logic                            oc_sch_cu_available_i,
    input logic                            rs_sch_event_ready_i,
    input logic        [LW-1:0]            sch_rs_pop_request_i,
    input logic                            rs_sch_pop_grant_valid_i,
    input warp_t                           rs_sch_pop_grant_warp_i,
    input logic                            rs_sch_done_valid_x,
    input warp_t                           rs_sch_done_warp_x,
    input logic                            sch_rs_event_valid_i,
    input logic                            sch_oc_alloc_valid_i,
    input logic                            sch_ib_pop_valid_i,
    input logic                            sch_sb_issue_valid_i,
    input logic                            sch_sb_issue_alloc_i,
    input warp_t                           sch_sb_issue_warp_i,
    input logic                            sch_wc_bar_valid_i,
    input warp_t                           sch_wc_bar_warp_i,
    input logic                            sch_wc_fault_valid_x,
    input fault_t                          sch_wc_fault_x,
    input logic                            sch_cr_issue_i,

    // Internal state
    input logic [LW-1:0] ctrl_pending_q,
    input logic [LW-1:0] bar_wait_q,
    input logic [LW-1:0] greedy_q,
    input logic [LW-1:0] sel_q,
    input logic          sel_valid_q,
    input logic [LW-1:0] head_at_rpc_i,
    input logic [LW-1:0] issue_select_i,
    input logic          issue_valid_i
);

  // ==========================================================================
  // Derived terms
  // ==========================================================================

  logic [LW-1:0] head_bad_ctrl_x;
  logic [LW-1:0] bar_onehot_x;
  logic [LW-1:0] alloc_onehot_x;
  logic [LW-1:0] grant_onehot_x;
  logic [LW-1:0] done_onehot_x;
  logic [LW-1:0] fault_onehot_x;
  logic          fault_pc_match_x;
  logic [LW-1:0] head_dep_clear_x;
  logic [LW-1:0] head_fault_x;
  logic [LW-1:0] launch_onehot_x;
  logic [LW-1:0] bar_armed_q;

  function automatic logic [LW-1:0] warp_onehot(input warp_t warp);
    logic [LW-1:0] onehot;
    for (int w = 0; w < LW; w++) begin
      onehot[w] = int'(warp) == w;
    end
    return onehot;
  endfunction

  assign bar_onehot_x   = warp_onehot(sch_wc_bar_warp_i);
  assign alloc_onehot_x = warp_onehot(sch_sb_issue_warp_i);
  assign grant_onehot_x = warp_onehot(rs_sch_pop_grant_warp_i);
  assign done_onehot_x  = warp_onehot(rs_sch_done_warp_x);
  assign fault_onehot_x = warp_onehot(sch_wc_fault_x.warp);

  always_comb begin
    fault_pc_match_x = 1'b0;
    for (int w = 0; w < LW; w++) begin
      if (fault_onehot_x[w]) begin
        fault_pc_match_x = ib_sch_head_fault_i[w] != SLOT_OK &&
                           ib_sch_head_pc_i[w] == sch_wc_fault_x.pc &&
                           (sch_wc_fault_x.status == STATUS_BAD_OPCODE) ==
                           (ib_sch_head_fault_i[w] == SLOT_BAD_OP);
      end
    end
  end

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      head_dep_clear_x[w] = sb_sch_dep_clear_i[w][ib_sch_head_slot_i[w]];
      head_fault_x[w]     = ib_sch_head_fault_i[w] != SLOT_OK;
      launch_onehot_x[w]  = wc_sch_launch_valid_x && int'(wc_sch_launch_warp_x) == w;
    end
  end

  // A warp is released from a barrier once warp control has shown it
  // inactive, so the arming is tracked apart from the unit's own hold.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_armed_q <= '0;
    end else begin
      for (int w = 0; w < LW; w++) begin
        if (!wc_sch_active_x[w] || launch_onehot_x[w]) begin
          bar_armed_q[w] <= 1'b0;
        end else if (sch_wc_bar_valid_i && bar_onehot_x[w]) begin
          bar_armed_q[w] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      head_bad_ctrl_x[w] = ib_sch_head_valid_i[w] &&
                           ib_sch_head_uop_i[w].unit == UNIT_CTRL &&
                           ib_sch_head_uop_i[w].opcode > OPCODE_W'(CTRL_BAR) &&
                           ib_sch_head_fault_i[w] == SLOT_OK;
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      issue_select_i
  ) && (issue_valid_i == |issue_select_i))
  else $error("sched: more than one warp selected or valid mismatch");

  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sel_q) && (sel_valid_q == |sel_q))
  else $error("sched: selection register not one-hot or valid mismatch");

  a_issue_selected :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_select_i & ~sel_q) == '0)
  else $error("sched: issue of a warp that was not selected");

  a_issue_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (issue_select_i & (head_fault_x | ~head_dep_clear_x)) == '0)
  else $error("sched: issue of a head with a fault or a pending dependency");

  a_cancel_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !issue_valid_i |-> !sch_ib_pop_valid_i && !sch_sb_issue_valid_i && !sch_sb_issue_alloc_i &&
                       !sch_oc_alloc_valid_i && !sch_rs_event_valid_i && !sch_wc_bar_valid_i &&
                       !sch_cr_issue_i)
  else $error("sched: a cancelled selection had an issue effect");

  a_cancel_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_valid_i |=> $stable(
      greedy_q
  ) && (bar_wait_q & ~$past(
      bar_wait_q
  )) == '0)
  else $error("sched: a cancelled selection changed the greedy warp or a barrier hold");

  a_cancel_no_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !issue_valid_i && !rs_sch_pop_grant_valid_i |=> (ctrl_pending_q & ~$past(
      ctrl_pending_q
  )) == '0)
  else $error("sched: control-pending set without an issue or a pop grant");

  a_bar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_select_i & bar_armed_q) == '0)
  else $error("sched: a warp issued again after BAR before its release");

  a_issue_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_cr_issue_i == issue_valid_i &&
    sch_ib_pop_valid_i == issue_valid_i &&
    sch_sb_issue_valid_i == issue_valid_i)
  else $error("sched: issue pulses disagree");

  a_issue_active :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_select_i & ~wc_sch_active_x) == '0)
  else $error("sched: issue from a warp that is not ACTIVE");

  a_issue_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_select_i & ctrl_pending_q) == '0)
  else $error("sched: issue from a control-pending warp");

  a_issue_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (issue_select_i & ~ib_sch_head_valid_i) == '0)
  else $error("sched: issue without a valid head");

  a_issue_not_at_rpc :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_select_i & head_at_rpc_i) == '0)
  else $error("sched: head at the current rpc issued");

  a_bar_no_cu :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_wc_bar_valid_i |-> (oc_sch_cu_held_i & bar_onehot_x) == '0)
  else $error("sched: BAR issued while the warp holds a collector unit");

  a_alloc_available :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_oc_alloc_valid_i |-> oc_sch_cu_available_i)
  else $error("sched: collector allocation without a free unit");

  a_event_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rs_event_valid_i |-> rs_sch_event_ready_i)
  else $error("sched: stack event without ready");

  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_sb_issue_alloc_i |-> (sb_sch_free_valid_i & alloc_onehot_x) != '0)
  else $error("sched: pending-write allocation without a free entry");

  a_ctrl_defined :
  assert property (@(posedge clk) disable iff (!rst_n) head_bad_ctrl_x == '0)
  else $error("sched: undefined CTRL opcode in a head slot without a fault");

  // ==========================================================================
  // Control pending and pops
  // ==========================================================================

  a_pop_request_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_rs_pop_request_i & ~(wc_sch_active_x & ib_sch_head_valid_i &
                              ~ctrl_pending_q & ~bar_wait_q & head_at_rpc_i)) == '0)
  else $error("sched: pop request outside the head-at-rpc rule");

  a_grant_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_sch_pop_grant_valid_i |-> (ctrl_pending_q & grant_onehot_x) == '0)
  else $error("sched: pop granted to a control-pending warp");

  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_sch_done_valid_x |-> (ctrl_pending_q & done_onehot_x) != '0 ||
                            (rs_sch_pop_grant_valid_i &&
                             rs_sch_pop_grant_warp_i == rs_sch_done_warp_x))
  else $error("sched: done for a warp with no event outstanding");

  // ==========================================================================
  // Head faults
  // ==========================================================================

  a_fault_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_wc_fault_valid_x |-> (fault_onehot_x & wc_sch_active_x & ~ctrl_pending_q &
                              ~bar_wait_q & ~head_at_rpc_i) != '0 &&
                             fault_pc_match_x)
  else $error("sched: head fault outside the fault action rule");

  a_fault_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_wc_fault_valid_x |-> (issue_select_i & fault_onehot_x) == '0)
  else $error("sched: a faulting warp issued in the same cycle");

endmodule

bind yws_sched yws_sched_chk #(.NUM_SCHED(NUM_SCHED)) u_chk (.*);
