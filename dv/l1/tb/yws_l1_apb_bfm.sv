// ============================================================================
// yws_l1_apb_bfm.sv : APB3 host for the L1 control registers
// ============================================================================

module yws_l1_apb_bfm
  import yws_l1_tb_pkg::*;
(
    input  logic        clk,
    output logic        apb_l1_psel_x,
    output logic        apb_l1_penable_x,
    output logic        apb_l1_pwrite_x,
    output logic [11:0] apb_l1_paddr_x,
    output logic [31:0] apb_l1_pwdata_x,
    input  logic [31:0] l1_apb_prdata_x,
    input  logic        l1_apb_pready_x,
    input  logic        l1_apb_pslverr_x
);

  // Edge of the last completed access
  longint access_edge = 0;

  initial begin
    apb_l1_psel_x    = 1'b0;
    apb_l1_penable_x = 1'b0;
    apb_l1_pwrite_x  = 1'b0;
    apb_l1_paddr_x   = '0;
    apb_l1_pwdata_x  = '0;
  end

  // ==========================================================================
  // Transfers
  // ==========================================================================

  // Setup phase may start in reset, the access phase waits for pready
  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          output logic [31:0] read_data, output logic error);
    @(negedge clk);
    apb_l1_psel_x    = 1'b1;
    apb_l1_penable_x = 1'b0;
    apb_l1_pwrite_x  = write;
    apb_l1_paddr_x   = address;
    apb_l1_pwdata_x  = write ? data : '0;

    @(negedge clk);
    apb_l1_penable_x = 1'b1;

    do @(posedge clk); while (l1_apb_pready_x !== 1'b1);
    read_data   = l1_apb_prdata_x;
    error       = l1_apb_pslverr_x;
    access_edge = cycle;

    @(negedge clk);
    apb_l1_psel_x    = 1'b0;
    apb_l1_penable_x = 1'b0;
    apb_l1_pwrite_x  = 1'b0;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output logic error);
    logic [31:0] unused;
    transfer(1'b1, address, data, unused, error);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic error);
    transfer(1'b0, address, '0, data, error);
  endtask

endmodule
