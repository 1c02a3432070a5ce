// ============================================================================
// yws_age_matrix.sv : allocation-order matrix with oldest-first select
// ============================================================================

module yws_age_matrix #(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,

    // Entries made youngest this cycle
    input logic [N-1:0] age_alloc_x,

    // Oldest requesting entry
    input  logic [N-1:0] age_request_x,
    output logic [N-1:0] age_grant_x,

    // older[i][j] is set when entry j is older than entry i
    output logic [N-1:0][N-1:0] age_older_x
);

  logic [N-1:0][N-1:0] older_q;

  // ==========================================================================
  // Matrix update
  // ==========================================================================

  // An allocated row is set to every entry not allocated in the same cycle.
  // Among entries allocated together the lower index counts as older.
  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = 0; j < N; j++) begin : g_col
      if (i == j) begin : g_diag
        assign older_q[i][j] = 1'b0;
      end else if (j < i) begin : g_lower
        logic older_en;
        logic older_d;
        logic bit_q;

        assign older_en = age_alloc_x[i] | age_alloc_x[j];
        assign older_d  = age_alloc_x[i];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bit_q <= 1'b0;
          end else if (older_en) begin
            bit_q <= older_d;
          end
        end

        assign older_q[i][j] = bit_q;
        assign older_q[j][i] = ~bit_q;
      end
    end
  end

  assign age_older_x = older_q;

  // ==========================================================================
  // Oldest request
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < N; i++) begin
      age_grant_x[i] = age_request_x[i] & ~|(age_request_x & older_q[i]);
    end
  end

endmodule
