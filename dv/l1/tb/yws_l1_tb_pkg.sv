// ============================================================================
// yws_l1_tb_pkg.sv : L1 testbench knobs, counters and backing store
// ============================================================================

package yws_l1_tb_pkg;

  import yws_l1_pkg::*;
  import yws_l1_model_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_ERROR_INFO = 12'h010;
  localparam logic [11:0] ADDR_ERROR_ADDR = 12'h014;
  localparam logic [11:0] ADDR_ERROR_COUNT = 12'h020;
  localparam logic [11:0] ADDR_CYCLES = 12'h040;
  localparam logic [11:0] ADDR_REQUESTS = 12'h044;
  localparam logic [11:0] ADDR_ACCESSES = 12'h060;
  localparam logic [11:0] ADDR_REPLAYS = 12'h064;
  localparam logic [11:0] ADDR_SECTOR_HITS = 12'h068;
  localparam logic [11:0] ADDR_SECTOR_MISSES = 12'h06C;
  localparam logic [11:0] ADDR_MERGES = 12'h070;
  localparam logic [11:0] ADDR_FILLS = 12'h074;
  localparam logic [11:0] ADDR_MEM_READS = 12'h078;
  localparam logic [11:0] ADDR_MEM_WRITES = 12'h07C;
  localparam logic [11:0] ADDR_CONFLICT_PASSES = 12'h080;
  localparam logic [11:0] ADDR_FENCE_WAIT = 12'h084;
  localparam logic [11:0] ADDR_REJECTS = 12'h0A0;

  localparam logic [31:0] CTRL_CLEAR_COUNTERS = 32'h1;
  localparam logic [31:0] CTRL_CLEAR_ERRORS = 32'h2;
  localparam logic [31:0] ID_MAGIC = 32'h594C_3100;

  localparam int OPS = 6;
  localparam int WINDOW_UNIT = 128;
  localparam int ACCEPT_DELAY_MIN = 6;
  localparam int TAGS = 1 << TAG_W;

  // The performance targets hold at the sizes of the specification only
  localparam bit SPEC_SIZES = NUM_LANES == 32 && SETS == 64 && PRT_ENTRIES == 32 &&
      WAITERS == 64 && MEM_DEPTH == 8 && FILL_DEPTH == 2;

  // ==========================================================================
  // Handles and run state
  // ==========================================================================

  yws_l1_model model;
  int unsigned seed = 1;
  string test_name = "smoke";

  // ==========================================================================
  // Knobs
  // ==========================================================================

  // Memory side
  int mem_latency_min = 20;
  int mem_latency_max = 60;
  int mem_ready_percent = 100;
  int fill_reorder = 1;
  int fill_error_percent = 0;
  int ack_error_percent = 0;
  int ack_latency_min = -1;
  int ack_latency_max = -1;

  // Issue side
  int wb_ready_percent = 100;
  int accept_ready_percent = 100;
  int issue_random_order = 0;

  // Cycles a warp waits after an accept with rejected lanes before it sends
  // them again, read each cycle so that a test can release a warp early
  int resend_delay[NUM_WARPS] = '{default: 0};

  // Stretches of ready held low, started with a chance per thousand cycles
  int wb_stall_permille = 0;
  int wb_stall_min = 100;
  int wb_stall_max = 400;
  int accept_stall_permille = 0;
  int accept_stall_min = 50;
  int accept_stall_max = 200;
  int mem_stall_permille = 0;
  int mem_stall_min = 50;
  int mem_stall_max = 200;

  // Levels that tests set directly
  bit wb_ready_hold_low = 0;
  bit accept_ready_hold_low = 0;
  bit mem_ready_hold_low = 0;
  bit fill_hold = 0;
  bit ack_hold = 0;
  bit ack_in_reset = 0;
  sector_mask_t fill_hold_line[line_t];

  // Limits
  int watchdog_cycles = 20_000;
  longint max_cycles = 4_000_000;
  int error_limit = 10;

  // ==========================================================================
  // Counters and measurement hooks
  // ==========================================================================

  longint cycle = 0;
  longint last_progress = 0;
  longint last_transfer = 0;
  longint reset_release_cycle = -1;
  int errors_seen = 0;

  // Port transfers since the test began
  longint count_requests = 0;
  longint count_first_sends = 0;
  longint count_resends = 0;
  longint count_accepts = 0;
  longint count_rejected_accepts = 0;
  longint count_writebacks = 0;
  longint count_wb_lanes = 0;
  longint count_mem_reads = 0;
  longint count_mem_writes = 0;
  longint count_fills = 0;
  longint count_acks = 0;
  longint count_credits = 0;

  // Writes that accepted stores will send, one per line named by performed
  // lanes, and writes the memory has seen, both since the last reset
  longint writes_expected = 0;
  longint writes_received = 0;

  // First send of the request holding each warp and tag, for latency
  longint first_send_cycle[NUM_WARPS][TAGS];

  // Last transfer on each port, with its cycle
  l1_req_t last_request;
  longint last_request_cycle = 0;
  l1_accept_t last_accept;
  longint last_accept_cycle = 0;
  longint last_accept_first_send = 0;
  l1_wb_t last_wb;
  longint last_wb_cycle = 0;
  longint last_wb_valid_cycle = 0;
  longint last_wb_first_send = 0;
  longint last_credit_cycle = -1;
  longint first_credit_cycle = -1;
  longint first_request_cycle = -1;

  // Writeback latency from the first send of the request
  longint wb_latency_min = 0;
  longint wb_latency_max = 0;
  longint wb_latency_sum = 0;
  longint wb_latency_count = 0;

  event request_event;
  event accept_event;
  event writeback_event;

  // Accept log for directed tests
  typedef struct {
    l1_req_t    req;
    l1_accept_t accept;
    longint     send_cycle;
    longint     cycle;
    bit         resend;
  } accept_record_t;

  accept_record_t accept_log[$];

  // Memory request log for directed tests
  typedef struct {
    l1_mem_req_t req;
    longint      cycle;
  } mem_record_t;

  mem_record_t mem_log[$];
  longint ack_log[$];

  // Expected load data by warp, tag and lane
  word_t expected_data[NUM_WARPS][TAGS][int];

  // Requests handed to the requester, with the data loads must return
  typedef struct {
    l1_req_t    req;
    lane_mask_t expect_mask;
    lane_data_t expect_data;
  } submit_t;

  submit_t submitted[$];

  // Windows as written and the shared words tests have stored
  int window_base_of[NUM_WARPS] = '{default: 0};
  int window_size_of[NUM_WARPS] = '{default: 0};
  word_t shared_shadow[int];
  int unsigned data_serial = 0;

  // ==========================================================================
  // Backing store
  // ==========================================================================

  word_t backing[addr_t];

  function automatic addr_t word_address(addr_t address);
    return {address[ADDR_W-1:2], 2'b00};
  endfunction

  // Value of a word never written, known to the model once a read reaches it
  function automatic word_t memory_default(addr_t address);
    word_t value;
    value = address ^ 32'h5A5A_0000;
    value = value * 32'h9E37_79B1;
    return value ^ (value >> 15);
  endfunction

  function automatic void mem_preload(addr_t addr, word_t value);
    backing[word_address(addr)] = value;
    if (model != null) model.mem_preload(word_address(addr), value);
  endfunction

  function automatic word_t mem_peek(addr_t addr);
    if (backing.exists(word_address(addr))) return backing[word_address(addr)];
    return memory_default(word_address(addr));
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(string message);
    $display("[%0d] ERROR %s", cycle, message);
    $fatal(1, message);
  endfunction

  // Failures that let the run go on, up to the limit
  function automatic void error(string message);
    errors_seen++;
    $display("[%0d] ERROR %s", cycle, message);
    if (errors_seen >= error_limit) fail($sformatf("%0d errors", errors_seen));
  endfunction

  function automatic string size_text();
    return $sformatf("%0d lanes, %0d sets, %0d PRT entries, %0d waiters, memory FIFO depth %0d",
                     NUM_LANES, SETS, PRT_ENTRIES, WAITERS, MEM_DEPTH);
  endfunction

  function automatic bit chance(int percent);
    return percent > 0 && (percent >= 100 || $urandom_range(99, 0) < percent);
  endfunction

  function automatic int pick_range(int low, int high);
    if (high <= low) return low;
    return int'($urandom_range(high, low));
  endfunction

  // Called on every transfer of a data port
  function automatic void progress();
    last_progress = cycle;
    last_transfer = cycle;
  endfunction

  function automatic bit is_load(logic [OPCODE_W-1:0] opcode);
    return opcode == OPCODE_LD || opcode == OPCODE_LD_SHARED || opcode == OPCODE_LD_BYPASS;
  endfunction

  function automatic bit is_global(logic [OPCODE_W-1:0] opcode);
    return opcode == OPCODE_LD || opcode == OPCODE_ST || opcode == OPCODE_LD_BYPASS;
  endfunction

  function automatic addr_t lane_address(l1_req_t req, int lane);
    return addr_t'(req.addr[lane] + req.imm);
  endfunction

  // Writes a store sends, one per line of its aligned accepted lanes
  function automatic int store_writes(l1_req_t req, lane_mask_t accepted);
    bit    lines[line_t];
    addr_t address;
    if (req.opcode != OPCODE_ST) return 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!accepted[lane]) continue;
      address = lane_address(req, lane);
      if (address[1:0] == 2'b00) lines[address[ADDR_W-1:OFFSET_W]] = 1;
    end
    return lines.num();
  endfunction

  function automatic int popcount(lane_mask_t mask);
    return $countones(mask);
  endfunction

  // Stretch of ready held low, drawn each cycle
  function automatic bit stall_draw(ref int left, input int permille, input int low,
                                    input int high);
    if (left > 0) begin
      left--;
      return 1;
    end
    if (permille > 0 && $urandom_range(999, 0) < permille) begin
      left = pick_range(low, high);
      return 1;
    end
    return 0;
  endfunction

  // Counters that describe the current test, cleared at its start
  function automatic void clear_counts();
    count_requests         = 0;
    count_first_sends      = 0;
    count_resends          = 0;
    count_accepts          = 0;
    count_rejected_accepts = 0;
    count_writebacks       = 0;
    count_wb_lanes         = 0;
    count_mem_reads        = 0;
    count_mem_writes       = 0;
    count_fills            = 0;
    count_acks             = 0;
    wb_latency_min         = 0;
    wb_latency_max         = 0;
    wb_latency_sum         = 0;
    wb_latency_count       = 0;
    accept_log.delete();
    mem_log.delete();
    ack_log.delete();
  endfunction

  // ==========================================================================
  // Lane loops
  // ==========================================================================

  // Class methods are compiled once, where a module function would be
  // unrolled at every call
  class yws_l1_lanes;

    static function word_t next_data();
      data_serial++;
      return 32'hD000_0000 ^ (word_t'(data_serial) * 32'h0001_0003);
    endfunction

    static function lane_mask_t range(int low, int high);
      lane_mask_t mask;
      mask = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) mask[lane] = lane >= low && lane <= high;
      return mask;
    endfunction

    // Lane addresses at base + lane x stride, fresh store data per lane
    static function l1_req_t strided(l1_req_t req, addr_t base, int stride);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        req.addr[lane] = base + addr_t'(lane * stride);
        req.data[lane] = next_data();
      end
      return req;
    endfunction

    static function lane_data_t global_expect(l1_req_t req);
      lane_data_t expected;
      addr_t      address;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        address = lane_address(req, lane);
        expected[lane] = address[1:0] != 2'b00 ? '0 : mem_peek(address);
      end
      return expected;
    endfunction

    static function bit shared_word(int warp, addr_t address, output int word);
      word = 0;
      if (address[1:0] != 2'b00) return 0;
      if (longint'(address) >= longint'(window_size_of[warp]) * WINDOW_UNIT) return 0;
      word = (window_base_of[warp] * NUM_BANKS + int'(address[14:2])) % (1 << SHARED_WORD_W);
      return 1;
    endfunction

    static function lane_data_t shared_expect(l1_req_t req);
      lane_data_t expected;
      int         word = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        expected[lane] = '0;
        if (!req.mask[lane] || !shared_word(int'(req.warp), lane_address(req, lane), word)) begin
          continue;
        end
        if (!shared_shadow.exists(word)) fail($sformatf("shared word %0d read unwritten", word));
        expected[lane] = shared_shadow[word];
      end
      return expected;
    endfunction

    // Highest lane naming a word wins
    static function void shared_apply(l1_req_t req);
      int word = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (req.mask[lane] && shared_word(int'(req.warp), lane_address(req, lane), word)) begin
          shared_shadow[word] = req.data[lane];
        end
      end
    endfunction

    // Loads may carry the data they must return. Global data comes from
    // memory as it stands, so the caller makes sure no write to those words
    // is pending.
    static function void submit(l1_req_t req, bit check_data);
      submit_t item;
      item.req         = req;
      item.expect_mask = '0;
      item.expect_data = '0;
      if (check_data) begin
        case (req.opcode)
          OPCODE_LD, OPCODE_LD_BYPASS: begin
            item.expect_mask = req.mask;
            item.expect_data = global_expect(req);
          end
          OPCODE_LD_SHARED: begin
            item.expect_mask = req.mask;
            item.expect_data = shared_expect(req);
          end
          OPCODE_ST_SHARED: shared_apply(req);
          default: ;
        endcase
      end
      submitted.push_back(item);
    endfunction

  endclass

  function automatic void read_knob(string name, ref int value);
    int number = 0;
    if ($value$plusargs({name, "=%d"}, number)) value = number;
  endfunction

  // Command-line overrides
  function automatic void read_plusargs();
    longint limit = 0;
    read_knob("MEM_LAT_MIN", mem_latency_min);
    read_knob("MEM_LAT_MAX", mem_latency_max);
    read_knob("MEM_READY_PCT", mem_ready_percent);
    read_knob("FILL_REORDER", fill_reorder);
    read_knob("FILL_ERROR_PCT", fill_error_percent);
    read_knob("ACK_ERROR_PCT", ack_error_percent);
    read_knob("WB_READY_PCT", wb_ready_percent);
    read_knob("ACCEPT_READY_PCT", accept_ready_percent);
    read_knob("WATCHDOG", watchdog_cycles);
    if ($value$plusargs("MAX_CYCLES=%d", limit)) max_cycles = limit;
  endfunction

endpackage
