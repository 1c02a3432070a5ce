-- ============================================================================
-- yws_scoreboard.m : scoreboard fill, issue and release, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size
-- ----------------------------------------------------------------------------

const
  SLOTS        : 2;
  ENTRIES      : 2;
  REGISTERS    : 3;
  LANES        : 2;
  RELEASES     : 4;       -- ENTRIES x LANES

type
  slot_t       : 0 .. SLOTS - 1;
  flight_t     : 0 .. SLOTS;
  entry_t      : 0 .. ENTRIES - 1;
  register_t   : scalarset(REGISTERS);
  count_t      : 0 .. LANES;

  -- micro-op shape: branch without or with a condition, or an operation
  -- reading 0, 1 or 2 registers, without or with a destination
  form_t       : enum { FORM_JUMP, FORM_BRANCH,
                        FORM_OP0, FORM_OP1, FORM_OP2,
                        FORM_OP0_DEST, FORM_OP1_DEST, FORM_OP2_DEST };

  -- stack view of the one unresolved branch
  stack_t      : enum { STACK_IDLE, STACK_TAKEN, STACK_NOT_TAKEN, STACK_REDIRECTED };

  -- stack input in one cycle
  event_t      : enum { EVENT_NONE, EVENT_DONE, EVENT_REDIRECT_DONE, EVENT_REDIRECT };

  uop_rec_t : record
    branch     : boolean;
    reads      : array [register_t] of boolean;
    has_dest   : boolean;
    dest       : register_t;
  end;

  slot_rec_t : record
    valid      : boolean;
    uop        : uop_rec_t;
    deps       : array [entry_t] of boolean;
    wrong_path : boolean;                  -- checker only
  end;

  flight_rec_t : record
    epoch      : boolean;
    slot       : slot_t;
    wrong_path : boolean;                  -- checker only
  end;

  entry_rec_t : record
    valid      : boolean;
    reg        : register_t;
    remaining  : count_t;
  end;

var
  -- instruction buffer
  slots           : array [slot_t] of slot_rec_t;
  head            : slot_t;
  tail            : slot_t;
  flights         : array [slot_t] of flight_rec_t;
  flight_count    : flight_t;
  epoch           : boolean;

  -- pending-write table
  table           : array [entry_t] of entry_rec_t;

  -- fetch response whose micro-op the fetch model has still to choose
  landing         : boolean;
  landing_slot    : slot_t;
  landing_wrong   : boolean;

  -- scheduler and stack
  control_pending : boolean;
  stack           : stack_t;

  -- writes still owed by the pipes, kept apart from the table
  writes          : array [entry_t] of entry_rec_t;

-- ----------------------------------------------------------------------------
-- Micro-op decode
-- ----------------------------------------------------------------------------

function decode(f : form_t; a : register_t; b : register_t; d : register_t) : uop_rec_t;
var u : uop_rec_t;
begin
  for r : register_t do
    u.reads[r] := false;
  end;
  u.branch   := f = FORM_JUMP | f = FORM_BRANCH;
  u.has_dest := f = FORM_OP0_DEST | f = FORM_OP1_DEST | f = FORM_OP2_DEST;
  if u.has_dest then
    u.dest := d;
  else
    undefine u.dest;
  end;
  if f = FORM_BRANCH | f = FORM_OP1 | f = FORM_OP2 | f = FORM_OP1_DEST | f = FORM_OP2_DEST then
    u.reads[a] := true;
  end;
  if f = FORM_OP2 | f = FORM_OP2_DEST then
    u.reads[b] := true;
  end;
  return u;
end;

function touches(u : uop_rec_t; r : register_t) : boolean;
begin
  return u.reads[r] | (u.has_dest & u.dest = r);
end;

-- ----------------------------------------------------------------------------
-- Table view
-- ----------------------------------------------------------------------------

function free_valid() : boolean;
begin
  return exists e : entry_t do !table[e].valid end;
end;

function lowest_free() : entry_t;
begin
  for e : entry_t do
    if !table[e].valid then return e; end;
  end;
  error "no free entry";
  return 0;
end;

function valid_slots() : flight_t;
var n : flight_t;
begin
  n := 0;
  for s : slot_t do
    if slots[s].valid then n := n + 1; end;
  end;
  return n;
end;

function deps_clear(s : slot_t) : boolean;
begin
  return forall e : entry_t do !slots[s].deps[e] end;
end;

function head_ready() : boolean;
begin
  return slots[head].valid & !control_pending & deps_clear(head)
         & (!slots[head].uop.has_dest | free_valid());
end;

