.. ============================================================================
.. test_plan.rst : features, corner cases, tests and cover points
.. ============================================================================

=======================
Soundings-AMO Test Plan
=======================

1 Verification
==============

The engine is verified at the top level by ``tb_top``, which drives the AXI4
slave, the atomic port and the APB port, models the scheduler and the DRAM of
both subchannels with injected errors, and predicts every response and every
DRAM write with a transaction-level reference model. The hardest units have
testbenches of their own in ``dv/unit``. Bound checkers in ``dv/checkers``
carry the assertions of every unit and run in each test that binds them.

Each test is one line of a list in ``dv/lists``, with its testbench, seed and
plusargs. ``make test`` runs every list in the simulator. ``make coverage``
runs the same lines in Verilator with coverage and reports the figures of
section 6.

The retained line cache is disabled after reset, as in the engine. A top-level
line with ``+RETAIN=1`` enables it in the common setup of every test, and again
after each reset the test applies, with MIN_OPS from ``+RETAIN_MIN_OPS``
(2 when not given). ``+HOT_SET`` sets the number of hot lines of the random
pools. The testbench takes the served reads from the observation point of
each pipeline (Interface Specification, section 14.6). A served read starts
a residency without a read command, is predicted CLEAN or POISON from the
codeword last written for its line, and expects no error event. In every
cycle the testbench checks that no served read and no read command start one
residency, that a served read finds no DRAM operation of its line and no
DRAM read of its ID outstanding, and that every lookup that missed reaches
the scheduler with its line and ID. A test that enabled the cache compares
RETAIN_LOOKUPn and RETAIN_HITn with the monitor at its end.

The scheduler model can fail two devices of the stored codeword of an idle
line, so that every DRAM read of it is uncorrectable until the line is
written again. A line whose DRAM copy failed this way, or by an
uncorrectable error the model put in on a read, has two first values in
the reference model: the line as the engine last wrote or retained it,
which a served read starts from, and the raw data of the failed codeword,
which a DRAM read starts from. At each start of a residency of such a line
the model applies the requests of that residency again on the value of its
source. A request accepted before the previous residency started, or a read
or atomic answered before the new one started, is left as it was. A read
accepted between the two starts and not yet answered may belong to either
residency, so its beat is taken as correct when it matches either
expectation. A patrol read shown as repaired at the observation point
(``ret_repair_valid``, Interface Specification, section 14.6) must come with
the uncorrectable patrol event of its line, and its residency is then
applied again on the retained line, so that its write-back must carry that
line. At the end of a test a line whose DRAM copy is still failed must hold
the failed codeword.

In x8 mode the reference model decodes every fill by the rules of the
Interface Specification, section 16, and predicts the status, data and
device of each line from them. The testbench holds MODE.ECC_X8 as it last
wrote it. A fill whose read data return lies within 8 cycles of a write that
changed the mode may be decoded under either mode, as for a mark change, so
its error event is optional and a missing one is not detected there. The
register model logs every event with its mode, and counts a CORRECTED event
only when that mode equals MODE.ECC_X8 held in the event's cycle. The model
takes the poison shares from the generated constant table, and every run
first checks that they give the poison signature in each codeword and lie in
three different x8 devices, two of them data devices. Because the engine uses
the same table, a share that is wrong but meets these checks is not seen by
the top-level tests.

The scheduler model injects faults of one x8 device: any subset of its eight
DQs stuck at 0 or at 1, or random flips on them in chosen beats. A fault can
be drawn at random for a read, persist on one line or on every line of a
subchannel, or hit the next read of one line only. A read through a fault
that decodes to the stored line is returned as it is. An uncorrectable
outcome is kept in the DRAM copy, as for the other fault kinds, only where
the fill's epoch is known, and the read is otherwise returned without the
fault and counted as skipped. A miscorrection is drawn again and never
returned, so the random tests never see one of the cases of section 16.6.
While the mode is written in mid-traffic, a fault is used only when it
decodes to the same line in both modes, and a read whose fault was chosen
under the other mode fails the test if its outcome differs.

The random tests take the x8 settings from the plusargs listed below. Rates
are per thousand DRAM reads.

.. list-table:: x8 plusargs of the top-level testbench
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Effect
   * - ``+ECC_X8=1``
     - MODE.ECC_X8 set before the test starts and after each reset
   * - ``+X8_FLIP=N``
     - MODE.ECC_X8 written to its other value every N/2 to 3N/2 cycles while
       the test runs
   * - ``+ERR_X8=N``
     - Rate of random x8 device faults
   * - ``+X8_DEVICE=J``
     - Random x8 device faults on x8 device J only
   * - ``+X8_PERSIST=N``
     - Rate of reads that leave a random x8 device fault on their line for
       the rest of the run
   * - ``+X8_SUB=S``, ``+X8_SUB_DEVICE=J``, ``+X8_SUB_DQS=H``,
       ``+X8_SUB_KIND=K``, ``+X8_SUB_BEATS=B``, ``+X8_SUB_RATE=N``
     - A fault on every line of subchannel S: the DQs of x8 device J in the
       hexadecimal mask H, stuck at 0 (K = 0), stuck at 1 (K = 1) or
       flipping (K = 2), in the beats of the hexadecimal mask B (all when
       not given), on a rate of N reads (every read when not given). While
       it is set, the other random faults are not drawn in that subchannel
   * - ``+X8_LOG=N``, ``+X8_THRESHOLD=T``
     - CE_THRESHOLD set to T (2 when not given) and both interrupt causes
       enabled, then every N/2 to 3N/2 cycles records popped, counters read
       or IRQ_STATUS read and cleared, each read checked by the register
       monitor

2 Coverage Measurement
======================

2.1 Line and branch coverage
----------------------------

Every testbench is built once with ``--coverage-line`` and
``--coverage-user``, and every test runs with the name, seed and plusargs of
its list line. A list line with ``random_init=MODULE`` runs with Verilator's
random start state for the whole model, as the coverage build cannot limit it
to one module. The data of the tests that pass are merged with
``verilator_coverage``. Tests marked as known issues run, but their data are
not merged.

Points are summed over instances, parameter sets and testbenches, so a line
counts as run when any instance ran it. The two figures are defined as
follows:

* A line is a source line inside a statement block that Verilator counts (a
  procedural block, or an arm of an ``if`` or ``case``). It is covered when
  every block that holds it ran. Continuous assignments without a
  conditional operator have no line of their own.
* A branch is one arm of an ``if``, ``else if``, ``else`` or ``case``
  (including the implicit ``else`` of an ``if`` without one) or one side of a
  conditional operator. It is covered when it was taken.

The target of the requirements is 90% of the RTL's lines and 90% of its
branches, taken over the whole RTL. The report also lists each file and marks
the files below 90%. The run fails when either total is below the target,
when a test fails, when a testbench does not build, or when a section of the
report is missing. The uncovered lines and branches are written to
``uncovered.txt`` in the build folder.

2.2 Exclusions
--------------

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line, each with
the file or module that holds the code, its kind, the text of the lines it
applies to and a written reason. Code is named by its file or module and its
text, never by a line number, so an exclusion still applies when the RTL is
split into more files or reformatted. An exclusion without a reason, or one
that matches no point, fails the run. The exclusions in use are listed below.

=========================  =====  ==============================================
File or module             Kind   Reason
=========================  =====  ==============================================
``rtl/include/snd_gf.vh``  all    The field functions are called only in
                                  localparam expressions of the encoder, the
                                  decoder and the constant multiplier, so they
                                  run at elaboration and never in simulation.
=========================  =====  ==============================================

2.3 Cover points
----------------

The cover points of sections 3, 4 and 5 are ``cover property`` statements in two
bound modules: ``snd_top_cov`` at the ports of ``snd_top`` and
``snd_pipe_cov`` inside each ``snd_pipe``. Both run in the simulator and in
the coverage build. The coverage run reads the count of every cover point
named in this document from the merged data, and a point that is missing or
never hit fails the run.

The lane points of the vector FP adder (section 10) are in
``snd_vec_fp_add_cov``, bound into ``snd_vec_fp_add``. Each is hit by an op
presented to the adder in which at least one lane is of its class. The class
is found from the exact sum of the lane's operands, taken as integers in
units of the least subnormal, so a tie or an overflow is known without the
adder's result.

The x8 decode points (``c_dec_x8_*``) are in ``snd_ecc_decoder_cov``, bound
into every ``snd_ecc_decoder``, and sample the decoder's status stage for
codewords that entered in x8 mode. A point with ``marked`` in its name counts
lines decoded under a valid mark. ``c_dec_x8_lone_accepted`` and
``c_dec_x8_lone_rejected`` count unmarked lines with exactly one codeword that
is not clean and points at a position, CORRECTED because its error value lies
on one DQ, or UE because it does not.

The points of the retained line cache (``c_ret_*``) are taken in
``snd_top_cov`` from the scheduler ports, the APB writes of RETAIN_CTRL, the
accept interfaces and the cache observation points, without signals inside
the cache, so some of them are defined from what the ports show:

* ``c_ret_served_wait`` is a read data return of a pipeline one or two
  cycles after a served read of the same pipeline was looked up.
* ``c_ret_retain_write`` is a served read of a line whose last DRAM command
  was a read other than a patrol read, so that the cache can only have taken
  the line by a retain write.
* ``c_ret_patrol_retained`` and ``c_ret_poison_retained`` take a line as
  retained when its last read other than a patrol read was served and
  ENABLE has stayed set since.
* A read is taken as a patrol read when every request accepted for its line
  since the line's previous read was a scrub.

2.4 Formal proofs
-----------------

The tables, queues, arbiters and counters that simulation reaches least
often at their limits are also proved with SymbiYosys by ``make formal``, at
the small sizes and with the assumptions given in the Soundings-AMO Formal
Proofs document, sections 2 and 3. Every proved property has a concurrent
counterpart in a bound checker, so it is checked at full size in every test
that binds the checker. The following is proved:

* At most one tracker entry holds a line, an entry whose line has a write in
  flight waits in WB_WAIT on that write, and no line has a read and a write
  in flight at once (entry table with the write-pending table).
* Every write-pending slot, op pool slot and write data store entry is handed
  out only while free and freed exactly once, and no two write-pending slots
  hold one line.
* A queue walk in the op pool follows the links made at enqueue and returns
  each op's payload, the flop FIFO keeps its order, and read beats of one ID
  leave the reorder buffer in the order they were given slots (bounded to
  10 cycles).
* Every round-robin arbiter and wide pick serves a held request within N-1
  grants to others.
* The read command of the entry table, registered a cycle ahead, names an
  entry whose read is pending, with its line and patrol flag, and is offered
  whenever a read is pending.
* The retained line cache holds at most one valid entry per line, never
  reads and writes one store entry in a cycle, and returns on a hit the
  codeword last written for the line.
* The admission unit keeps every count equal to its admissions less its
  responses, moves a requester's effective class only at count zero, sets
  every admit bit by the rule of the Interface Specification, section 17.3,
  and admits only below the limits in force (bounded to 10 cycles).

Not proved are the full sizes, the per-ID read order beyond its bound, the
accept, fill, context and write-back decisions of the hazard tracker (whose
obligations are assumed and checked in simulation) and a bound on the wait
for a context. The Formal Proofs document, section 5, gives the reasons.

2.5 Cycle stamps
----------------

The coverage build and the simulator must see the same cycles in a test.
The cycle loop of ``tb_top`` samples the ports and runs the monitors at each
rising edge, then raises the event ``cycle_done``. The tests wait on that
event rather than on the edge, read the ports only through the values that
the loop sampled, and drive them with nonblocking assignments. A test that
waited on the edge itself ran before or after the loop as the simulator
chose, and so read a cycle count and monitor state that differed by one
cycle between the two builds.

A monitor that a test needs is a function called by the cycle loop, not a
process of its own. In the simulator each static process of ``tb_top``
takes its random seed in the order of declaration, so a process declared
ahead of the tests changes what every random test draws at its list seed.
Two such monitors of the retained line cache tests moved the strict figure
of ``meas_modes`` from 14,025 to 14,218 cycles until they were moved into
the loop.

``make coverage`` checks this with ``cycle_stamps``, whose lines, IDs, tags
and latencies are fixed, so that no draw of the random stream decides a
cycle. The random streams of the two simulators differ, so a test that
draws its latencies or addresses cannot be compared. After the coverage run
the test runs again in the simulator. The check fails unless both runs pass
and print the same stamp lines: the test's own (``STAMP``), the reference
model's under ``+VERBOSE`` and the cycle count of the summary. It also fails
when the coverage run did not run the test.

3 Features
==========

The features of the Interface Specification are listed below with the test
that covers each and its cover point. The test named is one that hits the
point. Random tests hit most points as well.

