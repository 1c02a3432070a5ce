// ============================================================================
// yws_l1_resp.sv : accept responses, gather records and load writeback
// ============================================================================

module yws_l1_resp
  import yws_l1_pkg::*;
(
    input logic clk,
    // The bound checker samples rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Reservations taken at C
    output logic resp_co_record_ok_c,
    input  logic co_resp_record_take_c,
    output logic resp_co_accept_ok_c,
    input  logic co_resp_accept_take_c,

    // Access command from T2, visible in D1, and its lane data in D2
    input l1_wcmd_t   tag_resp_cmd_t2,
    input lane_data_t data_resp_lanes_d2,

    // Accept port
    output logic       l1_ws_accept_valid_a,
    input  logic       ws_l1_accept_ready_a,
    output l1_accept_t l1_ws_accept_a,

    // Writeback port
    output logic   l1_ws_wb_valid_w,
    input  logic   ws_l1_wb_ready_w,
    output l1_wb_t l1_ws_wb_w
);

  localparam int ACCEPT_COUNT_W = $clog2(ACCEPT_DEPTH + 1);
  localparam int RECORD_COUNT_W = $clog2(RECORDS + 1);

  typedef logic [RECORDS-1:0] record_mask_t;
  typedef logic [ACCEPT_COUNT_W-1:0] accept_count_t;
  typedef logic [RECORD_COUNT_W-1:0] record_count_t;

  // Accept FIFO entry. A load names the record it gathers into.
  typedef struct packed {
    logic       has_record;
    record_t    record;
    l1_accept_t accept;
  } accept_entry_t;

  typedef struct packed {
    warp_t warp;
    tag_t  tag;
    dst_t  dst;
  } record_header_t;

  function automatic record_t record_index(record_mask_t onehot);
    record_t index;
    index = '0;
    for (int r = 0; r < RECORDS; r++) begin
      index |= record_t'(r) & {RECORD_W{onehot[r]}};
    end
    return index;
  endfunction

  // ==========================================================================
  // Command decode, D1
  // ==========================================================================

  l1_wcmd_t cmd_d1;
  logic     request_d1;
  logic     replay_d1;
  logic     open_request_d1;
  logic     accept_push_d1;

  assign cmd_d1          = tag_resp_cmd_t2;
  assign request_d1      = cmd_d1.valid && !cmd_d1.replay;
  assign replay_d1       = cmd_d1.valid && cmd_d1.replay;
  assign open_request_d1 = request_d1 && cmd_d1.first && cmd_d1.load;
  assign accept_push_d1  = request_d1 && cmd_d1.last;

  // ==========================================================================
  // Record state
  // ==========================================================================

  record_mask_t                                record_valid_q;
  record_mask_t                                record_accepted_q;
  record_mask_t                                record_complete_q;
  lane_mask_t     [RECORDS-1:0]                record_lanes_q;
  record_header_t [RECORDS-1:0]                record_header_q;
  word_t          [RECORDS-1:0][NUM_LANES-1:0] record_data_q;

  // Gather stage, D2
  logic                                        pending_valid_q;
  record_mask_t                                pending_target_q;
  lane_mask_t                                  pending_lanes_q;
  lane_mask_t                                  pending_zero_q;
  logic                                        pending_complete_q;

  // Accept port
  logic                                        accept_pop;
  accept_entry_t                               accept_head;
  record_mask_t                                accept_now;

  // ==========================================================================
  // Record choice, D1
  // ==========================================================================

  // A replay gathers into its request's record while that record waits for
  // its accept. The accept leaving this cycle closes the record to it.
  record_mask_t                                replay_match_d1;
  logic                                        gather_d1;
  logic                                        open_record_d1;
  record_mask_t                                free_lowest_d1;
  // Sampled by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        free_any_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  record_mask_t                                current_record_q;
  record_mask_t                                target_d1;
  logic                                        target_valid_d1;
  logic                                        complete_d1;

  for (genvar r = 0; r < RECORDS; r++) begin : g_match
    assign replay_match_d1[r] = record_valid_q[r] && !record_accepted_q[r] && !accept_now[r]
        && (record_header_q[r].warp == cmd_d1.warp) && (record_header_q[r].tag == cmd_d1.tag);
  end

  assign gather_d1      = replay_d1 && (|replay_match_d1);
  assign open_record_d1 = open_request_d1 || (replay_d1 && !gather_d1);

  yws_lowest_set #(
      .N(RECORDS)
  ) u_free_lowest (
      .set_request_x(~record_valid_q),
      .set_lowest_x (free_lowest_d1),
      .set_any_x    (free_any_d1)
  );

  always_comb begin
    if (open_record_d1) begin
      target_d1 = free_lowest_d1;
    end else if (gather_d1) begin
      target_d1 = replay_match_d1;
    end else if (request_d1 && cmd_d1.load) begin
      target_d1 = current_record_q;
    end else begin
      target_d1 = '0;
    end
  end

  // A request record completes with its last access, a replay record with
  // its own data. A replay gathered into a request record leaves that to
  // the request.
  assign target_valid_d1 = replay_d1 || (request_d1 && cmd_d1.load);
  assign complete_d1 = replay_d1 ? !gather_d1 : cmd_d1.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_record_q <= '0;
    end else if (open_request_d1) begin
      current_record_q <= free_lowest_d1;
    end
  end

  // ==========================================================================
  // Gather stage, D2
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= target_valid_d1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_target_q   <= '0;
      pending_lanes_q    <= '0;
      pending_zero_q     <= '0;
      pending_complete_q <= 1'b0;
    end else if (target_valid_d1) begin
      pending_target_q   <= target_d1;
      pending_lanes_q    <= cmd_d1.data;
      pending_zero_q     <= cmd_d1.zero;
      pending_complete_q <= complete_d1;
    end
  end

  // Lane words, zero for lanes in error
  lane_data_t gather_data_d2;
  lane_mask_t gather_lanes_d2;

  assign gather_lanes_d2 = pending_lanes_q | pending_zero_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      gather_data_d2[lane] = pending_zero_q[lane] ? '0 : data_resp_lanes_d2[lane];
    end
  end

  // ==========================================================================
  // Release
  // ==========================================================================

  // A record is released when it holds its last data and its accept has
  // left. That happens either as the accept leaves or as the last data
  // lands, so at most two records are released in one cycle. A record with
  // no lanes is freed on the spot.
  record_mask_t               pending_d2;
  record_mask_t               done_d2;
  record_mask_t               release_accept_d2;
  record_mask_t               release_data_d2;
  lane_mask_t   [RECORDS-1:0] lanes_after_d2;
  record_mask_t               empty_after_d2;
  record_mask_t               release_free_d2;
  logic                       push_accept_d2;
  logic                       push_data_d2;

  assign pending_d2 = pending_valid_q ? pending_target_q : '0;
  assign done_d2    = record_complete_q | (pending_complete_q ? pending_d2 : '0);

  assign release_accept_d2 = accept_now & done_d2;
  assign release_data_d2   = (pending_complete_q ? pending_d2 : '0) & record_accepted_q;

  for (genvar r = 0; r < RECORDS; r++) begin : g_after
    assign lanes_after_d2[r] = record_lanes_q[r] | (pending_d2[r] ? gather_lanes_d2 : '0);
    assign empty_after_d2[r] = lanes_after_d2[r] == '0;
  end

  assign release_free_d2 = (release_accept_d2 | release_data_d2) & empty_after_d2;
  assign push_accept_d2  = |(release_accept_d2 & ~empty_after_d2);
  assign push_data_d2    = |(release_data_d2 & ~empty_after_d2);

  // ==========================================================================
  // Release queue
  // ==========================================================================

  record_t       [RECORDS-1:0] queue_q;
  record_t                     queue_write_q;
  record_t                     queue_read_q;
  record_count_t               queue_count_q;
  record_t                     queue_second;
  record_t                     queue_head;
  logic                        wb_pop;
  logic                        queue_count_en;
  record_count_t               queue_count_d;

  assign queue_second = queue_write_q + record_t'(push_accept_d2);
  assign queue_head   = queue_q[queue_read_q];
  assign wb_pop       = l1_ws_wb_valid_w && ws_l1_wb_ready_w;

  for (genvar i = 0; i < RECORDS; i++) begin : g_queue
    logic    first_en;
    logic    second_en;
    logic    entry_en;
    record_t entry_d;

    assign first_en  = push_accept_d2 && (queue_write_q == record_t'(i));
    assign second_en = push_data_d2 && (queue_second == record_t'(i));
    assign entry_en  = first_en || second_en;
    assign entry_d   = first_en ? record_index(release_accept_d2) : record_index(release_data_d2);

    always_ff @(posedge clk) begin
      if (entry_en) begin
        queue_q[i] <= entry_d;
      end
    end
  end

  assign queue_count_en = push_accept_d2 || push_data_d2 || wb_pop;
  assign queue_count_d = queue_count_q + record_count_t'(push_accept_d2)
      + record_count_t'(push_data_d2) - record_count_t'(wb_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (queue_count_en) begin
      queue_write_q <= queue_write_q + record_t'(push_accept_d2) + record_t'(push_data_d2);
      queue_read_q  <= queue_read_q + record_t'(wb_pop);
      queue_count_q <= queue_count_d;
    end
  end

  // ==========================================================================
  // Writeback port
  // ==========================================================================

  assign l1_ws_wb_valid_w = queue_count_q != '0;

  always_comb begin
    l1_ws_wb_w.warp = record_header_q[queue_head].warp;
    l1_ws_wb_w.tag  = record_header_q[queue_head].tag;
    l1_ws_wb_w.dst  = record_header_q[queue_head].dst;
    l1_ws_wb_w.mask = record_lanes_q[queue_head];
    l1_ws_wb_w.data = record_data_q[queue_head];
  end

  // ==========================================================================
  // Record update
  // ==========================================================================

  record_mask_t open_d1;
  record_mask_t free_x;

  assign open_d1 = open_record_d1 ? free_lowest_d1 : '0;
  assign free_x  = release_free_d2 | ((wb_pop ? record_mask_t'(1) : '0) << queue_head);

  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    logic state_en;
    logic gather_en;

    assign state_en  = open_d1[r] || free_x[r] || accept_now[r] || pending_d2[r];
    assign gather_en = pending_d2[r];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_valid_q[r]    <= 1'b0;
        record_accepted_q[r] <= 1'b0;
        record_complete_q[r] <= 1'b0;
        record_lanes_q[r]    <= '0;
      end else if (state_en) begin
        if (open_d1[r]) begin
          record_valid_q[r]    <= 1'b1;
          record_accepted_q[r] <= replay_d1;
          record_complete_q[r] <= 1'b0;
          record_lanes_q[r]    <= '0;
        end else begin
          if (free_x[r]) begin
            record_valid_q[r] <= 1'b0;
          end
          if (accept_now[r]) begin
            record_accepted_q[r] <= 1'b1;
          end
          if (gather_en) begin
            record_complete_q[r] <= record_complete_q[r] || pending_complete_q;
            record_lanes_q[r]    <= lanes_after_d2[r];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (open_d1[r]) begin
        record_header_q[r].warp <= cmd_d1.warp;
        record_header_q[r].tag  <= cmd_d1.tag;
        record_header_q[r].dst  <= cmd_d1.dst;
      end
    end

    // Lane words carry no reset
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      logic word_en;

      assign word_en = gather_en && gather_lanes_d2[lane];

      always_ff @(posedge clk) begin
        if (word_en) begin
          record_data_q[r][lane] <= gather_data_d2[lane];
        end
      end
    end
  end

  // ==========================================================================
  // Record reservations
  // ==========================================================================

  // Every load request's first access and every replay hold a reservation
  // from C until their command reaches D1, where it opens a record or, for a
  // gathered replay, is given back.
  record_count_t record_reserved_q;
  record_count_t record_reserved_d;
  logic          record_reserved_en;
  logic          record_consume_d1;
  record_count_t record_used;

  assign record_consume_d1 = open_request_d1 || replay_d1;
  assign record_reserved_en = co_resp_record_take_c != record_consume_d1;
  assign record_reserved_d  = co_resp_record_take_c ? record_reserved_q + 1'b1
                                                    : record_reserved_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_reserved_q <= '0;
    end else if (record_reserved_en) begin
      record_reserved_q <= record_reserved_d;
    end
  end

  always_comb begin
    record_used = record_reserved_q;
    for (int r = 0; r < RECORDS; r++) begin
      record_used = record_used + record_count_t'(record_valid_q[r]);
    end
  end

  assign resp_co_record_ok_c = record_used < record_count_t'(RECORDS);

  // ==========================================================================
  // Accept FIFO
  // ==========================================================================

  // The reject mask of a request gathers over its accesses and is pushed
  // with the last one.
  lane_mask_t    reject_q;
  lane_mask_t    reject_d1;
  accept_entry_t accept_entry_d1;
  logic          accept_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          accept_multi;
  logic          accept_full;
  accept_entry_t accept_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reject_d1 = (cmd_d1.first ? '0 : reject_q) | cmd_d1.reject;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_q <= '0;
    end else if (request_d1) begin
      reject_q <= reject_d1;
    end
  end

  always_comb begin
    accept_entry_d1.has_record    = cmd_d1.load;
    accept_entry_d1.record        = record_index(cmd_d1.first ? free_lowest_d1 : current_record_q);
    accept_entry_d1.accept.warp   = cmd_d1.warp;
    accept_entry_d1.accept.tag    = cmd_d1.tag;
    accept_entry_d1.accept.reject = reject_d1;
  end

  yws_fifo #(
      .WIDTH($bits(accept_entry_t)),
      .DEPTH(ACCEPT_DEPTH)
  ) u_accept_fifo (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push_x     (accept_push_d1),
      .fifo_push_data_x(accept_entry_d1),
      .fifo_pop_x      (accept_pop),
      .fifo_head_data_x(accept_head),
      .fifo_next_data_x(accept_next),
      .fifo_empty_x    (accept_empty),
      .fifo_multi_x    (accept_multi),
      .fifo_full_x     (accept_full)
  );

  assign l1_ws_accept_valid_a = !accept_empty;
  assign l1_ws_accept_a       = accept_head.accept;
  assign accept_pop           = l1_ws_accept_valid_a && ws_l1_accept_ready_a;

  for (genvar r = 0; r < RECORDS; r++) begin : g_accept_now
    assign accept_now[r] = accept_pop && accept_head.has_record
        && (accept_head.record == record_t'(r));
  end

  // Slots claimed are FIFO entries plus requests between C and their last
  // access's command. A slot is taken at C and freed when the accept leaves.
  accept_count_t accept_claimed_q;
  accept_count_t accept_claimed_d;
  logic          accept_claimed_en;

  assign accept_claimed_en = co_resp_accept_take_c != accept_pop;
  assign accept_claimed_d  = co_resp_accept_take_c ? accept_claimed_q + 1'b1
                                                   : accept_claimed_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_claimed_q <= '0;
    end else if (accept_claimed_en) begin
      accept_claimed_q <= accept_claimed_d;
    end
  end

  assign resp_co_accept_ok_c = accept_claimed_q < accept_count_t'(ACCEPT_DEPTH);

endmodule
