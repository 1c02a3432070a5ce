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

    // Register-file writes
    output logic      [NUM_BANKS-1:0] wb_rf_write_valid_w,
    output row_t      [NUM_BANKS-1:0] wb_rf_write_row_w,
    output mask_t     [NUM_BANKS-1:0] wb_rf_write_mask_w,
    output row_data_t [NUM_BANKS-1:0] wb_rf_write_data_w,

    // Scoreboard release, global warp numbers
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

  // The row is kept at the bank address width
  typedef struct packed {
    warp_t       warp;
    tag_t        tag;
    lane_count_t count;
    bank_t       bank;
    row_addr_t   row;
    mask_t       mask;
    row_data_t   data;
  } wb_entry_t;

  localparam int ENTRY_W = $bits(wb_entry_t);

  // Lowest set bit
  function automatic fifo_vec_t lowest_set(input fifo_vec_t request);
    return request & (~request + 1'b1);
  endfunction

  // ==========================================================================
  // Per-FIFO state, flat for the checker
  // ==========================================================================

  logic      [ NUM_FIFOS-1:0]                fifo_push;
  logic      [ NUM_FIFOS-1:0]                fifo_pop;
  logic      [ NUM_FIFOS-1:0]                fifo_empty;
  logic      [ NUM_FIFOS-1:0]                fifo_full;
  logic      [ NUM_FIFOS-1:0]                fifo_drop;
  wb_entry_t [ NUM_FIFOS-1:0]                fifo_head;
  logic      [ NUM_FIFOS-1:0]                head_urgent;
  logic      [ NUM_FIFOS-1:0][   WAIT_W-1:0] head_wait_q;
  logic      [ NUM_BANKS-1:0][NUM_FIFOS-1:0] bank_head_target;
  logic      [ NUM_BANKS-1:0][NUM_FIFOS-1:0] bank_winner;
  logic      [ NUM_BANKS-1:0]                bank_write;

  // Lookup tables padded to the full warp and tag space. A warp number past
  // NUM_WARPS or a tag past PWT_ENTRIES then reads as a free entry.
  row_t      [WARP_SPACE-1:0]                reg_base_pad;
  logic      [WARP_SPACE-1:0][TAG_SPACE-1:0] entry_valid_pad;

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
      logic      mask_any;
      row_t      row_offset;
      // Rows past BANK_ROWS do not exist, the bits above the bank address go unused
      /* verilator lint_off UNUSEDSIGNAL */
      row_t      row_full;
      /* verilator lint_on UNUSEDSIGNAL */
      wb_entry_t push_entry;
      logic      wait_clear;
      logic      wait_done;
      logic      wait_en;

      assign wb_in       = pipe_ws_wb_w[s][p];
      assign wb_accept   = pipe_ws_wb_valid_w[s][p] && ws_pipe_wb_ready_w[s][p];
      assign entry_valid = entry_valid_pad[wb_in.warp][wb_in.tag];
      assign mask_any    = |wb_in.mask;

      // Placement
      assign row_offset  = row_t'(wb_in.dst) >> BANK_W;
      assign row_full    = reg_base_pad[wb_in.warp] + row_offset;

      always_comb begin
        push_entry       = '0;
        push_entry.warp  = wb_in.warp;
        push_entry.tag   = wb_in.tag;
        push_entry.count = popcount(wb_in.mask);
        push_entry.bank  = bank_t'(wb_in.dst) + bank_t'(wb_in.warp);
        push_entry.row   = row_addr_t'(row_full);
        push_entry.mask  = wb_in.mask;
        push_entry.data  = wb_in.data;
      end

      // A writeback for a free entry is taken and dropped. An empty lane
      // mask is dropped as well, because a zero release would leave the
      // entry pending.
      assign fifo_push[F] = wb_accept && entry_valid && mask_any;
      assign fifo_drop[F] = wb_accept && !entry_valid;

      // Ready is low while the unit is held in reset
      assign ws_pipe_wb_ready_w[s][p] = rst_n && !fifo_full[F];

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
          .fifo_empty_x    (fifo_empty[F]),
          .fifo_full_x     (fifo_full[F])
      );

      // Head wait counter
      assign wait_clear = fifo_pop[F] || fifo_empty[F];
      assign wait_done  = head_wait_q[F] == WAIT_W'(URGENT_WAIT);
      assign wait_en    = wait_clear || !wait_done;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_wait_q[F] <= '0;
        end else if (wait_en) begin
          head_wait_q[F] <= wait_clear ? '0 : head_wait_q[F] + 1'b1;
        end
      end

      assign head_urgent[F] = fifo_full[F] || wait_done;
    end
  end

  // ==========================================================================
  // Bank write arbitration
  // ==========================================================================

  // The winner of every bank is picked from registered state only. The read
  // grant arrives late in the cycle and only gates the write, so it never
  // passes through the priority logic.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    fifo_vec_t urgent_target;
    fifo_vec_t candidate;
    fifo_vec_t candidate_above;
    fifo_vec_t priority_q;
    wb_entry_t winner_entry;

    for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_target
      assign bank_head_target[b][f] = !fifo_empty[f] && (fifo_head[f].bank == bank_t'(b));
    end

    assign urgent_target = bank_head_target[b] & head_urgent;
    assign wb_oc_urgent_c1[b] = |urgent_target;

    // Urgent heads first, then rotating priority
    assign candidate = wb_oc_urgent_c1[b] ? urgent_target : bank_head_target[b];
    assign candidate_above = candidate & priority_q;
    assign bank_winner[b] = |candidate_above ? lowest_set(candidate_above) : lowest_set(candidate);

    assign bank_write[b] = |bank_head_target[b] && (!oc_wb_read_grant_c1[b] || wb_oc_urgent_c1[b]);

    // Priority moves past the last writer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        priority_q <= '1;
      end else if (bank_write[b]) begin
        priority_q <= ~((bank_winner[b] << 1) - 1'b1);
      end
    end

    // Winner mux
    always_comb begin
      winner_entry = '0;
      for (int f = 0; f < NUM_FIFOS; f++) begin
        winner_entry |= bank_winner[b][f] ? fifo_head[f] : '0;
      end
    end

    // Register-file write and release
    assign wb_rf_write_valid_w[b]   = bank_write[b];
    assign wb_rf_write_row_w[b]     = row_t'(winner_entry.row);
    assign wb_rf_write_mask_w[b]    = winner_entry.mask;
    assign wb_rf_write_data_w[b]    = winner_entry.data;

    assign wb_sb_release_valid_w[b] = bank_write[b];
    assign wb_sb_release_w[b].warp  = winner_entry.warp;
    assign wb_sb_release_w[b].tag   = winner_entry.tag;
    assign wb_sb_release_w[b].count = winner_entry.count;
  end

  // ==========================================================================
  // FIFO pop
  // ==========================================================================

  always_comb begin
    fifo_pop = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      fifo_pop |= bank_write[b] ? bank_winner[b] : '0;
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
