// ============================================================================
// yws_l1_requester_bfm.sv : issue-engine side of the L1 request port
// ============================================================================

module yws_l1_requester_bfm
  import yws_l1_pkg::*;
  import yws_l1_tb_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    output logic       ws_l1_req_valid_q,
    output l1_req_t    ws_l1_req_q,
    input  logic       l1_ws_credit_q,
    input  logic       l1_ws_accept_valid_a,
    output logic       ws_l1_accept_ready_a,
    input  l1_accept_t l1_ws_accept_a,
    input  logic       l1_ws_wb_valid_w,
    output logic       ws_l1_wb_ready_w,
    input  l1_wb_t     l1_ws_wb_w
);

  typedef struct {
    l1_req_t    req;
    lane_mask_t expect_mask;
    lane_data_t expect_data;
    longint     order;
    longint  first_send;
    longint  send;
    bit      resend;
  } item_t;

  // Requests not yet sent, per warp in program order
  item_t      queue          [NUM_WARPS][$];
  longint     next_order;

  // Sent and waiting for the accept, in request order
  item_t      in_flight      [$];
  bit         awaiting       [NUM_WARPS];
  bit         resend_valid   [NUM_WARPS];
  item_t      resend_item    [NUM_WARPS];
  longint     resend_cycle   [NUM_WARPS];
  bit         window_block   [NUM_WARPS];

  // Accepted load lanes not yet written back
  lane_mask_t load_lanes     [NUM_WARPS][TAGS];
  dst_t       load_dst       [NUM_WARPS][TAGS];
  bit         tag_busy       [NUM_WARPS][TAGS];

  // Totals kept as requests move, so that idle checks need no loop
  int         queued_total;
  int         resend_total;
  int         busy_total;
  int         busy_tags      [NUM_WARPS];

  int         credits;
  bit         in_reset = 1;
  bit         driving;
  item_t      driven;

  // Ready state and the payloads seen while valid waits
  int         accept_stall_left;
  int         wb_stall_left;
  bit         accept_was_valid;
  l1_accept_t accept_held;
  bit         wb_was_valid;
  l1_wb_t     wb_held;

  // ==========================================================================
  // Test-facing calls
  // ==========================================================================

  // Requests submitted by tests join their warp's queue in submission order
  function automatic void take_submitted();
    submit_t submit;
    item_t   item;
    while (submitted.size() != 0) begin
      submit = submitted.pop_front();
      if (int'(submit.req.warp) >= NUM_WARPS) begin
        fail($sformatf("request names warp %0d", submit.req.warp));
      end
      item.req         = submit.req;
      item.expect_mask = submit.expect_mask;
      item.expect_data = submit.expect_data;
      item.order       = next_order++;
      item.first_send  = -1;
      item.send        = -1;
      item.resend      = 0;
      queue[submit.req.warp].push_back(item);
      queued_total++;
    end
  endfunction

  function automatic int queued(int warp);
    return queue[warp].size();
  endfunction

  function automatic bit warp_busy(int warp);
    return awaiting[warp] || resend_valid[warp] || (driving && int'(driven.req.warp) == warp);
  endfunction

  function automatic bit warp_idle(int warp);
    return submitted.size() == 0 && queue[warp].size() == 0 && !warp_busy(warp) &&
        busy_tags[warp] == 0;
  endfunction

  function automatic bit accepts_done();
    return submitted.size() == 0 && queued_total == 0 && in_flight.size() == 0 &&
        resend_total == 0 && !driving;
  endfunction

  function automatic bit idle();
    return accepts_done() && busy_total == 0;
  endfunction

  function automatic int credits_held();
    return credits;
  endfunction

  function automatic void block_warp(int warp, bit block);
    window_block[warp] = block;
  endfunction

  // Requests dropped, for a report when the run hangs
  function automatic void show();
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (warp_idle(warp)) continue;
      $display("  warp %0d: queued %0d awaiting %0b resend %0b delay %0d", warp,
               queue[warp].size(), awaiting[warp], resend_valid[warp], resend_delay[warp]);
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_busy[warp][tag]) begin
          $display("    tag %0d lanes %h outstanding", tag, load_lanes[warp][tag]);
        end
      end
    end
    $display("  credits %0d, %0d requests without accept", credits, in_flight.size());
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  function automatic void drive_idle();
    ws_l1_req_valid_q    = 1'b0;
    ws_l1_req_q          = '0;
    ws_l1_accept_ready_a = 1'b0;
    ws_l1_wb_ready_w     = 1'b0;
  endfunction

  // Requests in flight are lost with the block's state, queued ones stay
  function automatic void enter_reset();
    drive_idle();
    if (in_reset) return;
    clear();
    in_reset = 1;
  endfunction

  function automatic void clear();
    in_flight.delete();
    resend_total = 0;
    busy_total   = 0;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      awaiting[warp]     = 0;
      resend_valid[warp] = 0;
      resend_cycle[warp] = 0;
      busy_tags[warp]    = 0;
      for (int tag = 0; tag < TAGS; tag++) begin
        load_lanes[warp][tag] = '0;
        tag_busy[warp][tag]   = 0;
        expected_data[warp][tag].delete();
      end
    end
    credits           = 0;
    driving           = 0;
    accept_was_valid  = 0;
    wb_was_valid      = 0;
    accept_stall_left = 0;
    wb_stall_left     = 0;
  endfunction

  // ==========================================================================
  // Edge: request, accept and writeback transfers
  // ==========================================================================

  function automatic void sample_request();
    item_t item;
    int    warp;
    int    tag;
    if (!driving) return;
    item = driven;
    driving = 0;
    warp = int'(item.req.warp);
    tag = int'(item.req.tag);
    item.send = cycle;
    if (item.first_send < 0) begin
      item.first_send = cycle;
      count_first_sends++;
      if (is_load(item.req.opcode)) begin
        first_send_cycle[warp][tag] = cycle;
        if (!tag_busy[warp][tag]) begin
          busy_tags[warp]++;
          busy_total++;
        end
        tag_busy[warp][tag] = 1;
        load_dst[warp][tag]         = item.req.dst;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (item.expect_mask[lane]) expected_data[warp][tag][lane] = item.expect_data[lane];
        end
      end
    end else begin
      count_resends++;
    end
    if (first_request_cycle < 0) first_request_cycle = cycle;
    count_requests++;
    awaiting[warp]     = 1;
    last_request       = item.req;
    last_request_cycle = cycle;
    in_flight.push_back(item);
    if (model != null) model.request(item.req, cycle);
    ->request_event;
    progress();
  endfunction

  function automatic void sample_accept();
    item_t      item;
    l1_accept_t accept;
    lane_mask_t accepted;
    int         warp;
    int         tag;

    accept = l1_ws_accept_a;
    if (in_flight.size() == 0) begin
      error($sformatf("accept for warp %0d tag %0d with no request waiting", accept.warp,
                      accept.tag));
      return;
    end
    item = in_flight.pop_front();
    warp = int'(item.req.warp);
    tag  = int'(item.req.tag);

    if (accept.warp !== item.req.warp || accept.tag !== item.req.tag) begin
      error($sformatf("accept for warp %0d tag %0d, oldest request is warp %0d tag %0d",
                      accept.warp, accept.tag, item.req.warp, item.req.tag));
    end
    if ($isunknown(accept.reject)) error($sformatf("accept of warp %0d has unknown reject", warp));
    if ((accept.reject & ~item.req.mask) != '0) begin
      error($sformatf("warp %0d tag %0d reject %h outside mask %h", warp, tag, accept.reject,
                      item.req.mask));
    end
    if (accept.reject != '0 && item.req.opcode != OPCODE_LD &&
        item.req.opcode != OPCODE_LD_BYPASS) begin
      error($sformatf("warp %0d tag %0d opcode %0d rejected lanes %h", warp, tag,
                      item.req.opcode, accept.reject));
    end
    if (cycle < item.send + ACCEPT_DELAY_MIN) begin
      error($sformatf("warp %0d tag %0d accepted %0d cycles after its request", warp, tag,
                      cycle - item.send));
    end

    accepted = item.req.mask & ~accept.reject;
    count_accepts++;
    if (accept.reject != '0) count_rejected_accepts++;
    awaiting[warp] = 0;
    writes_expected += longint'(store_writes(item.req, accepted));
    if (is_load(item.req.opcode)) load_lanes[warp][tag] |= accepted;
    if (accept.reject != '0) begin
      resend_total++;
      resend_valid[warp]     = 1;
      resend_item[warp]      = item;
      resend_item[warp].req.mask = accept.reject;
      resend_item[warp].resend = 1;
      resend_cycle[warp]     = cycle;
    end
    release_tag(warp, tag);

    last_accept            = accept;
    last_accept_cycle      = cycle;
    last_accept_first_send = item.first_send;
    accept_log.push_back('{item.req, accept, item.send, cycle, item.resend});
    if (model != null) model.accept(accept, cycle);
    ->accept_event;
    progress();
  endfunction

  function automatic void sample_writeback();
    l1_wb_t wb;
    int     warp;
    int     tag;
    longint latency;

    wb   = l1_ws_wb_w;
    warp = int'(wb.warp);
    tag  = int'(wb.tag);
    if ($isunknown({wb.warp, wb.tag, wb.mask})) begin
      error("writeback with unknown warp, tag or mask");
      return;
    end
    if (warp >= NUM_WARPS) begin
      error($sformatf("writeback names warp %0d", warp));
      return;
    end
    if (wb.mask == '0) error($sformatf("writeback of warp %0d tag %0d with no lanes", warp, tag));
    if ((wb.mask & ~load_lanes[warp][tag]) != '0) begin
      error($sformatf("writeback of warp %0d tag %0d lanes %h, accepted lanes waiting %h", warp,
                      tag, wb.mask, load_lanes[warp][tag]));
    end else if (wb.dst !== load_dst[warp][tag]) begin
      error($sformatf("writeback of warp %0d tag %0d dst %0d, request dst %0d", warp, tag, wb.dst,
                      load_dst[warp][tag]));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!wb.mask[lane] || !expected_data[warp][tag].exists(lane)) continue;
      if (wb.data[lane] !== expected_data[warp][tag][lane]) begin
        error($sformatf("warp %0d tag %0d lane %0d loaded %h, expected %h", warp, tag, lane,
                        wb.data[lane], expected_data[warp][tag][lane]));
      end
      expected_data[warp][tag].delete(lane);
    end

    latency = cycle - first_send_cycle[warp][tag];
    if (wb_latency_count == 0 || latency < wb_latency_min) wb_latency_min = latency;
    if (latency > wb_latency_max) wb_latency_max = latency;
    wb_latency_sum += latency;
    wb_latency_count++;
    last_wb            = wb;
    last_wb_cycle      = cycle;
    last_wb_first_send = first_send_cycle[warp][tag];
    count_writebacks++;
    count_wb_lanes += longint'(popcount(wb.mask));

    load_lanes[warp][tag] &= ~wb.mask;
    release_tag(warp, tag);
    if (model != null) model.writeback(wb, cycle);
    ->writeback_event;
    progress();
  endfunction

  // A load's tag is free once every lane is accepted and written back, and
  // no resend of it is waiting or on the port
  function automatic void release_tag(int warp, int tag);
    if (!tag_busy[warp][tag] || load_lanes[warp][tag] != '0) return;
    if (driving && int'(driven.req.warp) == warp && int'(driven.req.tag) == tag) return;
    if (awaiting[warp] && in_flight_holds(warp, tag)) return;
    if (resend_valid[warp] && int'(resend_item[warp].req.tag) == tag &&
        is_load(resend_item[warp].req.opcode)) begin
      return;
    end
    tag_busy[warp][tag] = 0;
    busy_tags[warp]--;
    busy_total--;
    if (expected_data[warp][tag].num() != 0) begin
      error($sformatf("warp %0d tag %0d done with %0d expected lanes never written back", warp,
                      tag, expected_data[warp][tag].num()));
      expected_data[warp][tag].delete();
    end
  endfunction

  function automatic bit in_flight_holds(int warp, int tag);
    foreach (in_flight[index]) begin
      if (int'(in_flight[index].req.warp) == warp && int'(in_flight[index].req.tag) == tag &&
          is_load(in_flight[index].req.opcode)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Valid held with a stable payload until ready
  function automatic void check_held();
    if (accept_was_valid && l1_ws_accept_valid_a !== 1'b1) begin
      error("accept valid dropped without a handshake");
    end else if (accept_was_valid && l1_ws_accept_a !== accept_held) begin
      error("accept payload changed while valid waited");
    end
    if (wb_was_valid && l1_ws_wb_valid_w !== 1'b1) begin
      error("writeback valid dropped without a handshake");
    end else if (wb_was_valid && {l1_ws_wb_w.warp, l1_ws_wb_w.tag, l1_ws_wb_w.dst, l1_ws_wb_w.mask}
                                 !== {wb_held.warp, wb_held.tag, wb_held.dst, wb_held.mask}) begin
      error("writeback payload changed while valid waited");
    end
    if (l1_ws_wb_valid_w === 1'b1 && !wb_was_valid) last_wb_valid_cycle = cycle;
  endfunction

  function automatic void sample();
    if ($isunknown({l1_ws_credit_q, l1_ws_accept_valid_a, l1_ws_wb_valid_w})) begin
      error("credit, accept valid or writeback valid unknown out of reset");
      return;
    end
    check_held();

    if (l1_ws_credit_q) begin
      credits++;
      count_credits++;
      last_credit_cycle = cycle;
      if (first_credit_cycle < 0) first_credit_cycle = cycle;
      if (credits > REQ_DEPTH) error($sformatf("%0d credits held, queue depth %0d", credits,
                                               REQ_DEPTH));
    end

    if (l1_ws_accept_valid_a && ws_l1_accept_ready_a) sample_accept();
    sample_request();
    if (l1_ws_wb_valid_w && ws_l1_wb_ready_w) sample_writeback();

    accept_was_valid = l1_ws_accept_valid_a && !ws_l1_accept_ready_a;
    accept_held      = l1_ws_accept_a;
    wb_was_valid     = l1_ws_wb_valid_w && !ws_l1_wb_ready_w;
    wb_held          = l1_ws_wb_w;
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  // Next request of a warp: its resend, or its oldest queued request once
  // that request's tag is free
  function automatic bit candidate(int warp, output item_t item);
    if (awaiting[warp] || window_block[warp]) return 0;
    if (resend_valid[warp]) begin
      if (cycle < resend_cycle[warp] + longint'(resend_delay[warp])) return 0;
      item = resend_item[warp];
      return 1;
    end
    if (queue[warp].size() == 0) return 0;
    item = queue[warp][0];
    if (is_load(item.req.opcode) && tag_busy[warp][item.req.tag]) return 0;
    return 1;
  endfunction

  function automatic void choose_request();
    item_t item;
    item_t best;
    int    warps[$];
    int    warp;
    bit    found;

    found = 0;
    for (int index = 0; index < NUM_WARPS; index++) begin
      if (!candidate(index, item)) continue;
      warps.push_back(index);
      if (!found || item.order < best.order) begin
        best  = item;
        found = 1;
      end
    end
    if (!found) return;
    if (issue_random_order != 0) begin
      warp = warps[pick_range(0, warps.size() - 1)];
      void'(candidate(warp, best));
    end

    warp = int'(best.req.warp);
    if (resend_valid[warp]) begin
      resend_valid[warp] = 0;
      resend_total--;
    end else begin
      void'(queue[warp].pop_front());
      queued_total--;
    end
    credits--;
    driving = 1;
    driven  = best;
  endfunction

  function automatic void drive();
    bit stalled;
    in_reset = 0;
    take_submitted();
    if (!driving && credits > 0) choose_request();
    ws_l1_req_valid_q    = driving;
    ws_l1_req_q          = driving ? driven.req : '0;

    stalled              = stall_draw(accept_stall_left, accept_stall_permille, accept_stall_min,
                                      accept_stall_max);
    ws_l1_accept_ready_a = !accept_ready_hold_low && !stalled && chance(accept_ready_percent);

    stalled              = stall_draw(wb_stall_left, wb_stall_permille, wb_stall_min, wb_stall_max);
    ws_l1_wb_ready_w     = !wb_ready_hold_low && !stalled && chance(wb_ready_percent);
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================

  // Every variable is set here, since the simulator starts them random
  initial begin
    drive_idle();
    clear();
    next_order   = 0;
    queued_total = 0;
    for (int warp = 0; warp < NUM_WARPS; warp++) window_block[warp] = 0;
    forever begin
      @(posedge clk or negedge rst_n);
      if (rst_n === 1'b1) sample();
      else enter_reset();

      @(negedge clk);
      if (rst_n !== 1'b1) enter_reset();
      else drive();
    end
  end

endmodule
