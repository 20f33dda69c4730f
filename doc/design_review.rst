.. ============================================================================
.. design_review.rst : review findings of the architecture
.. ============================================================================

===========================
Soundings-AMO Design Review
===========================

1 Architecture Review
=====================

The architecture was reviewed before design work by reviewers who had only
the requirements and the architecture. Each finding below was shown with a
concrete failing case, and the architecture was changed as the fix column
says. Section numbers refer to the Soundings-AMO Interface Specification
(Interface) and the Soundings-AMO Design document (Design).

Every test named in the tables runs in ``make test``. Top-level tests run
against the reference model, which predicts every response and the final
DRAM content, and each of them runs a second time from a random initial
state of the engine under its name with the suffix ``_ri``. Unit tests of
the line pipeline carry the prefix ``pipe_``. The checks named ``a_*`` are
assertions of the bound checkers, which are active in the unit and
top-level tests alike, and the other checks named are procedural checks of
the same checkers. Figures are those printed by the named test. A failing
test is listed in the Soundings-AMO Known Issues document, runs in every
``make test`` and does not fail it.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - DR-1
     - A dirty idle line starts its write-back, and its codeword waits for a
       write credit while the line still counts as resident. An ADD hits the
       line and is answered, then the old codeword is written and the entry
       freed. The ADD is lost.
     - high
     - The entry enters WB_WAIT when the write-back is decided. Later
       requests queue and replay on a new read after the write completes
       (Design 3.5 and 4.3, Interface 6.3).
     - ``wb_inflight``: a second ADD 0 to 31 cycles after the first one's
       response, across the write-back decision with write credits
       withheld, and a third during the re-read. ``wr_credit_hold``,
       ``pipe_wb_race``, ``pipe_wb_race_chk``. The check of
       ``snd_pipe_chk`` that no line has two DRAM operations outstanding,
       ``a_wb_target`` and ``a_done_target``.
     - Passes
   * - DR-2
     - The sequencer releases a clean line in the same cycle as the tracker
       queues an atomic to it. The atomic is never answered and its pool
       slot leaks.
     - high
     - Only the tracker changes entry state. Release and write-back are
       requests that it grants only without a same-cycle request for the
       line (Design 3.2).
     - ``release_race``: an ADD 0 to 39 cycles after a failing CAS or a
       read of a clean line. ``pipe_release_race``. The check of
       ``snd_pipe_chk`` that every accepted read and atomic leaves exactly
       once, and ``a_end_target``.
     - Passes
   * - DR-3
     - A context ends while an FP add is in its three stages. The next line
       is loaded into the working register and the FP result is merged into
       it.
     - high
     - A context ends only after all its ops retire, and FP results carry
       their context (Design 5.2, 5.3).
     - ``fadd_last_ready``: 16 rounds of 6 to 9 lines, each ending on an FP
       add, with 20 lines waiting READY for a context. The check of
       ``snd_pipe_chk`` that an FP result lands in the context and entry
       that issued it, and ``a_load_free``.
     - Passes
   * - DR-4
     - In strict mode a line made dirty by a folded ADD, an immediate merge
       or a demand-scrub correction gets a turn for a read and is released
       without a write-back.
     - high
     - Strict mode decides on the line's dirty bit, not on the op
       (Interface 11.1).
     - ``strict_dirty``: a dirty idle line then a strict read, a strict
       partial write then a read, a corrected fill then a read, each
       checked for its write command. ``strict_corrected``,
       ``pipe_strict_dirty``.
     - Passes
   * - DR-5
     - The engine resets and the scheduler does not. Read data for an old
       command returns under an entry ID that a new line has taken, and
       fills it with another line's data. Credits are lost for good.
     - high
     - The scheduler shares the engine's reset, drops every earlier command
       and grants its credits afresh (Interface 13).
     - ``reset_mid``, ``reset_mid_s2``: four resets in random traffic with
       errors, an AXI read, an AXI write and an atomic presented in the
       first cycle after each. ``regs_reset``: an APB access in that cycle.
       ``pipe_reset_mid``, ``wp_reset_first``, ``wp_reset_alone``. The
       testbench checks every ready and valid output low in reset and in
       the first cycle after it, and the readies of Interface 13 high in the
       second. ``a_reset_quiet``, and the check of ``snd_pipe_chk`` that no
       return names an idle ID.
     - Passes
   * - DR-6
     - Two partial writes together cover a line whose fill is uncorrectable.
       If both merge before the fill the line ends clean, if the fill lands
       between them it ends poisoned. One arrival order gives two outcomes.
     - medium
     - Only a full write keeps fill poison off a line or clears it
       (Interface 9.1).
     - ``poison_cover``: both writes before the fill, and one on each side
       of it, the line read back poisoned. ``pipe_poison_timing``, which
       also merges a full write ahead of an uncorrectable fill.
     - Passes
   * - DR-7
     - Immediate merges, fills and saves share one write port of the line
       buffer. Narrow writes need 1.5 buffer writes per line, which caps a
       pipeline at a third of a line per cycle.
     - high
     - Fills go straight into contexts, write-backs encode from the context,
       and the buffer has two banks by index parity (Design 3.3, 7).
     - At R = W = 120: ``rmw_byte_writes`` 0.51, ``rmw_narrow_writes``
       0.51, ``rmw_writes_amo`` 0.50, ``meas_rmw_pwrite`` 0.51 lines per
       cycle. ``pipe_rmw_pwrite``, ``pipe_rmw_amo``. ``a_fill_merge_bank``,
       ``a_fill_save_bank``, ``a_merge_save_bank``.
     - Passes
   * - DR-8
     - Buffer hold from allocation to release adds up to 129 to 132 cycles
       at a 120-cycle read, more than the 128 that 64 buffers allow at 0.5
       lines per cycle.
     - high
     - Fills go straight into contexts, and the buffer is released at the
       encoder's capture instead of at write completion. DR-15 later moved
       the release to the line's entry into a context.
     - ``rmw_byte_writes``, ``rmw_narrow_writes`` and ``rmw_writes_amo``
       record the buffer hold: 126 cycles for every line, from acceptance
       to read data return + 4.
     - Passes
   * - DR-9
     - Every read miss holds a buffer for about 126 cycles, so a 2:1 mix of
       reads and writes runs out of buffers below the pipeline's line rate.
     - medium
     - A lone read takes no buffer. Its fill goes to its reorder slot, 80
       per pipeline (Design 4.2, Interface 12.4).
     - ``mixed_read_rmw``: two lone reads per partial write, 0.76 lines
       per cycle together, above the 0.512 that buffers held by reads would
       allow. ``meas_rmw_reads``: lone reads offered as fast as AR takes
       them beside the RMW stream, 0.50 RMW lines per cycle.
       ``pipe_rmw_mixed``: one read miss between RMW lines, 0.500 RMW lines
       per cycle. Both reached 0.5 once the write-pending table freed the
       tracker entry at the write-back decision (section 3).
     - Passes
   * - DR-10
     - A hit waits behind another line's 32-op turn, about 41 cycles, so
       the 6-cycle hit holds only when the sequencer is idle.
     - high
     - Four contexts issue round-robin at one op per cycle, so a hit waits
       at most three issue cycles behind other lines. The worst case under
       contention is stated (Interface 12.2).
     - ``meas_hit_latency``: 6 cycles in an idle engine.
       ``pipe_hit_latency``. ``hit_while_hot``: 240 hits beside 1 to 3 hot
       lines replaying, with and without FP adds, the worst 2 cycles inside
       the bound of Interface 12.2. It missed by up to 2 cycles until FP
       responses were pushed at execute.
     - Passes
   * - DR-11
     - With a 32-op turn limit, op 33 of 64 folded adds waits for another
       line's turn and misses k+8.
     - medium
     - No turn limit while contexts are free. A context yields after 64 ops
       only while a READY line waits. The bound with both pipelines
       replaying is stated (Interface 12.2).
     - ``fold_busy``: 64 adds to one word beside a hot line, then beside
       hot lines in both pipelines and writes and reads of a third line,
       4 cycles inside the bound of Interface 12.2. ``meas_fold``: 3 cycles
       inside k+8 in an idle engine. ``pipe_fold``.
     - Passes
   * - DR-12
     - Writes queued behind fills hold a 32-entry write data store for about
       126 cycles. Queued writes are capped at a quarter per cycle, and a
       full store stalls atomics and reads as well.
     - medium
     - The store has 64 entries per pipeline, and a full store holds back
       only the AXI write source (Design 3.1, 7).
     - ``store_full``: the store filled behind 600-cycle reads while 16
       hits on buffered lines answer within 60 cycles.
       ``pipe_store_full``.
     - Passes

