// ============================================================================
// yws_fv_l1_resp.sv : L1 response unit proof harness
// ============================================================================

module yws_fv_l1_resp
  import yws_l1_pkg::*;
#(
    localparam int HELD_W  = $clog2(ACCEPT_DEPTH + 1) + 1,
    localparam int RES_W   = $clog2(RECORDS + 1) + 1,
    localparam int QUEUE_W = $clog2(RECORDS + 1)
) (
    input logic clk,

    input logic       co_resp_record_take_c,
    input logic       co_resp_accept_take_c,
    input l1_wcmd_t   tag_resp_cmd_t2,
    input lane_data_t data_resp_lanes_d2,
    input logic       ws_l1_accept_ready_a,
    input logic       ws_l1_wb_ready_w,
    input logic       track_start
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

  logic       resp_co_record_ok_c;
  logic       resp_co_accept_ok_c;
  logic       l1_ws_accept_valid_a;
  l1_accept_t l1_ws_accept_a;
  logic       l1_ws_wb_valid_w;
  l1_wb_t     l1_ws_wb_w;

  yws_l1_resp dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .resp_co_record_ok_c  (resp_co_record_ok_c),
      .co_resp_record_take_c(co_resp_record_take_c),
      .resp_co_accept_ok_c  (resp_co_accept_ok_c),
      .co_resp_accept_take_c(co_resp_accept_take_c),
      .tag_resp_cmd_t2      (tag_resp_cmd_t2),
      .data_resp_lanes_d2   (data_resp_lanes_d2),
      .l1_ws_accept_valid_a (l1_ws_accept_valid_a),
      .ws_l1_accept_ready_a (ws_l1_accept_ready_a),
      .l1_ws_accept_a       (l1_ws_accept_a),
      .l1_ws_wb_valid_w     (l1_ws_wb_valid_w),
      .ws_l1_wb_ready_w     (ws_l1_wb_ready_w),
      .l1_ws_wb_w           (l1_ws_wb_w)
  );

  function automatic logic [RECORD_W-1:0] record_index(logic [RECORDS-1:0] onehot);
    logic [RECORD_W-1:0] index;
    index = '0;
    for (int r = 0; r < RECORDS; r++) begin
      if (onehot[r]) begin
        index = RECORD_W'(r);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Commands and requests
  // ==========================================================================

  l1_wcmd_t   cmd;
  logic       request;
  logic       replay;
  logic       request_first;
  logic       request_last;
  logic       record_consume;
  logic       in_request_q;
  warp_t      request_warp_q;
  tag_t       request_tag_q;
  dst_t       request_dst_q;
  logic       request_load_q;
  lane_mask_t reject_q;
  lane_mask_t reject_now;
  l1_accept_t accept_expected;

  assign cmd            = tag_resp_cmd_t2;
  assign request        = cmd.valid && !cmd.replay;
  assign replay         = cmd.valid && cmd.replay;
  assign request_first  = request && cmd.first;
  assign request_last   = request && cmd.last;
  assign record_consume = (request_first && cmd.load) || replay;
  assign reject_now     = (cmd.first ? '0 : reject_q) | cmd.reject;

  assign accept_expected.warp   = cmd.warp;
  assign accept_expected.tag    = cmd.tag;
  assign accept_expected.reject = reject_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_request_q <= 1'b0;
    end else if (request) begin
      in_request_q <= !cmd.last;
    end
    if (request_first) begin
      request_warp_q <= cmd.warp;
      request_tag_q  <= cmd.tag;
      request_dst_q  <= cmd.dst;
      request_load_q <= cmd.load;
    end
    if (request) begin
      reject_q <= reject_now;
    end
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================

  // Records reserved at C and not yet used by their command, and accept
  // slots taken at C whose request has not yet sent its first command
  logic [RES_W-1:0] record_reserved_q;
  logic [RES_W-1:0] accept_reserved_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_reserved_q <= '0;
      accept_reserved_q <= '0;
    end else begin
      record_reserved_q <= record_reserved_q + RES_W'(co_resp_record_take_c)
          - RES_W'(record_consume);
      accept_reserved_q <= accept_reserved_q + RES_W'(co_resp_accept_take_c)
          - RES_W'(request_first);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Reservations are taken only while available and every command that
  // needs one holds one. The accesses of a request arrive one after another
  // from its first to its last, with the request's warp, tag, destination
  // and kind.
  always_comb begin
    if (rst_n) begin
      assume (!co_resp_record_take_c || resp_co_record_ok_c);
      assume (!co_resp_accept_take_c || resp_co_accept_ok_c);
      assume (!record_consume || (record_reserved_q != '0));
      assume (!request_first || (accept_reserved_q != '0));
      if (request) begin
        assume (cmd.first == !in_request_q);
      end
      if (request && !cmd.first) begin
        assume ((cmd.warp == request_warp_q) && (cmd.tag == request_tag_q) &&
                (cmd.dst == request_dst_q) && (cmd.load == request_load_q));
      end
    end
  end

  // ==========================================================================
  // Accept FIFO
  // ==========================================================================

  logic                accept_push;
  logic                accept_pop;
  logic [HELD_W-1:0]   held_q;
  logic [HELD_W-1:0]   ahead_now;
  logic [RECORDS-1:0]  opened_lowest;
  logic [RECORD_W-1:0] request_record_q;

  assign accept_push = request_last;
  assign accept_pop  = l1_ws_accept_valid_a && ws_l1_accept_ready_a;
  assign ahead_now   = held_q - HELD_W'(accept_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(accept_push) - HELD_W'(accept_pop);
    end
  end

  // Record opened by the request in progress
  assign opened_lowest = dut.free_lowest_d1;

  always_ff @(posedge clk) begin
    if (request_first) begin
      request_record_q <= record_index(opened_lowest);
    end
  end

  // One request, picked freely, is followed to the accept port
  logic                track_push;
  logic                tracked_q;
  logic [HELD_W-1:0]   tracked_ahead_q;
  l1_accept_t          tracked_accept_q;
  logic                tracked_has_record_q;
  logic [RECORD_W-1:0] tracked_record_q;
  logic [RECORDS-1:0]  tracked_accept_now;

  assign track_push = accept_push && track_start && !tracked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q       <= 1'b0;
      tracked_ahead_q <= '0;
    end else if (track_push) begin
      tracked_q       <= 1'b1;
      tracked_ahead_q <= ahead_now;
    end else if (tracked_q && accept_pop) begin
      tracked_q       <= tracked_ahead_q != '0;
      tracked_ahead_q <= tracked_ahead_q - 1'b1;
    end
    if (track_push) begin
      tracked_accept_q     <= accept_expected;
      tracked_has_record_q <= cmd.load;
      tracked_record_q     <= cmd.first ? record_index(opened_lowest) : request_record_q;
    end
  end

  always_comb begin
    tracked_accept_now = '0;
    if (tracked_has_record_q) begin
      tracked_accept_now[tracked_record_q] = 1'b1;
    end
  end

  // ==========================================================================
  // Watched record
  // ==========================================================================

  // Free initial value, held
  logic [RECORD_W-1:0] watch;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  logic              watch_open;
  logic              watch_open_request;
  logic              watch_release;
  logic              watch_empty;
  logic              watch_free;
  logic              watch_pop;
  logic              watch_owner_last;
  logic              watch_accept_pop;
  logic              watch_done;
  logic              watch_accepted;
  logic              watch_valid_q;
  logic              watch_owned_q;
  logic              watch_last_d2_q;
  logic              watch_done_q;
  logic              watch_waiting_q;
  logic [HELD_W-1:0] watch_ahead_q;
  logic              watch_accepted_q;
  logic              watch_released_q;
  logic              watch_queued_q;
  warp_t             watch_warp_q;
  tag_t              watch_tag_q;
  dst_t              watch_dst_q;

  assign watch_open    = dut.open_d1[watch];
  assign watch_release = dut.release_accept_d2[watch] || dut.release_data_d2[watch];
  assign watch_empty   = dut.empty_after_d2[watch];
  assign watch_free    = dut.free_x[watch];
  assign watch_pop     = l1_ws_wb_valid_w && ws_l1_wb_ready_w && (dut.queue_head == watch);

  // The request that opened the record pushes its accept with its last
  // command, and that accept leaves after those ahead of it
  assign watch_open_request = watch_open && !replay;
  assign watch_owner_last   = request_last && (watch_owned_q || watch_open_request);
  assign watch_accept_pop   = watch_waiting_q && accept_pop && (watch_ahead_q == '0);

  // Data is in from D2 of the last command, acceptance from the accept pop
  assign watch_done     = watch_done_q || watch_last_d2_q;
  assign watch_accepted = watch_accepted_q || watch_accept_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_valid_q    <= 1'b0;
      watch_owned_q    <= 1'b0;
      watch_last_d2_q  <= 1'b0;
      watch_done_q     <= 1'b0;
      watch_waiting_q  <= 1'b0;
      watch_ahead_q    <= '0;
      watch_accepted_q <= 1'b0;
      watch_released_q <= 1'b0;
      watch_queued_q   <= 1'b0;
    end else begin
      watch_last_d2_q <= (watch_open && replay) || watch_owner_last;
      if (watch_open) begin
        watch_valid_q    <= 1'b1;
        watch_owned_q    <= !replay && !cmd.last;
        watch_done_q     <= 1'b0;
        watch_accepted_q <= replay;
        watch_released_q <= 1'b0;
        watch_queued_q   <= 1'b0;
      end else begin
        if (watch_owner_last) begin
          watch_owned_q <= 1'b0;
        end
        if (watch_last_d2_q) begin
          watch_done_q <= 1'b1;
        end
        if (watch_accept_pop) begin
          watch_accepted_q <= 1'b1;
        end
        if (watch_release) begin
          watch_released_q <= 1'b1;
          watch_queued_q   <= !watch_empty;
        end
        if (watch_free) begin
          watch_valid_q  <= 1'b0;
          watch_queued_q <= 1'b0;
        end
      end
      if (watch_owner_last) begin
        watch_waiting_q <= 1'b1;
        watch_ahead_q   <= ahead_now;
      end else if (watch_waiting_q && accept_pop) begin
        watch_waiting_q <= watch_ahead_q != '0;
        watch_ahead_q   <= watch_ahead_q - 1'b1;
      end
    end
    if (watch_open) begin
      watch_warp_q <= cmd.warp;
      watch_tag_q  <= cmd.tag;
      watch_dst_q  <= cmd.dst;
    end
  end

  // Records in use and copies of the watched record in the release queue
  int records_valid;
  int watch_copies;

  always_comb begin
    records_valid = 0;
    for (int r = 0; r < RECORDS; r++) begin
      records_valid += int'(dut.record_valid_q[r]);
    end
    watch_copies = 0;
    for (int i = 0; i < RECORDS; i++) begin
      if ((i < int'(dut.queue_count_q)) &&
          (dut.queue_q[RECORD_W'(dut.queue_read_q + RECORD_W'(i))] == watch)) begin
        watch_copies++;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // ==========================================================================
  // Unit state the induction needs
  // ==========================================================================

  localparam int ACCEPT_PTR_W = $clog2(ACCEPT_DEPTH);

  typedef struct packed {
    logic                has_record;
    logic [RECORD_W-1:0] record;
    l1_accept_t          accept;
  } accept_entry_t;

  accept_entry_t [ACCEPT_DEPTH-1:0] accept_entry;
  logic [ACCEPT_PTR_W-1:0]          accept_gap;
  logic [ACCEPT_PTR_W-1:0]          tracked_slot;
  logic [ACCEPT_PTR_W-1:0]          watch_slot;
  logic                             tracked_moved;
  logic                             watch_named_wrong;
  logic [RECORD_W-1:0]              queue_gap;
  logic                             pending_watch;

  assign accept_entry = dut.u_accept_fifo.entry_q;
  assign accept_gap   = dut.u_accept_fifo.write_ptr_q - dut.u_accept_fifo.read_ptr_q;
  assign tracked_slot = dut.u_accept_fifo.read_ptr_q + ACCEPT_PTR_W'(tracked_ahead_q);
  assign watch_slot   = dut.u_accept_fifo.read_ptr_q + ACCEPT_PTR_W'(watch_ahead_q);
  assign queue_gap    = dut.queue_write_q - dut.queue_read_q;
  assign pending_watch = dut.pending_valid_q && dut.pending_target_q[watch];

  // State of every record. A record is in the release queue once it holds
  // its data and its accept has left, and only then. Before its accept a
  // request record belongs to the request in progress or is named by
  // exactly one accept.
  logic queue_wrong;
  logic state_wrong;

  always_comb begin
    queue_wrong = 1'b0;
    state_wrong = 1'b0;
    for (int r = 0; r < RECORDS; r++) begin
      int   copies;
      int   named;
      logic valid;
      logic accepted;
      logic complete;
      logic current;
      logic pending;
      logic pending_complete;

      copies = 0;
      for (int i = 0; i < RECORDS; i++) begin
        if ((i < int'(dut.queue_count_q)) &&
            (dut.queue_q[RECORD_W'(dut.queue_read_q + RECORD_W'(i))] == RECORD_W'(r))) begin
          copies++;
        end
      end
      named = 0;
      for (int i = 0; i < ACCEPT_DEPTH; i++) begin
        if ((i < int'(held_q)) &&
            accept_entry[ACCEPT_PTR_W'(dut.u_accept_fifo.read_ptr_q + ACCEPT_PTR_W'(i))].has_record &&
            (accept_entry[ACCEPT_PTR_W'(dut.u_accept_fifo.read_ptr_q + ACCEPT_PTR_W'(i))].record ==
             RECORD_W'(r))) begin
          named++;
        end
      end

      valid            = dut.record_valid_q[r];
      accepted         = dut.record_accepted_q[r];
      complete         = dut.record_complete_q[r];
      current          = in_request_q && request_load_q && (request_record_q == RECORD_W'(r));
      pending          = dut.pending_valid_q && dut.pending_target_q[r];
      pending_complete = pending && dut.pending_complete_q;

      queue_wrong |= copies != int'(valid && accepted && complete);
      if (!valid) begin
        state_wrong |= (named != 0) || current || pending;
      end else if (!accepted) begin
        state_wrong |= named != (current ? 0 : 1);
      end else begin
        state_wrong |= (named != 0) || current;
      end
      if (current) begin
        state_wrong |= complete || pending_complete;
      end
      if (named != 0) begin
        state_wrong |= !(complete || pending_complete);
      end
      if (pending_complete) begin
        state_wrong |= complete;
      end
      if (pending && accepted) begin
        state_wrong |= !pending_complete;
      end
    end
  end

  // The tracked accept sits in its slot, and the watched record is named
  // by its own accept and by no other
  always_comb begin
    tracked_moved     = 1'b0;
    watch_named_wrong = 1'b0;
    for (int i = 0; i < ACCEPT_DEPTH; i++) begin
      if (tracked_q && (tracked_slot == ACCEPT_PTR_W'(i))) begin
        tracked_moved |= (accept_entry[i].accept != tracked_accept_q) ||
            (accept_entry[i].has_record != tracked_has_record_q) ||
            (tracked_has_record_q && (accept_entry[i].record != tracked_record_q));
      end
      if (ACCEPT_PTR_W'(i - int'(dut.u_accept_fifo.read_ptr_q)) < ACCEPT_PTR_W'(held_q) ||
          (int'(held_q) == ACCEPT_DEPTH)) begin
        watch_named_wrong |= (accept_entry[i].has_record && (accept_entry[i].record == watch)) !=
            (watch_waiting_q && (watch_slot == ACCEPT_PTR_W'(i)));
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // Accept order
      a_fv_resp_accept_count :
      assert ((HELD_W'(dut.u_accept_fifo.count_q) == held_q) &&
              (int'(dut.accept_claimed_q) ==
               int'(accept_reserved_q) + int'(in_request_q) + int'(held_q)) &&
              (int'(dut.accept_claimed_q) <= ACCEPT_DEPTH));
      if (tracked_q) begin
        a_fv_resp_tracked_held : assert (tracked_ahead_q < held_q);
      end
      if (tracked_q && (tracked_ahead_q == '0) && accept_pop) begin
        a_fv_resp_accept_order :
        assert ((l1_ws_accept_a == tracked_accept_q) && (dut.accept_now == tracked_accept_now));
      end

      // Record life
      a_fv_resp_record_count :
      assert ((RES_W'(dut.record_reserved_q) == record_reserved_q) &&
              (int'(dut.record_reserved_q) + records_valid <= RECORDS));
      a_fv_resp_record_open : assert (!watch_open || !watch_valid_q);
      a_fv_resp_record_valid : assert (dut.record_valid_q[watch] == watch_valid_q);
      a_fv_resp_accept_record : assert (dut.accept_now[watch] == watch_accept_pop);
      a_fv_resp_complete_once :
      assert (watch_release ==
              (watch_valid_q && !watch_released_q && watch_done && watch_accepted));
      a_fv_resp_free_once :
      assert (watch_free == ((watch_release && watch_empty) || (watch_pop && watch_queued_q)));
      a_fv_resp_queue_once : assert (watch_copies == int'(watch_queued_q));
      a_fv_resp_queue_count : assert (int'(dut.queue_count_q) <= RECORDS);
      if (watch_pop) begin
        a_fv_resp_wb_record :
        assert (watch_queued_q && (l1_ws_wb_w.warp == watch_warp_q) &&
                (l1_ws_wb_w.tag == watch_tag_q) && (l1_ws_wb_w.dst == watch_dst_q));
      end

      // Helpers for the induction
      a_fv_resp_accept_gap : assert (accept_gap == ACCEPT_PTR_W'(held_q));
      a_fv_resp_tracked_entry : assert (!tracked_moved);
      a_fv_resp_watch_named : assert (!watch_named_wrong);
      a_fv_resp_queue_gap : assert (queue_gap == RECORD_W'(dut.queue_count_q));
      a_fv_resp_queue_records : assert (!queue_wrong);
      a_fv_resp_record_state : assert (!state_wrong);
      if (in_request_q) begin
        a_fv_resp_request_reject : assert (dut.reject_q == reject_q);
      end
      if (in_request_q && request_load_q) begin
        a_fv_resp_request_record :
        assert ((dut.current_record_q == (RECORDS'(1) << request_record_q)) &&
                ((request_record_q == watch) == watch_owned_q));
      end
      if (watch_owned_q) begin
        a_fv_resp_watch_owned :
        assert (in_request_q && request_load_q && !watch_accepted_q && !watch_done_q &&
                !watch_last_d2_q && !watch_waiting_q);
      end
      if (watch_waiting_q) begin
        a_fv_resp_watch_waiting :
        assert ((watch_ahead_q < held_q) && !watch_accepted_q && (watch_done_q || watch_last_d2_q));
      end
      if (watch_valid_q) begin
        a_fv_resp_watch_flags :
        assert ((dut.record_accepted_q[watch] == watch_accepted_q) &&
                (dut.record_header_q[watch].warp == watch_warp_q) &&
                (dut.record_header_q[watch].tag == watch_tag_q) &&
                (dut.record_header_q[watch].dst == watch_dst_q) &&
                (dut.record_complete_q[watch] == watch_done_q) &&
                (watch_owned_q || watch_waiting_q || watch_accepted_q) &&
                (watch_released_q == watch_queued_q) &&
                (!watch_released_q || (watch_done_q && watch_accepted_q)));
      end else begin
        a_fv_resp_watch_free :
        assert (!watch_owned_q && !watch_waiting_q && !watch_last_d2_q && !watch_queued_q);
      end
      a_fv_resp_watch_pending :
      assert ((watch_last_d2_q == (pending_watch && dut.pending_complete_q)) &&
              (!pending_watch || (watch_valid_q && (!watch_accepted_q || watch_last_d2_q))));
    end
  end

endmodule
