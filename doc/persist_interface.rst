Persist-ordering controller interface specification
===================================================

The persist-ordering controller sits on the write path from one core's private L2 to the system interconnect. Every write that the L2 sends to memory passes through it, and it holds back the persistent writes that a barrier orders after earlier ones, so that memory never holds a write from after a barrier without every persistent write from before it. A write is durable once the interconnect has returned its B response. A DURABLE barrier is answered only when every persistent write accepted before it is durable. Software names the persistent memory with four address windows and controls the block through an APB register block. This document gives everything that is seen at the ports and registers. AXI4 and APB4 follow their public specifications wherever nothing is said here.

All ports are synchronous to ``clk``. Widths and types come from ``cpt_persist_pkg``.

Clock and reset
---------------

There is one clock, 575 MHz in ASAP7. ``rst_n`` is asynchronous and active low and goes through a two-flop synchronizer, so the block leaves reset two rising edges after ``rst_n`` is released.

Reset clears every slot, tracker, count, epoch, barrier-queue entry and register. While ``rst_n`` is asserted, and until its synchronizer has released, every ``valid`` and ``ready`` output is low (``l2_awready``, ``l2_wready``, ``l2_bvalid``, ``mem_awvalid``, ``mem_wvalid``, ``mem_bready``, ``barrier_ready``, ``barrier_resp_valid``), ``pready`` is low and ``irq`` is low. The first transfer after release is accepted normally on every port, and the registers hold their reset values, so the first write after reset is not persistent. ``barrier_ready`` is driven from flops and rises one cycle after the other ready outputs.

The block has no reset of its own links. The L2, the interconnect port, the barrier port and the APB master must be reset together with ``rst_n``, as AXI requires of both ends of an interface. Writes that were held in the block or outstanding downstream at that moment are lost without a B, together with the L2's own state.

Ports
-----

.. list-table:: Clock, reset and interrupt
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
   * - ``irq``
     - out
     - 1
     - level, high while any bit of IRQ_STATUS & IRQ_ENABLE is set

.. list-table:: Upstream AXI4 write slave, from the L2
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``l2_awvalid``
     - in
     - 1
     - write address valid
   * - ``l2_awready``
     - out
     - 1
     - low while all 16 slots are taken
   * - ``l2_aw``
     - in
     - 85
     - ``paxi_aw_t``
   * - ``l2_wvalid``
     - in
     - 1
     - write beat valid
   * - ``l2_wready``
     - out
     - 1
     - high only while an accepted write still owes beats
   * - ``l2_w``
     - in
     - 145
     - ``paxi_w_t``
   * - ``l2_bvalid``
     - out
     - 1
     - write response valid
   * - ``l2_bready``
     - in
     - 1
     - write response accepted
   * - ``l2_b``
     - out
     - 6
     - ``paxi_b_t``

.. list-table:: Downstream AXI4 write master, to the interconnect
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``mem_awvalid``
     - out
     - 1
     - write address valid
   * - ``mem_awready``
     - in
     - 1
     - write address accepted
   * - ``mem_aw``
     - out
     - 85
     - ``paxi_aw_t``, the fields of the upstream AW unchanged
   * - ``mem_wvalid``
     - out
     - 1
     - write beat valid
   * - ``mem_wready``
     - in
     - 1
     - write beat accepted
   * - ``mem_w``
     - out
     - 145
     - ``paxi_w_t``
   * - ``mem_bvalid``
     - in
     - 1
     - write response valid
   * - ``mem_bready``
     - out
     - 1
     - write response accepted
   * - ``mem_b``
     - in
     - 6
     - ``paxi_b_t``

.. list-table:: Barrier port, from the L2
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``barrier_valid``
     - in
     - 1
     - barrier request valid
   * - ``barrier_ready``
     - out
     - 1
     - high while a port entry is free (see "Barriers")
   * - ``barrier``
     - in
     - 5
     - ``barrier_req_t``
   * - ``barrier_resp_valid``
     - out
     - 1
     - barrier answer valid, held with a stable payload until ready
   * - ``barrier_resp_ready``
     - in
     - 1
     - barrier answer accepted
   * - ``barrier_resp``
     - out
     - 5
     - ``barrier_resp_t``

.. list-table:: APB4 slave
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - byte address
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``pprot``
     - in
     - 3
     - not checked
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pready``
     - out
     - 1
     - high in every access phase after reset
   * - ``pslverr``
     - out
     - 1
     - error, in the access phase

