.. ============================================================================
.. known_issues.rst : open failures, unmet targets and checks not run
.. ============================================================================

==========================
Soundings-AMO Known Issues
==========================

Every feature of the Interface Specification is built and wired into
``snd_top``, the requester admission limits included, and every test of
``make test`` passes except the lines marked as known issues in sections 4
and 6, which run and do not count. The issues below are open.

1 Missed Targets
================

One figure of the vector reduce ops and one of the admission limits are
missed (below and section 6.1). The whole engine
with the admission limits and the held line meets 320 MHz at the ASAP7
slow corner with 10 ps to spare by the estimate of synthesis (``make
synth``). The estimate
of one path has moved by 20 ps to 25 ps between runs of equal logic, so a
change elsewhere in the engine can make it miss. Release 1.2 met it with
88 ps, and the run before its last change of the RTL missed it by 88 ps. The runs of
``make synth`` at full size since release 1.0 are listed in the Synthesis
and Timing document, sections 4.2 and 5.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - 320 MHz for the whole engine at full size, by the estimate of
       synthesis at the ASAP7 slow corner
     - Met with 10 ps to spare (``make synth`` on this revision, 766,424
       cells), on a path from the count of the read command queue of
       pipeline 1 into the read command register of its entry table. The
       revision before the held line met it with 5 ps, the first revision
       with the admission limits with 6 ps and release 1.3 with 5 ps,
       release 1.2 with 88 ps, and release 1.0 missed by 26 ps on the read
       pick.
   * - Each line buffer held at most 128 cycles from allocation to encoder
       capture, with one vector op per line at R = W = 120 (Interface
       Specification, section 15.6)
     - Missed by 2 cycles after two designs of the operand read. Best
       figure 130 cycles for a line whose fill finds a context free, at most
       135 over the lines of the steady state (``pipe_vec_hold``, a known
       issue of ``make test``). The vector op takes the 4 cycles of the
       plan from the line's arrival in its context to the encoder. The
       extra cycles lie between the allocation and the context, 126 against
       the 124 of the plan, and an integer op per line measures 129 on the
       same count (Line Pipeline document, section 12). The buffer itself
       is released as the line enters its context, after 126 cycles. The
       rate of 0.5 lines per cycle is met at 0.504 (``pipe_vec_rmw``).
   * - Vector targets at the ports
     - Measured by the ``meas_vec_*`` tests of ``dv/lists/vec.list``, whose
       figures are in the Test Plan, section 11.3. The buffer hold cannot
       be read at the ports (section 4.1). The pipeline figures are in the
       Line Pipeline document, section 12.

2 Checks Not Run or Partly Run
==============================

