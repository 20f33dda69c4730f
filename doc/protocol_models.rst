.. ============================================================================
.. protocol_models.rst : model checking of the per-line ordering protocol
.. ============================================================================

=============================
Soundings-AMO Protocol Models
=============================

1 Models
========

Every request to a line passes through the hazard tracker of its pipeline.
The tracker, the write-pending table, the op pool, the replay sequencer, the
line buffer and the scheduler interface together keep the requests of a line
in engine arrival order while the line is read, replayed, saved and written
back. This protocol is checked with two Murphi models under the Rumur model
checker.

* The message model holds the tracker entry states, the write-pending table,
  the buffer, one context and the DRAM of one line, and lets every message
  and every decision happen in any order. A message that arrives in a state
  that does not expect it is an error.
* The cycle model holds the tracker, the write-pending table, the pool
  queues, the sequencer and the fill pipeline of two lines cycle by cycle,
  with the latencies, tables, stalls and bypasses stated in the Line pipeline
  (snd_pipe) document (sections 3 to 5 and 8) and the Soundings-AMO Interface
  Specification (sections 6 and 7).

Both models can also hold the retained line cache of the Interface
Specification, section 14, behind the constant ``CACHE`` (sections 2.4 and
3.4), DRAM faults with the repair of a retained line that a patrol read finds
uncorrectable behind ``FAULTS`` (sections 2.5 and 3.5), the vector adds
with the write data store and its limit behind ``VECTOR`` (sections 2.6 and
3.6), and the requester classes, class intakes and admission limits of the
Interface Specification, section 17, behind ``ADMIT`` (sections 2.7 and
3.7). Each run leaves the parts it does not name false, so the runs from
before a part are unchanged by it.

Both models check the same properties against a reference memory that
applies the requests of a line one at a time in acceptance order (section 4).
``make model`` runs them outside CI. The files are listed below.

=========================  ====================================================
File                       Contents
=========================  ====================================================
``model/snd_msg.m``        Message model
``model/snd_cycle.m``      Cycle model
``model/set_consts.sh``    Writes a sized copy of a model for one run
``model/run_model.sh``     Runs one verifier and judges its log
``model/Makefile``         Builds and runs every model, and the counterexample
                           runs
=========================  ====================================================

Each run is a copy of a model with some constants set by ``set_consts.sh``.
The copy, its C verifier (``rumur``, then ``cc -O2 -mcx16``) and its log go to
``build/model/``. A run passes only when the search ends within its time
limit, every property holds and every cover is hit. The limit is
``TIME_LIMIT`` (300 s), except for the three message runs of about two million
states and the eight cycle runs other than the vector runs, which take
``RUN_LIMIT`` (1,800 s) because they ran past 300 s or near it on a shared
host (section 5). A time-out, a missing verdict or a cover not hit fails
``make model``. Rumur comes from the Debian package ``rumur`` (version
2025.02.02 was used), which CI does not install, and a missing ``rumur`` fails
the build of the first run. ``THREADS`` sets the threads of each verifier (0,
the default, uses every core). Fields that no longer hold a value (a freed
entry, slot or request, a context that is not loaded) are undefined, so that
they do not split states.

1.1 Runs
--------

``make model`` makes the twenty runs listed below. A line is one 64-byte
line, and a request in flight is one accepted and not yet answered or
applied. The four runs from ``msg_cache`` hold the retained line cache, the
two repair runs hold the cache with DRAM faults, the three from
``msg_vector`` hold the vector adds, and the last five hold the admission
limits beside the vector adds.

==========================  =======  ======================================  ==========
Run                         Model    Sizes                                   Checks
==========================  =======  ======================================  ==========
``msg_line``                message  Line A alone, 3 requests, 3 pool        all, data
                                     slots, 1 buffer, 1 context,
                                     1 write-pending slot
``msg_lines``               message  Line A and the other lines, 2 requests  all, data
                                     on A, 2 pool slots, 2 buffers,
                                     1 context, 1 write-pending slot
``cycle``                   cycle    2 lines (values on one, partial writes  all, data
                                     and adds only on the other),
                                     2 requests, 2 pool slots, 1 buffer,
                                     1 context, 2 write-pending slots
``cycle_progress``          cycle    2 lines, 2 requests, 2 pool slots,      all but
                                     2 buffers, 1 context, 2 write-pending   data,
                                     slots, progress bound 12                progress
``cycle_contexts``          cycle    2 lines, 2 requests, 2 pool slots,      all but
                                     1 buffer, 2 contexts, 2 write-pending   data,
                                     slots, progress bound 14                progress
``cycle_wp_full``           cycle    2 lines, 2 requests, 2 pool slots,      all but
                                     1 buffer, 1 context, 1 write-pending    data,
                                     slot, progress bound 15                 progress
``msg_cache``               message  As ``msg_line`` with 2 requests and     all, data
                                     2 pool slots, and the cache entry of
                                     line A
``cycle_cache``             cycle    2 lines (partial writes and adds only   all but
                                     on the second), no FP adds,             data
                                     2 requests, 2 pool slots, 1 buffer,
                                     1 context, 1 write-pending slot, reads
                                     of 2 cycles, a cache of 1 entry,
                                     ENABLE written at any cycle
``cycle_cache_data``        cycle    2 lines, each with reads, partial       all, data
                                     writes, full writes and adds and clean
                                     or corrected fills, values on one line
                                     of one word, 2 requests, 2 pool slots,
                                     1 buffer, 1 context, 1 write-pending
                                     slot, a cache of 1 entry, ENABLE set
                                     throughout
``cycle_cache_progress``    cycle    As ``cycle_cache`` with ENABLE set      all but
                                     throughout, progress bound 15           data,
                                                                             progress
``msg_repair``              message  As ``msg_cache`` with one word and      all, data
                                     DRAM faults of line A
``cycle_repair``            cycle    2 lines, values on the first of one     all, data
                                     word, which sees reads, adds and
                                     scrubs with clean fills and UE only
                                     from a stored fault, partial writes
                                     and adds on the second, 2 requests,
                                     2 pool slots,
                                     1 buffer, 1 context, 1 write-pending
                                     slot, a cache of 1 entry, ENABLE set
                                     throughout
``msg_vector``              message  Line A alone, one word, 2 requests,     all, data
                                     2 pool slots, 1 buffer, 1 context,
                                     a store of 2 entries, a vector limit
                                     of 1, an atomic intake of 2
``cycle_vector``            cycle    1 line of one word with partial writes  all, data
                                     of word 0, full writes, adds and
                                     vector adds and no corrected fills,
                                     2 requests, 2 pool slots, 1 buffer,
                                     1 context, 1 write-pending slot, a
                                     store of 2 entries, a vector limit of
                                     1, an atomic intake of 1
``cycle_vector_progress``   cycle    As ``cycle_vector`` without values,     all but
                                     progress bound 20                       data,
                                                                             progress
``msg_admit``               message  As ``msg_vector`` with an intake of 1   all, data
                                     for each of 2 classes, requester 0 of
                                     class 0 with adds and a REQ limit of
                                     1, requester 1 of class 1 with vector
                                     adds and a REQ limit of 2, CLASS 2,
                                     LINES 1, an upstream that follows the
                                     admit bits
``msg_admit_lines``         message  As ``msg_admit`` with adds only, REQ    all, data
                                     limits of 1, the input register and
                                     entries of other lines held by class 1
``cycle_admit``             cycle    As ``cycle_vector`` with an intake of   all, data
                                     1 for each of 2 classes, requester 0
                                     with adds, requester 1 with vector
                                     adds and changing class, REQ 2, CLASS
                                     2, LINES 1
``cycle_admit_progress``    cycle    As ``cycle_admit`` without values and   all but
                                     with fixed classes, REQ limits of 1     data,
                                     and 2, progress bound 20, class bound   progress
                                     1
``cycle_admit_lines``       cycle    2 lines (atomics only on the first,     all but
                                     partial writes and adds on the          data,
                                     second), no values, adds only, fixed    progress
                                     classes, REQ limits of 1, otherwise as
                                     ``cycle_admit``, progress bound 20,
                                     class bound 1
==========================  =======  ======================================  ==========

A line has two words in the runs before the repair runs except
``cycle_cache_data``, and one word from the repair runs on. In every run a
context yields after 1 op while another line waits (YIELD_OPS of 1).
With the admission limits ENABLE is set throughout, and the classes have
the same CLASS and LINES limits. The cycle runs use
``WB_DELAY`` = 1, a watermark of 1 free buffer (a dirty line is written back
at once, and an idle line early, when no buffer is free), a read latency of
1 cycle (2 in ``cycle_cache`` and ``cycle_cache_progress``), a write latency
of 2 cycles, the 3-cycle decoder and the 3-cycle FP adder. The second line of
the cycle runs sees a subset of the request and fill kinds (section 3.3).

These are the smallest sizes at which requests collide on a line and lines
collide on the tracker, the buffers, the context and the write-pending
table. In the cycle model two slots are needed for an IDLE write-back, which
waits for two free slots as in the RTL, and one slot is needed for a context
end to find the table full with two lines, so ``cycle_wp_full`` lets an IDLE
write-back go with one free slot (section 3.2). In the message model line A
never holds two slots, and the other lines fill the table, so one slot is
enough. A write latency of 1 cycle hides the write-pending table from every
request (section 5.1), and 2 is the smallest that does not.

Larger sizes were tried and cut back, each after about five minutes without
a verdict: line A of the message model with three requests together with the
other lines, the cycle model with values on both lines or with three
requests, and the cycle model with two contexts and values. With the
write-pending table two more runs were cut. ``msg_lines`` with two
write-pending slots (the other lines holding any of them) ended in 294 s on
the loaded host, and was cut to one slot. ``cycle`` with reads and full
writes on the second line (1,476,848 states) ended in 228 s under a load
average near 50 and ran out of its 300 s under a load average near 85, so
its second line now sees partial writes of word 0 and adds only. The other
cycle runs keep reads and full writes on the second line.

The cache runs are the smallest at which a retained line meets a new read of
its line, an enable write, a write-back or retain write in the encoder and,
in the cycle model, the other line taking its entry. One entry for two lines
is the smallest cache in which one line replaces the other. Reads of 2 cycles
are the shortest at which a served codeword meets a read data return,
because one read is looked up per cycle (section 3.4). The cycle model with
the cache was cut three times, each run stopped without a verdict: at the
sizes of ``cycle`` with reads of 2 cycles (more than 1.6 million states in
300 s), with one write-pending slot and no FP adds (more than 800,000 states
in 300 s with reads of 1 cycle and in 420 s with 2), and with ENABLE set
throughout, two words and only clean or corrected fills (more than 820,000
states in 420 s). Its checks are therefore split over three runs.
``cycle_cache`` keeps every request and fill kind on the first line and
ENABLE writes, without values. ``cycle_cache_data`` keeps values on one word
of the first line, with the kinds of the second line on both lines.
``cycle_cache_progress`` checks the progress bound. These runs were made with
two verifier threads under a load average between 35 and 80 on 8 cores.

The repair runs add a stored DRAM fault to line A (the first line). Both
keep one word, which is enough for a repaired line to differ from a faulty
one. The first ``cycle_repair`` run, with every request and fill kind on the
first line, passed 400,000 states without a verdict in six minutes under a
load average near 50. Without full writes and corrected fills on that line,
and with a fault only while the line has no entry and no read, the run
ended in 258 s (299,974 states) alone and ran out of its limit beside other
runs. The first line now sees reads, adds and scrubs only, no UE on a single
returned codeword, and a fault strikes only while the cache holds the line
and the line has no tracker entry and no read (section 3.5).

