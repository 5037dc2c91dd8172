-- ============================================================================
-- chf_cache_protocol.m : brick cache miss, wake-up and priority turn
-- ============================================================================

const
  RAY_COUNT  : 4;
  MSHR_COUNT : 2;
  SLOT_COUNT : 3;
  SET_COUNT  : 2;

  -- Pass groups that the holder of the turn issues before its step ends,
  -- counted from the grant or from the last invalidate of one of its lines
  TURN_PASS_LIMIT : 5;

  -- Parts of the rule that the Makefile takes out, one at a time, in runs
  -- that must fail
  FLAG_KEPT_IN_FLIGHT  : true;
  HOLD_KEPT            : true;
  PRIORITY_RESERVATION : true;
  REQUEST_LEVEL        : true;
  RECORD_REPLACED      : true;
  REPLAY_KEEP_ONCE     : true;

  -- A second lane of a group that merges into another slot's live MSHR
  -- while the first lane finds the file full or blocks, and a lane that
  -- hits and replays for a sub-bank entry or a fill beat. Both are left out
  -- of the runs that do not need them to save states.
  OTHER_LANE : false;
  HIT_REPLAY : false;

  -- Error fills, the abort and the drain check can be left out of a run to
  -- save states. Without the drain check traffic never stops, and only the
  -- invariants, assertions and covers are checked.
  ERROR_FILLS : true;
  ABORT_ONCE  : true;
  DRAIN_CHECK : true;
  INVALIDATES : true;

  -- Invalidates per run. Each one multiplies the states that follow it, and
  -- a run without a limit does not finish inside the time limit.
  INVALIDATE_LIMIT : 1;

  -- Steps that each ray slot starts in a run, across the rays that take
  -- it, or 0 for no limit. After the last one the slot is not admitted
  -- again and its ray leaves once its step is done.
  STEP_LIMIT : 0;

  -- A run bounded in depth cannot reach every cover, so it checks none
  COVERS : true;

  -- The invariant on a free MSHR missed by the holder's request is left out
  -- only to show that the drain check alone finds the edge request
  MISSED_CHECK : true;

type
  ray_t  : scalarset(RAY_COUNT);
  mshr_t : scalarset(MSHR_COUNT);
  slot_t : 0 .. SLOT_COUNT - 1;
  set_t  : 0 .. SET_COUNT - 1;
  pass_count_t : 0 .. TURN_PASS_LIMIT + 1;
  pin_count_t  : 0 .. 3;
  step_count_t : 0 .. STEP_LIMIT;

  ray_state_t  : enum { RAY_FREE, RAY_READY, RAY_FLIGHT, RAY_PARKED };
  pass_t       : enum { PASS_LOOKUP, PASS_HIT, PASS_WAIT, PASS_ERROR, PASS_FINISH };
  mshr_state_t : enum { MSHR_FREE, MSHR_LIVE, MSHR_POISONED, MSHR_FILLED };
  resv_t       : enum { RESV_NONE, RESV_GRANTED };

  -- A step has one candidate, which is therefore the served lane whenever
  -- the ray holds the turn. The seen and took rows name the rays that took a
  -- turn since the ray's starved flag was set and since its wait began.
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
    starved : boolean;
    waiting : boolean;
    replay  : boolean;
    pins    : pin_count_t;
    steps   : step_count_t;
    seen    : array [ray_t] of boolean;
    took    : array [ray_t] of boolean;
  end;

  -- Each set has one way, so the way of an MSHR is its slot's set
  mshr_r : record
    state    : mshr_state_t;
    slot     : slot_t;
    waiters  : array [ray_t] of boolean;
    reserved : boolean;
    owner    : ray_t;
    missed   : boolean;
    served   : boolean;
  end;

  -- Read tracker entry of an MSHR's fill, with a ghost bit marking data read
  -- before the slot was recycled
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

  turn_r : record
    valid   : boolean;
    ray     : ray_t;
    request : boolean;
    held    : boolean;
    set     : set_t;
    passes  : pass_count_t;
    kept    : boolean;
  end;