Payload formats
---------------

Fields are listed from the most significant bit down.

.. list-table:: ``paxi_aw_t`` (85 bits)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 84:81
     - AWID
   * - ``addr``
     - 80:25
     - AWADDR, 56 bits
   * - ``len``
     - 24:17
     - AWLEN, beats minus one
   * - ``size``
     - 16:14
     - AWSIZE, bytes per beat as a power of two
   * - ``burst``
     - 13:12
     - AWBURST, 0 FIXED, 1 INCR, 2 WRAP, 3 reserved
   * - ``lock``, ``cache``, ``prot``, ``qos``
     - 11:0
     - AWLOCK (11), AWCACHE (10:7), AWPROT (6:4), AWQOS (3:0), carried through

.. list-table:: ``paxi_w_t`` (145 bits), ``paxi_b_t`` (6 bits) and the barrier payloads (5 bits each)
   :header-rows: 1
   :widths: 30 12 58

   * - Field
     - Bits
     - Meaning
   * - ``paxi_w_t.data``, ``.strb``, ``.last``
     - 144:17, 16:1, 0
     - WDATA, WSTRB, WLAST
   * - ``paxi_b_t.id``, ``.resp``
     - 5:2, 1:0
     - BID, BRESP (0 OKAY, 2 SLVERR, 3 DECERR)
   * - ``barrier_req_t.kind``, ``.tag``
     - 4, 3:0
     - 0 ORDER, 1 DURABLE, and a tag chosen by the L2
   * - ``barrier_resp_t.tag``, ``.error``
     - 4:1, 0
     - the request's tag, and 1 for ERROR

Writes
------

The L2 sends cache-line write-backs. A write is accepted at its AW handshake, when it takes one of 16 slots, and ``l2_awready`` is low while none is free. W beats are accepted only for writes whose AW has been accepted, in AW order, one beat per cycle, so the L2 may present W before AW but the beats wait. Several AWs may be accepted ahead of their data. The number of beats of a write is AWLEN + 1. WLAST is not used to count beats, and a WLAST that disagrees with AWLEN breaks the AXI protocol (an assertion reports it).

A write is forwarded downstream only once all its beats have been accepted. The downstream AW carries every field of the upstream AW unchanged, including the ID. The beats follow in the order of the downstream AWs, with data and strobes unchanged and WLAST set on beat AWLEN. The interconnect must accept W beats before or after their AW, as AXI4 requires of a slave.

Every accepted write gets exactly one B upstream, after its last W beat, and the B responses of one ID leave in the order in which that ID's writes were accepted. B responses of different IDs may leave in any order. BRESP is the downstream response for a forwarded write and SLVERR for a write answered locally (a malformed burst, or a persistent write discarded in hold). A downstream B goes to the oldest outstanding write of its ID.

A downstream B whose ID has no write outstanding downstream (every forwarded write of that ID already has its B, or none was forwarded) is a fault of the interconnect. The block takes it like any other B and then drops it: nothing goes upstream, and no epoch count, error flag or hold changes. It counts in ERRORS whatever its BRESP, sets IRQ_STATUS.UNEXPECTED_B and is logged in ERROR_LOG (its ID, epoch 0, cause UNEXPECTED_B) when the log is empty. A write whose watchdog has expired is still outstanding until its late B arrives, so that B is not unexpected.

Malformed bursts
----------------

A write is malformed when any of these holds:

- AWBURST is FIXED or reserved.
- AWLEN is above 3 or AWSIZE is above 4 (more than 16 bytes a beat).
- An INCR burst leaves AWADDR's 64-byte line. Its last byte is AWADDR aligned down to AWSIZE, plus (AWLEN + 1) << AWSIZE, minus one.
- A WRAP burst has an AWLEN other than 1 or 3, or an AWADDR that is not aligned to AWSIZE.

A malformed write is accepted, and so are its AWLEN + 1 beats (up to 256), which are dropped. It is never forwarded and never persistent, and it has no epoch constraint. It is answered with SLVERR upstream in its ID's order, counts in DISCARDED and sets IRQ_STATUS.MALFORMED.

What is persistent
------------------

