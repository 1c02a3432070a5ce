// ============================================================================
// tb_l1_lookup.sv : tag unit and PRT testbench
// ============================================================================

module tb_l1_lookup;

  import yws_l1_pkg::*;
  import tb_l1_lookup_model::*;

  localparam int WATCHDOG = 400000;
  localparam int IDLE_LIMIT = 20000;
  localparam int RANDOM_ACCESSES = 3000;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic           clk;
  logic           rst_n;
  logic           co_tag_valid_c;
  l1_access_t     co_tag_access_c;
  logic           co_tag_fill_valid_c;
  l1_fill_t       co_tag_fill_c;
  logic           prt_co_replay_valid_c;
  logic           co_prt_replay_ready_c;
  l1_replay_t     prt_co_replay_c;
  l1_dcmd_t       tag_data_cmd_t2;
  l1_wcmd_t       tag_resp_cmd_t2;
  logic           tag_mem_req_valid_t2;
  l1_mem_req_t    tag_mem_req_t2;
  logic           tag_mem_slot_return_t2;
  l1_tag_events_t tag_csr_events_t2;
  logic           tag_csr_error_valid_t2;
  l1_error_t      tag_csr_error_t2;

  yws_l1_lookup u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .co_tag_valid_c        (co_tag_valid_c),
      .co_tag_access_c       (co_tag_access_c),
      .co_tag_fill_valid_c   (co_tag_fill_valid_c),
      .co_tag_fill_c         (co_tag_fill_c),
      .prt_co_replay_valid_c (prt_co_replay_valid_c),
      .co_prt_replay_ready_c (co_prt_replay_ready_c),
      .prt_co_replay_c       (prt_co_replay_c),
      .tag_data_cmd_t2       (tag_data_cmd_t2),
      .tag_resp_cmd_t2       (tag_resp_cmd_t2),
      .tag_mem_req_valid_t2  (tag_mem_req_valid_t2),
      .tag_mem_req_t2        (tag_mem_req_t2),
      .tag_mem_slot_return_t2(tag_mem_slot_return_t2),
      .tag_csr_events_t2     (tag_csr_events_t2),
      .tag_csr_error_valid_t2(tag_csr_error_valid_t2),
      .tag_csr_error_t2      (tag_csr_error_t2)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Watchdog and error count
  // ==========================================================================

  int cycle;
  int errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= 20) $fatal(1, "too many mismatches");
  endfunction

  // ==========================================================================
  // Stimulus state
  // ==========================================================================

  typedef struct packed {
    logic               access_valid;
    l1_access_t access;
    logic               fill_valid;
    l1_fill_t           fill;
  } c_item_t;

  typedef struct {
    int       due;
    l1_fill_t fill;
  } read_t;

  lookup_model model;

  l1_access_t  access_q         [$];
  l1_fill_t    inject_q         [$];
  read_t       reads            [$];

  bit          running;
  bit          trace;
  int          replay_ready_pct;
  int          access_gap_pct;
  int          latency_min;
  int          latency_max;
  int          fill_error_pct;

  c_item_t     formed_c;
  c_item_t     driven_t1;
  t2_out_t     expect_t2;

  // ==========================================================================
  // Output check
  // ==========================================================================

  function automatic void check_t2(t2_out_t expect_out);
    l1_dcmd_t dcmd;
    dcmd = tag_data_cmd_t2;

    // Data-array command
    if (dcmd.read !== expect_out.dcmd.read || dcmd.write !== expect_out.dcmd.write ||
        dcmd.fill !== expect_out.dcmd.fill) begin
      fail($sformatf(
           "dcmd read/write/fill %b%b%b, expected %b%b%b",
           dcmd.read,
           dcmd.write,
           dcmd.fill,
           expect_out.dcmd.read,
           expect_out.dcmd.write,
           expect_out.dcmd.fill
           ));
    end
    if ((expect_out.dcmd.read || expect_out.dcmd.write) &&
        dcmd.shared !== expect_out.dcmd.shared) begin
      fail("dcmd shared flag");
    end
    if (expect_out.dcmd.read || (expect_out.dcmd.write && expect_out.dcmd.shared)) begin
      if (dcmd.lanes !== expect_out.dcmd.lanes) begin
        fail($sformatf("dcmd lanes %h, expected %h", dcmd.lanes, expect_out.dcmd.lanes));
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (expect_out.dcmd.lanes[l] && dcmd.bank[l] !== expect_out.dcmd.bank[l]) begin
          fail($sformatf("dcmd lane %0d word", l));
        end
        if (expect_out.dcmd.shared && expect_out.dcmd.lanes[l] &&
            dcmd.shared_row[l] !== expect_out.dcmd.shared_row[l]) begin
          fail($sformatf("dcmd lane %0d shared row", l));
        end
      end
    end
    if ((expect_out.dcmd.read || expect_out.dcmd.write) && !expect_out.dcmd.shared &&
        dcmd.row !== expect_out.dcmd.row) begin
      fail($sformatf("dcmd row %0d, expected %0d", dcmd.row, expect_out.dcmd.row));
    end
    if (expect_out.dcmd.write) begin
      if (dcmd.words !== expect_out.dcmd.words) begin
        fail($sformatf("dcmd words %h, expected %h", dcmd.words, expect_out.dcmd.words));
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (expect_out.dcmd.words[b] && dcmd.data[b] !== expect_out.dcmd.data[b]) begin
          fail($sformatf("dcmd data of word %0d", b));
        end
      end
    end
    if (expect_out.dcmd.fill) begin
      if (dcmd.fill_row !== expect_out.dcmd.fill_row ||
          dcmd.fill_sectors !== expect_out.dcmd.fill_sectors) begin
        fail($sformatf(
             "dcmd fill row %0d sectors %b, expected %0d %b",
             dcmd.fill_row,
             dcmd.fill_sectors,
             expect_out.dcmd.fill_row,
             expect_out.dcmd.fill_sectors
             ));
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (expect_out.dcmd.fill_sectors[b/WORDS_PER_SECTOR] &&
            dcmd.fill_data[b] !== expect_out.dcmd.fill_data[b]) begin
          fail($sformatf("dcmd fill data of word %0d", b));
        end
      end
    end

    // Response command
    if (tag_resp_cmd_t2.valid !== expect_out.wcmd.valid) begin
      fail($sformatf("wcmd valid %b, expected %b", tag_resp_cmd_t2.valid, expect_out.wcmd.valid));
    end else if (expect_out.wcmd.valid && tag_resp_cmd_t2 !== expect_out.wcmd) begin
      fail($sformatf("wcmd %p, expected %p", tag_resp_cmd_t2, expect_out.wcmd));
    end

    // Memory request
    if (tag_mem_req_valid_t2 !== expect_out.mem_valid) begin
      fail($sformatf(
           "memory request valid %b, expected %b", tag_mem_req_valid_t2, expect_out.mem_valid));
    end else if (expect_out.mem_valid) begin
      if (tag_mem_req_t2.write !== expect_out.mem.write ||
          tag_mem_req_t2.line !== expect_out.mem.line) begin
        fail($sformatf(
             "memory request write %b line %h, expected %b %h",
             tag_mem_req_t2.write,
             tag_mem_req_t2.line,
             expect_out.mem.write,
             expect_out.mem.line
             ));
      end else if (expect_out.mem.write) begin
        if (tag_mem_req_t2.words !== expect_out.mem.words) fail("memory write words");
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (expect_out.mem.words[b] && tag_mem_req_t2.data[b] !== expect_out.mem.data[b]) begin
            fail($sformatf("memory write data of word %0d", b));
          end
        end
      end else if (tag_mem_req_t2.sectors !== expect_out.mem.sectors ||
                   tag_mem_req_t2.id !== expect_out.mem.id) begin
        fail($sformatf(
             "memory read sectors %b id %0d, expected %b %0d",
             tag_mem_req_t2.sectors,
             tag_mem_req_t2.id,
             expect_out.mem.sectors,
             expect_out.mem.id
             ));
      end
    end
    if (tag_mem_slot_return_t2 !== expect_out.slot_return) begin
      fail($sformatf("slot return %b, expected %b", tag_mem_slot_return_t2, expect_out.slot_return
           ));
    end

    // Events and errors
    if (tag_csr_events_t2.hit !== expect_out.events.hit ||
        tag_csr_events_t2.miss !== expect_out.events.miss ||
        tag_csr_events_t2.merge !== expect_out.events.merge ||
        tag_csr_events_t2.reject !== expect_out.events.reject ||
        tag_csr_events_t2.fill !== expect_out.events.fill ||
        (expect_out.events.reject &&
         tag_csr_events_t2.reject_cause !== expect_out.events.reject_cause)) begin
      fail($sformatf("events %p, expected %p", tag_csr_events_t2, expect_out.events));
    end
    if (tag_csr_error_valid_t2 !== expect_out.error_valid) begin
      fail($sformatf("error valid %b, expected %b", tag_csr_error_valid_t2, expect_out.error_valid
           ));
    end else if (expect_out.error_valid && tag_csr_error_t2 !== expect_out.error) begin
      fail($sformatf("error %p, expected %p", tag_csr_error_t2, expect_out.error));
    end
  endfunction

  // ==========================================================================
  // Coalescer and memory stand-in
  // ==========================================================================

  // Inputs change at the falling edge. An access formed in one cycle is
  // driven in the next, as from the coalescer's output register, and is in
  // T1 while driven. Outputs seen at a falling edge come from the T2 decision
  // of the cycle before, so the model decides one cycle ahead of the check
  // and takes the replay handshake of this cycle after its decision.
  always @(negedge clk) begin
    c_item_t    current;
    bank_mask_t busy;
    int         due     [$];
    int         pick;
    current = '0;
    co_prt_replay_ready_c <= 1'b0;

    if (running) begin
      check_t2(expect_t2);
      expect_t2 = model.decide(driven_t1.access_valid, driven_t1.access, driven_t1.fill_valid,
                               driven_t1.fill);
      if (trace && driven_t1.fill_valid) begin
        $display("%0d: fill entry %0d sectors %b error %b", cycle, driven_t1.fill.id,
                 driven_t1.fill.sectors, driven_t1.fill.error);
      end
      if (trace && driven_t1.access_valid) begin
        $display("%0d: %s %s warp %0d line %h sectors %b reject %h cause %s read %b", cycle,
                 driven_t1.access.kind.name(), driven_t1.access.op.name(), driven_t1.access.warp,
                 driven_t1.access.line, driven_t1.access.sectors, expect_t2.wcmd.reject,
                 expect_t2.events.reject_cause.name(), expect_t2.mem_valid && !expect_t2.mem.write);
      end

      // Reads issued at T2 come back after a random latency
      if (expect_t2.mem_valid && !expect_t2.mem.write) begin
        read_t read;
        read.due = cycle + $urandom_range(latency_max, latency_min);
        read.fill = stimulus::make_fill(int'(expect_t2.mem.id), expect_t2.mem.sectors,
                                        $urandom_range(99) < fill_error_pct);
        reads.push_back(read);
        if (trace) $display("%0d: read entry %0d due %0d", cycle, read.fill.id, read.due);
      end

      // Access: a replay first, else the next new access
      if (prt_co_replay_valid_c === 1'b1 && $urandom_range(99) < replay_ready_pct) begin
        string problem;
        problem = model.accept_replay(prt_co_replay_c);
        if (problem != "") fail(problem);
        co_prt_replay_ready_c <= 1'b1;
        current.access_valid = 1'b1;
        current.access       = stimulus::replay_access(prt_co_replay_c);
      end else if (access_q.size() != 0 && $urandom_range(99) >= access_gap_pct) begin
        current.access_valid = 1'b1;
        current.access       = access_q.pop_front();
      end

      // Fill beside the access when their banks are apart
      busy = current.access_valid ? stimulus::access_banks(current.access) : '0;
      if (inject_q.size() != 0) begin
        if ((busy & sector_banks(inject_q[0].sectors)) == '0) begin
          current.fill_valid = 1'b1;
          current.fill       = inject_q.pop_front();
        end
      end else begin
        due = reads.find_index with (item.due <= cycle);
        if (due.size() != 0) begin
          pick = due[$urandom_range(due.size()-1)];
          if ((busy & sector_banks(reads[pick].fill.sectors)) == '0) begin
            current.fill_valid = 1'b1;
            current.fill       = reads[pick].fill;
            reads.delete(pick);
          end
        end
      end
    end

    co_tag_valid_c      <= formed_c.access_valid;
    co_tag_access_c     <= formed_c.access;
    co_tag_fill_valid_c <= formed_c.fill_valid;
    co_tag_fill_c       <= formed_c.fill;
    driven_t1 = formed_c;
    formed_c  = current;
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic reset_unit();
    running = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    access_q.delete();
    inject_q.delete();
    reads.delete();
    model.reset();
    formed_c         = '0;
    driven_t1        = '0;
    expect_t2        = '0;
    replay_ready_pct = 100;
    access_gap_pct   = 0;
    latency_min      = 4;
    latency_max      = 12;
    fill_error_pct   = 0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
  endtask

  task automatic send(l1_access_t access);
    access_q.push_back(access);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Until every access has passed T2 and every entry has retired
  task automatic drain();
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_LIMIT) begin
        for (int e = 0; e < PRT_ENTRIES; e++) begin
          if (model.state[e] != STATE_FREE) begin
            $display("entry %0d %s requested %b arrived %b waiters %0d offered %0d", e,
                     model.state[e].name(), model.requested[e], model.arrived[e],
                     model.waiters[e].size(), model.offered[e]);
          end
        end
        $fatal(1, "no drain after %0d cycles: %0d accesses, %0d reads, %0d injected fills left",
               IDLE_LIMIT, access_q.size(), reads.size(), inject_q.size());
      end
    end while (access_q.size() != 0 || inject_q.size() != 0 || reads.size() != 0 ||
               formed_c.access_valid || driven_t1.access_valid || formed_c.fill_valid ||
               driven_t1.fill_valid || !model.empty());
    wait_cycles(4);
  endtask

  // Until the queued accesses have passed T2
  task automatic settle();
    do @(posedge clk); while (access_q.size() != 0);
    wait_cycles(4);
  endtask

  int seen_before[SEEN_COUNT];
  int reject_before[REJECT_CAUSES];

  task automatic begin_test(string name);
    reset_unit();
    $display("test %s", name);
    for (int k = 0; k < SEEN_COUNT; k++) seen_before[k] = model.seen[k];
    for (int k = 0; k < REJECT_CAUSES; k++) reject_before[k] = model.reject_seen[k];
  endtask

  function automatic void expect_seen(seen_e what, int at_least = 1);
    if (model.seen[what] - seen_before[what] < at_least) begin
      fail($sformatf(
           "case %s seen %0d times, wanted %0d",
           what.name(),
           model.seen[what] - seen_before[what],
           at_least
           ));
    end
  endfunction

  function automatic void expect_reject(reject_cause_e cause, int at_least = 1);
    if (model.reject_seen[cause] - reject_before[cause] < at_least) begin
      fail($sformatf(
           "reject %s seen %0d times, wanted %0d",
           cause.name(),
           model.reject_seen[cause] - reject_before[cause],
           at_least
           ));
    end
  endfunction

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  task automatic test_hit_miss();
    line_t line = stimulus::make_line(3, 'h111);
    begin_test("hit_miss");
    send(stimulus::coalesced(OP_LD, 1, line, 4'b1111));
    drain();
    send(stimulus::coalesced(OP_LD, 2, line, 4'b1111));
    send(stimulus::scattered(OP_LD, 3, line, 4'b0101));
    drain();
    expect_seen(SEEN_ALLOC);
    expect_seen(SEEN_RETIRE);
    expect_seen(SEEN_HIT, 2);
  endtask

  task automatic test_merge();
    line_t line = stimulus::make_line(7, 'h222);
    begin_test("merge");
    latency_min = 40;
    latency_max = 40;
    send(stimulus::coalesced(OP_LD, 0, line, 4'b0001));
    send(stimulus::coalesced(OP_LD, 1, line, 4'b0011));
    send(stimulus::scattered(OP_LD, 2, line, 4'b0010));
    send(stimulus::coalesced(OP_LD, 3, line, 4'b1111));
    drain();
    expect_seen(SEEN_MERGE, 3);
    expect_seen(SEEN_MERGE_FETCH, 2);
  endtask

  // A sector miss on a resident line stays in the line's own way
  task automatic test_partial_line();
    line_t line = stimulus::make_line(9, 'h333);
    begin_test("partial_line");
    send(stimulus::coalesced(OP_LD, 0, line, 4'b0011));
    drain();
    send(stimulus::coalesced(OP_LD, 1, line, 4'b0110));
    drain();
    send(stimulus::coalesced(OP_ST, 2, line, 4'b1100));
    send(stimulus::coalesced(OP_LD, 3, line, 4'b0111));
    send(stimulus::coalesced(OP_LD, 4, line, 4'b1111));
    drain();
    send(stimulus::coalesced(OP_LD, 5, line, 4'b1111));
    drain();
    expect_seen(SEEN_ALLOC_OWN_WAY, 2);
    expect_seen(SEEN_PARTIAL_HIT, 2);
    expect_seen(SEEN_STORE_HIT);
  endtask

  task automatic test_reject_ways();
    begin_test("reject_ways");
    latency_min = 150;
    latency_max = 200;
    for (int k = 0; k < WAYS; k++)
      send(stimulus::coalesced(OP_LD, k, stimulus::make_line(5, 'h10 + k), 4'b0001));
    send(stimulus::coalesced(OP_LD, 9, stimulus::make_line(5, 'h20), 4'b0001));
    send(stimulus::coalesced(OP_LD_BYPASS, 10, stimulus::make_line(5, 'h21), 4'b0001));
    send(stimulus::coalesced(OP_LD, 11, stimulus::make_line(6, 'h21), 4'b0001));
    send(stimulus::coalesced(OP_LD, 9, stimulus::make_line(6, 'h22), 4'b0001));
    drain();
    send(stimulus::coalesced(OP_LD, 9, stimulus::make_line(5, 'h20), 4'b0001));
    drain();
    expect_reject(REJECT_WAY, 2);
    expect_seen(SEEN_HOLD_START);
    expect_seen(SEEN_HOLD_END);
    expect_seen(SEEN_OTHER_ALLOC_IN_HOLD);
  endtask

  task automatic test_reject_entries();
    begin_test("reject_entries");
    latency_min = 300;
    latency_max = 300;
    for (int k = 0; k < PRT_ENTRIES; k++)
      send(stimulus::coalesced(OP_LD, k % 8, stimulus::make_line(k, 'h40), 4'b0010));
    send(stimulus::coalesced(OP_LD, 20, stimulus::make_line(40, 'h41), 4'b0010));
    send(stimulus::coalesced(OP_LD, 21, stimulus::make_line(41, 'h41), 4'b0010));
    send(stimulus::coalesced(OP_LD_BYPASS, 22, stimulus::make_line(42, 'h41), 4'b0010));
    drain();
    expect_reject(REJECT_ENTRY, 2);
    expect_reject(REJECT_HELD);
  endtask

  // Every waiter taken on half the entries, so a new line still finds an
  // entry and is refused for its waiter
  task automatic test_reject_waiters();
    localparam int LINES = PRT_ENTRIES / 2;
    begin_test("reject_waiters");
    latency_min = 400;
    latency_max = 400;
    for (int k = 0; k < LINES; k++) begin
      for (int w = 0; w < WAITERS / LINES; w++)
      send(stimulus::scattered(OP_LD, w, stimulus::make_line(k, 'h50), 4'b0100));
    end
    send(stimulus::scattered(OP_LD, WAITERS / LINES, stimulus::make_line(3, 'h50), 4'b0100));
    send(stimulus::scattered(OP_LD, WAITERS / LINES, stimulus::make_line(30, 'h50), 4'b0100));
    drain();
    expect_reject(REJECT_WAITER, 2);
  endtask

  task automatic test_reject_closed();
    line_t line = stimulus::make_line(11, 'h60);
    begin_test("reject_closed");
    latency_min = 60;
    latency_max = 60;
    send(stimulus::coalesced(OP_LD, 0, line, 4'b0001));
    send(stimulus::coalesced(OP_ST, 1, line, 4'b0010));
    send(stimulus::coalesced(OP_LD, 2, line, 4'b0001));
    send(stimulus::coalesced(OP_LD, 3, line, 4'b0100));
    drain();
    send(stimulus::coalesced(OP_LD, 2, line, 4'b0011));
    drain();
    expect_reject(REJECT_CLOSED, 2);
    expect_seen(SEEN_STORE_CLOSE);
    expect_seen(SEEN_FILL_CLOSED);
    expect_seen(SEEN_ALLOC, 2);
  endtask

  // A complete entry whose replays are held takes no merge, and a store
  // closes it under its pending replays
  task automatic test_reject_complete();
    line_t line = stimulus::make_line(12, 'h70);
    begin_test("reject_complete");
    replay_ready_pct = 0;
    send(stimulus::coalesced(OP_LD, 0, line, 4'b0001));
    send(stimulus::coalesced(OP_LD, 1, line, 4'b0001));
    wait_cycles(40);
    send(stimulus::coalesced(OP_LD, 2, line, 4'b0011));
    send(stimulus::coalesced(OP_LD, 3, line, 4'b0001));
    send(stimulus::coalesced(OP_ST, 4, line, 4'b0001));
    send(stimulus::coalesced(OP_LD, 5, line, 4'b0001));
    settle();
    replay_ready_pct = 50;
    drain();
    send(stimulus::coalesced(OP_LD, 2, line, 4'b0011));
    send(stimulus::coalesced(OP_LD, 5, line, 4'b0001));
    drain();
    expect_reject(REJECT_COMPLETE);
    expect_reject(REJECT_CLOSED);
    expect_seen(SEEN_STORE_CLOSE_REPLAY);
    expect_seen(SEEN_PARTIAL_HIT);
  endtask

  task automatic test_store_pending_fill();
    line_t line = stimulus::make_line(13, 'h80);
    line_t second_line = stimulus::make_line(13, 'h81);
    begin_test("store_pending_fill");
    latency_min = 50;
    latency_max = 50;
    send(stimulus::coalesced(OP_LD, 0, line, 4'b1111));
    send(stimulus::coalesced(OP_ST, 0, line, 4'b0001));
    drain();
    send(stimulus::coalesced(OP_LD, 0, line, 4'b1111));
    drain();

    // A store between a miss and its fill, with a merge's read outstanding
    send(stimulus::coalesced(OP_LD, 1, second_line, 4'b0001));
    drain();
    send(stimulus::coalesced(OP_LD, 1, second_line, 4'b0010));
    send(stimulus::coalesced(OP_LD, 2, second_line, 4'b0110));
    send(stimulus::coalesced(OP_ST, 1, second_line, 4'b0010));
    send(stimulus::coalesced(OP_LD, 2, second_line, 4'b0001));
    drain();
    send(stimulus::coalesced(OP_LD, 1, second_line, 4'b0010));
    drain();
    expect_seen(SEEN_STORE_CLOSE, 2);
    expect_seen(SEEN_FILL_CLOSED, 2);
    expect_seen(SEEN_MERGE_FETCH);
    expect_seen(SEEN_ALLOC, 4);
  endtask

  // Victims skip a way held by an entry whose fill is late, whatever the
  // pseudo-LRU points at
  task automatic test_victim_reserved();
    line_t held_line = stimulus::make_line(15, 'h7f);
    begin_test("victim_reserved");
    latency_min = 600;
    latency_max = 600;
    send(stimulus::coalesced(OP_LD, 1, held_line, 4'b0001));
    send(stimulus::coalesced(OP_ST, 0, held_line, 4'b0001));
    wait_cycles(10);
    latency_min = 2;
    latency_max = 8;
    for (int k = 0; k < 30; k++) begin
      send(stimulus::coalesced(OP_LD, k % 4, stimulus::make_line(15, 'h60 + k % 9), 4'b0011));
      wait_cycles(k % 3 * 6);
    end
    wait_cycles(40);
    for (int k = 0; k < 3; k++)
      send(stimulus::coalesced(OP_LD, 5, stimulus::make_line(15, 'h50 + k), 4'b0001));
    send(stimulus::coalesced(OP_LD, 6, stimulus::make_line(15, 'h58), 4'b0001));
    drain();
    expect_seen(SEEN_VICTIM_VALID, 5);
    expect_reject(REJECT_WAY);
  endtask

  // Traffic cut by a reset, then an access in the first cycle after it
  task automatic test_reset_mid();
    begin_test("reset_mid");
    replay_ready_pct = 60;
    latency_min      = 5;
    latency_max      = 60;
    for (int k = 0; k < 40; k++) begin
      send(stimulus::scattered(
           k % 5 == 0 ? OP_ST : OP_LD, k % 6, stimulus::make_line(k % 3, 'h400 + k % 7), 4'b0111));
    end
    wait_cycles(70);
    reset_unit();
    send(stimulus::coalesced(OP_LD, 1, stimulus::make_line(1, 'h400), 4'b1111));
    send(stimulus::coalesced(OP_LD, 2, stimulus::make_line(1, 'h400), 4'b1111));
    drain();
    send(stimulus::coalesced(OP_LD, 3, stimulus::make_line(1, 'h400), 4'b1111));
    drain();
    expect_seen(SEEN_HIT);
  endtask

  task automatic test_bypass();
    line_t line = stimulus::make_line(14, 'h90);
    begin_test("bypass");
    send(stimulus::coalesced(OP_LD, 0, line, 4'b1111));
    drain();
    latency_min = 30;
    latency_max = 30;
    send(stimulus::coalesced(OP_LD_BYPASS, 1, line, 4'b0110));
    send(stimulus::coalesced(OP_LD_BYPASS, 2, line, 4'b0001));
    send(stimulus::coalesced(OP_LD, 3, line, 4'b1001));
    send(stimulus::coalesced(OP_LD, 4, line, 4'b0010));
    drain();
    send(stimulus::coalesced(OP_LD, 5, line, 4'b1111));
    send(stimulus::coalesced(OP_LD_BYPASS, 6, stimulus::make_line(14, 'h91), 4'b1111));
    send(stimulus::coalesced(OP_LD_BYPASS, 7, line, 4'b0001));
    drain();
    expect_seen(SEEN_BYPASS_VALID);
    expect_reject(REJECT_BYPASS, 2);
    expect_reject(REJECT_CLOSED);
  endtask

  task automatic test_fence();
    begin_test("fence");
    for (int k = 0; k < 6; k++)
      send(stimulus::coalesced(OP_LD, k, stimulus::make_line(k * 9, 'ha0 + k), 4'b1111));
    drain();
    latency_min = 40;
    latency_max = 40;
    send(stimulus::coalesced(OP_LD, 7, stimulus::make_line(60, 'ha9), 4'b0011));
    send(stimulus::plain_access(ACCESS_FENCE, OP_FENCE, 8));
    for (int k = 0; k < 6; k++)
      send(stimulus::coalesced(OP_LD, k, stimulus::make_line(k * 9, 'ha0 + k), 4'b0001));
    send(stimulus::coalesced(OP_LD, 9, stimulus::make_line(60, 'ha9), 4'b0001));
    drain();
    expect_seen(SEEN_FENCE_CLOSE);
    expect_seen(SEEN_FILL_CLOSED);
    expect_reject(REJECT_CLOSED);
  endtask

  // Back-to-back misses to one set write the tags the next access reads
  task automatic test_streaming_one_set();
    begin_test("streaming_one_set");
    latency_min = 2;
    latency_max = 20;
    for (int k = 0; k < 40; k++)
      send(stimulus::coalesced(OP_LD, k % 16, stimulus::make_line(17, 'hb0 + k % 10), 4'b1111));
    drain();
    replay_ready_pct = 60;
    for (int k = 0; k < 40; k++) begin
      send(stimulus::scattered(
           k % 7 == 0 ? OP_ST : OP_LD,
           k % 16,
           stimulus::make_line(
               17, 'hc0 + k % 6
           ),
           sector_mask_t'($urandom_range(
               15, 1))
           ));
    end
    drain();
    expect_seen(SEEN_SAME_SET_BACK_TO_BACK, 30);
    expect_seen(SEEN_VICTIM_VALID);
  endtask

  task automatic test_merge_during_replay();
    line_t first_line = stimulus::make_line(20, 'hd0);
    line_t second_line = stimulus::make_line(21, 'hd1);
    begin_test("merge_during_replay");
    replay_ready_pct = 25;
    latency_min = 10;
    latency_max = 10;
    for (int w = 0; w < 12; w++) send(stimulus::scattered(OP_LD, w, first_line, 4'b0001));
    wait_cycles(24);
    latency_min = 60;
    latency_max = 60;
    for (int w = 0; w < 12; w++)
      send(stimulus::scattered(OP_LD, w, second_line, 4'b0010 << (w % 3)));
    drain();
    expect_seen(SEEN_MERGE_WHILE_REPLAY, 4);
  endtask

  task automatic test_fill_errors();
    line_t line = stimulus::make_line(22, 'he0);
    begin_test("fill_errors");
    fill_error_pct = 100;
    send(stimulus::coalesced(OP_LD, 0, line, 4'b0011));
    drain();
    fill_error_pct = 0;

    // Protocol errors: free entry, sector not requested, sector arrived
    inject_q.push_back(stimulus::make_fill(5, 4'b0001, 1'b0));
    replay_ready_pct = 0;
    send(stimulus::coalesced(OP_LD, 1, line, 4'b0001));
    wait_cycles(30);
    inject_q.push_back(stimulus::make_fill(0, 4'b0100, 1'b0));
    inject_q.push_back(stimulus::make_fill(0, 4'b0001, 1'b0));
    inject_q.push_back(stimulus::make_fill(0, 4'b0000, 1'b0));
    wait_cycles(10);
    replay_ready_pct = 100;
    drain();
    expect_seen(SEEN_FILL_ERROR);
    expect_seen(SEEN_PROTOCOL, 3);
  endtask

  // A hold that is never claimed ends after its limit
  task automatic test_hold_limit();
    begin_test("hold_limit");
    latency_min = 1500;
    latency_max = 1500;
    for (int k = 0; k < WAYS; k++)
      send(stimulus::coalesced(OP_LD, k, stimulus::make_line(2, 'hf0 + k), 4'b0001));
    send(stimulus::coalesced(OP_LD, 30, stimulus::make_line(2, 'hf8), 4'b0001));
    for (int k = 0; k < 24; k++) begin
      send(stimulus::coalesced(OP_LD, 31, stimulus::make_line(2, 'h100 + k), 4'b0001));
      access_q.push_back(stimulus::plain_access(ACCESS_NONE, OP_LD, 31));
      wait_cycles(60);
    end
    drain();
    expect_seen(SEEN_HOLD_TIMEOUT);
    expect_reject(REJECT_HELD, 10);
  endtask

  // A hold keeps one entry, one waiter and one way of the holder's set, and
  // other warps allocate from the rest
  task automatic test_hold_keeps_one();
    begin_test("hold_keeps_one");

    // Entries: the warp after the last entry is rejected with the table
    // full and holds, others then take every entry but the last
    latency_min = 100;
    latency_max = 100;
    for (int k = 0; k < PRT_ENTRIES + 8; k++)
      send(stimulus::coalesced(OP_LD, k, stimulus::make_line(k, 'h500), 4'b0001));
    settle();
    wait_cycles(140);
    for (int k = 0; k < PRT_ENTRIES + 2; k++) begin
      send(stimulus::coalesced(OP_LD, k < PRT_ENTRIES ? k : k + 8, stimulus::make_line(k, 'h501),
                               4'b0001));
    end
    send(stimulus::coalesced(OP_LD, PRT_ENTRIES, stimulus::make_line(PRT_ENTRIES, 'h500),
                             4'b0001));
    drain();
    expect_reject(REJECT_ENTRY);
    expect_seen(SEEN_OTHER_ALLOC_IN_HOLD, PRT_ENTRIES - 1);
    expect_seen(SEEN_HOLD_KEPT_ENTRY);
    expect_seen(SEEN_HOLD_END);
    expect_seen(SEEN_HOLD_PASS);

    // Waiters: one line with four waiters returns early, fifteen with four
    // each stay out
    reset_unit();
    latency_min = 200;
    latency_max = 200;
    for (int w = 0; w < 4; w++)
      send(stimulus::coalesced(OP_LD, w, stimulus::make_line(50, 'h510), 4'b0001 << w));
    settle();
    latency_min = 3000;
    latency_max = 3000;
    for (int k = 0; k < 15; k++) begin
      for (int w = 0; w < 4; w++)
        send(stimulus::coalesced(OP_LD, w + 4, stimulus::make_line(k, 'h511), 4'b0001 << w));
    end
    send(stimulus::coalesced(OP_LD, 44, stimulus::make_line(0, 'h511), 4'b0001));
    settle();
    wait_cycles(200);
    for (int w = 0; w < 4; w++)
      send(stimulus::coalesced(OP_LD, w + 8, stimulus::make_line(w + 1, 'h511), 4'b0001));
    send(stimulus::coalesced(OP_LD, 44, stimulus::make_line(0, 'h511), 4'b0001));
    drain();
    expect_reject(REJECT_WAITER);
    expect_seen(SEEN_HOLD_KEPT_WAITER);
    expect_seen(SEEN_HOLD_END);

    // Ways: one way of set 5 frees early, the holder's set keeps it from
    // another warp's miss, and a miss in set 6 goes ahead
    reset_unit();
    latency_min = 60;
    latency_max = 60;
    send(stimulus::coalesced(OP_LD, 0, stimulus::make_line(5, 'h520), 4'b0001));
    settle();
    latency_min = 3000;
    latency_max = 3000;
    for (int k = 1; k < WAYS; k++)
      send(stimulus::coalesced(OP_LD, k, stimulus::make_line(5, 'h520 + k), 4'b0001));
    settle();
    send(stimulus::coalesced(OP_LD, 9, stimulus::make_line(5, 'h530), 4'b0001));
    settle();
    wait_cycles(80);
    send(stimulus::coalesced(OP_LD, 10, stimulus::make_line(5, 'h531), 4'b0001));
    send(stimulus::coalesced(OP_LD, 11, stimulus::make_line(6, 'h531), 4'b0001));
    send(stimulus::coalesced(OP_LD, 9, stimulus::make_line(5, 'h530), 4'b0001));
    drain();
    expect_reject(REJECT_WAY);
    expect_seen(SEEN_HOLD_KEPT_WAY);
    expect_seen(SEEN_OTHER_ALLOC_IN_HOLD);
    expect_seen(SEEN_HOLD_END);
  endtask

  // Every waiting warp gets the hold in turn from the last holder, however
  // late its reject came, and a fresh resource reject does not jump ahead
  task automatic test_hold_rotation();
    warp_t expected[$] = '{3, 5, 9, 40, 1, 3};
    begin_test("hold_rotation");

    // Set 7 reserved for longer than the whole test, every other entry for
    // 200 cycles in the other sets
    latency_min = 20000;
    latency_max = 20000;
    for (int k = 0; k < WAYS; k++)
      send(stimulus::coalesced(OP_LD, 20 + k, stimulus::make_line(7, 'h540 + k), 4'b0001));
    settle();
    latency_min = 200;
    latency_max = 200;
    for (int k = 0; k < PRT_ENTRIES - WAYS; k++) begin
      send(stimulus::coalesced(OP_LD, 24 + k % 24, stimulus::make_line(
           8 + k / (SETS - 1) * SETS + k % (SETS - 1), 'h541), 4'b0001));
    end
    settle();

    // Warp 3 holds, and 9, 1 and 5 wait behind it with REJECT_HELD
    send(stimulus::coalesced(OP_LD, 3, stimulus::make_line(40, 'h542), 4'b0001));
    send(stimulus::coalesced(OP_LD, 9, stimulus::make_line(41, 'h542), 4'b0001));
    send(stimulus::coalesced(OP_LD, 1, stimulus::make_line(42, 'h542), 4'b0001));
    send(stimulus::coalesced(OP_LD, 5, stimulus::make_line(43, 'h542), 4'b0001));
    settle();
    wait_cycles(260);

    // Warp 3 completes, and warp 40 is rejected for a way right after. The
    // hold goes to 5, then 9 and 40, then wraps to 1 and 3.
    send(stimulus::coalesced(OP_LD, 3, stimulus::make_line(40, 'h542), 4'b0001));
    send(stimulus::coalesced(OP_LD, 40, stimulus::make_line(7, 'h550), 4'b0001));
    send(stimulus::coalesced(OP_LD, 3, stimulus::make_line(7, 'h551), 4'b0001));
    wait_cycles(5 * (HOLD_LIMIT + 2));
    if (model.holders.size() < expected.size()) begin
      fail($sformatf("%0d holds, wanted %0d", model.holders.size(), expected.size()));
    end else begin
      for (int k = 0; k < expected.size(); k++) begin
        if (model.holders[k] != expected[k]) begin
          fail($sformatf("hold %0d went to warp %0d, expected %0d", k, model.holders[k],
                         expected[k]));
        end
      end
    end
    expect_seen(SEEN_HOLD_PASS, 5);
    expect_seen(SEEN_HOLD_TIMEOUT, 4);
    if (model.longest_wait > (NUM_WARPS - 1) * (HOLD_LIMIT + 2)) begin
      fail($sformatf("a warp waited %0d cycles for the hold", model.longest_wait));
    end
  endtask

  task automatic test_other_kinds();
    line_t line = stimulus::make_line(23, 'h123);
    begin_test("other_kinds");
    send(stimulus::shared_access(OP_LD_SHARED, 1));
    send(stimulus::shared_access(OP_ST_SHARED, 2));
    send(stimulus::plain_access(ACCESS_NONE, OP_LD, 3));
    send(stimulus::plain_access(ACCESS_NONE, OP_INVALID, 4));
    send(stimulus::coalesced(OP_LD, 5, line, 4'b1111));
    send(stimulus::shared_access(OP_LD_SHARED, 6));
    drain();
    send(stimulus::coalesced(OP_ST, 7, line, 4'b1010));
    send(stimulus::coalesced(OP_ST, 7, stimulus::make_line(23, 'h124), 4'b1010));
    send(stimulus::coalesced(OP_LD, 8, line, 4'b1111));
    drain();
    expect_seen(SEEN_STORE_HIT);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic test_random(string name, int sets, int lines, int warps, int count);
    begin_test(name);
    replay_ready_pct = 70;
    access_gap_pct   = 20;
    latency_min      = 2;
    latency_max      = 120;
    fill_error_pct   = 3;
    for (int k = 0; k < count; k++) begin
      int pick = $urandom_range(99);
      int warp = $urandom_range(warps - 1);
      line_t line = stimulus::make_line(
          $urandom_range(sets - 1) * 5, 'h300 + $urandom_range(lines - 1)
      );
      sector_mask_t sectors = sector_mask_t'($urandom_range(15, 1));
      if (pick < 55) send(stimulus::scattered(OP_LD, warp, line, sectors));
      else if (pick < 70) send(stimulus::scattered(OP_ST, warp, line, sectors));
      else if (pick < 78) send(stimulus::scattered(OP_LD_BYPASS, warp, line, sectors));
      else if (pick < 86)
        send(stimulus::shared_access(pick < 82 ? OP_LD_SHARED : OP_ST_SHARED, warp));
      else if (pick < 95) send(stimulus::coalesced(OP_LD, warp, line, 4'b1111));
      else if (pick < 97) send(stimulus::plain_access(ACCESS_NONE, OP_LD, warp));
      else if (pick < 98) send(stimulus::plain_access(ACCESS_FENCE, OP_FENCE, warp));
      else begin
        // An empty fill is a protocol error on a free or complete entry and
        // changes nothing on any other, so it never starves a real read
        inject_q.push_back(stimulus::make_fill($urandom_range(PRT_ENTRIES - 1), '0, 1'b0));
      end
      if (access_q.size() > 8) do @(posedge clk); while (access_q.size() > 2);
    end
    drain();
    expect_seen(SEEN_MERGE);
    expect_seen(SEEN_RETIRE, 10);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    model                 = new();
    trace                 = $test$plusargs("trace");
    rst_n                 = 1'b0;
    running               = 1'b0;
    co_tag_valid_c        = 1'b0;
    co_tag_access_c       = '0;
    co_tag_fill_valid_c   = 1'b0;
    co_tag_fill_c         = '0;
    co_prt_replay_ready_c = 1'b0;

    test_hit_miss();
    test_merge();
    test_partial_line();
    test_reject_ways();
    test_reject_entries();
    test_reject_waiters();
    test_reject_closed();
    test_reject_complete();
    test_store_pending_fill();
    test_victim_reserved();
    test_bypass();
    test_fence();
    test_streaming_one_set();
    test_merge_during_replay();
    test_fill_errors();
    test_hold_limit();
    test_hold_keeps_one();
    test_hold_rotation();
    test_other_kinds();
    test_reset_mid();
    test_random("random_crowded", 2, 7, 6, RANDOM_ACCESSES);
    test_random("random_wide", 12, 5, 48, RANDOM_ACCESSES);

    for (int k = 0; k < REJECT_CAUSES; k++) begin
      if (model.reject_seen[k] == 0) fail($sformatf("reject cause %0d never seen", k));
    end
    for (int k = 0; k < SEEN_COUNT; k++) begin
      $display("case %-28s %0d", seen_e'(k), model.seen[k]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