The checks below have not been run, or cover less than the whole design.
The layout, equivalence and gate-level runs named were made on the RTL of
this revision, with the minimum port delays of the Synthesis and Timing
document, section 2.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Layout
     - ``make pnr`` lays out the whole engine at reduced sizes (32 tracker
       entries, 32 buffers, 64 pool slots, 16 store entries of which
       vector ops may hold 12, 16 reorder slots, 32 write-pending slots,
       16-line retained line caches, 16-lane vector adders), not at full
       size. Its run on this revision passed: every net routed, no router
       DRC violation, setup and hold met at WC and BC, with 522.6 ps and
       38.9 ps at WC, port hold slacks of 14.4 ps or more, and no pin above
       the slew or capacitance limit at either corner (Synthesis and
       Timing, section 6.4).
   * - Slew in the layout
     - The worst slew of that run at WC is 59.05 ps inside the 320 ps
       limit. The reports of release 1.2's run, which had 2 pins above the
       limit, were not kept, so which step put them there is not known.
       Antenna violations are not counted by ``make pnr``, and the antenna
       logs of this run were not read.
   * - Equivalence of the routed netlist
     - ``make equiv`` proved the routed netlist (in 1,147 s) and the
       synthesized netlist (in 656 s) of the reduced engine of this
       revision equal to the RTL at the same sizes, and the routed netlist
       equal to the synthesized one register by register (in 19 s). The
       engine at full size, power connections and timing are not covered
       (Synthesis and Timing, section 7).
   * - Gate-level simulation
     - ``make gate`` passed all 9 tests of the gate list on the
       766,424-cell netlist of this revision, ``gate_admit`` with the
       admission limits on among them. No gate-level test builds a held
       line. Release 1.3 passed the other 8 on its 643,124-cell netlist:
       reset from an unknown state
       with idle and with unknown payload inputs, ``rand_mixed``,
       ``err_correctable`` and ``reset_mid`` of the top-level list,
       ``vec_smoke`` and a shortened ``vec_rand_shared`` of the vector
       list, and a random x8 run with mode writes and x8 device faults
       (Test Plan, section 8.2). The x8 run has the retained line cache on,
       and the testbench counted 79 hits of 296 lookups in it, taken from
       the observation point of the RTL copy beside the netlist. The other
       runs have the cache off, as after reset. The cells have zero delay and no
       clock tree, and the routed netlist is not simulated. The netlist does
       not keep the accept interface of the pipelines, so the reference
       model takes the arrival order from an RTL copy beside the netlist,
       whose outputs are compared with the netlist's in every cycle. No
       gate-level test runs patrol scrub or starts from a random state.
   * - Simulation of the reduced engine
     - The top-level testbench runs on the reduced include files, outside
       any make target. On release 1.1 it ran the 10 random tests of the
       top-level list at their list seeds with ``SCH_ID_W`` = 7 and 5-bit
       entry and write-pending indices. 9 passed. The tenth,
       ``rand_mixed_wl``, checks that 128 writes were outstanding, the
       full-size table, and saw 32 and 32. ``rand_axi``, ``rand_amo_hot``
       and ``rand_mixed`` also passed with ``SCH_ID_W`` = 6, and those three
       with ``meas_rmw_amo`` and ``meas_rmw_reads`` passed at full size with
       ``SCH_ID_W`` = 8. The testbench's ID wires stay 7 bits wide and meet
       another width through the port connection. Tests that measure
       full-size latencies, rates and table limits were not run at reduced
       size. ``rand_mixed_wl`` now holds write completions until 128 writes
       are outstanding, which the reduced engine cannot reach, so it is
       expected to end at the watchdog there. It has not been run at reduced
       size since the hold was added.
   * - Read command sent once
     - That a read command is never taken twice for an entry before its
       fill leaves the decoder is checked in simulation only
       (``a_rd_once`` of ``snd_entry_table_chk``). The entry table proof
       leaves context ends free of the fills, so it cannot state the
       property. That the command names a pending read with its entry's
       line and patrol flag, and is offered whenever a read is pending, is
       proved.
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
       ``rumur``. The full ``make model THREADS=2`` on this revision passed
       all fifteen runs in 2,388 s, on a shared host under ``nice``, with
       the slowest run at 306 s of its 1,800 s limit (Protocol Models
       document, section 5). ``make -C model counterexamples`` was not run
       in full on this revision, and the two counterexample runs of the
       stall rule VL-1 were run by their own targets. The models leave out
       what the Protocol Models document lists in sections 2 and 3. The
       cycle model holds the retained line cache only at cut-down sizes,
       split over three runs, and the wait bound of a served codeword is
       met there trivially. The vector adds are checked on one pipeline,
       with one line in the cycle model, a store of 2 entries and a limit
       of 1. The cycle model presents a stalled vector add in the first
       cycle with no other accept, and the bound of its wait, two
       pipelines and full sizes are not checked.
   * - Vector adds held at the limit
     - Both protocol models hold the rule of the RTL (VL-1) and find no
       deadlock and no lost or reordered request with it at their cut-down
       sizes, and the old rule deadlocks in both. At the top level
       ``vec_stall_limit``, ``vec_limit`` and the four ``vl1_*`` tests with
       their strict rows hold the limit or a full store and pass. No copy
       of the design without the rule was run, so no test was seen to end
       on the hang of the old rule. The rule is not proved at full size.
   * - Equivalence of the renamed tracker with release 1.0
     - ``make equiv-release`` proves the hazard tracker and the
       write-pending table equal to release 1.0 at the reduced sizes of
       ``make pnr``, and the write-pending table at full size. On the
       full-size tracker, equivalence checking found no relation between
       the renamed registers within 1,800 s and gave no answer (Tools
       document). The full-size evidence is a run outside the make targets:
       Yosys wrote both RTL versions as identical AIGER files, which ABC's
       ``dsec`` proved equivalent.
   * - Equivalence of mutant M22
     - M22 survives its test and is proved equivalent on an 8-entry build of
       the entry table, which ``make mutants`` runs. A 32-entry build was
       proved once outside CI. The 128-entry build ran 42 minutes without an
       answer and is not proved. The proof assumes three facts about how the
       tracker uses the table, which are asserted in simulation but not
       proved (Mutants document, section 6.3).
   * - Retained line cache proof
     - The proof of ``snd_retain_cache`` runs at 4 entries, and at 8 and 16
       entries ``abc pdr`` had not finished after 900 s.
   * - Mutant rows of the retained line cache
     - Five rows lie on new logic of the cache unit (M37, M38, M40, M42 and
       M45), six rows of the fifth draw on the cache lines that release 1.1
       added to the scheduler interface, the pipeline, the sequencer
       contexts and the registers (M50 to M55). The four rows of the seventh
       draw lie on the lookup and serve lines of the scheduler interface
       (M64 to M67) and are all killed. Those lines hold no data
       line that takes an operator, so the seventh draw is all control and
       the table holds 34 control and 30 data rows (Mutant Table, section
       2).
   * - Mutant rows M47, M48, M54 and M55
     - M47 is proved equivalent on a 4-entry build of the tracker only.
       The proof took 18 to 43 minutes with the proof script on a shared
       machine, and 528 s in the ``make mutants`` of the CI run on this
       revision, which passed it. The 8-entry build
       ran 75 minutes without an answer. M54 is proved equivalent on the
       retain write cut from the line pipeline with the wires that feed it
       free, not on the whole pipeline, and the script checks that the cut
       holds every reader of the faulted value. M48 and M55 are waived, the
       most that the table allows. M48 changes only the order of read
       commands in a corner after reset, which the Interface Specification
       leaves open, and M55 lies in a generate branch for a scheduler ID wider
       than the write-pending index, which no build elaborates (Mutant
       Table, sections 6.5 to 7).
   * - Equivalence of mutant M62
     - The proof of M62 assumes that the tracker sees no request in the
       first cycle after reset. The tracker checker asserts it in
       simulation, and it is not proved (Mutant Table, section 6.7).
   * - Cover points of the retained line cache
     - Four of the ten cover points of the cache are taken at the ports and
       observation points, not inside the cache: a served codeword that
       waits is taken as a read data return one or two cycles after a hit,
       and a retain write, a patrol read of a retained line and a poisoned
       codeword written while the line is retained are inferred from the
       traffic (Test Plan).
   * - Reference model and retained lines that DRAM lost
     - The reference model follows a line whose DRAM copy became
       uncorrectable while the cache may hold it. A served read starts from
       the retained line, a DRAM read from the raw data, and a patrol read
       shown as repaired at the observation point from the retained line
       (Test Plan, section 1). ``retain_patrol``, ``retain_repair`` and
       ``rand_retain_repair`` pass on their list seeds (145, 150 and 320)
       on the RTL with the repair, and ``rand_retain_repair`` also passed
       on seeds 1, 2 and 4 to 8. It failed on seed 3, which failed 6 DRAM
       copies at random and 18 at a scrub, read 6 of them from DRAM and
       repaired none. In the one case examined, 23 other lines of the
       pipeline were written or served between the line's last use and its
       check, more than the 16 entries, so the line was most likely
       replaced. A missed repair cannot be ruled out at the ports, because
       no port shows what the cache holds. The random test
       therefore checks every repair it sees, but not that every patrol
       read of a held line is repaired. That is checked by the two directed
       tests, where the cache contents are known. Which residency a request
       belongs to is not seen either. The model takes a request accepted
       after the previous residency started and not yet answered as one of
       the new residency, and accepts either expectation for such a read
       accepted before the new residency started. An atomic in that window
       has no such allowance. It is answered within a few cycles in these
       tests, and none was found in the wrong residency in the runs above.
   * - Turnover of hot lines in the cache
     - A hot line hit again after each write-back turns over once every
       137 cycles at a 120-cycle write completion, 17 cycles more than W,
       where the budget N / (W + 12) of the plan allows 12.
       ``meas_retain_rate`` measured 0.117 lines per cycle per pipeline
       against 0.121 for 16 lines. The budget is the plan's, not a target
       of the requirements, so the test prints the figure and does not fail
       on it.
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
   * - Device faults under a retained line
     - A read served by the retained line cache shows no DRAM error, so a
       device fault in the DRAM copy of a retained line is seen only by
       patrol scrub or after the line leaves the cache. A patrol read that
       finds the copy uncorrectable while the cache holds the line repairs
       it from the cache, and one that finds it after the line has left
       the cache leaves it uncorrectable (section 14.4).
   * - Retain writes
     - A retain write is dropped when a write-back enters the encoder in the
       cycle after the context ends, so a hot clean line is not always
       retained (section 14.3).
   * - Latency with every write-pending slot busy
     - A line that fills while all 128 slots of its pipeline are busy waits
       for the oldest write completion. Section 12.2 bounds the wait by that
       completion, not by a figure. ``wp_full_latency`` measured 756 cycles
       at a 1,000-cycle write completion.