A write is persistent when CONTROL.ORDER_ENABLE is set and its page, AWADDR[55:12], lies inside an enabled window (WINDOWi_BASE <= page <= WINDOWi_LIMIT, both bounds inclusive, for any i). A window whose base is above its limit matches nothing, and windows may overlap. The decision is taken once, at the AW handshake, and kept for the life of the write. An APB write to a window register or to CONTROL applies to AW handshakes in the cycles after the APB transfer's completing cycle (PSEL, PENABLE and PREADY high). An AW handshake in that same cycle uses the old value. Clearing ORDER_ENABLE therefore leaves the writes already accepted as persistent as they were.

Because the base and limit of a window span two registers each, software should clear a window's ENABLE bit while it changes the bounds.

Epochs and ordering
-------------------

The block keeps a current epoch E, 4 bits wide, that wraps, and every accepted write is stamped with E at its AW handshake. The epoch matters only for persistent writes. Every barrier accepted outside hold closes E, which becomes E + 1 at the end of the barrier's handshake cycle. A write whose AW handshake is in the same cycle as a barrier's handshake gets the old E, so it is ordered before the barrier. The barriers are ORDER and DURABLE requests on the barrier port and the DRAIN command. Eight port barriers and one drain can be open at once, so at most ten epochs are live and their numbers never alias.

A persistent write is owed from its AW handshake until its downstream B handshake, or until it is discarded in hold or its watchdog expires, whichever comes first. The drained pointer D is the oldest epoch that has persistent writes owed, or E when none are. D advances by at most one epoch per cycle. When the downstream B handshake of the last owed write of D is in cycle n while D differs from E, D has moved past it in n+2 (STATUS shows the new D from n+2). D also moves one cycle after it is seen with no write owed while it differs from E. D never passes E, so the last B of the current epoch leaves D at E. An epoch's error flag is cleared as D moves past it, so an epoch number is clean when E reaches it again. After reset E and D are 0.

The issue rules:

1. A persistent write may be issued downstream only while its epoch equals D, that is, once every persistent write of every earlier epoch has its B.
2. A write of any kind may be issued only after every earlier accepted write of its ID has been issued (a local answer counts as an issue).
3. A write that is not persistent has no epoch constraint. It waits only behind older writes of its own ID.
4. Among writes that may be issued, the oldest goes first.

For example, the L2 writes back log lines A and B to a window under ID 1, sends an ORDER barrier, and writes the commit line C under ID 2. The barrier is answered at once and C is accepted, but C (epoch 1) is not issued until both A and B (epoch 0) have their B. A write-back to DRAM under ID 2 in the meantime is issued at once.

Two writes of one line with different IDs have no order between them unless a barrier separates them. Either may be issued first, and downstream memory may hold either one's data last. Software that needs an order must use one ID or a barrier.

When every slot holds a persistent write that waits for an earlier epoch, ``l2_awready`` is low, and writes that are not persistent wait too until the earlier epoch drains. The wait ends without software, because every write of an earlier epoch has already been accepted and depends only on the interconnect.

Barriers
--------

Each barrier request carries a kind and a tag. The block does not check tags, and the L2 keeps the tags of open barriers distinct if it needs to tell their answers apart.

An ORDER barrier is answered with OK, and its answer is valid in the cycle after its handshake when no other answer is owed and the response register is free (``barrier_resp_valid`` low or ``barrier_resp_ready`` high) in the handshake cycle. The L2 may go on at once, because the block keeps the order by holding later persistent writes. A DURABLE barrier is answered when D moves past the epoch that it closed, so every persistent write accepted before it has its B.

Answers leave one per cycle from the register that drives ``barrier_resp``. An answer is ready in the first cycle in which it could be valid there. That is the cycle after the handshake for an ORDER answer and for the answer of any barrier accepted in hold, and the second cycle after the edge that ends the wait for a DURABLE answer, whether D or hold ends it (n+3 for a downstream B handshake in cycle n that drains its epoch). The register takes an answer whenever it is free, and it takes them in the order in which they became ready, so an answer that waits for the port goes before any later one. Answers that are ready in the same cycle leave in an order that this specification leaves free, and an ORDER answer can pass a DURABLE answer that is still waiting for its epoch. For example, with ``barrier_resp_ready`` high, four DURABLE answers made ready by hold entry in cycle 67 leave in cycles 67 to 70, and a barrier accepted in hold in cycle 68 (ready in 69) leaves in 71.

