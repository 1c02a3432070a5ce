// ============================================================================
// yws_ram_1rw_chk.sv : RAM wrapper access checks
// ============================================================================

module yws_ram_1rw_chk #(
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              ram_enable,
    input logic              ram_write,
    input logic [ADDR_W-1:0] ram_addr
);

  // ==========================================================================
  // Control and address
  // ==========================================================================

  a_enable_known :
  assert property (@(posedge clk) !$isunknown(ram_enable))
  else $error("yws_ram_1rw: ram_enable is X");

  a_write_known :
  assert property (@(posedge clk) ram_enable |-> !$isunknown(ram_write))
  else $error("yws_ram_1rw: ram_write is X while enabled");

  a_addr_known :
  assert property (@(posedge clk) ram_enable |-> !$isunknown(ram_addr))
  else $error("yws_ram_1rw: ram_addr is X while enabled");

  a_addr_range :
  assert property (@(posedge clk) ram_enable |-> (int'(ram_addr) < DEPTH))
  else $error("yws_ram_1rw: address %0d beyond depth %0d", ram_addr, DEPTH);

endmodule

bind yws_ram_1rw yws_ram_1rw_chk #(.DEPTH(DEPTH)) u_chk (.*);
