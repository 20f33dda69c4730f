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
This document describes the units and how a request moves through them. The
pipeline stages and the internals of the tracker, pool and sequencer are in
the Line Pipeline document, and the ordering models in the Protocol Models
document.

1.1 Units
---------

The units are listed below. Module names carry the ``snd_`` prefix. Units
marked per pipeline are instantiated inside ``snd_pipe``, once in each
pipeline. ``snd_top`` instantiates the shared units and the two pipelines.
Every ready output comes from a flop that reset clears.

.. list-table::
   :header-rows: 1
   :widths: 20 24 12 44

   * - Unit
     - Modules
     - Scope
     - Role
   * - AXI4 front end
     - ``axi_front``, ``axi_read``, ``axi_write``, ``axi_burst``,
       ``axi_rob``
     - shared
     - Splits bursts into line beats, classifies full and partial writes,
       holds the read reorder slots and the per-ID chains through them,
       counts accepted write beats and sends B
   * - Atomic port
     - ``amo_port``
     - shared
     - Takes requests, decodes op and size, checks alignment, routes by
       addr[6], answers illegal requests with DECERR
   * - Pipeline top
     - ``pipe``, ``source_arb``, ``class_intake``
     - per pipeline
     - Intake FIFOs, one per class for atomics, source arbitration, fill
       data merge, unit wiring
   * - Hazard tracker
     - ``hazard_tracker``, ``entry_table``, ``context_load``,
       ``wr_pending``, ``buf_ctrl``, ``rr_pick``, ``vec_count``
     - per pipeline
     - 128-entry line CAM and entry state, accept decision, context choice,
       buffer allocation and watermark, idle timers, DRAM read issue, every
       release and write-back decision, the 128-slot write-pending table
       of lines with a write in flight, and the count of store entries held
       by vector ops. The ordering point
   * - Line buffer
     - ``line_buffer``
     - per pipeline
     - 64 lines in two banks, with byte-valid masks, poison, dirty and
       corrected flags
   * - Op pool and replay sequencer
     - ``op_pool``, ``free_list``, ``replay_seq``, ``seq_context``,
       ``merge``, ``vec_operand``
     - per pipeline
     - 512-slot pool of per-line linked queues, 128-entry write data store,
       four working-line contexts with a vector operand register each, one
       op issued per cycle, lane merge, atomic response queue
   * - Atomic ALU
     - ``amo_alu``, ``fp_add``, ``vec_fp_add``
     - per pipeline
     - Single-cycle integer and CAS unit, three-stage FP32 and FP64 adder,
       three-stage vector adder of 16 binary32 or 32 bfloat16 lanes
   * - Chipkill decoder
     - ``ecc_decoder``
     - per pipeline
     - Three-cycle decode of eight RS(10,8) codewords with the location
       cross-check, erasure mode and poison signature
   * - Encoder
     - ``ecc_encoder``, ``gf_mul_const``
     - per pipeline
     - RS encode of one line per cycle, with the poison pattern on devices
       0, 8 and 9 for a poisoned line
   * - Scheduler interface
     - ``sched_if``
     - per pipeline
     - Credit counters, read command queue and cache lookup, write-out
       queue, returns and the served codeword queue
   * - Retained line cache
     - ``retain_cache``, ``ecc_extract``
     - per pipeline
     - Codewords of 16 recently hot lines, written through from the
       encoder and read by the read command path and by the repair of an
       uncorrectable patrol fill, whose line ``ecc_extract`` takes from the
       retained codeword
   * - Response return
     - ``resp_return``
     - shared
     - Merges the responses of both pipelines and the DECERR responses onto
       the atomic response channel
   * - Registers
     - ``regs``, ``regs_admit``
     - shared
     - APB register file: modes, marks, patrol settings, error log access,
       and the admission registers in ``regs_admit``
   * - Patrol scrubber
     - ``scrubber``
     - shared
     - Walks the channel line range at the programmed interval and presents
       one scrub request at a time to the pipeline of its line
   * - Error log
     - ``error_log``
     - shared
     - Per-device corrected-error counters, uncorrectable-error counters,
       16-record FIFO, interrupt status and ``irq``

The common modules are ``fifo`` (flop FIFO), ``rr_arbiter`` (round-robin
arbiter with one-hot grant) and ``ram_1r1w`` (RAM wrapper with a write mask
and a registered read). Sizes and field widths are localparams in the
include files under ``rtl/include``.

1.2 Block diagram
-----------------

The diagram below shows the top level. Both pipelines take the same shared
links, and each has its own scheduler interface.

::

       AXI4 slave          atomic request            atomic response
           |                     |                          ^
   +-------v--------+    +-------v-------+  DECERR  +-------+-------+
   |   axi_front    |    |   amo_port    +--------->|  resp_return  |
   | bursts, B,     |    | decode, route |          |  round-robin  |
   | reorder slots  |    +-------+-------+          +-------^-------+
   +--+---------^---+            |                          |
      | beats   | read lines     | legal atomics            | responses
   +--v---------+----------------v--------------------------+---+
   |  snd_pipe u_pipe0 (addr[6] = 0)                             |<==> sch0_*
   |  snd_pipe u_pipe1 (addr[6] = 1)                             |<==> sch1_*
   +--^-------------------------^---------------------+----------+
      | cfg_*, marks            | scrub requests      | err_*
      |                  +------+-------+      +------v------+
      |                  |   scrubber   |      |  error_log  +----> irq
      |                  +------^-------+      +------^------+
      |                         | patrol              | log settings
      |                         | settings            | and state
      |                         v and position        v
   +--+-----------------------------------------------------------+
   |                             regs                             |
   +------------------------------^-------------------------------+
                                  |
                                 APB4

The diagram below shows one pipeline. The accept interface ``acc_*`` and
the error events ``err_*`` leave the tracker.

::

       atomics   AXI reads   AXI writes   scrub
          |          |           |          |
   +------v----------v-----------v----------v-----+
   |    intake FIFOs, round-robin source pick     |
   +----------------------+-----------------------+
                          | request
   +----------------------v-----------------------+ read +----------+
   | hazard tracker: 128-entry CAM, entry states, +----->| sched_if |
   | buffers, accept (acc_*), errors (err_*)      |<-----+ credits, |<==> sch_*
   +---+----------------+---------------------+---+ fill,| queues   |
       | enqueue        | allocate,           |    done  +-+-----^--+
       |                | merge               | load,      |     |
   +---v---------+  +---v-----------+         | end   fill |     |
   | op pool,    |  | line buffer,  |         |   codeword |     |
   | data store  |  | 2 x 32 lines  |         |    +-------v--+  |
   +---+---------+  +--+---------^--+         |    | decoder  |  |
       | walk          | load    | save       |    +----+-----+  |
   +---v---------------v---------+------------v--+      |        |
   | replay sequencer: 4 contexts, amo_alu,      |<-----+        |
   | fp_add, merge, response queue               | fill line     |
   +---+-------------+---------------+-----------+  +---------+  |
       | read lines  | responses     | write-back   | encoder +--+
       v rob_wr_*    v rsp_*         +------------->|         |
                                       line         +---------+

The decoder output also goes to the line buffer (a fill that finds no
context) and to the reorder slots (a lone read), and the line buffer feeds
the encoder for idle lines. These paths are not drawn.

2 Unit Interfaces
=================

The port lists of the unit modules are contracts between units. Each
interface is listed below from the module headers in ``rtl/``. Handshakes
named valid and ready transfer in a cycle where both are high.

2.1 Atomic port to pipeline
---------------------------

``snd_amo_port`` drives one request interface per pipeline (prefix ``amo0_``
and ``amo1_``, or ``amo_`` at ``snd_pipe``). Only legal requests appear
here, in handshake order.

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
``operand1``   128    out  Second operand as received, or vector bytes 16
                           to 31
``operand2``   128    out  Vector bytes 32 to 47
``operand3``   128    out  Vector bytes 48 to 63
=============  =====  ===  ===================================================

A vector op carries line bytes 0 to 15 of its operand on ``operand0``. Scalar
ops carry ``operand2`` and ``operand3`` as received, and nothing reads them.

2.1.1 Requester admission
~~~~~~~~~~~~~~~~~~~~~~~~~

The port admits atomic requests against the outstanding counts that
``snd_admit``, a shared unit beside it, keeps for every requester and class.
At a handshake the port looks up the requester on ``amo_req_src`` and takes
the registered admit bit of that requester as the whole decision. A request
with its bit high is counted and pushed into its pipeline queue, or into the
DECERR queue when it is illegal, in the handshake cycle. It therefore reaches
the pipeline in the next cycle, as it did before the limits were added. A
request with its bit low whose class is fenced goes to the DECERR queue
uncounted. Any other request is stored in the input register.

