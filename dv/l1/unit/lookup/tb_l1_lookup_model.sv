// ============================================================================
// tb_l1_lookup_model.sv : tag and PRT reference model
// ============================================================================

package tb_l1_lookup_model;

  import yws_l1_pkg::*;

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef enum int {
    STATE_FREE,
    STATE_OPEN,
    STATE_CLOSED
  } entry_state_e;

  typedef struct packed {
    warp_t      warp;
    tag_t       tag;
    dst_t       dst;
    lane_mask_t mask;
    lane_bank_t bank;
  } waiter_t;

  // Everything T2 hands on for one cycle
  typedef struct packed {
    l1_dcmd_t       dcmd;
    l1_wcmd_t       wcmd;
    logic           mem_valid;
    l1_mem_req_t    mem;
    logic           slot_return;
    l1_tag_events_t events;
    logic           error_valid;
    l1_error_t      error;
  } t2_out_t;

  // Situations counted for the directed tests
  typedef enum int {
    SEEN_HIT,
    SEEN_PARTIAL_HIT,
    SEEN_ALLOC,
    SEEN_ALLOC_OWN_WAY,
    SEEN_VICTIM_VALID,
    SEEN_MERGE,
    SEEN_MERGE_FETCH,
    SEEN_STORE_HIT,
    SEEN_STORE_CLOSE,
    SEEN_STORE_CLOSE_REPLAY,
    SEEN_BYPASS,
    SEEN_BYPASS_VALID,
    SEEN_FENCE_CLOSE,
    SEEN_FILL,
    SEEN_FILL_ERROR,
    SEEN_FILL_CLOSED,
    SEEN_PROTOCOL,
    SEEN_REPLAY,
    SEEN_RETIRE,
    SEEN_HOLD_START,
    SEEN_HOLD_PASS,
    SEEN_HOLD_TIMEOUT,
    SEEN_HOLD_END,
    SEEN_HOLD_KEPT_ENTRY,
    SEEN_HOLD_KEPT_WAITER,
    SEEN_HOLD_KEPT_WAY,
    SEEN_OTHER_ALLOC_IN_HOLD,
    SEEN_MERGE_WHILE_REPLAY,
    SEEN_SAME_SET_BACK_TO_BACK,
    SEEN_COUNT
  } seen_e;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Builders of accesses and fills. They are class methods so that the
  // simulator keeps one copy of each instead of one per call.
  class stimulus;

    // Tests name sets 0 to 63. With fewer sets the set number wraps and its
    // upper part goes into the tag, so every set number keeps a line of its
    // own.
    static function line_t make_line(int set, int tag_bits);
      int wraps;
      wraps = SETS < 64 ? 64 / SETS : 1;
      return {tag_bits_t'(tag_bits * wraps + set / SETS), set_t'(set % SETS)};
    endfunction

    static function l1_access_t global_access(op_e op, int warp, line_t line, lane_mask_t mask,
                                              lane_bank_t bank);
      l1_access_t access;
      access         = '0;
      access.kind    = ACCESS_GLOBAL;
      access.op      = op;
      access.warp    = warp_t'(warp);
      access.tag     = tag_t'($urandom);
      access.dst     = dst_t'($urandom);
      access.first   = 1'b1;
      access.last    = 1'b1;
      access.mask    = mask;
      access.zero    = ~mask & lane_mask_t'({$urandom, $urandom});
      access.line    = line;
      access.bank    = bank;
      access.sectors = bank_sectors(lane_banks(mask, bank));
      if (op == OP_ST) begin
        access.words = lane_banks(mask, bank);
        for (int b = 0; b < NUM_BANKS; b++) begin
          access.data[b] = access.words[b] ? $urandom : '0;
        end
      end
      return access;
    endfunction

    // Lanes spread evenly over the line's words (lane l on word l at 32
    // lanes), every lane whose word is in the sectors
    static function l1_access_t coalesced(op_e op, int warp, line_t line, sector_mask_t sectors);
      lane_mask_t mask;
      lane_bank_t bank;
      int         step;
      step = NUM_LANES < NUM_BANKS ? NUM_BANKS / NUM_LANES : 1;
      for (int l = 0; l < NUM_LANES; l++) begin
        bank[l] = bank_t'((l * step) % NUM_BANKS);
        mask[l] = sectors[int'(bank[l]) / WORDS_PER_SECTOR];
      end
      return global_access(op, warp, line, mask, bank);
    endfunction

    // Random lanes on random words of the sectors, at least one lane
    static function l1_access_t scattered(op_e op, int warp, line_t line, sector_mask_t sectors);
      lane_mask_t mask;
      lane_bank_t bank;
      int         choices[$];
      for (int s = 0; s < SECTORS; s++) begin
        if (sectors[s]) choices.push_back(s);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        int s = choices[$urandom_range(choices.size()-1)];
        bank[l] = bank_t'(s * WORDS_PER_SECTOR + $urandom_range(WORDS_PER_SECTOR - 1));
        mask[l] = ($urandom_range(3) != 0);
      end
      mask[$urandom_range(NUM_LANES-1)] = 1'b1;
      return global_access(op, warp, line, mask, bank);
    endfunction

    static function l1_access_t shared_access(op_e op, int warp);
      l1_access_t access;
      access       = '0;
      access.kind  = ACCESS_SHARED;
      access.op    = op;
      access.warp  = warp_t'(warp);
      access.tag   = tag_t'($urandom);
      access.dst   = dst_t'($urandom);
      access.first = 1'b1;
      access.last  = 1'b1;
      for (int l = 0; l < NUM_LANES; l++) begin
        access.mask[l] = 1'($urandom_range(1));
        access.bank[l] = bank_t'(l);
        access.row[l]  = shared_row_t'($urandom);
      end
      access.zero = ~access.mask & lane_mask_t'($urandom);
      if (op == OP_ST_SHARED) begin
        access.words = lane_banks(access.mask, access.bank);
        for (int b = 0; b < NUM_BANKS; b++) access.data[b] = access.words[b] ? $urandom : '0;
      end
      return access;
    endfunction

    static function l1_access_t plain_access(access_kind_e kind, op_e op, int warp);
      l1_access_t access;
      access       = '0;
      access.kind  = kind;
      access.op    = op;
      access.warp  = warp_t'(warp);
      access.tag   = tag_t'($urandom);
      access.dst   = dst_t'($urandom);
      access.first = 1'b1;
      access.last  = 1'b1;
      access.zero  = lane_mask_t'($urandom);
      return access;
    endfunction

    static function l1_access_t replay_access(l1_replay_t replay);
      l1_access_t access;
      access             = '0;
      access.kind        = ACCESS_REPLAY;
      access.op          = OP_LD;
      access.warp        = replay.warp;
      access.tag         = replay.tag;
      access.dst         = replay.dst;
      access.mask        = replay.mask;
      access.bank        = replay.bank;
      access.entry       = replay.entry;
      access.replay_row  = replay.row;
      access.replay_last = replay.last;
      return access;
    endfunction

    // Banks an access uses at D1, as the coalescer judges them
    static function bank_mask_t access_banks(l1_access_t access);
      if (access.kind == ACCESS_FENCE || access.kind == ACCESS_NONE) return '0;
      return lane_banks(access.mask, access.bank);
    endfunction

    static function l1_fill_t make_fill(int entry, sector_mask_t sectors, bit error);
      l1_fill_t fill;
      fill.id      = entry_t'(entry);
      fill.sectors = sectors;
      fill.error   = error;
      for (int b = 0; b < NUM_BANKS; b++) fill.data[b] = $urandom;
      return fill;
    endfunction

  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  class lookup_model;

    // Tag array
    tag_bits_t          tags         [         SETS] [WAYS];
    sector_mask_t       valid        [         SETS] [WAYS];
    bit                 reserved     [         SETS] [WAYS];
    bit           [2:0] plru         [         SETS];

    // PRT
    entry_state_e       state        [  PRT_ENTRIES];
    line_t              entry_line   [  PRT_ENTRIES];
    way_t               entry_way    [  PRT_ENTRIES];
    sector_mask_t       requested    [  PRT_ENTRIES];
    sector_mask_t       arrived      [  PRT_ENTRIES];
    waiter_t            waiters      [  PRT_ENTRIES] [   $];
    int                 offered      [  PRT_ENTRIES];
    int                 free_waiters;

    // Waiting warps and progress hold. hold_warp stays the last holder
    // between holds.
    bit                 warp_waiting [    NUM_WARPS];
    set_t               warp_set     [    NUM_WARPS];
    bit                 hold_active;
    warp_t              hold_warp;
    int                 hold_count;
    int                 wait_cycles  [    NUM_WARPS];
    int                 longest_wait;
    warp_t              holders      [            $];

    // Set of the last decided global access, for coverage
    int                 last_set;

    int                 reject_seen  [REJECT_CAUSES];
    int                 seen         [   SEEN_COUNT];

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          tags[s][w]     = '0;
          valid[s][w]    = '0;
          reserved[s][w] = 1'b0;
        end
        plru[s] = '0;
      end
      for (int e = 0; e < PRT_ENTRIES; e++) begin
        state[e]      = STATE_FREE;
        entry_line[e] = '0;
        entry_way[e]  = '0;
        requested[e]  = '0;
        arrived[e]    = '0;
        waiters[e].delete();
        offered[e] = 0;
      end
      free_waiters = WAITERS;
      for (int w = 0; w < NUM_WARPS; w++) begin
        warp_waiting[w] = 1'b0;
        warp_set[w]     = '0;
        wait_cycles[w] = 0;
      end
      hold_active  = 1'b0;
      hold_warp    = warp_t'(NUM_WARPS - 1);
      hold_count   = 0;
      longest_wait = 0;
      holders.delete();
      last_set     = -1;
    endfunction

    // ========================================================================
    // Lookups
    // ========================================================================

    function automatic int way_of(line_t line);
      set_t set = line[SET_W-1:0];
      for (int w = 0; w < WAYS; w++) begin
        if ((reserved[set][w] || valid[set][w] != '0) && tags[set][w] == line[LINE_W-1:SET_W]) begin
          return w;
        end
      end
      return -1;
    endfunction

    function automatic int entry_of(line_t line);
      for (int e = 0; e < PRT_ENTRIES; e++) begin
        if (state[e] != STATE_FREE && entry_line[e] == line) return e;
      end
      return -1;
    endfunction

    function automatic int free_entry();
      for (int e = 0; e < PRT_ENTRIES; e++) begin
        if (state[e] == STATE_FREE) return e;
      end
      return -1;
    endfunction

    function automatic int free_entries();
      int count = 0;
      for (int e = 0; e < PRT_ENTRIES; e++) begin
        if (state[e] == STATE_FREE) count++;
      end
      return count;
    endfunction

    function automatic int open_ways(set_t set);
      int count = 0;
      for (int w = 0; w < WAYS; w++) begin
        if (!reserved[set][w]) count++;
      end
      return count;
    endfunction

    function automatic bit complete(int e);
      return state[e] != STATE_FREE && (requested[e] & ~arrived[e]) == '0;
    endfunction

    // Tree pseudo-LRU. Bit 0 picks the half (1: ways 2 and 3), bit 1 the way
    // in the low half, bit 2 the way in the high half. Reserved ways are
    // skipped.
    function automatic int victim(set_t set);
      bit [3:0] open_way;
      bit       high;
      for (int w = 0; w < WAYS; w++) open_way[w] = !reserved[set][w];
      if (open_way == '0) return -1;
      high = (open_way[2] || open_way[3]) && (plru[set][0] || !(open_way[0] || open_way[1]));
      if (high) return (open_way[3] && (plru[set][2] || !open_way[2])) ? 3 : 2;
      return (open_way[1] && (plru[set][1] || !open_way[0])) ? 1 : 0;
    endfunction

    function automatic void touch(set_t set, int way);
      if (way < 2) begin
        plru[set][0] = 1'b1;
        plru[set][1] = (way == 0);
      end else begin
        plru[set][0] = 1'b0;
        plru[set][2] = (way == 2);
      end
    endfunction

    function automatic sector_mask_t lane_sectors(lane_mask_t lanes, lane_bank_t bank);
      return bank_sectors(lane_banks(lanes, bank));
    endfunction

    function automatic lane_mask_t lanes_on(lane_mask_t lanes, lane_bank_t bank,
                                            sector_mask_t sectors);
      lane_mask_t result = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        result[l] = lanes[l] && sectors[bank[l][BANK_W-1-:2]];
      end
      return result;
    endfunction

    // ========================================================================
    // Replay handshake at C
    // ========================================================================

    // Checks one accepted replay. Returns an empty string when the record is
    // the one expected.
    function automatic string accept_replay(l1_replay_t replay);
      int      e = int'(replay.entry);
      waiter_t expect_waiter;
      if (state[e] == STATE_FREE) return $sformatf("replay of free entry %0d", e);
      if (!complete(e)) return $sformatf("replay of incomplete entry %0d", e);
      if (offered[e] >= waiters[e].size()) return $sformatf("extra replay of entry %0d", e);
      expect_waiter = waiters[e][offered[e]];
      if (replay.warp != expect_waiter.warp || replay.tag != expect_waiter.tag ||
          replay.dst != expect_waiter.dst || replay.mask != expect_waiter.mask) begin
        return $sformatf(
            "replay of entry %0d: warp %0d tag %0d mask %h, expected %0d %0d %h",
            e,
            replay.warp,
            replay.tag,
            replay.mask,
            expect_waiter.warp,
            expect_waiter.tag,
            expect_waiter.mask
        );
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (expect_waiter.mask[l] && replay.bank[l] != expect_waiter.bank[l]) begin
          return $sformatf(
              "replay of entry %0d: lane %0d word %0d, expected %0d",
              e,
              l,
              replay.bank[l],
              expect_waiter.bank[l]
          );
        end
      end
      if (replay.last != (offered[e] == waiters[e].size() - 1)) begin
        return $sformatf(
            "replay of entry %0d: last %0b with %0d of %0d offered",
            e,
            replay.last,
            offered[e] + 1,
            waiters[e].size()
        );
      end
      if (replay.row != {entry_line[e][SET_W-1:0], entry_way[e]}) begin
        return $sformatf("replay of entry %0d: row %0d", e, replay.row);
      end
      offered[e]++;
      return "";
    endfunction

    function automatic bit replay_due();
      for (int e = 0; e < PRT_ENTRIES; e++) begin
        if (complete(e) && offered[e] < waiters[e].size()) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic bit empty();
      for (int e = 0; e < PRT_ENTRIES; e++) begin
        if (state[e] != STATE_FREE) return 1'b0;
      end
      return 1'b1;
    endfunction

    // ========================================================================
    // Progress hold
    // ========================================================================

    // First waiting warp after the last holder, wrapping around, leaving out
    // a warp that stops waiting in this cycle
    function automatic int next_holder(int leaving);
      for (int k = 1; k <= NUM_WARPS; k++) begin
        int w = (int'(hold_warp) + k) % NUM_WARPS;
        if (warp_waiting[w] && w != leaving) return w;
      end
      return -1;
    endfunction

    // Held rejects of another warp where the resource was there but kept
    function automatic void count_kept(bit held_entry, bit held_waiter, bit held_way, set_t set);
      if (held_entry && free_entries() == 1) seen[SEEN_HOLD_KEPT_ENTRY]++;
      if (held_waiter && free_waiters == 1) seen[SEEN_HOLD_KEPT_WAITER]++;
      if (held_way && open_ways(set) == 1) seen[SEEN_HOLD_KEPT_WAY]++;
    endfunction

    // ========================================================================
    // T2
    // ========================================================================

    function automatic t2_out_t decide(bit access_valid, l1_access_t access, bit fill_valid,
                                       l1_fill_t fill);
      t2_out_t       out;
      set_t          set;
      tag_bits_t     line_tag;
      int            way;
      int            entry;
      int            fill_entry;
      sector_mask_t  way_valid;
      sector_mask_t  missing;
      sector_mask_t  fetch;
      lane_mask_t    miss_lanes;
      lane_mask_t    served;
      lane_mask_t    rejected;
      lane_mask_t    waiting;
      bit            is_global;
      bit            resource_reject;
      bit            wait_reject;
      bit            decided;
      bit            other;
      bit            held_entry;
      bit            held_waiter;
      bit            held_way;
      bit            held;
      bit            allocate;
      bit            merge;
      bit            use_way;
      int            use_way_index;
      reject_cause_e cause;
      bit            fill_ok;
      bit            fill_sets_valid;
      set_t          fill_set;
      way_t          fill_way;
      bit            fence;

      out             = '0;
      resource_reject = 1'b0;
      wait_reject     = 1'b0;
      decided         = access_valid && access.kind != ACCESS_REPLAY;
      is_global       = access_valid && access.kind == ACCESS_GLOBAL;
      fence           = access_valid && access.kind == ACCESS_FENCE;
      cause           = REJECT_ENTRY;
      use_way         = 1'b0;
      use_way_index   = 0;

      // Fill, judged on the tables as the previous cycle left them
      fill_ok         = 1'b0;
      fill_sets_valid = 1'b0;
      fill_entry      = int'(fill.id);
      fill_set        = entry_line[fill_entry][SET_W-1:0];
      fill_way        = entry_way[fill_entry];
      if (fill_valid) begin
        if (state[fill_entry] == STATE_FREE || complete(
                fill_entry
            ) || (fill.sectors & ~requested[fill_entry]) != '0 ||
                (fill.sectors & arrived[fill_entry]) != '0) begin
          out.error_valid = 1'b1;
          out.error.cause = ERROR_FILL_PROTOCOL;
          seen[SEEN_PROTOCOL]++;
        end else begin
          fill_ok               = 1'b1;
          fill_sets_valid       = state[fill_entry] == STATE_OPEN && !fill.error;
          out.dcmd.fill         = 1'b1;
          out.dcmd.fill_row     = {fill_set, fill_way};
          out.dcmd.fill_sectors = fill.sectors;
          out.dcmd.fill_data    = fill.data;
          out.events.fill       = 1'b1;
          seen[SEEN_FILL]++;
          if (state[fill_entry] == STATE_CLOSED) seen[SEEN_FILL_CLOSED]++;
          if (fill.error) begin
            out.error_valid   = 1'b1;
            out.error.cause   = ERROR_FILL;
            out.error.address = {entry_line[fill_entry], {OFFSET_W{1'b0}}};
            seen[SEEN_FILL_ERROR]++;
          end
        end
      end

      // Access
      set      = access.line[SET_W-1:0];
      line_tag = access.line[LINE_W-1:SET_W];
      if (access_valid) begin
        out.wcmd.valid = 1'b1;
        out.wcmd.first = access.first;
        out.wcmd.last = access.last;
        out.wcmd.warp = access.warp;
        out.wcmd.tag = access.tag;
        out.wcmd.dst = access.dst;
        out.wcmd.zero = access.first ? access.zero : '0;
        out.wcmd.load  = access.kind == ACCESS_REPLAY || access.op == OP_LD ||
            access.op == OP_LD_SHARED || access.op == OP_LD_BYPASS;
        out.wcmd.replay = access.kind == ACCESS_REPLAY;
      end

      if (is_global) begin
        way       = way_of(access.line);
        entry     = entry_of(access.line);
        way_valid = (way >= 0) ? valid[set][way] : '0;
        if (entry >= 0 && way != int'(entry_way[entry])) begin
          $error("model: entry %0d of line %h is not in way %0d", entry, access.line, way);
        end
        if (last_set == int'(set)) seen[SEEN_SAME_SET_BACK_TO_BACK]++;
        last_set   = int'(set);
        missing    = access.sectors & ~way_valid;
        miss_lanes = lanes_on(access.mask, access.bank, missing);

        // Another warp leaves the holder one entry, one waiter and one way of
        // the holder's recorded set. Held counts as a cause ahead of the others.
        other       = hold_active && access.warp != hold_warp;
        held_waiter = other && free_waiters < 2;
        held_entry  = other && free_entries() < 2;
        held_way    = other && set == warp_set[hold_warp] && open_ways(set) < 2;
        held        = held_waiter || held_entry || held_way;
        served     = '0;
        rejected   = '0;
        waiting    = '0;
        allocate   = 1'b0;
        merge      = 1'b0;
        fetch      = '0;

        case (access.op)
          OP_LD: begin
            out.events.hit  = access.sectors & way_valid;
            out.events.miss = missing;
            if (entry >= 0 && state[entry] == STATE_CLOSED) begin
              rejected = access.mask;
              cause    = REJECT_CLOSED;
            end else if (missing == '0) begin
              served = access.mask;
              seen[SEEN_HIT]++;
            end else if (entry >= 0) begin
              served = access.mask & ~miss_lanes;
              if (complete(entry)) begin
                rejected = miss_lanes;
                cause    = REJECT_COMPLETE;
              end else if (held_waiter) begin
                rejected = miss_lanes;
                cause    = REJECT_HELD;
                if (free_waiters == 1) seen[SEEN_HOLD_KEPT_WAITER]++;
              end else if (free_waiters == 0) begin
                rejected = miss_lanes;
                cause    = REJECT_WAITER;
              end else begin
                merge   = 1'b1;
                waiting = miss_lanes;
                fetch   = missing & ~requested[entry];
              end
            end else begin
              served = access.mask & ~miss_lanes;
              if (held) begin
                rejected = miss_lanes;
                cause    = REJECT_HELD;
                count_kept(held_entry, held_waiter, held_way, set);
              end else if (way < 0 && victim(set) < 0) begin
                rejected = miss_lanes;
                cause    = REJECT_WAY;
              end else if (free_entry() < 0) begin
                rejected = miss_lanes;
                cause    = REJECT_ENTRY;
              end else if (free_waiters == 0) begin
                rejected = miss_lanes;
                cause    = REJECT_WAITER;
              end else begin
                allocate = 1'b1;
                waiting  = miss_lanes;
                fetch    = missing;
              end
            end
            if (served != '0 && missing != '0) seen[SEEN_PARTIAL_HIT]++;
          end

          OP_LD_BYPASS: begin
            if (entry >= 0) begin
              rejected = access.mask;
              cause    = REJECT_BYPASS;
            end else if (held) begin
              rejected = access.mask;
              cause    = REJECT_HELD;
              count_kept(held_entry, held_waiter, held_way, set);
            end else if (way < 0 && victim(set) < 0) begin
              rejected = access.mask;
              cause    = REJECT_WAY;
            end else if (free_entry() < 0) begin
              rejected = access.mask;
              cause    = REJECT_ENTRY;
            end else if (free_waiters == 0) begin
              rejected = access.mask;
              cause    = REJECT_WAITER;
            end else begin
              allocate = 1'b1;
              waiting  = access.mask;
              fetch    = access.sectors;
              seen[SEEN_BYPASS]++;
              if ((way_valid & access.sectors) != '0) seen[SEEN_BYPASS_VALID]++;
            end
          end

          default: begin
            // Store
            sector_mask_t written;
            written       = bank_sectors(access.words);
            out.mem_valid = 1'b1;
            out.mem.write = 1'b1;
            out.mem.line  = access.line;
            out.mem.words = access.words;
            out.mem.data  = access.data;
            if (entry >= 0) begin
              if (complete(entry)) seen[SEEN_STORE_CLOSE_REPLAY]++;
              else seen[SEEN_STORE_CLOSE]++;
              state[entry] = STATE_CLOSED;
              valid[set][entry_way[entry]] &= ~written;
            end else if (way >= 0 && (written & way_valid) != '0) begin
              out.dcmd.write = 1'b1;
              out.dcmd.row   = {set, way_t'(way)};
              out.dcmd.words = access.words & sector_banks(way_valid);
              out.dcmd.data  = access.data;
              seen[SEEN_STORE_HIT]++;
            end
          end
        endcase

        if (rejected != '0) begin
          out.events.reject       = 1'b1;
          out.events.reject_cause = cause;
          reject_seen[cause]++;
          resource_reject = cause == REJECT_WAY || cause == REJECT_ENTRY || cause == REJECT_WAITER;
          wait_reject = resource_reject || cause == REJECT_HELD;
        end
        out.wcmd.reject = rejected;

        if (served != '0) begin
          out.dcmd.read  = 1'b1;
          out.dcmd.lanes = served;
          out.dcmd.row   = {set, way_t'(way)};
          out.dcmd.bank  = access.bank;
          out.wcmd.data  = served;
          use_way        = 1'b1;
          use_way_index  = way;
        end

        if (merge) begin
          out.events.merge = 1'b1;
          seen[SEEN_MERGE]++;
          for (int e = 0; e < PRT_ENTRIES; e++) begin
            if (e != entry && state[e] != STATE_FREE && offered[e] > 0) begin
              seen[SEEN_MERGE_WHILE_REPLAY]++;
            end
          end
          waiters[entry].push_back('{access.warp, access.tag, access.dst, waiting, access.bank});
          free_waiters--;
          requested[entry] |= fetch;
          use_way       = 1'b1;
          use_way_index = way;
          if (fetch != '0) begin
            seen[SEEN_MERGE_FETCH]++;
            out.mem_valid   = 1'b1;
            out.mem.line    = access.line;
            out.mem.sectors = fetch;
            out.mem.id      = entry_t'(entry);
          end
        end

        if (allocate) begin
          int e = free_entry();
          int w = (way >= 0) ? way : victim(set);
          seen[SEEN_ALLOC]++;
          if (other) seen[SEEN_OTHER_ALLOC_IN_HOLD]++;
          if (way >= 0) begin
            seen[SEEN_ALLOC_OWN_WAY]++;
          end else begin
            if (valid[set][w] != '0) seen[SEEN_VICTIM_VALID]++;
            tags[set][w]  = line_tag;
            valid[set][w] = '0;
          end
          if (access.op == OP_LD_BYPASS) valid[set][w] &= ~access.sectors;
          reserved[set][w] = 1'b1;
          state[e]         = (access.op == OP_LD_BYPASS) ? STATE_CLOSED : STATE_OPEN;
          entry_line[e]    = access.line;
          entry_way[e]     = way_t'(w);
          requested[e]     = fetch;
          arrived[e]       = '0;
          offered[e]       = 0;
          waiters[e].delete();
          waiters[e].push_back('{access.warp, access.tag, access.dst, waiting, access.bank});
          free_waiters--;
          use_way         = 1'b1;
          use_way_index   = w;
          out.mem_valid   = 1'b1;
          out.mem.line    = access.line;
          out.mem.sectors = fetch;
          out.mem.id      = entry_t'(e);
        end

        if (use_way) touch(set, use_way_index);
        out.slot_return = !out.mem_valid;
      end

      // Shared access
      if (access_valid && access.kind == ACCESS_SHARED) begin
        out.dcmd.shared     = 1'b1;
        out.dcmd.read       = access.op == OP_LD_SHARED;
        out.dcmd.write      = access.op == OP_ST_SHARED;
        out.dcmd.lanes      = access.mask;
        out.dcmd.bank       = access.bank;
        out.dcmd.shared_row = access.row;
        out.dcmd.words      = access.words;
        out.dcmd.data       = access.data;
        if (access.op == OP_LD_SHARED) out.wcmd.data = access.mask;
      end

      // Replay
      if (access_valid && access.kind == ACCESS_REPLAY) begin
        int e = int'(access.entry);
        out.dcmd.read  = 1'b1;
        out.dcmd.lanes = access.mask;
        out.dcmd.row   = access.replay_row;
        out.dcmd.bank  = access.bank;
        out.wcmd.data  = access.mask;
        free_waiters++;
        seen[SEEN_REPLAY]++;
        if (access.replay_last) begin
          seen[SEEN_RETIRE]++;
          reserved[entry_line[e][SET_W-1:0]][entry_way[e]] = 1'b0;
          state[e] = STATE_FREE;
          waiters[e].delete();
          offered[e] = 0;
        end
      end

      // Fill updates after the access, which never shares its sectors
      if (fill_ok) begin
        arrived[fill_entry] |= fill.sectors;
        if (fill_sets_valid) valid[fill_set][fill_way] |= fill.sectors;
      end

      // Fence
      if (fence) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) valid[s][w] = '0;
        end
        for (int e = 0; e < PRT_ENTRIES; e++) begin
          if (state[e] == STATE_OPEN) begin
            state[e] = STATE_CLOSED;
            seen[SEEN_FENCE_CLOSE]++;
          end
        end
      end

      // Progress hold, one step per cycle, from the waiting warps as the
      // previous cycle left them. Every access but a replay is decided, so any
      // of them can end the hold or a warp's wait.
      if (hold_active) begin
        if (decided && access.warp == hold_warp && !resource_reject) begin
          hold_active = 1'b0;
          seen[SEEN_HOLD_END]++;
        end else if (hold_count == HOLD_LIMIT - 1) begin
          hold_active = 1'b0;
          seen[SEEN_HOLD_TIMEOUT]++;
        end else begin
          hold_count++;
        end
      end else begin
        int next = next_holder(decided && !wait_reject ? int'(access.warp) : -1);
        if (next >= 0) begin
          if (warp_t'(next) != hold_warp) seen[SEEN_HOLD_PASS]++;
          hold_active = 1'b1;
          hold_warp   = warp_t'(next);
          hold_count  = 0;
          holders.push_back(hold_warp);
          seen[SEEN_HOLD_START]++;
        end
      end

      if (decided && int'(access.warp) < NUM_WARPS) begin
        warp_waiting[access.warp] = wait_reject;
        if (wait_reject) warp_set[access.warp] = set;
      end

      for (int w = 0; w < NUM_WARPS; w++) begin
        if (warp_waiting[w] && !(hold_active && int'(hold_warp) == w)) begin
          wait_cycles[w]++;
          if (wait_cycles[w] > longest_wait) longest_wait = wait_cycles[w];
        end else begin
          wait_cycles[w] = 0;
        end
      end

      return out;
    endfunction

  endclass

endpackage
