// ============================================================================
// yws_l1_mem.sv : memory request FIFO, fill buffer and write count
// ============================================================================

module yws_l1_mem
  import yws_l1_pkg::*;
(
    input logic clk,
    // Fill ready is held low in reset, and the bound checker samples rst_n
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Requests in decision order, from T2
    input logic        tag_mem_req_valid_t2,
    input l1_mem_req_t tag_mem_req_t2,
    input logic        tag_mem_slot_return_t2,

    // Slot reservation and write state for C
    output logic mem_co_slot_ok_c,
    input  logic co_mem_slot_take_c,
    output logic mem_co_writes_idle_c,

    // Buffered fill for C
    output logic     mem_co_fill_valid_c,
    input  logic     co_mem_fill_take_c,
    output l1_fill_t mem_co_fill_c,

    // Memory request port
    output logic        l1_mem_req_valid_m,
    input  logic        mem_l1_req_ready_m,
    output l1_mem_req_t l1_mem_req_m,

    // Memory fill port
    input  logic     mem_l1_fill_valid_m,
    output logic     l1_mem_fill_ready_m,
    input  l1_fill_t mem_l1_fill_m,

    // Write acknowledge, always taken
    input logic mem_l1_ack_valid_m,
    input logic mem_l1_ack_error_m,

    // Events and errors
    output l1_mem_events_t mem_csr_events_m,
    output logic           mem_csr_error_valid_m,
    output l1_error_t      mem_csr_error_m
);

  localparam int REQ_W = $bits(l1_mem_req_t);
  localparam int FILL_W = $bits(l1_fill_t);
  localparam int SLOT_W = $clog2(MEM_DEPTH + 1);

  // Writes in the FIFO or at memory without an acknowledge. New memory
  // slots are refused while the count could pass its maximum with every
  // slot a write.
  localparam int WRITES_W = 10;
  localparam int WRITES_LIMIT = (1 << WRITES_W) - 1 - MEM_DEPTH;

  typedef logic [SLOT_W-1:0] slot_count_t;
  typedef logic [WRITES_W-1:0] writes_count_t;

  // The FIFO pointers wrap by themselves only at a power of two
  if (MEM_DEPTH < 2 || MEM_DEPTH != (1 << $clog2(MEM_DEPTH))) begin : g_req_depth_check
    $error("memory request FIFO depth %0d is not a power of two of at least 2", MEM_DEPTH);
  end
  if (FILL_DEPTH < 2 || FILL_DEPTH != (1 << $clog2(FILL_DEPTH))) begin : g_fill_depth_check
    $error("fill buffer depth %0d is not a power of two of at least 2", FILL_DEPTH);
  end

  // ==========================================================================
  // Memory request FIFO
  // ==========================================================================

  logic        req_push;
  logic        req_pop;
  logic        req_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        req_multi;
  logic        req_full;
  l1_mem_req_t req_next;
  /* verilator lint_on UNUSEDSIGNAL */
  l1_mem_req_t req_head;

  assign req_push = tag_mem_req_valid_t2;
  assign req_pop  = l1_mem_req_valid_m && mem_l1_req_ready_m;

  yws_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(MEM_DEPTH)
  ) u_req_fifo (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push_x     (req_push),
      .fifo_push_data_x(tag_mem_req_t2),
      .fifo_pop_x      (req_pop),
      .fifo_head_data_x(req_head),
      .fifo_next_data_x(req_next),
      .fifo_empty_x    (req_empty),
      .fifo_multi_x    (req_multi),
      .fifo_full_x     (req_full)
  );

  assign l1_mem_req_valid_m = !req_empty;
  assign l1_mem_req_m       = req_head;

  // ==========================================================================
  // Slot reservations
  // ==========================================================================

  // Slots claimed are FIFO entries plus slots taken at C and not yet pushed
  // or returned. A reserved slot turns into an entry at its push, so only a
  // take, a pop and a return move the count.
  slot_count_t   slot_claimed_q;
  slot_count_t   slot_claimed_d;
  logic          slot_release;
  logic          slot_claimed_en;
  writes_count_t writes_q;

  assign slot_release = req_pop || tag_mem_slot_return_t2;
  assign slot_claimed_en = co_mem_slot_take_c || slot_release;

  always_comb begin
    slot_claimed_d = slot_claimed_q;
    if (co_mem_slot_take_c) begin
      slot_claimed_d = slot_claimed_d + 1'b1;
    end
    if (req_pop) begin
      slot_claimed_d = slot_claimed_d - 1'b1;
    end
    if (tag_mem_slot_return_t2) begin
      slot_claimed_d = slot_claimed_d - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_claimed_q <= '0;
    end else if (slot_claimed_en) begin
      slot_claimed_q <= slot_claimed_d;
    end
  end

  assign mem_co_slot_ok_c = (slot_claimed_q < slot_count_t'(MEM_DEPTH))
      && (writes_q <= writes_count_t'(WRITES_LIMIT));

  // ==========================================================================
  // Write acknowledge count
  // ==========================================================================

  // Writes count at their FIFO push. An acknowledge with no write counted
  // is a protocol error and is dropped.
  logic          write_push;
  logic          ack_protocol_error;
  logic          ack_taken;
  logic          writes_en;
  writes_count_t writes_d;

  assign write_push         = req_push && tag_mem_req_t2.write;
  assign ack_protocol_error = mem_l1_ack_valid_m && (writes_q == '0);
  assign ack_taken          = mem_l1_ack_valid_m && !ack_protocol_error;
  assign writes_en          = write_push != ack_taken;
  assign writes_d           = write_push ? writes_q + 1'b1 : writes_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else if (writes_en) begin
      writes_q <= writes_d;
    end
  end

  // A write pushed this cycle left T2 before the coalescer's store history
  // window, so it counts as outstanding already.
  assign mem_co_writes_idle_c = (writes_q == '0) && !write_push;

  // ==========================================================================
  // Fill buffer
  // ==========================================================================

  logic     fill_push;
  logic     fill_empty;
  logic     fill_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     fill_multi;
  l1_fill_t fill_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign l1_mem_fill_ready_m = rst_n && !fill_full;
  assign fill_push           = mem_l1_fill_valid_m && l1_mem_fill_ready_m;

  yws_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push_x     (fill_push),
      .fifo_push_data_x(mem_l1_fill_m),
      .fifo_pop_x      (co_mem_fill_take_c),
      .fifo_head_data_x(mem_co_fill_c),
      .fifo_next_data_x(fill_next),
      .fifo_empty_x    (fill_empty),
      .fifo_multi_x    (fill_multi),
      .fifo_full_x     (fill_full)
  );

  assign mem_co_fill_valid_c = !fill_empty;

  // ==========================================================================
  // Events and errors
  // ==========================================================================

  l1_mem_events_t events_d;
  logic           error_valid_d;
  l1_error_t      error_d;

  always_comb begin
    events_d.read  = req_pop && !req_head.write;
    events_d.write = req_pop && req_head.write;
  end

  always_comb begin
    error_valid_d = mem_l1_ack_valid_m && (ack_protocol_error || mem_l1_ack_error_m);
    error_d       = '0;
    error_d.cause = ack_protocol_error ? ERROR_ACK_PROTOCOL : ERROR_ACK;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_csr_events_m      <= '0;
      mem_csr_error_valid_m <= 1'b0;
    end else begin
      mem_csr_events_m      <= events_d;
      mem_csr_error_valid_m <= error_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (error_valid_d) begin
      mem_csr_error_m <= error_d;
    end
  end

endmodule
