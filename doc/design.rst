.. ============================================================================
.. design.rst : Soundings-AMO microarchitecture
.. ============================================================================

====================
Soundings-AMO Design
====================

1 Structure
===========

The engine is two identical line pipelines, one per subchannel, behind
shared request ports and shared management logic. Address bit 6 picks the
pipeline. Inside a pipeline every request for a line passes through one
hazard tracker, and the order in which that tracker accepts requests is the
engine arrival order of the line. Nothing after the tracker reorders the
operations of one line.

Everything runs on ``clk`` with the asynchronous active-low reset ``rst_n``.
The port behaviour is given in the Soundings-AMO Interface Specification.
This chapter describes the units and how a request moves through them. The
pipeline stages and the internals of the tracker, pool and sequencer are in
the Pipeline Design chapter, and the ordering models in the Protocol Models
chapter.

1.1 Units
---------

The units are listed below. Module names carry the ``snd_`` prefix. Units
marked per pipeline are instantiated inside ``snd_pipe``, once in each
pipeline.

.. list-table::
   :header-rows: 1
   :widths: 20 22 12 46

   * - Unit
     - Modules
     - Scope
     - Role
   * - AXI4 front end
     - ``axi_front``, ``axi_read``, ``axi_write``, ``axi_burst``,
       ``axi_rob``
     - shared
     - Splits bursts into line beats, classifies full and partial writes,
       holds the read reorder buffer, keeps per-ID R order, sends B
   * - Atomic port
     - ``amo_port``
     - shared
     - Takes requests, decodes op and size, checks alignment, routes by
       addr[6], answers illegal requests with DECERR
   * - Hazard tracker
     - ``hazard_tracker``
     - per pipeline
     - 128-entry line CAM, entry state, buffer allocation, DRAM read and
       write issue, every release and write-back decision. The ordering
       point
   * - Line buffer
     - ``line_buffer``
     - per pipeline
     - 64 lines in two banks, with byte-valid masks and poison bits
   * - Op pool and replay sequencer
     - ``op_pool``, ``free_list``, ``replay_seq``, ``seq_context``,
       ``rsp_queue``
     - per pipeline
     - 512-slot pool of per-line linked queues, 64-entry write data store,
       four working-line contexts, one op issued per cycle
   * - Atomic ALU
     - ``amo_alu``, ``fp_add``
     - per pipeline
     - Single-cycle integer and CAS unit, three-stage FP32 and FP64 adder
   * - Chipkill decoder
     - ``ecc_decoder``
     - per pipeline
     - Three-cycle decode of eight RS(10,8) codewords with the location
       cross-check and erasure mode
   * - Merge and encoder
     - ``merge``, ``ecc_encoder``, ``gf_mul_const``
     - per pipeline
     - Byte-lane merge into the working line, RS encode with the poison
       pattern
   * - Scheduler interface
     - ``sched_if``
     - per pipeline
     - Credit counters, read command queue, write-out queue, returns
   * - Response return
     - ``resp_return``
     - shared
     - Merges the responses of both pipelines and the DECERR responses onto
       the atomic response channel
   * - Registers
     - ``regs``
     - shared
     - APB register file and mode registers
   * - Patrol scrubber
     - (not yet built)
     - shared
     - Walks the line range and sends scrub requests to both pipelines
   * - Error log
     - (not yet built)
     - shared
     - Per-device counters, record FIFO and threshold interrupt

The common modules are ``fifo`` (flop FIFO), ``rr_arbiter`` (round-robin
arbiter with one-hot grant) and ``ram_1r1w`` (RAM wrapper with a write mask
and a registered read). Sizes and field widths are localparams in the
include files under ``rtl/include``.

1.2 Block diagram
-----------------

The diagram below shows pipeline 0 with the shared units. Pipeline 1 is the
same, with its own scheduler interface ``sch1_*``, and connects to the same
shared units.

