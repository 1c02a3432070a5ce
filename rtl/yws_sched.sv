// ============================================================================
// yws_sched.sv : greedy-then-oldest warp scheduler and issue
// ============================================================================

module yws_sched
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    localparam int LW        = NUM_WARPS / NUM_SCHED
) (
    input logic clk,
    input logic rst_n,

    // Warp control
    input logic           wc_sch_launch_valid_x,
    input warp_t          wc_sch_launch_warp_x,
    input logic  [LW-1:0] wc_sch_active_x,

    // Head slots
    input logic        [LW-1:0] ib_sch_head_valid_i,
    input logic        [LW-1:0] ib_sch_head_slot_i,
    input pc_t         [LW-1:0] ib_sch_head_pc_i,
    input uop_t        [LW-1:0] ib_sch_head_uop_i,
    input slot_fault_e [LW-1:0] ib_sch_head_fault_i,

    // Slots behind the heads, read by the selection only
    input logic        [LW-1:0] ib_sch_other_valid_i,
    input pc_t         [LW-1:0] ib_sch_other_pc_i,
    // Only the kind and destination flag of the other slot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input uop_t        [LW-1:0] ib_sch_other_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_fault_e [LW-1:0] ib_sch_other_fault_i,

    // Scoreboard
    input logic [LW-1:0][SLOTS-1:0] sb_sch_dep_clear_i,
    input logic [LW-1:0][SLOTS-1:0] sb_sch_cross_i,
    input logic [LW-1:0]            sb_sch_free_valid_i,
    input logic [LW-1:0]            sb_sch_free_two_i,
    input tag_t [LW-1:0]            sb_sch_free_tag_i,

    // Stack
    input  mask_t       [LW-1:0] rs_sch_mask_i,
    input  pc_t         [LW-1:0] rs_sch_rpc_i,
    output logic        [LW-1:0] sch_rs_pop_request_i,
    input  logic                 rs_sch_pop_grant_valid_i,
    input  warp_t                rs_sch_pop_grant_warp_i,
    input  logic                 rs_sch_done_valid_x,
    input  warp_t                rs_sch_done_warp_x,
    output logic                 sch_rs_event_valid_i,
    input  logic                 rs_sch_event_ready_i,
    output ctrl_event_t          sch_rs_event_i,

    // Collector
    input  logic            oc_sch_cu_available_i,
    input  logic            oc_sch_cu_spare_i,
    input  logic            oc_sch_cu_hint_i,
    input  logic   [LW-1:0] oc_sch_cu_held_i,
    output logic            sch_oc_alloc_valid_i,
    output issue_t          sch_oc_alloc_i,

    // Instruction buffer
    output logic  sch_ib_pop_valid_i,
    output warp_t sch_ib_pop_warp_i,

    // Scoreboard issue
    output logic        sch_sb_issue_valid_i,
    output warp_t       sch_sb_issue_warp_i,
    output logic        sch_sb_issue_slot_i,
    output logic        sch_sb_issue_alloc_i,
    output reg_t        sch_sb_issue_dst_i,
    output tag_t        sch_sb_issue_tag_i,
    output lane_count_t sch_sb_issue_count_i,

    // Barrier arrival and head faults
    output logic   sch_wc_bar_valid_i,
    output warp_t  sch_wc_bar_warp_i,
    output logic   sch_wc_fault_valid_x,
    output fault_t sch_wc_fault_x,

    // Counters
    output logic sch_cr_issue_i
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic        [LW-1:0] ctrl_pending_q;
  logic        [LW-1:0] bar_wait_q;
  logic        [LW-1:0] greedy_q;
  logic        [LW-1:0] sel_q;
  logic                 sel_valid_q;

  logic        [LW-1:0] head_needs_cu_i;
  logic        [LW-1:0] head_needs_event_i;
  logic        [LW-1:0] head_is_bar_i;
  logic        [LW-1:0] head_is_nop_i;
  logic        [LW-1:0] head_is_exit_i;
  logic        [LW-1:0] head_sets_pending_i;
  logic        [LW-1:0] head_at_rpc_i;
  logic        [LW-1:0] head_live_i;
  logic        [LW-1:0] head_fault_act_i;
  logic        [LW-1:0] head_resource_i;
  logic        [LW-1:0] head_operands_i;
  logic        [LW-1:0] ready_now_i;

  logic        [LW-1:0] launch_onehot_x;
  logic        [LW-1:0] issue_select_i;
  logic                 issue_valid_i;

  logic                 take_cu_s;
  logic                 take_event_s;
  logic                 cu_next_s;
  logic                 event_next_s;
  logic        [LW-1:0] head_resource_s;
  logic        [LW-1:0] other_ready_s;
  logic        [LW-1:0] ready_sel_s;
  logic        [LW-1:0] greedy_s;
  logic        [LW-1:0] greedy_ready_s;
  logic                 greedy_hit_s;
  logic        [LW-1:0] oldest_grant_s;
  logic        [LW-1:0] sel_d;
  logic                 sel_valid_d;

  warp_t                issue_warp_i;
  logic                 issue_slot_i;
  pc_t                  issue_pc_i;
  uop_t                 issue_uop_i;
  mask_t                issue_mask_i;
  tag_t                 issue_tag_i;
  logic                 issue_needs_cu_i;
  logic                 issue_needs_event_i;
  logic                 issue_is_bar_i;
  logic                 issue_is_exit_i;

  logic        [LW-1:0] fault_select_x;
  warp_t                fault_warp_x;
  pc_t                  fault_pc_x;
  slot_fault_e          fault_cause_x;

  // ==========================================================================
  // Head decode and ready now (stage I)
  // ==========================================================================

  for (genvar w = 0; w < LW; w++) begin : g_head
    logic is_ctrl;
    logic is_bra;
    logic is_exit;
    logic dep_clear;

    assign is_ctrl = ib_sch_head_uop_i[w].unit == UNIT_CTRL;
    assign is_bra = is_ctrl && ib_sch_head_uop_i[w].opcode == CTRL_BRA;
    assign is_exit = is_ctrl && ib_sch_head_uop_i[w].opcode == CTRL_EXIT;
    assign dep_clear = sb_sch_dep_clear_i[w][ib_sch_head_slot_i[w]];

    // Instruction kind
    assign head_needs_cu_i[w] = !is_ctrl || (is_bra && ib_sch_head_uop_i[w].src_valid[0]);
    assign head_needs_event_i[w] = (is_bra && !ib_sch_head_uop_i[w].src_valid[0]) || is_exit;
    assign head_is_bar_i[w] = is_ctrl && ib_sch_head_uop_i[w].opcode == CTRL_BAR;
    assign head_is_nop_i[w] = is_ctrl && ib_sch_head_uop_i[w].opcode == CTRL_NOP;
    assign head_is_exit_i[w] = is_exit;
    assign head_sets_pending_i[w] = is_bra || is_exit;

    // Reconvergence and eligibility
    assign head_at_rpc_i[w] = ib_sch_head_valid_i[w] && ib_sch_head_pc_i[w] == rs_sch_rpc_i[w];
    assign head_live_i[w] = wc_sch_active_x[w] && ib_sch_head_valid_i[w] &&
                            !ctrl_pending_q[w] && !bar_wait_q[w];

    assign sch_rs_pop_request_i[w] = head_live_i[w] && head_at_rpc_i[w];

    assign head_fault_act_i[w] = head_live_i[w] &&
                                 !head_at_rpc_i[w] &&
                                 ib_sch_head_fault_i[w] != SLOT_OK;

    // Ready terms
    assign head_operands_i[w] = dep_clear &&
                                (!ib_sch_head_uop_i[w].dst_valid || sb_sch_free_valid_i[w]);

    assign head_resource_i[w] = (head_needs_cu_i[w] && oc_sch_cu_available_i) ||
                                (head_needs_event_i[w] && rs_sch_event_ready_i) ||
                                (head_is_bar_i[w] && !oc_sch_cu_held_i[w]) ||
                                head_is_nop_i[w];

    assign ready_now_i[w] = head_live_i[w] &&
                            !head_at_rpc_i[w] &&
                            ib_sch_head_fault_i[w] == SLOT_OK &&
                            head_operands_i[w] &&
                            head_resource_i[w];
  end

  // ==========================================================================
  // Issue of the selected warp (stage I)
  // ==========================================================================

  // A selected warp whose head is not ready now is dropped without effect
  assign issue_select_i = sel_q & ready_now_i;
  assign issue_valid_i  = |issue_select_i;

  always_comb begin
    issue_warp_i        = '0;
    issue_slot_i        = 1'b0;
    issue_pc_i          = '0;
    issue_uop_i         = '0;
    issue_mask_i        = '0;
    issue_tag_i         = '0;
    issue_needs_cu_i    = 1'b0;
    issue_needs_event_i = 1'b0;
    issue_is_bar_i      = 1'b0;
    issue_is_exit_i     = 1'b0;
    for (int w = 0; w < LW; w++) begin
      if (issue_select_i[w]) begin
        issue_warp_i        = issue_warp_i | warp_t'(w);
        issue_slot_i        = issue_slot_i | ib_sch_head_slot_i[w];
        issue_pc_i          = issue_pc_i | ib_sch_head_pc_i[w];
        issue_uop_i         = issue_uop_i | ib_sch_head_uop_i[w];
        issue_mask_i        = issue_mask_i | rs_sch_mask_i[w];
        issue_tag_i         = issue_tag_i | sb_sch_free_tag_i[w];
        issue_needs_cu_i    = issue_needs_cu_i | head_needs_cu_i[w];
        issue_needs_event_i = issue_needs_event_i | head_needs_event_i[w];
        issue_is_bar_i      = issue_is_bar_i | head_is_bar_i[w];
        issue_is_exit_i     = issue_is_exit_i | head_is_exit_i[w];
      end
    end
  end

  // Instruction buffer pop
  assign sch_ib_pop_valid_i = issue_valid_i;
  assign sch_ib_pop_warp_i = issue_warp_i;

  // Scoreboard entry
  assign sch_sb_issue_valid_i = issue_valid_i;
  assign sch_sb_issue_warp_i = issue_warp_i;
  assign sch_sb_issue_slot_i = issue_slot_i;
  assign sch_sb_issue_alloc_i = issue_valid_i && issue_uop_i.dst_valid;
  assign sch_sb_issue_dst_i = issue_uop_i.dst;
  assign sch_sb_issue_tag_i = issue_tag_i;
  assign sch_sb_issue_count_i = popcount(issue_mask_i);

  // Collector unit
  assign sch_oc_alloc_valid_i = issue_valid_i && issue_needs_cu_i;

  always_comb begin
    sch_oc_alloc_i      = '0;
    sch_oc_alloc_i.warp = issue_warp_i;
    sch_oc_alloc_i.pc   = issue_pc_i;
    sch_oc_alloc_i.uop  = issue_uop_i;
    sch_oc_alloc_i.mask = issue_mask_i;
    sch_oc_alloc_i.tag  = issue_tag_i;
  end

  // Stack event
  assign sch_rs_event_valid_i = issue_valid_i && issue_needs_event_i;

  always_comb begin
    sch_rs_event_i         = '0;
    sch_rs_event_i.warp    = issue_warp_i;
    sch_rs_event_i.is_exit = issue_is_exit_i;
    sch_rs_event_i.pc      = issue_pc_i;
    sch_rs_event_i.target  = issue_uop_i.imm;
  end

  // Barrier arrival
  assign sch_wc_bar_valid_i = issue_valid_i && issue_is_bar_i;
  assign sch_wc_bar_warp_i = issue_warp_i;

  assign sch_cr_issue_i = issue_valid_i;

  // ==========================================================================
  // Readiness for the next cycle (stage S)
  // ==========================================================================

  // Resources the selected head takes if it issues. The terms use the
  // selection register rather than the issue, to keep the collector's unit
  // availability off the path to the issue decision.
  assign take_cu_s    = |(sel_q & head_needs_cu_i);
  assign take_event_s = |(sel_q & head_needs_event_i);
  assign cu_next_s    = take_cu_s ? oc_sch_cu_spare_i : oc_sch_cu_hint_i;
  assign event_next_s = rs_sch_event_ready_i && !take_event_s;

  // A warp in stage I is judged by its other slot, as if its head issues now.
  // The head must not stop the warp (BRA, EXIT, BAR), and an entry it
  // allocates must not be named by the other slot.
  for (genvar w = 0; w < LW; w++) begin : g_next
    logic other_ctrl;
    logic other_bra;
    logic other_needs_cu;
    logic other_needs_event;
    logic other_is_bar;
    logic other_is_nop;
    logic other_dep_clear;
    logic other_crossed;
    logic other_entry;
    logic other_resource;

    assign head_resource_s[w] = (head_needs_cu_i[w] && cu_next_s) ||
                                (head_needs_event_i[w] && event_next_s) ||
                                (head_is_bar_i[w] && !oc_sch_cu_held_i[w]) ||
                                head_is_nop_i[w];

    assign other_ctrl = ib_sch_other_uop_i[w].unit == UNIT_CTRL;
    assign other_bra = other_ctrl && ib_sch_other_uop_i[w].opcode == CTRL_BRA;
    assign other_needs_cu = !other_ctrl || (other_bra && ib_sch_other_uop_i[w].src_valid[0]);
    assign other_needs_event = (other_bra && !ib_sch_other_uop_i[w].src_valid[0]) ||
                               (other_ctrl && ib_sch_other_uop_i[w].opcode == CTRL_EXIT);
    assign other_is_bar = other_ctrl && ib_sch_other_uop_i[w].opcode == CTRL_BAR;
    assign other_is_nop = other_ctrl && ib_sch_other_uop_i[w].opcode == CTRL_NOP;

    assign other_dep_clear = sb_sch_dep_clear_i[w][!ib_sch_head_slot_i[w]];
    assign other_crossed = ib_sch_head_uop_i[w].dst_valid &&
                           sb_sch_cross_i[w][ib_sch_head_slot_i[w]];

    // Two entries when both slots write
    assign other_entry = !ib_sch_other_uop_i[w].dst_valid ||
                         (ib_sch_head_uop_i[w].dst_valid ? sb_sch_free_two_i[w] :
                                                           sb_sch_free_valid_i[w]);

    assign other_resource = (other_needs_cu && cu_next_s) ||
                            (other_needs_event && event_next_s) ||
                            (other_is_bar && !head_needs_cu_i[w] && !oc_sch_cu_held_i[w]) ||
                            other_is_nop;

    assign other_ready_s[w] = ib_sch_other_valid_i[w] &&
                              ib_sch_other_fault_i[w] == SLOT_OK &&
                              !head_sets_pending_i[w] &&
                              !head_is_bar_i[w] &&
                              ib_sch_other_pc_i[w] != rs_sch_rpc_i[w] &&
                              other_dep_clear &&
                              !other_crossed &&
                              other_entry &&
                              other_resource;

    // The warp in stage I needs its head ready now as well
    always_comb begin
      if (sel_q[w]) begin
        ready_sel_s[w] = ready_now_i[w] && other_ready_s[w];
      end else begin
        ready_sel_s[w] = head_live_i[w] &&
                         !head_at_rpc_i[w] &&
                         ib_sch_head_fault_i[w] == SLOT_OK &&
                         head_operands_i[w] &&
                         head_resource_s[w];
      end
    end
  end

  // ==========================================================================
  // Greedy-then-oldest selection (stage S)
  // ==========================================================================

  always_comb begin
    launch_onehot_x = '0;
    for (int w = 0; w < LW; w++) begin
      launch_onehot_x[w] = wc_sch_launch_valid_x && int'(wc_sch_launch_warp_x) == w;
    end
  end

  // Launch order
  yws_age_matrix #(
      .N(LW)
  ) u_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .age_alloc_x  (launch_onehot_x),
      .age_request_x(ready_sel_s),
      .age_grant_x  (oldest_grant_s),
      // Only the oldest-request grant is used here
      /* verilator lint_off PINCONNECTEMPTY */
      .age_older_x  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The warp issuing now is the greedy warp of the next cycle
  assign greedy_s       = issue_valid_i ? sel_q : greedy_q;
  assign greedy_ready_s = greedy_s & ready_sel_s;
  assign greedy_hit_s   = |greedy_ready_s;
  assign sel_d          = greedy_hit_s ? greedy_ready_s : oldest_grant_s;
  assign sel_valid_d    = |ready_sel_s;

  // Selection register
  logic sel_en;

  assign sel_en = sel_valid_d || sel_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q       <= '0;
      sel_valid_q <= 1'b0;
    end else if (sel_en) begin
      sel_q       <= sel_d;
      sel_valid_q <= sel_valid_d;
    end
  end

  // ==========================================================================
  // Head fault action
  // ==========================================================================

  // Lowest faulting warp
  yws_lowest_set #(
      .N(LW)
  ) u_fault_pick (
      .set_request_x(head_fault_act_i),
      .set_lowest_x (fault_select_x),
      .set_any_x    (sch_wc_fault_valid_x)
  );

  always_comb begin
    fault_warp_x  = '0;
    fault_pc_x    = '0;
    fault_cause_x = SLOT_OK;
    for (int w = 0; w < LW; w++) begin
      if (fault_select_x[w]) begin
        fault_warp_x  = fault_warp_x | warp_t'(w);
        fault_pc_x    = fault_pc_x | ib_sch_head_pc_i[w];
        fault_cause_x = slot_fault_e'(fault_cause_x | ib_sch_head_fault_i[w]);
      end
    end
  end

  always_comb begin
    sch_wc_fault_x      = '0;
    sch_wc_fault_x.warp = fault_warp_x;
    sch_wc_fault_x.pc   = fault_pc_x;
    if (fault_cause_x == SLOT_BAD_OP) begin
      sch_wc_fault_x.status = STATUS_BAD_OPCODE;
    end else begin
      sch_wc_fault_x.status = STATUS_REG_RANGE;
    end
  end

  // ==========================================================================
  // Per-warp state
  // ==========================================================================

  // Greedy warp
  logic greedy_en;

  assign greedy_en = issue_valid_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      greedy_q <= '0;
    end else if (greedy_en) begin
      greedy_q <= issue_select_i;
    end
  end

  // Control pending
  // Launch clears first, then done. A pop grant and its done may land in the
  // same cycle, and the bit must then end up clear.
  for (genvar w = 0; w < LW; w++) begin : g_pending
    logic pending_set;
    logic pending_clear;
    logic pending_en;
    logic pending_d;

    assign pending_set   = (issue_select_i[w] && head_sets_pending_i[w]) ||
                           (rs_sch_pop_grant_valid_i &&
                            int'(rs_sch_pop_grant_warp_i) == w);
    assign pending_clear = rs_sch_done_valid_x && int'(rs_sch_done_warp_x) == w;
    assign pending_en = pending_set || pending_clear || launch_onehot_x[w];
    assign pending_d = pending_set && !pending_clear && !launch_onehot_x[w];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_pending_q[w] <= 1'b0;
      end else if (pending_en) begin
        ctrl_pending_q[w] <= pending_d;
      end
    end
  end

  // Barrier wait
  // A warp that issued BAR is held here until warp control shows it inactive,
  // because warp control may apply the arrival a cycle or more later. The
  // issue requires ACTIVE, so set and clear never meet.
  for (genvar w = 0; w < LW; w++) begin : g_barrier
    logic wait_set;
    logic wait_clear;
    logic wait_en;
    logic wait_d;

    assign wait_set   = issue_select_i[w] && head_is_bar_i[w];
    assign wait_clear = !wc_sch_active_x[w] || launch_onehot_x[w];
    assign wait_en    = wait_set || wait_clear;
    assign wait_d     = wait_set && !wait_clear;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bar_wait_q[w] <= 1'b0;
      end else if (wait_en) begin
        bar_wait_q[w] <= wait_d;
      end
    end
  end

endmodule
