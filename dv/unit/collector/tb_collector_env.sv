// ============================================================================
// tb_collector_env.sv : collector and register file test environment
// ============================================================================

module tb_collector_env
  import yws_pkg::*;
#(
    parameter int    NUM_SCHED = 1,
    parameter int    NUM_BANKS = 4,
    parameter int    BANK_ROWS = 512,
    parameter int    NUM_CU    = 8,
    parameter int    SEED      = 1,
    parameter string NAME      = "single"
) (
    input  logic clk,
    output logic done
);

  localparam int REGS = 40;
  localparam int ROWS_PER_WARP = (REGS + NUM_BANKS - 1) / NUM_BANKS;
  localparam int LW = NUM_WARPS / NUM_SCHED;
  localparam int PIPE_ALU = 0;
  localparam int PIPE_SFU = 1;
  localparam int PIPE_LDST = 2;
  localparam int DRAIN_LIMIT = 20000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                           rst_n;
  logic      [NUM_SCHED-1:0]      sch_oc_alloc_valid_i;
  issue_t    [NUM_SCHED-1:0]      sch_oc_alloc_i;
  logic      [NUM_SCHED-1:0]      oc_sch_cu_available_i;
  logic      [NUM_SCHED-1:0]      oc_sch_cu_spare_i;
  logic      [NUM_SCHED-1:0]      oc_sch_cu_hint_i;
  logic      [NUM_WARPS-1:0]      oc_cu_held_x;
  row_t      [NUM_WARPS-1:0]      wc_oc_reg_base_x;
  logic      [NUM_BANKS-1:0]      oc_rf_read_valid_c1;
  row_t      [NUM_BANKS-1:0]      oc_rf_read_row_c1;
  row_data_t [NUM_BANKS-1:0]      rf_oc_read_data_c3;
  logic      [NUM_BANKS-1:0]      wb_oc_urgent_c1;
  logic      [NUM_BANKS-1:0]      oc_wb_read_grant_c1;
  logic      [NUM_SCHED-1:0]      ws_alu_valid_d;
  logic      [NUM_SCHED-1:0]      ws_sfu_valid_d;
  logic      [NUM_SCHED-1:0]      ws_ldst_valid_d;
  dispatch_t [NUM_SCHED-1:0]      ws_pipe_payload_d;
  logic      [NUM_SCHED-1:0]      alu_ws_credit_d;
  logic      [NUM_SCHED-1:0]      sfu_ws_credit_d;
  logic      [NUM_SCHED-1:0]      ldst_ws_credit_d;
  logic      [NUM_SCHED-1:0]      ldst_ws_accept_valid_d;
  logic      [NUM_SCHED-1:0]      ws_ldst_accept_ready_d;
  mask_t     [NUM_SCHED-1:0]      ldst_ws_reject_mask_d;
  logic      [NUM_SCHED-1:0]      oc_rs_branch_valid_d;
  logic      [NUM_SCHED-1:0]      rs_oc_branch_ready_d;
  branch_t   [NUM_SCHED-1:0]      oc_rs_branch_d;
  logic      [          4:0]      oc_cr_collecting_x;
  logic      [          4:0]      oc_cr_collected_x;
  logic      [          4:0]      oc_cr_conflict_x;
  logic      [NUM_SCHED-1:0]      oc_cr_replay_x;
  logic      [NUM_SCHED-1:0][4:0] oc_cr_held_x;
  logic                           oc_cr_perr_valid_x;
  perr_e                          oc_cr_perr_x;
  logic      [NUM_BANKS-1:0]      wb_rf_write_valid_c1;
  row_t      [NUM_BANKS-1:0]      wb_rf_write_row_c1;
  mask_t     [NUM_BANKS-1:0]      wb_rf_write_mask_c1;
  row_data_t [NUM_BANKS-1:0]      wb_rf_write_data_c1;
  logic      [NUM_BANKS-1:0]      bank_read_c2;

  yws_collector #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS),
      .NUM_CU   (NUM_CU)
  ) u_collector (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sch_oc_alloc_valid_i  (sch_oc_alloc_valid_i),
      .sch_oc_alloc_i        (sch_oc_alloc_i),
      .oc_sch_cu_available_i (oc_sch_cu_available_i),
      .oc_sch_cu_spare_i     (oc_sch_cu_spare_i),
      .oc_sch_cu_hint_i      (oc_sch_cu_hint_i),
      .oc_cu_held_x          (oc_cu_held_x),
      .wc_oc_reg_base_x      (wc_oc_reg_base_x),
      .oc_rf_read_valid_c1   (oc_rf_read_valid_c1),
      .oc_rf_read_row_c1     (oc_rf_read_row_c1),
      .rf_oc_read_data_c3    (rf_oc_read_data_c3),
      .wb_oc_urgent_c1       (wb_oc_urgent_c1),
      .oc_wb_read_grant_c1   (oc_wb_read_grant_c1),
      .ws_alu_valid_d        (ws_alu_valid_d),
      .ws_sfu_valid_d        (ws_sfu_valid_d),
      .ws_ldst_valid_d       (ws_ldst_valid_d),
      .ws_pipe_payload_d     (ws_pipe_payload_d),
      .alu_ws_credit_d       (alu_ws_credit_d),
      .sfu_ws_credit_d       (sfu_ws_credit_d),
      .ldst_ws_credit_d      (ldst_ws_credit_d),
      .ldst_ws_accept_valid_d(ldst_ws_accept_valid_d),
      .ws_ldst_accept_ready_d(ws_ldst_accept_ready_d),
      .ldst_ws_reject_mask_d (ldst_ws_reject_mask_d),
      .oc_rs_branch_valid_d  (oc_rs_branch_valid_d),
      .rs_oc_branch_ready_d  (rs_oc_branch_ready_d),
      .oc_rs_branch_d        (oc_rs_branch_d),
      .oc_cr_collecting_x    (oc_cr_collecting_x),
      .oc_cr_collected_x     (oc_cr_collected_x),
      .oc_cr_conflict_x      (oc_cr_conflict_x),
      .oc_cr_replay_x        (oc_cr_replay_x),
      .oc_cr_held_x          (oc_cr_held_x),
      .oc_cr_perr_valid_x    (oc_cr_perr_valid_x),
      .oc_cr_perr_x          (oc_cr_perr_x)
  );

  yws_regfile #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_regfile (
      .clk                 (clk),
      .rst_n               (rst_n),
      .oc_rf_read_valid_c1 (oc_rf_read_valid_c1),
      .oc_rf_read_row_c1   (oc_rf_read_row_c1),
      .rf_oc_read_data_c3  (rf_oc_read_data_c3),
      .wb_rf_write_valid_c1(wb_rf_write_valid_c1),
      .wb_rf_write_row_c1  (wb_rf_write_row_c1),
      .wb_rf_write_mask_c1 (wb_rf_write_mask_c1),
      .wb_rf_write_data_c1 (wb_rf_write_data_c1)
  );

  // Read request flop of every bank, which drives the RAM pins in C2
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_read
    assign bank_read_c2[b] = u_regfile.g_bank[b].u_bank.read_valid_q;
  end

  // ==========================================================================
  // Reference state
  // ==========================================================================

  typedef struct {
    int        port;
    dispatch_t expected;
    int        alloc_cycle;
    int        first_dispatch;
    int        dispatches;
    int        reads;
    bit        waiting_accept;
    bit        done;
  } record_t;

  typedef struct {
    int id;
    int cycle;
  } ldst_entry_t;

  typedef struct {
    warp_t     warp;
    int        register_index;
    mask_t     mask;
    row_data_t data;
  } write_t;

  record_t                     records           [int];
  int                          order_q           [NUM_WARPS] [        $];
  int                          busy              [NUM_WARPS] [     REGS];
  row_data_t                   model             [NUM_WARPS] [     REGS];
  ldst_entry_t                 ldst_q            [NUM_SCHED] [        $];
  dispatch_t                   alloc_q           [NUM_SCHED] [        $];
  write_t                      write_q           [NUM_BANKS] [        $];
  mask_t                       reject_q          [NUM_SCHED] [        $];
  perr_e                       perr_expect_q     [        $];

  int                          cycle;
  int                          next_id;
  int                          tb_credit         [NUM_SCHED] [NUM_PIPES];
  int                          credit_q          [NUM_SCHED] [NUM_PIPES];
  int                          held              [NUM_SCHED];
  int                          free_pending      [NUM_SCHED];
  int                          just_freed        [NUM_SCHED];
  bit                          branch_seen       [NUM_SCHED];
  bit                          accept_none_req   [NUM_SCHED];
  int                          allocs            [NUM_SCHED];
  longint                      reads_seen;
  longint                      reads_expected;
  longint                      collected_sum;
  longint                      collecting_sum;
  longint                      conflict_sum;
  longint                      sourced_allocs;
  longint                      replays_sent;
  longint                      replays_seen;
  longint                      dispatch_count;
  longint                      branch_count;
  logic        [NUM_SCHED-1:0] last_available;
  logic        [NUM_SCHED-1:0] last_spare;
  logic        [NUM_SCHED-1:0] available_log     [int];
  logic        [NUM_BANKS-1:0] last_read_grant;
  int                          write_cycle       [NUM_BANKS];
  bit                          write_c1          [NUM_BANKS];

  // Traffic knobs
  int                          alloc_rate;
  int                          warp_pool;
  int                          credit_rate       [NUM_PIPES];
  int                          credit_limit      [NUM_PIPES];
  int                          accept_rate;
  int                          reject_rate;
  int                          reject_all_rate;
  int                          branch_ready_rate;
  int                          write_rate;
  int                          urgent_rate;
  logic        [NUM_BANKS-1:0] urgent_force;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int bank_of(int warp, int register_index);
    return (register_index + warp) % NUM_BANKS;
  endfunction

  function automatic row_t row_of(int warp, int register_index);
    return row_t'(warp * ROWS_PER_WARP + register_index / NUM_BANKS);
  endfunction

  function automatic row_data_t random_row();
    row_data_t row;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      row[lane] = chance(25) ? '0 : $urandom;
    end
    return row;
  endfunction

  function automatic mask_t random_mask();
    mask_t mask;
    if (chance(20)) begin
      return '1;
    end
    do begin
      mask = $urandom;
    end while (mask == '0);
    return mask;
  endfunction

  function automatic write_t full_write(int warp, int register_index);
    write_t write;
    write.warp           = warp_t'(warp);
    write.register_index = register_index;
    write.mask           = '1;
    write.data           = random_row();
    return write;
  endfunction

  function automatic int distinct_sources(uop_t uop);
    int count;
    count = 0;
    for (int k = 0; k < NUM_SRC; k++) begin
      bit seen;
      seen = 1'b0;
      for (int j = 0; j < k; j++) begin
        seen |= uop.src_valid[j] && uop.src[j] == uop.src[k];
      end
      if (uop.src_valid[k] && !seen) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int pipe_of(unit_e unit);
    case (unit)
      UNIT_ALU: return PIPE_ALU;
      UNIT_SFU: return PIPE_SFU;
      default:  return PIPE_LDST;
    endcase
  endfunction

  task automatic fail(string message);
    $display("[%s] cycle %0d: %s", NAME, cycle, message);
    $fatal(1, "[%s] collector test failed", NAME);
  endtask

  // Build an allocation; operands are taken from the model when it issues
  function automatic dispatch_t make_issue(int port, int warp, unit_e unit,
                                           logic [NUM_SRC-1:0] src_valid, int src0, int src1,
                                           int src2, mask_t mask);
    dispatch_t issue;
    issue               = '0;
    issue.warp          = warp_t'(warp);
    issue.tag           = tag_t'($urandom);
    issue.pc            = pc_t'(next_id);
    issue.mask          = mask;
    issue.uop.unit      = unit;
    issue.uop.opcode    = (unit == UNIT_CTRL) ? CTRL_BRA : OPCODE_W'($urandom);
    issue.uop.dst_valid = (unit != UNIT_CTRL) && chance(70);
    issue.uop.dst       = reg_t'($urandom_range(REGS - 1, 0));
    issue.uop.src_valid = src_valid;
    issue.uop.src[0]    = reg_t'(src0);
    issue.uop.src[1]    = reg_t'(src1);
    issue.uop.src[2]    = reg_t'(src2);
    issue.uop.imm       = $urandom;
    issue.uop.rpc       = $urandom;
    next_id++;
    if (warp % NUM_SCHED != port) begin
      $fatal(1, "[%s] warp %0d does not belong to scheduler %0d", NAME, warp, port);
    end
    return issue;
  endfunction

  function automatic dispatch_t random_issue(int port);
    int                  warp;
    int                  pick;
    unit_e               unit;
    logic  [NUM_SRC-1:0] src_valid;
    int                  src       [NUM_SRC];
    warp = port + NUM_SCHED * $urandom_range(warp_pool - 1, 0);
    pick = $urandom_range(99, 0);
    unit = pick < 45 ? UNIT_ALU : pick < 60 ? UNIT_SFU : pick < 88 ? UNIT_LDST : UNIT_CTRL;
    for (int k = 0; k < NUM_SRC; k++) begin
      src[k] = $urandom_range(REGS - 1, 0);
      if (k > 0 && chance(25)) begin
        src[k] = src[$urandom_range(k-1, 0)];
      end
      src_valid[k] = chance(65);
    end
    if (unit == UNIT_CTRL) begin
      src_valid = 3'b001;
    end
    return make_issue(port, warp, unit, src_valid, src[0], src[1], src[2], random_mask());
  endfunction

  task automatic finish_record(int id);
    dispatch_t expected;
    expected = records[id].expected;
    if (order_q[expected.warp].size() == 0 || order_q[expected.warp][0] != id) begin
      fail($sformatf("instruction %0d of warp %0d completes out of order", id, expected.warp));
    end
    void'(order_q[expected.warp].pop_front());
    for (int k = 0; k < NUM_SRC; k++) begin
      if (expected.uop.src_valid[k]) begin
        busy[expected.warp][expected.uop.src[k]]--;
      end
    end
    records[id].done = 1'b1;
  endtask

  function automatic bit all_done();
    foreach (records[id]) begin
      if (!records[id].done) begin
        return 1'b0;
      end
    end
    for (int p = 0; p < NUM_SCHED; p++) begin
      if (alloc_q[p].size() != 0 || branch_seen[p]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Observation of registered outputs
  // ==========================================================================

  task automatic observe_dispatch();
    for (int p = 0; p < NUM_SCHED; p++) begin
      logic      [NUM_PIPES-1:0] valid;
      dispatch_t                 payload;
      dispatch_t                 expected;
      int                        id;
      int                        pipe;
      valid = {ws_ldst_valid_d[p], ws_sfu_valid_d[p], ws_alu_valid_d[p]};
      if (valid == '0) begin
        continue;
      end
      if (!$onehot(valid)) begin
        fail($sformatf("port %0d dispatches to pipes %b", p, valid));
      end
      payload = ws_pipe_payload_d[p];
      id      = int'(payload.pc);
      if (!records.exists(id) || records[id].done) begin
        fail($sformatf("port %0d dispatches unknown instruction %0d", p, id));
      end
      expected = records[id].expected;
      pipe = pipe_of(expected.uop.unit);
      if (expected.uop.unit == UNIT_CTRL || !valid[pipe] || records[id].port != p) begin
        fail($sformatf(
             "instruction %0d on port %0d pipe %b, expected port %0d pipe %0d",
             id,
             p,
             valid,
             records[id].port,
             pipe
             ));
      end
      if (tb_credit[p][pipe] == 0) begin
        fail($sformatf("port %0d pipe %0d dispatches without a credit", p, pipe));
      end
      tb_credit[p][pipe]--;
      if (order_q[expected.warp][0] != id) begin
        fail($sformatf(
             "instruction %0d of warp %0d dispatches ahead of %0d",
             id,
             expected.warp,
             order_q[expected.warp][0]
             ));
      end
      if (payload.warp != expected.warp || payload.tag != expected.tag || payload.uop != expected.uop
          || payload.mask != expected.mask) begin
        fail($sformatf(
             "instruction %0d payload fields differ: mask %h expected %h",
             id,
             payload.mask,
             expected.mask
             ));
      end
      for (int k = 0; k < NUM_SRC; k++) begin
        if (expected.uop.src_valid[k] && payload.operand[k] != expected.operand[k]) begin
          fail($sformatf(
               "instruction %0d operand %0d (warp %0d r%0d) differs",
               id,
               k,
               expected.warp,
               expected.uop.src[k]
               ));
        end
      end
      if (records[id].waiting_accept) begin
        fail($sformatf("instruction %0d dispatches again before its accept", id));
      end
      if (records[id].dispatches == 0) begin
        records[id].first_dispatch = cycle;
      end
      records[id].dispatches++;
      dispatch_count++;
      if (pipe == PIPE_LDST) begin
        records[id].waiting_accept = 1'b1;
        ldst_q[p].push_back('{id: id, cycle: cycle});
      end else begin
        finish_record(id);
        held[p]--;
      end
    end
  endtask

  task automatic observe_branch();
    for (int p = 0; p < NUM_SCHED; p++) begin
      branch_t   branch;
      dispatch_t expected;
      mask_t     taken;
      int        id;
      if (!oc_rs_branch_valid_d[p] || branch_seen[p]) begin
        continue;
      end
      branch_seen[p] = 1'b1;
      branch         = oc_rs_branch_d[p];
      id             = int'(branch.pc);
      if (!records.exists(id) || records[id].done || records[id].port != p) begin
        fail($sformatf("resolver %0d holds unknown branch %0d", p, id));
      end
      expected = records[id].expected;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        taken[lane] = expected.mask[lane] && expected.operand[0][lane] != '0;
      end
      if (expected.uop.unit != UNIT_CTRL || branch.warp != expected.warp
          || branch.target != expected.uop.imm || branch.rpc != expected.uop.rpc
          || branch.active != expected.mask || branch.taken != taken) begin
        fail($sformatf("branch %0d resolved wrongly: taken %h expected %h", id, branch.taken, taken
             ));
      end
      if (order_q[expected.warp][0] != id) begin
        fail($sformatf(
             "branch %0d of warp %0d resolves ahead of %0d",
             id,
             expected.warp,
             order_q[expected.warp][0]
             ));
      end
      records[id].first_dispatch = cycle;
      records[id].dispatches++;
      branch_count++;
      finish_record(id);
      held[p]--;
    end
  endtask

  task automatic observe_status();
    if (oc_cr_perr_valid_x) begin
      if (perr_expect_q.size() == 0 || perr_expect_q[0] != oc_cr_perr_x) begin
        fail($sformatf("unexpected protocol error %s", oc_cr_perr_x.name()));
      end
      void'(perr_expect_q.pop_front());
    end
    if (oc_cr_collecting_x > 5'(NUM_CU) || oc_cr_collected_x > oc_cr_collecting_x
        || oc_cr_conflict_x > 5'(NUM_BANKS)) begin
      fail("counter events out of range");
    end
    collecting_sum += longint'(oc_cr_collecting_x);
    collected_sum += longint'(oc_cr_collected_x);
    conflict_sum += longint'(oc_cr_conflict_x);
    for (int p = 0; p < NUM_SCHED; p++) begin
      replays_seen += longint'(oc_cr_replay_x[p]);
    end
    // The accept is registered in the design, so a unit freed by its accept
    // is still counted in the cycle after the reference drops it.
    for (int p = 0; p < NUM_SCHED; p++) begin
      if (int'(oc_cr_held_x[p]) != held[p] + just_freed[p]) begin
        fail(
            $sformatf(
            "scheduler %0d occupancy %0d, expected %0d", p, oc_cr_held_x[p], held[p] + just_freed[p]
            ));
      end
    end
    // The reference pops an LDST at its accept, a cycle before the design
    // frees the unit, so only an outstanding instruction is checked.
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (!oc_cu_held_x[w] && order_q[w].size() != 0) begin
        fail($sformatf(
             "warp %0d has instruction %0d outstanding but holds no unit", w, order_q[w][0]));
      end
    end
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic drive_branch_ready();
    for (int p = 0; p < NUM_SCHED; p++) begin
      rs_oc_branch_ready_d[p] = chance(branch_ready_rate);
      if (rs_oc_branch_ready_d[p] && oc_rs_branch_valid_d[p]) begin
        branch_seen[p] = 1'b0;
      end
    end
  endtask

  task automatic drive_credits();
    for (int p = 0; p < NUM_SCHED; p++) begin
      logic [NUM_PIPES-1:0] pulse;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        pulse[pipe] = 1'b0;
        if (credit_q[p][pipe] > 0) begin
          credit_q[p][pipe]--;
          pulse[pipe] = 1'b1;
        end else if (tb_credit[p][pipe] < credit_limit[pipe] && chance(credit_rate[pipe])) begin
          pulse[pipe] = 1'b1;
        end
        if (pulse[pipe]) begin
          tb_credit[p][pipe]++;
        end
      end
      alu_ws_credit_d[p]  = pulse[PIPE_ALU];
      sfu_ws_credit_d[p]  = pulse[PIPE_SFU];
      ldst_ws_credit_d[p] = pulse[PIPE_LDST];
    end
  endtask

  task automatic drive_accepts();
    for (int p = 0; p < NUM_SCHED; p++) begin
      ldst_ws_accept_valid_d[p] = 1'b0;
      ldst_ws_reject_mask_d[p]  = mask_t'($urandom);
      if (!ws_ldst_accept_ready_d[p]) begin
        fail($sformatf("accept %0d not ready out of reset", p));
      end
      if (accept_none_req[p]) begin
        accept_none_req[p]        = 1'b0;
        ldst_ws_accept_valid_d[p] = 1'b1;
        ldst_ws_reject_mask_d[p]  = '0;
        perr_expect_q.push_back(PERR_ACCEPT_NONE);
      end else if (ldst_q[p].size() != 0 && cycle > ldst_q[p][0].cycle
                   && (reject_q[p].size() != 0 || chance(
              accept_rate
          ))) begin
        int          id;
        mask_t       reject;
        ldst_entry_t entry;
        entry = ldst_q[p].pop_front();
        id    = entry.id;
        if (reject_q[p].size() != 0) begin
          reject = reject_q[p].pop_front();
        end else if (chance(reject_all_rate)) begin
          reject = '1;
        end else if (chance(reject_rate)) begin
          reject = mask_t'($urandom);
        end else begin
          reject = '0;
        end
        reject                     = reject & records[id].expected.mask;
        ldst_ws_accept_valid_d[p]  = 1'b1;
        ldst_ws_reject_mask_d[p]   = reject;
        records[id].waiting_accept = 1'b0;
        if (reject == '0) begin
          finish_record(id);
          free_pending[p]++;
        end else begin
          records[id].expected.mask = reject;
          replays_sent++;
        end
      end
    end
  endtask

  task automatic drive_urgent();
    for (int b = 0; b < NUM_BANKS; b++) begin
      wb_oc_urgent_c1[b] = urgent_force[b] | chance(urgent_rate);
    end
  endtask

  // Reads are counted at their grant in C1. The request goes to the bank in
  // the same cycle, and the bank's flop drives the RAM one cycle later.
  task automatic observe_reads();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (oc_rf_read_valid_c1[b] != oc_wb_read_grant_c1[b]) begin
        fail($sformatf(
             "bank %0d read request %b, granted %b",
             b,
             oc_rf_read_valid_c1[b],
             oc_wb_read_grant_c1[b]
             ));
      end
      if (bank_read_c2[b] != last_read_grant[b]) begin
        fail($sformatf(
             "bank %0d RAM read %b, granted %b in the cycle before",
             b,
             bank_read_c2[b],
             last_read_grant[b]
             ));
      end
      if (oc_wb_read_grant_c1[b]) begin
        reads_seen++;
        if (wb_oc_urgent_c1[b]) begin
          fail($sformatf("bank %0d read while its write is urgent", b));
        end
      end
    end
    last_read_grant = oc_wb_read_grant_c1;
  endtask

  // The write chosen in C1 goes to the bank in the same cycle, as from the
  // writeback unit, and reaches the RAM in C2
  task automatic drive_writes();
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_t write;
      bit     take;
      if (write_c1[b]) begin
        write_cycle[b] = cycle;
      end
      wb_rf_write_valid_c1[b] = 1'b0;
      wb_rf_write_row_c1[b]   = '0;
      wb_rf_write_mask_c1[b]  = '0;
      wb_rf_write_data_c1[b]  = '0;
      take                    = 1'b0;
      write_c1[b]             = 1'b0;
      if (oc_wb_read_grant_c1[b] && !wb_oc_urgent_c1[b]) begin
        continue;
      end
      if (write_q[b].size() != 0) begin
        write = write_q[b].pop_front();
        take  = 1'b1;
      end else if (chance(write_rate)) begin
        int warp;
        int register_index;
        warp = $urandom_range(NUM_WARPS - 1, 0);
        register_index = (b - warp % NUM_BANKS + NUM_BANKS) % NUM_BANKS
                       + NUM_BANKS * $urandom_range(ROWS_PER_WARP - 1, 0);
        if (register_index < REGS && busy[warp][register_index] == 0) begin
          write.warp           = warp_t'(warp);
          write.register_index = register_index;
          write.mask           = random_mask();
          write.data           = random_row();
          take                 = 1'b1;
        end
      end
      if (take) begin
        if (bank_of(int'(write.warp), write.register_index) != b) begin
          fail("test write placed on the wrong bank");
        end
        write_c1[b]             = 1'b1;
        wb_rf_write_valid_c1[b] = 1'b1;
        wb_rf_write_row_c1[b]   = row_of(int'(write.warp), write.register_index);
        wb_rf_write_mask_c1[b]  = write.mask;
        wb_rf_write_data_c1[b]  = write.data;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (write.mask[lane]) begin
            model[write.warp][write.register_index][lane] = write.data[lane];
          end
        end
      end
    end
  endtask

  task automatic drive_allocs();
    int total;
    total = 0;
    for (int p = 0; p < NUM_SCHED; p++) begin
      total += held[p];
    end
    last_available       = oc_sch_cu_available_i;
    last_spare           = oc_sch_cu_spare_i;
    available_log[cycle] = oc_sch_cu_available_i;
    for (int p = 0; p < NUM_SCHED; p++) begin
      total += just_freed[p];
    end
    for (int p = 0; p < NUM_SCHED; p++) begin
      dispatch_t issue;
      bit        take;
      // The reference frees a unit no earlier than the design, so these
      // counts bound the design's own from above. A unit freed by its accept
      // is held by the design until the end of the cycle after the accept.
      if (NUM_SCHED == 1 && total < NUM_CU && !oc_sch_cu_available_i[p]) begin
        fail("no unit offered while one is free");
      end
      if (NUM_SCHED == 1 && oc_sch_cu_spare_i[p] != (total <= NUM_CU - 2)) begin
        fail($sformatf("spare hint %b with %0d units held", oc_sch_cu_spare_i[p], total));
      end
      if (NUM_SCHED == 2 && total <= NUM_CU - 2
          && held[p] + just_freed[p] < MAX_CU_PER_SCHED_DUAL
          && !oc_sch_cu_available_i[p]) begin
        fail($sformatf("scheduler %0d refused a unit with two free", p));
      end
      // With an even unit count the holdings never tie when one unit is
      // free, so the offer and the spare hint follow from the counts alone.
      if (NUM_SCHED == 2 && NUM_CU % 2 == 0) begin
        int free_units;
        int mine;
        int other;
        int other_takes;
        bit offer;
        bit spare;
        free_units = NUM_CU - total;
        mine = held[p] + just_freed[p];
        other = held[NUM_SCHED-1-p] + just_freed[NUM_SCHED-1-p];
        offer = free_units > 0 && mine < MAX_CU_PER_SCHED_DUAL && (free_units >= 2 || mine < other);
        other_takes = int'(oc_sch_cu_available_i[NUM_SCHED-1-p]);
        spare       = offer && free_units >= 2 + other_takes && mine + 1 < MAX_CU_PER_SCHED_DUAL
                    && (free_units >= 3 + other_takes || mine + 1 < other + other_takes);
        if (oc_sch_cu_available_i[p] != offer) begin
          fail($sformatf(
               "scheduler %0d offer %b, expected %b with %0d free, holding %0d of %0d",
               p,
               oc_sch_cu_available_i[p],
               offer,
               free_units,
               mine,
               other
               ));
        end
        if (oc_sch_cu_spare_i[p] != spare) begin
          fail($sformatf(
               "scheduler %0d spare %b, expected %b with %0d free, holding %0d of %0d",
               p,
               oc_sch_cu_spare_i[p],
               spare,
               free_units,
               mine,
               other
               ));
        end
      end
      sch_oc_alloc_valid_i[p] = 1'b0;
      sch_oc_alloc_i[p]       = issue_t'($urandom);
      take                    = 1'b0;
      if (oc_sch_cu_available_i[p]) begin
        if (alloc_q[p].size() != 0) begin
          issue = alloc_q[p].pop_front();
          take  = 1'b1;
        end else if (alloc_rate > 0 && chance(alloc_rate)) begin
          issue = random_issue(p);
          take  = 1'b1;
        end
      end
      if (take) begin
        int id;
        id = int'(issue.pc);
        for (int k = 0; k < NUM_SRC; k++) begin
          if (issue.uop.src_valid[k]) begin
            issue.operand[k] = model[issue.warp][issue.uop.src[k]];
            busy[issue.warp][issue.uop.src[k]]++;
          end else begin
            issue.operand[k] = '0;
          end
        end
        records[id] = '{
            port: p,
            expected: issue,
            alloc_cycle: cycle,
            first_dispatch: -1,
            dispatches: 0,
            reads: distinct_sources(issue.uop),
            waiting_accept: 1'b0,
            done: 1'b0
        };
        order_q[issue.warp].push_back(id);
        reads_expected += longint'(records[id].reads);
        sourced_allocs += (records[id].reads != 0);
        held[p]++;
        allocs[p]++;
        sch_oc_alloc_valid_i[p] = 1'b1;
        sch_oc_alloc_i[p].warp  = issue.warp;
        sch_oc_alloc_i[p].pc    = issue.pc;
        sch_oc_alloc_i[p].uop   = issue.uop;
        sch_oc_alloc_i[p].mask  = issue.mask;
        sch_oc_alloc_i[p].tag   = issue.tag;
      end
    end
  endtask

  // ==========================================================================
  // One cycle
  // ==========================================================================

  // The cycle runs from one place; test sequences wait on the clock
  bit engine_on;

  always @(negedge clk) begin
    if (engine_on) begin
      cycle++;
      for (int p = 0; p < NUM_SCHED; p++) begin
        held[p] -= free_pending[p];
        just_freed[p]   = free_pending[p];
        free_pending[p] = 0;
      end
      observe_dispatch();
      observe_branch();
      observe_status();
      drive_branch_ready();
      drive_credits();
      drive_accepts();
      drive_urgent();
      #1;
      observe_reads();
      drive_writes();
      drive_allocs();
    end
  end

  task automatic step();
    @(posedge clk);
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  task automatic quiet();
    alloc_rate        = 0;
    write_rate        = 0;
    urgent_rate       = 0;
    urgent_force      = '0;
    accept_rate       = 100;
    reject_rate       = 0;
    reject_all_rate   = 0;
    branch_ready_rate = 100;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      credit_rate[pipe]  = 100;
      credit_limit[pipe] = 8;
    end
  endtask

  task automatic drain(string phase);
    int waited;
    alloc_rate = 0;
    waited     = 0;
    while (!all_done()) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) begin
        fail($sformatf("%s did not drain", phase));
      end
    end
    steps(4);
    if (reads_seen != reads_expected) begin
      fail($sformatf("%s: %0d register reads, expected %0d", phase, reads_seen, reads_expected));
    end
    if (collected_sum != sourced_allocs) begin
      fail($sformatf(
           "%s: %0d collections counted, expected %0d", phase, collected_sum, sourced_allocs));
    end
    if (replays_seen != replays_sent) begin
      fail($sformatf("%s: %0d replays counted, expected %0d", phase, replays_seen, replays_sent));
    end
    if (perr_expect_q.size() != 0) begin
      fail($sformatf("%s: protocol error %s not reported", phase, perr_expect_q[0].name()));
    end
    if (oc_cu_held_x != '0 || oc_cr_collecting_x != '0) begin
      fail($sformatf("%s: units still held after the drain", phase));
    end
  endtask

  task automatic push_alloc(int port, dispatch_t issue);
    alloc_q[port].push_back(issue);
  endtask

  function automatic int last_id();
    return next_id - 1;
  endfunction

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  // Credits withheld, one credit releases exactly one dispatch
  task automatic test_credits();
    int id;
    int pulse_cycle;
    quiet();
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      credit_rate[pipe] = 0;
    end
    push_alloc(0, make_issue(0, 0, UNIT_ALU, 3'b000, 0, 0, 0, '1));
    id = last_id();
    steps(12);
    if (records[id].dispatches != 0) begin
      fail("dispatch without any credit");
    end
    credit_q[0][PIPE_ALU] = 1;
    step();
    pulse_cycle = cycle;
    steps(5);
    if (records[id].first_dispatch != pulse_cycle + 3) begin
      fail($sformatf("credit pulse at %0d, dispatch at %0d", pulse_cycle, records[id].first_dispatch
           ));
    end

    // Thirty-two pulses without a dispatch pass the counter maximum
    credit_q[0][PIPE_SFU] = 32;
    perr_expect_q.push_back(PERR_CREDIT_OVER);
    steps(40);
    tb_credit[0][PIPE_SFU] = 31;
    drain("credits");
  endtask

  // Accept with nothing outstanding is dropped and reported
  task automatic test_accept_none();
    quiet();
    accept_none_req[NUM_SCHED-1] = 1'b1;
    steps(6);
    drain("accept none");
  endtask

  // Bank-free collection takes three cycles
  task automatic test_latency();
    quiet();
    for (int sources = 0; sources <= NUM_SRC; sources++) begin
      int                   id;
      int                   warp;
      longint               collecting_before;
      logic   [NUM_SRC-1:0] valid;
      warp  = NUM_SCHED * 3;
      valid = NUM_SRC'((1 << sources) - 1);
      push_alloc(0, make_issue(0, warp, UNIT_ALU, valid, 5, 6, 7, random_mask()));
      id                = last_id();
      collecting_before = collecting_sum;
      drain("latency");
      if (records[id].first_dispatch - records[id].alloc_cycle != (sources != 0 ? 5 : 2)) begin
        fail($sformatf(
             "%0d sources: allocated at %0d, dispatched at %0d",
             sources,
             records[id].alloc_cycle,
             records[id].first_dispatch
             ));
      end
      if (collecting_sum - collecting_before != (sources != 0 ? 3 : 0)) begin
        fail($sformatf(
             "%0d sources: collecting for %0d cycles", sources, collecting_sum - collecting_before
             ));
      end
    end
  endtask

  // Sources naming one register are read once
  task automatic test_same_register();
    longint reads_before;
    quiet();
    reads_before = reads_seen;
    push_alloc(0, make_issue(0, 0, UNIT_SFU, 3'b111, 9, 9, 9, '1));
    drain("same register");
    if (reads_seen - reads_before != 1) begin
      fail($sformatf("three sources of one register read %0d times", reads_seen - reads_before));
    end
    reads_before = reads_seen;
    push_alloc(0, make_issue(0, 0, UNIT_ALU, 3'b111, 12, 3, 12, '1));
    drain("same register");
    if (reads_seen - reads_before != 2) begin
      fail($sformatf("two registers read %0d times", reads_seen - reads_before));
    end
  endtask

  // An urgent write holds the bank until it drops
  task automatic test_urgent();
    int id;
    int warp;
    quiet();
    warp = 0;
    push_alloc(0, make_issue(0, warp, UNIT_ALU, 3'b001, 2, 0, 0, '1));
    id = last_id();
    urgent_force[bank_of(warp, 2)] = 1'b1;
    steps(7);
    urgent_force = '0;
    drain("urgent");
    if (records[id].first_dispatch - records[id].alloc_cycle != 11) begin
      fail($sformatf(
           "urgent bank: allocated at %0d, dispatched at %0d",
           records[id].alloc_cycle,
           records[id].first_dispatch
           ));
    end
  endtask

  // All lanes rejected on an instruction whose sources share one bank: the
  // replay keeps its operands although the registers were written since.
  task automatic test_replay();
    int     id;
    int     warp;
    int     base_register;
    longint reads_before;
    longint conflicts_before;
    quiet();
    warp             = 2 * NUM_SCHED - 1;
    base_register    = 1;
    accept_rate      = 0;
    reads_before     = reads_seen;
    conflicts_before = conflict_sum;
    push_alloc(NUM_SCHED - 1, make_issue(
               NUM_SCHED - 1,
               warp,
               UNIT_LDST,
               3'b111,
               base_register,
               base_register + NUM_BANKS,
               base_register + 2 * NUM_BANKS,
               '1
               ));
    id = last_id();
    while (records[id].dispatches == 0) begin
      step();
    end
    step();
    if (reads_seen - reads_before != 3 || conflict_sum - conflicts_before != 2) begin
      fail($sformatf(
           "one-bank sources: %0d reads, %0d conflicts",
           reads_seen - reads_before,
           conflict_sum - conflicts_before
           ));
    end
    for (int k = 0; k < NUM_SRC; k++) begin
      int register_index;
      register_index = base_register + k * NUM_BANKS;
      write_q[bank_of(warp, register_index)].push_back(full_write(warp, register_index));
    end
    steps(4);
    reject_q[records[id].port].push_back('1);
    reject_q[records[id].port].push_back(mask_t'(32'h00ff_0f0f));
    accept_rate = 100;
    drain("replay");
    if (records[id].dispatches != 3 || reads_seen - reads_before != 3) begin
      fail($sformatf(
           "replay: %0d dispatches, %0d reads", records[id].dispatches, reads_seen - reads_before));
    end
  endtask

  // A younger instruction of a warp waits behind an LDST until its accept
  task automatic test_warp_order();
    int load_id;
    int younger_id;
    int other_id;
    quiet();
    accept_rate = 0;
    push_alloc(0, make_issue(0, 0, UNIT_LDST, 3'b001, 4, 0, 0, '1));
    load_id = last_id();
    push_alloc(0, make_issue(0, 0, UNIT_ALU, 3'b000, 0, 0, 0, '1));
    younger_id = last_id();
    push_alloc(0, make_issue(0, NUM_SCHED, UNIT_ALU, 3'b000, 0, 0, 0, '1));
    other_id = last_id();
    steps(20);
    if (records[other_id].dispatches != 1 || records[younger_id].dispatches != 0) begin
      fail("warp order: the other warp must pass, the younger instruction must wait");
    end
    reject_q[0].push_back(mask_t'(32'h0000_0001));
    accept_rate = 100;
    drain("warp order");
    if (records[younger_id].first_dispatch <= records[load_id].first_dispatch) begin
      fail("warp order: younger instruction dispatched before the LDST");
    end
  endtask

  // The resolver holds its branch until the stack takes it
  task automatic test_branch();
    int first_id;
    int second_id;
    quiet();
    branch_ready_rate = 0;
    push_alloc(0, make_issue(0, 0, UNIT_CTRL, 3'b001, 10, 0, 0, random_mask()));
    first_id = last_id();
    push_alloc(0, make_issue(0, NUM_SCHED, UNIT_CTRL, 3'b001, 11, 0, 0, '1));
    second_id = last_id();
    steps(15);
    if (records[first_id].dispatches != 1 || records[second_id].dispatches != 0) begin
      fail("resolver: the second branch must wait for the first");
    end
    branch_ready_rate = 100;
    drain("branch");
  endtask

  // Use up the credits a pipe still holds, then grant no more
  task automatic burn_credits(int pipe);
    quiet();
    for (int p = 0; p < NUM_SCHED; p++) begin
      for (int i = 0; i < tb_credit[p][pipe]; i++) begin
        push_alloc(p, make_issue(p, p, pipe == PIPE_ALU ? UNIT_ALU : UNIT_SFU, 3'b000, 0, 0, 0, '1
                   ));
      end
    end
    for (int k = 0; k < NUM_PIPES; k++) begin
      credit_rate[k] = 0;
    end
    drain("credit burn");
    for (int p = 0; p < NUM_SCHED; p++) begin
      if (tb_credit[p][pipe] != 0) begin
        fail("credits left after the burn");
      end
    end
  endtask

  // Wait for the first dispatch of an instruction
  task automatic wait_dispatch(int id, string phase);
    int waited;
    waited = 0;
    while (!records.exists(
        id
    ) || records[id].first_dispatch < 0) begin
      step();
      if (++waited > 40) begin
        fail($sformatf("%s: instruction %0d not dispatched", phase, id));
      end
    end
  endtask

  // A unit freed by a dispatch is offered from the next cycle
  task automatic test_reuse();
    int fill_count;
    int first_id;
    int next_alloc_id;
    int freed_cycle;
    burn_credits(PIPE_ALU);
    fill_count = NUM_SCHED == 1 ? NUM_CU : NUM_CU / 2;
    first_id   = next_id;
    for (int p = 0; p < NUM_SCHED; p++) begin
      for (int i = 0; i < fill_count; i++) begin
        push_alloc(p, make_issue(p, p + NUM_SCHED * (i % LW), UNIT_ALU, 3'b000, 0, 0, 0, '1));
      end
    end
    steps(NUM_CU + 4);
    if (last_available != '0) begin
      fail($sformatf("all units held but available %b", last_available));
    end
    next_alloc_id = -1;
    if (NUM_SCHED == 1) begin
      push_alloc(0, make_issue(0, 1, UNIT_SFU, 3'b011, 1, 2, 0, '1));
      next_alloc_id = last_id();
    end
    credit_q[0][PIPE_ALU] = 1;
    wait_dispatch(first_id, "reuse");

    // The unit moved into the output register one cycle before the
    // dispatch is seen, and it is offered in the cycle the dispatch is seen.
    freed_cycle = records[first_id].first_dispatch - 1;
    if (available_log[freed_cycle] != '0) begin
      fail("unit offered in the cycle it was freed");
    end
    if (NUM_SCHED == 1) begin
      if (available_log[freed_cycle+1] != 1'b1 || !records.exists(
              next_alloc_id
          ) || records[next_alloc_id].alloc_cycle != freed_cycle + 1) begin
        fail("unit freed at dispatch not allocated again in the next cycle");
      end
    end else begin
      // Scheduler 0 now holds one fewer, so the free unit is only its own
      if (available_log[freed_cycle+1] != 2'b01) begin
        fail($sformatf(
             "free unit offered as %b, expected to scheduler 0 only", available_log[freed_cycle+1]
             ));
      end
      for (int i = 0; i < 4; i++) begin
        push_alloc(1, make_issue(1, 1, UNIT_ALU, 3'b000, 0, 0, 0, '1));
      end
      credit_q[1][PIPE_ALU] = 4;
      steps(12);
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      credit_rate[pipe] = 100;
    end
    drain("reuse");
  endtask

  // Dual: the last free unit goes to the scheduler holding fewer, judged
  // from registered occupancy
  task automatic test_contested();
    int first_other;
    int freed_cycle;
    burn_credits(PIPE_ALU);
    for (int i = 0; i < NUM_CU / 2 - 1; i++) begin
      push_alloc(0, make_issue(0, 2 * (i % LW), UNIT_ALU, 3'b000, 0, 0, 0, '1));
    end
    first_other = next_id;
    for (int i = 0; i < NUM_CU / 2; i++) begin
      push_alloc(1, make_issue(1, 1 + 2 * (i % LW), UNIT_ALU, 3'b000, 0, 0, 0, '1));
    end
    steps(NUM_CU + 4);
    if (held[0] != NUM_CU / 2 - 1 || held[1] != NUM_CU / 2 || last_available != 2'b01) begin
      fail($sformatf("contested: holding %0d and %0d, offer %b", held[0], held[1], last_available));
    end
    if (last_spare != '0) begin
      fail($sformatf("contested: spare hint %b with one unit free", last_spare));
    end

    // Scheduler 0 takes the last unit
    push_alloc(0, make_issue(0, 0, UNIT_ALU, 3'b000, 0, 0, 0, '1));
    steps(3);
    if (last_available != '0) begin
      fail($sformatf("contested: offer %b with every unit held", last_available));
    end

    // A unit of scheduler 1 leaves, and from the next cycle it is offered
    // to scheduler 1 alone
    credit_q[1][PIPE_ALU] = 1;
    wait_dispatch(first_other, "contested");
    freed_cycle = records[first_other].first_dispatch - 1;
    if (available_log[freed_cycle] != '0 || available_log[freed_cycle+1] != 2'b10) begin
      fail($sformatf(
           "contested: offer %b when freed, %b after",
           available_log[freed_cycle],
           available_log[freed_cycle+1]
           ));
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      credit_rate[pipe] = 100;
    end
    drain("contested");
  endtask

  // A writeback and a collector read meet on one bank. The read wins a
  // plain write and the write goes in the next cycle. An urgent write wins
  // and the read goes in the next cycle. Later reads see the new values.
  task automatic test_bank_contention();
    int id;
    int warp;
    int first_register;
    int second_register;
    int bank;
    int alloc_cycle;
    quiet();
    warp            = NUM_SCHED;
    first_register  = 6;
    second_register = first_register + NUM_BANKS;
    bank            = bank_of(warp, first_register);

    // Read wins
    push_alloc(0, make_issue(0, warp, UNIT_ALU, 3'b001, first_register, 0, 0, '1));
    id = last_id();
    while (!records.exists(id)) step();
    alloc_cycle = records[id].alloc_cycle;
    write_q[bank].push_back(full_write(warp, second_register));
    drain("read wins");
    if (records[id].first_dispatch - alloc_cycle != 5 || write_cycle[bank] != alloc_cycle + 3) begin
      fail($sformatf(
           "read wins: dispatched %0d, RAM write %0d cycles after allocation",
           records[id].first_dispatch - alloc_cycle,
           write_cycle[bank] - alloc_cycle
           ));
    end

    // Urgent write wins
    push_alloc(0, make_issue(0, warp, UNIT_ALU, 3'b001, second_register, 0, 0, '1));
    id = last_id();
    while (!records.exists(id)) step();
    alloc_cycle = records[id].alloc_cycle;
    write_q[bank].push_back(full_write(warp, first_register));
    urgent_force[bank] = 1'b1;
    step();
    urgent_force = '0;
    drain("write wins");
    if (records[id].first_dispatch - alloc_cycle != 6 || write_cycle[bank] != alloc_cycle + 2) begin
      fail($sformatf(
           "write wins: dispatched %0d, RAM write %0d cycles after allocation",
           records[id].first_dispatch - alloc_cycle,
           write_cycle[bank] - alloc_cycle
           ));
    end

    // Both registers read back through the model
    push_alloc(0, make_issue(0, warp, UNIT_SFU, 3'b011, first_register, second_register, 0, '1));
    drain("read back");
  endtask

  // Dual: a scheduler never holds more than twelve units, counted from
  // registered occupancy
  task automatic test_cap();
    int first_id;
    int freed_cycle;
    burn_credits(PIPE_SFU);
    first_id = next_id;
    for (int i = 0; i < MAX_CU_PER_SCHED_DUAL + 2; i++) begin
      push_alloc(0, make_issue(0, 2 * (i % LW), UNIT_SFU, 3'b000, 0, 0, 0, '1));
    end
    steps(20);
    if (held[0] != MAX_CU_PER_SCHED_DUAL || last_available[0] || !last_available[NUM_SCHED-1]) begin
      fail($sformatf("cap: scheduler 0 holds %0d, available %b", held[0], last_available));
    end
    if (last_spare[0] || !last_spare[NUM_SCHED-1]) begin
      fail($sformatf("cap: spare hint %b", last_spare));
    end

    // One unit leaves: still refused in that cycle, offered in the next
    credit_q[0][PIPE_SFU] = 1;
    wait_dispatch(first_id, "cap");
    freed_cycle = records[first_id].first_dispatch - 1;
    if (available_log[freed_cycle][0] || !available_log[freed_cycle+1][0]) begin
      fail($sformatf(
           "cap: offer %b when freed, %b after",
           available_log[freed_cycle],
           available_log[freed_cycle+1]
           ));
    end
    steps(2);
    if (held[0] != MAX_CU_PER_SCHED_DUAL || last_available[0]) begin
      fail($sformatf("cap: scheduler 0 holds %0d after the refill", held[0]));
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      credit_rate[pipe] = 100;
    end
    drain("cap");
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic random_phase(string phase, int cycles, int rate, int pool, int credit, int accept,
                              int reject, int writes, int urgent);
    int allocs_before[NUM_SCHED];
    quiet();
    alloc_rate        = rate;
    warp_pool         = pool;
    accept_rate       = accept;
    reject_rate       = reject;
    reject_all_rate   = reject / 4;
    branch_ready_rate = 60;
    write_rate        = writes;
    urgent_rate       = urgent;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      credit_rate[pipe]  = credit;
      credit_limit[pipe] = 1 + $urandom_range(30, 0);
    end
    for (int p = 0; p < NUM_SCHED; p++) begin
      allocs_before[p] = allocs[p];
    end
    steps(cycles);
    drain(phase);
    if (NUM_SCHED == 2 && rate == 100) begin
      int first;
      int second;
      first  = allocs[0] - allocs_before[0];
      second = allocs[NUM_SCHED-1] - allocs_before[NUM_SCHED-1];
      if (first * 10 < (first + second) * 3 || second * 10 < (first + second) * 3) begin
        fail($sformatf("%s: allocations split %0d / %0d", phase, first, second));
      end
    end
    $display("[%s] %s: %0d cycles, allocations %0d, dispatches %0d, branches %0d, replays %0d",
             NAME, phase, cycle, next_id, dispatch_count, branch_count, replays_sent);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    done                   = 1'b0;
    engine_on              = 1'b0;
    cycle                  = 0;
    next_id                = 1;
    rst_n                  = 1'b0;
    sch_oc_alloc_valid_i   = '0;
    sch_oc_alloc_i         = '0;
    wb_oc_urgent_c1        = '0;
    alu_ws_credit_d        = '0;
    sfu_ws_credit_d        = '0;
    ldst_ws_credit_d       = '0;
    ldst_ws_accept_valid_d = '0;
    ldst_ws_reject_mask_d  = '0;
    rs_oc_branch_ready_d   = '0;
    wb_rf_write_valid_c1   = '0;
    wb_rf_write_row_c1     = '0;
    wb_rf_write_mask_c1    = '0;
    wb_rf_write_data_c1    = '0;
    last_read_grant        = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_c1[b]    = 1'b0;
      write_cycle[b] = -1;
    end
    reads_seen     = 0;
    reads_expected = 0;
    collected_sum  = 0;
    collecting_sum = 0;
    conflict_sum   = 0;
    sourced_allocs = 0;
    replays_sent   = 0;
    replays_seen   = 0;
    dispatch_count = 0;
    branch_count   = 0;
    warp_pool      = 1;
    for (int w = 0; w < NUM_WARPS; w++) begin
      wc_oc_reg_base_x[w] = row_of(w, 0);
      for (int r = 0; r < REGS; r++) begin
        busy[w][r] = 0;
      end
    end
    for (int p = 0; p < NUM_SCHED; p++) begin
      held[p]            = 0;
      free_pending[p]    = 0;
      just_freed[p]      = 0;
      branch_seen[p]     = 1'b0;
      accept_none_req[p] = 1'b0;
      allocs[p]          = 0;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        tb_credit[p][pipe] = 0;
        credit_q[p][pipe]  = 0;
      end
    end
    quiet();
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      credit_rate[pipe] = 0;
    end

    repeat (3) @(negedge clk);
    if (ws_ldst_accept_ready_d != '0 || ws_alu_valid_d != '0 || oc_rs_branch_valid_d != '0) begin
      $fatal(1, "[%s] valid or ready output high in reset", NAME);
    end
    rst_n = 1'b1;
    @(posedge clk);
    engine_on = 1'b1;

    // Preload every register through the write port
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int r = 0; r < REGS; r++) begin
        write_q[bank_of(w, r)].push_back(full_write(w, r));
      end
    end
    steps(NUM_WARPS * ROWS_PER_WARP + 3);

    test_credits();
    $display("[%s] credits passed at cycle %0d", NAME, cycle);
    test_accept_none();
    $display("[%s] accept none passed at cycle %0d", NAME, cycle);
    test_latency();
    $display("[%s] latency passed at cycle %0d", NAME, cycle);
    test_same_register();
    $display("[%s] same register passed at cycle %0d", NAME, cycle);
    test_urgent();
    $display("[%s] urgent passed at cycle %0d", NAME, cycle);
    test_replay();
    $display("[%s] replay passed at cycle %0d", NAME, cycle);
    test_warp_order();
    $display("[%s] warp order passed at cycle %0d", NAME, cycle);
    test_branch();
    $display("[%s] branch passed at cycle %0d", NAME, cycle);
    test_reuse();
    $display("[%s] reuse passed at cycle %0d", NAME, cycle);
    test_bank_contention();
    $display("[%s] bank contention passed at cycle %0d", NAME, cycle);
    if (NUM_SCHED == 2) begin
      test_contested();
      $display("[%s] contested unit passed at cycle %0d", NAME, cycle);
      test_cap();
      $display("[%s] cap passed at cycle %0d", NAME, cycle);
    end
    $display("[%s] directed tests done at cycle %0d", NAME, cycle);

    random_phase("contention", 3000, 70, 3, 60, 50, 20, 30, 5);
    random_phase("throughput", 3000, 100, LW, 90, 90, 10, 10, 2);
    random_phase("backpressure", 2000, 80, LW / 2, 15, 25, 40, 20, 10);
    random_phase("one warp", 1000, 100, 1, 70, 60, 30, 30, 5);

    $display("[%s] reads %0d, collections %0d over %0d cycles, conflicts %0d", NAME, reads_seen,
             collected_sum, collecting_sum, conflict_sum);
    done = 1'b1;
  end

endmodule
