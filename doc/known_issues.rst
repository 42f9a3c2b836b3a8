Known issues
============

Each line gives the issue and its reason. Tests named here still run in ``make test``, and ``dv/known_failures.list`` keeps them from failing CI.

Targets missed
--------------

- The clock before layout is missed. ``make synth`` (slow corner, RVT, 37,371 cells) gives -34.4 ps on 55 endpoints, all on the range TLB's stage-1 path from a copy of the key page through the compares and the select tree. The figure moves with the synthesis seed, and six other seeds on the same RTL gave -15.6 to -98.4 ps, because synthesis sizes for its own layout estimate, which buffers large nets, while the report times them unbuffered (its estimate of the layout meets the clock by 3 ps). Naming the reset inputs to synthesis does not cause the miss, because the block misses by more without them (tools/README.rst). The walker's start pick and the 1 GiB array's path from the context table have been fixed. For the range TLB's path, four copies of the key page with a select tree were kept over two and eight copies, split compares and an encoded index, which missed by more. The routed layout of ``make pnr`` meets the clock at both corners (README).
- Six units are over their share of the cell budget in the kept run (``make synth SYNTH_KEEP="..."``, figures in doc/architecture.rst, cells by unit), though the flat block is under both the specification's 38,000 and the 37,600 held for margin. The lookup front end is the furthest over. Its largest items are the two response read multiplexers, the per-slot walk-answer writes with the register in front of them, the 332-bit snapshot compare and the four copies of the range TLB's stage-1 key page, each needed by the interface, by the per-slot permission check or by the range TLB's timing. In the range walker, summing the fill offset into the VS offset register would save a few cells, but that register would then drive the range TLB's 32-entry fill as well as the GPA add, which missed the clock, so it is not done. The G-stage walk cache is over while the stage-1 cache is not. Its payloads and hit multiplexer are most of what is left, and moving them into a register-file macro would cost a cycle per probe. The page walker is over because of the registered walk-cache fill (about 190 flops), the AXI master with the fill queue by a few cells, and the range TLB for the reasons in the next item.
- The range TLB is the largest unit. Most of it is its 4,400 flops, the 64 comparators and the 32-way select of offset and permissions. No further saving was found that keeps the 32 entries in flops with their comparators and the three-cycle hit. Its stage-1 path (key page copies, comparators, select tree) has the block's least margin before layout and moves between runs.

Features and checks not done
----------------------------

- Sign-off (``make pnr``) runs no DRC deck beyond the router's own rules and no LVS, because the PDK has neither for ASAP7. It writes the flow's antenna, slew, capacitance and fan-out reports but does not check them, and it runs the gate-level tests on the synthesized netlist with zero delays, not on the routed netlist with its delays.
- The router's sign-off reading of timing (its sign-off aim, see tools/README.rst) is the only one run. No separate timing tool checks the routed layout.
- The ring's injection bound (261 ring commands on 16 nodes) is model-checked only on two and three nodes with a lower threshold. For 16 nodes it rests on the argument in doc/architecture.rst and on the ``ring_fair`` test, which checks it on every command of one seed. No bound in cycles is given, because a node's time per command depends on how long its downstream neighbour refuses flits.

Weaknesses found by review and tests
-------------------------------------

