.. ============================================================================
.. formal.rst : formal proofs of the engine's tables, queues and counters
.. ============================================================================

===========================
Soundings-AMO Formal Proofs
===========================

1 Scope
=======

The proofs cover the state that random simulation reaches least often at its
limits or in its rare interleavings. They are grouped as follows:

* Exclusive ownership of a line: the entry table of the hazard tracker
  together with the write-pending table, and the write-pending table alone.
* Nothing lost or duplicated: the op pool with its slot and write data store
  free lists, the free list, the write-pending table and the flop FIFO.
* Order: the queue links and payloads of the op pool, the flop FIFO, and the
  per-ID order of read beats through the AXI reorder buffer.
* Progress: the round-robin arbiter, the class intake pick and the wide
  round-robin pick.
* Counters: the credit counters of the scheduler interface and the counters
  of the error log.
* Admission: the outstanding counts, effective classes, class intake places
  and admit vector of the admission unit, and the admission rule of the
  requester admission limits.
* Cached data: the retained line cache holds at most one valid entry per
  line, a hit returns the codeword last written for its line, and its
  replacement ranks stay a permutation.

Each group is one ``.sby`` file in ``dv/formal`` and is proved with
SymbiYosys. ``make formal`` runs every task of every group and prints one line
per property with its engine, depth, result and time. A task that ends in
FAIL, UNKNOWN or ERROR, or runs past 900 s (``FORMAL_TIMEOUT``), fails the
target, so an undecided proof is never counted as a pass.

2 Setup
=======

2.1 Wrappers and concurrent assertions
--------------------------------------

Every property is written twice. The formal wrapper in ``dv/formal`` states it
as a clocked ``assert property`` of one expression, which is the form that the
Yosys front end accepts. A bound checker in ``dv/checkers`` states the same
property as a concurrent assertion, so that it also runs in every simulation
that binds the checker (``make test``) and in ``make coverage``. The checkers
of the groups added with the tables and queues are the ``*_fv_chk`` modules,
and the read command properties of the entry table are checked by
``snd_entry_table_chk``.

Each wrapper instantiates the block, holds reset in the first cycle and lets
``rst_n`` change freely afterwards, so resets in mid-operation are part of
every proof. Inputs are free unless an assumption restricts them.

A property about one slot, entry or beat is stated for an index of any value
that stays fixed over the trace. The index is a register without reset that
loads its own value, so the engine picks its start value freely, and the
property holds for every index. The concurrent form in simulation checks the
same property for the index in use in each cycle, for example the line that
is presented to a table's lookup.

2.2 Sizes
---------

Blocks with parameters are proved at the parameter values given in their
``.sby`` file. Blocks whose sizes come from the include files are proved at
small sizes through a ``[sizes]`` section of the ``.sby`` file, which lists
localparams and their values. ``scripts/run_formal.py`` writes copies of the
include files with those values, the task reads them instead of the
originals, and SymbiYosys never sees the section. A name that no include file
defines fails the task. The RTL names every width after these localparams,
so one set of values shrinks a block consistently.

The sizes of each group are listed below.

.. list-table:: Sizes of the proofs
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Sizes
     - Full size
   * - ``snd_entry_table``
     - 4 entries, 4 write-pending slots, 2-bit line addresses, 2-bit queue
       lengths
     - 128 entries, 128 slots, 33-bit lines
   * - ``snd_wr_pending``
     - 8 slots, 4-bit line addresses
     - 128 slots, 33-bit lines
   * - ``snd_op_pool``
     - 4 slots, 4 store entries, 4 entries, narrow payload and store words
     - 512 slots, 128 store entries
   * - ``snd_axi_read``
     - 2 reorder slots per bank, 1-bit IDs, 12-bit addresses, 4-bit burst
       lengths, 8-bit data
     - 80 slots per bank, 8-bit IDs
   * - ``snd_free_list``
     - N 4, W 2
     - N 512 and 128
   * - ``snd_vec_count``
     - 8 store entries, limit 6, 3-bit count
     - 128 store entries, limit 96, 7-bit count
   * - ``snd_admit``
     - 4 requesters, 3-bit counts, 4 places per class intake, 4 classes,
       32-bit held counters
     - 256 requesters, 11-bit counts
   * - ``snd_fifo``
     - WIDTH 2, DEPTH 3 and 4
     - as instantiated
   * - ``snd_rr_arbiter``
     - N 3 and 4
     - N 2 to 80
   * - ``snd_class_pick``
     - N 4
     - N 4, the class count
   * - ``snd_rr_pick``
     - N 4, 5 and 8
     - N 64 and 128
   * - ``snd_retain_cache``
     - 4 entries, 3-bit line addresses, 3-bit codewords
     - 16 entries, 33-bit lines, 640-bit codewords
   * - ``snd_sched_if``, ``snd_error_log``
     - full size
     - full size

