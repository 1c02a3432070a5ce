// ============================================================================
// yws_l1_store_route.sv : per-bank store word from the highest lane
// ============================================================================

module yws_l1_store_route
  import yws_l1_pkg::*;
(
    input  lane_mask_t route_lanes_x,
    input  lane_bank_t route_bank_x,
    input  lane_data_t route_data_x,
    output bank_mask_t route_words_x,
    output line_data_t route_word_data_x
);

  localparam int LEAVES = 1 << LANE_W;

  // ==========================================================================
  // One tree per bank
  // ==========================================================================

  // The highest lane is the lowest set bit of the reversed lane vector, so the
  // shared prefix-OR module serves here too.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    lane_mask_t in_bank;
    lane_mask_t in_bank_reversed;
    lane_mask_t highest_reversed;
    lane_mask_t highest;
    word_t      data_tree        [2*LEAVES];

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      assign in_bank[lane] = route_lanes_x[lane] && (route_bank_x[lane] == bank_t'(b));
      assign in_bank_reversed[lane] = in_bank[NUM_LANES-1-lane];
      assign highest[lane] = highest_reversed[NUM_LANES-1-lane];
    end

    yws_lowest_set #(
        .N(NUM_LANES)
    ) u_highest (
        .set_request_x(in_bank_reversed),
        .set_lowest_x (highest_reversed),
        .set_any_x    (route_words_x[b])
    );

    // AND-OR select of the winning lane's word
    always_comb begin
      data_tree[0] = '0;
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        if (leaf < NUM_LANES) begin
          data_tree[LEAVES+leaf] = highest[leaf] ? route_data_x[leaf] : '0;
        end else begin
          data_tree[LEAVES+leaf] = '0;
        end
      end
      for (int node = LEAVES - 1; node >= 1; node--) begin
        data_tree[node] = data_tree[2*node] | data_tree[2*node+1];
      end
    end

    assign route_word_data_x[b] = data_tree[1];
  end

endmodule
