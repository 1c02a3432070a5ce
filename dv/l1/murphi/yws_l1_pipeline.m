-- ============================================================================
-- yws_l1_pipeline.m : L1 tag and PRT pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size
-- ----------------------------------------------------------------------------

const
  WARPS        : 2;
  HOLD_LIMIT   : 2;       -- cycles of one hold
  TIMED        : false;   -- memory and resends on the terms of the bound
  READ_LATENCY : 1;       -- L, read handshake to fill offered, when timed
  RESEND_DELAY : 1;       -- R, reject decision to resend at C, when timed
  LINES        : 3;       -- lines of the one set
  WAYS         : 2;
  SECTORS      : 2;
  SUBSETS      : 4;       -- 2 ** SECTORS
  ENTRIES      : 2;       -- PRT line entries
  RECORDS      : 2;       -- waiter records
  FIFO_DEPTH   : 2;       -- memory request FIFO
  SHAPES       : 4;       -- access shapes, see shape_op
  ACCESSES     : 4;       -- new accesses entering C in one run
  READS        : 2;       -- reads executed by memory and not yet filled
  OWED_MAX     : (RECORDS + 1) * SECTORS;   -- lanes waiting and in flight

  -- Progress bounds. A fill goes alone and first at C, so each outstanding
  -- fill of the acceptance bound's B takes one cycle here.
  PIPE_DEPTH   : 3;       -- C, T1 and T2
  WAIT_BOUND   : (WARPS - 1) * (HOLD_LIMIT + 2) + 2;
  FREE_BOUND   : FIFO_DEPTH + READ_LATENCY + ENTRIES * SECTORS + 2 * RECORDS;
  SERVE_BOUND  : FREE_BOUND + RESEND_DELAY + PIPE_DEPTH;
  ACCEPT_BOUND : WARPS * (HOLD_LIMIT + 2);

type
  warp_t        : scalarset(WARPS);
  line_t        : scalarset(LINES);
  way_t         : 0 .. WAYS - 1;
  sector_t      : 0 .. SECTORS - 1;
  subset_t      : 1 .. SUBSETS - 1;
  shape_t       : 0 .. SHAPES - 1;
  entry_t       : 0 .. ENTRIES - 1;
  record_t      : 0 .. RECORDS - 1;
  count_t       : 0 .. RECORDS;
  depth_t       : 0 .. FIFO_DEPTH;
  slot_t        : 0 .. FIFO_DEPTH - 1;
  read_t        : 0 .. READS - 1;
  owed_t        : 0 .. OWED_MAX;
  value_t       : 0 .. 1;           -- 1 is the one store of a run
  mask_t        : array [sector_t] of boolean;
  data_t        : array [sector_t] of value_t;

  op_t          : enum { OP_LD, OP_ST, OP_LD_BYPASS };
  entry_state_t : enum { ENTRY_FREE, ENTRY_OPEN, ENTRY_CLOSED };
  request_t     : enum { REQUEST_READ, REQUEST_WRITE };
  stage_kind_t  : enum { STAGE_EMPTY, STAGE_ACCESS, STAGE_REPLAY, STAGE_FILL };
  reject_t      : enum { REJECT_NONE, REJECT_ENTRY, REJECT_WAITER, REJECT_WAY,
                         REJECT_CLOSED, REJECT_COMPLETE, REJECT_HELD, REJECT_BYPASS };
  hold_count_t  : 0 .. HOLD_LIMIT - 1;
  wait_count_t  : 0 .. WAIT_BOUND;
  serve_count_t : 0 .. SERVE_BOUND;
  reject_age_t  : 0 .. ACCEPT_BOUND;
  latency_t     : 0 .. READ_LATENCY;
  resend_t      : 0 .. RESEND_DELAY;

  way_rec_t : record
    tag         : line_t;
    valid       : mask_t;
    reserved    : boolean;
    data        : data_t;
  end;

  entry_rec_t : record
    state       : entry_state_t;
    line        : line_t;
    way         : way_t;
    requested   : mask_t;
    arrived     : mask_t;
    list        : array [record_t] of record_t;
    count       : count_t;          -- records in the list
    replayed    : count_t;          -- records sent to C
  end;

  waiter_rec_t : record
    valid       : boolean;
    warp        : warp_t;
    sectors     : mask_t;
    seen        : boolean;          -- checker only, store decided before
  end;

  -- one pipeline register; which fields are defined depends on kind and stage
  stage_rec_t : record
    kind        : stage_kind_t;
    warp        : warp_t;
    op          : op_t;
    line        : line_t;
    sectors     : mask_t;           -- needed, replayed or filled sectors
    entry       : entry_t;
    waiter      : record_t;
    way         : way_t;            -- D1 row
    reads       : mask_t;           -- D1 lanes served from the array
    writes      : mask_t;           -- D1 sectors written
    data        : data_t;           -- D1 write data
    seen        : boolean;          -- checker only
    decided     : boolean;          -- T2 result of an access
    cause       : reject_t;
  end;

  retry_rec_t : record
    valid       : boolean;
    op          : op_t;
    line        : line_t;
    sectors     : mask_t;
    age         : resend_t;         -- cycles since the reject, when timed
  end;

  request_rec_t : record
    kind        : request_t;
    line        : line_t;
    entry       : entry_t;          -- read id
    sectors     : mask_t;
  end;

  read_rec_t : record
    valid       : boolean;
    entry       : entry_t;
    sectors     : mask_t;
    data        : data_t;
    age         : latency_t;        -- cycles since the handshake, when timed
  end;

  store_rec_t : record
    done        : boolean;          -- decided at T2
    warp        : warp_t;
    line        : line_t;
    sectors     : mask_t;
  end;

