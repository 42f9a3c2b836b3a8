Copertino-TLB architecture
==========================

Copertino-TLB is the second-level TLB of one core. It sits between the core's
L1 ITLB and DTLB and the coherent L2, and the same build is placed once beside
each of the sixteen cores. An L1 miss arrives on one of two request ports and
is answered from a 32-entry range TLB, a 1,024-entry page TLB in SRAM or an
eight-entry array of 1 GiB pages. When all of them miss, the block walks the
Sv48 or Sv48x4 page tables through its own AXI4 read master, and afterwards
searches the range table in the background. Shootdowns come from the local
core's fences, from the APB command queue and from a ring that joins all
sixteen instances, and one shootdown engine applies all of them.

One clock (575 MHz, ASAP7) drives the whole block, so there are no clock-domain
crossings. There are two active-low resets, the core reset ``rst_n`` and the
AXI link reset ``axi_rst_n`` (see `Reset`_). Sv48, Sv48x4, the PTE format and
the faults follow *The RISC-V Instruction Set Manual, Volume II: Privileged
Architecture*, sections "Sv48: Page-Based 48-bit Virtual-Memory System",
"Virtual Address Translation Process" and, in the hypervisor extension chapter,
"Two-Stage Address Translation". Ports, registers, the range-table and ring
formats and the ordering rules that software relies on are in the interface
specification, and this document does not repeat them.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 24 46 12

   * - Unit
     - Module
     - Job
     - Status
   * - Lookup front end
     - ``cpt_lookup``, ``cpt_lookup_slots``, ``cpt_context_table``
     - Arbitrates the two L1 ports, runs the three-stage lookup pipeline,
       owns the eight request slots, the two response outputs, the context
       snapshot and the eight-entry context table
     - built
   * - Page TLB
     - ``cpt_page_tlb``
     - Four SRAM ways of 256 x 128 bits for 4 KiB and 2 MiB pages, valid
       bits in flops, the 1 GiB array, fill and invalidation
     - built
   * - Page walker
     - ``cpt_page_walker``, ``cpt_walk_step``, ``cpt_walk_probe``,
       ``cpt_fill_queue``
     - Four walk slots on one step datapath, joins, walk-cache probe and
       fill pipeline, fill queue, epoch and restart marks
     - built
   * - AXI read master
     - ``cpt_axi_read``
     - Four-ID pool, R routing by ID, range-walker port, owed-beat tracking
       across a core reset
     - built
   * - Walk caches
     - ``cpt_walk_cache`` (two instances)
     - Stage-1 partial-translation cache and G-stage cache, 16 entries each
     - built
   * - Range TLB
     - ``cpt_range_tlb``
     - 32 range entries in flops, compare, select and offset add, tree-PLRU,
       overlap match for shootdowns
     - built
   * - Range walker
     - ``cpt_range_walker``, ``cpt_range_node_decode``, ``cpt_range_grange``
     - Background B-tree search after a page-walk fill, range TLB fill
     - built
   * - Shootdown engine
     - ``cpt_shootdown``
     - Applies one command at a time from three sources, epoch bump, probe
       or scan, L1 invalidate
     - built
   * - Ring node and registers
     - ``cpt_ring_node``, ``cpt_regs``
     - Flits, receive buffer, forwarding, injection, retirement, purge and
       timeout, APB registers and command queue, interrupt
     - built

Every unit is built and instantiated in the top level.

Types, widths and the permission-check functions live in ``cpt_pkg``, and the
top is ``cpt_top``. The SRAM sits behind ``cpt_ram_1rw``, wide enabled register
banks behind ``cpt_clock_gate`` and each reset behind ``cpt_reset_sync``
(release on ``clk``, and assertion too where `Reset`_ says so). The assertions
of each unit are in a bound checker module ``cpt_<unit>_checker`` under ``rtl/checkers``.

Lookup pipeline
---------------

The front end takes one request per cycle from the two ports, round-robin when
both are valid. A request is accepted only while one of the eight slots shared
by the two ports is free, so a hit never has to wait for space. Every request
holds its slot until its response has been accepted. Responses are tagged and
come back in any order, one per request.

A request whose handshake completes in cycle n is answered in cycle n+3 on any
hit, whatever the page size, and the pipeline keeps accepting one request per
cycle.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - n+1 (stage 1)
     - The key (stage, ASID, VMID, page) is formed from the request and the
       snapshot. Ways 0 to 2 are read at row page[7:0] and way 3 at row
       page[16:9]. The range TLB and the 1 GiB array compare and select.
   * - n+2 (stage 2)
     - SRAM data arrives and each way compares its tag. The range TLB adds its
       offset. The hit is chosen (range, then 1 GiB, then the SRAM ways) and
       its permissions are checked for the request.
   * - n+3 (stage 3)
     - The response is valid on its port, or waits in its slot if that port's
       output is still busy.

Requests that need no table, a bare translation and the faults decided by the
address alone (a non-canonical VA, for example), are answered in n+3 as well.
A hit whose stage-1 check fails is answered at once with a page fault. A hit
whose only failure is the G-stage check goes to the walker as a miss, because
a guest-page fault must report the GPA and the TLB does not store it. Every
other miss waits in its slot and is offered to the walker, oldest first.

