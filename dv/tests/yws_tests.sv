// ============================================================================
// yws_tests.sv : top-level tests selected by plusarg
// ============================================================================

module yws_tests
  import yws_pkg::*;
  import yws_isa_pkg::*;
  import yws_model_pkg::*;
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
    reset_apply();
  endtask

  task automatic reset_apply();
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
  // Issue pipeline tests
  // ==========================================================================

  localparam int BACK_TO_BACK_WINDOW = 1_200;
  localparam int SLOT_ROUND_TRIP = 5;
  localparam int BACK_TO_BACK_EDGE = 4;
  localparam real BACK_TO_BACK_PAIR_SHARE = 0.75;
  localparam int RESET_ROUNDS = 3;
  localparam int ISSUE_STREAK = 8;
  localparam int DISPATCH_GAP_LIMIT = 500;
  localparam int UNIT_WINDOW = 2_000;
  localparam int CONTEST_WINDOW = 200;
  localparam int SCHED_UNIT_CAP = 12;

  typedef struct {
    logic [31:0] cycles;
    logic [31:0] issued[MAX_PORTS];
    logic [31:0] collect_sum;
    logic [31:0] collect_count;
    logic [31:0] held[MAX_PORTS];
  } counters_t;

  // Port activity
  longint launch_edge       [NUM_WARPS];
  bit     fetch_awaited     [NUM_WARPS];
  int     launch_fetch_min;
  int     launch_streak;
  int     launch_streak_max;
  int     dispatch_streak   [MAX_PORTS];
  int     dispatch_follows  [MAX_PORTS];
  longint last_dispatch     [MAX_PORTS];
  int     dispatch_gap_max  [MAX_PORTS];
  bit     gap_watch;

  initial begin
    launch_fetch_min  = 1_000_000;
    launch_streak_max = 0;
    gap_watch         = 0;
  end

  // Fetch before launch, so a request and a launch of one slot in one
  // cycle cannot pair up
  always @(posedge clk) begin
    if (ws_env_rst_n !== 1'b1) begin
      foreach (fetch_awaited[warp]) fetch_awaited[warp] = 0;
      for (int port = 0; port < MAX_PORTS; port++) begin
        dispatch_streak[port] = 0;
        last_dispatch[port]   = cycle;
      end
      launch_streak = 0;
    end else begin
      for (int port = 0; port < NUM_SCHED; port++) begin
        if (tb_top.ws_fe_req_valid_f[port] && tb_top.fe_ws_req_ready_f[port] &&
            fetch_awaited[tb_top.ws_fe_req_f[port].warp]) begin
          int warp;
          int gap;
          warp = int'(tb_top.ws_fe_req_f[port].warp);
          gap  = int'(cycle - launch_edge[warp]);
          if (gap < launch_fetch_min) launch_fetch_min = gap;
          fetch_awaited[warp] = 0;
        end
      end

      if (tb_top.cta_ws_launch_valid_x && tb_top.ws_cta_launch_ready_x) begin
        launch_edge[tb_top.cta_ws_launch_x.warp]   = cycle;
        fetch_awaited[tb_top.cta_ws_launch_x.warp] = 1;
        launch_streak++;
        if (launch_streak > launch_streak_max) launch_streak_max = launch_streak;
      end else begin
        launch_streak = 0;
      end

      for (int port = 0; port < NUM_SCHED; port++) begin
        if (tb_top.ws_alu_valid_d[port] || tb_top.ws_sfu_valid_d[port] ||
            tb_top.ws_ldst_valid_d[port]) begin
          if (gap_watch && int'(cycle - last_dispatch[port]) > dispatch_gap_max[port]) begin
            dispatch_gap_max[port] = int'(cycle - last_dispatch[port]);
          end
          if (dispatch_streak[port] > 0) dispatch_follows[port]++;
          dispatch_streak[port]++;
          last_dispatch[port] = cycle;
        end else begin
          dispatch_streak[port] = 0;
        end
      end
    end
  end

  // ==========================================================================
  // Pipeline test helpers
  // ==========================================================================

  // Short fetch latency and no backpressure
  function automatic void knobs_fast();
    fetch_latency_min   = 1;
    fetch_latency_max   = 1;
    fetch_ready_pct     = 100;
    fetch_gap_pct       = 0;
    fetch_oldest_first  = 1;
    alu_credits         = MAX_CREDITS;
    sfu_credits         = 16;
    sfu_credit_interval = 1;
    ldst_credits        = 16;
    ldst_accept_gap_pct = 0;
    credit_gap_pct      = 0;
    wb_gap_pct          = 0;
    launch_gap_pct      = 0;
    retire_ready_pct    = 100;
  endfunction

  // Every collector unit waits on a credit most of the time
  function automatic void knobs_scarce_credits(int credits);
    knobs_fast();
    alu_credits  = credits;
    sfu_credits  = credits;
    ldst_credits = credits;
  endfunction

  task automatic counters_restart();
    tb_top.u_apb.write_ok(ADDR_CTRL, CTRL_COUNT_ENABLE | CTRL_COUNT_CLEAR);
  endtask

  // Counting stops first, so the values read belong to one set of cycles
  task automatic counters_freeze(output counters_t values);
    tb_top.u_apb.write_ok(ADDR_CTRL, 32'h0);
    tb_top.u_apb.read_ok(ADDR_CYCLES, values.cycles);
    tb_top.u_apb.read_ok(ADDR_ISSUED0, values.issued[0]);
    tb_top.u_apb.read_ok(ADDR_ISSUED1, values.issued[1]);
    tb_top.u_apb.read_ok(ADDR_COLLECT_SUM, values.collect_sum);
    tb_top.u_apb.read_ok(ADDR_COLLECT_COUNT, values.collect_count);
    tb_top.u_apb.read_ok(ADDR_UNITS_HELD0, values.held[0]);
    tb_top.u_apb.read_ok(ADDR_UNITS_HELD1, values.held[1]);
    tb_top.u_apb.write_ok(ADDR_CTRL, CTRL_COUNT_ENABLE);
  endtask

  task automatic wait_alu_dispatches(int port, int count);
    int waited;
    waited = 0;
    while (dispatch_count[port][PIPE_ALU] < count) begin
      if (waited++ > watchdog_cycles) begin
        fail($sformatf(
             "port %0d reached %0d of %0d ALU dispatches",
             port,
             dispatch_count[port][PIPE_ALU],
             count
             ));
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_pipes_empty(int port);
    int waited;
    waited = 0;
    while (pipe_pending[port][PIPE_ALU] + pipe_pending[port][PIPE_SFU] +
           pipe_pending[port][PIPE_LDST] != 0) begin
      if (waited++ > DRAIN_LIMIT) fail($sformatf("port %0d pipes never drained", port));
      @(posedge clk);
    end
  endtask

  function automatic int live_on_port(int port);
    int count;
    count = 0;
    for (int warp = port; warp < NUM_WARPS; warp += NUM_SCHED) begin
      count += int'(tb_top.u_cta.live[warp]);
    end
    return count;
  endfunction

  function automatic void check_launch_fetch();
    $display("[%0d] earliest first fetch %0d cycles after its launch (specification %0d)", cycle,
             launch_fetch_min, LAUNCH_FETCH_MIN);
    if (launch_fetch_min < LAUNCH_FETCH_MIN) begin
      fail($sformatf(
           "first fetch request %0d cycles after its launch, %0d at the earliest",
           launch_fetch_min,
           LAUNCH_FETCH_MIN
           ));
    end
  endfunction

  // ==========================================================================
  // Collection latency
  // ==========================================================================

  // The counters are read in the NOP gaps of the program: after the
  // preamble's writebacks and after each group has dispatched.
  task automatic test_collect_min();
    yws_kernel        job;
    int               port;
    int               target;
    logic      [31:0] sum;
    logic      [31:0] count;
    logic      [31:0] sum_before;
    logic      [31:0] count_before;
    int               sum_seen;
    int               count_seen;
    int               wrong_groups;

    knobs_fast();
    job = kernel_collect_min(NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();
    tb_top.u_cta.run(job);
    port         = COLLECT_WARP % NUM_SCHED;
    wrong_groups = 0;

    for (int group = 0; group <= NUM_SRC; group++) begin
      target = collect_preamble_length(NUM_BANKS) + group * COLLECT_GROUP;
      wait_alu_dispatches(port, target);
      wait_pipes_empty(port);
      wait_cycles(4);
      tb_top.u_apb.read_ok(ADDR_COLLECT_SUM, sum);
      tb_top.u_apb.read_ok(ADDR_COLLECT_COUNT, count);
      if (dispatch_count[port][PIPE_ALU] != target) begin
        fail("group dispatched before the counters were read");
      end
      if (group > 0) begin
        sum_seen   = int'(sum - sum_before);
        count_seen = int'(count - count_before);
        $display(
            "[%0d] %0d-source group: COLLECT_SUM %0d, COLLECT_COUNT %0d, mean %0.3f (minimum %0d)",
            cycle, group, sum_seen, count_seen,
            count_seen == 0 ? 0.0 : real'(sum_seen) / real'(count_seen), COLLECT_LATENCY_MIN);
        if (count_seen != COLLECT_GROUP || sum_seen != COLLECT_LATENCY_MIN * COLLECT_GROUP) begin
          wrong_groups++;
        end
      end
      sum_before   = sum;
      count_before = count;
    end
    if (wrong_groups != 0) begin
      fail($sformatf(
           "%0d of %0d groups off %0d collections at the bank-free minimum of %0d cycles",
           wrong_groups,
           NUM_SRC,
           COLLECT_GROUP,
           COLLECT_LATENCY_MIN
           ));
    end

    wait_kernel();
    finish_test();
  endtask

  // ==========================================================================
  // Issue rate of a lone warp
  // ==========================================================================

  // Each of the two slots of the warp issues at most once every
  // SLOT_ROUND_TRIP + L cycles and, with nothing else in the way, exactly
  // that often. A window of W counted cycles therefore holds 2 W / period
  // issues, give or take BACK_TO_BACK_EDGE. Two of those cover the partial
  // period at the ends of the window. The other two cover the counters,
  // whose events arrive two cycles late and whose clear drops its own
  // cycle, so the issues counted can come from a span one cycle longer or
  // shorter than CYCLES at each end, with at most one issue per cycle.
  task automatic test_issue_back_to_back();
    yws_kernel job;
    counters_t values;
    int        period;
    int        start_dispatches;
    int        window_dispatches;
    int        follows_start;
    int        pairs;
    real       expected;
    real       ipc;
    real       share;

    knobs_fast();
    job = kernel_back_to_back(0, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    if (fetch_latency_max != fetch_latency_min) begin
      fail("issue_back_to_back needs a fixed fetch latency");
    end
    period = fetch_latency_min + SLOT_ROUND_TRIP;
    reset_leave();
    tb_top.u_cta.run(job);

    while (model.dispatched < REG_COUNT + 50) @(posedge clk);
    counters_restart();
    start_dispatches = model.dispatched;
    follows_start    = dispatch_follows[0];
    wait_cycles(BACK_TO_BACK_WINDOW);
    counters_freeze(values);
    window_dispatches = model.dispatched - start_dispatches;
    pairs             = dispatch_follows[0] - follows_start;
    if (model.dispatched >= REG_COUNT + BACK_TO_BACK_LENGTH) begin
      fail("the run ended inside the measured window");
    end

    // Issue rate
    if (values.cycles == 0) fail("CYCLES did not count");
    expected = 2.0 * real'(values.cycles) / real'(period);
    ipc      = real'(values.issued[0]) / real'(values.cycles);
    $display("[%0d] lone warp, fetch latency %0d: ISSUED0 %0d in %0d cycles, %0.3f per cycle",
             cycle, fetch_latency_min, values.issued[0], values.cycles, ipc);
    $display("[%0d] expected 2 every %0d cycles, %0.1f issues (%0.3f per cycle), tolerance %0d",
             cycle, period, expected, 2.0 / real'(period), BACK_TO_BACK_EDGE);
    if (real'(values.issued[0]) < expected - real'(BACK_TO_BACK_EDGE) ||
        real'(values.issued[0]) > expected + real'(BACK_TO_BACK_EDGE)) begin
      fail($sformatf(
           "lone warp issued %0d in %0d cycles, expected %0.1f plus or minus %0d",
           values.issued[0],
           values.cycles,
           expected,
           BACK_TO_BACK_EDGE
           ));
    end

    // Buffered pairs on consecutive cycles. A pair splits when its second
    // instruction collects a cycle late. Some XOR of the run reads two
    // sources on one bank (one instruction in 12 with four banks, one in 24
    // with eight), so the share stays below one.
    share = window_dispatches < 2 ? 0.0 : real'(pairs) / (real'(window_dispatches) / 2.0);
    $display(
        "[%0d] %0d dispatches seen, %0d one cycle after another, %0.3f of the pairs (bound %0.2f)",
        cycle, window_dispatches, pairs, share, BACK_TO_BACK_PAIR_SHARE);
    if (share < BACK_TO_BACK_PAIR_SHARE) begin
      fail($sformatf(
           "only %0.3f of the pairs dispatched on consecutive cycles, below %0.2f",
           share,
           BACK_TO_BACK_PAIR_SHARE
           ));
    end

    wait_kernel();
    finish_test();
  endtask

  // ==========================================================================
  // Dependencies, redirects and faults
  // ==========================================================================

  task automatic test_issue_dependent_chain();
    knobs_fast();
    alu_latency      = 1;
    sfu_latency_min  = 2;
    sfu_latency_max  = 6;
    ldst_accept_max  = 1;
    ldst_reject_pct  = 0;
    ldst_latency_min = 2;
    ldst_latency_max = 6;
    run_to_end(kernel_dependent_chain(2 * NUM_SCHED, NUM_BANKS));
  endtask

  task automatic test_redirect_in_select();
    knobs_fast();
    run_to_end(kernel_redirect_in_select(NUM_SCHED, NUM_BANKS));
  endtask

  task automatic test_fault_while_selected();
    knobs_fast();
    run_to_end(kernel_fault_while_selected(NUM_SCHED, NUM_BANKS));
  endtask

  // ==========================================================================
  // Launch while others issue
  // ==========================================================================

  task automatic test_launch_in_select();
    yws_kernel job;
    knobs_fast();
    job = kernel_launch_in_select(NUM_BANKS, 8, 12);
    use_kernel(job);
    read_plusargs();
    reset_leave();
    tb_top.u_cta.run(job);
    wait_kernel();
    $display("[%0d] longest run of launches on consecutive cycles %0d", cycle, launch_streak_max);
    if (launch_streak_max < 8) fail("launches never ran on consecutive cycles");
    check_launch_fetch();
    finish_test();
  endtask

  // ==========================================================================
  // Reset while issuing
  // ==========================================================================

  task automatic wait_issue_streak();
    int waited;
    bit every_port;
    waited = 0;
    forever begin
      every_port = 1;
      for (int port = 0; port < NUM_SCHED; port++) begin
        if (dispatch_streak[port] < ISSUE_STREAK) every_port = 0;
      end
      if (every_port) break;
      if (waited++ > 30_000) fail("never a dispatch on every cycle");
      @(posedge clk);
    end
  endtask

  // An APB read waits in reset and must complete on the first edge after it
  task automatic first_cycle_read();
    logic [31:0] data;
    logic        error;
    tb_top.u_apb.read(ADDR_CTRL, data, error);
    if (tb_top.u_apb.access_edge != env_first_edge) begin
      fail($sformatf(
           "APB read completed at edge %0d, first edge out of reset %0d",
           tb_top.u_apb.access_edge,
           env_first_edge
           ));
    end
    if (error !== 1'b0 || data !== CTRL_COUNT_ENABLE) begin
      fail($sformatf("APB read of CTRL in the first cycle: %h, PSLVERR %b", data, error));
    end
  endtask

  task automatic test_reset_in_issue();
    yws_kernel job;
    int        warps;
    warps = 16 * NUM_SCHED;
    knobs_fast();
    job = kernel_reset_in_issue(warps, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();

    for (int round = 0; round < RESET_ROUNDS; round++) begin
      tb_top.u_cta.run(job);
      wait_cycles(pick_range(100, 600));
      wait_issue_streak();
      $display("[%0d] reset with every port dispatching, %0d items in flight", cycle,
               total_pending());
      reset_enter();
      tb_top.u_cta.run(job);
      fork
        first_cycle_read();
      join_none
      wait_cycles(pick_range(1, 6));
      reset_leave();
      check_first_launch();
      wait fork;
    end

    wait_kernel();
    check_launch_fetch();
    finish_test();
  endtask

  // ==========================================================================
  // Reset with every port busy
  // ==========================================================================

  localparam int RESET_BUSY_WARPS = 44;
  localparam int RESET_BUSY_LENGTH = 300;
  localparam int RESET_BUSY_HOLD_LIMIT = 5_000;
  localparam int RESET_BUSY_ALIGN_LIMIT = 5_000;

  bit     apb_stream_on;
  bit     apb_stream_done;
  longint apb_stream_edge;

  // Reads of CTRL back to back until stopped. The read in flight when the
  // stream stops still completes.
  task automatic apb_stream();
    logic [31:0] data;
    logic        error;
    apb_stream_done = 0;
    while (apb_stream_on) begin
      tb_top.u_apb.read(ADDR_CTRL, data, error);
      if (error !== 1'b0 || data !== CTRL_COUNT_ENABLE) begin
        fail($sformatf("APB read of CTRL: %h, PSLVERR %b", data, error));
      end
      apb_stream_edge = tb_top.u_apb.access_edge;
    end
    apb_stream_done = 1;
  endtask

  // The condition sampled by the reset cover point of the testbench
  function automatic bit every_port_busy();
    return (tb_top.cta_ws_launch_valid_x && tb_top.ws_cta_retire_valid_x &&
            |tb_top.ws_fe_req_valid_f && |tb_top.fe_ws_rsp_valid_r &&
            |(tb_top.ws_alu_valid_d | tb_top.ws_sfu_valid_d | tb_top.ws_ldst_valid_d) &&
            |tb_top.ldst_ws_accept_valid_d && |tb_top.pipe_ws_wb_valid_w &&
            tb_top.apb_ws_psel_x) === 1'b1;
  endfunction

  // A launch into the busy slot of a finished warp whose retire is refused
  function automatic bit slow_ports_held();
    return (tb_top.cta_ws_launch_valid_x && !tb_top.ws_cta_launch_ready_x &&
            tb_top.ws_cta_retire_valid_x && !tb_top.cta_ws_retire_ready_x) === 1'b1;
  endfunction

  // The launch and retire ports are held busy, an APB read stream keeps
  // the select high, and reset is asserted in the first cycle in which the
  // pulsed ports line up with an APB setup phase. The values are checked
  // where reset_enter asserts reset, two time units after the clock edge,
  // and they hold until the next falling clock edge, so the cover point
  // samples the same values. A read caught in its setup phase has its
  // access phase in reset and must complete in the first cycle after it.
  task automatic test_reset_busy();
    yws_kernel job;
    int        retire_ready;
    int        waited;
    int        aligned;

    job = kernel_reset_busy(RESET_BUSY_WARPS, RESET_BUSY_LENGTH, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    retire_ready     = retire_ready_pct;
    retire_ready_pct = 0;
    reset_leave();
    tb_top.u_cta.run(job);

    // Slow ports
    waited = 0;
    while (!slow_ports_held()) begin
      if (waited++ > RESET_BUSY_HOLD_LIMIT) fail("launch and retire ports never held busy");
      @(posedge clk);
    end
    $display("[%0d] launch waiting on a busy slot, retire refused, after %0d cycles", cycle,
             waited);

    // Pulsed ports and the APB select
    apb_stream_on = 1;
    fork
      apb_stream();
    join_none
    aligned = 0;
    forever begin
      @(posedge clk);
      #2;
      if (!slow_ports_held()) fail("launch or retire port let go while waiting");
      if (every_port_busy() && tb_top.apb_ws_penable_x === 1'b0) break;
      if (aligned++ > RESET_BUSY_ALIGN_LIMIT) begin
        fail($sformatf("every port never busy at once in %0d cycles", RESET_BUSY_ALIGN_LIMIT));
      end
    end
    $display("[%0d] every port busy after %0d cycles, %0d items in flight", cycle, aligned,
             total_pending());
    apb_stream_on = 0;
    reset_apply();

    // Relaunch and a read in the first cycle after reset
    retire_ready_pct = retire_ready;
    tb_top.u_cta.run(job);
    wait_cycles(pick_range(1, 6));
    reset_leave();
    check_first_launch();
    wait (apb_stream_done);
    if (apb_stream_edge != env_first_edge) begin
      fail($sformatf(
           "APB read in reset completed at edge %0d, first edge out of reset %0d",
           apb_stream_edge,
           env_first_edge
           ));
    end

    wait_kernel();
    finish_test();
  endtask

  // ==========================================================================
  // Collector unit reuse
  // ==========================================================================

  task automatic test_unit_reuse();
    yws_kernel job;
    counters_t values;
    real       held;
    real       turnover;
    int        warps;
    warps = 3 * NUM_CU > NUM_WARPS ? NUM_WARPS : 3 * NUM_CU;
    knobs_scarce_credits(2);
    job = kernel_unit_pressure("unit_reuse", warps, NUM_SCHED, -1, 150, 150, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();
    tb_top.u_cta.run(job);
    gap_watch = 1;

    wait_cycles(1_000);
    counters_restart();
    wait_cycles(UNIT_WINDOW);
    counters_freeze(values);
    if (tb_top.u_cta.done()) fail("kernel finished inside the measured window");
    held = real'(values.held[0] + values.held[1]) / real'(values.cycles);
    $display("[%0d] mean collector units held %0.3f of %0d, ISSUED %0d %0d in %0d cycles", cycle,
             held, NUM_CU, values.issued[0], values.issued[1], values.cycles);
    if (values.held[0] + values.held[1] > NUM_CU * values.cycles) begin
      fail("more collector units held than exist");
    end
    // A freed unit is offered from the next cycle, so every instruction that
    // leaves its unit costs that unit one idle cycle. With every unit wanted,
    // the mean held stays within one unit of the pool less that turnover.
    turnover = real'(values.issued[0] + values.issued[1]) / real'(values.cycles);
    if (held < real'(NUM_CU - 1) - turnover) begin
      fail($sformatf(
           "only %0.3f units held on average at a turnover of %0.3f per cycle, the units were not kept busy",
           held,
           turnover
           ));
    end

    wait_kernel();
    gap_watch = 0;
    for (int port = 0; port < NUM_SCHED; port++) begin
      $display("[%0d] port %0d longest gap between dispatches %0d cycles", cycle, port,
               dispatch_gap_max[port]);
      if (dispatch_gap_max[port] > DISPATCH_GAP_LIMIT) begin
        fail($sformatf("port %0d went %0d cycles without a dispatch", port, dispatch_gap_max[port]
             ));
      end
    end
    finish_test();
  endtask

  // Scheduler 1 runs short programs, so scheduler 0 first contests every
  // unit and then has all of them to itself
  task automatic test_dual_contested_unit();
    yws_kernel job;
    counters_t values;
    int        windows_both;
    int        windows_alone;
    real       mean;
    real       mean_max      [MAX_PORTS];
    real       alone_max;
    int        issued_min    [MAX_PORTS];
    int        live_start    [MAX_PORTS];

    if (NUM_SCHED != 2) fail("dual_contested_unit needs the dual variant");
    knobs_scarce_credits(1);
    job = kernel_unit_pressure("dual_contested_unit", 32, NUM_SCHED, 1, 260, 80, NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();
    tb_top.u_cta.run(job);
    windows_both  = 0;
    windows_alone = 0;
    alone_max     = 0.0;
    mean_max      = '{default: 0.0};
    issued_min    = '{default: 1_000_000};
    wait_cycles(200);

    while (!tb_top.u_cta.done()) begin
      for (int port = 0; port < NUM_SCHED; port++) live_start[port] = live_on_port(port);
      counters_restart();
      wait_cycles(CONTEST_WINDOW);
      counters_freeze(values);
      if (values.cycles == 0) fail("CYCLES did not count");

      for (int port = 0; port < NUM_SCHED; port++) begin
        mean = real'(values.held[port]) / real'(values.cycles);
        if (mean > mean_max[port]) mean_max[port] = mean;
        if (values.held[port] > SCHED_UNIT_CAP * values.cycles) begin
          fail($sformatf(
               "scheduler %0d held %0.3f units on average over %0d cycles, cap %0d",
               port,
               mean,
               values.cycles,
               SCHED_UNIT_CAP
               ));
        end
      end
      if (values.held[0] + values.held[1] > NUM_CU * values.cycles) begin
        fail("more collector units held than exist");
      end

      if (live_start[0] > 0 && live_start[1] > 0 && live_on_port(
              0
          ) > 0 && live_on_port(
              1
          ) > 0) begin
        windows_both++;
        for (int port = 0; port < NUM_SCHED; port++) begin
          if (int'(values.issued[port]) < issued_min[port]) begin
            issued_min[port] = int'(values.issued[port]);
          end
          if (values.issued[port] == 0) begin
            fail($sformatf("scheduler %0d issued nothing in a contested window", port));
          end
        end
      end else if (live_start[1] == 0 && live_on_port(0) > 0) begin
        windows_alone++;
        mean = real'(values.held[0]) / real'(values.cycles);
        if (mean > alone_max) alone_max = mean;
      end
    end

    $display("[%0d] %0d contested windows, %0d with scheduler 0 alone", cycle, windows_both,
             windows_alone);
    $display("[%0d] highest window mean held %0.3f / %0.3f (cap %0d), alone %0.3f", cycle,
             mean_max[0], mean_max[1], SCHED_UNIT_CAP, alone_max);
    $display("[%0d] fewest instructions issued in a contested window %0d / %0d", cycle,
             issued_min[0], issued_min[1]);
    if (windows_both < 3 || windows_alone < 3) fail("too few contested or lone windows");
    if (alone_max <= real'(NUM_CU / NUM_SCHED)) begin
      fail($sformatf(
           "scheduler 0 alone held at most %0.3f units, the cap was never contested", alone_max));
    end
    finish_test();
  endtask

  // ==========================================================================
  // Register file filled to its last row
  // ==========================================================================

  localparam int MAX_REG_COUNT = 256;
  localparam int FULL_COUNTS[10] = '{256, 1, 5, 255, 37, 256, 3, 130, 256, 200};
  localparam int FULL_WARP_STEP = 29;

  // Every register is written, read back twice and one goes through memory.
  // The store's address and data share a bank. With overrun set the warp
  // ends by naming r255, which a count of 255 does not hold.
  function automatic void fill_registers(yws_builder code, int count, int warp, bit overrun);
    int data;

    // Write
    code.put(alu(ALU_LANEID, 0, -1, -1, -1, '0));
    for (int r = 1; r < count; r++) begin
      if (r % 5 == 0) code.put(sfu(SFU_ROT, r, 0, r - 1, -1));
      else code.addi(r, 0, word_t'(r * 32'h0001_0003) ^ (word_t'(warp) << 24));
    end

    // Read back, downwards then across the rows
    for (int r = count - 1; r >= 1; r--) code.op2(ALU_XOR, r, r, r - 1);
    for (int r = 1; r < count; r++) code.op2(ALU_ADD, r, r, (r * 97 + 13) % count);

    // Through memory
    data = ((count - 2) / NUM_BANKS) * NUM_BANKS;
    if (data < 0) data = 0;
    code.store(0, data, 32'h40);
    if (count >= 2) begin
      code.load(count - 1, 0, 32'h40);
      code.op2(ALU_ADD, count - 1, count - 1, data);
    end
    code.store(0, count - 1, 32'h80);
    if (overrun) code.put(alu(ALU_ADD, 1, 255, 0, -1, '0));
    code.exit_warp();
  endfunction

  // The first warp takes the last rows with 256 registers, the others pack
  // the rows below it with no gap, the last of them cut to fit exactly
  function automatic yws_kernel kernel_regfile_full();
    yws_kernel  job;
    yws_rng     rng;
    yws_builder code;
    launch_t    launch;
    int         counts   [$];
    int         bases    [$];
    int         top_rows;
    int         row;
    int         index;

    job      = new("regfile_full");
    rng      = new(32'h0000_F011);
    top_rows = rows_per_warp(MAX_REG_COUNT, NUM_BANKS);
    counts.push_back(MAX_REG_COUNT);
    bases.push_back(BANK_ROWS - top_rows);
    row   = 0;
    index = 0;
    while (row < BANK_ROWS - top_rows) begin
      int count;
      int left;
      left  = BANK_ROWS - top_rows - row;
      count = FULL_COUNTS[index%$size(FULL_COUNTS)];
      if (rows_per_warp(count, NUM_BANKS) > left) count = left * NUM_BANKS;
      counts.push_back(count);
      bases.push_back(row);
      row += rows_per_warp(count, NUM_BANKS);
      index++;
    end

    foreach (counts[i]) begin
      int warp;
      warp = (i * FULL_WARP_STEP + NUM_WARPS - 1) % NUM_WARPS;
      code = new(job.prog, REGION_STRIDE * pc_t'(i + 1), rng);
      fill_registers(code, counts[i], warp, counts[i] == MAX_REG_COUNT - 1);
      launch = make_launch(warp, 0, counts.size(), code.start, FULL_MASK, counts[i], NUM_BANKS);
      launch.reg_base = row_t'(bases[i]);
      job.launches.push_back(launch);
      $display("[%0d] warp %0d: %0d registers from row %0d", cycle, warp, counts[i], bases[i]);
    end
    return job;
  endfunction

  task automatic test_regfile_full();
    ldst_reject_mode      = REJECT_ALL_N;
    ldst_reject_all_times = 3;
    run_to_end(kernel_regfile_full());
  endtask

  // ==========================================================================
  // Protocol errors dropped without effect
  // ==========================================================================

  localparam int PERR_TARGET = 0;
  localparam int PERR_SLOW = 2;
  localparam int PERR_BRIEF = 4;
  localparam int PERR_UNUSED = 46;
  localparam int PERR_HOLD = 1_500;
  localparam int PERR_SLOW_LENGTH = 400;
  localparam int PERR_LATENCY = 200;
  localparam int PERR_SETTLE = 20;
  localparam int PERR_QUIET = 100;
  localparam int PERR_WAIT_LIMIT = 5_000;
  localparam int PERR_SLOW_MARGIN = 40;

  pc_t perr_target_bar;
  pc_t perr_slow_bar;
  bit  credit_watch;
  bit  credit_drained  [MAX_PORTS][NUM_PIPES];

  // The block held no credit of the pipe at some edge
  always @(posedge clk) begin
    if (credit_watch && ws_env_rst_n === 1'b1) begin
      for (int port = 0; port < NUM_SCHED; port++) begin
        for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
          if (pipe_ports[port][pipe].outstanding == 0) credit_drained[port][pipe] = 1;
        end
      end
    end
  end

  // The brief warp runs first in rows that the target takes after it
  // retires. The target waits at a barrier for the slow warps, one per
  // scheduler, whose instructions have no destination.
  function automatic yws_kernel kernel_perr_dropped();
    yws_directed directed;
    yws_builder  brief;
    yws_builder  target;
    yws_builder  slow;
    launch_t     launch;
    directed = new("perr_dropped", NUM_BANKS);

    brief = directed.region();
    brief.store(R_LANE, R_WORK, 32'h10);
    brief.exit_warp();

    // Every register read after the barrier, then every entry used
    target = directed.region();
    perr_target_bar = target.pc;
    target.barrier();
    for (int r = 0; r < REG_COUNT; r += 2) target.put(alu(ALU_ADD, -1, r, r + 1, -1, '0));
    for (int i = 0; i < 2 * PWT_ENTRIES; i++) target.addi(R_WORK + i, R_WORK + i, word_t'(i + 1));
    for (int r = 0; r < REG_COUNT; r += 2) target.put(alu(ALU_XOR, -1, r, r + 1, -1, '0));
    target.store(R_LANE, R_WORK, 32'h20);
    target.exit_warp();

    slow = directed.region();
    for (int i = 0; i < PERR_SLOW_LENGTH; i++) begin
      slow.put(alu(ALU_ADD, -1, R_WORK + i % 8, R_LANE, -1, '0));
    end
    for (int i = 0; i < PERR_SLOW_LENGTH; i++) begin
      slow.put(sfu(SFU_ROT, -1, R_WORK + i % 8, R_LANE, -1));
    end
    perr_slow_bar = slow.pc;
    slow.barrier();
    slow.store(R_LANE, R_WORK, 32'h30);
    slow.exit_warp();

    launch = make_launch(PERR_BRIEF, 1, 1, brief.start, FULL_MASK, REG_COUNT, NUM_BANKS);
    launch.reg_base = '0;
    directed.kernel.launches.push_back(launch);
    directed.launch(PERR_TARGET, 0, 1 + NUM_SCHED, target);
    for (int port = 0; port < NUM_SCHED; port++) begin
      directed.launch(PERR_SLOW + port, 0, 1 + NUM_SCHED, slow);
    end
    return directed.kernel;
  endfunction

  task automatic expect_perr(int count, perr_e kind);
    logic [31:0] data;
    tb_top.u_apb.read_ok(ADDR_PERR_INFO, data);
    $display("[%0d] PERR_INFO %h, expected %0d errors of kind %0d", cycle, data, count, kind);
    if (data[31] !== 1'b1 || data[15:0] !== 16'(count) || data[17:16] !== kind) begin
      fail($sformatf("PERR_INFO %h, expected valid, count %0d and kind %0d", data, count, kind));
    end
  endtask

  task automatic perr_clear();
    tb_top.u_apb.write_ok(ADDR_CTRL, CTRL_COUNT_ENABLE | CTRL_FAULT_CLEAR);
    tb_top.u_apb.read_expect(ADDR_PERR_INFO, 32'h0);
  endtask

  task automatic credit_over(int port, int pipe);
    int taken;
    int waited;
    taken = over_credits[port][pipe];
    pipe_ports[port][pipe].over_left = 1;
    waited = 0;
    while (over_credits[port][pipe] == taken) begin
      if (waited++ > PERR_WAIT_LIMIT)
        fail($sformatf("port %0d pipe %0d never held 31 credits", port, pipe));
      @(posedge clk);
    end
    wait_cycles(PERR_SETTLE);
  endtask

  task automatic stray_accept(int port);
    int taken;
    int waited;
    taken = stray_accepts[port];
    stray_accept_left[port] = 1;
    waited = 0;
    while (stray_accepts[port] == taken) begin
      if (waited++ > PERR_WAIT_LIMIT) fail($sformatf("port %0d never free of LDST requests", port));
      @(posedge clk);
    end
    wait_cycles(PERR_SETTLE);
  endtask

  task automatic stray_writeback(int port, int pipe, int warp, int tag, int dst);
    wb_t wb;
    int  taken;
    int  waited;
    wb.warp = warp_t'(warp);
    wb.tag  = tag_t'(tag);
    wb.dst  = reg_t'(dst);
    wb.mask = '1;
    for (int lane = 0; lane < NUM_LANES; lane++) wb.data[lane] = $urandom();
    taken = stray_writebacks[port][pipe];
    $display("[%0d] stray writeback port %0d pipe %0d warp %0d tag %0d r%0d", cycle, port, pipe,
             warp, tag, dst);
    pipe_ports[port][pipe].inject_writeback(wb);
    waited = 0;
    while (stray_writebacks[port][pipe] == taken) begin
      if (waited++ > PERR_WAIT_LIMIT)
        fail($sformatf("port %0d pipe %0d stray writeback never taken", port, pipe));
      @(posedge clk);
    end
    wait_cycles(PERR_SETTLE);
  endtask

  // The target is quiet at its barrier, with every instruction ahead of it
  // dispatched and written back
  function automatic bit target_quiet();
    yws_warp_state w;
    w = model.warps[PERR_TARGET];
    return w != null && w.pc >= perr_target_bar && !w.expect_pending() && w.ldst_state == LDST_NONE;
  endfunction

  task automatic test_perr_dropped();
    yws_kernel job;
    int        count;
    int        waited;

    knobs_fast();
    alu_credits        = MAX_CREDITS;
    sfu_credits        = MAX_CREDITS;
    ldst_credits       = MAX_CREDITS;
    job                = kernel_perr_dropped();
    hold_launch_index  = 1;
    hold_launch_count  = 1 + NUM_SCHED;
    hold_launch_cycles = PERR_HOLD;
    use_kernel(job);
    read_plusargs();
    reset_leave();

    // Credit above the limit, one pipe at a time
    count = 0;
    for (int port = 0; port < NUM_SCHED; port++) begin
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        credit_over(port, pipe);
        count++;
        expect_perr(count, PERR_CREDIT_OVER);
      end
    end
    perr_clear();

    // Accepts with the block idle
    count = 0;
    for (int port = 0; port < NUM_SCHED; port++) begin
      for (int i = 0; i < 3; i++) begin
        stray_accept(port);
        count++;
      end
    end
    expect_perr(count, PERR_ACCEPT_NONE);
    perr_clear();

    // Brief warp retired before the target takes its rows
    tb_top.u_cta.run(job);
    waited = 0;
    while (tb_top.u_cta.run_retired < 1) begin
      if (waited++ > PERR_HOLD) fail("brief warp not retired within the launch hold");
      @(posedge clk);
    end
    if (tb_top.u_cta.run_launched != 1) fail("target launched before the brief warp retired");

    waited = 0;
    while (!target_quiet()) begin
      if (waited++ > PERR_WAIT_LIMIT)
        fail("target never reached its barrier with no write pending");
      @(posedge clk);
    end
    // Writebacks already taken may still wait in the write FIFOs, and a
    // stray one must not reach the block before they are written
    wait_cycles(PERR_QUIET);
    $display("[%0d] target quiet at its barrier", cycle);

    // From here the slow warps hold every ALU and SFU credit for a while,
    // so a credit counted above the limit would show as a dispatch without one
    alu_latency     = PERR_LATENCY;
    sfu_latency_min = PERR_LATENCY;
    sfu_latency_max = PERR_LATENCY;
    credit_watch    = 1;

    // Writebacks to free entries: the target's, the retired brief warp's,
    // whose rows the target holds, and a slot never launched on every port
    count           = 0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int tag = 0; tag < PWT_ENTRIES; tag++) begin
        stray_writeback(0, pipe, PERR_TARGET, tag, (tag * 7 + pipe * 13) % REG_COUNT);
        count++;
      end
      stray_writeback(0, pipe, PERR_BRIEF, pipe, (pipe * 11 + 5) % REG_COUNT);
      count++;
      for (int port = 0; port < NUM_SCHED; port++) begin
        stray_writeback(port, pipe, PERR_UNUSED + port, pipe + 2, (pipe * 17 + 3) % REG_COUNT);
        count++;
      end
    end
    expect_perr(count, PERR_WB_FREE_ENTRY);
    perr_clear();

    // Accepts while the slow warps issue
    count = 0;
    for (int port = 0; port < NUM_SCHED; port++) begin
      for (int i = 0; i < 2; i++) begin
        stray_accept(port);
        count++;
      end
    end
    expect_perr(count, PERR_ACCEPT_NONE);
    perr_clear();

    // The barrier must still be closed, or the target may have taken an
    // entry that a stray writeback named
    for (int port = 0; port < NUM_SCHED; port++) begin
      yws_warp_state w;
      w = model.warps[PERR_SLOW+port];
      if (w == null || w.pc + PERR_SLOW_MARGIN > perr_slow_bar) begin
        fail("slow warp near its barrier before the strays were checked");
      end
    end

    wait_kernel();
    for (int port = 0; port < NUM_SCHED; port++) begin
      for (int pipe = PIPE_ALU; pipe <= PIPE_SFU; pipe++) begin
        if (!credit_drained[port][pipe]) begin
          fail($sformatf("port %0d pipe %0d never used all 31 credits", port, pipe));
        end
      end
    end
    finish_test();
  endtask

  // ==========================================================================
  // CTA slot reused with other sizes
  // ==========================================================================

  localparam int REUSE_CTA = 7;
  localparam int REUSE_HOLD = 1_500;
  localparam int REUSE_LEAVERS = 6;
  localparam int REUSE_PARTIAL = 6;
  localparam int REUSE_PARTNER_STEP = 7;
  localparam int REUSE_MARGIN = 20;

  pc_t reuse_bar_pc[3][NUM_WARPS];
  pc_t reuse_last_bar;

  // Kinds of phase-three warp
  localparam int REUSE_EXCHANGE = 0;
  localparam int REUSE_LEAVE = 1;
  localparam int REUSE_SPLIT = 2;

  // Each warp stores its shared row, and after the barrier loads its
  // partner's row. A leaving warp stores and exits before any barrier, a
  // split warp loses its upper lanes to EXIT first.
  function automatic yws_builder reuse_program(yws_directed directed, int warp, int partner,
                                               word_t base, int kind);
    yws_builder code;
    pc_t        branch_pc;
    code = directed.region();
    code.addi(30, R_LANE, base + word_t'(warp * NUM_LANES));
    code.put(sfu(SFU_HASH, 31, R_LANE, R_WARP, R_ONE));
    code.put(ldst(LDST_STORE_SHARED, -1, 30, 31, '0));
    if (kind == REUSE_LEAVE) begin
      code.exit_warp();
      return code;
    end
    if (kind == REUSE_SPLIT) begin
      code.cond_below(R_COND, NUM_LANES / 2);
      branch_pc = code.branch(R_COND);
      code.exit_warp();
      code.patch(branch_pc, code.pc, code.pc);
    end
    reuse_last_bar = code.pc;
    code.barrier();
    code.addi(32, R_LANE, base + word_t'(partner * NUM_LANES));
    code.put(ldst(LDST_LOAD_SHARED, 33, 32, -1, '0));
    code.op2(ALU_XOR, 34, 33, 31);
    code.store(R_LANE, 34, 32'h90);
    code.barrier();
    code.work(2);
    code.exit_warp();
    return code;
  endfunction

  // Three kernels on one program image, all in one CTA slot: two warps,
  // then three with the last launched late, then 48 with some gone before
  // the barrier and the last two launched late
  function automatic yws_kernel kernel_cta_reuse(output yws_kernel phases[3]);
    yws_directed directed;
    yws_builder  code;
    int          trio     [3];
    directed = new("cta_reuse", NUM_BANKS);
    foreach (phases[i]) begin
      phases[i]      = new($sformatf("cta_reuse phase %0d", i + 1));
      phases[i].prog = directed.kernel.prog;
      for (int w = 0; w < NUM_WARPS; w++) reuse_bar_pc[i][w] = '0;
    end

    for (int w = 0; w < 2; w++) begin
      code = reuse_program(directed, w, 1 - w, 32'h200, REUSE_EXCHANGE);
      phases[0].launches.push_back(make_launch(
                                   w, REUSE_CTA, 2, code.start, FULL_MASK, REG_COUNT, NUM_BANKS));
    end

    trio = '{0, 1, 5};
    foreach (trio[i]) begin
      code = reuse_program(directed, trio[i], trio[(i+1)%3], 32'h400, REUSE_EXCHANGE);
      reuse_bar_pc[1][trio[i]] = reuse_last_bar;
      phases[1].launches.push_back(
          make_launch(trio[i], REUSE_CTA, 3, code.start, FULL_MASK, REG_COUNT, NUM_BANKS));
    end

    for (int w = 0; w < NUM_WARPS; w++) begin
      int kind;
      kind = w < REUSE_LEAVERS ? REUSE_LEAVE : w < REUSE_LEAVERS + REUSE_PARTIAL ? REUSE_SPLIT :
          REUSE_EXCHANGE;
      code = reuse_program(directed, w, (w + REUSE_PARTNER_STEP) % NUM_WARPS, 32'h800, kind);
      if (kind == REUSE_EXCHANGE) reuse_bar_pc[2][w] = reuse_last_bar;
      phases[2].launches.push_back(
          make_launch(w, REUSE_CTA, NUM_WARPS, code.start, FULL_MASK, REG_COUNT, NUM_BANKS));
    end
    return directed.kernel;
  endfunction

  // Before the held launches go, some warp already waits at the barrier
  task automatic check_waiting(int phase, int held_first);
    int waiting;
    while (cycle < tb_top.u_cta.run_start + longint'(REUSE_HOLD - REUSE_MARGIN)) @(posedge clk);
    waiting = 0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (reuse_bar_pc[phase][w] != '0 && model.warps[w] != null &&
          model.warps[w].pc >= reuse_bar_pc[phase][w]) begin
        waiting++;
      end
    end
    $display("[%0d] %0d warps at the barrier before the late launch", cycle, waiting);
    if (waiting == 0) fail("no warp waited at the barrier for the late launch");
    if (tb_top.u_cta.live[held_first]) fail("held warp launched before its hold ended");
  endtask

  task automatic test_cta_reuse();
    yws_kernel job;
    yws_kernel phases[3];
    job = kernel_cta_reuse(phases);
    use_kernel(job);
    read_plusargs();
    reset_leave();

    tb_top.u_cta.run(phases[0]);
    wait_kernel();
    $display("[%0d] two-warp CTA done", cycle);

    hold_launch_index  = 2;
    hold_launch_count  = 1;
    hold_launch_cycles = REUSE_HOLD;
    tb_top.u_cta.run(phases[1]);
    check_waiting(1, 5);
    wait_kernel();
    $display("[%0d] three-warp CTA done", cycle);

    hold_launch_index = NUM_WARPS - 2;
    hold_launch_count = 2;
    tb_top.u_cta.run(phases[2]);
    check_waiting(2, NUM_WARPS - 2);
    wait_kernel();
    $display("[%0d] %0d-warp CTA done", cycle, NUM_WARPS);
    finish_test();
  endtask

  // ==========================================================================
  // Branches reconverging at the base context
  // ==========================================================================

  // Region one nests two such branches, every path ending in EXIT. In region
  // two taken lanes retry the branch, so its path entry is pushed at depth
  // 0 and then merged. In region three the branch sits in an else arm, so
  // its reconvergence entry names the reserved PC and must be popped empty.
  function automatic yws_kernel kernel_div_base_rpc();
    yws_directed directed;
    yws_builder  code;
    pc_t         outer_pc;
    pc_t         inner_pc;
    pc_t         taken_pc;
    pc_t         head_pc;
    pc_t         skip_pc;
    pc_t         else_pc;
    pc_t         end_pc;
    directed = new("div_base_rpc", NUM_BANKS);

    code = directed.region();
    code.cond_pattern(R_COND, 32'h5A5A_0FF0);
    code.cond_pattern(R_TEMP2, 32'h3333_CCCC);
    outer_pc = code.branch(R_COND);
    code.work(2);
    code.store(R_LANE, R_WORK, 32'h10);
    code.exit_warp();
    code.patch(outer_pc, code.pc, RPC_BASE);
    code.work(2);
    inner_pc = code.branch(R_TEMP2);
    code.work(1);
    code.store(R_LANE, R_WORK + 1, 32'h11);
    code.exit_warp();
    code.patch(inner_pc, code.pc, RPC_BASE);
    code.work(1);
    code.store(R_LANE, R_WORK + 2, 32'h12);
    code.exit_warp();
    directed.launch(0, 0, 6, code);
    directed.launch(1, 0, 6, code, 32'hF0F0_F0F1);

    // Lane l passes the branch (l mod 4) + 1 times
    code = directed.region();
    code.mov(R_COUNTER, 0);
    code.mov(R_TEMP3, 3);
    code.op2(ALU_AND, R_TEMP3, R_LANE, R_TEMP3);
    code.addi(R_TEMP3, R_TEMP3, 1);
    head_pc = code.pc;
    code.addi(R_COUNTER, R_COUNTER, 1);
    code.work(1);
    code.op2(ALU_SLT, R_COND, R_COUNTER, R_TEMP3);
    taken_pc = code.branch(R_COND);
    code.patch(taken_pc, head_pc, RPC_BASE);
    code.op2(ALU_ADD, 30, R_COUNTER, R_LANE);
    code.work(1);
    code.store(R_LANE, 30, 32'h20);
    code.exit_warp();
    directed.launch(2, 0, 6, code);
    directed.launch(3, 0, 6, code, 32'h0000_FFF0);

    code = directed.region();
    code.cond_below(R_COND, 20);
    code.cond_pattern(R_TEMP2, 32'h000A_5A5A);
    outer_pc = code.branch(R_COND);
    code.work(2);
    skip_pc  = code.emit(bra(-1, '0, '0));
    else_pc  = code.pc;
    inner_pc = code.branch(R_TEMP2);
    code.work(1);
    code.exit_warp();
    taken_pc = code.pc;
    code.work(1);
    code.exit_warp();
    end_pc = code.pc;
    code.patch(outer_pc, else_pc, end_pc);
    code.patch(skip_pc, end_pc, '0);
    code.patch(inner_pc, taken_pc, RPC_BASE);
    code.work(2);
    code.store(R_LANE, R_WORK + 3, 32'h30);
    code.exit_warp();
    directed.launch(4, 0, 6, code);
    directed.launch(5, 0, 6, code, 32'h8000_3FFF);
    return directed.kernel;
  endfunction

  task automatic test_div_base_rpc();
    run_to_end(kernel_div_base_rpc());
  endtask

  // ==========================================================================
  // Retire order
  // ==========================================================================

  localparam int RETIRE_WARPS[12] = '{3, 7, 10, 14, 20, 21, 29, 33, 38, 40, 44, 47};
  localparam int RETIRE_STEP = 12;
  localparam int RETIRE_SETTLE = 200;
  localparam int RETIRE_WAIT_LIMIT = 30_000;

  int retire_order [$];
  bit retire_watch;

  always @(posedge clk) begin
    if (retire_watch && ws_env_rst_n === 1'b1 && tb_top.ws_cta_retire_valid_x === 1'b1 &&
        tb_top.cta_ws_retire_ready_x === 1'b1) begin
      retire_order.push_back(int'(tb_top.ws_cta_retire_x.warp));
    end
  end

  // Higher warps run shorter programs, so they finish first, and every
  // other warp ends on a register-range fault
  function automatic yws_kernel kernel_retire_order();
    yws_directed directed;
    yws_builder  code;
    directed = new("retire_order", NUM_BANKS);
    foreach (RETIRE_WARPS[i]) begin
      code = directed.region();
      code.work(8 + ($size(RETIRE_WARPS) - 1 - i) * RETIRE_STEP);
      code.store(R_LANE, R_WORK, 32'h50);
      if (i % 2 == 1) code.put(alu(ALU_ADD, R_WORK, R_WORK, REG_COUNT + i, -1, '0));
      code.exit_warp();
      directed.launch(RETIRE_WARPS[i], 0, $size(RETIRE_WARPS), code);
    end
    return directed.kernel;
  endfunction

  // Every warp ended and drained as far as the ports show
  function automatic bit every_warp_ended();
    foreach (model.warps[slot]) begin
      yws_warp_state w;
      w = model.warps[slot];
      if (w == null) continue;
      model.advance(w);
      if (!w.done || w.expect_pending() || w.ldst_state != LDST_NONE) return 0;
    end
    return total_pending() == 0;
  endfunction

  task automatic test_retire_order();
    yws_kernel job;
    retire_t   held;
    int        waited;

    job = kernel_retire_order();
    use_kernel(job);
    read_plusargs();
    retire_ready_pct = 0;
    reset_leave();
    tb_top.u_cta.run(job);

    waited = 0;
    forever begin
      if (tb_top.u_cta.run_launched == $size(RETIRE_WARPS) && every_warp_ended()) break;
      if (waited++ > RETIRE_WAIT_LIMIT) fail("warps never ended with their retires refused");
      @(posedge clk);
    end
    wait_cycles(RETIRE_SETTLE);
    if (tb_top.ws_cta_retire_valid_x !== 1'b1) fail("no retire record offered");
    held = tb_top.ws_cta_retire_x;
    $display("[%0d] every warp ended, warp %0d offered", cycle, held.warp);

    // The record offered first stays first, the others follow lowest first
    retire_watch     = 1;
    retire_ready_pct = 100;
    wait_kernel();
    @(negedge clk);
    $display("[%0d] retire order %p", cycle, retire_order);
    if (retire_order.size() != $size(RETIRE_WARPS)) begin
      fail($sformatf("%0d retires seen, %0d launched", retire_order.size(), $size(RETIRE_WARPS)));
    end
    if (retire_order[0] != int'(held.warp)) begin
      fail($sformatf("warp %0d retired first, warp %0d was offered", retire_order[0], held.warp));
    end
    for (int i = 2; i < retire_order.size(); i++) begin
      if (retire_order[i] < retire_order[i-1]) begin
        fail($sformatf(
             "warp %0d retired after warp %0d while both waited", retire_order[i], retire_order[i-1]
             ));
      end
    end
    finish_test();
  endtask

  // ==========================================================================
  // Unaligned register addresses
  // ==========================================================================

  localparam logic [11:0] UNALIGNED_READS[10] = '{
      12'h001,
      12'h002,
      12'h003,
      12'h009,
      12'h00A,
      12'h00B,
      12'h016,
      12'h01D,
      12'h042,
      12'h05F
  };
  localparam logic [11:0] UNALIGNED_WRITES[4] = '{12'h009, 12'h00A, 12'h00B, 12'h001};

  task automatic expect_unmapped(input logic write, input logic [11:0] address,
                                 input logic [31:0] value);
    logic [31:0] data;
    logic        error;
    if (write) tb_top.u_apb.write(address, value, error);
    else tb_top.u_apb.read(address, data, error);
    if (error !== 1'b1) begin
      fail($sformatf("APB %s %03h without PSLVERR", write ? "write" : "read", address));
    end
  endtask

  // Writes that would clear the counters, the fault log or COUNT_ENABLE if
  // they reached CTRL, after a kernel with two faults
  task automatic test_csr_unaligned();
    yws_kernel        job;
    logic      [31:0] fault_count;
    logic      [31:0] fault_info;
    logic      [31:0] fault_pc;
    logic      [31:0] issued;
    logic      [31:0] earlier;
    logic      [31:0] data;

    job = kernel_directed("fault_badop", NUM_BANKS);
    use_kernel(job);
    read_plusargs();
    reset_leave();
    tb_top.u_cta.run(job);
    wait_kernel();
    wait_quiet();

    tb_top.u_apb.read_ok(ADDR_FAULT_COUNT, fault_count);
    tb_top.u_apb.read_ok(ADDR_FAULT_INFO, fault_info);
    tb_top.u_apb.read_ok(ADDR_FAULT_PC, fault_pc);
    tb_top.u_apb.read_ok(ADDR_ISSUED0, issued);
    if (fault_count != 32'(faults_since_reset) || !fault_info[31] || issued == 0) begin
      fail($sformatf(
           "FAULT_COUNT %0d FAULT_INFO %h ISSUED0 %0d before the unaligned accesses",
           fault_count,
           fault_info,
           issued
           ));
    end

    foreach (UNALIGNED_READS[i]) expect_unmapped(1'b0, UNALIGNED_READS[i], '0);
    tb_top.u_apb.read_ok(ADDR_CYCLES, earlier);
    foreach (UNALIGNED_WRITES[i]) expect_unmapped(1'b1, UNALIGNED_WRITES[i], 32'hFFFF_FFFF);
    foreach (UNALIGNED_WRITES[i]) expect_unmapped(1'b1, UNALIGNED_WRITES[i], 32'h0);

    tb_top.u_apb.read_expect(ADDR_CTRL, CTRL_COUNT_ENABLE);
    tb_top.u_apb.read_ok(ADDR_CYCLES, data);
    if (data <= earlier)
      fail($sformatf("CYCLES %0d then %0d around unaligned writes", earlier, data));
    tb_top.u_apb.read_expect(ADDR_ISSUED0, issued);
    tb_top.u_apb.read_expect(ADDR_FAULT_COUNT, fault_count);
    tb_top.u_apb.read_expect(ADDR_FAULT_INFO, fault_info);
    tb_top.u_apb.read_expect(ADDR_FAULT_PC, fault_pc);
    finish_test();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic list_tests();
    string names[$];
    directed_names(names);
    $display("smoke straight reset_alone reset_mid reset_first_cycle csr perf structured");
    $display("collect_min issue_back_to_back issue_dependent_chain redirect_in_select");
    $display("launch_in_select fault_while_selected reset_in_issue reset_busy unit_reuse");
    $display("dual_contested_unit regfile_full perr_dropped cta_reuse div_base_rpc retire_order");
    $display("csr_unaligned");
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
      "collect_min": test_collect_min();
      "issue_back_to_back": test_issue_back_to_back();
      "issue_dependent_chain": test_issue_dependent_chain();
      "redirect_in_select": test_redirect_in_select();
      "launch_in_select": test_launch_in_select();
      "fault_while_selected": test_fault_while_selected();
      "reset_in_issue": test_reset_in_issue();
      "reset_busy": test_reset_busy();
      "unit_reuse": test_unit_reuse();
      "dual_contested_unit": test_dual_contested_unit();
      "regfile_full": test_regfile_full();
      "perr_dropped": test_perr_dropped();
      "cta_reuse": test_cta_reuse();
      "div_base_rpc": test_div_base_rpc();
      "retire_order": test_retire_order();
      "csr_unaligned": test_csr_unaligned();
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
