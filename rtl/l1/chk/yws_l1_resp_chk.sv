// ============================================================================
// yws_l1_resp_chk.sv : accept, record and writeback checks
// ============================================================================

module yws_l1_resp_chk
  import yws_l1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit ports
    input logic       resp_co_record_ok_c,
    input logic       co_resp_record_take_c,
    input logic       resp_co_accept_ok_c,
    input logic       co_resp_accept_take_c,
    input logic       l1_ws_accept_valid_a,
    input logic       ws_l1_accept_ready_a,
    input l1_accept_t l1_ws_accept_a,
    input logic       l1_ws_wb_valid_w,
    input logic       ws_l1_wb_ready_w,
    input l1_wb_t     l1_ws_wb_w,

    // Internal state
    input logic                      open_request_d1,
    input logic                      replay_d1,
    input logic                      open_record_d1,
    input logic                      free_any_d1,
    input logic                      accept_push_d1,
    input logic                      accept_full,
    input logic       [ RECORDS-1:0] replay_match_d1,
    input logic       [ RECORDS-1:0] target_d1,
    input logic                      target_valid_d1,
    input logic       [ RECORDS-1:0] record_valid_q,
    input logic       [ RECORDS-1:0] record_accepted_q,
    input lane_mask_t [ RECORDS-1:0] record_lanes_q,
    input logic       [ RECORDS-1:0] pending_d2,
    input lane_mask_t                pending_lanes_q,
    input lane_mask_t                pending_zero_q,
    input logic       [ RECORDS-1:0] release_accept_d2,
    input logic       [ RECORDS-1:0] release_data_d2,
    input logic       [RECORD_W-1:0] queue_head,
    input l1_wcmd_t                  tag_resp_cmd_t2,
    input logic       [ RECORDS-1:0] open_d1,
    input logic       [ RECORDS-1:0] free_lowest_d1,
    input logic       [ RECORDS-1:0] accept_now,
    input logic       [ RECORDS-1:0] empty_after_d2,
    input logic       [ RECORDS-1:0] free_x
);

  localparam int COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Reservations
  // ==========================================================================

  // Reference counts kept from the takes and the commands
  count_t record_reserved_q;
  count_t accept_claimed_q;
  logic   accept_pop;

  assign accept_pop = l1_ws_accept_valid_a && ws_l1_accept_ready_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_reserved_q <= '0;
      accept_claimed_q  <= '0;
    end else begin
      record_reserved_q <= record_reserved_q + count_t'(co_resp_record_take_c)
          - count_t'(open_request_d1 || replay_d1);
      accept_claimed_q <= accept_claimed_q + count_t'(co_resp_accept_take_c) - count_t'(accept_pop);
    end
  end

  a_record_take_ok :
  assert property (@(posedge clk) disable iff (!rst_n) co_resp_record_take_c |-> resp_co_record_ok_c)
  else $error("record taken while none is free");

  a_accept_take_ok :
  assert property (@(posedge clk) disable iff (!rst_n) co_resp_accept_take_c |-> resp_co_accept_ok_c)
  else $error("accept slot taken while none is free");

  a_record_consume_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (open_request_d1 || replay_d1) |-> (record_reserved_q != '0))
  else $error("record command without a reservation");

  a_records_not_over_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (int'(record_reserved_q) + $countones(
      record_valid_q
  )) <= RECORDS)
  else $error("%0d records reserved and %0d in use", record_reserved_q, $countones(record_valid_q));

  a_record_ok_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_co_record_ok_c == ((int'(record_reserved_q) + $countones(
      record_valid_q
  )) < RECORDS))
  else
    $error(
        "record ok is %b with %0d reserved and %0d in use",
        resp_co_record_ok_c,
        record_reserved_q,
        $countones(
            record_valid_q
        )
    );

  a_accept_not_over_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) int'(accept_claimed_q) <= ACCEPT_DEPTH)
  else $error("%0d accept slots claimed", accept_claimed_q);

  a_accept_ok_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_co_accept_ok_c == (int'(accept_claimed_q) < ACCEPT_DEPTH))
  else $error("accept ok is %b with %0d slots claimed", resp_co_accept_ok_c, accept_claimed_q);

  a_accept_push_space :
  assert property (@(posedge clk) disable iff (!rst_n) accept_push_d1 |-> !accept_full || accept_pop)
  else $error("accept FIFO pushed while full");

  // ==========================================================================
  // Records
  // ==========================================================================

  a_open_finds_free :
  assert property (@(posedge clk) disable iff (!rst_n) open_record_d1 |-> free_any_d1)
  else $error("record opened with none free");

  a_replay_match_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(replay_match_d1))
  else $error("replay matches records %b", replay_match_d1);

  a_target_single :
  assert property (@(posedge clk) disable iff (!rst_n) target_valid_d1 |-> $onehot(target_d1))
  else $error("command targets records %b", target_d1);

  a_target_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (target_valid_d1 && !open_record_d1) |-> ((target_d1 & ~record_valid_q) == '0))
  else $error("command gathers into a free record");

  a_pending_open :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_d2 & ~record_valid_q) == '0)
  else $error("data gathers into a free record");

  a_zero_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pending_d2 != '0) |-> ((pending_lanes_q & pending_zero_q) == '0))
  else $error("lanes %h both read and zero", pending_lanes_q & pending_zero_q);

  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    a_lanes_written_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      pending_d2[r] |-> ((record_lanes_q[r] & (pending_lanes_q | pending_zero_q)) == '0))
    else
      $error(
          "record %0d lanes %h written twice",
          r,
          record_lanes_q[r] & (pending_lanes_q | pending_zero_q)
      );
  end

  a_release_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      release_accept_d2
  ) && $onehot0(
      release_data_d2
  ) && ((release_accept_d2 & release_data_d2) == '0))
  else $error("releases %b and %b in one cycle", release_accept_d2, release_data_d2);

  // ==========================================================================
  // Requests
  // ==========================================================================

  localparam int ACCEPT_PTR_W = $clog2(ACCEPT_DEPTH);

  function automatic record_t record_index(logic [RECORDS-1:0] onehot);
    record_t index;
    index = '0;
    for (int r = 0; r < RECORDS; r++) begin
      if (onehot[r]) begin
        index = record_t'(r);
      end
    end
    return index;
  endfunction

  // Lane masks of the command are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  l1_wcmd_t   cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       request;
  logic       replay;
  logic       request_first;
  logic       request_last;
  logic       in_request_q;
  warp_t      request_warp_q;
  tag_t       request_tag_q;
  dst_t       request_dst_q;
  logic       request_load_q;
  record_t    request_record_q;
  lane_mask_t reject_q;
  lane_mask_t reject_now;
  count_t     accept_reserved_q;

  assign cmd           = tag_resp_cmd_t2;
  assign request       = cmd.valid && !cmd.replay;
  assign replay        = cmd.valid && cmd.replay;
  assign request_first = request && cmd.first;
  assign request_last  = request && cmd.last;
  assign reject_now    = (cmd.first ? '0 : reject_q) | cmd.reject;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_request_q      <= 1'b0;
      accept_reserved_q <= '0;
    end else begin
      if (request) begin
        in_request_q <= !cmd.last;
      end
      accept_reserved_q <= accept_reserved_q + count_t'(co_resp_accept_take_c)
          - count_t'(request_first);
    end
  end

  always_ff @(posedge clk) begin
    if (request_first) begin
      request_warp_q   <= cmd.warp;
      request_tag_q    <= cmd.tag;
      request_dst_q    <= cmd.dst;
      request_load_q   <= cmd.load;
      request_record_q <= record_index(free_lowest_d1);
    end
    if (request) begin
      reject_q <= reject_now;
    end
  end

  a_request_framing :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> (cmd.first == !in_request_q))
  else $error("request command with first %b inside a request %b", cmd.first, in_request_q);

  a_request_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    (request && !cmd.first) |-> ((cmd.warp == request_warp_q) && (cmd.tag == request_tag_q) &&
                                 (cmd.dst == request_dst_q) && (cmd.load == request_load_q)))
  else $error("access of warp %0d tag %0d differs from its request's first", cmd.warp, cmd.tag);

  a_accept_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) request_first |-> (accept_reserved_q != '0))
  else $error("request without an accept slot");

  // ==========================================================================
  // Accept order
  // ==========================================================================

  typedef struct packed {
    l1_accept_t accept;
    logic       has_record;
    record_t    record;
  } expected_accept_t;

  // Accepts expected in request order
  expected_accept_t [ACCEPT_DEPTH-1:0] expected_q;
  logic [ACCEPT_PTR_W-1:0]             expected_head_q;
  logic [ACCEPT_PTR_W-1:0]             expected_tail_q;
  count_t                              held_q;
  expected_accept_t                    expected_push;
  expected_accept_t                    expected_head;
  logic [RECORDS-1:0]                  accept_record;

  always_comb begin
    expected_push.accept.warp   = cmd.warp;
    expected_push.accept.tag    = cmd.tag;
    expected_push.accept.reject = reject_now;
    expected_push.has_record    = cmd.load;
    expected_push.record        = cmd.first ? record_index(free_lowest_d1) : request_record_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_head_q <= '0;
      expected_tail_q <= '0;
      held_q          <= '0;
    end else begin
      if (request_last) begin
        expected_tail_q <= expected_tail_q + 1'b1;
      end
      if (accept_pop) begin
        expected_head_q <= expected_head_q + 1'b1;
      end
      held_q <= held_q + count_t'(request_last) - count_t'(accept_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (request_last) begin
      expected_q[expected_tail_q] <= expected_push;
    end
  end

  assign expected_head = expected_q[expected_head_q];

  always_comb begin
    accept_record = '0;
    if (accept_pop && expected_head.has_record) begin
      accept_record[expected_head.record] = 1'b1;
    end
  end

  a_fv_resp_accept_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(yws_l1_resp.u_accept_fifo.count_q) == int'(held_q)) &&
    (int'(yws_l1_resp.accept_claimed_q) ==
     int'(accept_reserved_q) + int'(in_request_q) + int'(held_q)) &&
    (int'(yws_l1_resp.accept_claimed_q) <= ACCEPT_DEPTH))
  else $error("accept FIFO holds %0d and claims %0d, expected %0d held",
              yws_l1_resp.u_accept_fifo.count_q, yws_l1_resp.accept_claimed_q, held_q);

  a_fv_resp_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q != '0) == l1_ws_accept_valid_a)
  else $error("accept valid is %b with %0d responses held", l1_ws_accept_valid_a, held_q);

  a_fv_resp_accept_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_pop |-> ((l1_ws_accept_a == expected_head.accept) && (accept_now == accept_record)))
  else $error("accept for warp %0d tag %0d out of request order", l1_ws_accept_a.warp,
              l1_ws_accept_a.tag);

  a_fv_resp_accept_record :
  assert property (@(posedge clk) disable iff (!rst_n) accept_now == accept_record)
  else $error("accept closes records %b, its request opened %b", accept_now, accept_record);

  // Every accept held sits in the FIFO at its place
  typedef struct packed {
    logic       has_record;
    record_t    record;
    l1_accept_t accept;
  } accept_entry_t;

  accept_entry_t [ACCEPT_DEPTH-1:0] accept_entry;
  logic [ACCEPT_PTR_W-1:0]          accept_gap;
  logic                             accept_moved;
  int                               named[RECORDS];

  assign accept_entry = yws_l1_resp.u_accept_fifo.entry_q;
  assign accept_gap = yws_l1_resp.u_accept_fifo.write_ptr_q - yws_l1_resp.u_accept_fifo.read_ptr_q;

  always_comb begin
    accept_moved = 1'b0;
    for (int r = 0; r < RECORDS; r++) begin
      named[r] = 0;
    end
    for (int i = 0; i < ACCEPT_DEPTH; i++) begin
      accept_entry_t    entry;
      expected_accept_t expected;
      entry = accept_entry[ACCEPT_PTR_W'(yws_l1_resp.u_accept_fifo.read_ptr_q + ACCEPT_PTR_W'(i))];
      expected = expected_q[expected_head_q+ACCEPT_PTR_W'(i)];
      if (i < int'(held_q)) begin
        accept_moved |= (entry.accept != expected.accept) ||
            (entry.has_record != expected.has_record) ||
            (expected.has_record && (entry.record != expected.record));
        if (entry.has_record) begin
          named[entry.record]++;
        end
      end
    end
  end

  a_fv_resp_accept_gap :
  assert property (@(posedge clk) disable iff (!rst_n) accept_gap == ACCEPT_PTR_W'(held_q))
  else $error("accept FIFO pointers %0d apart with %0d held", accept_gap, held_q);

  a_fv_resp_tracked_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !accept_moved)
  else $error("accept FIFO entry differs from the accept pushed there");

  // ==========================================================================
  // Record life
  // ==========================================================================

  // Each record from its opening command to its free, kept from the
  // commands and the accept order
  logic [RECORDS-1:0] model_valid_q;
  logic [RECORDS-1:0] model_owned_q;
  logic [RECORDS-1:0] model_last_d2_q;
  logic [RECORDS-1:0] model_done_q;
  logic [RECORDS-1:0] model_accepted_q;
  logic [RECORDS-1:0] model_released_q;
  logic [RECORDS-1:0] model_queued_q;
  warp_t [RECORDS-1:0] model_warp_q;
  tag_t  [RECORDS-1:0] model_tag_q;
  dst_t  [RECORDS-1:0] model_dst_q;
  logic [RECORDS-1:0] release_d2;
  logic [RECORDS-1:0] owner_last;
  logic [RECORDS-1:0] popped;
  logic               wb_pop;
  int                 copies[RECORDS];

  assign release_d2 = release_accept_d2 | release_data_d2;
  assign wb_pop     = l1_ws_wb_valid_w && ws_l1_wb_ready_w;
  assign popped     = wb_pop ? (RECORDS'(1) << queue_head) : '0;

  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      owner_last[r] = request_last && (model_owned_q[r] || (open_d1[r] && !replay));
      copies[r] = 0;
      for (int i = 0; i < RECORDS; i++) begin
        if ((i < int'(yws_l1_resp.queue_count_q)) &&
            (yws_l1_resp.queue_q[record_t'(yws_l1_resp.queue_read_q + record_t'(i))] == record_t'(r))) begin
          copies[r]++;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q    <= '0;
      model_owned_q    <= '0;
      model_last_d2_q  <= '0;
      model_done_q     <= '0;
      model_accepted_q <= '0;
      model_released_q <= '0;
      model_queued_q   <= '0;
    end else begin
      for (int r = 0; r < RECORDS; r++) begin
        model_last_d2_q[r] <= (open_d1[r] && replay) || owner_last[r];
        if (open_d1[r]) begin
          model_valid_q[r]    <= 1'b1;
          model_owned_q[r]    <= !replay && !cmd.last;
          model_done_q[r]     <= 1'b0;
          model_accepted_q[r] <= replay;
          model_released_q[r] <= 1'b0;
          model_queued_q[r]   <= 1'b0;
        end else begin
          if (owner_last[r]) begin
            model_owned_q[r] <= 1'b0;
          end
          if (model_last_d2_q[r]) begin
            model_done_q[r] <= 1'b1;
          end
          if (accept_record[r]) begin
            model_accepted_q[r] <= 1'b1;
          end
          if (release_d2[r]) begin
            model_released_q[r] <= 1'b1;
            model_queued_q[r]   <= !empty_after_d2[r];
          end
          if (free_x[r]) begin
            model_valid_q[r]  <= 1'b0;
            model_queued_q[r] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < RECORDS; r++) begin
      if (open_d1[r]) begin
        model_warp_q[r] <= cmd.warp;
        model_tag_q[r]  <= cmd.tag;
        model_dst_q[r]  <= cmd.dst;
      end
    end
  end

  a_fv_resp_record_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(yws_l1_resp.record_reserved_q) == int'(record_reserved_q)) &&
    ((int'(record_reserved_q) + $countones(record_valid_q)) <= RECORDS))
  else $error("record reservations %0d, expected %0d", yws_l1_resp.record_reserved_q,
              record_reserved_q);

  a_fv_resp_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(yws_l1_resp.queue_count_q) <= RECORDS)
  else $error("release queue holds %0d records", yws_l1_resp.queue_count_q);

  a_fv_resp_wb_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_pop |-> (model_queued_q[queue_head] && (l1_ws_wb_w.warp == model_warp_q[queue_head]) &&
                (l1_ws_wb_w.tag == model_tag_q[queue_head]) &&
                (l1_ws_wb_w.dst == model_dst_q[queue_head])))
  else $error("writeback of record %0d, not released or with another header", queue_head);

  logic [RECORD_W-1:0] queue_gap;

  assign queue_gap = yws_l1_resp.queue_write_q - yws_l1_resp.queue_read_q;

  a_fv_resp_queue_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_gap == record_t'(yws_l1_resp.queue_count_q))
  else $error("release queue pointers %0d apart with %0d records", queue_gap,
              yws_l1_resp.queue_count_q);

  a_fv_resp_request_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_request_q |-> (yws_l1_resp.reject_q == reject_q))
  else $error("reject mask %h of the request in progress, expected %h", yws_l1_resp.reject_q,
              reject_q);

  a_fv_resp_request_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_request_q && request_load_q) |->
      ((yws_l1_resp.current_record_q == (RECORDS'(1) << request_record_q)) &&
       (model_owned_q == (RECORDS'(1) << request_record_q))))
  else $error("load in progress on record %b, opened %0d", yws_l1_resp.current_record_q,
              request_record_q);

  for (genvar r = 0; r < RECORDS; r++) begin : g_life
    a_fv_resp_record_open :
    assert property (@(posedge clk) disable iff (!rst_n) !(open_d1[r] && model_valid_q[r]))
    else $error("record %0d opened while in use", r);

    a_fv_resp_record_valid :
    assert property (@(posedge clk) disable iff (!rst_n) record_valid_q[r] == model_valid_q[r])
    else $error("record %0d valid is %b, its life says %b", r, record_valid_q[r], model_valid_q[r]);

    a_fv_resp_complete_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_d2[r] == (model_valid_q[r] && !model_released_q[r] &&
                        (model_done_q[r] || model_last_d2_q[r]) &&
                        (model_accepted_q[r] || accept_record[r])))
    else $error("record %0d release is %b against its data and accept", r, release_d2[r]);

    a_fv_resp_free_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_x[r] == ((release_d2[r] && empty_after_d2[r]) || (popped[r] && model_queued_q[r])))
    else $error("record %0d free is %b against its release and writeback", r, free_x[r]);

    a_fv_resp_queue_once :
    assert property (@(posedge clk) disable iff (!rst_n) copies[r] == int'(model_queued_q[r]))
    else $error("record %0d queued %0d times", r, copies[r]);

    // Record state in the unit's own terms
    logic current;
    logic pending_complete;

    assign current = in_request_q && request_load_q && (request_record_q == record_t'(r));
    assign pending_complete = pending_d2[r] && yws_l1_resp.pending_complete_q;

    a_fv_resp_queue_records :
    assert property (@(posedge clk) disable iff (!rst_n)
      copies[r] == int'(record_valid_q[r] && record_accepted_q[r] &&
                        yws_l1_resp.record_complete_q[r]))
    else $error("record %0d queued %0d times against its state", r, copies[r]);

    a_fv_resp_record_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!record_valid_q[r] ? ((named[r] == 0) && !current && !pending_d2[r]) :
       !record_accepted_q[r] ? (named[r] == (current ? 0 : 1)) :
       ((named[r] == 0) && !current)) &&
      (!current || !(yws_l1_resp.record_complete_q[r] || pending_complete)) &&
      ((named[r] == 0) || yws_l1_resp.record_complete_q[r] || pending_complete) &&
      (!pending_complete || !yws_l1_resp.record_complete_q[r]) &&
      (!(pending_d2[r] && record_accepted_q[r]) || pending_complete))
    else $error("record %0d state inconsistent, named by %0d accepts", r, named[r]);

    a_fv_resp_watch_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      model_owned_q[r] |-> (in_request_q && request_load_q && !model_accepted_q[r] &&
                            !model_done_q[r] && !model_last_d2_q[r] && (named[r] == 0)))
    else $error("record %0d of the load in progress has moved on", r);

    a_fv_resp_watch_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
      (named[r] != 0) |-> (!model_accepted_q[r] && (model_done_q[r] || model_last_d2_q[r])))
    else $error("record %0d named by an accept while accepted or without its data", r);

    a_fv_resp_watch_named :
    assert property (@(posedge clk) disable iff (!rst_n)
      named[r] == int'(model_valid_q[r] && !model_accepted_q[r] && !model_owned_q[r]))
    else $error("record %0d named by %0d accepts", r, named[r]);

    a_fv_resp_watch_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      model_valid_q[r] |->
        ((record_accepted_q[r] == model_accepted_q[r]) &&
         (yws_l1_resp.record_complete_q[r] == model_done_q[r]) &&
         (yws_l1_resp.record_header_q[r].warp == model_warp_q[r]) &&
         (yws_l1_resp.record_header_q[r].tag == model_tag_q[r]) &&
         (yws_l1_resp.record_header_q[r].dst == model_dst_q[r]) &&
         (model_released_q[r] == model_queued_q[r]) &&
         (!model_released_q[r] || (model_done_q[r] && model_accepted_q[r]))))
    else $error("record %0d flags differ from its life", r);

    a_fv_resp_watch_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      !model_valid_q[r] |-> (!model_owned_q[r] && (named[r] == 0) && !model_last_d2_q[r] &&
                             !model_queued_q[r]))
    else $error("free record %0d still in use", r);

    a_fv_resp_watch_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      (model_last_d2_q[r] == pending_complete) &&
      (!pending_d2[r] || (model_valid_q[r] && (!model_accepted_q[r] || model_last_d2_q[r]))))
    else $error("record %0d data in D2 differs from its life", r);
  end

  // ==========================================================================
  // Accept port
  // ==========================================================================

  logic       accept_stall_q;
  l1_accept_t accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_stall_q <= 1'b0;
    end else begin
      accept_stall_q <= l1_ws_accept_valid_a && !ws_l1_accept_ready_a;
    end
  end

  always_ff @(posedge clk) begin
    accept_q <= l1_ws_accept_a;
  end

  a_accept_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) accept_stall_q |-> l1_ws_accept_valid_a)
  else $error("accept valid dropped before ready");

  a_accept_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_stall_q |-> (l1_ws_accept_a == accept_q))
  else $error("accept changed before ready");

  // ==========================================================================
  // Writeback port
  // ==========================================================================

  logic   wb_stall_q;
  l1_wb_t wb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_stall_q <= 1'b0;
    end else begin
      wb_stall_q <= l1_ws_wb_valid_w && !ws_l1_wb_ready_w;
    end
  end

  always_ff @(posedge clk) begin
    wb_q <= l1_ws_wb_w;
  end

  a_wb_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) wb_stall_q |-> l1_ws_wb_valid_w)
  else $error("writeback valid dropped before ready");

  a_wb_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) wb_stall_q |-> (l1_ws_wb_w == wb_q))
  else $error("writeback changed before ready");

  a_wb_mask_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) l1_ws_wb_valid_w |-> (l1_ws_wb_w.mask != '0))
  else $error("writeback with an empty lane mask");

  a_wb_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    l1_ws_wb_valid_w |-> (record_valid_q[queue_head] && record_accepted_q[queue_head]))
  else $error("writeback of record %0d before its accept", queue_head);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_wb_stall_records_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    l1_ws_wb_valid_w && !ws_l1_wb_ready_w && record_valid_q == '1);

  c_accept_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    l1_ws_accept_valid_a && !ws_l1_accept_ready_a);

  c_accept_full :
  cover property (@(posedge clk) disable iff (!rst_n) accept_full);

  c_replay_joins_record :
  cover property (@(posedge clk) disable iff (!rst_n) replay_d1 && replay_match_d1 != '0);

  c_replay_own_record :
  cover property (@(posedge clk) disable iff (!rst_n) replay_d1 && replay_match_d1 == '0);

endmodule

bind yws_l1_resp yws_l1_resp_chk u_chk (.*);