var
  -- tag unit
  ways          : array [way_t] of way_rec_t;
  plru          : way_t;            -- next victim unless reserved

  -- PRT
  entries       : array [entry_t] of entry_rec_t;
  waiters       : array [record_t] of waiter_rec_t;

  -- pipeline registers
  t1            : stage_rec_t;
  t2            : stage_rec_t;

  -- memory interface
  fifo          : array [slot_t] of request_rec_t;
  fifo_count    : depth_t;

  -- memory
  memory        : array [line_t] of data_t;
  reads         : array [read_t] of read_rec_t;

  -- progress hold
  waiting       : array [warp_t] of boolean;
  hold_active   : boolean;
  holder        : warp_t;           -- last holder between holds
  following     : array [warp_t] of warp_t;   -- turn order, fixed at reset
  hold_count    : hold_count_t;     -- cycles held so far
  hold_slack    : 0 .. 2;           -- cycles left without a hold

  -- requester
  retry         : array [warp_t] of retry_rec_t;

  -- checker
  accesses_left : 0 .. ACCESSES;
  stores_sent   : 0 .. 1;           -- the run has one store
  store         : store_rec_t;
  owed          : array [warp_t] of owed_t;
  wait_cycles   : array [warp_t] of wait_count_t;
  passed        : array [warp_t] of array [warp_t] of boolean;   -- [w][v], v held while w waits
  serve_cycles  : array [warp_t] of serve_count_t;   -- from the first hold, when timed
  reject_cycles : array [warp_t] of reject_age_t;    -- from the first reject, when timed

-- ----------------------------------------------------------------------------
-- Masks
-- ----------------------------------------------------------------------------

function subset_mask(s : subset_t) : mask_t;
var m : mask_t;
var n : 0 .. SUBSETS - 1;
begin
  n := s;
  for k : sector_t do
    m[k] := (n % 2) = 1;
    n := n / 2;
  end;
  return m;
end;

function no_sectors() : mask_t;
var m : mask_t;
begin
  for k : sector_t do m[k] := false; end;
  return m;
end;

function is_empty(m : mask_t) : boolean;
begin
  return forall k : sector_t do !m[k] end;
end;

function is_subset(a : mask_t; b : mask_t) : boolean;
begin
  return forall k : sector_t do a[k] -> b[k] end;
end;

function popcount(m : mask_t) : owed_t;
var n : owed_t;
begin
  n := 0;
  for k : sector_t do
    if m[k] then n := n + 1; end;
  end;
  return n;
end;

function other_way(x : way_t) : way_t;
begin
  return WAYS - 1 - x;
end;

-- Access shapes: LD of sector 0, LD of both sectors, ST of sector 0 and
-- LD_BYPASS of sector 0. A load of both sectors on a line that holds sector 0
-- is the partial miss, and the sector-0 store and bypass leave sector 1 alone.
function shape_op(h : shape_t) : op_t;
begin
  switch h
  case 0, 1: return OP_LD;
  case 2:    return OP_ST;
  else       return OP_LD_BYPASS;
  end;
end;

function shape_sectors(h : shape_t) : mask_t;
begin
  if h = 1 then return subset_mask(3); end;
  return subset_mask(1);
end;

-- ----------------------------------------------------------------------------
-- Tag and PRT lookups
-- ----------------------------------------------------------------------------

-- A way holds a line while it is reserved or has a valid sector.
function present(x : way_t) : boolean;
begin
  return ways[x].reserved | !is_empty(ways[x].valid);
end;

function tag_hit(l : line_t) : boolean;
begin
  return exists x : way_t do present(x) & ways[x].tag = l end;
end;

function hit_way(l : line_t) : way_t;
begin
  for x : way_t do
    if present(x) & ways[x].tag = l then return x; end;
  end;
  error "no way holds the line";
  return 0;
end;

function has_entry(l : line_t) : boolean;
begin
  return exists e : entry_t do
    entries[e].state != ENTRY_FREE & entries[e].line = l
  end;
end;

function entry_of(l : line_t) : entry_t;
begin
  for e : entry_t do
    if entries[e].state != ENTRY_FREE & entries[e].line = l then return e; end;
  end;
  error "no entry holds the line";
  return 0;
end;

function all_arrived(e : entry_t) : boolean;
begin
  return is_subset(entries[e].requested, entries[e].arrived);
end;

function free_entry() : boolean;
begin
  return exists e : entry_t do entries[e].state = ENTRY_FREE end;
end;

function lowest_free_entry() : entry_t;
begin
  for e : entry_t do
    if entries[e].state = ENTRY_FREE then return e; end;
  end;
  error "no free entry";
  return 0;
end;

function free_record() : boolean;
begin
  return exists r : record_t do !waiters[r].valid end;
end;