4 Vector Reduce Atomics
=======================

4.1 Failing tests
-----------------

The tests below fail and are marked ``xfail`` in ``dv/lists/vec.list``, so
that they run in ``make test`` and do not fail it.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test
     - Stimulus
     - Expected
     - Seen
   * - ``meas_vec_rmw``
     - 1,200 vector ops, one per line on pipeline 0, VFADD32 and VFADDBF16
       in turn, R = W = 120, 200 read and write credits, MODE and WB_DELAY
       at reset values
     - Each line buffer held at most 128 cycles from allocation to encoder
       capture (Interface Specification, section 15.6), read at the ports
       as the span from the line's read command to its write command
     - At most 134 cycles (136 before the READY candidate was held) for all
       lines accepted in the steady state.
       The rate is met at 0.50 lines per cycle, and the peak of vector ops
       accepted and not answered is 67
   * - ``meas_vec_rmw_fadd``
     - The same run with one binary32 FADD per line
     - The same span
     - At most 135 cycles (137 before the READY candidate was held) for all
       lines of the steady state
   * - ``pipe_vec_hold``
     - 2,000 vector ops, one per line, at the pipeline, R = W = 120
     - Each line held at most 128 cycles from the allocation of its buffer
       to the cycle the encoder takes it
     - At most 135 cycles (137 before the READY candidate was held) for
       the lines captured between the 200th and the 1,800th write

