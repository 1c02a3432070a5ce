// ============================================================================
// yws_csr.sv : APB3 control registers, counters and fault log
// ============================================================================

module yws_csr
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1,
    parameter int NUM_BANKS = 4,
    parameter int NUM_CU    = 8
) (
    input logic clk,
    // The bound checker samples rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB3
    input  logic        apb_ws_psel_x,
    input  logic        apb_ws_penable_x,
    input  logic        apb_ws_pwrite_x,
    input  logic [11:0] apb_ws_paddr_x,
    input  logic [31:0] apb_ws_pwdata_x,
    output logic [31:0] ws_apb_prdata_x,
    output logic        ws_apb_pready_x,
    output logic        ws_apb_pslverr_x,

    // Counter events
    input logic [NUM_SCHED-1:0]      sch_cr_issue_i,
    input logic [          4:0]      oc_cr_collecting_x,
    input logic [          4:0]      oc_cr_collected_x,
    input logic [          4:0]      oc_cr_conflict_x,
    input logic [NUM_SCHED-1:0]      oc_cr_replay_x,
    input logic [NUM_SCHED-1:0][4:0] oc_cr_held_x,

    // Fault log and protocol errors
    input logic    wc_cr_fault_valid_x,
    input retire_t wc_cr_fault_x,
    input logic    oc_cr_perr_valid_x,
    input perr_e   oc_cr_perr_x,
    input logic    wb_cr_perr_valid_x
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int ADDR_W = 12;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [31:0] reg_word_t;

  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_CONFIG = 12'h004;
  localparam addr_t ADDR_CTRL = 12'h008;
  localparam addr_t ADDR_FAULT_COUNT = 12'h010;
  localparam addr_t ADDR_FAULT_INFO = 12'h014;
  localparam addr_t ADDR_FAULT_PC = 12'h018;
  localparam addr_t ADDR_PERR_INFO = 12'h01C;
  localparam addr_t ADDR_CYCLES = 12'h040;
  localparam addr_t ADDR_ISSUED0 = 12'h044;
  localparam addr_t ADDR_ISSUED1 = 12'h048;
  localparam addr_t ADDR_COLLECT_SUM = 12'h04C;
  localparam addr_t ADDR_COLLECT_COUNT = 12'h050;
  localparam addr_t ADDR_BANK_CONFLICTS = 12'h054;
  localparam addr_t ADDR_REPLAYS = 12'h058;
  localparam addr_t ADDR_UNITS_HELD0 = 12'h05C;
  localparam addr_t ADDR_UNITS_HELD1 = 12'h060;

  localparam reg_word_t ID_VALUE = 32'h5957_5300 | reg_word_t'(NUM_SCHED);

  typedef struct packed {
    logic [7:0] collector_units;
    logic [3:0] log2_banks;
    logic [3:0] schedulers;
    logic [7:0] lanes;
    logic [7:0] warps;
  } config_reg_t;

  localparam config_reg_t CONFIG_VALUE = '{
      collector_units: 8'(NUM_CU),
      log2_banks: 4'($clog2(NUM_BANKS)),
      schedulers: 4'(NUM_SCHED),
      lanes: 8'(NUM_LANES),
      warps: 8'(NUM_WARPS)
  };

  // CTRL bits
  localparam int CTRL_COUNT_ENABLE = 0;
  localparam int CTRL_COUNT_CLEAR = 1;
  localparam int CTRL_FAULT_CLEAR = 2;

  typedef struct packed {
    logic        valid;
    logic [11:0] reserved_19;
    status_e     status;
    logic [3:0]  reserved_12;
    cta_t        cta;
    logic [1:0]  reserved_6;
    warp_t       warp;
  } fault_info_t;

  localparam int PERR_COUNT_W = 16;

  typedef logic [PERR_COUNT_W-1:0] perr_count_t;

  typedef struct packed {
    logic        valid;
    logic [12:0] reserved_18;
    perr_e       kind;
    perr_count_t count;
  } perr_info_t;

  // Counter indices, in address order from CYCLES
  localparam int CNT_CYCLES = 0;
  localparam int CNT_ISSUED0 = 1;
  localparam int CNT_ISSUED1 = 2;
  localparam int CNT_COLLECT_SUM = 3;
  localparam int CNT_COLLECT_COUNT = 4;
  localparam int CNT_BANK_CONFLICTS = 5;
  localparam int CNT_REPLAYS = 6;
  localparam int CNT_UNITS_HELD0 = 7;
  localparam int CNT_UNITS_HELD1 = 8;
  localparam int NUM_COUNTERS = 9;
  localparam int EVENT_W = 5;

  typedef logic [EVENT_W-1:0] event_t;

  // ==========================================================================
  // APB access
  // ==========================================================================

  logic                           apb_access;
  logic                           apb_write;
  logic                           reg_mapped;
  logic                           reg_writable;
  reg_word_t                      reg_read_data;
  logic                           ctrl_write;
  logic                           count_clear;
  logic                           fault_clear;

  logic                           count_enable_q;
  reg_word_t   [NUM_COUNTERS-1:0] counter_q;
  reg_word_t                      fault_count_q;
  fault_info_t                    fault_info_q;
  pc_t                            fault_pc_q;
  perr_info_t                     perr_info_q;

  // Zero wait states. Ready stays low in reset, so an access waits for
  // the registers rather than completing against them.
  assign ws_apb_pready_x = rst_n;

  assign apb_access = apb_ws_psel_x && apb_ws_penable_x && ws_apb_pready_x;
  assign apb_write = apb_access && apb_ws_pwrite_x;

  // Read mux and decode
  always_comb begin
    reg_mapped    = 1'b1;
    reg_writable  = 1'b0;
    reg_read_data = '0;
    unique case (apb_ws_paddr_x)
      ADDR_ID:             reg_read_data = ID_VALUE;
      ADDR_CONFIG:         reg_read_data = CONFIG_VALUE;
      ADDR_CTRL: begin
        reg_writable                     = 1'b1;
        reg_read_data[CTRL_COUNT_ENABLE] = count_enable_q;
      end
      ADDR_FAULT_COUNT:    reg_read_data = fault_count_q;
      ADDR_FAULT_INFO:     reg_read_data = fault_info_q;
      ADDR_FAULT_PC:       reg_read_data = fault_pc_q;
      ADDR_PERR_INFO:      reg_read_data = perr_info_q;
      ADDR_CYCLES:         reg_read_data = counter_q[CNT_CYCLES];
      ADDR_ISSUED0:        reg_read_data = counter_q[CNT_ISSUED0];
      ADDR_ISSUED1:        reg_read_data = counter_q[CNT_ISSUED1];
      ADDR_COLLECT_SUM:    reg_read_data = counter_q[CNT_COLLECT_SUM];
      ADDR_COLLECT_COUNT:  reg_read_data = counter_q[CNT_COLLECT_COUNT];
      ADDR_BANK_CONFLICTS: reg_read_data = counter_q[CNT_BANK_CONFLICTS];
      ADDR_REPLAYS:        reg_read_data = counter_q[CNT_REPLAYS];
      ADDR_UNITS_HELD0:    reg_read_data = counter_q[CNT_UNITS_HELD0];
      ADDR_UNITS_HELD1:    reg_read_data = counter_q[CNT_UNITS_HELD1];
      default:             reg_mapped = 1'b0;
    endcase
  end

  assign ws_apb_prdata_x = (apb_access && !apb_ws_pwrite_x) ? reg_read_data : '0;
  assign ws_apb_pslverr_x = apb_access && (!reg_mapped || (apb_ws_pwrite_x && !reg_writable));

  // Write strobes
  assign ctrl_write = apb_write && (apb_ws_paddr_x == ADDR_CTRL);
  assign count_clear = ctrl_write && apb_ws_pwdata_x[CTRL_COUNT_CLEAR];
  assign fault_clear = ctrl_write && apb_ws_pwdata_x[CTRL_FAULT_CLEAR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_enable_q <= 1'b1;
    end else if (ctrl_write) begin
      count_enable_q <= apb_ws_pwdata_x[CTRL_COUNT_ENABLE];
    end
  end

  // ==========================================================================
  // Performance counters
  // ==========================================================================

  // Event inputs are registered as they arrive, with no logic in front, and
  // the enable and clear of their own cycle travel with them. A counter
  // therefore still shows an event two cycles after it happens.
  typedef struct packed {
    logic [NUM_SCHED-1:0]              issue;
    event_t                            collecting;
    event_t                            collected;
    event_t                            conflict;
    logic [NUM_SCHED-1:0]              replay;
    logic [NUM_SCHED-1:0][EVENT_W-1:0] held;
  } event_in_t;

  event_in_t                    event_in_d;
  event_in_t                    event_in_q;
  logic                         count_on_q;
  event_t    [NUM_COUNTERS-1:0] event_x;
  event_t                       replay_sum;
  logic                         issue_second;
  event_t                       held_second;

  assign event_in_d = '{
          issue: sch_cr_issue_i,
          collecting: oc_cr_collecting_x,
          collected: oc_cr_collected_x,
          conflict: oc_cr_conflict_x,
          replay: oc_cr_replay_x,
          held: oc_cr_held_x
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_in_q <= '0;
      count_on_q <= 1'b0;
    end else begin
      event_in_q <= event_in_d;
      count_on_q <= count_enable_q && !count_clear;
    end
  end

  always_comb begin
    replay_sum = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      replay_sum += event_t'(event_in_q.replay[s]);
    end
  end

  if (NUM_SCHED > 1) begin : g_second
    assign issue_second = event_in_q.issue[1];
    assign held_second  = event_in_q.held[1];
  end else begin : g_single
    assign issue_second = 1'b0;
    assign held_second  = '0;
  end

  always_comb begin
    event_x = '0;
    if (count_on_q) begin
      event_x[CNT_CYCLES]         = event_t'(1);
      event_x[CNT_ISSUED0]        = event_t'(event_in_q.issue[0]);
      event_x[CNT_ISSUED1]        = event_t'(issue_second);
      event_x[CNT_COLLECT_SUM]    = event_in_q.collecting;
      event_x[CNT_COLLECT_COUNT]  = event_in_q.collected;
      event_x[CNT_BANK_CONFLICTS] = event_in_q.conflict;
      event_x[CNT_REPLAYS]        = replay_sum;
      event_x[CNT_UNITS_HELD0]    = event_in_q.held[0];
      event_x[CNT_UNITS_HELD1]    = held_second;
    end
  end

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    logic counter_en;

    assign counter_en = count_clear || (event_x[i] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[i] <= '0;
      end else if (counter_en) begin
        counter_q[i] <= count_clear ? '0 : counter_q[i] + reg_word_t'(event_x[i]);
      end
    end
  end

  // ==========================================================================
  // Fault log
  // ==========================================================================

  // A fault that arrives in the cycle of a clear is logged after the clear
  logic        fault_log_en;
  reg_word_t   fault_count_base;
  fault_info_t fault_info_d;

  assign fault_log_en     = wc_cr_fault_valid_x || fault_clear;
  assign fault_count_base = fault_clear ? '0 : fault_count_q;

  always_comb begin
    fault_info_d        = '0;
    fault_info_d.valid  = wc_cr_fault_valid_x;
    fault_info_d.status = wc_cr_fault_x.status;
    fault_info_d.cta    = wc_cr_fault_x.cta;
    fault_info_d.warp   = wc_cr_fault_x.warp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_count_q <= '0;
      fault_info_q  <= '0;
      fault_pc_q    <= '0;
    end else if (fault_log_en) begin
      if (!wc_cr_fault_valid_x) begin
        fault_count_q <= '0;
        fault_info_q  <= '0;
        fault_pc_q    <= '0;
      end else begin
        fault_count_q <= (fault_count_base == '1) ? fault_count_base : fault_count_base + 1'b1;
        fault_info_q  <= fault_info_d;
        fault_pc_q    <= wc_cr_fault_x.pc;
      end
    end
  end

  // ==========================================================================
  // Protocol errors
  // ==========================================================================

  // Reports are registered on entry, and the fault clear is delayed with them
  // so that a report in the cycle of a clear is still kept. When both sources
  // report in one cycle the collector kind is kept.
  logic                         perr_oc_valid_q;
  perr_e                        perr_oc_kind_q;
  logic                         perr_wb_valid_q;
  logic                         perr_clear_q;
  logic                         perr_valid;
  logic        [           1:0] perr_events;
  perr_count_t                  perr_count_base;
  logic        [PERR_COUNT_W:0] perr_count_sum;
  logic                         perr_log_en;
  perr_info_t                   perr_info_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_oc_valid_q <= 1'b0;
      perr_oc_kind_q  <= PERR_WB_FREE_ENTRY;
      perr_wb_valid_q <= 1'b0;
      perr_clear_q    <= 1'b0;
    end else begin
      perr_oc_valid_q <= oc_cr_perr_valid_x;
      perr_oc_kind_q  <= oc_cr_perr_x;
      perr_wb_valid_q <= wb_cr_perr_valid_x;
      perr_clear_q    <= fault_clear;
    end
  end

  assign perr_valid      = perr_oc_valid_q || perr_wb_valid_q;
  assign perr_events     = 2'(perr_oc_valid_q) + 2'(perr_wb_valid_q);
  assign perr_count_base = perr_clear_q ? '0 : perr_info_q.count;
  assign perr_count_sum  = {1'b0, perr_count_base} + (PERR_COUNT_W + 1)'(perr_events);
  assign perr_log_en     = perr_valid || perr_clear_q;

  always_comb begin
    perr_info_d = '0;
    if (perr_valid) begin
      perr_info_d.valid = 1'b1;
      perr_info_d.kind  = perr_oc_valid_q ? perr_oc_kind_q : PERR_WB_FREE_ENTRY;
      perr_info_d.count = perr_count_sum[PERR_COUNT_W] ? '1 : perr_count_sum[PERR_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_info_q <= '0;
    end else if (perr_log_en) begin
      perr_info_q <= perr_info_d;
    end
  end

endmodule