The input register holds the whole request with its decode results and its
requester. In every cycle ``snd_admit`` returns the admit bit and the fence
of the held requester under its effective class of that cycle, and the
request leaves as soon as either is set, the fence first. Its queue always
has room, because the handshake needed room in every queue and nothing else
is pushed while the register is full. ``amo_req_ready`` is formed from the
reset flag, the register flag and the queue occupancies, which are all
flops, and is low while the register is full.

The port shows every admission and fenced request on ``adm_*`` in the cycle
it happens, and ``snd_admit`` updates its counts and intake places from
these outputs at the end of that cycle. The requester and class go with the
request through the pipeline queue (``amo0_src``, ``amo0_class`` and the
``amo1_`` pair) and through the DECERR queue, which also carries whether the
request was counted. ``snd_resp_return`` carries both fields beside each
response in its queues and reports every counted response handshake on
``done_*``, which lowers the counts. A fenced DECERR response releases
nothing.

``snd_admit`` holds the state listed below. The sizes are those of the
module parameters ``N_REQ``, ``N_CNT_W`` and ``N_DEPTH`` at their defaults,
which a proof can lower.

=======================  ============  ========================================
State                    Reset         Held per
=======================  ============  ========================================
Outstanding count        0             Requester (256 of 11 bits) and class
                                       (4 of 11 bits)
Effective class          0             Requester, 2 bits
Admit bit                1             Requester, the ``admit`` output
Intake places            0             Class and pipeline, 0 to 4
Intake room              1             Class, the ``room`` output
Fence                    0             Class, ENABLE set and REQ or CLASS 0
Held cycles              0             Class, 32 bits, saturating
=======================  ============  ========================================

Every admit bit is computed in the cycle before it is used, from the
next-state values of the counts, places and effective classes and from the
register values of that cycle, so a register write of access cycle c
reaches the admit bits in cycle c+2. A requester whose next count is zero
takes its ADMIT_CLASS entry as its next effective class, and any other keeps
its class. The event decode of ``adm_src`` and ``done_src`` is done once. To
keep it off the compares, each requester compares its count, its count plus
one and its count minus one with the REQ limit of its class from flops, and
the increment and decrement bits select one of the three results. The class
counts are compared the same way. Each class forms one flag from its next
room and its class compare, and each requester selects the flag of its next
effective class and combines it with its own compare.

The unit's ports are listed below.

=======================  ========  ===  =======================================
Signal                   Width     Dir  Meaning
=======================  ========  ===  =======================================
``cfg_enable``           1         in   ADMIT_CTRL.ENABLE
``cfg_limit_req``        4 x 11    in   ADMIT_LIMITc.REQ, class c at bits 11c
``cfg_limit_class``      4 x 11    in   ADMIT_LIMITc.CLASS
``cfg_class``            256 x 2   in   ADMIT_CLASS table, requester r at bits
                                        2r
``look_src``             8         in   Requester presented at the port
``look_admit``           1         out  Its admit bit
``look_class``           2         out  Its effective class
``look_fenced``          1         out  Its effective class is fenced
``hold_valid``           1         in   The input register holds a request
``hold_src``             8         in   Its requester
``hold_admit``           1         out  Admit bit of ``hold_src``
``hold_class``           2         out  Its effective class
``hold_fenced``          1         out  Its effective class is fenced
``adm_valid``            1         in   Admission or fenced request
``adm_src``              8         in   Its requester
``adm_class``            2         in   Its effective class
``adm_counted``          1         in   Admitted and counted
``adm_legal``            1         in   Sent to a class intake
``adm_pipe``             1         in   Pipeline of that intake, addr[6]
``pop0``, ``pop1``       4         in   Intake place of class c given back by
                                        pipeline 0 or 1, bit c
``done_valid``           1         in   Counted response handshake
``done_src``             8         in   Its requester
``done_class``           2         in   The class it was counted under
``admit``                256       out  ``amo_req_admit``
``room``                 4         out  ROOM of each class
``class_count``          4 x 11    out  ADMIT_COUNTc
``held_count``           4 x 32    out  ADMIT_HELDc
``held_clear``           4         in   Clear of ADMIT_HELDc. A held cycle in
                                        the cycle of the clear is counted
                                        after the clear
``query_src``            8         in   ADMIT_QUERY.REQUESTER
``query_count``          11        out  Its count
``query_class``          2         out  Its effective class
=======================  ========  ===  =======================================

The ``look_``, ``hold_`` and ``query_`` outputs are multiplexers of flops
selected by the requester number. The admit path of a handshake therefore
runs from ``amo_req_src`` through the admit bit multiplexer and the port's
decision to the next-state logic of the counts and admit bits, all in one
cycle.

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
at ``snd_pipe``). A read beat is sent only after it holds a reorder slot.

=============  =====  ===  ===================================================
Signal         Width  Dir  Meaning
=============  =====  ===  ===================================================
``rd_valid``   1      out  Read beat valid
``rd_ready``   1      in   Pipeline intake ready
``rd_line``    33     out  Subchannel line address of the beat
``rd_rob``     7      out  Reorder slot of the beat (0 to 79)
``wr_valid``   1      out  Write beat valid
``wr_ready``   1      in   Pipeline intake ready
``wr_line``    33     out  Subchannel line address of the beat
``wr_data``    512    out  WDATA of the beat
``wr_strb``    64     out  WSTRB of the beat
``wr_accept``  1      in   One pulse per write beat accepted by the tracker,
                           in beat order
=============  =====  ===  ===================================================

The front end counts ``wr_accept`` pulses per pipeline and sends the B of a
burst once every beat of it has been accepted. AWLOCK and ARLOCK are taken
and not used, and WLAST is implied by AWLEN.

2.4 Pipeline to reorder buffer
------------------------------

Each pipeline writes read results into its bank of reorder slots (prefix
``rob0_`` and ``rob1_`` at ``snd_axi_front``, ``rob_`` at ``snd_pipe``).
There is no backpressure, because the slot was reserved before the beat was
sent. The signals are listed below.

==================  =====  ===  ==============================================
Signal              Width  Dir  Meaning
==================  =====  ===  ==============================================
``rob_wr_valid``    1      out  Line data for one read beat
``rob_wr_slot``     7      out  Reorder slot
``rob_wr_data``     512    out  The line
``rob_wr_poison``   1      out  Line poisoned, POISON mode (RUSER 1)
``rob_wr_error``    1      out  Line poisoned, ERROR mode (RRESP SLVERR)
``rob_wr_keep``     1      out  Keep the line in its slot for a read-back
``rob_back_valid``  1      out  Read back a kept line
``rob_back_slot``   7      out  Its slot
``rob_back_data``   512    in   The line, in the second cycle after
                                ``rob_back_valid``
==================  =====  ===  ==============================================

A corrected lone read that finds no context and no buffer has its line
kept in its slot (Interface Specification, section 9.3). The pipeline
asserts ``rob_wr_keep`` with the ``rob_wr_valid`` of that fill. The slot
then stays allocated after its R beat has been read out, until the pipeline
reads the line back, and it is freed once both have happened, in either
order. The pipeline reads back only a slot that was written with keep and
has not been read back. The read-back takes the bank's RAM read port in its
cycle, and the line is registered once more before it leaves for the
pipeline. In that cycle the bank offers no beat to R, and the R selection
can take a beat of the other bank instead.

2.5 Reorder slot bank
---------------------

Inside the front end, ``snd_axi_read`` drives two ``snd_axi_rob`` banks,
one per pipeline, on the interface below. The slot state is held in flops
and the lines in a RAM. A reference names a slot of either bank as {bank,
slot}, 8 bits. A slot has a busy flag for its beat and a kept flag for a
line that waits for read-back, and it is allocated only while both are
clear.

