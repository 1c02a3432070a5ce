// ============================================================================
// yws_rf_bank.sv : one register bank of lane-sliced RAMs
// ============================================================================

module yws_rf_bank
  import yws_pkg::*;
#(
    parameter  int BANK_ROWS  = 512,
    localparam int ROW_ADDR_W = $clog2(BANK_ROWS)
) (
    input logic clk,

    // Read, data in the next cycle
    input  logic                       oc_rf_read_valid_c1,
    input  logic      [ROW_ADDR_W-1:0] oc_rf_read_row_c1,
    output row_data_t                  rf_oc_read_data_c2,

    // Write with lane enables
    input logic                       wb_rf_write_valid_w,
    input logic      [ROW_ADDR_W-1:0] wb_rf_write_row_w,
    input mask_t                      wb_rf_write_mask_w,
    input row_data_t                  wb_rf_write_data_w
);

  // A write and a read in one cycle are never issued. If both arrive the
  // write takes the port and the read returns stale data.
  logic [ROW_ADDR_W-1:0] row_x;

  assign row_x = wb_rf_write_valid_w ? wb_rf_write_row_w : oc_rf_read_row_c1;

  // ==========================================================================
  // Lane slices
  // ==========================================================================

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic enable_x;

    assign enable_x = oc_rf_read_valid_c1 | (wb_rf_write_valid_w & wb_rf_write_mask_w[lane]);

    yws_ram_1rw #(
        .DEPTH(BANK_ROWS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk       (clk),
        .ram_enable(enable_x),
        .ram_write (wb_rf_write_valid_w),
        .ram_addr  (row_x),
        .ram_wdata (wb_rf_write_data_w[lane]),
        .ram_rdata (rf_oc_read_data_c2[lane])
    );
  end

endmodule
