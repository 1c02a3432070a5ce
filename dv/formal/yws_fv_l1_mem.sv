// ============================================================================
// yws_fv_l1_mem.sv : L1 memory interface proof harness
// ============================================================================

module yws_fv_l1_mem
  import yws_l1_pkg::*;
#(
    localparam int PTR_W      = $clog2(MEM_DEPTH),
    localparam int COUNT_W    = $clog2(MEM_DEPTH + 1),
    localparam int TALLY_W    = COUNT_W + 1,
    localparam int WRITES_W   = 10,
    localparam int WRITES_MAX = (1 << WRITES_W) - 1,
    localparam int REF_W      = WRITES_W + 1
) (
    input logic clk,

    input logic        tag_mem_req_valid_t2,
    input l1_mem_req_t tag_mem_req_t2,
    input logic        tag_mem_slot_return_t2,
    input logic        co_mem_slot_take_c,
    input logic        co_mem_fill_take_c,
    input logic        mem_l1_req_ready_m,
    input logic        mem_l1_fill_valid_m,
    input l1_fill_t    mem_l1_fill_m,
    input logic        mem_l1_ack_valid_m,
    input logic        mem_l1_ack_error_m,
    input logic        track_start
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

  logic           mem_co_slot_ok_c;
  logic           mem_co_writes_idle_c;
  logic           mem_co_fill_valid_c;
  l1_fill_t       mem_co_fill_c;
  logic           l1_mem_req_valid_m;
  l1_mem_req_t    l1_mem_req_m;
  logic           l1_mem_fill_ready_m;
  l1_mem_events_t mem_csr_events_m;
  logic           mem_csr_error_valid_m;
  l1_error_t      mem_csr_error_m;

  yws_l1_mem dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tag_mem_req_valid_t2  (tag_mem_req_valid_t2),
      .tag_mem_req_t2        (tag_mem_req_t2),
      .tag_mem_slot_return_t2(tag_mem_slot_return_t2),
      .mem_co_slot_ok_c      (mem_co_slot_ok_c),
      .co_mem_slot_take_c    (co_mem_slot_take_c),
      .mem_co_writes_idle_c  (mem_co_writes_idle_c),
      .mem_co_fill_valid_c   (mem_co_fill_valid_c),
      .co_mem_fill_take_c    (co_mem_fill_take_c),
      .mem_co_fill_c         (mem_co_fill_c),
      .l1_mem_req_valid_m    (l1_mem_req_valid_m),
      .mem_l1_req_ready_m    (mem_l1_req_ready_m),
      .l1_mem_req_m          (l1_mem_req_m),
      .mem_l1_fill_valid_m   (mem_l1_fill_valid_m),
      .l1_mem_fill_ready_m   (l1_mem_fill_ready_m),
      .mem_l1_fill_m         (mem_l1_fill_m),
      .mem_l1_ack_valid_m    (mem_l1_ack_valid_m),
      .mem_l1_ack_error_m    (mem_l1_ack_error_m),
      .mem_csr_events_m      (mem_csr_events_m),
      .mem_csr_error_valid_m (mem_csr_error_valid_m),
      .mem_csr_error_m       (mem_csr_error_m)
  );

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  logic               push;
  logic               pop;
  logic [TALLY_W-1:0] entries_q;
  logic [TALLY_W-1:0] reserved_q;
  logic [  REF_W-1:0] writes_q;
  int                 claimed;

  assign push    = tag_mem_req_valid_t2;
  assign pop     = l1_mem_req_valid_m && mem_l1_req_ready_m;
  assign claimed = int'(entries_q) + int'(reserved_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries_q  <= '0;
      reserved_q <= '0;
      writes_q   <= '0;
    end else begin
      entries_q <= entries_q + TALLY_W'(push) - TALLY_W'(pop);
      reserved_q <= reserved_q + TALLY_W'(co_mem_slot_take_c) - TALLY_W'(push)
          - TALLY_W'(tag_mem_slot_return_t2);
      writes_q <= writes_q + REF_W'(push && tag_mem_req_t2.write)
          - REF_W'(mem_l1_ack_valid_m && (writes_q != '0));
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // A slot is taken at C only while one is free. The access that took it
  // pushes one request or returns the slot at T2, never both.
  always_comb begin
    if (rst_n) begin
      assume (!co_mem_slot_take_c || mem_co_slot_ok_c);
      assume (!(push && tag_mem_slot_return_t2));
      assume (!(push || tag_mem_slot_return_t2) || (reserved_q != '0));
    end
  end

  // ==========================================================================
  // Tracked request
  // ==========================================================================

`ifdef YWS_FV_ORDER
  logic               track_push;
  logic               tracked_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W-1:0] ahead_now;
  l1_mem_req_t        tracked_req_q;
  logic [  PTR_W-1:0] tracked_slot;
  logic [  PTR_W-1:0] pointer_gap;
  logic               tracked_moved;

  assign ahead_now  = COUNT_W'(entries_q) - COUNT_W'(pop);
  assign track_push = push && track_start && !tracked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (track_push) begin
      tracked_q <= 1'b1;
      ahead_q   <= ahead_now;
    end else if (tracked_q && pop) begin
      tracked_q <= ahead_q != '0;
      ahead_q   <= ahead_q - 1'b1;
    end
    if (track_push) begin
      tracked_req_q <= tag_mem_req_t2;
    end
  end

  assign tracked_slot = dut.u_req_fifo.read_ptr_q + PTR_W'(ahead_q);
  assign pointer_gap  = dut.u_req_fifo.write_ptr_q - dut.u_req_fifo.read_ptr_q;

  // The slot of the tracked request, compared entry by entry
  always_comb begin
    tracked_moved = 1'b0;
    for (int i = 0; i < MEM_DEPTH; i++) begin
      tracked_moved |= tracked_q && (tracked_slot == PTR_W'(i)) &&
          (dut.u_req_fifo.entry_q[i] != tracked_req_q);
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      a_fv_mem_fifo_count : assert (TALLY_W'(dut.u_req_fifo.count_q) == entries_q);
      a_fv_mem_slot_count : assert (int'(dut.slot_claimed_q) == claimed);
      a_fv_mem_slot_max : assert (claimed <= MEM_DEPTH);
`ifndef YWS_FV_ORDER
      a_fv_mem_writes_count : assert (REF_W'(dut.writes_q) == writes_q);
      a_fv_mem_writes_max : assert (int'(writes_q) <= WRITES_MAX);
      a_fv_mem_writes_room : assert ((int'(writes_q) + int'(reserved_q)) <= WRITES_MAX);
`else
      // Helpers for the induction
      a_fv_mem_pointer_gap : assert (pointer_gap == PTR_W'(entries_q));
      if (tracked_q) begin
        a_fv_mem_tracked_held : assert (ahead_q < COUNT_W'(entries_q));
      end
      a_fv_mem_tracked_entry : assert (!tracked_moved);
      if (tracked_q && (ahead_q == '0) && pop) begin
        a_fv_mem_order : assert (l1_mem_req_m == tracked_req_q);
      end
`endif
    end
  end

endmodule
