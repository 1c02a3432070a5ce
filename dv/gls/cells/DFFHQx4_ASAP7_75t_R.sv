// ============================================================================
// DFFHQx4_ASAP7_75t_R.sv : flop model for Verilator netlist runs
// ============================================================================

`timescale 1ns / 10ps

// Stands in for the library's table-based model in the Verilator builds
// only. There a sequential table updates its output with a blocking
// assignment, so the next flop of a shift chain can take the new value at
// the same edge and a stage is lost.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
