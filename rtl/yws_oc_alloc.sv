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
    input logic [NUM_CU-1:0] unit_valid_x,
    input logic [NUM_CU-1:0] unit_leaving_x,

    // Units freed in this cycle, and the port events that free them
    input logic [   NUM_CU-1:0]             unit_free_x,
    input logic [NUM_SCHED-1:0][NUM_CU-1:0] move_unit_x,
    input logic [NUM_SCHED-1:0][NUM_CU-1:0] accept_unit_x,

    // Registered counts of units held per scheduler and of free units
    output logic [NUM_SCHED-1:0][4:0] alloc_held_x,
    output logic [          4:0]      alloc_free_x,

    // Chosen unit and operand placement per scheduler
    output logic [NUM_SCHED-1:0][ NUM_CU-1:0]                alloc_unit_x,
    output logic [NUM_SCHED-1:0][NUM_SRC-1:0]                alloc_needed_x,
    output logic [NUM_SCHED-1:0][NUM_SRC-1:0][  NUM_SRC-1:0] alloc_follow_x,
    output logic [NUM_SCHED-1:0][NUM_SRC-1:0][NUM_BANKS-1:0] alloc_bank_x,
    output row_t [NUM_SCHED-1:0][NUM_SRC-1:0]                alloc_row_x
);

  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int TAKE_W = $clog2(NUM_SCHED + 1);
  localparam row_t ROW_MASK = row_t'(BANK_ROWS - 1);
  localparam logic [NUM_BANKS-1:0] BANK_ONE = 1;
  localparam unit_count_t HELD_CAP = unit_count_t'(unsigned'(MAX_CU_PER_SCHED_DUAL));
  localparam unit_count_t COUNT_ONE = 1;
  localparam unit_count_t COUNT_TWO = 2;
  localparam unit_count_t COUNT_THREE = 3;
  localparam unit_count_t UNITS_ALL = unit_count_t'(unsigned'(NUM_CU));

  if (NUM_CU > UNIT_SPACE) begin : g_bad_units
    $error("yws_oc_alloc counts at most %0d units", UNIT_SPACE);
  end

  // ==========================================================================
  // Free units
  // ==========================================================================

  // Units are offered from registered state only. A unit freed in this cycle
  // is offered from the next one, so no dispatch or accept decision reaches
  // the scheduler's ready logic.
  logic [NUM_CU-1:0] free_x;
  logic [NUM_CU-1:0] free_reversed_x;
  logic [NUM_CU-1:0] lowest_x;
  logic [NUM_CU-1:0] highest_reversed_x;
  logic [NUM_CU-1:0] highest_x;
  logic              lowest_any_unused_x;
  logic              highest_any_unused_x;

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
      .set_any_x    (lowest_any_unused_x)
  );

  yws_lowest_set #(
      .N(NUM_CU)
  ) u_highest (
      .set_request_x(free_reversed_x),
      .set_lowest_x (highest_reversed_x),
      .set_any_x    (highest_any_unused_x)
  );

  // A unit expected to free this cycle is counted by the scheduler hints only
  logic leaving_x;

  assign leaving_x = |unit_leaving_x;

  // ==========================================================================
  // Unit counts
  // ==========================================================================

  // The held and free counts are kept in registers and stepped by this
  // cycle's allocations and frees, so the offer reads flops instead of an
  // adder tree over the units. The late allocation only selects between
  // counts that are already summed.
  logic        [NUM_SCHED-1:0] take_x;
  logic        [NUM_SCHED-1:0] freed_move_x;
  logic        [NUM_SCHED-1:0] freed_accept_x;
  unit_count_t [NUM_SCHED-1:0] held_q;
  unit_count_t [NUM_SCHED-1:0] held_keep_x;
  unit_count_t [NUM_SCHED-1:0] held_take_x;
  unit_count_t                 free_q;
  unit_count_t                 free_back_x;
  unit_count_t [  NUM_SCHED:0] free_after_x;
  logic        [   TAKE_W-1:0] take_count_x;
  logic                        free_en;
  unit_count_t                 free_d;

  // Port events, at most one move and one accept per scheduler
  always_comb begin
    for (int p = 0; p < NUM_SCHED; p++) begin
      take_x[p]         = sch_oc_alloc_valid_i[p] & oc_sch_cu_available_i[p];
      freed_move_x[p]   = |(move_unit_x[p] & unit_free_x);
      freed_accept_x[p] = |(accept_unit_x[p] & unit_free_x);
    end
  end

  // Held per scheduler
  for (genvar p = 0; p < NUM_SCHED; p++) begin : g_held
    logic held_en;

    assign held_keep_x[p] = held_q[p] - unit_count_t'(freed_move_x[p])
                          - unit_count_t'(freed_accept_x[p]);
    assign held_take_x[p] = held_keep_x[p] + COUNT_ONE;
    assign held_en = take_x[p] | freed_move_x[p] | freed_accept_x[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[p] <= '0;
      end else if (held_en) begin
        held_q[p] <= take_x[p] ? held_take_x[p] : held_keep_x[p];
      end
    end

    assign alloc_held_x[p] = 5'(held_q[p]);
  end

  // Free units
  always_comb begin
    free_back_x  = free_q;
    take_count_x = '0;
    for (int p = 0; p < NUM_SCHED; p++) begin
      free_back_x = free_back_x + unit_count_t'(freed_move_x[p]) + unit_count_t'(freed_accept_x[p]);
      take_count_x = take_count_x + TAKE_W'(take_x[p]);
    end
    for (int k = 0; k <= NUM_SCHED; k++) begin
      free_after_x[k] = free_back_x - unit_count_t'(k);
    end
  end

  assign free_en = |take_x | |freed_move_x | |freed_accept_x;
  assign free_d  = free_after_x[take_count_x];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= UNITS_ALL;
    end else if (free_en) begin
      free_q <= free_d;
    end
  end

  assign alloc_free_x = 5'(free_q);

  // Free-unit flags
  logic any_free_x;
  logic multi_free_x;

  assign any_free_x   = free_q != '0;
  assign multi_free_x = free_q >= COUNT_TWO;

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
    assign unused_single = ^{highest_x, lowest_any_unused_x, highest_any_unused_x};

  end else if (NUM_SCHED == 2) begin : g_dual

    logic [1:0] below_cap_x;
    logic [1:0] offer_x;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        below_cap_x[p] = held_q[p] < HELD_CAP;
      end
    end

    // A single free unit goes to the scheduler holding fewer. The holdings
    // are never equal then, because the other 15 units split unevenly.
    assign offer_x[0] = multi_free_x | (held_q[0] < held_q[1]);
    assign offer_x[1] = multi_free_x | (held_q[1] < held_q[0]);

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
      assign held_next_x = held_q[p] + COUNT_ONE;
      assign other_next_x = held_q[Q] + unit_count_t'(other_x);
      assign need_one_x = other_x ? COUNT_THREE : COUNT_TWO;
      assign need_two_x = need_one_x + COUNT_ONE;

      assign oc_sch_cu_hint_i[p] = oc_sch_cu_available_i[p] | (leaving_x & below_cap_x[p]);

      assign oc_sch_cu_spare_i[p] = oc_sch_cu_available_i[p]
                                  & (free_q >= need_one_x)
                                  & (held_next_x < HELD_CAP)
                                  & ((free_q >= need_two_x) | (held_next_x < other_next_x));
    end

    // Both scans flag a free unit, which the free count already gives
    logic unused_dual;
    assign unused_dual = ^{lowest_any_unused_x, highest_any_unused_x};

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
