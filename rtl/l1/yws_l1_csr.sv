// ============================================================================
// yws_l1_csr.sv : L1 APB3 registers, counters and error log
// ============================================================================

module yws_l1_csr
  import yws_l1_pkg::*;
(
    input logic clk,
    // The bound checker samples rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB3
    input  logic        apb_l1_psel_x,
    input  logic        apb_l1_penable_x,
    input  logic        apb_l1_pwrite_x,
    input  logic [11:0] apb_l1_paddr_x,
    input  logic [31:0] apb_l1_pwdata_x,
    output logic [31:0] l1_apb_prdata_x,
    output logic        l1_apb_pready_x,
    output logic        l1_apb_pslverr_x,

    // Error interrupt
    output logic l1_irq_error_x,

    // Counter events
    input l1_req_events_t req_csr_events_a,
    input l1_co_events_t  co_csr_events_c,
    input l1_tag_events_t tag_csr_events_t2,
    input l1_mem_events_t mem_csr_events_m,

    // Errors
    input logic      req_csr_error_valid_a,
    input l1_error_t req_csr_error_a,
    input logic      tag_csr_error_valid_t2,
    input l1_error_t tag_csr_error_t2,
    input logic      mem_csr_error_valid_m,
    input l1_error_t mem_csr_error_m
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int APB_ADDR_W = 12;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [31:0] reg_word_t;

  localparam apb_addr_t ADDR_ID = 12'h000;
  localparam apb_addr_t ADDR_CTRL = 12'h008;
  localparam apb_addr_t ADDR_ERROR_INFO = 12'h010;
  localparam apb_addr_t ADDR_ERROR_ADDR = 12'h014;
  localparam apb_addr_t ADDR_ERROR_COUNT = 12'h020;
  localparam apb_addr_t ADDR_CYCLES = 12'h040;
  localparam apb_addr_t ADDR_REQUESTS = 12'h044;
  localparam apb_addr_t ADDR_ACCESSES = 12'h060;
  localparam apb_addr_t ADDR_REJECTS = 12'h0A0;

  localparam reg_word_t ID_VALUE = 32'h594C_3100 | reg_word_t'(NUM_LANES);

  // CTRL bits
  localparam int CTRL_COUNT_CLEAR = 0;
  localparam int CTRL_ERROR_CLEAR = 1;

  // Requests are counted for the six defined opcodes only
  localparam int REQUEST_OPS = 6;

  typedef struct packed {
    logic         valid;
    error_cause_e cause;
    logic [3:0]   reserved_24;
    logic [7:0]   tag;
    logic [1:0]   reserved_14;
    warp_t        warp;
    logic [2:0]   reserved_5;
    logic [4:0]   lane;
  } error_info_t;

  // Counter indices, in address order. The counters from ACCESSES to
  // FENCE_WAIT sit at consecutive words.
  localparam int CNT_ERROR_COUNT = 0;
  localparam int CNT_CYCLES = CNT_ERROR_COUNT + ERROR_CAUSES;
  localparam int CNT_REQUESTS = CNT_CYCLES + 1;
  localparam int CNT_ACCESSES = CNT_REQUESTS + REQUEST_OPS;
  localparam int CNT_REPLAYS = CNT_ACCESSES + 1;
  localparam int CNT_SECTOR_HITS = CNT_ACCESSES + 2;
  localparam int CNT_SECTOR_MISSES = CNT_ACCESSES + 3;
  localparam int CNT_MERGES = CNT_ACCESSES + 4;
  localparam int CNT_FILLS = CNT_ACCESSES + 5;
  localparam int CNT_MEM_READS = CNT_ACCESSES + 6;
  localparam int CNT_MEM_WRITES = CNT_ACCESSES + 7;
  localparam int CNT_CONFLICT_PASSES = CNT_ACCESSES + 8;
  localparam int CNT_FENCE_WAIT = CNT_ACCESSES + 9;
  localparam int CNT_REJECTS = CNT_FENCE_WAIT + 1;
  localparam int NUM_COUNTERS = CNT_REJECTS + REJECT_CAUSES;

  localparam int EVENT_W = 3;

  typedef logic [EVENT_W-1:0] event_t;

  function automatic apb_addr_t counter_offset(int index);
    if (index < CNT_CYCLES) begin
      return ADDR_ERROR_COUNT + apb_addr_t'(4 * (index - CNT_ERROR_COUNT));
    end else if (index < CNT_REQUESTS) begin
      return ADDR_CYCLES;
    end else if (index < CNT_ACCESSES) begin
      return ADDR_REQUESTS + apb_addr_t'(4 * (index - CNT_REQUESTS));
    end else if (index < CNT_REJECTS) begin
      return ADDR_ACCESSES + apb_addr_t'(4 * (index - CNT_ACCESSES));
    end
    return ADDR_REJECTS + apb_addr_t'(4 * (index - CNT_REJECTS));
  endfunction

  // Needed sectors of one access, as a two-level adder tree
  function automatic event_t sector_count(sector_mask_t sectors);
    logic [1:0] low_pair;
    logic [1:0] high_pair;
    low_pair  = 2'(sectors[0]) + 2'(sectors[1]);
    high_pair = 2'(sectors[2]) + 2'(sectors[3]);
    return event_t'(low_pair) + event_t'(high_pair);
  endfunction

  // ==========================================================================
  // APB access
  // ==========================================================================

  logic                           apb_access;
  logic                           apb_write;
  logic                           reg_mapped;
  logic                           reg_writable;
  reg_word_t                      reg_read_data;
  logic        [NUM_COUNTERS-1:0] counter_hit;
  logic                           ctrl_write;
  logic                           count_clear;
  logic                           error_clear;

  counter_t    [NUM_COUNTERS-1:0] counter_q;
  logic                           error_valid_q;
  l1_error_t                      error_log_q;
  error_info_t                    error_info;

  // Zero wait states. Ready stays low in reset, so an access waits for the
  // registers rather than completing against them.
  assign l1_apb_pready_x = rst_n;

  assign apb_access = apb_l1_psel_x && apb_l1_penable_x && l1_apb_pready_x;
  assign apb_write = apb_access && apb_l1_pwrite_x;

  always_comb begin
    error_info       = '0;
    error_info.valid = error_valid_q;
    error_info.cause = error_log_q.cause;
    error_info.tag   = 8'(error_log_q.tag);
    error_info.warp  = error_log_q.warp;
    error_info.lane  = 5'(error_log_q.lane);
  end

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter_hit
    assign counter_hit[i] = (apb_l1_paddr_x == counter_offset(i));
  end

  // Read mux and decode
  always_comb begin
    reg_mapped    = 1'b1;
    reg_writable  = 1'b0;
    reg_read_data = '0;
    unique case (apb_l1_paddr_x)
      ADDR_ID:         reg_read_data = ID_VALUE;
      ADDR_CTRL:       reg_writable = 1'b1;
      ADDR_ERROR_INFO: reg_read_data = error_info;
      ADDR_ERROR_ADDR: reg_read_data = error_log_q.address;
      default: begin
        reg_mapped = |counter_hit;
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          reg_read_data |= {COUNTER_W{counter_hit[i]}} & counter_q[i];
        end
      end
    endcase
  end

  assign l1_apb_prdata_x = (apb_access && !apb_l1_pwrite_x) ? reg_read_data : '0;
  assign l1_apb_pslverr_x = apb_access && (!reg_mapped || (apb_l1_pwrite_x && !reg_writable));

  // Write strobes
  assign ctrl_write = apb_write && (apb_l1_paddr_x == ADDR_CTRL);
  assign count_clear = ctrl_write && apb_l1_pwdata_x[CTRL_COUNT_CLEAR];
  assign error_clear = ctrl_write && apb_l1_pwdata_x[CTRL_ERROR_CLEAR];

  // ==========================================================================
  // Counter events
  // ==========================================================================

  // Unit events are registered on entry with no logic in front. Errors are
  // counted straight from their inputs, so that a count never trails the log.
  typedef struct packed {
    l1_req_events_t request;
    l1_co_events_t  coalesce;
    l1_tag_events_t lookup;
    l1_mem_events_t memory;
  } event_in_t;

  event_in_t                    event_in_d;
  event_in_t                    event_in_q;
  event_t    [NUM_COUNTERS-1:0] increment;

  assign event_in_d = '{
          request: req_csr_events_a,
          coalesce: co_csr_events_c,
          lookup: tag_csr_events_t2,
          memory: mem_csr_events_m
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_in_q <= '0;
    end else begin
      event_in_q <= event_in_d;
    end
  end

  always_comb begin
    increment = '0;

    // Errors of the three sources
    for (int c = 0; c < ERROR_CAUSES; c++) begin
      increment[CNT_ERROR_COUNT+c] =
          event_t'(req_csr_error_valid_a && (req_csr_error_a.cause == error_cause_e'(c)))
          + event_t'(tag_csr_error_valid_t2 && (tag_csr_error_t2.cause == error_cause_e'(c)))
          + event_t'(mem_csr_error_valid_m && (mem_csr_error_m.cause == error_cause_e'(c)));
    end

    increment[CNT_CYCLES] = event_t'(1);

    // Requests by opcode
    for (int o = 0; o < REQUEST_OPS; o++) begin
      increment[CNT_REQUESTS+o] =
          event_t'(event_in_q.request.request && (event_in_q.request.op == op_e'(o)));
    end

    // Coalescer and lookup
    increment[CNT_ACCESSES]        = event_t'(event_in_q.coalesce.access);
    increment[CNT_REPLAYS]         = event_t'(event_in_q.coalesce.replay);
    increment[CNT_SECTOR_HITS]     = sector_count(event_in_q.lookup.hit);
    increment[CNT_SECTOR_MISSES]   = sector_count(event_in_q.lookup.miss);
    increment[CNT_MERGES]          = event_t'(event_in_q.lookup.merge);
    increment[CNT_FILLS]           = event_t'(event_in_q.lookup.fill);
    increment[CNT_MEM_READS]       = event_t'(event_in_q.memory.read);
    increment[CNT_MEM_WRITES]      = event_t'(event_in_q.memory.write);
    increment[CNT_CONFLICT_PASSES] = event_t'(event_in_q.coalesce.conflict_pass);
    increment[CNT_FENCE_WAIT]      = event_t'(event_in_q.coalesce.fence_wait);

    // Rejects by cause
    for (int c = 0; c < REJECT_CAUSES; c++) begin
      increment[CNT_REJECTS+c] =
          event_t'(event_in_q.lookup.reject
                   && (event_in_q.lookup.reject_cause == reject_cause_e'(c)));
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // A clear keeps the increment of its own cycle, so nothing that has
  // reached the counters in that cycle is lost.
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    logic     counter_en;
    counter_t counter_base;

    assign counter_en   = count_clear || (increment[i] != '0);
    assign counter_base = count_clear ? '0 : counter_q[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[i] <= '0;
      end else if (counter_en) begin
        counter_q[i] <= counter_base + counter_t'(increment[i]);
      end
    end
  end

  // ==========================================================================
  // Error log
  // ==========================================================================

  // Request errors come first, then lookup, then memory. An error in the
  // cycle of a clear is logged after the clear.
  logic      error_any;
  logic      error_capture;
  logic      error_log_en;
  l1_error_t error_first;

  assign error_any = req_csr_error_valid_a || tag_csr_error_valid_t2 || mem_csr_error_valid_m;

  always_comb begin
    if (req_csr_error_valid_a) begin
      error_first = req_csr_error_a;
    end else if (tag_csr_error_valid_t2) begin
      error_first = tag_csr_error_t2;
    end else begin
      error_first = mem_csr_error_m;
    end
  end

  assign error_capture = error_any && (!error_valid_q || error_clear);
  assign error_log_en  = error_capture || error_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
    end else if (error_log_en) begin
      error_valid_q <= error_capture;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_log_q <= '0;
    end else if (error_log_en) begin
      error_log_q <= error_capture ? error_first : '0;
    end
  end

  assign l1_irq_error_x = error_valid_q;

endmodule
