.. ============================================================================
.. design_pipeline.rst : line pipeline microarchitecture
.. ============================================================================

==========================
Line pipeline (snd_pipe)
==========================

1. Structure
============

Each subchannel has one line pipeline, ``snd_pipe``. It takes requests from
four sources, orders every request to a line at its hazard tracker, replays
queued ops in four working-line contexts and talks to the scheduler through
the credited scheduler interface. One request is accepted per cycle and one op
is executed per cycle.

The units inside the pipeline are listed below.

========================  ======================================================
Module                    Function
========================  ======================================================
``snd_pipe``              Fill data merge, reorder buffer write register,
                          retain write register, unit wiring
``snd_source_arb``        Read, write and scrub intake FIFOs, source arbiter
                          and its waits, presented request
``snd_class_intake``      One atomic intake FIFO per class, class waits and
                          class pick, returned places (``amo_pop``)
``snd_hazard_tracker``    Accept decision, fill pipeline, buffer allocation
                          and commands, context end grants, fill routing and
                          error events, wiring of the four modules below
``snd_entry_table``       128 tracker entries and their line CAM, entry state
                          updates, READY, REREAD and read command pickers
``snd_context_load``      Context choice for READY loads, corrected lone
                          reads, fills and hits, line hand-over commands
``snd_wr_pending``        128-slot table of lines with a write in flight, with
                          its own line CAM
``snd_buf_ctrl``          Buffer free mask, count and watermark, idle timers,
                          IDLE write-back, write-out slots, encoder hand-off
``snd_line_buffer``       64 line buffers in two banks, byte-valid masks, poison
                          and line flags
``snd_op_pool``           512 op slots, next pointers, write data store, free
                          lists, cancel marks
``snd_vec_count``         Store entries held by vector ops, and the room flag
                          of their limit
``snd_replay_seq``        Four contexts, queue walk, issue, execute, FP shadow,
                          response queue (``snd_fifo``)
``snd_seq_context``       One context: working line, op queue, turn limits
``snd_vec_operand``       Vector operand reads ahead of issue, one operand
                          register per context
``snd_merge``             Lane extract, lane and strobe merge
``snd_free_list``         Count-up free list with a RAM queue of returned
                          indices
``snd_rr_pick``           Round-robin index pick over 64 or 128 requesters
``snd_retain_cache``      16 codewords of recently hot lines, tags and
                          replacement order (section 14)
========================  ======================================================

The decoder, encoder, atomic ALU, FP adder, vector adder and scheduler
interface are instantiated from their own units. ``snd_pipe`` also holds the
register of the retain write ahead of the encoder (section 14.3) and the fill
data select of a repaired patrol fill (section 14.4) and of a line read back
from its reorder slot (section 5.5).

2. Accept interface
===================

2.1 Sources and arbitration
---------------------------

Each source (atomics, AXI reads, AXI writes, scrub) enters intake FIFOs, so
every source can present one request per cycle. AXI reads, AXI writes and
scrub requests have a two-deep FIFO each, and atomics have one FIFO per class
(section 2.3). A round-robin arbiter presents one FIFO head per cycle to the
tracker. A write beat whose 64 strobes are all set is presented as a full
write, any other as a partial write.

A source is left out of arbitration while its next request cannot be taken.

* Every source waits while no pool slot is free.
* The write source alone waits while the write data store is full, so atomics
  and reads go on.
* The atomic source is eligible while any of its class intakes is. Each
  class intake keeps the waits of section 2.3 on its own.
* A source whose request stalled for lack of a tracker entry sits out until
  one is freed. A source that stalled for lack of a buffer sits out until a
  buffer is free, and is back in that cycle, so that a buffer freed under
  load is taken again at once.
* The scrub source takes part only when no other source is ready, or after it
  has waited 15 cycles, so it is never starved.

A presented request that stalls for any other reason (a same-cycle return on
its entry, a bank port, a pool or store entry) stays at the head of its FIFO
and the arbiter moves on to the next source.

The source grant is a register. Every input of the choice is a register too
(FIFO counts, the wait flags, the scrub wait, the free flags of the buffers,
pool slots and store entries), so the choice for the next cycle is made at
the end of the current one from the next values of these registers. The
grants are exactly those of a round-robin arbiter that chooses among the
sources eligible in the cycle of presentation, and the presented request
starts from a flop.

2.2 Accept outputs
------------------

The tracker accepts at most one request per cycle. The accepted request is
shown on the ``acc_*`` outputs in the cycle it is accepted, and that order is
the engine arrival order for its line. The signals are listed below.

================  ======  ===================================================
Signal            Width   Meaning
================  ======  ===================================================
``acc_valid``     1       A request is accepted in this cycle
``acc_kind``      3       READ 0, PWRITE 1, FWRITE 2, AMO 3, SCRUB 4
``acc_line``      33      Subchannel line address
``acc_offset``    6       Byte offset of an atomic, else 0
``acc_op``        4       Atomic op code, else 0
``acc_size``      3       Atomic size (log2 bytes), else 0
``acc_ref``       10      Atomic tag, or the reorder slot of a read
``acc_operand0``  128     First atomic operand
``acc_operand1``  128     Second atomic operand
``acc_operand2``  128     Third atomic operand, vector bytes 32 to 47
``acc_operand3``  128     Fourth atomic operand, vector bytes 48 to 63
``acc_wdata``     512     Write data, byte n in bits 8n+7 to 8n
``acc_wstrb``     64      Write strobes
``acc_src``       8       Requester of an atomic, else 0
``acc_class``     2       Class of an atomic, its intake, else 0
================  ======  ===================================================

``wr_accept`` pulses in the cycle a write beat is accepted, when its data is
already in the buffer or the write data store. Each source keeps its own
order, and the order between sources is free. Atomics keep their order
within each class.

2.3 Class intakes and the LINES limit
-------------------------------------

Atomics enter one intake FIFO per class, four FIFOs of four places each. A
request goes to the intake of ``amo_class`` with its requester
(``amo_src``), and both travel with it to the accept interface. The port
counts the places of each class and offers a request only to an intake with
room, so ``amo_ready`` is the room of the intake of ``amo_class`` and never
holds a handshake. The checker of the pipeline asserts that. In the cycle
after the tracker accepts an atomic, ``amo_pop`` pulses for its class and the
port gets the place back. The ports added for the classes are listed below.

======================  =====  ===  ==============================================
Port                    Width  Dir  Meaning
======================  =====  ===  ==============================================
``amo_src``             8      in   Requester of the atomic on ``amo_valid``
``amo_class``           2      in   Class intake it enters
``amo_pop``             4      out  Registered, bit c: a place of class c is
                                    given back
``cfg_admit_enable``    1      in   ADMIT_CTRL.ENABLE
``cfg_limit_lines``     32     in   ADMIT_LIMITc.LINES of class c in bits
                                    8c+7 to 8c
``acc_src``             8      out  Requester of the accepted atomic
``acc_class``           2      out  Class of the accepted atomic
======================  =====  ===  ==============================================

The atomic source takes the class intakes in round-robin order. The class
grant is a register, chosen beside the source grant from the next values of
the same registers, and the head of the granted intake is selected by the
one-hot grant. Its pointer moves only in a cycle in which the atomic source
is presented, so the classes take turns however often the atomic source wins
the source choice. An atomic taken in cycle t is presented in cycle t+1 when
its class and the atomic source are granted, as with the single atomic
intake of release 1.3.

Each class intake has the wait flags listed below. A class with a flag set
is left out of the class choice. A missing pool slot still holds every
source, because the pool is shared.

