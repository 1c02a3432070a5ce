// ============================================================================
// tb_l1_model.sv : self-test of the L1 reference model
// ============================================================================

module tb_l1_model;

  import yws_l1_pkg::*;
  import yws_l1_model_pkg::*;

  localparam addr_t LINE_A = 32'h0001_0000;
  localparam addr_t LINE_B = 32'h0001_0080;
  localparam addr_t LINE_C = 32'h0002_0000;

  yws_l1_model model;
  int          failures = 0;

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic word_t pattern(addr_t address);
    return address ^ 32'h5A5A_0000;
  endfunction

  function automatic l1_req_t make_req(int warp, int tag, logic [OPCODE_W-1:0] opcode,
                                       lane_mask_t mask, addr_t base, int stride);
    l1_req_t req;
    req        = '0;
    req.warp   = warp_t'(warp);
    req.tag    = tag_t'(tag);
    req.dst    = dst_t'(tag) + 8'h40;
    req.opcode = opcode;
    req.mask   = mask;
    req.imm    = 32'd0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      req.addr[lane] = base + addr_t'(lane * stride);
      req.data[lane] = 32'hD000_0000 + lane;
    end
    return req;
  endfunction

  function automatic l1_accept_t make_accept(l1_req_t req, lane_mask_t reject);
    l1_accept_t acc;
    acc.warp   = req.warp;
    acc.tag    = req.tag;
    acc.reject = reject;
    return acc;
  endfunction

  // Writeback of the given lanes with the values the model should expect
  function automatic l1_wb_t make_wb(l1_req_t req, lane_mask_t lanes, word_t values[NUM_LANES]);
    l1_wb_t wb;
    wb      = '0;
    wb.warp = req.warp;
    wb.tag  = req.tag;
    wb.dst  = req.dst;
    wb.mask = lanes;
    for (int lane = 0; lane < NUM_LANES; lane++) wb.data[lane] = values[lane];
    return wb;
  endfunction

  function automatic l1_mem_req_t make_read(addr_t line_address, sector_mask_t sectors, int id);
    l1_mem_req_t req;
    req         = '0;
    req.write   = 1'b0;
    req.line    = line_address[ADDR_W-1:OFFSET_W];
    req.sectors = sectors;
    req.id      = entry_t'(id);
    return req;
  endfunction

  function automatic void preload_line(addr_t line_address);
    addr_t address;
    for (int word = 0; word < NUM_BANKS; word++) begin
      address = line_address + addr_t'(word * 4);
      model.mem_preload(address, pattern(address));
    end
  endfunction

  function automatic void expect_errors(string name, int count);
    if (model.errors() != count) begin
      $display("%%Error: self-test %s: model reports %0d errors, expected %0d", name,
               model.errors(), count);
      failures++;
    end else begin
      $display("self-test %s: %0d errors as expected", name, count);
    end
  endfunction

  // ==========================================================================
  // Correct sequences
  // ==========================================================================

  function automatic void clean_sequence();
    l1_req_t     load;
    l1_req_t     store;
    l1_req_t     resend;
    l1_req_t     shared;
    l1_req_t     fence;
    l1_mem_req_t write;
    word_t       values [NUM_LANES];

    model = new();
    preload_line(LINE_A);
    preload_line(LINE_B);
    preload_line(LINE_C);
    model.set_window(6'd5, 4, 2);

    // Coalesced load, read and writeback
    load = make_req(1, 0, OPCODE_LD, '1, LINE_A, 4);
    model.request(load, 10);
    model.mem_request(make_read(LINE_A, 4'hF, 3), 12);
    model.accept(make_accept(load, '0), 16);
    foreach (values[lane]) values[lane] = pattern(LINE_A + addr_t'(lane * 4));
    model.writeback(make_wb(load, 32'h0000_FFFF, values), 120);
    model.writeback(make_wb(load, 32'hFFFF_0000, values), 121);

    // Store with lanes 3 and 7 on one word: lane 7 wins, written before its accept
    store         = make_req(2, 1, OPCODE_ST, 32'h0000_00FF, LINE_B, 4);
    store.addr[7] = store.addr[3];
    model.request(store, 20);
    write       = '0;
    write.write = 1'b1;
    write.line  = LINE_B[ADDR_W-1:OFFSET_W];
    write.words = 32'h0000_007F;
    for (int word = 0; word < 7; word++) write.data[word] = 32'hD000_0000 + word;
    write.data[3] = 32'hD000_0007;
    model.mem_request(write, 25);
    model.accept(make_accept(store, '0), 27);
    model.ack(1'b0, 60);

    // Load of the stored line, partly rejected, then resent
    load = make_req(2, 2, OPCODE_LD, 32'h0000_00FF, LINE_B, 4);
    model.request(load, 30);
    model.accept(make_accept(load, 32'h0000_00C0), 36);
    foreach (values[lane]) values[lane] = pattern(LINE_B + addr_t'(lane * 4));
    for (int word = 0; word < 7; word++) values[word] = 32'hD000_0000 + word;
    values[3] = 32'hD000_0007;
    model.writeback(make_wb(load, 32'h0000_003F, values), 38);
    resend      = load;
    resend.mask = 32'h0000_00C0;
    model.request(resend, 40);

    // The resend's writeback arrives in the cycle of its accept, before it
    model.writeback(make_wb(resend, 32'h0000_00C0, values), 46);
    model.accept(make_accept(resend, '0), 46);

    // Misaligned lane writes back zero
    load         = make_req(3, 0, OPCODE_LD, 32'h0000_0003, LINE_C, 4);
    load.addr[1] = LINE_C + 32'd5;
    model.request(load, 50);
    model.accept(make_accept(load, '0), 56);
    values[0] = pattern(LINE_C);
    values[1] = '0;
    model.writeback(make_wb(load, 32'h0000_0003, values), 58);

    // Shared store and load in a window of two units, one lane outside
    shared = make_req(5, 1, OPCODE_ST_SHARED, 32'h0000_000F, 32'd0, 64);
    model.request(shared, 60);
    model.accept(make_accept(shared, '0), 66);
    shared     = make_req(5, 2, OPCODE_LD_SHARED, 32'h0000_001F, 32'd0, 64);
    shared.imm = 32'd0;
    model.request(shared, 70);
    model.accept(make_accept(shared, '0), 76);
    for (int lane = 0; lane < 4; lane++) values[lane] = 32'hD000_0000 + lane;
    values[4] = '0;
    model.writeback(make_wb(shared, 32'h0000_001F, values), 78);

    // FENCE after every write is acknowledged
    fence = make_req(4, 0, OPCODE_FENCE, '1, 32'd0, 0);
    model.request(fence, 80);
    model.accept(make_accept(fence, '0), 90);

    // Undefined opcode: accepted, no effect
    load = make_req(4, 1, 6'd9, '1, LINE_A, 4);
    model.request(load, 91);
    model.accept(make_accept(load, '0), 97);

    model.check_end();
    expect_errors("clean", 0);
    if (model.lanes_checked != 32 + 8 + 2 + 5) begin
      $display("%%Error: self-test clean: %0d lanes checked, expected 47", model.lanes_checked);
      failures++;
    end
    if (model.expected_error_count[ERROR_MISALIGNED] != 1 ||
        model.expected_error_count[ERROR_WINDOW] != 1 ||
        model.expected_error_count[ERROR_OPCODE] != 1) begin
      $display("%%Error: self-test clean: error events predicted wrongly");
      failures++;
    end
  endfunction

  // A preload during traffic allows the old value until a FENCE sent after it
  function automatic void preload_sequence();
    l1_req_t load;
    l1_req_t fence;
    word_t   values[NUM_LANES];

    model                 = new();
    model.faults_expected = 1;
    model.mem_preload(LINE_A, 32'h1111_1111);
    load = make_req(1, 0, OPCODE_LD, 32'h1, LINE_A, 4);
    model.request(load, 10);
    model.accept(make_accept(load, '0), 16);
    values[0] = 32'h1111_1111;
    model.writeback(make_wb(load, 32'h1, values), 18);

    model.mem_preload(LINE_A, 32'h2222_2222);
    load = make_req(1, 1, OPCODE_LD, 32'h1, LINE_A, 4);
    model.request(load, 20);
    model.accept(make_accept(load, '0), 26);
    values[0] = 32'h1111_1111;
    model.writeback(make_wb(load, 32'h1, values), 28);

    fence = make_req(1, 2, OPCODE_FENCE, '0, 32'd0, 0);
    model.request(fence, 30);
    model.accept(make_accept(fence, '0), 36);
    load = make_req(1, 3, OPCODE_LD, 32'h1, LINE_A, 4);
    model.request(load, 40);
    model.accept(make_accept(load, '0), 46);
    values[0] = 32'h1111_1111;
    model.writeback(make_wb(load, 32'h1, values), 48);
    model.check_end();
    expect_errors("preload then FENCE", 1);
  endfunction

  // A word first read during traffic learns its value from the memory
  function automatic void learn_sequence();
    l1_req_t load;
    word_t   values[NUM_LANES];

    model                 = new();
    model.faults_expected = 1;
    load                  = make_req(1, 0, OPCODE_LD, 32'h3, LINE_C, 4);
    model.request(load, 10);
    model.accept(make_accept(load, '0), 16);
    model.mem_preload(LINE_C, 32'h3333_3333);
    model.mem_preload(LINE_C + 32'd4, 32'h4444_4444);
    values[0] = 32'h3333_3333;
    values[1] = 32'h5555_5555;
    model.writeback(make_wb(load, 32'h3, values), 30);
    model.check_end();
    expect_errors("learned value", 1);
    if (model.lanes_unknown != 0) begin
      $display("%%Error: self-test learned value: %0d lanes of any value", model.lanes_unknown);
      failures++;
    end
  endfunction

  // A store cut short by reset leaves its words free
  function automatic void reset_sequence();
    l1_req_t store;
    l1_req_t load;
    word_t   values[NUM_LANES];

    model                 = new();
    model.faults_expected = 1;
    preload_line(LINE_A);
    store = make_req(1, 0, OPCODE_ST, 32'h1, LINE_A, 4);
    model.request(store, 10);
    model.reset();
    load = make_req(1, 1, OPCODE_LD, 32'h3, LINE_A, 4);
    model.request(load, 40);
    model.accept(make_accept(load, '0), 46);
    values[0] = 32'hD000_0000;
    values[1] = 32'h0BAD_0BAD;
    model.writeback(make_wb(load, 32'h3, values), 48);
    model.check_end();
    expect_errors("reset", 1);
  endfunction

  // ==========================================================================
  // Faults the model must catch
  // ==========================================================================

  function automatic void fault_sequences();
    l1_req_t     load;
    l1_req_t     other;
    l1_req_t     store;
    l1_req_t     fence;
    l1_mem_req_t write;
    l1_wb_t      wb;
    word_t       values[NUM_LANES];

    foreach (values[lane]) values[lane] = pattern(LINE_A + addr_t'(lane * 4));

    // Wrong value
    model                 = new();
    model.faults_expected = 1;
    preload_line(LINE_A);
    load = make_req(1, 0, OPCODE_LD, 32'h3, LINE_A, 4);
    model.request(load, 10);
    model.accept(make_accept(load, '0), 16);
    wb         = make_wb(load, 32'h3, values);
    wb.data[1] = 32'hDEAD_BEEF;
    model.writeback(wb, 18);
    model.check_end();
    expect_errors("wrong value", 1);

    // Wrong destination, then the same lane again
    model                 = new();
    model.faults_expected = 1;
    preload_line(LINE_A);
    load = make_req(1, 0, OPCODE_LD, 32'h1, LINE_A, 4);
    model.request(load, 10);
    model.accept(make_accept(load, '0), 16);
    wb     = make_wb(load, 32'h1, values);
    wb.dst = 8'h07;
    model.writeback(wb, 18);
    model.writeback(make_wb(load, 32'h1, values), 19);
    model.check_end();
    expect_errors("wrong dst and duplicate", 2);

    // Writeback before the accept, and a lane never written back
    model                 = new();
    model.faults_expected = 1;
    preload_line(LINE_A);
    load = make_req(1, 0, OPCODE_LD, 32'h3, LINE_A, 4);
    model.request(load, 10);
    model.writeback(make_wb(load, 32'h1, values), 14);
    model.accept(make_accept(load, '0), 16);
    model.check_end();
    expect_errors("early writeback and lost lane", 2);

    // Accepts out of request order
    model                 = new();
    model.faults_expected = 1;
    load                  = make_req(1, 0, OPCODE_ST, '0, LINE_A, 4);
    other                 = make_req(2, 0, OPCODE_ST, '0, LINE_A, 4);
    model.request(load, 10);
    model.request(other, 11);
    model.accept(make_accept(other, '0), 17);
    model.accept(make_accept(load, '0), 18);
    model.check_end();
    expect_errors("accept order", 2);

    // Accept sooner than the pipeline allows
    model                 = new();
    model.faults_expected = 1;
    store                 = make_req(1, 0, OPCODE_ST, '0, LINE_A, 4);
    model.request(store, 10);
    model.accept(make_accept(store, '0), 12);
    model.check_end();
    expect_errors("early accept", 1);

    // Rejects beyond what may be rejected: a store lane, a lane outside the mask
    model                 = new();
    model.faults_expected = 1;
    store                 = make_req(1, 0, OPCODE_ST, '0, LINE_A, 4);
    load                  = make_req(1, 1, OPCODE_LD, 32'h1, LINE_A, 4);
    model.request(store, 10);
    model.request(load, 11);
    model.accept(make_accept(store, 32'h1), 17);
    model.accept(make_accept(load, 32'h3), 18);
    model.check_end();
    expect_errors("reject masks", 2);

    // Write data, word mask, a write no store explains, a write never sent
    model                 = new();
    model.faults_expected = 1;
    store                 = make_req(1, 0, OPCODE_ST, 32'h3, LINE_A, 4);
    model.request(store, 10);
    other = make_req(1, 1, OPCODE_ST, 32'h1, LINE_B, 4);
    model.request(other, 11);
    write         = '0;
    write.write   = 1'b1;
    write.line    = LINE_A[ADDR_W-1:OFFSET_W];
    write.words   = 32'h1;
    write.data[0] = 32'hD000_0001;
    model.mem_request(write, 14);
    write.line = LINE_C[ADDR_W-1:OFFSET_W];
    model.mem_request(write, 15);
    model.accept(make_accept(store, '0), 16);
    model.accept(make_accept(other, '0), 17);
    model.check_end();
    expect_errors("writes", 4);

    // FENCE accepted before its store's acknowledgement
    model                 = new();
    model.faults_expected = 1;
    store                 = make_req(1, 0, OPCODE_ST, 32'h1, LINE_A, 4);
    fence                 = make_req(1, 1, OPCODE_FENCE, '0, 32'd0, 0);
    model.request(store, 10);
    model.request(fence, 11);
    write         = '0;
    write.write   = 1'b1;
    write.line    = LINE_A[ADDR_W-1:OFFSET_W];
    write.words   = 32'h1;
    write.data[0] = 32'hD000_0000;
    model.mem_request(write, 14);
    model.accept(make_accept(store, '0), 16);
    model.accept(make_accept(fence, '0), 17);
    model.ack(1'b0, 30);
    model.check_end();
    expect_errors("FENCE before acknowledgement", 1);

    // Read of a line that no load needs
    model                 = new();
    model.faults_expected = 1;
    preload_line(LINE_A);
    load = make_req(1, 0, OPCODE_LD, 32'h1, LINE_A, 4);
    model.request(load, 10);
    model.mem_request(make_read(LINE_B, 4'h1, 0), 13);
    model.mem_request(make_read(LINE_A, 4'h2, 1), 14);
    model.accept(make_accept(load, '0), 16);
    model.writeback(make_wb(load, 32'h1, values), 18);
    model.check_end();
    expect_errors("reads", 2);

    // Load after a store in accept order returning the old value
    model                 = new();
    model.faults_expected = 1;
    preload_line(LINE_A);
    store = make_req(1, 0, OPCODE_ST, 32'h1, LINE_A, 4);
    load  = make_req(2, 0, OPCODE_LD, 32'h1, LINE_A, 4);
    model.request(store, 10);
    model.request(load, 11);
    write         = '0;
    write.write   = 1'b1;
    write.line    = LINE_A[ADDR_W-1:OFFSET_W];
    write.words   = 32'h1;
    write.data[0] = 32'hD000_0000;
    model.mem_request(write, 14);
    model.accept(make_accept(store, '0), 16);
    model.accept(make_accept(load, '0), 17);
    model.writeback(make_wb(load, 32'h1, values), 18);
    model.check_end();
    expect_errors("stale load", 1);
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    clean_sequence();
    preload_sequence();
    learn_sequence();
    reset_sequence();
    fault_sequences();
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d self-test failures", failures);
    $finish;
  end

endmodule
