// ============================================================================
// yws_fv_collector.sv : operand collector proof harness
// ============================================================================

module yws_fv_collector
  import yws_pkg::*;
#(
    parameter  int NUM_BANKS = 2,
    parameter  int BANK_ROWS = 16,
    parameter  int NUM_CU    = 2,
    localparam int CU_W      = $clog2(NUM_CU),
    localparam int LANE_IDX_W = $clog2(NUM_LANES),
    localparam int STAMP_W   = 3,
    localparam int LDST_SLOTS = 4,
    localparam int SLOT_W    = $clog2(LDST_SLOTS)
) (
    input logic clk,

    input logic   sch_oc_alloc_valid_i,
    input issue_t sch_oc_alloc_i,
    input row_t   [NUM_WARPS-1:0] wc_oc_reg_base_x,

    input row_data_t [NUM_BANKS-1:0] rf_oc_read_data_c3,
    input logic      [NUM_BANKS-1:0] wb_oc_urgent_c1,
    input logic      [NUM_BANKS-1:0] wb_rf_write_valid_c2,

    input logic alu_ws_credit_d,
    input logic sfu_ws_credit_d,
    input logic ldst_ws_credit_d,

    input logic  ldst_ws_accept_valid_d,
    input mask_t ldst_ws_reject_mask_d,

    input logic rs_oc_branch_ready_d
);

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

  logic                             oc_sch_cu_available_i;
  logic                             oc_sch_cu_spare_i;
  logic                             oc_sch_cu_hint_i;
  logic      [NUM_WARPS-1:0]        oc_cu_held_x;
  logic      [NUM_BANKS-1:0]        oc_rf_read_valid_c2;
  row_t      [NUM_BANKS-1:0]        oc_rf_read_row_c2;
  logic      [NUM_BANKS-1:0]        oc_wb_read_grant_c1;
  logic                             ws_alu_valid_d;
  logic                             ws_sfu_valid_d;
  logic                             ws_ldst_valid_d;
  dispatch_t                        ws_pipe_payload_d;
  logic                             ws_ldst_accept_ready_d;
  logic                             oc_rs_branch_valid_d;
  branch_t                          oc_rs_branch_d;
  logic      [               4:0]   oc_cr_collecting_x;
  logic      [               4:0]   oc_cr_collected_x;
  logic      [               4:0]   oc_cr_conflict_x;
  logic                             oc_cr_replay_x;
  logic      [               4:0]   oc_cr_held_x;
  logic                             oc_cr_perr_valid_x;
  perr_e                            oc_cr_perr_x;

  yws_collector #(
      .NUM_SCHED(1),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS),
      .NUM_CU   (NUM_CU)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sch_oc_alloc_valid_i  (sch_oc_alloc_valid_i),
      .sch_oc_alloc_i        (sch_oc_alloc_i),
      .oc_sch_cu_available_i (oc_sch_cu_available_i),
      .oc_sch_cu_spare_i     (oc_sch_cu_spare_i),
      .oc_sch_cu_hint_i      (oc_sch_cu_hint_i),
      .oc_cu_held_x          (oc_cu_held_x),
      .wc_oc_reg_base_x      (wc_oc_reg_base_x),
      .oc_rf_read_valid_c2   (oc_rf_read_valid_c2),
      .oc_rf_read_row_c2     (oc_rf_read_row_c2),
      .rf_oc_read_data_c3    (rf_oc_read_data_c3),
      .wb_oc_urgent_c1       (wb_oc_urgent_c1),
      .oc_wb_read_grant_c1   (oc_wb_read_grant_c1),
      .ws_alu_valid_d        (ws_alu_valid_d),
      .ws_sfu_valid_d        (ws_sfu_valid_d),
      .ws_ldst_valid_d       (ws_ldst_valid_d),
      .ws_pipe_payload_d     (ws_pipe_payload_d),
      .alu_ws_credit_d       (alu_ws_credit_d),
      .sfu_ws_credit_d       (sfu_ws_credit_d),
      .ldst_ws_credit_d      (ldst_ws_credit_d),
      .ldst_ws_accept_valid_d(ldst_ws_accept_valid_d),
      .ws_ldst_accept_ready_d(ws_ldst_accept_ready_d),
      .ldst_ws_reject_mask_d (ldst_ws_reject_mask_d),
      .oc_rs_branch_valid_d  (oc_rs_branch_valid_d),
      .rs_oc_branch_ready_d  (rs_oc_branch_ready_d),
      .oc_rs_branch_d        (oc_rs_branch_d),
      .oc_cr_collecting_x    (oc_cr_collecting_x),
      .oc_cr_collected_x     (oc_cr_collected_x),
      .oc_cr_conflict_x      (oc_cr_conflict_x),
      .oc_cr_replay_x        (oc_cr_replay_x),
      .oc_cr_held_x          (oc_cr_held_x),
      .oc_cr_perr_valid_x    (oc_cr_perr_valid_x),
      .oc_cr_perr_x          (oc_cr_perr_x)
  );

  // ==========================================================================
  // LDST pipe model
  // ==========================================================================

  // Requests in flight, oldest first, answered once each with a reject mask
  // inside the request mask
  mask_t [LDST_SLOTS-1:0] ldst_mask_q;
  logic  [    SLOT_W-1:0] ldst_head_q;
  logic  [    SLOT_W-1:0] ldst_tail_q;
  logic  [      SLOT_W:0] ldst_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ldst_head_q  <= '0;
      ldst_tail_q  <= '0;
      ldst_count_q <= '0;
    end else begin
      if (ws_ldst_valid_d) begin
        ldst_mask_q[ldst_tail_q] <= ws_pipe_payload_d.mask;
        ldst_tail_q              <= ldst_tail_q + 1'b1;
      end
      if (ldst_ws_accept_valid_d) begin
        ldst_head_q <= ldst_head_q + 1'b1;
      end
      ldst_count_q <= ldst_count_q + (SLOT_W + 1)'(ws_ldst_valid_d) -
                      (SLOT_W + 1)'(ldst_ws_accept_valid_d);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!sch_oc_alloc_valid_i || oc_sch_cu_available_i);
      assume (int'(sch_oc_alloc_i.warp) < NUM_WARPS);
      assume (sch_oc_alloc_i.mask != '0);
      assume (sch_oc_alloc_i.uop.unit != UNIT_CTRL);
      assume (int'(ldst_count_q) < LDST_SLOTS);
      if (ldst_ws_accept_valid_d) begin
        assume (ldst_count_q != '0);
        assume ((ldst_ws_reject_mask_d & ~ldst_mask_q[ldst_head_q]) == '0);
      end
    end
  end

  // ==========================================================================
  // Unit events
  // ==========================================================================

  logic [NUM_CU-1:0] alloc_unit;
  logic [NUM_CU-1:0] unit_valid;
  logic [NUM_CU-1:0] unit_free;
  logic [NUM_CU-1:0] unit_move;
  logic [NUM_CU-1:0] unit_release;
  logic [NUM_CU-1:0] unit_replay;

  assign alloc_unit   = dut.alloc_unit_x[0];
  assign unit_valid   = dut.unit_valid_x;
  assign unit_free    = dut.unit_free_x;
  assign unit_move    = dut.unit_move_x;
  assign unit_release = dut.unit_release_x;
  assign unit_replay  = dut.unit_replay_x;

  // ==========================================================================
  // Allocation and bank ports
  // ==========================================================================

  // The grant of C1 is registered and drives the RAM pins in C2, where every
  // access to a bank port is counted. The writeback side writes a bank in C2
  // only if it was urgent in C1 or saw no read grant there, as its own
  // checker asserts, and is a free input under that rule.
  logic                                        alloc_busy;
  logic                                        alloc_many;
  logic                                        port_clash;
  logic [NUM_BANKS-1:0]                        grant_c2_q;
  logic [NUM_BANKS-1:0]                        urgent_c2_q;
  logic [   NUM_CU-1:0][NUM_SRC-1:0]           source_c2_q;
  logic [   NUM_CU-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] bank_c2_q;
  row_t [   NUM_CU-1:0][NUM_SRC-1:0]           row_c2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_c2_q  <= '0;
      urgent_c2_q <= '0;
      source_c2_q <= '0;
    end else begin
      grant_c2_q  <= oc_wb_read_grant_c1;
      urgent_c2_q <= wb_oc_urgent_c1;
      source_c2_q <= dut.arb_grant_c1;
    end
    bank_c2_q <= dut.unit_bank_x;
    row_c2_q  <= dut.unit_row_x;
  end

  always_comb begin
    if (rst_n) begin
      assume ((wb_rf_write_valid_c2 & grant_c2_q & ~urgent_c2_q) == '0);
    end
  end

  always_comb begin
    alloc_busy = |(alloc_unit & unit_valid & ~unit_free);
    alloc_many = (alloc_unit & (alloc_unit - 1'b1)) != '0;
    port_clash = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      port_clash |= grant_c2_q[b] != oc_rf_read_valid_c2[b];
      port_clash |= oc_rf_read_valid_c2[b] && wb_rf_write_valid_c2[b];
      port_clash |= urgent_c2_q[b] && oc_rf_read_valid_c2[b];
      for (int u = 0; u < NUM_CU; u++) begin
        for (int k = 0; k < NUM_SRC; k++) begin
          port_clash |= source_c2_q[u][k] && bank_c2_q[u][k][b] &&
                        (!oc_rf_read_valid_c2[b] || (row_c2_q[u][k] != oc_rf_read_row_c2[b]));
        end
      end
    end
  end

  // ==========================================================================
  // Order per warp
  // ==========================================================================

  // Every allocation of a warp takes the next stamp, every free of that
  // warp retires the oldest one
  logic [NUM_WARPS-1:0][STAMP_W-1:0] alloc_stamp_q;
  logic [NUM_WARPS-1:0][STAMP_W-1:0] free_stamp_q;
  logic [   NUM_CU-1:0][STAMP_W-1:0] unit_stamp_q;
  logic                              order_wrong;

  always_ff @(posedge clk) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (!rst_n) begin
        alloc_stamp_q[w] <= '0;
        free_stamp_q[w]  <= '0;
      end else begin
        alloc_stamp_q[w] <= alloc_stamp_q[w] +
            STAMP_W'((alloc_unit != '0) && (int'(sch_oc_alloc_i.warp) == w));
        for (int u = 0; u < NUM_CU; u++) begin
          if (unit_free[u] && (int'(dut.unit_warp_x[u]) == w)) begin
            free_stamp_q[w] <= free_stamp_q[w] + 1'b1;
          end
        end
      end
    end
    for (int u = 0; u < NUM_CU; u++) begin
      if (alloc_unit[u]) begin
        unit_stamp_q[u] <= alloc_stamp_q[sch_oc_alloc_i.warp[1:0]];
      end
    end
  end

  always_comb begin
    order_wrong = 1'b0;
    for (int u = 0; u < NUM_CU; u++) begin
      order_wrong |= unit_move[u] &&
          (unit_stamp_q[u] != free_stamp_q[dut.unit_warp_x[u][1:0]]);
    end
  end

  // ==========================================================================
  // Accept and replay of one unit and lane
  // ==========================================================================

  logic [    CU_W-1:0] watch_unit;
  logic [LANE_IDX_W-1:0] watch_lane;
  logic                watch_ldst_q;
  logic                lane_owed_q;
  logic                lane_done_q;
  mask_t               held_mask;
  mask_t               reject;
  logic                answered;
  logic                lane_taken;
  logic                replay_q;
  mask_t               replay_expect_q;
  logic                whole_reject_q;

  // Free initial values, held
  always_ff @(posedge clk) begin
    watch_unit <= watch_unit;
    watch_lane <= watch_lane;
  end

  assign held_mask  = dut.unit_payload_x[watch_unit].mask;
  assign reject     = dut.accept_reject_x[0];
  assign answered   = unit_release[watch_unit] || unit_replay[watch_unit];
  assign lane_taken = answered && held_mask[watch_lane] && !reject[watch_lane];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_ldst_q <= 1'b0;
      lane_owed_q  <= 1'b0;
      lane_done_q  <= 1'b0;
      replay_q     <= 1'b0;
    end else begin
      if (alloc_unit[watch_unit]) begin
        watch_ldst_q <= sch_oc_alloc_i.uop.unit == UNIT_LDST;
        lane_owed_q  <= sch_oc_alloc_i.mask[watch_lane];
        lane_done_q  <= 1'b0;
      end else if (lane_taken) begin
        lane_done_q <= 1'b1;
      end
      replay_q <= unit_replay[watch_unit];
    end
    replay_expect_q <= held_mask & reject;
    whole_reject_q  <= reject == held_mask;
  end

  // ==========================================================================
  // Read wait
  // ==========================================================================

  // Cycles a pending read waits while its bank is not urgent. Urgent cycles
  // are left out because the writeback bounds them.
  localparam int READ_BOUND = (NUM_CU - 1) * NUM_SRC + NUM_SRC - 1;

  logic [NUM_CU-1:0][NUM_SRC-1:0][3:0] read_wait_q;
  logic                                read_late;

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUM_CU; u++) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        if (!rst_n || alloc_unit[u] || !dut.unit_pending_c1[u][k] || dut.arb_grant_c1[u][k]) begin
          read_wait_q[u][k] <= '0;
        end else if (((dut.unit_bank_x[u][k] & wb_oc_urgent_c1) == '0) && (read_wait_q[u][k] != '1)) begin
          read_wait_q[u][k] <= read_wait_q[u][k] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    read_late = 1'b0;
    for (int u = 0; u < NUM_CU; u++) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        read_late |= int'(read_wait_q[u][k]) > READ_BOUND;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      a_fv_oc_alloc_once : assert (!alloc_busy && !alloc_many);
      a_fv_oc_bank_port : assert (!port_clash);
      a_fv_oc_warp_order : assert (!order_wrong);
      a_fv_oc_read_bound : assert (!read_late);
      if (watch_ldst_q && unit_valid[watch_unit]) begin
        a_fv_oc_lane_once : assert (!(lane_taken && (lane_done_q || !lane_owed_q)));
      end
      if (watch_ldst_q && unit_free[watch_unit]) begin
        a_fv_oc_free_empty : assert (unit_release[watch_unit] && (reject == '0));
        a_fv_oc_lane_all : assert (!lane_owed_q || lane_done_q || lane_taken);
      end
      if (replay_q) begin
        a_fv_oc_replay_mask :
        assert (unit_valid[watch_unit] && (held_mask == replay_expect_q));
      end
      if (replay_q && whole_reject_q) begin
        a_fv_oc_whole_reject : assert (unit_valid[watch_unit] && !oc_cr_perr_valid_x);
      end
    end
  end

endmodule
