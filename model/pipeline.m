-- Copertino-TLB fill and shootdown pipeline, one rule firing per clock cycle

const
  SLOT_COUNT: 2;   -- outstanding-request slots, eight in hardware
  WALK_COUNT: 2;   -- walk slots, four in hardware

  -- Tie-breaks and waits of the specified design. Flipping one of them
  -- replays a counterexample.
  MARK_BEATS_ANSWER: true;
  BUMP_BEATS_FILL: true;
  WAIT_PRE_BUMP_RESPONSES: true;
  NO_JOIN_ANSWERING_WALK: true;

type
  slot_id: 0..SLOT_COUNT-1;
  walk_id: 0..WALK_COUNT-1;
  value_t: enum { OLD, NEW };
  epoch_t: 0..1;   -- 16 bits in hardware, one bump per run here

  slot_state_t: enum { SLOT_FREE, SLOT_PIPE, SLOT_WALK, SLOT_RESP };
  walk_state_t: enum { WALK_IDLE, WALK_START, WALK_ISSUE, WALK_READ, WALK_DATA };
  engine_state_t: enum { ENGINE_IDLE, ENGINE_HOLD, ENGINE_BUMP, ENGINE_APPLY, ENGINE_DONE };
  l1_inv_t: enum { L1_WAIT, L1_REQ, L1_ACKED };
  event_t: enum { EVENT_NONE, EVENT_CHANGE, EVENT_COMMAND };
  beat_t: 0..WALK_COUNT+1;   -- R beat for walk 0..WALK_COUNT-1, the range walker, or none
  pick_t: 0..WALK_COUNT;     -- step datapath user, WALK_COUNT for a walk of another page

  entry_t: record
    valid: boolean;
    value: value_t;
  end;

  -- S1 register holds the request, S2 register the S1 compare and SRAM read
  stage_t: record
    valid: boolean;
    slot: slot_id;
    range_hit: boolean;
    range_value: value_t;
    page_hit: boolean;
    page_value: value_t;
  end;

  slot_t: record
    state: slot_state_t;
    value: value_t;
    before_bump: boolean;
  end;

  walk_t: record
    state: walk_state_t;
    epoch: epoch_t;
    mark: boolean;
    value: value_t;
    attached: array [slot_id] of boolean;
    early: boolean;   -- ghost: started before the bump
  end;

  fill_t: record
    valid: boolean;
    value: value_t;
    epoch: epoch_t;
    early: boolean;   -- ghost
  end;

  range_walker_t: record
    busy: boolean;
    epoch: epoch_t;
    early: boolean;   -- ghost
  end;

  state_t: record
    memory: value_t;
    epoch: epoch_t;
    bumped: boolean;   -- ghost
    s1: stage_t;
    s2: stage_t;
    page: entry_t;
    range: entry_t;
    slots: array [slot_id] of slot_t;
    walks: array [walk_id] of walk_t;
    fill: fill_t;
    range_walker: range_walker_t;
    engine: engine_state_t;
    invalidated: boolean;
    l1_inv: l1_inv_t;
    l1_entry: entry_t;   -- the L1 TLB copy of the page
  end;

var
  st: state_t;

function walk_needs_datapath(w: walk_t): boolean;
begin
  return w.state = WALK_START | w.state = WALK_ISSUE | w.state = WALK_DATA;
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_walk(var w: walk_t);
begin
  undefine w;
  w.state := WALK_IDLE;
  w.mark := false;
  for i: slot_id do
    w.attached[i] := false;
  end;
end;

procedure clear_slot(var s: slot_t);
begin
  undefine s;
  s.state := SLOT_FREE;
  s.before_bump := false;
end;

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.valid := false;
end;

startstate
begin
  undefine st;
  st.memory := OLD;
  st.epoch := 0;
  st.bumped := false;
  clear_stage(st.s1);
  clear_stage(st.s2);
  clear_entry(st.page);
  clear_entry(st.range);
  for i: slot_id do
    clear_slot(st.slots[i]);
  end;
  for w: walk_id do
    clear_walk(st.walks[w]);
  end;
  undefine st.fill;
  st.fill.valid := false;
  undefine st.range_walker;
  st.range_walker.busy := false;
  st.engine := ENGINE_IDLE;
  st.invalidated := false;
  st.l1_inv := L1_WAIT;
  clear_entry(st.l1_entry);
end;

ruleset request: boolean;
        l1_ready: boolean;
        beat: beat_t;
        pick: pick_t;
        event: event_t;
        l1_ack: boolean do

