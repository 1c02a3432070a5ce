-- ============================================================================
-- yws_ldst_replay.m : LDST accept, replay, writeback and release
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size
-- ----------------------------------------------------------------------------

const
  WARPS        : 2;
  UNITS        : 2;
  LANES        : 2;
  SUBSETS      : 4;       -- 2 ** LANES
  ENTRIES      : 1;       -- pending writes per warp
  REGISTERS    : 1;
  PROGRAM_SIZE : 3;
  FULL_REJECTS : 1;       -- whole-mask rejects the LDST may give one instruction
  RESETS       : 1;

  -- Launch masks start at subset 1 because the dispatcher never launches an
  -- empty mask. Setting this to 0 shows the stranded pending-write entry.
  FIRST_LAUNCH : 1;

type
  warp_t       : 0 .. WARPS - 1;
  unit_t       : 0 .. UNITS - 1;
  lane_t       : 0 .. LANES - 1;
  subset_t     : 0 .. SUBSETS - 1;
  launch_t     : FIRST_LAUNCH .. SUBSETS - 1;
  entry_t      : 0 .. ENTRIES - 1;
  register_t   : 0 .. REGISTERS - 1;
  instr_t      : 0 .. PROGRAM_SIZE - 1;
  pc_t         : 0 .. PROGRAM_SIZE;
  count_t      : 0 .. LANES;
  depth_t      : 0 .. UNITS;
  version_t    : 0 .. PROGRAM_SIZE;     -- 0 unwritten, k + 1 written by instruction k
  mask_t       : array [lane_t] of boolean;

  unit_state_t : enum { UNIT_FREE, UNIT_COLLECT, UNIT_READY, UNIT_WAIT };

  unit_rec_t : record
    state        : unit_state_t;
    warp         : warp_t;
    instr        : instr_t;
    tag          : entry_t;
    mask         : mask_t;
    full_rejects : 0 .. FULL_REJECTS;    -- bound on the LDST
    accepted     : mask_t;               -- checker only
  end;

  entry_rec_t : record
    valid        : boolean;
    reg          : register_t;
    remaining    : count_t;
    instr        : instr_t;              -- checker only
    written      : mask_t;               -- checker only
  end;

  request_rec_t : record
    unit         : unit_t;               -- checker only, the LDST never sees it
    warp         : warp_t;
    instr        : instr_t;
    tag          : entry_t;
    mask         : mask_t;
    full_rejects : 0 .. FULL_REJECTS;    -- bound on the LDST, not a field
    decided      : boolean;
    reject       : mask_t;
  end;

  warp_rec_t : record
    pc           : pc_t;
    mask         : mask_t;
    regs         : array [register_t] of array [lane_t] of version_t;
  end;

var
  warps          : array [warp_t] of warp_rec_t;
  units          : array [unit_t] of unit_rec_t;
  entries        : array [warp_t] of array [entry_t] of entry_rec_t;

  -- block side accept FIFO (unit numbers)
  accept_fifo    : array [depth_t] of unit_t;
  accept_count   : depth_t;

  -- LDST side: requests in order, lanes owed a writeback
  requests       : array [depth_t] of request_rec_t;
  request_count  : depth_t;
  owed           : array [warp_t] of array [entry_t] of mask_t;

  resets_left    : 0 .. RESETS;

-- ----------------------------------------------------------------------------
-- Program
-- ----------------------------------------------------------------------------

-- I0 load r0, I1 store of r0, I2 load r0

function is_load(i : instr_t) : boolean;
begin
  return i != 1;
end;

function reads_reg(i : instr_t) : boolean;
begin
  return i = 1;
end;

function source_reg(i : instr_t) : register_t;
begin
  return 0;
end;

function dest_reg(i : instr_t) : register_t;
begin
  return 0;
end;

-- last instruction before i that writes register r, as a version
function writer_before(i : instr_t; r : register_t) : version_t;
var v : version_t;
begin
  v := 0;
  for k : instr_t do
    if k < i & is_load(k) & dest_reg(k) = r then
      v := k + 1;
    end;
  end;
  return v;
