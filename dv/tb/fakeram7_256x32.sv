// ============================================================================
// fakeram7_256x32.sv : behavioural model of the ASAP7 256x32 macro
// ============================================================================

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int WORDS = 256;

  logic [31:0] mem_q[WORDS];

  // ==========================================================================
  // Access
  // ==========================================================================

  // rd_out changes only on a read. It holds through writes and idle cycles,
  // which yws_ram_1rw relies on for its read data hold.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      // Reduction XOR rather than $isunknown, which Icarus gets wrong on ports
      if ((^{we_in, addr_in}) === 1'bx) begin
        for (int word = 0; word < WORDS; word++) begin
          mem_q[word] <= 'x;
        end
        rd_out <= 'x;
      end else if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
