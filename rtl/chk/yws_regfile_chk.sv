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
    input logic                 rst_n,
    input logic [NUM_BANKS-1:0] oc_rf_read_valid_c1,
    input row_t [NUM_BANKS-1:0] oc_rf_read_row_c1,
    input logic [NUM_BANKS-1:0] wb_rf_write_valid_c1,
    input row_t [NUM_BANKS-1:0] wb_rf_write_row_c1
);

  localparam int unsigned ROW_LIMIT = unsigned'(BANK_ROWS);

  // ==========================================================================
  // One access per bank
  // ==========================================================================

  // Every bank registers both requests and drives its RAM pins from those
  // flops in the next cycle, so one access per bank port per cycle, writes
  // counted, is checked on the requests as they arrive.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_read_or_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(oc_rf_read_valid_c1[b] && wb_rf_write_valid_c1[b]))
    else $error("regfile: read and write on bank %0d in one cycle, the read is lost", b);

    a_read_row_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      oc_rf_read_valid_c1[b] |-> 32'(oc_rf_read_row_c1[b]) < ROW_LIMIT)
    else $error("regfile: read of row %0d past the bank on bank %0d", oc_rf_read_row_c1[b], b);

    a_write_row_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_rf_write_valid_c1[b] |-> 32'(wb_rf_write_row_c1[b]) < ROW_LIMIT)
    else $error("regfile: write of row %0d past the bank on bank %0d", wb_rf_write_row_c1[b], b);
  end

endmodule

bind yws_regfile yws_regfile_chk #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_ROWS(BANK_ROWS)
) u_chk (.*);
