// ============================================================================
// tb_l1_csr.sv : L1 control register testbench
// ============================================================================

module tb_l1_csr
  import yws_l1_pkg::*;
#(
    parameter int SEED = 7
);

  localparam int TRAFFIC_CYCLES = 3000;
  localparam int IDLE_CYCLES = 6;

  // Register map, typed in from the specification
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_ERROR_INFO = 12'h010;
  localparam logic [11:0] ADDR_ERROR_ADDR = 12'h014;
  localparam logic [11:0] ADDR_CYCLES = 12'h040;
  localparam logic [11:0] READ_ONLY[4] = '{ADDR_ID, ADDR_ERROR_INFO, ADDR_ERROR_ADDR, ADDR_CYCLES};

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                  clk;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic           [11:0] paddr;
  logic           [31:0] pwdata;
  logic           [31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  l1_req_events_t        req_events;
  l1_co_events_t         co_events;
  l1_tag_events_t        tag_events;
  l1_mem_events_t        mem_events;
  logic                  req_error_valid;
  l1_error_t             req_error;
  logic                  tag_error_valid;
  l1_error_t             tag_error;
  logic                  mem_error_valid;
  l1_error_t             mem_error;

  yws_l1_csr u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_l1_psel_x         (psel),
      .apb_l1_penable_x      (penable),
      .apb_l1_pwrite_x       (pwrite),
      .apb_l1_paddr_x        (paddr),
      .apb_l1_pwdata_x       (pwdata),
      .l1_apb_prdata_x       (prdata),
      .l1_apb_pready_x       (pready),
      .l1_apb_pslverr_x      (pslverr),
      .l1_irq_error_x        (irq),
      .req_csr_events_a      (req_events),
      .co_csr_events_c       (co_events),
      .tag_csr_events_t2     (tag_events),
      .mem_csr_events_m      (mem_events),
      .req_csr_error_valid_a (req_error_valid),
      .req_csr_error_a       (req_error),
      .tag_csr_error_valid_t2(tag_error_valid),
      .tag_csr_error_t2      (tag_error),
      .mem_csr_error_valid_m (mem_error_valid),
      .mem_csr_error_m       (mem_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Expected register contents, by word address
  // ==========================================================================

  longint unsigned expected          [logic [11:0]];
  bit              log_valid;
  l1_error_t       log_record;
  longint          cycle;
  longint          count_clear_cycle;
  int              failures;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  // Counted registers, in the order of the map
  function automatic void map_counters();
    expected.delete();
    for (int c = 0; c < ERROR_CAUSES; c++) expected[12'h020+12'(4*c)] = 0;
    for (int o = 0; o < 6; o++) expected[12'h044+12'(4*o)] = 0;
    for (int offset = 'h060; offset <= 'h084; offset += 4) expected[12'(offset)] = 0;
    for (int c = 0; c < REJECT_CAUSES; c++) expected[12'h0A0+12'(4*c)] = 0;
  endfunction

  function automatic void clear_counters();
    foreach (expected[address]) expected[address] = 0;
  endfunction

  function automatic int popcount4(logic [3:0] bits);
    return int'(bits[0]) + int'(bits[1]) + int'(bits[2]) + int'(bits[3]);
  endfunction

  function automatic void count_events();
    if (req_events.request && (req_events.op <= OP_FENCE)) begin
      expected[12'h044+12'(4*int'(req_events.op))]++;
    end
    if (co_events.access) expected[12'h060]++;
    if (co_events.replay) expected[12'h064]++;
    expected[12'h068] += 64'(popcount4(tag_events.hit));
    expected[12'h06C] += 64'(popcount4(tag_events.miss));
    if (tag_events.merge) expected[12'h070]++;
    if (tag_events.fill) expected[12'h074]++;
    if (mem_events.read) expected[12'h078]++;
    if (mem_events.write) expected[12'h07C]++;
    if (co_events.conflict_pass) expected[12'h080]++;
    if (co_events.fence_wait) expected[12'h084]++;
    if (tag_events.reject) expected[12'h0A0+12'(4*int'(tag_events.reject_cause))]++;
  endfunction

  function automatic void count_errors();
    l1_error_t first;
    bit        any;
    any = 1'b0;
    if (mem_error_valid) begin
      expected[12'h020+12'(4*int'(mem_error.cause))]++;
      first = mem_error;
      any   = 1'b1;
    end
    if (tag_error_valid) begin
      expected[12'h020+12'(4*int'(tag_error.cause))]++;
      first = tag_error;
      any   = 1'b1;
    end
    if (req_error_valid) begin
      expected[12'h020+12'(4*int'(req_error.cause))]++;
      first = req_error;
      any   = 1'b1;
    end
    if (any && !log_valid) begin
      log_valid  = 1'b1;
      log_record = first;
    end
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================

  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
  endtask

  // Returns the cycle of the access phase
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error,
                            output longint access_cycle);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = write;
    paddr  = address;
    pwdata = data;
    @(negedge clk);
    penable      = 1'b1;
    access_cycle = cycle;
    @(posedge clk);
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    apb_idle();
  endtask

  task automatic check_read(logic [11:0] address, logic [31:0] value, logic error_expected = 1'b0);
    logic   [31:0] data;
    logic          error;
    longint        access_cycle;
    apb_access(1'b0, address, '0, data, error, access_cycle);
    if (data !== value || error !== error_expected) begin
      fail($sformatf(
           "read %03h returned %08h, error %b, expected %08h, error %b",
           address,
           data,
           error,
           value,
           error_expected
           ));
    end
  endtask

  task automatic write_ctrl(logic [31:0] value);
    logic   [31:0] data;
    logic          error;
    longint        access_cycle;
    apb_access(1'b1, ADDR_CTRL, value, data, error, access_cycle);
    if (error) fail("CTRL write refused");
    if (value[0]) begin
      count_clear_cycle = access_cycle;
      clear_counters();
    end
    if (value[1]) log_valid = 1'b0;
  endtask

  // ==========================================================================
  // Event and error sources
  // ==========================================================================

  bit errors_on;

  function automatic l1_error_t random_error(int cause_low, int cause_high);
    l1_error_t record;
    record.cause   = error_cause_e'($urandom_range(cause_high, cause_low));
    record.warp    = warp_t'($urandom_range(NUM_WARPS - 1));
    record.tag     = tag_t'($urandom);
    record.lane    = lane_t'($urandom);
    record.address = $urandom;
    return record;
  endfunction

  task automatic drive_quiet();
    req_events      = '0;
    co_events       = '0;
    tag_events      = '0;
    mem_events      = '0;
    req_error_valid = 1'b0;
    tag_error_valid = 1'b0;
    mem_error_valid = 1'b0;
  endtask

  // Inputs change at the falling edge and are counted by the model there
  task automatic drive_random();
    req_events.request      = ($urandom_range(3) != 0);
    req_events.op           = op_e'($urandom_range(7));
    co_events               = l1_co_events_t'($urandom);
    tag_events.hit          = sector_mask_t'($urandom);
    tag_events.miss         = sector_mask_t'($urandom);
    tag_events.merge        = 1'($urandom);
    tag_events.reject       = 1'($urandom);
    tag_events.reject_cause = reject_cause_e'($urandom_range(REJECT_CAUSES - 1));
    tag_events.fill         = 1'($urandom);
    mem_events              = l1_mem_events_t'($urandom);
    req_error_valid         = errors_on && ($urandom_range(15) == 0);
    req_error               = random_error(0, 2);
    tag_error_valid         = errors_on && ($urandom_range(15) == 0);
    tag_error               = random_error(3, 4);
    mem_error_valid         = errors_on && ($urandom_range(15) == 0);
    mem_error               = random_error(5, 6);
    count_events();
    count_errors();
  endtask

  task automatic run_traffic(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive_random();
    end
    @(negedge clk);
    drive_quiet();
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_all();
    logic   [31:0] data;
    logic          error;
    longint        access_cycle;
    logic   [31:0] info;

    repeat (IDLE_CYCLES) @(negedge clk);
    foreach (expected[address]) check_read(address, 32'(expected[address]));

    info = '0;
    if (log_valid) begin
      info[31]    = 1'b1;
      info[30:28] = log_record.cause;
      info[23:16] = 8'(log_record.tag);
      info[13:8]  = log_record.warp;
      info[4:0]   = 5'(log_record.lane);
    end
    check_read(ADDR_ERROR_INFO, info);
    check_read(ADDR_ERROR_ADDR, log_valid ? log_record.address : '0);
    if (irq !== log_valid) fail("interrupt differs from the log");

    apb_access(1'b0, ADDR_CYCLES, '0, data, error, access_cycle);
    if (data !== 32'(access_cycle - count_clear_cycle)) begin
      fail($sformatf("CYCLES read %0d, expected %0d", data, access_cycle - count_clear_cycle));
    end
  endtask

  // Every word address and some unaligned ones, for read and write
  task automatic check_decode();
    logic   [31:0] data;
    logic          error;
    longint        access_cycle;
    bit            mapped;
    for (int offset = 0; offset < 4096; offset += 4) begin
      mapped = expected.exists(12'(offset)) || (12'(offset) == ADDR_ID) ||
          (12'(offset) == ADDR_CTRL) || (12'(offset) == ADDR_ERROR_INFO) ||
          (12'(offset) == ADDR_ERROR_ADDR) || (12'(offset) == ADDR_CYCLES);
      if (!mapped) check_read(12'(offset), '0, 1'b1);
    end
    check_read(12'h001, '0, 1'b1);
    check_read(12'h042, '0, 1'b1);
    check_read(ADDR_ID, 32'h594C_3100 | 32'(NUM_LANES));
    check_read(ADDR_CTRL, '0);

    // Writes to read-only registers are refused and have no effect
    foreach (expected[address]) begin
      apb_access(1'b1, address, 32'hFFFF_FFFF, data, error, access_cycle);
      if (!error) fail($sformatf("write to read-only %03h accepted", address));
    end
    foreach (READ_ONLY[index]) begin
      apb_access(1'b1, READ_ONLY[index], 32'hFFFF_FFFF, data, error, access_cycle);
      if (!error) fail($sformatf("write to read-only %03h accepted", READ_ONLY[index]));
    end
    apb_access(1'b1, 12'h0C0, 32'hFFFF_FFFF, data, error, access_cycle);
    if (!error) fail("write to an unmapped address accepted");
  endtask

  // A clear meets events and errors around its own cycle. Events that
  // reach the counters in the clear's cycle are counted after it.
  task automatic check_clear_collision();
    logic   [31:0] data;
    logic          error;
    longint        access_cycle;
    fork
      apb_access(1'b1, ADDR_CTRL, 32'h3, data, error, access_cycle);
      begin
        // Setup phase: an error now is logged before the clear and lost
        @(negedge clk);
        req_error_valid = 1'b1;
        req_error       = random_error(0, 0);
        // Access phase: a fill error, a memory read and a miss in the clear's cycle
        @(negedge clk);
        req_error_valid = 1'b0;
        tag_error_valid = 1'b1;
        tag_error       = random_error(3, 3);
        mem_events.read = 1'b1;
        tag_events.miss = 4'b0111;
        @(negedge clk);
        drive_quiet();
      end
    join
    count_clear_cycle = access_cycle;
    clear_counters();
    expected[12'h020+12'(4*int'(ERROR_FILL))] = 1;
    expected[12'h078] = 1;
    expected[12'h06C] = 3;
    log_valid = 1'b1;
    log_record = tag_error;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (pready !== 1'b0 || irq !== 1'b0) fail("PREADY or interrupt high in reset");
    rst_n = 1'b1;
    count_clear_cycle = cycle;
    clear_counters();
    log_valid = 1'b0;
  endtask

  initial begin
    void'($urandom(SEED));
    failures  = 0;
    cycle     = 0;
    errors_on = 1'b0;
    apb_idle();
    drive_quiet();
    map_counters();
    rst_n = 1'b1;
    #1;
    reset_block();

    // First access straight after reset
    check_read(ADDR_ID, 32'h594C_3100 | 32'(NUM_LANES));
    check_all();
    check_decode();
    check_all();

    // Counters under traffic, then the log
    run_traffic(TRAFFIC_CYCLES);
    check_all();
    errors_on = 1'b1;
    run_traffic(TRAFFIC_CYCLES);
    check_all();

    // Clears, alone and against arriving events
    write_ctrl(32'h2);
    check_all();
    run_traffic(200);
    check_all();
    write_ctrl(32'h1);
    check_all();
    check_clear_collision();
    check_all();

    // Reset in mid-traffic, with the inputs still busy
    run_traffic(500);
    drive_random();
    reset_block();
    drive_quiet();
    check_all();

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failures", failures);
    end
    $finish;
  end

endmodule