function lowest_free_record() : record_t;
begin
  for r : record_t do
    if !waiters[r].valid then return r; end;
  end;
  error "no free waiter record";
  return 0;
end;

-- A tag match keeps its own way. Only a tag miss takes the pseudo-LRU way,
-- or the other one when that is reserved.
function way_free(l : line_t) : boolean;
begin
  return tag_hit(l) | !ways[plru].reserved | !ways[other_way(plru)].reserved;
end;

function choose_way(l : line_t) : way_t;
begin
  if tag_hit(l) then
    return hit_way(l);
  end;
  if !ways[plru].reserved then
    return plru;
  end;
  return other_way(plru);
end;

-- ----------------------------------------------------------------------------
-- Progress hold
-- ----------------------------------------------------------------------------

function free_entries() : 0 .. ENTRIES;
var n : 0 .. ENTRIES;
begin
  n := 0;
  for e : entry_t do
    if entries[e].state = ENTRY_FREE then n := n + 1; end;
  end;
  return n;
end;

function free_records() : 0 .. RECORDS;
var n : 0 .. RECORDS;
begin
  n := 0;
  for r : record_t do
    if !waiters[r].valid then n := n + 1; end;
  end;
  return n;
end;

function open_ways() : 0 .. WAYS;
var n : 0 .. WAYS;
begin
  n := 0;
  for x : way_t do
    if !ways[x].reserved then n := n + 1; end;
  end;
  return n;
end;

function any_waiting() : boolean;
begin
  return exists w : warp_t do waiting[w] end;
end;

function resource_reject(cause : reject_t) : boolean;
begin
  return cause = REJECT_ENTRY | cause = REJECT_WAITER | cause = REJECT_WAY;
end;

-- Another warp may not take the last free entry, waiter or way of the set
-- while a hold lasts. The model has one set, which is always the holder's.
function held_from(w : warp_t; needs_entry : boolean; needs_way : boolean) : boolean;
begin
  if !hold_active | holder = w then return false; end;
  return (needs_entry & free_entries() < 2) | free_records() < 2
         | (needs_way & open_ways() < 2);
end;

-- The allocation causes in the order the specification checks them
function allocation_cause(w : warp_t; l : line_t) : reject_t;
begin
  if held_from(w, true, true) then return REJECT_HELD; end;
  if !way_free(l) then return REJECT_WAY; end;
  if !free_entry() then return REJECT_ENTRY; end;
  if !free_record() then return REJECT_WAITER; end;
  return REJECT_NONE;
end;

-- The turn order is one cycle through every warp, kept as the warp that
-- follows each. It stands for increasing warp numbers with the wrap from the
-- last warp to warp 0, and it needs no warp numbers, so the warps stay a
-- scalarset.
function next_holder() : warp_t;
var w : warp_t;
begin
  w := following[holder];
  for n := 1 to WARPS do
    if waiting[w] then return w; end;
    w := following[w];
  end;
  error "no waiting warp for the hold";
  return holder;
end;

-- ----------------------------------------------------------------------------
-- Checker view
-- ----------------------------------------------------------------------------

function newest(l : line_t; k : sector_t) : value_t;
begin
  if store.done then
    if store.line = l & store.sectors[k] then return 1; end;
  end;
  return 0;
end;

procedure check_load(w : warp_t; l : line_t; k : sector_t; v : value_t; seen : boolean);
var ceiling : value_t;
var lowest  : value_t;
begin
  ceiling := 0;
  lowest  := 0;
  if seen then
    if store.line = l & store.sectors[k] then
      ceiling := 1;
      if store.warp = w then lowest := 1; end;
    end;
  end;
  assert v <= ceiling "load returns a younger write";
  assert v >= lowest "load older than its own store";
end;

function waiting_lanes(w : warp_t) : owed_t;
var n : owed_t;
begin
  n := 0;
  for r : record_t do
    if waiters[r].valid then
      if waiters[r].warp = w then n := n + popcount(waiters[r].sectors); end;
    end;
  end;
  return n;
end;

-- ----------------------------------------------------------------------------
-- C arbitration
-- ----------------------------------------------------------------------------

function replay_ready(e : entry_t) : boolean;
begin
  return entries[e].state != ENTRY_FREE & all_arrived(e)
         & entries[e].replayed < entries[e].count;
end;

function any_replay() : boolean;
begin
  return exists e : entry_t do replay_ready(e) end;
end;

function access_at(s : stage_rec_t) : depth_t;
begin
  if s.kind = STAGE_ACCESS then return 1; end;
  return 0;
end;

function warp_busy(w : warp_t) : boolean;
begin
  return (t1.kind = STAGE_ACCESS & t1.warp = w) | (t2.kind = STAGE_ACCESS & t2.warp = w);
end;

-- Every access between C and T2 may enqueue one request, so C counts them
-- against the free FIFO slots.
function fifo_room() : boolean;
begin
  return fifo_count + access_at(t1) + access_at(t2) < FIFO_DEPTH;
end;

function new_access_allowed() : boolean;
begin
  return !any_replay() & fifo_room();
end;

-- ----------------------------------------------------------------------------
-- Memory request FIFO
-- ----------------------------------------------------------------------------

