Persist-ordering controller architecture
========================================

The persist-ordering controller sits on the write path from one core's L2 to
the interconnect. Every write is taken into a slot and its data into a small
buffer, and the write is sent on only when the ordering rules allow it. The
rules themselves (epochs, the drained pointer, barriers and hold) live in the
slot table and the epoch unit. The units around them move data: the ingress
takes AW and W from the L2, the egress sends writes downstream and returns
their B responses upstream in each ID's order. Ports, registers and the
ordering rules that software relies on are in the interface specification,
and this document does not repeat them.

One clock drives the block and ``rst_n`` is its only reset. Types and widths
come from ``cpt_persist_pkg``.

Overview
--------

.. list-table::
   :header-rows: 1
   :widths: 20 26 54

   * - Unit
     - Module
     - Job
   * - Ingress
     - ``cpt_persist_ingress``
     - AW and W handshakes, burst and line checks, window classification,
       epoch stamp, slot allocation, beat writes into the data buffer
   * - Slot table
     - ``cpt_persist_slots``
     - Slot state, age order, eligibility and the registered issue pick
   * - Egress
     - ``cpt_persist_egress``, ``cpt_persist_trackers``
     - Downstream AW and W, and in the trackers module the 32 write trackers,
       B matching, upstream B and the watchdog
   * - Epoch unit
     - ``cpt_persist_epoch``
     - Current and drained epoch, per-epoch counts and error flags, barrier
       queue and answers, hold, drain
   * - Registers
     - ``cpt_persist_regs``
     - APB register block, counters and the interrupt
   * - Data buffer
     - ``cpt_persist_buffer``
     - 64 beats of 144 bits in three 64 x 64 register files
   * - Top
     - ``cpt_persist_top``
     - Wiring, reset synchronizer, reset gating of the handshake outputs

Each unit has a bound checker in ``rtl/persist/checkers/``, listed in
``rtl/cpt_persist_checkers.f``.

Data path
---------

A write takes one of 16 slots at its AW handshake. Its beats are stored in the
data buffer at address ``slot * 4 + beat``, data and strobes together, so each
slot owns four buffer words for its whole life. Nothing else is kept per beat.
The slot table holds the AW fields, the epoch and the flags, and hands the
egress a registered pick. The egress reads the beats back when it sends the
write, and the slot is freed once the last beat has been accepted downstream.
After that the write lives only in a tracker (ID, epoch, flags, response)
until its B has gone upstream.

For a line write arriving with the downstream idle, the cycles are:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Event
   * - n
     - last W beat handshake upstream, the beat is written into the buffer
       and the ingress tells the slot table the slot is filled
   * - n+1
     - the slot is ready, and the slot table computes its pick
   * - n+2
     - the registered pick is visible, and the egress takes it and allocates
       a tracker
   * - n+3
     - ``mem_awvalid``, and the egress reads the first beat from the buffer
   * - n+5
     - first ``mem_wvalid``, then one beat per cycle

The data buffer is three one-read one-write register files of 64 words of 64
bits side by side, of which 144 bits are used. With ``CPT_ASAP7`` defined,
``cpt_persist_buffer`` places three ``fakeregfile_64x64`` macros, with both
clocks on ``clk`` and every mask bit set. Read data comes out on the clock edge
that samples the read address, so it is good in the cycle after
``read_enable`` and nowhere later. Without ``CPT_ASAP7`` the wrapper holds its
own model, which returns X (mixed with random bits in a two-state simulator)
for a word never written and in every cycle without a read, so logic that uses
stale read data fails in simulation. ``dv/gate/fakeregfile_64x64.sv`` models
the macro for gate-level runs.

Ingress
-------

``l2_awready`` is high while any slot is free, and the write takes the lowest
free one. The AW fields are checked and classified in the handshake cycle:

- The burst checks follow the specification's malformed rules. The INCR line
  check only needs the offset inside the line, so it is a 7-bit sum: the
  start offset aligned down to AWSIZE plus ``(AWLEN + 1) << AWSIZE``, minus
  one, must not carry out of the line.
- A write is persistent when ordering is enabled, it is not malformed, and its
  page lies in an enabled window. The eight page compares (base and limit of
  four windows) run from the input port to flops in the slot table, the epoch
  unit and the registers in the same cycle. A 44-bit ripple compare missed the
  clock there, so each compare is built from four 11-bit ripple chunks joined
  by a short tree.
