-- Copertino-TLB persist-ordering controller: L2, controller, memory and software messages

const
  ID_COUNT: 2;
  SLOT_COUNT: 2;           -- 16 in hardware
  TRACKER_COUNT: 2;        -- 32 in hardware
  PORT_ENTRIES: 1;         -- 8 in hardware
  EPOCH_COUNT: 3;          -- 16 in hardware, at least PORT_ENTRIES + 2
  WRITE_LIMIT: 3;          -- L2 writes over the whole run
  MALFORMED_LIMIT: 1;      -- of those, malformed bursts
  BARRIER_LIMIT: 2;        -- port barriers over the whole run
  DRAIN_LIMIT: 1;          -- DRAIN commands over the whole run
  ENDLESS: false;          -- endless port barriers and drains instead of the two limits above
  ERROR_LIMIT: 1;          -- SLVERR or DECERR answers from memory
  LOSS_LIMIT: 0;           -- writes memory never answers
  TIMEOUT_ENABLE: true;    -- TIMEOUT nonzero, any value
  RESUME_ENABLE: true;     -- false: software never writes RESUME
  CHECK_SERIAL: true;      -- ghost epoch serials, only with a bounded run

  -- Rules changed after a counterexample. false replays it.
  SPAN_LIMIT: true;             -- barrier_ready and DRAIN also limited by E - D after a hold
  KEEP_ENTRIES_IN_HOLD: false;  -- true: hold answers entries but keeps them until D passes
  RELEASE_ON_TIMEOUT: true;     -- false: a timed-out write stays owed until its late B
  WATCHDOG_NEXT: true;          -- false: the watchdog stays on the oldest write after it expired

  SERIAL_MAX: 3;           -- BARRIER_LIMIT + DRAIN_LIMIT, 0 when ENDLESS

type
  id_t: scalarset(ID_COUNT);
  epoch_t: 0..EPOCH_COUNT-1;
  serial_t: 0..SERIAL_MAX;
  number_t: 0..WRITE_LIMIT;
  slot_index_t: 0..SLOT_COUNT-1;
  tracker_index_t: 0..TRACKER_COUNT-1;
  entry_index_t: 0..PORT_ENTRIES-1;
  owed_t: 0..SLOT_COUNT+TRACKER_COUNT;

  kind_t: enum { PLAIN, PERSIST, MALFORMED };
  resp_t: enum { OKAY, SLVERR, DECERR };
  barrier_kind_t: enum { ORDER, DURABLE };
  consumer_t: enum { PORT, DRAIN };

  -- One accepted write, W beats included, from its AW handshake until it
  -- leaves the slot table
  slot_t: record
    id: id_t;
    kind: kind_t;
    epoch: epoch_t;
    discard: boolean;
    number: number_t;    -- ghost: position in its ID's order
    serial: serial_t;    -- ghost: epoch number that never wraps
  end;

  tracker_t: record
    id: id_t;
    persistent: boolean;
    epoch: epoch_t;
    done: boolean;       -- B received, or answered locally
    local: boolean;
    resp: resp_t;
    fired: boolean;      -- watchdog expired on it
    released: boolean;   -- its count was lowered at expiry
    number: number_t;
    serial: serial_t;
  end;

  entry_t: record
    kind: barrier_kind_t;
    epoch: epoch_t;      -- the epoch it closed
    answered: boolean;   -- answered in hold, kept until D passes
    serial: serial_t;
  end;

  drain_t: record
    valid: boolean;
    epoch: epoch_t;
    answered: boolean;
    serial: serial_t;
  end;

