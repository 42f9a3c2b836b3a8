Known issues
============

Each line gives the issue and its reason. Tests named here still run in ``make test``, and ``dv/known_failures.list`` keeps them from failing CI.

Targets missed
--------------

- The cell target is missed. ``make synth`` (slow corner, RVT) gives 38,159 standard cells for the whole block against 38,000. The largest items are the range TLB (about 9,700, with 4,320 entry flops and 64 comparators), the two walk caches (about 7,300 together), and the lookup slots. Two measured savings are already in (the sampled context copy in the front end and the walk caches' duplicate-check comparators, about 5,000 cells together). The next candidates are one walk cache shared by both stages (about 2,500, with the reads-per-walk figure to be measured again) and the range TLB's offsets and permissions in a register file (about 2,400, at one more cycle per range hit).
- The clock is not met before layout. ``make synth`` reports 131 endpoints that miss 1,739 ps in its static report without buffering, by up to 43.0 ps, and its own layout estimate meets the clock with 7 ps to spare. There are 71 in the page walker: the walk caches' valid bits and entry clock-gate enables, reached from the read return through the walk select, the PTE checks and the fill strobe, and the stage-1 cache's result register, reached from the probe's walk select through the compare and pick. The other 60 are the ring node's command queue, written from the register block's base-plus-length add (37 ps short). Small RTL changes in any unit move these figures by tens of picoseconds either way, because synthesis trades area for the slack it sees across the block. The last routed layout of ``make pnr`` met the clock at both corners (README), because the router's repairs (resizing, rebuilt logic cones and clock skew) recovered the paths that synthesis reported short at that time.
- The front end's ``cpt_lookup`` measures 4,781 cells in ``make synth SYNTH_KEEP="..."`` with every unit kept, against the 4,200 it was given of the block's cell budget (``cpt_context_table`` measures 1,312 against 1,500). Measured by removing each part from a scratch copy, the largest remaining items are the two response read multiplexers (about 700 cells), the per-slot walk-answer writes with the register in front of them (about 900), the 332-bit snapshot with its change compare (about 440 for the compare) and the clearing of faulted fields at the ports (about 160). Each is needed by the interface or by the per-slot permission check, so no further saving was found without a change of behaviour.
- The register block's conversion of base and length to the last page, written straight into the ring node's queue, is the slowest path of the ring node and the register block: 37 ps short in the flat ``make synth``. Registering the sum in the APB setup phase would give it a cycle, for about 40 cells, and was not done. Both units are within their cell budgets in the kept run of doc/architecture.rst (956 and 2,804 cells).
- The walk caches miss their unit budget of 2,700 cells each in ``make synth`` with every unit kept (``SYNTH_KEEP``, the table in doc/architecture.rst): 3,286 for the stage-1 cache and 3,603 for the G-stage cache. Both still store every tag at the widest prefix their levels need (the stage-1 cache only drops the bits below level 1). Tags as wide as each level's prefix need entries set aside per level, which changes what the caches hold and how they replace, so it needs a design review and a new reads-per-walk measurement, and it was not done. The AXI master and fill queue (413 and 298) are 11 cells over their joint budget of 700 in the same run. In the flat run the walker's event path (read return, walk select, PTE checks and walk-cache fill strobe) misses the clock, as listed above.
- The range walker is over its unit cell budget: 2,302 cells against 2,100 with every unit kept (doc/architecture.rst), where the range TLB measures 9,438 against 9,600. With only the range units kept (``make synth SYNTH_KEEP="cpt_range_tlb cpt_range_walker cpt_shootdown"``) the range TLB measured 9,690 to 9,890 and the walker 2,170 to 2,450, over several runs whose RTL differed in other units only or in small ways, because synthesis trades area for the slack it sees. Most of the range TLB is its 4,400 flops, the 64 comparators (about 2,300 cells) and the 32-way select of offset and permissions (about 1,000). No further saving was found that keeps the 32 entries in flops with their comparators and the three-cycle hit. The range TLB's stage-1 path (key register, comparators, select) has little margin in the static report, from 8 ps short to 55 ps to spare between runs.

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
- The top-level testbench's L1-invalidate monitor credits an invalidate to the lowest-numbered open command whose widened L1 span matches. When two open commands widen to the same span (an INV_RANGE from the queue and a fence in the same 512 GiB region), a fence can be reported as completed before its own invalidate. ``shootdown_random`` seeds 1 and 2 failed this way at intermediate commits of the walker's timing changes (a488289 and ffa4f41) and pass on the current design, so the ambiguity is latent and the monitor is not yet fixed.
- The top-level check of range hits allows a hit from any descriptor of a leaf node that was read after the last completed command covering it was issued, not only from the descriptor that the search used, and it accepts a hit from a command still in flight. A range entry that wrongly survives a command is therefore caught only where no later search read its leaf before the lookup, which the directed tests ``range_top`` and ``range_vsg`` arrange.
- The top-level testbench allows up to 16 cycles of walker work per read when it bounds the time to a response. The specification gives no such figure, so the bound is the testbench's own allowance.
- The Verilator builds of the top-level and 16-node ring testbenches take about five to seven minutes each, which is most of the time of ``make test``.