var
  invalidates : 0 .. INVALIDATE_LIMIT;
  ray         : array [ray_t] of ray_r;
  mshr        : array [mshr_t] of mshr_r;
  fill        : array [mshr_t] of fill_r;
  line        : array [set_t] of line_r;
  turn        : turn_r;
  abort_armed : boolean;
  drain       : boolean;

  -- Scratch of one lookup, false between steps
  met         : boolean;
  stale       : boolean;

-- ============================================================================
-- Queries
-- ============================================================================

function set_of(s : slot_t) : set_t;
begin
  return s % SET_COUNT;
end;

function line_hit(s : slot_t) : boolean;
begin
  return line[set_of(s)].valid & line[set_of(s)].slot = s;
end;

function mshr_match(s : slot_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].state = MSHR_LIVE & mshr[m].slot = s end;
end;

function way_held(e : set_t) : boolean;
begin
  return exists m : mshr_t do
    (mshr[m].state = MSHR_LIVE | mshr[m].state = MSHR_FILLED) & set_of(mshr[m].slot) = e
  end;
end;

function holder(r : ray_t) : boolean;
begin
  return turn.valid & turn.ray = r;
end;

function held_against(r : ray_t; e : set_t) : boolean;
begin
  return turn.valid & turn.held & turn.set = e & turn.ray != r;
end;

function pinned(m : mshr_t) : boolean;
begin
  return exists r : ray_t do mshr[m].waiters[r] end;
end;

function has_record(r : ray_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].waiters[r] end;
end;

function pins_filled(r : ray_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].waiters[r] & mshr[m].state = MSHR_FILLED end;
end;

function any_full_waiter() : boolean;
begin
  return (turn.valid & turn.request) | exists q : ray_t do ray[q].full end;
end;

-- A ray that holds a reservation allocates only its reserved MSHR
function may_allocate(r : ray_t; m : mshr_t) : boolean;
begin
  if ray[r].resv != RESV_NONE then
    return mshr[m].reserved & mshr[m].owner = r;
  else
    return mshr[m].state = MSHR_FREE & !mshr[m].reserved & !any_full_waiter();
  end;
end;

function can_allocate(r : ray_t) : boolean;
begin
  return exists m : mshr_t do may_allocate(r, m) end;
end;

function open_mshr(m : mshr_t) : boolean;
begin
  return mshr[m].state = MSHR_FREE & !mshr[m].reserved;
end;

-- The turn goes to a starved ray that no other starved ray has seen take a
-- turn since its flag was set, which every order of the slot pointer meets
function pickable(q : ray_t) : boolean;
begin
  return ray[q].starved &
         forall p : ray_t do (p != q & ray[p].starved) -> !ray[p].seen[q] end;
end;

function steps_left(r : ray_t) : boolean;
begin
  return STEP_LIMIT = 0 | ray[r].steps < STEP_LIMIT;
end;

-- A new step picks its candidate's slot, a replay keeps it. The issue and
-- the lookup are one step, because nothing that the cache keeps changes
-- between them that cannot also change after the lookup.
function issuable(r : ray_t; s : slot_t) : boolean;
begin
  return ray[r].state = RAY_READY & !ray[r].aborted &
         (ray[r].pending -> ray[r].slot = s) & (ray[r].pending | (!drain & steps_left(r)));
end;

function quiescent() : boolean;
begin
  return forall r : ray_t do ray[r].state = RAY_FREE end &
         forall m : mshr_t do mshr[m].state = MSHR_FREE & !mshr[m].reserved end;
end;

-- ============================================================================
-- Wake-up
-- ============================================================================

procedure wake(r : ray_t);
begin
  switch ray[r].state
  case RAY_PARKED:
    ray[r].state := RAY_READY;
  case RAY_FLIGHT:
    ray[r].flag := true;
  case RAY_READY:
  case RAY_FREE:
    error "wake-up for a free ray slot";
  end;
end;

procedure wake_way_mask();
begin
  for r : ray_t do
    if ray[r].way then
      wake(r);
      ray[r].way := false;
    end;
  end;
end;

-- A way given back in the held set is the holder's and wakes only it
procedure give_back(e : set_t);
begin
  if turn.valid & turn.held & turn.set = e then
    wake(turn.ray);
  else
    wake_way_mask();
  end;
end;

procedure end_hold();
begin
  if turn.held then
    turn.held := false;
    undefine turn.set;
    wake_way_mask();
  end;
end;