::

         AXI4 slave            atomic request             APB4
             |                       |                      |
     +-------v--------+      +-------v-------+       +------v------+
     |   axi_front    |      |   amo_port    |       |    regs     |
     |  burst split,  |      | decode, route |       +------+------+
     | reorder buffer |      +-------+-------+              | cfg_* to
     +-------+--------+              |                      | both pipelines
             | beats                 | amo
             |                       |                +-----------------+
             |                       |                | patrol scrubber |
             |                       |                |    (to come)    |
             |                       |                +--------+--------+
     +-------|-----------------------|-------------------------|-------------+
     |       v                       v           pipeline 0    | scrub       |
     | +-----------------------------+---+                     |             |
     | | intake, source arbiter          |<--------------------+             |
     | +----------------+----------------+                                   |
     |                  | acc_*                                              |
     | +----------------v----------------+  rd cmd  +------------+           |
     | | hazard tracker, 128 entries     +--------->|  sched_if  |<===========> sch0_*
     | +----+-------------------+--------+          |  credits   |           |
     |      |                   |                   +--+------^--+           |
     | +----v-------+   +-------v------+         fill  |      | wr cmd       |
     | | op pool,   |   | line buffer, |       +-------v----+ |              |
     | | data store |   | 2 x 32 lines |       | ecc_decoder| |              |
     | +----+-------+   +--+-------^---+       +-------+----+ |              |
     |      |              |       |                   |      |              |
     | +----v--------------v-------+-----+             |      |              |
     | | replay sequencer, 4 contexts,   |<------------+      |              |
     | | amo_alu, fp_add, merge          |       +------------+-+            |
     | |                                 +------>| ecc_encoder  |            |
     | +--+------------+-------------+---+       +--------------+            |
     |    |            |             |                                       |
     +----|------------|-------------|---------------------------------------+
          v            v             v
      read lines     err_*     +--------------------+
      to axi_front   to the    |    resp_return     +----> atomic response
                     error log | (both pipelines,   |
                               |  DECERR from port) |
                               +--------------------+

2 Unit Interfaces
=================

The port lists of the unit modules are contracts between units. Each
interface is listed below from the module headers in ``rtl/``. Handshakes
named valid and ready transfer in a cycle where both are high.

2.1 Atomic port to pipeline
---------------------------

``snd_amo_port`` drives one request interface per pipeline (prefix ``amo0_``
and ``amo1_``, or ``amo_`` at ``snd_pipe``). Only legal requests appear here, in
handshake order.

=============  =====  ===  ===================================================
Signal         Width  Dir  Meaning
=============  =====  ===  ===================================================
``valid``      1      out  Request valid
``ready``      1      in   Pipeline intake ready
``line``       33     out  Subchannel line address, addr[39:7]
``offset``     6      out  addr[5:0]
``op``         4      out  Op code
``size``       3      out  Size code
``tag``        10     out  Request tag
``operand0``   128    out  First operand as received
``operand1``   128    out  Second operand as received
=============  =====  ===  ===================================================

2.2 DECERR path
---------------

Illegal requests go from ``snd_amo_port`` to ``snd_resp_return`` on the
interface below. The response data is 0 and the status DECERR.

=================  =====  ===  ===============================================
Signal             Width  Dir  Meaning
=================  =====  ===  ===============================================
``decerr_valid``   1      out  Illegal request to answer
``decerr_ready``   1      in   Taken by the response return
``decerr_tag``     10     out  Its tag
=================  =====  ===  ===============================================

2.3 AXI front end to pipeline
-----------------------------

``snd_axi_front`` drives read beats and write beats to each pipeline
(prefixes ``rd0_``, ``rd1_``, ``wr0_`` and ``wr1_``, or ``rd_`` and ``wr_``
at ``snd_pipe``). A read beat is sent only after it holds a reorder buffer
slot.

=============  =====  ===  ===================================================
Signal         Width  Dir  Meaning
=============  =====  ===  ===================================================
``rd_valid``   1      out  Read beat valid
``rd_ready``   1      in   Pipeline intake ready
``rd_line``    33     out  Subchannel line address of the beat
``rd_rob``     7      out  Reorder buffer slot of the beat (0 to 79)
``wr_valid``   1      out  Write beat valid
``wr_ready``   1      in   Pipeline intake ready
``wr_line``    33     out  Subchannel line address of the beat
``wr_data``    512    out  WDATA of the beat
``wr_strb``    64     out  WSTRB of the beat
``wr_accept``  1      in   One pulse per write beat accepted by the tracker,
                           in beat order
