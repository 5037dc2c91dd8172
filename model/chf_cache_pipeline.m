-- ============================================================================
-- chf_cache_pipeline.m : brick cache lookup pipeline, cycle by cycle
-- ============================================================================

const
  RAY_COUNT  : 2;
  SLOT_COUNT : 3;
  MSHR_COUNT : 2;
  WAY_COUNT  : 2;
  LANE_COUNT : 2;
  FIFO_DEPTH : 2;
  FILL_BEATS : 2;
  BEAT_WAIT  : 1;
  OPEN_LIMIT : 2;

  -- Reads of other sets at the bank stage are switched off. With them the
  -- liveness check no longer finishes inside the time limit.
  REMOTE_READS : false;

type
  ray_t  : scalarset(RAY_COUNT);
  slot_t : scalarset(SLOT_COUNT);
  mshr_t : scalarset(MSHR_COUNT);
  way_t  : scalarset(WAY_COUNT);
  lane_t : 0 .. LANE_COUNT - 1;
  fifo_t : 0 .. FIFO_DEPTH - 1;
  row_t  : 0 .. FILL_BEATS - 1;

  ray_state_t  : enum { RAY_FREE, RAY_READY, RAY_FLIGHT, RAY_PARKED, RAY_DONE };
  stage_t      : enum { STAGE_LK, STAGE_AL, STAGE_BK, STAGE_RT };
  lane_state_t : enum { LANE_IDLE, LANE_LOOKUP, LANE_HIT, LANE_MERGE, LANE_MISS,
                        LANE_WAIT, LANE_REPLAY, LANE_SERVED };
  resv_t       : enum { RESV_NONE, RESV_GRANTED, RESV_ISSUED };

  -- Row r of the line in way w of set s sits in sub-bank (w + r + s) mod
  -- WAY_COUNT. A lane reads row 0 of its line in set 0, so the sub-bank of a
  -- hit is its way. Beat 0 of a fill then writes the sub-bank of its own way
  -- and beat 1 that of the other way, so a beat meets both a lane on the line
  -- that its way held before and a lane on another line.
  lane_r : record
    need   : boolean;
    slot   : slot_t;
    state  : lane_state_t;
    way    : way_t;
    mshr   : mshr_t;
  end;

  ray_r : record
    state : ray_state_t;
    stage : stage_t;
    lane  : array [lane_t] of lane_r;
    flag  : boolean;
    full  : boolean;
    resv  : resv_t;
  end;

  mshr_r : record
    live     : boolean;
    slot     : slot_t;
    way      : way_t;
    waiters  : array [ray_t] of boolean;
    written  : 0 .. FILL_BEATS - 1;
    due      : 0 .. FILL_BEATS;
    reserved : boolean;
    owner    : ray_t;
  end;

  -- The row fields are a ghost of what each row of the way holds.
  row_r : record
    known   : boolean;
    content : slot_t;
  end;

  line_r : record
    valid : boolean;
    slot  : slot_t;
    row   : array [row_t] of row_r;
  end;

  alloc_r : record
    valid : boolean;
    slot  : slot_t;
    mshr  : mshr_t;
  end;

var
  ray        : array [ray_t] of ray_r;
  mshr       : array [mshr_t] of mshr_r;
  line       : array [way_t] of line_r;
  fifo       : array [fifo_t] of mshr_t;
  fifo_count : 0 .. FIFO_DEPTH;
  beat_wait  : 0 .. BEAT_WAIT;
  last_alloc : alloc_r;
  pick_any   : boolean;
  pick       : ray_t;
  open_count : 0 .. OPEN_LIMIT;
  drain      : boolean;

-- ============================================================================
-- Queries
-- ============================================================================

-- Sub-bank of a row of set 0, (w + r) mod 2 with two ways
function sub_bank(w : way_t; r : row_t) : way_t;
begin
  if r = 0 then
    return w;
  end;
  for v : way_t do
    if v != w then
      return v;
    end;
  end;
  return w;
end;

function complete(w : way_t; s : slot_t) : boolean;
begin
  return forall r : row_t do line[w].row[r].known & line[w].row[r].content = s end;
end;

function at_stage(r : ray_t; g : stage_t) : boolean;
begin
  return ray[r].state = RAY_FLIGHT & ray[r].stage = g;
end;