end;

-- ----------------------------------------------------------------------------
-- Masks
-- ----------------------------------------------------------------------------

function subset_mask(s : subset_t) : mask_t;
var m : mask_t;
var n : subset_t;
begin
  n := s;
  for l : lane_t do
    m[l] := (n % 2) = 1;
    n := n / 2;
  end;
  return m;
end;

function popcount(m : mask_t) : count_t;
var c : count_t;
begin
  c := 0;
  for l : lane_t do
    if m[l] then c := c + 1; end;
  end;
  return c;
end;

function is_empty(m : mask_t) : boolean;
begin
  return forall l : lane_t do !m[l] end;
end;

function is_subset(a : mask_t; b : mask_t) : boolean;
begin
  return forall l : lane_t do a[l] -> b[l] end;
end;

function disjoint(a : mask_t; b : mask_t) : boolean;
begin
  return forall l : lane_t do !(a[l] & b[l]) end;
end;

-- ----------------------------------------------------------------------------
-- Launch and reset
-- ----------------------------------------------------------------------------

procedure launch(w : warp_t; s : launch_t);
begin
  warps[w].pc   := 0;
  warps[w].mask := subset_mask(s);
  for r : register_t do
    for l : lane_t do
      warps[w].regs[r][l] := 0;
    end;
  end;
end;

procedure clear_all();
begin
  for u : unit_t do
    undefine units[u];
    units[u].state := UNIT_FREE;
  end;
  for w : warp_t do
    for e : entry_t do
      undefine entries[w][e];
      entries[w][e].valid := false;
      for l : lane_t do
        owed[w][e][l] := false;
      end;
    end;
  end;
  undefine accept_fifo;
  accept_count := 0;
  undefine requests;
  request_count := 0;
end;

ruleset s0 : launch_t; s1 : launch_t do
  startstate "launch"
  begin
    clear_all();
    resets_left := RESETS;
    launch(0, s0);
    launch(1, s1);
  end;
end;

-- ----------------------------------------------------------------------------
-- Scoreboard view
-- ----------------------------------------------------------------------------

function pending_on(w : warp_t; r : register_t) : boolean;
begin
  return exists e : entry_t do entries[w][e].valid & entries[w][e].reg = r end;
end;

function free_entry(w : warp_t) : boolean;
begin
  return exists e : entry_t do !entries[w][e].valid end;
end;

function lowest_free_entry(w : warp_t) : entry_t;
begin
  for e : entry_t do
    if !entries[w][e].valid then return e; end;
  end;
  error "no free entry";
  return 0;
end;

function holds_unit(w : warp_t) : boolean;
begin
  return exists u : unit_t do
    units[u].state != UNIT_FREE & units[u].warp = w
  end;
end;

function lowest_free_unit() : unit_t;
begin
  for u : unit_t do
    if units[u].state = UNIT_FREE then return u; end;
  end;
  error "no free unit";
  return 0;
end;

-- ----------------------------------------------------------------------------
-- Issue and collection
-- ----------------------------------------------------------------------------

ruleset w : warp_t do
  rule "issue"
    warps[w].pc < PROGRAM_SIZE
    & (exists u : unit_t do units[u].state = UNIT_FREE end)
    & !(reads_reg(warps[w].pc) & pending_on(w, source_reg(warps[w].pc)))
    & !(is_load(warps[w].pc) & (pending_on(w, dest_reg(warps[w].pc)) | !free_entry(w)))
  ==>
  var u : unit_t;
  var e : entry_t;
  var i : instr_t;
  begin
    i := warps[w].pc;
    u := lowest_free_unit();
    units[u].state        := UNIT_COLLECT;
    units[u].warp         := w;
    units[u].instr        := i;
    units[u].mask         := warps[w].mask;
    units[u].full_rejects := 0;
    for l : lane_t do
      units[u].accepted[l] := false;
    end;

    if is_load(i) then
      e := lowest_free_entry(w);
      units[u].tag := e;
      entries[w][e].valid     := true;
      entries[w][e].reg       := dest_reg(i);
      entries[w][e].remaining := popcount(warps[w].mask);
      entries[w][e].instr     := i;
      for l : lane_t do
        entries[w][e].written[l] := false;
      end;
    end;

    warps[w].pc := i + 1;
  end;
