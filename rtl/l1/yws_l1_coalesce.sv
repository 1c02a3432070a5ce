// ============================================================================
// yws_l1_coalesce.sv : access formation and arbitration at C
// ============================================================================

module yws_l1_coalesce
  import yws_l1_pkg::*;
(
    input logic clk,
    // The bound checker samples rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Head request from A
    input  logic     req_co_valid_a,
    output logic     co_req_ready_a,
    input  l1_areq_t req_co_areq_a,

    // Waiter replay
    input  logic       prt_co_replay_valid_c,
    output logic       co_prt_replay_ready_c,
    input  l1_replay_t prt_co_replay_c,

    // Oldest buffered fill
    input  logic     mem_co_fill_valid_c,
    output logic     co_mem_fill_take_c,
    input  l1_fill_t mem_co_fill_c,

    // Reservations
    input  logic mem_co_slot_ok_c,
    output logic co_mem_slot_take_c,
    input  logic mem_co_writes_idle_c,
    input  logic resp_co_record_ok_c,
    output logic co_resp_record_take_c,
    input  logic resp_co_accept_ok_c,
    output logic co_resp_accept_take_c,

    // Access and fill to T1
    output logic       co_tag_valid_c,
    output l1_access_t co_tag_access_c,
    output logic       co_tag_fill_valid_c,
    output l1_fill_t   co_tag_fill_c,

    // Events
    output l1_co_events_t co_csr_events_c
);

  localparam int LEAVES = 1 << LANE_W;
  localparam int FILL_WAIT_W = $clog2(FILL_WAIT_LIMIT + 1);
  localparam int SECTOR_W = $clog2(SECTORS);

  // ==========================================================================
  // Head request
  // ==========================================================================

  l1_areq_t     head;
  logic         first_q;
  lane_mask_t   remaining_q;
  lane_mask_t   remaining;
  logic         op_global;
  logic         op_shared;
  logic         op_load;
  logic         op_store;
  logic         op_fence;
  access_kind_e head_kind;

  assign head      = req_co_areq_a;
  assign remaining = first_q ? head.mask : remaining_q;

  assign op_global = (head.op == OP_LD) || (head.op == OP_ST) || (head.op == OP_LD_BYPASS);
  assign op_shared = (head.op == OP_LD_SHARED) || (head.op == OP_ST_SHARED);
  assign op_load   = (head.op == OP_LD) || (head.op == OP_LD_SHARED) || (head.op == OP_LD_BYPASS);
  assign op_store  = (head.op == OP_ST) || (head.op == OP_ST_SHARED);
  assign op_fence  = head.op == OP_FENCE;

  // A request with no performed lane takes one empty access
  always_comb begin
    if (op_fence) begin
      head_kind = ACCESS_FENCE;
    end else if (remaining == '0) begin
      head_kind = ACCESS_NONE;
    end else if (op_global) begin
      head_kind = ACCESS_GLOBAL;
    end else if (op_shared) begin
      head_kind = ACCESS_SHARED;
    end else begin
      head_kind = ACCESS_NONE;
    end
  end

  // ==========================================================================
  // Global grouping
  // ==========================================================================

  // Every pair of lanes is compared on its line from the held record, beside
  // the search for the lowest remaining lane, so that only one AND-OR follows
  // the search in the loop.
  lane_matrix_t same_line;
  lane_mask_t   lowest_lane;
  logic         lowest_any_unused;
  lane_mask_t   global_lanes;
  line_t        lowest_line;
  line_t        line_tree         [2*LEAVES];

  for (genvar i = 0; i < NUM_LANES; i++) begin : g_line_row
    for (genvar j = 0; j < NUM_LANES; j++) begin : g_line_column
      if (j < i) begin : g_mirror
        assign same_line[i][j] = same_line[j][i];
      end else begin : g_compare
        assign same_line[i][j] = head.line[i] == head.line[j];
      end
    end
  end

  yws_lowest_set #(
      .N(NUM_LANES)
  ) u_lowest (
      .set_request_x(remaining),
      .set_lowest_x (lowest_lane),
      .set_any_x    (lowest_any_unused)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_global
    assign global_lanes[lane] = remaining[lane] && |(lowest_lane & same_line[lane]);
  end

  // Line of the access, off the loop
  always_comb begin
    line_tree[0] = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      if (leaf < NUM_LANES) begin
        line_tree[LEAVES+leaf] = lowest_lane[leaf] ? head.line[leaf] : '0;
      end else begin
        line_tree[LEAVES+leaf] = '0;
      end
    end
    for (int node = LEAVES - 1; node >= 1; node--) begin
      line_tree[node] = line_tree[2*node] | line_tree[2*node+1];
    end
  end

  assign lowest_line = line_tree[1];

  // ==========================================================================
  // Shared pass
  // ==========================================================================

  // A lane goes when the lowest remaining lane of its bank names its word.
  // Every bank then serves one word per pass, so an N-way conflict takes
  // exactly N passes.
  lane_mask_t shared_lanes;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_shared
    lane_mask_t bank_remaining;
    lane_mask_t bank_lowest;
    logic       bank_any_unused;

    assign bank_remaining = remaining & head.same_bank[lane];

    yws_lowest_set #(
        .N(NUM_LANES)
    ) u_bank_lowest (
        .set_request_x(bank_remaining),
        .set_lowest_x (bank_lowest),
        .set_any_x    (bank_any_unused)
    );

    assign shared_lanes[lane] = remaining[lane] && |(bank_lowest & head.same_word[lane]);
  end

  // ==========================================================================
  // Head access
  // ==========================================================================

  lane_mask_t head_lanes;
  logic       head_last;
  bank_mask_t head_banks;
  line_data_t head_data;

  always_comb begin
    case (head_kind)
      ACCESS_GLOBAL: head_lanes = global_lanes;
      ACCESS_SHARED: head_lanes = shared_lanes;
      default:       head_lanes = '0;
    endcase
  end

  assign head_last = (head_kind == ACCESS_FENCE) || (head_kind == ACCESS_NONE) ||
      ((remaining & ~head_lanes) == '0);

  yws_l1_store_route u_store_route (
      .route_lanes_x    (head_lanes),
      .route_bank_x     (head.bank),
      .route_data_x     (head.data),
      .route_words_x    (head_banks),
      .route_word_data_x(head_data)
  );

  // ==========================================================================
  // Reservations and FENCE
  // ==========================================================================

  // A store in T1 or T2 has not reached the memory side, so its write is
  // not yet counted there.
  logic store_t1_q;
  logic store_t2_q;
  logic fence_clear;
  logic need_accept;
  logic need_record;
  logic need_slot;
  logic head_ok;

  assign fence_clear = mem_co_writes_idle_c && !store_t1_q && !store_t2_q;

  assign need_accept = first_q;
  assign need_record = first_q && op_load;
  assign need_slot = head_kind == ACCESS_GLOBAL;

  assign head_ok = (!need_accept || resp_co_accept_ok_c) &&
      (!need_record || resp_co_record_ok_c) && (!need_slot || mem_co_slot_ok_c) &&
      ((head_kind != ACCESS_FENCE) || fence_clear);

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic       [FILL_WAIT_W-1:0] fill_wait_q;
  logic                         fill_urgent;
  logic                         replay_go;
  logic                         head_go;
  logic                         access_go;
  lane_mask_t                   fill_lanes_head;
  lane_mask_t                   fill_lanes_replay;
  logic                         fill_overlap;
  logic                         fill_go;

  assign fill_urgent = mem_co_fill_valid_c && (fill_wait_q == FILL_WAIT_W'(FILL_WAIT_LIMIT));
  assign replay_go   = !fill_urgent && prt_co_replay_valid_c && resp_co_record_ok_c;
  assign head_go     = !fill_urgent && !replay_go && req_co_valid_a && head_ok;
  assign access_go   = replay_go || head_go;

  // Lanes whose bank the fill writes, from registered inputs only, so the
  // overlap test adds one AND and a reduction behind the grouping.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_fill_lane
    assign fill_lanes_head[lane] = mem_co_fill_c.sectors[head.bank[lane][BANK_W-1-:SECTOR_W]];
    assign fill_lanes_replay[lane] = prt_co_replay_c.mask[lane] &&
        mem_co_fill_c.sectors[prt_co_replay_c.bank[lane][BANK_W-1-:SECTOR_W]];
  end

  assign fill_overlap = replay_go ? |fill_lanes_replay : |(fill_lanes_head & head_lanes);
  assign fill_go = mem_co_fill_valid_c && (fill_urgent || !access_go || !fill_overlap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait_q <= '0;
    end else if (fill_go || !mem_co_fill_valid_c) begin
      fill_wait_q <= '0;
    end else begin
      fill_wait_q <= fill_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Handshakes and takes
  // ==========================================================================

  assign co_req_ready_a        = head_go && head_last;
  assign co_prt_replay_ready_c = replay_go;
  assign co_mem_fill_take_c    = fill_go;
  assign co_mem_slot_take_c    = head_go && need_slot;
  assign co_resp_record_take_c = replay_go || (head_go && need_record);
  assign co_resp_accept_take_c = head_go && need_accept;

  // ==========================================================================
  // Head state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q     <= 1'b1;
      remaining_q <= '0;
    end else if (head_go) begin
      first_q     <= head_last;
      remaining_q <= remaining & ~head_lanes;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_t1_q <= 1'b0;
      store_t2_q <= 1'b0;
    end else begin
      store_t1_q <= head_go && (head_kind == ACCESS_GLOBAL) && (head.op == OP_ST);
      store_t2_q <= store_t1_q;
    end
  end

  // ==========================================================================
  // Access record
  // ==========================================================================

  bank_mask_t replay_banks;
  l1_access_t access_d;
  logic       data_en;

  assign replay_banks = lane_banks(prt_co_replay_c.mask, prt_co_replay_c.bank);

  // Store data is loaded only for stores and is undefined for other kinds
  assign data_en = head_go && op_store;

  always_comb begin
    if (replay_go) begin
      access_d.kind        = ACCESS_REPLAY;
      access_d.op          = OP_LD;
      access_d.warp        = prt_co_replay_c.warp;
      access_d.tag         = prt_co_replay_c.tag;
      access_d.dst         = prt_co_replay_c.dst;
      access_d.first       = 1'b0;
      access_d.last        = 1'b0;
      access_d.mask        = prt_co_replay_c.mask;
      access_d.zero        = '0;
      access_d.line        = '0;
      access_d.sectors     = bank_sectors(replay_banks);
      access_d.bank        = prt_co_replay_c.bank;
      access_d.row         = '0;
      access_d.words       = replay_banks;
      access_d.entry       = prt_co_replay_c.entry;
      access_d.replay_row  = prt_co_replay_c.row;
      access_d.replay_last = prt_co_replay_c.last;
    end else begin
      access_d.kind        = head_kind;
      access_d.op          = head.op;
      access_d.warp        = head.warp;
      access_d.tag         = head.tag;
      access_d.dst         = head.dst;
      access_d.first       = first_q;
      access_d.last        = head_last;
      access_d.mask        = head_lanes;
      access_d.zero        = first_q ? head.zero : '0;
      access_d.line        = (head_kind == ACCESS_GLOBAL) ? lowest_line : '0;
      access_d.sectors     = (head_kind == ACCESS_GLOBAL) ? bank_sectors(head_banks) : '0;
      access_d.bank        = head.bank;
      access_d.row         = head.row;
      access_d.words       = head_banks;
      access_d.entry       = '0;
      access_d.replay_row  = '0;
      access_d.replay_last = 1'b0;
    end
    access_d.data = head_data;
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_tag_valid_c      <= 1'b0;
      co_tag_fill_valid_c <= 1'b0;
      co_csr_events_c     <= '0;
    end else begin
      co_tag_valid_c                <= access_go;
      co_tag_fill_valid_c           <= fill_go;
      co_csr_events_c.access        <= access_go;
      co_csr_events_c.replay        <= replay_go;
      co_csr_events_c.conflict_pass <= head_go && (head_kind == ACCESS_SHARED) && !first_q;
      co_csr_events_c.fence_wait    <= req_co_valid_a && (head_kind == ACCESS_FENCE) && !head_go;
    end
  end

  // Access fields other than the store data
  always_ff @(posedge clk) begin
    if (access_go) begin
      co_tag_access_c.kind        <= access_d.kind;
      co_tag_access_c.op          <= access_d.op;
      co_tag_access_c.warp        <= access_d.warp;
      co_tag_access_c.tag         <= access_d.tag;
      co_tag_access_c.dst         <= access_d.dst;
      co_tag_access_c.first       <= access_d.first;
      co_tag_access_c.last        <= access_d.last;
      co_tag_access_c.mask        <= access_d.mask;
      co_tag_access_c.zero        <= access_d.zero;
      co_tag_access_c.line        <= access_d.line;
      co_tag_access_c.sectors     <= access_d.sectors;
      co_tag_access_c.bank        <= access_d.bank;
      co_tag_access_c.row         <= access_d.row;
      co_tag_access_c.words       <= access_d.words;
      co_tag_access_c.entry       <= access_d.entry;
      co_tag_access_c.replay_row  <= access_d.replay_row;
      co_tag_access_c.replay_last <= access_d.replay_last;
    end
  end

  always_ff @(posedge clk) begin
    if (data_en) begin
      co_tag_access_c.data <= access_d.data;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_go) begin
      co_tag_fill_c <= mem_co_fill_c;
    end
  end

endmodule
