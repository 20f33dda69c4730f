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

The table is ``dv/mutants/mutants.tsv``, with one row a line and the columns
below. Rows that left the table stay in the file as comment lines with their
reason.

==========  ==================================================================
Column      Content
==========  ==================================================================
id          ``M01`` onward, never reused
file        RTL file that holds the line, as last located
line        line number in that file, as last located
class       ``control`` or ``data`` (section 2)
operator    name of the operator from the fixed list (section 2)
old         text of the line in the RTL
new         the same line with the fault
test        test of ``dv/lists/`` that should catch the fault
context     lines just above the line, separated by ``\n``, where the old
            text occurs more than once in ``rtl/``
note        moves and rewordings of the row since its draw
==========  ==================================================================

``make mutants`` runs ``scripts/run_mutants.py``, which locates every row
(section 3), copies the tree for each row, replaces the located line with the
new text and runs the row's test. Only rows whose file is listed in
``dv/mutants/enabled.txt`` run, and a unit's files join that list when its
own tests pass. The list holds every RTL file with a row. Every unit's tests
pass in this revision except ``pipe_retain_toggle`` of the line pipeline
(Known Issues), which fails in the same way with and without a fault.
``JOBS`` sets the number of rows run at once
and ``MUTANTS`` limits the run to the ids it lists.

A mutant is killed only when its test reports a failure while it runs: a line
starting with ``TEST FAILED`` (a failed check or the cycle watchdog of the
testbench), or a failed assertion or ``$error`` reported by the simulator
with its simulation time. A build error, a crash and a wall-clock time-out
(1800 s by default, ``TEST_TIMEOUT``) are not kills. A mutant whose test passes survives. A survivor with a proof
file in ``dv/mutants/proofs/`` has its equivalence proof run by the same
target and counts as proved only when every task of the proof passes. A
survivor listed in ``dv/mutants/open.txt`` is reported as open. Every other
outcome fails the target: a survivor with neither, a row that did not build,
a time-out, and a row that could not be located.

A survivor can also be waived in ``dv/mutants/waived.txt``, with its reason
on the same line. At most two rows of the table may be waived, and the
target fails when more are listed or a waiver has no reason. A waived row
still runs, and a waived row that is killed is reported as killed, with a
note that its waiver is no longer needed.

2 Drawing the Lines
===================

``scripts/draw_mutants.py`` draws lines and appends rows. The candidates are
the statements and conditions of the unit RTL in ``rtl/axi``, ``rtl/amo``,
``rtl/ecc``, ``rtl/pipe``, ``rtl/mgmt`` and ``rtl/top``. Include files, the
common modules, declarations, parameters and lines that name ``rst_n`` are
left out, and so is any line that no operator applies to. A line is control
logic when it is a condition, or when it drives or tests a valid, ready,
state, enable, count, pointer, full, empty, grant or stall, or holds a
comparison or a logical operator. Every other line is data.

The candidates of each class are drawn with ``shuf -n`` fed by a random
source keyed by a seed, so that a draw with the same seed on the same RTL
picks the same lines. Half of a draw comes from each class unless the draw
asks for another count of control lines. Each line takes the first operator
of the fixed list below that applies to its right-hand side or condition,
with bit selects, widths and replication counts masked out, and the first
match is replaced. The line of every row, located where it now stands, is
never drawn again. New rows take the ids after the highest id in the file,
rows left as comments included, and later draws only add rows.

A draw can be limited to some unit files with ``--files``, followed by a
comma-separated list of their paths. The candidates of every other file are
left out before the draw, and nothing else changes: the same ``shuf`` source
keyed by the seed, the same operator list and the same class rule. A path
that is not a unit RTL file stops the draw. Note that the limit is by file,
not by line, so a draw on a changed file can also pick lines that the change
did not touch.

A draw can also be limited to some lines with ``--lines``, followed by a
file. The file is either a unified diff of ``rtl/`` (``git diff OLD NEW --
rtl/``) or a list of ``FILE:LINE`` pairs, one a line. Of a diff, the lines it
adds are kept, except those whose text, whitespace aside, the diff also
removes from the same file, because these were only realigned by the
formatter or moved. Each kept line is found in the current tree at its
number, or else as the one line of its file with that text, and a line
found neither way stops the draw. The limit is applied to the candidates
before the draw, like ``--files``, and the two can be combined. A draw
whose limits leave fewer candidates of a class than it asks for stops and
appends nothing.

``scripts/mutant_lines.py OLD NEW`` writes such a list of ``FILE:LINE``
pairs from ``git blame`` of the work tree. A line is listed when its last
change is a commit of ``OLD..NEW``, so it was added in that range and still
stands unchanged, and a line whose text the diff of the range also removes
from the same file is left out, as in a draw on the diff. ``--files`` limits
the list to some files, and ``--exclude`` leaves out the lines of the commits
it names. Each pair carries its text as a comment. A list of this kind is
needed once the RTL has changed after the range, because a line of the diff
that was later rewritten is found neither way and stops the draw.

Each row names the test listed for its file in the script, or else the
default test of its folder. Rows of the retained line cache name
``retain_cache_random``. Rows of the scheduler interface name
``pipe_random_retain``, a line pipeline test with the cache on, from the
third draw on, while M09 keeps ``sched_if_credits``.

