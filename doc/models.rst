Protocol models
===============

Two Murphi models check the shootdown ring and the fill and shootdown
pipeline. They were written before the ring and shootdown RTL, from the
architecture and its design review, and they fixed several rules that the
specification must now state. ``make model`` builds and runs them with Rumur
(Debian package ``rumur``), compiling the generated checkers with
``cc -O2 -mcx16``. The target fails if any run reports an error, a deadlock or
a failed liveness property. It runs outside CI.

The sources are ``model/ring.m`` and ``model/pipeline.m``. ``model/Makefile``
derives three ring configurations from ``ring.m`` by setting its constants, so
every configuration checks the same rules.

Ring model
----------

The ring model has one record per node with the parts that the ring node and
the shootdown engine own:

* a receive buffer for two commands, plus the command still arriving,
* the engine, which holds one ring command, local command or fence,
* the forwarding register, which holds one finished command until it is sent,
* the local command queue (one entry, four in hardware) and the initiator
  bookkeeping (SUBMIT_SEQ, COMPLETE_SEQ and a state per sequence number),
* the purge marker state and the fence port,
* the fairness state: the wait count, the hold mask and the owed release.

A command travels as a header flit and then its two page flits. The model sends
the two page flits in one step, because for framing a receiver that holds one
flit of a command is in the same position as one that holds two. The start bit
is the header. Commands carry the starvation mask of the fairness rules
(interface specification, ring fairness), and release markers are a message
kind of their own. Commands also carry two ghost fields that the hardware does not
have: the initiator's reset count at push, and the set of nodes that applied
the command. Node 0 is the only node that resets, which stands for any single
node because the ring is rotationally symmetric. A reset node loses its
receive buffer, partial command, engine, forwarding register, queue and
outstanding list, restarts SUBMIT_SEQ at 0 and sends a purge marker. Timeouts
of commands and of markers are free events, allowed only while the command or
marker is outstanding.

Each configuration adds a few things:

.. list-table::
   :header-rows: 1

   * - configuration
     - size
     - events
     - states
     - time
   * - ``ring_reset``
     - 3 nodes, nodes 0 and 1 push 2 commands each, node 2 only forwards
     - 2 resets of node 0, 1 marker timeout per reset, command timeouts,
       software acknowledges
     - 12,242,019
     - 128 s
   * - ``ring_traffic``
     - 2 nodes, endless pushes with up to 3 outstanding per node, endless
       fences
     - none (no reset, no timeout)
     - 5,728,176
     - 274 s
   * - ``ring_fair``
     - 3 nodes, endless pushes with 1 outstanding per node, no fences
     - none (no reset, no timeout)
     - 258,176
     - 15 s
   * - ``ring_hold``
     - 3 nodes, nodes 1 and 2 push 1 command and issue 1 fence each
     - node 0 reset once and held in reset for good, command timeouts
     - 90,480
     - 21 s

The starvation threshold is 2 in every configuration. The ``ring_reset`` time
is the checker's own figure from ``make model`` with the default thread count
(every core of an eight-core machine), run while the load average rose from
about 1 to 4. Its compile added 26 s, so the whole run took 154 s. The other
times were printed by ``make model THREADS=2`` on the same machine while its
load average stood between 20 and 50. Every run is under the five-minute limit.

What the ring model checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every arrival has a defined action in every state: a start flit during a
partial command, page flits with no header, an own marker that is not the
last one sent and an own return that is not outstanding are dropped, as the
rules below say. Anything else that a state does not expect stops the run (a
return that overtakes a queued command, a forwarding register that is busy
when the engine finishes, a timed-out queued command that is not at the head
of the queue). The checks are:

* A command retired as successful carries the applied mark of every node,
  its initiator included. Because a node in reset clears its whole TLB, a node
  that was reset while the command was past it also counts as clean, so the
  stronger statement holds: a successful return means the command was applied
  at every node of the ring.
* A return is taken only for the command that it belongs to (same initiator
  incarnation and sequence number). This is the check that no stale return
  retires a new command after a reset and that no command retires early.
* A return that skips an older outstanding command skips only a command that
  the model marked as lost at a reset node, so commands of one initiator
  return in order. COMPLETE_SEQ moves in order, stops at a failed command and
  never moves over a lost command as done.
