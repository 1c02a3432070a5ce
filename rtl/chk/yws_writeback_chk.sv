// ============================================================================
// yws_writeback_chk.sv : writeback handshake, FIFO and bank checks
// ============================================================================

module yws_writeback_chk
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    parameter  int NUM_BANKS = 4,
    parameter  int BANK_ROWS = 512,
    localparam int NUM_FIFOS = NUM_SCHED * NUM_PIPES
) (
    input logic clk,
    input logic rst_n,

    // Unit ports
    input logic     [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_valid_w,
    input logic     [NUM_SCHED-1:0][NUM_PIPES-1:0] ws_pipe_wb_ready_w,
    input wb_t      [NUM_SCHED-1:0][NUM_PIPES-1:0] pipe_ws_wb_w,
    input row_t     [NUM_WARPS-1:0]                wc_wb_reg_base_x,
    input logic     [NUM_BANKS-1:0]                wb_oc_urgent_c1,
    input logic     [NUM_BANKS-1:0]                oc_wb_read_grant_c1,
    input logic     [NUM_BANKS-1:0]                wb_rf_write_valid_w,
    input mask_t    [NUM_BANKS-1:0]                wb_rf_write_mask_w,
    input logic     [NUM_BANKS-1:0]                wb_sb_release_valid_w,
    input release_t [NUM_BANKS-1:0]                wb_sb_release_w,

    // Internal state
    input logic [NUM_FIFOS-1:0]                fifo_push,
    input logic [NUM_FIFOS-1:0]                fifo_pop,
    input logic [NUM_FIFOS-1:0]                fifo_empty,
    input logic [NUM_FIFOS-1:0]                fifo_full,
    input logic [NUM_BANKS-1:0][NUM_FIFOS-1:0] bank_head_target
);

  localparam int BANK_W = $clog2(NUM_BANKS);

  // ==========================================================================
  // Write FIFOs
  // ==========================================================================

  for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_fifo
    a_fifo_push_not_full :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push[f] |-> !fifo_full[f])
    else $error("write FIFO %0d pushed while full", f);

    a_fifo_pop_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop[f] |-> !fifo_empty[f])
    else $error("write FIFO %0d popped while empty", f);
  end

  // ==========================================================================
  // Writeback ports
  // ==========================================================================

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_port
    for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
      logic wb_stall;
      logic wb_stall_q;
      wb_t  wb_q;
      row_t row_offset;

      assign wb_stall   = pipe_ws_wb_valid_w[s][p] && !ws_pipe_wb_ready_w[s][p];
      assign row_offset = row_t'(pipe_ws_wb_w[s][p].dst) >> BANK_W;

      // Previous cycle kept in flops. The simulator in use mixes up $past
      // and |=> state between iterations of a generate loop.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_stall_q <= 1'b0;
        end else begin
          wb_stall_q <= wb_stall;
        end
      end

      always_ff @(posedge clk) begin
        wb_q <= pipe_ws_wb_w[s][p];
      end

      a_wb_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) wb_stall_q |-> pipe_ws_wb_valid_w[s][p])
      else $error("writeback %0d.%0d valid dropped before ready", s, p);

      a_wb_payload_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        wb_stall_q |-> (pipe_ws_wb_w[s][p] == wb_q))
      else $error("writeback %0d.%0d payload changed before ready", s, p);

      a_wb_mask_nonempty :
      assert property (@(posedge clk) disable iff (!rst_n)
        pipe_ws_wb_valid_w[s][p] |-> (pipe_ws_wb_w[s][p].mask != '0))
      else $error("writeback %0d.%0d with an empty lane mask", s, p);

      a_wb_row_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        (pipe_ws_wb_valid_w[s][p] && (int'(pipe_ws_wb_w[s][p].warp) < NUM_WARPS)) |->
          (int'(wc_wb_reg_base_x[pipe_ws_wb_w[s][p].warp]) + int'(row_offset) < BANK_ROWS))
      else $error("writeback %0d.%0d row past the bank", s, p);
    end
  end

  // ==========================================================================
  // Bank writes and release
  // ==========================================================================

  a_pop_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      fifo_pop
  ) == $countones(
      wb_rf_write_valid_w
  ))
  else $error("FIFO pops do not match bank writes");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_one_write_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fifo_pop & bank_head_target[b]))
    else $error("more than one write on bank %0d", b);

    a_write_pops_head :
    assert property (@(posedge clk) disable iff (!rst_n) wb_rf_write_valid_w[b] |-> $onehot(
        fifo_pop & bank_head_target[b]
    ))
    else $error("bank %0d written without a FIFO head", b);

    a_read_grant_blocks_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      (wb_rf_write_valid_w[b] && oc_wb_read_grant_c1[b]) |-> wb_oc_urgent_c1[b])
    else $error("bank %0d written in a read cycle without urgency", b);

    a_release_with_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] == wb_rf_write_valid_w[b])
    else $error("bank %0d release and write differ", b);

    a_release_count_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] |-> (wb_sb_release_w[b].count != '0))
    else $error("bank %0d released a zero count", b);

    a_release_count_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] |-> (wb_sb_release_w[b].count == popcount(
        wb_rf_write_mask_w[b]
    )))
    else $error("bank %0d release count differs from the lane mask", b);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic cover_read_wins;
  logic cover_urgent_full;
  logic cover_urgent_age;

  always_comb begin
    cover_read_wins   = 1'b0;
    cover_urgent_full = 1'b0;
    cover_urgent_age  = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      cover_read_wins = cover_read_wins ||
          (|bank_head_target[b] && oc_wb_read_grant_c1[b] && !wb_oc_urgent_c1[b]);
      cover_urgent_full = cover_urgent_full ||
          (wb_oc_urgent_c1[b] && |(bank_head_target[b] & fifo_full));
      cover_urgent_age = cover_urgent_age ||
          (wb_oc_urgent_c1[b] && !(|(bank_head_target[b] & fifo_full)));
    end
  end

  c_wb_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) |fifo_full);

  c_read_wins_bank :
  cover property (@(posedge clk) disable iff (!rst_n) cover_read_wins);

  c_urgent_by_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_urgent_full);

  c_urgent_by_age :
  cover property (@(posedge clk) disable iff (!rst_n) cover_urgent_age);

  // Upward reference, so the checker ports stay as they are
  c_perr_wb_free_entry :
  cover property (@(posedge clk) disable iff (!rst_n) yws_writeback.wb_cr_perr_valid_x);

endmodule

bind yws_writeback yws_writeback_chk #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_BANKS(NUM_BANKS),
    .BANK_ROWS(BANK_ROWS)
) u_chk (.*);