.. list-table:: Features, tests and cover points
   :header-rows: 1
   :widths: 34 12 24 30

   * - Feature
     - Section
     - Test
     - Cover point
   * - INCR, WRAP and FIXED read bursts
     - 5.1
     - ``rand_axi``
     - ``c_axi_ar_incr``, ``c_axi_ar_wrap``, ``c_axi_ar_fixed``
   * - INCR, WRAP and FIXED write bursts
     - 5.1
     - ``rand_axi``
     - ``c_axi_aw_incr``, ``c_axi_aw_wrap``, ``c_axi_aw_fixed``
   * - Narrow beats and unaligned starts
     - 5.1
     - ``rand_axi``
     - ``c_axi_ar_narrow``, ``c_axi_aw_narrow``, ``c_axi_aw_unaligned``
   * - Bursts of 16 beats and more
     - 5.1
     - ``long_bursts``
     - ``c_axi_ar_long``, ``c_axi_aw_long``
   * - Full and partial write beats, a beat without strobes
     - 5.2
     - ``rand_axi``
     - ``c_axi_w_full``, ``c_axi_w_partial``, ``c_axi_w_no_strobe``
   * - R beats of different IDs interleaved
     - 5.3
     - ``rand_axi``
     - ``c_axi_r_interleave``
   * - RREADY and BREADY held low
     - 5.4
     - ``backpressure``
     - ``c_axi_r_stall``, ``c_axi_b_stall``
   * - Exclusive access executed as normal
     - 5.5
     - ``rand_axi``
     - ``c_axi_lock``
   * - Every atomic op
     - 4.1
     - ``rand_mixed``
     - ``c_amo_swap``, ``c_amo_add``, ``c_amo_and``, ``c_amo_or``,
       ``c_amo_xor``, ``c_amo_min``, ``c_amo_max``, ``c_amo_minu``,
       ``c_amo_maxu``, ``c_amo_cas``, ``c_amo_fadd32``, ``c_amo_fadd64``
   * - Every operand size
     - 4.2
     - ``rand_mixed``
     - ``c_amo_size4``, ``c_amo_size8``, ``c_amo_size16``
   * - Illegal op, size, FADD of 16 bytes and misaligned address, DECERR
     - 4.2
     - ``rand_amo_hot``, ``smoke_amo``
     - ``c_amo_illegal_op``, ``c_amo_illegal_size``,
       ``c_amo_illegal_fadd16``, ``c_amo_misaligned``, ``c_amo_rsp_decerr``
   * - Responses of both pipelines merged
     - 6.3
     - ``rand_mixed``
     - ``c_amo_rsp_both_pipes``
   * - Atomic response channel held back
     - 5.4
     - ``rsp_blocked``
     - ``c_amo_rsp_stall``, ``c_pipe_rsp_full``
   * - Decoder outcomes CLEAN, CORRECTED, UE and POISON
     - 8.6, 9.1
     - ``err_ue_poison``
     - ``c_pipe_fill_clean``, ``c_pipe_fill_corrected``,
       ``c_pipe_fill_ue``, ``c_pipe_fill_poison``
   * - Correction of a marked device
     - 8.7
     - ``err_marked``
     - ``c_pipe_fill_marked``
   * - x8 mode decoder outcomes CLEAN, CORRECTED, UE and POISON, without a
       mark and under a nibble mark
     - 16.2, 16.3
     - ``ecc_vectors_b2b``
     - ``c_dec_x8_clean``, ``c_dec_x8_corrected``, ``c_dec_x8_ue``,
       ``c_dec_x8_poison``, ``c_dec_x8_marked_clean``,
       ``c_dec_x8_marked_corrected``, ``c_dec_x8_marked_ue``,
       ``c_dec_x8_marked_poison``
   * - x8 mode line with one codeword that is not clean and points at a
       position, corrected for a single-DQ error value and UE for any other
     - 16.2
     - ``ecc_vectors_b2b``
     - ``c_dec_x8_lone_accepted``, ``c_dec_x8_lone_rejected``
   * - x8 mode decoder vectors on each x8 device: one bit, one DQ, DQ
       subsets of one nibble, both nibbles in one beat and in several beats,
       the whole device stuck at 0 and at 1 and random symbols, each without
       a mark and under a mark on each nibble, on clean and poisoned lines.
       A sample of each stated miscorrection case, x4 faults decoded in x8
       mode and x8 faults in x4 mode where the outcomes differ, and a random
       mode on every read-back of the encoder
     - 16.1 to 16.3, 16.6
     - ``ecc_vectors_b2b``, ``ecc_vectors_shuffled``, ``ecc_vectors_gaps``,
       ``ecc_vectors_reset``, ``ecc_random_init``
     - None
   * - x8 fault classes of each x8 device swept by the reference decoder,
       every fault where the class is small and a fixed-seed sample where it
       is large, without a mark and under a mark on each nibble, on clean and
       poisoned lines. The sweep fails on a miscorrection or lost poison in
       none of the stated cases. It is a script outside the test lists
     - 16.6
     - ``python3 dv/tests/cases/sweep_x8_faults.py``
     - None
   * - x8 mode: MODE.ECC_X8 written at each cycle offset from 6 before to
       6 after the read data return of a corrected, UE or poisoned fill. The
       record's X8 and DEVICE fields, CE_COUNT, UE_COUNT and IRQ_STATUS are
       read after every fill
     - 16.4
     - ``x8_mode_offsets``
     - None
   * - x8 mode: a line poisoned and written back in one mode, read in the
       other, in both directions
     - 16.1
     - ``x8_poison_cross``
     - None
   * - x8 mode: a corrected error on every nibble of both subchannels, its
       record and counter on the x8 device, the threshold interrupt, counters
       5 to 9 left at 0, and the events of errors under a nibble mark
     - 16.2 to 16.4
     - ``x8_log_devices``
     - None
   * - Reset with MODE.ECC_X8 set and a read presented in the first cycle
       after it, whose fill is decoded in x4 mode
     - 16.4
     - ``x8_reset_first``
     - None
   * - Lone-read latency from the read data return to RVALID for CLEAN,
       CORRECTED, UE and POISON fills in both modes
     - 16.5
     - ``meas_decoder_x8``
     - None
   * - x8 mode in random traffic with random x8 device faults, with the
       retained line cache on, with persistent faults on lines, under nibble
       marks, in strict mode, and with records, counters and the interrupt
       read in mid-traffic
     - 16.2 to 16.4
     - ``rand_x8_mixed``, ``rand_x8_retain``, ``rand_x8_amo_hot_retain``,
       ``rand_x8_marked``, ``rand_x8_strict``
     - None
   * - x8 mode with patrol scrub, and the repair of a patrol UE from the
       retained line cache, beside x8 device faults
     - 16.4
     - ``rand_x8_patrol``, ``rand_x8_repair``
     - None
   * - x8 mode with one fault on every line of a subchannel: one DQ stuck at
       1, a whole x8 device stuck at 0, and intermittent flips in one beat of
       the check device and in four beats of one DQ of each nibble, the last
       with mode writes in mid-traffic
     - 16.2
     - ``rand_x8_dq_stuck``, ``rand_x8_device_dead``, ``rand_x8_sub_flips``,
       ``rand_x8_sub_flips_flip``
     - None
   * - MODE.ECC_X8 written in mid-traffic every 20 to 60 cycles, beside x8
       device faults, with and without marks, and from a random initial state
     - 16.4
     - ``rand_x8_flip``, ``rand_x8_flip_marked``, ``rand_x8_flip_ri``
     - None
   * - Read of a poisoned line, POISON and ERROR mode
     - 9.2
     - ``err_ue_poison``, ``err_ue_error``
     - ``c_axi_r_poison``, ``c_axi_r_slverr``
   * - Atomic on a poisoned line, POISON and ERROR mode
     - 9.2
     - ``err_ue_poison``, ``err_ue_error``
     - ``c_pipe_amo_poison``, ``c_pipe_amo_slverr``, ``c_amo_rsp_poison``,
       ``c_amo_rsp_slverr``
   * - Demand scrub of a lone read
     - 9.3
     - ``demand_scrub_lone``
     - ``c_pipe_lone_read_scrub``
   * - Patrol scrub requests and patrol error events
     - 9.6, 9.4
     - ``patrol_range``
     - ``c_pipe_scrub_accept``, ``c_pipe_err_patrol``
   * - Demand UE events
     - 9.4
     - ``err_ue_poison``
     - ``c_pipe_err_demand_ue``
   * - Interrupt raised
     - 9.8
     - ``log_irq``
     - ``c_irq_rise``
   * - Unmapped APB access and partial PSTRB
     - 10.1
     - ``regs_map``, ``smoke_apb``
     - ``c_apb_unmapped``, ``c_apb_partial_strobe``
   * - Strict mode
     - 11.1
     - ``meas_modes``, ``pipe_strict``
     - ``c_pipe_strict_end``
   * - Idle dirty lines, their hits and their write-back after WB_DELAY
     - 11.2
     - ``rand_mixed``
     - ``c_pipe_idle_hit``, ``c_pipe_idle_merge``, ``c_pipe_idle_expire``
   * - Early write-back below 8 free buffers
     - 11.2
     - ``pipe_rmw_amo``, ``fadd_last_ready``
     - ``c_pipe_low_buffers``
   * - Folding of 64 ops on one line and the yield of a context
     - 12.1, 12.2
     - ``fold_busy``, ``pipe_exhaust``
     - ``c_pipe_queue_64``, ``c_pipe_yield``
   * - Vector FP adds of both formats, one op a cycle, formats mixed
     - 15.2
     - ``vec_fp_add_back_to_back``
     - ``c_vfp_back_to_back``, ``c_vfp_format_switch``
   * - Dependent FP adds forwarded
     - 12.1
     - ``meas_fadd_chain``
     - ``c_pipe_fadd_forward``
   * - Commands waiting for credits
     - 7.1
     - ``few_credits``
     - ``c_pipe_no_rd_credit``, ``c_pipe_no_wr_credit``
   * - Tracker entries, line buffers, pool slots and store entries exhausted
     - 12.2
     - ``pipe_exhaust``, ``store_full``
     - ``c_pipe_stall_entry``, ``c_pipe_stall_buffer``,
       ``c_pipe_pool_empty``, ``c_pipe_store_empty``
   * - A line re-read after its buffer was given up
     - Design 4.3
     - ``pipe_full_resources``
     - ``c_pipe_reread``
   * - Reset in mid-traffic and an access in the first cycle after it
     - 13
     - ``reset_mid``, ``regs_reset``
     - ``c_reset_mid_traffic``, ``c_reset_first_cycle``
   * - Reads looked up in the retained line cache, served and missed
     - 14.2
     - ``retain_rc2``, ``retain_rc3``
     - ``c_ret_served``, ``c_ret_miss``
   * - A served codeword that meets a read data return
     - 14.2
     - ``rand_mixed_retain``
     - ``c_ret_served_wait``
   * - Retain write of a hot clean line, then a served read with no write
       command
     - 14.3
     - ``retain_rc5``
     - ``c_ret_retain_write``
   * - ENABLE cleared while entries are valid, and reads while it is clear
     - 14.5
     - ``retain_rc4``
     - ``c_ret_disable_valid``, ``c_ret_lookup_disabled``
   * - Patrol read of a retained line
     - 14.4
     - ``retain_rc2``
     - ``c_ret_patrol_retained``
   * - A poisoned line written back while retained
     - 14.4
     - ``retain_rc1``
     - ``c_ret_poison_retained``
   * - Retained line cache: a line released clean and served again, turns
       below MIN_OPS, lone reads and a corrected lone read at MIN_OPS 0,
       one-op turns at MIN_OPS 0 and 1, and the lookup and hit counters
     - 14.2, 14.3, 14.5
     - ``retain_hit_again``
     - None
   * - Retained line cache: atomics, partial writes and full writes written
       through, served reads under device marks, and the DRAM equal to the
       cache at the end
     - 14.3
     - ``retain_write_through``
     - None
   * - Retained line cache: replacement in LRU order, and a victim's read
       in the cycles around the write that replaces it
     - 14.2, 14.3
     - ``retain_replace``
     - None
   * - Retained line cache: served codewords behind back-to-back read
       returns, one or three at a time, each looked up once, with no read
       command while they wait
     - 14.2
     - ``retain_return_wait``
     - None
   * - Retained line cache: patrol reads of retained lines with a
       single-device error and two failed devices in the DRAM copy, the
       repair and write-back of the second, served and DRAM reads of it
       after the repair, and a scrub in a turn, which does not count toward
       MIN_OPS
     - 14.4
     - ``retain_patrol``
     - None
   * - Retained line cache: a retained line whose DRAM copy lost two
       devices, served before the patrol, repaired after its uncorrectable
       patrol read, replaced in the cache and read clean from DRAM, with
       the patrol record in the error log
     - 14.4, 9.7
     - ``retain_repair``
     - ``c_ret_patrol_repair``
   * - Retained line cache: random atomics, partial and full writes and
       reads with the cache on and the patrol walking the hot lines at an
       interval of 6, while the DRAM copies of recently served lines lose
       two devices. Every read and atomic response is predicted, whether
       served, repaired or read from DRAM uncorrectable after the line left
       the cache. The test fails unless at least 4 copies were failed and
       one patrol read was repaired.
     - 14.4
     - ``rand_retain_repair``
     - None
   * - Retained line cache: reset with lines retained and served and DRAM
       reads in flight, and an access in the first cycle after it
     - 13, 14.5
     - ``retain_reset``
     - None
   * - Retained line cache: ENABLE cleared and set under random traffic,
       and reads looked up in the cycles around a clear
     - 14.5
     - ``retain_enable_toggle``
     - None
   * - Vector ops at the pipeline: random traffic with vector ops of both
       formats among scalar ops, reads, writes and scrubs, with errors,
       in strict mode and with the retained line cache, checked against
       the pipeline testbench's reference model
     - 15.1 to 15.4
     - ``pipe_vec_random``, ``pipe_vec_hot``, ``pipe_vec_strict``,
       ``pipe_vec_retain``
     - ``c_pipe_vec_poison``, ``c_pipe_vec_forward``,
       ``c_pipe_vec_behind_fadd``
   * - Vector ops holding VEC_STORE_MAX store entries, the atomic source
       held, partial writes accepted beside them
     - 15.5
     - ``pipe_vec_limit``
     - ``c_pipe_vec_limit``, ``c_pipe_vec_source_held``
   * - Vector op figures at the pipeline (Line Pipeline document,
       section 12)
     - 15.6
     - ``pipe_vec_latency``, ``pipe_vec_fold``, ``pipe_vec_contexts``,
       ``pipe_vec_rmw``, ``pipe_vec_hold`` (known issue)
     - None

4 Corner Cases
==============

The corner cases of the requirements and the meetings of section 6.3 of the
Interface Specification are listed below with their tests and cover points.

.. list-table:: Corner cases, tests and cover points
   :header-rows: 1
   :widths: 40 25 35

   * - Corner case
     - Test
     - Cover point
   * - Partial write merged into a line that arrived corrected
     - ``pwrite_corrected``
     - ``c_pipe_fill_merged_corrected``, ``c_pipe_pwrite_corrected``
   * - Partial write merged into a line that arrived poisoned, poison kept
     - ``pwrite_poisoned``, ``err_ue_poison``
     - ``c_pipe_fill_merged_ue``, ``c_pipe_pwrite_poisoned``
   * - Failed compare-and-swap, line not made dirty
     - ``cas_fail_clean``
     - ``c_pipe_cas_fail``
   * - Scrub meeting 40 queued atomics on one line. The test queues 40
       atomics behind a 250-cycle read with the scrub after the nineteenth,
       and the cover point is a scrub accepted with at least 16 ops queued
       ahead of it.
     - ``scrub_collide``
     - ``c_pipe_scrub_collide``
   * - New ops on a line whose write-back is in flight, its entry in
       WB_WAIT
     - ``wb_inflight``
     - ``c_pipe_op_during_wb``
   * - New ops on a line whose entry was freed and whose write is in the
       write-pending table
     - ``wb_inflight``, ``pipe_wp_race``
     - ``c_pipe_op_during_wp``
   * - FP add of a NaN and of -0.0
     - ``fadd_special``, ``rand_amo_hot``
     - ``c_pipe_fadd_nan``, ``c_pipe_fadd_neg_zero``
   * - Vector FP add lanes with a quiet, a signalling or a negative NaN
       operand, and infinities of opposite sign
     - ``vec_fp_add_gaps``
     - ``c_vfp_f32_qnan``, ``c_vfp_f32_snan``, ``c_vfp_f32_neg_nan``,
       ``c_vfp_f32_inf_cancel``, ``c_vfp_bf16_qnan``, ``c_vfp_bf16_snan``,
       ``c_vfp_bf16_neg_nan``, ``c_vfp_bf16_inf_cancel``
   * - Vector FP add lanes with subnormal operands and results, and two
       bfloat16 subnormals whose sum is normal
     - ``vec_fp_add_gaps``
     - ``c_vfp_bf16_sub_in``, ``c_vfp_bf16_sub_out``,
       ``c_vfp_bf16_sub_carry``, ``c_vfp_f32_sub_out``
   * - Vector FP add lanes that round to infinity
     - ``vec_fp_add_gaps``
     - ``c_vfp_f32_overflow``, ``c_vfp_bf16_overflow``
   * - Vector FP add lanes whose exact sum lies halfway between two values,
       kept when the lower one is even and rounded up when it is odd
     - ``vec_fp_add_gaps``
     - ``c_vfp_f32_tie_even``, ``c_vfp_f32_tie_odd``,
       ``c_vfp_bf16_tie_even``, ``c_vfp_bf16_tie_odd``
   * - Full write cancelling the queued partial writes ahead of it
     - ``fwrite_cancel``
     - ``c_pipe_fwrite_cancel``
   * - Every write-pending slot busy under random traffic. In
       ``rand_mixed_wl`` the scheduler model holds write completions until
       128 writes are outstanding on the subchannel, and releases them once
       every request is issued. After that, each completion returns 300 to
       400 cycles after its command, or as soon as it is released where that
       time has passed.
     - ``rand_mixed_wl``, ``wp_table_full``
     - None. ``rand_mixed_wl`` fails unless each subchannel had exactly 128
       writes outstanding at once, and ``wp_table_full`` unless one of them
       had.
   * - Lone read corrected on an unmarked device while no replay context
       and no line buffer of its pipeline is free, its line held in its
       reorder buffer slot, with requests that meet the line there and with
       eight such lines at once (section 14)
     - ``held_lone_ce``, ``held_lone_ce_persist``, ``held_lone_queue``,
       ``held_lone_many``, ``held_rand_withheld``, ``held_rand_writes``
     - None. The random rows print how often the case arose, as estimated
       from the model, and fail below their set count.