2 Second Review
===============

A second pass over the fixed architecture found the cases below. The case
of DR-13 with the pattern on two devices was found by a test after the
first fix.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - DR-13
     - With the same poison constant K in all eight codewords (S0 = K,
       S1 = 0), one device error repeated in every codeword, of value
       K/(1 + alpha) on device 8, makes every codeword point at device 9.
       The decoder returns the poisoned line as corrected, and the poison is
       lost. With K_j per codeword but the pattern on devices 8 and 9 only,
       a poisoned line of zeros read with device 8 stuck at 0 still decodes
       as CORRECTED on device 9, because the stuck device returns exactly
       its unpoisoned symbol.
     - high
     - Each codeword has its own constant K_j = alpha^j + alpha^(j+1). The
       pattern was moved from devices 8 and 9 to three shares on devices
       0, 8 and 9 after ``poison_stuck_marked`` found that a stuck check
       device on a line of zeros stripped the two-device pattern. The
       decoder removes the device 0 share from the data of a poisoned line
       (Interface 8.5, Design 6).
     - ``poison_uniform``: 2,550 poisoned lines with every nonzero uniform
       value on every device. ``poison_stuck_marked``: 2,800 poisoned
       lines with stuck DQs on every device, then errors under a mark on
       each device. None decodes CLEAN or CORRECTED. ECC vector classes
       poison_uniform, poison_uniform_marked, poison_review,
       poison_share_lost, poison_stuck and poison_stuck_marked, run by
       ``ecc_vectors_b2b``, ``ecc_vectors_shuffled``, ``ecc_vectors_gaps``,
       ``ecc_vectors_reset``, ``ecc_random_init`` and ``model_ecc``.
     - Passes
   * - DR-14
     - A line read by a lone AXI read was never repaired by demand scrub,
       because its fill went straight to the reorder buffer and the entry
       was freed. The correctable error stays in DRAM, where a second error
       can make it uncorrectable.
     - medium
     - The read data is returned at once and the corrected line is still
       written back (Interface 9.3, Design 3.3).
     - ``demand_scrub_lone``: 24 corrected lone reads answered at the
       latency of a clean read, each line written back once with its clean
       encoding. 48 lines with demand scrub off or the error on a marked
       device are never written back.
     - Passes
   * - DR-15
     - The buffer budget left out pipeline stages. With one FP add per line
       at a 120-cycle read, a buffer is held about 130 cycles, and 64 / 130
       = 0.49 lines per cycle misses the 0.5 target.
     - high
     - A line's buffer is released when the line enters a context, so the
       hold is about 125 cycles (Design 3.3 and 5.3, Interface 12.4).
     - ``rmw_fadd``: one FP64 add per line at R = W = 120, 0.50 lines per
       cycle, buffer hold 126 cycles. It measured 0.40 while the tracker
       entry was held until the write completed. The write-pending table
       frees it at the write-back decision (section 3).
     - Passes

3 Review of the Write-Pending Table
===================================

