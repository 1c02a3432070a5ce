// ============================================================================
// yws_tests.sv : top-level tests selected by plusarg
// ============================================================================

module yws_tests
  import yws_pkg::*;
  import yws_prog_pkg::*;
  import yws_tb_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int BANK_ROWS = 512,
    parameter int NUM_CU    = 8
) (
    input  logic clk,
    input  logic ws_env_rst_n,
    output logic rst_n
);

  localparam logic [31:0] ID_VALUE = 32'h5957_5300 | 32'(NUM_SCHED);
  localparam int DRAIN_LIMIT = 5_000;
  localparam int WARM_UP = 2_000;
  localparam int WINDOW = 20_000;
  localparam real IPC_TARGET = NUM_SCHED == 1 ? 0.85 : 1.6;
  localparam real LATENCY_LIMIT = real'(COLLECT_LATENCY_MIN) + COLLECT_LATENCY_MARGIN;
  localparam int STRAIGHT_LENGTH = 200;
  localparam int SMOKE_WARPS = 4;
  localparam int SMOKE_LENGTH = 16;

  string test_name;

  // ==========================================================================
  // Reset control
  // ==========================================================================

  // Raw reset moves away from the clock edges, the synchronizer realigns it
  task automatic reset_enter();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    wait (ws_env_rst_n === 1'b0);
    repeat (3) @(posedge clk);
    if (model != null) model.reset();
    if (total_pending() != 0) fail("BFM work left after reset");
  endtask

  task automatic reset_leave();
    @(posedge clk);
    #2;
    rst_n = 1'b1;
    wait (ws_env_rst_n === 1'b1);
    progress();
  endtask

  // ==========================================================================
  // Kernel control
  // ==========================================================================

  function automatic void use_kernel(yws_kernel job);
    if (job == null || job.prog == null) fail("kernel not built");
    kernel = job;
    prog   = job.prog;
    model  = new(prog, NUM_SCHED);
    $display("[%0d] kernel %s, %0d launches", cycle, job.name, job.launches.size());
  endfunction

  task automatic wait_kernel();
    while (!tb_top.u_cta.done()) @(posedge clk);
    progress();
  endtask

  task automatic wait_quiet();
    int waited;
    waited = 0;
    while (total_pending() != 0) begin
      if (waited++ > DRAIN_LIMIT) fail("BFM work still pending after the kernel finished");
      @(posedge clk);
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // ==========================================================================
  // Common end of test
  // ==========================================================================

  task automatic check_fault_log();
    logic [31:0] data;
    logic [31:0] fault_pc;
    bit          found;

    tb_top.u_apb.read_ok(ADDR_PERR_INFO, data);
    if (data[31]) fail($sformatf("protocol error logged, PERR_INFO %h", data));

    tb_top.u_apb.read_ok(ADDR_FAULT_COUNT, data);
    if (data != 32'(faults_since_reset)) begin
      fail($sformatf("FAULT_COUNT %0d, faulted retires %0d", data, faults_since_reset));
    end

    tb_top.u_apb.read_ok(ADDR_FAULT_INFO, data);
    tb_top.u_apb.read_ok(ADDR_FAULT_PC, fault_pc);
    if (faults_since_reset == 0) begin
      if (data[31]) fail($sformatf("FAULT_INFO valid without a fault, %h", data));
    end else begin
      found = 0;
      foreach (faults_seen[index]) begin
        if (data[5:0] == faults_seen[index].warp && data[11:8] == faults_seen[index].cta &&
            data[18:16] == faults_seen[index].status && fault_pc == faults_seen[index].pc) begin
          found = 1;
        end
      end
      if (!data[31] || !found) begin
        fail($sformatf("FAULT_INFO %h FAULT_PC %h match no faulted retire", data, fault_pc));
      end
    end
  endtask

  task automatic finish_test();
    wait_quiet();
    wait_cycles(20);
    if (total_pending() != 0) fail("BFM work appeared after the block went idle");
    if (tb_top.u_cta.live_warps() != 0) fail("warps launched and never retired");

    tb_top.u_apb.read_expect(ADDR_ID, ID_VALUE);
    check_fault_log();

    if (!model.idle()) fail("model not idle at the end");
    model.final_check();
    if (model.errors != 0 || model.program_errors != 0) begin
      fail($sformatf(
           "model reports %0d errors and %0d program errors", model.errors, model.program_errors));
    end

    $display(
        "[%0d] %s seed %0d: %0d launched, %0d retired, %0d faulted, %0d dispatched, %0d replays",
        cycle, test_name, seed, tb_launched, tb_retired, faults_since_reset, model.dispatched,
        total_replays());
    $display("TEST PASSED");
    $finish;
  endtask

  // ==========================================================================
  // Knob sets
  // ==========================================================================

  function automatic void knobs_performance();
    fetch_latency_min    = 4;
    fetch_latency_max    = 4;
    fetch_ready_pct      = 100;
    fetch_gap_pct        = 0;
    fetch_oldest_first   = 1;
    alu_credits          = MAX_CREDITS;
    alu_latency          = 4;
    sfu_credits          = 16;
    sfu_latency_min      = 8;
    sfu_latency_max      = 24;
    sfu_credit_interval  = 2;
    ldst_credits         = MAX_CREDITS;
    ldst_accept_min      = 1;
    ldst_accept_max      = 1;
    ldst_accept_gap_pct  = 0;
    ldst_reject_mode     = REJECT_RANDOM;
    ldst_reject_pct      = 10;
    ldst_full_reject_pct = 0;
    ldst_one_transfer    = 1;
    ldst_latency_min     = 20;
    ldst_latency_max     = 60;
    credit_gap_pct       = 0;
    wb_gap_pct           = 0;
    launch_gap_pct       = 0;
    retire_ready_pct     = 100;
  endfunction

  // Every transfer possible in the first cycle, and one lost credit deadlocks
  function automatic void knobs_first_cycle();
    alu_credits       = 1;
    sfu_credits       = 1;
    ldst_credits      = 1;
    credit_gap_pct    = 0;
    fetch_latency_min = 1;
    fetch_latency_max = 1;
    fetch_ready_pct   = 100;
    fetch_gap_pct     = 0;
    launch_gap_pct    = 0;
    retire_ready_pct  = 100;
  endfunction

  function automatic void knobs_directed(string name, yws_kernel job);
    case (name)
      "dowhile_end_of_if": begin
        fetch_latency_min = 1;
        fetch_latency_max = 1;
        fetch_ready_pct   = 100;
        fetch_gap_pct     = 0;
      end
      "ldst_all_rejected": ldst_reject_mode = REJECT_ALL_BUT_ONE;
      "wb_contention": begin
        wb_stall_on  = 48;
        wb_stall_off = 48;
        wb_gap_pct   = 0;
      end
      "barrier_late_launch": begin
        hold_launch_index  = job.launches.size() - 2;
        hold_launch_count  = 2;
        hold_launch_cycles = 2_000;
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Kernel tests
  // ==========================================================================

  task automatic run_to_end(yws_kernel job);
    use_kernel(job);
    read_plusargs();
    reset_leave();
    wait_cycles(pick_range(1, 20));
    tb_top.u_cta.run(job);
    wait_kernel();
    finish_test();
  endtask

  task automatic test_directed(string name);
    yws_kernel job;
    job = kernel_directed(name, NUM_BANKS);
    if (job == null) fail($sformatf("no directed kernel named %s", name));
    knobs_directed(name, job);
    run_to_end(job);
  endtask

  // ==========================================================================
  // Reset tests
  // ==========================================================================

  task automatic check_first_launch();
    int waited;
    waited = 0;
    while (tb_top.u_cta.first_launch_edge < 0) begin
      if (waited++ > 100) fail("no launch after reset");
      @(posedge clk);
    end
    if (tb_top.u_cta.first_launch_edge != env_first_edge) begin
      fail($sformatf(
           "first launch taken at edge %0d, first edge out of reset %0d",
           tb_top.u_cta.first_launch_edge,
           env_first_edge
           ));
    end
  endtask

  task automatic test_reset_alone();
    yws_kernel job;
    logic [31:0] data;

    launch_gap_pct = 0;
    job = kernel_straight(seed, SMOKE_WARPS, SMOKE_LENGTH, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();
    wait_cycles(100);

    // Reset with nothing running, launch waiting for the first cycle
    reset_enter();
    tb_top.u_cta.run(job);
    wait_cycles(pick_range(1, 10));
    reset_leave();
    check_first_launch();
    wait_kernel();
    wait_quiet();

    // Reset again when idle, registers back at reset values
    reset_enter();
    reset_leave();
    wait_cycles(5);
    tb_top.u_apb.read_expect(ADDR_CTRL, CTRL_COUNT_ENABLE);
    tb_top.u_apb.read_expect(ADDR_ISSUED0, 32'h0);
    tb_top.u_apb.read_expect(ADDR_COLLECT_COUNT, 32'h0);
    tb_top.u_apb.read_expect(ADDR_FAULT_COUNT, 32'h0);
    tb_top.u_apb.read_ok(ADDR_CYCLES, data);
    if (data == 0 || data > 100) fail($sformatf("CYCLES %0d shortly after reset", data));
    finish_test();
  endtask

  // Loads and stores in flight and writebacks queued
  function automatic bit traffic_in_flight();
    int stores;
    int load_writebacks;
    int queued;
    stores          = 0;
    load_writebacks = 0;
    queued          = 0;
    for (int port = 0; port < NUM_SCHED; port++) begin
      stores += ldst_stores_pending[port];
      load_writebacks += pipe_pending[port][PIPE_LDST] - ldst_stores_pending[port] -
          ldst_loads_pending[port];
      queued += pipe_pending[port][PIPE_ALU] + pipe_pending[port][PIPE_SFU];
    end
    return stores > 0 && load_writebacks > 0 && queued > 0;
  endfunction

  task automatic test_reset_mid();
    yws_kernel job;
    int        waited;

    ldst_accept_min = 1;
    ldst_accept_max = 8;
    job = kernel_straight(seed, NUM_WARPS, STRAIGHT_LENGTH, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();

    for (int round = 0; round < 3; round++) begin
      tb_top.u_cta.run(job);
      wait_cycles(pick_range(200, 1500));
      waited = 0;
      while (!traffic_in_flight()) begin
        if (waited++ > 30_000) fail("loads, stores and writebacks never in flight together");
        @(posedge clk);
      end
      $display("[%0d] reset with %0d items in flight", cycle, total_pending());
      reset_enter();
      wait_cycles(pick_range(1, 10));
      reset_leave();
      wait_cycles(pick_range(0, 5));
    end

    tb_top.u_cta.run(job);
    wait_kernel();
    finish_test();
  endtask

  task automatic test_reset_first_cycle();
    yws_kernel job;

    knobs_first_cycle();
    job = kernel_straight(seed, 8, 40, NUM_BANKS);
    use_kernel(job);
    read_plusargs();

    for (int round = 0; round < 4; round++) begin
      tb_top.u_cta.run(job);
      reset_leave();
      check_first_launch();
      if (round == 3) break;
      wait_cycles(pick_range(20, 400));
      reset_enter();
    end

    wait_kernel();
    finish_test();
  endtask

  // ==========================================================================
  // Control registers
  // ==========================================================================

  task automatic expect_error(input logic write, input logic [11:0] address);
    logic [31:0] data;
    logic        error;
    if (write) tb_top.u_apb.write(address, 32'hFFFF_FFFF, error);
    else tb_top.u_apb.read(address, data, error);
    if (error !== 1'b1) begin
      fail($sformatf("APB %s %03h without PSLVERR", write ? "write" : "read", address));
    end
  endtask

  task automatic test_csr();
    yws_kernel        job;
    logic      [31:0] data;
    logic      [31:0] earlier;
    logic      [31:0] issued   [2];
    logic      [31:0] sum;
    logic      [31:0] count;
    int               tb_total;

    job = kernel_straight(seed, SMOKE_WARPS * NUM_SCHED, SMOKE_LENGTH, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();

    // Reset values
    tb_top.u_apb.read_expect(ADDR_ID, ID_VALUE);
    tb_top.u_apb.read_ok(ADDR_CONFIG, data);
    $display("[%0d] CONFIG %h", cycle, data);
    if (data[7:0] != 8'(NUM_WARPS) || data[15:8] != 8'(NUM_LANES) ||
        data[19:16] != 4'(NUM_SCHED) || data[23:20] != 4'($clog2(
            NUM_BANKS
        )) || data[31:24] != 8'(NUM_CU)) begin
      fail($sformatf("CONFIG %h", data));
    end
    tb_top.u_apb.read_expect(ADDR_CTRL, CTRL_COUNT_ENABLE);
    tb_top.u_apb.read_expect(ADDR_FAULT_COUNT, 32'h0);
    tb_top.u_apb.read_expect(ADDR_PERR_INFO, 32'h0);
    tb_top.u_apb.read_ok(ADDR_FAULT_INFO, data);
    if (data[31]) fail("FAULT_INFO valid out of reset");

    // Cycle counter runs
    tb_top.u_apb.read_ok(ADDR_CYCLES, earlier);
    wait_cycles(10);
    tb_top.u_apb.read_ok(ADDR_CYCLES, data);
    if (data - earlier < 10 || data - earlier > 20)
      fail($sformatf("CYCLES %0d then %0d", earlier, data));

    // Counters move with traffic
    tb_top.u_cta.run(job);
    wait_kernel();
    wait_quiet();
    tb_top.u_apb.read_ok(ADDR_ISSUED0, issued[0]);
    tb_top.u_apb.read_ok(ADDR_ISSUED1, issued[1]);
    tb_top.u_apb.read_ok(ADDR_COLLECT_SUM, sum);
    tb_top.u_apb.read_ok(ADDR_COLLECT_COUNT, count);
    tb_top.u_apb.read_ok(ADDR_BANK_CONFLICT, data);
    $display("[%0d] ISSUED %0d %0d, COLLECT %0d / %0d, BANK_CONFLICTS %0d", cycle, issued[0],
             issued[1], sum, count, data);
    for (int port = 0; port < 2; port++) begin
      if (port < NUM_SCHED && int'(issued[port]) < issue_count[port]) begin
        fail($sformatf(
             "ISSUED%0d %0d below %0d first dispatches", port, issued[port], issue_count[port]));
      end
      if (port >= NUM_SCHED && issued[port] != 0) fail("ISSUED1 moves in the single variant");
    end
    if (count == 0 || sum < COLLECT_LATENCY_MIN * count)
      fail($sformatf("COLLECT_SUM %0d COLLECT_COUNT %0d", sum, count));
    tb_top.u_apb.read_expect(ADDR_REPLAYS, 32'(total_replays()));

    // Clear
    tb_top.u_apb.write_ok(ADDR_CTRL, CTRL_COUNT_ENABLE | CTRL_COUNT_CLEAR);
    tb_top.u_apb.read_expect(ADDR_ISSUED0, 32'h0);
    tb_top.u_apb.read_expect(ADDR_ISSUED1, 32'h0);
    tb_top.u_apb.read_expect(ADDR_COLLECT_SUM, 32'h0);
    tb_top.u_apb.read_expect(ADDR_COLLECT_COUNT, 32'h0);
    tb_top.u_apb.read_expect(ADDR_BANK_CONFLICT, 32'h0);
    tb_top.u_apb.read_expect(ADDR_REPLAYS, 32'h0);
    tb_top.u_apb.read_ok(ADDR_CYCLES, data);
    if (data > 20) fail($sformatf("CYCLES %0d after COUNT_CLEAR", data));
    tb_top.u_apb.read_expect(ADDR_CTRL, CTRL_COUNT_ENABLE);

    // Counting stopped
    tb_top.u_apb.write_ok(ADDR_CTRL, 32'h0);
    tb_top.u_apb.read_ok(ADDR_CYCLES, earlier);
    wait_cycles(50);
    tb_top.u_apb.read_expect(ADDR_CYCLES, earlier);
    tb_top.u_apb.write_ok(ADDR_CTRL, CTRL_COUNT_ENABLE);
    wait_cycles(5);
    tb_top.u_apb.read_ok(ADDR_CYCLES, data);
    if (data <= earlier) fail("CYCLES does not resume");

    // Errors, and writes to read-only registers have no effect
    expect_error(1'b0, 12'h00C);
    expect_error(1'b0, 12'h020);
    expect_error(1'b0, 12'h064);
    expect_error(1'b0, 12'hFFC);
    expect_error(1'b1, 12'h00C);
    expect_error(1'b1, 12'h800);
    expect_error(1'b1, ADDR_ID);
    expect_error(1'b1, ADDR_CONFIG);
    expect_error(1'b1, ADDR_FAULT_COUNT);
    expect_error(1'b1, ADDR_PERR_INFO);
    tb_top.u_apb.read_ok(ADDR_CYCLES, earlier);
    expect_error(1'b1, ADDR_CYCLES);
    expect_error(1'b1, ADDR_ISSUED0);
    tb_top.u_apb.read_ok(ADDR_CYCLES, data);
    if (data <= earlier) fail("write to CYCLES changed it");
    tb_top.u_apb.read_expect(ADDR_ID, ID_VALUE);
    tb_top.u_apb.read_expect(ADDR_CTRL, CTRL_COUNT_ENABLE);

    // Fault clear on an empty log
    tb_top.u_apb.write_ok(ADDR_CTRL, CTRL_COUNT_ENABLE | CTRL_FAULT_CLEAR);
    tb_top.u_apb.read_expect(ADDR_FAULT_COUNT, 32'h0);
    tb_top.u_apb.read_expect(ADDR_CTRL, CTRL_COUNT_ENABLE);

    tb_total = total_issues();
    $display("[%0d] %0d first dispatches", cycle, tb_total);
    finish_test();
  endtask

  // ==========================================================================
  // Performance
  // ==========================================================================

  task automatic test_perf();
    yws_kernel        job;
    longint           start_edge;
    longint           end_edge;
    int               issues_start  [MAX_PORTS];
    int               issues_end    [MAX_PORTS];
    int               replays_start;
    int               replays_end;
    logic      [31:0] cycles;
    logic      [31:0] issued        [        2];
    logic      [31:0] sum;
    logic      [31:0] count;
    logic      [31:0] conflicts;
    logic      [31:0] replays;
    logic      [31:0] held          [        2];
    real              ipc;
    real              latency;
    string            occupancy;
    int               tolerance;
    int               difference;

    knobs_performance();
    job = kernel_perf(PERF_SEED, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();
    tb_top.u_cta.run(job);

    // Warm-up, then the measured window
    wait_cycles(WARM_UP);
    tb_top.u_apb.write_ok(ADDR_CTRL, CTRL_COUNT_ENABLE | CTRL_COUNT_CLEAR);
    start_edge    = tb_top.u_apb.access_edge;
    issues_start  = issue_count;
    replays_start = total_replays();

    while (cycle < start_edge + longint'(WINDOW)) @(posedge clk);
    tb_top.u_apb.write_ok(ADDR_CTRL, 32'h0);
    end_edge    = tb_top.u_apb.access_edge;
    issues_end  = issue_count;
    replays_end = total_replays();
    if (tb_top.u_cta.done()) fail("kernel finished inside the measured window");

    tb_top.u_apb.read_ok(ADDR_CYCLES, cycles);
    tb_top.u_apb.read_ok(ADDR_ISSUED0, issued[0]);
    tb_top.u_apb.read_ok(ADDR_ISSUED1, issued[1]);
    tb_top.u_apb.read_ok(ADDR_COLLECT_SUM, sum);
    tb_top.u_apb.read_ok(ADDR_COLLECT_COUNT, count);
    tb_top.u_apb.read_ok(ADDR_BANK_CONFLICT, conflicts);
    tb_top.u_apb.read_ok(ADDR_REPLAYS, replays);
    tb_top.u_apb.read_ok(ADDR_UNITS_HELD0, held[0]);
    tb_top.u_apb.read_ok(ADDR_UNITS_HELD1, held[1]);
    tb_top.u_apb.write_ok(ADDR_CTRL, CTRL_COUNT_ENABLE);

    if (cycles == 0 || count == 0) fail($sformatf("CYCLES %0d COLLECT_COUNT %0d", cycles, count));
    ipc     = real'(issued[0] + issued[1]) / real'(cycles);
    latency = real'(sum) / real'(count);
    $display("[%0d] window %0d cycles (testbench %0d)", cycle, cycles, end_edge - start_edge);
    for (int port = 0; port < NUM_SCHED; port++) begin
      $display("[%0d] port %0d: ISSUED %0d, testbench first dispatches %0d, IPC %0.3f", cycle,
               port, issued[port], issues_end[port] - issues_start[port],
               real'(issued[port]) / real'(cycles));
    end
    $display("[%0d] IPC %0.3f (target %0.2f), mean collection latency %0.3f (limit %0.2f)", cycle,
             ipc, IPC_TARGET, latency, LATENCY_LIMIT);
    occupancy = "";
    for (int port = 0; port < NUM_SCHED; port++) begin
      occupancy = {occupancy, $sformatf(" %0.3f", real'(held[port]) / real'(cycles))};
    end
    $display("[%0d] mean units held per scheduler%s (of %0d units)", cycle, occupancy, NUM_CU);
    $display("[%0d] BANK_CONFLICTS %0d, REPLAYS %0d (testbench %0d)", cycle, conflicts, replays,
             replays_end - replays_start);

    // Cross-checks against the testbench counts
    if (longint'(cycles) < end_edge - start_edge - 2 || longint'(cycles) > end_edge - start_edge + 2) begin
      fail("CYCLES disagrees with the window length");
    end
    tolerance = NUM_CU + NUM_WARPS / NUM_SCHED + 8;
    for (int port = 0; port < NUM_SCHED; port++) begin
      difference = int'(issued[port]) - (issues_end[port] - issues_start[port]);
      if (difference > tolerance || difference < -tolerance) begin
        fail($sformatf("ISSUED%0d off the testbench count by %0d", port, difference));
      end
    end
    difference = int'(replays) - (replays_end - replays_start);
    if (difference > 2 * NUM_SCHED || difference < -2 * NUM_SCHED) begin
      fail($sformatf("REPLAYS off the testbench count by %0d", difference));
    end

    // Targets
    if (ipc < IPC_TARGET) fail($sformatf("IPC %0.3f below %0.2f", ipc, IPC_TARGET));
    if (latency > LATENCY_LIMIT) begin
      fail($sformatf("mean collection latency %0.3f above %0.2f", latency, LATENCY_LIMIT));
    end

    wait_kernel();
    finish_test();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic list_tests();
    string names[$];
    directed_names(names);
    $display("smoke straight reset_alone reset_mid reset_first_cycle csr perf structured");
    foreach (names[index]) $display("directed_%s", names[index]);
  endtask

  // The reset input makes a real falling edge before the first clock edge,
  // because the flops start from random values and reset on the edge.
  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    num_sched = NUM_SCHED;
    $display("[0] test %s seed %0d, %0d schedulers, %0d banks, %0d rows, %0d collector units",
             test_name, seed, NUM_SCHED, NUM_BANKS, BANK_ROWS, NUM_CU);
    wait_cycles(pick_range(4, 8));

    case (test_name)
      "smoke": run_to_end(kernel_straight(seed, SMOKE_WARPS, SMOKE_LENGTH, NUM_BANKS));
      "straight": run_to_end(kernel_straight(seed, NUM_WARPS, STRAIGHT_LENGTH, NUM_BANKS));
      "structured": run_to_end(kernel_structured(seed, NUM_WARPS, NUM_BANKS));
      "reset_alone": test_reset_alone();
      "reset_mid": test_reset_mid();
      "reset_first_cycle": test_reset_first_cycle();
      "csr": test_csr();
      "perf": test_perf();
      "list": begin
        list_tests();
        $finish;
      end
      default: begin
        if (test_name.substr(0, 8) == "directed_") begin
          test_directed(test_name.substr(9, test_name.len() - 1));
        end else begin
          fail($sformatf("unknown test %s", test_name));
        end
      end
    endcase
  end

endmodule