var
  -- controller
  slots: array [slot_index_t] of slot_t;   -- oldest first
  slot_count: 0..SLOT_COUNT;
  trackers: array [tracker_index_t] of tracker_t;   -- issue order
  tracker_count: 0..TRACKER_COUNT;
  entries: array [entry_index_t] of entry_t;   -- oldest first
  entry_count: 0..PORT_ENTRIES;
  drain: drain_t;
  current: epoch_t;        -- E
  drained: epoch_t;        -- D
  owed: array [epoch_t] of owed_t;
  failed: array [epoch_t] of boolean;
  sticky: array [consumer_t] of boolean;
  hold: boolean;
  failed_epoch: epoch_t;   -- F, while in hold

  -- L2, memory and software
  writes_left: 0..WRITE_LIMIT;
  malformed_left: 0..MALFORMED_LIMIT;
  barriers_left: 0..BARRIER_LIMIT;
  drains_left: 0..DRAIN_LIMIT;
  next_number: array [id_t] of number_t;
  answered_number: array [id_t] of number_t;
  durable_open: 0..BARRIER_LIMIT+PORT_ENTRIES;
  hung: array [id_t] of boolean;
  errors_left: 0..ERROR_LIMIT;
  losses_left: 0..LOSS_LIMIT;

  -- ghosts
  serial_current: serial_t;
  pending: array [serial_t] of owed_t;   -- persistent writes neither durable nor failed
  unreported: array [consumer_t] of array [serial_t] of boolean;
  drain_waits: 0..PORT_ENTRIES+1;   -- port barriers accepted while the drain is open

-- epoch arithmetic relative to D
function rel(e: epoch_t): epoch_t;
begin
  return (e + EPOCH_COUNT - drained) % EPOCH_COUNT;
end;

function next_epoch(e: epoch_t): epoch_t;
begin
  return (e + 1) % EPOCH_COUNT;
end;

function count_owed(e: epoch_t): owed_t;
var n: owed_t;
begin
  n := 0;
  for i: slot_index_t do
    if i < slot_count then
      if slots[i].kind = PERSIST & !slots[i].discard & slots[i].epoch = e then
        n := n + 1;
      end;
    end;
  end;
  for t: tracker_index_t do
    if t < tracker_count then
      if trackers[t].persistent & !trackers[t].done & !trackers[t].released
         & trackers[t].epoch = e then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

procedure note_failure(serial: serial_t);
begin
  if CHECK_SERIAL then
    assert pending[serial] > 0 "failure of a write that is not pending";
    pending[serial] := pending[serial] - 1;
    for c: consumer_t do
      unreported[c][serial] := true;
    end;
  end;
end;

procedure note_durable(serial: serial_t);
begin
  if CHECK_SERIAL then
    assert pending[serial] > 0 "durable write that is not pending";
    pending[serial] := pending[serial] - 1;
  end;
end;

-- A DURABLE answer or drain completion, outside hold only after D passed
procedure check_answer(c: consumer_t; serial: serial_t; with_error: boolean; in_hold: boolean);
begin
  if CHECK_SERIAL then
    for s: serial_t do
      if s <= serial then
        if !in_hold then
          assert pending[s] = 0 "DURABLE answered before a covered persistent write has its B";
        end;
        if !with_error then
          assert !unreported[c][s] "DURABLE answered OK after a covered write failed";
        end;
        unreported[c][s] := false;
      end;
    end;
  end;
  if c = PORT then
    assert durable_open > 0 "DURABLE answer with no DURABLE barrier open";
    durable_open := durable_open - 1;
  end;
end;

-- E closes at a barrier or drain accepted outside hold
procedure close_epoch();
begin
  assert rel(current) + 1 < EPOCH_COUNT "epoch numbers alias: E would reach D";
  current := next_epoch(current);
  assert owed[current] = 0 & !failed[current] "new epoch starts with writes owed or its error flag set";
  if CHECK_SERIAL then
    serial_current := serial_current + 1;
  end;
end;

procedure free_entry_head();
begin
  for i: entry_index_t do
    if i + 1 < entry_count then
      entries[i] := entries[i + 1];
    end;
  end;
  undefine entries[entry_count - 1];
  entry_count := entry_count - 1;
end;

procedure free_drain();
begin
  undefine drain;
  drain.valid := false;
  drain_waits := 0;
end;

