// ============================================================================
// yws_l1_mem_bfm.sv : line memory behind the L1
// ============================================================================

module yws_l1_mem_bfm
  import yws_l1_pkg::*;
  import yws_l1_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        l1_mem_req_valid_m,
    output logic        mem_l1_req_ready_m,
    input  l1_mem_req_t l1_mem_req_m,
    output logic        mem_l1_fill_valid_m,
    input  logic        l1_mem_fill_ready_m,
    output l1_fill_t    mem_l1_fill_m,
    output logic        mem_l1_ack_valid_m,
    output logic        mem_l1_ack_error_m
);

  typedef struct {
    longint   due;
    l1_fill_t fill;
    line_t    line;
    bit       injected;
  } fill_item_t;

  typedef struct {
    longint due;
    logic   error;
    bit     injected;
  } ack_item_t;

  fill_item_t   fills          [$];
  ack_item_t    acks           [$];

  // Reads received and not yet answered, per entry
  sector_mask_t read_sectors   [PRT_ENTRIES];
  line_t        read_line      [PRT_ENTRIES];
  int           writes_waiting;

  bit           in_reset = 1;
  bit           fill_valid;
  fill_item_t   fill_current;
  bit           ack_valid;
  ack_item_t    ack_current;
  int           stall_left;
  bit           req_was_valid;
  l1_mem_req_t  req_held;
  int           fill_ready_low;

  // ==========================================================================
  // Test-facing calls
  // ==========================================================================

  function automatic bit idle();
    return fills.size() == 0 && acks.size() == 0 && !fill_valid && !ack_valid;
  endfunction

  function automatic int reads_waiting();
    return fills.size() + int'(fill_valid);
  endfunction

  function automatic int acks_waiting();
    return acks.size() + int'(ack_valid);
  endfunction

  function automatic sector_mask_t sectors_waiting(int id);
    return read_sectors[id];
  endfunction

  function automatic line_t line_of(int id);
    return read_line[id];
  endfunction

  // Fill sent as soon as the port is free, whatever the entry holds
  function automatic void inject_fill(l1_fill_t fill);
    fill_item_t item;
    item.due      = cycle;
    item.fill     = fill;
    item.line     = '0;
    item.injected = 1;
    fills.push_front(item);
  endfunction

  // Acknowledgement with no write behind it
  function automatic void inject_ack(logic error);
    acks.push_front('{cycle, error, 1});
  endfunction

  function automatic void show();
    $display("  memory: %0d fills, %0d acks waiting, fill valid %0b, %0d writes not acknowledged",
             fills.size(), acks.size(), fill_valid, writes_waiting);
    for (int id = 0; id < PRT_ENTRIES; id++) begin
      if (read_sectors[id] != '0) begin
        $display("    entry %0d line %h sectors %b read", id, read_line[id], read_sectors[id]);
      end
    end
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  // An acknowledgement may be driven in reset, where the block ignores it
  function automatic void drive_idle();
    mem_l1_req_ready_m  = 1'b0;
    mem_l1_fill_valid_m = 1'b0;
    mem_l1_fill_m       = '0;
    mem_l1_ack_valid_m  = ack_in_reset;
    mem_l1_ack_error_m  = 1'b0;
  endfunction

  // The memory side shares the block's reset, the stored words stay
  function automatic void enter_reset();
    drive_idle();
    if (in_reset) return;
    clear();
    in_reset = 1;
  endfunction

  function automatic void clear();
    fills.delete();
    acks.delete();
    foreach (read_sectors[id]) read_sectors[id] = '0;
    writes_waiting  = 0;
    fill_valid      = 0;
    ack_valid       = 0;
    stall_left      = 0;
    req_was_valid   = 0;
    writes_expected = 0;
    writes_received = 0;
    fill_ready_low  = 0;
  endfunction

  // ==========================================================================
  // Requests, executed per line in arrival order
  // ==========================================================================

  function automatic int latency(bit ack);
    if (ack && ack_latency_min >= 0) return pick_range(ack_latency_min, ack_latency_max);
    return pick_range(mem_latency_min, mem_latency_max);
  endfunction

  function automatic void take_write(l1_mem_req_t req);
    addr_t base;
    base = addr_t'({req.line, 7'b0});
    if (req.words == '0) error($sformatf("write to line %h with no words", req.line));
    for (int word = 0; word < NUM_BANKS; word++) begin
      if (req.words[word]) backing[base + addr_t'(4 * word)] = req.data[word];
    end
    if (model != null) model.mem_request(req, cycle);
    acks.push_back('{cycle + longint'(latency(1)), logic'(chance(ack_error_percent)), 0});
    writes_waiting++;
    writes_received++;
    count_mem_writes++;
  endfunction

  function automatic void take_read(l1_mem_req_t req);
    fill_item_t item;
    addr_t      base;
    addr_t      address;
    int         id;

    id   = int'(req.id);
    base = addr_t'({req.line, 7'b0});
    if (req.sectors == '0) error($sformatf("read of line %h with no sectors", req.line));
    if (read_sectors[id] != '0 && read_line[id] != req.line) begin
      error($sformatf("read of line %h on entry %0d, which waits for line %h", req.line, id,
                      read_line[id]));
    end
    if ((read_sectors[id] & req.sectors) != '0) begin
      error($sformatf("read of line %h sectors %b on entry %0d, sectors %b already waiting",
                      req.line, req.sectors, id, read_sectors[id]));
    end
    read_sectors[id] |= req.sectors;
    read_line[id] = req.line;

    // Words never written take their default, and the model learns it here
    item.fill.id      = req.id;
    item.fill.sectors = req.sectors;
    item.fill.error   = 1'b0;
    for (int word = 0; word < NUM_BANKS; word++) begin
      address = base + addr_t'(4 * word);
      if (req.sectors[word/WORDS_PER_SECTOR]) begin
        if (!backing.exists(address)) begin
          backing[address] = memory_default(address);
          if (model != null) model.mem_default(address, backing[address]);
        end
        item.fill.data[word] = backing[address];
      end else begin
        item.fill.data[word] = $urandom();
      end
    end
    if (model != null) model.mem_request(req, cycle);
    item.due      = cycle + longint'(latency(0));
    item.line     = req.line;
    item.injected = 0;
    fills.push_back(item);
    count_mem_reads++;
  endfunction

  function automatic void sample_request();
    l1_mem_req_t req;
    req = l1_mem_req_m;
    if ($isunknown({req.write, req.line})) begin
      error("memory request with unknown kind or line");
      return;
    end
    mem_log.push_back('{req, cycle});
    if (req.write) take_write(req);
    else take_read(req);
    progress();
  endfunction

  // ==========================================================================
  // Fills and acknowledgements
  // ==========================================================================

  function automatic void sample_fill();
    int id;
    id = int'(fill_current.fill.id);
    if (!fill_current.injected) read_sectors[id] &= ~fill_current.fill.sectors;
    count_fills++;
    fill_valid = 0;
    if (model != null) model.fill(fill_current.fill, cycle);
    progress();
  endfunction

  function automatic void sample_ack();
    if (!ack_current.injected) writes_waiting--;
    count_acks++;
    ack_log.push_back(cycle);
    ack_valid = 0;
    if (model != null) model.ack(ack_current.error, cycle);
    progress();
  endfunction

  function automatic bit fill_held(fill_item_t item);
    if (item.injected) return 0;
    if (fill_hold) return 1;
    if (!fill_hold_line.exists(item.line)) return 0;
    return (fill_hold_line[item.line] & item.fill.sectors) != '0;
  endfunction

  // In order mode only the oldest read may answer
  function automatic void choose_fill();
    int eligible[$];
    int choice;
    foreach (fills[index]) begin
      if (fills[index].due <= cycle && !fill_held(fills[index])) eligible.push_back(index);
      if (fill_reorder == 0 && !fills[index].injected) break;
    end
    if (eligible.size() == 0) return;
    choice = fill_reorder != 0 ? eligible[pick_range(0, eligible.size() - 1)] : eligible[0];
    if (fills[0].injected) choice = 0;
    fill_current = fills[choice];
    fills.delete(choice);
    if (!fill_current.injected) fill_current.fill.error = chance(fill_error_percent);
    fill_valid = 1;
  endfunction

  function automatic void choose_ack();
    if (ack_hold && !(acks.size() > 0 && acks[0].injected)) return;
    foreach (acks[index]) begin
      if (acks[index].due <= cycle) begin
        ack_current = acks[index];
        acks.delete(index);
        ack_valid = 1;
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Edge and drive
  // ==========================================================================

  function automatic void sample();
    if ($isunknown({l1_mem_req_valid_m, l1_mem_fill_ready_m})) begin
      error("memory request valid or fill ready unknown out of reset");
      return;
    end
    if (req_was_valid && l1_mem_req_valid_m !== 1'b1) begin
      error("memory request valid dropped without a handshake");
    end else if (req_was_valid && l1_mem_req_m !== req_held) begin
      error("memory request changed while valid waited");
    end
    // Fill ready low at most FILL_WAIT_LIMIT + 1 cycles in a row, once up
    if (cycle > reset_release_cycle + 1) begin
      if (l1_mem_fill_ready_m) begin
        fill_ready_low = 0;
      end else if (++fill_ready_low > FILL_WAIT_LIMIT + 1) begin
        error($sformatf("fill ready low for %0d cycles", fill_ready_low));
        fill_ready_low = 0;
      end
    end
    if (l1_mem_req_valid_m && mem_l1_req_ready_m) sample_request();
    if (fill_valid && l1_mem_fill_ready_m) sample_fill();
    if (ack_valid) sample_ack();
    req_was_valid = l1_mem_req_valid_m && !mem_l1_req_ready_m;
    req_held      = l1_mem_req_m;
  endfunction

  function automatic void drive();
    bit stalled;
    in_reset           = 0;
    stalled            = stall_draw(stall_left, mem_stall_permille, mem_stall_min, mem_stall_max);
    mem_l1_req_ready_m = !mem_ready_hold_low && !stalled && chance(mem_ready_percent);

    if (!fill_valid) choose_fill();
    mem_l1_fill_valid_m = fill_valid;
    mem_l1_fill_m       = fill_valid ? fill_current.fill : '0;

    choose_ack();
    mem_l1_ack_valid_m = ack_valid || (ack_in_reset && cycle <= reset_release_cycle + 1);
    mem_l1_ack_error_m = ack_valid ? ack_current.error : 1'b0;
  endfunction

  initial begin
    drive_idle();
    clear();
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
