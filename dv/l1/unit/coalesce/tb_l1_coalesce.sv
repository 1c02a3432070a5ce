// ============================================================================
// tb_l1_coalesce.sv : coalescer unit testbench
// ============================================================================

module tb_l1_coalesce
  import yws_l1_pkg::*;
;

  localparam longint WATCHDOG = 2000000;
  localparam int LINE_POOL = 6;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Request as the testbench built it, with the expected access count
  typedef struct {
    l1_areq_t areq;
    int       passes;
    int       serial;
  } request_t;

  // Progress of the request whose accesses are leaving C
  typedef struct {
    request_t   request;
    lane_mask_t seen;
    int         passes;
  } progress_t;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic          clk;
  logic          rst_n;
  logic          req_co_valid_a;
  logic          co_req_ready_a;
  l1_areq_t      req_co_areq_a;
  logic          prt_co_replay_valid_c;
  logic          co_prt_replay_ready_c;
  l1_replay_t    prt_co_replay_c;
  logic          mem_co_fill_valid_c;
  logic          co_mem_fill_take_c;
  l1_fill_t      mem_co_fill_c;
  logic          mem_co_slot_ok_c;
  logic          co_mem_slot_take_c;
  logic          mem_co_writes_idle_c;
  logic          resp_co_record_ok_c;
  logic          co_resp_record_take_c;
  logic          resp_co_accept_ok_c;
  logic          co_resp_accept_take_c;
  logic          co_tag_valid_c;
  l1_access_t    co_tag_access_c;
  logic          co_tag_fill_valid_c;
  l1_fill_t      co_tag_fill_c;
  l1_co_events_t co_csr_events_c;

  yws_l1_coalesce u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_co_valid_a       (req_co_valid_a),
      .co_req_ready_a       (co_req_ready_a),
      .req_co_areq_a        (req_co_areq_a),
      .prt_co_replay_valid_c(prt_co_replay_valid_c),
      .co_prt_replay_ready_c(co_prt_replay_ready_c),
      .prt_co_replay_c      (prt_co_replay_c),
      .mem_co_fill_valid_c  (mem_co_fill_valid_c),
      .co_mem_fill_take_c   (co_mem_fill_take_c),
      .mem_co_fill_c        (mem_co_fill_c),
      .mem_co_slot_ok_c     (mem_co_slot_ok_c),
      .co_mem_slot_take_c   (co_mem_slot_take_c),
      .mem_co_writes_idle_c (mem_co_writes_idle_c),
      .resp_co_record_ok_c  (resp_co_record_ok_c),
      .co_resp_record_take_c(co_resp_record_take_c),
      .resp_co_accept_ok_c  (resp_co_accept_ok_c),
      .co_resp_accept_take_c(co_resp_accept_take_c),
      .co_tag_valid_c       (co_tag_valid_c),
      .co_tag_access_c      (co_tag_access_c),
      .co_tag_fill_valid_c  (co_tag_fill_valid_c),
      .co_tag_fill_c        (co_tag_fill_c),
      .co_csr_events_c      (co_csr_events_c)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  // Sources
  request_t            request_queue            [          $];
  l1_replay_t          replay_queue             [          $];
  l1_fill_t            fill_queue               [          $];
  l1_fill_t            fill_buffer              [          $];
  int                  fill_age                 [          $];
  request_t            a_request;
  logic                a_valid;
  l1_replay_t          replay;
  logic                replay_valid;

  // Knobs, in percent per cycle
  int                  a_percent;
  int                  replay_percent;
  int                  fill_percent;
  int                  slot_percent;
  int                  record_percent;
  int                  accept_percent;
  int                  idle_percent;
  bit                  traffic_enable;

  // Model state
  logic                model_first;
  lane_mask_t          model_remaining;
  int                  model_fill_wait;
  logic          [1:0] model_store_history;

  // Expected registered outputs
  logic                expect_valid;
  l1_access_t          expect_access;
  logic                expect_fill_valid;
  l1_fill_t            expect_fill;
  l1_co_events_t       expect_events;

  // End-to-end tracking
  request_t            presented                [          $];
  progress_t           progress;
  logic                progress_active;
  int                  serial;
  longint              cycle;
  int                  seed;
  longint              last_store_cycle;
  logic                idle_history             [longint];

  // Counts
  int                  requests_done;
  int                  accesses_seen;
  int                  replays_seen;
  int                  fills_seen;
  int                  fills_paired;
  int                  fills_urgent;
  int                  fences_waited;
  int                  replay_blocked_head_went;
  int                  replay_over_head;
  int                  accept_takes;
  int                  record_takes;
  int                  slot_takes;
  int                  shared_word_stores;
  int                  handshakes;
  longint              first_handshake_cycle;
  longint              last_handshake_cycle;
  int                  passes_by_n              [1:NUM_LANES];

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic is_global(op_e op);
    return (op == OP_LD) || (op == OP_ST) || (op == OP_LD_BYPASS);
  endfunction

  function automatic logic is_shared(op_e op);
    return (op == OP_LD_SHARED) || (op == OP_ST_SHARED);
  endfunction

  function automatic logic is_load(op_e op);
    return (op == OP_LD) || (op == OP_LD_SHARED) || (op == OP_LD_BYPASS);
  endfunction

  function automatic logic is_store(op_e op);
    return (op == OP_ST) || (op == OP_ST_SHARED);
  endfunction

  function automatic lane_data_t random_lane_data();
    lane_data_t data;
    for (int lane = 0; lane < NUM_LANES; lane++) data[lane] = $urandom;
    return data;
  endfunction

  function automatic line_data_t random_line_data();
    line_data_t data;
    for (int b = 0; b < NUM_BANKS; b++) data[b] = $urandom;
    return data;
  endfunction

  function automatic bank_mask_t banks_of(lane_mask_t lanes, lane_bank_t bank);
    bank_mask_t banks = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lanes[lane]) banks[bank[lane]] = 1'b1;
    end
    return banks;
  endfunction

  function automatic sector_mask_t sectors_of(bank_mask_t banks);
    sector_mask_t sectors = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (banks[b]) sectors[b/WORDS_PER_SECTOR] = 1'b1;
    end
    return sectors;
  endfunction

  function automatic bank_mask_t fill_banks_of(sector_mask_t sectors);
    bank_mask_t banks = '0;
    for (int b = 0; b < NUM_BANKS; b++) banks[b] = sectors[b/WORDS_PER_SECTOR];
    return banks;
  endfunction

  // Accesses a request needs: distinct lines of a global request, the
  // largest count of distinct words in one bank of a shared request
  function automatic int passes_of(l1_areq_t areq);
    int count;
    if (areq.op == OP_FENCE || areq.mask == '0 || !(is_global(areq.op) || is_shared(areq.op)))
      return 1;
    count = 0;
    if (is_global(areq.op)) begin
      line_t lines[$];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit found = 0;
        if (!areq.mask[lane]) continue;
        foreach (lines[k]) if (lines[k] == areq.line[lane]) found = 1;
        if (!found) lines.push_back(areq.line[lane]);
      end
      return lines.size();
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      shared_row_t rows[$];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit found = 0;
        if (!areq.mask[lane] || areq.bank[lane] != bank_t'(b)) continue;
        foreach (rows[k]) if (rows[k] == areq.row[lane]) found = 1;
        if (!found) rows.push_back(areq.row[lane]);
      end
      if (rows.size() > count) count = rows.size();
    end
    return count;
  endfunction

  // The A stage's matrices, from bank and row over performed shared lanes
  function automatic void fill_matrices(ref l1_areq_t areq);
    areq.same_bank = '0;
    areq.same_word = '0;
    if (!is_shared(areq.op)) return;
    for (int i = 0; i < NUM_LANES; i++) begin
      for (int j = 0; j < NUM_LANES; j++) begin
        if (areq.mask[i] && areq.mask[j] && areq.bank[i] == areq.bank[j]) begin
          areq.same_bank[i][j] = 1'b1;
          areq.same_word[i][j] = areq.row[i] == areq.row[j];
        end
      end
    end
  endfunction

  function automatic request_t finish_request(l1_areq_t areq);
    request_t request;
    fill_matrices(areq);
    request.areq   = areq;
    request.passes = passes_of(areq);
    request.serial = serial;
    serial++;
    return request;
  endfunction

  function automatic l1_areq_t base_request(op_e op);
    l1_areq_t areq;
    areq.warp = warp_t'($urandom_range(NUM_WARPS - 1));
    areq.tag  = tag_t'($urandom);
    areq.dst  = dst_t'($urandom);
    areq.op   = op;
    areq.mask = '0;
    areq.zero = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      areq.line[lane] = line_t'({$urandom, $urandom});
      areq.bank[lane] = bank_t'($urandom);
      areq.row[lane]  = shared_row_t'($urandom);
    end
    areq.same_bank = '0;
    areq.same_word = '0;
    areq.data = random_lane_data();
    return areq;
  endfunction

  // Active and erroneous lanes. A load's erroneous lanes write back zero.
  function automatic void random_lanes(ref l1_areq_t areq, input int active_percent,
                                       input int error_percent);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if ($urandom_range(99) >= active_percent) continue;
      if ($urandom_range(99) < error_percent) begin
        if (is_load(areq.op)) areq.zero[lane] = 1'b1;
      end else begin
        areq.mask[lane] = 1'b1;
      end
    end
  endfunction

  // Global request over a few lines, with repeated words
  function automatic request_t make_global(op_e op, int lines, int active_percent,
                                           int error_percent);
    l1_areq_t areq;
    line_t    pool[LINE_POOL];
    areq = base_request(op);
    foreach (pool[k]) pool[k] = line_t'({$urandom, $urandom});
    // Lines that differ only in their low bits too
    pool[1] = pool[0] ^ line_t'(1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      areq.line[lane] = pool[$urandom_range(lines-1)];
      areq.bank[lane] = ($urandom_range(3) == 0) ? bank_t'(lane) : bank_t'($urandom_range(7));
      if ($urandom_range(1) == 0) areq.bank[lane] = bank_t'($urandom);
    end
    random_lanes(areq, active_percent, error_percent);
    return finish_request(areq);
  endfunction

  // Shared request with an n-way conflict in one bank, broadcast lanes among
  // the conflicting ones and at most n words in every other bank
  function automatic request_t make_shared(op_e op, int n, int active_percent, int error_percent);
    l1_areq_t    areq;
    int          hot_bank;
    int          order    [NUM_LANES];
    shared_row_t hot_rows [        $];
    shared_row_t bank_rows[NUM_BANKS] [$];
    request_t    request;

    areq = base_request(op);
    random_lanes(areq, active_percent, error_percent);
    hot_bank = $urandom_range(NUM_BANKS - 1);
    while (hot_rows.size() < n) begin
      shared_row_t row = shared_row_t'($urandom);
      bit          found = 0;
      foreach (hot_rows[k]) if (hot_rows[k] == row) found = 1;
      if (!found) hot_rows.push_back(row);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      int words = $urandom_range(1, n);
      for (int k = 0; k < words; k++) bank_rows[b].push_back(shared_row_t'($urandom));
    end

    // n lanes in random order cover the hot bank's words and are performed
    foreach (order[k]) order[k] = k;
    order.shuffle();
    for (int k = 0; k < NUM_LANES; k++) begin
      int lane = order[k];
      if (k < n) begin
        areq.mask[lane] = 1'b1;
        areq.zero[lane] = 1'b0;
        areq.bank[lane] = bank_t'(hot_bank);
        areq.row[lane]  = hot_rows[k];
      end else if ($urandom_range(1) == 0) begin
        areq.bank[lane] = bank_t'(hot_bank);
        areq.row[lane]  = hot_rows[$urandom_range(n-1)];
      end else begin
        int b = $urandom_range(NUM_BANKS - 1);
        areq.bank[lane] = bank_t'(b);
        if (b == hot_bank) areq.row[lane] = hot_rows[$urandom_range(n-1)];
        else areq.row[lane] = bank_rows[b][$urandom_range(bank_rows[b].size()-1)];
      end
    end
    request = finish_request(areq);
    if (request.passes != n)
      $fatal(1, "testbench built a %0d-way request for n %0d", request.passes, n);
    return request;
  endfunction

  function automatic request_t make_fence();
    l1_areq_t areq;
    areq = base_request(OP_FENCE);
    areq.mask = lane_mask_t'({$urandom, $urandom});
    return finish_request(areq);
  endfunction

  // Requests with nothing to perform: no lane, every lane in error, or an
  // undefined opcode
  function automatic request_t make_empty();
    l1_areq_t areq;
    op_e      ops  [5] = '{OP_LD, OP_ST, OP_LD_SHARED, OP_ST_SHARED, OP_LD_BYPASS};
    case ($urandom_range(
        2
    ))
      0: areq = base_request(ops[$urandom_range(4)]);
      1: begin
        areq = base_request(ops[$urandom_range(4)]);
        if (is_load(areq.op)) areq.zero = lane_mask_t'({$urandom, $urandom});
      end
      default: areq = base_request(OP_INVALID);
    endcase
    return finish_request(areq);
  endfunction

  function automatic l1_replay_t make_replay();
    l1_replay_t r;
    r.entry = entry_t'($urandom);
    r.last  = 1'($urandom_range(1));
    r.warp  = warp_t'($urandom_range(NUM_WARPS - 1));
    r.tag   = tag_t'($urandom);
    r.dst   = dst_t'($urandom);
    r.mask  = lane_mask_t'({$urandom, $urandom});
    if ($urandom_range(3) == 0) r.mask = lane_mask_t'(1) << $urandom_range(NUM_LANES - 1);
    if (r.mask == '0) r.mask = lane_mask_t'(1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      r.bank[lane] = ($urandom_range(1) == 0) ? bank_t'(lane) : bank_t'($urandom);
    end
    r.row = cache_row_t'($urandom);
    return r;
  endfunction

  function automatic l1_fill_t make_fill();
    l1_fill_t f;
    f.id      = entry_t'($urandom);
    f.sectors = sector_mask_t'($urandom_range(1, (1 << SECTORS) - 1));
    if ($urandom_range(1) == 0) f.sectors = sector_mask_t'(1) << $urandom_range(SECTORS - 1);
    f.error = $urandom_range(7) == 0;
    f.data  = random_line_data();
    return f;
  endfunction

  // ==========================================================================
  // Model of one cycle at C
  // ==========================================================================

  function automatic access_kind_e model_kind(l1_areq_t areq, lane_mask_t remaining);
    if (areq.op == OP_FENCE) return ACCESS_FENCE;
    if (remaining == '0) return ACCESS_NONE;
    if (is_global(areq.op)) return ACCESS_GLOBAL;
    if (is_shared(areq.op)) return ACCESS_SHARED;
    return ACCESS_NONE;
  endfunction

  // Global: every remaining lane in the line of the lowest remaining lane.
  // Shared: per bank, the lowest remaining lane's word and every remaining
  // lane naming it.
  function automatic lane_mask_t model_lanes(l1_areq_t areq, lane_mask_t remaining,
                                             access_kind_e kind);
    lane_mask_t lanes = '0;
    if (kind == ACCESS_GLOBAL) begin
      int lowest = -1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (remaining[lane] && lowest < 0) lowest = lane;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (remaining[lane] && areq.line[lane] == areq.line[lowest]) lanes[lane] = 1'b1;
      end
    end else if (kind == ACCESS_SHARED) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        int lowest = -1;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (remaining[lane] && areq.bank[lane] == bank_t'(b) && lowest < 0) lowest = lane;
        end
        if (lowest < 0) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (remaining[lane] && areq.bank[lane] == bank_t'(b) &&
              areq.row[lane] == areq.row[lowest])
            lanes[lane] = 1'b1;
        end
      end
    end
    return lanes;
  endfunction

  // Store data per word from the highest lane naming it
  function automatic line_data_t model_store_data(l1_areq_t areq, lane_mask_t lanes);
    line_data_t data = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lanes[lane]) data[areq.bank[lane]] = areq.data[lane];
    end
    return data;
  endfunction

  task automatic check_equal(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      $fatal(1, "cycle %0d: %s is %0h, expected %0h", cycle, what, got, expected);
    end
  endtask

  // Compares the combinational outputs of this cycle with the model, then
  // moves the model, the sources and the expected registered outputs on.
  task automatic model_cycle();
    l1_areq_t     areq;
    lane_mask_t   remaining;
    access_kind_e kind;
    lane_mask_t   lanes;
    logic         last;
    logic         need_accept;
    logic         need_record;
    logic         need_slot;
    logic         fence_clear;
    logic         head_ok;
    logic         fill_valid;
    logic         fill_urgent;
    logic         replay_go;
    logic         head_go;
    logic         access_go;
    bank_mask_t   access_banks;
    logic         fill_go;

    areq = a_request.areq;
    remaining = model_first ? areq.mask : model_remaining;
    kind = model_kind(areq, remaining);
    lanes = model_lanes(areq, remaining, kind);
    last = (kind == ACCESS_FENCE) || (kind == ACCESS_NONE) || ((remaining & ~lanes) == '0);

    need_accept = model_first;
    need_record = model_first && is_load(areq.op);
    need_slot = kind == ACCESS_GLOBAL;
    fence_clear = mem_co_writes_idle_c && (model_store_history == '0);
    head_ok     = (!need_accept || resp_co_accept_ok_c) && (!need_record || resp_co_record_ok_c) &&
        (!need_slot || mem_co_slot_ok_c) && (kind != ACCESS_FENCE || fence_clear);

    fill_valid = fill_buffer.size() != 0;
    fill_urgent = fill_valid && (model_fill_wait == FILL_WAIT_LIMIT);
    replay_go = !fill_urgent && replay_valid && resp_co_record_ok_c;
    head_go = !fill_urgent && !replay_go && a_valid && head_ok;
    access_go = replay_go || head_go;

    if (replay_go) access_banks = banks_of(replay.mask, replay.bank);
    else if (head_go) access_banks = banks_of(lanes, areq.bank);
    else access_banks = '0;
    fill_go = fill_valid && (fill_urgent || !access_go ||
                             ((access_banks & fill_banks_of(fill_buffer[0].sectors)) == '0));

    // Combinational outputs
    check_equal("co_req_ready_a", co_req_ready_a, head_go && last);
    check_equal("co_prt_replay_ready_c", co_prt_replay_ready_c, replay_go);
    check_equal("co_mem_fill_take_c", co_mem_fill_take_c, fill_go);
    check_equal("co_mem_slot_take_c", co_mem_slot_take_c, head_go && need_slot);
    check_equal("co_resp_record_take_c", co_resp_record_take_c,
                replay_go || (head_go && need_record));
    check_equal("co_resp_accept_take_c", co_resp_accept_take_c, head_go && need_accept);

    // Counts
    if (fill_go && access_go) fills_paired++;
    if (fill_urgent) fills_urgent++;
    if (a_valid && kind == ACCESS_FENCE && !head_go) fences_waited++;
    if (prt_co_replay_valid_c && !resp_co_record_ok_c && head_go) replay_blocked_head_went++;
    if (replay_go && a_valid && head_ok) replay_over_head++;
    if (co_resp_accept_take_c) accept_takes++;
    if (co_resp_record_take_c) record_takes++;
    if (co_mem_slot_take_c) slot_takes++;
    if (head_go && is_store(areq.op) && $countones(lanes) > $countones(access_banks)) begin
      shared_word_stores++;
    end
    if (head_go && last) begin
      if (handshakes == 0) first_handshake_cycle = cycle;
      last_handshake_cycle = cycle;
      handshakes++;
    end

    // Expected registered outputs
    expect_valid  = access_go;
    expect_access = '0;
    if (replay_go) begin
      expect_access.kind        = ACCESS_REPLAY;
      expect_access.op          = OP_LD;
      expect_access.warp        = replay.warp;
      expect_access.tag         = replay.tag;
      expect_access.dst         = replay.dst;
      expect_access.mask        = replay.mask;
      expect_access.sectors     = sectors_of(access_banks);
      expect_access.bank        = replay.bank;
      expect_access.words       = access_banks;
      expect_access.entry       = replay.entry;
      expect_access.replay_row  = replay.row;
      expect_access.replay_last = replay.last;
    end else if (head_go) begin
      expect_access.kind  = kind;
      expect_access.op    = areq.op;
      expect_access.warp  = areq.warp;
      expect_access.tag   = areq.tag;
      expect_access.dst   = areq.dst;
      expect_access.first = model_first;
      expect_access.last  = last;
      expect_access.mask  = lanes;
      expect_access.zero  = model_first ? areq.zero : '0;
      for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
        if (kind == ACCESS_GLOBAL && remaining[lane]) expect_access.line = areq.line[lane];
      end
      expect_access.sectors = (kind == ACCESS_GLOBAL) ? sectors_of(access_banks) : '0;
      expect_access.bank    = areq.bank;
      expect_access.row     = areq.row;
      expect_access.words   = access_banks;
      expect_access.data    = model_store_data(areq, lanes);
    end
    expect_fill_valid = fill_go;
    if (fill_go) expect_fill = fill_buffer[0];
    expect_events.access = access_go;
    expect_events.replay = replay_go;
    expect_events.conflict_pass = head_go && kind == ACCESS_SHARED && !model_first;
    expect_events.fence_wait = a_valid && kind == ACCESS_FENCE && !head_go;

    // Model state
    model_store_history = {
      model_store_history[0], head_go && kind == ACCESS_GLOBAL && areq.op == OP_ST
    };
    if (head_go) begin
      model_first     = last;
      model_remaining = remaining & ~lanes;
    end
    if (fill_go || !fill_valid) model_fill_wait = 0;
    else model_fill_wait++;

    // Sources
    if (head_go && last) a_valid = 1'b0;
    if (replay_go) replay_valid = 1'b0;
    if (fill_go) begin
      if (fill_age[0] > FILL_WAIT_LIMIT) begin
        $fatal(1, "cycle %0d: fill taken after waiting %0d cycles", cycle, fill_age[0]);
      end
      void'(fill_buffer.pop_front());
      void'(fill_age.pop_front());
    end else if (fill_valid) begin
      fill_age[0]++;
    end
    idle_history[cycle] = mem_co_writes_idle_c;
  endtask

  // ==========================================================================
  // Registered outputs and end-to-end checks
  // ==========================================================================

  task automatic check_access();
    l1_access_t got;
    got = co_tag_access_c;
    check_equal("kind", got.kind, expect_access.kind);
    check_equal("op", got.op, expect_access.op);
    check_equal("warp", got.warp, expect_access.warp);
    check_equal("tag", got.tag, expect_access.tag);
    check_equal("dst", got.dst, expect_access.dst);
    check_equal("first", got.first, expect_access.first);
    check_equal("last", got.last, expect_access.last);
    check_equal("mask", got.mask, expect_access.mask);
    check_equal("zero", got.zero, expect_access.zero);
    check_equal("line", got.line, expect_access.line);
    check_equal("sectors", got.sectors, expect_access.sectors);
    check_equal("words", got.words, expect_access.words);
    if (got.bank != expect_access.bank) $fatal(1, "cycle %0d: lane banks differ", cycle);
    if (got.kind != ACCESS_REPLAY && got.row != expect_access.row) begin
      $fatal(1, "cycle %0d: lane rows differ", cycle);
    end
    check_equal("entry", got.entry, expect_access.entry);
    check_equal("replay_row", got.replay_row, expect_access.replay_row);
    check_equal("replay_last", got.replay_last, expect_access.replay_last);
    if (got.kind != ACCESS_REPLAY && is_store(got.op)) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (got.words[b] && got.data[b] !== expect_access.data[b]) begin
          $fatal(1, "cycle %0d: store word %0d is %h, expected %h", cycle, b, got.data[b],
                 expect_access.data[b]);
        end
      end
    end
  endtask

  // Every lane of a request leaves exactly once, in the expected number of
  // accesses, with first and last on the ends
  task automatic track_request(l1_access_t got);
    if (!progress_active) begin
      if (presented.size() == 0) $fatal(1, "cycle %0d: access with no request", cycle);
      progress.request = presented.pop_front();
      progress.seen = '0;
      progress.passes = 0;
      progress_active = 1'b1;
      if (!got.first) $fatal(1, "cycle %0d: first access without first", cycle);
    end else if (got.first) begin
      $fatal(1, "cycle %0d: first flag on a later access", cycle);
    end
    if (got.warp != progress.request.areq.warp || got.tag != progress.request.areq.tag) begin
      $fatal(1, "cycle %0d: access of request %0d out of order", cycle, progress.request.serial);
    end
    if ((progress.seen & got.mask) != '0) begin
      $fatal(1, "cycle %0d: lanes %h left C twice", cycle, progress.seen & got.mask);
    end
    if (got.mask == '0 && got.kind != ACCESS_FENCE && got.kind != ACCESS_NONE) begin
      $fatal(1, "cycle %0d: empty access", cycle);
    end
    progress.seen |= got.mask;
    progress.passes++;
    if (got.kind == ACCESS_GLOBAL && got.op == OP_ST) last_store_cycle = cycle - 1;
    if (got.kind == ACCESS_FENCE) begin
      // The FENCE left C in the previous cycle
      if (!idle_history[cycle-1]) $fatal(1, "cycle %0d: FENCE left with writes pending", cycle);
      if (cycle - 1 - last_store_cycle <= 2) begin
        $fatal(1, "cycle %0d: FENCE left %0d cycles behind a store", cycle,
               cycle - 1 - last_store_cycle);
      end
    end
    if (got.last) begin
      l1_areq_t   areq = progress.request.areq;
      lane_mask_t expected_lanes;
      expected_lanes = (is_global(areq.op) || is_shared(areq.op)) ? areq.mask : '0;
      if (progress.seen != expected_lanes) begin
        $fatal(1, "cycle %0d: request %0d lanes %h, expected %h", cycle, progress.request.serial,
               progress.seen, expected_lanes);
      end
      if (progress.passes != progress.request.passes) begin
        $fatal(1, "cycle %0d: request %0d took %0d accesses, expected %0d", cycle,
               progress.request.serial, progress.passes, progress.request.passes);
      end
      if (is_shared(areq.op) && areq.mask != '0) passes_by_n[progress.passes]++;
      progress_active = 1'b0;
      requests_done++;
    end
  endtask

  task automatic check_registered();
    check_equal("co_tag_valid_c", co_tag_valid_c, expect_valid);
    check_equal("co_tag_fill_valid_c", co_tag_fill_valid_c, expect_fill_valid);
    check_equal("co_csr_events_c", co_csr_events_c, expect_events);
    if (co_tag_fill_valid_c && co_tag_fill_c != expect_fill) begin
      $fatal(1, "cycle %0d: fill record differs", cycle);
    end
    if (co_tag_fill_valid_c) fills_seen++;
    if (co_tag_valid_c) begin
      check_access();
      accesses_seen++;
      if (co_tag_access_c.kind == ACCESS_REPLAY) replays_seen++;
      else track_request(co_tag_access_c);
    end
  endtask

  // ==========================================================================
  // Clock and drive
  // ==========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic drive_idle();
    req_co_valid_a        = 1'b0;
    req_co_areq_a         = '0;
    prt_co_replay_valid_c = 1'b0;
    prt_co_replay_c       = '0;
    mem_co_fill_valid_c   = 1'b0;
    mem_co_fill_c         = '0;
    mem_co_slot_ok_c      = 1'b0;
    mem_co_writes_idle_c  = 1'b0;
    resp_co_record_ok_c   = 1'b0;
    resp_co_accept_ok_c   = 1'b0;
  endtask

  task automatic drive();
    if (traffic_enable) begin
      if (!a_valid && request_queue.size() != 0 && $urandom_range(99) < a_percent) begin
        a_request = request_queue.pop_front();
        a_valid   = 1'b1;
        presented.push_back(a_request);
      end
      if (!replay_valid && replay_queue.size() != 0 && $urandom_range(99) < replay_percent) begin
        replay       = replay_queue.pop_front();
        replay_valid = 1'b1;
      end
      if (fill_buffer.size() < FILL_DEPTH && fill_queue.size() != 0 && $urandom_range(
              99
          ) < fill_percent) begin
        fill_buffer.push_back(fill_queue.pop_front());
        fill_age.push_back(0);
      end
    end
    req_co_valid_a = a_valid;
    req_co_areq_a = a_valid ? a_request.areq : l1_areq_t'({$bits(l1_areq_t) / 32 + 1{$urandom}});
    prt_co_replay_valid_c = replay_valid;
    prt_co_replay_c = replay_valid ? replay : l1_replay_t'({$bits(l1_replay_t) / 32 + 1{$urandom}});
    mem_co_fill_valid_c = fill_buffer.size() != 0;
    mem_co_fill_c = (fill_buffer.size() != 0) ? fill_buffer[0] :
        l1_fill_t'({$bits(l1_fill_t) / 32 + 1{$urandom}});
    mem_co_slot_ok_c = $urandom_range(99) < slot_percent;
    resp_co_record_ok_c = $urandom_range(99) < record_percent;
    resp_co_accept_ok_c = $urandom_range(99) < accept_percent;
    mem_co_writes_idle_c = $urandom_range(99) < idle_percent;
  endtask

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    if (!rst_n) begin
      drive_idle();
      #1;
      if (co_tag_valid_c || co_tag_fill_valid_c || co_csr_events_c != '0) begin
        $fatal(1, "cycle %0d: output valid in reset", cycle);
      end
    end else begin
      check_registered();
      drive();
      #1;
      model_cycle();
    end
  end

  // ==========================================================================
  // Test control
  // ==========================================================================

  task automatic set_knobs(int a, int replay_p, int fill_p, int slot, int record, int accept,
                           int idle);
    a_percent      = a;
    replay_percent = replay_p;
    fill_percent   = fill_p;
    slot_percent   = slot;
    record_percent = record;
    accept_percent = accept;
    idle_percent   = idle;
  endtask

  task automatic clear_model();
    request_queue.delete();
    replay_queue.delete();
    fill_queue.delete();
    fill_buffer.delete();
    fill_age.delete();
    presented.delete();
    a_valid             = 1'b0;
    replay_valid        = 1'b0;
    model_first         = 1'b1;
    model_remaining     = '0;
    model_fill_wait     = 0;
    model_store_history = '0;
    expect_valid        = 1'b0;
    expect_fill_valid   = 1'b0;
    expect_events       = '0;
    progress_active     = 1'b0;
    last_store_cycle    = -100;
  endtask

  task automatic apply_reset(int cycles);
    traffic_enable = 1'b0;
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(negedge clk);
    #2;
    rst_n = 1'b1;
    traffic_enable = 1'b1;
  endtask

  task automatic drain(string name);
    int wait_cycles = 0;
    set_knobs(100, 100, 100, 100, 100, 100, 100);
    while (request_queue.size() != 0 || replay_queue.size() != 0 || fill_queue.size() != 0 ||
           fill_buffer.size() != 0 || a_valid || replay_valid || progress_active) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 20000) $fatal(1, "%s: no progress while draining", name);
    end
    repeat (2) @(negedge clk);
  endtask

  function automatic op_e random_global_op();
    case ($urandom_range(
        2
    ))
      0: return OP_LD;
      1: return OP_ST;
      default: return OP_LD_BYPASS;
    endcase
  endfunction

  function automatic op_e random_shared_op();
    return ($urandom_range(1) == 0) ? OP_LD_SHARED : OP_ST_SHARED;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_global();
    for (int k = 0; k < 300; k++) begin
      request_queue.push_back(make_global(random_global_op(), $urandom_range(1, LINE_POOL), 90, 10
                              ));
    end
    // Fully coalesced, fully uncoalesced and single-lane requests
    for (int k = 0; k < 20; k++) begin
      request_t request;
      request = make_global(OP_LD, 1, 100, 0);
      request_queue.push_back(request);
      request = make_global(OP_ST, 1, 100, 0);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        request.areq.line[lane] = line_t'(lane * 977 + k);
      end
      request.passes = NUM_LANES;
      request_queue.push_back(request);
      request = make_global(OP_LD_BYPASS, 1, 3, 0);
      request_queue.push_back(request);
    end
    set_knobs(80, 0, 0, 100, 100, 100, 100);
    drain("global, no stalls");
    for (int k = 0; k < 400; k++) begin
      request_queue.push_back(make_global(random_global_op(), $urandom_range(1, LINE_POOL), 80, 15
                              ));
    end
    set_knobs(70, 0, 0, 70, 70, 70, 100);
    repeat (1000) @(negedge clk);
    drain("global, stalls");
    $display("global grouping: %0d requests done", requests_done);
  endtask

  task automatic test_shared();
    for (int round = 0; round < 6; round++) begin
      for (int n = 1; n <= NUM_LANES; n++) begin
        request_queue.push_back(make_shared(random_shared_op(), n, 85, 10));
      end
    end
    set_knobs(90, 0, 0, 100, 60, 60, 100);
    repeat (3000) @(negedge clk);
    drain("shared conflicts");
    for (int n = 1; n <= NUM_LANES; n++) begin
      if (passes_by_n[n] == 0) $fatal(1, "no shared request took %0d passes", n);
    end
    $display("shared conflicts: every N from 1 to %0d seen", NUM_LANES);
  endtask

  // Single-access requests back to back leave C one per cycle
  task automatic test_throughput();
    int count = 256;
    for (int k = 0; k < count; k++) begin
      if (k % 2 == 0) request_queue.push_back(make_global(random_global_op(), 1, 100, 0));
      else request_queue.push_back(make_shared(random_shared_op(), 1, 100, 0));
    end
    handshakes = 0;
    set_knobs(100, 0, 0, 100, 100, 100, 100);
    drain("throughput");
    if (handshakes != count || last_handshake_cycle - first_handshake_cycle != count - 1) begin
      $fatal(1, "%0d requests left C in %0d cycles", handshakes,
             last_handshake_cycle - first_handshake_cycle + 1);
    end
    $display("throughput: %0d requests in %0d cycles", count,
             last_handshake_cycle - first_handshake_cycle + 1);
  endtask

  // Lane i names word i mod n of one bank, so every word is broadcast to
  // interleaved lanes. With n = 2 this is even lanes on one word and odd
  // lanes on another, which must take two passes and not one per lane.
  task automatic test_interleaved();
    for (int n = 1; n <= NUM_LANES; n++) begin
      for (int store = 0; store < 2; store++) begin
        l1_areq_t areq;
        request_t request;
        areq = base_request(store ? OP_ST_SHARED : OP_LD_SHARED);
        areq.mask = '1;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          areq.bank[lane] = bank_t'(n % NUM_BANKS);
          areq.row[lane]  = shared_row_t'(lane % n);
        end
        request = finish_request(areq);
        if (request.passes != n) $fatal(1, "interleaved request built with %0d words", n);
        request_queue.push_back(request);
      end
    end
    set_knobs(100, 0, 0, 100, 100, 100, 100);
    drain("interleaved words");
  endtask

  task automatic test_empty();
    for (int k = 0; k < 60; k++) request_queue.push_back(make_empty());
    set_knobs(60, 0, 0, 50, 50, 50, 100);
    repeat (500) @(negedge clk);
    drain("empty requests");
  endtask

  // Full-line accesses leave no bank for a fill, so fills wait and go alone.
  // Single-sector shared passes leave room beside them.
  task automatic test_fill();
    int urgent_before = fills_urgent;
    int paired_before = fills_paired;
    for (int k = 0; k < 200; k++) begin
      request_t request;
      request = make_global(OP_LD, 1, 100, 0);
      for (int lane = 0; lane < NUM_LANES; lane++) request.areq.bank[lane] = bank_t'(lane);
      request_queue.push_back(request);
      if (k % 4 == 0) request_queue.push_back(make_shared(OP_LD_SHARED, 2, 20, 0));
    end
    for (int k = 0; k < 150; k++) fill_queue.push_back(make_fill());
    set_knobs(100, 0, 60, 100, 100, 100, 100);
    repeat (1500) @(negedge clk);
    drain("fills");
    if (fills_urgent == urgent_before) $fatal(1, "no fill reached its wait limit");
    if (fills_paired == paired_before) $fatal(1, "no fill paired with an access");
    $display("fills: %0d paired, %0d after the wait limit", fills_paired - paired_before,
             fills_urgent - urgent_before);
  endtask

  task automatic test_replay();
    int count_before = replay_blocked_head_went;
    for (int k = 0; k < 300; k++) begin
      if ($urandom_range(1) == 0) begin
        request_queue.push_back(make_global(OP_ST, $urandom_range(1, 3), 80, 0));
      end else begin
        request_queue.push_back(make_shared(OP_ST_SHARED, $urandom_range(1, 4), 80, 0));
      end
      replay_queue.push_back(make_replay());
      if (k % 3 == 0) fill_queue.push_back(make_fill());
    end
    set_knobs(80, 50, 40, 80, 50, 80, 100);
    repeat (2000) @(negedge clk);
    drain("replays");
    if (replay_blocked_head_went == count_before)
      $fatal(1, "no head access passed a blocked replay");
  endtask

  task automatic test_fence();
    int count_before = fences_waited;
    for (int k = 0; k < 200; k++) begin
      request_queue.push_back(make_global(OP_ST, $urandom_range(1, 2), 50, 0));
      if ($urandom_range(1) == 0) request_queue.push_back(make_fence());
      request_queue.push_back(make_fence());
      if (k % 2 == 0) replay_queue.push_back(make_replay());
      if (k % 2 == 1) fill_queue.push_back(make_fill());
    end
    set_knobs(90, 30, 30, 90, 90, 90, 40);
    repeat (3000) @(negedge clk);
    drain("fences");
    if (fences_waited == count_before) $fatal(1, "no FENCE waited");
  endtask

  task automatic test_random(int requests, logic mid_reset);
    for (int k = 0; k < requests; k++) begin
      case ($urandom_range(
          9
      ))
        0, 1, 2:
        request_queue.push_back(make_global(random_global_op(), $urandom_range(1, LINE_POOL), 85, 10
                                ));
        3, 4, 5:
        request_queue.push_back(make_shared(random_shared_op(), $urandom_range(1, NUM_LANES), 85, 10
                                ));
        6: request_queue.push_back(make_fence());
        7: request_queue.push_back(make_empty());
        default: replay_queue.push_back(make_replay());
      endcase
      if ($urandom_range(3) == 0) fill_queue.push_back(make_fill());
    end
    set_knobs(80, 60, 50, 75, 75, 75, 70);
    repeat (requests * 2) @(negedge clk);
    if (mid_reset) begin
      apply_reset(3);
      set_knobs(100, 100, 100, 100, 100, 100, 100);
      for (int k = 0; k < requests / 2; k++) begin
        request_queue.push_back(make_global(random_global_op(), $urandom_range(1, LINE_POOL), 85, 10
                                ));
        request_queue.push_back(make_shared(random_shared_op(), $urandom_range(1, 8), 85, 10));
        if (k % 2 == 0) fill_queue.push_back(make_fill());
        if (k % 3 == 0) replay_queue.push_back(make_replay());
      end
      @(negedge clk);
      #2;
      if (!req_co_valid_a) $fatal(1, "no request in the first cycle after reset");
      set_knobs(80, 60, 50, 75, 75, 75, 70);
    end
    drain("random");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    cycle  = 0;
    serial = 0;
    foreach (passes_by_n[n]) passes_by_n[n] = 0;
    requests_done            = 0;
    accesses_seen            = 0;
    replays_seen             = 0;
    fills_seen               = 0;
    fills_paired             = 0;
    fills_urgent             = 0;
    fences_waited            = 0;
    replay_blocked_head_went = 0;
    replay_over_head         = 0;
    accept_takes             = 0;
    record_takes             = 0;
    slot_takes               = 0;
    shared_word_stores       = 0;
    handshakes               = 0;
    traffic_enable           = 1'b0;
    rst_n                    = 1'b0;
    set_knobs(100, 100, 100, 100, 100, 100, 100);
    clear_model();
    drive_idle();
    repeat (4) @(negedge clk);
    #2;
    rst_n          = 1'b1;
    traffic_enable = 1'b1;

    test_throughput();
    test_global();
    test_interleaved();
    test_shared();
    test_empty();
    test_fill();
    test_replay();
    test_fence();
    test_random(1500, 1'b0);
    test_random(1500, 1'b1);

    if (shared_word_stores == 0) $fatal(1, "no store access had two lanes on one word");
    $display("%0d requests, %0d accesses, %0d replays, %0d fills, %0d FENCE wait cycles",
             requests_done, accesses_seen, replays_seen, fills_seen, fences_waited);
    $display("TEST PASSED");
    $finish;
  end

endmodule
