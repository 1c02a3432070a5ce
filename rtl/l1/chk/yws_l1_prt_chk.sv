// ============================================================================
// yws_l1_prt_chk.sv : PRT entry, waiter list and replay checks
// ============================================================================

module yws_l1_prt_chk
  import yws_l1_pkg::*;
#(
    localparam int STATE_W = 2
) (
    input logic clk,
    // Assertions are disabled by the same asynchronous reset as the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Unit ports
    input logic       lkp_prt_valid_t2,
    input line_t      lkp_prt_line_t2,
    input logic       lkp_prt_replay_t2,
    input logic       lkp_prt_release_t2,
    input entry_t     lkp_prt_release_entry_t2,
    input logic       tag_prt_allocate_t2,
    input logic       tag_prt_merge_t2,
    input logic       tag_prt_close_t2,
    input logic       prt_tag_entry_spare_t2,
    input logic       prt_tag_waiter_spare_t2,
    input logic       prt_lkp_fill_ok_t2,
    input entry_t     lkp_prt_fill_id_t2,
    input logic       prt_co_replay_valid_c,
    input logic       co_prt_replay_ready_c,
    input l1_replay_t prt_co_replay_c,

    // Internal state
    input logic         [PRT_ENTRIES-1:0][STATE_W-1:0] entry_state_q,
    input line_t        [PRT_ENTRIES-1:0]              entry_line_q,
    input sector_mask_t [PRT_ENTRIES-1:0]              entry_requested_q,
    input sector_mask_t [PRT_ENTRIES-1:0]              entry_arrived_q,
    input waiter_t      [PRT_ENTRIES-1:0]              entry_head_q,
    input waiter_t      [PRT_ENTRIES-1:0]              entry_tail_q,
    input waiter_t      [    WAITERS-1:0]              waiter_next_q,
    input logic         [    WAITERS-1:0]              waiter_free_q,
    input logic         [PRT_ENTRIES-1:0]              match_t2,
    input entry_t                                      match_entry_t2,
    input entry_t                                      free_entry_t2,
    input waiter_t                                     free_waiter_t2,
    input logic                                        offer_valid_q,
    input entry_t                                      offer_entry_q,
    input waiter_t                                     offer_waiter_q,
    input logic                                        offer_last_q,
    input logic                                        replay_valid_t2,
    input waiter_t                                     replay_waiter_t2,
    input logic         [      ENTRY_W:0]              entry_free_count_q,
    input logic         [     WAITER_W:0]              waiter_free_count_q
);

  localparam logic [STATE_W-1:0] STATE_FREE = 2'd0;
  localparam logic [STATE_W-1:0] STATE_OPEN = 2'd1;

  localparam int COUNT_W = WAITER_W + 1;

  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Waiter bookkeeping
  // ==========================================================================

  // Waiters each entry has taken and not yet handed to C, and the entry
  // holding each waiter until its replay passes T2, kept from the unit's own
  // decisions
  logic                     waiter_push;
  entry_t                   push_entry;
  logic                     handshake;
  count_t [PRT_ENTRIES-1:0] listed_q;
  count_t [PRT_ENTRIES-1:0] pending_q;
  logic   [    WAITERS-1:0] held_q;
  entry_t [    WAITERS-1:0] owner_q;

  assign waiter_push = tag_prt_allocate_t2 || tag_prt_merge_t2;
  assign push_entry  = tag_prt_allocate_t2 ? free_entry_t2 : match_entry_t2;
  assign handshake   = prt_co_replay_valid_c && co_prt_replay_ready_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q  <= '0;
      pending_q <= '0;
      held_q    <= '0;
      owner_q   <= '0;
    end else begin
      if (lkp_prt_replay_t2) begin
        held_q[replay_waiter_t2] <= 1'b0;
      end
      if (waiter_push) begin
        held_q[free_waiter_t2]  <= 1'b1;
        owner_q[free_waiter_t2] <= push_entry;
        listed_q[push_entry]    <= tag_prt_allocate_t2 ? count_t'(1) : listed_q[push_entry] + 1'b1;
      end
      for (int e = 0; e < PRT_ENTRIES; e++) begin
        pending_q[e] <= pending_q[e] + count_t'(waiter_push && (int'(push_entry) == e))
            - count_t'(handshake && (int'(offer_entry_q) == e));
      end
    end
  end

  // Walk of every live list whose replays have not begun, from its head as
  // far as it was appended. A replayed waiter can be taken again by another
  // list, so a list that has begun to replay is checked at its handshakes.
  logic list_broken_x;
  logic line_twice_x;

  always_comb begin
    list_broken_x = 1'b0;
    line_twice_x  = 1'b0;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      waiter_t walk;
      walk = entry_head_q[e];
      if (entry_state_q[e] != STATE_FREE && pending_q[e] == listed_q[e]) begin
        for (int k = 1; k < WAITERS; k++) begin
          if (k < int'(listed_q[e])) walk = waiter_next_q[walk];
        end
        if (listed_q[e] == '0 || walk != entry_tail_q[e]) list_broken_x = 1'b1;
      end
      if (entry_state_q[e] != STATE_FREE) begin
        for (int f = e + 1; f < PRT_ENTRIES; f++) begin
          if (entry_state_q[f] != STATE_FREE && entry_line_q[f] == entry_line_q[e]) begin
            line_twice_x = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic [PRT_ENTRIES-1:0] match_now_t2;

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      match_now_t2[e] = (entry_state_q[e] != STATE_FREE) && (entry_line_q[e] == lkp_prt_line_t2);
    end
  end

  a_line_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice_x)
  else $error("a line holds two PRT entries");

  a_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_prt_valid_t2 |-> $onehot0(match_t2))
  else $error("PRT lookup matches entries %h", match_t2);

  a_match_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
    lkp_prt_valid_t2 |-> match_t2 == match_now_t2)
  else $error("forwarded PRT match %h, table gives %h", match_t2, match_now_t2);

  a_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_prt_allocate_t2 |-> entry_state_q[free_entry_t2] == STATE_FREE && match_t2 == '0)
  else $error("allocation into entry %0d, which is in use or whose line has one", free_entry_t2);

  a_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_prt_merge_t2 |-> entry_state_q[match_entry_t2] == STATE_OPEN &&
      (entry_requested_q[match_entry_t2] & ~entry_arrived_q[match_entry_t2]) != '0)
  else $error("merge into entry %0d, which is not open and pending", match_entry_t2);

  a_close_entry :
  assert property (@(posedge clk) disable iff (!rst_n) tag_prt_close_t2 |-> $onehot(match_t2))
  else $error("store closes no entry");

  a_fill_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    prt_lkp_fill_ok_t2 |-> entry_state_q[lkp_prt_fill_id_t2] != STATE_FREE)
  else $error("fill taken for free entry %0d", lkp_prt_fill_id_t2);

  a_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    lkp_prt_release_t2 |-> entry_state_q[lkp_prt_release_entry_t2] != STATE_FREE &&
      pending_q[lkp_prt_release_entry_t2] == '0)
  else $error("entry %0d retires with waiters left", lkp_prt_release_entry_t2);

  // ==========================================================================
  // Waiter lists
  // ==========================================================================

  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiter_push |-> waiter_free_q[free_waiter_t2] && !held_q[free_waiter_t2])
  else $error("waiter %0d taken while in use", free_waiter_t2);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    lkp_prt_replay_t2 |-> replay_valid_t2 && !waiter_free_q[replay_waiter_t2] &&
      held_q[replay_waiter_t2])
  else $error("waiter %0d freed while free", replay_waiter_t2);

  a_replay_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid_t2 == lkp_prt_replay_t2)
  else $error("replay at T2 differs from the waiter handed two cycles before");

  a_handshake_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    handshake |-> held_q[offer_waiter_q] && owner_q[offer_waiter_q] == offer_entry_q)
  else $error("replay of waiter %0d, which entry %0d does not hold", offer_waiter_q, offer_entry_q);

  a_held_free :
  assert property (@(posedge clk) disable iff (!rst_n) held_q == ~waiter_free_q)
  else $error("free waiter mask differs from the waiters held");

  a_list_shape :
  assert property (@(posedge clk) disable iff (!rst_n) !list_broken_x)
  else $error("a waiter list does not run from its head to its tail");

  // ==========================================================================
  // Free counts
  // ==========================================================================

  int free_entries_x;
  int free_waiters_x;

  always_comb begin
    free_entries_x = 0;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      if (entry_state_q[e] == STATE_FREE) free_entries_x++;
    end
    free_waiters_x = $countones(waiter_free_q);
  end

  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(entry_free_count_q) == free_entries_x &&
      prt_tag_entry_spare_t2 == (free_entries_x >= 2))
  else $error("free entry count %0d, table has %0d free", entry_free_count_q, free_entries_x);

  a_waiter_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(waiter_free_count_q) == free_waiters_x &&
      prt_tag_waiter_spare_t2 == (free_waiters_x >= 2))
  else $error("free waiter count %0d, mask has %0d free", waiter_free_count_q, free_waiters_x);

  // ==========================================================================
  // Replay
  // ==========================================================================

  logic       replay_stall_q;
  l1_replay_t replay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_stall_q <= 1'b0;
    end else begin
      replay_stall_q <= prt_co_replay_valid_c && !co_prt_replay_ready_c;
    end
  end

  always_ff @(posedge clk) begin
    replay_q <= prt_co_replay_c;
  end

  a_replay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_stall_q |-> prt_co_replay_valid_c && prt_co_replay_c == replay_q)
  else $error("replay dropped or changed before ready");

  a_replay_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_valid_q |-> entry_state_q[offer_entry_q] != STATE_FREE &&
      (entry_requested_q[offer_entry_q] & ~entry_arrived_q[offer_entry_q]) == '0)
  else $error("replay of entry %0d before its sectors arrived", offer_entry_q);

  a_replay_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_valid_q |-> offer_last_q == (pending_q[offer_entry_q] == count_t'(1)))
  else $error("replay last flag %b with %0d waiters left", offer_last_q, pending_q[offer_entry_q]);

  a_replay_known :
  assert property (@(posedge clk) disable iff (!rst_n) prt_co_replay_valid_c |-> !$isunknown(
      {prt_co_replay_c.entry, prt_co_replay_c.last, prt_co_replay_c.warp, prt_co_replay_c.mask}
  ))
  else $error("replay with X fields");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  localparam logic [STATE_W-1:0] STATE_CLOSED = 2'd2;

  logic replaying_x;
  logic match_waiting_x;
  logic match_complete_x;
  logic live_any_x;
  logic live_before_q;

  assign replaying_x      = offer_valid_q || lkp_prt_replay_t2;
  assign match_waiting_x  = pending_q[match_entry_t2] != '0;
  assign match_complete_x =
      (entry_requested_q[match_entry_t2] & ~entry_arrived_q[match_entry_t2]) == '0;
  assign live_any_x       = int'(entry_free_count_q) != PRT_ENTRIES;

  // Sampled without reset, so that the cycle before a reset can be seen
  always_ff @(posedge clk) begin
    live_before_q <= rst_n && live_any_x;
  end

  c_merge_during_replay :
  cover property (@(posedge clk) disable iff (!rst_n) tag_prt_merge_t2 && replaying_x);

  c_store_closes_fill_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    tag_prt_close_t2 && match_waiting_x && !match_complete_x);

  c_store_closes_replaying :
  cover property (@(posedge clk) disable iff (!rst_n)
    tag_prt_close_t2 && match_waiting_x && match_complete_x);

  c_fill_closed_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
    prt_lkp_fill_ok_t2 && entry_state_q[lkp_prt_fill_id_t2] == STATE_CLOSED);

  c_entries_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) entry_free_count_q == '0);

  c_waiters_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) waiter_free_count_q == '0);

  c_replay_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    prt_co_replay_valid_c && !co_prt_replay_ready_c);

  c_reset_with_entries :
  cover property (@(posedge clk) !rst_n && live_before_q);

endmodule

bind yws_l1_prt yws_l1_prt_chk u_chk (.*);
