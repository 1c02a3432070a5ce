// ============================================================================
// yws_sfu_bfm.sv : variable-latency SFU pipe with credits
// ============================================================================

module yws_sfu_bfm
  import yws_pkg::*;
  import yws_isa_pkg::*;
  import yws_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic      clk,
    input  logic      ws_env_rst_n,
    input  logic      ws_sfu_valid_d,
    input  dispatch_t ws_pipe_payload_d,
    output logic      sfu_ws_credit_d,
    output logic      sfu_ws_wb_valid_w,
    input  logic      ws_sfu_wb_ready_w,
    output wb_t       sfu_ws_wb_w
);

  yws_pipe_port state = new(PORT, PIPE_SFU);
  bit           in_reset = 1;

  // ==========================================================================
  // Reset
  // ==========================================================================

  function automatic void drive_idle();
    sfu_ws_credit_d   = 1'b0;
    sfu_ws_wb_valid_w = 1'b0;
    sfu_ws_wb_w       = '0;
  endfunction

  function automatic void enter_reset();
    if (!in_reset) state.drop();
    in_reset = 1;
    drive_idle();
  endfunction

  // ==========================================================================
  // Execute
  // ==========================================================================

  function automatic pipe_item_t execute(dispatch_t payload);
    pipe_item_t item;
    item.due            = cycle + longint'(pick_range(sfu_latency_min, sfu_latency_max));
    item.has_wb         = payload.uop.dst_valid;
    item.returns_credit = 1;
    item.wb.warp        = payload.warp;
    item.wb.tag         = payload.tag;
    item.wb.dst         = payload.uop.dst;
    item.wb.mask        = payload.mask;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (payload.mask[lane]) begin
        item.wb.data[lane] = sfu_eval(
            payload.uop.opcode,
            payload.operand[0][lane],
            payload.operand[1][lane],
            payload.operand[2][lane]
        );
      end else begin
        item.wb.data[lane] = $urandom();
      end
    end
    return item;
  endfunction

  // ==========================================================================
  // Edge
  // ==========================================================================

  function automatic void sample ();
    if (sfu_ws_credit_d) state.credit_seen();
    if (sfu_ws_wb_valid_w && ws_sfu_wb_ready_w) state.writeback_seen();
    if (ws_sfu_valid_d) begin
      state.dispatch_seen(ws_pipe_payload_d);
      issue_count[PORT]++;
      state.push(execute(ws_pipe_payload_d));
    end
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  function automatic void drive();
    if (in_reset) begin
      in_reset = 0;
      state.random_order    = 1;
      state.credit_interval = sfu_credit_interval;
      state.start(sfu_credits);
    end
    state.retire_silent(cycle);
    sfu_ws_wb_valid_w = state.next_writeback(cycle);
    sfu_ws_wb_w       = sfu_ws_wb_valid_w ? state.current.wb : '0;
    sfu_ws_credit_d   = state.next_credit(cycle, ws_sfu_valid_d);
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================

  initial begin
    drive_idle();
    forever begin
      @(posedge clk or negedge ws_env_rst_n);
      if (ws_env_rst_n === 1'b1) sample ();
      else enter_reset();

      @(negedge clk);
      if (ws_env_rst_n !== 1'b1) enter_reset();
      else drive();
    end
  end

endmodule
