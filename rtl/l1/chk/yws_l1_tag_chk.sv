// ============================================================================
// yws_l1_tag_chk.sv : tag array, forwarding and decision checks
// ============================================================================

module yws_l1_tag_chk
  import yws_l1_pkg::*;
#(
    localparam int PLRU_W = WAYS - 1
) (
    input logic clk,
    // Assertions are disabled by the same asynchronous reset as the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Unit ports
    input logic           lkp_tag_valid_t2,
    input access_kind_e   lkp_tag_kind_t2,
    input warp_t          lkp_tag_warp_t2,
    input line_t          lkp_tag_line_t2,
    input lane_mask_t     lkp_tag_mask_t2,
    input logic           prt_tag_entry_hit_t2,
    input logic           prt_tag_entry_spare_t2,
    input logic           prt_tag_waiter_spare_t2,
    input way_t           prt_tag_entry_way_t2,
    input logic           prt_tag_fill_valid_t2,
    input set_t           prt_tag_fill_set_t2,
    input way_t           prt_tag_fill_way_t2,
    input logic           prt_tag_release_t2,
    input set_t           prt_tag_release_set_t2,
    input way_t           prt_tag_release_way_t2,
    input logic           tag_prt_allocate_t2,
    input way_t           tag_prt_way_t2,
    input logic           tag_prt_merge_t2,
    input sector_mask_t   tag_prt_fetch_t2,
    input lane_mask_t     tag_prt_waiter_mask_t2,
    input lane_mask_t     tag_lkp_serve_t2,
    input lane_mask_t     tag_lkp_reject_t2,
    input l1_tag_events_t tag_lkp_events_t2,

    // Internal state
    input tag_bits_t    [     SETS-1:0][  WAYS-1:0] tag_q,
    input sector_mask_t [     SETS-1:0][  WAYS-1:0] valid_q,
    input logic         [     SETS-1:0][  WAYS-1:0] reserved_q,
    input logic         [     SETS-1:0][PLRU_W-1:0] plru_q,
    input logic         [     WAYS-1:0]             view_match_t2,
    input sector_mask_t [     WAYS-1:0]             view_valid_t2,
    input logic         [     WAYS-1:0]             view_reserved_t2,
    input logic         [   PLRU_W-1:0]             view_plru_t2,
    input logic                                     global_t2,
    input logic                                     fence_t2,
    input logic                                     tag_hit_t2,
    input way_t                                     hit_way_t2,
    input logic         [NUM_WARPS-1:0]             wait_q,
    input set_t         [NUM_WARPS-1:0]             wait_set_q,
    input logic                                     hold_active_q,
    input warp_t                                    hold_warp_q,
    input set_t                                     hold_set_q,
    input logic         [   HOLD_W-1:0]             hold_count_q
);

  // Cycles a waiting warp may go without the hold
  localparam int WAIT_BOUND = (NUM_WARPS - 1) * (HOLD_LIMIT + 2) + 2;
  localparam int WAIT_COUNT_W = $clog2(WAIT_BOUND + 1) + 1;

  // ==========================================================================
  // Derived terms
  // ==========================================================================

  set_t                 set_t2;
  tag_bits_t            line_tag_t2;
  logic      [WAYS-1:0] match_now_t2;
  logic                 two_ways_x;

  assign set_t2      = lkp_tag_line_t2[SET_W-1:0];
  assign line_tag_t2 = lkp_tag_line_t2[LINE_W-1:SET_W];

  // The set as the flops hold it now, which the view taken at T1 must equal
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      match_now_t2[w] = (tag_q[set_t2][w] == line_tag_t2) &&
          (reserved_q[set_t2][w] || (valid_q[set_t2][w] != '0));
    end
  end

  always_comb begin
    two_ways_x = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        for (int v = w + 1; v < WAYS; v++) begin
          if ((reserved_q[s][w] || (valid_q[s][w] != '0)) &&
              (reserved_q[s][v] || (valid_q[s][v] != '0)) && (tag_q[s][w] == tag_q[s][v])) begin
            two_ways_x = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Tag array
  // ==========================================================================

  a_line_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !two_ways_x)
  else $error("a line is present in two ways of one set");

  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) global_t2 |-> $onehot0(view_match_t2))
  else $error("set %0d matches in ways %b", set_t2, view_match_t2);

  a_fence_clears :
  assert property (@(posedge clk) disable iff (!rst_n) fence_t2 |=> (valid_q == '0))
  else $error("valid bits left after a fence");

  a_fill_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_tag_fill_valid_t2 |-> reserved_q[prt_tag_fill_set_t2][prt_tag_fill_way_t2])
  else $error("fill into unreserved way %0d of set %0d", prt_tag_fill_way_t2, prt_tag_fill_set_t2);

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_tag_release_t2 |-> reserved_q[prt_tag_release_set_t2][prt_tag_release_way_t2])
  else
    $error(
        "release of unreserved way %0d of set %0d", prt_tag_release_way_t2, prt_tag_release_set_t2
    );

  // ==========================================================================
  // Forwarding
  // ==========================================================================

  a_view_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    global_t2 |-> view_valid_t2 == valid_q[set_t2])
  else $error("forwarded valid bits of set %0d differ from the array", set_t2);

  a_view_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    global_t2 |-> view_reserved_t2 == reserved_q[set_t2])
  else $error("forwarded reserved bits of set %0d differ from the array", set_t2);

  a_view_plru :
  assert property (@(posedge clk) disable iff (!rst_n) global_t2 |-> view_plru_t2 == plru_q[set_t2])
  else $error("forwarded pseudo-LRU bits of set %0d differ from the array", set_t2);

  a_view_match :
  assert property (@(posedge clk) disable iff (!rst_n) global_t2 |-> view_match_t2 == match_now_t2)
  else
    $error(
        "forwarded tag match %b of set %0d, array gives %b", view_match_t2, set_t2, match_now_t2
    );

  // ==========================================================================
  // Decision
  // ==========================================================================

  a_victim_unreserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_prt_allocate_t2 |-> !reserved_q[set_t2][tag_prt_way_t2])
  else $error("allocation takes reserved way %0d of set %0d", tag_prt_way_t2, set_t2);

  a_own_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_prt_allocate_t2 && tag_hit_t2 |-> tag_prt_way_t2 == hit_way_t2)
  else $error("resident line of set %0d allocated in way %0d, not its own", set_t2, tag_prt_way_t2);

  a_entry_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    global_t2 && prt_tag_entry_hit_t2 |->
      tag_hit_t2 && hit_way_t2 == prt_tag_entry_way_t2 && reserved_q[set_t2][hit_way_t2])
  else $error("line with an entry is not in the entry's reserved way");

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_prt_allocate_t2 && tag_prt_merge_t2))
  else $error("allocation and merge in one access");

  a_allocate_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_prt_allocate_t2 |-> tag_prt_fetch_t2 != '0)
  else $error("allocation reads no sector");

  a_waiter_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_prt_allocate_t2 || tag_prt_merge_t2 |->
      tag_prt_waiter_mask_t2 != '0 && (tag_prt_waiter_mask_t2 & ~lkp_tag_mask_t2) == '0 &&
      (tag_prt_waiter_mask_t2 & (tag_lkp_serve_t2 | tag_lkp_reject_t2)) == '0)
  else
    $error("waiter lanes %h outside the lanes left of %h", tag_prt_waiter_mask_t2, lkp_tag_mask_t2);

  a_lane_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    global_t2 |-> ((tag_lkp_serve_t2 | tag_lkp_reject_t2) & ~lkp_tag_mask_t2) == '0 &&
      (tag_lkp_serve_t2 & tag_lkp_reject_t2) == '0)
  else $error("served and rejected lanes overlap or leave the access");

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_active_q |-> int'(hold_count_q) < HOLD_LIMIT)
  else $error("hold active for %0d cycles", hold_count_q);

  // ==========================================================================
  // Waiting warps
  // ==========================================================================

  // Kept from the decisions seen at the unit's ports
  logic                                    decided_x;
  logic                                    waits_x;
  logic                                    holder_done_x;
  logic                                    other_x;
  logic  [NUM_WARPS-1:0]                   waiting_q;
  logic  [NUM_WARPS-1:0]                   waiting_before_q;
  set_t  [NUM_WARPS-1:0]                   recorded_q;
  logic                                    active_before_q;
  warp_t                                   last_holder_q;
  int                                      hold_age_q;
  logic  [NUM_WARPS-1:0][WAIT_COUNT_W-1:0] wait_count_q;

  assign decided_x = lkp_tag_valid_t2 && (lkp_tag_kind_t2 != ACCESS_REPLAY);
  assign waits_x = (tag_lkp_reject_t2 != '0) &&
      (tag_lkp_events_t2.reject_cause inside {REJECT_ENTRY, REJECT_WAITER, REJECT_WAY, REJECT_HELD});
  assign holder_done_x = hold_active_q && decided_x && (lkp_tag_warp_t2 == hold_warp_q) && !waits_x;
  assign other_x = hold_active_q && decided_x && (lkp_tag_warp_t2 != hold_warp_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q        <= '0;
      waiting_before_q <= '0;
      recorded_q       <= '0;
      active_before_q  <= 1'b0;
      last_holder_q    <= warp_t'(NUM_WARPS - 1);
      hold_age_q       <= 0;
      wait_count_q     <= '0;
    end else begin
      waiting_before_q <= waiting_q;
      active_before_q  <= hold_active_q;
      hold_age_q       <= hold_active_q ? hold_age_q + 1 : 0;
      if (hold_active_q) begin
        last_holder_q <= hold_warp_q;
      end
      if (decided_x && int'(lkp_tag_warp_t2) < NUM_WARPS) begin
        waiting_q[lkp_tag_warp_t2] <= waits_x;
        if (waits_x) begin
          recorded_q[lkp_tag_warp_t2] <= set_t2;
        end
      end
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (waiting_q[w] && !(hold_active_q && int'(hold_warp_q) == w)) begin
          wait_count_q[w] <= wait_count_q[w] + 1'b1;
        end else begin
          wait_count_q[w] <= '0;
        end
      end
    end
  end

  // Next holder: the first warp after the last holder that waited in the
  // cycle of the hand-over and still waits
  logic                  hold_start_x;
  logic  [NUM_WARPS-1:0] eligible_x;
  logic                  eligible_any_x;
  warp_t                 expected_x;
  logic                  recorded_wrong_x;
  logic                  wait_too_long_x;
  logic  [     WAYS-1:0] open_x;

  assign hold_start_x   = hold_active_q && !active_before_q;
  assign eligible_x     = waiting_q & waiting_before_q;
  assign eligible_any_x = eligible_x != '0;
  assign open_x         = ~reserved_q[set_t2];

  always_comb begin
    int index;
    expected_x = '0;
    for (int k = NUM_WARPS; k >= 1; k--) begin
      index = (int'(last_holder_q) + k) % NUM_WARPS;
      if (eligible_x[index]) expected_x = warp_t'(index);
    end
  end

  always_comb begin
    recorded_wrong_x = 1'b0;
    wait_too_long_x  = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (waiting_q[w] && wait_set_q[w] != recorded_q[w]) recorded_wrong_x = 1'b1;
      if (int'(wait_count_q[w]) >= WAIT_BOUND) wait_too_long_x = 1'b1;
    end
  end

  a_wait_set :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q == waiting_q)
  else $error("waiting warps %h, decisions give %h", wait_q, waiting_q);

  a_wait_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) !recorded_wrong_x)
  else $error("a waiting warp's recorded set is not the set of its last resource reject");

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !wait_too_long_x)
  else $error("a warp waited %0d cycles without the hold", WAIT_BOUND);

  // ==========================================================================
  // Turns
  // ==========================================================================

  a_hold_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) hold_active_q |-> waiting_q[hold_warp_q])
  else $error("warp %0d holds without waiting", hold_warp_q);

  a_hold_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_start_x |-> eligible_any_x && hold_warp_q == expected_x)
  else
    $error(
        "hold given to warp %0d after warp %0d, expected %0d",
        hold_warp_q,
        last_holder_q,
        expected_x
    );

  a_hold_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    !active_before_q && eligible_any_x |-> hold_active_q)
  else $error("no hold while warps %h wait", eligible_x);

  a_hold_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_active_q && (holder_done_x || int'(hold_count_q) == HOLD_LIMIT - 1) |=> !hold_active_q)
  else $error("hold kept after its warp was decided without a resource reject or its limit");

  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_active_q && !holder_done_x && int'(hold_count_q) < HOLD_LIMIT - 1 |=>
      hold_active_q && hold_warp_q == $past(
      hold_warp_q
  ))
  else $error("hold dropped or moved before its end");

  a_hold_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_active_q |-> hold_age_q < HOLD_LIMIT && int'(hold_count_q) == hold_age_q)
  else $error("hold %0d cycles old, count %0d", hold_age_q, hold_count_q);

  a_hold_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_active_q |-> hold_set_q == recorded_q[hold_warp_q])
  else $error("kept way in set %0d, holder recorded set %0d", hold_set_q, recorded_q[hold_warp_q]);

  // ==========================================================================
  // Resources kept for the holder
  // ==========================================================================

  a_keep_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    other_x && tag_prt_allocate_t2 |-> prt_tag_entry_spare_t2)
  else $error("warp %0d takes the last free entry from holder %0d", lkp_tag_warp_t2, hold_warp_q);

  a_keep_waiter :
  assert property (@(posedge clk) disable iff (!rst_n)
    other_x && (tag_prt_allocate_t2 || tag_prt_merge_t2) |-> prt_tag_waiter_spare_t2)
  else $error("warp %0d takes the last free waiter from holder %0d", lkp_tag_warp_t2, hold_warp_q);

  a_keep_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    other_x && tag_prt_allocate_t2 && set_t2 == recorded_q[hold_warp_q] |->
      $countones(
      open_x
  ) >= 2)
  else
    $error(
        "warp %0d takes the last open way of set %0d from holder %0d",
        lkp_tag_warp_t2,
        set_t2,
        hold_warp_q
    );

  // ==========================================================================
  // Cover
  // ==========================================================================

  c_hold_start :
  cover property (@(posedge clk) disable iff (!rst_n) hold_start_x);

  c_hold_pass :
  cover property (@(posedge clk) disable iff (!rst_n) hold_start_x && hold_warp_q != last_holder_q);

  c_hold_expire :
  cover property (@(posedge clk) disable iff (!rst_n)
    hold_active_q && int'(hold_count_q) == HOLD_LIMIT - 1 && !holder_done_x);

  // Reject causes
  logic rejected_x;

  assign rejected_x = decided_x && (tag_lkp_reject_t2 != '0);

  c_reject_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
    rejected_x && tag_lkp_events_t2.reject_cause == REJECT_ENTRY);

  c_reject_waiter :
  cover property (@(posedge clk) disable iff (!rst_n)
    rejected_x && tag_lkp_events_t2.reject_cause == REJECT_WAITER);

  c_reject_way :
  cover property (@(posedge clk) disable iff (!rst_n)
    rejected_x && tag_lkp_events_t2.reject_cause == REJECT_WAY);

  c_reject_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
    rejected_x && tag_lkp_events_t2.reject_cause == REJECT_CLOSED);

  c_reject_complete :
  cover property (@(posedge clk) disable iff (!rst_n)
    rejected_x && tag_lkp_events_t2.reject_cause == REJECT_COMPLETE);

  c_reject_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    rejected_x && tag_lkp_events_t2.reject_cause == REJECT_HELD);

  c_reject_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
    rejected_x && tag_lkp_events_t2.reject_cause == REJECT_BYPASS);

  // Allocation and merge
  c_miss_tag_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    tag_prt_allocate_t2 && tag_hit_t2 && view_valid_t2[hit_way_t2] != '0);

  c_merge_reads :
  cover property (@(posedge clk) disable iff (!rst_n) tag_prt_merge_t2 && tag_prt_fetch_t2 != '0);

  c_hold_other_allocates :
  cover property (@(posedge clk) disable iff (!rst_n) other_x && tag_prt_allocate_t2);

endmodule

bind yws_l1_tag yws_l1_tag_chk u_chk (.*);
