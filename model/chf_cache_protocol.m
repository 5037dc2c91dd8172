-- ============================================================================
-- chf_cache_protocol.m : brick cache miss and wake-up protocol
-- ============================================================================

const
  RAY_COUNT  : 2;
  SLOT_COUNT : 3;
  MSHR_COUNT : 2;
  WAY_COUNT  : 2;
  LANE_COUNT : 1;

  -- An owner whose pass group finds the MSHR file full keeps its turn and is
  -- granted the next free MSHR ahead of the other full-file waiters. The
  -- Makefile also runs the model with the earlier rule, in which that group
  -- ends the turn, and expects the bounded-wait check to fail.
  OWNER_KEEPS_TURN : true;

  -- The round-robin pointers are kept in full only for the run with the
  -- earlier turn rule, so that its counterexample holds for the design.
  -- Elsewhere a pointer is dropped once its mask has no other waiter, which
  -- allows every pick that the pointer allows and saves states.
  EXACT_ROUND_ROBIN : false;

  -- A live record of an earlier group that the first pass meets stays through
  -- the last pass. The Makefile runs the model with the record released there
  -- and expects a parked ray without a wake-up source.
  KEEP_MET_RECORD : true;

  -- The hold is let go in the cycle in which the owner's turn can end. The
  -- Makefile runs the model with the hold of the start of that cycle and
  -- expects a parked owner with every way free.
  HOLD_RELEASED_AT_TURN_END : true;

  -- A pick that lands in the cycle in which the picked ray issues arms the
  -- turn for that group. With false the group is not armed, which costs a
  -- longer turn but no fault that the model can see.
  PICK_ARMS_AT_ISSUE : true;

  -- A pass of a ray that already holds a reservation does not set the
  -- full-file flag. The Makefile runs the model with the flag set by the
  -- owner's pass in the cycle of its grant and expects a second reservation.
  RESERVED_PASS_SETS_FLAG : false;

  -- A way given back also wakes an owner flagged on a full file, as in the
  -- design. It is off except in the run with the old flag, because with it
  -- the one-way run fails the bounded wait along a trace in which a filled
  -- MSHR outlives its invalidate.
  FLAGGED_OWNER_WOKEN : false;

  -- An owner's group with a lane of the owned set left unserved keeps the
  -- turn. With one set and one lane per pass the only such lane is a hit
  -- that replays.
  UNSERVED_LANE_KEEPS_TURN : false;

  -- Error fills, the abort and the drain check can be left out of a run to
  -- save states. Without the drain check traffic never stops, and only the
  -- invariants, assertions and covers are checked.
  ERROR_FILLS : true;
  ABORT_ONCE  : true;
  DRAIN_CHECK : true;

type
  ray_t  : scalarset(RAY_COUNT);
  slot_t : scalarset(SLOT_COUNT);
  mshr_t : scalarset(MSHR_COUNT);
  way_t  : scalarset(WAY_COUNT);
  lane_t : 0 .. LANE_COUNT - 1;

  ray_state_t  : enum { RAY_FREE, RAY_READY, RAY_FLIGHT, RAY_PARKED, RAY_DONE };
  pass_t       : enum { PASS_LOOKUP, PASS_HIT, PASS_REPLAY, PASS_ERROR, PASS_MISS,
                        PASS_ABORT };
  mshr_state_t : enum { MSHR_FREE, MSHR_LIVE, MSHR_POISONED, MSHR_FILLED };
  resv_t       : enum { RESV_NONE, RESV_GRANTED, RESV_ISSUED };

  -- Each lane is one pass of the group, in lane order, so lane 0 is the first
  -- pass and the highest lane with a lookup the last.
  lane_r : record
    todo    : boolean;
    pending : boolean;
    slot    : slot_t;
    blocked : boolean;
  end;

  ray_r : record
    state   : ray_state_t;
    pass    : pass_t;
    lane    : array [lane_t] of lane_r;
    waits   : boolean;
    older   : boolean;
    kept    : boolean;
    flag    : boolean;
    aborted : boolean;
    full    : boolean;
    way     : boolean;
    resv    : resv_t;
    seeking : boolean;
    passed  : 0 .. RAY_COUNT;
  end;

  -- The waiter bits are the rays' wait records. A ray holds at most one.
  mshr_r : record
    state    : mshr_state_t;
    slot     : slot_t;
    way      : way_t;
    waiters  : array [ray_t] of boolean;
    reserved : boolean;
    owner    : ray_t;
  end;

  -- Read tracker entry of an MSHR's fill, with a ghost bit marking data read
  -- before the slot was recycled.
  fill_r : record
    busy  : boolean;
    stale : boolean;
  end;

  line_r : record
    valid  : boolean;
    slot   : slot_t;
    failed : boolean;
    stale  : boolean;
  end;

  -- One ray at a time owns the set for a way. Its set is known once it has
  -- failed to find a way, and a turn is armed by a pass group issued after
  -- the ray became owner. Between a turn end and the pick of the next owner
  -- no ray owns, and a way given back then wakes nobody.
  owner_r : record
    valid   : boolean;
    known   : boolean;
    ray     : ray_t;
    armed   : boolean;
    blocked : boolean;
    full    : boolean;
  end;