The write-pending table changes the architecture, so it was reviewed in the
same way before it landed. The reviewer had the Interface Specification,
the Design document and the Pipeline Design document only, worked the cases
below through them, and reported four faults. The cases were a
write-pending line hit by every request kind, the table full, a reset with
writes pending, a write completion racing a new miss of its line, and a scrub
of a write-pending line. Each fix is in the documents named.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - DR-16
     - Write IDs became write-pending slots, but the scheduler rules still
       said that an ID is used by at most one outstanding operation, read
       or write. At R = W = 120 with lone reads between RMW lines, about
       100 reads and 62 writes are outstanding on 128 IDs, so a scheduler
       built to the old rule loses a read return.
     - high
     - Reads and writes have separate ID spaces of 128 each, unique within
       their kind (Interface 2.4 and 7.3, Design 2.10 and 2.12).
     - ``wp_id_overlap``: R = W = 120, 100 read and 100 write credits and
       lone reads between RMW lines, 2,000 commands on subchannel 0 whose
       ID was outstanding in the other kind, every response correct.
       ``a_rd_id_unique`` and ``a_wr_id_unique`` of ``snd_sched_line_chk``.
     - Passes
   * - DR-17
     - In strict mode a context that ends dirty with ops still queued had
       no transition in the entry state table, so its entry could be freed
       and the queued op left without a response.
     - medium
     - The table has rows for a strict end with ops queued, dirty or clean
       (Pipeline Design 4.2 and 4.3). The RTL already kept the entry.
     - ``wp_strict_queued``: 32 lines in strict mode, each with two ops
       sent in consecutive cycles (ADD then ADD, failed CAS then ADD, SWAP).
       ``pipe_strict``, ``pipe_strict_dirty``.
     - Passes
   * - DR-18
     - With 127 of 128 slots taken, an idle line's write-back waited for a
       slot past the drain bound of Interface 11.2.
     - medium
     - An idle line's write-back may take the last free slot when no
       context asks for one. Interface 11.2 states that a write-back needs a
       free slot.
     - ``wp_drain_full``: the reviewer's case, with the write command of
       the last line 330 cycles after its full write against a bound of
       357.
     - Passes
   * - DR-19
     - With the table full, a line that has filled cannot enter a context
       until the oldest write completes, which the worst-case latency of
       Interface 12.2 did not count.
     - medium
     - Interface 12.2 adds the wait for a slot and the re-read's wait for a
       buffer, and lists the slots among the resources. The wait is bounded
       by the oldest write completion, not by a figure.
     - ``wp_full_latency``: the reviewer's case with 1,000-cycle write
       completions. The worst atomic latency was 756 cycles, for 8 lines
       that waited for a slot. The others met R + 13.
     - Passes

4 Protocol Model Findings
=========================

The message and cycle models of the ordering protocol (``make model``) found
the rules below. Taking a rule out of a model gives the failing case, and the
Protocol Models document, section 6, gives each trace. Each rule is stated in
the documents named and has a directed top-level test.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - R1
     - A partial write to a line whose lone read waits for its fill merges
       into the buffer at once, and the read returns the new bytes.
     - high
     - A lone read counts as an op ahead of later requests of its line
       (Interface 6.3, Pipeline Design 4.2).
     - ``proto_r1``
     - Passes
   * - R2
     - A full write merged before a POISON fill leaves the line poisoned
       although it replaced every byte.
     - medium
     - Only a full write exempts a line from fill poison or clears it
       (Interface 9.1).
     - ``proto_r2``
     - Passes
   * - R3
     - A partial write accepted in the cycle the fill reads the buffer, or
       later while the line is in FILL, is merged after that read and lost.
     - high
     - Writes stop merging at once when the context is reserved at the
       decoder input (Interface 6.4, Pipeline Design 3.2).
     - ``proto_r3``
     - Passes
   * - R4
     - A lone read's fill frees its entry in the cycle a second request of
       the line is accepted, and that request is never answered.
     - high
     - The accept stalls beside a return on its entry (Pipeline Design 4.1).
     - ``proto_r4``
     - Passes
   * - R5
     - A buffer taken by a request accepted as a corrected lone read leaves
       the decoder stays with the entry and is never given back.
     - medium
     - The corrected line goes through a context (Pipeline Design 5.5).
     - ``proto_r5``
     - Passes
   * - R6
     - A read accepted in the cycle its line's write completes waits in
       WB_WAIT on the slot just freed and is never answered.
     - high
     - The accept stalls in the completion cycle (Pipeline Design 4.1,
       Interface 7.3).
     - ``proto_r6``
     - Passes

5 Code Review of Release 1.0
============================