-- An invalidate of a line that the holder pins restarts its count
procedure drop_record(r : ray_t; m : mshr_t);
begin
  mshr[m].waiters[r] := false;
  ray[r].replay := false;
  ray[r].pins   := 0;
  if holder(r) then
    turn.passes := 0;
    turn.kept   := false;
  end;
end;

procedure end_records(r : ray_t);
begin
  for m : mshr_t do
    mshr[m].waiters[r] := false;
  end;
  ray[r].replay := false;
  ray[r].pins   := 0;
  if holder(r) then
    turn.kept := false;
  end;
end;

procedure free_mshr(m : mshr_t);
begin
  mshr[m].state  := MSHR_FREE;
  mshr[m].missed := false;
  mshr[m].served := false;
  undefine mshr[m].slot;
end;

procedure clear_served();
begin
  for m : mshr_t do
    mshr[m].served := false;
  end;
end;

-- A request taken on its rising edge only sees MSHRs that free later, so
-- an MSHR already free when it rises is missed
procedure set_request();
begin
  turn.request := true;
  if !REQUEST_LEVEL then
    for m : mshr_t do
      if open_mshr(m) then
        mshr[m].missed := true;
      end;
    end;
  end;
end;

-- A filled MSHR frees, and gives its way back, in the step in which its
-- last pin ends
procedure settle();
var e : set_t;
begin
  for m : mshr_t do
    if mshr[m].state = MSHR_FILLED & !pinned(m) then
      e := set_of(mshr[m].slot);
      free_mshr(m);
      give_back(e);
    end;
  end;
end;

procedure release(r : ray_t);
begin
  for m : mshr_t do
    if mshr[m].reserved & mshr[m].owner = r then
      assert mshr[m].state = MSHR_FREE "reserved MSHR in use";
      mshr[m].reserved := false;
      mshr[m].missed   := false;
      undefine mshr[m].owner;
    end;
  end;
  ray[r].resv := RESV_NONE;
end;

procedure clear_line(e : set_t);
begin
  line[e].valid  := false;
  undefine line[e].slot;
  line[e].failed := false;
  line[e].stale  := false;
end;

-- ============================================================================
-- Starved flag and turn
-- ============================================================================

procedure starve(r : ray_t);
begin
  ray[r].starved := true;
  ray[r].waiting := true;
end;

procedure clear_seen(r : ray_t);
begin
  for q : ray_t do
    ray[r].seen[q] := false;
  end;
end;

procedure end_turn();
begin
  end_hold();
  if ray[turn.ray].resv != RESV_NONE then
    release(turn.ray);
  end;
  turn.valid   := false;
  undefine turn.ray;
  turn.request := false;
  turn.passes  := 0;
  turn.kept    := false;
  clear_served();
end;

-- The step completes at a READY or DONE write-back, which clears the flag
-- and ends the ray's wait and its turn
procedure step_done(r : ray_t);
begin
  ray[r].starved := false;
  ray[r].waiting := false;
  clear_seen(r);
  for q : ray_t do
    ray[r].took[q] := false;
  end;
  if holder(r) then
    end_turn();
  end;
end;

procedure grant_turn(q : ray_t);
begin
  for p : ray_t do
    if p != q then
      if ray[p].waiting then
        assert !ray[p].took[q] "starved ray passed over twice by one slot";
        ray[p].took[q] := true;
      end;
      if ray[p].starved then
        ray[p].seen[q] := true;
      end;
    end;
  end;
  turn.valid   := true;
  turn.ray     := q;
  turn.request := false;
  turn.held    := false;
  undefine turn.set;
  turn.passes  := 0;
  turn.kept    := false;
  ray[q].way   := false;
  ray[q].pins  := 0;
  if ray[q].full & PRIORITY_RESERVATION then
    ray[q].full := false;
    set_request();
  end;
  wake(q);
end;

-- The served lane is decided, so the hold and the reservation are let go.
-- Its kept record becomes an ordinary record of this group and ends at the
-- ray's next lookup.
procedure served_lane_decided(r : ray_t);
begin
  if holder(r) then
    turn.kept := false;
    clear_served();
    end_hold();
    turn.request := false;
    if ray[r].resv != RESV_NONE then
      release(r);
    end;
  end;
end;

