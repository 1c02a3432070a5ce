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
    input logic rst_n,

    // Reads, requests in C1 registered in the banks, data in C3
    input  logic      [NUM_BANKS-1:0] oc_rf_read_valid_c1,
    input  row_t      [NUM_BANKS-1:0] oc_rf_read_row_c1,
    output row_data_t [NUM_BANKS-1:0] rf_oc_read_data_c3,

    // Writes, requests in C1 registered in the banks
    input logic      [NUM_BANKS-1:0] wb_rf_write_valid_c1,
    input row_t      [NUM_BANKS-1:0] wb_rf_write_row_c1,
    input mask_t     [NUM_BANKS-1:0] wb_rf_write_mask_c1,
    input row_data_t [NUM_BANKS-1:0] wb_rf_write_data_c1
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

  assign read_row_x  = oc_rf_read_row_c1;
  assign write_row_x = wb_rf_write_row_c1;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    yws_rf_bank #(
        .BANK_ROWS(BANK_ROWS)
    ) u_bank (
        .clk                 (clk),
        .rst_n               (rst_n),
        .oc_rf_read_valid_c1 (oc_rf_read_valid_c1[b]),
        .oc_rf_read_row_c1   (read_row_x[b][ROW_ADDR_W-1:0]),
        .rf_oc_read_data_c3  (rf_oc_read_data_c3[b]),
        .wb_rf_write_valid_c1(wb_rf_write_valid_c1[b]),
        .wb_rf_write_row_c1  (write_row_x[b][ROW_ADDR_W-1:0]),
        .wb_rf_write_mask_c1 (wb_rf_write_mask_c1[b]),
        .wb_rf_write_data_c1 (wb_rf_write_data_c1[b])
    );
  end

endmodule
