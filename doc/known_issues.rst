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
The runs named were made on 2026-12-20, on the RTL of this revision.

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
       which is the full-size table. Tests that measure full-size latencies,
       rates and table limits were not run at reduced size.
   * - Scheduler ID width
     - ``snd_sched_if`` carries the scheduler ID in fields of ``ENTRY_W``
       bits, which is right only while ``SCH_ID_W``, ``ENTRY_W`` and
       ``WP_W`` are equal, as they are at full size and in the reduced
       engine. The size script refuses other values.
   * - Stimulus of ``rand_mixed_wl``
     - With ``+TABLE_FULL`` the test fails unless 128 writes are seen
       outstanding. On a new seed (7174) of a random sweep the stimulus
       reached only 122 and the test failed with no data, order or protocol
       error. The committed seed reaches 128. The goal is the stimulus's,
       not the engine's.
   * - Protocol models
     - Run outside CI by ``make model``, which needs the Debian package
       ``rumur``. The last run passed all six models in 462 s, on the
       previous revision. The models leave out what the Protocol Models
       document lists in sections 2 and 3.
   * - Equivalence of mutant M22
     - M22 survives its test and is proved equivalent on an 8-entry build of
       the entry table, which ``make mutants`` runs. A 32-entry build was
       proved once outside CI. The 128-entry build ran 42 minutes without an
       answer and is not proved. The proof assumes three facts about how the
       tracker uses the table, which are asserted in simulation but not
       proved (Mutants document, section 6.3).
   * - Cycle stamps of the two builds
     - ``make coverage`` compares the stamps of one directed test,
       ``cycle_stamps``. A test that draws its latencies, addresses or tags
       cannot be compared, because the random streams of the simulator and
       of Verilator differ. In the ``make test`` and ``make coverage`` runs
       of 2026-12-21, 73 of the 212 top-level tests that print a cycle
       count printed the same count in both builds. Every measured figure of
       the README was the same in both except the strict-mode count of
       ``meas_modes`` (14,025 and 12,870 cycles), whose hot lines are
       picked at random.
   * - Unit testbenches in the two builds
     - The unit testbenches were not changed. They count cycles with
       nonblocking increments, but their stimulus processes and monitors
       still wait on the same clock edge, and no check compares their
       stamps. 27 of the 92 unit tests printed the same output in both
       builds, ``pipe_rmw_mixed`` among them, and the others draw from the
       random stream.
   * - Testbench in the coverage build
     - Verilator gives a ``fork ... join_none`` process its own copy of an
       automatic variable that the process only reads, so a loop stopped by
       such a flag never stops there. The tests now use static flags.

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
