// ============================================================================
// yws_lowest_set.sv : lowest set bit of a request vector
// ============================================================================

module yws_lowest_set #(
    parameter int N = 8
) (
    input  logic [N-1:0] set_request_x,
    output logic [N-1:0] set_lowest_x,
    output logic         set_any_x
);

  localparam int LEVELS = $clog2(N) + 1;

  // ==========================================================================
  // Prefix OR
  // ==========================================================================

  // below[l][i] is the OR of request bits i - 2^l + 1 to i, so the last level
  // holds the OR of every bit up to i after log2(N) levels.
  logic [LEVELS-1:0][N-1:0] below_x;

  assign below_x[0] = set_request_x;

  for (genvar l = 1; l < LEVELS; l++) begin : g_level
    localparam int SPAN = 1 << (l - 1);
    for (genvar i = 0; i < N; i++) begin : g_bit
      if (i >= SPAN) begin : g_join
        assign below_x[l][i] = below_x[l-1][i] | below_x[l-1][i-SPAN];
      end else begin : g_pass
        assign below_x[l][i] = below_x[l-1][i];
      end
    end
  end

  // ==========================================================================
  // Lowest request
  // ==========================================================================

  assign set_lowest_x[0] = set_request_x[0];

  for (genvar i = 1; i < N; i++) begin : g_lowest
    assign set_lowest_x[i] = set_request_x[i] & ~below_x[LEVELS-1][i-1];
  end

  assign set_any_x = below_x[LEVELS-1][N-1];

endmodule
