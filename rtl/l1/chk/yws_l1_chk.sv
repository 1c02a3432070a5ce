// ============================================================================
// yws_l1_chk.sv : L1 requester tag reuse checks
// ============================================================================

module yws_l1_chk
  import yws_l1_pkg::*;
(
    input logic clk,
    // Assertions are disabled by the internal reset, as in the unit checkers
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_sync_n,
    /* verilator lint_on SYNCASYNCNET */

    // Block ports, read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       ws_l1_req_valid_q,
    input l1_req_t    ws_l1_req_q,
    input logic       l1_ws_accept_valid_a,
    input logic       ws_l1_accept_ready_a,
    input l1_accept_t l1_ws_accept_a,
    input logic       l1_ws_wb_valid_w,
    input logic       ws_l1_wb_ready_w,
    input l1_wb_t     l1_ws_wb_w
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int ALL_WARPS = 1 << WARP_W;
  localparam int TAGS = 1 << TAG_W;

  // Requests between their send and their accept. Credits and the accept
  // slots taken at C keep these to about REQ_DEPTH + ACCEPT_DEPTH.
  localparam int SENT_DEPTH = 32;
  localparam int SENT_PTR_W = $clog2(SENT_DEPTH);
  localparam int SENT_COUNT_W = SENT_PTR_W + 1;

  typedef struct packed {
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    logic       load;
    lane_mask_t mask;
  } sent_t;

  function automatic logic is_load(logic [OPCODE_W-1:0] opcode);
    return (opcode == OPCODE_LD) || (opcode == OPCODE_LD_SHARED) || (opcode == OPCODE_LD_BYPASS);
  endfunction

  // ==========================================================================
  // Requests awaiting their accept
  // ==========================================================================

  sent_t [SENT_DEPTH-1:0] sent_q;
  logic  [SENT_PTR_W-1:0] sent_head_q;
  logic  [SENT_PTR_W-1:0] sent_tail_q;
  logic  [SENT_COUNT_W-1:0] sent_count_q;
  sent_t                  request;
  sent_t                  head;
  logic                   accept_pop;
  logic                   wb_pop;

  assign request.warp = ws_l1_req_q.warp;
  assign request.tag  = ws_l1_req_q.tag;
  assign request.dst  = ws_l1_req_q.dst;
  assign request.load = is_load(ws_l1_req_q.opcode);
  assign request.mask = ws_l1_req_q.mask;

  assign head       = sent_q[sent_head_q];
  assign accept_pop = l1_ws_accept_valid_a && ws_l1_accept_ready_a && (sent_count_q != '0);
  assign wb_pop     = l1_ws_wb_valid_w && ws_l1_wb_ready_w;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sent_head_q  <= '0;
      sent_tail_q  <= '0;
      sent_count_q <= '0;
    end else begin
      if (ws_l1_req_valid_q) begin
        sent_tail_q <= sent_tail_q + 1'b1;
      end
      if (accept_pop) begin
        sent_head_q <= sent_head_q + 1'b1;
      end
      sent_count_q <= sent_count_q + SENT_COUNT_W'(ws_l1_req_valid_q) - SENT_COUNT_W'(accept_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ws_l1_req_valid_q) begin
      sent_q[sent_tail_q] <= request;
    end
  end

  // An earlier load of the warp and tag with no accept taken, an empty one
  // included. The accept leaving in the request's own cycle counts as taken.
  logic earlier_waiting;

  always_comb begin
    earlier_waiting = 1'b0;
    for (int i = 0; i < SENT_DEPTH; i++) begin
      // The destination and mask are not compared here
      /* verilator lint_off UNUSEDSIGNAL */
      sent_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      entry = sent_q[SENT_PTR_W'(sent_head_q + SENT_PTR_W'(i))];
      if ((i < int'(sent_count_q)) && !(accept_pop && (i == 0)) && entry.load &&
          (entry.warp == request.warp) && (entry.tag == request.tag)) begin
        earlier_waiting = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lanes owed per warp and tag
  // ==========================================================================

  // Accepted load lanes not yet written back, with the destination of the
  // loads that own them
  lane_mask_t owed_q     [ALL_WARPS][TAGS];
  dst_t       owed_dst_q [ALL_WARPS][TAGS];
  lane_mask_t accepted;
  lane_mask_t written;

  assign accepted = (accept_pop && head.load) ? (head.mask & ~l1_ws_accept_a.reject) : '0;
  assign written  = wb_pop ? l1_ws_wb_w.mask : '0;

  // Owed lanes after this cycle's accept and writeback
  function automatic lane_mask_t owed_after(warp_t warp, tag_t tag);
    lane_mask_t lanes;
    lanes = owed_q[warp][tag];
    if ((head.warp == warp) && (head.tag == tag)) lanes |= accepted;
    if ((l1_ws_wb_w.warp == warp) && (l1_ws_wb_w.tag == tag)) lanes &= ~written;
    return lanes;
  endfunction

  function automatic dst_t dst_after(warp_t warp, tag_t tag);
    if ((head.warp == warp) && (head.tag == tag) && (accepted != '0)) return head.dst;
    return owed_dst_q[warp][tag];
  endfunction

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int w = 0; w < ALL_WARPS; w++) begin
        for (int t = 0; t < TAGS; t++) begin
          owed_q[w][t] <= '0;
        end
      end
    end else begin
      if (accept_pop) begin
        owed_q[head.warp][head.tag] <= owed_after(head.warp, head.tag);
      end
      if (wb_pop) begin
        owed_q[l1_ws_wb_w.warp][l1_ws_wb_w.tag] <= owed_after(l1_ws_wb_w.warp, l1_ws_wb_w.tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accepted != '0) begin
      owed_dst_q[head.warp][head.tag] <= head.dst;
    end
  end

  // ==========================================================================
  // Tag reuse
  // ==========================================================================

  logic       request_load;
  lane_mask_t request_owed;
  dst_t       request_owed_dst;

  assign request_load     = ws_l1_req_valid_q && request.load;
  assign request_owed     = owed_after(request.warp, request.tag);
  assign request_owed_dst = dst_after(request.warp, request.tag);

  a_tag_reuse_accepted :
  assert property (@(posedge clk) disable iff (!rst_sync_n) request_load |-> !earlier_waiting)
  else $error("load of warp %0d reuses tag %0d before the earlier accept", request.warp,
              request.tag);

  a_tag_reuse_dst :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    request_load && (request_owed != '0) |-> (request.dst == request_owed_dst))
  else $error("load of warp %0d tag %0d names dst %0d, lanes owed to dst %0d", request.warp,
              request.tag, request.dst, request_owed_dst);

  a_tag_reuse_disjoint :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    request_load |-> ((request.mask & request_owed) == '0))
  else $error("load of warp %0d tag %0d names lanes %h still owed", request.warp, request.tag,
              request.mask & request_owed);

  a_sent_room :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    ws_l1_req_valid_q && !accept_pop |-> (int'(sent_count_q) < SENT_DEPTH))
  else $error("more than %0d requests without an accept", SENT_DEPTH);

endmodule

bind yws_l1 yws_l1_chk u_chk (.*);
