.. ============================================================================
.. protocol_models.rst : model checking of the per-line ordering protocol
.. ============================================================================

=============================
Soundings-AMO Protocol Models
=============================

1 Models
========

Every request to a line passes through the hazard tracker of its pipeline.
The tracker, the op pool, the replay sequencer, the line buffer and the
scheduler interface together keep the requests of a line in engine arrival
order while the line is read, replayed, saved and written back. This protocol
is checked with two Murphi models under the Rumur model checker.

* The message model holds the tracker entry states, the buffer, one context
  and the DRAM of one line, and lets every message and every decision happen
  in any order. A message that arrives in a state that does not expect it is
  an error.
* The cycle model holds the tracker, the pool queues, the sequencer and the
  fill pipeline of two lines cycle by cycle, with the latencies, tables,
  stalls and bypasses stated in the Soundings-AMO Architecture (sections 4 to
  6 and 11) and the Soundings-AMO Interface Specification.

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
``build/model/``. A run passes only when the search ends within the time limit
(``TIME_LIMIT``, 300 s), every property holds and every cover is hit. A
time-out, a missing verdict or a cover not hit fails ``make model``.

1.1 Runs
--------

``make model`` makes the five runs listed below. A line is one 64-byte line,
and a request in flight is one accepted and not yet answered or applied.

==================  =======  ===========================================  ==========
Run                 Model    Sizes                                        Checks
==================  =======  ===========================================  ==========
``msg_line``        message  Line A alone, 3 requests, 3 pool slots,      all, data
                             1 buffer, 1 context
``msg_lines``       message  Line A and the other lines, 2 requests on    all, data
                             A, 2 pool slots, 2 buffers, 1 context
``cycle``           cycle    2 lines (values on one), 2 requests, 2 pool  all, data
                             slots, 1 buffer, 1 context
``cycle_progress``  cycle    2 lines, 2 requests, 2 pool slots,           all but
                             2 buffers, 1 context, progress bound 11      data,
                                                                          progress
``cycle_contexts``  cycle    2 lines, 2 requests, 2 pool slots, 1         all but
                             buffer, 2 contexts, progress bound 13        data,
                                                                          progress
==================  =======  ===========================================  ==========

In every run a line has two words and a context yields after 1 op while
another line waits. The cycle runs use ``WB_DELAY`` = 1, a watermark of 1
free buffer (a dirty line is written back at once, and an idle line early,
when no buffer is free), a read latency of 1 cycle, a write latency of 1
cycle, the 3-cycle decoder and the 3-cycle FP adder. The second line of the
cycle runs sees a subset of the request and fill kinds (section 3.3).

These are the smallest sizes at which requests collide on a line and lines
collide on the tracker, the buffers and the context. Larger sizes were tried
and cut back, each after about five minutes without a verdict: line A of the
message model with three requests together with the other lines, the cycle
model with values on both lines or with three requests, and the cycle model
with two contexts and values.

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
Tracker entry          States Miss, FILL, READY, RUN, IDLE and WB_WAIT, the
                       queue, a lone read, buffer, byte-valid mask, full
                       write flag, poison, dirty and corrected flags
Accept                 One request at a time, with the stalls for a pool
                       slot and a buffer. Immediate merges during FILL with
                       an empty queue. A full write cancels the queued
                       partial writes back to the last read, atomic or scrub.
Sequencer              One context. Issue in queue order, strict mode (one
                       op, then the end), yield after 1 op while another line
                       waits.
End of a context       A request to the tracker, which decides and may
                       refuse it (DR-2). Release, write-back at once, save as
                       IDLE, save as READY for a yield, release or write-back
                       with a re-read when no buffer is free for a save. The
                       buffer is released as the line enters a context.
DRAM                   One line. Read and write commands, read data returns
                       that are CLEAN, CORRECTED, UE or (for a line stored
                       with the poison pattern) POISON, write completions
Other lines            The buffers, pool slots and context they hold, taken
                       and given back in any order, and whether one is
                       waiting for a context
=====================  =======================================================

Every step is a separate rule, so all interleavings of accepts, returns,
context steps and tracker decisions are explored. The rules that receive a
read data return, a write completion and an end request fire on the message
alone and give an error in any state that does not expect the message.

