.. ============================================================================
.. formal.rst : formal proofs of the common blocks and counters
.. ============================================================================

===========================
Soundings-AMO Formal Proofs
===========================

1 Scope
=======

Five blocks hold state that random simulation reaches only rarely at its
limits: the credit counters of the scheduler interface, the flop FIFO, the
round-robin arbiter, the free lists of the pipeline and the counters of the
error log. Each is proved with SymbiYosys, at a small parameter size where
the block has parameters and at full size where it has none.

Every property is written twice. The formal wrapper in ``dv/formal`` states
it as a clocked ``assert property`` of one expression, which is the form that
the Yosys front end accepts. The bound checker in ``dv/checkers`` states the
same property as a concurrent assertion, so that it also runs in every
simulation that binds the checker (``make test``) and in the coverage run
(``make coverage``).

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` and
prints one line per property with its engine, depth and result. A task that
ends in FAIL, UNKNOWN, ERROR or a time-out (900 s) fails the target, so an
undecided proof is never counted as a pass.

2 Setup
=======

Each wrapper instantiates the block, holds reset in the first cycle and lets
``rst_n`` change freely afterwards, so resets in mid-operation are part of
every proof. Inputs are free unless an assumption below restricts them.
Outputs that no property reads (addresses, codewords, record fields) are left
open, and their logic is removed before the proof.

The assumptions model the obligations that the specification places on the
neighbours of a block. Each is checked in simulation by the assertion named
in the table below.

.. list-table:: Assumptions of the proofs
   :header-rows: 1
   :widths: 18 50 32

   * - Group
     - Assumption
     - Checked in simulation by
   * - ``snd_sched_if``
     - The scheduler returns a credit only while the engine holds fewer than
       255 of that kind (Interface Specification, section 7.1).
     - ``a_rd_credit_limit``, ``a_wr_credit_limit`` of
       ``snd_sched_if_chk``
   * - ``snd_free_list``
     - The caller takes an index only while one is offered, and returns only
       an index that it holds.
     - ``a_take_valid``, ``a_free_held`` of ``snd_free_list_chk``
   * - all
     - Reset is asserted in the first cycle.
     - (reset of every testbench)

3 Results
=========

The results below were measured with ``make formal``. Every task used the
``abc pdr`` engine, which proves a property for every reachable state, so no
depth applies. The error log is also proved by k-induction with the
``smtbmc yices`` engine at a depth of 2. The whole target took 10 to 20 s on
8 cores.

.. list-table:: Proved properties
   :header-rows: 1
   :widths: 16 12 22 30 20

   * - Group
     - Size
     - Property
     - Meaning
     - Concurrent assertion
   * - ``snd_fifo``
     - WIDTH 2, DEPTH 3 and 4
     - ``f_fifo_count``
     - The count equals the words pushed less the words popped
     - ``a_ref_count``
   * -
     -
     - ``f_fifo_bound``
     - The count never exceeds the depth
     - ``a_count_bound``
   * -
     -
     - ``f_fifo_in_ready``
     - Ready exactly when the FIFO is not full
     - ``a_ready_not_full``
   * -
     -
     - ``f_fifo_out_valid``
     - Valid exactly when the FIFO is not empty
     - ``a_valid_not_empty``
   * -
     -
     - ``f_fifo_head``
     - The head is the oldest word not yet popped, so no word is lost,
       duplicated or reordered
     - ``a_head_order``
   * - ``snd_rr_arbiter``
     - N 3 and 4
     - ``f_arb_onehot``
     - At most one grant
     - ``a_grant_onehot``
   * -
     -
     - ``f_arb_requested``
     - Only a requester is granted
     - ``a_grant_requested``
   * -
     -
     - ``f_arb_grant_when_asked``
     - Some request is granted whenever one is raised
     - ``a_grant_when_asked``
   * -
     -
     - ``f_arb_no_starve``
     - A held request is passed over by at most N-1 grants, so it is served
       within N advancing cycles
     - ``a_no_starve``
   * - ``snd_sched_if``
     - full size, 8-bit counters
     - ``f_sif_rd_cmd_credit``, ``f_sif_wr_cmd_credit``
     - No command is sent without a credit granted and not yet spent
     - ``a_rd_cmd_credit``, ``a_wr_cmd_credit``
   * -
     -
     - ``f_sif_rd_count``, ``f_sif_wr_count``
     - Each counter equals the credits granted less the commands sent
     - ``a_rd_count``, ``a_wr_count``
   * -
     -
     - ``f_sif_rd_no_underflow``, ``f_sif_wr_no_underflow``
     - A command is issued only from a nonzero counter
     - ``a_rd_no_underflow``, ``a_wr_no_underflow``
   * -
     -
     - ``f_sif_rd_no_overflow``, ``f_sif_wr_no_overflow``
     - A credit that is not spent at once never arrives at a full counter
     - ``a_rd_no_overflow``, ``a_wr_no_overflow``
   * - ``snd_free_list``
     - N 4, W 2
     - ``f_fl_unique``
     - No index is handed out while the caller holds it
     - ``a_take_unique``
   * -
     -
     - ``f_fl_range``
     - Every index offered is below N
     - ``a_index_range``
   * -
     -
     - ``f_fl_conserve``
     - The indices in the list and those held add up to N, so none is lost
     - ``a_conserve``
   * - ``snd_error_log``
     - full size
     - ``f_log_ce_step``
     - Each corrected-error counter adds its event, is cleared first by a
       write, and saturates at 0xFFFF without wrapping
     - ``a_ce_step``
   * -
     -
     - ``f_log_ue_step``
     - The same for the uncorrectable-error counters
     - ``a_ue_step``
   * -
     -
     - ``f_log_overflow_step``
     - The lost-record count adds every record that found no room and
       saturates
     - ``a_overflow_step``
   * -
     -
     - ``f_log_level_step``
     - The record count follows pops and the events that fit
     - ``a_level_step``
   * -
     -
     - ``f_log_level_bound``
     - At most 16 records are held
     - ``a_level_bound``
   * -
     -
     - ``f_log_irq_level``
     - ``irq`` is the OR of the enabled status bits
     - ``a_irq_level``

The engine, depth and result of every task are listed below. A result
applies to each property of the task.

.. list-table:: Tasks of make formal
   :header-rows: 1
   :widths: 26 18 26 10 20

   * - Task
     - Engine
     - Depth
     - Properties
     - Result
   * - ``snd_fifo depth3``, ``snd_fifo depth4``
     - ``abc pdr``
     - unbounded
     - 5 each
     - proved
   * - ``snd_rr_arbiter n3``, ``snd_rr_arbiter n4``
     - ``abc pdr``
     - unbounded
     - 4 each
     - proved
   * - ``snd_sched_if``
     - ``abc pdr``
     - unbounded
     - 8
     - proved
   * - ``snd_free_list``
     - ``abc pdr``
     - unbounded
     - 3
     - proved
   * - ``snd_error_log pdr``
     - ``abc pdr``
     - unbounded
     - 6
     - proved
   * - ``snd_error_log kind``
     - ``smtbmc yices``
     - k-induction, k = 2
     - 6
     - proved

All 41 property instances in 8 tasks were proved.

4 Planted Faults
================

To show that the proofs can fail, one-line faults were applied by hand to
copies of the RTL outside the repository and each group was run again. These
are deliberate test bugs, they are not part of ``make formal``, and the RTL
was not changed. The table below lists the faults and the outcome.

.. list-table:: Deliberate test bugs and their outcome
   :header-rows: 1
   :widths: 18 42 40

   * - Group
     - Fault
     - Outcome
   * - ``snd_fifo``
     - Count not decremented on a pop
     - Counterexample at depth 5 (the engine's trace writer then crashed, so
       SymbiYosys reported ERROR)
   * - ``snd_fifo``
     - Read pointer steps by two
     - FAIL of ``f_fifo_head``
   * - ``snd_rr_arbiter``
     - Last grant never updated
     - FAIL of ``f_arb_no_starve``
   * - ``snd_sched_if``
     - Read credit returned in the cycle of an issue is lost
     - FAIL of ``f_sif_rd_count``
   * - ``snd_sched_if``
     - Write command bypasses the credit check
     - FAIL of ``f_sif_wr_cmd_credit`` and ``f_sif_wr_count``
   * - ``snd_free_list``
     - Fresh indices skip ahead
     - FAIL of ``f_fl_conserve``
   * - ``snd_error_log``
     - Clear drops an event of the same cycle
     - FAIL of ``f_log_ce_step``
   * - ``snd_error_log``
     - A clear of a UE counter wins over its event
     - FAIL of ``f_log_ue_step``
   * - ``snd_error_log``
     - CE counter and lost-record count wrap instead of saturating
     - Induction step fails on ``f_log_ce_step`` and
       ``f_log_overflow_step`` (UNKNOWN, not proved). The ``abc pdr`` engine
       did not finish in 10 minutes, because the wrap needs 65,535 events
       from reset.

5 Limits
========

The free list is proved with 4 indices. With 8 indices ``abc pdr`` did not
finish within 10 minutes, so the larger size was not proved. The pipeline
uses 512 pool slots and 64 store entries, which the simulation checker
``snd_free_list_chk`` covers in every pipeline and top-level test.

The ordering of the hazard tracker, the exclusive use of a line by one DRAM
operation and the replay order of the sequencer are not proved formally.
They are checked in simulation by the pipeline and tracker checkers and by
the reference model of the top-level testbench.