function next_slot(s : slot_t) : slot_t;
begin
  return (s + 1) % SLOTS;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  for s : slot_t do
    undefine slots[s];
    slots[s].valid := false;
    undefine flights[s];
  end;
  for e : entry_t do
    undefine table[e];
    table[e].valid := false;
    undefine writes[e];
    writes[e].valid := false;
  end;
  landing         := false;
  undefine landing_slot;
  undefine landing_wrong;
  head            := 0;
  tail            := 0;
  flight_count    := 0;
  epoch           := false;
  control_pending := false;
  stack           := STACK_IDLE;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

-- request   fetch request handshake
-- response  0 none, 1 dropped (stale or beaten by a redirect), 2 fill
-- issue     0 none, c > 0 head issues with c active lanes; a branch
--           issues with 1 when it falls through and 2 when it redirects
-- release   0 none, k > 0 entry (k - 1) / LANES writes (k - 1) % LANES + 1 lanes
-- event     stack input
--
-- The micro-op of a fill is chosen by the "land" rule right after the cycle,
-- against the table the cycle leaves. That table already holds the entry
-- allocated in the cycle and has lost the one released in it.

ruleset request  : boolean;
        response : 0 .. 2;
        issue    : count_t;
        release  : 0 .. RELEASES;
        event    : event_t do
  rule "cycle"
    !landing

    -- fetch request needs a free, unreserved slot
    & (request -> valid_slots() + flight_count < SLOTS)

    -- a dropped response carries nothing of interest
    & (response > 0 -> flight_count > 0)
    & (response = 1 -> (flights[0].epoch != epoch
                        | event = EVENT_REDIRECT_DONE | event = EVENT_REDIRECT))
    & (response = 2 -> (flights[0].epoch = epoch
                        & event != EVENT_REDIRECT_DONE & event != EVENT_REDIRECT))

    -- issue of a ready head, lane count only matters with a destination
    & (issue > 0 -> head_ready())
    & (issue > 1 -> (slots[head].uop.has_dest | slots[head].uop.branch))

    -- release of a pending entry, never below zero
    & (release > 0 -> table[(release - 1) / LANES].valid
                      & (release - 1) % LANES + 1 <= table[(release - 1) / LANES].remaining)

    -- stack completes the branch, redirecting when taken
    & (event = EVENT_NONE | stack != STACK_IDLE)
    & (event = EVENT_DONE -> (stack = STACK_NOT_TAKEN | stack = STACK_REDIRECTED))
    & (event = EVENT_REDIRECT_DONE -> (stack = STACK_TAKEN | stack = STACK_NOT_TAKEN))
    & (event = EVENT_REDIRECT -> (stack = STACK_TAKEN | stack = STACK_NOT_TAKEN))
  ==>
  var taken       : boolean;
  var redirect    : boolean;
  var allocate    : boolean;
  var new_entry   : entry_t;
  var new_reg     : register_t;
  var freed       : boolean;
  var freed_entry : entry_t;
  var count       : count_t;
  var fill        : boolean;
  var fill_slot   : slot_t;
  var fill_wrong  : boolean;
  var other       : slot_t;
  var head_uop    : uop_rec_t;
  begin
    taken    := false;
    redirect := event = EVENT_REDIRECT_DONE | event = EVENT_REDIRECT;
    allocate := false;
    freed    := false;
    fill     := false;
    undefine new_entry;
    undefine new_reg;
    undefine freed_entry;
    undefine fill_slot;
    undefine fill_wrong;
    undefine head_uop;
    other := next_slot(head);

    -- issue checks, against the pipes and not the masks
    if issue > 0 then
      head_uop := slots[head].uop;
      taken    := head_uop.branch & issue = 2;
      assert !slots[head].wrong_path "issue past an unresolved taken branch";
      for e : entry_t do
        if writes[e].valid then
          assert !head_uop.reads[writes[e].reg] "RAW: source written by an older instruction";
          assert !(head_uop.has_dest & head_uop.dest = writes[e].reg)
            "WAW: destination written by an older instruction";
        end;
      end;
      if head_uop.has_dest then
        allocate  := true;
        new_entry := lowest_free();
        new_reg   := head_uop.dest;
      end;
    end;

    -- register-file write and release
    if release > 0 then
      freed_entry := (release - 1) / LANES;
      count       := (release - 1) % LANES + 1;
      assert writes[freed_entry].valid & writes[freed_entry].reg = table[freed_entry].reg
        "release of an entry the pipes do not owe";
      freed := table[freed_entry].remaining = count;
    end;

    -- fetch response
    if response > 0 then
      if response = 2 then
        fill       := true;
        fill_slot  := flights[0].slot;
        fill_wrong := flights[0].wrong_path;
        assert !slots[fill_slot].valid "fill into a valid slot";
      end;
      for k : slot_t do
        if k + 1 < flight_count then flights[k] := flights[k + 1]; end;
      end;
      flight_count := flight_count - 1;
      undefine flights[flight_count];
    end;

    -- ------------------------------------------------------------------------
    -- end of cycle: table
    -- ------------------------------------------------------------------------

    if release > 0 then
      table[freed_entry].remaining  := table[freed_entry].remaining - count;
      writes[freed_entry].remaining := writes[freed_entry].remaining - count;
      if freed then
        undefine table[freed_entry];
        table[freed_entry].valid := false;
        undefine writes[freed_entry];
        writes[freed_entry].valid := false;
      end;
    end;

    -- slot masks: a freed entry clears its bit in both slots
    for s : slot_t do
      if slots[s].valid & freed then
        slots[s].deps[freed_entry] := false;
      end;
    end;

    -- issue: pop the head, allocate, give the other slot the new bit
    if issue > 0 then
      undefine slots[head];
      slots[head].valid := false;
      head := other;

      if allocate then
        table[new_entry].valid      := true;
        table[new_entry].reg        := new_reg;
        table[new_entry].remaining  := issue;
        writes[new_entry].valid     := true;
        writes[new_entry].reg       := new_reg;
        writes[new_entry].remaining := issue;
        if slots[other].valid then
          if touches(slots[other].uop, new_reg) then
            slots[other].deps[new_entry] := true;
          end;
        end;
      end;

      if head_uop.branch then
        control_pending := true;
        if taken then
          stack := STACK_TAKEN;
        else
          stack := STACK_NOT_TAKEN;
        end;
      end;
    end;

    -- fill lands in the next step
    if fill then
      landing       := true;
      landing_slot  := fill_slot;
      landing_wrong := fill_wrong;
    end;

    -- a taken branch makes everything fetched behind it wrong path
    if taken then
      for s : slot_t do
        if slots[s].valid then slots[s].wrong_path := true; end;
      end;
      if fill then
        landing_wrong := true;
      end;
      for k : slot_t do
        if k < flight_count then flights[k].wrong_path := true; end;
      end;
    end;

    -- fetch request reserves the tail slot
    if request then
      flights[flight_count].epoch      := epoch;
      flights[flight_count].slot       := tail;
      flights[flight_count].wrong_path := stack = STACK_TAKEN | taken;
      flight_count := flight_count + 1;
      tail := next_slot(tail);
    end;

    -- redirect: flush both slots, responses in flight go stale
    if redirect then
      for s : slot_t do
        undefine slots[s];
        slots[s].valid := false;
      end;
      epoch := !epoch;
      tail  := head;
      stack := STACK_REDIRECTED;
    end;

    if event = EVENT_DONE | event = EVENT_REDIRECT_DONE then
      control_pending := false;
      stack := STACK_IDLE;
    end;
  end;