Timing choices are free. A dirty line that ends in folding mode with a buffer
free may be saved as IDLE or written back at once, which stands for every
``WB_DELAY`` value and watermark. An idle line may be written back at any
time. MODE.STRICT is chosen afresh at every context load and
MODE.DEMAND_SCRUB at every fill, since the specification samples them there.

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
  resources it holds),
* scheduler credits, the write-out queue and a full atomic response queue,
* the AXI front end, the reorder buffer and the write data store,
* tracker entry exhaustion (there are always enough entries),
* atomics other than add, failed compare-and-swap and FP adds,
* the ERROR mode of MODE.UE_ERROR, which changes a status only,
* marks (a correction on a marked device is a CLEAN fill), error events and
  reset.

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
Decoder                 codeword in at *f*, out at *f* + 3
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
Write command           In the cycle of the write-back decision, completion
                        one cycle later
Re-read                 The cycle after the completion, or later when no
                        buffer is free
======================  ======================================================

3.2 Tables and decisions
------------------------

Every decision of a cycle is taken from the state at the start of the cycle.
Two paths inside a cycle are modelled. The accept of a line refuses a
release, write-back or save of the same line in that cycle (DR-2), and a
write completion or a lone read's fill sees the accept of its line in that
cycle (R4).

* One end or idle write-back request reaches the tracker per cycle, contexts
  first, then idle lines.
* Buffers go first to a save, then to a WB_WAIT line that reads again, then
  to the accept, which stalls when a save or re-read of the cycle needs the
  last buffer.
* READY lines wait in a first-in first-out ready list.
* A context issues in queue order. An op whose bytes overlap an FP add in
  flight waits (reads, full writes, adds, and partial writes of the same
  word). A partial write of another word and a scrub pass it.
* A context ends only with its queue empty and its ops retired (DR-3), or
  for strict mode or a yield, also with its ops retired.
* An idle line is due for write-back after ``WB_DELAY`` idle cycles, in the
  cycle ``WB_DELAY`` + 1 after its save, or at once when no buffer is free at
  the start of a cycle.
* Free contexts go to the ready list first, then to a fill leaving the
  decoder.
* One read data return per cycle, so the decoder outputs at most one line
  per cycle.

The tables are the tracker entries, the pool queues, the ready list, the
contexts with their FP add in flight, the buffers with byte-valid masks and
the DRAM commands in flight.

3.3 Left out
------------

The cycle model leaves out what the message model leaves out, and also:

* values on the second line (its values stay 0), which also sees only
  reads, partial writes of word 0, full writes and adds, with clean or
  corrected fills (a run with every kind on both lines gave the same
  progress bound with four times the states),
* the pool's linked lists, its next-pointer reads and the op queue of a
  context (an enqueue is seen one cycle later, which is what forwarding
  gives),
* bank conflicts of the line buffer and the pool memories,
* more than one context together with values or with a waiting line (two
  contexts run in ``cycle_contexts`` only, without values, and never yield),
* read latencies above 1 cycle and variable DRAM latency.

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
     - Assertion at every read and write command, invariant that a line
       has never both in flight, and that a read is in flight only in FILL
       and a write only in WB_WAIT
     - all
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
       a state that does not expect it
     - all
   * - No deadlock, every request answered
     - Message model: Rumur liveness property that from every state a state
       with no request in flight can be reached, and Rumur's deadlock check.
       Cycle model: a counter of consecutive cycles with a request in flight
       and none applied or answered, asserted to stay within a bound
     - all

The liveness property of the message model says that the engine can always
finish its requests. It does not say that it will under every schedule. The
progress bound of the cycle model is the stronger check, because the
hardware in it is deterministic: whatever the requests and fills, no more
than 11 cycles (``cycle_progress``) or 13 cycles (``cycle_contexts``) in a
row pass with a request in flight and none applied or answered. The same
runs with bounds of 10 and 12 fail, so the bounds are tight at these sizes
and latencies.
Rumur's liveness check was tried on the cycle model and did not end within
five minutes.

5 Results
=========

The runs of the last ``make model`` are listed below. The times are wall
times on a shared host with other jobs running, and they vary with its load.
Under the heaviest load seen, with a load average near 100 on 8 cores, the
slowest run (``cycle``) took 161 s of its 300 s.

