// ============================================================================
// yws_prog_pkg.sv : test kernels, random and directed
// ============================================================================

package yws_prog_pkg;

  import yws_pkg::*;
  import yws_isa_pkg::*;
  import yws_model_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int REG_COUNT = 40;
  localparam int CTA_SIZE = 4;
  localparam int unsigned PERF_SEED = 32'h0000_2ED5;
  localparam int PERF_LENGTH = 1000;
  localparam pc_t REGION_STRIDE = 32'h0001_0000;
  localparam mask_t FULL_MASK = '1;

  // Register roles in structured and directed code
  localparam int R_LANE = 0;
  localparam int R_WARP = 1;
  localparam int R_ONE = 2;
  localparam int R_ZERO = 3;
  localparam int R_COND = 4;
  localparam int R_TEMP = 5;
  localparam int R_TEMP2 = 6;
  localparam int R_TEMP3 = 7;
  localparam int R_COUNTER = 8;
  localparam int R_WORK = 16;

  // Kinds of random pipe instruction
  localparam int KIND_ALU = 0;
  localparam int KIND_SFU = 1;
  localparam int KIND_LOAD = 2;
  localparam int KIND_STORE = 3;

  // ==========================================================================
  // Kernel
  // ==========================================================================

  class yws_kernel;
    string      name;
    yws_program prog;
    launch_t    launches[$];

    function new(string kernel_name);
      name = kernel_name;
      prog = new();
    endfunction
  endclass

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  class yws_rng;
    logic [31:0] state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == '0) state = 32'h1;
      repeat (8) void'(next());
    endfunction

    function logic [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int below(int limit);
      if (limit <= 1) return 0;
      return int'(next() % 32'(limit));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int chance);
      return below(100) < chance;
    endfunction
  endclass

  // ==========================================================================
  // Micro-op construction
  // ==========================================================================

  // A negative register number leaves that field invalid
  function automatic uop_t make_uop(unit_e unit, logic [OPCODE_W-1:0] opcode, int dst, int src0,
                                    int src1, int src2, word_t imm);
    uop_t uop;
    int   src [NUM_SRC];
    uop           = '0;
    uop.unit      = unit;
    uop.opcode    = opcode;
    uop.dst_valid = dst >= 0;
    uop.dst       = dst >= 0 ? reg_t'(dst) : '0;
    src           = '{src0, src1, src2};
    for (int s = 0; s < NUM_SRC; s++) begin
      uop.src_valid[s] = src[s] >= 0;
      uop.src[s]       = src[s] >= 0 ? reg_t'(src[s]) : '0;
    end
    uop.imm = imm;
    return uop;
  endfunction

  function automatic uop_t alu(logic [OPCODE_W-1:0] opcode, int dst, int src0, int src1, int src2,
                               word_t imm);
    return make_uop(UNIT_ALU, opcode, dst, src0, src1, src2, imm);
  endfunction

  function automatic uop_t sfu(logic [OPCODE_W-1:0] opcode, int dst, int src0, int src1, int src2);
    return make_uop(UNIT_SFU, opcode, dst, src0, src1, src2, '0);
  endfunction

  function automatic uop_t ldst(logic [OPCODE_W-1:0] opcode, int dst, int src0, int src1,
                                word_t imm);
    return make_uop(UNIT_LDST, opcode, dst, src0, src1, -1, imm);
  endfunction

  function automatic uop_t ctrl(logic [OPCODE_W-1:0] opcode);
    return make_uop(UNIT_CTRL, opcode, -1, -1, -1, -1, '0);
  endfunction

  // Conditional when cond names a register, a jump otherwise
  function automatic uop_t bra(int cond, pc_t target, pc_t rpc);
    uop_t uop;
    uop     = make_uop(UNIT_CTRL, CTRL_BRA, -1, cond, -1, -1, target);
    uop.rpc = rpc;
    return uop;
  endfunction

  // Fills fields the block must ignore with noise
  function automatic uop_t add_noise(yws_rng rng, uop_t uop);
    uop_t result;
    result = uop;
    if (!result.dst_valid) result.dst = reg_t'(rng.next());
    for (int s = 0; s < NUM_SRC; s++) begin
      if (!result.src_valid[s]) result.src[s] = reg_t'(rng.next());
    end
    if (result.unit != UNIT_CTRL) result.rpc = rng.next();
    return result;
  endfunction

  // ==========================================================================
  // Random instructions
  // ==========================================================================

  function automatic int pick_source_count(yws_rng rng);
    int roll;
    roll = rng.below(100);
    if (roll < 10) return 1;
    if (roll < 70) return 2;
    return 3;
  endfunction

  function automatic int pick(yws_rng rng, int regs[$]);
    return regs[rng.below(regs.size())];
  endfunction

  // Sources are drawn from sources, the destination from targets
  function automatic uop_t random_op(yws_rng rng, int kind, int count, int sources[$],
                                     int targets[$]);
    int    a;
    int    b;
    int    c;
    int    dst;
    word_t imm;
    a   = pick(rng, sources);
    b   = count >= 2 ? pick(rng, sources) : -1;
    c   = count >= 3 ? pick(rng, sources) : -1;
    dst = pick(rng, targets);
    imm = rng.next();
    case (kind)
      KIND_ALU: begin
        case (count)
          0: begin
            case (rng.below(
                3
            ))
              0:       return alu(ALU_MOV, dst, -1, -1, -1, imm);
              1:       return alu(ALU_LANEID, dst, -1, -1, -1, '0);
              default: return alu(ALU_WARPID, dst, -1, -1, -1, '0);
            endcase
          end
          1:       return alu(ALU_ADDI, dst, a, -1, -1, imm);
          2: begin
            case (rng.below(
                9
            ))
              0:       return alu(ALU_ADD, dst, a, b, -1, '0);
              1:       return alu(ALU_SUB, dst, a, b, -1, '0);
              2:       return alu(ALU_AND, dst, a, b, -1, '0);
              3:       return alu(ALU_OR, dst, a, b, -1, '0);
              4:       return alu(ALU_XOR, dst, a, b, -1, '0);
              5:       return alu(ALU_SLT, dst, a, b, -1, '0);
              6:       return alu(ALU_SEQ, dst, a, b, -1, '0);
              7:       return alu(ALU_SHL, dst, a, b, -1, '0);
              default: return alu(ALU_SHR, dst, a, b, -1, '0);
            endcase
          end
          default: return alu(ALU_MAD, dst, a, b, c, '0);
        endcase
      end
      KIND_SFU: begin
        case (count)
          1:       return sfu(SFU_RCP, dst, a, -1, -1);
          2:       return sfu(SFU_ROT, dst, a, b, -1);
          default: return sfu(SFU_HASH, dst, a, b, c);
        endcase
      end
      KIND_LOAD: begin
        // Extra sources are valid but unused, so they only cost reads
        return make_uop(UNIT_LDST, LDST_LOAD, dst, a, b, c, imm);
      end
      default: begin
        // A single-source store keeps its data in the address register
        return make_uop(UNIT_LDST, LDST_STORE, -1, a, count >= 2 ? b : a, c, imm);
      end
    endcase
  endfunction

  // ==========================================================================
  // Code emission
  // ==========================================================================

  class yws_builder;
    yws_program prog;
    pc_t        start;
    pc_t        pc;
    yws_rng     rng;
    int         sources[$];
    int         targets[$];

    function new(yws_program image, pc_t origin, yws_rng random = null);
      prog  = image;
      start = origin;
      pc    = origin;
      rng   = random;
      for (int r = 0; r < R_WORK; r++) if (r == R_LANE || r == R_WARP) sources.push_back(r);
      for (int r = R_WORK; r < REG_COUNT; r++) begin
        sources.push_back(r);
        targets.push_back(r);
      end
    endfunction

    function pc_t emit(uop_t uop);
      prog.put(pc, uop);
      pc = pc + 1;
      return pc - 1;
    endfunction

    function void put(uop_t uop);
      void'(emit(uop));
    endfunction

    // Sets target and reconvergence pc of a branch emitted earlier
    function void patch(pc_t at, pc_t target, pc_t rpc);
      uop_t uop;
      uop     = prog.fetch(at);
      uop.imm = target;
      uop.rpc = rpc;
      prog.put(at, uop);
    endfunction

    // ------------------------------------------------------------------------
    // Instructions
    // ------------------------------------------------------------------------

    function void mov(int dst, word_t imm);
      put(alu(ALU_MOV, dst, -1, -1, -1, imm));
    endfunction

    function void addi(int dst, int src, word_t imm);
      put(alu(ALU_ADDI, dst, src, -1, -1, imm));
    endfunction

    function void op2(logic [OPCODE_W-1:0] opcode, int dst, int src0, int src1);
      put(alu(opcode, dst, src0, src1, -1, '0));
    endfunction

    function void exit_warp();
      put(ctrl(CTRL_EXIT));
    endfunction

    function void barrier();
      put(ctrl(CTRL_BAR));
    endfunction

    function void jump(pc_t target);
      put(bra(-1, target, '0));
    endfunction

    // Branch whose target and rpc are patched later
    function pc_t branch(int cond);
      return emit(bra(cond, '0, '0));
    endfunction

    function void store(int address, int data, word_t imm);
      put(ldst(LDST_STORE, -1, address, data, imm));
    endfunction

    function void load(int dst, int address, word_t imm);
      put(ldst(LDST_LOAD, dst, address, -1, imm));
    endfunction

    // ------------------------------------------------------------------------
    // Conditions, one bit per lane in dst
    // ------------------------------------------------------------------------

    // Bit lane of a 32-bit pattern
    function void cond_pattern(int dst, logic [31:0] pattern);
      mov(dst, pattern);
      op2(ALU_SHR, dst, dst, R_LANE);
      op2(ALU_AND, dst, dst, R_ONE);
    endfunction

    // Bit (lane + counter) of a pattern
    function void cond_counter(int dst, int counter, logic [31:0] pattern);
      op2(ALU_ADD, R_TEMP, R_LANE, counter);
      mov(dst, pattern);
      op2(ALU_SHR, dst, dst, R_TEMP);
      op2(ALU_AND, dst, dst, R_ONE);
    endfunction

    function void cond_below(int dst, int limit);
      mov(R_TEMP, word_t'(limit));
      op2(ALU_SLT, dst, R_LANE, R_TEMP);
    endfunction

    function void cond_above(int dst, int limit);
      mov(R_TEMP, word_t'(limit));
      op2(ALU_SLT, dst, R_TEMP, R_LANE);
    endfunction

    // Forces the bit of lane 0
    function void cond_lane0(int dst, bit value);
      if (value) begin
        op2(ALU_SEQ, R_TEMP, R_LANE, R_ZERO);
        op2(ALU_OR, dst, dst, R_TEMP);
      end else begin
        op2(ALU_SLT, R_TEMP, R_ZERO, R_LANE);
        op2(ALU_AND, dst, dst, R_TEMP);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Preamble and random work
    // ------------------------------------------------------------------------

    // Fixed roles first, then lane and warp dependent values
    function void preamble(int reg_count);
      put(alu(ALU_LANEID, R_LANE, -1, -1, -1, '0));
      put(alu(ALU_WARPID, R_WARP, -1, -1, -1, '0));
      mov(R_ONE, 1);
      mov(R_ZERO, 0);
      for (int r = R_COND; r < R_WORK && r < reg_count; r++) mov(r, 0);
      for (int r = R_WORK; r < reg_count; r++) begin
        case (r % 3)
          0:       put(sfu(SFU_HASH, r, R_LANE, R_WARP, r - 1 >= R_WORK ? r - 1 : R_ONE));
          1:       put(alu(ALU_MAD, r, R_LANE, R_WARP, R_ONE, '0));
          default: addi(r, R_LANE, word_t'(r * 32'h0101_0101));
        endcase
      end
    endfunction

    function void work(int count);
      for (int i = 0; i < count; i++) begin
        int roll;
        int kind;
        roll = rng.below(100);
        kind = roll < 60 ? KIND_ALU : roll < 75 ? KIND_SFU : roll < 90 ? KIND_LOAD : KIND_STORE;
        put(random_op(rng, kind, pick_source_count(rng), sources, targets));
      end
    endfunction
  endclass

  // ==========================================================================
  // Launch records
  // ==========================================================================

  function automatic int rows_per_warp(int reg_count, int num_banks);
    return (reg_count + num_banks - 1) / num_banks;
  endfunction

  function automatic launch_t make_launch(int warp, int cta, int cta_warps, pc_t pc, mask_t mask,
                                          int reg_count, int num_banks);
    launch_t launch;
    launch           = '0;
    launch.warp      = warp_t'(warp);
    launch.cta       = cta_t'(cta);
    launch.cta_warps = warp_t'(cta_warps);
    launch.pc        = pc;
    launch.mask      = mask;
    launch.reg_base  = row_t'(rows_per_warp(REG_COUNT, num_banks) * warp);
    launch.reg_count = reg_count_t'(reg_count);
    return launch;
  endfunction

  // Consecutive warps grouped into CTAs of a fixed size
  function automatic void launch_grouped(yws_kernel kernel, int num_warps, int cta_size, pc_t pc[$],
                                         mask_t mask[$], int num_banks);
    for (int w = 0; w < num_warps; w++) begin
      int first;
      int size;
      first = (w / cta_size) * cta_size;
      size  = num_warps - first < cta_size ? num_warps - first : cta_size;
      kernel.launches.push_back(make_launch(
                                w, w / cta_size, size, pc[w], mask[w], REG_COUNT, num_banks));
    end
  endfunction

  // ==========================================================================
  // Random straight-line code
  // ==========================================================================

  // Writes every register once, with lane and warp dependent values
  function automatic void emit_preamble(yws_rng rng, yws_builder code, int reg_count);
    code.put(alu(ALU_LANEID, 0, -1, -1, -1, '0));
    code.put(alu(ALU_WARPID, 1, -1, -1, -1, '0));
    code.put(alu(ALU_MOV, 2, -1, -1, -1, rng.next()));
    for (int r = 3; r < reg_count; r++) begin
      int a;
      int b;
      int c;
      a = rng.below(r);
      b = rng.below(r);
      c = rng.below(r);
      case (rng.below(
          5
      ))
        0:       code.put(alu(ALU_MOV, r, -1, -1, -1, rng.next()));
        1:       code.put(alu(ALU_ADDI, r, a, -1, -1, rng.next()));
        2:       code.put(alu(ALU_XOR, r, a, b, -1, '0));
        3:       code.put(alu(ALU_MAD, r, a, b, c, '0));
        default: code.put(sfu(SFU_HASH, r, a, b, c));
      endcase
    end
  endfunction

  function automatic void all_registers(ref int regs[$], input int count);
    regs.delete();
    for (int r = 0; r < count; r++) regs.push_back(r);
  endfunction

  function automatic yws_kernel kernel_straight(int unsigned seed, int num_warps, int length,
                                                int num_banks);
    yws_kernel  kernel;
    yws_rng     rng;
    yws_builder code;
    int         regs   [$];
    pc_t        start  [$];
    mask_t      mask   [$];

    kernel = new("straight");
    rng    = new(seed);
    all_registers(regs, REG_COUNT);
    for (int w = 0; w < num_warps; w++) begin
      start.push_back(REGION_STRIDE * pc_t'(w + 1));
      mask.push_back(w % 6 == 5 ? (rng.next() | mask_t'(1 << rng.below(NUM_LANES))) : FULL_MASK);
      code = new(kernel.prog, start[w]);
      emit_preamble(rng, code, REG_COUNT);
      for (int i = 0; i < length; i++) begin
        int roll;
        int kind;
        int count;
        roll  = rng.below(100);
        kind  = roll < 55 ? KIND_ALU : roll < 70 ? KIND_SFU : roll < 88 ? KIND_LOAD : KIND_STORE;
        count = kind == KIND_ALU && rng.percent(5) ? 0 : pick_source_count(rng);
        code.put(add_noise(rng, random_op(rng, kind, count, regs, regs)));
      end
      code.put(ctrl(CTRL_EXIT));
    end
    launch_grouped(kernel, num_warps, CTA_SIZE, start, mask, num_banks);
    return kernel;
  endfunction

  // ==========================================================================
  // Performance workload
  // ==========================================================================

  // 48 warps of 40 registers, 70 % ALU, 10 % SFU, 15 % load and 5 % store,
  // with one, two or three sources at 10, 60 and 30 %. The caller passes
  // PERF_SEED.
  function automatic yws_kernel kernel_perf(int unsigned seed, int num_banks);
    yws_kernel  kernel;
    yws_rng     rng;
    yws_builder code;
    int         regs   [$];
    pc_t        start  [$];
    mask_t      mask   [$];

    kernel = new("perf");
    rng    = new(seed);
    all_registers(regs, REG_COUNT);
    for (int w = 0; w < NUM_WARPS; w++) begin
      start.push_back(REGION_STRIDE * pc_t'(w + 1));
      mask.push_back(FULL_MASK);
      code = new(kernel.prog, start[w]);
      emit_preamble(rng, code, REG_COUNT);
      for (int i = 0; i < PERF_LENGTH; i++) begin
        int roll;
        int kind;
        roll = rng.below(100);
        kind = roll < 70 ? KIND_ALU : roll < 80 ? KIND_SFU : roll < 95 ? KIND_LOAD : KIND_STORE;
        code.put(random_op(rng, kind, pick_source_count(rng), regs, regs));
      end
      code.put(ctrl(CTRL_EXIT));
    end
    launch_grouped(kernel, NUM_WARPS, CTA_SIZE, start, mask, num_banks);
    return kernel;
  endfunction

  // ==========================================================================
  // Random structured programs
  // ==========================================================================

  // Branch conditions depend on lane, loop counters and data. Lane 0 never
  // leaves before the final EXIT and BAR sits only at the outer level, so
  // every warp of a CTA passes each BAR. Nesting is bounded by the stack
  // entries a construct can hold: if/else 2, if 1, loop 1, continue region 1.
  class yws_structured_gen;
    yws_rng     rng;
    yws_builder code;
    int         max_depth;
    int         budget;
    int         loops;

    function new(yws_rng random, yws_builder builder, int depth_limit);
      rng       = random;
      code      = builder;
      max_depth = depth_limit;
      budget    = 0;
      loops     = 0;
    endfunction

    // Condition into R_COND, level 0 outside any loop
    function void condition(int level);
      case (rng.below(
          level > 0 ? 6 : 5
      ))
        0: code.cond_pattern(R_COND, rng.next());
        1: code.cond_below(R_COND, rng.range(1, NUM_LANES - 1));
        2: code.cond_above(R_COND, rng.range(0, NUM_LANES - 2));
        3: code.op2(ALU_AND, R_COND, code.targets[rng.below(code.targets.size())], R_ONE);
        4: code.mov(R_COND, rng.percent(50) ? 32'd1 : 32'd0);
        default: code.cond_counter(R_COND, R_COUNTER + level - 1, rng.next());
      endcase
    endfunction

    function void statement(int depth, int level, int nest);
      int choice;
      budget--;
      choice = rng.below(100);
      if (nest >= 5 || budget <= 0) choice = 0;
      if (choice < 30) begin
        code.work(rng.range(1, 4));
      end else if (choice < 48 && depth + 2 <= max_depth) begin
        if_else(depth, level, nest);
      end else if (choice < 60 && depth + 1 <= max_depth) begin
        if_only(depth, level, nest);
      end else if (choice < 78 && depth + 1 <= max_depth && level < 3) begin
        loop(depth, level, nest);
      end else if (choice < 88 && depth + 1 <= max_depth) begin
        exit_some(depth, level);
      end else if (choice < 94) begin
        jump_over_fault();
      end else begin
        code.put(ctrl(CTRL_NOP));
      end
    endfunction

    function void block(int depth, int level, int nest, int low, int high);
      int count;
      count = rng.range(low, high);
      for (int i = 0; i < count; i++) statement(depth, level, nest);
    endfunction

    function void if_else(int depth, int level, int nest);
      pc_t branch_pc;
      pc_t jump_pc;
      pc_t else_pc;
      pc_t end_pc;
      condition(level);
      branch_pc = code.branch(R_COND);
      block(depth + 2, level, nest + 1, 0, 2);
      jump_pc = code.emit(bra(-1, '0, '0));
      else_pc = code.pc;
      block(depth + 2, level, nest + 1, 0, 2);
      end_pc = code.pc;
      code.patch(branch_pc, else_pc, end_pc);
      code.patch(jump_pc, end_pc, '0);
    endfunction

    function void if_only(int depth, int level, int nest);
      pc_t branch_pc;
      condition(level);
      branch_pc = code.branch(R_COND);
      block(depth + 1, level, nest + 1, 1, 2);
      code.patch(branch_pc, code.pc, code.pc);
    endfunction

    // Lanes where R_COND is 0 leave, never lane 0
    function void exit_some(int depth, int level);
      pc_t branch_pc;
      condition(level);
      code.cond_lane0(R_COND, 1);
      branch_pc = code.branch(R_COND);
      if (rng.percent(50)) code.work(rng.range(1, 2));
      code.exit_warp();
      code.patch(branch_pc, code.pc, code.pc);
    endfunction

    // Fetch runs ahead into an instruction that must never fault
    function void jump_over_fault();
      pc_t jump_pc;
      jump_pc = code.emit(bra(-1, '0, '0));
      if (rng.percent(50)) code.put(ctrl(6'(rng.range(4, 63))));
      else code.put(alu(ALU_ADD, R_WORK, 200, R_WORK, -1, '0));
      code.patch(jump_pc, code.pc, '0);
    endfunction

    // Do-while with a lane or data dependent trip count of 1 to 8, an
    // optional divergent break and an optional divergent continue
    function void loop(int depth, int level, int nest);
      int  counter;
      bit  has_break;
      bit  has_continue;
      pc_t top_pc;
      pc_t break_pc;
      pc_t continue_pc;
      pc_t latch_pc;
      pc_t out_pc;

      counter      = R_COUNTER + level;
      has_break    = rng.percent(40);
      has_continue = rng.percent(40) && depth + 2 <= max_depth;
      loops++;

      code.mov(counter, 0);
      top_pc = code.pc;
      block(depth + 1, level + 1, nest + 1, 0, 2);
      if (has_break) begin
        code.cond_counter(R_COND, counter, rng.next());
        break_pc = code.branch(R_COND);
        block(depth + 1, level + 1, nest + 1, 0, 1);
      end
      if (has_continue) begin
        code.cond_counter(R_COND, counter, rng.next());
        continue_pc = code.branch(R_COND);
        block(depth + 2, level + 1, nest + 1, 0, 2);
      end

      // Latch
      latch_pc = code.pc;
      code.addi(counter, counter, 1);
      case (rng.below(
          3
      ))
        0: begin
          code.mov(R_TEMP2, word_t'(rng.below(8)));
          code.op2(ALU_AND, R_TEMP2, R_LANE, R_TEMP2);
          code.addi(R_TEMP2, R_TEMP2, 1);
        end
        1: begin
          code.mov(R_TEMP2, word_t'(rng.below(8)));
          code.op2(ALU_AND, R_TEMP2, code.targets[rng.below(code.targets.size())], R_TEMP2);
          code.addi(R_TEMP2, R_TEMP2, 1);
        end
        default: code.mov(R_TEMP2, word_t'(rng.range(1, 4)));
      endcase
      code.op2(ALU_SLT, R_COND, counter, R_TEMP2);
      out_pc = code.pc + 1;
      code.put(bra(R_COND, top_pc, out_pc));

      if (has_break) code.patch(break_pc, out_pc, out_pc);
      if (has_continue) code.patch(continue_pc, latch_pc, latch_pc);
    endfunction

    function void program_body(int statements);
      int bars;
      bars   = 0;
      budget = statements;
      while (budget > 0) begin
        if (rng.percent(15)) begin
          code.barrier();
          bars++;
          budget--;
        end else begin
          statement(0, 0, 0);
        end
      end
      if (bars == 0) code.barrier();
      code.work(2);
      code.exit_warp();
    endfunction
  endclass

  function automatic yws_kernel kernel_structured(int unsigned seed, int num_warps, int num_banks);
    yws_kernel         kernel;
    yws_rng            rng;
    yws_builder        code;
    yws_structured_gen gen;
    int                first;
    int                cta;

    kernel = new("structured");
    rng    = new(seed);
    first  = 0;
    cta    = 0;
    while (first < num_warps && cta < CTA_SLOTS) begin
      int  size;
      int  left;
      pc_t start;
      left = num_warps - first;
      size = rng.range(1, 6);
      if (size < (left + CTA_SLOTS - cta - 1) / (CTA_SLOTS - cta)) begin
        size = (left + CTA_SLOTS - cta - 1) / (CTA_SLOTS - cta);
      end
      if (size > left) size = left;

      // One program per CTA
      start = REGION_STRIDE * pc_t'(cta + 1);
      code  = new(kernel.prog, start, rng);
      gen   = new(rng, code, STACK_DEPTH);
      code.preamble(REG_COUNT);
      gen.program_body(rng.range(8, 24));

      for (int w = first; w < first + size; w++) begin
        kernel.launches.push_back(make_launch(w, cta, size, start, FULL_MASK, REG_COUNT, num_banks
                                  ));
      end
      first += size;
      cta++;
    end
    return kernel;
  endfunction

  // ==========================================================================
  // Directed kernels
  // ==========================================================================

  // Kernel with its code in regions, one builder per region
  class yws_directed;
    yws_kernel kernel;
    yws_rng    rng;
    int        num_banks;
    int        regions;

    function new(string name, int banks);
      kernel    = new(name);
      rng       = new(32'h0000_D1EC);
      num_banks = banks;
      regions   = 0;
    endfunction

    function yws_builder region(int reg_count = REG_COUNT);
      yws_builder code;
      regions++;
      code = new(kernel.prog, REGION_STRIDE * pc_t'(regions), rng);
      code.preamble(reg_count);
      return code;
    endfunction

    function void launch(int warp, int cta, int cta_warps, yws_builder code,
                         mask_t mask = FULL_MASK, int reg_count = REG_COUNT);
      kernel.launches.push_back(make_launch(
                                warp, cta, cta_warps, code.start, mask, reg_count, num_banks));
    endfunction
  endclass

  // If/else on a lane pattern, work in both arms and after
  function automatic yws_kernel directed_div_ifelse(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         branch_pc;
    pc_t         jump_pc;
    pc_t         else_pc;
    kernel = new("div_ifelse", num_banks);
    code   = kernel.region();
    code.cond_pattern(R_COND, 32'h5A3C_F00F);
    branch_pc = code.branch(R_COND);
    code.work(3);
    jump_pc = code.emit(bra(-1, '0, '0));
    else_pc = code.pc;
    code.work(3);
    code.patch(branch_pc, else_pc, code.pc);
    code.patch(jump_pc, code.pc, '0);
    code.work(2);
    code.store(R_WORK, R_WORK + 1, 32'h10);
    code.exit_warp();
    for (int w = 0; w < 4; w++) begin
      kernel.launch(w, 0, 4, code, w == 3 ? mask_t'(32'h0000_FFFF) : FULL_MASK);
    end
    return kernel.kernel;
  endfunction

  // Level i of an if/else chain nested in the taken arm. Each level holds
  // two entries there. At the deepest point extra 1 adds an if that needs a
  // reconvergence entry, and extra 2 a branch that reconverges at the
  // current reconvergence PC and so needs only a path entry.
  function automatic void nest_levels(yws_builder code, int level, int levels, int extra);
    pc_t branch_pc;
    pc_t jump_pc;
    pc_t else_pc;
    pc_t extra_pc;
    pc_t skip_pc;
    branch_pc = code.branch(R_WORK + level);
    code.addi(30, 30, word_t'(level));
    jump_pc = code.emit(bra(-1, '0, '0));
    else_pc = code.pc;
    if (level < levels) begin
      nest_levels(code, level + 1, levels, extra);
    end else begin
      code.addi(31, 31, word_t'(level));
      if (extra == 1) begin
        extra_pc = code.branch(R_WORK + level + 1);
        code.addi(34, 34, 1);
        code.patch(extra_pc, code.pc, code.pc);
      end else if (extra == 2) begin
        extra_pc = code.branch(R_WORK + level + 1);
        code.addi(34, 34, 1);
        skip_pc = code.pc;
        code.addi(35, 35, 1);
        code.patch(extra_pc, skip_pc, code.pc);
      end
    end
    code.addi(32, 32, word_t'(level));
    code.patch(branch_pc, else_pc, code.pc);
    code.patch(jump_pc, code.pc, '0);
    code.op2(ALU_XOR, 33, 33, 30);
  endfunction

  function automatic yws_kernel directed_nest(string name, int num_banks, int extra);
    yws_directed kernel;
    yws_builder  code;
    kernel = new(name, num_banks);
    code   = kernel.region();

    // Level i takes lanes above i - 1
    for (int level = 1; level <= 9; level++) code.cond_above(R_WORK + level, level - 1);
    nest_levels(code, 1, 8, extra);
    code.store(R_LANE, 33, 32'h20);
    code.exit_warp();
    for (int w = 0; w < 2; w++) kernel.launch(w, 0, 2, code);
    return kernel.kernel;
  endfunction

  // Lane l runs l + 1 iterations
  function automatic yws_kernel directed_div_loop32(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         top_pc;
    kernel = new("div_loop32", num_banks);
    code   = kernel.region();
    code.mov(R_COUNTER, 0);
    code.mov(30, 0);
    top_pc = code.pc;
    code.op2(ALU_ADD, 30, 30, R_LANE);
    code.put(alu(ALU_MAD, 31, 30, R_ONE, R_COUNTER, '0));
    code.addi(R_COUNTER, R_COUNTER, 1);
    code.addi(R_TEMP, R_LANE, 1);
    code.op2(ALU_SLT, R_COND, R_COUNTER, R_TEMP);
    code.put(bra(R_COND, top_pc, code.pc + 1));
    code.store(R_LANE, 31, 32'h30);
    code.load(32, R_LANE, 32'h30);
    code.op2(ALU_ADD, 33, 32, 30);
    code.exit_warp();
    kernel.launch(0, 0, 2, code);
    kernel.launch(1, 0, 2, code, 32'hF0F0_7FFE);
    return kernel.kernel;
  endfunction

  // Retry loop: a lane leaves the inner branch on pass lane + 1, the rest
  // go round again, so the path entry is merged on every pass
  function automatic yws_kernel directed_div_continue_break(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         head_pc;
    pc_t         head_break_pc;
    pc_t         retry_pc;
    pc_t         work_break_pc;
    pc_t         out_pc;
    kernel = new("div_continue_break", num_banks);
    code   = kernel.region();
    code.mov(R_COUNTER, 0);
    code.mov(R_COUNTER + 1, 20);
    code.mov(30, 0);

    // Head: break once past 20 passes
    head_pc = code.pc;
    code.addi(R_COUNTER, R_COUNTER, 1);
    code.op2(ALU_SLT, R_COND, R_COUNTER + 1, R_COUNTER);
    head_break_pc = code.branch(R_COND);

    // Go round again while the pass count is at most the lane
    code.addi(R_TEMP2, R_LANE, 1);
    code.op2(ALU_SLT, R_COND, R_COUNTER, R_TEMP2);
    retry_pc = code.branch(R_COND);

    // Work, then break on the second visit
    code.op2(ALU_ADD, 30, 30, R_COUNTER);
    code.put(sfu(SFU_ROT, 31, 30, R_LANE, -1));
    code.addi(R_TEMP2, R_LANE, 1);
    code.op2(ALU_SLT, R_COND, R_TEMP2, R_COUNTER);
    work_break_pc = code.branch(R_COND);
    code.jump(head_pc);

    out_pc = code.pc;
    code.patch(head_break_pc, out_pc, out_pc);
    code.patch(work_break_pc, out_pc, out_pc);
    code.patch(retry_pc, head_pc, out_pc);
    code.store(R_LANE, 31, 32'h40);
    code.op2(ALU_XOR, 32, 30, R_COUNTER);
    code.exit_warp();
    kernel.launch(0, 0, 2, code);
    kernel.launch(1, 0, 2, code);
    return kernel.kernel;
  endfunction

  // Both arms exit (finish at the second EXIT), and in a second region a
  // nested if/else whose arms both exit, which pops an empty entry
  function automatic yws_kernel directed_exit_both_arms(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    yws_builder  nested;
    pc_t         branch_pc;
    pc_t         jump_pc;
    pc_t         else_pc;
    pc_t         inner_pc;
    kernel = new("exit_both_arms", num_banks);

    code   = kernel.region();
    code.cond_pattern(R_COND, 32'h0FF0_33CC);
    branch_pc = code.branch(R_COND);
    code.work(2);
    code.exit_warp();
    jump_pc = code.emit(bra(-1, '0, '0));
    else_pc = code.pc;
    code.work(2);
    code.exit_warp();
    code.patch(branch_pc, else_pc, code.pc);
    code.patch(jump_pc, code.pc, '0);
    code.put(ctrl(6'd63));

    nested = kernel.region();
    nested.cond_below(R_COND, 16);
    branch_pc = nested.branch(R_COND);
    nested.work(2);
    jump_pc = nested.emit(bra(-1, '0, '0));
    else_pc = nested.pc;
    nested.cond_pattern(R_COND, 32'h0000_A5A5);
    inner_pc = nested.branch(R_COND);
    nested.work(1);
    nested.exit_warp();
    nested.patch(inner_pc, nested.pc, nested.pc + 2);
    nested.work(1);
    nested.exit_warp();
    nested.work(1);
    nested.patch(branch_pc, else_pc, nested.pc);
    nested.patch(jump_pc, nested.pc, '0);
    nested.work(2);
    nested.store(R_LANE, R_WORK, 32'h50);
    nested.exit_warp();

    kernel.launch(0, 0, 4, code);
    kernel.launch(1, 0, 4, nested);
    kernel.launch(2, 0, 4, code, 32'h8000_0001);
    kernel.launch(3, 0, 4, nested);
    return kernel.kernel;
  endfunction

  // if (c) {a; EXIT}; work; if (d) EXIT; work; EXIT
  function automatic yws_kernel directed_exit_if_then_work(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         branch_pc;
    kernel = new("exit_if_then_work", num_banks);
    code   = kernel.region();
    code.cond_pattern(R_COND, 32'h3333_9999);
    branch_pc = code.branch(R_COND);
    code.work(1);
    code.exit_warp();
    code.patch(branch_pc, code.pc, code.pc);
    code.work(3);
    code.cond_above(R_COND, 20);
    branch_pc = code.branch(R_COND);
    code.exit_warp();
    code.patch(branch_pc, code.pc, code.pc);
    code.work(3);
    code.store(R_LANE, R_WORK + 2, 32'h60);
    code.exit_warp();
    for (int w = 0; w < 4; w++) kernel.launch(w, 0, 4, code);
    return kernel.kernel;
  endfunction

  // EXIT at depth 3 with lanes waiting in the path entry of the outer
  // if/else and in the entry of the inner if
  function automatic yws_kernel directed_exit_depth3(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         branch_pc;
    pc_t         jump_pc;
    pc_t         else_pc;
    pc_t         inner_pc;
    kernel = new("exit_depth3", num_banks);
    code   = kernel.region();
    code.cond_pattern(R_COND, 32'hFF00_F0F0);
    branch_pc = code.branch(R_COND);
    code.work(2);
    jump_pc = code.emit(bra(-1, '0, '0));
    else_pc = code.pc;
    code.cond_pattern(R_COND, 32'hAA00_CC00);
    inner_pc = code.branch(R_COND);
    code.work(1);
    code.exit_warp();
    code.patch(inner_pc, code.pc, code.pc);
    code.work(2);
    code.patch(branch_pc, else_pc, code.pc);
    code.patch(jump_pc, code.pc, '0);
    code.work(2);
    code.store(R_LANE, R_WORK + 3, 32'h70);
    code.exit_warp();
    for (int w = 0; w < 2; w++) kernel.launch(w, 0, 2, code);
    return kernel.kernel;
  endfunction

  // Undefined and out-of-range instructions right after EXITs that end
  // the warp or its lanes
  function automatic yws_kernel directed_fault_after_exit(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         branch_pc;
    kernel = new("fault_after_exit", num_banks);
    code   = kernel.region();
    code.cond_pattern(R_COND, 32'hC3C3_0FF0);
    branch_pc = code.branch(R_COND);
    code.work(1);
    code.exit_warp();
    code.put(ctrl(6'd63));
    code.put(alu(ALU_ADD, R_WORK, 250, R_WORK, -1, '0));
    code.patch(branch_pc, code.pc, code.pc);
    code.work(2);
    code.exit_warp();
    code.put(ctrl(6'd17));
    code.put(alu(ALU_ADD, 255, R_WORK, R_WORK, -1, '0));
    code.put(ctrl(6'd63));
    for (int w = 0; w < 4; w++) kernel.launch(w, 0, 4, code);
    return kernel.kernel;
  endfunction

  // Fields cleared by normalization never fault, then a real range fault
  function automatic yws_kernel directed_fault_range(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    yws_builder  narrow;
    uop_t        uop;
    kernel = new("fault_range", num_banks);
    code   = kernel.region();
    code.work(2);
    uop = make_uop(UNIT_CTRL, CTRL_NOP, 250, 200, 201, 202, '0);
    code.put(uop);
    uop = make_uop(UNIT_CTRL, CTRL_BAR, 255, 40, -1, 41, '0);
    code.put(uop);
    uop     = make_uop(UNIT_CTRL, CTRL_BRA, 99, -1, 255, 254, code.pc + 1);
    uop.rpc = 32'h1234;
    code.put(uop);
    uop        = alu(ALU_ADD, R_WORK, R_WORK, R_WORK + 1, -1, '0);
    uop.src[2] = 8'd200;
    code.put(uop);
    code.work(2);
    code.put(alu(ALU_ADD, 45, R_WORK, R_WORK + 1, -1, '0));
    code.work(2);
    code.exit_warp();

    // Register count 24 with a source of 30
    narrow = kernel.region(24);
    narrow.sources.delete();
    narrow.targets.delete();
    for (int r = R_WORK; r < 24; r++) begin
      narrow.sources.push_back(r);
      narrow.targets.push_back(r);
    end
    narrow.work(3);
    narrow.put(sfu(SFU_ROT, R_WORK, R_WORK, 30, -1));
    narrow.work(1);
    narrow.exit_warp();

    kernel.launch(0, 0, 3, code);
    kernel.launch(1, 0, 3, code);
    kernel.launch(2, 0, 3, narrow, FULL_MASK, 24);
    return kernel.kernel;
  endfunction

  // Undefined CTRL opcode, in straight code and in the arm that runs first
  function automatic yws_kernel directed_fault_badop(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    yws_builder  arm;
    pc_t         branch_pc;
    pc_t         jump_pc;
    pc_t         else_pc;
    kernel = new("fault_badop", num_banks);

    // Also out of range: the bad opcode takes precedence
    code   = kernel.region();
    code.work(3);
    code.put(make_uop(UNIT_CTRL, 6'd5, 220, 200, -1, -1, '0));
    code.work(2);
    code.exit_warp();

    arm = kernel.region();
    arm.cond_pattern(R_COND, 32'h00FF_00FF);
    branch_pc = arm.branch(R_COND);
    arm.work(2);
    jump_pc = arm.emit(bra(-1, '0, '0));
    else_pc = arm.pc;
    arm.work(2);
    arm.put(ctrl(6'd12));
    arm.work(1);
    arm.patch(branch_pc, else_pc, arm.pc);
    arm.patch(jump_pc, arm.pc, '0);
    arm.work(1);
    arm.exit_warp();

    kernel.launch(0, 0, 2, code);
    kernel.launch(1, 0, 2, arm);
    return kernel.kernel;
  endfunction

  // The reconvergence instruction faults, after both arms have run
  function automatic yws_kernel directed_fault_at_rpc(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    yws_builder  single;
    pc_t         branch_pc;
    pc_t         jump_pc;
    pc_t         else_pc;
    kernel = new("fault_at_rpc", num_banks);

    code   = kernel.region();
    code.cond_pattern(R_COND, 32'h6666_1111);
    branch_pc = code.branch(R_COND);
    code.work(2);
    jump_pc = code.emit(bra(-1, '0, '0));
    else_pc = code.pc;
    code.work(2);
    code.patch(branch_pc, else_pc, code.pc);
    code.patch(jump_pc, code.pc, '0);
    code.put(alu(ALU_ADD, R_WORK, 48, R_WORK, -1, '0));
    code.exit_warp();

    // If without else, undefined opcode at the rpc
    single = kernel.region();
    single.cond_below(R_COND, 9);
    branch_pc = single.branch(R_COND);
    single.work(2);
    single.patch(branch_pc, single.pc, single.pc);
    single.put(ctrl(6'd40));
    single.exit_warp();

    kernel.launch(0, 0, 2, code);
    kernel.launch(1, 0, 2, single);
    return kernel.kernel;
  endfunction

  // Do-while loops ending exactly at the rpc of the enclosing if and of
  // the enclosing else arm
  function automatic yws_kernel directed_dowhile_end_of_if(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         branch_pc;
    pc_t         jump_pc;
    pc_t         else_pc;
    pc_t         top_pc;
    kernel = new("dowhile_end_of_if", num_banks);
    code   = kernel.region();

    code.cond_pattern(R_COND, 32'h0F0F_3C3C);
    branch_pc = code.branch(R_COND);
    code.mov(R_COUNTER, 0);
    top_pc = code.pc;
    code.work(1);
    code.addi(R_COUNTER, R_COUNTER, 1);
    code.mov(R_TEMP2, 3);
    code.op2(ALU_AND, R_TEMP2, R_LANE, R_TEMP2);
    code.addi(R_TEMP2, R_TEMP2, 1);
    code.op2(ALU_SLT, R_COND, R_COUNTER, R_TEMP2);
    code.put(bra(R_COND, top_pc, code.pc + 1));
    code.patch(branch_pc, code.pc, code.pc);
    code.work(1);

    code.cond_pattern(R_COND, 32'hF00F_5AA5);
    branch_pc = code.branch(R_COND);
    code.work(1);
    jump_pc = code.emit(bra(-1, '0, '0));
    else_pc = code.pc;
    code.mov(R_COUNTER + 1, 0);
    top_pc = code.pc;
    code.work(1);
    code.addi(R_COUNTER + 1, R_COUNTER + 1, 1);
    code.op2(ALU_SHR, R_TEMP2, R_LANE, R_ONE);
    code.mov(R_TEMP3, 3);
    code.op2(ALU_AND, R_TEMP2, R_TEMP2, R_TEMP3);
    code.addi(R_TEMP2, R_TEMP2, 1);
    code.op2(ALU_SLT, R_COND, R_COUNTER + 1, R_TEMP2);
    code.put(bra(R_COND, top_pc, code.pc + 1));
    code.patch(branch_pc, else_pc, code.pc);
    code.patch(jump_pc, code.pc, '0);
    code.work(2);
    code.exit_warp();
    for (int w = 0; w < 4; w++) kernel.launch(w, 0, 4, code);
    return kernel.kernel;
  endfunction

  // An arm whose last instruction sits right before the rpc, repeated in a
  // uniform loop, then `a; EXIT` arms. Other warps of the same scheduler
  // keep the stack busy with divergent branches.
  function automatic yws_kernel directed_arm_ends_before_rpc(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    yws_builder  busy;
    pc_t         branch_pc;
    pc_t         jump_pc;
    pc_t         else_pc;
    pc_t         top_pc;
    kernel = new("arm_ends_before_rpc", num_banks);

    code   = kernel.region();
    code.mov(R_COUNTER, 0);
    code.mov(R_COUNTER + 1, 8);
    top_pc = code.pc;
    code.cond_counter(R_COND, R_COUNTER, 32'h9C63_A55A);
    branch_pc = code.branch(R_COND);
    code.addi(30, 30, 1);
    jump_pc = code.emit(bra(-1, '0, '0));
    else_pc = code.pc;
    code.addi(31, 31, 3);
    code.patch(branch_pc, else_pc, code.pc);
    code.patch(jump_pc, code.pc, '0);
    code.op2(ALU_ADD, 32, 30, 31);
    code.addi(R_COUNTER, R_COUNTER, 1);
    code.op2(ALU_SLT, R_COND, R_COUNTER, R_COUNTER + 1);
    code.put(bra(R_COND, top_pc, code.pc + 1));

    // a; EXIT in the arm that runs second, b starts the other arm
    code.cond_pattern(R_COND, 32'h1248_8421);
    branch_pc = code.branch(R_COND);
    code.addi(33, 32, 5);
    code.exit_warp();
    else_pc = code.pc;
    code.addi(34, 32, 7);
    code.addi(35, 34, 9);
    code.patch(branch_pc, else_pc, code.pc);
    code.op2(ALU_XOR, 36, 35, 32);
    code.exit_warp();

    busy = kernel.region();
    busy.mov(R_COUNTER, 0);
    busy.mov(R_COUNTER + 1, 40);
    top_pc = busy.pc;
    busy.cond_counter(R_COND, R_COUNTER, 32'h5AF0_0FA5);
    branch_pc = busy.branch(R_COND);
    busy.addi(30, 30, 1);
    busy.patch(branch_pc, busy.pc, busy.pc);
    busy.addi(R_COUNTER, R_COUNTER, 1);
    busy.op2(ALU_SLT, R_COND, R_COUNTER, R_COUNTER + 1);
    busy.put(bra(R_COND, top_pc, busy.pc + 1));
    busy.exit_warp();

    for (int w = 0; w < 8; w++) begin
      if (w % 4 < 2) kernel.launch(w, 0, 8, code);
      else kernel.launch(w, 0, 8, busy);
    end
    return kernel.kernel;
  endfunction

  // Warps that exit before the barrier count as finished
  function automatic yws_kernel directed_barrier_exited(int num_banks);
    yws_directed kernel;
    yws_builder  waits;
    yws_builder  leaves;
    yws_builder  partial;
    pc_t         branch_pc;
    kernel = new("barrier_exited", num_banks);

    waits  = kernel.region();
    waits.work(3);
    waits.cond_pattern(R_COND, 32'h0000_0F0F);
    waits.cond_lane0(R_COND, 1);
    branch_pc = waits.branch(R_COND);
    waits.exit_warp();
    waits.patch(branch_pc, waits.pc, waits.pc);
    waits.barrier();
    waits.work(3);
    waits.barrier();
    waits.work(2);
    waits.exit_warp();

    leaves = kernel.region();
    leaves.work(2);
    leaves.store(R_LANE, R_WORK, 32'h80);
    leaves.exit_warp();

    // Some lanes leave, then all
    partial = kernel.region();
    partial.cond_below(R_COND, 12);
    branch_pc = partial.branch(R_COND);
    partial.exit_warp();
    partial.patch(branch_pc, partial.pc, partial.pc);
    partial.work(2);
    partial.exit_warp();

    kernel.launch(0, 0, 4, waits);
    kernel.launch(1, 0, 4, leaves);
    kernel.launch(2, 0, 4, waits);
    kernel.launch(3, 0, 4, partial);
    kernel.launch(4, 1, 3, waits);
    kernel.launch(5, 1, 3, leaves);
    kernel.launch(6, 1, 3, leaves);
    return kernel.kernel;
  endfunction

  // Each warp writes its shared row, waits, then reads the next warp's
  // row of its CTA. Slots 2 and 3 of CTA 0 are the last two launches.
  function automatic void exchange_rows(yws_builder code, int cta_warps, int first_warp);
    // Own row: shared word warp * 32 + lane
    code.mov(R_TEMP3, 5);
    code.op2(ALU_SHL, 30, R_WARP, R_TEMP3);
    code.op2(ALU_ADD, 30, 30, R_LANE);
    code.put(sfu(SFU_HASH, 31, R_LANE, R_WARP, R_ONE));
    code.put(ldst(LDST_STORE_SHARED, -1, 30, 31, '0));
    code.barrier();

    // Next warp's row
    code.addi(32, R_WARP, word_t'(1 - first_warp));
    code.mov(R_TEMP2, word_t'(cta_warps - 1));
    code.op2(ALU_AND, 32, 32, R_TEMP2);
    code.addi(32, 32, word_t'(first_warp));
    code.op2(ALU_SHL, 32, 32, R_TEMP3);
    code.op2(ALU_ADD, 32, 32, R_LANE);
    code.put(ldst(LDST_LOAD_SHARED, 33, 32, -1, '0));
    code.op2(ALU_XOR, 34, 33, 31);
    code.store(R_LANE, 34, 32'h90);
    code.exit_warp();
  endfunction

  function automatic yws_kernel directed_barrier_late_launch(int num_banks);
    yws_directed kernel;
    yws_builder  four;
    yws_builder  two;
    kernel = new("barrier_late_launch", num_banks);
    four   = kernel.region();
    four.work(2);
    exchange_rows(four, 4, 0);
    two = kernel.region();
    two.work(2);
    exchange_rows(two, 2, 4);
    kernel.launch(0, 0, 4, four);
    kernel.launch(1, 0, 4, four);
    kernel.launch(4, 1, 2, two);
    kernel.launch(5, 1, 2, two);
    kernel.launch(2, 0, 4, four);
    kernel.launch(3, 0, 4, four);
    return kernel.kernel;
  endfunction

  // Warp 0 faults before the barrier, warp 1 right after it, warp 2
  // arrives late and warp 3 early
  function automatic yws_kernel directed_barrier_fault(int num_banks);
    yws_directed kernel;
    yws_builder  early_fault;
    yws_builder  late_fault;
    yws_builder  slow;
    yws_builder  fast;
    kernel = new("barrier_fault", num_banks);

    early_fault = kernel.region();
    early_fault.work(2);
    early_fault.put(alu(ALU_ADD, R_WORK, R_WORK, 44, -1, '0));
    early_fault.barrier();
    early_fault.exit_warp();

    late_fault = kernel.region();
    late_fault.work(1);
    late_fault.barrier();
    late_fault.put(ctrl(6'd9));
    late_fault.exit_warp();

    slow = kernel.region();
    slow.work(60);
    slow.barrier();
    slow.work(2);
    slow.exit_warp();

    fast = kernel.region();
    fast.barrier();
    fast.work(2);
    fast.exit_warp();

    kernel.launch(0, 0, 4, early_fault);
    kernel.launch(1, 0, 4, late_fault);
    kernel.launch(2, 0, 4, slow);
    kernel.launch(3, 0, 4, fast);
    return kernel.kernel;
  endfunction

  // Warp 0 stores to shared words and exits, warp 1 waits and loads them
  function automatic yws_kernel directed_barrier_store_exit(int num_banks);
    yws_directed kernel;
    yws_builder  writer;
    yws_builder  reader;
    kernel = new("barrier_store_exit", num_banks);

    writer = kernel.region();
    writer.work(30);
    writer.addi(30, R_LANE, 32'h800);
    writer.put(sfu(SFU_HASH, 31, R_LANE, R_WARP, R_WORK));
    writer.put(ldst(LDST_STORE_SHARED, -1, 30, 31, '0));
    writer.exit_warp();

    reader = kernel.region();
    reader.barrier();
    reader.addi(30, R_LANE, 32'h800);
    reader.put(ldst(LDST_LOAD_SHARED, 32, 30, -1, '0));
    reader.store(R_LANE, 32, 32'hA0);
    reader.op2(ALU_ADD, 33, 32, R_LANE);
    reader.exit_warp();

    kernel.launch(0, 0, 2, writer);
    kernel.launch(1, 0, 2, reader);
    return kernel.kernel;
  endfunction

  // Private and shared store and load, for a reject-one-lane-at-a-time LDST
  function automatic yws_kernel directed_ldst_all_rejected(int num_banks);
    yws_directed kernel;
    yws_builder  code;
    kernel = new("ldst_all_rejected", num_banks);
    code   = kernel.region();
    code.store(R_WORK, R_WORK + 1, 32'h8);
    code.load(R_WORK + 2, R_WORK, 32'h8);
    code.op2(ALU_ADD, R_WORK + 3, R_WORK + 2, R_WORK + 1);
    code.mov(R_TEMP3, 5);
    code.op2(ALU_SHL, 30, R_WARP, R_TEMP3);
    code.op2(ALU_ADD, 30, 30, R_LANE);
    code.put(ldst(LDST_STORE_SHARED, -1, 30, R_WORK + 3, 32'h400));
    code.put(ldst(LDST_LOAD_SHARED, 31, 30, -1, 32'h400));
    code.op2(ALU_XOR, 32, 31, R_WORK + 2);
    code.exit_warp();
    kernel.launch(0, 0, 2, code);
    kernel.launch(1, 0, 2, code);
    return kernel.kernel;
  endfunction

  // Every register named by a warp sits in bank 0, so writes and reads of
  // all warps meet on one bank
  function automatic yws_kernel directed_wb_contention(int num_banks);
    yws_directed kernel;
    kernel = new("wb_contention", num_banks);
    for (int w = 0; w < 8; w++) begin
      yws_builder code;
      int         regs [$];
      code = kernel.region();
      for (int r = 0; r < REG_COUNT; r++) if ((r + w) % num_banks == 0) regs.push_back(r);
      code.sources = regs;
      code.targets.delete();
      foreach (regs[i]) if (regs[i] >= R_WORK) code.targets.push_back(regs[i]);
      for (int i = 0; i < 60; i++) begin
        if (i % 4 == 3) begin
          int last;
          last = code.targets[code.targets.size()-1];
          code.put(alu(ALU_ADD, code.targets[0], last, last, -1, '0));
        end else begin
          code.work(1);
        end
      end
      code.exit_warp();
      kernel.launch(w, 0, 8, code);
    end
    return kernel.kernel;
  endfunction

  // ==========================================================================
  // Issue pipeline kernels
  // ==========================================================================

  localparam int COLLECT_WARP = 5;
  localparam int COLLECT_GROUP = 8;
  localparam int COLLECT_SPACING = 4;
  localparam int COLLECT_GAP = 48;
  localparam int BACK_TO_BACK_LENGTH = 800;
  localparam int CHAIN_LENGTH = 160;
  localparam int CHAIN_REGS = 8;

  function automatic void nops(yws_builder code, int count);
    for (int i = 0; i < count; i++) code.put(ctrl(CTRL_NOP));
  endfunction

  // Register of warp on bank, at or above R_WORK
  function automatic int reg_on_bank(int warp, int bank, int num_banks);
    return R_WORK + ((bank - R_WORK - warp) % num_banks + num_banks) % num_banks;
  endfunction

  // Instructions that never wait on a register. Sources come from registers
  // the preamble wrote, every fourth one writes a register nobody reads, the
  // rest have no destination.
  function automatic void independent_run(yws_builder code, int count, int num_banks);
    for (int i = 0; i < count; i++) begin
      int a;
      int b;
      int dst;
      a   = R_WORK + (i % num_banks);
      b   = R_WORK + ((i + num_banks / 2) % num_banks);
      dst = i % 4 == 3 ? R_WORK + 16 + (i / 4) % 8 : -1;
      case (i % 3)
        0:       code.put(alu(ALU_ADD, dst, a, b, -1, '0));
        1:       code.put(alu(ALU_XOR, dst, a, R_LANE, -1, '0));
        default: code.put(alu(ALU_ADDI, dst, b, -1, -1, word_t'(i)));
      endcase
    end
  endfunction

  // One warp reads registers on distinct banks with no write in flight. The
  // warp writes its sources, waits behind a run of NOPs, then runs three
  // groups of destination-free instructions with one, two and three sources.
  // NOPs separate the instructions, so no two collections overlap.
  function automatic yws_kernel kernel_collect_min(int num_banks);
    yws_kernel  kernel;
    yws_builder code;
    kernel = new("collect_min");
    code   = new(kernel.prog, REGION_STRIDE);
    code.put(alu(ALU_LANEID, R_LANE, -1, -1, -1, '0));
    for (int r = R_WORK; r < R_WORK + num_banks; r++) begin
      code.addi(r, R_LANE, word_t'(r * 32'h0103_0507));
    end
    nops(code, COLLECT_GAP);
    for (int sources = 1; sources <= NUM_SRC; sources++) begin
      for (int i = 0; i < COLLECT_GROUP; i++) begin
        int regs[NUM_SRC];
        for (int s = 0; s < NUM_SRC; s++) begin
          regs[s] = reg_on_bank(COLLECT_WARP, (i + s) % num_banks, num_banks);
        end
        case (sources)
          1:       code.put(alu(ALU_ADDI, -1, regs[0], -1, -1, word_t'(i)));
          2:       code.put(alu(ALU_ADD, -1, regs[0], regs[1], -1, '0));
          default: code.put(alu(ALU_MAD, -1, regs[0], regs[1], regs[2], '0));
        endcase
        nops(code, COLLECT_SPACING);
      end
      nops(code, COLLECT_GAP);
    end
    code.exit_warp();
    kernel.launches.push_back(make_launch(
                              COLLECT_WARP, 0, 1, REGION_STRIDE, FULL_MASK, REG_COUNT, num_banks));
    return kernel;
  endfunction

  // ALU dispatches of the collect_min preamble
  function automatic int collect_preamble_length(int num_banks);
    return 1 + num_banks;
  endfunction

  // One warp, a long run of independent ALU instructions
  function automatic yws_kernel kernel_back_to_back(int warp, int num_banks);
    yws_directed kernel;
    yws_builder  code;
    kernel = new("issue_back_to_back", num_banks);
    code   = kernel.region();
    independent_run(code, BACK_TO_BACK_LENGTH, num_banks);
    code.store(R_WORK, R_WORK + 16, 32'h20);
    code.exit_warp();
    kernel.launch(warp, 0, 1, code);
    return kernel.kernel;
  endfunction

  // Every instruction reads the destination of the one before it
  function automatic yws_kernel kernel_dependent_chain(int num_warps, int num_banks);
    yws_directed kernel;
    yws_builder  code;
    int          previous;
    kernel   = new("issue_dependent_chain", num_banks);
    code     = kernel.region();
    previous = R_WORK;
    for (int i = 0; i < CHAIN_LENGTH; i++) begin
      int dst;
      int other;
      dst   = i % 5 == 4 ? previous : R_WORK + (i % CHAIN_REGS);
      other = R_WORK + CHAIN_REGS + code.rng.below(REG_COUNT - R_WORK - CHAIN_REGS);
      case (i % 9)
        0:       code.put(alu(ALU_ADD, dst, previous, other, -1, '0));
        1:       code.put(alu(ALU_MAD, dst, other, previous, R_LANE, '0));
        2:       code.put(sfu(SFU_ROT, dst, previous, R_WARP, -1));
        3:       code.put(alu(ALU_XOR, dst, R_LANE, previous, -1, '0));
        4:       code.put(alu(ALU_ADDI, dst, previous, -1, -1, word_t'(i * 7 + 1)));
        5:       code.load(dst, previous, word_t'(i));
        6:       code.put(sfu(SFU_HASH, dst, other, other, previous));
        7:       code.put(alu(ALU_SHL, dst, previous, R_ONE, -1, '0));
        default: code.put(alu(ALU_SUB, dst, previous, R_LANE, -1, '0));
      endcase
      if (i % 13 == 12) code.store(R_LANE, dst, word_t'(i));
      previous = dst;
    end
    code.store(R_LANE, previous, 32'h40);
    code.exit_warp();
    for (int w = 0; w < num_warps; w++) kernel.launch(w, 0, num_warps, code);
    return kernel.kernel;
  endfunction

  // Uniform and divergent branches back to back, in a loop
  function automatic yws_kernel kernel_redirect_in_select(int num_sched, int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         top;
    pc_t         at;
    pc_t         jump_pc;
    pc_t         taken_pc;
    pc_t         none_pc;
    pc_t         split_pc;
    pc_t         over_pc;
    pc_t         empty_pc;
    pc_t         back_pc;
    pc_t         nested_pc;
    kernel = new("redirect_in_select", num_banks);
    code   = kernel.region();
    code.cond_pattern(R_COND, 32'h5A3C_F00F);
    code.cond_pattern(R_COND + 1, 32'hFF00_0FF0);
    code.mov(R_COUNTER, 0);
    code.mov(R_TEMP3, 10);
    top = code.pc;

    // Jump, then a uniform taken and a uniform not-taken branch
    jump_pc = code.emit(bra(-1, '0, '0));
    code.mov(R_WORK, 32'hDEAD_0001);
    code.patch(jump_pc, code.pc, '0);
    taken_pc = code.branch(R_ONE);
    code.mov(R_WORK, 32'hDEAD_0002);
    code.patch(taken_pc, code.pc, code.pc);
    none_pc  = code.branch(R_ZERO);

    // Divergent if and else with one instruction per arm
    split_pc = code.branch(R_COND);
    code.op2(ALU_ADD, R_WORK + 1, R_WORK + 1, R_LANE);
    over_pc = code.emit(bra(-1, '0, '0));
    at      = code.pc;
    code.op2(ALU_XOR, R_WORK + 2, R_WORK + 2, R_COUNTER);
    code.patch(split_pc, at, code.pc);
    code.patch(over_pc, code.pc, '0);
    code.patch(none_pc, code.pc, code.pc);

    // Divergent branch straight into another, the taken arm empty
    empty_pc  = code.branch(R_COND + 1);
    nested_pc = code.branch(R_COND);
    code.op2(ALU_ADD, R_WORK + 3, R_WORK + 3, R_ONE);
    code.patch(nested_pc, code.pc, code.pc);
    code.patch(empty_pc, code.pc, code.pc);

    // Uniform loop back
    code.addi(R_COUNTER, R_COUNTER, 1);
    code.op2(ALU_SLT, R_TEMP2, R_COUNTER, R_TEMP3);
    back_pc = code.branch(R_TEMP2);
    code.patch(back_pc, top, code.pc);
    code.store(R_LANE, R_WORK + 1, 32'h30);
    code.store(R_LANE, R_WORK + 2, 32'h31);
    code.store(R_LANE, R_WORK + 3, 32'h32);
    code.exit_warp();
    for (int w = 0; w < 2 * num_sched; w++) begin
      kernel.launch(w, 0, 2 * num_sched, code, w == 1 ? mask_t'(32'h0F0F_FFF0) : FULL_MASK);
    end
    return kernel.kernel;
  endfunction

  // Busy warps while two short warps retire and are relaunched in their
  // slots, each time in a CTA of its own
  function automatic yws_kernel kernel_launch_in_select(int num_banks, int busy_warps,
                                                        int relaunches);
    yws_directed kernel;
    yws_builder  busy;
    yws_builder  brief;
    kernel = new("launch_in_select", num_banks);
    busy   = kernel.region();
    independent_run(busy, 300, num_banks);
    busy.work(40);
    busy.exit_warp();
    brief = kernel.region(24);
    brief.sources.delete();
    brief.targets.delete();
    for (int r = R_WORK; r < 24; r++) begin
      brief.sources.push_back(r);
      brief.targets.push_back(r);
    end
    brief.work(4);
    brief.store(R_LANE, R_WORK, 32'h50);
    brief.exit_warp();
    for (int w = 0; w < busy_warps; w++) kernel.launch(w, 0, busy_warps, busy);
    for (int i = 0; i < relaunches; i++) begin
      kernel.launch(busy_warps + i % 2, 1 + i % 14, 1, brief, FULL_MASK, 24);
    end
    return kernel.kernel;
  endfunction

  // Faults right behind runs of independent instructions
  function automatic yws_kernel kernel_fault_while_selected(int num_sched, int num_banks);
    yws_directed kernel;
    yws_builder  code;
    pc_t         jump_pc;
    uop_t        uop;
    kernel = new("fault_while_selected", num_banks);

    // Range fault on a source
    code   = kernel.region();
    independent_run(code, 24, num_banks);
    code.put(alu(ALU_ADD, R_WORK, R_WORK + 1, 45, -1, '0));
    independent_run(code, 4, num_banks);
    code.exit_warp();
    for (int s = 0; s < num_sched; s++) kernel.launch(s, 0, 6 * num_sched, code);

    // Undefined opcode
    code = kernel.region();
    independent_run(code, 24, num_banks);
    code.put(ctrl(6'd9));
    independent_run(code, 4, num_banks);
    code.exit_warp();
    for (int s = 0; s < num_sched; s++) kernel.launch(num_sched + s, 0, 6 * num_sched, code);

    // Range fault on the destination, writes still pending
    code = kernel.region();
    independent_run(code, 20, num_banks);
    code.put(sfu(SFU_HASH, R_WORK + 12, R_WORK, R_WORK + 1, R_LANE));
    code.put(alu(ALU_ADD, R_WORK + 13, R_WORK, R_WORK + 2, -1, '0));
    code.put(alu(ALU_MOV, 41, -1, -1, -1, 32'h1234));
    code.exit_warp();
    for (int s = 0; s < num_sched; s++) kernel.launch(2 * num_sched + s, 0, 6 * num_sched, code);

    // Undefined opcode at a jump target
    code = kernel.region();
    independent_run(code, 16, num_banks);
    jump_pc = code.emit(bra(-1, '0, '0));
    code.mov(R_WORK, 32'hDEAD_0003);
    code.patch(jump_pc, code.pc, '0);
    code.put(ctrl(6'd40));
    code.exit_warp();
    for (int s = 0; s < num_sched; s++) kernel.launch(3 * num_sched + s, 0, 6 * num_sched, code);

    // Source 2 of a MAD beyond a register count of 20
    code = kernel.region(20);
    for (int i = 0; i < 24; i++) begin
      code.put(alu(ALU_ADD, i % 4 == 3 ? R_WORK + 1 + i % 3 : -1, R_WORK, R_LANE, -1, '0));
    end
    uop = alu(ALU_MAD, R_WORK, R_WORK, R_WORK + 1, 20, '0);
    code.put(uop);
    code.exit_warp();
    for (int s = 0; s < num_sched; s++) begin
      kernel.launch(4 * num_sched + s, 0, 6 * num_sched, code, FULL_MASK, 20);
    end

    // Healthy warps alongside
    code = kernel.region();
    independent_run(code, 60, num_banks);
    code.store(R_LANE, R_WORK + 16, 32'h60);
    code.exit_warp();
    for (int s = 0; s < num_sched; s++) kernel.launch(5 * num_sched + s, 0, 6 * num_sched, code);
    return kernel.kernel;
  endfunction

  // Many warps of independent instructions, enough to issue on every cycle
  function automatic yws_kernel kernel_reset_in_issue(int num_warps, int num_banks);
    yws_directed kernel;
    yws_builder  code;
    kernel = new("reset_in_issue", num_banks);
    code   = kernel.region();
    independent_run(code, 400, num_banks);
    code.work(20);
    code.exit_warp();
    for (int w = 0; w < num_warps; w++) kernel.launch(w, w / CTA_SIZE, CTA_SIZE, code);
    return kernel.kernel;
  endfunction

  // A brief warp that finishes early, busy warps of random work with
  // loads and stores, then the brief warp again into its own slot, so the
  // last launch waits for the first one's retire
  function automatic yws_kernel kernel_reset_busy(int busy_warps, int length, int num_banks);
    yws_directed kernel;
    yws_builder  busy;
    yws_builder  brief;
    kernel = new("reset_busy", num_banks);
    brief  = kernel.region();
    brief.store(R_LANE, R_WORK, 32'h70);
    brief.exit_warp();
    busy = kernel.region();
    busy.work(length);
    busy.exit_warp();
    kernel.launch(NUM_WARPS - 1, busy_warps / CTA_SIZE, 1, brief);
    for (int w = 0; w < busy_warps; w++) kernel.launch(w, w / CTA_SIZE, CTA_SIZE, busy);
    kernel.launch(NUM_WARPS - 1, busy_warps / CTA_SIZE + 1, 1, brief);
    return kernel.kernel;
  endfunction

  // Random work on many warps, the warps of short_port (none when -1)
  // running short_length instructions and the others length
  function automatic yws_kernel kernel_unit_pressure(string name, int num_warps, int num_sched,
                                                     int short_port, int length, int short_length,
                                                     int num_banks);
    yws_directed kernel;
    yws_builder  long_code;
    yws_builder  short_code;
    kernel     = new(name, num_banks);
    long_code  = kernel.region();
    short_code = kernel.region();
    long_code.work(length);
    long_code.exit_warp();
    short_code.work(short_length);
    short_code.exit_warp();
    for (int w = 0; w < num_warps; w++) begin
      kernel.launch(w, w / CTA_SIZE, CTA_SIZE,
                    w % num_sched == short_port ? short_code : long_code);
    end
    return kernel.kernel;
  endfunction

  function automatic void directed_names(ref string names[$]);
    names = '{
        "div_ifelse",
        "div_nested16",
        "div_overflow",
        "div_overflow_path",
        "div_loop32",
        "div_continue_break",
        "exit_both_arms",
        "exit_if_then_work",
        "exit_depth3",
        "fault_after_exit",
        "fault_range",
        "fault_badop",
        "fault_at_rpc",
        "dowhile_end_of_if",
        "arm_ends_before_rpc",
        "barrier_exited",
        "barrier_late_launch",
        "barrier_fault",
        "barrier_store_exit",
        "ldst_all_rejected",
        "wb_contention"
    };
  endfunction

  function automatic yws_kernel kernel_directed(string name, int num_banks);
    case (name)
      "div_ifelse":          return directed_div_ifelse(num_banks);
      "div_nested16":        return directed_nest(name, num_banks, 0);
      "div_overflow":        return directed_nest(name, num_banks, 1);
      "div_overflow_path":   return directed_nest(name, num_banks, 2);
      "div_loop32":          return directed_div_loop32(num_banks);
      "div_continue_break":  return directed_div_continue_break(num_banks);
      "exit_both_arms":      return directed_exit_both_arms(num_banks);
      "exit_if_then_work":   return directed_exit_if_then_work(num_banks);
      "exit_depth3":         return directed_exit_depth3(num_banks);
      "fault_after_exit":    return directed_fault_after_exit(num_banks);
      "fault_range":         return directed_fault_range(num_banks);
      "fault_badop":         return directed_fault_badop(num_banks);
      "fault_at_rpc":        return directed_fault_at_rpc(num_banks);
      "dowhile_end_of_if":   return directed_dowhile_end_of_if(num_banks);
      "arm_ends_before_rpc": return directed_arm_ends_before_rpc(num_banks);
      "barrier_exited":      return directed_barrier_exited(num_banks);
      "barrier_late_launch": return directed_barrier_late_launch(num_banks);
      "barrier_fault":       return directed_barrier_fault(num_banks);
      "barrier_store_exit":  return directed_barrier_store_exit(num_banks);
      "ldst_all_rejected":   return directed_ldst_all_rejected(num_banks);
      "wb_contention":       return directed_wb_contention(num_banks);
      default:               return null;
    endcase
  endfunction

endpackage