A code review of release 1.0 found the cases below. None changes the
behaviour at the ports.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - CR-1
     - The whole engine at full size misses 320 MHz by 26 ps by the estimate
       of synthesis, on the path from the read picker through the 128-way
       read of the picked line into the read command register.
     - medium
     - The next read command is picked a cycle ahead, so that its line and
       entry ID leave the entry table from registers (Pipeline Design).
     - ``make synth``: 7 ps to spare with the read pick registered and the FP
       adder's stage-2 add split, 9 ps with the retained line cache. The
       checks ``a_rd_wanted``, ``a_rd_offered``, ``a_rd_kept`` and
       ``a_rd_once`` of ``snd_entry_table_chk``, and the proofs
       ``f_et_read_wanted`` and ``f_et_read_offered``. The logs of the
       latency and rate tests are unchanged, so no cycle was added to a
       DRAM read (``rmw_fadd``, ``meas_rmw_reads``, ``pipe_rmw_mixed``,
       ``meas_rmw_pwrite``).
     - Passes
   * - CR-2
     - The hazard tracker, entry table and context load name their signals
       by letter and digit, so a reader must decode each before reading the
       accept decision.
     - low
     - Signals and the ports between these modules named in whole words
       with stage suffixes. The ``busy`` output of the write-pending table
       stays, because its proofs read it.
     - ``make equiv-release`` proved the renamed tracker and write-pending
       table equal to release 1.0 at the reduced sizes of ``make pnr``, and
       the write-pending table at full size. For the full-size tracker,
       where equivalence checking gave no answer, both RTL versions were read
       once by hand in Yosys and written as AIGER files, which were identical
       byte for byte and which ABC's ``dsec`` proved equivalent. Every test,
       proof and mutant row passes unchanged.
     - Passes
   * - CR-3
     - The scheduler interface holds the scheduler ID in registers of
       ``ENTRY_W`` bits, which is right only while ``SCH_ID_W``, ``ENTRY_W``
       and ``WP_W`` are equal.
     - low
     - Every ID field is sized from ``SCH_ID_W``, and elaboration stops when
       the entry or write-pending index does not fit in it.
     - Elaboration stops with ``SCH_ID_W`` of 4. The random top-level tests
       on reduced builds with ``SCH_ID_W`` of 7 and 6 and 5-bit indices, and
       at full size with ``SCH_ID_W`` of 8 (Known Issues).
     - Passes
   * - CR-4
     - The cycle loop counts cycles with a blocking increment at the rising
       edge and updates the monitors there, and the tests waited on the
       same edge, so each simulator chose whether a test ran before or
       after the loop. A test could see the count and the monitors of the
       previous edge, and its requests could reach the ports a cycle early
       or late. ``meas_decoder`` printed 1,649 cycles in the simulator and
       1,648 in the coverage build. In ``fold_busy`` the simulator presented
       the first read of the forked traffic one cycle late, so that the
       write after it was accepted first, and measured 100 cycles over k+8
       where the coverage build measured 98.
     - medium
     - The loop raises ``cycle_done`` after its work at each edge. Tests
       wait on it instead of the edge, read the APB, interrupt and error
       event ports through copies that the loop takes, and drive with
       nonblocking assignments (Test Plan 2.5). Both builds now give 98
       cycles in ``fold_busy``. ``meas_modes`` gives 14,025 cycles in
       strict mode instead of 14,026. Its traffic is the same up to the
       write-backs after the folding phase, which start one cycle sooner,
       after the MODE write that the test now presents one cycle sooner.
     - ``cycle_stamps``: fixed lines, IDs, tags and latencies, with register
       accesses, atomics, AXI traffic and a port read by the test. ``make
       coverage`` runs it in both builds and fails unless the 22 stamp lines
       are equal.
     - Passes
   * - CR-5
     - ``rand_mixed_wl`` is meant to fill the write-pending table under
       random traffic with 300 to 400-cycle write completions, but reached
       it only on some seeds. At most 122 and 115 writes were outstanding
       on the two subchannels on seed 7174, 121 and 123 on seed 102, and
       122 and 122 on seed 112, so the test failed there with no data,
       order or protocol error. Of seeds 101 to 120, 10 filled both tables.
     - low
     - The scheduler model holds write completions until 128 writes are
       outstanding on the subchannel, which the scheduler protocol allows
       because it bounds no completion latency (Interface 7.2), and
       releases them once every request is issued. The test now requires
       128 on both subchannels. The engine is unchanged.
     - ``rand_mixed_wl`` and ``rand_mixed_wl_ri`` on the list seed, and
       ``rand_mixed_wl`` on seeds 101 to 120 and 7174
       (``make test TESTS=rand_mixed_wl SEEDS='101-120 7174'``). Each
       subchannel reached 128 between cycles 440 and 705.
     - Passes

6 Review of the Retained Line Cache
===================================

The plan of the retained line cache (Interface 14, Design) was reviewed by a
reviewer who had only the requirements and the plan. The cases below were
shown with a concrete failing case, and the plan was changed as the fix
column says.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - RC-1
     - Two atomics share one fill with a transient two-device error. The
       line is poisoned but clean and hot, so a retain write keeps the
       poison pattern. Later reads return POISON with no error, and a
       partial write merges into the line and writes the poison pattern
       over good DRAM data.
     - high
     - A poisoned clean line is never retained (Interface 14.3).
     - ``retain_rc1``: a transient uncorrectable error on a hot line's fill,
       then reads, atomics and a partial write to the line with the cache
       on.
     - Passes
   * - RC-2
     - Sixteen hot lines that fit the cache are hit again after their
       write-backs. Each new residency still waits for the last write
       completion, so the rate is about 16 / 130 lines per cycle, not 0.5.
     - medium
     - The budget is no DRAM read after the first, at a rate bounded by
       N / (W + 12) lines per cycle for N lines and a W-cycle write
       completion (Design).
     - ``retain_rc2``: no DRAM read of 32 hot lines after the first pass,
       0.210 lines per cycle on each pipeline against N / (W + 12) = 0.222
       at W = 60. ``meas_retain_rate``: no DRAM read after the first round,
       0.117 lines per cycle per pipeline against 0.121 for 16 lines at
       W = 120, 17 cycles over W per turnover where the budget allows 12
       (Known Issues).
     - Passes
   * - RC-3
     - A lookup stage behind the read command register makes the buffer
       hold 126 + n cycles, so 0.5 lines per cycle holds only up to two ops
       per line.
     - medium
     - The tags are compared in the cycle that loads the read command
       register, so a miss adds no cycle (Interface 14.2).
     - ``retain_rc3``, ``retain_rc3_reads`` and ``retain_rc3_pwrite`` run
       ``rmw_fadd``, ``meas_rmw_reads`` and ``meas_rmw_pwrite`` with the cache
       enabled and MIN_OPS 1, so every line is hot and nothing hits, and
       ``pipe_rmw_mixed_retain`` runs ``pipe_rmw_mixed`` so. Each keeps
       0.5 lines per cycle on the same cycles as with the cache off.
     - Passes
   * - RC-4
     - A hot line's codeword is in the encoder when the enable is cleared.
       It leaves the encoder and takes an entry. Later writes of the line
       pass the disabled cache, and after the cache is enabled again a read
       is served the stale codeword.
     - high
     - The enable is tested in the cycle of every write into the cache, and
       no entry is valid while it is clear (Interface 14.3 and 14.5).
     - ``retain_rc4``: the enable cleared at each cycle offset around hot
       write-backs, then set again and the lines read.
       ``retain_enable_toggle``.
     - Passes
   * - RC-5
     - In strict mode a clean hot line with a second op queued is retained
       and its entry freed at once. The queued op is never answered and its
       pool slot leaks.
     - medium
     - A retain write is made only when the queue is empty. A clean line
       with ops queued is released and read again (Interface 14.3).
     - ``retain_rc5``: strict mode with failing CAS ops queued on a hot
       line, cache on.
     - Passes