A replication count that directly follows an opening brace, as in
``{{(SCH_ID_W - WP_W) {1'b0}}, enc_out_slot}``, was not masked by the script
until the fifth draw, so the count could take the fault. It is masked since,
and none of the rows of the first four draws lies on such a line.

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

The table holds eleven draws, listed below.

=====  ==========  =====================  =========================  ==========
Draw   Rows        Seed                   Class                      Command
=====  ==========  =====================  =========================  ==========
1      M01 to M30  not recorded           15 control, 15 data        ``draw_mutants.py TABLE 30 SEED``
2      M31 to M33  ``soundings-draw-2``   2 control, 1 data          ``draw_mutants.py TABLE 3 soundings-draw-2 2``
3      M34 to M41  ``soundings-draw-3``   4 control, 4 data          ``draw_mutants.py --files FILES TABLE 8 soundings-draw-3``
4      M42 to M49  ``soundings-draw-4``   4 control, 4 data          ``draw_mutants.py --lines DIFF TABLE 8 soundings-draw-4``
5      M50 to M55  ``soundings-draw-5``   3 control, 3 data          ``draw_mutants.py --files FILES --lines dv/mutants/draw5.lines TABLE 6 soundings-draw-5``
6      M56 to M63  ``soundings-draw-6``   4 control, 4 data          ``draw_mutants.py --lines dv/mutants/draw6.lines TABLE 8 soundings-draw-6``
7      M64 to M67  ``soundings-draw-7``   4 control, 0 data          ``draw_mutants.py --files rtl/pipe/snd_sched_if.v --lines dv/mutants/draw7.lines TABLE 4 soundings-draw-7 4``
8      M68 to M71  ``soundings-draw-8``   4 control, 0 data          ``draw_mutants.py --lines dv/mutants/draw8.lines TABLE 4 soundings-draw-8 4``
9      M72 to M79  ``soundings-draw-9``   4 control, 4 data          ``draw_mutants.py --lines dv/mutants/draw9.lines TABLE 8 soundings-draw-9``
10     M80 to M87  ``soundings-draw-10``  4 control, 4 data          ``draw_mutants.py --lines dv/mutants/draw10.lines TABLE 8 soundings-draw-10``
11     M88 to M90  ``soundings-draw-11``  2 control, 1 data          ``draw_mutants.py --lines dv/mutants/draw11.lines TABLE 3 soundings-draw-11 2``
=====  ==========  =====================  =========================  ==========

Three rows of the first draw had left the table (section 5), two control and
one data, so the second draw asked for two control lines and one data line.

The third draw was taken on the retained line cache, with ``FILES`` set to
``rtl/pipe/snd_retain_cache.v,rtl/pipe/snd_sched_if.v``, and its rows were
committed before any of them ran. The other files that the cache changed
(``snd_pipe.v``, ``snd_seq_context.v``, ``snd_replay_seq.v`` and
``snd_regs.v``) were left out, because more than four fifths of their
candidate lines predate the cache. The table now holds 38 rows, 19 of each
class.

The three rows of the cache unit (M37, M38 and M40) are on new logic. The
five rows of the scheduler interface fell on lines that the cache left
unchanged: the read credit test and count (M36 and M41), which served reads
now pass by, and the write queue push and credit count (M34, M35 and M39).
No row of this draw is on the lookup, serve or served codeword queue lines
of the scheduler interface, which the seventh draw was taken on.

The fourth draw was limited by line to what release 1.1 added to the RTL of
release 1.0. The tags ``v1.0`` and ``v1.1`` are not in the repository, so
``DIFF`` was written by ``git diff 53fb9af c47b355 -- rtl/``, where 53fb9af
is the commit of release 1.0 and c47b355 the revision the draw was taken on,
whose RTL is that of release 1.1. Of the 1,702 lines that the diff adds, 228
hold no code and 178 were only realigned or moved. Of the rest, 249 lines
are candidates by the rule above and hold no row of an earlier draw, 177
control and 72 data. The rows were committed before any of them ran, and
the table now holds 46 rows, 23 of each class.

Release 1.1 also renamed the signals of the tracker and registered its read
command pick, so 160 of the 249 candidates lie in ``snd_hazard_tracker.v``,
``snd_entry_table.v`` and ``snd_context_load.v``, and 78 in the files that
the cache added or changed (``snd_retain_cache.v`` 28, ``snd_pipe.v`` 17, ``snd_sched_if.v`` 13,
``snd_seq_context.v`` 12 and ``snd_regs.v`` 8). Six rows of the draw fell in
the first group: the write-back and re-read events of the entry table (M43
and M44), the registered read pick (M48 and M49), the load of a corrected
lone read into a context (M46) and a fill stage flag of the tracker (M47).
Two fell in the cache unit (M42 and M45). No row fell on the cache lines of
the other files (section 8).

The tests of the rows were taken from the script. M46 named
``pipe_random_1``, the default of its folder, which injects no correctable
error, and takes ``demand_scrub_lone`` since its run (section 6.4).

The fifth draw was taken on the cache logic that the fourth draw missed,
limited both by file and by line. ``FILES`` was
``rtl/pipe/snd_sched_if.v,rtl/pipe/snd_pipe.v,rtl/pipe/snd_seq_context.v,rtl/pipe/snd_replay_seq.v,rtl/mgmt/snd_regs.v``,
and ``dv/mutants/draw5.lines`` was written by ``scripts/mutant_lines.py
--files FILES 53fb9af c47b355``, the lines that release 1.1 added to these
files and that stand unchanged in this revision. The diff itself could not
be used, because the vector reduce ops rewrote some of its lines in
``snd_pipe.v``. Of the 335 listed lines, 48 are candidates and hold no row,
38 control and 10 data: 16 in ``snd_pipe.v``, 12 each in
``snd_sched_if.v`` and ``snd_seq_context.v`` and 8 in ``snd_regs.v``. None
of the 9 lines that release 1.1 added to ``snd_replay_seq.v`` is a
candidate.

The sixth draw was taken on the vector reduce ops.
``dv/mutants/draw6.lines`` was written by ``scripts/mutant_lines.py
--exclude f466fa5 c47b355 HEAD``, the lines added since the revision of
release 1.1 without those of f466fa5, the one commit of the repair of
retained lines that patrol finds uncorrectable. No line of the RTL was
last changed by a merge of that range. Of the 742 listed lines, 120 are
candidates, 65 control and 55 data, 57 of them in the vector FP adder and
24 in the replay sequencer.

The rows of both draws were committed before any of them ran. Their tests
were chosen at the draw from the lists rather than taken from the script,
because the default of ``rtl/pipe`` runs with the cache off and without
vector ops. Rows of the cache logic in the pipeline and the contexts name
``pipe_random_retain`` (``pipe_hot_retain`` for the op count, whose
``MIN_OPS`` of 2 is needed to see it), rows in the replay sequencer and the
operand read name ``pipe_vec_random``, rows in the vector FP adder name
``vec_fp_add_gaps`` and the vector store count names ``pipe_vec_limit``.
The write ID row (M55) keeps ``pipe_random_1``. The table now holds 60
rows, 30 of each class.

The seventh draw was taken on the lookup of the head read, the serve path
and the served codeword queue of the scheduler interface, which no earlier
draw had reached. ``dv/mutants/draw7.lines`` holds the 58 lines that
``scripts/mutant_lines.py --files rtl/pipe/snd_sched_if.v 53fb9af ea8a1f1``
lists in the lookup block (lines 143 to 164) and in the returns block
(lines 296 to 351). The range ends at the revision of the draw rather than
at release 1.1, so that the serve condition, last changed by the repair of
f466fa5, is listed too. Of the 58 lines, 13 are candidates and all of them
are control. One holds M52, so 12 remained. With no data line among them a
draw of half control cannot be taken: the draw with the default split
stopped with 2 lines drawn of 4 and appended nothing. The draw was
therefore taken with a control count of 4. Its rows name
``pipe_random_retain``, the test of the file in the script, and were
committed before any of them ran.

The eighth draw was taken on the lines that read a vector op's operand
during the decode and on the context claim of a fill. ``dv/mutants/draw8.lines``
holds the 22 lines that ``scripts/mutant_lines.py ea8a1f1 HEAD`` lists in
``snd_vec_operand.v``, ``snd_replay_seq.v`` and ``snd_context_load.v``. Five
of them are candidates, all control, so the draw was taken with a control
count of 4. The rows named ``pipe_random_1``, the default of the folder,
which sends no vector op, so the three rows on the operand read were given
``pipe_vec_random`` before any run, and the table was committed before any
of them ran.

The ninth draw was taken on the lines of the ECC mode for x8 RDIMMs.
``dv/mutants/draw9.lines`` holds the 116 lines that ``scripts/mutant_lines.py
de93258 HEAD`` lists in the decoder, encoder and extract, the error log, the
registers, the tracker, the pipeline and the top level. Nineteen of them are
candidates, and the draw took half control and half data. The first attempt
stopped on a line of the error log that holds a ``<=`` compare on the right
of a continuous assignment, which the script took for a nonblocking
assignment, and its partial rows were removed from the table before any
run. The script now takes the first ``=`` as the assignment, and the same
seed drew the rows M72 to M79. The encoder, whose vector tests pass, was
added to the files whose rows run, and the table was committed before any
of the rows ran.

The tenth draw was taken on the lines of the requester admission limits.
``dv/mutants/draw10.lines`` holds the 991 lines that ``scripts/mutant_lines.py
9347e1b HEAD`` lists in the admission unit, the atomic port, the response
return, the registers, the entry table, the tracker, the pipeline, the
sequencer, the contexts and the top level, of which 149 are candidates. The
admission unit's rows name ``admit_random_1``, a unit test of its own. The
rows drawn in the pipeline files name ``pipe_class_random`` instead of the
default ``pipe_random_1``, which runs one class with the limits off, and
their notes say so. Before the draw every row was relocated (``make
mutants-relocate``): 30 had moved within their files and M15 had lost its
line (section 5). The admission unit and the atomic port were added to the
files whose rows run, and the table was committed before any of the rows
ran. The table now holds 83 rows, 45 control and 38 data.

The eleventh draw was taken on the RTL lines added since the tenth, from
79b6a3e, the commit that added ``dv/mutants/draw10.lines``, to 14c33fd, the
revision of the draw. No later merge had changed the entry table, the class
intake, the buffer control or the tracker. In that range the contexts make
a residency hot when its turn ends by a yield with ops of its line still
queued, and the admission registers, the class intakes and the source
arbiter with the presented request were split out of ``snd_regs.v`` and
``snd_pipe.v`` into ``snd_regs_admit.v``, ``snd_class_intake.v`` and
``snd_source_arb.v``. ``scripts/mutant_lines.py 79b6a3e 14c33fd`` lists 765
lines. A draw on the diff or on that list would take the moved code as new,
because both leave out only the lines removed from the same file.
``dv/mutants/draw11.lines`` therefore keeps the list's 128 lines in
``snd_regs.v``, ``snd_pipe.v`` and ``snd_seq_context.v`` and, of the three
new files, only the default of the admission read mux in
``snd_regs_admit.v``, which replaces the default of the register read mux
for the admission words. The other 636 lines of the new files are left in
the file as comments, in three groups: 347 whose text, whitespace aside, is
also removed from ``snd_regs.v`` or ``snd_pipe.v``, 79 that differ from a
removed line only by the port names of the new modules, which were read
against the removed lines by hand, and 210 module headers, port lists,
declarations and includes.

Of the 129 kept lines only three are candidates, two control lines of the
hot rule and the data line of the read mux default. The other lines are the
wires and port connections of the new modules and the select of the
admission read data, which takes no operator. The draw took all three, with
a control count of 2. The script names ``regs_apb`` for the new register
file and ``pipe_class_random`` and ``pipe_random_1`` for the class intake
and the source arbiter. The rows of the hot rule named ``pipe_random_1``,
the default of the folder, which runs with the cache off, and were given
``pipe_retain_min_ops``, the test of the hot rows M51 and M53, before any
run. The table was committed before any of the rows ran, and now holds 86
rows, 47 control and 39 data.

M66 left the table when the scheduler interface's read leave was rewritten
for the read of a line held in its reorder slot (section 5). The twelfth
draw, on that change, took its lines from the diff of the change with
``--lines`` and seed ``held12``: three control and three data rows of 34
candidates, M91 to M96, on the tracker, the entry table and the pipeline.
M91 and M92 were given ``pipe_held_random``, the pipe test that holds lines,
before any run, and the other four keep ``pipe_random_1``. The table was
committed before any of the rows ran and now holds 91 rows, 49 control and
42 data. ``make mutants MUTANTS='M91 M92 M93 M94 M95 M96' JOBS=1`` printed
``mutants: 6 killed, 0 proved equivalent, 0 waived, 0 open, 0 failed
(none), 0 not yet run, 67 s`` and exited 0.

``snd_regs_admit.v`` joined ``dv/mutants/enabled.txt`` after that run,
because its unit tests (``regs_apb``, ``regs_apb_s3`` and ``regs_apb_s4``)
pass, so M90 runs in ``make mutants`` with the default list.

3 Locating a Row
================

The RTL changes under the table: files are split, lines move and literal
widths are replaced by named ones. A row therefore names a statement, not a
line number. The runner, the proof script and the draw locate every row the
same way before they use it.

The old text is searched for in the row's file first and then in every other
file under ``rtl/``. Whitespace never counts, so a line realigned by the
formatter is the same line. A line found in another file has moved, and the
runner reports the move with both places.

When the old text is found nowhere, the search is repeated with the contents
of bit ranges and selects, replication counts and the form of sized
constants set aside (``[1:0]`` and ``[BANKS-1:0]`` match, and so do ``2'b00``
and ``{BANKS{1'b0}}``). A line found this way is the same statement with a
named width. It is reworded: the row's operator is applied to the renamed
line again, and the result must be the row's new text with the same widths
set aside, so that the fault stays the same operator at the same place.

A line is gone when its statement is found by neither search anywhere in
``rtl/``: the file was removed, or the statement was rewritten in another
way than a width rename (another signal, another operand, another
structure). A row whose line is gone fails the run until it leaves the
table. It leaves as a comment line with its reason, and its id is not
reused.

A signal rename is not found by either search. When signals of the RTL are
renamed, the old, new and context text of each row on the renamed lines is
rewritten by the same mapping before ``make mutants-relocate`` runs, and the
row's note gets ``old and new text follow the whole-word signal names,
operator OP kept``. The row stays in the table with the same operator at the
same place. Where a rename makes a statement too long for one line, the row
follows the line that holds the faulted operand.

The old text may occur more than once, because the same assignment appears in
several branches. Such a row records its context, the nearest lines above it
that single it out, and the runner takes the one occurrence that has those
lines above it. Without a context, the runner takes the occurrence at the
row's line number in its named file. When neither decides, the row is
ambiguous and fails the run. The first hit is never taken.

``make mutants-relocate`` locates every row and writes its file, line and
text back into the table. A moved row gets ``moved from FILE`` in its note, a
reworded row takes the renamed old and new text with ``old and new text
follow the named widths of FILE, operator OP kept``, and a row whose text
occurs more than once and has no context gets one. Nothing runs.

4 Results
=========

The results of M01 to M41 below were printed by ``make mutants JOBS=3`` on
the RTL of this revision, with the retained line cache in both pipelines,
those of M42 to M49 by the run of the fourth draw, those of M50 to M63
by the run of the fifth and sixth draws, those of M64 to M67 by the run
of the seventh draw, those of M68 to M71 by the run of the eighth and those
of M72 to M79 by the run of the ninth, those of M80 to M87 by the two
runs of the tenth and those of M88 to M90 by the run of the eleventh, all
described after the table.
Every row was located at its line in its named file, so none moved. File
paths are relative to ``rtl/``, and runs of spaces in the old and new text are
shown as one space. The table file holds the exact text, with the line
numbers, contexts and notes.

.. list-table::
   :header-rows: 1
   :widths: 5 17 30 30 12 10

   * - ID
     - File
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - ``pipe/snd_free_list.v``
     - ``fl_wr_ptr_q <= {W{1'b0}};``
     - ``fl_wr_ptr_q <= {W{1'b1}};``
     - ``pipe_random_1``
     - killed
   * - M02
     - ``axi/snd_axi_write.v``
     - ``axw_count_q <= {COUNT_W{1'b0}};``
     - ``axw_count_q <= {COUNT_W{1'b1}};``
     - ``axi_random_1``
     - killed
   * - M03
     - ``pipe/snd_context_load.v``
     - ``ld_valid[cl_fill_ctx] = 1'b1;``
     - ``ld_valid[cl_fill_ctx] = 1'b0;``
     - ``pipe_random_1``
     - killed
   * - M04
     - ``ecc/snd_ecc_decoder.v``
     - ``assign dec_zero_s1[j] = (syndrome0 == {SYM_W{1'b0}}) && (syndrome1 == {SYM_W{1'b0}});``
     - ``assign dec_zero_s1[j] = (syndrome0 != {SYM_W{1'b0}}) && (syndrome1 == {SYM_W{1'b0}});``
     - ``ecc_vectors_b2b``
     - killed
   * - M05
     - ``amo/snd_fp_add.v``
     - ``wire fpa_a_frac_zero = (fpa_a_frac == {FRAC_W{1'b0}});``
     - ``wire fpa_a_frac_zero = (fpa_a_frac != {FRAC_W{1'b0}});``
     - ``fp_add_gaps``
     - killed
   * - M06
     - ``mgmt/snd_regs.v``
     - ``if (regs_hit_lim_lo && regs_byte_we[b]) begin``
     - ``if (regs_hit_lim_lo || regs_byte_we[b]) begin``
     - ``regs_apb``
     - killed
   * - M08
     - ``pipe/snd_line_buffer.v``
     - ``wire rd_en = (b == 0) ? rd0_valid : rd1_valid;``
     - ``wire rd_en = (b != 0) ? rd0_valid : rd1_valid;``
     - ``pipe_random_1``
     - killed
   * - M09
     - ``pipe/snd_sched_if.v``
     - ``assign sif_rd_push = rd_valid && !sif_rd_bypass;``
     - ``assign sif_rd_push = rd_valid || !sif_rd_bypass;``
     - ``sched_if_credits``
     - killed
   * - M10
     - ``pipe/snd_rr_pick.v``
     - ``rp_ptr_q <= rp_index + 1'b1;``
     - ``rp_ptr_q <= rp_index - 1'b1;``
     - ``rr_pick_fair``
     - killed
   * - M11
     - ``pipe/snd_hazard_tracker.v``
     - ``assign trk_stall_entry = req_valid && !tk_hit && !tk_free_any;``
     - ``assign trk_stall_entry = req_valid || !tk_hit && !tk_free_any;``
     - ``pipe_hit_entries_full``
     - killed
   * - M12
     - ``mgmt/snd_regs.v``
     - ``wire regs_hit_threshold = (apb_paddr == REG_CE_THRESHOLD);``
     - ``wire regs_hit_threshold = (apb_paddr != REG_CE_THRESHOLD);``
     - ``regs_apb``
     - killed
   * - M14
     - ``mgmt/snd_error_log.v``
     - ``wire log_pop = cmd_log_pop && (log_level_q != {LEVEL_W{1'b0}});``
     - ``wire log_pop = cmd_log_pop && (log_level_q == {LEVEL_W{1'b0}});``
     - ``error_log_random``
     - killed
   * - M16
     - ``mgmt/snd_error_log.v``
     - ``log_rd_q <= {PTR_W{1'b0}};``
     - ``log_rd_q <= {PTR_W{1'b1}};``
     - ``error_log_random``
     - killed
   * - M17
     - ``pipe/snd_hazard_tracker.v``
     - ``wire [BANKS-1:0] tk_banks_after_lone = tk_alloc_lone_ok ? {tk_alloc_lone_bank, !tk_alloc_lone_bank} : {BANKS{1'b0}};``
     - ``wire [BANKS-1:0] tk_banks_after_lone = tk_alloc_lone_ok ? {tk_alloc_lone_bank, tk_alloc_lone_bank} : {BANKS{1'b0}};``
     - ``pipe_alloc_bank``
     - killed
   * - M18
     - ``mgmt/snd_regs.v``
     - ``wire [REG_BYTES-1:0] regs_byte_we = {REG_BYTES{regs_write}} & apb_pstrb;``
     - ``wire [REG_BYTES-1:0] regs_byte_we = {REG_BYTES{regs_write}} | apb_pstrb;``
     - ``regs_apb``
     - killed
   * - M19
     - ``pipe/snd_seq_context.v``
     - ``cx_yield_q <= 1'b0;``
     - ``cx_yield_q <= 1'b1;``
     - ``pipe_random_1``
     - survived, proved equivalent
   * - M20
     - ``amo/snd_amo_alu.v``
     - ``wire alu_size_ok = alu_size_4 | alu_size_8 | alu_size_16;``
     - ``wire alu_size_ok = alu_size_4 & alu_size_8 | alu_size_16;``
     - ``amo_alu_vectors``
     - killed
   * - M21
     - ``pipe/snd_hazard_tracker.v``
     - ``idle_set[tk_alloc_save_buf] = 1'b1;``
     - ``idle_set[tk_alloc_save_buf] = 1'b0;``
     - ``pipe_random_1``
     - killed
   * - M22
     - ``pipe/snd_entry_table.v``
     - ``ent_has_buf_q[e] <= 1'b0;``
     - ``ent_has_buf_q[e] <= 1'b1;``
     - ``pipe_random_1``
     - survived, proved equivalent
   * - M23
     - ``pipe/snd_entry_table.v``
     - ``ent_patrol_q[e] <= 1'b0;``
     - ``ent_patrol_q[e] <= 1'b1;``
     - ``pipe_patrol_source``
     - killed
   * - M24
     - ``ecc/snd_ecc_decoder.v``
     - ``dec_agree_s1[candidate] = dec_agree_s1[candidate] & dec_match_s1[SYMS*codeword+candidate];``
     - ``dec_agree_s1[candidate] = dec_agree_s1[candidate] | dec_match_s1[SYMS*codeword+candidate];``
     - ``ecc_vectors_b2b``
     - killed
   * - M25
     - ``mgmt/snd_scrubber.v``
     - ``scr_passes_q <= {PASSES_W{1'b0}};``
     - ``scr_passes_q <= {PASSES_W{1'b1}};``
     - ``scrubber_random``
     - killed
   * - M26
     - ``amo/snd_fp_add.v``
     - ``wire fpa_inf = (fpa_a_inf | fpa_b_inf) & ~fpa_nan;``
     - ``wire fpa_inf = (fpa_a_inf | fpa_b_inf) & fpa_nan;``
     - ``fp_add_gaps``
     - killed
   * - M28
     - ``pipe/snd_hazard_tracker.v``
     - ``(tk_alloc_reread_ok ? {tk_alloc_reread_bank, !tk_alloc_reread_bank} : {BANKS{1'b0}});``
     - ``(tk_alloc_reread_ok ? {tk_alloc_reread_bank, tk_alloc_reread_bank} : {BANKS{1'b0}});``
     - ``pipe_random_1``
     - killed
   * - M29
     - ``pipe/snd_hazard_tracker.v``
     - ``wire tk_alloc_lone_bank = !tk_bank_has[0];``
     - ``wire tk_alloc_lone_bank = tk_bank_has[0];``
     - ``pipe_alloc_bank``
     - killed
   * - M30
     - ``pipe/snd_rr_pick.v``
     - ``rp_index = rp_index | i[W-1:0];``
     - ``rp_index = rp_index & i[W-1:0];``
     - ``pipe_random_1``
     - killed
   * - M31
     - ``pipe/snd_entry_table.v``
     - ``if (acc_go && (acc_entry == e[ENTRY_W-1:0])) begin``
     - ``if (acc_go && (acc_entry != e[ENTRY_W-1:0])) begin``
     - ``pipe_random_1``
     - killed
   * - M32
     - ``mgmt/snd_regs.v``
     - ``wire regs_hit_mark0 = (apb_paddr == REG_MARK0);``
     - ``wire regs_hit_mark0 = (apb_paddr != REG_MARK0);``
     - ``regs_apb``
     - killed
   * - M33
     - ``amo/snd_amo_alu.v``
     - ``wire alu_less_signed = (alu_old_sign ^ alu_operand_sign) ? alu_old_sign : alu_less_unsigned;``
     - ``wire alu_less_signed = (alu_old_sign | alu_operand_sign) ? alu_old_sign : alu_less_unsigned;``
     - ``amo_alu_vectors``
     - killed
   * - M34
     - ``pipe/snd_sched_if.v``
     - ``assign sif_wr_push = wr_valid && !sif_wr_bypass;``
     - ``assign sif_wr_push = wr_valid || !sif_wr_bypass;``
     - ``pipe_random_retain``
     - killed
   * - M35
     - ``pipe/snd_sched_if.v``
     - ``end else if (sch_wr_credit && !sif_wr_issue) begin``
     - ``end else if (sch_wr_credit || !sif_wr_issue) begin``
     - ``pipe_random_retain``
     - killed
   * - M36
     - ``pipe/snd_sched_if.v``
     - ``assign sif_rd_credit_held = (sif_rd_credit_q != {CREDIT_W{1'b0}});``
     - ``assign sif_rd_credit_held = (sif_rd_credit_q == {CREDIT_W{1'b0}});``
     - ``pipe_random_retain``
     - killed
   * - M37
     - ``pipe/snd_retain_cache.v``
     - ``wire ret_lk_enabled = lk_valid && cfg_enable;``
     - ``wire ret_lk_enabled = lk_valid || cfg_enable;``
     - ``retain_cache_random``
     - killed
   * - M38
     - ``pipe/snd_retain_cache.v``
     - ``rank_of = {RETAIN_W{1'b0}};``
     - ``rank_of = {RETAIN_W{1'b1}};``
     - ``retain_cache_random``
     - killed
   * - M39
     - ``pipe/snd_sched_if.v``
     - ``sif_wr_credit_q <= sif_wr_credit_q + 1'b1;``
     - ``sif_wr_credit_q <= sif_wr_credit_q - 1'b1;``
     - ``pipe_random_retain``
     - killed
   * - M40
     - ``pipe/snd_retain_cache.v``
     - ``index_of = index_of | i[RETAIN_W-1:0];``
     - ``index_of = index_of & i[RETAIN_W-1:0];``
     - ``retain_cache_random``
     - killed
   * - M41
     - ``pipe/snd_sched_if.v``
     - ``sif_rd_credit_q <= sif_rd_credit_q + 1'b1;``
     - ``sif_rd_credit_q <= sif_rd_credit_q - 1'b1;``
     - ``pipe_random_retain``
     - killed
   * - M42
     - ``pipe/snd_retain_cache.v``
     - ``wire ret_any_invalid = (ret_invalid != {RETAIN_LINES{1'b0}});``
     - ``wire ret_any_invalid = (ret_invalid == {RETAIN_LINES{1'b0}});``
     - ``retain_cache_random``
     - killed
   * - M43
     - ``pipe/snd_entry_table.v``
     - ``if (wb_go && (wb_entry == e[ENTRY_W-1:0])) begin``
     - ``if (wb_go && (wb_entry != e[ENTRY_W-1:0])) begin``
     - ``pipe_random_1``
     - killed
   * - M44
     - ``pipe/snd_entry_table.v``
     - ``if (reread_go && (reread_id == e[ENTRY_W-1:0])) begin``
     - ``if (reread_go && (reread_id != e[ENTRY_W-1:0])) begin``
     - ``pipe_random_1``
     - killed
   * - M45
     - ``pipe/snd_retain_cache.v``
     - ``ret_older_write = ret_store_wr_en && (ret_rank < ret_written_rank);``
     - ``ret_older_write = ret_store_wr_en || (ret_rank < ret_written_rank);``
     - ``retain_cache_random``
     - killed
   * - M46
     - ``pipe/snd_context_load.v``
     - ``ln_dirty[cl_lone_ctx] = 1'b1;``
     - ``ln_dirty[cl_lone_ctx] = 1'b0;``
     - ``demand_scrub_lone``
     - killed
   * - M47
     - ``pipe/snd_hazard_tracker.v``
     - ``tk_fill_has_buf_q <= {DEC_STAGES{1'b0}};``
     - ``tk_fill_has_buf_q <= {DEC_STAGES{1'b1}};``
     - ``pipe_random_1``
     - survived, proved
   * - M48
     - ``pipe/snd_entry_table.v``
     - ``rd_start_q <= {ENTRY_W{1'b0}};``
     - ``rd_start_q <= {ENTRY_W{1'b1}};``
     - ``pipe_random_1``
     - survived, waived
   * - M49
     - ``pipe/snd_entry_table.v``
     - ``rd_pick_line = {SUB_LINE_W{1'b0}};``
     - ``rd_pick_line = {SUB_LINE_W{1'b1}};``
     - ``pipe_random_1``
     - killed
   * - M50
     - ``mgmt/snd_regs.v``
     - ``wire regs_hit_lookup1 = (apb_paddr == REG_RETAIN_LOOKUP1);``
     - ``wire regs_hit_lookup1 = (apb_paddr != REG_RETAIN_LOOKUP1);``
     - ``regs_apb``
     - killed
   * - M51
     - ``pipe/snd_seq_context.v``
     - ``wire cx_turn_hot = cx_issued_q && (cx_ops_q >= cfg_min_ops);``
     - ``wire cx_turn_hot = cx_issued_q || (cx_ops_q >= cfg_min_ops);``
     - ``pipe_retain_min_ops``
     - killed
   * - M52
     - ``pipe/snd_sched_if.v``
     - ``assign sif_srv_push = sif_srv_valid_q && (sch_rd_data_valid || sif_srvq_valid);``
     - ``assign sif_srv_push = sif_srv_valid_q || (sch_rd_data_valid || sif_srvq_valid);``
     - ``pipe_random_retain``
     - killed
   * - M53
     - ``pipe/snd_seq_context.v``
     - ``cx_ops_q <= cx_ops_q + 1'b1;``
     - ``cx_ops_q <= cx_ops_q - 1'b1;``
     - ``pipe_retain_min_ops``
     - killed
   * - M54
     - ``pipe/snd_pipe.v``
     - ``rt_end_ctx = {CTX_W{1'b0}};``
     - ``rt_end_ctx = {CTX_W{1'b1}};``
     - ``pipe_random_retain``
     - survived, proved
   * - M55
     - ``pipe/snd_pipe.v``
     - ``assign sif_wr_id = {{(SCH_ID_W - WP_W) {1'b0}}, enc_out_slot};``
     - ``assign sif_wr_id = {{(SCH_ID_W - WP_W) {1'b1}}, enc_out_slot};``
     - ``pipe_random_1``
     - survived, waived
   * - M56
     - ``pipe/snd_replay_seq.v``
     - ``wire sq_s0_vec = sq_s0_valid && sq_head_vec[sq_s0_ctx];``
     - ``wire sq_s0_vec = sq_s0_valid || sq_head_vec[sq_s0_ctx];``
     - ``pipe_vec_fold``
     - killed
   * - M57
     - ``pipe/snd_vec_operand.v``
     - ``wire vo_issue_land = issue_valid && vo_land[issue_ctx];``
     - ``wire vo_issue_land = issue_valid || vo_land[issue_ctx];``
     - ``pipe_vec_random``
     - killed
   * - M58
     - ``pipe/snd_replay_seq.v``
     - ``wire sq_s1_vec = sq_s1_amo && ((sq_s1_op == OP_VFADD32) || (sq_s1_op == OP_VFADDBF16));``
     - ``wire sq_s1_vec = sq_s1_amo && ((sq_s1_op != OP_VFADD32) || (sq_s1_op == OP_VFADDBF16));``
     - ``pipe_vec_random``
     - killed
   * - M59
     - ``amo/snd_vec_fp_adder.v``
     - ``assign add_a_frac_zero = (add_a_frac[FRAC_W-1:NARROW_SKIP] == {(HIGH_W - 1) {1'b0}}) & ~(low_used & (|a_low));``
     - ``assign add_a_frac_zero = (add_a_frac[FRAC_W-1:NARROW_SKIP] != {(HIGH_W - 1) {1'b0}}) & ~(low_used & (|a_low));``
     - ``vec_fp_add_gaps``
     - killed
   * - M60
     - ``amo/snd_vec_fp_adder.v``
     - ``wire add_a_nan = add_a_exp_ones & ~add_a_frac_zero;``
     - ``wire add_a_nan = add_a_exp_ones & add_a_frac_zero;``
     - ``vec_fp_add_gaps``
     - killed
   * - M61
     - ``amo/snd_vec_fp_adder.v``
     - ``assign add_keep = {PACK_W{1'b1}};``
     - ``assign add_keep = {PACK_W{1'b0}};``
     - ``vec_fp_add_gaps``
     - killed
   * - M62
     - ``pipe/snd_vec_count.v``
     - ``vc_room_q <= 1'b1;``
     - ``vc_room_q <= 1'b0;``
     - ``pipe_vec_limit``
     - survived, proved
   * - M63
     - ``amo/snd_vec_fp_adder.v``
     - ``wire add_b_is_big = add_b_exp_larger | (add_exp_equal & add_b_sig_larger);``
     - ``wire add_b_is_big = add_b_exp_larger | (add_exp_equal | add_b_sig_larger);``
     - ``vec_fp_add_gaps``
     - killed
   * - M64
     - ``pipe/snd_sched_if.v``
     - ``assign sif_srv_pop = sif_srvq_valid && !sch_rd_data_valid;``
     - ``assign sif_srv_pop = sif_srvq_valid || !sch_rd_data_valid;``
     - ``pipe_random_retain``
     - killed
   * - M65
     - ``pipe/snd_sched_if.v``
     - ``assign sif_rd_bypass = !sif_rdq_valid && rd_valid && sif_rd_leave;``
     - ``assign sif_rd_bypass = !sif_rdq_valid || rd_valid && sif_rd_leave;``
     - ``pipe_random_retain``
     - killed
   * - M67
     - ``pipe/snd_sched_if.v``
     - ``wire sif_rd_head_valid = sif_rdq_valid || rd_valid;``
     - ``wire sif_rd_head_valid = sif_rdq_valid && rd_valid;``
     - ``pipe_random_retain``
     - killed
   * - M68
     - ``pipe/snd_vec_operand.v``
     - ``assign rd_valid = vo_first || (vo_want != {CONTEXTS{1'b0}});``
     - ``assign rd_valid = vo_first || (vo_want == {CONTEXTS{1'b0}});``
     - ``pipe_vec_random``
     - killed
   * - M69
     - ``pipe/snd_vec_operand.v``
     - ``wire vo_first = first_valid && !write_head;``
     - ``wire vo_first = first_valid || !write_head;``
     - ``pipe_vec_random``
     - killed
   * - M70
     - ``pipe/snd_replay_seq.v``
     - ``wire sq_f1_first = sq_f1_valid_q && !sq_head_valid[sq_f1_ctx_q] && (sq_f1_kind == KIND_AMO) &&``
     - ``wire sq_f1_first = sq_f1_valid_q && !sq_head_valid[sq_f1_ctx_q] && (sq_f1_kind != KIND_AMO) &&``
     - ``pipe_vec_rmw``
     - killed
   * - M71
     - ``pipe/snd_context_load.v``
     - ``wire cl_fill_claim = fill_valid && !ready_any && (cl_free_after_lone != {CONTEXTS{1'b0}});``
     - ``wire cl_fill_claim = fill_valid && !ready_any && (cl_free_after_lone == {CONTEXTS{1'b0}});``
     - ``pipe_random_1``
     - killed
   * - M72
     - ``mgmt/snd_error_log.v``
     - ``assign ev_mode_match[0] = (err0_x8 == cfg_ecc_x8);``
     - ``assign ev_mode_match[0] = (err0_x8 != cfg_ecc_x8);``
     - ``error_log_random``
     - killed
   * - M73
     - ``ecc/snd_ecc_decoder.v``
     - ``single_dq = single_dq | ((syndrome0 & ~(DQ_BITS << dq)) == {SYM_W{1'b0}});``
     - ``single_dq = single_dq | ((syndrome0 & ~(DQ_BITS << dq)) != {SYM_W{1'b0}});``
     - ``ecc_vectors_b2b``
     - killed
   * - M74
     - ``ecc/snd_ecc_decoder.v``
     - ``assign dec_lone_s1 = (dec_dirty_s1 != {CODEWORDS{1'b0}}) && ((dec_dirty_s1 & (dec_dirty_s1 - 1'b1)) == {CODEWORDS{1'b0}});``
     - ``assign dec_lone_s1 = (dec_dirty_s1 != {CODEWORDS{1'b0}}) && ((dec_dirty_s1 & (dec_dirty_s1 - 1'b1)) != {CODEWORDS{1'b0}});``
     - ``ecc_vectors_b2b``
     - killed
   * - M75
     - ``mgmt/snd_error_log.v``
     - ``assign ce_count_ev[g] = ev_ce[g] && ev_mode_match[g] && (ev_device[g] <= LAST_DEVICE);``
     - ``assign ce_count_ev[g] = ev_ce[g] || ev_mode_match[g] && (ev_device[g] <= LAST_DEVICE);``
     - ``error_log_random``
     - killed
   * - M76
     - ``ecc/snd_ecc_encoder.v``
     - ``dev9_symbol = {SYM_W{1'b0}};``
     - ``dev9_symbol = {SYM_W{1'b1}};``
     - ``ecc_vectors_b2b``
     - killed
   * - M77
     - ``ecc/snd_ecc_decoder.v``
     - ``assign dec_lone_dq_s1 = |(dec_dirty_s1 & dec_single_dq_s1);``
     - ``assign dec_lone_dq_s1 = |(dec_dirty_s1 | dec_single_dq_s1);``
     - ``ecc_vectors_b2b``
     - killed
   * - M78
     - ``mgmt/snd_error_log.v``
     - ``assign ev_record[0] = {err0_x8, err0_patrol, ev_ue[0], ev_device[0], err0_line, 1'b0};``
     - ``assign ev_record[0] = {err0_x8, err0_patrol, ev_ue[0], ev_device[0], err0_line, 1'b1};``
     - ``error_log_random``
     - killed
   * - M79
     - ``ecc/snd_ecc_decoder.v``
     - ``single_dq = 1'b0;``
     - ``single_dq = 1'b1;``
     - ``ecc_vectors_b2b``
     - killed
   * - M80
     - ``pipe/snd_entry_table.v``
     - ``if (et_done_free_v[v] && ent_classed_q[v] && (ent_class_q[v] == k[CLASS_W-1:0])) begin``
     - ``if (et_done_free_v[v] && ent_classed_q[v] && (ent_class_q[v] != k[CLASS_W-1:0])) begin``
     - ``pipe_class_random``
     - survived, proved
   * - M81
     - ``pipe/snd_entry_table.v``
     - ``et_class_dec[k] = et_dec_free && ent_classed_q[dec_entry] && (ent_class_q[dec_entry] == k[CLASS_W-1:0]);``
     - ``et_class_dec[k] = et_dec_free && ent_classed_q[dec_entry] && (ent_class_q[dec_entry] != k[CLASS_W-1:0]);``
     - ``pipe_class_random``
     - survived, proved
   * - M82
     - ``pipe/snd_entry_table.v``
     - ``et_done_free_v[v] = et_done_hit_v[v] && (ent_len_q[v] == {QLEN_W{1'b0}});``
     - ``et_done_free_v[v] = et_done_hit_v[v] && (ent_len_q[v] != {QLEN_W{1'b0}});``
     - ``pipe_class_wait``
     - killed
   * - M83
     - ``pipe/snd_hazard_tracker.v``
     - ``tk_lines_full[k] = cfg_admit_enable &&``
     - ``tk_lines_full[k] = cfg_admit_enable ||``
     - ``pipe_class_random``
     - killed
   * - M84
     - ``pipe/snd_entry_table.v``
     - ``et_class_done[k] = 1'b1;``
     - ``et_class_done[k] = 1'b0;``
     - ``pipe_class_random``
     - survived, proved
   * - M85
     - ``amo/snd_admit.v``
     - ``admit_q <= 1'b1;``
     - ``admit_q <= 1'b0;``
     - ``admit_random_1``
     - killed
   * - M86
     - ``amo/snd_amo_port.v``
     - ``amp_hold_src_q <= {SRC_W{1'b0}};``
     - ``amp_hold_src_q <= {SRC_W{1'b1}};``
     - ``amo_port_random``
     - survived, proved
   * - M87
     - ``pipe/snd_class_intake.v`` (moved from ``snd_pipe.v`` with the class intakes)
     - ``cl_index_next = cl_index_next | cls[CLASS_W-1:0];``
     - ``cl_index_next = cl_index_next & cls[CLASS_W-1:0];``
     - ``pipe_class_random``
     - killed
   * - M88
     - ``pipe/snd_seq_context.v``
     - ``cx_hot_q <= cx_hot_q || (ln_valid && ln_hot) || cx_turn_hot || cx_yield_hot;``
     - ``cx_hot_q <= cx_hot_q || (ln_valid || ln_hot) || cx_turn_hot || cx_yield_hot;``
     - ``pipe_retain_min_ops``
     - killed
   * - M89
     - ``pipe/snd_seq_context.v``
     - ``wire cx_yield_hot = cx_active && cx_issued_q && cx_yield_q && !cx_strict_q && more;``
     - ``wire cx_yield_hot = cx_active || cx_issued_q && cx_yield_q && !cx_strict_q && more;``
     - ``pipe_retain_min_ops``
     - killed
   * - M90
     - ``mgmt/snd_regs_admit.v``
     - ``rdata = {APB_DATA_W{1'b0}};``
     - ``rdata = {APB_DATA_W{1'b1}};``
     - ``regs_apb``
     - killed
   * - M91
     - ``pipe/snd_hazard_tracker.v``
     - ``assign rob_keep = tk_alloc_lone_want && !tk_alloc_lone_ok;``
     - ``assign rob_keep = tk_alloc_lone_want || !tk_alloc_lone_ok;``
     - ``pipe_held_random``
     - killed
   * - M92
     - ``pipe/snd_entry_table.v``
     - ``wire et_hold = dec_valid && !to_ctx_s3 && lone_s3 && !lone_load && !lone_save && lone_want;``
     - ``wire et_hold = dec_valid || !to_ctx_s3 && lone_s3 && !lone_load && !lone_save && lone_want;``
     - ``pipe_held_random``
     - killed
   * - M93
     - ``pipe/snd_pipe.v``
     - ``assign fill_data = ({LINE_W{trk_repair_valid}} & retain_held_line) | ...``
     - ``assign fill_data = ({LINE_W{trk_repair_valid}} | retain_held_line) | ...``
     - ``pipe_random_1``
     - killed
   * - M94
     - ``pipe/snd_entry_table.v``
     - ``ent_held_q <= {ENTRIES{1'b0}};``
     - ``ent_held_q <= {ENTRIES{1'b1}};``
     - ``pipe_random_1``
     - killed
   * - M95
     - ``pipe/snd_entry_table.v``
     - ``ent_held_q[e] <= 1'b0;``
     - ``ent_held_q[e] <= 1'b1;``
     - ``pipe_random_1``
     - killed
   * - M96
     - ``pipe/snd_pipe.v``
     - ``rob_keep_q  <= 1'b0;``
     - ``rob_keep_q  <= 1'b1;``
     - ``pipe_random_1``
     - killed

Of the 38 rows of the first three draws, 36 were killed by their test and 2
survived and are proved equivalent (sections 6.2 and 6.3).
Six kills come from the cycle watchdog of a testbench (M01, M03, M30, M31,
M36 and M39), one from a failed assertion of the scheduler interface checker
(M35, write credit counter against its shadow), and the rest from failed
checks. The target printed ``mutants: 36 killed, 2 proved equivalent, 0
open, 0 failed (none), 0 not yet run, 1017 s`` and exited 0, with 3 rows at
a time on a shared 8-core machine. The proofs took 564 s (M19) and 376 s
(M22) of that time.

The eight rows of the fourth draw were run on their own, after the table was
committed, with ``make mutants MUTANTS='M42 M43 M44 M45 M46 M47 M48 M49'
JOBS=4``. Five were killed by their test, M42 and M45 by the checks of the
cache unit testbench, M43 and M44 by failed assertions of the tracker
checker (a line buffer held by two entries), and M49 by the entry table
checker (a read command whose line is stale) and by the response checks of
the line pipeline. M46, M47 and M48 survived and are handled in section
6.4. The first run printed ``mutants: 5 killed, 0 proved equivalent, 0 open,
3 failed (M46 M47 M48), 0 not yet run, 4 s`` and exited 1. After those
steps, with M46 on its new test, M47 open and M48 waived, the same command,
with its own build folder, printed ``mutants: 6 killed, 0 proved equivalent,
1 waived, 1 open, 0 failed (none), 0 not yet run, 28 s`` and exited 0.

The fourteen rows of the fifth and sixth draws were run on their own, after
the table was committed, with ``make mutants MUTANTS='M50 M51 M52 M53 M54
M55 M56 M57 M58 M59 M60 M61 M62 M63' JOBS=7``. Eight were killed by their
test: M50 by the register read checks of the register testbench, M52, M57
and M58 by the checks of the line pipeline testbench, and M59, M60, M61 and
M63 by the result checks of the vector FP adder testbench. M51, M53, M54,
M55, M56 and M62 survived and are handled in section 6.6. The first run
printed ``mutants: 8 killed, 0 proved equivalent, 0 waived, 0 open, 6
failed (M51 M53 M54 M55 M56 M62), 0 not yet run, 37 s`` and exited 1.
After those steps, the same command, with its own build folder, printed
``mutants: 11 killed, 1 proved equivalent, 1 waived, 1 open, 0 failed
(none), 0 not yet run, 50 s`` and exited 0. On the unmutated RTL, with the
new test and the new tracker assertion (section 6.7), ``make test`` on the
pipeline, mutant and cache lists passed 75 tests and failed
``pipe_retain_toggle`` (Known Issues), and ``regs_apb``,
``vec_fp_add_gaps``, ``rand_mixed`` and ``reset_mid_retain`` passed.

The four rows of the seventh draw were run on their own, after the table
was committed, with ``make mutants MUTANTS='M64 M65 M66 M67' JOBS=2``. All
four were killed by ``pipe_random_retain``. M64 pops the served codeword
queue in every cycle without a read data return, and the traffic stopped
until the cycle watchdog of the testbench ended the run at 200,000 cycles.
M65 and M66 let the head read leave, or stay, on a wrong condition. The
scheduler interface checker reported read commands out of order, a served
read out of order (M65) and a read command register loaded with no read
taken (M66), and both runs then ended at the cycle watchdog. M67 holds a
queued read until the tracker offers another one, so the testbench's check
of quiescence failed twice (no quiescence after 50,000 cycles). The target
printed ``mutants: 4 killed, 0 proved equivalent, 0 waived, 0 open, 0 failed
(none), 0 not yet run, 138 s`` and exited 0, so the draw left no survivor.

The four rows of the eighth draw were run on their own, after the table was
committed, with ``make mutants MUTANTS='M68 M69 M70 M71' JOBS=2``. M68 makes a
store read in every cycle in which no head waits for one, and the run ended
at the cycle watchdog. M69 makes the read of a landing op in every cycle
with no write at a head, whether or not a vector op lands, so contexts take
operands that are not theirs, and ``pipe_vec_random`` failed its checks. M71 lets a fill claim a context when none is free, and
the run ended at the cycle watchdog. M70 survived ``pipe_vec_random``: with
the kind test inverted the read during the decode is never made for a
vector op, and the op reads its operand once it is at the head of its
queue, a cycle later, which changes no result. The run printed ``mutants: 3
killed, 0 proved equivalent, 0 waived, 0 open, 1 failed (M70), 0 not yet
run, 166 s`` and exited 1. M70 was given ``pipe_vec_rmw``, which checks the
rate of 0.5 lines per cycle that the later read lowers to 0.498, and
``make mutants MUTANTS='M70' JOBS=1`` printed ``mutants: 1 killed, 0 proved
equivalent, 0 waived, 0 open, 0 failed (none), 0 not yet run, 15 s`` and
exited 0.

The eight rows of the ninth draw were run on their own, after the table was
committed, with ``make mutants MUTANTS='M72 M73 M74 M75 M76 M77 M78 M79'
JOBS=3``. All eight were killed by their test. The four rows of the decoder
and the row of the encoder failed the checks of ``ecc_vectors_b2b`` on the
decode and encode vectors (112 to 261 errors), and the three rows of the
error log failed the counter, record and interrupt checks of
``error_log_random``. The target printed ``mutants: 8 killed, 0 proved
equivalent, 0 waived, 0 open, 0 failed (none), 0 not yet run, 11 s`` and
exited 0, so the draw left no survivor. The proof of M54 reads the encoder,
decoder and extract, so its script now names the generated poison table,
and ``make mutants MUTANTS='M54' JOBS=1`` proved it again (``mutants: 0
killed, 1 proved equivalent``, 78 s).

Of the 76 mutants of the table, 69 are killed by their test, 5 survive and
are proved equivalent (sections 6.2, 6.3, 6.5, 6.7 and 6.8), 2 survive and
are waived (section 7), and none is open. The whole table then ran in
``make mutants`` of the CI script on a clean clone of this revision, with 8
rows at a time. It printed ``mutants: 69 killed, 5 proved equivalent, 2
waived, 0 open, 0 failed (none), 0 not yet run, 570 s`` and exited 0. The
table of release 1.2, M01 to M71, had printed ``mutants: 61 killed, 5
proved equivalent, 2 waived, 0 open, 0 failed (none), 0 not yet run,
641 s`` in the CI script of that revision.

The eight rows of the third draw were first run on their own, after the
table was committed, with ``make mutants MUTANTS='M34 M35 M36 M37 M38 M39
M40 M41' JOBS=3``. The target printed ``mutants: 8 killed, 0 proved
equivalent, 0 open, 0 failed (none), 0 not yet run, 60 s`` and exited 0, so
the draw left no survivor. On the unmutated RTL, ``retain_cache_random``,
the other three tests of ``dv/lists/retain.list``, ``pipe_random_retain``
and ``sched_if_credits`` passed.

The run of the 30 earlier rows on the frozen RTL of an earlier revision is kept
below. Of those 30 mutants, 28 were killed by their test and 2 survived and
are proved equivalent. Two kills came from the cycle watchdog of the
pipeline unit testbench (M03 and M30), and the rest from failed checks. The
target, ``make mutants BUILD=build/mut JOBS=4`` after ``make
mutants-relocate``, printed
``mutants: 28 killed, 2 proved equivalent, 0 open, 0 failed (none), 0 not
yet run, 414 s`` and exited 0 after 6 minutes 54 seconds of wall clock, with
4 rows at a time on a shared 8-core machine. The proofs took 264 s (M19) and
66 s (M22) of that time.

Before the freeze, the open survivors and the three rows of the second draw were also run
on their own (``MUTANTS``) with the same results. On the unmutated frozen
RTL, every test of ``dv/lists/mutants.list`` and every test named by a row
passed.

After the read command pick, the FP adder split, the scheduler ID fields and
the tracker signal names, the 13 rows in the files that these changed (M03,
M05, M09, M11, M15, M17, M21, M22, M23, M26, M28, M29 and M31) were
relocated and run again with ``make mutants MUTANTS=... JOBS=3``. The target
printed ``mutants: 12 killed, 1 proved equivalent, 0 open, 0 failed (none),
0 not yet run, 629 s`` and exited 0. The other 17 rows mutate files that did
not change and were not run again.

The eight rows of the tenth draw were run on their own, after the table was
committed, with ``make mutants MUTANTS='M80 M81 M82 M83 M84 M85 M86 M87'``.
Three were killed: M83 (the LINES refusal with the limits off) by the cycle
watchdog of ``pipe_class_random``, M85 (the admit bits reset low) by the
checks of ``admit_random_1``, and M87 (the class pick index) by the checks
of ``pipe_class_random``. M80, M81, M82 and M84, on the class entry counts
at an entry freed by its fill or at its write completion, and M86, on the
reset value of the held requester number, survived. The run printed
``mutants: 3 killed, 0 proved equivalent, 0 waived, 0 open, 5 failed (M80
M81 M82 M84 M86), 0 not yet run, 114 s`` and exited 1. The five survivors
were then listed as open in ``dv/mutants/open.txt``.

After the class count checker, the new test and the proofs of sections 6.9
to 6.11, the five rows were run again with ``make mutants MUTANTS='M80 M81
M82 M84 M86' JOBS=1``. M82 was killed by ``pipe_class_wait``, where both
the test's own check of the LINES bound (class 0 holds 2 entries at its
limit of 1) and ``a_class_held`` failed. M80, M81, M84 and M86 survived
their tests, and their proofs passed, in 296 s, 176 s, 756 s and 221 s. The
target printed ``mutants: 1 killed, 4 proved equivalent, 0 waived, 0 open,
0 failed (none), 0 not yet run, 1490 s`` and exited 0.

The three rows of the eleventh draw were run on their own, after the table
was committed, with ``make mutants MUTANTS='M88 M89 M90' MUTANT_JOBS=2
MUTANT_ENABLED=LIST``, where ``LIST`` was ``dv/mutants/enabled.txt`` with
``rtl/mgmt/snd_regs_admit.v`` added (section 2). All three were killed by
their test. M88 makes every residency hot once its line is loaded, and M89
in every cycle that its context is active, so the lines of one op with a
MIN_OPS of 2 were served by the cache, which ``pipe_retain_min_ops`` fails
(4 errors for M88, and for M89 4 more on the lone read corrections with a
MIN_OPS of 0). M90 sets the unused bits of the admission words, and the
read checks of ``regs_apb`` failed (615 errors). The target printed
``mutants: 3 killed, 0 proved equivalent, 0 waived, 0 open, 0 failed
(none), 0 not yet run, 4 s`` and exited 0, so the draw left no survivor. On
the unmutated RTL, ``pipe_retain_min_ops``, ``pipe_hot_retain2_yield1``,
``regs_apb``, ``regs_apb_s3`` and ``regs_apb_s4`` passed.

Both rows of the hot rule make residencies hot that are not, and neither
loses a hot turn. As a probe, outside the table, the yield term was given
the strict flag in place of its inverse, so that a turn that yields in
folding mode is never hot, and was run the same way from a copy of the table.
``pipe_hot_retain2_yield1`` killed it with 47 cache hits against the 50 the
test expects, where the unmutated RTL makes 155, and ``pipe_retain_min_ops``
did not.

By these runs, of the 86 rows of the table 75 are killed by their test, 9
survive and are proved equivalent, 2 survive and are waived, and none is
open. The whole table was not run again on this revision.

5 Rows That Left the Table
==========================

Three rows of the first draw, M15 and M66 left the table because their line is gone.
They stay in the table file as comment lines with their reason, as listed
below.

====  ===============================  ======================================
ID    File                             Reason
====  ===============================  ======================================
M07   ``pipe/snd_rsp_queue.v``         File removed from the design
M13   ``pipe/snd_rsp_queue.v``         File removed from the design
M27   ``pipe/snd_hazard_tracker.v``    Statement rewritten for the
                                       write-pending table
M15   ``pipe/snd_hazard_tracker.v``    Statement rewritten for the LINES
                                       limit of the admission limits
M66   ``pipe/snd_sched_if.v``          Statement rewritten for the read
                                       of a line held in its reorder slot
====  ===============================  ======================================

The split of ``snd_hazard_tracker.v`` into the tracker, the entry table
(``snd_entry_table.v``) and the context load (``snd_context_load.v``) moved
M03 to the context load and M22 and M23 to the entry table. The named
widths reworded M17 and M28 (``[1:0]`` became ``[BANKS-1:0]`` and ``2'b00``
became ``{BANKS{1'b0}}``). All of these are the same statements, and each row
says so in its note.

6 Survivors
===========

The first run of the table, on the RTL of the first draw with every row's
test set to the unit's default, left 7 survivors, all in the line pipeline and
all passing ``pipe_random_1``. None of them was killed by ``pipe_random_2``,
``pipe_random_init``, ``pipe_random_init_trk``, ``pipe_random_init_seq``,
``pipe_hot_1``, ``pipe_hot_wb0``, ``pipe_full_resources``, ``pipe_exhaust``,
``pipe_scrub`` or ``pipe_errors`` either. Each survivor was read against the
RTL. A fault that changes what can be seen at the ports, a performance bound
of the Interface Specification (section 12), the fairness of an arbiter or
an invariant got a new test. A fault that changes nothing that can be seen got
a proof of equivalence.

The outcome of each survivor is listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 24 30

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
     - Proved equivalent
     - Proof ``m19.sby``
   * - M22
     - A fill that finds an empty queue and a clean buffer frees its entry
       with the buffer flag set instead of cleared
     - Proved equivalent on 8-entry and 32-entry builds, under three
       assumptions that a new bound checker asserts in simulation
     - Proof ``m22.sby``, checker ``snd_entry_env_chk``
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

Until this revision the runner replaced the occurrence of the old text
nearest the row's line number. The old text of M22 occurs five times in the
entry logic, and as the tracker grew the row landed on another occurrence (a
hit that loads a buffered line into a context), which ``pipe_random_1``
kills. The drawn
occurrence, line 927 of the tracker at the first draw, is now fixed by the
row's context and survives its test, so it needed the proof of section 6.3.

M10, M11 and M23 also survived every top-level test. Cases for the top-level
testbench that show the same behaviour at the ports were handed to its owner.

6.1 New Tests and Checkers
--------------------------

The new tests are listed in ``dv/lists/mutants.list``. The directed line
pipeline cases are in ``dv/unit/pipe/snd_pipe_dir_tb.sv``, which drives
``snd_pipe`` against the scheduler model of the unit testbench and checks
every response, every reorder slot write and every error event against a
reference of its own. Its file list ``dv/mutants/pipe_mut.f`` takes the unit
file list of the pipeline and adds the checkers below. Each directed case
also checks that it reached the situation it was written for (for example
that no tracker entry is free), so that a change of the RTL that moves the
case away from it fails instead of passing quietly.

The checkers added for the survivors are listed below. Each is bound to every
instance of its module.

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
``snd_entry_env_chk``       An accepted hit, a fill loaded into a context
                            and a fill leaving the decoder each name an
                            entry of the entry table that is not FREE
``snd_entry_class_chk``     Each class count equals the entries allocated by
                            atomics of the class that are not FREE, and the
                            facts of the tracker's use of the entry table
                            that the proofs of M80, M81 and M84 assume
                            (section 6.10)
==========================  ================================================

M10 is caught by ``rr_pick_fair``, a unit testbench of ``snd_rr_pick`` at 8
and 128 requesters that compares every pick with a pointer model. The
fairness assertion of ``snd_rr_pick_chk`` also fails on its own in
``rr_pick_fairness_only``, which runs the same testbench with the model off.
In the line pipeline the fault changes no response and no DRAM content, so
the checks of the unit testbench pass. On the frozen RTL the fairness
assertion fails in the READY pick of the entry table in ``pipe_exhaust_chk``
(a requester passed over 128 times), while ``pipe_hot_chk`` passes with the
fault, so only ``rr_pick_fair`` is the row's test.

M11 is caught by ``pipe_hit_entries_full``. Stalled responses hold a line in
a replay context, and 80 lone reads and 47 atomic misses with a 600-cycle
read latency take the other 127 tracker entries. Eight atomics then hit the
line one at a time. A hit needs no tracker entry, so by the Interface
Specification (section 12.2) it is accepted within 4 cycles of its
handshake. The RTL accepts each hit 1 cycle after its handshake, and the
mutant holds the second hit until a read returns and frees an entry.

M17 and M29 are caught by ``pipe_alloc_bank``. Stalled responses hold all
four contexts, and the read model corrects every fill, so each lone read's
fill, with demand scrub on and no context free, takes a line buffer. Eight
such fills meet a stream of 36 partial-write misses that allocate in the
same cycles, which fails M17 at ``snd_tracker_alloc_chk`` (two allocations
in bank 0) and at the tracker checker (one buffer held by two entries).
Eight more lone reads then return while bank 0 has no free buffer, which
fails M29 at the tracker checker and at ``snd_tracker_alloc_chk``.

M23 is caught by ``pipe_patrol_source``, the first test that checks
``err_patrol``. In strict mode, with every fill corrected, a line with two
atomics is read twice by one tracker entry. Both error events must report a
demand source, and a line whose first request is a scrub must report patrol
for its first event only (Interface Specification, section 9.4). The mutant
reports the second event of each re-read line as patrol.

The checkers also run on the traffic of the pipeline unit testbench through
``dv/mutants/pipe_mut.f``, in the seven ``*_chk`` tests of the list.

6.2 Equivalence Proof of M19
----------------------------

M19 changes the reset value of ``cx_yield_q`` in ``snd_seq_context`` from 0
to 1. The flag is read only through ``cx_stop``, and every use of
``cx_stop`` is gated by the WAIT or RUN state. A context enters WAIT or RUN
only through a load, which clears the flag.

The proof is a miter (``dv/mutants/proofs/m19_miter.sv``) of the RTL module
and its mutant copy on the same inputs, run by SymbiYosys on the smtbmc
engine with Yices (``m19.sby``). ``dv/mutants/proofs/prove.py`` builds the
mutant copy from the table row with the runner's search, renames its module
and runs the proof. ``make mutants`` calls it for every survivor that has a
proof file. Both copies start in reset, with the registers that have no
reset equal between them. The miter asserts that every output is equal at
every cycle, together with a relation that makes the step inductive: every
register is equal, except the yield flag while the context is in neither
WAIT nor RUN. No input is constrained. The proof passes by k-induction at
depth 4, and its cover task reaches a state in which the two flags differ.

6.3 Equivalence Proof of M22
----------------------------

M22 changes the value that ``ent_has_buf_q`` takes when a fill frees its
entry, in ``snd_entry_table``. The flag of an entry is read only through
``has_buf_s0``, for the entry named by a fill. Read by hand, the tracker
uses that output only in the cycle of a fill (``tk_fill_load``) and in the fill
stages behind it, where every use is gated by the stage's valid. An entry
leaves FREE only through the accept of a miss, which writes the flag.

The proof is a miter (``dv/mutants/proofs/m22_miter.sv``) of the entry table
and its mutant copy, run like the proof of M19 (``m22.sby``). The relation
is that every register is equal, except the buffer flag of a FREE entry. The
miter asserts that every output is equal at every cycle, and
``has_buf_s0`` whenever the fill names an entry that is not FREE. It assumes
three facts of the tracker's use of the table: an accepted hit, a fill
loaded into a context and a fill leaving the decoder each name an entry that
is not FREE. These are not proved. ``snd_entry_env_chk`` asserts them in
every test of ``dv/mutants/pipe_mut.f``, and ``snd_tracker_alloc_chk``
asserts the last two in the stronger form of the matching state.

The registered read command (``rd_valid``, ``rd_id``, ``rd_line`` and
``rd_patrol``) is among the outputs compared, its round-robin start
register among the registers, and the command registers, which have no
reset, start equal like the other fields without reset.

The proof runs on the table built with 8 entries (``ENTRIES`` 8,
``ENTRY_W`` 3 and ``ENT_CNT_W`` 4, set by ``m22.params`` in a copy of the
include files). Every entry's logic is the same loop body, and the flag of
one entry is read for no other entry, but the proof does not cover the
128-entry build itself. That build was run for 42 minutes without an
answer. At 8 entries the proof passes by k-induction at depth 2 in about a
minute, and its cover task reaches a FREE entry whose flags differ being
taken by an accept. The same proof was also run once by hand on the frozen
RTL with ``m22.params`` set to 32 entries (``ENTRY_W`` 5, ``ENT_CNT_W`` 6),
and passed in 19 minutes, before the read command was registered. That run
is too long for CI and is not part of ``make mutants``.

6.4 Survivors of the Fourth Draw
--------------------------------

Three rows of the fourth draw survived their test, each in
``pipe_random_1``. Each was read against the RTL and run with other tests
of the line pipeline and the engine, in copies in the build folder. Their
outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 24 30

   * - ID
     - Effect of the fault
     - Outcome
     - Caught by
   * - M46
     - A corrected lone read loaded into a context is marked clean, so the
       context ends without a write-back and the corrected line never
       reaches DRAM
     - Row's test changed to an existing test
     - ``demand_scrub_lone``
   * - M47
     - Reset value of the fill buffer flags of the three decoder stages
     - Proved equivalent at reduced size (section 6.5)
     - Proof ``m47.sby``
   * - M48
     - Reset value of the round-robin start of the read pick
     - Waived (section 7)
     - None

M46 is not reached by ``pipe_random_1``, which injects no correctable
error. It survived ``pipe_random_ce``, ``pipe_random_3``, ``pipe_errors``,
``err_correctable``, ``strict_corrected`` and ``rand_mixed``, because these
check the data of every response and not the write-back of a demand scrub.
It was killed by ``pipe_scrub`` (11 errors, corrected lines not written
back) and by ``demand_scrub_lone``, a test of the engine testbench that
checks that every corrected lone read is written back with demand scrub on
(Interface Specification, section 9.3). No new test was written, because
``demand_scrub_lone`` already checks the rule that the fault breaks, and the
row names it since its run. Its note keeps the test of the draw.

M47 and M48 also survived ``pipe_random_ce``, ``pipe_errors``,
``pipe_random_retain`` and ``rand_mixed`` (M47), and ``few_credits``,
``pipe_random_2``, ``pipe_exhaust``, ``wr_credit_hold`` and ``rand_mixed``
(M48).

6.5 Equivalence Proof of M47
----------------------------

M47 changes the reset value of ``tk_fill_has_buf_q``, the flags that say
whether the fill in each decoder stage has a line buffer, from 0 to 1. Read
from the RTL, every read of a flag is gated by the fill-to-context flag of the same stage
(``tk_fill_to_ctx_q``), except the poison and dirty inputs of the context
load, which that load reads only under the same flag. Both flags reset to 0
and shift together, so a flag that still holds its reset value is never
read, and three cycles after reset every flag has been shifted in.

The proof is a miter of the whole tracker and its mutant copy (``m47.sby``),
run by SymbiYosys on the smtbmc engine with Yices. Its script flattens both
copies, makes every register of each an output except the flags, and joins
the two with Yosys's ``miter -equiv``. The wrapper
``dv/mutants/proofs/m47_miter.sv`` starts both copies in reset with every
output and every register but the flags equal, registers without reset
included, and asserts that no output and no register differs at any later
cycle. The compared set makes the step inductive without a written
relation, because the flags are shifted in anew within three cycles. No
input is constrained after the first cycle, and the cover task shows that
both copies leave reset under these assumptions.

The proof runs on a tracker built with 4 entries, 8 line buffers, 4
write-pending slots and 8 queue slots (``m47.params``), to keep the two
copies small for the solver. The 8 buffers were kept, because with 4
buffers and a 3-bit free count ``snd_buf_ctrl`` does not elaborate (its
release count is 4 bits wide). Read from the RTL, the flags and their
readers do not depend on these sizes, and the flags keep their three stages
at every size. The 128-entry build was not tried. On the shared machine (load average 40 to 60) the proof passed by
k-induction at depth 5 after 43 minutes of wall clock and 20 minutes of
processor time: the induction step passed after 34 minutes and the base
case after 42. The cover task passed in 1 minute, reaching a cycle after
reset in both copies. That run was made by SymbiYosys on the files that
``dv/mutants/proofs/prove.py M47`` writes, with the include files set by
hand to the values now in ``m47.params``. ``prove.py M47`` was then run
with the new file and passed in 18 minutes of wall clock and 17 minutes of
processor time, with less load on the machine. ``make mutants`` has not
run the proof. M47 has left
``dv/mutants/open.txt``, so ``make mutants`` now runs its test and then the
proof, which adds the time above to the target.

The earlier attempts are kept below.

* ``make mutants`` ran the proof on the 8-entry build (8 entries, 8
  buffers, 8 write-pending slots and 16 queue slots) after the rows of the
  fourth draw, with a load average above 100. Its proof task was stopped
  after 26 minutes without an answer, and a run outside the target before
  the cover task was added was stopped after 20 minutes.
* In this revision ``m47.sby`` did not build, because the tracker
  instantiates ``snd_vec_count`` since the vector reduce ops and the script
  did not read that file. It reads it now. With that change, ``nice
  dv/mutants/proofs/prove.py M47`` ran the 8-entry build for 75 minutes
  without an answer and was stopped. The induction step had waited at step
  1 since the 4th minute, and the base case had reached step 4 of 5 after
  62 minutes. Its cover task passed.
* A proof on a cut of the tracker, as for M54 (section 6.8), was looked for
  and not written. Within one cycle the flags reach about 45,000 cells and
  wires of the flattened 128-entry tracker, through the buffer releases and
  the allocation that depends on them, so no small cut holds every reader.
* Yosys's structural equivalence (``equiv_make`` with the flags left
  unpaired, ``equiv_simple -seq 4`` and ``equiv_induct -seq 5``) was run
  once on the 8-entry build and took 36 minutes. It proved 4,922 of 4,924
  paired signals, and left unproven the poison and dirty inputs of the
  context load. These differ whenever the flags differ and are read only
  under the fill-to-context flag, and the other results assume them equal,
  so that run proves nothing and is not kept.

6.6 Survivors of the Fifth and Sixth Draws
------------------------------------------

Six rows of these draws survived their test. Each was read against the RTL,
and all but M51 and M55 were run with other tests of the line pipeline in
copies in the build folder: M53 with the twelve ``*_retain`` tests of the
pipeline list, M54 with ``pipe_hot_retain``, ``pipe_retain_latency`` and
``pipe_retain_toggle``, and M56 and M62 with the seven ``pipe_vec_*`` tests
other than ``pipe_vec_rmw``, M62 also with ``pipe_reset_retain``. Their
outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 24 30

   * - ID
     - Effect of the fault
     - Outcome
     - Caught by
   * - M51
     - A context turn is hot once it issues any request, whatever
       RETAIN_CTRL.MIN_OPS, and with MIN_OPS of 0 a turn that issued
       nothing is hot
     - New test
     - ``pipe_retain_min_ops``
   * - M53
     - The op count of a turn jumps to its maximum at the first op, so
       every turn with one op is hot
     - New test
     - ``pipe_retain_min_ops``
   * - M54
     - Default of the context index of a retain write, taken only in
       cycles without a retain end
     - Proved equivalent (section 6.8)
     - Proof ``m54.sby``
   * - M55
     - Upper bits of the scheduler write ID set, in a generate branch that
       no build elaborates
     - Waived (section 7)
     - None
   * - M56
     - The vector operand read treats an idle issue slot as the issue of
       the vector op at the head of the idle slot's context, which drops
       that context's held operand, so the operand is read again
     - Row's test changed to an existing test
     - ``pipe_vec_fold``
   * - M62
     - Reset value of the room flag of the vector store count
     - Proved equivalent (section 6.7)
     - Proof ``m62.sby``

M51 survived ``pipe_random_retain``, whose MIN_OPS of 1 makes every turn
that issued a request hot with or without the fault. M53 survived
``pipe_hot_retain`` and the ten other ``*_retain`` tests of the pipeline
list whose traffic rarely ends a turn with fewer ops than MIN_OPS. It fails
``pipe_retain_toggle`` on its count of cache hits (17 of at least 20), but
the unmutated RTL of this revision fails that test the same way, so that is
no kill (Known Issues). M51 and M53 are caught by
``pipe_retain_min_ops``, a new test of the pipeline unit testbench listed in
``dv/lists/mutants.list``. It checks the rule of the Interface
Specification (section 14.3) that a residency is retained only when one of
its turns issued at least MIN_OPS requests other than scrubs, and that a
turn which issued none is never hot. With MIN_OPS of 2, eight lines get one
turn each, of one atomic and of two atomics in turn, and a later atomic on
each line must miss the cache after one op and hit it after two. With
MIN_OPS of 0, four lone reads are corrected with demand scrub on, their
write-back is checked, and a later atomic on each line must miss. The test
passes on the RTL with 4 hits of 24 lookups. M51 fails it on the four lines
of one op and the four lone reads, and M53 on the four lines of one op.

M56 survived the vector tests other than ``pipe_vec_fold``, because the
operand is read again before its op issues and every result is right. In
``pipe_vec_fold`` the read again costs a cycle, so dependent vector ops
retire one every 4 cycles, and the 64 folded ops miss d+3k+7 by up to 59
cycles. The test checks the targets of the Interface Specification (section
15.6) of one dependent vector op retired every 3 cycles and the k-th folded
response by d+3k+8 at the ports. No new test was written, because
``pipe_vec_fold`` already checks the rule that the fault breaks, and the
row names it since its run. Its note keeps the test of the draw.

M54 changes the value that ``rt_end_ctx`` takes when no context ends with a
retain write. Read from the RTL, that value reaches ``rt_ctx_q`` only in a
cycle after no retain end, when ``rt_valid_q`` is 0, and ``rt_ctx_q`` is
read only under ``rt_go``, which needs ``rt_valid_q``. When a context ends
with a retain write, the loop sets ``rt_end_ctx`` in both copies alike, so
by this reading the fault changes no output. It survived ``pipe_hot_retain``
and ``pipe_retain_latency``, and fails ``pipe_retain_toggle`` only as the
unmutated RTL does. The lines sit in ``snd_pipe`` itself and not in a unit
of their own, so the equivalence proof is taken on the retain write cut
from the pipeline (section 6.8). It passes, and M54 has left
``dv/mutants/open.txt``.

M55 is waived (section 7). M62 survived the seven vector tests and
``pipe_reset_retain`` and is proved equivalent (section 6.7).

6.7 Equivalence Proof of M62
----------------------------

M62 changes the reset value of ``vc_room_q``, the registered room flag of
``snd_vec_count``, from 1 to 0. The flag holds its reset value only in the
first cycle after reset, and ``room_next``, which the pipeline's source
choice reads, does not depend on it. The tracker reads ``room`` only in
terms gated by ``req_valid``, and its request comes from the registered
grant of the pipeline's source choice, which is 0 in that cycle.

The proof is a miter (``dv/mutants/proofs/m62_miter.sv``) of the unit and
its mutant copy at the sizes of the RTL, run like the proof of M19
(``m62.sby``). Both copies start in reset. An input ``read`` stands for the
tracker's request and is assumed low while in reset and in the first cycle
after it. The miter asserts that ``room_next`` and the count are equal at
every cycle, that ``room`` is equal whenever it is read, and that the
flags are equal from the second cycle after reset on. The proof passes by
k-induction at depth 4, and its cover task reaches a cycle in which the two
flags differ.

The assumption is not proved. ``a_no_req_after_reset`` of the tracker
checker asserts it in every test that binds that checker, which are the
line pipeline and top-level testbenches.

6.8 Equivalence Proof of M54
----------------------------

M54 changes the value that ``rt_end_ctx`` takes in cycles without a retain
end from context 0 to the last context. The retain write of ``snd_pipe``
is a small block (``rt_end``, ``rt_end_ctx``, the registers ``rt_valid_q``
and ``rt_ctx_q``, ``rt_go`` and the encoder input select), and what it
computes is read only at the encoder inputs. The smallest unit that holds the line is the whole pipeline, so the proof cuts
this block out of it.

The script of ``m54.sby`` reads the pipeline and its mutant copy at the
sizes of the RTL, flattens both, removes the output ports of each and
turns the wires that feed the block from the rest of the pipeline into free
inputs. These are the end grants and actions of the tracker, the more,
poison, hot, line and data outputs of the contexts, the captured
write-back line and the tracker's encoder request fields. The outputs are
``rt_go`` and the four encoder inputs (valid, line, poison and meta data).
Everything else is removed as unused, ``check -assert`` stops the proof if
any wire is left without a driver, and the script also stops if
``rt_ctx_q`` is not kept. What remains is 47 cells in each copy. The
miter (``dv/mutants/proofs/m54_miter.sv``) starts both copies in reset,
leaves every other input free and asserts that no output differs at any
cycle. The cut block with free inputs can do all that the block in the
pipeline can, so equal outputs here mean that the two pipelines never
differ. The proof passes by k-induction at depth 4, and its cover task
reaches a retain write in both copies. On the shared machine (load average
about 40) ``dv/mutants/proofs/prove.py M54`` took 10 minutes of wall clock
and about 3 minutes of processor time, most of it spent reading the
pipeline.

``make mutants MUTANTS='M54' JOBS=2`` ran the row's test, which it
survived, and then the proof, and printed ``mutants: 0 killed, 1 proved
equivalent, 0 waived, 0 open, 0 failed (none), 0 not yet run, 494 s`` and
exited 0. That run was made before the check of the cut described below
was added to the script. The proof with the check was run again with
``prove.py`` and passed.

As a check that the miter sees a change of the block, the same proof was
run once by hand with the retain end's own index (``rt_end_ctx =
c[CTX_W-1:0];``) set to context 0 instead. It failed in the base case and
in the induction step.

Before the cut, the script checks in each copy that nothing outside the
cut reads the faulted value. The forward cone of ``rt_end_ctx``, followed through cells
and stopped at ``rt_go`` and the encoder inputs, must hold no output port
and no register other than ``rt_ctx_q``, else the proof stops.

6.9 Survivors of the Tenth Draw
-------------------------------

M80, M81, M82 and M84 change how the class entry counts of the entry table
are lowered when an entry is freed. Every term of the counts is gated by the
entry's class flag (``ent_classed_q``), so only an entry allocated by an
atomic can show these faults. An entry of no class, allocated by an AXI
read, an AXI write or a scrub, changes no count on any of these paths, with
or without a fault.

Read from the RTL, the queue of a classed entry decides which paths it can
take. An atomic that misses queues its op, so its entry starts with a queue
length of 1, and it is never a lone read. The length only grows afterwards,
except at a context end, which sets it from the context and leaves it 0
only for FREE and IDLE. An entry waits for a write completion (WB_WAIT)
either from an allocation on a write-pending line, with its request queued,
or from a context end with ops still queued. No entry therefore meets its
write completion with an empty queue, classed or not, and a classed entry
leaving the decoder always has ops queued, so its fill never frees it. The
paths of M80 and M84 (a write completion with an empty queue) and of M81 (a
fill that frees its entry) are never taken by a classed entry, and the three
rows are proved equivalent (section 6.10).

M82 inverts the queue test of the free at a write completion. An entry with
ops queued is then taken out of its class at the completion, which is the
normal path of an atomic that finds its line write-pending: its entry waits
for the write and then re-reads the line, and keeps its class until it is
freed (Interface Specification, section 17.6). The fault clears the class
flag together with the count, so ``snd_entry_table_chk``, which compares
each count with the entries that carry the flag, did not fire in
``pipe_class_random``.

``snd_entry_class_chk`` records the class of each entry at its allocation,
apart from the table's own flags, and asserts in every cycle that each
class count equals the entries allocated by atomics of the class that are
not FREE (``a_class_held``). It also asserts the facts that the proofs of
section 6.10 rest on. It is bound to every entry table of the line pipeline
and top-level testbenches through ``dv/unit/pipe/snd_pipe.f`` and
``dv/tb/tb.f``, and ``dv/mutants/pipe_mut.f`` takes it with the pipeline
list. With the checker, ``make mutants MUTANTS='M82' JOBS=1``, run while
the row still named ``pipe_class_random``, killed M82 at ``a_class_held``
(class 0 counts 5 entries while 6 are held).

The row's test is now ``pipe_class_wait``, a new test of the pipeline unit
testbench in ``dv/lists/pipe.list``. With the limits on, class 0 has a LINES
limit of 1 and class 2 a limit of 0, and writes take 150 cycles to
complete. Each of 12 rounds makes a line write-pending, by a full AXI
write, a partial AXI write or an atomic of class 1, and sends an atomic of
class 0 to it while the write is outstanding. The atomic allocates an entry
that waits for the completion and re-reads the line. A second atomic of
class 0, to another line, must be refused at LINES, and an AXI read then
joins the waiting entry. An AXI read of a third line is joined by an atomic
of class 2 while it is in flight, which must take no entry and never be
refused. The test follows the entries of each class from the allocations
and the entry states, not from the tracker's counts, and fails when a class
holds more entries than its limit. It also fails when no write completion
meets a classed entry. On the RTL, ``make test TESTS=pipe_class_wait``
passes with 12 LINES refusals, all 12 while the write was outstanding, and
12 write completions on classed entries, none of them with an empty queue.
Note that an AXI read sent ahead of the atomic can reach the tracker first
and allocate the waiting entry for no class, which the atomic then joins,
so the test sends the read after the refusal.

M86 changes the reset value of the requester number held in the input
register of the atomic port. The number is read only while the register
holds a request, and a request is held only after the number is loaded at
its handshake, so the row is proved equivalent (section 6.11).

6.10 Equivalence Proofs of M80, M81 and M84
-------------------------------------------

The three proofs share one miter (``dv/mutants/proofs/class_count_miter.sv``)
of the entry table and its mutant copy, run like the proof of M22
(``m80.sby``, ``m81.sby`` and ``m84.sby``) on the table built with 8
entries (``ENTRIES`` 8, ``ENTRY_W`` 3 and ``ENT_CNT_W`` 4, set by the
``.params`` file of each row). Both copies start in reset. The relation is
that every register of the two copies is equal, that in the gold copy a
classed entry is no lone read and holds a queue outside FREE and IDLE, and
that no two live entries hold the same line. The miter asserts the relation
and that every output, the class counts included, is equal at every cycle.

The miter assumes the ten facts of the tracker's use of the table below.
They are not proved. ``snd_entry_class_chk`` asserts each of them in every
test that binds it, with the names given, and also asserts the second part
of the relation (``a_classed_queued``) and that no entry waits for a write
with an empty queue (``a_wait_queued``).

======================  ======================================================
Assertion               Fact
======================  ======================================================
``a_alloc_free``        A miss allocates a FREE entry
``a_amo_queued``        An atomic that allocates queues its op, and is neither
                        a read nor a full write
``a_hit_target``        An accepted hit targets the hit entry
``a_len_room``          A queue length that an accepted hit raises is below
                        its largest value
``a_fill_load_fill``    A fill loaded into a context names a FILL entry
``a_dec_fill``          A fill leaving the decoder names a FILL or RUN entry
``a_ready_load_ready``  A READY load names a READY entry
``a_reread_reread``     A re-read names a REREAD entry
``a_end_run``           A context end names a RUN entry
``a_end_queued``        A context end to a state other than FREE and IDLE has
                        ops queued
======================  ======================================================

The first attempts without ``a_end_run`` and without the unique lines
failed in the induction step: a context end and a write completion on one
WB_WAIT entry left it in REREAD with an empty queue, and two live entries
on one line let a hit's fields be read from both. Neither can happen in the
tracker, so the fact was added to the assumptions and the unique lines to
the relation, which the proof then carries itself.

Each proof passes by k-induction at depth 2. Its cover task reaches a write
completion and a decoded fill of a classed entry and a class count of 2.
On the shared machine (load average 25 to 55) ``dv/mutants/proofs/prove.py``
took 4 minutes (M80), 3 minutes (M81) and 14 minutes (M84) of wall clock for
the prove task. The proofs do not cover the 128-entry build.

As a check that the miter sees a class count fault, the same proof was run
once by hand on M82, which the test kills. It was not proved, with the
outputs and the register relation failing in the induction step. Its base
case of 2 cycles is too short to reach the fault, and no deeper base case
was run.

6.11 Equivalence Proof of M86
-----------------------------

M86 changes the reset value of ``amp_hold_src_q`` in ``snd_amo_port`` from
0 to all ones. Inside the port the held number is picked only while
``amp_hold_q`` is set, and the flag is set only together with a load of the
number from the handshake. The number also leaves the port as ``hold_src``,
which the admission unit uses only to look up the admit bit, class and
fence of the held request. The port reads these answers only while the
register is full, and the admission unit's held-cycle counts read the class
only with ``hold_valid``.

The miter (``dv/mutants/proofs/m86_miter.sv``) holds the port and its
mutant copy at the sizes of the RTL, run like the proof of M19
(``m86.sby``). Both copies start in reset, with the payload register and the
queue storage, which have no reset, equal. Each copy gets its own free
answers from the admission unit, assumed equal whenever the two held
numbers are equal. That is how the admission unit answers, because its
state follows only the port outputs that the miter compares. The miter
asserts that every output other than ``hold_src`` is equal at every cycle,
that ``hold_src`` is equal whenever ``hold_valid`` is set, and that the
registers and queues are equal, the held number and payload only while a
request is held. The proof passes by k-induction at depth 2 in about 4
minutes, and its cover task reaches a cycle in which the two held numbers
differ and a held request that leaves with a number other than 0.

7 Waivers
=========

Two rows are waived, the most allowed. Their reasons are also written in
``dv/mutants/waived.txt``.

====  ==================================================================
ID    Reason
====  ==================================================================
M48   The read pick's round-robin start resets to the last entry instead
      of entry 0. Read from the RTL, the two starts order the held reads
      alike except the last entry, which the mutant takes first, so the
      order of read commands differs only when the last entry has a read
      to send before the first read command after reset. The scheduler
      grants no credit at reset, so this is reachable. The Interface
      Specification sets no order of read commands, so both reset values
      are correct, and because the command order at the scheduler port
      differs, no equivalence proof applies.
M55   The fault sets the upper bits of the scheduler write ID, in the
      generate branch of ``snd_pipe`` for a ``SCH_ID_W`` wider than
      ``WP_W``. Every size that the make targets build (full size, the
      reduced sizes of ``make pnr`` and the sizes of the proofs) has
      ``SCH_ID_W`` equal to ``WP_W``, so the branch is never elaborated,
      and the ID wires of the testbenches are 7 bits wide. No test or
      proof of this revision can run the line, and no build with a wider
      ID is made. The row survived ``pipe_random_1``.
====  ==================================================================

8 Limits
========

The following limits are known.

* The proof of M22 covers 8-entry and 32-entry builds of the entry table,
  not the 128-entry build, under three assumptions that are asserted in
  simulation only (section 6.3).
* The seed of the first draw is not recorded, so that draw cannot be
  repeated from the repository.
* The proof of M47 covers a 4-entry build of the tracker, not the
  128-entry build, and took 18 to 43 minutes on a shared machine. It has
  passed with ``prove.py`` only, not yet in ``make mutants`` (section 6.5).
* The proof of M54 runs on the retain write cut from the line pipeline,
  not on the whole pipeline. The script checks that the cut holds every
  reader of the faulted value (section 6.8).
* The proof of M62 assumes that the tracker sees no request in the first
  cycle after reset, which is asserted in simulation only (section 6.7).
* The proofs of M80, M81 and M84 cover an 8-entry build of the entry table,
  not the 128-entry build, under ten facts of the tracker's use of the table
  that ``snd_entry_class_chk`` asserts in simulation only (section 6.10).
* The proof of M86 gives each copy of the atomic port its own answers from
  the admission unit, equal whenever the held requester numbers are equal.
  That the admission unit answers so is read from its RTL, not proved
  (section 6.11).
* The fifth draw put six rows on the cache lines that release 1.1 added to
  the scheduler interface (the served codeword queue push, M52), the
  pipeline (the retain write, M54, and the write ID, M55), the sequencer
  contexts (M51 and M53) and the registers (M50). None of the lines that
  release 1.1 added to ``snd_replay_seq.v`` is a candidate (section 2).
* The seventh draw, on the lookup and serve lines of the scheduler
  interface, holds four control rows and no data row, because no data line
  of those blocks takes an operator. The table is no longer balanced, with
  34 control and 30 data rows (section 2). The eighth draw, on the operand
  read and the context claim, adds four more control rows, for 38 control
  and 30 data. The ninth draw, on the x8 ECC mode, adds four of each, for
  42 control and 34 data. Of the 116 lines of the x8 mode only 19 are
  candidates, because most are ports, declarations and connections.
* The tenth draw, on the admission limits, adds four of each after M15
  left the table, for 45 control and 38 data. The eleventh draw, on the
  hot rule of the contexts and the admission read mux, adds two control
  rows and one data row, for 47 control and 39 data. Its lines hold only
  three candidates, because the other lines of its range were moved into
  new files or are wires and connections (section 2).
* The moved lines of the eleventh draw were left out by hand where the
  split renamed their ports, so that list, unlike the earlier ones, cannot
  be written again by a script of the repository alone (section 2).
* M90 lies in ``snd_regs_admit.v``, which is not in the list of files whose
  rows run, so ``make mutants`` reports it as not yet run until the file is
  added (section 2).
* M55 lies in a generate branch that no build elaborates, and is waived
  (section 7). A row drawn on such a branch can only be waived or read by
  hand, because the draw does not know which branches a build elaborates.
* The directed tests and ``snd_tracker_alloc_chk`` name internal signals of
  the tracker (``tk_bank_has``, ``tk_alloc_lone_ok``, ``tk_alloc_buf``,
  ``tk_ctx_free``, ``trk_entry_free``, ``u_table.ent_state_q``). A change of
  the tracker that renames them breaks the build of those tests, and a build
  error is no kill.
* The pipeline unit testbench does not check ``err_patrol``. Only
  ``pipe_patrol_source`` does, in directed cases.
* A width rename that also changes a constant's value, or names a constant
  other than a width (``2'd1`` becoming ``PF_ONE``), is not found by the
  search and reports the line as gone. Such a row must be read by hand before
  it leaves the table.