=========  ==========================================  ==========================
Wait       Set when the head of the class is refused   Cleared when
           for
=========  ==========================================  ==========================
Entry      A free tracker entry                        An entry is free
Buffer     A free line buffer                          A buffer is free, and the
                                                       class is back in that
                                                       cycle
Vector     Room below VEC_STORE_MAX or a free store    The vector op can take an
           entry                                       entry
LINES      The LINES limit of its class                The class holds fewer
                                                       entries than its limit,
                                                       or ENABLE is clear
=========  ==========================================  ==========================

A vector op at the store limit is therefore presented once, and from the
next cycle on only its own class intake is left out (Interface Specification,
section 15.5 as amended in section 17.5).

Each tracker entry records whether an atomic allocated it, and the class of
that atomic, until the entry is freed. Entries allocated by AXI reads, AXI
writes and scrub requests have no class. The entry table counts the entries
of each class. An allocating accept raises the count, and each of the four
events that free an entry lowers it: a fill leaving the decoder that leaves
the entry free, a context end to FREE, the write-back of an IDLE line and a
write completion with an empty queue. Each event frees one entry at most, so
a count falls by four at most in a cycle. The counts are exact in every
cycle, and the checker of the entry table compares them with the live
entries of each class.

With ``cfg_admit_enable`` set, an atomic that misses the CAM while its class
holds at least its LINES limit of entries is refused as if no entry were
free. A request that joins a held entry allocates nothing and is never
refused. The refusal is formed from the count and limit registers without
the CAM hit, which then selects it like the free-entry flag, so the accept
decision gains no logic depth. The register values are used directly, so a
write is seen from the cycle after the access. At its reset value of 255 a
LINES limit is never reached, because a pipeline has 128 entries.

A class at its LINES limit waits until one of its own entries is freed, and
no rule of the pipeline frees one sooner. An IDLE line of the class is
written back on its own idle counter (section 8), up to ``WB_DELAY`` cycles
later, because the early write-back rules look at free buffers and entries
and not at the waiting classes. An entry of the class whose queue is kept
filled by requests of other sources stays allocated and counted against the
class until those requests stop. In strict mode one AXI write to the line
every few write-back and read times is enough. Two tests of ``make test``
measure these waits against a bound of 600 cycles and are known issues.
In ``pipe_lines_idle`` (LINES 2, both entries on IDLE lines, ``WB_DELAY``
30,000) the refused atomic was answered after 30,050 cycles. In
``pipe_lines_busy`` (LINES 1, strict mode, a partial write to the held line
every 60 cycles for 6,000 cycles) it was answered after 11,337 cycles.

The measuring tests of the pipeline (hit latency, folding, FP chains, vector
ops and RMW rates) print the same figures as before the class intakes, with
ENABLE clear and, in their ``_admit`` runs, with ENABLE set at the reset
values of the limits (``make test``).

The classes share everything behind the accept decision, the READY picker
and the four contexts included. When the misses of a class fill in a burst,
their READY lines take the contexts in turn with the READY line of another
class. In the test ``pipe_class_lines`` of ``make test`` (class 0 at a
LINES limit of 32, misses with a 300-cycle read) a victim atomic of class 1
was accepted in the cycle after its handshake and answered up to 32 cycles
after it, against 14 cycles at the pipeline for the figure of 16 at the
ports. The figure was 25 cycles before the READY candidate was held until
its load, because a victim line could then be loaded past fills that the
pointer had not reached. The test is a known issue.

3. Stage map
============

3.1 Integer atomic on a buffered line
-------------------------------------

Cycle numbers below count from the handshake on ``amo_valid`` and
``amo_ready`` in cycle *a*. The same map holds for a line in a context and for
a line READY or IDLE in a buffer when a context is free.

=====  =====================================================================
Cycle  Action
=====  =====================================================================
a      Request written into the atomic intake FIFO
a+1    Arbitration, CAM lookup and accept. The op goes straight into its
       context's op queue. A buffered line is read from its bank and a free
       context is loaded in the same cycle
a+2    Issue (S0): the context is picked, the store is read for a write. The
       line read from the buffer arrives in the context
a+3    Execute (S1): lane extract, ALU, merge into the working line, response
       pushed
a+4    ``rsp_valid``
=====  =====================================================================

3.2 Fill and folded ops
-----------------------

Cycle *d* is the cycle of ``sch_rd_data_valid``. A context is reserved as the
codeword enters the decoder, so the queue is walked while the codeword is
decoded.

=====  =====================================================================
Cycle  Action
=====  =====================================================================
d      Codeword into the decoder, context reserved, entry to RUN, first
       pool read
d+2    Buffer read of the bytes written ahead of the fill
d+3    Decoder output, merged with the buffer's valid bytes, arrives in the
       context, the buffer is released and the first op issues
d+4    Execute of the first op
d+5    ``rsp_valid`` of the first op
=====  =====================================================================

The k-th op of an uncontended line answers at d+k+4, one per cycle.

3.3 FP adds
-----------

An FP add executes in S1 at cycle *t*, enters the adder at *t* and leaves it
at *t+3*, when its result is merged into its own context's line. Its response
is the old value, so it is pushed in S1 like that of an integer op. An op of
the same context whose bytes overlap an add in S1 or in the adder's first
stage is not issued. An overlapping op may execute at *t+3*, when it takes the
result by a bypass, so dependent adds retire one every 3 cycles and independent
ones issue every cycle.

Every atomic pushes its response in S1, so the response queue takes at most
one push per cycle and responses leave in issue order. While ``rsp_ready`` is
high a response is never held behind another, as the latency bound of the
Interface Specification, section 12.2, assumes. A response pushed at *t+3*
would meet the response of an integer op issued 3 cycles later, and the
backlog left by each such pair delays every later response by a cycle.

3.4 Atomic served by the retained line cache
--------------------------------------------

Cycle *a* below is the cycle in which the tracker accepts an atomic whose
line misses the tracker and the write-pending table and is held by the
retained line cache, with the scheduler interface idle and no read data
return in the way.

=====  =====================================================================
Cycle  Action
=====  =====================================================================
a      Accept: entry and buffer taken, the read joins the read pick register
a+1    Head read of the scheduler interface: lookup, hit, served, store read
a+2    Codeword into the decoder with the entry ID, no context reserved
a+5    Decoder output written to the entry's buffer, entry to READY
a+6    READY pick
a+7    READY load into a free context, head of the queue fetched, bank read
a+8    Line arrives in the context
a+9    Issue
a+10   Execute
a+11   ``rsp_valid``
=====  =====================================================================

At the ports ``amo_rsp_valid`` follows at *a+12*, within the 16 cycles of the
Interface Specification, section 14.2. ``pipe_retain_latency`` measured 11
cycles from acceptance to ``rsp_valid`` for clean and written-back lines. A
served codeword takes no context as it enters the decoder (section 14.2),
which costs the four cycles of the READY load against a read data return
that finds a context free.

3.5 Reads and the reorder buffer
--------------------------------

A lone read's fill is written to its reorder slot from the decoder output and
cannot wait. A read replayed in a context writes its slot from S1. The
sequencer does not issue a read in the cycle before a fill of a lone read
leaves the decoder, so the two never meet. ``rob_wr_*`` is registered.

3.6 Vector ops
--------------

