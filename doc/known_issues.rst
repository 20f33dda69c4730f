.. ============================================================================
.. known_issues.rst : open failures, unmet targets and checks not run
.. ============================================================================

==========================
Soundings-AMO Known Issues
==========================

Every feature of the Interface Specification is built and wired into
``snd_top``, and every test of ``make test`` passes. The issues below are
open.

1 Missed Targets
================

The target below is missed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - 320 MHz for the whole engine at the ASAP7 slow corner
     - Missed by 216 ps by the estimate of synthesis on the tree as
       landed (``make synth``, release settings, no array refused). The best
       of the six whole-engine runs made while the timing fixes went in was
       85 ps short. The worst path runs from the buffer free mask of buffer
       control through the buffer grant (a fan-out of 134) and the context
       load to a context's count of unfetched ops. The accept decision also
       reaches the free lists, context fetch pointers, entry fields and
       buffer owners in its own cycle, so closing the clock needs the accept
       path of the pipeline split over two cycles. Every unit meets 320 MHz
       on its own (``make synth-units``). Figures are in the Synthesis and
       Timing document.

2 Checks Not Run or Partly Run
==============================

The checks below have not been run, or cover less than the whole design.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Layout, equivalence of the routed netlist, gate-level simulation
     - Not run. They wait for the whole engine to meet the clock in
       synthesis. The settings of the open flow in ``syn/`` are written but
       have not been run, and ``make pnr`` does not exist yet.
   * - Protocol models
     - Run outside CI by ``make model``, which needs the Debian package
       ``rumur``. The last run passed all six models in 462 s. The models
       leave out what the Protocol Models document lists in sections 2 and 3.
   * - Equivalence of mutant M22
     - M22 survives its test and is proved equivalent on an 8-entry build of
       the entry table, which ``make mutants`` runs. A 32-entry build was
       proved once outside CI. The 128-entry build ran 42 minutes without an
       answer and is not proved. The proof assumes three facts about how the
       tracker uses the table, which are asserted in simulation but not
       proved (Mutants document, section 6.3).
   * - Testbench in the coverage build
     - Verilator gives a ``fork ... join_none`` process its own copy of an
       automatic variable that the process only reads, so a loop stopped by
       such a flag never stops there. The tests now use static flags. Cycle
       stamps of the coverage build are one cycle lower than those of
       ``make test`` with the same operation counts, and the cause has not
       been looked into.

3 Limits
========

The limits below come from the code or the budgets, not from a failing test.
Each is stated in the Interface Specification where a user would look for
it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Reason
   * - Poisoned line and a device error proportional to the poison constants
     - No poison pattern of a distance-3 code avoids every such error. The
       condition, and why a uniform value, a stuck DQ and a stuck device on
       a uniform line cannot produce it, are in section 8.5.
   * - Buffer margin at a 120-cycle read
     - 64 buffers held R + 5 cycles give 0.512 lines per cycle at R = 120,
       so a read latency above 123 cycles lowers the RMW rate below 0.5
       (section 12.4).
   * - Write-backs without write credits
     - A written-back line stays in the engine until its write command is
       sent. With no write credit, at most 4 codewords and the lines of the
       four contexts wait per pipeline, and queued ops stop until credits
       return (section 6.3).
   * - Latency with every write-pending slot busy
     - A line that fills while all 128 slots of its pipeline are busy waits
       for the oldest write completion. Section 12.2 bounds the wait by that
       completion, not by a figure. ``wp_full_latency`` measured 756 cycles
       at a 1,000-cycle write completion.