7 Code Review of Release 1.1
============================

A code review of release 1.1 found the cases below. The first changes the
behaviour at the ports, and the Interface Specification, section 14.4, was
changed with it.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - CR-6
     - The DRAM copy of a retained line loses two devices. A patrol read
       finds it uncorrectable, logs the error and leaves the cache entry,
       so reads of the line return good data while it is retained and
       poisoned data once it is replaced. The outcome of a read depends on
       the replacement order, and the reference model could not predict
       it.
     - medium
     - A patrol read whose fill is UE while the cache holds its line, as
       checked one cycle before the fill leaves the decoder, takes the
       retained line, is made dirty and is written back like any
       write-back. The error is logged with the patrol source as before,
       and ``ret_repair_valid`` shows the repair (Interface 14.4, 14.6).
     - ``retain_patrol`` with the repaired data from the reference model;
       ``retain_repair``: the line repaired, replaced in the cache and read
       clean from DRAM; ``rand_retain_repair``: random traffic with the
       cache and patrol scrub on and persistent two-device faults on
       retained lines; ``pipe_patrol_repair``; the protocol runs
       ``msg_repair`` and ``cycle_repair``, and the counterexample runs of
       the old rule in both models, which end on a read that returns the
       found DRAM fault (Protocol Models).
     - Passes
   * - CR-7
     - The mutant draw of M34 to M41 was limited by file, and only three
       rows fell on logic that the retained line cache added. The lookup,
       serve and served-codeword queue of the scheduler interface, the
       retain write in the pipeline, the sequencer contexts and the cache
       registers had no row.
     - low
     - The draw script takes a list of lines. The fourth draw (M42 to M49)
       took the lines that release 1.1 added, and the fifth (M50 to M55)
       those lines in the units named above (Mutant Table, section 8).
     - ``make mutants`` on M42 to M55: 10 killed, 2 waived (M48 and M55)
       and 2 open (M47 and M54, whose proofs have not finished).
       The lookup and serve lines of the scheduler interface still have no
       row (Known Issues).
     - Partly open
   * - CR-8
     - The README row of the RMW rates with the cache on for
       ``retain_rc3``, ``retain_rc3_reads`` and ``retain_rc3_pwrite`` gave
       no figure.
     - low
     - The row gives the rates that the tests print.
     - ``make test TESTS='retain_rc3 retain_rc3_reads retain_rc3_pwrite'``:
       0.50, 0.50 and 0.51 lines per cycle.
     - Passes

8 Review of the Vector Reduce Atomics
=====================================

The plan of the vector reduce atomics (Interface 15, Design) was reviewed by
a reviewer who had only the requirements and the plan. The cases below were
shown with a concrete failing case, and the plan was changed as the fix
column says.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - VR-1
     - Vector ops to distinct lines at one request per cycle across both
       pipelines, with a 120-cycle read. Each op holds a store entry for
       about 129 cycles, so a limit of 48 entries is reached by cycle 96
       and the pipeline carries 48 / 129 = 0.37 lines per cycle. Even 64
       entries give 0.496.
     - high
     - The write data store has 128 entries per pipeline, of which vector
       ops may hold 96 (Interface 15.5).
     - ``meas_vec_rmw``: 0.50 lines per cycle at the ports, at most 67
       vector ops of pipeline 0 accepted and not answered. ``pipe_vec_rmw``:
       0.504 lines per cycle, 66 entries held at the peak. ``c_vec_held_96``
       is hit by ``vec_stall_limit``.
     - Passes
   * - VR-2
     - 64 vector ops to one filling line, then scalar atomics to buffered
       lines in both pipelines. At the store limit the vector op at the
       head of the atomic intake waits, the intake fills, and the port
       stops atomics for both pipelines for about 110 cycles, in strict
       mode for thousands.
     - high
     - With 128 entries and a limit of 96 the budgeted cases never reach
       the limit. The specification states the stall at the limit and its
       bound (Interface 15.5).
     - ``vec_stall`` and ``vec_stall_strict``: scalar latencies within the
       bound, 9 and 10 cycles inside. ``vec_stall_limit`` and
       ``vec_stall_limit_strict``: four vector ops over the limit, scalars
       6 and 10 cycles inside, the first op over the limit accepted 127
       cycles after the oldest against R + 18 = 138. ``vec_rand_shared``
       and ``vec_rand_shared_strict``: per-line order against the reference
       model. ``cycle_vector`` and ``cycle_vector_progress`` of the protocol
       models.
     - Passes
   * - VR-3
     - The plan said that a lane added to -0.0 is unchanged. A lane holding
       a NaN, or an integer such as 0xFFFFFFFF whose bits form one, comes
       back as the canonical NaN.
     - medium
     - Every lane follows the NaN rule of FADD, and the specification says
       so (Interface 15.2).
     - ``vec_fp_add_gaps``, ``vec_fp_add_back_to_back`` and
       ``vec_fp_add_gaps_s3`` with the negative-zero vectors of both
       formats; ``vec_nan_zero`` at the top level, bit for bit against the
       reference model.
     - Passes
   * - VR-4
     - A missed vector op holds its buffer for 1 + 120 + 3 + 1 + 1 + 3 + 1 =
       130 cycles, because its operand comes from the store, which a scalar
       FADD does not read. 64 buffers then carry at most 0.49 lines per
       cycle.
     - high
     - The head op's pool slot is read in the cycle after its context is
       reserved, and its store entry in the cycle the op lands from the
       pool, both while the fill is in the decoder. The op issues in the
       cycle its line reaches the context (Line Pipeline document, section
       3.6).
     - ``pipe_vec_rmw``: 0.504 lines per cycle, buffer hold 126 cycles for
       a line whose fill finds a context. ``pipe_vec_hold``: 130 to 137
       cycles from allocation to encoder capture, 4 of them from the
       context to the encoder as planned, and 2 over the plan before the
       context, as for an integer op (129). ``meas_vec_rmw``: read command
       to write command 129 to 136 cycles, one less than one FADD per line
       (``meas_vec_rmw_fadd``). Both hold tests are known issues of
       ``make test``.
     - Rate met. Hold missed by 2 cycles after two designs, listed in the
       Known Issues

