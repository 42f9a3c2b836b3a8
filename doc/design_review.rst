Design review
=============

The plan was reviewed before any RTL by reviewers who had no part in it and
were given only the requirements and the plan, and who worked concrete cases
through it step by step (DR-1 to DR-13). A second review went through the plan
again in the same way and found SR-1 to SR-6. The Murphi models found MF-1 and
MF-2, and a review of the design as documented after those changes, again by a
reviewer with no part in it, found RV-1 to RV-9. The later move of the
walk-cache probe one cycle back, for timing, was reviewed the same way (WP-1).
The plan that split the range walker's wide operations over more cycles, moved
the range TLB's shootdown compare onto the front end's key register and added
the G-stage check of VS node reads was reviewed in the same way, and found
TR-1 to TR-3. The plan that stops filling ranges whose every access faults, so
that the range TLB stores three permission bits fewer per entry, found PR-1.
The later split of the range walker's wide adds into two halves over two
cycles was reviewed the same way (AS-1).
The area and timing changes of the front end were reviewed in the same way
(FE-1 onwards).
The rework of the page TLB's valid bits, 1 GiB invalidation match and probe
position for area and timing was reviewed the same way before its RTL and
found PT-1 and PT-2.
The ring fairness rules were reviewed the same way before their RTL, and that
review found RF-1 to RF-3.
The walk caches' per-level storage (entries set aside per level, tags as wide
as each level's prefix) and the registered walk-cache fill were reviewed the
same way before their RTL and found WC-1 to WC-5. The core reset taken at
clock edges was reviewed the same way and found RC-1 to RC-5 (its own section
below).

