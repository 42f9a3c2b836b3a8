-- Copertino-TLB shootdown ring: flits, engine start rules, initiator bookkeeping, node reset

const
  NODE_COUNT: 3;
  LIVE_LIMIT: 2;          -- commands per initiator pushed and not yet retired
  ENDLESS: false;         -- endless pushes and fences instead of the budgets below
  PUSH_LIMIT: 2;          -- pushes by node 0 over the whole run
  OTHER_PUSH_LIMIT: 2;    -- pushes by node 1
  FAR_PUSH_LIMIT: 2;      -- pushes by each node after node 1
  FENCE_ENABLE: true;
  FENCE_LIMIT: 1;         -- fences by each node over the whole run
  NODE0_FENCES: true;     -- node 0 issues fences too
  SEQ_COUNT: 4;           -- SUBMIT_SEQ is 16 bits in hardware
  QUEUE_DEPTH: 1;         -- four in hardware
  RESET_LIMIT: 1;         -- resets of node 0
  MARKER_RESEND_LIMIT: 1; -- marker timeouts per reset
  HOLD_ENABLE: false;     -- node 0 stays in reset for good
  TIMEOUT_ENABLE: true;
  STARVE_ENABLE: true;    -- false replays the injection starvation counterexample
  STARVE_THRESHOLD: 2;    -- ring commands started ahead of a local command before it starves
  INJECT_BOUND: 4;        -- ring commands started ahead of a waiting local command
  CHECK_INJECT_WAIT: true;
  TRANSIT_BOUND: 3;       -- local commands started ahead of a waiting ring command
  FENCE_BOUND: 1;         -- other commands started ahead of a waiting fence
  MARKER_LAST_ONLY: true;  -- false replays the stale-marker counterexample
  CHECK_WAITS: true;      -- keep the wait counters

type
  node_t: 0..NODE_COUNT-1;
  seq_t: 0..SEQ_COUNT-1;
  gen_t: 0..RESET_LIMIT;
  flit_t: 0..1;           -- header, then both page flits in one step
  marker_number_t: 0..MARKER_RESEND_LIMIT;

  msg_kind_t: enum { COMMAND, MARKER, RELEASE };

  msg_t: record
    kind: msg_kind_t;
    initiator: node_t;
    starve: array [node_t] of boolean;  -- command: starving nodes it passed
    seq: seq_t;                         -- marker: number of the marker since reset
    gen: gen_t;                         -- ghost: initiator incarnation
    applied: array [node_t] of boolean; -- ghost: nodes that invalidated
  end;

  power_t: enum { RUNNING, IN_RESET, HELD };
  source_t: enum { IDLE, RING, LOCAL, FENCE };
  status_t: enum { FREE, QUEUED, OUT, DONE, FAILED };
  marker_state_t: enum { MARKER_NONE, MARKER_SEND, MARKER_OUT };

  node_state_t: record
    power: power_t;

    -- receive buffer and partial command
    rx: array [0..1] of msg_t;
    rx_count: 0..2;
    part: msg_t;
    part_flits: flit_t;

    -- engine and forwarding register
    engine: msg_t;
    engine_source: source_t;
    fwd: msg_t;
    fwd_full: boolean;
    fwd_sent: flit_t;

    -- local command queue and initiator bookkeeping
    queue: array [0..QUEUE_DEPTH-1] of seq_t;
    queue_count: 0..QUEUE_DEPTH;
    submit_seq: seq_t;
    complete_seq: seq_t;
    status: array [seq_t] of status_t;

    -- purge after reset
    purging: boolean;
    marker_state: marker_state_t;
    marker_number: marker_number_t;
    marker_resends: 0..MARKER_RESEND_LIMIT;

    -- fence port
    fence_waiting: boolean;
    fence_last: boolean;

    -- fairness: wait count, hold-back for a starving node, release owed
    wait_count: 0..STARVE_THRESHOLD;
    held: array [node_t] of boolean;
    owes_release: boolean;

    -- environment budgets
    pushes_left: 0..2;
    fences_left: 0..1;

    -- ghost state
    gen: gen_t;
    lost: array [seq_t] of boolean;
    inject_waits: 0..INJECT_BOUND+1;
    transit_waits: 0..TRANSIT_BOUND+1;
    fence_waits: 0..FENCE_BOUND+1;
  end;

var
  nodes: array [node_t] of node_state_t;
  resets_left: 0..RESET_LIMIT;

-- helpers