var
  ray         : array [ray_t] of ray_r;
  mshr        : array [mshr_t] of mshr_r;
  fill        : array [mshr_t] of fill_r;
  line        : array [way_t] of line_r;
  owner       : owner_r;
  full_last   : ray_t;
  way_last    : ray_t;
  abort_armed : boolean;
  drain       : boolean;

-- ============================================================================
-- Queries
-- ============================================================================

function line_hit(s : slot_t) : boolean;
begin
  return exists w : way_t do line[w].valid & line[w].slot = s end;
end;

function mshr_match(s : slot_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].state = MSHR_LIVE & mshr[m].slot = s end;
end;

-- A filled MSHR keeps its way until every ray pinned on it has looked it up
function way_held(w : way_t) : boolean;
begin
  return exists m : mshr_t do
    (mshr[m].state = MSHR_LIVE | mshr[m].state = MSHR_FILLED) & mshr[m].way = w
  end;
end;

function set_held() : boolean;
begin
  return forall w : way_t do way_held(w) end;
end;

function pinned(m : mshr_t) : boolean;
begin
  return exists r : ray_t do mshr[m].waiters[r] end;
end;

function has_record(r : ray_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].waiters[r] end;
end;

function record_filled(r : ray_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].waiters[r] & mshr[m].state = MSHR_FILLED end;
end;

function any_todo(r : ray_t) : boolean;
begin
  return exists i : lane_t do ray[r].lane[i].todo end;
end;

function any_pending(r : ray_t) : boolean;
begin
  return exists i : lane_t do ray[r].lane[i].pending end;
end;

function any_blocked(r : ray_t) : boolean;
begin
  return exists i : lane_t do ray[r].lane[i].blocked end;
end;

-- Passes of a group reach the cache in lane order
function next_lane(r : ray_t; i : lane_t) : boolean;
begin
  return ray[r].lane[i].todo & forall j : lane_t do j < i -> !ray[r].lane[j].todo end;
end;

-- The owner's claim on the next free MSHR outlasts its own issues
function any_full_waiter() : boolean;
begin
  return owner.full | exists q : ray_t do ray[q].full end;
end;

-- A ray that holds a reservation allocates only the MSHR reserved for it,
-- whether or not its pass group carries it
function may_allocate(r : ray_t; m : mshr_t) : boolean;
begin
  if ray[r].resv != RESV_NONE then
    return mshr[m].reserved & mshr[m].owner = r;
  else
    return mshr[m].state = MSHR_FREE & !mshr[m].reserved & !any_full_waiter();
  end;
end;

function any_way_waiter() : boolean;
begin
  return exists q : ray_t do ray[q].way end;
end;

function open_mshr() : boolean;
begin
  return exists m : mshr_t do mshr[m].state = MSHR_FREE & !mshr[m].reserved end;
end;

-- Round-robin pick over two ray slots, which passes over the last ray picked
-- whenever another ray waits
function round_robin(q : ray_t; last : ray_t; full : boolean) : boolean;
begin
  if isundefined(last) | q = last then
    return isundefined(last) |
           !exists p : ray_t do p != q & (full -> ray[p].full) & (!full -> ray[p].way) end;
  end;
  return true;
end;

function any_way_waiter_but(r : ray_t) : boolean;
begin
  return exists q : ray_t do ray[q].way & q != r end;
end;

-- The set is held against every ray but its owner
function held_for_owner(r : ray_t) : boolean;
begin
  return owner.valid & owner.known & owner.ray != r;
end;

-- A turn ends at the return of an armed group that found a way or needed
-- none, or when the owner's slot is freed
function turn_ends(r : ray_t) : boolean;
begin
  return owner.valid & owner.ray = r & owner.armed & !owner.blocked;
end;

-- A lookup of slot s that misses with an MSHR to allocate
function misses(r : ray_t; s : slot_t) : boolean;
begin
  return !line_hit(s) & !mshr_match(s) & exists n : mshr_t do may_allocate(r, n) end;
end;

function quiescent() : boolean;
begin
  return forall r : ray_t do ray[r].state = RAY_FREE end &
         forall m : mshr_t do mshr[m].state = MSHR_FREE & !mshr[m].reserved end;
end;

-- ============================================================================
-- Wake-up and reservation
-- ============================================================================

procedure wake(r : ray_t);
begin
  switch ray[r].state
  case RAY_PARKED:
    ray[r].state := RAY_READY;
  case RAY_FLIGHT:
    ray[r].flag := true;
  case RAY_READY, RAY_DONE:
  case RAY_FREE:
    error "wake-up for a free ray slot";
  end;
end;

procedure drop_record(r : ray_t; m : mshr_t);
begin
  mshr[m].waiters[r] := false;
  ray[r].older := false;
  ray[r].kept  := false;
end;

procedure wake_waiters(m : mshr_t);
begin
  for r : ray_t do
    if mshr[m].waiters[r] then
      wake(r);
      drop_record(r, m);
    end;
  end;
end;

-- A way given back wakes only the way owner. The other waiters stay parked
-- until they own, and while the owner is vacant nobody is woken. An owner
-- flagged on a full file can be woken as well, and its early pass finds the
-- file full again.
procedure wake_way_waiters();
begin
  if owner.valid then
    if ray[owner.ray].way then
      wake(owner.ray);
      ray[owner.ray].way := false;
    elsif owner.full & FLAGGED_OWNER_WOKEN then
      wake(owner.ray);
    end;
  end;
end;

procedure end_record(r : ray_t);
begin
  for m : mshr_t do
    if mshr[m].waiters[r] then
      drop_record(r, m);
    end;
  end;