5 Design Review
===============

Each finding of the Soundings-AMO Design Review has a cover point for the
case it describes, listed below with a test that reaches it. The findings
X8-1 to X8-5 of the x8 ECC mode have no cover point of their own, and the
directed test named builds each case.

.. list-table:: Design review findings, tests and cover points
   :header-rows: 1
   :widths: 8 42 20 30

   * - ID
     - Case covered
     - Test
     - Cover point
   * - DR-1
     - An op for a line whose write-back is decided, in WB_WAIT or in the
       write-pending table
     - ``wb_inflight``
     - ``c_pipe_op_during_wb``, ``c_pipe_op_during_wp``
   * - DR-2
     - A context asks to end while a request for its line is presented, so
       its release or write-back waits
     - ``pipe_release_race``
     - ``c_pipe_release_race``
   * - DR-3
     - A context asks to end in the cycle after its last FP result lands
     - ``fadd_last_ready``
     - ``c_pipe_end_after_fadd``
   * - DR-4
     - A dirty line ends its turn in strict mode
     - ``strict_dirty``
     - ``c_pipe_strict_end``
   * - DR-5
     - Reset in mid-traffic and an access in the first cycle after it
     - ``reset_mid``, ``regs_reset``
     - ``c_reset_mid_traffic``, ``c_reset_first_cycle``
   * - DR-6
     - Partial writes merged before an uncorrectable fill and replayed after
       it
     - ``poison_cover``
     - ``c_pipe_fill_merged_ue``, ``c_pipe_pwrite_poisoned``
   * - DR-7
     - Two of fill, merge and save write the line buffer in one cycle
     - ``rmw_narrow_writes``
     - ``c_pipe_buffer_two_writes``
   * - DR-8
     - A fill goes straight into a context
     - ``rmw_byte_writes``
     - ``c_pipe_fill_to_ctx``
   * - DR-9
     - A lone read's fill goes to its reorder slot without a line buffer
     - ``mixed_read_rmw``
     - ``c_pipe_lone_fill``
   * - DR-10
     - All four contexts busy
     - ``hit_while_hot``
     - ``c_pipe_contexts_full``
   * - DR-11
     - A context yields after 64 ops while a READY line waits
     - ``pipe_exhaust``
     - ``c_pipe_yield``
   * - DR-12
     - An atomic accepted while the write data store is empty
     - ``store_full``
     - ``c_pipe_store_full_amo``
   * - DR-13
     - A poisoned line read with a marked device
     - ``fill_poison_marked``
     - ``c_pipe_fill_poison_marked``
   * - DR-14
     - Demand scrub of a corrected lone read
     - ``demand_scrub_lone``
     - ``c_pipe_lone_read_scrub``
   * - DR-15
     - A READY line enters a context and gives up its buffer
     - ``rmw_fadd``
     - ``c_pipe_ready_load``
   * - RC-1
     - A transient uncorrectable error on the fill of two atomics, the line
       clean, hot and poisoned and then read again from DRAM. A line stored
       poisoned, retained and written back poisoned again.
     - ``retain_rc1``
     - ``c_pipe_fill_ue``, ``c_ret_poison_retained``
   * - RC-2
     - Sixteen hot lines per pipeline served after each write-back
     - ``retain_rc2``
     - ``c_ret_served``
   * - RC-3
     - The RMW rate with the cache enabled, every lookup a miss
     - ``retain_rc3``, ``retain_rc3_reads``, ``retain_rc3_pwrite``,
       ``pipe_rmw_mixed_retain``
     - ``c_ret_miss``
   * - RC-4
     - ENABLE cleared at each cycle offset around hot write-backs and retain
       writes, then set again and the lines read
     - ``retain_rc4``
     - ``c_ret_disable_valid``, ``c_ret_lookup_disabled``
   * - RC-5
     - Failing CAS ops queued on hot lines in strict mode with MIN_OPS 1
     - ``retain_rc5``
     - ``c_ret_retain_write``, ``c_pipe_strict_end``
   * - X8-1
     - Lines of a failed x8 device, stuck at 0, stuck at 1, a DQ subset of
       both nibbles stuck, or flipping, made poisoned by a partial write
       merged into their UE fill and written back. Each is then read through
       the fault with no mark and with a mark on either nibble of the device,
       in both UE modes, and must decode POISON or UE
     - ``x8_poison_fault``
     - None
   * - X8-2
     - MODE.ECC_X8 toggled with a nibble mark valid, from 4 cycles before to
       4 after a group of fills, with errors on the marked nibble, on the
       other nibble of its x8 device, and on the two nibbles that an x8
       reading of the mark would name. Then random traffic with errors on
       the marked nibbles and a mode write every 10 to 40 cycles
     - ``x8_mode_marked``
     - None
   * - X8-3
     - Retained line cache on in x8 mode under a nibble mark. A transient
       error on another nibble of a hot line's fill leaves it poisoned and
       not retained, an error on the marked nibble is corrected and the line
       retained, and later reads are served from the cache
     - ``x8_retain_marked``
     - None
   * - X8-4
     - Every pair of nonzero values on the two nibbles of each x8 device in
       one beat, read by lone reads with demand scrub on. A fill may be
       CORRECTED only by rule 4 of section 16.2 of the Interface
       Specification, where the codeword's S0 is a single-DQ value that
       points at a position. That position is always in another device, and
       the corrected line is written back as decoded. ``make test
       TESTS=x8_two_nibble`` counted 92 such fills of 2,250, and the other
       2,158 were UE. The test fails when the count of a device differs
       from the fraction stated in the Interface Specification, section
       16.6.
     - ``x8_two_nibble``
     - None
   * - X8-5
     - MODE.ECC_X8 written at each cycle offset around corrected fills, with
       the record, CE_COUNT, UE_COUNT and IRQ_STATUS read after each. An
       event decoded before a change and raised after it is logged and not
       counted
     - ``x8_mode_offsets``
     - None

6 Results
=========

The figures below were measured by ``make coverage`` in the CI script on a
clean clone of this revision, on an 8-core machine. The run built all 21
testbenches and ran 461 tests in 812 s: 458 passed, and the 3 known issues
of the lists ran and were not counted. It exited 0. It measured 99.9% of
lines and 99.8% of branches, every one of the 148 cover points of the plan
was hit, and ``cycle_stamps`` gave the same 22 stamp lines in both builds.
An earlier run on the revision before the last change of the error log
checker failed 7 tests of the error log and the x8 mode in the coverage
build only, on an assertion that read the counter through ``$past``, which
that build sampled after the update. The assertion now compares with a
registered count.

The line and branch figures of each file are listed below. Files without a
procedural block or a conditional operator (``snd_top``, ``snd_axi_front``,
``snd_ecc_extract``) have no point to count.

=================================  ===========  ======  ===========  ======
File                               Lines        %       Branches     %
=================================  ===========  ======  ===========  ======
``rtl/amo/snd_amo_alu.v``          12/12        100.0   34/34        100.0
``rtl/amo/snd_amo_port.v``         5/5          100.0   2/2          100.0
``rtl/amo/snd_fp_add.v``           66/66        100.0   84/84        100.0
``rtl/amo/snd_resp_return.v``      12/12        100.0   6/6          100.0
``rtl/amo/snd_vec_fp_add.v``       13/13        100.0   2/2          100.0
``rtl/amo/snd_vec_fp_adder.v``     23/23        100.0   31/31        100.0
``rtl/amo/snd_vec_fp_lane.v``      5/5          100.0   0/0          100.0
``rtl/amo/snd_vec_fp_lzc.v``       0/0          100.0   2/2          100.0
``rtl/axi/snd_axi_burst.v``        0/0          100.0   6/6          100.0
``rtl/axi/snd_axi_read.v``         40/40        100.0   32/32        100.0
``rtl/axi/snd_axi_rob.v``          40/40        100.0   17/17        100.0
``rtl/axi/snd_axi_write.v``        56/56        100.0   32/32        100.0
``rtl/common/snd_fifo.v``          17/17        100.0   15/15        100.0
``rtl/common/snd_ram_1r1w.v``      17/17        100.0   14/14        100.0
``rtl/common/snd_rr_arbiter.v``    5/5          100.0   3/3          100.0
``rtl/ecc/snd_ecc_decoder.v``      85/85        100.0   22/22        100.0
``rtl/ecc/snd_ecc_encoder.v``      15/15        100.0   4/4          100.0
``rtl/ecc/snd_gf_mul_const.v``     4/4          100.0   0/0          100.0
``rtl/include/snd_gf.vh``          0/0          100.0   0/0          100.0
``rtl/mgmt/snd_error_log.v``       47/47        100.0   42/42        100.0
``rtl/mgmt/snd_regs.v``            168/168      100.0   124/124      100.0
``rtl/mgmt/snd_scrubber.v``        36/36        100.0   28/28        100.0
``rtl/pipe/snd_buf_ctrl.v``        104/104      100.0   38/38        100.0
``rtl/pipe/snd_context_load.v``    79/79        100.0   22/22        100.0
``rtl/pipe/snd_entry_table.v``     208/210      99.0    88/90        97.8
``rtl/pipe/snd_free_list.v``       26/26        100.0   15/15        100.0
``rtl/pipe/snd_hazard_tracker.v``  97/97        100.0   103/103      100.0
``rtl/pipe/snd_line_buffer.v``     39/39        100.0   38/38        100.0
``rtl/pipe/snd_merge.v``           0/0          100.0   24/24        100.0
``rtl/pipe/snd_op_pool.v``         25/25        100.0   19/19        100.0
``rtl/pipe/snd_pipe.v``            83/83        100.0   48/48        100.0
``rtl/pipe/snd_replay_seq.v``      66/66        100.0   45/45        100.0
``rtl/pipe/snd_retain_cache.v``    55/55        100.0   19/19        100.0
``rtl/pipe/snd_rr_pick.v``         17/17        100.0   7/7          100.0
``rtl/pipe/snd_sched_if.v``        39/39        100.0   30/30        100.0
``rtl/pipe/snd_seq_context.v``     84/84        100.0   59/59        100.0
``rtl/pipe/snd_vec_count.v``       7/7          100.0   2/2          100.0
``rtl/pipe/snd_vec_operand.v``     18/18        100.0   14/14        100.0
``rtl/pipe/snd_wr_pending.v``      38/38        100.0   16/16        100.0
Total                              1651/1653    99.9    1087/1089    99.8
=================================  ===========  ======  ===========  ======

Line coverage is 99.9% and branch coverage 99.8%, against the target of 90%
for each.

7 Gaps
======

The lines and branches that no passing test reached are listed below. Each
is a transition of the entry table.

.. list-table:: Uncovered lines and branches
   :header-rows: 1
   :widths: 40 60

   * - Code
     - Case
   * - Lone read kept for demand scrub that finds neither a free context nor
       a free buffer (FILL to REREAD, ``snd_entry_table``), 2 lines and 1
       branch
     - A lone AXI read whose fill is corrected on an unmarked device, with
       all four contexts busy and no line buffer free in the cycle the fill
       leaves the decoder. No test builds that state.
   * - Write completion of an entry with an empty queue (to FREE,
       ``snd_entry_table``), 1 branch
     - An entry enters WB_WAIT with at least one op queued, at a context end
       with ops left or at the accept of an op behind a write in flight, and
       no op leaves its queue while it waits. The arm looks unreachable, but
       this was not proved.

The cover point ``c_pipe_fill_poison_marked`` (DR-13) samples a POISON
fill while the subchannel's mark is set. It first sampled the decoder's
marked flag, which the decoder sets only for a correction on the marked
device (Interface Specification, section 8.7), so it could not be hit.
``fill_poison_marked`` reads 288 poisoned lines through contexts under marks
on devices 0, 3, 8 and 9.

``c_pipe_release_race`` (DR-2) is hit by ``pipe_release_race`` and by the
random pipeline tests, but not by ``release_race`` at the top level, whose
requests never reach the tracker in the cycle that the line's context asks
to end.

The coverage figures count only statements and branches. Expression and
toggle coverage were not measured. Points are merged over instances, so a
branch taken in one pipeline counts for both.

8 Gate-Level Checks
===================

``make gate`` runs the tests of ``dv/gate/gate.list`` on the netlist of the
whole engine that ``make synth`` writes into the same build folder
(``$(BUILD)/syn/snd_top/snd_top.v``). It is not part of CI, because synthesis
takes about half an hour and each netlist run holds about 2 GB. The target
fails when the netlist is missing, when its synthesis run wrote no summary, or
when an RTL file is newer than the netlist. In ``make synth gate`` a synthesis
run that misses timing still hands its netlist to the tests.

The netlist runs in four states, and every register and RAM word starts
unknown. The cells are the ASAP7 RVT models of the platform with their specify
blocks off, so every cell has zero delay and the clock is ideal. The RAM
macros use the models in ``dv/models``. Timing is not checked.

8.1 Tests
---------

The top-level tests need the accept interface and the error event outputs of
each pipeline (Interface Specification, sections 6.2 and 9.5), which the flat
netlist does not keep. With ``SND_GATE`` defined, as ``dv/gate/gate.f`` does,
``tb_top`` puts the netlist on its ports and an RTL copy beside it on the same
inputs, ``amo_req_src`` included, under the instance name that the monitors
read. The reference model checks every response of the netlist as it does at
RTL, and takes the arrival order from the RTL copy. That order holds for the
netlist only while the two agree, so every output of the netlist is compared
with the RTL copy at each falling clock edge. Valids, readies, the 256 bits of
``amo_req_admit`` and ``irq`` are compared in every cycle, reset included, so
an unknown control output fails at once. Payloads are compared while their
valid is high, and PSLVERR in access phases. The admission checks of section
12.1 read the netlist's ``amo_req_admit`` and the intake room and admission
observation points of the RTL copy. The bound checkers are left out, because
they bind into RTL modules.

The admission test ``gate_admit`` is written for the netlist and lives in
``dv/gate/tb_gate_tests.svh``, which only the gate build includes. It sets
the limits listed below, with ADMIT_CTRL.ENABLE set and YIELD_OPS 4, before
any request is sent.

.. table:: Classes and limits of gate_admit

   ==========  ==========  =====  =====  =====
   Class       Requesters  REQ    CLASS  LINES
   ==========  ==========  =====  =====  =====
   0           10, 11      2,047  2,047  255
   1           0 to 3      2      5      4
   2           4 to 7      1      3      255
   3           8, 9        0      2,047  255
   ==========  ==========  =====  =====  =====

