Copertino-TLB interface specification
=====================================

Copertino-TLB is a second-level translation unit that sits between one core's L1 ITLB and DTLB and the coherent L2. It answers L1 misses from a range TLB, a page TLB and a 1 GiB array, walks RISC-V Sv48 and Sv48x4 page tables and a range table through one AXI4 read master, and applies shootdowns that arrive from the core's fences, from its APB command queue and from a ring that joins the 16 instances on the chip. This document gives everything that is seen at the ports and registers. The RISC-V privileged specification (Supervisor-Level ISA, Sv48 and the virtual-address translation process; Hypervisor Extension, two-stage address translation and Sv48x4) governs every translation and fault that is not stated here.

All ports are synchronous to ``clk``. Widths and types come from ``cpt_pkg``.

Clock and reset
---------------

There is one clock. ``rst_n`` resets the block and ``axi_rst_n`` resets the AXI link state and the node's count of purge markers. Both are asynchronous and active low, and both are released through a two-flop synchronizer on ``clk``. The block also takes the assertion of ``rst_n`` through its synchronizer, so the core enters reset only at a rising edge of ``clk``, wherever in the cycle the input falls, and the clock must run while ``rst_n`` is asserted. ``axi_rst_n`` acts at once on the AXI link state (the record of owed read data and the address held on AR), together with the L2's own reset, so ``axi_arvalid`` and ``axi_rready`` fall as soon as it does.

``rst_n`` and ``axi_rst_n`` must each be low at two consecutive rising edges at least whenever they are asserted. The core can miss a shorter pulse of ``rst_n``, and if the L2 is reset with it (``axi_rst_n``), the L2 drops reads that the core's walks then wait for without end. A shorter pulse of ``axi_rst_n`` can leave the count of purge markers running. After power-up both inputs must have been low at two rising edges before they are released. Until ``rst_n`` has been, the outputs are unknown, except ``axi_arvalid`` and ``axi_rready``, which are low as soon as ``axi_rst_n`` is.

The table gives the cycles. Cycle n is the cycle that ends with a rising edge, and an output is high in cycle n when that edge samples it high.

.. list-table:: Reset timing
   :header-rows: 1
   :widths: 45 55

   * - Input
     - Outputs
   * - ``rst_n`` low at the edge that ends cycle a
     - every ``valid`` and ``ready`` output, ``pready`` and ``irq`` low from cycle a+2
   * - ``axi_rst_n`` falls
     - ``axi_arvalid`` and ``axi_rready`` low at once
   * - ``rst_n`` (and ``axi_rst_n``) high at the edge that ends cycle r
     - ``axi_rready``, ``pready``, ``fence_ready`` and ``ring_in_ready`` rise in cycle r+3, ``itlb_req_ready`` and ``dtlb_req_ready`` in r+4, after the first context snapshot is loaded

In cycles a and a+1 the block still runs and can complete transfers on any port (on the AXI port only while ``axi_rst_n`` is high), and whatever it accepts then is lost with the reset. An L1 or fence master that is reset with ``rst_n`` may drop a request that is not yet accepted as soon as ``rst_n`` falls. No port accepts a transfer while the logic behind it is in reset. An input that changes within the synchronizer's setup window of one of these edges can be taken one edge later, which moves the outputs one cycle later. The one exception to the quiet outputs is ``axi_arvalid`` during a reset of ``rst_n`` alone. An address that the block took by the edge that ends cycle a+1 stays valid until ``axi_arready``, as AXI requires, so ``axi_arvalid`` can also rise in a+2 itself. No later address is presented. The first request after reset is accepted normally and misses.

``axi_rst_n`` must be asserted together with the L2 side of the AXI link, and only while ``rst_n`` is asserted too, because a walk cannot survive the loss of its read data. It resets the record of which AXI IDs still owe read data, the address held on AR and, at the edge that ends cycle a+1 for ``axi_rst_n`` low at the edge that ends cycle a, the count of purge markers the node has sent, so a marker sent in cycles a and a+1 still takes the old count. A reset of ``rst_n`` alone (the core is reset while the L2 runs) loses every outstanding request, walk, fill, command and ring flit held in the block. Reads that were outstanding on AXI at that moment are still owed by the L2, so after reset the block accepts their beats and drops them, and it reuses an ID only after that ID's last owed beat (RLAST). A node in reset accepts no flits and sends none. Its neighbours' commands that it held are lost, and their initiators retire them as failed (see the ring section).

Ports
-----

.. list-table:: Clock, reset and straps
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 575 MHz clock
   * - ``rst_n``
     - in
     - 1
     - block reset, asynchronous, active low
   * - ``axi_rst_n``
     - in
     - 1
     - AXI link reset, asserted with the L2
   * - ``ctx``
     - in
     - 345
     - ``context_t``: satp, vsatp, hgatp and the three range-table roots
   * - ``node_id``
     - in
     - 4
     - this instance's position on the ring, static after reset

