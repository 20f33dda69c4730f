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
   * - 320 MHz for the whole engine at full size, by the estimate of
       synthesis at the ASAP7 slow corner
     - Missed by 26 ps (``make synth`` on this revision). The best figure,
       5 ps to spare, came from ``make synth`` on the accept-path change
       alone, before the change to the FP adder and the scheduler interface
       was merged. The latest path now runs from the read picker of the
       entry table through the 128-way read of the picked line into the
       read command register of the scheduler interface. The accept path,
       216 ps short in the previous revision, has 11 ps to spare. The
       reduced engine that ``make pnr`` lays out meets the clock at both
       corners after routing. Figures and the suggested changes are in the
       Synthesis and Timing document, sections 4.2 and 5.

2 Checks Not Run or Partly Run
==============================

The checks below have not been run, or cover less than the whole design.
The runs named were made on the RTL of this revision, on 2026-12-20, and
those of ``rand_mixed_wl`` on 2026-12-21.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Layout
     - ``make pnr`` lays out the whole engine at reduced sizes (32 tracker
       entries, 32 buffers, 64 pool slots, 16 reorder slots, 32
       write-pending slots), not at full size. Its last run passed: every net
       routed, no router DRC violation, and setup and hold met at WC and BC
       (Synthesis and Timing, section 6.4).
   * - Equivalence of the routed netlist
     - ``make equiv`` proved the routed and the synthesized netlists of the
       reduced engine equal to the RTL at the same sizes, and the routed
       netlist equal to the synthesized one register by register. The engine
       at full size, power connections and timing are not covered
       (Synthesis and Timing, section 7).
   * - Gate-level simulation
     - ``make synth gate`` passed all 5 tests of the gate list on the
       527,423-cell netlist of this revision: reset from an unknown state
       with idle and with unknown payload inputs, and ``rand_mixed``,
       ``err_correctable`` and ``reset_mid`` of the top-level list. The
       cells have zero delay and no clock tree, and the routed netlist is
       not simulated. The netlist does not keep the accept interface of the
       pipelines, so the reference model takes the arrival order from an RTL
       copy beside the netlist, whose outputs are compared with the
       netlist's in every cycle. No gate-level test runs patrol scrub or
       starts from a random state.
   * - Simulation of the reduced engine
     - The top-level testbench runs on the reduced include files, outside
       any make target. 9 of 10 random tests on their list seeds passed. The
       tenth, ``rand_mixed_wl``, checks that 128 writes were outstanding,
       which is the full-size table. It now also holds write completions
       until then. At reduced size 128 cannot be reached, so the test is
       expected to end at the watchdog, as a copy of it that held
       completions for 129 writes did at full size. It has not been run at
       reduced size since the hold was added. Tests that measure full-size
       latencies, rates and table limits were not run at reduced size.
   * - Scheduler ID width
     - ``snd_sched_if`` carries the scheduler ID in fields of ``ENTRY_W``
       bits, which is right only while ``SCH_ID_W``, ``ENTRY_W`` and
       ``WP_W`` are equal, as they are at full size and in the reduced
       engine. The size script refuses other values.
   * - Seeds of ``rand_mixed_wl``
     - The scheduler model holds write completions until 128 writes are
       outstanding on each subchannel, and the test fails unless both
       subchannels reach 128. It passes on its list seed (111). It was also
       run on seeds 101 to 120 and on 7174, which had reached only 122 and
       115 before the hold, by
       ``make test TESTS=rand_mixed_wl SEEDS='101-120 7174'``. All 21 runs
       passed, and each subchannel reached 128 between cycles 440 and 705,
       long before the last request was issued (after cycle 4,450). CI runs
       the list seed only.
   * - Protocol models
     - Run outside CI by ``make model``, which needs the Debian package
       ``rumur``. The last run passed all ten models in 1,715 s with two
       verifier threads, and every counterexample run ended on its error.
       The models leave out what the Protocol Models document lists in
       sections 2 and 3. The cycle model holds the retained line cache only
       at cut-down sizes, split over three runs, and the wait bound of a
       served codeword is met there trivially. The models found four points
       that the specification leaves open (Protocol Models document,
       section 5.2), among them a store entry read and written in one cycle,
       which only the least recently used order at full size rules out.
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