2.3 Assumptions
---------------

The assumptions model the obligations that the neighbours of a block must
meet. Each is checked in simulation by the assertion named in the table
below, in every test that binds its checker.

.. list-table:: Assumptions of the proofs
   :header-rows: 1
   :widths: 18 50 32

   * - Group
     - Assumption
     - Checked in simulation by
   * - ``snd_entry_table``
     - A line without an entry takes a free entry, and is held in WB_WAIT
       exactly when its line has a write in flight. The accept is held off
       when that write completes in the same cycle.
     - ``a_et_new_free``, ``a_et_new_wait`` of ``snd_entry_table_fv_chk``
   * -
     - A request for a line with an entry joins that entry. A buffer is
       added at the accept only to a lone read in FILL, and a context is
       loaded at the accept only for a queued op on a line in READY or IDLE.
     - ``a_et_join_hit``, ``a_et_pre_lone``, ``a_et_load_buffered``
   * -
     - Every other event names an entry in the state it leaves: a fill in
       FILL (or RUN after a fill load) whose read command was sent, a READY
       load of the READY candidate, a re-read in REREAD, an IDLE write-back
       in IDLE and a context end in RUN.
     - ``a_et_event_state``
   * -
     - A context end into WB_WAIT takes a write-pending slot, and a slot
       taken at a context end holds that entry's line, with the entry left
       in WB_WAIT or FREE.
     - ``a_et_end_write``
   * - ``snd_entry_table``, ``snd_wr_pending``
     - A slot is taken only while offered, port a only with ``a_want``, and
       only for a line without a write in flight. The two ports never take
       one line. A completion names a busy slot.
     - ``a_wp_take_ready``, ``a_wp_take_new_line``, ``a_wp_done_busy`` of
       ``snd_wr_pending_fv_chk``
   * - ``snd_op_pool``
     - An op is queued only while a slot is offered, and a store entry is
       taken only while one is offered.
     - ``a_pool_enq_offered`` of ``snd_op_pool_fv_chk``
   * -
     - A link is made only in the cycle of an enqueue, from a held slot that
       has not been linked since it was queued (the tail of its line).
     - ``a_pool_link_tail``
   * -
     - Slots and store entries are returned only while held, and only held
       slots are walked.
     - ``a_pool_free_held``, ``a_pool_fetch_held``
   * - ``snd_axi_read``
     - A pipeline fills a reorder slot only while the slot holds a beat and
       no line.
     - ``a_rd_fill_open`` of ``snd_axi_read_fv_chk``
   * - ``snd_sched_if``
     - The scheduler returns a credit only while the engine holds fewer than
       255 of that kind (Interface Specification, section 7.1).
     - ``a_rd_credit_limit``, ``a_wr_credit_limit`` of
       ``snd_sched_if_chk``
   * - ``snd_free_list``
     - The caller takes an index only while one is offered, and returns only
       an index that it holds.
     - ``a_take_valid``, ``a_free_held`` of ``snd_free_list_chk``
   * - ``snd_vec_count``
     - A store entry is taken only while it is not held, and returned only
       while held. A vector op takes one only while the count leaves room
       below the limit. A return frees a vector op's entry exactly when the
       entry was taken by a vector op.
     - ``a_take_free``, ``a_free_held``, ``a_free_kind`` of
       ``snd_vec_store_chk``, and the accept condition of the hazard tracker
   * - ``snd_retain_cache``
     - The scheduler interface takes a store read only in a cycle whose
       lookup hits.
     - ``a_rc_take_hit`` of ``snd_retain_cache_chk``
   * - ``snd_admit``
     - The port counts a request only when it captured the requester's admit
       bit high, always under the effective class of the requester, and
       fences a request only when its class is fenced, with no place taken.
     - ``a_admit_counted_bit``, ``a_admit_eff_class``, ``a_admit_fenced`` of
       ``snd_admit_chk``
   * -
     - Each pipeline gives back at most one place in a cycle, and only a
       place that its class holds.
     - ``a_admit_pop_held``
   * -
     - A response lowers a requester with requests outstanding, in the class
       of those requests.
     - ``a_admit_done_counted``
   * -
     - The engine holds fewer than 2^N atomics at once, N being the width
       of the counts (Interface Specification, section 17.2).
     - ``a_admit_req_no_wrap``, ``a_admit_class_no_wrap``
   * - all
     - Reset is asserted in the first cycle.
     - (reset of every testbench)