====================  =====  ===  ============================================
Signal                Width  Dir  Meaning
====================  =====  ===  ============================================
``rob_free_valid``    1      out  A slot is free
``rob_free_slot``     7      out  Lowest free slot
``rob_alloc``         1      in   Take the free slot for a new beat
``rob_alloc_id``      8      in   ARID of the beat
``rob_alloc_last``    1      in   The beat ends its burst
``rob_alloc_head``    1      in   The beat is the oldest held beat of its ID
``rob_tail_id``       8      in   ID whose youngest held beat is looked up
``rob_tail_hit``      1      out  A slot of this bank is that youngest beat
``rob_tail_leaving``  1      out  That slot is read out in this cycle
``rob_link_wr``       1      in   Link the youngest beat to the new beat
``rob_link_next``     8      in   Reference of the new beat
``rob_head_set``      1      in   Make a slot the head of its chain
``rob_head_slot``     7      in   That slot
``rob_fill_valid``    1      in   Line from the pipeline (``rob_wr_*``)
``rob_fill_slot``     7      in   Its slot
``rob_fill_data``     512    in   The line
``rob_fill_poison``   1      in   RUSER of the beat
``rob_fill_error``    1      in   SLVERR for the beat
``rob_fill_keep``     1      in   Keep the line for a read-back
``rob_back_valid``    1      in   Read back a kept line (``rob_back_*``)
``rob_back_slot``     7      in   Its slot
``rob_back_data``     512    out  The line, two cycles later, from a flop
``rob_issue_valid``   1      out  A filled head slot is ready for R, low in a
                                  read-back cycle
``rob_issue_go``      1      in   Read it out in this cycle
``rob_issue_id``      8      out  ID of the granted slot
``rob_issue_last``    1      out  RLAST of the granted slot
``rob_issue_poison``  1      out  RUSER of the granted slot
``rob_issue_error``   1      out  SLVERR for the granted slot
``rob_issue_linked``  1      out  A younger beat of the ID follows it
``rob_issue_next``    8      out  Reference of that beat
``rob_rd_data``       512    out  Line of the slot read out, one cycle later
====================  =====  ===  ============================================

2.6 Pipeline to response return
-------------------------------

Each pipeline hands atomic responses to ``snd_resp_return`` (prefix
``rsp0_`` and ``rsp1_``, ``rsp_`` at ``snd_pipe``). The response return
takes its three sources round-robin, one response per cycle.

===============  =====  ===  =================================================
Signal           Width  Dir  Meaning
===============  =====  ===  =================================================
``rsp_valid``    1      out  Response valid
``rsp_ready``    1      in   Taken by the response return
``rsp_tag``      10     out  Tag
``rsp_data``     128    out  Old value, right-aligned
``rsp_status``   2      out  OKAY, POISON or SLVERR
===============  =====  ===  =================================================

2.7 Configuration
-----------------

``snd_regs`` drives the mode settings to both pipelines, and the mark of
subchannel N to pipeline N (``cfg_markN_valid`` and ``cfg_markN_device`` at
``snd_regs``, ``cfg_mark_valid`` and ``cfg_mark_device`` at ``snd_pipe``).
The register file clears the valid bit of a mark whose device is above 9.
``cfg_ecc_x8`` goes to the decoder's ``mode_x8`` in each pipeline and also to
the error log (section 3.7). The signals are listed below.

======================  =====  ===  ==========================================
Signal                  Width  Dir  Meaning
======================  =====  ===  ==========================================
``cfg_strict``          1      in   MODE.STRICT
``cfg_ue_error``        1      in   MODE.UE_ERROR
``cfg_demand_scrub``    1      in   MODE.DEMAND_SCRUB
``cfg_ecc_x8``          1      in   MODE.ECC_X8
``cfg_wb_delay``        16     in   WB_DELAY
``cfg_mark_valid``      1      in   MARKn.VALID and DEVICE at most 9
``cfg_mark_device``     4      in   MARKn.DEVICE
``cfg_retain_enable``   1      in   RETAIN_CTRL.ENABLE
``cfg_retain_min_ops``  8      in   RETAIN_CTRL.MIN_OPS
======================  =====  ===  ==========================================

2.8 Scrub requests
------------------

``snd_scrubber`` presents scrub requests to the pipelines on the interface
below (prefix ``scrub0_`` and ``scrub1_``, ``scrub_`` at ``snd_pipe``). At
most one request is presented at a time, to the pipeline that bit 0 of its
channel line index selects, and it is held until taken.

=================  =====  ===  ===============================================
Signal             Width  Dir  Meaning
=================  =====  ===  ===============================================
``scrub_valid``    1      in   Scrub request
``scrub_ready``    1      out  Accepted into the intake
``scrub_line``     33     in   Subchannel line address, index bits 33:1
=================  =====  ===  ===============================================

2.9 Error events and accept interface
-------------------------------------

Each pipeline drives the error event outputs ``err_*`` of the Interface
Specification, section 9.5, into ``snd_error_log`` (prefix ``err0_`` and
``err1_`` there). The tracker registers the event from the decoder output,
so ``err_valid`` follows the decoder output by one cycle. The decoder's
``out_x8`` enters the tracker as ``dec_x8`` and is registered beside the
device into ``err_x8``, in the same cycle as ``err_valid``. In an x8 event
``err_device`` holds the x8 device (0 to 4) that the decoder reports.

The tracker accept interface ``acc_*`` of ``snd_pipe`` (Interface
Specification, section 6.2) is left unconnected in ``snd_top`` and is
reached by tests inside the pipeline instances.

2.10 Scheduler interface unit
-----------------------------

``snd_sched_if`` sits between the tracker and encoder on one side and the
scheduler ports on the other. It holds the two 8-bit credit counters, a read
command queue of 4, the write-out queue of ``WRQ_DEPTH`` = 4 codewords, so a
lack of write credits never holds a line buffer, and the queue of
``SRVQ_DEPTH`` = 2 codewords served by the retained line cache. It looks up
the head read in the cache (section 3.8). The scheduler-side ports are those
of the Interface Specification, section 2.4. The engine-side ports are
listed below. Every ID is ``SCH_ID_W`` bits wide. The
pipeline zero-extends the tracker entry and the write-pending slot to that
width, and elaboration stops where the entries or the write-pending slots do
not fit in it.

==================  =====  ===  ==============================================
Signal              Width  Dir  Meaning
==================  =====  ===  ==============================================
``rd_valid``        1      in   Read command from the tracker
``rd_ready``        1      out  Taken into the read command queue
``rd_line``         33     in   Line address
``rd_id``           7      in   Tracker entry (read ID)
``rd_patrol``       1      in   The read comes from a patrol scrub request
``rd_held``         1      in   The line is held in its reorder slot, so the
                                read is served as a codeword of zeros
``lk_valid``        1      out  Head read to look up, not a patrol or held
                                read
``lk_line``         33     out  Line address of the head read
``lk_id``           7      out  Tracker entry of the head read
``lk_hit``          1      in   The cache holds the line
``lk_hold``         1      in   A patrol fill is checked in the cache in this
                                cycle, so no read is served
``lk_take``         1      out  The head read is served by the cache
``lk_lookup``       1      out  A looked-up read leaves in this cycle, its
                                lookup cycle
``srv_codeword``    640    in   Codeword of the read served last cycle
``wr_valid``        1      in   Write command from the encoder
``wr_ready``        1      out  Taken into the write-out queue
``wr_line``         33     in   Line address
``wr_id``           7      in   Write-pending slot
``wr_codeword``     640    in   Codeword
``fill_valid``      1      out  Read data return, never held back
``fill_id``         7      out  Tracker entry
``fill_codeword``   640    out  Codeword of the return, else of the served
                                codeword
``srv_fill_valid``  1      out  Served codeword into the decoder, in a cycle
                                without a return
``srv_fill_id``     7      out  Its tracker entry
``srv_fill_held``   1      out  The served codeword is that of a held read
``done_valid``      1      out  Write completion, never held back
``done_id``         7      out  Write-pending slot
==================  =====  ===  ==============================================

The tracker registers its read command a cycle ahead, so the command, with
its line, ID and patrol flag, arrives from flops. A read command goes
straight into the read command register when the queue is empty and a
credit is held, and otherwise waits in the queue with its patrol flag. The
cycle that loads the register (``sif_rd_load``) sees the line, ID and patrol
flag of the read it loads, and this is the cycle in which a lookup of the
read by its line belongs. The patrol flag goes no further than that cycle.

2.11 Decoder
------------

``snd_ecc_decoder`` takes one codeword per cycle and delivers its result
exactly 3 cycles later, whatever the outcome and in both ECC modes. The rules
are those of the Interface Specification, sections 8.6 to 8.8 and 16.2 to
16.3. ``in_meta`` carries the caller's context (tracker entry and flags)
alongside the data. The mark and ``mode_x8`` are sampled with ``in_valid``
and travel with the codeword, so a mode change never alters a line already
in the decoder. The signals are listed below.