procedure enqueue(kind : request_t; l : line_t; e : entry_t; sectors : mask_t);
begin
  assert fifo_count < FIFO_DEPTH "memory request FIFO overflow";
  fifo[fifo_count].kind    := kind;
  fifo[fifo_count].line    := l;
  fifo[fifo_count].sectors := sectors;
  if kind = REQUEST_READ then
    fifo[fifo_count].entry := e;
  else
    undefine fifo[fifo_count].entry;
  end;
  fifo_count := fifo_count + 1;
end;

procedure add_waiter(e : entry_t; w : warp_t; sectors : mask_t);
var r : record_t;
begin
  r := lowest_free_record();
  waiters[r].valid   := true;
  waiters[r].warp    := w;
  waiters[r].sectors := sectors;
  waiters[r].seen    := store.done;
  assert entries[e].count < RECORDS "waiter list overflow";
  entries[e].list[entries[e].count] := r;
  entries[e].count := entries[e].count + 1;
end;

procedure open_entry(e : entry_t; state : entry_state_t; l : line_t; x : way_t);
begin
  entries[e].state    := state;
  entries[e].line     := l;
  entries[e].way      := x;
  entries[e].arrived  := no_sectors();
  entries[e].count    := 0;
  entries[e].replayed := 0;
  undefine entries[e].list;
end;

procedure take_way(l : line_t; x : way_t);
begin
  assert !ways[x].reserved "reserved way victimized";
  if !(present(x) & ways[x].tag = l) then
    ways[x].tag   := l;
    ways[x].valid := no_sectors();
    undefine ways[x].data;
  end;
  ways[x].reserved := true;
end;

-- ----------------------------------------------------------------------------
-- T2: tag decision, merge, allocation, close, fill and replay updates
-- ----------------------------------------------------------------------------