end;

-- Operands are read once here and kept across every replay.
ruleset u : unit_t do
  rule "collect"
    units[u].state = UNIT_COLLECT
  ==>
  var w : warp_t;
  var i : instr_t;
  begin
    w := units[u].warp;
    i := units[u].instr;
    if reads_reg(i) then
      for l : lane_t do
        if units[u].mask[l] then
          assert warps[w].regs[source_reg(i)][l] != 0
            "read of an unwritten register";
          assert warps[w].regs[source_reg(i)][l] = writer_before(i, source_reg(i))
            "operand read out of program order";
        end;
      end;
    end;
    units[u].state := UNIT_READY;
  end;
end;

-- ----------------------------------------------------------------------------
-- Dispatch
-- ----------------------------------------------------------------------------

function older_unit_of_warp(u : unit_t) : boolean;
begin
  return exists v : unit_t do
    v != u & units[v].state != UNIT_FREE
    & units[v].warp = units[u].warp & units[v].instr < units[u].instr
  end;
end;

ruleset u : unit_t do
  rule "dispatch"
    units[u].state = UNIT_READY & !older_unit_of_warp(u)
  ==>
  begin
    assert !(exists k : depth_t do k < request_count & requests[k].unit = u end)
      "second request from one unit";
    assert accept_count < UNITS & request_count < UNITS "accept FIFO overflow";

    accept_fifo[accept_count] := u;
    accept_count := accept_count + 1;

    requests[request_count].unit         := u;
    requests[request_count].warp         := units[u].warp;
    requests[request_count].instr        := units[u].instr;
    requests[request_count].mask         := units[u].mask;
    requests[request_count].full_rejects := units[u].full_rejects;
    requests[request_count].decided      := false;
    undefine requests[request_count].reject;
    if is_load(units[u].instr) then
      requests[request_count].tag := units[u].tag;
    else
      undefine requests[request_count].tag;
    end;
    request_count := request_count + 1;

    units[u].state := UNIT_WAIT;
  end;
end;

-- ----------------------------------------------------------------------------
-- LDST: accept decision, in request order
-- ----------------------------------------------------------------------------

function first_undecided() : depth_t;
begin
  for k : depth_t do
    if k < request_count then
      if !requests[k].decided then return k; end;
    end;
  end;
  return UNITS;
end;

ruleset s : subset_t do
  rule "ldst decide"
    first_undecided() < request_count
    & is_subset(subset_mask(s), requests[first_undecided()].mask)
    & (subset_mask(s) = requests[first_undecided()].mask & s != 0
       -> requests[first_undecided()].full_rejects < FULL_REJECTS)
  ==>
  var k : depth_t;
  var u : unit_t;
  var a : mask_t;
  var r : mask_t;
  begin
    k := first_undecided();
    u := requests[k].unit;
    r := subset_mask(s);
    for l : lane_t do
      a[l] := requests[k].mask[l] & !r[l];
    end;

    assert disjoint(a, units[u].accepted) "lane accepted twice";
    for l : lane_t do
      if a[l] then units[u].accepted[l] := true; end;
    end;

    if is_load(requests[k].instr) then
      for l : lane_t do
        if a[l] then
          owed[requests[k].warp][requests[k].tag][l] := true;
        end;
      end;
    end;

    requests[k].decided := true;
    requests[k].reject  := r;
  end;
end;

-- ----------------------------------------------------------------------------
-- Accept response at the block
-- ----------------------------------------------------------------------------

rule "accept"
  request_count > 0 & requests[0].decided