- The epoch stamp is the epoch unit's current epoch, a flop, so a barrier in
  the same cycle moves the epoch only for later writes.

A persistent write is reported to the epoch unit and counted for
PERSIST_WRITES in the same cycle, and a malformed write raises the
MALFORMED event.

Accepted AWs wait for their beats in a 16-entry queue of slot, AWLEN and
malformed flag, in AW order, so several AWs can run ahead of their data.
``l2_wready`` is high while the queue is not empty, and one beat is taken per
cycle. A beat counter counts to AWLEN. WLAST is not used, and the ingress
checker reports a WLAST that disagrees. Beats of a malformed write are taken
and dropped, up to 256 of them. At the last beat the slot table is told the
slot is filled, for malformed writes too, so that their SLVERR never comes
before their last beat.

Slot table
----------

Each of the 16 slots is free, filling, ready or issued. The ingress takes a
free slot at the AW handshake (filling), marks it ready at its last beat, the
egress takes it as the pick (issued), and the last downstream beat frees it. A
slot answered locally is freed in the cycle the egress takes it. The take and
the last beat come on separate inputs, so two slots can be freed in one cycle.
The write record (AW fields, epoch, persistent, malformed) sits in a
clock-gated bank per slot, written only at allocation. It keeps two bits of AWLEN and one of AWBURST (WRAP or INCR),
because a write that is not malformed has AWLEN 0 to 3 and one of those two
bursts, and the AW of a malformed write never leaves. The full
``pslot_write_t`` is rebuilt at the bank's output. A discard bit beside it
marks a persistent write that hold has turned into a local answer.

Most of the record (the AW fields, 74 of its 84 bits) is read only when its
write is taken, and the banks with their select are about half of the slot
table. We still keep them in flops. The data buffer has 48 spare bits in
every word, enough for the upper address, but its one read port is busy in
every cycle while W beats stream. The address of a taken write could then
only be read along with its own first beat, two or more cycles after the
take. A tracker would be held for more than L + 3 cycles, the next take would
wait for each AW handshake, and the n+4 figure would be missed whenever beats
are being sent.

Two structures order the slots, both written when a slot is allocated:

- The age order, one bit for each of the 120 pairs of slots, set when the
  lower-numbered slot is the older. A new slot is older than no slot in use.
  Row i of the full matrix (the slots older than slot i) is read from these
  bits and their complements, and is meaningful only in the columns of slots
  in use.
- The same-ID wait. Writes of one ID issue in allocation order, so a new slot
  waits only for the youngest older slot of its ID that has not been issued.
  We keep that slot's number and a wait bit per slot, and the wait bit clears
  when that slot issues. If it issues in the very cycle of the allocation, the
  new slot does not wait at all.

A slot is eligible when it is ready, its wait bit is clear or names the slot
of the registered pick, it is not the registered pick itself, and it passes
the epoch rule:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Write
     - Epoch rule
   * - Local answer (malformed or discarded)
     - none
   * - Not persistent
     - none
   * - Persistent
     - its epoch equals D, and D is not an epoch that hold discards

The candidate is the eligible slot whose age row has no eligible bit. It is
computed from flops only (slot state, age order, wait bits, D and the discard
mask from the epoch unit) and leaves out the slot that the registered pick
already names, so a pick taken in cycle t is never offered again in t+1,
although its issued state only shows from t+1. A slot that waits only for the
registered pick counts as eligible, because its wait ends on the edge that
takes the pick, which is the only edge that can load it (it is younger than
the pick, so it never replaces it). The pick register loads the candidate
when it is empty, when the egress takes the pick, or when the candidate is
older than the registered pick, and otherwise keeps it. For the last test the
search's own bit that tells whether an eligible slot is older than slot i is
read at the registered index, so the take only enters at the load enable.
The index and the local flag go to the egress with the record, which is read
from the bank through the registered index.

The replacement matters while the egress cannot take (every tracker busy, the
AW register or the W job queue full). For example, slot 9 (ID 0, not
persistent) is the pick and waits for a tracker. Slot 4 (ID 5, persistent,
epoch 3) is older and waits for D to reach 3. When D moves to 3, slot 4
becomes eligible, is the candidate, and replaces slot 9 in the pick, so it
goes first when a tracker frees. A pick is only replaced by an older slot, so
it never moves back and forth, and a replaced slot is picked again in its
turn. The registered pick stays eligible while it waits, because its wait bit
is only set at allocation, D cannot pass its epoch while it is owed, and a
discard turns it into a local answer.

