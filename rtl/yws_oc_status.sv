// ============================================================================
// yws_oc_status.sv : collector unit events, counters and protocol errors
// ============================================================================

module yws_oc_status
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int NUM_CU    = 8
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    input  logic [NUM_SCHED-1:0][NUM_CU-1:0] alloc_unit_x,
    input  logic [NUM_SCHED-1:0][       4:0] alloc_held_x,
    output logic [   NUM_CU-1:0]             age_alloc_x,

    // Unit status
    input logic  [NUM_CU-1:0]                unit_valid_x,
    input warp_t [NUM_CU-1:0]                unit_warp_x,
    input logic  [NUM_CU-1:0][NUM_SCHED-1:0] unit_port_x,
    input logic  [NUM_CU-1:0][  NUM_PIPES:0] unit_kind_x,
    input logic  [NUM_CU-1:0]                unit_ready_x,
    input logic  [NUM_CU-1:0]                unit_wait_x,
    input logic  [NUM_CU-1:0]                unit_collecting_x,
    input logic  [NUM_CU-1:0]                unit_collected_x,

    // Bank conflicts
    input logic [NUM_BANKS-1:0] arb_conflict_c1,

    // Dispatch ports
    input  logic [NUM_SCHED-1:0][NUM_PIPES-1:0][CREDIT_W-1:0] credit_count_x,
    input  logic [NUM_SCHED-1:0][NUM_PIPES-1:0]               credit_over_x,
    output logic [NUM_SCHED-1:0][NUM_PIPES-1:0]               credit_ok_x,
    output logic [NUM_SCHED-1:0][   NUM_CU-1:0]               port_unit_x,
    input  logic [NUM_SCHED-1:0][   NUM_CU-1:0]               move_unit_x,

    // LDST accept
    input logic [NUM_SCHED-1:0][NUM_CU-1:0] accept_unit_x,
    input logic [NUM_SCHED-1:0]             accept_empty_x,
    input logic [NUM_SCHED-1:0]             accept_none_x,

    // Unit events
    output logic [   NUM_CU-1:0] unit_move_x,
    output logic [   NUM_CU-1:0] unit_release_x,
    output logic [   NUM_CU-1:0] unit_replay_x,
    output logic [   NUM_CU-1:0] unit_leaving_x,
    output logic [NUM_WARPS-1:0] oc_cu_held_x,

    // Counters and protocol errors
    output logic  [          4:0]      oc_cr_collecting_x,
    output logic  [          4:0]      oc_cr_collected_x,
    output logic  [          4:0]      oc_cr_conflict_x,
    output logic  [NUM_SCHED-1:0]      oc_cr_replay_x,
    output logic  [NUM_SCHED-1:0][4:0] oc_cr_held_x,
    output logic                       oc_cr_perr_valid_x,
    output perr_e                      oc_cr_perr_x
);

  // ==========================================================================
  // Allocated units
  // ==========================================================================

  always_comb begin
    age_alloc_x = '0;
    for (int p = 0; p < NUM_SCHED; p++) begin
      age_alloc_x = age_alloc_x | alloc_unit_x[p];
    end
  end

  // ==========================================================================
  // Port credits and units
  // ==========================================================================

  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        credit_ok_x[p][pipe] = |credit_count_x[p][pipe];
      end
      for (int u = 0; u < NUM_CU; u++) begin
        port_unit_x[p][u] = unit_port_x[u][p];
      end
    end
  end

  // ==========================================================================
  // Unit events from the ports
  // ==========================================================================

  always_comb begin
    unit_move_x    = '0;
    unit_release_x = '0;
    unit_replay_x  = '0;
    for (int p = 0; p < NUM_SCHED; p++) begin
      unit_move_x    = unit_move_x | move_unit_x[p];
      unit_release_x = unit_release_x | (accept_unit_x[p] & {NUM_CU{accept_empty_x[p]}});
      unit_replay_x  = unit_replay_x | (accept_unit_x[p] & {NUM_CU{~accept_empty_x[p]}});
    end
    unit_release_x = unit_release_x & unit_wait_x;
    unit_replay_x  = unit_replay_x & unit_wait_x;
  end

  // ==========================================================================
  // Units expected to free this cycle
  // ==========================================================================

  // A ready ALU or SFU unit whose pipe has a credit, or an LDST unit whose
  // registered accept is empty. Only registered terms are used, so the
  // schedulers can count the unit a cycle ahead without the dispatch choice.
  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      logic credit;
      credit = 1'b0;
      for (int p = 0; p < NUM_SCHED; p++) begin
        credit = credit | (unit_port_x[u][p] & unit_kind_x[u][UNIT_ALU] & credit_ok_x[p][UNIT_ALU]);
        credit = credit | (unit_port_x[u][p] & unit_kind_x[u][UNIT_SFU] & credit_ok_x[p][UNIT_SFU]);
      end
      unit_leaving_x[u] = (unit_ready_x[u] & credit) | unit_release_x[u];
    end
  end

  // ==========================================================================
  // Units held per warp
  // ==========================================================================

  // Each unit decodes its warp once, and every warp ORs its column
  logic [NUM_CU-1:0][NUM_WARPS-1:0] unit_warp_hot_x;

  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        unit_warp_hot_x[u][w] = unit_valid_x[u] & (unit_warp_x[u] == warp_t'(w));
      end
    end
    for (int w = 0; w < NUM_WARPS; w++) begin
      logic [NUM_CU-1:0] holder;
      for (int u = 0; u < NUM_CU; u++) begin
        holder[u] = unit_warp_hot_x[u][w];
      end
      oc_cu_held_x[w] = |holder;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Bank conflicts are counted one cycle after the arbitration, which keeps
  // the arbiter off the counter adders.
  logic [4:0] collecting_x;
  logic [4:0] collected_x;
  logic [4:0] conflict_x;
  logic [4:0] conflict_q;

  assign collecting_x = unit_count(UNIT_SPACE'(unit_collecting_x));
  assign collected_x  = unit_count(UNIT_SPACE'(unit_collected_x));
  assign conflict_x   = unit_count(UNIT_SPACE'(arb_conflict_c1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conflict_q <= '0;
    end else begin
      conflict_q <= conflict_x;
    end
  end

  assign oc_cr_collecting_x = collecting_x;
  assign oc_cr_collected_x  = collected_x;
  assign oc_cr_conflict_x   = conflict_q;
  assign oc_cr_held_x       = alloc_held_x;

  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      oc_cr_replay_x[p] = |(accept_unit_x[p] & unit_wait_x) & ~accept_empty_x[p];
    end
  end

  // ==========================================================================
  // Protocol errors
  // ==========================================================================

  // One error is reported per cycle. An accept with nothing outstanding is
  // reported ahead of a credit overflow in the same cycle.
  logic  perr_valid_q;
  perr_e perr_q;
  logic  perr_en;
  perr_e perr_d;

  assign perr_en = |accept_none_x | |credit_over_x;
  assign perr_d  = |accept_none_x ? PERR_ACCEPT_NONE : PERR_CREDIT_OVER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_valid_q <= 1'b0;
    end else begin
      perr_valid_q <= perr_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_q <= PERR_WB_FREE_ENTRY;
    end else if (perr_en) begin
      perr_q <= perr_d;
    end
  end

  assign oc_cr_perr_valid_x = perr_valid_q;
  assign oc_cr_perr_x       = perr_q;

endmodule
