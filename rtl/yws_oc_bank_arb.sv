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

  localparam int NUM_SLOTS = NUM_CU * NUM_SRC;

  if (NUM_CU != (1 << $clog2(NUM_CU))) begin : g_bad_size
    $error("yws_oc_bank_arb needs a power-of-two unit count");
  end

  // ==========================================================================
  // Lowest source per unit and bank
  // ==========================================================================

  // first_x marks a pending source with no lower pending source of the same
  // unit on its bank, so each unit offers at most one source per bank.
  logic [   NUM_CU-1:0][NUM_SRC-1:0] first_x;
  logic [NUM_BANKS-1:0][ NUM_CU-1:0] unit_request_x;
  logic [NUM_BANKS-1:0][ NUM_CU-1:0] unit_win_x;
  logic [   NUM_CU-1:0][NUM_BANKS-1:0] win_by_unit_x;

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

  // Each unit checks every older requester in parallel through the age
  // matrix, so the win is one AND-OR deep over the units.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int u = 0; u < NUM_CU; u++) begin
        logic [NUM_SRC-1:0] on_bank;
        for (int k = 0; k < NUM_SRC; k++) begin
          on_bank[k] = first_x[u][k] & unit_bank_x[u][k][b];
        end
        unit_request_x[b][u] = (|on_bank) & ~wb_oc_urgent_c1[b];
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

  // The winning unit's row is picked by an OR tree over the units, and the
  // unserved sources are reduced over all operand slots at once.
  row_t [NUM_BANKS-1:0] read_row_c1;
  logic [NUM_BANKS-1:0] read_valid_c1;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    row_t                 row_tree[2*NUM_CU];
    logic [NUM_SLOTS-1:0] waiting;

    always_comb begin
      row_tree[0] = '0;
      for (int u = 0; u < NUM_CU; u++) begin
        row_t unit_row;
        unit_row = '0;
        for (int k = 0; k < NUM_SRC; k++) begin
          unit_row |= (arb_grant_c1[u][k] & unit_bank_x[u][k][b]) ? unit_row_x[u][k] : '0;
        end
        row_tree[NUM_CU+u] = unit_row;
      end
      for (int node = NUM_CU - 1; node >= 1; node--) begin
        row_tree[node] = row_tree[2*node] | row_tree[2*node+1];
      end
    end

    always_comb begin
      for (int u = 0; u < NUM_CU; u++) begin
        for (int k = 0; k < NUM_SRC; k++) begin
          waiting[u*NUM_SRC+k] = unit_pending_c1[u][k] & unit_bank_x[u][k][b] & ~arb_grant_c1[u][k];
        end
      end
    end

    assign read_valid_c1[b]   = |unit_request_x[b];
    assign read_row_c1[b]     = row_tree[1];
    assign arb_conflict_c1[b] = |waiting;
  end

  assign oc_wb_read_grant_c1 = read_valid_c1;
  assign oc_rf_read_valid_c1 = read_valid_c1;
  assign oc_rf_read_row_c1   = read_row_c1;

endmodule