The pick is made from the state of the cycle before. When an event frees an
older write on the very edge at which the egress can take again, the
registered pick would pass it, and that pass can cost the older write a whole
tracker's wait. Two events can free a write that is older than the pick:

- D moves, and the waiting persistent writes of the new D become eligible.
- Hold begins. The epoch unit sets the discard mask in the first cycle of
  hold, a waiting persistent write of an epoch after F is marked on the edge
  that ends it, and it is a local answer, eligible at once, from the
  second cycle.

No other event can. Slots fill in allocation order, so a slot that turns
ready is younger than every ready slot, and a same-ID successor of the pick
already counts as eligible.

In such a case the pick is withheld from the egress, and the search of that
cycle replaces it with the freed write. The test cannot be made in the cycle
of the event, because it would put the age search on the take path. So in
every cycle we form three bits from flops and register them:

- The first bit is set when a ready persistent write of epoch D + 1, not a
  discard, is older than the next pick. It is used in the first cycle with a
  new D, which the slot table finds by comparing D with a registered copy
  (D moves by one at most).
- The second bit is set when a ready persistent write of an epoch other than
  D, not a discard, is older than the next pick. At hold entry F equals D,
  so these are the writes that hold is about to mark. The bit is used in the
  first cycle of hold.
- The third bit is set when a ready persistent write of an epoch in the
  discard mask, not yet a discard, is older than the next pick. The mask is
  a register from the first cycle of hold, so this bit is formed in that
  cycle, while the marks are being set, and used in the cycle after it. It
  does not look at hold, so RESUME in the first cycle of hold cannot cut it
  short, and outside that cycle no write is being marked and the bit is low.

The second cycle of hold needs a bit of its own because its pick is loaded at
the end of the first, after the second bit was formed. For example, the
malformed writes Z and E1 are taken in the cycle before hold and in its first
cycle, so the AW register stays empty, and the pick then loads a younger
plain write Y. A persistent write M of an epoch after F lies between E1 and Y
in age and is marked on the edge that ends the first cycle. The second bit
saw E1 eligible ahead of M and stayed low, but the third bit is formed while
E1 is the pick and left out of the search, so it sees M. Y is withheld in the
second cycle, M replaces it, and M's local answer is taken first.

"Older than the next pick" is read from the search, as a slot that has no
eligible slot older than it. When the pick is reloaded from the search this
is exact, because the new pick is the oldest eligible slot. A pick that is
kept is older than every eligible slot, so there the bit can be set for a
write that is younger than the pick, and the pick is then withheld for
nothing. That only happens after a cycle in which the egress did not take
the pick. A lone write therefore keeps its figures. For example, a plain
write whose last W beat meets a failing B, a watchdog expiry or a move of D
is not withheld when no slot holds an older persistent write, and has
``mem_awvalid`` three cycles after its beat. A withheld cycle only follows
one of the two events, never the arrival of writes, so line writes keep one
beat per cycle.

For example, all 32 trackers are busy, slot 2 holds a persistent write P of
epoch 1, and slot 6 holds a younger plain write Y of another ID, which is the
pick. The B of epoch 0's last write arrives in cycle n. In n+1 P has no
eligible slot older than it, so the bit is set. The freed tracker and the new
D both show in n+2, where the pick is withheld, P is found older than Y, and
P replaces Y. The egress takes P in n+3 and ``mem_awvalid`` rises in n+4.
Without the withheld cycle Y would take the tracker in n+2, and P would wait
for the next free one.

Note that a plain write W does lose its n+3 figure when such an event frees
an older write in the cycle in which W would be taken. W is withheld in that
cycle, the older write goes first (issue rule 4), and W follows two cycles
later, because the AW register takes one write every other cycle. The known
issues list this case.

For example, slots 3 (ID 2, persistent, epoch 5) and 7 (ID 2, not persistent)
are ready, with slot 3 older and D at 4. Slot 7 waits on slot 3 through its
wait bit, although it has no epoch rule of its own. When D moves to 5,
slot 3 becomes eligible in the next cycle, is picked, and once the egress takes
it slot 7 is free to go.

Epochs and barriers
-------------------