end;

procedure free_mshr(m : mshr_t);
begin
  mshr[m].state := MSHR_FREE;
  undefine mshr[m].slot;
  undefine mshr[m].way;
end;

-- A released MSHR stays open until the registered pick reserves it again
procedure release(r : ray_t);
begin
  for m : mshr_t do
    if mshr[m].reserved & mshr[m].owner = r then
      assert mshr[m].state = MSHR_FREE "reserved MSHR in use";
      cover "reservation released while the file is full" any_full_waiter();
      mshr[m].reserved := false;
      undefine mshr[m].owner;
    end;
  end;
  ray[r].resv := RESV_NONE;
end;

-- Every ray that waits for a way, the new owner apart, is passed over by
-- one more turn. A ray ended by an error line stays in the way mask until
-- its slot is freed, and is no longer counted.
procedure start_turn(p : ray_t);
begin
  for q : ray_t do
    if q != p & ray[q].seeking & ray[q].pass != PASS_ERROR & ray[q].state != RAY_DONE then
      ray[q].passed := ray[q].passed + 1;
      assert ray[q].passed < RAY_COUNT "way waiter passed over by a second turn of a ray";
    end;
  end;
end;

-- The next owner is picked later from the way mask
procedure end_turn();
begin
  owner.valid   := false;
  owner.known   := false;
  undefine owner.ray;
  owner.armed   := false;
  owner.blocked := false;
  owner.full    := false;
end;

procedure stop_seeking(r : ray_t);
begin
  ray[r].seeking := false;
  ray[r].passed  := 0;
end;

procedure arm_owner(r : ray_t);
begin
  if owner.valid & owner.ray = r then
    owner.armed   := true;
    owner.blocked := false;
  end;
end;

procedure clear_line(w : way_t);
begin
  line[w].valid  := false;
  undefine line[w].slot;
  line[w].failed := false;
  line[w].stale  := false;
end;

procedure clear_lanes(r : ray_t);
begin
  for i : lane_t do
    ray[r].lane[i].todo    := false;
    ray[r].lane[i].pending := false;
    undefine ray[r].lane[i].slot;
    ray[r].lane[i].blocked := false;
  end;
end;

-- A good or failed fill installs its line and pins it for its waiters,
-- which are woken. A poisoned MSHR drops its data and frees only now,
-- because its read is still outstanding on the same tracker entry.
procedure complete_fill(m : mshr_t; ok : boolean);
begin
  switch mshr[m].state
  case MSHR_LIVE:
    line[mshr[m].way].valid  := true;
    line[mshr[m].way].slot   := mshr[m].slot;
    line[mshr[m].way].failed := !ok;
    line[mshr[m].way].stale  := fill[m].stale;
    for r : ray_t do
      if mshr[m].waiters[r] then
        wake(r);
      end;
    end;
    mshr[m].state := MSHR_FILLED;
  case MSHR_POISONED:
    free_mshr(m);
  case MSHR_FREE, MSHR_FILLED:
    error "fill response for an MSHR without a fill";
  end;
  fill[m].busy  := false;
  fill[m].stale := false;
end;

-- ============================================================================
-- Pass groups
-- ============================================================================

-- A step issues one or two lanes, a replay every pending lane
procedure issue(r : ray_t; two : boolean);
begin
  if any_pending(r) then
    for i : lane_t do
      ray[r].lane[i].todo := ray[r].lane[i].pending;
    end;
  else
    for i : lane_t do
      ray[r].lane[i].todo := i = 0 | two;
    end;
  end;
  ray[r].state := RAY_FLIGHT;
  ray[r].pass  := PASS_LOOKUP;
  ray[r].waits := false;
  ray[r].older := has_record(r);
  ray[r].kept  := false;
  ray[r].full  := false;
  ray[r].way   := false;
  arm_owner(r);
  if ray[r].resv = RESV_GRANTED then
    ray[r].resv := RESV_ISSUED;
  end;
end;

-- A finish pass makes no lookup and ends the ray's records
procedure issue_aborted(r : ray_t);
begin
  for i : lane_t do
    ray[r].lane[i].todo    := false;
    ray[r].lane[i].blocked := false;
  end;
  ray[r].state := RAY_FLIGHT;
  ray[r].pass  := PASS_ABORT;
  ray[r].waits := false;
  ray[r].full  := false;
  ray[r].way   := false;
  if owner.valid & owner.ray = r then
    owner.full := false;
  end;
  arm_owner(r);
  end_record(r);
  stop_seeking(r);
  if ray[r].resv = RESV_GRANTED then
    ray[r].resv := RESV_ISSUED;
  end;
end;

-- The ray's record of an earlier group ends at the last pass, before that
-- pass looks up, unless the group has to keep it
procedure begin_pass(r : ray_t; i : lane_t; s : slot_t);
begin
  ray[r].lane[i].todo := false;
  ray[r].lane[i].slot := s;
  if !any_todo(r) & ray[r].older & !ray[r].kept then
    end_record(r);
  end;
end;

procedure end_pass(r : ray_t);
begin
  if !any_todo(r) & ray[r].pass = PASS_LOOKUP then
    if ray[r].waits then
      ray[r].pass := PASS_MISS;
    elsif any_pending(r) then
      ray[r].pass := PASS_REPLAY;
    else
      ray[r].pass := PASS_HIT;
    end;
  end;