* No deadlock: every state has a successor, except the final state in which
  every command is retired and every fence is done (``ring_hold`` also allows
  a final state with node 0 held). In ``ring_traffic`` the ring can fill, so
  this is the case the design review's DR-7 is about.
* The ring is never full. With the engine busy only while the forwarding
  register is empty (also checked), a node holds at most three commands, and
  the injection rule keeps the ring total below three per node. That bound is
  the deadlock argument for any ring size: if some forwarding register is
  empty, its node can start or its upstream can send, and if every one is
  full, some receive buffer has a free place.
* Waits are checked with counters in the state, as invariants. A ring command
  at the head of the receive buffer is overtaken by at most three local
  commands (the outstanding limit of ``ring_traffic``), and a waiting fence by
  at most one command. A local command that could start but for the ring waits
  for at most four ring commands (``INJECT_BOUND``) in ``ring_traffic`` and
  ``ring_fair``, with the starvation threshold lowered to 2. This is the check
  ``CHECK_INJECT_WAIT``. It fails without the fairness rules
  (``STARVE_ENABLE`` false) after about 600,000 states, and with a bound of
  three it fails with the rules in, so the bound is tight for these sizes.
* A Rumur liveness property (from every reachable state some state is
  reachable where it holds, without fairness): every fence finishes and every
  queue empties, except at a node held in reset. In ``ring_hold`` this
  includes the fence of node 2, whose downstream neighbour is held in reset.

Findings
~~~~~~~~

**A purge marker from before a reset ended the next purge.** The node resets,
sends marker 0, times out on it (the marker was slow, not lost), sends marker
1, and ends its purge when marker 0 returns. It starts command A (sequence 0)
behind marker 1 and resets again. After this second reset it queues command B,
which is sequence 0 again. Marker 1 now returns and ends the new purge, B is
started, and A's return retires B before nodes 1 and 2 applied it. The fix,
now in the model: a marker carries the number of markers sent since the reset
in its sequence field, and the purge ends only on the return of the last
marker sent. Earlier markers are dropped. A node then never starts a command
while one of its markers is still on the ring, so a marker that survives into
the next incarnation is ahead of that incarnation's commands and behind all
older ones, and ending the purge on it is safe. Test case
``model_ring_stale_marker``.

**Injection was not bounded under sustained traffic.** On two nodes, node 0
keeps three commands in flight and node 1's receive buffer is full every time
its engine and forwarding register become free, so node 1's local command
never starts. With sixteen nodes the same happens to a node downstream of
a busy stretch of the ring. Any rule that lets a local command start with a
full receive buffer breaks the bound above and can fill the ring, so the
injection rule stays as it is, and the fairness rules take injections away
instead. A starving node sets its bit in the commands it passes, their
initiators hold back until a command of the starving node reaches them, and a
starving node whose queue empties sends a release marker. A first version
carried one node ID instead of a mask. On three nodes with two commands each
it failed a bound of three, and the bound argument does not hold for it,
because a node held back for one starving node is released by that node and
can go on to starve another. Test cases
``model_ring_injection_starvation`` (replayed in ``dv/unit/ring``) and the
16-node test ``ring_fair``.

**A fence that waits for the forwarding register hangs behind a held
neighbour.** With the fence under the same start rule as ring and queue
commands (engine and forwarding register free), node 2's fence never starts
while node 0 is held in reset and node 2's forwarding register holds a
command. The specified rule (a fence starts whenever the engine is idle)
passes. Test case ``model_ring_fence_held_downstream``.

What the ring model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Command contents. Every command covers every node's entries, so the model
  checks the order and completeness of invalidation, not the match rules.
* The fairness bound for sixteen nodes. The model checks a fixed bound on
  two and three nodes with the threshold lowered to 2, not the formula of the
  interface specification or its threshold of 32. The formula rests on the
  argument in the architecture document, and the 16-node test ``ring_fair``
  checks it on every command. The traffic configurations have no timeouts, so
  release markers are reached only in ``ring_reset`` and ``ring_hold``, where
  waits are not bounded (the bound leaves timeouts and resets out). On three
  nodes with two commands each the fixed bound of four fails, and a run with a
  bound of eight had not finished after 7 million states, so that size is not
  checked.
* Rings of more than three nodes, resets at more than one node, and commands
  of node 2 in ``ring_reset``. With node 1 and node 2 pushing one command each
  instead, ``ring_reset`` passed at 28,748,256 states but took between 250 s
  and 315 s, too close to the five-minute limit. An earlier version with all
  three nodes pushing two commands passed 120 million states in ten minutes
  without finishing.
