-- ============================================================================
-- yws_l1_messages.m : L1 line protocol, messages and data
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size
-- ----------------------------------------------------------------------------

const
  WARPS      : 2;
  SECTORS    : 2;
  SUBSETS    : 4;       -- 2 ** SECTORS
  RECORDS    : 2;       -- waiter records
  STORES     : 2;       -- stores in one run, each a new version
  FIFO_DEPTH : 2;       -- memory request FIFO
  READS      : 2;       -- reads executed by memory and not yet filled

type
  warp_t        : scalarset(WARPS);
  sector_t      : 0 .. SECTORS - 1;
  subset_t      : 1 .. SUBSETS - 1;
  record_t      : 0 .. RECORDS - 1;
  version_t     : 0 .. STORES;    -- 0 initial, k written by the k-th store
  depth_t       : 0 .. FIFO_DEPTH;
  slot_t        : 0 .. FIFO_DEPTH - 1;
  read_t        : 0 .. READS - 1;
  mask_t        : array [sector_t] of boolean;
  data_t        : array [sector_t] of version_t;

  op_t          : enum { OP_LD, OP_ST, OP_LD_BYPASS, OP_FENCE };
  entry_state_t : enum { ENTRY_FREE, ENTRY_OPEN, ENTRY_CLOSED };
  request_t     : enum { REQUEST_READ, REQUEST_WRITE };

  -- tag unit outcome of one access
  outcome_t     : enum { OUT_HIT, OUT_MERGE, OUT_ALLOCATE, OUT_ALLOCATE_CLOSED,
                         OUT_REJECT, OUT_STORE, OUT_FENCE };

  request_rec_t : record
    kind        : request_t;
    sectors     : mask_t;
    data        : data_t;         -- write data, read has none
  end;

  read_rec_t : record
    valid       : boolean;
    sectors     : mask_t;
    data        : data_t;         -- taken when the read reaches memory
  end;

  waiter_rec_t : record
    valid       : boolean;
    warp        : warp_t;
    sectors     : mask_t;
    floor       : data_t;         -- checker only, oldest value allowed
    ceiling     : data_t;         -- checker only, newest value allowed
  end;

var
  -- cache state of the line
  tag_present   : boolean;
  valid         : mask_t;
  line_data     : data_t;

  -- PRT entry of the line and its waiters
  entry_state   : entry_state_t;
  requested     : mask_t;
  arrived       : mask_t;
  waiters       : array [record_t] of waiter_rec_t;

  -- memory interface
  fifo          : array [slot_t] of request_rec_t;
  fifo_count    : depth_t;
  write_count   : 0 .. STORES;    -- writes decided and not acknowledged

  -- memory
  memory        : data_t;
  reads         : array [read_t] of read_rec_t;
  acks_owed     : 0 .. STORES;

  -- checker
  stores_done   : version_t;
  newest        : data_t;         -- newest decided write of each sector
  floor         : array [warp_t] of data_t;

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

function is_empty(m : mask_t) : boolean;
begin
  return forall k : sector_t do !m[k] end;
end;

function is_subset(a : mask_t; b : mask_t) : boolean;
begin
  return forall k : sector_t do a[k] -> b[k] end;
end;

function all_arrived() : boolean;
begin
  return is_subset(requested, arrived);
end;

-- ----------------------------------------------------------------------------
-- Tables
-- ----------------------------------------------------------------------------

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

function free_read() : boolean;
begin
  return exists k : read_t do !reads[k].valid end;
end;

function lowest_free_read() : read_t;
begin
  for k : read_t do
    if !reads[k].valid then return k; end;
  end;
  error "no free read slot";
  return 0;
end;

function writes_queued() : depth_t;
var n : depth_t;
begin
  n := 0;
  for k : slot_t do
    if k < fifo_count then
      if fifo[k].kind = REQUEST_WRITE then n := n + 1; end;
    end;
  end;
  return n;
end;

-- ----------------------------------------------------------------------------
-- Tag decision
-- ----------------------------------------------------------------------------

function outcome(op : op_t; needed : mask_t) : outcome_t;
begin
  switch op
  case OP_FENCE:
    return OUT_FENCE;
  case OP_ST:
    return OUT_STORE;
  case OP_LD_BYPASS:
    if entry_state != ENTRY_FREE | !free_record() then
      return OUT_REJECT;
    end;
    return OUT_ALLOCATE_CLOSED;
  else
    -- a closed entry rejects every younger load of its line, hit or miss
    if entry_state = ENTRY_CLOSED then
      return OUT_REJECT;
    end;
    if is_subset(needed, valid) then
      return OUT_HIT;
    end;
    if entry_state = ENTRY_OPEN then
      if all_arrived() | !free_record() then
        return OUT_REJECT;
      end;
      return OUT_MERGE;
    end;
    if !free_record() then
      return OUT_REJECT;
    end;
    return OUT_ALLOCATE;
  end;
end;