=============  =====  ===  ===================================================

The front end counts ``wr_accept`` pulses per pipeline and sends the B of a
burst once every beat of it has been accepted.

2.4 Pipeline to reorder buffer
------------------------------

Each pipeline writes read results into its bank of the reorder buffer
(prefix ``rob0_`` and ``rob1_`` at ``snd_axi_front``, ``rob_`` at
``snd_pipe``). There is no backpressure, because the slot was reserved
before the beat was sent.

==================  =====  ===  ==============================================
Signal              Width  Dir  Meaning
==================  =====  ===  ==============================================
``rob_wr_valid``    1      out  Line data for one read beat
``rob_wr_slot``     7      out  Reorder buffer slot
``rob_wr_data``     512    out  The line
``rob_wr_poison``   1      out  Line poisoned, POISON mode (RUSER 1)
``rob_wr_error``    1      out  Line poisoned, ERROR mode (RRESP SLVERR)
==================  =====  ===  ==============================================

2.5 Pipeline to response return
-------------------------------

Each pipeline hands atomic responses to ``snd_resp_return`` (prefix ``rsp0_``
and ``rsp1_``, ``rsp_`` at ``snd_pipe``). The response return takes its three
sources round-robin, one response per cycle.

===============  =====  ===  =================================================
Signal           Width  Dir  Meaning
===============  =====  ===  =================================================
``rsp_valid``    1      out  Response valid
``rsp_ready``    1      in   Taken by the response return
``rsp_tag``      10     out  Tag
``rsp_data``     128    out  Old value, right-aligned
``rsp_status``   2      out  OKAY, POISON or SLVERR
===============  =====  ===  =================================================

2.6 Configuration
-----------------

``snd_regs`` drives the mode settings to both pipelines, and the mark of
subchannel N to pipeline N (``cfg_markN_valid`` and ``cfg_markN_device`` at
``snd_regs``, ``cfg_mark_valid`` and ``cfg_mark_device`` at ``snd_pipe``).
The register file clears the valid bit of a mark whose device is above 9.

======================  =====  ===  ==========================================
Signal                  Width  Dir  Meaning
======================  =====  ===  ==========================================
``cfg_strict``          1      in   MODE.STRICT
``cfg_ue_error``        1      in   MODE.UE_ERROR
``cfg_demand_scrub``    1      in   MODE.DEMAND_SCRUB
``cfg_wb_delay``        16     in   WB_DELAY
``cfg_mark_valid``      1      in   MARKn.VALID and DEVICE at most 9
``cfg_mark_device``     4      in   MARKn.DEVICE
======================  =====  ===  ==========================================

2.7 Scrub requests
------------------

The patrol scrubber sends scrub requests to each pipeline on the interface
below. Until the scrubber is built, ``scrub_valid`` is tied low.

=================  =====  ===  ===============================================
Signal             Width  Dir  Meaning
=================  =====  ===  ===============================================
``scrub_valid``    1      in   Scrub request
``scrub_ready``    1      out  Accepted into the intake
``scrub_line``     33     in   Subchannel line address
=================  =====  ===  ===============================================

2.8 Error events and accept interface
-------------------------------------

The error event outputs ``err_*`` and the tracker accept interface ``acc_*``
of ``snd_pipe`` are specified in the Interface Specification, sections 9.5
and 6.2, because tests observe them.

2.9 Scheduler interface unit
----------------------------

``snd_sched_if`` sits between the tracker and encoder on one side and the
scheduler ports on the other. It holds the two 8-bit credit counters, a read
command queue and the write-out queue of ``WRQ_DEPTH`` = 4 codewords, so a
lack of write credits never holds a line buffer. The scheduler-side ports are
those of the Interface Specification, section 2.4. The engine-side ports are
listed below.