-- ============================================================================
-- Pass groups
-- ============================================================================

procedure issue(r : ray_t; s : slot_t);
begin
  if !ray[r].pending then
    ray[r].pending := true;
    ray[r].slot    := s;
    if STEP_LIMIT > 0 then
      ray[r].steps := ray[r].steps + 1;
    end;
  end;
  ray[r].state := RAY_FLIGHT;
  ray[r].pass  := PASS_LOOKUP;
  ray[r].full  := false;
  ray[r].way   := false;
  if !FLAG_KEPT_IN_FLIGHT then
    ray[r].starved := false;
    clear_seen(r);
  end;
  if holder(r) then
    turn.passes := turn.passes + 1;
    assert turn.passes <= TURN_PASS_LIMIT "holder issued more pass groups than its bound";
  elsif pins_filled(r) then
    ray[r].pins := ray[r].pins + 1;
    assert ray[r].pins <= 2 "filled line pinned past two groups of its waiter";
  end;
end;

-- A finish pass makes no lookup and ends the ray's records. Its issue ends
-- the step, and with it the flag and a turn that the ray holds.
procedure issue_finish(r : ray_t);
begin
  ray[r].state := RAY_FLIGHT;
  ray[r].pass  := PASS_FINISH;
  ray[r].full  := false;
  ray[r].way   := false;
  end_records(r);
  step_done(r);
end;

-- The record of an earlier group ends at the next pass. The holder's kept
-- record stays until its served lane is decided, and a record that the
-- holder did not take for its served lane ends after the lookup, unless the
-- lookup met it (the stale flag).
procedure begin_lookup(r : ray_t);
begin
  if !holder(r) then
    end_records(r);
  elsif !turn.kept & has_record(r) then
    stale := true;
  end;
end;

-- A new wait that meets a record still held is not recorded, except that
-- every wait of the holder's served lane takes its record and replaces one
-- that is not kept
procedure new_wait(r : ray_t; m : mshr_t);
begin
  if !holder(r) then
    if !has_record(r) then
      mshr[m].waiters[r] := true;
    end;
  else
    mshr[m].served := true;
    if has_record(r) & !mshr[m].waiters[r] then
      assert !turn.kept "served lane waits on a second MSHR";
      if RECORD_REPLACED then
        end_records(r);
        mshr[m].waiters[r] := true;
        turn.kept := true;
        stale := false;
      else
        met := true;
        if pins_filled(r) then
          ray[r].flag := true;
        end;
      end;
    else
      mshr[m].waiters[r] := true;
      turn.kept := true;
      stale := false;
    end;
  end;
  ray[r].pass := PASS_WAIT;
end;

procedure allocate(r : ray_t; m : mshr_t);
var e : set_t;
begin
  e := set_of(ray[r].slot);
  assert !fill[m].busy "MSHR allocated with an earlier fill outstanding";
  assert ray[r].resv != RESV_NONE | !any_full_waiter() "MSHR allocated past a full-file waiter";
  assert !held_against(r, e) "allocation in a set held for another ray";
  if ray[r].resv != RESV_NONE then
    mshr[m].reserved := false;
    undefine mshr[m].owner;
    ray[r].resv := RESV_NONE;
  end;
  if holder(r) & turn.held & turn.set = e then
    cover "holder allocates in its held set" !COVERS | true;
    end_hold();
  end;
  clear_line(e);
  mshr[m].state  := MSHR_LIVE;
  mshr[m].missed := false;
  mshr[m].slot   := ray[r].slot;
  fill[m].busy  := true;
  fill[m].stale := false;
  new_wait(r, m);
end;

procedure return_group(r : ray_t);
begin
  switch ray[r].pass
  case PASS_HIT:
    ray[r].pending := false;
    undefine ray[r].slot;
    ray[r].state := RAY_READY;
    step_done(r);
  case PASS_WAIT:
    if ray[r].flag then
      ray[r].state := RAY_READY;
    else
      ray[r].state := RAY_PARKED;
    end;
  end;
  ray[r].flag := false;
  ray[r].pass := PASS_LOOKUP;
end;

