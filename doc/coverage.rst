Coverage
========

Line and branch coverage of the shipped RTL is measured with Verilator by
``make coverage``, for each of the two blocks on its own. The TLB's shipped RTL
is every file directly in ``rtl/``, and the persist-ordering controller's is
every file directly in ``rtl/persist/``. The checkers in ``rtl/checkers/`` and
``rtl/persist/checkers/`` and the testbenches are built and run but not
counted. The target is 90% of the line points and 90% of the branch points of
each block, in total over its files.

How it is measured
------------------

Every testbench that ``make test`` runs in Verilator is built again in
``build/coverage/`` with the options of ``make test`` plus ``--coverage-line``
and ``--coverage-user``. These are the unit testbenches (``dv/unit/*/tb.f``),
the top-level testbench (``dv/tb/tb.f``), the 16-node ring testbench
(``dv/ring16/tb.f``) and the controller's testbench (``dv/persist/tb.f``).
Every run of ``make test`` is then repeated once, with the same seed, plusargs
and random register start. The runs are taken from the same lists
(``dv/unit/units.list``, ``dv/tests.list``, ``dv/ring16/tests.list`` and
``dv/persist/tests.list``), so a test added there is measured without a change
here. The simulator's own runs are not repeated, because it counts no coverage.

The coverage data of the passing runs is merged with ``verilator_coverage
--write``, and ``dv/coverage/report.py`` reads the merged file. Verilator gives
one line point per block of statements and one branch point per arm of each
``if`` and ``?:``. Points are merged by source position, so a point counts as
covered when any run reaches it in any instance. A line reached only by a unit
testbench therefore counts as covered, even where the top-level tests never
reach it. The reset synchronizer and clock-gate wrappers are TLB files that
the controller also instantiates, so the controller's runs count toward them.

``make coverage`` fails in each of these cases:

* the line or branch figure of either block is below 90%,
* a build or a run fails, unless the run's test is listed in
  ``dv/known_failures.list``,
* the merged data has a record that cannot be read,
* a shipped RTL file is in no testbench's file list,
* an exclusion matches no point, or a run reaches a point that is excluded.

A failing run of a listed test is reported as a known failure, as in ``make
test``, and its data is left out of the figures. Known failures still run in
both targets, so without this rule each of them would also fail ``make
coverage``.

Besides the tables below, the target writes these files:

======================================  =========================================
File                                    Contents
======================================  =========================================
``build/coverage/report.txt``           figures per file and block, cover points
``build/coverage/uncovered.txt``        every uncovered point, as file and line
``build/coverage/annotated/``           sources annotated by ``verilator_coverage``
``build/coverage/runs/``                log, result and coverage data of each run
======================================  =========================================

Results
-------

The figures below were measured by ``make coverage`` in a CI run (``bash .ci/run``)
on a clean clone of the current design: 12 builds and 143 runs. Every run
passed, and all 42 cover points of the checkers were hit.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Block
     - Lines
     - Branches
   * - TLB (``rtl/*.sv``)
     - 100.0% (597/597)
     - 99.5% (662/665)
   * - Controller (``rtl/persist/*.sv``)
     - 100.0% (205/205)
     - 100.0% (282/282)

The three TLB branches not taken are in ``cpt_range_walker.sv``, and 3 TLB
branch points are excluded (see below). Every line and branch point of the
controller was reached, with no exclusion. The files of each block:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``cpt_axi_read.sv``
     - 100.0% (17/17)
     - 100.0% (24/24)
   * - ``cpt_clock_gate.sv``
     - 100.0% (1/1)
     - 100.0% (2/2)
   * - ``cpt_context_table.sv``
     - 100.0% (25/25)
     - 100.0% (34/34)
   * - ``cpt_fill_queue.sv``
     - 100.0% (8/8)
     - 100.0% (4/4)
   * - ``cpt_giga_array.sv``
     - 100.0% (21/21)
     - 100.0% (18/18)
   * - ``cpt_lookup.sv``
     - 100.0% (32/32)
     - 100.0% (34/34)
   * - ``cpt_lookup_slots.sv``
     - 100.0% (47/47)
     - 100.0% (46/46)
   * - ``cpt_page_tlb.sv``
     - 100.0% (21/21)
     - 100.0% (27/27)
   * - ``cpt_page_tlb_inv.sv``
     - 100.0% (29/29)
     - 100.0% (22/22)
   * - ``cpt_page_tlb_inv_match.sv``
     - 100.0% (12/12)
     - 100.0% (4/4)
   * - ``cpt_page_tlb_valid.sv``
     - 100.0% (9/9)
     - 100.0% (10/10)
   * - ``cpt_page_walker.sv``
     - 100.0% (42/42)
     - 100.0% (68/68)
   * - ``cpt_pkg.sv``
     - no points
     - no points
   * - ``cpt_plru_tree.sv``
     - 100.0% (7/7)
     - 100.0% (6/6)
   * - ``cpt_ram_1rw.sv``
     - 100.0% (5/5)
     - 100.0% (4/4)
   * - ``cpt_range_grange.sv``
     - 100.0% (14/14)
     - 100.0% (14/14)
   * - ``cpt_range_node_decode.sv``
     - 100.0% (10/10)
     - 100.0% (20/20)
   * - ``cpt_range_tlb.sv``
     - 100.0% (37/37)
     - 100.0% (20/20)
   * - ``cpt_range_walker.sv``
     - 100.0% (70/70)
     - 95.8% (69/72)
   * - ``cpt_regs.sv``
     - 100.0% (38/38)
     - 100.0% (44/44)
   * - ``cpt_reset_sync.sv``
     - 100.0% (2/2)
     - 100.0% (2/2)
   * - ``cpt_ring_node.sv``
     - 100.0% (39/39)
     - 100.0% (46/46)
   * - ``cpt_ring_rx.sv``
     - 100.0% (8/8)
     - 100.0% (12/12)
   * - ``cpt_shootdown.sv``
     - 100.0% (31/31)
     - 100.0% (50/50)
   * - ``cpt_top.sv``
     - no points
     - no points
   * - ``cpt_walk_cache.sv``
     - 100.0% (26/26)
     - 100.0% (26/26)
   * - ``cpt_walk_probe.sv``
     - 100.0% (10/10)
     - 100.0% (22/22)
   * - ``cpt_walk_step.sv``
     - 100.0% (36/36)
     - 100.0% (34/34)
   * - ``persist/cpt_persist_buffer.sv``
     - 100.0% (4/4)
     - 100.0% (4/4)
   * - ``persist/cpt_persist_egress.sv``
     - 100.0% (9/9)
     - 100.0% (36/36)
   * - ``persist/cpt_persist_epoch.sv``
     - 100.0% (67/67)
     - 100.0% (80/80)
   * - ``persist/cpt_persist_ingress.sv``
     - 100.0% (18/18)
     - 100.0% (14/14)
   * - ``persist/cpt_persist_pkg.sv``
     - no points
     - no points
   * - ``persist/cpt_persist_regs.sv``
     - 100.0% (36/36)
     - 100.0% (68/68)
   * - ``persist/cpt_persist_slots.sv``
     - 100.0% (43/43)
     - 100.0% (40/40)
   * - ``persist/cpt_persist_top.sv``
     - no points
     - no points
   * - ``persist/cpt_persist_trackers.sv``
     - 100.0% (28/28)
     - 100.0% (40/40)

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions``, outside the RTL, with one
line per entry: the file, a line or range with an optional point kind
(``76:if``, for example), and the reason. Only points that no run can reach
are excluded, and the target fails when a run reaches one, so an exclusion that
has drifted onto other code is found. The controller has no exclusions.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - ``cpt_page_tlb.sv`` lines 79, 88 and 96, the ``if`` arm
     - The way helpers are called with a constant way index from generate
       loops. Verilator folds the call and records 0 for the taken ``if`` arm,
       although way 3 is used on every 2 MiB fill and compare. A small case
       (a function with ``if (way == 3)`` called from a four-way generate)
       shows the same count of 0 for an arm that was taken.

What is not measured
--------------------

Verilator places no coverage points in package functions, so the permission
checks in ``cpt_pkg.sv`` (``stage1_denied``, ``gstage_denied`` and
``check_result``) are not measured. ``cpt_top.sv`` and ``cpt_persist_top.sv``
hold only instances and continuous assignments, which carry no line or branch
points, and ``cpt_persist_pkg.sv`` holds only types and constants. The ASAP7
branch of the controller's data-buffer wrapper (``CPT_ASAP7``) is not compiled
in simulation, so only its behavioral branch is measured. Toggle, expression
and FSM coverage are not collected.

Cover points
------------

The ``cover property`` statements of the checkers are counted from the same
merged data, where Verilator records them as user points. A statement inside a
generate loop is recorded once for all its copies. The report lists every
statement with its count, marks each one that no run reached, and lists as
"not built" a statement whose checker no testbench compiles. Cover points that
are not hit are reported but do not fail the target.

In the run above, all 42 statements were hit, 26 in the TLB's checkers
and 16 in the controller's:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Checker
     - Cover points
   * - ``cpt_axi_read_checker``
     - ``c_orphan_drop``, ``c_interleave``
   * - ``cpt_fill_race_checker``
     - ``c_fill_at_bump``
   * - ``cpt_page_tlb_checker``
     - ``c_fill_dedup``, ``c_split_cleared``, ``c_fill_after_block``
   * - ``cpt_page_tlb_valid_checker``
     - ``c_change_meets_clear``
   * - ``cpt_page_walker_checker``
     - ``c_restart``, ``c_second_attempt``, ``c_probe_overlap``,
       ``c_fill_write_dropped``, ``c_s1_hit``, ``c_g_hit``, ``c_replay``,
       ``c_mark_at_answer``, ``c_join``, ``c_fill_withdrawn``
   * - ``cpt_range_walker_checker``
     - ``c_fill_vsg``, ``c_fill_withdrawn``, ``c_error_axi``,
       ``c_error_depth``
   * - ``cpt_shootdown_bound_checker``
     - ``c_response_late``, ``c_invalidate_late``
   * - ``cpt_shootdown_checker``
     - ``c_both_sources``, ``c_drain_wait``, ``c_acks_together``
   * - ``cpt_persist_egress_checker``
     - ``c_trackers_full``, ``c_w_back_to_back``
   * - ``cpt_persist_epoch_checker``
     - ``c_answer_waits_behind_older``, ``c_queue_full``, ``c_hold_barrier``
   * - ``cpt_persist_ingress_checker``
     - ``c_aw_ahead_of_w``, ``c_malformed_long``
   * - ``cpt_persist_regs_checker``
     - ``c_unexpected_and_failure``
   * - ``cpt_persist_slots_checker``
     - ``c_local_pick``, ``c_pick_replaced``, ``c_withheld_replaced``,
       ``c_all_taken``
   * - ``cpt_persist_top_checker``
     - ``c_unexpected_b``
   * - ``cpt_persist_trackers_checker``
     - ``c_trackers_full``, ``c_expiry_with_b``, ``c_unexpected_b``

The checkers of the context table, lookup, range TLB, walk cache, ring node
and registers have no cover statements.