The front end is two modules. ``cpt_lookup`` holds the arbitration, the
context snapshot and the three pipeline stages, and it builds what stage 2
writes into a slot. Its ``cpt_lookup_slots`` holds the slot table: the slot
states and their age order, the payloads, the registered walk answer and the
checks of each attached slot, the walker hand-off and the two response
registers. The slot table tells the arbitration which slots are free and which
ports are blocked by a waiting response. The lookup checker is bound to
``cpt_lookup`` and reads the slot table's state through its instance
(``u_slots``).

A slot stores its tag and port from acceptance on. The rest of the request
(regime, page, the bits above the VPN and the permission-check fields) goes
down the pipeline with it, and the slot gets one 59-bit payload written in
stage 2. A miss writes its regime, page and check fields there, and an
answer writes result, PPN, size and both permission sets. A waiting miss
never has an answer, so the two share the bits. The ports clear the fields
that a fault does not report, so a stored answer may carry data behind a
fault code.

The payload leaves out three leaf bits that the port rebuilds. A
translation passes its check only with A set at each of its stages, U set at
the G stage and one of R, W and X set, and a stage that it does not have
reports zero leaf bits. So the port sets A of each stage, and U of the G
stage, to the OR of that stage's R, W and X. For example, a VS+G hit with
stage-1 bits D A U R stores D U R and reports D A U R again. On a guest-page
fault the implicit-access flag is stored in PPN bit 38, just above the GPA
page. The lookup checker asserts the rebuild rule on every hit and walk
answer that translates.

The walker's answer (outcome and slot mask) is registered as it enters the
front end, because it comes straight out of the walker's step datapath. In
the next cycle each attached slot checks the outcome against its own request,
picks the PPN or, on a guest-page fault, the GPA, and stores its answer over
the miss it held. A walk answer therefore reaches its port two cycles after
the walker gives it at the earliest. For the shootdown, a slot named by the
registered answer already holds a response.

The page TLB is four single-port macros of 256 rows by 128 bits, one per way,
so all four are read in the same cycle. Ways 0 to 2 hold 4 KiB pages indexed by
page[7:0]. Way 3 is indexed by page[16:9] and holds either a 4 KiB or a 2 MiB
page, each with its full tag, which is why a 2 MiB hit costs no second probe.
For example, VA 0x7f1234567000 (page 0x7f1234567) reads row 0x67 of ways 0 to
2, where the tag is page[37:8], and row 0xa2 of way 3, where the tag is
page[37:17] with page[8:0], zero for a 2 MiB entry. As a result 2 MiB pages are
direct-mapped, 256 of them.

An entry contains the tag, stage (S, VS, G or VS+G), full ASID and VMID, page
size, leaf size, PPN and the stage-1 and G-stage permissions. The 1,024 valid
bits are flops, so an invalidation never writes the SRAM and INV_ALL takes one
cycle. A 4 KiB fill chooses among its four candidates, an invalid one first and
otherwise by LFSR, and a 2 MiB fill goes to way 3. A fill also clears any
other candidate that already matches the same key, so there are no duplicates.
The 1 GiB array is eight fully associative flop entries with round-robin
replacement. It also holds the 1 GiB pieces of 512 GiB leaves, with the leaf
size recorded.

The valid bits are kept in two arrays, one for ways 0 to 2 (indexed by
page[7:0]) and one for way 3 (indexed by page[16:9]). Each array is split into
64 groups of four rows, and every group has its own clock gate, so a bit needs
neither an enable nor next-state logic of its own. Every SRAM read in stage 1
also reads the group of its row into a copy. Valid bits change only in stage
2, where the row of the copy is updated (a fill's victim set together with the
clears of its duplicates, or the clears of an invalidation compare), and the
whole group is written back from a register in the next cycle. A read of a
group that is being written, or changed, in the same cycle takes the new
value, so a later change of the group never undoes an earlier one. INV_ALL
zeroes every group in one cycle and wins over a change in the same cycle. Fill
slots are at least three cycles apart, so the victim is always picked from
bits that are up to date.

The SRAM has one user per cycle, by priority invalidation, fill, lookup. When
the page TLB needs the SRAM it blocks the front end for one cycle
(``ptlb_lookup_block``), so stage 1 is empty when the fill or invalidation
read takes place. Compare and select of the flop arrays happen in the same
cycle, so a fill that lands after stage 1 cannot change a match already made.

Context table and context snapshot
----------------------------------

Every unit translates with one registered copy of the context inputs, the
snapshot. It keeps only what the block reads (332 bits): whether each MODE
selects Sv48 (Sv48x4 for hgatp), the two ASIDs, the VMID, the three root PPNs
(hgatp without its bits 1:0) and the three range-table roots. The front end
samples the inputs every cycle. When the sample differs from the snapshot, it
stops accepting requests and loads the new snapshot only once no slot is busy,
the pipeline is empty, the walker has no walk and its fill queue is empty, the
range walker is idle and no shootdown holds the front end. Lookups, walks,
restarts and range searches therefore never mix two contexts.

For example, the kernel writes satp while slot 5 waits for a walk. The front
end stops accepting in the next cycle. The walk answers, its fill is written,
slot 5's response is accepted, the snapshot loads, and requests flow again
under the new ASID once the context table has recomputed its current indices
one cycle later.

