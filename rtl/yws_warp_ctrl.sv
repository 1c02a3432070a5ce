// ============================================================================
// yws_warp_ctrl.sv : warp table, CTA barriers, launch and retire
// ============================================================================

module yws_warp_ctrl
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1
) (
    input logic clk,
    input logic rst_n,

    // Launch and retire ports
    input  logic    cta_ws_launch_valid_x,
    output logic    ws_cta_launch_ready_x,
    input  launch_t cta_ws_launch_x,
    output logic    ws_cta_retire_valid_x,
    input  logic    cta_ws_retire_ready_x,
    output retire_t ws_cta_retire_x,

    // Launch towards the per-scheduler units
    output logic    wc_launch_valid_x,
    output launch_t wc_launch_x,

    // Warp table
    output logic       [NUM_WARPS-1:0] wc_active_x,
    output logic       [NUM_WARPS-1:0] wc_fetch_enable_x,
    output row_t       [NUM_WARPS-1:0] wc_reg_base_x,
    output reg_count_t [NUM_WARPS-1:0] wc_reg_count_x,

    // Events, global warp numbers
    input logic   [NUM_SCHED-1:0] sch_wc_bar_valid_i,
    input warp_t  [NUM_SCHED-1:0] sch_wc_bar_warp_i,
    input logic   [NUM_SCHED-1:0] sch_wc_fault_valid_x,
    input fault_t [NUM_SCHED-1:0] sch_wc_fault_x,
    input logic   [NUM_SCHED-1:0] rs_wc_finish_valid_x,
    input fault_t [NUM_SCHED-1:0] rs_wc_finish_x,

    // Drain conditions
    input logic [NUM_WARPS-1:0] oc_wc_cu_held_x,
    input logic [NUM_WARPS-1:0] sb_wc_pending_x,
    input logic [NUM_WARPS-1:0] ib_wc_fetch_busy_x,

    // Fault log
    output logic    wc_cr_fault_valid_x,
    output retire_t wc_cr_fault_x
);

  localparam int NUM_END = 2 * NUM_SCHED;
  localparam int ARRIVAL_W = $clog2(NUM_SCHED + 1);
  localparam int CTA_SUM_W = WARP_W + 1;

  typedef enum logic [2:0] {
    WARP_FREE    = 3'd0,
    WARP_ACTIVE  = 3'd1,
    WARP_BARRIER = 3'd2,
    WARP_DRAIN   = 3'd3,
    WARP_REPORT  = 3'd4
  } warp_state_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Warp table
  warp_state_e                 state_q            [NUM_WARPS];
  cta_t                        cta_q              [NUM_WARPS];
  row_t                        reg_base_q         [NUM_WARPS];
  reg_count_t                  reg_count_q        [NUM_WARPS];
  status_e                     status_q           [NUM_WARPS];
  pc_t                         end_pc_q           [NUM_WARPS];
  logic        [NUM_WARPS-1:0] log_pending_q;

  // Decoded states
  logic        [NUM_WARPS-1:0] warp_free_x;
  logic        [NUM_WARPS-1:0] warp_active_x;
  logic        [NUM_WARPS-1:0] warp_barrier_x;
  logic        [NUM_WARPS-1:0] warp_drain_x;
  logic        [NUM_WARPS-1:0] warp_report_x;

  // CTA slots
  logic        [CTA_SLOTS-1:0] cta_busy_q;
  warp_t                       cta_warps_q        [CTA_SLOTS];
  warp_t                       cta_arrivals_q     [CTA_SLOTS];
  warp_t                       cta_finished_q     [CTA_SLOTS];
  warp_t                       cta_retired_q      [CTA_SLOTS];
  logic        [CTA_SLOTS-1:0] cta_release_x;

  // Launch register
  logic                        launch_fire_x;
  logic        [NUM_WARPS-1:0] launch_open_x;
  logic                        launch_valid_q;
  launch_t                     launch_q;
  logic        [NUM_WARPS-1:0] launch_onehot_x;

  // Events
  logic        [NUM_WARPS-1:0] bar_hit_x;
  logic        [NUM_WARPS-1:0] end_hit_x;
  fault_t                      end_record_x       [NUM_WARPS];
  logic        [NUM_SCHED-1:0] arrival_valid_d;
  logic        [NUM_SCHED-1:0] arrival_valid_q;
  warp_t       [NUM_SCHED-1:0] arrival_warp_q;
  cta_t        [NUM_SCHED-1:0] arrival_cta_x;

  // Drain
  logic        [NUM_WARPS-1:0] drain_ready_x;
  logic        [NUM_WARPS-1:0] drain_select_x;
  logic                        drain_fire_x;
  cta_t                        drain_cta_x;
  logic                        finish_valid_q;
  cta_t                        finish_cta_q;

  // Per-warp records for the one-hot selections
  retire_t     [NUM_WARPS-1:0] warp_record_x;

  // Retire offer
  logic                        retire_valid_q;
  logic        [NUM_WARPS-1:0] retire_onehot_q;
  retire_t                     retire_q;
  logic                        retire_fire_x;
  logic        [NUM_WARPS-1:0] retire_candidate_x;
  logic        [NUM_WARPS-1:0] retire_select_x;
  retire_t                     retire_next_x;

  // Fault log
  logic                        log_valid_q;
  retire_t                     log_q;
  logic        [NUM_WARPS-1:0] log_select_x;
  retire_t                     log_next_x;

  // AND-OR of the records picked by a one-hot vector, as a balanced tree
  function automatic retire_t onehot_record(input logic [NUM_WARPS-1:0] select,
                                            input retire_t [NUM_WARPS-1:0] record);
    retire_t node[2*NUM_WARPS];
    for (int w = 0; w < NUM_WARPS; w++) begin
      node[NUM_WARPS+w] = select[w] ? record[w] : '0;
    end
    for (int n = NUM_WARPS - 1; n >= 1; n--) begin
      node[n] = node[2*n] | node[2*n+1];
    end
    return node[1];
  endfunction

  // ==========================================================================
  // State decode and table outputs
  // ==========================================================================

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_decode
    assign warp_free_x[w]    = state_q[w] == WARP_FREE;
    assign warp_active_x[w]  = state_q[w] == WARP_ACTIVE;
    assign warp_barrier_x[w] = state_q[w] == WARP_BARRIER;
    assign warp_drain_x[w]   = state_q[w] == WARP_DRAIN;
    assign warp_report_x[w]  = state_q[w] == WARP_REPORT;

    assign wc_reg_base_x[w]  = reg_base_q[w];
    assign wc_reg_count_x[w] = reg_count_q[w];
  end

  assign wc_active_x       = warp_active_x;
  assign wc_fetch_enable_x = warp_active_x | warp_barrier_x;

  // Records for the one-hot selections
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_record
    assign warp_record_x[w].warp   = warp_t'(w);
    assign warp_record_x[w].cta    = cta_q[w];
    assign warp_record_x[w].status = status_q[w];
    assign warp_record_x[w].pc     = end_pc_q[w];
  end

  // ==========================================================================
  // Launch handshake
  // ==========================================================================

  // Ready is a single bit picked by the named slot, gated by the synchronized
  // reset so that the first cycle after reset release already accepts a
  // launch. A slot whose registered launch is not yet applied is still FREE
  // and is masked here.
  assign launch_open_x = warp_free_x & ~launch_onehot_x;

  // The port's warp field is decoded as two groups of three bits and the pick
  // is an AND-OR, because this is a path from an input port to an output port.
  logic [          7:0] launch_high_x;
  logic [          7:0] launch_low_x;
  logic [NUM_WARPS-1:0] launch_pick_x;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      launch_high_x[i] = cta_ws_launch_x.warp[5:3] == 3'(i);
      launch_low_x[i]  = cta_ws_launch_x.warp[2:0] == 3'(i);
    end
    for (int w = 0; w < NUM_WARPS; w++) begin
      launch_pick_x[w] = launch_open_x[w] & launch_high_x[w/8] & launch_low_x[w%8];
    end
  end

  assign ws_cta_launch_ready_x = rst_n && |launch_pick_x;
  assign launch_fire_x         = cta_ws_launch_valid_x && ws_cta_launch_ready_x;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid_q <= 1'b0;
    end else begin
      launch_valid_q <= launch_fire_x;
    end
  end

  // The record is only read under launch_valid_q
  always_ff @(posedge clk) begin
    if (cta_ws_launch_valid_x) begin
      launch_q <= cta_ws_launch_x;
    end
  end

  // Launch applied one cycle after it is taken
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      launch_onehot_x[w] = launch_valid_q && int'(launch_q.warp) == w;
    end
  end

  assign wc_launch_valid_x = launch_valid_q;
  assign wc_launch_x       = launch_q;

  // ==========================================================================
  // Barrier arrivals and warp end events
  // ==========================================================================

  // Arrivals count only for ACTIVE warps. They are registered on entry and
  // counted one cycle later, while the warp itself leaves ACTIVE at once
  // (see the warp table), so it never runs past its BAR before the count.
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_arrival
    assign arrival_valid_d[s] = sch_wc_bar_valid_i[s] && warp_active_x[sch_wc_bar_warp_i[s]];
    assign arrival_cta_x[s]   = cta_q[arrival_warp_q[s]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid_q <= '0;
      arrival_warp_q  <= '0;
    end else begin
      arrival_valid_q <= arrival_valid_d;
      arrival_warp_q  <= sch_wc_bar_warp_i;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      bar_hit_x[w] = 1'b0;
      for (int s = 0; s < NUM_SCHED; s++) begin
        bar_hit_x[w] = bar_hit_x[w] || (sch_wc_bar_valid_i[s] && int'(sch_wc_bar_warp_i[s]) == w);
      end
    end
  end

  // Scheduler faults first, then stack finishes
  logic   [NUM_END-1:0] end_valid_x;
  fault_t [NUM_END-1:0] end_source_x;

  assign end_valid_x  = {rs_wc_finish_valid_x, sch_wc_fault_valid_x};
  assign end_source_x = {rs_wc_finish_x, sch_wc_fault_x};

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      end_hit_x[w]    = 1'b0;
      end_record_x[w] = '0;
      for (int k = NUM_END - 1; k >= 0; k--) begin
        if (end_valid_x[k] && int'(end_source_x[k].warp) == w) begin
          end_hit_x[w]    = 1'b1;
          end_record_x[w] = end_source_x[k];
        end
      end
    end
  end

  // ==========================================================================
  // Drain to report
  // ==========================================================================

  // One warp per cycle leaves DRAIN, which keeps each CTA finished count to a
  // single increment. Retire takes one per cycle as well.
  assign drain_ready_x = warp_drain_x & ~oc_wc_cu_held_x & ~sb_wc_pending_x & ~ib_wc_fetch_busy_x;

  yws_lowest_set #(
      .N(NUM_WARPS)
  ) u_drain_select (
      .set_request_x(drain_ready_x),
      .set_lowest_x (drain_select_x),
      .set_any_x    (drain_fire_x)
  );

  assign drain_cta_x = onehot_record(drain_select_x, warp_record_x).cta;

  // The finish is counted one cycle after the warp enters REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_valid_q <= 1'b0;
      finish_cta_q   <= '0;
    end else begin
      finish_valid_q <= drain_fire_x;
      finish_cta_q   <= drain_cta_x;
    end
  end

  // ==========================================================================
  // CTA slots
  // ==========================================================================

  assign retire_fire_x = retire_valid_q && cta_ws_retire_ready_x;

  for (genvar c = 0; c < CTA_SLOTS; c++) begin : g_cta
    logic                  launch_hit;
    logic                  last_retire;
    logic                  launch_open;
    logic  [ARRIVAL_W-1:0] arrival_count;
    logic                  finish_inc;
    logic                  retire_inc;
    logic  [CTA_SUM_W-1:0] barrier_sum;

    logic                  busy_en;
    logic                  busy_d;
    logic                  count_en;
    warp_t                 arrivals_d;
    warp_t                 finished_d;
    warp_t                 retired_d;

    // Release check on registered counts
    assign barrier_sum = CTA_SUM_W'(cta_arrivals_q[c]) + CTA_SUM_W'(cta_finished_q[c]);
    assign cta_release_x[c] = cta_busy_q[c] &&
                              cta_arrivals_q[c] != '0 &&
                              barrier_sum == CTA_SUM_W'(cta_warps_q[c]);

    // Per-slot events
    assign launch_hit = launch_valid_q && int'(launch_q.cta) == c;
    assign retire_inc = retire_fire_x && int'(retire_q.cta) == c;
    assign finish_inc = finish_valid_q && int'(finish_cta_q) == c;
    assign last_retire = retire_inc && (cta_retired_q[c] + 1'b1) == cta_warps_q[c];

    // A launch applied in the cycle of the last retire opens a new CTA
    assign launch_open = launch_hit && (!cta_busy_q[c] || last_retire);

    always_comb begin
      arrival_count = '0;
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (arrival_valid_q[s] && int'(arrival_cta_x[s]) == c) begin
          arrival_count = arrival_count + 1'b1;
        end
      end
    end

    // Next counts
    assign busy_en  = launch_open || last_retire;
    assign busy_d   = launch_open;
    assign count_en = launch_open || cta_busy_q[c];

    always_comb begin
      if (launch_open) begin
        arrivals_d = '0;
        finished_d = '0;
        retired_d  = '0;
      end else begin
        arrivals_d = (cta_release_x[c] ? '0 : cta_arrivals_q[c]) + warp_t'(arrival_count);
        finished_d = cta_finished_q[c] + warp_t'(finish_inc);
        retired_d  = cta_retired_q[c] + warp_t'(retire_inc);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cta_busy_q[c] <= 1'b0;
      end else if (busy_en) begin
        cta_busy_q[c] <= busy_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cta_warps_q[c] <= '0;
      end else if (launch_open) begin
        cta_warps_q[c] <= launch_q.cta_warps;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cta_arrivals_q[c] <= '0;
        cta_finished_q[c] <= '0;
        cta_retired_q[c]  <= '0;
      end else if (count_en) begin
        cta_arrivals_q[c] <= arrivals_d;
        cta_finished_q[c] <= finished_d;
        cta_retired_q[c]  <= retired_d;
      end
    end
  end

  // ==========================================================================
  // Warp table
  // ==========================================================================

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    logic        release_hit;
    logic        retire_hit;
    warp_state_e state_d;
    logic        state_en;
    logic        end_en;
    logic        log_set;
    logic        log_en;

    assign release_hit = cta_release_x[cta_q[w]];
    assign retire_hit  = retire_fire_x && retire_onehot_q[w];

    // Legal edges only
    always_comb begin
      state_d = state_q[w];
      unique case (state_q[w])
        WARP_FREE: begin
          if (launch_onehot_x[w]) state_d = WARP_ACTIVE;
        end
        WARP_ACTIVE: begin
          if (end_hit_x[w]) begin
            state_d = WARP_DRAIN;
          end else if (bar_hit_x[w]) begin
            state_d = WARP_BARRIER;
          end
        end
        WARP_BARRIER: begin
          if (release_hit) state_d = WARP_ACTIVE;
        end
        WARP_DRAIN: begin
          if (drain_select_x[w]) state_d = WARP_REPORT;
        end
        WARP_REPORT: begin
          if (retire_hit) state_d = WARP_FREE;
        end
        default: state_d = WARP_FREE;
      endcase
    end

    assign state_en = state_d != state_q[w];
    assign end_en   = warp_active_x[w] && end_hit_x[w];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[w] <= WARP_FREE;
      end else if (state_en) begin
        state_q[w] <= state_d;
      end
    end

    // Launch fields
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cta_q[w]       <= '0;
        reg_count_q[w] <= '0;
      end else if (launch_onehot_x[w]) begin
        cta_q[w]       <= launch_q.cta;
        reg_count_q[w] <= launch_q.reg_count;
      end
    end

    always_ff @(posedge clk) begin
      if (launch_onehot_x[w]) begin
        reg_base_q[w] <= launch_q.reg_base;
      end
    end

    // End record
    always_ff @(posedge clk) begin
      if (end_en) begin
        status_q[w] <= end_record_x[w].status;
        end_pc_q[w] <= end_record_x[w].pc;
      end
    end

    // Fault log request
    assign log_set = end_en && end_record_x[w].status != STATUS_EXIT;
    assign log_en  = log_set || log_select_x[w];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_pending_q[w] <= 1'b0;
      end else if (log_en) begin
        log_pending_q[w] <= log_set;
      end
    end
  end

  // ==========================================================================
  // Retire offer
  // ==========================================================================

  // The offer is registered so that it stays stable while the port stalls.
  // A warp waits for its fault log entry before it is offered, because the
  // log record is read from its table entry.
  assign retire_candidate_x = warp_report_x & ~log_pending_q & ~retire_onehot_q;

  logic retire_any_x;

  yws_lowest_set #(
      .N(NUM_WARPS)
  ) u_retire_select (
      .set_request_x(retire_candidate_x),
      .set_lowest_x (retire_select_x),
      .set_any_x    (retire_any_x)
  );

  assign retire_next_x = onehot_record(retire_select_x, warp_record_x);

  logic retire_load_en;

  assign retire_load_en = !retire_valid_q || cta_ws_retire_ready_x;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q  <= 1'b0;
      retire_onehot_q <= '0;
    end else if (retire_load_en) begin
      retire_valid_q  <= retire_any_x;
      retire_onehot_q <= retire_select_x;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_load_en) begin
      retire_q <= retire_next_x;
    end
  end

  assign ws_cta_retire_valid_x = retire_valid_q;
  assign ws_cta_retire_x       = retire_q;

  // ==========================================================================
  // Fault log
  // ==========================================================================

  logic log_load_en;

  yws_lowest_set #(
      .N(NUM_WARPS)
  ) u_log_select (
      .set_request_x(log_pending_q),
      .set_lowest_x (log_select_x),
      .set_any_x    (log_load_en)
  );

  assign log_next_x = onehot_record(log_select_x, warp_record_x);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= log_load_en;
    end
  end

  always_ff @(posedge clk) begin
    if (log_load_en) begin
      log_q <= log_next_x;
    end
  end

  assign wc_cr_fault_valid_x = log_valid_q;
  assign wc_cr_fault_x       = log_q;

endmodule