The Murphi
models run under ``make model``, outside CI.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - VMID 3 holds a combined 4 KiB entry for guest page V, reached through
       GPA page G and stored in row V[7:0]. The hypervisor moves G and issues
       INV_GPA for that one page. The probe read row G[7:0] only, so the entry
       survived and later hits used the old host frame.
     - data corruption
     - Every G-stage command (INV_GPA, INV_VMID) scans all 256 rows and drops
       every VS+G entry of its VMID and every G entry that overlaps its span.
       A scan still fits the 300-cycle figure.
     - dv/unit/page_tlb (scan match rules for G-stage commands),
       dv/unit/shootdown (G-stage commands always scan), top-level
       ``gpa_combined``, and ``range_vsg`` for combined range entries
       (HFENCE.GVMA and INV_GPA drop every one of the VMID, G-only range
       entries go by overlap, a moved G range gives its new frames).
   * - DR-2
     - A guest 2 MiB page backed by 4 KiB host pages is cached as 4 KiB
       combined pieces in many rows. The guest write-protects it and fences
       the superpage base address. The probe found one piece, and the others
       stayed writable.
     - data corruption
     - Combined entries record their VS leaf size and match on the whole
       leaf. A sticky flag marks that split pieces may exist, and while it is
       set VS address commands scan. A scan that finds none clears the flag.
     - Fill side: dv/unit/page_walker (VS+G fills smaller than the VS
       leaf, with the leaf size), dv/unit/page_tlb (leaf-size match, split
       flag), top-level ``nested_pages`` (VS 2 MiB over G 4 KiB pieces).
       Command side: dv/unit/shootdown (scan while split pieces may exist);
       top-level ``vs_split_fence``.
   * - DR-3
     - Page P is copy-on-write (R=1, W=0). A load miss starts a walk and a
       store miss to P joins it. Both were given the walk's result, so the
       store got write access. A fetch joining a load, or requests with
       different SUM, fail the same way.
     - data corruption
     - The walk returns the leaf with both stages' permissions, and every
       attached slot runs its own permission check.
     - dv/unit/page_walker, dv/unit/lookup (per-slot check at the front end),
       top-level ``directed`` (a load and a store to a read-only page on one
       walk).
   * - DR-4
     - A lookup matches range entry i in stage 1. In the same cycle the range
       walker refills entry i as the PLRU victim, and stage 2 selects the new
       offset, giving an address from the wrong range. The 1 GiB array has
       the same hazard.
     - data corruption
     - Compare and select of the flop arrays happen in the same cycle
       (stage 1), and only the offset add is left for stage 2.
     - Pipeline model (``make model``), dv/unit/range_tlb (a fill of the entry
       that a lookup matched in the same cycle), top-level ``range_split`` and
       ``range_random`` (fills and searches under random traffic and
       commands, every range hit checked against the model).
   * - DR-5
     - Walk W's leaf PTE returns in cycle t while the step datapath serves
       another walk. A covering INV_RANGE marks W in cycle t. Only data of
       reads still outstanding was dropped, so W answered at t+2 with the old
       PTE after the L1 invalidate had been acknowledged.
     - data corruption
     - The restart mark is checked when the walk answers, and a mark and an
       answer in the same cycle resolve in favor of the mark.
     - dv/unit/page_walker (mark and answer in the same cycle), pipeline model
       (``make model``), formal proofs ``walker`` and ``fill_race`` (``make
       formal``), top-level ``replay_mark_vs_answer`` (the model's case
       replayed, with the mark and the answer in the same cycle) and
       ``walk_race`` (commands issued during walks' last reads, many
       repetitions).
   * - DR-6
     - A walk for page Y inside a 2 MiB page holds the old leaf. A fence
       names page X of the same superpage and covers only walks at X, so the
       walk for Y answers with the stale superpage after the command
       completed.
     - data corruption
     - S and VS commands cover walks whose page lies in the span widened to
       leaf boundaries. The plan widened to 1 GiB, and SR-3 raised this to
       512 GiB.
     - dv/unit/page_walker (the widening check of SR-3), top-level
       ``fence_in_large_leaf``.
   * - DR-7
     - On 16 nodes, odd nodes run long scans while even nodes inject until
       the odd receive buffers are full. Every node then refuses upstream
       while holding a finished command it cannot forward, and nothing moves.
     - hang
     - A node refuses upstream only when its receive buffer is full. A queue
       command starts only when the engine is free and the buffer holds at
       most one command, and then goes ahead of ring commands, so each
       injection leaves a free place on the ring.
     - Ring model run ``ring_traffic`` (``make model``): no deadlock and never
       more than three commands per node. Its bounded-injection check fails
       (see MF-2). ring16 ``ring_saturate`` on the 16-node ring testbench.
   * - DR-8
     - Node X sends two of the three flits of command K and is reset. Its
       next header was taken as K's last page, and every later command
       through the next node was read one flit out of place. SUBMIT_SEQ also
       restarted at 0, so an old command of X still on the ring could retire
       a new one early.
     - data corruption, hang
     - A start bit marks the header, and a receiver drops a partial command
       when a start flit arrives. After reset a node sends a purge marker,
       starts none of its own commands until the marker returns, and drops
       returning commands with its own ID until then.
     - Ring model run ``ring_reset`` (``make model``): framing after a reset,
       no stale return taken for a new command. It found MF-1. ring16
       ``ring_reset`` (reset in mid-command and in mid-flit), dv/unit/ring.
   * - DR-9
     - A nested walk is restarted by an INV_GPA during its last read, and the
       same command flushes the walk caches, so the retry needs 24 more
       reads, 48 against a bound of 24. Page migration, a stream of G-stage
       commands for one VMID, restarts such walks again and again.
     - hang, invariant
     - The bound is stated per attempt (24 reads nested, 4 single-stage),
       with one more attempt for each covering command applied during the
       walk, and the walk checker counts attempts. Sustained covering
       commands therefore postpone walks. Exact per-walk GPA tracking was
       rejected for its cost (about 2,400 cells).
     - The walker checker (rtl/checkers/cpt_page_walker_checker.sv) counts
       attempts and reads per attempt, in every test. dv/unit/page_walker (24
       reads per uncached nested attempt), top-level ``gpa_migration`` (a
       stream of INV_GPA commands against nested walks).
   * - DR-10
     - With a 2 MiB hint per set, touching 256 consecutive 2 MiB pages sets
       every hint. Every lookup then blocks the next cycle's accept, and range
       and 4 KiB hits run at one per two cycles.
     - missed target
     - Way 3 is indexed by the 2 MiB row and holds 4 KiB or 2 MiB pages with
       full tags, and ways 0 to 2 hold 4 KiB pages. All four macros are read
       in the same cycle, so every hit takes three cycles at one lookup per
       cycle. This replaces the required 4 KiB-then-2 MiB probe, which cannot
       sustain one 2 MiB lookup per cycle on single-port macros, and makes
       2 MiB pages direct-mapped (256 of them).
     - dv/unit/page_tlb (way organization), ``targets`` (latency and rate).
   * - DR-11
     - Recounting the flops gives about 15,600, about 13,000 of them in
       enabled banks. The stock ASAP7 flow infers no clock gates and ASAP7
       has no enable flop, so each enabled bit costs a mux-class cell, about
       47,000 cells against 38,000.
     - missed target
     - ``cpt_clock_gate`` on every wide enabled bank, with the clock-gate
       cells allowed in the layout configuration, and a context table so the
       flop arrays hold a 3-bit index instead of ASID and VMID. The estimate
       is now about 33,000.
     - ``make synth`` (cell count in the README).
   * - DR-12
     - Stage 2 as planned was a 32-way select (about 0.55 ns), a 44-bit add
       (about 1.2 ns) and setup, about 1.95 ns against a 1.739 ns period.
     - missed target
     - The select moves into stage 1 with the compare (about 1.5 ns), and
       the add stays alone in stage 2 (about 1.45 ns). This is also the fix
       for DR-4.
     - ``make targets`` (latency and rate, of range hits in
       ``range_targets``), top-level ``range_split`` (range hits). ``make
       synth`` (the range TLB's stage-1 path, doc/known_issues.rst).
   * - DR-13
     - A ring command reaching a node whose engine is busy with a local scan
       waits about 270 cycles. Three such nodes push a 16-node shootdown from
       about 4,370 to about 5,180 cycles.
     - missed target
     - INV_ALL clears the valid flops in one cycle. The per-node figure is
       counted from the start of the command in the engine, the 16-node
       figure is measured on an otherwise idle ring, and the wait behind
       another command is reported as a separate figure. An engine that joins
       scans, with one match unit per resident command, was rejected for its
       cost (about 2,400 cells).
     - ``make targets-shootdown`` (per-node figure from the engine's start),
       ``make targets-ring`` (16-node figure on an idle ring, and the figure
       with local commands at three other nodes).
   * - SR-1
     - The kernel switches satp while misses are outstanding. Walks already
       running answer with the old satp and waiting ones with the new, and a
       fill or range search finishing after the switch can file an entry
       under the wrong ASID.
     - data corruption
     - One context snapshot serves lookups, walks, restarts and range
       searches. When the context inputs change, the front end stops
       accepting and loads the new snapshot only when no request, fill or
       range search still uses the old one.
     - dv/unit/lookup (context snapshot), top-level ``context_switch``. The
       range walker reads the same snapshot, and the front end waits for it to
       be idle before loading a new one (range walker checker). Top-level
       ``range_random`` switches among three guest contexts while range
       searches run.
   * - SR-2
     - The L1 holds a 4 KiB piece of a guest 2 MiB page, taken from a split
       combined entry. The guest fences another address in that page. This
       block drops all pieces, but the L1 invalidate names only the fenced
       page, so the L1 keeps its piece.
     - data corruption
     - For S and VS commands that name addresses, the L1 invalidate carries
       the span widened to 512 GiB boundaries.
     - dv/unit/shootdown (widening), top-level ``l1_inv_span``.
   * - SR-3
     - A 512 GiB leaf, with walk coverage widened only to 1 GiB boundaries.
       A fence at an address in the leaf but outside the walk's 1 GiB region
       misses the walk, and a 1 GiB piece of the leaf in the 1 GiB array
       survives the fence.
     - data corruption
     - Walk coverage is widened to 512 GiB boundaries. Every cached entry,
       the 1 GiB array included, records its leaf size and matches a command
       on the span of the whole leaf.
     - dv/unit/page_walker (512 GiB widening of walk coverage),
       dv/unit/page_tlb (match on the leaf span), top-level
       ``fence_in_large_leaf``.
   * - SR-4
     - The core is reset while a PTE read is outstanding on ID 1, and the L2
       is not. After reset a new walk gets ID 1 and takes the old beat, which
       the L2 still delivers, as its own PTE.
     - data corruption
     - The per-ID owed-data state sits in flops reset only by the AXI link
       reset (``axi_rst_n``, asserted with the L2). After ``rst_n`` the owed
       beats are drained up to RLAST before the ID is used again.
     - dv/unit/page_walker (core reset with reads outstanding),
       ``reset_mid_traffic``.
   * - SR-5
     - An initiator sends commands 7 and 8. Command 7 is lost at a node that
       is reset, 8 returns, and COMPLETE_SEQ moves to 8, so software takes 7
       as done everywhere.
     - data corruption
     - A return that skips an older outstanding command first retires the
       older one as failed. COMPLETE_SEQ stays below a failed command until
       software acknowledges the failure.
     - Ring model run ``ring_reset`` (``make model``): a lost command always
       ends as failed. dv/unit/ring (a return that skips a lost older command),
       ring16 ``ring_reset``.
   * - SR-6
     - A downstream node is held in reset. A finished ring command that
       cannot be forwarded stays in the engine, so the local core's fences
       never complete.
     - hang
     - Finished commands move to a separate forwarding register. Ring and
       queue commands start only when it is free, and fences use the engine
       whenever the engine is free.
     - Ring model run ``ring_hold`` (``make model``), dv/unit/ring (the
       replayed case model_ring_fence_held_downstream), ring16
       ``ring_reset_held``.
   * - MF-1
     - Found by the ring model. A node resets and sends a purge marker that
       is slow, times out and sends a second one, ends its purge on the
       first, starts command A and resets again. The second marker then ends
       the new purge, and A's return retires the new command B, which has
       the same sequence number, before the other nodes applied it.
     - data corruption
     - Markers carry their count since the reset, and only the last one
       sent ends the purge.
     - Ring model run ``ring_reset`` (``make model``), dv/unit/ring (the
       replayed case model_ring_stale_marker and ``three_resets``), ring16
       ``ring_reset``.
   * - MF-2
     - Found by the ring model. Under sustained traffic a node's receive
       buffer is full every time its engine frees up, so its local command
       never starts.
     - hang of one queued command
     - None that keeps the ring from filling. TIMEOUT counts from the push,
       so the command fails and software sees it. A fairness bit on the ring
       was not built.
     - Ring model run ``ring_traffic`` with ``CHECK_INJECT_WAIT`` (fails, as
       expected), case dv/tests/cases/model_ring_injection_starvation.txt.
       Listed in doc/known_issues.rst.
   * - RV-1
     - Second review. The interface gave the L1 invalidate span as the last
       page rounded up to a multiple of 2^27 pages, which leaves a one-page
       fence at page 0x8000000 one page wide, so an L1 keeps a 1 GiB piece of
       the 512 GiB leaf at page 0x8040000.
     - data corruption (specification)
     - The specification now sets the low 27 bits of the last page, as the
       RTL already did.
     - dv/unit/shootdown (widening), top-level ``l1_inv_span``.
   * - RV-2
     - Second review. A walk that starts after the bump could probe a walk
       cache entry that the command is about to flush.
     - data corruption
     - None needed in the RTL. The caches are flushed in the cycle after the
       bump and a probe in that cycle does not hit, and a walk probing in the
       bump cycle is active, so the bump marks it. The architecture now says
       so.
     - Walk-cache checker and dv/unit/walk_cache (no hit in a flush cycle),
       formal proof ``walker`` (no walk-cache fill from a stale walk). No test
       targets the exact start cycle.
   * - RV-3
     - Second review. With three quick resets of one node, marker numbers
       that restart at each reset can repeat, an old marker ends a later
       purge, and an old command's return retires a new one early.
     - data corruption
     - Markers are numbered from the last link reset, across core resets.
     - dv/unit/ring ``three_resets``, ring16 ``ring_reset``.
   * - RV-4
     - Second review. An address held on AR through a core reset is not yet
       owed, so its ID could be given to a new walk when it is taken.
     - data corruption
     - The ID of an address held on AR is never free.
     - dv/unit/page_walker (core reset with an address held on AR).
   * - RV-5
     - Second review. The documents disagreed on the value of COMPLETE_SEQ
       while a failure is pending.
     - specification
     - It stays at the failed number minus one, everywhere.
     - dv/unit/regs (failures and FAIL_ACK).
   * - RV-6
     - Second review. Several failed commands with one FAILED_SEQ.
     - specification
     - COMPLETE_SEQ stops below each in turn, one FAIL_ACK each.
     - dv/unit/regs, dv/unit/ring (two failures in turn).
   * - RV-7
     - Second review. With TIMEOUT at its reset value of 0, a lost purge
       marker is never sent again and the node never leaves its purge.
     - hang
     - Markers are sent again every 65,536 cycles while TIMEOUT is 0.
     - dv/unit/ring ``lost_marker``.
   * - RV-8
     - Second review. No start rule was given for a node's own marker.
     - specification
     - The same rule as a local command, now stated; the RTL already
       followed it.
     - Ring node checker ``a_marker_start_rule``.
   * - RV-9
     - Second review. The 300 and 5,000-cycle figures depend on how fast the
       L1 answers, which nothing bounds.
     - missed target
     - The specification states the assumption: each L1 accepts pending
       responses and acknowledges within 16 cycles.
     - ``make targets-shootdown``, ``make targets-ring``.
   * - WP-1
     - Walk-cache probe moved one cycle later, so that the compare starts
       from flops. Checked: a walk whose event is in the cycle before a bump
       compares in the bump cycle and hits an entry that the flush removes
       one cycle later; two probes in flight, one comparing and one applied;
       a fill overwriting the entry being hit. No fault found. The walk is
       marked in the bump cycle and restarts at its next event, and the pick
       register holds data that was valid at its compare.
     - none
     - None needed. A probe takes two cycles after its event instead of one,
       with the same reads.
     - Walker checker (``a_probe_state``, ``a_probe_to_apply``,
       ``a_probe_no_event``), ``make formal`` walker job, top-level
       ``walk_race``, ``make targets-nested``.
   * - TR-1
     - Timing review. A VS+G search for VMID 3 keeps G range R. An INV_GPA
       covering R completes, and a later search whose VS root GPA lies in R
       reads the root at R's old host address and fills a combined entry from
       memory the hypervisor has remapped. A VMID switch reuses R the same way.
     - data corruption
     - The kept G range is cleared at the start of every search, as the RTL
       already did (the plan's example wrongly carried it over), so it never
       serves another search. A checker assertion holds the rule.
     - Range walker checker ``a_g_range_cleared``, dv/unit/range_walker (a
       search keeps the G range of its root, the G table changes, and the
       second search for the same page must search the G table again),
       top-level ``range_vsg`` (the G range holding the VS range nodes moves
       under HFENCE.GVMA, and the old host copy gives other frames).
   * - TR-2
     - Timing review. COVER after a nested G search must find the new range
       covering the node, or the walker would start the same G search again.
     - hang
     - None needed, because the G search's hit test and the cover test are
       the same inclusive compare over 38 bits. A checker assertion holds it.
     - Range walker checker ``a_g_range_covers``, dv/unit/range_walker.
   * - TR-3
     - Timing review. The range TLB's shootdown compare now takes two cycles
       through the front end's key register (last page, then first page).
       Checked: a fill, a context eviction or a lookup between the two
       compares, a fill accepted in the bump cycle, and the top-of-space
       corner (a last page at or above 2^36). No fault found, because fills
       are refused in both cycles, an eviction only clears valid bits, the
       front end is held and drained, and a fill of the bump cycle is seen by
       both compares.
     - none
     - None needed. The range TLB finishes one cycle later, far inside the
       page TLB's probe or scan.
     - Range TLB checker (``a_apply_follows``, ``a_no_lookup_in_match``,
       ``a_one_command``), shootdown checker (``a_key_load``,
       ``a_key_load_held``), dv/unit/range_tlb (a span between two entries
       and one touching both), top-level ``shootdown_random``,
       ``make targets-shootdown``.
   * - PR-1
     - Permission review. A hit reports A and U from the lookup key's stage.
       A V=1 lookup whose key said VS+G but which hit a VS-only entry would
       report the G-stage A and U bits set where they must be zero.
     - data corruption
     - None needed, because a match requires the entry's stage to equal the
       key's. A checker assertion holds it.
     - Range TLB checker ``a_match_stage``, dv/unit/range_tlb (hit data
       against the model in every stage).
   * - FE-1
     - Front-end area plan. The context table takes a fill's context to be
       the current context of its V. If the snapshot could load while a fill
       waits in the walker's queue, that fill would be stored under the new
       context, and a later lookup in the new context would hit the old
       translation.
     - data corruption
     - None needed in the RTL: the walker counts as idle only with its fill
       queue empty, and the page TLB allocates in the cycle it accepts the
       fill. The load condition now says so in the documents, and the
       context-table checker asserts that every fill's ASID and VMID equal
       the current context of its V. No directed test forces a fill to wait
       in the queue across a context change.
     - Context-table checker ``a_alloc_current`` in ``dv/unit/lookup`` and
       every top-level test, ``context_switch``.
   * - FE-2
     - Context table with registered current masks and one comparator bank
       shared with the shootdown match. Checked: mask upkeep on allocation
       (a victim is never current), the V=0 compare without VMID, duplicate
       entries, a bump in the recompute cycle after a load, an allocation in
       the load cycle and in the recompute cycle. No fault found.
     - none
     - None needed. Synthesis then showed the bump selecting the compare
       operands to be too slow, so the front end now loads no snapshot while
       a shootdown holds it, and a bump can no longer meet the recompute.
     - Context-table checker (``a_current_valid``, ``a_current_index``,
       ``a_current_vm_mask``, ``a_host_vmid``, ``a_alloc_current``), lookup
       checker ``a_snapshot_quiet``, ``dv/unit/lookup`` (shootdown matches
       checked outside the recompute cycle), top-level ``context_switch``
       and ``fence_kinds``.
   * - PT-1
     - Valid bits are written a four-row group at a time from a copy read one
       cycle earlier. A fill's slot falls in the handshake cycle of INV_ALL,
       so the fill's stage-2 change (victim set) meets the CLEAR cycle. If
       the change wins, up to 16 bits set before the command are written back
       and later lookups hit entries INV_ALL covered.
     - data corruption
     - CLEAR wins: it zeroes every group and the copy, and drops the change
       and any write still pending. The valid-bit checker asserts that
       nothing is left after CLEAR.
     - dv/unit/page_tlb ``clear races`` (CLEAR in the fill's stage-2 cycle,
       CLEAR straight after a scan), checker ``a_clear_empties``.
   * - PT-2
     - The victim bit of a fill is set one cycle after its slot. A second
       fill slot in the next cycle would pick the same invalid way and
       overwrite the first fill.
     - lost fill
     - Fill slots are at least three cycles apart, and by then the first
       fill's bit is stored. The checker asserts the spacing and that no
       valid-bit change is in stage 2 during a slot.
     - Checker ``a_fill_slots_apart`` and ``a_no_change_in_fill_slot`` in
       dv/unit/page_tlb and every top-level test.
   * - RF-1
     - Fairness review. Node 0 is starving and nodes 1 to 15 hold back for
       it. Node 7, starving too, loses its queued command to TIMEOUT and sends
       a release marker, which cleared every hold mask it passed, bit 0
       included. Each node could then inject four more commands ahead of node
       0, again with every further timeout, so the injection bound failed.
     - missed target
     - A release marker clears only its sender's bit, and only a purge marker
       clears the whole mask. A timed-out command also frees its place among
       the four before its flits return, so the bound is stated for waits
       without timeouts and resets.
     - dv/unit/ring ``release_marker``, ring model ``ring_reset`` (timeouts
       and release markers).
   * - RF-2
     - Fairness review. The checker asserted the injection bound also across
       resets, where a purge marker rightly clears holds and more commands
       may pass.
     - minor
     - The checker's count restarts whenever a marker leaves the receive
       buffer, and the bound is stated between resets.
     - Ring node checker ``a_injection_bound`` in dv/unit/ring and the ring16
       reset tests.
   * - RF-3
     - Fairness review. The bound is in commands only, and a TIMEOUT near the
       5,000-cycle ring figure fails starving commands long before the rule
       can help.
     - minor
     - The interface specification gives a TIMEOUT guide for 16 nodes
       (about 348,000 cycles) and says why no bound in cycles is given.
     - ring16 ``ring_fair`` (figure with every node injecting).
   * - AS-1
     - Add-split review. The fill offset o1 + o2 now overwrites the final G
       offset from BOUNDS_HIGH on, while the G range stays marked valid. A
       later use of the kept range in the same search would translate a node
       with the sum instead of the G offset.
     - none (no such use exists, because the final G search is the last use)
     - The kept range's valid flag is also cleared in BOUNDS_HIGH. Checked
       with it: a bump in each new state, reset in mid-search, operands that
       must hold through a high half, the GVA bounds' sign and flag at the
       top of the space. No fault found.
     - dv/unit/range_walker (VS+G searches with fills, bumps and resets),
       range walker checker ``a_g_range_cleared``, top-level ``gpa_combined``,
       ``make synth`` (the walker's paths meet the clock in the flat run).
   * - WC-1
     - Area review of the per-level storage. The caches measured 3,286 and
       3,603 cells against 2,700 each. Narrow tags save about 400 flops and
       340 compare bits, but the payloads (16 x 44 and 16 x 49 flops and the
       hit multiplexer) stay, and the fill register adds about 190 flops, so
       the estimate did not close either budget.
     - missed target
     - In the kept run the stage-1 cache meets its budget and the G cache
       stays over. Payloads in a register-file macro were rejected for the
       extra probe cycle.
     - ``make synth SYNTH_KEEP="..."`` (doc/architecture.rst, cells by unit).
   * - WC-2
     - The plan counted 404 fewer compare bits. The level field was never
       compared, so the saving is 340 (124 stage-1, 216 G).
     - minor
     - Estimate corrected. No design change.
     - ``make synth`` figures above.
   * - WC-3
     - VS 4 KiB over G 4 KiB, four walks in lockstep. Each touches the hot G
       level-1 pointer P of the page-table region, then each fills a
       data-region level-1 pointer into the same four-entry group. Tree-PLRU
       picks P on the fourth fill, and every walk can pay one more read.
     - minor (reads per walk only, still within 8)
     - Measured with eight misses at once: 5.94 reads per walk against 5.09
       for the unified cache on the same test (3.04 against 3.02 with G
       2 MiB pages). Kept, because it stays within the target of 8.
       Protecting the hot entry or a larger level-1 group would need its own
       review.
     - Top-level ``nested_targets_concurrent`` (new), ``make
       targets-nested`` (2.99 and 4.96 one walk at a time).
   * - WC-4
     - Walk A registers a stage-1 level-1 fill in cycle t. Walk B, in the
       same 2 MiB region, compares in t+1 and misses it, falls back to level
       2 and reads the VS level-1 PTE and the G translation of the level-0
       table again: 2 to 5 reads, where the plan said one.
     - minor (reads per walk only)
     - Statement corrected. No bypass from the fill register to the compare.
     - Top-level ``nested_targets_concurrent`` counts such walks.
   * - WC-5
     - The plan's reset list named only the entry valid bits, the trees and
       the fill valids. From an unknown start, an unreset touch, hit or probe
       valid would corrupt a tree or a walk slot in the first cycle.
     - minor (plan text)
     - Every valid flop of the probe, result and touch pipeline is reset, as
       the RTL already did. The list in the plan now names them.
     - Walk cache testbench (resets in mid-traffic), top-level
       ``first_cycle_after_reset`` and ``random_init``.

Core reset at clock edges
-------------------------

The change that takes the TLB's core reset through its synchronizer on both
edges, so that no register that survives it and no handshake seen by a running
neighbour changes between clock edges, was reviewed in the same way, from its
plan and the interface text, and found RC-1 to RC-5. The first plan also
clocked the link reset's assertion. RC-1 and RC-2 showed that this lets the
L2, reset on the same input, take or drop reads that the owed record does not
see, so the link reset acts at once again on the AXI master, and only the
purge-marker count, which reaches the ring's flit data, takes it on an edge.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC-1
     - ``rst_n``, ``axi_rst_n`` and the L2's reset fall just before edge a
       with an AR of ID 2 waiting, and rise two edges later. With the link
       reset taken on the clock, ``axi_arvalid`` stays high while the L2 is
       in reset, and an L2 that leaves reset at edge a+2 can take the AR,
       whose owed bit the late link reset then clears. ID 2 is reused while
       the L2 still owes its beat, and a walk takes that beat as its PTE.
     - data corruption
     - ``axi_rst_n`` acts at once on the owed record, the AR register and
       the link-up flag, with the L2's own reset, and is released through
       its synchronizer. Only the marker count takes it on an edge.
     - ``reset_between_edges`` (its monitor requires ``axi_arvalid`` and
       ``axi_rready`` low as soon as ``axi_rst_n`` falls).
   * - RC-2
     - Both resets pulse low for less than a cycle while walks wait for read
       data. The block misses the pulse, the L2 drops the reads, and the
       owed bits stay set, so after four such pulses every miss hangs.
     - hang
     - The interface requires each input low at two consecutive rising
       edges, with the reason. The link state clears on any pulse.
     - ``reset_mid_traffic`` and ``shootdown_reset`` (resets of three to
       eight edges).
   * - RC-3
     - Power-up with ``rst_n`` low from time 0 and ``axi_rst_n`` asserted
       later. The AXI outputs stay unknown until the link reset is asserted,
       although the text named only ``rst_n``.
     - minor (text)
     - The power-up rule names both inputs.
     - ``random_init`` (random start state).
   * - RC-4
     - A pulse of ``axi_rst_n`` of less than two edges inside a longer core
       reset clears the link state but can be missed by the marker count's
       clocked synchronizer, which then does not restart.
     - minor (text)
     - Both inputs have the same minimum width.
     - No test, because the testbench never drives a pulse below the
       minimum.
   * - RC-5
     - The architecture text said that the core reset clears the state that
       reads the link flops at most two edges after ``axi_rst_n``. In the
       synchronizer's setup window it is three.
     - minor (text)
     - The text says three.
     - No test (text).

Persist-ordering controller
---------------------------

The controller's plan was reviewed in the same way before its RTL, by a
reviewer with no part in it who was given the requirements and the plan, and
that review found PR-1 to PR-5. The Murphi model of the controller's messages
then found PM-1 to PM-3, and the model of its issue pipeline found PM-4. These
IDs belong to this table and are unrelated to the TLB's PR-1 above. The tests
named here are top-level tests of ``dv/persist/tests.list``, run in both
simulators by ``make test``. ``persist_messages`` is the message model in its
four configurations (``persist_msg_order``, ``persist_msg_hold``,
``persist_msg_lost`` and ``persist_msg_drain``) and ``persist_pipeline`` the
pipeline model, both run by ``make model``. Neither model checks the rate of
PR-5.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - Write A of epoch 0 is issued, an ORDER barrier closes epoch 0 and the
       L2 goes on. Persistent writes of epochs 1 to 8 fill all 16 slots and
       wait. A returns SLVERR and hold begins. AWREADY stays low and eight
       barriers are open, so the interrupt handler's own write-backs and the
       L2's next barrier stall, and RESUME is never written.
     - hang
     - In hold nothing waits on software. Later-epoch persistent writes, held
       or new, are answered SLVERR in ID order without being forwarded.
       DURABLE barriers on the failed epoch or later answer ERROR at once, and
       barriers accepted in hold are answered at once without closing an
       epoch. A watchdog expiry on a persistent write enters the same hold.
     - ``hold_full`` (this case), ``errors``, ``second_error``, ``watchdog``,
       ``never_answers``, ``model_persist_lost_write_after_resume`` and
       ``model_persist_watchdog_behind_expired``, and ``persist_msg_hold``
       (deadlock freedom with failing and silent memory).
   * - PR-2
     - DURABLE B1 closes epoch 0, write X joins epoch 1, DURABLE B2 closes
       epoch 1 and B1 answers OK. X then fails. B2 checked the writes since the
       previous DURABLE answer, and X was accepted before it, so B2 said OK. A
       failure in an epoch closed by an ORDER barrier was reported by no
       DURABLE answer at all.
     - lost write reported durable
     - Status is kept in epochs. Each consumer (barrier port, drain) has a
       sticky error bit that takes in each epoch's error flag as D passes it,
       and that consumer's DURABLE answer reports and clears it.
     - ``durable_after_order_error`` (this case), ``errors`` and ``random``
       (every DURABLE status against the reference model), and
       ``persist_msg_order``.
   * - PR-3
     - Eight port barriers are open and the L2 keeps one waiting. Software
       writes DRAIN. Each freed queue entry went to the port barrier, which
       won ties, so the drain (before power-down, for example) never entered.
     - hang
     - The drain has a ninth queue entry of its own. At most ten epochs are
       live, still below the 16 epoch numbers.
     - ``drain_vs_barriers`` (this case), ``epoch_wrap`` and
       ``model_persist_hold_entry_alias``, and ``persist_msg_drain``.
   * - PR-4
     - The last B of epoch e arrives in cycle 0, is registered in 1, the count
       is zero in 1, D moves in 2, the pick in 3 and AWVALID in 5 by the
       plan's own pipeline, against the stated three cycles.
     - missed target
     - The B stage sees that the B empties epoch D and moves D on the same
       edge as the count. The figures are a DURABLE answer in n+3 and the next
       epoch's first write at AWVALID in n+4.
     - ``targets`` (``durable_answer`` and ``next_epoch_awvalid`` lines of
       ``make targets-persist``), and ``persist_pipeline`` (D moves on the
       edge after the draining B, the answer in n+3 and the next AWVALID in
       n+4, each failing one cycle earlier).
   * - PR-5
     - A single-beat write held its slot from AW to its upstream B, about
       7 + L cycles for a B latency L. Sixteen slots gave 16 / (7 + L) writes
       per cycle, 0.24 at L = 60, and line writes fell below one beat per
       cycle above L = 54.
     - missed target
     - Data slots are freed when the last beat leaves. 32 write trackers (ID,
       epoch, flags) hold issued writes until their B, line writes keep one
       beat per cycle while L + 3 is at most 128 cycles, and the specification
       gives the rate as a function of L. The error log keeps ID, epoch and
       response, not the address.
     - ``targets`` (``rate`` lines of ``make targets-persist`` at B latencies
       of 0 to 400 cycles).
   * - PM-1
     - Message model. A plain write W1 and a persistent write W2 are issued
       in epoch 0 and an ORDER barrier closes it. The interconnect never
       answers W2, the watchdog expires and hold begins, and software writes
       RESUME. W2 is still owed, so epoch 0 never drains and every later
       persistent write waits for ever, which the hold was meant to prevent.
     - hang
     - At expiry a persistent write is no longer owed, and its epoch's error
       flag is set. It keeps its tracker, and its late B goes upstream
       unchanged and changes no epoch count.
     - ``model_persist_lost_write_after_resume``, ``persist_msg_lost``.
   * - PM-2
     - Message model. Hold entry answers and frees every queue entry of
       epoch F or later. Software writes RESUME while epoch F still owes a
       write, and new barriers take the freed entries, so E runs on until it
       reaches D and the epoch numbers alias.
     - data corruption
     - Outside hold ``barrier_ready`` is also low while E - D is 8 or more
       with no drain open (9 with one), and a DRAIN accepted while E - D is
       above 8 completes at once with DRAIN_ERROR.
     - ``model_persist_hold_entry_alias``, ``errors``, ``persist_messages``.
   * - PM-3
     - Message model. A plain write W1 of ID 1 expires and the watchdog stays
       on it, the oldest outstanding write. A persistent write of ID 1 behind
       it is never timed, so its epoch never drains and its DURABLE barrier is
       never answered, a hang without a hold.
     - hang
     - The watchdog times the oldest outstanding write that has not expired
       and restarts its count when that write expires or gets its B.
     - ``model_persist_watchdog_behind_expired``, ``persist_msg_lost``.
   * - PM-4
     - Pipeline model. A lone persistent write of epoch 0, with D = E = 0,
       gets its B. The B stage sees the count of epoch D at one and moves D to
       1 while E is still 0. The next persistent write is stamped 0 and waits
       for D to wrap through all 16 numbers, and barriers in that time make E
       and D alias.
     - hang, data corruption
     - The B-stage move of D also needs D to differ from E. When a barrier
       closes E in the cycle of that B, D moves one cycle later by the
       count-zero rule.
     - ``model_persist_b_stage_current_epoch``, ``persist_pipeline``.

Persist-ordering controller trackers
------------------------------------

The plan to replace the egress's tracker queue by trackers that never move
(a next-tracker pointer per tracker, a head, tail and ready bit per ID, and an
age queue across IDs for the downstream B match and the watchdog) was reviewed
in the same way before its RTL, by a reviewer with no part in it who was given
the interface specification and the plan, and that review found PT-1 to PT-3.
The second plan, which keeps the queue, was reviewed in the same way and found
PT-4.
These IDs belong to this section and are unrelated to the page TLB's PT-1 and
PT-2 above. The linked trackers were then built with the PT-1 fix and passed
six of the controller's tests in the simulator (``random``, ``errors``,
``hold_full``, ``watchdog``, ``never_answers`` and ``errors_watchdog``), but ``make synth-persist PERSIST_KEEP=1`` gave the egress
5,771 cells against 3,951, so the queue was kept, without the epoch field of
each tracker, and PT-2 and PT-3 were fixed in it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PT-1
     - In hold, discarded writes P1 and P2 of ID 3 are taken one cycle apart.
       P1 is its ID's only tracker and leaves upstream in the cycle P2 is
       taken, so P2 becomes head and tail. The plan gave ready no value there.
       Cleared, P2 never leaves (hang). Left set, a forwarded write in P2's
       place would leave before its B.
     - hang
     - The linked plan set ready from the new tracker's done bit in that
       cycle. It does not arise in the queue that was kept, where a new
       tracker's first bit is set from the trackers present at its take and
       the first bit of the next tracker of a leaving ID is set one cycle
       later.
     - The linked RTL's checker asserted ready against a copy of each ID's
       list, and that assertion failed in ``hold_full`` on a copy of the RTL
       with the fix removed.
       In the queue, ``a_first`` and ``a_up_order`` of the trackers checker,
       in every test.
   * - PT-2
     - A persistent write's B comes back SLVERR in the very cycle its
       watchdog expires. The B was taken as the write's late B and reported
       as not persistent, so the log held TIMEOUT and WRITE_ERROR stayed
       clear, where the specification has the log take the B.
     - wrong log and interrupt
     - A failing B in its write's expiry cycle is reported as the persistent
       write's failure, and the expiry goes to the registers for TIMEOUT but
       not to the epoch unit, so the write's debt ends once.
     - ``a_expiry_reported`` of the trackers checker in every test, and
       ``c_expiry_with_b`` as a cover. No directed test hits the cycle.
   * - PT-3
     - A B of ID 5 arrives while ID 5's only write is taken but its AW still
       waits for ``mem_awready``. The B matched that write, ended its debt and
       let D move before the write was accepted downstream.
     - persist order broken by a faulty interconnect
     - Every take needs an empty AW register, so that write is the top
       tracker. The B match leaves the top tracker out while the AW register
       is full, and the B is unexpected.
     - ``a_b_match`` of the trackers checker and ``a_unexpected_b_flagged``
       of the top checker, in every test. No test sends a B before its AW
       handshake.
   * - PT-4
     - Persistent write P's B comes back SLVERR in the cycle n of its expiry,
       and a persistent write Q of P's epoch has its AW handshake in n+1. The
       specification puts hold in effect from n+1 after an expiry, so Q is
       discarded. With the PT-2 fix only the B stage reaches the epoch unit,
       hold starts in n+2, and Q is forwarded (a barrier in n+1 likewise
       closes an epoch).
     - port mismatch, no order broken (Q is of the failed epoch)
     - The specification now puts hold in effect from n+2 after an expiry,
       as after a failing B. The epoch unit takes a registered expiry, so hold
       starts in n+2 after every expiry, with or without a B in that cycle.
       Starting it in n+1 would put the expiry on the path of the discard
       mask, which is the controller's worst path.
     - Not covered exactly. The reference model accepts either outcome for
       writes within two cycles of hold entry.

Slot table record and pick
--------------------------

A plan to move the upper address bits of each write (AWADDR[55:8]) from the
slot table's record into the spare bits of the data buffer, to save cells,
was reviewed in the same way before its RTL, and that review found PS-1 to
PS-6. The plan was withdrawn, because the buffer's one read port cannot give
the address at the take while W beats stream, and the record stays in flops.
A second plan for the slot table, reviewed the same way, lets an older
eligible write replace a registered pick that the egress has not taken, which
fixes a top-level failure of the oldest-first rule (``issue_order_full_trackers``:
a write of ID 0 was issued ahead of an older write of ID 5 that became
eligible while every tracker was busy). That review found PS-7 and PS-8. Rows
whose fix is the withdrawal have no test, because that design was never
built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PS-1
     - Beat A waits on ``mem_w`` for ``mem_wready``. Write B is taken in a
       cycle in which the W side leaves the read port idle, and B's address
       read replaces the read data under A's beat, so B's data and strobes
       are written at A's address.
     - data corruption
     - Plan withdrawn. As built, the W side reads the port in every cycle
       before one with a beat on ``mem_w``, a stalled beat included, so an
       address read could only have used a cycle with no beat after it. The
       plan's text did not say so.
     - No test (not built). The top checker's buffer rules hold on the
       current design in every run of ``make test``.
   * - PS-2
     - A malformed write is taken, and so freed, in the cycle in which the
       last beat of a forwarded write frees its slot. The text said that at
       most one slot is freed per cycle.
     - minor (text)
     - The slot table takes the two frees on separate paths (the take and
       the last beat), as the RTL already does. The architecture text now
       says that two slots can be freed in one cycle.
     - ``burst_forms`` and ``random`` (malformed writes between line
       writes).
   * - PS-3
     - Line writes stream with B latency 125. The address of each write is
       read with its beat 0, two cycles after its take, so a tracker is held
       for L + 5 cycles and the rate falls to 0.985 beats per cycle.
     - missed target
     - Plan withdrawn. The AW register is loaded from the slot table at the
       take, so a tracker is held for L + 3 cycles.
     - ``targets`` (``rate`` lines of ``make targets-persist``).
   * - PS-4
     - Line writes with ``mem_awready`` one cycle after ``mem_awvalid``. The
       next take waits for each AW handshake, and each AW waits for its own
       beat 0, so the W side reads eight beats in nine cycles.
     - missed target
     - Plan withdrawn, as for PS-3.
     - No test (not built).
   * - PS-5
     - A line write of another ID streams its beats when the last B of
       epoch D arrives in cycle n. The held write of the next epoch is taken
       in n+3, but its address is read with its beat 0 after the other
       write's beats, and ``mem_awvalid`` rises in n+6.
     - missed target
     - Plan withdrawn. The plan asked to relax the n+4 figure to an idle W
       channel, and the specification keeps it.
     - ``targets`` (``next_epoch_awvalid``).
   * - PS-6
     - Four addresses wait at the start of a cycle in which no beat is
       stored, and ``l2_awready`` is low, although the proposed text said
       that no AW is then held back.
     - minor (text)
     - Plan withdrawn, so ``l2_awready`` stays low only while all 16 slots
       are taken.
     - No test (not built).
   * - PS-7
     - Writes X (ID 1), P (ID 5, malformed), O (ID 5) and Y (ID 0) are
       accepted in that order. X waits in the AW register for
       ``mem_awready`` while P is the pick, O waits on P and the candidate is
       Y. When the AW register empties, P is taken as a local answer and the
       pick loads Y, because O's wait bit only clears on that edge. In the
       next cycle Y is taken, although O is older and may be issued.
     - order violation
     - A slot whose same-ID wait names the registered pick counts as eligible
       for the candidate. It is younger than the pick, so it never replaces
       it, and it can only be loaded on the edge that takes the pick, which
       also clears its wait.
     - ``pick_behind_local`` (this case, four rounds, fails on the previous
       design), and the slot checker's ``a_issue_oldest`` in every run.
   * - PS-8
     - Every tracker is busy and the B that drains epoch D frees one in n+2,
       the cycle in which D has moved and a held write O of the next epoch
       is eligible. The registered pick is still a younger write Y, which the
       egress takes in that cycle. O then waits for the next free tracker and
       its ``mem_awvalid`` comes long after n+4.
     - order violation, missed target
     - The slot table withholds the registered pick from the egress in the
       first cycle with a new D, and in the first two cycles of hold, whose
       discard marks free older writes in the same way, but only when a
       write that the event frees is older than the pick. Each of these
       cycles has its own bit, formed in the cycle before from flops and
       registered, so the age search stays off the take path. The bit of
       the second cycle of hold is formed in the first, against the
       registered discard mask, because the pick of the second cycle is
       loaded at the end of the first. In n+1 O has no eligible slot older
       than it, in n+2 the pick is withheld and the search replaces Y with
       O, the egress takes O in n+3, and ``mem_awvalid`` rises in n+4. A lone
       write is never withheld, and the second cycle of hold is withheld
       even when RESUME ends hold after one cycle.
     - ``pick_after_drain`` (this case, two rounds, fails on the previous
       design), and in every run the slot checker's ``a_issue_oldest``, which
       now allows no older eligible slot at a take,
       ``a_issue_before_discard``, and ``a_withheld_for_older``, which allows
       a pick loaded from the search to be withheld only for an older slot.

Barrier answer order and withheld pick
--------------------------------------

Two later changes were reviewed in the same way from their plans, the
interface and the architecture, by a reviewer with no part in them. The first
sends barrier answers in the order in which they became ready, with an age
matrix over the eight port entries, and gives a barrier accepted in hold a
free port entry instead of the one-answer register. It found AO-1 and AO-2,
both in the text. The second withholds the slot table's registered pick for
an older write that a move of D or a hold entry frees (PS-8 above), and found
PD-1 to PD-5.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AO-1
     - Eight ORDER barriers in hold with ``barrier_resp_ready`` low, then
       RESUME and six more barriers. The plan keeps ``barrier_ready`` low
       while hold answers hold port entries, but the interface still said
       that a barrier in hold takes no entry and gave ``barrier_ready`` only
       for eight open barriers.
     - minor (text)
     - The interface gives ``barrier_ready`` exactly, in and out of hold,
       the entries that hold answers take (not counted in OPEN_BARRIERS,
       kept after RESUME) and the ready cycle of every answer.
     - ``hold_entries_full`` and the model's ``barrier_ready`` check in hold.
   * - AO-2
     - A DURABLE answer and an ORDER answer both ready in n+1, the
       DURABLE one first. The ORDER figure "answer valid in n+1" had no
       condition on other owed answers.
     - minor (text)
     - The ORDER and DURABLE figures name their conditions.
     - ``answer_order_ready_low`` and the model's order check.
   * - PD-1
     - A lone plain write whose last W beat meets a hold entry (a failing B
       or a watchdog expiry) or a move of D. The first plan withheld the pick
       on every such event, so the write reached ``mem_awvalid`` in n+4 or
       n+5 against n+3.
     - missed target
     - The pick is withheld only when a write that the event frees is older
       than it, from a bit formed in the cycle before and registered.
     - ``issue_at_hold_entry``, ``issue_at_expiry``, ``issue_at_drain``.
   * - PD-2
     - Every tracker is busy and RESUME takes effect in the first cycle of
       hold. The plan's second withheld cycle followed hold, so it was lost,
       and a younger pick took the freed tracker ahead of an older write that
       hold had just made a local answer.
     - order violation
     - The second withheld cycle follows the first from a register,
       whatever RESUME does.
     - ``resume_at_hold_entry`` (RESUME stepped over six cycles).
   * - PD-3
     - The pipeline model did not have the new stall, and the models
       document still called the pick and the tracker handshake its only
       stalls.
     - minor (model)
     - The pipeline model withholds the pick after a move of D and checks
       rule 4 at the take. Hold is not in that model, and the models
       document says so.
     - ``make model`` (``run-persist_pipeline``).
   * - PD-4
     - Two local answers are taken in a row at hold entry, so the pick is
       reloaded with a younger plain write after the decision for the second
       withheld cycle was made. The discard mark makes an older write a local
       answer in that cycle, and the younger write is taken.
     - order violation
     - The second withheld cycle has a bit of its own, formed from the
       registered discard mask.
     - ``hold_two_local_answers``.
   * - PD-5
     - A plain write has its last W beat as a second move of D makes an
       older persistent write issuable, in the cycle in which the plain write
       would be taken. Rule 4 sends the older write first, and the plain one
       cannot meet n+3.
     - minor (text)
     - The n+3 figure's condition leaves out an older write that becomes
       issuable by n+2, which goes first.
     - ``issue_at_drain`` (the figure in every other round).