It sends 300 random atomics over a block of 8 lines, 15% of them to fresh
lines, with ``amo_rsp_ready`` high in half the cycles. The first 150 come from
all 12 requesters and are presented in queue order, so requests of a requester
at its limit are held in the input register and those of class 3 are fenced.
Once all of them are taken, the upstream follows the admit vector for the
other 150, which come from the requesters of classes 0 to 2 only, because a
following upstream never presents a fenced requester. The queries of
requesters 0 and 1 and the counts and held cycles of every class are read in
mid-traffic, and the queries of all 12 requesters at the end, each read
checked by the register monitor. The test fails unless some request was held
and some fenced, and unless the fenced requests are exactly those of class 3.

The tests of the list are given below.

.. list-table:: Tests of the synthesized netlist
   :header-rows: 1
   :widths: 25 15 60

   * - Test
     - Testbench
     - Check
   * - ``gate_reset``
     - ``tb_gate_reset``
     - Reset goes low before the first clock edge. The 14 control outputs
       (every ready and valid, PSLVERR and ``irq``) must be known and low
       before that edge and at each of 8 edges in reset. In cycle 0 they
       must be low and PRDATA 0. For 64 idle cycles from cycle 1, AWREADY,
       ARREADY, ``amo_req_ready`` and PREADY must be high, the others low,
       PSLVERR known and PRDATA 0. Reset is then asserted between two edges
       and checked before the next one, held for 4 edges, and released for
       16 idle cycles. At every one of these checks all 256 bits of
       ``amo_req_admit`` must be known and high.
   * - ``gate_reset_x_payload``
     - ``tb_gate_reset``
     - The same, with every payload input unknown while its valid is low,
       ``amo_req_src`` included
   * - ``gate_rand_mixed``
     - ``tb_top``
     - ``rand_mixed`` of the top-level list, seed 13, ``+N=800``
   * - ``gate_err_correctable``
     - ``tb_top``
     - ``err_correctable`` of the top-level list, seed 21, ``+N=600``
   * - ``gate_reset_mid``
     - ``tb_top``
     - ``reset_mid`` of the top-level list, seed 33, ``+N=800``
   * - ``gate_admit``
     - ``tb_top``
     - The admission limits enabled as described above, seed 1431,
       ``+N=300``
   * - ``gate_vec_smoke``
     - ``tb_top``
     - ``vec_smoke`` of the vector list, seed 402
   * - ``gate_vec_rand_shared``
     - ``tb_top``
     - ``vec_rand_shared`` of the vector list, seed 425, with ``+N=300``
       in place of 1,500 to keep the run short
   * - ``gate_rand_x8_flip``
     - ``tb_top``
     - ``rand_knobs`` in x8 mode with bit, device and x8 device errors,
       the retained line cache on and a mode write every 40 cycles, seed
       530, ``+N=400``

8.2 Results
-----------

The netlist in ``build/syn`` was written by ``make synth`` from the RTL with
the admission limits, and the gate target found no RTL file newer than it. It
has 754,548 cells, 146,406 of them registers, and 158 RAM macros. Synthesis
met the 3,125 ps clock by the estimate of the layout, with 6 ps to spare. The
slack of the netlist itself, with ideal clocks and before any repair, is
-444 ps. The list was run in two parts on it, ``make gate BUILD=build/syn
GATE_TESTS='gate_reset gate_admit'``, which exited 0 after 69 s, and ``make
gate`` with the other seven tests, which exited 0 after 7 minutes.

The results are listed below. The netlist differed from the RTL copy in no
compared cycle of any ``tb_top`` test.

.. list-table:: Results of make gate
   :header-rows: 1
   :widths: 22 7 45 10 8 8

   * - Test
     - Seed
     - Requests accepted by the trackers
     - Cycles
     - Result
     - Time
   * - ``gate_reset``
     - 1
     - None (96 checks of 14 outputs and the admit vector)
     - 94
     - Pass
     - 4.5 s
   * - ``gate_reset_x_payload``
     - 1
     - None (96 checks of 14 outputs and the admit vector)
     - 94
     - Pass
     - 4.4 s
   * - ``gate_rand_mixed``
     - 13
     - 983 read beats, 957 partial writes, 36 full writes, 601 atomics
     - 2,432
     - Pass
     - 105.3 s
   * - ``gate_err_correctable``
     - 21
     - 825 read beats, 774 partial writes, 56 full writes, 432 atomics,
       80 error events
     - 2,206
     - Pass
     - 79.8 s
   * - ``gate_reset_mid``
     - 33
     - 985 read beats, 956 partial writes, 33 full writes, 517
       atomics, 44 error events
     - 2,514
     - Pass
     - 73.2 s
   * - ``gate_admit``
     - 1431
     - 275 atomics. Of the 300 requests, 241 were admitted at once, 37
       after a wait in the input register and 22 fenced, and 3 illegal
       ones were answered DECERR. The class counts peaked at 7, 5, 3 and 0.
     - 2,905
     - Pass
     - 62.2 s
   * - ``gate_vec_smoke``
     - 402
     - 8 read beats, 4 full writes, 16 atomics
     - 1,592
     - Pass
     - 42.2 s
   * - ``gate_vec_rand_shared``
     - 425
     - 333 read beats, 286 partial writes, 30 full writes, 220 atomics
     - 1,289
     - Pass
     - 48.8 s
   * - ``gate_rand_x8_flip``
     - 530
     - 490 read beats, 768 partial writes, 24 full writes, 297 atomics,
       79 error events, 37 mode writes, 6 events of the other mode
     - 1,926
     - Pass
     - 66.0 s

To show that the checks can fail, deliberate test faults were applied by hand
to copies of the netlist and run outside ``make gate``. They are listed below
and are not part of the product or of any list. The first two were applied to
the netlist of the revision before the admission limits and were not repeated
on this one.

.. list-table:: Deliberate test faults in copies of the netlist
   :header-rows: 1
   :widths: 50 20 30

   * - Fault
     - Test
     - Outcome
   * - The reset pin of the register behind PREADY, AWREADY, ARREADY and
       ``amo_req_ready`` tied high
     - ``gate_reset``
     - Failed with 16 errors. The four readies were unknown before the
       first edge and high in reset.
   * - The OR3 cell that drives ``amo_rsp_data[3]`` replaced by an AND3
     - ``gate_rand_mixed``
     - Failed with 648 errors, 350 of them port mismatches, the first in
       cycle 51
   * - The set pin of the admit flop of requester 5 tied inactive
     - ``gate_reset``
     - Failed with 1 error. Bit 5 of ``amo_req_admit`` was unknown before
       the first edge, and known from the first edge in reset on.
   * - The input of the inverter that drives ``amo_req_admit[2]`` tied
       low, so that the port bit is stuck high while the flop and its
       loads inside the engine are unchanged
     - ``gate_admit``
     - Failed with 861 errors, 417 of them port mismatches, the first in
       cycle 311, where class 1 reached its CLASS limit of 5

8.3 Limits
----------

The netlist is the one of synthesis, before layout. It is run without delays,
so neither timing nor the clock tree of the routed netlist is checked here.
The arrival order of the ``tb_top`` tests comes from the RTL copy, and the
netlist is held to it only through the port comparison. No test of the list
runs the patrol scrubber (0 scrub requests in each run), and no test starts
the engine from a random state. Unknown payload inputs are driven only in
``gate_reset_x_payload``.

``gate_admit`` is the only test of the list with ENABLE set. It writes the
classes and limits once, before traffic, so no gate test writes them with
requests held or outstanding, moves a requester between classes, fences a
held request or toggles ENABLE. These cases and the design review rows AL-1
to AL-5 are run at RTL only (section 12.2). The test does not report whether
the LINES limit of class 1 refused an allocation, so the LINES refusal is not
shown to have been run on the netlist.

9 Retained Line Cache Figures
=============================

The figures of the retained line cache are listed below. Each was printed by
the test named, run with ``make test TESTS=<test>`` at the seed of its list
line. The targets are those of the requirements and of the Interface
Specification, section 14.2.

.. list-table:: Figures of the retained line cache
   :header-rows: 1
   :widths: 40 22 18 20

   * - Figure
     - Target
     - Measured
     - Test
   * - Integer atomic that misses the tracker and hits the cache, from
       ``acc_valid`` to ``amo_rsp_valid``, no competing returns
     - 16 cycles
     - 12 cycles
     - ``meas_retain_hit``
   * - DRAM reads of 16 hot lines per pipeline after their first read, in
       12 rounds of two adds per line with WB_DELAY 0
     - 0
     - 0
     - ``meas_retain_rate``
   * - Rate of those lines per pipeline at W = 120, against
       N / (W + 12) = 0.121 lines per cycle
     - None
     - 0.117, one residency every 137.0 cycles per line
     - ``meas_retain_rate``
   * - Wait of a served codeword behind 32 back-to-back read returns, less
       one cycle per DRAM read outstanding at its lookup, worst of 77
       served reads
     - 0 cycles or less
     - 0 cycles, a wait of 32 cycles behind 32 reads
     - ``retain_return_wait``
   * - Lookup of a victim's read after the read data return of the line
       that replaces it, by a write-back or by a retain write, last served
       and first sent to DRAM
     - None
     - Served up to 7 cycles, sent to DRAM from 8, in both cases (1 cycle
       before the write command)
     - ``retain_replace``

The rate is not a target. A line takes 17 cycles from its write completion
to its next write command, five more than the 12 of N / (W + 12) in the
Soundings-AMO Design Review, RC-2, so the rate is 3.6% below that figure.
``meas_retain_rate`` prints it and does not fail on it.

10 Vector FP Adder Unit Test
============================

``tb_vec_fp_add`` tests ``snd_vec_fp_add`` on its own. Each vector is one
op: a 512-bit old line and operand in one format and the line expected,
every lane old + operand by the rules of the Interface Specification,
section 15.2. The vectors are held in ``dv/tests/cases/vec_fp_add_vectors.hex``
and written by ``gen_vec_fp_vectors.py`` beside it.

10.1 Vectors
------------

Binary32 lanes are expected from ``f32_add`` of softfloatpy (Berkeley
SoftFloat) with rounding to nearest-even. Its build in use (1.2.3.post1)
follows the RISC-V NaN rule and returns the canonical NaN for every NaN
result. The generator still replaces any other NaN result and writes the
count into the file, which is 0. Bfloat16 lanes are rounded by the generator
from the exact integer sum. The generator stops with an error when the
exact sum disagrees with ``f32_add`` on a binary32 lane, or with ``f32_add``
of the widened operands followed by ``f32_to_bf16`` on a bfloat16 lane or on
any of 200,000 further random bfloat16 pairs. That second route rounds twice
and still gives the correctly rounded sum, because binary32 has more than
twice the bfloat16 precision plus two bits and 16 more bits of subnormal
range.

The lanes are drawn in groups, shuffled and packed 16 or 32 to a vector, so
every vector mixes groups. The rotated vectors walk five special pairs
through every lane position. The groups and their lanes are listed below.

=================  ========  ========  =============================================
Group              binary32  bfloat16  Lane pairs
=================  ========  ========  =============================================
Rotated            256       1,024     Signalling NaN + normal, all ones + -0.0,
                                       +inf + -inf, -0.0 + -0.0, largest + least
                                       subnormal
Specials           288       288       Every pair of zero, subnormal, normal,
                                       infinity, quiet and signalling NaN, in all
                                       four sign combinations, with NaN payloads
Negative zero      118       118       -0.0 added to NaNs of both signs, infinities,
                                       zeros, integer patterns (all ones, for
                                       example) and random bits, either side
Infinities         24        24        Infinity + infinity of each sign pair, and
                                       infinity + finite
Signed zeros       96        96        Zeros of each sign pair, x + (-x), x + zero
Subnormals         400       400       Subnormal + subnormal, also with a normal sum,
                                       normal - normal to a subnormal, normal +
                                       subnormal
Overflow           160       160       Sums near the largest finite value, and that
                                       value + half an ulp
Ties               320       320       Sums exactly halfway, half with an even and
                                       half with an odd lower neighbour
Near ties          160       160       Sums just above and just below halfway
Cancellation       240       240       Exact zeros and massive cancellation
Far exponents      200       200       Exponent differences from the precision up
                                       to 200, so only the sticky bit is set
Random             1,610     3,210     Random bits, and random values within a few
                                       exponents of each other
=================  ========  ========  =============================================

The file holds 242 binary32 and 195 bfloat16 vectors (10,112 lanes). Its
header gives the lanes per group and per class of the exact sum, for
example 224 binary32 and 298 bfloat16 lanes that tie with an odd lower
neighbour. ``--seed``, ``--scale`` and ``--out`` write a larger set outside
the repository for a longer run with ``+vectors=PATH``.

10.2 Testbench
--------------

The testbench drives every vector back to back in file order, then every
vector again in random order with the formats mixed. In that second pass an
idle cycle is inserted before each op with a chance of ``+gap_pct`` percent
(30 when not given). Idle cycles carry random lines, operands, format and
meta. Every op carries a random ``in_meta`` of 5 bits.

Each result must appear exactly three cycles after its op, with ``out_valid``
low in every other cycle, and ``out_line`` and ``out_meta`` must match bit
for bit. A mismatch names the format, vector, lane, both lane inputs and the
value expected and seen. At the end, reset is asserted for 1 to 3 cycles in
the middle of back-to-back ops. ``out_valid`` must be low in reset and for
three cycles after it, and the op issued in the first cycle after reset must
come out correct. A watchdog of 400,000 cycles fails the test. The adder's
own checker and ``snd_vec_fp_add_cov`` are bound. The tests are listed
below.

===========================  ====  ========
Test                         Seed  gap_pct
===========================  ====  ========
``vec_fp_add_gaps``          1     30
``vec_fp_add_back_to_back``  2     0
``vec_fp_add_gaps_s3``       3     60
===========================  ====  ========

10.3 Results
------------

On the adder of this revision, ``make test`` passed the three tests, each
with 892 to 895 ops checked and no lane in error. ``make coverage`` limited
to them (``TESTS`` set to the three names) measured 41/41 lines and 35/35
branches of ``snd_vec_fp_add``, ``snd_vec_fp_adder``, ``snd_vec_fp_lane``
and ``snd_vec_fp_lzc``, and hit all 20 cover points of
``snd_vec_fp_add_cov``.
That run exits 1, as it should, because the cover points of the other lists
are not reached. Four larger sets (seeds 11 to 14, scale 40, each 8,237
vectors and 197,312 lanes) passed the testbench in the simulator with no
lane in error. These sets are not committed.

Not tested here are the adder inside the pipeline, an exhaustive sweep of
bfloat16 pairs and unknown input bits. The adder's checker gives its cover
point of back-to-back ops the same name as the scalar adder's checker does,
so the coverage data hold one count for both. The figures of sections 6
and 7 were measured before the vector adder was added, and the full
``make coverage`` has not been run since.

11 Vector Reduce Atomics
========================

11.1 Reference model
--------------------

The reference model adds each lane of a vector op exactly, with no code of
the RTL and no floating-point library. The two significands are put on the
scale of the smaller exponent in a 288-bit integer, added or subtracted as
sign and magnitude, and rounded once to nearest, ties to even, with the
overflow, NaN and zero rules of the Interface Specification, section 15.2.
One function serves binary32 and bfloat16, whose exponent fields are the
same. A vector op is applied in arrival order from the accept interface like
any atomic, covers the whole line, answers data 0, and leaves a poisoned line
and its poison unchanged. ``model_vec`` checks the lane adder against the
2,100 binary32 vectors of SoftFloat in ``dv/tests/cases``, against 40,000
random sums of the host (a bfloat16 sum as the binary32 sum of the widened
lanes rounded again to bfloat16, which is exact because binary32 holds more
than twice the bfloat16 precision plus two bits), and against 28 values
worked out by hand. It also checks the legal pairs of op, size and offset.

