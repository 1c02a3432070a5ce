// ============================================================================
// yws_fv_writeback.sv : writeback proof harness
// ============================================================================

module yws_fv_writeback
  import yws_pkg::*;
#(
    parameter  int NUM_BANKS = 2,
    parameter  int BANK_ROWS = 16,
    localparam int NUM_FIFOS = NUM_PIPES,
    localparam int COUNT_W   = $clog2(WB_FIFO_DEPTH + 1),
    localparam int TALLY_W   = COUNT_W + 2,
    localparam int WAIT_W    = 5,
    localparam int WAIT_MAX  = URGENT_WAIT + NUM_FIFOS
) (
    input logic clk,

    input logic [NUM_PIPES-1:0] pipe_ws_wb_valid_w,
    input wb_t  [NUM_PIPES-1:0] pipe_ws_wb_w,

    input row_t [NUM_WARPS-1:0]                  wc_wb_reg_base_x,
    input logic [NUM_WARPS-1:0][PWT_ENTRIES-1:0] sb_wb_entry_valid_x,

    input logic [NUM_BANKS-1:0] oc_wb_read_grant_c1,

    input logic                       track_start,
    input logic [$clog2(NUM_FIFOS)-1:0] track_fifo
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic      [NUM_PIPES-1:0] ws_pipe_wb_ready_w;
  logic      [NUM_BANKS-1:0] wb_oc_urgent_c1;
  logic      [NUM_BANKS-1:0] wb_rf_write_valid_c1;
  row_t      [NUM_BANKS-1:0] wb_rf_write_row_c1;
  mask_t     [NUM_BANKS-1:0] wb_rf_write_mask_c1;
  row_data_t [NUM_BANKS-1:0] wb_rf_write_data_c1;
  logic      [NUM_BANKS-1:0] wb_sb_release_valid_w;
  release_t  [NUM_BANKS-1:0] wb_sb_release_w;
  logic                      wb_cr_perr_valid_x;

  yws_writeback #(
      .NUM_SCHED(1),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_ws_wb_valid_w   (pipe_ws_wb_valid_w),
      .ws_pipe_wb_ready_w   (ws_pipe_wb_ready_w),
      .pipe_ws_wb_w         (pipe_ws_wb_w),
      .wc_wb_reg_base_x     (wc_wb_reg_base_x),
      .sb_wb_entry_valid_x  (sb_wb_entry_valid_x),
      .wb_oc_urgent_c1      (wb_oc_urgent_c1),
      .oc_wb_read_grant_c1  (oc_wb_read_grant_c1),
      .wb_rf_write_valid_c1 (wb_rf_write_valid_c1),
      .wb_rf_write_row_c1   (wb_rf_write_row_c1),
      .wb_rf_write_mask_c1  (wb_rf_write_mask_c1),
      .wb_rf_write_data_c1  (wb_rf_write_data_c1),
      .wb_sb_release_valid_w(wb_sb_release_valid_w),
      .wb_sb_release_w      (wb_sb_release_w),
      .wb_cr_perr_valid_x   (wb_cr_perr_valid_x)
  );

  // The register file applies the write one cycle later from its own flops,
  // copied here with the winner for the properties on the C2 write.
  logic  [NUM_BANKS-1:0]                write_valid_c2_q;
  mask_t [NUM_BANKS-1:0]                write_mask_c2_q;
  logic  [NUM_BANKS-1:0][NUM_FIFOS-1:0] winner_c2_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n) begin
        write_valid_c2_q[b] <= 1'b0;
        winner_c2_q[b]      <= '0;
      end else begin
        write_valid_c2_q[b] <= wb_rf_write_valid_c1[b];
        winner_c2_q[b]      <= dut.bank_write[b] ? dut.bank_winner[b] : '0;
      end
      if (wb_rf_write_valid_c1[b]) begin
        write_mask_c2_q[b] <= wb_rf_write_mask_c1[b];
      end
    end
  end

  // The collector grants no read on a bank with an urgent write
  always_comb begin
    if (rst_n) begin
      assume ((oc_wb_read_grant_c1 & wb_oc_urgent_c1) == '0);
      assume (int'(track_fifo) < NUM_FIFOS);
    end
  end

  // ==========================================================================
  // Head wait and tallies
  // ==========================================================================

  logic [NUM_FIFOS-1:0][ WAIT_W-1:0] head_age_q;
  logic [NUM_FIFOS-1:0][TALLY_W-1:0] push_tally_q;
  logic [NUM_FIFOS-1:0][TALLY_W-1:0] pop_tally_q;
  logic                              wait_over;
  logic                              tally_wrong;
  logic                              push_full;
  logic [NUM_BANKS-1:0]              release_count_wrong;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NUM_FIFOS; f++) begin
      if (!rst_n || dut.fifo_pop[f] || dut.fifo_empty[f]) begin
        head_age_q[f] <= '0;
      end else if (int'(head_age_q[f]) <= WAIT_MAX) begin
        head_age_q[f] <= head_age_q[f] + 1'b1;
      end
      if (!rst_n) begin
        push_tally_q[f] <= '0;
        pop_tally_q[f]  <= '0;
      end else begin
        push_tally_q[f] <= push_tally_q[f] + TALLY_W'(dut.fifo_push[f]);
        pop_tally_q[f]  <= pop_tally_q[f] + TALLY_W'(dut.fifo_pop[f]);
      end
    end
  end

  logic [NUM_FIFOS-1:0][COUNT_W-1:0] fifo_count;

  for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_count
    assign fifo_count[f] = dut.g_port[0].g_pipe[f].u_fifo.count_q;
  end

  always_comb begin
    wait_over   = 1'b0;
    tally_wrong = 1'b0;
    push_full   = 1'b0;
    for (int f = 0; f < NUM_FIFOS; f++) begin
      wait_over |= int'(head_age_q[f]) > WAIT_MAX;
      tally_wrong |= (push_tally_q[f] - pop_tally_q[f]) != TALLY_W'(fifo_count[f]);
      push_full |= dut.fifo_push[f] && dut.fifo_full[f] && !dut.fifo_pop[f];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      release_count_wrong[b] = wb_sb_release_valid_w[b] &&
          (wb_sb_release_w[b].count != popcount(write_mask_c2_q[b]));
    end
  end

  // ==========================================================================
  // Tracked writeback
  // ==========================================================================

  typedef struct packed {
    logic  drop;
    warp_t warp;
    tag_t  tag;
    mask_t mask;
  } track_t;

  logic                                track_push;
  logic                                tracked_q;
  logic [$clog2(NUM_FIFOS)-1:0]        tracked_fifo_q;
  track_t                              tracked_q_data;
  logic [COUNT_W-1:0]                  ahead_q;
  logic [COUNT_W-1:0]                  ahead_now;
  logic                                tracked_pop;
  logic                                tracked_written;
  logic                                tracked_wrong;

  logic track_drop;

  assign track_push = track_start && !tracked_q && dut.fifo_push[track_fifo];
  assign track_drop = (int'(pipe_ws_wb_w[track_fifo].warp) >= NUM_WARPS) ||
                      (int'(pipe_ws_wb_w[track_fifo].tag) >= PWT_ENTRIES) ||
                      !sb_wb_entry_valid_x[pipe_ws_wb_w[track_fifo].warp[$clog2(NUM_WARPS)-1:0]]
                                          [pipe_ws_wb_w[track_fifo].tag[$clog2(PWT_ENTRIES)-1:0]] ||
                      (pipe_ws_wb_w[track_fifo].mask == '0);
  assign ahead_now  = COUNT_W'(push_tally_q[track_fifo] - pop_tally_q[track_fifo]) -
                      COUNT_W'(dut.fifo_pop[track_fifo]);
  assign tracked_pop = tracked_q && dut.fifo_pop[tracked_fifo_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (track_push) begin
      tracked_q <= 1'b1;
      ahead_q   <= ahead_now;
    end else if (tracked_pop) begin
      tracked_q <= ahead_q != '0;
      ahead_q   <= ahead_q - 1'b1;
    end
    if (track_push) begin
      tracked_fifo_q      <= track_fifo;
      tracked_q_data.drop <= track_drop;
      tracked_q_data.warp <= pipe_ws_wb_w[track_fifo].warp;
      tracked_q_data.tag  <= pipe_ws_wb_w[track_fifo].tag;
      tracked_q_data.mask <= pipe_ws_wb_w[track_fifo].mask;
    end
  end

  // The tracked entry was chosen in C1 and leaves the FIFO in C2, the cycle
  // of its RAM write, through exactly one bank and with its own fields. An
  // entry for a free pending-write entry or with no lanes leaves unwritten.
  always_comb begin
    tracked_written = 1'b0;
    tracked_wrong   = 1'b0;
    if (tracked_pop && (ahead_q == '0)) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (write_valid_c2_q[b] && winner_c2_q[b][tracked_fifo_q]) begin
          tracked_wrong |= tracked_written || tracked_q_data.drop;
          tracked_written = 1'b1;
          tracked_wrong |= (wb_sb_release_w[b].warp != tracked_q_data.warp) ||
                           (wb_sb_release_w[b].tag != tracked_q_data.tag) ||
                           (write_mask_c2_q[b] != tracked_q_data.mask);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      a_fv_wb_urgent_bound : assert (!wait_over);
      a_fv_wb_fifo_count : assert (!tally_wrong);
      a_fv_wb_push_room : assert (!push_full);
      a_fv_wb_release_count : assert (release_count_wrong == '0);
      if (tracked_pop && (ahead_q == '0)) begin
        a_fv_wb_tracked_write : assert ((tracked_written || tracked_q_data.drop) && !tracked_wrong);
      end
    end
  end

endmodule