.. list-table:: L1 request and response ports (``itlb_*`` and ``dtlb_*`` alike)
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``*_req_valid``
     - in
     - 1
     - request valid
   * - ``*_req_ready``
     - out
     - 1
     - request accepted when high with valid
   * - ``*_req``
     - in
     - 62
     - ``l1_req_t``
   * - ``*_resp_valid``
     - out
     - 1
     - response valid, held with a stable payload until ready
   * - ``*_resp_ready``
     - in
     - 1
     - response accepted when high with valid
   * - ``*_resp``
     - out
     - 104
     - ``l1_resp_t``

.. list-table:: Fence sideband and L1 invalidate
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``fence_valid``
     - in
     - 1
     - fence request valid
   * - ``fence_ready``
     - out
     - 1
     - fence accepted when high with valid
   * - ``fence_req``
     - in
     - 84
     - ``fence_req_t``
   * - ``fence_done``
     - out
     - 1
     - one-cycle pulse when an accepted fence is complete
   * - ``l1_inv_valid``
     - out
     - 1
     - invalidate request to both L1 TLBs, held until both have acknowledged and low in the cycle after the second acknowledge, so the next high cycle is a new invalidate
   * - ``l1_inv``
     - out
     - 112
     - ``cmd_t``, stable while ``l1_inv_valid`` is high
   * - ``itlb_inv_ack``, ``dtlb_inv_ack``
     - in
     - 1 each
     - one-cycle pulse, exactly once per invalidate, from each L1

.. list-table:: AXI4 read master (AR and R only)
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``axi_arvalid``, ``axi_arready``
     - out, in
     - 1
     - address handshake
   * - ``axi_arid``
     - out
     - 2
     - one of four IDs, at most one read outstanding per ID
   * - ``axi_araddr``
     - out
     - 56
     - physical address, 8-byte aligned for a PTE, 64-byte aligned for a range node
   * - ``axi_arlen``
     - out
     - 8
     - 0 for a PTE, 7 for a range node
   * - ``axi_arsize``, ``axi_arburst``
     - out
     - 3, 2
     - always 3 (8 bytes) and INCR
   * - ``axi_arprot``, ``axi_arcache``
     - out
     - 3, 4
     - always 3'b001 (privileged data) and 4'b1111 (write-back, allocate)
   * - ``axi_rvalid``, ``axi_rready``
     - in, out
     - 1
     - data handshake; ``axi_rready`` is high whenever the block is out of reset
   * - ``axi_rid``, ``axi_rdata``, ``axi_rresp``, ``axi_rlast``
     - in
     - 2, 64, 2, 1
     - beats of different IDs may interleave; SLVERR and DECERR are errors

.. list-table:: APB4 slave, ring and interrupt
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 12, 32, 4, 3
     - address, write data, byte strobes (ignored, every write is a full word), protection (ignored)
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - read data, ready (one wait-free cycle), error
   * - ``ring_in_valid``, ``ring_in_ready``
     - in, out
     - 1
     - flit handshake from the upstream node
   * - ``ring_in_flit``, ``ring_in_start``
     - in
     - 64, 1
     - flit and start-of-command bit
   * - ``ring_out_valid``, ``ring_out_ready``
     - out, in
     - 1
     - flit handshake to the downstream node
   * - ``ring_out_flit``, ``ring_out_start``
     - out
     - 64, 1
     - flit and start-of-command bit
   * - ``irq``
     - out
     - 1
     - level, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero

Payload formats
---------------

Fields are listed from the most significant bit down.

.. list-table:: ``l1_req_t`` (62 bits)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 61:59
     - chosen by the L1, never reused on the same port while outstanding
   * - ``va_page``
     - 58:7
     - VA[63:12], or the guest physical address bits 63:12 when V=1 and vsatp is Bare
   * - ``access``
     - 6:5
     - 0 load, 1 store (and AMO), 2 fetch
   * - ``priv``
     - 4
     - effective privilege, 0 U, 1 S
   * - ``virt``
     - 3
     - V, the access is made with virtualization on
   * - ``sum``
     - 2
     - SUM in effect for stage 1 (vsstatus.SUM when V=1, else sstatus.SUM)
   * - ``mxr``
     - 1
     - sstatus.MXR, which applies to both stages
   * - ``vmxr``
     - 0
     - vsstatus.MXR, which applies to the VS stage when V=1

.. list-table:: ``l1_resp_t`` (104 bits)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 103:101
     - tag of the request
   * - ``result``
     - 100:99
     - 0 translation, 1 page fault, 2 guest-page fault, 3 access fault
   * - ``ppn``
     - 98:55
     - host PPN of the requested 4 KiB page
   * - ``size``
     - 54:53
     - page size the L1 may cache: 0 4 KiB, 1 2 MiB, 2 1 GiB
   * - ``perm_s1``
     - 52:46
     - stage-1 leaf bits D A G U X W R (PTE bits 7 to 1), zero without a stage 1
   * - ``perm_g``
     - 45:39
     - G-stage leaf bits D A G U X W R, zero without a G stage
   * - ``gpa_page``
     - 38:1
     - GPA[49:12] of the faulting guest physical access, for guest-page faults
   * - ``implicit_access``
     - 0
     - the guest-page fault happened on an implicit access to a VS page table

