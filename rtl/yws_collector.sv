// ============================================================================
// yws_collector.sv : collector units, bank arbiter, crossbar and dispatch
// ============================================================================

module yws_collector
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512,
    parameter int NUM_CU    = 8
) (
    input logic clk,
    input logic rst_n,

    // Allocation at issue, global warp numbers
    input  logic   [NUM_SCHED-1:0] sch_oc_alloc_valid_i,
    input  issue_t [NUM_SCHED-1:0] sch_oc_alloc_i,
    output logic   [NUM_SCHED-1:0] oc_sch_cu_available_i,
    output logic   [NUM_SCHED-1:0] oc_sch_cu_spare_i,
    output logic   [NUM_SCHED-1:0] oc_sch_cu_hint_i,
    output logic   [NUM_WARPS-1:0] oc_cu_held_x,
    input  row_t   [NUM_WARPS-1:0] wc_oc_reg_base_x,

    // Register-file reads, requests in C1, data in C3
    output logic      [NUM_BANKS-1:0] oc_rf_read_valid_c1,
    output row_t      [NUM_BANKS-1:0] oc_rf_read_row_c1,
    input  row_data_t [NUM_BANKS-1:0] rf_oc_read_data_c3,

    // Bank sharing with writeback
    input  logic [NUM_BANKS-1:0] wb_oc_urgent_c1,
    output logic [NUM_BANKS-1:0] oc_wb_read_grant_c1,

    // Dispatch ports
    output logic      [NUM_SCHED-1:0] ws_alu_valid_d,
    output logic      [NUM_SCHED-1:0] ws_sfu_valid_d,
    output logic      [NUM_SCHED-1:0] ws_ldst_valid_d,
    output dispatch_t [NUM_SCHED-1:0] ws_pipe_payload_d,
    input  logic      [NUM_SCHED-1:0] alu_ws_credit_d,
    input  logic      [NUM_SCHED-1:0] sfu_ws_credit_d,
    input  logic      [NUM_SCHED-1:0] ldst_ws_credit_d,

    // LDST accept
    input  logic  [NUM_SCHED-1:0] ldst_ws_accept_valid_d,
    output logic  [NUM_SCHED-1:0] ws_ldst_accept_ready_d,
    input  mask_t [NUM_SCHED-1:0] ldst_ws_reject_mask_d,

    // Branch resolver towards each scheduler's stack, global warp numbers
    output logic    [NUM_SCHED-1:0] oc_rs_branch_valid_d,
    input  logic    [NUM_SCHED-1:0] rs_oc_branch_ready_d,
    output branch_t [NUM_SCHED-1:0] oc_rs_branch_d,

    // Counters and protocol errors
    output logic  [          4:0]      oc_cr_collecting_x,
    output logic  [          4:0]      oc_cr_collected_x,
    output logic  [          4:0]      oc_cr_conflict_x,
    output logic  [NUM_SCHED-1:0]      oc_cr_replay_x,
    output logic  [NUM_SCHED-1:0][4:0] oc_cr_held_x,
    output logic                       oc_cr_perr_valid_x,
    output perr_e                      oc_cr_perr_x
);

  localparam int CU_W = $clog2(NUM_CU);
  localparam int FIFO_COUNT_W = CU_W + 1;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Unit status
  logic      [   NUM_CU-1:0]                                  unit_valid_x;
  warp_t     [   NUM_CU-1:0]                                  unit_warp_x;
  logic      [   NUM_CU-1:0][   NUM_SCHED-1:0]                unit_port_x;
  logic      [   NUM_CU-1:0][     NUM_PIPES:0]                unit_kind_x;
  logic      [   NUM_CU-1:0]                                  unit_ready_x;
  logic      [   NUM_CU-1:0]                                  unit_leaving_x;
  logic      [   NUM_CU-1:0]                                  unit_wait_x;
  dispatch_t [   NUM_CU-1:0]                                  unit_payload_x;
  logic      [   NUM_CU-1:0]                                  unit_collecting_x;
  logic      [   NUM_CU-1:0]                                  unit_collected_x;
  logic      [   NUM_CU-1:0][      NUM_CU-1:0]                age_older_x;

  // Allocation
  logic      [NUM_SCHED-1:0][      NUM_CU-1:0]                alloc_unit_x;
  logic      [NUM_SCHED-1:0][     NUM_SRC-1:0]                alloc_needed_x;
  logic      [NUM_SCHED-1:0][     NUM_SRC-1:0][  NUM_SRC-1:0] alloc_follow_x;
  logic      [NUM_SCHED-1:0][     NUM_SRC-1:0][NUM_BANKS-1:0] alloc_bank_x;
  row_t      [NUM_SCHED-1:0][     NUM_SRC-1:0]                alloc_row_x;
  logic      [   NUM_CU-1:0]                                  age_alloc_x;
  logic      [NUM_SCHED-1:0][             4:0]                alloc_held_x;
  logic      [   NUM_CU-1:0]                                  unit_free_x;

  // Only the bound checker reads the free count
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [          4:0]                                  alloc_free_x;
  /* verilator lint_on UNUSEDSIGNAL */

  // Operand reads
  logic      [   NUM_CU-1:0][     NUM_SRC-1:0]                unit_pending_c1;
  logic      [   NUM_CU-1:0][     NUM_SRC-1:0][NUM_BANKS-1:0] unit_bank_x;
  row_t      [   NUM_CU-1:0][     NUM_SRC-1:0]                unit_row_x;
  logic      [   NUM_CU-1:0][     NUM_SRC-1:0]                arb_grant_c1;
  logic      [NUM_BANKS-1:0]                                  arb_conflict_c1;
  row_data_t [   NUM_CU-1:0][     NUM_SRC-1:0]                xbar_data_c3;

  // Only the bound checker reads the operand fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [   NUM_CU-1:0][     NUM_SRC-1:0]                unit_fill_c3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Dispatch ports
  logic      [NUM_SCHED-1:0][      NUM_CU-1:0]                port_unit_x;
  logic      [NUM_SCHED-1:0][      NUM_CU-1:0]                move_unit_x;
  logic      [NUM_SCHED-1:0][   NUM_PIPES-1:0]                move_pipe_x;
  logic      [NUM_SCHED-1:0][   NUM_PIPES-1:0]                pipe_credit_x;
  logic      [NUM_SCHED-1:0][   NUM_PIPES-1:0][ CREDIT_W-1:0] credit_count_x;
  logic      [NUM_SCHED-1:0][   NUM_PIPES-1:0]                credit_ok_x;
  logic      [NUM_SCHED-1:0][   NUM_PIPES-1:0]                credit_over_x;
  logic      [   NUM_CU-1:0]                                  unit_move_x;

  // LDST accept
  logic      [NUM_SCHED-1:0][      NUM_CU-1:0]                accept_unit_x;
  logic      [NUM_SCHED-1:0]                                  accept_empty_x;
  mask_t     [NUM_SCHED-1:0]                                  accept_reject_x;
  logic      [NUM_SCHED-1:0]                                  accept_none_x;
  logic      [   NUM_CU-1:0]                                  unit_release_x;
  logic      [   NUM_CU-1:0]                                  unit_replay_x;

  // Only the bound checker reads the FIFO occupancy
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NUM_SCHED-1:0][FIFO_COUNT_W-1:0]                accept_count_x;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Allocation order
  // ==========================================================================

  // Selections read the older matrix directly, per bank and per port
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [   NUM_CU-1:0]                                  age_grant_x;
  /* verilator lint_on UNUSEDSIGNAL */

  yws_age_matrix #(
      .N(NUM_CU)
  ) u_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .age_alloc_x  (age_alloc_x),
      .age_request_x('0),
      .age_grant_x  (age_grant_x),
      .age_older_x  (age_older_x)
  );

  // ==========================================================================
  // Allocation and placement
  // ==========================================================================

  yws_oc_alloc #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS),
      .NUM_CU   (NUM_CU)
  ) u_alloc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sch_oc_alloc_valid_i (sch_oc_alloc_valid_i),
      .sch_oc_alloc_i       (sch_oc_alloc_i),
      .oc_sch_cu_available_i(oc_sch_cu_available_i),
      .oc_sch_cu_spare_i    (oc_sch_cu_spare_i),
      .oc_sch_cu_hint_i     (oc_sch_cu_hint_i),
      .unit_leaving_x       (unit_leaving_x),
      .wc_oc_reg_base_x     (wc_oc_reg_base_x),
      .unit_valid_x         (unit_valid_x),
      .unit_free_x          (unit_free_x),
      .move_unit_x          (move_unit_x),
      .accept_unit_x        (accept_unit_x),
      .alloc_held_x         (alloc_held_x),
      .alloc_free_x         (alloc_free_x),
      .alloc_unit_x         (alloc_unit_x),
      .alloc_needed_x       (alloc_needed_x),
      .alloc_follow_x       (alloc_follow_x),
      .alloc_bank_x         (alloc_bank_x),
      .alloc_row_x          (alloc_row_x)
  );

  // ==========================================================================
  // Collector units
  // ==========================================================================

  yws_oc_units #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .NUM_CU   (NUM_CU)
  ) u_units (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_unit_x     (alloc_unit_x),
      .sch_oc_alloc_i   (sch_oc_alloc_i),
      .alloc_needed_x   (alloc_needed_x),
      .alloc_follow_x   (alloc_follow_x),
      .alloc_bank_x     (alloc_bank_x),
      .alloc_row_x      (alloc_row_x),
      .unit_pending_c1  (unit_pending_c1),
      .unit_bank_x      (unit_bank_x),
      .unit_row_x       (unit_row_x),
      .arb_grant_c1     (arb_grant_c1),
      .xbar_data_c3     (xbar_data_c3),
      .unit_fill_c3     (unit_fill_c3),
      .unit_move_x      (unit_move_x),
      .unit_release_x   (unit_release_x),
      .unit_replay_x    (unit_replay_x),
      .accept_reject_x  (accept_reject_x),
      .unit_valid_x     (unit_valid_x),
      .unit_warp_x      (unit_warp_x),
      .unit_port_x      (unit_port_x),
      .unit_kind_x      (unit_kind_x),
      .unit_ready_x     (unit_ready_x),
      .unit_wait_x      (unit_wait_x),
      .unit_free_x      (unit_free_x),
      .unit_payload_x   (unit_payload_x),
      .unit_collecting_x(unit_collecting_x),
      .unit_collected_x (unit_collected_x)
  );

  // ==========================================================================
  // Bank arbiter and crossbar
  // ==========================================================================

  yws_oc_bank_arb #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_CU   (NUM_CU)
  ) u_bank_arb (
      .unit_pending_c1    (unit_pending_c1),
      .unit_bank_x        (unit_bank_x),
      .unit_row_x         (unit_row_x),
      .age_older_x        (age_older_x),
      .wb_oc_urgent_c1    (wb_oc_urgent_c1),
      .oc_wb_read_grant_c1(oc_wb_read_grant_c1),
      .oc_rf_read_valid_c1(oc_rf_read_valid_c1),
      .oc_rf_read_row_c1  (oc_rf_read_row_c1),
      .arb_grant_c1       (arb_grant_c1),
      .arb_conflict_c1    (arb_conflict_c1)
  );

  yws_oc_xbar #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_CU   (NUM_CU)
  ) u_xbar (
      .rf_oc_read_data_c3(rf_oc_read_data_c3),
      .unit_bank_x       (unit_bank_x),
      .xbar_data_c3      (xbar_data_c3)
  );

  // ==========================================================================
  // Dispatch ports
  // ==========================================================================

  for (genvar p = 0; p < NUM_SCHED; p++) begin : g_port

    // Credit counters, pipe 0 ALU, 1 SFU, 2 LDST
    assign pipe_credit_x[p] = {ldst_ws_credit_d[p], sfu_ws_credit_d[p], alu_ws_credit_d[p]};

    for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
      yws_oc_credit u_credit (
          .clk             (clk),
          .rst_n           (rst_n),
          .pipe_ws_credit_d(pipe_credit_x[p][pipe]),
          .credit_take_x   (move_pipe_x[p][pipe]),
          .credit_count_x  (credit_count_x[p][pipe]),
          .credit_over_x   (credit_over_x[p][pipe])
      );
    end

    yws_oc_dispatch #(
        .NUM_CU(NUM_CU)
    ) u_dispatch (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_unit_x         (port_unit_x[p]),
        .unit_ready_x        (unit_ready_x),
        .unit_kind_x         (unit_kind_x),
        .age_older_x         (age_older_x),
        .unit_payload_x      (unit_payload_x),
        .credit_ok_x         (credit_ok_x[p]),
        .move_unit_x         (move_unit_x[p]),
        .move_pipe_x         (move_pipe_x[p]),
        .ws_alu_valid_d      (ws_alu_valid_d[p]),
        .ws_sfu_valid_d      (ws_sfu_valid_d[p]),
        .ws_ldst_valid_d     (ws_ldst_valid_d[p]),
        .ws_pipe_payload_d   (ws_pipe_payload_d[p]),
        .oc_rs_branch_valid_d(oc_rs_branch_valid_d[p]),
        .rs_oc_branch_ready_d(rs_oc_branch_ready_d[p]),
        .oc_rs_branch_d      (oc_rs_branch_d[p])
    );

    yws_oc_accept #(
        .NUM_CU(NUM_CU)
    ) u_accept (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .ldst_ws_accept_valid_d(ldst_ws_accept_valid_d[p]),
        .ws_ldst_accept_ready_d(ws_ldst_accept_ready_d[p]),
        .ldst_ws_reject_mask_d (ldst_ws_reject_mask_d[p]),
        .push_valid_x          (move_pipe_x[p][UNIT_LDST]),
        .push_unit_x           (move_unit_x[p]),
        .accept_unit_x         (accept_unit_x[p]),
        .accept_empty_x        (accept_empty_x[p]),
        .accept_reject_x       (accept_reject_x[p]),
        .accept_none_x         (accept_none_x[p]),
        .accept_count_x        (accept_count_x[p])
    );
  end

  // ==========================================================================
  // Unit events, counters and protocol errors
  // ==========================================================================

  yws_oc_status #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .NUM_CU   (NUM_CU)
  ) u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_unit_x      (alloc_unit_x),
      .alloc_held_x      (alloc_held_x),
      .age_alloc_x       (age_alloc_x),
      .unit_valid_x      (unit_valid_x),
      .unit_warp_x       (unit_warp_x),
      .unit_port_x       (unit_port_x),
      .unit_kind_x       (unit_kind_x),
      .unit_ready_x      (unit_ready_x),
      .unit_wait_x       (unit_wait_x),
      .unit_collecting_x (unit_collecting_x),
      .unit_collected_x  (unit_collected_x),
      .arb_conflict_c1   (arb_conflict_c1),
      .credit_count_x    (credit_count_x),
      .credit_over_x     (credit_over_x),
      .credit_ok_x       (credit_ok_x),
      .port_unit_x       (port_unit_x),
      .move_unit_x       (move_unit_x),
      .accept_unit_x     (accept_unit_x),
      .accept_empty_x    (accept_empty_x),
      .accept_none_x     (accept_none_x),
      .unit_move_x       (unit_move_x),
      .unit_release_x    (unit_release_x),
      .unit_replay_x     (unit_replay_x),
      .unit_leaving_x    (unit_leaving_x),
      .oc_cu_held_x      (oc_cu_held_x),
      .oc_cr_collecting_x(oc_cr_collecting_x),
      .oc_cr_collected_x (oc_cr_collected_x),
      .oc_cr_conflict_x  (oc_cr_conflict_x),
      .oc_cr_replay_x    (oc_cr_replay_x),
      .oc_cr_held_x      (oc_cr_held_x),
      .oc_cr_perr_valid_x(oc_cr_perr_valid_x),
      .oc_cr_perr_x      (oc_cr_perr_x)
  );

endmodule
