// ============================================================================
// yws_apb_bfm.sv : APB3 host for the control registers
// ============================================================================

module yws_apb_bfm
  import yws_tb_pkg::*;
(
    input  logic        clk,
    output logic        apb_ws_psel_x,
    output logic        apb_ws_penable_x,
    output logic        apb_ws_pwrite_x,
    output logic [11:0] apb_ws_paddr_x,
    output logic [31:0] apb_ws_pwdata_x,
    input  logic [31:0] ws_apb_prdata_x,
    input  logic        ws_apb_pready_x,
    input  logic        ws_apb_pslverr_x
);

  // Edge of the last completed access
  longint access_edge;

  initial begin
    apb_ws_psel_x    = 1'b0;
    apb_ws_penable_x = 1'b0;
    apb_ws_pwrite_x  = 1'b0;
    apb_ws_paddr_x   = '0;
    apb_ws_pwdata_x  = '0;
  end

  // ==========================================================================
  // Transfers
  // ==========================================================================

  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          output logic [31:0] read_data, output logic error);
    @(negedge clk);
    apb_ws_psel_x    = 1'b1;
    apb_ws_penable_x = 1'b0;
    apb_ws_pwrite_x  = write;
    apb_ws_paddr_x   = address;
    apb_ws_pwdata_x  = write ? data : '0;

    @(negedge clk);
    apb_ws_penable_x = 1'b1;

    do @(posedge clk); while (ws_apb_pready_x !== 1'b1);
    read_data   = ws_apb_prdata_x;
    error       = ws_apb_pslverr_x;
    access_edge = cycle;

    @(negedge clk);
    apb_ws_psel_x    = 1'b0;
    apb_ws_penable_x = 1'b0;
    apb_ws_pwrite_x  = 1'b0;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output logic error);
    logic [31:0] unused;
    transfer(1'b1, address, data, unused, error);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic error);
    transfer(1'b0, address, '0, data, error);
  endtask

  // Access that must complete without PSLVERR
  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    logic error;
    write(address, data, error);
    if (error !== 1'b0) fail($sformatf("APB write %03h returned PSLVERR", address));
  endtask

  task automatic read_ok(input logic [11:0] address, output logic [31:0] data);
    logic error;
    read(address, data, error);
    if (error !== 1'b0) fail($sformatf("APB read %03h returned PSLVERR", address));
    if ($isunknown(data)) fail($sformatf("APB read %03h returned unknown bits %h", address, data));
  endtask

  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] data;
    read_ok(address, data);
    if (data !== expected) begin
      fail($sformatf("APB read %03h returned %h, expected %h", address, data, expected));
    end
  endtask

endmodule
