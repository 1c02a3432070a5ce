// ============================================================================
// yws_l1_rules.svh : directed L1 tests of contention and error rules
// ============================================================================

  localparam int SOURCE_REQUEST = 0;
  localparam int SOURCE_FILL = 1;
  localparam int SOURCE_ACK = 2;
  localparam int SOURCES = 3;
  localparam int ERROR_WARP = 9;
  localparam int ERROR_LANE = NUM_LANES > 3 ? 3 : NUM_LANES - 1;
  localparam int ERROR_ENTRY = 7;
  // The 10-bit write count stops giving slots MEM_DEPTH below its top, 1,015
  // at the default depth
  localparam longint WRITE_LIMIT = 1023 - longint'(MEM_DEPTH);
  localparam longint WRITE_SLACK = longint'(MEM_DEPTH);

  int    error_tag = 0;
  addr_t error_address = 32'h0600_0035;

  // ==========================================================================
  // Cycle alignment
  // ==========================================================================

  // Calls made just after an edge reach every model before its next drive
  task automatic sync_edge();
    @(posedge clk);
    #1;
  endtask

  task automatic until_cycle(longint target);
    if (cycle > target) error($sformatf("event planned for cycle %0d, now %0d", target, cycle));
    while (cycle < target) sync_edge();
  endtask

  // ==========================================================================
  // Request shapes
  // ==========================================================================

  // Word of a lane when a run of words has more words than lanes, so that
  // the lanes still reach its first and its last word
  function automatic int spread_word(int lane, int lanes, int words);
    return lanes > 1 ? lane * (words - 1) / (lanes - 1) : 0;
  endfunction

  // Lanes on consecutive words of a line from a first word
  function automatic l1_req_t words_request(int warp, int tag, logic [OPCODE_W-1:0] opcode,
                                            addr_t line, int first, int count);
    l1_req_t req;
    int      lanes;
    lanes = count < NUM_LANES ? count : NUM_LANES;
    req   = strided(warp, tag, opcode, line + addr_t'(4 * first), 4, lane_range(0, lanes - 1));
    for (int lane = 0; lane < lanes; lane++) begin
      req.addr[lane] = line + addr_t'(4 * (first + spread_word(lane, lanes, count)));
    end
    return req;
  endfunction

  // Lanes of one run of a two-run request, count or half the lanes
  function automatic int run_lanes(int count);
    return 2 * count <= NUM_LANES ? count : NUM_LANES / 2;
  endfunction

  // Lanes on two runs of words of one line
  function automatic l1_req_t two_runs(int warp, int tag, logic [OPCODE_W-1:0] opcode, addr_t line,
                                       int first, int second, int count);
    l1_req_t req;
    int      lanes;
    lanes = run_lanes(count);
    req   = strided(warp, tag, opcode, line, 4, lane_range(0, 2 * lanes - 1));
    for (int lane = 0; lane < lanes; lane++) begin
      req.addr[lane]         = line + addr_t'(4 * (first + spread_word(lane, lanes, count)));
      req.addr[lanes + lane] = line + addr_t'(4 * (second + spread_word(lane, lanes, count)));
    end
    return req;
  endfunction

  // Other agents write every word of a line
  task automatic rewrite_line(addr_t base);
    for (int word = 0; word < NUM_BANKS; word++) mem_preload(base + addr_t'(4 * word), next_data());
  endtask

  task automatic expect_writebacks(string what, longint count);
    if (count_writebacks != count) begin
      error($sformatf("%s: %0d writebacks, expected %0d", what, count_writebacks, count));
    end
  endtask

  // ==========================================================================
  // FENCE against open entries
  // ==========================================================================

  // A FENCE closes an entry whose fills are pending and clears the sectors
  // it has already filled. Loads after it see what other agents wrote.
  task automatic test_fence_open_entry();
    addr_t   base;
    addr_t   other;
    knobs_directed();
    base  = line_base(40, 5);
    other = line_base(41, 5);
    preload_line(base);
    preload_line(other);
    clear_counters();

    // One entry, sector 0 read and filled, sector 2 read and held
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;
    issue(words_request(0, 0, OPCODE_LD, base, 0, 8));
    wait_accepted(DRAIN);
    issue(words_request(1, 0, OPCODE_LD, base, 16, 8));
    wait_accepted(DRAIN);
    wait_for("reads of the entry", DRAIN, count_mem_reads, 2);
    if (mem_log[0].req.id != mem_log[1].req.id) error("set-up: the two reads name two entries");
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = 4'b0100;
    wait_for("fill of sector 0", DRAIN, count_fills, 1);
    wait_cycles(20);
    expect_writebacks("entry not complete", 0);

    // Another agent writes the line after both reads arrived
    rewrite_line(base);
    issue(new_request(2, 0, OPCODE_FENCE, '1));
    wait_accepted(DRAIN);

    // Loads after the FENCE are rejected while the closed entry waits
    issue(two_runs(3, 0, OPCODE_LD, base, 0, 16, 8));
    expect_reject("closed by the FENCE", 3, 0, lane_range(0, 15));
    wait_cycles(20);
    fill_hold_line.delete();
    wait_idle(DRAIN);
    check_reg_range("REJECTS[CLOSED]", reject_addr(REJECT_CLOSED), 1, 64'hFFFF_FFFF);
    check_reg("MEM_READS", ADDR_MEM_READS, 3);

    // A FENCE waiting for a write lets a fill make its line valid, then
    // clears it
    clear_counts();
    ack_hold = 1;
    issue(words_request(5, 0, OPCODE_ST, line_base(42, 5), 0, 4));
    wait_for("store write", DRAIN, writes_received, 1);
    fill_hold_line[other[ADDR_W-1:OFFSET_W]] = '1;
    issue(strided(6, 0, OPCODE_LD, other, 4, '1));
    wait_for("read of the line", DRAIN, count_mem_reads, 1);
    rewrite_line(other);
    issue(new_request(7, 0, OPCODE_FENCE, '1));
    issue(strided(8, 0, OPCODE_LD, other, 4, '1));
    wait_cycles(20);
    fill_hold_line.delete();
    wait_warp_idle(6, DRAIN);
    wait_cycles(40);
    if (find_accept(7, 0, 0) >= 0) error("FENCE accepted with its store not acknowledged");
    if (find_accept(8, 0, 0) >= 0) error("load behind the FENCE accepted before it");
    ack_hold = 0;
    wait_idle(DRAIN);
    check_fence_after_acks(7, 0, ack_log[0]);
  endtask

  // ==========================================================================
  // Victim line and an earlier hit
  // ==========================================================================

  // Hits on every way of a set, then misses that take every way with fills
  // answered at once. The hits read the old lines.
  task automatic test_victim_after_hit();
    localparam int SET = 45;
    addr_t   old_line[WAYS];
    addr_t   new_line[WAYS];
    addr_t   swap;
    addr_t   hits[$];
    addr_t   misses[$];
    addr_t   mixed[$];
    int      per_line;
    int      lanes;
    int      hit_lanes;
    int      miss_lanes;
    knobs_directed();
    mem_latency_min = 0;
    mem_latency_max = 0;
    fill_reorder    = 0;
    for (int way = 0; way < WAYS; way++) begin
      old_line[way] = line_base(SET, 10 + way);
      new_line[way] = line_base(SET, 20 + way);
      preload_line(old_line[way]);
      preload_line(new_line[way]);
    end
    // With fewer lanes than ways the lines take several requests, from
    // warps of their own so that they still go back to back
    lanes      = NUM_LANES >= WAYS ? NUM_LANES : WAYS;
    per_line   = lanes / WAYS;
    hit_lanes  = NUM_LANES >= WAYS ? NUM_LANES / WAYS : 1;
    miss_lanes = NUM_LANES - hit_lanes >= WAYS ? NUM_LANES - hit_lanes : WAYS;

    for (int pass = 0; pass < 4; pass++) begin
      // Every sector of the lines to hit made valid
      for (int way = 0; way < WAYS; way++) warm_line(way, old_line[way]);
      clear_counters();
      wb_ready_hold_low = pass % 2 == 0;

      // Hits first, in a request of their own or ahead in the same request
      hits.delete();
      misses.delete();
      mixed.delete();
      if (pass < 2) begin
        for (int lane = 0; lane < lanes; lane++) begin
          hits.push_back(old_line[lane / per_line] + addr_t'(4 * ((lane * 5 + pass) % NUM_BANKS)));
          misses.push_back(new_line[lane / per_line] + addr_t'(4 * ((lane * 3) % NUM_BANKS)));
        end
        issue_lanes('{0, 3, 4, 5}, pass, OPCODE_LD, hits, 1'b1);
        issue_lanes('{1, 6, 7, 8}, pass, OPCODE_LD, misses, 1'b1);
      end else begin
        for (int lane = 0; lane < hit_lanes + miss_lanes; lane++) begin
          if (lane < hit_lanes) begin
            mixed.push_back(old_line[pass % WAYS] + addr_t'(4 * ((lane * 7) % NUM_BANKS)));
          end else begin
            mixed.push_back(new_line[(lane - hit_lanes) % WAYS] + addr_t'(4 * (lane % NUM_BANKS)));
          end
        end
        issue_lanes('{2, 9, 10, 11}, pass, OPCODE_LD, mixed, 1'b1);
      end
      wait_cycles(150);
      wb_ready_hold_low = 0;
      wait_idle(DRAIN);
      check_reg_range("SECTOR_HITS", ADDR_SECTOR_HITS, 1, 64'hFFFF_FFFF);
      check_reg("MEM_READS", ADDR_MEM_READS, WAYS);

      // The lines just loaded are hit in the next pass
      for (int way = 0; way < WAYS; way++) begin
        swap          = old_line[way];
        old_line[way] = new_line[way];
        new_line[way] = swap;
      end
    end
  endtask

  // ==========================================================================
  // Fill against an access on its line
  // ==========================================================================

  // A miss, then a store, a load, a bypass load or a FENCE sent one cycle
  // later on every pass, so that its decision meets the read, the fill, the
  // replay and the retired entry. Before the FENCE another agent writes the
  // line, and the load after it must not find the old data valid.
  task automatic test_fill_race_sweep();
    localparam int LATENCY = 12;
    localparam int FIRST_OFFSET = 4;
    localparam int LAST_OFFSET = LATENCY + 20;
    localparam int PASSES = LAST_OFFSET - FIRST_OFFSET + 1;
    string  kinds[4] = '{"store", "load", "bypass load", "FENCE"};
    addr_t  base;
    longint read_cycle;
    int     pass;
    int     index;
    int     rejected;
    knobs_directed();
    mem_latency_min = LATENCY;
    mem_latency_max = LATENCY;
    fill_reorder    = 0;
    pass            = 0;

    for (int kind = 0; kind < 4; kind++) begin
      rejected = 0;
      for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
        base = line_base(pass % SETS, 200 + pass / SETS);
        preload_line(base);
        clear_counts();
        issue(words_request(0, pass % TAGS, OPCODE_LD, base, 0, WORDS_PER_SECTOR));
        wait_for("read", DRAIN, count_mem_reads, 1);
        read_cycle = mem_log[0].cycle;
        if (kind == 3) rewrite_line(base);
        sync_edge();
        until_cycle(read_cycle + longint'(offset));
        case (kind)
          0: issue(words_request(1, pass % TAGS, OPCODE_ST, base, 0, 4));
          1: issue(words_request(1, pass % TAGS, OPCODE_LD, base, 2, 12));
          2: issue(words_request(1, pass % TAGS, OPCODE_LD_BYPASS, base, 4, 8));
          default: issue(new_request(1, pass % TAGS, OPCODE_FENCE, '1));
        endcase
        wait_idle(DRAIN);
        index = find_accept(1, pass % TAGS, 0);
        if (index >= 0 && accept_log[index].accept.reject != '0) rejected++;

        // The line as memory holds it
        issue(words_request(2, pass % TAGS, OPCODE_LD, base, 0, 2 * WORDS_PER_SECTOR));
        wait_idle(DRAIN);
        pass++;
      end

      // Loads meet the entry between its completion and its retirement, and
      // bypass loads meet it at any time before it retires
      $display("[%0d] %s: %0d of %0d passes rejected", cycle, kinds[kind], rejected, PASSES);
      if ((kind == 1 || kind == 2) && (rejected == 0 || rejected == PASSES)) begin
        error($sformatf("%s sweep did not straddle the life of the entry", kinds[kind]));
      end
    end
  endtask

  // ==========================================================================
  // Fills of closed entries
  // ==========================================================================

  // Two reads of one entry filled in either order with a store between the
  // fills, then a bypass load that closes a valid line
  task automatic test_closed_entry_fills();
    addr_t   base;
    addr_t   bypassed;
    l1_req_t req;
    longint  target;
    knobs_directed();
    clear_counters();

    for (int order = 0; order < 2; order++) begin
      base = line_base(50 + order, 6);
      preload_line(base);
      clear_counts();
      fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;
      issue(words_request(0, order, OPCODE_LD, base, 0, 8));
      wait_accepted(DRAIN);
      issue(words_request(1, order, OPCODE_LD, base, 16, 8));
      wait_accepted(DRAIN);
      wait_for("reads of the entry", DRAIN, count_mem_reads, 2);

      // First fill, and the entry stays incomplete
      fill_hold_line[base[ADDR_W-1:OFFSET_W]] = order == 0 ? 4'b0100 : 4'b0001;
      wait_for("first fill", DRAIN, count_fills, 1);
      wait_cycles(30);
      expect_writebacks("one fill of two", 0);

      // A store to both sectors closes the entry
      target = writes_received + 1;
      issue(two_runs(2, order, OPCODE_ST, base, 0, 16, 4));
      wait_for("store write", DRAIN, writes_received, target);
      send(words_request(3, order, OPCODE_LD, base, 4, 4));
      expect_reject("closed by a store", 3, order, lane_range(0, 3));

      fill_hold_line.delete();
      wait_idle(DRAIN);

      // Sector 0 was read again for the rejected load, sector 2 misses
      issue(two_runs(4, order, OPCODE_LD, base, 0, 16, 8));
      wait_idle(DRAIN);
    end
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 2);

    // Bypass load on a valid line gives it a closed entry
    bypassed = line_base(52, 6);
    preload_line(bypassed);
    warm_line(5, bypassed);
    clear_counters();
    clear_counts();
    fill_hold_line[bypassed[ADDR_W-1:OFFSET_W]] = '1;
    issue(words_request(6, 0, OPCODE_LD_BYPASS, bypassed, 8, 8));
    wait_accepted(DRAIN);
    send(words_request(7, 0, OPCODE_LD, bypassed, 24, 8));
    expect_reject("valid sector of a bypassed line", 7, 0, lane_range(0, 7));
    send(words_request(8, 0, OPCODE_LD_BYPASS, bypassed, 16, 8));
    expect_reject("bypass on a closed entry", 8, 0, lane_range(0, 7));
    target = writes_received + 1;
    issue(two_runs(9, 0, OPCODE_ST, bypassed, 8, 24, 4));
    wait_for("store write", DRAIN, writes_received, target);
    wait_cycles(20);
    fill_hold_line.delete();
    wait_idle(DRAIN);
    check_reg_range("REJECTS[CLOSED]", reject_addr(REJECT_CLOSED), 1, 64'hFFFF_FFFF);
    check_reg_range("REJECTS[BYPASS]", reject_addr(REJECT_BYPASS), 1, 64'hFFFF_FFFF);

    // Sector 0 stays valid and sector 3 was read again for the rejected load.
    // Both bypass loads left their sectors invalid.
    clear_counters();
    req = strided(10, 0, OPCODE_LD, bypassed, 4 * LANE_STEP, '1);
    issue(req);
    wait_idle(DRAIN);
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS,
              32'($countones(sector_mask(req, bypassed) & 4'b1001)));
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES,
              32'($countones(sector_mask(req, bypassed) & 4'b0110)));
  endtask

  // ==========================================================================
  // Unacknowledged write limit
  // ==========================================================================

  // With no acknowledgement, stores stop once the write limit is passed, and
  // a FENCE behind them waits for every acknowledgement
  task automatic test_write_ack_limit();
    localparam int STORES = 1100;
    l1_req_t req;
    longint  outstanding;
    longint  peak;
    longint  received;
    longint  quiet;
    knobs_directed();
    mem_latency_min = 2;
    mem_latency_max = 8;
    clear_counters();
    clear_counts();
    ack_hold = 1;

    for (int index = 0; index < STORES; index++) begin
      req = new_request(index % NUM_WARPS, 0, OPCODE_ST, 1);
      req.addr[0] = line_base(index % SETS, 300 + index / SETS) + addr_t'(4 * (index % NUM_BANKS));
      req.data[0] = next_data();
      send(req);
    end
    issue(new_request(0, 1, OPCODE_FENCE, '1));
    send(words_request(1, 1, OPCODE_LD, line_base(0, 300), 0, NUM_BANKS));

    // Writes stop at the limit
    peak     = 0;
    received = -1;
    quiet    = 0;
    while (quiet < 300) begin
      @(posedge clk);
      outstanding = writes_received - count_acks;
      if (outstanding > peak) peak = outstanding;
      if (writes_received == received) quiet++;
      else quiet = 0;
      received = writes_received;
    end
    $display("[%0d] %0d writes outstanding with acknowledgements held", cycle, peak);
    if (peak < WRITE_LIMIT + 1 || peak > WRITE_LIMIT + 1 + WRITE_SLACK) begin
      error($sformatf("%0d writes outstanding with acknowledgements held, expected %0d to %0d",
                      peak, WRITE_LIMIT + 1, WRITE_LIMIT + 1 + WRITE_SLACK));
    end
    if (find_accept(0, 1, 0) >= 0) error("FENCE accepted with writes not acknowledged");

    // Acknowledgements drain, and the stores behind the limit go out
    ack_hold = 0;
    while (!u_requester.accepts_done() || count_acks < longint'(STORES)) begin
      @(posedge clk);
      outstanding = writes_received - count_acks;
      if (outstanding > peak) begin
        peak = outstanding;
        if (peak > WRITE_LIMIT + 1 + WRITE_SLACK) error($sformatf("%0d writes outstanding", peak));
      end
      if (cycle - last_progress > 2000) hang("stores behind the write limit");
    end
    wait_idle(DRAIN);
    check_fence_after_acks(0, 1, ack_log[STORES-1]);
    check_reg("MEM_WRITES", ADDR_MEM_WRITES, STORES);
    check_reg("ERROR_COUNT[ACK_PROTOCOL]", error_count_addr(ERROR_ACK_PROTOCOL), 0);
    check_reg("ERROR_COUNT[ACK]", error_count_addr(ERROR_ACK), 0);
    check_reg_range("FENCE_WAIT", ADDR_FENCE_WAIT, 300, 64'hFFFF_FFFF);
  endtask

  // ==========================================================================
  // Errors of several sources
  // ==========================================================================

  // A misaligned load lane, a fill for an entry with no read, and an
  // acknowledgement with no write
  task automatic fire_error(int source);
    l1_req_t  req;
    l1_fill_t fill;
    case (source)
      SOURCE_REQUEST: begin
        error_tag = (error_tag + 1) % TAGS;
        req = new_request(ERROR_WARP, error_tag, OPCODE_LD, 1 << ERROR_LANE);
        req.addr[ERROR_LANE] = error_address;
        issue(req);
      end
      SOURCE_FILL: begin
        fill         = '0;
        fill.id      = entry_t'(ERROR_ENTRY);
        fill.sectors = 4'b0001;
        foreach (fill.data[word]) fill.data[word] = next_data();
        u_mem.inject_fill(fill);
      end
      default: u_mem.inject_ack(1'b0);
    endcase
  endtask

  function automatic error_cause_e source_cause(int source);
    case (source)
      SOURCE_REQUEST: return ERROR_MISALIGNED;
      SOURCE_FILL:    return ERROR_FILL_PROTOCOL;
      default:        return ERROR_ACK_PROTOCOL;
    endcase
  endfunction

  task automatic check_source_log(int source);
    if (source == SOURCE_REQUEST) begin
      check_error_log(ERROR_MISALIGNED, ERROR_WARP, error_tag, ERROR_LANE, error_address, 1, 1);
    end else begin
      check_error_log(source_cause(source), 0, 0, 0, '0, 1, 1);
    end
  endtask

  // Log empty and the interrupt low before the next event
  task automatic empty_log();
    wait_idle(DRAIN);
    clear_errors();
    wait_cycles(4);
    if (l1_irq_error_x !== 1'b0) error("error interrupt high after the log was cleared");
  endtask

  // Cycles from the call that makes an error to the rise of the interrupt,
  // which comes one cycle after the log takes the error
  task automatic error_delay(int source, output longint delay);
    error_cause_e cause;
    longint       start;
    empty_log();
    sync_edge();
    start = cycle;
    fire_error(source);
    delay = -1;
    for (int waited = 0; waited < 200 && delay < 0; waited++) begin
      sync_edge();
      if (l1_irq_error_x === 1'b1) delay = cycle - start;
    end
    cause = source_cause(source);
    if (delay < 0) begin
      error($sformatf("%s never raised the interrupt", cause.name()));
      delay = 0;
    end
    check_source_log(source);
    $display("[%0d] %s: interrupt %0d cycles after the event", cycle, cause.name(), delay);
  endtask

  // Events placed so that each reaches the log at base plus its offset.
  // The earliest is logged, and of those in one cycle the request error,
  // then the fill error.
  task automatic errors_together(longint delay[SOURCES], int offset[SOURCES], bit fired[SOURCES],
                                 ref int counts[ERROR_CAUSES]);
    string        names[SOURCES] = '{"request", "fill", "acknowledge"};
    string        text;
    error_cause_e cause;
    longint       base;
    longint       at  [SOURCES];
    int           first;
    empty_log();
    sync_edge();
    base  = cycle + 4;
    first = -1;
    for (int source = 0; source < SOURCES; source++) begin
      at[source] = base + longint'(offset[source]) - delay[source] + longint'(SOURCES * 40);
      if (fired[source]) begin
        counts[int'(source_cause(source))]++;
        if (first < 0 || offset[source] < offset[first]) first = source;
      end
    end
    fork
      if (fired[SOURCE_REQUEST]) begin
        until_cycle(at[SOURCE_REQUEST]);
        fire_error(SOURCE_REQUEST);
      end
      if (fired[SOURCE_FILL]) begin
        until_cycle(at[SOURCE_FILL]);
        fire_error(SOURCE_FILL);
      end
      if (fired[SOURCE_ACK]) begin
        until_cycle(at[SOURCE_ACK]);
        fire_error(SOURCE_ACK);
      end
    join
    wait_idle(DRAIN);
    cause = source_cause(first);
    text = "";
    for (int source = 0; source < SOURCES; source++) begin
      if (fired[source]) text = {text, $sformatf(" %s at %0d", names[source], offset[source])};
    end
    $display("[%0d] errors reach the log:%s, %s expected", cycle, text, cause.name());
    check_source_log(first);
    check_error_counts(counts);
  endtask

  // Acknowledge error swept across an ERROR_CLEAR. An error is either
  // logged after the clear or raised the interrupt before it, never lost.
  task automatic error_clear_sweep(ref int counts[ERROR_CAUSES]);
    localparam longint SPAN = 8;
    logic [31:0] info;
    longint      base;
    bit          seen;
    int          logged;
    int          cleared;
    logged  = 0;
    cleared = 0;
    for (longint offset = -SPAN; offset <= SPAN; offset++) begin
      empty_log();
      sync_edge();
      base = cycle;
      seen = 0;
      counts[ERROR_ACK_PROTOCOL]++;
      fork
        begin
          until_cycle(base + SPAN + 2);
          apb_write(ADDR_CTRL, CTRL_CLEAR_ERRORS);
        end
        begin
          until_cycle(base + SPAN + 2 + offset);
          fire_error(SOURCE_ACK);
        end
        begin
          until_cycle(base + SPAN + 2 + offset);
          repeat (int'(4 * SPAN)) begin
            sync_edge();
            if (l1_irq_error_x === 1'b1) seen = 1;
          end
        end
      join
      settle();
      apb_read(ADDR_ERROR_INFO, info);
      if (info[31]) begin
        logged++;
        if (info[30:28] != 3'(ERROR_ACK_PROTOCOL)) begin
          error($sformatf("clear at offset %0d: ERROR_INFO %h, expected ACK_PROTOCOL", offset,
                          info));
        end
        if (l1_irq_error_x !== 1'b1) error($sformatf("clear at offset %0d: interrupt low", offset));
      end else begin
        cleared++;
        if (!seen) begin
          error($sformatf("acknowledge error %0d cycles from ERROR_CLEAR neither logged nor raised",
                          offset));
        end
      end
    end
    $display("[%0d] clear sweep: %0d errors logged after the clear, %0d cleared", cycle, logged,
             cleared);
    if (logged == 0 || cleared == 0) error("clear sweep did not straddle the clear");
    check_error_counts(counts);
  endtask

  task automatic test_errors_same_cycle();
    longint delay[SOURCES];
    int     offset[SOURCES];
    bit     fired[SOURCES];
    int     counts[ERROR_CAUSES];
    knobs_directed();
    counts = '{default: 0};

    // Each source alone
    for (int source = 0; source < SOURCES; source++) begin
      error_delay(source, delay[source]);
      counts[int'(source_cause(source))]++;
    end
    check_error_counts(counts);

    // Pairs one cycle apart either way and in one cycle
    for (int low = 0; low < SOURCES; low++) begin
      for (int high = low + 1; high < SOURCES; high++) begin
        for (int shift = -1; shift <= 1; shift++) begin
          fired = '{default: 0};
          offset = '{default: 0};
          fired[low] = 1;
          fired[high] = 1;
          offset[high] = shift;
          errors_together(delay, offset, fired, counts);
        end
      end
    end

    // All three, in one cycle and with the winner held back by one
    fired = '{default: 1};
    offset = '{0, 0, 0};
    errors_together(delay, offset, fired, counts);
    offset = '{1, 0, 0};
    errors_together(delay, offset, fired, counts);
    offset = '{1, 1, 0};
    errors_together(delay, offset, fired, counts);

    error_clear_sweep(counts);
    empty_log();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_rules(string name, output bit found);
    found = 1;
    case (name)
      "fence_open_entry": test_fence_open_entry();
      "victim_after_hit": test_victim_after_hit();
      "fill_race_sweep": test_fill_race_sweep();
      "closed_entry_fills": test_closed_entry_fills();
      "write_ack_limit": test_write_ack_limit();
      "errors_same_cycle": test_errors_same_cycle();
      default: found = 0;
    endcase
  endtask