3 Results
=========

3.1 Properties
--------------

The properties of every group are listed below with their concurrent
counterparts.

.. list-table:: Proved properties
   :header-rows: 1
   :widths: 16 24 38 22

   * - Group
     - Property
     - Meaning
     - Concurrent assertion
   * - ``snd_entry_table``
     - ``f_et_unique``
     - No two entries outside FREE hold one line
     - ``a_et_unique``
   * -
     - ``f_et_wait``
     - An entry whose line has a write in flight is in WB_WAIT on that
       write's slot
     - ``a_et_wait``
   * -
     - ``f_et_one_op``
     - No entry is in FILL (read pending or in flight) while its line has a
       write in flight, so a line has at most one DRAM operation in flight
     - ``a_et_one_op``
   * -
     - ``f_et_ready_candidate``
     - The READY candidate is an entry in READY
     - ``a_et_ready_candidate``
   * -
     - ``f_et_ready_hold``
     - The READY candidate is kept until its READY load or a hit load takes
       it
     - ``a_et_ready_hold``
   * -
     - ``f_et_ready_turn``
     - An entry that stays READY sees at most ENTRIES - 1 READY loads of
       other entries (3 at the proved size) before its own load
     - ``a_et_ready_turn`` (127 loads)
   * -
     - ``f_et_read_fill``
     - A read command is offered only for an entry in FILL
     - ``a_et_read_fill``
   * -
     - ``f_et_read_wanted``, ``f_et_read_offered``
     - The read command picked a cycle ahead still names a pending read,
       with its entry's line and patrol flag, and one is offered whenever a
       read is pending
     - ``a_rd_wanted``, ``a_rd_offered`` of ``snd_entry_table_chk``
   * -
     - ``f_et_hit_fill``, ``f_et_hit_dec``
     - The collision flags of the presented line with a fill and with a
       decoder output, found from the hit vectors, equal the compare of the
       entry numbers
     - ``a_et_hit_fill``, ``a_et_hit_dec``
   * - ``snd_wr_pending``
     - ``f_wp_take_free_a``, ``f_wp_take_free_b``, ``f_wp_take_apart``
     - Each port takes a free slot, and the two ports never take one slot
     - ``a_wp_take_free``
   * -
     - ``f_wp_count``
     - The busy slots equal the writes taken less the writes completed, so
       every slot is freed exactly once
     - ``a_wp_count``
   * -
     - ``f_wp_unique``
     - No two busy slots hold one line
     - ``a_wp_unique``, and ``a_wp_lookup`` for the lookup result
   * -
     - ``f_wp_hit_done``
     - The collision flag of the presented line with a write completion
       equals the compare of the slot numbers
     - ``a_wp_hit_done``
   * - ``snd_op_pool``
     - ``f_pool_slot_free``, ``f_pool_store_free``
     - No slot or store entry is handed out while held
     - ``a_pool_slot_free``
   * -
     - ``f_pool_next``
     - Walking a slot gives the slot queued behind it, also when the link is
       made in the cycle of the walk
     - ``a_pool_next``
   * -
     - ``f_pool_payload``
     - A walked slot gives back the op queued in it
     - ``a_pool_payload``
   * - ``snd_axi_read``
     - ``f_rd_order``
     - The beat sent to the R queue as the n-th of its ID is the n-th beat
       of that ID given a reorder slot (bounded, see 3.2)
     - ``a_rd_order``
   * - ``snd_rr_pick``
     - ``f_pick_valid``, ``f_pick_requested``
     - A pick is offered exactly when a request is raised, and names a
       requester
     - ``a_valid_any``, ``a_index_requested`` of ``snd_rr_pick_chk``
   * -
     - ``f_pick_no_starve``
     - A held request is passed over by at most N-1 picks
     - ``a_fair``
   * - ``snd_rr_arbiter``
     - ``f_arb_onehot``, ``f_arb_requested``, ``f_arb_grant_when_asked``
     - At most one grant, only to a requester, and a grant whenever a
       request is raised
     - ``a_grant_onehot``, ``a_grant_requested``, ``a_grant_when_asked``
   * -
     - ``f_arb_no_starve``
     - A held request is passed over by at most N-1 grants
     - ``a_no_starve``
   * - ``snd_class_pick``
     - ``f_cpick_one_turn``, ``f_cpick_next``
     - While a class stays eligible, no other class has a second turn
       before it, and it has the next turn once every other class has had
       one
     - ``a_class_grant`` of ``snd_pipe_chk``, which checks every choice
       against the round-robin rule
   * -
     - ``f_cpick_granted``
     - At most one class is granted, only an eligible one, and one whenever
       a class is eligible
     - ``a_class_grant``
   * - ``snd_fifo``
     - ``f_fifo_count``, ``f_fifo_bound``, ``f_fifo_in_ready``,
       ``f_fifo_out_valid``
     - The count follows pushes and pops within the depth, and ready and
       valid follow the count
     - ``a_ref_count``, ``a_count_bound``, ``a_ready_not_full``,
       ``a_valid_not_empty``
   * -
     - ``f_fifo_head``
     - The head is the oldest word not yet popped, so no word is lost,
       duplicated or reordered
     - ``a_head_order``
   * - ``snd_free_list``
     - ``f_fl_unique``, ``f_fl_range``
     - No index is handed out while held, and every index is below N
     - ``a_take_unique``, ``a_index_range``
   * -
     - ``f_fl_conserve``
     - The indices in the list and those held add up to N, so none is lost
     - ``a_conserve``
   * -
     - ``f_fl_next``, ``f_fl_fresh``
     - The next-cycle flag equals the valid output of the next cycle, and
       the registered flag of fresh indices follows their count
     - ``a_out_next``, ``a_out_none``, ``a_fresh_flag``
   * - ``snd_vec_count``
     - ``f_vec_count``
     - The count equals the store entries held by vector ops
     - ``a_vec_count``
   * -
     - ``f_vec_limit``, ``f_vec_room``
     - The count never exceeds the limit, and the registered room flag is
       set exactly while it is below the limit
     - ``a_vec_limit``
   * - ``snd_admit``
     - ``f_adm_rule``
     - While ENABLE is set, an admission finds its requester and class
       counts below the REQ and CLASS limits of the cycle before
     - ``a_admit_rule``
   * -
     - ``f_adm_no_rise``
     - While ENABLE is set, a count at or above its limit does not rise
     - ``a_admit_req_no_rise``, ``a_admit_class_no_rise``
   * -
     - ``f_adm_class_count``, ``f_adm_req_count``
     - The count of every class and of every requester (through the query
       port) equals its admissions less its responses
     - ``a_admit_class_count``, ``a_admit_query``
   * -
     - ``f_adm_eff_class``
     - The effective class of every requester takes its table entry of the
       cycle before while its count is zero, and keeps its value otherwise
     - ``a_admit_query``
   * -
     - ``f_adm_vector``, ``f_adm_reset_ones``
     - Every admit bit equals the rule of the Interface Specification,
       section 17.3, and all are set in reset
     - ``a_admit_vector``, ``a_admit_reset_ones``
   * -
     - ``f_adm_room``, ``f_adm_places``
     - The room of each class follows the places held in both pipelines,
       and no class intake holds more places than its depth
     - ``a_admit_room``, ``a_admit_places``
   * -
     - ``f_adm_look``, ``f_adm_hold``
     - The admit bit, effective class and fenced flag given to the port for
       the presented and the held request follow the rule
     - ``a_admit_look``, ``a_admit_hold``
   * -
     - ``f_adm_held``
     - Each held counter adds the cycles in which the input register holds a
       request of its class, is cleared first by a write, and saturates
     - ``a_admit_held``
   * -
     - ``f_adm_no_wrap``
     - No class count steps between zero and its largest value, and no
       admission raises a count at its largest value
     - ``a_admit_req_no_wrap``, ``a_admit_class_no_wrap``
   * -
     - ``f_adm_inv_req``
     - The count and effective class that the unit holds for every
       requester equal those of the wrapper's shadow state
     - ``a_admit_query``, for the requester queried in each cycle
   * -
     - ``f_adm_inv_places``, ``f_adm_inv_fenced``
     - The places that the unit holds for each class intake in each
       pipeline equal the shadow places, and its fence flag of each class
       follows the fence rule
     - None. ``a_admit_room`` and ``a_admit_look`` check their results at
       the ports
   * -
     - ``f_adm_inv_sum``
     - Every class count equals the sum of the counts of the requesters
       whose effective class it is, and the class counts add up to less
       than 2^N
     - None
   * - ``snd_sched_if``
     - ``f_sif_rd_cmd_credit``, ``f_sif_wr_cmd_credit``
     - No command is sent without a credit granted and not yet spent
     - ``a_rd_cmd_credit``, ``a_wr_cmd_credit``
   * -
     - ``f_sif_rd_count``, ``f_sif_wr_count``
     - Each counter equals the credits granted less the commands sent
     - ``a_rd_count``, ``a_wr_count``
   * -
     - ``f_sif_rd_no_underflow``, ``f_sif_wr_no_underflow``,
       ``f_sif_rd_no_overflow``, ``f_sif_wr_no_overflow``
     - A command is issued only from a nonzero counter, and a credit that is
       not spent at once never arrives at a full counter
     - ``a_rd_no_underflow``, ``a_wr_no_underflow``, ``a_rd_no_overflow``,
       ``a_wr_no_overflow``
   * -
     - ``f_sif_srvq_room``, ``f_sif_srv_quiet``
     - With the cache's hit as a free input, the served codeword queue is
       never pushed while full, and no read command is sent while it holds a
       codeword
     - ``a_srvq_room``, ``a_srv_quiet``
   * -
     - ``f_sif_hold``
     - No read is served in the check cycle of a patrol fill
     - ``a_hold_no_serve``
   * - ``snd_retain_cache``
     - ``f_rc_unique``
     - No two valid entries hold one line
     - ``a_rc_unique``
   * -
     - ``f_rc_hit_data``
     - A take of a line returns, in the next cycle, the codeword last
       written for that line, whether or not the cache kept that write
     - ``a_rc_hit_data``
   * -
     - ``f_rc_apart``
     - No store entry is read and written in one cycle
     - ``a_rc_apart``
   * -
     - ``f_rc_rd_valid``
     - Read data is valid exactly one cycle after a take
     - ``a_rc_rd_valid``
   * -
     - ``f_rc_disabled``
     - No entry is valid after a cycle with the enable clear
     - ``a_rc_disabled``
   * -
     - ``f_rc_rank_perm``
     - No two entries have one replacement rank
     - ``a_rc_rank_perm``
   * -
     - ``f_rc_held_data``
     - A patrol check that holds its line returns, in the next cycle, the
       codeword and poison flag last written for that line
     - ``a_rc_held_data``
   * - ``snd_error_log``
     - ``f_log_ce_step``, ``f_log_ue_step``, ``f_log_overflow_step``
     - Each counter adds its events, is cleared first by a write, and
       saturates without wrapping. A CE counter adds only corrected events
       whose mode equals MODE.ECC_X8 in their cycle
     - ``a_ce_step``, ``a_ue_step``, ``a_overflow_step``
   * -
     - ``f_log_level_step``, ``f_log_level_bound``
     - The record count follows pops and the events that fit, up to 16
     - ``a_level_step``, ``a_level_bound``
   * -
     - ``f_log_irq_level``
     - ``irq`` is the OR of the enabled status bits
     - ``a_irq_level``
   * -
     - ``f_log_irq_step``
     - Each status bit keeps its value unless cleared, CE_THRESHOLD is set
       by a counted event that leaves its counter at or above the
       threshold, and UE by every UE event of either mode
     - ``a_irq_step``
   * -
     - ``f_log_mode_hold``
     - A corrected event of the other mode changes no CE counter of its
       subchannel, except by a clear of the same cycle
     - ``a_mode_hold``
   * -
     - ``f_log_mode_no_cause``
     - A cycle whose only corrected events are of the other mode leaves
       CE_THRESHOLD clear when it was clear or cleared
     - ``a_mode_no_cause``
   * -
     - ``f_log_record_mode``, ``f_log_ptr_gap``
     - A record that arrives at a FIFO emptied by the pop of its cycle is
       the head in the next cycle with the mode of its event. The write
       pointer leads the read pointer by the record count
     - ``a_record_mode``, ``a_ptr_gap``

