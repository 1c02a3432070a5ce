// ============================================================================
// yws_ram_1r1w_chk.sv : one-read one-write RAM wrapper checks
// ============================================================================

module yws_ram_1r1w_chk #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              ram_write,
    input logic [ADDR_W-1:0] ram_write_addr,
    input logic [ WIDTH-1:0] ram_wdata,
    input logic              ram_read,
    input logic [ADDR_W-1:0] ram_read_addr,
    input logic [ WIDTH-1:0] ram_rdata
);

  // ==========================================================================
  // Control and address
  // ==========================================================================

  a_write_known :
  assert property (@(posedge clk) !$isunknown(ram_write))
  else $error("yws_ram_1r1w: ram_write is X");

  a_read_known :
  assert property (@(posedge clk) !$isunknown(ram_read))
  else $error("yws_ram_1r1w: ram_read is X");

  a_write_addr_known :
  assert property (@(posedge clk) ram_write |-> !$isunknown(ram_write_addr))
  else $error("yws_ram_1r1w: write address is X while writing");

  a_read_addr_known :
  assert property (@(posedge clk) ram_read |-> !$isunknown(ram_read_addr))
  else $error("yws_ram_1r1w: read address is X while reading");

  a_write_addr_range :
  assert property (@(posedge clk) ram_write |-> (int'(ram_write_addr) < DEPTH))
  else $error("yws_ram_1r1w: write address %0d beyond depth %0d", ram_write_addr, DEPTH);

  a_read_addr_range :
  assert property (@(posedge clk) ram_read |-> (int'(ram_read_addr) < DEPTH))
  else $error("yws_ram_1r1w: read address %0d beyond depth %0d", ram_read_addr, DEPTH);

  // ==========================================================================
  // Read data against a shadow copy
  // ==========================================================================

  // The shadow is updated at the same edge as the array, so a read sees the
  // word before a write of the same cycle. Words never written are not
  // compared, since the array has no reset.
  logic [WIDTH-1:0] shadow_q                [DEPTH];
  logic [WIDTH-1:0] expected_q;
  // The wrapper has no reset, so these start from their declared values
  /* verilator lint_off PROCASSINIT */
  bit   [DEPTH-1:0] written_q = '0;
  bit               expected_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (ram_write && (int'(ram_write_addr) < DEPTH)) begin
      shadow_q[ram_write_addr]  <= ram_wdata;
      written_q[ram_write_addr] <= 1'b1;
    end
    if (ram_read && (int'(ram_read_addr) < DEPTH)) begin
      expected_valid_q <= written_q[ram_read_addr];
      expected_q       <= shadow_q[ram_read_addr];
    end
  end

  a_read_data :
  assert property (@(posedge clk) expected_valid_q |-> (ram_rdata == expected_q))
  else $error("yws_ram_1r1w: read data %h, expected %h", ram_rdata, expected_q);

endmodule

bind yws_ram_1r1w yws_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (.*);