=================  =====  ===  ===============================================
Signal             Width  Dir  Meaning
=================  =====  ===  ===============================================
``rd_valid``       1      in   Read command from the tracker
``rd_ready``       1      out  Taken into the read command queue
``rd_line``        33     in   Line address
``rd_id``          7      in   Tracker entry
``wr_valid``       1      in   Write command from the encoder
``wr_ready``       1      out  Taken into the write-out queue
``wr_line``        33     in   Line address
``wr_id``          7      in   Tracker entry
``wr_codeword``    640    in   Codeword
``fill_valid``     1      out  Read data return, never held back
``fill_id``        7      out  Tracker entry
``fill_codeword``  640    out  Codeword read
``done_valid``     1      out  Write completion, never held back
``done_id``        7      out  Tracker entry
=================  =====  ===  ===============================================

2.10 Decoder
------------

``snd_ecc_decoder`` takes one codeword per cycle and delivers its result
exactly 3 cycles later, whatever the outcome. The rules are those of the
Interface Specification, sections 8.6 to 8.8. ``in_meta`` carries the
caller's context (tracker entry and flags) alongside the data.

=================  ======  ===  ==============================================
Signal             Width   Dir  Meaning
=================  ======  ===  ==============================================
``in_valid``       1       in   Codeword valid
``in_codeword``    640     in   Codeword
``in_meta``        META_W  in   Caller data, returned with the result
``mark_valid``     1       in   A device is marked, sampled with in_valid
``mark_device``    4       in   Marked device
``out_valid``      1       out  in_valid delayed by 3 cycles
``out_line``       512     out  Corrected line, or raw data
``out_status``     2       out  DEC_CLEAN, DEC_CORRECTED, DEC_UE, DEC_POISON
``out_device``     4       out  Device corrected
``out_marked``     1       out  The correction was on the marked device
``out_meta``       META_W  out  in_meta delayed by 3 cycles
=================  ======  ===  ==============================================

2.11 Encoder
------------

``snd_ecc_encoder`` encodes one line per cycle with a fixed latency of one
cycle, adding the poison pattern when ``in_poison`` is set.

=================  ======  ===  ==============================================
Signal             Width   Dir  Meaning
=================  ======  ===  ==============================================
``in_valid``       1       in   Line valid
``in_line``        512     in   Line data
``in_poison``      1       in   Write the line poisoned
``in_meta``        META_W  in   Caller data (tracker entry, line address)
``out_valid``      1       out  Codeword valid
``out_codeword``   640     out  Codeword (Interface Specification, 8.1)
``out_meta``       META_W  out  in_meta with the codeword
=================  ======  ===  ==============================================

2.12 Atomic ALU and FP adder
----------------------------

``snd_amo_alu`` is combinational. Values are right-aligned in 128 bits and
the result bits above the size are don't-care, because the merge writes only
the bytes of the size. ``write`` is low for a CAS whose compare failed, and
the sequencer then leaves the line and its dirty bit untouched.

================  =====  ===  ================================================
Signal            Width  Dir  Meaning
================  =====  ===  ================================================
``op``            4      in   Op code
``size``          3      in   Size code
``old_value``     128    in   Old value from the working line
``operand0``      128    in   Operand 0
``operand1``      128    in   Operand 1
``result``        128    out  New value
``write``         1      out  The new value is to be written
================  =====  ===  ================================================

``snd_fp_add`` adds ``in_a`` (old value) and ``in_b`` (operand0) in three
stages, in FP64 when ``in_double`` is set and in FP32 on bits [31:0]
otherwise. ``out_valid``, ``out_result`` and ``out_meta`` follow the inputs
by exactly 3 cycles. ``in_meta`` carries the context, so the result is
merged into the line it came from.

================  ======  ===  ===============================================
Signal            Width   Dir  Meaning
================  ======  ===  ===============================================
``in_valid``      1       in   Operation valid
``in_double``     1       in   FP64, else FP32
``in_a``          64      in   Old value
``in_b``          64      in   Operand 0
``in_meta``       META_W  in   Context and lane
``out_valid``     1       out  Result valid
``out_result``    64      out  Sum, FP32 results on bits [31:0]
``out_meta``      META_W  out  in_meta with the result
================  ======  ===  ===============================================

2.13 Register file
------------------

``snd_regs`` has the APB4 ports of the Interface Specification, section 2.5,
without PPROT, and the configuration outputs of section 2.6. It decodes the
address in the setup phase and drives PRDATA and PSLVERR from flops in the
access phase. At the top level every ready output, PREADY included, is gated
with ``rst_n`` so that it is low in reset.