-- Decisions read the tables as the previous T2 left them, which is the T1
-- read with the T2 write of the same cycle forwarded.
function decide(s : stage_rec_t) : stage_rec_t;
var out     : stage_rec_t;
var l       : line_t;
var w       : warp_t;
var x       : way_t;
var e       : entry_t;
var missing : mask_t;
var fetch   : mask_t;
var cause   : reject_t;
var served  : owed_t;
var entries_before : 0 .. ENTRIES;
var records_before : 0 .. RECORDS;
var ways_before    : 0 .. WAYS;
begin
  undefine out;
  out.kind    := STAGE_EMPTY;
  out.decided := false;

  switch s.kind
  case STAGE_EMPTY:

  case STAGE_FILL:
    e := s.entry;
    if entries[e].state = ENTRY_FREE then
      error "fill for a free entry";
    end;
    x := entries[e].way;
    for k : sector_t do
      if s.sectors[k] then
        if !entries[e].requested[k] | entries[e].arrived[k] then
          error "fill for a sector not requested";
        end;
        entries[e].arrived[k] := true;
        if entries[e].state = ENTRY_OPEN then
          ways[x].valid[k] := true;
        end;
      end;
    end;
    out.kind    := STAGE_FILL;
    out.way     := x;
    out.writes  := s.sectors;
    out.data    := s.data;

  case STAGE_REPLAY:
    e := s.entry;
    assert waiters[s.waiter].valid "replay of a free waiter record";
    out.kind    := STAGE_REPLAY;
    out.warp    := s.warp;
    out.line    := entries[e].line;
    out.way     := entries[e].way;
    out.sectors := s.sectors;
    out.seen    := waiters[s.waiter].seen;
    undefine waiters[s.waiter];
    waiters[s.waiter].valid := false;

    -- the entry and the reservation end with the last replay
    if entries[e].list[entries[e].count - 1] = s.waiter then
      assert entries[e].replayed = entries[e].count "entry retires with replays left";
      ways[entries[e].way].reserved := false;
      undefine entries[e];
      entries[e].state := ENTRY_FREE;
    end;

  case STAGE_ACCESS:
    l      := s.line;
    w      := s.warp;
    cause  := REJECT_NONE;
    entries_before := free_entries();
    records_before := free_records();
    ways_before    := open_ways();
    out.kind   := STAGE_ACCESS;
    out.warp   := w;
    out.line   := l;
    out.reads  := no_sectors();
    out.writes := no_sectors();
    out.seen   := store.done;

    switch s.op
    case OP_ST:
      if has_entry(l) then
        -- write through only, close, and drop the sectors written
        e := entry_of(l);
        entries[e].state := ENTRY_CLOSED;
        for k : sector_t do
          if s.sectors[k] then ways[entries[e].way].valid[k] := false; end;
        end;
      elsif tag_hit(l) then
        x := hit_way(l);
        out.way := x;
        for k : sector_t do
          out.writes[k] := s.sectors[k] & ways[x].valid[k];
          if out.writes[k] then out.data[k] := 1; end;
        end;
      end;
      store.done    := true;
      store.warp    := w;
      store.line    := l;
      store.sectors := s.sectors;
      enqueue(REQUEST_WRITE, l, 0, s.sectors);

    case OP_LD_BYPASS:
      if has_entry(l) then
        cause := REJECT_BYPASS;
      else
        cause := allocation_cause(w, l);
      end;
      if cause = REJECT_NONE then
        x := choose_way(l);
        e := lowest_free_entry();
        take_way(l, x);
        for k : sector_t do
          if s.sectors[k] then ways[x].valid[k] := false; end;
        end;
        open_entry(e, ENTRY_CLOSED, l, x);
        entries[e].requested := s.sectors;
        add_waiter(e, w, s.sectors);
        enqueue(REQUEST_READ, l, e, s.sectors);
        plru := other_way(x);
      end;

    case OP_LD:
      if has_entry(l) then
        e := entry_of(l);
        x := entries[e].way;
        if entries[e].state = ENTRY_CLOSED then
          cause := REJECT_CLOSED;
        elsif is_subset(s.sectors, ways[x].valid) then
          out.way   := x;
          out.reads := s.sectors;
          plru := other_way(x);
        elsif all_arrived(e) then
          cause := REJECT_COMPLETE;
        elsif held_from(w, false, false) then
          cause := REJECT_HELD;
        elsif !free_record() then
          cause := REJECT_WAITER;
        else
          -- merge: lanes on valid sectors now, the rest wait on the entry
          out.way := x;
          for k : sector_t do
            out.reads[k] := s.sectors[k] & ways[x].valid[k];
            missing[k]   := s.sectors[k] & !ways[x].valid[k];
            fetch[k]     := missing[k] & !entries[e].requested[k];
            if fetch[k] then entries[e].requested[k] := true; end;
          end;
          add_waiter(e, w, missing);
          if !is_empty(fetch) then
            enqueue(REQUEST_READ, l, e, fetch);
          end;
          plru := other_way(x);
        end;
      elsif tag_hit(l) & is_subset(s.sectors, ways[hit_way(l)].valid) then
        x := hit_way(l);
        out.way   := x;
        out.reads := s.sectors;
        plru := other_way(x);
      elsif allocation_cause(w, l) != REJECT_NONE then
        cause := allocation_cause(w, l);
      else
        -- allocate: a present tag keeps its way and its valid sectors
        x := choose_way(l);
        e := lowest_free_entry();
        take_way(l, x);
        out.way := x;
        for k : sector_t do
          out.reads[k] := s.sectors[k] & ways[x].valid[k];
          missing[k]   := s.sectors[k] & !ways[x].valid[k];
        end;
        open_entry(e, ENTRY_OPEN, l, x);
        entries[e].requested := missing;
        add_waiter(e, w, missing);
        enqueue(REQUEST_READ, l, e, missing);
        plru := other_way(x);
      end;

      -- a rejected LD still serves its lanes on valid sectors, unless closed
      if cause != REJECT_NONE & cause != REJECT_CLOSED & tag_hit(l) then
        x := hit_way(l);
        out.way := x;
        for k : sector_t do
          out.reads[k] := s.sectors[k] & ways[x].valid[k];
        end;
        if !is_empty(out.reads) then plru := other_way(x); end;
      end;
    end;

    -- lanes accepted, to be written back once
    if s.op != OP_ST then
      if cause = REJECT_NONE then
        served := popcount(s.sectors);
      else
        served := popcount(out.reads);
      end;
      assert owed[w] + served <= OWED_MAX "owed lanes overflow";
      owed[w] := owed[w] + served;
    end;

    -- the last free entry, waiter and way stay with the holder
    if hold_active & holder = w then
      assert !((resource_reject(cause) | cause = REJECT_HELD)
               & free_entries() >= 1 & free_records() >= 1 & open_ways() >= 1)
        "holder rejected with its resources free";
    end;
    if hold_active & holder != w then
      assert free_entries() >= entries_before | free_entries() >= 1
        "another warp took the held entry";
      assert free_records() >= records_before | free_records() >= 1
        "another warp took the held waiter";
      assert open_ways() >= ways_before | open_ways() >= 1
        "another warp took the held way";
    end;

    if is_empty(out.reads) & is_empty(out.writes) then
      -- nothing left for the banks
      undefine out;
      out.kind := STAGE_EMPTY;
      out.warp := w;
    end;
    out.decided := true;
    out.cause   := cause;
  end;

  return out;
end;

-- ----------------------------------------------------------------------------
-- D1: bank reads and writes
-- ----------------------------------------------------------------------------

procedure bank_access(s : stage_rec_t);
begin
  switch s.kind
  case STAGE_EMPTY:

  case STAGE_FILL:
    for k : sector_t do
      if s.writes[k] then ways[s.way].data[k] := s.data[k]; end;
    end;

  case STAGE_ACCESS:
    for k : sector_t do
      if s.writes[k] then ways[s.way].data[k] := s.data[k]; end;
      if s.reads[k] then
        check_load(s.warp, s.line, k, ways[s.way].data[k], s.seen);
      end;
    end;
    assert owed[s.warp] >= popcount(s.reads) "lane written back twice";
    owed[s.warp] := owed[s.warp] - popcount(s.reads);

  case STAGE_REPLAY:
    for k : sector_t do
      if s.sectors[k] then
        check_load(s.warp, s.line, k, ways[s.way].data[k], s.seen);
      end;
    end;
    assert owed[s.warp] >= popcount(s.sectors) "lane written back twice";
    owed[s.warp] := owed[s.warp] - popcount(s.sectors);
  end;
end;

-- ----------------------------------------------------------------------------
-- Idle fields
-- ----------------------------------------------------------------------------