9 Review of the x8 ECC Mode
===========================

The plan of the ECC mode for x8 RDIMMs (Interface 16, Design) was reviewed
by a reviewer who had only the requirements, the plan and the released
Interface Specification. The cases below were shown with a concrete failing
case, and the plan was changed as the fix column says. The fault sweep named
below is ``make ecc-sweep``, which CI runs.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - X8-1
     - The first plan marked a whole x8 device with two erasures. x8 device
       1 fails, a partial write poisons line L, and software marks device
       1. The failed device has changed the poison signature, the two
       erasures make every codeword valid, and L is returned CORRECTED with
       wrong data, then written back clean.
     - high
     - Marks keep the single-nibble erasure of x4 mode in both modes. A
       whole x8 device is never marked, and its failure is detected and
       poisoned (Interface 16.3).
     - ``x8_poison_fault``: 240 reads through a failed x8 device, without
       a mark and under a mark on each nibble, in both UE modes, 238 UE and
       2 POISON, none CLEAN or CORRECTED. ``make ecc-sweep``: 73,110,400
       decodes of poisoned lines under every fault class, without a mark
       and under each mark, every one POISON or UE. The poison table's
       search checks every stuck DQ subset of each x8 device.
     - Passes
   * - X8-2
     - With a mark on x4 device 2, software sets ECC_X8. The first plan
       read DEVICE 2 as x8 device 2, moved the erasure to x4 devices 4 and
       5, and miscorrected every codeword of the real fault as CORRECTED on
       the marked device.
     - high
     - A mark names a nibble in both modes, so a mode change does not move
       it (Interface 16.3).
     - ``x8_mode_marked``: 83 mode changes in mid-traffic with a mark valid
       and errors on the marked nibble, 132 of 432 directed fills in the
       decoder at a change, every outcome as the reference model predicts
       for the mode the fill entered with.
     - Passes
   * - X8-3
     - Under the first plan's x8 mark, a one-bit transient on another
       device decoded as CORRECTED on the marked device with three wrong
       nibbles, and a hot clean line kept that codeword in the retained
       line cache.
     - high
     - Removed with X8-1. Under a nibble mark any other error is UE, and a
       UE line is never retained (Interface 14.3, 16.3).
     - ``x8_retain_marked``: cache on, transient errors on other devices
       under a nibble mark, 32 lines served from the cache after a hot
       residency, 16 poisoned residencies not retained, no wrong data
       returned. ``rand_x8_retain`` and ``rand_x8_marked`` in random
       traffic.
     - Passes
   * - X8-4
     - x8 device 1 flips DQs of both nibbles in one beat (u = 01 at
       position 7, v = 03 at position 6). Codeword j points at position 5,
       and the line is CORRECTED on a healthy device and written back by
       demand scrub. 5 to 10 percent of such errors miscorrect.
     - medium
     - In x8 mode a line with one codeword that is not clean is corrected
       only when its error value lies on one DQ. The remaining cases are
       stated with their fractions (Interface 16.2, 16.6).
     - ``make ecc-sweep``: every single-beat two-nibble error of each x8
       device, 2.67, 4.89, 5.33, 4.89 and 2.67% miscorrected for x8
       devices 0 to 4, each in a stated case. The example of the failing
       case gives S0 = 02, a single-DQ value, and is still miscorrected
       (case 1 of Interface 16.6). ``ecc_vectors_b2b`` checks the decoder
       on samples of every case. ``x8_two_nibble``: 92 of 2,250 such
       errors CORRECTED on another device at the top level, as stated.
     - Fix applied. The rate is about halved, not removed, as the
       specification states
   * - X8-5
     - ECC_X8 is written while a fill decoded under x4 mode is in the
       decoder. Its event on x4 device 3 lands after the change and is
       counted and logged as device 3, which software reads as x8 device
       3.
     - low
     - Each event and record carries its decode mode (LOG_DATA1.X8), and
       CE_COUNT and the threshold count only events decoded under the mode
       in force (Interface 9.7, 16.4).
     - ``x8_mode_offsets``: mode writes at offsets -6 to +6 cycles around
       corrected, UE and poisoned fills in both directions, 18 corrected
       events counted and 8 logged but not counted. ``error_log_random``:
       196 mode-write cases around events. Proof ``f_log_mode_no_cause``
       and ``f_log_record_mode`` of the error log.
     - Passes

10 Code Review of Release 1.2
=============================

A code review of release 1.2 found the cases below. None changes the
behaviour at the ports. The wait of a vector op at the store limit is now
stated in more detail in the Interface Specification, section 15.5, as the
protocol models found it.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - CR-9
     - The final report of ``make pnr`` on release 1.2 lists 2 pins above
       the slew limit of the libraries, and ``make pnr`` judges neither
       slew nor capacitance, so a layout with such pins passes.
     - medium
     - The repair of slew and load runs with 20% margins, and again after
       the timing repair of global routing. ``make pnr`` fails on any pin
       above the slew or capacitance limit at WC or BC, and on a missing
       or unread section of those reports (Synthesis and Timing, sections
       6.2 and 6.3).
     - ``make pnr`` on this revision: no pin above either limit at either
       corner, worst slew slack 8.67 ps at WC. The hook resized the drivers
       of 2 pins that the hold repair had left above the reduced limit.
       The report reader failed on 11 planted faults in copies of the
       reports of a unit's layout.
     - Passes
   * - CR-10
     - No random test reaches VEC_STORE_MAX. A seed sweep peaked at 72 of
       96 entries, so the limit is met only in the fixed order of the
       directed tests.
     - medium
     - A random test sends storms of vector ops to accumulator lines among
       scalar atomics and AXI partial and full writes on shared lines, in
       folding and strict mode, and fails if the limit never holds.
     - ``vec_limit``: the limit held 3,645 and 3,646 cycles in pipelines 0
       and 1, reached 31 and 43 times. ``vec_limit_strict``: 39,457 and
       24,412 cycles, 26 and 15 times. Both passed on seeds 101 to 105
       too, against the reference model.
     - Passes
   * - CR-11
     - The protocol models report a deadlock when a vector op at the limit
       stays presented to the tracker. The RTL takes the atomic source out
       of arbitration instead, and that rule was tested but not
       model-checked.
     - medium
     - Both models hold the rule of the RTL (VL-1): the op is presented
       once, refused, and the atomic source waits until an entry is
       returned. The old rule is kept behind a setting as the
       counterexample.
     - ``make model``: all fifteen runs pass, 2,388 s in all, and
       ``msg_vector-no-RULE_VEC_LEFT_OUT`` and
       ``cycle_vector_progress-no-RULE_VEC_LEFT_OUT`` end on the deadlock
       and the progress bound. ``vl1_store_full``, ``vl1_vec_limit`` and
       their strict rows build the counterexample at the top level, with
       the store full and at the limit, and pass against the reference
       model.
     - Passes