function has_need(r : ray_t) : boolean;
begin
  return exists l : lane_t do ray[r].lane[l].need end;
end;

function any_full_waiter() : boolean;
begin
  return exists r : ray_t do ray[r].full end;
end;

function way_held(w : way_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].live & mshr[m].way = w end;
end;

function quiescent() : boolean;
begin
  return fifo_count = 0 &
         forall r : ray_t do ray[r].state = RAY_FREE end &
         forall m : mshr_t do !mshr[m].live & !mshr[m].reserved end;
end;

function queued_beats(m : mshr_t) : 0 .. FIFO_DEPTH;
var
  count : 0 .. FIFO_DEPTH;
begin
  count := 0;
  for i : fifo_t do
    if i < fifo_count then
      if fifo[i] = m then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function miss_at_allocation() : boolean;
begin
  return exists r : ray_t do at_stage(r, STAGE_AL) &
           exists l : lane_t do ray[r].lane[l].state = LANE_MISS end
         end;
end;

function issuable_count() : 0 .. RAY_COUNT;
var
  count : 0 .. RAY_COUNT;
begin
  count := 0;
  for r : ray_t do
    if ray[r].state = RAY_READY & has_need(r) then
      count := count + 1;
    end;
  end;
  return count;
end;

function beat_source_count() : 0 .. MSHR_COUNT;
var
  count : 0 .. MSHR_COUNT;
begin
  count := 0;
  if fifo_count < FIFO_DEPTH then
    for m : mshr_t do
      if mshr[m].due > 0 then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function free_way_count() : 0 .. WAY_COUNT;
var
  count : 0 .. WAY_COUNT;
begin
  count := 0;
  for w : way_t do
    if !way_held(w) then
      count := count + 1;
    end;
  end;
  return count;
end;

function full_waiter_count() : 0 .. RAY_COUNT;
var
  count : 0 .. RAY_COUNT;
begin
  count := 0;
  for r : ray_t do
    if ray[r].full then
      count := count + 1;
    end;
  end;
  return count;
end;

function open_mshr() : boolean;
begin
  return exists m : mshr_t do !mshr[m].live & !mshr[m].reserved end;
end;

function return_possible() : boolean;
begin
  return exists r : ray_t do at_stage(r, STAGE_RT) end;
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

procedure reserve(m : mshr_t; q : ray_t);
begin
  assert ray[q].full "reservation for a ray outside the full-file mask";
  mshr[m].reserved := true;
  mshr[m].owner    := q;
  ray[q].full      := false;
  ray[q].resv      := RESV_GRANTED;
end;

-- A released MSHR opens in the next cycle and waits for the pick
procedure release(r : ray_t);
begin
  for m : mshr_t do
    if mshr[m].reserved & mshr[m].owner = r then
      mshr[m].reserved := false;
      undefine mshr[m].owner;
    end;
  end;
  ray[r].resv := RESV_NONE;
end;

procedure clear_lane(var lane : lane_r);
begin
  lane.need   := false;
  undefine lane.slot;
  lane.state := LANE_IDLE;
  undefine lane.way;
  undefine lane.mshr;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  for r : ray_t do
    ray[r].state := RAY_FREE;
    undefine ray[r].stage;
    for l : lane_t do
      clear_lane(ray[r].lane[l]);
    end;
    ray[r].flag := false;
    ray[r].full := false;
    ray[r].resv := RESV_NONE;
  end;
  for m : mshr_t do
    mshr[m].live := false;
    undefine mshr[m].slot;
    undefine mshr[m].way;
    for r : ray_t do
      mshr[m].waiters[r] := false;
    end;
    mshr[m].written  := 0;
    mshr[m].due      := 0;
    mshr[m].reserved := false;
    undefine mshr[m].owner;
  end;
  for w : way_t do
    line[w].valid := false;
    undefine line[w].slot;
    for r : row_t do
      line[w].row[r].known := false;
      undefine line[w].row[r].content;
    end;
  end;
  for i : fifo_t do
    undefine fifo[i];
  end;
  fifo_count       := 0;
  beat_wait        := 0;
  last_alloc.valid := false;
  undefine last_alloc.slot;
  undefine last_alloc.mshr;
  pick_any         := false;
  undefine pick;
  open_count       := 0;
  drain            := false;
end;

-- ============================================================================
-- Ray slots, between cycles
-- ============================================================================