The flop structures (1 GiB array now, range TLB and walk caches later) hold a
3-bit context index instead of 30 bits of ASID and VMID, which saves about
2,000 flops with their comparators. The table has eight entries of V, ASID and
VMID. It registers the indices of the two current contexts, V=0 (satp.ASID,
VMID 0) and V=1 (vsatp.ASID, hgatp.VMID), together with a mask of the contexts
sharing each one's V and VMID, which global entries match through. A fill
allocates an entry for its context if needed. Because the snapshot never
loads while a walk or a queued fill is outstanding, a fill's context is
always the current context of its V, so the table uses the current match of
that V and has no comparators for fills. The victim is never a current
context.

The current matches are kept as two registered masks. An allocation updates
them for the entry it writes, and after a snapshot load one bank of
comparators recomputes them in the next cycle, in time for a request accepted
in that cycle. In every other cycle the same bank matches the shootdown
command's ASID and VMID, which the engine samples in its bump cycle. The front
end loads no snapshot while a shootdown holds it, and a bump comes at least
three cycles after the hold starts, so a bump never falls in a recompute
cycle.

The recompute writes its result straight into the masks and the current
indices, and allocation (the match, the victim and the index given to a fill)
reads only those registers. This keeps the recompute flag and the comparators
off the index that the 1 GiB array compares in a fill slot, which was a
critical path. The cost is that a current context missing from the table is
allocated one cycle later, in the cycle after the recompute. We checked what
that cycle can see:

- A request accepted in the recompute cycle reaches stage 1 in the next one,
  when the current index of a missing context is still not valid. It cannot
  hit an entry of its own context, which it also could not with a freshly
  allocated index, because eviction clears every entry of the victim's index.
  Global and G-stage entries match it through the VMID mask as usual, which
  may include those of the victim until the eviction at the end of that cycle.
  A global entry holds the same translation in every context of its V and
  VMID, so such a hit is correct.
- No fill arrives in the recompute cycle, because the snapshot loads only
  while the walker has no walk and an empty fill queue, and the checker
  asserts it. The first walk starts several cycles later, when both indices
  are valid again. A walk that found its index not valid would only skip the
  walk caches.
- A shootdown accepted in the load cycle bumps two cycles after the recompute
  at the earliest, after the table's own allocation, so the shared
  comparators are never needed twice in one cycle.

Evicting a valid entry invalidates every flop entry with that index in the
same cycle, except one being filled with it. Walks
carry full ASID and VMID and resolve the index only when they fill, so an
index is never reused under a walk in flight. The page TLB keeps full ASID and
VMID in its SRAM entries. For a shootdown the table turns the command's ASID
and VMID into a vector of matching contexts.

Page walker
-----------

The walker has four walk slots that share one step datapath
(``cpt_walk_step``). The datapath serves one event per cycle, a returning PTE
first because it cannot wait, otherwise the start of a walk. Each walk holds
its page, regime, the mask of front-end slots attached to it, its start epoch,
its restart mark, the level and table address, an attempt count, and the
two-dimensional state that nested walks will use.

The start to serve next (the lowest walk waiting to start or to replay a
G-stage leaf) is chosen one cycle ahead and registered. The walk of the
current event can only join the waiting walks by restarting, and whether it
restarts is known only after the PTE check. The choice is therefore made
twice, with and without that walk, from the states that the other handshakes
give, and the restart selects one of the two at the end.

A waiting miss whose page and regime equal those of a running walk joins it
instead of starting another, unless that walk has already answered. Because all
walks use the snapshot, equal regimes mean equal contexts. The walk produces
the leaf with both stages' permissions, or a fault that does not depend on the
access (a reserved PTE, a misaligned superpage, or an AXI error, which is an
access fault). Every attached slot then checks the leaf against its own access
type, privilege, SUM and MXR. A store that joined a load's walk to a
copy-on-write page (R=1, W=0) therefore still gets a page fault. A and D are
never written, so A clear, or D clear on a store, is a page fault, which the
privileged specification allows.

The answer gives the PPN of the requested 4 KiB page and the size (4 KiB,
2 MiB or 1 GiB, and a 512 GiB leaf answers as 1 GiB). A walk that ended
without an access-independent fault and whose leaf has A set queues one fill:
4 KiB and 2 MiB pages to the SRAM ways, 1 GiB and 512 GiB leaves to the 1 GiB
array, always with the leaf size. The fill queue has one entry, and a fill
that finds it full is dropped. A queued fill is offered only while its epoch is
current and no bump happens in the same cycle, and a stale fill is dropped.

The epoch is a 16-bit counter that the shootdown engine bumps. At a bump the
walks that the command covers get a restart mark. The mark is checked when the
walk answers, not when its read returns, and a mark and an answer in the same
cycle resolve in favor of the mark. A marked walk drops its results, restarts
with the new epoch and counts one more attempt. The shootdown engine never
waits for walks.

A nested walk alternates between the G-stage translation of each VS table
address and the VS read itself, then translates the final GPA, up to 24 reads.
G-stage faults, including U clear at the G leaf and GPA bits 63:50 set, are
guest-page faults that report the GPA page. A walk's bound is 24 reads per
nested attempt and 4 per single-stage attempt, each read within the memory's
latency bound plus at most one range-node burst of delay, and every covering
command applied during the walk adds one attempt. A steady stream of covering
commands can therefore postpone a walk.