A vector op's span is one cycle shorter than that of a scalar FP add. The span at the ports
differs from the hold by the cycles from encoder capture to the write
command, less those from allocation to the read command, and the ports show
neither. ``pipe_vec_hold`` counts the hold itself at the pipeline. From
acceptance to the write command the worst line took 138 cycles.

4.2 Checks partly run
---------------------

The checks below cover less than the plan of the vector ops asks for.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Store entries held by vector ops
     - The testbench counts vector ops accepted and not yet answered, per
       pipeline, which can exceed the entries held by the one or two cycles
       from retirement to response. ``c_vec_held_96`` and the peaks of the
       Test Plan, section 11.3, use that count. The count of the tracker
       itself is checked only by the bound checkers of the pipeline.
   * - Lane classes at the top level
     - The cover points ``c_vec_lane_*`` take the lane classes from the
       reference model when a vector op is accepted, because the lanes of a
       line are not visible at the ports.
   * - A vector op behind an FP add in flight
     - ``vec_scalar_mix`` and ``vec_scalar_mix_strict`` send a vector op
       straight behind a binary32 FADD of one lane of the same line, on a
       fill and on the buffered line, and the results are compared with the
       reference model. Whether they hit ``c_pipe_vec_behind_fadd`` of the
       pipeline was not measured, because ``make coverage`` was not run on
       this revision, so the test plan names that point for the pipeline
       tests only.
   * - Scalar bound behind the limit
     - The bound of the ``vec_stall`` tests is built from sections 12.2 and
       15.5 with c = 3 and s = 3 and 5 cycles for the other pipeline's
       intake. The specification gives no bound for a scalar atomic held
       back at the atomic port, so that term is the testbench's.
   * - Store limit in random traffic
     - ``vec_limit`` and ``vec_limit_strict`` reach the limit of 96 entries
       in random traffic on both pipelines, among scalar atomics and AXI
       partial and full writes on shared lines, on the list seeds and on
       seeds 101 to 105. They count vector ops accepted and not yet
       answered (above), hold ``amo_rsp_ready`` high, and limit write
       bursts to four beats so that queued writes do not fill the store
       first. They do not check the wait bound of the Interface
       Specification, section 15.5, and the random tests of the other
       lists still stay below the limit. Poisoned lines and served reads do
       not meet the limit in any random test.
   * - Read commands in the worst-case latency
     - The write-back row of the Interface Specification, section 12.2,
       gives the 4 cycles from a write completion to the re-read command
       that the RTL takes, and the ``vl1_*`` and ``reread_wb`` tests fail
       when the command or its data comes later. The cycles from a
       write-back decision to its write command, 5 for an IDLE line and 3
       for a context end, were read from internal signals in one run of
       each ``reread_wb`` row outside the lists. No test checks them,
       because the decision is not seen at the ports.


