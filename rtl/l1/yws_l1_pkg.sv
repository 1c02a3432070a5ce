// ============================================================================
// yws_l1_pkg.sv : L1 shared types, widths and constants
// ============================================================================

`ifndef YWS_NUM_LANES
`define YWS_NUM_LANES 32
`endif
`ifndef YWS_L1_PRT_ENTRIES
`define YWS_L1_PRT_ENTRIES 32
`endif
`ifndef YWS_L1_PRT_WAITERS
`define YWS_L1_PRT_WAITERS 64
`endif
`ifndef YWS_L1_SETS
`define YWS_L1_SETS 64
`endif
`ifndef YWS_L1_MEM_DEPTH
`define YWS_L1_MEM_DEPTH 8
`endif
`ifndef YWS_L1_FILL_DEPTH
`define YWS_L1_FILL_DEPTH 2
`endif

package yws_l1_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // The lane count is a build-time macro so that layout can run at a reduced
  // size. A line always holds 32 words in 32 banks, whatever the lane count.
  localparam int NUM_LANES = `YWS_NUM_LANES;
  localparam int LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;

  localparam int NUM_WARPS = 48;
  localparam int WARP_W = $clog2(NUM_WARPS);
  localparam int TAG_W = 3;
  localparam int DST_W = 8;
  localparam int OPCODE_W = 6;
  localparam int ADDR_W = 32;
  localparam int DATA_W = 32;

  localparam int NUM_BANKS = 32;
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int BANK_ROWS = 512;
  localparam int BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int OFFSET_W = BANK_W + $clog2(DATA_W / 8);
  localparam int LINE_W = ADDR_W - OFFSET_W;
  localparam int SECTORS = 4;
  localparam int WORDS_PER_SECTOR = NUM_BANKS / SECTORS;

  // The set count and the FIFO depths below are macros so that the lookup
  // and memory units can be laid out at a reduced size. Sets and depths must
  // be powers of two.
  localparam int SETS = `YWS_L1_SETS;
  localparam int SET_W = $clog2(SETS);
  localparam int WAYS = 4;
  localparam int WAY_W = $clog2(WAYS);
  localparam int TAG_BITS = LINE_W - SET_W;
  localparam int CACHE_ROWS = SETS * WAYS;
  localparam int CACHE_ROW_W = SET_W + WAY_W;

  // Cache lines take the lower half of every bank and shared memory the
  // upper half, 256 rows of 32 words. With fewer sets the cache rows past
  // CACHE_ROWS go unused. Windows are given in 128-byte units.
  localparam int SHARED_ROW_W = BANK_ROW_W - 1;
  localparam int SHARED_WORD_W = SHARED_ROW_W + BANK_W;
  localparam int WINDOW_BASE_W = SHARED_ROW_W;
  localparam int WINDOW_SIZE_W = SHARED_ROW_W + 1;

  // The table sizes are macros too, so that the PRT can be proved at a
  // reduced size
  localparam int PRT_ENTRIES = `YWS_L1_PRT_ENTRIES;
  localparam int ENTRY_W = $clog2(PRT_ENTRIES);
  localparam int WAITERS = `YWS_L1_PRT_WAITERS;
  localparam int WAITER_W = $clog2(WAITERS);

  localparam int REQ_DEPTH = 4;
  localparam int MEM_DEPTH = `YWS_L1_MEM_DEPTH;
  localparam int FILL_DEPTH = `YWS_L1_FILL_DEPTH;
  localparam int RECORDS = 8;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int ACCEPT_DEPTH = 8;

  // A buffered fill that has waited this many cycles at C for a bank-free
  // slot takes the next cycle alone.
  localparam int FILL_WAIT_LIMIT = 2;

  // A resource hold for a rejected warp is dropped after this many cycles.
  localparam int HOLD_LIMIT = 1024;
  localparam int HOLD_W = $clog2(HOLD_LIMIT + 1);

  localparam int COUNTER_W = 32;

  // ==========================================================================
  // Scalar types
  // ==========================================================================

  typedef logic [WARP_W-1:0] warp_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [DST_W-1:0] dst_t;
  typedef logic [NUM_LANES-1:0] lane_mask_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] word_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [TAG_BITS-1:0] tag_bits_t;
  typedef logic [SECTORS-1:0] sector_mask_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [NUM_BANKS-1:0] bank_mask_t;
  typedef logic [BANK_ROW_W-1:0] bank_row_t;
  typedef logic [CACHE_ROW_W-1:0] cache_row_t;
  typedef logic [SHARED_ROW_W-1:0] shared_row_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [WAITER_W-1:0] waiter_t;
  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [COUNTER_W-1:0] counter_t;

  typedef logic [NUM_LANES-1:0][DATA_W-1:0] lane_data_t;
  typedef logic [NUM_BANKS-1:0][DATA_W-1:0] line_data_t;
  typedef logic [NUM_LANES-1:0][BANK_W-1:0] lane_bank_t;
  typedef logic [NUM_LANES-1:0][SHARED_ROW_W-1:0] lane_row_t;
  typedef logic [NUM_LANES-1:0][NUM_LANES-1:0] lane_matrix_t;
  typedef logic [NUM_LANES-1:0][LINE_W-1:0] lane_line_t;

  // ==========================================================================
  // Operations
  // ==========================================================================

  typedef enum logic [OPCODE_W-1:0] {
    OPCODE_LD        = 6'd0,
    OPCODE_ST        = 6'd1,
    OPCODE_LD_SHARED = 6'd2,
    OPCODE_ST_SHARED = 6'd3,
    OPCODE_LD_BYPASS = 6'd4,
    OPCODE_FENCE     = 6'd5
  } opcode_e;

  // Decoded operation. OP_INVALID stands for every undefined opcode.
  typedef enum logic [2:0] {
    OP_LD        = 3'd0,
    OP_ST        = 3'd1,
    OP_LD_SHARED = 3'd2,
    OP_ST_SHARED = 3'd3,
    OP_LD_BYPASS = 3'd4,
    OP_FENCE     = 3'd5,
    OP_INVALID   = 3'd7
  } op_e;

  // Access kinds from C onwards
  typedef enum logic [2:0] {
    ACCESS_GLOBAL = 3'd0,
    ACCESS_SHARED = 3'd1,
    ACCESS_FENCE  = 3'd2,
    ACCESS_NONE   = 3'd3,
    ACCESS_REPLAY = 3'd4
  } access_kind_e;

  // Error causes, in the order of the per-cause counters
  typedef enum logic [2:0] {
    ERROR_MISALIGNED   = 3'd0,
    ERROR_WINDOW       = 3'd1,
    ERROR_OPCODE       = 3'd2,
    ERROR_FILL         = 3'd3,
    ERROR_FILL_PROTOCOL = 3'd4,
    ERROR_ACK_PROTOCOL = 3'd5,
    ERROR_ACK          = 3'd6
  } error_cause_e;

  localparam int ERROR_CAUSES = 7;

  // Reject causes, in the order of the per-cause counters
  typedef enum logic [2:0] {
    REJECT_ENTRY    = 3'd0,
    REJECT_WAITER   = 3'd1,
    REJECT_WAY      = 3'd2,
    REJECT_CLOSED   = 3'd3,
    REJECT_COMPLETE = 3'd4,
    REJECT_HELD     = 3'd5,
    REJECT_BYPASS   = 3'd6
  } reject_cause_e;

  localparam int REJECT_CAUSES = 7;

  // ==========================================================================
  // Port records
  // ==========================================================================

  // Request from the issue engine's LDST dispatch
  typedef struct packed {
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    logic [OPCODE_W-1:0] opcode;
    lane_mask_t mask;
    word_t      imm;
    lane_data_t addr;
    lane_data_t data;
  } l1_req_t;

  // Accept response, one per request in request order
  typedef struct packed {
    warp_t      warp;
    tag_t       tag;
    lane_mask_t reject;
  } l1_accept_t;

  // Load writeback
  typedef struct packed {
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    lane_mask_t mask;
    lane_data_t data;
  } l1_wb_t;

  // Shared-memory window of one warp, in 128-byte units
  typedef struct packed {
    warp_t                    warp;
    logic [WINDOW_BASE_W-1:0] base;
    logic [WINDOW_SIZE_W-1:0] size;
  } l1_window_t;

  // Memory request. A read names its sectors and its PRT entry, a write its
  // words and the whole line of data.
  typedef struct packed {
    logic         write;
    line_t        line;
    sector_mask_t sectors;
    entry_t       id;
    bank_mask_t   words;
    line_data_t   data;
  } l1_mem_req_t;

  // Memory fill, one beat per read
  typedef struct packed {
    entry_t       id;
    sector_mask_t sectors;
    logic         error;
    line_data_t   data;
  } l1_fill_t;

  // ==========================================================================
  // Internal records
  // ==========================================================================

  // Request leaving A for C. Lanes with an error are out of mask, and those
  // of a load are in zero, so that they write back zero.
  typedef struct packed {
    warp_t        warp;
    tag_t         tag;
    dst_t         dst;
    op_e          op;
    lane_mask_t   mask;
    lane_mask_t   zero;
    lane_line_t   line;
    lane_bank_t   bank;
    lane_row_t    row;
    lane_matrix_t same_bank;
    lane_matrix_t same_word;
    lane_data_t   data;
  } l1_areq_t;

  // Waiter replay from the PRT. The row is the entry's set and way.
  typedef struct packed {
    entry_t     entry;
    logic       last;
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    lane_mask_t mask;
    lane_bank_t bank;
    cache_row_t row;
  } l1_replay_t;

  // Access leaving C. For a new request, first and last mark its first and
  // last access and zero rides on the first. Bank and row give each lane's
  // word, the row only for shared accesses. A store's data is already routed
  // to its words (the highest lane naming a word wins), and words marks them.
  // A replay takes entry, replay_row and replay_last from its waiter.
  typedef struct packed {
    access_kind_e kind;
    op_e          op;
    warp_t        warp;
    tag_t         tag;
    dst_t         dst;
    logic         first;
    logic         last;
    lane_mask_t   mask;
    lane_mask_t   zero;
    line_t        line;
    sector_mask_t sectors;
    lane_bank_t   bank;
    lane_row_t    row;
    bank_mask_t   words;
    line_data_t   data;
    entry_t       entry;
    cache_row_t   replay_row;
    logic         replay_last;
  } l1_access_t;

  // Data-array command from T2 for D1. A read takes the banks of its lanes
  // and returns each lane's word at D2. A write stores data in the banks of
  // words. Both use one cache row (global, replay) or each lane's shared row
  // (shared). The fill part writes the banks of its sectors at its own row.
  typedef struct packed {
    logic         read;
    logic         write;
    logic         shared;
    lane_mask_t   lanes;
    cache_row_t   row;
    lane_bank_t   bank;
    lane_row_t    shared_row;
    bank_mask_t   words;
    line_data_t   data;
    logic         fill;
    cache_row_t   fill_row;
    sector_mask_t fill_sectors;
    line_data_t   fill_data;
  } l1_dcmd_t;

  // Response command from T2. Lanes in data arrive from D2 two cycles later.
  // A new request's lanes gather into its warp's record, a replay's lanes
  // gather there when the warp's record holds the same tag and is not yet
  // accepted, and take a record of their own otherwise.
  typedef struct packed {
    logic       valid;
    logic       load;
    logic       replay;
    logic       first;
    logic       last;
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    lane_mask_t reject;
    lane_mask_t data;
    lane_mask_t zero;
  } l1_wcmd_t;

  // Error record of the log
  typedef struct packed {
    error_cause_e cause;
    warp_t        warp;
    tag_t         tag;
    lane_t        lane;
    addr_t        address;
  } l1_error_t;

  // ==========================================================================
  // Counter events
  // ==========================================================================

  typedef struct packed {
    logic       request;
    op_e        op;
  } l1_req_events_t;

  typedef struct packed {
    logic access;
    logic conflict_pass;
    logic fence_wait;
    logic replay;
  } l1_co_events_t;

  typedef struct packed {
    logic [SECTORS-1:0] hit;
    logic [SECTORS-1:0] miss;
    logic               merge;
    logic               reject;
    reject_cause_e      reject_cause;
    logic               fill;
  } l1_tag_events_t;

  typedef struct packed {
    logic read;
    logic write;
  } l1_mem_events_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  // Banks named by the lanes of one access, one reduction per bank
  function automatic bank_mask_t lane_banks(lane_mask_t lanes, lane_bank_t bank);
    bank_mask_t banks;
    lane_mask_t in_bank;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        in_bank[lane] = lanes[lane] && (bank[lane] == bank_t'(b));
      end
      banks[b] = |in_bank;
    end
    return banks;
  endfunction

  // Banks holding the words of some sectors
  function automatic bank_mask_t sector_banks(sector_mask_t sectors);
    bank_mask_t banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      banks[b] = sectors[b/WORDS_PER_SECTOR];
    end
    return banks;
  endfunction

  // Sectors holding some banks' words
  function automatic sector_mask_t bank_sectors(bank_mask_t banks);
    sector_mask_t sectors;
    for (int s = 0; s < SECTORS; s++) begin
      sectors[s] = |banks[s*WORDS_PER_SECTOR+:WORDS_PER_SECTOR];
    end
    return sectors;
  endfunction

endpackage
