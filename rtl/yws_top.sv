// ============================================================================
// yws_top.sv : Yucay-WS SIMT issue engine
// ============================================================================

module yws_top
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512,
    parameter int NUM_CU    = 8
) (
    input  logic clk,
    input  logic rst_n,
    output logic ws_env_rst_n,

    // Launch and retire
    input  logic    cta_ws_launch_valid_x,
    output logic    ws_cta_launch_ready_x,
    input  launch_t cta_ws_launch_x,
    output logic    ws_cta_retire_valid_x,
    input  logic    cta_ws_retire_ready_x,
    output retire_t ws_cta_retire_x,

    // Fetch, one group per scheduler
    output logic       [NUM_SCHED-1:0] ws_fe_req_valid_f,
    input  logic       [NUM_SCHED-1:0] fe_ws_req_ready_f,
    output fetch_req_t [NUM_SCHED-1:0] ws_fe_req_f,
    input  logic       [NUM_SCHED-1:0] fe_ws_rsp_valid_r,
    output logic       [NUM_SCHED-1:0] ws_fe_rsp_ready_r,
    input  fetch_rsp_t [NUM_SCHED-1:0] fe_ws_rsp_r,

    // Dispatch, one group per port
    output logic      [NUM_SCHED-1:0] ws_alu_valid_d,
    output logic      [NUM_SCHED-1:0] ws_sfu_valid_d,
    output logic      [NUM_SCHED-1:0] ws_ldst_valid_d,
    output dispatch_t [NUM_SCHED-1:0] ws_pipe_payload_d,
    input  logic      [NUM_SCHED-1:0] alu_ws_credit_d,
    input  logic      [NUM_SCHED-1:0] sfu_ws_credit_d,
    input  logic      [NUM_SCHED-1:0] ldst_ws_credit_d,

    // LDST accept, one per port
    input  logic  [NUM_SCHED-1:0] ldst_ws_accept_valid_d,
    output logic  [NUM_SCHED-1:0] ws_ldst_accept_ready_d,
    input  mask_t [NUM_SCHED-1:0] ldst_ws_reject_mask_d,

    // Writeback, per port and pipe (0 ALU, 1 SFU, 2 LDST)
    input  logic [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_valid_w,
    output logic [NUM_SCHED-1:0][NUM_PIPES-1:0] ws_pipe_wb_ready_w,
    input  wb_t  [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_w,

    // APB3 control registers
    input  logic        apb_ws_psel_x,
    input  logic        apb_ws_penable_x,
    input  logic        apb_ws_pwrite_x,
    input  logic [11:0] apb_ws_paddr_x,
    input  logic [31:0] apb_ws_pwdata_x,
    output logic [31:0] ws_apb_prdata_x,
    output logic        ws_apb_pready_x,
    output logic        ws_apb_pslverr_x
);

  localparam int LW = NUM_WARPS / NUM_SCHED;
  localparam int SCHED_SHIFT = $clog2(NUM_SCHED);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_sync_n;

  yws_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // The attached models and pipes take this reset, so that no credit or
  // transfer reaches the block while its own counters are still held.
  assign ws_env_rst_n = rst_sync_n;

  // ==========================================================================
  // Shared nets
  // ==========================================================================

  // Warp control
  logic                                        wc_launch_valid_x;
  // The per-scheduler units take only warp, pc and mask of the record
  /* verilator lint_off UNUSEDSIGNAL */
  launch_t                                     wc_launch_x;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NUM_WARPS-1:0]                  wc_active_x;
  logic       [NUM_WARPS-1:0]                  wc_fetch_enable_x;
  row_t       [NUM_WARPS-1:0]                  wc_reg_base_x;
  reg_count_t [NUM_WARPS-1:0]                  wc_reg_count_x;
  logic                                        wc_cr_fault_valid_x;
  retire_t                                     wc_cr_fault_x;

  // Per-scheduler events in global warp numbers
  logic       [NUM_SCHED-1:0]                  sch_wc_bar_valid_i;
  warp_t      [NUM_SCHED-1:0]                  sch_wc_bar_warp_i;
  logic       [NUM_SCHED-1:0]                  sch_wc_fault_valid_x;
  fault_t     [NUM_SCHED-1:0]                  sch_wc_fault_x;
  logic       [NUM_SCHED-1:0]                  rs_wc_finish_valid_x;
  fault_t     [NUM_SCHED-1:0]                  rs_wc_finish_x;
  logic       [NUM_SCHED-1:0]                  sch_oc_alloc_valid_i;
  issue_t     [NUM_SCHED-1:0]                  sch_oc_alloc_i;
  logic       [NUM_SCHED-1:0]                  sch_cr_issue_i;

  // Drain conditions and pending entries in global warp numbers
  logic       [NUM_WARPS-1:0]                  oc_cu_held_x;
  logic       [NUM_WARPS-1:0]                  sb_wc_pending_x;
  logic       [NUM_WARPS-1:0]                  ib_wc_fetch_busy_x;
  logic       [NUM_WARPS-1:0][PWT_ENTRIES-1:0] sb_wb_entry_valid_x;

  // Collector
  logic       [NUM_SCHED-1:0]                  oc_sch_cu_available_i;
  // The spare-unit hint is for the scheduler's selection stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_SCHED-1:0]                  oc_sch_cu_spare_i;
  logic       [NUM_SCHED-1:0]                  oc_sch_cu_hint_i;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NUM_SCHED-1:0]                  oc_rs_branch_valid_d;
  logic       [NUM_SCHED-1:0]                  rs_oc_branch_ready_d;
  branch_t    [NUM_SCHED-1:0]                  oc_rs_branch_d;
  logic       [          4:0]                  oc_cr_collecting_x;
  logic       [          4:0]                  oc_cr_collected_x;
  logic       [          4:0]                  oc_cr_conflict_x;
  logic       [NUM_SCHED-1:0]                  oc_cr_replay_x;
  logic       [NUM_SCHED-1:0][            4:0] oc_cr_held_x;
  logic                                        oc_cr_perr_valid_x;
  perr_e                                       oc_cr_perr_x;

  // Register file
  logic       [NUM_BANKS-1:0]                  oc_rf_read_valid_c1;
  row_t       [NUM_BANKS-1:0]                  oc_rf_read_row_c1;
  row_data_t  [NUM_BANKS-1:0]                  rf_oc_read_data_c3;
  logic       [NUM_BANKS-1:0]                  wb_oc_urgent_c1;
  logic       [NUM_BANKS-1:0]                  oc_wb_read_grant_c1;
  logic       [NUM_BANKS-1:0]                  wb_rf_write_valid_c1;
  row_t       [NUM_BANKS-1:0]                  wb_rf_write_row_c1;
  mask_t      [NUM_BANKS-1:0]                  wb_rf_write_mask_c1;
  row_data_t  [NUM_BANKS-1:0]                  wb_rf_write_data_c1;

  // Writeback
  logic       [NUM_BANKS-1:0]                  wb_sb_release_valid_w;
  release_t   [NUM_BANKS-1:0]                  wb_sb_release_w;
  logic                                        wb_cr_perr_valid_x;

  // ==========================================================================
  // Per-scheduler front end
  // ==========================================================================

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sched

    // Local nets
    logic                                         launch_valid_x;
    warp_t                                        launch_warp_x;
    logic        [       LW-1:0]                  active_x;
    logic        [       LW-1:0]                  fetch_enable_x;
    reg_count_t  [       LW-1:0]                  reg_count_x;
    logic        [       LW-1:0]                  cu_held_x;
    logic        [       LW-1:0]                  fetch_busy_x;
    logic        [       LW-1:0]                  pending_x;
    logic        [       LW-1:0][PWT_ENTRIES-1:0] entry_valid_x;

    logic                                         ib_sb_fill_valid_r;
    warp_t                                        ib_sb_fill_warp_r;
    logic                                         ib_sb_fill_slot_r;
    uop_t                                         ib_sb_fill_uop_r;
    logic        [       LW-1:0]                  ib_sch_head_valid_i;
    logic        [       LW-1:0]                  ib_sch_head_slot_i;
    pc_t         [       LW-1:0]                  ib_sch_head_pc_i;
    uop_t        [       LW-1:0]                  ib_sch_head_uop_i;
    slot_fault_e [       LW-1:0]                  ib_sch_head_fault_i;
    logic        [       LW-1:0]                  ib_sch_other_valid_i;
    pc_t         [       LW-1:0]                  ib_sch_other_pc_i;
    uop_t        [       LW-1:0]                  ib_sch_other_uop_i;
    slot_fault_e [       LW-1:0]                  ib_sch_other_fault_i;

    logic        [       LW-1:0][      SLOTS-1:0] sb_sch_dep_clear_i;
    logic        [       LW-1:0][      SLOTS-1:0] sb_sch_cross_i;
    logic        [       LW-1:0]                  sb_sch_free_valid_i;
    logic        [       LW-1:0]                  sb_sch_free_two_i;
    tag_t        [       LW-1:0]                  sb_sch_free_tag_i;
    logic                                         cu_spare_i;

    mask_t       [       LW-1:0]                  rs_sch_mask_i;
    pc_t         [       LW-1:0]                  rs_sch_rpc_i;
    logic        [       LW-1:0]                  sch_rs_pop_request_i;
    logic                                         rs_sch_pop_grant_valid_i;
    warp_t                                        rs_sch_pop_grant_warp_i;
    logic                                         rs_sch_done_valid_x;
    warp_t                                        rs_sch_done_warp_x;
    logic                                         sch_rs_event_valid_i;
    logic                                         rs_sch_event_ready_i;
    ctrl_event_t                                  sch_rs_event_i;
    logic                                         rs_ib_redirect_valid_x;
    warp_t                                        rs_ib_redirect_warp_x;
    pc_t                                          rs_ib_redirect_pc_x;
    fault_t                                       rs_finish_x;

    logic                                         sch_ib_pop_valid_i;
    warp_t                                        sch_ib_pop_warp_i;
    logic                                         sch_sb_issue_valid_i;
    warp_t                                        sch_sb_issue_warp_i;
    logic                                         sch_sb_issue_slot_i;
    logic                                         sch_sb_issue_alloc_i;
    reg_t                                         sch_sb_issue_dst_i;
    tag_t                                         sch_sb_issue_tag_i;
    lane_count_t                                  sch_sb_issue_count_i;
    warp_t                                        bar_warp_i;
    fault_t                                       fault_x;
    issue_t                                       alloc_i;

    logic        [NUM_BANKS-1:0]                  release_valid_w;
    release_t    [NUM_BANKS-1:0]                  release_w;
    branch_t                                      branch_d;

    // Global to local warp numbers
    assign launch_valid_x = wc_launch_valid_x && (int'(wc_launch_x.warp) % NUM_SCHED == s);
    assign launch_warp_x  = warp_t'(wc_launch_x.warp >> SCHED_SHIFT);

    for (genvar l = 0; l < LW; l++) begin : g_local
      localparam int G = l * NUM_SCHED + s;
      assign active_x[l]            = wc_active_x[G];
      assign fetch_enable_x[l]      = wc_fetch_enable_x[G];
      assign reg_count_x[l]         = wc_reg_count_x[G];
      assign cu_held_x[l]           = oc_cu_held_x[G];
      assign ib_wc_fetch_busy_x[G]  = fetch_busy_x[l];
      assign sb_wc_pending_x[G]     = pending_x[l];
      assign sb_wb_entry_valid_x[G] = entry_valid_x[l];
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_release
      assign release_valid_w[b] = wb_sb_release_valid_w[b] &&
                                  (int'(wb_sb_release_w[b].warp) % NUM_SCHED == s);
      always_comb begin
        release_w[b]      = wb_sb_release_w[b];
        release_w[b].warp = warp_t'(wb_sb_release_w[b].warp >> SCHED_SHIFT);
      end
    end

    always_comb begin
      branch_d      = oc_rs_branch_d[s];
      branch_d.warp = warp_t'(oc_rs_branch_d[s].warp >> SCHED_SHIFT);
    end

    // Local to global warp numbers
    always_comb begin
      sch_oc_alloc_i[s]      = alloc_i;
      sch_oc_alloc_i[s].warp = warp_t'((int'(alloc_i.warp) << SCHED_SHIFT) + s);
      sch_wc_bar_warp_i[s]   = warp_t'((int'(bar_warp_i) << SCHED_SHIFT) + s);
      sch_wc_fault_x[s]      = fault_x;
      sch_wc_fault_x[s].warp = warp_t'((int'(fault_x.warp) << SCHED_SHIFT) + s);
      rs_wc_finish_x[s]      = rs_finish_x;
      rs_wc_finish_x[s].warp = warp_t'((int'(rs_finish_x.warp) << SCHED_SHIFT) + s);
    end

    // ------------------------------------------------------------------------
    // Instruction buffer
    // ------------------------------------------------------------------------

    yws_ibuf #(
        .NUM_SCHED(NUM_SCHED),
        .SCHED_ID (s)
    ) u_ibuf (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .ws_fe_req_valid_f     (ws_fe_req_valid_f[s]),
        .fe_ws_req_ready_f     (fe_ws_req_ready_f[s]),
        .ws_fe_req_f           (ws_fe_req_f[s]),
        .fe_ws_rsp_valid_r     (fe_ws_rsp_valid_r[s]),
        .ws_fe_rsp_ready_r     (ws_fe_rsp_ready_r[s]),
        .fe_ws_rsp_r           (fe_ws_rsp_r[s]),
        .wc_ib_launch_valid_x  (launch_valid_x),
        .wc_ib_launch_warp_x   (launch_warp_x),
        .wc_ib_launch_pc_x     (wc_launch_x.pc),
        .wc_ib_fetch_enable_x  (fetch_enable_x),
        .wc_ib_reg_count_x     (reg_count_x),
        .ib_sb_fill_valid_r    (ib_sb_fill_valid_r),
        .ib_sb_fill_warp_r     (ib_sb_fill_warp_r),
        .ib_sb_fill_slot_r     (ib_sb_fill_slot_r),
        .ib_sb_fill_uop_r      (ib_sb_fill_uop_r),
        .ib_sch_head_valid_i   (ib_sch_head_valid_i),
        .ib_sch_head_slot_i    (ib_sch_head_slot_i),
        .ib_sch_head_pc_i      (ib_sch_head_pc_i),
        .ib_sch_head_uop_i     (ib_sch_head_uop_i),
        .ib_sch_head_fault_i   (ib_sch_head_fault_i),
        .ib_sch_other_valid_i  (ib_sch_other_valid_i),
        .ib_sch_other_pc_i     (ib_sch_other_pc_i),
        .ib_sch_other_uop_i    (ib_sch_other_uop_i),
        .ib_sch_other_fault_i  (ib_sch_other_fault_i),
        .sch_ib_pop_valid_i    (sch_ib_pop_valid_i),
        .sch_ib_pop_warp_i     (sch_ib_pop_warp_i),
        .rs_ib_redirect_valid_x(rs_ib_redirect_valid_x),
        .rs_ib_redirect_warp_x (rs_ib_redirect_warp_x),
        .rs_ib_redirect_pc_x   (rs_ib_redirect_pc_x),
        .ib_wc_fetch_busy_x    (fetch_busy_x)
    );

    // ------------------------------------------------------------------------
    // Scoreboard
    // ------------------------------------------------------------------------

    yws_scoreboard #(
        .NUM_SCHED(NUM_SCHED),
        .NUM_BANKS(NUM_BANKS)
    ) u_scoreboard (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .ib_sb_fill_valid_r   (ib_sb_fill_valid_r),
        .ib_sb_fill_warp_r    (ib_sb_fill_warp_r),
        .ib_sb_fill_slot_r    (ib_sb_fill_slot_r),
        .ib_sb_fill_uop_r     (ib_sb_fill_uop_r),
        .sch_sb_issue_valid_i (sch_sb_issue_valid_i),
        .sch_sb_issue_warp_i  (sch_sb_issue_warp_i),
        .sch_sb_issue_slot_i  (sch_sb_issue_slot_i),
        .sch_sb_issue_alloc_i (sch_sb_issue_alloc_i),
        .sch_sb_issue_dst_i   (sch_sb_issue_dst_i),
        .sch_sb_issue_tag_i   (sch_sb_issue_tag_i),
        .sch_sb_issue_count_i (sch_sb_issue_count_i),
        .sb_sch_dep_clear_i   (sb_sch_dep_clear_i),
        .sb_sch_cross_i       (sb_sch_cross_i),
        .sb_sch_free_valid_i  (sb_sch_free_valid_i),
        .sb_sch_free_two_i    (sb_sch_free_two_i),
        .sb_sch_free_tag_i    (sb_sch_free_tag_i),
        .wb_sb_release_valid_w(release_valid_w),
        .wb_sb_release_w      (release_w),
        .sb_wc_pending_x      (pending_x),
        .sb_wb_entry_valid_x  (entry_valid_x)
    );

    // ------------------------------------------------------------------------
    // Reconvergence stack
    // ------------------------------------------------------------------------

    yws_stack #(
        .NUM_SCHED(NUM_SCHED)
    ) u_stack (
        .clk                     (clk),
        .rst_n                   (rst_sync_n),
        .wc_rs_launch_valid_x    (launch_valid_x),
        .wc_rs_launch_warp_x     (launch_warp_x),
        .wc_rs_launch_mask_x     (wc_launch_x.mask),
        .sch_rs_event_valid_i    (sch_rs_event_valid_i),
        .rs_sch_event_ready_i    (rs_sch_event_ready_i),
        .sch_rs_event_i          (sch_rs_event_i),
        .oc_rs_branch_valid_d    (oc_rs_branch_valid_d[s]),
        .rs_oc_branch_ready_d    (rs_oc_branch_ready_d[s]),
        .oc_rs_branch_d          (branch_d),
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
        .rs_wc_finish_valid_x    (rs_wc_finish_valid_x[s]),
        .rs_wc_finish_x          (rs_finish_x)
    );

    // ------------------------------------------------------------------------
    // Warp scheduler
    // ------------------------------------------------------------------------

    assign cu_spare_i = oc_sch_cu_spare_i[s];

    yws_sched #(
        .NUM_SCHED(NUM_SCHED)
    ) u_sched (
        .clk                     (clk),
        .rst_n                   (rst_sync_n),
        .wc_sch_launch_valid_x   (launch_valid_x),
        .wc_sch_launch_warp_x    (launch_warp_x),
        .wc_sch_active_x         (active_x),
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
        .oc_sch_cu_available_i   (oc_sch_cu_available_i[s]),
        .oc_sch_cu_spare_i       (cu_spare_i),
        .oc_sch_cu_hint_i        (oc_sch_cu_hint_i[s]),
        .oc_sch_cu_held_i        (cu_held_x),
        .sch_oc_alloc_valid_i    (sch_oc_alloc_valid_i[s]),
        .sch_oc_alloc_i          (alloc_i),
        .sch_ib_pop_valid_i      (sch_ib_pop_valid_i),
        .sch_ib_pop_warp_i       (sch_ib_pop_warp_i),
        .sch_sb_issue_valid_i    (sch_sb_issue_valid_i),
        .sch_sb_issue_warp_i     (sch_sb_issue_warp_i),
        .sch_sb_issue_slot_i     (sch_sb_issue_slot_i),
        .sch_sb_issue_alloc_i    (sch_sb_issue_alloc_i),
        .sch_sb_issue_dst_i      (sch_sb_issue_dst_i),
        .sch_sb_issue_tag_i      (sch_sb_issue_tag_i),
        .sch_sb_issue_count_i    (sch_sb_issue_count_i),
        .sch_wc_bar_valid_i      (sch_wc_bar_valid_i[s]),
        .sch_wc_bar_warp_i       (bar_warp_i),
        .sch_wc_fault_valid_x    (sch_wc_fault_valid_x[s]),
        .sch_wc_fault_x          (fault_x),
        .sch_cr_issue_i          (sch_cr_issue_i[s])
    );

  end : g_sched

  // ==========================================================================
  // Warp control
  // ==========================================================================

  yws_warp_ctrl #(
      .NUM_SCHED(NUM_SCHED)
  ) u_warp_ctrl (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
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
      .oc_wc_cu_held_x      (oc_cu_held_x),
      .sb_wc_pending_x      (sb_wc_pending_x),
      .ib_wc_fetch_busy_x   (ib_wc_fetch_busy_x),
      .wc_cr_fault_valid_x  (wc_cr_fault_valid_x),
      .wc_cr_fault_x        (wc_cr_fault_x)
  );

  // ==========================================================================
  // Operand collector
  // ==========================================================================

  yws_collector #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS),
      .NUM_CU   (NUM_CU)
  ) u_collector (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .sch_oc_alloc_valid_i  (sch_oc_alloc_valid_i),
      .sch_oc_alloc_i        (sch_oc_alloc_i),
      .oc_sch_cu_available_i (oc_sch_cu_available_i),
      .oc_sch_cu_spare_i     (oc_sch_cu_spare_i),
      .oc_sch_cu_hint_i      (oc_sch_cu_hint_i),
      .oc_cu_held_x          (oc_cu_held_x),
      .wc_oc_reg_base_x      (wc_reg_base_x),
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
  // Register file
  // ==========================================================================

  yws_regfile #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_regfile (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .oc_rf_read_valid_c1 (oc_rf_read_valid_c1),
      .oc_rf_read_row_c1   (oc_rf_read_row_c1),
      .rf_oc_read_data_c3  (rf_oc_read_data_c3),
      .wb_rf_write_valid_c1(wb_rf_write_valid_c1),
      .wb_rf_write_row_c1  (wb_rf_write_row_c1),
      .wb_rf_write_mask_c1 (wb_rf_write_mask_c1),
      .wb_rf_write_data_c1 (wb_rf_write_data_c1)
  );

  // ==========================================================================
  // Writeback
  // ==========================================================================

  yws_writeback #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_writeback (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .pipe_ws_wb_valid_w   (pipe_ws_wb_valid_w),
      .ws_pipe_wb_ready_w   (ws_pipe_wb_ready_w),
      .pipe_ws_wb_w         (pipe_ws_wb_w),
      .wc_wb_reg_base_x     (wc_reg_base_x),
      .sb_wb_entry_valid_x  (sb_wb_entry_valid_x),
      .wb_oc_urgent_c1      (wb_oc_urgent_c1),
      .oc_wb_read_grant_c1  (oc_wb_read_grant_c1),
      .wb_rf_write_valid_c1 (wb_rf_write_valid_c1),
      .wb_rf_write_row_c1   (wb_rf_write_row_c1),
      .wb_rf_write_mask_c1  (wb_rf_write_mask_c1),
      .wb_rf_write_data_c1  (wb_rf_write_data_c1),
      .wb_sb_release_valid_w(wb_sb_release_valid_w),
      .wb_sb_release_w      (wb_sb_release_w),
      .wb_cr_perr_valid_x   (wb_cr_perr_valid_x)
  );

  // ==========================================================================
  // Control registers
  // ==========================================================================

  yws_csr #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .NUM_CU   (NUM_CU)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .apb_ws_psel_x      (apb_ws_psel_x),
      .apb_ws_penable_x   (apb_ws_penable_x),
      .apb_ws_pwrite_x    (apb_ws_pwrite_x),
      .apb_ws_paddr_x     (apb_ws_paddr_x),
      .apb_ws_pwdata_x    (apb_ws_pwdata_x),
      .ws_apb_prdata_x    (ws_apb_prdata_x),
      .ws_apb_pready_x    (ws_apb_pready_x),
      .ws_apb_pslverr_x   (ws_apb_pslverr_x),
      .sch_cr_issue_i     (sch_cr_issue_i),
      .oc_cr_collecting_x (oc_cr_collecting_x),
      .oc_cr_collected_x  (oc_cr_collected_x),
      .oc_cr_conflict_x   (oc_cr_conflict_x),
      .oc_cr_replay_x     (oc_cr_replay_x),
      .oc_cr_held_x       (oc_cr_held_x),
      .wc_cr_fault_valid_x(wc_cr_fault_valid_x),
      .wc_cr_fault_x      (wc_cr_fault_x),
      .oc_cr_perr_valid_x (oc_cr_perr_valid_x),
      .oc_cr_perr_x       (oc_cr_perr_x),
      .wb_cr_perr_valid_x (wb_cr_perr_valid_x)
  );

endmodule
