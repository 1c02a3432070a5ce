// ============================================================================
// DFFASRHQNx1_ASAP7_75t_R.sv : flop model for Verilator netlist runs
// ============================================================================

`timescale 1ns / 10ps

// Stands in for the library's table-based model in the Verilator builds
// only. There a sequential table updates its output with a blocking
// assignment, so the next flop of a shift chain can take the new value at
// the same edge and a stage is lost. Set wins over reset, as in the library
// table. Reset regains the flop at the next clock edge, not at once, when set
// is released while reset is held, which cannot happen in the netlist because
// synthesis ties set high.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
