// ============================================================================
// yws_oc_bank_arb.sv : per-bank operand read arbiter
// ============================================================================

module yws_oc_bank_arb
  import yws_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int NUM_CU    = 8
) (
    // Pending reads
    input logic [NUM_CU-1:0][NUM_SRC-1:0]                unit_pending_c1,
    input logic [NUM_CU-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] unit_bank_x,
    input row_t [NUM_CU-1:0][NUM_SRC-1:0]                unit_row_x,
    input logic [NUM_CU-1:0][ NUM_CU-1:0]                age_older_x,

    // Bank sharing with writeback
    input  logic [NUM_BANKS-1:0] wb_oc_urgent_c1,
    output logic [NUM_BANKS-1:0] oc_wb_read_grant_c1,

    // Register-file reads
    output logic [NUM_BANKS-1:0] oc_rf_read_valid_c1,
    output row_t [NUM_BANKS-1:0] oc_rf_read_row_c1,

    // Granted sources and unserved banks
    output logic [   NUM_CU-1:0][NUM_SRC-1:0] arb_grant_c1,
    output logic [NUM_BANKS-1:0]              arb_conflict_c1
);

  // ==========================================================================
  // Lowest source per unit and bank
  // ==========================================================================

  // first_x marks a pending source with no lower pending source of the same
  // unit on its bank, so each unit offers at most one source per bank.
  logic [NUM_CU-1:0][NUM_SRC-1:0] first_x;
  logic [NUM_BANKS-1:0][NUM_CU-1:0] unit_request_x;
  logic [NUM_BANKS-1:0][NUM_CU-1:0] unit_win_x;

  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        logic shadowed;
        shadowed = 1'b0;
        for (int j = 0; j < k; j++) begin
          shadowed = shadowed | (unit_pending_c1[u][j] & (|(unit_bank_x[u][j] & unit_bank_x[u][k])));
        end
        first_x[u][k] = unit_pending_c1[u][k] & ~shadowed;
      end
    end
  end

  // ==========================================================================
  // Oldest unit per bank
  // ==========================================================================

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int u = 0; u < NUM_CU; u++) begin
        logic request;
        request = 1'b0;
        for (int k = 0; k < NUM_SRC; k++) begin
          request = request | (first_x[u][k] & unit_bank_x[u][k][b]);
        end
        unit_request_x[b][u] = request & ~wb_oc_urgent_c1[b];
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int u = 0; u < NUM_CU; u++) begin
        unit_win_x[b][u] = unit_request_x[b][u] & ~|(unit_request_x[b] & age_older_x[u]);
      end
    end
  end

  // ==========================================================================
  // Grants and read address
  // ==========================================================================

  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        logic win;
        win = 1'b0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          win = win | (unit_bank_x[u][k][b] & unit_win_x[b][u]);
        end
        arb_grant_c1[u][k] = first_x[u][k] & win;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      oc_rf_read_valid_c1[b] = |unit_request_x[b];
      oc_rf_read_row_c1[b]   = '0;
      arb_conflict_c1[b]     = 1'b0;
      for (int u = 0; u < NUM_CU; u++) begin
        for (int k = 0; k < NUM_SRC; k++) begin
          oc_rf_read_row_c1[b] = oc_rf_read_row_c1[b]
                               | (unit_row_x[u][k] & {ROW_W{arb_grant_c1[u][k] & unit_bank_x[u][k][b]}});
          arb_conflict_c1[b]   = arb_conflict_c1[b]
                               | (unit_pending_c1[u][k] & unit_bank_x[u][k][b] & ~arb_grant_c1[u][k]);
        end
      end
    end
  end

  assign oc_wb_read_grant_c1 = oc_rf_read_valid_c1;

endmodule