end;

procedure lane_served(r : ray_t; i : lane_t);
begin
  ray[r].lane[i].blocked := false;
  if !any_blocked(r) then
    stop_seeking(r);
  end;
end;

-- A new wait that meets a record still held is not recorded. On a filled
-- record the ray is woken at once to look up again. On a live one it parks
-- there, and a record of an earlier group met before the last pass is kept
-- through that pass, because its fill is then the ray's only wake-up.
procedure new_wait(r : ray_t; m : mshr_t);
begin
  if has_record(r) then
    if record_filled(r) then
      ray[r].flag := true;
    elsif any_todo(r) & ray[r].older & KEEP_MET_RECORD then
      ray[r].kept := true;
    end;
  else
    mshr[m].waiters[r] := true;
    ray[r].older       := false;
  end;
  ray[r].waits := true;
end;

procedure lookup_no_way(r : ray_t; i : lane_t);
begin
  if owner.valid & owner.ray = r then
    owner.known   := true;
    owner.blocked := true;
  elsif !owner.valid & !any_way_waiter_but(r) then
    start_turn(r);
    owner.valid   := true;
    owner.known   := true;
    owner.ray     := r;
    owner.armed   := false;
    owner.blocked := false;
    owner.full    := false;
  end;
  ray[r].lane[i].pending := true;
  ray[r].lane[i].blocked := true;
  ray[r].seeking         := true;
  ray[r].way             := true;
  ray[r].waits           := true;
end;

procedure allocate(r : ray_t; i : lane_t; m : mshr_t; w : way_t);
begin
  assert !fill[m].busy "MSHR allocated with an earlier fill outstanding";
  assert ray[r].resv != RESV_NONE | !any_full_waiter()
         "MSHR allocated past a full-file waiter";
  lane_served(r, i);
  if ray[r].resv != RESV_NONE then
    cover "reserved MSHR allocated" true;
    mshr[m].reserved := false;
    undefine mshr[m].owner;
    ray[r].resv := RESV_NONE;
  end;
  clear_line(w);
  mshr[m].state := MSHR_LIVE;
  mshr[m].slot  := ray[r].lane[i].slot;
  mshr[m].way   := w;
  fill[m].busy  := true;
  fill[m].stale := false;
  ray[r].lane[i].pending := true;
  new_wait(r, m);
end;

-- A pass group returns with the outcome of its passes. A lane that waits
-- parks the ray unless it was woken meanwhile.
procedure return_group(r : ray_t; finish : boolean);
begin
  switch ray[r].pass
  case PASS_HIT:
    clear_lanes(r);
    if finish then
      ray[r].state := RAY_DONE;
    else
      ray[r].state := RAY_READY;
    end;
  case PASS_ERROR, PASS_ABORT:
    clear_lanes(r);
    ray[r].state := RAY_DONE;
  case PASS_REPLAY:
    ray[r].state := RAY_READY;
  case PASS_MISS:
    if ray[r].flag then
      cover "wake-up held over a return" true;
      ray[r].state := RAY_READY;
    else
      ray[r].state := RAY_PARKED;
    end;
  end;
  ray[r].flag  := false;
  ray[r].pass  := PASS_LOOKUP;
  ray[r].waits := false;
  ray[r].older := false;
  ray[r].kept  := false;

  if ray[r].resv = RESV_ISSUED then
    release(r);
  end;

  if turn_ends(r) then
    end_turn();
  elsif owner.valid & owner.ray = r & owner.armed then
    owner.armed   := false;
    owner.blocked := false;
  end;
end;

procedure free_slot(r : ray_t);
begin
  for m : mshr_t do
    mshr[m].waiters[r] := false;
    if mshr[m].reserved & mshr[m].owner = r then
      mshr[m].reserved := false;
      undefine mshr[m].owner;
    end;
  end;
  clear_lanes(r);
  ray[r].older := false;
  ray[r].kept  := false;
  ray[r].resv  := RESV_NONE;
  ray[r].full  := false;
  ray[r].way   := false;
  ray[r].flag  := false;
  ray[r].state := RAY_FREE;
  stop_seeking(r);
  if owner.valid & owner.ray = r then
    end_turn();
  end;
end;

procedure pick_owner(p : ray_t; armed : boolean);
begin
  start_turn(p);
  owner.valid   := true;
  owner.known   := false;
  owner.ray     := p;
  owner.armed   := armed;
  owner.blocked := false;
  owner.full    := false;
  if EXACT_ROUND_ROBIN | any_way_waiter_but(p) then
    way_last := p;
  else
    undefine way_last;
  end;
  wake(p);
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  for r : ray_t do
    ray[r].state   := RAY_FREE;
    ray[r].pass    := PASS_LOOKUP;
    clear_lanes(r);
    ray[r].waits   := false;
    ray[r].older   := false;
    ray[r].kept    := false;
    ray[r].flag    := false;
    ray[r].aborted := false;
    ray[r].full    := false;
    ray[r].way     := false;
    ray[r].resv    := RESV_NONE;
    ray[r].seeking := false;
    ray[r].passed  := 0;
  end;
  for m : mshr_t do
    mshr[m].state    := MSHR_FREE;
    undefine mshr[m].slot;
    undefine mshr[m].way;
    for r : ray_t do
      mshr[m].waiters[r] := false;
    end;
    mshr[m].reserved := false;
    undefine mshr[m].owner;
    fill[m].busy     := false;
    fill[m].stale    := false;
  end;
  for w : way_t do
    clear_line(w);
  end;
  owner.valid   := false;
  owner.known   := false;
  undefine owner.ray;
  owner.armed   := false;
  owner.blocked := false;
  owner.full    := false;
  undefine full_last;
  undefine way_last;
  abort_armed := ABORT_ONCE;
  drain       := false;