The bounds of the progress properties follow from the sizes. A request held
at the round-robin arbiter or the wide pick is granted within N advancing
cycles. A class that stays eligible at the class intake pick waits at most
one turn of each other class, as the Interface Specification requires
(section 17.5). An entry that waits in READY is loaded within 128 READY
loads, at most 127 of other entries going ahead of it (``f_et_ready_turn``),
and the candidate stays in its register until it is loaded
(``f_et_ready_hold``). The candidate takes the first free context in any
cycle in which no fill is reading its buffer bank (by reading of the context
load logic, not proved). The wait in cycles therefore depends on how often
contexts free, which section 17.7 of the Interface Specification bounds
through YIELD_OPS.

3.2 Tasks
---------

The engine, depth and result of every task are listed below, as measured by
``make formal``. The ``abc pdr`` engine proves a property for every
reachable state, so no depth applies. A result applies to each property of
the task.

.. list-table:: Tasks of make formal
   :header-rows: 1
   :widths: 30 16 24 10 20

   * - Task
     - Engine
     - Depth
     - Properties
     - Result
   * - ``snd_entry_table``
     - ``abc pdr``
     - unbounded
     - 11
     - proved
   * - ``snd_wr_pending``
     - ``abc pdr``
     - unbounded
     - 6
     - proved
   * - ``snd_op_pool``
     - ``abc pdr``
     - unbounded
     - 4
     - proved
   * - ``snd_axi_read``
     - ``smtbmc yices``
     - bounded, 10 cycles from reset
     - 1
     - no failure within the bound
   * - ``snd_rr_pick n4``, ``n5``, ``n8``
     - ``abc pdr``
     - unbounded
     - 3 each
     - proved
   * - ``snd_rr_arbiter n3``, ``n4``
     - ``abc pdr``
     - unbounded
     - 4 each
     - proved
   * - ``snd_fifo depth3``, ``depth4``
     - ``abc pdr``
     - unbounded
     - 5 each
     - proved
   * - ``snd_free_list``
     - ``abc pdr``
     - unbounded
     - 5
     - proved
   * - ``snd_vec_count``
     - ``abc pdr``
     - unbounded
     - 3
     - proved
   * - ``snd_sched_if``
     - ``abc pdr``
     - unbounded
     - 11
     - proved
   * - ``snd_retain_cache``
     - ``abc pdr``
     - unbounded
     - 7
     - proved
   * - ``snd_admit``
     - ``smtbmc yices``
     - k-induction, k = 2
     - 17
     - proved
   * - ``snd_class_pick``
     - ``abc pdr``
     - unbounded
     - 3
     - proved
   * - ``snd_error_log pdr``
     - ``abc pdr``
     - unbounded
     - 11
     - proved
   * - ``snd_error_log kind``
     - ``smtbmc yices``
     - k-induction, k = 2
     - 11
     - proved