-- Hold entry at epoch e, or F lowered to e
procedure enter_hold(e: epoch_t);
var i: 0..PORT_ENTRIES;
begin
  if hold then
    if rel(e) >= rel(failed_epoch) then
      return;
    end;
  end;
  hold := true;
  failed_epoch := e;

  -- later-epoch persistent writes in slots are answered locally
  for s: slot_index_t do
    if s < slot_count then
      if slots[s].kind = PERSIST & !slots[s].discard & rel(slots[s].epoch) > rel(e) then
        slots[s].discard := true;
        assert owed[slots[s].epoch] > 0 "discard with no count owed";
        owed[slots[s].epoch] := owed[slots[s].epoch] - 1;
        failed[slots[s].epoch] := true;
        note_failure(slots[s].serial);
      end;
    end;
  end;

  -- queue entries of epoch F or later answer at once
  i := 0;
  while i < entry_count do
    if rel(entries[i].epoch) >= rel(e) & !entries[i].answered then
      if entries[i].kind = DURABLE then
        check_answer(PORT, entries[i].serial, true, true);
      end;
      if KEEP_ENTRIES_IN_HOLD then
        entries[i].answered := true;
        i := i + 1;
      else
        -- entries are in epoch order, so the rest go too
        assert i = 0 "hold entry frees a queue entry behind one of an earlier epoch";
        free_entry_head();
      end;
    else
      i := i + 1;
    end;
  end;
  if drain.valid then
    if rel(drain.epoch) >= rel(e) & !drain.answered then
      check_answer(DRAIN, drain.serial, true, true);
      if KEEP_ENTRIES_IN_HOLD then
        drain.answered := true;
      else
        free_drain();
      end;
    end;
  end;
end;

-- After a hold the freed entries no longer bound E - D
function span_allows_barrier(): boolean;
begin
  return !SPAN_LIMIT
         | rel(current) < PORT_ENTRIES
         | (drain.valid & rel(current) < PORT_ENTRIES + 1);
end;

function eligible(i: slot_index_t): boolean;
begin
  for j: slot_index_t do
    if j < i then
      if slots[j].id = slots[i].id then
        return false;
      end;
    end;
  end;
  if slots[i].kind = PERSIST & !slots[i].discard then
    return slots[i].epoch = drained;
  end;
  return true;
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

-- The write the watchdog times
function timed(): 0..TRACKER_COUNT;
begin
  for t: tracker_index_t do
    if t < tracker_count then
      if !trackers[t].done & (!WATCHDOG_NEXT | !trackers[t].fired) then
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

startstate
begin
  undefine slots;
  slot_count := 0;
  undefine trackers;
  tracker_count := 0;
  undefine entries;
  entry_count := 0;
  undefine drain;
  drain.valid := false;
  current := 0;
  drained := 0;
  for e: epoch_t do
    owed[e] := 0;
    failed[e] := false;
  end;
  for c: consumer_t do
    sticky[c] := false;
  end;
  hold := false;
  undefine failed_epoch;

  writes_left := WRITE_LIMIT;
  malformed_left := MALFORMED_LIMIT;
  barriers_left := BARRIER_LIMIT;
  drains_left := DRAIN_LIMIT;
  for i: id_t do
    next_number[i] := 0;
    answered_number[i] := 0;
    hung[i] := false;
  end;
  durable_open := 0;
  errors_left := ERROR_LIMIT;
  losses_left := LOSS_LIMIT;

  serial_current := 0;
  for s: serial_t do
    pending[s] := 0;
    for c: consumer_t do
      unreported[c][s] := false;
    end;
  end;
  drain_waits := 0;
end;

-- L2 write: AW handshake with its W beats
ruleset id: id_t; kind: kind_t do
rule "L2 write"
  writes_left > 0
  & slot_count < SLOT_COUNT
  & (kind != MALFORMED | malformed_left > 0)
==>
begin
  writes_left := writes_left - 1;
  if kind = MALFORMED then
    malformed_left := malformed_left - 1;
  end;
  alias s: slots[slot_count] do
    s.id := id;
    s.kind := kind;
    s.epoch := current;
    s.discard := kind = PERSIST & hold;
    s.number := next_number[id];
    s.serial := serial_current;
  end;
  slot_count := slot_count + 1;
  next_number[id] := next_number[id] + 1;
  if kind = PERSIST then
    if CHECK_SERIAL then
      pending[serial_current] := pending[serial_current] + 1;
    end;
    if hold then
      -- discarded at once, never owed
      failed[current] := true;
      note_failure(serial_current);
    else
      owed[current] := owed[current] + 1;
    end;
  end;