5 ECC Mode for x8 RDIMMs
========================

5.1 Limits
----------

The limits below are stated in the Interface Specification, sections 16.4
and 16.6. No test of the x8 mode fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Reason
   * - Faults of both nibbles of one x8 device
     - Two symbol errors in one codeword cannot be told from one error at a
       third position. Without a mark, 2.67 to 5.33% of the single-beat
       errors of both nibbles of an x8 device are CORRECTED on a healthy
       nibble, and demand scrub writes the wrong data back (case 1). The
       single-DQ condition halves this rate and does not remove it, so the
       failing case of review row X8-4 is itself still miscorrected.
       ``make ecc-sweep`` measures every class.
   * - A dead x8 device on a line of repeated data
     - A device stuck at one value on a line whose eight codewords carry
       the same data is miscorrected in 3.11% of the cases (case 2), so the
       failure of a whole x8 device is detected except in that case.
   * - Errors under a mark on another x8 device
     - 0.39% to 1.28% of the faults of both nibbles of one device are
       CORRECTED on a marked nibble of another device with wrong data
       (case 3).
   * - Counters after a mode change
     - A write of ECC_X8 changes no counter, so counters 0 to 4 of each
       subchannel keep the counts of the old geometry until software
       clears them.

5.2 Checks partly run
---------------------

The checks below cover less than the plan of the x8 mode asks for.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Fault sweep
     - ``make ecc-sweep`` enumerates the one-bit, one-DQ, single-beat,
       one-codeword and stuck-device classes of every x8 device in full,
       and takes the other classes as fixed-seed samples of 30,000 or
       60,000 faults per device, so their fractions are those of the
       samples. The sweep decodes with the project's own model of the
       rules, and reedsolo and galois build and check the code. The RTL
       decoder is checked on 4,536 vectors, 1,672 of them in x8 mode, among
       them samples of each stated case, not on the whole sweep.
   * - Proof of the record mode
     - The error log proof shows the mode of a record only as it arrives
       in an empty FIFO. That every record further back keeps its mode is
       checked in simulation (``a_record_mode``), because the proof cannot
       name the record memory.
   * - Decoder checks and cover points
     - The checker's rule that a lone x8 correction lies on one DQ cannot
       see a correction on a check device, which leaves the line
       unchanged. The ten cover points of the x8 decode are bound to
       internal signals of the decoder's stage 2.
   * - Random x8 traffic
     - The random rows draw only faults that are not miscorrected, so the
       stated cases of the Interface Specification, section 16.6, are met
       in the directed and unit tests only. The rows that change the mode
       in mid-traffic draw only faults that decode the same in both modes.
       An error event of a fill within 8 cycles of a mode or mark change is
       optional in the checks, so a missing one there is not seen. The
       model and the RTL read the same generated poison table, which the
       model checks for S0, S1 and its devices at the start of each run.
   * - Directed x8 tests
     - ``x8_poison_fault`` restores the DRAM copy before every read and
       marks only nibbles of the failed device. ``x8_mode_offsets``
       relies on a fixed scheduler latency and fails when a write misses
       its offset. No copy of the design with a planted fault was run
       against the top-level x8 tests. The mutant rows M72 to M79 of the
       new lines are killed by the unit tests.

6 Requester Admission Limits
============================

6.1 Missed target and failing tests
-----------------------------------