A vector op reads its operand from the write data store at least one cycle
ahead of issue, into the operand register of its context
(``snd_vec_operand``). The first op of a turn is read in the cycle it lands
from the pool into its empty op queue, taking the read port ahead of the
heads already waiting, so that a vector op on a fill has its operand when
its line leaves the decoder. Any other vector op is read once it is at the
head of its op queue. No read is made while a write is at the head of any
context, because a write reads the store in its issue cycle. An operand that
arrives in the cycle its op issues goes straight to the execute stage. In the execute stage the vector adder
takes the operand from a register and the working line as seen by an
integer op, and the response (data 0) is pushed and the store entry freed
as for any atomic. The sum replaces the whole working line 3 cycles later.

The stages of a vector op that hits a buffered line are listed below, with
cycle *a* the handshake at the pipeline as in section 3.1.

=====  =====================================================================
Cycle  Action
=====  =====================================================================
a      Request written into the atomic intake FIFO
a+1    Accept: store entry taken and the operand written into it, op
       forwarded into the op queue of a context loaded in this cycle
a+2    Operand read from the store, the line arrives in the context
a+3    Issue (S0), the operand arrives
a+4    Execute (S1): operand register and working line into the adder,
       response pushed, store entry freed
a+5    ``rsp_valid``
a+7    Sum written into the working line, line dirty
=====  =====================================================================

For a line that is filling, the stages below were read from the trace of
``pipe_vec_fold``, with cycle *d* the cycle of ``sch_rd_data_valid``. The
head op's pool slot and store entry are both read while the codeword is in
the decoder, so the op issues in the cycle its line reaches the context, as
an integer op does.

=====  =====================================================================
Cycle  Action
=====  =====================================================================
d      Codeword into the decoder, context reserved
d+1    Pool read of the head op
d+2    Head op lands from the pool, operand read from the store
d+3    Line in the context, operand arrives, issue (S0)
d+4    Execute (S1), response pushed
d+5    ``rsp_valid`` of the first op
d+6    A write-back at once may be granted, as the sum is one cycle away
d+7    Sum written into the working line and taken by the encoder
=====  =====================================================================

The early read needs the pool's read port in cycle d+1 and the store's in
cycle d+2. A pool read of another context or a write at the head of a
context delays it, and the op then reads its operand as a head op, a cycle
or more later. A READY line's first op lands in the cycle after its load and
is read in the same way.

A vector op behind a vector op on its line issues 3 cycles after it and
takes the sum at the adder input (section 3.3), so the k-th folded vector
op answers at d+3k+2. Any other op behind a vector op waits until the sum
is in the working line. A scrub waits too, because its execute stage writes
the working line back unchanged and would overwrite the sum. A vector op
behind an FP add on its line executes as the FP result lands and takes it
by the bypass of section 3.3.

A context may be granted its end while the sum of its last vector op is in
the adder's last stage, but only as a write-back at once with no ops left in
its queue. The context shows the sum on its line output in the landing
cycle, so the encoder that takes the line in that cycle encodes the sum.
This keeps a context for 7 cycles from a fill to the encoder, one cycle
less than an end granted as the sum lands. An integer op keeps it for 6.

On a poisoned line the vector op answers POISON or SLVERR by the UE mode in
S1, and the sum is dropped, so the line and its dirty flag are unchanged.

4. Tracker entries
==================

4.1 States
----------

Each entry holds a line address, a state, a buffer index, the queue head,
tail and length, the context of a line in RUN, the reorder slot of a lone
read, the write-pending slot of a line in WB_WAIT, a pending-read flag, a
patrol flag and a held flag, set while a corrected lone read's line waits in
its reorder slot (section 5.5). The states are listed below.

===========  ==============================================================
State        Meaning
===========  ==============================================================
FREE         Unused
FILL         Read pending or in flight. A lone read has no buffer and no
             queued op, only its reorder slot
READY        Line in a buffer, ops queued, waiting for a context
RUN          Line in a context, or on its way into a reserved context
IDLE         Dirty line in a buffer with an empty queue
WB_WAIT      Ops queued behind a write of the line in the write-pending
             table, until that write completes
REREAD       Needs a buffer and a fresh read, or with the held flag a
             buffer and the line from its reorder slot
===========  ==============================================================

The tracker alone writes entry state. Every event touches its own entry. An
accept on an entry whose fill enters or leaves the decoder in that cycle, or
whose write completion returns in that cycle, stalls for one cycle, and so
does an accept that finds its line in the write-pending table as that write
completes. A release, write-back, save, load or re-read of a line is not
granted in a cycle in which a request for that line is presented, whether or
not it is accepted. The READY load is the exception: it is decided from
registers alone, and a request for the line it loads stalls for one cycle
instead.

4.2 Transitions
---------------

The transitions are listed below.

============  ===========================================  =================
From          Event                                        To
============  ===========================================  =================
FREE          Read miss (no buffer, read issued)           FILL
FREE          Partial write miss (buffer, merged at once)  FILL
FREE          Atomic or scrub miss (buffer, op queued)     FILL
FREE          Full write miss, line not in the             IDLE
              write-pending table (buffer, no read)
FREE          Any miss on a line in the write-pending      WB_WAIT
              table (op queued, no buffer)
FILL          Request to a lone read: the read is queued   FILL
              and a buffer taken, then the request joins
FILL          Write with an empty queue: merged at once    FILL
FILL          Codeword into the decoder, context free and  RUN
              no READY line waiting
FILL          Fill out, no context, ops queued             READY
FILL          Fill out, no context, empty queue, dirty     IDLE
FILL          Fill out, no context, empty queue, clean,    FREE
              or a lone read's fill
FILL          Lone read corrected with demand scrub        RUN, IDLE or
                                                           REREAD (5.5)
READY         Context free (READY picker or a hit)         RUN
IDLE          Write hit: merged at once                    IDLE
IDLE          Other hit with a free context                RUN
IDLE          Other hit, no free context                   READY
IDLE          Due for write-back, line to the              FREE
              write-pending table
RUN           Context ends clean with an empty queue       FREE
RUN           Context ends dirty with an empty queue,      FREE
              written back, line to the write-pending
              table
RUN           Context yields dirty with no buffer, or      WB_WAIT
              ends strict dirty with ops queued, written
              back, line to the write-pending table
RUN           Context ends dirty, saved                    IDLE
RUN           Context yields, saved                        READY
RUN           Context yields clean with no buffer, or      REREAD
              ends strict clean with ops queued, with or
              without a free buffer
WB_WAIT       Completion, empty queue                      FREE
WB_WAIT       Completion, ops queued                       REREAD
REREAD        Buffer taken ahead of new misses             FILL
============  ===========================================  =================

Requests to READY, RUN, WB_WAIT and REREAD lines, and non-write requests to
FILL and IDLE lines, join the queue. A line has at most one entry and at most
one slot in the write-pending table. An entry whose line holds a slot there is
in WB_WAIT and reads nothing until that write completes, and no entry is freed
with a read outstanding, so two DRAM operations for one line are never in
flight.

4.3 Write-pending table
-----------------------

A line leaves its entry when its write-back is decided, at a context end
granted as a write-back or when an IDLE line is due. The line address takes a
slot of the write-pending table (``snd_wr_pending``, 128 slots) and the entry
is freed, unless ops are still queued (a context that yields, or a strict end
with ops queued), when the entry stays in WB_WAIT on that slot. The slot index is the id of the write command
on ``sch_wr_cmd_id``, and the write completion frees the slot. Read commands
carry the entry index. Read data and write completions return on channels of
their own, so the two ids are separate name spaces and a read and a write may
carry the same id at once.

The table has its own line CAM, looked up in parallel with the tracker's. A
request that misses the tracker and hits the table takes a free entry in
WB_WAIT, with its op queued and no buffer. When the write completes, the
entry in WB_WAIT on that slot goes to REREAD, and the line is read again with
the write in it.

