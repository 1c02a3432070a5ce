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
    output logic   [NUM_SCHED-1:0] oc_sch_cu_spare_i,
    output logic   [NUM_SCHED-1:0] oc_sch_cu_hint_i,
    input  row_t   [NUM_WARPS-1:0] wc_oc_reg_base_x,

    // Unit occupancy, registered
    input logic [NUM_CU-1:0]                unit_valid_x,
    input logic [NUM_CU-1:0][NUM_SCHED-1:0] unit_port_x,
    input logic [NUM_CU-1:0]                unit_leaving_x,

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
  localparam row_t ROW_MASK = row_t'(BANK_ROWS - 1);
  localparam logic [NUM_BANKS-1:0] BANK_ONE = 1;
  localparam unit_count_t HELD_CAP = unit_count_t'(unsigned'(MAX_CU_PER_SCHED_DUAL));
  localparam unit_count_t COUNT_ONE = 1;
  localparam unit_count_t COUNT_TWO = 2;
  localparam unit_count_t COUNT_THREE = 3;

  if (NUM_CU > UNIT_SPACE) begin : g_bad_units
    $error("yws_oc_alloc counts at most %0d units", UNIT_SPACE);
  end

  // ==========================================================================
  // Free units
  // ==========================================================================

  // Units are offered from registered state only. A unit freed in this cycle
  // is offered from the next one, so no dispatch or accept decision reaches
  // the scheduler's ready logic.
  logic        [NUM_CU-1:0] free_x;
  logic        [NUM_CU-1:0] free_reversed_x;
  logic        [NUM_CU-1:0] lowest_x;
  logic        [NUM_CU-1:0] highest_reversed_x;
  logic        [NUM_CU-1:0] highest_x;
  logic                     any_free_x;
  logic                     multi_free_x;
  logic                     any_reversed_unused_x;
  unit_count_t              free_count_x;

  assign free_x = ~unit_valid_x;

  always_comb begin
    for (int u = 0; u < NUM_CU; u++) begin
      free_reversed_x[u] = free_x[NUM_CU-1-u];
      highest_x[u]       = highest_reversed_x[NUM_CU-1-u];
    end
  end

  yws_lowest_set #(
      .N(NUM_CU)
  ) u_lowest (
      .set_request_x(free_x),
      .set_lowest_x (lowest_x),
      .set_any_x    (any_free_x)
  );

  yws_lowest_set #(
      .N(NUM_CU)
  ) u_highest (
      .set_request_x(free_reversed_x),
      .set_lowest_x (highest_reversed_x),
      .set_any_x    (any_reversed_unused_x)
  );

  assign free_count_x = unit_count(UNIT_SPACE'(free_x));
  assign multi_free_x = free_count_x >= COUNT_TWO;

  // A unit expected to free this cycle is counted by the scheduler hints only
  logic leaving_x;

  assign leaving_x = |unit_leaving_x;

  // ==========================================================================
  // Units held per scheduler
  // ==========================================================================

  unit_count_t [NUM_SCHED-1:0] held_x;

  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      logic [NUM_CU-1:0] owned;
      for (int u = 0; u < NUM_CU; u++) begin
        owned[u] = unit_valid_x[u] & unit_port_x[u][p];
      end
      held_x[p]       = unit_count(UNIT_SPACE'(owned));
      alloc_held_x[p] = 5'(held_x[p]);
    end
  end

  // ==========================================================================
  // Offer per scheduler
  // ==========================================================================

  if (NUM_SCHED == 1) begin : g_single

    assign oc_sch_cu_available_i[0] = any_free_x;
    assign oc_sch_cu_hint_i[0]      = any_free_x | leaving_x;
    assign oc_sch_cu_spare_i[0]     = multi_free_x;
    assign alloc_unit_x[0]          = lowest_x & {NUM_CU{sch_oc_alloc_valid_i[0] & any_free_x}};

    // No contested unit in the single variant
    logic unused_single;
    assign unused_single = ^{clk, rst_n, highest_x, any_reversed_unused_x};

  end else if (NUM_SCHED == 2) begin : g_dual

    logic [1:0] below_cap_x;
    logic [1:0] offer_x;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        below_cap_x[p] = held_x[p] < HELD_CAP;
      end
    end

    // A single free unit goes to the scheduler holding fewer. The holdings
    // are never equal then, because the other 15 units split unevenly.
    assign offer_x[0] = multi_free_x | (held_x[0] < held_x[1]);
    assign offer_x[1] = multi_free_x | (held_x[1] < held_x[0]);

    // Scheduler 0 takes the lowest free unit, scheduler 1 the highest
    for (genvar p = 0; p < 2; p++) begin : g_port
      assign oc_sch_cu_available_i[p] = any_free_x & below_cap_x[p] & offer_x[p];
    end

    assign alloc_unit_x[0] = lowest_x & {NUM_CU{sch_oc_alloc_valid_i[0] & oc_sch_cu_available_i[0]}};
    assign alloc_unit_x[1] = highest_x & {NUM_CU{sch_oc_alloc_valid_i[1] & oc_sch_cu_available_i[1]}};

    // The spare hint applies the offer rule to the state after this cycle,
    // assuming that the scheduler allocates now, that the other one
    // allocates whenever it is offered a unit, and that no unit is freed.
    // Only the unit hint counts a unit expected to free this cycle.
    for (genvar p = 0; p < 2; p++) begin : g_spare
      localparam int Q = 1 - p;

      logic        other_x;
      unit_count_t held_next_x;
      unit_count_t other_next_x;
      unit_count_t need_one_x;
      unit_count_t need_two_x;

      assign other_x = oc_sch_cu_available_i[Q];
      assign held_next_x = held_x[p] + COUNT_ONE;
      assign other_next_x = held_x[Q] + unit_count_t'(other_x);
      assign need_one_x = other_x ? COUNT_THREE : COUNT_TWO;
      assign need_two_x = need_one_x + COUNT_ONE;

      assign oc_sch_cu_hint_i[p] = oc_sch_cu_available_i[p] | (leaving_x & below_cap_x[p]);

      assign oc_sch_cu_spare_i[p] = oc_sch_cu_available_i[p]
                                  & (free_count_x >= need_one_x)
                                  & (held_next_x < HELD_CAP)
                                  & ((free_count_x >= need_two_x) | (held_next_x < other_next_x));
    end

    // The offer is registered-state logic only, with no flop of its own
    logic unused_dual;
    assign unused_dual = ^{clk, rst_n, any_reversed_unused_x};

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
