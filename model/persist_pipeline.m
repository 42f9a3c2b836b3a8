-- Copertino-TLB persist-ordering controller issue pipeline, one rule firing per clock cycle

const
  ID_COUNT: 2;
  SLOT_COUNT: 3;          -- 16 in hardware
  TRACKER_COUNT: 2;       -- 32 in hardware
  ENTRY_COUNT: 2;         -- 8 port entries and the drain's in hardware
  EPOCH_COUNT: 4;         -- 16 in hardware, at least ENTRY_COUNT + 2
  WRITE_LIMIT: 3;         -- L2 writes over the whole run
  BARRIER_LIMIT: 2;       -- DURABLE barriers over the whole run

  -- Rules changed after a counterexample. false replays it.
  B_MOVE_NEEDS_CLOSED: true;   -- false: the B stage moves D on count 1 even when D = E
  PICK_WITHHELD: true;         -- false: the pick is never withheld after a move of D
  WITHHELD_FOR_OLDER: true;    -- false: withheld after every move of D while a persistent write waits

type
  id_t: scalarset(ID_COUNT);
  epoch_t: 0..EPOCH_COUNT-1;
  serial_t: 0..BARRIER_LIMIT;
  number_t: 0..WRITE_LIMIT;
  slot_index_t: 0..SLOT_COUNT-1;
  tracker_index_t: 0..TRACKER_COUNT-1;
  entry_index_t: 0..ENTRY_COUNT-1;
  owed_t: 0..WRITE_LIMIT;
  timer_t: 0..5;

  slot_state_t: enum { FILLING, READY, IN_PICK, IN_AW };
  aw_input_t: enum { AW_NONE, AW_PLAIN, AW_PERSIST };

  slot_t: record
    state: slot_state_t;
    id: id_t;
    persistent: boolean;
    epoch: epoch_t;
    number: number_t;   -- ghost: position in its ID's order
    serial: serial_t;   -- ghost: epoch number that never wraps
    watched: boolean;   -- ghost: the held write the drain timer follows
  end;

  tracker_t: record
    id: id_t;
    persistent: boolean;
    epoch: epoch_t;
    done: boolean;
    number: number_t;
    serial: serial_t;
  end;

  entry_t: record
    epoch: epoch_t;
    serial: serial_t;
  end;

  b_stage_t: record
    valid: boolean;
    persistent: boolean;
    epoch: epoch_t;
  end;

var
  slots: array [slot_index_t] of slot_t;   -- oldest first, as the age matrix orders them
  slot_count: 0..SLOT_COUNT;
  trackers: array [tracker_index_t] of tracker_t;   -- issue order
  tracker_count: 0..TRACKER_COUNT;
  b_stage: b_stage_t;
  entries: array [entry_index_t] of entry_t;   -- oldest first
  entry_count: 0..ENTRY_COUNT;
  response_valid: boolean;
  response_serial: serial_t;   -- ghost
  current: epoch_t;
  drained: epoch_t;
  owed: array [epoch_t] of owed_t;
  drained_moved: boolean;    -- D moved on the last edge
  next_older: boolean;       -- a ready write of D + 1 had no eligible slot older than it

  writes_left: 0..WRITE_LIMIT;
  barriers_left: 0..BARRIER_LIMIT;
  next_number: array [id_t] of number_t;
  answered_number: array [id_t] of number_t;

  -- ghosts
  serial_current: serial_t;
  pending: array [serial_t] of owed_t;   -- persistent writes without a B
  ready_timer: timer_t;                  -- cycles since a lone write became ready, 5 when off
  drain_timer: timer_t;                  -- cycles since the B that drained epoch D, 5 when off
  drain_epoch: epoch_t;
  drain_entry: boolean;                  -- a DURABLE waits on the drained epoch
  drain_serial: serial_t;
  drain_watch: boolean;                  -- a held write of the next epoch is followed

function rel_to(e: epoch_t; d: epoch_t): epoch_t;
begin
  return (e + EPOCH_COUNT - d) % EPOCH_COUNT;