function downstream(n: node_t): node_t;
begin
  return (n + 1) % NODE_COUNT;
end;

function upstream(n: node_t): node_t;
begin
  return (n + NODE_COUNT - 1) % NODE_COUNT;
end;

function next_seq(s: seq_t): seq_t;
begin
  return (s + 1) % SEQ_COUNT;
end;

function live_count(n: node_t): 0..SEQ_COUNT;
begin
  return (nodes[n].submit_seq + SEQ_COUNT - nodes[n].complete_seq) % SEQ_COUNT;
end;

-- Receive buffer occupancy as seen by the injection rule. A command still
-- arriving holds a place, so it counts.
function rx_held(n: node_t): 0..3;
begin
  if nodes[n].part_flits > 0 then
    return nodes[n].rx_count + 1;
  end;
  return nodes[n].rx_count;
end;

function running(n: node_t): boolean;
begin
  return nodes[n].power = RUNNING;
end;

-- Head of the receive buffer is another node's command, waiting for the engine
function ring_head_waiting(n: node_t): boolean;
begin
  return nodes[n].rx_count > 0
       & nodes[n].rx[0].kind = COMMAND
       & nodes[n].rx[0].initiator != n;
end;

function local_waiting(n: node_t): boolean;
begin
  return nodes[n].queue_count > 0 & !nodes[n].purging;
end;

function held(n: node_t): boolean;
begin
  return exists m: node_t do nodes[n].held[m] end;
end;

function starving(n: node_t): boolean;
begin
  return STARVE_ENABLE
       & local_waiting(n)
       & nodes[n].wait_count >= STARVE_THRESHOLD;
end;

-- A starving node ignores its own hold-back, or two starving nodes that hold
-- back for each other would both wait for good.
function local_may_start(n: node_t): boolean;
begin
  return local_waiting(n)
       & !nodes[n].fwd_full
       & rx_held(n) <= 1
       & (!held(n) | starving(n));
end;

-- A release marker goes out under the injection rule once no local command
-- can carry the release: the queue timed out, or a new command is held back.
function release_may_start(n: node_t): boolean;
begin
  return nodes[n].owes_release
       & (nodes[n].queue_count = 0 | (held(n) & !starving(n)))
       & !nodes[n].purging
       & !nodes[n].fwd_full
       & (nodes[n].engine_source = IDLE | nodes[n].engine_source = FENCE)
       & rx_held(n) <= 1;
end;

function ring_may_start(n: node_t): boolean;
begin
  return ring_head_waiting(n)
       & !nodes[n].fwd_full
       & !local_may_start(n);
end;

-- Fences and the other two sources alternate when both are ready
function fence_turn(n: node_t): boolean;
begin
  return nodes[n].fence_waiting
       & (!nodes[n].fence_last | !(local_may_start(n) | ring_may_start(n)));
end;

function other_turn(n: node_t): boolean;
begin
  return !nodes[n].fence_waiting | nodes[n].fence_last;
end;

procedure clear_msg(var m: msg_t);
begin
  undefine m;
end;

procedure release_all(n: node_t);
begin
  for m: node_t do
    nodes[n].held[m] := false;
  end;
end;

procedure clear_starve(var m: msg_t);
begin
  for k: node_t do
    m.starve[k] := false;
  end;
end;

-- Ghost: a command held by a node in reset is lost, if its initiator still waits for it
procedure mark_lost(m: msg_t);
begin
  if m.kind = COMMAND then
    if m.gen = nodes[m.initiator].gen & nodes[m.initiator].status[m.seq] = OUT then
      nodes[m.initiator].lost[m.seq] := true;
    end;
  end;
end;

procedure pop_rx(n: node_t);
begin
  if nodes[n].rx_count = 2 then
    nodes[n].rx[0] := nodes[n].rx[1];
  end;
  undefine nodes[n].rx[nodes[n].rx_count - 1];
  nodes[n].rx_count := nodes[n].rx_count - 1;
  nodes[n].transit_waits := 0;
end;

procedure pop_queue(n: node_t);
begin
  for i: 0..QUEUE_DEPTH-1 do
    if i + 1 < nodes[n].queue_count then
      nodes[n].queue[i] := nodes[n].queue[i + 1];
    end;
  end;
  undefine nodes[n].queue[nodes[n].queue_count - 1];
  nodes[n].queue_count := nodes[n].queue_count - 1;
  if nodes[n].queue_count = 0 then
    nodes[n].wait_count := 0;
  end;
  nodes[n].inject_waits := 0;
