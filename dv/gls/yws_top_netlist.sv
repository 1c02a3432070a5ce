// ============================================================================
// yws_top_netlist.sv : yws_top shell around the synthesized netlist
// ============================================================================

// The top-level testbench instantiates yws_top with typed ports. This shell
// takes its place in the netlist build and passes every port through to the
// synthesized top, whose ports are flat vectors of the same widths.
module yws_top
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512,
    parameter int NUM_CU    = 8
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    output logic                                      ws_env_rst_n,
    input  logic                                      cta_ws_launch_valid_x,
    output logic                                      ws_cta_launch_ready_x,
    input  launch_t                                   cta_ws_launch_x,
    output logic                                      ws_cta_retire_valid_x,
    input  logic                                      cta_ws_retire_ready_x,
    output retire_t                                   ws_cta_retire_x,
    output logic       [NUM_SCHED-1:0]                ws_fe_req_valid_f,
    input  logic       [NUM_SCHED-1:0]                fe_ws_req_ready_f,
    output fetch_req_t [NUM_SCHED-1:0]                ws_fe_req_f,
    input  logic       [NUM_SCHED-1:0]                fe_ws_rsp_valid_r,
    output logic       [NUM_SCHED-1:0]                ws_fe_rsp_ready_r,
    input  fetch_rsp_t [NUM_SCHED-1:0]                fe_ws_rsp_r,
    output logic       [NUM_SCHED-1:0]                ws_alu_valid_d,
    output logic       [NUM_SCHED-1:0]                ws_sfu_valid_d,
    output logic       [NUM_SCHED-1:0]                ws_ldst_valid_d,
    output dispatch_t  [NUM_SCHED-1:0]                ws_pipe_payload_d,
    input  logic       [NUM_SCHED-1:0]                alu_ws_credit_d,
    input  logic       [NUM_SCHED-1:0]                sfu_ws_credit_d,
    input  logic       [NUM_SCHED-1:0]                ldst_ws_credit_d,
    input  logic       [NUM_SCHED-1:0]                ldst_ws_accept_valid_d,
    output logic       [NUM_SCHED-1:0]                ws_ldst_accept_ready_d,
    input  mask_t      [NUM_SCHED-1:0]                ldst_ws_reject_mask_d,
    input  logic       [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_valid_w,
    output logic       [NUM_SCHED-1:0][NUM_PIPES-1:0] ws_pipe_wb_ready_w,
    input  wb_t        [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_w,
    input  logic                                      apb_ws_psel_x,
    input  logic                                      apb_ws_penable_x,
    input  logic                                      apb_ws_pwrite_x,
    input  logic       [         11:0]                apb_ws_paddr_x,
    input  logic       [         31:0]                apb_ws_pwdata_x,
    output logic       [         31:0]                ws_apb_prdata_x,
    output logic                                      ws_apb_pready_x,
    output logic                                      ws_apb_pslverr_x
);

  // Variant parameters are fixed inside the netlist
  /* verilator lint_off UNUSEDPARAM */
  localparam int UNUSED_SIZES = NUM_BANKS + BANK_ROWS + NUM_CU;
  /* verilator lint_on UNUSEDPARAM */

  `YWS_GLS_TOP u_netlist (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ws_env_rst_n          (ws_env_rst_n),
      .cta_ws_launch_valid_x (cta_ws_launch_valid_x),
      .ws_cta_launch_ready_x (ws_cta_launch_ready_x),
      .cta_ws_launch_x       (cta_ws_launch_x),
      .ws_cta_retire_valid_x (ws_cta_retire_valid_x),
      .cta_ws_retire_ready_x (cta_ws_retire_ready_x),
      .ws_cta_retire_x       (ws_cta_retire_x),
      .ws_fe_req_valid_f     (ws_fe_req_valid_f),
      .fe_ws_req_ready_f     (fe_ws_req_ready_f),
      .ws_fe_req_f           (ws_fe_req_f),
      .fe_ws_rsp_valid_r     (fe_ws_rsp_valid_r),
      .ws_fe_rsp_ready_r     (ws_fe_rsp_ready_r),
      .fe_ws_rsp_r           (fe_ws_rsp_r),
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
      .pipe_ws_wb_valid_w    (pipe_ws_wb_valid_w),
      .ws_pipe_wb_ready_w    (ws_pipe_wb_ready_w),
      .pipe_ws_wb_w          (pipe_ws_wb_w),
      .apb_ws_psel_x         (apb_ws_psel_x),
      .apb_ws_penable_x      (apb_ws_penable_x),
      .apb_ws_pwrite_x       (apb_ws_pwrite_x),
      .apb_ws_paddr_x        (apb_ws_paddr_x),
      .apb_ws_pwdata_x       (apb_ws_pwdata_x),
      .ws_apb_prdata_x       (ws_apb_prdata_x),
      .ws_apb_pready_x       (ws_apb_pready_x),
      .ws_apb_pslverr_x      (ws_apb_pslverr_x)
  );

endmodule