The random tests of the top list (``rand_*``, ``mode_switch``,
``backpressure``, ``long_bursts``, ``err_*``, ``wr_credit_hold``,
``few_credits``, ``reset_mid`` and the rows that run them with other
plusargs) send vector ops as 6% of their atomics (8% in ``rand_amo_hot``),
on the shared and hot lines of their pools, with 3% of them illegal.
``+PCT_VEC`` sets the share. Each lane operand is one of twelve special
values in 20% of lanes and an ordinary value near 1.0 otherwise.

11.2 Tests and cover points
---------------------------

The tests of the vector ops are in ``dv/lists/vec.list``, each with a fixed
seed and the cycle watchdog of ``tb_top``. Every response, read beat and
write-back is compared with the reference model. The tests are listed below.

.. list-table:: Tests of the vector reduce atomics
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Case
     - Cover point
   * - ``model_vec``
     - Lane adder of the model, legal pairs
     -
   * - ``vec_smoke``
     - Both ops on fills and on buffered lines of both pipelines, read back
     -
   * - ``vec_decerr``
     - Ops 11 and 12 with sizes 0 to 5 and 7, size 6 with the 14 other op
       codes, both ops at offsets 1, 2, 4, 8, 16, 32, 48 and 63. Every one
       is answered DECERR with data 0, none reaches a tracker, and the line
       is unchanged
     -
   * - ``vec_nan_zero``
     - -0.0 added to quiet, signalling and negative NaNs with payloads,
       integer words (0xFFFFFFFF, 0x7FFFFFFF) and ordinary values, in both
       formats, on a fill and on a buffered line. The model is compared
       with hand values, and the line read back with the model, bit for bit
     - ``c_vec_lane_qnan32``, ``c_vec_lane_snan32``,
       ``c_vec_lane_negnan32``, ``c_vec_lane_qnan16``,
       ``c_vec_lane_snan16``, ``c_vec_lane_negnan16``,
       ``c_vec_lane_sub16``
   * - ``vec_poison``, ``vec_poison_err``
     - Vector ops on UE fills and on the buffered poisoned line, in POISON
       and ERROR mode, then a read of the old data. No write command is
       sent for those lines. Vector ops on corrected fills are performed and
       each such line is written back once
     -
   * - ``vec_fwrite_cancel``
     - Partial writes, vector ops, more partial writes and a full write
       queued on a fill, then a vector op and a read, in folding and in
       strict mode
     -
   * - ``vec_scalar_mix``, ``vec_scalar_mix_strict``
     - Vector ops with FADD, ADD, SWAP, CAS and XOR on one line and on
       overlapping words, queued on a fill and on the buffered line, with a
       vector op straight behind an FP add of a lane
     -
   * - ``vec_hot_retain``
     - Four hot accumulators with the retained line cache on, written back
       between bursts, so that later bursts start on served reads
     -
   * - ``vec_patrol``
     - A patrol scrub among 40 queued vector ops on one line, on a
       corrected, a clean and an uncorrectable fill. The line is read once
       and written once, or not written when poisoned
     -
   * - ``vec_reset``
     - Reset with vector ops queued on fills and in the adder on a buffered
       line, then a vector op shown in the first cycle after reset
     -
   * - ``vec_backpressure``
     - 48 vector ops held by ``amo_rsp_ready`` low for 600 cycles, then
       random traffic with 40% vector ops and ready at 30%
     -
   * - ``vec_stall``, ``vec_stall_strict``
     - 64 vector ops to one filling line, then one scalar atomic to each
       of eight buffered lines of both pipelines. Each scalar's latency from the
       cycle it is shown is checked against the bound below
     -
   * - ``vec_stall_limit``, ``vec_stall_limit_strict``
     - The same with 100 vector ops, so that four wait at the limit and
       hold back the atomic port. Each waiting op must be accepted only
       after enough ops were answered, and the first within the bound of
       the oldest op
     - ``c_vec_held_96``
   * - ``vec_rand_shared``, ``vec_rand_shared_strict``
     - Random vector and scalar ops with reads and writes on six shared
       lines, 35% vector ops
     -
   * - ``vec_limit``, ``vec_limit_strict``
     - Random storms of vector ops on one to four accumulators of one
       pipeline, with scalar atomics on them and AXI reads, partial and
       full writes on 16 shared lines, between spells of mixed random
       traffic. The test fails if a pipeline never holds 96 vector ops
     - ``c_vec_held_96``
   * - ``vl1_store_full``, ``vl1_store_full_strict``
     - A dirty idle line of pipeline 0 is written back with its write
       completion held. 128 partial writes queued on it fill the write data
       store. Four VFADD32 ops to the line follow, then scalar ADD and FADD
       atomics to three other lines of each pipeline, and AXI reads of the
       line and of another line. The completion is released 200 cycles
       after the first vector op's handshake. This is the case of the
       counterexamples of rule VL-1 in the Protocol Models
     -
   * - ``vl1_vec_limit``, ``vl1_vec_limit_strict``
     - The same with 96 vector ops queued on the write-pending line in
       place of the partial writes, so that the next vector op of the line
       waits at the limit
     -
   * - ``vl1_store_full_ri``, ``vl1_store_full_strict_ri``,
       ``vl1_vec_limit_ri``, ``vl1_vec_limit_strict_ri``
     - The four tests above from a random start state of ``snd_top``
     -
   * - ``reread_wb``, ``reread_wb_strict``
     - An ADD misses on a line of pipeline 0 and leaves it dirty, and the
       line's write-back is sent with its completion held. A second ADD to
       the line is queued on the write-pending line, and the completion is
       released 50 cycles after that ADD is accepted. The strict row sets
       MODE.STRICT, so the line is written back at its context end and not
       by the idle timer
     -
   * - ``vec_rand_shared_pwrite``
     - ``vec_rand_shared`` at seed 102, the seed of 20 whose vector ops
       most often came straight behind a partial write of their line
       (122 times)
     -
   * - ``vec_poison_mix``
     - ``err_ue_poison`` with ``+PCT_VEC=30`` at seed 105, the seed of 10
       that answered the most vector ops on poisoned lines (34)
     -
   * - ``meas_vec_hit``, ``meas_vec_fold``, ``meas_vec_contexts``,
       ``meas_vec_rmw``, ``meas_vec_pwrite_beside``
     - The figures of section 11.3
     - ``c_vec_held_96``

The cover points ``c_vec_*`` are ``cover property`` statements of
``tb_top`` on events of the reference model, because the lanes of a line
are not visible at the ports. A lane class is hit when a vector op is
accepted on a line whose lane holds that class, and ``c_vec_lane_sub16``
when an old, operand or result bfloat16 lane is subnormal.
``c_vec_held_96`` is hit when 96 vector ops of one pipeline have been
accepted and not yet answered. An op retires a cycle or two before its
response, so this count can only exceed the entries held.

The random tests that send vector ops were also run on other seeds than
those of their list lines, with ``make test`` and ``SEEDS``. Every test
prints a summary line of its vector ops: the number accepted, those
answered on poisoned lines, the illegal ones, those accepted straight
behind a partial write, an FP add or another vector op of their line, and
the most accepted and not yet answered in each pipeline. The runs are
listed below, and every run passed.

.. list-table:: Seed runs of the random tests with vector ops
   :header-rows: 1
   :widths: 52 22 12 14

   * - Tests
     - Plusargs
     - Seeds
     - Passed
   * - ``rand_amo_hot``, ``rand_mixed``
     - Those of the list
     - 101 to 120
     - 40 of 40
   * - ``vec_rand_shared``, ``vec_rand_shared_strict``,
       ``vec_backpressure``
     - Those of the list
     - 101 to 120
     - 60 of 60
   * - ``rand_mixed_strict``, ``rand_init``, ``rand_mixed_wl``,
       ``rand_mixed_wl_c8``, ``rand_amo_hot_wl``, ``rand_mixed_retain``,
       ``rand_amo_hot_retain``, ``rand_mixed_strict_retain``
     - Those of the list
     - 112 to 120
     - 72 of 72
   * - ``rand_mixed``, ``rand_mixed_strict``, ``rand_amo_hot``,
       ``rand_mixed_retain``, ``rand_amo_hot_retain``,
       ``rand_mixed_wl_c8``, ``err_ue_poison``
     - Those of the list and ``+PCT_VEC=30``
     - 101 to 110
     - 70 of 70

The directed tests of the table above from ``model_vec`` to
``vec_stall_limit``, other than ``vec_backpressure``, passed on seeds 101
to 105 (75 of 75 runs). ``vec_stall_limit_strict`` and the
measurements were not run on other seeds. Seeds 101 to 111 of the third
row were not run, nor the rows that start from a random state (``_ri``)
and ``rand_mixed_s2``, which runs as ``rand_mixed`` on a seed given. ``rand_axi`` sends no atomics, and
``rand_retain_repair`` sends no vector ops. The most vector ops of one
pipeline accepted and not yet answered in any of these runs was 72, so none
of them reached the limit of 96 entries.

``vec_limit`` and ``vec_limit_strict`` reach the limit in random traffic.
Each storm sends 150 to 230 vector ops (130 to 180 in strict mode) to one or
two accumulators of one pipeline (two to four in strict mode), among scalar
atomics on those lines and AXI reads and writes on the shared lines. The
storms alternate between the pipelines, and each is followed by 120 mixed
requests in which 30% of the atomics are vector ops. In folding mode reads
take 120 to 360 cycles, and three storms in four start after a quiet spell
in which the accumulators are written back, so that their ops queue on a
fill. In strict mode every op waits for a read of its own, and reads take 30
to 120 cycles. Write bursts are at most four beats long, two during a
storm, because partial writes queued on a fill hold store entries and would
otherwise keep the vector ops short of the limit. ``amo_rsp_ready`` stays
high, so that the count of ``c_vec_held_96`` stays within a few ops of the
entries held.

A cycle in which that count is 96 or more on a pipeline is counted as held,
and a rise of the count to 96 from below as a reach. The count can only
exceed the entries held, and it can dip below 96 between a response and
the acceptance of the next waiting op, so the reaches include such dips. The test also counts the storms during which their pipeline held the
limit, and the held cycles in which a vector op stood at the head of the
atomic requests of that pipeline not yet accepted by its tracker. The bound
checker of the store asserts in every cycle that vector ops hold at most 96
entries. The wait bound of the Interface Specification, section 15.5, is
not checked by these tests.

The runs of ``make test TESTS="vec_limit vec_limit_strict"`` on the list
seeds and with ``SEEDS=101-105`` are listed below, with the figures of
pipeline 0 and pipeline 1. Every run passed. The count peaked at 98 in
folding mode and at 97 in strict mode, and a vector op stood waiting in at
least 95% of the held cycles of every run. A run took 38 to 69 seconds in
folding mode and 37 to 126 seconds in strict mode, with other jobs on the
machine.

.. list-table:: Vector store limit in random traffic
   :header-rows: 1
   :widths: 24 8 14 20 12 22

   * - Test
     - Seed
     - Cycles
     - Held cycles
     - Reaches
     - Storms at the limit
   * - ``vec_limit``
     - 441
     - 28,635
     - 3,645 and 3,646
     - 31 and 43
     - 12 and 11 of 12
   * - ``vec_limit``
     - 101
     - 24,512
     - 3,252 and 2,460
     - 41 and 43
     - 10 and 10 of 12
   * - ``vec_limit``
     - 102
     - 25,470
     - 2,614 and 3,758
     - 33 and 38
     - 11 and 11 of 12
   * - ``vec_limit``
     - 103
     - 28,022
     - 2,674 and 3,051
     - 53 and 51
     - 10 and 11 of 12
   * - ``vec_limit``
     - 104
     - 29,335
     - 3,751 and 3,550
     - 56 and 35
     - 12 and 10 of 12
   * - ``vec_limit``
     - 105
     - 27,720
     - 3,253 and 3,596
     - 37 and 53
     - 10 and 12 of 12
   * - ``vec_limit_strict``
     - 442
     - 114,371
     - 39,457 and 24,412
     - 26 and 15
     - 8 and 8 of 8
   * - ``vec_limit_strict``
     - 101
     - 114,718
     - 32,324 and 32,400
     - 35 and 16
     - 7 and 8 of 8
   * - ``vec_limit_strict``
     - 102
     - 114,502
     - 39,589 and 35,586
     - 29 and 36
     - 8 and 8 of 8
   * - ``vec_limit_strict``
     - 103
     - 125,050
     - 43,243 and 46,200
     - 22 and 27
     - 8 and 8 of 8
   * - ``vec_limit_strict``
     - 104
     - 107,401
     - 39,440 and 37,126
     - 32 and 17
     - 8 and 8 of 8
   * - ``vec_limit_strict``
     - 105
     - 120,901
     - 39,040 and 34,156
     - 29 and 20
     - 8 and 6 of 8

The bound of the scalar atomics in the ``vec_stall`` tests is taken from
the Interface Specification, sections 12.2 and 15.5. A scalar shown in
cycle t, behind vector ops of which the last was accepted in cycle v, must
respond by max(t, v) + 1 + 4n + 10, with n the requests of its source at its
pipeline shown before it and accepted after t, and 10 the in-context bound
of 12.2 with c = 3, s = 3 and f = 0. A scalar of the other pipeline adds 5
cycles for the atomic intake to take the next request. The first vector op
over the limit waits for the oldest one, whose bound with k = 1, f = 1,
c = 3, s = 3 and one cycle for its operand read is a + R + 19 from its
acceptance a.

The ``vl1`` tests check that the first vector op behind the fill is not
accepted while the write of its line is in flight, that it is accepted
within the wait bound of the Interface Specification, section 15.5, and that
the AXI reads are accepted while it waits. Every request must be answered,
every response and the final DRAM content must match the reference model,
and a deadlock ends the run on the cycle watchdog of ``tb_top``. Once the
completion is released the scheduler has R = 60 and W = 40, WB_DELAY is 8,
and 64 read and 64 write credits are granted, so G_r = 0. The test fails if
no read credit is held at the completion.

The bound is built from section 12.2 (write-back decided) with w the cycle
of the write completion. The re-read command must be sent by w + 4 and its
data must return by d = w + 4 + R, and the line is available at T = d + 4. The wait ends with the first entry returned, so the
oldest holder, at the head of the line's queue, bounds it by
T + (c + 1) + 4 + (s - 1) with c = 0 and s = 2, plus 2f and one cycle for the
operand read when that holder is a vector op. One turn of the source arbiter
(4 cycles) is added for the acceptance. The bound of the longest-waiting
holder, which section 15.5 names, is larger by (n - 1)(c + 1)s cycles for n
holders and is printed only. In folding mode the response of the first
vector op is held to the write-back decided row from its acceptance, with
all n holders ahead of it, c = 3, s = 2, f = 1 and one cycle for the operand
read. In strict mode every queued op takes a residency of its own, for which
section 12.2 gives no period, so the response is printed and not bounded.

Two points are not checked. That ``amo_req_ready`` falls is not checked,
because the depth of the atomic intake is not specified. The tests print the
first handshake of the scalars of each pipeline, which came after the first
vector op was accepted in every run. The deadlock itself was not shown,
because no copy of the design without the rule was run.