All 95 property instances in 17 tasks passed, 94 proved for every
reachable state and one to its bound, in ``make formal`` of the CI script on
a clean clone of the revision that adds the ECC mode for x8 RDIMMs. The ten
instances added since release 1.2 are the five new properties of the error
log in its two tasks.

The ``snd_admit`` and ``snd_class_pick`` tasks were added after that run,
and each was run alone on one core. ``snd_admit`` proved all 17 of its
properties by k-induction at depth 2 in 231 s, nearly all of it in the
induction step, with ``make formal FORMAL_SBY=dv/formal/snd_admit.sby
FORMAL_JOBS=1 FORMAL_TIMEOUT=600`` on a machine loaded by other jobs. At depth 1 its induction step fails on ``f_adm_inv_sum`` and
``f_adm_vector``. Yosys checks a clocked assertion on the values sampled in
the cycle before, so at depth 1 the first step of the induction trace is not
held to the properties, and 2 is the least depth that closes.
``snd_class_pick`` proved its 3 properties in 1 s with ``make formal
FORMAL_SBY=dv/formal/snd_class_pick.sby``.

The two ``snd_error_log`` tasks had first been run alone on that revision,
with ``make formal FORMAL_SBY=dv/formal/snd_error_log.sby``, and proved all
22 of their property instances (41 s with ``abc pdr``, 10 s with ``smtbmc
yices``).

