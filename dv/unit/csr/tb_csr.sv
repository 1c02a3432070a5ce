// ============================================================================
// tb_csr.sv : control register unit testbench
// ============================================================================

module tb_csr
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int NUM_CU    = 8,
    parameter int SEED      = 11
);

  localparam longint WATCHDOG = 200000;

  // Register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_FAULT_COUNT = 12'h010;
  localparam logic [11:0] ADDR_FAULT_INFO = 12'h014;
  localparam logic [11:0] ADDR_FAULT_PC = 12'h018;
  localparam logic [11:0] ADDR_PERR_INFO = 12'h01C;
  localparam logic [11:0] ADDR_COUNTER_BASE = 12'h040;
  localparam logic [11:0] ADDR_COLLECT_SUM = 12'h04C;
  localparam int NUM_COUNTERS = 9;

  localparam logic [31:0] CTRL_COUNT_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_COUNT_CLEAR = 32'h2;
  localparam logic [31:0] CTRL_FAULT_CLEAR = 32'h4;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  logic                         apb_ws_psel_x;
  logic                         apb_ws_penable_x;
  logic                         apb_ws_pwrite_x;
  logic    [         11:0]      apb_ws_paddr_x;
  logic    [         31:0]      apb_ws_pwdata_x;
  logic    [         31:0]      ws_apb_prdata_x;
  logic                         ws_apb_pready_x;
  logic                         ws_apb_pslverr_x;
  logic    [NUM_SCHED-1:0]      sch_cr_issue_i;
  logic    [          4:0]      oc_cr_collecting_x;
  logic    [          4:0]      oc_cr_collected_x;
  logic    [          4:0]      oc_cr_conflict_x;
  logic    [NUM_SCHED-1:0]      oc_cr_replay_x;
  logic    [NUM_SCHED-1:0][4:0] oc_cr_held_x;
  logic                         wc_cr_fault_valid_x;
  retire_t                      wc_cr_fault_x;
  logic                         oc_cr_perr_valid_x;
  perr_e                        oc_cr_perr_x;
  logic                         wb_cr_perr_valid_x;

  yws_csr #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .NUM_CU   (NUM_CU)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_ws_psel_x      (apb_ws_psel_x),
      .apb_ws_penable_x   (apb_ws_penable_x),
      .apb_ws_pwrite_x    (apb_ws_pwrite_x),
      .apb_ws_paddr_x     (apb_ws_paddr_x),
      .apb_ws_pwdata_x    (apb_ws_pwdata_x),
      .ws_apb_prdata_x    (ws_apb_prdata_x),
      .ws_apb_pready_x    (ws_apb_pready_x),
      .ws_apb_pslverr_x   (ws_apb_pslverr_x),
      .sch_cr_issue_i     (sch_cr_issue_i),
      .oc_cr_collecting_x (oc_cr_collecting_x),
      .oc_cr_collected_x  (oc_cr_collected_x),
      .oc_cr_conflict_x   (oc_cr_conflict_x),
      .oc_cr_replay_x     (oc_cr_replay_x),
      .oc_cr_held_x       (oc_cr_held_x),
      .wc_cr_fault_valid_x(wc_cr_fault_valid_x),
      .wc_cr_fault_x      (wc_cr_fault_x),
      .oc_cr_perr_valid_x (oc_cr_perr_valid_x),
      .oc_cr_perr_x       (oc_cr_perr_x),
      .wb_cr_perr_valid_x (wb_cr_perr_valid_x)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Counters show an event two cycles after it
  logic          model_enable;
  logic   [31:0] model_counter     [NUM_COUNTERS];
  logic   [31:0] model_stage       [NUM_COUNTERS];
  logic   [31:0] model_fault_count;
  logic   [31:0] model_fault_info;
  logic   [31:0] model_fault_pc;
  logic   [15:0] model_perr_count;
  logic   [ 1:0] model_perr_kind;
  logic          model_perr_valid;

  // Protocol error reports and the fault clear act one cycle later
  logic          stage_perr_oc;
  logic   [ 1:0] stage_perr_kind;
  logic          stage_perr_wb;
  logic          stage_perr_clear;
  longint        last_expected;

  // Stimulus knobs
  bit            events_enable;
  int            fault_percent;
  int            perr_percent;
  longint        cycle;

  function automatic logic [31:0] id_value();
    return 32'h5957_5300 | 32'(NUM_SCHED);
  endfunction

  function automatic logic [31:0] config_value();
    return {8'(NUM_CU), 4'($clog2(NUM_BANKS)), 4'(NUM_SCHED), 8'(NUM_LANES), 8'(NUM_WARPS)};
  endfunction

  function automatic void reset_model();
    model_enable = 1'b1;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      model_counter[i] = '0;
      model_stage[i]   = '0;
    end
    model_fault_count = '0;
    model_fault_info  = '0;
    model_fault_pc    = '0;
    model_perr_count  = '0;
    model_perr_kind   = '0;
    model_perr_valid  = 1'b0;
    stage_perr_oc     = 1'b0;
    stage_perr_kind   = '0;
    stage_perr_wb     = 1'b0;
    stage_perr_clear  = 1'b0;
  endfunction

  // Expected read data, or -1 in the upper word for an unmapped address
  function automatic longint expected_read(logic [11:0] address);
    if (address == ADDR_ID) return longint'(id_value());
    if (address == ADDR_CONFIG) return longint'(config_value());
    if (address == ADDR_CTRL) return longint'(model_enable);
    if (address == ADDR_FAULT_COUNT) return longint'(model_fault_count);
    if (address == ADDR_FAULT_INFO) return longint'(model_fault_info);
    if (address == ADDR_FAULT_PC) return longint'(model_fault_pc);
    if (address == ADDR_PERR_INFO) begin
      return longint'({model_perr_valid, 13'd0, model_perr_kind, model_perr_count});
    end
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (address == ADDR_COUNTER_BASE + 12'(4 * i)) return longint'(model_counter[i]);
    end
    return -1;
  endfunction

  // Model update at the clock edge, from the inputs of the ending cycle
  always @(posedge clk) begin
    logic        write_ctrl;
    logic        count_clear;
    logic        fault_clear;
    logic [31:0] event_value [NUM_COUNTERS];
    int          perr_events;

    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");

    // Read data expected in an access phase, before the edge
    if (apb_ws_psel_x && apb_ws_penable_x) last_expected = expected_read(apb_ws_paddr_x);

    if (rst_n) begin
      write_ctrl  = apb_ws_psel_x && apb_ws_penable_x && apb_ws_pwrite_x &&
                    (apb_ws_paddr_x == ADDR_CTRL);
      count_clear = write_ctrl && apb_ws_pwdata_x[1];
      fault_clear = write_ctrl && apb_ws_pwdata_x[2];

      // Counters
      event_value[0] = 32'd1;
      event_value[1] = 32'(sch_cr_issue_i[0]);
      event_value[2] = (NUM_SCHED > 1) ? 32'(sch_cr_issue_i[NUM_SCHED-1]) : 32'd0;
      event_value[3] = 32'(oc_cr_collecting_x);
      event_value[4] = 32'(oc_cr_collected_x);
      event_value[5] = 32'(oc_cr_conflict_x);
      event_value[6] = 32'($countones(oc_cr_replay_x));
      event_value[7] = 32'(oc_cr_held_x[0]);
      event_value[8] = (NUM_SCHED > 1) ? 32'(oc_cr_held_x[NUM_SCHED-1]) : 32'd0;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (count_clear) begin
          model_counter[i] = '0;
          model_stage[i]   = '0;
        end else begin
          model_counter[i] += model_stage[i];
          model_stage[i] = model_enable ? event_value[i] : '0;
        end
      end
      if (write_ctrl) model_enable = apb_ws_pwdata_x[0];

      // Fault log
      if (fault_clear) begin
        model_fault_count = '0;
        model_fault_info  = '0;
        model_fault_pc    = '0;
      end
      if (wc_cr_fault_valid_x) begin
        if (model_fault_count != '1) model_fault_count++;
        model_fault_info = '0;
        model_fault_info[31]    = 1'b1;
        model_fault_info[18:16] = wc_cr_fault_x.status;
        model_fault_info[11:8]  = wc_cr_fault_x.cta;
        model_fault_info[5:0]   = wc_cr_fault_x.warp;
        model_fault_pc = wc_cr_fault_x.pc;
      end

      // Protocol errors, from the reports and clear of the previous cycle
      if (stage_perr_clear) begin
        model_perr_count = '0;
        model_perr_kind  = '0;
        model_perr_valid = 1'b0;
      end
      perr_events = int'(stage_perr_oc) + int'(stage_perr_wb);
      if (perr_events != 0) begin
        model_perr_count = (int'(model_perr_count) + perr_events > 16'hFFFF) ? 16'hFFFF :
                           model_perr_count + 16'(perr_events);
        model_perr_kind = stage_perr_oc ? stage_perr_kind : PERR_WB_FREE_ENTRY;
        model_perr_valid = 1'b1;
      end
      stage_perr_oc    = oc_cr_perr_valid_x;
      stage_perr_kind  = oc_cr_perr_x;
      stage_perr_wb    = wb_cr_perr_valid_x;
      stage_perr_clear = fault_clear;
    end else begin
      if (ws_apb_pready_x) $fatal(1, "PREADY high in reset");
      reset_model();
    end
  end

  // ==========================================================================
  // Clock and events
  // ==========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge clk) begin
    if (events_enable) begin
      sch_cr_issue_i     = NUM_SCHED'($urandom);
      oc_cr_collecting_x = 5'($urandom_range(NUM_CU));
      oc_cr_collected_x  = 5'($urandom_range(4));
      oc_cr_conflict_x   = 5'($urandom_range(NUM_BANKS));
      oc_cr_replay_x     = NUM_SCHED'($urandom);
      for (int s = 0; s < NUM_SCHED; s++) begin
        oc_cr_held_x[s] = 5'($urandom_range(NUM_CU));
      end
    end else begin
      sch_cr_issue_i     = '0;
      oc_cr_collecting_x = '0;
      oc_cr_collected_x  = '0;
      oc_cr_conflict_x   = '0;
      oc_cr_replay_x     = '0;
      oc_cr_held_x       = '0;
    end
    wc_cr_fault_valid_x  = $urandom_range(99) < fault_percent;
    wc_cr_fault_x        = retire_t'({$urandom, $urandom});
    wc_cr_fault_x.status = status_e'($urandom_range(3));
    oc_cr_perr_valid_x   = $urandom_range(99) < perr_percent;
    oc_cr_perr_x         = perr_e'($urandom_range(1, 2));
    wb_cr_perr_valid_x   = $urandom_range(99) < perr_percent;
  end

  // ==========================================================================
  // APB host
  // ==========================================================================

  task automatic apb_transfer(logic write, logic [11:0] address, logic [31:0] wdata,
                              output logic [31:0] rdata, output logic error);
    @(negedge clk);
    apb_ws_psel_x    = 1'b1;
    apb_ws_penable_x = 1'b0;
    apb_ws_pwrite_x  = write;
    apb_ws_paddr_x   = address;
    apb_ws_pwdata_x  = wdata;
    @(negedge clk);
    apb_ws_penable_x = 1'b1;
    #4;
    if (!ws_apb_pready_x) $fatal(1, "PREADY low in the access phase");
    rdata = ws_apb_prdata_x;
    error = ws_apb_pslverr_x;
    @(posedge clk);
    @(negedge clk);
    apb_ws_psel_x    = 1'b0;
    apb_ws_penable_x = 1'b0;
    apb_ws_pwdata_x  = $urandom;
  endtask

  task automatic read_check(logic [11:0] address, string name);
    logic   [31:0] rdata;
    logic          error;
    longint        expected;
    // The model is sampled in the access cycle, before the edge
    apb_transfer(1'b0, address, '0, rdata, error);
    expected = last_expected;
    if (expected < 0) begin
      if (!error) $fatal(1, "%s: read of %h gave no PSLVERR", name, address);
      if (rdata != '0) $fatal(1, "%s: read of %h returned data with PSLVERR", name, address);
    end else begin
      if (error) $fatal(1, "%s: read of %h gave PSLVERR", name, address);
      if (rdata !== expected[31:0]) begin
        $fatal(1, "%s: read of %h returned %h, expected %h", name, address, rdata, expected[31:0]);
      end
    end
  endtask

  task automatic write_check(logic [11:0] address, logic [31:0] wdata, logic expect_error,
                             string name);
    logic [31:0] rdata;
    logic        error;
    apb_transfer(1'b1, address, wdata, rdata, error);
    if (error !== expect_error) begin
      $fatal(1, "%s: write of %h gave PSLVERR %b, expected %b", name, address, error, expect_error);
    end
  endtask


  task automatic read_all(string name);
    read_check(ADDR_ID, name);
    read_check(ADDR_CONFIG, name);
    read_check(ADDR_CTRL, name);
    read_check(ADDR_FAULT_COUNT, name);
    read_check(ADDR_FAULT_INFO, name);
    read_check(ADDR_FAULT_PC, name);
    read_check(ADDR_PERR_INFO, name);
    for (int i = 0; i < NUM_COUNTERS; i++) read_check(ADDR_COUNTER_BASE + 12'(4 * i), name);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset_values();
    logic [31:0] rdata;
    logic        error;
    read_all("reset");

    // Fixed values from the register map
    apb_transfer(1'b0, ADDR_ID, '0, rdata, error);
    if (rdata != id_value()) $fatal(1, "ID reads %h", rdata);
    apb_transfer(1'b0, ADDR_CONFIG, '0, rdata, error);
    if (rdata[7:0] != 8'd48 || rdata[15:8] != 8'd32 || rdata[19:16] != 4'(NUM_SCHED) ||
        rdata[23:20] != 4'($clog2(
            NUM_BANKS
        )) || rdata[31:24] != 8'(NUM_CU)) begin
      $fatal(1, "CONFIG reads %h", rdata);
    end
    apb_transfer(1'b0, ADDR_CTRL, '0, rdata, error);
    if (rdata != CTRL_COUNT_ENABLE) $fatal(1, "CTRL reads %h after reset", rdata);
    $display("reset values: all registers match");
  endtask

  task automatic test_counters();
    logic [31:0] first;
    logic [31:0] second;
    logic        error;
    events_enable = 1'b1;
    for (int round = 0; round < 40; round++) begin
      repeat ($urandom_range(20)) @(negedge clk);
      read_check(ADDR_COUNTER_BASE + 12'(4 * $urandom_range(NUM_COUNTERS - 1)), "counting");
    end
    read_all("counting");

    // Counting off freezes every counter
    write_check(ADDR_CTRL, '0, 1'b0, "disable");
    repeat (5) @(negedge clk);
    apb_transfer(1'b0, ADDR_COLLECT_SUM, '0, first, error);
    repeat (20) @(negedge clk);
    apb_transfer(1'b0, ADDR_COLLECT_SUM, '0, second, error);
    if (first != second) $fatal(1, "COLLECT_SUM moved while disabled");
    read_all("disabled");
    write_check(ADDR_CTRL, CTRL_COUNT_ENABLE, 1'b0, "enable");
    repeat (30) @(negedge clk);
    read_all("enabled");
    $display("counters: counting, freeze and resume match the model");
  endtask

  task automatic test_clear();
    logic [31:0] rdata;
    logic        error;
    fault_percent = 20;
    perr_percent  = 20;
    repeat (50) @(negedge clk);
    fault_percent = 0;
    perr_percent  = 0;
    read_all("before clear");
    write_check(ADDR_CTRL, CTRL_COUNT_ENABLE | CTRL_COUNT_CLEAR, 1'b0, "count clear");
    read_all("after count clear");
    apb_transfer(1'b0, ADDR_CTRL, '0, rdata, error);
    if (rdata != CTRL_COUNT_ENABLE) $fatal(1, "CTRL clear bits did not self-clear");
    write_check(ADDR_CTRL, CTRL_COUNT_ENABLE | CTRL_FAULT_CLEAR, 1'b0, "fault clear");
    apb_transfer(1'b0, ADDR_FAULT_COUNT, '0, rdata, error);
    if (rdata != '0) $fatal(1, "FAULT_COUNT not cleared");
    apb_transfer(1'b0, ADDR_PERR_INFO, '0, rdata, error);
    if (rdata != '0) $fatal(1, "PERR_INFO not cleared");
    read_all("after fault clear");
    $display("clear bits: counters and logs cleared, bits self-clear");
  endtask

  task automatic test_fault_log();
    fault_percent = 30;
    perr_percent  = 30;
    for (int round = 0; round < 30; round++) begin
      repeat ($urandom_range(10)) @(negedge clk);
      read_check(ADDR_FAULT_INFO, "fault log");
      read_check(ADDR_FAULT_PC, "fault log");
      read_check(ADDR_FAULT_COUNT, "fault log");
      read_check(ADDR_PERR_INFO, "fault log");
    end

    // Fault in the cycle of a clear is kept
    fault_percent = 100;
    write_check(ADDR_CTRL, CTRL_COUNT_ENABLE | CTRL_FAULT_CLEAR, 1'b0, "clear with fault");
    fault_percent = 0;
    perr_percent  = 0;
    read_all("clear with fault");

    // Protocol error count saturates
    perr_percent = 100;
    repeat (33000) @(negedge clk);
    perr_percent = 0;
    read_check(ADDR_PERR_INFO, "saturation");
    if (model_perr_count != 16'hFFFF) $fatal(1, "saturation run too short");
    $display("fault log: last fault, counts and saturation match");
  endtask

  task automatic test_errors();
    logic [11:0] unmapped[8] = '{
        12'h00C,
        12'h020,
        12'h03C,
        12'h064,
        12'h100,
        12'hFFC,
        12'h001,
        12'h042
    };
    logic [11:0] read_only[11] = '{
        ADDR_ID,
        ADDR_CONFIG,
        ADDR_FAULT_COUNT,
        ADDR_FAULT_INFO,
        ADDR_FAULT_PC,
        ADDR_PERR_INFO,
        12'h040,
        12'h048,
        12'h058,
        12'h05C,
        12'h060
    };
    foreach (unmapped[i]) begin
      read_check(unmapped[i], "unmapped read");
      write_check(unmapped[i], '1, 1'b1, "unmapped write");
    end
    foreach (read_only[i]) write_check(read_only[i], '0, 1'b1, "read-only write");
    read_all("after errors");
    $display("PSLVERR: unmapped addresses and read-only writes refused");
  endtask

  // One issue and one collecting sample, read straight from the counters
  task automatic test_event_latency();
    logic [31:0] issued;
    logic [31:0] collecting;
    events_enable = 1'b0;
    repeat (3) @(negedge clk);
    issued     = u_dut.counter_q[1];
    collecting = u_dut.counter_q[3];
    force sch_cr_issue_i[0] = 1'b1;
    force oc_cr_collecting_x = 5'd7;
    @(negedge clk);
    release sch_cr_issue_i[0];
    release oc_cr_collecting_x;
    sch_cr_issue_i[0]  = 1'b0;
    oc_cr_collecting_x = '0;
    if (u_dut.counter_q[1] != issued || u_dut.counter_q[3] != collecting) begin
      $fatal(1, "event reached a counter one cycle after it happened");
    end
    @(negedge clk);
    if (u_dut.counter_q[1] != issued + 1 || u_dut.counter_q[3] != collecting + 7) begin
      $fatal(1, "event not in the counters two cycles after it happened");
    end
    read_all("event latency");
    $display("event latency: counters move two cycles after the event");
  endtask

  task automatic test_reset_in_traffic();
    fault_percent = 10;
    perr_percent  = 10;
    repeat (20) @(negedge clk);
    apply_reset();
    fault_percent = 0;
    perr_percent  = 0;

    read_all("after reset");

    // An access held by reset completes in the first cycle after it
    begin
      logic [31:0] rdata;
      @(negedge clk);
      rst_n            = 1'b0;
      apb_ws_psel_x    = 1'b1;
      apb_ws_penable_x = 1'b0;
      apb_ws_pwrite_x  = 1'b0;
      apb_ws_paddr_x   = ADDR_CTRL;
      @(negedge clk);
      apb_ws_penable_x = 1'b1;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      #4;
      if (!ws_apb_pready_x || ws_apb_pslverr_x) $fatal(1, "first access after reset not completed");
      rdata = ws_apb_prdata_x;
      if (rdata != CTRL_COUNT_ENABLE) $fatal(1, "first access after reset read %h", rdata);
      @(negedge clk);
      apb_ws_psel_x    = 1'b0;
      apb_ws_penable_x = 1'b0;
    end
    read_all("after first access");
    $display("reset in traffic: registers back to reset values");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    cycle            = 0;
    rst_n            = 1'b0;
    apb_ws_psel_x    = 1'b0;
    apb_ws_penable_x = 1'b0;
    apb_ws_pwrite_x  = 1'b0;
    apb_ws_paddr_x   = '0;
    apb_ws_pwdata_x  = '0;
    events_enable    = 1'b0;
    fault_percent    = 0;
    perr_percent     = 0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_counters();
    test_clear();
    test_fault_log();
    test_errors();
    test_event_latency();
    test_reset_in_traffic();

    $display("TEST PASSED");
    $finish;
  end

endmodule