The epoch unit keeps the current epoch E, the drained pointer D and, for each
of the 16 epoch numbers, a 6-bit count of owed persistent writes and an error
flag. The ingress reports each accepted persistent write, and we count it one
cycle later to keep the window compare off the count adder. D treats the write
as owed in that cycle. A downstream B of a persistent write (from the egress's
B stage) lowers its epoch's count, and so does a watchdog expiry on one.

D moves by one when its count, after this cycle's changes, is zero and D
differs from E. For the last B of epoch D this happens on the edge of the B
stage, so a DURABLE answer on that epoch and the first write of the next epoch
follow as in this table, for a downstream B handshake in cycle n:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Event
   * - n
     - B handshake downstream, the egress matches it to its tracker
   * - n+1
     - B stage: the count of D reaches zero and D moves on this edge, the
       waiting DURABLE entry is released and its epoch's flag goes into the
       sticky bit
   * - n+2
     - the slot table picks the next epoch's write, the registered pick is
       withheld from the egress if that write is older than it, and the
       response register loads the DURABLE answer
   * - n+3
     - ``barrier_resp_valid``, and the pick is visible to the egress
   * - n+4
     - ``mem_awvalid`` of that write

A barrier accepted outside hold closes E (E moves on the edge ending its
handshake cycle) and takes one of eight port entries, or the drain's own
ninth entry for a DRAIN command. An entry keeps its epoch, tag, kind, a wait
bit (D has not passed its epoch yet) and an answer bit (an answer is owed).
ORDER answers are owed from the handshake and DURABLE answers from the edge at
which D passes their epoch, when the answer's status is the port's sticky bit
together with that epoch's flag. That same edge clears the sticky bit and the
epoch's flag. An entry closes once it no longer waits and its answer has left.
A port entry is free when it is neither open nor owes an answer, and
``barrier_ready`` is low while no port entry is free. Outside hold it is also
low while E - D is 8 or more (9 with a drain open), which only binds after a
hold has freed entries of epochs still owed, and a DRAIN that finds E - D
above 8 then completes at once with an error. Together these keep at most ten
epochs live, so the 16 epoch numbers never alias.

One response register drives the barrier response port. Whenever it is free
(empty, or its answer taken in this cycle) it loads the oldest answer owed by
an entry or, when no entry owes one, the answer of a barrier accepted in this
cycle, which is how an ORDER answer reaches the port in the cycle after its
handshake. An answer that cannot go straight to the register waits in its
entry, and a 28-flop age matrix keeps the order of the waiting answers. For
each pair of entries i < j, one flop says whether the answer of i goes first.
An answer that becomes owed goes behind every answer already owed, and the
pick is the owed entry that no other owed entry goes before. The matrix takes
a new answer in at the end of its first owed cycle, and in that cycle the pick
applies the same rule from an owed bit delayed by one cycle, so neither the
move of D nor the barrier handshake reaches the matrix flops.

There is one exception. An answer is ready in the first cycle in which it
could be on the port, which is the cycle after its handshake for an answer
that a barrier brings with it, but a cycle after it becomes owed for a DURABLE
answer whose wait has ended. So when a barrier's answer and a released
DURABLE answer become owed on the same edge, the barrier's answer was ready a
cycle earlier and goes first. Other answers owed on one edge go in entry
order, which the interface leaves free. For example, hold entry makes four
DURABLE answers owed on one edge. Two cycles later, with two of them still
owed, a barrier accepted in hold takes a free entry, and whatever its entry
number the matrix puts its answer behind the other two.

The drain's completion goes to the register block as a one-cycle pulse with
its error bit, from its own sticky bit.

Errors and hold
---------------

A persistent B with SLVERR or DECERR, or a watchdog expiry on a persistent
write, sets the epoch's flag, sends the log entry to the register block and
enters hold at that epoch F, on the edge of the B stage. Only epoch D issues
and D cannot pass a write that is still out, so every failure is of epoch D,
and F is simply the failing write's epoch (the epoch checker asserts this).
RESUME from the register block ends the hold, and a failure in the same cycle
starts a new one.

While hold lasts, the epoch unit drives a 16-bit discard mask, set for every
epoch after F. The mask is a register, computed from the next values of hold,
F and E, so the slot table's pick reads it from flops. The mask is computed
for E and for E + 1, and a barrier handshake in the cycle only selects between
the two, because that handshake settles late in the cycle. Because E does not
move in hold and every live epoch lies between D and E, the epochs after F are
F + 1 to E, and once D has passed F they are every live epoch. A flop
remembers that D has passed F, so that F stays put should another failure be
reported. The mask does two things:

- The slot table marks every waiting persistent write of a masked epoch as a
  discard, and marks every persistent write allocated in hold at once.
- The count of a masked epoch is cleared and its flag set. None of its writes
  can have been issued, because only epoch D issues and D is at most F, so all
  of them are discards. A persistent write accepted in hold is never counted
  and flags its stamp's epoch.

The failure's edge and then hold end the wait of every waiting queue entry,
and a DURABLE among them answers ERROR. A waiting entry is of epoch D or later
and F was D at the failure, so these are exactly the entries of epoch F and
later, and the unit compares no epochs for it. A barrier taken in the failure's
own cycle, while hold is not yet set, never waits, and a DURABLE one owes its
ERROR from the same edge as the others. An outstanding drain completes with
DRAIN_ERROR. These hold answers leave both sticky bits alone, and a B that
empties F and fails answers as in hold.

A barrier accepted in hold goes straight to the response register when the
register is free and no answer is owed. Otherwise it takes a free port entry
that is not open, so it waits for no epoch and is not counted in
OPEN_BARRIERS, and only owes its answer. In hold ``barrier_ready`` is
therefore high exactly when a port entry is free. A DRAIN in hold completes in
the next cycle with DRAIN_ERROR.

Checkers and proof
------------------

The slot-table checker asserts that a picked persistent write has epoch D and
an epoch the mask leaves alone, that exactly one eligible slot is the oldest,
that the pick names a ready slot and is what the egress issues, and that a
pick not taken is kept or replaced by a slot that was older than it, which it
must be whenever an eligible slot is older. A taken pick has no older
eligible slot (``a_issue_oldest``) and no older ready slot that hold is about
to mark as a discard (``a_issue_before_discard``). A pick that the search
loaded in the cycle before is withheld only while an older slot is eligible
or being marked (``a_withheld_for_older``). It keeps its own
allocation order and ID per slot and checks that every issue is the oldest
waiting write of its ID, that the age order of every two slots in use
follows allocation order, that a waiting slot names an older slot of its ID
not yet issued, and that a write that is not malformed fits the short record
(AWLEN below 4, INCR or WRAP). The epoch checker counts owed writes from the unit's inputs, apart from
the unit's own counts, and asserts that every epoch with writes owed lies
between D and E, that at most ten epochs are live, that D and E move by one
at most, that every persistent B and expiry is of epoch D, and that barrier
answers and drain completions match their requests one for one. For the
answer order it gives each owed entry answer the cycle in which it became
ready and asserts that the response register takes the earliest of them, a
barrier of this cycle only when no older answer is owed, and that a free
register never stays empty while an answer is owed. It also checks the
stability of both barrier handshakes, that the barrier port is quiet in reset
and that E and D leave reset at zero.

``formal/persist_order.sby`` proves the persist-order properties on the slot
table and epoch unit together, at four slots, two port entries and 4-bit
counts, with the full 16 epoch numbers. The harness plays the ingress and the
egress: it allocates free slots with the current epoch, fills and frees them
in order, keeps four trackers for persistent writes sent downstream, and
returns a B or an expiry only for a tracker it holds (an expiry once per write,
and a late B after it as not persistent). It counts owed writes from slots and
trackers.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Property
     - Harness assertion
     - Checker assertion
     - Result
   * - A picked persistent write has epoch D, outside the discard mask
     - ``a_pick_drained``
     - ``a_pick_drained`` (slots)
     - proved
   * - No persistent write is picked while a persistent write of an earlier
       epoch is owed
     - ``a_pick_order``
     - follows from the two rows around it
     - proved
   * - D never passes an epoch with writes owed
     - ``a_drained_owed``
     - ``a_drained_owed`` (epoch)
     - proved
   * - At most four epochs live at this size (the checker asserts ten at full size)
     - ``a_live_epochs``
     - ``a_live_epochs`` (epoch)
     - proved

