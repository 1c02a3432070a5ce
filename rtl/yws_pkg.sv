// ============================================================================
// yws_pkg.sv : shared types, widths and constants
// ============================================================================

`ifndef YWS_NUM_WARPS
`define YWS_NUM_WARPS 48
`endif
`ifndef YWS_NUM_LANES
`define YWS_NUM_LANES 32
`endif

package yws_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Warp and lane counts are build-time macros so that layout can run at a
  // reduced size from the same sources.
  localparam int NUM_WARPS = `YWS_NUM_WARPS;
  localparam int NUM_LANES = `YWS_NUM_LANES;

  localparam int WARP_W = 6;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int PC_W = 32;
  localparam int REG_W = 8;
  localparam int REG_COUNT_W = REG_W + 1;
  localparam int ROW_W = 9;
  localparam int DATA_W = 32;
  localparam int NUM_SRC = 3;
  localparam int OPCODE_W = 6;
  localparam int SLOTS = 2;
  localparam int PWT_ENTRIES = 6;
  localparam int TAG_W = 3;
  localparam int COUNT_W = LANE_W + 1;
  localparam int STACK_DEPTH = 16;
  localparam int DEPTH_W = 5;
  localparam int CTA_SLOTS = 16;
  localparam int CTA_W = 4;
  localparam int FETCH_TAG_W = 8;
  localparam int CREDIT_W = 5;
  localparam int WB_FIFO_DEPTH = 4;
  localparam int URGENT_WAIT = 8;
  localparam int NUM_PIPES = 3;
  localparam int MAX_CU_PER_SCHED_DUAL = 12;
  localparam int UNIT_SPACE = 16;
  localparam int UNIT_COUNT_W = 5;

  localparam logic [PC_W-1:0] RPC_BASE = '1;

  // ==========================================================================
  // Scalar types
  // ==========================================================================

  typedef logic [WARP_W-1:0] warp_t;
  typedef logic [NUM_LANES-1:0] mask_t;
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [REG_W-1:0] reg_t;
  typedef logic [REG_COUNT_W-1:0] reg_count_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [COUNT_W-1:0] lane_count_t;
  typedef logic [CTA_W-1:0] cta_t;
  typedef logic [DATA_W-1:0] word_t;
  typedef logic [FETCH_TAG_W-1:0] fetch_tag_t;
  typedef logic [UNIT_COUNT_W-1:0] unit_count_t;

  typedef logic [NUM_LANES-1:0][DATA_W-1:0] row_data_t;

  // ==========================================================================
  // Micro-op
  // ==========================================================================

  typedef enum logic [1:0] {
    UNIT_ALU  = 2'd0,
    UNIT_SFU  = 2'd1,
    UNIT_LDST = 2'd2,
    UNIT_CTRL = 2'd3
  } unit_e;

  typedef enum logic [OPCODE_W-1:0] {
    CTRL_NOP  = 6'd0,
    CTRL_BRA  = 6'd1,
    CTRL_EXIT = 6'd2,
    CTRL_BAR  = 6'd3
  } ctrl_op_e;

  typedef struct packed {
    unit_e                         unit;
    logic [OPCODE_W-1:0]           opcode;
    logic                          dst_valid;
    reg_t                          dst;
    logic [NUM_SRC-1:0]            src_valid;
    logic [NUM_SRC-1:0][REG_W-1:0] src;
    word_t                         imm;
    pc_t                           rpc;
  } uop_t;


  // Slot fault found at fill
  typedef enum logic [1:0] {
    SLOT_OK        = 2'd0,
    SLOT_REG_RANGE = 2'd1,
    SLOT_BAD_OP    = 2'd2
  } slot_fault_e;

  // Retire status
  typedef enum logic [2:0] {
    STATUS_EXIT           = 3'd0,
    STATUS_REG_RANGE      = 3'd1,
    STATUS_BAD_OPCODE     = 3'd2,
    STATUS_STACK_OVERFLOW = 3'd3
  } status_e;

  // ==========================================================================
  // Port records
  // ==========================================================================

  typedef struct packed {
    warp_t      warp;
    cta_t       cta;
    warp_t      cta_warps;
    pc_t        pc;
    mask_t      mask;
    row_t       reg_base;
    reg_count_t reg_count;
  } launch_t;

  typedef struct packed {
    warp_t   warp;
    cta_t    cta;
    status_e status;
    pc_t     pc;
  } retire_t;

  typedef struct packed {
    warp_t      warp;
    pc_t        pc;
    fetch_tag_t tag;
  } fetch_req_t;

  typedef struct packed {
    fetch_tag_t tag;
    uop_t       uop;
  } fetch_rsp_t;

  typedef struct packed {
    warp_t                                         warp;
    tag_t                                          tag;
    pc_t                                           pc;
    uop_t                                          uop;
    mask_t                                         mask;
    logic [NUM_SRC-1:0][NUM_LANES-1:0][DATA_W-1:0] operand;
  } dispatch_t;

  typedef struct packed {
    warp_t     warp;
    tag_t      tag;
    reg_t      dst;
    mask_t     mask;
    row_data_t data;
  } wb_t;

  // ==========================================================================
  // Internal records
  // ==========================================================================

  // Scheduler to collector at issue
  typedef struct packed {
    warp_t warp;
    pc_t   pc;
    uop_t  uop;
    mask_t mask;
    tag_t  tag;
  } issue_t;

  // Scheduler to stack at issue (EXIT or unconditional BRA)
  typedef struct packed {
    warp_t warp;
    logic  is_exit;
    pc_t   pc;
    pc_t   target;
  } ctrl_event_t;

  // Branch resolver to stack
  typedef struct packed {
    warp_t warp;
    pc_t   pc;
    pc_t   target;
    pc_t   rpc;
    mask_t active;
    mask_t taken;
  } branch_t;

  // Writeback to scoreboard
  typedef struct packed {
    warp_t       warp;
    tag_t        tag;
    lane_count_t count;
  } release_t;

  // Warp finish or fault towards warp control
  typedef struct packed {
    warp_t   warp;
    status_e status;
    pc_t     pc;
  } fault_t;

  // Protocol error kinds recorded in the fault log
  typedef enum logic [1:0] {
    PERR_WB_FREE_ENTRY = 2'd0,
    PERR_ACCEPT_NONE   = 2'd1,
    PERR_CREDIT_OVER   = 2'd2
  } perr_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Adder tree, so the depth grows with log2 of the lane count
  function automatic lane_count_t popcount(input mask_t mask);
    lane_count_t sum[2*NUM_LANES];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      sum[NUM_LANES+lane] = lane_count_t'(mask[lane]);
    end
    for (int node = NUM_LANES - 1; node >= 1; node--) begin
      sum[node] = sum[2*node] + sum[2*node+1];
    end
    return sum[1];
  endfunction

  // Count of up to 16 collector units, banks or events, independent of the
  // lane count so that a reduced build keeps its unit counts
  function automatic unit_count_t unit_count(input logic [UNIT_SPACE-1:0] bits);
    unit_count_t sum[2*UNIT_SPACE];
    for (int bit_index = 0; bit_index < UNIT_SPACE; bit_index++) begin
      sum[UNIT_SPACE+bit_index] = unit_count_t'(bits[bit_index]);
    end
    for (int node = UNIT_SPACE - 1; node >= 1; node--) begin
      sum[node] = sum[2*node] + sum[2*node+1];
    end
    return sum[1];
  endfunction

endpackage