The vector runs are the smallest at which a vector add meets the limit with
an op of its own line holding the store entry, a queued write finds the
store full, and a vector add finds the store full below the limit. The cycle
runs hold one line because two did not end in time. With two lines (the
second with partial writes and adds) and the first without reads, scrubs and
corrected fills, the progress run ended after 449 s with 119,597 states
under a load average near 150 on 8 cores, and the run with values was
stopped after seven minutes without a verdict. The first line keeps every
kind that takes a store entry or closes a cancel run. One line with 3
requests, 3 pool slots, a store of 3 entries, a limit of 2 and an intake of
2 was stopped after eight minutes without a verdict, both with values and
with the progress bound. A limit of 1 entry in a store of 2 leaves one entry
to the writes, which stands for the 96 of 128 entries of the specification.
A message model run with three requests and an intake of 2 passed 3,250,000
states in 300 s without a verdict, and the run with the other lines holding
store entries (``msg_lines`` sizes, one word) passed 4,000,000 states in
300 s without a verdict, so ``msg_vector`` holds line A alone (section 2.6).

The admission runs are the smallest at which a class's head is refused for
a resource while the oldest atomic of the other class can go. The store and
vector limit of the vector runs give the refusal of a vector add at the
limit, and the second line of ``cycle_admit_lines`` and the entries of other
lines in ``msg_admit_lines`` give the refusals for a buffer and for LINES.
Two requesters with REQ limits of 2 are the fewest with which a class write
meets atomics outstanding. Larger sizes were cut, each after it ran past
five minutes without a verdict under load averages between 60 and 220 on
8 cores, which other jobs on the host gave. The first ``cycle_admit_progress``
(two lines with vector adds, REQ limits of 2 and class writes) passed
410,000 states in 229 s with 113,000 states queued. ``msg_admit`` with adds
and vector adds from both requesters, REQ limits of 2, class writes and
entries of other lines passed 3,200,000 states in 272 s with 600,000
queued. Without class writes, with a REQ limit of 1 for class 0 and
without the entries of other lines it passed 820,000 states in 561 s.
With vector adds from requester 1 only it explored 1,026,653 states in
508 s with no error and every cover hit, and its liveness check was
stopped after four more minutes with 932,729 of its 1,026,653 constraints
still open, so the run now takes an upstream that follows the admit bits.
``msg_admit_lines`` with entries of other lines held by both classes passed
820,000 states in 729 s. ``cycle_admit`` and ``cycle_admit_progress`` with
adds and vector adds from both requesters were stopped after about 14
minutes without a verdict, and ``cycle_admit_lines`` with every kind of
``cycle_vector`` on its first line after 20 minutes. The runs now take
vector adds from requester 1 and adds from requester 0 (``KIND_BY_SRC``),
``cycle_admit_lines`` takes atomics only on its first line, and only
``cycle_admit`` has class writes.

2 Message Model
===============

2.1 Contents
------------

The model holds the parts listed below.

=====================  =======================================================
Part                   Model
=====================  =======================================================
Requests               AXI read, partial write of one word, full write, add
                       on word 0, scrub. A request takes the lowest free
                       request number.
Tracker entry          States Miss (FREE), FILL, READY, RUN, IDLE, WB_WAIT
                       and REREAD, the queue, a lone read, buffer, byte-valid
                       mask, full write flag, poison, dirty and corrected
                       flags, and the write-pending slot of a line in WB_WAIT
Write-pending table    Slots holding a line of A or of another line, taken
                       at the write-back decision (the lowest free slot for a
                       context end, the highest for an IDLE line) and freed
                       by the write completion of that slot
Accept                 One request at a time, with the stalls for a pool
                       slot and a buffer. Immediate merges during FILL with
                       an empty queue and into an IDLE line. A full write
                       that misses goes to IDLE with no read. A request that
                       finds its line in the write-pending table takes the
                       entry in WB_WAIT with its op queued and no buffer. A
                       full write cancels the queued partial writes back to
                       the last read, atomic or scrub.
Sequencer              One context. Issue in queue order, strict mode (one
                       op, then the end), yield after 1 op while another line
                       waits.
End of a context       A request to the tracker, which decides and may
                       refuse it (DR-2). A dirty context does not end while
                       the table is full. Release, write-back (the entry is
                       freed, or stays in WB_WAIT on the slot when ops are
                       queued), save as IDLE, save as READY for a yield,
                       release to REREAD when no buffer is free for a save.
                       The buffer is released as the line enters a context.
Corrected lone read    With demand scrub the line goes to a free context,
                       else to a free buffer as IDLE, else to REREAD
DRAM and scheduler     One line. Read commands carry the entry (the line),
                       write commands carry the slot. Read data returns that
                       are CLEAN, CORRECTED, UE or (for a line stored with
                       the poison pattern) POISON, write completions by slot
Other lines            The buffers, pool slots, context and write-pending
                       slots they hold, taken and given back in any order,
                       and whether one is waiting for a context
=====================  =======================================================

Every step is a separate rule, so all interleavings of accepts, returns,
context steps and tracker decisions are explored. The rules that receive a
read data return, a write completion and an end request fire on the message
alone and give an error in any state that does not expect it: a read data
return for an entry not in FILL, a completion for a free slot or for a slot
that holds another line, a completion for a line whose entry is in a state
other than WB_WAIT on that slot or free, and an end request for a line that
is not running in that context.

Timing choices are free. A dirty line that ends in folding mode with a buffer
free may be saved as IDLE or written back at once, which stands for every
``WB_DELAY`` value and watermark. An idle line may be written back at any
time while a slot is free. MODE.STRICT is chosen afresh at every context
load and MODE.DEMAND_SCRUB at every fill, since the specification samples
them there.

2.2 Reference and values
------------------------

The reference memory keeps, for each line, the state after every request
already applied, and the requests accepted after them in acceptance order. A
request's answer is checked against the reference line with every request
ahead of it applied. A fill decides the poison of its line, and the
reference places that poison ahead of every request since the line last
left the engine, which is the residency rule of the Interface Specification,
section 6.4.

A word value is a number modulo 4. An add adds 1, and a write of request r
sets r+1. DRAM keeps no value of its own. It holds a flag that says whether
it holds the reference line, which a write completion sets and a change of
the reference line while the line is held clears. A read of a line whose flag
is clear is an error. When a line is quiet (no request, no DRAM operation),
the reference value goes back to 0. These abstractions keep the checks and
remove old values from the state.

2.3 Left out
------------

The message model leaves out:

* more than one line in full (every other line is seen only through the
  resources it holds, and takes the lowest free write-pending slot),
* scheduler credits, the write-out slots and a full atomic response queue
  (a write command leaves in the cycle of its decision),
* the two free slots that an IDLE write-back waits for in the RTL, which
  matter only when two write-backs are decided in one cycle,
* the AXI front end, the reorder buffer and the write data store,
* tracker entry exhaustion and entry indices (every line has its own entry,
  so a read id is the line),
* atomics other than add, failed compare-and-swap and FP adds,
* the ERROR mode of MODE.UE_ERROR, which changes a status only,
* marks (a correction on a marked device is a CLEAN fill), error events and
  reset.

2.4 Retained line cache
-----------------------

With ``CACHE`` set, the model holds the retained line cache of the Interface
Specification, section 14, for line A. The parts are listed below.

=====================  =======================================================
Part                   Model
=====================  =======================================================
Entry                  Valid bit, value and poison of the codeword retained
                       for line A. While ENABLE is set, another line can take
                       the entry at any time, which invalidates it.
RETAIN_CTRL.ENABLE     Set and cleared at any time. A clear invalidates the
                       entry.
Hot residency          A context turn that issued an op other than a scrub
                       is hot or not as it ends, which stands for every
                       MIN_OPS from 1 up. A residency is hot when one of its
                       turns was.
Encoder                Every write-back passes its codeword to the encoder.
                       A clean hot residency that ends with ENABLE set, an
                       empty queue and no poison passes a retain write. The
                       codeword leaves the encoder at any later step, and
                       before the completion of its write. A second codeword
                       of the line pushes the first one out ahead of it. A
                       retain write can be dropped until it leaves.
Cache write            ENABLE is tested as the codeword leaves the encoder.
                       The entry of a line that the cache holds is
                       overwritten, and an absent line is allocated when its
                       residency was hot.
Lookup                 A read command waits for its lookup, which comes after
                       the codeword of the line's last residency has left the
                       encoder (Interface Specification, section 14.3). With
                       ENABLE set and the entry valid, a read other than a
                       patrol read is served. It takes no DRAM read, and its
                       read data return is CLEAN, or POISON for a poisoned
                       codeword. Every other read goes to DRAM.
=====================  =======================================================

The entry keeps the value of its codeword. When a quiet line goes back to
the initial value (section 2.2), the entry moves by the same amount, so an
entry that differs from the reference stays different. A served codeword is
checked as the entry is read, because the reference line cannot change
before the fill. A patrol read is the first read of an entry that a scrub
request created (M19).

With the cache the message model also leaves out:

* the entries of other lines and the order of replacement (another line
  takes the entry at any time),
* the cycle timing of the cache: the wait of a served codeword at the
  decoder input, the lookup beside a write of its entry and the store read
  (section 3.4),
* MIN_OPS of 0 (M20), the lookup and hit counters and the observation point,
* DRAM device faults under a retained line (Interface Specification,
  section 14.4), except in ``msg_repair`` (section 2.5).

2.5 Repair of a retained line
-----------------------------

With ``FAULTS`` set, DRAM can hold a stored fault of line A, which makes
every DRAM read of the line decode UE until the next write of the line
completes. A fault can strike at any step, also after a repair. It is found
when a patrol read meets it while ENABLE is set and the cache holds the line.

With ``RULE_PATROL_REPAIR`` (RP-1) set, a patrol read that decodes UE while
the cache holds its line takes the retained codeword in place of the fill.
The line is then not poisoned (or poisoned when the retained codeword is the
poison pattern), and it is dirty, so that the residency ends with a
write-back. That write-back is the one DRAM operation of the line after the
read, takes a write-pending slot like any write-back and carries the
retained data with the effect of the ops queued behind the scrub. The
write completion clears the fault. Whether the cache holds the line is
decided at the fill. The error event of the UE fill is not modelled.

The data check has two parts. The retained codeword taken by a repair must
equal the reference line and carry the poison of the last DRAM write. A read
that is not a patrol read must never decode a fault that was found, because
the reference line is the line as last written and the engine had it. A
patrol read may still meet a fault that was not found, and a demand read may
meet one that struck after the last patrol read, which are DRAM failures that
the reference takes as the fill's poison.

Without RP-1 the patrol read is poisoned and released as before, the found
fault stays in DRAM and the entry stays valid. Reads served from the entry
return the line, and the first read after the entry is lost goes to DRAM and
decodes the fault (section 6.3).

2.6 Vector adds and the write data store
----------------------------------------

With ``VECTOR`` set, the message model holds a vector add, the write data
store and the limit of the vector adds. The parts are listed below.

=====================  =======================================================
Part                   Model
=====================  =======================================================
Vector add             Adds 1 to every word of the line unless it is
                       poisoned. Answered with its status only (POISON on a
                       poisoned line, the line unchanged and not dirty). It
                       never merges at acceptance, takes a pool slot, ends a
                       run of partial writes that a later full write cancels,
                       and runs on its own fill in strict mode as any atomic.
Write data store       ``STORE`` entries. A queued partial or full write
                       takes one at acceptance and frees it at issue, also
                       when it is skipped as cancelled. A vector add takes
                       one at acceptance and frees it as it retires.
Vector limit           A counter of the entries held by vector adds. A vector
                       add stalls while the counter is at ``VEC_MAX`` or no
                       store entry is free.
Atomic intake          A FIFO of ``INTAKE`` atomics (adds and vector adds)
                       filled by the atomic port at any step while it has
                       room. Only its head can be accepted, so a stalled
                       vector add holds every atomic behind it, and a full
                       intake holds the port. AXI reads, writes and scrubs
                       are accepted in any order beside it.
Stall rule             With ``RULE_VEC_LEFT_OUT`` set (VL-1) a stalled vector
                       add holds back nothing outside the intake. With the
                       rule false it stays presented to the tracker while it
                       stalls, and no release, write-back, save or re-read
                       of its line is granted meanwhile.
=====================  =======================================================

The liveness property needs the intake empty as well as every request
answered (section 4). The message model leaves out, besides section 2.3:

* the other lines, which with the store and the limit did not end within the
  time limit (section 1.1), so the store entries and the limit are held only
  by the ops of line A,