=================  ======  ===  ==============================================
Signal             Width   Dir  Meaning
=================  ======  ===  ==============================================
``in_valid``       1       in   Codeword valid
``in_codeword``    640     in   Codeword
``in_meta``        META_W  in   Caller data, returned with the result
``mode_x8``        1       in   Decode in x8 mode, sampled with in_valid
``mark_valid``     1       in   A device is marked, sampled with in_valid
``mark_device``    4       in   Marked nibble, x4 numbering in both modes
``out_valid``      1       out  in_valid delayed by 3 cycles
``out_line``       512     out  Corrected line, raw data, or for POISON the
                                raw data without the shares of the two data
                                devices
``out_status``     2       out  DEC_CLEAN, DEC_CORRECTED, DEC_UE, DEC_POISON
``out_device``     4       out  Device corrected, 0 to 9, or the x8 device
                                0 to 4 when out_x8 is set
``out_marked``     1       out  The correction was on the marked device
``out_x8``         1       out  The mode the line was decoded under
``out_meta``       META_W  out  in_meta delayed by 3 cycles
=================  ======  ===  ==============================================

2.12 Encoder
------------

``snd_ecc_encoder`` encodes one line per cycle with a fixed latency of one
cycle, adding the poison pattern when ``in_poison`` is set. It has no mode
input, because the codeword is the same in both ECC modes. The signals are
listed below.

=================  ======  ===  ==============================================
Signal             Width   Dir  Meaning
=================  ======  ===  ==============================================
``in_valid``       1       in   Line valid
``in_line``        512     in   Line data
``in_poison``      1       in   Write the line poisoned
``in_meta``        META_W  in   Caller data (write-pending slot, line address,
                                hot and retain flags)
``out_valid``      1       out  Codeword valid
``out_codeword``   640     out  Codeword (Interface Specification, 8.1)
``out_meta``       META_W  out  in_meta with the codeword
=================  ======  ===  ==============================================

2.13 Atomic ALU and FP adder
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

The adder has three stages:

* Stage 1 unpacks both operands, orders them by magnitude and aligns the
  smaller one. The bits shifted out are kept as a sticky bit.
* Stage 2 adds or subtracts and anticipates the leading zeros of the sum
  from the operands. It also finds whether the normalizing shift can be 0, 1
  or 2 places and takes the sticky bit below the round bit of each of these
  shifts from the aligned operand.
* Stage 3 normalizes, rounds and packs. A sum that needs a shift of 0 to 2
  places takes one of three fixed shifts and is rounded. A longer shift
  occurs only for a zero or for the difference of two operands whose
  exponents differ by at most 1, and such a result is exact, so it takes
  the full shift without rounding.

2.14 Register file
------------------

``snd_regs`` has the APB4 ports of the Interface Specification, section 2.5,
without PPROT, the configuration outputs of section 2.7 and the patrol,
error log and cache counter links below. It decodes the address in the setup phase and drives
PRDATA and PSLVERR from flops in the access phase. PREADY comes from a flop
that reset clears and the first clock edge with ``rst_n`` high sets.

The patrol links between ``snd_regs`` and ``snd_scrubber`` are listed
below, with the direction seen from the scrubber. The two commands are
pulses in the access phase of the register write.

========================  =====  ===  ========================================
Signal                    Width  Dir  Meaning
========================  =====  ===  ========================================
``cfg_patrol_enable``     1      in   PATROL_CTRL.ENABLE
``cfg_patrol_interval``   24     in   PATROL_IVL
``cfg_patrol_base``       34     in   PATROL_BASE, channel line index
``cfg_patrol_limit``      34     in   PATROL_LIM, channel line index
``cmd_patrol_restart``    1      in   Write to a base or limit register
``cmd_passes_clear``      1      in   Write to PATROL_PASSES
``scr_pos``               34     out  PATROL_POS, the next line
``scr_passes``            32     out  PATROL_PASSES
========================  =====  ===  ========================================

The error log links between ``snd_regs`` and ``snd_error_log`` are listed
below, with the direction seen from the error log. Counter 10s + d is
device d of subchannel s. The ``cmd_*`` inputs are pulses in the access
phase of the register write.

========================  =====  ===  ========================================
Signal                    Width  Dir  Meaning
========================  =====  ===  ========================================
``cfg_ecc_x8``            1      in   MODE.ECC_X8
``cfg_ce_threshold``      16     in   CE_THRESHOLD
``cfg_irq_enable``        2      in   IRQ_ENABLE
``cmd_irq_clear``         2      in   IRQ_STATUS bits written as 1
``cmd_ce_clear``          20     in   Clear of counter 10s + d
``cmd_ue_clear``          2      in   Clear of UE_COUNT0 and UE_COUNT1
``cmd_log_pop``           1      in   Write to LOG_POP
``cmd_overflow_clear``    1      in   Write to LOG_STATUS
``log_irq_status``        2      out  IRQ_STATUS
``log_ce_count``          320    out  Counter 10s + d in bits
                                      [16(10s + d) + 15 : 16(10s + d)]
``log_ue_count``          32     out  {UE_COUNT1, UE_COUNT0}
``log_count``             5      out  LOG_STATUS.COUNT
``log_overflow``          16     out  LOG_STATUS.OVERFLOW
``log_head_valid``        1      out  A record is held
``log_head_line``         34     out  Channel line index of the head record
``log_head_device``       4      out  Device of the head record
``log_head_ue``           1      out  The head record is uncorrectable
``log_head_patrol``       1      out  The head record came from the patrol
``log_head_x8``           1      out  The head record was decoded in x8 mode
========================  =====  ===  ========================================

The counters RETAIN_LOOKUPn and RETAIN_HITn are held in the register file.
Each pipeline drives one lookup and one hit pulse per cycle into them, the
``ret_lookup_valid`` and ``ret_hit_valid`` outputs of ``snd_pipe``. The
links are listed below, with the direction seen from the register file.

========================  =====  ===  ========================================
Signal                    Width  Dir  Meaning
========================  =====  ===  ========================================
``ret_lookup``            2      in   Lookup of pipeline n in bit n
``ret_hit``               2      in   Hit of pipeline n in bit n
========================  =====  ===  ========================================

The admission settings go from ``snd_regs`` to ``snd_admit`` and to both
pipelines, and the counts come back from ``snd_admit``. Each setting is the
register value, so a write in the access phase of cycle c is on the output
in cycle c+1. ADMIT_HELDn is counted in ``snd_admit``, and the register file
only sends its clear. The class and count of ADMIT_QUERY come
combinationally from ``snd_admit`` for the requester on ``admit_query_src``
and are taken into the read data flop in the setup phase, as the CE counters
are. The links are listed below, with the direction seen from the register
file.

========================  =====  ===  ========================================
Signal                    Width  Dir  Meaning
========================  =====  ===  ========================================
``cfg_admit_enable``      1      out  ADMIT_CTRL.ENABLE
``cfg_yield_ops``         7      out  ADMIT_CTRL.YIELD_OPS as written, to
                                      both pipelines
``cfg_limit_req``         44     out  ADMIT_LIMITc.REQ in bits
                                      [11c + 10 : 11c]
``cfg_limit_class``       44     out  ADMIT_LIMITc.CLASS in bits
                                      [11c + 10 : 11c]
``cfg_limit_lines``       32     out  ADMIT_LIMITc.LINES in bits
                                      [8c + 7 : 8c], to both pipelines
``cfg_class``             512    out  ADMIT_CLASS entry of requester r in
                                      bits [2r + 1 : 2r]
``admit_query_src``       8      out  ADMIT_QUERY.REQUESTER
``admit_query_count``     11     in   Count of that requester
``admit_query_class``     2      in   Its effective class
``admit_class_count``     44     in   ADMIT_COUNTc in bits [11c + 10 : 11c]
``admit_held_count``      128    in   ADMIT_HELDc in bits [32c + 31 : 32c]
``admit_held_clear``      4      out  Write to ADMIT_HELDc in bit c, a
                                      pulse in the access phase
========================  =====  ===  ========================================

2.15 Retained line cache
------------------------

``snd_retain_cache`` holds 16 tags (valid bit, line address and
replacement rank) in flops and the 16 codewords in a RAM behind
``ram_1r1w``. Its ports are listed below.

=================  =====  ===  ===============================================
Signal             Width  Dir  Meaning
=================  =====  ===  ===============================================
``cfg_enable``     1      in   RETAIN_CTRL.ENABLE. While it is 0 no entry is
                               valid
``lk_valid``       1      in   A non-patrol read is looked up, from registers
``lk_line``        33     in   Its line address
``lk_hit``         1      out  Lookup valid, enabled, the line held and its
                               entry not written in this cycle
