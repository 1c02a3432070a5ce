// ============================================================================
// yws_oc_xbar.sv : bank read data to collector operand slots
// ============================================================================

module yws_oc_xbar
  import yws_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_CU    = 8
) (
    input  row_data_t [NUM_BANKS-1:0]                             rf_oc_read_data_c3,
    input  logic      [   NUM_CU-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] unit_bank_x,
    output row_data_t [   NUM_CU-1:0][NUM_SRC-1:0]                xbar_data_c3
);

  if (NUM_BANKS != (1 << $clog2(NUM_BANKS))) begin : g_bad_size
    $error("yws_oc_xbar needs a power-of-two bank count");
  end

  // The slot's bank is fixed from allocation, so the select is a flop. Each
  // slot ORs the selected banks through a tree.
  for (genvar u = 0; u < NUM_CU; u++) begin : g_unit
    for (genvar k = 0; k < NUM_SRC; k++) begin : g_slot
      row_data_t data_tree[2*NUM_BANKS];

      always_comb begin
        data_tree[0] = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          data_tree[NUM_BANKS+b] = unit_bank_x[u][k][b] ? rf_oc_read_data_c3[b] : '0;
        end
        for (int node = NUM_BANKS - 1; node >= 1; node--) begin
          data_tree[node] = data_tree[2*node] | data_tree[2*node+1];
        end
      end

      assign xbar_data_c3[u][k] = data_tree[1];
    end
  end

endmodule
