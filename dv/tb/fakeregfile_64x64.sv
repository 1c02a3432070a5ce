// ============================================================================
// fakeregfile_64x64.sv : behavioural model of the ASAP7 64x64 register file
// ============================================================================

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int WORDS = 64;

  logic [63:0] mem_q[WORDS];

  // ==========================================================================
  // Write port
  // ==========================================================================

  // A mask bit high writes its data bit
  always_ff @(posedge wclk) begin
    // Reduction XOR rather than $isunknown, which Icarus gets wrong on ports
    if ((^wen_in) === 1'bx) begin
      for (int word = 0; word < WORDS; word++) begin
        mem_q[word] <= 'x;
      end
    end else if (wen_in) begin
      if ((^waddr_in) === 1'bx) begin
        for (int word = 0; word < WORDS; word++) begin
          mem_q[word] <= 'x;
        end
      end else begin
        mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  // rdata_out changes only on a read and holds through idle cycles, which
  // yws_ram_1r1w relies on. A read of the word written at the same edge
  // returns the old word.
  always_ff @(posedge rclk) begin
    if ((^ren_in) === 1'bx) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      if ((^raddr_in) === 1'bx) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem_q[raddr_in];
      end
    end
  end

endmodule