end;

-- COMPLETE_SEQ moves over successful commands and stops at a failed one
procedure advance_complete(n: node_t);
begin
  while nodes[n].complete_seq != nodes[n].submit_seq
      & nodes[n].status[nodes[n].complete_seq] = DONE do
    assert !nodes[n].lost[nodes[n].complete_seq] "lost command reported as done";
    nodes[n].status[nodes[n].complete_seq] := FREE;
    nodes[n].lost[nodes[n].complete_seq] := false;
    nodes[n].complete_seq := next_seq(nodes[n].complete_seq);
  end;
end;

procedure count_start(n: node_t; source: source_t);
begin
  if !CHECK_WAITS then
    return;
  end;
  if source = FENCE then
    nodes[n].fence_waits := 0;
  elsif nodes[n].fence_waiting & nodes[n].fence_waits <= FENCE_BOUND then
    nodes[n].fence_waits := nodes[n].fence_waits + 1;
  end;
  if source = RING & local_waiting(n) & nodes[n].inject_waits <= INJECT_BOUND then
    nodes[n].inject_waits := nodes[n].inject_waits + 1;
  end;
  if source = LOCAL & ring_head_waiting(n) & nodes[n].transit_waits <= TRANSIT_BOUND then
    nodes[n].transit_waits := nodes[n].transit_waits + 1;
  end;
end;

startstate
begin
  undefine nodes;
  for n: node_t do
    nodes[n].power := RUNNING;
    nodes[n].rx_count := 0;
    nodes[n].part_flits := 0;
    nodes[n].engine_source := IDLE;
    nodes[n].fwd_full := false;
    nodes[n].fwd_sent := 0;
    nodes[n].queue_count := 0;
    nodes[n].submit_seq := 0;
    nodes[n].complete_seq := 0;
    for s: seq_t do
      nodes[n].status[s] := FREE;
      nodes[n].lost[s] := false;
    end;
    nodes[n].purging := false;
    nodes[n].marker_state := MARKER_NONE;
    nodes[n].marker_number := 0;
    nodes[n].marker_resends := 0;
    nodes[n].fence_waiting := false;
    nodes[n].fence_last := false;
    nodes[n].pushes_left := (ENDLESS ? 0 : (n = 0 ? PUSH_LIMIT : (n = 1 ? OTHER_PUSH_LIMIT : FAR_PUSH_LIMIT)));
    nodes[n].fences_left := (ENDLESS | !FENCE_ENABLE | (n = 0 & !NODE0_FENCES) ? 0 : FENCE_LIMIT);
    nodes[n].gen := 0;
    nodes[n].inject_waits := 0;
    nodes[n].transit_waits := 0;
    nodes[n].fence_waits := 0;
    nodes[n].wait_count := 0;
    for m: node_t do
      nodes[n].held[m] := false;
    end;
    nodes[n].owes_release := false;
  end;
  resets_left := RESET_LIMIT;
end;