The runs of ``make test`` with the eight ``vl1`` rows at their list seeds
are listed below. All eight passed, and each ``_ri`` row printed the same
figures as the row it repeats. In every run the re-read command came 4
cycles after the write completion and its data at the bound on d. The wait
is that of the first vector op, from its handshake to its response.

.. list-table:: Vector op refused beside a write-back in flight
   :header-rows: 1
   :widths: 30 8 18 22 22

   * - Test
     - Seed
     - Wait (cycles)
     - Accepted inside its bound
     - Answered inside its bound
   * - ``vl1_store_full``
     - 451
     - 408
     - 7 cycles
     - 1,013 cycles
   * - ``vl1_store_full_strict``
     - 452
     - 14,677
     - 7 cycles
     - Not bounded
   * - ``vl1_vec_limit``
     - 453
     - 563
     - 12 cycles
     - 600 cycles
   * - ``vl1_vec_limit_strict``
     - 454
     - 11,381
     - 12 cycles
     - Not bounded

The ``reread_wb`` rows measure the same re-read without the store or the
limit in the way. The scheduler has R = 60 and W = 40, WB_DELAY is 8, and
64 read and 64 write credits are granted. With w the cycle of the write
completion, the test fails if the re-read command comes after w + 4, its
data after w + 4 + R, or the queued ADD answers after T + (c + 1) + 4 +
(s - 1) with T = w + 8 + R, c = 0 and s = 1. It also fails if the ADD
answers after the write-back decided row in R and W from its acceptance,
a + R + W + c + 17, with W taken at the ports as the span from the write
command to the held completion. The decision itself is not seen at the
ports, so the cycles from the decision to the write command are not
checked.

The runs of ``make test`` with both rows at their list seeds are listed
below. Both passed.

.. list-table:: One ADD queued behind a write-back
   :header-rows: 1
   :widths: 26 8 22 22 22

   * - Test
     - Seed
     - Completion to re-read command
     - Answered inside the bound from the completion
     - Answered inside the bound from acceptance
   * - ``reread_wb``
     - 461
     - 4 cycles
     - 3 cycles
     - 11 cycles
   * - ``reread_wb_strict``
     - 462
     - 4 cycles
     - 3 cycles
     - 11 cycles

The response bound from the completion is met with 3 cycles to spare,
because T = d + 4 counts 3 cycles more than a fill takes to its first
response, so a re-read up to 3 cycles late is seen only by the checks of
the read command and of d. Both rows, ``vl1_store_full`` and
``vl1_vec_limit_strict`` were also run with the bound of the old row
(1 + G_r and a + R + W + c + 12), and on a copy of the RTL with a
deliberate one-cycle delay of the write completion in the scheduler
interface. All eight runs failed on the re-read command and on d, and none
on the response.

11.3 Figures
------------

The figures of the vector ops are listed below, each printed by the test
named and run with ``make test TESTS=<test>`` at the seed of its list line.
The targets are those of the Interface Specification, section 15.6.

.. list-table:: Figures of the vector reduce atomics
   :header-rows: 1
   :widths: 40 22 18 20

   * - Figure
     - Target
     - Measured
     - Test
   * - Vector op that hits a buffered line, handshake to
       ``amo_rsp_valid``, worst of 32
     - 9 cycles
     - 7 cycles
     - ``meas_vec_hit``
   * - 64 vector ops to one filling line, k-th response after the data,
       worst margin over d+3k+8
     - 0 cycles or less
     - 5 cycles inside
     - ``meas_vec_fold``
   * - Dependent vector ops to one line, cycles per op
     - 3
     - 3.00
     - ``meas_vec_fold``
   * - Four lines of pipeline 0 in contexts with 32 vector ops each,
       ops retired per cycle
     - 1
     - 1.00, 120 ops in 120 cycles
     - ``meas_vec_contexts``
   * - One vector op per line to distinct lines of pipeline 0 at
       R = W = 120, RMW lines per cycle
     - 0.5
     - 0.50
     - ``meas_vec_rmw``
   * - Read command to write command of each line of that run, for the
       buffer hold of 128 cycles
     - 128 cycles
     - 129 to 136 cycles (known issue)
     - ``meas_vec_rmw``
   * - Vector ops of pipeline 0 accepted and not yet answered in that run,
       peak
     - None
     - 67
     - ``meas_vec_rmw``
   * - 24 AXI partial writes beside a line with 97 vector ops queued, last
       accepted against the first vector op answered
     - Before it
     - 765 cycles before it
     - ``meas_vec_pwrite_beside``
   * - Scalar atomics behind 64 vector ops to one filling line, worst
       latency from the port, folding and strict
     - Bound of section 11.2
     - 6 and 130 cycles, 9 and 10 cycles inside
     - ``vec_stall``, ``vec_stall_strict``
   * - The same behind 100 vector ops, four of them over the limit
     - Bound of section 11.2
     - 44 and 923 cycles, 6 and 10 cycles inside
     - ``vec_stall_limit``, ``vec_stall_limit_strict``
   * - First vector op over the limit, acceptance after the oldest one's,
       folding and strict
     - R + 18 = 138 cycles
     - 127 cycles in both
     - ``vec_stall_limit``, ``vec_stall_limit_strict``

The ports do not show when the encoder captures a line, so the buffer hold
of the Interface Specification, section 15.6, is read from the span between
the read command and the write command of each line. That span also holds
the cycles from encoder capture to the write command. ``meas_vec_rmw_fadd``
sends one binary32 FADD per line in the same run and measured 130 to 137
cycles, one more than the run with the vector ops. Both lines are marked as known issues.

In strict mode no line stays idle in a buffer (section 11.2), so the scalar
atomics of ``vec_stall_strict`` and ``vec_stall_limit_strict`` find their
lines absent, and their bound adds R + 5 cycles, the difference between the
absent and in-context rows of section 12.2.


12 Requester Admission Limits
=============================

12.1 Reference model and checks
-------------------------------

The top-level testbench keeps the counts of the Interface Specification,
section 17.2, for every requester and class, from the port handshakes and
the admission observation point of ``snd_amo_port``. A request taken with its
admit bit high is counted at its handshake, and a held one in the cycle that
``adm_valid`` shows it leaving the input register. The counts under which a
request was admitted are lowered at its response handshake. The effective
class of every requester follows the class table as the register monitor
holds it, one cycle late, and only while the requester's count is zero. The
register monitor takes every write of ADMIT_CTRL, ADMIT_QUERY, ADMIT_LIMITn,
ADMIT_HELDn and ADMIT_CLASSn from the APB port, whichever task issued it,
and checks every read of the admission registers, the counts and the held
cycles included.

The checks below run in every cycle of every top-level test. The limits are
off after reset, so the tests of the earlier sections run them with every
requester 0 and every bit of the admit vector high.

.. list-table:: Checks of the admission limits
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Admit vector
     - Every bit of ``amo_req_admit`` equals the rule of section 17.3, with
       ROOM taken from ``<top>.u_admit.room``, and the vector is all ones in
       reset and in cycle 0
   * - Admission rule
     - With ENABLE set in the cycle before, an admission raises only counts
       below the REQ and CLASS limits of that cycle (section 17.12)
   * - Outcome at the handshake
     - A bit high is admitted in the handshake cycle, with ``adm_held``
       low. A bit low and a fenced class is answered DECERR and not counted.
       Any other request is held, and ``amo_req_ready`` is low in every
       cycle it is held
   * - Held request
     - Leaves in the first cycle in which it is fenced or its bit is high,
       and in no other cycle. A fenced or illegal one may wait for the
       DECERR queue within 64 cycles of a response stall
   * - Responses
     - A fenced request is answered DECERR with data 0 and lowers no count.
       No response comes for a request still held
   * - Accept order
     - An atomic accepted in a pipeline is the oldest admitted one of its
       class and of its requester there, and ``acc_src`` and ``acc_class``
       are those of its admission
   * - End of test
     - No request is held and every count is zero

The upstream of the testbench presents its queue in order and ignores the
admit vector. With ``amo_follow_admit`` set it presents the oldest queued
request whose bit is high in the cycle of presentation, choosing just after
the clock edge from the vector of the new cycle, and holds it until its
handshake as the valid/ready rules require.

12.2 Tests
----------

The tests are in ``dv/lists/admit_top.list``. Each runs with every check of
section 12.1. The tests of the design review rows are listed first.

.. list-table:: Tests of the admission limits
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Case
     - Cover point
   * - ``admit_al1``
     - Class 3 fenced by REQ 0. Requester 5 moved into class 3 while its bit
       is high and requests are outstanding, which keep class 0 until its
       count is zero. A following upstream then holds requester 5 back while
       others go on. Writes of classes and limits land every second cycle
       around presentations, with an upstream that ignores the vector and
       presents fenced requesters, which are answered DECERR
     - ``c_admit_class_deferred``, ``c_admit_fenced``
   * - ``admit_al2``
     - Aggressor of class 1 at LINES 8 sending 40 misses to distinct lines
       of pipeline 0 at R = 300, while 16 victims of class 0 send to their
       buffered lines. Exactly 8 aggressor lines are accepted before the
       first aggressor fill, every victim is answered within 32 cycles of
       its presentation and no victim line is written back
     - ``c_admit_lines_refused``
   * - ``admit_al3``
     - Four hot lines of pipeline 0 kept in the contexts by FADDs, and an
       atomic to a fifth buffered line, with YIELD_OPS 2 and 1. The victim
       is answered while every hot line still holds older ops, within
       12Y + 18 cycles of its acceptance (section 17.7 with s = 3, c = 3)
     - ``c_admit_yield``
   * - ``admit_al4``
     - Limits written below the counts with ENABLE clear, ENABLE set with
       the counts above them, a held request admitted only once the counts
       come down, a requester moved to a class with REQ 1, a move deferred
       while the requester has requests outstanding, and CLASS lowered
       below the class count
     - ``c_admit_waited``
   * - ``admit_al5``
     - Reset with a request queued at a following upstream, presented in
       cycle 0 and taken in cycle 1 with its bit high, for requesters 0
       and 201
     - ``c_admit_at_once``
   * - ``admit_limit_writes``
     - Random REQ, CLASS and LINES writes every 3 to 30 cycles, zero in 10%,
       over eight requesters of four classes, an upstream that ignores the
       vector
     - ``c_admit_waited``
   * - ``admit_class_writes``
     - Random class writes with requests outstanding on eight hot lines
     - ``c_admit_class_deferred``
   * - ``admit_enable_toggle``
     - ENABLE set and cleared in mid-traffic with low limits
     - ``c_admit_waited``
   * - ``admit_follow_writes``
     - The writes of the three tests above with a following upstream
     - ``c_admit_at_once``
   * - ``admit_fenced``
     - Requesters of a class with REQ 0 and of a class with CLASS 0 among
       admitted ones, then a held request whose class is fenced under it
     - ``c_admit_fenced``, ``c_admit_fenced_held``
   * - ``admit_decerr_limit``
     - Illegal requests of requesters at REQ 2 and CLASS 3, held, counted
       and answered DECERR, with ``amo_rsp_ready`` high in 40% of cycles
     - ``c_admit_waited``
   * - ``admit_lines``
     - LINES 4 of class 1 in pipeline 0 at R = 400: a request joining an
       entry of its class is accepted at the limit, eight further misses
       are refused while a class 0 victim goes on, all are accepted within
       40 cycles of raising the limit, and LINES 2 refuses nothing with
       ENABLE clear
     - ``c_admit_lines_refused``
   * - ``admit_rsp_backpressure``
     - REQ 2 and CLASS 3 in every class with ``amo_rsp_ready`` high in 25%
       of cycles, both kinds of upstream
     - ``c_admit_waited``
   * - ``admit_reset_waiting``
     - Reset with a request held at REQ 1 and one outstanding, then the
       first access after reset as in ``admit_al5``
     - ``c_admit_at_once``

``admit_al2`` and ``admit_al3`` check function. The figures of section 17.12
are measured by the tests of ``tb_tests_admit_meas``.

12.3 Cover points
-----------------

The cover points of the admission limits are in ``snd_top_cov``. They are
taken from the admission observation points, the accept interfaces, the
response port, the APB writes and the settings and intake pulses at the
ports of ``snd_pipe``, so the last three are defined from what those show.

.. list-table:: Cover points of the admission limits
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``c_admit_at_once``
     - A request admitted and counted at its handshake
   * - ``c_admit_waited``
     - A held request admitted and counted
   * - ``c_admit_fenced``
     - A request fenced at its handshake
   * - ``c_admit_fenced_held``
     - A held request fenced
   * - ``c_admit_class_deferred``
     - A write of ADMIT_CLASSn that changes the entry of a requester whose
       count is above zero
   * - ``c_admit_lines_refused``
     - With ENABLE set and a LINES limit below 255, a class keeps a request
       in its intake of a pipeline for 16 cycles with no place given back
       while that pipeline accepts atomics of another class. A class short
       of another resource shows the same, so the tests aimed at this point
       keep the other resources free
   * - ``c_admit_yield``
     - With YIELD_OPS below 64, a line is answered while four other lines
       of its pipeline still hold atomics accepted before its own

12.4 Results
------------

The tests of section 12.2 were run with ``make test TESTS=<test>`` on the
RTL of this revision, at the seeds of their list lines, and all 14 passed.
The counts that the testbench printed are listed below.

.. list-table:: Admissions seen by the tests of the admission limits
   :header-rows: 1
   :widths: 28 12 12 12 12 24

   * - Test
     - At once
     - Waited
     - Fenced
     - Held cycles
     - Other
   * - ``admit_al1``
     - 75
     - 10
     - 68 and 4 held
     - 150
     - 156 class writes deferred
   * - ``admit_al2``
     - 152
     - 0
     - 0
     - 0
     - 8 aggressor lines before its first fill, victims answered within
       6 cycles of presentation
   * - ``admit_al3``
     - 243
     - 0
     - 0
     - 0
     - Victim answered 10 cycles after acceptance at YIELD_OPS 2 and 1,
       every hot line still queued
   * - ``admit_al4``
     - 22
     - 5
     - 0
     - 740
     - 1 class write deferred
   * - ``admit_al5``
     - 2
     - 0
     - 0
     - 0
     - Presented in cycle 0, taken in cycle 1
   * - ``admit_limit_writes``
     - 329
     - 88
     - 180 and 3 held
     - 1,663
     - 117 register writes
   * - ``admit_class_writes``
     - 493
     - 107
     - 0
     - 1,048
     - 27 class writes deferred
   * - ``admit_enable_toggle``
     - 565
     - 35
     - 0
     - 400
     - 57 register writes
   * - ``admit_follow_writes``
     - 600
     - 0
     - 0
     - 0
     - 34 register writes
   * - ``admit_fenced``
     - 9
     - 6
     - 16 and 1 held
     - 177
     -
   * - ``admit_decerr_limit``
     - 8
     - 32
     - 0
     - 899
     -
   * - ``admit_lines``
     - 28
     - 0
     - 0
     - 0
     -
   * - ``admit_rsp_backpressure``
     - 323
     - 77
     - 0
     - 1,105
     -
   * - ``admit_reset_waiting``
     - 2
     - 0
     - 0
     - 41
     -

