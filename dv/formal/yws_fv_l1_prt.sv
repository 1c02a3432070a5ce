// ============================================================================
// yws_fv_l1_prt.sv : L1 pending-request table proof harness
// ============================================================================

module yws_fv_l1_prt
  import yws_l1_pkg::*;
#(
    localparam int COUNT_W = WAITER_W + 1,
    localparam int TURN_W  = ENTRY_W + 1
) (
    input logic clk,

    // Access at T1 when no replay is there
    input logic         co_lkp_valid_t1,
    input access_kind_e co_lkp_kind_t1,
    input line_t        co_lkp_line_t1,

    // Payload of the access at T2
    input warp_t      lkp_prt_warp_t2,
    input tag_t       lkp_prt_tag_t2,
    input dst_t       lkp_prt_dst_t2,
    input lane_bank_t lkp_prt_bank_t2,

    // Fill at T2
    input logic         lkp_prt_fill_valid_t2,
    input entry_t       lkp_prt_fill_id_t2,
    input sector_mask_t lkp_prt_fill_sectors_t2,
    input logic         lkp_prt_fill_error_t2,

    // Decision of the tag unit
    input logic         tag_prt_allocate_t2,
    input logic         tag_prt_closed_t2,
    input way_t         tag_prt_way_t2,
    input logic         tag_prt_merge_t2,
    input sector_mask_t tag_prt_fetch_t2,
    input logic         tag_prt_close_t2,
    input lane_mask_t   tag_prt_waiter_mask_t2,

    // Replay taken at C
    input logic co_prt_replay_ready_c
);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ TURN_W-1:0] turn_t;

  typedef enum logic [1:0] {
    WAITER_FREE   = 2'd0,
    WAITER_LISTED = 2'd1,
    WAITER_FLIGHT = 2'd2
  } waiter_state_e;

  // Access between C and T2. A replay carries its entry, last flag and the
  // waiter it was taken for.
  typedef struct packed {
    logic         valid;
    access_kind_e kind;
    line_t        line;
    entry_t       entry;
    logic         last;
    waiter_t      waiter;
  } stage_t;

  // The proof sets these sizes by macro
  if ((PRT_ENTRIES != 4) || (ENTRY_W != 2) || (WAITERS != 8) || (WAITER_W != 3)) begin : g_size
    $error("yws_fv_l1_prt: %0d entries and %0d waiters, the proof runs with 4 and 8",
           PRT_ENTRIES, WAITERS);
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ==========================================================================
  // T1 and T2
  // ==========================================================================

  // The coalescer registers a replay in the cycle it takes it, and the
  // access reaches T2 one cycle after T1
  logic       prt_co_replay_valid_c;
  l1_replay_t prt_co_replay_c;
  logic       handshake;
  stage_t     replay_t1_q;
  stage_t     stage_t1;
  stage_t     stage_t2_q;

  assign handshake = prt_co_replay_valid_c && co_prt_replay_ready_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_t1_q.valid <= 1'b0;
      stage_t2_q.valid  <= 1'b0;
    end else begin
      replay_t1_q.valid <= handshake;
      stage_t2_q.valid  <= stage_t1.valid;
    end
    if (handshake) begin
      replay_t1_q.entry  <= prt_co_replay_c.entry;
      replay_t1_q.last   <= prt_co_replay_c.last;
      replay_t1_q.waiter <= dut.offer_waiter_q;
    end
    if (stage_t1.valid) begin
      stage_t2_q.kind   <= stage_t1.kind;
      stage_t2_q.line   <= stage_t1.line;
      stage_t2_q.entry  <= stage_t1.entry;
      stage_t2_q.last   <= stage_t1.last;
      stage_t2_q.waiter <= stage_t1.waiter;
    end
  end

  always_comb begin
    stage_t1      = replay_t1_q;
    stage_t1.kind = ACCESS_REPLAY;
    if (!replay_t1_q.valid) begin
      stage_t1.valid = co_lkp_valid_t1;
      stage_t1.kind  = co_lkp_kind_t1;
      stage_t1.line  = co_lkp_line_t1;
    end
  end

  logic lkp_prt_valid_t1;
  logic lkp_prt_valid_t2;
  logic lkp_prt_replay_t2;
  logic lkp_prt_release_t2;
  logic tag_prt_fence_t2;

  assign lkp_prt_valid_t1   = stage_t1.valid && (stage_t1.kind == ACCESS_GLOBAL);
  assign lkp_prt_valid_t2   = stage_t2_q.valid && (stage_t2_q.kind == ACCESS_GLOBAL);
  assign lkp_prt_replay_t2  = stage_t2_q.valid && (stage_t2_q.kind == ACCESS_REPLAY);
  assign lkp_prt_release_t2 = lkp_prt_replay_t2 && stage_t2_q.last;
  assign tag_prt_fence_t2   = stage_t2_q.valid && (stage_t2_q.kind == ACCESS_FENCE);

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic         prt_tag_entry_hit_t2;
  logic         prt_tag_entry_closed_t2;
  logic         prt_tag_entry_complete_t2;
  way_t         prt_tag_entry_way_t2;
  sector_mask_t prt_tag_entry_requested_t2;
  logic         prt_tag_entry_free_t2;
  logic         prt_tag_waiter_free_t2;
  logic         prt_tag_entry_spare_t2;
  logic         prt_tag_waiter_spare_t2;
  logic         prt_tag_fill_valid_t2;
  set_t         prt_tag_fill_set_t2;
  way_t         prt_tag_fill_way_t2;
  sector_mask_t prt_tag_fill_sectors_t2;
  logic         prt_tag_release_t2;
  set_t         prt_tag_release_set_t2;
  way_t         prt_tag_release_way_t2;
  entry_t       prt_lkp_read_id_t2;
  logic         prt_lkp_fill_ok_t2;
  logic         prt_lkp_fill_protocol_t2;
  cache_row_t   prt_lkp_fill_row_t2;
  line_t        prt_lkp_fill_line_t2;

  yws_l1_prt dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lkp_prt_valid_t1          (lkp_prt_valid_t1),
      .lkp_prt_line_t1           (stage_t1.line),
      .lkp_prt_valid_t2          (lkp_prt_valid_t2),
      .lkp_prt_line_t2           (stage_t2_q.line),
      .lkp_prt_warp_t2           (lkp_prt_warp_t2),
      .lkp_prt_tag_t2            (lkp_prt_tag_t2),
      .lkp_prt_dst_t2            (lkp_prt_dst_t2),
      .lkp_prt_bank_t2           (lkp_prt_bank_t2),
      .lkp_prt_replay_t2         (lkp_prt_replay_t2),
      .lkp_prt_release_t2        (lkp_prt_release_t2),
      .lkp_prt_release_entry_t2  (stage_t2_q.entry),
      .lkp_prt_fill_valid_t2     (lkp_prt_fill_valid_t2),
      .lkp_prt_fill_id_t2        (lkp_prt_fill_id_t2),
      .lkp_prt_fill_sectors_t2   (lkp_prt_fill_sectors_t2),
      .lkp_prt_fill_error_t2     (lkp_prt_fill_error_t2),
      .tag_prt_allocate_t2       (tag_prt_allocate_t2),
      .tag_prt_closed_t2         (tag_prt_closed_t2),
      .tag_prt_way_t2            (tag_prt_way_t2),
      .tag_prt_merge_t2          (tag_prt_merge_t2),
      .tag_prt_fetch_t2          (tag_prt_fetch_t2),
      .tag_prt_close_t2          (tag_prt_close_t2),
      .tag_prt_fence_t2          (tag_prt_fence_t2),
      .tag_prt_waiter_mask_t2    (tag_prt_waiter_mask_t2),
      .prt_tag_entry_hit_t2      (prt_tag_entry_hit_t2),
      .prt_tag_entry_closed_t2   (prt_tag_entry_closed_t2),
      .prt_tag_entry_complete_t2 (prt_tag_entry_complete_t2),
      .prt_tag_entry_way_t2      (prt_tag_entry_way_t2),
      .prt_tag_entry_requested_t2(prt_tag_entry_requested_t2),
      .prt_tag_entry_free_t2     (prt_tag_entry_free_t2),
      .prt_tag_waiter_free_t2    (prt_tag_waiter_free_t2),
      .prt_tag_entry_spare_t2    (prt_tag_entry_spare_t2),
      .prt_tag_waiter_spare_t2   (prt_tag_waiter_spare_t2),
      .prt_tag_fill_valid_t2     (prt_tag_fill_valid_t2),
      .prt_tag_fill_set_t2       (prt_tag_fill_set_t2),
      .prt_tag_fill_way_t2       (prt_tag_fill_way_t2),
      .prt_tag_fill_sectors_t2   (prt_tag_fill_sectors_t2),
      .prt_tag_release_t2        (prt_tag_release_t2),
      .prt_tag_release_set_t2    (prt_tag_release_set_t2),
      .prt_tag_release_way_t2    (prt_tag_release_way_t2),
      .prt_lkp_read_id_t2        (prt_lkp_read_id_t2),
      .prt_lkp_fill_ok_t2        (prt_lkp_fill_ok_t2),
      .prt_lkp_fill_protocol_t2  (prt_lkp_fill_protocol_t2),
      .prt_lkp_fill_row_t2       (prt_lkp_fill_row_t2),
      .prt_lkp_fill_line_t2      (prt_lkp_fill_line_t2),
      .prt_co_replay_valid_c     (prt_co_replay_valid_c),
      .co_prt_replay_ready_c     (co_prt_replay_ready_c),
      .prt_co_replay_c           (prt_co_replay_c)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Decisions of the tag unit
  always_comb begin
    if (rst_n) begin
      assume (co_lkp_kind_t1 != ACCESS_REPLAY);
      if (tag_prt_allocate_t2) begin
        assume (lkp_prt_valid_t2 && !prt_tag_entry_hit_t2);
        assume (prt_tag_entry_free_t2 && prt_tag_waiter_free_t2);
      end
      if (tag_prt_merge_t2) begin
        assume (lkp_prt_valid_t2 && prt_tag_entry_hit_t2 && !prt_tag_entry_closed_t2);
        assume (!prt_tag_entry_complete_t2 && prt_tag_waiter_free_t2);
      end
      if (tag_prt_close_t2) begin
        assume (lkp_prt_valid_t2 && prt_tag_entry_hit_t2);
      end
      assume (!(tag_prt_allocate_t2 && tag_prt_merge_t2));
    end
  end

  // ==========================================================================
  // Waiters as the unit's decisions place them
  // ==========================================================================

  // Each waiter is free, listed in one entry at a position counted from the
  // entry's head, or in flight between C and T2. Each entry counts the
  // waiters it has taken and the waiters it has handed to C.
  waiter_state_e [    WAITERS-1:0] waiter_state_q;
  entry_t        [    WAITERS-1:0] waiter_owner_q;
  count_t        [    WAITERS-1:0] waiter_position_q;
  count_t        [PRT_ENTRIES-1:0] entry_length_q;
  count_t        [PRT_ENTRIES-1:0] entry_handed_q;

  logic                            push;
  entry_t                          push_entry;
  waiter_t                         push_waiter;
  waiter_t                         offer_waiter;
  entry_t                          offer_entry;

  assign push         = tag_prt_allocate_t2 || tag_prt_merge_t2;
  assign push_entry   = tag_prt_allocate_t2 ? dut.free_entry_t2 : dut.match_entry_t2;
  assign push_waiter  = dut.free_waiter_t2;
  assign offer_waiter = dut.offer_waiter_q;
  assign offer_entry  = dut.offer_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiter_state_q <= {WAITERS{WAITER_FREE}};
      entry_length_q <= '0;
      entry_handed_q <= '0;
    end else begin
      if (lkp_prt_replay_t2) begin
        waiter_state_q[stage_t2_q.waiter] <= WAITER_FREE;
      end
      if (handshake) begin
        waiter_state_q[offer_waiter] <= WAITER_FLIGHT;
        entry_handed_q[offer_entry]  <= entry_handed_q[offer_entry] + 1'b1;
      end
      if (push) begin
        waiter_state_q[push_waiter]    <= WAITER_LISTED;
        waiter_owner_q[push_waiter]    <= push_entry;
        waiter_position_q[push_waiter] <= tag_prt_allocate_t2 ? '0 : entry_length_q[push_entry];
        entry_length_q[push_entry] <= tag_prt_allocate_t2 ? count_t'(1) :
                                                            entry_length_q[push_entry] + 1'b1;
        if (tag_prt_allocate_t2) begin
          entry_handed_q[push_entry] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Watched entry
  // ==========================================================================

  // Free initial value, held
  entry_t watch_entry;

  always_ff @(posedge clk) begin
    watch_entry <= watch_entry;
  end

  // Walks of other entries started while the watched entry is complete and
  // waiting for its own
  logic  watch_ready;
  logic  ready_any_q;
  turn_t passed_q;
  turn_t distance;

  assign watch_ready = dut.replay_ready[watch_entry];
  assign distance    = turn_t'(entry_t'(watch_entry - offer_entry - 1'b1)) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_q    <= '0;
      ready_any_q <= 1'b0;
    end else begin
      ready_any_q <= dut.replay_any;
      if (!watch_ready) begin
        passed_q <= '0;
      end else if (dut.replay_start && (dut.replay_entry != watch_entry)) begin
        passed_q <= passed_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [PRT_ENTRIES-1:0] live;
  logic [PRT_ENTRIES-1:0] taken;
  logic [PRT_ENTRIES-1:0] complete;
  logic [PRT_ENTRIES-1:0] match_now_t2;
  logic [PRT_ENTRIES-1:0] offered;
  logic [PRT_ENTRIES-1:0] last_in_flight;
  logic [PRT_ENTRIES-1:0] in_flight;
  logic [    WAITERS-1:0] listed;
  logic                   replay_t1;

  assign replay_t1 = replay_t1_q.valid;

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      live[e]         = dut.entry_state_q[e] != 2'd0;
      taken[e]        = dut.entry_taken_q[e];
      complete[e]     = dut.entry_complete[e];
      match_now_t2[e] = live[e] && (dut.entry_line_q[e] == stage_t2_q.line);
      offered[e]      = dut.offer_valid_q && (offer_entry == entry_t'(e));
      in_flight[e] = (replay_t1 && (replay_t1_q.entry == entry_t'(e))) ||
          (lkp_prt_replay_t2 && (stage_t2_q.entry == entry_t'(e)));
      last_in_flight[e] = (replay_t1 && replay_t1_q.last && (replay_t1_q.entry == entry_t'(e))) ||
          (lkp_prt_replay_t2 && stage_t2_q.last && (stage_t2_q.entry == entry_t'(e)));
    end
    for (int w = 0; w < WAITERS; w++) begin
      listed[w] = waiter_state_q[w] == WAITER_LISTED;
    end
  end

  logic free_wrong;
  logic flight_wrong;
  logic owner_wrong;
  logic position_twice;
  logic link_wrong;
  logic tail_wrong;
  logic head_wrong;
  logic offer_wrong;
  logic walk_incomplete;
  logic walk_end_wrong;
  logic flight_entry_wrong;
  logic line_twice;

  always_comb begin
    free_wrong         = 1'b0;
    flight_wrong       = 1'b0;
    owner_wrong        = 1'b0;
    position_twice     = 1'b0;
    link_wrong         = 1'b0;
    tail_wrong         = 1'b0;
    head_wrong         = 1'b0;
    walk_incomplete    = 1'b0;
    walk_end_wrong     = 1'b0;
    flight_entry_wrong = 1'b0;
    line_twice         = 1'b0;

    // Free, listed and in flight
    for (int w = 0; w < WAITERS; w++) begin
      logic in_stage;
      in_stage = (replay_t1 && (replay_t1_q.waiter == waiter_t'(w))) ||
                 (lkp_prt_replay_t2 && (stage_t2_q.waiter == waiter_t'(w)));
      free_wrong |= dut.waiter_free_q[w] != (waiter_state_q[w] == WAITER_FREE);
      flight_wrong |= (waiter_state_q[w] == WAITER_FLIGHT) != in_stage;
      flight_wrong |= waiter_state_q[w] == 2'd3;
    end
    flight_wrong |= replay_t1 && lkp_prt_replay_t2 && (replay_t1_q.waiter == stage_t2_q.waiter);
    flight_wrong |= (dut.replay_valid_t1 != replay_t1) || (dut.replay_valid_t2 != lkp_prt_replay_t2);
    flight_wrong |= replay_t1 && (dut.replay_waiter_t1 != replay_t1_q.waiter);
    flight_wrong |= lkp_prt_replay_t2 && (dut.replay_waiter_t2 != stage_t2_q.waiter);
    flight_wrong |= lkp_prt_release_t2 != (lkp_prt_replay_t2 && stage_t2_q.last);

    // Lists
    for (int w = 0; w < WAITERS; w++) begin
      entry_t  owner;
      count_t  position;
      waiter_t next;
      owner    = waiter_owner_q[w];
      position = waiter_position_q[w];
      next     = dut.waiter_next_q[w];
      if (listed[w]) begin
        owner_wrong |= !live[owner] || (position < entry_handed_q[owner]) ||
            (position >= entry_length_q[owner]);
        if (position + 1'b1 < entry_length_q[owner]) begin
          link_wrong |= !listed[next] || (waiter_owner_q[next] != owner) ||
              (waiter_position_q[next] != position + 1'b1);
        end
        for (int v = w + 1; v < WAITERS; v++) begin
          position_twice |= listed[v] && (waiter_owner_q[v] == owner) &&
              (waiter_position_q[v] == position);
        end
      end
    end

    // Entries
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      waiter_t tail;
      waiter_t head;
      tail = dut.entry_tail_q[e];
      head = dut.entry_head_q[e];
      if (live[e] && (entry_length_q[e] > entry_handed_q[e])) begin
        tail_wrong |= !listed[tail] || (waiter_owner_q[tail] != entry_t'(e)) ||
            (waiter_position_q[tail] != entry_length_q[e] - 1'b1);
      end
      if (live[e] && !taken[e]) begin
        head_wrong |= (entry_handed_q[e] != '0) || (entry_length_q[e] == '0) || !listed[head] ||
            (waiter_owner_q[head] != entry_t'(e)) || (waiter_position_q[head] != '0);
      end
      walk_incomplete |= live[e] && taken[e] && !complete[e];
      if (live[e] && taken[e] && !offered[e]) begin
        walk_end_wrong |= (entry_handed_q[e] != entry_length_q[e]) || !last_in_flight[e];
      end
      if (in_flight[e]) begin
        flight_entry_wrong |= !live[e] || !taken[e];
      end
      if (last_in_flight[e]) begin
        flight_entry_wrong |= offered[e];
      end
      for (int f = e + 1; f < PRT_ENTRIES; f++) begin
        line_twice |= live[e] && live[f] && (dut.entry_line_q[e] == dut.entry_line_q[f]);
      end
    end
    flight_entry_wrong |= replay_t1 && lkp_prt_replay_t2 && stage_t2_q.last &&
        (replay_t1_q.entry == stage_t2_q.entry);
  end

  // The offered waiter is the next one of its entry
  always_comb begin
    offer_wrong = 1'b0;
    if (dut.offer_valid_q) begin
      offer_wrong = !live[offer_entry] || !taken[offer_entry] || !listed[offer_waiter] ||
          (waiter_owner_q[offer_waiter] != offer_entry) ||
          (waiter_position_q[offer_waiter] != entry_handed_q[offer_entry]) ||
          (dut.offer_last_q != (entry_handed_q[offer_entry] + 1'b1 == entry_length_q[offer_entry]));
    end
  end

  // Facts about the choices of the current cycle. Stated as assertions, so
  // that the induction step may take them for its first cycle.
  logic push_wrong;
  logic start_wrong;
  logic match_one;

  assign match_one = (dut.match_valid_t2 != '0) &&
                     ((dut.match_valid_t2 & (dut.match_valid_t2 - 1'b1)) == '0);

  assign push_wrong = push && (!dut.waiter_free_q[push_waiter] ||
      (tag_prt_allocate_t2 && live[push_entry]) ||
      (tag_prt_merge_t2 && (!live[push_entry] || taken[push_entry] || !match_one ||
                            (dut.match_tail_t2 != dut.entry_tail_q[push_entry]))));
  assign start_wrong = dut.replay_start && (!live[dut.replay_entry] || taken[dut.replay_entry] ||
      !complete[dut.replay_entry] || (dut.start_head != dut.entry_head_q[dut.replay_entry]) ||
      (dut.start_tail != dut.entry_tail_q[dut.replay_entry]));

  // Listed waiters of each entry, counted
  logic count_wrong;

  always_comb begin
    count_wrong = 1'b0;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      count_t listed_count;
      listed_count = '0;
      for (int w = 0; w < WAITERS; w++) begin
        listed_count += count_t'(listed[w] && (waiter_owner_q[w] == entry_t'(e)));
      end
      if (live[e]) begin
        count_wrong |= (entry_handed_q[e] > entry_length_q[e]) ||
            (listed_count != entry_length_q[e] - entry_handed_q[e]);
      end
    end
  end

  logic release_early;

  assign release_early = lkp_prt_release_t2 &&
      (!live[stage_t2_q.entry] || !taken[stage_t2_q.entry] || offered[stage_t2_q.entry] ||
       (entry_handed_q[stage_t2_q.entry] != entry_length_q[stage_t2_q.entry]));

  // The list task takes the line properties, which the line task proves
  // without them, as given
  always_comb begin
    if (rst_n) begin
`ifdef YWS_FV_PRT_LISTS
      a_fv_prt_waiter_free : assert (!free_wrong);
      a_fv_prt_waiter_flight : assert (!flight_wrong);
      a_fv_prt_list_owner : assert (!owner_wrong);
      a_fv_prt_list_unique : assert (!position_twice);
      a_fv_prt_list_count : assert (!count_wrong);
      a_fv_prt_list_link : assert (!link_wrong);
      a_fv_prt_list_tail : assert (!tail_wrong);
      a_fv_prt_list_head : assert (!head_wrong);
      a_fv_prt_offer : assert (!offer_wrong);
      a_fv_prt_walk_complete : assert (!walk_incomplete);
      a_fv_prt_walk_end : assert (!walk_end_wrong);
      a_fv_prt_flight_entry : assert (!flight_entry_wrong);
      a_fv_prt_release_drained : assert (!release_early);
      a_fv_prt_push : assert (!push_wrong);
      a_fv_prt_start : assert (!start_wrong);
      assume (!line_twice);
      if (lkp_prt_valid_t2) begin
        assume (dut.match_t2 == match_now_t2);
      end
`endif
`ifdef YWS_FV_PRT_LINES
      a_line_one_entry : assert (!line_twice);
      if (lkp_prt_valid_t2) begin
        a_match_forwarded : assert (dut.match_t2 == match_now_t2);
      end
`endif
`ifdef YWS_FV_PRT_TURNS
      a_fv_prt_replay_busy : assert (!ready_any_q || dut.offer_valid_q);
      a_fv_prt_replay_turn : assert (!watch_ready ||
                                      (int'(passed_q) + int'(distance) <= PRT_ENTRIES));
`endif
    end
  end

endmodule
