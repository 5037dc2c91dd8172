-- ============================================================================
-- chf_cache_protocol.m : brick cache miss and wake-up protocol
-- ============================================================================

const
  RAY_COUNT  : 2;
  SLOT_COUNT : 3;
  MSHR_COUNT : 2;
  WAY_COUNT  : 2;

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

type
  ray_t  : scalarset(RAY_COUNT);
  slot_t : scalarset(SLOT_COUNT);
  mshr_t : scalarset(MSHR_COUNT);
  way_t  : scalarset(WAY_COUNT);

  ray_state_t  : enum { RAY_FREE, RAY_READY, RAY_FLIGHT, RAY_PARKED, RAY_DONE };
  pass_t       : enum { PASS_LOOKUP, PASS_HIT, PASS_ERROR, PASS_MISS, PASS_ABORT };
  mshr_state_t : enum { MSHR_FREE, MSHR_LIVE, MSHR_POISONED, MSHR_FILLED };
  resv_t       : enum { RESV_NONE, RESV_GRANTED, RESV_ISSUED };

  ray_r : record
    state   : ray_state_t;
    pass    : pass_t;
    pending : boolean;
    slot    : slot_t;
    flag    : boolean;
    aborted : boolean;
    full    : boolean;
    way     : boolean;
    resv    : resv_t;
    seeking : boolean;
    passed  : 0 .. RAY_COUNT;
  end;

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

function pinned(m : mshr_t) : boolean;
begin
  return exists r : ray_t do mshr[m].waiters[r] end;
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

procedure wake_waiters(m : mshr_t);
begin
  for r : ray_t do
    if mshr[m].waiters[r] then
      wake(r);
      mshr[m].waiters[r] := false;
    end;
  end;
end;

-- A way given back wakes only the way owner. The other waiters stay parked
-- until they own, and while the owner is vacant nobody is woken.
procedure wake_way_waiters();
begin
  if owner.valid then
    if ray[owner.ray].way then
      wake(owner.ray);
      ray[owner.ray].way := false;
    end;
  end;
end;

-- A lookup, or a final pass that makes none, ends the ray's pins and its
-- waits on live MSHRs. A lookup that still misses joins again.
procedure unpin(r : ray_t);
begin
  for m : mshr_t do
    if mshr[m].state = MSHR_LIVE | mshr[m].state = MSHR_FILLED then
      mshr[m].waiters[r] := false;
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
-- one more turn
procedure start_turn(p : ray_t);
begin
  for q : ray_t do
    if q != p & ray[q].seeking then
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
-- Start state
-- ============================================================================

startstate
begin
  for r : ray_t do
    ray[r].state   := RAY_FREE;
    ray[r].pass    := PASS_LOOKUP;
    ray[r].pending := false;
    undefine ray[r].slot;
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
  abort_armed := true;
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
    ray[r].pending := false;
    undefine ray[r].slot;
    ray[r].aborted := false;
  end;

  rule "issue aborted"
    ray[r].state = RAY_READY & ray[r].aborted
  ==>
  begin
    ray[r].state := RAY_FLIGHT;
    ray[r].pass  := PASS_ABORT;
    ray[r].full  := false;
    ray[r].way   := false;
    if owner.valid & owner.ray = r then
      owner.full := false;
    end;
    arm_owner(r);
    unpin(r);
    stop_seeking(r);
    if ray[r].resv = RESV_GRANTED then
      ray[r].resv := RESV_ISSUED;
    end;
  end;

  ruleset s : slot_t do
    rule "issue"
      ray[r].state = RAY_READY & !ray[r].aborted &
      (ray[r].pending -> ray[r].slot = s)
    ==>
    begin
      ray[r].state   := RAY_FLIGHT;
      ray[r].pass    := PASS_LOOKUP;
      ray[r].pending := true;
      ray[r].slot    := s;
      ray[r].full    := false;
      ray[r].way     := false;
      arm_owner(r);
      if ray[r].resv = RESV_GRANTED then
        ray[r].resv := RESV_ISSUED;
      end;
    end;
  end;

  ruleset finish : boolean do
    rule "return"
      ray[r].state = RAY_FLIGHT & ray[r].pass != PASS_LOOKUP &
      (finish -> ray[r].pass = PASS_HIT) &
      ((drain & ray[r].pass = PASS_HIT) -> finish)
    ==>
    begin
      switch ray[r].pass
      case PASS_HIT:
        ray[r].pending := false;
        undefine ray[r].slot;
        if finish then
          ray[r].state := RAY_DONE;
        else
          ray[r].state := RAY_READY;
        end;
      case PASS_ERROR, PASS_ABORT:
        ray[r].pending := false;
        undefine ray[r].slot;
        ray[r].state   := RAY_DONE;
      case PASS_MISS:
        if ray[r].flag then
          cover "wake-up held over a return" true;
          ray[r].state := RAY_READY;
        else
          ray[r].state := RAY_PARKED;
        end;
      end;
      ray[r].flag := false;
      ray[r].pass := PASS_LOOKUP;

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
  end;

  rule "result written, slot freed"
    ray[r].state = RAY_DONE
  ==>
  begin
    for m : mshr_t do
      mshr[m].waiters[r] := false;
      if mshr[m].reserved & mshr[m].owner = r then
        mshr[m].reserved := false;
        undefine mshr[m].owner;
      end;
    end;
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

end;

