Layout and sign-off
===================

``make pnr`` takes the block from RTL to a routed ASAP7 layout and checks it.
Synthesis runs first at the slow corner (the same run as ``make synth``, into
``build/pnr/TOP/synth/``), and its netlist is handed to the stock
OpenROAD-flow-scripts flow for ASAP7, which floorplans, places, builds the
clock tree, routes and writes the final reports under
``build/pnr/TOP/flow/``. Every top of the TLB uses the one config
``syn/pnr/config.mk`` and the one SDC ``syn/cpt_top.sdc``. The router and its
settings are described in ``tools/README.rst``.

The four page-TLB ways are ``fakeram_256x128`` macros, read from the
platform's LEF and Liberty (``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``) and
placed with a 2 um halo. Clock gates are allowed: the config drops ``ICG*``
from the platform's don't-use list, which it has to override because the
platform file is read after it.

Whole block or unit by unit
---------------------------

The block is laid out whole if synthesis gives 40,000 standard cells or fewer.
Past that it is laid out unit by unit, each of the ten first-level units of
``cpt_top`` as its own top, synthesized alone and constrained by the same SDC,
so each unit port leaves a fifth of the period to the logic outside it, as
the block's ports do. ``cpt_top`` itself holds only wiring and the two reset
synchronizers, which are not laid out in that mode. ``make pnr PNR_TOPS="..."``
names the tops instead, for example ``PNR_TOPS=cpt_top`` for the whole block
whatever its size. The run prints which tops it laid out.

A unit laid out alone takes its inputs at a fiftieth of the period after the
clock edge at the port, while its registers see that edge a clock-tree latency
later (about 150 ps), so most of its input bits need hold buffers. The
resizer stops at a fifth of the cell count by default, which the lookup front
end exceeds, so ``syn/pnr/hold_repair.tcl`` repeats the hold repair after the
clock tree without that limit. The smaller units also have more port bits
than one metal layer has tracks around their core (the shootdown engine, for
one), so pins are placed on M4 and M6 along the horizontal edges and on M5 and
M7 along the vertical ones.

Persist-ordering controller
---------------------------

``make pnr-persist`` runs the same rules on ``cpt_persist_top`` into
``build/pnr-persist/``. Only the block's own inputs change: the file list
``rtl/cpt_persist_top.f``, the SDC ``syn/cpt_persist_top.sdc``, the macro
named to the config (``PNR_MACROS``), the units used past 40,000 cells and the
gate-level testbenches. The config, the hold-repair hook, the sign-off script
and the report script are shared with the TLB. Synthesis of the current RTL gives
11,911 cells, so the controller is laid out whole. When its RTL changes, rerunning
``make pnr-persist`` redoes every step from synthesis on.

The data buffer holds one 144-bit beat (128 data bits and 16 strobes) per
slot position, 64 positions in all, split over three ``fakeregfile_64x64``
macros of 64 bits each. The top 48 bits of the third macro are written as
zero and never read. Each macro is 8.36 um by 28 um and is placed by the
flow's macro placer with a 2 um halo. The write mask of every macro is tied
high, so the router places one tie cell per mask pin.

In the netlist the egress drives ``mem_w`` straight from the macros' read
data, and the ingress writes ``l2_w`` straight into them, so both port budgets include a
macro pin. The macros' clock-to-output of 218 ps and setup of 50 ps leave room
for that inside the fifth of the period that the SDC gives the logic outside.

Most of the growth from synthesis to layout (11,911 to 17,574 cells) is hold
buffering, added by the resizer after the clock tree, by the hold-repair hook
and by the repair after global routing. The ports add to it, because an
input arrives a fiftieth of the period after the clock edge while the
registers see that edge a clock-tree latency later, as for the TLB's units.

Corners and timing
------------------

Both corners are timed in every step and in the final report:

======  =========================  =======================================
Corner  Libraries                  Checked for
======  =========================  =======================================
WC      SS, 0.63 V, 100 C (RVT)    setup and hold
BC      FF, 0.77 V, 25 C (RVT)     setup and hold
======  =========================  =======================================

Each macro has only a typical Liberty, so both corners take it. The final
report times the routed layout with extracted parasitics and a propagated
clock at 575 MHz (1,739 ps). The router is told to time every step after
synthesis as sign-off reads it, with wire coupling and a share on late data
above the plain library tables, and the figures in the README are that
reading. Timed by the plain tables alone, a layout shows more setup slack and
could pass there while failing at sign-off. Neither SDC has a timing
exception.

Checks
------