procedure free_slot(r : ray_t);
begin
  for m : mshr_t do
    mshr[m].waiters[r] := false;
  end;
  ray[r].replay := false;
  ray[r].pins   := 0;
  if holder(r) then
    end_turn();
  end;
  release(r);
  ray[r].pending := false;
  undefine ray[r].slot;
  ray[r].full    := false;
  ray[r].way     := false;
  ray[r].flag    := false;
  ray[r].starved := false;
  ray[r].waiting := false;
  clear_seen(r);
  for q : ray_t do
    ray[r].took[q] := false;
    ray[q].seen[r] := false;
    ray[q].took[r] := false;
  end;
  ray[r].state := RAY_FREE;
  settle();
end;

-- A finished ray writes its result and its slot is freed. A new ray then
-- takes the slot unless traffic has stopped. A step that completes and a
-- ray that finishes leave the cache in the same state, so only error lines
-- and aborts finish rays.
procedure finish_ray(r : ray_t);
begin
  step_done(r);
  free_slot(r);
  if !drain & steps_left(r) then
    ray[r].state   := RAY_READY;
    ray[r].aborted := false;
  end;
end;

-- A group releases a reservation that it carried and did not use, the
-- holder's included. The release is made at the lookup instead of the
-- return, which only allows more orders. A ray that nothing in the cache
-- refers to returns at once.
procedure end_lookup(r : ray_t);
begin
  if stale & !met then
    end_records(r);
  end;
  stale := false;
  met   := false;
  if ray[r].resv = RESV_GRANTED then
    cover "holder's reservation released by a block" !COVERS |
          (holder(r) & ray[r].pass = PASS_WAIT & turn.held);
    release(r);
  end;
  settle();
  if !ray[r].starved & !holder(r) & ray[r].pass != PASS_WAIT then
    if ray[r].pass = PASS_ERROR then
      finish_ray(r);
    else
      return_group(r);
    end;
  end;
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
    ray[r].starved := false;
    ray[r].waiting := false;
    ray[r].replay  := false;
    ray[r].pins    := 0;
    ray[r].steps   := 0;
    for q : ray_t do
      ray[r].seen[q] := false;
      ray[r].took[q] := false;
    end;
  end;
  for m : mshr_t do
    mshr[m].state := MSHR_FREE;
    undefine mshr[m].slot;
    for r : ray_t do
      mshr[m].waiters[r] := false;
    end;
    mshr[m].reserved := false;
    undefine mshr[m].owner;
    mshr[m].missed   := false;
    mshr[m].served   := false;
    fill[m].busy  := false;
    fill[m].stale := false;
  end;
  for e : set_t do
    clear_line(e);
  end;
  turn.valid   := false;
  undefine turn.ray;
  turn.request := false;
  turn.held    := false;
  undefine turn.set;
  turn.passes  := 0;
  turn.kept    := false;
  abort_armed  := ABORT_ONCE;
  drain        := false;
  invalidates  := 0;
  met          := false;
  stale        := false;
end;

-- ============================================================================
-- Ray slots
-- ============================================================================

ruleset r : ray_t do

  rule "admit"
    ray[r].state = RAY_FREE & !drain & steps_left(r)
  ==>
  begin
    ray[r].state   := RAY_READY;
    ray[r].aborted := false;
  end;

  rule "issue finish"
    ray[r].state = RAY_READY & ray[r].aborted
  ==>
  begin
    issue_finish(r);
    settle();
  end;

  rule "return"
    ray[r].state = RAY_FLIGHT & ray[r].pass != PASS_LOOKUP
  ==>
  begin
    if ray[r].pass = PASS_ERROR | ray[r].pass = PASS_FINISH then
      finish_ray(r);
    else
      return_group(r);
    end;
    settle();
  end;

  -- Traffic stops with the steps in hand
  rule "leave"
    (drain | !steps_left(r)) & ray[r].state = RAY_READY & !ray[r].pending
  ==>
  begin
    free_slot(r);
  end;

end;

-- ============================================================================
-- Lookup
-- ============================================================================