-- ============================================================================
-- Lookup
-- ============================================================================

ruleset r : ray_t do

  ruleset w : way_t do
    rule "lookup hit"
      ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP &
      line[w].valid & line[w].slot = ray[r].slot
    ==>
    begin
      unpin(r);
      stop_seeking(r);
      if line[w].failed then
        cover "error line hit" true;
        ray[r].pass := PASS_ERROR;
      else
        assert !line[w].stale "stale data served after an invalidate";
        ray[r].pass := PASS_HIT;
      end;
    end;
  end;

  ruleset m : mshr_t do
    rule "lookup merge"
      ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP &
      !line_hit(ray[r].slot) &
      mshr[m].state = MSHR_LIVE & mshr[m].slot = ray[r].slot
    ==>
    begin
      unpin(r);
      stop_seeking(r);
      mshr[m].waiters[r] := true;
      ray[r].pass := PASS_MISS;
    end;

    ruleset w : way_t do
      rule "lookup primary miss"
        ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP &
        !line_hit(ray[r].slot) & !mshr_match(ray[r].slot) &
        may_allocate(r, m) & !way_held(w) & !held_for_owner(r)
      ==>
      begin
        assert !fill[m].busy "MSHR allocated with an earlier fill outstanding";
        assert ray[r].resv != RESV_NONE | !any_full_waiter()
               "MSHR allocated past a full-file waiter";
        unpin(r);
        stop_seeking(r);
        if ray[r].resv != RESV_NONE then
          cover "reserved MSHR allocated" true;
          mshr[m].reserved := false;
          undefine mshr[m].owner;
          ray[r].resv := RESV_NONE;
        end;
        clear_line(w);
        mshr[m].state := MSHR_LIVE;
        mshr[m].slot  := ray[r].slot;
        mshr[m].way   := w;
        mshr[m].waiters[r] := true;
        fill[m].busy  := true;
        fill[m].stale := false;
        ray[r].pass   := PASS_MISS;
      end;
    end;
  end;

  rule "lookup full file"
    ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP &
    !line_hit(ray[r].slot) & !mshr_match(ray[r].slot) &
    !exists m : mshr_t do may_allocate(r, m) end
  ==>
  begin
    assert ray[r].resv = RESV_NONE "reserved MSHR not found";
    unpin(r);
    if OWNER_KEEPS_TURN & owner.valid & owner.ray = r then
      owner.blocked := true;
      owner.full    := true;
    end;
    ray[r].full := true;
    ray[r].pass := PASS_MISS;
  end;

  -- With every way of the set held by a live or filled MSHR there is no
  -- victim. The ray waits for a way, which a poison or a pin end gives back.
  -- The set is also held for its owner against other rays. A ray that fails
  -- while no ray waits for a way becomes owner at once.
  rule "lookup with no victim way"
    ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_LOOKUP &
    !line_hit(ray[r].slot) & !mshr_match(ray[r].slot) &
    (exists n : mshr_t do may_allocate(r, n) end) &
    ((forall w : way_t do way_held(w) end) | held_for_owner(r))
  ==>
  begin
    unpin(r);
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
    ray[r].seeking := true;
    ray[r].way     := true;
    ray[r].pass    := PASS_MISS;
  end;

end;

-- ============================================================================
-- Fills
-- ============================================================================

ruleset m : mshr_t; ok : boolean do
  rule "fill response"
    fill[m].busy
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

-- A way owner that found the file full takes the next open MSHR, whether or
-- not it is in the full-file mask at that time, and the pointer stays put
ruleset m : mshr_t do
  rule "reserve for the way owner"
    mshr[m].state = MSHR_FREE & !mshr[m].reserved & owner.full
  ==>
  begin
    assert ray[owner.ray].resv = RESV_NONE "way owner reserved twice";
    mshr[m].reserved     := true;
    mshr[m].owner        := owner.ray;
    ray[owner.ray].full  := false;
    ray[owner.ray].resv  := RESV_GRANTED;
    owner.full           := false;
    wake(owner.ray);
  end;
end;

ruleset p : ray_t do
  rule "pick way owner"
    !owner.valid & ray[p].way & round_robin(p, way_last, false)
  ==>
  begin
    start_turn(p);
    owner.valid   := true;
    owner.known   := false;
    owner.ray     := p;
    owner.armed   := false;
    owner.blocked := false;
    owner.full    := false;
    if EXACT_ROUND_ROBIN | any_way_waiter_but(p) then
      way_last := p;
    else
      undefine way_last;
    end;
    wake(p);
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
          mshr[m].waiters[r] := false;
        end;
      end;
    end;
  end;
end;

-- Traffic can stop at any time. After that only replays, final passes, fills
-- and frees run, so a liveness check cannot be met by help from new traffic.
rule "stop traffic"
  !drain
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
        cover "parked ray aborted" true;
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

cover "ray slot reused while its old fill is outstanding"
  exists r : ray_t do exists m : mshr_t do
    ray[r].state = RAY_READY & !ray[r].pending & fill[m].busy &
    !mshr[m].waiters[r]
  end end;

-- ============================================================================
-- Wake-up
-- ============================================================================

invariant "parked ray has a waker"
  forall r : ray_t do
    ray[r].state = RAY_PARKED ->
      (ray[r].full | ray[r].way |
       exists m : mshr_t do mshr[m].state = MSHR_LIVE & mshr[m].waiters[r] end)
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
liveness "unit drains" quiescent();
