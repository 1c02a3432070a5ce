// ============================================================================
// yws_regfile.sv : banked register file of lane-sliced RAMs
// ============================================================================

module yws_regfile
  import yws_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512
) (
    input logic clk,

    // Reads, registered requests in C2, data in C3
    input  logic      [NUM_BANKS-1:0] oc_rf_read_valid_c2,
    input  row_t      [NUM_BANKS-1:0] oc_rf_read_row_c2,
    output row_data_t [NUM_BANKS-1:0] rf_oc_read_data_c3,

    // Writes, registered requests in C2
    input logic      [NUM_BANKS-1:0] wb_rf_write_valid_c2,
    input row_t      [NUM_BANKS-1:0] wb_rf_write_row_c2,
    input mask_t     [NUM_BANKS-1:0] wb_rf_write_mask_c2,
    input row_data_t [NUM_BANKS-1:0] wb_rf_write_data_c2
);

  localparam int ROW_ADDR_W = $clog2(BANK_ROWS);

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Row bits above the bank depth are zero from both sources
  /* verilator lint_off UNUSEDSIGNAL */
  row_t [NUM_BANKS-1:0] read_row_x;
  row_t [NUM_BANKS-1:0] write_row_x;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_row_x  = oc_rf_read_row_c2;
  assign write_row_x = wb_rf_write_row_c2;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    yws_rf_bank #(
        .BANK_ROWS(BANK_ROWS)
    ) u_bank (
        .clk                 (clk),
        .oc_rf_read_valid_c2 (oc_rf_read_valid_c2[b]),
        .oc_rf_read_row_c2   (read_row_x[b][ROW_ADDR_W-1:0]),
        .rf_oc_read_data_c3  (rf_oc_read_data_c3[b]),
        .wb_rf_write_valid_c2(wb_rf_write_valid_c2[b]),
        .wb_rf_write_row_c2  (write_row_x[b][ROW_ADDR_W-1:0]),
        .wb_rf_write_mask_c2 (wb_rf_write_mask_c2[b]),
        .wb_rf_write_data_c2 (wb_rf_write_data_c2[b])
    );
  end

endmodule