==================  =========  ===========  ========  ======
Run                 States     Rules fired  Time (s)  Result
==================  =========  ===========  ========  ======
``msg_line``        2,160,939  4,563,874    75        passed
``msg_lines``       1,060,698  3,894,794    40        passed
``cycle``           832,142    2,882,894    85        passed
``cycle_progress``  371,425    1,222,641    33        passed
``cycle_contexts``  493,674    1,786,636    21        passed
==================  =========  ===========  ========  ======

``make -C model counterexamples`` runs each model once for every rule of
section 6, with that rule taken out, and passes only when each such run ends
on an error trace. Its results are listed in section 6.3.

6 Counterexamples and Rules
===========================

6.1 Rules
---------

Each rule below is needed for the properties of section 4. Taking it out of
the model (its constant set to false) gives the counterexample of
section 6.2. Every rule must be stated in the specification and built in the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Statement
   * - R1
     - A lone read counts as an op ahead of every later request of its line.
       While it waits for its fill, a write to the line takes a buffer and
       joins the queue instead of merging at once, and the read is answered
       from the decoded line before any queued op.
   * - R2
     - A full write merged into the buffer before the fill exempts the line
       from the poison of any fill, UE or POISON.
   * - R3
     - A write merged at once must reach the line that the fill delivers.
       Writes stop merging at once no later than the cycle in which the fill
       merge reads the buffer. The model stops them from the cycle after the
       read data return.
   * - R4
     - An entry is never freed in a cycle in which a request for its line is
       accepted. A write completion or a lone read's fill with such an
       accept keeps the entry (it reads the line again, or keeps the decoded
       line for the new request).
   * - R5
     - When a lone read's fill is written back for demand scrub and an
       accept took a buffer for the line in the same cycle, that buffer is
       given back, and the line is read again after the write.

6.2 Directed tests
------------------

Each counterexample is a directed test for the engine. The stimulus is given
at the ports and the scheduler model, the expected outcome is the one the
specification requires, and the last column is what the model showed with the
rule taken out. Cycle numbers are those of one trace of the cycle model,
counted in tracker cycles. Rumur searches with several threads, so another
run can give another trace of the same fault. In the RTL the second request
must be swept over the cycles around the event, because the model's cycle
map is not the RTL's. None of these tests is written yet.