On a fault, ``ppn``, ``size``, ``perm_s1`` and ``perm_g`` are zero, and ``gpa_page`` and ``implicit_access`` are zero unless the result is a guest-page fault.

.. list-table:: ``context_t`` (345 bits)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``satp``
     - 344:281
     - MODE (4), ASID (16), PPN (44)
   * - ``vsatp``
     - 280:217
     - MODE (4), ASID (16), PPN (44)
   * - ``hgatp``
     - 216:153
     - MODE (4), two zero bits, VMID (14), PPN (44)
   * - ``range_root_s``
     - 152:102
     - enable (1) and address bits 55:6 of the S-stage range-table root node (host physical)
   * - ``range_root_vs``
     - 101:51
     - enable and bits 55:6 of the VS-stage root (guest physical)
   * - ``range_root_g``
     - 50:0
     - enable and bits 55:6 of the G-stage root (host physical)

A MODE of 9 selects Sv48 in satp and vsatp and Sv48x4 in hgatp. Every other MODE value is treated as Bare.

.. list-table:: ``fence_req_t`` (84 bits)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 83:82
     - 0 SFENCE.VMA executed with V=0, 1 HFENCE.VVMA (or SFENCE.VMA executed with V=1), 2 HFENCE.GVMA, 3 reserved (applied as INV_ALL)
   * - ``rs1``
     - 81:18
     - rs1 value (a VA, or for HFENCE.GVMA the guest physical address shifted right by 2)
   * - ``rs1_zero``
     - 17
     - rs1 is x0
   * - ``rs2``
     - 16:1
     - rs2 bits 15:0 (ASID, or VMID in bits 13:0)
   * - ``rs2_zero``
     - 0
     - rs2 is x0

.. list-table:: ``cmd_t`` (112 bits), a shootdown command
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 111:109
     - 1 INV_RANGE, 2 INV_ASID, 3 INV_GPA, 4 INV_VMID, 5 INV_ALL
   * - ``stage_vs``
     - 108
     - for INV_RANGE and INV_ASID, 0 S stage (V=0), 1 VS stage (V=1)
   * - ``asid_all``
     - 107
     - every ASID, global entries included
   * - ``vmid_all``
     - 106
     - every VMID
   * - ``asid``
     - 105:90
     - ASID
   * - ``vmid``
     - 89:76
     - VMID
   * - ``first_page``
     - 75:38
     - first page of the span (VA[47:12] zero-extended, or GPA[49:12])
   * - ``last_page``
     - 37:0
     - last page of the span, inclusive

Lookups
-------

The two ports are served round-robin when both are valid. A request is accepted only while one of eight slots, shared by both ports, is free, and while the front end is not held by a shootdown, a fill or a context change. ``ready`` can depend on the other port's ``valid``. A slot is freed when its response is accepted.

A request whose handshake is in cycle n gets its response valid in cycle n+3 when it hits in the range TLB, the 1 GiB array or the page TLB (4 KiB or 2 MiB), when its regime is Bare, and when it faults at lookup, provided that its port's response output is free. The front end accepts one request per cycle whatever mix of page sizes it sees. A response that cannot be sent at once waits in its slot, and its port accepts no new request until that response has been sent, so that a stream of hits can never starve it. Responses are tagged and leave in any order, one per cycle per port.

The regime of a request comes from V and the context snapshot (below).

.. list-table:: Translation regimes
   :header-rows: 1
   :widths: 10 22 22 46

   * - V
     - satp or vsatp
     - hgatp
     - Regime
   * - 0
     - satp Bare
     - any
     - Bare: PPN = VA[55:12], size 4 KiB, no permission bits. VA bits 63:56 set give an access fault.
   * - 0
     - satp Sv48
     - any
     - S (Sv48)
   * - 1
     - vsatp Bare
     - Bare
     - Bare, as above
   * - 1
     - vsatp Sv48
     - Bare
     - VS (Sv48, guest physical = host physical)
   * - 1
     - vsatp Bare
     - Sv48x4
     - G (Sv48x4 only)
   * - 1
     - vsatp Sv48
     - Sv48x4
     - VS+G (two-dimensional)

Two faults are found at lookup without a walk. In the S, VS and VS+G regimes, a VA whose bits 63:47 are not all equal gives a page fault. In the G regime, guest physical address bits 63:50 that are not zero give a guest-page fault with ``gpa_page`` = GPA[49:12] and ``implicit_access`` = 0.

Every hit and every walk answer is checked against the request's own access, privilege, SUM and MXR, in this order:

1. A fault found by the walk before the stage-1 leaf (an invalid or reserved PTE, a misaligned superpage, an AXI error, a G-stage fault on a VS page-table read).
2. The stage-1 leaf. A load needs R, or X with MXR (for V=1, sstatus.MXR or vsstatus.MXR). A store needs W and D. A fetch needs X. Every access needs A. A U-mode access needs U. An S-mode access to a U page faults when it is a fetch or when SUM is clear. A failure is a page fault.
3. A fault in the G-stage translation of the final guest physical address.
4. The G-stage leaf, where every access counts as U-mode. A load needs R, or X with sstatus.MXR. A store needs W and D. A fetch needs X. Every access needs A and U. A failure is a guest-page fault carrying the GPA page.

A and D are never written by the block (Svade). The RISC-V specification lets an implementation cache a leaf whose A or D bit is clear, so software that sets A or D must execute a fence for that page before the access can succeed. A hit whose G-stage check fails is sent to the walker, because the response must carry the GPA, which the TLBs do not store. Every other failed check on a hit is answered at once.

The page size in a response is the smaller of the two stages' leaf sizes, capped at 1 GiB. A range hit reports 4 KiB. A 512 GiB leaf reports 1 GiB.

Context snapshot
~~~~~~~~~~~~~~~~

Lookups, walks, restarts, fills and range searches all use one registered snapshot of ``ctx``. The snapshot holds only what the block reads: for satp and vsatp whether MODE is Sv48, the ASID and the PPN, for hgatp whether MODE is Sv48x4, the VMID and PPN bits 43:2, and the three range-table roots. Every other MODE value translates as Bare. The block samples ``ctx`` every cycle. When the sample differs from the snapshot in any of these, the block stops accepting requests, lets every accepted request, walk, fill and range search finish with the old snapshot, waits for a shootdown in progress to complete, and then loads the new one. A request accepted in cycle n is therefore translated with the context that was on ``ctx`` in cycle n-1. Changes of satp.ASID and of the modes take effect this way without a fence, as the RISC-V specification requires.

Page walks
----------

A miss is handed to one of four walk slots. A miss whose page and regime equal those of a running walk that has not answered joins it, so two requests for one page cost one walk and one fill, and each still gets its own permission check. When all four walk slots are busy, misses wait in their slots.

Sv48 walks follow the RISC-V specification with the root at satp.PPN (vsatp.PPN for VS). PTE address = table PPN x 4096 + VPN[i] x 8. A PTE is reserved, and the walk ends with a page fault, when V is clear, when W is set with R clear, when any of bits 63:54 is set (the N and PBMT extensions are not implemented), when a non-leaf PTE has any of D, A or U set, when a non-leaf PTE is found at level 0, and when a superpage leaf is misaligned. A leaf is legal at every level, including level 3 (512 GiB).

Sv48x4 walks follow the Hypervisor Extension. The G-stage root is 16 KiB at hgatp.PPN with an 11-bit index (GPA[49:39]). Every VS page-table address is translated through the G stage as an implicit read, which needs R, A and U at the G leaf. A G-stage fault there is a guest-page fault with ``implicit_access`` = 1 and the GPA of the VS PTE. A nested walk makes at most 24 reads per attempt and a single-stage walk at most 4. Walk caches only shorten this.

Every read is one AXI read of 8 bytes. An SLVERR or DECERR response to any read of a walk ends it with an access fault.

A walk that ends without a fault before its stage-1 leaf, and whose leaf has A set at both stages, is cached. 4 KiB and 2 MiB entries go to the page TLB and 1 GiB entries, and 1 GiB pieces of 512 GiB leaves, go to the 1 GiB array. A combined VS+G entry is cut at the smaller of the two leaf sizes and records its VS leaf size. Faulting walks are not cached. At most one fill waits, and a fill that finds it taken is dropped, which costs only a later miss.

Every walk carries the epoch that was current when it started, and its fill is written only if that epoch is still current. A shootdown that covers a running walk marks it to restart, and the mark is checked when the walk answers. A walk can take one more attempt for each covering command applied while it runs, so a stream of covering commands postpones its answer.

Shootdown commands
------------------

Commands come from the fence port, the APB command queue and the ring. The block applies one at a time.

.. list-table:: What a command invalidates
   :header-rows: 1
   :widths: 16 84

   * - Command
     - Entries invalidated
   * - INV_RANGE
     - stage S (``stage_vs`` = 0) or stage VS and VS+G entries of ``vmid`` (``stage_vs`` = 1) whose leaf span overlaps [first_page, last_page], of ``asid`` and not global, or of every ASID with ``asid_all``
   * - INV_ASID
     - INV_RANGE over the whole address space
   * - INV_GPA
     - stage G entries of ``vmid`` whose span overlaps the GPA span, and every VS+G entry of ``vmid`` (every VMID with ``vmid_all``)
   * - INV_VMID
     - every VS, G and VS+G entry of ``vmid`` (every VMID with ``vmid_all``)
   * - INV_ALL
     - everything, walk caches included