* the cycle in which the RTL presents a stalled vector add before its source
  waits, which the cycle model holds (section 3.6, M34),
* the lanes of a vector add and its adder latency (the add lands at issue),
* a second pipeline and the atomic response channel.

2.7 Requester admission limits
------------------------------

With ``ADMIT`` set, the message model holds the requester classes, the class
intakes and the admission of the atomic port of the Interface
Specification, section 17, for one pipeline, beside the vector adds of
section 2.6. ENABLE is set throughout. The parts are listed below.

=====================  =======================================================
Part                   Model
=====================  =======================================================
Requesters             ``SRCS`` requesters (2). Requester 0 is of class 0 and
                       requester 1 of class 1. With ``MOVER`` a class write
                       moves requester 1 to the other class at any step at
                       which it has nothing outstanding.
Counts                 Outstanding atomics of each requester and each class,
                       raised at admission and lowered at the atomic answer
                       under the class of the admission
Admission              The port presents a request of any requester at any
                       step while its input register is empty. With the admit
                       bit high (a free place in the class intake, counts
                       below ``REQ_LIMIT0`` or ``REQ_LIMIT1`` and
                       ``CLASS_LIMIT``) the request enters the intake of its
                       requester's effective class. With the bit low it waits
                       in the input register, the port takes nothing else, and
                       it is admitted at any step after its bit is high. With
                       ``FOLLOW`` the port presents only requesters whose bit
                       is high.
Class intakes          One FIFO of ``INTAKE`` atomics per class. The head of
                       each can be accepted on its own, so a head that is
                       refused never holds the other class.
LINES limit            Every entry records the class of the atomic that
                       allocated it. With ``OTHER_ENTRIES`` class 1 also
                       holds entries of other lines, taken and freed at any
                       step. An atomic that would allocate the entry of line
                       A while its class holds ``LINES_LIMIT`` entries is
                       refused.
Stall rule             VL-1 per class. A vector add that can take no store
                       entry holds back nothing outside its own intake.
=====================  =======================================================

Three rules are behind constants. ``RULE_CLASS_INTAKES`` false puts both
classes into intake 0, of ``2 * INTAKE`` places, as the single atomic intake
of release 1.3 did. ``RULE_VL1_PER_CLASS`` false lets a stalled vector add at
the head of either intake hold back both, as VL-1 held back the whole atomic
source of release 1.3. ``RULE_CLASS_AT_ZERO`` false lets a class write move a
requester at any step, also with atomics outstanding.

Each requester numbers its admitted atomics from the oldest one still
waiting for the tracker, and the accept of any other than number 0 is an
error. The message model has no cycles, so the isolation of the classes is
checked as an invariant: whenever the oldest atomic of a class fits the
resources of the tracker (request number, pool slot, buffer, store entry,
vector limit and LINES), the head of its intake can be accepted, so the
atomic waits only for atomics ahead of it that can go. The liveness
property also needs the intakes and the input register empty.

Two runs split the part, because one run with both ended past five minutes
(section 1.1). ``msg_admit`` holds vector adds of requester 1 with a REQ
limit of 2, so that one can wait at the store limit while another holds the
limit, adds of requester 0 and no entries of other lines. Its upstream
presents only requesters whose admit bit is high (``FOLLOW``), so nothing
waits in the input register. ``msg_admit_lines`` holds adds only, REQ
limits of 1, the input register and the entries of other lines, so that an
atomic of line A is refused by LINES while its class holds another line.

With the admission limits the message model leaves out, besides sections
2.3 and 2.6:

* fenced classes and the DECERR answers of REQ or CLASS 0, illegal requests
  and the DECERR queue,
* writes of the limits and of ENABLE, and the cycle by which the admit
  vector lags the counts (a bit is taken from the state of its step),
* the second pipeline, whose class intakes ROOM also needs,
* class writes in ``msg_admit`` and ``msg_admit_lines`` (``MOVER`` false),
  which only the cycle model checks,
* ADMIT_CTRL.YIELD_OPS other than 1 and its writes.

3 Cycle Model
=============

3.1 Cycle map
-------------

One rule is one clock cycle. Its inputs are the request accepted in the
cycle (or none), the kind of a fill that leaves the decoder, and the values
of MODE.STRICT and MODE.DEMAND_SCRUB as sampled in the cycle. A request that
would stall is not offered, which is the same as its source holding it. The
timing of the model is listed below, with cycle *a* the accept and *f* the
read data return.

======================  ======================================================
Event                   Cycle
======================  ======================================================
Accept                  *a*, at most one per cycle
Read command            *a* for a miss, read data return at *a* + 1
Decoder                 Codeword in at *f*, out at *f* + 3
Buffer read for the     *f* + 2, so the merged line is ready at *f* + 3
fill merge
Line in a context       From *f* + 4 after a fill, or from the cycle after a
                        READY line is picked, and it may issue from then on
Enqueue seen by a       *a* + 1 (forwarding)
draining context
Integer op              Takes effect in its issue cycle (ALU result forwarded)
FP add                  Issued at *t*, result in the line at the end of
                        *t* + 2, a dependent op issues at *t* + 3
End request             From the state at the start of the cycle, granted or
                        refused in the same cycle
Write-back decision     Slot taken, entry freed or left in WB_WAIT, write
                        command sent, all in the cycle of the decision *w*
Write completion        *w* + 2. The slot is free from *w* + 3, and an entry
                        in WB_WAIT on it is in REREAD from *w* + 3
Re-read                 The cycle after REREAD is entered, or later when no
                        buffer is free or a request for the line is presented
======================  ======================================================

3.2 Tables and decisions
------------------------

Every decision of a cycle is taken from the state at the start of the cycle.
Two paths inside a cycle are modelled. The accept of a line refuses a
release, write-back, save or re-read of the same line in that cycle (DR-2),
and a lone read's fill sees the accept of its line in that cycle (R4).

* One end or idle write-back request reaches the tracker per cycle, contexts
  first, then idle lines.
* A dirty context end waits while no write-pending slot is free, whether it
  would be saved or written back, and takes the lowest free slot. An IDLE
  write-back waits for ``WP_IDLE`` free slots (2, and 1 in
  ``cycle_wp_full``) and takes the highest.
* An accept stalls in the cycle in which a write of its line completes, both
  for an entry in WB_WAIT and for a line in the write-pending table with no
  entry (R6).
* A completion wakes the entry that was in WB_WAIT on its slot at the start
  of the cycle, with the queue as it stands after the accept of the cycle.
* Buffers go first to a save, then to a REREAD line, then to the accept,
  which stalls when a save or re-read of the cycle needs the last buffer.
  A corrected lone read with no free context takes a buffer left after
  these, else goes to REREAD.
* READY lines wait in a first-in first-out ready list.
* A context issues in queue order. An op whose bytes overlap an FP add in
  flight waits (reads, full writes, adds, and partial writes of the same
  word). A partial write of another word and a scrub pass it.
* A context ends only with its queue empty and its ops retired (DR-3), or
  for strict mode or a yield, also with its ops retired.
* An idle line is due for write-back after ``WB_DELAY`` idle cycles, in the
  cycle ``WB_DELAY`` + 1 after its save, or at once when no buffer is free at
  the start of a cycle. A write merged into it restarts the count.
* Free contexts go to the ready list first, then to a fill leaving the
  decoder. A fill that finds no context waits as READY with ops queued, as
  IDLE when dirty with an empty queue, and is released when clean with an
  empty queue.
* One read data return per cycle, so the decoder outputs at most one line
  per cycle.

The tables are the tracker entries, the write-pending slots, the write
commands by slot, the pool queues, the ready list, the contexts with their FP
add in flight, the buffers with byte-valid masks and the reads in flight.

The slot order (lowest for a context end, highest for an IDLE write-back,
two free slots for the latter) is taken from the RTL of the write-pending
table (``rtl/pipe/snd_wr_pending.v``). The wait of a dirty end for a slot, the
REREAD wait beside a presented request and the stall beside a completion of
the line are taken from the hazard tracker RTL
(``rtl/pipe/snd_hazard_tracker.v``), where the documents leave them open or
state them in words only.

3.3 Left out
------------

The cycle model leaves out what the message model leaves out (except the two
free slots of an IDLE write-back), and also:

* values on the second line (its values stay 0), which also sees only
  reads, partial writes of word 0, full writes and adds, with clean or
  corrected fills, and in ``cycle`` only the partial writes and adds,
* the pool's linked lists, its next-pointer reads and the op queue of a
  context (an enqueue is seen one cycle later, which is what forwarding
  gives),
* bank conflicts of the line buffer and the pool memories,
* the context reserved as a codeword enters the decoder (a context is taken
  as the line leaves it), the stall of a request for a line that the READY
  picker loads, and the stall of an accept beside a fill of its entry (the
  model lets the fill see the accept instead, R4),
* a context end and an IDLE write-back decided in the same cycle,
* more than one context together with values or with a waiting line (two
  contexts run in ``cycle_contexts`` only, without values, and never yield),
* read latencies above 1 cycle (2 in ``cycle_cache`` and
  ``cycle_cache_progress``), write latencies other than 2 cycles and
  variable DRAM latency.

3.4 Retained line cache
-----------------------

With ``CACHE`` set, the cycle model holds a retained line cache of ``WAYS``
entries (1 in the runs) for both lines, with a tag, a valid bit and an age
per entry for the least recently used order, and a store. The inputs of a
cycle also hold a write of RETAIN_CTRL.ENABLE and whether a context turn that
ends in the cycle is hot, which it can be once it issued an op other than a
scrub. The timing is listed below, with cycle *l* the lookup and *w* the
decision of a write-back or of a clean end.

======================  ======================================================
Event                   Cycle
======================  ======================================================
Lookup                  The cycle in which the tracker issues the read (*a*
                        for a miss, or the re-read cycle). One read is looked
                        up per cycle, in the order issued, and none in a cycle
                        in which a served codeword waits.
Store read              *l* + 1
Served codeword into    *l* + 1, or the first later cycle with no read data
the decoder             return. The tracker sees it as a read data return.
Encoder output and      *w* + 1 for a write-back or a retain write. ENABLE
cache write             is tested in that cycle.
ENABLE write            Takes effect at the end of its cycle. A clear
                        invalidates every entry then, and the store of a
                        read looked up in that cycle is still read.
======================  ======================================================

A lookup that hits an entry written in the same cycle misses, and the read
goes to DRAM (Interface Specification, section 14.2). The write is seen by
the store read of the next cycle, so without the rule the read would take
the codeword that replaced its own (R7). An allocation never takes the entry
whose store is read in the same cycle, because the RAM wrapper does not
define a read and a write of one address in one cycle (Design document,
section 7). With one entry the allocation is skipped (R8, M24). A write into
the cache allocates the invalid entry of lowest index, else the least
recently used, and a hit and a write each count as a use.

The store keeps no value. As for DRAM, it keeps whether its codeword is the
reference line, which a change of the reference line clears, and it keeps
the line of its codeword, which is checked against the tag when the store is
read. A codeword written into the store is the reference line when it equals
the reference at the end of its cycle.

The cache runs leave out, besides what section 3.3 lists:

* FP adds, which no rule of the cache depends on,
* values in ``cycle_cache`` and ``cycle_cache_progress``, and in
  ``cycle_cache_data`` the second word, UE and POISON fills, scrubs, partial
  writes of word 1 and ENABLE writes (section 1.1),
* a third line and read latencies other than 1 and 2 cycles, which a served
  codeword needs to wait more than one cycle (section 5.2),
* reset, the lookup and hit counters and the observation point.

3.5 Repair of a retained line
-----------------------------

With ``FAULTS`` set, the first line can hold a stored fault as in section
2.5. A fault strikes between two cycles while the cache holds the line and
the line has no tracker entry and no read waiting or in flight, so it never
changes a read already sent. A read from DRAM then decodes UE, and a served
read decodes as before. A fault of a line that is not retained is never
repaired and its reads are poisoned as without the cache, which the message
model checks. The patrol flag of a read is taken at its lookup and kept to
the decoder output.