Two slots can be taken per cycle: the lowest free slot by the one context end
granted in that cycle, and the highest by an IDLE write-back. The IDLE
write-back takes the last free slot only while no context asks for a dirty
end, so the two never meet and the IDLE decision does not wait on the end
decision. A dirty context is not ended and an IDLE line is not written back
while the table has no slot for it. The context keeps its line and the idle
line its buffer, and both keep taking requests.

A completion frees its slot at the end of its cycle, and the slot can be
taken again from the next cycle. The entry in WB_WAIT on that slot leaves
WB_WAIT in the completion cycle itself, so a reused slot never wakes an
entry of the old write. A request that finds its line in the table in the
completion cycle of that line's write stalls for one cycle (4.1).

An entry is held from acceptance to the write-back decision, about R + 10
cycles, and a slot from the decision to the write completion, about W + 5
cycles, so 128 of each carry 0.5 RMW lines per cycle at R = W = 120. A lone
read holds an entry for about R + 4 cycles, so with a lone read between RMW
lines the entries are nearly all in use at R = 120, and the entry watermark
is asserted most of the time.

5. Contexts
===========

5.1 Context states
------------------

Each context holds the entry, the line address, the 512-bit working line,
dirty, poison and corrected flags, the strict flag sampled at load, a queue
pointer and count, the number of ops taken and an op queue of three fetched or
forwarded ops. For the retained line cache it also counts the ops other than
scrubs issued in the turn and holds the hot flag of the line (section 14.3).

=======  ====================================================================
State    Meaning
=======  ====================================================================
FREE     Unused
WAIT     Loaded, the line arrives later (from the decoder or a buffer bank)
RUN      Issuing
WB       Line waits for a write-out slot and the encoder
=======  ====================================================================

5.2 Loads
---------

Contexts are handed out in this order: the READY picker, a corrected lone
read (5.5), a fill entering the decoder when no READY line waits, then a hit
on a buffered line. A line's buffer is released when the line enters its
context.

The READY picker is a round-robin pick over the READY flags of the entries.
Its candidate register holds the entry, line address, buffer and queue head
of one READY entry, and keeps them until the READY load or a hit load takes
that entry. The pointer moves past an entry only when the register takes it,
so a candidate that waits for a context is never passed over, and a READY
line waits for at most the lines that the pointer reaches before it, each
once (Interface Specification, section 12.2). In the cycle of a load the
register takes the next READY entry after the loaded one, so READY loads
keep one per cycle. The candidate's fields do not change while it is READY,
and only its queue length, which can grow, is read from the entry.

A context whose line the encoder takes in this cycle counts as free and can be
loaded in the same cycle. The encoder reads the old line, poison flag and line
address, which change only at the end of the cycle. A READY line fetches the
head of its queue in the cycle of its load, because its line arrives from the
buffer in the next cycle. The READY load comes first in the order above so
that it depends on registers alone and the pool read address it gives does
not wait for any other decision. A hit load does not fetch in its cycle, to
keep the pool read address off the accept decision, and its new op is
forwarded instead.

5.3 Queue walk and forwarding
-----------------------------

One pool read per cycle serves the contexts round-robin. A fetched op lands
in its context's op queue two cycles after the read. A new op for a context
that has taken every queued op, with no fetch in flight and room in its op
queue, is forwarded straight into the op queue in the cycle it is accepted. In
any other case it is linked behind the queue tail and fetched in order. The
tail is linked only while the queue still holds an unfetched op, because a
taken op's slot may already be recycled.

5.4 Issue and ends
------------------

One op issues per cycle, round-robin among contexts whose head op is ready. An
atomic issues only when the response queue has room for it and for the
response in S1. A context ends when its queue is empty, its op queue is empty
and every op it issued has retired, so an FP result always lands in its own
line. The end is granted by the tracker.

* A clean line is released.
* A dirty line is written back at once in the cases of the Interface
  Specification, section 11.2, or when the context is strict. The working
  line goes from the context to the encoder, and the line address to the
  write-pending table.
* Otherwise the dirty line is saved in a free buffer as IDLE. With no buffer
  free in a bank whose write port is available, it is written back.

A context whose last FP result lands in this cycle may end in the same cycle,
but only as a write-back at once: when no ops are left in its queue and a
dirty line is written back at once by the rules above. The line counts as
dirty by that result, and the encoder reads it from the next cycle, once the
result is in it. A save or a release waits one more cycle. By the stage count a
line with one FP add then holds a context for 7 cycles from its READY load, so
four contexts carry more than 0.5 lines per cycle.

A context that has taken YIELD_OPS ops while a READY line waits stops taking
ops, issues what it holds, and yields (5.6). Its line is saved as READY with the rest of
its queue. With no buffer it is written back when dirty, or dropped and read
again when clean. In strict mode a context takes one op, then ends. A dirty line
is written back and the rest of the queue waits for a fresh read.

5.5 Demand scrub of a lone read
-------------------------------

A lone read whose fill is corrected on an unmarked device, with demand scrub
on, gets its data at once from the decoder output. The corrected line then
goes to a free context as a line with no ops and the dirty flag set, and is
written back or saved as IDLE by the usual end rules. With no context free it
is written into a free buffer as IDLE.

With neither, the line stays in the read's reorder slot, where the fill has
just written it for the R beat. The pipeline asserts ``rob_wr_keep`` with
that write, and the entry goes to REREAD with its held flag set. The front
end keeps the slot busy after the R beat until the line has been read back.
The entry takes a buffer as any REREAD entry does, ahead of new misses, and
its read goes to the scheduler interface marked held. There it leaves the
head of the read queue like a read served by the retained line cache, but
without a lookup, so it spends no read credit, sends no command and is not
counted by the cache's counters. A codeword of zeros enters the decoder in a
cycle without a read data return, within the bound of the served codeword
queue. It decodes clean in both ECC modes and under any mark, so the fill
raises no error event.

In decoder stage 1 the pipeline asks for the line, and the front end returns
it two cycles later, from a register, as the fill leaves the decoder. The
line then takes the place of the decoded line, at the select that gives a
repaired patrol fill its retained line (section 14.4). The fill goes to the
entry's buffer behind any bytes already written there, dirty and corrected
and not poisoned, and the held flag clears. Requests that met the entry
meanwhile are queued as for any read in flight, so the line turns READY with
ops queued, else IDLE, and is written back once by the usual rules. The line
has had one read command and one error event. The ports of the read-back
are listed below.

==================  =====  ===  ================================================
Port                Width  Dir  Meaning
==================  =====  ===  ================================================
``rob_wr_keep``     1      out  With ``rob_wr_valid``, keep the slot after its R
                                beat until its line is read back
``rob_back_valid``  1      out  Read back the line of a kept slot, in decoder
                                stage 1 of its held fill, from a register
``rob_back_slot``   7      out  The slot, from a register
``rob_back_data``   512    in   The line, in the second cycle after
                                ``rob_back_valid``
==================  =====  ===  ================================================

A held fill takes no context at the decoder input, as no served codeword
does, and it is never lone, so it never writes the reorder buffer. The held
line needs no storage of its own, because every lone read already holds its
slot.

5.6 Yield count
---------------

Each context counts the ops it takes in a turn, fetched from the pool or
forwarded, in a 7-bit counter that saturates at 127 and restarts at every
load. The op fetched in the cycle of a READY load counts. In every cycle the
count is compared with ADMIT_CTRL.YIELD_OPS as the register holds it, so a
write is seen by the contexts in the cycle after its access phase. A context
whose count is not zero and not below the value stops taking ops while a
READY line waits in its pipeline, and a yield flag holds it stopped to the
end of the turn. A count of zero never stops a turn, which makes a value of
0 act as 1 without a decode of its own.

