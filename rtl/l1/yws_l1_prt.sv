// ============================================================================
// yws_l1_prt.sv : pending-request table, waiter lists and replays
// ============================================================================

module yws_l1_prt
  import yws_l1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup at T1
    input logic  lkp_prt_valid_t1,
    input line_t lkp_prt_line_t1,

    // Access at T2
    input logic       lkp_prt_valid_t2,
    input line_t      lkp_prt_line_t2,
    input warp_t      lkp_prt_warp_t2,
    input tag_t       lkp_prt_tag_t2,
    input dst_t       lkp_prt_dst_t2,
    input lane_bank_t lkp_prt_bank_t2,
    input logic       lkp_prt_replay_t2,
    input logic       lkp_prt_release_t2,
    input entry_t     lkp_prt_release_entry_t2,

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
    input logic         tag_prt_fence_t2,
    input lane_mask_t   tag_prt_waiter_mask_t2,

    // Entry of the line and free resources
    output logic         prt_tag_entry_hit_t2,
    output logic         prt_tag_entry_closed_t2,
    output logic         prt_tag_entry_complete_t2,
    output way_t         prt_tag_entry_way_t2,
    output sector_mask_t prt_tag_entry_requested_t2,
    output logic         prt_tag_entry_free_t2,
    output logic         prt_tag_waiter_free_t2,
    output logic         prt_tag_entry_spare_t2,
    output logic         prt_tag_waiter_spare_t2,

    // Fill and retirement for the tag unit
    output logic         prt_tag_fill_valid_t2,
    output set_t         prt_tag_fill_set_t2,
    output way_t         prt_tag_fill_way_t2,
    output sector_mask_t prt_tag_fill_sectors_t2,
    output logic         prt_tag_release_t2,
    output set_t         prt_tag_release_set_t2,
    output way_t         prt_tag_release_way_t2,

    // T2 commands
    output entry_t     prt_lkp_read_id_t2,
    output logic       prt_lkp_fill_ok_t2,
    output logic       prt_lkp_fill_protocol_t2,
    output cache_row_t prt_lkp_fill_row_t2,
    output line_t      prt_lkp_fill_line_t2,

    // Replays
    output logic       prt_co_replay_valid_c,
    input  logic       co_prt_replay_ready_c,
    output l1_replay_t prt_co_replay_c
);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic [1:0] {
    ENTRY_FREE   = 2'd0,
    ENTRY_OPEN   = 2'd1,
    ENTRY_CLOSED = 2'd2
  } entry_state_e;

  typedef struct packed {
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    lane_mask_t mask;
    lane_bank_t bank;
  } waiter_record_t;

  localparam int RECORD_BITS = $bits(waiter_record_t);

  typedef logic [PRT_ENTRIES-1:0] entry_mask_t;
  typedef logic [WAITERS-1:0] waiter_mask_t;

  function automatic entry_t entry_index(entry_mask_t onehot);
    entry_t index;
    index = '0;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      index |= onehot[e] ? entry_t'(e) : '0;
    end
    return index;
  endfunction

  function automatic waiter_t waiter_index(waiter_mask_t onehot);
    waiter_t index;
    index = '0;
    for (int w = 0; w < WAITERS; w++) begin
      index |= onehot[w] ? waiter_t'(w) : '0;
    end
    return index;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  entry_state_e [PRT_ENTRIES-1:0] entry_state_q;
  line_t        [PRT_ENTRIES-1:0] entry_line_q;
  way_t         [PRT_ENTRIES-1:0] entry_way_q;
  sector_mask_t [PRT_ENTRIES-1:0] entry_requested_q;
  sector_mask_t [PRT_ENTRIES-1:0] entry_arrived_q;
  waiter_t      [PRT_ENTRIES-1:0] entry_head_q;
  waiter_t      [PRT_ENTRIES-1:0] entry_tail_q;
  entry_mask_t                    entry_taken_q;

  waiter_t      [    WAITERS-1:0] waiter_next_q;
  waiter_mask_t                   waiter_free_q;

  entry_mask_t                    entry_live;
  entry_mask_t                    entry_complete;

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      entry_live[e]     = entry_state_q[e] != ENTRY_FREE;
      entry_complete[e] = (entry_requested_q[e] & ~entry_arrived_q[e]) == '0;
    end
  end

  // ==========================================================================
  // Free entry and waiter
  // ==========================================================================

  entry_mask_t  free_entry_onehot;
  entry_t       free_entry_t2;
  waiter_mask_t free_waiter_onehot;
  waiter_t      free_waiter_t2;

  yws_lowest_set #(
      .N(PRT_ENTRIES)
  ) u_free_entry (
      .set_request_x(~entry_live),
      .set_lowest_x (free_entry_onehot),
      .set_any_x    (prt_tag_entry_free_t2)
  );

  yws_lowest_set #(
      .N(WAITERS)
  ) u_free_waiter (
      .set_request_x(waiter_free_q),
      .set_lowest_x (free_waiter_onehot),
      .set_any_x    (prt_tag_waiter_free_t2)
  );

  assign free_entry_t2  = entry_index(free_entry_onehot);
  assign free_waiter_t2 = waiter_index(free_waiter_onehot);

  // ==========================================================================
  // T1 lookup with forwarding
  // ==========================================================================

  // An entry allocated at T2 matches the line at T1 by its new line, and an
  // entry retired at T2 matches nothing.
  entry_mask_t match_t1;
  entry_mask_t match_t2;
  entry_mask_t release_onehot_t2;
  logic        same_line_t1;

  assign same_line_t1 = (lkp_prt_line_t1 == lkp_prt_line_t2);

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      release_onehot_t2[e] = lkp_prt_release_t2 && (lkp_prt_release_entry_t2 == entry_t'(e));
      match_t1[e] = entry_live[e] && !release_onehot_t2[e] && (entry_line_q[e] == lkp_prt_line_t1);
      if (tag_prt_allocate_t2 && free_entry_onehot[e]) begin
        match_t1[e] = same_line_t1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lkp_prt_valid_t1) begin
      match_t2 <= match_t1;
    end
  end

  // ==========================================================================
  // Entry of the line at T2
  // ==========================================================================

  entry_mask_t  match_valid_t2;
  entry_t       match_entry_t2;
  entry_state_e match_state_t2;
  waiter_t      match_tail_t2;

  assign match_valid_t2 = lkp_prt_valid_t2 ? match_t2 : '0;
  assign match_entry_t2 = entry_index(match_valid_t2);

  always_comb begin
    match_state_t2             = ENTRY_FREE;
    match_tail_t2              = '0;
    prt_tag_entry_way_t2       = '0;
    prt_tag_entry_requested_t2 = '0;
    prt_tag_entry_complete_t2  = 1'b0;
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      if (match_valid_t2[e]) begin
        match_state_t2 = entry_state_e'(match_state_t2 | entry_state_q[e]);
        match_tail_t2 |= entry_tail_q[e];
        prt_tag_entry_way_t2 |= entry_way_q[e];
        prt_tag_entry_requested_t2 |= entry_requested_q[e];
        prt_tag_entry_complete_t2 |= entry_complete[e];
      end
    end
  end

  assign prt_tag_entry_hit_t2    = |match_valid_t2;
  assign prt_tag_entry_closed_t2 = match_state_t2 == ENTRY_CLOSED;
  assign prt_lkp_read_id_t2      = prt_tag_entry_hit_t2 ? match_entry_t2 : free_entry_t2;

  // ==========================================================================
  // Fill at T2
  // ==========================================================================

  // The fill is checked against the entry as the previous cycle left it, so
  // a merge of the same cycle, whose sectors it never shares, does not
  // change the outcome.
  entry_state_e fill_state_t2;
  logic         fill_protocol_t2;
  logic         fill_ok_t2;

  assign fill_state_t2 = entry_state_q[lkp_prt_fill_id_t2];
  assign fill_protocol_t2 = lkp_prt_fill_valid_t2 &&
      ((fill_state_t2 == ENTRY_FREE) || entry_complete[lkp_prt_fill_id_t2] ||
       ((lkp_prt_fill_sectors_t2 & ~entry_requested_q[lkp_prt_fill_id_t2]) != '0) ||
       ((lkp_prt_fill_sectors_t2 & entry_arrived_q[lkp_prt_fill_id_t2]) != '0));
  assign fill_ok_t2 = lkp_prt_fill_valid_t2 && !fill_protocol_t2;

  assign prt_tag_fill_valid_t2 = fill_ok_t2 && (fill_state_t2 == ENTRY_OPEN) &&
                                 !lkp_prt_fill_error_t2;
  assign prt_tag_fill_set_t2 = entry_line_q[lkp_prt_fill_id_t2][SET_W-1:0];
  assign prt_tag_fill_way_t2 = entry_way_q[lkp_prt_fill_id_t2];
  assign prt_tag_fill_sectors_t2 = lkp_prt_fill_sectors_t2;

  assign prt_lkp_fill_ok_t2 = fill_ok_t2;
  assign prt_lkp_fill_protocol_t2 = fill_protocol_t2;
  assign prt_lkp_fill_row_t2 = {prt_tag_fill_set_t2, prt_tag_fill_way_t2};
  assign prt_lkp_fill_line_t2 = entry_line_q[lkp_prt_fill_id_t2];

  // ==========================================================================
  // Retirement at T2
  // ==========================================================================

  assign prt_tag_release_t2 = lkp_prt_release_t2;
  assign prt_tag_release_set_t2 = entry_line_q[lkp_prt_release_entry_t2][SET_W-1:0];
  assign prt_tag_release_way_t2 = entry_way_q[lkp_prt_release_entry_t2];

  // ==========================================================================
  // Entry updates
  // ==========================================================================

  logic        waiter_push_t2;
  entry_mask_t replay_pick_onehot;
  logic        replay_start;

  assign waiter_push_t2 = tag_prt_allocate_t2 || tag_prt_merge_t2;

  for (genvar e = 0; e < PRT_ENTRIES; e++) begin : g_entry
    logic         allocate_here;
    logic         merge_here;
    logic         close_here;
    logic         fill_here;
    logic         state_en;
    logic         requested_en;
    logic         arrived_en;
    logic         taken_en;
    entry_state_e state_d;

    assign allocate_here = tag_prt_allocate_t2 && free_entry_onehot[e];
    assign merge_here = tag_prt_merge_t2 && match_valid_t2[e];
    assign close_here    = (tag_prt_close_t2 && match_valid_t2[e]) ||
                           (tag_prt_fence_t2 && (entry_state_q[e] == ENTRY_OPEN));
    assign fill_here = fill_ok_t2 && (lkp_prt_fill_id_t2 == entry_t'(e));
    assign state_en = allocate_here || close_here || release_onehot_t2[e];
    assign requested_en = allocate_here || merge_here;
    assign arrived_en = allocate_here || fill_here;
    assign taken_en = allocate_here || (replay_start && replay_pick_onehot[e]);

    always_comb begin
      if (allocate_here) begin
        state_d = tag_prt_closed_t2 ? ENTRY_CLOSED : ENTRY_OPEN;
      end else if (release_onehot_t2[e]) begin
        state_d = ENTRY_FREE;
      end else begin
        state_d = ENTRY_CLOSED;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_state_q[e]     <= ENTRY_FREE;
        entry_requested_q[e] <= '0;
        entry_arrived_q[e]   <= '0;
        entry_taken_q[e]     <= 1'b0;
      end else begin
        if (state_en) begin
          entry_state_q[e] <= state_d;
        end
        if (requested_en) begin
          entry_requested_q[e] <= allocate_here ? tag_prt_fetch_t2 :
                                                  (entry_requested_q[e] | tag_prt_fetch_t2);
        end
        if (arrived_en) begin
          entry_arrived_q[e] <= allocate_here ? '0 : (entry_arrived_q[e] | lkp_prt_fill_sectors_t2);
        end
        if (taken_en) begin
          entry_taken_q[e] <= !allocate_here;
        end
      end
    end

    // Line, way and list pointers are read only while the entry is live
    always_ff @(posedge clk) begin
      if (allocate_here) begin
        entry_line_q[e] <= lkp_prt_line_t2;
        entry_way_q[e]  <= tag_prt_way_t2;
        entry_head_q[e] <= free_waiter_t2;
      end
      if (allocate_here || merge_here) begin
        entry_tail_q[e] <= free_waiter_t2;
      end
    end
  end

  // ==========================================================================
  // Waiter lists
  // ==========================================================================

  // A merge links the new waiter behind the entry's tail. A waiter is taken
  // at T2 and freed when its replay passes T2.
  logic    replay_valid_t1;
  waiter_t replay_waiter_t1;
  logic    replay_valid_t2;
  waiter_t replay_waiter_t2;
  logic    handshake;

  for (genvar w = 0; w < WAITERS; w++) begin : g_waiter
    logic link_here;
    logic take_here;
    logic free_here;

    assign link_here = tag_prt_merge_t2 && (match_tail_t2 == waiter_t'(w));
    assign take_here = waiter_push_t2 && free_waiter_onehot[w];
    assign free_here = lkp_prt_replay_t2 && replay_valid_t2 && (replay_waiter_t2 == waiter_t'(w));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiter_free_q[w] <= 1'b1;
      end else if (take_here || free_here) begin
        waiter_free_q[w] <= free_here;
      end
    end

    always_ff @(posedge clk) begin
      if (link_here) begin
        waiter_next_q[w] <= free_waiter_t2;
      end
    end
  end

  // Waiter handed to C, followed to T2 so that it is freed there. The
  // coalescer registers a replay access in the cycle it takes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_t1 <= 1'b0;
      replay_valid_t2 <= 1'b0;
    end else begin
      replay_valid_t1 <= handshake;
      replay_valid_t2 <= replay_valid_t1;
    end
  end

  // ==========================================================================
  // Free counts
  // ==========================================================================

  // Kept beside the free masks, so that a second free entry or waiter is a
  // flop compare at T2 and not a second search over the masks
  localparam int ENTRY_COUNT_W = ENTRY_W + 1;
  localparam int WAITER_COUNT_W = WAITER_W + 1;

  logic [ ENTRY_COUNT_W-1:0] entry_free_count_q;
  logic [WAITER_COUNT_W-1:0] waiter_free_count_q;
  logic                      waiter_give_t2;
  logic                      entry_count_en_t2;
  logic                      waiter_count_en_t2;

  assign waiter_give_t2     = lkp_prt_replay_t2 && replay_valid_t2;
  assign entry_count_en_t2  = tag_prt_allocate_t2 != lkp_prt_release_t2;
  assign waiter_count_en_t2 = waiter_push_t2 != waiter_give_t2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_free_count_q  <= ENTRY_COUNT_W'(PRT_ENTRIES);
      waiter_free_count_q <= WAITER_COUNT_W'(WAITERS);
    end else begin
      if (entry_count_en_t2) begin
        entry_free_count_q <= tag_prt_allocate_t2 ? entry_free_count_q - 1'b1 :
                                                    entry_free_count_q + 1'b1;
      end
      if (waiter_count_en_t2) begin
        waiter_free_count_q <= waiter_push_t2 ? waiter_free_count_q - 1'b1 :
                                                waiter_free_count_q + 1'b1;
      end
    end
  end

  assign prt_tag_entry_spare_t2  = |entry_free_count_q[ENTRY_COUNT_W-1:1];
  assign prt_tag_waiter_spare_t2 = |waiter_free_count_q[WAITER_COUNT_W-1:1];

  // ==========================================================================
  // Waiter records
  // ==========================================================================

  waiter_record_t record_t2;
  waiter_record_t offer_record;
  logic           ram_read;
  waiter_t        ram_read_addr;

  always_comb begin
    record_t2.warp = lkp_prt_warp_t2;
    record_t2.tag  = lkp_prt_tag_t2;
    record_t2.dst  = lkp_prt_dst_t2;
    record_t2.mask = tag_prt_waiter_mask_t2;
    record_t2.bank = lkp_prt_bank_t2;
  end

  yws_ram_1r1w #(
      .DEPTH(WAITERS),
      .WIDTH(RECORD_BITS)
  ) u_records (
      .clk           (clk),
      .ram_write     (waiter_push_t2),
      .ram_write_addr(free_waiter_t2),
      .ram_wdata     (record_t2),
      .ram_read      (ram_read),
      .ram_read_addr (ram_read_addr),
      .ram_rdata     (offer_record)
  );

  // ==========================================================================
  // Replay offer
  // ==========================================================================

  // Complete entries are started in turn, the next above the last one
  // started first, so that a stream of low-numbered entries cannot hold back
  // a high one. An entry is walked from its head, one waiter per handshake.
  // The record read for a waiter is offered in the next cycle and held until
  // taken, since the RAM keeps its read data between reads.
  logic        offer_valid_q;
  entry_t      offer_entry_q;
  waiter_t     offer_waiter_q;
  logic        offer_last_q;
  entry_mask_t replay_ready;
  entry_mask_t replay_above;
  entry_mask_t above_onehot;
  entry_mask_t lowest_onehot;
  logic        above_any;
  logic        replay_any;
  entry_t      replay_entry;
  logic        replay_step;
  logic        replay_finish;
  logic        offer_en;
  waiter_t     next_waiter;
  waiter_t     start_head;
  waiter_t     start_tail;

  assign replay_ready = entry_live & entry_complete & ~entry_taken_q;

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      replay_above[e] = replay_ready[e] && (entry_t'(e) > offer_entry_q);
    end
  end

  yws_lowest_set #(
      .N(PRT_ENTRIES)
  ) u_replay_above (
      .set_request_x(replay_above),
      .set_lowest_x (above_onehot),
      .set_any_x    (above_any)
  );

  yws_lowest_set #(
      .N(PRT_ENTRIES)
  ) u_replay_lowest (
      .set_request_x(replay_ready),
      .set_lowest_x (lowest_onehot),
      .set_any_x    (replay_any)
  );

  assign replay_pick_onehot = above_any ? above_onehot : lowest_onehot;
  assign replay_entry       = entry_index(replay_pick_onehot);
  assign handshake          = offer_valid_q && co_prt_replay_ready_c;
  assign replay_step        = handshake && !offer_last_q;
  assign replay_finish      = handshake && offer_last_q;
  assign replay_start       = replay_any && (!offer_valid_q || replay_finish);
  assign offer_en           = replay_start || replay_step;
  assign next_waiter        = waiter_next_q[offer_waiter_q];
  assign start_head         = entry_head_q[replay_entry];
  assign start_tail         = entry_tail_q[replay_entry];
  assign ram_read           = offer_en;
  assign ram_read_addr      = replay_step ? next_waiter : start_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_entry_q <= '0;
    end else begin
      if (offer_en || handshake) begin
        offer_valid_q <= offer_en;
      end
      if (replay_start) begin
        offer_entry_q <= replay_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer_en) begin
      offer_waiter_q <= ram_read_addr;
    end
    if (replay_step) begin
      offer_last_q <= (next_waiter == entry_tail_q[offer_entry_q]);
    end else if (replay_start) begin
      offer_last_q <= (start_head == start_tail);
    end
    if (handshake) begin
      replay_waiter_t1 <= offer_waiter_q;
    end
    if (replay_valid_t1) begin
      replay_waiter_t2 <= replay_waiter_t1;
    end
  end

  always_comb begin
    prt_co_replay_c.entry = offer_entry_q;
    prt_co_replay_c.last  = offer_last_q;
    prt_co_replay_c.warp  = offer_record.warp;
    prt_co_replay_c.tag   = offer_record.tag;
    prt_co_replay_c.dst   = offer_record.dst;
    prt_co_replay_c.mask  = offer_record.mask;
    prt_co_replay_c.bank  = offer_record.bank;
    prt_co_replay_c.row   = {entry_line_q[offer_entry_q][SET_W-1:0], entry_way_q[offer_entry_q]};
  end

  assign prt_co_replay_valid_c = offer_valid_q;

endmodule