ruleset n: node_t do

  -- software

  rule "push command"
    running(n)
    & (ENDLESS | nodes[n].pushes_left > 0)
    & nodes[n].queue_count < QUEUE_DEPTH
    & live_count(n) < LIVE_LIMIT
  ==>
  begin
    nodes[n].queue[nodes[n].queue_count] := nodes[n].submit_seq;
    nodes[n].queue_count := nodes[n].queue_count + 1;
    nodes[n].status[nodes[n].submit_seq] := QUEUED;
    nodes[n].lost[nodes[n].submit_seq] := false;
    nodes[n].submit_seq := next_seq(nodes[n].submit_seq);
    if !ENDLESS then
      nodes[n].pushes_left := nodes[n].pushes_left - 1;
    end;
  end;

  rule "acknowledge failure"
    running(n)
    & nodes[n].complete_seq != nodes[n].submit_seq
    & nodes[n].status[nodes[n].complete_seq] = FAILED
  ==>
  begin
    nodes[n].status[nodes[n].complete_seq] := FREE;
    nodes[n].lost[nodes[n].complete_seq] := false;
    nodes[n].complete_seq := next_seq(nodes[n].complete_seq);
    advance_complete(n);
  end;

  rule "issue fence"
    FENCE_ENABLE
    & running(n)
    & (ENDLESS | nodes[n].fences_left > 0)
    & !nodes[n].fence_waiting
    & nodes[n].engine_source != FENCE
  ==>
  begin
    nodes[n].fence_waiting := true;
    if !ENDLESS then
      nodes[n].fences_left := nodes[n].fences_left - 1;
    end;
  end;

  -- engine

  rule "engine starts fence"
    running(n)
    & nodes[n].engine_source = IDLE
    & fence_turn(n)
  ==>
  begin
    count_start(n, FENCE);
    nodes[n].fence_waiting := false;
    nodes[n].fence_last := true;
    nodes[n].engine_source := FENCE;
  end;

  rule "engine starts local command"
    running(n)
    & nodes[n].engine_source = IDLE
    & local_may_start(n)
    & other_turn(n)
  ==>
  var s: seq_t;
  begin
    count_start(n, LOCAL);
    s := nodes[n].queue[0];
    pop_queue(n);
    assert nodes[n].status[s] = QUEUED "queued command not in QUEUED state";
    nodes[n].status[s] := OUT;
    nodes[n].engine.kind := COMMAND;
    nodes[n].engine.initiator := n;
    nodes[n].engine.seq := s;
    nodes[n].engine.gen := nodes[n].gen;
    clear_starve(nodes[n].engine);
    for m: node_t do
      nodes[n].engine.applied[m] := false;
    end;
    nodes[n].engine_source := LOCAL;
    nodes[n].fence_last := false;
    nodes[n].wait_count := 0;
    nodes[n].owes_release := false;
  end;

  rule "engine starts ring command"
    running(n)
    & nodes[n].engine_source = IDLE
    & ring_may_start(n)
    & other_turn(n)
  ==>
  begin
    nodes[n].held[nodes[n].rx[0].initiator] := false;
    nodes[n].engine := nodes[n].rx[0];
    if starving(n) then
      nodes[n].engine.starve[n] := true;
      nodes[n].owes_release := true;
    end;
    if local_waiting(n) & nodes[n].wait_count < STARVE_THRESHOLD then
      nodes[n].wait_count := nodes[n].wait_count + 1;
    end;
    count_start(n, RING);
    pop_rx(n);
    nodes[n].engine_source := RING;
    nodes[n].fence_last := false;
  end;

  rule "engine completes"
    running(n)
    & nodes[n].engine_source != IDLE
  ==>
  begin
    if nodes[n].engine_source = FENCE then
      nodes[n].engine_source := IDLE;
    else
      assert !nodes[n].fwd_full "forwarding register busy at engine completion";
      nodes[n].engine.applied[n] := true;
      nodes[n].fwd := nodes[n].engine;
      nodes[n].fwd_full := true;
      nodes[n].fwd_sent := 0;
      undefine nodes[n].engine;
      nodes[n].engine_source := IDLE;
    end;
  end;

  -- receive buffer head that needs no engine

  rule "initiator retires own command"
    running(n)
    & nodes[n].rx_count > 0
    & nodes[n].rx[0].kind = COMMAND
    & nodes[n].rx[0].initiator = n
  ==>
  var s: seq_t;
      t: seq_t;
  begin
    s := nodes[n].rx[0].seq;
    if !nodes[n].purging & nodes[n].status[s] = OUT then
      assert nodes[n].rx[0].gen = nodes[n].gen "stale return taken for a new command";
      for m: node_t do
        assert nodes[n].rx[0].applied[m] "command retired before every node applied it";
      end;
      assert !nodes[n].lost[s] "lost command returned";
      -- older outstanding commands were lost on the way
      t := nodes[n].complete_seq;
      while t != s do
        if nodes[n].status[t] = OUT then
          assert nodes[n].lost[t] "return overtook an older command that was not lost";
          nodes[n].status[t] := FAILED;
        end;
        assert nodes[n].status[t] != QUEUED "return overtook a queued command";
        t := next_seq(t);
      end;
      nodes[n].status[s] := DONE;
      advance_complete(n);
    end;
    for m: node_t do
      if nodes[n].rx[0].starve[m] & m != n then
        nodes[n].held[m] := true;
      end;
    end;
    pop_rx(n);
  end;

  rule "initiator takes own marker"
    running(n)
    & nodes[n].rx_count > 0
    & nodes[n].rx[0].kind != COMMAND
    & nodes[n].rx[0].initiator = n
  ==>
  begin
    if nodes[n].rx[0].kind = MARKER then
      release_all(n);
    end;
    if nodes[n].rx[0].kind = MARKER
       & nodes[n].purging
       & nodes[n].marker_state = MARKER_OUT
       & (!MARKER_LAST_ONLY | nodes[n].rx[0].seq = nodes[n].marker_number) then
      nodes[n].purging := false;
      nodes[n].marker_state := MARKER_NONE;
      nodes[n].marker_number := 0;
      nodes[n].marker_resends := 0;
    end;
    pop_rx(n);
  end;

  -- Another node's marker passes the engine only when the engine is idle, so it
  -- never overtakes a command.
  rule "forward other marker"
    running(n)
    & nodes[n].rx_count > 0
    & nodes[n].rx[0].kind != COMMAND
    & nodes[n].rx[0].initiator != n
    & nodes[n].engine_source = IDLE
    & !nodes[n].fwd_full
  ==>
  begin
    if nodes[n].rx[0].kind = RELEASE then
      nodes[n].held[nodes[n].rx[0].initiator] := false;
    else
      release_all(n);
    end;
    nodes[n].fwd := nodes[n].rx[0];
    nodes[n].fwd_full := true;
    nodes[n].fwd_sent := 0;
    pop_rx(n);
  end;

  rule "send marker"
    running(n)
    & nodes[n].marker_state = MARKER_SEND
    & !nodes[n].fwd_full
    & (nodes[n].engine_source = IDLE | nodes[n].engine_source = FENCE)
    & rx_held(n) <= 1
  ==>
  begin
    nodes[n].fwd.kind := MARKER;
    nodes[n].fwd.initiator := n;
    nodes[n].fwd.seq := nodes[n].marker_number;
    nodes[n].fwd_full := true;
    nodes[n].fwd_sent := 0;
    nodes[n].marker_state := MARKER_OUT;
  end;

  rule "send release marker"
    running(n)
    & release_may_start(n)
  ==>
  begin
    nodes[n].fwd.kind := RELEASE;
    nodes[n].fwd.initiator := n;
    nodes[n].fwd_full := true;
    nodes[n].fwd_sent := 0;
    nodes[n].owes_release := false;
  end;

  rule "marker timeout"
    running(n)
    & nodes[n].marker_state = MARKER_OUT
    & nodes[n].marker_resends < MARKER_RESEND_LIMIT
  ==>
  begin
    nodes[n].marker_resends := nodes[n].marker_resends + 1;
    nodes[n].marker_number := nodes[n].marker_number + 1;
    nodes[n].marker_state := MARKER_SEND;
  end;

  -- link from n to its downstream neighbour, one flit per rule

  rule "send flit"
    running(n)
    & running(downstream(n))
    & nodes[n].fwd_full
    & nodes[downstream(n)].rx_count < 2
  ==>
  var d: node_t;
  begin
    d := downstream(n);
    if nodes[n].fwd_sent = 0 then
      -- start flit: a partial command is dropped
      if nodes[d].part_flits > 0 then
        mark_lost(nodes[d].part);
      end;
      nodes[d].part := nodes[n].fwd;
      nodes[d].part_flits := 1;
      nodes[n].fwd_sent := 1;
    else
      -- page flits with no header are dropped, their command was lost in a reset
      if nodes[d].part_flits = 1 then
        nodes[d].rx[nodes[d].rx_count] := nodes[d].part;
        nodes[d].rx_count := nodes[d].rx_count + 1;
        undefine nodes[d].part;
        nodes[d].part_flits := 0;
      end;
      undefine nodes[n].fwd;
      nodes[n].fwd_full := false;
      nodes[n].fwd_sent := 0;
    end;
  end;

  -- timeout of the oldest command that is neither retired nor reported

  rule "command timeout"
    TIMEOUT_ENABLE
    & running(n)
    & exists s: seq_t do
        (nodes[n].status[s] = QUEUED | nodes[n].status[s] = OUT)
      end
  ==>
  var t: seq_t;
  begin
    t := nodes[n].complete_seq;
    while nodes[n].status[t] != QUEUED & nodes[n].status[t] != OUT do
      t := next_seq(t);
    end;
    if nodes[n].status[t] = QUEUED then
      assert nodes[n].queue[0] = t "timed-out queued command not at queue head";
      pop_queue(n);
    end;
    nodes[n].status[t] := FAILED;
  end;

