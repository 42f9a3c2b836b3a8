Formal proofs
=============

The proofs cover the race between a walk's fill and a shootdown, which random
simulation reaches only rarely. Each harness in ``formal/`` instantiates the
RTL, drives every input freely except for the rules listed below, and states
the properties as immediate assertions, because Yosys takes no temporal
operators. The same properties run in simulation as concurrent SVA in the
bound checkers. ``make formal`` runs the TLB's three SymbiYosys jobs
(``walker``, ``shootdown`` and ``fill_race``) side by side with the
persist-ordering controller's ``persist_order``, which
doc/persist_architecture.rst describes, and fails on anything but a pass, so a
counterexample, an induction that does not close, an error or the wall-clock
limit all fail it.

Sizes and abstractions
----------------------

The walk count, slot count and epoch width are package constants, so the
proofs run at full size: four walks, eight front-end slots and a 16-bit epoch.
We make the model smaller by cutting both walk caches (their hit outputs are
free every cycle) and by leaving page-table data, AXI errors, the context
snapshot and the command fields free. Clock-gated registers are turned into
enabled registers by ``formalff -declockgate``, which keeps their behaviour.

The harnesses assume the following of the inputs:

* Reset is asserted in the first cycle and never again.
* Memory returns only a read that a walk has issued and not yet been answered.
* A walk request names a translated regime (S, VS, G or VS+G).
* Fewer than 2^16 bumps happen while one walk attempt or one queued fill
  waits, so the epoch compare cannot alias. The walker checker asserts the
  same limit in simulation (``a_no_wrap``).
* The page TLB and range TLB answer a shootdown request once, and only after
  taking it.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 22 18 30

   * - Property
     - Harness and assertion
     - Checker assertion
     - Engine and result
   * - 1. A page-TLB fill handshake carries the current epoch, never happens in
       a bump cycle, and never comes from a walk attempt that was live at a
       bump
     - ``walker``: ``a_fill_epoch``, ``a_fill_not_old``
     - ``a_fill_epoch``, ``a_fill_not_old``
     - smtbmc yices, k-induction, proved
   * - 2. A walk marked by a covering bump never answers in that attempt, and
       a mark in the answer's cycle wins
     - ``walker``: ``a_marked_silent``
     - ``a_marked_silent``
     - smtbmc yices, k-induction, proved
   * - 3. A walk-cache fill has the current epoch, no bump in its cycle, and
       comes from an attempt started after the last bump
     - ``walker``: ``a_wc_fill_epoch``, ``a_wc_fill_not_old``
     - ``a_fill_current``, ``a_wc_fill_not_old``
     - smtbmc yices, k-induction, proved
   * - 4. The engine holds the front end from the cycle after the accept to
       the done, raises the L1 invalidate only once every slot pending at
       the bump has left ``lookup_sd_resp_pending``, and finishes only after
       the page-TLB done, the range-TLB done and both L1 acknowledges
     - ``shootdown``: ``a_hold``, ``a_l1_after_drain``, ``a_done_after_all``
     - ``a_hold_covers``, ``a_l1_after_drain``, ``a_done_after_both``
     - abc pdr, proved
   * - 5. Once a command is done, the page-TLB row holds no entry from a walk
       attempt that was live at its bump
     - ``fill_race``: ``a_done_row_clean``, ``a_row_fill_fresh``
     - ``a_done_row_clean``, ``a_row_fill_fresh``
     - smtbmc bitwuzla, k-induction, proved

The walker harness coverage rule is written again from the command table of
the interface, not taken from the RTL. The ghost flags of properties 1, 3 and
5 follow walk attempts and the queued fill, not epochs, so they also catch an
epoch that is copied wrongly. The walker checker got ``a_fill_not_old`` and
``a_wc_fill_not_old`` for this purpose.