AXI read master
---------------

Page walks issue single 8-byte reads (ARLEN 0), at most one per walk at a
time. IDs come from a pool of four, and each ID has at most one read
outstanding, so R beats of different IDs may interleave and are routed by RID.
The range walker reads whole 64-byte nodes as one aligned eight-beat burst
(ARLEN 7). It has lower priority and takes an ID only while fewer than four
walks are active, and it holds at most one. RREADY is high whenever the master
is out of reset. An error response ends a page walk with an access fault. A
range burst may report its error before the last beat, and the rest of the
burst is still drained.

The L2 is not reset with the core. For each ID, a flop that says whether the
ID still owes read data is reset only by the link reset (``axi_rst_n``,
asserted together with the L2). A core reset clears the walks and the pool's
ownership but keeps these flops. After ``rst_n`` releases, beats on an owing
ID are accepted and dropped up to that read's RLAST, and the ID is not handed
out again before. Without this, a new walk given ID 1 right after the reset
would take the old walk's PTE as its own.

Walk caches
-----------

Both caches have 16 fully associative flop entries with PLRU replacement, and
the step datapath looks one of them up per cycle. The stage-1 cache returns
the host PPN of the next-level table, so a hit skips both the stage-1 reads
above it and their G-stage translations. The G-stage cache holds non-leaf G
entries and G leaves of guest page-table pages. Walk caches are invalidated by
context only, which over-flushes but needs no range compare. A G-stage command
flushes both caches' entries of its VMID, because stage-1 entries under V=1
embed G-stage results. For random accesses in a 1 GiB guest region the upper
VS levels hit the stage-1 cache and the upper G levels hit the G cache.
``make targets-nested`` measures 2.99 reads per walk with VS 4 KiB pages over
G 2 MiB pages and 4.96 with VS 4 KiB over G 4 KiB, one miss at a time, against
the target of 8. With eight misses offered at once (top-level test
``nested_targets_concurrent``) the figures are 3.04 and 5.94, because four
walks in lockstep can push the hot G level-1 pointer out of its four-entry
group (see the design review notes, WC-3).

Every entry belongs to one level, fixed by its index, and stores only the tag
bits of that level, with the context index and the payload. An entry at level
L is tagged by the page bits from 9L upward, so it covers 512^L pages. Each
level gets a quarter of the entries, and the deepest level a cache holds also
takes the quarters of the levels it never holds.

======  =====  ========  ===================  ========
Cache   Level  Entries   Tag                  Tag bits
======  =====  ========  ===================  ========
S1      1      0 to 7    marker, VPN[35:9]    28
S1      2      8 to 11   marker, VPN[35:18]   19
S1      3      12 to 15  marker, VPN[35:27]   10
G       0      0 to 3    GPA page bits 37:0   38
G       1      4 to 7    GPA page bits 37:9   29
G       2      8 to 11   GPA page bits 37:18  20
G       3      12 to 15  GPA page bits 37:27  11
======  =====  ========  ===================  ========

The marker is set for the stage-1 entries of nested walks, which hold host
tables behind a G-stage translation and must not meet the VS entries of the
same context. A stage-1 page is a 36-bit VPN, so nothing above it is stored.
A G leaf's page size is its entry's level. For example, a 2 MiB G leaf that
mapped a guest page-table page sits in entries 4 to 7 with GPA bits 49:21 as
its tag.

Deeper levels sit at lower indices, so the lowest matching index is also the
deepest match, and one lowest-one search over the 16 match bits picks the hit.
A clear of the lookup's own context in the compare cycle suppresses the hit,
because every match has that context. A fill goes to the lowest free entry of
its own level, or else to the PLRU victim among them. The tree covers all 16
entries and every level is one subtree of it, so the victim walk starts at that
subtree's root. A fill does not look for a copy of its step, which saves a
second set of comparators. When copies exist, the lookup takes the one at the
lower index, and both describe the same table read.

The walker registers every fill and writes it in the cycle after its event,
which keeps the read return and the PTE checks away from the valid bits and
the entry clock gates. The registered fill keeps its epoch and its context
index. It is dropped if a bump, a walk-cache invalidation of its context or an
eviction of its context index comes in its write cycle. The eviction must win
there, because one cycle after the event the index may already name another
context. A fill therefore becomes visible to compares two cycles after its
event, and a probe of another walk in between can miss it. A missed stage-1
level-1 entry of a nested walk costs that walk 2 to 5 reads, because it falls
back to level 2 (design review notes, WC-4). This needs two walks in one 2 MiB
region within one cycle, and ``nested_targets_concurrent`` counts it.

The walker's side of the caches (probe and fill registers, the hit applied to
the walk) sits in ``cpt_walk_probe``. A walk probes a cache at its start and on
each PTE return. The event writes
the walk's new position and registers the probe with its stage-1 page and the
GPA to translate, the caches compare in the next cycle from those registers,
and the hit is applied in the cycle after that, so the compare starts from
flops. The walk waits in its probe state for those two cycles, which adds at
most five cycles to a nested attempt and no reads. A cached G leaf is fed back
through the step datapath as if it had been read. Each cache uses the current
context index of the walk's V, so a walk skips the caches while that context
has no index yet, and the context table allocates the current contexts by
itself in cycles without a fill.