3 Request Flow
==============

3.1 Intake
----------

The atomic port registers each request and decodes it in the next cycle. An
illegal op, an illegal op and size pair or a misaligned address goes to the
response return as DECERR and never reaches a pipeline. A legal request
goes to the intake of its pipeline.

The AXI front end splits each burst into beats, one line each. A read beat
first reserves a reorder buffer slot. A write beat whose 64 strobes are all
set is a full write, and any other is a partial write. Beats go to their
pipeline's intake in burst order.

Accepted read bursts wait in the AR queue, and beats are generated from the
burst at its head at one beat per cycle. The reorder slot of a beat records
its ID and whether it ends its burst. The held beats of one ID form a chain
through their slots in AR order. A new beat is linked behind the youngest held
beat of its ID, which is found by comparing the ID with every held slot of
both banks, and it starts a new chain when there is none. The first beat of a
chain may go out on R once its line is filled. Each bank picks among its
ready beats round-robin, the two banks take turns, and a slot is freed as its
line is read out, which passes the head of the chain to the next beat. No
table of outstanding bursts is kept, so the reads in flight are bounded by
the reorder slots alone. At 0.5 beats per cycle per pipeline the 80 slots of
a bank cover a hold of 160 cycles, which is above the hold of a lone read at
a 120-cycle read latency, so AR takes one single-beat burst per cycle
(``make test``, tests ``meas_axi_ports`` and ``axi_ar_rate``).

The read side holds the structures listed below.

=======================  ========  ==========================================
Structure                Size      Held
=======================  ========  ==========================================
AR queue                 4 bursts  From AR handshake until the burst's last
                                   beat is generated
Dispatch queue           2 beats   Per pipeline, until the intake takes the
                                   beat
Reorder buffer bank      80 slots  Per pipeline, from beat generation until
                                   the line is read out for R
R output queue           2 beats   From read-out to the R handshake
=======================  ========  ==========================================

Each pipeline takes its four sources (atomics, AXI reads, AXI writes, scrub)
round-robin into the tracker, at one request per cycle. Within a source,
order is kept. A source whose next request needs a resource that is
exhausted, a write data store entry for example, is skipped while the
others go on. Scrub requests have the lowest weight but are never starved.

3.2 Tracker
-----------

The tracker looks the line up in its CAM and acts on the entry state
(section 4). It alone changes entry state. The sequencer and the write-back
path ask it to release an entry or to start a write-back, and it grants the
request only in a cycle where no request for the same line is accepted. A
release therefore never leaves a newly queued op behind.

Every resource an accepted request needs is reserved at acceptance: the pool
slot, the store entry of a queued write, the tracker entry and, where one is
needed, a line buffer. Nothing after the tracker can refuse a request. The
tracker stalls instead of accepting when a resource is missing.

A write whose line has a buffer and an empty queue merges into the buffer
at once and sets the byte-valid bits of its bytes. When the fill arrives,
only bytes without a valid bit take fill data, so earlier writes survive the
fill. A write that must queue puts its data in the write data store. A full
write that joins a queue cancels the merge of the partial writes ahead of
it, back to the last read or atomic in the queue. The entry records where
the current run of partial writes starts, and the full write marks the run
cancelled. The sequencer skips the cancelled merges and frees their store
entries. Because a read or an atomic ends a run, every op that returns data
still sees every write ahead of it.

3.3 Fill
--------

A fill is decoded in 3 cycles. A fill of a line that has no buffer (a lone
read) goes straight to the reorder buffer slot of its read. The entry is then
freed, unless the fill was corrected on an unmarked device with demand scrub
on. In that case the corrected line is treated like a dirty line whose
context has ended (section 5.3), so it is written back.

A fill with ops queued goes into a free context, merged with the buffer's
byte-valid bytes, and the line's buffer is released as the line enters the
context. The context is reserved as the codeword enters the decoder, and
only while no READY line waits for one. Otherwise the fill is written into
the buffer and the line waits as READY. A fill with no op queued (a line
whose only requests were writes merged at once) is written into the buffer,
and the line becomes IDLE.

3.4 Replay
----------

The sequencer issues one op per cycle, round-robin among the contexts that
have an op ready. The effect of each op on the working line is listed below.

