// ============================================================================
// yws_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module yws_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,

    // Write port
    input logic              ram_write,
    input logic [ADDR_W-1:0] ram_write_addr,
    input logic [ WIDTH-1:0] ram_wdata,

    // Read port, data in the next cycle
    input  logic              ram_read,
    input  logic [ADDR_W-1:0] ram_read_addr,
    output logic [ WIDTH-1:0] ram_rdata
);

  // A read and a write of one address in one cycle return the old word. The
  // read data holds from the cycle after a read until the next read.

`ifdef YWS_ASAP7

  // ==========================================================================
  // ASAP7 macro tiling
  // ==========================================================================

  localparam int TILE_DEPTH = 64;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 6;
  localparam int TILE_ROWS = DEPTH / TILE_DEPTH;
  localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PAD_WIDTH = TILE_COLS * TILE_WIDTH;

  if (DEPTH % TILE_DEPTH != 0) begin : g_depth_check
    $error("yws_ram_1r1w: DEPTH %0d is not a multiple of %0d", DEPTH, TILE_DEPTH);
  end

  logic [PAD_WIDTH-1:0]                wdata_pad;
  logic [TILE_ROWS-1:0][PAD_WIDTH-1:0] tile_rdata;
  logic [TILE_ROWS-1:0]                read_select;
  logic [TILE_ROWS-1:0]                write_select;
  // Padding bits of the last column are read but never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_WIDTH-1:0]                rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    wdata_pad            = '0;
    wdata_pad[WIDTH-1:0] = ram_wdata;
  end

  // Depth select and read mux
  if (TILE_ROWS > 1) begin : g_rows
    localparam int ROW_W = ADDR_W - TILE_ADDR_W;

    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_q;

    assign read_row  = ram_read_addr[ADDR_W-1:TILE_ADDR_W];
    assign write_row = ram_write_addr[ADDR_W-1:TILE_ADDR_W];

    // The row of the last read steers the output mux until the next read,
    // because the macro outputs hold their data between reads.
    always_ff @(posedge clk) begin
      if (ram_read) begin
        read_row_q <= read_row;
      end
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_select
      assign read_select[r]  = (int'(read_row) == r);
      assign write_select[r] = (int'(write_row) == r);
    end

    always_comb begin
      rdata_pad = '0;
      for (int r = 0; r < TILE_ROWS; r++) begin
        if (int'(read_row_q) == r) begin
          rdata_pad = tile_rdata[r];
        end
      end
    end
  end else begin : g_single_row
    assign read_select  = 1'b1;
    assign write_select = 1'b1;
    assign rdata_pad    = tile_rdata[0];
  end

  // Macro array. Every bit of a written word is written, so the bit mask is
  // tied high.
  for (genvar r = 0; r < TILE_ROWS; r++) begin : g_tile_row
    for (genvar c = 0; c < TILE_COLS; c++) begin : g_tile_col
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (ram_read && read_select[r]),
          .raddr_in (ram_read_addr[TILE_ADDR_W-1:0]),
          .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
          .wclk     (clk),
          .wen_in   (ram_write && write_select[r]),
          .waddr_in (ram_write_addr[TILE_ADDR_W-1:0]),
          .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ({TILE_WIDTH{1'b1}})
      );
    end
  end

  assign ram_rdata = rdata_pad[WIDTH-1:0];

`else

  // ==========================================================================
  // Behavioural array
  // ==========================================================================

  // Contents are left undefined at power-up, as in the macro.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (ram_write) begin
      mem_q[ram_write_addr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      rdata_q <= mem_q[ram_read_addr];
    end
  end

  assign ram_rdata = rdata_q;

`endif

endmodule