4 Planted Faults
================

To show that the proofs can fail, one-line faults were applied by hand to
copies of the RTL outside the repository and each group was run again. These
are deliberate test bugs, they are not part of ``make formal``, and the RTL
was not changed. The table below lists the faults and the outcome. The wide
pick was not run against a planted fault. Instead its starvation bound was
tightened from N-1 to N-2 passes in a copy of the wrapper, and the engine
found a counterexample, so the stated bound is the least one. The
admission unit was first run without a planted fault, because its
properties were written without reading its RTL. Two copies of its wrapper
were run instead, bounded to 6 cycles, to show that the environment reaches
full class intakes and binding limits: with room taken as always set,
``f_adm_room`` failed at step 4, and with the REQ and CLASS terms dropped
from the admit rule, ``f_adm_vector`` failed at step 3. Once the
strengthening invariants of the unit were written against its flops, four
faults were applied to copies of the unit as well, with the wrapper bounded
to 6 cycles (8 for the held counter) at 2 places per class intake and 2-bit
held counters. The class intake pick was run with two faults in copies of
the arbiter.

.. list-table:: Deliberate test bugs and their outcome
   :header-rows: 1
   :widths: 18 42 40

   * - Group
     - Fault
     - Outcome
   * - ``snd_entry_table``
     - A new line is never held in WB_WAIT for its write in flight
     - FAIL of ``f_et_wait`` and ``f_et_one_op``
   * - ``snd_wr_pending``
     - Port b offered while port a takes the same slot
     - FAIL of ``f_wp_take_apart``
   * - ``snd_op_pool``
     - Walk of a slot ignores the link made in the same cycle
     - The engine returned FAIL, then its trace writer crashed, so
       SymbiYosys reported ERROR
   * - ``snd_axi_read``
     - Every beat of reorder bank 0 starts as the head of its ID
     - FAIL of ``f_rd_order`` within the 10-cycle bound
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
   * - ``snd_admit``
     - A requester takes its table entry as effective class whatever its
       count
     - FAIL of ``f_adm_vector`` and ``f_adm_inv_req``
   * - ``snd_admit``
     - A held counter wraps instead of saturating
     - FAIL of ``f_adm_held``
   * - ``snd_admit``
     - A place of pipeline 1 given back in the cycle of a take of its
       class is lost
     - FAIL of ``f_adm_vector``, ``f_adm_room``, ``f_adm_hold`` and
       ``f_adm_inv_places``
   * - ``snd_admit``
     - A requester with nothing outstanding is admitted under a REQ limit
       of 0
     - FAIL of ``f_adm_vector``
   * - ``snd_class_pick``
     - Last grant never updated
     - FAIL of ``f_cpick_one_turn`` and ``f_cpick_next``
   * - ``snd_class_pick``
     - Priority starts at the last grant instead of just above it
     - FAIL of ``f_cpick_one_turn``
   * - ``snd_sched_if``
     - Read credit returned in the cycle of an issue is lost
     - FAIL of ``f_sif_rd_count``
   * - ``snd_sched_if``
     - Write command bypasses the credit check
     - FAIL of ``f_sif_wr_cmd_credit`` and ``f_sif_wr_count``
   * - ``snd_free_list``
     - Fresh indices skip ahead
     - FAIL of ``f_fl_conserve``
   * - ``snd_retain_cache``
     - A lookup of the victim of its own cycle hits
     - FAIL of ``f_rc_apart``
   * - ``snd_retain_cache``
     - A lookup hits the entry written through in the same cycle
     - FAIL of ``f_rc_apart``
   * - ``snd_retain_cache``
     - A write-through does not write the store
     - FAIL of ``f_rc_hit_data``
   * - ``snd_retain_cache``
     - A write with ``wr_alloc`` takes a new entry for a present line, and
       also writes the present one through
     - FAIL of ``f_rc_rank_perm``
   * - ``snd_retain_cache``
     - The same, with the write-through dropped for such a write (two lines)
     - FAIL of ``f_rc_unique`` and ``f_rc_rank_perm``
   * - ``snd_retain_cache``
     - A write-through is not counted as a use
     - FAIL of ``f_rc_rank_perm``
   * - ``snd_retain_cache``
     - Clearing the enable leaves the valid bits set
     - FAIL of ``f_rc_disabled``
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
   * - ``snd_error_log``
     - A corrected event is counted whatever its mode
     - FAIL of ``f_log_ce_step`` and ``f_log_mode_hold`` in both tasks, and
       of ``f_log_irq_step`` and ``f_log_mode_no_cause`` with ``abc pdr``
   * - ``snd_error_log``
     - The record of subchannel 1 takes the mode of subchannel 0
     - FAIL of ``f_log_record_mode`` in both tasks
   * - ``snd_error_log``
     - CE_THRESHOLD is set by a corrected event of either mode, while the
       counters keep the mode rule
     - FAIL of ``f_log_irq_step`` and ``f_log_mode_no_cause`` in both tasks

