// ============================================================================
// yws_oc_accept.sv : LDST accept tracking for one dispatch port
// ============================================================================

module yws_oc_accept
  import yws_pkg::*;
#(
    parameter int  NUM_CU  = 8,
    localparam int CU_W    = $clog2(NUM_CU),
    localparam int FIFO_COUNT_W = CU_W + 1
) (
    input logic clk,
    input logic rst_n,

    // LDST accept port
    input  logic  ldst_ws_accept_valid_d,
    output logic  ws_ldst_accept_ready_d,
    input  mask_t ldst_ws_reject_mask_d,

    // LDST moved into the output register
    input logic              push_valid_x,
    input logic [NUM_CU-1:0] push_unit_x,

    // Answered unit
    output logic  [      NUM_CU-1:0] accept_unit_x,
    output logic                     accept_empty_x,
    output mask_t                    accept_reject_x,
    output logic                     accept_none_x,
    output logic  [FIFO_COUNT_W-1:0] accept_count_x
);

  localparam logic [CU_W-1:0] PTR_ONE = 1;
  localparam logic [FIFO_COUNT_W-1:0] COUNT_ONE = 1;

  if (NUM_CU != (1 << CU_W)) begin : g_bad_size
    $error("yws_oc_accept needs a power-of-two unit count");
  end

  // ==========================================================================
  // Input register
  // ==========================================================================

  // Accepts act one cycle after the handshake, so no pipe input reaches
  // the unit state or the dispatch selection in the cycle it arrives. Ready
  // follows the reset, so the first cycle after reset accepts.
  logic  take_q;
  mask_t reject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= ldst_ws_accept_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (ldst_ws_accept_valid_d) begin
      reject_q <= ldst_ws_reject_mask_d;
    end
  end

  assign ws_ldst_accept_ready_d = rst_n;

  // ==========================================================================
  // Outstanding request FIFO
  // ==========================================================================

  logic [      NUM_CU-1:0][CU_W-1:0] entry_q;
  logic [        CU_W-1:0]           write_ptr_q;
  logic [        CU_W-1:0]           read_ptr_q;
  logic [FIFO_COUNT_W-1:0]           count_q;
  logic [        CU_W-1:0]           push_index_x;
  logic                              pop_x;
  logic                              count_en;

  // One-hot to index, each bit an OR over the units that have it set
  always_comb begin
    for (int i = 0; i < CU_W; i++) begin
      logic [NUM_CU-1:0] has_bit;
      for (int u = 0; u < NUM_CU; u++) begin
        has_bit[u] = push_unit_x[u] && (((u >> i) & 1) == 1);
      end
      push_index_x[i] = |has_bit;
    end
  end

  assign pop_x    = take_q & (count_q != '0);
  assign count_en = push_valid_x ^ pop_x;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push_valid_x) begin
      write_ptr_q <= write_ptr_q + PTR_ONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (pop_x) begin
      read_ptr_q <= read_ptr_q + PTR_ONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= push_valid_x ? count_q + COUNT_ONE : count_q - COUNT_ONE;
    end
  end

  for (genvar e = 0; e < NUM_CU; e++) begin : g_entry
    localparam logic [CU_W-1:0] ENTRY = e;

    logic entry_en;

    assign entry_en = push_valid_x & (write_ptr_q == ENTRY);

    always_ff @(posedge clk) begin
      if (entry_en) begin
        entry_q[e] <= push_index_x;
      end
    end
  end

  // ==========================================================================
  // Answer
  // ==========================================================================

  always_comb begin
    accept_unit_x = '0;
    accept_unit_x[entry_q[read_ptr_q]] = pop_x;
  end

  assign accept_empty_x  = reject_q == '0;
  assign accept_reject_x = reject_q;
  assign accept_none_x   = take_q & (count_q == '0);
  assign accept_count_x  = count_q;

endmodule
