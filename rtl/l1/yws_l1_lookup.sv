// ============================================================================
// yws_l1_lookup.sv : tag unit and PRT, stages T1 and T2
// ============================================================================

module yws_l1_lookup
  import yws_l1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Access and fill from C
    input logic       co_tag_valid_c,
    input l1_access_t co_tag_access_c,
    input logic       co_tag_fill_valid_c,
    input l1_fill_t   co_tag_fill_c,

    // Replays to C
    output logic       prt_co_replay_valid_c,
    input  logic       co_prt_replay_ready_c,
    output l1_replay_t prt_co_replay_c,

    // T2 outputs
    output l1_dcmd_t       tag_data_cmd_t2,
    output l1_wcmd_t       tag_resp_cmd_t2,
    output logic           tag_mem_req_valid_t2,
    output l1_mem_req_t    tag_mem_req_t2,
    output logic           tag_mem_slot_return_t2,
    output l1_tag_events_t tag_csr_events_t2,
    output logic           tag_csr_error_valid_t2,
    output l1_error_t      tag_csr_error_t2
);

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  // The coalescer's output register holds the access during T1
  logic       access_valid_t1;
  l1_access_t access_t1;
  logic       fill_valid_t1;
  l1_fill_t   fill_t1;
  logic       access_valid_t2;
  l1_access_t access_t2;
  logic       fill_valid_t2;
  l1_fill_t   fill_t2;

  assign access_valid_t1 = co_tag_valid_c;
  assign access_t1       = co_tag_access_c;
  assign fill_valid_t1   = co_tag_fill_valid_c;
  assign fill_t1         = co_tag_fill_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_t2 <= 1'b0;
      fill_valid_t2   <= 1'b0;
    end else begin
      access_valid_t2 <= access_valid_t1;
      fill_valid_t2   <= fill_valid_t1;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid_t1) begin
      access_t2 <= access_t1;
    end
    if (fill_valid_t1) begin
      fill_t2 <= fill_t1;
    end
  end

  // ==========================================================================
  // Access decode
  // ==========================================================================

  logic global_t1;
  logic global_t2;
  logic shared_t2;
  logic replay_t2;
  logic store_t2;
  logic release_t2;
  logic load_op_t2;

  assign global_t1 = access_valid_t1 && (access_t1.kind == ACCESS_GLOBAL);
  assign global_t2 = access_valid_t2 && (access_t2.kind == ACCESS_GLOBAL);
  assign shared_t2 = access_valid_t2 && (access_t2.kind == ACCESS_SHARED);
  assign replay_t2 = access_valid_t2 && (access_t2.kind == ACCESS_REPLAY);
  assign store_t2 = global_t2 && (access_t2.op == OP_ST);
  assign release_t2 = replay_t2 && access_t2.replay_last;
  assign load_op_t2 = (access_t2.op == OP_LD) || (access_t2.op == OP_LD_SHARED) ||
                      (access_t2.op == OP_LD_BYPASS);

  // ==========================================================================
  // Tag unit
  // ==========================================================================

  // PRT view and updates for the tag unit
  logic           prt_tag_entry_hit_t2;
  logic           prt_tag_entry_closed_t2;
  logic           prt_tag_entry_complete_t2;
  way_t           prt_tag_entry_way_t2;
  sector_mask_t   prt_tag_entry_requested_t2;
  logic           prt_tag_entry_free_t2;
  logic           prt_tag_waiter_free_t2;
  logic           prt_tag_entry_spare_t2;
  logic           prt_tag_waiter_spare_t2;
  logic           prt_tag_fill_valid_t2;
  set_t           prt_tag_fill_set_t2;
  way_t           prt_tag_fill_way_t2;
  sector_mask_t   prt_tag_fill_sectors_t2;
  logic           prt_tag_release_t2;
  set_t           prt_tag_release_set_t2;
  way_t           prt_tag_release_way_t2;

  // Tag decision
  logic           tag_prt_allocate_t2;
  logic           tag_prt_closed_t2;
  way_t           tag_prt_way_t2;
  logic           tag_prt_merge_t2;
  sector_mask_t   tag_prt_fetch_t2;
  logic           tag_prt_close_t2;
  logic           tag_prt_fence_t2;
  lane_mask_t     tag_prt_waiter_mask_t2;
  way_t           tag_lkp_way_t2;
  lane_mask_t     tag_lkp_serve_t2;
  lane_mask_t     tag_lkp_reject_t2;
  bank_mask_t     tag_lkp_write_words_t2;
  logic           tag_lkp_read_t2;
  l1_tag_events_t tag_lkp_events_t2;

  yws_l1_tag u_tag (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lkp_tag_valid_t1          (global_t1),
      .lkp_tag_line_t1           (access_t1.line),
      .lkp_tag_valid_t2          (access_valid_t2),
      .lkp_tag_kind_t2           (access_t2.kind),
      .lkp_tag_op_t2             (access_t2.op),
      .lkp_tag_warp_t2           (access_t2.warp),
      .lkp_tag_line_t2           (access_t2.line),
      .lkp_tag_sectors_t2        (access_t2.sectors),
      .lkp_tag_mask_t2           (access_t2.mask),
      .lkp_tag_bank_t2           (access_t2.bank),
      .lkp_tag_words_t2          (access_t2.words),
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
      .tag_prt_allocate_t2       (tag_prt_allocate_t2),
      .tag_prt_closed_t2         (tag_prt_closed_t2),
      .tag_prt_way_t2            (tag_prt_way_t2),
      .tag_prt_merge_t2          (tag_prt_merge_t2),
      .tag_prt_fetch_t2          (tag_prt_fetch_t2),
      .tag_prt_close_t2          (tag_prt_close_t2),
      .tag_prt_fence_t2          (tag_prt_fence_t2),
      .tag_prt_waiter_mask_t2    (tag_prt_waiter_mask_t2),
      .tag_lkp_way_t2            (tag_lkp_way_t2),
      .tag_lkp_serve_t2          (tag_lkp_serve_t2),
      .tag_lkp_reject_t2         (tag_lkp_reject_t2),
      .tag_lkp_write_words_t2    (tag_lkp_write_words_t2),
      .tag_lkp_read_t2           (tag_lkp_read_t2),
      .tag_lkp_events_t2         (tag_lkp_events_t2)
  );

  // ==========================================================================
  // Pending-request table
  // ==========================================================================

  entry_t     prt_lkp_read_id_t2;
  logic       prt_lkp_fill_ok_t2;
  logic       prt_lkp_fill_protocol_t2;
  cache_row_t prt_lkp_fill_row_t2;
  line_t      prt_lkp_fill_line_t2;

  yws_l1_prt u_prt (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lkp_prt_valid_t1          (global_t1),
      .lkp_prt_line_t1           (access_t1.line),
      .lkp_prt_valid_t2          (global_t2),
      .lkp_prt_line_t2           (access_t2.line),
      .lkp_prt_warp_t2           (access_t2.warp),
      .lkp_prt_tag_t2            (access_t2.tag),
      .lkp_prt_dst_t2            (access_t2.dst),
      .lkp_prt_bank_t2           (access_t2.bank),
      .lkp_prt_replay_t2         (replay_t2),
      .lkp_prt_release_t2        (release_t2),
      .lkp_prt_release_entry_t2  (access_t2.entry),
      .lkp_prt_fill_valid_t2     (fill_valid_t2),
      .lkp_prt_fill_id_t2        (fill_t2.id),
      .lkp_prt_fill_sectors_t2   (fill_t2.sectors),
      .lkp_prt_fill_error_t2     (fill_t2.error),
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
  // T2 commands
  // ==========================================================================

  l1_dcmd_t       dcmd_t2;
  l1_wcmd_t       wcmd_t2;
  logic           mem_valid_t2;
  l1_mem_req_t    mem_req_t2;
  logic           slot_return_t2;
  l1_tag_events_t events_t2;
  logic           error_valid_t2;
  l1_error_t      error_t2;
  lane_mask_t     data_lanes_t2;

  // Lanes whose words the array returns at D2
  always_comb begin
    data_lanes_t2 = tag_lkp_serve_t2;
    if (replay_t2 || (shared_t2 && access_t2.op == OP_LD_SHARED)) begin
      data_lanes_t2 = access_t2.mask;
    end
  end

  // Data array
  always_comb begin
    dcmd_t2.read = (|tag_lkp_serve_t2) || replay_t2 || (shared_t2 && access_t2.op == OP_LD_SHARED);
    dcmd_t2.write = (|tag_lkp_write_words_t2) || (shared_t2 && access_t2.op == OP_ST_SHARED);
    dcmd_t2.shared = shared_t2;
    dcmd_t2.lanes = (shared_t2 && access_t2.op == OP_ST_SHARED) ? access_t2.mask : data_lanes_t2;
    dcmd_t2.row = replay_t2 ? access_t2.replay_row : {access_t2.line[SET_W-1:0], tag_lkp_way_t2};
    dcmd_t2.bank = access_t2.bank;
    dcmd_t2.shared_row = access_t2.row;
    dcmd_t2.words = shared_t2 ? access_t2.words : tag_lkp_write_words_t2;
    dcmd_t2.data = access_t2.data;
    dcmd_t2.fill = prt_lkp_fill_ok_t2;
    dcmd_t2.fill_row = prt_lkp_fill_row_t2;
    dcmd_t2.fill_sectors = fill_t2.sectors;
    dcmd_t2.fill_data = fill_t2.data;
  end

  // Response
  always_comb begin
    wcmd_t2.valid  = access_valid_t2;
    wcmd_t2.load   = replay_t2 || load_op_t2;
    wcmd_t2.replay = replay_t2;
    wcmd_t2.first  = access_t2.first;
    wcmd_t2.last   = access_t2.last;
    wcmd_t2.warp   = access_t2.warp;
    wcmd_t2.tag    = access_t2.tag;
    wcmd_t2.dst    = access_t2.dst;
    wcmd_t2.reject = tag_lkp_reject_t2;
    wcmd_t2.data   = data_lanes_t2;
    wcmd_t2.zero   = access_t2.first ? access_t2.zero : '0;
  end

  // Memory request: one write per store, one read per allocation or merge
  // that fetches
  always_comb begin
    mem_valid_t2       = store_t2 || tag_lkp_read_t2;
    mem_req_t2.write   = store_t2;
    mem_req_t2.line    = access_t2.line;
    mem_req_t2.sectors = tag_prt_fetch_t2;
    mem_req_t2.id      = prt_lkp_read_id_t2;
    mem_req_t2.words   = access_t2.words;
    mem_req_t2.data    = access_t2.data;
    slot_return_t2     = global_t2 && !mem_valid_t2;
  end

  // Events and errors
  always_comb begin
    events_t2      = tag_lkp_events_t2;
    events_t2.fill = prt_lkp_fill_ok_t2;

    error_valid_t2 = prt_lkp_fill_protocol_t2 || (prt_lkp_fill_ok_t2 && fill_t2.error);
    error_t2       = '0;
    if (prt_lkp_fill_protocol_t2) begin
      error_t2.cause = ERROR_FILL_PROTOCOL;
    end else begin
      error_t2.cause   = ERROR_FILL;
      error_t2.address = {prt_lkp_fill_line_t2, {OFFSET_W{1'b0}}};
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  // Valid bits are reset. Payloads load only with a command and hold between
  // commands.
  logic           dcmd_read_q;
  logic           dcmd_write_q;
  logic           dcmd_fill_q;
  logic           wcmd_valid_q;
  logic           mem_valid_q;
  logic           slot_return_q;
  l1_tag_events_t events_q;
  logic           error_valid_q;
  l1_dcmd_t       dcmd_q;
  l1_wcmd_t       wcmd_q;
  l1_mem_req_t    mem_req_q;
  l1_error_t      error_q;
  logic           command_en_t2;

  assign command_en_t2 = access_valid_t2 || fill_valid_t2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dcmd_read_q   <= 1'b0;
      dcmd_write_q  <= 1'b0;
      dcmd_fill_q   <= 1'b0;
      wcmd_valid_q  <= 1'b0;
      mem_valid_q   <= 1'b0;
      slot_return_q <= 1'b0;
      events_q      <= '0;
      error_valid_q <= 1'b0;
    end else begin
      dcmd_read_q   <= dcmd_t2.read;
      dcmd_write_q  <= dcmd_t2.write;
      dcmd_fill_q   <= dcmd_t2.fill;
      wcmd_valid_q  <= wcmd_t2.valid;
      mem_valid_q   <= mem_valid_t2;
      slot_return_q <= slot_return_t2;
      events_q      <= events_t2;
      error_valid_q <= error_valid_t2;
    end
  end

  always_ff @(posedge clk) begin
    if (command_en_t2) begin
      dcmd_q <= dcmd_t2;
    end
    if (access_valid_t2) begin
      wcmd_q <= wcmd_t2;
    end
    if (mem_valid_t2) begin
      mem_req_q <= mem_req_t2;
    end
    if (error_valid_t2) begin
      error_q <= error_t2;
    end
  end

  always_comb begin
    tag_data_cmd_t2       = dcmd_q;
    tag_data_cmd_t2.read  = dcmd_read_q;
    tag_data_cmd_t2.write = dcmd_write_q;
    tag_data_cmd_t2.fill  = dcmd_fill_q;
    tag_resp_cmd_t2       = wcmd_q;
    tag_resp_cmd_t2.valid = wcmd_valid_q;
  end

  assign tag_mem_req_valid_t2   = mem_valid_q;
  assign tag_mem_req_t2         = mem_req_q;
  assign tag_mem_slot_return_t2 = slot_return_q;
  assign tag_csr_events_t2      = events_q;
  assign tag_csr_error_valid_t2 = error_valid_q;
  assign tag_csr_error_t2       = error_q;

endmodule
