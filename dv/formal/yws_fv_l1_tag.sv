// ============================================================================
// yws_fv_l1_tag.sv : L1 tag unit proof harness
// ============================================================================

module yws_fv_l1_tag
  import yws_l1_pkg::*;
(
    input logic clk,

    // Access leaving C, registered into T2 here as the lookup does
    input logic       co_tag_valid_c,
    input l1_access_t co_tag_access_c,

    // Entry state and free resources of the PRT
    input logic         prt_tag_entry_hit_x,
    input logic         prt_tag_entry_closed_t2,
    input logic         prt_tag_entry_complete_t2,
    input way_t         prt_tag_entry_way_x,
    input sector_mask_t prt_tag_entry_requested_t2,
    input logic         prt_tag_entry_free_t2,
    input logic         prt_tag_waiter_free_t2,
    input logic         prt_tag_entry_spare_t2,
    input logic         prt_tag_waiter_spare_t2,

    // Fill and retirement
    input logic         prt_tag_fill_valid_t2,
    input set_t         prt_tag_fill_set_t2,
    input way_t         prt_tag_fill_way_t2,
    input sector_mask_t prt_tag_fill_sectors_t2,
    input logic         prt_tag_release_t2,
    input set_t         prt_tag_release_set_t2,
    input way_t         prt_tag_release_way_t2
);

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
  // T1 and T2 registers
  // ==========================================================================

  logic       global_t1;
  logic       access_valid_t2;
  l1_access_t access_t2;

  assign global_t1 = co_tag_valid_c && (co_tag_access_c.kind == ACCESS_GLOBAL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid_t2 <= 1'b0;
    end else begin
      access_valid_t2 <= co_tag_valid_c;
    end
    if (co_tag_valid_c) begin
      access_t2 <= co_tag_access_c;
    end
  end

  // ==========================================================================
  // Watched set and its entries
  // ==========================================================================

  // Free initial value, held
  set_t watch_set;

  always_ff @(posedge clk) begin
    watch_set <= watch_set;
  end

  // Entries whose lines lie in the watched set, one per reserved way, kept
  // from the unit's own allocations and the releases below
  logic      [WAYS-1:0] entry_valid_q;
  tag_bits_t [WAYS-1:0] entry_tag_q;
  logic                 watch_t2;
  logic                 allocate_t2;
  way_t                 allocate_way_t2;
  logic                 watch_entry_hit_t2;
  way_t                 watch_entry_way_t2;

  assign watch_t2        = access_t2.line[SET_W-1:0] == watch_set;
  assign allocate_t2     = dut.tag_prt_allocate_t2;
  assign allocate_way_t2 = dut.tag_prt_way_t2;

  always_comb begin
    watch_entry_hit_t2 = 1'b0;
    watch_entry_way_t2 = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (entry_valid_q[w] && (entry_tag_q[w] == access_t2.line[LINE_W-1:SET_W])) begin
        watch_entry_hit_t2 = 1'b1;
        watch_entry_way_t2 = way_t'(w);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WAYS; w++) begin
      if (!rst_n) begin
        entry_valid_q[w] <= 1'b0;
      end else if (allocate_t2 && watch_t2 && (allocate_way_t2 == way_t'(w))) begin
        entry_valid_q[w] <= 1'b1;
        entry_tag_q[w]   <= access_t2.line[LINE_W-1:SET_W];
      end else if (prt_tag_release_t2 && (prt_tag_release_set_t2 == watch_set) &&
                   (prt_tag_release_way_t2 == way_t'(w))) begin
        entry_valid_q[w] <= 1'b0;
      end
    end
  end

  // The PRT answers for the watched set from its entries, and freely for
  // every other set
  logic prt_tag_entry_hit_t2;
  way_t prt_tag_entry_way_t2;

  assign prt_tag_entry_hit_t2 = watch_t2 ? watch_entry_hit_t2 : prt_tag_entry_hit_x;
  assign prt_tag_entry_way_t2 = watch_t2 ? watch_entry_way_t2 : prt_tag_entry_way_x;

  // ==========================================================================
  // Unit
  // ==========================================================================

  way_t           tag_prt_way_t2;
  logic           tag_prt_allocate_t2;
  logic           tag_prt_closed_t2;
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

  yws_l1_tag dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lkp_tag_valid_t1          (global_t1),
      .lkp_tag_line_t1           (co_tag_access_c.line),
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
  // Environment
  // ==========================================================================

  // Fills and retirements of the watched set name a way its entries hold
  always_comb begin
    if (rst_n) begin
      if (prt_tag_fill_valid_t2 && (prt_tag_fill_set_t2 == watch_set)) begin
        assume (entry_valid_q[prt_tag_fill_way_t2]);
      end
      if (prt_tag_release_t2 && (prt_tag_release_set_t2 == watch_set)) begin
        assume (entry_valid_q[prt_tag_release_way_t2]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  tag_bits_t    [WAYS-1:0] set_tag;
  sector_mask_t [WAYS-1:0] set_valid;
  logic         [WAYS-1:0] set_reserved;
  logic         [WAYS-1:0] set_held;
  logic         [WAYS-1:0] match_now_t2;
  logic                    two_ways;
  logic                    entry_wrong;
  logic                    watch_global_t2;

  assign set_tag         = dut.tag_q[watch_set];
  assign set_valid       = dut.valid_q[watch_set];
  assign set_reserved    = dut.reserved_q[watch_set];
  assign watch_global_t2 = dut.global_t2 && watch_t2;

  always_comb begin
    two_ways    = 1'b0;
    entry_wrong = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      set_held[w]     = set_reserved[w] || (set_valid[w] != '0);
      match_now_t2[w] = set_held[w] && (set_tag[w] == access_t2.line[LINE_W-1:SET_W]);
      entry_wrong |= (entry_valid_q[w] != set_reserved[w]) ||
          (entry_valid_q[w] && (entry_tag_q[w] != set_tag[w]));
    end
    for (int w = 0; w < WAYS; w++) begin
      for (int v = w + 1; v < WAYS; v++) begin
        two_ways |= set_held[w] && set_held[v] && (set_tag[w] == set_tag[v]);
      end
    end
  end

  // The view and entry assertions carry the induction
  always_comb begin
    if (rst_n) begin
      a_line_one_way : assert (!two_ways);
      a_victim_unreserved : assert (!(tag_prt_allocate_t2 && watch_t2 &&
                                      set_reserved[tag_prt_way_t2]));
      a_fv_tag_entry_reserved : assert (!entry_wrong);
      if (watch_global_t2) begin
        a_view_valid : assert (dut.view_valid_t2 == set_valid);
        a_view_reserved : assert (dut.view_reserved_t2 == set_reserved);
        a_view_plru : assert (dut.view_plru_t2 == dut.plru_q[watch_set]);
        a_view_match : assert (dut.view_match_t2 == match_now_t2);
      end
    end
  end

endmodule
