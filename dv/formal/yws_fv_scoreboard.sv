// ============================================================================
// yws_fv_scoreboard.sv : scoreboard proof harness
// ============================================================================

module yws_fv_scoreboard
  import yws_pkg::*;
#(
    parameter  int NUM_BANKS = 2,
    localparam int LW        = NUM_WARPS
) (
    input logic clk,

    input logic  ib_sb_fill_valid_r,
    input warp_t ib_sb_fill_warp_r,
    input logic  ib_sb_fill_slot_r,
    input uop_t  ib_sb_fill_uop_r,

    input logic        sch_sb_issue_valid_i,
    input warp_t       sch_sb_issue_warp_i,
    input logic        sch_sb_issue_slot_i,
    input lane_count_t sch_sb_issue_count_i,

    input logic     [NUM_BANKS-1:0] wb_sb_release_valid_w,
    input release_t [NUM_BANKS-1:0] wb_sb_release_w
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
  // Slot contents as filled
  // ==========================================================================

  typedef struct packed {
    logic                          dst_valid;
    reg_t                          dst;
    logic [NUM_SRC-1:0]            src_valid;
    logic [NUM_SRC-1:0][REG_W-1:0] src;
  } fields_t;

  fields_t [LW-1:0][SLOTS-1:0] slot_fields_q;
  logic    [LW-1:0][SLOTS-1:0] slot_full_q;
  fields_t                     fill_fields;
  fields_t                     issue_fields;
  logic                        issue_alloc;
  reg_t                        issue_dst;

  assign fill_fields.dst_valid = ib_sb_fill_uop_r.dst_valid;
  assign fill_fields.dst       = ib_sb_fill_uop_r.dst;
  assign fill_fields.src_valid = ib_sb_fill_uop_r.src_valid;
  assign fill_fields.src       = ib_sb_fill_uop_r.src;

  assign issue_fields = slot_fields_q[sch_sb_issue_warp_i[$clog2(LW)-1:0]][sch_sb_issue_slot_i];
  assign issue_alloc  = issue_fields.dst_valid;
  assign issue_dst    = issue_fields.dst;

  always_ff @(posedge clk) begin
    for (int w = 0; w < LW; w++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!rst_n) begin
          slot_full_q[w][s] <= 1'b0;
        end else if (ib_sb_fill_valid_r && (int'(ib_sb_fill_warp_r) == w) &&
                     (int'(ib_sb_fill_slot_r) == s)) begin
          slot_full_q[w][s]   <= 1'b1;
          slot_fields_q[w][s] <= fill_fields;
        end else if (sch_sb_issue_valid_i && (int'(sch_sb_issue_warp_i) == w) &&
                     (int'(sch_sb_issue_slot_i) == s)) begin
          slot_full_q[w][s] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic [LW-1:0][      SLOTS-1:0] sb_sch_dep_clear_i;
  logic [LW-1:0][      SLOTS-1:0] sb_sch_cross_i;
  logic [LW-1:0]                  sb_sch_free_valid_i;
  logic [LW-1:0]                  sb_sch_free_two_i;
  tag_t [LW-1:0]                  sb_sch_free_tag_i;
  logic [LW-1:0]                  sb_wc_pending_x;
  logic [LW-1:0][PWT_ENTRIES-1:0] sb_wb_entry_valid_x;
  tag_t                           issue_tag;

  assign issue_tag = sb_sch_free_tag_i[sch_sb_issue_warp_i[$clog2(LW)-1:0]];

  yws_scoreboard #(
      .NUM_SCHED(1),
      .NUM_BANKS(NUM_BANKS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ib_sb_fill_valid_r   (ib_sb_fill_valid_r),
      .ib_sb_fill_warp_r    (ib_sb_fill_warp_r),
      .ib_sb_fill_slot_r    (ib_sb_fill_slot_r),
      .ib_sb_fill_uop_r     (ib_sb_fill_uop_r),
      .sch_sb_issue_valid_i (sch_sb_issue_valid_i),
      .sch_sb_issue_warp_i  (sch_sb_issue_warp_i),
      .sch_sb_issue_slot_i  (sch_sb_issue_slot_i),
      .sch_sb_issue_alloc_i (issue_alloc),
      .sch_sb_issue_dst_i   (issue_dst),
      .sch_sb_issue_tag_i   (issue_tag),
      .sch_sb_issue_count_i (sch_sb_issue_count_i),
      .sb_sch_dep_clear_i   (sb_sch_dep_clear_i),
      .sb_sch_cross_i       (sb_sch_cross_i),
      .sb_sch_free_valid_i  (sb_sch_free_valid_i),
      .sb_sch_free_two_i    (sb_sch_free_two_i),
      .sb_sch_free_tag_i    (sb_sch_free_tag_i),
      .wb_sb_release_valid_w(wb_sb_release_valid_w),
      .wb_sb_release_w      (wb_sb_release_w),
      .sb_wc_pending_x      (sb_wc_pending_x),
      .sb_wb_entry_valid_x  (sb_wb_entry_valid_x)
  );

  // ==========================================================================
  // Pending writes as the writeback sees them
  // ==========================================================================

  // Lanes still to be written per entry, and the register each one targets
  lane_count_t [LW-1:0][PWT_ENTRIES-1:0] remaining_q;
  reg_t        [LW-1:0][PWT_ENTRIES-1:0] pending_reg_q;
  lane_count_t [LW-1:0][PWT_ENTRIES-1:0] released;
  logic        [LW-1:0][PWT_ENTRIES-1:0] release_any;

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        released[w][e]    = '0;
        release_any[w][e] = 1'b0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (wb_sb_release_valid_w[b] && (int'(wb_sb_release_w[b].warp) == w) &&
              (int'(wb_sb_release_w[b].tag) == e)) begin
            released[w][e]    = released[w][e] + wb_sb_release_w[b].count;
            release_any[w][e] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < LW; w++) begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        if (!rst_n) begin
          remaining_q[w][e] <= '0;
        end else if (sch_sb_issue_valid_i && issue_alloc && (int'(sch_sb_issue_warp_i) == w) &&
                     (int'(issue_tag) == e)) begin
          remaining_q[w][e]   <= sch_sb_issue_count_i;
          pending_reg_q[w][e] <= issue_dst;
        end else begin
          remaining_q[w][e] <= remaining_q[w][e] - released[w][e];
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      assume (int'(ib_sb_fill_warp_r) < LW);
      assume (int'(sch_sb_issue_warp_i) < LW);
      if (ib_sb_fill_valid_r) begin
        assume (!slot_full_q[ib_sb_fill_warp_r[$clog2(LW)-1:0]][ib_sb_fill_slot_r]);
      end
      if (sch_sb_issue_valid_i) begin
        assume (slot_full_q[sch_sb_issue_warp_i[$clog2(LW)-1:0]][sch_sb_issue_slot_i]);
        assume (sb_sch_dep_clear_i[sch_sb_issue_warp_i[$clog2(LW)-1:0]][sch_sb_issue_slot_i]);
        assume (sch_sb_issue_count_i != '0);
        assume (int'(sch_sb_issue_count_i) <= NUM_LANES);
        if (issue_alloc) begin
          assume (sb_sch_free_valid_i[sch_sb_issue_warp_i[$clog2(LW)-1:0]]);
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (wb_sb_release_valid_w[b]) begin
          assume (int'(wb_sb_release_w[b].warp) < LW);
          assume (int'(wb_sb_release_w[b].tag) < PWT_ENTRIES);
          assume (wb_sb_release_w[b].count != '0);
        end
        for (int c = 0; c < b; c++) begin
          assume (!(wb_sb_release_valid_w[b] && wb_sb_release_valid_w[c] &&
                    (wb_sb_release_w[b].warp == wb_sb_release_w[c].warp) &&
                    (wb_sb_release_w[b].tag == wb_sb_release_w[c].tag)));
        end
      end
      // Releases carry lanes that are still to be written
      for (int w = 0; w < LW; w++) begin
        for (int e = 0; e < PWT_ENTRIES; e++) begin
          assume (!release_any[w][e] || (released[w][e] <= remaining_q[w][e]));
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic issue_hazard;
  logic entry_mismatch;
  logic lanes_mismatch;
  logic reg_mismatch;
  logic fields_mismatch;
  logic cross_mismatch;
  logic dep_missing;

  function automatic logic uses(input fields_t fields, input reg_t register);
    logic hit;
    hit = fields.dst_valid && (fields.dst == register);
    for (int k = 0; k < NUM_SRC; k++) begin
      hit |= fields.src_valid[k] && (fields.src[k] == register);
    end
    return hit;
  endfunction

  // Slot fields as the unit stores them
  fields_t [LW-1:0][SLOTS-1:0] stored_fields;

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      for (int s = 0; s < SLOTS; s++) begin
        stored_fields[w][s].dst_valid = dut.flags_q[w][s].dst_valid;
        stored_fields[w][s].src_valid = dut.flags_q[w][s].src_valid;
        stored_fields[w][s].dst       = dut.regs_q[w][s].dst;
        stored_fields[w][s].src       = dut.regs_q[w][s].src;
      end
    end
  end

  always_comb begin
    issue_hazard    = 1'b0;
    entry_mismatch  = 1'b0;
    lanes_mismatch  = 1'b0;
    reg_mismatch    = 1'b0;
    fields_mismatch = 1'b0;
    cross_mismatch  = 1'b0;
    dep_missing     = 1'b0;
    for (int w = 0; w < LW; w++) begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        if (sch_sb_issue_valid_i && (int'(sch_sb_issue_warp_i) == w) &&
            (remaining_q[w][e] != '0) && uses(issue_fields, pending_reg_q[w][e])) begin
          issue_hazard = 1'b1;
        end
        entry_mismatch |= dut.entry_valid_q[w][e] != (remaining_q[w][e] != '0);
        lanes_mismatch |= dut.entry_valid_q[w][e] && (dut.entry_lanes_q[w][e] != remaining_q[w][e]);
        reg_mismatch |= (remaining_q[w][e] != '0) && (dut.entry_reg_q[w][e] != pending_reg_q[w][e]);
        for (int s = 0; s < SLOTS; s++) begin
          dep_missing |= slot_full_q[w][s] && dut.entry_valid_q[w][e] &&
              uses(stored_fields[w][s], dut.entry_reg_q[w][e]) && !dut.dep_q[w][s][e];
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        fields_mismatch |= slot_full_q[w][s] && (stored_fields[w][s] != slot_fields_q[w][s]);
        cross_mismatch |= dut.cross_q[w][s] != (stored_fields[w][s].dst_valid &&
            uses(stored_fields[w][1-s], stored_fields[w][s].dst));
      end
    end
  end

  // The issue proof is by induction. The last four assertions strengthen it
  // and hold on their own.
  always_comb begin
    if (rst_n) begin
      a_fv_sb_release_once : assert (!entry_mismatch);
      a_fv_sb_lane_count : assert (!lanes_mismatch);
`ifdef YWS_FV_ISSUE
      a_fv_sb_issue_clear : assert (!issue_hazard);
      a_fv_sb_entry_reg : assert (!reg_mismatch);
      a_fv_sb_slot_fields : assert (!fields_mismatch);
      a_fv_sb_cross : assert (!cross_mismatch);
      a_fv_sb_dep_cover : assert (!dep_missing);
`endif
    end
  end

endmodule