A barrier accepted outside hold takes one of eight port entries, counted in STATUS.OPEN_BARRIERS, until D has moved past its epoch (or hold has ended its wait) and its answer has moved into the register. A barrier accepted in hold whose answer cannot move into the register at the end of its handshake cycle, because the register is busy or another answer is owed, takes a free entry until its answer has moved. That entry is not counted in OPEN_BARRIERS, and it stays taken after RESUME while its answer waits. An entry is free again in the cycle after its answer moves, or, when the answer moved first, in the second cycle after the edge that ends its wait. ``barrier_ready`` is driven from flops and depends on neither ``barrier_valid`` nor ``barrier_resp_ready``. In hold it is high exactly when a port entry is free, and outside hold E - D must also be below the bound given below. An L2 that leaves answers waiting with ``barrier_resp_ready`` low therefore sees ``barrier_ready`` low once eight entries are taken.

The status of a DURABLE answer is kept in epochs. Each live epoch has an error flag, which is set by a SLVERR or DECERR B of one of its persistent writes, by a watchdog expiry on one of them (its durability is then unknown, even if its late B is OKAY) and by the discard of one of them in hold. Each consumer of DURABLE answers, the barrier port and the drain command, has a sticky error bit that takes in every epoch's flag as D moves past that epoch. A port DURABLE answer reports ERROR when the port's sticky bit is set at that moment, and the bit then clears. ORDER answers neither report nor clear it. For example, a DURABLE barrier closes epoch 0, write X joins epoch 1 and an ORDER barrier closes epoch 1. If X later fails, the next port DURABLE answer after D passes epoch 1 reports ERROR, even though X was accepted before the first DURABLE answer.

DRAIN (COMMAND bit 1) behaves like a DURABLE barrier with a queue entry of its own, so port barriers can never starve it. Its handshake cycle is the cycle after the APB transfer's completing cycle. A write whose AW handshake is in the completing cycle or in that next cycle is therefore ordered before the drain. STATUS.DRAIN_BUSY is set from the completing cycle until the drain completes. At completion STATUS.DRAIN_DONE is set, STATUS.DRAIN_ERROR takes the drain's sticky bit (which then clears), and IRQ_STATUS.DRAIN_DONE is set. A DRAIN written while one is outstanding gets PSLVERR and changes nothing. A drain and a port barrier accepted in the same cycle close one epoch between them, and both wait for it.

Epoch numbers must never alias, so at most ten epochs (E - D + 1, modulo 16) are live. In normal operation the queue entries keep it so. After a hold, though, the entries of epochs that are still owed have been freed, and two more rules then apply. Outside hold ``barrier_ready`` is also low while E - D (modulo 16) is 8 or more with no drain open, or 9 or more with a drain open. A DRAIN accepted while E - D is above 8 completes at once with DRAIN_ERROR and closes no epoch.

Errors, hold and RESUME
-----------------------

A SLVERR or DECERR B of a write that is not persistent is passed upstream, counts in ERRORS and has no other effect. The same response on a persistent write also counts in ERRORS, sets its epoch's error flag and IRQ_STATUS.WRITE_ERROR, and is logged in ERROR_LOG (ID, epoch and cause) when the log is empty. The block then enters hold with the failed epoch F set to that write's epoch, because a later epoch must never become durable after a write that failed. A watchdog expiry on a persistent write (below) enters the same hold. The B that causes hold goes upstream unchanged, and a timed-out write's late B does too. Other B responses in the cycle of hold entry are applied as usual. A second failure during hold, of an earlier epoch than F, lowers F to it. This cannot happen in practice, because a persistent write is issued only while its epoch equals D, so F equals D at hold entry. The log keeps the first failure until software clears it. Hold is in effect from the second cycle after the failing B handshake or the watchdog expiry (n+2 for a handshake or an expiry in cycle n), so a persistent write whose AW handshake is in cycle n+2 or later counts as accepted during hold.

In hold nothing waits on software:

- Writes of epoch F and earlier still issue and complete.
- Every persistent write of an epoch after F that waits in a slot, and every persistent write accepted during hold whatever its stamp, is answered with SLVERR upstream in its ID's order without being forwarded. It counts in DISCARDED, is no longer owed and sets its epoch's error flag.
- At hold entry every open queue entry of epoch F or later is answered (a DURABLE with ERROR, an ORDER was answered already) and freed once its answer has moved into the response register, and an outstanding drain completes (DRAIN_ERROR set). The answers are ready in the cycle after hold is entered.
- A barrier accepted during hold is answered at once, ORDER with OK and DURABLE with ERROR, and closes no epoch. It takes a port entry only while its answer waits for the response register (see "Barriers"). A DRAIN written during hold completes at once with DRAIN_ERROR.
- Writes that are not persistent flow as usual.

