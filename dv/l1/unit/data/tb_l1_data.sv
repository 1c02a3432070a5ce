// ============================================================================
// tb_l1_data.sv : L1 data array unit testbench
// ============================================================================

module tb_l1_data
  import yws_l1_pkg::*;
;

  localparam longint WATCHDOG = 100000;
  localparam int CACHE_ROWS = 1 << CACHE_ROW_W;
  localparam int SHARED_ROWS = 1 << SHARED_ROW_W;
  localparam int SHARED_BASE = CACHE_ROWS;
  localparam int MISMATCH_PRINTS = 20;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Read in D1, compared in D2
  typedef struct {
    bit         valid;
    l1_dcmd_t   cmd;
    lane_mask_t known;
    lane_data_t data;
    longint     cycle;
  } expect_t;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic       clk;
  logic       rst_n;
  l1_dcmd_t   tag_data_cmd_t2;
  lane_data_t data_resp_lanes_d2;

  yws_l1_data u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .tag_data_cmd_t2   (tag_data_cmd_t2),
      .data_resp_lanes_d2(data_resp_lanes_d2)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Model state
  // ==========================================================================

  word_t      array_word            [NUM_BANKS] [BANK_ROWS];
  bit         array_known           [NUM_BANKS] [BANK_ROWS];
  longint     written_cycle         [NUM_BANKS] [BANK_ROWS];
  longint     read_cycle            [NUM_BANKS] [BANK_ROWS];
  l1_dcmd_t   command_queue         [        $];
  expect_t    pending;
  longint     cycle;
  int         seed;
  int         errors;
  bit         quiet;
  cache_row_t last_cache_row;
  int         last_shared_row;

  // Knobs, in percent per command
  bit         random_enable;
  bit         junk_enable;
  int         read_percent;
  int         write_percent;
  int         fill_percent;
  int         shared_percent;
  int         hot_percent;

  // Counts
  int         commands;
  int         reads_checked;
  int         lanes_checked;
  int         shared_lanes_checked;
  int         words_written;
  int         fills_done;
  int         fill_lines;
  int         fills_beside_access;
  int         fills_beside_same_row;
  int         read_after_write;
  int         write_after_read;
  int         broadcast_reads;
  int         half_switches;
  int         resets_done;

  // ==========================================================================
  // Command helpers
  // ==========================================================================

  function automatic l1_dcmd_t random_bits();
    return l1_dcmd_t'({$bits(l1_dcmd_t) / 32 + 1{$urandom}});
  endfunction

  // Unused fields carry random bits, so that a unit reading them is caught
  function automatic l1_dcmd_t idle_command();
    l1_dcmd_t cmd;
    cmd       = junk_enable ? random_bits() : '0;
    cmd.read  = 1'b0;
    cmd.write = 1'b0;
    cmd.fill  = 1'b0;
    return cmd;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int b = 0; b < NUM_BANKS; b++) data[b] = $urandom;
    return data;
  endfunction

  function automatic lane_mask_t random_mask();
    lane_mask_t mask;
    int         percent;
    case ($urandom_range(
        3
    ))
      0: mask = '1;
      1: begin
        mask = '0;
        mask[$urandom_range(NUM_LANES-1)] = 1'b1;
      end
      default: begin
        percent = $urandom_range(10, 100);
        mask = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) mask[lane] = $urandom_range(99) < percent;
      end
    endcase
    if (mask == '0) mask[$urandom_range(NUM_LANES-1)] = 1'b1;
    return mask;
  endfunction

  function automatic lane_bank_t rotated_banks(int offset);
    lane_bank_t bank;
    for (int lane = 0; lane < NUM_LANES; lane++) bank[lane] = bank_t'((lane + offset) % NUM_BANKS);
    return bank;
  endfunction

  function automatic lane_bank_t random_banks();
    lane_bank_t bank;
    bank_t      pool [4];
    bank_t      one;
    foreach (pool[i]) pool[i] = bank_t'($urandom);
    one = bank_t'($urandom);
    case ($urandom_range(
        4
    ))
      0: bank = rotated_banks($urandom_range(NUM_BANKS - 1));
      1: for (int lane = 0; lane < NUM_LANES; lane++) bank[lane] = one;
      2: for (int lane = 0; lane < NUM_LANES; lane++) bank[lane] = pool[$urandom_range(3)];
      3: for (int lane = 0; lane < NUM_LANES; lane++) bank[lane] = bank_t'(~lane);
      default: for (int lane = 0; lane < NUM_LANES; lane++) bank[lane] = bank_t'($urandom);
    endcase
    return bank;
  endfunction

  function automatic bank_mask_t random_words();
    bank_mask_t words;
    case ($urandom_range(
        4
    ))
      0: words = '1;
      1: words = bank_mask_t'(1) << $urandom_range(NUM_BANKS - 1);
      2: words = sector_banks(sector_mask_t'(1) << $urandom_range(SECTORS - 1));
      default: words = bank_mask_t'($urandom);
    endcase
    if (words == '0) words[$urandom_range(NUM_BANKS-1)] = 1'b1;
    return words;
  endfunction

  // Row choice
  function automatic cache_row_t pick_cache_row();
    int choice = $urandom_range(99);
    if (choice < hot_percent / 2) return last_cache_row;
    if (choice < hot_percent) begin
      case ($urandom_range(
          3
      ))
        0: return '0;
        1: return '1;
        2: return cache_row_t'(CACHE_ROWS / 2);
        default: return cache_row_t'(CACHE_ROWS / 2 - 1);
      endcase
    end
    return cache_row_t'($urandom);
  endfunction

  function automatic shared_row_t pick_shared_row();
    int choice = $urandom_range(99);
    if (choice < hot_percent / 2) return shared_row_t'(last_shared_row);
    if (choice < hot_percent) return ($urandom_range(1) == 0) ? '0 : '1;
    return shared_row_t'($urandom);
  endfunction

  // Lanes of one bank share a row, as a conflict-free pass does
  function automatic lane_row_t rows_by_bank(lane_bank_t bank);
    lane_row_t   row;
    shared_row_t bank_row[NUM_BANKS];
    foreach (bank_row[b]) bank_row[b] = pick_shared_row();
    for (int lane = 0; lane < NUM_LANES; lane++) row[lane] = bank_row[bank[lane]];
    return row;
  endfunction

  function automatic l1_dcmd_t global_read(cache_row_t row, lane_mask_t lanes, lane_bank_t bank);
    l1_dcmd_t cmd = idle_command();
    cmd.read   = 1'b1;
    cmd.shared = 1'b0;
    cmd.lanes  = lanes;
    cmd.row    = row;
    cmd.bank   = bank;
    return cmd;
  endfunction

  function automatic l1_dcmd_t shared_read(lane_mask_t lanes, lane_bank_t bank, lane_row_t row);
    l1_dcmd_t cmd = idle_command();
    cmd.read       = 1'b1;
    cmd.shared     = 1'b1;
    cmd.lanes      = lanes;
    cmd.bank       = bank;
    cmd.shared_row = row;
    return cmd;
  endfunction

  // Lanes of a global store name its words in turn
  function automatic l1_dcmd_t global_write(cache_row_t row, bank_mask_t words, line_data_t data);
    l1_dcmd_t cmd = idle_command();
    int       named                [$];
    for (int b = 0; b < NUM_BANKS; b++) if (words[b]) named.push_back(b);
    cmd.write  = 1'b1;
    cmd.shared = 1'b0;
    cmd.row    = row;
    cmd.words  = words;
    for (int b = 0; b < NUM_BANKS; b++) if (words[b]) cmd.data[b] = data[b];
    cmd.lanes = '1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cmd.bank[lane] = bank_t'(named[lane%named.size()]);
    end
    return cmd;
  endfunction

  function automatic l1_dcmd_t shared_write(lane_mask_t lanes, lane_bank_t bank, lane_row_t row,
                                            line_data_t data);
    l1_dcmd_t   cmd = idle_command();
    bank_mask_t words = lane_banks(lanes, bank);
    cmd.write      = 1'b1;
    cmd.shared     = 1'b1;
    cmd.lanes      = lanes;
    cmd.bank       = bank;
    cmd.shared_row = row;
    cmd.words      = words;
    for (int b = 0; b < NUM_BANKS; b++) if (words[b]) cmd.data[b] = data[b];
    return cmd;
  endfunction

  function automatic l1_dcmd_t with_fill(l1_dcmd_t cmd, cache_row_t row, sector_mask_t sectors,
                                         line_data_t data);
    bank_mask_t banks = sector_banks(sectors);
    cmd.fill         = 1'b1;
    cmd.fill_row     = row;
    cmd.fill_sectors = sectors;
    for (int b = 0; b < NUM_BANKS; b++) if (banks[b]) cmd.fill_data[b] = data[b];
    return cmd;
  endfunction

  function automatic l1_dcmd_t fill_alone(cache_row_t row, sector_mask_t sectors, line_data_t data);
    return with_fill(idle_command(), row, sectors, data);
  endfunction

  // Sectors clear of the access
  function automatic sector_mask_t free_sectors(l1_dcmd_t cmd);
    bank_mask_t used;
    used = (cmd.read || cmd.write) ? lane_banks(cmd.lanes, cmd.bank) : '0;
    if (cmd.write) used |= cmd.words;
    return ~bank_sectors(used);
  endfunction

  // ==========================================================================
  // Command rules
  // ==========================================================================

  // Rules every command from T2 keeps. A broken one is a testbench bug.
  function automatic string command_fault(l1_dcmd_t cmd);
    bank_mask_t lane_bank_mask = lane_banks(cmd.lanes, cmd.bank);
    bank_mask_t fill_banks = cmd.fill ? sector_banks(cmd.fill_sectors) : '0;
    if (cmd.read && cmd.write) return "read and write in one command";
    if (cmd.write && cmd.words == '0) return "write with no word";
    if (cmd.fill && cmd.fill_sectors == '0) return "fill with no sector";
    if ((cmd.read || cmd.write) && (lane_bank_mask & fill_banks) != '0) begin
      return "fill in a bank of the access";
    end
    if (cmd.write && (cmd.words & fill_banks) != '0) return "fill in a bank of the write";
    if (cmd.write && cmd.shared && (cmd.words & ~lane_bank_mask) != '0) begin
      return "shared word with no lane";
    end
    if ((cmd.read || cmd.write) && cmd.shared) begin
      for (int i = 0; i < NUM_LANES; i++) begin
        for (int j = i + 1; j < NUM_LANES; j++) begin
          if (cmd.lanes[i] && cmd.lanes[j] && cmd.bank[i] == cmd.bank[j] &&
              cmd.shared_row[i] != cmd.shared_row[j]) begin
            return "two shared rows in one bank";
          end
        end
      end
    end
    return "";
  endfunction

  function automatic int lane_row(l1_dcmd_t cmd, int lane);
    return cmd.shared ? SHARED_BASE + int'(cmd.shared_row[lane]) : int'(cmd.row);
  endfunction

  // A shared write takes the row of the lanes in each bank
  function automatic int write_row(l1_dcmd_t cmd, int b);
    if (!cmd.shared) return int'(cmd.row);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (cmd.lanes[lane] && cmd.bank[lane] == bank_t'(b)) return lane_row(cmd, lane);
    end
    return -1;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Reads take the array before the command's own writes, which never share
  // a bank with them
  task automatic model_command(l1_dcmd_t cmd);
    string      fault;
    bank_mask_t fill_banks;
    bank_mask_t read_banks;
    int         fill_row;

    fault = command_fault(cmd);
    if (fault != "") $fatal(1, "cycle %0d: testbench command breaks a rule: %s", cycle, fault);
    commands++;

    pending.valid = cmd.read && cmd.lanes != '0;
    pending.cmd   = cmd;
    pending.cycle = cycle;
    pending.known = '0;
    pending.data  = '0;
    if (cmd.read) begin
      read_banks = lane_banks(cmd.lanes, cmd.bank);
      if ($countones(read_banks) == 1 && $countones(cmd.lanes) > 1) broadcast_reads++;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int b;
        int row;
        if (!cmd.lanes[lane]) continue;
        b = int'(cmd.bank[lane]);
        row = lane_row(cmd, lane);
        pending.known[lane] = array_known[b][row];
        pending.data[lane] = array_word[b][row];
        if (written_cycle[b][row] == cycle - 1) read_after_write++;
        read_cycle[b][row] = cycle;
      end
    end

    if (cmd.write) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        int row;
        if (!cmd.words[b]) continue;
        row = write_row(cmd, b);
        if (read_cycle[b][row] == cycle - 1) write_after_read++;
        array_word[b][row]    = cmd.data[b];
        array_known[b][row]   = 1'b1;
        written_cycle[b][row] = cycle;
        words_written++;
        if (cmd.shared) last_shared_row = row - SHARED_BASE;
        else last_cache_row = cmd.row;
      end
    end

    if (cmd.fill) begin
      fill_banks = sector_banks(cmd.fill_sectors);
      fill_row   = int'(cmd.fill_row);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!fill_banks[b]) continue;
        if (read_cycle[b][fill_row] == cycle - 1) write_after_read++;
        array_word[b][fill_row]    = cmd.fill_data[b];
        array_known[b][fill_row]   = 1'b1;
        written_cycle[b][fill_row] = cycle;
      end
      fills_done++;
      if (cmd.fill_sectors == '1) fill_lines++;
      if (cmd.read || cmd.write) begin
        fills_beside_access++;
        if (!cmd.shared && cmd.row == cmd.fill_row) fills_beside_same_row++;
      end
      last_cache_row = cmd.fill_row;
    end
  endtask

  // Lane words in D2
  task automatic check_read();
    l1_dcmd_t cmd;
    string    half;
    if (!pending.valid) return;
    cmd  = pending.cmd;
    half = cmd.shared ? "shared" : "cache";
    reads_checked++;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!cmd.lanes[lane] || !pending.known[lane]) continue;
      lanes_checked++;
      if (cmd.shared) shared_lanes_checked++;
      if (data_resp_lanes_d2[lane] !== pending.data[lane]) begin
        errors++;
        if (errors <= MISMATCH_PRINTS) begin
          $display("MISMATCH seed %0d cycle %0d: lane %0d bank %0d row %0d (%s)", seed,
                   pending.cycle, lane, cmd.bank[lane], lane_row(cmd, lane), half);
          $display("  expected %h, seen %h", pending.data[lane], data_resp_lanes_d2[lane]);
        end
      end
    end
    pending.valid = 1'b0;
  endtask

  function automatic void clear_model();
    foreach (array_known[b, row]) begin
      array_known[b][row]   = 1'b0;
      written_cycle[b][row] = -10;
      read_cycle[b][row]    = -10;
    end
    command_queue.delete();
    pending.valid   = 1'b0;
    last_cache_row  = '0;
    last_shared_row = 0;
  endfunction

  // ==========================================================================
  // Random commands
  // ==========================================================================

  function automatic l1_dcmd_t random_command();
    l1_dcmd_t     cmd;
    int           kind;
    bit           shared;
    lane_mask_t   lanes;
    lane_bank_t   bank;
    sector_mask_t free;
    sector_mask_t sectors;

    kind   = $urandom_range(99);
    shared = $urandom_range(99) < shared_percent;
    lanes  = random_mask();
    bank   = random_banks();
    if (kind < read_percent) begin
      cmd = shared ? shared_read(lanes, bank, rows_by_bank(bank)) :
          global_read(pick_cache_row(), lanes, bank);
    end else if (kind < read_percent + write_percent) begin
      cmd = shared ? shared_write(lanes, bank, rows_by_bank(bank), random_line()) :
          global_write(pick_cache_row(), random_words(), random_line());
    end else begin
      cmd = idle_command();
    end

    if ($urandom_range(99) < fill_percent) begin
      free = free_sectors(cmd);
      if (free != '0) begin
        do sectors = sector_mask_t'($urandom) & free; while (sectors == '0);
        if ($urandom_range(2) == 0) sectors = free;
        cmd = with_fill(cmd, pick_cache_row(), sectors, random_line());
      end
    end
    return cmd;
  endfunction

  // ==========================================================================
  // Clock and drive
  // ==========================================================================

  bit last_half_shared;
  bit last_read_bank_valid;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    if (rst_n) check_read();
    else pending.valid = 1'b0;

    if (!rst_n) begin
      tag_data_cmd_t2 = '0;
    end else begin
      l1_dcmd_t cmd;
      if (command_queue.size() != 0) cmd = command_queue.pop_front();
      else if (random_enable && !quiet) cmd = random_command();
      else cmd = idle_command();
      if (cmd.read) begin
        if (last_read_bank_valid && last_half_shared != cmd.shared) half_switches++;
        last_half_shared     = cmd.shared;
        last_read_bank_valid = 1'b1;
      end else begin
        last_read_bank_valid = 1'b0;
      end
      model_command(cmd);
      tag_data_cmd_t2 = cmd;
    end
  end

  // ==========================================================================
  // Test control
  // ==========================================================================

  task automatic set_knobs(int read, int write, int fill, int shared, int hot);
    read_percent   = read;
    write_percent  = write;
    fill_percent   = fill;
    shared_percent = shared;
    hot_percent    = hot;
  endtask

  task automatic drain(string name);
    int wait_cycles = 0;
    while (command_queue.size() != 0) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 100000) $fatal(1, "%s: queue does not drain", name);
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic send(l1_dcmd_t cmd);
    command_queue.push_back(cmd);
  endtask

  // Read-back of every row
  task automatic sweep(string name);
    int errors_before = errors;
    for (int row = 0; row < CACHE_ROWS; row++) begin
      send(global_read(cache_row_t'(row), '1, rotated_banks(row)));
    end
    for (int row = 0; row < SHARED_ROWS; row++) begin
      lane_row_t rows;
      for (int lane = 0; lane < NUM_LANES; lane++) rows[lane] = shared_row_t'(row);
      send(shared_read('1, rotated_banks(row + 7), rows));
    end
    drain(name);
    $display("%s: %0d mismatches", name, errors - errors_before);
  endtask

  // Internal reset asserted between idle cycles, so that no command meets it
  task automatic apply_reset(int cycles);
    quiet = 1'b1;
    drain("before reset");
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    #2;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    quiet = 1'b0;
    resets_done++;
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // Whole-line fills
  task automatic test_fill_lines();
    for (int row = 0; row < CACHE_ROWS; row++) begin
      send(fill_alone(cache_row_t'(row), '1, random_line()));
      send(global_read(cache_row_t'(row), '1, rotated_banks(row * 3)));
    end
    drain("fill lines");
  endtask

  // Shared rows
  task automatic test_shared_rows();
    for (int row = 0; row < SHARED_ROWS; row++) begin
      lane_row_t rows;
      for (int lane = 0; lane < NUM_LANES; lane++) rows[lane] = shared_row_t'(row);
      send(shared_write('1, rotated_banks(row), rows, random_line()));
      send(shared_read('1, rotated_banks(row + 11), rows));
    end
    drain("shared rows");
  endtask

  // Every bank alone
  task automatic test_banks();
    for (int b = 0; b < NUM_BANKS; b++) begin
      lane_bank_t  one;
      lane_row_t   rows;
      cache_row_t  row = cache_row_t'($urandom);
      shared_row_t srow = shared_row_t'($urandom);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        one[lane]  = bank_t'(b);
        rows[lane] = srow;
      end
      send(global_read(row, '1, one));
      send(shared_read('1, one, rows));
      send(global_write(row, bank_mask_t'(1) << b, random_line()));
      send(global_read(row, '1, rotated_banks(b)));
      send(shared_write('1, one, rows, random_line()));
      send(shared_read('1, rotated_banks(b), rows));
      send(global_read(row, '1, one));
    end
    drain("banks");
  endtask

  // Row boundaries
  task automatic test_row_bounds();
    int rows[6] = '{
        0,
        CACHE_ROWS / 2 - 1,
        CACHE_ROWS / 2,
        CACHE_ROWS - 1,
        SHARED_BASE,
        BANK_ROWS - 1
    };
    for (int pass = 0; pass < 4; pass++) begin
      foreach (rows[i]) begin
        if (rows[i] < SHARED_BASE) begin
          send(global_write(cache_row_t'(rows[i]), '1, random_line()));
        end else begin
          lane_row_t srow;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            srow[lane] = shared_row_t'(rows[i] - SHARED_BASE);
          end
          send(shared_write('1, rotated_banks(pass), srow, random_line()));
        end
      end
      for (int k = 0; k < 12; k++) begin
        int        row = rows[(k*5+pass)%6];
        lane_row_t srow;
        if (row < SHARED_BASE) begin
          send(global_read(cache_row_t'(row), '1, rotated_banks(k)));
        end else begin
          srow = {NUM_LANES{shared_row_t'(row - SHARED_BASE)}};
          send(shared_read('1, rotated_banks(k), srow));
        end
      end
    end

    // Cache row 255 and shared row 0 of one bank, back to back
    for (int b = 0; b < NUM_BANKS; b++) begin
      lane_bank_t one;
      for (int lane = 0; lane < NUM_LANES; lane++) one[lane] = bank_t'(b);
      send(global_write(cache_row_t'(CACHE_ROWS - 1), bank_mask_t'(1) << b, random_line()));
      send(shared_write('1, one, '0, random_line()));
      send(global_read(cache_row_t'(CACHE_ROWS - 1), '1, one));
      send(shared_read('1, one, '0));
      send(global_read(cache_row_t'(0), '1, one));
      send(shared_read('1, one, {NUM_LANES{shared_row_t'(SHARED_ROWS - 1)}}));
    end
    drain("row bounds");
  endtask

  // Word masks
  task automatic test_word_masks();
    cache_row_t row;
    for (int k = 0; k < 8; k++) begin
      row = cache_row_t'($urandom);
      send(global_write(row, '1, random_line()));
      for (int b = 0; b < NUM_BANKS; b++) begin
        send(global_write(row, bank_mask_t'(1) << b, random_line()));
        if (b % 4 == 3) send(global_read(row, '1, rotated_banks(b)));
      end
      for (int s = 0; s < SECTORS; s++) begin
        send(global_write(row, sector_banks(sector_mask_t'(1) << s), random_line()));
        send(global_read(row, '1, rotated_banks(s)));
      end
      send(global_write(row, bank_mask_t'(32'h5555_5555), random_line()));
      send(global_read(row, '1, rotated_banks(k)));
      send(global_write(row, bank_mask_t'(32'haaaa_aaaa), random_line()));
      send(global_read(row, '1, rotated_banks(k + 1)));
      for (int r = 0; r < 16; r++) begin
        send(global_write(row, random_words(), random_line()));
        send(global_read(row, '1, rotated_banks(r)));
      end
    end
    drain("word masks");
  endtask

  // Read and write order
  task automatic test_read_write_order();
    for (int k = 0; k < 64; k++) begin
      cache_row_t row = cache_row_t'($urandom);
      bank_mask_t words = random_words();
      lane_bank_t bank = random_banks();
      lane_row_t  srow = rows_by_bank(bank);
      send(global_write(row, words, random_line()));
      send(global_read(row, '1, rotated_banks(k)));
      send(global_write(row, words, random_line()));
      send(global_write(row, words, random_line()));
      send(global_read(row, '1, rotated_banks(k + 3)));
      send(shared_write('1, bank, srow, random_line()));
      send(shared_read('1, bank, srow));
      send(shared_write('1, bank, srow, random_line()));
      send(shared_read('1, bank, srow));
    end
    drain("read and write order");
  endtask

  // Fills beside accesses
  task automatic test_fill_beside();
    for (int k = 0; k < 64; k++) begin
      cache_row_t   row = cache_row_t'($urandom);
      cache_row_t   other = row + cache_row_t'(1 + $urandom_range(CACHE_ROWS - 2));
      int           split = $urandom_range(1, SECTORS - 1);
      sector_mask_t low = sector_mask_t'((1 << split) - 1);
      sector_mask_t high = ~low;
      lane_bank_t   low_banks;
      bank_mask_t   low_words = sector_banks(low);
      lane_bank_t   bank;
      lane_row_t    srow;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        low_banks[lane] = bank_t'(lane % (split * WORDS_PER_SECTOR));
      end

      send(global_read(row, '1, rotated_banks(k)));
      send(with_fill(global_read(row, '1, low_banks), row, high, random_line()));
      send(global_read(row, '1, rotated_banks(k + 1)));
      send(with_fill(global_write(row, low_words, random_line()), row, high, random_line()));
      send(global_read(row, '1, rotated_banks(k + 2)));
      send(with_fill(global_read(other, '1, low_banks), row, high, random_line()));
      send(with_fill(global_write(other, low_words, random_line()), row, high, random_line()));
      send(global_read(other, '1, rotated_banks(k + 3)));
      send(global_read(row, '1, rotated_banks(k + 4)));

      bank = low_banks;
      srow = rows_by_bank(bank);
      send(with_fill(shared_read('1, bank, srow), row, high, random_line()));
      send(with_fill(shared_write('1, bank, srow, random_line()), row, high, random_line()));
      send(shared_read('1, rotated_banks(k), srow));
      send(fill_alone(row, '1, random_line()));
      send(global_read(row, '1, rotated_banks(k + 5)));
    end
    drain("fill beside an access");
  endtask

  // Passes of an N-way conflict
  task automatic test_shared_passes();
    for (int n = 1; n <= NUM_LANES; n++) begin
      bank_t       b = bank_t'((5 * n) % NUM_BANKS);
      int          order                            [$];
      shared_row_t base = shared_row_t'($urandom);
      for (int lane = 0; lane < NUM_LANES; lane++) order.push_back(lane);
      order.shuffle();
      for (int pass = 0; pass < n; pass++) begin
        lane_mask_t lanes = '0;
        lane_bank_t bank;
        lane_row_t  rows;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          bank[lane] = b;
          rows[lane] = base + shared_row_t'(pass);
          if (order[lane] % n == pass) lanes[lane] = 1'b1;
        end
        send(shared_write(lanes, bank, rows, random_line()));
      end
      for (int pass = 0; pass < n; pass++) begin
        lane_mask_t lanes = '0;
        lane_bank_t bank;
        lane_row_t  rows;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          bank[lane] = b;
          rows[lane] = base + shared_row_t'(pass);
          if (lane % n == pass) lanes[lane] = 1'b1;
        end
        send(shared_read(lanes, bank, rows));
      end
    end

    // Passes over every bank
    for (int k = 0; k < 64; k++) begin
      lane_bank_t bank = random_banks();
      lane_row_t  rows = rows_by_bank(bank);
      lane_mask_t lanes = random_mask();
      send(shared_write(lanes, bank, rows, random_line()));
      send(shared_read(random_mask(), bank, rows));
    end
    drain("shared passes");
  endtask

  // Idle commands
  task automatic test_idle();
    bit junk = junk_enable;
    junk_enable = 1'b1;
    for (int k = 0; k < 500; k++) send(idle_command());
    drain("idle");
    junk_enable = junk;
  endtask

  task automatic test_random(int cycles);
    random_enable = 1'b1;
    repeat (cycles) @(negedge clk);
    random_enable = 1'b0;
    drain("random");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    seed = 1;
    void'($value$plusargs("verilator+seed+%d", seed));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("seed %0d, %0d lanes", seed, NUM_LANES);
    cycle                 = 0;
    errors                = 0;
    quiet                 = 1'b0;
    random_enable         = 1'b0;
    junk_enable           = 1'b1;
    commands              = 0;
    reads_checked         = 0;
    lanes_checked         = 0;
    shared_lanes_checked  = 0;
    words_written         = 0;
    fills_done            = 0;
    fill_lines            = 0;
    fills_beside_access   = 0;
    fills_beside_same_row = 0;
    read_after_write      = 0;
    write_after_read      = 0;
    broadcast_reads       = 0;
    half_switches         = 0;
    resets_done           = 0;
    last_half_shared      = 1'b0;
    last_read_bank_valid  = 1'b0;
    set_knobs(45, 35, 40, 40, 40);
    clear_model();
    rst_n           = 1'b0;
    tag_data_cmd_t2 = '0;
    repeat (4) @(negedge clk);
    #2;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_fill_lines();
    test_shared_rows();
    sweep("sweep after the first writes");
    test_banks();
    test_row_bounds();
    test_word_masks();
    test_read_write_order();
    test_fill_beside();
    test_shared_passes();
    test_idle();
    sweep("sweep after the directed cases");

    // Random traffic
    set_knobs(45, 35, 40, 40, 40);
    test_random(8000);
    set_knobs(70, 20, 70, 20, 70);
    test_random(6000);
    set_knobs(30, 60, 20, 70, 20);
    test_random(6000);
    sweep("sweep after random traffic");

    // RAM words are not reset, so they must survive a reset in mid-traffic
    set_knobs(45, 35, 40, 40, 40);
    random_enable = 1'b1;
    repeat (500) @(negedge clk);
    apply_reset(3);
    repeat (1500) @(negedge clk);
    random_enable = 1'b0;
    drain("after reset");
    sweep("sweep after reset");

    $display("%0d commands, %0d reads, %0d lanes compared (%0d shared), %0d words written",
             commands, reads_checked, lanes_checked, shared_lanes_checked, words_written);
    $display("%0d fills (%0d whole lines, %0d beside an access, %0d in the access's row)",
             fills_done, fill_lines, fills_beside_access, fills_beside_same_row);
    $display("%0d reads after a write, %0d writes after a read", read_after_write,
             write_after_read);
    $display("%0d broadcast reads, %0d switches between halves", broadcast_reads, half_switches);
    if (read_after_write < 1000 || write_after_read < 1000 || fills_beside_same_row < 50 ||
        fill_lines < CACHE_ROWS || broadcast_reads < 100 || half_switches < 1000 ||
        shared_lanes_checked < 10000 || resets_done != 1) begin
      $fatal(1, "a case was reached too rarely");
    end
`ifdef YWS_ASAP7
    $display("ASAP7 build on the macro model");
`else
    $display("behavioural build");
`endif
    if (errors != 0) $fatal(1, "%0d lane mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