The proof is a k-induction with smtbmc and bitwuzla at depth 6, with helper
invariants proved alongside (the ghost slot states match the table, the counts
match the owed writes outside masked epochs, every tracker not expired holds
epoch D, and the mask and the D-passed-F flag follow their rule). Its run
time is given with the other jobs in doc/formal.rst. Five cover statements (a
persistent issue of a later epoch, D moving, the live limit reached, a discard
answered in hold, a DURABLE answered OK) are reached within 16 steps, and each
property failed on a deliberate fault in a copy of the RTL: an eligibility that
ignores the epoch (``a_pick_order``) and a D that moves with one write still
owed (``a_drained_owed``). The proof leaves out resets after the first cycle,
the data path, the register block, the barrier tags and more than four slots.

Egress and trackers
-------------------

The egress takes the slot table's pick when a tracker is free and its AW
register is empty, and for a forwarded write also when its W job queue has
room. Taking it is the issue: the slot table is told in the same cycle and
leaves that slot out of its next pick. A forwarded write loads the AW register,
which drives ``mem_aw`` in the next cycle, and a W job (slot and AWLEN) joins a
four-entry queue. One AW register is enough, because a line write needs one AW
in four cycles. A local answer (malformed, or discarded in hold) waits for the
AW register to empty too, so it never passes an older write of its ID whose AW
is still waiting for ``mem_awready``.

The W side takes one beat per cycle from the job queue. A beat taken in cycle
t joins a two-entry output queue in t+1, whose head is ``mem_w``. A beat is
taken when the queue and the beat in flight leave room, counting the beat that
leaves in the same cycle, so back-to-back beats and back-to-back writes both
run at one beat per cycle without a bubble. WLAST downstream is made from
AWLEN. The last beat's handshake frees its slot.

The output queue holds only the buffer address and the last flag of each beat.
In every cycle we read the buffer for the beat that will head the queue in the
next cycle, so the read data drives ``mem_w`` directly. A beat that waits for
``mem_wready`` is read again in each cycle it waits. Its slot is not freed
before its last beat leaves, so the repeated read returns the same data. The
top checker allows a beat position to be read twice only for this repeat.

Trackers
~~~~~~~~

The 32 write trackers sit in ``cpt_persist_trackers``, inside the egress. They
are a queue of 32 entries in issue order. An entry holds ID, persistent,
expired and the response (``tracker_t``), with valid, done and first bits
beside it. A new tracker goes in at the tail, and when one leaves, the entries
above it move down by one in the same edge, so the position of an entry is its
age and every free tracker can be used at once. The valid bits are therefore a
thermometer, a new tracker goes to its first zero, and the entries that move
are marked by a prefix OR over the leaving candidates, so that neither path
needs a count or an index compare. Each search is a lowest-index search over
32 entries:

- A downstream B goes to the lowest tracker of its ID that is outstanding
  (not done, and a local answer is done from the start). The match is made in
  the B handshake cycle, which sets done and the response on that edge, and
  registers the B stage for the epoch unit (ID, epoch, persistent, response),
  so the epoch unit sees it in the next cycle. ``mem_bready`` is high whenever
  the block is out of reset.
- The upstream B takes the lowest tracker that is done and first of its ID
  into the B output register, and the tracker leaves at that moment. The next
  tracker of that ID is found and marked first one cycle later, so one ID can
  send a B every other cycle, and different IDs one per cycle.
- The first bit of a new tracker is set when no tracker of its ID is in the
  queue.

A tracker keeps no epoch. A persistent write is issued only while its epoch
equals D, and D cannot pass an epoch that still owes a write, so from the
issue until its B or expiry the write's epoch is D. The B stage and the expiry
register take D (``epoch_slots_drained``) in the cycle of the B handshake or
of the expiry. The egress checker asserts that every persistent write taken
has epoch D, and the epoch checker's own count of owed writes would go below
zero if a B were reported against another epoch. Leaving the 4-bit field out
saves 128 flops with their input selects.

Every take needs an empty AW register, so a write whose AW still waits there
is the top tracker. The B match leaves the top tracker out while the AW
register is full, because no B can answer a write whose AW has not been
accepted. A B that matches no tracker has no write outstanding downstream. It
is taken and dropped, and the trackers send the register block a pulse with
its ID one cycle after the handshake. An expired write keeps its tracker until
its late B, so that B is not unexpected. The register block counts the pulse
in ERRORS together with the failing B responses (there is one B per cycle, so
the two never meet) and delays it one more cycle for IRQ_STATUS.UNEXPECTED_B
and the log. A failing B or an expiry of the same handshake cycle reaches the
log from the epoch unit in that same cycle, and the log takes the failure.