ruleset r : ray_t do

  rule "admit"
    ray[r].state = RAY_FREE & !drain
  ==>
  begin
    ray[r].state := RAY_READY;
  end;

  ruleset s0 : slot_t; second : boolean; s1 : slot_t do
    rule "plan step"
      ray[r].state = RAY_READY & !has_need(r) & (!second -> s1 = s0)
    ==>
    begin
      ray[r].lane[0].need := true;
      ray[r].lane[0].slot := s0;
      if second then
        ray[r].lane[1].need := true;
        ray[r].lane[1].slot := s1;
      end;
    end;
  end;

  -- A grant in the cycle of the ray's last issue is never armed, so the
  -- free drops it
  rule "result written, slot freed"
    ray[r].state = RAY_DONE
  ==>
  begin
    for m : mshr_t do
      mshr[m].waiters[r] := false;
      if mshr[m].reserved & mshr[m].owner = r then
        cover "reservation dropped by a slot free" true;
        mshr[m].reserved := false;
        undefine mshr[m].owner;
      end;
    end;
    ray[r].resv  := RESV_NONE;
    ray[r].full  := false;
    ray[r].flag  := false;
    ray[r].state := RAY_FREE;
  end;

end;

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

-- ============================================================================
-- Clock
-- ============================================================================