No fenced or illegal held request had to wait for the DECERR queue in these
runs, so that allowance of section 12.1 was not exercised. Of the tests of
the earlier sections, 22 of the top list (``smoke_read``, ``smoke_amo``,
``smoke_apb``, ``rand_mixed``, ``rand_amo_hot``, ``rand_init``,
``reset_mid``, ``backpressure``, ``tag_full``, ``rsp_blocked``,
``regs_map``, ``regs_reset``, ``meas_hit_latency``, ``meas_fold``,
``vec_smoke``, ``vec_decerr``, ``vec_reset``, ``x8_reset_first``,
``mode_switch``, ``retain_rc1``, ``wp_reset_first`` and ``hit_while_hot``)
were run with the checks of section 12.1 on the same RTL and passed. The
other lists were not run for this section.

12.5 Figures and random tests
-----------------------------

The figures of the Interface Specification, section 17.12, are measured by
the tests of ``dv/lists/admit_meas.list``. In each of them 16 victims
(requesters 96 to 111, class 2) send integer atomics of random op, size and
offset to two lines each, one in each pipeline, one atomic at a time with
gaps of 16 to 48 cycles, about 0.4 atomics per cycle together. Each victim
takes its two lines in turn, starting with a random one, so a victim line
has no request for at most two gaps and one atomic of the other line, 100
cycles plus that atomic's latency. Every victim line is made idle and dirty
in its buffer by a first add. The victims then run on while the aggressor
(requester 8, or 8 to 11, class 1) starts and settles, which keeps their
lines in use. WB_DELAY is 20,000 cycles except in ``admit_victims_misses``.
The aggressor keeps 8 requests queued at the upstream, which follows the admit vector. AXI is idle,
``amo_rsp_ready`` is high, R is 120 cycles, W is 60 cycles and the
scheduler grants 64 read and 64 write credits per subchannel. The victim atomics presented
after the aggressor has settled, 384 or a few more, are timed from the
first cycle on ``amo_req_valid`` to ``amo_rsp_valid``, and the worst is
printed as a ``figure:`` line.

The victim lines must stay buffered for the whole measurement. A write
command of a victim line seen in the window, or the last one of the line
between the victims' start and the window, more than WB_DELAY cycles after the
line's last acceptance comes from the idle timer, and fails every test of
the table as a fault of the stimulus. One within WB_DELAY cycles is an
early write-back. It is counted in every test and fails
``admit_victims_misses``. The slowest four victims are printed with the
read commands, read data and write commands of their lines, and
``+VICTIM_TRACE_FROM`` and ``+VICTIM_TRACE_TO`` print the request, admission,
accept, response and scheduler ports in each cycle of a range.

The tests of the figures are listed below.

.. list-table:: Tests of the admission figures
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Case and check
     - Target
   * - ``admit_victims_fadd``
     - Aggressor at its REQ limit of 32 with binary64 FADDs to one word of a
       hot line of pipeline 0. The aggressor's count must be 32 in at least
       half of the cycles of the measurement
     - 16 cycles
   * - ``admit_victims_fadd_off``
     - The same with ENABLE clear, for comparison. It passes whatever it
       prints
     - None
   * - ``admit_victims_vector``
     - Four aggressor requesters at REQ 32 and CLASS 112 with VFADD32 ops to
       one hot line of pipeline 0. The store entries held by vector ops,
       read from the vector store checker of pipeline 0, must be at 96 with
       a vector op admitted and waiting in at least half of the cycles
     - 16 cycles
   * - ``admit_victims_misses``
     - Aggressor at LINES 32 adding to distinct lines that miss, in both
       pipelines, WB_DELAY 400. The aggressor's idle lines keep their
       entries until written back, so WB_DELAY sets its miss rate. Victim
       lines stay below 400 idle cycles while victims answer within 300
       cycles. A write command of a victim line within 400 cycles of the
       line's last acceptance fails the test as an early write-back
     - 16 cycles, no victim line written back early
   * - ``admit_victims_yield``
     - Aggressor at REQ 32 with binary64 FADDs to one word of each of four
       hot lines of pipeline 0, YIELD_OPS 1. Each victim response is also
       checked against the bound of section 17.7 with s = 2, taking every
       line of the pipeline with an op accepted and not answered, beyond
       the four in contexts, as waiting ahead
     - 64 cycles and the bound of section 17.7
   * - ``admit_victims_yield_reset``
     - The same at YIELD_OPS 64, for comparison. It passes whatever it
       prints
     - None

``dv/lists/admitmeas.list`` runs the measuring tests of the top-level,
cache, vector and x8 lists again with ``+ADMIT_ENABLE=1``, which sets
ADMIT_CTRL.ENABLE at the reset values of the limits before the test starts
and again after each reset that the test applies. They must print the
figures of their own lines, apart from the cycles of the register write at
their start. The write after a test's reset runs beside the test, so up to
two cycles of its traffic may meet ENABLE still clear. The two lines of
``meas_vec_rmw`` keep the known issue of their own list. The pipeline unit
tests of the rates are not rerun, because their testbench drives the
admission settings at the ports of ``snd_pipe``.

The random tests of ``admit_meas.list`` draw requesters 0 to 255 (0 to 5 in
``admit_rand_few``) over a random class table, with ENABLE set and random
limits at the start, in folding and strict mode, with the retained line
cache, vector ops and the x8 mode in some rows, and with response
backpressure in every row. Every 75 to 225 cycles (30 to 90 in
``admit_rand_switch``) one of the writes below lands in traffic, and the
reference model and the checks of section 12.1 run throughout. Each run
must show at least one admission checked against limits in force and one
class write deferred by a count above zero. A run whose upstream keeps
queue order must also show a fenced request and a request held in the input
register. An upstream that follows the vector presents no fenced requester.

The writes are listed below.

.. list-table:: Register writes of the random admission tests
   :header-rows: 1
   :widths: 15 85

   * - Share
     - Write
   * - 40%
     - One class's limits: REQ 1 to 4 or 1 to 48, CLASS 1 to 8 or 1 to 160,
       LINES 1 to 4 or 1 to 48, each at its largest value in one draw of
       ten. One write in five at random, and the third of every five, sets
       REQ or CLASS to 0 instead
   * - 30%
     - One ADMIT_CLASSn register, random. Half of them hold a requester
       with requests outstanding, when there is one
   * - 10%
     - ENABLE cleared, and set again 75 to 300 cycles later
   * - 10%
     - YIELD_OPS 0 to 127
   * - 10%
     - With ``+FOLLOW=2`` the upstream switches between queue order and
       following the vector, otherwise another limit write

The rows of the random admission tests are listed below. Each has a fixed
seed in its list line, and every row runs with ``amo_rsp_ready`` high in 85%
of cycles unless stated.

.. list-table:: Rows of the random admission tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Setting
   * - ``admit_rand``
     - Folding, upstream in queue order
   * - ``admit_rand_follow``
     - Folding, upstream following the vector
   * - ``admit_rand_switch``
     - Folding, upstream switching, writes every 30 to 90 cycles
   * - ``admit_rand_few``
     - Folding, upstream switching, requesters 0 to 5
   * - ``admit_rand_bp``
     - Folding, upstream switching, ``amo_rsp_ready`` high in 40% of cycles
   * - ``admit_rand_strict``, ``admit_rand_strict_follow``
     - Strict, upstream in queue order and following the vector
   * - ``admit_rand_retain``, ``admit_rand_retain_strict``
     - Retained line cache on, folding with the upstream switching, and
       strict in queue order
   * - ``admit_rand_vec``, ``admit_rand_vec_strict``
     - 30% of the atomics vector ops, folding with the upstream switching,
       and strict in queue order
   * - ``admit_rand_x8``
     - MODE.ECC_X8 set, folding, upstream switching
   * - ``admit_rand_x8_vec_retain``
     - MODE.ECC_X8 set, retained line cache on, 20% vector ops, folding,
       upstream switching

12.6 Figures measured
---------------------

The figures below were printed by the tests named, each run with
``make test TESTS=<test>`` at the seed of its list line, on the RTL of this
revision. The figures in parentheses come from the same tests run with
``SEEDS="7101 7102"``. The targets are those of the Interface
Specification, section 17.12.

.. list-table:: Figures of the admission limits
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - Measured
     - Test
   * - Worst victim latency from presentation, aggressor at its REQ limit
       of 32 binary64 FADDs on one hot line of pipeline 0
     - 16 cycles
     - 7 cycles, the aggressor at 32 in 684 of 995 cycles (7 and 8)
     - ``admit_victims_fadd``
   * - The same with ENABLE clear, the aggressor at up to 516 outstanding
     - None
     - 15 cycles (16 and 20)
     - ``admit_victims_fadd_off``
   * - Worst victim latency from presentation, aggressor VFADD32 ops
       holding the 96 entries of pipeline 0
     - 16 cycles
     - 9 cycles, 96 entries with a vector op waiting in 635 of 1,030
       cycles (9 and 10)
     - ``admit_victims_vector``
   * - Worst victim latency from presentation, aggressor missing on
       distinct lines at LINES 32
     - 16 cycles
     - 130 cycles, missed, known issue (16 at the list seed and 21 and 18
       at seeds 7101 and 7102 before the READY candidate was held)
     - ``admit_victims_misses``
   * - Victim lines written back early in that run
     - 0
     - 1, missed, known issue (0, 1 and 0 before the READY candidate was
       held)
     - ``admit_victims_misses``
   * - Victim lines written back by their idle timer in the window, in
       every test of the table
     - 0
     - 0 in every run
     - every ``admit_victims`` test
   * - Worst victim latency from presentation, aggressor on four hot lines
       of pipeline 0, YIELD_OPS 1
     - 64 cycles
     - 30 cycles (21, 32 and 25 before the READY candidate was held)
     - ``admit_victims_yield``
   * - Worst victim response against the bound of section 17.7 in that run
     - 0 cycles or less
     - 2 cycles inside, and 1 to 2 inside at seeds 1 to 6 (before the
       READY candidate was held 2 inside, 5 late and 2 inside at the list
       seed and seeds 7101 and 7102)
     - ``admit_victims_yield``
   * - The same at YIELD_OPS 64
     - None
     - 493 cycles, 1 cycle inside the bound (before the READY candidate
       was held 500, 401 and 770 cycles, 2 inside, 2 inside and 239 late)
     - ``admit_victims_yield_reset``

Before the victims took their lines in turn they chose a line at random,
so a victim line could sit idle for more than WB_DELAY. In
``admit_victims_misses`` with random line choice and the account of the
slowest victims added, such a line was written back by its idle timer 406
cycles after its last response, and the next victim atomic to it missed and
was answered 130 cycles after its presentation, its read command 4 cycles
after presentation. At seeds 7101 and 7102 three lines were written back
410 to 415 cycles after their last acceptance, and the two victim atomics
that next came to such a line found it write-pending and were answered 173
and 179 cycles after presentation. The earlier figure of 130 cycles came
from such a run and does not measure the case. The same two runs had four
early write-backs, 6 to 9 cycles after the line's last acceptance. Two of
them came in the cycle of the line's last response, and the next victims
to those lines took 153 and 155 cycles.

In the runs at seeds 7101 and 7102 the slowest victims hit their own lines
and no command of those lines was seen between presentation and response.
They were accepted 2 cycles after presentation and answered 19 and 16
cycles after acceptance. ``amo_rsp_valid`` was high in every cycle from
well before the acceptance to after the response, in runs of up to 102
cycles in the window at seed 7102, and 12 of the 18 and 8 of the 15
responses sent between acceptance and response went to the aggressor. At
seed 7101 a victim line of pipeline 1 was written back 9 cycles after its
last acceptance, while its atomic's response was still waiting and at most
32 aggressor lines of that pipeline lay between acceptance and write
command.

Every test of ``admitmeas.list`` passed, and the two lines of
``meas_vec_rmw`` failed as in their own list. Each printed the figure of
the tables of the README with ENABLE clear, except the strict total of
``meas_modes``, 14,021 cycles against 14,025. The same test run with ENABLE
clear on this revision also printed 14,021 cycles, so the change does not
come from ENABLE. ``meas_vec_contexts`` retired 119 ops in 119 cycles,
1.00 per cycle, against 120 in 120 in its own figure, and was not run with
ENABLE clear on this revision.

12.7 READY Lines, Context Yield and LINES Waits
-----------------------------------------------

The tests below check how READY lines of several classes reach the
contexts, the yield bound of the Interface Specification, section 17.7,
and how long a class waits at its LINES limit. Their rows are in
``dv/lists/ready.list``, ``dv/lists/admit_meas.list`` and
``dv/lists/pipe.list``. The bound checker ``snd_entry_class_chk``, bound
in every pipe and top-level test, records the class of each entry at its
allocation and checks in every cycle that each class count of each
pipeline equals the entries of that class that are not free.

.. list-table:: READY, yield and LINES tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Case
   * - ``ready_two_aggr`` and its rows
     - Victims of a third class on their buffered lines beside two
       aggressor classes missing at LINES 24 on pipeline 0, with one or two
       ops a line, hot lines and YIELD_OPS 1 in some rows. Victims within 16
       cycles and no victim line written back early. The rows with LINES
       summing to 56 show the early write-back mark of section 11.2
   * - ``ready_class_fair``
     - Two classes keeping many lines READY on pipeline 0, each atomic
       checked against the bound of a load by class, and neither class
       starved
   * - ``ready_axi_mix``
     - AXI partial writes and reads on lines of no class beside class 0
       atomics, limits disabled, reference-model checked, worst atomic and
       AXI latency printed
   * - ``ready_rand``
     - Random classes and limits, misses and hits, folding, with a request
       age watchdog
   * - ``yield_burst_8``, ``yield_burst_16``
     - Bursts of 8 or 16 lines on pipeline 0 with YIELD_OPS 1, each victim
       checked against the bound of section 17.7 counted over every line of
       the pipeline that holds ops between its acceptance and its response
   * - ``pipe_hot_retain2_yield1``
     - YIELD_OPS 1 with RETAIN_CTRL.MIN_OPS 2: turns ended by a yield with
       ops queued make their residency hot, at least 50 cache hits
   * - ``pipe_class_wait``
     - LINES 1 and 0 in two classes, lines made write-pending by AXI and
       atomic writes, re-reads that keep their class, AXI reads joining a
       waiting entry and class atomics joining a lone read, with the test's
       own count of each class's entries
   * - ``pipe_lines_release``
     - A class waiting at LINES taken again 3 cycles after the limit is
       raised or ENABLE cleared
   * - ``pipe_lines_idle``
     - A class at LINES 2 whose two entries hold idle dirty lines at
       WB_DELAY 30,000, then a further miss of the class (bound 600 cycles)
   * - ``pipe_lines_busy``
     - A class at LINES 1 in strict mode whose entry's line takes an AXI
       partial write every 60 cycles, then a further miss of the class
       (bound 600 cycles)

``ready_two_aggr``, ``ready_two_aggr_one``, ``ready_two_aggr_one_wb``,
``ready_two_aggr_56``, ``ready_class_fair``, ``pipe_class_lines``,
``pipe_lines_idle`` and ``pipe_lines_busy`` fail and are known issues
(Known Issues document, section 6.1). So do ``ready_fair`` and
``ready_fair_ri`` of the top-level list, whose check that a line waited
for a context is no longer met with the READY candidate held.

13 Admission Unit Test
======================

``tb_admit`` tests ``snd_admit`` on its own against a model written from
the Interface Specification, section 17. The testbench takes the places of
the atomic port, both pipelines, the response merge and the register file,
and drives the unit only as they would. At most one request is admitted or
fenced in a cycle, a legal request names its pipeline, a place is given back
in the cycle after the tracker takes its request, at most one place per
pipeline and cycle, and a response comes only for a request that was counted.