* More than two resets of one node. With three, marker numbers that restart
  at each reset can repeat, so the design numbers them from the last link
  reset instead. The unit ring testbench (``dv/unit/ring``, test
  ``three_resets``) covers that case, the model does not.
* Sequence number wrap with stale returns. ``ring_traffic`` wraps sequence
  numbers but has no timeouts, so no stale return exists there. A 16-bit
  SUBMIT_SEQ could alias only if a command stalled on the ring for 65,536 later
  pushes of its initiator, which needs repeated resets in between.
* Time. Timeouts are free events, so the model covers every TIMEOUT value
  including one that is too short. Cycle counts (300 and 5,000 cycles) are
  not checked here.
* The queue depth of four, which only adds states of the same kind.

Pipeline model
--------------

The pipeline model is synchronous: one rule firing is one clock cycle, and the
rule computes the next state from a copy of the current one, so every register
updates at the same edge. The inputs of a cycle (an L1 request, L1 response
ready, which R beat returns, which walk gets the step datapath, a software PTE
write, the command and the L1 invalidate acknowledge) are rule parameters,
so the checker tries every combination in every cycle.

It contains one page P and its PTE, whose value goes from old to new when
software writes it. The command, which covers P, can arrive only after that
write. The tables are:

* the three lookup stages (stage 1 register, stage 2 register, response
  register as the response slot),
* one range entry (compare and select in stage 1, value carried to stage 2)
  and one page-TLB entry (SRAM read in stage 1, compared in stage 2),
* two outstanding-request slots and one L1 response port with backpressure,
  lowest slot first,
* two walk slots with epoch, restart mark and attached slots, one shared step
  datapath (start, issue, PTE return) that may also be busy with a walk for
  another page,
* the one-entry fill queue and the range walker (one read, fill if its epoch
  is current),
* the shootdown engine with the five steps of the architecture, and the L1's
  own copy of P, which the L1 invalidate clears.

It has 3,579 states and runs in about a second.

What the pipeline model checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Ordering: no response with the old translation is accepted by the L1 once
  the L1 invalidate has been raised, and after the command completes neither
  the L1 copy nor the page-TLB or range entry holds the old translation.
* No fill (page or range) from a walk or search that started before the bump
  is written in the bump cycle or later. This uses a ghost flag set at walk
  start, not the epoch, so it does not rely on the mechanism it checks.
* Every request gets exactly one response: a waiting slot is attached to
  exactly one walk, a walk answers only slots that wait for it, and (liveness)
  from every state all slots can become free again.
* No deadlock: the command can always complete (liveness).

Each tie-break and wait of the specified design is a constant in
``pipeline.m``. Flipping any one of them fails a check within a dozen cycles,
and these traces are the directed test cases:

.. list-table::
   :header-rows: 1

   * - rule flipped
     - failing check
     - test case
   * - an answer beats the restart mark in the same cycle
     - old translation accepted after the L1 invalidate
     - ``model_pipe_mark_vs_answer``
   * - the L1 invalidate does not wait for responses produced before the bump
     - old translation accepted after the L1 invalidate
     - ``model_pipe_pre_bump_response``
   * - a fill beats the bump in the same cycle
     - fill from a walk started before the bump landed after it
     - ``model_pipe_bump_vs_fill``
   * - a miss joins a walk in the cycle that walk answers
     - a waiting slot belongs to no walk, so its request is never answered
     - ``model_pipe_join_answering_walk``

A fill that beats the bump does not by itself break the ordering rule in this
model, because step 3 starts after the bump cycle and invalidates the entry
again. It does break the stated invariant, and a page-TLB scan that has already
passed the fill's row would miss it.

Each case is replayed by a top-level test named after it, with ``replay_`` in
place of ``model_pipe_`` (the tasks are in ``dv/tb/tb_replay.svh``). The walk
caches are warmed first, so the walk reads only its leaf, and the case's
cycles are counted from the first request, with the leaf read placed on the
case's cycle 5. The RTL pipeline is deeper than the model's, so the internal
event of each case is reached by sweeping one stimulus (the command, or the
second request) over a window, and the testbench counts the iterations in
which it really happened:

* ``bump_vs_fill``: the walk's fill is queued and current in the bump cycle,
  and is not offered.
