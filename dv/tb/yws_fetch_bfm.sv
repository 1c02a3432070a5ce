// ============================================================================
// yws_fetch_bfm.sv : fetch model answering from the program image
// ============================================================================

module yws_fetch_bfm
  import yws_pkg::*;
  import yws_tb_pkg::*;
#(
    parameter int PORT      = 0,
    parameter int NUM_SCHED = 1
) (
    input  logic       clk,
    input  logic       ws_env_rst_n,
    input  logic       ws_fe_req_valid_f,
    output logic       fe_ws_req_ready_f,
    input  fetch_req_t ws_fe_req_f,
    output logic       fe_ws_rsp_valid_r,
    input  logic       ws_fe_rsp_ready_r,
    output fetch_rsp_t fe_ws_rsp_r
);

  typedef struct {
    warp_t      warp;
    longint     due;
    fetch_rsp_t response;
  } fetch_item_t;

  fetch_item_t pending        [        $];
  bit          in_reset = 1;
  bit          response_valid;
  warp_t       response_warp;
  int          outstanding    [NUM_WARPS];

  // ==========================================================================
  // Reset
  // ==========================================================================

  function automatic void drive_idle();
    fe_ws_req_ready_f = 1'b0;
    fe_ws_rsp_valid_r = 1'b0;
    fe_ws_rsp_r       = '0;
  endfunction

  function automatic void enter_reset();
    if (!in_reset) begin
      pending.delete();
      foreach (outstanding[warp]) outstanding[warp] = 0;
      fetch_pending[PORT] = 0;
    end
    in_reset       = 1;
    response_valid = 0;
    drive_idle();
  endfunction

  // ==========================================================================
  // Edge
  // ==========================================================================

  function automatic void sample ();
    fetch_item_t item;

    if (ws_fe_rsp_ready_r !== 1'b1) begin
      fail($sformatf(
           "fetch port %0d response ready low out of reset (first edge %0d)", PORT, env_first_edge
           ));
    end
    if (response_valid && ws_fe_rsp_ready_r) begin
      response_valid = 0;
      outstanding[response_warp]--;
      fetch_pending[PORT]--;
    end

    if (ws_fe_req_valid_f && fe_ws_req_ready_f) begin
      if (int'(ws_fe_req_f.warp) % NUM_SCHED != PORT) begin
        fail($sformatf("fetch port %0d request for warp %0d", PORT, ws_fe_req_f.warp));
      end
      if (prog == null) fail("fetch request without a program");
      if (outstanding[ws_fe_req_f.warp] >= 2) begin
        fail($sformatf("third fetch request outstanding for warp %0d", ws_fe_req_f.warp));
      end
      outstanding[ws_fe_req_f.warp]++;
      item.warp         = ws_fe_req_f.warp;
      item.due          = cycle + longint'(pick_range(fetch_latency_min, fetch_latency_max));
      item.response.tag = ws_fe_req_f.tag;
      item.response.uop = prog.fetch(ws_fe_req_f.pc);
      pending.push_back(item);
      fetch_pending[PORT]++;
    end
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  // Only the oldest request of each warp may answer, so one warp sees its
  // responses in request order while other warps pass it.
  function automatic void drive();
    int eligible[$];
    int choice;
    bit older[NUM_WARPS];

    if (!response_valid && !chance(fetch_gap_pct)) begin
      foreach (pending[index]) begin
        if (!older[pending[index].warp] && pending[index].due <= cycle) eligible.push_back(index);
        older[pending[index].warp] = 1;
      end
      if (eligible.size() > 0) begin
        choice = fetch_oldest_first != 0 ? eligible[0] : eligible[pick_range(0, eligible.size()-1)];
        fe_ws_rsp_r = pending[choice].response;
        response_warp = pending[choice].warp;
        response_valid = 1;
        pending.delete(choice);
      end
    end

    fe_ws_rsp_valid_r = response_valid;
    if (!response_valid) fe_ws_rsp_r = '0;
    fe_ws_req_ready_f = chance(fetch_ready_pct);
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
      if (ws_env_rst_n !== 1'b1) begin
        enter_reset();
      end else begin
        in_reset = 0;
        drive();
      end
    end
  end

endmodule