ERROR answers given because of hold leave both sticky bits as they are, so the flags of the failed epochs reach the next DURABLE answer of each consumer after hold. Writing RESUME ends the hold. RESUME closes no epoch, and writes accepted after it follow the ordinary rules behind whatever of epoch F is still owed, so software that wants its next writes ordered after the failed epoch sends a barrier first. In the cycle in which RESUME takes effect (the cycle after the APB completing cycle) the block is still in hold, so a persistent write whose AW handshake is in that cycle is discarded and a port barrier whose handshake is in that cycle is answered as a barrier in hold. RESUME outside hold only clears STATUS.TIMEOUT.

Watchdog
--------

TIMEOUT (0 turns it off) bounds the wait for a downstream B. The watchdog times the oldest write outstanding downstream (issued, B not yet seen) that has not expired yet. For the watchdog a write is issued when its tracker is taken, which is at least one cycle before its AW handshake. A write becomes the timed write at its issue when no older unexpired write is outstanding, or when the write timed before it gets its B or expires. Its count is zero in the cycle after that event and rises by one each cycle, and a write that is not the timed one does not age. The watchdog expires in the cycle the count reaches TIMEOUT, once per write. The count is 24 bits wide and wraps, so a TIMEOUT written below the count of the timed write is reached only after the wrap, up to 2^24 cycles later. A write that becomes the timed one at an expiry in cycle n expires in cycle n + TIMEOUT + 1 if it is still waiting. It then moves on to the next write. Expiry sets STATUS.TIMEOUT and IRQ_STATUS.TIMEOUT. On a persistent write it also sets its epoch's error flag, ends the write's debt (it is no longer owed, so D can move past its epoch), logs it (ID, epoch, cause TIMEOUT) when the log is empty and enters hold at its epoch. Nothing is cancelled, since AXI cannot take a write back. The write keeps its tracker, and its late B is passed upstream unchanged, counts in ERRORS when it is SLVERR or DECERR, and changes no epoch count or flag. A late B sets neither IRQ_STATUS.WRITE_ERROR nor ERROR_LOG, whatever its response. Only a B in the expiry cycle itself does (see "Where requests meet").

A write that never gets its B keeps its tracker for ever, and the later writes of its ID wait behind it for their upstream B. An interconnect that stops answering one ID therefore stops the block once that ID holds all 32 trackers, hold included, because the block cannot take a write back.

Registers
---------

The registers are 32 bits wide on an APB4 port with a 12-bit address. There are no wait states, so ``pready`` is high in every access phase. An access to an unmapped address (including any address with ``paddr[1:0]`` not zero), a write to a read-only register and a write to ID answer PSLVERR and change nothing. A write with partial strobes writes only the strobed bytes. Reserved bits read as zero and ignore writes. The header ``rtl/cpt_persist_regs.h`` gives the offsets and fields for software.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x504F4301
     - [31:8] block code 0x504F43, [7:0] version 1
   * - 0x004
     - CONTROL
     - RW
     - 0
     - [0] ORDER_ENABLE
   * - 0x008
     - STATUS
     - RO
     - 0
     - see below
   * - 0x00C
     - COMMAND
     - WO
     - 
     - [0] RESUME, [1] DRAIN. A read answers 0 with PSLVERR
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] WRITE_ERROR, [1] TIMEOUT, [2] DRAIN_DONE, [3] MALFORMED, [4] UNEXPECTED_B
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - [4:0] as IRQ_STATUS
   * - 0x018
     - TIMEOUT
     - RW
     - 0
     - [23:0] watchdog limit in cycles, 0 off
   * - 0x01C
     - ERROR_LOG
     - RW1C
     - 0
     - [31] VALID, [10:8] CAUSE (1 TIMEOUT, 2 SLVERR, 3 DECERR, 4 UNEXPECTED_B), [7:4] EPOCH, [3:0] ID
   * - 0x020
     - PERSIST_WRITES
     - RO
     - 0
     - persistent writes accepted
   * - 0x024
     - BARRIERS
     - RO
     - 0
     - barriers accepted, port and drain, in hold too
   * - 0x028
     - DISCARDED
     - RO
     - 0
     - writes answered locally (malformed, discarded in hold)
   * - 0x02C
     - ERRORS
     - RO
     - 0
     - downstream B responses with SLVERR or DECERR, any write, and unexpected downstream B responses
   * - 0x040 + 0x10 i
     - WINDOWi_BASE_LO
     - RW
     - 0
     - [31:0] base page bits 31:0 (address bits 43:12)
   * - 0x044 + 0x10 i
     - WINDOWi_BASE_HI
     - RW
     - 0
     - [31] ENABLE, [11:0] base page bits 43:32 (address bits 55:44)
   * - 0x048 + 0x10 i
     - WINDOWi_LIMIT_LO
     - RW
     - 0
     - [31:0] limit page bits 31:0
   * - 0x04C + 0x10 i
     - WINDOWi_LIMIT_HI
     - RW
     - 0
     - [11:0] limit page bits 43:32

