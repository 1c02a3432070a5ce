// ============================================================================
// yws_l1_tag.sv : tag array, hit and miss, access decision
// ============================================================================

module yws_l1_tag
  import yws_l1_pkg::*;
#(
    localparam int PLRU_W = WAYS - 1
) (
    input logic clk,
    input logic rst_n,

    // Access at T1
    input logic  lkp_tag_valid_t1,
    input line_t lkp_tag_line_t1,

    // Access at T2
    input logic         lkp_tag_valid_t2,
    input access_kind_e lkp_tag_kind_t2,
    input op_e          lkp_tag_op_t2,
    input warp_t        lkp_tag_warp_t2,
    input line_t        lkp_tag_line_t2,
    input sector_mask_t lkp_tag_sectors_t2,
    input lane_mask_t   lkp_tag_mask_t2,
    input lane_bank_t   lkp_tag_bank_t2,
    input bank_mask_t   lkp_tag_words_t2,

    // Entry of the line and free resources
    input logic         prt_tag_entry_hit_t2,
    input logic         prt_tag_entry_closed_t2,
    input logic         prt_tag_entry_complete_t2,
    input way_t         prt_tag_entry_way_t2,
    input sector_mask_t prt_tag_entry_requested_t2,
    input logic         prt_tag_entry_free_t2,
    input logic         prt_tag_waiter_free_t2,
    input logic         prt_tag_entry_spare_t2,
    input logic         prt_tag_waiter_spare_t2,

    // Fill and retirement
    input logic         prt_tag_fill_valid_t2,
    input set_t         prt_tag_fill_set_t2,
    input way_t         prt_tag_fill_way_t2,
    input sector_mask_t prt_tag_fill_sectors_t2,
    input logic         prt_tag_release_t2,
    input set_t         prt_tag_release_set_t2,
    input way_t         prt_tag_release_way_t2,

    // Decision to the PRT
    output logic         tag_prt_allocate_t2,
    output logic         tag_prt_closed_t2,
    output way_t         tag_prt_way_t2,
    output logic         tag_prt_merge_t2,
    output sector_mask_t tag_prt_fetch_t2,
    output logic         tag_prt_close_t2,
    output logic         tag_prt_fence_t2,
    output lane_mask_t   tag_prt_waiter_mask_t2,

    // Decision to the T2 commands
    output way_t           tag_lkp_way_t2,
    output lane_mask_t     tag_lkp_serve_t2,
    output lane_mask_t     tag_lkp_reject_t2,
    output bank_mask_t     tag_lkp_write_words_t2,
    output logic           tag_lkp_read_t2,
    output l1_tag_events_t tag_lkp_events_t2
);

  localparam int SECTOR_LSB = BANK_W - $clog2(SECTORS);

  // Every SET_W-bit index must name a set
  if (SETS != (1 << SET_W)) begin : g_sets_check
    $error("the set count %0d is not a power of two", SETS);
  end

  // ==========================================================================
  // Functions
  // ==========================================================================

  function automatic way_t way_index(logic [WAYS-1:0] onehot);
    way_t index;
    index = '0;
    for (int w = 0; w < WAYS; w++) begin
      index |= onehot[w] ? way_t'(w) : '0;
    end
    return index;
  endfunction

  function automatic warp_t warp_index(logic [NUM_WARPS-1:0] onehot);
    warp_t index;
    index = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      index |= onehot[w] ? warp_t'(w) : '0;
    end
    return index;
  endfunction

  // At least two ways of the set open
  function automatic logic two_open(logic [WAYS-1:0] open_way);
    logic two;
    two = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      for (int v = w + 1; v < WAYS; v++) begin
        two |= open_way[w] && open_way[v];
      end
    end
    return two;
  endfunction

  // Tree pseudo-LRU: bit 0 points at the half holding the next victim (1 for
  // ways 2 and 3), bit 1 at the victim of ways 0 and 1, bit 2 at the victim
  // of ways 2 and 3. Reserved ways are skipped.
  function automatic way_t plru_victim(logic [PLRU_W-1:0] plru, logic [WAYS-1:0] open_way);
    logic high;
    logic low_pick;
    logic high_pick;
    high      = (open_way[2] || open_way[3]) && (plru[0] || !(open_way[0] || open_way[1]));
    low_pick  = open_way[1] && (plru[1] || !open_way[0]);
    high_pick = open_way[3] && (plru[2] || !open_way[2]);
    return high ? {1'b1, high_pick} : {1'b0, low_pick};
  endfunction

  // Points every bit on the path to a used way away from it
  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] plru, way_t way);
    logic [PLRU_W-1:0] next;
    next    = plru;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  tag_bits_t    [  SETS-1:0][  WAYS-1:0] tag_q;
  sector_mask_t [  SETS-1:0][  WAYS-1:0] valid_q;
  logic         [  SETS-1:0][  WAYS-1:0] reserved_q;
  logic         [  SETS-1:0][PLRU_W-1:0] plru_q;

  logic                                  hold_active_q;
  warp_t                                 hold_warp_q;
  set_t                                  hold_set_q;
  logic         [HOLD_W-1:0]             hold_count_q;

  // ==========================================================================
  // T2 access
  // ==========================================================================

  set_t                                  set_t2;
  tag_bits_t                             line_tag_t2;
  logic                                  global_t2;
  logic                                  load_t2;
  logic                                  store_t2;
  logic                                  bypass_t2;
  logic                                  fence_t2;
  logic                                  decided_t2;

  assign set_t2      = lkp_tag_line_t2[SET_W-1:0];
  assign line_tag_t2 = lkp_tag_line_t2[LINE_W-1:SET_W];
  assign global_t2   = lkp_tag_valid_t2 && (lkp_tag_kind_t2 == ACCESS_GLOBAL);
  assign load_t2     = global_t2 && (lkp_tag_op_t2 == OP_LD);
  assign store_t2    = global_t2 && (lkp_tag_op_t2 == OP_ST);
  assign bypass_t2   = global_t2 && (lkp_tag_op_t2 == OP_LD_BYPASS);
  assign fence_t2    = lkp_tag_valid_t2 && (lkp_tag_kind_t2 == ACCESS_FENCE);
  assign decided_t2  = lkp_tag_valid_t2 && (lkp_tag_kind_t2 != ACCESS_REPLAY);

  // View of the set registered at T1
  logic         [  WAYS-1:0] view_match_t2;
  sector_mask_t [  WAYS-1:0] view_valid_t2;
  logic         [  WAYS-1:0] view_reserved_t2;
  logic         [PLRU_W-1:0] view_plru_t2;

  // ==========================================================================
  // Hit and miss
  // ==========================================================================

  logic                      tag_hit_t2;
  way_t                      hit_way_t2;
  sector_mask_t              way_valid_t2;
  sector_mask_t              missing_t2;
  lane_mask_t                miss_lanes_t2;
  way_t                      victim_t2;
  logic                      way_open_t2;
  logic                      two_open_t2;

  assign tag_hit_t2 = |view_match_t2;
  assign hit_way_t2 = way_index(view_match_t2);

  always_comb begin
    way_valid_t2 = '0;
    for (int w = 0; w < WAYS; w++) begin
      way_valid_t2 |= view_match_t2[w] ? view_valid_t2[w] : '0;
    end
  end

  assign missing_t2 = lkp_tag_sectors_t2 & ~way_valid_t2;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      miss_lanes_t2[lane] = lkp_tag_mask_t2[lane] &&
          missing_t2[lkp_tag_bank_t2[lane][BANK_W-1:SECTOR_LSB]];
    end
  end

  assign victim_t2   = plru_victim(view_plru_t2, ~view_reserved_t2);
  assign way_open_t2 = tag_hit_t2 || !(&view_reserved_t2);
  assign two_open_t2 = two_open(~view_reserved_t2);

  // ==========================================================================
  // Decision
  // ==========================================================================

  logic          hold_other_t2;
  logic          held_way_t2;
  logic          held_entry_t2;
  logic          held_waiter_t2;
  logic          held_t2;
  logic          closed_reject_t2;
  logic          complete_reject_t2;
  logic          bypass_reject_t2;
  logic          merge_path_t2;
  logic          allocate_path_t2;
  logic          resource_fail_t2;
  reject_cause_e resource_cause_t2;
  logic          resource_reject_t2;
  logic          allocate_t2;
  logic          merge_t2;
  logic          replace_t2;
  way_t          allocate_way_t2;
  lane_mask_t    waiting_lanes_t2;
  sector_mask_t  fetch_t2;
  lane_mask_t    serve_t2;
  lane_mask_t    reject_t2;
  reject_cause_e reject_cause_t2;

  // Another warp must leave the holder one entry, one waiter and one way of
  // its recorded set
  assign hold_other_t2 = hold_active_q && (lkp_tag_warp_t2 != hold_warp_q);
  assign held_way_t2 = hold_other_t2 && (set_t2 == hold_set_q) && !two_open_t2;
  assign held_entry_t2 = hold_other_t2 && !prt_tag_entry_spare_t2;
  assign held_waiter_t2 = hold_other_t2 && !prt_tag_waiter_spare_t2;
  assign held_t2 = held_waiter_t2 || (allocate_path_t2 && (held_way_t2 || held_entry_t2));

  // Paths of the access, at most one of them taken
  assign closed_reject_t2 = load_t2 && prt_tag_entry_hit_t2 && prt_tag_entry_closed_t2;
  assign complete_reject_t2 = load_t2 && prt_tag_entry_hit_t2 && !prt_tag_entry_closed_t2 &&
                              prt_tag_entry_complete_t2 && (missing_t2 != '0);
  assign merge_path_t2 = load_t2 && prt_tag_entry_hit_t2 && !prt_tag_entry_closed_t2 &&
                         !prt_tag_entry_complete_t2 && (missing_t2 != '0);
  assign bypass_reject_t2 = bypass_t2 && prt_tag_entry_hit_t2;
  assign allocate_path_t2 = !prt_tag_entry_hit_t2 && (bypass_t2 || (load_t2 && (missing_t2 != '0)));

  // Resource causes in their order
  always_comb begin
    resource_fail_t2  = 1'b1;
    resource_cause_t2 = REJECT_WAITER;
    if (held_t2) begin
      resource_cause_t2 = REJECT_HELD;
    end else if (allocate_path_t2 && !way_open_t2) begin
      resource_cause_t2 = REJECT_WAY;
    end else if (allocate_path_t2 && !prt_tag_entry_free_t2) begin
      resource_cause_t2 = REJECT_ENTRY;
    end else if (!prt_tag_waiter_free_t2) begin
      resource_cause_t2 = REJECT_WAITER;
    end else begin
      resource_fail_t2 = 1'b0;
    end
  end

  assign allocate_t2 = allocate_path_t2 && !resource_fail_t2;
  assign merge_t2 = merge_path_t2 && !resource_fail_t2;
  assign resource_reject_t2 = (allocate_path_t2 || merge_path_t2) && resource_fail_t2 &&
                              (resource_cause_t2 != REJECT_HELD);
  assign replace_t2 = allocate_t2 && !tag_hit_t2;
  assign allocate_way_t2 = tag_hit_t2 ? hit_way_t2 : victim_t2;
  assign waiting_lanes_t2 = bypass_t2 ? lkp_tag_mask_t2 : miss_lanes_t2;

  always_comb begin
    if (bypass_t2) begin
      fetch_t2 = lkp_tag_sectors_t2;
    end else if (merge_path_t2) begin
      fetch_t2 = missing_t2 & ~prt_tag_entry_requested_t2;
    end else begin
      fetch_t2 = missing_t2;
    end
  end

  // Lanes served now and rejected
  always_comb begin
    serve_t2        = '0;
    reject_t2       = '0;
    reject_cause_t2 = resource_cause_t2;
    if (load_t2 && !closed_reject_t2) begin
      serve_t2 = lkp_tag_mask_t2 & ~miss_lanes_t2;
    end
    if (closed_reject_t2) begin
      reject_t2       = lkp_tag_mask_t2;
      reject_cause_t2 = REJECT_CLOSED;
    end else if (complete_reject_t2) begin
      reject_t2       = miss_lanes_t2;
      reject_cause_t2 = REJECT_COMPLETE;
    end else if (bypass_reject_t2) begin
      reject_t2       = lkp_tag_mask_t2;
      reject_cause_t2 = REJECT_BYPASS;
    end else if ((allocate_path_t2 || merge_path_t2) && resource_fail_t2) begin
      reject_t2 = waiting_lanes_t2;
    end
  end

  // ==========================================================================
  // State updates at T2
  // ==========================================================================

  // The access writes at most one way of its own set. A victim loses every
  // valid bit, an LD_BYPASS the sectors it reads, and a store to a line with
  // an entry the sectors it writes.
  logic                      close_t2;
  logic                      clear_t2;
  way_t                      clear_way_t2;
  sector_mask_t              clear_sectors_t2;
  logic                      touch_t2;
  way_t                      touch_way_t2;
  logic         [PLRU_W-1:0] plru_next_t2;

  assign close_t2 = store_t2 && prt_tag_entry_hit_t2;
  assign clear_t2 = replace_t2 || (allocate_t2 && bypass_t2) || close_t2;
  assign clear_way_t2 = close_t2 ? prt_tag_entry_way_t2 : allocate_way_t2;

  always_comb begin
    if (replace_t2) begin
      clear_sectors_t2 = '1;
    end else if (close_t2) begin
      clear_sectors_t2 = bank_sectors(lkp_tag_words_t2);
    end else begin
      clear_sectors_t2 = lkp_tag_sectors_t2;
    end
  end

  assign touch_t2     = allocate_t2 || merge_t2 || (serve_t2 != '0);
  assign touch_way_t2 = allocate_t2 ? allocate_way_t2 : hit_way_t2;
  assign plru_next_t2 = plru_touch(view_plru_t2, touch_way_t2);

  for (genvar s = 0; s < SETS; s++) begin : g_set
    logic set_hit;

    assign set_hit = (set_t2 == set_t'(s));

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic         clear_here;
      logic         fill_here;
      logic         reserve_here;
      logic         release_here;
      logic         valid_en;
      logic         reserved_en;
      logic         tag_en;
      sector_mask_t valid_d;

      assign clear_here = clear_t2 && set_hit && (clear_way_t2 == way_t'(w));
      assign fill_here = prt_tag_fill_valid_t2 && (prt_tag_fill_set_t2 == set_t'(s)) &&
                         (prt_tag_fill_way_t2 == way_t'(w));
      assign reserve_here = allocate_t2 && set_hit && (allocate_way_t2 == way_t'(w));
      assign release_here = prt_tag_release_t2 && (prt_tag_release_set_t2 == set_t'(s)) &&
                            (prt_tag_release_way_t2 == way_t'(w));
      assign valid_en = fence_t2 || clear_here || fill_here;
      assign reserved_en = reserve_here || release_here;
      assign tag_en = replace_t2 && set_hit && (allocate_way_t2 == way_t'(w));

      // A FENCE clears the fill of its own cycle as well
      always_comb begin
        valid_d = valid_q[s][w];
        if (clear_here) begin
          valid_d &= ~clear_sectors_t2;
        end
        if (fill_here) begin
          valid_d |= prt_tag_fill_sectors_t2;
        end
        if (fence_t2) begin
          valid_d = '0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[s][w]    <= '0;
          reserved_q[s][w] <= 1'b0;
        end else begin
          if (valid_en) begin
            valid_q[s][w] <= valid_d;
          end
          if (reserved_en) begin
            reserved_q[s][w] <= reserve_here;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (tag_en) begin
          tag_q[s][w] <= line_tag_t2;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plru_q[s] <= '0;
      end else if (touch_t2 && set_hit) begin
        plru_q[s] <= plru_next_t2;
      end
    end
  end

  // ==========================================================================
  // Waiting warps
  // ==========================================================================

  logic [NUM_WARPS-1:0] wait_q;
  set_t [NUM_WARPS-1:0] wait_set_q;
  logic                 wait_reject_t2;
  logic                 wait_clear_t2;
  logic [NUM_WARPS-1:0] wait_decided_t2;

  assign wait_reject_t2 = (allocate_path_t2 || merge_path_t2) && resource_fail_t2;
  assign wait_clear_t2  = decided_t2 && !wait_reject_t2;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_wait
    assign wait_decided_t2[w] = decided_t2 && (lkp_tag_warp_t2 == warp_t'(w));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[w] <= 1'b0;
      end else if (wait_decided_t2[w]) begin
        wait_q[w] <= wait_reject_t2;
      end
    end

    always_ff @(posedge clk) begin
      if (wait_decided_t2[w] && wait_reject_t2) begin
        wait_set_q[w] <= set_t2;
      end
    end
  end

  // ==========================================================================
  // Turn order
  // ==========================================================================

  // Two searches run from the flops, one over every waiting warp and one
  // without the warp decided at T2. The decision only picks between them, so
  // a warp that stops waiting in the cycle of the hand-over is passed over
  // without a search behind the decision.
  logic  [NUM_WARPS-1:0]                later_t2;
  logic  [          1:0][NUM_WARPS-1:0] turn_request_t2;
  logic  [          1:0]                turn_any_t2;
  warp_t [          1:0]                turn_warp_t2;
  set_t  [          1:0]                turn_set_t2;
  logic                                 next_any_t2;
  warp_t                                next_warp_t2;
  set_t                                 next_set_t2;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      later_t2[w] = warp_t'(w) > hold_warp_q;
    end
  end

  assign turn_request_t2[0] = wait_q;
  assign turn_request_t2[1] = wait_q & ~wait_decided_t2;

  for (genvar k = 0; k < 2; k++) begin : g_turn
    logic [NUM_WARPS-1:0] above_onehot;
    logic [NUM_WARPS-1:0] lowest_onehot;
    logic [NUM_WARPS-1:0] turn_onehot;
    logic                 above_any;

    yws_lowest_set #(
        .N(NUM_WARPS)
    ) u_above (
        .set_request_x(turn_request_t2[k] & later_t2),
        .set_lowest_x (above_onehot),
        .set_any_x    (above_any)
    );

    yws_lowest_set #(
        .N(NUM_WARPS)
    ) u_lowest (
        .set_request_x(turn_request_t2[k]),
        .set_lowest_x (lowest_onehot),
        .set_any_x    (turn_any_t2[k])
    );

    assign turn_onehot     = above_any ? above_onehot : lowest_onehot;
    assign turn_warp_t2[k] = warp_index(turn_onehot);

    always_comb begin
      turn_set_t2[k] = '0;
      for (int w = 0; w < NUM_WARPS; w++) begin
        turn_set_t2[k] |= turn_onehot[w] ? wait_set_q[w] : '0;
      end
    end
  end

  // The next holder's set is the one its access rejected in this cycle, if any
  always_comb begin
    next_any_t2  = wait_clear_t2 ? turn_any_t2[1] : turn_any_t2[0];
    next_warp_t2 = wait_clear_t2 ? turn_warp_t2[1] : turn_warp_t2[0];
    if (wait_clear_t2) begin
      next_set_t2 = turn_set_t2[1];
    end else if (wait_reject_t2 && (lkp_tag_warp_t2 == turn_warp_t2[0])) begin
      next_set_t2 = set_t2;
    end else begin
      next_set_t2 = turn_set_t2[0];
    end
  end

  // ==========================================================================
  // Progress hold
  // ==========================================================================

  // The last holder stays in hold_warp_q between holds. Its reset value makes
  // the first search start at warp 0.
  logic hold_end_t2;
  logic hold_start_t2;
  logic hold_en_t2;
  logic hold_set_en_t2;

  assign hold_end_t2 = hold_active_q &&
      ((decided_t2 && (lkp_tag_warp_t2 == hold_warp_q) && !resource_reject_t2) ||
       (hold_count_q == HOLD_W'(HOLD_LIMIT - 1)));
  assign hold_start_t2 = !hold_active_q && next_any_t2;
  assign hold_en_t2 = hold_active_q || next_any_t2;
  assign hold_set_en_t2 = hold_start_t2 ||
      (hold_active_q && wait_reject_t2 && (lkp_tag_warp_t2 == hold_warp_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_active_q <= 1'b0;
      hold_warp_q   <= warp_t'(NUM_WARPS - 1);
      hold_count_q  <= '0;
    end else if (hold_en_t2) begin
      hold_active_q <= hold_start_t2 || (hold_active_q && !hold_end_t2);
      hold_count_q  <= hold_start_t2 ? '0 : hold_count_q + 1'b1;
      if (hold_start_t2) begin
        hold_warp_q <= next_warp_t2;
      end
    end
  end

  // Read only while a hold is active
  always_ff @(posedge clk) begin
    if (hold_set_en_t2) begin
      hold_set_q <= hold_start_t2 ? next_set_t2 : set_t2;
    end
  end

  // ==========================================================================
  // T1 view with forwarding
  // ==========================================================================

  // The set is read from the flops and then patched with the T2 writes of the
  // same cycle, so the view registered for T2 is the state every access
  // ahead has left.
  set_t                      set_t1;
  tag_bits_t                 line_tag_t1;
  logic                      same_set_t1;
  logic         [  WAYS-1:0] match_t1;
  sector_mask_t [  WAYS-1:0] valid_t1;
  logic         [  WAYS-1:0] reserved_t1;
  logic         [PLRU_W-1:0] plru_t1;

  assign set_t1      = lkp_tag_line_t1[SET_W-1:0];
  assign line_tag_t1 = lkp_tag_line_t1[LINE_W-1:SET_W];
  assign same_set_t1 = (set_t1 == set_t2);

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      logic equal;
      logic access_way;
      logic fill_way;
      logic release_way;

      access_way = same_set_t1 && (allocate_way_t2 == way_t'(w));
      fill_way = prt_tag_fill_valid_t2 && (prt_tag_fill_set_t2 == set_t1) &&
                 (prt_tag_fill_way_t2 == way_t'(w));
      release_way = prt_tag_release_t2 && (prt_tag_release_set_t2 == set_t1) &&
                    (prt_tag_release_way_t2 == way_t'(w));

      equal = (tag_q[set_t1][w] == line_tag_t1);
      if (replace_t2 && access_way) begin
        equal = (line_tag_t2 == line_tag_t1);
      end

      valid_t1[w] = valid_q[set_t1][w];
      if (clear_t2 && same_set_t1 && (clear_way_t2 == way_t'(w))) begin
        valid_t1[w] &= ~clear_sectors_t2;
      end
      if (fill_way) begin
        valid_t1[w] |= prt_tag_fill_sectors_t2;
      end
      if (fence_t2) begin
        valid_t1[w] = '0;
      end

      reserved_t1[w] = (reserved_q[set_t1][w] && !release_way) || (allocate_t2 && access_way);
      match_t1[w]    = equal && (reserved_t1[w] || (valid_t1[w] != '0));
    end
    plru_t1 = (touch_t2 && same_set_t1) ? plru_next_t2 : plru_q[set_t1];
  end

  always_ff @(posedge clk) begin
    if (lkp_tag_valid_t1) begin
      view_match_t2    <= match_t1;
      view_valid_t2    <= valid_t1;
      view_reserved_t2 <= reserved_t1;
      view_plru_t2     <= plru_t1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign tag_prt_allocate_t2 = allocate_t2;
  assign tag_prt_closed_t2 = bypass_t2;
  assign tag_prt_way_t2 = allocate_way_t2;
  assign tag_prt_merge_t2 = merge_t2;
  assign tag_prt_fetch_t2 = fetch_t2;
  assign tag_prt_close_t2 = close_t2;
  assign tag_prt_fence_t2 = fence_t2;
  assign tag_prt_waiter_mask_t2 = waiting_lanes_t2;

  assign tag_lkp_way_t2 = hit_way_t2;
  assign tag_lkp_serve_t2 = serve_t2;
  assign tag_lkp_reject_t2 = reject_t2;
  assign tag_lkp_read_t2 = allocate_t2 || (merge_t2 && (fetch_t2 != '0));

  // A store without an entry writes its words in valid sectors
  assign tag_lkp_write_words_t2 = (store_t2 && !prt_tag_entry_hit_t2 && tag_hit_t2) ?
      (lkp_tag_words_t2 & sector_banks(
      way_valid_t2
  )) : '0;

  always_comb begin
    tag_lkp_events_t2              = '0;
    tag_lkp_events_t2.hit          = load_t2 ? (lkp_tag_sectors_t2 & way_valid_t2) : '0;
    tag_lkp_events_t2.miss         = load_t2 ? missing_t2 : '0;
    tag_lkp_events_t2.merge        = merge_t2;
    tag_lkp_events_t2.reject       = reject_t2 != '0;
    tag_lkp_events_t2.reject_cause = reject_cause_t2;
  end

endmodule