The count is of ops taken, not issued. Up to three taken ops wait in the op
queue, and they issue before the turn ends. A turn that has a line waiting
from its start therefore issues exactly YIELD_OPS ops. A turn that has taken
at least as many ops as a new, lower value stops taking ops in the cycle
after the write and ends once the ops in its op queue and in the execute
stages have retired, at most three ops later.

The compare has two flops as inputs, the register field and the counter,
and its result meets the READY flag of the entry table before the fetch
request and the forward flag. The limit of release 1.3 was one bit of the
counter. Synthesis of the context alone (``make synth-unit
UNIT=snd_seq_context``) meets 320 MHz with 155 ps of slack on its worst
path, from ``issue_pop`` into the op queue, against 204 ps before the
change, because the op queue words are 10 bits wider. The worst path to
``fetch_req`` starts at ``fetch_land`` and has 763 ps. The engine as a whole
was not synthesized with the change.

The rest of the yield path is that of release 1.3. FP adds and vector ops in
flight at a yield retire into their own line before the end, and a line that
yields with ops still queued is saved as READY with the rest of its queue. A
strict context stops after one op whatever the value.

A turn that yields with ops of its line still queued in the pool makes the
residency hot (Interface Specification, section 14.3), whatever
RETAIN_CTRL.MIN_OPS. The context ORs a second term into its hot flag beside
the MIN_OPS compare: the context active, an op issued in the turn, the yield
flag set, the turn not strict and its unfetched count above zero. The term is
registered like the compare, so a yield that is decided in the cycle of the
end itself, by a line that turns READY in that cycle, does not count for that
turn. Only the hot flag changes, which the retained line cache reads when
the residency ends, so no stage and no bound moves. In the hot random traffic of
``pipe_hot_retain2_yield64`` and ``pipe_hot_retain2_yield1`` (one seed,
MIN_OPS 2, ``make test``) the cache served 123 hits at a YIELD_OPS of 64 and
125 at 1. Before the rule it served 19 at 1.

The victim latencies measured by the yield tests of the pipeline testbench
are listed below. Four hot lines hold the contexts with about 40 ops queued
each, and victim ops on buffered lines wait READY. The latency runs from
acceptance to ``rsp_valid``, and the bound is that of the Interface
Specification, section 17.7, with one response source and three other
contexts, one cycle less than at the ports. Each figure comes from
``make test TESTS=<test>``.

=======================  =========  ===========  =====  =====
Test                     Hot ops    YIELD_OPS    Worst  Bound
=======================  =========  ===========  =====  =====
``pipe_yield_64``        Integer    64           245    399
``pipe_yield_fp_64``     FP add     64           247    399
``pipe_yield_fp_8``      FP add     8            22     63
``pipe_yield_1``         Integer    1            8      21
``pipe_yield_fp_1``      FP add     1            13     21
``pipe_yield_fp_0``      FP add     0            13     21
=======================  =========  ===========  =====  =====

In ``pipe_yield_lower`` the value is lowered from 100 to a value of 1 to 4
while a victim waits behind turns of about 30 ops, and the victim responds 9
cycles after the write in every round, against a bound of 34 to 40.

6. Op pool
==========

A pool slot holds the op record listed below. Writes hold a write data store
index, whose entry holds the 512 data bits and 64 strobes.

================  =====  ====================================================
Field             Bits   Meaning
================  =====  ====================================================
kind              3      Request kind
offset            6      Byte offset of an atomic
op                4      Atomic op
size              3      Atomic size
ref               10     Tag, or reorder slot of a read
store             7      Write data store index, also of a vector op's operand
operand0          128    First operand
operand1          128    Second operand
src               8      Requester of an atomic, 0 for other kinds
class             2      Class under which the atomic was admitted, 0 for
                         other kinds
================  =====  ====================================================

The requester and class of an atomic come with it from its class intake and
stay with it to its response. The sequencer's response queue holds them
beside the tag, data and status, and the pipeline presents them with
``rsp_valid``, for every atomic including vector ops and POISON or SLVERR
answers. A lone read queued ahead of the request that joins its entry
carries zero in both fields. The ports added for the responses and the
yield count are listed below.

=================  =====  ===  ==================================================
Port               Width  Dir  Meaning
=================  =====  ===  ==================================================
``rsp_src``        8      out  Requester of the response on ``rsp_valid``
``rsp_class``      2      out  Class under which its request was admitted
``cfg_yield_ops``  7      in   ADMIT_CTRL.YIELD_OPS (5.6)
=================  =====  ===  ==================================================

Slots and store entries come from count-up free lists: indices are handed out
in order after reset, and returned indices pass through a RAM queue with a
three-entry prefetch. A slot is returned when its op executes, a store entry
when its write executes or is skipped.

Each queued partial write records its entry and stays open until a read,
atomic or scrub joins the same queue. A full write that joins the queue marks
every open partial write of its entry cancelled. The sequencer skips a
cancelled merge and frees its store entry. Because a read or atomic closes the
run, every op that returns data sees every write ahead of it.

7. Memories
===========

Every RAM sits behind ``snd_ram_1r1w`` with a one-cycle read. The memories of
one pipeline are listed below.

=====================  ==================  ==================================
Memory                 Size                Ports
=====================  ==================  ==================================
Line buffer, bank 0/1  2 x 32 x 512 bits,  W: fill (first), immediate merge,
                       byte mask           save. R: fill merge (first),
                                           context load, IDLE write-back
Pool payload           512 x 299 bits      W: enqueue. R: queue walk
Write data store       128 x 576 bits      W: queued write, vector operand.
                                           R: issue, vector operand
Slot free queue        512 x 9 bits        W: return. R: prefetch
Store free queue       128 x 7 bits        W: return. R: prefetch
Retained line cache    16 x 640 bits       W: encoder output. R: served read
=====================  ==================  ==================================

Next pointers (512 x 9 bits) are one register per slot, written in a generate
loop, so that a queue is walked at one slot per cycle without a RAM read
address coming from a RAM output. Synthesis builds them as registers and a
512-way read multiplexer, as it refuses arrays built from flops above 4,096
bits. The tracker entries, the write-pending table, byte-valid masks, buffer
flags, idle counters, contexts, cancel marks and the tags of the retained
line cache are flops as well.

A fill's bank read is scheduled from the fill pipeline one cycle ahead, and a
fill's bank write from the decoder output, so both always win their bank.
Saves and immediate merges pick a bank the fill leaves free, so a bank has
one writer per cycle. The bank takes the merge as its last choice, so that
the accept decision reaches only the write enable of the macro. A buffer is
allocated from a bank that has a free buffer, at most one per bank and cycle,
in the order: corrected lone read, save, re-read, new request. Each bank
allocates only its lowest free buffer, which is held in a register with a
valid flag and updated with the allocations and releases of the cycle. The read port
of a bank serves, in order: the fill merge, the READY load, the hit load and
the IDLE write-back read.

8. Write-back
=============

A write-back from a context goes from its working line to the encoder. An IDLE
line's write-back is decided in one cycle, when its entry is freed and its
line takes a write-pending slot, and its buffer is read in a later cycle, when
the bank read port is free. Between the two the buffer stays allocated and is
owned by the write-back alone, and it is released in the cycle of the read.
The bank output is captured in a register before it enters the encoder,
because the encoder computes its check symbols ahead of its own register.

