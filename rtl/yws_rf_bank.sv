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

    // Registered read, data in the next cycle
    input  logic                       oc_rf_read_valid_c2,
    input  logic      [ROW_ADDR_W-1:0] oc_rf_read_row_c2,
    output row_data_t                  rf_oc_read_data_c3,

    // Registered write with lane enables
    input logic                       wb_rf_write_valid_c2,
    input logic      [ROW_ADDR_W-1:0] wb_rf_write_row_c2,
    input mask_t                      wb_rf_write_mask_c2,
    input row_data_t                  wb_rf_write_data_c2
);

  // Both requests come from flops, so only this two-way mux sits in front of
  // the address pins. A write and a read in one cycle are never issued. If
  // both arrive the write takes the port and the read returns stale data.
  logic [ROW_ADDR_W-1:0] row_x;

  assign row_x = wb_rf_write_valid_c2 ? wb_rf_write_row_c2 : oc_rf_read_row_c2;

  // ==========================================================================
  // Lane slices
  // ==========================================================================

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic enable_x;

    assign enable_x = oc_rf_read_valid_c2 | (wb_rf_write_valid_c2 & wb_rf_write_mask_c2[lane]);

    yws_ram_1rw #(
        .DEPTH(BANK_ROWS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk       (clk),
        .ram_enable(enable_x),
        .ram_write (wb_rf_write_valid_c2),
        .ram_addr  (row_x),
        .ram_wdata (wb_rf_write_data_c2[lane]),
        .ram_rdata (rf_oc_read_data_c3[lane])
    );
  end

endmodule
