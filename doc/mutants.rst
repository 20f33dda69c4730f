.. ============================================================================
.. mutants.rst : planted one-line faults and what catches them
.. ============================================================================

==========================
Soundings-AMO Mutant Table
==========================

1 Mutants
=========

The mutant table measures whether the tests notice a wrong line of RTL. Each
row is a deliberate test bug: one line of one RTL file, its old text, the
faulty new text that replaces it, and the test expected to catch the fault.
A fault is only ever applied to a copy of ``rtl/`` and ``dv/`` in the build
folder. No row is a switch, a define or a parameter of the product, and the
RTL in the repository never holds a mutant.

The table is ``dv/mutants/mutants.tsv``. ``make mutants`` runs
``scripts/run_mutants.py``, which copies the tree for each row, finds the old
text by exact match nearest the row's line number, replaces it, and runs the
row's test from the test lists. Only rows whose file is listed in
``dv/mutants/enabled.txt`` run, that is, files whose unit tests pass.

A mutant is killed only when its test reports a failure: a failed check, a
failed assertion of a bound checker, or the cycle watchdog of the testbench.
A build error or a wall-clock time-out is not a kill. A mutant whose test
passes survives. A survivor with a proof file in ``dv/mutants/proofs/`` has
its equivalence proof run by the same target and counts as proved only when
the proof passes (section 4.2). A survivor listed in ``dv/mutants/open.txt``
is reported as open. Any other survivor fails the target.

2 Drawing the Lines
===================

``scripts/draw_mutants.py`` draws the lines once and appends rows. The
candidates are the statements and conditions of the unit RTL in ``rtl/axi``,
``rtl/amo``, ``rtl/ecc``, ``rtl/pipe``, ``rtl/mgmt`` and ``rtl/top``. Include
files, the common modules, declarations, parameters and lines that name
``rst_n`` are left out, and so is any line that no operator applies to. A line
is control logic when it is a condition, or when it drives or tests a valid,
ready, state, enable, count, pointer, full, empty, grant or stall, or holds a
comparison or a logical operator. Every other line is data.

Half of the draw comes from each class. The candidates of a class are drawn
with ``shuf -n`` fed by a random source keyed by a seed, so that a draw with
the same seed on the same RTL picks the same lines. Each line takes the first
operator of the fixed list below that applies to its right-hand side or
condition, with bit selects, widths and replication counts masked out, and
the first match is replaced. Lines already in the table are never drawn
again, and later draws only add rows.

The fixed operator list is given below, in the order it is tried.

==================  ===========  ===========
Operator            Old          New
==================  ===========  ===========
eq-to-ne            ``==``       ``!=``
ne-to-eq            ``!=``       ``==``
and-to-or           ``&&``       ``||``
or-to-and           ``||``       ``&&``
lt-to-le            ``<``        ``<=``
gt-to-ge            ``>``        ``>=``
plus-to-minus       ``+``        ``-``
minus-to-plus       ``-``        ``+``
one-to-zero         ``1'b1``     ``1'b0``
zero-to-one         ``1'b0``     ``1'b1``
drop-not            ``!``        removed
drop-invert         ``~``        removed
bitand-to-bitor     ``&``        ``|``
bitor-to-bitand     ``|``        ``&``
xor-to-or           ``^``        ``|``
==================  ===========  ===========

The draw of 30 rows holds 15 control and 15 data lines, 18 of them in the
line pipeline. The seed of the committed draw is not recorded in the
repository, so the draw cannot be repeated from the repository alone.

3 Table and Results
===================

Three rows have left the table since the draw, each because its line is
gone. They stay in the table file as comment lines with their reason, listed
below.

====  ===============================  ======================================
ID    File                             Reason
====  ===============================  ======================================
M07   ``pipe/snd_rsp_queue.v``         File removed from the design
M13   ``pipe/snd_rsp_queue.v``         File removed from the design
M27   ``pipe/snd_hazard_tracker.v``    Line rewritten for the write-pending
                                       table
====  ===============================  ======================================

The remaining 27 rows are listed below with the result of ``make mutants
BUILD=build/mutfix`` on the RTL of this revision. File paths are relative to
``rtl/``, and runs of spaces in the old and new text are shown as one space.
The table file holds the exact text.

