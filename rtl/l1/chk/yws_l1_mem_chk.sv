// ============================================================================
// yws_l1_mem_chk.sv : memory FIFO, slot, fill port and write count checks
// ============================================================================

module yws_l1_mem_chk
  import yws_l1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit ports
    input logic        tag_mem_req_valid_t2,
    input l1_mem_req_t tag_mem_req_t2,
    input logic        tag_mem_slot_return_t2,
    input logic        mem_co_slot_ok_c,
    input logic        co_mem_slot_take_c,
    input logic        mem_co_writes_idle_c,
    input logic        mem_co_fill_valid_c,
    input logic        co_mem_fill_take_c,
    input logic        l1_mem_req_valid_m,
    input logic        mem_l1_req_ready_m,
    input l1_mem_req_t l1_mem_req_m,
    input logic        mem_l1_fill_valid_m,
    input logic        l1_mem_fill_ready_m,
    input l1_fill_t    mem_l1_fill_m,
    input logic        mem_l1_ack_valid_m,

    // Internal state
    input logic req_push,
    input logic req_pop,
    input logic req_empty,
    input logic req_full,
    input logic write_push,
    input logic fill_push,
    input logic fill_empty,
    input logic fill_full,
    input logic [$clog2(MEM_DEPTH+1)-1:0] slot_claimed_q
);

  localparam int COUNT_W = 16;

  // Outstanding writes the unit counts, and the count at which it stops
  // giving slots
  localparam int WRITES_MAX = (1 << 10) - 1;
  localparam int WRITES_LIMIT = WRITES_MAX - MEM_DEPTH;

  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  // Entries, reserved slots and outstanding writes, kept from the handshakes
  count_t entries_q;
  count_t reserved_q;
  count_t writes_q;
  logic   ack_counted;

  assign ack_counted = mem_l1_ack_valid_m && (writes_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q  <= '0;
      reserved_q <= '0;
      writes_q   <= '0;
    end else begin
      entries_q <= entries_q + count_t'(req_push) - count_t'(req_pop);
      reserved_q <= reserved_q + count_t'(co_mem_slot_take_c)
          - count_t'(tag_mem_req_valid_t2) - count_t'(tag_mem_slot_return_t2);
      writes_q <= writes_q + count_t'(write_push) - count_t'(ack_counted);
    end
  end

  // ==========================================================================
  // Request FIFO and reservations
  // ==========================================================================

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) req_push |-> !req_full)
  else $error("memory request FIFO pushed while full");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) req_pop |-> !req_empty)
  else $error("memory request FIFO popped while empty");

  a_take_when_ok :
  assert property (@(posedge clk) disable iff (!rst_n) co_mem_slot_take_c |-> mem_co_slot_ok_c)
  else $error("memory slot taken while none is free");

  a_push_or_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tag_mem_req_valid_t2 && tag_mem_slot_return_t2))
  else $error("memory request pushed and slot returned in one cycle");

  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tag_mem_req_valid_t2 || tag_mem_slot_return_t2) |-> (reserved_q != '0))
  else $error("memory request or slot return without a reservation");

  a_reserved_in_space :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(entries_q) + int'(reserved_q)) <= MEM_DEPTH)
  else $error("%0d entries and %0d reserved slots exceed the FIFO", entries_q, reserved_q);

  a_ok_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    (((int'(entries_q) + int'(reserved_q)) < MEM_DEPTH) && (int'(writes_q) <= WRITES_LIMIT)) |->
      mem_co_slot_ok_c)
  else $error("memory slot refused with %0d entries and %0d reserved", entries_q, reserved_q);

  // ==========================================================================
  // Memory request port
  // ==========================================================================

  logic        req_stall_q;
  l1_mem_req_t req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stall_q <= 1'b0;
    end else begin
      req_stall_q <= l1_mem_req_valid_m && !mem_l1_req_ready_m;
    end
  end

  always_ff @(posedge clk) begin
    req_q <= l1_mem_req_m;
  end

  a_req_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_stall_q |-> l1_mem_req_valid_m)
  else $error("memory request valid dropped before ready");

  a_req_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_stall_q |-> (l1_mem_req_m == req_q))
  else $error("memory request changed before ready");

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) l1_mem_req_valid_m |-> !$isunknown(
      {l1_mem_req_m.write, l1_mem_req_m.line}
  ))
  else $error("memory request with X fields");

  // ==========================================================================
  // Counts and request order
  // ==========================================================================

  localparam int PTR_W = $clog2(MEM_DEPTH);

  // Requests in push order, compared with the port as they leave
  l1_mem_req_t [MEM_DEPTH-1:0] order_q;
  logic        [    PTR_W-1:0] order_head_q;
  logic        [    PTR_W-1:0] order_tail_q;
  logic        [    PTR_W-1:0] pointer_gap;
  logic                        order_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      if (req_push) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (req_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_push) begin
      order_q[order_tail_q] <= tag_mem_req_t2;
    end
  end

  assign pointer_gap = yws_l1_mem.u_req_fifo.write_ptr_q - yws_l1_mem.u_req_fifo.read_ptr_q;

  // Every request held sits in the FIFO at its place
  always_comb begin
    order_moved = 1'b0;
    for (int i = 0; i < MEM_DEPTH; i++) begin
      if (i < int'(entries_q)) begin
        order_moved |= yws_l1_mem.u_req_fifo.entry_q[yws_l1_mem.u_req_fifo.read_ptr_q + PTR_W'(i)]
            != order_q[order_head_q + PTR_W'(i)];
      end
    end
  end

  a_fv_mem_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(yws_l1_mem.u_req_fifo.count_q) == int'(entries_q))
  else $error("memory FIFO holds %0d requests, %0d pushed and not popped",
              yws_l1_mem.u_req_fifo.count_q, entries_q);

  a_fv_mem_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(slot_claimed_q) == (int'(entries_q) + int'(reserved_q)))
  else $error("slot count %0d with %0d entries and %0d reserved", slot_claimed_q, entries_q,
              reserved_q);

  a_fv_mem_slot_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(entries_q) + int'(reserved_q)) <= MEM_DEPTH)
  else $error("%0d slots claimed", int'(entries_q) + int'(reserved_q));

  a_fv_mem_writes_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(yws_l1_mem.writes_q) == int'(writes_q))
  else $error("write count %0d with %0d writes outstanding", yws_l1_mem.writes_q, writes_q);

  a_fv_mem_writes_max :
  assert property (@(posedge clk) disable iff (!rst_n) int'(writes_q) <= WRITES_MAX)
  else $error("%0d writes outstanding", writes_q);

  a_fv_mem_writes_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(writes_q) + int'(reserved_q)) <= WRITES_MAX)
  else $error("%0d writes outstanding and %0d slots reserved", writes_q, reserved_q);

  a_fv_mem_pointer_gap :
  assert property (@(posedge clk) disable iff (!rst_n) pointer_gap == PTR_W'(entries_q))
  else $error("memory FIFO pointers %0d apart with %0d entries", pointer_gap, entries_q);

  a_fv_mem_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) (entries_q != '0) == !req_empty)
  else $error("memory FIFO empty flag differs from the requests held");

  a_fv_mem_tracked_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !order_moved)
  else $error("memory FIFO entry differs from the request pushed there");

  a_fv_mem_order :
  assert property (@(posedge clk) disable iff (!rst_n) req_pop |-> (l1_mem_req_m == order_q[order_head_q]))
  else $error("memory request left out of push order");

  // ==========================================================================
  // Fill port
  // ==========================================================================

  logic     fill_stall_q;
  l1_fill_t fill_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_stall_q <= 1'b0;
    end else begin
      fill_stall_q <= mem_l1_fill_valid_m && !l1_mem_fill_ready_m;
    end
  end

  always_ff @(posedge clk) begin
    fill_port_q <= mem_l1_fill_m;
  end

  a_fill_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) fill_stall_q |-> mem_l1_fill_valid_m)
  else $error("fill dropped before ready");

  a_fill_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_stall_q |-> (mem_l1_fill_m == fill_port_q))
  else $error("fill changed before ready");

  // Reads sent and not yet filled, up to one per sector for each entry
  sector_mask_t [PRT_ENTRIES-1:0][SECTORS-1:0] read_open_q;
  sector_mask_t [PRT_ENTRIES-1:0]              read_sectors;
  logic                                        read_sent;
  logic                                        fill_taken;
  sector_mask_t                                fill_sectors;
  logic                                        fill_checked;
  logic         [SECTORS-1:0]                  fill_match;
  logic         [SECTORS-1:0]                  read_slot_free;
  logic         [SECTORS-1:0]                  read_slot;

  assign read_sent    = l1_mem_req_valid_m && mem_l1_req_ready_m && !l1_mem_req_m.write;
  assign fill_taken   = mem_l1_fill_valid_m && l1_mem_fill_ready_m;
  assign fill_sectors = mem_l1_fill_m.sectors;

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      read_sectors[e] = '0;
      for (int k = 0; k < SECTORS; k++) begin
        read_sectors[e] |= read_open_q[e][k];
      end
    end
    read_slot = '0;
    for (int k = SECTORS - 1; k >= 0; k--) begin
      fill_match[k]     = (read_open_q[mem_l1_fill_m.id][k] != '0) &&
          (read_open_q[mem_l1_fill_m.id][k] == fill_sectors);
      read_slot_free[k] = read_open_q[l1_mem_req_m.id][k] == '0;
      if (read_slot_free[k]) read_slot = SECTORS'(1) << k;
    end
  end

  // A fill for an entry with no read open, or with a sector outside the
  // open reads, is a logged protocol error, which the tests inject. Only
  // the other fills are held to the sectors of one read.
  assign fill_checked = fill_taken && (read_sectors[mem_l1_fill_m.id] != '0) &&
      ((fill_sectors & ~read_sectors[mem_l1_fill_m.id]) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= '0;
    end else begin
      for (int k = 0; k < SECTORS; k++) begin
        if (fill_checked && fill_match[k]) begin
          read_open_q[mem_l1_fill_m.id][k] <= '0;
        end
        if (read_sent && read_slot[k]) begin
          read_open_q[l1_mem_req_m.id][k] <= l1_mem_req_m.sectors;
        end
      end
    end
  end

  a_fill_whole_read :
  assert property (@(posedge clk) disable iff (!rst_n) fill_checked |-> (fill_match != '0))
  else $error("fill of entry %0d sectors %b is not one read", mem_l1_fill_m.id, fill_sectors);

  a_read_sectors_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_sent |-> (l1_mem_req_m.sectors != '0) &&
    ((l1_mem_req_m.sectors & read_sectors[l1_mem_req_m.id]) == '0))
  else $error("read of entry %0d sectors %b overlaps its open reads", l1_mem_req_m.id,
              l1_mem_req_m.sectors);

  // ==========================================================================
  // Fill buffer
  // ==========================================================================

  a_fill_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> !fill_full)
  else $error("fill buffer pushed while full");

  a_fill_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) co_mem_fill_take_c |-> mem_co_fill_valid_c)
  else $error("fill taken from an empty buffer");

  a_fill_valid_state :
  assert property (@(posedge clk) disable iff (!rst_n) mem_co_fill_valid_c == !fill_empty)
  else $error("fill valid differs from the buffer state");

  a_fill_ready_space :
  assert property (@(posedge clk) disable iff (!rst_n) l1_mem_fill_ready_m == !fill_full)
  else $error("fill ready differs from the buffer space");

  a_fill_push_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_push == (mem_l1_fill_valid_m && l1_mem_fill_ready_m))
  else $error("fill pushed without a handshake");

  // ==========================================================================
  // Write count
  // ==========================================================================

  a_writes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(writes_q) <= WRITES_MAX)
  else $error("%0d writes outstanding, beyond the count", writes_q);

  a_writes_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_co_writes_idle_c == ((writes_q == '0) && !write_push))
  else $error("writes idle is %b with %0d writes outstanding", mem_co_writes_idle_c, writes_q);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_mem_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) req_full);

  c_mem_req_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) l1_mem_req_valid_m && !mem_l1_req_ready_m);

  c_fill_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_full && mem_l1_fill_valid_m);

  c_fill_with_ack :
  cover property (@(posedge clk) disable iff (!rst_n) fill_push && mem_l1_ack_valid_m);

  c_write_limit :
  cover property (@(posedge clk) disable iff (!rst_n) int'(writes_q) > WRITES_LIMIT);

  c_ack_in_reset :
  cover property (@(posedge clk) !rst_n && mem_l1_ack_valid_m);

endmodule

bind yws_l1_mem yws_l1_mem_chk u_chk (.*);
