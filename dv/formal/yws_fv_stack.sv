// ============================================================================
// yws_fv_stack.sv : reconvergence stack proof harness
// ============================================================================

module yws_fv_stack
  import yws_pkg::*;
(
    input logic clk,

    input logic  wc_rs_launch_valid_x,
    input warp_t wc_rs_launch_warp_x,
    input mask_t wc_rs_launch_mask_x,

    input logic        sch_rs_event_valid_i,
    input ctrl_event_t sch_rs_event_i,

    input logic    oc_rs_branch_valid_d,
    input branch_t oc_rs_branch_d,

    input logic [NUM_WARPS-1:0] sch_rs_pop_request_i
);

  localparam int LW = NUM_WARPS;
  localparam int INDEX_W = $clog2(STACK_DEPTH);
  localparam int LOCAL_W = $clog2(LW);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_DECIDE = 3'd1;
  localparam logic [2:0] ST_POP = 3'd4;

  typedef logic [DEPTH_W-1:0] depth_t;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                  rs_sch_event_ready_i;
  logic                  rs_oc_branch_ready_d;
  logic                  rs_sch_pop_grant_valid_i;
  warp_t                 rs_sch_pop_grant_warp_i;
  logic                  rs_sch_done_valid_x;
  warp_t                 rs_sch_done_warp_x;
  logic                  rs_ib_redirect_valid_x;
  warp_t                 rs_ib_redirect_warp_x;
  pc_t                   rs_ib_redirect_pc_x;
  mask_t        [LW-1:0] rs_sch_mask_i;
  pc_t          [LW-1:0] rs_sch_rpc_i;
  logic                  rs_wc_finish_valid_x;
  fault_t                rs_wc_finish_x;

  yws_stack #(
      .NUM_SCHED(1)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .wc_rs_launch_valid_x    (wc_rs_launch_valid_x),
      .wc_rs_launch_warp_x     (wc_rs_launch_warp_x),
      .wc_rs_launch_mask_x     (wc_rs_launch_mask_x),
      .sch_rs_event_valid_i    (sch_rs_event_valid_i),
      .rs_sch_event_ready_i    (rs_sch_event_ready_i),
      .sch_rs_event_i          (sch_rs_event_i),
      .oc_rs_branch_valid_d    (oc_rs_branch_valid_d),
      .rs_oc_branch_ready_d    (rs_oc_branch_ready_d),
      .oc_rs_branch_d          (oc_rs_branch_d),
      .sch_rs_pop_request_i    (sch_rs_pop_request_i),
      .rs_sch_pop_grant_valid_i(rs_sch_pop_grant_valid_i),
      .rs_sch_pop_grant_warp_i (rs_sch_pop_grant_warp_i),
      .rs_sch_done_valid_x     (rs_sch_done_valid_x),
      .rs_sch_done_warp_x      (rs_sch_done_warp_x),
      .rs_ib_redirect_valid_x  (rs_ib_redirect_valid_x),
      .rs_ib_redirect_warp_x   (rs_ib_redirect_warp_x),
      .rs_ib_redirect_pc_x     (rs_ib_redirect_pc_x),
      .rs_sch_mask_i           (rs_sch_mask_i),
      .rs_sch_rpc_i            (rs_sch_rpc_i),
      .rs_wc_finish_valid_x    (rs_wc_finish_valid_x),
      .rs_wc_finish_x          (rs_wc_finish_x)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic          branch_fire;
  logic          event_fire;
  logic [LW-1:0] start_hit;
  logic [LW-1:0] end_hit;
  logic [LW-1:0] launch_hit;
  logic [LW-1:0] outstanding_q;
  logic          branch_hold_q;
  branch_t       branch_hold_data_q;
  logic          event_hold_q;
  ctrl_event_t   event_hold_data_q;

  assign branch_fire = oc_rs_branch_valid_d && rs_oc_branch_ready_d;
  assign event_fire  = sch_rs_event_valid_i && rs_sch_event_ready_i;

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      start_hit[w]  = (branch_fire && (int'(oc_rs_branch_d.warp) == w)) ||
                      (event_fire && (int'(sch_rs_event_i.warp) == w)) ||
                      (rs_sch_pop_grant_valid_i && (int'(rs_sch_pop_grant_warp_i) == w));
      end_hit[w]    = (rs_sch_done_valid_x && (int'(rs_sch_done_warp_x) == w)) ||
                      (rs_wc_finish_valid_x && (int'(rs_wc_finish_x.warp) == w));
      launch_hit[w] = wc_rs_launch_valid_x && (int'(wc_rs_launch_warp_x) == w);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      branch_hold_q <= 1'b0;
      event_hold_q  <= 1'b0;
    end else begin
      outstanding_q <= (outstanding_q | start_hit) & ~end_hit;
      branch_hold_q <= oc_rs_branch_valid_d && !rs_oc_branch_ready_d;
      event_hold_q  <= sch_rs_event_valid_i && !rs_sch_event_ready_i;
    end
    branch_hold_data_q <= oc_rs_branch_d;
    event_hold_data_q  <= sch_rs_event_i;
  end

  // Inputs as the scheduler, resolver and warp control drive them
  always_comb begin
    if (rst_n) begin
      assume (int'(wc_rs_launch_warp_x) < LW);
      assume (int'(sch_rs_event_i.warp) < LW);
      assume (int'(oc_rs_branch_d.warp) < LW);
      assume ((oc_rs_branch_d.taken & ~oc_rs_branch_d.active) == '0);
      assume ((start_hit & outstanding_q) == '0);
      assume (!(branch_fire && event_fire && (oc_rs_branch_d.warp == sch_rs_event_i.warp)));
      assume (!(event_fire && rs_sch_pop_grant_valid_i &&
                (sch_rs_event_i.warp == rs_sch_pop_grant_warp_i)));
      assume ((sch_rs_pop_request_i & outstanding_q) == '0);
      assume ((launch_hit & (outstanding_q | start_hit)) == '0);
      if (branch_hold_q) begin
        assume (oc_rs_branch_valid_d && (oc_rs_branch_d == branch_hold_data_q));
      end
      if (event_hold_q) begin
        assume (sch_rs_event_valid_i && (sch_rs_event_i == event_hold_data_q));
      end
    end
  end

  // ==========================================================================
  // Watched entry
  // ==========================================================================

  // One symbolic warp and depth, taken from the address the RAM keeps
  logic   [LOCAL_W-1:0] watch_warp;
  logic   [INDEX_W-1:0] watch_index;
  logic                 watch_write;
  logic                 watch_pop;
  logic                 shadow_valid_q;
  logic                 ram_write_any;
  logic                 write_below_top;
  logic                 event_wrote_q;
  logic                 overflow;
  depth_t               write_depth;
  depth_t               op_depth;

  assign watch_warp  = dut.u_ram.watch_addr[LOCAL_W+INDEX_W-1:INDEX_W];
  assign watch_index = dut.u_ram.watch_addr[INDEX_W-1:0];

  always_comb begin
    assume ((dut.u_ram.watch_addr >> (LOCAL_W + INDEX_W)) == 0);
  end

  assign ram_write_any = dut.ram_enable && dut.ram_write;
  assign watch_write   = ram_write_any && (dut.u_ram.ram_addr == dut.u_ram.watch_addr);
  assign watch_pop     = (dut.state_q == ST_POP) && (dut.op_local == watch_warp) &&
                         (dut.work_depth_q == depth_t'(watch_index));

  // Written since the warp was last launched
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
    end else if (launch_hit[watch_warp]) begin
      shadow_valid_q <= 1'b0;
    end else if (watch_write) begin
      shadow_valid_q <= 1'b1;
    end
  end

  assign op_depth        = dut.ctx_depth_q[dut.op_local];
  assign write_depth     = depth_t'(dut.ram_index);
  assign write_below_top = ram_write_any && ((write_depth + depth_t'(1)) < op_depth);

  // Writes and context changes of the event under way
  always_ff @(posedge clk) begin
    if (!rst_n || dut.take_any) begin
      event_wrote_q <= 1'b0;
    end else if (ram_write_any || dut.ctx_write || dut.exited_write) begin
      event_wrote_q <= 1'b1;
    end
  end

  logic depth_over;

  always_comb begin
    depth_over = 1'b0;
    for (int w = 0; w < LW; w++) begin
      depth_over |= int'(dut.ctx_depth_q[w]) > STACK_DEPTH;
    end
  end

  assign overflow = rs_wc_finish_valid_x && (rs_wc_finish_x.status == STATUS_STACK_OVERFLOW);

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      a_fv_stack_depth_max : assert (!depth_over);
      if (dut.state_q > ST_DECIDE) begin
        a_fv_stack_work_depth_max : assert (int'(dut.work_depth_q) <= STACK_DEPTH);
      end
      a_fv_stack_write_top : assert (!write_below_top);
      if (watch_pop) begin
        a_fv_stack_pop_pushed : assert (shadow_valid_q && (dut.entry_top == dut.u_ram.watch_q));
        a_fv_stack_pop_live : assert (dut.work_depth_q < dut.ctx_depth_q[watch_warp]);
      end
      if (overflow) begin
        a_fv_stack_overflow_clean :
        assert (!event_wrote_q && !ram_write_any && !dut.ctx_write && !dut.exited_write);
      end
    end
  end

endmodule
