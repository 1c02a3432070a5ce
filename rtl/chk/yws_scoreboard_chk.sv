// ============================================================================
// yws_scoreboard_chk.sv : scoreboard assertions
// ============================================================================

module yws_scoreboard_chk
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    parameter  int NUM_BANKS = 4,
    localparam int LW        = NUM_WARPS / NUM_SCHED,
    localparam int FLAGS_W   = NUM_SRC + 1,
    localparam int REGS_W    = REG_W * (NUM_SRC + 1)
) (
    input logic                                                          clk,
    // Assertions are disabled by the same asynchronous reset as the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                                          sch_sb_issue_valid_i,
    input warp_t                                                         sch_sb_issue_warp_i,
    input logic                                                          sch_sb_issue_slot_i,
    input logic                                                          sch_sb_issue_alloc_i,
    input reg_t                                                          sch_sb_issue_dst_i,
    input tag_t                                                          sch_sb_issue_tag_i,
    input logic        [       LW-1:0]                                   sb_sch_free_valid_i,
    input logic        [       LW-1:0]                                   sb_sch_free_two_i,
    input tag_t        [       LW-1:0]                                   sb_sch_free_tag_i,
    input logic        [NUM_BANKS-1:0]                                   wb_sb_release_valid_w,
    input release_t    [NUM_BANKS-1:0]                                   wb_sb_release_w,
    input logic        [       LW-1:0][PWT_ENTRIES-1:0]                  entry_valid_q,
    input lane_count_t [       LW-1:0][PWT_ENTRIES-1:0]                  entry_lanes_q,
    input reg_t        [       LW-1:0][PWT_ENTRIES-1:0]                  entry_reg_q,
    input logic        [       LW-1:0][      SLOTS-1:0]                  cross_q,
    input logic        [       LW-1:0][      SLOTS-1:0][PWT_ENTRIES-1:0] dep_q,
    input logic        [       LW-1:0][      SLOTS-1:0][    FLAGS_W-1:0] flags_q,
    input logic        [       LW-1:0][      SLOTS-1:0][     REGS_W-1:0] regs_q
);

  // ==========================================================================
  // Derived terms
  // ==========================================================================

  localparam int INDEX_W = $clog2(LW);

  typedef logic [INDEX_W-1:0] index_t;

  index_t issue_index_i;
  logic   dep_orphan_x;
  logic   alloc_dst_valid_i;
  reg_t   alloc_dst_i;

  always_comb begin
    dep_orphan_x = 1'b0;
    for (int w = 0; w < LW; w++) begin
      for (int s = 0; s < SLOTS; s++) begin
        dep_orphan_x |= |(dep_q[w][s] & ~entry_valid_q[w]);
      end
    end
  end

  assign issue_index_i     = index_t'(sch_sb_issue_warp_i);

  // Stored destination of the issuing slot
  assign alloc_dst_valid_i = flags_q[issue_index_i][sch_sb_issue_slot_i][FLAGS_W-1];
  assign alloc_dst_i       = regs_q[issue_index_i][sch_sb_issue_slot_i][REGS_W-1-:REG_W];

  // ==========================================================================
  // Issue
  // ==========================================================================

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_sb_issue_valid_i && sch_sb_issue_alloc_i |->
      !entry_valid_q[issue_index_i][sch_sb_issue_tag_i])
  else $error("alloc into valid entry %0d of warp %0d", sch_sb_issue_tag_i, sch_sb_issue_warp_i);

  a_alloc_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_sb_issue_valid_i && sch_sb_issue_alloc_i |->
      sb_sch_free_valid_i[issue_index_i] &&
      sch_sb_issue_tag_i == sb_sch_free_tag_i[issue_index_i])
  else $error("alloc tag %0d is not the lowest free entry", sch_sb_issue_tag_i);

  // The hand-over to the other slot is precomputed from the stored fields
  a_alloc_dst :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_sb_issue_valid_i && sch_sb_issue_alloc_i |->
      alloc_dst_valid_i && alloc_dst_i == sch_sb_issue_dst_i)
  else $error("alloc dst %0d differs from the filled slot", sch_sb_issue_dst_i);

  a_issue_warp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_sb_issue_valid_i |-> int'(sch_sb_issue_warp_i) < LW)
  else $error("issue names warp %0d", sch_sb_issue_warp_i);

  // ==========================================================================
  // Release
  // ==========================================================================

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    index_t release_index_w;

    assign release_index_w = index_t'(wb_sb_release_w[b].warp);

    a_release_warp_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] |-> int'(wb_sb_release_w[b].warp) < LW &&
        int'(wb_sb_release_w[b].tag) < PWT_ENTRIES)
    else
      $error(
          "release on bank %0d names warp %0d entry %0d",
          b,
          wb_sb_release_w[b].warp,
          wb_sb_release_w[b].tag
      );

    a_release_valid_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] |->
        entry_valid_q[release_index_w][wb_sb_release_w[b].tag])
    else
      $error(
          "release on bank %0d names free entry %0d of warp %0d",
          b,
          wb_sb_release_w[b].tag,
          wb_sb_release_w[b].warp
      );

    a_release_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] |->
        wb_sb_release_w[b].count <= entry_lanes_q[release_index_w][wb_sb_release_w[b].tag])
    else
      $error(
          "release on bank %0d underflows entry %0d of warp %0d",
          b,
          wb_sb_release_w[b].tag,
          wb_sb_release_w[b].warp
      );

    for (genvar c = b + 1; c < NUM_BANKS; c++) begin : g_other
      a_release_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        wb_sb_release_valid_w[b] && wb_sb_release_valid_w[c] |->
          wb_sb_release_w[b].warp != wb_sb_release_w[c].warp ||
          wb_sb_release_w[b].tag != wb_sb_release_w[c].tag)
      else $error("banks %0d and %0d release one entry", b, c);
    end
  end

  // ==========================================================================
  // Masks
  // ==========================================================================

  // Free entries as seen by the selection
  logic free_two_wrong_x;

  always_comb begin
    free_two_wrong_x = 1'b0;
    for (int w = 0; w < LW; w++) begin
      free_two_wrong_x |= sb_sch_free_two_i[w] != ($countones(~entry_valid_q[w]) >= 2);
    end
  end

  a_free_two :
  assert property (@(posedge clk) disable iff (!rst_n) !free_two_wrong_x)
  else $error("at-least-two-free flag disagrees with the entry table");

  a_dep_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !dep_orphan_x)
  else $error("dependency mask names a free entry");

  // ==========================================================================
  // Proof twins
  // ==========================================================================

  // Same labels as the scoreboard proofs. Lanes still owed per entry and the
  // register each entry targets are kept from the issue and release ports.
  typedef struct packed {
    logic                          dst_valid;
    reg_t                          dst;
    logic [NUM_SRC-1:0]            src_valid;
    logic [NUM_SRC-1:0][REG_W-1:0] src;
  } twin_fields_t;

  twin_fields_t [LW-1:0][      SLOTS-1:0] twin_fields_q;
  lane_count_t  [LW-1:0][PWT_ENTRIES-1:0] twin_remaining_q;
  reg_t         [LW-1:0][PWT_ENTRIES-1:0] twin_reg_q;
  lane_count_t  [LW-1:0][PWT_ENTRIES-1:0] twin_released;
  twin_fields_t                           twin_fill;
  twin_fields_t                           twin_issue;
  logic                                   twin_hazard;
  logic                                   twin_entry_wrong;
  logic                                   twin_lanes_wrong;
  logic                                   twin_reg_wrong;
  logic                                   twin_fields_wrong;
  logic                                   twin_cross_wrong;
  logic                                   twin_dep_missing;

  assign twin_fill.dst_valid = yws_scoreboard.ib_sb_fill_uop_r.dst_valid;
  assign twin_fill.dst       = yws_scoreboard.ib_sb_fill_uop_r.dst;
  assign twin_fill.src_valid = yws_scoreboard.ib_sb_fill_uop_r.src_valid;
  assign twin_fill.src       = yws_scoreboard.ib_sb_fill_uop_r.src;
  assign twin_issue          = twin_fields_q[issue_index_i][sch_sb_issue_slot_i];

  function automatic logic twin_uses(input twin_fields_t fields, input reg_t register);
    logic hit;
    hit = fields.dst_valid && (fields.dst == register);
    for (int k = 0; k < NUM_SRC; k++) begin
      hit |= fields.src_valid[k] && (fields.src[k] == register);
    end
    return hit;
  endfunction

  always_ff @(posedge clk) begin
    if (yws_scoreboard.ib_sb_fill_valid_r) begin
      twin_fields_q[index_t'(yws_scoreboard.ib_sb_fill_warp_r)][yws_scoreboard.ib_sb_fill_slot_r]
          <= twin_fill;
    end
  end

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        twin_released[w][e] = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (wb_sb_release_valid_w[b] && (int'(wb_sb_release_w[b].warp) == w) &&
              (int'(wb_sb_release_w[b].tag) == e)) begin
            twin_released[w][e] = twin_released[w][e] + wb_sb_release_w[b].count;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_remaining_q <= '0;
    end else begin
      for (int w = 0; w < LW; w++) begin
        for (int e = 0; e < PWT_ENTRIES; e++) begin
          if (sch_sb_issue_valid_i && sch_sb_issue_alloc_i && (int'(issue_index_i) == w) &&
              (int'(sch_sb_issue_tag_i) == e)) begin
            twin_remaining_q[w][e] <= yws_scoreboard.sch_sb_issue_count_i;
          end else begin
            twin_remaining_q[w][e] <= twin_remaining_q[w][e] - twin_released[w][e];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sch_sb_issue_valid_i && sch_sb_issue_alloc_i) begin
      twin_reg_q[issue_index_i][sch_sb_issue_tag_i] <= sch_sb_issue_dst_i;
    end
  end

  // Slots filled and not yet issued
  logic [LW-1:0][SLOTS-1:0] twin_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_full_q <= '0;
    end else begin
      for (int w = 0; w < LW; w++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (yws_scoreboard.ib_sb_fill_valid_r &&
              (int'(index_t'(yws_scoreboard.ib_sb_fill_warp_r)) == w) &&
              (int'(yws_scoreboard.ib_sb_fill_slot_r) == s)) begin
            twin_full_q[w][s] <= 1'b1;
          end else if (sch_sb_issue_valid_i && (int'(issue_index_i) == w) &&
                       (int'(sch_sb_issue_slot_i) == s)) begin
            twin_full_q[w][s] <= 1'b0;
          end
        end
      end
    end
  end

  // Slot fields as the unit stores them
  twin_fields_t [LW-1:0][SLOTS-1:0] twin_stored;

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      for (int s = 0; s < SLOTS; s++) begin
        twin_stored[w][s].dst_valid = flags_q[w][s][FLAGS_W-1];
        twin_stored[w][s].src_valid = flags_q[w][s][NUM_SRC-1:0];
        twin_stored[w][s].dst       = regs_q[w][s][REGS_W-1-:REG_W];
        twin_stored[w][s].src       = regs_q[w][s][REG_W*NUM_SRC-1:0];
      end
    end
  end

  always_comb begin
    twin_hazard       = 1'b0;
    twin_entry_wrong  = 1'b0;
    twin_lanes_wrong  = 1'b0;
    twin_reg_wrong    = 1'b0;
    twin_fields_wrong = 1'b0;
    twin_cross_wrong  = 1'b0;
    twin_dep_missing  = 1'b0;
    for (int w = 0; w < LW; w++) begin
      for (int e = 0; e < PWT_ENTRIES; e++) begin
        twin_hazard |= sch_sb_issue_valid_i && (int'(issue_index_i) == w) &&
            (twin_remaining_q[w][e] != '0) && twin_uses(twin_issue, twin_reg_q[w][e]);
        twin_entry_wrong |= entry_valid_q[w][e] != (twin_remaining_q[w][e] != '0);
        twin_lanes_wrong |= entry_valid_q[w][e] && (entry_lanes_q[w][e] != twin_remaining_q[w][e]);
        twin_reg_wrong |= (twin_remaining_q[w][e] != '0) && (entry_reg_q[w][e] != twin_reg_q[w][e]);
        for (int s = 0; s < SLOTS; s++) begin
          twin_dep_missing |= twin_full_q[w][s] && entry_valid_q[w][e] &&
              twin_uses(twin_stored[w][s], entry_reg_q[w][e]) && !dep_q[w][s][e];
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        twin_fields_wrong |= twin_full_q[w][s] && (twin_stored[w][s] != twin_fields_q[w][s]);
        twin_cross_wrong |= cross_q[w][s] != (twin_stored[w][s].dst_valid &&
            twin_uses(twin_stored[w][1-s], twin_stored[w][s].dst));
      end
    end
  end

  a_fv_sb_issue_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_hazard)
  else $error("scoreboard: issue from warp %0d against a pending write", sch_sb_issue_warp_i);

  a_fv_sb_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_entry_wrong)
  else $error("scoreboard: entry valid while no lane is owed, or freed early");

  a_fv_sb_lane_count :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_lanes_wrong)
  else $error("scoreboard: entry lane count differs from the lanes owed");

  // Invariants that carry the issue proof by induction
  a_fv_sb_entry_reg :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_reg_wrong)
  else $error("scoreboard: pending entry holds another register than was allocated");

  a_fv_sb_slot_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_fields_wrong)
  else $error("scoreboard: stored slot fields differ from the fill");

  a_fv_sb_cross :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_cross_wrong)
  else $error("scoreboard: cross flag differs from the stored slot fields");

  a_fv_sb_dep_cover :
  assert property (@(posedge clk) disable iff (!rst_n) !twin_dep_missing)
  else $error("scoreboard: filled slot uses a pending register outside its dependency mask");

endmodule

bind yws_scoreboard yws_scoreboard_chk #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_BANKS(NUM_BANKS)
) u_chk (.*);
