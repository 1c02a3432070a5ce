// ============================================================================
// yws_l1.sv : L1 data cache and shared memory top
// ============================================================================

module yws_l1
  import yws_l1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request
    input  logic    ws_l1_req_valid_q,
    input  l1_req_t ws_l1_req_q,
    output logic    l1_ws_credit_q,

    // Accept
    output logic       l1_ws_accept_valid_a,
    input  logic       ws_l1_accept_ready_a,
    output l1_accept_t l1_ws_accept_a,

    // Writeback
    output logic   l1_ws_wb_valid_w,
    input  logic   ws_l1_wb_ready_w,
    output l1_wb_t l1_ws_wb_w,

    // Shared-memory window
    input  logic       cta_l1_window_valid_x,
    output logic       l1_cta_window_ready_x,
    input  l1_window_t cta_l1_window_x,

    // Memory request
    output logic        l1_mem_req_valid_m,
    input  logic        mem_l1_req_ready_m,
    output l1_mem_req_t l1_mem_req_m,

    // Memory fill
    input  logic     mem_l1_fill_valid_m,
    output logic     l1_mem_fill_ready_m,
    input  l1_fill_t mem_l1_fill_m,

    // Write acknowledge
    input logic mem_l1_ack_valid_m,
    input logic mem_l1_ack_error_m,

    // APB3
    input  logic        apb_l1_psel_x,
    input  logic        apb_l1_penable_x,
    input  logic        apb_l1_pwrite_x,
    input  logic [11:0] apb_l1_paddr_x,
    input  logic [31:0] apb_l1_pwdata_x,
    output logic [31:0] l1_apb_prdata_x,
    output logic        l1_apb_pready_x,
    output logic        l1_apb_pslverr_x,

    // Error interrupt
    output logic l1_irq_error_x
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_sync_n;

  yws_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  // A to C
  logic     req_co_valid_a;
  logic     co_req_ready_a;
  l1_areq_t req_co_areq_a;

  // C to T1
  logic       co_tag_valid_c;
  l1_access_t co_tag_access_c;
  logic       co_tag_fill_valid_c;
  l1_fill_t   co_tag_fill_c;

  // Replays
  logic       prt_co_replay_valid_c;
  logic       co_prt_replay_ready_c;
  l1_replay_t prt_co_replay_c;

  // Fill buffer
  logic     mem_co_fill_valid_c;
  logic     co_mem_fill_take_c;
  l1_fill_t mem_co_fill_c;

  // Reservations taken at C
  logic mem_co_slot_ok_c;
  logic co_mem_slot_take_c;
  logic mem_co_writes_idle_c;
  logic resp_co_record_ok_c;
  logic co_resp_record_take_c;
  logic resp_co_accept_ok_c;
  logic co_resp_accept_take_c;

  // T2 outputs
  l1_dcmd_t    tag_data_cmd_t2;
  l1_wcmd_t    tag_resp_cmd_t2;
  logic        tag_mem_req_valid_t2;
  l1_mem_req_t tag_mem_req_t2;
  logic        tag_mem_slot_return_t2;

  // D2 to W
  lane_data_t data_resp_lanes_d2;

  // Events and errors
  l1_req_events_t req_csr_events_a;
  l1_co_events_t  co_csr_events_c;
  l1_tag_events_t tag_csr_events_t2;
  l1_mem_events_t mem_csr_events_m;
  logic           req_csr_error_valid_a;
  l1_error_t      req_csr_error_a;
  logic           tag_csr_error_valid_t2;
  l1_error_t      tag_csr_error_t2;
  logic           mem_csr_error_valid_m;
  l1_error_t      mem_csr_error_m;

  // ==========================================================================
  // Request intake, Q and A
  // ==========================================================================

  yws_l1_req u_req (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ws_l1_req_valid_q    (ws_l1_req_valid_q),
      .ws_l1_req_q          (ws_l1_req_q),
      .l1_ws_credit_q       (l1_ws_credit_q),
      .cta_l1_window_valid_x(cta_l1_window_valid_x),
      .l1_cta_window_ready_x(l1_cta_window_ready_x),
      .cta_l1_window_x      (cta_l1_window_x),
      .req_co_valid_a       (req_co_valid_a),
      .co_req_ready_a       (co_req_ready_a),
      .req_co_areq_a        (req_co_areq_a),
      .req_csr_events_a     (req_csr_events_a),
      .req_csr_error_valid_a(req_csr_error_valid_a),
      .req_csr_error_a      (req_csr_error_a)
  );

  // ==========================================================================
  // Coalescer, C
  // ==========================================================================

  yws_l1_coalesce u_coalesce (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .req_co_valid_a       (req_co_valid_a),
      .co_req_ready_a       (co_req_ready_a),
      .req_co_areq_a        (req_co_areq_a),
      .prt_co_replay_valid_c(prt_co_replay_valid_c),
      .co_prt_replay_ready_c(co_prt_replay_ready_c),
      .prt_co_replay_c      (prt_co_replay_c),
      .mem_co_fill_valid_c  (mem_co_fill_valid_c),
      .co_mem_fill_take_c   (co_mem_fill_take_c),
      .mem_co_fill_c        (mem_co_fill_c),
      .mem_co_slot_ok_c     (mem_co_slot_ok_c),
      .co_mem_slot_take_c   (co_mem_slot_take_c),
      .mem_co_writes_idle_c (mem_co_writes_idle_c),
      .resp_co_record_ok_c  (resp_co_record_ok_c),
      .co_resp_record_take_c(co_resp_record_take_c),
      .resp_co_accept_ok_c  (resp_co_accept_ok_c),
      .co_resp_accept_take_c(co_resp_accept_take_c),
      .co_tag_valid_c       (co_tag_valid_c),
      .co_tag_access_c      (co_tag_access_c),
      .co_tag_fill_valid_c  (co_tag_fill_valid_c),
      .co_tag_fill_c        (co_tag_fill_c),
      .co_csr_events_c      (co_csr_events_c)
  );

  // ==========================================================================
  // Tag unit and pending-request table, T1 and T2
  // ==========================================================================

  yws_l1_lookup u_lookup (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .co_tag_valid_c        (co_tag_valid_c),
      .co_tag_access_c       (co_tag_access_c),
      .co_tag_fill_valid_c   (co_tag_fill_valid_c),
      .co_tag_fill_c         (co_tag_fill_c),
      .prt_co_replay_valid_c (prt_co_replay_valid_c),
      .co_prt_replay_ready_c (co_prt_replay_ready_c),
      .prt_co_replay_c       (prt_co_replay_c),
      .tag_data_cmd_t2       (tag_data_cmd_t2),
      .tag_resp_cmd_t2       (tag_resp_cmd_t2),
      .tag_mem_req_valid_t2  (tag_mem_req_valid_t2),
      .tag_mem_req_t2        (tag_mem_req_t2),
      .tag_mem_slot_return_t2(tag_mem_slot_return_t2),
      .tag_csr_events_t2     (tag_csr_events_t2),
      .tag_csr_error_valid_t2(tag_csr_error_valid_t2),
      .tag_csr_error_t2      (tag_csr_error_t2)
  );

  // ==========================================================================
  // Data array, D1 and D2
  // ==========================================================================

  yws_l1_data u_data (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .tag_data_cmd_t2      (tag_data_cmd_t2),
      .data_resp_lanes_d2   (data_resp_lanes_d2)
  );

  // ==========================================================================
  // Memory interface
  // ==========================================================================

  yws_l1_mem u_mem (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .tag_mem_req_valid_t2  (tag_mem_req_valid_t2),
      .tag_mem_req_t2        (tag_mem_req_t2),
      .tag_mem_slot_return_t2(tag_mem_slot_return_t2),
      .mem_co_slot_ok_c      (mem_co_slot_ok_c),
      .co_mem_slot_take_c    (co_mem_slot_take_c),
      .mem_co_writes_idle_c  (mem_co_writes_idle_c),
      .mem_co_fill_valid_c   (mem_co_fill_valid_c),
      .co_mem_fill_take_c    (co_mem_fill_take_c),
      .mem_co_fill_c         (mem_co_fill_c),
      .l1_mem_req_valid_m    (l1_mem_req_valid_m),
      .mem_l1_req_ready_m    (mem_l1_req_ready_m),
      .l1_mem_req_m          (l1_mem_req_m),
      .mem_l1_fill_valid_m   (mem_l1_fill_valid_m),
      .l1_mem_fill_ready_m   (l1_mem_fill_ready_m),
      .mem_l1_fill_m         (mem_l1_fill_m),
      .mem_l1_ack_valid_m    (mem_l1_ack_valid_m),
      .mem_l1_ack_error_m    (mem_l1_ack_error_m),
      .mem_csr_events_m      (mem_csr_events_m),
      .mem_csr_error_valid_m (mem_csr_error_valid_m),
      .mem_csr_error_m       (mem_csr_error_m)
  );

  // ==========================================================================
  // Response, W
  // ==========================================================================

  yws_l1_resp u_resp (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .resp_co_record_ok_c  (resp_co_record_ok_c),
      .co_resp_record_take_c(co_resp_record_take_c),
      .resp_co_accept_ok_c  (resp_co_accept_ok_c),
      .co_resp_accept_take_c(co_resp_accept_take_c),
      .tag_resp_cmd_t2      (tag_resp_cmd_t2),
      .data_resp_lanes_d2   (data_resp_lanes_d2),
      .l1_ws_accept_valid_a (l1_ws_accept_valid_a),
      .ws_l1_accept_ready_a (ws_l1_accept_ready_a),
      .l1_ws_accept_a       (l1_ws_accept_a),
      .l1_ws_wb_valid_w     (l1_ws_wb_valid_w),
      .ws_l1_wb_ready_w     (ws_l1_wb_ready_w),
      .l1_ws_wb_w           (l1_ws_wb_w)
  );

  // ==========================================================================
  // Control registers
  // ==========================================================================

  yws_l1_csr u_csr (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_l1_psel_x         (apb_l1_psel_x),
      .apb_l1_penable_x      (apb_l1_penable_x),
      .apb_l1_pwrite_x       (apb_l1_pwrite_x),
      .apb_l1_paddr_x        (apb_l1_paddr_x),
      .apb_l1_pwdata_x       (apb_l1_pwdata_x),
      .l1_apb_prdata_x       (l1_apb_prdata_x),
      .l1_apb_pready_x       (l1_apb_pready_x),
      .l1_apb_pslverr_x      (l1_apb_pslverr_x),
      .l1_irq_error_x        (l1_irq_error_x),
      .req_csr_events_a      (req_csr_events_a),
      .co_csr_events_c       (co_csr_events_c),
      .tag_csr_events_t2     (tag_csr_events_t2),
      .mem_csr_events_m      (mem_csr_events_m),
      .req_csr_error_valid_a (req_csr_error_valid_a),
      .req_csr_error_a       (req_csr_error_a),
      .tag_csr_error_valid_t2(tag_csr_error_valid_t2),
      .tag_csr_error_t2      (tag_csr_error_t2),
      .mem_csr_error_valid_m (mem_csr_error_valid_m),
      .mem_csr_error_m       (mem_csr_error_m)
  );

endmodule
