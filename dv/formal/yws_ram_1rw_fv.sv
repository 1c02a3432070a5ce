// ============================================================================
// yws_ram_1rw_fv.sv : one-word RAM abstraction for proofs
// ============================================================================

// Stands in for the RAM wrapper in proofs only. The word at watch_addr is
// kept, every other read returns a free value, so a proof that passes holds
// for any contents of the unwatched words.
module yws_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_enable,
    input  logic              ram_write,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

  (* anyseq *) logic [WIDTH-1:0] other_rdata;

  // Held from a free initial value. A flop rather than an anyconst wire,
  // because a harness reference to an anyconst wire elaborates as a second,
  // independent constant.
  logic [ADDR_W-1:0] watch_addr;

  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
  end

  logic             watch_hit;
  logic [WIDTH-1:0] watch_q;
  logic [WIDTH-1:0] rdata_q;

  assign watch_hit = ram_addr == watch_addr;

  always_ff @(posedge clk) begin
    if (ram_enable && ram_write && watch_hit) begin
      watch_q <= ram_wdata;
    end
    if (ram_enable && !ram_write) begin
      rdata_q <= watch_hit ? watch_q : other_rdata;
    end
  end

  assign ram_rdata = rdata_q;

endmodule
