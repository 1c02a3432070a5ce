// ============================================================================
// yws_fv_collector.sv : operand collector proof harness
// ============================================================================

`ifndef YWS_FV_NUM_SCHED
`define YWS_FV_NUM_SCHED 1
`endif
`ifndef YWS_FV_NUM_CU
`define YWS_FV_NUM_CU 2
`endif

module yws_fv_collector
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = `YWS_FV_NUM_SCHED,
    parameter  int NUM_BANKS = 2,
    parameter  int BANK_ROWS = 16,
    parameter  int NUM_CU    = `YWS_FV_NUM_CU,
    localparam int CU_W      = $clog2(NUM_CU),
    localparam int LANE_IDX_W = $clog2(NUM_LANES),
    localparam int STAMP_W   = 3,
    localparam int LDST_SLOTS = 2 * NUM_CU,
    localparam int SLOT_W    = $clog2(LDST_SLOTS)
) (
    input logic clk,

    input logic   [NUM_SCHED-1:0] sch_oc_alloc_valid_i,
    input issue_t [NUM_SCHED-1:0] sch_oc_alloc_i,
    input row_t   [NUM_WARPS-1:0] wc_oc_reg_base_x,

    input row_data_t [NUM_BANKS-1:0] rf_oc_read_data_c3,
    input logic      [NUM_BANKS-1:0] wb_oc_urgent_c1,
    input logic      [NUM_BANKS-1:0] wb_rf_write_valid_c1,

    input logic [NUM_SCHED-1:0] alu_ws_credit_d,
    input logic [NUM_SCHED-1:0] sfu_ws_credit_d,
    input logic [NUM_SCHED-1:0] ldst_ws_credit_d,

    input logic  [NUM_SCHED-1:0] ldst_ws_accept_valid_d,
    input mask_t [NUM_SCHED-1:0] ldst_ws_reject_mask_d,

    input logic [NUM_SCHED-1:0] rs_oc_branch_ready_d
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

  logic      [NUM_SCHED-1:0]        oc_sch_cu_available_i;
  logic      [NUM_SCHED-1:0]        oc_sch_cu_spare_i;
  logic      [NUM_SCHED-1:0]        oc_sch_cu_hint_i;
  logic      [NUM_WARPS-1:0]        oc_cu_held_x;
  logic      [NUM_BANKS-1:0]        oc_rf_read_valid_c1;
  row_t      [NUM_BANKS-1:0]        oc_rf_read_row_c1;
  logic      [NUM_BANKS-1:0]        oc_wb_read_grant_c1;
  logic      [NUM_SCHED-1:0]        ws_alu_valid_d;
  logic      [NUM_SCHED-1:0]        ws_sfu_valid_d;
  logic      [NUM_SCHED-1:0]        ws_ldst_valid_d;
  dispatch_t [NUM_SCHED-1:0]        ws_pipe_payload_d;
  logic      [NUM_SCHED-1:0]        ws_ldst_accept_ready_d;
  logic      [NUM_SCHED-1:0]        oc_rs_branch_valid_d;
  branch_t   [NUM_SCHED-1:0]        oc_rs_branch_d;
  logic      [               4:0]   oc_cr_collecting_x;
  logic      [               4:0]   oc_cr_collected_x;
  logic      [               4:0]   oc_cr_conflict_x;
  logic      [NUM_SCHED-1:0]        oc_cr_replay_x;
  logic      [NUM_SCHED-1:0][4:0]   oc_cr_held_x;
  logic                             oc_cr_perr_valid_x;
  perr_e                            oc_cr_perr_x;

  yws_collector #(
      .NUM_SCHED(NUM_SCHED),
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
      .oc_rf_read_valid_c1   (oc_rf_read_valid_c1),
      .oc_rf_read_row_c1     (oc_rf_read_row_c1),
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

  // Requests in flight per port, oldest first, answered once each with a
  // reject mask inside the request mask
  mask_t [NUM_SCHED-1:0][LDST_SLOTS-1:0] ldst_mask_q;
  logic  [NUM_SCHED-1:0][    SLOT_W-1:0] ldst_head_q;
  logic  [NUM_SCHED-1:0][    SLOT_W-1:0] ldst_tail_q;
  logic  [NUM_SCHED-1:0][      SLOT_W:0] ldst_count_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      if (!rst_n) begin
        ldst_head_q[p]  <= '0;
        ldst_tail_q[p]  <= '0;
        ldst_count_q[p] <= '0;
      end else begin
        if (ws_ldst_valid_d[p]) begin
          ldst_mask_q[p][ldst_tail_q[p]] <= ws_pipe_payload_d[p].mask;
          ldst_tail_q[p]                 <= ldst_tail_q[p] + 1'b1;
        end
        if (ldst_ws_accept_valid_d[p]) begin
          ldst_head_q[p] <= ldst_head_q[p] + 1'b1;
        end
        ldst_count_q[p] <= ldst_count_q[p] + (SLOT_W + 1)'(ws_ldst_valid_d[p]) -
                           (SLOT_W + 1)'(ldst_ws_accept_valid_d[p]);
      end
    end
  end

  // A scheduler issues only its own warps, warp w going to scheduler
  // w mod NUM_SCHED
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < NUM_SCHED; p++) begin
        assume (!sch_oc_alloc_valid_i[p] || oc_sch_cu_available_i[p]);
        assume (int'(sch_oc_alloc_i[p].warp) < NUM_WARPS);
        assume (int'(sch_oc_alloc_i[p].warp) % NUM_SCHED == p);
        assume (sch_oc_alloc_i[p].mask != '0);
        assume (sch_oc_alloc_i[p].uop.unit != UNIT_CTRL);
        assume (int'(ldst_count_q[p]) < LDST_SLOTS);
        if (ldst_ws_accept_valid_d[p]) begin
          assume (ldst_count_q[p] != '0);
          assume ((ldst_ws_reject_mask_d[p] & ~ldst_mask_q[p][ldst_head_q[p]]) == '0);
        end
      end
    end
  end

  // ==========================================================================
  // Pipe credits
  // ==========================================================================

  // Credits a pipe holds outstanding in its own view: pulses returned less
  // instructions received. The interface allows at most CREDIT_MAX, so a
  // pulse is sent only below it.
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;

  logic [NUM_SCHED-1:0][NUM_PIPES-1:0]               pipe_credit_in;
  logic [NUM_SCHED-1:0][NUM_PIPES-1:0]               pipe_dispatch_out;
  logic [NUM_SCHED-1:0][NUM_PIPES-1:0][CREDIT_W-1:0] pipe_held_q;
  logic                                              credit_lost;

  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      pipe_credit_in[p]    = {ldst_ws_credit_d[p], sfu_ws_credit_d[p], alu_ws_credit_d[p]};
      pipe_dispatch_out[p] = {ws_ldst_valid_d[p], ws_sfu_valid_d[p], ws_alu_valid_d[p]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_held_q <= '0;
    end else begin
      for (int p = 0; p < NUM_SCHED; p++) begin
        for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
          pipe_held_q[p][pipe] <= pipe_held_q[p][pipe] + CREDIT_W'(pipe_credit_in[p][pipe]) -
                                  CREDIT_W'(pipe_dispatch_out[p][pipe]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < NUM_SCHED; p++) begin
        for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
          assume (!pipe_credit_in[p][pipe] || (pipe_held_q[p][pipe] != CREDIT_MAX));
        end
      end
    end
  end

  // Every credit the pipe holds is in the counter, in its input register or
  // spent on the instruction in the output register
  logic [NUM_SCHED-1:0][NUM_PIPES-1:0] credit_mismatch;

  for (genvar p = 0; p < NUM_SCHED; p++) begin : g_credit_port
    for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_credit_pipe
      assign credit_mismatch[p][pipe] = int'(pipe_held_q[p][pipe]) !=
          int'(dut.credit_count_x[p][pipe]) + int'(dut.g_port[p].g_pipe[pipe].u_credit.credit_q) +
          int'(pipe_dispatch_out[p][pipe]);
    end
  end

  assign credit_lost = |credit_mismatch;

  // ==========================================================================
  // Unit events
  // ==========================================================================

  logic [NUM_CU-1:0] alloc_unit;
  logic [NUM_CU-1:0] unit_valid;
  logic [NUM_CU-1:0] unit_free;
  logic [NUM_CU-1:0] unit_move;
  logic [NUM_CU-1:0] unit_release;
  logic [NUM_CU-1:0] unit_replay;

  always_comb begin
    alloc_unit = '0;
    for (int p = 0; p < NUM_SCHED; p++) begin
      alloc_unit |= dut.alloc_unit_x[p];
    end
  end

  assign unit_valid   = dut.unit_valid_x;
  assign unit_free    = dut.unit_free_x;
  assign unit_move    = dut.unit_move_x;
  assign unit_release = dut.unit_release_x;
  assign unit_replay  = dut.unit_replay_x;

  // ==========================================================================
  // Unit counts
  // ==========================================================================

  // The offer reads held and free counts kept in registers, which must equal
  // a recount of the unit state
  int                   free_count;
  int                   held_count [NUM_SCHED];
  logic                 free_wrong;
  logic [NUM_SCHED-1:0] held_wrong;
  logic [NUM_SCHED-1:0] offer_expected;

  always_comb begin
    free_count = 0;
    for (int u = 0; u < NUM_CU; u++) begin
      free_count += int'(!unit_valid[u]);
    end
    for (int p = 0; p < NUM_SCHED; p++) begin
      held_count[p] = 0;
      for (int u = 0; u < NUM_CU; u++) begin
        held_count[p] += int'(unit_valid[u] && dut.unit_port_x[u][p]);
      end
      held_wrong[p] = int'(dut.alloc_held_x[p]) != held_count[p];
    end
    free_wrong = int'(dut.alloc_free_x) != free_count;
  end

  // A single free unit goes to the scheduler holding fewer. Holdings cannot
  // tie then with an even unit count, so no tie turn is kept.
  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      if (NUM_SCHED == 1) begin
        offer_expected[p] = free_count != 0;
      end else begin
        offer_expected[p] = free_count != 0 && held_count[p] < MAX_CU_PER_SCHED_DUAL &&
            (free_count >= 2 || held_count[p] < held_count[NUM_SCHED-1-p]);
      end
    end
  end

  // ==========================================================================
  // Allocation and bank ports
  // ==========================================================================

  // The read request of C1 is registered in the register file and drives
  // the RAM pins in C2, where every access to a bank port is counted. The
  // flops below copy those of the banks. The writeback side writes a bank
  // in C2 only if it was urgent in C1 or saw no read grant there, as its own
  // checker asserts, and is a free input under that rule.
  logic                                             alloc_busy;
  logic                                             alloc_many;
  logic                                             port_clash;
  logic [NUM_BANKS-1:0]                             grant_c2_q;
  logic [NUM_BANKS-1:0]                             urgent_c2_q;
  logic [NUM_BANKS-1:0]                             read_valid_c2_q;
  row_t [NUM_BANKS-1:0]                             read_row_c2_q;
  logic [NUM_BANKS-1:0]                             write_valid_c2_q;
  logic [   NUM_CU-1:0][NUM_SRC-1:0]                source_c2_q;
  logic [   NUM_CU-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] bank_c2_q;
  row_t [   NUM_CU-1:0][NUM_SRC-1:0]                row_c2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_c2_q      <= '0;
      urgent_c2_q     <= '0;
      read_valid_c2_q <= '0;
      source_c2_q     <= '0;
    end else begin
      grant_c2_q      <= oc_wb_read_grant_c1;
      urgent_c2_q     <= wb_oc_urgent_c1;
      read_valid_c2_q <= oc_rf_read_valid_c1;
      source_c2_q     <= dut.arb_grant_c1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (oc_rf_read_valid_c1[b]) begin
        read_row_c2_q[b] <= oc_rf_read_row_c1[b];
      end
    end
    write_valid_c2_q <= wb_rf_write_valid_c1;
    bank_c2_q        <= dut.unit_bank_x;
    row_c2_q         <= dut.unit_row_x;
  end

  // The write copy carries no reset, which leaves the C2 write of the first
  // cycle after reset free
  always_comb begin
    if (rst_n) begin
      assume ((wb_rf_write_valid_c1 & oc_wb_read_grant_c1 & ~wb_oc_urgent_c1) == '0);
    end
  end

  always_comb begin
    alloc_busy = |(alloc_unit & unit_valid & ~unit_free);
    alloc_many = 1'b0;
    for (int p = 0; p < NUM_SCHED; p++) begin
      alloc_many |= (dut.alloc_unit_x[p] & (dut.alloc_unit_x[p] - 1'b1)) != '0;
      for (int q = 0; q < p; q++) begin
        alloc_many |= (dut.alloc_unit_x[p] & dut.alloc_unit_x[q]) != '0;
      end
    end
    port_clash = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      port_clash |= grant_c2_q[b] != read_valid_c2_q[b];
      port_clash |= read_valid_c2_q[b] && write_valid_c2_q[b];
      port_clash |= urgent_c2_q[b] && read_valid_c2_q[b];
      for (int u = 0; u < NUM_CU; u++) begin
        for (int k = 0; k < NUM_SRC; k++) begin
          port_clash |= source_c2_q[u][k] && bank_c2_q[u][k][b] &&
                        (!read_valid_c2_q[b] || (row_c2_q[u][k] != read_row_c2_q[b]));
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
        for (int p = 0; p < NUM_SCHED; p++) begin
          if ((dut.alloc_unit_x[p] != '0) && (int'(sch_oc_alloc_i[p].warp) == w)) begin
            alloc_stamp_q[w] <= alloc_stamp_q[w] + 1'b1;
          end
        end
        for (int u = 0; u < NUM_CU; u++) begin
          if (unit_free[u] && (int'(dut.unit_warp_x[u]) == w)) begin
            free_stamp_q[w] <= free_stamp_q[w] + 1'b1;
          end
        end
      end
    end
    for (int p = 0; p < NUM_SCHED; p++) begin
      for (int u = 0; u < NUM_CU; u++) begin
        if (dut.alloc_unit_x[p][u]) begin
          unit_stamp_q[u] <= alloc_stamp_q[sch_oc_alloc_i[p].warp[1:0]];
        end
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

  logic [      CU_W-1:0] watch_unit;
  logic [LANE_IDX_W-1:0] watch_lane;
  logic                  watch_ldst_q;
  logic                  lane_owed_q;
  logic                  lane_done_q;
  mask_t                 held_mask;
  mask_t                 reject;
  logic                  answered;
  logic                  lane_taken;
  logic                  replay_q;
  mask_t                 replay_expect_q;
  logic                  whole_reject_q;

  // Free initial values, held
  always_ff @(posedge clk) begin
    watch_unit <= watch_unit;
    watch_lane <= watch_lane;
  end

  // The reject mask comes from the port the watched unit belongs to
  always_comb begin
    reject = '0;
    for (int p = 0; p < NUM_SCHED; p++) begin
      if (dut.unit_port_x[watch_unit][p]) begin
        reject |= dut.accept_reject_x[p];
      end
    end
  end

  assign held_mask  = dut.unit_payload_x[watch_unit].mask;
  assign answered   = unit_release[watch_unit] || unit_replay[watch_unit];
  assign lane_taken = answered && held_mask[watch_lane] && !reject[watch_lane];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_ldst_q <= 1'b0;
      lane_owed_q  <= 1'b0;
      lane_done_q  <= 1'b0;
      replay_q     <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_SCHED; p++) begin
        if (dut.alloc_unit_x[p][watch_unit]) begin
          watch_ldst_q <= sch_oc_alloc_i[p].uop.unit == UNIT_LDST;
          lane_owed_q  <= sch_oc_alloc_i[p].mask[watch_lane];
          lane_done_q  <= 1'b0;
        end
      end
      if (!alloc_unit[watch_unit] && lane_taken) begin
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

  // Pending sources without exactly one bank
  logic bank_not_one;

  always_comb begin
    bank_not_one = 1'b0;
    for (int u = 0; u < NUM_CU; u++) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        bank_not_one |= dut.unit_pending_c1[u][k] &&
                        ((dut.unit_bank_x[u][k] == '0) ||
                         ((dut.unit_bank_x[u][k] & (dut.unit_bank_x[u][k] - 1'b1)) != '0));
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
      a_fv_oc_bank_one : assert (!bank_not_one);
      a_fv_oc_credit_held : assert (!credit_lost);
      a_free_registered : assert (!free_wrong);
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

  for (genvar p = 0; p < NUM_SCHED; p++) begin : g_sched
    always_comb begin
      if (rst_n) begin
        a_held_registered : assert (!held_wrong[p]);
        a_offer_rule : assert (oc_sch_cu_available_i[p] == offer_expected[p]);
      end
    end
  end

endmodule