ruleset r : ray_t; s : slot_t do

  rule "lookup hit"
    issuable(r, s) & line_hit(s)
  ==>
  begin
    issue(r, s);
    begin_lookup(r);
    if line[set_of(s)].failed then
      ray[r].pass := PASS_ERROR;
    else
      assert !line[set_of(s)].stale "stale data served after an invalidate";
      ray[r].pass := PASS_HIT;
    end;
    served_lane_decided(r);
    end_lookup(r);
  end;

  -- A lane of another ray that hits and replays keeps a record that pins
  -- the line through one group, and the ray is woken at once. The served
  -- lane never replays on a hit.
  rule "lookup hit replays"
    HIT_REPLAY & issuable(r, s) & line_hit(s) & !holder(r) & !line[set_of(s)].failed
  ==>
  begin
    issue(r, s);
    if pins_filled(r) & (!REPLAY_KEEP_ONCE | !ray[r].replay) then
      ray[r].replay := true;
    else
      end_records(r);
    end;
    ray[r].pass := PASS_WAIT;
    ray[r].flag := true;
    end_lookup(r);
  end;

  ruleset m : mshr_t do
    rule "lookup merge"
      issuable(r, s) & !line_hit(s) &
      mshr[m].state = MSHR_LIVE & mshr[m].slot = s
    ==>
    begin
      issue(r, s);
      begin_lookup(r);
      new_wait(r, m);
      end_lookup(r);
    end;

    rule "lookup primary miss"
      issuable(r, s) & !line_hit(s) &
      !mshr_match(s) & may_allocate(r, m) &
      !way_held(set_of(s)) & !held_against(r, set_of(s))
    ==>
    begin
      issue(r, s);
      begin_lookup(r);
      allocate(r, m);
      end_lookup(r);
    end;
  end;

  -- The holder's served lane sets its request instead of joining the mask,
  -- so the round-robin never names it
  rule "lookup full file"
    issuable(r, s) & !line_hit(s) &
    !mshr_match(s) & !can_allocate(r)
  ==>
  begin
    assert ray[r].resv = RESV_NONE "reserved MSHR not found";
    issue(r, s);
    begin_lookup(r);
    starve(r);
    if holder(r) & PRIORITY_RESERVATION then
      set_request();
    else
      ray[r].full := true;
    end;
    ray[r].pass := PASS_WAIT;
    end_lookup(r);
  end;

  -- Only a block of the holder's served lane moves the hold. The holder is
  -- woken by a way given back there and stays out of the way mask.
  rule "lookup blocked"
    issuable(r, s) & !line_hit(s) &
    !mshr_match(s) & can_allocate(r) &
    (way_held(set_of(s)) | held_against(r, set_of(s)))
  ==>
  begin
    issue(r, s);
    begin_lookup(r);
    starve(r);
    if holder(r) & HOLD_KEPT then
      if turn.held & turn.set != set_of(s) then
        wake_way_mask();
      end;
      turn.held := true;
      turn.set  := set_of(s);
    else
      cover "ray blocked by the hold" !COVERS | held_against(r, set_of(s)) &
            !way_held(set_of(s));
      ray[r].way := true;
    end;
    ray[r].pass := PASS_WAIT;
    end_lookup(r);
  end;

end;

-- A second lane of the group that found the file full or blocked merges
-- into another slot's live MSHR and takes the record. The merge is allowed
-- at any time in flight, which only adds orders.
ruleset r : ray_t; m : mshr_t do
  rule "other lane merges"
    OTHER_LANE & ray[r].state = RAY_FLIGHT & ray[r].pass = PASS_WAIT &
    !holder(r) & !has_record(r) & (ray[r].full | ray[r].way) &
    mshr[m].state = MSHR_LIVE & mshr[m].slot != ray[r].slot
  ==>
  begin
    mshr[m].waiters[r] := true;
  end;
end;

-- ============================================================================
-- Fills
-- ============================================================================

ruleset m : mshr_t; ok : boolean do
  rule "fill response"
    fill[m].busy & (ERROR_FILLS | ok)
  ==>
  var e : set_t;
  begin
    switch mshr[m].state
    case MSHR_LIVE:
      assert !mshr[m].served | (turn.valid & mshr[m].waiters[turn.ray])
             "served lane's fill without the holder as a waiter";
      e := set_of(mshr[m].slot);
      line[e].valid  := true;
      line[e].slot   := mshr[m].slot;
      line[e].failed := !ok;
      line[e].stale  := fill[m].stale;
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
    settle();
  end;
end;

-- ============================================================================
-- Registered picks
-- ============================================================================