end;

-- node 0 stands for any node, because the ring is rotationally symmetric

rule "reset node 0"
  resets_left > 0
  & nodes[0].power = RUNNING
==>
begin
  resets_left := resets_left - 1;
  alias node: nodes[0] do

    for i: 0..1 do
      if i < node.rx_count then
        mark_lost(node.rx[i]);
      end;
    end;
    if node.part_flits > 0 then
      mark_lost(node.part);
    end;
    if node.engine_source = RING | node.engine_source = LOCAL then
      mark_lost(node.engine);
    end;
    if node.fwd_full then
      mark_lost(node.fwd);
    end;

    undefine node.rx;
    node.rx_count := 0;
    undefine node.part;
    node.part_flits := 0;
    undefine node.engine;
    node.engine_source := IDLE;
    undefine node.fwd;
    node.fwd_full := false;
    node.fwd_sent := 0;
    undefine node.queue;
    node.queue_count := 0;
    node.submit_seq := 0;
    node.complete_seq := 0;
    for s: seq_t do
      node.status[s] := FREE;
      node.lost[s] := false;
    end;
    node.purging := true;
    node.marker_state := MARKER_SEND;
    node.marker_number := 0;
    node.marker_resends := 0;
    node.fence_waiting := false;
    node.fence_last := false;
    node.gen := node.gen + 1;
    node.inject_waits := 0;
    node.transit_waits := 0;
    node.fence_waits := 0;
    node.wait_count := 0;
    for m: node_t do
      node.held[m] := false;
    end;
    node.owes_release := false;
    node.power := IN_RESET;
  end;