- The cross-check on Spike (``make xcheck``) cannot test access faults on page-table reads, because the simulator has no bus-error region. Its one access-fault case (Bare, address bits 63:56 set) is weak, because Spike faults on any address without memory behind it.
- Synthesis lint warns on every clock-gated register bank whose enable comes from a flop clocked on the same edge. This is correct with real clock gates and in RTL simulation, but a zero-delay gate-level simulation could race. The testbenches drive the block's inputs from a falling edge for the same reason.
- A range fill does not remove an older entry that overlaps it, and the lowest index wins a multiple hit. This is harmless because the range walker only fills what the range table says, and the table must agree with the page tables.
- When a 2 MiB entry is filled into way 3, 4 KiB entries of the same region in ways 0 to 2 are not removed. Both translate the same memory, so a hit on either is correct, but the space is wasted until replacement. Walk-cache fills likewise do not look for an older copy of the same step.
- Purge-marker numbers wrap at 16 bits, which could repeat a number only after 65,536 markers while an older one is still on the ring. No test covers it. The resend interval of 65,536 cycles (TIMEOUT 0) assumes a marker's round trip is shorter, about 29,000 cycles at worst by estimate.
- No directed test holds a 1 GiB fill in the walker's fill queue across a context change (review finding FE-1). The context table relies on such a fill never meeting a new snapshot, and its checker asserts this in every test, but only the random context switches reach the case.
- The top-level L1-invalidate monitor pairs an invalidate that matches both the open fence and an open queue command by the next event at the ports: ``fence_done`` settles it for the fence, the next invalidate or the queue command's forwarding on the ring for the queue command. The test ``l1_inv_pairing`` reaches the first outcome eight times, but no test reaches the second, because holding an L1 response long enough for a fence to be accepted during a queue command's drain breaks the 16-cycle acceptance that the 300-cycle figure assumes. Until the pairing is settled (up to 10 cycles in ``l1_inv_pairing``) the command's old translations are not retired, so a response accepted in that window with an old translation is not flagged. The monitor also relies on a fence's ``fence_done`` coming before the engine raises its next invalidate, which the specification states as an order but not as a cycle figure, and it still matches a queue command to the oldest matching open one, not strictly the oldest.
- The top-level check of range hits allows a hit from any descriptor of a leaf node that was read after the last completed command covering it was issued, not only from the descriptor that the search used, and it accepts a hit from a command still in flight. A range entry that wrongly survives a command is therefore caught only where no later search read its leaf before the lookup, which the directed tests ``range_top`` and ``range_vsg`` arrange.
- The top-level testbench allows up to 16 cycles of walker work per read when it bounds the time to a response. The specification gives no such figure, so the bound is the testbench's own allowance.
- The Verilator builds of the top-level and 16-node ring testbenches take about five to seven minutes each on an idle machine, which is most of the time of ``make test``. On a machine loaded by other work the top-level build once passed 1,800 s and every top-level Verilator run was reported as failed without running, so the build limit is now 3,600 s (``BUILD_LIMIT`` in the Makefile).
- With eight misses at once and G 4 KiB pages, the walk caches give 5.94 reads per nested walk against 4.96 for one walk at a time (``nested_targets_concurrent``, review finding WC-3), because four walks in step can push the hot G level-1 pointer out of its four-entry group. A fill that becomes visible one cycle late can cost a walk in the same 2 MiB region 2 to 5 reads (WC-4). Both stay within the target of 8.
- The walk-cache unit testbench's model follows the G-stage layout only. The stage-1 layout is checked by its bound checker and the hit-level counts.
- The context table now allocates a missing current context one cycle after a snapshot's recompute, from registered masks, to keep the recompute off the 1 GiB array's path. A request accepted in the recompute cycle cannot hit an entry of its own context, and no fill can be written in that cycle, which ``a_recompute_no_fill`` asserts in every test. The lookup unit testbench no longer drives a fill in that cycle, because the top level cannot. This change, and the range TLB's four copies of the stage-1 key page with its select tree (compare and select still in stage 1, as DR-4 requires), were not given design reviews of their own, and the review finding FE-2 still lists an allocation in the recompute cycle among the cases it checked, which can no longer happen.

Persist-ordering controller
---------------------------