* ``join_answering_walk``: a miss for the page reaches the walker in the cycle
  the walk answers, and later reads the leaf with a walk of its own.
* ``mark_vs_answer``: the bump marks the walk in the cycle its answer is due,
  the walk does not answer and reads the leaf again. In the RTL the answer is
  due in the cycle the leaf returns, so other walks cannot delay it as in the
  model. The leaf read takes eight cycles instead, and the memory answers it
  with the data it held when the address was accepted, which is the old PTE.
* ``pre_bump_response``: an old response for the page waits on the L1 port in
  the bump cycle.

A replay fails if its coincidence never happened. Every response for the page
is compared with the reference model's translation of memory as it is at that
time, and one accepted once the L1 invalidate has been raised must be the new
one. The order of the L1 invalidate, the last acknowledge and the done is
checked as well, and each iteration ends with a request that must translate to
the new PTE.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* More than one command per run, so the epoch never wraps (the wrap assertion
  is there but cannot fire).
* Page sizes, nested walks, walk caches and the permission checks of joined
  slots. The walk is one read.
* Pages that the command does not cover. Every walk is covered and marked.
* The page-TLB scan. Step 3 is one probe cycle that uses the SRAM port.

Decisions for the specification
-------------------------------

The models needed these rules, which the interface and architecture
documents must state.

Ring node:

#. A node refuses flits from upstream only when its receive buffer holds two
   complete commands. A command still arriving is built in the free place.
#. A local command or a purge marker may start when the engine is idle, the
   forwarding register is empty and the receive buffer holds at most one
   command, counting one still arriving. It then goes ahead of the command at
   the head of the receive buffer.
#. A ring command starts only from the head of the receive buffer, and only
   when the engine is idle and the forwarding register is empty. So the engine
   is busy only while the forwarding register is empty, and a node holds at
   most three commands.
#. A fence starts whenever the engine is idle, whatever the forwarding
   register and the ring hold. When a fence and a ring or local command are
   both ready, they alternate.
#. A returning command of the node's own is retired from the head of the
   receive buffer without using the engine or the forwarding register.
#. Another node's purge marker passes through in order: it moves from the head
   of the receive buffer to the forwarding register only when the engine is
   idle, and it applies nothing.
#. A start flit that arrives while a command is partly received drops the
   partial command. Page flits that arrive with no partial command are
   accepted and dropped.
#. The purge marker carries the number of markers sent since the reset
   (the design counts from the last link reset, across core resets, after a
   review showed that three resets can otherwise reuse a number). The
   purge ends only when the last marker sent returns, and other returning
   markers of the node are dropped. While purging, the node accepts pushes and
   queues them but starts none, and it drops every returning command with its
   own ID.
#. TIMEOUT counts from the push, so a queued command can time out. A command
   that times out in the queue is removed and never sent. One that times out
   on the ring keeps travelling, and its return is dropped because its
   sequence number is no longer outstanding. Commands of one initiator time
   out oldest first.
#. A return whose sequence number is outstanding retires every older
   outstanding command as failed first and then itself as successful. A return
   whose sequence number is not outstanding is dropped.
#. COMPLETE_SEQ stops below a failed command, with the error bit set, until
   software acknowledges the failure. The model keeps a flag per sequence
   number, and the interface specification gives the register value: the
   failed number minus one.
#. A reset of the node ends a fence that is in the engine without a done
   pulse, along with every command it holds.
#. A node whose queued command has waited for T ring commands marks the
   ring commands it starts, initiators hold back for the nodes marked on their
   returns, and starving nodes ignore hold-back. The wait is then bounded while
   no reset and no timeout happens, and the ring still never fills.
#. A purge marker clears a node's whole hold mask, because the reset behind
   it may have lost a release. A release marker clears only its sender's bit.
#. An owed release is paid by the node's next local command, or by a release
   marker when the queue empties or a new command is held back. Without the
   second case two nodes held back for each other could both wait for good.

Fill and shootdown pipeline:

#. A restart mark and a walk answer in the same cycle resolve for the mark,
   and a walk that restarts in the bump cycle takes the new epoch and is not
   marked again.
#. A bump and a page or range fill in the same cycle resolve for the bump.
#. A miss in stage 2 does not join a walk that answers in the same cycle. It
   starts a new walk.
