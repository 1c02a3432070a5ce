// ============================================================================
// yws_oc_xbar.sv : bank read data to collector operand slots
// ============================================================================

module yws_oc_xbar
  import yws_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_CU    = 8
) (
    input  row_data_t [NUM_BANKS-1:0]                             rf_oc_read_data_c2,
    input  logic      [   NUM_CU-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] unit_bank_x,
    output row_data_t [   NUM_CU-1:0][NUM_SRC-1:0]                xbar_data_c2
);

  // The slot's bank is fixed from allocation, so the select is a flop
  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        xbar_data_c2[u][k] = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (unit_bank_x[u][k][b]) begin
            xbar_data_c2[u][k] = xbar_data_c2[u][k] | rf_oc_read_data_c2[b];
          end
        end
      end
    end
  end

endmodule
