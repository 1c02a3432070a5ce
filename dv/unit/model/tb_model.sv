// ============================================================================
// tb_model.sv : reference model self-test and kernel checks
// ============================================================================

module tb_model;
  import yws_pkg::*;
  import yws_isa_pkg::*;
  import yws_model_pkg::*;
  import yws_prog_pkg::*;

  localparam mask_t FULL = '1;
  localparam int RUN_STEPS = 5_000_000;
  localparam int IDLE_LIMIT = 20_000;

  class pending_ldst;
    int    warp;
    mask_t mask;
  endclass

  class pending_wb;
    int warp;
    int tag;
  endclass

  class model_selftest;
    int failures;
    int checks;

    function void check(bit condition, string text);
      checks++;
      if (!condition) begin
        failures++;
        $display("FAIL: %s", text);
      end
    endfunction

    // ==========================================================================
    // Scripted runs
    // ==========================================================================

    // The script names each dispatch as it would come out of an ideal
    // block. Operands and results are kept here, apart from the model.
    yws_program program_image;
    yws_model   model;
    word_t      mirror                   [NUM_WARPS] [NUM_REGS][NUM_LANES];
    word_t      memory[longint unsigned];
    int         tag_next                 [NUM_WARPS];

    function void start(bit quiet);
      model = new(program_image, 1);
      if (quiet) model.message_limit = $test$plusargs("show_bugs") ? 3 : 0;
      memory.delete();
      foreach (tag_next[w]) tag_next[w] = 0;
    endfunction

    function void launch_warp(int warp, int cta, int cta_warps, pc_t pc, mask_t mask);
      launch_t launch;
      launch           = '0;
      launch.warp      = warp_t'(warp);
      launch.cta       = cta_t'(cta);
      launch.cta_warps = warp_t'(cta_warps);
      launch.pc        = pc;
      launch.mask      = mask;
      launch.reg_base  = row_t'(10 * warp);
      launch.reg_count = reg_count_t'(40);
      model.launch(launch);
    endfunction

    function dispatch_t payload(int warp, pc_t pc, mask_t mask, int tag);
      dispatch_t item;
      item      = '0;
      item.warp = warp_t'(warp);
      item.tag  = tag_t'(tag);
      item.pc   = pc;
      item.uop  = program_image.fetch(pc);
      item.mask = mask;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!item.uop.src_valid[s]) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          item.operand[s][lane] = mirror[warp][item.uop.src[s]][lane];
        end
      end
      return item;
    endfunction

    function int pipe_of(uop_t uop);
      return uop.unit == UNIT_SFU ? 1 : uop.unit == UNIT_LDST ? 2 : 0;
    endfunction

    function void writeback(int warp, int tag, reg_t dst, int pipe, mask_t mask);
      wb_t wb;
      wb      = '0;
      wb.warp = warp_t'(warp);
      wb.tag  = tag_t'(tag);
      wb.dst  = dst;
      wb.mask = mask;
      for (int lane = 0; lane < NUM_LANES; lane++) wb.data[lane] = mirror[warp][dst][lane];
      model.writeback(warp % model.sched_count, pipe, wb);
    endfunction

    // ALU or SFU instruction, written back at once unless held
    function int run(int warp, pc_t pc, mask_t mask, bit hold = 0);
      dispatch_t item;
      int        tag;
      word_t     a;
      word_t     b;
      word_t     c;
      tag = tag_next[warp];
      tag_next[warp] = (tag + 1) % PWT_ENTRIES;
      item = payload(warp, pc, mask, tag);
      model.dispatch(warp % model.sched_count, pipe_of(item.uop), item);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!mask[lane] || !item.uop.dst_valid) continue;
        a = item.operand[0][lane];
        b = item.operand[1][lane];
        c = item.operand[2][lane];
        mirror[warp][item.uop.dst][lane] = item.uop.unit == UNIT_SFU ?
            sfu_eval(item.uop.opcode, a, b, c) :
            alu_eval(item.uop.opcode, a, b, c, item.uop.imm, lane, warp);
      end
      if (item.uop.dst_valid && !hold) writeback(warp, tag, item.uop.dst, pipe_of(item.uop), mask);
      return tag;
    endfunction

    function void run_range(int warp, pc_t first, pc_t last, mask_t mask);
      for (pc_t pc = first; pc <= last; pc++) void'(run(warp, pc, mask));
    endfunction

    // LDST request, and an accept that applies lanes as the LDST model does
    function void request(int warp, pc_t pc, mask_t mask, int tag);
      model.dispatch(warp % model.sched_count, 2, payload(warp, pc, mask, tag));
    endfunction

    function void accept(int warp, pc_t pc, mask_t mask, mask_t reject, bit wb = 1);
      uop_t            uop;
      longint unsigned address;
      uop = program_image.fetch(pc);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!mask[lane] || reject[lane]) continue;
        address = ldst_address(uop.opcode, mirror[warp][uop.src[0]][lane], uop.imm, lane, warp);
        if (ldst_is_store(uop.opcode)) begin
          memory[address] = mirror[warp][uop.src[1]][lane];
        end else begin
          mirror[warp][uop.dst][lane] = memory.exists(address) ? memory[address] :
              mem_initial(address);
        end
      end
      model.ldst_accept(warp % model.sched_count, reject);
    endfunction

    function void retire(int warp, int cta, status_e status, pc_t pc);
      retire_t record;
      record.warp   = warp_t'(warp);
      record.cta    = cta_t'(cta);
      record.status = status;
      record.pc     = pc;
      model.retire(record);
    endfunction

    function void put(pc_t pc, uop_t uop);
      program_image.put(pc, uop);
    endfunction

    // ==========================================================================
    // Hand-worked kernels
    // ==========================================================================

    // If/else: lanes 0-15 take the branch to 107 and run first
    function void kernel_ifelse();
      put(32'h100, alu(ALU_LANEID, 0, -1, -1, -1, '0));
      put(32'h101, alu(ALU_MOV, 1, -1, -1, -1, 16));
      put(32'h102, alu(ALU_SLT, 2, 0, 1, -1, '0));
      put(32'h103, bra(2, 32'h107, 32'h109));
      put(32'h104, alu(ALU_ADDI, 3, 0, -1, -1, 100));
      put(32'h105, bra(-1, 32'h109, '0));
      put(32'h107, alu(ALU_ADDI, 3, 0, -1, -1, 200));
      put(32'h108, alu(ALU_ADDI, 4, 3, -1, -1, 1));
      put(32'h109, alu(ALU_ADD, 5, 3, 0, -1, '0));
      put(32'h10A, ctrl(CTRL_EXIT));
    endfunction

    // bug: 0 ideal, 1 then arm first, 2 no merge at 109, 3 wrong operand
    function void script_ifelse(int bug);
      launch_warp(0, 0, 1, 32'h100, FULL);
      run_range(0, 32'h100, 32'h102, FULL);
      if (bug == 1) begin
        void'(run(0, 32'h104, 32'hFFFF_0000));
        run_range(0, 32'h107, 32'h108, 32'h0000_FFFF);
      end else begin
        run_range(0, 32'h107, 32'h108, 32'h0000_FFFF);
        void'(run(0, 32'h104, 32'hFFFF_0000));
      end
      if (bug == 3) mirror[0][3][17] = mirror[0][3][17] ^ 32'h10;
      void'(run(0, 32'h109, bug == 2 ? 32'h0000_FFFF : FULL));
      retire(0, 0, STATUS_EXIT, 32'h10A);
    endfunction

    // Lane l of lanes 0-3 runs the body max(1, l) times
    function void kernel_loop();
      put(32'h200, alu(ALU_LANEID, 0, -1, -1, -1, '0));
      put(32'h201, alu(ALU_MOV, 1, -1, -1, -1, 0));
      put(32'h202, alu(ALU_ADDI, 1, 1, -1, -1, 1));
      put(32'h203, alu(ALU_SLT, 2, 1, 0, -1, '0));
      put(32'h204, bra(2, 32'h202, 32'h205));
      put(32'h205, alu(ALU_ADD, 3, 1, 0, -1, '0));
      put(32'h206, ctrl(CTRL_EXIT));
    endfunction

    // bug: 0 ideal, 1 lane 3 leaves a pass early, 2 extra pass for lane 2
    function void script_loop(int bug);
      launch_warp(0, 0, 1, 32'h200, 32'hF);
      run_range(0, 32'h200, 32'h203, 32'hF);
      run_range(0, 32'h202, 32'h203, 32'hC);
      if (bug == 2) run_range(0, 32'h202, 32'h203, 32'hC);
      else if (bug != 1) run_range(0, 32'h202, 32'h203, 32'h8);
      void'(run(0, 32'h205, 32'hF));
      retire(0, 0, STATUS_EXIT, 32'h206);
    endfunction

    // Lanes 8-31 exit in the arm that runs second
    function void kernel_exit();
      put(32'h300, alu(ALU_LANEID, 0, -1, -1, -1, '0));
      put(32'h301, alu(ALU_MOV, 1, -1, -1, -1, 8));
      put(32'h302, alu(ALU_SLT, 2, 0, 1, -1, '0));
      put(32'h303, bra(2, 32'h306, 32'h308));
      put(32'h304, alu(ALU_ADDI, 3, 0, -1, -1, 1));
      put(32'h305, ctrl(CTRL_EXIT));
      put(32'h306, alu(ALU_ADDI, 3, 0, -1, -1, 2));
      put(32'h307, ctrl(CTRL_NOP));
      put(32'h308, alu(ALU_ADD, 4, 3, 0, -1, '0));
      put(32'h309, ctrl(CTRL_EXIT));
    endfunction

    // bug: 0 ideal, 1 exited lanes run 308, 2 retire at the first EXIT,
    // 3 instruction after EXIT under the exited lanes
    function void script_exit(int bug);
      launch_warp(0, 0, 1, 32'h300, FULL);
      run_range(0, 32'h300, 32'h302, FULL);
      void'(run(0, 32'h306, 32'h0000_00FF));
      void'(run(0, 32'h304, 32'hFFFF_FF00));
      if (bug == 3) void'(run(0, 32'h306, 32'hFFFF_FF00));
      void'(run(0, 32'h308, bug == 1 ? FULL : 32'h0000_00FF));
      retire(0, 0, STATUS_EXIT, bug == 2 ? 32'h305 : 32'h309);
    endfunction

    // Store then load of private words
    function void kernel_ldst();
      put(32'h400, alu(ALU_LANEID, 0, -1, -1, -1, '0));
      put(32'h401, alu(ALU_MOV, 1, -1, -1, -1, 32'hABCD_0000));
      put(32'h402, alu(ALU_ADD, 2, 1, 0, -1, '0));
      put(32'h403, ldst(LDST_STORE, -1, 0, 2, 32'h10));
      put(32'h404, ldst(LDST_LOAD, 3, 0, -1, 32'h10));
      put(32'h405, alu(ALU_ADD, 4, 3, 0, -1, '0));
      put(32'h406, ctrl(CTRL_EXIT));
    endfunction

    // bug: 0 ideal, 1 younger load before the store replay, 2 replay with
    // the full mask, 3 load lane written back twice, 4 retire before the
    // last load lanes, 5 load lane written back before its accept, 6 replay
    // with another tag
    function void script_ldst(int bug);
      launch_warp(0, 0, 1, 32'h400, FULL);
      run_range(0, 32'h400, 32'h402, FULL);
      request(0, 32'h403, FULL, 0);
      accept(0, 32'h403, FULL, 32'h0000_FF00);
      if (bug == 1) request(0, 32'h404, FULL, 1);
      request(0, 32'h403, bug == 2 ? FULL : 32'h0000_FF00, bug == 6 ? 2 : 0);
      accept(0, 32'h403, 32'h0000_FF00, '0);
      request(0, 32'h404, FULL, 1);
      if (bug == 5) writeback(0, 1, 3, 2, 32'h0000_0001);
      accept(0, 32'h404, FULL, 32'hF000_0000);
      writeback(0, 1, 3, 2, 32'h0000_FFFF);
      writeback(0, 1, 3, 2, 32'h0FFF_0000);
      if (bug == 3) writeback(0, 1, 3, 2, 32'h0000_0100);
      request(0, 32'h404, 32'hF000_0000, 1);
      accept(0, 32'h404, 32'hF000_0000, '0);
      if (bug == 4) begin
        retire(0, 0, STATUS_EXIT, 32'h406);
        return;
      end
      writeback(0, 1, 3, 2, 32'hF000_0000);
      void'(run(0, 32'h405, FULL));
      retire(0, 0, STATUS_EXIT, 32'h406);
    endfunction

    // Warp 0: BAR then work; warp 1: work then BAR; warp 2: bad opcode
    function void kernel_barrier();
      put(32'h500, alu(ALU_LANEID, 0, -1, -1, -1, '0));
      put(32'h501, ctrl(CTRL_BAR));
      put(32'h502, alu(ALU_ADDI, 1, 0, -1, -1, 5));
      put(32'h503, ctrl(CTRL_EXIT));
      put(32'h600, alu(ALU_LANEID, 0, -1, -1, -1, '0));
      put(32'h601, alu(ALU_ADDI, 1, 0, -1, -1, 6));
      put(32'h602, ctrl(CTRL_BAR));
      put(32'h603, ctrl(CTRL_EXIT));
      put(32'h700, alu(ALU_LANEID, 0, -1, -1, -1, '0));
      put(32'h701, ctrl(6'd7));
    endfunction

    // bug: 0 ideal, 1 release before warp 1 arrives, 2 release before
    // warp 2 launches, 3 wrong fault status, 4 dispatch after the fault
    function void script_barrier(int bug);
      launch_warp(0, 0, 3, 32'h500, FULL);
      launch_warp(1, 0, 3, 32'h600, FULL);
      if (bug != 2) launch_warp(2, 0, 3, 32'h700, FULL);
      void'(run(0, 32'h500, FULL));
      void'(run(1, 32'h600, FULL));
      if (bug == 1) void'(run(0, 32'h502, FULL));
      void'(run(1, 32'h601, FULL));
      if (bug != 2) begin
        void'(run(2, 32'h700, FULL));
        if (bug == 4) void'(run(2, 32'h701, FULL));
        retire(2, 0, bug == 3 ? STATUS_REG_RANGE : STATUS_BAD_OPCODE, 32'h701);
      end
      if (bug != 1) void'(run(0, 32'h502, FULL));
      retire(0, 0, STATUS_EXIT, 32'h503);
      retire(1, 0, STATUS_EXIT, 32'h603);
    endfunction

    // Writeback checks on one instruction
    // bug: 0 ideal, 1 wrong data, 2 wrong dst, 3 lane written twice,
    // 4 retire with the writeback outstanding
    function void script_writeback(int bug);
      int tag;
      launch_warp(0, 0, 1, 32'h100, FULL);
      run_range(0, 32'h100, 32'h101, FULL);
      tag = run(0, 32'h102, FULL, 1);
      case (bug)
        1: mirror[0][2][3] = mirror[0][2][3] + 1;
        default: ;
      endcase
      if (bug == 4) begin
        retire(0, 0, STATUS_EXIT, 32'h10A);
        return;
      end
      writeback(0, tag, bug == 2 ? 7 : 2, 0, 32'h0000_FFFF);
      writeback(0, tag, 2, 0, 32'hFFFF_0000);
      if (bug == 3) writeback(0, tag, 2, 0, 32'h0000_0001);
      run_range(0, 32'h107, 32'h108, 32'h0000_FFFF);
      void'(run(0, 32'h104, 32'hFFFF_0000));
      void'(run(0, 32'h109, FULL));
      retire(0, 0, STATUS_EXIT, 32'h10A);
    endfunction

    // A store accepted in part when reset comes keeps only its accepted lanes
    function void reset_rollback();
      longint unsigned kept;
      longint unsigned dropped;
      start(0);
      launch_warp(0, 0, 1, 32'h400, FULL);
      run_range(0, 32'h400, 32'h402, FULL);
      request(0, 32'h403, FULL, 0);
      accept(0, 32'h403, FULL, 32'hFFFF_0000);
      request(0, 32'h403, 32'hFFFF_0000, 0);
      model.reset();
      kept    = ldst_address(LDST_STORE, 32'd3, 32'h10, 3, 0);
      dropped = ldst_address(LDST_STORE, 32'd20, 32'h10, 20, 0);
      check(model.idle(), "idle after reset");
      check(model.mem_read(kept) == mirror[0][2][3], "accepted store lane kept over reset");
      check(model.mem_read(dropped) == mem_initial(dropped), "unaccepted store lane rolled back");
      model.final_check();
      check(model.errors == 0, "no errors across reset");
    endfunction

    function void scripted(string name, int bug);
      string label;
      label = $sformatf("%s bug %0d", name, bug);
      start(bug != 0);
      case (name)
        "ifelse":    script_ifelse(bug);
        "loop":      script_loop(bug);
        "exit":      script_exit(bug);
        "ldst":      script_ldst(bug);
        "barrier":   script_barrier(bug);
        "writeback": script_writeback(bug);
        default:     check(0, {"unknown script ", name});
      endcase
      model.final_check();
      if (bug == 0) begin
        check(model.errors == 0 && model.program_errors == 0 && model.idle(), $sformatf(
              "%s: ideal run gave %0d errors, %0d program errors",
              label,
              model.errors,
              model.program_errors
              ));
      end else begin
        check(model.errors > 0, $sformatf("%s: model accepted a wrong sequence", label));
      end
    endfunction

    // ==========================================================================
    // Kernel runs driven by the model's own predictions
    // ==========================================================================

    // Checks that each kernel ends, needs no register it never wrote, and
    // retires with the intended statuses. Accepts, rejects, writeback
    // grouping and launches are spread at random.
    int      max_depth;
    retire_t retired_records[$];

    function bit run_kernel(yws_kernel kernel, int num_sched, int unsigned seed, int reject_pct);
      yws_rng      rng;
      yws_model    runner;
      pending_ldst accepts    [2] [$];
      pending_wb   writes     [$];
      int          launched;
      int          idle_steps;
      dispatch_t   item;
      retire_t     record;
      wb_t         wb;
      int          pipe;

      rng       = new(seed);
      runner    = new(kernel.prog, num_sched);
      launched  = 0;
      max_depth = 0;
      retired_records.delete();
      idle_steps = 0;

      for (int step = 0; step < RUN_STEPS; step++) begin
        int roll;
        bit moved;
        moved = 0;
        roll  = rng.below(100);

        if (launched < kernel.launches.size() && (roll < 3 || step > launched * 400)) begin
          runner.launch(kernel.launches[launched]);
          launched++;
          moved = 1;
        end else if (roll < 60) begin
          int slot;
          int code;
          slot = int'(kernel.launches[rng.below(launched>0?launched : 1)].warp);
          code = runner.predict(slot, item, pipe, record);
          if (runner.warps[slot] != null && runner.warps[slot].depth > max_depth) begin
            max_depth = runner.warps[slot].depth;
          end
          if (code == PREDICT_DISPATCH) begin
            pending_ldst entry;
            pending_wb   write;
            runner.dispatch(slot % num_sched, pipe, item);
            if (pipe == 2) begin
              entry      = new();
              entry.warp = slot;
              entry.mask = item.mask;
              accepts[slot%num_sched].push_back(entry);
            end
            if (item.uop.dst_valid) begin
              write      = new();
              write.warp = slot;
              write.tag  = int'(item.tag);
              writes.push_back(write);
            end
            moved = 1;
          end else if (code == PREDICT_RETIRE) begin
            runner.retire(record);
            retired_records.push_back(record);
            moved = 1;
          end
        end else if (roll < 80) begin
          int port;
          port = rng.below(num_sched);
          if (accepts[port].size() > 0) begin
            mask_t reject;
            reject = rng.percent(reject_pct) ? accepts[port][0].mask & rng.next() : '0;
            if (reject_pct >= 100) begin
              // One lane accepted per response
              reject = accepts[port][0].mask & (accepts[port][0].mask - 1);
            end
            runner.ldst_accept(port, reject);
            void'(accepts[port].pop_front());
            moved = 1;
          end
        end else if (writes.size() > 0) begin
          int index;
          index = rng.below(writes.size());
          if (runner.expected_writeback(writes[index].warp, writes[index].tag, wb, pipe)) begin
            if (pipe == 2 && rng.percent(50))
              wb.mask = wb.mask & (rng.next() | (wb.mask & -wb.mask));
            runner.writeback(writes[index].warp % num_sched, pipe, wb);
            moved = 1;
          end
          if (runner.warps[writes[index].warp] == null ||
              !runner.warps[writes[index].warp].expect_valid[writes[index].tag]) begin
            writes.delete(index);
          end
        end

        idle_steps = moved ? 0 : idle_steps + 1;
        if (launched == kernel.launches.size() && runner.idle()) break;
        if (idle_steps > IDLE_LIMIT) begin
          $display("FAIL: %s made no progress", kernel.name);
          failures++;
          break;
        end
      end

      runner.final_check();
      check(runner.errors == 0 && runner.program_errors == 0, $sformatf(
            "%s: %0d errors, %0d program errors", kernel.name, runner.errors, runner.program_errors
            ));
      check(retired_records.size() == kernel.launches.size(), $sformatf(
            "%s: %0d of %0d warps retired",
            kernel.name,
            retired_records.size(),
            kernel.launches.size()
            ));
      $display("kernel %-20s sched %0d: %6d dispatches, %2d warps, max depth %0d", kernel.name,
               num_sched, runner.dispatched, runner.retired, max_depth);
      return runner.errors == 0;
    endfunction

    function status_e status_of(int index);
      return retired_records[index].status;
    endfunction

    // Status of each launched warp, in launch order
    function void check_statuses(yws_kernel kernel, status_e expected[$]);
      foreach (kernel.launches[i]) begin
        status_e seen;
        bit      found;
        found = 0;
        seen  = STATUS_EXIT;
        foreach (retired_records[r]) begin
          if (retired_records[r].warp == kernel.launches[i].warp) begin
            seen  = retired_records[r].status;
            found = 1;
          end
        end
        check(found && seen == expected[i<expected.size()?i : expected.size()-1], $sformatf(
              "%s: warp %0d retired %s", kernel.name, kernel.launches[i].warp, seen.name()));
      end
    endfunction

    function void directed_runs(int num_sched, int num_banks);
      string     names   [$];
      yws_kernel kernel;
      status_e   expected[$];
      directed_names(names);
      check(names.size() == 21, "directed name count");
      foreach (names[n]) begin
        kernel = kernel_directed(names[n], num_banks);
        check(kernel != null, {"no kernel for ", names[n]});
        if (kernel == null) continue;
        void'(run_kernel(
            kernel, num_sched, 32'(n + 1), names[n] == "ldst_all_rejected" ? 100 : 20
        ));
        case (names[n])
          "div_overflow": expected = '{STATUS_STACK_OVERFLOW};
          "div_overflow_path": expected = '{STATUS_STACK_OVERFLOW};
          "fault_range": expected = '{STATUS_REG_RANGE};
          "fault_badop": expected = '{STATUS_BAD_OPCODE};
          "fault_at_rpc": expected = '{STATUS_REG_RANGE, STATUS_BAD_OPCODE};
          "barrier_fault":
          expected = '{STATUS_REG_RANGE, STATUS_BAD_OPCODE, STATUS_EXIT, STATUS_EXIT};
          default: expected = '{STATUS_EXIT};
        endcase
        check_statuses(kernel, expected);
        if (names[n] == "div_nested16") check(max_depth == 16, "div_nested16 reaches depth 16");
        if (names[n] == "div_continue_break") check(max_depth <= 2, "div_continue_break merges");
      end
      check(kernel_directed("no_such_kernel", num_banks) == null, "unknown name gives null");
    endfunction

    // Instruction mix of a kernel image
    function void image_stats(yws_kernel kernel, bit perf);
      int unit_count[4];
      int ctrl_ops  [4];
      int loads;
      int stores;
      int sources;
      int branches;
      int total;
      unit_count    = '{0, 0, 0, 0};
      ctrl_ops = '{0, 0, 0, 0};
      loads    = 0;
      stores   = 0;
      sources  = 0;
      branches = 0;
      foreach (kernel.prog.image[pc]) begin
        uop_t uop;
        uop = kernel.prog.image[pc];
        // The preamble is the first 40 instructions of each region
        if (perf && pc[15:0] < 16'(REG_COUNT)) continue;
        unit_count[uop.unit]++;
        if (uop.unit == UNIT_CTRL) begin
          if (uop.opcode <= CTRL_BAR) ctrl_ops[int'(uop.opcode)]++;
          if (uop.opcode == CTRL_BRA && uop.src_valid[0]) branches++;
          continue;
        end
        if (uop.unit == UNIT_LDST && ldst_is_store(uop.opcode)) stores++;
        else if (uop.unit == UNIT_LDST) loads++;
        sources += int'(uop.src_valid[0]) + int'(uop.src_valid[1]) + int'(uop.src_valid[2]);
      end
      total = unit_count[0] + unit_count[1] + unit_count[2];
      $display(
          "image %-12s ALU %0d SFU %0d load %0d store %0d, sources %0.3f, BAR %0d EXIT %0d BRA %0d/%0d",
          kernel.name, unit_count[0], unit_count[1], loads, stores, real'(sources) / real'(total),
          ctrl_ops[3], ctrl_ops[2], branches, ctrl_ops[1]);
      if (perf) begin
        check(unit_count[0] * 100 > total * 68 && unit_count[0] * 100 < total * 72,
              "perf ALU share");
        check(unit_count[1] * 100 > total * 9 && unit_count[1] * 100 < total * 11,
              "perf SFU share");
        check(loads * 100 > total * 14 && loads * 100 < total * 16, "perf load share");
        check(stores * 100 > total * 4 && stores * 100 < total * 6, "perf store share");
        check(sources * 100 > total * 217 && sources * 100 < total * 223, "perf mean sources");
        check(total == NUM_WARPS * PERF_LENGTH, "perf length");
      end
    endfunction

    function void main();
      yws_kernel kernel;
      program_image = new();
      kernel_ifelse();
      kernel_loop();
      kernel_exit();
      kernel_ldst();
      kernel_barrier();

      // Ideal sequences pass, each wrong one is flagged
      for (int bug = 0; bug <= 3; bug++) scripted("ifelse", bug);
      for (int bug = 0; bug <= 2; bug++) scripted("loop", bug);
      for (int bug = 0; bug <= 3; bug++) scripted("exit", bug);
      for (int bug = 0; bug <= 6; bug++) scripted("ldst", bug);
      for (int bug = 0; bug <= 4; bug++) scripted("barrier", bug);
      for (int bug = 0; bug <= 4; bug++) scripted("writeback", bug);
      reset_rollback();

      // Generated kernels
      for (int sched = 1; sched <= 2; sched++) begin
        directed_runs(sched, sched == 1 ? 4 : 8);
        kernel = kernel_straight(32'(sched), 48, 60, sched == 1 ? 4 : 8);
        image_stats(kernel, 0);
        void'(run_kernel(kernel, sched, 7, 20));
        check_statuses(kernel, '{STATUS_EXIT});
        for (int seed = 1; seed <= 6; seed++) begin
          kernel = kernel_structured(32'(seed * 17 + sched), 48, sched == 1 ? 4 : 8);
          image_stats(kernel, 0);
          void'(run_kernel(kernel, sched, 32'(seed), 20));
          check_statuses(kernel, '{STATUS_EXIT});
        end
      end
      kernel = kernel_perf(PERF_SEED, 8);
      image_stats(kernel, 1);
      void'(run_kernel(kernel, 2, 3, 10));
      check_statuses(kernel, '{STATUS_EXIT});

      $display("%0d checks, %0d failures", checks, failures);
      if (failures == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
    endfunction
  endclass

  // ==========================================================================
  // Main
  // ==========================================================================

  model_selftest test;

  initial begin
    test = new();
    test.main();
  end

endmodule
