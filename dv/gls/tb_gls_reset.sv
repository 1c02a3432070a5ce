// ============================================================================
// tb_gls_reset.sv : netlist reset from unknown state, Icarus
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_reset;

  import yws_pkg::*;

  localparam int NUM_SCHED = `YWS_GLS_SCHED;
  localparam int CLOCK_HALF = 5;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 64;
  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [23:0] ID_MAGIC = 24'h595753;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      ws_env_rst_n;

  logic                                      cta_ws_launch_valid_x;
  logic                                      ws_cta_launch_ready_x;
  launch_t                                   cta_ws_launch_x;
  logic                                      ws_cta_retire_valid_x;
  logic                                      cta_ws_retire_ready_x;
  retire_t                                   ws_cta_retire_x;

  logic       [NUM_SCHED-1:0]                ws_fe_req_valid_f;
  logic       [NUM_SCHED-1:0]                fe_ws_req_ready_f;
  fetch_req_t [NUM_SCHED-1:0]                ws_fe_req_f;
  logic       [NUM_SCHED-1:0]                fe_ws_rsp_valid_r;
  logic       [NUM_SCHED-1:0]                ws_fe_rsp_ready_r;
  fetch_rsp_t [NUM_SCHED-1:0]                fe_ws_rsp_r;

  logic       [NUM_SCHED-1:0]                ws_alu_valid_d;
  logic       [NUM_SCHED-1:0]                ws_sfu_valid_d;
  logic       [NUM_SCHED-1:0]                ws_ldst_valid_d;
  dispatch_t  [NUM_SCHED-1:0]                ws_pipe_payload_d;
  logic       [NUM_SCHED-1:0]                alu_ws_credit_d;
  logic       [NUM_SCHED-1:0]                sfu_ws_credit_d;
  logic       [NUM_SCHED-1:0]                ldst_ws_credit_d;

  logic       [NUM_SCHED-1:0]                ldst_ws_accept_valid_d;
  logic       [NUM_SCHED-1:0]                ws_ldst_accept_ready_d;
  mask_t      [NUM_SCHED-1:0]                ldst_ws_reject_mask_d;

  logic       [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_valid_w;
  logic       [NUM_SCHED-1:0][NUM_PIPES-1:0] ws_pipe_wb_ready_w;
  wb_t        [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_w;

  logic                                      apb_ws_psel_x;
  logic                                      apb_ws_penable_x;
  logic                                      apb_ws_pwrite_x;
  logic       [         11:0]                apb_ws_paddr_x;
  logic       [         31:0]                apb_ws_pwdata_x;
  logic       [         31:0]                ws_apb_prdata_x;
  logic                                      ws_apb_pready_x;
  logic                                      ws_apb_pslverr_x;

  int                                        errors;
  int                                        cycle;

  // ==========================================================================
  // Netlist
  // ==========================================================================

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

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  // Every handshake and response bit the block drives, payloads left out
  function automatic logic [255:0] control_outputs();
    return 256'({
      ws_env_rst_n,
      ws_cta_launch_ready_x,
      ws_cta_retire_valid_x,
      ws_fe_req_valid_f,
      ws_fe_rsp_ready_r,
      ws_alu_valid_d,
      ws_sfu_valid_d,
      ws_ldst_valid_d,
      ws_ldst_accept_ready_d,
      ws_pipe_wb_ready_w,
      ws_apb_pready_x,
      ws_apb_pslverr_x
    });
  endfunction

  task automatic check_known(input string when);
    if ((^control_outputs()) === 1'bx) begin
      errors++;
      $display("[%0d] ERROR control output unknown %s: env_rst_n %b launch_ready %b retire_valid %b",
               cycle, when, ws_env_rst_n, ws_cta_launch_ready_x, ws_cta_retire_valid_x);
      $display("      fetch req %b rsp ready %b dispatch %b/%b/%b accept ready %b wb ready %b",
               ws_fe_req_valid_f, ws_fe_rsp_ready_r, ws_alu_valid_d, ws_sfu_valid_d,
               ws_ldst_valid_d, ws_ldst_accept_ready_d, ws_pipe_wb_ready_w);
      $display("      apb pready %b pslverr %b", ws_apb_pready_x, ws_apb_pslverr_x);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Every flop and RAM word starts unknown, and every input is driven idle.
  // Payloads are driven to zero because launch ready is decoded from the slot
  // named in the launch payload, even while launch valid is low.
  initial begin
    errors                = 0;
    cycle                 = 0;
    rst_n                 = 1'b1;
    cta_ws_launch_valid_x = 1'b0;
    cta_ws_launch_x       = '0;
    cta_ws_retire_ready_x = 1'b0;
    fe_ws_req_ready_f     = '0;
    fe_ws_rsp_valid_r     = '0;
    fe_ws_rsp_r           = '0;
    alu_ws_credit_d       = '0;
    sfu_ws_credit_d       = '0;
    ldst_ws_credit_d      = '0;
    ldst_ws_accept_valid_d = '0;
    ldst_ws_reject_mask_d = '0;
    pipe_ws_wb_valid_w    = '0;
    pipe_ws_wb_w          = '0;
    apb_ws_psel_x         = 1'b0;
    apb_ws_penable_x      = 1'b0;
    apb_ws_pwrite_x       = 1'b0;
    apb_ws_paddr_x        = '0;
    apb_ws_pwdata_x       = '0;

    // Unknown start shown before the reset edge
    #2;
    if (ws_env_rst_n !== 1'bx) begin
      errors++;
      $display("[%0d] ERROR ws_env_rst_n is %b before reset, not unknown", cycle, ws_env_rst_n);
    end
    rst_n = 1'b0;

    // Reset held
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    #1 check_known("in reset");

    // Release and idle
    @(negedge clk) rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      cycle++;
      #1 check_known("after reset");
    end
    if (ws_env_rst_n !== 1'b1) begin
      errors++;
      $display("[%0d] ERROR ws_env_rst_n is %b after release", cycle, ws_env_rst_n);
    end

    // One register read, so the APB response is seen driven
    @(negedge clk);
    apb_ws_psel_x   = 1'b1;
    apb_ws_paddr_x  = ID_ADDR;
    apb_ws_pwrite_x = 1'b0;
    @(negedge clk);
    apb_ws_penable_x = 1'b1;
    #1;
    while (ws_apb_pready_x !== 1'b1) begin
      @(posedge clk);
      cycle++;
      #1 check_known("in register read");
      if (cycle > RESET_CYCLES + IDLE_CYCLES + 32) begin
        errors++;
        $display("[%0d] ERROR no APB response", cycle);
        break;
      end
      @(negedge clk);
    end
    if (ws_apb_prdata_x[31:8] !== ID_MAGIC || ws_apb_pslverr_x !== 1'b0) begin
      errors++;
      $display("[%0d] ERROR identification read gives %h, pslverr %b", cycle, ws_apb_prdata_x,
               ws_apb_pslverr_x);
    end else begin
      $display("[%0d] identification %h", cycle, ws_apb_prdata_x);
    end
    @(negedge clk);
    apb_ws_psel_x    = 1'b0;
    apb_ws_penable_x = 1'b0;
    repeat (4) begin
      @(posedge clk);
      cycle++;
      #1 check_known("after register read");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