The windows are i = 0 to 3, from 0x040 to 0x07F. The four counters are 32 bits wide, wrap, and are cleared by reset only. An event reaches its counter within four cycles. A write discarded in hold is counted when its local answer is issued, after every earlier write of its ID, which can be later than the discard and is before its SLVERR leaves.

.. list-table:: STATUS fields
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Meaning
   * - 0
     - HOLD
     - the block is in hold
   * - 1
     - DRAIN_BUSY
     - a drain is outstanding
   * - 2
     - DRAIN_DONE
     - set at a drain's completion, cleared when the next DRAIN is accepted
   * - 3
     - DRAIN_ERROR
     - status of the last completed drain
   * - 4
     - TIMEOUT
     - set at a watchdog expiry, cleared by RESUME
   * - 11:8
     - CURRENT_EPOCH
     - E
   * - 15:12
     - DRAINED_EPOCH
     - D
   * - 19:16
     - OPEN_BARRIERS
     - queue entries open, 0 to 9

COMMAND bits take effect in the cycle after the completing cycle. When both are written at once, RESUME is applied first and then DRAIN, so the drain is an ordinary one that closes an epoch. A DRAIN refused because one is outstanding refuses the RESUME of the same write too. A write of zero to COMMAND, or one without ``pstrb[0]``, does nothing.

Writing 1 to an IRQ_STATUS bit clears it. Writing 1 to ERROR_LOG bit 31 clears the log, which then reads as zero and takes the next failure. An event that sets a bit wins over a clear in the same cycle, and a failure in the clearing cycle is logged. STATUS.TIMEOUT likewise stays set when an expiry meets RESUME.

Figures
-------

The B latency L of a write is the number of cycles from its downstream AW handshake to its downstream B handshake. A write holds one of 32 trackers for L + k cycles, where k = 3 is the fixed overhead of the issue and B pipelines (the tracker is taken one cycle before the AW handshake at best, and freed when the B is loaded into the upstream B register in the cycle after the downstream B handshake), and the trackers limit line writes (four beats) to 4 x 32 / (L + k) beats per cycle. The block keeps one beat per cycle in and out while L + k is at most 128 cycles, so up to L = 125, and at L = 200 the rate is 0.63 beats per cycle.

``make targets-persist`` measures the timing and rate figures below at the ports, and ``make synth-persist`` the cell count.

.. list-table:: Targets of the specification
   :header-rows: 1
   :widths: 64 36

   * - Item
     - Figure
   * - last W beat handshake in cycle n, write may be issued, downstream idle, a tracker free, no older write becomes issuable by n+2 (it goes first, issue rule 4)
     - ``mem_awvalid`` in n+3 at the latest, beats one per cycle after it
   * - downstream B handshake in cycle n that drains an epoch
     - a DURABLE answer waiting on it valid in n+3 (response register free in n+2, no other answer owed that is ready by n+3), the next epoch's first held write at ``mem_awvalid`` in n+4, at the latest
   * - ORDER barrier handshake in cycle n, response register free in n, no other answer owed
     - answer valid in n+1
   * - line writes, nothing held, L + k up to 128
     - one W beat per cycle in and out
   * - line writes, nothing held, L + k above 128
     - 4 x 32 / (L + k) beats per cycle
   * - standard cells, excluding the register-file macros, at 575 MHz
     - 12,000