An entry's span is its page rounded down to its leaf size, so a 4 KiB piece of a 2 MiB guest page, or a 1 GiB piece of a 512 GiB leaf, is dropped by a command that names any page of the leaf. Range entries are dropped whole on any overlap. Walk-cache entries are dropped by context (every entry of the command's contexts). A G-stage command also drops walk-cache entries of its VMID at both stages.

The fences map onto commands as follows. The VMID of HFENCE.VVMA is hgatp.VMID on ``ctx`` in the cycle the fence is accepted. For HFENCE.GVMA the GPA page is rs1[47:10].

.. list-table:: Fence mapping
   :header-rows: 1
   :widths: 22 13 13 52

   * - Fence
     - rs1
     - rs2
     - Command
   * - SFENCE.VMA
     - x0
     - x0
     - INV_ASID, stage S, ``asid_all``
   * - SFENCE.VMA
     - x0
     - ASID
     - INV_ASID, stage S, ``asid``
   * - SFENCE.VMA
     - VA
     - x0
     - INV_RANGE, stage S, one page, ``asid_all``
   * - SFENCE.VMA
     - VA
     - ASID
     - INV_RANGE, stage S, one page, ``asid``
   * - HFENCE.VVMA
     - as above
     - as above
     - the same four, stage VS, with the current VMID
   * - HFENCE.GVMA
     - x0
     - x0
     - INV_VMID, ``vmid_all``
   * - HFENCE.GVMA
     - x0
     - VMID
     - INV_VMID
   * - HFENCE.GVMA
     - GPA
     - x0
     - INV_GPA, one page, ``vmid_all``
   * - HFENCE.GVMA
     - GPA
     - VMID
     - INV_GPA, one page

A fence is accepted only while no other fence is in progress. ``fence_done`` pulses once per fence, after its command is complete at this node. Fences are never sent on the ring.

Completion and the ordering rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command starts by holding the front end until the lookup pipeline is empty and no fill is being written, and then bumps the epoch. It is complete at a node when its entries are invalidated, every walk it covers has been marked, every response produced before the bump has been accepted by its L1, and both L1 TLBs have acknowledged its L1 invalidate. A response counts as produced before the bump when, at the start of the bump cycle, it is held in a response slot or its walk answer has been taken in by the front end but not yet checked, and it is not accepted in that cycle. The L1 invalidate is raised only after all of those have been accepted. Then a fence gets its done pulse and a ring or queue command is forwarded. A response that an L1 accepts after the command is complete at this node never carries a translation that the command covers. A request that overlaps the command in time may get the old or the new translation.

The L1 invalidate carries the command. For INV_RANGE and INV_ASID the span is widened to 512 GiB boundaries (first_page with its low 27 bits cleared, last_page with its low 27 bits set, so that a one-page command at page 0x8000000 covers pages 0x8000000 to 0xfffffff), because an L1 can hold a 4 KiB or 1 GiB piece of a larger leaf that the command names elsewhere. An L1 drops every entry that the widened command covers: for G-stage commands, every entry with V=1 of the VMID.

Per-node figures: a node completes a command within 300 cycles of starting it, whatever walks are in flight, provided that each L1 accepts every pending response and acknowledges the L1 invalidate within 16 cycles. A command that finds the engine busy also waits for the one in progress.

Registers
---------

APB4, 32-bit, 12-bit address. Every access completes in its access phase with ``pready`` high. A write to a read-only register, an access to an unmapped address (including any address with ``paddr[1:0]`` not zero), a push to a full queue and an unknown opcode answer PSLVERR and change nothing. Reserved bits read as zero.

.. list-table:: Register map
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43540100
     - [31:16] 0x4354, [15:8] major version 1, [7:0] minor version 0
   * - 0x004
     - NODE_ID
     - RO
     - strap
     - [3:0] ``node_id``
   * - 0x010
     - CMD_BASE_LO
     - RW
     - 0
     - [31:12] address bits 31:12
   * - 0x014
     - CMD_BASE_HI
     - RW
     - 0
     - [17:0] address bits 49:32
   * - 0x018
     - CMD_LEN_LO
     - RW
     - 0
     - [31:0] length in bytes, bits 31:0
   * - 0x01C
     - CMD_LEN_HI
     - RW
     - 0
     - [18:0] length bits 50:32
   * - 0x020
     - CMD_ASID
     - RW
     - 0
     - [15:0] ASID, [16] all ASIDs
   * - 0x024
     - CMD_VMID
     - RW
     - 0
     - [13:0] VMID, [16] all VMIDs
   * - 0x028
     - CMD_OP
     - WO
     - 
     - [2:0] opcode, [4] VS stage. A write pushes the staged command
   * - 0x030
     - SUBMIT_SEQ
     - RO
     - 0
     - [15:0] sequence number given to the last pushed command
   * - 0x034
     - COMPLETE_SEQ
     - RO
     - 0
     - [15:0] every command up to this number has completed everywhere
   * - 0x038
     - STATUS
     - RO
     - 0
     - [2:0] queue occupancy (commands not yet started), [3] push refused (queue full or eight commands past COMPLETE_SEQ), [4] command in flight, [5] purge pending, [6] failure pending, [31:16] FAILED_SEQ (the failed number while bit 6 is set, 0 otherwise)
   * - 0x03C
     - FAIL_ACK
     - WO
     - 
     - [0] write 1 to acknowledge the pending failure
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0
     - [0] command complete, [1] command failed, [2] error bit set
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x048
     - TIMEOUT
     - RW
     - 0
     - [19:0] cycles before an outstanding command fails or an outstanding purge marker is sent again. 0 disables command timeouts, and markers are then sent again every 65,536 cycles. Ages are kept modulo 2^20, so a command that has waited longer than that while TIMEOUT was 0 can take up to 2^20 more cycles to fail once TIMEOUT is set
   * - 0x04C
     - ERROR
     - W1C
     - 0
     - [0] range node malformed, [1] range read AXI error, [2] range tree too deep, [3] ring partial command dropped, [4] ring unknown opcode