13.1 Model
----------

The model keeps the count of every requester and class, the effective class
of every requester, the places of each class intake in each pipeline, the
held cycle counters and the register values of the cycle before. It advances
at each rising edge from the inputs of the cycle, in the order of the
specification: a held cycle is counted under the effective class of its
cycle after a clear of the same cycle, then the admission and the response
change the counts, the places follow the admission and the pops, and every
requester whose count is then zero takes its ADMIT_CLASS entry. The admit
bits are computed from the formula of section 17.3.

The port model presents a request, looks up its admit bit and fenced flag in
the model, and admits it, fences it or holds it in its input register by the
table of section 17.4. A held request is checked again in every cycle. A
fenced or illegal held request leaves the input register only when the
DECERR queue has a place, which is free in ``+decerr_pct`` percent of the
cycles. Register writes made between two cycles are the register values of
the second, as the register file gives them from the cycle after the access
phase. Reset returns the registers to their reset values, and no request is
presented before cycle 1.

13.2 Checks
-----------

In every cycle, and in every cycle of reset, the testbench compares with the
model all 256 bits of ``admit``, ``room``, the four class counts, the four
held counters, the query result for a requester drawn each cycle, and the
look-up results for the presented and the held requester. ``admit`` must be
all ones in reset and in cycle 0. The checker ``snd_admit_chk`` and the cover
points of ``snd_admit_cov`` are bound in the unit build. The checker keeps
shadow counts of its own and checks the admission rule, the counts against
admissions less responses, the admit vector, room and places, the held
counters, the look-ups and the obligations of the neighbours. Both are also
listed in the top-level build (``dv/tb/tb.f``).

13.3 Tests
----------

The tests of ``dv/lists/admit.list`` are listed below. The random tests run
16 to 30 bursts of 500 cycles with new rates of presentation, acceptance and
response, and one register write on average every ``+write_gap`` cycles:
ENABLE toggled, REQ or CLASS limits of 0 to 14, limits set to their largest
value, or a class table entry of one of 12 requesters changed.

.. list-table:: Tests of the admission unit
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Seed
     - Stimulus
   * - ``admit_counts``
     - 1
     - Six admissions and an illegal one of one requester counted and
       answered, then one requester and two requesters of one class
       admitted and answered in the same cycles
   * - ``admit_class_defer``
     - 2
     - A class write with three requests outstanding, which takes effect
       only when the count is zero. Review case AL-1: requester 5 moved into
       the fenced class 3 while its bit is high, admitted in class 0, then
       fenced at four handshakes and never counted or held
   * - ``admit_room``
     - 3
     - Four places of class 1 taken in pipeline 0, so that a request of the
       class for pipeline 1 is held. The place given back in the cycle after
       an acceptance, and room in the cycle after that. Then random traffic
       in all classes, with acceptance slower than the requests
   * - ``admit_lower``
     - 4
     - Review case AL-4: limits lowered below a class count of 12, a request
       admitted by the old limits in the first cycle of the new ones, the
       next held until the count falls, then traffic against limits moved
       up and down
   * - ``admit_fence``
     - 5
     - Requests of classes with REQ 0 and with CLASS 0 fenced, a held
       request fenced in the second cycle of a fence of its class, and
       admission with ENABLE clear
   * - ``admit_enable``
     - 6
     - ENABLE toggled 30 times in random traffic of 16 requesters with REQ
       limits of 1 to 3 and CLASS limits of 2 to 8
   * - ``admit_held``
     - 7
     - Held cycles counted from the cycle after the handshake, a clear in a
       held cycle, clears in random cycles, and a clear of every counter
   * - ``admit_random_1``, ``admit_random_2``
     - 11, 12
     - 30,000 cycles of random traffic, a write every 40 and every 10
       cycles
   * - ``admit_random_reset``
     - 13
     - The same with eight resets in mid-traffic. After each, review case
       AL-5: all ones in reset and cycle 0, and a request of cycle 1 admitted
   * - ``admit_random_init``
     - 14
     - 20,000 cycles with two resets, every flop of ``snd_admit`` started
       from a random state

13.4 Cover points
-----------------

The cover points of the admission unit are in ``snd_admit_cov``, bound into
``snd_admit``. They are taken from the ports of the unit and the register
values of the cycle before, so a request that leaves the input register is
one admitted or fenced while ``hold_valid`` is high. The points and a test
that hits each are listed below.

.. list-table:: Cover points of the admission unit
   :header-rows: 1
   :widths: 30 48 22

   * - Cover point
     - Case
     - Test
   * - ``c_admit_at_once``
     - A request admitted and counted at its handshake
     - ``admit_counts``
   * - ``c_admit_after_hold``
     - A held request admitted
     - ``admit_room``
   * - ``c_admit_fenced``
     - A request fenced at its handshake
     - ``admit_fence``
   * - ``c_admit_fenced_held``
     - A held request fenced
     - ``admit_fence``
   * - ``c_admit_fenced_req``, ``c_admit_fenced_class``
     - A request fenced by a REQ limit of 0, and by a CLASS limit of 0
     - ``admit_fence``
   * - ``c_admit_class_deferred``
     - A request counted under the class of its requester's outstanding
       requests, which differs from the table entry of the cycle before
     - ``admit_class_defer``
   * - ``c_admit_room_low``
     - A class without room in a pipeline
     - ``admit_room``
   * - ``c_admit_held_room``
     - A request held while its class has no room
     - ``admit_room``
   * - ``c_admit_over_limit``
     - A class count above its CLASS limit while ENABLE is set, after the
       limit was lowered
     - ``admit_lower``
   * - ``c_admit_same_requester``
     - An admission and a response of one requester in one cycle
     - ``admit_counts``
   * - ``c_admit_same_class``
     - An admission and a response of two requesters of one class in one
       cycle
     - ``admit_counts``

13.5 Results
------------

On the admission unit of its first revision, ``make test`` with ``TESTS``
set to the eleven tests of ``dv/lists/admit.list`` passed all of them in the
simulator, with no mismatch against the model and no assertion of
``snd_admit_chk`` failed. The random tests admitted 7,743 to 13,614 requests
each, 495 to 879 of them after holding, and fenced 293 to 741. The bounded
proof of the Formal Proofs document covers the same properties at small
sizes.

The following was not run or not reached:

* ``make coverage`` was not run with these tests, so the line and branch
  figures of ``snd_admit`` and the hit counts of the points of section 13.4
  were not measured. The tests that the table names were chosen from the
  outcome counts that ``tb_admit`` prints, not from the coverage data.
* The checker is bound in every top-level test of ``make test`` through
  ``dv/tb/tb.f``, and the top-level admission tests of section 12 passed
  with it. No top-level run was made with a planted fault in the port or
  the pipelines to show that its neighbour assertions fire.
* A held counter was never driven to saturation in simulation, which needs
  2^32 held cycles. Saturation is reached only in the bounded proof, with
  2-bit counters.
* No fault was planted in a copy of ``snd_admit`` to show that the tests
  and the checker fail on it, because the testbench was written without
  reading the unit's RTL.
* The unit is driven by the port, pipeline and response models of the
  testbench, which follow the Interface Specification. That the real port,
  pipelines and response merge meet the same obligations is checked by the
  neighbour assertions of ``snd_admit_chk`` only in the top-level tests.

14 Corrected Lone Reads Held for a Buffer
=========================================

The tests of this section build the case of the Interface Specification,
section 9.3, in which the fill of a lone AXI read is corrected on an
unmarked device while no replay context and no line buffer of its pipeline
is free. The corrected line then waits in the read's reorder buffer slot
until a buffer is given to it, and is written back from there without a
second read. The tests are in ``dv/tb/tb_tests_held.svh`` and their rows in
``dv/lists/top.list``.

14.1 Set-up
-----------

Each directed test resets the engine with a read latency of 10 cycles, a
write completion latency of 20 cycles, 64 read credits and one write credit
per subchannel, and the reset values of MODE. WB_DELAY is written 0. One ADD
to a line of pipeline 0 spends the write credit, and from then on the
scheduler model grants no write credit until the test asks for it. 84 ADDs
of size 3 and operand 1 to distinct absent lines of pipeline 0 follow, one
per cycle. Their dirty lines take the four write-out slots, the four
contexts and the 64 buffers of the pipeline, and the remaining ADDs wait at
the atomic port. The test fails when every ADD is accepted, because the
buffers might then not all be taken. The upstream presents only requesters
whose admit bit is high, so that an atomic of another class reaches the
tracker past the ADDs that wait.

400 cycles after the first of the 84 ADDs, a lone read (ARLEN 0, ARSIZE 6,
INCR) is sent to an absent line L of pipeline 0, whose DRAM copy has one
failed symbol of device 8 in codeword 3. Its read command is in cycle r and
its data in cycle r + 10, which the test checks. In cycle r + 110 a symbol
of device 3 fails in codeword 6 of the DRAM copy, so that any further read
of L decodes UE, and write credits are granted again. The reference model
keeps the corrected line as the value of L, so a response that a second
read of L changed is reported as a mismatch. The testbench counts the error
events of every line and the cycles of the read commands of L.

The scheduler model takes a persistent pattern per line
(``persist_pattern``), which it adds to every read of the line whatever the
engine writes to it, as a failed device would. The pattern must decode to
the stored line.

14.2 Tests
----------

The directed tests are listed below. Each also checks that every request
gets exactly one response, as the reference model predicts it, and that
the DRAM content equals the model at the end.

.. list-table:: Tests of held lone reads
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks
   * - ``held_lone_ce``
     - The set-up above, then a later read of L once L is written back
     - The R beat OKAY, RUSER 0 and the corrected line, before cycle
       r + 110. One read command and one event for L, CORRECTED on
       device 8. One write command of L, whose codeword and the DRAM copy
       after it decode CLEAN to the original line. The later read OKAY and
       RUSER 0. CE_COUNT of device 8 at 1, the other counters of
       subchannel 0 and UE_COUNT0 at 0, and one error log record, for L
   * - ``held_lone_ce_persist``
     - The same with the failed symbol of device 8 on every read of L, no
       second failure and no later read
     - The same up to the write-back, the line written back clean
   * - ``held_lone_queue``
     - The set-up, then, while L waits in its slot, an ADD from a requester
       of class 1 to bytes 16 to 23 of L, a partial write of bytes 16 to 19
       and a second read of L, each sent once the one before is accepted
     - All three accepted before cycle r + 100. The ADD returns the
       corrected word, and the second read and the write-back carry the
       corrected line with the ADD and the write applied in that order. One
       read command, one event and one record
   * - ``held_lone_many``
     - The set-up with eight lone reads three cycles apart, line i with a
       failed symbol in codeword i of devices 0, 1, 2, 4, 5, 7, 8 and 9,
       then four INCR bursts of 64 beats over 4 KB pages with RREADY high
       in 30% of the cycles. A second device of each line fails before the
       credits return, after the page reads or 3,000 cycles
     - The R beats of the lone reads before the credits return. Per line
       one read command, one event and one write-back of the corrected
       line. CE_COUNT at 1 on each of the eight devices and eight records.
       Every page beat answered, before or after the credits return

14.3 Random rows
----------------

``rand_knobs`` takes two plusargs for these rows, listed below.

.. list-table:: Plusargs of the held rows
   :header-rows: 1
   :widths: 24 76

   * - Plusarg
     - Effect
   * - ``+HOLD_WR=N``
     - The write credits of both subchannels are withheld for N/2 to 3N/2
       cycles at a time, with grants of 50 to 50 + N/4 cycles between them,
       until every request is issued
   * - ``+HELD_COUNT=N``
     - The run counts the CORRECTED fills of residencies that held only
       reads, and those among them that met a full pipeline, prints both,
       and fails with fewer than N of the latter

A full pipeline is not seen inside the engine, so the count estimates it.
A fill is taken to meet one when at least 72 lines of its pipeline wait for
a write-back, as many as its 64 buffers, 4 contexts and 4 write-out slots
hold. A line waits when a write or a performed atomic of it was accepted
after its last write command, or when a corrected fill of reads alone found
room by the same count and no read command of the line followed, and no
write of it is in flight. A line held in a slot that a write then meets is
counted although it holds no buffer, and a line made dirty in another way is
missed, so the figure is an indication and not a measurement. Up to 82
waiting lines were counted in one pipeline.

The rows are listed below. Both use 256 AXI IDs, so that a read waiting for
a busy line holds back few others, and pools of 1,000 lines or more, so that
few reads meet a line in the engine.

.. list-table:: Random rows of held lone reads
   :header-rows: 1
   :widths: 24 76

   * - Row
     - Traffic
   * - ``held_rand_withheld``
     - 3,000 requests over 3,000 lines and one hot line, 50% reads and 35%
       writes, device errors on 25% of DRAM reads, write credits withheld
       about 3,000 cycles at a time. At least 10 fills must meet a full
       pipeline
   * - ``held_rand_writes``
     - 3,000 requests over 1,000 lines, 45% reads and 40% writes, half of
       them full, device and bit errors on 15% of DRAM reads each, WB_DELAY
       0, write credits withheld about 3,000 cycles at a time. At least 10
       fills must meet a full pipeline

14.4 Results
------------

``make test`` ran each of the six rows on its own, first on the engine
before the held line was built and then on the revision that builds it. On
the engine before it, the four directed tests failed as listed below, and
the two random rows passed.

.. list-table:: Held lone reads on the engine before the held line
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Outcome
   * - ``held_lone_ce``
     - A second read command of L in cycle r + 118, whose fill decoded UE
       and gave a second event. L not written back, the later read answered
       with RUSER 1, UE_COUNT0 at 2 and three records. FAIL
   * - ``held_lone_ce_persist``
     - A second read command in cycle r + 118 and a second CORRECTED event,
       CE_COUNT of device 8 at 2, L written back once. FAIL
   * - ``held_lone_queue``
     - A second read command in cycle r + 118 with a UE fill. The ADD
       answered POISON, the second read with RUSER 1, and L written back
       poisoned. FAIL
   * - ``held_lone_many``
     - Each line read a second time after the credits returned, with a UE
       fill and a second event, and none written back. UE_COUNT0 at 8 and
       16 records. FAIL
   * - ``held_rand_withheld``
     - 420 corrected fills of reads alone, 24 of them at a full pipeline.
       PASS
   * - ``held_rand_writes``
     - 516 corrected fills of reads alone, 17 of them at a full pipeline.
       PASS

On the revision with the held line all six rows passed. In the directed
tests the lone read's R beat came 17 cycles after its read command and its
line had one read command and one event. In ``held_lone_ce`` the line was
written back 256 cycles after the credits returned, with 84 other dirty
lines sharing the one write credit. In ``held_lone_many`` every page read
was answered before the credits returned. ``held_rand_withheld`` counted 482 corrected
fills of reads alone, 41 of them at a full pipeline, and
``held_rand_writes`` 357 and 20.

The following was not run or not reached:

* ``make coverage`` was not run with these tests. The transition that
  section 7 lists as reached by no test belongs to the engine before the
  held line, and the coverage of the new one was not measured.
* No test checks the cycle without an R beat when a held line is read from
  its slot, a held line with the retained line cache enabled, or a reset
  while a line is held.
* The random rows were run at their list seeds only.