end;

function rel(e: epoch_t): epoch_t;
begin
  return rel_to(e, drained);
end;

function next_epoch(e: epoch_t): epoch_t;
begin
  return (e + 1) % EPOCH_COUNT;
end;

-- Eligibility from the registered slot table and D
function eligible(i: slot_index_t): boolean;
begin
  if slots[i].state != READY then
    return false;
  end;
  for j: slot_index_t do
    if j < i then
      if slots[j].id = slots[i].id & (slots[j].state = FILLING | slots[j].state = READY) then
        return false;
      end;
    end;
  end;
  return !slots[i].persistent | slots[i].epoch = drained;
end;

function pick(): 0..SLOT_COUNT;
begin
  for i: slot_index_t do
    if i < slot_count then
      if eligible(i) then
        return i;
      end;
    end;
  end;
  return SLOT_COUNT;
end;

function find_state(s: slot_state_t): 0..SLOT_COUNT;
begin
  for i: slot_index_t do
    if i < slot_count then
      if slots[i].state = s then
        return i;
      end;
    end;
  end;
  return SLOT_COUNT;
end;

function oldest_outstanding(id: id_t): 0..TRACKER_COUNT;
begin
  for t: tracker_index_t do
    if t < tracker_count then
      if trackers[t].id = id & !trackers[t].done then
        return t;
      end;
    end;
  end;
  return TRACKER_COUNT;
end;

function upstream_pick(): 0..TRACKER_COUNT;
var blocked: array [id_t] of boolean;
begin
  for i: id_t do
    blocked[i] := false;
  end;
  for t: tracker_index_t do
    if t < tracker_count then
      if trackers[t].done & !blocked[trackers[t].id] then
        return t;
      end;
      blocked[trackers[t].id] := true;
    end;
  end;
  return TRACKER_COUNT;
end;

function count_owed(e: epoch_t): owed_t;
var n: owed_t;
begin
  n := 0;
  for i: slot_index_t do
    if i < slot_count then
      if slots[i].persistent & slots[i].epoch = e then
        n := n + 1;
      end;
    end;
  end;
  for t: tracker_index_t do
    if t < tracker_count then
      if trackers[t].persistent & !trackers[t].done & trackers[t].epoch = e then
        n := n + 1;
      end;
    end;
  end;
  if b_stage.valid then
    if b_stage.persistent & b_stage.epoch = e then
      n := n + 1;
    end;
  end;
  return n;
end;

startstate
begin
  undefine slots;
  slot_count := 0;
  undefine trackers;
  tracker_count := 0;
  undefine b_stage;
  b_stage.valid := false;
  undefine entries;
  entry_count := 0;
  response_valid := false;
  undefine response_serial;
  current := 0;
  drained := 0;
  for e: epoch_t do
    owed[e] := 0;
  end;
  drained_moved := false;
  next_older := false;
  writes_left := WRITE_LIMIT;
  barriers_left := BARRIER_LIMIT;
  for i: id_t do
    next_number[i] := 0;
    answered_number[i] := 0;
  end;
  serial_current := 0;
  for s: serial_t do
    pending[s] := 0;
  end;
  ready_timer := 5;
  drain_timer := 5;
  undefine drain_epoch;
  drain_entry := false;
  undefine drain_serial;
  drain_watch := false;
end;

ruleset aw: aw_input_t;
        aw_id: id_t;
        w_valid: boolean;
        barrier_valid: boolean;
        mem_awready: boolean;
        b_valid: boolean;
        b_id: id_t do

rule "clock"
  -- only meaningful input combinations
  (aw = AW_NONE -> aw_id = aw_id)
  & (aw != AW_NONE -> writes_left > 0 & slot_count < SLOT_COUNT)
  & (w_valid -> find_state(FILLING) < SLOT_COUNT)
  & (barrier_valid -> barriers_left > 0 & entry_count < ENTRY_COUNT)
  & (b_valid -> oldest_outstanding(b_id) < TRACKER_COUNT)
  & (!b_valid -> b_id = b_id)