end;

rule "release reset of node 0"
  !HOLD_ENABLE
  & nodes[0].power = IN_RESET
==>
begin
  nodes[0].power := RUNNING;
end;

rule "hold node 0 in reset"
  HOLD_ENABLE
  & nodes[0].power = IN_RESET
==>
begin
  nodes[0].power := HELD;
end;

-- Every command retired, every fence done and, unless a node is held, the ring
-- empty. Only this state may have no successor.
function finished(): boolean;
begin
  return forall n: node_t do
           nodes[n].power = HELD
           | ( !ENDLESS
             & nodes[n].pushes_left = 0
             & nodes[n].fences_left = 0
             & !nodes[n].fence_waiting
             & nodes[n].engine_source = IDLE
             & nodes[n].queue_count = 0
             & nodes[n].complete_seq = nodes[n].submit_seq
             & nodes[n].marker_state = MARKER_NONE
             & !nodes[n].owes_release
             & ( (exists h: node_t do nodes[h].power = HELD end)
               | (nodes[n].rx_count = 0 & !nodes[n].fwd_full) ) )
         end;
end;

rule "finished"
  finished()
==>
begin
end;

-- checks

invariant "injection wait bounded"
  !CHECK_INJECT_WAIT
  | forall n: node_t do nodes[n].inject_waits <= INJECT_BOUND end;

invariant "transit wait bounded"
  forall n: node_t do nodes[n].transit_waits <= TRANSIT_BOUND end;

invariant "fence wait bounded"
  forall n: node_t do nodes[n].fence_waits <= FENCE_BOUND end;

-- With an engine busy only while the forwarding register is empty, a node
-- holds at most three commands. Below 3 x NODE_COUNT the ring always has a
-- node that can move, so this bound is what makes the ring deadlock-free.
function occupancy(n: node_t): 0..3;
var count: 0..4;
begin
  count := nodes[n].rx_count;
  if nodes[n].fwd_full then
    count := count + 1;
  end;
  if nodes[n].engine_source = RING | nodes[n].engine_source = LOCAL then
    count := count + 1;
  end;
  return count;
end;

invariant "engine busy only with the forwarding register empty"
  forall n: node_t do
    (nodes[n].engine_source = RING | nodes[n].engine_source = LOCAL) -> !nodes[n].fwd_full
  end;

function ring_occupancy(): 0..3*NODE_COUNT;
var total: 0..3*NODE_COUNT;
begin
  total := 0;
  for n: node_t do
    total := total + occupancy(n);
  end;
  return total;
end;

invariant "ring never full"
  ring_occupancy() < 3 * NODE_COUNT;

invariant "hold-back only for another node"
  forall n: node_t do !nodes[n].held[n] end;

invariant "complete_seq never passes submit_seq"
  forall n: node_t do live_count(n) <= LIVE_LIMIT end;

-- One property for both, which implies each of them and halves the check
liveness "fences finish and queued commands start"
  forall n: node_t do
    !nodes[n].fence_waiting
    & (nodes[n].queue_count = 0 | nodes[n].power = HELD)
  end;