- The cell budget is met with little margin. ``make synth-persist`` gives 11,911 standard cells without the three register-file macros against 12,000, with a worst setup slack of +40.6 ps and no failing endpoint. The figure moves by about a hundred cells with changes that leave the logic alone, so a small change can cross the budget. Trackers linked by a next pointer per tracker and per-ID heads were built and took more cells than the queue, which was kept without its epoch field (doc/design_review.rst, trackers section). The slot table's record stays in flops, because reading part of it from the data buffer's spare bits missed three timing figures (PS-3 to PS-5).
- The kept run (``make synth-persist PERSIST_KEEP=1``, 12,625 cells) misses the clock on one endpoint by 40.2 ps, from the ``mem_b`` port into the trackers' B stage, which the flat run meets. Keeping the units apart gives up optimization across them, and the figure moves by tens of picoseconds with changes in other units. The routed layout of ``make pnr-persist`` meets the clock at both corners, with 116.2 ps of setup slack at WC (README).
- An interconnect that stops answering one ID stops the block once that ID holds all 32 trackers, in hold too, because AXI has no way to take a write back. The watchdog reports it and enters hold, and the specification states the limit.
- The rule that a second failure in hold lowers F cannot occur, because F equals D at hold entry and every failure is of epoch D, so no test reaches it. The trackers report epoch D as the epoch of every write that owes its B, so the epoch checker's ``a_out_at_drained`` holds by construction. The real check is the egress checker's ``a_issue_at_drained`` (every persistent write is taken in epoch D) with the epoch checker's own count of owed writes, in simulation only.
- The persist-order proof (``make formal``, job ``persist_order``) runs at four slots, two port entries and 4-bit counts from one reset. It covers persist order and the drained pointer, not per-ID order, data, tags or the register block. Per-ID order rests on the checkers' ``a_issue_id_order`` and ``a_id_wait_older`` in simulation.
- The Murphi models are small (two IDs, two or three slots and trackers, one port entry and the drain's). The message model has no cycle timing, registers or reset, and the pipeline model leaves out hold, errors, the watchdog, local answers, ORDER barriers, DRAIN and multi-beat bursts (doc/models.rst). Neither checks the rate of PR-5, which only the ``targets`` test measures. The converse of the DURABLE status check is not made: an ERROR answered in hold leaves the sticky bits set, so a later DURABLE can report an error that its own epochs did not have.
- The reference model does not check hold entry and watchdog expiry to the exact cycle. It accepts either outcome for writes within two cycles of hold entry and skips register and interrupt compares in the eight cycles before an expiry. STATUS, IRQ_STATUS, ERROR_LOG, the counters and ``irq`` are compared only after 32 quiet cycles, and the issue, answer and ready checks use loose bounds of 24 to 40 cycles, so small latency faults are caught only by the ``targets`` test, on an idle block.
- Random initial state reaches the controller only in Verilator. The simulator starts the same tests from X, because the test list's options reach both simulators.
- The power-fail snapshots check which writes are durable against the epochs, not the memory contents. Data and strobes are checked beat by beat as they are forwarded.
- Same-ID upstream B responses leave at most every other cycle, and back-to-back single-beat writes leave downstream at most one AW every two cycles, because the egress has one AW register. Line writes keep one beat per cycle.
- The ASAP7 branch of the data-buffer wrapper is simulated only in the gate-level tests of ``make pnr-persist`` (the ``random`` test, seed 1, and the reset from X), on the synthesized netlist with our own register-file model ``dv/gate/fakeregfile_64x64.sv``. The macro's read output in cycles without a read, and on a read of the word written on the same edge, is not given in its Liberty file. The model gives X for both, and the egress uses read data only in the cycle after a read.
- The top checker's ``a_buffer_read_written`` allows one repeat read of a beat position, for a W beat stalled by ``mem_wready``. ``a_mem_w_stable`` checks that the repeated data is the same.
- Mutant M43 (the reset value of the upstream B payload) survives and is waived, because ``l2_b`` is constrained only while ``l2_bvalid`` is high.
- A downstream B that arrives before its write's AW handshake (PT-3) is dropped as unexpected. Only the trackers checker's ``a_b_match`` and the top checker's ``a_unexpected_b_flagged`` cover it, because no test sends such a B.
- The reference model does not see which barrier answer waits in the response register, which holds no queue entry, so it checks ``barrier_ready`` and STATUS.OPEN_BARRIERS against a lower and an upper count of the port entries held, one apart while answers are owed.
- The reference model still starts hold in the first cycle after a watchdog expiry, where the specification now gives the second (as after a failing B). It accepts either outcome for writes near hold entry, but a barrier handshake in that one cycle would be judged against the wrong E. No run has reached that cycle.
- The reference model takes either value of an IRQ_STATUS bit or an ERROR_LOG entry when a W1C clear comes up to four cycles after the event, because the specification gives no latency from an event to its bit or entry.
- ``hold_two_local_answers`` judges the order of a local answer against a forwarded write by the local answer's upstream SLVERR, because the port shows no issue of a local answer. The specification gives no delay from that issue to the SLVERR, so the test allows the two in the same cycle, and on the current design they are, so one more cycle on the local answer's B path would fail the test with the issue order still right.
- The issue-order check of rule 4 (oldest eligible write first) is on only in ``b_order_all_ids``, ``issue_order_full_trackers``, ``local_answers`` and ``pick_after_drain``, where the downstream never stalls, and it allows a write eight cycles of eligibility before it flags a younger issue. Only one case is judged to the cycle: when every tracker holds a forwarded write and the B of the oldest write of its ID frees one, the write that takes it must be the oldest that may be issued in the cycle it is free. That case is skipped while a local answer or another B is waiting for the upstream port, in hold, and where D reached the candidate's epoch by the count-zero rule less than 40 cycles before.
- The model checks ``barrier_ready`` in hold from the second cycle of hold on (the fourth after a watchdog expiry, whose cycle the model may place late), against the port entries taken by answers not yet in the response register. The first cycle of hold and the cycle of RESUME are not checked.
- The reference model judges the order of barrier answers only where the specification fixes the cycle in which an answer becomes ready. That is the case for ORDER answers, answers to barriers accepted in hold, hold-entry answers after a failing B and DURABLE answers whose epoch is emptied by a B of the epoch D. A DURABLE answer whose epoch D passes by the count-zero rule has only a first possible cycle, so it is never judged as the answer that waits. One answered at a hold entered by a watchdog expiry also has a last possible cycle, three cycles after the model's expiry, and is judged as waiting only against answers that become ready after that.
- No test sends an unexpected B in the same cycle as a failing B, because the downstream port carries one B per cycle, and the memory model never sends one for an ID that has a forwarded write still in the block, apart from the directed case of a write held by its epoch.
