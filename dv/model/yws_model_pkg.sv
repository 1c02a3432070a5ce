// ============================================================================
// yws_model_pkg.sv : program image and transaction-level reference model
// ============================================================================

package yws_model_pkg;

  import yws_pkg::*;
  import yws_isa_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int NUM_REGS = 1 << REG_W;
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int ALU_PIPE = 0;
  localparam int SFU_PIPE = 1;
  localparam int LDST_PIPE = 2;
  localparam int CONTROL_STEP_LIMIT = 1_000_000;

  // LDST request state of one warp
  localparam int LDST_NONE = 0;
  localparam int LDST_ACCEPT = 1;
  localparam int LDST_REPLAY = 2;

  // Prediction codes
  localparam int PREDICT_NONE = 0;
  localparam int PREDICT_DISPATCH = 1;
  localparam int PREDICT_RETIRE = 2;
  localparam int PREDICT_WAIT = 3;

  // ==========================================================================
  // Program image
  // ==========================================================================

  class yws_program;
    uop_t image[pc_t];

    function void put(pc_t pc, uop_t uop);
      image[pc] = uop;
    endfunction

    function uop_t fetch(pc_t pc);
      uop_t uop;
      if (image.exists(pc)) return image[pc];
      uop        = '0;
      uop.unit   = UNIT_CTRL;
      uop.opcode = 6'd63;
      return uop;
    endfunction
  endclass

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef class yws_cta_state;

  class yws_warp_state;
    launch_t         info;
    yws_cta_state    cta;
    bit              retired;

    // Path and stack
    pc_t             pc;
    mask_t           mask;
    pc_t             rpc;
    int              depth;
    pc_t             stack_pc     [STACK_DEPTH];
    pc_t             stack_rpc    [STACK_DEPTH];
    mask_t           stack_mask   [STACK_DEPTH];
    mask_t           exited;

    // End of program
    bit              done;
    bit              stuck;
    status_e         status;
    pc_t             done_pc;

    // Barriers passed and checked
    int              bars;
    int              bars_checked;

    // Registers
    word_t           regs         [   NUM_REGS] [NUM_LANES];
    mask_t           written      [   NUM_REGS];

    // Expected writebacks per tag
    bit              expect_valid [   NUM_TAGS];
    int              expect_pipe  [   NUM_TAGS];
    reg_t            expect_dst   [   NUM_TAGS];
    pc_t             expect_pc    [   NUM_TAGS];
    mask_t           expect_left  [   NUM_TAGS];
    mask_t           expect_open  [   NUM_TAGS];
    word_t           expect_data  [   NUM_TAGS] [NUM_LANES];

    // Outstanding LDST request
    int              ldst_state;
    int              ldst_bar;
    int              ldst_serial;
    pc_t             ldst_pc;
    tag_t            ldst_tag;
    uop_t            ldst_uop;
    mask_t           ldst_mask;
    word_t           ldst_operand [    NUM_SRC] [NUM_LANES];

    // Memory words a store replaced, for rollback at reset
    bit              undo_had     [  NUM_LANES];
    word_t           undo_word    [  NUM_LANES];
    longint unsigned undo_address [  NUM_LANES];

    function new(launch_t launch);
      info         = launch;
      retired      = 0;
      pc           = launch.pc;
      mask         = launch.mask;
      rpc          = RPC_BASE;
      depth        = 0;
      exited       = '0;
      done         = 0;
      stuck        = 0;
      status       = STATUS_EXIT;
      done_pc      = '0;
      bars         = 0;
      bars_checked = 0;
      ldst_state   = LDST_NONE;
      foreach (written[r]) written[r] = '0;
      foreach (expect_valid[t]) expect_valid[t] = 0;
    endfunction

    function int warp();
      return int'(info.warp);
    endfunction

    function bit expect_pending();
      foreach (expect_valid[t]) if (expect_valid[t]) return 1;
      return 0;
    endfunction
  endclass

  class yws_cta_state;
    int            cta_warps;
    int            retired;
    yws_warp_state members   [$];

    function new(int warps);
      cta_warps = warps;
      retired   = 0;
    endfunction
  endclass

  // Entry of a port's accept queue
  class yws_accept_entry;
    int            port;
    yws_warp_state warp;
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  class yws_model;
    int              errors;
    int              program_errors;
    int              dispatched;
    int              retired;
    int              message_limit;

    yws_program      program_image;
    int              sched_count;
    yws_warp_state   warps                    [NUM_WARPS];
    yws_cta_state    ctas                     [CTA_SLOTS];
    yws_accept_entry accepts                  [        $];
    word_t           memory[longint unsigned];
    int              ldst_serial;
    int              messages;

    function new(yws_program prog, int num_sched);
      program_image  = prog;
      sched_count    = num_sched;
      errors         = 0;
      program_errors = 0;
      dispatched     = 0;
      retired        = 0;
      message_limit  = 200;
      messages       = 0;
      ldst_serial    = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Reporting
    // ------------------------------------------------------------------------

    function void fail(string text);
      errors++;
      messages++;
      if (messages <= message_limit) $error("yws_model: %s", text);
      else if (messages == message_limit + 1 && message_limit > 0) begin
        $display("yws_model: further messages suppressed");
      end
    endfunction

    function void program_error(string text);
      program_errors++;
      messages++;
      if (messages <= message_limit) $warning("yws_model: test program error: %s", text);
    endfunction

    // ------------------------------------------------------------------------
    // Memory
    // ------------------------------------------------------------------------

    function word_t mem_read(longint unsigned address);
      if (memory.exists(address)) return memory[address];
      return mem_initial(address);
    endfunction

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    function void check_written(yws_warp_state w, pc_t pc, reg_t r, mask_t mask);
      mask_t missing;
      missing = mask & ~w.written[r];
      if (missing != '0) begin
        program_error(
            $sformatf(
            "warp %0d pc %0h reads r%0d before any write (lanes %08h)", w.warp(), pc, r, missing));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Stack rules
    // ------------------------------------------------------------------------

    function void end_warp(yws_warp_state w, status_e status, pc_t pc);
      w.done    = 1;
      w.status  = status;
      w.done_pc = pc;
    endfunction

    function void push(yws_warp_state w, pc_t pc, pc_t rpc, mask_t mask);
      w.stack_pc[w.depth]   = pc;
      w.stack_rpc[w.depth]  = rpc;
      w.stack_mask[w.depth] = mask;
      w.depth++;
    endfunction

    // Pop, and pop again while the restored mask is empty
    function void pop(yws_warp_state w);
      do begin
        if (w.depth == 0) begin
          fail($sformatf("warp %0d pc %0h: reconvergence pop below depth 0 (model)", w.warp(), w.pc
               ));
          w.stuck = 1;
          return;
        end
        w.depth--;
        w.mask = w.stack_mask[w.depth] & ~w.exited;
        w.rpc  = w.stack_rpc[w.depth];
        w.pc   = w.stack_pc[w.depth];
      end while (w.mask == '0 && w.depth > 0);
    endfunction

    function void branch(yws_warp_state w, uop_t uop);
      mask_t taken;
      mask_t not_taken;
      pc_t   next;
      bit    need_rpc;
      bit    need_path;
      bit    merge;
      int    entries;

      if (!uop.src_valid[0]) begin
        w.pc = uop.imm;
        return;
      end

      check_written(w, w.pc, uop.src[0], w.mask);
      taken = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (w.mask[lane]) taken[lane] = w.regs[uop.src[0]][lane] != '0;
      end
      not_taken = w.mask & ~taken;

      // Uniform outcomes
      if (taken == '0) begin
        w.pc = w.pc + 1;
        return;
      end
      if (not_taken == '0) begin
        w.pc = uop.imm;
        return;
      end

      // Divergent
      next = w.pc + 1;
      need_rpc = uop.rpc != w.rpc;
      need_path = next != uop.rpc && uop.imm != uop.rpc;
      merge     = need_path && !need_rpc && w.depth > 0 &&
          w.stack_pc[w.depth-1] == next && w.stack_rpc[w.depth-1] == uop.rpc;
      entries = int'(need_rpc) + int'(need_path && !merge);
      if (w.depth + entries > STACK_DEPTH) begin
        end_warp(w, STATUS_STACK_OVERFLOW, w.pc);
        return;
      end

      if (need_rpc) push(w, uop.rpc, w.rpc, w.mask);
      if (need_path) begin
        if (merge) w.stack_mask[w.depth-1] |= not_taken;
        else push(w, next, uop.rpc, not_taken);
      end
      if (uop.imm != uop.rpc) begin
        w.mask = taken;
        w.rpc  = uop.rpc;
        w.pc   = uop.imm;
      end else begin
        w.mask = not_taken;
        w.rpc  = uop.rpc;
        w.pc   = next;
      end
    endfunction

    function void exit_lanes(yws_warp_state w);
      w.exited |= w.mask;
      if ((w.info.mask & ~w.exited) == '0) begin
        end_warp(w, STATUS_EXIT, w.pc);
        return;
      end
      pop(w);
    endfunction

    // ------------------------------------------------------------------------
    // Fetch-time checks
    // ------------------------------------------------------------------------

    static function uop_t normalize(uop_t uop);
      uop_t result;
      result = uop;
      if (uop.unit == UNIT_CTRL) begin
        result.dst_valid = 1'b0;
        result.src_valid = '0;
        if (uop.opcode == CTRL_BRA) result.src_valid[0] = uop.src_valid[0];
      end
      return result;
    endfunction

    static function bit bad_opcode(uop_t uop);
      return uop.unit == UNIT_CTRL && uop.opcode > CTRL_BAR;
    endfunction

    static function bit out_of_range(uop_t uop, reg_count_t reg_count);
      uop_t checked;
      checked = normalize(uop);
      if (checked.dst_valid && int'(checked.dst) >= int'(reg_count)) return 1;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (checked.src_valid[s] && int'(checked.src[s]) >= int'(reg_count)) return 1;
      end
      return 0;
    endfunction

    // ------------------------------------------------------------------------
    // Advance through CTRL instructions
    // ------------------------------------------------------------------------

    // Stops at the next ALU, SFU or LDST instruction, at the end of the
    // program or at a fault.
    function void advance(yws_warp_state w);
      uop_t uop;
      int   steps;
      steps = 0;
      while (!w.done && !w.stuck) begin
        if (w.pc == w.rpc) begin
          pop(w);
          continue;
        end

        uop = normalize(program_image.fetch(w.pc));
        if (bad_opcode(uop)) begin
          end_warp(w, STATUS_BAD_OPCODE, w.pc);
          break;
        end
        if (out_of_range(uop, w.info.reg_count)) begin
          end_warp(w, STATUS_REG_RANGE, w.pc);
          break;
        end
        if (uop.unit != UNIT_CTRL) break;

        case (uop.opcode)
          CTRL_NOP:  w.pc = w.pc + 1;
          CTRL_BAR: begin
            w.bars++;
            w.pc = w.pc + 1;
          end
          CTRL_EXIT: exit_lanes(w);
          default:   branch(w, uop);
        endcase

        steps++;
        if (steps > CONTROL_STEP_LIMIT) begin
          fail($sformatf(
               "warp %0d pc %0h: no pipe instruction within %0d control steps",
               w.warp(),
               w.pc,
               CONTROL_STEP_LIMIT
               ));
          w.stuck = 1;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Barriers
    // ------------------------------------------------------------------------

    // Every other warp of the CTA has reached barrier k or finished, and has
    // had every LDST request older than that barrier accepted.
    function bit barrier_clear(yws_warp_state w, int k, output string why);
      yws_cta_state cta;
      cta = w.cta;
      why = "";
      if (cta.members.size() < cta.cta_warps) begin
        why = $sformatf(
            "only %0d of %0d warps of CTA %0d launched",
            cta.members.size(),
            cta.cta_warps,
            w.info.cta
        );
        return 0;
      end
      foreach (cta.members[m]) begin
        yws_warp_state other;
        other = cta.members[m];
        if (other == w || other.retired) continue;
        advance(other);
        if (other.ldst_state != LDST_NONE && other.ldst_bar < k) begin
          why =
              $sformatf("warp %0d LDST at pc %0h not fully accepted", other.warp(), other.ldst_pc);
          return 0;
        end
        if (other.done || other.stuck) continue;
        if (other.bars < k) begin
          why = $sformatf("warp %0d has passed %0d barriers (next pc %0h)", other.warp(),
                          other.bars, other.pc);
          return 0;
        end
      end
      return 1;
    endfunction

    function void check_barrier(yws_warp_state w, string event_name);
      string why;
      if (w.bars <= w.bars_checked) return;
      if (!barrier_clear(w, w.bars, why)) begin
        fail($sformatf(
             "warp %0d %s after barrier %0d before release: %s", w.warp(), event_name, w.bars, why
             ));
      end
      w.bars_checked = w.bars;
    endfunction

    // ------------------------------------------------------------------------
    // Execution at dispatch
    // ------------------------------------------------------------------------

    function void execute(yws_warp_state w, uop_t uop, tag_t tag, mask_t mask, int port);
      word_t           a;
      word_t           b;
      word_t           c;
      word_t           result;
      longint unsigned address;
      int              pipe;

      pipe = uop.unit == UNIT_SFU ? SFU_PIPE : uop.unit == UNIT_LDST ? LDST_PIPE : ALU_PIPE;
      if (uop.dst_valid) begin
        w.expect_valid[tag] = 1;
        w.expect_pipe[tag]  = pipe;
        w.expect_dst[tag]   = uop.dst;
        w.expect_pc[tag]    = w.pc;
        w.expect_left[tag]  = mask;
        w.expect_open[tag]  = pipe == LDST_PIPE ? '0 : mask;
      end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!mask[lane]) continue;
        a = uop.src_valid[0] ? w.regs[uop.src[0]][lane] : '0;
        b = uop.src_valid[1] ? w.regs[uop.src[1]][lane] : '0;
        c = uop.src_valid[2] ? w.regs[uop.src[2]][lane] : '0;
        if (pipe == LDST_PIPE) begin
          w.ldst_operand[0][lane] = a;
          w.ldst_operand[1][lane] = b;
          w.ldst_operand[2][lane] = c;
        end

        case (pipe)
          ALU_PIPE: result = alu_eval(uop.opcode, a, b, c, uop.imm, lane, w.warp());
          SFU_PIPE: result = sfu_eval(uop.opcode, a, b, c);
          default: begin
            address = ldst_address(uop.opcode, a, uop.imm, lane, w.warp());
            if (ldst_is_store(uop.opcode)) begin
              w.undo_address[lane] = address;
              w.undo_had[lane]     = memory.exists(address);
              w.undo_word[lane]    = mem_read(address);
              memory[address]      = b;
              result               = '0;
            end else begin
              result = mem_read(address);
            end
          end
        endcase

        if (uop.dst_valid) begin
          w.expect_data[tag][lane] = result;
          w.regs[uop.dst][lane]    = result;
          w.written[uop.dst][lane] = 1'b1;
        end
      end

      if (pipe == LDST_PIPE) begin
        yws_accept_entry entry;
        w.ldst_state  = LDST_ACCEPT;
        w.ldst_bar    = w.bars;
        w.ldst_serial = ldst_serial++;
        w.ldst_pc     = w.pc;
        w.ldst_tag    = tag;
        w.ldst_uop    = uop;
        w.ldst_mask   = mask;
        entry         = new();
        entry.port    = port;
        entry.warp    = w;
        accepts.push_back(entry);
      end
    endfunction

    function void check_operands(yws_warp_state w, dispatch_t payload, mask_t mask, bit replay);
      word_t expected;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!payload.uop.src_valid[s]) continue;
        if (!replay) check_written(w, payload.pc, payload.uop.src[s], mask);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (!mask[lane]) continue;
          if (replay) begin
            expected = w.ldst_operand[s][lane];
          end else begin
            if (!w.written[payload.uop.src[s]][lane]) continue;
            expected = w.regs[payload.uop.src[s]][lane];
          end
          if (payload.operand[s][lane] !== expected) begin
            fail($sformatf(
                 "warp %0d pc %0h lane %0d src%0d r%0d: expected %08h seen %08h",
                 w.warp(),
                 payload.pc,
                 lane,
                 s,
                 payload.uop.src[s],
                 expected,
                 payload.operand[s][lane]
                 ));
          end
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Port events
    // ------------------------------------------------------------------------

    function void launch(launch_t launch);
      yws_warp_state w;
      int            slot;
      slot = int'(launch.warp);
      if (slot >= NUM_WARPS) begin
        fail($sformatf("launch of warp %0d outside the warp table", slot));
        return;
      end
      if (warps[slot] != null) begin
        fail($sformatf("launch of warp %0d while it is still running", slot));
      end
      w = new(launch);
      if (ctas[launch.cta] == null) ctas[launch.cta] = new(int'(launch.cta_warps));
      w.cta = ctas[launch.cta];
      w.cta.members.push_back(w);
      warps[slot] = w;
    endfunction

    function void dispatch(int port, int pipe, dispatch_t payload);
      yws_warp_state w;
      uop_t          uop;
      int            unit_pipe;
      int            slot;

      dispatched++;
      slot = int'(payload.warp);
      if (slot >= NUM_WARPS || warps[slot] == null) begin
        fail($sformatf("warp %0d pc %0h dispatched while not running", slot, payload.pc));
        return;
      end
      w = warps[slot];
      if (port != slot % sched_count) begin
        fail($sformatf("warp %0d pc %0h dispatched on port %0d", slot, payload.pc, port));
      end
      unit_pipe = payload.uop.unit == UNIT_SFU ? SFU_PIPE :
          payload.uop.unit == UNIT_LDST ? LDST_PIPE : ALU_PIPE;
      if (payload.uop.unit == UNIT_CTRL || pipe != unit_pipe) begin
        fail($sformatf(
             "warp %0d pc %0h unit %0d dispatched to pipe %0d",
             slot,
             payload.pc,
             payload.uop.unit,
             pipe
             ));
      end

      // LDST replay
      if (w.ldst_state == LDST_REPLAY) begin
        if (payload.pc !== w.ldst_pc || payload.tag !== w.ldst_tag ||
            payload.uop !== w.ldst_uop || payload.mask !== w.ldst_mask) begin
          fail($sformatf(
               "warp %0d: expected replay pc %0h tag %0d mask %08h, seen pc %0h tag %0d mask %08h",
               slot,
               w.ldst_pc,
               w.ldst_tag,
               w.ldst_mask,
               payload.pc,
               payload.tag,
               payload.mask
               ));
          return;
        end
        check_operands(w, payload, w.ldst_mask, 1);
        begin
          yws_accept_entry entry;
          entry        = new();
          entry.port   = port;
          entry.warp   = w;
          w.ldst_state = LDST_ACCEPT;
          accepts.push_back(entry);
        end
        return;
      end
      if (w.ldst_state == LDST_ACCEPT) begin
        fail($sformatf(
             "warp %0d pc %0h dispatched before LDST pc %0h was accepted",
             slot,
             payload.pc,
             w.ldst_pc
             ));
      end

      // Expected instruction
      advance(w);
      if (w.done || w.stuck) begin
        fail($sformatf(
             "warp %0d pc %0h mask %08h dispatched after its end (status %s pc %0h)",
             slot,
             payload.pc,
             payload.mask,
             w.status.name(),
             w.done_pc
             ));
        return;
      end
      uop = program_image.fetch(w.pc);
      if (payload.pc !== w.pc || payload.uop !== uop) begin
        fail($sformatf(
             "warp %0d: expected pc %0h mask %08h, seen pc %0h mask %08h",
             slot,
             w.pc,
             w.mask,
             payload.pc,
             payload.mask
             ));
        return;
      end
      if (payload.mask !== w.mask) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (payload.mask[lane] !== w.mask[lane]) begin
            fail($sformatf(
                 "warp %0d pc %0h lane %0d: expected mask bit %0b seen %0b",
                 slot,
                 w.pc,
                 lane,
                 w.mask[lane],
                 payload.mask[lane]
                 ));
          end
        end
      end
      check_barrier(w, "dispatched");
      if (uop.dst_valid && w.expect_valid[payload.tag]) begin
        fail($sformatf(
             "warp %0d pc %0h: tag %0d still pending for pc %0h",
             slot,
             w.pc,
             payload.tag,
             w.expect_pc[payload.tag]
             ));
      end

      check_operands(w, payload, w.mask & payload.mask, 0);
      execute(w, uop, payload.tag, w.mask, port);
      w.pc = w.pc + 1;
    endfunction

    function void ldst_accept(int port, mask_t reject);
      yws_warp_state w;
      mask_t         accepted;
      int            index;

      index = -1;
      foreach (accepts[i]) begin
        if (accepts[i].port == port) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        fail($sformatf("accept on port %0d with no LDST request outstanding", port));
        return;
      end
      w = accepts[index].warp;
      accepts.delete(index);

      if ((reject & ~w.ldst_mask) != '0) begin
        fail($sformatf(
             "warp %0d pc %0h: reject mask %08h outside request mask %08h",
             w.warp(),
             w.ldst_pc,
             reject,
             w.ldst_mask
             ));
      end
      reject   = reject & w.ldst_mask;
      accepted = w.ldst_mask & ~reject;
      if (w.ldst_uop.dst_valid) w.expect_open[w.ldst_tag] |= accepted;
      if (reject == '0) begin
        w.ldst_state = LDST_NONE;
      end else begin
        w.ldst_state = LDST_REPLAY;
        w.ldst_mask  = reject;
      end
    endfunction

    function void writeback(int port, int pipe, wb_t wb);
      yws_warp_state w;
      int            slot;
      int            tag;

      slot = int'(wb.warp);
      tag  = int'(wb.tag);
      if (slot >= NUM_WARPS || warps[slot] == null) begin
        fail($sformatf("writeback for warp %0d tag %0d while it is not running", slot, tag));
        return;
      end
      w = warps[slot];
      if (port != slot % sched_count) begin
        fail($sformatf("warp %0d tag %0d written back on port %0d", slot, tag, port));
      end
      if (!w.expect_valid[tag]) begin
        fail($sformatf(
             "warp %0d tag %0d mask %08h: writeback with nothing expected", slot, tag, wb.mask));
        return;
      end
      if (pipe != w.expect_pipe[tag] || wb.dst !== w.expect_dst[tag]) begin
        fail($sformatf(
             "warp %0d pc %0h tag %0d: expected pipe %0d r%0d, seen pipe %0d r%0d",
             slot,
             w.expect_pc[tag],
             tag,
             w.expect_pipe[tag],
             w.expect_dst[tag],
             pipe,
             wb.dst
             ));
      end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!wb.mask[lane]) continue;
        if (!w.expect_left[tag][lane]) begin
          fail($sformatf(
               "warp %0d pc %0h lane %0d tag %0d: lane not expected or already written",
               slot,
               w.expect_pc[tag],
               lane,
               tag
               ));
          continue;
        end
        if (!w.expect_open[tag][lane]) begin
          fail($sformatf(
               "warp %0d pc %0h lane %0d tag %0d: load lane written before its accept",
               slot,
               w.expect_pc[tag],
               lane,
               tag
               ));
        end
        if (wb.data[lane] !== w.expect_data[tag][lane]) begin
          fail($sformatf(
               "warp %0d pc %0h lane %0d r%0d: expected %08h seen %08h",
               slot,
               w.expect_pc[tag],
               lane,
               wb.dst,
               w.expect_data[tag][lane],
               wb.data[lane]
               ));
        end
        w.expect_left[tag][lane] = 1'b0;
      end
      if (w.expect_left[tag] == '0) w.expect_valid[tag] = 0;
    endfunction

    function void retire(retire_t record);
      yws_warp_state w;
      int            slot;

      slot = int'(record.warp);
      if (slot >= NUM_WARPS || warps[slot] == null) begin
        fail($sformatf("retire of warp %0d while it is not running", slot));
        return;
      end
      w = warps[slot];
      advance(w);
      if (!w.done) begin
        fail($sformatf(
             "warp %0d retired (%s pc %0h) while pc %0h mask %08h remains",
             slot,
             record.status.name(),
             record.pc,
             w.pc,
             w.mask
             ));
      end else if (record.status !== w.status || record.pc !== w.done_pc) begin
        fail($sformatf(
             "warp %0d retire: expected %s pc %0h, seen %s pc %0h",
             slot,
             w.status.name(),
             w.done_pc,
             record.status.name(),
             record.pc
             ));
      end
      if (record.cta !== w.info.cta) begin
        fail($sformatf("warp %0d retire: expected CTA %0d seen %0d", slot, w.info.cta, record.cta));
      end
      check_barrier(w, "retired");

      // Nothing outstanding
      foreach (w.expect_valid[t]) begin
        if (w.expect_valid[t]) begin
          fail($sformatf(
               "warp %0d retired with tag %0d of pc %0h lanes %08h not written back",
               slot,
               t,
               w.expect_pc[t],
               w.expect_left[t]
               ));
        end
      end
      if (w.ldst_state != LDST_NONE) begin
        fail($sformatf(
             "warp %0d retired with LDST pc %0h lanes %08h not accepted",
             slot,
             w.ldst_pc,
             w.ldst_mask
             ));
        drop_accepts(w);
      end

      retired++;
      w.retired   = 1;
      warps[slot] = null;
      w.cta.retired++;
      if (w.cta.retired >= w.cta.cta_warps && ctas[w.info.cta] == w.cta) ctas[w.info.cta] = null;
    endfunction

    function void drop_accepts(yws_warp_state w);
      for (int i = accepts.size() - 1; i >= 0; i--) begin
        if (accepts[i].warp == w) accepts.delete(i);
      end
      w.ldst_state = LDST_NONE;
    endfunction

    // ------------------------------------------------------------------------
    // Reset and end of test
    // ------------------------------------------------------------------------

    // Stores not yet accepted never reached the memory of the LDST model, so
    // their lanes are rolled back, youngest first.
    function void reset();
      yws_warp_state pending[$];
      foreach (warps[s]) begin
        if (warps[s] != null && warps[s].ldst_state != LDST_NONE && ldst_is_store(
                warps[s].ldst_uop.opcode
            )) begin
          pending.push_back(warps[s]);
        end
      end
      pending.rsort(item) with (item.ldst_serial);
      foreach (pending[i]) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (!pending[i].ldst_mask[lane]) continue;
          if (pending[i].undo_had[lane]) begin
            memory[pending[i].undo_address[lane]] = pending[i].undo_word[lane];
          end else begin
            memory.delete(pending[i].undo_address[lane]);
          end
        end
      end
      foreach (warps[s]) warps[s] = null;
      foreach (ctas[c]) ctas[c] = null;
      accepts.delete();
    endfunction

    function bit idle();
      foreach (warps[s]) if (warps[s] != null) return 0;
      return accepts.size() == 0;
    endfunction

    function void final_check();
      foreach (warps[s]) begin
        yws_warp_state w;
        w = warps[s];
        if (w == null) continue;
        advance(w);
        if (w.done) begin
          fail($sformatf(
               "warp %0d never retired (expected %s pc %0h)", s, w.status.name(), w.done_pc));
        end else begin
          fail($sformatf("warp %0d never retired: next pc %0h mask %08h", s, w.pc, w.mask));
        end
        foreach (w.expect_valid[t]) begin
          if (w.expect_valid[t]) begin
            fail($sformatf(
                 "warp %0d tag %0d of pc %0h: lanes %08h never written back",
                 s,
                 t,
                 w.expect_pc[t],
                 w.expect_left[t]
                 ));
          end
        end
        if (w.ldst_state != LDST_NONE) begin
          fail($sformatf("warp %0d LDST pc %0h lanes %08h never accepted", s, w.ldst_pc, w.ldst_mask
               ));
        end
      end
      foreach (accepts[i]) begin
        fail($sformatf(
             "port %0d: accept for warp %0d pc %0h never arrived",
             accepts[i].port,
             accepts[i].warp.warp(),
             accepts[i].warp.ldst_pc
             ));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Prediction for model-only runs
    // ------------------------------------------------------------------------

    // Next event the model expects from a warp. A dispatch payload carries
    // the model's operands and the lowest free tag, a writeback is completed
    // by expected_writeback.
    function int predict(int slot, output dispatch_t payload, output int pipe,
                         output retire_t record);
      yws_warp_state w;
      string         why;
      payload = '0;
      record  = '0;
      pipe    = ALU_PIPE;
      w       = warps[slot];
      if (w == null) return PREDICT_NONE;
      if (w.ldst_state == LDST_ACCEPT) return PREDICT_WAIT;
      if (w.ldst_state == LDST_REPLAY) begin
        payload.warp = warp_t'(slot);
        payload.tag  = w.ldst_tag;
        payload.pc   = w.ldst_pc;
        payload.uop  = w.ldst_uop;
        payload.mask = w.ldst_mask;
        for (int s = 0; s < NUM_SRC; s++) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            payload.operand[s][lane] = w.ldst_operand[s][lane];
          end
        end
        pipe = LDST_PIPE;
        return PREDICT_DISPATCH;
      end

      advance(w);
      if (w.stuck) return PREDICT_WAIT;
      if (w.bars > w.bars_checked && !barrier_clear(w, w.bars, why)) return PREDICT_WAIT;
      if (w.done) begin
        if (w.expect_pending()) return PREDICT_WAIT;
        record.warp   = warp_t'(slot);
        record.cta    = w.info.cta;
        record.status = w.status;
        record.pc     = w.done_pc;
        return PREDICT_RETIRE;
      end

      payload.warp = warp_t'(slot);
      payload.pc   = w.pc;
      payload.uop  = program_image.fetch(w.pc);
      payload.mask = w.mask;
      payload.tag  = '0;
      if (payload.uop.dst_valid) begin
        int free;
        free = -1;
        for (int t = NUM_TAGS - 1; t >= 0; t--) if (!w.expect_valid[t]) free = t;
        if (free < 0 || free >= PWT_ENTRIES) return PREDICT_WAIT;
        payload.tag = tag_t'(free);
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!payload.uop.src_valid[s]) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          payload.operand[s][lane] = w.regs[payload.uop.src[s]][lane];
        end
      end
      pipe = payload.uop.unit == UNIT_SFU ? SFU_PIPE :
          payload.uop.unit == UNIT_LDST ? LDST_PIPE : ALU_PIPE;
      return PREDICT_DISPATCH;
    endfunction

    // Writeback the model expects for the lanes of a pending tag that are
    // ready (accepted, for loads)
    function bit expected_writeback(int slot, int tag, output wb_t wb, output int pipe);
      yws_warp_state w;
      wb   = '0;
      pipe = ALU_PIPE;
      w    = warps[slot];
      if (w == null || !w.expect_valid[tag]) return 0;
      wb.warp = warp_t'(slot);
      wb.tag  = tag_t'(tag);
      wb.dst  = w.expect_dst[tag];
      wb.mask = w.expect_left[tag] & w.expect_open[tag];
      for (int lane = 0; lane < NUM_LANES; lane++) wb.data[lane] = w.expect_data[tag][lane];
      pipe = w.expect_pipe[tag];
      return wb.mask != '0;
    endfunction

  endclass

endpackage