-- Row data is kept only where a valid bit or an arrived fill needs it, and a
-- way that holds no line forgets its tag.
procedure forget_idle();
var keep : boolean;
begin
  for x : way_t do
    for k : sector_t do
      keep := ways[x].valid[k];
      for e : entry_t do
        if entries[e].state != ENTRY_FREE then
          if entries[e].way = x & entries[e].arrived[k] then keep := true; end;
        end;
      end;
      if !keep then undefine ways[x].data[k]; end;
    end;
    if !present(x) then
      undefine ways[x].tag;
      ways[x].valid    := no_sectors();
      ways[x].reserved := false;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Hold update at T2
-- ----------------------------------------------------------------------------

-- A hold may start up to two cycles after the first warp starts waiting or
-- after the previous hold ends. The slack counts the cycles that may still
-- pass without a hold. An expired hold ends HOLD_LIMIT cycles after its start,
-- which is one cycle after its last, so it leaves one more cycle of slack than
-- a hold ended by the holder's decision.
procedure advance_hold(d : stage_rec_t);
var was_waiting : boolean;
var used        : boolean;
begin
  was_waiting := any_waiting();

  -- wait counts, from the flags at the start of the cycle
  for w : warp_t do
    if !waiting[w] then
      wait_cycles[w] := 0;
    elsif !(hold_active & holder = w) & !isundefined(wait_cycles[w]) then
      if wait_cycles[w] < WAIT_BOUND then wait_cycles[w] := wait_cycles[w] + 1; end;
    end;
  end;

  -- the decided warp starts, keeps or stops waiting
  used := false;
  if d.decided then
    waiting[d.warp] := resource_reject(d.cause) | d.cause = REJECT_HELD;
    if !waiting[d.warp] then
      wait_cycles[d.warp] := 0;
      for v : warp_t do passed[d.warp][v] := false; end;
    end;
    used := hold_active & d.warp = holder & !resource_reject(d.cause);
  end;

  -- end by use or by expiry
  if hold_active then
    if used then
      hold_active := false;
      hold_slack  := 1;
    elsif hold_count = HOLD_LIMIT - 1 then
      hold_active := false;
      hold_slack  := 2;
    else
      hold_count := hold_count + 1;
    end;
  elsif was_waiting then
    assert hold_slack > 0 "cycle past the hold's start";
    hold_slack := hold_slack - 1;
  else
    hold_slack := 1;
  end;

  if !hold_active then undefine hold_count; end;
  if hold_active | !any_waiting() then undefine hold_slack; end;
end;

function hold_on_time() : boolean;
begin
  return hold_active | !any_waiting() | hold_slack > 0;
end;

-- ----------------------------------------------------------------------------
-- Progress bounds at T2, when timed
-- ----------------------------------------------------------------------------

-- A warp's counts run until an access of the warp is decided with no lane
-- rejected. The acceptance count starts at the warp's first hold, and the
-- one-line count at its first reject for a resource or the hold.
procedure advance_bounds(d : stage_rec_t);
begin
  for w : warp_t do
    if d.decided & d.warp = w & d.cause = REJECT_NONE then
      undefine serve_cycles[w];
      undefine reject_cycles[w];
    else
      if !isundefined(serve_cycles[w]) then
        serve_cycles[w] := serve_cycles[w] + 1;
      end;
      if !isundefined(reject_cycles[w]) then
        reject_cycles[w] := reject_cycles[w] + 1;
      elsif d.decided & d.warp = w & (resource_reject(d.cause) | d.cause = REJECT_HELD) then
        reject_cycles[w] := 0;
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Memory
-- ----------------------------------------------------------------------------

function free_read() : boolean;
begin
  return exists k : read_t do !reads[k].valid end;
end;

procedure execute_head();
var found : boolean;
var k     : read_t;
begin
  if fifo[0].kind = REQUEST_READ then
    assert free_read() "memory holds more reads than the model";
    found := false;
    for j : read_t do
      if !found & !reads[j].valid then
        found := true;
        k := j;
      end;
    end;
    reads[k].valid   := true;
    reads[k].entry   := fifo[0].entry;
    reads[k].sectors := fifo[0].sectors;
    for j : sector_t do
      if fifo[0].sectors[j] then
        reads[k].data[j] := memory[fifo[0].line][j];
      else
        undefine reads[k].data[j];
      end;
    end;
    if TIMED then reads[k].age := 0; end;
  else
    for j : sector_t do
      if fifo[0].sectors[j] then memory[fifo[0].line][j] := 1; end;
    end;
  end;

  for j : slot_t do
    if j + 1 < fifo_count then fifo[j] := fifo[j + 1]; end;
  end;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

