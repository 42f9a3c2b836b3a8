Known issues
============

Each line gives the issue and its reason. Tests named here still run in ``make test``, and ``dv/known_failures.list`` keeps them from failing CI.

Features not built yet
----------------------

- The range TLB exists as a unit (``cpt_range_tlb``, tested by ``dv/unit/range_tlb``) but is not wired into the top level, because the range walker that fills it is not built. Range hits never occur.
- The range walker, the shootdown engine, the ring node and the registers are not built. Until they are, ``fence_ready`` stays low, so a core that issues a fence waits forever, ``l1_inv_valid``, ``ring_in_ready``, ``ring_out_valid`` and ``irq`` stay low, and every APB access answers PSLVERR.
- The model counterexample cases in ``dv/tests/cases/`` (``model_ring_*`` and ``model_pipe_*``) do not run in any testbench yet, because the shootdown engine and the ring node they drive are not in the top level.
- A local command's wait to inject has no bound under sustained traffic from other nodes (the ring model's ``CHECK_INJECT_WAIT`` check fails by design). TIMEOUT then retires it as failed. A fairness mechanism on the ring was not built.
- ``make coverage``, ``make formal`` and ``make pnr`` do not exist yet.

Targets at risk
---------------

- The 38,000-cell target is missed. ``make synth`` (slow corner, RVT) gives 29,177 cells for the top as it stands at commit 22d3969, which does not yet contain the range TLB (``make synth SYNTH_TOP=cpt_range_tlb``: 10,332 cells) or the range walker, shootdown engine, ring node and registers (about 6,000 more by the plan's estimate). That is about 45,500 for the whole block. The largest items are the 1,024 page-TLB valid flops, each with its own enable, the range TLB's 4,320 entry flops and 64 comparators, the second comparator set of each walk cache, and the two 345-bit context copies in the front end. Three measured changes would bring it to about 37,500: removing the sampled context copy in the front end (in progress), dropping the walk caches' duplicate-check comparators, and keeping the page-TLB valid bits in the spare bits of the SRAM rows with a generation tag. The last one changes the architecture (scans then write the SRAM, which costs shootdown cycles) and needs a design review first.
- ``make synth`` reports 121 endpoints in the page walker's walk-cache lookup that miss 1,739 ps by up to 184 ps in its static report without buffering, while its own estimate with buffering calls the clock met with 15 ps to spare. The range TLB alone misses by up to 211 ps the same way, on the shootdown compare-select path. No layout has been run, so these paths are open until ``make pnr`` exists.
- The walk answer runs combinationally from the AXI beat register through the PTE checks into the front end's permission check and response storage. No timing run covers it yet.

Weaknesses found by review and tests
-------------------------------------

- The cross-check on Spike (``make xcheck``) cannot test access faults on page-table reads, because the simulator has no bus-error region. Its one access-fault case (Bare, address bits 63:56 set) is weak, because Spike faults on any address without memory behind it.

- Synthesis lint warns on every clock-gated register bank whose enable comes from a flop clocked on the same edge. This is correct with real clock gates and in RTL simulation, but a zero-delay gate-level simulation could race. No gate-level simulation has been run.
- The range TLB raises its fill ready during reset, and a fill does not remove an older entry that overlaps it (the lowest index wins a multiple hit). Both are harmless with the range walker's reset and lookup rules, which are not built yet.
- When a 2 MiB entry is filled into way 3, 4 KiB entries of the same region in ways 0 to 2 are not removed. Both translate the same memory, so a hit on either is correct, but the space is wasted until replacement.
- The top-level testbench allows up to 16 cycles of walker work per read when it bounds the time to a response. The specification gives no such figure, so the bound is the testbench's own allowance.