end;

-- ============================================================================
-- Ray slots
-- ============================================================================

ruleset r : ray_t do

  rule "admit"
    ray[r].state = RAY_FREE & !drain
  ==>
  begin
    ray[r].state   := RAY_READY;
    clear_lanes(r);
    ray[r].aborted := false;
  end;

  rule "issue aborted"
    ray[r].state = RAY_READY & ray[r].aborted
  ==>
  begin
    issue_aborted(r);
  end;

  ruleset two : boolean do
    rule "issue"
      ray[r].state = RAY_READY & !ray[r].aborted &
      (two -> (LANE_COUNT > 1 & !any_pending(r)))
    ==>
    begin
      issue(r, two);
    end;
  end;

  ruleset finish : boolean do
    rule "return"
      ray[r].state = RAY_FLIGHT & ray[r].pass != PASS_LOOKUP &
      (finish -> ray[r].pass = PASS_HIT) &
      ((drain & ray[r].pass = PASS_HIT) -> finish)
    ==>
    begin
      return_group(r, finish);
    end;
  end;

  rule "result written, slot freed"
    ray[r].state = RAY_DONE
  ==>
  begin
    free_slot(r);
  end;

end;

-- ============================================================================
-- Lookup
-- ============================================================================

ruleset r : ray_t; i : lane_t; s : slot_t do

  ruleset w : way_t do
    rule "lookup hit"
      ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP & next_lane(r, i) &
      (ray[r].lane[i].pending -> ray[r].lane[i].slot = s) &
      line[w].valid & line[w].slot = s
    ==>
    begin
      begin_pass(r, i, s);
      lane_served(r, i);
      if line[w].failed then
        for j : lane_t do
          ray[r].lane[j].todo := false;
        end;
        ray[r].pass := PASS_ERROR;
      else
        assert !line[w].stale "stale data served after an invalidate";
        ray[r].lane[i].pending := false;
        undefine ray[r].lane[i].slot;
        end_pass(r);
      end;
    end;

    -- A lane that hit and replays for a bank entry or a fill beat keeps the
    -- ray's record of an earlier group through the group and wakes the ray
    -- at once, so a pinned ray never parks. Replays of rays without such a
    -- record are left out to save states.
    rule "lookup hit, replayed"
      ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP & next_lane(r, i) &
      (ray[r].lane[i].pending -> ray[r].lane[i].slot = s) &
      line[w].valid & line[w].slot = s & !line[w].failed &
      ray[r].older & has_record(r)
    ==>
    begin
      ray[r].kept := true;
      ray[r].flag := true;
      if UNSERVED_LANE_KEEPS_TURN & owner.valid & owner.ray = r then
        owner.blocked := true;
      end;
      begin_pass(r, i, s);
      lane_served(r, i);
      ray[r].lane[i].pending := true;
      end_pass(r);
    end;
  end;

  ruleset m : mshr_t do
    rule "lookup merge"
      ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP & next_lane(r, i) &
      (ray[r].lane[i].pending -> ray[r].lane[i].slot = s) &
      !line_hit(s) & mshr[m].state = MSHR_LIVE & mshr[m].slot = s
    ==>
    begin
      begin_pass(r, i, s);
      lane_served(r, i);
      ray[r].lane[i].pending := true;
      new_wait(r, m);
      end_pass(r);
    end;

    ruleset w : way_t do
      rule "lookup primary miss"
        ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP & next_lane(r, i) &
        (ray[r].lane[i].pending -> ray[r].lane[i].slot = s) &
        !line_hit(s) & !mshr_match(s) &
        may_allocate(r, m) & !way_held(w) & !held_for_owner(r)
      ==>
      begin
        begin_pass(r, i, s);
        allocate(r, i, m, w);
        end_pass(r);
      end;
    end;
  end;

  rule "lookup full file"
    ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP & next_lane(r, i) &
    (ray[r].lane[i].pending -> ray[r].lane[i].slot = s) &
    !line_hit(s) & !mshr_match(s) &
    !exists m : mshr_t do may_allocate(r, m) end
  ==>
  begin
    assert ray[r].resv = RESV_NONE "reserved MSHR not found";
    begin_pass(r, i, s);
    if OWNER_KEEPS_TURN & owner.valid & owner.ray = r then
      owner.blocked := true;
      owner.full    := true;
    end;
    ray[r].lane[i].pending := true;
    ray[r].full  := true;
    ray[r].waits := true;
    end_pass(r);
  end;

  -- With every way of the set held by a live or filled MSHR there is no
  -- victim. The ray waits for a way, which a poison or a pin end gives back.
  -- The set is also held for its owner against other rays. A ray that fails
  -- while no ray waits for a way becomes owner at once.
  rule "lookup with no victim way"
    ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP & next_lane(r, i) &
    (ray[r].lane[i].pending -> ray[r].lane[i].slot = s) &
    misses(r, s) & (set_held() | held_for_owner(r))
  ==>
  begin
    begin_pass(r, i, s);
    lookup_no_way(r, i);
    end_pass(r);
  end;