end;
end;

-- L2 barrier. ORDER answers OK at once; DURABLE waits for D outside hold.
ruleset kind: barrier_kind_t do
rule "L2 barrier"
  (ENDLESS | barriers_left > 0)
  & (hold | (entry_count < PORT_ENTRIES & span_allows_barrier()))
==>
begin
  if !ENDLESS then
    barriers_left := barriers_left - 1;
  end;
  if kind = DURABLE then
    durable_open := durable_open + 1;
  end;
  if hold then
    if kind = DURABLE then
      check_answer(PORT, serial_current, true, true);
    end;
  else
    alias n: entries[entry_count] do
      n.kind := kind;
      n.epoch := current;
      n.answered := false;
      n.serial := serial_current;
    end;
    entry_count := entry_count + 1;
    if drain.valid then
      drain_waits := drain_waits + 1;
    end;
    close_epoch();
  end;
end;
end;

rule "software DRAIN"
  (ENDLESS | drains_left > 0)
  & !drain.valid
==>
begin
  if !ENDLESS then
    drains_left := drains_left - 1;
  end;
  if hold | (SPAN_LIMIT & rel(current) > PORT_ENTRIES) then
    check_answer(DRAIN, serial_current, true, true);
  else
    drain.valid := true;
    drain.epoch := current;
    drain.answered := false;
    drain.serial := serial_current;
    drain_waits := 0;
    close_epoch();
  end;
end;

rule "software RESUME"
  RESUME_ENABLE & hold
==>
begin
  hold := false;
  undefine failed_epoch;
end;

-- Oldest eligible slot goes downstream or is answered locally
rule "issue"
  tracker_count < TRACKER_COUNT & pick() < SLOT_COUNT
==>
var i: slot_index_t;
begin
  i := pick();
  alias s: slots[i]; t: trackers[tracker_count] do
    t.id := s.id;
    t.persistent := s.kind = PERSIST;
    t.epoch := s.epoch;
    t.number := s.number;
    t.serial := s.serial;
    t.fired := false;
    t.released := false;
    if s.kind = MALFORMED | s.discard then
      t.done := true;
      t.local := true;
      t.resp := SLVERR;
    else
      t.done := false;
      t.local := false;
      undefine t.resp;
      if s.kind = PERSIST & CHECK_SERIAL then
        -- persist order: memory may make it durable at once
        for e: serial_t do
          if e < s.serial then
            assert pending[e] = 0 "persistent write issued while one of an earlier epoch is neither durable nor failed";
          end;
        end;
      end;
    end;
  end;
  tracker_count := tracker_count + 1;
  for j: slot_index_t do
    if j >= i & j + 1 < slot_count then
      slots[j] := slots[j + 1];
    end;
  end;
  undefine slots[slot_count - 1];
  slot_count := slot_count - 1;
end;

-- Memory answers the oldest outstanding write of an ID, any ID first
ruleset id: id_t; resp: resp_t do
rule "memory B"
  !hung[id]
  & oldest_outstanding(id) < TRACKER_COUNT
  & (resp = OKAY | errors_left > 0)
==>
var t: tracker_index_t;
begin
  t := oldest_outstanding(id);
  if resp != OKAY then
    errors_left := errors_left - 1;
  end;
  alias k: trackers[t] do
    k.done := true;
    k.resp := resp;
    if k.persistent & !k.released then
      assert owed[k.epoch] > 0 "B with no count owed";
      owed[k.epoch] := owed[k.epoch] - 1;
      if resp = OKAY then
        note_durable(k.serial);
      else
        failed[k.epoch] := true;
        note_failure(k.serial);
      end;
    end;
    if k.persistent & resp != OKAY then
      enter_hold(k.epoch);
    end;
  end;
end;
end;

ruleset id: id_t do
rule "memory never answers"
  losses_left > 0 & !hung[id] & oldest_outstanding(id) < TRACKER_COUNT
==>
begin
  losses_left := losses_left - 1;
  hung[id] := true;
end;
end;