Because trackers are taken at issue and leave when the B is loaded upstream,
a tracker is busy for the B latency plus three cycles. With 32 trackers, line
writes keep one beat per cycle up to a B latency of 125 cycles. Test
``targets`` (``make targets-persist``) measures 1.000 beats per cycle in and out
at a latency of 100 and 0.639 at 200, against the specification's 0.631.

We also built trackers that never move, with a next-tracker pointer per
tracker, a head, tail and ready bit per ID, and an age queue of outstanding
writes for the B match and the watchdog. It sent one B per cycle for one ID,
but its 832 flops cost about two cells each (the flops that synthesis picks
have an inverted output), so that version took more cells than the queue and
was not kept (doc/design_review.rst, trackers section).

Watchdog
~~~~~~~~

The watchdog times the oldest tracker that is outstanding and has not expired.
The oldest such tracker can change only when it gets its B or expires, since
every other one is younger, so we follow those two events instead of comparing
positions, which move. The age counter restarts at zero on either event and
expiry fires when it reaches TIMEOUT. The expired tracker is marked, so the
watchdog moves on to the write behind it and times it from the expiry. Expiry
is registered once and goes to the registers (STATUS.TIMEOUT) and, for a
persistent write, to the epoch unit with its ID and D, which ends the write's
debt there. The write keeps its tracker, and its late B still goes upstream,
but the B stage reports it to the epoch unit as not persistent so that it is
not counted twice. We compare the two indices only on the way into the B
stage register, to keep the B match off the expiry path.

A B for the timed write in its own expiry cycle is taken as that late B when
it is OKAY. When it fails, the B stage reports it as the persistent write's
failure, so the log takes the B and IRQ_STATUS.WRITE_ERROR is set, and the
expiry goes to the registers for TIMEOUT but not to the epoch unit, so the
debt ends once.

The trackers checker keeps its own copy of the queue with each write's issue
number. From the copy it asserts that each downstream B goes to the oldest
write of its ID still owed a B and only once, that an unexpected B is exactly
one with no such write, that each upstream B is done and the oldest tracker of
its ID, that first bits, done bits and IDs match the copy, and that the
watchdog expires exactly when the rule says, on the oldest unexpired write.
The top checker counts each ID's writes owed a B at both links, so every
upstream B answers an accepted write and every downstream B of an ID with none
owed is reported as unexpected.

Reset
-----

``rst_n`` goes through ``cpt_reset_sync`` (two flops), and every unit and
every bound checker runs on the synchronized reset. The top gates every valid
and ready output, and ``pready`` and ``irq``, with the synchronized reset, so
they are low from the moment ``rst_n`` falls until two edges after it rises,
whatever the units' flops hold. The first transfer after release is taken
normally. The top checker asserts this. The data buffer, the data fields of
the queues, the failed epoch F, the watchdog's age and the expiry's ID are not
reset, because nothing reads them before they are written. For the buffer
the top checker asserts this (every buffer read hits a word written since its
slot was taken, and every word is written once per allocation).

Cells and timing
----------------

``make synth-persist`` gives 11,911 cells without the three register-file
macros, within the specification's budget of 12,000, with a worst setup slack
of +40.6 ps at 575 MHz (ideal clock) and no endpoint that misses the clock.
The worst path runs from the slot table's registered pick into the trackers'
first bits. The margin under the budget is small, and the figure moves by
about a hundred cells with changes that leave the logic alone.

With ``PERSIST_KEEP=1``, which keeps the units apart and so gives up some
optimization across them, synthesis gives 12,625 cells: the slot table 4,346,
the egress with its trackers 3,407, the registers 1,859, the epoch unit 1,742,
the ingress 1,236 and the top 35, and the data buffer holds only its three
macros. Its worst path, from the ``mem_b`` port into the trackers' B stage,
misses the clock, where the flat run meets it (doc/known_issues.rst). The flat
epoch path moves a long way with changes in other units.

In the slot table 1,344 cells are the record flops (16 records of 84 bits),
120 flops hold the age order and 80 the same-ID waits. The rest is the slot
state, the eligibility and pick, the same-ID search at allocation and the
16-way select of the picked record for the egress.

In the egress most of the area is the tracker queue (32 entries of 11 bits,
with valid, done and first beside them and a three-way input each) and its
four 32-entry searches. The W output queue holds 7 bits an entry, because the
beat data is read again from the buffer while it waits.