Writing CMD_OP pushes the staged command into a four-entry queue and gives it the next sequence number (SUBMIT_SEQ + 1, wrapping at 16 bits). The first page is the base address bits 47:12 for S and VS commands and bits 49:12 for INV_GPA. The last page is (base + length - 1) bits 49:12 for a nonzero length, saturating at the top of the address space, and equals the first page for a length of zero. INV_ASID, INV_VMID and INV_ALL ignore base and length.

COMPLETE_SEQ advances in order. When a command returns while an older one of this node is still outstanding, the older one is retired as failed first. A command also fails when it has not returned within TIMEOUT cycles. A failed command sets FAILED_SEQ, STATUS bit 6 and IRQ_STATUS bit 1, and COMPLETE_SEQ stays below it (at the failed number minus one) until software writes FAIL_ACK. Software therefore never sees a lost command as done. Its late return is dropped by sequence number. When several commands have failed, COMPLETE_SEQ stops below each of them in turn, and each FAIL_ACK releases one. At most eight commands can be past COMPLETE_SEQ, and STATUS bit 3 is set and a push is refused with PSLVERR while the queue is full or eight commands are past it. The first command pushed after reset gets sequence number 1. SUBMIT_SEQ restarts after a reset of ``rst_n``, and no command of an earlier reset can be taken for a new number, because the purge ends only after every such command has returned or been lost. A FAIL_ACK with no failure pending does nothing. A read of CMD_OP or FAIL_ACK returns zero.

Ring
----

Nodes form a unidirectional ring. Each link carries one 64-bit flit per cycle with valid/ready and a start-of-command bit. A command is three flits: the header (start bit set), the first page and the last page. A purge marker is one header flit with opcode 0.

.. list-table:: Header flit
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 63:61
     - command opcode, 0 for a purge marker
   * - ``stage_vs``, ``asid_all``, ``vmid_all``
     - 60, 59, 58
     - as in ``cmd_t``
   * - ``initiator``
     - 57:54
     - node ID of the initiator
   * - ``seq``
     - 53:38
     - initiator's sequence number
   * - ``asid``
     - 37:22
     - ASID
   * - ``vmid``
     - 21:8
     - VMID
   * - ``release``
     - 7
     - 1 in a release marker, 0 otherwise
   * - reserved
     - 6:0
     - zero

The second flit carries first_page in bits 37:0 and the starvation mask (below) in bits 53:38. The third flit carries last_page in bits 37:0. All other bits are zero.

Each node holds at most three commands: two in its receive buffer, and one either in the shootdown engine or in the forwarding register that feeds the downstream link. A node refuses flits from upstream only when its receive buffer holds two complete commands. A command that is still arriving is built in the free place.

A ring command starts from the head of the receive buffer when the engine is idle and the forwarding register is empty. The node applies it, moves it to the forwarding register and sends it downstream, so a command that reaches its initiator again has been applied at every node. A command of the node's own that returns is retired straight from the head of the receive buffer, without the engine. A command from the local queue is applied locally first and then forwarded. It may start when the engine is idle, the forwarding register is empty and the receive buffer holds at most one command (counting one still arriving), and it then goes ahead of the command at the head of the receive buffer. These rules keep fewer than three commands per node on the ring, so the ring never fills and cannot deadlock. Commands from one initiator stay in order, because every node is first-in first-out. Commands from two initiators may cross on the ring, and each node applies them in the order they reach it. Both complete everywhere.

Fences use the engine whenever it is idle, whatever the ring holds, so a node whose downstream neighbour is held in reset still completes its own fences. When a fence and a ring or local command are both ready, they take turns.

At most four commands of one node are outstanding on the ring at a time, and four more wait in the queue. A command leaves the queue at the end of the cycle in which the engine starts it, and from then on it counts among the four outstanding. TIMEOUT counts from the push. A command that times out in the queue is removed and never sent. One that times out on the ring keeps travelling, and its return is dropped because its sequence number is no longer outstanding. Commands of one initiator time out oldest first.