Each IDLE buffer has an idle counter. A dirty IDLE line is written back when
the counter reaches ``WB_DELAY``, or at once by the rules of the Interface
Specification, section 11.2 (``WB_DELAY`` zero, strict mode, few free buffers
or few free tracker entries). The count of free buffers is updated one cycle
late from registered allocation and release masks. The watermark compares
that count against the mark raised by 2, the buffers one cycle can allocate,
so it may fire a cycle early and never fires late. The entry watermark is
registered from the count of free entries and keeps lines that wait out
``WB_DELAY`` from holding off new misses. No rule writes back an IDLE line
for a class intake that waits at its LINES limit (section 2.3).

A write-back takes one of 4 write-out slots before its line enters the
encoder, and the slot returns when the command leaves for the scheduler, so
the write-out queue of the scheduler interface never refuses a line and a lack
of write credits never holds a buffer. The line takes its write-pending slot in
the cycle the write-back is decided (4.3), and the write command carries that
slot as its id. Requests arriving from then on queue in an entry in WB_WAIT and
are replayed on a fresh read after the completion.

9. Errors
=========

The decoder status at the fill is applied as follows.

* An uncorrectable or poison fill poisons the line, unless a full write was
  already merged into its buffer. Only a full write clears poison.
* A fill corrected on an unmarked device sets the line's corrected flag, and
  its dirty flag when demand scrub is on (sampled as the fill leaves the
  decoder). A scrub op sets the dirty flag of a corrected line.
* A fill corrected on an unmarked device, or uncorrectable, pulses ``err_*``
  once, one cycle after the decoder output. ``err_patrol`` is set when the fill
  is the first read of an entry that a scrub request created, including an
  entry created in WB_WAIT by a scrub that found its line in the
  write-pending table. The scrub that joins an existing entry does not set
  it.
* An uncorrectable patrol fill whose line the retained line cache held at
  its check takes the retained line, is poisoned only if that line was
  written poisoned, and is made dirty (section 14.4). Its error event is
  unchanged.

Reads and atomics on a poisoned line answer by the UE mode sampled at execute:
POISON mode sets ``rob_wr_poison`` or status POISON, ERROR mode sets
``rob_wr_error`` or status SLVERR. A poisoned atomic writes nothing.

10. Timing notes
================

The paths that set the cycle are the accept decision (registered source
grant, line mux, 128-entry CAM compare, state decision, bank and context
choice) and the
execute stage (context line mux, FP bypass, lane extract, 128-bit ALU, byte
merge into the working line). RAM outputs are registered before logic, with
three exceptions that each pass one byte select before a register: the write
data store output merged by the execute stage, so a partial write is visible
to the next op in the next cycle, and the buffer bank output merged with the
decoder output or loaded into a context. The output of the retained line
cache's store passes the select of the decoder input (section 14.2) into the
syndrome stage of the decoder, as scheduler read data does from its port, and
for a repaired patrol fill it passes the poison share XOR and the fill data
select (section 14.4) into the merge with the buffer bank. No RAM read address
comes from a RAM output in the same cycle.

The tags of the retained line cache are compared in the cycle that loads the
read command register, from the head read, which comes from the read command
queue or the tracker's pick register. The hit chooses between serving and
sending the read, and its fan-out stays inside the scheduler interface: the
queue pop, the credit count, the command register and the served codeword
register. The tracker hands a read over whenever the queue has room, so the
hit does not reach the tracker. The retain write enters the encoder one cycle
after the context end, from a registered context index, so that the end
decision does not reach the encoder's check symbols.

The patrol check compares a registered line with the tags, beside the
lookup's compare, and its result only enables the store read and is
registered. The serve hold of the check cycle comes from the registered
patrol flag of the fill pipeline and adds a term from registers beside the
queue-empty term of the serve decision, not behind the tag compare. At the decoder output the repair
is the registered held flag and a compare of the registered status, which
selects the fill data and the poison and dirty flags of the fill.

The free-buffer count feeds the write-back decisions only. It is updated one
cycle late from the registered allocation and release masks, because a count
kept current from the allocation mask of the same cycle put a 64-bit adder
behind the accept decision, the worst path of the engine in synthesis. The
watermark reads the late count directly, with the raised mark (section 8), so
no adder lies between a register and the context end decision either. An
idle counter restarts one cycle after its event, from 1, for the same reason,
and the due check skips a counter in that cycle. The free lists issue their
RAM reads on registered counts alone, with three prefetch places, so that a
take does not reach a RAM address. The write-pending CAM runs in parallel with the
tracker CAM, and its hit only chooses among the miss cases. The READY
candidate's line, buffer and queue head are registered with its pick, and its
ready flag is registered too, cleared when a load takes the entry in the pick
cycle, so that the READY load and the pool read address it gives start from
registers and not from a 128-way entry multiplexer.

The read command is registered in the same way. The pick for the next cycle
is made from the pending-read flags of the next cycle (those of this cycle
less the command taken now) and from the round-robin start of the next cycle
(one past the command taken now). The line and patrol flag of the pick are
read through its one-hot vector. A read that an accept or a re-read starts
in this cycle joins last: its entry is compared with the pick by distance
from the start, and the nearer one is registered. The accept decision
therefore only selects the inputs of the command registers. The commands and
their order are exactly those of a pick made in the cycle of the command, so
read issue keeps its cycle and the buffer hold of the Interface
Specification, section 12.4, is unchanged.

The accept decision starts from registers and keeps encoders and adders off
its path, as listed below. None of these changes a cycle of any operation.

* The source grant is registered (2.1), so arbitration no longer precedes the
  CAM.
* The free flag and lowest free buffer of each bank are registered (7), so no
  find-first over the free mask lies on the accept path. The next pick is the
  first free buffer of the mask with or without the current pick, chosen by
  the bank's allocation of the cycle.
* The free lists keep their flag of fresh indices in a register, and report
  the valid flag of the next cycle for the source choice.
* The fields of the hit entry are read through the one-hot hit vectors, not
  the encoded hit index. A collision with a fill at the decoder or with a
  write completion is found in the same way, in the entry table and in the
  write-pending table.
* A context steps its count of unfetched ops from the loaded length and from
  its register in parallel, and the load, enqueue and fetch of the cycle only
  select the result. A hit load is decided last, so its queue head and
  length are the default load values of every context.
* The round-robin pickers over 64 and 128 requesters find the lowest request
  from a prefix OR in doubling steps.

11. Reset
=========

``rst_n`` is asserted asynchronously. Every control register is reset, the
busy flags of the write-pending table among them. RAM contents, entry fields
other than state and flags, line addresses of the write-pending table,
byte-valid masks and next pointers are not, because they are written before
they are read. While ``rst_n`` is low every ready and valid output is low.
The source readies come from a flop that reset clears and the first clock
edge with ``rst_n`` high sets, so the ports accept from the cycle after that
edge, and ``rst_n`` reaches no port as data. The engine holds no credits
until the scheduler grants them.

12. Measured results
====================

The unit testbench (``dv/unit/pipe``) measures the targets with fixed seeds.
Each figure below names the test that measured it, run by
``make test TESTS=<test>``. R is the read latency and W the write completion
latency of the scheduler model.

