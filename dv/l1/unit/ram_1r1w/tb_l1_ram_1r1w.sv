// ============================================================================
// tb_l1_ram_1r1w.sv : one-read one-write RAM wrapper testbench
// ============================================================================

module tb_l1_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 100,
    parameter int SEED  = 5
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CYCLES = 20000;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic              clk;
  logic              ram_write;
  logic [ADDR_W-1:0] ram_write_addr;
  logic [ WIDTH-1:0] ram_wdata;
  logic              ram_read;
  logic [ADDR_W-1:0] ram_read_addr;
  logic [ WIDTH-1:0] ram_rdata;

  yws_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk           (clk),
      .ram_write     (ram_write),
      .ram_write_addr(ram_write_addr),
      .ram_wdata     (ram_wdata),
      .ram_read      (ram_read),
      .ram_read_addr (ram_read_addr),
      .ram_rdata     (ram_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Model
  // ==========================================================================

  logic [WIDTH-1:0] model_mem      [DEPTH];
  bit               model_written  [DEPTH];
  bit               expected_valid;
  logic [WIDTH-1:0] expected;
  int               compares;
  int               collisions;
  int               hold_compares;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Inputs change at the falling edge. At the rising edge the model reads
  // before it writes, which is the stated outcome of a collision.
  always @(posedge clk) begin
    if (expected_valid) begin
      if (ram_rdata !== expected) begin
        $fatal(1, "read data %h, expected %h", ram_rdata, expected);
      end
      compares++;
      if (!ram_read) hold_compares++;
    end
    if (ram_read) begin
      expected_valid = model_written[ram_read_addr];
      expected       = model_mem[ram_read_addr];
      if (ram_write && (ram_write_addr == ram_read_addr) && expected_valid) collisions++;
    end
    if (ram_write) begin
      model_mem[ram_write_addr]     = ram_wdata;
      model_written[ram_write_addr] = 1'b1;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic drive_idle();
    ram_write      = 1'b0;
    ram_read       = 1'b0;
    ram_write_addr = 'x;
    ram_read_addr  = 'x;
    ram_wdata      = 'x;
  endtask

  // Every address written once, read behind the write
  task automatic fill_all();
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      drive_idle();
      ram_write      = 1'b1;
      ram_write_addr = ADDR_W'(address);
      ram_wdata      = random_word();
      if (address > 0) begin
        ram_read      = 1'b1;
        ram_read_addr = ADDR_W'(address - 1);
      end
    end
  endtask

  // Read and write of one address in the same cycle, back to back
  task automatic collide(int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      drive_idle();
      ram_write      = 1'b1;
      ram_read       = 1'b1;
      ram_write_addr = ADDR_W'($urandom_range(DEPTH - 1));
      ram_read_addr  = ram_write_addr;
      ram_wdata      = random_word();
    end
  endtask

  task automatic run_random(int cycles, int write_percent, int read_percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive_idle();
      if ($urandom_range(99) < write_percent) begin
        ram_write      = 1'b1;
        ram_write_addr = ADDR_W'($urandom_range(DEPTH - 1));
        ram_wdata      = random_word();
      end
      if ($urandom_range(99) < read_percent) begin
        ram_read = 1'b1;
        // One read in four names the address written in the same cycle
        if (ram_write && ($urandom_range(3) == 0)) begin
          ram_read_addr = ram_write_addr;
        end else begin
          ram_read_addr = ADDR_W'($urandom_range(DEPTH - 1));
        end
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    compares       = 0;
    collisions     = 0;
    hold_compares  = 0;
    expected_valid = 1'b0;
    foreach (model_written[address]) model_written[address] = 1'b0;
    drive_idle();
    repeat (2) @(negedge clk);

    fill_all();
    collide(200);
    run_random(CYCLES / 2, 50, 50);
    run_random(CYCLES / 4, 90, 90);
    run_random(CYCLES / 4, 20, 30);
    @(negedge clk);
    drive_idle();
    repeat (4) @(negedge clk);

    if (collisions < 200 || hold_compares < 1000) begin
      $fatal(1, "too few collisions (%0d) or held reads (%0d)", collisions, hold_compares);
    end
`ifdef YWS_ASAP7
    $display("ASAP7 build: %0d compares, %0d collisions, %0d held reads", compares, collisions,
             hold_compares);
`else
    $display("behavioural build: %0d compares, %0d collisions, %0d held reads", compares,
             collisions, hold_compares);
`endif
    $display("TEST PASSED");
    $finish;
  end

endmodule
