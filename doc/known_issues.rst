Known issues
============

Each line gives the issue and its reason. Tests named here still run in ``make test``, and ``dv/known_failures.list`` keeps them from failing CI.

Targets missed
--------------

- The clock is not met before layout, by 4.7 ps. ``make synth`` (slow corner, RVT, 37,031 cells) reports two endpoints that miss 1,739 ps in its static report without buffering: the page walker's start pick (``start_replay_q``, -4.7 ps), reached from the read return through the walk-state update, and one bit of the 1 GiB array's stage-2 hit register (-0.4 ps), reached from the context table's recompute flag. Three rounds of fixes are in (walk-cache fills and the stage-1 probe page registered, the last-page sum split over the APB phases, the lookup's slot classes decoded in flops and the ring receive buffer's head header in a register of its own). They took the figure from -43.0 ps on 131 endpoints to -4.7 ps on two, but each round moved other paths by tens of picoseconds, because synthesis trades area for the slack it sees across the block. Working out the walker's start pick for both outcomes of the event (restart or not) and choosing at the end would take the first path apart, and was not done. The routed layout of ``make pnr`` on the same design meets the clock at both corners, with 60.5 ps of setup slack at WC (README).
- Five units are over their share of the cell budget in the kept run of doc/architecture.rst (``make synth SYNTH_KEEP="..."``), though the flat block (37,031) is under both the specification's 38,000 and the 37,600 held for margin. The lookup front end measures 4,698 against 4,200: its largest items are the two response read multiplexers (about 700 cells), the per-slot walk-answer writes with the register in front of them (about 900) and the 332-bit snapshot compare (about 440), each needed by the interface or by the per-slot permission check. The range walker measures 2,294 against 2,100. Summing the fill offset into the VS offset register saved about 50 cells but missed the clock by 203 ps, because that register then drove the range TLB's 32-entry fill as well as the GPA add, so it was taken out again. The G-stage walk cache measures 2,822 against 2,700 (the stage-1 cache meets its share at 2,603): its payloads and hit multiplexer are most of what is left, and moving them into a register-file macro would cost a cycle per probe. The page walker measures 3,615 against 3,500, because of the registered walk-cache fill (about 190 flops), and the AXI master with the fill queue 714 against 700.
- The range TLB is the largest unit (9,419 cells kept). Most of it is its 4,400 flops, the 64 comparators (about 2,300 cells) and the 32-way select of offset and permissions (about 1,000). No further saving was found that keeps the 32 entries in flops with their comparators and the three-cycle hit. Its stage-1 path (key register, comparators, select) has little margin and moves between runs.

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
- With eight misses at once and G 4 KiB pages, the per-level walk caches give 5.94 reads per nested walk against 5.09 for the former unified cache (``nested_targets_concurrent``, review finding WC-3), because four walks in step can push the hot G level-1 pointer out of its four-entry group. A fill that becomes visible one cycle late can cost a walk in the same 2 MiB region 2 to 5 reads (WC-4). Both stay within the target of 8.
- The walk-cache unit testbench's model follows the G-stage layout only. The stage-1 layout is checked by its bound checker and the hit-level counts.
- ``cpt_lookup.sv`` has about 680 lines of logic, past the house limit of about 600, and was not split.
- Several RTL files differ from Verible's default format in a few lines (among them ``cpt_top.sv``, ``cpt_pkg.sv`` and, in the persist-ordering controller, the epoch unit, the slot table and their checkers).

Persist-ordering controller
---------------------------