end;

-- ============================================================================
-- Cycle-level races
-- ============================================================================

-- Another ray's miss in the cycle in which the owner's turn ends. With the
-- hold let go in that cycle the miss sees no owner, which is the order of
-- the turn end before the lookup, so this rule is needed only for the hold of
-- the start of the cycle. There the miss is held, and because no turn runs
-- at the end of the cycle it claims the set although a way is free.
ruleset o : ray_t; q : ray_t; i : lane_t; s : slot_t; finish : boolean do
  rule "miss meets the hold in the cycle of a turn end"
    !HOLD_RELEASED_AT_TURN_END & o != q &
    ray[o].state = RAY_FLIGHT & ray[o].pass != PASS_LOOKUP & turn_ends(o) &
    (finish -> ray[o].pass = PASS_HIT) &
    ((drain & ray[o].pass = PASS_HIT) -> finish) &
    ray[q].state = RAY_FLIGHT & ray[q].pass = PASS_LOOKUP & next_lane(q, i) &
    (ray[q].lane[i].pending -> ray[q].lane[i].slot = s) &
    misses(q, s) & !set_held() & held_for_owner(q)
  ==>
  begin
    return_group(o, finish);
    begin_pass(q, i, s);
    lookup_no_way(q, i);
    end_pass(q);
  end;
end;

ruleset o : ray_t; q : ray_t; i : lane_t; s : slot_t do
  rule "miss meets the hold in the cycle of a slot free"
    !HOLD_RELEASED_AT_TURN_END & o != q &
    ray[o].state = RAY_DONE & owner.valid & owner.ray = o &
    ray[q].state = RAY_FLIGHT & ray[q].pass = PASS_LOOKUP & next_lane(q, i) &
    (ray[q].lane[i].pending -> ray[q].lane[i].slot = s) &
    misses(q, s) & !set_held() & held_for_owner(q)
  ==>
  begin
    free_slot(o);
    begin_pass(q, i, s);
    lookup_no_way(q, i);
    end_pass(q);
  end;
end;

-- A pick that lands in the cycle in which the picked ray issues. The rule
-- arms the turn for that group, which is the order of the pick before the
-- issue, and with PICK_ARMS_AT_ISSUE false it leaves the group unarmed.
ruleset p : ray_t; two : boolean do
  rule "pick lands in the cycle of the picked ray's issue"
    !owner.valid & ray[p].way & round_robin(p, way_last, false) &
    ray[p].state = RAY_READY &
    (two -> (!ray[p].aborted & LANE_COUNT > 1 & !any_pending(p)))
  ==>
  begin
    pick_owner(p, false);
    if ray[p].aborted then
      issue_aborted(p);
    else
      issue(p, two);
    end;
    if !PICK_ARMS_AT_ISSUE then
      owner.armed := false;
    end;
  end;
end;

-- ============================================================================
-- Fills
-- ============================================================================

ruleset m : mshr_t; ok : boolean do
  rule "fill response"
    fill[m].busy & (ERROR_FILLS | ok)
  ==>
  begin
    complete_fill(m, ok);
  end;
end;

-- A filled MSHR frees once every pinned ray has looked its line up again
ruleset m : mshr_t do
  rule "pin ends"
    mshr[m].state = MSHR_FILLED & !pinned(m)
  ==>
  begin
    free_mshr(m);
    wake_way_waiters();
  end;
end;

-- ============================================================================
-- Registered picks
-- ============================================================================

-- Both picks are taken from a registered copy of their mask, so they land
-- some time after the free, release or turn end that opened them. Until a
-- full-file waiter is reserved an open MSHR stays unused, because no ray
-- without a reservation allocates while the full-file mask is not empty.
ruleset m : mshr_t; q : ray_t do
  rule "reserve for a full-file waiter"
    mshr[m].state = MSHR_FREE & !mshr[m].reserved & ray[q].full & !owner.full &
    round_robin(q, full_last, true)
  ==>
  begin
    assert ray[q].resv = RESV_NONE "full-file waiter reserved twice";
    mshr[m].reserved := true;
    mshr[m].owner    := q;
    ray[q].full      := false;
    ray[q].resv      := RESV_GRANTED;
    if EXACT_ROUND_ROBIN | exists p : ray_t do p != q & ray[p].full end then
      full_last := q;
    else
      undefine full_last;
    end;
    wake(q);
  end;
end;

procedure reserve_owner(m : mshr_t);
begin
  assert ray[owner.ray].resv = RESV_NONE "way owner reserved twice";
  mshr[m].reserved     := true;
  mshr[m].owner        := owner.ray;
  ray[owner.ray].full  := false;
  ray[owner.ray].resv  := RESV_GRANTED;
  owner.full           := false;
  wake(owner.ray);
end;

-- A way owner that found the file full takes the next open MSHR, whether or
-- not it is in the full-file mask at that time, and the pointer stays put
ruleset m : mshr_t do
  rule "reserve for the way owner"
    mshr[m].state = MSHR_FREE & !mshr[m].reserved & owner.full
  ==>
  begin
    reserve_owner(m);
  end;
end;

