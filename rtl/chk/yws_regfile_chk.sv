// ============================================================================
// yws_regfile_chk.sv : register file bank port assertions
// ============================================================================

module yws_regfile_chk
  import yws_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512
) (
    input logic                 clk,
    input logic [NUM_BANKS-1:0] oc_rf_read_valid_c2,
    input row_t [NUM_BANKS-1:0] oc_rf_read_row_c2,
    input logic [NUM_BANKS-1:0] wb_rf_write_valid_c2,
    input row_t [NUM_BANKS-1:0] wb_rf_write_row_c2
);

  localparam int unsigned ROW_LIMIT = unsigned'(BANK_ROWS);

  // ==========================================================================
  // One access per bank
  // ==========================================================================

  // The register file has no reset, and its requesters start from unknown
  // state until the first clock edge applies their reset. The checks start
  // after that edge, from a flag with an initial value.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    armed_q <= 1'b1;
  end

  // Both requests reach the pins from flops, so one access per bank port
  // per cycle, writes counted, is checked on the registered requests.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_read_or_write :
    assert property (@(posedge clk) disable iff (!armed_q)
      !(oc_rf_read_valid_c2[b] && wb_rf_write_valid_c2[b]))
    else $error("regfile: read and write on bank %0d in one cycle, the read is lost", b);

    a_read_row_range :
    assert property (@(posedge clk) disable iff (!armed_q)
      oc_rf_read_valid_c2[b] |-> 32'(oc_rf_read_row_c2[b]) < ROW_LIMIT)
    else $error("regfile: read of row %0d past the bank on bank %0d", oc_rf_read_row_c2[b], b);

    a_write_row_range :
    assert property (@(posedge clk) disable iff (!armed_q)
      wb_rf_write_valid_c2[b] |-> 32'(wb_rf_write_row_c2[b]) < ROW_LIMIT)
    else $error("regfile: write of row %0d past the bank on bank %0d", wb_rf_write_row_c2[b], b);
  end

endmodule

bind yws_regfile yws_regfile_chk #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_ROWS(BANK_ROWS)
) u_chk (.*);