procedure cycle(c : stage_rec_t);
var next_c  : stage_rec_t;
var d       : stage_rec_t;
var e       : entry_t;
var r       : record_t;
var found   : boolean;
begin
  -- C picks the fill offered by memory, else a replay, else the new access
  next_c := c;
  if c.kind = STAGE_EMPTY then
    found := false;
    for k : entry_t do
      if !found & replay_ready(k) then
        found := true;
        e := k;
      end;
    end;
    if found then
      r := entries[e].list[entries[e].replayed];
      entries[e].replayed := entries[e].replayed + 1;
      undefine next_c;
      next_c.kind    := STAGE_REPLAY;
      next_c.entry   := e;
      next_c.waiter  := r;
      next_c.warp    := waiters[r].warp;
      next_c.sectors := waiters[r].sectors;
    end;
  end;

  -- the memory request port is always ready when timed
  if TIMED & fifo_count > 0 then
    execute_head();
  end;

  -- T2 and the D1 of the same access
  d := decide(t2);
  if d.decided & d.cause != REJECT_NONE then
    -- rejected lanes go again before the warp's next access
    retry[d.warp].valid   := true;
    retry[d.warp].op      := t2.op;
    retry[d.warp].line    := t2.line;
    for k : sector_t do
      retry[d.warp].sectors[k] := t2.sectors[k] & !(d.kind = STAGE_ACCESS & d.reads[k]);
    end;
    if TIMED then retry[d.warp].age := 0; end;
  end;
  advance_hold(d);
  if TIMED then advance_bounds(d); end;
  bank_access(d);

  t2 := t1;
  t1 := next_c;

  -- ages of executed reads and waiting resends
  if TIMED then
    for k : read_t do
      if reads[k].valid & reads[k].age < READ_LATENCY then
        reads[k].age := reads[k].age + 1;
      end;
    end;
    for w : warp_t do
      if retry[w].valid & retry[w].age < RESEND_DELAY then
        retry[w].age := retry[w].age + 1;
      end;
    end;
  end;
  forget_idle();
end;

-- ----------------------------------------------------------------------------
-- Timed environment
-- ----------------------------------------------------------------------------

-- When timed, memory offers each fill at most READ_LATENCY cycles after its
-- read's handshake, and C takes it, since C takes a fill first. A rejected
-- warp resends within RESEND_DELAY cycles of the reject, unless C cannot take
-- a new access then. Resends then fall outside the run's count of accesses.
function fill_due() : boolean;
begin
  return TIMED & exists k : read_t do
    reads[k].valid & reads[k].age >= READ_LATENCY
  end;
end;

function retry_due(w : warp_t) : boolean;
begin
  return TIMED & retry[w].valid & retry[w].age >= RESEND_DELAY
         & new_access_allowed() & !warp_busy(w);
end;

function any_retry_due() : boolean;
begin
  return exists w : warp_t do retry_due(w) end;
end;

function forced() : boolean;
begin
  return fill_due() | any_retry_due();
end;

function timed_work() : boolean;
begin
  return TIMED & (fifo_count > 0
                  | (exists k : read_t do reads[k].valid end)
                  | (exists w : warp_t do retry[w].valid end));
end;

ruleset w : warp_t; h : shape_t; l : line_t do
  rule "cycle with a new access"
    accesses_left > 0
    & new_access_allowed()
    & hold_on_time()
    & !warp_busy(w)
    & !retry[w].valid
    & (shape_op(h) = OP_ST -> stores_sent = 0)
    & !forced()
  ==>
  var c : stage_rec_t;
  begin
    undefine c;
    c.kind    := STAGE_ACCESS;
    c.warp    := w;
    c.op      := shape_op(h);
    c.line    := l;
    c.sectors := shape_sectors(h);
    if c.op = OP_ST then stores_sent := 1; end;
    accesses_left := accesses_left - 1;
    cycle(c);
  end;
end;

ruleset w : warp_t do
  rule "cycle with a retry"
    retry[w].valid
    & (TIMED | accesses_left > 0)
    & new_access_allowed()
    & hold_on_time()
    & !warp_busy(w)
    & !fill_due()
    & (retry_due(w) | !any_retry_due())
  ==>
  var c : stage_rec_t;
  begin
    undefine c;
    c.kind    := STAGE_ACCESS;
    c.warp    := w;
    c.op      := retry[w].op;
    c.line    := retry[w].line;
    c.sectors := retry[w].sectors;
    undefine retry[w];
    retry[w].valid := false;
    if !TIMED then accesses_left := accesses_left - 1; end;
    cycle(c);
  end;
end;

-- Cycles pass while a warp waits, so a hold can start and expire.
rule "cycle"
  (t1.kind != STAGE_EMPTY | t2.kind != STAGE_EMPTY | any_replay() | any_waiting()
   | timed_work())
  & hold_on_time()
  & !forced()
==>
var c : stage_rec_t;
begin
  undefine c;
  c.kind := STAGE_EMPTY;
  cycle(c);
end;

-- The fill port has no buffer of its own here: memory offers a fill in the
-- cycle that C takes it, which covers every buffering delay.
ruleset k : read_t do
  rule "cycle with a fill"
    reads[k].valid & hold_on_time()
  ==>
  var c : stage_rec_t;
  begin
    undefine c;
    c.kind    := STAGE_FILL;
    c.entry   := reads[k].entry;
    c.sectors := reads[k].sectors;
    c.data    := reads[k].data;
    undefine reads[k];
    reads[k].valid := false;
    cycle(c);
  end;
end;

-- ----------------------------------------------------------------------------
-- Hold start, between cycles
-- ----------------------------------------------------------------------------

