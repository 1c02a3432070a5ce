// ============================================================================
// yws_oc_dispatch.sv : dispatch port selection, output and branch resolver
// ============================================================================

module yws_oc_dispatch
  import yws_pkg::*;
#(
    parameter int NUM_CU = 8
) (
    input logic clk,
    input logic rst_n,

    // Units of this port
    input logic      [NUM_CU-1:0]              port_unit_x,
    input logic      [NUM_CU-1:0]              unit_ready_x,
    input logic      [NUM_CU-1:0][NUM_PIPES:0] unit_kind_x,
    input logic      [NUM_CU-1:0][ NUM_CU-1:0] age_older_x,
    input dispatch_t [NUM_CU-1:0]              unit_payload_x,

    // Credits per pipe, registered
    input logic [NUM_PIPES-1:0] credit_ok_x,

    // Move into the output register or the resolver
    output logic [   NUM_CU-1:0] move_unit_x,
    output logic [NUM_PIPES-1:0] move_pipe_x,

    // Dispatch port
    output logic      ws_alu_valid_d,
    output logic      ws_sfu_valid_d,
    output logic      ws_ldst_valid_d,
    output dispatch_t ws_pipe_payload_d,

    // Branch resolver towards the stack
    output logic    oc_rs_branch_valid_d,
    input  logic    rs_oc_branch_ready_d,
    output branch_t oc_rs_branch_d
);

  // ==========================================================================
  // Oldest ready unit
  // ==========================================================================

  logic      [ NUM_CU-1:0] candidate_x;
  logic      [NUM_PIPES:0] target_ok_x;
  logic                    move_x;
  logic      [NUM_PIPES:0] move_kind_x;
  dispatch_t               move_payload_x;
  logic                    branch_valid_q;

  if (NUM_CU != (1 << $clog2(NUM_CU))) begin : g_bad_size
    $error("yws_oc_dispatch needs a power-of-two unit count");
  end

  // Only the flops of the credit counters and of the resolver reach here
  assign target_ok_x = {~branch_valid_q, credit_ok_x};

  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      candidate_x[u] = port_unit_x[u] & unit_ready_x[u] & (|(unit_kind_x[u] & target_ok_x));
    end
    for (int u = 0; u < NUM_CU; u++) begin
      move_unit_x[u] = candidate_x[u] & ~|(candidate_x & age_older_x[u]);
    end
  end

  assign move_x = |candidate_x;

  // ==========================================================================
  // Payload select
  // ==========================================================================

  // OR trees over the units, steered by the one-hot move
  logic      [NUM_PIPES:0] kind_tree   [2*NUM_CU];
  dispatch_t               payload_tree[2*NUM_CU];

  always_comb begin
    kind_tree[0]    = '0;
    payload_tree[0] = '0;
    for (int u = 0; u < NUM_CU; u++) begin
      kind_tree[NUM_CU+u]    = move_unit_x[u] ? unit_kind_x[u] : '0;
      payload_tree[NUM_CU+u] = move_unit_x[u] ? unit_payload_x[u] : '0;
    end
    for (int node = NUM_CU - 1; node >= 1; node--) begin
      kind_tree[node]    = kind_tree[2*node] | kind_tree[2*node+1];
      payload_tree[node] = payload_tree[2*node] | payload_tree[2*node+1];
    end
  end

  assign move_kind_x    = kind_tree[1];
  assign move_payload_x = payload_tree[1];

  assign move_pipe_x = move_kind_x[NUM_PIPES-1:0];

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic      pipe_en;
  logic      alu_valid_q;
  logic      sfu_valid_q;
  logic      ldst_valid_q;
  dispatch_t payload_q;

  assign pipe_en = move_x & ~move_kind_x[UNIT_CTRL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_valid_q  <= 1'b0;
      sfu_valid_q  <= 1'b0;
      ldst_valid_q <= 1'b0;
    end else begin
      alu_valid_q  <= move_kind_x[UNIT_ALU];
      sfu_valid_q  <= move_kind_x[UNIT_SFU];
      ldst_valid_q <= move_kind_x[UNIT_LDST];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      payload_q <= move_payload_x;
    end
  end

  assign ws_alu_valid_d    = alu_valid_q;
  assign ws_sfu_valid_d    = sfu_valid_q;
  assign ws_ldst_valid_d   = ldst_valid_q;
  assign ws_pipe_payload_d = payload_q;

  // ==========================================================================
  // Branch resolver
  // ==========================================================================

  logic    branch_set;
  logic    branch_clear;
  logic    branch_valid_en;
  branch_t branch_d;
  branch_t branch_q;

  assign branch_set      = move_kind_x[UNIT_CTRL];
  assign branch_clear    = branch_valid_q & rs_oc_branch_ready_d;
  assign branch_valid_en = branch_set | branch_clear;

  // Lane taken when its condition word is nonzero
  always_comb begin
    branch_d.warp   = move_payload_x.warp;
    branch_d.pc     = move_payload_x.pc;
    branch_d.target = move_payload_x.uop.imm;
    branch_d.rpc    = move_payload_x.uop.rpc;
    branch_d.active = move_payload_x.mask;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      branch_d.taken[lane] = move_payload_x.mask[lane] & (|move_payload_x.operand[0][lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      branch_valid_q <= 1'b0;
    end else if (branch_valid_en) begin
      branch_valid_q <= branch_set;
    end
  end

  always_ff @(posedge clk) begin
    if (branch_set) begin
      branch_q <= branch_d;
    end
  end

  assign oc_rs_branch_valid_d = branch_valid_q;
  assign oc_rs_branch_d       = branch_q;

endmodule