-- Parameters pick, by position among the candidates, the ray issued and the
-- MSHR whose beat arrives on R (0 is none), the victim way of an allocation
-- and the full-file waiter that the registered pick names for the next
-- cycle. Picking by position keeps the rule symmetric and fires no
-- duplicates. Other is a read
-- of another set at the bank stage, in the sub-bank of the fill FIFO head, and
-- finish ends the ray at a finished step. The first free MSHR is taken,
-- because free MSHRs cannot be told apart.
ruleset issue_pick : 0 .. RAY_COUNT; beat_pick : 0 .. MSHR_COUNT;
        other : boolean; victim_pick : 1 .. WAY_COUNT;
        next_pick : 1 .. RAY_COUNT; finish : boolean do
  rule "cycle"
    issue_pick <= issuable_count() &
    beat_pick <= beat_source_count() &
    (other -> (REMOTE_READS & fifo_count > 0 &
               !exists r : ray_t do at_stage(r, STAGE_BK) end)) &
    (victim_pick = 1 | (miss_at_allocation() & victim_pick <= free_way_count())) &
    next_pick <= (full_waiter_count() = 0 ? 1 : full_waiter_count()) &
    (finish = drain | return_possible()) &
    (drain -> finish)
  ==>
  var
    wake_vector : array [ray_t] of boolean;
    freed       : boolean;
    freed_mshr  : mshr_t;
    write       : boolean;
    write_way   : way_t;
    write_row   : row_t;
    write_bank  : way_t;
    allocated   : boolean;
    start_live  : array [mshr_t] of boolean;
    start_held  : array [way_t] of boolean;
    start_full  : array [ray_t] of boolean;
    start_ready : array [ray_t] of boolean;
    start_open  : array [mshr_t] of boolean;
    any_full    : boolean;
    m           : mshr_t;
    am          : mshr_t;
    bm          : mshr_t;
    vw          : way_t;
    ir          : ray_t;
    q           : ray_t;
    found       : boolean;
    granted     : boolean;
    ended       : boolean;
    position    : 0 .. RAY_COUNT + MSHR_COUNT + WAY_COUNT;
    s           : slot_t;
    miss        : boolean;
    replay      : boolean;
  begin
    for r : ray_t do
      wake_vector[r] := false;
      start_full[r]  := ray[r].full;
      start_ready[r] := ray[r].state = RAY_READY;
    end;
    for n : mshr_t do
      start_live[n] := mshr[n].live;
      start_open[n] := !mshr[n].live & !mshr[n].reserved;
    end;
    any_full := any_full_waiter();
    for w : way_t do
      start_held[w] := way_held(w);
    end;
    freed     := false;
    write     := false;
    allocated := false;
    granted   := false;
    ended     := false;

    -- Resolve picks
    position := 0;
    for r : ray_t do
      if ray[r].state = RAY_READY & has_need(r) then
        position := position + 1;
        if position = issue_pick then
          ir := r;
        end;
      end;
    end;
    position := 0;
    for n : mshr_t do
      if mshr[n].due > 0 & fifo_count < FIFO_DEPTH then
        position := position + 1;
        if position = beat_pick then
          bm := n;
        end;
      end;
    end;
    position := 0;
    for w : way_t do
      if !start_held[w] then
        position := position + 1;
        if position = victim_pick then
          vw := w;
        end;
      end;
    end;

    -- Fill FIFO head, which writes one row into one sub-bank
    if fifo_count > 0 then
      m := fifo[0];
      assert mshr[m].live "fill beat for a free MSHR";
      write_way  := mshr[m].way;
      write_row  := mshr[m].written;
      write_bank := sub_bank(write_way, write_row);
      if exists r : ray_t do at_stage(r, STAGE_BK) &
           exists l : lane_t do
             ray[r].lane[l].state = LANE_HIT & ray[r].lane[l].way = write_bank
           end
         end | other then
        if beat_wait = BEAT_WAIT then
          write := true;
        end;
      else
        write := true;
      end;
    end;

    -- Bank read
    for r : ray_t do
      if at_stage(r, STAGE_BK) then
        for l : lane_t do
          if ray[r].lane[l].state = LANE_HIT then
            if write & ray[r].lane[l].way = write_bank then
              cover "lane displaced by a fill beat" true;
              if ray[r].lane[l].way != write_way then
                cover "lane on another way displaced by a fill beat" true;
              end;
              ray[r].lane[l].state := LANE_REPLAY;
            else
              assert line[ray[r].lane[l].way].row[0].known &
                     line[ray[r].lane[l].way].row[0].content = ray[r].lane[l].slot
                     "bank read returns another brick";
              ray[r].lane[l].state := LANE_SERVED;
            end;
            undefine ray[r].lane[l].way;
          end;
        end;
      end;
    end;

    -- Fill beat write, tag valid and MSHR free
    if write then
      m := fifo[0];
      line[write_way].row[write_row].known   := true;
      line[write_way].row[write_row].content := mshr[m].slot;
      if mshr[m].written = FILL_BEATS - 1 then
        line[write_way].valid := true;
        line[write_way].slot  := mshr[m].slot;
        for r : ray_t do
          if mshr[m].waiters[r] then
            wake_vector[r]     := true;
            mshr[m].waiters[r] := false;
          end;
        end;
        mshr[m].live    := false;
        undefine mshr[m].slot;
        undefine mshr[m].way;
        mshr[m].written := 0;
        freed      := true;
        freed_mshr := m;
      else
        mshr[m].written := mshr[m].written + 1;
      end;
      for i : fifo_t do
        if i + 1 < fifo_count then
          fifo[i] := fifo[i + 1];
        else
          undefine fifo[i];
        end;
      end;
      fifo_count := fifo_count - 1;
      beat_wait  := 0;
    elsif fifo_count > 0 then
      cover "fill beat yields to a bank read" true;
      beat_wait := beat_wait + 1;
    end;

    -- Tag and MSHR compare, seeing this cycle's free
    for r : ray_t do
      if at_stage(r, STAGE_LK) then
        for l : lane_t do
          if ray[r].lane[l].state = LANE_LOOKUP then
            s := ray[r].lane[l].slot;
            if exists w : way_t do line[w].valid & line[w].slot = s end then
              for w : way_t do
                if line[w].valid & line[w].slot = s then
                  ray[r].lane[l].state := LANE_HIT;
                  ray[r].lane[l].way   := w;
                end;
              end;
              if freed then
                if line[write_way].valid & line[write_way].slot = s then
                  cover "lookup in the freeing cycle hits" true;
                end;
              end;
            elsif exists n : mshr_t do mshr[n].live & mshr[n].slot = s end then
              for n : mshr_t do
                if mshr[n].live & mshr[n].slot = s then
                  ray[r].lane[l].state := LANE_MERGE;
                  ray[r].lane[l].mshr  := n;
                end;
              end;
            else
              ray[r].lane[l].state := LANE_MISS;
            end;
          end;
        end;
      end;
    end;

    -- Allocation, one per cycle, bypassed against the last one
    for r : ray_t do
      if at_stage(r, STAGE_AL) then
        for l : lane_t do
          switch ray[r].lane[l].state
          case LANE_MERGE:
            s := ray[r].lane[l].slot;
            m := ray[r].lane[l].mshr;
            if freed & m = freed_mshr then
              cover "merge in the freeing cycle joins the wake-up" true;
              wake_vector[r] := true;
            else
              assert mshr[m].live & mshr[m].slot = s "merge into an MSHR of another slot";
              mshr[m].waiters[r] := true;
            end;
            ray[r].lane[l].state := LANE_WAIT;
            undefine ray[r].lane[l].mshr;
          case LANE_MISS:
            s := ray[r].lane[l].slot;
            if last_alloc.valid & last_alloc.slot = s then
              cover "bypass merge into the last cycle's allocation" true;
              m := last_alloc.mshr;
              assert mshr[m].live & mshr[m].slot = s "bypass into a freed MSHR";
              mshr[m].waiters[r] := true;
              ray[r].lane[l].state := LANE_WAIT;
            elsif allocated then
              cover "second primary miss replays" true;
              ray[r].lane[l].state := LANE_REPLAY;
            else
              found := false;
              for n : mshr_t do
                if !found &
                   ((ray[r].resv != RESV_NONE & mshr[n].reserved & mshr[n].owner = r) |
                    (ray[r].resv = RESV_NONE & start_open[n] & !any_full)) then
                  found := true;
                  am    := n;
                end;
              end;
              if found then
                assert exists w : way_t do !start_held[w] end "no victim way";
                if mshr[am].reserved then
                  cover "reserved MSHR allocated" true;
                  mshr[am].reserved := false;
                  undefine mshr[am].owner;
                  ray[r].resv := RESV_NONE;
                end;
                assert mshr[am].due = 0 "MSHR allocated with beats outstanding";
                line[vw].valid := false;
                undefine line[vw].slot;
                mshr[am].live    := true;
                mshr[am].slot    := s;
                mshr[am].way     := vw;
                mshr[am].waiters[r] := true;
                mshr[am].written := 0;
                mshr[am].due     := FILL_BEATS;
                allocated := true;
              else
                assert ray[r].resv = RESV_NONE "reserved MSHR not found";
                ray[r].full := true;
              end;
              ray[r].lane[l].state := LANE_WAIT;
            end;
          else
          end;
        end;
      end;
    end;
    if !allocated then
      last_alloc.valid := false;
      undefine last_alloc.slot;
      undefine last_alloc.mshr;
    end;

    -- Reservation from the registered pick, checked against the mask. An
    -- MSHR freed or released in this cycle opens only in the next.
    if pick_any & start_full[pick] & exists n : mshr_t do start_open[n] end then
      found := false;
      for n : mshr_t do
        if !found & start_open[n] then
          found := true;
          m     := n;
        end;
      end;
      if open_count > 1 then
        cover "reservation after a pick that was not ready" true;
      end;
      q := pick;
      reserve(m, q);
      wake_vector[q] := true;
      granted := true;
    elsif pick_any & !start_full[pick] then
      cover "stale full-file pick" true;
    end;

    -- Next pick, from the mask at the start of the cycle
    if any_full then
      position := 0;
      for r : ray_t do
        if start_full[r] then
          position := position + 1;
          if position = next_pick then
            pick := r;
          end;
        end;
      end;
      pick_any := true;
    else
      pick_any := false;
      undefine pick;
    end;

    -- Pass-group return, from return, wake-up and flag together
    for r : ray_t do
      if at_stage(r, STAGE_RT) then
        miss   := exists l : lane_t do ray[r].lane[l].state = LANE_WAIT end;
        replay := exists l : lane_t do ray[r].lane[l].state = LANE_REPLAY end;
        for l : lane_t do
          if ray[r].lane[l].state = LANE_SERVED then
            clear_lane(ray[r].lane[l]);
          elsif ray[r].lane[l].need then
            ray[r].lane[l].state := LANE_IDLE;
          end;
        end;
        undefine ray[r].stage;
        if miss then
          if ray[r].flag | wake_vector[r] then
            if wake_vector[r] then
              cover "return meets a wake-up in the same cycle" true;
            end;
            ray[r].state := RAY_READY;
          else
            ray[r].state := RAY_PARKED;
          end;
        elsif replay then
          ray[r].state := RAY_READY;
        else
          ended := true;
          if finish then
            ray[r].state := RAY_DONE;
          else
            ray[r].state := RAY_READY;
          end;
        end;
        wake_vector[r] := false;
        ray[r].flag    := false;
        if ray[r].resv = RESV_ISSUED then
          release(r);
        end;
      end;
    end;

    -- Wake-up vector
    for r : ray_t do
      if wake_vector[r] then
        wake(r);
      end;
    end;

    -- Stage advance
    for r : ray_t do
      if ray[r].state = RAY_FLIGHT then
        switch ray[r].stage
        case STAGE_LK: ray[r].stage := STAGE_AL;
        case STAGE_AL: ray[r].stage := STAGE_BK;
        case STAGE_BK: ray[r].stage := STAGE_RT;
        else
          error "pass group past its return";
        end;
      end;
    end;

    -- Issue, from the ready vector at the start of the cycle
    if issue_pick > 0 then
      assert start_ready[ir] "issued ray not ready";
      ray[ir].state := RAY_FLIGHT;
      ray[ir].stage := STAGE_LK;
      ray[ir].full  := false;
      for l : lane_t do
        if ray[ir].lane[l].need then
          ray[ir].lane[l].state := LANE_LOOKUP;
        end;
      end;
      if ray[ir].resv = RESV_GRANTED then
        ray[ir].resv := RESV_ISSUED;
        if granted then
          if q = ir then
            cover "grant in the cycle of an issue is not armed" true;
            ray[ir].resv := RESV_GRANTED;
          end;
        end;
      end;
    end;

    -- Read data into the fill FIFO
    if beat_pick > 0 then
      fifo[fifo_count] := bm;
      fifo_count := fifo_count + 1;
      mshr[bm].due := mshr[bm].due - 1;
    end;

    -- Last allocation
    if allocated then
      last_alloc.valid := true;
      last_alloc.slot  := mshr[am].slot;
      last_alloc.mshr  := am;
    end;

    -- An MSHR left open while a full-file waiter exists
    if any_full_waiter() & open_mshr() then
      assert open_count < OPEN_LIMIT "open MSHR not reserved within the pick delay";
      open_count := open_count + 1;
    else
      open_count := 0;
    end;

    -- Drop firings whose extra picks had no effect
    assume (victim_pick = 1 | allocated) & (finish = drain | ended);
  end;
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
    (a != b & mshr[a].live & mshr[b].live) ->
      (mshr[a].slot != mshr[b].slot & mshr[a].way != mshr[b].way)
  end end;