-- Expiry is a free event, so every TIMEOUT value is covered
rule "watchdog expiry"
  TIMEOUT_ENABLE
  & timed() < TRACKER_COUNT
  & !trackers[timed()].fired
==>
var t: tracker_index_t;
begin
  t := timed();
  alias k: trackers[t] do
    k.fired := true;
    if k.persistent then
      if RELEASE_ON_TIMEOUT then
        assert owed[k.epoch] > 0 "expiry with no count owed";
        owed[k.epoch] := owed[k.epoch] - 1;
        failed[k.epoch] := true;
        k.released := true;
        note_failure(k.serial);
      end;
      enter_hold(k.epoch);
    end;
  end;
end;

-- Upstream B: the oldest done tracker with no older open one of its ID
rule "upstream B"
  upstream_pick() < TRACKER_COUNT
==>
var t: tracker_index_t;
begin
  t := upstream_pick();
  alias k: trackers[t] do
    assert k.number = answered_number[k.id] "upstream B out of its ID's order";
    if k.local then
      assert k.resp = SLVERR "local answer is not SLVERR";
    end;
    answered_number[k.id] := answered_number[k.id] + 1;
  end;
  for j: tracker_index_t do
    if j >= t & j + 1 < tracker_count then
      trackers[j] := trackers[j + 1];
    end;
  end;
  undefine trackers[tracker_count - 1];
  tracker_count := tracker_count - 1;
end;

-- D passes an epoch with nothing owed
rule "D advances"
  drained != current & owed[drained] = 0
==>
var status_error: boolean;
begin
  for c: consumer_t do
    sticky[c] := sticky[c] | failed[drained];
  end;
  failed[drained] := false;

  if entry_count > 0 then
    if entries[0].epoch = drained then
      if !entries[0].answered & entries[0].kind = DURABLE then
        status_error := sticky[PORT];
        check_answer(PORT, entries[0].serial, status_error, false);
        sticky[PORT] := false;
      end;
      free_entry_head();
    end;
  end;
  if drain.valid then
    if drain.epoch = drained then
      if !drain.answered then
        status_error := sticky[DRAIN];
        check_answer(DRAIN, drain.serial, status_error, false);
        sticky[DRAIN] := false;
      end;
      free_drain();
    end;
  end;

  drained := next_epoch(drained);
end;

function behind_hung(t: tracker_index_t): boolean;
begin
  return hung[trackers[t].id] & oldest_outstanding(trackers[t].id) <= t;
end;

-- Every tracker holds a write that memory never answers, or one behind it in
-- its ID's order. AXI has no way to take a write back, so the block stops.
function trackers_hung(): boolean;
begin
  return tracker_count = TRACKER_COUNT
         & forall t: tracker_index_t do behind_hung(t) end;
end;

-- Every answer given that does not wait on a hung memory ID
function answered_all(): boolean;
begin
  return trackers_hung()
         | ( entry_count = 0
           & !drain.valid
           & slot_count = 0
           & forall t: tracker_index_t do
               t >= tracker_count | behind_hung(t)
             end );
end;

function finished(): boolean;
begin
  return trackers_hung()
         | ( writes_left = 0
           & !ENDLESS & barriers_left = 0 & drains_left = 0
           & answered_all() );
end;

rule "finished"
  finished()
==>
begin
end;

-- checks

invariant "epoch counts match the writes owed"
  forall e: epoch_t do owed[e] = count_owed(e) end;

invariant "no write owed outside the live epochs"
  forall e: epoch_t do owed[e] = 0 | rel(e) <= rel(current) end;

invariant "queue entries in epoch order and live"
  forall i: entry_index_t do
    i >= entry_count
    | (rel(entries[i].epoch) < rel(current)
       & (i = 0 | rel(entries[i - 1].epoch) < rel(entries[i].epoch)))
  end;

invariant "the drain waits behind at most the port entries"
  drain_waits <= PORT_ENTRIES;

invariant "outstanding persistent writes are of epoch D"
  forall t: tracker_index_t do
    t >= tracker_count
    | !trackers[t].persistent | trackers[t].done | trackers[t].released | trackers[t].local
    | trackers[t].epoch = drained
  end;

liveness "every barrier, drain and write is answered"
  answered_all();
