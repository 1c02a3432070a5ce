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
    input logic       [RECORD_W-1:0] queue_head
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
