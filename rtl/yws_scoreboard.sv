// ============================================================================
// yws_scoreboard.sv : per-warp pending-write table
// ============================================================================

module yws_scoreboard
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    parameter  int NUM_BANKS = 4,
    localparam int LW        = NUM_WARPS / NUM_SCHED
) (
    input logic clk,
    input logic rst_n,

    // Fill
    input logic  ib_sb_fill_valid_r,
    input warp_t ib_sb_fill_warp_r,
    input logic  ib_sb_fill_slot_r,
    // Only the register fields of the micro-op are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input uop_t  ib_sb_fill_uop_r,
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue
    input logic        sch_sb_issue_valid_i,
    input warp_t       sch_sb_issue_warp_i,
    input logic        sch_sb_issue_slot_i,
    input logic        sch_sb_issue_alloc_i,
    input reg_t        sch_sb_issue_dst_i,
    input tag_t        sch_sb_issue_tag_i,
    input lane_count_t sch_sb_issue_count_i,

    // Ready terms
    output logic [LW-1:0][SLOTS-1:0] sb_sch_dep_clear_i,
    output logic [LW-1:0][SLOTS-1:0] sb_sch_cross_i,
    output logic [LW-1:0]            sb_sch_free_valid_i,
    output logic [LW-1:0]            sb_sch_free_two_i,
    output tag_t [LW-1:0]            sb_sch_free_tag_i,

    // Release at the register-file write
    input logic     [NUM_BANKS-1:0] wb_sb_release_valid_w,
    input release_t [NUM_BANKS-1:0] wb_sb_release_w,

    // Status
    output logic [LW-1:0]                  sb_wc_pending_x,
    output logic [LW-1:0][PWT_ENTRIES-1:0] sb_wb_entry_valid_x
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam int INDEX_W = $clog2(LW);

  typedef logic [PWT_ENTRIES-1:0] entry_mask_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Register fields of a filled slot
  typedef struct packed {
    logic               dst_valid;
    logic [NUM_SRC-1:0] src_valid;
  } sb_flags_t;

  typedef struct packed {
    reg_t                          dst;
    logic [NUM_SRC-1:0][REG_W-1:0] src;
  } sb_regs_t;

  typedef struct packed {
    logic                          dst_valid;
    reg_t                          dst;
    logic [NUM_SRC-1:0]            src_valid;
    logic [NUM_SRC-1:0][REG_W-1:0] src;
  } sb_fields_t;

  function automatic logic fields_use(input sb_fields_t fields, input reg_t register);
    logic hit;
    hit = fields.dst_valid && (fields.dst == register);
    for (int k = 0; k < NUM_SRC; k++) begin
      hit |= fields.src_valid[k] && (fields.src[k] == register);
    end
    return hit;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  entry_mask_t [LW-1:0]                  entry_valid_q;
  reg_t        [LW-1:0][PWT_ENTRIES-1:0] entry_reg_q;
  lane_count_t [LW-1:0][PWT_ENTRIES-1:0] entry_lanes_q;
  entry_mask_t [LW-1:0][      SLOTS-1:0] dep_q;
  sb_flags_t   [LW-1:0][      SLOTS-1:0] flags_q;
  sb_regs_t    [LW-1:0][      SLOTS-1:0] regs_q;

  // cross_q[w][s] is set when the other slot reads or writes the destination
  // of slot s, so an issue from slot s hands its new entry to the other slot.
  logic        [LW-1:0][      SLOTS-1:0] cross_q;

  // ==========================================================================
  // Release
  // ==========================================================================

  logic        [LW-1:0][PWT_ENTRIES-1:0] release_hit_w;
  lane_count_t [LW-1:0][PWT_ENTRIES-1:0] release_count_w;
  entry_mask_t [LW-1:0]                  freed_w;

  // Ports never name one warp and entry together, so the counts are ORed
  always_comb begin
    for (int w = 0; w < LW; w++) begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        release_hit_w[w][e]   = 1'b0;
        release_count_w[w][e] = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (wb_sb_release_valid_w[b] && (wb_sb_release_w[b].warp == warp_t'(w)) &&
              (wb_sb_release_w[b].tag == tag_t'(e))) begin
            release_hit_w[w][e] = 1'b1;
            release_count_w[w][e] |= wb_sb_release_w[b].count;
          end
        end
        freed_w[w][e] = release_hit_w[w][e] && (entry_lanes_q[w][e] <= release_count_w[w][e]);
      end
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic        [LW-1:0] issue_alloc_warp_i;
  entry_mask_t          issue_alloc_bit_i;

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      issue_alloc_warp_i[w] = sch_sb_issue_valid_i && sch_sb_issue_alloc_i &&
                              (sch_sb_issue_warp_i == warp_t'(w));
    end
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      issue_alloc_bit_i[e] = sch_sb_issue_tag_i == tag_t'(e);
    end
  end

  // ==========================================================================
  // Fill
  // ==========================================================================

  index_t               fill_index_r;
  sb_flags_t            fill_flags_r;
  sb_regs_t             fill_regs_r;
  sb_flags_t            other_flags_r;
  sb_regs_t             other_regs_r;
  sb_fields_t           fill_fields_r;
  sb_fields_t           fill_other_r;
  entry_mask_t          fill_entry_valid_r;
  entry_mask_t          fill_mask_r;
  logic                 fill_uses_other_r;
  logic                 other_uses_fill_r;
  logic                 fill_takes_alloc_r;
  logic        [LW-1:0] fill_warp_hit_r;

  assign fill_index_r           = index_t'(ib_sb_fill_warp_r);
  assign fill_flags_r.dst_valid = ib_sb_fill_uop_r.dst_valid;
  assign fill_flags_r.src_valid = ib_sb_fill_uop_r.src_valid;
  assign fill_regs_r.dst        = ib_sb_fill_uop_r.dst;
  assign fill_regs_r.src        = ib_sb_fill_uop_r.src;
  assign other_flags_r          = flags_q[fill_index_r][!ib_sb_fill_slot_r];
  assign other_regs_r           = regs_q[fill_index_r][!ib_sb_fill_slot_r];

  always_comb begin
    fill_fields_r.dst_valid = fill_flags_r.dst_valid;
    fill_fields_r.src_valid = fill_flags_r.src_valid;
    fill_fields_r.dst       = fill_regs_r.dst;
    fill_fields_r.src       = fill_regs_r.src;
    fill_other_r.dst_valid  = other_flags_r.dst_valid;
    fill_other_r.src_valid  = other_flags_r.src_valid;
    fill_other_r.dst        = other_regs_r.dst;
    fill_other_r.src        = other_regs_r.src;
  end

  assign fill_entry_valid_r = entry_valid_q[fill_index_r];

  // RAW on any source, WAW on the destination
  always_comb begin
    for (int e = 0; e < PWT_ENTRIES; e++) begin
      fill_mask_r[e] = fill_entry_valid_r[e] &&
          fields_use(fill_fields_r, entry_reg_q[fill_index_r][e]);
    end
  end

  assign fill_uses_other_r = fill_other_r.dst_valid && fields_use(fill_fields_r, fill_other_r.dst);
  assign other_uses_fill_r = fill_fields_r.dst_valid && fields_use(fill_other_r, fill_fields_r.dst);

  // A same-cycle issue from the other slot allocates for its own destination
  assign fill_takes_alloc_r = sch_sb_issue_valid_i && sch_sb_issue_alloc_i &&
                              (sch_sb_issue_warp_i == ib_sb_fill_warp_r) &&
                              (sch_sb_issue_slot_i != ib_sb_fill_slot_r) && fill_uses_other_r;

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      fill_warp_hit_r[w] = ib_sb_fill_valid_r && (ib_sb_fill_warp_r == warp_t'(w));
    end
  end

  // ==========================================================================
  // Per-warp update
  // ==========================================================================

  for (genvar w = 0; w < LW; w++) begin : g_warp

    // Pending-write entries
    for (genvar e = 0; e < PWT_ENTRIES; e++) begin : g_entry
      logic        alloc_en;
      logic        entry_en;
      logic        valid_d;
      lane_count_t lanes_d;

      assign alloc_en = issue_alloc_warp_i[w] && issue_alloc_bit_i[e];
      assign entry_en = alloc_en | release_hit_w[w][e];
      assign valid_d = alloc_en | (entry_valid_q[w][e] & ~freed_w[w][e]);
      assign lanes_d  = alloc_en ? sch_sb_issue_count_i :
                                   entry_lanes_q[w][e] - release_count_w[w][e];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_valid_q[w][e] <= 1'b0;
          entry_lanes_q[w][e] <= '0;
        end else if (entry_en) begin
          entry_valid_q[w][e] <= valid_d;
          entry_lanes_q[w][e] <= lanes_d;
        end
      end

      always_ff @(posedge clk) begin
        if (alloc_en) begin
          entry_reg_q[w][e] <= sch_sb_issue_dst_i;
        end
      end
    end

    // Slot masks and fields
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic        fill_en;
      logic        give_en;
      logic        dep_en;
      logic        cross_d;
      entry_mask_t dep_d;

      assign fill_en = fill_warp_hit_r[w] && (ib_sb_fill_slot_r == 1'(s));
      assign give_en = issue_alloc_warp_i[w] && (sch_sb_issue_slot_i != 1'(s)) && cross_q[w][1-s];
      assign dep_en  = fill_en | give_en | (|freed_w[w]);

      // An entry freed this cycle is dropped from a filling slot as well
      always_comb begin
        if (fill_en) begin
          dep_d = (fill_mask_r & ~freed_w[w]) | (fill_takes_alloc_r ? issue_alloc_bit_i : '0);
        end else begin
          dep_d = (dep_q[w][s] & ~freed_w[w]) | (give_en ? issue_alloc_bit_i : '0);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dep_q[w][s] <= '0;
        end else if (dep_en) begin
          dep_q[w][s] <= dep_d;
        end
      end

      // Valid bits are reset so an unfilled slot never matches
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flags_q[w][s] <= '0;
        end else if (fill_en) begin
          flags_q[w][s] <= fill_flags_r;
        end
      end

      always_ff @(posedge clk) begin
        if (fill_en) begin
          regs_q[w][s] <= fill_regs_r;
        end
      end

      // Both directions change when either slot fills
      assign cross_d = (ib_sb_fill_slot_r == 1'(s)) ? other_uses_fill_r : fill_uses_other_r;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cross_q[w][s] <= 1'b0;
        end else if (fill_warp_hit_r[w]) begin
          cross_q[w][s] <= cross_d;
        end
      end

      assign sb_sch_dep_clear_i[w][s] = ~|dep_q[w][s];
    end

    entry_mask_t free_mask;

    assign free_mask = ~entry_valid_q[w];

    // Lowest free entry
    always_comb begin
      sb_sch_free_tag_i[w] = '0;
      for (int e = PWT_ENTRIES - 1; e >= 0; e--) begin
        if (!entry_valid_q[w][e]) begin
          sb_sch_free_tag_i[w] = tag_t'(e);
        end
      end
    end

    assign sb_sch_free_valid_i[w] = ~&entry_valid_q[w];

    // A second free entry remains once the lowest is cleared
    assign sb_sch_free_two_i[w]   = |(free_mask & (free_mask - entry_mask_t'(1)));
    assign sb_wc_pending_x[w]     = |entry_valid_q[w];
  end

  assign sb_wb_entry_valid_x = entry_valid_q;
  assign sb_sch_cross_i      = cross_q;

endmodule