- The cell budget is missed. ``make synth-persist`` gives 12,490 standard cells without the three register-file macros against 12,000, with the worst setup slack at +16.6 ps. The kept run (``make synth-persist PERSIST_KEEP=1``, 12,999 in all) gives the slot table 4,018, the egress 3,951, the epoch unit 1,837, the registers 1,804 and the ingress 1,352. Two rounds of cuts are in: the slot table's age order in one bit per pair of slots, its short record and a same-ID wait slot in place of the dependency matrix, and the egress's W output queue of beat addresses in place of 149-bit data. What is left is mostly the 16 records of 84 bits with their 16-way select, the 32-entry tracker queue with its four searches, and the register block's 540 flops. A tracker free list in place of the closing-up queue and a cheaper ingress window compare were not tried.
- The timing margin before layout is thin and moves between runs. The flat worst path (the epoch unit's discard mask from D and E) was -26.5 ps before it was split over E and E + 1 and is +16.6 ps now. A kept run once showed the slot table's pick into the egress 9.9 ps short, and another run of similar RTL +50.6 ps. The routed layout of ``make pnr-persist`` on the same design meets the clock at both corners, with 94.9 ps of setup slack at WC (README).
- ``make coverage`` does not run the controller's tests, so its RTL has no line or branch coverage figure.
- An interconnect that stops answering one ID stops the block once that ID holds all 32 trackers, in hold too, because AXI has no way to take a write back. The watchdog reports it and enters hold, and the specification states the limit.
- The rule that a second failure in hold lowers F cannot occur, because F equals D at hold entry and every failure is of epoch D, so no test reaches it. The epoch unit's assumption that every persistent failure is of epoch D is checked in simulation only (``a_out_at_drained``).
- The persist-order proof (``make formal``, job ``persist_order``) runs at four slots, two port entries and 4-bit counts from one reset. It covers persist order and the drained pointer, not per-ID order, data, tags or the register block. Per-ID order rests on the checkers' ``a_issue_id_order`` and ``a_id_wait_older`` in simulation.
- The Murphi models are small (two IDs, two or three slots and trackers, one port entry and the drain's). The message model has no cycle timing, registers or reset, and the pipeline model leaves out hold, errors, the watchdog, local answers, ORDER barriers, DRAIN and multi-beat bursts (doc/models.rst). Neither checks the rate of PR-5, which only the ``targets`` test measures. The converse of the DURABLE status check is not made: an ERROR answered in hold leaves the sticky bits set, so a later DURABLE can report an error that its own epochs did not have.
- The reference model does not check hold entry and watchdog expiry to the exact cycle. It accepts either outcome for writes within two cycles of hold entry and skips register and interrupt compares in the eight cycles before an expiry. STATUS, IRQ_STATUS, ERROR_LOG, the counters and ``irq`` are compared only after 32 quiet cycles, and the issue, answer and ready checks use loose bounds of 24 to 40 cycles, so small latency faults are caught only by the ``targets`` test, on an idle block.
- Random initial state reaches the controller only in Verilator. The simulator starts the same tests from X, because the test list's options reach both simulators.
- The power-fail snapshots check which writes are durable against the epochs, not the memory contents. Data and strobes are checked beat by beat as they are forwarded.
- Same-ID upstream B responses leave at most every other cycle, and back-to-back single-beat writes leave downstream at most one AW every two cycles, because the egress has one AW register. Line writes keep one beat per cycle.
- The ASAP7 branch of the data-buffer wrapper is simulated only in the gate-level tests of ``make pnr-persist`` (the ``random`` test, seed 1, and the reset from X), on the synthesized netlist with our own register-file model ``dv/gate/fakeregfile_64x64.sv``. The macro's read output in cycles without a read, and on a read of the word written on the same edge, is not given in its Liberty file. The model gives X for both, and the egress uses read data only in the cycle after a read.
- The top checker's ``a_buffer_read_written`` allows one repeat read of a beat position, for a W beat stalled by ``mem_wready``. ``a_mem_w_stable`` checks that the repeated data is the same.
- Mutant M43 (the reset value of the upstream B payload) survives and is waived, because ``l2_b`` is constrained only while ``l2_bvalid`` is high.
- The Verilator build of the controller's testbench fails to link its C model when BUILD is an absolute path outside the checkout.