===============  ==============================  ==============================
Op               Working line                    Result
===============  ==============================  ==============================
AXI read         none                            Line and poison flag to the
                                                 reorder buffer slot
Partial write    Strobed bytes merged from the   none
                 store
Full write       Line replaced, poison cleared   none
Atomic           Lane read, ALU result merged    Old value and status to the
                 by byte mask, skipped on a      response queue
                 poisoned line
Scrub            Dirty if the fill was           none
                 corrected on an unmarked
                 device
===============  ==============================  ==============================

3.5 Write-back
--------------

A dirty line leaves through the encoder, from its context or from its
buffer, into the write-out queue of the scheduler interface. The entry enters
WB_WAIT the moment the write-back is decided, so requests that arrive from
then on queue behind it and are replayed on a fresh read after the write
completes. A line buffer that held the line is released when the encoder has
captured it.

4 Entry States
==============

4.1 States
----------

A tracker entry holds one line from its first request to its release or to
the completion of its last write. The states are listed below (the
``ENT_*`` localparams of ``snd_pipe.vh``).

=========  ======================  ===========================================
State      Line data               A new request for the line
=========  ======================  ===========================================
FREE       not in the engine       Allocates an entry (section 4.2)
FILL       read pending or in      Joins the queue. An entry without a buffer
           flight                  takes one now. A write with an empty queue
                                   merges into the buffer at once.
READY      in a buffer, waiting    Joins the queue
           for a context
RUN        in a context, or on     Joins the queue, forwarded to the context
           its way there
IDLE       dirty, in a buffer, no  A write merges into the buffer at once and
           op queued               restarts the idle count. Any other request
                                   joins the queue and loads the line into a
                                   free context, or leaves it READY.
WB_WAIT    write decided or in     Joins the queue, replayed after a new read
           flight
REREAD     released, ops queued    Joins the queue, replayed after the read
=========  ======================  ===========================================

4.2 Allocation
--------------

A request that misses allocates an entry as follows:

* A lone AXI read takes no buffer and issues the read.
* A full write takes a buffer, writes it and needs no read. The line is
  dirty and has no op queued.
* Any other request takes a buffer and issues the read. A partial write
  merges into the buffer at once.

4.3 Transitions
---------------

The transitions are listed below. Every release and every write-back
decision is taken by the tracker, and only in a cycle without an accept for
the same line.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - From
     - To
     - When
   * - FREE
     - FILL
     - Miss of any request other than a full write. The read is sent when a
       read credit is held.
   * - FREE
     - IDLE
     - Miss of a full write, merged into a new buffer
   * - FILL
     - FREE
     - Fill of a lone read, unless it is kept for demand scrub
   * - FILL
     - RUN
     - Fill with ops queued, a context free and no READY line waiting for
       one, or a corrected lone read kept for demand scrub with a context
       free
   * - FILL
     - READY
     - Fill with ops queued and no context taken, written to the buffer
   * - FILL
     - IDLE
     - Fill with no op queued and a dirty line (writes merged before it),
       written to the buffer, or a corrected lone read kept for demand scrub
       that finds a buffer but no context
   * - FILL
     - REREAD
     - Corrected lone read kept for demand scrub that finds neither a
       context nor a buffer
   * - READY
     - RUN
     - A context loads the line, and the buffer is released
   * - RUN
     - FREE
     - Context ends with an empty queue and a clean line
   * - RUN
     - IDLE
     - Context ends with an empty queue and a dirty line, while WB_DELAY is
       not 0, the line is in folding mode, at least 8 buffers are free and
       one can take the line
   * - RUN
     - WB_WAIT
     - Context ends with a dirty line in any other case, or yields with a
       dirty line and no free buffer
   * - RUN
     - READY
     - Context yields after 64 ops, and the line is saved to a free buffer
   * - RUN
     - REREAD
     - Context yields with a clean line and no free buffer
   * - IDLE
     - RUN
     - A request other than a write arrives and a context is free
   * - IDLE
     - READY
     - A request other than a write arrives and no context is free
   * - IDLE
     - WB_WAIT
     - WB_DELAY idle cycles pass, WB_DELAY is 0, STRICT is set, or fewer
       than 8 buffers are free
   * - WB_WAIT
     - FREE
     - Write completes with an empty queue
   * - WB_WAIT
     - REREAD
     - Write completes with ops queued
   * - REREAD
     - FILL
     - A buffer is taken, ahead of new misses, and the read is sent