=========================  ==============================================  =======================================
Check                      How                                             Passes when
=========================  ==============================================  =======================================
routing                    unrouted signal nets counted in the database    none, and the router calls it routed
router DRC                 the detailed router's last violation count      0
setup, each corner         worst slack of every path group                 0 ps or more
hold, each corner          worst slack of every path group                 0 ps or more
equivalence                routed netlist against the RTL                  proved equal, control rule on
gate-level test            the synthesized block runs ``random``, seed 1   the test passes
reset from unknown         the synthesized block starts from X             every control output known
=========================  ==============================================  =======================================

``syn/pnr/signoff.tcl`` runs after the flow's final report and writes
``reports/asap7/TOP/base/6_signoff.rpt`` with the cell count, areas,
utilization, worst and total negative setup and hold slack per corner, and the
unrouted-net count, along with the worst paths of each corner beside it
(``6_signoff_setup_WC.rpt`` and the like). ``syn/pnr/report.py`` prints these
figures and the DRC count for each top, and fails on a missing report or
section and on any line it cannot read. Cells are the netlist's standard
cells after layout (buffers and clock tree included, taps, fillers and decaps
not), and utilization is cell and macro area over core area.

Equivalence is proved from the RTL file list with the ``CPT_ASAP7`` define,
with the synthesis hints, and with the macros compared at their pins. The
proof is one way: for every state that the netlist can power up in, the RTL
has a start state from which it gives the same outputs for every input
sequence, and an unknown of the RTL must hold for either value. Clock gates
that synthesis adds are read as the enables they replace. The TLB's proof
starts with ``rst_n`` and ``axi_rst_n`` low for two rising edges, the shortest
reset that the interface specification allows, because its synchronizer flops
have no reset pin and hold no defined value before a reset. Later resets of
either input are free inputs like any other. The controller's proof, and
that of a TLB unit laid out alone, whose resets arrive at its ports, start
from any state.

The equivalence checker's control rule is on. Each block has one clock, so
the exemption that the checker gives designs with several clocks does not
apply. The rule requires that the netlist's clocks pass only buffers and clock
gates and that every clear and preset comes from one input or from the last
flop of one reset synchronizer, and it looks for pulses on clocks, clears and
ports that the RTL does not have. The checker calls it a best-effort guard,
not a clock-domain crossing check.

The rule also needs every flop that drives a clear to have a register in the
RTL that stores the same value. The library describes every ASAP7 flop with a
clear, and the flops without one that synthesis picks here, as storing the
complement of the data input, so a synchronizer written as an ``always_ff``
block ends as flops that do not store what the RTL register stores. For that
reason ``cpt_reset_sync`` instantiates the library's flops when
``CPT_ASAP7`` is defined, as ``cpt_clock_gate`` instantiates the library's
clock gate, so that the RTL holds the same cells as the netlist. The result
"equal" in the README means this proof, under these conditions.

The gate-level tests run the synthesized netlist of the whole block, in
either layout mode, with the ASAP7 cell models (typical, RVT) and our own model
of the macro (``dv/gate/fakeram_256x128.sv`` for the TLB,
``dv/gate/fakeregfile_64x64.sv`` for the controller), without the cells'
timing checks, in four-state simulation. The top-level testbench runs against it
unchanged but for its replays, which probe units inside the block and are left
out of that build (``CPT_GATE_NETLIST``). ``dv/gate/tb_gate_reset.sv`` holds
both resets for 16 cycles with the inputs idle and checks from the second
reset cycle to 200 cycles after release that every control output is known.
The control outputs are the valids and readies of every port, ``fence_done``,
``pslverr`` and ``irq``. Payloads, including ``ring_out_start``, are qualified
by their valid and may stay unknown. The macro model gives X on its read data
after a write, so any logic that used it would show. ``make gate`` runs these
two alone.

For the controller, ``make gate-persist`` runs its own testbench's ``random``
test, seed 1, against the netlist, and ``dv/gate/tb_gate_persist_reset.sv``
holds ``rst_n`` low for 16 cycles and checks the same way. Its control outputs
are the valids and readies of every port, ``pready``, ``pslverr`` and ``irq``.
The testbench's bound checkers look inside the RTL units and are left out of
the gate-level build. The register-file model follows the pin list of the
macro's LEF and Liberty files (separate read and write clocks, enables and
addresses, a write mask, read data registered on ``rclk``). It gives X on its
read data in a cycle without a read and for a read of the word written on the
same edge, neither of which the Liberty file defines, and an unknown write
enable or address turns the words it might have written to X.

What is not run
---------------

- No DRC deck beyond the router's own rules, because the PDK has no sign-off
  deck for ASAP7, and no LVS.
- Antenna, slew, capacitance and fan-out reports are written by the flow
  (``drt_antennas.log``, ``6_finish.rpt``) but are not checked.
- The gate-level tests run on the synthesized netlist with zero delays, not
  on the routed netlist with back-annotated delays.

Results
-------

The figures are given in the README with the make target that measured them.