``lk_take``        1      in   Serve the hit: read the store, a use of the
                               entry
``rd_valid``       1      out  ``lk_take`` delayed by one cycle
``rd_codeword``    640    out  Codeword of the served read, or of the line
                               held at a patrol check
``patrol_valid``   1      in   A patrol fill is in its check cycle, one cycle
                               before it leaves the decoder, from registers
``patrol_line``    33     in   Its line address, from registers
``held_valid``     1      out  The line checked in the previous cycle was
                               held, and its codeword is on ``rd_codeword``
``held_poison``    1      out  That codeword was written poisoned
``wr_valid``       1      in   A codeword leaves the encoder
``wr_line``        33     in   Its line address
``wr_alloc``       1      in   Its residency was hot, so an absent line may
                               take an entry
``wr_poison``      1      in   The line was encoded poisoned
``wr_codeword``    640    in   The codeword
=================  =====  ===  ===============================================

2.16 Vector FP adder
--------------------

``snd_vec_fp_add`` adds a 64-byte operand to a line, lane by lane, for the
vector reduce atomics. It has 16 lanes of 32 bits, each of which adds one
binary32 pair or two bfloat16 pairs, and it takes one op every cycle. The
result follows the op by exactly 3 cycles, with ``in_meta`` beside it. Its
ports are listed below.

================  ======  ===  ===============================================
Signal            Width   Dir  Meaning
================  ======  ===  ===============================================
``in_valid``      1       in   Op valid
``in_bf16``       1       in   32 bfloat16 lanes, else 16 binary32 lanes
``in_line``       512     in   Old line, lane i at bytes [4i+3:4i] or
                               [2i+1:2i]
``in_operand``    512     in   Operand, in the same layout
``in_meta``       META_W  in   Context number
``out_valid``     1       out  ``in_valid`` delayed by 3 cycles
``out_line``      512     out  New line, every lane old + operand
``out_meta``      META_W  out  ``in_meta`` with the line
================  ======  ===  ===============================================

The inputs feed stage 1 directly, and every output comes from a stage 3
register. Only the valid bits are reset. The data registers have no enable
and load in every cycle, because an enable on some 3,000 flops costs area
and the valid bits already mark the results.

Each lane (``snd_vec_fp_lane``) holds a binary32 adder and a bfloat16 adder,
both built from ``snd_vec_fp_adder`` with 23 and 7 fraction bits. A bfloat16
value is a binary32 value with its low 16 bits clear, so in bfloat16 mode
the binary32 adder takes the upper half of the lane. It then leaves out the
16 bits below the bfloat16 LSB and rounds at that LSB. The bfloat16 adder
takes the lower half and is idle in binary32 mode. The mode gates the
low-bit facts of the binary32 adder last, because ``in_bf16`` drives every
lane and arrives behind a deep buffer tree.

The adder has three stages:

* Stage 1 unpacks both operands, detects NaN and infinity, and orders the
  operands by exponent, and by significand where the exponents are equal.
  It finds the alignment shift and the sticky bit of that shift. The sticky
  bit is set when the shift goes past the trailing zeros of the smaller
  significand and its guard, round and sticky places, so no shifter is
  needed in this stage, whose inputs arrive late.
* Stage 2 shifts the smaller significand, adds or subtracts, and counts the
  leading zeros of the sum. A stop bit at the place of exponent 1 limits
  the count, so a result that falls below the normal range comes out
  subnormal without a separate clamp.
* Stage 3 normalizes, rounds to nearest even at the binary32 or bfloat16
  LSB and packs. The rounding increment carries into the exponent field,
  which takes a subnormal to the smallest normal and the largest finite
  value to infinity.

Subnormal operands take exponent 1 and no hidden bit, and subnormal results
are kept. A NaN operand, or the sum of two infinities of opposite sign,
gives the canonical NaN of the lane format (0x7FC00000 or 0x7FC0), and any
other infinite operand gives infinity of its own sign. A sum that reaches
exponent 255 before or after rounding gives infinity of its sign. An exact
zero from operands of opposite sign is +0.0, and two zeros of the same sign
keep that sign.

No pipeline instantiates the adder in this revision. It is linted,
synthesized and tested on its own (Soundings-AMO Synthesis and Timing,
section 4.1).

3 Request Flow
==============

3.1 Intake
----------

The atomic port registers each request and decodes it in the next cycle. An
illegal op, an illegal op and size pair or a misaligned address goes to the
response return as DECERR and never reaches a pipeline. The vector ops
(VFADD32, VFADDBF16) are legal with size code 6 and a line-aligned address
only, and size code 6 with any other op is illegal. A legal request goes to
the intake of its pipeline, which holds all four operands.

The AXI front end splits each burst into beats, one line each. A read beat
first reserves a reorder slot. A write beat whose 64 strobes are all set is
a full write, and any other is a partial write. Beats go to their
pipeline's intake in burst order.

Accepted read bursts wait in the AR queue, and beats are generated from the
burst at its head at one beat per cycle. The reorder slot of a beat records
its ID and whether it ends its burst. The held beats of one ID form a chain
through their slots in AR order. A new beat is linked behind the youngest
held beat of its ID, which is found by comparing the ID with every held slot
of both banks, and it starts a new chain when there is none. A beat linked
behind one that leaves for R in the same cycle becomes the head in the next
cycle. The first beat of a chain may go out on R once its line is filled.
Each bank picks among its ready beats round-robin with a one-hot grant, the
two banks take turns, and a slot is freed as its line is read out. That
read-out marks the next beat of the chain, which counts as the head from the
next cycle. A slot whose line is kept for read-back (section 2.4) is freed
only once the line has also been read back. No table of
outstanding bursts is kept, so the reads in flight are bounded by the
reorder slots alone. At 0.5 beats per cycle per pipeline the 80 slots of a
bank cover a hold of 160 cycles, which is above the hold of a lone read at a
120-cycle read latency, so AR takes one single-beat burst per cycle
(``make test``, tests ``meas_axi_ports`` and ``axi_ar_rate``). No line is
kept in these tests, and a kept line holds its slot beyond its R beat.

The read side holds the structures listed below.

=======================  ========  ==========================================
Structure                Size      Held
=======================  ========  ==========================================
AR queue                 4 bursts  From AR handshake until the burst's last
                                   beat is generated
Dispatch queue           2 beats   Per pipeline, until the intake takes the
                                   beat
Reorder slot bank        80 slots  Per pipeline, from beat generation until
                                   the line is read out for R, and for a
                                   kept line until it is also read back
R output queue           2 beats   From read-out to the R handshake
=======================  ========  ==========================================

Accepted write bursts wait in a ring of 16 bursts in AW order. W beats are
taken only for a burst whose AW is in the ring, and each beat is pushed into
its pipeline's dispatch queue together with the ring index of its burst,
which goes into an accept queue of 16 for that pipeline. Each ``wr_accept``
pulse is registered, then pops that queue and counts down the beats left in
the burst, so B follows the acceptance of a burst's last beat by 2 cycles. B is sent
for the oldest burst of the ring once its count reaches zero, so B responses
leave in AW order.

Each pipeline takes its four sources (atomics, AXI reads, AXI writes, scrub)
round-robin into the tracker, at one request per cycle. Within a source,
order is kept. A source whose next request needs a resource that is
exhausted, a write data store entry for example, is skipped while the
others go on. The scrub source takes part only when no other source has a
request, or once it has waited 15 cycles, so it is never starved.

3.2 Tracker
-----------

The tracker looks the line up in its CAM and acts on the entry state
(section 4). It alone changes entry state. The sequencer and the write-back
path ask it to release an entry or to start a write-back, and it grants the
request only in a cycle where no request for the same line is presented. A
release therefore never leaves a newly queued op behind.

Every resource an accepted request needs is reserved at acceptance: the pool
slot, the store entry of a queued write or of a vector op, the tracker entry
and, where one is needed, a line buffer. Nothing after the tracker can refuse
a request. The tracker stalls instead of accepting when a resource is
missing.

