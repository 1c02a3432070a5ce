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
    input line_t        lkp_tag_line_t2,
    input lane_mask_t   lkp_tag_mask_t2,
    input logic         prt_tag_entry_hit_t2,
    input way_t         prt_tag_entry_way_t2,
    input logic         prt_tag_fill_valid_t2,
    input set_t         prt_tag_fill_set_t2,
    input way_t         prt_tag_fill_way_t2,
    input logic         prt_tag_release_t2,
    input set_t         prt_tag_release_set_t2,
    input way_t         prt_tag_release_way_t2,
    input logic         tag_prt_allocate_t2,
    input way_t         tag_prt_way_t2,
    input logic         tag_prt_merge_t2,
    input sector_mask_t tag_prt_fetch_t2,
    input lane_mask_t   tag_prt_waiter_mask_t2,
    input lane_mask_t   tag_lkp_serve_t2,
    input lane_mask_t   tag_lkp_reject_t2,

    // Internal state
    input tag_bits_t    [  SETS-1:0][  WAYS-1:0] tag_q,
    input sector_mask_t [  SETS-1:0][  WAYS-1:0] valid_q,
    input logic         [  SETS-1:0][  WAYS-1:0] reserved_q,
    input logic         [  SETS-1:0][PLRU_W-1:0] plru_q,
    input logic         [  WAYS-1:0]             view_match_t2,
    input sector_mask_t [  WAYS-1:0]             view_valid_t2,
    input logic         [  WAYS-1:0]             view_reserved_t2,
    input logic         [PLRU_W-1:0]             view_plru_t2,
    input logic                                  global_t2,
    input logic                                  fence_t2,
    input logic                                  tag_hit_t2,
    input way_t                                  hit_way_t2,
    input logic                                  hold_active_q,
    input logic         [HOLD_W-1:0]             hold_count_q
);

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

endmodule

bind yws_l1_tag yws_l1_tag_chk u_chk (.*);