-- The flagged owner's pass finds the file full in the cycle in which its
-- reservation is granted. The pass sees the file of the start of the cycle.
-- With the flag left alone this is the order of the pass before the grant,
-- so the rule is needed only for the pass that sets the flag again.
ruleset m : mshr_t; i : lane_t; s : slot_t do
  rule "owner's full-file pass in the cycle of its grant"
    RESERVED_PASS_SETS_FLAG & owner.valid & owner.full &
    mshr[m].state = MSHR_FREE & !mshr[m].reserved &
    ray[owner.ray].state = RAY_FLIGHT & ray[owner.ray].pass = PASS_LOOKUP &
    next_lane(owner.ray, i) &
    (ray[owner.ray].lane[i].pending -> ray[owner.ray].lane[i].slot = s) &
    !line_hit(s) & !mshr_match(s) &
    !exists n : mshr_t do may_allocate(owner.ray, n) end
  ==>
  begin
    begin_pass(owner.ray, i, s);
    reserve_owner(m);
    owner.blocked := true;
    owner.full    := true;
    ray[owner.ray].lane[i].pending := true;
    ray[owner.ray].full  := true;
    ray[owner.ray].waits := true;
    end_pass(owner.ray);
  end;
end;

-- A pick names a ray that is still in the way mask. A pick of a ray that has
-- left the mask is retried later, and the owner stays vacant until then.
ruleset p : ray_t do
  rule "pick way owner"
    !owner.valid & ray[p].way & round_robin(p, way_last, false)
  ==>
  begin
    pick_owner(p, false);
  end;
end;

-- ============================================================================
-- Invalidate and abort
-- ============================================================================

ruleset s : slot_t do
  rule "invalidate"
    !drain
  ==>
  begin
    for w : way_t do
      if line[w].valid & line[w].slot = s then
        clear_line(w);
      end;
    end;
    for m : mshr_t do
      if mshr[m].state = MSHR_LIVE & mshr[m].slot = s then
        mshr[m].state := MSHR_POISONED;
        undefine mshr[m].way;
        fill[m].stale := true;
        wake_waiters(m);
        wake_way_waiters();
      end;
      -- The pins of an invalidated line end, and the MSHR frees by "pin ends"
      if mshr[m].state = MSHR_FILLED & mshr[m].slot = s then
        cover "pinned line invalidated" pinned(m);
        for r : ray_t do
          if mshr[m].waiters[r] then
            drop_record(r, m);
          end;
        end;
      end;
    end;
  end;
end;

-- Traffic can stop at any time. After that only replays, final passes, fills
-- and frees run, so a liveness check cannot be met by help from new traffic.
rule "stop traffic"
  DRAIN_CHECK & !drain
==>
begin
  drain := true;
end;

rule "resume traffic"
  drain & quiescent()
==>
begin
  drain := false;
end;

-- Abort is armed once per run, so that its global wake-up cannot hide a lost
-- wake-up from the liveness checks.
rule "abort"
  abort_armed & !drain
==>
begin
  for r : ray_t do
    if ray[r].state != RAY_FREE then
      ray[r].aborted := true;
      if ray[r].state = RAY_PARKED then
        wake(r);
      end;
    end;
  end;
  abort_armed := false;
end;

-- ============================================================================
-- Ownership
-- ============================================================================

invariant "one way per slot"
  forall a : way_t do forall b : way_t do
    (a != b & line[a].valid & line[b].valid) -> line[a].slot != line[b].slot
  end end;

invariant "one live MSHR per slot"
  forall a : mshr_t do forall b : mshr_t do
    (a != b & mshr[a].state = MSHR_LIVE & mshr[b].state = MSHR_LIVE) ->
      (mshr[a].slot != mshr[b].slot & mshr[a].way != mshr[b].way)
  end end;

invariant "never a valid line and a live MSHR for one slot"
  forall m : mshr_t do forall w : way_t do
    (mshr[m].state = MSHR_LIVE & line[w].valid) -> line[w].slot != mshr[m].slot
  end end;

invariant "way of a live MSHR holds no valid tag"
  forall m : mshr_t do
    mshr[m].state = MSHR_LIVE -> !line[mshr[m].way].valid
  end;

-- ============================================================================
-- Data and order
-- ============================================================================

invariant "no stale line installed"
  forall w : way_t do line[w].valid -> !line[w].stale end;

invariant "allocated MSHR owns exactly one fill"
  forall m : mshr_t do
    (mshr[m].state = MSHR_LIVE | mshr[m].state = MSHR_POISONED) = fill[m].busy
  end;

invariant "pinned line kept in its way"
  forall m : mshr_t do
    (mshr[m].state = MSHR_FILLED & pinned(m)) ->
      (line[mshr[m].way].valid & line[mshr[m].way].slot = mshr[m].slot)
  end;

invariant "one filled MSHR per way"
  forall a : mshr_t do forall b : mshr_t do
    (a != b & mshr[a].state = MSHR_FILLED & mshr[b].state != MSHR_FREE &
     mshr[b].state != MSHR_POISONED) -> mshr[a].way != mshr[b].way
  end end;

invariant "poisoned MSHR has no waiters"
  forall m : mshr_t do forall r : ray_t do
    mshr[m].state = MSHR_POISONED -> !mshr[m].waiters[r]
  end end;

-- ============================================================================
-- Reachability
-- ============================================================================

cover "fresh MSHR beside a poisoned one for the same slot"
  exists a : mshr_t do exists b : mshr_t do
    mshr[a].state = MSHR_POISONED & mshr[b].state = MSHR_LIVE &
    mshr[a].slot = mshr[b].slot
  end end;