The repair is decided in the decoder output cycle of a patrol read that
decodes UE. The cache holds the line when ENABLE is set and a tag matches at
the start of that cycle, and the store entry is read in that cycle. The
retained codeword then replaces the fill in the merge, the line is dirty and
its poison is that of the codeword. The timing is listed below, with *f* the
read data return of the patrol read.

======================  ======================================================
Event                   Cycle
======================  ======================================================
Tag compare and store   *f* + 3, the decoder output cycle
read for the repair
Merged line             *f* + 3, with the retained codeword in place of the
                        fill data. The entry is READY, or enters a free
                        context at *f* + 4, as after any fill.
Write-back              When the residency ends, as for any dirty line. A
                        dirty end waits for a free write-pending slot.
Fault cleared           At the write completion
======================  ======================================================

An allocation never takes the entry whose store is read for a repair in the
same cycle (the rule R8 of a served read, which the model applies to both).
The write-through of the line itself cannot fall in that cycle, because the
patrol read was looked up after the line's last codeword left the encoder.
A served read whose store read falls in the repair cycle would need a second
read of the store. The model flags that as an error, which the cache of one
entry never reaches (section 5.3).

``cycle_repair`` leaves out, besides sections 3.3 and 3.4, partial and full
writes, corrected fills and UE on one returned codeword on the first line,
scrubs,
reads and full writes on the second line, a fault that strikes while a read
of the line is in flight or while the line is not retained, ENABLE writes
and the wait of a served codeword behind a read data return (reads of 1
cycle).

3.6 Vector adds and the write data store
----------------------------------------

With ``VECTOR`` set, the cycle model holds the vector add, the store, the
limit and the atomic intake of section 2.6, cycle by cycle. The atomic port
fills the intake between two cycles. The timing is listed below.

======================  ======================================================
Event                   Cycle
======================  ======================================================
Accept                  The head of the intake, in a cycle with no other
                        accept. A cycle with no accept is not allowed while
                        the head can be accepted.
Store entry and         Taken at the accept, by a vector add and by a write
counter                 that queues
Vector add issue        Like an FP add. The result lands at the end of the
                        third cycle, and every later op of the line waits
                        for it (a scrub too).
Retirement              The result cycle. The store entry and the counter
                        are free from the next cycle.
Queued write issue      The store entry is free from the next cycle, also
                        for a skipped cancelled write.
Stalled vector add      Presented in the first cycle with no other accept.
                        The atomic source waits from the next cycle.
End of the wait         The first cycle that starts with an entry free for
                        the head, freed by a retirement or a queued write
======================  ======================================================

A vector add at the head of the intake stalls while the counter is at
``VEC_MAX`` or no store entry is free. With ``RULE_VEC_LEFT_OUT`` set (VL-1)
the model takes the rule of the source arbiter in the Line pipeline document
(section 2.1). The stalled head is presented once, and in that cycle the
tracker refuses a release, write-back or save of its line (DR-2) and holds
its re-read, as for any request presented for the line (section 3.2). The
atomic source then waits (``vec_wait``) and is not presented until its wait
ends. A head that still cannot take an entry then, because a write accepted
in that cycle took it, is presented once more and waits again. With the
rule false the stalled head is presented in every cycle with no other
accept.

The vector runs leave out, besides section 3.3, a second line (so buffers,
the context and the write-pending slot are never taken by another line),
reads, scrubs and corrected fills, FP adds, the lanes and the pool slot and
store reads of the head op during a fill (the op enters the adder in the
cycle its line reaches the context in both), a second pipeline and the
atomic response channel, and a store and limit at their full sizes (128 and
96). The message model holds reads and scrubs beside vector adds
(``msg_vector``).

3.7 Requester admission limits
------------------------------

With ``ADMIT`` set, the cycle model holds the requesters, counts, admission,
class intakes and LINES limit of section 2.7 cycle by cycle, with one line
or two. Requester 1 can change class while it has nothing outstanding
(``MOVER``).
The timing is listed below.

======================  ======================================================
Event                   Cycle
======================  ======================================================
Handshake and           Between two cycles, as the port fills the intakes. An
admission               admitted atomic is in its class intake in the next
                        cycle.
Held request            Checked again at the end of every cycle against the
                        counts and intakes of that point, and admitted for
                        the next cycle when its bit is high
Grant of the atomic     One class intake per cycle, round-robin from the class
source                  after the last one granted. An intake takes part when
                        its head can be accepted, or is a stalled vector add
                        not yet presented.
Refused head            Its intake is skipped in that cycle, and the other
                        class is granted. No presentation is modelled, as for
                        any stall of section 3.1.
Stalled vector add      Presented in the first cycle in which its intake is
                        granted and nothing else is accepted. That intake
                        waits from the next cycle until an entry is free for
                        its head (VL-1 per class), and the other goes on.
LINES limit             Checked at the accept against the entries held at the
                        start of the cycle. An entry freed in a cycle counts
                        from the next.
Intake place            Free for an admission from the end of the cycle of
                        the accept
Counts                  Lowered in the cycle of the atomic answer
======================  ======================================================

The intake granted in a cycle with no other accept must be accepted when its
head can be, as in section 3.6. A cycle may still accept an AXI request or a
scrub instead, because the model does not hold the round-robin of the
tracker's four sources.

With ``CLASS_CHECK`` set, a counter of each class counts the cycles in a row
in which the oldest atomic of the class fits the resources at the start of
the cycle (its LINES limit included) and is not accepted. A cycle in which an
AXI request or a scrub is accepted is not counted and does not end the run.
The counter must stay within ``CLASS_BOUND``. With the class intakes the
wait is one turn of the other class, so the runs take a bound of 1.

``cycle_admit`` and ``cycle_admit_progress`` hold one line with the kinds
of ``cycle_vector`` (partial writes of word 0, full writes, adds and vector
adds, no corrected fills), 1 buffer, 1 context, 1 write-pending slot, a
store of 2 entries and a vector limit of 1. Requester 0 sends adds and
requester 1 vector adds (``KIND_BY_SRC``). ``cycle_admit`` keeps values,
class writes and REQ limits of 2. ``cycle_admit_progress`` has no values
and fixed classes, REQ limits of 1 for class 0 and 2 for class 1, and
checks the progress bound and the class bound. ``cycle_admit_lines`` holds
two lines, atomics only on the first and partial writes of word 0 and adds
on the second, adds only, fixed classes and REQ limits of 1, so that a head
is refused for the buffer or for LINES, and checks both bounds.

The admission runs leave out, besides sections 3.3 and 3.6:

* fenced classes, DECERR answers and the DECERR queue, and writes of the
  limits and of ENABLE,
* the second pipeline, the response channel and the registered pulse that
  gives an intake place back in the second cycle after the accept,
* the round-robin of the tracker's sources (section 3.1 above),
* a third line, more than two classes and intakes of more than 1 place,
* ADMIT_CTRL.YIELD_OPS other than 1 and its writes.

4 Properties
============

The properties below are checked in every run that has the part they need.
An assertion fires inside the step that breaks it, an invariant is checked
in every state, and a cover must be hit at least once.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Check
     - Runs
   * - At most one DRAM operation per line
     - Assertion at every read and write command, invariants that a line
       never has both in flight, that a read is in flight only in FILL, and
       that a line with a write in flight has no entry or one in WB_WAIT on
       that write's slot, which reads nothing
     - all
   * - Write ids
     - Assertion that a write command takes a free slot whose id has no
       write outstanding, invariants that a line holds at most one slot and
       that the busy slots are exactly the write commands outstanding, with
       the same lines. Cover that a read and a write carry the same id at
       once.
     - all (the cover in all but ``msg_line``)
   * - Answers equal the reference
     - Assertion at every read answer (data and poison) and atomic answer
       (old value and status), against the reference line with every
       request ahead of it applied
     - all with data
   * - Written lines equal the reference
     - Assertion at every write command (data and poison), invariants that
       the working line of a context and a line saved in a buffer equal the
       reference, error when a fill reads a line whose DRAM copy is stale
     - all with data
   * - Exactly one answer per request, nothing lost or duplicated
     - Assertion against a second answer, invariant that every accepted
       request not yet applied is held in exactly one place (a queue, the
       lone read of an entry or an FP add in flight), no request queued
       twice, no entry freed with a queued op, pool and buffer counts
     - all
   * - Poison survives partial writes and atomics, only a full write clears
       it
     - Part of the answer and write checks. The reference clears poison
       only on a full write.
     - all with data
   * - Unexpected messages
     - Error when a read data return, write completion or end request finds
       a state that does not expect it (section 2.1)
     - all
   * - No deadlock, every request answered
     - Message model: Rumur liveness property that from every state a state
       with no request in flight can be reached, and Rumur's deadlock check.
       Cycle model: a counter of consecutive cycles with a request in flight
       and none applied or answered, asserted to stay within a bound
     - all
   * - A served read returns the line as DRAM holds it and as the engine
       last wrote it
     - Message model: error when the entry read by a lookup differs from the
       reference line, or its poison from that of DRAM. Cycle model: error
       when the store read holds the codeword of another line, a line that
       is not the reference or a poison unlike that of DRAM, and when the
       store entry is written in the cycle it is read
     - cache runs (the reference line in those with data)
   * - Every retained codeword is the one DRAM holds
     - Invariant that a valid entry of a line with no tracker entry, no
       write in flight and no codeword in the encoder holds the line and
       poison of DRAM (Interface Specification, section 14.1)
     - cache runs
   * - No entry valid while ENABLE is clear
     - Invariant (Interface Specification, section 14.3)
     - ``msg_cache``, ``cycle_cache``
   * - Encoder order
     - Cycle model: assertion that no read is looked up while a codeword of
       its line is still to leave the encoder, and invariant that a line has
       at most one read in flight (waiting for its lookup, at DRAM, served or
       in the decoder). The message model takes the order as given.
     - cycle cache runs
   * - Wait of a served codeword
     - Invariant that a served codeword has waited no more cycles than
       there were DRAM reads outstanding in its lookup cycle (Interface
       Specification, section 14.2)
     - ``cycle_cache``, ``cycle_cache_progress``
   * - A repaired line is the line as last written
     - Error when the retained codeword taken by a repair is not the
       reference line or its poison is not that of the last DRAM write
       (cycle model: also a codeword of another line), and when a read other
       than a patrol read decodes a fault that a patrol read found under the
       retained line (section 2.5). Error when the store entry is read for a
       repair and written, or read for a served read, in the same cycle.
     - repair runs
   * - Write data store and vector limit
     - Invariants that the free store entries and those held by accepted
       ops not yet applied add up to the store, that the counter equals the
       vector adds in flight and never passes ``VEC_MAX``, and that every
       vector add in flight holds an entry. Assertions at every entry taken.
       Answers of vector adds (status) against the reference.
     - vector runs
   * - No deadlock with the intake
     - Message model: the liveness property also needs the intake empty.
       Cycle model: the progress bound counts the cycles in which a request
       is in flight or waits in the intake, and an accept from the intake is
       progress.
     - ``msg_vector``, ``cycle_vector_progress``
   * - Wait of the atomic source
     - Cycle model: invariant that the atomic source waits only while the
       head of the intake is a vector add that can take no entry. Covers in
       both models of a stall with the store full below the limit and of a
       stalled head whose line re-reads. Cycle model: covers of a grant and
       a re-read held in the presentation cycle, and of the wait while the
       line of the head re-reads or runs in a context. Message model: cover
       of a stalled head whose line leaves its context.
     - vector runs
   * - Requester order
     - Error when the tracker accepts an atomic of a requester while an
       older admitted atomic of that requester waits in an intake
       (section 2.7)
     - admission runs (with class writes in ``cycle_admit`` only)
   * - Counts and limits
     - Invariant that the count of every requester and class equals its
       atomics in the intakes and accepted but not answered, assertion that
       no admission finds a count at its limit, invariant that no class holds
       more than ``LINES_LIMIT`` entries and that a class intake holds atomics
       of its class only
     - admission runs
   * - Isolation of the classes
     - Message model: invariant that the oldest atomic of a class that fits
       the resources of the tracker can be accepted next. Cycle model: a
       counter of the cycles in a row in which the oldest atomic of a class
       fits and is not accepted, in cycles with no AXI or scrub accept,
       asserted to stay within ``CLASS_BOUND`` (1). Covers of an accept
       while the other class is refused, waits at the store limit or is at
       its LINES limit, and of a request held at the port for its intake and
       at its REQ or CLASS limit.
     - admission runs
   * - No deadlock with the input register
     - Message model: the liveness property also needs the input register
       empty. Cycle model: the progress bound counts the cycles in which a
       request waits in the input register as well.
     - admission runs

