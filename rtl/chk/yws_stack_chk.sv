// ============================================================================
// yws_stack_chk.sv : reconvergence stack protocol and invariant checks
// ============================================================================

module yws_stack_chk
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    localparam int LW        = NUM_WARPS / NUM_SCHED
) (
    input logic clk,
    // Assertions are disabled by the same asynchronous reset as the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                 sch_rs_event_valid_i,
    input logic                 rs_sch_event_ready_i,
    input ctrl_event_t          sch_rs_event_i,
    input logic                 oc_rs_branch_valid_d,
    input logic                 rs_oc_branch_ready_d,
    input branch_t              oc_rs_branch_d,
    input logic        [LW-1:0] sch_rs_pop_request_i,
    input logic                 rs_sch_pop_grant_valid_i,
    input warp_t                rs_sch_pop_grant_warp_i,
    input logic                 rs_sch_done_valid_x,
    input warp_t                rs_sch_done_warp_x,
    input logic                 rs_ib_redirect_valid_x,
    input warp_t                rs_ib_redirect_warp_x,
    input logic                 rs_wc_finish_valid_x,
    // The finish pc is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input fault_t               rs_wc_finish_x,
    /* verilator lint_on UNUSEDSIGNAL */

    // Internal
    input logic [     LW-1:0][DEPTH_W-1:0] ctx_depth_q,
    input logic                            engine_idle,
    input logic                            take_any,
    input logic                            decide_pop,
    input logic [DEPTH_W-1:0]              cur_depth
);

  // ==========================================================================
  // Events outstanding per warp
  // ==========================================================================

  logic          branch_fire;
  logic          event_fire;
  logic [LW-1:0] start_hit;
  logic [LW-1:0] end_hit;
  logic [LW-1:0] grant_hit;
  logic [LW-1:0] done_hit;
  logic [LW-1:0] finish_hit;
  logic [LW-1:0] redirect_hit;
  logic [LW-1:0] outstanding_q;
  logic          depth_over;

  assign branch_fire = oc_rs_branch_valid_d && rs_oc_branch_ready_d;
  assign event_fire  = sch_rs_event_valid_i && rs_sch_event_ready_i;

  always_comb begin
    start_hit    = '0;
    end_hit      = '0;
    grant_hit    = '0;
    done_hit     = '0;
    finish_hit   = '0;
    redirect_hit = '0;
    depth_over   = 1'b0;
    for (int w = 0; w < LW; w++) begin
      grant_hit[w] = rs_sch_pop_grant_valid_i && (int'(rs_sch_pop_grant_warp_i) == w);
      done_hit[w] = rs_sch_done_valid_x && (int'(rs_sch_done_warp_x) == w);
      finish_hit[w] = rs_wc_finish_valid_x && (int'(rs_wc_finish_x.warp) == w);
      redirect_hit[w] = rs_ib_redirect_valid_x && (int'(rs_ib_redirect_warp_x) == w);
      start_hit[w]    = (branch_fire && (int'(oc_rs_branch_d.warp) == w)) ||
                        (event_fire && (int'(sch_rs_event_i.warp) == w)) ||
                        grant_hit[w];
      end_hit[w] = done_hit[w] || finish_hit[w];
      depth_over = depth_over || (int'(ctx_depth_q[w]) > STACK_DEPTH);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q | start_hit) & ~end_hit;
    end
  end

  // ==========================================================================
  // Input handshakes
  // ==========================================================================

  a_branch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    oc_rs_branch_valid_d && !rs_oc_branch_ready_d
    |=> oc_rs_branch_valid_d && $stable(
      oc_rs_branch_d
  ))
  else $error("yws_stack: branch dropped or changed while not ready");

  a_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rs_event_valid_i && !rs_sch_event_ready_i
    |=> sch_rs_event_valid_i && $stable(
      sch_rs_event_i
  ))
  else $error("yws_stack: issue event dropped or changed while not ready");

  a_taken_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
    oc_rs_branch_valid_d |-> ((oc_rs_branch_d.taken & ~oc_rs_branch_d.active) == '0))
  else
    $error(
        "yws_stack: taken mask %h outside active mask %h",
        oc_rs_branch_d.taken,
        oc_rs_branch_d.active
    );

  a_one_event_per_warp :
  assert property (@(posedge clk) disable iff (!rst_n) (start_hit & outstanding_q) == '0)
  else $error("yws_stack: second event for a warp with one outstanding");

  // The stack proof assumes this of its inputs
  a_one_start_per_warp :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(branch_fire && event_fire && (oc_rs_branch_d.warp == sch_rs_event_i.warp)) &&
    !(event_fire && rs_sch_pop_grant_valid_i && (sch_rs_event_i.warp == rs_sch_pop_grant_warp_i)))
  else $error("yws_stack: two events start for warp %0d in one cycle", sch_rs_event_i.warp);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_sch_pop_grant_valid_i |-> ((grant_hit & sch_rs_pop_request_i) != '0))
  else $error("yws_stack: pop grant to warp %0d without request", rs_sch_pop_grant_warp_i);

  // ==========================================================================
  // Engine
  // ==========================================================================

  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take_any |-> engine_idle)
  else $error("yws_stack: event taken while another is in progress");

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {branch_fire, rs_sch_pop_grant_valid_i}
  ))
  else $error("yws_stack: branch and pop taken in one cycle");

  a_end_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rs_sch_done_valid_x || rs_wc_finish_valid_x) |-> !engine_idle)
  else $error("yws_stack: done or finish with no event in progress");

  a_done_xor_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rs_sch_done_valid_x && rs_wc_finish_valid_x))
  else $error("yws_stack: done and finish in one cycle");

  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_sch_done_valid_x |-> ((done_hit & outstanding_q) != '0))
  else $error("yws_stack: done for warp %0d with no event", rs_sch_done_warp_x);

  a_finish_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_wc_finish_valid_x |-> ((finish_hit & outstanding_q) != '0))
  else $error("yws_stack: finish for warp %0d with no event", rs_wc_finish_x.warp);

  a_redirect_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_ib_redirect_valid_x |-> ((redirect_hit & outstanding_q) != '0) && !engine_idle)
  else $error("yws_stack: redirect for warp %0d with no event", rs_ib_redirect_warp_x);

  a_finish_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_wc_finish_valid_x
    |-> rs_wc_finish_x.status inside {STATUS_EXIT, STATUS_STACK_OVERFLOW})
  else $error("yws_stack: finish with status %0d", rs_wc_finish_x.status);

  a_redirect_no_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rs_ib_redirect_valid_x && rs_wc_finish_valid_x))
  else $error("yws_stack: redirect with finish");

  // ==========================================================================
  // Stack invariants
  // ==========================================================================

  a_depth_max :
  assert property (@(posedge clk) disable iff (!rst_n) !depth_over)
  else $error("yws_stack: depth above %0d", STACK_DEPTH);

  a_pop_depth :
  assert property (@(posedge clk) disable iff (!rst_n) decide_pop |-> (cur_depth != '0))
  else $error("yws_stack: pop at depth 0");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  localparam int COVER_LOCAL_W = (LW > 1) ? $clog2(LW) : 1;

  logic cover_depth_full;
  logic cover_exit_divergent;

  always_comb begin
    logic [COVER_LOCAL_W-1:0] event_local;
    event_local      = sch_rs_event_i.warp[COVER_LOCAL_W-1:0];
    cover_depth_full = 1'b0;
    for (int w = 0; w < LW; w++) begin
      cover_depth_full = cover_depth_full || (ctx_depth_q[w] == DEPTH_W'(STACK_DEPTH));
    end
    cover_exit_divergent = sch_rs_event_valid_i && rs_sch_event_ready_i &&
                           sch_rs_event_i.is_exit && int'(event_local) < LW &&
                           ctx_depth_q[event_local] != '0;
  end

  c_stack_depth_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_depth_full);

  c_exit_while_divergent :
  cover property (@(posedge clk) disable iff (!rst_n) cover_exit_divergent);
  // ==========================================================================
  // Proof twins
  // ==========================================================================

  // Same labels as the properties proved on the reduced stack. The shadow
  // keeps every entry here, where the proof watches one warp and depth.
  localparam int TWIN_LOCAL_W = (LW > 1) ? $clog2(LW) : 1;

  // Engine state codes as numbers, because Verilator 5.052 cannot resolve
  // an enum item through an upward reference when the unit is instanced twice
  localparam int TWIN_ST_PATH = 2;
  localparam int TWIN_ST_POP = 4;

  // Stack entry as stored, PC, reconvergence PC and mask
  localparam int TWIN_ENTRY_W = 2 * PC_W + NUM_LANES;

  typedef logic [DEPTH_W-1:0] twin_depth_t;

  logic        [LW-1:0][STACK_DEPTH-1:0]                     twin_written_q;
  logic        [LW-1:0][STACK_DEPTH-1:0][TWIN_ENTRY_W-1:0] twin_entry_q;
  logic                                                      twin_event_wrote_q;
  logic                                                      twin_ram_write;
  logic                                                      twin_below_top;
  logic                                                      twin_work;
  logic                                                      twin_pop;
  logic                                                      twin_overflow;
  logic        [TWIN_LOCAL_W-1:0]                            twin_local;
  twin_depth_t                                               twin_write_depth;
  twin_depth_t                                               twin_op_depth;

  assign twin_local       = yws_stack.op_local;
  assign twin_ram_write   = yws_stack.ram_enable && yws_stack.ram_write;
  assign twin_write_depth = twin_depth_t'(yws_stack.ram_index);
  assign twin_op_depth    = ctx_depth_q[twin_local];
  assign twin_below_top   = twin_ram_write && ((twin_write_depth + twin_depth_t'(1)) < twin_op_depth);
  assign twin_work        = (int'(yws_stack.state_q) >= TWIN_ST_PATH) &&
                            (int'(yws_stack.state_q) <= TWIN_ST_POP);
  assign twin_pop         = int'(yws_stack.state_q) == TWIN_ST_POP;
  assign twin_overflow    = rs_wc_finish_valid_x &&
                            (rs_wc_finish_x.status == STATUS_STACK_OVERFLOW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_written_q <= '0;
    end else begin
      for (int w = 0; w < LW; w++) begin
        if (yws_stack.wc_rs_launch_valid_x && (int'(yws_stack.wc_rs_launch_warp_x) == w)) begin
          twin_written_q[w] <= '0;
        end
      end
      if (twin_ram_write) begin
        twin_written_q[twin_local][yws_stack.ram_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (twin_ram_write) begin
      twin_entry_q[twin_local][yws_stack.ram_index] <= yws_stack.ram_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_event_wrote_q <= 1'b0;
    end else if (take_any) begin
      twin_event_wrote_q <= 1'b0;
    end else if (twin_ram_write || yws_stack.ctx_write || yws_stack.exited_write) begin
      twin_event_wrote_q <= 1'b1;
    end
  end

  a_fv_stack_depth_max :
  assert property (@(posedge clk) disable iff (!rst_n) !depth_over)
  else $error("yws_stack: depth above %0d", STACK_DEPTH);

  a_fv_stack_work_depth_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    !twin_work || (int'(yws_stack.work_depth_q) <= STACK_DEPTH))
  else $error("yws_stack: working depth above %0d", STACK_DEPTH);

  a_fv_stack_write_top :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_below_top)
  else $error("yws_stack: write below the top entry of warp %0d", twin_local);

  a_fv_stack_pop_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !twin_pop || (twin_written_q[twin_local][yws_stack.work_depth_q[DEPTH_W-2:0]] &&
                  (yws_stack.entry_top == twin_entry_q[twin_local][yws_stack.work_depth_q[DEPTH_W-2:0]])))
  else $error("yws_stack: popped entry differs from the one pushed");

  a_fv_stack_pop_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    !twin_pop || (yws_stack.work_depth_q < twin_op_depth))
  else $error("yws_stack: pop of an entry above the depth");

  a_fv_stack_overflow_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    !twin_overflow || (!twin_event_wrote_q && !twin_ram_write && !yws_stack.ctx_write &&
                       !yws_stack.exited_write))
  else $error("yws_stack: overflow with an entry or context written");

endmodule

bind yws_stack yws_stack_chk #(.NUM_SCHED(NUM_SCHED)) u_chk (.*);