Property 5 runs in simulation over the real page TLB, in
``cpt_fill_race_checker``, which is bound to ``cpt_top`` and so runs in every
top-level test. It keeps a ghost flag per walk attempt (set by a bump while the
attempt is live), one for the queued fill, and one per SRAM row of each way and
per 1 GiB entry. An entry's flag is written whenever the page TLB writes that
row or entry, and is set if the data comes from an attempt that was live at a
bump, or if the write happens in a bump cycle. ``a_done_row_clean`` requires
that no valid entry carries the flag in the cycle a command is done, and
``a_row_fill_fresh`` that no fill handshake offers such data. The entry flags
follow the array writes, not the handshake, so a page TLB that writes data the
walker has withdrawn is caught as well.

The ``fill_race`` harness joins the walker harness (with its rules and
assertions), the shootdown engine and a one-row page TLB. Every command
clears the row, and an invalidate takes the row ahead of a fill in the same
cycle, as the page TLB does.

Engines and run time
--------------------

The walker and ``fill_race`` proofs use k-induction with a few helper
invariants, which are proved along with the properties (the ``h_`` assertions:
owed reads match the wait state, a ghost mark implies the walker's own mark,
a walk's epoch is current exactly when no bump has passed its attempt, the
probe and issue-lock registers point at a walk in the matching state, and an
old page-TLB row lives only until the engine's first apply cycle). abc pdr was
still at frame 5 on the walker harness after 140 s and was stopped, and yices
had not decided the ``fill_race`` induction step after six, while bitwuzla decides it
in seconds. The depth in the ``.sby`` files is the induction length (12 for
``walker``, 10 for ``fill_race``), not a bound on the result.

.. list-table:: ``make formal`` on eight cores
   :header-rows: 1

   * - Job
     - Engine
     - Result
     - Time
   * - ``walker``
     - smtbmc yices, k = 12
     - proved
     - 11 s
   * - ``shootdown``
     - abc pdr
     - proved
     - 1 s
   * - ``fill_race``
     - smtbmc bitwuzla, k = 10
     - proved
     - 14 s
   * - ``persist_order``
     - smtbmc bitwuzla, k = 6
     - proved
     - 62 s

The four jobs run in parallel, so the target takes as long as
``persist_order``. The times are those of one run on a machine that was also
running synthesis.

Each proof was checked against deliberate faults in a copy of the RTL (a fill
offered in a bump cycle or with a stale epoch, an answer that ignores a mark
in its own cycle, a walk-cache fill in a bump cycle, a start that takes the
old epoch, an L1 invalidate raised before the drain, completion without the
L1 acknowledges or without one of them, completion without the page-TLB done,
a hold that ends early, and an engine that skips its apply step). Every fault
failed its proof, all with a counterexample except the missing page-TLB done
in ``fill_race``, where the induction step no longer closes.

The simulation checker of property 5 was run on two deliberate faults in a
copy of the RTL, with the top-level tests ``walk_race`` (150 repetitions) and
``shootdown_random``, seed 1, in the simulator. A page TLB that writes its
fill slot even when the walker has withdrawn the fill fired
``a_done_row_clean`` in both tests, with no wrong response. In ``walk_race``
nothing else fired, and in ``shootdown_random`` the page-TLB checker's
``a_alloc_only_on_fill`` fired as well. A fill queue that offers stale fills
fired ``a_row_fill_fresh`` and ``a_done_row_clean``, together with the walker
checker's ``a_fill_not_old`` and ``a_fill_stable``.

What the proofs leave out
-------------------------

* Resets after the first cycle. Reset under traffic is left to simulation.
* Walk-cache contents. Their hits are free, so a walk may take any cached
  path, but the caches' own lookup and invalidation are not proved here.
* The lookup front end. ``lookup_sd_idle`` and ``lookup_sd_resp_pending`` are
  free inputs, so the proofs rely on the lookup checker for their meaning.
* The real page TLB, the 1 GiB array and the range TLB. The one-row stand-in
  drops its entry on every command, so the match rules are not checked. The
  simulation checker of property 5 covers the real page TLB and 1 GiB array,
  but not the range TLB.
* Range-walker fills, the ring node and the L1 TLBs.
* Epoch wrap, which the input rules exclude.
