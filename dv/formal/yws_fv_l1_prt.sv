// ============================================================================
// yws_fv_l1_prt.sv : L1 pending-request table proof harness
// ============================================================================

module yws_fv_l1_prt
  import yws_l1_pkg::*;
#(
    localparam int COUNT_W = WAITER_W + 1,
    localparam int TURN_W  = ENTRY_W + 1,
    localparam int SUM_W   = COUNT_W + ENTRY_W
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
  typedef logic [  SUM_W-1:0] sum_t;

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

  // The proof sets these sizes by macro. The count trees need powers of two.
  if ((PRT_ENTRIES != (1 << ENTRY_W)) || (WAITERS != (1 << WAITER_W)) || (PRT_ENTRIES < 4) ||
      (WAITERS < 8)) begin : g_size
    $error("yws_fv_l1_prt: %0d entries and %0d waiters, the proof needs powers of two from 4 and 8",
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
  logic                            give;

  assign push         = tag_prt_allocate_t2 || tag_prt_merge_t2;
  assign push_entry   = tag_prt_allocate_t2 ? dut.free_entry_t2 : dut.match_entry_t2;
  assign push_waiter  = dut.free_waiter_t2;
  assign offer_waiter = dut.offer_waiter_q;
  assign offer_entry  = dut.offer_entry_q;
  assign give         = lkp_prt_replay_t2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiter_state_q <= {WAITERS{WAITER_FREE}};
      entry_length_q <= '0;
      entry_handed_q <= '0;
    end else begin
      if (give) begin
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
  // Unit state by index
  // ==========================================================================

  logic    [PRT_ENTRIES-1:0] live;
  logic    [PRT_ENTRIES-1:0] taken;
  logic    [PRT_ENTRIES-1:0] complete;
  logic    [PRT_ENTRIES-1:0] offered;
  logic    [PRT_ENTRIES-1:0] in_flight;
  logic    [PRT_ENTRIES-1:0] last_in_flight;
  logic    [PRT_ENTRIES-1:0] match_now_t2;
  waiter_t [PRT_ENTRIES-1:0] entry_head;
  waiter_t [PRT_ENTRIES-1:0] entry_tail;
  logic    [    WAITERS-1:0] listed;
  logic    [    WAITERS-1:0] in_stage;
  logic    [    WAITERS-1:0] waiter_free;
  waiter_t [    WAITERS-1:0] waiter_next;
  logic                      replay_t1;

  assign replay_t1   = replay_t1_q.valid;
  assign entry_head  = dut.entry_head_q;
  assign entry_tail  = dut.entry_tail_q;
  assign waiter_free = dut.waiter_free_q;
  assign waiter_next = dut.waiter_next_q;

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      live[e]         = dut.entry_state_q[e] != 2'd0;
      taken[e]        = dut.entry_taken_q[e];
      complete[e]     = dut.entry_complete[e];
      match_now_t2[e] = live[e] && (dut.entry_line_q[e] == stage_t2_q.line);
      offered[e]      = dut.offer_valid_q && (offer_entry == entry_t'(e));
      in_flight[e] = (replay_t1 && (replay_t1_q.entry == entry_t'(e))) ||
          (give && (stage_t2_q.entry == entry_t'(e)));
      last_in_flight[e] = (replay_t1 && replay_t1_q.last && (replay_t1_q.entry == entry_t'(e))) ||
          (give && stage_t2_q.last && (stage_t2_q.entry == entry_t'(e)));
    end
    for (int w = 0; w < WAITERS; w++) begin
      listed[w]   = waiter_state_q[w] == WAITER_LISTED;
      in_stage[w] = (replay_t1 && (replay_t1_q.waiter == waiter_t'(w))) ||
          (give && (stage_t2_q.waiter == waiter_t'(w)));
    end
  end

  // ==========================================================================
  // Count trees
  // ==========================================================================

  // A sum over every waiter or entry changes at one or two indices per cycle,
  // and SAT solvers prove such a sum slowly as one adder. Each node of a
  // binary tree is therefore a register of its own, stepped by the events of
  // its leaves and checked against its two children. Node 1 is the root and
  // the children of node n are 2n and 2n + 1, the last level being the leaves.
  // The free tree counts free waiters, the entry tree the waiters each entry
  // has taken and not handed out, and the list tree the listed waiters of the
  // watched entry.
  entry_t watch_entry;

  sum_t   [PRT_ENTRIES-1:0] entry_leaf;
  count_t [    WAITERS-1:1] free_node_q;
  sum_t   [PRT_ENTRIES-1:1] entry_node_q;
  count_t [    WAITERS-1:1] list_node_q;
  logic   [    WAITERS-1:1] free_node_ok;
  logic   [    WAITERS-1:1] list_node_ok;
  logic   [PRT_ENTRIES-1:1] entry_node_ok;

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      entry_leaf[e] = live[e] ? sum_t'(entry_length_q[e] - entry_handed_q[e]) : '0;
    end
  end

  for (genvar n = 1; n < WAITERS; n++) begin : g_waiter_node
    localparam int DEPTH = $clog2(n + 1) - 1;
    localparam int SHIFT = WAITER_W - DEPTH;
    localparam int INDEX = n - (1 << DEPTH);

    logic   take_here;
    logic   give_here;
    logic   list_here;
    logic   hand_here;
    count_t free_low;
    count_t free_high;
    count_t list_low;
    count_t list_high;

    assign take_here = push && ((int'(push_waiter) >> SHIFT) == INDEX);
    assign give_here = give && ((int'(stage_t2_q.waiter) >> SHIFT) == INDEX);
    assign list_here = push && (push_entry == watch_entry) &&
                       ((int'(push_waiter) >> SHIFT) == INDEX);
    assign hand_here = handshake && (offer_entry == watch_entry) &&
                       ((int'(offer_waiter) >> SHIFT) == INDEX);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        free_node_q[n] <= count_t'(1 << SHIFT);
        list_node_q[n] <= '0;
      end else begin
        if (take_here != give_here) begin
          free_node_q[n] <= take_here ? free_node_q[n] - 1'b1 : free_node_q[n] + 1'b1;
        end
        if (list_here != hand_here) begin
          list_node_q[n] <= list_here ? list_node_q[n] + 1'b1 : list_node_q[n] - 1'b1;
        end
      end
    end

    // Children, nodes or leaves
    if (SHIFT > 1) begin : g_inner
      assign free_low  = free_node_q[2*n];
      assign free_high = free_node_q[2*n+1];
      assign list_low  = list_node_q[2*n];
      assign list_high = list_node_q[2*n+1];
    end else begin : g_last
      assign free_low  = count_t'(waiter_free[2*n-WAITERS]);
      assign free_high = count_t'(waiter_free[2*n+1-WAITERS]);
      assign list_low  = count_t'(listed[2*n-WAITERS] &&
                                  (waiter_owner_q[2*n-WAITERS] == watch_entry));
      assign list_high = count_t'(listed[2*n+1-WAITERS] &&
                                  (waiter_owner_q[2*n+1-WAITERS] == watch_entry));
    end

    assign free_node_ok[n] = (free_node_q[n] == free_low + free_high) &&
                             (int'(free_node_q[n]) <= (1 << SHIFT));
    assign list_node_ok[n] = (list_node_q[n] == list_low + list_high) &&
                             (int'(list_node_q[n]) <= (1 << SHIFT));
  end

  for (genvar n = 1; n < PRT_ENTRIES; n++) begin : g_entry_node
    localparam int DEPTH = $clog2(n + 1) - 1;
    localparam int SHIFT = ENTRY_W - DEPTH;
    localparam int INDEX = n - (1 << DEPTH);

    logic push_here;
    logic hand_here;
    sum_t low;
    sum_t high;

    assign push_here = push && ((int'(push_entry) >> SHIFT) == INDEX);
    assign hand_here = handshake && ((int'(offer_entry) >> SHIFT) == INDEX);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_node_q[n] <= '0;
      end else if (push_here != hand_here) begin
        entry_node_q[n] <= push_here ? entry_node_q[n] + 1'b1 : entry_node_q[n] - 1'b1;
      end
    end

    if (SHIFT > 1) begin : g_inner
      assign low  = entry_node_q[2*n];
      assign high = entry_node_q[2*n+1];
    end else begin : g_last
      assign low  = entry_leaf[2*n-PRT_ENTRIES];
      assign high = entry_leaf[2*n+1-PRT_ENTRIES];
    end

    assign entry_node_ok[n] = entry_node_q[n] == low + high;
  end

  // ==========================================================================
  // Watched indices
  // ==========================================================================

  // Free initial values, held, so that a property stated at a watched index
  // holds at every index
  waiter_t watch_waiter;
  waiter_t watch_other;
  entry_t  watch_other_entry;

  always_ff @(posedge clk) begin
    watch_entry       <= watch_entry;
    watch_waiter      <= watch_waiter;
    watch_other       <= watch_other;
    watch_other_entry <= watch_other_entry;
  end

  // ==========================================================================
  // Properties by index
  // ==========================================================================

  // Waiter w
  function automatic logic free_ok(waiter_t w);
    return waiter_free[w] == (waiter_state_q[w] == WAITER_FREE);
  endfunction

  function automatic logic flight_ok(waiter_t w);
    return ((waiter_state_q[w] == WAITER_FLIGHT) == in_stage[w]) && (waiter_state_q[w] != 2'd3);
  endfunction

  function automatic logic owner_ok(waiter_t w);
    entry_t owner;
    owner = waiter_owner_q[w];
    return !listed[w] || (live[owner] && (waiter_position_q[w] >= entry_handed_q[owner]) &&
                          (waiter_position_q[w] < entry_length_q[owner]));
  endfunction

  function automatic logic link_ok(waiter_t w);
    entry_t  owner;
    waiter_t next;
    owner = waiter_owner_q[w];
    next  = waiter_next[w];
    return !listed[w] || (waiter_position_q[w] + 1'b1 >= entry_length_q[owner]) ||
        (listed[next] && (waiter_owner_q[next] == owner) &&
         (waiter_position_q[next] == waiter_position_q[w] + 1'b1));
  endfunction

  // Waiters w and v
  function automatic logic unique_ok(waiter_t w, waiter_t v);
    return (w == v) || !listed[w] || !listed[v] || (waiter_owner_q[w] != waiter_owner_q[v]) ||
        (waiter_position_q[w] != waiter_position_q[v]);
  endfunction

  // Entry e
  function automatic logic tail_ok(entry_t e);
    waiter_t tail;
    tail = entry_tail[e];
    return !live[e] || (entry_length_q[e] <= entry_handed_q[e]) ||
        (listed[tail] && (waiter_owner_q[tail] == e) &&
         (waiter_position_q[tail] == entry_length_q[e] - 1'b1));
  endfunction

  function automatic logic head_ok(entry_t e);
    waiter_t head;
    head = entry_head[e];
    return !live[e] || taken[e] ||
        ((entry_handed_q[e] == '0) && (entry_length_q[e] != '0) && listed[head] &&
         (waiter_owner_q[head] == e) && (waiter_position_q[head] == '0));
  endfunction

  function automatic logic walk_complete_ok(entry_t e);
    return !(live[e] && taken[e] && !complete[e]);
  endfunction

  function automatic logic walk_end_ok(entry_t e);
    return !live[e] || !taken[e] || offered[e] ||
        ((entry_handed_q[e] == entry_length_q[e]) && last_in_flight[e]);
  endfunction

  function automatic logic flight_entry_ok(entry_t e);
    return (!in_flight[e] || (live[e] && taken[e])) && (!last_in_flight[e] || !offered[e]);
  endfunction

  function automatic logic length_ok(entry_t e);
    return !live[e] || ((entry_handed_q[e] <= entry_length_q[e]) &&
                        (int'(entry_length_q[e]) <= WAITERS));
  endfunction

  // Entries e and f
  function automatic logic line_ok(entry_t e, entry_t f);
    return (e == f) || !live[e] || !live[f] || (dut.entry_line_q[e] != dut.entry_line_q[f]);
  endfunction

  function automatic logic match_ok(entry_t e);
    return !lkp_prt_valid_t2 || (dut.match_t2[e] == match_now_t2[e]);
  endfunction

  // ==========================================================================
  // Properties of the whole unit
  // ==========================================================================

  logic stage_ok;
  logic stage_entry_ok;
  logic offer_ok;
  logic release_ok;
  logic push_ok;
  logic start_ok;
  logic total_ok;
  logic match_one;

  assign match_one = (dut.match_valid_t2 != '0) &&
                     ((dut.match_valid_t2 & (dut.match_valid_t2 - 1'b1)) == '0);

  // Waiters in flight as the unit tracks them
  assign stage_ok = !(replay_t1 && give && (replay_t1_q.waiter == stage_t2_q.waiter)) &&
      (dut.replay_valid_t1 == replay_t1) && (dut.replay_valid_t2 == give) &&
      (!replay_t1 || (dut.replay_waiter_t1 == replay_t1_q.waiter)) &&
      (!give || (dut.replay_waiter_t2 == stage_t2_q.waiter));

  assign stage_entry_ok = !(replay_t1 && give && stage_t2_q.last &&
                            (replay_t1_q.entry == stage_t2_q.entry));

  // The offered waiter is the next one of its entry
  assign offer_ok = !dut.offer_valid_q ||
      (live[offer_entry] && taken[offer_entry] && listed[offer_waiter] &&
       (waiter_owner_q[offer_waiter] == offer_entry) &&
       (waiter_position_q[offer_waiter] == entry_handed_q[offer_entry]) &&
       (dut.offer_last_q == (entry_handed_q[offer_entry] + 1'b1 == entry_length_q[offer_entry])));

  assign release_ok = !lkp_prt_release_t2 ||
      (live[stage_t2_q.entry] && taken[stage_t2_q.entry] && !offered[stage_t2_q.entry] &&
       (entry_handed_q[stage_t2_q.entry] == entry_length_q[stage_t2_q.entry]));

  // Choices of the current cycle. Stated as properties, so that the
  // induction step may take them for its first cycle.
  assign push_ok = !push || (waiter_free[push_waiter] &&
      !(tag_prt_allocate_t2 && live[push_entry]) &&
      !(tag_prt_merge_t2 && (!live[push_entry] || taken[push_entry] || !match_one ||
                             (dut.match_tail_t2 != entry_tail[push_entry]))));

  assign start_ok = !dut.replay_start ||
      (live[dut.replay_entry] && !taken[dut.replay_entry] && complete[dut.replay_entry] &&
       (dut.start_head == entry_head[dut.replay_entry]) &&
       (dut.start_tail == entry_tail[dut.replay_entry]));

  // Waiters taken and not handed out, in flight and free add up to all
  assign total_ok = (&free_node_ok) && (&entry_node_ok) &&
      (int'(entry_node_q[1]) + int'(replay_t1) + int'(give) + int'(free_node_q[1]) == WAITERS);

  // ==========================================================================
  // Facts of the previous cycle
  // ==========================================================================

  // Each split task proves its own properties at the watched indices and
  // takes every property of the previous cycle as given, at the indices that
  // the cycle's events and the watched indices name. Each property at each
  // index is proved by one task, so together the tasks prove one inductive
  // invariant, and a task never takes a property of its own cycle as given.
  localparam int FACT_WAITERS = 13;

  waiter_t [FACT_WAITERS-1:0] fact_waiter;
  logic                       facts_ok;
  logic                       facts_q;

  always_comb begin
    fact_waiter[0]  = push_waiter;
    fact_waiter[1]  = offer_waiter;
    fact_waiter[2]  = waiter_next[offer_waiter];
    fact_waiter[3]  = replay_t1_q.waiter;
    fact_waiter[4]  = stage_t2_q.waiter;
    fact_waiter[5]  = watch_waiter;
    fact_waiter[6]  = watch_other;
    fact_waiter[7]  = waiter_next[watch_waiter];
    fact_waiter[8]  = entry_tail[waiter_owner_q[watch_waiter]];
    fact_waiter[9]  = entry_tail[watch_entry];
    fact_waiter[10] = entry_head[watch_entry];
    fact_waiter[11] = entry_tail[offer_entry];
    fact_waiter[12] = entry_head[dut.replay_entry];
  end

  always_comb begin
    facts_ok = stage_ok && stage_entry_ok && offer_ok && release_ok && push_ok && start_ok &&
               total_ok;
    for (int i = 0; i < FACT_WAITERS; i++) begin
      facts_ok &= free_ok(fact_waiter[i]) && flight_ok(fact_waiter[i]) &&
                  owner_ok(fact_waiter[i]) && link_ok(fact_waiter[i]);
    end
    facts_ok &= unique_ok(watch_waiter, offer_waiter) &&
                unique_ok(watch_waiter, entry_tail[waiter_owner_q[watch_waiter]]) &&
                unique_ok(waiter_next[offer_waiter], entry_tail[offer_entry]) &&
                unique_ok(entry_head[dut.replay_entry], entry_tail[dut.replay_entry]);
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      facts_ok &= tail_ok(entry_t'(e)) && head_ok(entry_t'(e)) &&
                  walk_complete_ok(entry_t'(e)) && walk_end_ok(entry_t'(e)) &&
                  flight_entry_ok(entry_t'(e)) && length_ok(entry_t'(e));
    end
  end

  always_ff @(posedge clk) begin
    facts_q <= !rst_n || facts_ok;
  end

  // ==========================================================================
  // Whole table
  // ==========================================================================

  // The tasks at 4 entries and 8 waiters state every property at every index
  // in one induction, with the listed waiters of each entry counted directly
  logic table_free_ok;
  logic table_flight_ok;
  logic table_owner_ok;
  logic table_unique_ok;
  logic table_count_ok;
  logic table_link_ok;
  logic table_tail_ok;
  logic table_head_ok;
  logic table_walk_complete_ok;
  logic table_walk_end_ok;
  logic table_flight_entry_ok;
  logic table_line_ok;

  always_comb begin
    table_free_ok   = 1'b1;
    table_flight_ok = stage_ok;
    table_owner_ok  = 1'b1;
    table_unique_ok = 1'b1;
    table_link_ok   = 1'b1;
    for (int w = 0; w < WAITERS; w++) begin
      table_free_ok &= free_ok(waiter_t'(w));
      table_flight_ok &= flight_ok(waiter_t'(w));
      table_owner_ok &= owner_ok(waiter_t'(w));
      table_link_ok &= link_ok(waiter_t'(w));
      for (int v = w + 1; v < WAITERS; v++) begin
        table_unique_ok &= unique_ok(waiter_t'(w), waiter_t'(v));
      end
    end
  end

  always_comb begin
    table_count_ok         = 1'b1;
    table_tail_ok          = 1'b1;
    table_head_ok          = 1'b1;
    table_walk_complete_ok = 1'b1;
    table_walk_end_ok      = 1'b1;
    table_flight_entry_ok  = stage_entry_ok;
    table_line_ok          = 1'b1;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      count_t listed_count;
      listed_count = '0;
      for (int w = 0; w < WAITERS; w++) begin
        listed_count += count_t'(listed[w] && (waiter_owner_q[w] == entry_t'(e)));
      end
      if (live[e]) begin
        table_count_ok &= (entry_handed_q[e] <= entry_length_q[e]) &&
            (listed_count == entry_length_q[e] - entry_handed_q[e]);
      end
      table_tail_ok &= tail_ok(entry_t'(e));
      table_head_ok &= head_ok(entry_t'(e));
      table_walk_complete_ok &= walk_complete_ok(entry_t'(e));
      table_walk_end_ok &= walk_end_ok(entry_t'(e));
      table_flight_entry_ok &= flight_entry_ok(entry_t'(e));
      for (int f = e + 1; f < PRT_ENTRIES; f++) begin
        table_line_ok &= line_ok(entry_t'(e), entry_t'(f));
      end
    end
  end

  // ==========================================================================
  // Replay turns
  // ==========================================================================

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
  // Assertions by task
  // ==========================================================================

  // The list tasks take the line properties, which the line tasks prove
  // without them, as given. The split tasks need only their consequence that
  // a lookup at T2 matches at most one entry, and only a live one.
  always_comb begin
    if (rst_n) begin
`ifdef YWS_FV_PRT_LISTS
      assume (table_line_ok);
      if (lkp_prt_valid_t2) begin
        assume (dut.match_t2 == match_now_t2);
      end
      a_fv_prt_waiter_free : assert (table_free_ok);
      a_fv_prt_waiter_flight : assert (table_flight_ok);
      a_fv_prt_list_owner : assert (table_owner_ok);
      a_fv_prt_list_unique : assert (table_unique_ok);
      a_fv_prt_list_count : assert (table_count_ok);
      a_fv_prt_list_link : assert (table_link_ok);
      a_fv_prt_list_tail : assert (table_tail_ok);
      a_fv_prt_list_head : assert (table_head_ok);
      a_fv_prt_offer : assert (offer_ok);
      a_fv_prt_walk_complete : assert (table_walk_complete_ok);
      a_fv_prt_walk_end : assert (table_walk_end_ok);
      a_fv_prt_flight_entry : assert (table_flight_entry_ok);
      a_fv_prt_release_drained : assert (release_ok);
      a_fv_prt_push : assert (push_ok);
      a_fv_prt_start : assert (start_ok);
`endif
`ifdef YWS_FV_PRT_SPLIT
      assume (facts_q);
      if (lkp_prt_valid_t2) begin
        assume (((dut.match_t2 & (dut.match_t2 - 1'b1)) == '0) &&
                ((dut.match_t2 & ~live) == '0));
      end
`endif
`ifdef YWS_FV_PRT_WAITER
      a_fv_prt_waiter_free : assert (free_ok(watch_waiter));
      a_fv_prt_waiter_flight : assert (flight_ok(watch_waiter));
      a_fv_prt_list_owner : assert (owner_ok(watch_waiter));
      a_fv_prt_list_link : assert (link_ok(watch_waiter));
`endif
`ifdef YWS_FV_PRT_UNIQUE
      a_fv_prt_list_unique : assert (unique_ok(watch_waiter, watch_other));
`endif
`ifdef YWS_FV_PRT_ENTRY
      a_fv_prt_list_tail : assert (tail_ok(watch_entry));
      a_fv_prt_list_head : assert (head_ok(watch_entry));
      a_fv_prt_walk_complete : assert (walk_complete_ok(watch_entry));
      a_fv_prt_walk_end : assert (walk_end_ok(watch_entry));
      a_fv_prt_flight_entry : assert (flight_entry_ok(watch_entry));
      a_fv_prt_list_length : assert (length_ok(watch_entry));
      a_fv_prt_list_count : assert ((&list_node_ok) &&
                                    (list_node_q[1] == count_t'(entry_leaf[watch_entry])));
`endif
`ifdef YWS_FV_PRT_UNIT
      a_fv_prt_waiter_flight : assert (stage_ok);
      a_fv_prt_flight_entry : assert (stage_entry_ok);
      a_fv_prt_offer : assert (offer_ok);
      a_fv_prt_release_drained : assert (release_ok);
      a_fv_prt_push : assert (push_ok);
      a_fv_prt_start : assert (start_ok);
      a_fv_prt_waiter_total : assert (total_ok);
`endif
`ifdef YWS_FV_PRT_LINES
      a_line_one_entry : assert (table_line_ok);
      if (lkp_prt_valid_t2) begin
        a_match_forwarded : assert (dut.match_t2 == match_now_t2);
      end
`endif
`ifdef YWS_FV_PRT_LINE_PAIR
      a_line_one_entry : assert (line_ok(watch_entry, watch_other_entry));
      a_match_forwarded : assert (match_ok(watch_entry) && match_ok(watch_other_entry));
`endif
`ifdef YWS_FV_PRT_TURNS
      a_fv_prt_replay_busy : assert (!ready_any_q || dut.offer_valid_q);
      a_fv_prt_replay_turn : assert (!watch_ready ||
                                      (int'(passed_q) + int'(distance) <= PRT_ENTRIES));
`endif
    end
  end

endmodule