.. list-table::
   :header-rows: 1
   :widths: 5 15 7 30 30 13 10

   * - ID
     - File
     - Class
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - ``pipe/snd_free_list.v``
     - control
     - ``fl_wr_ptr_q <= {W{1'b0}};``
     - ``fl_wr_ptr_q <= {W{1'b1}};``
     - ``pipe_random_1``
     - killed
   * - M02
     - ``axi/snd_axi_write.v``
     - control
     - ``axw_count_q <= {COUNT_W{1'b0}};``
     - ``axw_count_q <= {COUNT_W{1'b1}};``
     - ``axi_random_1``
     - killed
   * - M03
     - ``pipe/snd_hazard_tracker.v``
     - control
     - ``ld_valid[cc_ctx] = 1'b1;``
     - ``ld_valid[cc_ctx] = 1'b0;``
     - ``pipe_random_1``
     - killed
   * - M04
     - ``ecc/snd_ecc_decoder.v``
     - control
     - ``assign dec_zero_s1[j] = (syndrome0 == {SYM_W{1'b0}}) && (syndrome1 == {SYM_W{1'b0}});``
     - ``assign dec_zero_s1[j] = (syndrome0 != {SYM_W{1'b0}}) && (syndrome1 == {SYM_W{1'b0}});``
     - ``ecc_vectors_b2b``
     - killed
   * - M05
     - ``amo/snd_fp_add.v``
     - control
     - ``wire fpa_a_frac_zero = (fpa_a_frac == {FRAC_W{1'b0}});``
     - ``wire fpa_a_frac_zero = (fpa_a_frac != {FRAC_W{1'b0}});``
     - ``fp_add_gaps``
     - killed
   * - M06
     - ``mgmt/snd_regs.v``
     - control
     - ``if (regs_hit_lim_lo && regs_byte_we[b]) begin``
     - ``if (regs_hit_lim_lo || regs_byte_we[b]) begin``
     - ``regs_apb``
     - killed
   * - M08
     - ``pipe/snd_line_buffer.v``
     - control
     - ``wire rd_en = (b == 0) ? rd0_valid : rd1_valid;``
     - ``wire rd_en = (b != 0) ? rd0_valid : rd1_valid;``
     - ``pipe_random_1``
     - killed
   * - M09
     - ``pipe/snd_sched_if.v``
     - control
     - ``assign sif_rd_push = rd_valid && !sif_rd_bypass;``
     - ``assign sif_rd_push = rd_valid || !sif_rd_bypass;``
     - ``sched_if_credits``
     - killed
   * - M10
     - ``pipe/snd_rr_pick.v``
     - control
     - ``rp_ptr_q <= rp_index + 1'b1;``
     - ``rp_ptr_q <= rp_index - 1'b1;``
     - ``rr_pick_fair``
     - killed
   * - M11
     - ``pipe/snd_hazard_tracker.v``
     - control
     - ``assign trk_stall_entry = req_valid && !tk_hit && !tk_free_any;``
     - ``assign trk_stall_entry = req_valid || !tk_hit && !tk_free_any;``
     - ``pipe_hit_entries_full``
     - killed
   * - M12
     - ``mgmt/snd_regs.v``
     - control
     - ``wire regs_hit_threshold = (apb_paddr == REG_CE_THRESHOLD);``
     - ``wire regs_hit_threshold = (apb_paddr != REG_CE_THRESHOLD);``
     - ``regs_apb``
     - killed
   * - M14
     - ``mgmt/snd_error_log.v``
     - control
     - ``wire log_pop = cmd_log_pop && (log_level_q != {LEVEL_W{1'b0}});``
     - ``wire log_pop = cmd_log_pop && (log_level_q == {LEVEL_W{1'b0}});``
     - ``error_log_random``
     - killed
   * - M15
     - ``pipe/snd_hazard_tracker.v``
     - control
     - ``wire tk_go = req_valid && !tk_collide && (tk_hit || tk_free_any) && (!tk_need_buf || a4_ok) && tk_port_ok &&``
     - ``wire tk_go = req_valid || !tk_collide && (tk_hit || tk_free_any) && (!tk_need_buf || a4_ok) && tk_port_ok &&``
     - ``pipe_random_1``
     - killed
   * - M16
     - ``mgmt/snd_error_log.v``
     - data
     - ``log_rd_q <= {PTR_W{1'b0}};``
     - ``log_rd_q <= {PTR_W{1'b1}};``
     - ``error_log_random``
     - killed
   * - M17
     - ``pipe/snd_hazard_tracker.v``
     - data
     - ``wire [ 1:0] al_taken1 = a1_ok ? {a1_bank, !a1_bank} : 2'b00;``
     - ``wire [ 1:0] al_taken1 = a1_ok ? {a1_bank, a1_bank} : 2'b00;``
     - ``pipe_alloc_bank``
     - killed
   * - M18
     - ``mgmt/snd_regs.v``
     - data
     - ``wire [REG_BYTES-1:0] regs_byte_we = {REG_BYTES{regs_write}} & apb_pstrb;``
     - ``wire [REG_BYTES-1:0] regs_byte_we = {REG_BYTES{regs_write}} | apb_pstrb;``
     - ``regs_apb``
     - killed
   * - M19
     - ``pipe/snd_seq_context.v``
     - data
     - ``cx_yield_q <= 1'b0;``
     - ``cx_yield_q <= 1'b1;``
     - ``pipe_random_1``
     - survived, proved equivalent
   * - M20
     - ``amo/snd_amo_alu.v``
     - data
     - ``wire alu_size_ok = alu_size_4 | alu_size_8 | alu_size_16;``
     - ``wire alu_size_ok = alu_size_4 & alu_size_8 | alu_size_16;``
     - ``amo_alu_vectors``
     - killed
   * - M21
     - ``pipe/snd_hazard_tracker.v``
     - data
     - ``idle_set[a2_buf] = 1'b1;``
     - ``idle_set[a2_buf] = 1'b0;``
     - ``pipe_random_1``
     - killed
   * - M22
     - ``pipe/snd_hazard_tracker.v``
     - data
     - ``ent_has_buf_q[e] <= 1'b0;``
     - ``ent_has_buf_q[e] <= 1'b1;``
     - ``pipe_random_1``
     - killed
   * - M23
     - ``pipe/snd_hazard_tracker.v``
     - data
     - ``ent_patrol_q[e] <= 1'b0;``
     - ``ent_patrol_q[e] <= 1'b1;``
     - ``pipe_patrol_source``
     - killed
   * - M24
     - ``ecc/snd_ecc_decoder.v``
     - data
     - ``dec_agree_s1[candidate] = dec_agree_s1[candidate] & dec_match_s1[SYMS*codeword+candidate];``
     - ``dec_agree_s1[candidate] = dec_agree_s1[candidate] | dec_match_s1[SYMS*codeword+candidate];``
     - ``ecc_vectors_b2b``
     - killed
   * - M25
     - ``mgmt/snd_scrubber.v``
     - data
     - ``scr_passes_q <= {PASSES_W{1'b0}};``
     - ``scr_passes_q <= {PASSES_W{1'b1}};``
     - ``scrubber_random``
     - killed
   * - M26
     - ``amo/snd_fp_add.v``
     - data
     - ``wire fpa_inf = (fpa_a_inf | fpa_b_inf) & ~fpa_nan;``
     - ``wire fpa_inf = (fpa_a_inf | fpa_b_inf) & fpa_nan;``
     - ``fp_add_gaps``
     - killed
   * - M28
     - ``pipe/snd_hazard_tracker.v``
     - data
     - ``wire [1:0] al_taken3 = al_taken2 | (a3_ok ? {a3_bank, !a3_bank} : 2'b00);``
     - ``wire [1:0] al_taken3 = al_taken2 | (a3_ok ? {a3_bank, a3_bank} : 2'b00);``
     - ``pipe_random_1``
     - killed
   * - M29
     - ``pipe/snd_hazard_tracker.v``
     - data
     - ``wire a1_bank = !bk_has[0];``
     - ``wire a1_bank = bk_has[0];``
     - ``pipe_alloc_bank``
     - killed
   * - M30
     - ``pipe/snd_rr_pick.v``
     - data
     - ``rp_index = rp_index | i[W-1:0];``
     - ``rp_index = rp_index & i[W-1:0];``
     - ``pipe_random_1``
     - killed

In this run 26 of the 27 mutants were killed. M19 survived its test and
is proved equivalent to the RTL (section 4.2), so no row is open and none is
waived. The target prints ``mutants: 26 killed, 1 not killed (0 listed as
open, 1 proved equivalent), 0 not yet run`` and exits 0.

4 Survivors of the First Run
============================

The first run, on the RTL of the draw with every row's test set to the
unit's default, killed 23 mutants. The 7 survivors were all in the line
pipeline and all survived ``pipe_random_1``. None of them was killed by
``pipe_random_2``, ``pipe_random_init``, ``pipe_random_init_trk``,
``pipe_random_init_seq``, ``pipe_hot_1``, ``pipe_hot_wb0``,
``pipe_full_resources``, ``pipe_exhaust``, ``pipe_scrub`` or
``pipe_errors`` either. Each survivor was read against the RTL. A fault that
changes what can be seen at the ports, in a performance bound of the
Interface Specification (section 12), in the fairness of an arbiter or in an
invariant got a new test or a bound assertion. A fault that changes nothing
that can be seen needs a proof of equivalence instead.

The outcome of each survivor is listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 30 30

   * - ID
     - Effect of the fault
     - Outcome
     - Caught by
   * - M10
     - The pick pointer steps back after a pick, so a requester that keeps
       its request is picked again and the others holding theirs are passed
       over
     - New bound checker and unit test
     - ``rr_pick_fair``
   * - M11
     - With no tracker entry free, every presented request marks its source
       as waiting for an entry, hits included
     - New directed test
     - ``pipe_hit_entries_full``
   * - M17
     - A corrected lone fill that takes a bank 0 buffer leaves the bank
       unmarked, so a second allocation in the cycle takes the same buffer
     - New directed test and bound checker
     - ``pipe_alloc_bank``
   * - M19
     - Reset value of the yield flag of a replay context
     - Proved equivalent, unbounded
     - Proof ``m19.sby``
   * - M22
     - See below. The row now lands on a hit that loads a buffered line into
       a context, and the entry keeps a buffer it has released
     - Killed by its own test on the RTL of this revision
     - ``pipe_random_1``
   * - M23
     - A fill sets the entry's patrol flag instead of clearing it, so the
       next fill of the same entry reports a demand read as patrol
     - New directed test
     - ``pipe_patrol_source``
   * - M29
     - A corrected lone fill takes its buffer from the bank with no free
       buffer when only one bank has one
     - New directed test and bound checker
     - ``pipe_alloc_bank``

M22 and M23 are not reset values. The runner replaces the occurrence of the
old text nearest the row's line. On the RTL of the draw that was line 927
for M22 (a fill into a buffer that finds an empty queue and a clean buffer
and frees its entry) and line 906 for M23 (every fill leaving the decoder).

4.1 New Tests and Checkers
--------------------------

The new tests are listed in ``dv/lists/mutants.list``. The directed line
pipeline cases are in ``dv/unit/pipe/snd_pipe_dir_tb.sv``, which drives
``snd_pipe`` against the scheduler model of the unit testbench and checks
every response, every reorder slot write and every error event against a
reference of its own. Its file list ``dv/mutants/pipe_mut.f`` takes the unit
file list of the pipeline and adds the two new checkers. Each directed case
also checks that it reached the situation it was written for (for example
that no tracker entry is free), so that a change of the RTL that moves the
case away from it fails instead of passing quietly.

The new checkers are listed below. Each is bound to every instance of its
module.

==========================  ================================================
Checker                     Assertions
==========================  ================================================
``snd_rr_pick_chk``         Valid when any request is set, the index
                            requests, and a requester that holds its request
                            is passed over at most N-1 times
``snd_tracker_alloc_chk``   At most one buffer allocation per bank and
                            cycle, none from a bank with no free buffer, one
                            buffer per allocation, taken from its bank's
                            pick, and fills, decoded fills, write-backs and
                            context ends each name an entry in the matching
                            state
==========================  ================================================

M10 is caught by ``rr_pick_fair``, a unit testbench of ``snd_rr_pick`` at 8
and 128 requesters that compares every pick with a pointer model. The
fairness assertion of ``snd_rr_pick_chk`` also fails on its own, in
``rr_pick_fairness_only``, which runs the same testbench with the model
off. In the line pipeline the fault changes no
response and no DRAM content, so the checks of the unit testbench pass, but
the fairness assertion fails in the READY pick of the tracker in
``pipe_exhaust_chk`` and ``pipe_hot_chk`` (a requester passed over 250 and
179 times).

M11 is caught by ``pipe_hit_entries_full``. Stalled responses hold a line in
a replay context, and 80 lone reads and 47 atomic misses with a 600-cycle
read latency take the other 127 tracker entries. Eight atomics then hit the
line one at a time. A hit needs no tracker entry, so by the Interface
Specification (section 12.2) it is accepted within 4 cycles of its
handshake. The RTL accepts each hit 1 cycle after its handshake, and the
mutant holds the second hit for 470 cycles, until a read returns and frees
an entry.

M17 and M29 are caught by ``pipe_alloc_bank``. Stalled responses hold all
four contexts, and the read model corrects every fill, so each lone read's
fill, with demand scrub on and no context free, takes a line buffer. Eight
such fills meet a stream of 36 partial-write misses that allocate in the
same cycles, which fails M17 at ``snd_tracker_alloc_chk`` (two allocations
in bank 0) and at the tracker checker (one buffer held by two entries).
Eight more lone reads then return while bank 0 has no free buffer, which
fails M29 at the tracker checker (buffer allocated while held) and at
``snd_tracker_alloc_chk``.

M23 is caught by ``pipe_patrol_source``, the first test that checks
``err_patrol``. In strict mode, with every fill corrected, a line with two
atomics is read twice by one tracker entry. Both error events must report a
demand source, and a line whose first request is a scrub must report patrol
for its first event only (Interface Specification, section 9.4). The mutant
reports the second event of each re-read line as patrol.

The checkers also run on the traffic of the pipeline unit testbench through
``dv/mutants/pipe_mut.f``, in the seven ``*_chk`` tests of the list. All 12
tests of the list pass on the RTL of this revision.

4.2 Equivalence Proof of M19
----------------------------

M19 changes the reset value of ``cx_yield_q`` in ``snd_seq_context`` from 0
to 1. The flag is read only through ``cx_stop``, and every use of
``cx_stop`` is gated by the WAIT or RUN state. A context enters WAIT or RUN
only through a load, which clears the flag.

The proof is a miter (``dv/mutants/proofs/m19_miter.sv``) of the RTL module
and its mutant copy on the same inputs, run by SymbiYosys on the smtbmc
engine with Yices (``m19.sby``). ``dv/mutants/proofs/prove.py`` builds the
mutant copy from the table row with the runner's rule, renames its module and
runs the proof. ``make mutants`` calls it for every survivor that has a proof
file. Both copies start in reset, with the registers that have no reset equal
between them. The miter asserts that every output is equal at every cycle,
together with a relation that makes the step inductive: every register is
equal, except the yield flag while the context is in neither WAIT nor RUN.
No input is constrained. The proof passes by k-induction at depth 4, and its
cover task reaches a state in which the two flags differ.

On the RTL of the draw M22 was equivalent by the same kind of argument. A
free entry's buffer flag is written again by the accept that takes the
entry, and the flag is read only for the entry named by a fill. A miter of
two trackers was tried by k-induction at depth 1, under the assumption that
fills, decoded fills and write completions name entries in their matching
state. It gave no answer after 50 minutes and was stopped. A second form, in
which the two copies share every register but the differing flags, was
begun and not finished, so no proof of that case exists. The tracker has
since gained lines, the row now lands on line 952, and its test kills it
(section 3).

5 Limits
========

The following limits are known.

* The old text of M22 occurs five times in ``snd_hazard_tracker.v``. Which
  occurrence is mutated depends on the line numbers of the tracker, and a
  change of a few lines moves the row to another occurrence. The kill of
  M22 in this revision comes from such a move.
* The directed tests and ``snd_tracker_alloc_chk`` name internal signals of
  the tracker (``bk_has``, ``a1_ok``, ``tk_alloc_buf``, ``cx_free``,
  ``ent_state_q``). A change of the tracker that renames them breaks the
  build of those tests, and a build error is no kill.
* The pipeline unit testbench does not check ``err_patrol``. Only
  ``pipe_patrol_source`` does, in directed cases.
* The seed of the committed draw is not recorded, so the draw cannot be
  repeated from the repository.
* ``scripts/draw_mutants.py`` numbers new rows from the count of rows in the
  table. With rows left as comments, a later draw would reuse the numbers
  M28 to M30.
* ``snd_wr_pending.v`` did not exist when the lines were drawn and holds no
  mutant.