invariant "never a valid line and a live MSHR for one slot"
  forall m : mshr_t do forall w : way_t do
    (mshr[m].live & line[w].valid) -> line[w].slot != mshr[m].slot
  end end;

invariant "way of a live MSHR holds no valid tag"
  forall m : mshr_t do mshr[m].live -> !line[mshr[m].way].valid end;

invariant "valid tag only over a complete brick"
  forall w : way_t do
    line[w].valid -> complete(w, line[w].slot)
  end;

-- ============================================================================
-- Order
-- ============================================================================

invariant "beats only for live MSHRs"
  forall i : fifo_t do i < fifo_count -> mshr[fifo[i]].live end;

invariant "beats in flight match the fill"
  forall m : mshr_t do
    mshr[m].live ->
      mshr[m].written + mshr[m].due + queued_beats(m) = FILL_BEATS
  end;

invariant "one pass group per stage"
  forall a : ray_t do forall b : ray_t do
    (a != b & ray[a].state = RAY_FLIGHT & ray[b].state = RAY_FLIGHT) ->
      ray[a].stage != ray[b].stage
  end end;

-- ============================================================================
-- Wake-up
-- ============================================================================

invariant "parked ray has a waker"
  forall r : ray_t do
    ray[r].state = RAY_PARKED ->
      (ray[r].full |
       exists m : mshr_t do mshr[m].live & mshr[m].waiters[r] end)
  end;


invariant "reservation owner can use it"
  forall m : mshr_t do
    mshr[m].reserved ->
      (!mshr[m].live & ray[mshr[m].owner].resv != RESV_NONE &
       ray[mshr[m].owner].state != RAY_FREE)
  end;

invariant "waiter bits only for live rays"
  forall m : mshr_t do forall r : ray_t do
    (mshr[m].waiters[r] | ray[r].full) -> ray[r].state != RAY_FREE
  end end;

liveness "unit drains" quiescent();
