// ============================================================================
// tb_ibuf.sv : instruction buffer unit testbench
// ============================================================================

module tb_ibuf;

  import yws_pkg::*;

  localparam int NUM_SCHED = 2;
  localparam int SCHED_ID = 1;
  localparam int LW = NUM_WARPS / NUM_SCHED;
  localparam int RANDOM_CYCLES = 30000;
  localparam int WATCHDOG = 200000;
  localparam int DIRECTED_PC = 32'h100;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                 clk;
  logic                 rst_n;
  logic                 ws_fe_req_valid_f;
  logic                 fe_ws_req_ready_f;
  fetch_req_t           ws_fe_req_f;
  logic                 fe_ws_rsp_valid_r;
  logic                 ws_fe_rsp_ready_r;
  fetch_rsp_t           fe_ws_rsp_r;
  logic                 wc_ib_launch_valid_x;
  warp_t                wc_ib_launch_warp_x;
  pc_t                  wc_ib_launch_pc_x;
  logic        [LW-1:0] wc_ib_fetch_enable_x;
  reg_count_t  [LW-1:0] wc_ib_reg_count_x;
  logic                 ib_sb_fill_valid_r;
  warp_t                ib_sb_fill_warp_r;
  logic                 ib_sb_fill_slot_r;
  uop_t                 ib_sb_fill_uop_r;
  logic        [LW-1:0] ib_sch_head_valid_i;
  logic        [LW-1:0] ib_sch_head_slot_i;
  pc_t         [LW-1:0] ib_sch_head_pc_i;
  uop_t        [LW-1:0] ib_sch_head_uop_i;
  slot_fault_e [LW-1:0] ib_sch_head_fault_i;
  logic        [LW-1:0] ib_sch_other_valid_i;
  pc_t         [LW-1:0] ib_sch_other_pc_i;
  uop_t        [LW-1:0] ib_sch_other_uop_i;
  slot_fault_e [LW-1:0] ib_sch_other_fault_i;
  logic                 sch_ib_pop_valid_i;
  warp_t                sch_ib_pop_warp_i;
  logic                 rs_ib_redirect_valid_x;
  warp_t                rs_ib_redirect_warp_x;
  pc_t                  rs_ib_redirect_pc_x;
  logic        [LW-1:0] ib_wc_fetch_busy_x;

  yws_ibuf #(
      .NUM_SCHED(NUM_SCHED),
      .SCHED_ID (SCHED_ID)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ws_fe_req_valid_f     (ws_fe_req_valid_f),
      .fe_ws_req_ready_f     (fe_ws_req_ready_f),
      .ws_fe_req_f           (ws_fe_req_f),
      .fe_ws_rsp_valid_r     (fe_ws_rsp_valid_r),
      .ws_fe_rsp_ready_r     (ws_fe_rsp_ready_r),
      .fe_ws_rsp_r           (fe_ws_rsp_r),
      .wc_ib_launch_valid_x  (wc_ib_launch_valid_x),
      .wc_ib_launch_warp_x   (wc_ib_launch_warp_x),
      .wc_ib_launch_pc_x     (wc_ib_launch_pc_x),
      .wc_ib_fetch_enable_x  (wc_ib_fetch_enable_x),
      .wc_ib_reg_count_x     (wc_ib_reg_count_x),
      .ib_sb_fill_valid_r    (ib_sb_fill_valid_r),
      .ib_sb_fill_warp_r     (ib_sb_fill_warp_r),
      .ib_sb_fill_slot_r     (ib_sb_fill_slot_r),
      .ib_sb_fill_uop_r      (ib_sb_fill_uop_r),
      .ib_sch_head_valid_i   (ib_sch_head_valid_i),
      .ib_sch_head_slot_i    (ib_sch_head_slot_i),
      .ib_sch_head_pc_i      (ib_sch_head_pc_i),
      .ib_sch_head_uop_i     (ib_sch_head_uop_i),
      .ib_sch_head_fault_i   (ib_sch_head_fault_i),
      .ib_sch_other_valid_i  (ib_sch_other_valid_i),
      .ib_sch_other_pc_i     (ib_sch_other_pc_i),
      .ib_sch_other_uop_i    (ib_sch_other_uop_i),
      .ib_sch_other_fault_i  (ib_sch_other_fault_i),
      .sch_ib_pop_valid_i    (sch_ib_pop_valid_i),
      .sch_ib_pop_warp_i     (sch_ib_pop_warp_i),
      .rs_ib_redirect_valid_x(rs_ib_redirect_valid_x),
      .rs_ib_redirect_warp_x (rs_ib_redirect_warp_x),
      .rs_ib_redirect_pc_x   (rs_ib_redirect_pc_x),
      .ib_wc_fetch_busy_x    (ib_wc_fetch_busy_x)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  // ==========================================================================
  // Program image and expected fill
  // ==========================================================================

  uop_t directed_uop[int];

  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value ^ 32'h9e37_79b9;
    x = x ^ (x >> 16);
    x = x * 32'h045d_9f3b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic uop_t program_uop(input pc_t pc, input int warp);
    uop_t        uop;
    logic [31:0] h;
    if (directed_uop.exists(int'(pc))) return directed_uop[int'(pc)];
    h             = mix(pc ^ (32'(warp) << 24));
    uop.unit      = unit_e'(h[1:0]);
    uop.opcode    = (h[1:0] == 2'd3) ? OPCODE_W'(h[4:2] % 6) : OPCODE_W'(h[7:2]);
    uop.dst_valid = h[8];
    uop.dst       = reg_t'(h[15:10]);
    uop.src_valid = h[18:16];
    uop.src[0]    = reg_t'(h[24:19]);
    uop.src[1]    = reg_t'(h[30:25]);
    uop.src[2]    = reg_t'(mix(h) [5:0]);
    uop.imm       = mix(h + 1);
    uop.rpc       = mix(h + 2);
    return uop;
  endfunction

  function automatic uop_t normalize(input uop_t uop);
    uop_t n;
    n = uop;
    if (uop.unit == UNIT_CTRL) begin
      n.dst_valid = 1'b0;
      n.src_valid = '0;
      if (uop.opcode == CTRL_BRA) n.src_valid[0] = uop.src_valid[0];
    end
    return n;
  endfunction

  function automatic slot_fault_e fault_of(input uop_t uop, input int reg_count);
    uop_t n;
    bit   range;
    n = normalize(uop);
    if (uop.unit == UNIT_CTRL && int'(uop.opcode) > 3) return SLOT_BAD_OP;
    range = n.dst_valid && int'(n.dst) >= reg_count;
    for (int k = 0; k < NUM_SRC; k++) begin
      range |= n.src_valid[k] && int'(n.src[k]) >= reg_count;
    end
    return range ? SLOT_REG_RANGE : SLOT_OK;
  endfunction

  // ==========================================================================
  // Fetch model
  // ==========================================================================

  typedef struct {
    fetch_tag_t tag;
    pc_t        pc;
    int         warp;
    int         due;
  } fetch_t;

  fetch_t queue              [ $];
  bit     hold_responses;
  int     last_due;

  // Response taken at the port last cycle, seen by the fill in this one
  bit     held_valid;
  fetch_t held;
  int     stale_requests;

  // ==========================================================================
  // Warp state
  // ==========================================================================

  bit     launched           [LW];
  bit     enabled            [LW];
  bit     draining           [LW];
  bit     epoch              [LW];
  pc_t    next_req_pc        [LW];
  pc_t    next_pop_pc        [LW];
  int     outstanding        [LW];
  int     reg_count          [LW];
  int     fills              [LW];
  int     stale              [LW];
  int     pops;
  int     redirects;
  int     launches;
  int     faults             [ 3];

  // Inputs planned for the next cycle
  bit     plan_pop;
  int     plan_pop_warp;
  bit     plan_redirect;
  int     plan_redirect_warp;
  pc_t    plan_redirect_pc;
  bit     plan_launch;
  int     plan_launch_warp;
  pc_t    plan_launch_pc;
  int     plan_launch_regs;
  bit     random_mode;

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_state();
    for (int w = 0; w < LW; w++) begin
      bit busy;
      busy = outstanding[w] > 0;
      if (ws_fe_req_valid_f && int'(ws_fe_req_f.tag[WARP_W-1:0]) == w) busy = 1'b1;
      if (ib_wc_fetch_busy_x[w] !== busy) begin
        $fatal(1, "cycle %0d warp %0d fetch_busy %0b, expected %0b", cycle, w,
               ib_wc_fetch_busy_x[w], busy);
      end
      if (ib_sch_head_valid_i[w]) begin
        uop_t        raw;
        slot_fault_e fault;
        pc_t         pc;
        pc    = next_pop_pc[w];
        raw   = program_uop(pc, w * NUM_SCHED + SCHED_ID);
        fault = fault_of(raw, reg_count[w]);
        if (ib_sch_head_pc_i[w] !== pc) begin
          $fatal(1, "cycle %0d warp %0d head pc %0h, expected %0h", cycle, w, ib_sch_head_pc_i[w],
                 pc);
        end
        if (ib_sch_head_uop_i[w] !== normalize(raw)) begin
          $fatal(1, "cycle %0d warp %0d head uop wrong at pc %0h", cycle, w, pc);
        end
        if (ib_sch_head_fault_i[w] !== fault) begin
          $fatal(1, "cycle %0d warp %0d head fault %s, expected %s at pc %0h", cycle, w,
                 ib_sch_head_fault_i[w].name(), fault.name(), pc);
        end
      end
      if (ib_sch_other_valid_i[w]) begin
        uop_t        raw;
        slot_fault_e fault;
        pc_t         pc;
        pc    = next_pop_pc[w] + 1;
        raw   = program_uop(pc, w * NUM_SCHED + SCHED_ID);
        fault = fault_of(raw, reg_count[w]);
        if (!ib_sch_head_valid_i[w]) begin
          $fatal(1, "cycle %0d warp %0d other slot valid behind an empty head", cycle, w);
        end
        if (ib_sch_other_pc_i[w] !== pc || ib_sch_other_uop_i[w] !== normalize(
                raw
            ) || ib_sch_other_fault_i[w] !== fault) begin
          $fatal(1, "cycle %0d warp %0d other slot wrong, expected pc %0h", cycle, w, pc);
        end
      end
    end
  endtask

  // Fill comes from the response registered last cycle, checked against the
  // epoch now and this cycle's restart
  task automatic check_fill();
    bit   fresh;
    int   w;
    uop_t raw;
    fresh = 1'b0;
    w     = 0;
    if (held_valid) begin
      w = held.warp;
      fresh = (held.tag[FETCH_TAG_W-1] == epoch[w]) &&
              !(rs_ib_redirect_valid_x && int'(rs_ib_redirect_warp_x) == w) &&
              !(wc_ib_launch_valid_x && int'(wc_ib_launch_warp_x) == w);
    end
    if (ib_sb_fill_valid_r !== fresh) begin
      $fatal(1, "cycle %0d fill valid %0b, expected %0b", cycle, ib_sb_fill_valid_r, fresh);
    end
    if (fresh) begin
      raw = program_uop(held.pc, w * NUM_SCHED + SCHED_ID);
      if (int'(ib_sb_fill_warp_r) != w ||
          ib_sb_fill_slot_r !== held.tag[FETCH_TAG_W-2] ||
          ib_sb_fill_uop_r !== normalize(
              raw
          )) begin
        $fatal(1, "cycle %0d fill payload wrong for warp %0d pc %0h", cycle, w, held.pc);
      end
      fills[w]++;
      faults[int'(fault_of(raw, reg_count[w]))]++;
    end else if (held_valid) begin
      stale[w]++;
    end
    if (held_valid) outstanding[w]--;
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  // A redirect follows a head filled after the previous redirect, so every
  // older fetch of the warp has returned by then
  function automatic bit has_stale(input int w);
    if (held_valid && held.warp == w && held.tag[FETCH_TAG_W-1] != epoch[w]) return 1'b1;
    foreach (queue[i]) begin
      if (queue[i].warp == w && queue[i].tag[FETCH_TAG_W-1] != epoch[w]) return 1'b1;
    end
    return ws_fe_req_valid_f && int'(ws_fe_req_f.tag[WARP_W-1:0]) == w &&
           ws_fe_req_f.tag[FETCH_TAG_W-1] != epoch[w];
  endfunction

  task automatic random_plan();
    if ($urandom_range(0, 9) < 6) begin
      int w;
      w = $urandom_range(0, LW - 1);
      if (enabled[w] && ib_sch_head_valid_i[w]) begin
        plan_pop      = 1'b1;
        plan_pop_warp = w;
      end
    end
    if ($urandom_range(0, 99) < 4) begin
      int w;
      w = $urandom_range(0, LW - 1);
      if (enabled[w] && !has_stale(w)) begin
        plan_redirect      = 1'b1;
        plan_redirect_warp = w;
        plan_redirect_pc   = pc_t'(32'h1000 + $urandom_range(0, 32'hffff));
      end
    end
    if ($urandom_range(0, 999) < 5) begin
      int w;
      w = $urandom_range(0, LW - 1);
      if (enabled[w]) begin
        enabled[w]  = 1'b0;
        draining[w] = 1'b1;
      end
    end
    for (int w = 0; w < LW; w++) begin
      if (draining[w] && outstanding[w] == 0 && !ib_wc_fetch_busy_x[w] &&
          !(plan_redirect && plan_redirect_warp == w) && !plan_launch &&
          $urandom_range(
              0, 9
          ) == 0) begin
        draining[w]      = 1'b0;
        plan_launch      = 1'b1;
        plan_launch_warp = w;
        plan_launch_pc   = pc_t'(32'h1000 + $urandom_range(0, 32'hffff));
        plan_launch_regs = $urandom_range(1, 64);
      end
    end
  endtask

  task automatic step();
    bit fire_req;
    bit ready;

    @(negedge clk);
    check_state();

    if (random_mode) random_plan();

    // Drive the cycle
    ready             = $urandom_range(0, 9) < 7;
    fe_ws_req_ready_f = ready;
    fe_ws_rsp_valid_r = 1'b0;
    fe_ws_rsp_r       = '0;
    if (!hold_responses && queue.size() > 0 && queue[0].due <= cycle &&
        (!random_mode || $urandom_range(
            0, 9
        ) < 8)) begin
      fe_ws_rsp_valid_r = 1'b1;
      fe_ws_rsp_r.tag   = queue[0].tag;
      fe_ws_rsp_r.uop   = program_uop(queue[0].pc, queue[0].warp * NUM_SCHED + SCHED_ID);
    end
    sch_ib_pop_valid_i     = plan_pop;
    sch_ib_pop_warp_i      = warp_t'(plan_pop_warp);
    rs_ib_redirect_valid_x = plan_redirect;
    rs_ib_redirect_warp_x  = warp_t'(plan_redirect_warp);
    rs_ib_redirect_pc_x    = plan_redirect_pc;
    wc_ib_launch_valid_x   = plan_launch;
    wc_ib_launch_warp_x    = warp_t'(plan_launch_warp);
    wc_ib_launch_pc_x      = plan_launch_pc;
    if (plan_launch) wc_ib_reg_count_x[plan_launch_warp] = reg_count_t'(plan_launch_regs);

    #1;
    check_fill();

    // Request handshake
    fire_req = ws_fe_req_valid_f && ready;
    if (fire_req) begin
      fetch_t f;
      int     w;
      w = int'(ws_fe_req_f.tag[WARP_W-1:0]);
      if (int'(ws_fe_req_f.warp) != w * NUM_SCHED + SCHED_ID) begin
        $fatal(1, "cycle %0d request warp %0d for local %0d", cycle, ws_fe_req_f.warp, w);
      end
      if (ws_fe_req_f.tag[FETCH_TAG_W-1] == epoch[w]) begin
        if (ws_fe_req_f.pc !== next_req_pc[w]) begin
          $fatal(1, "cycle %0d warp %0d request pc %0h, expected %0h", cycle, w, ws_fe_req_f.pc,
                 next_req_pc[w]);
        end
        next_req_pc[w] = next_req_pc[w] + 1;
      end else begin
        stale_requests++;
      end
      f.tag  = ws_fe_req_f.tag;
      f.pc   = ws_fe_req_f.pc;
      f.warp = w;
      f.due  = cycle + $urandom_range(1, 6);
      if (f.due < last_due) f.due = last_due;
      last_due = f.due;
      queue.push_back(f);
      outstanding[w]++;
    end

    // Response delivered into the port register
    held_valid = fe_ws_rsp_valid_r;
    if (fe_ws_rsp_valid_r) begin
      held = queue[0];
      void'(queue.pop_front());
    end

    if (plan_pop) begin
      if (!ib_sch_head_valid_i[plan_pop_warp]) $fatal(1, "testbench popped an empty head");
      next_pop_pc[plan_pop_warp] = next_pop_pc[plan_pop_warp] + 1;
      pops++;
    end

    if (plan_redirect) begin
      epoch[plan_redirect_warp]       = !epoch[plan_redirect_warp];
      next_req_pc[plan_redirect_warp] = plan_redirect_pc;
      next_pop_pc[plan_redirect_warp] = plan_redirect_pc;
      redirects++;
    end

    if (plan_launch) begin
      if (outstanding[plan_launch_warp] != 0) $fatal(1, "testbench launched a busy warp");
      epoch[plan_launch_warp]       = !epoch[plan_launch_warp];
      next_req_pc[plan_launch_warp] = plan_launch_pc;
      next_pop_pc[plan_launch_warp] = plan_launch_pc;
      reg_count[plan_launch_warp]   = plan_launch_regs;
      launched[plan_launch_warp]    = 1'b1;
      launches++;
    end

    // Warp control enables fetch the cycle after launch
    @(posedge clk);
    #1;
    if (plan_launch) enabled[plan_launch_warp] = 1'b1;
    for (int w = 0; w < LW; w++) wc_ib_fetch_enable_x[w] = enabled[w];
    plan_pop      = 1'b0;
    plan_redirect = 1'b0;
    plan_launch   = 1'b0;
  endtask

  task automatic launch(input int w, input pc_t pc, input int regs);
    plan_launch      = 1'b1;
    plan_launch_warp = w;
    plan_launch_pc   = pc;
    plan_launch_regs = regs;
    step();
  endtask

  task automatic wait_head(input int w, input pc_t pc);
    int limit;
    limit = 0;
    while (!(ib_sch_head_valid_i[w] && ib_sch_head_pc_i[w] == pc)) begin
      step();
      limit++;
      if (limit > 200) $fatal(1, "warp %0d never shows pc %0h at the head", w, pc);
    end
  endtask

  task automatic pop(input int w);
    plan_pop      = 1'b1;
    plan_pop_warp = w;
    step();
  endtask

  task automatic expect_head(input int w, input slot_fault_e fault, input string what);
    if (ib_sch_head_fault_i[w] !== fault) begin
      $fatal(1, "%s: fault %s, expected %s", what, ib_sch_head_fault_i[w].name(), fault.name());
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  function automatic uop_t make_uop(input unit_e unit, input int opcode, input bit dst_valid,
                                    input int dst, input bit [2:0] src_valid, input int src0,
                                    input int src1, input int src2);
    uop_t uop;
    uop           = '0;
    uop.unit      = unit;
    uop.opcode    = OPCODE_W'(opcode);
    uop.dst_valid = dst_valid;
    uop.dst       = reg_t'(dst);
    uop.src_valid = src_valid;
    uop.src[0]    = reg_t'(src0);
    uop.src[1]    = reg_t'(src1);
    uop.src[2]    = reg_t'(src2);
    return uop;
  endfunction

  task automatic directed();
    int  base_stale;
    int  base_fills;
    pc_t target;

    // Fault causes with a register count of 16
    directed_uop[DIRECTED_PC+0] = make_uop(UNIT_ALU, 1, 1, 20, 3'b000, 0, 0, 0);
    directed_uop[DIRECTED_PC+1] = make_uop(UNIT_CTRL, 7, 1, 40, 3'b000, 0, 0, 0);
    directed_uop[DIRECTED_PC+2] = make_uop(UNIT_CTRL, 3, 1, 40, 3'b111, 50, 50, 50);
    directed_uop[DIRECTED_PC+3] = make_uop(UNIT_CTRL, 1, 0, 0, 3'b001, 20, 0, 0);
    directed_uop[DIRECTED_PC+4] = make_uop(UNIT_CTRL, 1, 0, 0, 3'b111, 1, 50, 50);
    directed_uop[DIRECTED_PC+5] = make_uop(UNIT_SFU, 0, 1, 15, 3'b100, 0, 0, 15);
    directed_uop[DIRECTED_PC+6] = make_uop(UNIT_LDST, 1, 0, 0, 3'b110, 0, 3, 16);
    directed_uop[DIRECTED_PC+7] = make_uop(UNIT_CTRL, 2, 1, 99, 3'b001, 99, 0, 0);

    launch(2, DIRECTED_PC, 16);
    wait_head(2, DIRECTED_PC);
    expect_head(2, SLOT_REG_RANGE, "dst out of range");
    pop(2);
    wait_head(2, DIRECTED_PC + 1);
    expect_head(2, SLOT_BAD_OP, "undefined CTRL opcode");
    pop(2);
    wait_head(2, DIRECTED_PC + 2);
    expect_head(2, SLOT_OK, "BAR fields normalized");
    if (ib_sch_head_uop_i[2].dst_valid || ib_sch_head_uop_i[2].src_valid != 3'b000) begin
      $fatal(1, "BAR not normalized");
    end
    pop(2);
    wait_head(2, DIRECTED_PC + 3);
    expect_head(2, SLOT_REG_RANGE, "BRA condition out of range");
    pop(2);
    wait_head(2, DIRECTED_PC + 4);
    expect_head(2, SLOT_OK, "BRA keeps only its condition");
    if (ib_sch_head_uop_i[2].src_valid != 3'b001) $fatal(1, "BRA not normalized");
    pop(2);
    wait_head(2, DIRECTED_PC + 5);
    expect_head(2, SLOT_OK, "register 15 of 16");
    pop(2);
    wait_head(2, DIRECTED_PC + 6);
    expect_head(2, SLOT_REG_RANGE, "store source 16 of 16");
    pop(2);
    wait_head(2, DIRECTED_PC + 7);
    expect_head(2, SLOT_OK, "EXIT fields normalized");
    pop(2);

    // Redirect while two responses are in flight
    hold_responses = 1'b1;
    launch(3, pc_t'(32'h2000), 64);
    while (outstanding[3] < 2) step();
    base_stale         = stale[3];
    base_fills         = fills[3];
    target             = pc_t'(32'h3000);
    plan_redirect      = 1'b1;
    plan_redirect_warp = 3;
    plan_redirect_pc   = target;
    step();
    hold_responses = 1'b0;
    while (stale[3] < base_stale + 2) step();
    if (fills[3] != base_fills) $fatal(1, "stale response filled a slot");
    wait_head(3, target);
    pop(3);
    wait_head(3, target + 1);

    // Redirect in the same cycle as a fresh response
    pop(3);
    while (!(queue.size() > 0 && queue[0].warp == 3 && queue[0].due <= cycle)) step();
    base_stale         = stale[3];
    base_fills         = fills[3];
    plan_redirect      = 1'b1;
    plan_redirect_warp = 3;
    plan_redirect_pc   = pc_t'(32'h4000);
    step();
    step();
    if (stale[3] != base_stale + 1 || fills[3] != base_fills) begin
      $fatal(1, "response with a same-cycle redirect was not dropped");
    end
    wait_head(3, pc_t'(32'h4000));

    // Redirect in the cycle a fresh response sits in the port register
    pop(3);
    while (!(queue.size() > 0 && queue[0].warp == 3 && queue[0].due <= cycle)) step();
    step();
    if (!held_valid || held.warp != 3) $fatal(1, "response of warp 3 not in the register");
    base_stale         = stale[3];
    base_fills         = fills[3];
    plan_redirect      = 1'b1;
    plan_redirect_warp = 3;
    plan_redirect_pc   = pc_t'(32'h5000);
    step();
    if (stale[3] != base_stale + 1 || fills[3] != base_fills) begin
      $fatal(1, "registered response meeting a redirect was not dropped");
    end
    wait_head(3, pc_t'(32'h5000));

    // Both slots fill, and the other slot shows the next instruction
    while (!ib_sch_other_valid_i[3]) step();
    pop(3);
    wait_head(3, pc_t'(32'h5001));

    // Launch of the remaining warps
    for (int w = 0; w < LW; w++) begin
      if (!launched[w]) launch(w, pc_t'(32'h1000 + w * 64), 32 + w);
    end
    repeat (20) step();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seeds[2];

    seeds = '{32'h1b0f_0001, 32'h1b0f_0002};
    cycle = 0;
    pops = 0;
    redirects = 0;
    launches = 0;
    faults = '{0, 0, 0};
    hold_responses = 1'b0;
    held_valid = 1'b0;
    stale_requests = 0;
    last_due = 0;
    random_mode = 1'b0;
    plan_pop = 1'b0;
    plan_redirect = 1'b0;
    plan_launch = 1'b0;
    plan_pop_warp = 0;
    plan_redirect_warp = 0;
    plan_redirect_pc = '0;
    plan_launch_warp = 0;
    plan_launch_pc = '0;
    plan_launch_regs = 0;
    for (int w = 0; w < LW; w++) begin
      launched[w]    = 1'b0;
      enabled[w]     = 1'b0;
      draining[w]    = 1'b0;
      epoch[w]       = 1'b0;
      next_req_pc[w] = '0;
      next_pop_pc[w] = '0;
      outstanding[w] = 0;
      reg_count[w]   = 0;
      fills[w]       = 0;
      stale[w]       = 0;
    end
    void'($urandom(seeds[0]));

    rst_n                  = 1'b0;
    fe_ws_req_ready_f      = 1'b0;
    fe_ws_rsp_valid_r      = 1'b0;
    fe_ws_rsp_r            = '0;
    wc_ib_launch_valid_x   = 1'b0;
    wc_ib_launch_warp_x    = '0;
    wc_ib_launch_pc_x      = '0;
    wc_ib_fetch_enable_x   = '0;
    wc_ib_reg_count_x      = '0;
    sch_ib_pop_valid_i     = 1'b0;
    sch_ib_pop_warp_i      = '0;
    rs_ib_redirect_valid_x = 1'b0;
    rs_ib_redirect_warp_x  = '0;
    rs_ib_redirect_pc_x    = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    directed();
    $display("directed cases done at cycle %0d", cycle);

    foreach (seeds[i]) begin
      void'($urandom(seeds[i]));
      random_mode = 1'b1;
      repeat (RANDOM_CYCLES / 2) step();
      $display("seed %08h done at cycle %0d", seeds[i], cycle);
    end

    begin
      int total_fills;
      int total_stale;
      total_fills = 0;
      total_stale = 0;
      for (int w = 0; w < LW; w++) begin
        total_fills += fills[w];
        total_stale += stale[w];
      end
      $display("fills %0d, stale %0d, pops %0d, redirects %0d, launches %0d", total_fills,
               total_stale, pops, redirects, launches);
      $display("faults: ok %0d, reg range %0d, bad op %0d", faults[0], faults[1], faults[2]);
      $display("requests picked in a restart cycle %0d", stale_requests);
      if (pops < 1000 || total_stale == 0 || faults[1] == 0 || faults[2] == 0 || launches <= LW ||
          stale_requests == 0) begin
        $fatal(1, "random traffic too thin");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
