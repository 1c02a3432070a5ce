// ============================================================================
// yws_apb_bfm.sv : APB3 host for the control registers
// ============================================================================

module yws_apb_bfm (
    input  logic          clk,
    input  longint        cycle,
    output logic          psel,
    output logic          penable,
    output logic          pwrite,
    output logic   [11:0] paddr,
    output logic   [31:0] pwdata,
    input  logic   [31:0] prdata,
    input  logic          pready,
    input  logic          pslverr
);

  // Edge of the last completed access
  longint access_edge = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
  end

  // Failures are reported here in the format of the testbench packages,
  // which this model does not import.
  function automatic void fail(string message);
    $display("[%0d] ERROR %s", cycle, message);
    $fatal(1, message);
  endfunction

  // ==========================================================================
  // Transfers
  // ==========================================================================

  // Setup phase may start in reset, the access phase waits for pready
  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write ? data : '0;

    @(negedge clk);
    penable = 1'b1;

    do @(posedge clk); while (pready !== 1'b1);
    read_data   = prdata;
    error       = pslverr;
    access_edge = cycle;

    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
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
