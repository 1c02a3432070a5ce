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
    input logic     [NUM_BANKS-1:0]                wb_rf_write_valid_c1,
    input mask_t    [NUM_BANKS-1:0]                wb_rf_write_mask_c1,
    input logic     [NUM_BANKS-1:0]                wb_sb_release_valid_w,
    input release_t [NUM_BANKS-1:0]                wb_sb_release_w,

    // Internal state
    input logic  [NUM_FIFOS-1:0]                fifo_push,
    input logic  [NUM_FIFOS-1:0]                fifo_pop,
    input logic  [NUM_FIFOS-1:0]                fifo_empty,
    input logic  [NUM_FIFOS-1:0]                fifo_full,
    input logic  [NUM_FIFOS-1:0]                head_drop,
    input warp_t [NUM_FIFOS-1:0]                head_warp,
    input tag_t  [NUM_FIFOS-1:0]                head_tag,
    input logic  [NUM_FIFOS-1:0]                cand_select,
    input logic  [NUM_BANKS-1:0][NUM_FIFOS-1:0] bank_head_target,
    input logic  [NUM_BANKS-1:0][NUM_FIFOS-1:0] bank_winner,
    input logic  [NUM_BANKS-1:0]                bank_write
);

  localparam int BANK_W = $clog2(NUM_BANKS);

  // ==========================================================================
  // Write FIFOs
  // ==========================================================================

  // Selection in C1 and pop in C2, kept in flops for the checks below. The
  // write valid and mask flops copy those of the register file bank.
  logic  [NUM_FIFOS-1:0]                select_q;
  logic  [NUM_BANKS-1:0]                write_valid_c2_q;
  mask_t [NUM_BANKS-1:0]                write_mask_c2_q;
  logic  [NUM_BANKS-1:0][NUM_FIFOS-1:0] winner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q         <= '0;
      write_valid_c2_q <= '0;
      winner_q         <= '0;
    end else begin
      select_q         <= cand_select;
      write_valid_c2_q <= wb_rf_write_valid_c1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        winner_q[b] <= bank_write[b] ? bank_winner[b] : '0;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_write_mask
    always_ff @(posedge clk) begin
      if (wb_rf_write_valid_c1[b]) begin
        write_mask_c2_q[b] <= wb_rf_write_mask_c1[b];
      end
    end
  end

  for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_fifo
    logic [NUM_BANKS-1:0] writers;

    always_comb begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        writers[b] = write_valid_c2_q[b] && winner_q[b][f];
      end
    end

    a_fifo_push_not_full :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push[f] |-> !fifo_full[f] || fifo_pop[f])
    else $error("write FIFO %0d pushed while full", f);

    a_fifo_pop_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop[f] |-> !fifo_empty[f])
    else $error("write FIFO %0d popped while empty", f);

    a_pop_after_select :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop[f] == select_q[f])
    else $error("write FIFO %0d popped in a cycle other than the one after its selection", f);

    // A head leaves exactly once, and a head that is not dropped is written
    // by exactly one bank in the cycle it leaves.
    a_head_written_once :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        writers
    ) == ((fifo_pop[f] && !head_drop[f]) ? 1 : 0))
    else $error("write FIFO %0d head written %0d times", f, $countones(writers));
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

      // A writeback for a free entry is dropped without a write, and its
      // warp's base can be stale or never set
      a_wb_row_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        (pipe_ws_wb_valid_w[s][p] && (int'(pipe_ws_wb_w[s][p].warp) < NUM_WARPS) &&
         yws_writeback.entry_valid_pad[pipe_ws_wb_w[s][p].warp][pipe_ws_wb_w[s][p].tag]) |->
          (int'(wc_wb_reg_base_x[pipe_ws_wb_w[s][p].warp]) + int'(row_offset) < BANK_ROWS))
      else $error("writeback %0d.%0d row past the bank", s, p);
    end
  end

  // ==========================================================================
  // Bank selection, C1
  // ==========================================================================

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_select
    a_one_winner_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) bank_write[b] |-> $onehot(
        bank_winner[b] & bank_head_target[b]
    ))
    else $error("bank %0d write selection is not one FIFO head", b);

    a_read_grant_blocks_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_write[b] && oc_wb_read_grant_c1[b]) |-> wb_oc_urgent_c1[b])
    else $error("bank %0d write chosen in a read cycle without urgency", b);
  end

  // ==========================================================================
  // Bank writes and release, C2
  // ==========================================================================

  a_pop_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      fifo_pop & ~head_drop
  ) == $countones(
      write_valid_c2_q
  ))
  else $error("FIFO pops do not match bank writes");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_FIFOS-1:0] warp_match;
    logic [NUM_FIFOS-1:0] tag_match;

    always_comb begin
      for (int f = 0; f < NUM_FIFOS; f++) begin
        warp_match[f] = head_warp[f] == wb_sb_release_w[b].warp;
        tag_match[f]  = head_tag[f] == wb_sb_release_w[b].tag;
      end
    end

    a_write_pops_head :
    assert property (@(posedge clk) disable iff (!rst_n) write_valid_c2_q[b] |-> $onehot(
        fifo_pop & ~head_drop & winner_q[b]
    ))
    else $error("bank %0d written without a leaving FIFO head", b);

    a_release_with_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] == write_valid_c2_q[b])
    else $error("bank %0d release and RAM write in different cycles", b);

    a_release_names_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] |-> |(winner_q[b] & warp_match & tag_match))
    else $error("bank %0d release names another entry than the written head", b);

    a_release_count_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] |-> (wb_sb_release_w[b].count != '0))
    else $error("bank %0d released a zero count", b);

    a_release_count_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid_w[b] |-> (wb_sb_release_w[b].count == popcount(
        write_mask_c2_q[b]
    )))
    else $error("bank %0d release count differs from the lane mask", b);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic                 cover_read_wins;
  logic                 cover_urgent_full;
  logic                 cover_urgent_age;
  logic [NUM_FIFOS-1:0] cover_full_waiting;

  // A full FIFO whose head is in flight to the RAM makes nothing urgent
  assign cover_full_waiting = fifo_full & ~yws_writeback.inflight_q;

  always_comb begin
    cover_read_wins   = 1'b0;
    cover_urgent_full = 1'b0;
    cover_urgent_age  = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      cover_read_wins = cover_read_wins ||
          (|bank_head_target[b] && oc_wb_read_grant_c1[b] && !wb_oc_urgent_c1[b]);
      cover_urgent_full = cover_urgent_full ||
          (wb_oc_urgent_c1[b] && |(bank_head_target[b] & cover_full_waiting));
      cover_urgent_age = cover_urgent_age ||
          (wb_oc_urgent_c1[b] && !(|(bank_head_target[b] & cover_full_waiting)));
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
  // ==========================================================================
  // Proof twins
  // ==========================================================================

  // Same labels as the write FIFO and writeback proofs. Each FIFO has a
  // shadow queue of what it accepted, where the proof follows one entry.
  // A head is chosen in C1 and leaves the FIFO with its RAM write in C2. The
  // entry behind it competes from C1 on, so the wait bound stays the same.
  // A writeback for a free entry is queued as well and leaves unwritten.
  localparam int TWIN_WAIT_MAX = URGENT_WAIT + NUM_FIFOS;
  localparam int TWIN_PTR_W = $clog2(WB_FIFO_DEPTH);

  typedef struct packed {
    logic  drop;
    warp_t warp;
    tag_t  tag;
    mask_t mask;
  } twin_entry_t;

  logic [NUM_BANKS-1:0] twin_release_count_wrong;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      twin_release_count_wrong[b] = wb_sb_release_valid_w[b] &&
          (wb_sb_release_w[b].count != popcount(write_mask_c2_q[b]));
    end
  end

  a_fv_wb_release_count :
  assert property (@(posedge clk) disable iff (!rst_n) twin_release_count_wrong == '0)
  else $error("yws_writeback: release count differs from the written lanes");

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_twin_port
    for (genvar p = 0; p < NUM_PIPES; p++) begin : g_twin_pipe
      localparam int F = s * NUM_PIPES + p;

      twin_entry_t [WB_FIFO_DEPTH-1:0] queue_q;
      logic        [   TWIN_PTR_W-1:0] head_q;
      logic        [   TWIN_PTR_W-1:0] tail_q;
      logic        [   TWIN_PTR_W+2:0] held_q;
      logic        [              4:0] age_q;
      twin_entry_t                     written;
      logic        [              1:0] written_count;
      logic                            push_drop;

      assign push_drop = !yws_writeback.entry_valid_pad[pipe_ws_wb_w[s][p].warp][pipe_ws_wb_w[s][p].tag]
                      || (pipe_ws_wb_w[s][p].mask == '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q <= '0;
          tail_q <= '0;
          held_q <= '0;
          age_q  <= '0;
        end else begin
          if (fifo_push[F]) begin
            tail_q <= tail_q + 1'b1;
          end
          if (fifo_pop[F]) begin
            head_q <= head_q + 1'b1;
          end
          held_q <= held_q + (TWIN_PTR_W + 3)'(fifo_push[F]) - (TWIN_PTR_W + 3)'(fifo_pop[F]);
          if (fifo_pop[F] || fifo_empty[F]) begin
            age_q <= '0;
          end else if (int'(age_q) <= TWIN_WAIT_MAX) begin
            age_q <= age_q + 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (fifo_push[F]) begin
          queue_q[tail_q] <= '{
              drop: push_drop,
              warp: pipe_ws_wb_w[s][p].warp,
              tag: pipe_ws_wb_w[s][p].tag,
              mask: pipe_ws_wb_w[s][p].mask
          };
        end
      end

      // RAM writes in C2 of the entry this FIFO chose in C1
      always_comb begin
        written_count = '0;
        written       = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (write_valid_c2_q[b] && winner_q[b][F]) begin
            written_count = written_count + 1'b1;
            written = '{
                drop: 1'b0,
                warp: wb_sb_release_w[b].warp,
                tag: wb_sb_release_w[b].tag,
                mask: write_mask_c2_q[b]
            };
          end
        end
      end

      a_fv_wb_urgent_bound :
      assert property (@(posedge clk) disable iff (!rst_n) int'(age_q) <= TWIN_WAIT_MAX)
      else $error("yws_writeback: head of FIFO %0d waited past %0d cycles", F, TWIN_WAIT_MAX);

      a_fv_wb_fifo_count :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(held_q) == int'(yws_writeback.g_port[s].g_pipe[p].u_fifo.count_q))
      else $error("yws_writeback: FIFO %0d lost or duplicated an entry", F);

      a_fv_wb_push_room :
      assert property (@(posedge clk) disable iff (!rst_n) !(fifo_push[F] && fifo_full[F] && !fifo_pop[F]))
      else $error("yws_writeback: push into full FIFO %0d with no head leaving", F);

      a_fv_wb_tracked_write :
      assert property (@(posedge clk) disable iff (!rst_n)
        !fifo_pop[F] || (queue_q[head_q].drop ? (written_count == '0) :
                         ((written_count == 2'd1) && (written == queue_q[head_q]))))
      else $error("yws_writeback: FIFO %0d wrote an entry out of order", F);

      a_fv_fifo_level :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(yws_writeback.g_port[s].g_pipe[p].u_fifo.count_q) <= WB_FIFO_DEPTH)
      else $error("yws_writeback: FIFO %0d above its depth", F);

      a_fv_fifo_full_empty :
      assert property (@(posedge clk) disable iff (!rst_n) !(fifo_full[F] && fifo_empty[F]))
      else $error("yws_writeback: FIFO %0d full and empty", F);

      a_fv_fifo_count :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(held_q) == int'(yws_writeback.g_port[s].g_pipe[p].u_fifo.count_q))
      else $error("yws_writeback: FIFO %0d count differs from pushes less pops", F);

      a_fv_fifo_tracked_held :
      assert property (@(posedge clk) disable iff (!rst_n) (held_q == '0) == fifo_empty[F])
      else $error("yws_writeback: FIFO %0d empty flag differs from its occupancy", F);

      a_fv_fifo_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        !fifo_pop[F] || ((yws_writeback.fifo_head[F].drop == queue_q[head_q].drop) &&
                         (yws_writeback.fifo_head[F].warp == queue_q[head_q].warp) &&
                         (yws_writeback.fifo_head[F].tag == queue_q[head_q].tag) &&
                         (yws_writeback.fifo_head[F].mask == queue_q[head_q].mask)))
      else $error("yws_writeback: FIFO %0d head out of order", F);

      a_fv_fifo_multi :
      assert property (@(posedge clk) disable iff (!rst_n)
        yws_writeback.fifo_multi[F] == (int'(held_q) >= 2))
      else $error("yws_writeback: FIFO %0d second-entry flag differs from its occupancy", F);

      // The entry behind the head competes while the head is in flight
      a_fv_fifo_next_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(int'(held_q) >= 2) ||
        ((yws_writeback.fifo_next[F].drop == queue_q[head_q+1'b1].drop) &&
         (yws_writeback.fifo_next[F].warp == queue_q[head_q+1'b1].warp) &&
         (yws_writeback.fifo_next[F].tag == queue_q[head_q+1'b1].tag) &&
         (yws_writeback.fifo_next[F].mask == queue_q[head_q+1'b1].mask)))
      else $error("yws_writeback: FIFO %0d entry behind the head out of order", F);
    end
  end

endmodule

bind yws_writeback yws_writeback_chk #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_BANKS(NUM_BANKS),
    .BANK_ROWS(BANK_ROWS)
) u_chk (.*);