The liveness property of the message model says that the engine can always
finish its requests. It does not say that it will under every schedule. The
progress bound of the cycle model is the stronger check, because the
hardware in it is deterministic: whatever the requests and fills, no more
than 12 cycles (``cycle_progress``), 14 cycles (``cycle_contexts``) or 15
cycles (``cycle_wp_full`` and ``cycle_cache_progress``) in a row pass with a
request in flight and none applied or answered. The same runs with bounds of
11, 13 and 14 fail, so the bounds are tight at these sizes and latencies. The first two are one cycle
above their bounds before the write-pending table, when the models had a
write latency of 1 cycle. ``cycle_vector_progress`` runs with a bound of
20 cycles. Copies of it with lower bounds, run once outside ``make model``,
pass at 12 and fail at 11, where the model without the presentation cycle of
a stalled vector add (section 3.6) passed at 11 and failed at 10. The
admission runs of the cycle model take the progress bound of 20 of the
vector runs and a class bound of 1, and no lower bound was run. Rumur's
liveness check was tried on the cycle model and did not end within five
minutes.

5 Results
=========

The runs below were made on a shared host of 8 cores, every verifier with
two threads and under ``nice``, while other jobs kept the load average
between 12 and 45. The times are wall times of the verifier without its
build, and they vary with the load, by up to a factor of five against
earlier runs of the same model. Two sets of runs are listed:

* ``make model THREADS=2`` on this revision, the full run (column *make
  model*), with the limits of the Makefile, 1,800 s for the eleven runs
  listed with their own limit in section 1 and 300 s for the others,
* each run alone, one at a time by its own target (``make -C model
  THREADS=2 <run>.pass`` under the build folder), column *Alone*. The first
  twelve runs were made on an earlier revision, with the same state counts,
  under a load average between 30 and 65, and with the limit of 1,800 s or,
  where the run passed within it, 300 s. The three vector runs were made on
  this revision beside the full run, with the limit of 300 s.

``cycle_progress`` and ``cycle_contexts`` ran out of 300 s alone with no
verdict, before they had a limit of their own. The Result column is the
verdict of the full run.

==========================  =========  ===========  =====  ==========  ======
Run                         States     Rules fired  Alone  make model  Result
                                                    (s)    (s)
==========================  =========  ===========  =====  ==========  ======
``msg_line``                2,157,343  4,538,783    115    306         passed
``msg_lines``               2,110,488  9,380,752    152    184         passed
``cycle``                   566,571    1,867,010    808    277         passed
``cycle_progress``          380,292    1,295,020    > 300  151         passed
``cycle_contexts``          691,644    2,288,000    > 300  294         passed
``cycle_wp_full``           257,566    809,753      415    103         passed
``msg_cache``               2,019,904  8,464,875    324    94          passed
``cycle_cache``             280,200    2,720,608    600    155         passed
``cycle_cache_data``        449,421    2,360,885    788    177         passed
``cycle_cache_progress``    319,484    1,228,042    691    136         passed
``msg_repair``              688,842    3,095,164    70     31          passed
``cycle_repair``            111,301    401,318      160    39          passed
``msg_vector``              256,361    708,643      10     10          passed
``cycle_vector``            28,632     66,816       6      5           passed
``cycle_vector_progress``   19,074     45,524       3      3           passed
==========================  =========  ===========  =====  ==========  ======

The full run passed all fifteen runs in 2,388 s with their builds, and
``make model`` ended with exit status 0. No run came near its limit. The
slowest, ``msg_line``, took 306 s of its 1,800 s while the load average was
near 44.

The state counts of the first twelve runs equal those of the earlier runs,
because the vector adds and the stall rule are behind constants that those
runs leave false. ``msg_vector`` keeps its 256,361 states, because under the
rule the message model holds back nothing beside a stalled vector add, as
before (M34). ``cycle_vector`` and ``cycle_vector_progress`` grew from
24,177 and 15,409 states with the wait of the atomic source and the
presentation cycle (M33).

``make -C model counterexamples`` runs each model once for every rule of
section 6, with that rule taken out, and passes only when each such run ends
on an error trace. Its results are listed in section 6.3. It was not run in
full on this revision. It took 639 s in all on an earlier revision, before
the repair and vector runs were added, and the counterexample runs of RP-1
were then run one by one and each ended on its error. On this revision the
two runs of VL-1 were run by their own targets with the limit of 300 s, and
each ended on its error within 1 s of search.
``msg_vector-no-RULE_VEC_LEFT_OUT`` ended on Rumur's deadlock check after
8,016 states and ``cycle_vector_progress-no-RULE_VEC_LEFT_OUT`` on the
progress assertion after 8,170 states, 44 s for both with their builds.

The vector runs were also checked against a fault on an earlier revision. A
copy of ``cycle_vector`` in which the ops of a line no longer wait for a
vector add in flight, run once outside ``make model``, ended on the
invariant that the working line of a context equals the reference. With the
progress run of VL-1, this shows that the order and progress checks of the
vector runs see the vector add and the store limit at these sizes.

5.1 Found with the write-pending table
--------------------------------------

The models found the points below while the write-pending table was added.

* A request can meet a pending write only when the write takes 2 cycles or
  more from its decision to its completion. A request for the line in the
  decision cycle holds the decision off (DR-2), and one in the completion
  cycle stalls (R6), so at 1 cycle no request ever takes an entry in WB_WAIT
  on a slot. The first ``cycle`` run missed that cover. A directed test must
  give the write at least two cycles, which the engine always does, since
  its write command leaves after the encoder and the completion comes at
  least one cycle after the command.
* An accept that finds its line in the write-pending table in the cycle its
  write completes must stall, or go straight to REREAD. Taken as it stands,
  it creates an entry in WB_WAIT on a slot that the completion frees in the
  same cycle, and the entry waits for ever (R6). The design states the stall
  and the RTL has it.
* The progress bounds grew by one cycle, because a line now waits out the
  write latency in WB_WAIT before it reads again.
* With one slot, an IDLE line that waits for two free slots is never written
  back, and it holds its buffer until a request for it arrives. The RTL has
  128 slots, so this matters only to a model, which then lets the IDLE
  write-back go with one free slot (``cycle_wp_full``).

No run found a fault in the specification or the RTL.

5.2 Found with the retained line cache
--------------------------------------

The models found the points below while the cache was added. None is a data
fault of the specification at these sizes. The first four were not stated
there when the models found them, and the Interface Specification, sections
14.2 and 14.3, now states each.

* Section 14.2 of the specification sends every patrol read to DRAM and
  refers to section 9.6, which does not define a patrol read. Section 9.4
  calls the source of an error event patrol when the read was issued for a
  scrub request, and the Line pipeline document (section 9) sets
  ``err_patrol`` on the first read of an entry that a scrub request created.
  The models take the second (M19). Whether the re-read of such an entry, or
  a read of an entry that a scrub joined, can be served is not stated.
* A lookup that hits an entry written in its own cycle misses (section 14.2),
  but nothing is said of a write of that entry in the cycle after, when its
  store is read. That would be a read and a write of one RAM address in one
  cycle. With the least recently used order of section 14.3 it cannot happen
  from three entries up, because the hit made the entry the latest use and at
  most one other entry is used in a cycle. With one entry the model reaches
  it (R8), and with two entries it depends on which of a hit and a write in
  the same cycle counts as the later use. The specification should state the
  rule, or the design should keep the 16 entries' argument in writing.
* With MIN_OPS at 0 every context turn is hot by the rule of section 14.3,
  which also says that the write-back of a lone read's correction is never
  hot, although that line passes through a context (Line pipeline document,
  section 5.5). The models leave MIN_OPS of 0 out (M20). It is also not
  stated whether a partial write skipped as cancelled counts among the ops a
  turn issued. The counterexample of RC-5 is a turn whose only op was such a
  write.
* A full write that finds its line absent starts a residency with no read.
  A retain write of the line's last residency can therefore still be in the
  encoder when the full write is accepted, and it then writes a codeword
  older than the line in the engine into the cache. No read is served from it
  before that residency ends with a write-back, whose codeword leaves the
  encoder after it and overwrites the entry, so section 14.3 holds. Its
  argument for the encoder order speaks of reads only. Both models reach the
  case.
* The bound on the wait of a served codeword (section 14.2) holds in
  ``cycle_cache`` and ``cycle_cache_progress``. With two lines and a fixed
  read latency a served codeword waits at most one cycle, and the hold of
  read commands while it waits never matters, because a read sent during
  the wait returns after it. The hold and the bound are therefore checked
  only where they are met trivially. A third line or a variable read
  latency is needed for more.
* A retain write and the lookup of a new read of its line can fall in the
  same cycle of the cycle model, because the model looks a read up in the
  cycle of its accept. The lookup then misses by R7, and no read is looked
  up before the codeword of its line's last residency leaves the encoder.

5.3 Found with the repair of a retained line
--------------------------------------------

The repair runs found no fault of the rule. The models had to decide the
points below, which the specification and the RTL must decide as well.

* What the residency holds after a repair. The models replace the UE fill
  by the retained codeword, not poisoned (unless the codeword is the poison
  pattern) and dirty, so the requests queued behind the scrub see the line
  as last written and the repair write is the residency's own write-back,
  after those requests. A design that writes the codeword at once and reads
  the line again for the queued requests was not modelled. It would answer
  those requests from the read after the write instead.
* When "the cache holds the line" is decided. The models decide it where
  the UE is known, at the fill (message model) and in the decoder output
  cycle by the tags at the start of that cycle (cycle model). An entry lost
  before that point (replacement, ENABLE cleared) gives no repair, and the
  line is poisoned and released as before. An entry lost after it does not
  matter, because the codeword has been read.
* The store read of a repair. In the cycle model it falls in the decoder
  output cycle, and an allocation over that entry in the same cycle is
  skipped, as for a served read (R8). A served read whose store read falls
  in the same cycle would need a second read port. With one entry the two
  can never hold the same cycle, because both need the entry to hold their
  own line, so the check is met trivially. With two entries or more the RTL
  must order the two reads, for example by giving the repair the store in
  that cycle and moving the served read one cycle later, which adds one
  cycle to the wait bound of a served codeword (Interface Specification,
  section 14.2).
* The repair applies to any patrol UE while the line is held, including a
  UE of one returned codeword with no stored fault. Its write then rewrites
  a good DRAM copy with the same data, which costs one write.
* A fault found by a patrol read while the line is not held is not
  repaired, and every later read decodes it as before. A fault that strikes
  after the last patrol read is seen by the first read from DRAM. Neither is
  a data fault of the reference.

5.4 Found with the vector adds
------------------------------

The Interface Specification (section 15.5) and the Line pipeline document
(section 2.1) state the stall rule. A vector add that can take no store
entry, at the limit or with the store full, waits at the head of the atomic
source, and the atomics behind it wait too. Both models hold the rule
(VL-1), and ``msg_vector``, ``cycle_vector`` and ``cycle_vector_progress``
found no deadlock and no lost, duplicated or reordered request with it.
Every entry that a stalled head waits for belongs to an op that is already
accepted, and such an op needs no later accept to retire: its line fills,
re-reads or waits for a context and a write-pending slot, none of which
takes a store entry. The covers reach both causes of the stall, and a
stalled head whose line re-reads, runs in a context or leaves it.

The cycle model also holds the one cycle in which the RTL presents the
stalled head before the atomic source waits (M33). That cycle holds off a
grant or a re-read of the line of the head, which the covers reach, and it
adds one cycle to the tight progress bound of ``cycle_vector_progress``
(section 4). It causes no deadlock, because the wait that follows lets the
line go on, and a second presentation needs an entry to have been freed
and taken again in between.