Range TLB and range walker
--------------------------

A range entry contains a 36-bit base VPN, a 36-bit inclusive limit VPN, a
44-bit PPN offset, both stages' permissions, the context index, stage and
valid. The walker fills no range whose every access faults, so A is set at
each stage an entry holds and U at its G stage, and those three bits are
rebuilt from the stage on a hit instead of being stored. The limit is the last
page of the range, so a range that ends at the top of the 48-bit space can be
written. Each entry has two comparators, base <= X and X <= limit, and X is
always the stage-1 key page. The comparators do not read the key register
itself. The front end keeps copies of its page for the range TLB
(``lookup_rtlb_page_s1``), one for each eight entries (``RANGE_KEY_COPIES``
in the package is 4), and loads them exactly as the key
register, the shootdown's page loads included. With all 64 comparators on the
key register, each page bit had 129 loads and the stage-1 path started late.
The copies carry the ``keep`` attribute, because synthesis would otherwise
join them back into one register, and the front end's checker asserts that
every copy equals the key page. A lookup hits when
both hold and the context matches, and stage 1 registers the lowest matching
index with its offset and permissions. The lowest match is picked by a tree of
two-way selects over the 32 entries, in which the lower of two neighbours wins
when it matches. The select of each level is the OR of the matches below it
and is ready before the data, so a late match passes only one select per
level. A one-hot select of the lowest match followed by a 32-way AND-OR did
not meet the clock in ``make synth``, because the select of every entry gates
the 60 or so bits of the pick. Stage 2 only adds the offset to the
page, which the front end keeps in its own stage-2 register. Replacement is
tree-PLRU over 31 bits, updated on every hit, and a fill takes an invalid
entry first. A range hit reports a 4 KiB page. G entries hold GPA ranges below
2^48 and serve V=1 lookups with vsatp bare. A VS+G entry is the intersection
of a VS range and a G range.

A shootdown uses the same comparators while the front end is held. The engine
loads its last page into the key register in the bump cycle and its first page
in the next one. In the first of the two cycles we keep base <= last page for
every entry, and in the second the limit compare gives first page <= limit,
which completes the overlap test with inclusive limits. Entries are cleared at
the end of the second cycle and the engine sees done one cycle later. Fills are
refused in both cycles, so no entry changes between the two compares. Keeping
the shootdown's pages out of the comparators' inputs leaves the 64 comparators
and the select on a path that starts at the key page copies alone. The context
masks (the current contexts for a lookup, the command's ASID and VMID matches
for a shootdown) are switched before the per-entry select, so one pair of
selects serves both. The range TLB's step stays far inside the page TLB's
probe or scan, which runs at the same time, so the per-node figure does not
change.

The range walker starts after a page-walk fill when the relevant root is
enabled, and runs one search at a time. A trigger that arrives while it is busy
is dropped. It processes a node beat by beat as the burst returns, so no node
buffer is needed, and acts on the node in the cycle after the last beat. A
malformed node, an AXI error or a tree deeper than eight levels ends the search
without a fill and sets a sticky status bit. The search control and the
node-address adds are in ``cpt_range_walker``, the beat decode of a node is in
``cpt_range_node_decode``, and the kept G range with its bound and fill-offset
adds and the final clip is in ``cpt_range_grange``.

For V=1 with both stages it searches the VS table for the GVA page and
translates each VS node address, a GPA, through a G range. It keeps the last G
range it found and reuses it for the next node while it covers it. Otherwise a
nested search of the G table finds one. The kept range is cleared at the start
of every search, so it never outlives the search that found it. Reading a VS
node is an implicit G-stage access, so the G range must give R, A and U, and
when it does not the search ends without a fill and without a status bit (no
request waits for a range search, and the page walks that follow fault as the
privileged specification requires). Once the VS descriptor (base1, limit1, o1)
is found, the GPA is page + o1, and a final G search gives (base2, limit2, o2).
The fill is the intersection of the two ranges in GVA space with offset
o1 + o2. The range table must agree with the page tables. This is the
software's duty, because the page walk answers the request and the range entry
serves only later lookups.

