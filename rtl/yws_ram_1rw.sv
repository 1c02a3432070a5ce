// ============================================================================
// yws_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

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

`ifdef YWS_ASAP7

  // ==========================================================================
  // ASAP7 macro tiling
  // ==========================================================================

  localparam int TILE_DEPTH = 256;
  localparam int TILE_WIDTH = 32;
  localparam int TILE_ADDR_W = 8;
  localparam int TILE_ROWS = DEPTH / TILE_DEPTH;
  localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PAD_WIDTH = TILE_COLS * TILE_WIDTH;

  if (DEPTH % TILE_DEPTH != 0) begin : g_depth_check
    $error("yws_ram_1rw: DEPTH %0d is not a multiple of %0d", DEPTH, TILE_DEPTH);
  end

  logic [PAD_WIDTH-1:0]                wdata_pad;
  logic [TILE_ROWS-1:0][PAD_WIDTH-1:0] tile_rdata;
  logic [TILE_ROWS-1:0]                row_select;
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

    logic             read_en;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;

    assign read_en = ram_enable && !ram_write;

    assign row = ram_addr[ADDR_W-1:TILE_ADDR_W];

    // The row of the last read steers the output mux until the next read,
    // because the macro outputs hold their data between reads.
    always_ff @(posedge clk) begin
      if (read_en) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_select
      assign row_select[r] = (int'(row) == r);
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
    assign row_select = 1'b1;
    assign rdata_pad  = tile_rdata[0];
  end

  // Macro array
  for (genvar r = 0; r < TILE_ROWS; r++) begin : g_tile_row
    for (genvar c = 0; c < TILE_COLS; c++) begin : g_tile_col
      fakeram7_256x32 u_macro (
          .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
          .addr_in(ram_addr[TILE_ADDR_W-1:0]),
          .we_in  (ram_write),
          .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
          .clk    (clk),
          .ce_in  (ram_enable && row_select[r])
      );
    end
  end

  assign ram_rdata = rdata_pad[WIDTH-1:0];

`else

  // ==========================================================================
  // Behavioural array
  // ==========================================================================

  // Contents are left undefined at power-up, as in the macro.
  logic             read_en;
  logic             write_en;
  logic [WIDTH-1:0] mem_q    [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  assign read_en  = ram_enable && !ram_write;
  assign write_en = ram_enable && ram_write;

  always_ff @(posedge clk) begin
    if (write_en) begin
      mem_q[ram_addr] <= ram_wdata;
    end
    if (read_en) begin
      rdata_q <= mem_q[ram_addr];
    end
  end

  assign ram_rdata = rdata_q;

`endif

endmodule
