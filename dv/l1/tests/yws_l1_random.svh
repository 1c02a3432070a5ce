// ============================================================================
// yws_l1_random.svh : random and performance tests checked by the model
// ============================================================================

// ============================================================================
// Address plan
// ============================================================================

// Global memory is split so that no word is stored by one warp and loaded by
// another: a read-only region that every warp loads, a private region per
// warp, and a region where each warp owns one sector of lines it shares with
// three other warps.
localparam addr_t RANDOM_READ_ONLY_BASE = 32'h0040_0000;
localparam addr_t RANDOM_PRIVATE_BASE = 32'h0100_0000;
localparam addr_t RANDOM_PRIVATE_STRIDE = 32'h0002_0000;
localparam addr_t RANDOM_SECTOR_BASE = 32'h0200_0000;
localparam int RANDOM_SECTOR_GROUPS = 4;
localparam int RANDOM_SECTOR_OWNERS = NUM_WARPS / SECTORS;
localparam int SHARED_UNITS = 256;
localparam int RANDOM_DRAIN = 400_000;
localparam int HANG_NOTICE = 10;
localparam int RANDOM_BACKLOG = 64;

// Operation mix, in the order of the weights
localparam int MIX_LD = 0;
localparam int MIX_ST = 1;
localparam int MIX_LD_SHARED = 2;
localparam int MIX_ST_SHARED = 3;
localparam int MIX_LD_BYPASS = 4;
localparam int MIX_FENCE = 5;
localparam int MIX_INVALID = 6;
localparam int MIX_KINDS = 7;

// Global regions
localparam int REGION_PRIVATE = 0;
localparam int REGION_READ_ONLY = 1;
localparam int REGION_SECTOR = 2;

// Lane patterns
localparam int PATTERN_COALESCED = 0;
localparam int PATTERN_SPLIT = 1;
localparam int PATTERN_STRIDED = 2;
localparam int PATTERN_SCATTER = 3;
localparam int PATTERN_BROADCAST = 4;
localparam int PATTERN_SECTOR = 5;
localparam int PATTERN_CONFLICT = 6;
localparam int PATTERNS = 7;

typedef struct {
  int warps;
  int read_only_lines;
  int private_lines;
  int private_skew;
  int window_units;
  int phases;
  int ops_per_phase;
  int misaligned_percent;
  int outside_percent;
  int imm_percent;
  int weight[MIX_KINDS];
  bit stress;
} random_plan_t;

// ============================================================================
// Request building
// ============================================================================