.. list-table::
   :header-rows: 1
   :widths: 7 38 25 30

   * - Rule
     - Stimulus
     - Expected
     - Seen without the rule
   * - R1
     - Line X absent. AXI read of X (a lone read). Before its read data
       returns, an AXI partial write of X.
     - R data is the old line. A later read sees the write.
     - The write merges into the buffer at once, the fill is merged with it
       and the read returns the new bytes (message model: accept read,
       accept partial write, fill. One cycle trace: read at 1, write at 2,
       answer at 5).
   * - R2
     - Line X stored with the poison pattern. A partial write of X (miss,
       read issued) and, before the read data returns, a full write of X.
       The read data return is POISON. Then an AXI read of X.
     - The line is not poisoned. RUSER 0 and the full write's data. The
       write-back is not poisoned.
     - The line stays poisoned although the full write replaced every byte.
   * - R3
     - Partial write P1 of line X (miss, merged at once, read issued). A
       second partial write P2 of X accepted at every cycle from 2 before to
       5 after the read data return.
     - A read of X after both returns P1 and P2 merged over the DRAM line.
     - P2 accepted in the cycle the buffer is read for the fill, or later
       while the line is still in FILL, is merged into the buffer after that
       read and is lost (one trace: P1 at 1, data return at 2, P2 and the
       buffer read at 4).
   * - R4
     - A write-back of line X with nothing queued (for example strict mode,
       or a lone read of a line with a single-device error and demand scrub
       on). An atomic or read of X accepted at every cycle around the write
       completion. Then a lone read of X, with a second request accepted at
       every cycle around its read data return.
     - Every request is answered, the second one after a fresh read or from
       the decoded line.
     - The completion (or the lone read's fill) frees the entry with the
       request just queued, which is never answered (one trace: partial
       write miss at 1, strict write-back at 6, a read accepted with the
       completion at 7).
   * - R5
     - As R4, with the second request accepted in the cycle the lone read's
       line leaves the decoder. Repeat until the buffers would run out.
     - Every request is answered, and every buffer is free again at the end.
     - The buffer taken by the second request stays with the entry in
       WB_WAIT and is never given back (one trace: read of X at 1, fill out
       corrected and a second read of X at 5).

6.3 Counterexample runs
-----------------------

The runs of ``make -C model counterexamples`` are listed below. The last
three take out rules that the specification already has: the refusal of
DR-2, the retire rule of DR-3 and the forwarding of an enqueue to a draining
context (Soundings-AMO Architecture, section 6). Their runs show that the
models need them.

============================================  ================================
Run                                           Error found
============================================  ================================
``msg_lines-no-RULE_LONE_READ_AHEAD``         Read data differs from the
                                              reference
``msg_lines-no-RULE_FULL_BEATS_FILL``         Working line differs from the
                                              reference (poison)
``cycle-no-RULE_LONE_READ_AHEAD``             Read data differs from the
                                              reference
``cycle-no-RULE_FULL_BEATS_FILL``             Working line differs from the
                                              reference (poison)
``cycle-no-RULE_QUEUE_AT_RETURN``             Working line differs from the
                                              reference (a write lost)
``cycle-no-RULE_FREE_SEES_ACCEPT``            Entry freed with an op queued
``cycle-no-RULE_LONE_GIVES_BUF``              Buffer held by a line in
                                              WB_WAIT
``cycle-no-RULE_DR2_REFUSE``                  Write in flight for a line that
                                              is not in WB_WAIT
``cycle-no-RULE_DR3_RETIRE``                  FP add no longer held anywhere
``cycle-no-RULE_FORWARD``                     Entry freed with an op queued
============================================  ================================

The run without DR-2 is a second case for the review's DR-2 test. A dirty
idle line is at the watermark, and a read of the line is accepted in the
cycle its write-back is requested. Without the refusal the entry is READY
with its buffer released and its write in flight. The run without DR-3 ends
a context whose last op is an FP add in the cycle after the add issues, and
the add is never answered. The run without forwarding sees an enqueue two
cycles late, so the context asks for a release in the cycle after the
accept, the tracker grants it and the request is lost.

7 Decisions Taken
=================

The Soundings-AMO Architecture and the specification leave the points below
open. The models take them as listed. Each one that the RTL takes
differently must keep the properties of section 4.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - No.
     - Decision
   * - M1
     - A lone read holds no pool slot. The entry keeps its reference, and its
       fill answers it straight from the decoded line.
   * - M2
     - A full write that misses takes a buffer, is READY (joins the ready
       list) and issues no read.
   * - M3
     - A clean line that leaves its context with ops queued (a yield with no
       free buffer, a strict end) goes to WB_WAIT with no write and reads
       again when a buffer is free.
   * - M4
     - A lone read corrected with demand scrub is written back straight from
       the decoder output.
   * - M5
     - Saves and yields go to the tail of a first-in first-out ready list.
       READY lines take a free context ahead of a fill, and a fill with no
       free context is written into its buffer as READY.
   * - M6
     - One end or idle write-back request reaches the tracker per cycle,
       contexts before idle lines.
   * - M7
     - In a cycle, buffers go to a save, then to a re-read, then to the
       accept. Re-reads are served ahead of new misses, as section 11 of the
       architecture asks.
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
       should say that a cancelled partial write is never applied, and that
       a scrub closes the run.
   * - M14
     - The scheduler returns one read per cycle and each pipeline's decoder
       takes one codeword per cycle.

7.1 The models and the line pipeline design
-------------------------------------------

The Line pipeline (snd_pipe) document was written alongside the models and
takes several of these points its own way. It states R1 (section 4.2, a
request to a lone read queues the read first), R2 (section 9) and R4 and R5
(section 4.1, an accept stalls when a return touches its entry in the same
cycle, and no release is granted while a request for the line is
presented). By its text and the line buffer RTL it also keeps R3, because a
fill that finds a free context reserves it as the codeword enters the
decoder, after which writes queue, and a fill written into a buffer is
masked by the byte-valid bits of its own cycle. None of this was checked by
simulation here. It closes the cancel run at a scrub (section 6), as the
models do (M11).

Its write-pending table (section 4.3) frees the entry at the write-back
decision and sends a later request of the line to WB_WAIT until the write
completes. At the level of messages this is the models' WB_WAIT with an empty
queue. The points where the document differs from the models, and which the
models therefore do not check, are the REREAD state, a full write miss that
goes to IDLE, write hits on IDLE lines that merge at once, a lone read
corrected with demand scrub that goes through a context, contexts reserved at
the decoder input, the op queue of a context, the stall of a request for a
line the READY picker loads, and the write-pending slots as a resource.
