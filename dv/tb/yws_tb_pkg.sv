// ============================================================================
// yws_tb_pkg.sv : testbench handles, knobs and counters
// ============================================================================

package yws_tb_pkg;

  import yws_pkg::*;
  import yws_isa_pkg::*;
  import yws_model_pkg::*;
  import yws_prog_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int MAX_PORTS = 2;
  localparam int PIPE_ALU = 0;
  localparam int PIPE_SFU = 1;
  localparam int PIPE_LDST = 2;
  localparam int MAX_CREDITS = 31;

  // Collection latency and launch timing
  localparam int COLLECT_LATENCY_MIN = 3;
  localparam real COLLECT_LATENCY_MARGIN = 1.5;
  localparam int LAUNCH_FETCH_MIN = 2;

  // Register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_FAULT_COUNT = 12'h010;
  localparam logic [11:0] ADDR_FAULT_INFO = 12'h014;
  localparam logic [11:0] ADDR_FAULT_PC = 12'h018;
  localparam logic [11:0] ADDR_PERR_INFO = 12'h01C;
  localparam logic [11:0] ADDR_CYCLES = 12'h040;
  localparam logic [11:0] ADDR_ISSUED0 = 12'h044;
  localparam logic [11:0] ADDR_ISSUED1 = 12'h048;
  localparam logic [11:0] ADDR_COLLECT_SUM = 12'h04C;
  localparam logic [11:0] ADDR_COLLECT_COUNT = 12'h050;
  localparam logic [11:0] ADDR_BANK_CONFLICT = 12'h054;
  localparam logic [11:0] ADDR_REPLAYS = 12'h058;
  localparam logic [11:0] ADDR_UNITS_HELD0 = 12'h05C;
  localparam logic [11:0] ADDR_UNITS_HELD1 = 12'h060;

  localparam logic [31:0] CTRL_COUNT_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_COUNT_CLEAR = 32'h2;
  localparam logic [31:0] CTRL_FAULT_CLEAR = 32'h4;

  typedef enum int {
    REJECT_RANDOM      = 0,
    REJECT_ALL_BUT_ONE = 1,
    REJECT_ALL_N       = 2
  } reject_mode_e;

  // ==========================================================================
  // Handles
  // ==========================================================================

  yws_model model;
  yws_program prog;
  yws_kernel kernel;
  int unsigned seed = 1;
  int num_sched = 1;

  // ==========================================================================
  // Knobs
  // ==========================================================================

  // Fetch
  int fetch_latency_min = 4;
  int fetch_latency_max = 4;
  int fetch_ready_pct = 80;
  int fetch_gap_pct = 10;
  int fetch_oldest_first = 0;

  // ALU
  int alu_credits = 4;
  int alu_latency = 4;

  // SFU
  int sfu_credits = 4;
  int sfu_latency_min = 8;
  int sfu_latency_max = 24;
  int sfu_credit_interval = 1;

  // LDST
  int ldst_credits = 4;
  int ldst_accept_min = 1;
  int ldst_accept_max = 3;
  int ldst_accept_gap_pct = 10;
  int ldst_reject_pct = 10;
  int ldst_full_reject_pct = 2;
  int ldst_reject_mode = REJECT_RANDOM;
  int ldst_reject_all_times = 3;
  int ldst_latency_min = 20;
  int ldst_latency_max = 60;
  int ldst_one_transfer = 0;

  // All pipes
  int credit_gap_pct = 10;
  int wb_gap_pct = 10;
  int wb_stall_on = 0;
  int wb_stall_off = 0;

  // CTA dispatcher
  int launch_gap_pct = 20;
  int retire_ready_pct = 70;
  int hold_launch_index = -1;
  int hold_launch_count = 1;
  int hold_launch_cycles = 0;

  // Limits
  int watchdog_cycles = 20_000;
  longint max_cycles = 3_000_000;

  // ==========================================================================
  // Counters
  // ==========================================================================

  longint cycle;
  longint last_progress;
  longint env_first_edge;
  int tb_launched;
  int tb_retired;
  int faults_since_reset;
  retire_t faults_seen[$];
  int dispatch_count[MAX_PORTS][NUM_PIPES];
  int issue_count[MAX_PORTS];
  int replay_count[MAX_PORTS];
  int fetch_pending[MAX_PORTS];
  int pipe_pending[MAX_PORTS][NUM_PIPES];
  int ldst_loads_pending[MAX_PORTS];
  int ldst_stores_pending[MAX_PORTS];

  // Per-warp dispatch order state
  bit ldst_outstanding[NUM_WARPS];
  bit replay_expected[NUM_WARPS];
  mask_t replay_mask[NUM_WARPS];
  dispatch_t replay_payload[NUM_WARPS];

  // Thread memory, shared by every LDST port
  word_t memory[longint unsigned];

  // Protocol errors driven on purpose, and taken by the block
  int stray_accept_left[MAX_PORTS];
  int stray_accepts[MAX_PORTS];
  int stray_writebacks[MAX_PORTS][NUM_PIPES];
  int over_credits[MAX_PORTS][NUM_PIPES];

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(string message);
    $display("[%0d] ERROR %s", cycle, message);
    $fatal(1, message);
  endfunction

  function automatic bit chance(int percent);
    return percent > 0 && $urandom_range(99, 0) < percent;
  endfunction

  function automatic int pick_range(int low, int high);
    if (high <= low) return low;
    return int'($urandom_range(high, low));
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  function automatic word_t memory_read(longint unsigned address);
    if (memory.exists(address)) return memory[address];
    return mem_initial(address);
  endfunction

  function automatic bit wb_stalled(longint now);
    if (wb_stall_on <= 0) return 0;
    return (now % (longint'(wb_stall_on) + longint'(wb_stall_off))) < longint'(wb_stall_on);
  endfunction

  function automatic int total_pending();
    int total;
    total = 0;
    for (int port = 0; port < MAX_PORTS; port++) begin
      total += fetch_pending[port];
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) total += pipe_pending[port][pipe];
    end
    return total;
  endfunction

  function automatic int total_issues();
    int total;
    total = 0;
    for (int port = 0; port < MAX_PORTS; port++) total += issue_count[port];
    return total;
  endfunction

  function automatic int total_replays();
    int total;
    total = 0;
    for (int port = 0; port < MAX_PORTS; port++) total += replay_count[port];
    return total;
  endfunction

  // Dispatch order checks shared by every pipe. While a warp has an LDST
  // request without its accept, no other instruction of that warp may leave,
  // and after a partial reject the next dispatch of the warp must be the replay.
  function automatic void check_dispatch_order(int pipe, dispatch_t payload);
    int warp;
    warp = int'(payload.warp);
    if (warp >= NUM_WARPS) fail($sformatf("dispatch names warp %0d", warp));
    if (ldst_outstanding[warp]) begin
      fail($sformatf(
           "warp %0d dispatched pc %0h while its LDST request awaits accept", warp, payload.pc));
    end
    if (replay_expected[warp]) begin
      if (pipe != PIPE_LDST || payload.pc != replay_payload[warp].pc ||
          payload.tag != replay_payload[warp].tag || payload.mask != replay_mask[warp]) begin
        fail($sformatf(
             "warp %0d pc %0h mask %h dispatched instead of replay pc %0h mask %h",
             warp,
             payload.pc,
             payload.mask,
             replay_payload[warp].pc,
             replay_mask[warp]
             ));
      end
      for (int src = 0; src < NUM_SRC; src++) begin
        if (!payload.uop.src_valid[src]) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (payload.mask[lane] &&
              payload.operand[src][lane] != replay_payload[warp].operand[src][lane]) begin
            fail($sformatf("warp %0d replay operand %0d lane %0d changed", warp, src, lane));
          end
        end
      end
    end
  endfunction

  function automatic void read_knob(string name, ref int value);
    int number;
    if ($value$plusargs({name, "=%d"}, number)) value = number;
  endfunction

  // Command-line overrides, applied after the test chose its knobs
  function automatic void read_plusargs();
    longint limit;
    read_knob("FETCH_LAT_MIN", fetch_latency_min);
    read_knob("FETCH_LAT_MAX", fetch_latency_max);
    read_knob("FETCH_READY_PCT", fetch_ready_pct);
    read_knob("FETCH_GAP_PCT", fetch_gap_pct);
    read_knob("ALU_CREDITS", alu_credits);
    read_knob("ALU_LAT", alu_latency);
    read_knob("SFU_CREDITS", sfu_credits);
    read_knob("SFU_LAT_MIN", sfu_latency_min);
    read_knob("SFU_LAT_MAX", sfu_latency_max);
    read_knob("SFU_CREDIT_INTERVAL", sfu_credit_interval);
    read_knob("LDST_CREDITS", ldst_credits);
    read_knob("LDST_ACCEPT_MIN", ldst_accept_min);
    read_knob("LDST_ACCEPT_MAX", ldst_accept_max);
    read_knob("LDST_ACCEPT_GAP_PCT", ldst_accept_gap_pct);
    read_knob("LDST_REJECT_PCT", ldst_reject_pct);
    read_knob("LDST_FULL_REJECT_PCT", ldst_full_reject_pct);
    read_knob("LDST_MODE", ldst_reject_mode);
    read_knob("LDST_REJECT_TIMES", ldst_reject_all_times);
    read_knob("LDST_LAT_MIN", ldst_latency_min);
    read_knob("LDST_LAT_MAX", ldst_latency_max);
    read_knob("LDST_ONE_TRANSFER", ldst_one_transfer);
    read_knob("CREDIT_GAP_PCT", credit_gap_pct);
    read_knob("WB_GAP_PCT", wb_gap_pct);
    read_knob("WB_STALL_ON", wb_stall_on);
    read_knob("WB_STALL_OFF", wb_stall_off);
    read_knob("LAUNCH_GAP_PCT", launch_gap_pct);
    read_knob("RETIRE_READY_PCT", retire_ready_pct);
    read_knob("HOLD_LAUNCH", hold_launch_index);
    read_knob("HOLD_COUNT", hold_launch_count);
    read_knob("HOLD_CYCLES", hold_launch_cycles);
    read_knob("WATCHDOG", watchdog_cycles);
    if ($value$plusargs("MAX_CYCLES=%d", limit)) max_cycles = limit;
    if (alu_credits > MAX_CREDITS || sfu_credits > MAX_CREDITS || ldst_credits > MAX_CREDITS) begin
      fail("initial credits above 31");
    end
    if (ldst_accept_min < 1) fail("LDST accept delay below one cycle");
  endfunction

  // ==========================================================================
  // Pipe port state
  // ==========================================================================

  typedef struct {
    longint due;
    bit     has_wb;
    bit     returns_credit;
    bit     stray;
    wb_t    wb;
  } pipe_item_t;

  typedef class yws_pipe_port;

  // Every pipe of every port, for the tests
  yws_pipe_port pipe_ports[MAX_PORTS][NUM_PIPES];

  // Credits, in-flight work and the writeback queue of one pipe on one port
  class yws_pipe_port;
    int         port;
    int         pipe;
    unit_e      unit;
    int         credit_interval;
    int         owed;
    int         outstanding;
    longint     last_credit;
    bit         random_order;
    pipe_item_t items           [$];
    bit         wb_valid;
    pipe_item_t current;
    int         over_left;
    bit         over_pulse;

    function new(int port, int pipe);
      this.port = port;
      this.pipe = pipe;
      unit = pipe == PIPE_ALU ? UNIT_ALU : pipe == PIPE_SFU ? UNIT_SFU : UNIT_LDST;
      credit_interval = 1;
      pipe_ports[port][pipe] = this;
      drop();
    endfunction

    function void drop();
      items.delete();
      wb_valid = 0;
      owed = 0;
      outstanding = 0;
      last_credit = -1000;
      over_left = 0;
      over_pulse = 0;
      pipe_pending[port][pipe] = 0;
    endfunction

    function void start(int credits);
      owed = credits;
    endfunction

    // Edge events
    function void credit_seen();
      if (over_pulse) begin
        over_credits[port][pipe]++;
        return;
      end
      outstanding++;
      if (outstanding > MAX_CREDITS)
        fail($sformatf("port %0d pipe %0d over 31 credits", port, pipe));
    endfunction

    function void dispatch_seen(dispatch_t payload);
      if (outstanding == 0) begin
        fail($sformatf("port %0d pipe %0d dispatch without a credit", port, pipe));
      end
      if (payload.uop.unit != unit) begin
        fail($sformatf("port %0d pipe %0d dispatch of unit %0d", port, pipe, payload.uop.unit));
      end
      if (int'(payload.warp) % num_sched != port) begin
        fail($sformatf("port %0d dispatched warp %0d", port, payload.warp));
      end
      if (payload.mask == '0) fail($sformatf("port %0d dispatch with an empty mask", port));
      check_dispatch_order(pipe, payload);
      outstanding--;
      dispatch_count[port][pipe]++;
      progress();
      model.dispatch(port, pipe, payload);
    endfunction

    function void writeback_seen();
      if (current.stray) stray_writebacks[port][pipe]++;
      else model.writeback(port, pipe, current.wb);
      if (current.returns_credit) owed++;
      wb_valid = 0;
      pipe_pending[port][pipe]--;
      progress();
    endfunction

    function void push(pipe_item_t item);
      items.push_back(item);
      pipe_pending[port][pipe]++;
    endfunction

    // Writeback that names no pending entry, offered from the next cycle
    function void inject_writeback(wb_t wb);
      pipe_item_t item;
      item.due            = cycle;
      item.has_wb         = 1;
      item.returns_credit = 0;
      item.stray          = 1;
      item.wb             = wb;
      push(item);
    endfunction

    // Drive decisions
    function void retire_silent(longint now);
      for (int index = items.size() - 1; index >= 0; index--) begin
        if (!items[index].has_wb && items[index].due <= now) begin
          if (items[index].returns_credit) owed++;
          items.delete(index);
          pipe_pending[port][pipe]--;
        end
      end
    endfunction

    function bit next_writeback(longint now);
      int eligible[$];
      int choice;
      if (wb_valid) return 1;
      if (wb_stalled(now) || chance(wb_gap_pct)) return 0;
      foreach (items[index]) begin
        if (items[index].has_wb && items[index].due <= now) eligible.push_back(index);
      end
      if (eligible.size() == 0) return 0;
      choice  = random_order ? eligible[pick_range(0, eligible.size()-1)] : eligible[0];
      current = items[choice];
      items.delete(choice);
      wb_valid = 1;
      return 1;
    endfunction

    // A pulse above the limit goes out only while the pipe holds 31 credits
    // and no dispatch to it is on the port, so the pipe's count and the block's
    // agree that it exceeds the limit.
    function bit next_credit(longint now, bit dispatching = 0);
      over_pulse = 0;
      if (owed == 0 && over_left > 0 && outstanding == MAX_CREDITS && !dispatching) begin
        over_left--;
        over_pulse = 1;
        return 1;
      end
      if (owed == 0 || now - last_credit < longint'(credit_interval) || chance(
              credit_gap_pct
          )) begin
        return 0;
      end
      owed--;
      last_credit = now;
      return 1;
    endfunction
  endclass

endpackage