After a burst every cycle does one bound compare or half of one wide add.
Synthesis builds the adds as ripple-carry chains, so each wide add (44 bits,
or 40 for the GVA bounds) takes two cycles: the low half writes the low half
of its destination and a carry flop, and the high half follows from that carry
in the next cycle. The cover check of a VS node (compare with the kept range
and its permissions) is registered in a COVER cycle, XLATE and XLATE_HIGH then
add the G offset to the node address, GPA_SUM and GPA_SUM_HIGH form the GPA
before the final G search, BOUNDS_LOW and BOUNDS_HIGH give both GVA bounds of
the G range, and the fill offset o1 + o2 is added in BOUNDS_HIGH and
OFFSET_HIGH into the final G offset's register. The fill takes its offset
through a select (the VS+G sum or the single descriptor's offset), which keeps
both offset registers away from the fan-out into the range TLB's 32 entries.
For example, a VS+G search with two VS levels whose nodes lie in one G range
runs COVER and XLATE (nothing kept yet, so a G search follows), the G search's
nodes, COVER, XLATE and XLATE_HIGH (now covered, so the root's address is
translated), the root's burst and DECIDE, COVER, XLATE and XLATE_HIGH for the
leaf, the leaf's burst and DECIDE, GPA_SUM, GPA_SUM_HIGH and GPA_ROOT, the
final G search, BOUNDS_LOW, BOUNDS_HIGH, OFFSET_HIGH, CLIP and FILL.

Shootdown
---------

The commands are INV_RANGE (stage S or VS, one ASID or all, VMID, first and
last page), INV_ASID, INV_GPA, INV_VMID and INV_ALL. Commands that name an
ASID spare global entries. Local fences are turned into the same commands and
never travel on the ring. The engine applies one command at a time in five
steps:

#. It holds the front end and waits for the pipeline and any fill being
   written to drain, at most four cycles.
#. It bumps the epoch and marks the walks the command covers, and any range
   search in progress becomes stale. An S or VS command covers the walks of a
   matching context whose page lies in its span widened to 512 GiB boundaries,
   because the leaf of a walk may be as large as 512 GiB. A G-stage command
   covers every V=1 walk of its VMID, and INV_ALL covers all walks.
#. It invalidates overlapping range entries (whole entries, also on partial
   overlap), the matching 1 GiB and walk-cache entries, and for a G-stage
   command every VS+G entry of the VMID. In the page TLB it clears, probes or
   scans, as described below.
#. At the same time, it waits until every response produced before step 2 has
   been accepted by the L1, then raises the L1 invalidate and waits for both
   acknowledges. For an S or VS command that names addresses, the L1
   invalidate carries the span widened to 512 GiB boundaries, because the L1
   may hold a 4 KiB piece of a larger leaf.
#. When steps 3 and 4 are both done, the command is complete at this node. A
   fence gets its done pulse, and a ring or queue command moves to the ring
   node's forwarding register. The front end is released.

INV_ALL clears the valid flops in one cycle. An S or VS span of 16 pages or
fewer is probed, one cycle per page, each probe reading ways 0 to 2 at
page[7:0] and way 3 at page[16:9]. The 1 GiB array is matched one entry per
cycle over the first eight read cycles of a probe or scan, so a probe of fewer
than eight pages still takes eight cycles. Nothing else reaches the array
while the command holds the front end. Everything else scans all 256 rows at one
row per cycle: longer spans, INV_ASID and INV_VMID, every G-stage command, and
VS commands while split entries may exist. G-stage commands always scan,
because VS+G entries are indexed by GVA and no GPA probe can find them.

A VS+G entry caches GVA to host PA at the smaller of the two leaf sizes. When
that is smaller than the VS leaf (a 2 MiB guest page backed by 4 KiB host
pages), the entry is a split piece. A sticky flag records that split pieces
may exist, and a scan that finds none still valid clears it. Every entry,
split or not, matches a command on its whole leaf span, its page rounded down
to its leaf size, so a fence anywhere in a 2 MiB guest page or a 512 GiB leaf
removes every piece of it.

For example, INV_RANGE asid=0x2a vmid=3 base=0x7f0000000000 len=64GiB stage=VS
covers pages 0x7f0000000 to 0x7f0ffffff. That is far over 16 pages, so the page
TLB is scanned. Walks of that context with pages from 0x7f0000000 to
0x7f7ffffff are marked, and the L1 invalidate carries the same widened span.

The walk caches are flushed in the cycle after the bump, and a compare in that
cycle does not hit what the flush removes. A walk whose compare falls in the
bump cycle had its event before it and is active then, so the bump marks it if
the command covers it, and a walk that starts in the bump cycle or later
compares no earlier than the flush. No answer
can therefore come from a table pointer that the command removed.

Walk-cache fills and range fills carry their start epoch like page-TLB fills,
and a bump and a fill in the same cycle resolve in favor of the bump. At 16
bits the epoch cannot wrap within a walk's bound, and an assertion checks
this. With the restart mark, the epoch lets a command complete without waiting
for walks in flight.

Ring
----

A command travels as three 64-bit flits: a header (opcode, stage, flags,
initiator node ID, 16-bit sequence number, ASID, VMID), the first page and the
last page. A start bit on the link marks the header. A receiver that sees a
start flit in the middle of a command drops the partial command, so a
neighbour's reset cannot shift the framing.

Each node has a receive buffer for two commands, the engine's holding register
and a separate forwarding register. A node forwards a command only after its
own invalidation is complete, by moving it from the engine to the forwarding
register, so a command that returns to its initiator is done everywhere. The
initiator retires it without applying it again. A node refuses flits from
upstream only when its receive buffer is full. Ring and queue commands start
in the engine only when the forwarding register is free. A queue command may
start when the engine is free and the receive buffer holds at most one
command, and then it goes ahead of ring commands. Every injection therefore
leaves a free place on the ring, and the ring cannot deadlock. Fences use the
engine whenever it is free, so a downstream node held in reset, which leaves a
finished command stuck in the forwarding register, cannot hang the local
core's fences. Every node is first-in first-out, so commands from one initiator
stay in order.