11 Code Review of Release 1.3
=============================

A code review of release 1.3 found the case below. It changes no behaviour
at the ports. The write-back row of the Interface Specification, section
12.2, was restated to the timing of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - CR-12
     - A line whose write-back was decided with an op queued is re-read 4
       cycles after its write completion, where the write-back row of
       Interface 12.2 allows 1 + G_r, so the re-read data comes 3 cycles
       after the row's bound on d. The ``vl1_*`` tests printed the gap and
       passed. The same row puts the write command within 2 + G_w of the
       decision, and it leaves 5 cycles after it for an IDLE line and 3
       for a context end.
     - low
     - The RTL is kept. Between the completion and the command lie the
       entry's move to REREAD, the registered REREAD pick, the buffer
       allocation into the tracker's read pick register and the read
       command register. Interface 12.2 lists these stages and those of
       the write command, bounds d by the completion + 4 + G_r + R, and
       gives a + R + W + c + 17 for the row in R and W. A cycle could be
       saved by loading the REREAD pick register from the completion's own
       match in the entry table. That change was not made and its timing
       is not known.
     - ``reread_wb`` and ``reread_wb_strict``: one ADD queued behind the
       write-back of its line, re-read command 4 cycles after the
       completion, ADD answered 3 cycles inside the bound from the
       completion and 11 inside the bound from its acceptance. The eight
       ``vl1_*`` rows check the same bounds of the re-read and pass. Both
       ``reread_wb`` rows and two ``vl1`` rows failed on the old row's
       bound and on a copy of the RTL with a deliberate one-cycle delay of
       the completion.
     - Passes

12 Review of the Admission Limits
=================================

The plan of the requester admission limits was reviewed by one reviewer who
had only the requirements and the whole plan. Each finding below was shown
with a concrete failing case, and the plan was changed as the fix column
says. Section numbers refer to the Interface Specification.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - AL-1
     - Class 3 has a limit of 0. In cycle t software moves requester 5 into
       class 3. Its admit bit was registered in t-1 and is high, so the
       upstream presents a request, which the port then checks against
       class 3 and holds in its input register forever, stopping every
       atomic. An upstream that ignores the vector and presents a fenced
       requester hangs the channel the same way.
     - high
     - The admit bit is captured at the handshake, and a request taken with
       it high is admitted with no further check. A request of a fenced
       requester or class is answered DECERR and not counted. A class write
       takes effect for a requester only when it has nothing outstanding
       (sections 17.2 and 17.4).
     - ``admit_al1``: class and limit writes every second cycle around
       presentations with requests outstanding, requester 5 moved into a
       fenced class, an upstream that ignores the vector. ``admit_fenced``,
       ``admit_class_writes``, ``admit_limit_writes`` and the random
       ``admit_rand*`` rows with limit and class writes. Unit tests
       ``admit_class_defer`` and ``admit_fence``. Protocol model run
       ``cycle_admit``, whose old rule (a class write at once) reorders a
       requester.
     - Passes. ``admit_al1``: 75 admitted at once, 10 after a wait, 68
       fenced at the handshake and 4 while held, 156 class writes deferred
   * - AL-2
     - Three requesters of one class send 96 ADDs to distinct missing lines
       of pipeline 0. The 64 buffers fill, the head of the one atomic intake
       waits for a buffer, the intake and the input register fill, and a
       victim of another class waits over 200 cycles against a budget of
       16. Queued AXI writes filling the store hold a vector op the same
       way below the vector limit.
     - high
     - One atomic intake per class per pipeline, taken round-robin, a
       refused class left out, the intake room in the admit bit, and the
       LINES limit on the tracker entries of a class (sections 17.5 and
       17.6).
     - ``admit_al2`` and ``admit_lines`` (functional), ``admit_victims_misses``
       (the figure), ``admit_victims_vector``, the pipe tests
       ``pipe_class_lines``, ``pipe_lines_release`` and ``pipe_class_vec``,
       and the protocol model runs ``msg_admit``, ``msg_admit_lines`` and
       ``cycle_admit_lines``, whose old rule (one shared intake) fails the
       isolation check.
     - Partly passes. The victims of vector ops at the store limit answer
       within 9 cycles and ``admit_al2`` within 6. At the LINES limit of 32
       the figure is missed after two attempts: 3 victims of 384 above 16
       cycles, the worst 130 after one victim line was written back early
       at a context end whose save lost its bank to a fill, and the
       aggressor's fills wait READY ahead of the victims' lines
       (``admit_victims_misses``, ``pipe_class_lines`` and the rows of
       ``dv/lists/ready.list``, known issues)
   * - AL-3
     - An aggressor at its limit keeps 8 FADDs queued on each of four lines
       of pipeline 0, which hold all four contexts. A victim's READY line
       waits until a context has issued 64 ops, about 256 cycles.
     - high
     - The yield count becomes ADMIT_CTRL.YIELD_OPS, reset 64, smallest
       legal value 1, and the bounds are restated with it (section 17.7).
     - ``admit_al3`` and ``admit_victims_yield``, the pipe tests
       ``pipe_yield_*``, ``pipe_hot_yield1`` and ``pipe_fold_yield1``.
     - Passes. ``admit_victims_yield``: victims within 30 cycles of
       presentation at YIELD_OPS 1, against 64 and the section 17.7 bound,
       and 493 cycles at 64. The bound holds since the READY candidate is
       held until it is loaded (``yield_burst_8``, ``yield_burst_16``)
   * - AL-4
     - The plan's check that a count is never above its limit while enabled
       fails whenever software lowers a limit below a count, enables the
       limits with counts above them, or moves a requester to a lower limit,
       all of which the plan allows.
     - medium
     - The check is the admission rule: an admission raises only counts
       below the limits in force at its handshake, and a count above its
       limit never rises (sections 17.9 and 17.12).
     - Assertions of ``snd_admit_chk`` and the testbench's count check in
       every top-level test, ``admit_al4``, ``admit_limit_writes``,
       ``admit_enable_toggle``, the unit test ``admit_lower`` and the
       bounded proof of ``snd_admit``.
     - Passes. ``admit_al4``: 740 held cycles, no admission above a limit
   * - AL-5
     - The admit vector is held low in reset and is still low in the first
       cycle after it, while the limits are off and the port accepts, so it
       disagrees with the rule and an upstream that follows it cannot make
       the first-cycle access.
     - low
     - The vector's flops reset to all ones (sections 17.3 and 17.10).
     - ``admit_al5`` and ``admit_reset_waiting``, the unit test
       ``admit_random_reset``.
     - Passes. ``admit_al5``: presented in cycle 0, taken in cycle 1