==>
var
  o_slots: array [slot_index_t] of slot_t;
  o_slot_count: 0..SLOT_COUNT;
  o_drained: epoch_t;
  o_current: epoch_t;
  o_owed: array [epoch_t] of owed_t;
  o_b_stage: b_stage_t;
  keep: array [slot_index_t] of boolean;
  picked: 0..SLOT_COUNT;
  in_pick: 0..SLOT_COUNT;
  in_aw: 0..SLOT_COUNT;
  aw_moves: boolean;
  pick_moves: boolean;
  handshake: boolean;
  filling: 0..SLOT_COUNT;
  t: 0..TRACKER_COUNT;
  u: 0..TRACKER_COUNT;
  n: 0..SLOT_COUNT;
  b_write: tracker_t;
  b_lowers: boolean;
  b_moves_d: boolean;
  withheld: boolean;
  next_older_d: boolean;
  older_eligible: boolean;
begin
  -- registered state of this cycle
  o_slots := slots;
  o_slot_count := slot_count;
  o_drained := drained;
  o_current := current;
  o_owed := owed;
  o_b_stage := b_stage;
  in_pick := find_state(IN_PICK);
  in_aw := find_state(IN_AW);
  picked := pick();
  filling := find_state(FILLING);

  -- withheld pick, from bits registered in the cycle before
  withheld := PICK_WITHHELD & drained_moved & next_older;
  if WITHHELD_FOR_OLDER then
    next_older_d := exists i: slot_index_t do
        i < slot_count & slots[i].state = READY & slots[i].persistent
        & slots[i].epoch = next_epoch(drained)
        & !exists j: slot_index_t do j < i & eligible(j) end
      end;
  else
    next_older_d := exists i: slot_index_t do
        i < slot_count & (slots[i].state = READY | slots[i].state = FILLING) & slots[i].persistent
      end;
  end;
  older_eligible := exists j: slot_index_t do j < in_pick & j < slot_count & eligible(j) end;

  -- downstream AW and its single W beat, one tracker each
  handshake := in_aw < SLOT_COUNT & mem_awready & tracker_count < TRACKER_COUNT;
  aw_moves := in_aw = SLOT_COUNT | handshake;
  pick_moves := in_pick < SLOT_COUNT & aw_moves & !withheld;
  if pick_moves then
    assert !older_eligible "pick taken while an older write may be issued";
  end;
  if handshake then
    alias s: o_slots[in_aw]; k: trackers[tracker_count] do
      if s.persistent then
        -- persist order: memory may make the write durable at once
        for e: serial_t do
          if e < s.serial then
            assert pending[e] = 0 "persistent write issued while one of an earlier epoch has no B";
          end;
        end;
      end;
      k.id := s.id;
      k.persistent := s.persistent;
      k.epoch := s.epoch;
      k.done := false;
      k.number := s.number;
      k.serial := s.serial;
    end;
    tracker_count := tracker_count + 1;
  end;
  if pick_moves then
    slots[in_pick].state := IN_AW;
  end;

  -- registered pick from registered state, replaced by an older eligible slot
  -- when it is not taken
  if picked < SLOT_COUNT & (in_pick = SLOT_COUNT | pick_moves) then
    slots[picked].state := IN_PICK;
  elsif picked < in_pick then
    slots[in_pick].state := READY;
    slots[picked].state := IN_PICK;
  end;

  -- W beat from the L2, in AW order
  if w_valid then
    slots[filling].state := READY;
  end;

  -- memory B: matched to the oldest outstanding tracker of its ID, then registered
  undefine b_stage;
  b_stage.valid := false;
  if b_valid then
    t := oldest_outstanding(b_id);
    trackers[t].done := true;
    b_write := trackers[t];
    if trackers[t].persistent then
      assert pending[trackers[t].serial] > 0 "B of a write that is not pending";
      pending[trackers[t].serial] := pending[trackers[t].serial] - 1;
    end;
    b_stage.valid := true;
    b_stage.persistent := trackers[t].persistent;
    b_stage.epoch := trackers[t].epoch;
  end;

  -- upstream B, L2 always ready
  u := upstream_pick();
  if u < TRACKER_COUNT & !(b_valid & u = t) then
    alias k: trackers[u] do
      assert k.number = answered_number[k.id] "upstream B out of its ID's order";
      answered_number[k.id] := answered_number[k.id] + 1;
    end;
    for j: tracker_index_t do
      if j >= u & j + 1 < tracker_count then
        trackers[j] := trackers[j + 1];
      end;
    end;
    undefine trackers[tracker_count - 1];
    tracker_count := tracker_count - 1;
  end;

  -- B stage: lowers the count and moves D on the same edge
  b_lowers := o_b_stage.valid & o_b_stage.persistent;
  b_moves_d := b_lowers & o_b_stage.epoch = o_drained & o_owed[o_drained] = 1
               & (!B_MOVE_NEEDS_CLOSED | o_drained != o_current);
  if b_lowers then
    assert owed[o_b_stage.epoch] > 0 "B with no count owed";
    owed[o_b_stage.epoch] := owed[o_b_stage.epoch] - 1;
  end;
  if b_moves_d | (o_drained != o_current & o_owed[o_drained] = 0) then
    drained := next_epoch(o_drained);
  end;
  drained_moved := drained != o_drained;
  next_older := next_older_d;

  -- barrier queue: the head answers once D is past its epoch
  response_valid := false;
  if entry_count > 0 then
    if rel_to(entries[0].epoch, o_drained) >= rel_to(o_current, o_drained) then
      response_valid := true;
      response_serial := entries[0].serial;
      for e: serial_t do
        if e <= entries[0].serial then
          assert pending[e] = 0 "DURABLE answered before a covered persistent write has its B";
        end;
      end;
      for j: entry_index_t do
        if j + 1 < entry_count then
          entries[j] := entries[j + 1];
        end;
      end;
      undefine entries[entry_count - 1];
      entry_count := entry_count - 1;
    end;
  end;
  if !response_valid then
    undefine response_serial;
  end;

  -- AW from the L2, stamped with E before a barrier of the same cycle
  if aw != AW_NONE then
    alias s: slots[o_slot_count] do
      s.state := FILLING;
      s.id := aw_id;
      s.persistent := aw = AW_PERSIST;
      s.epoch := o_current;
      s.number := next_number[aw_id];
      s.serial := serial_current;
      s.watched := false;
    end;
    slot_count := slot_count + 1;
    writes_left := writes_left - 1;
    next_number[aw_id] := next_number[aw_id] + 1;
    if aw = AW_PERSIST then
      owed[o_current] := owed[o_current] + 1;
      pending[serial_current] := pending[serial_current] + 1;
    end;
  end;

  if barrier_valid then
    entries[entry_count].epoch := o_current;
    entries[entry_count].serial := serial_current;
    entry_count := entry_count + 1;
    barriers_left := barriers_left - 1;
    assert rel(o_current) + 1 < EPOCH_COUNT "epoch numbers alias";
    current := next_epoch(o_current);
    serial_current := serial_current + 1;
  end;

  -- timing ghosts: a timer holds the index of the cycle whose start state
  -- this rule computes, counted from the event cycle n
  if ready_timer < 5 then
    ready_timer := ready_timer + 1;
  end;
  if drain_timer < 5 then
    drain_timer := drain_timer + 1;
  end;

  -- anything else picked, or the AW register stalled: the claims do not apply
  for i: slot_index_t do
    if i < slot_count then
      if (slots[i].state = IN_PICK | slots[i].state = IN_AW) & !slots[i].watched then
        ready_timer := 5;
        drain_watch := false;
      end;
    end;
  end;
  if in_aw < SLOT_COUNT & !handshake then
    ready_timer := 5;
    drain_watch := false;
  end;

  if drain_timer = 2 then
    assert drained != drain_epoch "D did not move in the cycle after the B that drained its epoch";
  end;
  if drain_timer = 3 & drain_entry then
    assert response_valid & response_serial = drain_serial
      "DURABLE answer not valid three cycles after the B that drained its epoch";
  end;
  if drain_timer = 4 then
    if drain_watch then
      assert exists i: slot_index_t do i < slot_count & slots[i].watched & slots[i].state = IN_AW end
        "held write without AWVALID four cycles after the B that drained the epoch before it";
    end;
    drain_timer := 5;
    drain_watch := false;
    undefine drain_epoch;
    drain_entry := false;
    undefine drain_serial;
  end;
  if ready_timer = 3 then
    assert exists i: slot_index_t do i < slot_count & slots[i].watched & slots[i].state = IN_AW end
      "ready write without AWVALID three cycles after its last W beat";
    ready_timer := 5;
  end;
  if ready_timer = 5 & !drain_watch then
    for i: slot_index_t do
      if i < slot_count then
        slots[i].watched := false;
      end;
    end;
  end;

  -- start: last W beat of a write that is eligible once ready, downstream idle
  if w_valid & ready_timer = 5 & !drain_watch & drain_timer = 5
     & in_pick = SLOT_COUNT & in_aw = SLOT_COUNT & picked = SLOT_COUNT then
    if (!o_slots[filling].persistent | o_slots[filling].epoch = o_drained)
       & !exists j: slot_index_t do
            j < filling & o_slots[j].id = o_slots[filling].id
            & (o_slots[j].state = FILLING | o_slots[j].state = READY)
          end then
      ready_timer := 1;
      slots[filling].watched := true;
    end;
  end;

  -- start: a B that leaves closed epoch D with nothing owed
  if b_valid & drain_timer = 5 & ready_timer = 5 then
    if b_write.persistent & b_write.epoch = o_drained & o_drained != o_current
       & pending[b_write.serial] = 0 then
      drain_timer := 1;
      drain_epoch := o_drained;
      drain_entry := false;
      if entry_count > 0 then
        if entries[0].epoch = o_drained then
          drain_entry := true;
          drain_serial := entries[0].serial;
        end;
      end;
      -- the oldest ready persistent write of the next epoch, first of its ID
      n := SLOT_COUNT;
      for i: slot_index_t do
        if i < slot_count & n = SLOT_COUNT then
          if slots[i].state = READY & slots[i].persistent
             & slots[i].epoch = next_epoch(o_drained)
             & !exists j: slot_index_t do
                  j < i & slots[j].id = slots[i].id
                  & (slots[j].state = FILLING | slots[j].state = READY)
                end then
            n := i;
          end;
        end;
      end;
      if n < SLOT_COUNT & in_pick = SLOT_COUNT & in_aw = SLOT_COUNT then
        drain_watch := true;
        slots[n].watched := true;
      end;
    end;
  end;

  -- slots leave at the downstream handshake
  if handshake then
    for i: slot_index_t do
      if i >= in_aw & i + 1 < slot_count then
        slots[i] := slots[i + 1];
      end;
    end;
    undefine slots[slot_count - 1];
    slot_count := slot_count - 1;
  end;
end;

end;

-- checks

invariant "epoch counts match the writes owed"
  forall e: epoch_t do owed[e] = count_owed(e) end;

invariant "live epochs only between D and E"
  rel(current) <= ENTRY_COUNT
  & forall e: epoch_t do owed[e] = 0 | rel(e) <= rel(current) end;

invariant "at most one write in each pipeline register"
  (forall i: slot_index_t do forall j: slot_index_t do
     i >= slot_count | j >= slot_count | i = j
     | !(slots[i].state = IN_PICK & slots[j].state = IN_PICK)
   end end)
  & (forall i: slot_index_t do forall j: slot_index_t do
     i >= slot_count | j >= slot_count | i = j
     | !(slots[i].state = IN_AW & slots[j].state = IN_AW)
   end end);

liveness "every write and barrier is answered"
  slot_count = 0 & tracker_count = 0 & entry_count = 0;
