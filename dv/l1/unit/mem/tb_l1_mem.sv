// ============================================================================
// tb_l1_mem.sv : L1 memory interface unit testbench
// ============================================================================

module tb_l1_mem
  import yws_l1_pkg::*;
;

  localparam longint WATCHDOG = 1000000;
  localparam int DRAIN_LIMIT = 20000;
  // The 10-bit write count stops giving slots MEM_DEPTH below its top, 1,015
  // at the default depth
  localparam int WRITES_MAX = 1023;
  localparam int WRITE_LIMIT = WRITES_MAX - MEM_DEPTH;
  localparam int PIPE_DELAY = 3;

  // A request counts against the slots from its take until the cycle after
  // its pop, so a port that is always ready passes one request per cycle
  // only with this many FIFO entries, and MEM_DEPTH per this many cycles
  // below it
  localparam int SLOT_CYCLES = PIPE_DELAY + 2;
  localparam int SLOTS_BUSY = MEM_DEPTH < SLOT_CYCLES ? MEM_DEPTH : SLOT_CYCLES;
  localparam int LATENCY_MAX = 4;
  localparam int LINE_POOL = 16;
  localparam int MAX_ERRORS = 20;

  typedef enum int {
    OUTCOME_READ,
    OUTCOME_WRITE,
    OUTCOME_RETURN
  } outcome_e;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Access between its slot take at C and its push or return at T2
  typedef struct {
    longint      due;
    outcome_e    outcome;
    l1_mem_req_t req;
  } flight_t;

  // Take forced by a directed test, with its own delay to T2
  typedef struct {
    outcome_e outcome;
    int       delay;
  } forced_t;

  typedef struct {
    longint   due;
    l1_fill_t fill;
  } fill_item_t;

  typedef struct {
    longint due;
    logic   error;
  } ack_item_t;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic           clk;
  logic           rst_n;
  logic           tag_mem_req_valid_t2;
  l1_mem_req_t    tag_mem_req_t2;
  logic           tag_mem_slot_return_t2;
  logic           mem_co_slot_ok_c;
  logic           co_mem_slot_take_c;
  logic           mem_co_writes_idle_c;
  logic           mem_co_fill_valid_c;
  logic           co_mem_fill_take_c;
  l1_fill_t       mem_co_fill_c;
  logic           l1_mem_req_valid_m;
  logic           mem_l1_req_ready_m;
  l1_mem_req_t    l1_mem_req_m;
  logic           mem_l1_fill_valid_m;
  logic           l1_mem_fill_ready_m;
  l1_fill_t       mem_l1_fill_m;
  logic           mem_l1_ack_valid_m;
  logic           mem_l1_ack_error_m;
  l1_mem_events_t mem_csr_events_m;
  logic           mem_csr_error_valid_m;
  l1_error_t      mem_csr_error_m;

  yws_l1_mem u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tag_mem_req_valid_t2  (tag_mem_req_valid_t2),
      .tag_mem_req_t2        (tag_mem_req_t2),
      .tag_mem_slot_return_t2(tag_mem_slot_return_t2),
      .mem_co_slot_ok_c      (mem_co_slot_ok_c),
      .co_mem_slot_take_c    (co_mem_slot_take_c),
      .mem_co_writes_idle_c  (mem_co_writes_idle_c),
      .mem_co_fill_valid_c   (mem_co_fill_valid_c),
      .co_mem_fill_take_c    (co_mem_fill_take_c),
      .mem_co_fill_c         (mem_co_fill_c),
      .l1_mem_req_valid_m    (l1_mem_req_valid_m),
      .mem_l1_req_ready_m    (mem_l1_req_ready_m),
      .l1_mem_req_m          (l1_mem_req_m),
      .mem_l1_fill_valid_m   (mem_l1_fill_valid_m),
      .l1_mem_fill_ready_m   (l1_mem_fill_ready_m),
      .mem_l1_fill_m         (mem_l1_fill_m),
      .mem_l1_ack_valid_m    (mem_l1_ack_valid_m),
      .mem_l1_ack_error_m    (mem_l1_ack_error_m),
      .mem_csr_events_m      (mem_csr_events_m),
      .mem_csr_error_valid_m (mem_csr_error_valid_m),
      .mem_csr_error_m       (mem_csr_error_m)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Unit state as the specification defines it, at the start of the cycle
  l1_mem_req_t fifo_model             [      $];
  flight_t     flight                 [      $];
  int          reserved;
  int          writes;
  l1_fill_t    fill_model             [      $];

  // Expected events and errors by the cycle of their port transfer. An
  // error entry is a mask of the causes allowed.
  int          event_expected         [longint];
  int          error_expected         [longint];
  int          event_latency;
  int          error_latency;

  // Port history for the hold and ready checks
  logic        req_valid_before;
  logic        req_ready_before;
  l1_mem_req_t req_before;
  int          fill_ready_low;

  // ==========================================================================
  // Memory-side model
  // ==========================================================================

  line_data_t  memory_data            [ line_t];
  fill_item_t  reads_waiting          [      $];
  ack_item_t   acks_waiting           [      $];
  l1_fill_t    stray_fills            [      $];
  logic        stray_acks             [      $];
  bit          fill_offered;
  bit          fill_stray;
  l1_fill_t    fill_current;
  int          stall_left;

  // Sectors of each entry's reads from their slot take to their fill, and
  // the stray fills naming each entry. The lookup never sends a read of a
  // sector its entry has open, and a stray fill must never be taken for the
  // fill of a read, so reads and strays keep to entries of their own.
  sector_mask_t read_open             [PRT_ENTRIES];
  int          stray_named            [PRT_ENTRIES];

  // Loops over the entries run to a variable, because the simulator copies
  // a loop with a constant bound, unrolled, into every caller of step
  int          entry_count = PRT_ENTRIES;

  // ==========================================================================
  // Coalescer and lookup side
  // ==========================================================================

  forced_t     forced                 [      $];
  longint      last_due;
  int          head_wait;
  int          head_target;
  bit          push_write_now;

  // ==========================================================================
  // Knobs
  // ==========================================================================

  // Rates in percent per cycle, stalls in per mille
  bit          traffic_enable;
  int          take_percent;
  int          read_percent;
  int          write_percent;
  int          delay_min;
  int          delay_max;
  int          write_cap;
  int          ready_percent;
  int          stall_permille;
  int          stall_max;
  bit          ready_hold;
  int          fill_percent;
  bit          fill_hold;
  bit          fill_reorder;
  int          read_latency_min;
  int          read_latency_max;
  int          ack_latency_min;
  int          ack_latency_max;
  int          ack_percent;
  bit          ack_hold;
  int          fill_error_percent;
  int          ack_error_percent;
  int          stray_fill_permille;
  int          stray_ack_permille;
  int          fill_wait_mode;  // head fill wait: 0 none, 1 random, 2 the limit
  bit          ack_in_reset;

  // ==========================================================================
  // Counts
  // ==========================================================================

  longint      cycle;
  longint      last_progress;
  int          errors;
  int          seed;
  int          takes;
  int          pushes_read;
  int          pushes_write;
  int          returns;
  int          reads_sent;
  int          writes_sent;
  int          fills_in;
  int          fills_out;
  int          fills_with_error;
  int          fills_reordered;
  int          acks;
  int          acks_with_error;
  int          acks_stray;
  int          acks_ignored_in_reset;
  int          events_seen;
  int          error_events_seen;
  int          fifo_full_cycles;
  int          refused_full;
  int          refused_writes;
  int          ready_stall_cycles;
  int          fill_blocked;
  int          fill_with_ack;
  int          fills_during_stall;
  int          writes_peak;
  int          fill_ready_low_peak;
  int          idle_ack_cycles;
  int          idle_ack_high;
  int          stray_error_cause[ERROR_CAUSES];
  int          resets;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(string what);
    errors++;
    $error("seed %0d cycle %0d: %s", seed, cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many mismatches");
  endfunction

  function automatic int pick(int low, int high);
    return (high <= low) ? low : int'($urandom_range(high, low));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic line_data_t random_line_data();
    line_data_t data;
    for (int b = 0; b < NUM_BANKS; b++) data[b] = $urandom;
    return data;
  endfunction

  function automatic line_t random_line();
    if (chance(70)) return line_t'(32'h0010_0000 + $urandom_range(LINE_POOL - 1));
    return line_t'($urandom);
  endfunction

  function automatic sector_mask_t random_sectors();
    sector_mask_t sectors;
    do sectors = sector_mask_t'($urandom); while (sectors == '0);
    return sectors;
  endfunction

  function automatic bank_mask_t random_words();
    bank_mask_t words;
    case ($urandom_range(3))
      0: words = '1;
      1: words = bank_mask_t'(1) << $urandom_range(NUM_BANKS - 1);
      default: do words = bank_mask_t'($urandom); while (words == '0);
    endcase
    return words;
  endfunction

  // A read may take sectors of an entry that has none of them open and is
  // named by no stray fill
  function automatic bit read_free(int id, sector_mask_t sectors);
    return (read_open[id] & sectors) == '0 && stray_named[id] == 0;
  endfunction

  function automatic void push_stray(l1_fill_t fill);
    stray_named[fill.id]++;
    stray_fills.push_back(fill);
  endfunction

  // Entry of a stray fill, one with no read open, or -1
  function automatic int stray_id();
    int first;
    first = int'(entry_t'($urandom));
    for (int step = 0; step < entry_count; step++) begin
      if (read_open[(first + step) % PRT_ENTRIES] == '0) return (first + step) % PRT_ENTRIES;
    end
    return -1;
  endfunction

  // Whether some entry still has a sector free for a read
  function automatic bit read_room();
    for (int id = 0; id < entry_count; id++) begin
      if (read_open[id] != '1 && stray_named[id] == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fields a request's kind leaves undefined carry random bits. A read takes
  // random sectors of a random entry. When that entry is not free for them,
  // the read goes to the next entry that is, else to the next entry with a
  // free sector, and takes its free sectors. A returned slot sends nothing,
  // so its request keeps the random entry and sectors.
  function automatic l1_mem_req_t make_request(outcome_e outcome);
    l1_mem_req_t req;
    int          first;
    req       = l1_mem_req_t'({$bits(l1_mem_req_t) / 32 + 1{$urandom}});
    req.write = (outcome == OUTCOME_WRITE);
    req.line  = random_line();
    if (req.write) begin
      req.words = random_words();
      req.data  = random_line_data();
      return req;
    end
    req.sectors = random_sectors();
    req.id      = entry_t'($urandom);
    if (outcome != OUTCOME_READ || read_free(int'(req.id), req.sectors)) return req;

    first = int'(req.id);
    for (int step = 1; step < entry_count; step++) begin
      if (read_free((first + step) % PRT_ENTRIES, req.sectors)) begin
        req.id = entry_t'((first + step) % PRT_ENTRIES);
        return req;
      end
    end
    for (int step = 0; step < entry_count; step++) begin
      req.id      = entry_t'((first + step) % PRT_ENTRIES);
      req.sectors = ~read_open[req.id];
      if (req.sectors != '0 && read_free(int'(req.id), req.sectors)) return req;
    end
    fail("no entry has a sector free for a read");
    return req;
  endfunction

  function automatic string show_request(l1_mem_req_t req);
    if (req.write) return $sformatf("write line %h words %h", req.line, req.words);
    return $sformatf("read line %h sectors %b id %0d", req.line, req.sectors, req.id);
  endfunction

  function automatic string show_fill(l1_fill_t fill);
    return $sformatf("fill id %0d sectors %b error %b", fill.id, fill.sectors, fill.error);
  endfunction

  function automatic bit same_request(l1_mem_req_t seen, l1_mem_req_t expected);
    if (seen.write !== expected.write || seen.line !== expected.line) return 1'b0;
    if (!expected.write) return seen.sectors === expected.sectors && seen.id === expected.id;
    if (seen.words !== expected.words) return 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (expected.words[b] && seen.data[b] !== expected.data[b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Words outside the sectors of a fill are ignored
  function automatic bit same_fill(l1_fill_t seen, l1_fill_t expected);
    bank_mask_t banks;
    if (seen.id !== expected.id || seen.sectors !== expected.sectors ||
        seen.error !== expected.error) begin
      return 1'b0;
    end
    banks = sector_banks(expected.sectors);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (banks[b] && seen.data[b] !== expected.data[b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit slot_free();
    return fifo_model.size() + reserved < MEM_DEPTH && writes <= WRITE_LIMIT;
  endfunction

  function automatic int flight_writes();
    int count = 0;
    foreach (flight[i]) if (flight[i].outcome == OUTCOME_WRITE) count++;
    return count;
  endfunction

  function automatic bit model_idle();
    return fifo_model.size() == 0 && flight.size() == 0 && reserved == 0 && writes == 0
        && fill_model.size() == 0 && reads_waiting.size() == 0 && acks_waiting.size() == 0
        && !fill_offered && stray_fills.size() == 0 && stray_acks.size() == 0
        && forced.size() == 0;
  endfunction

  // Everything in flight on either side is dropped by a reset
  function automatic void clear_model();
    foreach (read_open[id]) begin
      read_open[id]   = '0;
      stray_named[id] = 0;
    end
    fifo_model.delete();
    flight.delete();
    fill_model.delete();
    reads_waiting.delete();
    acks_waiting.delete();
    stray_fills.delete();
    stray_acks.delete();
    forced.delete();
    event_expected.delete();
    error_expected.delete();
    reserved         = 0;
    writes           = 0;
    fill_offered     = 1'b0;
    stall_left       = 0;
    last_due         = 0;
    head_wait        = 0;
    head_target      = 0;
    req_valid_before = 1'b0;
    req_ready_before = 1'b0;
    fill_ready_low   = 0;
  endfunction

  function automatic void set_defaults();
    traffic_enable      = 1'b0;
    take_percent        = 60;
    read_percent        = 55;
    write_percent       = 30;
    delay_min           = PIPE_DELAY;
    delay_max           = PIPE_DELAY;
    write_cap           = WRITES_MAX + 1;
    ready_percent       = 80;
    stall_permille      = 5;
    stall_max           = 60;
    ready_hold          = 1'b0;
    fill_percent        = 80;
    fill_hold           = 1'b0;
    fill_reorder        = 1'b0;
    read_latency_min    = 1;
    read_latency_max    = 40;
    ack_latency_min     = 1;
    ack_latency_max     = 60;
    ack_percent         = 80;
    ack_hold            = 1'b0;
    fill_error_percent  = 0;
    ack_error_percent   = 0;
    stray_fill_permille = 0;
    stray_ack_permille  = 0;
    fill_wait_mode      = 1;
    ack_in_reset        = 1'b0;
  endfunction

  // ==========================================================================
  // Memory side
  // ==========================================================================

  function automatic void memory_receive(l1_mem_req_t req);
    line_data_t stored;
    if (!memory_data.exists(req.line)) memory_data[req.line] = random_line_data();
    stored = memory_data[req.line];
    if (req.write) begin
      for (int b = 0; b < NUM_BANKS; b++) if (req.words[b]) stored[b] = req.data[b];
      memory_data[req.line] = stored;
      acks_waiting.push_back('{cycle + longint'(pick(ack_latency_min, ack_latency_max)),
                               logic'(chance(ack_error_percent))});
      writes_sent++;
    end else begin
      fill_item_t item;
      bank_mask_t banks;
      banks           = sector_banks(req.sectors);
      item.due        = cycle + longint'(pick(read_latency_min, read_latency_max));
      item.fill.id    = req.id;
      item.fill.sectors = req.sectors;
      item.fill.error = chance(fill_error_percent);
      for (int b = 0; b < NUM_BANKS; b++) item.fill.data[b] = banks[b] ? stored[b] : $urandom;
      reads_waiting.push_back(item);
      reads_sent++;
    end
  endfunction

  function automatic void drive_ready();
    if (ready_hold) begin
      mem_l1_req_ready_m = 1'b0;
    end else if (stall_left > 0) begin
      stall_left--;
      mem_l1_req_ready_m = 1'b0;
    end else if ($urandom_range(999) < stall_permille) begin
      stall_left         = $urandom_range(stall_max);
      mem_l1_req_ready_m = 1'b0;
    end else begin
      mem_l1_req_ready_m = chance(ready_percent);
    end
  endfunction

  // A fill stays offered with its record unchanged until it is taken
  function automatic void drive_fill();
    int stray;
    if (!fill_offered && !fill_hold) begin
      fill_stray = 1'b0;
      if (stray_fills.size() != 0) begin
        fill_current = stray_fills.pop_front();
        fill_offered = 1'b1;
        fill_stray   = 1'b1;
      end else if (chance(fill_percent)) begin
        int due_index = -1;
        int due_count = 0;
        foreach (reads_waiting[i]) begin
          if (reads_waiting[i].due <= cycle) begin
            due_count++;
            if (due_index < 0 || (fill_reorder && $urandom_range(due_count - 1) == 0)) begin
              due_index = i;
            end
          end else if (!fill_reorder) begin
            break;
          end
        end
        if (due_index >= 0) begin
          if (due_index != 0) fills_reordered++;
          fill_current = reads_waiting[due_index].fill;
          fill_offered = 1'b1;
          reads_waiting.delete(due_index);
        end
      end
      if (!fill_offered && stray_fill_permille > 0 && $urandom_range(999) < stray_fill_permille)
      begin
        stray = stray_id();
        if (stray >= 0) begin
          fill_current.id      = entry_t'(stray);
          fill_current.sectors = random_sectors();
          fill_current.error   = chance(20);
          fill_current.data    = random_line_data();
          fill_offered         = 1'b1;
          fill_stray           = 1'b1;
          stray_named[stray]++;
        end
      end
    end
    mem_l1_fill_valid_m = fill_offered;
    mem_l1_fill_m = fill_offered ? fill_current : l1_fill_t'({$bits(l1_fill_t) / 32 + 1{$urandom}});
  endfunction

  // An acknowledgement with no write outstanding is sent only while no write
  // is pushed, because whether a write pushed in the same cycle already
  // counts for it is not defined.
  function automatic void drive_ack();
    mem_l1_ack_valid_m = 1'b0;
    mem_l1_ack_error_m = logic'($urandom);
    if (stray_acks.size() != 0) begin
      if (writes == 0 && !push_write_now) begin
        mem_l1_ack_valid_m = 1'b1;
        mem_l1_ack_error_m = stray_acks.pop_front();
      end
      return;
    end
    if (!ack_hold && chance(ack_percent)) begin
      int due_index = -1;
      foreach (acks_waiting[i]) begin
        if (acks_waiting[i].due <= cycle) begin
          due_index = i;
          break;
        end
      end
      if (due_index >= 0) begin
        mem_l1_ack_valid_m = 1'b1;
        mem_l1_ack_error_m = acks_waiting[due_index].error;
        acks_waiting.delete(due_index);
      end
    end
    if (!mem_l1_ack_valid_m && writes == 0 && !push_write_now && stray_ack_permille > 0 &&
        $urandom_range(999) < stray_ack_permille) begin
      mem_l1_ack_valid_m = 1'b1;
      mem_l1_ack_error_m = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Coalescer and lookup side
  // ==========================================================================

  // The access due at T2 pushes its request or returns its slot
  function automatic void drive_lookup();
    tag_mem_req_valid_t2   = 1'b0;
    tag_mem_slot_return_t2 = 1'b0;
    tag_mem_req_t2         = l1_mem_req_t'({$bits(l1_mem_req_t) / 32 + 1{$urandom}});
    push_write_now         = 1'b0;
    if (flight.size() != 0 && flight[0].due <= cycle) begin
      if (flight[0].outcome == OUTCOME_RETURN) begin
        tag_mem_slot_return_t2 = 1'b1;
      end else begin
        tag_mem_req_valid_t2 = 1'b1;
        tag_mem_req_t2       = flight[0].req;
        push_write_now       = flight[0].req.write;
      end
    end
  endfunction

  function automatic outcome_e random_outcome();
    int draw = $urandom_range(99);
    if (draw < read_percent) return OUTCOME_READ;
    if (draw < read_percent + write_percent) begin
      if (writes + flight_writes() < write_cap) return OUTCOME_WRITE;
      return OUTCOME_RETURN;
    end
    return OUTCOME_RETURN;
  endfunction

  function automatic void start_flight(outcome_e outcome, int delay);
    flight_t item;
    if (outcome == OUTCOME_READ && !read_room()) outcome = OUTCOME_RETURN;
    item.outcome = outcome;
    item.req     = make_request(outcome);
    if (outcome == OUTCOME_READ) read_open[item.req.id] |= item.req.sectors;
    item.due     = cycle + longint'(delay);
    if (item.due <= last_due) item.due = last_due + 1;
    last_due = item.due;
    flight.push_back(item);
  endfunction

  // Slots are taken only while free. The head fill is taken after a wait of
  // at most FILL_WAIT_LIMIT cycles, as the coalescer's arbitration does.
  function automatic void drive_coalescer();
    co_mem_slot_take_c = 1'b0;
    co_mem_fill_take_c = 1'b0;
    if (mem_co_slot_ok_c === 1'b1) begin
      if (forced.size() != 0) begin
        forced_t item = forced.pop_front();
        co_mem_slot_take_c = 1'b1;
        start_flight(item.outcome, item.delay);
      end else if (traffic_enable && chance(take_percent)) begin
        co_mem_slot_take_c = 1'b1;
        start_flight(random_outcome(), pick(delay_min, delay_max));
      end
    end
    if (mem_co_fill_valid_c === 1'b1 && head_wait >= head_target) co_mem_fill_take_c = 1'b1;
  endfunction

  function automatic void new_head_target();
    head_wait = 0;
    case (fill_wait_mode)
      0: head_target = 0;
      2: head_target = FILL_WAIT_LIMIT;
      default: head_target = $urandom_range(FILL_WAIT_LIMIT);
    endcase
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic void check_unknown();
    if ($isunknown({l1_mem_req_valid_m, l1_mem_fill_ready_m, mem_co_fill_valid_c,
                    mem_co_slot_ok_c, mem_co_writes_idle_c, mem_csr_events_m,
                    mem_csr_error_valid_m})) begin
      fail("control output unknown");
    end
  endfunction

  function automatic void check_request_port();
    bit expected_valid = fifo_model.size() != 0;
    if (l1_mem_req_valid_m !== expected_valid) begin
      fail($sformatf("memory request valid expected %b, seen %b (%0d queued)", expected_valid,
                     l1_mem_req_valid_m, fifo_model.size()));
    end else if (expected_valid && !same_request(l1_mem_req_m, fifo_model[0])) begin
      fail($sformatf("memory request expected %s, seen %s", show_request(fifo_model[0]),
                     show_request(l1_mem_req_m)));
    end
    if (req_valid_before && !req_ready_before &&
        (l1_mem_req_valid_m !== 1'b1 || l1_mem_req_m !== req_before)) begin
      fail("memory request changed while stalled");
    end
  endfunction

  // A write pushed in this cycle counts as outstanding. An acknowledgement
  // of the last write in this cycle may count either way.
  function automatic void check_slots();
    bit expected_ok = slot_free();
    if (mem_co_slot_ok_c !== expected_ok) begin
      fail($sformatf("slot ok expected %b, seen %b (%0d queued, %0d reserved, %0d writes)",
                     expected_ok, mem_co_slot_ok_c, fifo_model.size(), reserved, writes));
    end
    if (writes == 1 && mem_l1_ack_valid_m && !push_write_now) begin
      idle_ack_cycles++;
      if (mem_co_writes_idle_c === 1'b1) idle_ack_high++;
    end else begin
      bit expected_idle = writes == 0 && !push_write_now;
      if (mem_co_writes_idle_c !== expected_idle) begin
        fail($sformatf("writes idle expected %b, seen %b (%0d writes, push write %b)",
                       expected_idle, mem_co_writes_idle_c, writes, push_write_now));
      end
    end
  endfunction

  function automatic void check_fill_side();
    bit expected_ready = fill_model.size() < FILL_DEPTH;
    bit expected_valid = fill_model.size() != 0;
    if (l1_mem_fill_ready_m !== expected_ready) begin
      fail($sformatf("fill ready expected %b, seen %b (%0d buffered)", expected_ready,
                     l1_mem_fill_ready_m, fill_model.size()));
    end
    if (mem_co_fill_valid_c !== expected_valid) begin
      fail($sformatf("buffered fill valid expected %b, seen %b", expected_valid,
                     mem_co_fill_valid_c));
    end else if (expected_valid && !same_fill(mem_co_fill_c, fill_model[0])) begin
      fail($sformatf("buffered fill expected %s, seen %s", show_fill(fill_model[0]),
                     show_fill(mem_co_fill_c)));
    end
    if (l1_mem_fill_ready_m === 1'b0) fill_ready_low++;
    else fill_ready_low = 0;
    if (fill_ready_low > fill_ready_low_peak) fill_ready_low_peak = fill_ready_low;
    if (fill_ready_low == FILL_WAIT_LIMIT + 2) begin
      fail($sformatf("fill ready low for more than %0d cycles", FILL_WAIT_LIMIT + 1));
    end
  endfunction

  // Counters see events a fixed number of cycles after the port, learned
  // from the first event
  function automatic int learn_latency(int expected[longint], string what);
    longint first;
    if (expected.first(first) == 0) begin
      fail($sformatf("%s with no port transfer before it", what));
      return -1;
    end
    if (cycle - first > longint'(LATENCY_MAX)) begin
      fail($sformatf("%s %0d cycles after its port transfer", what, cycle - first));
      return -1;
    end
    $display("cycle %0d: %s latency %0d cycles", cycle, what, cycle - first);
    return int'(cycle - first);
  endfunction

  function automatic void check_events();
    int seen;
    int wanted;
    seen = {30'b0, mem_csr_events_m.read, mem_csr_events_m.write};
    if (event_latency < 0 && seen != 0) event_latency = learn_latency(event_expected, "event");
    if (event_latency >= 0) begin
      wanted = event_expected.exists(cycle - longint'(event_latency)) ?
          event_expected[cycle - longint'(event_latency)] : 0;
      if (seen != wanted) begin
        fail($sformatf("events read %b write %b, expected read %b write %b", seen[1], seen[0],
                       wanted[1], wanted[0]));
      end
      event_expected.delete(cycle - longint'(event_latency));
    end else begin
      longint first;
      if (event_expected.first(first) != 0 && cycle - first > longint'(LATENCY_MAX)) begin
        fail("no event for a memory request transfer");
        event_expected.delete(first);
      end
    end
    if (seen != 0) events_seen++;

    if (error_latency < 0 && mem_csr_error_valid_m) begin
      error_latency = learn_latency(error_expected, "error");
    end
    if (error_latency >= 0) begin
      wanted = error_expected.exists(cycle - longint'(error_latency)) ?
          error_expected[cycle - longint'(error_latency)] : 0;
      if (mem_csr_error_valid_m !== (wanted != 0)) begin
        fail($sformatf("error valid expected %b, seen %b", wanted != 0, mem_csr_error_valid_m));
      end else if (wanted != 0) begin
        if (!wanted[int'(mem_csr_error_m.cause)] || mem_csr_error_m.warp != '0 ||
            mem_csr_error_m.tag != '0 || mem_csr_error_m.lane != '0 ||
            mem_csr_error_m.address != '0) begin
          fail($sformatf("error cause %0d warp %0d tag %0d lane %0d address %h, expected causes %b and zero fields",
                         mem_csr_error_m.cause, mem_csr_error_m.warp, mem_csr_error_m.tag,
                         mem_csr_error_m.lane, mem_csr_error_m.address, wanted[ERROR_CAUSES-1:0]));
        end
        if (wanted == (1 << ERROR_ACK_PROTOCOL | 1 << ERROR_ACK)) begin
          stray_error_cause[mem_csr_error_m.cause]++;
        end
      end
      error_expected.delete(cycle - longint'(error_latency));
    end else begin
      longint first;
      if (error_expected.first(first) != 0 && cycle - first > longint'(LATENCY_MAX)) begin
        fail("no error for an acknowledgement");
        error_expected.delete(first);
      end
    end
    if (mem_csr_error_valid_m) error_events_seen++;
  endfunction

  // ==========================================================================
  // Model update at the clock edge
  // ==========================================================================

  function automatic void update_model();
    bit pop = l1_mem_req_valid_m === 1'b1 && mem_l1_req_ready_m;

    // Memory request port
    if (pop && fifo_model.size() != 0) begin
      l1_mem_req_t req = fifo_model.pop_front();
      memory_receive(req);
      event_expected[cycle] = req.write ? 1 : 2;
      last_progress = cycle;
    end
    if (l1_mem_req_valid_m === 1'b1 && !mem_l1_req_ready_m) ready_stall_cycles++;
    if (fifo_model.size() == MEM_DEPTH) fifo_full_cycles++;
    if (mem_co_slot_ok_c === 1'b0) begin
      if (fifo_model.size() + reserved >= MEM_DEPTH) refused_full++;
      else refused_writes++;
    end
    req_valid_before = l1_mem_req_valid_m;
    req_ready_before = mem_l1_req_ready_m;
    req_before       = l1_mem_req_m;

    // Write acknowledgements against the count before this cycle's push
    if (mem_l1_ack_valid_m) begin
      acks++;
      if (writes != 0) begin
        writes--;
        if (mem_l1_ack_error_m) begin
          error_expected[cycle] = 1 << ERROR_ACK;
          acks_with_error++;
        end
      end else begin
        error_expected[cycle] = mem_l1_ack_error_m ? (1 << ERROR_ACK_PROTOCOL | 1 << ERROR_ACK) :
            (1 << ERROR_ACK_PROTOCOL);
        acks_stray++;
      end
      if (mem_l1_fill_valid_m && l1_mem_fill_ready_m) fill_with_ack++;
      last_progress = cycle;
    end

    // Push or return from T2
    if (tag_mem_req_valid_t2 || tag_mem_slot_return_t2) begin
      flight_t item = flight.pop_front();
      reserved--;
      if (tag_mem_req_valid_t2) begin
        fifo_model.push_back(item.req);
        if (item.req.write) begin
          writes++;
          pushes_write++;
        end else begin
          pushes_read++;
        end
      end else begin
        returns++;
      end
      last_progress = cycle;
    end
    if (writes > writes_peak) writes_peak = writes;

    // Slot take at C
    if (co_mem_slot_take_c) begin
      reserved++;
      takes++;
    end

    // Fill buffer, head taken by C before the new fill lands
    if (co_mem_fill_take_c && fill_model.size() != 0) begin
      void'(fill_model.pop_front());
      fills_out++;
      new_head_target();
      last_progress = cycle;
    end else if (mem_co_fill_valid_c === 1'b1) begin
      head_wait++;
    end
    if (mem_l1_fill_valid_m && l1_mem_fill_ready_m) begin
      if (fill_model.size() == 0) new_head_target();
      fill_model.push_back(fill_current);
      fill_offered = 1'b0;
      if (fill_stray) stray_named[fill_current.id]--;
      else read_open[fill_current.id] &= ~fill_current.sectors;
      fills_in++;
      if (fill_current.error) fills_with_error++;
      if (l1_mem_req_valid_m === 1'b1 && !mem_l1_req_ready_m) fills_during_stall++;
      last_progress = cycle;
    end else if (mem_l1_fill_valid_m) begin
      fill_blocked++;
    end
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  // Inputs are driven after the falling edge, the coalescer side reads the
  // slot and fill outputs, and outputs are compared with the model before
  // the rising edge takes the transfers.
  bit reset_taken;

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    if (cycle - last_progress > longint'(DRAIN_LIMIT)) begin
      $fatal(1, "no progress for %0d cycles", DRAIN_LIMIT);
    end
    if (!rst_n) begin
      tag_mem_req_valid_t2   = 1'b0;
      tag_mem_slot_return_t2 = 1'b0;
      co_mem_slot_take_c     = 1'b0;
      co_mem_fill_take_c     = 1'b0;
      mem_l1_req_ready_m     = logic'($urandom);
      mem_l1_fill_valid_m    = logic'($urandom);
      mem_l1_fill_m          = l1_fill_t'({$bits(l1_fill_t) / 32 + 1{$urandom}});
      mem_l1_ack_valid_m     = ack_in_reset && chance(50);
      mem_l1_ack_error_m     = logic'($urandom);
      #2;
      if (reset_taken) begin
        if (l1_mem_req_valid_m !== 1'b0 || l1_mem_fill_ready_m !== 1'b0 ||
            mem_co_fill_valid_c !== 1'b0) begin
          fail("valid or ready output high in reset");
        end
        if (mem_csr_error_valid_m !== 1'b0 || mem_csr_events_m !== '0) begin
          fail("event or error in reset");
        end
        if (mem_l1_ack_valid_m) acks_ignored_in_reset++;
      end
      last_progress = cycle;
      return;
    end
    drive_lookup();
    drive_ready();
    drive_fill();
    drive_ack();
    #1;
    drive_coalescer();
    #1;
    check_unknown();
    check_request_port();
    check_slots();
    check_fill_side();
    update_model();
    check_events();
  endtask

  always @(posedge clk) if (!rst_n) reset_taken <= 1'b1;

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain(string name);
    int waited = 0;
    traffic_enable      = 1'b0;
    ready_hold          = 1'b0;
    fill_hold           = 1'b0;
    ack_hold            = 1'b0;
    stall_permille      = 0;
    stall_left          = 0;
    stray_fill_permille = 0;
    stray_ack_permille  = 0;
    if (ready_percent < 50) ready_percent = 50;
    if (fill_percent < 50) fill_percent = 50;
    if (ack_percent < 50) ack_percent = 50;
    while (!model_idle()) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) begin
        $fatal(1, "%s: no drain after %0d cycles, %0d queued, %0d in flight, %0d writes", name,
               DRAIN_LIMIT, fifo_model.size(), flight.size(), writes);
      end
    end
    run(LATENCY_MAX + 2);
    if (event_expected.size() != 0 || error_expected.size() != 0) begin
      fail($sformatf("%s: %0d events and %0d errors never seen", name, event_expected.size(),
                     error_expected.size()));
      event_expected.delete();
      error_expected.delete();
    end
  endtask

  // Reset asserted early or late in a cycle and released just after a rising
  // edge, as the block's reset synchronizer does
  task automatic apply_reset(int cycles, bit late);
    if (late) begin
      @(negedge clk);
      #3;
    end else begin
      @(posedge clk);
      #1;
    end
    rst_n = 1'b0;
    clear_model();
    resets++;
    repeat (cycles) step();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  function automatic void take(outcome_e outcome, int delay);
    forced.push_back('{outcome, delay});
  endfunction

  task automatic wait_forced();
    int waited = 0;
    while (forced.size() != 0) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) $fatal(1, "forced take never given a slot");
    end
  endtask

  // Fill and acknowledge ports are live in the first cycle after reset
  task automatic test_first_cycle();
    l1_fill_t fill;
    set_defaults();
    fill.id      = entry_t'(3);
    fill.sectors = 4'b1001;
    fill.error   = 1'b0;
    fill.data    = random_line_data();
    push_stray(fill);
    stray_acks.push_back(1'b0);
    step();
    if (!(mem_l1_fill_valid_m && l1_mem_fill_ready_m)) fail("fill not taken in the first cycle");
    if (!mem_l1_ack_valid_m) fail("acknowledge not sent in the first cycle");
    drain("first cycle");
    $display("first cycle: fill taken and stray acknowledgement logged");
  endtask

  // One read and one write alone, for the event latency
  task automatic test_single();
    set_defaults();
    ready_percent   = 100;
    ack_latency_min = 5;
    ack_latency_max = 5;
    take(OUTCOME_READ, PIPE_DELAY);
    drain("single read");
    take(OUTCOME_WRITE, PIPE_DELAY);
    drain("single write");
    ack_error_percent = 100;
    take(OUTCOME_WRITE, PIPE_DELAY);
    drain("single write error");
    if (event_latency < 0 || error_latency < 0) fail("event or error latency not learned");
    $display("single: event latency %0d, error latency %0d", event_latency, error_latency);
  endtask

  // FIFO filled with the port stalled, held, then drained one per cycle
  task automatic test_fifo_full_empty();
    int     full_before;
    int     pushes_before;
    longint start;
    set_defaults();
    ready_hold = 1'b1;
    for (int n = 0; n < MEM_DEPTH + 4; n++) begin
      take((n % 3 == 1) ? OUTCOME_WRITE : OUTCOME_READ, PIPE_DELAY);
    end
    full_before = fifo_full_cycles;
    run(60);
    if (fifo_model.size() != MEM_DEPTH || forced.size() != 4) begin
      fail($sformatf("fifo full: %0d queued and %0d takes refused, expected %0d and 4",
                     fifo_model.size(), forced.size(), MEM_DEPTH));
    end
    if (fifo_full_cycles - full_before < 40) fail("fifo full: FIFO not held full");
    forced.delete();
    ready_hold     = 1'b0;
    ready_percent  = 100;
    stall_permille = 0;
    stall_left     = 0;
    start          = cycle;
    while (fifo_model.size() != 0) step();
    if (cycle - start != longint'(MEM_DEPTH)) begin
      fail($sformatf("fifo full: %0d requests drained in %0d cycles", MEM_DEPTH, cycle - start));
    end

    // Push and pop in one cycle, one request per cycle when the slots allow
    pushes_before  = pushes_read + pushes_write;
    take_percent   = 100;
    read_percent   = 60;
    write_percent  = 40;
    traffic_enable = 1'b1;
    run(200);
    if (pushes_read + pushes_write - pushes_before < 190 * SLOTS_BUSY / SLOT_CYCLES) begin
      fail($sformatf("fifo empty: back-to-back traffic stalled, %0d pushes in 200 cycles",
                     pushes_read + pushes_write - pushes_before));
    end
    drain("fifo full and empty");
    $display("fifo full and empty: held full for %0d cycles, drained one per cycle",
             fifo_full_cycles - full_before);
  endtask

  // Slots reserved and queued in every split at the limit, then returned
  task automatic test_slot_limits();
    int refused_before;
    set_defaults();
    ready_hold     = 1'b1;
    refused_before = refused_full;
    for (int queued = 0; queued <= MEM_DEPTH; queued += 2) begin
      for (int n = 0; n < queued; n++) take(OUTCOME_READ, 1);
      for (int n = queued; n < MEM_DEPTH; n++) take(OUTCOME_RETURN, 40 + n);
      wait_forced();
      run(5);
      if (mem_co_slot_ok_c !== 1'b0) begin
        fail($sformatf("slot limits: slot ok with %0d queued and %0d reserved", fifo_model.size(),
                       reserved));
      end
      while (flight.size() != 0) step();
      run(3);
      if (queued < MEM_DEPTH && mem_co_slot_ok_c !== 1'b1) begin
        fail("slot limits: no slot after the returns");
      end
      ready_hold = 1'b0;
      while (fifo_model.size() != 0) step();
      ready_hold = 1'b1;
    end

    // Reservations in flight pushing into a FIFO that drains as they arrive
    ready_hold = 1'b0;
    for (int n = 0; n < MEM_DEPTH; n++) take(OUTCOME_WRITE, 8);
    wait_forced();
    drain("slot limits");
    if (refused_full == refused_before) fail("slot limits: no slot ever refused");
    $display("slot limits: %0d cycles refused with every slot claimed", refused_full - refused_before);
  endtask

  // Writes up to the limit with acknowledgements held, then one more per
  // FIFO entry reserved at the limit itself, then released
  task automatic test_write_limit();
    int refused_before;
    set_defaults();
    ack_hold       = 1'b1;
    ready_percent  = 100;
    stall_permille = 0;
    take_percent   = 100;
    read_percent   = 0;
    write_percent  = 100;
    write_cap      = WRITE_LIMIT;
    traffic_enable = 1'b1;
    while (writes + flight_writes() < WRITE_LIMIT) step();
    traffic_enable = 1'b0;
    while (flight.size() != 0 || fifo_model.size() != 0) step();
    run(10);
    if (writes != WRITE_LIMIT || mem_co_slot_ok_c !== 1'b1) begin
      fail($sformatf("write limit: %0d writes, slot ok %b", writes, mem_co_slot_ok_c));
    end
    refused_before = refused_writes;
    for (int n = 0; n < MEM_DEPTH; n++) take(OUTCOME_WRITE, 20);
    wait_forced();
    while (flight.size() != 0) step();
    run(100);
    if (writes != WRITES_MAX) fail($sformatf("write limit: %0d writes, expected %0d", writes, WRITES_MAX));
    if (refused_writes - refused_before < 90) fail("write limit: slots given above the limit");

    // Reads are refused too, and acknowledgements free slots one by one
    take(OUTCOME_READ, PIPE_DELAY);
    run(20);
    if (forced.size() != 1) fail("write limit: read given a slot above the limit");
    ack_hold    = 1'b0;
    ack_percent = 10;
    while (writes > WRITE_LIMIT) step();
    wait_forced();
    drain("write limit");
    $display("write limit: peak %0d writes, %0d cycles refused above the limit", writes_peak,
             refused_writes - refused_before);
  endtask

  // Fills every cycle while the coalescer waits its longest, so the buffer
  // fills and its ready drops
  task automatic test_fill_buffer_full();
    int blocked_before;
    set_defaults();
    blocked_before   = fill_blocked;
    ready_percent    = 100;
    read_latency_min = 30;
    read_latency_max = 30;
    fill_percent     = 100;
    fill_wait_mode   = 2;
    for (int n = 0; n < 40; n++) take(OUTCOME_READ, 1);
    wait_forced();
    drain("fill buffer full");
    if (fill_blocked == blocked_before) fail("fill buffer full: no fill met a full buffer");
    $display("fill buffer full: %0d cycles with a fill offered to a full buffer, ready low at most %0d",
             fill_blocked - blocked_before, fill_ready_low_peak);
  endtask

  // Fills and acknowledgements pass while the request port stalls for long
  task automatic test_fills_while_stalled();
    int fills_before;
    int acks_before;
    set_defaults();
    ready_percent    = 100;
    read_latency_min = 20;
    read_latency_max = 300;
    ack_latency_min  = 20;
    ack_latency_max  = 300;
    fill_reorder     = 1'b1;
    take_percent     = 100;
    read_percent     = 70;
    write_percent    = 30;
    traffic_enable   = 1'b1;
    run(60);
    ready_hold   = 1'b1;
    fills_before = fills_in;
    acks_before  = acks;
    run(800);
    if (fills_in == fills_before || acks == acks_before) begin
      fail("fills while stalled: fills or acknowledgements held back by the stall");
    end
    if (fifo_model.size() != MEM_DEPTH) fail("fills while stalled: FIFO not full during the stall");
    $display("fills while stalled: %0d fills and %0d acknowledgements during an 800-cycle stall",
             fills_in - fills_before, acks - acks_before);
    drain("fills while stalled");
  endtask

  // Long random stalls of the request port with traffic on
  task automatic test_long_backpressure();
    int stall_before;
    set_defaults();
    stall_before   = ready_stall_cycles;
    stall_permille = 30;
    stall_max      = 1500;
    ready_percent  = 50;
    take_percent   = 80;
    fill_reorder   = 1'b1;
    traffic_enable = 1'b1;
    run(6000);
    drain("long back-pressure");
    $display("long back-pressure: %0d cycles with a request stalled",
             ready_stall_cycles - stall_before);
  endtask

  // Fill and acknowledge errors, strays, and a fill with an acknowledgement
  task automatic test_memory_errors();
    l1_fill_t fill;
    int       with_ack_before;
    int       stray;
    set_defaults();
    fill_error_percent = 100;
    ack_error_percent  = 100;
    ready_percent      = 100;
    read_latency_min   = 5;
    read_latency_max   = 5;
    ack_latency_min    = 4;
    ack_latency_max    = 4;
    fill_percent       = 100;
    ack_percent        = 100;
    with_ack_before    = fill_with_ack;
    for (int n = 0; n < 6; n++) begin
      take(OUTCOME_READ, PIPE_DELAY);
      take(OUTCOME_WRITE, PIPE_DELAY);
    end
    wait_forced();
    drain("memory errors");
    if (fill_with_ack == with_ack_before) fail("memory errors: no fill and acknowledgement in one cycle");

    // Strays with the error bit clear, then set, and a fill for no read
    stray_acks.push_back(1'b0);
    stray_acks.push_back(1'b1);
    stray = stray_id();
    if (stray < 0) fail("memory errors: no entry free for a stray fill");
    fill.id      = entry_t'(stray);
    fill.sectors = 4'b0110;
    fill.error   = 1'b1;
    fill.data    = random_line_data();
    push_stray(fill);
    drain("stray acknowledgements");
    $display("memory errors: %0d fill errors, %0d acknowledge errors, %0d strays", fills_with_error,
             acks_with_error, acks_stray);
  endtask

  // Reset with traffic in flight, an acknowledgement sent in reset, and
  // traffic again from the first cycle after
  task automatic test_reset_mid();
    l1_fill_t fill;
    set_defaults();
    for (int round = 0; round < 4; round++) begin
      set_defaults();
      take_percent   = 90;
      fill_reorder   = round[0];
      stall_permille = 20;
      stall_max      = 100;
      traffic_enable = 1'b1;
      run(pick(200, 900));
      if (round == 1) begin
        ready_hold = 1'b1;
        run(60);
      end
      ack_in_reset = 1'b1;
      apply_reset(pick(1, 4), round[1]);
      fill.id      = entry_t'($urandom);
      fill.sectors = random_sectors();
      fill.error   = 1'b0;
      fill.data    = random_line_data();
      push_stray(fill);
      ready_hold = 1'b0;
      run(pick(200, 600));
      drain("reset mid");
    end
    $display("reset mid: %0d resets, %0d acknowledgements ignored in reset", resets,
             acks_ignored_in_reset);
  endtask

  task automatic test_random(string name, int cycles);
    int reads_before = reads_sent;
    int writes_before = writes_sent;
    int fills_before = fills_out;
    traffic_enable = 1'b1;
    run(cycles);
    drain(name);
    $display("%s: %0d reads, %0d writes, %0d fills in %0d cycles", name, reads_sent - reads_before,
             writes_sent - writes_before, fills_out - fills_before, cycles);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    seed = 0;
    void'($value$plusargs("verilator+seed+%d", seed));
    cycle                  = 0;
    last_progress          = 0;
    errors                 = 0;
    event_latency          = -1;
    error_latency          = -1;
    reset_taken            = 1'b0;
    rst_n                  = 1'b0;
    tag_mem_req_valid_t2   = 1'b0;
    tag_mem_req_t2         = '0;
    tag_mem_slot_return_t2 = 1'b0;
    co_mem_slot_take_c     = 1'b0;
    co_mem_fill_take_c     = 1'b0;
    mem_l1_req_ready_m     = 1'b0;
    mem_l1_fill_valid_m    = 1'b0;
    mem_l1_fill_m          = '0;
    mem_l1_ack_valid_m     = 1'b0;
    mem_l1_ack_error_m     = 1'b0;
    foreach (stray_error_cause[c]) stray_error_cause[c] = 0;
    set_defaults();
    clear_model();
    ack_in_reset = 1'b1;
    repeat (4) step();
    @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_first_cycle();
    test_single();
    test_fifo_full_empty();
    test_slot_limits();
    test_write_limit();
    test_fill_buffer_full();
    test_fills_while_stalled();
    test_long_backpressure();
    test_memory_errors();
    test_reset_mid();

    set_defaults();
    test_random("random default", 5000);

    set_defaults();
    take_percent     = 100;
    ready_percent    = 100;
    stall_permille   = 0;
    fill_percent     = 100;
    fill_wait_mode   = 0;
    read_latency_min = 1;
    read_latency_max = 4;
    test_random("random full rate", 4000);

    set_defaults();
    delay_min        = 1;
    delay_max        = 12;
    fill_reorder     = 1'b1;
    read_latency_max = 400;
    ack_latency_max  = 400;
    fill_wait_mode   = 2;
    test_random("random loose pipeline", 5000);

    set_defaults();
    read_percent        = 20;
    write_percent       = 75;
    ack_percent         = 5;
    ready_percent       = 30;
    fill_error_percent  = 10;
    ack_error_percent   = 10;
    stray_fill_permille = 5;
    stray_ack_permille  = 20;
    test_random("random writes and errors", 6000);

    set_defaults();
    take_percent = 90;
    for (int phase = 0; phase < 6; phase++) begin
      ready_percent  = pick(10, 100);
      fill_percent   = pick(10, 100);
      ack_percent    = pick(10, 100);
      stall_permille = pick(0, 40);
      stall_max      = pick(10, 800);
      fill_reorder   = phase[0];
      fill_wait_mode = pick(0, 2);
      traffic_enable = 1'b1;
      run(1500);
    end
    drain("random phases");
    $display("random phases: 9,000 cycles");

    if (fifo_full_cycles == 0 || refused_full == 0 || refused_writes == 0 || fill_blocked == 0 ||
        fill_with_ack == 0 || fills_during_stall == 0 || acks_with_error == 0 || acks_stray == 0 ||
        fills_reordered == 0 || acks_ignored_in_reset == 0 || fills_with_error == 0) begin
      fail("a directed case was not reached");
    end
    $display("seed %0d, %0d cycles, %0d takes, %0d reads and %0d writes pushed, %0d returns",
             seed, cycle, takes, pushes_read, pushes_write, returns);
    $display("%0d reads and %0d writes sent, %0d fills in, %0d out, %0d reordered, %0d with error",
             reads_sent, writes_sent, fills_in, fills_out, fills_reordered, fills_with_error);
    $display("%0d acknowledgements, %0d with error, %0d stray, %0d ignored in reset", acks,
             acks_with_error, acks_stray, acks_ignored_in_reset);
    $display("%0d cycles FIFO full, %0d refused full, %0d refused on writes, peak %0d writes",
             fifo_full_cycles, refused_full, refused_writes, writes_peak);
    $display("%0d fills blocked, fill ready low at most %0d cycles, %0d fills with an acknowledgement",
             fill_blocked, fill_ready_low_peak, fill_with_ack);
    $display("%0d fills during request stalls, %0d event cycles, %0d error cycles",
             fills_during_stall, events_seen, error_events_seen);
    $display("last-write acknowledgement cycles %0d, writes idle high in %0d of them",
             idle_ack_cycles, idle_ack_high);
    $display("stray acknowledgements with error bit logged as cause 5: %0d, cause 6: %0d",
             stray_error_cause[ERROR_ACK_PROTOCOL], stray_error_cause[ERROR_ACK]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
