// ============================================================================
// yws_ldst_bfm.sv : load-store pipe with memory and lane rejection
// ============================================================================

module yws_ldst_bfm
  import yws_pkg::*;
  import yws_isa_pkg::*;
  import yws_tb_pkg::*;
#(
    parameter int PORT      = 0,
    parameter int NUM_SCHED = 1
) (
    input  logic      clk,
    input  logic      ws_env_rst_n,
    input  logic      ws_ldst_valid_d,
    input  dispatch_t ws_pipe_payload_d,
    output logic      ldst_ws_credit_d,
    output logic      ldst_ws_accept_valid_d,
    input  logic      ws_ldst_accept_ready_d,
    output mask_t     ldst_ws_reject_mask_d,
    output logic      ldst_ws_wb_valid_w,
    input  logic      ws_ldst_wb_ready_w,
    output wb_t       ldst_ws_wb_w
);

  localparam int MAX_GROUPS = 4;

  typedef struct {
    longint    due;
    dispatch_t payload;
  } request_t;

  yws_pipe_port state = new(PORT, PIPE_LDST);
  request_t     requests                     [$];
  int           full_rejects                 [int];
  bit           in_reset = 1;
  bit           accept_valid;
  bit           accept_stray;
  mask_t        reject_mask;

  // ==========================================================================
  // Reset
  // ==========================================================================

  function automatic void drive_idle();
    ldst_ws_credit_d       = 1'b0;
    ldst_ws_accept_valid_d = 1'b0;
    ldst_ws_reject_mask_d  = '0;
    ldst_ws_wb_valid_w     = 1'b0;
    ldst_ws_wb_w           = '0;
  endfunction

  function automatic void enter_reset();
    if (!in_reset) begin
      state.drop();
      requests.delete();
      full_rejects.delete();
      ldst_loads_pending[PORT]  = 0;
      ldst_stores_pending[PORT] = 0;
      for (int warp = PORT; warp < NUM_WARPS; warp += NUM_SCHED) begin
        ldst_outstanding[warp] = 0;
        replay_expected[warp]  = 0;
      end
    end
    in_reset     = 1;
    accept_valid = 0;
    accept_stray = 0;
    drive_idle();
  endfunction

  // ==========================================================================
  // Reject choice
  // ==========================================================================

  function automatic mask_t choose_reject(dispatch_t payload);
    mask_t mask;
    mask_t reject;
    int    warp;
    mask = payload.mask;
    warp = int'(payload.warp);

    case (ldst_reject_mode)
      REJECT_ALL_BUT_ONE: return mask & (mask - 1'b1);

      REJECT_ALL_N: begin
        if (!full_rejects.exists(warp)) full_rejects[warp] = 0;
        if (full_rejects[warp] < ldst_reject_all_times) begin
          full_rejects[warp]++;
          return mask;
        end
        full_rejects.delete(warp);
        return '0;
      end

      default: begin
        if (chance(ldst_full_reject_pct)) return mask;
        if (popcount(mask) < 2 || !chance(ldst_reject_pct)) return '0;

        // Partial, at least one lane on each side
        reject = mask & mask_t'($urandom());
        if (reject == '0) reject = mask & ~(mask & (mask - 1'b1));
        if (reject == mask) reject = mask & (mask - 1'b1);
        return reject;
      end
    endcase
  endfunction

  // ==========================================================================
  // Memory access at accept
  // ==========================================================================

  function automatic void perform(dispatch_t payload, mask_t accepted);
    bit              store;
    longint unsigned address;
    wb_t             loaded;
    mask_t           group_mask[MAX_GROUPS];
    int              groups;
    pipe_item_t      item;

    store = ldst_is_store(payload.uop.opcode);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      loaded.data[lane] = $urandom();
      if (!accepted[lane]) continue;
      address = ldst_address(payload.uop.opcode, payload.operand[0][lane], payload.uop.imm, lane,
                             int'(payload.warp));
      if (store) memory[address] = payload.operand[1][lane];
      else loaded.data[lane] = memory_read(address);
    end
    if (store || !payload.uop.dst_valid || accepted == '0) return;

    // Lane groups, each with its own latency
    groups = ldst_one_transfer != 0 ? 1 : pick_range(1, MAX_GROUPS);
    foreach (group_mask[group]) group_mask[group] = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (accepted[lane]) group_mask[pick_range(0, groups-1)][lane] = 1'b1;
    end

    loaded.warp = payload.warp;
    loaded.tag  = payload.tag;
    loaded.dst  = payload.uop.dst;
    for (int group = 0; group < groups; group++) begin
      if (group_mask[group] == '0) continue;
      item.due            = cycle + longint'(pick_range(ldst_latency_min, ldst_latency_max));
      item.has_wb         = 1;
      item.returns_credit = 0;
      item.wb             = loaded;
      item.wb.mask        = group_mask[group];
      state.push(item);
    end
  endfunction

  // ==========================================================================
  // Edge
  // ==========================================================================

  function automatic void sample ();
    request_t  request;
    dispatch_t payload;
    mask_t     accepted;
    int        warp;
    bit        replay;

    if (ws_ldst_accept_ready_d !== 1'b1) begin
      fail($sformatf(
           "LDST port %0d accept ready low out of reset (first edge %0d)", PORT, env_first_edge));
    end
    if (ldst_ws_credit_d) state.credit_seen();
    if (ldst_ws_wb_valid_w && ws_ldst_wb_ready_w) state.writeback_seen();

    // Accept with no request outstanding, dropped by the block
    if (accept_valid && accept_stray && ws_ldst_accept_ready_d) begin
      stray_accepts[PORT]++;
      accept_stray = 0;
      accept_valid = 0;
    end

    // Accept, oldest request first
    if (accept_valid && ws_ldst_accept_ready_d) begin
      request  = requests.pop_front();
      payload  = request.payload;
      warp     = int'(payload.warp);
      accepted = payload.mask & ~reject_mask;
      perform(payload, accepted);
      model.ldst_accept(PORT, reject_mask);
      ldst_outstanding[warp] = 0;
      if (reject_mask != '0) begin
        replay_expected[warp] = 1;
        replay_mask[warp]     = reject_mask;
        replay_payload[warp]  = payload;
        replay_count[PORT]++;
      end
      if (ldst_is_store(payload.uop.opcode)) ldst_stores_pending[PORT]--;
      else ldst_loads_pending[PORT]--;
      pipe_pending[PORT][PIPE_LDST]--;
      state.owed++;
      accept_valid = 0;
    end

    // Request
    if (ws_ldst_valid_d) begin
      payload = ws_pipe_payload_d;
      warp    = int'(payload.warp);
      replay  = replay_expected[warp];
      state.dispatch_seen(payload);
      if (replay) replay_expected[warp] = 0;
      else issue_count[PORT]++;
      ldst_outstanding[warp] = 1;
      request.due            = cycle + longint'(pick_range(ldst_accept_min, ldst_accept_max));
      request.payload        = payload;
      requests.push_back(request);
      if (ldst_is_store(payload.uop.opcode)) ldst_stores_pending[PORT]++;
      else ldst_loads_pending[PORT]++;
      pipe_pending[PORT][PIPE_LDST]++;
    end
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  function automatic void drive();
    if (in_reset) begin
      in_reset = 0;
      state.random_order = 1;
      state.start(ldst_credits);
    end

    // A stray accept goes out only while no request is outstanding or on the port
    if (!accept_valid && stray_accept_left[PORT] > 0 && requests.size() == 0 &&
        ws_ldst_valid_d !== 1'b1) begin
      stray_accept_left[PORT]--;
      reject_mask  = stray_accepts[PORT] % 3 == 0 ? '0 :
          stray_accepts[PORT] % 3 == 1 ? '1 : mask_t'($urandom());
      accept_stray = 1;
      accept_valid = 1;
    end

    if (!accept_valid && requests.size() > 0 && requests[0].due <= cycle && !chance(
            ldst_accept_gap_pct
        )) begin
      reject_mask  = choose_reject(requests[0].payload);
      accept_valid = 1;
    end
    ldst_ws_accept_valid_d = accept_valid;
    ldst_ws_reject_mask_d  = accept_valid ? reject_mask : '0;

    ldst_ws_wb_valid_w     = state.next_writeback(cycle);
    ldst_ws_wb_w           = ldst_ws_wb_valid_w ? state.current.wb : '0;
    ldst_ws_credit_d       = state.next_credit(cycle, ws_ldst_valid_d);
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================

  initial begin
    drive_idle();
    forever begin
      @(posedge clk or negedge ws_env_rst_n);
      if (ws_env_rst_n === 1'b1) sample ();
      else enter_reset();

      @(negedge clk);
      if (ws_env_rst_n !== 1'b1) enter_reset();
      else drive();
    end
  end

endmodule