The initiator retires commands in sequence order. A return that skips an older
command still outstanding means the older one was lost, so the older command
is retired as failed first. A command that has not returned after TIMEOUT
cycles (zero disables the timeout) is also retired as failed. A failure sets an
error status bit and raises the interrupt, and a late return of that command is
dropped by its sequence number. COMPLETE_SEQ advances over commands that
succeeded and stays below a failed command until software acknowledges the
failure. For example, node 5 sends commands 7 and 8, node 9 is reset while it
holds 7, and 8 comes back. Command 7 is retired as failed, and COMPLETE_SEQ
stays at 6 until software acknowledges, after which it moves to 8.

A node in reset accepts and sends no flits and loses the commands it held, and
their initiators see them fail. After reset a node sends a purge marker around
the ring. Until the marker returns it starts none of its own commands and drops
every returning command that carries its own ID. Because every node is
first-in first-out, all commands from before the reset arrive ahead of the
marker. A lost marker is sent again on timeout, and here the ring model found
a trap: a marker that was only slow, not lost, can come back after the node
has been reset a second time and end the new purge early, so an old command's
return then retires a new command with the same sequence number. Markers
therefore carry their count since the reset, and only the last one sent ends
the purge.

The model also showed that the injection rule alone cannot bound a local
command's wait. A node whose receive buffer is refilled every time its engine
frees up never gets to inject, and any rule that lets it inject into a full
buffer can fill the ring. So we take injections away from the other nodes
instead. A node counts the ring commands it starts while its oldest queued
command could start but for the ring. After 32 of them it is starving and sets
its bit in a 16-bit mask that every ring command carries in its first-page
flit. When a command comes home, its initiator adds the bits to its own hold
mask and starts no local command until a command (or release marker) of each
marked node has passed it. A starving node ignores its own hold mask, because
two starving nodes may hold each other. A starving node whose queue times out
sends a one-flit release marker so that nobody stays held for it, and a purge
marker clears whole masks, since the reset behind it may have lost a release.
The mask costs 16 flops in each receive place, the forwarding register and the
hold mask.

Why the wait is bounded, for node n that has just become starving: every ring
command n starts from now on carries bit n, and each command reaches n at
most once. Those n can still start were either on the ring already, at most
3N - 1 of them, or injected later by another node i. Node i's first command
marked by n holds i back until n has injected, because the ring is first-in
first-out from n onwards. Before that return i can only use the places among
its four that were free or are freed by commands that had passed n earlier,
four injections at most. After it, i injects only when it starves itself,
once per 32 ring commands it starts. Summing over the other N - 1 nodes gives
the bound W of the interface specification, 261 ring commands on 16 nodes,
which needs the threshold above N - 1. Timeouts and resets are left out: a
timed-out command frees its place early, and a purge marker clears holds. The
16-node test ``ring_fair`` checks W on every command with every node
injecting.

The register block turns the staged base and length into the command's last
page over the two phases of the CMD_OP write, because a 40-bit ripple add
followed by the queue write does not fit in one cycle. In every setup phase it
sums the low 20 bits and registers them with their carry, and in the access
phase it adds the high half and saturates. The staging registers cannot change
between the two phases of one transfer, so the push is the same as with one
add.

The Murphi models (``make model``, outside CI) check these rules at the
smallest sizes at which commands collide. doc/models.rst says what they
contain, what they leave out and what they found.

Reset
-----

``rst_n`` resets all control state: valid bits, slots, the snapshot, walks, the
fill queue, the context table, the epoch, the command queue and the ring
buffers. SRAM contents need no reset because the valid bits are flops. While
the core reset is asserted every valid and ready output is low, including
RREADY, and ARVALID apart from the case at the end of this section. After it
releases, the first snapshot is loaded from the context inputs before any
request is accepted, so the first request waits a few cycles and then misses.

``axi_rst_n`` resets the state that has to outlive a core reset, because the L2
and the ring keep running: the per-ID owed-data flops and the AR valid flag
(``ar_valid_q``) of the AXI master, its link-up flag (``link_up_q``) and the
ring node's marker count. It is asserted together with the L2.

The top level holds three synchronizers. The core reset's synchronizer takes
the assertion as well as the release through its two flops on ``clk``, so the
core enters reset two edges after ``rst_n`` falls, runs normally until then,
and needs a running clock to enter reset at all. We do it this way because
core-reset flops feed state that survives the reset and ports that running
neighbours sample: RREADY goes into the owed bits, the walkers' requests into
``ar_valid_q`` and the clock gate of the AR register, the marker flag into the
marker count, and the ring handshakes and flit data to the next nodes. A core
reset that cleared its flops in mid-cycle would reach these endpoints at
different times. For example, the L2 could take the RLAST beat of an ID on a
RREADY that the owed bit saw already low, and that ID would never be free
again. With the core reset changing just after an edge, each of these paths is
an ordinary one-cycle path. The synchronizer flops have no reset of their own,
since they flush to zero within two edges while the input is low.