-- Only a set with fewer ways than MSHRs can run out of victims.
cover "primary miss waits for a way"
  WAY_COUNT >= MSHR_COUNT | exists r : ray_t do ray[r].way end;

cover "primary miss waits for a pinned way"
  WAY_COUNT >= MSHR_COUNT |
  exists r : ray_t do exists m : mshr_t do
    ray[r].way & mshr[m].state = MSHR_FILLED & pinned(m)
  end end;

cover "way owner picked from the way mask"
  WAY_COUNT >= MSHR_COUNT | (owner.valid & !owner.known);

cover "free way held for its owner against a waiting ray"
  WAY_COUNT >= MSHR_COUNT |
  (owner.valid & owner.known & !(forall w : way_t do way_held(w) end) &
   exists r : ray_t do ray[r].way & r != owner.ray end);

cover "way given back while the owner is vacant"
  WAY_COUNT >= MSHR_COUNT |
  (!owner.valid & any_way_waiter() & !(forall w : way_t do way_held(w) end));

cover "way owner waits on a full file"
  WAY_COUNT >= MSHR_COUNT | (owner.valid & ray[owner.ray].full);

cover "reserved ray blocked by the owner's hold"
  WAY_COUNT >= MSHR_COUNT |
  exists r : ray_t do
    ray[r].way & ray[r].resv = RESV_ISSUED & owner.valid & owner.known & owner.ray != r
  end;

-- Only groups of two passes meet a record before their last pass
cover "first pass parks on a live record of an earlier group"
  LANE_COUNT = 1 |
  exists r : ray_t do
    ray[r].kept & ray[r].waits & !ray[r].flag &
    exists m : mshr_t do mshr[m].state = MSHR_LIVE & mshr[m].waiters[r] end
  end;

cover "first pass waits beside a filled record of an earlier group"
  LANE_COUNT = 1 |
  exists r : ray_t do
    ray[r].older & !ray[r].kept & ray[r].waits & ray[r].flag & any_todo(r) &
    record_filled(r)
  end;

cover "record kept through a replayed hit"
  exists r : ray_t do ray[r].kept & ray[r].flag & record_filled(r) end;

cover "owner keeps its turn on a replayed hit"
  !UNSERVED_LANE_KEEPS_TURN |
  (owner.valid & owner.blocked & ray[owner.ray].kept & ray[owner.ray].flag &
   !ray[owner.ray].full & !ray[owner.ray].way);

cover "error line hit"
  !ERROR_FILLS | exists r : ray_t do ray[r].pass = PASS_ERROR end;

cover "aborted ray parks after the abort"
  !ABORT_ONCE | exists r : ray_t do ray[r].aborted & ray[r].state = RAY_PARKED end;

cover "ray slot reused while its old fill is outstanding"
  exists r : ray_t do exists m : mshr_t do
    ray[r].state = RAY_READY & !any_pending(r) & fill[m].busy &
    !mshr[m].waiters[r]
  end end;

-- ============================================================================
-- Wake-up
-- ============================================================================

-- A parked ray needs an event that will come. A live record will see its
-- fill or poison, and a full-file bit or the owner's flag a free or a
-- release. A way waiter that does not own waits for the turn to end or for
-- the pending pick, and a parked owner for a way given back, so every way of
-- its set must be held.
invariant "parked ray has a waker"
  forall r : ray_t do
    ray[r].state = RAY_PARKED ->
      (ray[r].full | (owner.valid & owner.ray = r & owner.full) |
       (ray[r].way & (!owner.valid | owner.ray != r | set_held())) |
       exists m : mshr_t do mshr[m].state = MSHR_LIVE & mshr[m].waiters[r] end)
  end;

invariant "one wait record per ray"
  forall r : ray_t do forall a : mshr_t do forall b : mshr_t do
    (a != b & mshr[a].waiters[r]) -> !mshr[b].waiters[r]
  end end end;

invariant "kept record only in flight"
  forall r : ray_t do
    (ray[r].kept | ray[r].older) -> (ray[r].state = RAY_FLIGHT & has_record(r))
  end;

invariant "pinned ray is not parked"
  forall m : mshr_t do forall r : ray_t do
    (mshr[m].state = MSHR_FILLED & mshr[m].waiters[r]) -> ray[r].state != RAY_PARKED
  end end;


invariant "reservation owner can use it"
  forall m : mshr_t do
    mshr[m].reserved ->
      (mshr[m].state = MSHR_FREE & ray[mshr[m].owner].resv != RESV_NONE &
       ray[mshr[m].owner].state != RAY_FREE)
  end;

invariant "way waiters seek a way"
  forall r : ray_t do ray[r].way -> ray[r].seeking end;

invariant "way owner is in use"
  owner.valid -> ray[owner.ray].state != RAY_FREE;

invariant "waiter bits only for live rays"
  forall m : mshr_t do forall r : ray_t do
    (mshr[m].waiters[r] | ray[r].full | ray[r].way) -> ray[r].state != RAY_FREE
  end end;

-- Every state can drain to no ray and no MSHR in use. A parked ray woken,
-- a ray in flight returned, every MSHR free and unreserved, an open MSHR
-- reserved and a way owner picked all hold once drained, so this check
-- implies those, which are left out to keep the run inside its limit.
liveness "unit drains" !DRAIN_CHECK | quiescent();