#. Step 1 ends when the stage 1 and stage 2 registers are empty and no fill is
   written in that cycle. A fill still queued is left to the epoch check.
#. The responses produced before the bump are those held in response slots at
   the start of the bump cycle and not accepted in it. The L1 invalidate is
   raised only after all of them are accepted.
#. A queued fill keeps the front end from accepting a request, so the next
   cycle has no stage 1 SRAM read and the fill can write. The shootdown probe
   has the SRAM port before the fill.
#. A walk takes the epoch when it starts, so a walk that has not issued its
   read at the bump is still marked.

Persist-ordering controller models
==================================

Two more models check the persist-ordering controller. Like the TLB's, they
were written before its RTL settled, from its architecture and design review,
and what they found is now in the persist interface specification.
``model/persist_messages.m`` exchanges messages between the L2, the controller,
memory and software, and ``model/persist_pipeline.m`` steps the issue pipeline
one clock cycle per rule. ``model/Makefile`` derives four configurations from
the message model by setting its constants, as for the ring. The targets are
``run-persist_messages`` (all four configurations) and
``run-persist_pipeline``, and ``make model`` runs them with the rest.

Message model
-------------

The controller holds the slot table in age order, the tracker pool in issue
order, the barrier queue with its drain entry, E, D, a count and an error flag
per epoch number, the two sticky error bits, and the hold state with F. A write
arrives as its AW handshake with its W beats. The L2 chooses its ID and whether
it is persistent, plain or malformed, so the windows and CONTROL are not
modelled. Memory answers the oldest outstanding write of any ID with OKAY,
SLVERR or DECERR, or stops answering an ID for good, as a hung slave would.
Software writes DRAIN and RESUME. A watchdog expiry is a free event on the
write the watchdog times, so every TIMEOUT value is covered. Each action of
the controller is one rule: accept, issue or answer locally the oldest eligible
slot, take a B, send a B upstream in ID order, and move D past an epoch with
nothing owed.

Checks use ghost state that the hardware does not have: a position in its ID's
order for every write and an epoch serial number that does not wrap. The
configurations are:

.. list-table::
   :header-rows: 1

   * - configuration
     - size
     - events
     - states
     - time
   * - ``persist_msg_order``
     - 2 IDs, 2 slots, 2 trackers, 1 port entry and the drain entry, 3 epoch
       numbers, 3 writes, 2 port barriers, 1 drain
     - 1 SLVERR or DECERR, RESUME, no watchdog
     - 602,250
     - 18 s
   * - ``persist_msg_hold``
     - as ``persist_msg_order``, one of the writes may be malformed
     - 1 error, 1 write never answered, watchdog, software never writes RESUME
     - 1,951,029
     - 62 s
   * - ``persist_msg_lost``
     - 3 trackers, 3 writes, 1 port barrier, no drain
     - 1 write never answered, watchdog, RESUME
     - 100,608
     - 3 s
   * - ``persist_msg_drain``
     - 2 writes (one may be malformed), endless port barriers and drains
     - 1 error, watchdog, RESUME
     - 469,950
     - 14 s

Times are wall-clock as printed by
``make -C model run-persist_messages THREADS=2`` on the shared eight-core
machine at a load average of about 10, 97 s for the four.

What the message model checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Persist order. A persistent write is issued only when every persistent write
  of every earlier epoch has an OKAY B or has failed (an error B, a discard in
  hold, or a watchdog expiry). Memory may make a write durable as soon as it
  has it, so this is the power-fail property at its strictest. Writes that are
  not persistent are not part of it.
* Every write gets exactly one B upstream, in its ID's order, and a local
  answer is SLVERR.
* A DURABLE answer or a drain completion outside hold comes only once every
  persistent write accepted before it has its B or has failed. A write that
  failed is reported as ERROR by the first DURABLE answer of each consumer
  (port and drain) accepted after it. The converse, no ERROR without a failure,
  is not checked, because ERROR answers given in hold keep the sticky bits.
* Epoch numbers never alias: E never reaches D when it closes, and a new epoch
  starts with nothing owed and its flag clear. The count of every epoch
  equals the writes owed in it, queue entries stay in epoch order, and every
  outstanding persistent write is of epoch D.