-- The holder's request takes the next open MSHR ahead of the round-robin
ruleset m : mshr_t do
  rule "reserve for the holder"
    open_mshr(m) & !mshr[m].missed & turn.valid & turn.request
  ==>
  begin
    assert ray[turn.ray].resv = RESV_NONE "holder reserved twice";
    cover "holder reserved ahead of the round-robin" !COVERS | exists q : ray_t do ray[q].full end;
    mshr[m].reserved    := true;
    mshr[m].owner       := turn.ray;
    ray[turn.ray].resv  := RESV_GRANTED;
    ray[turn.ray].full  := false;
    turn.request        := false;
    wake(turn.ray);
  end;
end;

-- The round-robin is free to pick any waiter, which allows every order the
-- pointer allows and more. A ray starved by it gets the turn.
ruleset m : mshr_t; q : ray_t do
  rule "reserve for a full-file waiter"
    open_mshr(m) & ray[q].full & !(turn.valid & turn.request) & ray[q].resv = RESV_NONE
  ==>
  begin
    assert !(turn.valid & turn.ray != q & ray[turn.ray].full) "MSHR reserved past the holder";
    mshr[m].reserved := true;
    mshr[m].owner    := q;
    ray[q].full      := false;
    ray[q].resv      := RESV_GRANTED;
    wake(q);
  end;
end;

ruleset q : ray_t do
  rule "turn pick lands"
    !turn.valid & pickable(q)
  ==>
  begin
    grant_turn(q);
  end;
end;

-- ============================================================================
-- Invalidate and abort
-- ============================================================================

ruleset s : slot_t do
  rule "invalidate"
    INVALIDATES & !drain & invalidates < INVALIDATE_LIMIT
  ==>
  var e : set_t;
  begin
    invalidates := invalidates + 1;
    e := set_of(s);
    if line[e].valid & line[e].slot = s then
      clear_line(e);
    end;
    for m : mshr_t do
      if mshr[m].state = MSHR_LIVE & mshr[m].slot = s then
        mshr[m].state := MSHR_POISONED;
        undefine mshr[m].slot;
        fill[m].stale := true;
        for r : ray_t do
          if mshr[m].waiters[r] then
            wake(r);
            drop_record(r, m);
          end;
        end;
        give_back(e);
      end;
      if mshr[m].state = MSHR_FILLED & mshr[m].slot = s then
        for r : ray_t do
          if mshr[m].waiters[r] then
            drop_record(r, m);
          end;
        end;
      end;
    end;
    settle();
  end;
end;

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
-- wake-up from the liveness check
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
-- Ownership and data
-- ============================================================================

invariant "one live MSHR per slot"
  forall a : mshr_t do forall b : mshr_t do
    (a != b & mshr[a].state = MSHR_LIVE & mshr[b].state = MSHR_LIVE) ->
      set_of(mshr[a].slot) != set_of(mshr[b].slot)
  end end;

invariant "never a valid line and a live MSHR for one slot"
  forall m : mshr_t do
    mshr[m].state = MSHR_LIVE -> !line[set_of(mshr[m].slot)].valid
  end;

invariant "one filled MSHR per way"
  forall a : mshr_t do forall b : mshr_t do
    (a != b & mshr[a].state = MSHR_FILLED &
     (mshr[b].state = MSHR_LIVE | mshr[b].state = MSHR_FILLED)) ->
      set_of(mshr[a].slot) != set_of(mshr[b].slot)
  end end;

invariant "pinned line kept in its way"
  forall m : mshr_t do
    (mshr[m].state = MSHR_FILLED & pinned(m)) ->
      (line[set_of(mshr[m].slot)].valid & line[set_of(mshr[m].slot)].slot = mshr[m].slot)
  end;

invariant "no stale line installed"
  forall e : set_t do line[e].valid -> !line[e].stale end;

invariant "allocated MSHR owns exactly one fill"
  forall m : mshr_t do
    (mshr[m].state = MSHR_LIVE | mshr[m].state = MSHR_POISONED) = fill[m].busy
  end;

invariant "poisoned MSHR has no waiters"
  forall m : mshr_t do forall r : ray_t do
    mshr[m].state = MSHR_POISONED -> !mshr[m].waiters[r]
  end end;

