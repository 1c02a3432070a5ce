// ============================================================================
// tb_collector.sv : collector unit testbench, single and dual variants
// ============================================================================

module tb_collector;

  localparam int WATCHDOG_CYCLES = 80000;

  logic clk;
  logic single_done;
  logic dual_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Variants
  // ==========================================================================

  tb_collector_env #(
      .NUM_SCHED(1),
      .NUM_BANKS(4),
      .BANK_ROWS(512),
      .NUM_CU   (8),
      .SEED     (11),
      .NAME     ("single")
  ) u_single (
      .clk (clk),
      .done(single_done)
  );

  tb_collector_env #(
      .NUM_SCHED(2),
      .NUM_BANKS(8),
      .BANK_ROWS(256),
      .NUM_CU   (16),
      .SEED     (23),
      .NAME     ("dual")
  ) u_dual (
      .clk (clk),
      .done(dual_done)
  );

  // ==========================================================================
  // Completion and watchdog
  // ==========================================================================

  initial begin
    int cycles;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: no completion after %0d cycles", WATCHDOG_CYCLES);
      end
    end while (!(single_done === 1'b1 && dual_done === 1'b1));
    repeat (2) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
