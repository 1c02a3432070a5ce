// ============================================================================
// yws_oc_alloc.sv : collector unit allocation and operand placement
// ============================================================================

module yws_oc_alloc
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512,
    parameter int NUM_CU    = 8
) (
    input logic clk,
    input logic rst_n,

    // Scheduler requests
    input  logic   [NUM_SCHED-1:0] sch_oc_alloc_valid_i,
    input  issue_t [NUM_SCHED-1:0] sch_oc_alloc_i,
    output logic   [NUM_SCHED-1:0] oc_sch_cu_available_i,
    input  row_t   [NUM_WARPS-1:0] wc_oc_reg_base_x,

    // Unit occupancy
    input logic [NUM_CU-1:0]                unit_valid_x,
    input logic [NUM_CU-1:0][NUM_SCHED-1:0] unit_port_x,
    input logic [NUM_CU-1:0]                unit_free_x,

    // Units held per scheduler
    output logic [NUM_SCHED-1:0][4:0] alloc_held_x,

    // Chosen unit and operand placement per scheduler
    output logic [NUM_SCHED-1:0][ NUM_CU-1:0]                alloc_unit_x,
    output logic [NUM_SCHED-1:0][NUM_SRC-1:0]                alloc_needed_x,
    output logic [NUM_SCHED-1:0][NUM_SRC-1:0][  NUM_SRC-1:0] alloc_follow_x,
    output logic [NUM_SCHED-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] alloc_bank_x,
    output row_t [NUM_SCHED-1:0][NUM_SRC-1:0]                alloc_row_x
);

  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int HELD_W = $clog2(NUM_CU + 1);
  localparam row_t ROW_MASK = row_t'(BANK_ROWS - 1);
  localparam logic [NUM_BANKS-1:0] BANK_ONE = 1;
  localparam logic [HELD_W-1:0] HELD_CAP = HELD_W'(unsigned'(MAX_CU_PER_SCHED_DUAL));

  // ==========================================================================
  // Free units
  // ==========================================================================

  // A unit freed this cycle is offered again in the same cycle.
  logic [NUM_CU-1:0] free_x;
  logic [NUM_CU-1:0] lowest_x;
  logic [NUM_CU-1:0] highest_x;
  logic              any_free_x;
  logic              multi_free_x;

  assign free_x = ~unit_valid_x | unit_free_x;

  always_comb begin
    logic below;
    logic above;
    below = 1'b0;
    for (int u = 0; u < NUM_CU; u++) begin
      lowest_x[u] = free_x[u] & ~below;
      below       = below | free_x[u];
    end
    above = 1'b0;
    for (int u = NUM_CU - 1; u >= 0; u--) begin
      highest_x[u] = free_x[u] & ~above;
      above        = above | free_x[u];
    end
  end

  assign any_free_x   = |free_x;
  assign multi_free_x = |(free_x & ~lowest_x);

  // ==========================================================================
  // Units held per scheduler
  // ==========================================================================

  logic [NUM_SCHED-1:0][HELD_W-1:0] held_x;

  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      held_x[p] = '0;
      for (int u = 0; u < NUM_CU; u++) begin
        held_x[p] = held_x[p] + HELD_W'(unit_valid_x[u] & unit_port_x[u][p]);
      end
      alloc_held_x[p] = 5'(held_x[p]);
    end
  end

  // ==========================================================================
  // Offer per scheduler
  // ==========================================================================

  if (NUM_SCHED == 1) begin : g_single

    assign oc_sch_cu_available_i[0] = any_free_x;
    assign alloc_unit_x[0]          = lowest_x & {NUM_CU{sch_oc_alloc_valid_i[0] & any_free_x}};

    // No contested unit in the single variant
    logic unused_single;
    assign unused_single = ^{clk, rst_n, highest_x, multi_free_x};

  end else if (NUM_SCHED == 2) begin : g_dual

    logic [1:0] below_cap_x;
    logic [1:0] offer_x;
    logic       equal_x;
    logic       tie_en;
    logic       tie_q;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        below_cap_x[p] = held_x[p] < HELD_CAP;
      end
    end

    // A single free unit goes to the scheduler holding fewer. On equal
    // holdings the offer alternates every such cycle, so a scheduler that
    // does not take its turn cannot hold the unit away from the other.
    assign equal_x    = held_x[0] == held_x[1];
    assign offer_x[0] = multi_free_x | (held_x[0] < held_x[1]) | (equal_x & ~tie_q);
    assign offer_x[1] = multi_free_x | (held_x[1] < held_x[0]) | (equal_x & tie_q);
    assign tie_en     = any_free_x & ~multi_free_x & equal_x;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tie_q <= 1'b0;
      end else if (tie_en) begin
        tie_q <= ~tie_q;
      end
    end

    // Scheduler 0 takes the lowest free unit, scheduler 1 the highest
    for (genvar p = 0; p < 2; p++) begin : g_port
      assign oc_sch_cu_available_i[p] = any_free_x & below_cap_x[p] & offer_x[p];
    end

    assign alloc_unit_x[0] = lowest_x & {NUM_CU{sch_oc_alloc_valid_i[0] & oc_sch_cu_available_i[0]}};
    assign alloc_unit_x[1] = highest_x & {NUM_CU{sch_oc_alloc_valid_i[1] & oc_sch_cu_available_i[1]}};

  end else begin : g_bad_sched
    $error("yws_oc_alloc supports one or two schedulers");
  end

  // ==========================================================================
  // Operand placement
  // ==========================================================================

  // Bank (r + warp) mod NUM_BANKS, row base + r div NUM_BANKS. A source
  // naming the same register as a lower source is not read again: it
  // follows the lower one.
  for (genvar p = 0; p < NUM_SCHED; p++) begin : g_place
    warp_t               warp_x;
    row_t                base_x;
    logic  [NUM_SRC-1:0] src_valid_x;
    reg_t  [NUM_SRC-1:0] src_x;

    assign warp_x      = sch_oc_alloc_i[p].warp;
    assign src_valid_x = sch_oc_alloc_i[p].uop.src_valid;
    assign src_x       = sch_oc_alloc_i[p].uop.src;
    assign base_x      = wc_oc_reg_base_x[warp_x];

    always_comb begin
      for (int k = 0; k < NUM_SRC; k++) begin
        logic [BANK_W-1:0] bank;
        logic              seen;
        bank = src_x[k][BANK_W-1:0] + warp_x[BANK_W-1:0];
        alloc_bank_x[p][k] = BANK_ONE << bank;
        alloc_row_x[p][k] = (base_x + (row_t'(src_x[k]) >> BANK_W)) & ROW_MASK;

        seen = 1'b0;
        for (int j = 0; j < k; j++) begin
          seen = seen | (src_valid_x[j] & (src_x[j] == src_x[k]));
        end
        alloc_needed_x[p][k] = src_valid_x[k] & ~seen;
      end

      for (int j = 0; j < NUM_SRC; j++) begin
        for (int k = 0; k < NUM_SRC; k++) begin
          alloc_follow_x[p][j][k] = alloc_needed_x[p][j] & src_valid_x[k] & (src_x[j] == src_x[k]);
        end
      end
    end
  end

endmodule