==========================================  =========  ===================  ========================
Target                                      Required   Measured             Test
==========================================  =========  ===================  ========================
Integer atomic on a buffered line,          4          4 (IDLE line and     ``pipe_hit_latency``
cycles from pipeline input to rsp_valid                line in a context)
k-th folded op, rsp_valid after the fill    d+k+7      d+k+4 (k = 1..64,    ``pipe_fold``
(R = 120)                                              one per cycle)
Dependent FP adds to one word               1 per 3    1 per 3              ``pipe_fadd_chain``
Independent FP adds                         1 per 1    1 per 1              ``pipe_fadd_chain``
RMW lines per cycle, atomics,               0.5        0.504                ``pipe_rmw_amo``
R = 120, W = 40
RMW lines per cycle, partial writes,        0.5        0.504                ``pipe_rmw_pwrite``
R = 120, W = 40
RMW lines per cycle with a read miss        0.5        0.500                ``pipe_rmw_mixed``
between lines, R = 120, W = 40
RMW lines per cycle, atomics,               0.5        0.504                ``pipe_rmw_amo_w120``
R = W = 120
RMW lines per cycle with a read miss        0.5        0.500                ``pipe_rmw_mixed_w120``
between lines, R = W = 120
Buffer hold, allocation to release,         about 125  125.0 mean           ``pipe_rmw_amo``
R = 120
Decoder latency                             3          3 (bound check)      every pipe test
Atomic served by the retained line cache,   15         11                   ``pipe_retain_latency``
acceptance to rsp_valid
RMW lines per cycle, atomics, cache on      0.5        0.504                ``pipe_rmw_amo_retain``
and no hits, R = 120, W = 40
RMW lines per cycle, partial writes,        0.5        0.504                ``pipe_rmw_pwrite_retain``
cache on and no hits, R = 120, W = 40
RMW lines per cycle with a read miss        0.5        0.500                ``pipe_rmw_mixed_retain``
between lines, cache on and no hits,
R = 120, W = 40
Vector op on a buffered line, cycles        7          5                    ``pipe_vec_latency``
from pipeline input to rsp_valid
k-th of 64 folded vector ops, rsp_valid     d+3k+7     d+3k+2 (k = 1..64)   ``pipe_vec_fold``
after the fill (R = 120)
Dependent vector ops to one line            1 per 3    1 per 3              ``pipe_vec_fold``
Vector ops queued on four lines in          1 per 1    96 in 96 cycles      ``pipe_vec_contexts``
contexts
RMW lines per cycle, one vector op per      0.5        0.504                ``pipe_vec_rmw``
line, R = W = 120
Buffer hold with one vector op per line,    128 at     125.5 mean, 203      ``pipe_vec_rmw``
allocation to release, R = W = 120          most       longest
Line hold with one vector op per line,      128 at     130 to 137 (fails)   ``pipe_vec_hold``
allocation to encoder capture, lines of     most
the steady state, R = W = 120
Line hold with one integer op per line,     none       129 to 136           ``pipe_rmw_amo_w120``
allocation to encoder capture, the same
Store entries held by vector ops at that    about 65   66 at peak           ``pipe_vec_rmw``
rate
Partial writes beside vector ops holding    no wait    24 accepted in 25    ``pipe_vec_limit``
96 entries                                             cycles, no vector
                                                       op retired
==========================================  =========  ===================  ========================

The vector targets at the pipeline are those of the Interface Specification,
section 15.6, less the port register and the response return, the two cycles
by which the integer hit differs between ``pipe_hit_latency`` and
``meas_hit_latency`` (one cycle, the response return, for the fold). A vector
op takes a context for 7 cycles from its fill to the encoder against 6 for
an integer op (section 3.6), so at 0.5 lines per cycle the four contexts
keep up with the fills, and the rate is that of integer ops. The buffer hold
counted here ends when a line enters its context. It is 126 cycles for a
line whose fill finds a context free, and longer for a fill that waits in
its buffer as a READY line, most of all while the first lines of the run
return faster than the contexts take them.

The line hold counts from the buffer's allocation to the cycle the encoder
takes the line (``pipe_vec_rmw`` and ``pipe_vec_hold`` record it for the
lines captured between the 200th and the 1,800th write). 1,320 of the 1,601
lines of that window took 130 cycles and the rest up to 137, against the
128 of the target. From the line's arrival in its context to the encoder a
vector op takes 4 cycles, the adder's 3 and the capture, so the 2 cycles
over are those from allocation to the context, 126 against 124 in the plan
(allocation 1, read 120, decoder 3). An integer op per line measures 129 on
the same count. ``pipe_vec_hold`` fails on it and is listed as a known
issue.

Each RMW test queues all 2,000 lines at once, so the sources stay full and
the pipeline runs at its own pace, and it measures the write commands per
cycle from the 200th to the 1,800th write, leaving out the start and the
drain. The test fails below 0.5. The line buffers set the ceiling of about
0.51 (Interface Specification, section 12.4). With a read miss between RMW
lines the lone reads share the tracker entries, which are then nearly all in
use, and the rate is 0.500. Before the write-pending table that test measured
0.427 lines per cycle. READY lines are loaded by the same path as IDLE lines,
but the hit latency of a READY line was not measured on its own.

``pipe_wp_race`` sends requests to a line at every offset around the
completion of its write-back and counts the requests that find the line in
the write-pending table in the cycle its write completes (2 in its run), so
that the stall of that case is taken.

The required figure of the served atomic is the 16 cycles of the Interface
Specification, section 14.2, less the cycle from ``rsp_valid`` to
``amo_rsp_valid``. The RMW tests with the cache on enable it with MIN_OPS 1,
so every RMW line is hot and its write-back takes an entry, and every line is
new, so nothing hits. They measure the same cycles as with the cache off.

13. Unit verification
=====================

The testbench drives the four sources, a scheduler and DRAM model with
variable latency, credits and error injection, and an independent reference
model that applies accepted requests in ``acc_*`` order and predicts every
response, reorder buffer line, error event and, after the engine drains, every
codeword in memory. The model keeps read ids and write ids apart. Bound
checkers (``snd_pipe_chk``, ``snd_hazard_tracker_chk``) check handshakes,
reset quiet, decoder timing, that every accepted read and atomic leaves
exactly once, that no line has two DRAM operations outstanding and no read or
write id is used twice, that an FP result lands in its own context, buffer
ownership, the registered bank picks against the free mask, the registered
source grant against a round-robin choice among the sources eligible in its
cycle, context hand-over, the write-out slot count, that a write-pending
slot is taken free and completed busy, that a line is in the write-pending
table once at most, and that every entry in WB_WAIT waits on a slot of its
own line. ``snd_entry_table_chk`` checks the registered read command: it
names an entry that still has its read pending, in FILL, with that entry's
line and patrol flag, it is offered in every cycle with a read pending, a
pending read leaves only when its command is taken, and no entry's read is
taken again before its fill has left the decoder. ``snd_vec_store_chk``
checks that no store entry is taken while held or returned while free, that
the count of ``snd_vec_count`` equals the entries held by vector ops and
never exceeds VEC_STORE_MAX, and that a vector result leaves the adder 3
cycles after its op, into the context and entry it was issued from. The
pipeline testbench applies vector ops in its reference model with the host's
binary32 add and, for bfloat16 lanes, a binary64 sum rounded once more.

