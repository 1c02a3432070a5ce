// ============================================================================
// yws_fifo.sv : flop-based synchronous FIFO
// ============================================================================

module yws_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Write side
    input logic             fifo_push_x,
    input logic [WIDTH-1:0] fifo_push_data_x,

    // Read side
    input  logic             fifo_pop_x,
    output logic [WIDTH-1:0] fifo_head_data_x,
    output logic [WIDTH-1:0] fifo_next_data_x,

    // Status
    output logic fifo_empty_x,
    output logic fifo_multi_x,
    output logic fifo_full_x
);

  // DEPTH must be a power of two so that the pointers wrap by themselves.
  logic [  DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [  PTR_W-1:0]            write_ptr_q;
  logic [  PTR_W-1:0]            read_ptr_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          count_en;
  logic [COUNT_W-1:0]            count_d;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Data flops carry no reset
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic entry_en;

    assign entry_en = fifo_push_x && (write_ptr_q == PTR_W'(i));

    always_ff @(posedge clk) begin
      if (entry_en) begin
        entry_q[i] <= fifo_push_data_x;
      end
    end
  end

  // Head and the entry behind it
  logic [PTR_W-1:0] next_ptr_x;

  assign next_ptr_x       = read_ptr_q + 1'b1;
  assign fifo_head_data_x = entry_q[read_ptr_q];
  assign fifo_next_data_x = entry_q[next_ptr_x];

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  assign count_en         = fifo_push_x != fifo_pop_x;
  assign count_d          = fifo_push_x ? count_q + 1'b1 : count_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (fifo_push_x) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (fifo_pop_x) begin
      read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_d;
    end
  end

  assign fifo_empty_x = count_q == '0;
  assign fifo_multi_x = count_q > COUNT_W'(1);
  assign fifo_full_x  = count_q == COUNT_W'(DEPTH);

endmodule