The tests below are marked as known issues in their lists. They run in
every ``make test`` and do not count.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - State
   * - ``admit_victims_misses``: victims within 16 cycles of presentation
       beside an aggressor missing on distinct lines at LINES 32, and no
       victim line written back early (Interface Specification, section
       17.12)
     - Missed after two attempts. Worst victim 130 cycles at the list seed,
       3 of 384 above 16, and one victim line written back early. The line
       ended its context 9 cycles after its last request, and its save found
       no free buffer in a bank whose write port the aggressor's fills left
       free, so it was written back (Line Pipeline document, section 5.4),
       and the next victim atomic to it waited for the re-read. Loading of
       READY lines in entry order whatever their class is the other cause:
       the aggressor's fills that find no free context wait READY ahead of a
       victim's buffered line. Both attempts loaded READY lines round-robin
       by class. The first also lost a save in the same way. The second
       brought the pipe test ``pipe_class_lines`` within 8 cycles of
       acceptance against 14, but with the class turns moving in every
       cycle it made ``admit_victims_yield`` miss its bound by 124 cycles,
       and with turns on loads by 7, so it was not taken. A save that waits
       up to 31 cycles for a bank write port removed the early write-back
       in that attempt, and was not taken because the bounds of the
       Interface Specification do not yet count the wait. The best figure
       seen is 16 cycles with no early write-back at the list seed (18 and
       21 cycles at seeds 7102 and 7101, with one early write-back at 7101),
       on the revision before the READY candidate was held. The victims now
       take their two lines in turn, and the test fails a victim line
       written back by its idle timer as a fault of its own stimulus. The
       130 cycles reported before came from such a line.
   * - ``pipe_class_lines``
     - The pipe test of the same case: worst victim 32 cycles after
       acceptance against 14 (25 before the READY candidate was held),
       30 LINES refusals and no victim line written back.
   * - ``ready_two_aggr``, ``ready_two_aggr_one``,
       ``ready_two_aggr_one_wb``
     - Victims beside two aggressor classes at LINES 24: worst victim 56
       cycles against 16, and 130 cycles with 2 victim lines written back
       early in the row of one op a line, for the reasons above. At seed 24
       a victim line is written back about 10 cycles after its request.
   * - ``ready_two_aggr_56``
     - The LINES limits sum to 56, which leaves 8 buffers free, below the 10
       at which idle lines are written back early, so victim lines are
       written back early. The Interface Specification promises no early
       write-back only up to a sum of 54 (section 17.6), and the row is kept
       to show the mark.
   * - ``pipe_lines_idle``
     - A class at its LINES limit waits for its own entries to be freed, and
       no rule frees them sooner. With its two entries on idle dirty lines
       at WB_DELAY 30,000, its next miss was answered after 30,050 cycles
       against the test's bound of 600. A proposed rule writes the idle lines
       of a class whose intake waits at LINES back at once, as in section
       11.2 of the Interface Specification, and needs a class tag on each
       line buffer.
   * - ``pipe_lines_busy``
     - A line of a class at LINES 1 kept busy by AXI partial writes in
       strict mode holds the class until they stop: its next miss was
       answered after 11,337 cycles. The entry keeps its class until it is
       freed (Interface Specification, section 17.6), so the specification
       allows it. Counting an entry against its class only while it holds
       an op of the class would end it.
   * - ``ready_class_fair``
     - Two classes keep many lines READY on pipeline 0. With the READY
       candidate held, the worst READY wait of a line head is 28 cycles and
       every op is inside the test's bound, and the test's own check that a
       line waited for a context fails the same way as ``ready_fair``.
   * - ``ready_fair``, ``ready_fair_ri``
     - Twelve lines wait READY beside four hot lines that yield after 64
       ops. With the READY candidate held until it is loaded, every waiting
       line is answered within 12 cycles of its fill, far inside the
       test's bound, so the test's own check that some line waited for a
       context (at least 64 cycles) fails. The stimulus needs hot lines
       whose turns have just begun when the lines arrive.
   * - ``meas_vec_rmw``, ``meas_vec_rmw_fadd``, ``pipe_vec_hold``
     - As listed in the sections of the vector reduce ops. Holding the
       READY candidate moved their line hold from 136 and 137 cycles to 134
       and 135.

The tests ``admit_victims_yield``, ``yield_burst_8`` and ``yield_burst_16``
failed the bound of section 17.7 until the READY candidate was held: the
READY pick's pointer moved on in every cycle, also in cycles with no free
context, so a waiting line could be passed over by any number of loads.
The candidate now stays until it is loaded and the pointer moves only when
a new candidate is taken, which ``f_et_ready_turn``, ``f_et_ready_hold``
and ``f_et_ready_candidate`` prove. The three pass, with the bound counted
over every line that holds ops during the wait, and
``admit_victims_yield`` passes in the simulator at seeds 1 to 6. The
coverage build was not run on them after the change. With YIELD_OPS 64
the worst victim of ``admit_victims_yield_reset`` fell from 790 to 556
cycles and its mean rose from 65 to 117.

