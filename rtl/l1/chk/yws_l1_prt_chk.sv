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
    input logic         [PRT_ENTRIES-1:0]              entry_taken_q,
    input waiter_t                                     match_tail_t2,
    input logic                                        replay_start,
    input entry_t                                      replay_entry,
    input waiter_t                                     start_head,
    input waiter_t                                     start_tail,
    input logic                                        replay_valid_t1,
    input waiter_t                                     replay_waiter_t1,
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
  // Waiter lists by position
  // ==========================================================================

  // Each waiter is free, listed in one entry at a position counted from the
  // entry's head, or in flight between C and T2. Each entry counts the
  // waiters it has taken and those it has handed to C. These are the
  // properties of the PRT proof, checked here at full size.
  localparam logic [1:0] TWIN_FREE   = 2'd0;
  localparam logic [1:0] TWIN_LISTED = 2'd1;
  localparam logic [1:0] TWIN_FLIGHT = 2'd2;

  localparam int TURN_W = ENTRY_W + 1;

  typedef logic [TURN_W-1:0] turn_t;

  typedef struct packed {
    logic    valid;
    entry_t  entry;
    logic    last;
    waiter_t waiter;
  } twin_stage_t;

  logic        [    WAITERS-1:0][1:0] twin_state_q;
  entry_t      [    WAITERS-1:0]      twin_owner_q;
  count_t      [    WAITERS-1:0]      twin_position_q;
  count_t      [PRT_ENTRIES-1:0]      twin_length_q;
  count_t      [PRT_ENTRIES-1:0]      twin_handed_q;
  twin_stage_t                        twin_t1_q;
  twin_stage_t                        twin_t2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_state_q    <= '0;
      twin_owner_q    <= '0;
      twin_position_q <= '0;
      twin_length_q   <= '0;
      twin_handed_q   <= '0;
      twin_t1_q       <= '0;
      twin_t2_q       <= '0;
    end else begin
      twin_t1_q.valid <= handshake;
      if (handshake) begin
        twin_t1_q.entry  <= prt_co_replay_c.entry;
        twin_t1_q.last   <= prt_co_replay_c.last;
        twin_t1_q.waiter <= offer_waiter_q;
      end
      twin_t2_q <= twin_t1_q;
      if (twin_t2_q.valid) begin
        twin_state_q[twin_t2_q.waiter] <= TWIN_FREE;
      end
      if (handshake) begin
        twin_state_q[offer_waiter_q]  <= TWIN_FLIGHT;
        twin_handed_q[offer_entry_q] <= twin_handed_q[offer_entry_q] + 1'b1;
      end
      if (waiter_push) begin
        twin_state_q[free_waiter_t2]    <= TWIN_LISTED;
        twin_owner_q[free_waiter_t2]    <= push_entry;
        twin_position_q[free_waiter_t2] <= tag_prt_allocate_t2 ? '0 : twin_length_q[push_entry];
        twin_length_q[push_entry] <= tag_prt_allocate_t2 ? count_t'(1) :
                                                           twin_length_q[push_entry] + 1'b1;
        if (tag_prt_allocate_t2) begin
          twin_handed_q[push_entry] <= '0;
        end
      end
    end
  end

  logic [PRT_ENTRIES-1:0] twin_live_x;
  logic [PRT_ENTRIES-1:0] twin_complete_x;
  logic [PRT_ENTRIES-1:0] twin_ready_x;
  logic [PRT_ENTRIES-1:0] twin_offered_x;
  logic [PRT_ENTRIES-1:0] twin_in_flight_x;
  logic [PRT_ENTRIES-1:0] twin_last_flight_x;
  logic [    WAITERS-1:0] twin_listed_x;

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      twin_live_x[e]     = entry_state_q[e] != STATE_FREE;
      twin_complete_x[e] = (entry_requested_q[e] & ~entry_arrived_q[e]) == '0;
      twin_ready_x[e]    = twin_live_x[e] && twin_complete_x[e] && !entry_taken_q[e];
      twin_offered_x[e]  = offer_valid_q && (offer_entry_q == entry_t'(e));
      twin_in_flight_x[e] = (twin_t1_q.valid && (twin_t1_q.entry == entry_t'(e))) ||
                            (twin_t2_q.valid && (twin_t2_q.entry == entry_t'(e)));
      twin_last_flight_x[e] = (twin_t1_q.valid && twin_t1_q.last && (twin_t1_q.entry == entry_t'(e))) ||
                              (twin_t2_q.valid && twin_t2_q.last && (twin_t2_q.entry == entry_t'(e)));
    end
    for (int w = 0; w < WAITERS; w++) begin
      twin_listed_x[w] = twin_state_q[w] == TWIN_LISTED;
    end
  end

  logic twin_free_wrong_x;
  logic twin_flight_wrong_x;
  logic twin_owner_wrong_x;
  logic twin_position_twice_x;
  logic twin_link_wrong_x;
  logic twin_tail_wrong_x;
  logic twin_head_wrong_x;
  logic twin_offer_wrong_x;
  logic twin_walk_incomplete_x;
  logic twin_walk_end_wrong_x;
  logic twin_flight_entry_wrong_x;

  // Free, listed and in flight
  always_comb begin
    twin_free_wrong_x   = 1'b0;
    twin_flight_wrong_x = 1'b0;
    for (int w = 0; w < WAITERS; w++) begin
      logic in_stage;
      in_stage = (twin_t1_q.valid && (twin_t1_q.waiter == waiter_t'(w))) ||
                 (twin_t2_q.valid && (twin_t2_q.waiter == waiter_t'(w)));
      twin_free_wrong_x |= waiter_free_q[w] != (twin_state_q[w] == TWIN_FREE);
      twin_flight_wrong_x |= ((twin_state_q[w] == TWIN_FLIGHT) != in_stage) ||
                             (twin_state_q[w] == 2'd3);
    end
    twin_flight_wrong_x |= twin_t1_q.valid && twin_t2_q.valid &&
                           (twin_t1_q.waiter == twin_t2_q.waiter);
    twin_flight_wrong_x |= (replay_valid_t1 != twin_t1_q.valid) ||
                           (replay_valid_t2 != twin_t2_q.valid);
    twin_flight_wrong_x |= twin_t1_q.valid && (replay_waiter_t1 != twin_t1_q.waiter);
    twin_flight_wrong_x |= twin_t2_q.valid && (replay_waiter_t2 != twin_t2_q.waiter);
    twin_flight_wrong_x |= lkp_prt_release_t2 != (twin_t2_q.valid && twin_t2_q.last);
    twin_flight_wrong_x |= lkp_prt_release_t2 && (lkp_prt_release_entry_t2 != twin_t2_q.entry);
  end

  // Lists
  always_comb begin
    twin_owner_wrong_x    = 1'b0;
    twin_position_twice_x = 1'b0;
    twin_link_wrong_x     = 1'b0;
    for (int w = 0; w < WAITERS; w++) begin
      entry_t  owner;
      count_t  position;
      waiter_t next;
      owner    = twin_owner_q[w];
      position = twin_position_q[w];
      next     = waiter_next_q[w];
      if (twin_listed_x[w]) begin
        twin_owner_wrong_x |= !twin_live_x[owner] || (position < twin_handed_q[owner]) ||
                              (position >= twin_length_q[owner]);
        if (position + 1'b1 < twin_length_q[owner]) begin
          twin_link_wrong_x |= !twin_listed_x[next] || (twin_owner_q[next] != owner) ||
                               (twin_position_q[next] != position + 1'b1);
        end
        for (int v = w + 1; v < WAITERS; v++) begin
          twin_position_twice_x |= twin_listed_x[v] && (twin_owner_q[v] == owner) &&
                                   (twin_position_q[v] == position);
        end
      end
    end
  end

  // Entries
  always_comb begin
    twin_tail_wrong_x         = 1'b0;
    twin_head_wrong_x         = 1'b0;
    twin_walk_incomplete_x    = 1'b0;
    twin_walk_end_wrong_x     = 1'b0;
    twin_flight_entry_wrong_x = 1'b0;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      waiter_t tail;
      waiter_t head;
      tail = entry_tail_q[e];
      head = entry_head_q[e];
      if (twin_live_x[e] && (twin_length_q[e] > twin_handed_q[e])) begin
        twin_tail_wrong_x |= !twin_listed_x[tail] || (twin_owner_q[tail] != entry_t'(e)) ||
                             (twin_position_q[tail] != twin_length_q[e] - 1'b1);
      end
      if (twin_live_x[e] && !entry_taken_q[e]) begin
        twin_head_wrong_x |= (twin_handed_q[e] != '0) || (twin_length_q[e] == '0) ||
                             !twin_listed_x[head] || (twin_owner_q[head] != entry_t'(e)) ||
                             (twin_position_q[head] != '0);
      end
      twin_walk_incomplete_x |= twin_live_x[e] && entry_taken_q[e] && !twin_complete_x[e];
      if (twin_live_x[e] && entry_taken_q[e] && !twin_offered_x[e]) begin
        twin_walk_end_wrong_x |= (twin_handed_q[e] != twin_length_q[e]) || !twin_last_flight_x[e];
      end
      if (twin_in_flight_x[e]) begin
        twin_flight_entry_wrong_x |= !twin_live_x[e] || !entry_taken_q[e];
      end
      if (twin_last_flight_x[e]) begin
        twin_flight_entry_wrong_x |= twin_offered_x[e];
      end
    end
    twin_flight_entry_wrong_x |= twin_t1_q.valid && twin_t2_q.valid && twin_t2_q.last &&
                                 (twin_t1_q.entry == twin_t2_q.entry);
  end

  // Listed waiters of each entry, counted
  logic twin_count_wrong_x;

  always_comb begin
    twin_count_wrong_x = 1'b0;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      count_t listed_count;
      listed_count = '0;
      for (int w = 0; w < WAITERS; w++) begin
        listed_count += count_t'(twin_listed_x[w] && (twin_owner_q[w] == entry_t'(e)));
      end
      if (twin_live_x[e]) begin
        twin_count_wrong_x |= (twin_handed_q[e] > twin_length_q[e]) ||
                              (listed_count != twin_length_q[e] - twin_handed_q[e]);
      end
    end
  end

  // Waiters taken and not handed out, in flight and free add up to all
  logic twin_length_wrong_x;
  int   twin_total_x;

  always_comb begin
    twin_length_wrong_x = 1'b0;
    twin_total_x        = int'(twin_t1_q.valid) + int'(twin_t2_q.valid) + free_waiters_x;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      if (twin_live_x[e]) begin
        twin_length_wrong_x |= (twin_handed_q[e] > twin_length_q[e]) ||
                               (int'(twin_length_q[e]) > WAITERS);
        twin_total_x += int'(twin_length_q[e]) - int'(twin_handed_q[e]);
      end
    end
  end

  // The offered waiter is the next one of its entry
  always_comb begin
    twin_offer_wrong_x = 1'b0;
    if (offer_valid_q) begin
      twin_offer_wrong_x = !twin_live_x[offer_entry_q] || !entry_taken_q[offer_entry_q] ||
          !twin_listed_x[offer_waiter_q] || (twin_owner_q[offer_waiter_q] != offer_entry_q) ||
          (twin_position_q[offer_waiter_q] != twin_handed_q[offer_entry_q]) ||
          (offer_last_q != (twin_handed_q[offer_entry_q] + 1'b1 == twin_length_q[offer_entry_q]));
    end
  end

  a_fv_prt_waiter_free :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_free_wrong_x)
  else $error("free waiter mask differs from the waiters neither listed nor in flight");

  a_fv_prt_waiter_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_flight_wrong_x)
  else $error("waiters in flight differ from the replays between C and T2");

  a_fv_prt_list_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_owner_wrong_x)
  else $error("listed waiter outside the live part of its entry's list");

  a_fv_prt_list_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_position_twice_x)
  else $error("two waiters at one position of one list");

  a_fv_prt_list_count :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_count_wrong_x)
  else $error("an entry's listed waiters differ from those it took and has not handed");

  a_fv_prt_list_length :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_length_wrong_x)
  else $error("an entry has handed out more waiters than it took, or took more than exist");

  a_fv_prt_waiter_total :
  assert property (@(posedge clk) disable iff (!rst_n) twin_total_x == WAITERS)
  else $error("waiters listed, in flight and free add up to %0d", twin_total_x);

  a_fv_prt_list_link :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_link_wrong_x)
  else $error("a waiter's link does not lead to the next waiter of its list");

  a_fv_prt_list_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_tail_wrong_x)
  else $error("an entry's tail is not the last waiter of its list");

  a_fv_prt_list_head :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_head_wrong_x)
  else $error("an entry not yet walked does not start at its first waiter");

  a_fv_prt_offer :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_offer_wrong_x)
  else $error("offered waiter %0d is not the next waiter of entry %0d", offer_waiter_q,
              offer_entry_q);

  a_fv_prt_walk_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_walk_incomplete_x)
  else $error("an entry is walked before it is complete");

  a_fv_prt_walk_end :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_walk_end_wrong_x)
  else $error("a walked entry is live without its last replay in flight");

  a_fv_prt_flight_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_flight_entry_wrong_x)
  else $error("a replay in flight belongs to an entry that is not being walked");

  a_fv_prt_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    lkp_prt_release_t2 |-> twin_live_x[lkp_prt_release_entry_t2] &&
      entry_taken_q[lkp_prt_release_entry_t2] && !twin_offered_x[lkp_prt_release_entry_t2] &&
      twin_handed_q[lkp_prt_release_entry_t2] == twin_length_q[lkp_prt_release_entry_t2])
  else $error("entry %0d retires before every waiter has left", lkp_prt_release_entry_t2);

  // Choices of the current cycle
  a_fv_prt_push :
  assert property (@(posedge clk) disable iff (!rst_n) waiter_push |->
    waiter_free_q[free_waiter_t2] &&
      (!tag_prt_allocate_t2 || !twin_live_x[push_entry]) &&
      (!tag_prt_merge_t2 || (twin_live_x[push_entry] && !entry_taken_q[push_entry] &&
         $onehot(match_t2) && match_tail_t2 == entry_tail_q[push_entry])))
  else $error("waiter %0d pushed into entry %0d, which cannot take it", free_waiter_t2, push_entry);

  a_fv_prt_start :
  assert property (@(posedge clk) disable iff (!rst_n) replay_start |->
    twin_ready_x[replay_entry] && start_head == entry_head_q[replay_entry] &&
      start_tail == entry_tail_q[replay_entry])
  else $error("walk of entry %0d started while it is not complete and waiting", replay_entry);

  // ==========================================================================
  // Replay turns
  // ==========================================================================

  // Walks of other entries started while an entry is complete and waiting
  // for its own. The distance is the entry's place after the last one
  // started, 1 to PRT_ENTRIES.
  turn_t [PRT_ENTRIES-1:0] twin_passed_q;
  logic                    twin_ready_any_q;
  logic                    twin_turn_wrong_x;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_passed_q    <= '0;
      twin_ready_any_q <= 1'b0;
    end else begin
      twin_ready_any_q <= twin_ready_x != '0;
      for (int e = 0; e < PRT_ENTRIES; e++) begin
        if (!twin_ready_x[e]) begin
          twin_passed_q[e] <= '0;
        end else if (replay_start && (replay_entry != entry_t'(e))) begin
          twin_passed_q[e] <= twin_passed_q[e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    twin_turn_wrong_x = 1'b0;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      turn_t distance;
      distance = turn_t'(entry_t'(entry_t'(e) - offer_entry_q - 1'b1)) + 1'b1;
      twin_turn_wrong_x |= twin_ready_x[e] &&
          (int'(twin_passed_q[e]) + int'(distance) > PRT_ENTRIES);
    end
  end

  a_fv_prt_replay_busy :
  assert property (@(posedge clk) disable iff (!rst_n) twin_ready_any_q |-> offer_valid_q)
  else $error("no replay offered while a complete entry waits");

  a_fv_prt_replay_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_turn_wrong_x)
  else $error("a complete entry passed over by %0d walks", PRT_ENTRIES);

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