==>
var u : unit_t;
var r : mask_t;
var whole : boolean;
begin
  if accept_count = 0 then
    error "accept with no request outstanding";
  end;
  u := accept_fifo[0];
  assert u = requests[0].unit "accept out of request order";
  assert units[u].state = UNIT_WAIT "accept for a unit not waiting";
  r     := requests[0].reject;
  whole := r = requests[0].mask;

  for k : depth_t do
    if k + 1 < accept_count then accept_fifo[k] := accept_fifo[k + 1]; end;
    if k + 1 < request_count then requests[k] := requests[k + 1]; end;
  end;
  accept_count := accept_count - 1;
  undefine accept_fifo[accept_count];
  request_count := request_count - 1;
  undefine requests[request_count];

  if is_empty(r) then
    assert units[u].accepted = warps[units[u].warp].mask "lane lost at accept";
    undefine units[u];
    units[u].state := UNIT_FREE;
  else
    units[u].mask  := r;
    units[u].state := UNIT_READY;
    if whole then
      units[u].full_rejects := units[u].full_rejects + 1;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Load writeback, any grouping and order
-- ----------------------------------------------------------------------------

ruleset w : warp_t; e : entry_t; s : subset_t do
  rule "writeback"
    s != 0 & is_subset(subset_mask(s), owed[w][e])
  ==>
  var m : mask_t;
  var i : instr_t;
  var r : register_t;
  begin
    m := subset_mask(s);
    if !entries[w][e].valid then
      error "writeback to a free entry";
    end;
    i := entries[w][e].instr;
    r := entries[w][e].reg;
    assert disjoint(m, entries[w][e].written) "lane written twice";
    assert popcount(m) <= entries[w][e].remaining "lanes remaining below zero";

    for l : lane_t do
      if m[l] then
        assert warps[w].regs[r][l] = writer_before(i, r) "write out of program order";
        warps[w].regs[r][l] := i + 1;
        entries[w][e].written[l] := true;
        owed[w][e][l] := false;
      end;
    end;

    entries[w][e].remaining := entries[w][e].remaining - popcount(m);
    if entries[w][e].remaining = 0 then
      assert entries[w][e].written = warps[w].mask "release before every lane written";
      undefine entries[w][e];
      entries[w][e].valid := false;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Drain and relaunch
-- ----------------------------------------------------------------------------

ruleset w : warp_t; s : launch_t do
  rule "relaunch"
    warps[w].pc = PROGRAM_SIZE
    & !holds_unit(w)
    & (forall e : entry_t do !entries[w][e].valid end)
  ==>
  begin
    assert forall e : entry_t do is_empty(owed[w][e]) end "writeback owed after drain";
    launch(w, s);
  end;
end;

-- Every transfer in flight is dropped on both sides.
ruleset s0 : launch_t; s1 : launch_t do
  rule "reset"
    resets_left > 0
    & (request_count > 0 | exists w : warp_t do exists e : entry_t do entries[w][e].valid end end)
  ==>
  begin
    clear_all();
    resets_left := resets_left - 1;
    launch(0, s0);
    launch(1, s1);
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "one request per waiting unit"
  forall u : unit_t do
    (units[u].state = UNIT_WAIT)
    = (exists k : depth_t do k < accept_count & accept_fifo[k] = u end)
  end;

invariant "accept FIFO matches requests"
  accept_count = request_count
  & forall k : depth_t do
      k < accept_count -> accept_fifo[k] = requests[k].unit
    end;

invariant "lanes remaining match lanes unwritten"
  forall w : warp_t do forall e : entry_t do
    entries[w][e].valid ->
      entries[w][e].remaining
        = popcount(warps[w].mask) - popcount(entries[w][e].written)
  end end;

invariant "owed lanes belong to a live entry"
  forall w : warp_t do forall e : entry_t do
    !is_empty(owed[w][e]) ->
      (entries[w][e].valid & disjoint(owed[w][e], entries[w][e].written))
  end end;

ruleset w : warp_t do
  liveness "warp completes" warps[w].pc = PROGRAM_SIZE & !holds_unit(w);
end;

ruleset w : warp_t; e : entry_t do
  liveness "entry released" !entries[w][e].valid;
end;
