// ============================================================================
// yws_l1_model_pkg.sv : L1 transaction-level reference model
// ============================================================================

package yws_l1_model_pkg;

  import yws_l1_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int SHARED_WORDS = 1 << SHARED_WORD_W;
  localparam int LINE_BYTES = 1 << OFFSET_W;
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int MESSAGE_LIMIT = 100;
  localparam int ACCEPT_DELAY_MIN = 6;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Value of one memory word. A word that is not known takes any value: it
  // was never written or preloaded, or a reset cut a write to it short. A
  // word whose first value comes from a preload during traffic learns it,
  // and loads accepted before that take the learned value. Several values
  // are allowed only after a preload during traffic over a known word, until
  // a FENCE sent after that preload.
  class yws_l1_word;
    bit     known;
    word_t  values        [$];
    bit     initial_open;
    bit     learned;
    word_t  learned_value;
    bit     fence_pending;
    word_t  fence_value;
    longint preload_cycle;

    function new();
      known         = 0;
      initial_open  = 1;
      learned       = 0;
      fence_pending = 0;
    endfunction

    function void set(word_t value);
      known = 1;
      values.delete();
      values.push_back(value);
      initial_open  = 0;
      fence_pending = 0;
    endfunction

    function void forget();
      known         = 0;
      initial_open  = 0;
      fence_pending = 0;
    endfunction
  endclass

  // One request handshake, first send or resend
  class yws_l1_request;
    int         serial;
    l1_req_t    req;
    op_e        op;
    longint     cycle;
    lane_mask_t performed;
    lane_mask_t faulty;
    addr_t      address       [NUM_LANES];
    int         shared_word   [NUM_LANES];
    int         writes_before;
    int         writes;
  endclass

  // One accepted load lane waiting for its writeback
  class yws_l1_lane;
    int         serial;
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    int         lane;
    op_e        op;
    addr_t      address;
    bit         zero;
    word_t      expected      [$];
    bit         known;
    yws_l1_word initial_word;
    longint     request_cycle;
    longint     accept_cycle;
  endclass

  // One predicted memory write
  class yws_l1_write;
    int         serial;
    line_t      line;
    bank_mask_t words;
    line_data_t data;
  endclass

  class yws_l1_line_writes;
    yws_l1_write writes[$];
  endclass

  // A memory read whose sectors no accepted load needed yet
  class yws_l1_read;
    line_t        line;
    sector_mask_t sectors;
    int           serial_limit;
    longint       cycle;
  endclass

  // A fill that came back with its error bit
  class yws_l1_error_fill;
    line_t        line;
    sector_mask_t sectors;
    line_data_t   data;
    longint       cycle;
  endclass

  // A writeback lane seen before its request's accept
  class yws_l1_early_lane;
    warp_t  warp;
    tag_t   tag;
    dst_t   dst;
    int     lane;
    word_t  value;
    longint cycle;
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Assumptions of the value checks:
  // - Memory is written by this block only. Accept order is the order in
  //   which the block decides requests, so a load lane returns the last store
  //   to its word that was accepted before the load, or the preloaded value.
  //   Across warps this holds for programs free of races: no word is stored
  //   by one warp while another warp may load it without an ordering point.
  //   A warp's own program order is kept only as far as the requester keeps
  //   it in request order.
  // - A preload during traffic stands for another agent's write. The old and
  //   the new value are then both allowed, until a FENCE sent after it.
  // - Free orderings: writeback grouping and order between lanes, memory
  //   requests to different lines, fills and acknowledgements.
  class yws_l1_model;
    int                error_count;
    int                messages;
    bit                faults_expected;

    // Request stream
    yws_l1_request     pending                    [           $];
    int                serial;
    bit                traffic;
    int unsigned       window_base                [   NUM_WARPS];
    int unsigned       window_size                [   NUM_WARPS];

    // Memory contents in accept order
    yws_l1_word        global_words[int unsigned];
    yws_l1_word        shared_words[int unsigned];
    yws_l1_word        preloaded                  [           $];

    // Load lanes owed a writeback, by warp, tag and lane
    yws_l1_lane        live[int];
    lane_mask_t        owed_lanes[int];
    int                fresh_loads[int];
    yws_l1_early_lane  early                      [           $];
    int                need_live[longint];

    // Memory side
    yws_l1_line_writes write_plan[int unsigned];
    int                writes_planned;
    int                writes_sent;
    int                acks;
    int                stray_acks;
    yws_l1_write       unacked                    [           $];
    yws_l1_read        unexplained                [           $];
    line_t             read_line[int];
    yws_l1_error_fill  error_fills                [           $];

    // Statistics
    int                requests;
    int                fresh_requests;
    int                accepts;
    int                op_requests                [           8];
    int                expected_error_count       [ERROR_CAUSES];
    int                fills_with_error;
    int                acks_with_error;
    int                lanes_checked;
    int                lanes_unknown;
    int                lanes_error_fill;
    int                writes_checked;
    int                reads_seen;
    longint            first_request_cycle;
    longint            last_request_cycle;
    longint            first_accept_cycle;
    longint            last_accept_cycle;
    longint            first_writeback_cycle;
    longint            last_writeback_cycle;
    longint            latency_min;
    longint            latency_max;
    int                latency_count;

    function new();
      messages        = 0;
      error_count     = 0;
      faults_expected = 0;
      reset();
    endfunction

    // ------------------------------------------------------------------------
    // Reporting
    // ------------------------------------------------------------------------

    function void fail(string text);
      error_count++;
      messages++;
      // A self-test of the model prints the faults it injects as notes
      if (faults_expected) $display("yws_l1_model: caught: %s", text);
      else if (messages <= MESSAGE_LIMIT) $error("yws_l1_model: %s", text);
      else if (messages == MESSAGE_LIMIT + 1) $display("yws_l1_model: further messages suppressed");
    endfunction

    function int errors();
      return error_count;
    endfunction

    function void report();
      $display(
          "yws_l1_model: %0d requests, %0d accepts, %0d lanes checked, %0d of any value, %0d from error fills, %0d writes checked, %0d reads, %0d errors",
          requests, accepts, lanes_checked, lanes_unknown, lanes_error_fill, writes_checked,
          reads_seen, error_count);
    endfunction

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------

    // Writes in flight are dropped with the memory side, so a word they
    // touch may hold the old or the new value afterwards.
    function void reset();
      // The cache comes out of reset empty, so preloads are settled
      foreach (preloaded[index]) begin
        if (preloaded[index].fence_pending) preloaded[index].set(preloaded[index].fence_value);
      end
      preloaded.delete();

      foreach (pending[index]) forget_request(pending[index]);
      foreach (write_plan[line]) begin
        foreach (write_plan[line].writes[index]) forget_write(write_plan[line].writes[index]);
      end
      foreach (unacked[index]) forget_write(unacked[index]);

      pending.delete();
      live.delete();
      owed_lanes.delete();
      fresh_loads.delete();
      early.delete();
      need_live.delete();
      write_plan.delete();
      unacked.delete();
      unexplained.delete();
      read_line.delete();
      error_fills.delete();
      foreach (window_base[warp]) begin
        window_base[warp] = 0;
        window_size[warp] = 0;
      end
      traffic          = 0;
      writes_planned   = 0;
      writes_sent      = 0;
      acks             = 0;
      stray_acks       = 0;
      fills_with_error = 0;
      acks_with_error  = 0;
      foreach (op_requests[op]) op_requests[op] = 0;
      foreach (expected_error_count[cause]) expected_error_count[cause] = 0;
      clear_stats();
    endfunction

    // Throughput and latency figures restart here

    function void clear_stats();
      requests              = 0;
      fresh_requests        = 0;
      accepts               = 0;
      lanes_checked         = 0;
      lanes_unknown         = 0;
      lanes_error_fill      = 0;
      writes_checked        = 0;
      reads_seen            = 0;
      first_request_cycle   = -1;
      last_request_cycle    = -1;
      first_accept_cycle    = -1;
      last_accept_cycle     = -1;
      first_writeback_cycle = -1;
      last_writeback_cycle  = -1;
      latency_min           = -1;
      latency_max           = -1;
      latency_count         = 0;
    endfunction

    function void forget_request(yws_l1_request item);
      yws_l1_word word;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!item.performed[lane]) continue;
        if (item.op == OP_ST) begin
          word = global_word(item.address[lane]);
          word.forget();
        end
        if (item.op == OP_ST_SHARED) begin
          word = shared_word(item.shared_word[lane]);
          word.forget();
        end
      end
    endfunction

    function void forget_write(yws_l1_write write);
      yws_l1_word word;
      for (int index = 0; index < NUM_BANKS; index++) begin
        if (!write.words[index]) continue;
        word = global_word({write.line, 5'(index), 2'b00});
        word.forget();
      end
    endfunction

    // ------------------------------------------------------------------------
    // Memory contents
    // ------------------------------------------------------------------------

    function yws_l1_word global_word(addr_t address);
      int unsigned index;
      index = int'(address >> 2);
      if (!global_words.exists(index)) global_words[index] = new();
      return global_words[index];
    endfunction

    function yws_l1_word shared_word(int index);
      if (!shared_words.exists(index)) shared_words[index] = new();
      return shared_words[index];
    endfunction

    function void mem_preload(addr_t address, word_t value);
      yws_l1_word word;
      word = global_word(address);
      if (!traffic) begin
        word.set(value);
        return;
      end
      if (word.initial_open) begin
        word.learned       = 1;
        word.learned_value = value;
        word.set(value);
        return;
      end
      if (word.known) word.values.push_back(value);
      if (!word.fence_pending) preloaded.push_back(word);
      word.fence_pending = 1;
      word.fence_value   = value;
      word.preload_cycle = last_request_cycle;
    endfunction

    // A word read before anything was written to it in memory. A store to
    // it may already be accepted with its write still on the way, so the
    // default is learned as the first value and is not taken for a write by
    // another agent.
    function void mem_default(addr_t address, word_t value);
      yws_l1_word word;
      word = global_word(address);
      if (!traffic || word.initial_open) begin
        mem_preload(address, value);
      end else if (!word.learned) begin
        word.learned       = 1;
        word.learned_value = value;
      end
    endfunction

    // A FENCE sent after a preload leaves only the preloaded value
    function void settle_preloads(longint fence_cycle);
      for (int index = preloaded.size() - 1; index >= 0; index--) begin
        if (!preloaded[index].fence_pending) begin
          preloaded.delete(index);
        end else if (preloaded[index].preload_cycle < fence_cycle) begin
          preloaded[index].set(preloaded[index].fence_value);
          preloaded.delete(index);
        end
      end
    endfunction

    function void set_window(warp_t warp, int base, int size);
      if (int'(warp) >= NUM_WARPS) begin
        fail($sformatf("window for warp %0d, beyond the warp count", warp));
        return;
      end
      window_base[warp] = base;
      window_size[warp] = size;
    endfunction

    // ------------------------------------------------------------------------
    // Request decode
    // ------------------------------------------------------------------------

    function op_e decode(logic [OPCODE_W-1:0] opcode);
      case (opcode)
        OPCODE_LD:        return OP_LD;
        OPCODE_ST:        return OP_ST;
        OPCODE_LD_SHARED: return OP_LD_SHARED;
        OPCODE_ST_SHARED: return OP_ST_SHARED;
        OPCODE_LD_BYPASS: return OP_LD_BYPASS;
        OPCODE_FENCE:     return OP_FENCE;
        default:          return OP_INVALID;
      endcase
    endfunction

    static function bit is_load(op_e op);
      return op == OP_LD || op == OP_LD_SHARED || op == OP_LD_BYPASS;
    endfunction

    static function bit is_global_load(op_e op);
      return op == OP_LD || op == OP_LD_BYPASS;
    endfunction

    static function bit is_shared(op_e op);
      return op == OP_LD_SHARED || op == OP_ST_SHARED;
    endfunction

    static function bit can_reject(op_e op);
      return op == OP_LD || op == OP_LD_BYPASS;
    endfunction

    static function int lane_key(warp_t warp, tag_t tag, int lane);
      return (int'(warp) * NUM_TAGS + int'(tag)) * NUM_LANES + lane;
    endfunction

    static function int slot_key(warp_t warp, tag_t tag);
      return int'(warp) * NUM_TAGS + int'(tag);
    endfunction

    static function longint sector_key(addr_t address);
      return longint'(address[ADDR_W-1:5]);
    endfunction

    function yws_l1_request decode_request(l1_req_t req, longint cycle);
      yws_l1_request item;
      addr_t         address;
      bit            misaligned;
      bit            outside;
      bit            logged;
      int            base;

      item           = new();
      item.serial    = serial++;
      item.req       = req;
      item.op        = decode(req.opcode);
      item.cycle     = cycle;
      item.performed = '0;
      item.faulty    = '0;
      item.writes    = 0;
      logged         = 0;

      if (item.op == OP_INVALID) expected_error_count[ERROR_OPCODE]++;
      if (item.op == OP_INVALID || item.op == OP_FENCE) return item;

      base = int'(window_base[req.warp]) * NUM_BANKS;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        address                = req.addr[lane] + req.imm;
        item.address[lane]     = address;
        item.shared_word[lane] = (base + int'(address[SHARED_WORD_W+1:2])) % SHARED_WORDS;
        if (!req.mask[lane]) continue;

        // Lane errors, one log event for the lowest
        misaligned = address[1:0] != 2'b00;
        outside = is_shared(item.op) &&
            longint'(address) >= longint'(window_size[req.warp]) * LINE_BYTES;
        if (misaligned || outside) begin
          item.faulty[lane] = 1'b1;
          if (!logged && misaligned) expected_error_count[ERROR_MISALIGNED]++;
          else if (!logged) expected_error_count[ERROR_WINDOW]++;
          logged = 1;
        end else begin
          item.performed[lane] = 1'b1;
        end
      end
      return item;
    endfunction

    // ------------------------------------------------------------------------
    // Request handshake
    // ------------------------------------------------------------------------

    function void request(l1_req_t req, longint cycle);
      yws_l1_request item;
      int            slot;
      lane_mask_t    owed;

      item = decode_request(req, cycle);
      traffic = 1;
      requests++;
      op_requests[int'(item.op)]++;
      if (first_request_cycle < 0) first_request_cycle = cycle;
      last_request_cycle = cycle;

      // A load whose lanes are all owed already is a resend of rejected lanes
      slot = slot_key(req.warp, req.tag);
      owed = owed_lanes.exists(slot) ? owed_lanes[slot] : '0;
      if (is_load(item.op)) begin
        if (req.mask == '0 || (req.mask & ~owed) != '0) begin
          fresh_requests++;
          fresh_loads[slot] = fresh_loads.exists(slot) ? fresh_loads[slot] + 1 : 1;
        end
        owed_lanes[slot] = owed | req.mask;
      end else begin
        fresh_requests++;
      end

      if (item.op == OP_ST) plan_writes(item);
      if (item.op == OP_FENCE) item.writes_before = writes_planned;
      pending.push_back(item);
    endfunction

    // One write per line, in the order of each line's lowest lane. The
    // highest lane naming a word wins.
    function void plan_writes(yws_l1_request item);
      lane_mask_t  left;
      line_t       line;
      yws_l1_write write;
      addr_t       address;

      left = item.performed;
      for (int first = 0; first < NUM_LANES; first++) begin
        if (!left[first]) continue;
        line         = item.address[first][ADDR_W-1:OFFSET_W];
        write        = new();
        write.serial = item.serial;
        write.line   = line;
        write.words  = '0;
        write.data   = '0;
        for (int lane = first; lane < NUM_LANES; lane++) begin
          address = item.address[lane];
          if (!left[lane] || address[ADDR_W-1:OFFSET_W] != line) continue;
          left[lane]                = 1'b0;
          write.words[address[6:2]] = 1'b1;
          write.data[address[6:2]]  = item.req.data[lane];
        end
        if (!write_plan.exists(int'(line))) write_plan[int'(line)] = new();
        write_plan[int'(line)].writes.push_back(write);
        writes_planned++;
        item.writes++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Accept handshake
    // ------------------------------------------------------------------------

    function void accept(l1_accept_t acc, longint cycle);
      yws_l1_request item;
      lane_mask_t    allowed;
      lane_mask_t    taken;

      if (pending.size() == 0) begin
        fail($sformatf(
             "cycle %0d: accept for warp %0d tag %0d with no request outstanding",
             cycle,
             acc.warp,
             acc.tag
             ));
        return;
      end
      item = pending.pop_front();
      accepts++;
      if (first_accept_cycle < 0) first_accept_cycle = cycle;
      last_accept_cycle = cycle;

      // Order and reject mask
      if (acc.warp != item.req.warp || acc.tag != item.req.tag) begin
        fail($sformatf(
             "cycle %0d: accept names warp %0d tag %0d, oldest request is warp %0d tag %0d (cycle %0d)",
             cycle,
             acc.warp,
             acc.tag,
             item.req.warp,
             item.req.tag,
             item.cycle
             ));
      end
      if (cycle < item.cycle + longint'(ACCEPT_DELAY_MIN)) begin
        fail($sformatf(
             "cycle %0d: accept of warp %0d tag %0d %0d cycles after its request",
             cycle,
             acc.warp,
             acc.tag,
             cycle - item.cycle
             ));
      end
      allowed = can_reject(item.op) ? item.performed : '0;
      if ((acc.reject & ~allowed) != '0) begin
        fail($sformatf(
             "cycle %0d: warp %0d tag %0d op %s rejects lanes %h, only %h may be rejected",
             cycle,
             acc.warp,
             acc.tag,
             item.op.name(),
             acc.reject,
             allowed
             ));
      end
      taken = item.req.mask & ~acc.reject;

      // Effects in accept order
      case (item.op)
        OP_ST: begin
          store_global(item);
        end
        OP_ST_SHARED: begin
          store_shared(item);
        end
        OP_FENCE: begin
          if (acks < item.writes_before) begin
            fail($sformatf(
                 "cycle %0d: FENCE of warp %0d accepted with %0d writes acknowledged, %0d decided before it",
                 cycle,
                 acc.warp,
                 acks,
                 item.writes_before
                 ));
          end
          settle_preloads(item.cycle);
        end
        OP_LD, OP_LD_SHARED, OP_LD_BYPASS: begin
          expect_lanes(item, taken, cycle);
          explain_reads(item, taken & item.performed);
        end
        default: begin
        end
      endcase

      take_early(item, acc.reject, cycle);
      check_unexplained(item.serial);
    endfunction

    function void store_global(yws_l1_request item);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (item.performed[lane]) global_word(item.address[lane]).set(item.req.data[lane]);
      end
    endfunction

    function void store_shared(yws_l1_request item);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (item.performed[lane]) shared_word(item.shared_word[lane]).set(item.req.data[lane]);
      end
    endfunction

    function void expect_lanes(yws_l1_request item, lane_mask_t taken, longint cycle);
      yws_l1_lane entry;
      yws_l1_word word;
      int         key;

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!taken[lane]) continue;
        entry               = new();
        entry.serial        = item.serial;
        entry.warp          = item.req.warp;
        entry.tag           = item.req.tag;
        entry.dst           = item.req.dst;
        entry.lane          = lane;
        entry.op            = item.op;
        entry.address       = item.address[lane];
        entry.zero          = item.faulty[lane];
        entry.request_cycle = item.cycle;
        entry.accept_cycle  = cycle;
        if (entry.zero) begin
          entry.known = 1;
          entry.expected.push_back('0);
        end else begin
          word = is_shared(item.op) ? shared_word(item.shared_word[lane]) :
              global_word(entry.address);
          entry.known = word.known;
          entry.expected = word.values;
          if (!word.known && word.initial_open) entry.initial_word = word;
          if (is_global_load(item.op)) need_add(entry.address, 1);
        end

        key = lane_key(entry.warp, entry.tag, lane);
        if (live.exists(key)) begin
          fail($sformatf(
               "cycle %0d: warp %0d tag %0d lane %0d accepted again before its writeback (tag reused)",
               cycle,
               entry.warp,
               entry.tag,
               lane
               ));
        end
        live[key] = entry;
      end
    endfunction

    function void need_add(addr_t address, int count);
      longint key;
      key = sector_key(address);
      if (!need_live.exists(key)) need_live[key] = 0;
      need_live[key] += count;
    endfunction

    // ------------------------------------------------------------------------
    // Writeback handshake
    // ------------------------------------------------------------------------

    function void writeback(l1_wb_t wb, longint cycle);
      int               key;
      yws_l1_early_lane lane_seen;

      if (first_writeback_cycle < 0) first_writeback_cycle = cycle;
      last_writeback_cycle = cycle;
      if (wb.mask == '0) begin
        fail($sformatf(
             "cycle %0d: writeback with no lanes, warp %0d tag %0d", cycle, wb.warp, wb.tag));
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!wb.mask[lane]) continue;
        key = lane_key(wb.warp, wb.tag, lane);
        if (live.exists(key)) begin
          check_lane(live[key], wb.dst, wb.data[lane], cycle);
          finish_lane(key);
        end else if (awaiting_accept(wb.warp, wb.tag, lane)) begin
          lane_seen       = new();
          lane_seen.warp  = wb.warp;
          lane_seen.tag   = wb.tag;
          lane_seen.dst   = wb.dst;
          lane_seen.lane  = lane;
          lane_seen.value = wb.data[lane];
          lane_seen.cycle = cycle;
          early.push_back(lane_seen);
        end else begin
          fail($sformatf(
               "cycle %0d: writeback of warp %0d tag %0d lane %0d, no accepted load owes it",
               cycle,
               wb.warp,
               wb.tag,
               lane
               ));
        end
      end
    endfunction

    function bit awaiting_accept(warp_t warp, tag_t tag, int lane);
      foreach (pending[index]) begin
        if (pending[index].req.warp == warp && pending[index].req.tag == tag && is_load(
                pending[index].op
            ) && pending[index].req.mask[lane]) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function void check_lane(yws_l1_lane entry, dst_t dst, word_t value, longint cycle);
      longint latency;
      string  note;

      if (dst != entry.dst) begin
        fail($sformatf(
             "cycle %0d: warp %0d tag %0d lane %0d written back to dst %0d, expected %0d",
             cycle,
             entry.warp,
             entry.tag,
             entry.lane,
             dst,
             entry.dst
             ));
      end

      if (!entry.known && entry.initial_word != null && entry.initial_word.learned) begin
        entry.known = 1;
        entry.expected.push_back(entry.initial_word.learned_value);
      end

      if (!entry.known) begin
        lanes_unknown++;
      end else if (value_allowed(entry, value)) begin
        lanes_checked++;
      end else if (error_fill_value(entry, value, cycle)) begin
        lanes_error_fill++;
      end else begin
        note = "";
        if (entry.zero) note = " (lane error)";
        fail($sformatf(
             "cycle %0d: warp %0d tag %0d lane %0d %s address %08h%s returned %08h, expected %s",
             cycle,
             entry.warp,
             entry.tag,
             entry.lane,
             entry.op.name(),
             entry.address,
             note,
             value,
             expected_text(
                 entry
             )
             ));
      end

      latency = cycle - entry.request_cycle;
      if (latency_min < 0 || latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_count++;
    endfunction

    function bit value_allowed(yws_l1_lane entry, word_t value);
      foreach (entry.expected[index]) if (entry.expected[index] == value) return 1;
      return 0;
    endfunction

    function string expected_text(yws_l1_lane entry);
      string result;
      result = "";
      foreach (entry.expected[index]) begin
        if (index != 0) result = {result, " or "};
        result = {result, $sformatf("%08h", entry.expected[index])};
      end
      return result;
    endfunction

    // Waiters of a fill with its error bit take the fill's data
    function bit error_fill_value(yws_l1_lane entry, word_t value, longint cycle);
      yws_l1_error_fill fill;
      if (entry.zero || !is_global_load(entry.op)) return 0;
      foreach (error_fills[index]) begin
        fill = error_fills[index];
        if (fill.line == entry.address[ADDR_W-1:OFFSET_W] && fill.sectors[entry.address[6:5]] &&
            fill.cycle >= entry.request_cycle && fill.cycle <= cycle &&
            fill.data[entry.address[6:2]] == value) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function void finish_lane(int key);
      yws_l1_lane entry;
      int         slot;

      entry = live[key];
      live.delete(key);
      if (!entry.zero && is_global_load(entry.op)) need_add(entry.address, -1);
      slot = slot_key(entry.warp, entry.tag);
      if (owed_lanes.exists(slot)) owed_lanes[slot][entry.lane] = 1'b0;
    endfunction

    // Writeback lanes seen in the cycle of their accept, or before it
    function void take_early(yws_l1_request item, lane_mask_t reject, longint cycle);
      yws_l1_early_lane lane_seen;
      int               key;

      for (int index = early.size() - 1; index >= 0; index--) begin
        lane_seen = early[index];
        if (lane_seen.warp != item.req.warp || lane_seen.tag != item.req.tag ||
            !item.req.mask[lane_seen.lane] || !is_load(
                item.op
            )) begin
          continue;
        end
        early.delete(index);
        if (reject[lane_seen.lane]) begin
          fail($sformatf(
               "cycle %0d: warp %0d tag %0d lane %0d written back and rejected",
               cycle,
               lane_seen.warp,
               lane_seen.tag,
               lane_seen.lane
               ));
          continue;
        end
        if (lane_seen.cycle < cycle) begin
          fail($sformatf(
               "cycle %0d: warp %0d tag %0d lane %0d written back in cycle %0d, before its accept",
               cycle,
               lane_seen.warp,
               lane_seen.tag,
               lane_seen.lane,
               lane_seen.cycle
               ));
        end
        key = lane_key(lane_seen.warp, lane_seen.tag, lane_seen.lane);
        if (live.exists(key)) begin
          check_lane(live[key], lane_seen.dst, lane_seen.value, lane_seen.cycle);
          finish_lane(key);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Memory side
    // ------------------------------------------------------------------------

    function void mem_request(l1_mem_req_t req, longint cycle);
      if (req.write) mem_write(req, cycle);
      else mem_read(req, cycle);
    endfunction

    function void mem_write(l1_mem_req_t req, longint cycle);
      yws_l1_write expected;

      if (!write_plan.exists(int'(req.line)) || write_plan[int'(req.line)].writes.size() == 0) begin
        fail($sformatf(
             "cycle %0d: write to line %07h (words %08h) that no store explains",
             cycle,
             req.line,
             req.words
             ));
        return;
      end
      expected = write_plan[int'(req.line)].writes.pop_front();
      if (write_plan[int'(req.line)].writes.size() == 0) write_plan.delete(int'(req.line));
      writes_sent++;
      writes_checked++;
      unacked.push_back(expected);

      if (req.words != expected.words) begin
        fail($sformatf(
             "cycle %0d: write to line %07h has words %08h, the store of request %0d gives %08h",
             cycle,
             req.line,
             req.words,
             expected.serial,
             expected.words
             ));
      end
      for (int word = 0; word < NUM_BANKS; word++) begin
        if (expected.words[word] && req.words[word] && req.data[word] != expected.data[word]) begin
          fail($sformatf(
               "cycle %0d: write to line %07h word %0d carries %08h, expected %08h",
               cycle,
               req.line,
               word,
               req.data[word],
               expected.data[word]
               ));
        end
      end
    endfunction

    // A read must name sectors that some accepted load lane needs. The read
    // can leave before the accept of its load, so it is explained later.
    function void mem_read(l1_mem_req_t req, longint cycle);
      yws_l1_read   read;
      sector_mask_t left;
      longint       key;

      reads_seen++;
      read_line[int'(req.id)] = req.line;
      if (req.sectors == '0) begin
        fail($sformatf("cycle %0d: read of line %07h with no sectors", cycle, req.line));
        return;
      end
      left = '0;
      for (int sector = 0; sector < SECTORS; sector++) begin
        key = longint'({req.line, 2'(sector)});
        if (req.sectors[sector] && !(need_live.exists(key) && need_live[key] > 0))
          left[sector] = 1'b1;
      end
      if (left == '0) return;
      read              = new();
      read.line         = req.line;
      read.sectors      = left;
      read.serial_limit = serial - 1;
      read.cycle        = cycle;
      unexplained.push_back(read);
    endfunction

    function void explain_reads(yws_l1_request item, lane_mask_t lanes);
      addr_t address;
      for (int index = unexplained.size() - 1; index >= 0; index--) begin
        if (item.serial > unexplained[index].serial_limit) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          address = item.address[lane];
          if (lanes[lane] && address[ADDR_W-1:OFFSET_W] == unexplained[index].line) begin
            unexplained[index].sectors[address[6:5]] = 1'b0;
          end
        end
        if (unexplained[index].sectors == '0) unexplained.delete(index);
      end
    endfunction

    // Every request that existed at a read's cycle has been accepted
    function void check_unexplained(int accepted_serial);
      for (int index = unexplained.size() - 1; index >= 0; index--) begin
        if (accepted_serial < unexplained[index].serial_limit) continue;
        fail($sformatf(
             "read of line %07h sectors %b in cycle %0d needed by no accepted load",
             unexplained[index].line,
             unexplained[index].sectors,
             unexplained[index].cycle
             ));
        unexplained.delete(index);
      end
    endfunction

    function void fill(l1_fill_t f, longint cycle);
      yws_l1_error_fill record;
      if (f.error) fills_with_error++;
      if (!f.error || !read_line.exists(int'(f.id))) return;
      record         = new();
      record.line    = read_line[int'(f.id)];
      record.sectors = f.sectors;
      record.data    = f.data;
      record.cycle   = cycle;
      error_fills.push_back(record);
    endfunction

    // Acknowledgements with no write outstanding are the memory's protocol
    // error and count for no write.
    function void ack(logic error, longint cycle);
      if (writes_sent > acks) begin
        acks++;
        if (error) acks_with_error++;
        if (writes_sent == acks) unacked.delete();
      end else begin
        stray_acks++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Queries for stimulus
    // ------------------------------------------------------------------------

    // Lanes of a warp's tag still owed a writeback, rejected lanes included
    function lane_mask_t owed(warp_t warp, tag_t tag);
      int slot;
      slot = slot_key(warp, tag);
      return owed_lanes.exists(slot) ? owed_lanes[slot] : '0;
    endfunction

    // Load requests of a warp's tag that were not resends
    function int fresh(warp_t warp, tag_t tag);
      int slot;
      slot = slot_key(warp, tag);
      return fresh_loads.exists(slot) ? fresh_loads[slot] : 0;
    endfunction

    function int outstanding_requests();
      return pending.size();
    endfunction

    function int outstanding_lanes();
      return live.size();
    endfunction

    function int outstanding_writes();
      int count;
      count = 0;
      foreach (write_plan[line]) count += write_plan[line].writes.size();
      return count;
    endfunction

    function bit idle();
      return pending.size() == 0 && live.size() == 0 && early.size() == 0 &&
          outstanding_writes() == 0;
    endfunction

    // Work the model still waits for, for a report when a run hangs
    function void show();
      int shown;
      $display("  model: %0d requests without accept, %0d lanes owed, %0d writes not sent",
               pending.size(), live.size(), outstanding_writes());
      foreach (pending[index]) begin
        if (index >= 4) break;
        $display("    request warp %0d tag %0d %s mask %h from cycle %0d", pending[index].req.warp,
                 pending[index].req.tag, pending[index].op.name(), pending[index].req.mask,
                 pending[index].cycle);
      end
      shown = 0;
      foreach (live[key]) begin
        if (shown++ >= 8) break;
        $display(
            "    lane warp %0d tag %0d lane %0d %s address %08h, request cycle %0d, accept cycle %0d",
            live[key].warp, live[key].tag, live[key].lane, live[key].op.name(), live[key].address,
            live[key].request_cycle, live[key].accept_cycle);
      end
    endfunction

    // ------------------------------------------------------------------------
    // End of test
    // ------------------------------------------------------------------------

    function void check_end();
      int shown;

      if (pending.size() != 0) begin
        fail($sformatf(
             "%0d requests never accepted, oldest warp %0d tag %0d from cycle %0d",
             pending.size(),
             pending[0].req.warp,
             pending[0].req.tag,
             pending[0].cycle
             ));
      end
      shown = 0;
      foreach (live[key]) begin
        if (shown++ < 8) begin
          fail($sformatf(
               "warp %0d tag %0d lane %0d accepted in cycle %0d never written back",
               live[key].warp,
               live[key].tag,
               live[key].lane,
               live[key].accept_cycle
               ));
        end
      end
      if (live.size() > 8)
        fail($sformatf("%0d accepted load lanes never written back", live.size()));
      foreach (early[index]) begin
        fail($sformatf(
             "warp %0d tag %0d lane %0d written back in cycle %0d, never accepted",
             early[index].warp,
             early[index].tag,
             early[index].lane,
             early[index].cycle
             ));
      end
      foreach (write_plan[line]) begin
        fail($sformatf(
             "%0d writes to line %07h never sent, first from request %0d",
             write_plan[line].writes.size(),
             line,
             write_plan[line].writes[0].serial
             ));
      end
      foreach (unexplained[index]) begin
        fail($sformatf(
             "read of line %07h sectors %b in cycle %0d needed by no accepted load",
             unexplained[index].line,
             unexplained[index].sectors,
             unexplained[index].cycle
             ));
      end
      report();
    endfunction

  endclass

endpackage
