.. ============================================================================
.. known_issues.rst : features not yet built and open limits
.. ============================================================================

==========================
Soundings-AMO Known Issues
==========================

1 Features Not Yet Built
========================

The features below are specified but not built. They follow the build order
of the requirements, in which the scrubber and the registers come last.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Patrol scrubber
     - Not built. ``scrub_valid`` of both pipelines is tied low, so no
       request of kind SCRUB and no patrol error event occurs.
   * - Error log and per-device counters
     - Not built. Error events are visible only on the ``err_*`` outputs of
       the pipelines (Interface Specification, 9.5).
   * - Error record FIFO
     - Not built, together with the error log.
   * - Threshold interrupt
     - Not built. ``irq`` is held low.
   * - Patrol, interrupt, threshold, record FIFO and counter registers
     - Not built. Their offsets answer as unmapped addresses with PSLVERR
       and PRDATA 0 (Interface Specification, 10.5).

2 Checks Not Yet Run
====================

The sign-off checks below have not been run.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Line, branch and cover-point coverage
     - Not run. The coverage target waits for every unit to run at the top
       level.
   * - Formal proofs
     - Not written and not run.
   * - Mutant table
     - Not drawn and not run.
   * - Synthesis, layout and equivalence
     - Not run. No synthesis, place and route or equivalence result exists.
   * - Tests of the review table
     - None of the tests named in the Design Review document is written.
   * - Latency and throughput targets
     - Not measured. The targets are those of the Interface Specification,
       section 12.

3 Limits Found by Reasoning
===========================

The limits below were found by working through the budgets. They are not
yet confirmed by a run.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Tracker entries at a long write completion
     - An RMW line holds its entry for about R + W + 12 cycles, so 128
       entries carry 0.5 lines per cycle only up to R + W of about 244. At
       R = 120 a write completion above about 124 cycles lowers the rate,
       because the early write-back watches free buffers and not free
       entries.
   * - Buffer margin at a 120-cycle read
     - 64 buffers held R + 5 cycles give 0.512 lines per cycle at R = 120,
       which leaves about 1.5 buffers for idle lines. A read latency above
       123 cycles lowers the rate below 0.5.
