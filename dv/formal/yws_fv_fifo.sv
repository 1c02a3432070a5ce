// ============================================================================
// yws_fv_fifo.sv : write FIFO proof harness
// ============================================================================

module yws_fv_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int TALLY_W = COUNT_W + 2
) (
    input logic             clk,
    input logic             fifo_push_x,
    input logic [WIDTH-1:0] fifo_push_data_x,
    input logic             fifo_pop_x,
    input logic             track_start
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic [WIDTH-1:0] fifo_head_data_x;
  logic [WIDTH-1:0] fifo_next_data_x;
  logic             fifo_empty_x;
  logic             fifo_multi_x;
  logic             fifo_full_x;

  yws_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push_x     (fifo_push_x),
      .fifo_push_data_x(fifo_push_data_x),
      .fifo_pop_x      (fifo_pop_x),
      .fifo_head_data_x(fifo_head_data_x),
      .fifo_next_data_x(fifo_next_data_x),
      .fifo_empty_x    (fifo_empty_x),
      .fifo_multi_x    (fifo_multi_x),
      .fifo_full_x     (fifo_full_x)
  );

  // Users push only while ready and pop only a head. A full FIFO takes a
  // push in the cycle its head is popped.
  always_comb begin
    if (rst_n) begin
      assume (!(fifo_push_x && fifo_full_x && !fifo_pop_x));
      assume (!(fifo_pop_x && fifo_empty_x));
    end
  end

  // ==========================================================================
  // Tallies and tracked entry
  // ==========================================================================

  logic [TALLY_W-1:0] push_tally_q;
  logic [TALLY_W-1:0] pop_tally_q;
  logic [TALLY_W-1:0] held;
  logic               track_push;
  logic               tracked_q;
  logic [WIDTH-1:0]   tracked_data_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W-1:0] ahead_now;

  assign held      = push_tally_q - pop_tally_q;
  assign ahead_now = COUNT_W'(held) - COUNT_W'(fifo_pop_x);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_tally_q <= '0;
      pop_tally_q  <= '0;
    end else begin
      push_tally_q <= push_tally_q + TALLY_W'(fifo_push_x);
      pop_tally_q  <= pop_tally_q + TALLY_W'(fifo_pop_x);
    end
  end

  // One push, picked freely, is followed to the head
  assign track_push = fifo_push_x && track_start && !tracked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (track_push) begin
      tracked_q <= 1'b1;
      ahead_q   <= ahead_now;
    end else if (tracked_q && fifo_pop_x) begin
      tracked_q <= ahead_q != '0;
      ahead_q   <= ahead_q - 1'b1;
    end
    if (track_push) begin
      tracked_data_q <= fifo_push_data_x;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      a_fv_fifo_count : assert (held == TALLY_W'(dut.count_q));
      a_fv_fifo_level : assert (int'(dut.count_q) <= DEPTH);
      a_fv_fifo_full_empty : assert (!(fifo_full_x && fifo_empty_x));
      a_fv_fifo_multi : assert (fifo_multi_x == (int'(dut.count_q) >= 2));
      if (tracked_q) begin
        a_fv_fifo_tracked_held : assert (!fifo_empty_x && (ahead_q < dut.count_q));
      end
      if (tracked_q && (ahead_q == '0)) begin
        a_fv_fifo_order : assert (fifo_head_data_x == tracked_data_q);
      end
      if (tracked_q && (ahead_q == COUNT_W'(1))) begin
        a_fv_fifo_next_order : assert (fifo_next_data_x == tracked_data_q);
      end
    end
  end

endmodule