Where requests meet
-------------------

.. list-table:: Outcomes when requests meet on one address or resource
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - an AW handshake and a barrier handshake in one cycle
     - the write gets the old epoch and is ordered before the barrier
   * - an AW handshake and a downstream B on one epoch in one cycle
     - both count changes apply, the epoch stays owed
   * - a DRAIN and a port barrier in one cycle
     - they close one epoch between them and both wait for it, BARRIERS counts two
   * - an APB write to a window or CONTROL and an AW handshake in its completing cycle
     - the write is classified with the old value
   * - two writes of one line with different IDs
     - no order, either may be issued first and either's data may be last in memory
   * - two writes of one line with one ID
     - issued and answered in acceptance order
   * - a B that enters hold and other B responses in the same cycle
     - the failing B goes upstream unchanged, the others are applied as usual
   * - RESUME and DRAIN in one write
     - RESUME first, then an ordinary drain that closes an epoch
   * - the B that empties the epoch a DURABLE barrier closed, and that barrier
     - the answer includes that B's response, ERROR for SLVERR or DECERR. If that B enters hold the answer is given at hold entry, ERROR, and leaves the sticky bit set
   * - a DURABLE barrier and a B of its epoch in its handshake cycle
     - both apply, the answer waits for every write still owed
   * - a barrier in the cycle RESUME takes effect
     - handled as a barrier in hold
   * - a watchdog expiry and a failing B in one cycle
     - both set their flags, the log takes the B
   * - a write's watchdog expiry and that write's own B in one cycle
     - the expiry comes first: the write has expired (flag, hold and TIMEOUT for a persistent write), and its B is taken as its late B, which goes upstream unchanged. A failing B also sets WRITE_ERROR and takes the log
   * - an unexpected downstream B and a failing B or a watchdog expiry in one cycle
     - all set their IRQ_STATUS bits and count, the log takes the failure
   * - an event and a W1C clear of its IRQ_STATUS bit or of the log in one cycle
     - the event wins
   * - a DRAIN while a drain is outstanding
     - PSLVERR, nothing changes

Findings of the protocol models
-------------------------------

Two Murphi models checked the ordering rules before the RTL settled (``make model``, targets ``run-persist_messages`` and ``run-persist_pipeline``). The message model exchanges writes, barriers, B responses and software commands between the L2, the block, memory and software, with memory answering out of order across IDs, with errors and with writes that never answer. The pipeline model steps the slot table, the pick, the trackers, the B stage and the barrier queue one cycle at a time. Both check persist order, each ID's B order, DURABLE answers against the writes they cover, and that nothing hangs. The protocol models document gives their sizes and what they leave out. Four rules of this specification come from counterexamples, and each counterexample is a test case of the same name.

.. list-table::
   :header-rows: 1

   * - case found
     - rule now specified
     - test case
   * - a persistent write that never answers expires, software writes RESUME, and every later persistent write waits for D for good
     - a watchdog expiry on a persistent write ends its debt and sets its epoch's error flag, and its late B changes no count
     - ``model_persist_lost_write_after_resume``
   * - a plain write and a persistent write of one ID never answer, the watchdog expires on the plain one and never times the other, and its DURABLE barrier is never answered
     - the watchdog moves on to the next unexpired outstanding write after an expiry
     - ``model_persist_watchdog_behind_expired``
   * - hold entry frees nine queue entries while epoch D still owes a write, and after RESUME seven more barriers take E - D to 16
     - outside hold ``barrier_ready`` is also low while E - D is 8 or more (9 with a drain open), and a DRAIN with E - D above 8 completes at once with DRAIN_ERROR
     - ``model_persist_hold_entry_alias``
   * - the last B of the current epoch (D = E) is seen with a count of 1 and the B stage moves D past E
     - the B stage moves D only while D differs from E, otherwise the count-zero rule moves it
     - ``model_persist_b_stage_current_epoch``

The pipeline model also checks the latency figures above, with one-beat writes and ``mem_awready`` high. A lone eligible write has ``mem_awvalid`` three cycles after its last W beat. After a B in cycle n that empties a closed epoch D, D has moved by n+2, a DURABLE answer waiting on it is valid in n+3 and the next epoch's oldest held write has ``mem_awvalid`` in n+4. None of them holds one cycle earlier.