The link reset is different, because the L2 is reset by the same input. Its
synchronizer for the AXI master asserts at once and releases on the clock, so
ARVALID and RREADY fall with the L2's own reset, as AXI asks of a master, and
the owed record can never miss a read that the L2 takes or drops in its reset.
These flops reach no output other than ARVALID and RREADY. Inside the block
they reach the walkers' request handshakes and the master's ownership and beat
registers, which can take a mid-cycle value at the next edges, but the core
reset clears them at most three edges later (two, or three when ``rst_n`` falls
inside the synchronizer's setup window), because ``axi_rst_n`` is only asserted
while ``rst_n`` is. The marker count leads to the ring flit data, so a
second synchronizer on ``axi_rst_n`` resets it with the assertion on the clock
as well. The persist-ordering controller keeps an asynchronous assertion in its
own synchronizer, because its neighbours are reset with it.

A link reset is only ever asserted together with the core reset, as the
interface specification requires, because a walk cannot survive the loss of its
read data. During a core reset alone, an address already on AR stays valid
until the L2 takes it, since AXI never lets ARVALID fall early, and its data is
then drained like any other owed beat. This includes an address that a walker
hands over at the last edge before the core reset takes effect, which appears
on AR in the first reset cycle.

Budgets
-------

The targets are the customer's. ``make targets``, ``make targets-nested``,
``make targets-shootdown`` and ``make targets-ring`` measure the cycle figures,
and the README lists each measured figure with its make target.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Item
     - Target
     - How it is met
   * - Standard cells, SRAM excluded
     - 38,000
     - Clock gates on the enabled banks, context indices in the flop arrays,
       valid bits in row groups, per-level walk-cache tags. ``make synth``
       gives 37,371
   * - Range or 4 KiB hit
     - 3 cycles, one per cycle
     - Pipeline above
   * - 2 MiB hit
     - 4 cycles
     - Way 3 read at the 2 MiB row in stage 1, so 3 cycles
   * - Shootdown at one node, from the start of the command
     - 300 cycles
     - Scan of 256 rows plus a few cycles, with the L1 acknowledge hidden
       under the scan
   * - Shootdown over 16 nodes on an otherwise idle ring
     - 5,000 cycles
     - 16 x (about 270 + 3 flit cycles)
   * - Reads per nested walk, random accesses in 1 GiB
     - 8
     - Walk caches, 2.99 measured by ``make targets-nested``

A command that finds the engine busy also waits for the command in progress.
That wait is reported as its own figure and is not part of the 300 cycles.

Most of the 13,800 flops sit in enabled banks (entries, slots, valid-bit
groups), and ASAP7 has no enable flop, so each enabled bit without a clock gate
would cost a mux-class cell.
Every enabled bank wider than a few bits is therefore written through
``cpt_clock_gate``, and the layout configuration allows the clock-gate cells,
which the stock ASAP7 flow marks as don't-use.

Cells by unit
~~~~~~~~~~~~~

The flat ``make synth`` run is the figure of record: 37,371 cells. The table
splits the block by unit with ``make synth SYNTH_KEEP="..."``, which keeps the
first module of each row, and ``cpt_fill_queue``, as a level of hierarchy. The
kept run gives 38,521 cells in all, because synthesis cannot optimize across
the kept borders, and the budget column shares out the 38,000 with a margin
for them. Apart from ``cpt_fill_queue``, which sits in the page walker, the
other modules of a row are inside its first and count with it. The four copies
of the range TLB's stage-1 key page sit in the lookup front end and count
there. The page TLB's row includes its four macros, one cell each, which the
block's figure leaves out.

.. list-table::
   :header-rows: 1
   :widths: 55 15 15

   * - Unit (modules)
     - Budget
     - Kept run
   * - Range TLB (``cpt_range_tlb``, ``cpt_plru_tree``)
     - 9,600
     - 9,614
   * - Range walker (``cpt_range_walker``, ``cpt_range_node_decode``,
       ``cpt_range_grange``)
     - 2,100
     - 2,295
   * - Shootdown engine (``cpt_shootdown``)
     - 800
     - 688
   * - Page TLB (``cpt_page_tlb``, its two ``cpt_page_tlb_valid``)
     - 3,900
     - 2,926
   * - Page TLB invalidation (``cpt_page_tlb_inv`` and its match units)
     - 1,200
     - 1,050
   * - 1 GiB array (``cpt_giga_array``)
     - 1,900
     - 1,568
   * - Stage-1 walk cache (``cpt_walk_cache``)
     - 2,700
     - 2,594
   * - G-stage walk cache (``cpt_walk_cache``)
     - 2,700
     - 2,812
   * - Page walker (``cpt_page_walker``, ``cpt_walk_probe``)
     - 3,500
     - 3,653
   * - Walk step (``cpt_walk_step``)
     - 800
     - 696
   * - AXI master and fill queue (``cpt_axi_read``, ``cpt_fill_queue``)
     - 700
     - 709
   * - Lookup front end (``cpt_lookup``, ``cpt_lookup_slots``)
     - 4,200
     - 4,998
   * - Context table (``cpt_context_table``)
     - 1,500
     - 1,221
   * - Ring node (``cpt_ring_node``, ``cpt_ring_rx``)
     - 2,900
     - 2,716
   * - Register block (``cpt_regs``)
     - 1,000
     - 948
   * - Top (``cpt_top``, the three reset synchronizers)
     - none
     - 37

The range TLB, the range walker, the G-stage walk cache, the page walker, the
AXI master with the fill queue and the lookup front end are over their
budgets, and doc/known_issues.rst says what a further saving in each would
take.
