// ============================================================================
// tb_gls_cells.sv : shift-chain check of the flop cell models
// ============================================================================

`timescale 1ns / 10ps

module tb_gls_cells;

  localparam int CLOCK_HALF = 5;
  localparam int STAGES = 3;
  localparam int CHECK_CYCLES = 64;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic              clk;
  logic              rst_n;
  logic              set_n;
  logic [      15:0] lfsr_q;
  logic              data;
  logic [STAGES-1:0] history_q;

  wire  [STAGES-1:0] plain_q;
  wire  [STAGES-1:0] reset_qn;
  wire  [STAGES-1:0] mixed_q;
  wire               mixed_qn_0;
  wire               mixed_qn_2;
  wire               set_qn;

  int                errors;
  int                cycle;

  assign data = lfsr_q[0];

  // ==========================================================================
  // Chains
  // ==========================================================================

  // Set and reset, the chains below tie set high as synthesis does
  DFFASRHQNx1_ASAP7_75t_R u_set (
      .QN    (set_qn),
      .D     (data),
      .RESETN(rst_n),
      .SETN  (set_n),
      .CLK   (clk)
  );

  // Plain flops
  DFFHQx4_ASAP7_75t_R u_plain_0 (
      .Q  (plain_q[0]),
      .D  (data),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain_1 (
      .Q  (plain_q[1]),
      .D  (plain_q[0]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain_2 (
      .Q  (plain_q[2]),
      .D  (plain_q[1]),
      .CLK(clk)
  );

  // Reset flops, inverted output into the next stage as synthesis wires them
  DFFASRHQNx1_ASAP7_75t_R u_reset_0 (
      .QN    (reset_qn[0]),
      .D     (data),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset_1 (
      .QN    (reset_qn[1]),
      .D     (~reset_qn[0]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset_2 (
      .QN    (reset_qn[2]),
      .D     (~reset_qn[1]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );

  // Both kinds in turn
  DFFASRHQNx1_ASAP7_75t_R u_mixed_0 (
      .QN    (mixed_qn_0),
      .D     (data),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  assign mixed_q[0] = ~mixed_qn_0;
  DFFHQx4_ASAP7_75t_R u_mixed_1 (
      .Q  (mixed_q[1]),
      .D  (mixed_q[0]),
      .CLK(clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_mixed_2 (
      .QN    (mixed_qn_2),
      .D     (mixed_q[1]),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  assign mixed_q[2] = ~mixed_qn_2;

  // ==========================================================================
  // Stimulus and expected history
  // ==========================================================================

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  always_ff @(posedge clk) begin
    lfsr_q    <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[14] ^ lfsr_q[12] ^ lfsr_q[3]};
    history_q <= {history_q[STAGES-2:0], data};
  end

  task automatic expect_bits(input string chain, input logic [STAGES-1:0] seen,
                             input logic [STAGES-1:0] expected);
    if (seen !== expected) begin
      errors++;
      $display("[%0d] ERROR %s chain %b, expected %b", cycle, chain, seen, expected);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors = 0;
    cycle  = 0;
    lfsr_q = 16'hace1;
    rst_n  = 1'b0;
    set_n  = 1'b1;

    // Reset is held over two edges, and set wins over it
    repeat (2) @(negedge clk);
    expect_bits("reset", reset_qn, '1);
    expect_bits("reset", STAGES'(set_qn), 1);
    set_n = 1'b0;
    #1;
    expect_bits("set", STAGES'(set_qn), 0);
    rst_n = 1'b1;
    #1;
    expect_bits("set", STAGES'(set_qn), 0);
    set_n = 1'b1;
    #1;
    expect_bits("set released", STAGES'(set_qn), 0);

    // Every stage holds the value one edge older than the stage before
    repeat (STAGES + 1) @(negedge clk);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      cycle++;
      expect_bits("plain", plain_q, history_q);
      expect_bits("reset", ~reset_qn, history_q);
      expect_bits("mixed", mixed_q, history_q);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
