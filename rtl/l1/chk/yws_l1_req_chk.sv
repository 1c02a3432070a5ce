// ============================================================================
// yws_l1_req_chk.sv : request queue, credit, window and A record checks
// ============================================================================

module yws_l1_req_chk
  import yws_l1_pkg::*;
(
    input logic clk,
    // Assertions are disabled by the same asynchronous reset as the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Unit ports, some read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           ws_l1_req_valid_q,
    input l1_req_t        ws_l1_req_q,
    input logic           l1_ws_credit_q,
    input logic           cta_l1_window_valid_x,
    input logic           l1_cta_window_ready_x,
    input l1_window_t     cta_l1_window_x,
    input logic           req_co_valid_a,
    input logic           co_req_ready_a,
    input l1_areq_t       req_co_areq_a,
    input l1_req_events_t req_csr_events_a,
    input logic           req_csr_error_valid_a,
    input l1_error_t      req_csr_error_a,
    /* verilator lint_on UNUSEDSIGNAL */

    // Internal state
    input logic                             queue_pop,
    input logic                             queue_empty,
    input logic                             queue_full,
    input logic [$clog2(REQ_DEPTH + 1)-1:0] credit_pending_q
);

  localparam int CREDIT_W = $clog2(REQ_DEPTH + 1);

  typedef logic [CREDIT_W-1:0] credit_t;

  // ==========================================================================
  // Credits
  // ==========================================================================

  // Credits held by the requester and entries in the queue, counted here
  // from the ports. With the pending count and the pulse in flight they
  // always add up to the queue depth. The held count stops at zero, so a
  // request sent without a credit does not wrap it and hide the next one.
  credit_t  held_q;
  credit_t  queue_count_q;
  logic     a_stall_q;
  l1_areq_t areq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= '0;
      queue_count_q <= '0;
      a_stall_q     <= 1'b0;
    end else begin
      held_q        <= held_q + credit_t'(l1_ws_credit_q) -
                       credit_t'(ws_l1_req_valid_q && (held_q != '0));
      queue_count_q <= queue_count_q + credit_t'(ws_l1_req_valid_q) - credit_t'(queue_pop);
      a_stall_q     <= req_co_valid_a && !co_req_ready_a;
    end
  end

  always_ff @(posedge clk) begin
    areq_q <= req_co_areq_a;
  end

  a_request_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) ws_l1_req_valid_q |-> (held_q != '0))
  else $error("request sent without a credit");

  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(held_q) + int'(l1_ws_credit_q) + int'(credit_pending_q) + int'(queue_count_q)) ==
    REQ_DEPTH)
  else
    $error(
        "credits out of balance: held %0d, in flight %0d, pending %0d, queued %0d",
        held_q,
        l1_ws_credit_q,
        credit_pending_q,
        queue_count_q
    );

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(held_q) + int'(l1_ws_credit_q) + int'(credit_pending_q)) <= REQ_DEPTH)
  else $error("more than REQ_DEPTH credits outstanding");

  // ==========================================================================
  // Window port
  // ==========================================================================

  logic       window_stall_q;
  l1_window_t window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_stall_q <= 1'b0;
    end else begin
      window_stall_q <= cta_l1_window_valid_x && !l1_cta_window_ready_x;
    end
  end

  always_ff @(posedge clk) begin
    window_q <= cta_l1_window_x;
  end

  a_window_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) window_stall_q |-> cta_l1_window_valid_x)
  else $error("window write dropped before ready");

  a_window_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_stall_q |-> (cta_l1_window_x == window_q))
  else $error("window write changed before ready");

  // ==========================================================================
  // Queue
  // ==========================================================================

  a_queue_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) ws_l1_req_valid_q |-> !queue_full)
  else $error("request queue pushed while full");

  a_queue_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty)
  else $error("request queue popped while empty");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_full == (int'(queue_count_q) == REQ_DEPTH) && queue_empty == (queue_count_q == '0))
  else $error("request queue flags differ from its occupancy");

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Checked from the second edge in reset, because a simulation that starts
  // with reset low has no reset edge to clear the flops before the first.
  // The flag starts low so that the first edge is never checked.
  logic reset_held_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_held_q <= !rst_n;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk)
    reset_held_q && !rst_n |-> !req_co_valid_a && !l1_ws_credit_q && !l1_cta_window_ready_x &&
    !req_csr_error_valid_a && !req_csr_events_a.request)
  else $error("valid, ready or credit high in reset");

  // The requester holds no credit in reset, so a request there is sent
  // without one
  a_request_in_reset :
  assert property (@(posedge clk) reset_held_q && !rst_n |-> !ws_l1_req_valid_q)
  else $error("request sent in reset");

  // ==========================================================================
  // A output
  // ==========================================================================

  a_a_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_stall_q |-> req_co_valid_a && (req_co_areq_a == areq_q))
  else $error("A record dropped or changed before ready");

  a_event_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_csr_events_a.request |-> req_co_valid_a)
  else $error("request event without an A record");

  a_error_with_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_csr_error_valid_a |-> req_csr_events_a.request)
  else $error("error event without a request event");

  a_zero_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_co_valid_a |-> (req_co_areq_a.mask & req_co_areq_a.zero) == '0)
  else $error("lane both performed and zeroed");

  a_nothing_for_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_co_valid_a && ((req_co_areq_a.op == OP_FENCE) || (req_co_areq_a.op == OP_INVALID)) |->
    (req_co_areq_a.mask == '0) && (req_co_areq_a.zero == '0))
  else $error("lanes on a FENCE or an undefined opcode");

  a_zero_for_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_co_valid_a && (req_co_areq_a.zero != '0) |->
    (req_co_areq_a.op == OP_LD) || (req_co_areq_a.op == OP_LD_SHARED) ||
    (req_co_areq_a.op == OP_LD_BYPASS))
  else $error("zero lanes on a request other than a load");

  // Same-word lanes share a bank, both matrices are symmetric, and the
  // diagonal marks the performed lanes of a shared request
  logic matrix_ok;

  always_comb begin
    logic shared;
    shared = (req_co_areq_a.op == OP_LD_SHARED) || (req_co_areq_a.op == OP_ST_SHARED);
    matrix_ok = 1'b1;
    for (int i = 0; i < NUM_LANES; i++) begin
      if (req_co_areq_a.same_bank[i][i] != (shared && req_co_areq_a.mask[i])) matrix_ok = 1'b0;
      for (int j = 0; j < NUM_LANES; j++) begin
        if (req_co_areq_a.same_bank[i][j] != req_co_areq_a.same_bank[j][i]) matrix_ok = 1'b0;
        if (req_co_areq_a.same_word[i][j] != req_co_areq_a.same_word[j][i]) matrix_ok = 1'b0;
        if (req_co_areq_a.same_word[i][j] && !req_co_areq_a.same_bank[i][j]) matrix_ok = 1'b0;
        if (req_co_areq_a.same_bank[i][j] && (req_co_areq_a.bank[i] != req_co_areq_a.bank[j])) begin
          matrix_ok = 1'b0;
        end
      end
    end
  end

  a_matrices :
  assert property (@(posedge clk) disable iff (!rst_n) req_co_valid_a |-> matrix_ok)
  else $error("shared matrices inconsistent");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);

  c_a_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) req_co_valid_a && !co_req_ready_a);

  c_window_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    cta_l1_window_valid_x && l1_cta_window_ready_x);

  c_error_logged :
  cover property (@(posedge clk) disable iff (!rst_n) req_csr_error_valid_a);

  // Lane errors at A2
  logic checked_x;
  logic store_x;

  assign checked_x = yws_l1_req.out_load;
  assign store_x   = (yws_l1_req.op == OP_ST) || (yws_l1_req.op == OP_ST_SHARED);

  c_lane_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
    checked_x && yws_l1_req.lane_misaligned != '0);

  c_lane_outside :
  cover property (@(posedge clk) disable iff (!rst_n) checked_x && yws_l1_req.lane_outside != '0);

  c_lane_both_errors :
  cover property (@(posedge clk) disable iff (!rst_n)
    checked_x && yws_l1_req.lane_misaligned != '0 && yws_l1_req.lane_outside != '0);

  c_store_lane_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    checked_x && store_x && yws_l1_req.lane_error != '0);

  c_opcode_undefined :
  cover property (@(posedge clk) disable iff (!rst_n) checked_x && yws_l1_req.op == OP_INVALID);

  // First cycles after reset
  logic credit_seen_q;
  logic credit_first_q;
  logic window_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_seen_q  <= 1'b0;
      credit_first_q <= 1'b0;
      window_ready_q <= 1'b0;
    end else begin
      credit_seen_q  <= credit_seen_q || l1_ws_credit_q;
      credit_first_q <= l1_ws_credit_q && !credit_seen_q;
      window_ready_q <= l1_cta_window_ready_x;
    end
  end

  c_request_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ws_l1_req_valid_q && credit_first_q);

  c_window_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    cta_l1_window_valid_x && l1_cta_window_ready_x && !window_ready_q);

  // Sampled without reset, so that the cycle before a reset can be seen
  logic busy_before_q;

  always_ff @(posedge clk) begin
    busy_before_q <= rst_n && (!queue_empty || req_co_valid_a);
  end

  c_reset_with_requests :
  cover property (@(posedge clk) !rst_n && busy_before_q);

endmodule

bind yws_l1_req yws_l1_req_chk u_chk (.*);