Simulation found one assumption of the entry table group too narrow. It
required a write-back taken at a context end to leave the entry in WB_WAIT,
while the RTL frees the entry when no op waits. ``a_et_end_write`` failed in
``pipe_wp_race`` and ``pipe_exhaust_chk``. The assumption was widened to the
RTL's rule, and the group was proved again under it. The other assumptions
were completed while the proof was brought up, each from a counterexample
that the RTL's decisions rule out, and each is checked by its assertion.

5 Limits
========

The following is not proved, or proved only in part:

* Every table and queue is proved at the small sizes of section 2.2, not at
  full size. The write-pending table with 16 slots did not finish within
  15 minutes with ``abc pdr``, and with 128 slots the induction step of
  ``smtbmc yices`` had not finished after 12 minutes. The properties use no
  size other than through the include files, and the full sizes run in every
  simulation through the ``*_fv_chk`` checkers.
* The per-ID read order is proved only to 10 cycles from reset, with two
  reorder slots per bank. Unbounded with ``abc pdr`` the task did not finish
  in 15 minutes, and bounded to 24 cycles it had not finished 13 cycles after
  12 minutes. ``a_rd_order`` checks the order in every simulation that binds
  ``snd_axi_read_fv_chk``.
* The exclusive ownership of a line is proved for the entry table and the
  write-pending table under the assumptions of section 2.3, which stand for
  the accept, fill, context and write-back decisions of the hazard tracker.
  Those decisions are not proved. Their obligations are checked in
  simulation.