-- sectors a decision sends a read for
function read_mask(o : outcome_t; needed : mask_t) : mask_t;
var m : mask_t;
begin
  for k : sector_t do
    switch o
    case OUT_MERGE:
      m[k] := needed[k] & !valid[k] & !requested[k];
    case OUT_ALLOCATE:
      m[k] := needed[k] & !valid[k];
    case OUT_ALLOCATE_CLOSED:
      m[k] := needed[k];
    else
      m[k] := false;
    end;
  end;
  return m;
end;

function enqueues(o : outcome_t; needed : mask_t) : boolean;
begin
  return o = OUT_STORE | !is_empty(read_mask(o, needed));
end;

procedure enqueue(kind : request_t; sectors : mask_t; data : data_t);
begin
  assert fifo_count < FIFO_DEPTH "memory request FIFO overflow";
  fifo[fifo_count].kind    := kind;
  fifo[fifo_count].sectors := sectors;
  for k : sector_t do
    if kind = REQUEST_WRITE & sectors[k] then
      fifo[fifo_count].data[k] := data[k];
    else
      undefine fifo[fifo_count].data[k];
    end;
  end;
  fifo_count := fifo_count + 1;
end;

-- lanes on valid sectors are served at once
procedure serve(w : warp_t; sectors : mask_t);
begin
  for k : sector_t do
    if sectors[k] then
      assert valid[k] "hit on an invalid sector";
      assert line_data[k] >= floor[w][k] "load older than program order allows";
      assert line_data[k] <= newest[k] "load returns a younger write";
    end;
  end;
end;

procedure add_waiter(w : warp_t; sectors : mask_t);
var r : record_t;
begin
  r := lowest_free_record();
  waiters[r].valid   := true;
  waiters[r].warp    := w;
  waiters[r].sectors := sectors;
  for k : sector_t do
    if sectors[k] then
      waiters[r].floor[k]   := floor[w][k];
      waiters[r].ceiling[k] := newest[k];
    else
      undefine waiters[r].floor[k];
      undefine waiters[r].ceiling[k];
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  tag_present := false;
  for k : sector_t do
    valid[k]  := false;
    memory[k] := 0;
    newest[k] := 0;
  end;
  undefine line_data;

  entry_state := ENTRY_FREE;
  undefine requested;
  undefine arrived;
  for r : record_t do
    undefine waiters[r];
    waiters[r].valid := false;
  end;

  undefine fifo;
  fifo_count  := 0;
  write_count := 0;

  for k : read_t do
    undefine reads[k];
    reads[k].valid := false;
  end;
  acks_owed   := 0;
  stores_done := 0;
  for w : warp_t do
    for k : sector_t do
      floor[w][k] := 0;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Access decision, in request order
-- ----------------------------------------------------------------------------

-- A rejected access changes nothing. The warp may send it again or, as far
-- as the line is concerned, anything else, so rejects need no retry state.

ruleset w : warp_t; op : op_t; s : subset_t do
  rule "decide"
    (op = OP_FENCE -> (s = 1 & write_count = 0))
    & (op = OP_ST -> stores_done < STORES)
    & (enqueues(outcome(op, subset_mask(s)), subset_mask(s)) -> fifo_count < FIFO_DEPTH)
    & outcome(op, subset_mask(s)) != OUT_REJECT
  ==>
  var needed  : mask_t;
  var missing : mask_t;
  var served  : mask_t;
  var fetch   : mask_t;
  var data    : data_t;
  var o       : outcome_t;
  begin
    needed := subset_mask(s);
    o      := outcome(op, needed);
    fetch  := read_mask(o, needed);
    undefine data;

    switch o
    case OUT_HIT:
      serve(w, needed);

    case OUT_MERGE, OUT_ALLOCATE:
      for k : sector_t do
        missing[k] := needed[k] & !valid[k];
        served[k]  := needed[k] & valid[k];
      end;
      serve(w, served);
      add_waiter(w, missing);
      if o = OUT_ALLOCATE then
        tag_present := true;
        entry_state := ENTRY_OPEN;
        for k : sector_t do
          requested[k] := false;
          arrived[k]   := false;
        end;
      end;
      for k : sector_t do
        if fetch[k] then requested[k] := true; end;
      end;
      if !is_empty(fetch) then
        enqueue(REQUEST_READ, fetch, data);
      end;

    case OUT_ALLOCATE_CLOSED:
      tag_present := true;
      entry_state := ENTRY_CLOSED;
      for k : sector_t do
        if needed[k] then valid[k] := false; end;
        requested[k] := needed[k];
        arrived[k]   := false;
      end;
      add_waiter(w, needed);
      enqueue(REQUEST_READ, fetch, data);

    case OUT_STORE:
      stores_done := stores_done + 1;
      for k : sector_t do
        if needed[k] then
          data[k]     := stores_done;
          newest[k]   := stores_done;
          floor[w][k] := stores_done;
          if entry_state != ENTRY_FREE then
            valid[k] := false;
          elsif valid[k] then
            line_data[k] := stores_done;
          end;
        end;
      end;
      if entry_state != ENTRY_FREE then
        entry_state := ENTRY_CLOSED;
      end;
      write_count := write_count + 1;
      enqueue(REQUEST_WRITE, needed, data);

    case OUT_FENCE:
      -- every decided write is acknowledged, so memory holds the newest values
      for k : sector_t do
        assert memory[k] = newest[k] "FENCE passes an unacknowledged write";
        floor[w][k] := newest[k];
        valid[k]    := false;
      end;
      if entry_state = ENTRY_OPEN then
        entry_state := ENTRY_CLOSED;
      end;

    else
      error "reject reached the decision";
    end;

    -- drop data the line no longer needs
    if entry_state = ENTRY_FREE then
      for k : sector_t do
        if !valid[k] then undefine line_data[k]; end;
      end;
      tag_present := tag_present & !is_empty(valid);
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Memory
-- ----------------------------------------------------------------------------