``admit_rand_retain_strict`` counts in ``make test`` and passes in the
simulator at its list seed and at seeds 701 to 706 and 1001 to 1003. It
fails in the coverage build at its list seed, so it is listed in
``dv/coverage/known_failures.txt`` and runs there without counting. In that
build the fence phase on class 0 began at cycle 307, and none of its four
requests was taken in the 20,000 cycles that the phase allows, so no
request was fenced and the row failed its own stimulus checks. A request
was held in the input register in 20,717 of the run's 24,402 cycles, and no
reference model, admission or assertion check failed. An earlier trace at
this seed found a class at LINES 1 whose only entry was kept busy by 164
AXI requests, the case of ``pipe_lines_busy``. That trace was not repeated
on this revision. The row passed in the coverage build at seeds 701 and 702
on the revision before the READY candidate was held, and those seeds have
not been run in the coverage build since.

6.2 Checks not run or partly run
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Layout and equivalence
     - ``make pnr``, ``make equiv`` and ``make gate`` passed on the RTL of
       this revision (section 2, and Synthesis and Timing document,
       sections 6.4 and 7.1). Release 1.4 is not tagged.
   * - CI of this revision
     - ``.ci/run`` ran on a clean clone of commit 739d380, with an empty
       HOME and CI set. ``make lint``, ``make test`` (588 passed, 0 failed,
       16 known issues), ``make ecc-sweep``, ``make elab``, ``make formal``
       (126 of 126 in 19 tasks) and ``make mutants`` (74 killed, 9 proved
       equivalent, 2 waived, 0 open, exit 0) passed. ``make coverage``
       reached 99.9% of lines and 99.8% of branches and all 163 cover
       points of the plan, and failed on four rows of the coverage build:
       ``sched_if_credits``, ``sched_if_credits_s2`` and
       ``sched_if_random_init``, whose testbench queued a read taken in a
       process that Verilator ran after the check of a read served in the
       same cycle, and ``held_rand_writes`` (section 7). The testbench was
       mended and the three rows pass in both builds, and
       ``held_rand_writes`` is listed in ``dv/coverage/known_failures.txt``.
       ``make coverage`` then ran again on a clean clone of commit 87a12d6
       and exited 0: 604 tests of 22 testbenches, 99.9% of lines, 99.8% of
       branches, and the cycle stamps of both builds equal.
   * - Proof of the admission unit
     - ``dv/formal/snd_admit.sby`` proves its 13 properties and 4
       strengthening invariants for every reachable state, by k-induction
       at depth 2 in 231 s (``make formal
       FORMAL_SBY=dv/formal/snd_admit.sby``). It does so at 4 requesters
       and 3-bit counts, with the full 4 places per class intake and 32-bit
       held counters. At 8 requesters and 4-bit counts the induction step
       had not finished at 600 s, so the 256 requesters and 11-bit counts
       of the engine are not proved. The invariants tie the unit's counts,
       effective classes, intake places and fence flags to the shadow state
       of the wrapper, and no assertion in simulation checks them.
   * - Mutants of the tenth and eleventh draws
     - M82 is killed by the new test ``pipe_class_wait`` and by the new
       class count checker ``snd_entry_class_chk``. M80, M81 and M84 are
       proved equivalent on an 8-entry build of the entry table only, under
       ten facts of the tracker's use of the table that the checker asserts
       in simulation only. M86 is proved under the assumption that the
       admission unit answers equal requester numbers alike. M22, M80 and
       M81 were proved again after the READY candidate was held, and M84's
       proof was not run again on that RTL before ``make mutants``. The
       eleventh draw has three rows (M88 to M90), because the other new
       lines of this revision take no operator or were only moved, and all
       three are killed. A turn that yields in folding mode and is never
       made hot is caught by ``pipe_hot_retain2_yield1`` with 3 hits to
       spare in a probe outside the table, and no row covers it.
   * - Protocol models
     - The five new runs passed, four of them only with a limit of 1,800 s
       on a loaded machine, so ``make model`` with its 300 s limit can stop
       them. The models leave out fenced classes and DECERR, writes of the
       limits and of ENABLE, the second pipeline, YIELD_OPS other than 1,
       reset, more than two classes and intakes of more than one place. The
       other earlier runs were not run again (Protocol Models document).
   * - Cover points inferred at the ports
     - ``c_admit_lines_refused`` and ``c_admit_yield`` are taken from port
       and pipe signals, so a class short of another resource counts as a
       LINES refusal. The wait of a held fenced or illegal request for the
       DECERR queue was never seen.