-- ============================================================================
-- Wake-up and turn
-- ============================================================================

-- A parked ray needs an event that will come. The holder blocked in its held
-- set needs that set's way to be held, because only its give-back wakes it.
invariant "parked ray has a waker"
  forall r : ray_t do
    ray[r].state = RAY_PARKED ->
      (ray[r].full | ray[r].way |
       (holder(r) & (turn.request | (turn.held & way_held(turn.set)))) |
       exists m : mshr_t do mshr[m].state = MSHR_LIVE & mshr[m].waiters[r] end)
  end;

invariant "one wait record per ray"
  forall r : ray_t do forall a : mshr_t do forall b : mshr_t do
    (a != b & mshr[a].waiters[r]) -> !mshr[b].waiters[r]
  end end end;

invariant "one reservation per ray"
  forall a : mshr_t do forall b : mshr_t do
    (a != b & mshr[a].reserved & mshr[b].reserved) -> mshr[a].owner != mshr[b].owner
  end end;

invariant "reservation owner can use it"
  forall m : mshr_t do
    mshr[m].reserved ->
      (mshr[m].state = MSHR_FREE & ray[mshr[m].owner].resv != RESV_NONE &
       ray[mshr[m].owner].state != RAY_FREE)
  end;

invariant "free MSHR reaches the holder's request"
  !MISSED_CHECK | forall m : mshr_t do
    (open_mshr(m) & turn.valid & turn.request) -> !mshr[m].missed
  end;

invariant "holder's request only without a reservation"
  (turn.valid & turn.request) -> ray[turn.ray].resv = RESV_NONE;

invariant "holder is starved and in use"
  turn.valid -> (ray[turn.ray].state != RAY_FREE &
                 (FLAG_KEPT_IN_FLIGHT -> ray[turn.ray].starved));

invariant "holder outside the masks"
  turn.valid & PRIORITY_RESERVATION & HOLD_KEPT -> (!ray[turn.ray].way &
                                        (turn.request -> !ray[turn.ray].full));

invariant "waiter bits only for live rays"
  forall m : mshr_t do forall r : ray_t do
    (mshr[m].waiters[r] | ray[r].full | ray[r].way | ray[r].starved) -> ray[r].state != RAY_FREE
  end end;

-- ============================================================================
-- Reachability
-- ============================================================================

cover "holder parked on its held set"
  !COVERS | turn.valid & turn.held & ray[turn.ray].state = RAY_PARKED;

cover "holder parked on its request beside a full-file waiter"
  !COVERS | turn.valid & turn.request & ray[turn.ray].state = RAY_PARKED &
  exists q : ray_t do ray[q].full end;

cover "holder reserved again after a block"
  !COVERS | turn.valid & turn.held & ray[turn.ray].resv != RESV_NONE;

cover "three rays starved at once"
  !COVERS | RAY_COUNT < 3 | exists a : ray_t do exists b : ray_t do exists c : ray_t do
    a != b & b != c & a != c & ray[a].starved & ray[b].starved & ray[c].starved
  end end end;

cover "holder finished by an error line"
  !COVERS | !ERROR_FILLS | (turn.valid & ray[turn.ray].pass = PASS_ERROR);

cover "holder aborted with a reservation"
  !COVERS | !ABORT_ONCE | (turn.valid & ray[turn.ray].aborted & ray[turn.ray].resv != RESV_NONE);

-- A state cover, so that a run without invalidates can keep its covers.
-- The invalidate of the pinned slot is enabled in every state that hits it.
cover "pinned line open to the invalidate"
  !COVERS | !INVALIDATES | (!drain & invalidates < INVALIDATE_LIMIT &
    exists m : mshr_t do mshr[m].state = MSHR_FILLED & pinned(m) end);

cover "pin kept through a replay"
  !COVERS | !HIT_REPLAY | exists r : ray_t do ray[r].replay & pins_filled(r) end;

cover "holder with a record of another lane"
  !COVERS | !OTHER_LANE | (turn.valid & !turn.kept & has_record(turn.ray));

-- Checked in the drain states only, which the stop enters from every state.
-- Every other state meets the property at once, so far fewer states are
-- left to prove once the search ends.
liveness "unit drains" !DRAIN_CHECK | !drain | quiescent();