With the stalled head presented for as long as it stalls (the rule false),
both models deadlock (section 6.3). The ops that hold the entries are queued
on a line in REREAD, or on a line whose context must end before it can read
again, and the stalled vector add is for the same line. The tracker grants
no re-read, release, write-back or save of a line while a request for it is
presented, so the line never reads, the queued ops never retire and the
head is presented for ever. The two runs of section 6.3 on this revision end
on the store full: two partial writes queued on the line while its
write-back is in flight fill the store of two entries, the write completes,
and the vector add at the head holds the re-read. The message model ends on
Rumur's deadlock check and the cycle model on the progress bound. The
earlier runs, which presented a vector add at the limit only, ended on a
vector add queued in REREAD holding the limit (section 6.2).

The models do not check the bound of the wait, the isolation
of the two pipelines on the atomic port, or the case of an intake full
behind a vector add while the other pipeline waits, because they hold one
pipeline. With one pipeline the full intake only stops the atomic port,
which the covers reach.

5.5 Runs of the admission limits
--------------------------------

The admission runs and their counterexample runs were made on this
revision by their own targets (``make -C model BUILD=build/model THREADS=2
<run>.pass``, and ``THREADS=1`` for the counterexample runs), several at
once, while other jobs kept the load average between 150 and 220 on 8
cores. The times are wall times of the verifier and are about ten times
those of an idle host. Their results are listed below.

@@RESULTS@@

The admission parts are behind ``ADMIT``, which the earlier runs leave
false. ``cycle_vector``, ``cycle_vector_progress`` and ``msg_vector`` were
run again on this revision and kept their 28,632, 19,074 and 256,361 states
and the rules fired of section 5. The first twelve runs were not run again
on this revision, and ``make model`` was not run in full.

5.6 Found with the admission limits
-----------------------------------

The admission runs found no fault of the rules of section 17 at their
sizes. The points below came up while the models were built. The choices
that the specification should state are M37 to M41 of section 7.

* The shortest counterexamples need no unusual state. With one shared
  intake or with VL-1 over the whole atomic source, a free atomic of one
  class waits from the cycle after the other class's head is refused, and
  it waits until that head's resource frees. With the class intakes the
  wait is at most one turn of the other class, which is the class bound
  of 1 that the runs check. Lower bounds were not run.
* The class write rule is needed for order without any refusal. A
  requester with one atomic in the class 1 intake that is moved to class 0
  sends a second atomic, and the round-robin accepts the second first. The
  specification gives the rule with the fence case of AL-1, and it is also
  what keeps a requester's order across class intakes (section 17.5).
* The class intakes isolate a class only from refusals that its own head
  does not share. A head refused for a pool slot, or in the models for a
  free request number, refuses the other class's head as well, so both
  wait. The specification (section 17.8) bounds those resources by the
  CLASS limits, which the models hold at 2 and do not check as a bound.
* An atomic that finds its line write-pending allocates an entry in
  WB_WAIT, and the models count it against LINES (M39). Section 17.6 speaks
  of an atomic that misses its tracker, which does not say so.
* A request held in the input register never deadlocked the models. It
  waits for the answers of atomics already admitted and for its own class
  intake, and both progress without a new admission.

6 Counterexamples and Rules
===========================

6.1 Rules
---------

Each rule below is needed for the properties of section 4. Taking it out of
the model (its constant set to false) gives the counterexample of
section 6.2, except R5 (below). Every rule must be stated in the
specification or the design and built in the RTL. The last column says where
it is stated.

.. list-table::
   :header-rows: 1
   :widths: 6 64 30

   * - Rule
     - Statement
     - Stated in
   * - R1
     - A lone read counts as an op ahead of every later request of its line.
       While it waits for its fill, a write to the line takes a buffer and
       joins the queue instead of merging at once, and the read is answered
       from the decoded line before any queued op.
     - Interface 6.3 (same line, any kinds) as an outcome. Line pipeline
       4.2 as the rule.
   * - R2
     - A full write merged into the buffer before the fill exempts the line
       from the poison of any fill, UE or POISON.
     - Interface 9.1. Line pipeline 9.
   * - R3
     - A write merged at once must reach the line that the fill delivers.
       Writes stop merging at once no later than the cycle in which the fill
       merge reads the buffer. The model stops them from the cycle after the
       read data return.
     - Interface 6.4 (merged writes keep their bytes). Line pipeline 3.2
       (the context is reserved at the decoder input, after which writes
       queue).
   * - R4
     - An entry is never freed in a cycle in which a request for its line is
       accepted. A lone read's fill with such an accept keeps the entry for
       the new request.
     - Interface 6.3 (each request gets one response). Line pipeline 4.1
       (the accept stalls beside a return on its entry).
   * - R5
     - When a lone read's fill is written back for demand scrub and an
       accept took a buffer for the line in the same cycle, that buffer is
       given back, and the line is read again after the write.
     - Line pipeline 4.1 and 5.5 (the accept stalls, and the corrected line
       goes through a context)
   * - R6
     - An accept that finds its line in the write-pending table in the cycle
       that write completes stalls, so that no entry waits on a freed slot.
     - Line pipeline 4.1. Interface 7.3 as an outcome (the read is sent
       after the completion).
   * - RC-1
     - A poisoned clean line is never retained. A clean hot line whose fill
       was UE ends with no retain write.
     - Interface 14.3. Design Review, RC-1.
   * - RC-4
     - ENABLE is tested in the cycle of every write into the cache, not as
       the line enters the encoder, so no entry is valid while it is clear.
     - Interface 14.3 and 14.5. Design Review, RC-4.
   * - RC-5
     - A retain write is made only when the line's queue is empty. A clean
       line with ops queued is released and read again.
     - Interface 14.3. Design Review, RC-5.
   * - R7
     - A lookup that hits an entry written in the same cycle misses, and the
       read goes to DRAM.
     - Interface 14.2.
   * - R8
     - No entry is written in the cycle in which its store is read for a
       served read. With one entry the allocation is skipped.
     - Not stated (section 5.2). It follows from the least recently used
       order of Interface 14.3 from three entries up.
   * - RP-1
     - A patrol read that decodes UE while the cache holds its line takes
       the retained codeword, dirty, and the residency writes it back
       through a write-pending slot. The found fault is then gone before any
       other read of the line.
     - Not yet stated. Interface 14.4 states the old rule, under which the
       entry stays and the fault stays in DRAM. The models' choices are in
       section 5.3.
   * - VL-1
     - A vector add that finds the vector counter at ``VEC_MAX`` or no store
       entry free takes the atomic source out of arbitration until an entry
       is free for it. It is presented to the tracker for no more than the
       cycle in which it stalls, so it never holds off a release,
       write-back, save or re-read of its line for longer.
     - Interface 15.5. Line pipeline 2.1 with the presentation cycle.
   * - AL-2
     - Each pipeline has one atomic intake per class, and the atomic source
       takes the intakes round-robin. An intake whose head is refused for a
       pool slot, a tracker entry, a buffer, a store entry, the vector limit
       or its class's LINES limit is skipped, and the other classes go on.
     - Interface 17.5. Design Review, AL-2.
   * - VL-1c
     - VL-1 holds per class intake. After the one refused presentation only
       the intake of the waiting vector op is left out, until an entry is
       free for it.
     - Interface 17.5.
   * - AL-1
     - A class write takes effect for a requester only while its count is
       zero, so all its outstanding atomics are of one class and keep their
       order through one class intake.
     - Interface 17.2. Design Review, AL-1.

The cache rules are taken out of ``msg_cache`` (RC-1, RC-4, RC-5) and
``cycle_cache`` (all five), RP-1 out of both repair runs and VL-1 out of
``msg_vector`` and ``cycle_vector_progress``. AL-2 is taken out of
``msg_admit``, ``msg_admit_lines``, ``cycle_admit_progress`` and
``cycle_admit_lines``, VL-1c out of ``msg_admit`` and
``cycle_admit_progress``, and AL-1 out of ``cycle_admit``, the one run with
class writes. R7 and R8 have no counterpart in the message model, which has
no cycles.

None of the old rules gives a deadlock. Every resource that refuses a class
head is freed by requests already accepted, which need no later accept, so
the old rules give a bound violation of the class wait (cycle model) or a
state in which a class free to go is held back (message model), and AL-1
gives a reordered requester.

R5 can no longer be taken out of the cycle model. The design now sends a
corrected lone read through a context (Line pipeline, section 5.5), so a
buffer taken by an accept in that cycle stays with the queued request, and
its counterexample run was dropped. The rule still describes the engine
before that change, and its directed test stays.

The rule that a full write cancels the queued partial writes back to the
last read, atomic or scrub (M11 and M13) is stated in the Interface
Specification, section 6.3.

6.2 Directed tests
------------------

Each counterexample is a directed test for the engine. The stimulus is given
at the ports and the scheduler model, the expected outcome is the one the
specification requires, and the last column is what the model showed with the
rule taken out. Cycle numbers are those of one trace of the cycle model,
counted in tracker cycles. Rumur searches with several threads, so another
run can give another trace of the same fault. In the RTL the second request
must be swept over the cycles around the event, because the model's cycle
map is not the RTL's. The test of each rule is listed below. The tests are
top-level tests (``make test TESTS=<test>``), and they were read for this
table but not run with these models.

