// ============================================================================
// tb_l1_req.sv : request intake unit testbench
// ============================================================================

module tb_l1_req
  import yws_l1_pkg::*;
;

  localparam longint WATCHDOG = 1000000;
  localparam int WARP_SPACE = 1 << WARP_W;
  localparam int LINE_BYTES = 1 << OFFSET_W;

  typedef struct packed {
    logic [WINDOW_BASE_W-1:0] base;
    logic [WINDOW_SIZE_W-1:0] size;
  } window_t;

  typedef struct {
    l1_req_t req;
    longint  cycle;
  } sent_t;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic           clk;
  logic           rst_n;
  logic           ws_l1_req_valid_q;
  l1_req_t        ws_l1_req_q;
  logic           l1_ws_credit_q;
  logic           cta_l1_window_valid_x;
  logic           l1_cta_window_ready_x;
  l1_window_t     cta_l1_window_x;
  logic           req_co_valid_a;
  logic           co_req_ready_a;
  l1_areq_t       req_co_areq_a;
  l1_req_events_t req_csr_events_a;
  logic           req_csr_error_valid_a;
  l1_error_t      req_csr_error_a;

  yws_l1_req u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ws_l1_req_valid_q    (ws_l1_req_valid_q),
      .ws_l1_req_q          (ws_l1_req_q),
      .l1_ws_credit_q       (l1_ws_credit_q),
      .cta_l1_window_valid_x(cta_l1_window_valid_x),
      .l1_cta_window_ready_x(l1_cta_window_ready_x),
      .cta_l1_window_x      (cta_l1_window_x),
      .req_co_valid_a       (req_co_valid_a),
      .co_req_ready_a       (co_req_ready_a),
      .req_co_areq_a        (req_co_areq_a),
      .req_csr_events_a     (req_csr_events_a),
      .req_csr_error_valid_a(req_csr_error_valid_a),
      .req_csr_error_a      (req_csr_error_a)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  l1_req_t request_queue      [         $];
  sent_t   sent               [         $];
  window_t window             [WARP_SPACE];
  window_t window_seen        [longint]    [WARP_SPACE];
  int      credits;
  int      credit_pulses;
  longint  cycle;
  longint  reset_release;
  logic    record_new;
  int      seed;

  // Knobs, in percent per cycle
  int      issue_percent;
  int      ready_percent;
  int      window_percent;
  bit      traffic_enable;

  // Counts
  int      records_checked;
  int      errors_seen;
  int      shared_pairs_seen;
  int      min_latency;
  longint  first_record_cycle;
  longint  first_issue_cycle;
  longint  last_record_cycle;

  // ==========================================================================
  // Model of A
  // ==========================================================================

  function automatic op_e decode(logic [OPCODE_W-1:0] opcode);
    case (opcode)
      6'd0: return OP_LD;
      6'd1: return OP_ST;
      6'd2: return OP_LD_SHARED;
      6'd3: return OP_ST_SHARED;
      6'd4: return OP_LD_BYPASS;
      6'd5: return OP_FENCE;
      default: return OP_INVALID;
    endcase
  endfunction

  // Compares a new A record with the request, using the windows as they
  // were in the cycle the request passed A2
  task automatic check_record(sent_t item, window_t windows[WARP_SPACE]);
    l1_req_t    req;
    op_e        op;
    bit         global_op;
    bit         shared_op;
    bit         load_op;
    lane_mask_t mask;
    lane_mask_t zero;
    lane_mask_t misaligned;
    int         word         [NUM_LANES];
    addr_t      address      [NUM_LANES];
    int         first_error;
    l1_areq_t   got;
    longint     window_bytes;

    req = item.req;
    got = req_co_areq_a;
    op = decode(req.opcode);
    global_op = op inside {OP_LD, OP_ST, OP_LD_BYPASS};
    shared_op = op inside {OP_LD_SHARED, OP_ST_SHARED};
    load_op = op inside {OP_LD, OP_LD_SHARED, OP_LD_BYPASS};
    window_bytes = longint'(windows[req.warp].size) * LINE_BYTES;
    mask = '0;
    zero = '0;
    misaligned = '0;
    first_error = -1;

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bit error;
      address[lane] = req.addr[lane] + req.imm;
      word[lane] = (int'(windows[req.warp].base) * NUM_BANKS + int'(address[lane][14:2])) % 8192;
      if (!req.mask[lane] || !(global_op || shared_op)) continue;
      misaligned[lane] = address[lane] % 4 != 0;
      error = misaligned[lane] || (shared_op && longint'(address[lane]) >= window_bytes);
      if (error && first_error < 0) first_error = lane;
      if (!error) mask[lane] = 1'b1;
      else if (load_op) zero[lane] = 1'b1;
    end

    if (got.warp != req.warp || got.tag != req.tag || got.dst != req.dst) begin
      $fatal(1, "cycle %0d: A record header differs", cycle);
    end
    if (got.op != op) $fatal(1, "cycle %0d: op %0d, expected %0d", cycle, got.op, op);
    if (got.mask != mask) $fatal(1, "cycle %0d: mask %h, expected %h", cycle, got.mask, mask);
    if (got.zero != zero) $fatal(1, "cycle %0d: zero %h, expected %h", cycle, got.zero, zero);
    if (got.data != req.data) $fatal(1, "cycle %0d: lane data differs", cycle);

    for (int i = 0; i < NUM_LANES; i++) begin
      if (global_op && mask[i]) begin
        if (got.line[i] != line_t'(address[i] / LINE_BYTES) ||
            got.bank[i] != bank_t'((address[i] / 4) % NUM_BANKS)) begin
          $fatal(1, "cycle %0d: lane %0d line or bank differs", cycle, i);
        end
      end
      if (shared_op && mask[i]) begin
        if (got.bank[i] != bank_t'(word[i] % NUM_BANKS) ||
            got.row[i] != shared_row_t'(word[i] / NUM_BANKS)) begin
          $fatal(1, "cycle %0d: lane %0d shared bank %0d row %0d, expected word %0d", cycle, i,
                 got.bank[i], got.row[i], word[i]);
        end
      end
      for (int j = 0; j < NUM_LANES; j++) begin
        bit both = shared_op && mask[i] && mask[j];
        bit bank_expected = both && (word[i] % NUM_BANKS == word[j] % NUM_BANKS);
        bit word_expected = both && (word[i] == word[j]);
        if (got.same_bank[i][j] != bank_expected || got.same_word[i][j] != word_expected) begin
          $fatal(1, "cycle %0d: matrices at lanes %0d, %0d differ", cycle, i, j);
        end
        if (i < j && word_expected) shared_pairs_seen++;
      end
    end

    // Events of the record's first cycle
    if (!req_csr_events_a.request || req_csr_events_a.op != op) begin
      $fatal(1, "cycle %0d: request event missing or with the wrong op", cycle);
    end
    if (op == OP_INVALID) begin
      if (!req_csr_error_valid_a || req_csr_error_a.cause != ERROR_OPCODE ||
          req_csr_error_a.lane != '0 || req_csr_error_a.address != '0) begin
        $fatal(1, "cycle %0d: undefined opcode not logged", cycle);
      end
    end else if (first_error >= 0) begin
      error_cause_e cause = misaligned[first_error] ? ERROR_MISALIGNED : ERROR_WINDOW;
      if (!req_csr_error_valid_a || req_csr_error_a.cause != cause ||
          req_csr_error_a.lane != lane_t'(first_error) ||
          req_csr_error_a.address != address[first_error]) begin
        $fatal(1, "cycle %0d: error of lane %0d not logged as expected", cycle, first_error);
      end
    end else if (req_csr_error_valid_a) begin
      $fatal(1, "cycle %0d: error logged for a clean request", cycle);
    end
    if (req_csr_error_valid_a &&
        (req_csr_error_a.warp != req.warp || req_csr_error_a.tag != req.tag)) begin
      $fatal(1, "cycle %0d: error record header differs", cycle);
    end
    if (req_csr_error_valid_a) errors_seen++;
    records_checked++;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Addresses near the window end and off word boundaries, and immediates
  // that wrap the add
  function automatic l1_req_t make_request(int kind);
    l1_req_t req;
    int      span;
    bit      clean;
    req.warp   = warp_t'(($urandom_range(15) == 0) ? $urandom : $urandom_range(7));
    req.tag    = tag_t'($urandom);
    req.dst    = dst_t'($urandom);
    req.opcode = (kind < 6) ? OPCODE_W'(kind) : OPCODE_W'($urandom_range(6, 63));
    req.mask   = lane_mask_t'({$urandom, $urandom});
    if ($urandom_range(3) == 0) req.mask = '1;
    case ($urandom_range(
        3
    ))
      0: req.imm = '0;
      1: req.imm = word_t'($urandom_range(255)) * 4;
      2: req.imm = -(word_t'($urandom_range(64)) * 4);
      default: req.imm = $urandom;
    endcase
    // Half the requests are clean, and a small span gives repeated words
    clean = $urandom_range(1) == 0;
    case ($urandom_range(
        2
    ))
      0: span = 64;
      1: span = 512;
      default: span = 65536;
    endcase
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      addr_t offset = addr_t'($urandom_range(span - 1)) & ~addr_t'(3);
      if (!clean && $urandom_range(15) == 0) offset |= addr_t'($urandom_range(3));
      req.addr[lane] = offset - req.imm;
      if (!clean && $urandom_range(7) == 0) req.addr[lane] = $urandom;
      req.data[lane] = $urandom;
    end
    return req;
  endfunction

  // ==========================================================================
  // Clock and drive
  // ==========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    if (!rst_n) begin
      ws_l1_req_valid_q     = 1'b0;
      cta_l1_window_valid_x = 1'b0;
      co_req_ready_a        = 1'b0;
      #1;
      if (req_co_valid_a || l1_ws_credit_q || l1_cta_window_ready_x) begin
        $fatal(1, "cycle %0d: valid, credit or ready high in reset", cycle);
      end
    end else begin
      // Window flops as they stand in this cycle
      window_seen[cycle] = window;

      // A new record is compared in its first cycle
      if (req_co_valid_a && record_new) begin
        sent_t item;
        if (sent.size() == 0) $fatal(1, "cycle %0d: A record with no request", cycle);
        item = sent.pop_front();
        if (cycle - item.cycle < 3) $fatal(1, "cycle %0d: A record too early", cycle);
        if (cycle - item.cycle < min_latency) min_latency = int'(cycle - item.cycle);
        check_record(item, window_seen[cycle-1]);
        if (first_record_cycle < 0) first_record_cycle = cycle;
        last_record_cycle = cycle;
      end else if (req_csr_events_a.request || req_csr_error_valid_a) begin
        $fatal(1, "cycle %0d: request event outside a record's first cycle", cycle);
      end

      // Requester: a credit pulse counts from the next cycle
      ws_l1_req_valid_q = 1'b0;
      if (traffic_enable && credits > 0 && request_queue.size() != 0 && $urandom_range(
              99
          ) < issue_percent) begin
        sent_t item;
        item.req          = request_queue.pop_front();
        item.cycle        = cycle;
        ws_l1_req_valid_q = 1'b1;
        ws_l1_req_q       = item.req;
        sent.push_back(item);
        credits--;
        if (first_issue_cycle < 0) first_issue_cycle = cycle;
      end else begin
        ws_l1_req_q = l1_req_t'({$bits(l1_req_t) / 32 + 1{$urandom}});
      end
      if (l1_ws_credit_q) begin
        credits++;
        credit_pulses++;
        if (credits > REQ_DEPTH) $fatal(1, "cycle %0d: %0d credits held", cycle, credits);
      end

      // Window writes to the warps in use
      cta_l1_window_valid_x = traffic_enable && $urandom_range(99) < window_percent;
      cta_l1_window_x.warp = warp_t'(($urandom_range(7) == 0) ? $urandom : $urandom_range(7));
      cta_l1_window_x.base = ($urandom_range(3) == 0) ? '1 : $urandom;
      cta_l1_window_x.size = ($urandom_range(3) == 0) ? WINDOW_SIZE_W'($urandom_range(4)) :
          WINDOW_SIZE_W'($urandom);
      if (cta_l1_window_valid_x && !l1_cta_window_ready_x) begin
        $fatal(1, "cycle %0d: window port not ready out of reset", cycle);
      end
      if (cta_l1_window_valid_x && cta_l1_window_x.warp < NUM_WARPS) begin
        window[cta_l1_window_x.warp] = '{base: cta_l1_window_x.base, size: cta_l1_window_x.size};
      end

      co_req_ready_a = $urandom_range(99) < ready_percent;
      record_new     = !req_co_valid_a || co_req_ready_a;
    end
  end

  // ==========================================================================
  // Test control
  // ==========================================================================

  task automatic apply_reset(int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    request_queue.delete();
    sent.delete();
    foreach (window[w]) window[w] = '0;
    credits    = 0;
    record_new = 1'b1;
    repeat (cycles) @(negedge clk);
    #2;
    rst_n             = 1'b1;
    reset_release     = cycle;
    credit_pulses     = 0;
    first_issue_cycle = -1;
  endtask

  task automatic drain(string name);
    int wait_cycles = 0;
    ready_percent = 100;
    issue_percent = 100;
    while (request_queue.size() != 0 || sent.size() != 0) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 10000) $fatal(1, "%s: no progress while draining", name);
    end
    repeat (4) @(negedge clk);
    if (credits != REQ_DEPTH)
      $fatal(1, "%s: %0d credits back, expected %0d", name, credits, REQ_DEPTH);
  endtask

  // Four credits in the first four cycles after reset, none before
  task automatic test_reset_credits();
    apply_reset(3);
    traffic_enable = 1'b0;
    repeat (6) @(negedge clk);
    if (credit_pulses != REQ_DEPTH || credits != REQ_DEPTH) begin
      $fatal(1, "%0d credits after reset, expected %0d", credit_pulses, REQ_DEPTH);
    end
    traffic_enable = 1'b1;
  endtask

  // Back-to-back requests with the consumer always ready: three cycles from
  // request to A record, and one record per cycle
  task automatic test_throughput();
    int count = 200;
    for (int k = 0; k < count; k++) request_queue.push_back(make_request($urandom_range(5)));
    issue_percent      = 100;
    ready_percent      = 100;
    window_percent     = 0;
    min_latency        = 1000;
    first_record_cycle = -1;
    drain("throughput");
    if (min_latency != 3) $fatal(1, "request to A record took %0d cycles", min_latency);
    if (last_record_cycle - first_record_cycle + 1 > count + count / 20) begin
      $fatal(1, "%0d records took %0d cycles", count, last_record_cycle - first_record_cycle + 1);
    end
    $display("throughput: %0d records in %0d cycles", count,
             last_record_cycle - first_record_cycle + 1);
  endtask

  task automatic test_random(int count, int issue, int ready, int window_write);
    for (int k = 0; k < count; k++) request_queue.push_back(make_request($urandom_range(6)));
    issue_percent  = issue;
    ready_percent  = ready;
    window_percent = window_write;
    repeat (count) @(negedge clk);
    drain("random");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    cycle             = 0;
    records_checked   = 0;
    errors_seen       = 0;
    shared_pairs_seen = 0;
    traffic_enable    = 1'b0;
    rst_n             = 1'b0;
    ws_l1_req_valid_q = 1'b0;
    ws_l1_req_q       = '0;
    co_req_ready_a    = 1'b0;
    cta_l1_window_x   = '0;
    issue_percent     = 100;
    ready_percent     = 100;
    window_percent    = 0;
    test_reset_credits();

    // Windows for the warps in use before the first requests
    window_percent = 100;
    repeat (40) @(negedge clk);
    test_throughput();
    test_random(1500, 70, 70, 5);
    test_random(1500, 90, 30, 20);
    test_random(1500, 40, 95, 2);

    // Reset in mid-traffic, then a request in the first cycle it is allowed
    for (int k = 0; k < 200; k++) request_queue.push_back(make_request($urandom_range(6)));
    issue_percent  = 80;
    ready_percent  = 60;
    window_percent = 10;
    repeat (150) @(negedge clk);
    apply_reset(2);
    for (int k = 0; k < 50; k++) request_queue.push_back(make_request($urandom_range(6)));
    issue_percent = 100;
    repeat (20) @(negedge clk);
    if (first_issue_cycle != reset_release + 2) begin
      $fatal(1, "first request after reset in cycle %0d, reset ended in %0d", first_issue_cycle,
             reset_release);
    end
    drain("first cycle after reset");
    test_random(1000, 80, 60, 10);

    if (errors_seen == 0 || shared_pairs_seen == 0) $fatal(1, "no error or shared pair seen");
    $display("%0d records, %0d errors logged, %0d same-word lane pairs", records_checked,
             errors_seen, shared_pairs_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