The findings below came from the tests and traces of the feature after it
was built. Each has a test, and the first two were fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - AF-1
     - Four hot lines of pipeline 0 at YIELD_OPS 1 and victims on buffered
       lines. The READY pick moves on in every cycle, also when no context
       is free, so a victim's waiting line is the candidate in six cycles
       without a free context and is passed each time. It is loaded 47
       cycles after it went READY, and at 11 of the seeds 1 to 15 victims
       were answered up to 28 cycles past the bound of section 17.7.
     - high
     - The READY candidate is held until its load or a hit load takes it,
       and the pick's pointer moves only when a new candidate is taken
       (sections 12.2 and 17.7).
     - ``yield_burst_8``, ``yield_burst_16``, ``admit_victims_yield`` at
       its seed and seeds 1 to 6, the proofs ``f_et_ready_turn``,
       ``f_et_ready_hold`` and ``f_et_ready_candidate`` and their
       assertions in every test.
     - Passes
   * - AF-2
     - The LINES limits of all classes sum to 56. Atomics then leave 8
       line buffers free, below the 10 at which section 11.2 writes idle
       lines back early, so victim lines are written back early although
       section 17.6 promised none up to 56.
     - medium
     - Sections 17.6 and 17.8 promise no early write-back up to a sum of
       54, from the mark of section 11.2.
     - ``ready_two_aggr_56``, kept as a known issue to show the mark.
     - Specification fixed
   * - AF-3
     - A class at LINES 1 in strict mode whose one entry's line takes an
       AXI partial write every 60 cycles. The entry is never freed while
       the writes go on, so the class's next miss waits 11,337 cycles. With
       its entries on idle dirty lines the class waits out WB_DELAY.
     - medium
     - None yet. Writing back the idle lines of a class that waits at
       LINES, and counting an entry against its class only while it holds
       an op of the class, are proposed (Known Issues document).
     - ``pipe_lines_busy``, ``pipe_lines_idle`` (known issues),
       ``admit_rand_retain_strict`` in the coverage build.
     - Open

13 Review of the Admission Revision
===================================

The findings below came from a review of the revision with the admission
limits, by cases worked at the ports. The first changed the RTL and the
second the constraints.

.. list-table::
   :header-rows: 1
   :widths: 6 26 7 24 25 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - RV-1
     - Write credits withheld while 84 ADDs to distinct lines of pipeline 0
       hold its four contexts and 64 buffers with dirty lines. A lone read
       of a line with one bad symbol on device 8 is answered with the
       corrected data, finds neither a context nor a buffer and goes to
       REREAD, dropping the corrected line. A second device of the line
       fails before credits return, the re-read decodes UE and the line is
       poisoned. With a persistent single error the correction is counted
       and logged twice.
     - high
     - The corrected line stays in the read's reorder buffer slot, which
       stays busy after the R beat, and enters a buffer from there when
       the re-read gets one, with no read command and no second event
       (Interface Specification, section 9.3).
     - ``held_lone_ce``, ``held_lone_ce_persist``, ``held_lone_queue``,
       ``held_lone_many``, ``held_rand_withheld``, ``held_rand_writes``,
       ``pipe_held``, ``pipe_held_random``, ``axi_keep_contend``,
       ``axi_keep_slow``, the proofs ``f_kept_not_reused``,
       ``f_et_held_state``, ``f_et_held_read``, ``f_sif_held_no_cmd`` and
       ``f_sif_held_no_lookup``.
     - Passes. The four directed top-level tests failed on the revision
       before the fix.
   * - RV-2
     - The minimum output delay was written as +20 ps for a 20 ps hold time
       on the far side, which requires an output to hold for 0 ps instead
       of 20 ps after the edge, and the minimum input delay of 50 ps is
       above the fastest clock to output of an RVT register (32.2 ps).
       Hold at every port was signed off up to 40 ps loose.
     - medium
     - Minimum input delay 32.2 ps, minimum output delay -20 ps, and the
       layout report holds the worst input and output hold slack of each
       corner, which ``make pnr`` requires (Synthesis and Timing document,
       section 2).
     - ``make pnr`` on this revision, whose report holds the port hold
       slacks of both corners
     - Passes. Port hold slack 46.8 ps and 64.5 ps at WC, 22.8 ps and
       14.4 ps at BC (inputs, outputs)
