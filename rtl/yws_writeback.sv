// ============================================================================
// yws_writeback.sv : write FIFOs, bank write arbitration and release
// ============================================================================

module yws_writeback
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512
) (
    input logic clk,
    // The bound checker samples rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Writeback ports, pipe 0 ALU, 1 SFU, 2 LDST
    input  logic [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_valid_w,
    output logic [NUM_SCHED-1:0][NUM_PIPES-1:0] ws_pipe_wb_ready_w,
    input  wb_t  [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_w,

    // Warp table and pending entries, global warp numbers
    input row_t [NUM_WARPS-1:0]                  wc_wb_reg_base_x,
    input logic [NUM_WARPS-1:0][PWT_ENTRIES-1:0] sb_wb_entry_valid_x,

    // Bank sharing with the collector
    output logic [NUM_BANKS-1:0] wb_oc_urgent_c1,
    input  logic [NUM_BANKS-1:0] oc_wb_read_grant_c1,

    // Register-file writes, chosen in C1 and registered in the banks
    output logic      [NUM_BANKS-1:0] wb_rf_write_valid_c1,
    output row_t      [NUM_BANKS-1:0] wb_rf_write_row_c1,
    output mask_t     [NUM_BANKS-1:0] wb_rf_write_mask_c1,
    output row_data_t [NUM_BANKS-1:0] wb_rf_write_data_c1,

    // Scoreboard release in the cycle of the RAM write, global warp numbers
    output logic     [NUM_BANKS-1:0] wb_sb_release_valid_w,
    output release_t [NUM_BANKS-1:0] wb_sb_release_w,

    // Protocol error
    output logic wb_cr_perr_valid_x
);

  // ==========================================================================
  // Sizes and FIFO entry
  // ==========================================================================

  localparam int NUM_FIFOS = NUM_SCHED * NUM_PIPES;
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int ROW_ADDR_W = $clog2(BANK_ROWS);
  localparam int WAIT_W = $clog2(URGENT_WAIT + 1);
  localparam int WARP_SPACE = 1 << WARP_W;
  localparam int TAG_SPACE = 1 << TAG_W;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [NUM_FIFOS-1:0] fifo_vec_t;

  // The entry keeps the raw destination. Row and lane count are formed from
  // the registered entry when it competes for its bank.
  typedef struct packed {
    logic      drop;
    warp_t     warp;
    tag_t      tag;
    bank_t     bank;
    reg_t      dst;
    mask_t     mask;
    row_data_t data;
  } wb_entry_t;

  localparam int ENTRY_W = $bits(wb_entry_t);

  // ==========================================================================
  // Per-FIFO state, flat for the checker
  // ==========================================================================

  logic        [ NUM_FIFOS-1:0]                fifo_push;
  logic        [ NUM_FIFOS-1:0]                fifo_pop;
  logic        [ NUM_FIFOS-1:0]                fifo_empty;
  logic        [ NUM_FIFOS-1:0]                fifo_multi;
  logic        [ NUM_FIFOS-1:0]                fifo_full;
  logic        [ NUM_FIFOS-1:0]                fifo_drop;
  wb_entry_t   [ NUM_FIFOS-1:0]                fifo_head;
  wb_entry_t   [ NUM_FIFOS-1:0]                fifo_next;
  logic        [ NUM_FIFOS-1:0]                inflight_q;
  wb_entry_t   [ NUM_FIFOS-1:0]                cand_entry;
  logic        [ NUM_FIFOS-1:0]                cand_valid;
  logic        [ NUM_FIFOS-1:0]                cand_discard;
  row_addr_t   [ NUM_FIFOS-1:0]                cand_row;
  lane_count_t [ NUM_FIFOS-1:0]                cand_count;
  logic        [ NUM_FIFOS-1:0]                cand_select;
  logic        [ NUM_FIFOS-1:0]                head_urgent;
  logic        [ NUM_FIFOS-1:0][   WAIT_W-1:0] head_wait_q;
  logic        [ NUM_BANKS-1:0][NUM_FIFOS-1:0] bank_head_target;
  logic        [ NUM_BANKS-1:0][NUM_FIFOS-1:0] bank_winner;
  logic        [ NUM_BANKS-1:0]                bank_write;
  logic        [ NUM_BANKS-1:0]                write_q;

  // Head fields for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ NUM_FIFOS-1:0]                head_drop;
  warp_t       [ NUM_FIFOS-1:0]                head_warp;
  tag_t        [ NUM_FIFOS-1:0]                head_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lookup tables padded to the full warp and tag space. A warp number past
  // NUM_WARPS or a tag past PWT_ENTRIES then reads as a free entry.
  row_t        [WARP_SPACE-1:0]                reg_base_pad;
  logic        [WARP_SPACE-1:0][TAG_SPACE-1:0] entry_valid_pad;

  for (genvar w = 0; w < WARP_SPACE; w++) begin : g_pad
    if (w < NUM_WARPS) begin : g_warp
      assign reg_base_pad[w]    = wc_wb_reg_base_x[w];
      assign entry_valid_pad[w] = TAG_SPACE'(sb_wb_entry_valid_x[w]);
    end else begin : g_none
      assign reg_base_pad[w]    = '0;
      assign entry_valid_pad[w] = '0;
    end
  end

  // ==========================================================================
  // Entry stage and write FIFOs
  // ==========================================================================

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_port
    for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
      localparam int F = s * NUM_PIPES + p;

      wb_t       wb_in;
      logic      wb_accept;
      logic      entry_valid;
      wb_entry_t push_entry;

      assign wb_in       = pipe_ws_wb_w[s][p];
      assign wb_accept   = pipe_ws_wb_valid_w[s][p] && ws_pipe_wb_ready_w[s][p];
      assign entry_valid = entry_valid_pad[wb_in.warp][wb_in.tag];

      // Every accepted writeback is pushed, so the push enable sees only the
      // handshake. A writeback for a free entry or with an empty lane mask
      // is marked and leaves the FIFO without a write or a release.
      always_comb begin
        push_entry      = '0;
        push_entry.drop = !entry_valid || (wb_in.mask == '0);
        push_entry.warp = wb_in.warp;
        push_entry.tag  = wb_in.tag;
        push_entry.bank = bank_t'(wb_in.dst) + bank_t'(wb_in.warp);
        push_entry.dst  = wb_in.dst;
        push_entry.mask = wb_in.mask;
        push_entry.data = wb_in.data;
      end

      assign fifo_push[F] = wb_accept;
      assign fifo_drop[F] = wb_accept && !entry_valid;

      // A full FIFO whose head writes the RAM this cycle pops it at the same
      // edge, so it takes a new writeback as well. Ready is low in reset.
      assign ws_pipe_wb_ready_w[s][p] = rst_n && (!fifo_full[F] || inflight_q[F]);

      yws_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(WB_FIFO_DEPTH)
      ) u_fifo (
          .clk             (clk),
          .rst_n           (rst_n),
          .fifo_push_x     (fifo_push[F]),
          .fifo_push_data_x(push_entry),
          .fifo_pop_x      (fifo_pop[F]),
          .fifo_head_data_x(fifo_head[F]),
          .fifo_next_data_x(fifo_next[F]),
          .fifo_empty_x    (fifo_empty[F]),
          .fifo_multi_x    (fifo_multi[F]),
          .fifo_full_x     (fifo_full[F])
      );
    end
  end

  // ==========================================================================
  // Candidate per FIFO
  // ==========================================================================

  // A head chosen in C1 stays in the FIFO until its RAM write in C2. While
  // it is in flight the entry behind it competes.
  for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_cand
    logic wait_clear;
    logic wait_done;
    logic wait_en;
    // Rows past BANK_ROWS do not exist, the bits above the bank address go unused
    /* verilator lint_off UNUSEDSIGNAL */
    row_t row_full;
    /* verilator lint_on UNUSEDSIGNAL */

    assign head_drop[f] = fifo_head[f].drop;
    assign head_warp[f] = fifo_head[f].warp;
    assign head_tag[f] = fifo_head[f].tag;

    assign cand_entry[f] = inflight_q[f] ? fifo_next[f] : fifo_head[f];
    assign cand_valid[f] = inflight_q[f] ? fifo_multi[f] : !fifo_empty[f];
    assign cand_discard[f] = cand_valid[f] && cand_entry[f].drop;

    // Placement and lane count
    assign row_full = reg_base_pad[cand_entry[f].warp] + (row_t'(cand_entry[f].dst) >> BANK_W);
    assign cand_row[f] = row_addr_t'(row_full);
    assign cand_count[f] = popcount(cand_entry[f].mask);

    // In flight from C1 to C2
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[f] <= 1'b0;
      end else begin
        inflight_q[f] <= cand_select[f];
      end
    end

    assign fifo_pop[f] = inflight_q[f];

    // Candidate wait counter
    assign wait_clear = cand_select[f] || !cand_valid[f];
    assign wait_done  = head_wait_q[f] == WAIT_W'(URGENT_WAIT);
    assign wait_en    = wait_clear || !wait_done;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_wait_q[f] <= '0;
      end else if (wait_en) begin
        head_wait_q[f] <= wait_clear ? '0 : head_wait_q[f] + 1'b1;
      end
    end

    // A full FIFO whose head is leaving has room next cycle, so only a full
    // FIFO with nothing in flight makes its candidate urgent.
    assign head_urgent[f] = (fifo_full[f] && !inflight_q[f]) || wait_done;
  end

  // ==========================================================================
  // Bank write arbitration, C1
  // ==========================================================================

  // The winner of every bank is picked from registered state only. The read
  // grant arrives late in the cycle and only gates the write, so it never
  // passes through the priority logic.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    fifo_vec_t urgent_target;
    fifo_vec_t candidate;
    fifo_vec_t candidate_above;
    fifo_vec_t lowest_above;
    fifo_vec_t lowest_any;
    logic      any_above;
    logic      any_candidate;
    fifo_vec_t priority_q;
    row_addr_t winner_row;
    mask_t     winner_mask;
    row_data_t winner_data;
    release_t  winner_release;
    release_t  release_q;

    for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_target
      assign bank_head_target[b][f] = cand_valid[f] && !cand_entry[f].drop
                                   && (cand_entry[f].bank == bank_t'(b));
    end

    assign urgent_target = bank_head_target[b] & head_urgent;
    assign wb_oc_urgent_c1[b] = |urgent_target;

    // Urgent heads first, then rotating priority
    assign candidate = wb_oc_urgent_c1[b] ? urgent_target : bank_head_target[b];
    assign candidate_above = candidate & priority_q;

    yws_lowest_set #(
        .N(NUM_FIFOS)
    ) u_above (
        .set_request_x(candidate_above),
        .set_lowest_x (lowest_above),
        .set_any_x    (any_above)
    );

    yws_lowest_set #(
        .N(NUM_FIFOS)
    ) u_any (
        .set_request_x(candidate),
        .set_lowest_x (lowest_any),
        .set_any_x    (any_candidate)
    );

    assign bank_winner[b] = any_above ? lowest_above : lowest_any;
    assign bank_write[b]  = any_candidate && (!oc_wb_read_grant_c1[b] || wb_oc_urgent_c1[b]);

    // Priority moves past the last writer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        priority_q <= '1;
      end else if (bank_write[b]) begin
        priority_q <= ~((bank_winner[b] << 1) - 1'b1);
      end
    end

    // Winner fields
    always_comb begin
      winner_row     = '0;
      winner_mask    = '0;
      winner_data    = '0;
      winner_release = '0;
      for (int f = 0; f < NUM_FIFOS; f++) begin
        winner_row |= bank_winner[b][f] ? cand_row[f] : '0;
        winner_mask |= bank_winner[b][f] ? cand_entry[f].mask : '0;
        winner_data |= bank_winner[b][f] ? cand_entry[f].data : '0;
        winner_release |= bank_winner[b][f] ? release_t'({cand_entry[f].warp, cand_entry[f].tag,
                                                          cand_count[f]}) : '0;
      end
    end

    // Register-file write, registered in the bank
    assign wb_rf_write_valid_c1[b] = bank_write[b];
    assign wb_rf_write_row_c1[b]   = row_t'(winner_row);
    assign wb_rf_write_mask_c1[b]  = winner_mask;
    assign wb_rf_write_data_c1[b]  = winner_data;

    // ========================================================================
    // Release, C2
    // ========================================================================

    // write_q duplicates the bank's write valid flop, so the release falls
    // in the cycle of the RAM write without a signal back from the bank.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q[b] <= 1'b0;
      end else begin
        write_q[b] <= bank_write[b];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_write[b]) begin
        release_q <= winner_release;
      end
    end

    assign wb_sb_release_valid_w[b] = write_q[b];
    assign wb_sb_release_w[b]       = release_q;
  end

  // ==========================================================================
  // Selection per FIFO
  // ==========================================================================

  // A marked entry leaves without competing for a bank
  always_comb begin
    cand_select = cand_discard;
    for (int b = 0; b < NUM_BANKS; b++) begin
      cand_select |= bank_write[b] ? bank_winner[b] : '0;
    end
  end

  // ==========================================================================
  // Protocol error
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_cr_perr_valid_x <= 1'b0;
    end else begin
      wb_cr_perr_valid_x <= |fifo_drop;
    end
  end

endmodule