* No deadlock, and (a Rumur liveness property) from every state a state can be
  reached in which every barrier, drain and write is answered. Writes behind a
  write that memory never answers are excepted, and so is a state in which
  every tracker holds such a write, because AXI cannot take a write back.
  ``persist_msg_hold`` checks this with RESUME never written, with the slots
  and the queue full at the failure (design review PR-1).
* In ``persist_msg_drain``, against an endless stream of port barriers, no
  more port barriers are accepted while a drain is open than there are port
  entries (8 in hardware), and from every state the drain can complete (PR-3).

Two deliberate faults in a copy of the model showed that the checks can fail: an
error B that does not set its epoch's flag stops the run with a DURABLE
answered OK after a covered write failed, and issue without the epoch rule
fails the invariant on outstanding persistent writes.

Findings of the message model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each fix is now in the model as a constant, and setting it false replays the
counterexample.

**A write that never answers held back every later persistent write after
RESUME.** A persistent write of epoch 0 is lost and the watchdog enters hold
at epoch 0. After RESUME a persistent write of epoch 1 waits for D for good,
because the lost write is still owed and expiry fires once per write. With
more writes the slots fill and the core hangs. Now an expiry ends the write's
debt and sets its epoch's error flag, and its late B changes no count
(``RELEASE_ON_TIMEOUT``). Test case ``model_persist_lost_write_after_resume``.

**The watchdog never timed a write behind one that had already expired.** A
plain write and a persistent write of one ID are both lost. The watchdog
expires on the plain write, which does not hold, and then stays on it as the
oldest outstanding write, so the persistent write is never timed and its
DURABLE barrier never answers. The watchdog now moves on to the next
unexpired write (``WATCHDOG_NEXT``). Test case
``model_persist_watchdog_behind_expired``.

