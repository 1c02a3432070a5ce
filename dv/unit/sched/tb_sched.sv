// ============================================================================
// tb_sched.sv : warp scheduler unit testbench
// ============================================================================

module tb_sched_env
  import yws_pkg::*;
#(
    parameter int    NUM_SCHED     = 1,
    parameter int    SEED          = 1,
    parameter int    RANDOM_RUNS   = 2,
    parameter int    RANDOM_CYCLES = 20000,
    parameter string NAME          = "single"
) (
    input  logic clk,
    output logic done
);

  localparam int LW = NUM_WARPS / NUM_SCHED;
  localparam int NUM_KINDS = 9;

  // Directed warps, all away from warp 0
  localparam int WARP_A = 3;
  localparam int WARP_B = 1;
  localparam int WARP_C = LW - 1;
  localparam int WARP_D = LW / 2;

  typedef enum int {
    KIND_ALU      = 0,
    KIND_SFU      = 1,
    KIND_LDST     = 2,
    KIND_BRA_COND = 3,
    KIND_BRA_JUMP = 4,
    KIND_EXIT     = 5,
    KIND_BAR      = 6,
    KIND_NOP      = 7,
    KIND_BAD_OP   = 8
  } kind_e;

  typedef enum int {
    WARP_FREE,
    WARP_LAUNCHED,
    WARP_ACTIVE,
    WARP_ARRIVING,
    WARP_PARKED
  } warp_state_e;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                            rst_n;
  logic                            wc_sch_launch_valid_x;
  warp_t                           wc_sch_launch_warp_x;
  logic        [LW-1:0]            wc_sch_active_x;
  logic        [LW-1:0]            ib_sch_head_valid_i;
  logic        [LW-1:0]            ib_sch_head_slot_i;
  pc_t         [LW-1:0]            ib_sch_head_pc_i;
  uop_t        [LW-1:0]            ib_sch_head_uop_i;
  slot_fault_e [LW-1:0]            ib_sch_head_fault_i;
  logic        [LW-1:0]            ib_sch_other_valid_i;
  pc_t         [LW-1:0]            ib_sch_other_pc_i;
  uop_t        [LW-1:0]            ib_sch_other_uop_i;
  slot_fault_e [LW-1:0]            ib_sch_other_fault_i;
  logic        [LW-1:0][SLOTS-1:0] sb_sch_dep_clear_i;
  logic        [LW-1:0][SLOTS-1:0] sb_sch_cross_i;
  logic        [LW-1:0]            sb_sch_free_valid_i;
  logic        [LW-1:0]            sb_sch_free_two_i;
  tag_t        [LW-1:0]            sb_sch_free_tag_i;
  mask_t       [LW-1:0]            rs_sch_mask_i;
  pc_t         [LW-1:0]            rs_sch_rpc_i;
  logic        [LW-1:0]            sch_rs_pop_request_i;
  logic                            rs_sch_pop_grant_valid_i;
  warp_t                           rs_sch_pop_grant_warp_i;
  logic                            rs_sch_done_valid_x;
  warp_t                           rs_sch_done_warp_x;
  logic                            sch_rs_event_valid_i;
  logic                            rs_sch_event_ready_i;
  ctrl_event_t                     sch_rs_event_i;
  logic                            oc_sch_cu_available_i;
  logic                            oc_sch_cu_spare_i;
  logic                            oc_sch_cu_hint_i;
  logic                            spare_hint;
  logic        [LW-1:0]            oc_sch_cu_held_i;
  logic                            sch_oc_alloc_valid_i;
  issue_t                          sch_oc_alloc_i;
  logic                            sch_ib_pop_valid_i;
  warp_t                           sch_ib_pop_warp_i;
  logic                            sch_sb_issue_valid_i;
  warp_t                           sch_sb_issue_warp_i;
  logic                            sch_sb_issue_slot_i;
  logic                            sch_sb_issue_alloc_i;
  reg_t                            sch_sb_issue_dst_i;
  tag_t                            sch_sb_issue_tag_i;
  lane_count_t                     sch_sb_issue_count_i;
  logic                            sch_wc_bar_valid_i;
  warp_t                           sch_wc_bar_warp_i;
  logic                            sch_wc_fault_valid_x;
  fault_t                          sch_wc_fault_x;
  logic                            sch_cr_issue_i;

  // The collector offers a second unit only when it offers one
  assign oc_sch_cu_spare_i = spare_hint && oc_sch_cu_available_i;


  yws_sched #(
      .NUM_SCHED(NUM_SCHED)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .wc_sch_launch_valid_x   (wc_sch_launch_valid_x),
      .wc_sch_launch_warp_x    (wc_sch_launch_warp_x),
      .wc_sch_active_x         (wc_sch_active_x),
      .ib_sch_head_valid_i     (ib_sch_head_valid_i),
      .ib_sch_head_slot_i      (ib_sch_head_slot_i),
      .ib_sch_head_pc_i        (ib_sch_head_pc_i),
      .ib_sch_head_uop_i       (ib_sch_head_uop_i),
      .ib_sch_head_fault_i     (ib_sch_head_fault_i),
      .ib_sch_other_valid_i    (ib_sch_other_valid_i),
      .ib_sch_other_pc_i       (ib_sch_other_pc_i),
      .ib_sch_other_uop_i      (ib_sch_other_uop_i),
      .ib_sch_other_fault_i    (ib_sch_other_fault_i),
      .sb_sch_dep_clear_i      (sb_sch_dep_clear_i),
      .sb_sch_cross_i          (sb_sch_cross_i),
      .sb_sch_free_valid_i     (sb_sch_free_valid_i),
      .sb_sch_free_two_i       (sb_sch_free_two_i),
      .sb_sch_free_tag_i       (sb_sch_free_tag_i),
      .rs_sch_mask_i           (rs_sch_mask_i),
      .rs_sch_rpc_i            (rs_sch_rpc_i),
      .sch_rs_pop_request_i    (sch_rs_pop_request_i),
      .rs_sch_pop_grant_valid_i(rs_sch_pop_grant_valid_i),
      .rs_sch_pop_grant_warp_i (rs_sch_pop_grant_warp_i),
      .rs_sch_done_valid_x     (rs_sch_done_valid_x),
      .rs_sch_done_warp_x      (rs_sch_done_warp_x),
      .sch_rs_event_valid_i    (sch_rs_event_valid_i),
      .rs_sch_event_ready_i    (rs_sch_event_ready_i),
      .sch_rs_event_i          (sch_rs_event_i),
      .oc_sch_cu_available_i   (oc_sch_cu_available_i),
      .oc_sch_cu_spare_i       (oc_sch_cu_spare_i),
      .oc_sch_cu_hint_i        (oc_sch_cu_hint_i),
      .oc_sch_cu_held_i        (oc_sch_cu_held_i),
      .sch_oc_alloc_valid_i    (sch_oc_alloc_valid_i),
      .sch_oc_alloc_i          (sch_oc_alloc_i),
      .sch_ib_pop_valid_i      (sch_ib_pop_valid_i),
      .sch_ib_pop_warp_i       (sch_ib_pop_warp_i),
      .sch_sb_issue_valid_i    (sch_sb_issue_valid_i),
      .sch_sb_issue_warp_i     (sch_sb_issue_warp_i),
      .sch_sb_issue_slot_i     (sch_sb_issue_slot_i),
      .sch_sb_issue_alloc_i    (sch_sb_issue_alloc_i),
      .sch_sb_issue_dst_i      (sch_sb_issue_dst_i),
      .sch_sb_issue_tag_i      (sch_sb_issue_tag_i),
      .sch_sb_issue_count_i    (sch_sb_issue_count_i),
      .sch_wc_bar_valid_i      (sch_wc_bar_valid_i),
      .sch_wc_bar_warp_i       (sch_wc_bar_warp_i),
      .sch_wc_fault_valid_x    (sch_wc_fault_valid_x),
      .sch_wc_fault_x          (sch_wc_fault_x),
      .sch_cr_issue_i          (sch_cr_issue_i)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  bit model_pending     [LW];
  bit model_bar_wait    [LW];
  int model_stamp       [LW];
  int model_greedy;
  int model_sel;
  bit model_sel_greedy;
  bit model_sel_several;
  int model_launches;
  int cycle;
  // The unit hint may also count a unit that frees this cycle, so it is
  // driven high on its own every few cycles
  assign oc_sch_cu_hint_i = oc_sch_cu_available_i || (spare_hint && (cycle % 3 == 0));
  int    phase_cycle;
  string phase;

  // Results of the last checked cycle
  int    seen_issue;
  uop_t  seen_issue_uop;
  int    seen_fault;

  // Coverage counters
  int    count_issue;
  int    count_greedy;
  int    count_oldest;
  int    count_kind           [NUM_KINDS];
  int    count_fault;
  int    count_grant;
  int    count_done;
  int    count_grant_done;
  int    count_launch;
  int    count_launch_pending;
  int    count_blocked_cu;
  int    count_blocked_event;
  int    count_blocked_bar;
  int    count_pop_request;
  int    count_back_to_back;
  int    count_cancel;
  int    count_bar_hold;
  int    count_spare_block;

  function automatic bit is_ctrl(input uop_t uop, input ctrl_op_e opcode);
    return uop.unit == UNIT_CTRL && uop.opcode == OPCODE_W'(opcode);
  endfunction

  function automatic bit needs_cu(input uop_t uop);
    return uop.unit != UNIT_CTRL || (is_ctrl(uop, CTRL_BRA) && uop.src_valid[0]);
  endfunction

  function automatic bit needs_event(input uop_t uop);
    return (is_ctrl(uop, CTRL_BRA) && !uop.src_valid[0]) || is_ctrl(uop, CTRL_EXIT);
  endfunction

  function automatic bit sets_pending(input uop_t uop);
    return is_ctrl(uop, CTRL_BRA) || is_ctrl(uop, CTRL_EXIT);
  endfunction

  function automatic kind_e kind_of(input uop_t uop);
    if (uop.unit == UNIT_ALU) return KIND_ALU;
    if (uop.unit == UNIT_SFU) return KIND_SFU;
    if (uop.unit == UNIT_LDST) return KIND_LDST;
    if (is_ctrl(uop, CTRL_BRA)) return uop.src_valid[0] ? KIND_BRA_COND : KIND_BRA_JUMP;
    if (is_ctrl(uop, CTRL_EXIT)) return KIND_EXIT;
    if (is_ctrl(uop, CTRL_BAR)) return KIND_BAR;
    if (is_ctrl(uop, CTRL_NOP)) return KIND_NOP;
    return KIND_BAD_OP;
  endfunction

  // A warp that issued BAR waits until warp control shows it inactive
  function automatic bit head_live(input int w);
    return wc_sch_active_x[w] && ib_sch_head_valid_i[w] && !model_pending[w] && !model_bar_wait[w];
  endfunction

  function automatic bit head_at_rpc(input int w);
    return ib_sch_head_valid_i[w] && ib_sch_head_pc_i[w] == rs_sch_rpc_i[w];
  endfunction

  function automatic bit kind_resource(input kind_e kind, input int w, input bit unit_free,
                                       input bit event_free);
    case (kind)
      KIND_ALU, KIND_SFU, KIND_LDST, KIND_BRA_COND: return unit_free;
      KIND_BRA_JUMP, KIND_EXIT:                     return event_free;
      KIND_BAR:                                     return !oc_sch_cu_held_i[w];
      KIND_NOP:                                     return 1'b1;
      default:                                      return 1'b0;
    endcase
  endfunction

  function automatic bit resource_ready(input int w);
    return kind_resource(kind_of(ib_sch_head_uop_i[w]), w, oc_sch_cu_available_i,
                         rs_sch_event_ready_i);
  endfunction

  function automatic bit operands_ready(input int w);
    return sb_sch_dep_clear_i[w][ib_sch_head_slot_i[w]] &&
           (!ib_sch_head_uop_i[w].dst_valid || sb_sch_free_valid_i[w]);
  endfunction

  function automatic bit warp_ready(input int w);
    return head_live(w) && !head_at_rpc(w) && ib_sch_head_fault_i[w] == SLOT_OK &&
        operands_ready(w) && resource_ready(w);
  endfunction

  // Selection for the next cycle, with the resources this cycle's issue takes
  function automatic bit select_ready(input int w, input bit unit_free, input bit event_free);
    return head_live(w) && !head_at_rpc(w) && ib_sch_head_fault_i[w] == SLOT_OK &&
        operands_ready(w) && kind_resource(kind_of(ib_sch_head_uop_i[w]), w, unit_free, event_free);
  endfunction

  // The slot behind the head of a warp whose head issues now
  function automatic bit other_ready(input int w, input bit unit_free, input bit event_free);
    uop_t  head;
    uop_t  other;
    kind_e kind;
    bit    entry;
    bit    resource;
    head  = ib_sch_head_uop_i[w];
    other = ib_sch_other_uop_i[w];
    kind  = kind_of(other);
    if (!other.dst_valid) entry = 1'b1;
    else if (head.dst_valid) entry = sb_sch_free_two_i[w];
    else entry = sb_sch_free_valid_i[w];
    if (kind == KIND_BAR) resource = !needs_cu(head) && !oc_sch_cu_held_i[w];
    else resource = kind_resource(kind, w, unit_free, event_free);
    return ib_sch_other_valid_i[w] && ib_sch_other_fault_i[w] == SLOT_OK && !sets_pending(
        head
    ) && !is_ctrl(
        head, CTRL_BAR
    ) && ib_sch_other_pc_i[w] != rs_sch_rpc_i[w] && sb_sch_dep_clear_i[w][!ib_sch_head_slot_i[w]] &&
        !(head.dst_valid && sb_sch_cross_i[w][ib_sch_head_slot_i[w]]) && entry && resource;
  endfunction

  function automatic bit resource_stall(input int w);
    return head_live(w) && !head_at_rpc(w) && ib_sch_head_fault_i[w] == SLOT_OK &&
        operands_ready(w) && !resource_ready(w);
  endfunction

  function automatic bit pop_request(input int w);
    return head_live(w) && head_at_rpc(w);
  endfunction

  function automatic bit fault_acts(input int w);
    return head_live(w) && !head_at_rpc(w) && ib_sch_head_fault_i[w] != SLOT_OK;
  endfunction

  function automatic void model_reset();
    for (int w = 0; w < LW; w++) begin
      model_pending[w]  = 1'b0;
      model_bar_wait[w] = 1'b0;
      model_stamp[w]    = 0;
    end
    model_greedy      = -1;
    model_sel         = -1;
    model_sel_greedy  = 1'b0;
    model_sel_several = 1'b0;
    model_launches    = 0;
    seen_issue        = -1;
    seen_fault        = -1;
  endfunction

  // ==========================================================================
  // Compare
  // ==========================================================================

  function automatic void fail(input string what);
    $fatal(1, "%s %s cycle %0d (%0d in phase): %s", NAME, phase, cycle, phase_cycle, what);
  endfunction

  function automatic void check_quiet();
    if (sch_ib_pop_valid_i !== 1'b0 || sch_sb_issue_valid_i !== 1'b0 ||
        sch_sb_issue_alloc_i !== 1'b0 || sch_oc_alloc_valid_i !== 1'b0 ||
        sch_rs_event_valid_i !== 1'b0 || sch_wc_bar_valid_i !== 1'b0 ||
        sch_cr_issue_i !== 1'b0) begin
      fail($sformatf(
           "issue outputs active with no ready warp (pop %b warp %0d, sb %b, oc %b, rs %b, bar %b)",
           sch_ib_pop_valid_i,
           sch_ib_pop_warp_i,
           sch_sb_issue_valid_i,
           sch_oc_alloc_valid_i,
           sch_rs_event_valid_i,
           sch_wc_bar_valid_i
           ));
    end
  endfunction

  function automatic void check_issue(input int w);
    uop_t        uop;
    warp_t       warp;
    issue_t      alloc_expect;
    ctrl_event_t event_expect;
    lane_count_t count_expect;
    bit          is_bar;

    uop                  = ib_sch_head_uop_i[w];
    warp                 = warp_t'(w);
    count_expect         = lane_count_t'($countones(rs_sch_mask_i[w]));
    is_bar               = is_ctrl(uop, CTRL_BAR);

    alloc_expect         = '0;
    alloc_expect.warp    = warp;
    alloc_expect.pc      = ib_sch_head_pc_i[w];
    alloc_expect.uop     = uop;
    alloc_expect.mask    = rs_sch_mask_i[w];
    alloc_expect.tag     = sb_sch_free_tag_i[w];

    event_expect         = '0;
    event_expect.warp    = warp;
    event_expect.is_exit = is_ctrl(uop, CTRL_EXIT);
    event_expect.pc      = ib_sch_head_pc_i[w];
    event_expect.target  = uop.imm;

    // Instruction buffer pop
    if (sch_ib_pop_valid_i !== 1'b1 || sch_ib_pop_warp_i !== warp) begin
      fail($sformatf(
           "ibuf pop valid %b warp %0d, expected warp %0d", sch_ib_pop_valid_i, sch_ib_pop_warp_i, w
           ));
    end

    // Scoreboard issue
    if (sch_sb_issue_valid_i !== 1'b1 || sch_sb_issue_warp_i !== warp ||
        sch_sb_issue_slot_i !== ib_sch_head_slot_i[w]) begin
      fail($sformatf(
           "scoreboard issue valid %b warp %0d slot %0d, expected warp %0d slot %0d",
           sch_sb_issue_valid_i,
           sch_sb_issue_warp_i,
           sch_sb_issue_slot_i,
           w,
           ib_sch_head_slot_i[w]
           ));
    end
    if (sch_sb_issue_alloc_i !== uop.dst_valid ||
        (uop.dst_valid && sch_sb_issue_dst_i !== uop.dst)) begin
      fail($sformatf(
           "scoreboard alloc %b dst %0d, expected alloc %b dst %0d",
           sch_sb_issue_alloc_i,
           sch_sb_issue_dst_i,
           uop.dst_valid,
           uop.dst
           ));
    end
    if (sch_sb_issue_tag_i !== sb_sch_free_tag_i[w] || sch_sb_issue_count_i !== count_expect) begin
      fail($sformatf(
           "scoreboard tag %0d count %0d, expected tag %0d count %0d",
           sch_sb_issue_tag_i,
           sch_sb_issue_count_i,
           sb_sch_free_tag_i[w],
           count_expect
           ));
    end

    // Collector allocation
    if (sch_oc_alloc_valid_i !== needs_cu(uop)) begin
      fail($sformatf("collector alloc valid %b for kind %0d", sch_oc_alloc_valid_i, kind_of(uop)));
    end
    if (needs_cu(uop) && sch_oc_alloc_i !== alloc_expect) begin
      fail($sformatf(
           "collector payload warp %0d pc %0h tag %0d mask %h, expected warp %0d pc %0h tag %0d mask %h",
           sch_oc_alloc_i.warp,
           sch_oc_alloc_i.pc,
           sch_oc_alloc_i.tag,
           sch_oc_alloc_i.mask,
           alloc_expect.warp,
           alloc_expect.pc,
           alloc_expect.tag,
           alloc_expect.mask
           ));
    end

    // Stack event
    if (sch_rs_event_valid_i !== needs_event(uop)) begin
      fail($sformatf("stack event valid %b for kind %0d", sch_rs_event_valid_i, kind_of(uop)));
    end
    if (needs_event(uop) && sch_rs_event_i !== event_expect) begin
      fail($sformatf(
           "stack event warp %0d exit %b pc %0h target %0h, expected warp %0d exit %b pc %0h target %0h",
           sch_rs_event_i.warp,
           sch_rs_event_i.is_exit,
           sch_rs_event_i.pc,
           sch_rs_event_i.target,
           event_expect.warp,
           event_expect.is_exit,
           event_expect.pc,
           event_expect.target
           ));
    end

    // Barrier arrival
    if (sch_wc_bar_valid_i !== is_bar || (is_bar && sch_wc_bar_warp_i !== warp)) begin
      fail($sformatf(
           "barrier arrival valid %b warp %0d, expected valid %b warp %0d",
           sch_wc_bar_valid_i,
           sch_wc_bar_warp_i,
           is_bar,
           w
           ));
    end

    if (sch_cr_issue_i !== 1'b1) fail("issue counter pulse missing");
  endfunction

  function automatic void check_fault(input int w);
    fault_t fault_expect;

    if (w < 0) begin
      if (sch_wc_fault_valid_x !== 1'b0) begin
        fail($sformatf("head fault for warp %0d with no eligible warp", sch_wc_fault_x.warp));
      end
      return;
    end

    fault_expect = '0;
    fault_expect.warp = warp_t'(w);
    fault_expect.pc = ib_sch_head_pc_i[w];
    fault_expect.status = ib_sch_head_fault_i[w] == SLOT_BAD_OP ? STATUS_BAD_OPCODE :
                                                                  STATUS_REG_RANGE;
    if (sch_wc_fault_valid_x !== 1'b1 || sch_wc_fault_x !== fault_expect) begin
      fail($sformatf(
           "head fault valid %b warp %0d status %0d pc %0h, expected warp %0d status %0d pc %0h",
           sch_wc_fault_valid_x,
           sch_wc_fault_x.warp,
           sch_wc_fault_x.status,
           sch_wc_fault_x.pc,
           w,
           fault_expect.status,
           fault_expect.pc
           ));
    end
  endfunction

  // Compare the outputs, then advance the model past the edge. The warp
  // selected in the previous cycle issues if its head is ready now, and the
  // selection for the next cycle is made from this cycle's state, counting
  // the unit or stack event that the selected head would take.
  function automatic void check_cycle();
    int             issue_expect;
    int             fault_expect;
    int             select_expect;
    int             greedy_next;
    bit    [LW-1:0] request_expect;
    bit    [LW-1:0] ready;
    bit    [LW-1:0] ready_sel;
    bit             greedy_hit;
    bit             unit_next;
    bit             event_next;
    kind_e          kind;

    issue_expect  = -1;
    fault_expect  = -1;
    select_expect = -1;
    for (int w = 0; w < LW; w++) begin
      ready[w]          = warp_ready(w);
      request_expect[w] = pop_request(w);
      if (fault_expect < 0 && fault_acts(w)) fault_expect = w;
    end
    if (model_sel >= 0 && ready[model_sel]) issue_expect = model_sel;

    // Selection for the next cycle
    unit_next  = oc_sch_cu_hint_i;
    event_next = rs_sch_event_ready_i;
    if (model_sel >= 0) begin
      if (needs_cu(ib_sch_head_uop_i[model_sel])) unit_next = oc_sch_cu_spare_i;
      if (needs_event(ib_sch_head_uop_i[model_sel])) event_next = 1'b0;
    end
    for (int w = 0; w < LW; w++) begin
      if (w == model_sel) begin
        ready_sel[w] = ready[w] && other_ready(w, unit_next, event_next);
      end else begin
        ready_sel[w] = select_ready(w, unit_next, event_next);
      end
    end
    greedy_next = issue_expect >= 0 ? issue_expect : model_greedy;
    greedy_hit  = greedy_next >= 0 && ready_sel[greedy_next];
    if (greedy_hit) begin
      select_expect = greedy_next;
    end else begin
      for (int w = 0; w < LW; w++) begin
        if (ready_sel[w] &&
            (select_expect < 0 || model_stamp[w] < model_stamp[select_expect])) begin
          select_expect = w;
        end
      end
    end

    for (int w = 0; w < LW; w++) begin
      if (dut.ctrl_pending_q[w] !== model_pending[w]) begin
        fail($sformatf(
             "warp %0d control-pending %b, model %b", w, dut.ctrl_pending_q[w], model_pending[w]));
      end
    end

    if (sch_rs_pop_request_i !== request_expect) begin
      fail($sformatf("pop requests %h, expected %h", sch_rs_pop_request_i, request_expect));
    end

    if (issue_expect < 0) begin
      check_quiet();
    end else begin
      check_issue(issue_expect);
    end
    check_fault(fault_expect);

    // Coverage
    for (int w = 0; w < LW; w++) begin
      if (resource_stall(w)) begin
        kind = kind_of(ib_sch_head_uop_i[w]);
        case (kind)
          KIND_BRA_JUMP, KIND_EXIT: count_blocked_event++;
          KIND_BAR:                 count_blocked_bar++;
          default:                  count_blocked_cu++;
        endcase
      end
      if (model_bar_wait[w] && wc_sch_active_x[w] && ib_sch_head_valid_i[w]) count_bar_hold++;
    end
    count_pop_request += $countones(request_expect);
    if (model_sel >= 0 && issue_expect < 0) count_cancel++;
    if (issue_expect >= 0 && select_expect == issue_expect) count_back_to_back++;
    if (issue_expect >= 0 && needs_cu(
            ib_sch_head_uop_i[issue_expect]
        ) && !oc_sch_cu_spare_i && oc_sch_cu_available_i) begin
      count_spare_block++;
    end
    if (issue_expect >= 0) begin
      count_issue++;
      count_kind[kind_of(ib_sch_head_uop_i[issue_expect])]++;
      if (model_sel_greedy) begin
        count_greedy++;
      end else if (model_sel_several) begin
        count_oldest++;
      end
    end
    if (fault_expect >= 0) count_fault++;
    if (rs_sch_pop_grant_valid_i) count_grant++;
    if (rs_sch_done_valid_x) count_done++;
    if (rs_sch_pop_grant_valid_i && rs_sch_done_valid_x &&
        rs_sch_pop_grant_warp_i == rs_sch_done_warp_x) begin
      count_grant_done++;
    end
    if (wc_sch_launch_valid_x) begin
      count_launch++;
      if (model_pending[int'(wc_sch_launch_warp_x)]) count_launch_pending++;
    end

    // Next state
    for (int w = 0; w < LW; w++) begin
      bit set_pending;
      bit launched;
      set_pending = (w == issue_expect && sets_pending(ib_sch_head_uop_i[w])) ||
          (rs_sch_pop_grant_valid_i && int'(rs_sch_pop_grant_warp_i) == w);
      launched = wc_sch_launch_valid_x && int'(wc_sch_launch_warp_x) == w;
      if (launched) begin
        model_pending[w] = 1'b0;
        model_launches++;
        model_stamp[w] = model_launches;
      end else if (rs_sch_done_valid_x && int'(rs_sch_done_warp_x) == w) begin
        model_pending[w] = 1'b0;
      end else if (set_pending) begin
        model_pending[w] = 1'b1;
      end
      if (launched || !wc_sch_active_x[w]) begin
        model_bar_wait[w] = 1'b0;
      end else if (w == issue_expect && is_ctrl(ib_sch_head_uop_i[w], CTRL_BAR)) begin
        model_bar_wait[w] = 1'b1;
      end
    end
    if (issue_expect >= 0) model_greedy = issue_expect;

    model_sel_greedy  = greedy_hit;
    model_sel_several = $countones(ready_sel) > 1;
    model_sel         = select_expect;
    seen_issue        = issue_expect;
    seen_issue_uop    = issue_expect >= 0 ? ib_sch_head_uop_i[issue_expect] : '0;
    seen_fault        = fault_expect;
  endfunction

  // Check at the rising edge, where the outputs still show the cycle driven.
  // Keep this the only call of check_cycle, because Verilator unrolls and
  // inlines it at every call site and a per-tick call took minutes to build.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      check_cycle();
      cycle++;
      phase_cycle++;
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic bit chance(input int numerator, input int denominator);
    return ($urandom % denominator) < numerator;
  endfunction

  function automatic uop_t make_uop(input kind_e kind);
    uop_t uop;
    uop = uop_t'({$urandom, $urandom, $urandom, $urandom});
    case (kind)
      KIND_ALU:  uop.unit = UNIT_ALU;
      KIND_SFU:  uop.unit = UNIT_SFU;
      KIND_LDST: uop.unit = UNIT_LDST;
      default: begin
        // CTRL micro-ops arrive normalized by the ibuf
        uop.unit      = UNIT_CTRL;
        uop.dst_valid = 1'b0;
        uop.src_valid = '0;
        case (kind)
          KIND_BRA_COND: begin
            uop.opcode       = OPCODE_W'(CTRL_BRA);
            uop.src_valid[0] = 1'b1;
          end
          KIND_BRA_JUMP: uop.opcode = OPCODE_W'(CTRL_BRA);
          KIND_EXIT:     uop.opcode = OPCODE_W'(CTRL_EXIT);
          KIND_BAR:      uop.opcode = OPCODE_W'(CTRL_BAR);
          KIND_NOP:      uop.opcode = OPCODE_W'(CTRL_NOP);
          default:       uop.opcode = OPCODE_W'(4 + $urandom % 60);
        endcase
      end
    endcase
    return uop;
  endfunction

  function automatic void clear_pulses();
    wc_sch_launch_valid_x    = 1'b0;
    wc_sch_launch_warp_x     = '0;
    rs_sch_pop_grant_valid_i = 1'b0;
    rs_sch_pop_grant_warp_i  = '0;
    rs_sch_done_valid_x      = 1'b0;
    rs_sch_done_warp_x       = '0;
  endfunction

  function automatic void idle_inputs();
    clear_pulses();
    wc_sch_active_x       = '0;
    ib_sch_head_valid_i   = '0;
    ib_sch_head_slot_i    = '0;
    ib_sch_head_pc_i      = '0;
    ib_sch_head_uop_i     = '0;
    ib_sch_head_fault_i   = {LW{SLOT_OK}};
    ib_sch_other_valid_i  = '0;
    ib_sch_other_pc_i     = '0;
    ib_sch_other_uop_i    = '0;
    ib_sch_other_fault_i  = {LW{SLOT_OK}};
    sb_sch_dep_clear_i    = '0;
    sb_sch_cross_i        = '0;
    sb_sch_free_valid_i   = '0;
    sb_sch_free_two_i     = '0;
    sb_sch_free_tag_i     = '0;
    rs_sch_mask_i         = '0;
    rs_sch_rpc_i          = {LW{RPC_BASE}};
    rs_sch_event_ready_i  = 1'b0;
    oc_sch_cu_available_i = 1'b0;
    spare_hint            = 1'b0;
    oc_sch_cu_held_i      = '0;
  endfunction

  // The issued head leaves its slot and the slot behind it becomes the head,
  // as the instruction buffer does on a pop
  function automatic void pop_issued();
    int w;
    w = seen_issue;
    if (w < 0) return;
    ib_sch_head_valid_i[w]  = ib_sch_other_valid_i[w];
    ib_sch_head_pc_i[w]     = ib_sch_other_pc_i[w];
    ib_sch_head_uop_i[w]    = ib_sch_other_uop_i[w];
    ib_sch_head_fault_i[w]  = ib_sch_other_fault_i[w];
    ib_sch_head_slot_i[w]   = ~ib_sch_head_slot_i[w];
    ib_sch_other_valid_i[w] = 1'b0;
    ib_sch_other_fault_i[w] = SLOT_OK;
    sb_sch_cross_i[w]       = '0;
  endfunction

  // One clock cycle with the inputs now driven
  task automatic tick();
    @(negedge clk);
    clear_pulses();
    pop_issued();
  endtask

  task automatic reset_dut(input string name);
    phase       = name;
    phase_cycle = 0;
    rst_n       = 1'b0;
    idle_inputs();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic expect_issue(input int w);
    tick();
    if (seen_issue != w) fail($sformatf("expected warp %0d to issue, saw %0d", w, seen_issue));
  endtask

  task automatic expect_fault(input int w);
    tick();
    if (seen_fault != w) fail($sformatf("expected head fault of warp %0d, saw %0d", w, seen_fault));
  endtask

  // A head that is ready in every respect except its resource
  function automatic void set_head(input int w, input kind_e kind, input pc_t pc);
    ib_sch_head_valid_i[w] = 1'b1;
    ib_sch_head_slot_i[w]  = ~ib_sch_head_slot_i[w];
    ib_sch_head_pc_i[w]    = pc;
    ib_sch_head_uop_i[w]   = make_uop(kind);
    ib_sch_head_fault_i[w] = kind == KIND_BAD_OP ? SLOT_BAD_OP : SLOT_OK;
    sb_sch_dep_clear_i[w]  = '1;
    sb_sch_free_valid_i[w] = 1'b1;
    sb_sch_free_two_i[w]   = 1'b1;
    sb_sch_free_tag_i[w]   = tag_t'(w % PWT_ENTRIES);
    rs_sch_mask_i[w]       = mask_t'({$urandom}) | mask_t'(1);
  endfunction

  // A slot behind the head that is ready in every respect but its resource
  function automatic void set_other(input int w, input kind_e kind, input pc_t pc);
    ib_sch_other_valid_i[w]                       = 1'b1;
    ib_sch_other_pc_i[w]                          = pc;
    ib_sch_other_uop_i[w]                         = make_uop(kind);
    ib_sch_other_fault_i[w]                       = kind == KIND_BAD_OP ? SLOT_BAD_OP : SLOT_OK;
    sb_sch_dep_clear_i[w][!ib_sch_head_slot_i[w]] = 1'b1;
    sb_sch_cross_i[w]                             = '0;
    sb_sch_free_two_i[w]                          = 1'b1;
  endfunction

  function automatic void clear_heads();
    ib_sch_other_valid_i = '0;
    ib_sch_head_valid_i  = '0;
    ib_sch_head_fault_i  = {LW{SLOT_OK}};
    rs_sch_rpc_i         = {LW{RPC_BASE}};
  endfunction

  task automatic launch(input int w);
    wc_sch_active_x[w]    = 1'b0;
    wc_sch_launch_valid_x = 1'b1;
    wc_sch_launch_warp_x  = warp_t'(w);
    tick();
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  task automatic directed_launch_order();
    reset_dut("launch order");

    // Nothing is ready after reset
    repeat (3) expect_issue(-1);

    launch(WARP_A);
    launch(WARP_B);
    launch(WARP_C);
    wc_sch_active_x[WARP_A] = 1'b1;
    wc_sch_active_x[WARP_B] = 1'b1;
    wc_sch_active_x[WARP_C] = 1'b1;
    oc_sch_cu_available_i   = 1'b1;
    spare_hint              = 1'b1;
    set_head(WARP_C, KIND_ALU, 32'h100);
    set_head(WARP_B, KIND_SFU, 32'h200);
    set_head(WARP_A, KIND_LDST, 32'h300);
    set_other(WARP_A, KIND_ALU, 32'h301);
    expect_issue(-1);
    expect_issue(WARP_A);

    // Greedy warp keeps issuing
    set_other(WARP_A, KIND_ALU, 32'h302);
    expect_issue(WARP_A);

    // Greedy warp stalls, oldest ready takes over
    sb_sch_dep_clear_i[WARP_A][ib_sch_head_slot_i[WARP_A]] = 1'b0;
    expect_issue(-1);
    if (model_sel != WARP_B) fail("oldest ready warp not selected behind a stalled greedy warp");
    set_other(WARP_B, KIND_ALU, 32'h201);
    sb_sch_dep_clear_i[WARP_A] = '1;
    expect_issue(WARP_B);
    expect_issue(WARP_B);
    expect_issue(WARP_A);
    expect_issue(WARP_C);
    expect_issue(-1);

    // Relaunch makes a warp youngest
    wc_sch_active_x[WARP_A] = 1'b0;
    launch(WARP_A);
    wc_sch_active_x[WARP_A] = 1'b1;
    set_head(WARP_A, KIND_ALU, 32'h10);
    set_head(WARP_C, KIND_ALU, 32'h103);
    set_head(WARP_B, KIND_ALU, 32'h203);
    expect_issue(-1);
    expect_issue(WARP_C);
    expect_issue(WARP_B);
    expect_issue(WARP_A);
  endtask

  task automatic directed_resources();
    reset_dut("resources");
    launch(WARP_C);
    launch(WARP_B);
    launch(WARP_A);
    wc_sch_active_x[WARP_A] = 1'b1;
    wc_sch_active_x[WARP_B] = 1'b1;
    wc_sch_active_x[WARP_C] = 1'b1;

    // Collector kinds wait for a free unit even when the stack is ready
    oc_sch_cu_available_i = 1'b0;
    rs_sch_event_ready_i = 1'b1;
    set_head(WARP_C, KIND_ALU, 32'h40);
    repeat (2) expect_issue(-1);
    set_head(WARP_C, KIND_SFU, 32'h40);
    expect_issue(-1);
    set_head(WARP_C, KIND_LDST, 32'h40);
    expect_issue(-1);
    set_head(WARP_C, KIND_BRA_COND, 32'h40);
    expect_issue(-1);
    set_head(WARP_C, KIND_ALU, 32'h40);
    set_other(WARP_C, KIND_BRA_COND, 32'h41);
    oc_sch_cu_available_i = 1'b1;
    spare_hint            = 1'b1;
    rs_sch_event_ready_i  = 1'b0;
    expect_issue(-1);
    expect_issue(WARP_C);
    expect_issue(WARP_C);
    rs_sch_done_valid_x = 1'b1;
    rs_sch_done_warp_x  = warp_t'(WARP_C);
    expect_issue(-1);

    // Jump and exit wait for the stack input register
    set_head(WARP_B, KIND_BRA_JUMP, 32'h50);
    expect_issue(-1);
    set_head(WARP_B, KIND_EXIT, 32'h50);
    expect_issue(-1);
    set_head(WARP_B, KIND_BRA_JUMP, 32'h50);
    rs_sch_event_ready_i = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_B);

    // Pending warp neither issues nor requests a pop until done
    set_head(WARP_B, KIND_ALU, 32'h51);
    repeat (3) expect_issue(-1);
    rs_sch_rpc_i[WARP_B] = 32'h51;
    expect_issue(-1);
    rs_sch_rpc_i[WARP_B] = RPC_BASE;
    rs_sch_done_valid_x  = 1'b1;
    rs_sch_done_warp_x   = warp_t'(WARP_B);
    expect_issue(-1);
    expect_issue(-1);
    expect_issue(WARP_B);
    set_head(WARP_A, KIND_EXIT, 32'h60);
    expect_issue(-1);
    expect_issue(WARP_A);
    rs_sch_done_valid_x = 1'b1;
    rs_sch_done_warp_x  = warp_t'(WARP_A);
    expect_issue(-1);

    // Barrier waits until the warp holds no collector unit
    oc_sch_cu_available_i    = 1'b1;
    rs_sch_event_ready_i     = 1'b1;
    oc_sch_cu_held_i[WARP_A] = 1'b1;
    set_head(WARP_A, KIND_BAR, 32'h70);
    repeat (2) expect_issue(-1);
    oc_sch_cu_held_i[WARP_A] = 1'b0;
    oc_sch_cu_held_i[WARP_B] = 1'b1;
    oc_sch_cu_held_i[WARP_C] = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_A);

    // NOP needs nothing
    oc_sch_cu_available_i = 1'b0;
    rs_sch_event_ready_i  = 1'b0;
    set_head(WARP_C, KIND_NOP, 32'h80);
    expect_issue(-1);
    expect_issue(WARP_C);
  endtask

  task automatic directed_scoreboard();
    reset_dut("scoreboard terms");
    launch(WARP_D);
    launch(WARP_B);
    wc_sch_active_x[WARP_D] = 1'b1;
    wc_sch_active_x[WARP_B] = 1'b1;
    oc_sch_cu_available_i   = 1'b1;
    spare_hint              = 1'b1;

    // Destination needs a free entry
    set_head(WARP_D, KIND_ALU, 32'h90);
    ib_sch_head_uop_i[WARP_D].dst_valid = 1'b1;
    sb_sch_free_valid_i[WARP_D]         = 1'b0;
    sb_sch_free_two_i[WARP_D]           = 1'b0;
    sb_sch_free_valid_i[WARP_B]         = 1'b1;
    repeat (2) expect_issue(-1);
    sb_sch_free_valid_i[WARP_D] = 1'b1;
    sb_sch_free_tag_i[WARP_D]   = tag_t'(5);

    // A store needs no entry
    set_other(WARP_D, KIND_LDST, 32'h91);
    ib_sch_other_uop_i[WARP_D].dst_valid = 1'b0;
    expect_issue(-1);
    expect_issue(WARP_D);
    sb_sch_free_valid_i[WARP_D] = 1'b0;
    expect_issue(WARP_D);

    // Dependency mask of the head slot only
    set_head(WARP_B, KIND_ALU, 32'ha0);
    ib_sch_head_slot_i[WARP_B] = 1'b1;
    sb_sch_dep_clear_i[WARP_B] = 2'b01;
    repeat (2) expect_issue(-1);
    sb_sch_dep_clear_i[WARP_B] = 2'b10;
    rs_sch_mask_i[WARP_B]      = '1;
    expect_issue(-1);
    expect_issue(WARP_B);
    set_head(WARP_B, KIND_ALU, 32'ha1);
    ib_sch_head_slot_i[WARP_B] = 1'b0;
    sb_sch_dep_clear_i[WARP_B] = 2'b10;
    expect_issue(-1);
    sb_sch_dep_clear_i[WARP_B] = 2'b01;
    rs_sch_mask_i[WARP_B]      = mask_t'(32'h8000_0001);
    expect_issue(-1);
    expect_issue(WARP_B);
  endtask

  task automatic directed_rpc_and_faults();
    reset_dut("rpc and faults");
    launch(WARP_A);
    launch(WARP_B);
    launch(WARP_C);
    launch(WARP_D);
    wc_sch_active_x[WARP_A] = 1'b1;
    wc_sch_active_x[WARP_B] = 1'b1;
    wc_sch_active_x[WARP_C] = 1'b1;
    wc_sch_active_x[WARP_D] = 1'b1;
    oc_sch_cu_available_i   = 1'b1;
    rs_sch_event_ready_i    = 1'b1;

    // Head at the rpc with a fault starts a pop and does not fault
    set_head(WARP_B, KIND_ALU, 32'h40);
    ib_sch_head_fault_i[WARP_B] = SLOT_REG_RANGE;
    rs_sch_rpc_i[WARP_B]        = 32'h40;
    expect_fault(-1);
    if (seen_issue != -1 || sch_rs_pop_request_i[WARP_B] !== 1'b1) begin
      fail("head at the rpc did not raise a pop request");
    end
    rs_sch_pop_grant_valid_i = 1'b1;
    rs_sch_pop_grant_warp_i  = warp_t'(WARP_B);
    expect_fault(-1);
    repeat (2) expect_fault(-1);
    rs_sch_done_valid_x = 1'b1;
    rs_sch_done_warp_x = warp_t'(WARP_B);
    ib_sch_head_valid_i[WARP_B] = 1'b0;
    rs_sch_rpc_i[WARP_B] = 32'h80;
    expect_fault(-1);

    // Refetched head away from the rpc faults
    set_head(WARP_B, KIND_ALU, 32'h41);
    ib_sch_head_fault_i[WARP_B] = SLOT_REG_RANGE;
    expect_fault(WARP_B);
    wc_sch_active_x[WARP_B] = 1'b0;
    expect_fault(-1);

    // Grant and done in one cycle leave the warp free to request again
    set_head(WARP_C, KIND_ALU, 32'h20);
    rs_sch_rpc_i[WARP_C]     = 32'h20;
    rs_sch_pop_grant_valid_i = 1'b1;
    rs_sch_pop_grant_warp_i  = warp_t'(WARP_C);
    rs_sch_done_valid_x      = 1'b1;
    rs_sch_done_warp_x       = warp_t'(WARP_C);
    expect_issue(-1);
    expect_issue(-1);
    if (sch_rs_pop_request_i[WARP_C] !== 1'b1) fail("pop request missing after grant and done");
    rs_sch_rpc_i[WARP_C] = RPC_BASE;
    expect_issue(-1);
    expect_issue(WARP_C);

    // Lowest eligible warp faults first, pending warps wait
    set_head(WARP_B, KIND_BRA_JUMP, 32'h30);
    wc_sch_active_x[WARP_B] = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_B);
    set_head(WARP_B, KIND_ALU, 32'h31);
    ib_sch_head_fault_i[WARP_B] = SLOT_BAD_OP;
    set_head(WARP_C, KIND_BAD_OP, 32'h50);
    set_head(WARP_A, KIND_SFU, 32'h60);
    ib_sch_head_fault_i[WARP_A] = SLOT_REG_RANGE;
    set_head(WARP_D, KIND_ALU, 32'h70);
    expect_fault(WARP_A);
    wc_sch_active_x[WARP_A] = 1'b0;
    expect_fault(WARP_C);
    if (seen_issue != WARP_D) fail("healthy warp did not issue beside a fault");
    expect_fault(WARP_C);
    rs_sch_done_valid_x = 1'b1;
    rs_sch_done_warp_x  = warp_t'(WARP_B);
    expect_fault(WARP_C);
    expect_fault(WARP_B);
    wc_sch_active_x[WARP_B] = 1'b0;
    expect_fault(WARP_C);
    wc_sch_active_x[WARP_C] = 1'b0;
    expect_fault(-1);
    clear_heads();

    // Launch clears control-pending of a warp that left without a done
    set_head(WARP_D, KIND_EXIT, 32'h7f);
    expect_issue(-1);
    expect_issue(WARP_D);
    wc_sch_active_x[WARP_D] = 1'b0;
    expect_issue(-1);
    launch(WARP_D);
    wc_sch_active_x[WARP_D] = 1'b1;
    set_head(WARP_D, KIND_ALU, 32'h0);
    expect_issue(-1);
    expect_issue(WARP_D);
  endtask

  // Selection and issue in separate cycles
  task automatic directed_two_stage();
    reset_dut("two stages");
    launch(WARP_A);
    launch(WARP_B);
    wc_sch_active_x[WARP_A] = 1'b1;
    wc_sch_active_x[WARP_B] = 1'b1;
    oc_sch_cu_available_i   = 1'b1;
    spare_hint              = 1'b1;
    rs_sch_event_ready_i    = 1'b1;

    // Independent instructions of one warp issue on consecutive cycles
    set_head(WARP_A, KIND_ALU, 32'h100);
    set_other(WARP_A, KIND_SFU, 32'h101);
    expect_issue(-1);
    for (int k = 2; k < 6; k++) begin
      expect_issue(WARP_A);
      set_other(WARP_A, KIND_ALU, pc_t'(32'h100 + k));
    end
    expect_issue(WARP_A);
    expect_issue(WARP_A);
    expect_issue(-1);

    // The second reads the first's destination, so it waits a cycle
    set_head(WARP_A, KIND_ALU, 32'h110);
    ib_sch_head_uop_i[WARP_A].dst_valid = 1'b1;
    set_other(WARP_A, KIND_ALU, 32'h111);
    sb_sch_cross_i[WARP_A][ib_sch_head_slot_i[WARP_A]] = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_A);
    expect_issue(-1);
    expect_issue(WARP_A);

    // Two writes need two free entries
    set_head(WARP_A, KIND_ALU, 32'h120);
    ib_sch_head_uop_i[WARP_A].dst_valid = 1'b1;
    set_other(WARP_A, KIND_ALU, 32'h121);
    ib_sch_other_uop_i[WARP_A].dst_valid = 1'b1;
    sb_sch_free_two_i[WARP_A] = 1'b0;
    expect_issue(-1);
    expect_issue(WARP_A);
    expect_issue(-1);
    expect_issue(WARP_A);
    sb_sch_free_two_i[WARP_A] = 1'b1;
    set_head(WARP_A, KIND_ALU, 32'h130);
    ib_sch_head_uop_i[WARP_A].dst_valid = 1'b1;
    set_other(WARP_A, KIND_ALU, 32'h131);
    ib_sch_other_uop_i[WARP_A].dst_valid = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_A);
    expect_issue(WARP_A);

    // A second unit is needed when the head takes one
    spare_hint = 1'b0;
    set_head(WARP_A, KIND_ALU, 32'h140);
    set_other(WARP_A, KIND_LDST, 32'h141);
    expect_issue(-1);
    expect_issue(WARP_A);
    expect_issue(-1);
    expect_issue(WARP_A);
    set_head(WARP_A, KIND_NOP, 32'h150);
    set_other(WARP_A, KIND_ALU, 32'h151);
    expect_issue(-1);
    expect_issue(WARP_A);
    expect_issue(WARP_A);
    spare_hint = 1'b1;

    // Head kinds that stop the warp are not followed
    set_head(WARP_A, KIND_BRA_COND, 32'h160);
    set_other(WARP_A, KIND_ALU, 32'h161);
    expect_issue(-1);
    expect_issue(WARP_A);
    expect_issue(-1);
    rs_sch_done_valid_x = 1'b1;
    rs_sch_done_warp_x  = warp_t'(WARP_A);
    expect_issue(-1);
    expect_issue(-1);
    expect_issue(WARP_A);

    // Redirect while the warp is selected: its slots empty before stage I
    set_head(WARP_A, KIND_ALU, 32'h200);
    expect_issue(-1);
    if (model_sel != WARP_A) fail("warp A not selected");
    ib_sch_head_valid_i[WARP_A] = 1'b0;
    expect_issue(-1);
    set_head(WARP_A, KIND_ALU, 32'h300);
    expect_issue(-1);
    expect_issue(WARP_A);

    // Fault at the head of the selected warp
    set_head(WARP_A, KIND_ALU, 32'h310);
    expect_issue(-1);
    ib_sch_head_fault_i[WARP_A] = SLOT_REG_RANGE;
    expect_fault(WARP_A);
    if (seen_issue != -1) fail("faulting head issued");
    wc_sch_active_x[WARP_A] = 1'b0;
    expect_fault(-1);

    // Launch while the warp is selected
    launch(WARP_A);
    wc_sch_active_x[WARP_A] = 1'b1;
    set_head(WARP_A, KIND_ALU, 32'h400);
    expect_issue(-1);
    wc_sch_active_x[WARP_A] = 1'b0;
    launch(WARP_A);
    if (seen_issue != -1) fail("relaunched warp issued from an old selection");
    wc_sch_active_x[WARP_A] = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_A);

    // Cancelled selection keeps the greedy warp
    set_head(WARP_B, KIND_ALU, 32'h500);
    set_head(WARP_A, KIND_ALU, 32'h410);
    expect_issue(-1);
    if (model_sel != WARP_A) fail("greedy warp A not selected");
    oc_sch_cu_available_i = 1'b0;
    expect_issue(-1);
    oc_sch_cu_available_i = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_A);
    expect_issue(WARP_B);

    // The last unit taken in stage I holds back another warp's selection
    spare_hint = 1'b0;
    set_head(WARP_A, KIND_ALU, 32'h420);
    set_head(WARP_B, KIND_ALU, 32'h510);
    expect_issue(-1);
    expect_issue(WARP_B);
    expect_issue(-1);
    expect_issue(WARP_A);
    spare_hint = 1'b1;

    // A warp that issued BAR stays held until warp control parks it
    set_head(WARP_A, KIND_BAR, 32'h430);
    set_other(WARP_A, KIND_ALU, 32'h431);
    expect_issue(-1);
    expect_issue(WARP_A);
    repeat (3) expect_issue(-1);
    wc_sch_active_x[WARP_A] = 1'b0;
    expect_issue(-1);
    wc_sch_active_x[WARP_A] = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_A);

    // Reset while a selected warp waits in stage I
    set_head(WARP_A, KIND_ALU, 32'h440);
    expect_issue(-1);
    if (model_sel != WARP_A) fail("warp A not selected before reset");
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    expect_issue(-1);
    expect_issue(WARP_A);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  warp_state_e warp_state  [LW];
  int          arrive_delay[LW];

  function automatic kind_e random_kind();
    int pick;
    pick = $urandom % 100;
    if (pick < 30) return KIND_ALU;
    if (pick < 40) return KIND_SFU;
    if (pick < 55) return KIND_LDST;
    if (pick < 63) return KIND_BRA_COND;
    if (pick < 71) return KIND_BRA_JUMP;
    if (pick < 76) return KIND_EXIT;
    if (pick < 84) return KIND_BAR;
    if (pick < 93) return KIND_NOP;
    return KIND_BAD_OP;
  endfunction

  function automatic void random_head(input int w, input pc_t pc);
    set_head(w, random_kind(), pc);
    ib_sch_head_uop_i[w].dst_valid = ib_sch_head_uop_i[w].unit != UNIT_CTRL && chance(3, 4);
    if (ib_sch_head_fault_i[w] == SLOT_OK && chance(1, 25)) begin
      ib_sch_head_fault_i[w] = SLOT_REG_RANGE;
    end
    if (chance(1, 8)) begin
      rs_sch_rpc_i[w] = pc;
    end else if (chance(1, 8)) begin
      rs_sch_rpc_i[w] = RPC_BASE;
    end
    if (chance(1, 16)) begin
      case ($urandom % 3)
        0:       rs_sch_mask_i[w] = '1;
        1:       rs_sch_mask_i[w] = mask_t'(1) << ($urandom % NUM_LANES);
        default: rs_sch_mask_i[w] = mask_t'({$urandom});
      endcase
    end
  endfunction

  function automatic void random_other(input int w, input pc_t pc);
    kind_e kind;
    kind = random_kind();
    set_other(w, kind, pc);
    ib_sch_other_uop_i[w].dst_valid = ib_sch_other_uop_i[w].unit != UNIT_CTRL && chance(3, 4);
    if (ib_sch_other_fault_i[w] == SLOT_OK && chance(1, 25)) begin
      ib_sch_other_fault_i[w] = SLOT_REG_RANGE;
    end
    if (chance(1, 16)) rs_sch_rpc_i[w] = pc;
  endfunction

  function automatic void random_drive();
    int candidates[$];
    int pick;

    for (int w = 0; w < LW; w++) begin
      bit issued;
      issued = seen_issue == w;

      // Warp state as warp control would move it, with the barrier arrival
      // applied zero to two cycles after the BAR issues
      case (warp_state[w])
        WARP_LAUNCHED: begin
          warp_state[w]           = WARP_ACTIVE;
          ib_sch_head_valid_i[w]  = 1'b0;
          ib_sch_other_valid_i[w] = 1'b0;
          rs_sch_rpc_i[w]         = RPC_BASE;
        end
        WARP_ACTIVE: begin
          if (seen_fault == w && chance(1, 2)) begin
            warp_state[w] = WARP_FREE;
          end else if (chance(1, 500)) begin
            warp_state[w] = WARP_FREE;
          end else if (issued && is_ctrl(seen_issue_uop, CTRL_BAR)) begin
            arrive_delay[w] = $urandom % 3;
            warp_state[w]   = arrive_delay[w] == 0 ? WARP_PARKED : WARP_ARRIVING;
          end
        end
        WARP_ARRIVING: begin
          arrive_delay[w]--;
          if (arrive_delay[w] == 0) warp_state[w] = WARP_PARKED;
        end
        WARP_PARKED: begin
          if (chance(1, 10)) warp_state[w] = WARP_ACTIVE;
        end
        default: ;
      endcase
      wc_sch_active_x[w] = warp_state[w] == WARP_ACTIVE || warp_state[w] == WARP_ARRIVING;

      // Slots, the head first
      if (!ib_sch_head_valid_i[w]) begin
        ib_sch_other_valid_i[w] = 1'b0;
        if (chance(1, 3)) random_head(w, pc_t'($urandom % 256));
      end else if (chance(1, 20)) begin
        ib_sch_other_valid_i[w] = 1'b0;
        random_head(w, pc_t'($urandom % 256));
      end else if (!ib_sch_other_valid_i[w] && chance(1, 2)) begin
        random_other(w, ib_sch_head_pc_i[w] + 1);
      end

      // Scoreboard and collector terms
      for (int s = 0; s < SLOTS; s++) begin
        sb_sch_dep_clear_i[w][s] = chance(7, 8);
        sb_sch_cross_i[w][s]     = chance(1, 4);
      end
      sb_sch_free_valid_i[w] = chance(7, 8);
      sb_sch_free_two_i[w]   = sb_sch_free_valid_i[w] && chance(3, 4);
      if (chance(1, 4)) sb_sch_free_tag_i[w] = tag_t'($urandom % PWT_ENTRIES);
      oc_sch_cu_held_i[w] = chance(1, 4);
    end

    oc_sch_cu_available_i = chance(3, 4);
    spare_hint = chance(2, 3);
    rs_sch_event_ready_i = chance(2, 3);

    // Launch of a free warp
    candidates = {};
    for (int w = 0; w < LW; w++) begin
      if (warp_state[w] == WARP_FREE) candidates.push_back(w);
    end
    if (candidates.size() > 0 && chance(1, 4)) begin
      pick                  = candidates[$urandom%candidates.size()];
      warp_state[pick]      = WARP_LAUNCHED;
      wc_sch_launch_valid_x = 1'b1;
      wc_sch_launch_warp_x  = warp_t'(pick);
    end

    // Pop grant among the warps that request now
    candidates = {};
    for (int w = 0; w < LW; w++) begin
      if (pop_request(w)) candidates.push_back(w);
    end
    if (candidates.size() > 0 && chance(1, 2)) begin
      pick                     = candidates[$urandom%candidates.size()];
      rs_sch_pop_grant_valid_i = 1'b1;
      rs_sch_pop_grant_warp_i  = warp_t'(pick);
      if (chance(1, 4)) begin
        rs_sch_done_valid_x = 1'b1;
        rs_sch_done_warp_x  = warp_t'(pick);
      end
    end

    // Done for a pending warp, which then refetches
    if (!rs_sch_done_valid_x && chance(1, 3)) begin
      candidates = {};
      for (int w = 0; w < LW; w++) begin
        if (model_pending[w] && warp_state[w] != WARP_FREE && warp_state[w] != WARP_LAUNCHED) begin
          candidates.push_back(w);
        end
      end
      if (candidates.size() > 0) begin
        pick                = candidates[$urandom%candidates.size()];
        rs_sch_done_valid_x = 1'b1;
        rs_sch_done_warp_x  = warp_t'(pick);
        if (chance(1, 2)) begin
          ib_sch_head_valid_i[pick]  = 1'b0;
          ib_sch_other_valid_i[pick] = 1'b0;
        end
        if (chance(1, 2)) rs_sch_rpc_i[pick] = pc_t'($urandom % 256);
      end
    end
  endfunction

  task automatic random_traffic(input int run);
    void'($urandom(SEED * 1000 + run));
    reset_dut($sformatf("random run %0d", run));
    for (int w = 0; w < LW; w++) begin
      warp_state[w] = WARP_FREE;
    end
    repeat (RANDOM_CYCLES) begin
      random_drive();
      tick();
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic void require(input string what, input int count, input int minimum);
    if (count < minimum) fail($sformatf("coverage: %s %0d, need %0d", what, count, minimum));
  endfunction

  initial begin
    done        = 1'b0;
    cycle       = 0;
    phase       = "reset";
    phase_cycle = 0;
    rst_n       = 1'b0;
    idle_inputs();
    model_reset();
    @(negedge clk);

    directed_launch_order();
    directed_resources();
    directed_scoreboard();
    directed_rpc_and_faults();
    directed_two_stage();
    $display("%s: directed cases passed after %0d cycles", NAME, cycle);

    for (int run = 0; run < RANDOM_RUNS; run++) random_traffic(run);

    $display("%s: %0d issues, %0d greedy, %0d oldest among several, %0d faults", NAME, count_issue,
             count_greedy, count_oldest, count_fault);
    $display("%s: %0d pop requests, %0d grants, %0d done, %0d grant with done, %0d launches", NAME,
             count_pop_request, count_grant, count_done, count_grant_done, count_launch);
    $display("%s: blocked on collector %0d, stack %0d, held unit %0d", NAME, count_blocked_cu,
             count_blocked_event, count_blocked_bar);
    $display("%s: %0d back-to-back, %0d cancelled, %0d barrier holds, %0d without a spare unit",
             NAME, count_back_to_back, count_cancel, count_bar_hold, count_spare_block);

    for (int k = 0; k < NUM_KINDS - 1; k++) begin
      require($sformatf("issues of kind %0d", k), count_kind[k], 50);
    end
    require("greedy issues", count_greedy, 1000);
    require("oldest-first issues", count_oldest, 1000);
    require("head faults", count_fault, 100);
    require("pop grants", count_grant, 100);
    require("grant with done", count_grant_done, 20);
    require("launches of pending warps", count_launch_pending, 5);
    require("collector stalls", count_blocked_cu, 100);
    require("stack stalls", count_blocked_event, 100);
    require("barrier stalls", count_blocked_bar, 50);
    require("back-to-back issues", count_back_to_back, 500);
    require("cancelled selections", count_cancel, 100);
    require("barrier holds", count_bar_hold, 20);
    require("issues without a spare unit", count_spare_block, 100);

    done = 1'b1;
  end

endmodule

module tb_sched;

  localparam int WATCHDOG = 200000;

  logic clk;
  logic single_done;
  logic dual_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // One and two schedulers
  // ==========================================================================

  tb_sched_env #(
      .NUM_SCHED(1),
      .SEED     (1),
      .NAME     ("single")
  ) u_single (
      .clk (clk),
      .done(single_done)
  );

  tb_sched_env #(
      .NUM_SCHED(2),
      .SEED     (2),
      .NAME     ("dual")
  ) u_dual (
      .clk (clk),
      .done(dual_done)
  );

  // ==========================================================================
  // Watchdog and verdict
  // ==========================================================================

  initial begin
    int cycles;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end while (!(single_done === 1'b1 && dual_done === 1'b1));
    $display("TEST PASSED");
    $finish;
  end

endmodule