-- Requests of the line are executed in arrival order. A read takes its data
-- here, not when its fill is sent.
rule "memory executes"
  fifo_count > 0 & (fifo[0].kind = REQUEST_READ -> free_read())
==>
var k : read_t;
begin
  if fifo[0].kind = REQUEST_READ then
    k := lowest_free_read();
    reads[k].valid   := true;
    reads[k].sectors := fifo[0].sectors;
    for j : sector_t do
      if fifo[0].sectors[j] then
        reads[k].data[j] := memory[j];
      else
        undefine reads[k].data[j];
      end;
    end;
  else
    for j : sector_t do
      if fifo[0].sectors[j] then memory[j] := fifo[0].data[j]; end;
    end;
    acks_owed := acks_owed + 1;
  end;

  for j : slot_t do
    if j + 1 < fifo_count then fifo[j] := fifo[j + 1]; end;
  end;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;

-- ----------------------------------------------------------------------------
-- Fills, in any order between reads
-- ----------------------------------------------------------------------------

ruleset k : read_t do
  rule "fill"
    reads[k].valid
  ==>
  begin
    if entry_state = ENTRY_FREE then
      error "fill for a free entry";
    end;
    for j : sector_t do
      if reads[k].sectors[j] then
        if !requested[j] | arrived[j] then
          error "fill for a sector not requested";
        end;
        arrived[j]   := true;
        line_data[j] := reads[k].data[j];
        if entry_state = ENTRY_OPEN then
          valid[j] := true;
        end;
      end;
    end;
    undefine reads[k];
    reads[k].valid := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- Write acknowledgements, not ordered against fills
-- ----------------------------------------------------------------------------

rule "write acknowledge"
  acks_owed > 0
==>
begin
  if write_count = 0 then
    error "write acknowledgement with none outstanding";
  end;
  write_count := write_count - 1;
  acks_owed   := acks_owed - 1;
end;

-- ----------------------------------------------------------------------------
-- Replay and retire
-- ----------------------------------------------------------------------------

ruleset r : record_t do
  rule "replay"
    waiters[r].valid & entry_state != ENTRY_FREE & all_arrived()
  ==>
  begin
    for k : sector_t do
      if waiters[r].sectors[k] then
        assert arrived[k] "replay of a sector not filled";
        assert line_data[k] >= waiters[r].floor[k] "load older than program order allows";
        assert line_data[k] <= waiters[r].ceiling[k] "load returns a younger write";
      end;
    end;
    undefine waiters[r];
    waiters[r].valid := false;

    -- the entry and the reservation end after the last replay
    if !(exists q : record_t do waiters[q].valid end) then
      entry_state := ENTRY_FREE;
      undefine requested;
      undefine arrived;
      for k : sector_t do
        if !valid[k] then undefine line_data[k]; end;
      end;
      tag_present := !is_empty(valid);
    end;
  end;
end;

-- A miss of another line in the set may take the way while it is not reserved.
rule "evict"
  tag_present & entry_state = ENTRY_FREE
==>
begin
  tag_present := false;
  for k : sector_t do
    valid[k] := false;
  end;
  undefine line_data;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "valid sector holds the newest write"
  forall k : sector_t do valid[k] -> line_data[k] = newest[k] end;

invariant "valid sectors only on a present tag"
  !is_empty(valid) -> tag_present;

invariant "entry reserves the line"
  entry_state != ENTRY_FREE -> tag_present;

invariant "waiter without an entry"
  (exists r : record_t do waiters[r].valid end) = (entry_state != ENTRY_FREE);

invariant "arrived sectors were requested"
  entry_state != ENTRY_FREE -> is_subset(arrived, requested);

invariant "open entry marks arrived sectors valid"
  entry_state = ENTRY_OPEN -> is_subset(arrived, valid);

invariant "waiter sectors requested"
  forall r : record_t do
    waiters[r].valid -> is_subset(waiters[r].sectors, requested)
  end;

invariant "write count matches writes in flight"
  write_count = writes_queued() + acks_owed;

liveness "entry retires"
  entry_state = ENTRY_FREE;

liveness "writes acknowledged"
  write_count = 0;