5 Replay Sequencer
==================

5.1 Contexts
------------

Each pipeline has four contexts. A context holds one line in a 512-bit
working register, with its dirty bit, its poison bit, a flag for a fill
corrected on an unmarked device, the tracker entry, the number of ops issued
since the line entered, and the number of ops in flight. The STRICT setting
is sampled into the context when the line enters it.

5.2 Issue rules
---------------

* One op is issued per cycle, round-robin among the contexts that have an op
  ready, so a line waits at most three issue cycles behind other lines.
* Ops of one line issue in queue order, including ops that join the queue
  while the line is in its context. An enqueue to a queue being drained is
  forwarded so that the context sees it in the next cycle.
* An integer result is forwarded to the next op of the same context in the
  next cycle.
* An op that overlaps the bytes of an FP add in flight waits for its result.
  Dependent FP adds therefore issue one every 3 cycles, and independent ones
  every cycle.
* FP results carry their context, so a result always lands in its own line.
* Issue stops while the atomic response queue of the pipeline cannot take
  another response.
* In strict mode a context issues at most one op.

5.3 End of a context
--------------------

A context ends when its queue is empty and every op it issued has retired.
It also yields, after its ops retire, when it has issued 64 ops while a
READY line waits for a context. When a context ends with an empty queue, the
tracker decides:

* A clean line is released.
* A dirty line is written back at once when WB_DELAY is 0, when fewer than 8
  buffers are free, or in strict mode. The working line goes straight to the
  encoder.
* Otherwise the dirty line is saved to a free buffer as IDLE and written back
  after WB_DELAY idle cycles, or earlier when fewer than 8 buffers are free.
* A line that must be saved and finds no free buffer is written back (dirty)
  or released (clean).

A yielding context saves its line to a free buffer and puts it back on the
ready list. With no free buffer, a dirty line is written back and a clean
one released, and the entry reads the line again for the ops still queued.

6 Memories
==========

The memories are listed below, per pipeline unless noted. Each sits behind
``ram_1r1w``, which has one write port with a mask and one read port with a
registered output. Callers never rely on a read and a write of one address
in the same cycle, and bypass such cases themselves.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Memory
     - Size
     - Accesses
   * - Line buffer, two banks by buffer index parity
     - 2 x 32 x 512 bits, byte mask
     - Write: immediate merges, fills with no free context, saves. Read:
       fill merges of lines with byte-valid bytes, context loads, write-backs
       of idle lines. A fill has priority in its bank.
   * - Pool payload
     - 512 x about 290 bits
     - Write: enqueue. Read: replay.
   * - Pool next pointers
     - 512 x 9 bits
     - One write (link) and one read (follow) per cycle
   * - Pool free list
     - 512 x 9 bits
     - Counts up after reset, then recycles freed slots
   * - Write data store
     - 64 x 576 bits (data and strobes)
     - Write: queued writes. Read: replay.
   * - Read reorder buffer, shared, one bank per pipeline
     - 2 x 80 x 514 bits (line, poison, error)
     - Write: read results of the bank's pipeline. Read: R channel.

The byte-valid masks (64 bits per buffer), the poison bits, the contexts, the
tracker CAM and the entry state are flops. The free lists of pool slots and
store entries count up after reset and recycle afterwards, so no memory is
initialised by a loop.

7 Reset
=======

The engine has one reset domain, and the scheduler shares it. ``rst_n`` is
asserted asynchronously and every control flop, counter, valid bit, entry
state, credit counter and free-list pointer is reset. RAM contents are not
reset, and nothing reads a RAM word before it has been written after reset.

While ``rst_n`` is low every ready and valid output is low, so no port
accepts a transfer while the logic behind it is in reset. Every port may
accept a transfer in the first cycle after reset ends. Reset drops every
request in flight and every dirty line not yet written, and the credit
counters start at zero until the scheduler grants credits again. The
Interface Specification, section 13, lists the behaviour at the ports.
