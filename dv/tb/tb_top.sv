// ============================================================================
// tb_top.sv : top-level testbench harness
// ============================================================================

module tb_top;

  import yws_pkg::*;
  import yws_tb_pkg::*;

  parameter int NUM_SCHED = 1;
  parameter int NUM_BANKS = 4;
  parameter int BANK_ROWS = 512;
  parameter int NUM_CU = 8;

  localparam int CLOCK_HALF = 5;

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

  // ==========================================================================
  // Clock and cycle count
  // ==========================================================================

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // First edge that samples transfers after each reset
  bit env_up;
  always @(negedge clk) begin
    if (ws_env_rst_n === 1'b1 && !env_up) env_first_edge = cycle;
    env_up = ws_env_rst_n === 1'b1;
  end

  // ==========================================================================
  // Block
  // ==========================================================================

  yws_top #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS),
      .NUM_CU   (NUM_CU)
  ) u_ws (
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
  // Bus-functional models
  // ==========================================================================

  yws_cta_bfm u_cta (
      .clk                  (clk),
      .ws_env_rst_n         (ws_env_rst_n),
      .cta_ws_launch_valid_x(cta_ws_launch_valid_x),
      .ws_cta_launch_ready_x(ws_cta_launch_ready_x),
      .cta_ws_launch_x      (cta_ws_launch_x),
      .ws_cta_retire_valid_x(ws_cta_retire_valid_x),
      .cta_ws_retire_ready_x(cta_ws_retire_ready_x),
      .ws_cta_retire_x      (ws_cta_retire_x)
  );

  yws_apb_bfm u_apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (apb_ws_psel_x),
      .penable(apb_ws_penable_x),
      .pwrite (apb_ws_pwrite_x),
      .paddr  (apb_ws_paddr_x),
      .pwdata (apb_ws_pwdata_x),
      .prdata (ws_apb_prdata_x),
      .pready (ws_apb_pready_x),
      .pslverr(ws_apb_pslverr_x)
  );

  for (genvar port = 0; port < NUM_SCHED; port++) begin : g_port

    yws_fetch_bfm #(
        .PORT     (port),
        .NUM_SCHED(NUM_SCHED)
    ) u_fetch (
        .clk              (clk),
        .ws_env_rst_n     (ws_env_rst_n),
        .ws_fe_req_valid_f(ws_fe_req_valid_f[port]),
        .fe_ws_req_ready_f(fe_ws_req_ready_f[port]),
        .ws_fe_req_f      (ws_fe_req_f[port]),
        .fe_ws_rsp_valid_r(fe_ws_rsp_valid_r[port]),
        .ws_fe_rsp_ready_r(ws_fe_rsp_ready_r[port]),
        .fe_ws_rsp_r      (fe_ws_rsp_r[port])
    );

    yws_alu_bfm #(
        .PORT(port)
    ) u_alu (
        .clk              (clk),
        .ws_env_rst_n     (ws_env_rst_n),
        .ws_alu_valid_d   (ws_alu_valid_d[port]),
        .ws_pipe_payload_d(ws_pipe_payload_d[port]),
        .alu_ws_credit_d  (alu_ws_credit_d[port]),
        .alu_ws_wb_valid_w(pipe_ws_wb_valid_w[port][PIPE_ALU]),
        .ws_alu_wb_ready_w(ws_pipe_wb_ready_w[port][PIPE_ALU]),
        .alu_ws_wb_w      (pipe_ws_wb_w[port][PIPE_ALU])
    );

    yws_sfu_bfm #(
        .PORT(port)
    ) u_sfu (
        .clk              (clk),
        .ws_env_rst_n     (ws_env_rst_n),
        .ws_sfu_valid_d   (ws_sfu_valid_d[port]),
        .ws_pipe_payload_d(ws_pipe_payload_d[port]),
        .sfu_ws_credit_d  (sfu_ws_credit_d[port]),
        .sfu_ws_wb_valid_w(pipe_ws_wb_valid_w[port][PIPE_SFU]),
        .ws_sfu_wb_ready_w(ws_pipe_wb_ready_w[port][PIPE_SFU]),
        .sfu_ws_wb_w      (pipe_ws_wb_w[port][PIPE_SFU])
    );

    yws_ldst_bfm #(
        .PORT     (port),
        .NUM_SCHED(NUM_SCHED)
    ) u_ldst (
        .clk                   (clk),
        .ws_env_rst_n          (ws_env_rst_n),
        .ws_ldst_valid_d       (ws_ldst_valid_d[port]),
        .ws_pipe_payload_d     (ws_pipe_payload_d[port]),
        .ldst_ws_credit_d      (ldst_ws_credit_d[port]),
        .ldst_ws_accept_valid_d(ldst_ws_accept_valid_d[port]),
        .ws_ldst_accept_ready_d(ws_ldst_accept_ready_d[port]),
        .ldst_ws_reject_mask_d (ldst_ws_reject_mask_d[port]),
        .ldst_ws_wb_valid_w    (pipe_ws_wb_valid_w[port][PIPE_LDST]),
        .ws_ldst_wb_ready_w    (ws_pipe_wb_ready_w[port][PIPE_LDST]),
        .ldst_ws_wb_w          (pipe_ws_wb_w[port][PIPE_LDST])
    );

  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  yws_tests #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS),
      .NUM_CU   (NUM_CU)
  ) u_tests (
      .clk         (clk),
      .ws_env_rst_n(ws_env_rst_n),
      .rst_n       (rst_n)
  );

  // ==========================================================================
  // Port checks
  // ==========================================================================

  // Outputs held low while the block is in reset. The first edge is skipped
  // because flops start from random values and a reset that starts low has
  // no falling edge, so they only reset on that edge.
  always @(posedge clk) begin
    if (ws_env_rst_n !== 1'b1 && cycle > 0) begin
      if (ws_cta_launch_ready_x !== 1'b0 || ws_cta_retire_valid_x !== 1'b0 ||
          ws_fe_req_valid_f !== '0 || ws_fe_rsp_ready_r !== '0 || ws_alu_valid_d !== '0 ||
          ws_sfu_valid_d !== '0 || ws_ldst_valid_d !== '0 || ws_ldst_accept_ready_d !== '0 ||
          ws_pipe_wb_ready_w !== '0) begin
        fail($sformatf(
             {
               "output not low during reset: launch ready %b retire valid %b fetch %b/%b ",
               "dispatch %b/%b/%b accept ready %b writeback ready %b"
             },
             ws_cta_launch_ready_x,
             ws_cta_retire_valid_x,
             ws_fe_req_valid_f,
             ws_fe_rsp_ready_r,
             ws_alu_valid_d,
             ws_sfu_valid_d,
             ws_ldst_valid_d,
             ws_ldst_accept_ready_d,
             ws_pipe_wb_ready_w
             ));
      end
    end
  end

  // One dispatch per port and known handshake outputs
  always @(posedge clk) begin
    if (ws_env_rst_n === 1'b1) begin
      for (int port = 0; port < NUM_SCHED; port++) begin
        if ($isunknown({ws_alu_valid_d[port], ws_sfu_valid_d[port], ws_ldst_valid_d[port]})) begin
          fail($sformatf("port %0d dispatch valid unknown", port));
        end
        if (!$onehot0({ws_alu_valid_d[port], ws_sfu_valid_d[port], ws_ldst_valid_d[port]})) begin
          fail($sformatf("port %0d dispatches to two pipes in one cycle", port));
        end
      end
      if ($isunknown(
              {
                ws_cta_launch_ready_x,
                ws_cta_retire_valid_x,
                ws_fe_req_valid_f,
                ws_fe_rsp_ready_r,
                ws_ldst_accept_ready_d,
                ws_pipe_wb_ready_w
              }
          )) begin
        fail("handshake output unknown out of reset");
      end
    end
  end

  // Watchdog, cycle limit and early model errors
  always @(posedge clk) begin
    if (cycle - last_progress > longint'(watchdog_cycles)) begin
      fail($sformatf("no dispatch, writeback or retire for %0d cycles", watchdog_cycles));
    end
    if (cycle > max_cycles) fail($sformatf("cycle limit %0d reached", max_cycles));
    if (model != null && (model.errors != 0 || model.program_errors != 0)) begin
      fail($sformatf(
           "model reports %0d errors and %0d program errors", model.errors, model.program_errors));
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Sampled as reset is asserted, on the values the ports held before it
  covergroup cg_reset_busy @(negedge rst_n);
    cp_every_port_busy: coverpoint (
        cta_ws_launch_valid_x && ws_cta_retire_valid_x && |ws_fe_req_valid_f &&
        |fe_ws_rsp_valid_r && |(ws_alu_valid_d | ws_sfu_valid_d | ws_ldst_valid_d) &&
        |ldst_ws_accept_valid_d && |pipe_ws_wb_valid_w && apb_ws_psel_x) {
      bins busy = {1'b1};
    }
  endgroup

  cg_reset_busy reset_busy_cover = new();

endmodule