* The bound on the wait for a context is proved only up to the READY
  candidate. That the candidate then takes a free context is read from the
  context load logic, and no proof bounds how long all four contexts stay
  busy or how often fills read the candidate's bank. The yield of a context
  after 64 ops while a READY line waits is checked only by simulation (cover
  point ``c_pipe_yield``).
* The sequencer's replay of a queue in link order is proved at the op pool
  only. That the sequencer walks each queue from its head, and the tracker
  links each op behind the tail of its line, are the obligations of
  ``a_pool_link_tail`` and are checked in simulation.
* The retained line cache is proved at 4 entries only. At 8 entries with
  4-bit lines, and at 16 entries with 5-bit lines, ``abc pdr`` had not
  finished after 900 s. The proof follows one line and one pair of entries,
  and ``a_rc_unique``, ``a_rc_hit_data`` and ``a_rc_rank_perm`` check every
  line and entry at full size in ``dv/lists/retain.list``. That a store read
  comes only with a hit is the obligation of the scheduler interface, which
  does not drive the unit in this revision.
* The mode of a record is proved only for a record that arrives at a FIFO
  emptied by the pop of its cycle, and the proof reads the FIFO's pointers
  inside the error log. Yosys does not take a hierarchical reference to the
  record memory, so no inductive property follows a record from the middle
  of the FIFO to the head. ``a_record_mode`` keeps the mode of every held
  record in a shadow FIFO and checks the head in every cycle of every test
  that binds ``snd_error_log_chk``.
* The vector store count is proved for the counter and its room flag, with
  the store's free list and the neighbours replaced by the assumptions of
  section 2.3. That the tracker takes a vector op's entry only with room,
  and that the sequencer retires each vector op once, are checked in
  simulation by ``a_vec_count`` and ``a_vec_limit`` of
  ``snd_vec_store_chk``, in every test that binds it.
* The admission unit is proved for every reachable state at the sizes of
  section 2.2, which hold 4 requesters with 3-bit counts against the 256
  requesters and 11-bit counts of the engine. With 8 requesters and 4-bit
  counts the induction step had not finished at 600 s. The induction closes
  only with the four strengthening invariants ``f_adm_inv_*``, which read
  the requester counts, effective classes, intake places and fence flags
  of the unit by hierarchical reference. Without them the induction step
  fails in 11 s on ``f_adm_vector``, from a state in which the unit holds a
  count of 4 in class 2 for a requester whose shadow count is 0, and fence
  flags other than the rule's. The earlier unbounded attempts, which had
  no such invariants, stopped at 900 s with 4 of 13 properties proved. With
  the invariants ``abc pdr`` had proved 6 of the 17 properties when it
  reached 600 s, so the task uses k-induction. The invariants have no concurrent counterpart in ``snd_admit_chk``, which
  states the other 13 properties at full size in every test of
  ``dv/lists/admit.list``.
* The class intake pick is proved on its round-robin arbiter alone,
  connected as the atomic source of a pipeline connects it. The
  eligibility of each class (a request in its intake, and not left out for
  an entry, a buffer, the vector store or its LINES limit) and the advance
  on a grant of the atomic source are logic inside the pipeline, which no
  proof covers. ``a_class_grant`` and ``a_class_elig`` of ``snd_pipe_chk``
  check them in every test that binds it. The proof therefore bounds the
  wait of a class that stays eligible, and does not show that a class whose
  head can go stays eligible.
* The write-pending table's lookup result is proved only through
  ``f_wp_unique``, which makes the OR of matching indices exact. The lookup
  itself is checked by ``a_wp_lookup`` in simulation.