-- The search starts at warp 0 after reset. Any warp may be warp 0, so the
-- first hold goes to any waiting warp, and the order goes on from it.
ruleset h : warp_t do
  rule "hold starts"
    !hold_active & waiting[h] & (isundefined(holder) | h = next_holder())
  ==>
  begin
    for w : warp_t do
      if waiting[w] & w != h then
        assert !passed[w][h] "waiting warp passed over twice";
        passed[w][h] := true;
      end;
    end;
    for v : warp_t do passed[h][v] := false; end;
    undefine wait_cycles[h];
    if TIMED & isundefined(serve_cycles[h]) then serve_cycles[h] := 0; end;
    hold_active := true;
    holder      := h;
    hold_count  := 0;
    undefine hold_slack;
  end;
end;

-- ----------------------------------------------------------------------------
-- Memory, between cycles
-- ----------------------------------------------------------------------------

rule "memory executes"
  !TIMED & fifo_count > 0 & (fifo[0].kind = REQUEST_READ -> free_read())
==>
begin
  execute_head();
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

procedure reset_all();
var first   : warp_t;
var last    : warp_t;
var started : boolean;
begin
  for x : way_t do
    undefine ways[x];
    ways[x].valid    := no_sectors();
    ways[x].reserved := false;
  end;
  plru := 0;

  for e : entry_t do
    undefine entries[e];
    entries[e].state := ENTRY_FREE;
  end;
  for r : record_t do
    undefine waiters[r];
    waiters[r].valid := false;
  end;

  undefine t1;
  t1.kind := STAGE_EMPTY;
  undefine t2;
  t2.kind := STAGE_EMPTY;

  undefine fifo;
  fifo_count := 0;

  for l : line_t do
    for k : sector_t do
      memory[l][k] := 0;
    end;
  end;
  for k : read_t do
    undefine reads[k];
    reads[k].valid := false;
  end;

  for w : warp_t do
    waiting[w] := false;
    undefine retry[w];
    retry[w].valid := false;
  end;
  hold_active := false;
  started := false;
  for w : warp_t do
    if started then
      following[last] := w;
    else
      first   := w;
      started := true;
    end;
    last := w;
  end;
  following[last] := first;
  undefine holder;
  undefine hold_count;
  undefine hold_slack;

  accesses_left := ACCESSES;
  stores_sent := 0;
  undefine store;
  store.done := false;
  for w : warp_t do
    owed[w]         := 0;
    wait_cycles[w]  := 0;
    for v : warp_t do passed[w][v] := false; end;
    undefine serve_cycles[w];
    undefine reject_cycles[w];
  end;
end;

startstate "reset"
begin
  reset_all();
end;

-- A drained run starts again, so its last state is no deadlock. Rejected
-- lanes that the run has no access left to send again are dropped, except
-- when timed, where resends fall outside the count and are all sent first.
rule "restart"
  accesses_left = 0 & t1.kind = STAGE_EMPTY & t2.kind = STAGE_EMPTY
  & fifo_count = 0 & !(exists k : read_t do reads[k].valid end)
  & (forall e : entry_t do entries[e].state = ENTRY_FREE end)
  & !timed_work()
==>
begin
  reset_all();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "line in two ways"
  !(present(0) & present(1) & ways[0].tag = ways[1].tag);

invariant "line in two entries"
  forall e : entry_t do forall f : entry_t do
    (e < f & entries[e].state != ENTRY_FREE & entries[f].state != ENTRY_FREE)
      -> entries[e].line != entries[f].line
  end end;

invariant "way reserved exactly by its entry"
  forall x : way_t do
    ways[x].reserved
      = (exists e : entry_t do entries[e].state != ENTRY_FREE & entries[e].way = x end)
  end;

invariant "entry line matches its way"
  forall e : entry_t do
    entries[e].state != ENTRY_FREE ->
      (ways[entries[e].way].reserved & ways[entries[e].way].tag = entries[e].line)
  end;

invariant "open entry marks arrived sectors valid"
  forall e : entry_t do
    entries[e].state = ENTRY_OPEN ->
      is_subset(entries[e].arrived, ways[entries[e].way].valid)
  end;

invariant "valid sector holds the newest write"
  forall x : way_t do forall k : sector_t do
    ways[x].valid[k] -> ways[x].data[k] = newest(ways[x].tag, k)
  end end;

invariant "waiter record on a live list"
  forall r : record_t do
    waiters[r].valid ->
      (exists e : entry_t do
         entries[e].state != ENTRY_FREE
         & exists j : record_t do j < entries[e].count & entries[e].list[j] = r end
       end)
  end;

invariant "accepted lanes owed match waiter records"
  forall w : warp_t do
    owed[w] = waiting_lanes(w)
  end;

invariant "hold kept by a warp that does not wait"
  hold_active -> waiting[holder];

invariant "waiting warp without the hold past the bound"
  forall w : warp_t do
    isundefined(wait_cycles[w]) | wait_cycles[w] < WAIT_BOUND
  end;

invariant "kept resources not free within the bound of the hold's start"
  (TIMED & hold_active & hold_count >= FREE_BOUND)
    -> (free_entries() >= 1 & free_records() >= 1 & open_ways() >= 1);

invariant "holder not accepted within the acceptance bound"
  forall w : warp_t do
    isundefined(serve_cycles[w]) | serve_cycles[w] < SERVE_BOUND
  end;

invariant "rejected access not accepted within the bound for one line"
  forall w : warp_t do
    isundefined(reject_cycles[w]) | reject_cycles[w] < ACCEPT_BOUND
  end;
