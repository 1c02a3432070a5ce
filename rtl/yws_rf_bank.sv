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
    input logic rst_n,

    // Read request, data two cycles later
    input  logic                       oc_rf_read_valid_c1,
    input  logic      [ROW_ADDR_W-1:0] oc_rf_read_row_c1,
    output row_data_t                  rf_oc_read_data_c3,

    // Write request with lane enables
    input logic                       wb_rf_write_valid_c1,
    input logic      [ROW_ADDR_W-1:0] wb_rf_write_row_c1,
    input mask_t                      wb_rf_write_mask_c1,
    input row_data_t                  wb_rf_write_data_c1
);

  // ==========================================================================
  // Request registers
  // ==========================================================================

  // The bank owns the flops in front of its RAM pins, so no port of the bank
  // reaches a macro pin in the cycle it arrives.
  logic                  read_valid_q;
  logic [ROW_ADDR_W-1:0] read_row_q;
  logic                  write_valid_q;
  logic [ROW_ADDR_W-1:0] write_row_q;
  mask_t                 write_mask_q;
  row_data_t             write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      read_valid_q  <= oc_rf_read_valid_c1;
      write_valid_q <= wb_rf_write_valid_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (oc_rf_read_valid_c1) begin
      read_row_q <= oc_rf_read_row_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_rf_write_valid_c1) begin
      write_row_q  <= wb_rf_write_row_c1;
      write_mask_q <= wb_rf_write_mask_c1;
      write_data_q <= wb_rf_write_data_c1;
    end
  end

  // ==========================================================================
  // Lane slices, C2
  // ==========================================================================

  // Only this two-way mux sits between the request flops and the address
  // pins. A write and a read in one cycle are never issued. If both arrive
  // the write takes the port and the read returns stale data.
  logic [ROW_ADDR_W-1:0] row_x;

  assign row_x = write_valid_q ? write_row_q : read_row_q;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic enable_x;

    assign enable_x = read_valid_q | (write_valid_q & write_mask_q[lane]);

    yws_ram_1rw #(
        .DEPTH(BANK_ROWS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk       (clk),
        .ram_enable(enable_x),
        .ram_write (write_valid_q),
        .ram_addr  (row_x),
        .ram_wdata (write_data_q[lane]),
        .ram_rdata (rf_oc_read_data_c3[lane])
    );
  end

endmodule