rule "clock"
  -- only meaningful input combinations
  (beat = WALK_COUNT + 1
   | (beat < WALK_COUNT & st.walks[beat].state = WALK_READ)
   | (beat = WALK_COUNT & st.range_walker.busy))
  & (event != EVENT_CHANGE | (st.memory = OLD & st.engine = ENGINE_IDLE))
  & (event != EVENT_COMMAND | (st.memory = NEW & st.engine = ENGINE_IDLE))
  & (!l1_ack | st.l1_inv = L1_REQ)
  & (pick = WALK_COUNT | walk_needs_datapath(st.walks[pick]))
==>
var
  o: state_t;
  bump_now: boolean;
  answering: array [walk_id] of boolean;
  fill_write: boolean;
  port_busy: boolean;
  joined: boolean;
  started: boolean;
  accepted: boolean;
  free_slot_found: boolean;
  sent: boolean;
  new_epoch: epoch_t;
begin
  o := st;
  bump_now := o.engine = ENGINE_BUMP;
  if bump_now then
    assert o.epoch < 1 "epoch wraps";
    new_epoch := o.epoch + 1;
  else
    new_epoch := o.epoch;
  end;

  -- walks: one step-datapath event per cycle, for walk pick
  for w: walk_id do
    answering[w] := false;
  end;
  for w: walk_id do
    alias walk: st.walks[w]; old: o.walks[w] do
      if w = pick & walk_needs_datapath(old) then
        if old.state = WALK_START then
          walk.state := WALK_ISSUE;
        elsif old.state = WALK_ISSUE then
          walk.state := WALK_READ;
        elsif old.mark | (bump_now & MARK_BEATS_ANSWER) then
          -- restart with the new epoch, results dropped
          walk.state := WALK_ISSUE;
          undefine walk.value;
          walk.mark := false;
          walk.epoch := new_epoch;
          walk.early := !(o.bumped | bump_now);
        else
          answering[w] := true;
          for i: slot_id do
            if old.attached[i] then
              assert o.slots[i].state = SLOT_WALK "walk answers a slot that does not wait for it";
              st.slots[i].state := SLOT_RESP;
              st.slots[i].value := old.value;
            end;
          end;
          if !o.fill.valid then
            st.fill.valid := true;
            st.fill.value := old.value;
            st.fill.epoch := old.epoch;
            st.fill.early := old.early;
          end;
          clear_walk(walk);
        end;
      elsif old.state = WALK_READ & beat = w then
        walk.state := WALK_DATA;
        walk.value := o.memory;
      end;

      -- step 2 marks every walk that the command covers (all of them here)
      if bump_now & old.state != WALK_IDLE & !answering[w]
         & !(w = pick & old.state = WALK_DATA & (old.mark | MARK_BEATS_ANSWER)) then
        walk.mark := true;
      end;
    end;
  end;

  -- fill queue writes the page TLB when S1 does not read it and no probe runs
  port_busy := o.engine = ENGINE_APPLY & !o.invalidated;
  fill_write := o.fill.valid & !o.s1.valid & !port_busy;
  if fill_write then
    if !(bump_now & BUMP_BEATS_FILL) & o.fill.epoch = o.epoch then
      assert !((o.bumped | bump_now) & o.fill.early) "fill from a walk started before the bump landed after it";
      st.page.valid := true;
      st.page.value := o.fill.value;
      if !o.range_walker.busy then
        st.range_walker.busy := true;
        st.range_walker.epoch := o.epoch;
        st.range_walker.early := !o.bumped;
      end;
    end;
    undefine st.fill;
    st.fill.valid := false;
  end;

  -- range walker: one read, then a fill if its epoch is still current
  if o.range_walker.busy & beat = WALK_COUNT then
    if !(bump_now & BUMP_BEATS_FILL) & o.range_walker.epoch = o.epoch then
      assert !((o.bumped | bump_now) & o.range_walker.early) "range fill from a search started before the bump landed after it";
      st.range.valid := true;
      st.range.value := o.memory;
    end;
    undefine st.range_walker;
    st.range_walker.busy := false;
  end;

  -- response port, lowest slot first
  sent := false;
  if l1_ready then
    for i: slot_id do
      if !sent & o.slots[i].state = SLOT_RESP then
        sent := true;
        if o.l1_inv != L1_WAIT then
          assert o.slots[i].value != OLD "L1 accepted the old translation after the L1 invalidate was raised";
        end;
        st.l1_entry.valid := true;
        st.l1_entry.value := o.slots[i].value;
        clear_slot(st.slots[i]);
      end;
    end;
  end;

  -- S2: hit to the response register, miss joins or starts a walk
  if o.s2.valid then
    alias slot: st.slots[o.s2.slot] do
      assert o.slots[o.s2.slot].state = SLOT_PIPE "S2 slot not in the pipeline";
      if o.s2.range_hit | o.s2.page_hit then
        slot.state := SLOT_RESP;
        if o.s2.range_hit then
          slot.value := o.s2.range_value;
        else
          slot.value := o.s2.page_value;
        end;
      else
        joined := false;
        for w: walk_id do
          if !joined & o.walks[w].state != WALK_IDLE
             & (!answering[w] | !NO_JOIN_ANSWERING_WALK) then
            joined := true;
            slot.state := SLOT_WALK;
            if !answering[w] then
              st.walks[w].attached[o.s2.slot] := true;
            end;
          end;
        end;
        started := false;
        if !joined then
          for w: walk_id do
            if !started & o.walks[w].state = WALK_IDLE then
              started := true;
              slot.state := SLOT_WALK;
              st.walks[w].state := WALK_START;
              st.walks[w].epoch := new_epoch;
              st.walks[w].mark := false;
              st.walks[w].early := !(o.bumped | bump_now);
              st.walks[w].attached[o.s2.slot] := true;
            end;
          end;
          assert started "no walk slot for a miss";
        end;
      end;
    end;
  end;

  -- S1: range compare and select, SRAM read
  if o.s1.valid then
    st.s2.valid := true;
    st.s2.slot := o.s1.slot;
    st.s2.range_hit := o.range.valid;
    if o.range.valid then
      st.s2.range_value := o.range.value;
    else
      undefine st.s2.range_value;
    end;
    st.s2.page_hit := o.page.valid;
    if o.page.valid then
      st.s2.page_value := o.page.value;
    else
      undefine st.s2.page_value;
    end;
  else
    clear_stage(st.s2);
  end;

  -- accept: held by the shootdown and by a waiting fill
  accepted := false;
  if request
     & (o.engine = ENGINE_IDLE | o.engine = ENGINE_DONE)
     & !o.fill.valid then
    free_slot_found := false;
    for i: slot_id do
      if !free_slot_found & o.slots[i].state = SLOT_FREE then
        free_slot_found := true;
        accepted := true;
        st.slots[i].state := SLOT_PIPE;
        st.s1.valid := true;
        st.s1.slot := i;
      end;
    end;
  end;
  if !accepted then
    clear_stage(st.s1);
  end;

  -- software
  if event = EVENT_CHANGE then
    st.memory := NEW;
  end;

  -- shootdown engine
  switch o.engine
  case ENGINE_IDLE:
    if event = EVENT_COMMAND then
      st.engine := ENGINE_HOLD;
    end;
  case ENGINE_HOLD:
    if !o.s1.valid & !o.s2.valid & !fill_write then
      st.engine := ENGINE_BUMP;
    end;
  case ENGINE_BUMP:
    st.epoch := new_epoch;
    st.bumped := true;
    for i: slot_id do
      if o.slots[i].state = SLOT_RESP & st.slots[i].state = SLOT_RESP then
        st.slots[i].before_bump := true;
      end;
    end;
    st.engine := ENGINE_APPLY;
  case ENGINE_APPLY:
    if !o.invalidated then
      clear_entry(st.page);
      clear_entry(st.range);
      st.invalidated := true;
    end;
    if o.l1_inv = L1_WAIT
       & (!WAIT_PRE_BUMP_RESPONSES | !(exists i: slot_id do o.slots[i].before_bump end)) then
      st.l1_inv := L1_REQ;
    elsif o.l1_inv = L1_REQ & l1_ack then
      st.l1_inv := L1_ACKED;
      clear_entry(st.l1_entry);
    end;
    if o.invalidated & o.l1_inv = L1_ACKED then
      st.engine := ENGINE_DONE;
    end;
  case ENGINE_DONE:
  end;
end;

end;

-- checks

invariant "no old translation in the L1 after completion"
  st.engine = ENGINE_DONE -> !(st.l1_entry.valid & st.l1_entry.value = OLD);

invariant "no old translation in the TLB after completion"
  st.engine = ENGINE_DONE
  -> !(st.page.valid & st.page.value = OLD) & !(st.range.valid & st.range.value = OLD);

invariant "waiting slot belongs to exactly one walk"
  forall i: slot_id do
    (st.slots[i].state = SLOT_WALK)
    = (exists w: walk_id do st.walks[w].attached[i] end)
    & !(exists v: walk_id do exists w: walk_id do
          v != w & st.walks[v].attached[i] & st.walks[w].attached[i] end end)
  end;

liveness "every request is answered"
  forall i: slot_id do st.slots[i].state = SLOT_FREE end;

liveness "the command completes"
  st.engine = ENGINE_IDLE | st.engine = ENGINE_DONE;