class yws_l1_random_stimulus;
  random_plan_t plan;
  int           window_size[NUM_WARPS];
  int           next_tag   [NUM_WARPS];

  function l1_req_t base_request(int warp, logic [OPCODE_W-1:0] opcode);
    l1_req_t req;
    req            = '0;
    req.warp       = warp_t'(warp);
    req.tag        = tag_t'(next_tag[warp]);
    req.dst        = dst_t'($urandom());
    req.opcode     = opcode;
    req.mask       = '1;
    next_tag[warp] = (next_tag[warp] + 1) % TAGS;
    for (int lane = 0; lane < NUM_LANES; lane++) req.data[lane] = $urandom();
    return req;
  endfunction

  function lane_mask_t draw_mask();
    lane_mask_t half;
    int         choice;
    choice = pick_range(0, 99);
    if (choice < 60) return '1;
    if (choice < 85) return lane_mask_t'({$urandom(), $urandom()});
    if (choice < 90) return lane_mask_t'(1) << pick_range(0, NUM_LANES - 1);
    if (choice < 95) return '0;
    half = lane_mask_t'({(NUM_LANES / 2) {1'b1}});
    if (choice < 98) return half;
    return ~half;
  endfunction

  // Word index of each lane inside a region of the given size in words
  function void lane_words(int pattern, int words, output int index[NUM_LANES]);
    int start;
    int other;
    int stride;
    int rotate;
    int ways;
    start  = pick_range(0, words - 1) & ~(NUM_BANKS - 1);
    other  = pick_range(0, words - 1) & ~(NUM_BANKS - 1);
    rotate = pick_range(0, NUM_BANKS - 1);
    stride = 1 << pick_range(1, 6);
    ways   = pick_range(2, 8);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      case (pattern)
        PATTERN_COALESCED: index[lane] = start + (lane + rotate) % NUM_BANKS;
        PATTERN_SPLIT: index[lane] = ((lane < NUM_LANES / 2) ? start : other) + lane % NUM_BANKS;
        PATTERN_STRIDED: index[lane] = start + rotate + lane * stride;
        PATTERN_SCATTER: index[lane] = pick_range(0, words - 1);
        PATTERN_BROADCAST: index[lane] = start + rotate;
        PATTERN_SECTOR: index[lane] = start + (rotate & ~7) + (lane + rotate) % WORDS_PER_SECTOR;
        default: index[lane] = start + (lane % ways) * NUM_BANKS + rotate;
      endcase
      index[lane] = index[lane] % words;
    end
  endfunction

  function int region_words(int warp, int region);
    case (region)
      REGION_READ_ONLY: return plan.read_only_lines * NUM_BANKS;
      REGION_SECTOR:    return RANDOM_SECTOR_GROUPS * WORDS_PER_SECTOR;
      default:          return plan.private_lines * NUM_BANKS;
    endcase
  endfunction

  function addr_t region_address(int warp, int region, int index);
    int line;
    case (region)
      REGION_READ_ONLY: return RANDOM_READ_ONLY_BASE + addr_t'(4 * index);
      REGION_SECTOR: begin
        line = (index / WORDS_PER_SECTOR) * RANDOM_SECTOR_OWNERS + warp / SECTORS;
        return RANDOM_SECTOR_BASE + addr_t'(line * LINE_BYTES) +
            addr_t'(4 * ((warp % SECTORS) * WORDS_PER_SECTOR + index % WORDS_PER_SECTOR));
      end
      default: begin
        return RANDOM_PRIVATE_BASE + addr_t'(warp) * RANDOM_PRIVATE_STRIDE +
            addr_t'(warp * plan.private_skew * LINE_BYTES) + addr_t'(4 * index);
      end
    endcase
  endfunction

  // Lane addresses less a random immediate, with a misaligned lane now and then
  function void place_lanes(ref l1_req_t req, input addr_t target[NUM_LANES]);
    addr_t imm;
    imm = '0;
    if (chance(plan.imm_percent)) begin
      imm = (pick_range(0, 3) == 0) ? addr_t'($urandom()) : addr_t'(pick_range(-64, 64) * 4);
    end
    req.imm = imm;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = target[lane] - imm;
      if (chance(plan.misaligned_percent)) req.addr[lane] += addr_t'(pick_range(1, 3));
    end
  endfunction

  function l1_req_t global_request(int warp, logic [OPCODE_W-1:0] opcode);
    l1_req_t req;
    int      region;
    int      pattern;
    int      index   [NUM_LANES];
    addr_t   target  [NUM_LANES];

    req = base_request(warp, opcode);
    req.mask = draw_mask();
    region = pick_range(0, 2);
    if (opcode == OPCODE_ST && region == REGION_READ_ONLY) region = REGION_PRIVATE;
    pattern = pick_range(0, PATTERNS - 1);
    lane_words(pattern, region_words(warp, region), index);
    foreach (target[lane]) target[lane] = region_address(warp, region, index[lane]);
    place_lanes(req, target);
    return req;
  endfunction

  // Shared lanes inside the warp's window, a few outside it
  function l1_req_t shared_request(int warp, logic [OPCODE_W-1:0] opcode);
    l1_req_t req;
    int      pattern;
    int      index   [NUM_LANES];
    addr_t   target  [NUM_LANES];
    int      size;

    req = base_request(warp, opcode);
    req.mask = draw_mask();
    size = window_size[warp] * LINE_BYTES;
    pattern = pick_range(0, PATTERNS - 1);
    if (pattern == PATTERN_SPLIT || pattern == PATTERN_STRIDED) pattern = PATTERN_CONFLICT;
    lane_words(pattern, size / 4, index);
    foreach (target[lane]) begin
      target[lane] = addr_t'(4 * index[lane]);
      if (chance(plan.outside_percent)) begin
        target[lane] = (pick_range(0, 1) == 0) ? addr_t'(size + 4 * pick_range(0, 1023)) :
            addr_t'({$urandom()} & ~32'h3);
        if (target[lane] < addr_t'(size)) target[lane] = addr_t'(size);
      end
    end
    place_lanes(req, target);
    return req;
  endfunction

  function l1_req_t next_request(int warp);
    l1_req_t req;
    int      total;
    int      draw;
    int      kind;

    total = 0;
    foreach (plan.weight[index]) total += plan.weight[index];
    draw = pick_range(0, total - 1);
    kind = 0;
    while (draw >= plan.weight[kind]) begin
      draw -= plan.weight[kind];
      kind++;
    end

    case (kind)
      MIX_LD:        return global_request(warp, OPCODE_LD);
      MIX_ST:        return global_request(warp, OPCODE_ST);
      MIX_LD_BYPASS: return global_request(warp, OPCODE_LD_BYPASS);
      MIX_LD_SHARED: return shared_request(warp, OPCODE_LD_SHARED);
      MIX_ST_SHARED: return shared_request(warp, OPCODE_ST_SHARED);
      MIX_FENCE: begin
        req      = base_request(warp, OPCODE_FENCE);
        req.mask = draw_mask();
        return req;
      end
      default: begin
        req        = global_request(warp, OPCODE_LD);
        req.opcode = OPCODE_W'(pick_range(int'(OPCODE_FENCE) + 1, (1 << OPCODE_W) - 1));
        return req;
      end
    endcase
  endfunction

  function void draw_plan(bit stress);
    plan.stress          = stress;
    plan.warps           = (pick_range(0, 3) == 0) ? pick_range(1, NUM_WARPS) : NUM_WARPS;
    plan.read_only_lines = 1 << pick_range(3, 9);
    plan.private_lines   = 1 << pick_range(1, 6);
    plan.private_skew    = pick_range(0, 15);
    plan.window_units    = SHARED_UNITS / plan.warps;
    if (plan.window_units > 32) plan.window_units = 32;
    plan.phases        = 8;
    plan.ops_per_phase = pick_range(8, 16) * NUM_WARPS / plan.warps;
    if (plan.ops_per_phase > 200) plan.ops_per_phase = 200;
    plan.misaligned_percent    = pick_range(1, 2);
    plan.outside_percent       = pick_range(1, 3);
    plan.imm_percent           = pick_range(0, 30);
    plan.weight[MIX_LD]        = pick_range(20, 40);
    plan.weight[MIX_ST]        = pick_range(10, 25);
    plan.weight[MIX_LD_SHARED] = pick_range(5, 20);
    plan.weight[MIX_ST_SHARED] = pick_range(5, 15);
    plan.weight[MIX_LD_BYPASS] = pick_range(3, 10);
    plan.weight[MIX_FENCE]     = pick_range(1, 4);
    plan.weight[MIX_INVALID]   = pick_range(0, 2);
    $display(
        "[%0d] plan: %0d warps, %0d read-only lines, %0d private lines, skew %0d, window %0d units",
        cycle, plan.warps, plan.read_only_lines, plan.private_lines, plan.private_skew,
        plan.window_units);
    $display("[%0d] plan: %0d phases of %0d requests per warp, weights %p", cycle, plan.phases,
             plan.ops_per_phase, plan.weight);
  endfunction

  // Consecutive words of a line from a first word, so that a few of these
  // loads cover a line when there are fewer lanes than words
  function l1_req_t line_part_load(int warp, addr_t line_address, int first);
    l1_req_t req;
    req = base_request(warp, OPCODE_LD);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.mask[lane] = first + lane < NUM_BANKS;
      req.addr[lane] = line_address + addr_t'(4 * ((first + lane) % NUM_BANKS));
    end
    return req;
  endfunction

  // One load of a whole line, lanes rotated inside it
  function l1_req_t line_load(int warp, addr_t line_address);
    l1_req_t req;
    int      rotate;
    req    = base_request(warp, OPCODE_LD);
    rotate = pick_range(0, NUM_BANKS - 1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = line_address + addr_t'(4 * ((lane + rotate) % NUM_BANKS));
    end
    return req;
  endfunction
endclass

yws_l1_random_stimulus stimulus;

// ============================================================================
// Hang report
// ============================================================================

// Shows what the model still waits for just before the watchdog ends a
// hung run
task automatic model_watch();
  forever begin
    @(posedge clk);
    if (cycle - last_progress == longint'(watchdog_cycles) - longint'(HANG_NOTICE)) begin
      model.report();
      model.show();
    end
  end
endtask

// ============================================================================
// Random test body
// ============================================================================


function automatic void random_stress_knobs();
  mem_latency_min       = pick_range(1, 120);
  mem_latency_max       = mem_latency_min + pick_range(0, 200);
  mem_ready_percent     = pick_range(20, 100);
  fill_reorder          = pick_range(0, 1);
  wb_ready_percent      = pick_range(10, 100);
  accept_ready_percent  = pick_range(10, 100);
  wb_stall_permille     = pick_range(0, 3);
  accept_stall_permille = pick_range(0, 3);
  mem_stall_permille    = pick_range(0, 3);
  fill_error_percent    = pick_range(0, 3);
  ack_error_percent     = pick_range(0, 3);
  issue_random_order    = pick_range(0, 1);
  $display(
      "[%0d] knobs: memory latency %0d..%0d ready %0d%% reorder %0d, writeback ready %0d%%, accept ready %0d%%, stalls %0d/%0d/%0d per mille, fill errors %0d%%, ack errors %0d%%",
      cycle, mem_latency_min, mem_latency_max, mem_ready_percent, fill_reorder, wb_ready_percent,
      accept_ready_percent, wb_stall_permille, accept_stall_permille, mem_stall_permille,
      fill_error_percent, ack_error_percent);
endfunction

// Preloads go in before the first request, so the model takes them as exact
task automatic random_setup();
  l1_req_t req;
  for (int index = 0; index < stimulus.plan.read_only_lines * NUM_BANKS; index++) begin
    mem_preload(stimulus.region_address(0, REGION_READ_ONLY, index), $urandom());
  end
  for (int warp = 0; warp < stimulus.plan.warps; warp += 2) begin
    for (int index = 0; index < RANDOM_SECTOR_GROUPS * WORDS_PER_SECTOR; index++) begin
      mem_preload(stimulus.region_address(warp, REGION_SECTOR, index), $urandom());
    end
  end

  // Windows, then every word of each window written once, in several
  // stores per row when there are fewer lanes than banks
  for (int warp = 0; warp < stimulus.plan.warps; warp++) begin
    stimulus.next_tag[warp]    = pick_range(0, TAGS - 1);
    stimulus.window_size[warp] = pick_range(1, stimulus.plan.window_units);
    set_window(warp_t'(warp), warp * stimulus.plan.window_units, stimulus.window_size[warp]);
  end
  for (int warp = 0; warp < stimulus.plan.warps; warp++) begin
    for (int row = 0; row < stimulus.window_size[warp]; row++) begin
      for (int first = 0; first < NUM_BANKS; first += NUM_LANES) begin
        req = stimulus.base_request(warp, OPCODE_ST_SHARED);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          req.addr[lane] = addr_t'(row * LINE_BYTES + 4 * ((first + lane) % NUM_BANKS));
        end
        send(req);
      end
    end
  end
endtask

task automatic random_phase();
  int left  [NUM_WARPS];
  int total;
  int warp;

  total = 0;
  for (warp = 0; warp < NUM_WARPS; warp++) begin
    left[warp] = (warp < stimulus.plan.warps) ? stimulus.plan.ops_per_phase : 0;
    total += left[warp];
  end
  while (total > 0) begin
    while (random_backlog() > RANDOM_BACKLOG) @(posedge clk);
    do warp = pick_range(0, stimulus.plan.warps - 1); while (left[warp] == 0);
    send(stimulus.next_request(warp));
    left[warp]--;
    total--;
    if (pick_range(0, 3) == 0) wait_cycles(pick_range(0, 4));
    if (stimulus.plan.stress && pick_range(0, 255) == 0) random_stress_knobs();
  end
endtask

// Requests queued in the requester and not yet sent
function automatic int random_backlog();
  int count;
  count = submitted.size();
  for (int warp = 0; warp < NUM_WARPS; warp++) count += u_requester.queued(warp);
  return count;
endfunction

// Window sizes change inside each warp's own units
task automatic random_resize_windows();
  for (int warp = 0; warp < stimulus.plan.warps; warp++) begin
    if (pick_range(0, 9) != 0) continue;
    stimulus.window_size[warp] = pick_range(1, stimulus.plan.window_units);
    set_window(warp_t'(warp), warp * stimulus.plan.window_units, stimulus.window_size[warp]);
  end
endtask

// Error and request counters against the model's count since reset
task automatic random_check_counters();
  logic [31:0] value;
  int          expected;
  int          logged;

  logged = 0;
  for (int cause = 0; cause < ERROR_CAUSES; cause++) begin
    case (error_cause_e'(cause))
      ERROR_FILL:          expected = model.fills_with_error;
      ERROR_ACK:           expected = model.acks_with_error;
      ERROR_FILL_PROTOCOL: expected = 0;
      ERROR_ACK_PROTOCOL:  expected = 0;
      default:             expected = model.expected_error_count[cause];
    endcase
    logged += expected;
    apb_read(ADDR_ERROR_COUNT + 12'(4 * cause), value);
    if (value != 32'(expected)) begin
      error($sformatf("ERROR_COUNT[%0d] reads %0d, expected %0d", cause, value, expected));
    end
  end
  apb_read(ADDR_ERROR_INFO, value);
  if (value[31] != (logged != 0)) begin
    error($sformatf("ERROR_INFO %h with %0d errors expected", value, logged));
  end
  for (int op = 0; op < OPS; op++) begin
    apb_read(ADDR_REQUESTS + 12'(4 * op), value);
    if (value != 32'(model.op_requests[op])) begin
      error($sformatf("REQUESTS[%0d] reads %0d, the model saw %0d", op, value, model.op_requests[op]
            ));
    end
  end
endtask

task automatic test_random(bit stress);
  stimulus.draw_plan(stress);
  random_setup();
  for (int phase = 0; phase < stimulus.plan.phases; phase++) begin
    if (stress) random_stress_knobs();
    random_phase();

    // Windows change only in a drained block, because set_window holds the
    // warp back and would also hold back a resend that the warp still owes
    if (pick_range(0, 1) == 0) begin
      wait_idle(RANDOM_DRAIN);
      if (pick_range(0, 1) == 0) random_resize_windows();
    end
  end
  wait_idle(RANDOM_DRAIN);
  random_check_counters();
  if (model.lanes_unknown != 0) begin
    $display("[%0d] %0d load lanes had no known value", cycle, model.lanes_unknown);
  end
endtask

// ============================================================================
// Performance tests
// ============================================================================

localparam int PERF_REQUESTS = 2_000;
localparam real PERF_HIT_TARGET = 0.95;
localparam real PERF_SHARED_TARGET = 0.95;
localparam real PERF_MISS_TARGET = 0.25;
localparam int PERF_LATENCY_LIMIT = 8;
localparam int PERF_LATENCY_STATED = 8;
localparam int PERF_LATENCY_SAMPLES = 32;
localparam int PERF_MISS_LATENCY = 100;
localparam addr_t PERF_HIT_BASE = 32'h0300_0000;
localparam addr_t PERF_MISS_BASE = 32'h0400_0000;
localparam int PERF_HIT_LINES = SETS;
localparam int PERF_CONFLICT_UNITS = 32;

// The targets are figures of the block at the sizes of the specification.
// At another lane count or size the workloads run scaled and their figures
// are printed without a target.
localparam bit PERF_TARGETS = SPEC_SIZES;

function automatic void perf_quiet_knobs();
  mem_latency_min       = 20;
  mem_latency_max       = 20;
  mem_ready_percent     = 100;
  fill_reorder          = 0;
  fill_error_percent    = 0;
  ack_error_percent     = 0;
  wb_ready_percent      = 100;
  accept_ready_percent  = 100;
  wb_stall_permille     = 0;
  accept_stall_permille = 0;
  mem_stall_permille    = 0;
  issue_random_order    = 0;
endfunction

function automatic void perf_report(string name, real figure, real target);
  if (!PERF_TARGETS) begin
    $display("PERF %s %0.3f at %s, no target", name, figure, size_text());
    return;
  end
  $display("PERF %s %0.3f target %0.2f", name, figure, target);
  if (figure < target) error($sformatf("%s %0.3f below the target %0.2f", name, figure, target));
endfunction


// Requests per cycle from the first to the last accept since the stats restart
function automatic real perf_accept_rate();
  if (model.accepts < 2 || model.last_accept_cycle <= model.first_accept_cycle) return 0.0;
  return real'(model.accepts - 1) / real'(model.last_accept_cycle - model.first_accept_cycle);
endfunction

task automatic perf_counter(logic [11:0] address, string name, int expected);
  logic [31:0] value;
  apb_read(address, value);
  if (value != 32'(expected)) error($sformatf("%s reads %0d, expected %0d", name, value, expected));
endtask

task automatic perf_warm_lines(addr_t base, int lines);
  for (int line = 0; line < lines; line++) begin
    if (NUM_LANES >= NUM_BANKS) begin
      send(stimulus.line_load(line % NUM_WARPS, base + addr_t'(line * LINE_BYTES)));
    end else begin
      for (int first = 0; first < NUM_BANKS; first += NUM_LANES) begin
        send(stimulus.line_part_load(line % NUM_WARPS, base + addr_t'(line * LINE_BYTES), first));
      end
    end
  end
  wait_idle(RANDOM_DRAIN);
endtask

task automatic test_perf_hit();
  perf_quiet_knobs();
  perf_warm_lines(PERF_HIT_BASE, PERF_HIT_LINES);

  apb_write(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
  model.clear_stats();
  for (int index = 0; index < PERF_REQUESTS; index++) begin
    send(stimulus.line_load(
         index % NUM_WARPS, PERF_HIT_BASE + addr_t'(pick_range(0, PERF_HIT_LINES - 1) * LINE_BYTES)
         ));
  end
  wait_idle(RANDOM_DRAIN);
  perf_counter(ADDR_SECTOR_MISSES, "SECTOR_MISSES", 0);
  perf_counter(ADDR_ACCESSES, "ACCESSES", PERF_REQUESTS);
  perf_report("perf_hit", perf_accept_rate(), PERF_HIT_TARGET);
endtask

// Every warp's window of five units written once, then a stream of
// conflict-free shared loads and stores
task automatic test_perf_shared();
  l1_req_t req;
  int      window_units;
  int      warp;
  int      row;
  int      rotate;

  perf_quiet_knobs();
  window_units = SHARED_UNITS / NUM_WARPS;
  for (warp = 0; warp < NUM_WARPS; warp++) begin
    stimulus.next_tag[warp] = 0;
    set_window(warp_t'(warp), warp * window_units, window_units);
  end
  for (int index = 0; index < NUM_WARPS * window_units; index++) begin
    for (int first = 0; first < NUM_BANKS; first += NUM_LANES) begin
      req = stimulus.base_request(index % NUM_WARPS, OPCODE_ST_SHARED);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        req.addr[lane] = addr_t'((index / NUM_WARPS) * LINE_BYTES +
                                 4 * ((first + lane) % NUM_BANKS));
      end
      send(req);
    end
  end
  wait_idle(RANDOM_DRAIN);

  apb_write(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
  model.clear_stats();
  for (int index = 0; index < PERF_REQUESTS; index++) begin
    warp = index % NUM_WARPS;
    row = pick_range(0, window_units - 1);
    rotate = pick_range(0, NUM_BANKS - 1);
    req =
        stimulus.base_request(warp, (pick_range(0, 1) == 0) ? OPCODE_LD_SHARED : OPCODE_ST_SHARED);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = addr_t'(row * LINE_BYTES + 4 * ((lane + rotate) % NUM_BANKS));
    end
    send(req);
  end
  wait_idle(RANDOM_DRAIN);
  perf_counter(ADDR_CONFLICT_PASSES, "CONFLICT_PASSES", 0);
  perf_counter(ADDR_ACCESSES, "ACCESSES", PERF_REQUESTS);
  perf_report("perf_shared", perf_accept_rate(), PERF_SHARED_TARGET);
endtask

// For every N, a store and then a load whose lanes name N words of one bank,
// the lanes of each word interleaved with the others
task automatic test_perf_conflict();
  l1_req_t        store;
  l1_req_t        load;
  logic    [31:0] accesses;
  logic    [31:0] passes;
  int             order    [NUM_LANES];
  int             bank;
  int             exact;

  perf_quiet_knobs();
  set_window(warp_t'(0), 0, PERF_CONFLICT_UNITS);
  exact = 0;
  for (int ways = 1; ways <= NUM_BANKS && ways <= NUM_LANES; ways++) begin
    bank = (ways * 5) % NUM_BANKS;
    foreach (order[lane]) order[lane] = lane;
    order.shuffle();
    store = stimulus.base_request(0, OPCODE_ST_SHARED);
    load  = stimulus.base_request(0, OPCODE_LD_SHARED);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      store.addr[lane] = addr_t'((order[lane] % ways) * LINE_BYTES + 4 * bank);
      load.addr[lane]  = addr_t'((lane % ways) * LINE_BYTES + 4 * bank);
    end

    for (int kind = 0; kind < 2; kind++) begin
      apb_write(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
      send((kind == 0) ? store : load);
      wait_idle(RANDOM_DRAIN);
      apb_read(ADDR_ACCESSES, accesses);
      apb_read(ADDR_CONFLICT_PASSES, passes);
      if (accesses == 32'(ways) && passes == 32'(ways - 1)) begin
        exact++;
      end else begin
        error($sformatf(
              "%0d-way %s: ACCESSES %0d, CONFLICT_PASSES %0d, expected %0d and %0d",
              ways,
              (kind == 0) ? "store" : "load",
              accesses,
              passes,
              ways,
              ways - 1
              ));
      end
    end
  end
  if (PERF_TARGETS) $display("PERF perf_conflict %0d target %0d", exact, 2 * NUM_BANKS);
  else $display("PERF perf_conflict %0d of %0d exact at %s, no target", exact, 2 * NUM_LANES,
                size_text());
endtask

// Isolated hits from random warps, then a stream at one request every two
// cycles, each timed from request valid to writeback valid
task automatic test_perf_latency();
  longint low;
  longint high;

  perf_quiet_knobs();
  perf_warm_lines(PERF_HIT_BASE, PERF_HIT_LINES);
  model.clear_stats();
  for (int sample = 0; sample < PERF_LATENCY_SAMPLES; sample ++) begin
    send(stimulus.line_load(
         pick_range(
             0, NUM_WARPS - 1
         ),
         PERF_HIT_BASE + addr_t'(pick_range(
             0, PERF_HIT_LINES - 1) * LINE_BYTES)
         ));
    wait_idle(RANDOM_DRAIN);
    wait_cycles(pick_range(0, 5));
  end
  for (int sample = 0; sample < PERF_LATENCY_SAMPLES; sample ++) begin
    send(stimulus.line_load(
         sample % NUM_WARPS, PERF_HIT_BASE + addr_t'(pick_range(0, PERF_HIT_LINES - 1) * LINE_BYTES)
         ));
    wait_cycles(2);
  end
  wait_idle(RANDOM_DRAIN);

  low  = model.latency_min;
  high = model.latency_max;
  $display("[%0d] hit latency %0d..%0d cycles over %0d lanes", cycle, low, high,
           model.latency_count);
  if (model.latency_count == 0) error("no load written back");
  if (!PERF_TARGETS) begin
    $display("PERF perf_latency %0d..%0d at %s, no target", low, high, size_text());
    return;
  end
  $display("PERF perf_latency %0d target %0d", high, PERF_LATENCY_STATED);
  if (low != high) error($sformatf("hit latency varies from %0d to %0d cycles", low, high));
  if (high > longint'(PERF_LATENCY_LIMIT)) begin
    error($sformatf("hit latency %0d above %0d cycles", high, PERF_LATENCY_LIMIT));
  end
  if (low != longint'(PERF_LATENCY_STATED) || high != longint'(PERF_LATENCY_STATED)) begin
    error($sformatf(
          "hit latency %0d..%0d, the specification states %0d", low, high, PERF_LATENCY_STATED));
  end
endtask

// Coalesced loads of distinct lines, memory at a fixed 100 cycles; lines per
// cycle from the first writeback to the last
task automatic test_perf_miss_stream();
  real          rate;
  logic  [31:0] rejects;
  string        causes;

  perf_quiet_knobs();
  mem_latency_min = PERF_MISS_LATENCY;
  mem_latency_max = PERF_MISS_LATENCY;
  apb_write(ADDR_CTRL, CTRL_CLEAR_COUNTERS);
  model.clear_stats();
  for (int index = 0; index < PERF_REQUESTS; index++) begin
    send(stimulus.line_load(index % NUM_WARPS, PERF_MISS_BASE + addr_t'(index * LINE_BYTES)));
  end
  wait_idle(RANDOM_DRAIN);
  rate = 0.0;
  if (model.last_writeback_cycle > model.first_writeback_cycle) begin
    rate = real'(PERF_REQUESTS - 1) /
        real'(model.last_writeback_cycle - model.first_writeback_cycle);
  end
  $display("[%0d] %0d lines, writebacks from cycle %0d to %0d, %0d requests with resends", cycle,
           PERF_REQUESTS, model.first_writeback_cycle, model.last_writeback_cycle, model.requests);

  // Reject counts by cause, for the record
  causes = "";
  for (int cause = 0; cause < REJECT_CAUSES; cause++) begin
    apb_read(ADDR_REJECTS + 12'(4 * cause), rejects);
    causes = {causes, $sformatf(" %s %0d", reject_cause_e'(cause), rejects)};
  end
  $display("[%0d] accesses rejected:%s", cycle, causes);
  perf_report("perf_miss_stream", rate, PERF_MISS_TARGET);
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_model_test(input string name, output bit found);
  stimulus = new();
  found    = 1;
  fork
    model_watch();
  join_none
  case (name)
    "random":           test_random(0);
    "random_stress":    test_random(1);
    "perf_hit":         test_perf_hit();
    "perf_shared":      test_perf_shared();
    "perf_conflict":    test_perf_conflict();
    "perf_latency":     test_perf_latency();
    "perf_miss_stream": test_perf_miss_stream();
    default:            found = 0;
  endcase
endtask