Three deliberate test bugs were applied by hand to copies of the entry table
to show that these checks fire, and none is part of a make target. A
pending flag kept when its command is taken failed ``a_rd_once`` in
``pipe_scrub``, a new read registered with a clear patrol flag failed
``a_rd_wanted`` in ``pipe_scrub``, and a re-read left out of the command's
valid failed ``a_rd_offered`` in ``pipe_strict``.
For the retained line cache the pipeline checker also checks that
a served read's entry had handed a read to the scheduler interface and is
never also sent as a command, that a served codeword enters the decoder
within one cycle of its lookup plus one for each DRAM read outstanding at its
lookup, that the store's output and the served codeword register agree on the
cycle, and that no retain write reaches the write-out queue. The scheduler
interface checker (``snd_sched_if_chk``) checks that reads leave in the order
taken, as commands or served, that a patrol read is never served, that the
served codeword queue never overflows and that no read command is sent while
it holds a codeword. The tests with ``retain`` in their names run with the cache
enabled, and the testbench counts the hits at the observation point. The
tests are listed in ``dv/lists/pipe.list``.

For the repair of patrol fills the pipeline checker checks that a check is
followed by a patrol fill leaving the decoder, that a repair is exactly a
held line and an uncorrectable patrol fill, that the repaired line enters
its context or buffer dirty, and that ``ret_repair_valid`` comes in the cycle
of an uncorrectable patrol event. The cache checker checks a check against
its tags by the rule of a lookup and the codeword and poison flag it returns
against the last written, and the scheduler interface checker that no read
is served in a check cycle. ``pipe_patrol_repair`` corrupts the DRAM copies
of eight retained lines, one written back poisoned, patrols them alone, with
reads, atomics and a partial write queued behind the scrub, and several at
once, and checks every response against the model, one write-back of each
repaired line, reads served from the cache and from DRAM afterwards, and a
patrol read of a line the cache did not hold, which is not repaired. The
same test with the repair taken out of a copy of the tracker failed on the
first responses queued behind a repaired scrub.

For the requester fields and the yield count, ``snd_replay_seq_chk``
checks that ops of other kinds than atomics carry requester and class 0 and
that each response leaves with the tag, requester and class its op pushed
in the execute stage. The pipeline checker holds both fields stable while a
response waits for ``rsp_ready``, and the testbench compares them with the
request as sent. ``snd_seq_context_chk``, bound into every context, checks
that a context at or past YIELD_OPS (0 taken as 1) with a READY line waiting
neither requests nor takes an op and yields in the next cycle, that the yield
flag holds and blocks takes to the end of the turn, that the taken count
steps only with a take and saturates, and that a strict turn takes one op.
Two deliberate test bugs were applied by hand to copies of the design, and
neither is part of a make target. A compare of the count against one more
than YIELD_OPS failed ``a_yield_stop``, ``a_yield_take`` and ``a_yield_set``
in the FP yield test (``+test=yield_fp``) at a YIELD_OPS of 4, and a
requester changed in the response queue word of vector ops failed the
response checks of the checker and of the testbench in a run of
``pipe_rsp_class_hot``.

14. Retained line cache
=======================

14.1 Placement
--------------

The cache sits beside the scheduler interface. Its store is written only from
the encoder output and read only for a served read, each at most once a
cycle. The tags and the replacement order are flops. The rules are those of
the Interface Specification, section 14, and the unit is described in the
Design document, section 2.15.

14.2 Read path
--------------

The head read of the scheduler interface is looked up in every cycle. It
leaves the interface in the cycle the table below gives, which is its lookup
cycle. A patrol read is not looked up, so it always leaves as a command.

========================================  =====================================
Head read                                 Leaves as
========================================  =====================================
Hit, served codeword queue empty          Served. No credit, no command, store
                                          read in this cycle
Hit, a served codeword waits              Stays at the head
Miss, credit held, no served codeword     Command, loaded into the read
waiting or arriving                       command register
Miss otherwise                            Stays at the head
========================================  =====================================

The codeword leaves the store in the next cycle with the entry ID held in a
register since the lookup. The decoder input takes, in order: scheduler read
data, the head of the served codeword queue, and the codeword arriving from
the store. A served codeword that does not get the input is pushed into the
queue.

The scheduler interface gives the tracker the read data return's valid and
ID as they come from the port, and the served codeword's valid and ID
(``srv_fill_valid``, ``srv_fill_id``) apart, with the ID from registers. The
tracker reserves a context and stalls a request to the same entry only for a
return, so the return's valid never selects the ID ahead of the 128-way
entry reads and the accept decision. A served codeword takes no context on
its way in, and the fill stages carry it to the decoder output like a fill
that found no context: the line goes to its buffer and the entry to READY,
or a lone read's line to its reorder slot. An earlier build that passed the
served codeword to the tracker through the same select as the return missed
the clock by 80 ps by the estimate of ``make synth``, on the path from the
return's valid into the buffer pick. Reads are served only while the queue is empty, so it holds at most
two codewords: one pushed in the cycle of a lookup and one arriving after it.
No read command is loaded while the queue holds a codeword or one arrives, so
each cycle a served codeword waits is taken by the return of a DRAM read
outstanding at its lookup, and the wait ends within that many cycles.

The served read counts in RETAIN_LOOKUPn and RETAIN_HITn in its lookup cycle,
and every other non-patrol read counts as a lookup in the cycle it is loaded
into the command register, while ENABLE is set. ``ret_lookup_valid``,
``ret_hit_valid``, ``ret_line`` and ``ret_id`` show the same cycle.

14.3 Hot flag and retain writes
-------------------------------

Each context counts, up to 255, the ops other than scrubs that it issues in a
turn, and sets its hot flag once the count reaches MIN_OPS, from a register,
one cycle after the issue. A turn ends at least two cycles after its last
issue, so the flag is complete at the end. A turn that issued nothing is the
corrected lone read's write-back and is not hot. A line saved to a buffer
takes the flag into the buffer's flags, and a line loaded from a buffer takes
it back, so a READY line's next turn and an IDLE line's write-back keep it. A
fill clears it, because a fill starts a residency.

The encoder carries the flag, and a retain flag, with the line address and
write-pending slot. A write-back offers its codeword to the scheduler
interface and to the cache, with the flag as the cache's allocation bit. A
retain write is marked with both flags and goes to the cache alone.

A context end granted as a release, with an empty queue, a hot line and no
poison, sets the retain register when ENABLE is set. In the next cycle the
context's line and address, which stay until a new line arrives at the end
of that cycle, enter the encoder through the register's context index, unless
the write-back path uses the encoder in that cycle, which drops the retain
write. The entry is freed at the grant as for any release.

The encoder also carries the line's poison flag, which the cache keeps with
each entry for the repair below.

14.4 Patrol repair
------------------

The fill pipeline registers the patrol flag of every read data return, read
from its entry as it enters the decoder, and the line of the entry, and
passes both to stage 2, the check cycle of the Interface Specification,
section 14.4. The flag of stage 2 is ``trk_check_valid``. It asks the cache
about the line, which reads the held line's codeword in that cycle, and
holds the served reads of the scheduler interface for that cycle.

In the next cycle the fill leaves the decoder. The cache's registered held
flag and an uncorrectable status make the repair (``trk_repair_valid``).
``snd_ecc_extract`` takes the data bits of the codeword on the store output,
and removes the device 0 share of the poison pattern when the cache's
poison flag is set. The repair selects that line in place of the decoder's
line at the fill data select, which feeds the merge into a context, the
buffer write and the reorder write register. The fill's poison flag becomes
the cache's poison flag, and the fill is dirty. Nothing else of the fill
changes: its context or buffer, the entry's next state and the error event
are those of the unrepaired fill. A dirty line with the scrub op queued goes
to its context or buffer, and leaves by a context end or an IDLE write-back,
so the repaired codeword takes a write-pending slot, a write-out slot and a
write credit as any write-back.

``snd_pipe`` registers the repair and shows it as ``ret_repair_valid`` in the
cycle of the error event, which the tracker also registers from the decoder
output.