A receiver that sees a start flit in the middle of a command drops the partial command and sets ERROR bit 3. Page flits that arrive with no header are accepted and dropped. An opcode of 6 or 7 is applied as INV_ALL and sets ERROR bit 4.

After reset a node sends a purge marker whose sequence field holds the number of markers (purge and release markers) it has sent since its last link reset (``axi_rst_n``), counting across core resets, so that a marker of an earlier incarnation can never be taken for the last one sent. A marker, sent first or again, starts under the same rule as a local command. It starts none of its own commands until the last marker it sent returns, and it drops every other returning marker and every returning command that carries its own ID until then. Pushes are accepted and queued during the purge. A marker that has not returned within TIMEOUT cycles of being sent, or within 65,536 cycles while TIMEOUT is 0, is sent again with the next number. Marker numbers wrap at 16 bits. Another node's marker passes through in order: it moves from the receive buffer to the forwarding register only when the engine is idle, and it applies nothing. A reset ends a fence that is in the engine without a done pulse, and loses every command the node holds.

The ring figure is 5,000 cycles for one command around 16 nodes on an otherwise idle ring.

Fairness
~~~~~~~~

Other nodes can keep a node's receive buffer full every time its engine becomes free, and the injection rule alone would then postpone its local commands without bound. A starving node therefore marks the ring commands it passes, and their initiators hold back their own commands until it has injected.

A node's oldest queued command is eligible while the node is not purging and has fewer than four commands on the ring. The node counts the ring commands its engine starts while its oldest queued command is eligible. Markers, fences and its own returns do not count. The count restarts when a local command starts and when the queue empties, and it stops at the threshold T = 32. A node whose count is at T and whose oldest queued command is eligible is starving. A starving node sets its own bit (bit 38 + node ID of the first-page flit) in every ring command it starts. Every other node forwards the mask as it received it, and a node sends its own commands with a zero mask.

When a returning command of the node's own reaches the head of its receive buffer (to be retired or dropped), the node adds that command's mask bits, except its own, to a 16-bit hold mask. While the hold mask is not zero, the node starts no local command unless it is starving itself. Bit s clears when a ring command or a release marker from initiator s leaves the receive buffer. A purge marker that leaves the receive buffer, of any node, clears the whole mask, because a reset somewhere may have lost the command that would have cleared a bit. A reset of the node clears it too. Purge markers, release markers and fences are never held back. Starving nodes ignore the hold mask because two starving nodes can hold each other's bit, and neither would ever start if both waited.

A node that has marked a command since its last local start owes a release. Its next local command pays it. If its queue empties first (its queued commands timed out), or a command pushed after that is held back, it sends one release marker instead, so that no node stays held back for it. A release marker is a marker flit with header bit 7 set, sent under the same rule as a purge marker. It passes other nodes like a purge marker, never ends a purge and is dropped when it returns.

The rule only removes injections and keeps the injection rule, so the ring still never fills, and no node changes the order of the commands that pass it. With N nodes (N at most 16) and O = 4, these bounds hold while no node is reset and no command times out during the wait. A timed-out command gives its place among the four back before its flits have returned, so timeouts are left out, like resets.

.. list-table:: Ring bounds
   :header-rows: 1
   :widths: 56 30 14

   * - Figure
     - Bound
     - 16 nodes
   * - ring commands a node starts while its oldest queued command is eligible, before that command starts
     - W = T + 3N - 1 + floor((N - 1)(T(O + 1) + 3N - 1) / (T - N + 1))
     - 261
   * - headers a node sends between the arrival of another node's command and the departure of that command
     - 3 + O
     - 7

A command therefore completes after at most W ring commands have started at its node ahead of it, plus those of its own node's older queued commands, and at most 3 + O commands at each of the N - 1 nodes it passes. Each of those takes a node at most the per-node figure of 300 cycles plus the time its downstream neighbour refuses flits, which depends on the load further along, so the bound is given in commands rather than cycles. As a guide for TIMEOUT: on a 16-node ring whose nodes all take 300 cycles per command and accept flits at once, the fourth queued command of a node can wait 4W starts and then pass 15 nodes, about (4 x 261 + 15 x 7) x 303 = 348,000 cycles. A smaller TIMEOUT can fail commands under sustained traffic, which software sees as failures to retry, and each such failure of a starving node costs a release marker.

Range table
-----------

A range table is a B-tree of 64-byte nodes, each read as one aligned eight-beat burst. The three roots are in ``ctx``. The S and G roots and the addresses in S and G tables are host physical. VS-table addresses are guest physical and are translated through the G table.

.. list-table:: Node words (8 bytes each)
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Content
   * - 0
     - header: [0] valid, [1] leaf, [3:2] count (keys of an internal node, 1 to 3, or descriptors of a leaf, 1 or 2), other bits zero
   * - 1 to 3, internal
     - keys, page numbers in [37:0], strictly increasing
   * - 4 to 7, internal
     - child node addresses, bits 55:6 in [55:6]; child i covers pages from key i-1 (inclusive) up to key i (exclusive)
   * - 1 to 6, leaf
     - descriptor d in words 1+3d to 3+3d: base page [37:0], inclusive limit page [37:0], and a word with the PPN offset in [43:0] and the permission bits D A G U X W R in [62:56]

