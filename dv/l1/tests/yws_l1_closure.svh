// ============================================================================
// yws_l1_closure.svh : further directed L1 tests of limits, stalls and races
// ============================================================================

  localparam int CLOSURE_LATENCY = 20;
  localparam int CLOSURE_SLOW = 1_000_000;

  // ==========================================================================
  // Fills beside a stream of accesses
  // ==========================================================================

  // Load of one access on a warm line, lanes spread over the given words.
  // With fewer lanes than words the lanes keep a fixed spacing, so that the
  // rotation moves lanes but not the banks and sectors they cover.
  function automatic l1_req_t spread_load(int warp, int tag, addr_t line, int first, int words,
                                          int rotate);
    l1_req_t req;
    int      step;
    step = words > NUM_LANES ? words / NUM_LANES : 1;
    req  = new_request(warp, tag, OPCODE_LD, '1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = line + addr_t'(4 * (first + ((lane + rotate) * step) % words));
    end
    return req;
  endfunction

  // Fill waits seen on the port while a test watches
  bit     fill_watch = 0;
  longint fill_waits = 0;

  always @(posedge clk) begin
    if (fill_watch && mem_l1_fill_valid_m === 1'b1 && l1_mem_fill_ready_m === 1'b0) fill_waits++;
  end

  // Hit loads one per cycle from many warps, with misses mixed into the first
  // half. In the first pass the hits use only the banks of sector 0 and the
  // fills only those of sector 3, so every fill can go beside an access. In
  // the other passes every access and every fill covers all 32 banks, so each
  // fill waits out its limit and then takes a cycle alone. The last pass sends
  // its misses in bursts of four, so the fill buffer fills and ready drops.
  task automatic test_fill_pair_force();
    // Every hit holds a memory slot from C, and below four slots the hits
    // cannot go every cycle (two slots give one hit every other cycle). C
    // then goes idle, each fill goes alone at once and the buffer never fills.
    localparam bit BURST_FILLS_BUFFER = MEM_DEPTH >= 4;
    // Hits and misses keep to sets of their own, so no miss evicts a line
    // that the stream hits
    localparam int HIT_LINES = SETS < 32 ? SETS / 2 : 16;
    localparam int MISS_SETS = SETS < 32 ? SETS / 2 : 16;
    localparam int MISS_WRAPS = 16 / MISS_SETS;
    localparam int HIT_WARPS = 40;
    localparam int ROUNDS = 6;
    localparam int MISS_WARPS = 4;
    localparam int PASSES = 3;
    addr_t   hit_line[HIT_LINES];
    addr_t   miss_line;
    l1_req_t req;
    int      hits;
    int      misses;
    int      hit_sectors;
    int      miss_sectors;
    int      miss_words;
    bit      miss_here;
    longint  fills_done;
    longint  stream_end;
    knobs_directed();
    mem_latency_min = CLOSURE_LATENCY;
    mem_latency_max = CLOSURE_LATENCY;
    fill_reorder    = 0;

    // Lines to hit
    for (int line = 0; line < HIT_LINES; line++) begin
      hit_line[line] = line_base(line, 120);
      preload_line(hit_line[line]);
      warm_issue(line % 8, 7, hit_line[line]);
    end
    wait_idle(DRAIN);

    for (int pass = 0; pass < PASSES; pass++) begin
      clear_counters();
      clear_counts();
      hits         = 0;
      misses       = 0;
      hit_sectors  = 0;
      miss_sectors = 0;
      miss_words = pass == 0 ? WORDS_PER_SECTOR : NUM_BANKS;
      fill_waits = 0;
      fill_watch = 1;

      for (int round = 0; round < ROUNDS; round++) begin
        for (int warp = 1; warp <= HIT_WARPS; warp++) begin
          if (pass == 0) req = spread_load(warp, round, hit_line[(warp + round) % HIT_LINES], 0,
                                           WORDS_PER_SECTOR, warp);
          else req = spread_load(warp, round, hit_line[(warp + round) % HIT_LINES], 0, NUM_BANKS,
                                 warp + round);
          issue(req);
          hits++;
          hit_sectors += sector_count(req);

          for (int miss = 0; miss < MISS_WARPS; miss++) begin
            if (pass < 2) miss_here = warp == (miss + 1) * HIT_WARPS / MISS_WARPS;
            else miss_here = warp == HIT_WARPS / 2;
            if (round >= ROUNDS / 2 || !miss_here) continue;
            miss_line = line_base(HIT_LINES + misses % MISS_SETS,
                                  121 + 2 * MISS_WRAPS * pass + misses / MISS_SETS);
            preload_line(miss_line);
            req = spread_load(HIT_WARPS + 1 + miss, round, miss_line, NUM_BANKS - miss_words,
                              miss_words, round);
            issue(req);
            misses++;
            miss_sectors += sector_count(req);
          end
        end
      end

      // Every fill is written while the stream still runs
      wait_for("fills", DRAIN, count_fills, longint'(misses));
      fills_done = cycle;
      wait_accepted(DRAIN);
      stream_end = last_request_cycle;
      wait_idle(DRAIN);
      fill_watch = 0;
      $display("[%0d] pass %0d: %0d hits, %0d misses, fills by %0d, requests by %0d, %0d waits",
               cycle, pass, hits, misses, fills_done, stream_end, fill_waits);
      if (fills_done >= stream_end) begin
        error($sformatf("pass %0d: fills taken at %0d, after the access stream ended at %0d", pass,
                        fills_done, stream_end));
      end
      if (pass == 2 && fill_waits == 0) begin
        if (BURST_FILLS_BUFFER) error("set-up: fill buffer never full in the burst pass");
        else $display("[%0d] fill buffer full not expected at memory FIFO depth %0d", cycle,
                      MEM_DEPTH);
      end

      check_reg("MEM_READS", ADDR_MEM_READS, 32'(misses));
      check_reg("FILLS", ADDR_FILLS, 32'(misses));
      check_reg("REPLAYS", ADDR_REPLAYS, 32'(misses));
      check_reg("ACCESSES", ADDR_ACCESSES, 32'(hits + 2 * misses));
      check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 32'(miss_sectors));
      check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 32'(hit_sectors));
    end
  endtask

  // ==========================================================================
  // Progress hold running out
  // ==========================================================================

  // First accept of a warp with no lane rejected, from a log index on
  function automatic int clean_accept(int warp, int from);
    for (int index = from; index < accept_log.size(); index++) begin
      if (int'(accept_log[index].req.warp) == warp && accept_log[index].accept.reject == '0) begin
        return index;
      end
    end
    return -1;
  endfunction

  task automatic wait_clean_accept(string what, int warp, int max_cycles, output int index);
    int waited;
    waited = 0;
    index  = clean_accept(warp, 0);
    while (index < 0) begin
      if (waited++ >= max_cycles) hang($sformatf("%s: warp %0d never accepted", what, warp));
      @(posedge clk);
      index = clean_accept(warp, 0);
    end
  endtask

  // The holder does not resend, so the entry kept for it stays free until
  // the hold limit. The next warp in turn resends at once and is refused
  // until the hold passes to it. The last warp stays quiet meanwhile, since
  // between two holds nothing is kept and any warp may take the free entry.
  // Then both remaining warps resend at once. The entry retires, and the hold
  // gives it to the last warp first and to the old holder after it.
  task automatic test_hold_expire();
    localparam int FILLER = 0;
    localparam int HOLDER = 5;
    localparam int NEXT = 9;
    localparam int LAST = 20;
    // Two round trips of a resend
    localparam int RESEND_SLACK = 32;
    addr_t   lines[$];
    int      index;
    int      next_rejects;
    longint  holder_send;
    longint  holder_accept;
    longint  next_done;
    longint  last_done;
    longint  holder_done;
    longint  latest;
    knobs_directed();
    resend_delay[HOLDER] = CLOSURE_SLOW;
    resend_delay[LAST]   = CLOSURE_SLOW;

    // Every entry taken, one line per set
    for (int entry = 0; entry < PRT_ENTRIES; entry++) begin
      lines.push_back(line_base(entry, 110));
      fill_hold_line[line_number(lines[entry])] = '1;
    end
    issue_lanes('{FILLER, 1, 2, 3, 4, 6, 7, 8}, 0, OPCODE_LD, lines, 1'b1);
    wait_accepted(DRAIN);
    clear_counters();
    clear_counts();

    // Holder rejected for an entry, then the two others
    issue(strided(HOLDER, 0, OPCODE_LD, line_base(40, 111), 4, '1));
    expect_reject("holder", HOLDER, 0, '1);
    index         = find_accept(HOLDER, 0, 0);
    holder_send   = accept_log[index].send_cycle;
    holder_accept = accept_log[index].cycle;
    issue(strided(NEXT, 0, OPCODE_LD, line_base(41, 111), 4, '1));
    issue(strided(LAST, 0, OPCODE_LD, line_base(42, 111), 4, '1));
    expect_reject("next warp", NEXT, 0, '1);
    expect_reject("last warp", LAST, 0, '1);

    // One entry retires and is kept for the holder until its hold runs out
    fill_hold_line.delete(line_number(line_base(0, 110)));
    wait_clean_accept("freed entry", NEXT, 4 * HOLD_LIMIT, index);
    next_done    = accept_log[index].cycle;
    next_rejects = 0;
    for (int entry = 0; entry < index; entry++) begin
      if (int'(accept_log[entry].req.warp) == NEXT) next_rejects++;
    end
    latest = holder_accept + 2 + longint'(HOLD_LIMIT) + 2 + longint'(RESEND_SLACK);
    $display("[%0d] warp %0d accepted %0d cycles after the holder's request, %0d rejects", cycle,
             NEXT, next_done - holder_send, next_rejects);
    if (next_done <= holder_send + longint'(HOLD_LIMIT)) begin
      error($sformatf("warp %0d took the kept entry at %0d, holder sent at %0d, hold limit %0d",
                      NEXT, next_done, holder_send, HOLD_LIMIT));
    end
    if (next_done > latest) begin
      error($sformatf("warp %0d accepted at %0d, hold passed to it by %0d at the latest", NEXT,
                      next_done, latest - longint'(RESEND_SLACK)));
    end
    if (next_rejects < 2) error("set-up: next warp was not refused while the hold ran");

    // The entry goes round the last warp, then the old holder
    resend_delay[HOLDER] = 0;
    resend_delay[LAST]   = 0;
    wait_clean_accept("entry after the next warp", LAST, DRAIN, index);
    last_done = accept_log[index].cycle;
    wait_clean_accept("entry after the last warp", HOLDER, DRAIN, index);
    holder_done = accept_log[index].cycle;
    $display("[%0d] warp %0d in at %0d, warp %0d in at %0d, holder in at %0d", cycle, NEXT,
             next_done, LAST, last_done, holder_done);
    if (holder_done < last_done) begin
      error($sformatf("holder in at %0d, before warp %0d at %0d, which waited longer", holder_done,
                      LAST, last_done));
    end

    check_reg_range("REJECTS[HELD]", reject_addr(REJECT_HELD), 1, 64'hFFFF_FFFF);
    check_rejects(REJECT_ENTRY, 1, 1 << REJECT_HELD);
    fill_hold_line.delete();
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // Writeback port held until the records run out
  // ==========================================================================

  function automatic longint load_lanes_accepted();
    longint lanes;
    lanes = 0;
    foreach (accept_log[index]) begin
      if (is_load(accept_log[index].req.opcode)) begin
        lanes += longint'(popcount(accept_log[index].req.mask & ~accept_log[index].accept.reject));
      end
    end
    return lanes;
  endfunction

  // Hits, misses, two-line loads and shared loads in conflict pile up behind
  // a writeback port held low until the block stops accepting. Fills still go
  // in while the replays wait for records.
  task automatic test_wb_stall_records();
    localparam int WARPS = 24;
    localparam int SHARED_WARP = 30;
    localparam int STALL_QUIET = 200;
    addr_t   warm[8];
    addr_t   fresh;
    l1_req_t req;
    int      sent;
    longint  accepted;
    longint  fills_stalled;
    knobs_directed();
    for (int line = 0; line < 8; line++) begin
      warm[line] = line_base(50 + line, 130);
      preload_line(warm[line]);
      issue(strided(line, 7, OPCODE_LD, warm[line], 4, '1));
    end
    set_window(warp_t'(SHARED_WARP), 20, 8);
    shared_fill(SHARED_WARP, 0, 256);
    wait_idle(DRAIN);
    clear_counts();

    // Four shapes of load with the port held
    wb_ready_hold_low = 1;
    sent = 0;
    for (int warp = 0; warp < WARPS; warp++) begin
      case (warp % 4)
        0: begin
          fresh = line_base(warp, 131);
          preload_line(fresh);
          req = strided(warp, 0, OPCODE_LD, fresh, 4, '1);
        end
        1: req = spread_load(warp, 0, warm[warp % 8], 0, NUM_BANKS, warp);
        2: begin
          req = spread_load(warp, 0, warm[warp % 8], 0, NUM_BANKS, warp);
          for (int lane = NUM_LANES / 2; lane < NUM_LANES; lane++) begin
            req.addr[lane] = warm[(warp + 1) % 8] + addr_t'(4 * lane);
          end
        end
        default: begin
          req = new_request(SHARED_WARP, warp / 4, OPCODE_LD_SHARED, '1);
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            req.addr[lane] = addr_t'(LINE_BYTES * (lane % 4) + 4 * ((lane / 4 + warp) % NUM_BANKS));
          end
        end
      endcase
      issue(req);
      sent++;
    end

    // Accepts stop, and the reads already sent are still filled
    wait_for("first accept", DRAIN, count_accepts, 1);
    while (cycle - last_accept_cycle < longint'(STALL_QUIET)) begin
      if (cycle - last_request_cycle > longint'(DRAIN)) hang("requests never stopped");
      @(posedge clk);
    end
    accepted      = count_accepts;
    fills_stalled = count_fills;
    $display("[%0d] %0d of %0d loads accepted with the writeback port held, %0d of %0d filled",
             cycle, accepted, sent, fills_stalled, count_mem_reads);
    if (accepted >= longint'(sent)) error("set-up: every load accepted with the port held");
    if (count_writebacks != 0) error("writeback taken with ready held low");
    if (fills_stalled != count_mem_reads) begin
      error($sformatf("%0d of %0d reads filled while the writeback port was held", fills_stalled,
                      count_mem_reads));
    end

    // Released, every accepted lane comes back once
    wb_ready_hold_low = 0;
    wait_idle(DRAIN);
    if (count_wb_lanes != load_lanes_accepted()) begin
      error($sformatf("%0d lanes written back, %0d load lanes accepted", count_wb_lanes,
                      load_lanes_accepted()));
    end
  endtask

  // ==========================================================================
  // Merge into an entry with one fill in
  // ==========================================================================

  // The entry reads sectors 0 and 2, and sector 0 arrives. A load then hits
  // sector 0 and merges its sector 1 lanes, adding a third read.
  task automatic test_merge_partial_fill();
    addr_t base;
    knobs_directed();
    base = line_base(34, 150);
    preload_line(base);
    clear_counters();
    clear_counts();

    fill_hold_line[line_number(base)] = '1;
    issue(words_request(0, 0, OPCODE_LD, base, 0, 8));
    wait_accepted(DRAIN);
    issue(words_request(1, 0, OPCODE_LD, base, 16, 8));
    wait_accepted(DRAIN);
    wait_for("reads of the entry", DRAIN, count_mem_reads, 2);
    fill_hold_line[line_number(base)] = 4'b0100;
    wait_for("fill of sector 0", DRAIN, count_fills, 1);
    wait_cycles(20);
    expect_writebacks("entry not complete", 0);

    // Hit on the arrived sector, merge on a new one
    fill_hold_line[line_number(base)] = 4'b0110;
    issue(two_runs(2, 0, OPCODE_LD, base, 0, 8, 8));
    wait_accepted(DRAIN);
    wait_for("read of sector 1", DRAIN, count_mem_reads, 3);
    wait_cycles(40);
    if (count_wb_lanes != longint'(run_lanes(8))) begin
      error($sformatf("%0d lanes written back with the entry incomplete, expected %0d hit lanes",
                      count_wb_lanes, run_lanes(8)));
    end
    foreach (accept_log[index]) begin
      if (accept_log[index].accept.reject != '0) error("load rejected on an incomplete entry");
    end
    if (mem_log[0].req.sectors != 4'b0001 || mem_log[1].req.sectors != 4'b0100 ||
        mem_log[2].req.sectors != 4'b0010 || mem_log[1].req.id != mem_log[0].req.id ||
        mem_log[2].req.id != mem_log[0].req.id) begin
      error("entry did not read sectors 0, 2 and 1 in that order under one id");
    end

    // Sector 1 arrives, then sector 2 completes the entry
    fill_hold_line[line_number(base)] = 4'b0100;
    wait_for("fill of sector 1", DRAIN, count_fills, 2);
    wait_cycles(20);
    if (count_wb_lanes != longint'(run_lanes(8))) error("replay before the entry was complete");
    fill_hold_line.delete();
    wait_idle(DRAIN);
    check_reg("MERGES", ADDR_MERGES, 2);
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 1);
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 3);
    check_reg("FILLS", ADDR_FILLS, 3);
    check_reg("REPLAYS", ADDR_REPLAYS, 3);
  endtask

  // ==========================================================================
  // Reset in a busy state
  // ==========================================================================

  // Reset while a FENCE waits, while a warp holds, with the writeback records
  // full and with the memory request port stalled, and with an acknowledgement
  // driven through the reset. Requests still queued in the testbench go after
  // the reset. A line made valid before the reset misses afterwards, and a
  // FENCE waits for no write from before it.
  task automatic test_reset_busy();
    localparam int STATES = 4;
    localparam int HOLDER = 5;
    string   names[STATES] = '{"a FENCE waiting", "a hold running", "the records full",
                               "the memory port stalled"};
    addr_t   line;
    addr_t   probe;
    addr_t   lines[$];
    l1_req_t req;
    knobs_directed();

    for (int state = 0; state < STATES; state++) begin
      line  = line_base(60 + state, 140);
      probe = line_base(60 + state, 145);
      preload_line(line);
      preload_line(probe);
      warm_issue(47, 7, line);
      warm_issue(46, 7, probe);
      wait_idle(DRAIN);
      clear_counts();

      case (state)
        0: begin
          ack_hold = 1;
          send(strided(0, 0, OPCODE_ST, line_base(59, 141), 4, '1));
          wait_for("store write", DRAIN, writes_received, 1);
          send(new_request(1, 0, OPCODE_FENCE, '1));
          send(strided(2, 0, OPCODE_LD, line, 4, '1));
          wait_cycles(60);
          if (find_accept(1, 0, 0) >= 0) error("set-up: FENCE accepted with its store waiting");
        end
        1: begin
          resend_delay[HOLDER] = CLOSURE_SLOW;
          lines.delete();
          for (int entry = 0; entry < PRT_ENTRIES; entry++) begin
            lines.push_back(line_base(entry, 142));
            fill_hold_line[line_number(lines[entry])] = '1;
          end
          issue_lanes('{0, 7, 8, 10, 11, 12, 13, 14}, 0, OPCODE_LD, lines, 1'b0);
          wait_accepted(DRAIN);
          send(strided(HOLDER, 0, OPCODE_LD, line_base(40, 143), 4, '1));
          wait_for("holder reject", DRAIN, count_rejected_accepts, 1);
          send(strided(6, 0, OPCODE_LD, line_base(41, 143), 4, '1));
          wait_cycles(40);
        end
        2: begin
          wb_ready_hold_low = 1;
          for (int warp = 0; warp < 16; warp++) begin
            send(spread_load(warp, 0, line, 0, NUM_BANKS, warp));
          end
          wait_for("first accept", DRAIN, count_accepts, 1);
          while (cycle - last_accept_cycle < 100) @(posedge clk);
          if (u_requester.accepts_done()) error("set-up: every load accepted with the port held");
        end
        default: begin
          mem_ready_hold_low = 1;
          for (int warp = 0; warp < 24; warp++) begin
            send(strided(warp, 0, warp % 2 == 0 ? OPCODE_LD : OPCODE_ST, line_base(warp, 144), 4,
                         '1));
          end
          wait_cycles(100);
          if (submitted.size() == 0 && u_requester.queued(23) == 0) begin
            error("set-up: no request left queued in the testbench");
          end
        end
      endcase

      $display("[%0d] reset with %s", cycle, names[state]);
      reset_assert();
      ack_in_reset         = 1;
      ack_hold             = 0;
      wb_ready_hold_low    = 0;
      mem_ready_hold_low   = 0;
      resend_delay[HOLDER] = 0;
      fill_hold_line.delete();
      wait_cycles(pick_range(1, 10));
      reset_release();
      wait_cycles(3);
      ack_in_reset = 0;
      wait_idle(DRAIN);

      // Nothing from before the reset survives
      clear_counters();
      req = strided(3, 1, OPCODE_LD, probe, 4 * LANE_STEP, '1);
      issue(req);
      wait_idle(DRAIN);
      check_reg("SECTOR_MISSES after reset", ADDR_SECTOR_MISSES, 32'(sector_count(req)));
      issue(new_request(4, 1, OPCODE_FENCE, '1));
      wait_idle(DRAIN);
      check_reg("FENCE_WAIT after reset", ADDR_FENCE_WAIT, 0);
      check_reg("ERROR_COUNT[FILL_PROTOCOL]", error_count_addr(ERROR_FILL_PROTOCOL), 0);
      check_reg("ERROR_COUNT[ACK_PROTOCOL]", error_count_addr(ERROR_ACK_PROTOCOL), 0);
    end
  endtask

  // ==========================================================================
  // Replay written back with a resend of the same tag
  // ==========================================================================

  // A load waits on line A and has its lanes on line B rejected by a closed
  // entry. Its resend hits B and stays unaccepted while the A waiter is
  // replayed, so both can leave in one writeback. Either grouping is legal,
  // so the count of transfers is only reported.
  task automatic test_resend_gather();
    localparam int WARP = 12;
    localparam int TAG = 3;
    addr_t   line_a;
    addr_t   line_b;
    l1_req_t req;
    int      first;
    int      writebacks;
    knobs_directed();
    line_a = line_base(36, 160);
    line_b = line_base(37, 160);
    preload_line(line_a);
    preload_line(line_b);
    resend_delay[WARP] = CLOSURE_SLOW;

    // Line B gets a closed entry
    fill_hold_line[line_number(line_b)] = '1;
    issue(words_request(20, 0, OPCODE_LD, line_b, 0, 4));
    wait_accepted(DRAIN);
    issue(words_request(21, 0, OPCODE_ST, line_b, 28, 4));
    wait_for("store write", DRAIN, writes_received, 1);

    // Lanes 0 to 7 wait on A, lanes 8 to 15 are rejected on B (half the
    // lanes each below 16 lanes)
    fill_hold_line[line_number(line_a)] = '1;
    req = two_runs(WARP, TAG, OPCODE_LD, line_a, 0, 0, 8);
    for (int lane = run_lanes(8); lane < 2 * run_lanes(8); lane++) begin
      req.addr[lane] = line_b + addr_t'(4 * lane);
    end
    issue(req);
    expect_reject("lanes on the closed entry", WARP, TAG,
                  lane_range(run_lanes(8), 2 * run_lanes(8) - 1));
    first = find_accept(WARP, TAG, 0);

    // B retires and is loaded again
    fill_hold_line.delete(line_number(line_b));
    wait_warp_idle(20, DRAIN);
    issue(strided(22, 0, OPCODE_LD, line_b, 4, '1));
    wait_warp_idle(22, DRAIN);

    // Resend hits B and waits on the accept port while A fills and replays
    accept_ready_hold_low = 1;
    resend_delay[WARP]    = 0;
    wait_for("resend", DRAIN, count_requests, longint'(accept_log.size()) + 1);
    wait_cycles(20);
    writebacks = int'(count_writebacks);
    fill_hold_line.delete();
    wait_cycles(60);
    accept_ready_hold_low = 0;
    wait_idle(DRAIN);
    $display("[%0d] waiting lanes and resend written back in %0d transfers", cycle,
             count_writebacks - longint'(writebacks));
    if (find_accept(WARP, TAG, first + 1) < 0) error("set-up: no resend of the rejected lanes");
  endtask

  // ==========================================================================
  // Accept port held until the accept FIFO is full
  // ==========================================================================

  // Shared and global stores, then shared loads, sent with accept ready held
  // low. The block decides ACCEPT_DEPTH requests, holds the next ones in
  // intake and fills the request queue behind them, then stops returning
  // credits. No load lane is written back before its accept is taken.
  task automatic test_accept_stall_full();
    localparam int SHARED_STORES = 12;
    localparam int GLOBAL_STORES = 4;
    localparam int LOADS = 4;
    localparam int QUIET = 100;
    longint held;
    longint low;
    longint high;
    int     warp;
    knobs_directed();
    for (warp = 0; warp < SHARED_STORES + GLOBAL_STORES + LOADS; warp++) begin
      set_window(warp_t'(warp), 6, 2);
    end
    clear_counters();
    clear_counts();

    accept_ready_hold_low = 1;
    warp = 0;
    for (int index = 0; index < SHARED_STORES; index++) begin
      issue(strided(warp, 0, OPCODE_ST_SHARED, addr_t'(4 * (index % 8)), 4, '1));
      warp++;
    end
    for (int index = 0; index < GLOBAL_STORES; index++) begin
      issue(strided(warp, 0, OPCODE_ST, line_base(38 + index, 170), 4, '1));
      warp++;
    end
    for (int index = 0; index < LOADS; index++) begin
      issue(strided(warp, 0, OPCODE_LD_SHARED, addr_t'(4 * index), 4, '1));
      warp++;
    end

    // Requests stop once every accept slot and credit is taken
    wait_for("first request", DRAIN, count_requests, 1);
    while (cycle - last_request_cycle < longint'(QUIET)) @(posedge clk);
    // The C, A2 and A1 registers can each hold a request past the queue
    held = count_requests;
    low  = longint'(ACCEPT_DEPTH) + longint'(REQ_DEPTH);
    high = low + 3;
    $display("[%0d] %0d requests sent with the accept port held, %0d credits left", cycle, held,
             u_requester.credits_held());
    if (held < low || held > high) begin
      error($sformatf("%0d requests sent with the accept port held, expected %0d to %0d", held,
                      low, high));
    end
    if (count_accepts != 0 || count_writebacks != 0) error("transfer with accept ready held low");

    accept_ready_hold_low = 0;
    wait_idle(DRAIN);
    check_reg("REQUESTS[ST_SHARED]", requests_addr(int'(OP_ST_SHARED)), SHARED_STORES);
    check_reg("REQUESTS[ST]", requests_addr(int'(OP_ST)), GLOBAL_STORES);
    check_reg("MEM_WRITES", ADDR_MEM_WRITES, GLOBAL_STORES);
  endtask

  // ==========================================================================
  // Shared conflicts of every degree, drawn at random
  // ==========================================================================

  // For every N from 1 to the lane count, in a random order, a store and
  // then a load in which N lanes name N rows of one bank and the other lanes
  // name those rows in other banks, on a random window through a random
  // offset. Each request takes exactly N passes.
  task automatic test_shared_conflict_random();
    localparam int ROWS = 32;
    l1_req_t req;
    int      degrees[NUM_LANES];
    int      order[NUM_LANES];
    int      rows[ROWS];
    int      warp;
    int      degree;
    int      bank;
    int      other;
    int      slot;
    int      row;
    addr_t   offset;
    knobs_directed();
    warp = $urandom_range(NUM_WARPS - 1);
    set_window(warp_t'(warp), $urandom_range(256 - ROWS), ROWS);
    shared_fill(warp, 0, ROWS * NUM_BANKS);
    foreach (degrees[index]) degrees[index] = index + 1;
    degrees.shuffle();

    foreach (degrees[index]) begin
      degree = degrees[index];
      bank   = $urandom_range(NUM_BANKS - 1);
      foreach (rows[entry]) rows[entry] = entry;
      rows.shuffle();
      for (int kind = 0; kind < 2; kind++) begin
        foreach (order[lane]) order[lane] = lane;
        order.shuffle();
        req     = new_request(warp, kind, kind == 0 ? OPCODE_ST_SHARED : OPCODE_LD_SHARED, '1);
        req.imm = addr_t'(4 * $urandom_range(1023));
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          slot = order[lane];
          if (slot < degree) begin
            other = bank;
            row   = rows[slot];
          end else begin
            other = (bank + 1 + $urandom_range(NUM_BANKS - 2)) % NUM_BANKS;
            row   = rows[$urandom_range(degree - 1)];
          end
          offset         = addr_t'(row * LINE_BYTES + 4 * other);
          req.addr[lane] = offset - req.imm;
          req.data[lane] = next_data();
        end
        shared_passes($sformatf("%0d-way %s in bank %0d", degree, kind == 0 ? "store" : "load",
                                bank), req, degree);
      end
    end
  endtask

  // ==========================================================================
  // Errors of every source against ERROR_CLEAR
  // ==========================================================================

  // Each source's error swept across an ERROR_CLEAR, centred on the cycle in
  // which it reaches the log. An error is either logged after the clear or
  // raised the interrupt before it, never lost.
  task automatic test_error_clear_sources();
    localparam longint SPAN = 6;
    longint      delay [SOURCES];
    int          counts[ERROR_CAUSES];
    logic [31:0] info;
    longint      clear_at;
    longint      fire_at;
    bit          seen;
    int          logged;
    int          cleared;
    knobs_directed();
    counts = '{default: 0};
    for (int source = 0; source < SOURCES; source++) begin
      error_delay(source, delay[source]);
      counts[int'(source_cause(source))]++;
    end

    for (int source = 0; source < SOURCES; source++) begin
      logged  = 0;
      cleared = 0;
      for (longint offset = -SPAN; offset <= SPAN; offset++) begin
        empty_log();
        sync_edge();
        clear_at = cycle + SPAN + delay[source] + 2;
        fire_at  = clear_at - delay[source] + offset;
        seen     = 0;
        counts[int'(source_cause(source))]++;
        fork
          begin
            until_cycle(clear_at);
            apb_write(ADDR_CTRL, CTRL_CLEAR_ERRORS);
          end
          begin
            until_cycle(fire_at);
            fire_error(source);
          end
          begin
            until_cycle(fire_at);
            repeat (int'(4 * SPAN + delay[source])) begin
              sync_edge();
              if (l1_irq_error_x === 1'b1) seen = 1;
            end
          end
        join
        settle();
        apb_read(ADDR_ERROR_INFO, info);
        if (info[31]) begin
          logged++;
          if (info[30:28] != 3'(source_cause(source))) begin
            error($sformatf("source %0d, offset %0d: ERROR_INFO %h after the clear", source,
                            offset, info));
          end
          if (l1_irq_error_x !== 1'b1) begin
            error($sformatf("source %0d, offset %0d: error logged, interrupt low", source, offset));
          end
        end else begin
          cleared++;
          if (!seen) begin
            error($sformatf("source %0d, offset %0d: error neither logged nor raised", source,
                            offset));
          end
        end
      end
      $display("[%0d] %s across the clear: %0d logged after it, %0d cleared", cycle,
               source_cause(source).name(), logged, cleared);
      if (logged == 0 || cleared == 0) error("clear sweep did not straddle the clear");
    end
    check_error_counts(counts);
    empty_log();
  endtask


  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_closure(string name, output bit found);
    found = 1;
    case (name)
      "fill_pair_force": test_fill_pair_force();
      "hold_expire": test_hold_expire();
      "wb_stall_records": test_wb_stall_records();
      "merge_partial_fill": test_merge_partial_fill();
      "reset_busy": test_reset_busy();
      "resend_gather": test_resend_gather();
      "accept_stall_full": test_accept_stall_full();
      "shared_conflict_random": test_shared_conflict_random();
      "error_clear_sources": test_error_clear_sources();
      default: found = 0;
    endcase
  endtask
