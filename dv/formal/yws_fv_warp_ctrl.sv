// ============================================================================
// yws_fv_warp_ctrl.sv : warp control barrier proof harness
// ============================================================================

module yws_fv_warp_ctrl
  import yws_pkg::*;
(
    input logic clk,

    input logic    cta_ws_launch_valid_x,
    input launch_t cta_ws_launch_x,
    input logic    cta_ws_retire_ready_x,

    input logic   sch_wc_bar_valid_i,
    input warp_t  sch_wc_bar_warp_i,
    input logic   sch_wc_fault_valid_x,
    input fault_t sch_wc_fault_x,
    input logic   rs_wc_finish_valid_x,
    input fault_t rs_wc_finish_x,

    input logic [NUM_WARPS-1:0] oc_wc_cu_held_x,
    input logic [NUM_WARPS-1:0] sb_wc_pending_x,
    input logic [NUM_WARPS-1:0] ib_wc_fetch_busy_x
);

  localparam int FV_CTAS = 2;

  localparam logic [2:0] WARP_FREE = 3'd0;
  localparam logic [2:0] WARP_ACTIVE = 3'd1;
  localparam logic [2:0] WARP_BARRIER = 3'd2;
  localparam logic [2:0] WARP_DRAIN = 3'd3;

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

  logic                               ws_cta_launch_ready_x;
  logic                               ws_cta_retire_valid_x;
  retire_t                            ws_cta_retire_x;
  logic                               wc_launch_valid_x;
  launch_t                            wc_launch_x;
  logic       [NUM_WARPS-1:0]         wc_active_x;
  logic       [NUM_WARPS-1:0]         wc_fetch_enable_x;
  row_t       [NUM_WARPS-1:0]         wc_reg_base_x;
  reg_count_t [NUM_WARPS-1:0]         wc_reg_count_x;
  logic                               wc_cr_fault_valid_x;
  retire_t                            wc_cr_fault_x;

  yws_warp_ctrl #(
      .NUM_SCHED(1)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cta_ws_launch_valid_x(cta_ws_launch_valid_x),
      .ws_cta_launch_ready_x(ws_cta_launch_ready_x),
      .cta_ws_launch_x      (cta_ws_launch_x),
      .ws_cta_retire_valid_x(ws_cta_retire_valid_x),
      .cta_ws_retire_ready_x(cta_ws_retire_ready_x),
      .ws_cta_retire_x      (ws_cta_retire_x),
      .wc_launch_valid_x    (wc_launch_valid_x),
      .wc_launch_x          (wc_launch_x),
      .wc_active_x          (wc_active_x),
      .wc_fetch_enable_x    (wc_fetch_enable_x),
      .wc_reg_base_x        (wc_reg_base_x),
      .wc_reg_count_x       (wc_reg_count_x),
      .sch_wc_bar_valid_i   (sch_wc_bar_valid_i),
      .sch_wc_bar_warp_i    (sch_wc_bar_warp_i),
      .sch_wc_fault_valid_x (sch_wc_fault_valid_x),
      .sch_wc_fault_x       (sch_wc_fault_x),
      .rs_wc_finish_valid_x (rs_wc_finish_valid_x),
      .rs_wc_finish_x       (rs_wc_finish_x),
      .oc_wc_cu_held_x      (oc_wc_cu_held_x),
      .sb_wc_pending_x      (sb_wc_pending_x),
      .ib_wc_fetch_busy_x   (ib_wc_fetch_busy_x),
      .wc_cr_fault_valid_x  (wc_cr_fault_valid_x),
      .wc_cr_fault_x        (wc_cr_fault_x)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Warps launched into each open CTA, as the CTA source counts them
  logic  [FV_CTAS-1:0] open_q;
  warp_t [FV_CTAS-1:0] launched_q;
  warp_t [FV_CTAS-1:0] size_q;
  logic                launch_fire;
  logic  [FV_CTAS-1:0] last_retire;

  assign launch_fire = cta_ws_launch_valid_x && ws_cta_launch_ready_x;

  for (genvar c = 0; c < FV_CTAS; c++) begin : g_cta
    assign last_retire[c] = ws_cta_retire_valid_x && cta_ws_retire_ready_x &&
                            (int'(ws_cta_retire_x.cta) == c) &&
                            ((dut.cta_retired_q[c] + 1'b1) == dut.cta_warps_q[c]);
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < FV_CTAS; c++) begin
      if (!rst_n) begin
        open_q[c]     <= 1'b0;
        launched_q[c] <= '0;
      end else if (launch_fire && (int'(cta_ws_launch_x.cta) == c) &&
                   (!open_q[c] || last_retire[c])) begin
        open_q[c]     <= 1'b1;
        launched_q[c] <= warp_t'(1);
        size_q[c]     <= cta_ws_launch_x.cta_warps;
      end else if (launch_fire && (int'(cta_ws_launch_x.cta) == c)) begin
        launched_q[c] <= launched_q[c] + 1'b1;
      end else if (last_retire[c]) begin
        open_q[c] <= 1'b0;
      end
    end
  end

  // Events come from ACTIVE warps only, one per warp and cycle, as the
  // unit's own checker requires. An arrival names a warp that exists,
  // because the unit indexes its warp table with it before the ACTIVE
  // check. A CTA keeps its size and launches no more warps than it has.
  always_comb begin
    if (rst_n) begin
      assume (int'(cta_ws_launch_x.warp) < NUM_WARPS);
      assume (int'(cta_ws_launch_x.cta) < FV_CTAS);
      assume (int'(cta_ws_launch_x.cta_warps) <= NUM_WARPS);
      assume (cta_ws_launch_x.cta_warps != '0);
      assume (!sch_wc_bar_valid_i || (int'(sch_wc_bar_warp_i) < NUM_WARPS));
      assume ((dut.bar_hit_x & ~dut.warp_active_x) == '0);
      assume ((dut.end_hit_x & ~dut.warp_active_x) == '0);
      assume ((dut.bar_hit_x & dut.end_hit_x) == '0);
      for (int c = 0; c < FV_CTAS; c++) begin
        if (cta_ws_launch_valid_x && (int'(cta_ws_launch_x.cta) == c) && open_q[c] &&
            !last_retire[c]) begin
          assume (cta_ws_launch_x.cta_warps == size_q[c]);
          assume (launched_q[c] < size_q[c]);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic early_release;
  logic short_release;

  always_comb begin
    early_release = 1'b0;
    short_release = 1'b0;
    for (int c = 0; c < FV_CTAS; c++) begin
      if (dut.cta_release_x[c]) begin
        short_release |= !open_q[c] || (launched_q[c] != size_q[c]);
        for (int w = 0; w < NUM_WARPS; w++) begin
          early_release |= (int'(dut.cta_q[w]) == c) &&
                           ((dut.state_q[w] == WARP_ACTIVE) || (dut.state_q[w] == WARP_DRAIN));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_fv_wc_barrier_all_arrived : assert (!early_release);
      a_fv_wc_barrier_all_launched : assert (!short_release);
    end
  end

endmodule
