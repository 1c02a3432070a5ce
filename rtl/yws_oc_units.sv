// ============================================================================
// yws_oc_units.sv : collector unit state and operand storage
// ============================================================================

module yws_oc_units
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int NUM_CU    = 8
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    input logic   [NUM_SCHED-1:0][ NUM_CU-1:0]                alloc_unit_x,
    input issue_t [NUM_SCHED-1:0]                             sch_oc_alloc_i,
    input logic   [NUM_SCHED-1:0][NUM_SRC-1:0]                alloc_needed_x,
    input logic   [NUM_SCHED-1:0][NUM_SRC-1:0][  NUM_SRC-1:0] alloc_follow_x,
    input logic   [NUM_SCHED-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] alloc_bank_x,
    input row_t   [NUM_SCHED-1:0][NUM_SRC-1:0]                alloc_row_x,

    // Operand reads
    output logic      [NUM_CU-1:0][NUM_SRC-1:0]                unit_pending_c1,
    output logic      [NUM_CU-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] unit_bank_x,
    output row_t      [NUM_CU-1:0][NUM_SRC-1:0]                unit_row_x,
    input  logic      [NUM_CU-1:0][NUM_SRC-1:0]                arb_grant_c1,
    input  row_data_t [NUM_CU-1:0][NUM_SRC-1:0]                xbar_data_c3,
    output logic      [NUM_CU-1:0][NUM_SRC-1:0]                unit_fill_c3,

    // Dispatch and LDST accept
    input logic  [   NUM_CU-1:0] unit_move_x,
    input logic  [   NUM_CU-1:0] unit_release_x,
    input logic  [   NUM_CU-1:0] unit_replay_x,
    input mask_t [NUM_SCHED-1:0] accept_reject_x,

    // Unit status
    output logic      [NUM_CU-1:0]                unit_valid_x,
    output warp_t     [NUM_CU-1:0]                unit_warp_x,
    output logic      [NUM_CU-1:0][NUM_SCHED-1:0] unit_port_x,
    output logic      [NUM_CU-1:0][  NUM_PIPES:0] unit_kind_x,
    output logic      [NUM_CU-1:0]                unit_ready_x,
    output logic      [NUM_CU-1:0]                unit_wait_x,
    output logic      [NUM_CU-1:0]                unit_free_x,
    output dispatch_t [NUM_CU-1:0]                unit_payload_x,

    // Counter events
    output logic [NUM_CU-1:0] unit_collecting_x,
    output logic [NUM_CU-1:0] unit_collected_x
);

  typedef enum logic [1:0] {
    CU_COLLECT = 2'd0,
    CU_READY   = 2'd1,
    CU_ACCEPT  = 2'd2
  } cu_state_e;

  // ==========================================================================
  // Same-warp check at allocation
  // ==========================================================================

  // older_warp_q[u][j] marks an older unit j of the same warp as u. The row
  // is written at allocation against the units that stay valid, and a
  // column clears when its unit is freed, so the dispatch check reads flops.
  logic [NUM_SCHED-1:0][NUM_CU-1:0] stay_same_warp_x;
  logic [NUM_CU-1:0][NUM_CU-1:0]    older_warp_q;

  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      for (int j = 0; j < NUM_CU; j++) begin
        stay_same_warp_x[p][j] = unit_valid_x[j] & ~unit_free_x[j]
                               & (unit_warp_x[j] == sch_oc_alloc_i[p].warp);
      end
    end
  end

  // ==========================================================================
  // Units
  // ==========================================================================

  for (genvar u = 0; u < NUM_CU; u++) begin : g_unit

    // Allocation record of the chosen scheduler
    logic                                     alloc_en;
    issue_t                                   alloc_issue;
    logic      [  NUM_SRC-1:0]                alloc_needed;
    logic      [  NUM_SRC-1:0][  NUM_SRC-1:0] alloc_follow;
    logic      [  NUM_SRC-1:0][NUM_BANKS-1:0] alloc_bank;
    row_t      [  NUM_SRC-1:0]                alloc_row;
    logic      [NUM_SCHED-1:0]                alloc_port;
    logic      [   NUM_CU-1:0]                alloc_older_warp;
    logic      [  NUM_PIPES:0]                alloc_kind;

    // Control state
    logic                                     valid_q;
    cu_state_e                                state_q;
    warp_t                                    warp_q;
    logic      [NUM_SCHED-1:0]                port_q;
    logic      [  NUM_PIPES:0]                kind_q;
    logic      [  NUM_SRC-1:0]                needed_q;
    logic      [  NUM_SRC-1:0]                requested_q;
    logic      [  NUM_SRC-1:0]                present_q;
    logic      [  NUM_SRC-1:0]                fill_c2_q;
    logic      [  NUM_SRC-1:0]                fill_c3_q;
    logic      [  NUM_SRC-1:0][  NUM_SRC-1:0] follow_q;
    logic      [  NUM_SRC-1:0][NUM_BANKS-1:0] bank_q;

    // Instruction and operands
    pc_t                                      pc_q;
    uop_t                                     uop_q;
    mask_t                                    mask_q;
    tag_t                                     tag_q;
    row_t      [  NUM_SRC-1:0]                row_q;
    row_data_t [  NUM_SRC-1:0]                data_q;

    // Next state
    logic                                     valid_en;
    logic                                     state_en;
    cu_state_e                                state_d;
    logic                                     mask_en;
    logic                                     requested_en;
    logic                                     present_en;
    mask_t                                    mask_d;
    logic      [  NUM_SRC-1:0]                fill_c1;
    logic      [  NUM_SRC-1:0]                present_d;
    logic                                     collect_done;
    logic                                     move_ldst;
    logic                                     replay;
    mask_t                                    reject_x;

    // Chosen scheduler
    always_comb begin
      alloc_en         = 1'b0;
      alloc_issue      = '0;
      alloc_needed     = '0;
      alloc_follow     = '0;
      alloc_bank       = '0;
      alloc_row        = '0;
      alloc_older_warp = '0;
      reject_x         = '0;
      for (int p = 0; p < NUM_SCHED; p++) begin
        alloc_port[p] = alloc_unit_x[p][u];
        if (alloc_unit_x[p][u]) begin
          alloc_en         = 1'b1;
          alloc_issue      = alloc_issue | sch_oc_alloc_i[p];
          alloc_needed     = alloc_needed | alloc_needed_x[p];
          alloc_follow     = alloc_follow | alloc_follow_x[p];
          alloc_bank       = alloc_bank | alloc_bank_x[p];
          alloc_row        = alloc_row | alloc_row_x[p];
          alloc_older_warp = alloc_older_warp | stay_same_warp_x[p];
        end
        if (port_q[p]) begin
          reject_x = reject_x | accept_reject_x[p];
        end
      end
      alloc_kind                       = '0;
      alloc_kind[alloc_issue.uop.unit] = 1'b1;
    end

    // Grant spreads to the sources that follow it
    always_comb begin
      for (int k = 0; k < NUM_SRC; k++) begin
        fill_c1[k] = 1'b0;
        for (int j = 0; j < NUM_SRC; j++) begin
          fill_c1[k] = fill_c1[k] | (arb_grant_c1[u][j] & follow_q[j][k]);
        end
      end
    end

    assign present_d    = present_q | fill_c3_q;
    assign collect_done = valid_q & (state_q == CU_COLLECT) & ~|(needed_q & ~present_d);
    assign move_ldst    = unit_move_x[u] & kind_q[UNIT_LDST];
    assign replay       = unit_replay_x[u];

    // State transitions
    assign valid_en     = alloc_en | unit_free_x[u];
    assign state_en     = alloc_en | collect_done | move_ldst | replay;
    assign mask_en      = alloc_en | replay;
    assign mask_d       = alloc_en ? alloc_issue.mask : reject_x;

    always_comb begin
      if (alloc_en) begin
        state_d = |alloc_needed ? CU_COLLECT : CU_READY;
      end else if (move_ldst) begin
        state_d = CU_ACCEPT;
      end else begin
        state_d = CU_READY;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (valid_en) begin
        valid_q <= alloc_en;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= CU_COLLECT;
      end else if (state_en) begin
        state_q <= state_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        warp_q   <= '0;
        port_q   <= '0;
        kind_q   <= '0;
        needed_q <= '0;
        follow_q <= '0;
        bank_q   <= '0;
      end else if (alloc_en) begin
        warp_q   <= alloc_issue.warp;
        port_q   <= alloc_port;
        kind_q   <= alloc_kind;
        needed_q <= alloc_needed;
        follow_q <= alloc_follow;
        bank_q   <= alloc_bank;
      end
    end

    // Read and fill flags
    assign requested_en = alloc_en | (|arb_grant_c1[u]);
    assign present_en   = alloc_en | (|fill_c3_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        requested_q <= '0;
      end else if (requested_en) begin
        requested_q <= alloc_en ? '0 : requested_q | arb_grant_c1[u];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        present_q <= '0;
      end else if (present_en) begin
        present_q <= alloc_en ? '0 : present_d;
      end
    end

    // A grant in C1 drives the RAM pins in C2 and returns data in C3
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_c2_q <= '0;
        fill_c3_q <= '0;
      end else begin
        fill_c2_q <= fill_c1;
        fill_c3_q <= fill_c2_q;
      end
    end

    // Instruction fields
    always_ff @(posedge clk) begin
      if (alloc_en) begin
        pc_q  <= alloc_issue.pc;
        uop_q <= alloc_issue.uop;
        tag_q <= alloc_issue.tag;
        row_q <= alloc_row;
      end
    end

    always_ff @(posedge clk) begin
      if (mask_en) begin
        mask_q <= mask_d;
      end
    end

    // Operand data from the crossbar
    for (genvar k = 0; k < NUM_SRC; k++) begin : g_operand
      always_ff @(posedge clk) begin
        if (fill_c3_q[k]) begin
          data_q[k] <= xbar_data_c3[u][k];
        end
      end
    end

    // Same-warp order
    for (genvar j = 0; j < NUM_CU; j++) begin : g_older
      if (j == u) begin : g_self
        assign older_warp_q[u][j] = 1'b0;
      end else begin : g_other
        logic older_en;
        logic bit_q;

        assign older_en = alloc_en | unit_free_x[j];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bit_q <= 1'b0;
          end else if (older_en) begin
            bit_q <= alloc_en & alloc_older_warp[j];
          end
        end

        assign older_warp_q[u][j] = bit_q;
      end
    end

    // Outputs
    assign unit_valid_x[u] = valid_q;
    assign unit_warp_x[u] = warp_q;
    assign unit_port_x[u] = port_q;
    assign unit_kind_x[u] = kind_q;
    assign unit_ready_x[u] = valid_q & (state_q == CU_READY) & ~|older_warp_q[u];
    assign unit_wait_x[u] = valid_q & (state_q == CU_ACCEPT);
    assign unit_free_x[u] = valid_q & ((unit_move_x[u] & ~kind_q[UNIT_LDST]) | unit_release_x[u]);
    assign unit_pending_c1[u] = needed_q & ~requested_q & {NUM_SRC{valid_q}};
    assign unit_bank_x[u] = bank_q;
    assign unit_row_x[u] = row_q;
    assign unit_collecting_x[u] = valid_q & (state_q == CU_COLLECT);
    assign unit_collected_x[u] = collect_done;
    assign unit_fill_c3[u] = fill_c3_q;

    always_comb begin
      unit_payload_x[u].warp    = warp_q;
      unit_payload_x[u].tag     = tag_q;
      unit_payload_x[u].pc      = pc_q;
      unit_payload_x[u].uop     = uop_q;
      unit_payload_x[u].mask    = mask_q;
      unit_payload_x[u].operand = data_q;
    end
  end

endmodule