An internal node's child index is the number of its keys that are at or below the page, so child 0 covers pages below key 0 and child ``count`` covers pages at or above the last key. Unused keys, children and descriptor words are ignored. Reserved bits are header bits 63:4, key and page-word bits 63:38, child-address bits 63:56 and 5:0, and attribute-word bits 63 and 55:44. Descriptors of one leaf need not be sorted, and the first one that contains the page is used.

A page P inside a descriptor translates to PPN = (P + offset) mod 2^44. A node with the valid bit clear, a count out of range, unsorted keys, a limit below the base or any reserved bit set is malformed. A malformed node, an AXI error in any beat, or a tree deeper than eight levels ends the search without a fill and sets the matching ERROR bit. A search that finds no descriptor ends without a fill and without an error. An AXI error ranks above a malformed node, which ranks above a tree that is too deep (the eighth node of one table search is internal). A search that a shootdown made stale reports no error and fills nothing.

Under VS+G the range walker searches the VS table for the GVA page, translating every VS node address through a G range found in the G table (within one search it reuses the last G range while that covers the node, and a node address that no G range covers ends the search without a fill or error). With the VS descriptor (base1, limit1, o1) the GPA page is page + o1, and a search of the G table for that GPA gives (base2, limit2, o2). The fill is the intersection of the two in GVA space with offset o1 + o2 and both descriptors' permission bits. Reading a VS node is an implicit G-stage access, so the G range that translates its address must have R, A and U set (MXR does not apply). When one of them is clear, the search ends without reading the node, without a fill and without an ERROR bit, as for a node that no G range covers. No request waits for a range search, so there is no one to take a guest-page fault, and a later access to such a page faults in its page walk as the privileged specification requires. A range fill needs an index for its context, so no range fill is made while the current context has none yet. Range entries hold VPNs below 2^36, so a descriptor with a limit at or above 2^36 in an S, VS or G-only search gives no fill. Under VS+G the same holds for the VS descriptor, even when the intersection would lie below 2^36, while the G descriptor may reach up to 2^38 because the intersection is taken in GVA space. A stage-1 descriptor with G set fills a global entry, exactly as a global leaf PTE would: it serves every address space of its regime (of its VMID under V=1), and INV_RANGE and INV_ASID that name an ASID spare it. A range whose every access would fault gives no fill either: a stage-1 descriptor with A clear, or a G-stage descriptor with A or U clear (every G-stage access counts as a user access). Each access to such a page then walks the page tables and gets its fault there. The range table must agree with the page tables, which is the software's duty: a range entry only serves later lookups.

Where requests meet
-------------------

.. list-table:: Outcomes when requests meet on one address or resource
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - two ports, same page, both miss
     - one walk, both requests attached, each answered with its own permission check, in either order
   * - a miss on a page whose walk answers in the same cycle or has already answered
     - a new walk, or a hit if the fill has been written
   * - a hit and a fill on the same set
     - the lookup sees the old or the new contents, both of them translations of the same memory
   * - a fill and a shootdown
     - a fill from a walk that started before the command's epoch bump is never written after it; a bump and a fill in the same cycle resolve for the bump
   * - a walk's answer and a covering command
     - the mark is checked at the answer; a mark in the answer's cycle restarts the walk
   * - a lookup during a command
     - requests wait (ready low) from the command's start to its completion at this node
   * - a context change with requests outstanding
     - accepted requests finish with the old snapshot; new requests wait for the new one
   * - a fence, a queue command and a ring command at one node
     - the engine takes them round-robin, one at a time, with the local-command rule of the ring section
   * - a queued command and sustained ring traffic from other nodes
     - the queued command starts within the injection bound of the fairness rules
   * - two commands from different initiators on the ring
     - each node applies them in arrival order; both complete everywhere
   * - a range hit and a page hit for one page
     - the range hit is used
   * - a core reset with reads outstanding
     - the owed beats are dropped after reset and their IDs are reused only after their last beat

Figures
-------

.. list-table:: Targets of the specification
   :header-rows: 1
   :widths: 60 40

   * - Item
     - Figure
   * - range, 1 GiB or 4 KiB hit, handshake to response valid
     - 3 cycles
   * - 2 MiB hit
     - 4 cycles or fewer
   * - lookup rate, any mix of hits
     - one per cycle
   * - reads per walk attempt
     - 4 single-stage, 24 nested
   * - average reads per nested walk, random accesses in a 1 GiB guest region
     - 8 or fewer
   * - one node's shootdown, from its start
     - 300 cycles
   * - one command around a 16-node idle ring
     - 5,000 cycles
   * - standard cells, excluding SRAM macros
     - 38,000