**Hold entry freed the queue entries, and E could then reach D.** With eight
port barriers and a drain open, a failure at F = D frees all nine entries. If
epoch D still owes a write after RESUME, seven more barriers take E - D to 16,
and D = E then reads as nothing owed. The specification now keeps
``barrier_ready`` low while E - D is 8 or more (9 with a drain open) and
completes a DRAIN at once with DRAIN_ERROR while E - D is above 8
(``SPAN_LIMIT``). Keeping answered entries open until D passes them
(``KEEP_ENTRIES_IN_HOLD``) passes as well. Test case
``model_persist_hold_entry_alias``.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Cycle timing, so the same-cycle rules of D3 (a write or a DRAIN in a port
  barrier's handshake cycle), the cycle from which hold applies and the
  APB timing of windows, CONTROL and commands.
* The barrier response port. Answers are delivered in the step that gives
  them, so its backpressure and the order of answers ready together are left
  to the testbench.
* Reset, the registers, counters, interrupts and the error log contents.
* Sizes above the table's, and all events in one configuration. An earlier
  version with 2 port entries, 3 trackers, 4 writes, 3 port barriers, an
  error, a lost write and the watchdog had not finished after 38 million
  states in ten minutes. With the sizes of ``persist_msg_order`` and all those
  events it passed 7.4 million states in 214 s, too close to the limit, so the
  events are split over the configurations above. Malformed bursts appear only
  in ``persist_msg_hold`` and ``persist_msg_drain``.

Pipeline model
--------------

The pipeline model is synchronous like the TLB's: one rule firing is one
cycle, and each register takes its next value from the state at the start of
the cycle. The inputs of a cycle (an upstream AW and whether it is persistent,
the W beat of the oldest filling slot, a DURABLE barrier, downstream
``awready``, and which ID's B returns) are rule parameters. It has three slots,
two trackers, two queue entries, four epoch numbers, two IDs, three writes and
two barriers. Writes have one beat, which leaves downstream with its AW, and
the upstream B and the barrier response port are always ready.

The stages are the ones in the plan. The last W beat in cycle n sets the slot
ready at the end of n. Eligibility and the oldest pick read the registered
slot table and D in n+1 and load the pick register, which loads the AW output
register in n+2, so AWVALID is high in n+3. The pick register moves on when
the AW register is empty or hands shake, and the handshake waits for a free
tracker. The pick is also withheld in the first cycle with a new D when, in
the cycle before, a ready persistent write of the next epoch had no eligible
slot older than it. Like the slot table, the model keeps that bit and the move
of D in registers. These three are the only stalls. While the pick waits, an
older slot that becomes eligible takes its place, and the old pick is ready
again. A downstream B is matched to the oldest outstanding tracker of its ID
in its handshake cycle, and the B stage in the next cycle lowers the count and
moves D on the same edge when it empties a closed epoch D. An AW into the epoch that the B
stage lowers applies both changes. The queue head compares its epoch with the
registered D and loads the answer register.

It has 41,282 states and takes 18 s in ``make -C model run-persist_pipeline
THREADS=2``. Each cycle tries 192 input combinations, which is where the time
goes. Three writes already reach a withheld pick that an older write of the
new D replaces. With four writes (WRITE_LIMIT set to 4 by hand, two threads)
the model gave 295,317 states, no error, in 176 s, on a machine with a load
average of 6 to 8.

What the pipeline model checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Persist order at the downstream handshake, per-ID order of upstream B's, the
  counts against the writes owed, and D never past E with every owed epoch
  between D and E.
* Issue rule 4 where the pick enters the AW register. No slot older than the
  pick may be eligible in that cycle.
* The Timing figures of the interface specification, as invariants on ghost
  timers. A write that is alone when its last W beat arrives in n, and
  eligible, has AWVALID in n+3. After a B in n that leaves the closed epoch D
  with nothing owed, D has moved by the start of n+2, a DURABLE barrier waiting
  on that epoch has its answer valid in n+3, and the oldest ready write of the
  next epoch has AWVALID in n+4 when nothing else is picked in between and
  ``awready`` is high. Each check fails when moved one cycle earlier, so the
  figures are exact.
* From every state all writes and barriers can be answered (liveness).

Findings of the pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

**The B stage moved D past E.** A single persistent write of the current
epoch (D = E = 0) gets its B. The B stage sees a count of 1 for epoch D and
moves D to 1 while E is still 0. A persistent write accepted next is stamped 0
and waits until D wraps through every epoch number. The B stage now moves D
only while D differs from E (``B_MOVE_NEEDS_CLOSED``), and the count-zero rule
moves it a cycle later when a barrier closes E in the B's cycle. Test case
``model_persist_b_stage_current_epoch``.

**A younger pick passed a write that a move of D made eligible.** A
persistent write of epoch 1 waits in the oldest slot, and a younger plain
write becomes the registered pick. The B that empties epoch 0 moves D to 1,
and in the first cycle with the new D the pick enters the AW register,
although the older write may now be issued. The pick is now withheld in that
cycle (``PICK_WITHHELD``), the search replaces it with the older write, and
rule 4 holds. Test case ``pick_after_drain``, which meets the same pass with every
tracker busy.

**Withholding after every move of D delayed a lone write.** With the pick
withheld in the first cycle with a new D whenever a persistent write waits, a
plain write whose last W beat is in the cycle of the B that drains epoch 0
is withheld in n+2 for a younger persistent write of epoch 1 that is still
filling, and misses AWVALID in n+3. The pick is now withheld only for a ready
write of the next epoch with no eligible slot older than it
(``WITHHELD_FOR_OLDER``). No test of the project replays this case yet.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Errors, hold, the watchdog, local answers and malformed bursts, which the
  message model covers without timing. The pick withheld at hold entry is
  therefore not modelled.
* ORDER barriers and the drain, which close epochs as a DURABLE barrier does.
* Bursts of more than one beat, the data buffer, and backpressure on the
  upstream B and the barrier response.
* The line-write rate (design review PR-5), which the test ``targets``
  measures.

Decisions for the specification
-------------------------------

The persist models needed these rules, which the interface specification now
states or which its owners were asked to add.

#. A DURABLE answer takes in the flag of the epoch that D is passing before it
   reports, so a failure in the barrier's own epoch reaches that barrier.
#. An epoch's flag clears as D passes it.
#. A local answer takes a tracker. When every tracker holds a write that
   memory never answers, or one behind it in its ID's order, the block stops,
   hold included.
#. F equals D at hold entry, because a persistent write is issued only in
   epoch D, so a second failure never lowers F.
#. A discarded write's epoch flag is set no later than its count is cleared,
   or D could pass the epoch before the flag is taken in.
#. The B stage moves D only while D differs from E.
#. A picked write counts as issued for its ID's order from the cycle after the
   pick.
#. A downstream B is matched to its tracker in its handshake cycle, and the
   B stage lowers the count in the next one.
#. The tracker of a write is reserved when it enters the AW output register,
   so that AWVALID never drops. The model takes it at the handshake, which
   orders writes the same way.
