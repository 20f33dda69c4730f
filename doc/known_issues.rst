.. ============================================================================
.. known_issues.rst : open failures, unmet targets and checks not run
.. ============================================================================

==========================
Soundings-AMO Known Issues
==========================

Every feature of the Interface Specification is built and wired into
``snd_top``. The issues below are open. Each test named here runs in
``make test`` and is marked as a known issue in its list, so it does not fail
the run.

1 Failing Tests and Missed Targets
==================================

The tests below fail against the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``rmw_fadd``, ``rmw_fadd_ri``
     - One FP64 add per line on one pipeline at a 120-cycle read and a
       120-cycle write completion reaches 0.40 lines per cycle against the
       requirement's 0.5. A line holds its tracker entry from the miss until
       its write completes (289 cycles on average here), so the 128 entries
       run out before the 64 buffers do. A write-pending table that frees
       the entry once the write is issued is the planned fix.
   * - ``meas_rmw_reads``, ``meas_rmw_reads_ri``, ``pipe_rmw_mixed``
     - Lone reads beside an RMW stream take tracker entries, so the RMW rate
       falls to 0.26 to 0.43 lines per cycle. The Interface Specification
       (section 12.4) says reads add to the RMW rate; that holds for the
       buffers only. Same cause and fix as above.
   * - ``hit_while_hot``, ``hit_while_hot_ri``
     - A hit atomic beside one to three replaying hot lines that include
       FP adds responds one cycle (once two) after the bound of the
       Interface Specification, section 12.2. The bound does not count FP
       results of other contexts that share the response queue. Hits beside
       integer-only hot lines meet the bound.

2 Checks Not Run or Not Met
===========================

The sign-off checks below are not run in CI or have not met their target.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Line, branch and cover-point coverage
     - Not in CI. The Verilator build of the top-level testbench takes four
       to five minutes and the coverage target and its exclusions are still
       being written, so no coverage figure is claimed.
   * - Formal proofs
     - Not in CI. No SymbiYosys proof is in the repository yet.
   * - Protocol models
     - Not in the repository. The message and cycle models of the ordering
       protocol are not finished, so ``make model`` has nothing to run.
   * - Synthesis of the whole engine
     - Fails. Synthesis stops at the 4,608-bit next-pointer array of the op
       pool, above the 4,096-bit limit for arrays built from flops. With the
       limit raised for one run, the engine missed 320 MHz by 172 ps by the
       estimate of synthesis (Synthesis and Timing, sections 4.2 and 5). The
       worst path runs from the write store's free list into the free-buffer
       count. Every unit meets 320 MHz on its own (``make synth-units``).
   * - Layout, equivalence and gate-level simulation
     - Not run. The settings of the open flow are written but have not been
       run.
   * - Mutants
     - Seven of the 30 mutants (M10, M11, M17, M19, M22, M23 and M29) survived
       their first run (``make mutants``), all in the line pipeline. They are
       listed as open with the mutant table and need new tests or proofs of
       equivalence. The other 23 are killed.

3 Limits Found by Reasoning
===========================

The limits below come from the code or the budgets, not from a failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Reason
   * - Poisoned line and a device error proportional to the poison constants
     - An error of K_j times alpha^q / (alpha^p + alpha^q) on position p in
       every codeword of a poisoned line decodes as corrected on position q.
       No poison pattern of a distance-3 code avoids every such error. A
       uniform value, a stuck DQ or a dead device cannot produce it
       (Interface Specification, section 8.5).
   * - Buffer margin at a 120-cycle read
     - 64 buffers held R + 5 cycles give 0.512 lines per cycle at R = 120.
       A read latency above 123 cycles lowers the rate below 0.5.
   * - Reset to PREADY
     - PREADY is the reset input gated combinationally, so that the APB port
       answers in the first cycle after reset. The path from ``rst_n`` to
       ``apb_pready`` is timed as a data path.
   * - Early write-back by free entries
     - Idle dirty lines are also written back early when fewer than 8
       tracker entries are free. The Interface Specification, section 11.2,
       names only the buffer watermark. Only write-back timing changes.
   * - Patrol position read
     - PATROL_POS is read in two halves without a snapshot, so a read can
       mix two positions when the walk crosses a 2^32-line boundary.
