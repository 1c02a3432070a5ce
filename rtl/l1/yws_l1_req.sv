// ============================================================================
// yws_l1_req.sv : request queue, credits, lane addresses and checks
// ============================================================================

module yws_l1_req
  import yws_l1_pkg::*;
(
    input logic clk,
    // The bound checker samples rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Request and credit return
    input  logic    ws_l1_req_valid_q,
    input  l1_req_t ws_l1_req_q,
    output logic    l1_ws_credit_q,

    // Shared-memory window
    input  logic       cta_l1_window_valid_x,
    output logic       l1_cta_window_ready_x,
    input  l1_window_t cta_l1_window_x,

    // Request to the coalescer
    output logic     req_co_valid_a,
    input  logic     co_req_ready_a,
    output l1_areq_t req_co_areq_a,

    // Events and errors
    output l1_req_events_t req_csr_events_a,
    output logic           req_csr_error_valid_a,
    output l1_error_t      req_csr_error_a
);

  localparam int CREDIT_W = $clog2(REQ_DEPTH + 1);
  localparam int WARP_SPACE = 1 << WARP_W;
  localparam int LEAVES = 1 << LANE_W;
  localparam int WINDOW_BYTES_W = WINDOW_SIZE_W + OFFSET_W;

  typedef logic [WINDOW_BASE_W-1:0] window_base_t;
  typedef logic [WINDOW_SIZE_W-1:0] window_size_t;

  // Request after the lane address add
  typedef struct packed {
    warp_t               warp;
    tag_t                tag;
    dst_t                dst;
    logic [OPCODE_W-1:0] opcode;
    lane_mask_t          mask;
    lane_data_t          addr;
    lane_data_t          data;
  } a1_req_t;

  // ==========================================================================
  // Request queue
  // ==========================================================================

  logic    queue_pop;
  logic    queue_empty;
  logic    queue_multi_unused;
  l1_req_t queue_head;
  l1_req_t queue_next_unused;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  yws_fifo #(
      .WIDTH($bits(l1_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push_x     (ws_l1_req_valid_q),
      .fifo_push_data_x(ws_l1_req_q),
      .fifo_pop_x      (queue_pop),
      .fifo_head_data_x(queue_head),
      .fifo_next_data_x(queue_next_unused),
      .fifo_empty_x    (queue_empty),
      .fifo_multi_x    (queue_multi_unused),
      .fifo_full_x     (queue_full)
  );

  // ==========================================================================
  // Credit return
  // ==========================================================================

  // Every entry's credit starts pending, so the first REQ_DEPTH cycles after
  // reset each send one.
  logic [CREDIT_W-1:0] credit_pending_q;
  logic [CREDIT_W-1:0] credit_pending_d;
  logic                credit_send;
  logic                credit_pending_en;

  assign credit_send       = credit_pending_q != '0;
  assign credit_pending_en = credit_send || queue_pop;
  assign credit_pending_d  = credit_pending_q - CREDIT_W'(credit_send) + CREDIT_W'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pending_q <= CREDIT_W'(REQ_DEPTH);
    end else if (credit_pending_en) begin
      credit_pending_q <= credit_pending_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_ws_credit_q <= 1'b0;
    end else begin
      l1_ws_credit_q <= credit_send;
    end
  end

  // ==========================================================================
  // Pipeline handshake
  // ==========================================================================

  logic    a1_valid_q;
  a1_req_t a1_q;
  logic    a1_ready;
  logic    out_ready;
  logic    out_load;

  assign out_ready = !req_co_valid_a || co_req_ready_a;
  assign out_load  = out_ready && a1_valid_q;
  assign a1_ready  = !a1_valid_q || out_ready;
  assign queue_pop = a1_ready && !queue_empty;

  // ==========================================================================
  // A1: lane address add
  // ==========================================================================

  a1_req_t a1_d;

  always_comb begin
    a1_d.warp   = queue_head.warp;
    a1_d.tag    = queue_head.tag;
    a1_d.dst    = queue_head.dst;
    a1_d.opcode = queue_head.opcode;
    a1_d.mask   = queue_head.mask;
    a1_d.data   = queue_head.data;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      a1_d.addr[lane] = queue_head.addr[lane] + queue_head.imm;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
    end else if (a1_ready) begin
      a1_valid_q <= !queue_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      a1_q <= a1_d;
    end
  end

  // ==========================================================================
  // Window table
  // ==========================================================================

  window_base_t [NUM_WARPS-1:0] window_base_q;
  window_size_t [NUM_WARPS-1:0] window_size_q;
  logic                         window_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_ready_q <= 1'b0;
    end else begin
      window_ready_q <= 1'b1;
    end
  end

  assign l1_cta_window_ready_x = window_ready_q;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_window
    logic window_en;

    assign window_en = cta_l1_window_valid_x && window_ready_q &&
        (cta_l1_window_x.warp == warp_t'(w));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_base_q[w] <= '0;
        window_size_q[w] <= '0;
      end else if (window_en) begin
        window_base_q[w] <= cta_l1_window_x.base;
        window_size_q[w] <= cta_l1_window_x.size;
      end
    end
  end

  // Warp numbers past NUM_WARPS read an empty window
  window_base_t [WARP_SPACE-1:0] window_base_pad;
  window_size_t [WARP_SPACE-1:0] window_size_pad;

  for (genvar w = 0; w < WARP_SPACE; w++) begin : g_window_pad
    if (w < NUM_WARPS) begin : g_warp
      assign window_base_pad[w] = window_base_q[w];
      assign window_size_pad[w] = window_size_q[w];
    end else begin : g_none
      assign window_base_pad[w] = '0;
      assign window_size_pad[w] = '0;
    end
  end

  // ==========================================================================
  // A2: decode
  // ==========================================================================

  op_e  op;
  logic op_global;
  logic op_shared;
  logic op_load;
  logic op_checked;

  always_comb begin
    case (a1_q.opcode)
      OPCODE_LD:        op = OP_LD;
      OPCODE_ST:        op = OP_ST;
      OPCODE_LD_SHARED: op = OP_LD_SHARED;
      OPCODE_ST_SHARED: op = OP_ST_SHARED;
      OPCODE_LD_BYPASS: op = OP_LD_BYPASS;
      OPCODE_FENCE:     op = OP_FENCE;
      default:          op = OP_INVALID;
    endcase
  end

  assign op_global  = (op == OP_LD) || (op == OP_ST) || (op == OP_LD_BYPASS);
  assign op_shared  = (op == OP_LD_SHARED) || (op == OP_ST_SHARED);
  assign op_load    = (op == OP_LD) || (op == OP_LD_SHARED) || (op == OP_LD_BYPASS);
  assign op_checked = op_global || op_shared;

  // ==========================================================================
  // A2: lane checks and placement
  // ==========================================================================

  window_base_t                      window_base;
  logic         [WINDOW_BYTES_W-1:0] window_bytes;
  lane_mask_t                        lane_misaligned;
  lane_mask_t                        lane_outside;
  lane_mask_t                        lane_error;
  lane_mask_t                        lane_performed;
  lane_mask_t                        lane_shared;
  lane_line_t                        lane_line;
  lane_bank_t                        lane_bank;
  lane_row_t                         lane_row;
  shared_row_t  [     NUM_LANES-1:0] lane_offset_row;

  assign window_base  = window_base_pad[a1_q.warp];
  assign window_bytes = {window_size_pad[a1_q.warp], OFFSET_W'(0)};

  // The window base is a whole number of rows, so the bank is the lane's own
  // word bits and only the row takes the add.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    addr_t address;

    assign address = a1_q.addr[lane];

    assign lane_misaligned[lane] = op_checked && a1_q.mask[lane] && (address[1:0] != 2'b00);
    assign lane_outside[lane] = op_shared && a1_q.mask[lane] &&
        ((address[ADDR_W-1:WINDOW_BYTES_W] != '0) ||
         (address[WINDOW_BYTES_W-1:0] >= window_bytes));
    assign lane_error[lane] = lane_misaligned[lane] || lane_outside[lane];
    assign lane_performed[lane] = op_checked && a1_q.mask[lane] && !lane_error[lane];
    assign lane_shared[lane] = op_shared && lane_performed[lane];

    assign lane_line[lane] = address[ADDR_W-1:OFFSET_W];
    assign lane_bank[lane] = address[BANK_W+1:2];
    assign lane_offset_row[lane] = address[SHARED_WORD_W+1:BANK_W+2];
    assign lane_row[lane] = window_base + lane_offset_row[lane];
  end

  // ==========================================================================
  // A2: shared matrices
  // ==========================================================================

  // Adding the window base is a bijection on words, so lanes share a word
  // exactly when their offsets do. The compare skips the row add.
  lane_matrix_t same_bank;
  lane_matrix_t same_word;

  for (genvar i = 0; i < NUM_LANES; i++) begin : g_row
    for (genvar j = 0; j < NUM_LANES; j++) begin : g_column
      if (j < i) begin : g_mirror
        assign same_bank[i][j] = same_bank[j][i];
        assign same_word[i][j] = same_word[j][i];
      end else begin : g_compare
        assign same_bank[i][j] = lane_shared[i] && lane_shared[j] && (lane_bank[i] == lane_bank[j]);
        assign same_word[i][j] = same_bank[i][j] && (lane_offset_row[i] == lane_offset_row[j]);
      end
    end
  end

  // ==========================================================================
  // A2: error of the lowest lane
  // ==========================================================================

  lane_mask_t error_lowest;
  logic       error_any;
  lane_t      error_lane;
  addr_t      error_address;
  addr_t      address_tree  [2*LEAVES];
  l1_error_t  error_d;

  yws_lowest_set #(
      .N(NUM_LANES)
  ) u_error_lowest (
      .set_request_x(lane_error),
      .set_lowest_x (error_lowest),
      .set_any_x    (error_any)
  );

  for (genvar k = 0; k < LANE_W; k++) begin : g_error_lane
    lane_mask_t lanes_with_bit;

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      assign lanes_with_bit[lane] = ((lane >> k) & 1) == 1;
    end

    assign error_lane[k] = |(error_lowest & lanes_with_bit);
  end

  always_comb begin
    address_tree[0] = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      if (leaf < NUM_LANES) begin
        address_tree[LEAVES+leaf] = error_lowest[leaf] ? a1_q.addr[leaf] : '0;
      end else begin
        address_tree[LEAVES+leaf] = '0;
      end
    end
    for (int node = LEAVES - 1; node >= 1; node--) begin
      address_tree[node] = address_tree[2*node] | address_tree[2*node+1];
    end
  end

  assign error_address = address_tree[1];

  // An undefined opcode is logged at lane 0 with address 0
  always_comb begin
    error_d.warp = a1_q.warp;
    error_d.tag  = a1_q.tag;
    if (op == OP_INVALID) begin
      error_d.cause   = ERROR_OPCODE;
      error_d.lane    = '0;
      error_d.address = '0;
    end else begin
      error_d.cause   = |(error_lowest & lane_misaligned) ? ERROR_MISALIGNED : ERROR_WINDOW;
      error_d.lane    = error_lane;
      error_d.address = error_address;
    end
  end

  // ==========================================================================
  // A output register
  // ==========================================================================

  l1_areq_t areq_d;

  always_comb begin
    areq_d.warp      = a1_q.warp;
    areq_d.tag       = a1_q.tag;
    areq_d.dst       = a1_q.dst;
    areq_d.op        = op;
    areq_d.mask      = lane_performed;
    areq_d.zero      = op_load ? lane_error : '0;
    areq_d.line      = lane_line;
    areq_d.bank      = lane_bank;
    areq_d.row       = lane_row;
    areq_d.same_bank = same_bank;
    areq_d.same_word = same_word;
    areq_d.data      = a1_q.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_co_valid_a <= 1'b0;
    end else if (out_ready) begin
      req_co_valid_a <= a1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      req_co_areq_a <= areq_d;
    end
  end

  // ==========================================================================
  // Events and error log
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_csr_events_a      <= '0;
      req_csr_error_valid_a <= 1'b0;
    end else begin
      req_csr_events_a.request <= out_load;
      req_csr_events_a.op      <= op;
      req_csr_error_valid_a    <= out_load && ((op == OP_INVALID) || error_any);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_csr_error_a <= '0;
    end else if (out_load) begin
      req_csr_error_a <= error_d;
    end
  end

endmodule
