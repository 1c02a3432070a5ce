// ============================================================================
// yws_ibuf.sv : per-warp instruction slots and fetch arbiter
// ============================================================================

module yws_ibuf
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    parameter  int SCHED_ID  = 0,
    localparam int LW        = NUM_WARPS / NUM_SCHED
) (
    input logic clk,
    input logic rst_n,

    // Fetch request and response
    output logic       ws_fe_req_valid_f,
    input  logic       fe_ws_req_ready_f,
    output fetch_req_t ws_fe_req_f,
    input  logic       fe_ws_rsp_valid_r,
    output logic       ws_fe_rsp_ready_r,
    input  fetch_rsp_t fe_ws_rsp_r,

    // Launch and warp state
    input logic                wc_ib_launch_valid_x,
    input warp_t               wc_ib_launch_warp_x,
    input pc_t                 wc_ib_launch_pc_x,
    input logic       [LW-1:0] wc_ib_fetch_enable_x,
    input reg_count_t [LW-1:0] wc_ib_reg_count_x,

    // Fill towards the scoreboard
    output logic  ib_sb_fill_valid_r,
    output warp_t ib_sb_fill_warp_r,
    output logic  ib_sb_fill_slot_r,
    output uop_t  ib_sb_fill_uop_r,

    // Head slots
    output logic        [LW-1:0] ib_sch_head_valid_i,
    output logic        [LW-1:0] ib_sch_head_slot_i,
    output pc_t         [LW-1:0] ib_sch_head_pc_i,
    output uop_t        [LW-1:0] ib_sch_head_uop_i,
    output slot_fault_e [LW-1:0] ib_sch_head_fault_i,

    // Slots behind the heads
    output logic        [LW-1:0] ib_sch_other_valid_i,
    output pc_t         [LW-1:0] ib_sch_other_pc_i,
    output uop_t        [LW-1:0] ib_sch_other_uop_i,
    output slot_fault_e [LW-1:0] ib_sch_other_fault_i,

    // Issue
    input logic  sch_ib_pop_valid_i,
    input warp_t sch_ib_pop_warp_i,

    // Redirect
    input logic  rs_ib_redirect_valid_x,
    input warp_t rs_ib_redirect_warp_x,
    input pc_t   rs_ib_redirect_pc_x,

    // Drain
    output logic [LW-1:0] ib_wc_fetch_busy_x
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam int INFLIGHT_W = 2;
  localparam int INDEX_W = $clog2(LW);

  typedef logic [INFLIGHT_W-1:0] inflight_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Opaque to the fetch model, returned unchanged
  typedef struct packed {
    logic  epoch;
    logic  slot;
    warp_t warp;
  } ib_tag_t;

  // ==========================================================================
  // State
  // ==========================================================================

  logic        [LW-1:0][SLOTS-1:0] slot_valid_q;
  uop_t        [LW-1:0][SLOTS-1:0] slot_uop_q;
  pc_t         [LW-1:0][SLOTS-1:0] slot_pc_q;
  slot_fault_e [LW-1:0][SLOTS-1:0] slot_fault_q;
  logic        [LW-1:0]            head_q;
  logic        [LW-1:0]            tail_q;
  logic        [LW-1:0]            epoch_q;
  inflight_t   [LW-1:0]            inflight_q;
  pc_t         [LW-1:0]            fetch_pc_q;

  logic                            req_valid_q;
  fetch_req_t                      req_q;
  logic        [LW-1:0]            rr_above_q;

  logic                            rsp_valid_q;
  fetch_rsp_t                      rsp_q;

  // ==========================================================================
  // Fetch response register
  // ==========================================================================

  // The response is registered at the port and used only from the register
  logic                            rsp_accept_r0;

  assign ws_fe_rsp_ready_r = rst_n;
  assign rsp_accept_r0     = fe_ws_rsp_valid_r & ws_fe_rsp_ready_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_accept_r0;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_accept_r0) begin
      rsp_q <= fe_ws_rsp_r;
    end
  end

  // ==========================================================================
  // Per-warp events
  // ==========================================================================

  ib_tag_t          rsp_tag_r;
  logic             rsp_accept_r;
  logic    [LW-1:0] redirect_hit_x;
  logic    [LW-1:0] launch_hit_x;
  logic    [LW-1:0] restart_hit_x;
  logic    [LW-1:0] rsp_hit_r;
  logic    [LW-1:0] fill_hit_r;
  logic    [LW-1:0] pop_hit_i;
  logic    [LW-1:0] reserve_hit_f;

  assign rsp_tag_r    = ib_tag_t'(rsp_q.tag);
  assign rsp_accept_r = rsp_valid_q;

  always_comb begin
    for (int w = 0; w < LW; w++) begin
      redirect_hit_x[w] = rs_ib_redirect_valid_x && (rs_ib_redirect_warp_x == warp_t'(w));
      launch_hit_x[w]   = wc_ib_launch_valid_x && (wc_ib_launch_warp_x == warp_t'(w));
      restart_hit_x[w]  = redirect_hit_x[w] | launch_hit_x[w];
      rsp_hit_r[w]      = rsp_accept_r && (rsp_tag_r.warp == warp_t'(w));
      pop_hit_i[w]      = sch_ib_pop_valid_i && (sch_ib_pop_warp_i == warp_t'(w));
    end
  end

  // A response from before the latest redirect or launch is stale. A redirect
  // in the cycle it leaves the register also makes it stale.
  always_comb begin
    for (int w = 0; w < LW; w++) begin
      fill_hit_r[w] = rsp_hit_r[w] && (rsp_tag_r.epoch == epoch_q[w]) && !restart_hit_x[w];
    end
  end

  // ==========================================================================
  // Fill normalization and slot fault
  // ==========================================================================

  uop_t        rsp_uop_r;
  uop_t        norm_uop_r;
  reg_count_t  fill_reg_count_r;
  logic        bad_op_r;
  logic        reg_range_r;
  slot_fault_e fill_fault_r;

  assign rsp_uop_r        = rsp_q.uop;
  assign fill_reg_count_r = wc_ib_reg_count_x[index_t'(rsp_tag_r.warp)];

  // CTRL keeps only the BRA condition source
  always_comb begin
    norm_uop_r = rsp_uop_r;
    bad_op_r   = 1'b0;
    if (rsp_uop_r.unit == UNIT_CTRL) begin
      norm_uop_r.dst_valid = 1'b0;
      norm_uop_r.src_valid = '0;
      if (rsp_uop_r.opcode == CTRL_BRA) begin
        norm_uop_r.src_valid[0] = rsp_uop_r.src_valid[0];
      end
      bad_op_r = rsp_uop_r.opcode > OPCODE_W'(CTRL_BAR);
    end
  end

  always_comb begin
    reg_range_r = norm_uop_r.dst_valid && ({1'b0, norm_uop_r.dst} >= fill_reg_count_r);
    for (int k = 0; k < NUM_SRC; k++) begin
      reg_range_r |= norm_uop_r.src_valid[k] && ({1'b0, norm_uop_r.src[k]} >= fill_reg_count_r);
    end
  end

  always_comb begin
    if (bad_op_r) begin
      fill_fault_r = SLOT_BAD_OP;
    end else if (reg_range_r) begin
      fill_fault_r = SLOT_REG_RANGE;
    end else begin
      fill_fault_r = SLOT_OK;
    end
  end

  assign ib_sb_fill_valid_r = |fill_hit_r;
  assign ib_sb_fill_warp_r  = rsp_tag_r.warp;
  assign ib_sb_fill_slot_r  = rsp_tag_r.slot;
  assign ib_sb_fill_uop_r   = norm_uop_r;

  // ==========================================================================
  // Fetch arbiter
  // ==========================================================================

  logic       [LW-1:0] slot_room_f;
  logic       [LW-1:0] eligible_f;
  logic       [LW-1:0] eligible_above_f;
  logic       [LW-1:0] lowest_above_f;
  logic       [LW-1:0] lowest_all_f;
  logic                any_above_f;
  logic       [LW-1:0] pick_onehot_f;
  logic       [LW-1:0] rr_above_d;
  warp_t               pick_warp_f;
  logic                pick_valid_f;
  logic                req_load_f;
  logic                reserve_f;
  pc_t                 pick_pc_f;
  pc_t                 pick_pc_next_f;
  ib_tag_t             pick_tag_f;
  fetch_req_t          req_d;

  // Room when valid slots plus fetches in flight stay below two
  always_comb begin
    for (int w = 0; w < LW; w++) begin
      unique case ({
        slot_valid_q[w], inflight_q[w]
      })
        {2'b00, 2'd0}, {2'b00, 2'd1}, {2'b01, 2'd0}, {2'b10, 2'd0} : slot_room_f[w] = 1'b1;
        default:                                                     slot_room_f[w] = 1'b0;
      endcase
    end
  end

  // A warp restarted in this cycle can still be picked. Its request carries
  // the old epoch and is dropped when it returns.
  assign eligible_f       = wc_ib_fetch_enable_x & slot_room_f;
  assign eligible_above_f = eligible_f & rr_above_q;

  // Round robin from the warp after the last grant
  yws_lowest_set #(
      .N(LW)
  ) u_pick_above (
      .set_request_x(eligible_above_f),
      .set_lowest_x (lowest_above_f),
      .set_any_x    (any_above_f)
  );

  yws_lowest_set #(
      .N(LW)
  ) u_pick_all (
      .set_request_x(eligible_f),
      .set_lowest_x (lowest_all_f),
      .set_any_x    (pick_valid_f)
  );

  assign pick_onehot_f = any_above_f ? lowest_above_f : lowest_all_f;

  always_comb begin
    pick_warp_f = '0;
    for (int w = 0; w < LW; w++) begin
      if (pick_onehot_f[w]) begin
        pick_warp_f = pick_warp_f | warp_t'(w);
      end
    end
  end

  // Warps above the pick
  assign rr_above_d[0] = 1'b0;

  for (genvar w = 1; w < LW; w++) begin : g_above
    assign rr_above_d[w] = |pick_onehot_f[w-1:0];
  end

  assign pick_pc_f      = fetch_pc_q[index_t'(pick_warp_f)];
  assign pick_pc_next_f = pick_pc_f + PC_W'(1);

  always_comb begin
    pick_tag_f.epoch = epoch_q[index_t'(pick_warp_f)];
    pick_tag_f.slot  = tail_q[index_t'(pick_warp_f)];
    pick_tag_f.warp  = pick_warp_f;
  end

  // The request register holds valid and payload until the handshake. A slot
  // is reserved, and the fetch counted in flight, when the register loads.
  assign req_load_f    = !req_valid_q || fe_ws_req_ready_f;
  assign reserve_f     = req_load_f && pick_valid_f;
  assign reserve_hit_f = reserve_f ? pick_onehot_f : '0;

  always_comb begin
    req_d.warp = warp_t'(int'(pick_warp_f) * NUM_SCHED + SCHED_ID);
    req_d.pc   = pick_pc_f;
    req_d.tag  = fetch_tag_t'(pick_tag_f);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load_f) begin
      req_valid_q <= pick_valid_f;
    end
  end

  always_ff @(posedge clk) begin
    if (reserve_f) begin
      req_q <= req_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_above_q <= '0;
    end else if (reserve_f) begin
      rr_above_q <= rr_above_d;
    end
  end

  assign ws_fe_req_valid_f = req_valid_q;
  assign ws_fe_req_f       = req_q;

  // ==========================================================================
  // Per-warp control
  // ==========================================================================

  for (genvar w = 0; w < LW; w++) begin : g_warp
    logic                  control_en;
    logic                  head_d;
    logic                  tail_d;
    logic                  epoch_d;
    inflight_t             inflight_d;
    pc_t                   fetch_pc_d;
    logic      [SLOTS-1:0] slot_valid_d;

    assign control_en = restart_hit_x[w] | rsp_hit_r[w] | pop_hit_i[w] | reserve_hit_f[w];

    // Redirect and launch win over a same-cycle fill, pop or reservation
    always_comb begin
      head_d       = head_q[w];
      tail_d       = tail_q[w];
      epoch_d      = epoch_q[w];
      fetch_pc_d   = fetch_pc_q[w];
      slot_valid_d = slot_valid_q[w];
      inflight_d   = inflight_q[w] + inflight_t'(reserve_hit_f[w]) - inflight_t'(rsp_hit_r[w]);
      if (restart_hit_x[w]) begin
        head_d       = 1'b0;
        tail_d       = 1'b0;
        epoch_d      = ~epoch_q[w];
        fetch_pc_d   = launch_hit_x[w] ? wc_ib_launch_pc_x : rs_ib_redirect_pc_x;
        slot_valid_d = '0;
      end else begin
        if (reserve_hit_f[w]) begin
          tail_d     = ~tail_q[w];
          fetch_pc_d = pick_pc_next_f;
        end
        if (pop_hit_i[w]) begin
          head_d                  = ~head_q[w];
          slot_valid_d[head_q[w]] = 1'b0;
        end
        if (fill_hit_r[w]) begin
          slot_valid_d[rsp_tag_r.slot] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[w]       <= 1'b0;
        tail_q[w]       <= 1'b0;
        epoch_q[w]      <= 1'b0;
        inflight_q[w]   <= '0;
        fetch_pc_q[w]   <= '0;
        slot_valid_q[w] <= '0;
      end else if (control_en) begin
        head_q[w]       <= head_d;
        tail_q[w]       <= tail_d;
        epoch_q[w]      <= epoch_d;
        inflight_q[w]   <= inflight_d;
        fetch_pc_q[w]   <= fetch_pc_d;
        slot_valid_q[w] <= slot_valid_d;
      end
    end

    // Slot payloads
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic pc_en;
      logic uop_en;

      assign pc_en  = reserve_hit_f[w] && (tail_q[w] == 1'(s));
      assign uop_en = fill_hit_r[w] && (rsp_tag_r.slot == 1'(s));

      always_ff @(posedge clk) begin
        if (pc_en) begin
          slot_pc_q[w][s] <= pick_pc_f;
        end
      end

      always_ff @(posedge clk) begin
        if (uop_en) begin
          slot_uop_q[w][s] <= norm_uop_r;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_fault_q[w][s] <= SLOT_OK;
        end else if (uop_en) begin
          slot_fault_q[w][s] <= fill_fault_r;
        end
      end
    end

    // Head outputs
    assign ib_sch_head_valid_i[w] = slot_valid_q[w][head_q[w]];
    assign ib_sch_head_slot_i[w]  = head_q[w];
    assign ib_sch_head_pc_i[w]    = slot_pc_q[w][head_q[w]];
    assign ib_sch_head_uop_i[w]   = slot_uop_q[w][head_q[w]];
    assign ib_sch_head_fault_i[w] = slot_fault_q[w][head_q[w]];

    // Other slot
    assign ib_sch_other_valid_i[w] = slot_valid_q[w][!head_q[w]];
    assign ib_sch_other_pc_i[w]    = slot_pc_q[w][!head_q[w]];
    assign ib_sch_other_uop_i[w]   = slot_uop_q[w][!head_q[w]];
    assign ib_sch_other_fault_i[w] = slot_fault_q[w][!head_q[w]];

    assign ib_wc_fetch_busy_x[w]  = |inflight_q[w];
  end

endmodule
