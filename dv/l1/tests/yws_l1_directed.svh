// ============================================================================
// yws_l1_directed.svh : directed L1 tests, included in tb_l1
// ============================================================================

  localparam int DRAIN = 50_000;
  localparam int HIT_LATENCY = 8;

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Tests name sets 0 to 63. With fewer sets the set number wraps and its
  // upper part goes into the tag, so every set number keeps a line of its own.
  localparam int SET_NAMES = 64;
  localparam int SET_WRAPS = SETS < SET_NAMES ? SET_NAMES / SETS : 1;

  function automatic addr_t line_base(int set, int high);
    return addr_t'(((high * SET_WRAPS + set / SETS) << (SET_W + OFFSET_W)) |
                   ((set % SETS) << OFFSET_W));
  endfunction

  function automatic word_t next_data();
    return yws_l1_lanes::next_data();
  endfunction

  function automatic l1_req_t new_request(int warp, int tag, logic [OPCODE_W-1:0] opcode,
                                          lane_mask_t mask);
    l1_req_t req;
    req        = '0;
    req.warp   = warp_t'(warp);
    req.tag    = tag_t'(tag);
    req.dst    = dst_t'(warp * 4 + tag);
    req.opcode = opcode;
    req.mask   = mask;
    return req;
  endfunction

  function automatic l1_req_t strided(int warp, int tag, logic [OPCODE_W-1:0] opcode, addr_t base,
                                      int stride, lane_mask_t mask);
    return yws_l1_lanes::strided(new_request(warp, tag, opcode, mask), base, stride);
  endfunction

  function automatic lane_mask_t lane_range(int low, int high);
    return yws_l1_lanes::range(low, high);
  endfunction

  // Loads carry the data they must return, shared stores update the words
  // that later loads expect
  task automatic issue(l1_req_t req);
    yws_l1_lanes::submit(req, 1'b1);
  endtask

  // ==========================================================================
  // Lane count
  // ==========================================================================

  // Word step that spreads the lanes over a whole line, 1 at 32 lanes
  localparam int LANE_STEP = NUM_LANES < NUM_BANKS ? NUM_BANKS / NUM_LANES : 1;

  // Sectors that the performed global lanes of a request name in one line
  function automatic sector_mask_t sector_mask(l1_req_t req, addr_t line);
    sector_mask_t sectors;
    addr_t        address;
    sectors = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      address = lane_address(req, lane);
      if (!req.mask[lane] || address[1:0] != 2'b00) continue;
      if (address[ADDR_W-1:OFFSET_W] == line[ADDR_W-1:OFFSET_W]) sectors[address[6:5]] = 1'b1;
    end
    return sectors;
  endfunction

  // Needed sectors of a request, summed over its lines
  function automatic int sector_count(l1_req_t req);
    bit    named[addr_t];
    addr_t address;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      address = lane_address(req, lane);
      if (req.mask[lane] && address[1:0] == 2'b00) named[{address[ADDR_W-1:5], 5'b0}] = 1;
    end
    return named.num();
  endfunction

  // Requests that a list of lane addresses takes, NUM_LANES to a request
  function automatic int lane_requests(int lanes);
    return (lanes + NUM_LANES - 1) / NUM_LANES;
  endfunction

  // Request k of a list goes from warp warps[k mod W] with tag
  // (tag + k div W) mod TAGS, so that a long list of warps sends one request
  // per cycle and a short one reuses tags only after TAGS requests a warp
  function automatic int lane_warp(int warps[$], int index);
    return warps[(index / NUM_LANES) % warps.size()];
  endfunction

  function automatic int lane_tag(int warps[$], int tag, int index);
    return (tag + (index / NUM_LANES) / warps.size()) % TAGS;
  endfunction

  function automatic lane_mask_t lane_bit(int index);
    return lane_mask_t'(1) << (index % NUM_LANES);
  endfunction

  // One lane on each address, in as many requests as the lane count needs.
  // At 32 lanes a list of up to 32 addresses is one request from warps[0].
  task automatic issue_lanes(int warps[$], int tag, logic [OPCODE_W-1:0] opcode,
                             addr_t address[$], bit check_data);
    l1_req_t req;
    int      first;
    for (int index = 0; index < lane_requests(address.size()); index++) begin
      first = index * NUM_LANES;
      req   = new_request(lane_warp(warps, first), lane_tag(warps, tag, first), opcode,
                          lane_range(0, address.size() - first - 1));
      for (int lane = 0; lane < NUM_LANES && first + lane < address.size(); lane++) begin
        req.addr[lane] = address[first + lane];
      end
      yws_l1_lanes::submit(req, check_data);
    end
  endtask

  // Accept of the request that carries lane index of a list
  task automatic wait_lane_accept(int warps[$], int tag, int index, int max_cycles,
                                  output accept_record_t record);
    wait_accept(lane_warp(warps, index), lane_tag(warps, tag, index), max_cycles, record);
  endtask

  // First reject of every request of a list, lanes low to high of the list
  // rejected and the others accepted
  task automatic expect_lane_rejects(string what, int warps[$], int tag, int lanes, int low,
                                     int high);
    lane_mask_t expected;
    for (int first = 0; first < lanes; first += NUM_LANES) begin
      expected = '0;
      for (int index = first; index < lanes && index < first + NUM_LANES; index++) begin
        if (index >= low && index <= high) expected |= lane_bit(index);
      end
      expect_reject(what, lane_warp(warps, first), lane_tag(warps, tag, first), expected);
    end
  endtask

  // ==========================================================================
  // Waits
  // ==========================================================================

  task automatic wait_for(string what, int max_cycles, ref longint count, input longint target);
    int waited;
    waited = 0;
    while (count < target) begin
      if (waited++ >= max_cycles) begin
        hang($sformatf("%s: %0d of %0d after %0d cycles", what, count, target, max_cycles));
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_warp_idle(int warp, int max_cycles);
    int waited;
    waited = 0;
    while (!u_requester.warp_idle(warp)) begin
      if (waited++ >= max_cycles) begin
        hang($sformatf("warp %0d not done after %0d cycles", warp, max_cycles));
      end
      @(posedge clk);
    end
  endtask

  // First accept of a warp and tag in the log, or -1
  function automatic int find_accept(int warp, int tag, int from);
    for (int index = from; index < accept_log.size(); index++) begin
      if (int'(accept_log[index].req.warp) == warp && int'(accept_log[index].req.tag) == tag) begin
        return index;
      end
    end
    return -1;
  endfunction

  task automatic wait_accept(int warp, int tag, int max_cycles, output accept_record_t record);
    int waited;
    int index;
    waited = 0;
    index  = find_accept(warp, tag, 0);
    while (index < 0) begin
      if (waited++ >= max_cycles) begin
        hang($sformatf("no accept for warp %0d tag %0d after %0d cycles", warp, tag, max_cycles));
      end
      @(posedge clk);
      index = find_accept(warp, tag, 0);
    end
    record = accept_log[index];
  endtask

  task automatic expect_reject(string what, int warp, int tag, lane_mask_t expected);
    accept_record_t record;
    wait_accept(warp, tag, DRAIN, record);
    if (record.accept.reject !== expected) begin
      error($sformatf("%s: warp %0d tag %0d first reject %h, expected %h", what, warp, tag,
                      record.accept.reject, expected));
    end
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Counters and the log are exact after 16 cycles with no transfer. Reads
  // taken while a test keeps traffic going only check lower bounds.
  task automatic settle();
    repeat (64) begin
      if (cycle - last_transfer > 16) break;
      @(posedge clk);
    end
  endtask

  task automatic clear_counters();
    settle();
    apb_write(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
  endtask

  task automatic clear_errors();
    settle();
    apb_write(ADDR_CTRL, CTRL_CLEAR_ERRORS);
  endtask

  task automatic check_reg(string name, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] value;
    settle();
    apb_read(addr, value);
    if (value !== expected) begin
      error($sformatf("%s (%03h) reads %0d (%h), expected %0d", name, addr, value, value,
                      expected));
    end
  endtask

  task automatic check_reg_range(string name, logic [11:0] addr, longint low, longint high);
    logic [31:0] value;
    settle();
    apb_read(addr, value);
    if (longint'(value) < low || longint'(value) > high) begin
      error($sformatf("%s (%03h) reads %0d, expected %0d to %0d", name, addr, value, low, high));
    end
  endtask

  function automatic logic [11:0] reject_addr(reject_cause_e cause);
    return ADDR_REJECTS + 12'(4 * int'(cause));
  endfunction

  function automatic logic [11:0] error_count_addr(error_cause_e cause);
    return ADDR_ERROR_COUNT + 12'(4 * int'(cause));
  endfunction

  function automatic logic [11:0] requests_addr(int op);
    return ADDR_REQUESTS + 12'(4 * op);
  endfunction

  // Rejects of one cause at least min, every other cause zero unless allowed
  task automatic check_rejects(reject_cause_e cause, int min, logic [REJECT_CAUSES-1:0] allowed);
    logic [31:0] value;
    settle();
    for (int other = 0; other < REJECT_CAUSES; other++) begin
      apb_read(ADDR_REJECTS + 12'(4 * other), value);
      if (other == int'(cause)) begin
        if (value < 32'(min)) begin
          error($sformatf("REJECTS[%s] %0d, expected at least %0d", cause.name(), value, min));
        end
      end else if (!allowed[other] && value != 0) begin
        error($sformatf("REJECTS[%0d] %0d, expected none", other, value));
      end
    end
  endtask

  task automatic check_error_log(error_cause_e cause, int warp, int tag, int lane, addr_t address,
                                 bit check_source, bit check_address);
    logic [31:0] info;
    logic [31:0] logged;
    settle();
    apb_read(ADDR_ERROR_INFO, info);
    apb_read(ADDR_ERROR_ADDR, logged);
    if (!info[31] || info[30:28] != 3'(cause)) begin
      error($sformatf("ERROR_INFO %h, expected a valid %s", info, cause.name()));
    end else if (check_source && (info[13:8] != 6'(warp) || info[23:16] != 8'(tag) ||
                                  info[4:0] != 5'(lane))) begin
      error($sformatf("ERROR_INFO %h, expected warp %0d tag %0d lane %0d", info, warp, tag, lane));
    end
    if (check_address && logged != address) begin
      error($sformatf("ERROR_ADDR %h, expected %h", logged, address));
    end
    if (l1_irq_error_x !== 1'b1) error("error interrupt low with an error logged");
  endtask

  task automatic check_error_counts(int expected[ERROR_CAUSES]);
    for (int cause = 0; cause < ERROR_CAUSES; cause++) begin
      check_reg($sformatf("ERROR_COUNT[%0d]", cause), ADDR_ERROR_COUNT + 12'(4 * cause),
                32'(expected[cause]));
    end
  endtask

  task automatic check_log_empty();
    logic [31:0] info;
    logic [31:0] logged;
    settle();
    apb_read(ADDR_ERROR_INFO, info);
    apb_read(ADDR_ERROR_ADDR, logged);
    if (info != 0 || logged != 0) begin
      error($sformatf("log empty, ERROR_INFO %h ERROR_ADDR %h", info, logged));
    end
    if (l1_irq_error_x !== 1'b0) error("error interrupt high with the log empty");
  endtask

  // ==========================================================================
  // Knobs and set-up
  // ==========================================================================

  function automatic void knobs_directed();
    mem_latency_min      = 10;
    mem_latency_max      = 40;
    mem_ready_percent    = 100;
    fill_reorder         = 1;
    wb_ready_percent     = 100;
    accept_ready_percent = 100;
    fill_error_percent   = 0;
    ack_error_percent    = 0;
    read_plusargs();
  endfunction

  task automatic preload_line(addr_t base);
    for (int word = 0; word < NUM_BANKS; word++) begin
      mem_preload(base + addr_t'(4 * word), next_data());
    end
  endtask

  // Loads of a whole line so that every sector is valid, one request at 32
  // lanes and consecutive words per request below that
  task automatic warm_issue(int warp, int tag, addr_t base);
    for (int first = 0; first < NUM_BANKS; first += NUM_LANES) begin
      issue(strided(warp, tag, OPCODE_LD, base + addr_t'(4 * first), 4,
                    lane_range(0, NUM_BANKS - first - 1)));
    end
  endtask

  task automatic warm_line(int warp, addr_t base);
    warm_issue(warp, 7, base);
    wait_idle(DRAIN);
  endtask

  // Every shared word a test reads is written first
  task automatic shared_fill(int warp, int first_word, int words);
    l1_req_t req;
    for (int start = 0; start < words; start += NUM_LANES) begin
      req = strided(warp, 0, OPCODE_ST_SHARED, addr_t'(4 * (first_word + start)), 4,
                    lane_range(0, words - start - 1));
      issue(req);
    end
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // Basic operation
  // ==========================================================================

  task automatic test_smoke();
    addr_t   base;
    l1_req_t req;
    knobs_directed();
    base = line_base(3, 5);
    preload_line(base);

    // Miss, then hit, then store and load again
    issue(strided(0, 0, OPCODE_LD, base, 4, '1));
    wait_idle(DRAIN);
    issue(strided(1, 0, OPCODE_LD, base, 4, '1));
    wait_idle(DRAIN);
    issue(strided(2, 0, OPCODE_ST, base, 4, lane_range(0, NUM_LANES / 2 - 1)));
    wait_idle(DRAIN);
    issue(strided(3, 0, OPCODE_LD, base, 4, '1));
    wait_idle(DRAIN);

    // Shared store and load
    set_window(4, 2, 4);
    issue(strided(4, 0, OPCODE_ST_SHARED, addr_t'(64), 4, '1));
    issue(strided(4, 1, OPCODE_LD_SHARED, addr_t'(64), 4, '1));
    wait_idle(DRAIN);
    req = strided(4, 2, OPCODE_LD_SHARED, addr_t'(64 + 4 * (NUM_LANES - 1)), -4, '1);
    issue(req);
    wait_idle(DRAIN);
  endtask

  task automatic test_ops_each();
    l1_req_t store;
    addr_t load_line;
    addr_t store_line;
    addr_t bypass_line;
    knobs_directed();
    load_line   = line_base(4, 1);
    store_line  = line_base(5, 1);
    bypass_line = line_base(6, 1);
    preload_line(load_line);
    preload_line(bypass_line);
    set_window(12, 1, 2);
    clear_counters();

    issue(strided(10, 0, OPCODE_LD, load_line, 4, '1));
    wait_idle(DRAIN);
    store = strided(11, 0, OPCODE_ST, store_line, 4, '1);
    issue(store);
    wait_idle(DRAIN);
    issue(strided(12, 0, OPCODE_ST_SHARED, addr_t'(0), 4, '1));
    wait_idle(DRAIN);
    issue(strided(12, 1, OPCODE_LD_SHARED, addr_t'(0), 4, '1));
    wait_idle(DRAIN);
    issue(strided(13, 0, OPCODE_LD_BYPASS, bypass_line, 4, '1));
    wait_idle(DRAIN);
    issue(new_request(14, 0, OPCODE_FENCE, '1));
    wait_idle(DRAIN);

    if (accept_log.size() != OPS) error($sformatf("%0d accepts", accept_log.size()));
    for (int op = 0; op < OPS; op++) begin
      check_reg($sformatf("REQUESTS[%0d]", op), requests_addr(op), 1);
    end
    check_reg("MEM_READS", ADDR_MEM_READS, 2);
    check_reg("MEM_WRITES", ADDR_MEM_WRITES, 1);
    check_reg("FILLS", ADDR_FILLS, 2);
    check_reg("ACCESSES", ADDR_ACCESSES, 8);
    check_reg("REPLAYS", ADDR_REPLAYS, 2);
    check_reg("CONFLICT_PASSES", ADDR_CONFLICT_PASSES, 0);
    check_reg("MERGES", ADDR_MERGES, 0);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mem_peek(store_line + addr_t'(4 * lane)) !== store.data[lane]) begin
        error($sformatf("store lane %0d not in memory", lane));
      end
    end
  endtask

  task automatic test_hit_basic();
    addr_t      base;
    l1_req_t    req;
    int         sectors;
    knobs_directed();
    base = line_base(8, 2);
    preload_line(base);
    warm_line(0, base);
    clear_counters();
    clear_counts();

    // Coalesced, reversed, broadcast and one sector, each alone on the block
    sectors = 0;
    for (int pattern = 0; pattern < 4; pattern++) begin
      case (pattern)
        0: req = strided(1, pattern, OPCODE_LD, base, 4, '1);
        1: req = strided(1, pattern, OPCODE_LD, base + 124, -4 * LANE_STEP, '1);
        2: req = strided(1, pattern, OPCODE_LD, base + 40, 0, '1);
        default: req = strided(1, pattern, OPCODE_LD, base + 64, 4, lane_range(0, 7));
      endcase
      sectors += sector_count(req);
      issue(req);
      wait_idle(DRAIN);
      if (last_wb_valid_cycle - last_request_cycle != longint'(HIT_LATENCY)) begin
        error($sformatf("hit pattern %0d: writeback valid %0d cycles after the request",
                        pattern, last_wb_valid_cycle - last_request_cycle));
      end
    end
    if (count_writebacks != 4) error($sformatf("%0d writebacks for 4 hit loads", count_writebacks));

    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 32'(sectors));
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 0);
    check_reg("MEM_READS", ADDR_MEM_READS, 0);
    check_reg("ACCESSES", ADDR_ACCESSES, 4);
    check_reg("REPLAYS", ADDR_REPLAYS, 0);
  endtask

  task automatic test_miss_basic();
    addr_t   line_one;
    addr_t   line_two;
    addr_t   line_three;
    l1_req_t req;
    knobs_directed();
    line_one   = line_base(9, 3);
    line_two   = line_base(10, 3);
    line_three = line_base(11, 3);
    clear_counters();

    // One sector of a cold line
    issue(strided(0, 0, OPCODE_LD, line_one + 32, 4, lane_range(0, 7)));
    wait_idle(DRAIN);
    if (mem_log.size() != 1 || mem_log[0].req.write || mem_log[0].req.sectors != 4'b0010 ||
        mem_log[0].req.line != line_one[ADDR_W-1:OFFSET_W]) begin
      error("one-sector miss did not send one read of sector 1");
    end
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 1);
    check_reg("FILLS", ADDR_FILLS, 1);
    check_reg("REPLAYS", ADDR_REPLAYS, 1);

    // The same sector again hits
    issue(strided(1, 0, OPCODE_LD, line_one + 32, 4, lane_range(0, 7)));
    wait_idle(DRAIN);
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 1);
    check_reg("MEM_READS", ADDR_MEM_READS, 1);

    // Two lines in one request, the lower half of one and the upper of the other
    req = new_request(2, 0, OPCODE_LD, '1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = (lane < NUM_LANES / 2 ? line_two : line_three) +
          addr_t'(4 * LANE_STEP * lane);
    end
    issue(req);
    wait_idle(DRAIN);
    if (mem_log.size() != 3 || mem_log[1].req.sectors != sector_mask(req, line_two) ||
        mem_log[1].req.line != line_two[ADDR_W-1:OFFSET_W] ||
        mem_log[2].req.sectors != sector_mask(req, line_three) ||
        mem_log[2].req.line != line_three[ADDR_W-1:OFFSET_W]) begin
      error($sformatf("two-line miss did not read sectors %b of one line, then %b of the other",
                      sector_mask(req, line_two), sector_mask(req, line_three)));
    end
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 32'(1 + sector_count(req)));
    check_reg("REPLAYS", ADDR_REPLAYS, 3);
  endtask

  task automatic test_merge_basic();
    addr_t base;
    knobs_directed();
    base = line_base(12, 3);
    preload_line(base);
    clear_counters();
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;

    issue(strided(0, 0, OPCODE_LD, base, 4, lane_range(0, 7)));
    wait_accepted(DRAIN);
    issue(strided(1, 0, OPCODE_LD, base + 12, 4, lane_range(0, 3)));
    wait_accepted(DRAIN);
    issue(strided(2, 0, OPCODE_LD, base + 64, 4, lane_range(0, 7)));
    wait_accepted(DRAIN);
    wait_cycles(20);

    if (mem_log.size() != 2 || mem_log[0].req.sectors != 4'b0001 ||
        mem_log[1].req.sectors != 4'b0100 || mem_log[0].req.id != mem_log[1].req.id) begin
      error("merges did not read sector 0, then sector 2 on the same entry");
    end
    foreach (accept_log[index]) begin
      if (accept_log[index].accept.reject != '0) error("merge rejected");
    end
    check_reg("MERGES", ADDR_MERGES, 2);
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 3);

    fill_hold_line.delete();
    wait_idle(DRAIN);
    check_reg("REPLAYS", ADDR_REPLAYS, 3);
    check_reg("FILLS", ADDR_FILLS, 2);
  endtask

  // A sector miss on a resident line keeps the line in its own way, so a
  // store then updates the only copy
  task automatic test_partial_line();
    addr_t   base;
    l1_req_t req;
    knobs_directed();
    base = line_base(13, 3);
    preload_line(base);
    for (int other = 1; other <= 3; other++) preload_line(line_base(13, 3 + other));

    issue(words_request(0, 0, OPCODE_LD, base, 0, 16));
    wait_idle(DRAIN);
    clear_counters();
    clear_counts();

    // Sector 1 hits, sector 2 misses on the line's own way
    issue(words_request(1, 0, OPCODE_LD, base, 8, 16));
    wait_idle(DRAIN);
    if (mem_log.size() != 1 || mem_log[0].req.sectors != 4'b0100) begin
      error("sector miss on a resident line did not read sector 2 alone");
    end
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 1);
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 1);

    // A store across both sector groups, then every needed sector hits
    issue(words_request(2, 0, OPCODE_ST, base, 11, 8));
    wait_idle(DRAIN);
    clear_counters();
    req = words_request(3, 0, OPCODE_LD, base, 0, 24);
    issue(req);
    wait_idle(DRAIN);
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 32'(sector_count(req)));
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 0);
    check_reg("MEM_READS", ADDR_MEM_READS, 0);

    // The other ways of the set filled, and the line stored to again
    for (int other = 1; other <= 3; other++) begin
      issue(strided(4, other, OPCODE_LD, line_base(13, 3 + other), 4, '1));
    end
    wait_idle(DRAIN);
    issue(strided(5, 0, OPCODE_ST, base + 28, 4, lane_range(0, 3)));
    wait_idle(DRAIN);
    issue(strided(6, 0, OPCODE_LD, base, 4, '1));
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // Rejects
  // ==========================================================================

  task automatic test_reject_entries();
    addr_t lines[$];
    knobs_directed();
    fill_hold = 1;

    // Every entry taken, one line per set
    for (int entry = 0; entry < PRT_ENTRIES; entry++) lines.push_back(line_base(entry, 1));
    issue_lanes('{0, 2, 3, 4}, 0, OPCODE_LD, lines, 1'b1);
    wait_accepted(DRAIN);
    clear_counters();
    accept_log.delete();

    issue(strided(1, 0, OPCODE_LD, line_base(40, 1), 4, lane_range(0, 0)));
    expect_reject("entries full", 1, 0, lane_range(0, 0));
    wait_cycles(50);
    check_rejects(REJECT_ENTRY, 1, '0);

    fill_hold = 0;
    wait_idle(DRAIN);
  endtask

  task automatic test_reject_waiters();
    localparam int ROUNDS = WAITERS / PRT_ENTRIES;
    localparam int PROBE = ROUNDS;
    addr_t lines[$];
    knobs_directed();
    fill_hold = 1;

    // An entry per line, then merges on each until every waiter is taken
    for (int warp = 0; warp < ROUNDS; warp++) begin
      lines.delete();
      for (int entry = 0; entry < PRT_ENTRIES; entry++) begin
        lines.push_back(line_base(entry, 1) + 4 * warp);
      end
      issue_lanes('{warp, 10 + 4 * warp, 11 + 4 * warp, 12 + 4 * warp}, 0, OPCODE_LD, lines, 1'b1);
      wait_accepted(DRAIN);
    end
    foreach (accept_log[index]) begin
      if (accept_log[index].accept.reject != '0) error("loads rejected before the waiters ran out");
    end
    clear_counters();
    accept_log.delete();

    issue(strided(PROBE, 0, OPCODE_LD, line_base(0, 1) + 4 * ROUNDS, 4, lane_range(0, 0)));
    expect_reject("waiters full", PROBE, 0, lane_range(0, 0));
    wait_cycles(50);
    check_rejects(REJECT_WAITER, 1, '0);

    fill_hold = 0;
    wait_idle(DRAIN);
  endtask

  task automatic test_reject_ways();
    addr_t lines[$];
    knobs_directed();
    fill_hold = 1;
    clear_counters();

    // Five lines of one set, the fifth finds every way reserved
    for (int line = 0; line <= WAYS; line++) lines.push_back(line_base(7, line + 1));
    issue_lanes('{0, 1, 2, 3, 4}, 0, OPCODE_LD, lines, 1'b1);
    expect_lane_rejects("ways reserved", '{0, 1, 2, 3, 4}, 0, WAYS + 1, WAYS, WAYS);
    wait_cycles(50);
    check_rejects(REJECT_WAY, 1, '0);

    fill_hold = 0;
    wait_idle(DRAIN);
  endtask

  task automatic test_reject_closed();
    addr_t base;
    knobs_directed();
    base = line_base(9, 1);
    preload_line(base);
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;
    clear_counters();

    // Older load waits on its fill while a store closes the entry
    issue(strided(0, 0, OPCODE_LD, base, 4, lane_range(0, 3)));
    wait_accepted(DRAIN);
    issue(strided(1, 0, OPCODE_ST, base, 4, lane_range(0, 3)));
    wait_for("store write", DRAIN, writes_received, 1);

    // Younger load rejected until the closed entry retires, then sees the store
    issue(strided(2, 0, OPCODE_LD, base, 4, lane_range(0, 3)));
    expect_reject("closed entry", 2, 0, lane_range(0, 3));
    wait_cycles(30);
    check_rejects(REJECT_CLOSED, 1, '0);

    fill_hold_line.delete();
    wait_idle(DRAIN);
  endtask

  // The entry is complete and its replays wait for writeback records while
  // the second access of an older request reaches it
  task automatic test_reject_complete();
    addr_t          base;
    addr_t          other;
    l1_req_t        req;
    accept_record_t record;
    int             miss_lane;
    knobs_directed();
    base  = line_base(11, 1);
    other = line_base(12, 1);
    preload_line(base);
    preload_line(other);
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;

    // One entry with twelve waiters on sector 0
    for (int warp = 0; warp < 12; warp++) issue(strided(warp, 0, OPCODE_LD, base, 4, 1));
    wait_accepted(DRAIN);
    wait_for("read of the line", DRAIN, count_mem_reads, 1);
    clear_counters();
    accept_log.delete();

    // Memory request queue filled to one free slot
    mem_ready_hold_low = 1;
    for (int warp = 13; warp < 13 + MEM_DEPTH - 1; warp++) begin
      issue(strided(warp, 0, OPCODE_ST, line_base(20 + warp, 1), 4, 1));
    end
    wait_accepted(DRAIN);

    // The first access takes the last slot and a record, the second stalls.
    // Below three lanes the lane that hits sector 0 is left out.
    wb_ready_hold_low = 1;
    miss_lane = NUM_LANES >= 3 ? 2 : 1;
    req = new_request(21, 0, OPCODE_LD, lane_range(0, miss_lane));
    req.addr[0]         = other;
    req.addr[1]         = base + 4;
    req.addr[miss_lane] = base + 32;
    issue(req);
    wait_cycles(30);
    if (find_accept(21, 0, 0) >= 0) begin
      record = accept_log[find_accept(21, 0, 0)];
      error($sformatf("set-up: second access not held by the memory slots, reject %h at %0d",
                      record.accept.reject, record.cycle));
    end

    // Fill, replays take the remaining records, then the slot frees
    fill_hold_line.delete();
    wait_cycles(40);
    mem_ready_hold_low = 0;
    expect_reject("complete entry", 21, 0, lane_bit(miss_lane));
    wait_cycles(20);
    wb_ready_hold_low = 0;
    wait_idle(DRAIN);
    check_rejects(REJECT_COMPLETE, 1, '0);
  endtask

  // ==========================================================================
  // Progress under a flood
  // ==========================================================================

  localparam longint WAIT_BOUND = longint'(NUM_WARPS) * (longint'(HOLD_LIMIT) + 2);

  // A wait of one warp runs from an accept with lanes rejected to the next
  // accept of that warp with none, as indices of the accept log
  typedef struct {
    int     warp;
    int     lines;
    int     first;
    int     last;
    longint start;
    longint finish;
  } wait_record_t;

  wait_record_t progress_waits[$];

  function automatic line_t line_number(addr_t address);
    return address[ADDR_W-1:OFFSET_W];
  endfunction

  function automatic int rejected_lines(accept_record_t record);
    bit lines[line_t];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (record.accept.reject[lane]) lines[line_number(lane_address(record.req, lane))] = 1;
    end
    return lines.num();
  endfunction

  // Requests are decided and answered in the order they are sent, so the log
  // order is the decision order
  function automatic void collect_waits(int from, int to);
    int           open[NUM_WARPS];
    int           warp;
    wait_record_t record;
    progress_waits.delete();
    foreach (open[index]) open[index] = -1;
    for (int index = from; index < to; index++) begin
      warp = int'(accept_log[index].req.warp);
      if (accept_log[index].accept.reject != '0 && open[warp] < 0) begin
        record.warp   = warp;
        record.lines  = rejected_lines(accept_log[index]);
        record.first  = index;
        record.last   = -1;
        record.start  = accept_log[index].cycle;
        record.finish = -1;
        open[warp]    = progress_waits.size();
        progress_waits.push_back(record);
      end else if (accept_log[index].accept.reject == '0 && open[warp] >= 0) begin
        progress_waits[open[warp]].last   = index;
        progress_waits[open[warp]].finish = accept_log[index].cycle;
        open[warp]                        = -1;
      end
    end
  endfunction

  // Every wait ends within the bound for the lines its first reject names
  task automatic check_wait_bounds(string what);
    longint length;
    longint worst;
    int     worst_index;
    worst       = -1;
    worst_index = -1;
    foreach (progress_waits[index]) begin
      if (progress_waits[index].last < 0) begin
        error($sformatf("%s: warp %0d rejected at %0d and never accepted", what,
                        progress_waits[index].warp, progress_waits[index].start));
        continue;
      end
      length = progress_waits[index].finish - progress_waits[index].start;
      if (length > longint'(progress_waits[index].lines) * WAIT_BOUND) begin
        error($sformatf("%s: warp %0d waited %0d cycles from %0d for %0d lines, bound %0d", what,
                        progress_waits[index].warp, length, progress_waits[index].start,
                        progress_waits[index].lines,
                        longint'(progress_waits[index].lines) * WAIT_BOUND));
      end
      if (length > worst) begin
        worst       = length;
        worst_index = index;
      end
    end
    if (worst_index < 0) begin
      error($sformatf("%s: no warp was rejected", what));
      return;
    end
    $display("[%0d] %s: %0d waits, longest warp %0d with %0d cycles for %0d lines, bound %0d",
             cycle, what, progress_waits.size(), progress_waits[worst_index].warp, worst,
             progress_waits[worst_index].lines,
             longint'(progress_waits[worst_index].lines) * WAIT_BOUND);
  endtask

  // When only the holder can be accepted, consecutive ends of waits follow
  // the warp order. A warp between the two that waited from the first end to
  // the second was passed over.
  task automatic check_rotation(string what, int to, int watched);
    localparam int SHOWN = 4;
    int           ending[int];
    int           previous;
    int           current;
    int           step;
    int           distance;
    int           handovers;
    int           wrong;
    int           watched_skips;
    string        passed;
    wait_record_t earlier;
    wait_record_t later;
    foreach (progress_waits[index]) begin
      if (progress_waits[index].last >= 0 && progress_waits[index].last < to) begin
        ending[progress_waits[index].last] = index;
      end
    end
    previous      = -1;
    handovers     = 0;
    wrong         = 0;
    watched_skips = 0;
    foreach (ending[last]) begin
      current = ending[last];
      if (previous >= 0) begin
        earlier = progress_waits[previous];
        later   = progress_waits[current];
        step    = (later.warp - earlier.warp + NUM_WARPS) % NUM_WARPS;
        if (step == 0) step = NUM_WARPS;
        passed = "";
        foreach (progress_waits[index]) begin
          distance = (progress_waits[index].warp - earlier.warp + NUM_WARPS) % NUM_WARPS;
          if (distance == 0 || distance >= step) continue;
          if (progress_waits[index].first < earlier.last &&
              (progress_waits[index].last < 0 || progress_waits[index].last > later.last)) begin
            passed = {passed, $sformatf(" %0d", progress_waits[index].warp)};
            if (progress_waits[index].warp == watched) watched_skips++;
          end
        end
        if (passed != "") begin
          wrong++;
          if (wrong <= SHOWN) begin
            error($sformatf("%s: warp %0d accepted at %0d, then %0d at %0d, past waiting warps%s",
                            what, earlier.warp, earlier.finish, later.warp, later.finish, passed));
          end
        end
        handovers++;
      end
      previous = current;
    end
    $display("[%0d] %s: %0d hand-overs, %0d out of warp order, %0d past warp %0d", cycle, what,
             handovers, wrong, watched_skips, watched);
    if (wrong > SHOWN) error($sformatf("%s: %0d hand-overs out of warp order", what, wrong));
  endtask

  // A warp rejected for a resource holds it, and must get in before the
  // hold runs out. Every other rejected warp gets in within the bound.
  task automatic test_progress_flood();
    localparam int WATCHED = NUM_WARPS - 1;
    localparam int FLOODERS = 40;
    localparam int LATENCY = 100;
    l1_req_t req;
    addr_t   lines[$];
    longint  first_reject;
    longint  done;
    int      index;
    knobs_directed();
    mem_latency_min = LATENCY;
    mem_latency_max = LATENCY;
    fill_reorder    = 0;

    // Every entry taken, then the watched warp is the first rejected. When
    // the entries take several requests, they are accepted before the
    // watched warp sends, which is long before the first fill.
    for (int entry = 0; entry < PRT_ENTRIES; entry++) lines.push_back(line_base(entry, 40));
    issue_lanes('{0, 41, 42, 43, 44, 45, 46}, 0, OPCODE_LD, lines, 1'b1);
    if (lane_requests(lines.size()) > 1) wait_accepted(DRAIN);
    issue(strided(WATCHED, 0, OPCODE_LD, line_base(50, 41), 4, '1));
    for (int round = 0; round < 3; round++) begin
      for (int warp = 1; warp <= FLOODERS; warp++) begin
        req = new_request(warp, round, OPCODE_LD, '1);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          req.addr[lane] = line_base((warp + lane * 7) % SETS, 42 + round * 64 + lane);
        end
        issue(req);
      end
    end
    expect_reject("watched warp", WATCHED, 0, '1);
    first_reject = accept_log[find_accept(WATCHED, 0, 0)].cycle;

    wait_warp_idle(WATCHED, HOLD_LIMIT * 4);
    index = accept_log.size() - 1;
    while (index >= 0 && int'(accept_log[index].req.warp) != WATCHED) index--;
    done = accept_log[index].cycle;
    $display("[%0d] watched warp accepted %0d cycles after its first reject", cycle,
             done - first_reject);
    if (done - first_reject > longint'(HOLD_LIMIT)) begin
      error($sformatf("watched warp accepted %0d cycles after its first reject, hold limit %0d",
                      done - first_reject, HOLD_LIMIT));
    end
    wait_idle(DRAIN * 4);
    collect_waits(0, accept_log.size());
    check_wait_bounds("flood");

    // While a warp holds, the flooders that meet its kept entry as the last
    // free one are refused with REJECT_HELD
    check_rejects(REJECT_ENTRY, 1, (1 << REJECT_HELD) | (1 << REJECT_WAY) | (1 << REJECT_WAITER));
    check_reg_range("REJECTS[HELD]", reject_addr(REJECT_HELD), 1, 64'hFFFF_FFFF);

    // A flood with random latencies and backpressure drains
    mem_latency_min   = 20;
    mem_latency_max   = 400;
    fill_reorder      = 1;
    mem_ready_percent = 80;
    for (int round = 0; round < 4; round++) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        req = new_request(warp, (round + 3) % TAGS, OPCODE_LD, '1);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          req.addr[lane] = line_base($urandom_range(SETS - 1), 300 + $urandom_range(40)) +
              addr_t'(4 * $urandom_range(31));
        end
        issue(req);
      end
    end
    wait_idle(DRAIN * 8);
  endtask

  // Flooders resend at once and one warp resends late. Every other entry is
  // held by a load whose fills are held back, so one entry goes from holder
  // to holder and only the holder can be accepted.
  task automatic test_progress_rotation();
    localparam int LATE = 11;
    localparam int FLOODERS = 24;
    localparam int FILLER = NUM_WARPS - 1;
    localparam int LATE_REQUESTS = 3;
    localparam int LATE_DELAY = 120;
    l1_req_t req;
    addr_t   lines[$];
    int      fillers[$];
    int      tag_of[NUM_WARPS];
    int      lines_sent;
    int      from;
    int      to;
    int      late_waits;
    longint  deadline;
    knobs_directed();
    resend_delay[LATE] = LATE_DELAY;

    // Every entry taken, one line per set, by warps that do not flood
    fillers.push_back(FILLER);
    for (int warp = FLOODERS; warp < FILLER; warp++) fillers.push_back(warp);
    for (int entry = 0; entry < PRT_ENTRIES; entry++) begin
      lines.push_back(line_base(entry, 80));
      fill_hold_line[line_number(lines[entry])] = '1;
    end
    issue_lanes(fillers, 0, OPCODE_LD, lines, 1'b1);
    wait_accepted(DRAIN);
    foreach (accept_log[index]) begin
      if (accept_log[index].accept.reject != '0) error("set-up: filler load rejected");
    end
    clear_counters();
    from = accept_log.size();

    // Every flooder and the late warp rejected, then one entry freed
    lines_sent = 0;
    foreach (tag_of[warp]) tag_of[warp] = 0;
    for (int warp = 0; warp < FLOODERS; warp++) begin
      if (warp == LATE) continue;
      issue(strided(warp, tag_of[warp], OPCODE_LD,
                    line_base(32 + lines_sent % 32, 81 + lines_sent / 32), 4, '1));
      tag_of[warp] = (tag_of[warp] + 1) % TAGS;
      lines_sent++;
    end
    for (int request = 0; request < LATE_REQUESTS; request++) begin
      issue(strided(LATE, request, OPCODE_LD, line_base(32 + request, 79), 4, '1));
    end
    wait_for("first reject", DRAIN, count_rejected_accepts, 1);
    fill_hold_line.delete(line_number(line_base(0, 80)));

    // Each flooder keeps one request queued until the late warp is done
    deadline = cycle + longint'(LATE_REQUESTS) * WAIT_BOUND;
    while (submitted.size() != 0 || u_requester.queued(LATE) != 0 ||
           u_requester.warp_busy(LATE)) begin
      if (cycle > deadline) begin
        error($sformatf("late warp not accepted after %0d cycles of flood",
                        longint'(LATE_REQUESTS) * WAIT_BOUND));
        break;
      end
      for (int warp = 0; warp < FLOODERS; warp++) begin
        if (warp == LATE || u_requester.queued(warp) != 0) continue;
        issue(strided(warp, tag_of[warp], OPCODE_LD,
                      line_base(32 + lines_sent % 32, 81 + lines_sent / 32), 4, '1));
        tag_of[warp] = (tag_of[warp] + 1) % TAGS;
        lines_sent++;
      end
      @(posedge clk);
    end
    wait_accepted(DRAIN);
    to = accept_log.size();
    fill_hold_line.delete();
    wait_idle(DRAIN);

    collect_waits(from, accept_log.size());
    late_waits = 0;
    foreach (progress_waits[index]) begin
      if (progress_waits[index].warp == LATE) late_waits++;
    end
    if (late_waits == 0) error("set-up: late warp never rejected");
    $display("[%0d] %0d flood lines, late warp rejected in %0d of %0d requests", cycle,
             lines_sent, late_waits, LATE_REQUESTS);
    check_wait_bounds("rotation");
    check_rotation("rotation", to, LATE);
    check_rejects(REJECT_ENTRY, 1, (1 << REJECT_HELD) | (1 << REJECT_WAY) | (1 << REJECT_WAITER));
  endtask

  // Next accept of a warp and tag after a log index
  task automatic wait_next_accept(int warp, int tag, int after, int max_cycles, output int index);
    int waited;
    waited = 0;
    index  = find_accept(warp, tag, after + 1);
    while (index < 0) begin
      if (waited++ >= max_cycles) begin
        hang($sformatf("no second accept for warp %0d tag %0d after %0d cycles", warp, tag,
                       max_cycles));
      end
      @(posedge clk);
      index = find_accept(warp, tag, after + 1);
    end
  endtask

  // The holder does not resend for a while. Other warps still allocate and
  // merge while two entries and two waiters are free, and only the last
  // free entry is kept for the holder.
  task automatic test_progress_others_allocate();
    localparam int FILLER = 0;
    localparam int HOLDER = 5;
    localparam int OTHER = 9;
    localparam int MERGER = 10;
    localparam int PROBE = 11;
    localparam int FREED = 8;
    localparam int MERGED = FREED + (PRT_ENTRIES - FREED) / 2;
    localparam int PROBE_LINES = 7;
    localparam int SLOW = 1_000_000;
    accept_record_t record;
    addr_t          lines[$];
    longint         hold_start;
    int             holder_first;
    int             holder_next;
    int             rejected;
    knobs_directed();
    resend_delay[HOLDER] = SLOW;
    resend_delay[PROBE]  = SLOW;

    // Every entry taken, one line per set
    for (int entry = 0; entry < PRT_ENTRIES; entry++) begin
      lines.push_back(line_base(entry, 90));
      fill_hold_line[line_number(lines[entry])] = '1;
    end
    issue_lanes('{FILLER, 1, 2, 3, 4, 6, 7, 8}, 0, OPCODE_LD, lines, 1'b1);
    wait_accepted(DRAIN);
    clear_counters();
    clear_counts();

    // The holder is rejected for an entry and does not resend
    issue(strided(HOLDER, 0, OPCODE_LD, line_base(40, 91), 4, '1));
    expect_reject("holder", HOLDER, 0, '1);
    holder_first = find_accept(HOLDER, 0, 0);
    hold_start   = accept_log[holder_first].cycle;

    // Eight entries retire with their waiters
    for (int set = 0; set < FREED; set++) fill_hold_line.delete(line_number(line_base(set, 90)));
    wait_for("lanes of the freed lines", DRAIN, count_wb_lanes, longint'(FREED));

    // A miss in the holder's set and a merge on an open entry
    fill_hold_line[line_number(line_base(40, 92))] = '1;
    issue(strided(OTHER, 0, OPCODE_LD, line_base(40, 92), 4, '1));
    issue(strided(MERGER, 0, OPCODE_LD, line_base(MERGED, 90) + 4, 4, lane_range(0, 6)));
    wait_accept(OTHER, 0, DRAIN, record);
    if (record.accept.reject != '0) begin
      error($sformatf("miss of warp %0d with %0d entries free rejected %h while warp %0d holds",
                      OTHER, FREED, record.accept.reject, HOLDER));
    end
    wait_accept(MERGER, 0, DRAIN, record);
    if (record.accept.reject != '0) begin
      error($sformatf("merge of warp %0d rejected %h while warp %0d holds", MERGER,
                      record.accept.reject, HOLDER));
    end

    // Seven entries free, so six lines allocate and one meets the kept entry.
    // With fewer lanes than lines the last request carries that line, so
    // the warp is never held back by its own delayed resend.
    lines.delete();
    for (int line = 0; line < PROBE_LINES; line++) begin
      lines.push_back(line_base(41 + line, 92));
      fill_hold_line[line_number(lines[line])] = '1;
    end
    issue_lanes('{PROBE}, 0, OPCODE_LD, lines, 1'b1);
    rejected = 0;
    for (int index = 0; index < PROBE_LINES; index += NUM_LANES) begin
      wait_lane_accept('{PROBE}, 0, index, DRAIN, record);
      rejected += popcount(record.accept.reject);
    end
    if (rejected != 1) begin
      error($sformatf("%0d lines with %0d entries free and one kept: %0d rejected, expected one",
                      PROBE_LINES, FREED - 1, rejected));
    end
    if (record.cycle - hold_start >= longint'(HOLD_LIMIT)) error("set-up: hold ran out too early");

    check_reg("REJECTS[ENTRY]", reject_addr(REJECT_ENTRY), 1);
    check_reg("REJECTS[HELD]", reject_addr(REJECT_HELD), 1);
    check_rejects(REJECT_ENTRY, 1, (1 << REJECT_HELD));
    check_reg("MERGES", ADDR_MERGES, 1);

    // The holder takes its kept entry
    resend_delay[HOLDER] = 0;
    wait_next_accept(HOLDER, 0, holder_first, DRAIN, holder_next);
    if (accept_log[holder_next].accept.reject != '0) begin
      error($sformatf("holder resend rejected %h with its entry kept",
                      accept_log[holder_next].accept.reject));
    end
    if (accept_log[holder_next].cycle - hold_start >= longint'(HOLD_LIMIT)) begin
      error("set-up: holder resent after the hold ran out");
    end
    check_reg("REJECTS[ENTRY] after the holder", reject_addr(REJECT_ENTRY), 1);
    check_reg("REJECTS[HELD] after the holder", reject_addr(REJECT_HELD), 1);

    resend_delay[PROBE] = 0;
    fill_hold_line.delete();
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // Stores against pending fills and replays
  // ==========================================================================

  // The older load returns the data from before the store
  task automatic test_store_pending_fill();
    addr_t  base;
    longint target;
    knobs_directed();

    for (int pass = 0; pass < 2; pass++) begin
      base = line_base(14, 2 + pass);
      preload_line(base);
      if (pass == 0) begin
        fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;
      end else begin
        mem_latency_min = 300;
        mem_latency_max = 300;
        ack_latency_min = 5;
        ack_latency_max = 10;
      end
      target = writes_received + 1;
      issue(strided(0, 0, OPCODE_LD, base + 12, 4, lane_range(0, 0)));
      issue(strided(0, 1, OPCODE_ST, base + 12, 4, lane_range(0, 0)));
      wait_for("store write", DRAIN, writes_received, target);
      if (u_requester.warp_idle(0)) error("load finished before the store reached memory");
      fill_hold_line.delete();
      wait_idle(DRAIN);

      // Later loads see the store
      issue(strided(0, 2, OPCODE_LD, base + 12, 4, lane_range(0, 0)));
      issue(strided(1, 0, OPCODE_LD, base + 12, 4, lane_range(0, 0)));
      wait_idle(DRAIN);
    end
    ack_latency_min = -1;
    ack_latency_max = -1;
  endtask

  // Replays waiting for records read the filled data, not a later store's
  task automatic test_store_pending_replay();
    addr_t base;
    knobs_directed();
    base = line_base(15, 2);
    preload_line(base);
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;

    for (int warp = 0; warp < 12; warp++) issue(strided(warp, 0, OPCODE_LD, base, 4, 1));
    wait_accepted(DRAIN);
    wb_ready_hold_low = 1;
    fill_hold_line.delete();
    wait_cycles(40);

    issue(strided(20, 0, OPCODE_ST, base, 4, 1));
    wait_for("store write", DRAIN, writes_received, 1);
    issue(strided(21, 0, OPCODE_LD, base, 4, 1));
    wait_cycles(30);
    wb_ready_hold_low = 0;
    wait_idle(DRAIN);
    issue(strided(22, 0, OPCODE_LD, base, 4, 1));
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // FENCE
  // ==========================================================================

  task automatic check_fence_after_acks(int warp, int tag, longint last_ack);
    accept_record_t record;
    wait_accept(warp, tag, DRAIN, record);
    if (record.cycle <= last_ack) begin
      error($sformatf("FENCE accepted at %0d, its store acknowledged at %0d", record.cycle,
                      last_ack));
    end
  endtask

  localparam int FENCE_EARLY = 20;

  // Line of each warp. When the cache holds fewer lines than warps, the
  // warps behind the FENCE share lines among themselves, so the lines of
  // the warps ahead of it stay warm and are not loaded again after it.
  function automatic addr_t fence_line(int warp);
    if (warp < FENCE_EARLY) return line_base(warp, 10);
    return line_base(FENCE_EARLY + (warp - FENCE_EARLY) % (CACHE_ROWS - FENCE_EARLY), 10);
  endfunction

  task automatic test_fence_writes();
    localparam int EARLY = FENCE_EARLY;
    addr_t   store_line;
    l1_req_t req;
    knobs_directed();
    store_line = line_base(1, 9);
    for (int warp = 1; warp < NUM_WARPS; warp++) preload_line(fence_line(warp));
    for (int warp = 1; warp < NUM_WARPS; warp++) warm_issue(warp, 7, fence_line(warp));
    wait_idle(DRAIN);
    clear_counters();
    clear_counts();

    // Store with its acknowledgement held, then hits around the FENCE with
    // the writeback port held low
    ack_hold          = 1;
    wb_ready_hold_low = 1;
    issue(strided(0, 0, OPCODE_ST, store_line, 4, '1));
    wait_for("store write", DRAIN, writes_received, 1);
    for (int warp = 1; warp < NUM_WARPS; warp++) begin
      if (warp == EARLY) issue(new_request(0, 1, OPCODE_FENCE, '1));
      req = new_request(warp, 0, OPCODE_LD, '1);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        req.addr[lane] = fence_line(warp) + addr_t'(4 * ((lane * 5 + warp) % NUM_BANKS));
      end
      issue(req);
    end
    wait_cycles(300);

    // The loads ahead of the FENCE drain while it waits
    wb_ready_hold_low = 0;
    wb_stall_permille = 30;
    wb_stall_min      = 5;
    wb_stall_max      = 40;
    wait_cycles(500);
    if (find_accept(0, 1, 0) >= 0) error("FENCE accepted with its store not acknowledged");
    for (int warp = 1; warp < EARLY; warp++) begin
      if (!u_requester.warp_idle(warp)) begin
        error($sformatf("warp %0d ahead of the FENCE waits, accepted %0b", warp,
                        find_accept(warp, 0, 0) >= 0));
      end
    end
    for (int warp = EARLY; warp < NUM_WARPS; warp++) begin
      if (find_accept(warp, 0, 0) >= 0) error($sformatf("warp %0d passed the FENCE", warp));
    end

    ack_hold = 0;
    wait_for("acknowledgement", DRAIN, count_acks, 1);
    check_fence_after_acks(0, 1, ack_log[0]);
    wb_stall_permille = 0;
    wait_idle(DRAIN);
    check_reg_range("FENCE_WAIT", ADDR_FENCE_WAIT, 300, 64'hFFFF_FFFF);

    // Every line invalid after the FENCE
    clear_counters();
    req = strided(1, 1, OPCODE_LD, line_base(1, 10), 4 * LANE_STEP, '1);
    issue(req);
    wait_idle(DRAIN);
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 32'(sector_count(req)));
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 0);
  endtask

  task automatic test_fence_fill_before_ack();
    knobs_directed();
    mem_latency_min = 10;
    mem_latency_max = 30;
    ack_hold = 1;
    clear_counts();

    issue(strided(0, 0, OPCODE_ST, line_base(2, 11), 4, '1));
    wait_for("store write", DRAIN, writes_received, 1);
    for (int warp = 1; warp <= 8; warp++) begin
      preload_line(line_base(warp + 2, 11));
      issue(strided(warp, 0, OPCODE_LD, line_base(warp + 2, 11), 4, '1));
    end
    issue(new_request(0, 1, OPCODE_FENCE, '1));

    // Misses ahead of the FENCE fill and write back while it waits
    for (int warp = 1; warp <= 8; warp++) wait_warp_idle(warp, DRAIN);
    if (find_accept(0, 1, 0) >= 0) error("FENCE accepted with its store not acknowledged");
    if (count_fills < 8) error($sformatf("%0d fills before the acknowledgement", count_fills));
    wait_cycles(50);

    ack_hold = 0;
    wait_for("acknowledgement", DRAIN, count_acks, 1);
    check_fence_after_acks(0, 1, ack_log[0]);
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // LD_BYPASS
  // ==========================================================================

  task automatic test_bypass_valid();
    addr_t base;
    knobs_directed();
    base = line_base(16, 2);
    preload_line(base);
    warm_line(0, base);

    // Sector 0 written elsewhere
    for (int word = 0; word < WORDS_PER_SECTOR; word++) begin
      mem_preload(base + addr_t'(4 * word), next_data());
    end
    clear_counters();
    clear_counts();

    issue(strided(1, 0, OPCODE_LD_BYPASS, base, 4, lane_range(0, 7)));
    wait_idle(DRAIN);
    if (mem_log.size() != 1 || mem_log[0].req.sectors != 4'b0001) begin
      error("bypass load did not read sector 0 alone");
    end
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 0);
    clear_counters();

    // Its sectors are left invalid, the others stay valid
    issue(strided(2, 0, OPCODE_LD, base, 4, lane_range(0, 7)));
    wait_idle(DRAIN);
    issue(strided(2, 1, OPCODE_LD, base + 32, 4, lane_range(0, 7)));
    wait_idle(DRAIN);
    check_reg("MEM_READS", ADDR_MEM_READS, 1);
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 1);
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 1);
  endtask

  task automatic test_bypass_entry();
    addr_t base;
    knobs_directed();
    base = line_base(17, 2);
    preload_line(base);
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;

    issue(strided(0, 0, OPCODE_LD, base, 4, 1));
    wait_accepted(DRAIN);
    clear_counters();
    issue(strided(1, 0, OPCODE_LD_BYPASS, base + 16, 4, lane_range(0, 3)));
    expect_reject("bypass on an entry", 1, 0, lane_range(0, 3));
    wait_cycles(20);
    check_rejects(REJECT_BYPASS, 1, '0);

    fill_hold_line.delete();
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // Shared memory
  // ==========================================================================

  task automatic shared_passes(string what, l1_req_t req, int passes);
    clear_counters();
    issue(req);
    wait_idle(DRAIN);
    check_reg($sformatf("%s ACCESSES", what), ADDR_ACCESSES, 32'(passes));
    check_reg($sformatf("%s CONFLICT_PASSES", what), ADDR_CONFLICT_PASSES, 32'(passes - 1));
  endtask

  // N words in one bank, lane i on word i mod N, so every word is broadcast
  task automatic test_shared_conflict_n();
    localparam int WARP = 5;
    l1_req_t req;
    knobs_directed();
    set_window(WARP, 4, 64);

    // One row per lane written in banks 0 and 1, one pass per word
    req = new_request(WARP, 0, OPCODE_ST_SHARED, '1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = addr_t'(4 * 32 * lane);
      req.data[lane] = next_data();
    end
    shared_passes("bank 0 store", req, NUM_LANES);
    for (int lane = 0; lane < NUM_LANES; lane++) req.addr[lane] = addr_t'(4 * (32 * lane + 1));
    for (int lane = 0; lane < NUM_LANES; lane++) req.data[lane] = next_data();
    shared_passes("bank 1 store", req, NUM_LANES);

    for (int ways = 1; ways <= NUM_LANES; ways++) begin
      req = new_request(WARP, ways % TAGS, OPCODE_LD_SHARED, '1);
      for (int lane = 0; lane < NUM_LANES; lane++) req.addr[lane] = addr_t'(4 * 32 * (lane % ways));
      shared_passes($sformatf("%0d-way load", ways), req, ways);
    end

    // Two banks in conflict at once, on as many rows as half the lanes reach
    for (int ways = 2; ways <= 16; ways = ways * 2 + 1) begin
      req = new_request(WARP, 0, OPCODE_LD_SHARED, '1);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        req.addr[lane] = addr_t'(4 * (32 * ((lane / 2) % ways) + lane % 2));
      end
      shared_passes($sformatf("two-bank %0d-way load", ways), req,
                    ways < (NUM_LANES + 1) / 2 ? ways : (NUM_LANES + 1) / 2);
    end

    // Stores in conflict, highest lane of each word wins
    for (int ways = 1; ways <= NUM_LANES; ways = ways * 2 + 1) begin
      req = new_request(WARP, 0, OPCODE_ST_SHARED, '1);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        req.addr[lane] = addr_t'(4 * 32 * (lane % ways));
        req.data[lane] = next_data();
      end
      shared_passes($sformatf("%0d-way store", ways), req, ways);
      req = new_request(WARP, 1, OPCODE_LD_SHARED, '1);
      for (int lane = 0; lane < NUM_LANES; lane++) req.addr[lane] = addr_t'(4 * 32 * lane);
      issue(req);
      wait_idle(DRAIN);
    end
  endtask

  task automatic test_shared_broadcast_store();
    localparam int WARP = 6;
    l1_req_t req;
    l1_req_t store;
    addr_t   global_word;
    knobs_directed();
    set_window(WARP, 10, 8);
    shared_fill(WARP, 0, 64);

    // Every lane on one word, then four words
    req = strided(WARP, 0, OPCODE_ST_SHARED, addr_t'(12), 0, '1);
    shared_passes("broadcast store", req, 1);
    req = new_request(WARP, 1, OPCODE_ST_SHARED, '1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = addr_t'(4 * (8 + lane % 4));
      req.data[lane] = next_data();
    end
    issue(req);
    req = new_request(WARP, 2, OPCODE_ST_SHARED, lane_range(0, NUM_LANES - 2));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = addr_t'(4 * 20);
      req.data[lane] = next_data();
    end
    issue(req);
    issue(strided(WARP, 3, OPCODE_LD_SHARED, addr_t'(0), 4, '1));
    wait_idle(DRAIN);

    // Global store, highest lane wins in memory and in the cache
    global_word = line_base(18, 2) + 20;
    preload_line(line_base(18, 2));
    warm_line(7, line_base(18, 2));
    store = strided(7, 0, OPCODE_ST, global_word, 0, '1);
    issue(store);
    wait_idle(DRAIN);
    if (mem_peek(global_word) !== store.data[NUM_LANES-1]) error("global store: highest lane lost");
    store = strided(7, 1, OPCODE_ST, global_word, 0, lane_range(0, NUM_LANES - 2));
    issue(store);
    wait_idle(DRAIN);
    if (mem_peek(global_word) !== store.data[NUM_LANES-2]) begin
      error("global store: highest active lane lost");
    end
    issue(strided(7, 2, OPCODE_LD, global_word, 0, '1));
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // Errors
  // ==========================================================================

  // Lanes made misaligned in the first load, lanes 5 and 9 when they exist
  localparam int BAD_LOW = NUM_LANES > 9 ? 5 : NUM_LANES - 2;
  localparam int BAD_HIGH = NUM_LANES > 9 ? 9 : NUM_LANES - 1;

  task automatic test_misaligned();
    addr_t   base;
    l1_req_t req;
    int      counts[ERROR_CAUSES];
    knobs_directed();
    base = line_base(19, 2);
    preload_line(base);
    check_log_empty();
    clear_counters();

    // Load with two misaligned lanes
    req = strided(3, 2, OPCODE_LD, base, 4, '1);
    req.addr[BAD_LOW]  += 1;
    req.addr[BAD_HIGH] += 2;
    issue(req);
    wait_idle(DRAIN);
    check_error_log(ERROR_MISALIGNED, 3, 2, BAD_LOW, base + 4 * BAD_LOW + 1, 1, 1);

    // Store with lane 0 misaligned leaves that word alone
    req = strided(4, 0, OPCODE_ST, base + 64, 4, lane_range(0, 3));
    req.addr[0] += 1;
    issue(req);
    wait_idle(DRAIN);
    if (mem_peek(base + 64) === req.data[0]) error("misaligned store lane was performed");
    if (mem_peek(base + 68) !== req.data[1]) error("aligned store lane was not performed");

    // Every lane misaligned through the offset, nothing reaches memory
    clear_counts();
    req = strided(5, 0, OPCODE_LD, base, 4, '1);
    req.imm = 2;
    issue(req);
    wait_idle(DRAIN);
    if (mem_log.size() != 0) error("load with every lane misaligned reached memory");

    // Shared lane both misaligned and outside the window counts as misaligned
    req = strided(6, 0, OPCODE_LD_SHARED, addr_t'(4096 + 2), 4, 1);
    issue(req);
    wait_idle(DRAIN);

    counts = '{default: 0};
    counts[ERROR_MISALIGNED] = 4;
    check_error_counts(counts);
    check_error_log(ERROR_MISALIGNED, 3, 2, BAD_LOW, base + 4 * BAD_LOW + 1, 1, 1);
    check_reg("MEM_WRITES", ADDR_MEM_WRITES, 1);

    clear_errors();
    check_log_empty();
  endtask

  task automatic test_out_of_window();
    l1_req_t req;
    int      counts[ERROR_CAUSES];
    knobs_directed();
    set_window(9, 0, 4);
    set_window(8, 0, 2);
    shared_fill(9, 0, 128);
    check_log_empty();

    // Half the lanes past a 256-byte window
    req = strided(8, 1, OPCODE_LD_SHARED, addr_t'(256 - 4 * (NUM_LANES / 2)), 4, '1);
    issue(req);
    wait_idle(DRAIN);
    check_error_log(ERROR_WINDOW, 8, 1, NUM_LANES / 2, addr_t'(256), 1, 1);

    // A store outside its window changes nothing
    req = strided(8, 2, OPCODE_ST_SHARED, addr_t'(400), 4, lane_range(0, 3));
    issue(req);
    issue(strided(9, 0, OPCODE_LD_SHARED, addr_t'(400), 4, lane_range(0, 3)));
    wait_idle(DRAIN);

    // Window of size 0 and an address that wraps
    issue(strided(10, 0, OPCODE_LD_SHARED, addr_t'(0), 4, '1));
    req = strided(8, 3, OPCODE_LD_SHARED, 32'hFFFF_FF80, 4, '1);
    issue(req);
    wait_idle(DRAIN);

    counts = '{default: 0};
    counts[ERROR_WINDOW] = 4;
    check_error_counts(counts);
    clear_errors();
    check_log_empty();
  endtask

  task automatic test_bad_opcode();
    logic [OPCODE_W-1:0] opcodes[4];
    int                  counts[ERROR_CAUSES];
    knobs_directed();
    opcodes = '{6'd6, 6'd7, 6'd31, 6'd63};
    clear_counters();
    clear_counts();

    foreach (opcodes[index]) begin
      issue(strided(index, 1, opcodes[index], line_base(20, 2), 4, '1));
    end
    wait_idle(DRAIN);
    foreach (accept_log[index]) begin
      if (accept_log[index].accept.reject != '0) error("undefined opcode had lanes rejected");
    end
    if (count_writebacks != 0 || count_mem_reads != 0 || count_mem_writes != 0) begin
      error("undefined opcode wrote back or reached memory");
    end
    check_error_log(ERROR_OPCODE, 0, 1, 0, '0, 1, 1);
    counts = '{default: 0};
    counts[ERROR_OPCODE] = 4;
    check_error_counts(counts);
    for (int op = 0; op < OPS; op++) begin
      check_reg($sformatf("REQUESTS[%0d]", op), requests_addr(op), 0);
    end
  endtask

  task automatic test_fill_error();
    addr_t   base;
    l1_req_t req;
    int      sectors;
    int      counts[ERROR_CAUSES];
    knobs_directed();
    base = line_base(21, 2);
    preload_line(base);
    clear_counters();

    // Data still delivered to both waiters, sectors left invalid
    fill_error_percent = 100;
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;
    req = strided(0, 0, OPCODE_LD, base, 4 * LANE_STEP, '1);
    sectors = sector_count(req);
    issue(req);
    req = strided(1, 0, OPCODE_LD, base + 8, 4, lane_range(0, 3));
    sectors += sector_count(req);
    issue(req);
    wait_accepted(DRAIN);
    fill_hold_line.delete();
    wait_idle(DRAIN);
    fill_error_percent = 0;
    check_error_log(ERROR_FILL, 0, 0, 0, base, 1, 1);
    check_reg("FILLS", ADDR_FILLS, 1);

    req = strided(2, 0, OPCODE_LD, base, 4 * LANE_STEP, '1);
    sectors += sector_count(req);
    issue(req);
    wait_idle(DRAIN);
    check_reg("MEM_READS", ADDR_MEM_READS, 2);
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 32'(sectors));

    // Acknowledgement error
    ack_error_percent = 100;
    issue(strided(3, 0, OPCODE_ST, base, 4, 1));
    wait_idle(DRAIN);
    ack_error_percent = 0;
    counts = '{default: 0};
    counts[ERROR_FILL] = 1;
    counts[ERROR_ACK] = 1;
    check_error_counts(counts);
    check_error_log(ERROR_FILL, 0, 0, 0, base, 1, 1);
  endtask

  task automatic test_protocol_errors();
    addr_t    base;
    l1_fill_t fill;
    entry_t   id;
    int       counts[ERROR_CAUSES];
    knobs_directed();
    base = line_base(22, 2);
    preload_line(base);
    clear_counters();

    // Fill for a free entry and an acknowledgement with no write
    fill       = '0;
    fill.id    = 5;
    fill.sectors = 4'b0001;
    foreach (fill.data[word]) fill.data[word] = next_data();
    u_mem.inject_fill(fill);
    wait_cycles(10);
    u_mem.inject_ack(1'b0);
    wait_cycles(10);
    check_error_log(ERROR_FILL_PROTOCOL, 0, 0, 0, '0, 1, 1);

    // An entry reading sectors 0 and 2
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = '1;
    issue(strided(0, 0, OPCODE_LD, base, 4, lane_range(0, 7)));
    wait_accepted(DRAIN);
    issue(strided(1, 0, OPCODE_LD, base + 64, 4, lane_range(0, 7)));
    wait_accepted(DRAIN);
    wait_for("reads", DRAIN, count_mem_reads, 2);
    id = mem_log[mem_log.size() - 1].req.id;

    // Sector never requested
    fill.id      = id;
    fill.sectors = 4'b0010;
    u_mem.inject_fill(fill);
    wait_cycles(10);

    // Sector 0 arrives, then arrives again with other data
    fill_hold_line[base[ADDR_W-1:OFFSET_W]] = 4'b0100;
    wait_for("first fill", DRAIN, count_fills, 3);
    wait_cycles(10);
    fill.sectors = 4'b0001;
    u_mem.inject_fill(fill);
    wait_cycles(10);
    fill_hold_line.delete();
    wait_idle(DRAIN);

    counts = '{default: 0};
    counts[ERROR_FILL_PROTOCOL] = 3;
    counts[ERROR_ACK_PROTOCOL] = 1;
    check_error_counts(counts);
    check_error_log(ERROR_FILL_PROTOCOL, 0, 0, 0, '0, 1, 1);
    check_reg("FILLS", ADDR_FILLS, 2);
  endtask

  // ==========================================================================
  // Stress shapes
  // ==========================================================================

  // Uncoalesced hits with the writeback port held low for long stretches
  task automatic test_wb_stall_uncoalesced();
    l1_req_t req;
    knobs_directed();
    for (int set = 0; set < SETS; set++) begin
      preload_line(line_base(set, 3));
      warm_issue(set % 8, 7, line_base(set, 3));
    end
    wait_idle(DRAIN);
    clear_counters();

    wb_ready_hold_low = 1;
    for (int round = 0; round < 6; round++) begin
      for (int warp = 0; warp < 8; warp++) begin
        req = new_request(warp, round, OPCODE_LD, '1);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          req.addr[lane] = line_base((lane + 32 * (warp % 2)) % SETS, 3) +
              addr_t'(4 * ((warp + lane * 3 + round) % NUM_BANKS));
        end
        issue(req);
      end
    end
    wait_cycles(2000);
    wb_ready_hold_low = 0;
    wb_ready_percent  = 50;
    wb_stall_permille = 20;
    wb_stall_min      = 200;
    wb_stall_max      = 800;
    wait_idle(DRAIN * 4);
    wb_stall_permille = 0;
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 0);
    check_reg("MEM_READS", ADDR_MEM_READS, 0);
  endtask

  // Back-to-back misses to one set, in fixed and random latency
  task automatic test_streaming_one_set();
    localparam int SET = 21;
    localparam int LINES = 24;
    knobs_directed();
    for (int line = 0; line < LINES; line++) preload_line(line_base(SET, 1 + line));
    clear_counters();

    for (int pass = 0; pass < 3; pass++) begin
      if (pass == 0) begin
        mem_latency_min = 30;
        mem_latency_max = 30;
        fill_reorder    = 0;
      end else begin
        mem_latency_min = 5;
        mem_latency_max = 60;
        fill_reorder    = 1;
      end
      for (int line = 0; line < LINES; line++) begin
        issue(strided(line, pass, OPCODE_LD, line_base(SET, 1 + (line + pass * 5) % LINES), 4, '1));
      end
      wait_idle(DRAIN);
    end
    check_rejects(REJECT_WAY, 1, (1 << REJECT_HELD) | (1 << REJECT_COMPLETE));
  endtask

  // Merges into one entry while another entry replays
  task automatic test_merge_during_replay();
    addr_t   replaying;
    addr_t   merging;
    addr_t   hitting;
    l1_req_t req;
    knobs_directed();
    replaying = line_base(30, 1);
    merging   = line_base(31, 1);
    hitting   = line_base(32, 1);
    preload_line(replaying);
    preload_line(merging);
    preload_line(hitting);
    warm_line(40, hitting);
    clear_counters();

    fill_hold_line[replaying[ADDR_W-1:OFFSET_W]] = '1;
    fill_hold_line[merging[ADDR_W-1:OFFSET_W]]   = '1;
    for (int warp = 0; warp < 16; warp++) begin
      issue(strided(warp, 0, OPCODE_LD, replaying + addr_t'(4 * warp), 4, lane_range(0, 1)));
    end
    issue(strided(33, 0, OPCODE_LD, merging, 4, 1));
    wait_accepted(DRAIN);

    // Replays start while hit-then-merge requests arrive
    wb_stall_permille = 50;
    wb_stall_min      = 5;
    wb_stall_max      = 30;
    fill_hold_line.delete(replaying[ADDR_W-1:OFFSET_W]);
    for (int warp = 16; warp < 32; warp++) begin
      req = new_request(warp, 0, OPCODE_LD, lane_range(0, 8));
      req.addr[0] = hitting + addr_t'(4 * warp);
      for (int lane = 1; lane <= 8 && lane < NUM_LANES; lane++) begin
        req.addr[lane] = merging + addr_t'(4 * (warp + lane * 3));
      end
      issue(req);
    end
    wait_accepted(DRAIN);
    fill_hold_line.delete();
    wait_idle(DRAIN);
    wb_stall_permille = 0;
    check_reg_range("MERGES", ADDR_MERGES, 16, 64'hFFFF_FFFF);
    check_reg_range("REPLAYS", ADDR_REPLAYS, 17, 64'hFFFF_FFFF);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Global traffic over a small set of lines
  task automatic random_global(int warps, int requests);
    l1_req_t    req;
    int         choice;
    for (int count = 0; count < requests; count++) begin
      choice = $urandom_range(99);
      req = new_request($urandom_range(warps - 1), $urandom_range(TAGS - 1), OPCODE_LD, '1);
      if (choice < 25) req.opcode = OPCODE_ST;
      else if (choice < 30) req.opcode = OPCODE_LD_BYPASS;
      else if (choice < 32) req.opcode = OPCODE_FENCE;
      req.mask = lane_mask_t'({$urandom(), $urandom()});
      if (req.mask == '0) req.mask = 1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        req.addr[lane] = line_base($urandom_range(7), 60 + $urandom_range(5)) +
            addr_t'(4 * $urandom_range(31));
        req.data[lane] = next_data();
      end
      send(req);
    end
  endtask

  function automatic bit traffic_in_flight();
    return !u_requester.accepts_done() && u_mem.reads_waiting() > 0 && count_writebacks > 0;
  endfunction

  task automatic test_reset_mid();
    int waited;
    knobs_directed();
    mem_latency_min = 20;
    mem_latency_max = 200;
    wb_ready_percent = 70;

    for (int round = 0; round < 3; round++) begin
      random_global(48, 300);
      wait_cycles(pick_range(100, 600));
      waited = 0;
      while (!traffic_in_flight()) begin
        if (waited++ > DRAIN) fail("requests, fills and writebacks never in flight together");
        @(posedge clk);
      end
      $display("[%0d] reset with %0d reads and %0d acknowledgements waiting", cycle,
               u_mem.reads_waiting(), u_mem.acks_waiting());
      reset_block(pick_range(1, 10));
      if (rst_n !== 1'b1) fail("reset not released");
      wait_cycles(pick_range(0, 5));
      clear_counts();
    end

    wait_idle(DRAIN * 4);
    if (first_credit_cycle <= reset_release_cycle) error("credit before the reset ended");

    // Shared memory and windows after the last reset
    set_window(3, 7, 2);
    shared_fill(3, 0, 64);
    issue(strided(3, 1, OPCODE_LD_SHARED, addr_t'(0), 8, '1));
    random_global(48, 200);
    wait_idle(DRAIN * 4);
  endtask

  task automatic test_reset_first_cycle();
    addr_t       base;
    logic [31:0] id;
    knobs_directed();
    base = line_base(23, 2);
    preload_line(base);

    for (int round = 0; round < 4; round++) begin
      reset_assert();
      wait_cycles(pick_range(2, 6));
      clear_counts();
      ack_in_reset = round % 2 == 1;

      // Requests, a window write, an APB read and memory all waiting
      issue(strided(10, 0, OPCODE_LD, base, 4, '1));
      issue(strided(11, 0, OPCODE_ST, base + (1 << OFFSET_W) + 4 * round, 0, 1));
      fork
        set_window(3, round, 1);
        apb_read(ADDR_ID, id);
        reset_release();
      join
      ack_in_reset = 0;
      if (id !== (ID_MAGIC | 32'(NUM_LANES))) error($sformatf("ID %h read across reset", id));
      if (u_apb.access_edge != reset_release_cycle + 2) begin
        error($sformatf("APB access waiting in reset completed %0d cycles after rst_n rose",
                        u_apb.access_edge - reset_release_cycle));
      end
      if (u_window.last_edge != reset_release_cycle + 3) begin
        error($sformatf("window write waiting in reset taken %0d cycles after rst_n rose",
                        u_window.last_edge - reset_release_cycle));
      end
      wait_idle(DRAIN);
      if (first_credit_cycle != reset_release_cycle + 3) begin
        error($sformatf("first credit %0d cycles after rst_n rose",
                        first_credit_cycle - reset_release_cycle));
      end
      if (first_request_cycle != first_credit_cycle + 1) begin
        error($sformatf("first request at %0d, first credit at %0d", first_request_cycle,
                        first_credit_cycle));
      end

      // The window written as reset ended applies, and the acknowledgement in
      // reset was ignored
      issue(strided(3, 0, OPCODE_ST_SHARED, addr_t'(0), 4, '1));
      issue(strided(3, 1, OPCODE_LD_SHARED, addr_t'(0), 4, '1));
      issue(strided(12, 0, OPCODE_LD, base, 4, '1));
      wait_idle(DRAIN);
      check_reg("ERROR_COUNT[ACK_PROTOCOL]", error_count_addr(ERROR_ACK_PROTOCOL), 0);
      random_global(8, 40);
      wait_cycles(pick_range(20, 200));
    end
    wait_idle(DRAIN);
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task automatic test_csr_regs();
    logic [11:0] unmapped[12];
    logic [31:0] value;
    logic [31:0] first;
    logic        slverr;
    longint      clear_edge;
    longint      first_edge;
    addr_t       base;
    l1_req_t     req;
    int          counts[ERROR_CAUSES];
    knobs_directed();
    base = line_base(24, 2);
    preload_line(base);

    // Values out of reset
    check_reg("ID", ADDR_ID, ID_MAGIC | 32'(NUM_LANES));
    check_reg("CTRL", ADDR_CTRL, 0);
    check_log_empty();
    counts = '{default: 0};
    check_error_counts(counts);
    check_reg_range("CYCLES", ADDR_CYCLES, 1, 400);
    for (int op = 0; op < OPS; op++) begin
      check_reg($sformatf("REQUESTS[%0d]", op), requests_addr(op), 0);
    end
    for (int cause = 0; cause < REJECT_CAUSES; cause++) begin
      check_reg($sformatf("REJECTS[%0d]", cause), ADDR_REJECTS + 12'(4 * cause), 0);
    end

    // Unmapped and unaligned addresses, and writes to read-only registers
    unmapped = '{12'h004, 12'h00C, 12'h018, 12'h03C, 12'h05C, 12'h088, 12'h09C, 12'h0BC, 12'h100,
                 12'hFFC, 12'h001, 12'h042};
    foreach (unmapped[index]) begin
      apb_access(1'b0, unmapped[index], '0, value, slverr);
      if (slverr !== 1'b1 || value !== '0) begin
        error($sformatf("unmapped read %03h gave %h, PSLVERR %b", unmapped[index], value, slverr));
      end
      apb_access(1'b1, unmapped[index], 32'hFFFF_FFFF, value, slverr);
      if (slverr !== 1'b1) error($sformatf("unmapped write %03h without PSLVERR", unmapped[index]));
    end
    apb_access(1'b1, ADDR_ID, 32'h0, value, slverr);
    if (slverr !== 1'b1) error("write to ID without PSLVERR");
    apb_access(1'b1, ADDR_ERROR_INFO, 32'h8000_0000, value, slverr);
    if (slverr !== 1'b1) error("write to ERROR_INFO without PSLVERR");
    check_reg("ID after a write", ADDR_ID, ID_MAGIC | 32'(NUM_LANES));
    check_log_empty();

    // CYCLES counts from the clear, exactly
    settle();
    apb_write(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
    clear_edge = u_apb.access_edge;
    apb_read(ADDR_CYCLES, first);
    first_edge = u_apb.access_edge;
    if (longint'(first) != first_edge - clear_edge) begin
      error($sformatf("CYCLES %0d read %0d cycles after the clear", first,
                      first_edge - clear_edge));
    end
    wait_cycles(100);
    apb_read(ADDR_CYCLES, value);
    if (longint'(value - first) != u_apb.access_edge - first_edge) begin
      error($sformatf("CYCLES moved %0d over %0d cycles", value - first,
                      u_apb.access_edge - first_edge));
    end

    // One request of each operation
    set_window(5, 3, 1);
    clear_counters();
    req = strided(1, 0, OPCODE_LD, base, 4 * LANE_STEP, '1);
    issue(req);
    wait_idle(DRAIN);
    issue(strided(1, 1, OPCODE_LD, base, 4 * LANE_STEP, '1));
    wait_idle(DRAIN);
    check_reg("SECTOR_HITS", ADDR_SECTOR_HITS, 32'(sector_count(req)));
    check_reg("SECTOR_MISSES", ADDR_SECTOR_MISSES, 32'(sector_count(req)));
    issue(strided(2, 0, OPCODE_ST, base + 128, 4, '1));
    issue(strided(5, 0, OPCODE_ST_SHARED, addr_t'(0), 4, '1));
    wait_idle(DRAIN);
    issue(strided(5, 1, OPCODE_LD_SHARED, addr_t'(0), 4, '1));
    issue(strided(6, 0, OPCODE_LD_BYPASS, base + 256, 4, '1));
    issue(new_request(7, 0, OPCODE_FENCE, '1));
    wait_idle(DRAIN);
    check_reg("REQUESTS[LD]", requests_addr(int'(OP_LD)), 2);
    for (int op = 1; op < OPS; op++) begin
      check_reg($sformatf("REQUESTS[%0d]", op), requests_addr(op), 1);
    end
    check_reg("MEM_READS", ADDR_MEM_READS, 2);
    check_reg("MEM_WRITES", ADDR_MEM_WRITES, 1);
    check_reg("FILLS", ADDR_FILLS, 2);
    check_reg("REPLAYS", ADDR_REPLAYS, 2);
    check_reg("ACCESSES", ADDR_ACCESSES, 9);
    check_reg("CONFLICT_PASSES", ADDR_CONFLICT_PASSES, 0);

    // Clearing the counters
    clear_counters();
    for (int op = 0; op < OPS; op++) begin
      check_reg($sformatf("REQUESTS[%0d]", op), requests_addr(op), 0);
    end
    check_reg("ACCESSES", ADDR_ACCESSES, 0);
    check_reg("MEM_READS", ADDR_MEM_READS, 0);
    check_reg("FILLS", ADDR_FILLS, 0);
    check_reg("FENCE_WAIT", ADDR_FENCE_WAIT, 0);

    // The log keeps the first error until cleared
    issue(strided(8, 3, OPCODE_LD, base + 1, 4, 1));
    issue(new_request(9, 4, 6'd9, '1));
    wait_idle(DRAIN);
    check_error_log(ERROR_MISALIGNED, 8, 3, 0, base + 1, 1, 1);
    counts[ERROR_MISALIGNED] = 1;
    counts[ERROR_OPCODE] = 1;
    check_error_counts(counts);
    clear_errors();
    check_log_empty();
    check_error_counts(counts);
    issue(new_request(10, 5, 6'd9, '1));
    wait_idle(DRAIN);
    check_error_log(ERROR_OPCODE, 10, 5, 0, '0, 1, 1);
    clear_counters();
    counts = '{default: 0};
    check_error_counts(counts);

    // Reset clears the counters and the log
    reset_block(4);
    wait_cycles(10);
    check_log_empty();
    check_reg("ACCESSES after reset", ADDR_ACCESSES, 0);
    check_reg("REQUESTS[ST] after reset", requests_addr(int'(OP_ST)), 0);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_directed(string name, output bit found);
    found = 1;
    case (name)
      "smoke": test_smoke();
      "ops_each": test_ops_each();
      "hit_basic": test_hit_basic();
      "miss_basic": test_miss_basic();
      "merge_basic": test_merge_basic();
      "partial_line": test_partial_line();
      "reject_entries": test_reject_entries();
      "reject_waiters": test_reject_waiters();
      "reject_ways": test_reject_ways();
      "reject_closed": test_reject_closed();
      "reject_complete": test_reject_complete();
      "progress_flood": test_progress_flood();
      "progress_rotation": test_progress_rotation();
      "progress_others_allocate": test_progress_others_allocate();
      "store_pending_fill": test_store_pending_fill();
      "store_pending_replay": test_store_pending_replay();
      "fence_writes": test_fence_writes();
      "fence_fill_before_ack": test_fence_fill_before_ack();
      "bypass_valid": test_bypass_valid();
      "bypass_entry": test_bypass_entry();
      "shared_conflict_n": test_shared_conflict_n();
      "shared_broadcast_store": test_shared_broadcast_store();
      "misaligned": test_misaligned();
      "out_of_window": test_out_of_window();
      "bad_opcode": test_bad_opcode();
      "fill_error": test_fill_error();
      "protocol_errors": test_protocol_errors();
      "wb_stall_uncoalesced": test_wb_stall_uncoalesced();
      "streaming_one_set": test_streaming_one_set();
      "merge_during_replay": test_merge_during_replay();
      "reset_mid": test_reset_mid();
      "reset_first_cycle": test_reset_first_cycle();
      "csr_regs": test_csr_regs();
      default: found = 0;
    endcase
  endtask