end;

-- Fill: compare against valid entries, which here include this cycle's
-- allocation and exclude this cycle's release.
ruleset f : form_t; a : register_t; b : register_t; d : register_t do
  rule "land"
    landing
  ==>
  var uop : uop_rec_t;
  begin
    uop := decode(f, a, b, d);
    slots[landing_slot].valid      := true;
    slots[landing_slot].uop        := uop;
    slots[landing_slot].wrong_path := landing_wrong;
    for e : entry_t do
      slots[landing_slot].deps[e] := table[e].valid & touches(uop, table[e].reg);
    end;
    landing := false;
    undefine landing_slot;
    undefine landing_wrong;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "dependency bits name valid entries"
  forall s : slot_t do forall e : entry_t do
    (slots[s].valid & slots[s].deps[e]) -> table[e].valid
  end end;

invariant "table matches writes owed"
  forall e : entry_t do
    table[e].valid = writes[e].valid
    & (table[e].valid -> (table[e].reg = writes[e].reg
                          & table[e].remaining = writes[e].remaining
                          & table[e].remaining > 0))
  end;

invariant "head holds the oldest micro-op"
  slots[next_slot(head)].valid -> slots[head].valid;

invariant "control pending while a branch is unresolved"
  control_pending = (stack != STACK_IDLE);

invariant "reserved slots are free"
  forall k : slot_t do
    (k < flight_count & flights[k].epoch = epoch) -> !slots[flights[k].slot].valid
  end
  & (landing -> !slots[landing_slot].valid);

-- Every entry is released and the head can issue again, from any state.
liveness "table drains with a ready head"
  head_ready() & forall e : entry_t do !table[e].valid end;