A vector op never merges at acceptance. It takes a pool slot and a write
data store entry, and its 64-byte operand is written into the entry through
the store's one write port, which AXI write data never needs in the same
cycle because the tracker accepts one request per cycle. The pool slot holds
the store index in place of the operands, as for a queued partial write.
The entry is held until the op retires in the execute stage, performed or
answered POISON or SLVERR. The counter ``snd_vec_count`` counts the entries
held by vector ops in the pipeline: one up at acceptance, one down at
retirement. Its room flag is a register, set while the count is below
VEC_STORE_MAX (96). A vector op is accepted only with room and a free entry.
A vector op refused for either reason keeps the atomic source out of
arbitration until the count or the free list has room again, so the atomics
behind it wait in order, and the other sources go on. The 32 entries that
vector ops never hold keep queued partial writes going beside them. A
vector op is an atomic for the cancel rule, so it closes a run of partial
writes.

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
read) goes straight to the reorder slot of its read. The entry is then
freed, unless the fill was corrected on an unmarked device with demand scrub
on. In that case the corrected line is treated like a dirty line whose
context has ended (section 5.3), so it is written back.

A fill with ops queued goes into a free context, merged with the buffer's
byte-valid bytes, and the line's buffer is released as the line enters the
context. The context is reserved as the codeword enters the decoder, and
only while no READY line waits for one. Otherwise the fill is written into
the buffer and the line waits as READY. Any fill keeps the context it would
take from a hit in the same cycle, even a lone fill or one without a buffer,
because the entry table gives those flags too late in the cycle for the
hit's load, which releases the hit's buffer into the next buffer pick. A fill with no op queued (a line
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
                                                 reorder slot
Partial write    Strobed bytes merged from the   none
                 store
Full write       Line replaced, poison cleared   none
Atomic           Lane read, ALU result merged    Old value and status to the
                 by byte mask, skipped on a      response queue
                 poisoned line
Vector op        Whole line replaced by the      Data 0 and status to the
                 vector adder's sum 3 cycles     response queue
                 later, skipped on a poisoned
                 line
Scrub            Dirty if the fill was           none
                 corrected on an unmarked
                 device
===============  ==============================  ==============================

3.5 Write-back
--------------

A dirty line leaves through the encoder, from its context or from its
buffer, into the write-out queue of the scheduler interface. The moment the
write-back is decided, the line takes a slot of the write-pending table and
its tracker entry is freed, or stays in WB_WAIT on that slot while ops are
still queued. The slot is the ID of the write command and is freed by its
completion. A request that arrives from then on finds the line in the table,
takes a tracker entry in WB_WAIT and is replayed on a fresh read after the
write completes. A line buffer that held the line is released when the line
is read for the encoder. While every slot is busy, write-back decisions wait.

3.6 Patrol scrub
----------------

The scrubber holds an interval timer, the walk position and one request
register. The timer counts the cycles since the last request was first
presented and is held at 1 while the walk is off. A request is raised when
the walk is on, the timer has reached the interval and no request waits.
The line of the request is the walk position, or the base in the cycle
after a base or limit register was written. The position then moves to the
next line, or wraps to the base, and a wrap adds one to the pass count. The
rules are those of the Interface Specification, section 9.6. A scrub request
enters its pipeline's tracker like any other request. An error in a fill
whose read the scrub request caused is logged with the patrol source.

3.7 Error log
-------------

Each pipeline sends at most one error event per cycle, so the error log
updates at most one corrected-error counter of each subchannel per cycle,
with a clear in the same cycle applied first. The record FIFO holds 16
records of 41 bits in flops. In each cycle a pop frees its entry first, then
the events of subchannel 0 and subchannel 1 are written, and a record with
no room left is counted in the overflow count. ``irq`` is the AND of the
status and enable bits. The rules are those of the Interface Specification,
sections 9.7 and 9.8.

The fields of a record are listed below, from bit 0 up.

==========  =====  ==========================================================
Field       Width  Contents
==========  =====  ==========================================================
Line        34     Channel line index, {``err_line``, subchannel}
Device      4      ``err_device`` of a corrected event, 0 for a UE event
UE          1      The event is uncorrectable
Patrol      1      ``err_patrol``
X8          1      ``err_x8``, the mode the fill was decoded under
==========  =====  ==========================================================

A corrected event is counted only when its ``err_x8`` equals ``cfg_ecc_x8``
in the event's cycle. The comparison gates the counter enable of its
subchannel and, through it, the CE_THRESHOLD cause, so an event of the
other mode is recorded with its X8 bit and changes neither. The counter
index is the device as the event gives it, so in x8 mode only counters 0 to
4 of a subchannel can count. UE events are counted and set the UE cause in
both modes. The rule is that of the Interface Specification, section 16.4.

3.8 Retained line cache
-----------------------

Each pipeline keeps the codewords of recently hot lines in its retained line
cache, beside the scheduler interface. The rules are those of the Interface
Specification, section 14. The cache is write-through and never holds the
only copy of a line, and to the tracker a read that it serves is a DRAM read
that returned early.

The head read of the scheduler interface is the head of its read command
queue or, with the queue empty, the read that the tracker offers from its
pick register. It is looked up in the cache in every cycle, from these
registers, unless it is a patrol read. It leaves in its lookup cycle in one
of two ways:

* Served, when the cache holds the line and no served codeword waits. No
  credit is spent and no command is sent. The codeword leaves the store in
  the next cycle and enters the decoder with the entry ID, as a read data
  return would, but it takes no context on its way in. Its line goes to the
  entry's buffer, or for a lone read to the reorder slot, at the decoder
  output, and a READY line is then loaded by the READY picker.
* Sent, when the cache does not hold the line, a read credit is held and no
  served codeword waits or arrives. The tag compare sits in the cycle that
  loads the read command register, so a miss takes no extra cycle.

A hit that finds a served codeword waiting stays at the head until the queue
is empty. Scheduler read data cannot be held and keeps the decoder input, so
a served codeword that meets a return waits in the served codeword queue of
two entries. While one waits or arrives no read command is loaded, so the
wait is bounded by the DRAM reads outstanding at its lookup.

A served codeword enters the decoder only in a cycle without a read data
return, so the choice between the two depends on the return's valid, which
comes from a port late in the cycle. The tracker's decisions at the decoder
input (the context reservation and the stall of a request to the same
entry) therefore use the return's entry ID straight from the port, and a
served codeword is simply not offered a context there. This keeps the
return's valid off the entry ID and off the accept decision.

Every codeword that leaves the encoder is offered to the cache with the
line's hot flag. A residency is hot when one of its context turns issued at
least RETAIN_CTRL.MIN_OPS ops other than scrubs. Each context counts these
ops and keeps a hot flag for the line. A line saved to a buffer takes the
flag with it, into the buffer's flags, and a line loaded from a buffer takes
it back, so an IDLE line's write-back and a READY line's next turn see it. A
fill always starts a residency that is not hot.

When a context ends clean, with an empty queue, a hot line and no poison,
and ENABLE is set, the tracker releases the line as before, and in the next
cycle the line is passed to the encoder as a retain write, with a retain
flag in the encoder's caller data. The context still holds the line and its
address in that cycle, because a new line arrives in it only at the end of
the cycle. A retain write goes to the cache alone and takes no write-out
slot, no write-pending slot and no credit. It is dropped when a write-back
enters the encoder in the same cycle. Every codeword reaches the cache in
encoder order.

A patrol fill is checked against the cache one cycle before it leaves the
decoder, from the line and patrol flag that the fill pipeline registers. A
held line's codeword is read from the store in that cycle, and no read is
served then. When the fill leaves the decoder uncorrectable and its line was
held, the tracker treats it as a repaired fill (Interface Specification,
section 14.4): the data bits of the retained codeword, without the device 0
share of the poison pattern when the cache marks it poisoned, replace the
decoder's raw data at the fill data select, the line is poisoned only by that
mark, and it is made dirty. The line goes on to its context or buffer as the
fill would have, and leaves by the normal write-back. The error event is
that of the decoder output and is not changed.

4 Entry States
==============

4.1 States
----------

A tracker entry holds one line from its first request to its release or to
its write-back decision. From the decision to the write completion the line
is held by a slot of the write-pending table instead, and an entry in WB_WAIT
exists only for requests that arrive in that time. The states are listed below (the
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
           flight, ops queued      once the write completes
REREAD     released, ops queued,   Joins the queue, replayed after the read
           or held in the reorder
           slot of a corrected
           lone read
=========  ======================  ===========================================

4.2 Allocation
--------------

A request that misses allocates an entry as follows:

* A request whose line is in the write-pending table takes no buffer, is
  queued, and the entry enters WB_WAIT on that line's slot.
* A lone AXI read takes no buffer and issues the read.
* A full write takes a buffer, writes it and needs no read. The line is
  dirty and has no op queued.
* Any other request takes a buffer and issues the read. A partial write
  merges into the buffer at once.

4.3 Transitions
---------------

The transitions are listed below. Every release and every write-back
decision is taken by the tracker, and only in a cycle without a request for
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
   * - FREE
     - WB_WAIT
     - Miss of any request on a line in the write-pending table
   * - FILL
     - FREE
     - Fill of a lone read, unless it is kept for demand scrub, or a clean
       fill with no op queued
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
       context nor a buffer. Its line is held in its reorder slot
   * - READY
     - RUN
     - A context loads the line, and the buffer is released
   * - RUN
     - FREE
     - Context ends with an empty queue and a clean line, or with an empty
       queue and a dirty line written back at once (the line moves to the
       write-pending table)
   * - RUN
     - IDLE
     - Context ends with an empty queue and a dirty line, while WB_DELAY is
       not 0, the line is in folding mode, at least 8 buffers and at least
       8 tracker entries are free, and one buffer can take the line
   * - RUN
     - WB_WAIT
     - Context ends in strict mode with ops queued and a dirty line, or
       yields with a dirty line and no free buffer
   * - RUN
     - READY
     - Context yields after 64 ops, and the line is saved to a free buffer
   * - RUN
     - REREAD
     - Context ends in strict mode with ops queued and a clean line, with or
       without a free buffer, or yields with a clean line and no free buffer
   * - IDLE
     - RUN
     - A request other than a write arrives and a context is free
   * - IDLE
     - READY
     - A request other than a write arrives and no context is free
   * - IDLE
     - FREE
     - Written back: WB_DELAY idle cycles pass, or a case of the Interface
       Specification, section 11.2 holds. The line moves to the
       write-pending table
   * - WB_WAIT
     - FREE
     - Write completes with an empty queue
   * - WB_WAIT
     - REREAD
     - Write completes with ops queued
   * - REREAD
     - FILL
     - A buffer is taken, ahead of new misses, and the read is sent. A line
       held in its reorder slot is read back from there, with no read
       command and no error event

5 Replay Sequencer
==================

5.1 Contexts
------------

Each pipeline has four contexts. A context holds one line in a 512-bit
working register, with its dirty bit, its poison bit, a flag for a fill
corrected on an unmarked device, the tracker entry, the number of ops issued
since the line entered, the number of ops in flight, and up to three ops
fetched ahead. The STRICT setting is sampled into the context when the line
enters it. For the retained line cache a context also counts the ops other
than scrubs issued in the turn, up to 255, and holds the line's hot flag
(section 3.8).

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
* A vector op covers every byte of its line. A vector op behind it on the
  line takes its sum at the adder input as the sum leaves the adder, so
  dependent vector ops issue one every 3 cycles. Any other op, a scrub
  included, waits one cycle more, until the sum is in the working line.
* A vector op issues only once its operand is in its context's operand
  register or arrives from the store in that cycle (Line Pipeline document,
  section 3.6).
* FP results carry their context, so a result always lands in its own line.
* An atomic issues only while the response queue of the pipeline has room
  for it and for every response already in flight.
* In strict mode a context issues at most one op.

5.3 End of a context
--------------------

A context ends when its queue is empty and every op it issued has retired.
It also yields, after its ops retire, when it has issued 64 ops while a
READY line waits for a context. In strict mode it ends once its one op has
retired, and with ops still queued a dirty line is written back and a clean
one released, and the entry reads the line again. When a context ends with
an empty queue, the tracker decides:

* A clean line is released. A hot clean line with no poison is also passed
  to the encoder as a retain write while the cache is enabled (section 3.8).
* A dirty line is written back at once in the cases of the Interface
  Specification, section 11.2. The working line goes straight to the
  encoder.
* Otherwise the dirty line is saved to a free buffer as IDLE and written back
  after WB_DELAY idle cycles, or earlier when a watermark is crossed.
* A line that must be saved and finds no free buffer is written back (dirty)
  or released (clean).

A yielding context saves its line to a free buffer and puts it back on the
ready list. With no free buffer, a dirty line is written back and a clean
one released, and the entry reads the line again for the ops still queued.

Both watermarks are those of the Interface Specification, section 11.2. A
dirty end also needs a free write-pending slot, and waits for one.

6 ECC and Poison
================

The encoder computes the two check symbols of each of the eight codewords
as linear maps of the data symbols and registers the codeword, one line per
cycle. For a poisoned line it adds the poison shares of devices 0, 2 and 8
(Interface Specification, section 8.5) by one XOR of the whole codeword with
``POISON_CODEWORD``. The three devices lie in three different x8 devices, so
one pattern serves both modes and the encoder needs no mode.

The pattern is a generated constant table, ``snd_poison.vh``, written by
``scripts/gen_poison.py`` and included by the encoder, the decoder and
``snd_ecc_extract``. It holds the share devices, the three shares, K_j
(``POISON_S0``), the shares in codeword layout (``POISON_CODEWORD``) and the
shares of the two data devices in line layout (``POISON_LINE``). The script
searches the shares in a fixed order and writes the table only when the
pattern meets every condition of section 8.5 of the Interface Specification.
It checks each stuck DQ subset of every x4 and every x8 device on
repeated-data poisoned lines under both modes' rules, without a mark and
under a mark on each nibble.

The decoder has three stages:

* Stage 0 computes both syndromes of every codeword and samples the mark
  and the mode.
* Stage 1 finds, per codeword, the positions it points at, the check under
  the mark, and the poison signature with and without the mark, and
  cross-checks the position across the eight codewords. For x8 mode it also
  flags whether exactly one codeword is not clean and whether that
  codeword's S0 lies on one DQ (no bits outside q and q+4 for some q).
* Stage 2 sets the line status and corrects the symbols of the agreed
  device. In x8 mode an unmarked line with a lone codeword that is not clean
  becomes UE unless its S0 lies on one DQ, and the reported device is the
  corrected nibble divided by 2. For POISON it removes ``POISON_LINE`` from
  the data, so the line enters the engine as it was encoded.

The x8 flags are computed beside the existing location logic, so both modes
keep the same 3 stages. ``make synth-unit UNIT=snd_ecc_decoder`` gives the
results below at the 320 MHz clock (3,125 ps).

==========================  ==========
Result                      Value
==========================  ==========
Cells                       8,650
Registers                   1,800
Area                        1,284 um2
Slack, layout estimate      1,213 ps
==========================  ==========

A line that is poisoned in the engine is written back with the pattern
whenever it is dirty. The pattern was moved from two devices to three when
a check device stuck at its unpoisoned symbol was found to strip a
two-device pattern (Soundings-AMO Design Review, DR-13). It was moved again,
from devices 0, 8 and 9 to devices 0, 2 and 8, because devices 8 and 9 form
one x8 device, which left a single share when that x8 device returned its
unpoisoned symbols.

7 Memories
==========

Every RAM sits behind ``ram_1r1w``, which has one write port with a mask
and one read port with a registered output. Callers never rely on a read and
a write of one address in the same cycle, and bypass such cases themselves.
In synthesis the wrapper puts an array above 4,096 bits onto the platform's
register-file macros (32 x 46, 64 x 64 or 128 x 64 bits), tiled by depth and
width, and keeps a smaller array in flops. In simulation it is one
behavioral array. The arrays behind the wrapper are listed below, per
pipeline unless noted.

.. list-table::
   :header-rows: 1
   :widths: 22 20 20 38

   * - Memory
     - Size
     - Built from
     - Accesses
   * - Line buffer, two banks by buffer index parity
     - 2 x 32 x 512 bits, byte mask
     - 12 macros of 32 x 46 per bank
     - Write: fills (first), immediate merges, saves. Read: fill merges
       (first), context loads, write-backs of idle lines.
   * - Pool payload
     - 512 x 299 bits
     - 20 macros of 128 x 64 (4 deep, 5 wide)
     - Write: enqueue. Read: queue walk.
   * - Write data store
     - 128 x 576 bits (data and strobes)
     - 9 macros of 128 x 64
     - Write: queued writes and vector operands. Read: issue of a write,
       operand read of a vector op.
   * - Pool slot free queue
     - 512 x 9 bits
     - 4 macros of 128 x 64
     - Write: returned slots. Read: prefetch.
   * - Store free queue
     - 128 x 7 bits
     - Flops
     - Write: returned entries. Read: prefetch.
   * - Reorder slot lines, in the AXI front end, one bank per pipeline
     - 80 x 512 bits per bank
     - 8 macros of 128 x 64 per bank
     - Write: read results of the bank's pipeline. Read: read-backs of
       kept lines (first), R issue.
   * - Retained line cache store
     - 16 x 640 bits
     - 14 macros of 32 x 46
     - Write: codewords from the encoder. Read: served reads.

This gives 71 macros per pipeline and 16 for the reorder slots, 158 in all.

The structures below are flops outside the wrapper.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Structure
     - Size
     - Reason
   * - Pool next pointers
     - 512 x 9 bits
     - A queue is walked at one slot per cycle, so the next read address
       must not come from a RAM output
   * - Tracker entries
     - 128 entries
     - CAM compare on every request, and per-entry state
   * - Byte-valid masks, buffer flags, idle counters
     - 64 buffers
     - Read as whole vectors by the tracker and the buffer control
   * - Contexts
     - 4 working lines and 3 fetched ops each
     - Read and written by the execute stage in every cycle
   * - Vector operand registers
     - 4 x 512 bits
     - The vector adder takes its operand from a register
   * - Cancel marks
     - 128 store entries
     - Compared with the entry of a full write in one cycle
   * - Retained line cache tags
     - 16 entries
     - Compared with the head read and with every encoder output in each
       cycle
   * - Reorder slot state
     - 80 slots per bank
     - ID compare of the tail search and round-robin pick over every slot
   * - Reorder read-back register
     - 512 bits per bank
     - A kept line leaves for its pipeline from a flop
   * - Write burst ring
     - 16 bursts
     - The beat counts of two bursts can change in one cycle
   * - Error log counters and record FIFO
     - 22 counters, 16 x 40 bits
     - Small, and every counter is read by the registers

The free lists of pool slots and store entries hand out their indices in
order after reset and recycle returned ones afterwards, so no memory is
initialised by a loop.

8 Reset
=======

The engine has one reset domain, and the scheduler shares it. ``rst_n`` is
asserted asynchronously and every control flop, counter, valid bit, entry
state, credit counter and free-list pointer is reset. RAM contents are not
reset, and nothing reads a RAM word before it has been written after reset.

While ``rst_n`` is low every ready and valid output is low, so no port
accepts a transfer while the logic behind it is in reset. The readies come
from flops that reset clears and the first clock edge with ``rst_n`` high
sets, so no port accepts in the first cycle after reset ends and the ports
accept from the second (Interface Specification, section 13). Reset drops every
request in flight and every dirty line not yet written, and the credit
counters start at zero until the scheduler grants credits again. The
Interface Specification, section 13, lists the behaviour at the ports.

9 Retained Line Cache
=====================

9.1 Purpose and scope
---------------------

``snd_retain_cache`` keeps the codewords of recently hot lines beside the
scheduler interface of a pipeline, so that a line that has left its tracker
entry can be read again in a few cycles instead of from DRAM. It is
write-through and never holds the only copy of a line, so a reset, a
disable or an eviction loses nothing.

Each pipeline instantiates the unit beside its scheduler interface (section
3.8). Besides serving reads, it supplies the retained line for the repair of
a patrol read that finds the DRAM copy uncorrectable (section 9.8).

9.2 Ports
---------

The ports are listed below. Widths come from ``snd_params.vh``.

==================  =====  ===  ==============================================
Signal              Width  Dir  Meaning
==================  =====  ===  ==============================================
``cfg_enable``      1      in   Enable of RETAIN_CTRL
``lk_valid``        1      in   A non-patrol read command is looked up, in the
                                cycle that loads the read command register
``lk_line``         33     in   Line of the lookup, from a register
``lk_hit``          1      out  The lookup hits, combinational
``lk_take``         1      in   The hit is served from the store, only with
                                ``lk_hit``
``rd_valid``        1      out  Store read data, one cycle after ``lk_take``
``rd_codeword``     640    out  Codeword read
``patrol_valid``    1      in   A patrol fill is checked, one cycle before it
                                leaves the decoder, from a register
``patrol_line``     33     in   Line of the check, from a register
``held_valid``      1      out  The line checked in the previous cycle was
                                held, and its codeword is on ``rd_codeword``
``held_poison``     1      out  That codeword was written poisoned
``wr_valid``        1      in   A codeword leaves the encoder
``wr_line``         33     in   Its line
``wr_alloc``        1      in   The line's residency was hot, so an absent
                                line may take an entry
``wr_poison``       1      in   The line was encoded with the poison pattern
``wr_codeword``     640    in   The codeword
==================  =====  ===  ==============================================

9.3 Tags and store
------------------

The cache holds ``RETAIN_LINES`` = 16 entries. The tags are flops, and the
codewords sit in a 16 x 640-bit store behind ``ram_1r1w``, which synthesis
maps onto 14 macros of 32 x 46 bits (``make synth-unit``). The store is
written at most once and read at most once a cycle, and it is not reset. The
state of each entry is listed below.

=================  ==========  ===========  ==================================
Register           Width       Reset        Content
=================  ==========  ===========  ==================================
``ret_valid_q``    1           0            The entry holds a line
``ret_line_q``     33          none         Line address, read only while
                                            valid
``ret_rank_q``     4           entry index  Replacement rank, 0 for the most
                                            recently used entry
``ret_poison_q``   1           none         The codeword was written
                                            poisoned, read only while valid
=================  ==========  ===========  ==================================

At most one valid entry holds a line at any time, because a write of a
present line never takes a second entry.

9.4 Writes
----------

Every codeword from the encoder is compared with the 16 tags in the cycle it
arrives, and the enable is tested in that same cycle:

* A present line has its store entry overwritten, whatever ``wr_alloc``
  says, and the entry counts as used.
* An absent line with ``wr_alloc`` takes the lowest invalid entry, or the
  entry of rank 15 when all are valid. The tag is written, the entry becomes
  valid and counts as used, and the codeword goes into the store.
* An absent line without ``wr_alloc`` changes nothing.
* With ``cfg_enable`` clear, nothing is written.

The victim is chosen from registers alone, so the compare, the victim and
the write enable of the store all fit in the one cycle.

9.5 Lookups and reads
---------------------

A lookup hits when ``lk_valid`` and ``cfg_enable`` are set and a valid entry
holds ``lk_line``, unless that entry is written in the same cycle, by a
write-through or as the victim of an allocation. A lookup of the victim of
its own cycle is therefore a miss, and no entry is ever read and written in
one cycle. ``lk_hit`` does not depend on ``lk_take``.

``lk_take`` reads the store at the hit entry and counts as a use. The
codeword appears on ``rd_codeword`` with ``rd_valid`` in the next cycle, and
it is the codeword last written for the line.

``lk_hit`` is built beside the write decision rather than behind it. The
write-through case is a compare of ``wr_line`` with ``lk_line``, and the
victim case needs only the victim's tag compare and, last, the test that
``wr_line`` is absent. This keeps the path to ``lk_hit`` to one tag compare
and a few gates, because the scheduler interface adds its issue decision
behind it.

9.6 Replacement
---------------

The ranks hold a true least-recently-used order over all 16 entries and are
always a permutation of 0 to 15. A use moves its entry to rank 0, and every
entry of a lower rank than the one it left ages by one. Each take and each
write, write-through or allocation, is a use, and a lookup without a take is
not.

A take and a write can touch two different entries in one cycle. The take
is applied first, so the written entry ends at rank 0 and the taken entry at
rank 1. Any other entry ages by one rank for each touched entry that had a
higher rank than its own.

9.7 Enable and reset
--------------------

While ``cfg_enable`` is clear, no tag is written and every valid bit is
clear. Clearing it invalidates every entry at the next clock edge, and no
lookup hits from the cycle it is clear. Setting it again starts from an
empty cache. Reset clears every valid bit and returns the ranks to the entry
indices. The store, the tag lines and the poison flags need no reset,
because nothing reads them while the entry is invalid.

9.8 Patrol checks
-----------------

The pipeline checks every patrol fill against the tags one cycle before the
fill leaves the decoder (Interface Specification, section 14.4). The line
arrives on ``patrol_line`` from a register of the fill pipeline and is
compared with the 16 tags by the rule of a lookup: the entry must be valid,
``cfg_enable`` set, and the entry not written in the same cycle. A held line
has its store entry read in that cycle, whatever the fill's status, and
``held_valid`` and ``held_poison`` come from registers in the next cycle,
beside the codeword on ``rd_codeword``.

The scheduler interface serves no read in a check cycle, so the store's read
port is free. The read address is chosen by ``patrol_valid``, which comes
from a register, and the check only adds its enable to the store read. A
check is not a use, and the ranks do not change. The written entry's poison
flag is taken from ``wr_poison`` with every store write.
