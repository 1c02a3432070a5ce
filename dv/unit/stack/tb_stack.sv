// ============================================================================
// tb_stack.sv : reconvergence stack unit testbench
// ============================================================================

module tb_stack
  import yws_pkg::*;
#(
    parameter int NUM_SCHED = 1
);

  localparam int LW = NUM_WARPS / NUM_SCHED;
  localparam int MAX_ENTRIES = STACK_DEPTH;
  localparam int PROG_LEN = 64;
  localparam int NUM_PROGS = 9;
  localparam int EVENT_LIMIT = 400;
  localparam int WAIT_LIMIT = 4000;
  localparam int STEP_LIMIT = 20000;

  // Program instructions
  localparam int OP_NONE = 0;
  localparam int OP_WORK = 1;
  localparam int OP_BRA = 2;
  localparam int OP_JUMP = 3;
  localparam int OP_EXIT = 4;

  // Directed programs
  localparam int P_LOOP = 0;
  localparam int P_LANE = 1;
  localparam int P_BOTH = 2;
  localparam int P_IF_EXIT = 3;
  localparam int P_DEPTH3 = 4;
  localparam int P_REPEAT = 5;
  localparam int P_OVF_TWO = 6;
  localparam int P_OVF_ONE = 7;
  localparam int P_MERGE16 = 8;

  // Warp modes
  localparam int MODE_NONE = 0;
  localparam int MODE_PROG = 1;
  localparam int MODE_RANDOM = 2;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                 launch_valid;
  warp_t                launch_warp;
  mask_t                launch_mask;
  logic                 ev_valid;
  logic                 ev_ready;
  ctrl_event_t          ev;
  logic                 br_valid;
  logic                 br_ready;
  branch_t              br;
  logic        [LW-1:0] pop_request;
  logic                 grant_valid;
  warp_t                grant_warp;
  logic                 done_valid;
  warp_t                done_warp;
  logic                 redirect_valid;
  warp_t                redirect_warp;
  pc_t                  redirect_pc;
  mask_t       [LW-1:0] ctx_mask;
  pc_t         [LW-1:0] ctx_rpc;
  logic                 finish_valid;
  fault_t               finish;

  yws_stack #(
      .NUM_SCHED(NUM_SCHED)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .wc_rs_launch_valid_x    (launch_valid),
      .wc_rs_launch_warp_x     (launch_warp),
      .wc_rs_launch_mask_x     (launch_mask),
      .sch_rs_event_valid_i    (ev_valid),
      .rs_sch_event_ready_i    (ev_ready),
      .sch_rs_event_i          (ev),
      .oc_rs_branch_valid_d    (br_valid),
      .rs_oc_branch_ready_d    (br_ready),
      .oc_rs_branch_d          (br),
      .sch_rs_pop_request_i    (pop_request),
      .rs_sch_pop_grant_valid_i(grant_valid),
      .rs_sch_pop_grant_warp_i (grant_warp),
      .rs_sch_done_valid_x     (done_valid),
      .rs_sch_done_warp_x      (done_warp),
      .rs_ib_redirect_valid_x  (redirect_valid),
      .rs_ib_redirect_warp_x   (redirect_warp),
      .rs_ib_redirect_pc_x     (redirect_pc),
      .rs_sch_mask_i           (ctx_mask),
      .rs_sch_rpc_i            (ctx_rpc),
      .rs_wc_finish_valid_x    (finish_valid),
      .rs_wc_finish_x          (finish)
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int count);
    return int'(rnd() % unsigned'(count));
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    pc_t   pc;
    pc_t   rpc;
    mask_t mask;
  } model_entry_t;

  mask_t        m_mask           [LW];
  pc_t          m_rpc            [LW];
  int           m_depth          [LW];
  int           m_max_depth      [LW];
  mask_t        m_exited         [LW];
  mask_t        m_launch         [LW];
  model_entry_t m_stack          [LW] [MAX_ENTRIES];

  // Expected outcome of the event under way
  bit           exp_finish       [LW];
  status_e      exp_status       [LW];
  pc_t          exp_pc           [LW];
  bit           exp_redirect     [LW];
  pc_t          exp_target       [LW];
  bit           got_redirect     [LW];

  // Coverage
  int           cov_uniform_none;
  int           cov_uniform_all;
  int           cov_need_r;
  int           cov_need_p;
  int           cov_both;
  int           cov_target_is_r;
  int           cov_merge;
  int           cov_overflow;
  int           cov_repeat_pop;
  int           cov_exit_pop;
  int           cov_exit_finish;
  int           cov_jump;
  int           cov_pop;

  task automatic fail(input string message);
    $display("ERROR @%0t: %s", $time, message);
    $fatal(1, "tb_stack failed");
  endtask

  function automatic void model_launch(int w, mask_t mask);
    m_mask[w]      = mask;
    m_rpc[w]       = RPC_BASE;
    m_depth[w]     = 0;
    m_max_depth[w] = 0;
    m_exited[w]    = '0;
    m_launch[w]    = mask;
  endfunction

  function automatic void expect_clear(int w);
    exp_finish[w]   = 1'b0;
    exp_redirect[w] = 1'b0;
    got_redirect[w] = 1'b0;
  endfunction

  function automatic void model_push(int w, pc_t pc, pc_t rpc, mask_t mask);
    m_stack[w][m_depth[w]] = '{pc: pc, rpc: rpc, mask: mask};
    m_depth[w]++;
    if (m_depth[w] > m_max_depth[w]) m_max_depth[w] = m_depth[w];
  endfunction

  function automatic void model_pop(int w);
    model_entry_t entry;
    mask_t        lanes;
    int           count;
    if (m_depth[w] == 0) return;
    count = 0;
    do begin
      entry = m_stack[w][m_depth[w]-1];
      m_depth[w]--;
      lanes = entry.mask & ~m_exited[w];
      count++;
    end while (lanes == '0 && m_depth[w] > 0);
    if (count > 1) cov_repeat_pop++;
    m_mask[w]       = lanes;
    m_rpc[w]        = entry.rpc;
    exp_redirect[w] = 1'b1;
    exp_target[w]   = entry.pc;
  endfunction

  function automatic void model_branch(branch_t b);
    int    w;
    mask_t not_taken;
    pc_t   pc_next;
    bit    need_r;
    bit    need_p;
    bit    merge;
    int    entries;
    w = int'(b.warp);
    expect_clear(w);
    not_taken = b.active & ~b.taken;
    pc_next   = b.pc + 1;
    if (b.taken == '0) begin
      cov_uniform_none++;
      return;
    end
    if (not_taken == '0) begin
      cov_uniform_all++;
      exp_redirect[w] = 1'b1;
      exp_target[w]   = b.target;
      return;
    end
    need_r = (b.rpc != m_rpc[w]);
    need_p = (pc_next != b.rpc) && (b.target != b.rpc);
    merge   = need_p && !need_r && (m_depth[w] > 0) &&
              (m_stack[w][m_depth[w]-1].pc == pc_next) &&
              (m_stack[w][m_depth[w]-1].rpc == b.rpc);
    entries = int'(need_r) + int'(need_p && !merge);
    if (m_depth[w] + entries > MAX_ENTRIES) begin
      cov_overflow++;
      exp_finish[w] = 1'b1;
      exp_status[w] = STATUS_STACK_OVERFLOW;
      exp_pc[w]     = b.pc;
      return;
    end
    if (need_r) cov_need_r++;
    if (need_p) cov_need_p++;
    if (need_r && need_p) cov_both++;
    if (need_r) model_push(w, b.rpc, m_rpc[w], m_mask[w]);
    if (need_p) begin
      if (merge) begin
        cov_merge++;
        m_stack[w][m_depth[w]-1].mask |= not_taken;
      end else begin
        model_push(w, pc_next, b.rpc, not_taken);
      end
    end
    exp_redirect[w] = 1'b1;
    m_rpc[w]        = b.rpc;
    if (b.target != b.rpc) begin
      m_mask[w]     = b.taken;
      exp_target[w] = b.target;
    end else begin
      cov_target_is_r++;
      m_mask[w]     = not_taken;
      exp_target[w] = pc_next;
    end
  endfunction

  function automatic void model_event(ctrl_event_t e);
    int w;
    w = int'(e.warp);
    expect_clear(w);
    if (!e.is_exit) begin
      cov_jump++;
      exp_redirect[w] = 1'b1;
      exp_target[w]   = e.target;
      return;
    end
    m_exited[w] |= m_mask[w];
    if ((m_launch[w] & ~m_exited[w]) == '0) begin
      cov_exit_finish++;
      exp_finish[w] = 1'b1;
      exp_status[w] = STATUS_EXIT;
      exp_pc[w]     = e.pc;
    end else if (m_depth[w] == 0) begin
      m_mask[w] = '0;
    end else begin
      cov_exit_pop++;
      model_pop(w);
    end
  endfunction

  function automatic void model_pop_event(int w);
    expect_clear(w);
    cov_pop++;
    model_pop(w);
  endfunction

  // ==========================================================================
  // Directed programs
  // ==========================================================================

  int  prog_op    [NUM_PROGS] [PROG_LEN];
  pc_t prog_target[NUM_PROGS] [PROG_LEN];
  pc_t prog_rpc   [NUM_PROGS] [PROG_LEN];
  int  prog_start [NUM_PROGS];
  int  prog_ovf_pc[NUM_PROGS];

  function automatic void put(int p, int pc, int op, int target = 0, int rpc = 0);
    prog_op[p][pc]     = op;
    prog_target[p][pc] = pc_t'(target);
    prog_rpc[p][pc]    = pc_t'(rpc);
  endfunction

  function automatic void build_programs();
    for (int p = 0; p < NUM_PROGS; p++) begin
      prog_start[p]  = 0;
      prog_ovf_pc[p] = -1;
      for (int pc = 0; pc < PROG_LEN; pc++) put(p, pc, OP_NONE);
    end

    // Continue and break loop, kept flat by the merge
    prog_start[P_LOOP] = 10;
    put(P_LOOP, 10, OP_BRA, 20, 20);
    put(P_LOOP, 11, OP_BRA, 10, 20);
    put(P_LOOP, 12, OP_WORK);
    put(P_LOOP, 13, OP_BRA, 20, 20);
    put(P_LOOP, 14, OP_JUMP, 10);
    put(P_LOOP, 20, OP_EXIT);

    // Lane-dependent trip count, back edge with pc+1 == R
    put(P_LANE, 0, OP_WORK);
    put(P_LANE, 1, OP_BRA, 0, 2);
    put(P_LANE, 2, OP_EXIT);

    // EXIT in both arms
    put(P_BOTH, 0, OP_BRA, 3, 5);
    put(P_BOTH, 1, OP_WORK);
    put(P_BOTH, 2, OP_EXIT);
    put(P_BOTH, 3, OP_WORK);
    put(P_BOTH, 4, OP_EXIT);
    put(P_BOTH, 5, OP_WORK);
    put(P_BOTH, 6, OP_EXIT);

    // if (c) EXIT; work; EXIT
    put(P_IF_EXIT, 0, OP_BRA, 2, 2);
    put(P_IF_EXIT, 1, OP_EXIT);
    put(P_IF_EXIT, 2, OP_WORK);
    put(P_IF_EXIT, 3, OP_EXIT);

    // EXIT at depth 3, lanes waiting in two entries
    put(P_DEPTH3, 0, OP_BRA, 4, 8);
    put(P_DEPTH3, 1, OP_WORK);
    put(P_DEPTH3, 2, OP_WORK);
    put(P_DEPTH3, 3, OP_JUMP, 8);
    put(P_DEPTH3, 4, OP_BRA, 6, 5);
    put(P_DEPTH3, 5, OP_WORK);
    put(P_DEPTH3, 6, OP_EXIT);
    put(P_DEPTH3, 8, OP_WORK);
    put(P_DEPTH3, 9, OP_EXIT);

    // Both inner arms exit, the pop skips an emptied entry
    put(P_REPEAT, 0, OP_BRA, 2, 9);
    put(P_REPEAT, 1, OP_JUMP, 9);
    put(P_REPEAT, 2, OP_BRA, 5, 7);
    put(P_REPEAT, 3, OP_WORK);
    put(P_REPEAT, 4, OP_EXIT);
    put(P_REPEAT, 5, OP_WORK);
    put(P_REPEAT, 6, OP_EXIT);
    put(P_REPEAT, 9, OP_WORK);
    put(P_REPEAT, 10, OP_EXIT);

    // Eight two-entry levels, then one more branch
    for (int k = 0; k < 8; k++) put(P_OVF_TWO, k, OP_BRA, k + 1, 20 + k);
    put(P_OVF_TWO, 8, OP_BRA, 9, 28);
    prog_ovf_pc[P_OVF_TWO] = 8;

    // Sixteen one-entry levels, then one more branch
    for (int k = 0; k < 16; k++) put(P_OVF_ONE, 2 * k, OP_BRA, 2 * k + 2, 2 * k + 1);
    put(P_OVF_ONE, 32, OP_BRA, 34, 33);
    prog_ovf_pc[P_OVF_ONE] = 32;

    // Full stack, then a branch that merges into the top entry
    for (int k = 0; k < 8; k++) put(P_MERGE16, k, OP_BRA, k + 1, 20 + k);
    put(P_MERGE16, 8, OP_BRA, 7, 28);
    put(P_MERGE16, 9, OP_JUMP, 27);
    put(P_MERGE16, 20, OP_EXIT);
    for (int k = 21; k < 28; k++) put(P_MERGE16, k, OP_JUMP, k - 1);
  endfunction

  // Lane condition of a conditional branch, v = earlier visits of that lane
  function automatic bit cond(int p, int pc, int lane, int v);
    case (p)
      P_LOOP: begin
        if (pc == 10) return (lane == 31) && (v == 3);
        if (pc == 11) return v < ((lane < 20) ? lane : 20);
        return (lane % 2 == 1) || (v >= 1);
      end
      P_LANE:    return v < lane;
      P_BOTH:    return lane % 2 == 1;
      P_IF_EXIT: return lane % 3 != 0;
      P_DEPTH3:  return (pc == 0) ? (lane < 16) : (lane < 8);
      P_REPEAT:  return (pc == 0) ? (lane % 2 == 1) : (lane % 4 == 1);
      P_OVF_TWO: return lane > pc;
      P_OVF_ONE: return lane > pc / 2;
      P_MERGE16: begin
        if (pc < 7) return lane > pc;
        if (pc == 7) return (v == 0) ? (lane > 7) : (lane > 8);
        return (v == 0) && (lane > 7);
      end
      default: return 1'b0;
    endcase
  endfunction

  // Expected instruction counts of one lane run alone
  int scalar_count[NUM_LANES][PROG_LEN];

  function automatic void run_scalar(int p, int lane);
    int pc;
    int visits[PROG_LEN];
    int steps;
    bit c;
    for (int i = 0; i < PROG_LEN; i++) begin
      visits[i]             = 0;
      scalar_count[lane][i] = 0;
    end
    pc    = prog_start[p];
    steps = 0;
    while (steps < STEP_LIMIT) begin
      scalar_count[lane][pc]++;
      steps++;
      case (prog_op[p][pc])
        OP_WORK: pc++;
        OP_BRA: begin
          c = cond(p, pc, lane, visits[pc]);
          visits[pc]++;
          pc = c ? int'(prog_target[p][pc]) : pc + 1;
        end
        OP_JUMP: pc = int'(prog_target[p][pc]);
        OP_EXIT: return;
        default: begin
          $display("ERROR: scalar run left program %0d at pc %0d", p, pc);
          $fatal(1, "tb_stack failed");
        end
      endcase
    end
    $fatal(1, "scalar run of program %0d did not end", p);
  endfunction

  // ==========================================================================
  // Warp drivers
  // ==========================================================================

  int               mode                [LW];
  int               warp_prog           [LW];
  bit               live                [LW];
  bit               launched            [LW];
  bit               busy                [LW];
  bit               accepted            [LW];
  int               busy_age            [LW];
  int               exec_pc             [LW];
  bit               ended               [LW];
  status_e          end_status          [LW];
  pc_t              end_pc              [LW];
  int               visit_count         [LW] [NUM_LANES][PROG_LEN];
  int               exec_count          [LW] [NUM_LANES][PROG_LEN];

  // Handshakes seen in observe take effect at the next drive
  bit               br_fired;
  bit               ev_fired;
  logic    [LW-1:0] pop_taken;
  bit               generate_on;
  bit               deep_mode;
  int               rotate;
  int               cycle;
  int               pending_launch;
  mask_t            pending_launch_mask;

  function automatic void clear_warp(int w);
    mode[w]     = MODE_NONE;
    live[w]     = 1'b0;
    launched[w] = 1'b0;
    busy[w]     = 1'b0;
    accepted[w] = 1'b0;
    busy_age[w] = 0;
    ended[w]    = 1'b0;
    expect_clear(w);
  endfunction

  function automatic void count_lanes(int w, int pc);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (m_mask[w][lane]) exec_count[w][lane][pc]++;
    end
  endfunction

  // One program step of warp w; returns after at most one instruction
  function automatic void program_step(int w);
    int    p;
    int    pc;
    mask_t taken;
    p  = warp_prog[w];
    pc = exec_pc[w];
    if (pc_t'(pc) == m_rpc[w]) begin
      pop_request[w] = 1'b1;
      busy[w]        = 1'b1;
      return;
    end
    if (pc < 0 || pc >= PROG_LEN || prog_op[p][pc] == OP_NONE) begin
      $display("ERROR: warp %0d left program %0d at pc %0d", w, p, pc);
      $fatal(1, "tb_stack failed");
    end
    case (prog_op[p][pc])
      OP_WORK: begin
        count_lanes(w, pc);
        exec_pc[w] = pc + 1;
      end
      OP_BRA: begin
        if (!br_valid) begin
          taken = '0;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (m_mask[w][lane]) begin
              taken[lane] = cond(p, pc, lane, visit_count[w][lane][pc]);
              visit_count[w][lane][pc]++;
            end
          end
          count_lanes(w, pc);
          br_valid   = 1'b1;
          br.warp    = warp_t'(w);
          br.pc      = pc_t'(pc);
          br.target  = prog_target[p][pc];
          br.rpc     = prog_rpc[p][pc];
          br.active  = m_mask[w];
          br.taken   = taken;
          busy[w]    = 1'b1;
          exec_pc[w] = pc + 1;
        end
      end
      default: begin
        if (!ev_valid) begin
          count_lanes(w, pc);
          ev_valid   = 1'b1;
          ev.warp    = warp_t'(w);
          ev.is_exit = (prog_op[p][pc] == OP_EXIT);
          ev.pc      = pc_t'(pc);
          ev.target  = prog_target[p][pc];
          busy[w]    = 1'b1;
          exec_pc[w] = pc + 1;
        end
      end
    endcase
  endfunction

  function automatic pc_t random_pc();
    return pc_t'(rnd_range(12));
  endfunction

  // One random event for warp w
  function automatic void random_step(int w);
    int    choice;
    int    shape;
    mask_t active;
    pc_t   pc;
    pc_t   target;
    pc_t   rpc;
    bit    exit_ok;
    if (rnd_range(6) != 0) return;
    choice = rnd_range(10);
    if (choice < (deep_mode ? 8 : 5) && !br_valid) begin
      active = m_mask[w];
      shape  = rnd_range(100);
      if (deep_mode && shape < 50) begin
        br.taken = active & (active - 1);
      end else if (shape < 12) begin
        br.taken = '0;
      end else if (shape < 24) begin
        br.taken = active;
      end else if (shape < 34) begin
        br.taken = active & (mask_t'(1) << rnd_range(NUM_LANES));
      end else begin
        br.taken = active & mask_t'(rnd());
      end
      pc     = random_pc();
      target = random_pc();
      rpc    = random_pc();
      case (rnd_range(
          6
      ))
        0: if (m_rpc[w] != RPC_BASE) rpc = m_rpc[w];
        1: rpc = pc + 1;
        2: target = rpc;
        3: begin
          if (m_depth[w] > 0 && m_rpc[w] != RPC_BASE) begin
            rpc = m_rpc[w];
            pc  = m_stack[w][m_depth[w]-1].pc - 1;
            if (rnd_range(2) == 0) target = rpc;
          end
        end
        default: begin
        end
      endcase
      if (deep_mode && rnd_range(10) < 7) rpc = random_pc() + 20;
      br_valid  = 1'b1;
      br.warp   = warp_t'(w);
      br.pc     = pc;
      br.target = target;
      br.rpc    = rpc;
      br.active = active;
      busy[w]   = 1'b1;
    end else if (choice < (deep_mode ? 9 : 8) && !ev_valid) begin
      exit_ok    = (m_depth[w] > 0) || ((m_launch[w] & ~(m_exited[w] | m_mask[w])) == '0);
      exit_ok    = exit_ok && !(deep_mode && rnd_range(4) != 0);
      ev_valid   = 1'b1;
      ev.warp    = warp_t'(w);
      ev.is_exit = exit_ok && (rnd_range(3) == 0);
      ev.pc      = random_pc();
      ev.target  = random_pc();
      busy[w]    = 1'b1;
    end else if (choice >= 8 && m_depth[w] > 0 && !(deep_mode && rnd_range(3) != 0)) begin
      pop_request[w] = 1'b1;
      busy[w]        = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Drive and observe
  // ==========================================================================

  task automatic drive();
    int w;
    if (br_fired) br_valid = 1'b0;
    if (ev_fired) ev_valid = 1'b0;
    pop_request  = pop_request & ~pop_taken;
    pop_taken    = '0;
    br_fired     = 1'b0;
    ev_fired     = 1'b0;
    launch_valid = 1'b0;

    if (pending_launch >= 0) begin
      launch_valid   = 1'b1;
      launch_warp    = warp_t'(pending_launch);
      launch_mask    = pending_launch_mask;
      pending_launch = -1;
    end

    rotate = (rotate + 1) % LW;
    for (int i = 0; i < LW; i++) begin
      w = (rotate + i) % LW;
      if (!live[w] || busy[w]) continue;
      if (mode[w] == MODE_PROG) program_step(w);
      else if (mode[w] == MODE_RANDOM && generate_on) random_step(w);
    end

    // Relaunch a random-mode warp that has finished
    if (generate_on && !launch_valid && rnd_range(16) == 0) begin
      w = rnd_range(LW);
      if (mode[w] == MODE_RANDOM && !live[w] && !busy[w]) begin
        launch_valid = 1'b1;
        launch_warp  = warp_t'(w);
        launch_mask  = mask_t'(rnd()) | (mask_t'(1) << rnd_range(NUM_LANES));
        if (rnd_range(3) == 0) launch_mask = '1;
      end
    end
  endtask

  task automatic check_contexts();
    for (int w = 0; w < LW; w++) begin
      if (!launched[w] || busy[w]) continue;
      if (ctx_mask[w] !== m_mask[w] || ctx_rpc[w] !== m_rpc[w] ||
          int'(u_dut.ctx_depth_q[w]) != m_depth[w] || u_dut.exited_q[w] !== m_exited[w]) begin
        $display("warp %0d dut mask %h rpc %h depth %0d exited %h", w, ctx_mask[w], ctx_rpc[w],
                 u_dut.ctx_depth_q[w], u_dut.exited_q[w]);
        $display("warp %0d ref mask %h rpc %h depth %0d exited %h", w, m_mask[w], m_rpc[w],
                 m_depth[w], m_exited[w]);
        fail($sformatf("context mismatch on warp %0d", w));
      end
    end
  endtask

  // Event trace, enabled with +trace
  bit trace;

  task automatic observe();
    int w;
    if (trace) begin
      if (br_valid && br_ready)
        $display(
            "%0d br w%0d pc %0d t %0d r %0d a %h tk %h",
            cycle,
            br.warp,
            br.pc,
            br.target,
            br.rpc,
            br.active,
            br.taken
        );
      if (ev_valid && ev_ready)
        $display("%0d ev w%0d exit %0d pc %0d t %0d", cycle, ev.warp, ev.is_exit, ev.pc, ev.target);
      if (grant_valid) $display("%0d grant w%0d", cycle, grant_warp);
      if (redirect_valid) $display("%0d redirect w%0d pc %0d", cycle, redirect_warp, redirect_pc);
      if (done_valid) $display("%0d done w%0d", cycle, done_warp);
      if (finish_valid)
        $display("%0d finish w%0d st %0d pc %0d", cycle, finish.warp, finish.status, finish.pc);
    end
    check_contexts();

    // Outputs are quiet in reset
    if (!rst_n) begin
      if (br_ready || ev_ready || grant_valid || done_valid || redirect_valid || finish_valid) begin
        fail("valid or ready output high in reset");
      end
      return;
    end

    // Launch
    if (launch_valid) begin
      w = int'(launch_warp);
      if (busy[w]) fail($sformatf("launch of busy warp %0d", w));
      model_launch(w, launch_mask);
      live[w]     = 1'b1;
      launched[w] = 1'b1;
      ended[w]    = 1'b0;
    end

    // Accepted events
    if (br_valid && br_ready) begin
      w = int'(br.warp);
      model_branch(br);
      accepted[w] = 1'b1;
      busy_age[w] = 0;
      br_fired    = 1'b1;
    end
    if (ev_valid && ev_ready) begin
      w = int'(ev.warp);
      model_event(ev);
      accepted[w] = 1'b1;
      busy_age[w] = 0;
      ev_fired    = 1'b1;
    end
    if (grant_valid) begin
      w = int'(grant_warp);
      if (!pop_request[w]) fail($sformatf("pop grant to warp %0d without request", w));
      model_pop_event(w);
      pop_taken[w] = 1'b1;
      accepted[w]  = 1'b1;
      busy_age[w]  = 0;
    end

    // Results
    if (redirect_valid) begin
      w = int'(redirect_warp);
      if (!accepted[w]) fail($sformatf("redirect for warp %0d with no event", w));
      if (!exp_redirect[w] || got_redirect[w])
        fail($sformatf("unexpected redirect for warp %0d", w));
      if (redirect_pc !== exp_target[w]) begin
        fail($sformatf("warp %0d redirect to %0d, expected %0d", w, redirect_pc, exp_target[w]));
      end
      got_redirect[w] = 1'b1;
      exec_pc[w]      = int'(redirect_pc);
    end
    if (done_valid) begin
      w = int'(done_warp);
      if (!accepted[w]) fail($sformatf("done for warp %0d with no event", w));
      if (exp_finish[w]) fail($sformatf("done for warp %0d, expected finish", w));
      if (exp_redirect[w] != got_redirect[w])
        fail($sformatf("done for warp %0d without redirect", w));
      accepted[w] = 1'b0;
      busy[w]     = 1'b0;
    end
    if (finish_valid) begin
      w = int'(finish.warp);
      if (!accepted[w]) fail($sformatf("finish for warp %0d with no event", w));
      if (!exp_finish[w]) fail($sformatf("unexpected finish for warp %0d", w));
      if (finish.status != exp_status[w] || finish.pc !== exp_pc[w]) begin
        fail($sformatf(
             "warp %0d finish status %0d pc %0d, expected %0d pc %0d",
             w,
             finish.status,
             finish.pc,
             exp_status[w],
             exp_pc[w]
             ));
      end
      accepted[w]   = 1'b0;
      busy[w]       = 1'b0;
      live[w]       = 1'b0;
      ended[w]      = 1'b1;
      end_status[w] = finish.status;
      end_pc[w]     = finish.pc;
    end

    // Event watchdog
    for (int v = 0; v < LW; v++) begin
      if (busy[v]) begin
        busy_age[v]++;
        if (accepted[v] && busy_age[v] > EVENT_LIMIT) fail($sformatf("warp %0d event lost", v));
        if (busy_age[v] > WAIT_LIMIT) fail($sformatf("warp %0d never served", v));
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    drive();
    #1;
    observe();
    cycle++;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic reset_all();
    rst_n = 1'b0;
    for (int w = 0; w < LW; w++) begin
      clear_warp(w);
      model_launch(w, '0);
    end
    br_valid       = 1'b0;
    ev_valid       = 1'b0;
    br_fired       = 1'b0;
    ev_fired       = 1'b0;
    launch_valid   = 1'b0;
    launch_warp    = '0;
    launch_mask    = '0;
    pop_request    = '0;
    pop_taken      = '0;
    br             = '0;
    ev             = '0;
    generate_on    = 1'b0;
    pending_launch = -1;
    repeat (3) step();
    rst_n = 1'b1;
  endtask

  task automatic launch_now(int w, mask_t mask);
    pending_launch      = w;
    pending_launch_mask = mask;
    step();
  endtask

  task automatic wait_idle(int limit);
    int count;
    bit any;
    count = 0;
    do begin
      step();
      any = 1'b0;
      for (int w = 0; w < LW; w++) any = any || busy[w] || (mode[w] == MODE_PROG && live[w]);
      count++;
      if (count > limit) fail("phase did not drain");
    end while (any);
  endtask

  task automatic start_program(int w, int p, mask_t mask);
    mode[w]      = MODE_PROG;
    warp_prog[w] = p;
    exec_pc[w]   = prog_start[p];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int pc = 0; pc < PROG_LEN; pc++) begin
        visit_count[w][lane][pc] = 0;
        exec_count[w][lane][pc]  = 0;
      end
    end
    launch_now(w, mask);
  endtask

  task automatic check_program(int w);
    int p;
    p = warp_prog[w];
    if (!ended[w]) fail($sformatf("warp %0d program %0d did not end", w, p));
    if (prog_ovf_pc[p] >= 0) begin
      if (end_status[w] != STATUS_STACK_OVERFLOW || int'(end_pc[w]) != prog_ovf_pc[p]) begin
        fail($sformatf("warp %0d program %0d: no overflow fault at pc %0d", w, p, prog_ovf_pc[p]));
      end
      if (m_depth[w] != MAX_ENTRIES)
        fail($sformatf("warp %0d depth %0d at overflow", w, m_depth[w]));
      return;
    end
    if (end_status[w] != STATUS_EXIT) fail($sformatf("warp %0d program %0d faulted", w, p));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (m_launch[w][lane]) begin
        run_scalar(p, lane);
      end else begin
        for (int pc = 0; pc < PROG_LEN; pc++) scalar_count[lane][pc] = 0;
      end
      for (int pc = 0; pc < PROG_LEN; pc++) begin
        if (exec_count[w][lane][pc] != scalar_count[lane][pc]) begin
          fail($sformatf(
               "warp %0d program %0d lane %0d ran pc %0d %0d times, expected %0d",
               w,
               p,
               lane,
               pc,
               exec_count[w][lane][pc],
               scalar_count[lane][pc]
               ));
        end
      end
    end
  endtask

  task automatic directed_phase(bit full_masks);
    int    w;
    mask_t mask;
    reset_all();
    for (int p = 0; p < NUM_PROGS; p++) begin
      w    = (full_masks ? 0 : 1) + 2 * p;
      mask = '1;
      if (!full_masks && prog_ovf_pc[p] < 0) mask = mask_t'(rnd()) | mask_t'(32'h8000_0001);
      if (full_masks || prog_ovf_pc[p] < 0) start_program(w, p, mask);
    end
    wait_idle(20000);
    for (w = 0; w < LW; w++) begin
      if (mode[w] == MODE_PROG) check_program(w);
    end

    // Stack use of the loop shapes
    w = 0;
    if (full_masks) begin
      if (m_max_depth[w+2*P_LOOP] > 2) fail("continue loop used more than two entries");
      if (m_max_depth[w+2*P_LANE] != 1) fail("lane loop used more than one entry");
      if (m_max_depth[w+2*P_MERGE16] != MAX_ENTRIES) fail("merge case did not fill the stack");
    end
    $display("directed phase (%s masks) done at cycle %0d", full_masks ? "full" : "random", cycle);
  endtask

  task automatic random_phase(int unsigned seed, int warps, int cycles, bit deep);
    int w;
    reset_all();
    rng_state = seed;
    deep_mode = deep;
    for (int i = 0; i < ((warps < LW) ? warps : LW); i++) begin
      w       = (i * 7) % LW;
      mode[w] = MODE_RANDOM;
      launch_now(w, (i % 2 == 0) ? '1 : (mask_t'(rnd()) | mask_t'(1)));
    end
    generate_on = 1'b1;
    repeat (cycles) step();
    generate_on = 1'b0;
    wait_idle(5000);
    $display("random phase seed %0d warps %0d done at cycle %0d", seed, warps, cycle);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  int overflow_directed;

  initial begin
    cycle     = 0;
    rotate    = 0;
    trace     = $test$plusargs("trace");
    rng_state = 32'h1234_5678;
    build_programs();

    directed_phase(1'b1);
    directed_phase(1'b0);

    random_phase(32'h0000_0001, 4, 20000, 1'b0);
    random_phase(32'h00C0_FFEE, 12, 20000, 1'b0);
    random_phase(32'h5EED_0003, LW, 20000, 1'b0);
    random_phase(32'h2468_ACE1, 2, 20000, 1'b0);
    overflow_directed = cov_overflow;
    random_phase(32'h0BAD_5EED, 6, 20000, 1'b1);
    random_phase(32'h7777_0005, LW, 20000, 1'b1);

    $display("coverage: uniform none %0d, uniform all %0d, need R %0d, need P %0d, both %0d",
             cov_uniform_none, cov_uniform_all, cov_need_r, cov_need_p, cov_both);
    $display("coverage: T == R %0d, merge %0d, overflow %0d, repeated pop %0d", cov_target_is_r,
             cov_merge, cov_overflow, cov_repeat_pop);
    $display("coverage: exit pop %0d, exit finish %0d, jump %0d, pop %0d", cov_exit_pop,
             cov_exit_finish, cov_jump, cov_pop);
    if (cov_merge == 0 || cov_overflow == overflow_directed || cov_repeat_pop == 0 || cov_target_is_r == 0 ||
        cov_both == 0 || cov_exit_pop == 0 || cov_exit_finish == 0) begin
      fail("a rule was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 400_000);
    $fatal(1, "tb_stack: watchdog expired");
  end

endmodule