6.3 Limits and weak points
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Reason
   * - READY lines of all classes share the context load
     - The limits keep one class's misses from holding another class's
       requests at the port, the intakes and the tracker, but a burst of
       fills of one class that finds no free context still waits READY in
       entry order ahead of another class's buffered lines (section 6.1).
   * - A save can lose its bank to a fill
     - Allocations take bank 0 first, so once it is full the misses and
       their fills use bank 1. A context end whose only free buffers lie in
       the bank that a fill writes in that cycle writes its dirty line back
       instead of saving it, which is an early write-back of a line with no
       request waiting (section 6.1).
   * - A class at its LINES limit
     - Waits until one of its own entries is freed. Idle dirty lines of the
       class hold it for up to WB_DELAY cycles, and a line kept busy by AXI
       requests holds it until they stop (``pipe_lines_idle``,
       ``pipe_lines_busy``). A LINES limit bounds occupancy only while the
       class's own lines drain.
   * - Follow pick of the top-level upstream
     - The upstream that follows ``amo_req_admit`` runs as a process of its
       own in ``tb_amo.svh``, against the rule of the Test Plan that a
       monitor is called from the cycle loop. Every top-level random test
       therefore draws another stream at its list seed than in release 1.3
       (the strict total of ``meas_modes`` is 14,021 cycles against 14,025).
       The 24 test blocks added to ``tb_dispatch.svh`` for this feature
       also come ahead of the testbench's main initial block and move its
       stream. With the pick called from the cycle loop, on the revision
       before the READY candidate was held, ``meas_modes`` gave 14,025
       again, 371 of 372 counted rows of the top-level lists passed, and
       ``rand_x8_repair`` missed its own stimulus check (no patrol read
       repaired a copy at seed 524). That change is not in this revision.
   * - YIELD_OPS lowered in mid-turn
     - The contexts count the ops they take, so after a lowering up to 3
       ops already fetched into a context still issue before its turn ends.
   * - File sizes
     - ``snd_pipe.v`` holds 1,007 lines of logic (lines that are neither
       blank nor a comment alone), still past the 600 lines at which a unit
       is split. The class intakes were moved to ``snd_class_intake.v`` and
       the other intakes, the source arbiter and the presented request to
       ``snd_source_arb.v``. What is left is mostly the port list and the
       wiring of the tracker, the sequencer and the other units.
       ``snd_regs.v`` holds 513 after its admission registers were moved to
       ``snd_regs_admit.v``. ``snd_hazard_tracker.v``, ``snd_entry_table.v``
       and ``snd_top.v`` are past the limit too and were not split.

7 Lines Held in Reorder Slots
=============================

A corrected lone read that finds neither a context nor a buffer keeps its
line in its reorder buffer slot (Interface Specification, section 9.3). The
points below are open.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - State
   * - Layout, equivalence and gate-level simulation
     - Run on this RTL (section 2). No gate-level test builds a held line.
   * - Timing
     - The read-back adds a select to the fill data beside that of a
       repaired patrol fill, a zero mask on the served codeword and a term
       in the R issue of each reorder buffer. ``make synth`` of this
       revision meets 320 MHz with 10 ps by its estimate, with none of them
       on its latest path.
   * - Cases without a test
     - No test checks that a held line takes the next buffer ahead of new
       misses, the one-cycle wait of an R beat in a read-back cycle at the
       ports, a held line with the retained line cache on, or a reset while a
       line is held. The AXI unit tests reach read-backs before and after the
       R beat and reorder buffers full of kept slots.
   * - Reorder slots held
     - A held line keeps its slot until its pipeline gives it a buffer, so
       with write credits withheld up to 80 held lines can hold every slot
       of a pipeline and stop its AXI reads until credits return. The AR
       rate of ``meas_axi_ports`` is measured with no held line.
   * - ``held_rand_writes`` in the coverage build
     - At its list seed the coverage build's random stream gave 9 corrected
       fills of read-only residencies at a pipeline with 72 or more dirty
       lines waiting, against the 10 that the row asks of its own stimulus,
       so it fails there and is listed in ``dv/coverage/known_failures.txt``.
       No other check failed. It passes in the simulator with 20.
   * - Proofs
     - The AXI proof of the kept slot is bounded (10 cycles, 2 slots). The
       equivalence proofs of the mutants (M19, M22, M47, M54, M62, M80,
       M81, M84 and M86) passed again on this RTL in ``make mutants`` of the
       CI run (section 6.2), with the new inputs of the entry table left
       unconnected in their miters, where they are not read.