.. list-table::
   :header-rows: 1
   :widths: 7 33 22 25 13

   * - Rule
     - Stimulus
     - Expected
     - Seen without the rule
     - Test
   * - R1
     - Line X absent. AXI read of X (a lone read). Before its read data
       returns, an AXI partial write of X.
     - R data is the old line. A later read sees the write.
     - The write merges into the buffer at once, the fill is merged with it
       and the read returns the new bytes (message model: accept read,
       accept partial write, fill. One cycle trace: read at 1, write at 2,
       answer at 5).
     - ``proto_r1``
   * - R2
     - Line X stored with the poison pattern. A partial write of X (miss,
       read issued) and, before the read data returns, a full write of X.
       The read data return is POISON. Then an AXI read of X.
     - The line is not poisoned. RUSER 0 and the full write's data. The
       write-back is not poisoned.
     - The line stays poisoned although the full write replaced every byte.
     - ``proto_r2``
   * - R3
     - Partial write P1 of line X (miss, merged at once, read issued). A
       second partial write P2 of X accepted at every cycle from 2 before to
       5 after the read data return.
     - A read of X after both returns P1 and P2 merged over the DRAM line.
     - P2 accepted in the cycle the buffer is read for the fill, or later
       while the line is still in FILL, is merged into the buffer after that
       read and is lost (one trace: P1 at 1, data return at 2, buffer read
       at 4, P2 at 5).
     - ``proto_r3``
   * - R4
     - A lone read of X, with a second request of X accepted at every cycle
       around its read data return.
     - Every request is answered, the second one from a fresh read or from
       the decoded line.
     - The lone read's fill frees the entry with the request just queued,
       which is never answered (one trace: an atomic to Y at 1, a read of X
       at 3, a second read of X accepted as the fill leaves the decoder
       at 7).
     - ``proto_r4``
   * - R5
     - A lone read of X with a single-device error and demand scrub on, a
       second request of X accepted in the cycle the line leaves the
       decoder. Repeat until the buffers would run out.
     - Every request is answered, and every buffer is free again at the end.
     - (Earlier model.) The buffer taken by the second request stays with
       the entry in WB_WAIT and is never given back.
     - ``proto_r5``
   * - R6
     - Full write of X (no read), its write-back decided at once. A read of
       X accepted at every cycle from the write command to 3 cycles after
       its completion, with a write latency of at least 2 cycles.
     - The read returns the full write's data, after a read command for X
       sent after the completion.
     - The read takes an entry in WB_WAIT on the slot that completes in the
       same cycle and is never answered (one trace: full write at 1, IDLE
       write-back at the watermark at 2, completion and the read at 4).
     - ``proto_r6``
   * - RC-1
     - Cache enabled. Line X hot (two reads of X in one residency). The fill
       of X is UE on one read only (an error injected into the returned
       codeword). After the residency ends clean, reads, an atomic and a
       partial write of X.
     - No retain write of X. The later reads go to DRAM and return the good
       line with RUSER 0, and the partial write merges into it.
     - The poison pattern is retained for a line whose DRAM copy is good
       (message model: a read and a scrub of X, the UE fill, a second read,
       both issued in one turn, the clean end and the retain write. One
       cycle trace: read at 1, a second read beside the UE fill at 6,
       ENABLE written at 7, the clean end at 8, the entry taken at 9).
     - ``retain_rc1`` (in the Design Review, section 6, not yet in the
       test lists)
   * - RC-4
     - Cache enabled. A hot dirty line X written back, with ENABLE written 0
       at every cycle from 2 before to 3 after the write-back decision. A
       further write of X, ENABLE written 1, then a read of X.
     - The read returns the further write's data, and with ENABLE clear
       ``ret_hit_valid`` stays low.
     - The codeword in the encoder takes an entry after the clear, which
       later writes pass, and a later read is served the old codeword (one
       cycle trace: full write of X at 1, read of X at 2, ENABLE written 1
       at 4, the hot write-back at 5 with ENABLE written 0, the entry taken
       at 6. The message model trace ends the same way after a retain
       write).
     - ``retain_rc4`` (Design Review, section 6, not yet in the test lists)
   * - RC-5
     - Cache enabled, strict mode. A read of X, then reads or failing CAS
       ops of X queued while X runs, so that its context ends clean with an
       op queued.
     - Every op is answered, and the line is read again for the queued
       ops.
     - The clean hot line is retained and its entry freed with an op queued,
       which is never answered (message model: a partial write skipped as
       cancelled by a queued full write is the only op of the turn. One
       cycle trace: read at 1, a second read beside its fill at 6, a third
       read at 7 with ENABLE written 1, the strict end at 8).
     - ``retain_rc5`` (Design Review, section 6, not yet in the test lists)
   * - R7
     - Cache enabled. Line Y retained. A hot write-back of line X that
       replaces Y's entry, with a miss of Y (a partial write or atomic)
       accepted at every cycle around the cycle the codeword leaves the
       encoder. Then a read of Y.
     - Every answer of Y is from Y's line. The lookup in the cycle of the
       replacement misses and goes to DRAM.
     - The lookup hits Y's entry as X's codeword replaces it, and the store
       read one cycle later takes X's codeword for Y (one trace: Y's hot
       write-back takes the entry at 10, X's hot write-back decided at 12
       replaces it at 13, when a partial write of Y is looked up, store
       read at 14).
     - none
   * - R8
     - None at 16 entries, where the least recently used order keeps the
       rule. A build with one or two entries needs the test of R7 with the
       replacement one cycle later.
     - As R7.
     - With one entry a read of X hits, and the other line's hot write-back
       takes the entry in the cycle its store is read (one trace: X's hot
       write-back with ENABLE written 1 at 8 takes the entry at 9, a read of
       X looked up at 14 beside the hot write-back of Y, store read and
       Y's write at 15).
     - none

   * - RP-1
     - Cache enabled, patrol scrub on. Line X retained (an atomic of X in a
       turn that is hot, then its write-back). A stored fault put into X's
       DRAM copy, uncorrectable until the next write of X. A patrol scrub of
       X, with a read and an atomic of X queued behind it. Then X lost from
       the cache (ENABLE written 0, or hot write-backs of other lines that
       replace its entry), and a read and an atomic of X.
     - The UE of the patrol read is logged with the patrol source. The
       queued read returns X's data with RUSER 0, and a write of X to DRAM
       follows as the residency ends. Every later read returns X's data with
       RUSER 0 and the atomic its old value with status OKAY, from the cache
       or from DRAM.
     - The patrol residency is poisoned and writes nothing, the fault stays
       in DRAM, and the read after the entry is lost decodes UE and returns
       RUSER 1 (message model: atomic of X, the hot write-back allocating the
       entry, scrub of X, the fault, the UE fill of the patrol read, ENABLE
       cleared, the scrub's clean end, a read of X from DRAM. One cycle
       trace: reads of X at 1 and 5, X's clean hot end at 7 retains it at 8,
       the fault after cycle 10, the scrub of X at 11, Y's hot write-back
       decided at 14, the patrol read decodes UE at 15 in the cycle Y's
       codeword replaces X's entry, a read of X at 18 decodes UE at 22).
     - none yet
   * - VL-1
     - Vector limit reached by vector adds, or the store filled by partial
       writes, queued on lines whose write-backs are still in flight (long
       write completions from the scheduler model), then a further vector
       add of one of those lines at the head of the atomic intake, and no
       other requests for a while. Repeat in strict mode.
     - Each line reads again after its write completion, its queued ops
       retire, and the held vector add is accepted as an entry frees.
       Every op responds.
     - The held vector add is presented in every cycle with no other
       accept, the re-read of its line waits for ever, and no op retires.
       Store full (message model: full write of X, its IDLE write-back, two
       partial writes of X queued in WB_WAIT, the completion, a vector add
       of X at the head. One cycle trace: partial write of X at 1, a full
       write of X queued at 3, X in a context in strict mode at 5, a
       partial write queued at 7, the strict end writes X back at 8, X in
       REREAD from 11, where a third partial write fills the store, a vector
       add of X presented from 12). Limit (an earlier cycle trace, strict
       mode, limit 1, store of 2: full write of X at 1,
       vector add V1 of X at 2, a scalar add of X at 5, V1 retires at 6, V2
       of X at 7, the strict end writes X back at 8, the re-read decodes UE
       at 15, the add runs on its own fill, X goes to REREAD at 17 with V2
       queued, a partial write of X fills the store at 18, V3 of X is held
       at the limit from 19 and X never reads again).
     - none yet
   * - AL-2
     - ENABLE set. Requester 1 in class 1, requester 0 in class 0,
       ADMIT_LIMIT1.LINES 1, the other limits at reset. A long read latency
       (R = 120). Line Z of pipeline 0 buffered by an earlier read. Requester
       1 sends an ADD to line X of pipeline 0 (absent), then an ADD to line
       Y of pipeline 0 (absent). Then requester 0 sends ADDs to Z, presented
       only while its admit bit is high. Repeat with a partial write of X
       in place of requester 1's first ADD, so that Y is refused for the
       buffer (one line buffer free).
     - Y waits in the class 1 intake until X's entry is freed. Every ADD to
       Z is accepted (``acc_class`` 0) while Y waits, and responds within
       16 cycles of its presentation (Interface Specification, section
       17.12). Y is accepted after X's residency ends.
     - The ADD to Z waits behind Y until X's read returns and its entry or
       buffer frees, about R + 10 cycles (message model: an ADD of class 1
       to line A and an ADD of class 0 to A in the shared intake, then class
       1 takes an entry of another line, so its head is refused by LINES.
       Cycle model: a partial write of X takes the buffer at 1, an ADD of
       class 0 to the absent second line and an ADD of class 1 to X wait in
       the intake in that order, and the ADD to X, free to go, waits from 2
       on)
     - none yet
   * - VL-1c
     - ENABLE set. Requester 1 in class 1 with ADMIT_LIMIT1.CLASS above 96,
       requester 0 in class 0. Line X of pipeline 0 absent, R = 120.
       Requester 1 sends 96 VFADD32 ops to X, which queue behind its read
       and hold VEC_STORE_MAX entries, then a 97th, which waits at the
       limit. Then requester 0 sends ADDs to a buffered line Z of pipeline 0.
       Repeat with the store filled by AXI partial writes of X.
     - The 97th vector op is presented once and its class 1 intake waits.
       Every ADD of requester 0 is accepted while it waits and responds
       within 16 cycles of its presentation (section 17.12). The 97th is
       accepted when the first vector op of X retires.
     - The ADDs of class 0 wait until a vector op of X retires, after X's
       read (cycle model, VL-1 over the whole source: a vector add of class
       1 to X accepted at 1 holds the limit, a second one is presented and
       refused at 2, and an ADD of class 0 to X, admitted after cycle 2 and
       free to go, is not accepted at 3 and 4. With one shared intake the
       ADD waits behind the second vector add from 2 on)
     - none yet
   * - AL-1
     - ENABLE set. Requester 5 in class 1, the other requesters idle.
       Requester 5 sends an ADD to line X of pipeline 0 and, in the cycle of
       its handshake, software writes ADMIT_CLASS to move requester 5 to
       class 0. Requester 5 then sends a second ADD to X before the first
       responds. Repeat with the first ADD held in the class 1 intake by a
       vector op at the store limit ahead of it (as in VL-1c).
     - ADMIT_QUERY.CLASS of requester 5 reads 1 until both ADDs respond.
       The second ADD is admitted under class 1 (``adm_class`` 1) and
       accepted after the first (``acc_class`` 1), and the second returns
       the first one's result as its old value. After both respond the
       class reads 0, and the next ADD of requester 5 is admitted under
       class 0.
     - The second ADD enters the class 0 intake and the round-robin of the
       atomic source accepts it ahead of the first, so its old value lacks
       the first ADD (cycle model: a vector add of requester 1 in the class
       1 intake, the class write, a second vector add of requester 1 in the
       class 0 intake, and the second accepted at 1)
     - none yet

6.3 Counterexample runs
-----------------------

The runs of ``make -C model counterexamples`` are listed below. Three of
them take out rules that the Line pipeline document already has: the
refusal of DR-2, the retire rule of DR-3 and the forwarding of an enqueue to
a draining context (sections 4.1 and 5). Their runs show that the models
need them. The next eight take out the rules of the cache, the next four
the repair rule RP-1 and the vector rule VL-1, and the last seven the
admission rules AL-2, VL-1c and AL-1.

================================================  ================================
Run                                               Error found
================================================  ================================
``msg_lines-no-RULE_LONE_READ_AHEAD``             Read data differs from the
                                                  reference
``msg_lines-no-RULE_FULL_BEATS_FILL``             Working line differs from the
                                                  reference (poison)
``cycle-no-RULE_LONE_READ_AHEAD``                 Read data differs from the
                                                  reference
``cycle-no-RULE_FULL_BEATS_FILL``                 Working line differs from the
                                                  reference (poison)
``cycle-no-RULE_QUEUE_AT_RETURN``                 Working line differs from the
                                                  reference (a write lost)
``cycle-no-RULE_FREE_SEES_ACCEPT``                Entry freed with an op queued
``cycle-no-RULE_WP_DONE_STALL``                   Entry in WB_WAIT with no write
                                                  in flight for its line
``cycle-no-RULE_DR2_REFUSE``                      Write in flight for a line whose
                                                  entry is not in WB_WAIT
``cycle-no-RULE_DR3_RETIRE``                      FP add no longer held anywhere
``cycle-no-RULE_FORWARD``                         An op lost (entry freed with
                                                  it queued, or the line saved
                                                  without it)
``msg_cache-no-RULE_RC1_NO_POISON``               Retained line unlike DRAM
                                                  (poison)
``msg_cache-no-RULE_RC4_ENABLE``                  Entry valid while ENABLE is
                                                  clear
``msg_cache-no-RULE_RC5_QUEUE_EMPTY``             Entry freed with an op queued
``cycle_cache-no-RULE_RC1_NO_POISON``             Retained line unlike DRAM
                                                  (poison)
``cycle_cache-no-RULE_RC4_ENABLE``                Entry valid while ENABLE is
                                                  clear
``cycle_cache-no-RULE_RC5_QUEUE_EMPTY``           Entry freed with an op queued
``cycle_cache-no-RULE_WRITE_MISS``                Served codeword of another line
``cycle_cache-no-RULE_VICTIM_NOT_READ``           Store entry read and written in
                                                  one cycle
``msg_repair-no-RULE_PATROL_REPAIR``              A read decodes a found DRAM
                                                  fault, not the line as last
                                                  written
``cycle_repair-no-RULE_PATROL_REPAIR``            A read decodes a found DRAM
                                                  fault, not the line as last
                                                  written
``msg_vector-no-RULE_VEC_LEFT_OUT``               Deadlock (no rule leads to
                                                  another state)
``cycle_vector_progress-no-RULE_VEC_LEFT_OUT``    More than the progress bound
                                                  of cycles without progress
                                                  (deadlock)
``msg_admit-no-RULE_CLASS_INTAKES``               A class free to go held back by
                                                  the other class
``msg_admit-no-RULE_VL1_PER_CLASS``               A class free to go held back by
                                                  the other class
``msg_admit_lines-no-RULE_CLASS_INTAKES``         A class free to go held back by
                                                  the other class
``cycle_admit_progress-no-RULE_CLASS_INTAKES``    More than the class bound of
                                                  cycles with the oldest atomic of
                                                  a class free to go
``cycle_admit_progress-no-RULE_VL1_PER_CLASS``    More than the class bound of
                                                  cycles with the oldest atomic of
                                                  a class free to go
``cycle_admit_lines-no-RULE_CLASS_INTAKES``       More than the class bound of
                                                  cycles with the oldest atomic of
                                                  a class free to go
``cycle_admit-no-RULE_CLASS_AT_ZERO``             Atomics of one requester
                                                  accepted out of handshake order
================================================  ================================

The run without DR-2 is a second case for the review's DR-2 test. A full
write makes a line IDLE in the last buffer, so it is due at the watermark,
and a read of the line is accepted in the cycle its write-back is requested.
Without the refusal the entry is READY with its buffer released and its write
in flight. The run without DR-3 ends a context whose last op is an FP add in
the cycle after the add issues, and the add is never answered. The run
without forwarding sees an enqueue two cycles late, so the context asks for a
release or a save in the cycle after the accept, the tracker grants it and
the request is lost. Rumur searches with several threads, so a run can stop
on either form of that error.

The directed tests of these three are ``proto_dr2``, ``proto_dr3`` and
``proto_forward``.

The cache runs stop at the first property that the fault breaks. Without
RC-1 and RC-4 that is an invariant on the entry, a step before any read is
served from it. In a copy of ``msg_cache`` without the invariants of the
cache, run once outside ``make model``, the same faults ended on the checks
of a served read instead: a retained poison pattern was served for a clean
DRAM line (without RC-1), and after ENABLE was cleared and set again a read
was served the codeword of an earlier residency (without RC-4).

7 Decisions Taken
=================

The Line pipeline document and the specification leave the points below
open, or the models take them more simply. The models take them as listed.
Each one that the RTL takes differently must keep the properties of
section 4.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - No.
     - Decision
   * - M1
     - A lone read holds no pool slot. The entry keeps its reference, and its
       fill answers it straight from the decoded line.
   * - M2
     - A full write that misses takes a buffer, goes to IDLE and issues no
       read, as in the design. A write that hits an IDLE line merges into its
       buffer at once.
   * - M3
     - A clean line that leaves its context with ops queued (a yield with no
       free buffer, a strict end) goes to REREAD with no write and reads
       again when a buffer is free.
   * - M4
     - A lone read corrected with demand scrub goes to a free context as a
       dirty line with no ops, else to a free buffer as IDLE, else to
       REREAD, as in the design. The cycle model takes the context after the
       READY load and the buffer after saves, re-reads and the accept, where
       the design gives it the buffer first.
   * - M5
     - Saves and yields go to the tail of a first-in first-out ready list.
       READY lines take a free context ahead of a fill, and a fill with no
       free context is written into its buffer as READY.
   * - M6
     - One end or idle write-back request reaches the tracker per cycle,
       contexts before idle lines. The RTL can take one of each in a cycle,
       on two ports of the write-pending table.
   * - M7
     - In a cycle, buffers go to a save, then to a re-read, then to the
       accept. Re-reads are served ahead of new misses.
   * - M8
     - Integer ops take effect in their issue cycle. An FP add lands at the
       end of its third cycle, and only ops whose bytes overlap it wait.
   * - M9
     - An idle line is due after ``WB_DELAY`` idle cycles, in the cycle
       ``WB_DELAY`` + 1 after its save. The watermark looks at the free
       buffers at the start of a cycle.
   * - M10
     - A strict context whose queue is empty at load ends at once, and a
       dirty line is written back. A refused end request lets the context go
       on.
   * - M11
     - Scrub makes the line dirty when the fill of its residency was
       corrected on an unmarked device, whatever MODE.DEMAND_SCRUB. A scrub
       closes the run of partial writes that a full write cancels, as a
       read or atomic does. Then every op between a cancelled partial write
       and its full write is itself a cancelled partial write.
   * - M12
     - The poison of an uncorrectable fill takes effect ahead of the first
       request of its residency (Interface Specification, section 6.4). A
       poisoned line that is not dirty is released, and its next fill
       decides again.
   * - M13
     - A partial write cancelled by a full write applies nothing in the
       reference. A context can end (strict mode, a yield) after skipping it
       and before its full write, and the codeword then written lacks it. By
       M11 that codeword is the line before the first cancelled write, which
       section 6.4 of the Interface Specification allows as a residency cut,
       and no answer lies between the two. Section 6.3 of the specification
       now says so.
   * - M14
     - The scheduler returns one read per cycle and each pipeline's decoder
       takes one codeword per cycle.
   * - M15
     - The write command leaves in the cycle of the write-back decision and
       completes 2 cycles later. The write-out slots and credits between the
       two are left out, since a request sees the write-pending table the
       same way during that wait.
   * - M16
     - A dirty context end waits for a free write-pending slot even when it
       would be saved, as the RTL does, and a clean end never waits.
   * - M17
     - An accept stalls in the cycle a write of its line completes, for an
       entry in WB_WAIT as well as for a line with no entry, as the design
       states. Only the second stall is needed (R6). For an entry in WB_WAIT
       the completion sees the queue after the accept, and the entry always
       has ops queued.
   * - M18
     - A request that finds its line in the write-pending table takes an
       entry in WB_WAIT whatever its kind. A read there is a queued op, not a
       lone read, and a full write waits for the re-read.
   * - M19
     - A patrol read is the first read of an entry that a scrub request
       created, including an entry created in WB_WAIT, which is when the
       Line pipeline document (section 9) sets ``err_patrol``. Section 14.2
       of the specification names patrol reads with a reference to section
       9.6, which does not define them (section 5.2).
   * - M20
     - A context turn that issued an op other than a scrub may be hot or not
       as it ends, so the models cover every MIN_OPS from 1 up. A turn with
       no such op is never hot, which leaves out MIN_OPS of 0 (section 5.2).
       A partial write skipped as cancelled counts as issued.
   * - M21
     - A retain write that is dropped is never made. This stands for a
       write-back that enters the encoder in the same cycle, which the cycle
       model cannot give (M6). In the cycle model a clean end that is not hot
       has the same effect.
   * - M22
     - One read is looked up per cycle, from a queue of reads in the order
       the tracker issued them, and none while a served codeword waits. At
       most one served codeword is on its way to the decoder at a time.
   * - M23
     - The store is read one cycle after the lookup. A write in the lookup
       cycle is therefore seen by the store read, and a write in the store
       read cycle is a read and a write of one RAM address in one cycle.
   * - M24
     - With one entry, an allocation in a cycle in which a served read reads
       the store is skipped. With 16 entries the least recently used entry
       is never the one read, because the hit one cycle earlier made it the
       latest use and at most one other entry is used in a cycle.
   * - M25
     - The cycle model keeps in the store whether the codeword is the
       reference line, as it does for DRAM, instead of its value. The message
       model keeps the value.
   * - M26
     - A codeword leaves the encoder one cycle after its decision in the
       cycle model. A write command still leaves in the decision cycle and
       completes 2 cycles later (M15), so the cache write comes ahead of the
       completion, as it does in the engine.
   * - M27
     - A repair replaces the UE fill of a patrol read by the retained
       codeword and makes the line dirty. Its write is the residency's
       write-back, after the ops queued behind the scrub, and it waits for
       a write-pending slot like any dirty end (section 5.3).
   * - M28
     - Whether the cache holds the line for a repair is decided where the UE
       is known: at the fill in the message model, and by the tags at the
       start of the decoder output cycle in the cycle model, where the store
       is read in the same cycle.
   * - M29
     - A stored fault lasts until the next write completion of its line. In
       the cycle model it strikes only while the line has no entry and no
       read, and a read from DRAM of a faulty line always decodes UE.
   * - M30
     - A vector add takes its store entry and the counter at acceptance and
       frees both as its result lands. A queued write frees its entry at
       issue, a cancelled one too. Freed entries are free from the next
       cycle.
   * - M31
     - Every op of a line waits for a vector add of the line in flight,
       including a scrub, where a scrub passes a scalar FP add.
   * - M32
     - Atomics reach the tracker only through one intake FIFO, whose head
       alone can be accepted. AXI requests and scrubs are accepted beside it
       in any order, and the cycle model accepts the head of the intake in a
       cycle with no other accept whenever nothing stalls it.
   * - M33
     - The cycle model presents a stalled vector add in the first cycle with
       no other accept, and the atomic source waits from the next cycle, as
       the registered source grant of the Line pipeline document (section
       2.1) learns of the stall only from that presentation. In that cycle
       the head holds off the grants and the re-read of its line like any
       presented request. The Interface Specification (section 15.5) states
       the wait alone.
   * - M34
     - Under VL-1 the message model has no presentation step. A hold of one
       step is only an order of steps that the model explores anyway, so a
       stalled head there holds back nothing outside the intake.
   * - M35
     - The wait ends in the first cycle that starts with an entry free for
       the head, which a retiring vector add or an issued write can give, as
       the Line pipeline document states (section 2.1). The Interface
       Specification (section 15.5) ends the wait when a vector op retires,
       which covers a stall at the limit but not one with the store full.
   * - M36
     - Without VL-1 both causes of the stall keep the head presented. The
       models before the rule was stated presented a vector add at the
       limit only.
   * - M37
     - An intake whose head is refused for a resource other than the store
       is skipped without a presentation, and the round-robin grants the
       other class in that cycle. A presentation would hold off a grant or
       re-read of the head's line for one cycle (DR-2), as the presentation
       of a stalled vector op does (M33).
   * - M38
     - The round-robin pointer passes the class granted in a cycle, by an
       accept or by the refused presentation of a stalled vector op. A class
       that is skipped keeps its place, so a class whose head can go waits
       at most one turn of each other class.
   * - M39
     - An atomic that finds its line in the write-pending table allocates an
       entry in WB_WAIT, so it counts for LINES and is refused at the limit
       like any miss. The entry keeps its class through WB_WAIT, REREAD and
       the re-read until it is freed, whoever joins it.
   * - M40
     - A request in the input register is placed and counted under the
       effective class of its requester in the cycle of its admission, also
       when a class write changed that class while it was held.
   * - M41
     - An intake place is given back at the accept and is free for the next
       admission. The design gives it back in the second cycle after the
       accept, which delays an admission but holds nothing else.

7.1 The models and the line pipeline design
-------------------------------------------

The Line pipeline (snd_pipe) document was written alongside the models. Its
entry states (section 4), write-pending table (section 4.3), full write
misses to IDLE, write hits on IDLE lines and the path of a corrected lone
read are now in both models. It states R1 (section 4.2), R2 (section 9), R4
and R6 (section 4.1, an accept stalls when a return or a write completion
touches its entry or its write-pending line in the same cycle, and no
release, write-back, save or re-read is granted while a request for the line
is presented). By its text and the line buffer RTL it also keeps R3, because
a fill that finds a free context reserves it as the codeword enters the
decoder, after which writes queue, and a fill written into a buffer is masked
by the byte-valid bits of its own cycle. None of this was checked by
simulation here. It closes the cancel run at a scrub (section 6), as the
models do (M11).

The points where the document differs from the models, and which the models
therefore do not check, are contexts reserved at the decoder input, the op
queue of a context, the stall of a request for a line the READY picker
loads, the stall of an accept beside a fill of its entry (the models let the
fill see the accept, R4), a context end and an IDLE write-back decided in one
cycle, the write-out slots, and a write-pending table of 128 slots against
the models' one or two.
