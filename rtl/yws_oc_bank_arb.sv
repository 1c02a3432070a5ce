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

    // Register-file reads, registered in the banks
    output logic [NUM_BANKS-1:0] oc_rf_read_valid_c1,
    output row_t [NUM_BANKS-1:0] oc_rf_read_row_c1,

    // Granted sources and unserved banks
    output logic [   NUM_CU-1:0][NUM_SRC-1:0] arb_grant_c1,
    output logic [NUM_BANKS-1:0]              arb_conflict_c1
);

  // A source's bank vector holds one bit, as allocation decodes it. A unit
  // with any pending source on a bank therefore offers that bank its lowest
  // such source, and the age arbitration starts from the pending bits without
  // waiting for the choice of source, which is made beside it.

  // ==========================================================================
  // Lowest source per unit and bank
  // ==========================================================================

  logic [NUM_CU-1:0][   NUM_SRC-1:0] first_x;
  row_t [NUM_CU-1:0][ NUM_BANKS-1:0] first_row_x;
  logic [NUM_BANKS-1:0]              behind_x;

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

  always_comb begin
    behind_x = '0;
    for (int u = 0; u < NUM_CU; u++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        first_row_x[u][b] = '0;
        for (int k = 0; k < NUM_SRC; k++) begin
          first_row_x[u][b] |= (first_x[u][k] & unit_bank_x[u][k][b]) ? unit_row_x[u][k] : '0;
          behind_x[b] |= unit_pending_c1[u][k] & ~first_x[u][k] & unit_bank_x[u][k][b];
        end
      end
    end
  end

  // ==========================================================================
  // Oldest unit per bank
  // ==========================================================================

  // Each unit checks every older requester in parallel through the age
  // matrix, so the win is one AND-OR deep over the units.
  logic [NUM_BANKS-1:0][NUM_CU-1:0] unit_pending_x;
  logic [NUM_BANKS-1:0][NUM_CU-1:0] unit_request_x;
  logic [NUM_BANKS-1:0][NUM_CU-1:0] unit_win_x;
  logic [   NUM_CU-1:0][NUM_BANKS-1:0] win_by_unit_x;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int u = 0; u < NUM_CU; u++) begin
        logic [NUM_SRC-1:0] on_bank;
        for (int k = 0; k < NUM_SRC; k++) begin
          on_bank[k] = unit_pending_c1[u][k] & unit_bank_x[u][k][b];
        end
        unit_pending_x[b][u] = |on_bank;
        unit_request_x[b][u] = unit_pending_x[b][u] & ~wb_oc_urgent_c1[b];
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int u = 0; u < NUM_CU; u++) begin
        unit_win_x[b][u]    = unit_request_x[b][u] & ~|(unit_request_x[b] & age_older_x[u]);
        win_by_unit_x[u][b] = unit_win_x[b][u];
      end
    end
  end

  // ==========================================================================
  // Grants
  // ==========================================================================

  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        arb_grant_c1[u][k] = first_x[u][k] & (|(unit_bank_x[u][k] & win_by_unit_x[u]));
      end
    end
  end

  // ==========================================================================
  // Read row and unserved requests per bank
  // ==========================================================================

  // A bank leaves a source unserved when a unit loses it or holds a second
  // source on it behind the first.
  row_t [NUM_BANKS-1:0] read_row_c1;
  logic [NUM_BANKS-1:0] read_valid_c1;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_row_c1[b]     = '0;
      arb_conflict_c1[b] = behind_x[b];
      for (int u = 0; u < NUM_CU; u++) begin
        read_row_c1[b]     |= unit_win_x[b][u] ? first_row_x[u][b] : '0;
        arb_conflict_c1[b] |= unit_pending_x[b][u] & ~unit_win_x[b][u];
      end
      read_valid_c1[b] = |unit_request_x[b];
    end
  end

  assign oc_wb_read_grant_c1 = read_valid_c1;
  assign oc_rf_read_valid_c1 = read_valid_c1;
  assign oc_rf_read_row_c1   = read_row_c1;

endmodule
