.. ============================================================================
.. interface.rst : Soundings-AMO interface specification
.. ============================================================================

=====================================
Soundings-AMO Interface Specification
=====================================

1 Overview
==========

Soundings-AMO is a memory-side atomic and partial-write engine for one DDR5
RDIMM channel. It sits between the home node of a coherent fabric and the DRAM
command scheduler of the channel, and it owns the ECC of the channel. Requests
arrive on an AXI4 slave port (reads and full or partial writes) and on an
atomic request port. Each request names one or more 64-byte lines. Every
request for a line passes through one hazard tracker, which fixes the order in
which the requests of that line take effect.

The engine has two identical line pipelines, one per 32-bit subchannel.
Address bit 6 selects the pipeline. Each pipeline has its own scheduler
interface, which carries 80-byte codewords (64 data bytes and 16 check bytes)
in both directions. The codeword is the engine's own chipkill layout of eight
RS(10,8) codewords. It corrects any single failed x4 device, and it can treat
one marked device per subchannel as an erasure. An x8 mode (section 16) decodes
the same codewords for RDIMMs of x8 devices.

The whole engine runs on one clock (``clk``, 320 MHz target on ASAP7) and one
asynchronous active-low reset (``rst_n``). There is no clock-domain crossing
inside the block.

This specification covers everything visible at the ports of ``snd_top``, at
the registers, and at the observation points inside the pipelines that
tests use (sections 6.2, 9.5, 14.6 and 17.11). Features that are specified but not
yet built are listed in the Known Issues document.

2 Ports
=======

Every port is synchronous to the rising edge of ``clk``. All valid and ready
signals are active high. A field is meaningful only in a cycle where its
valid is high.

2.1 Clock and reset
-------------------

The clock and reset ports are listed below.

===========  =====  ===  =====================================================
Port         Width  Dir  Meaning
===========  =====  ===  =====================================================
``clk``      1      in   Clock, 320 MHz target
``rst_n``    1      in   Reset, active low, asserted asynchronously and
                         released synchronously to ``clk`` (section 13)
===========  =====  ===  =====================================================

Cycle 0 is the first cycle in which ``rst_n`` is high, and the clock edge that
ends it is the first one at which the engine samples ``rst_n`` high. No port
accepts a transfer while ``rst_n`` is low or in cycle 0, because every ready
is low until that edge. Section 13 gives the state of every port in cycle 0
and the cycle in which each ready first rises.

2.2 AXI4 slave
--------------

The AXI4 slave port has 512-bit data, 8-bit IDs and 40-bit addresses. Its
behaviour is given in section 5. The signals are listed below, channel by
channel.

==================  =====  ===  ==============================================
Port                Width  Dir  Meaning
==================  =====  ===  ==============================================
``axi_awid``        8      in   Write burst ID
``axi_awaddr``      40     in   Start byte address
``axi_awlen``       8      in   Beats minus one
``axi_awsize``      3      in   log2 of the bytes per beat, 0 to 6
``axi_awburst``     2      in   FIXED 0, INCR 1, WRAP 2
``axi_awlock``      1      in   Exclusive access, executed as normal (5.5)
``axi_awcache``     4      in   Accepted and ignored
``axi_awprot``      3      in   Accepted and ignored
``axi_awqos``       4      in   Accepted and ignored
``axi_awvalid``     1      in   Write address valid
``axi_awready``     1      out  Write address ready
``axi_wdata``       512    in   Write data, byte n on bits [8n+7:8n]
``axi_wstrb``       64     in   Byte strobes, bit n for byte n
``axi_wlast``       1      in   Last beat of the burst
``axi_wvalid``      1      in   Write data valid
``axi_wready``      1      out  Write data ready
``axi_bid``         8      out  ID of the answered burst
``axi_bresp``       2      out  Always OKAY (0)
``axi_bvalid``      1      out  Write response valid
``axi_bready``      1      in   Write response ready
``axi_arid``        8      in   Read burst ID
``axi_araddr``      40     in   Start byte address
``axi_arlen``       8      in   Beats minus one
``axi_arsize``      3      in   log2 of the bytes per beat, 0 to 6
``axi_arburst``     2      in   FIXED 0, INCR 1, WRAP 2
``axi_arlock``      1      in   Exclusive access, executed as normal (5.5)
``axi_arcache``     4      in   Accepted and ignored
``axi_arprot``      3      in   Accepted and ignored
``axi_arqos``       4      in   Accepted and ignored
``axi_arvalid``     1      in   Read address valid
``axi_arready``     1      out  Read address ready
``axi_rid``         8      out  ID of the burst the beat belongs to
``axi_rdata``       512    out  The whole line of the beat, byte n on
                                bits [8n+7:8n]
``axi_rresp``       2      out  OKAY (0) or SLVERR (2)
``axi_rlast``       1      out  Last beat of the burst
``axi_ruser``       1      out  Poison flag of the line (POISON mode only)
``axi_rvalid``      1      out  Read data valid
``axi_rready``      1      in   Read data ready
==================  =====  ===  ==============================================

2.3 Atomic request and response
-------------------------------

The atomic port is a valid/ready request channel and a valid/ready response
channel, matched by a 10-bit tag. The encodings are in section 4.

=====================  =====  ===  ===========================================
Port                   Width  Dir  Meaning
=====================  =====  ===  ===========================================
``amo_req_valid``      1      in   Request valid
``amo_req_ready``      1      out  Request ready
``amo_req_tag``        10     in   Tag, returned with the response
``amo_req_op``         4      in   Op code (table 4.1)
``amo_req_size``       3      in   log2 of the operand bytes (table 4.2)
``amo_req_addr``       40     in   Byte address, aligned to the size
``amo_req_operand0``   128    in   First operand, right-aligned. Vector
                                   ops: line bytes 0 to 15
``amo_req_operand1``   128    in   Second operand (CAS only), right-aligned.
                                   Vector ops: line bytes 16 to 31
``amo_req_operand2``   128    in   Vector ops: line bytes 32 to 47
``amo_req_operand3``   128    in   Vector ops: line bytes 48 to 63
``amo_req_src``        8      in   Requester number (section 17.1)
``amo_req_admit``      256    out  Bit r high: a request of requester r is
                                   admitted without waiting (17.3)
``amo_rsp_valid``      1      out  Response valid
``amo_rsp_ready``      1      in   Response ready
``amo_rsp_tag``        10     out  Tag of the request
``amo_rsp_data``       128    out  Old value, right-aligned, upper bits zero
``amo_rsp_status``     2      out  Status (table 4.5)
=====================  =====  ===  ===========================================

Once ``amo_rsp_valid`` is high, it stays high, with tag, data and status
unchanged, until the cycle in which ``amo_rsp_ready`` is high or a reset.

2.4 Scheduler interfaces
------------------------

There is one scheduler interface per subchannel, with prefix ``sch0_`` for
subchannel 0 (addr[6] = 0) and ``sch1_`` for subchannel 1. The signals of
one interface are listed below with N standing for 0 or 1. The protocol is in
section 7.

=======================  =====  ===  =========================================
Port                     Width  Dir  Meaning
=======================  =====  ===  =========================================
``schN_rd_cmd_valid``    1      out  Read command, one cycle per command
``schN_rd_cmd_addr``     33     out  Subchannel line address, addr[39:7]
``schN_rd_cmd_id``       7      out  Read ID (tracker entry, 0 to 127)
``schN_rd_credit``       1      in   One read credit returned per cycle high
``schN_wr_cmd_valid``    1      out  Write command, one cycle per command
``schN_wr_cmd_addr``     33     out  Subchannel line address, addr[39:7]
``schN_wr_cmd_id``       7      out  Write ID (write-pending slot, 0 to 127)
``schN_wr_cmd_data``     640    out  Codeword to write (section 8)
``schN_wr_credit``       1      in   One write credit returned per cycle high
``schN_rd_data_valid``   1      in   Read data return, never held back
``schN_rd_data_id``      7      in   Read ID of the command answered
``schN_rd_data``         640    in   Codeword read (section 8)
``schN_wr_done_valid``   1      in   Write completion, never held back
``schN_wr_done_id``      7      in   Write ID of the command completed
=======================  =====  ===  =========================================

2.5 APB4 and interrupt
----------------------

The register port is APB4 with a 12-bit byte address and 32-bit data. The
register map is in section 10.

=================  =====  ===  ===============================================
Port               Width  Dir  Meaning
=================  =====  ===  ===============================================
``apb_psel``       1      in   Select
``apb_penable``    1      in   Access phase
``apb_pwrite``     1      in   Write
``apb_paddr``      12     in   Byte address, a multiple of 4
``apb_pwdata``     32     in   Write data
``apb_pstrb``      4      in   Write byte strobes
``apb_pprot``      3      in   Accepted and ignored
``apb_pready``     1      out  High in every access phase
``apb_prdata``     32     out  Read data, in the access phase
``apb_pslverr``    1      out  Error, in the access phase of an unmapped
                               access
``irq``            1      out  Interrupt, level, active high (section 9.8)
=================  =====  ===  ===============================================

3 Addresses and Data
====================

3.1 Address fields
------------------

Addresses are channel-local byte addresses of 40 bits. A line is 64 bytes.
The address fields used throughout this specification are listed below.

=====================  ============  =========================================
Field                  Bits          Use
=====================  ============  =========================================
Byte offset            addr[5:0]     Byte within the line
Subchannel             addr[6]       Pipeline and scheduler interface
Subchannel line        addr[39:7]    33 bits, on ``schN_*_cmd_addr``, on the
                                     accept interface and in error events
Channel line index     addr[39:6]    34 bits, for patrol limits and the error
                                     log: {subchannel line, subchannel}
=====================  ============  =========================================

3.2 Byte order
--------------

Memory is little-endian. Byte n of a line is the byte at addr[5:0] = n. It
travels on bits [8n+7:8n] of ``axi_wdata`` and ``axi_rdata`` whatever the
beat address and size, and it is held in bits [8n+7:8n] of the 512-bit line.
An operand of B bytes at offset o holds line bytes o to o+B-1, with byte o
least significant.

4 Atomic Operations
===================

An atomic request reads one aligned field of 4, 8 or 16 bytes, computes a new
value from the old value and the operands, writes it back, and returns the old
value. Requests that are legal enter the pipeline of their line and take
effect in engine arrival order (section 6). Requests that are illegal are
answered at once and never reach a pipeline.

4.1 Op codes
------------

The op codes are listed below. Codes 11 and 12 are the vector reduce
atomics of section 15, and codes 13 to 15 are illegal.

=====  =========  ==============================================================
Code   Op         New value written
=====  =========  ==============================================================
0      SWAP       operand0
1      ADD        old + operand0, modulo 2^(8B)
2      AND        old AND operand0
3      OR         old OR operand0
4      XOR        old XOR operand0
5      MIN        the smaller of old and operand0, signed
6      MAX        the larger of old and operand0, signed
7      MINU       the smaller of old and operand0, unsigned
8      MAXU       the larger of old and operand0, unsigned
9      CAS        operand1 if old equals operand0, else nothing is written
10     FADD       old + operand0, IEEE 754 binary32 or binary64 (section 4.4)
11     VFADD32    each binary32 lane of the line + its operand lane (section 15)
12     VFADDBF16  each bfloat16 lane of the line + its operand lane (section 15)
=====  =========  ==============================================================

B is the operand size in bytes. Every op works on the full width of its size,
so a 16-byte ADD is a 128-bit add and a 16-byte MIN compares 128-bit two's
complement values.

4.2 Sizes and legal pairs
-------------------------

``amo_req_size`` is log2 of the operand bytes. The legal sizes and the ops
allowed with each are listed below. Any other size is illegal.

=====  =====  ==================================================
Size   Bytes  Legal ops
=====  =====  ==================================================
2      4      codes 0 to 10, FADD as binary32
3      8      codes 0 to 10, FADD as binary64
4      16     SWAP, ADD, AND, OR, XOR, MIN, MAX, MINU, MAXU, CAS
6      64     VFADD32, VFADDBF16, with addr[5:0] = 0
=====  =====  ==================================================

A request is illegal when its op is 13 to 15, its size is not 2, 3, 4 or 6,
it is FADD with size 4, it pairs op 11 or 12 with a size other than 6 or
size 6 with any other op, or its address is not a multiple of the operand
bytes. An
illegal request is answered with status DECERR and data 0. It takes no part
in the arrival order and never touches memory.

4.3 Operands and results
------------------------

Operands are right-aligned. A 4-byte op uses ``amo_req_operand0[31:0]`` (and
``amo_req_operand1[31:0]`` for CAS), an 8-byte op bits [63:0], a 16-byte op
all 128 bits. Operand bits above the size are ignored. CAS compares the old
value with operand0 and, when they are equal, writes operand1.

The response data is the old value, right-aligned, with the bits above the
size zero. Every op returns the old value, including a CAS that fails. A CAS
that fails writes nothing and does not make the line dirty. Every other op
performed on a line makes it dirty, even when the new value equals the old.

4.4 Floating-point add
----------------------

FADD computes old + operand0 in IEEE 754 binary32 (size 2) or binary64
(size 3) with rounding to nearest, ties to even. The following rules complete
the standard:

* Any NaN result is the canonical quiet NaN, 0x7FC00000 for binary32 and
  0x7FF8000000000000 for binary64, whatever the NaN operands.
* Subnormal operands and results are kept, never flushed to zero.
* The exact sum of two values of opposite sign that is zero is +0.0, so
  (-0.0) + (+0.0) = +0.0 and (-0.0) + (-0.0) = -0.0.
* No exception flags are returned.

Expected values can be taken from SoftFloat (the softfloatpy package) with
rounding to nearest-even, replacing every NaN result by the canonical NaN.

4.5 Response status
-------------------

The status codes are listed below.

=====  =======  ==============================================================
Code   Name     Meaning
=====  =======  ==============================================================
0      OKAY     Performed, data is the old value
1      POISON   Line poisoned, UE mode POISON. Not performed, data is the old
                value as stored (section 9.2)
2      SLVERR   Line poisoned, UE mode ERROR. Not performed, data is the old
                value as stored
3      DECERR   Illegal request. Not performed, data is 0
=====  =======  ==============================================================

4.6 Tags and response order
---------------------------

Each request gets exactly one response carrying its tag. Responses may come
in any order, also for requests to the same line, and DECERR responses may
pass or follow any other. Requesters must keep tags unique among their
outstanding requests. The engine does not check this, and a repeated tag
still gets one response per request.

5 AXI4 Behaviour
================

The AXI front end splits every burst into beats, and every beat into one
operation on one line. Reads and writes of full and partial lines are
supported at every burst type and size.

5.1 Bursts and beats
--------------------

Beat addresses follow the AXI4 rules. With Number_Bytes = 2^AxSIZE and
Aligned = the start address rounded down to Number_Bytes, the beats are:

* INCR: beat 0 at the start address, beat n at Aligned + n * Number_Bytes.
  Lengths 1 to 256.
* FIXED: every beat at the start address. Lengths 1 to 16.
* WRAP: lengths 2, 4, 8 and 16, start address aligned to Number_Bytes. Beat n
  is at start + n * Number_Bytes, wrapped within the block of
  Number_Bytes * length bytes that holds the start address.

Because Number_Bytes is at most 64 and lines are aligned, each beat touches
exactly one line, the line holding its beat address. The beat goes to the
pipeline of addr[6] of that address. Consecutive beats of one burst can go to
different pipelines. Addresses above 2^40 - 1 wrap to 0.

5.2 Writes
----------

Write data is associated with write bursts in AW order. WREADY may stay low
until the AW of the data has been accepted. Each beat becomes one operation
on its line:

* A beat with all 64 strobes set is a full write (kind FWRITE). It replaces
  the line and clears its poison.
* Any other beat is a partial write (kind PWRITE). Byte n of the line takes
  ``axi_wdata[8n+7:8n]`` where ``axi_wstrb[n]`` is set.

Strobes are applied as given. The engine does not mask them with the lanes
that the beat address and size select, so a master must follow the AXI rule
and set strobes only within the active lanes of a narrow beat.

A beat with no strobe set changes no byte and leaves the line's dirty state
as it was. The beats of one burst take effect in beat order.

One B response is sent per burst, after every beat of the burst has been
accepted by its tracker. BID is the AWID and BRESP is always OKAY, whether or
not the line is poisoned. B responses come in AW acceptance order across all
IDs.

5.3 Reads
---------

A read burst of AxLEN + 1 beats returns AxLEN + 1 R beats with RID = ARID and
RLAST on the last. Each R beat carries on RDATA all 64 bytes of the line that
holds the beat address, as they stand at the beat's place in the arrival
order. A narrow beat therefore also returns the bytes outside its lanes.

RRESP and RUSER depend on the line's poison and the UE mode, as listed below.

==================  ==========  ======  ==============================
Line                UE mode     RRESP   RUSER, RDATA
==================  ==========  ======  ==============================
not poisoned        either      OKAY    0, the line
poisoned            POISON      OKAY    1, the line as stored (9.2)
poisoned            ERROR       SLVERR  0, undefined
==================  ==========  ======  ==============================

The beats of one ID are returned in AR acceptance order, burst by burst and
beat by beat. Beats of different IDs may pass each other and interleave beat
by beat.

5.4 Flow control
----------------

A read beat is sent to its pipeline only after it holds a slot of the read
reorder buffer (80 slots per pipeline). A slot is free again once its beat
has left on R, or later for a corrected lone read whose line waits in it for
a buffer (section 9.3). The engine applies backpressure with
ARREADY, AWREADY, WREADY and ``amo_req_ready`` only. Once a request is
accepted on its channel it is never refused, retried or dropped (except by
reset).

The master must eventually accept every response. While ``amo_rsp_ready`` is
low, a pipeline stops replaying once its atomic responses fill the response
queues, and AXI requests to that pipeline wait with it. RREADY held low
keeps reorder buffer slots busy and so holds back read bursts, and BREADY
held low can hold back write bursts. Requests to the other channels go on as
long as they do not depend on the stalled one.

5.5 Exclusive accesses and ignored signals
------------------------------------------

An exclusive access (AxLOCK = 1) is executed as a normal access and answered
OKAY, never EXOKAY, so it always fails as an exclusive. An exclusive write is
performed. AxCACHE, AxPROT, AxQOS and PPROT are accepted and ignored.

5.6 Master obligations
----------------------

The engine does not check the rules below. A master that breaks one gets the
listed number of responses, but the lines touched and the data returned are
then not specified:

* AxSIZE must not exceed 6.
* A WRAP burst must have length 2, 4, 8 or 16 and an aligned start address.
* WLAST must be set on the last beat of each burst and only there.

A burst that crosses a 4 KB boundary is the master's responsibility. It is
not checked, and its beats continue at the addresses of section 5.1.

6 Ordering
==========

6.1 Engine arrival order
------------------------

The engine arrival order of a line is the order in which its pipeline's
tracker accepts the requests of that line. Every response and every DRAM
write is as if the requests had been applied to memory one at a time in
engine arrival order.

The sources of a tracker are the atomic port, AXI reads, AXI writes and the
patrol scrubber. Each source keeps its own order:

* The atomic port dispatches legal requests in handshake order, each to the
  pipeline of its line.
* The AXI front end dispatches read beats in AR acceptance order, beat by
  beat, and write beats in AW order and beat order.
* Each tracker accepts the requests of each source in the order the source
  dispatched them.

Across sources the order at a tracker is free. Two requests on different
pipelines are on different lines, so their order does not matter.

A request whose port handshake comes after the master has received the
response of an earlier request (a B response, an R beat or an atomic
response) is ordered after that earlier request. The engine sends a B only
after every beat of the burst is accepted, and an R beat or an atomic
response only after the operation has been executed.

6.2 Tracker accept interface
----------------------------

Each pipeline shows its accepted requests on the accept interface, the
observation point of the arrival order. It is an output of ``snd_pipe`` and
is reached in a testbench as ``<top>.u_pipe0.acc_*`` (subchannel 0) and
``<top>.u_pipe1.acc_*`` (subchannel 1). At most one request per pipeline is
accepted per cycle. The signals are listed below.

==================  =====  ===================================================
Signal              Width  Meaning
==================  =====  ===================================================
``acc_valid``       1      A request is accepted in this cycle
``acc_kind``        3      READ 0, PWRITE 1, FWRITE 2, AMO 3, SCRUB 4
``acc_line``        33     Subchannel line address, addr[39:7]
``acc_offset``      6      AMO: addr[5:0]
``acc_op``          4      AMO: op code
``acc_size``        3      AMO: size code
``acc_ref``         10     AMO: tag. READ: reorder buffer slot in [6:0],
                           [9:7] zero
``acc_operand0``    128    AMO: operand0 as received
``acc_operand1``    128    AMO: operand1 as received
``acc_operand2``    128    AMO: operand2 as received
``acc_operand3``    128    AMO: operand3 as received
``acc_wdata``       512    PWRITE, FWRITE: write data of the beat
``acc_wstrb``       64     PWRITE, FWRITE: strobes of the beat (all ones
                           for FWRITE)
``acc_src``         8      AMO: requester (section 17.11)
``acc_class``       2      AMO: class under which it was admitted
==================  =====  ===================================================

A field not listed for a kind is undefined. Illegal atomics never appear
here. Because each source keeps its order, a testbench can match the n-th
accepted request of a kind on a pipeline with the n-th request of that
source sent to that pipeline.

6.3 Requests that meet
----------------------

The outcome wherever requests can meet on one address or resource is listed
below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Meeting
     - Outcome
   * - Same line, any kinds
     - Applied one at a time in arrival order. Reads and atomics see every
       request ahead of them and none behind.
   * - Same word, many atomics (folding)
     - Each op returns its own old value, the value left by the op ahead of
       it in arrival order. Folding changes timing only.
   * - Same tag
     - Not checked. Each request gets one response, and their order is free.
   * - Same AXI ID
     - R beats in AR order per ID. B responses in AW order across all IDs.
       A read and a write of one ID have no order between them.
   * - AXI read and AXI write or atomic on one line
     - Order at the tracker is free across sources, unless the later request
       was issued after the response of the earlier (section 6.1).
   * - Beats of one burst on one line (FIXED, narrow INCR)
     - In beat order.
   * - Scrub and queued ops on one line
     - The scrub takes its place in arrival order and changes no data. The
       ops respond as in arrival order. A line whose fill was corrected on an
       unmarked device is written back once, with the effect of every op ahead
       of the write-back.
   * - Write-back and new requests on one line
     - A line whose write-back is decided leaves its tracker entry and holds a
       write-pending slot until its write completion returns. The write
       carries the line as left by the requests accepted before the decision.
       A request accepted after the decision takes a tracker entry, with no
       line buffer, and queues there, or joins the entry the line keeps when
       ops were still queued at the decision. When the completion returns, the entry
       takes a buffer and sends the read of the line, which therefore returns
       the written codeword. No second DRAM operation for the line is in
       flight at any time.
   * - Read, partial write, full write, atomic or scrub on a write-pending
       line
     - Each kind queues in that entry as above and waits for the completion
       and the read. A read is answered from the line of that read, not as a
       lone read. A partial write holds its write data store entry until it
       is merged, and a full write also waits for the read although it
       replaces every byte. An atomic returns the value as left by the
       written line and the requests queued ahead of it. A scrub is checked
       against that read, and when the scrub created the entry its error
       event is a patrol event (section 9.4).
   * - Second write-back of a write-pending line
     - Cannot be decided while the first write is in flight. The line has no
       buffer and no context until its read returns, and that read waits for
       the completion, so the line cannot become dirty again before then.
   * - Write-back decisions with every write-pending slot busy
     - The decision waits for a slot. The line stays in its context or as an
       idle line and keeps taking requests. As line buffers, tracker entries
       and pool slots fill, the ports are held off by their ready signals.
       Nothing is dropped or reordered.
   * - Write-backs while no write credit is held
     - A written-back line is held in the engine until its write command is
       sent. The write-out queue of each subchannel holds 4 codewords. A
       further line whose write-back is decided waits in its replay context,
       and an idle line waits in its buffer. While the scheduler grants no
       write credit, once 4 codewords are queued and the four contexts hold
       lines waiting to be written back, queued ops are not executed.
       Requests are still accepted until line buffers, tracker entries or
       pool slots run out, and everything resumes when credits are granted.
   * - Full write to a write-pending line, error on the re-read
     - The full write waits for the re-read like any request. An error found
       by that read is reported (section 9.4) although the full write then
       replaces every byte of the line.
   * - Full write and queued partial writes ahead of it
     - The partial writes ahead are cancelled back to the last read, atomic
       or scrub in the queue, so only partial writes lie between a cancelled
       write and its full write. A cancelled partial write is never applied.
       A write-back that falls between them (a strict context end or a
       yield) carries the line as it was before the first cancelled write,
       which is a residency cut (section 6.4) with no read or atomic between.
       Once the full write is applied, the result equals applying all of them
       in order.
   * - Partial writes that together cover the line
     - Treated as partial writes. They never clear poison.
   * - Mode or mark change and queued ops
     - Queues are never reordered. Each setting takes effect at the point
       listed in section 10.4, and a request in flight when the register is
       written may see the old or the new value.
   * - Two pipelines on the atomic response channel
     - Responses of the two pipelines and the DECERR responses are merged
       round-robin. Their order is free.
   * - Two pipelines on the AXI R channel
     - Per-ID order is kept across pipelines. Beats of different IDs are in
       free order.
   * - Read and write completion of one line at the scheduler
     - Never both outstanding (section 7.3).
   * - Vector op and any other request on one line
     - Applied in arrival order. The vector op covers every byte, so requests
       behind it see its result (section 15.4).
   * - Atomics of different classes at one pipeline
     - Accepted in the order the tracker takes them, which is free. Each
       class keeps its handshake order, and so does each requester (section
       17.5).
   * - Register writes of the admission limits and waiting requests
     - No admitted request is dropped, recalled or reordered. A held request
       is admitted or fenced by the values in force (section 17.9).
   * - Vector ops and partial writes on the write data store
     - Both hold entries until they retire or merge. Vector ops hold at most
       96 of the 128 entries of a pipeline, and a vector op at that limit
       holds back the atomic source of its pipeline (section 15.5).

6.4 Residencies
---------------

The engine keeps a line while requests for it are active, and gives it up
between requests. The requests of a line therefore fall, in arrival order,
into consecutive runs called residencies:

* A residency starts with a read of the line, sent to the scheduler as a
  read command or served by the retained line cache (section 14), or with a
  full write that finds the line absent, which issues no read.
* Every request accepted between a read command and its read data return
  belongs to the residency of that read.
* The line as decoded from that read (section 8) is the state seen by the
  first request of the residency, or the retained line for a patrol read
  repaired from the retained line cache (section 14.4). Writes merged before
  the data returned keep their bytes.
* A residency ends by releasing a clean line or by writing back a dirty line.
  The write carries the line after every request of the residency.

The end of a residency of a clean line is not visible at the ports. A request
accepted after a read data return (or after a full write that started a
residency) and before the next read command of its line belongs to one of the
two residencies, and only one cut separates them. Responses do not depend on
the cut as long as each read of a line decodes to the line as the engine last
wrote it, or, for a line the engine has not written, to the same line every
time. That holds when errors are injected into the DRAM content (and replaced
by the next write of the line) rather than into single returned codewords, and
when marks are not changed while the subchannel has reads outstanding. An
error injected into one returned codeword, or a mark changed in mid-traffic,
is seen by the requests of one residency only, and a test must then accept any
cut consistent with the commands seen.

7 Scheduler Protocol
====================

7.1 Commands and credits
------------------------

A read command is one cycle of ``schN_rd_cmd_valid`` with the address and ID.
A write command is one cycle of ``schN_wr_cmd_valid`` with the address, ID
and codeword. Commands have no ready. Each read command spends one read
credit and each write command one write credit, and the engine sends a
command only while it holds a credit of that kind. At most one read and one
write command are sent per cycle on each interface. With the retained line
cache enabled, a read that the cache serves sends no command and spends no
credit (section 14.2).

The scheduler returns one credit per cycle that ``schN_rd_credit`` or
``schN_wr_credit`` is high. A credit returned in cycle c can be spent from
cycle c+1. After reset the engine holds no credits, and the scheduler grants
them by pulses. The credit counters are 8 bits wide, so the scheduler must
never let more than 255 credits of one kind be held by the engine at once.

7.2 Returns
-----------

Each read command is answered by exactly one read data return
(``schN_rd_data_valid`` with the ID and the codeword), and each write command
by exactly one write completion (``schN_wr_done_valid`` with the ID). A
return comes at least one cycle after its command. Returns have no
backpressure, may come in any order across IDs, and may come in the same
cycle as each other and as commands.

The codeword of a read is the one last written to the line, or the initial
content of the DRAM model, with any errors the model injects. A write is
complete when its completion returns. A read command issued after that
returns the written codeword, so the scheduler need not keep same-line order.

7.3 IDs and outstanding operations
----------------------------------

The ID of a read command is the index of the tracker entry that holds the
line (0 to 127). The ID of a write command is the slot of the write-pending
table that holds the line from the write-back decision until the write
completion returns (0 to 127, 128 slots per subchannel). Read data and write
completions return on separate channels, so read IDs and write IDs are
separate name spaces: a read and a write may carry the same ID at once, and a
scheduler model must key its outstanding operations by kind and ID. A read ID
is used by at most one outstanding read, and a write ID by at most one
outstanding write.

The engine never has two DRAM operations for one line outstanding, and a
write counts until its completion returns. A request that finds its line in
the write-pending table waits in a tracker entry, and the read of the line is
sent only after the completion (section 6.3). The next command for a line
comes in a later cycle than the return of the previous one.

7.4 What is written
-------------------

A write command is sent only for a dirty line, when its residency ends. A
line becomes dirty by a write beat with a strobe set, by an atomic that is
performed (a failed CAS excepted), by a demand-scrub or patrol-scrub
correction (section 9.3), and by the repair of a patrol read from the
retained line cache (section 14.4). The codeword written is the encoding
of the line after every request of its residencies so far (section 6.4),
with the poison pattern when the line is poisoned. Every codeword written
decodes as CLEAN or as POISON.

A dirty line that has no more requests is written back after WB_DELAY idle
cycles (section 11.2). Tests that compare the DRAM content with a reference
at the end of traffic can write 0 to WB_DELAY, which writes every idle dirty
line back.

7.5 Reset
---------

The scheduler shares the engine's reset. It drops every command from before
the reset, sends no return for them and grants its credits afresh
(section 13).

8 Codeword and ECC
==================

8.1 Codeword layout
-------------------

The 640-bit codeword is 16 beats of 40 bits. Beat b is bits
[40b+39:40b], and device k (0 to 9) drives bits [40b+4k+3:40b+4k] of beat b.
Devices 0 to 7 carry data, devices 8 and 9 check symbols.

Line byte n travels in beat n/4 (integer division). Its low nibble is on
device 2(n mod 4) and its high nibble on device 2(n mod 4) + 1. Bits
[40b+31:40b] of the codeword are therefore line bits [32b+31:32b], and bits
[40b+39:40b+32] carry the check devices. Every device gives one nibble to
each beat and one byte to each of eight codewords.

Symbol j (j = 0 to 7) of device k is the 8-bit value {nibble of beat 2j+1,
nibble of beat 2j}, with beat 2j+1 in the upper four bits. For a data device k
this is {nibble h of byte 8j+4+k/2, nibble h of byte 8j+k/2}, where h is the
low nibble for even k and the high nibble for odd k.

8.2 Reed-Solomon code
---------------------

Codeword j (j = 0 to 7) consists of symbol j of the ten devices. It is a
systematic RS(10,8) codeword over GF(2^8) with the primitive polynomial
x^8+x^4+x^3+x^2+1 (0x11D), alpha = 2, and generator polynomial
(x - alpha^0)(x - alpha^1) = x^2 + 3x + 2.

Device k (0 to 9) is the coefficient of x^(9-k), so the codeword polynomial
is c(x) = sum over k of symbol(k) * x^(9-k). The positions are listed below.

==========  ========  ===========================
Device      Position  Role
==========  ========  ===========================
0 to 7      9 to 2    Data, device 0 highest
8           1         Check
9           0         Check
==========  ========  ===========================

8.3 Reference implementations
-----------------------------

Written in device order 0 to 9, a codeword is exactly what the two Python
packages below produce, with the data symbols of devices 0 to 7 as the
message:

* reedsolo: ``reedsolo.RSCodec(nsym=2, nsize=10, fcr=0, prim=0x11d,
  generator=2, c_exp=8).encode(message)``.
* galois: ``GF = galois.GF(2**8, irreducible_poly=0x11d,
  primitive_element=2)`` and ``galois.ReedSolomon(255, 253, field=GF,
  alpha=GF(2), c=0).encode(GF(message))``, which encodes the shortened code.

Both calls were run on 500 random messages with galois 0.4.12 and reedsolo
1.7.0, and gave the same codewords, whose syndromes (section 8.4) were
zero.

8.4 Syndromes
-------------

For codeword j with symbols c_k of devices k = 0 to 9:

* S0_j = sum over k of c_k
* S1_j = sum over k of c_k * alpha^(9-k)

Both are zero for every codeword the encoder writes without poison. An error
of value e on the device at position p gives S0 = e and S1 = e * alpha^p.

8.5 Poison pattern
------------------

A poisoned line is encoded from its data as usual. Then a share is added
(XOR) to the symbols of three devices in codeword j. The three devices lie in
three different x8 devices (section 16.1), two of them data devices and one a
check device, so one pattern serves both ECC modes. The shares give S1_j = 0
and S0_j = K_j = alpha^j + alpha^(j+1) in every codeword. They are listed
below (hexadecimal). The table is generated, with the search for the shares
that meet the conditions below, by ``scripts/gen_poison.py``.

========  ==  ==  ==  ==  ==  ==  ==  ==
j         0   1   2   3   4   5   6   7
========  ==  ==  ==  ==  ==  ==  ==  ==
device 0  06  B1  13  79  1A  32  43  CE
device 2  7D  3D  6A  1E  88  91  8A  E2
device 8  78  8A  75  7F  A2  C3  09  B1
K_j       03  06  0C  18  30  60  C0  9D
========  ==  ==  ==  ==  ==  ==  ==  ==

When the decoder reports POISON, with or without a mark and in either mode,
it removes the shares of both data devices from the line data it delivers.
The data of a poisoned line is therefore the data it was encoded from, with
any error on devices 0 to 7 left in place. For UE the raw data is delivered
unchanged.

K_j differs per codeword because of errors that repeat one value in every
codeword, such as a uniform device error. With one constant K in all
codewords, an error of value K/(1 + alpha) on device 8 makes every codeword
look like a single error on device 9, and the poisoned line would be returned
as corrected. With distinct K_j, no single value added to one device in every
codeword can make all eight codewords point at one position.

The pattern is spread over three devices because a failed device can return
exactly its unpoisoned symbol, as a device stuck at 0 does on zeroed memory.
With the pattern on two devices, the share left on the other device is a
single-device error, and the line would decode as CORRECTED with its poison
lost. The shares meet these conditions:

* With any one share removed, no codeword points at a position.
* No share of the device at position p equals K_j * alpha^pm / (alpha^p +
  alpha^pm) for a marked position pm, which is the one error on p that a
  mark on pm would accept.
* Every subset of the four DQs of any device, stuck at 0 or at 1, decodes
  as POISON or UE without a mark and under a mark on any device, on every
  poisoned line whose eight codewords carry the same data (all zeros and
  all ones among them).
* In x8 mode, every subset of the eight DQs of any x8 device, stuck at 0 or
  at 1, decodes as POISON or UE without a mark and under a mark on any
  nibble, on the same lines.

One error is a limit of the code that no pattern avoids. An error of value
K_j * alpha^q / (alpha^p + alpha^q) on position p in every codeword j, for a
position q other than p, makes every codeword point at position q. The
poisoned line then decodes as CORRECTED on the device at q, and its poison is
lost. The faults of one device do not produce this error, except in the
last case below:

* A uniform value, repeated in all eight codewords, cannot, as the K_j
  differ (see above).
* A stuck DQ cannot, nor can two or three stuck DQs of one device. The error
  of such a fault is confined to the symbol bits of its DQs, and for no p and
  q do all eight values fit in the bits of fewer than four DQs.
* A dead device, stuck at one value on all four DQs, cannot on a line whose
  eight codewords carry the same data. On any other line it can, but only
  when the symbols written to the device differ from the stuck value by
  exactly these eight values.

8.6 Decoder without a mark
--------------------------

Each codeword is classified from its syndromes:

* Clean: S0 = 0 and S1 = 0.
* Points at position p: S0 != 0, S1 != 0 and S1 = S0 * alpha^p for a p in
  0 to 9. The symbol at p is corrected by adding S0.
* Uncorrectable: anything else.

The line status follows from the eight codewords, in this order of rules:

1. All codewords clean: CLEAN.
2. S0_j = K_j and S1_j = 0 for all eight j (the poison signature): POISON.
3. Every codeword that is not clean points at the same position p:
   CORRECTED, with the device at p.
4. Otherwise: UE.

8.7 Decoder with a mark
-----------------------

With device m marked in the subchannel (position pm), each codeword passes
when S1 = S0 * alpha^pm. A passing codeword is corrected by adding S0 to its
symbol of device m. The line status follows in this order of rules:

1. All eight codewords pass and every S0 is zero: CLEAN.
2. All eight codewords pass: CORRECTED, with device m, marked.
3. S0_j + S1_j * alpha^(-pm) = K_j for all eight j (the poison signature
   under the mark): POISON.
4. Otherwise: UE.

With a mark, an error on any device other than the marked one makes the line
UE, even if it alone would be correctable. A mark with a device number above
9 is treated as no mark.

8.8 Decoder outputs
-------------------

The line data delivered is the corrected data for CORRECTED, the raw data of
devices 0 to 7 for CLEAN and UE, and for POISON the raw data with the data
shares of the poison pattern removed (8.5). The decoder takes exactly
3 cycles for every outcome, in both ECC modes. The mark and MODE.ECC_X8 are
sampled when a codeword enters the decoder, and the line leaves with the
outcome of the mode it entered with. Sections 8.6 and 8.7 give the decode of
x4 mode, and section 16.2 what x8 mode adds.

The decoder status codes are DEC_CLEAN 0, DEC_CORRECTED 1, DEC_UE 2 and
DEC_POISON 3.

9 Errors and Poison
===================

9.1 Fill outcomes
-----------------

Each read data return (a fill) is decoded, and the line takes the state
listed below.

==============  ===========================================================
Decode          Line state
==============  ===========================================================
CLEAN           The data, not poisoned
CORRECTED       The corrected data, not poisoned. Dirty when demand scrub
                applies (9.3)
UE              The raw data, poisoned, unless a full write of the same
                residency is already merged (below). A patrol read repaired
                from the retained line cache takes the retained line
                instead (section 14.4)
POISON          The delivered data of 8.8, poisoned, unless a full write of
                the same residency is already merged (below). Not a new
                error
==============  ===========================================================

Bytes merged by partial writes before the fill keep the written values, and
the other bytes take the fill data. Poison is a property of the whole line.

Only a full write exempts a line from the poison of a fill or clears it. A
full write merged before a UE or POISON fill leaves the line not poisoned,
with the data of the full write, and a full write applied after the fill
clears the poison. Partial writes and atomics do neither, even when together
they cover every byte, so the outcome does not depend on when the fill lands. A dirty poisoned line is written back with the poison
pattern. A poisoned line that is not dirty is not written back, and a later
read of it decodes as before.

9.2 Requests on a poisoned line
-------------------------------

The outcome of each kind of request on a poisoned line, by UE mode
(MODE.UE_ERROR), is listed below. "As stored" is the line data held by the
engine: the fill data delivered by the decoder (8.8) with the writes of the
residency applied.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Request
     - POISON mode (UE_ERROR = 0)
     - ERROR mode (UE_ERROR = 1)
   * - AXI read beat
     - RRESP OKAY, RUSER 1, data as stored
     - RRESP SLVERR, RUSER 0, data undefined
   * - Atomic
     - Not performed, status POISON, old value as stored. The line is not
       made dirty.
     - Not performed, status SLVERR, old value as stored. The line is not
       made dirty.
   * - Partial write
     - Merged, the line stays poisoned and becomes dirty when a strobe is
       set, B OKAY
     - Same as POISON mode
   * - Full write
     - Line replaced and no longer poisoned, B OKAY
     - Same as POISON mode
   * - Scrub
     - No effect
     - No effect

Reads of a corrected line get the corrected data with RRESP OKAY and RUSER 0,
and atomics on it are performed normally.

9.3 Demand scrub and patrol scrub
---------------------------------

With MODE.DEMAND_SCRUB set (the reset value), a fill that is CORRECTED on an
unmarked device makes the line dirty, so that the corrected line is written
back when its residency ends. This holds for a lone AXI read too, that is a
read that finds its line absent and is alone in its residency. Its data is
returned at once, and the corrected line is still written back.

A lone read's corrected line goes to a free replay context or a free line
buffer of its pipeline. When neither is free as its fill leaves the decoder,
the line is held in the read's reorder buffer slot, which stays busy after
the R beat until the line has moved on. The line takes the next buffer that
its pipeline gives to a re-read (re-reads are served ahead of new misses),
and enters it from the slot without a read command. That entry of the line
sends no command, spends no credit, is no lookup of the retained line cache
and produces no error event, so the fill has one read command and one event.
Requests that meet the line meanwhile wait as for a line whose read is
outstanding (section 6.3). The line is then dirty and is written back by the
usual rules, once a write credit and a write-pending slot are held. In the
cycle in which the line is read from the slot, the pipeline's reorder buffer
reads no R beat, so an R beat of that pipeline can wait one cycle for each
such line.

A scrub request (kind SCRUB, from the patrol scrubber) makes the line dirty
when its residency's fill was CORRECTED on an unmarked device, whatever
DEMAND_SCRUB. It changes no data and has no response.

Corrections of a marked device never make a line dirty.

A patrol read whose fill is UE is repaired from the retained line cache when
the cache holds its line (section 14.4). Its line is then made dirty and
written back with the retained data.

9.4 Error events
----------------

Each fill that is CORRECTED on an unmarked device, and each fill that is UE,
produces one error event with the subchannel, the line, the device, the type,
the source and the ECC mode the fill was decoded under. In x8 mode the device
is the x8 device (section 16.2). A CLEAN fill, a POISON fill and a fill CORRECTED on the marked
device produce none. The source is patrol when the read was issued for a
scrub request, and demand otherwise. Events feed the error log
(section 9.7) and the interrupt (section 9.8).

9.5 Error event observation point
---------------------------------

Tests can observe the events on the ``err_*`` outputs of each ``snd_pipe``
(``<top>.u_pipe0.err_*`` and ``<top>.u_pipe1.err_*``), one event per cycle
at most, in fill order within the pipeline. The cycle in which ``err_valid``
is high is the event's cycle in sections 9.7 and 9.8. In either pipeline,
``err_valid`` is high in cycle d + 4 for a read data return in cycle d. The
signals are listed below.

==============  =====  ======================================================
Signal          Width  Meaning
==============  =====  ======================================================
``err_valid``   1      One event in this cycle
``err_line``    33     Subchannel line address
``err_status``  2      DEC_CORRECTED 1 or DEC_UE 2
``err_device``  4      Device 0 to 9 for DEC_CORRECTED, or x8 device 0 to 4
                       when ``err_x8`` is 1. Undefined for UE
``err_patrol``  1      1 for a patrol source, 0 for demand
``err_x8``      1      1 when the fill was decoded in x8 mode
==============  =====  ======================================================

9.6 Patrol scrubber
-------------------

The patrol scrubber walks a range of channel line indices (addr[39:6]) and
sends one scrub request at a time to the pipeline of the line. Bit 0 of the
index is addr[6], so consecutive lines go to alternate subchannels. Each
request enters its tracker as a request of kind SCRUB (sections 6.1 and 9.3).
The walk is set by PATROL_CTRL.ENABLE, the interval IVL in PATROL_IVL, and
BASE and LIMIT in PATROL_BASE and PATROL_LIM (section 10).

**Walk order.** The walk holds a position P, the index of its next request.
When a request for line L is raised, P becomes BASE if L >= LIMIT and L + 1
otherwise, and PATROL_PASSES is incremented if L >= LIMIT. The walk therefore
covers BASE to LIMIT and wraps to BASE. With LIMIT below BASE it scrubs BASE
alone. PATROL_PASSES saturates at 0xFFFFFFFF. PATROL_POS reads P, low half
first (section 10.3).

**Request interface.** The requests are seen in a testbench on the scrub
inputs of each pipeline, listed below for ``<top>.u_pipe0`` (subchannel 0)
and ``<top>.u_pipe1`` (subchannel 1). A request is presented with
``scrub_valid`` and holds its line until the cycle in which ``scrub_ready``
is high, which takes it. At most one request is presented at a time, to one
pipeline.

================  =====  =====================================================
Signal            Width  Meaning
================  =====  =====================================================
``scrub_valid``   1      A scrub request is presented
``scrub_ready``   1      The pipeline takes the request in this cycle
``scrub_line``    33     Subchannel line address, index bits 33:1
================  =====  =====================================================

**Timing.** An interval starts in each cycle in which a request is first
presented, and in each first cycle with ENABLE set after a cycle with it
clear. For a cycle r, S is the latest start at or before r. A request is
raised in cycle r when all of the following hold, and it is presented from
cycle r + 1:

* ENABLE is set in cycle r.
* r + 1 - S >= max(IVL, 1), with the IVL held in cycle r.
* No request waits at the end of cycle r: none is presented, or the one
  presented is taken in cycle r.

The rules give the following, with the register written in an access phase
in cycle c:

* In steady state, with the pipelines taking every request at once, one
  request is presented every max(IVL, 1) cycles. IVL 0 behaves as 1.
* Setting ENABLE when it was clear presents the first request in cycle
  c + 1 + max(IVL, 1), unless an earlier request still waits. The walk goes
  on from P.
* A request that waits for its pipeline holds the walk. The next request is
  raised in the cycle the waiting one is taken, at the earliest.
* A new IVL is used from cycle c + 1, counted from the same S. If it has
  already elapsed, the next request is raised in cycle c + 1.
* Clearing ENABLE raises no request from cycle c + 1 on. A request already
  presented stays presented until it is taken.
* A write with any PSTRB bit set to PATROL_BASE_LO, PATROL_BASE_HI,
  PATROL_LIM_LO or PATROL_LIM_HI restarts the walk. In cycle c + 1, P is the
  new BASE, so the first request raised in cycle c + 1 or later is for BASE.
  A request raised in cycle c or earlier keeps its line. A restart changes
  neither S nor PATROL_PASSES. A base or limit written as two halves restarts
  the walk twice, and the second restart takes the full value.

In an otherwise idle engine, a scrub request taken in cycle t is accepted by
its tracker (``acc_valid`` with kind SCRUB) in cycle t + 1.
Reset clears ENABLE, P and PATROL_PASSES and drops any presented request.

9.7 Error log
-------------

The error log counts every error event and keeps a record of each in a FIFO
of 16 records, which software reads through the registers. An event in cycle
e changes the counters, the FIFO and the interrupt status at the end of cycle
e, so the registers show it from cycle e + 1.

**Counters.** There is a 16-bit corrected-error counter for each device of
each subchannel (CE_COUNT, 20 counters) and a 16-bit uncorrectable-error
counter for each subchannel (UE_COUNT0 and UE_COUNT1). A CORRECTED event for
device d of subchannel s adds one to CE_COUNT of s and d when it was decoded
under the ECC mode held in MODE.ECC_X8 in the event's cycle. A CORRECTED event
of the other mode, which is a fill that entered the decoder before a mode
change, is logged but not counted (section 16.4). In x8 mode d is the x8
device, so counters 5 to 9 of a subchannel do not count. A UE event adds one
to UE_COUNT of its subchannel in either mode. The counters saturate at 0xFFFF and never
wrap. A write with any PSTRB bit set to a counter clears it, whatever
PWDATA. The clear acts first, so an event in the cycle of the clear leaves
the counter at 1.

**Records.** Each event appends one record to the FIFO when there is room.
In each cycle a pop (a write to LOG_POP) acts first and frees its entry,
then the events of the cycle are appended, subchannel 0 before subchannel 1.
When only one entry is free and both subchannels have an event, the record
of subchannel 0 is kept and that of subchannel 1 is lost. Each lost record
adds one to LOG_STATUS.OVERFLOW, which saturates at 0xFFFF. Lost records are
still counted in the counters and still set the interrupt status.

LOG_DATA0 and LOG_DATA1 show the oldest record (the head) while
LOG_STATUS.COUNT is above 0. With the FIFO empty both read 0, so
LOG_DATA1.VALID is 0. The fields of a record are listed below.

=========  ======  ========  =================================================
Register   Bits    Field     Meaning
=========  ======  ========  =================================================
LOG_DATA0  31:0    LINE_LO   Channel line index bits 31:0. Bit 0 is the
                             subchannel
LOG_DATA1  1:0     LINE_HI   Channel line index bits 33:32
LOG_DATA1  11:8    DEVICE    Corrected device, 0 to 9, or x8 device 0 to 4
                             when X8 is 1. 0 for a UE record
LOG_DATA1  16      UE        0 corrected, 1 uncorrectable
LOG_DATA1  17      PATROL    0 demand, 1 patrol (``err_patrol``)
LOG_DATA1  18      X8        ECC mode of the decode, 1 for x8 (``err_x8``)
LOG_DATA1  31      VALID     1 when a record is shown
=========  ======  ========  =================================================

The channel line index is {``err_line``, subchannel}. A write with any PSTRB
bit set to LOG_POP in cycle c removes the head, and LOG_DATA0 and LOG_DATA1
show the next record from cycle c + 1. A pop of an empty FIFO does nothing
and is not an error. The head changes only by a pop, or when a record arrives
in an empty FIFO, so software reads LOG_DATA1, then LOG_DATA0 if VALID is
set, then writes LOG_POP. A write with any PSTRB bit set to LOG_STATUS
clears OVERFLOW. The clear acts first, so records lost in the same cycle are
counted after it.

9.8 Interrupt
-------------

IRQ_STATUS holds two causes, set by events and cleared by software:

* CE_THRESHOLD (bit 0) is set by every counted CORRECTED event (section
  9.7) that leaves its counter at or above CE_THRESHOLD. An event that is not
  counted sets nothing. The counter value is the one after the
  event, saturated, and the threshold is the one held in the event's cycle.
  With CE_THRESHOLD 0 or 1 every corrected event sets it. Lowering the
  threshold sets nothing by itself, and the next corrected event on a device
  at or above the new threshold sets the bit.
* UE (bit 1) is set by every UE event.

A status bit set by an event in cycle e reads 1 from cycle e + 1. A write to
IRQ_STATUS with PSTRB[0] set clears each bit written as 1 from cycle c + 1.
A bit that is cleared and set by an event in the same cycle stays set.

``irq`` is high in every cycle in which a bit of IRQ_STATUS and the same bit
of IRQ_ENABLE are both set. It is a level, not a pulse. It rises in cycle
e + 1 after an event in cycle e that sets an enabled bit, and falls in cycle
c + 1 after a write in cycle c that clears the last enabled bit or masks it.
It is low during reset.

10 Registers
============

10.1 APB access
---------------

The registers are accessed through APB4 with zero wait states. PREADY is high
in every access phase, so a transfer completes in its first access cycle.
PRDATA and PSLVERR are valid in the access phase and PRDATA is 0 otherwise.
An address that is not a multiple of 4 is unmapped.

An access to an unmapped address completes with PSLVERR and PRDATA 0, and a
write to it has no effect. A write to a read-only register is ignored without
error. PSTRB is honoured per byte on writes and ignored on reads. Reserved
bits read as 0 and ignore writes.

A read returns the contents of the register in the cycle of its setup phase.
The contents change at the end of a cycle, so a read whose setup phase is in
cycle s shows every event, write and pop of cycles before s and none of cycle
s or later.

10.2 Register map
-----------------

The registers are listed below. Offsets are bytes, and every other offset is
unmapped. Access RW is read-write, RO read-only, W1C write one to clear, WC
cleared by a write (section 10.5), and WO write-only, reading as 0.

======  ==============  ======  ============  =================================
Offset  Name            Access  Reset         Contents
======  ==============  ======  ============  =================================
0x000   ID              RO      0x534E4401    Block identification
0x004   MODE            RW      0x00000004    Coalescing, UE mode, demand
                                              scrub, ECC mode
0x008   WB_DELAY        RW      0x00000040    Idle cycles before write-back
0x010   PATROL_CTRL     RW      0x00000000    Patrol enable
0x014   PATROL_IVL      RW      0x00001000    Cycles between scrub requests
0x018   PATROL_BASE_LO  RW      0x00000000    First line, index bits 31:0
0x01C   PATROL_BASE_HI  RW      0x00000000    First line, index bits 33:32
0x020   PATROL_LIM_LO   RW      0x00000000    Last line, index bits 31:0
0x024   PATROL_LIM_HI   RW      0x00000000    Last line, index bits 33:32
0x028   PATROL_POS_LO   RO      0x00000000    Next line, index bits 31:0
0x02C   PATROL_POS_HI   RO      0x00000000    Next line, index bits 33:32
0x030   PATROL_PASSES   WC      0x00000000    Completed passes
0x040   MARK0           RW      0x00000000    Device mark, subchannel 0
0x044   MARK1           RW      0x00000000    Device mark, subchannel 1
0x050   IRQ_STATUS      W1C     0x00000000    Interrupt causes
0x054   IRQ_ENABLE      RW      0x00000000    Interrupt enables
0x058   CE_THRESHOLD    RW      0x0000FFFF    Corrected-error threshold
0x060   LOG_STATUS      RO, WC  0x00000000    Records held, records lost
0x064   LOG_POP         WO      0x00000000    Removes the head record
0x068   LOG_DATA0       RO      0x00000000    Head record, line bits 31:0
0x06C   LOG_DATA1       RO      0x00000000    Head record, other fields
0x070   RETAIN_CTRL     RW      0x00000200    Retained line cache enable and
                                              hot threshold
0x074   RETAIN_LOOKUP0  RO      0x00000000    Cache lookups, subchannel 0
0x078   RETAIN_HIT0     RO      0x00000000    Cache hits, subchannel 0
0x07C   RETAIN_LOOKUP1  RO      0x00000000    Cache lookups, subchannel 1
0x080   RETAIN_HIT1     RO      0x00000000    Cache hits, subchannel 1
0x090   ADMIT_CTRL      RW      0x00004000    Admission limits enable, context
                                              yield count
0x094   ADMIT_QUERY     RW, RO  0x00000000    Count and effective class of one
                                              requester
0x0A0   ADMIT_LIMITn    RW      0x3FFFFFFF    Limits of class n at 0x0A0 + 4n,
                                              up to 0x0AC
0x0B0   ADMIT_COUNTn    RO      0x00000000    Outstanding atomics of class n at
                                              0x0B0 + 4n, up to 0x0BC
0x0C0   ADMIT_HELDn     WC      0x00000000    Cycles a request of class n was
                                              held, at 0x0C0 + 4n, up to 0x0CC
0x100   CE_COUNT        WC      0x00000000    Corrected errors, device d of
                                              subchannel s at 0x100 +
                                              4(10s + d), up to 0x14C
0x180   UE_COUNT0       WC      0x00000000    Uncorrectable errors,
                                              subchannel 0
0x184   UE_COUNT1       WC      0x00000000    Uncorrectable errors,
                                              subchannel 1
0x1C0   ADMIT_CLASSn    RW      0x00000000    Classes of requesters 16n to
                                              16n + 15 at 0x1C0 + 4n, up to
                                              0x1FC
======  ==============  ======  ============  =================================

10.3 Register fields
--------------------

The fields are listed below. All other bits are reserved. The fields of
LOG_DATA0 and LOG_DATA1 are in section 9.7.

==============  =======  ============  ======  =================================
Register        Bits     Field         Reset   Meaning
==============  =======  ============  ======  =================================
MODE            0        STRICT        0       0 folding, 1 strict (section
                                               11.1)
MODE            1        UE_ERROR      0       0 POISON mode, 1 ERROR mode (9.2)
MODE            2        DEMAND_SCRUB  1       Write back lines corrected on an
                                               unmarked device (9.3)
MODE            3        ECC_X8        0       0 x4 devices, 1 x8 devices, both
                                               subchannels (section 16)
WB_DELAY        15:0     DELAY         64      Idle cycles before a dirty idle
                                               line is written back (11.2)
PATROL_CTRL     0        ENABLE        0       Patrol walk on (9.6)
PATROL_IVL      23:0     IVL           4096    Cycles between scrub requests,
                                               0 acting as 1
PATROL_BASE_LO  31:0     BASE_LO       0       First channel line index of the
                                               walk, bits 31:0
PATROL_BASE_HI  1:0      BASE_HI       0       The same, bits 33:32
PATROL_LIM_LO   31:0     LIMIT_LO      0       Last channel line index of the
                                               walk, bits 31:0
PATROL_LIM_HI   1:0      LIMIT_HI      0       The same, bits 33:32
PATROL_POS_LO   31:0     POS_LO        0       Index of the next request, bits
                                               31:0
PATROL_POS_HI   1:0      POS_HI        0       Bits 33:32 of the index, as
                                               taken by the last read of
                                               PATROL_POS_LO
PATROL_PASSES   31:0     PASSES        0       Wraps of the walk, saturating
MARKn           3:0      DEVICE        0       Marked device, 0 to 9, a nibble
                                               in x8 mode (16.3)
MARKn           8        VALID         0       Mark in use. With DEVICE above 9
                                               it is treated as no mark
IRQ_STATUS      0        CE_THRESHOLD  0       A device counter reached
                                               CE_THRESHOLD (9.8)
IRQ_STATUS      1        UE            0       An uncorrectable error occurred
IRQ_ENABLE      1:0      ENABLE        0       Enables of the two causes, bit
                                               for bit
CE_THRESHOLD    15:0     THRESHOLD     0xFFFF  Corrected errors of one device
                                               that set CE_THRESHOLD
RETAIN_CTRL     0        ENABLE        0       Retained line cache on (14.5)
RETAIN_CTRL     15:8     MIN_OPS       2       Ops of a context turn that make
                                               a residency hot (14.3)
RETAIN_LOOKUPn  31:0     COUNT         0       Lookups, saturating (14.5)
RETAIN_HITn     31:0     COUNT         0       Hits, saturating (14.5)
ADMIT_CTRL      0        ENABLE        0       Admission limits on (17.1)
ADMIT_CTRL      14:8     YIELD_OPS     64      Ops after which a context yields
                                               to a waiting line, 0 acting as
                                               1 (17.7)
ADMIT_QUERY     7:0      REQUESTER     0       Requester to report
ADMIT_QUERY     9:8      CLASS         0       Effective class of REQUESTER,
                                               read only
ADMIT_QUERY     26:16    COUNT         0       Outstanding atomics of
                                               REQUESTER, read only
ADMIT_LIMITn    10:0     REQ           2047    Per requester of class n (17.1)
ADMIT_LIMITn    21:11    CLASS         2047    All requesters of class n
ADMIT_LIMITn    29:22    LINES         255     Tracker entries of class n per
                                               pipeline
ADMIT_COUNTn    10:0     COUNT         0       Outstanding atomics of class n
ADMIT_HELDn     31:0     CYCLES        0       Cycles in which the input
                                               register held a request of
                                               class n, saturating
ADMIT_CLASSn    2i+1:2i  CLASS_i       0       Class of requester 16n + i
LOG_STATUS      4:0      COUNT         0       Records held, 0 to 16
LOG_STATUS      31:16    OVERFLOW      0       Records lost, saturating
CE_COUNT        15:0     COUNT         0       Events counted, saturating
UE_COUNTn       15:0     COUNT         0       Events counted, saturating
==============  =======  ============  ======  =================================

A read of PATROL_POS_LO also takes bits 33:32 of the same index into
PATROL_POS_HI, in the cycle of its setup phase. Software reads PATROL_POS_LO
first and PATROL_POS_HI second, and the two halves then form one index even
while the walk crosses a multiple of 2^32 lines. PATROL_POS_HI reads 0 until
the first read of PATROL_POS_LO after reset.

10.4 When a write takes effect
------------------------------

A register written in an access phase in cycle c holds the new value from
cycle c+1. Each setting is then used at the point listed below, and queued
requests are never reordered by a change.

==============  =============================================================
Setting         Sampled
==============  =============================================================
STRICT          When a line enters a replay context, and every cycle for
                idle lines, which are written back while it is set
UE_ERROR        When an op issues from its context
DEMAND_SCRUB    When a fill leaves the decoder
WB_DELAY        Every cycle, for every idle line, from cycle c+1
MARKn           When a codeword enters the decoder
ECC_X8          When a codeword enters the decoder, and by the error log in
                the cycle of each event (section 16.4)
ENABLE, IVL     Every cycle, from cycle c+1 (section 9.6)
BASE, LIMIT     BASE at the restart in cycle c+1, LIMIT whenever a request
                is raised, from cycle c+1 (section 9.6)
CE_THRESHOLD    With each corrected event, for events from cycle c+1
IRQ_ENABLE      Every cycle, for ``irq`` from cycle c+1
RETAIN_CTRL     ENABLE at every lookup and every write into the cache,
                from cycle c+1. MIN_OPS when a context turn ends
ADMIT_CTRL      ENABLE for admission from cycle c+2, YIELD_OPS by every
                context from cycle c+1 (section 17.9)
ADMIT_LIMITn    REQ and CLASS for admission from cycle c+2, LINES by the
                trackers from cycle c+1
ADMIT_CLASSn    For the effective class of a requester with nothing
                outstanding, from cycle c+2
ADMIT_QUERY     REQUESTER from cycle c+1. CLASS and COUNT are those of the
                cycle of the read's setup phase
==============  =============================================================

A request whose port handshake comes after cycle c and that causes a new fill
sees the new value of every setting. A request in flight at cycle c, or one
that joins a line already in the engine, may see the old or the new value.
Data already decoded keeps the outcome of its fill until its residency ends.

10.5 Register actions
---------------------

Some writes act rather than store a value. Each acts on a write with at
least one PSTRB bit set, whatever PWDATA, except IRQ_STATUS, which acts on
the bits written as 1 when PSTRB[0] is set. A write with PSTRB 0 does
nothing. Each action happens at the end of the access cycle c, so its result
is seen from cycle c+1, and it acts before the error events and the walk of
cycle c. The actions are listed below.

==============  =============================================================
Register        Action of a write
==============  =============================================================
PATROL_BASE_*,  Restart the walk at BASE (section 9.6), besides storing the
PATROL_LIM_*    bytes written
PATROL_PASSES   Clear the pass count
IRQ_STATUS      Clear the status bits written as 1
LOG_STATUS      Clear OVERFLOW
LOG_POP         Remove the head record, if any
CE_COUNT,       Clear the counter
UE_COUNTn,
ADMIT_HELDn
==============  =============================================================

Reset returns every register to its reset value, clears every counter, empties
the record FIFO and clears the interrupt status.

11 Modes
========

11.1 Folding and strict
-----------------------

In folding mode (MODE.STRICT = 0, the reset value) all ops that queue behind
one fill replay back to back against that line and share its write-back.

In strict mode each line that enters a replay context executes at most one
queued op. When it retires, a dirty line is written back at once and a clean
line released. The next op of the line then waits for a new read. A line that
leaves a context in strict mode never stays idle in the engine, and the dirty
bit decides the write-back whatever the op was, so a line made dirty by a
merge, by a demand-scrub correction or by an earlier folded op is written
back.

Responses and DRAM content are the same in both modes. Only latency and the
number of DRAM operations differ.

11.2 Write-back of idle lines
-----------------------------

When a line's context ends with no request queued, a clean line is released. A
dirty line is written back at once in the cases below, and otherwise stays in
the engine as an idle line.

* WB_DELAY is 0, or MODE.STRICT is set.
* Few line buffers are free: fewer than 10 of the pipeline's 64 in the
  previous cycle. The count is taken a cycle late, and the mark covers the
  two buffers that can be allocated in one cycle, so the rule holds whenever
  fewer than 8 are free.
* Few tracker entries are free: fewer than 8 of the pipeline's 128 in the
  previous cycle. This keeps idle lines from holding off new misses.

An idle line is written back once it has had no request for WB_DELAY cycles,
or as soon as one of the cases above holds. A request for an idle line hits
it there, and a write to it merges at once and restarts the count. A
write-back also needs a free write-pending slot (section 6.3). Idle
write-backs are decided at most one every two cycles per pipeline. Once no
request is in flight, every dirty line of a pipeline sends its write command
within WB_DELAY + 32 + 2n cycles, with n the dirty lines of the pipeline,
counted from the later of the last response and the last read data return of
the subchannel. This holds provided write credits are held and a
write-pending slot is free for each line. This bound is for tests and is not
a target.

12 Performance
==============

12.1 Latency targets
--------------------

The latency targets of the requirements are listed below. R is the read
latency of the scheduler, from ``schN_rd_cmd_valid`` to the matching
``schN_rd_data_valid``. Targets assume ``amo_rsp_ready`` high.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Target
     - Requirement figure
     - Measured at the ports
   * - Integer atomic hit, otherwise idle engine
     - Responds within 6 cycles of acceptance
     - Handshake in cycle t, ``amo_rsp_valid`` by t+6. The line is in a
       replay context or in its line buffer.
   * - Folding, 64 requesters adding to one word
     - k-th queued integer op within k+8 cycles of the line's data
     - Data on ``schN_rd_data_valid`` in cycle d, k-th op's
       ``amo_rsp_valid`` by d+k+8 (k = 1, 2, ...)
   * - Dependent FP adds to one word
     - One every 3 cycles
     - Consecutive responses 3 cycles apart, the k-th by d+3k+8
   * - Decoder
     - Fixed 3 cycles, corrected or not
     - The latency from read data return to RVALID of a lone read is the
       same for CLEAN, CORRECTED, POISON and UE fills
   * - RMW throughput
     - 0.5 lines per cycle per pipeline, covering R = 120 under load
     - Section 12.4

The stage map of the hit is listed below, with t the handshake cycle. The
internal stages are described in the pipeline design chapter (Pipeline
Design, section Stage map).

=====  =====================================================================
Cycle  Step
=====  =====================================================================
t      Request handshake, decoded and registered toward its pipeline
t+1    At the pipeline input, accepted by the tracker (``acc_valid``)
t+2    Issue from the line's context (forwarded from the queue, or loaded
       from the buffer by a read started at acceptance)
t+3    ALU
t+4    Merge into the working line, response queued
t+5    ``rsp_valid`` at the pipeline output
t+6    ``amo_rsp_valid``
=====  =====================================================================

The stage map of folding is listed below, with d the cycle of the read data
return.

================  ==========================================================
Cycle             Step
================  ==========================================================
d                 Codeword into the decoder, context reserved
d+3               Line out of the decoder into its context, merged with
                  buffered write bytes
d+2+k             Issue of the k-th queued op
d+3+k             ALU and merge into the line, response queued (an FP add
                  is in the adder from d+3+k to d+6+k)
d+4+k             ``rsp_valid``
d+5+k             ``amo_rsp_valid``
================  ==========================================================

The k-th op of an uncontended line therefore responds 3 cycles inside the
target. The response of an
FP add is the old value and is queued in the same stage as that of an integer
op. A dependent FP add issues 3 cycles after the FP add ahead of it, because
the result is forwarded from the last FP stage to the first.

12.2 Worst-case latency of an accepted atomic
---------------------------------------------

Under contention the latency of an atomic in folding mode, from its
acceptance at the tracker (cycle a) to ``amo_rsp_valid``, is bounded as
follows, with ``amo_rsp_ready`` high and credits available::

    amo_rsp_valid <= T + (c + 1) + (k - 1) * P + 4 + 2f + (s - 1)

The terms are listed below.

======  =======================================================================
Term    Meaning
======  =======================================================================
T       Cycle the line is available to its context (table below)
c       Other contexts of the pipeline with ops ready, 0 to 3
k       Position of the op in its line's queue when the line becomes
        available (1 for the head)
s       Sources with responses waiting on the atomic response channel (the
        two pipelines and the DECERR path), 1 to 3
P       Issue period of the line: (c + 1) * s, or max((c + 1) * s, 3 + c)
        behind a dependent FP add
f       1 for an FP add, 0 for an integer op or CAS
======  =======================================================================

T depends on the state of the line at acceptance, as listed below. G_r and
G_w are the cycles a read or write command waits for credits, including the
waits of the commands queued ahead of it in the scheduler interface.

=========================  ===================================================
Line at acceptance         T
=========================  ===================================================
In a context, or buffered  a
with a context free
Read outstanding           d + 4, d the cycle of its read data return
Absent                     d + 4, with d <= a + 2 + G_r + R
Write-back decided         d + 4 of the re-read, with d <= (write
                           completion) + 4 + G_r + R, the write completion W
                           after the write command, and the write command
                           within 5 + G_w of the decision for an IDLE line or
                           3 + G_w for a context end
=========================  ===================================================

In strict mode a line executes one op per residency (section 11.1), so an op
waits one residency for each op of its line ahead of it whose residency has
not ended when the op is accepted. The bound holds with k = 1 and the T of
the op's own residency. Each residency ahead ends its context in a cycle x
no later than the bound of its op. The next residency then has the T of the
write-back decided row with the decision in cycle x when the line is dirty,
and d + 4 with d <= x + 4 + G_r + R when it is clean.

The re-read of a line whose write-back was decided with ops queued passes
the stages below, with e the cycle of its write completion on
``schN_wr_done_valid``, a read credit held and a line buffer free.

=====  =====================================================================
Cycle  Step
=====  =====================================================================
e      Completion matched to its write-pending slot, slot freed, entry in
       WB_WAIT on the slot to REREAD
e+1    REREAD pick, registered
e+2    Line buffer taken, read joins the read pick register, entry to FILL
e+3    Head read of the scheduler interface, read command register loaded
e+4    ``schN_rd_cmd_valid``
=====  =====================================================================

An IDLE line whose write-back is decided in cycle x has its buffer read at
x+1, the bank output registered at x+2 and the line in the encoder at x+3.
The encoder output loads the write command register at x+4, so the command
leaves at x+5. The buffer read waits while fills and loads take the read
port of its bank. A context end goes from the working line to the encoder
at x+1, so its command leaves at x+3. It waits while the encoder takes a
line from a buffer or no write-out slot is free, and the slots return as
write commands leave.

W is the write completion latency, from ``schN_wr_cmd_valid`` to the
matching ``schN_wr_done_valid``. With credits held (G_r = G_w = 0), the bound
in terms of R and W is listed below for each state of the line.

=========================  ===================================================
Line at acceptance         ``amo_rsp_valid`` no later than
=========================  ===================================================
In a context, or buffered  a + c + 5 + (k - 1) * P + 2f + (s - 1)
with a context free
Absent                     a + R + c + 11 + (k - 1) * P + 2f + (s - 1)
Write-back decided         a + R + W + c + 17 + (k - 1) * P + 2f + (s - 1)
=========================  ===================================================

The write-back row takes the decision at a - 1 at the latest, because an
accept refuses the write-back of its own line in the same cycle, and the
write command of an IDLE line, the later of the two. It also assumes a free
line buffer when the write completes.
The re-read waits for one like a miss, so the buffer waits of the paragraph
on acceptance below add to it. While all 128 write-pending slots of the
pipeline are busy, a dirty line whose ops are done keeps its context until
the next write completion frees a slot (section 6.3), and a line waiting
READY for that context waits as long in addition.

When no context is free the line waits READY. The READY lines of a
pipeline are loaded in entry order, whatever their class. A round-robin
pointer over the tracker entries picks the READY candidate, which is held
until a context loads it (or a hit loads its line), and the pointer moves
past an entry only when it picks that entry. The lines ahead of a READY line
are the candidate of the cycle in which it turns READY and the READY lines
that the pointer reaches before it. Each of them goes ahead at most once,
lines that turn READY after it while it waits included, because a line
loaded ahead of it lies behind the pointer until the waiting line is picked.
At most ENTRIES - 1 lines (127) are therefore ahead of a READY line, and
every free context loads the candidate. A context yields after YIELD_OPS
issued ops (64 after reset) while a line waits, and section 17.7 gives the
cycles that the lines ahead add to T. A line that yields with ops still
queued adds the same for each further YIELD_OPS of its ops. Cycles with
``amo_rsp_ready`` low add one each, as does each cycle in which a fill reads
the buffer bank of the READY candidate.

Between handshake and acceptance a request waits for the requests ahead of
it in its source at the same pipeline, at most 4 cycles each, because the
tracker takes its four sources round-robin. An atomic also waits for the class
turns of section 17.5. Acceptance also waits while the
pipeline lacks a resource the request needs: a pool slot (512), a tracker
entry (128), a line buffer (64) or, for writes and vector ops, a write data
store entry (128, of which vector ops hold at most 96, section 15.5). Each of these frees as other lines progress, within the bounds above.
A write-back needs a write-pending slot (128), which frees at a write
completion.

An AXI read beat follows the same bound up to its issue. Its R beat then
waits for the earlier beats of its ID and for RREADY. A write burst's B is
sent within 2 cycles of the acceptance of its last beat, after the earlier B
responses and BREADY.

12.3 Throughput
---------------

The throughput figures are listed below.

===============================  =============================================
Path                             Figure
===============================  =============================================
Tracker acceptance               1 request per cycle per pipeline
Replay issue                     1 op per cycle per pipeline
Atomic port                      1 request per cycle
Atomic response channel          1 response per cycle for the engine
AXI AR, AW, W, R, B              1 transfer per cycle each
Scheduler commands               1 read and 1 write per cycle per subchannel
Decoder, encoder                 1 codeword per cycle per pipeline
Line bandwidth                   64 bytes per cycle per pipeline,
                                 20.48 GB/s at 320 MHz
===============================  =============================================

12.4 Read-modify-write rate
---------------------------

The requirement is 0.5 read-modify-write lines per cycle per pipeline, which
covers a 120-cycle read latency under load. It is
measured with a stream of atomics, or of one partial write per line, to
distinct lines of one pipeline, with R = 120, W = 120, at least 64 read and
64 write credits granted, and the reset values of MODE and WB_DELAY. The rate
is the number of write commands per cycle in steady state.

The resources of a pipeline bound the rate as listed below.

================  ==========================  ================================
Resource          Held                        Bound on lines per cycle
================  ==========================  ================================
Line buffers      From acceptance until the   64 / (R + 5)
                  line enters a context
Tracker entries   From acceptance to the      128 / (R + 10), less the
                  write-back decision         entries held by lone reads
Write-pending     From the write-back         128 / (W + 5)
slots             decision to the write
                  completion
Read credits      One per read in flight      credits / R
Write credits     One per write in flight     credits / W
Reorder buffer    Lone reads, acceptance to   80 / (R + 8) for lone reads
                  R beat, or until a held
                  line moves on (9.3)
================  ==========================  ================================

The line buffers set the limit. A buffer is held for R + 5 cycles, from the
acceptance of its line to the cycle the line enters a context. The read
command is picked a cycle ahead of its issue and adds no cycle to this hold.
64 buffers held for R + 5 cycles give 0.512 lines per cycle at R = 120, so a
read latency above 123 cycles lowers the rate below 0.5. The entries and the
write-pending slots each carry about 1 line per cycle at R = W = 120. A lone AXI read takes no line buffer, but it holds a
tracker entry for about R + 4 cycles, so 0.5 reads and 0.5 RMW lines per
cycle together use nearly all 128 entries at R = 120. An idle dirty line
holds a tracker entry and a buffer for up to WB_DELAY cycles, and is written
back early under load by the rules of section 11.2.

13 Reset
========

The engine has one reset domain, and the APB registers and the scheduler
share it. ``rst_n`` is asserted asynchronously and released synchronously to
``clk``.

* While ``rst_n`` is low, every ready and valid output of ``snd_top`` is low,
  and ``irq`` is low. Data outputs are undefined while their valid is low.
* Each ready output is held low by a flop that reset clears and that is set
  at the first edge at which ``rst_n`` is sampled high. The ports in cycle 0
  (section 2.1) and after it are listed in the table below.
* Reset drops every request in flight without a response: atomics, AXI
  bursts whose R or B was not yet sent, queued ops and writes, and dirty
  lines not yet written to DRAM, whose updates are lost.
* The registers return to their reset values, and the engine holds no
  credits.
* DRAM contents survive. A line whose write command was sent before the reset
  holds its old or its new codeword.
* The scheduler resets with the engine. It drops every command from before
  the reset, sends no return for them, and grants its credits afresh.

The ports in the first cycles after reset are listed below. A request that a
master presents in cycle 0 is held, as the valid/ready rules require, and is
accepted in cycle 1 at the earliest.

========================  =======  ============================================
Port                      Cycle 0  From cycle 1
========================  =======  ============================================
``axi_awready``           Low      Rises in cycle 1, as every queue is empty
``axi_arready``           Low      Rises in cycle 1, as every queue is empty
``amo_req_ready``         Low      Rises in cycle 1, as every queue is empty
``amo_req_admit``         Ones     Ones, as the limits are off and every
                                   class intake is empty (section 17.10)
``axi_wready``            Low      Rises in the cycle after the first AW
                                   handshake, so in cycle 2 at the earliest
``apb_pready``            Low      Rises in cycle 1 and stays high. A setup
                                   phase in cycle 0 has its access phase in
                                   cycle 1, which completes without wait states
``apb_prdata``            0        As in section 10.1
``apb_pslverr``           Low      As in section 10.1
``axi_bvalid``            Low      Low until a write response is ready
``axi_rvalid``            Low      Low until a read beat is ready
``amo_rsp_valid``         Low      Low until an atomic response is ready
``schN_rd_cmd_valid``     Low      Low until the engine holds a read credit
                                   and has a read to send
``schN_wr_cmd_valid``     Low      Low until the engine holds a write credit
                                   and has a write to send
``schN_rd_credit``        Counted  A pulse in cycle 0 can be spent from cycle 1
``schN_wr_credit``        Counted  A pulse in cycle 0 can be spent from cycle 1
``schN_rd_data_valid``    Low      The scheduler sends no return for a command
                                   from before the reset
``schN_wr_done_valid``    Low      The same
``irq``                   Low      Low until an error event with its
                                   IRQ_ENABLE bit set
========================  =======  ============================================

A scheduler that did not reset with the engine could return read data for an
ID that a new line has since taken. That configuration is not supported.

14 Retained Line Cache
======================

14.1 Function
-------------

Each pipeline has a retained line cache of 16 lines beside its scheduler
interface. It keeps the codewords of recently hot lines after they leave their
tracker entries, so that the next read of such a line is served inside the
engine in a few cycles instead of going to DRAM. The cache is write-through.
Every codeword it holds is the codeword that DRAM holds for the line or, for a
line released clean, a codeword that decodes to the same data, so it never
holds the only copy of a line. A reset, a clear of the enable or a
replacement therefore loses nothing.

To the hazard tracker a read served by the cache is a DRAM read that returned
early. The residency rules of section 6.4 hold unchanged, with a residency
started by a read that the cache served. The cache is disabled after reset,
and while it is disabled the engine behaves as described in the sections
before this one.

14.2 Reads
----------

Every read command of the tracker is looked up in the cycle in which it would
be loaded into the read command register of its scheduler interface (the
lookup cycle). A read is served by the cache when all of the following hold
in its lookup cycle:

* RETAIN_CTRL.ENABLE is 1,
* the read is not a patrol read (section 9.6),
* the cache holds its line, and
* the entry holding the line is not written in the same cycle.

A served read spends no read credit and sends no read command. Its codeword
enters the decoder with the read's entry ID and goes through the same three
decode cycles as a read data return, with the same outcomes. The decoded line
then waits in its line buffer for a context, as a line does whose fill finds
no context free, and a lone AXI read's line goes to its reorder buffer slot.
Every other read, and every patrol read, is sent to the scheduler as in
section 7. A patrol read never changes the cache.

A patrol read is the first read of a tracker entry that a patrol scrub
request allocated. A scrub request that joins a line
already in the tracker causes no read, and a later read of the same entry
(after a write-back) is not a patrol read.

The cache reads an entry's codeword in the cycle after a served lookup and
never writes that entry in the same cycle. A lookup in the same cycle as a
write of its entry (section 14.3) is a miss, so the read is sent to the
scheduler. This is the one case where the outcome
of a lookup depends on timing inside the engine. Either outcome returns the
same data, because DRAM holds the codeword that the write puts in the cache,
or one that decodes to the same data.

A read whose line the cache holds is not served in the check cycle of a
patrol read (section 14.4), because the cache is read for the check in that
cycle. It stays at the head of the scheduler interface and is looked up again
in the next cycle, so each patrol read delays it by one cycle at most.

Scheduler read data returns cannot be held, so they keep the decoder input.
A served codeword that meets a read data return waits in the scheduler
interface. While a served codeword waits, no read command is sent to the
scheduler, so the number of DRAM reads outstanding can only fall. A served
codeword therefore waits at most one cycle for each DRAM read of its pipeline
outstanding in its lookup cycle, and at most 127 cycles.

With no read data return in the way and no patrol read checked while it
waits, an atomic that misses the tracker and whose line the cache holds
responds within 16 cycles of its acceptance at the tracker, with ``amo_rsp_ready`` high and no earlier read commands waiting in
the scheduler interface.

14.3 Writes and allocation
--------------------------

Every codeword that leaves the encoder is looked up in the cache. If the
cache holds its line, the entry is overwritten with the new codeword
(write-through), whatever the line's history. If the cache does not hold the
line, an entry is allocated for it only when its residency was hot. A
residency is hot when one of its turns in a replay context issued at least
RETAIN_CTRL.MIN_OPS requests other than scrub requests, or when a turn that
issued a request was ended by a yield (section 17.7) with requests of the
line still queued. The second rule holds whatever MIN_OPS, because such a
line lost its context to a waiting line and not for want of requests. A strict
end is not a yield. Every request that
issues from the context counts, a partial write whose merge a later full write
cancelled included. A write merged at once, into a line that is absent or
idle or into a line whose read is outstanding with no request waiting for
that read, issues from no context and does not count. A turn that issued
no request (the turn that writes back a lone read's correction) is never
hot, and a residency that never entered a context (a lone AXI read) is never
hot. With MIN_OPS of 0, every turn that issued a request is hot. An
allocation takes the invalid entry of lowest index, else the least recently
used entry. A lookup served from an entry and a write of an entry each count
as a use of that entry.

ENABLE is tested in the cycle of every write into the cache. While ENABLE is
0 nothing is written into the cache and no entry is valid, so a codeword that
leaves the encoder after ENABLE is cleared leaves nothing behind.

A hot residency that ends clean, with no request of the line queued and with
the line not poisoned, normally ends with no DRAM write (section 7.4). With
ENABLE set, the line is then also passed to the encoder as a retain write.
Its codeword goes into the cache only (written as above, allocating an entry
because the residency was hot), and no write-pending slot, write credit or
write command is used. The tracker entry is freed in the same cycle as
without the cache. A retain write enters the encoder in
the cycle after the context ends, and is dropped when a write-back enters the
encoder in that cycle, so it never delays a write-back and no bound of
section 12 changes. A clean line with requests still queued (strict mode) is
released and read again with no retain write, and a poisoned clean line is
never retained clean, because its poison may come from a transient error of
one read of good DRAM data.

The cache takes its writes in encoder order. A residency's write-back leaves
the encoder before the read of any later residency of the same line is looked
up, because that read is sent only after the write completes. A retain write
can reach the cache a cycle or two after a later read of its line is looked
up, but it carries the data that DRAM and any entry of the line already hold,
and it leaves the encoder ahead of any write-back of a later residency. A
full write that finds its line absent issues no read, and its own write-back
overwrites such a retain write in the cache before any read of the line is
looked up. A read
served from the cache therefore always returns the line as the engine last
wrote it.

14.4 Errors, poison and marks
-----------------------------

A codeword served from the cache is decoded like one returned by DRAM. A
line that DRAM would return poisoned (because it was written poisoned while
the cache held it) decodes as POISON from the cache too. Any other served
codeword decodes CLEAN, with or without a mark, and raises no error event.
A served read therefore shows no DRAM error.

A device fault in the DRAM copy of a retained line is seen only by a patrol
read, which always goes to DRAM, or by a read after the line has left the
cache. A patrol read that corrects such a line writes the corrected line back
as in section 9.3, which also updates the cache entry. A patrol read that
finds the line uncorrectable repairs it from the cache, as given below, when
the cache still holds the line.

**Check cycle.** The fill of every patrol read is checked against the cache
in its check cycle, two cycles after its read data return at the scheduler
port (``schN_rd_data_valid``), which is the cycle before the fill leaves the
decoder. The cache holds the line at the check when all of the following
hold in the check cycle, the rule of a lookup in section 14.2:

* RETAIN_CTRL.ENABLE is 1,
* a valid entry holds the line, and
* that entry is not written in the same cycle.

A line that was replaced, or an ENABLE that was cleared, in a cycle before
the check cycle is not held. An entry that is replaced in the check cycle
itself is not held either, as for a lookup. ENABLE written 0 in the check
cycle, and a replacement of the entry after the check cycle, do not stop the
repair, because the entry is read in the check cycle. A check is made whatever
the fill's status and is not a use of the entry (section 14.3).

**Repair.** A patrol read is repaired when its fill decodes UE and the cache
held its line at the check. The repaired fill differs from an unrepaired one
in the line only:

* The error event is produced as for any UE fill, with the patrol source
  (section 9.4), and is logged and counted as before.
* The line takes the data of the retained codeword in place of the raw data.
  It is not poisoned, unless the retained codeword was written poisoned, when
  it is poisoned with the data that a POISON decode of that codeword
  delivers (section 8.8).
* The line is dirty, so it is written back when its residency ends, by the
  rules of sections 7.4 and 11.2, with a write-pending slot, a write credit
  and a write command like any write-back. Its codeword is the retained one
  with the writes of the residency applied, and it updates the cache entry
  if the cache still holds the line.

Every request of the line accepted after the scrub request joins the patrol
read's residency or waits behind its write-back in the tracker (section
6.4), like any request to the same line. Reads and atomics of the residency
see the retained data, and those after it see the line as written back, from
the cache or from DRAM, until DRAM fails again. A patrol read whose fill is UE
and whose line was not held at the check is handled as in section 9.1, and
DRAM keeps the uncorrectable copy.

14.5 Enable, counters and reset
-------------------------------

RETAIN_CTRL.ENABLE written 0 in cycle c invalidates every entry at the end of
cycle c, so a lookup from cycle c+1 misses and no write from cycle c+1 enters
the cache. Served codewords whose lookup was in cycle c or earlier still
return. ENABLE written 1 starts the cache empty. MIN_OPS is sampled when a
context turn ends.

Each pipeline counts its lookups (RETAIN_LOOKUPn), the non-patrol reads looked
up while ENABLE was 1, and its hits (RETAIN_HITn), the reads served by the
cache. Both are 32-bit counters that saturate at 0xFFFFFFFF, are read-only,
and are cleared only by reset. A read counts in its lookup cycle and the
registers show it from the next cycle.

Reset clears every valid bit, and the registers return to their reset values,
which disable the cache.

14.6 Observation point
----------------------

Each pipeline shows its served reads as outputs of ``snd_pipe``, reached in a
testbench as ``<top>.u_pipe0.ret_*`` and ``<top>.u_pipe1.ret_*``. The signals
are listed below.

====================  =====  ==================================================
Signal                Width  Meaning
====================  =====  ==================================================
``ret_lookup_valid``  1      A non-patrol read is looked up with ENABLE set in
                             this cycle (its lookup cycle)
``ret_hit_valid``     1      The read looked up in this cycle is served by the
                             cache
``ret_line``          33     Subchannel line address of the read
``ret_id``            7      Entry ID of the read
``ret_repair_valid``  1      A patrol read is repaired (section 14.4). High in
                             the cycle of the read's UE event on ``err_*``,
                             whose ``err_line`` is its line
====================  =====  ==================================================

A residency whose read is served has no read command at the scheduler. A
testbench that predicts the status of a read from the errors injected by its
DRAM model takes a served read as CLEAN, or as POISON when the codeword last
written for the line was poisoned. It takes the line of a patrol read whose
UE event comes with ``ret_repair_valid`` as the line last written, poisoned
only when that line was written poisoned, and expects its write-back.

15 Vector Reduce Atomics
========================

15.1 Ops and operands
---------------------

A vector reduce atomic adds a 64-byte vector to a whole line, lane by lane,
in binary32 or bfloat16. It is an atomic like any other: one request on the
atomic channel, one place in the engine arrival order of its line and one
response with its tag. Its response carries no data. The two ops are listed
below.

=====  ==========  =========  ==============================================
Code   Op          Lanes      Lane i
=====  ==========  =========  ==============================================
11     VFADD32     16         Line bytes [4i+3:4i], binary32
12     VFADDBF16   32         Line bytes [2i+1:2i], bfloat16
=====  ==========  =========  ==============================================

Both are legal only with size code 6 (64 bytes) and an address with
addr[5:0] = 0. Op 11 or 12 with any other size, size 6 with any other op,
and op 11 or 12 with a nonzero addr[5:0] are illegal and answered with
DECERR and data 0 (section 4.2). Codes 13 to 15 stay illegal.

The operand is carried on four ports, each holding 16 line bytes in the byte
order of section 3.2, as listed below. Scalar ops ignore ``amo_req_operand2``
and ``amo_req_operand3``.

======================  ===============
Port                    Line bytes
======================  ===============
``amo_req_operand0``    0 to 15
``amo_req_operand1``    16 to 31
``amo_req_operand2``    32 to 47
``amo_req_operand3``    48 to 63
======================  ===============

15.2 Lane arithmetic
--------------------

Each lane becomes old + operand, rounded to nearest, ties to even, by the
rules of FADD in section 4.4: subnormal operands and results are kept, an
exact zero sum of values of opposite sign is +0.0, no exception flags are
returned, and any NaN result is the canonical quiet NaN, 0x7FC00000 for
binary32 and 0x7FC0 for bfloat16. A bfloat16 value has 1 sign, 8 exponent
and 7 fraction bits, with the exponent bias and special values of binary32.
A sum too large for the format rounds to infinity of its sign.

Adding -0.0 leaves a lane unchanged only when the lane is not a NaN. A lane
that holds a NaN of any sign or payload, quiet or signalling, or integer bits
that form one (0xFFFFFFFF, for example), becomes the canonical NaN whatever
is added to it.

15.3 Response, poison and dirty state
-------------------------------------

The response data of a vector op is 0. Its status is listed below.

=================================  ==========================================
Line                               Status and effect
=================================  ==========================================
Not poisoned                       OKAY. Every lane is written and the line
                                   is made dirty, even when no lane changes
Poisoned, UE mode POISON           POISON. The line is unchanged and its
                                   dirty state is not changed
Poisoned, UE mode ERROR            SLVERR, with the same effect
=================================  ==========================================

A fill that arrived corrected behaves as for any atomic (section 9.1).

15.4 Order
----------

A vector op takes its place in the engine arrival order of its line like
any atomic, and appears on the accept interface (section 6.2) as kind AMO
with its op and size, and its operand on ``acc_operand0`` to
``acc_operand3``. It covers every byte of its line, so every later request
of the line, scalar or vector, sees its result, and it sees the result of
every request ahead of it. For the full-write rule of section 6.3 it is an
atomic, so it ends a run of partial writes that a later full write cancels.
In strict mode it is executed on its own fill like any atomic (section
11.1). It counts as an issued request for RETAIN_CTRL.MIN_OPS (section 14.3).

15.5 Write data store limit
---------------------------

Each pipeline has a write data store of 128 entries, shared by queued
partial writes and vector ops. A vector op holds one entry from its
acceptance at the tracker until it retires, that is, until it is executed
or answered POISON or SLVERR. Vector ops may hold at most 96 entries of a
pipeline (VEC_STORE_MAX). A vector op that reaches the tracker while vector
ops hold 96 entries of its pipeline, or while no entry is free, waits at the
head of that pipeline's atomic source. The atomics behind it in the same
pipeline wait too, and once the atomic intake of that pipeline is full
``amo_req_ready`` falls, which holds back requests to both pipelines. The
vector op is presented to its tracker in one cycle, in which it is refused,
and the end of a context turn, the write-back and the re-read of its line
are not granted in that cycle. From the next cycle on the atomic source of
the pipeline is left out of arbitration, and the waiting op holds back
nothing that was accepted before it: the reads, write-backs and queued
requests of its line and of every other line go on, so the vector ops and
queued writes that hold entries retire.

The wait ends when the op can take an entry. At the limit, that is when a
vector op of the pipeline retires. The oldest vector op holding an entry was
accepted before the waiting one, so this wait is bounded by the worst-case
latency of that op (section 12.2, with f = 1 and one cycle added for its
operand read). With the store full it ends when any entry is returned, by a
vector op that retires or by a queued write that is merged, and the write
with the longest wait then bounds it. The limit leaves 32 entries that
vector ops never hold, so AXI partial writes are accepted beside vector ops
holding 96 entries without waiting for any vector op to retire.

15.6 Targets
------------

The figures of the vector reduce atomics are listed below, with R the read
latency of the scheduler. They assume ``amo_rsp_ready`` high and no
competing traffic unless stated. Every figure of section 12 and section 14
keeps its value when no vector op is sent.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Figure
   * - Vector op that hits a buffered line
     - Handshake in cycle t, ``amo_rsp_valid`` by t+9
   * - 64 requesters, one vector op each to one line, folding
     - Data on ``schN_rd_data_valid`` in cycle d, the k-th vector op's
       ``amo_rsp_valid`` by d+3k+8
   * - Dependent vector ops to one line
     - One retired every 3 cycles
   * - Four lines of one pipeline in contexts, vector ops queued on each
     - One vector op retired per cycle in that pipeline
   * - One vector op per line to distinct lines, R = W = 120
     - 0.5 lines per cycle per pipeline, each line buffer held at most 128
       cycles from its allocation to encoder capture
   * - AXI partial writes beside a hot line with vector ops holding 96
       entries
     - Accepted without waiting for a vector op to retire

16 ECC Mode for x8 RDIMMs
=========================

16.1 Geometry
-------------

An x8 RDIMM has five x8 devices per subchannel in place of ten x4 devices.
MODE.ECC_X8 (reset 0) selects the x8 geometry for both subchannels. In x8
mode, x8 device j (0 to 4) drives DQs [8j+7:8j] of every beat, which are the
DQs of x4 devices 2j (its low nibble) and 2j+1 (its high nibble). x8 devices
0 to 3 carry data and x8 device 4 the check symbols. Each data byte of the
line therefore lies in one x8 device.

The codeword layout of section 8.1 and the code of section 8.2 do not change.
Each x8 device gives two symbols, one per nibble, to every codeword. The
encoder's output does not depend on the mode, so a mode change needs no
rewrite of memory, and a line written under either mode is read under the
other. The poison pattern of section 8.5 serves both modes. A line poisoned
under either mode decodes as POISON, with the same data, under the other.

A symbol holds one nibble of two beats, so DQ q (0 to 3) of a nibble is bit q
of the nibble in both beats, which are symbol bits q and q+4. An error value
that lies on one DQ is one of the twelve values below (hexadecimal).

====  ==========
DQ q  Values
====  ==========
0     01, 10, 11
1     02, 20, 22
2     04, 40, 44
3     08, 80, 88
====  ==========

16.2 Decoding without a mark
----------------------------

Without a mark, x8 mode decodes by the rules of section 8.6 with one more
condition on rule 3. The rules, in order, are:

1. All codewords clean: CLEAN.
2. The poison signature in all eight codewords: POISON.
3. Two or more codewords are not clean, and every one of them points at the
   same position p: CORRECTED, with the device at p.
4. Exactly one codeword is not clean, it points at a position p, and its
   error value S0 is one of the twelve single-DQ values of section 16.1:
   CORRECTED, with the device at p.
5. Otherwise: UE.

The added condition is needed because one x8 device covers two positions. An
error on both nibbles of one x8 device in one beat gives one codeword two
symbol errors, which can point at a position of another device. With the
condition, a lone codeword is corrected only when its error looks like one
DQ, and a fault seen in two or more codewords must point at the same position
in each. The cases that still miscorrect are listed in section 16.6.

A CORRECTED line reports x8 device k/2 (integer division) for the x4 device k
that was corrected, both without and with a mark. The reported device is the
device of the error event, the error log record and the counter (section
16.4).

In x8 mode the decoder therefore corrects single-bit and single-DQ errors and
the faults of one nibble that are seen in two or more codewords, and it
detects the other faults of one x8 device, a whole failed x8 device among
them, except in the cases of section 16.6.

16.3 Marks
----------

Marks keep the meaning and rules of section 8.7 in both modes. MARKn.DEVICE
names a nibble, 0 to 9 in the x4 numbering, and the marked nibble is
corrected as an erasure. Any error on another nibble, the other nibble of the
same x8 device included, makes the line UE, and the poison signature under
the mark is still recognized. A mode change never moves a mark.

A whole x8 device is never marked. Its two erasures would use both check
symbols of every codeword, and neither a further error nor the poison
signature could then be seen, so a poisoned line would be returned as
corrected with wrong data. A failed x8 device is therefore detected and its
lines are poisoned. When only one nibble of an x8 device has failed, marking
that nibble corrects it and keeps the detection of every other error.

16.4 Mode changes, events and counters
--------------------------------------

A write of MODE.ECC_X8 in cycle c holds the new value from cycle c+1
(section 10.4). The decoder samples the mode when a codeword enters it, so a
fill already in the decoder finishes under the mode it entered with. A mode
write changes no mark, no counter, no record and no line held in the engine.
Data already decoded keeps its outcome until its residency ends.

Every error event carries the mode its fill was decoded under (``err_x8``,
section 9.5), and every record carries it in LOG_DATA1.X8 (section 9.7). A
CORRECTED event is counted in CE_COUNT, and can set the CE_THRESHOLD cause,
only when its mode equals MODE.ECC_X8 held in the event's cycle. An event
decoded under the old mode after a change is therefore logged with its mode,
but not counted and sets no interrupt cause. UE events are counted and set the
UE cause in either mode. Counters 5 to 9 of each subchannel do not count in
x8 mode.

Demand scrub, patrol scrub and the repair of a patrol UE from the retained
line cache (sections 9.3 and 14.4) follow their rules in both modes, with the
device read as the x8 device where an event names one. A poisoned line that
is not dirty is never retained (section 14.3) in either mode.

Reset clears MODE.ECC_X8 with the other registers, so the first fill after a
reset is decoded in x4 mode.

16.5 Targets
------------

Every figure of sections 12, 14 and 15 keeps its value in both modes. The
decoder adds exactly 3 cycles to every fill, CLEAN, CORRECTED, UE or POISON,
in both modes.

16.6 Miscorrection limits
-------------------------

An error on both nibbles of one x8 device gives a codeword two symbol errors,
which the code cannot tell from one symbol error at a third position. The
faults of one x8 device are therefore miscorrected in the three cases below
and in no other. In each case the line is CORRECTED on a nibble that has no
error and its data is wrong. In cases 1 and 2 the nibble is not marked, so
demand scrub writes the wrong data back.

1. Without a mark, exactly one codeword is not clean, both nibbles of the
   device are wrong in it, its S0 is a single-DQ value, and it points at a
   position of another x8 device. The error of one beat lies in one half of
   each symbol, so S0 is a single-DQ value whenever the two nibble errors
   differ in one bit. For example, 1 on x4 device 2 and 3 on x4 device 3 in
   one beat give S0 = 02, and the codeword points at x4 device 4.
2. Without a mark, two or more codewords are not clean, both nibbles are
   wrong in each of them, and all of them point at the same position of
   another x8 device. A device stuck at one value on a line whose eight
   codewords carry the same data gives the same error in every codeword, and
   is miscorrected whenever that error points at a position.
3. Under a mark on a nibble of another x8 device, at position pm, both
   nibbles are wrong in every codeword that is not clean, and the error of
   the high nibble (position ph) equals the error of the low nibble
   (position pl) times (alpha^pl + alpha^pm) / (alpha^ph + alpha^pm). Every
   codeword then passes the mark check, and the line is CORRECTED on the
   marked nibble.

Under a mark on a nibble of the faulty x8 device, no fault of that device is
miscorrected. No fault of one x8 device makes a poisoned line CLEAN or
CORRECTED, without a mark or under a mark on any nibble, and none makes a
line that is not poisoned decode as POISON.

The fraction of each fault class that is miscorrected is listed below, as
measured on lines that are not poisoned by ``python3
dv/tests/cases/sweep_x8_faults.py``. The script fails when a miscorrection
falls in none of the three cases. A class of every fault was enumerated in
full for each x8 device, and the other classes are samples of a fixed seed.
The fraction under a mark is taken over the eight nibbles of the other x8
devices. Where the fraction differs by device, it is given for x8 devices 0
to 4 in that order.

.. list-table::
   :header-rows: 1
   :widths: 34 18 8 20 20

   * - Fault of one x8 device
     - Faults per device
     - Case
     - Without a mark
     - Mark on another device
   * - One bit
     - 128, every fault
     - None
     - 0
     - 0
   * - One DQ, any pattern over the 16 beats
     - 524,280, every fault
     - None
     - 0
     - 0
   * - A DQ subset of one nibble in random beats
     - 30,000
     - None
     - 0
     - 0
   * - Both nibbles in one beat
     - 3,600, every fault
     - 1, 3
     - 2.67, 4.89, 5.33, 4.89 and 2.67%
     - 0.72, 1.28, 1.22, 1.17 and 0.67%
   * - Both nibbles in the two beats of one codeword
     - 520,200, every fault
     - 1, 3
     - 0.148%
     - 0.392%
   * - A DQ subset of both nibbles in beats of two or more codewords
     - 30,000
     - 2, 3
     - 1, 2, 2, 1 and 0 faults
     - 1, 2, 2, 1 and 0 faults of 240,000
   * - Random values on both nibbles in one to eight codewords
     - 30,000
     - 1, 2, 3
     - 10, 14, 4, 10 and 3 faults
     - 124, 120, 96, 120 and 109 faults of 240,000
   * - Whole device stuck at 0 or 1, the same data in every codeword
     - 131,072, every stored pair at both levels
     - 2, 3
     - 3.11%
     - 0.389%
   * - Whole device stuck at 0 or 1, random lines
     - 60,000
     - None
     - 0
     - 0

The same classes on poisoned lines, without a mark and under a mark on each
nibble, gave 73,110,400 decodes, every one POISON or UE.

17 Requester Admission Limits
=============================

17.1 Requesters and classes
---------------------------

Every atomic request carries the number of its requester on
``amo_req_src`` (0 to 255), as assigned by the home node to each core,
accelerator or I/O agent. The table ADMIT_CLASS gives each requester one of
four classes, 0 to 3. The requester and class under which a request is
counted travel with it through the engine to its response.

Each class c has three limits in ADMIT_LIMITc, listed below. All three
reset to their largest value, at which they never hold a request back, and
they act only while ADMIT_CTRL.ENABLE is set. ENABLE resets to 0, so after
reset the engine behaves as described in the sections before this one.

==========  ==================================================================
Limit       Bounds
==========  ==================================================================
REQ         Atomics outstanding for one requester of the class
CLASS       Atomics outstanding for all requesters of the class together
LINES       Tracker entries allocated by atomics of the class, per pipeline
==========  ==================================================================

A REQ or CLASS limit of 0 fences the requesters of the class off (section
17.4). AXI requests and scrub requests are never subject to these limits.

17.2 Counting
-------------

An atomic request, vector ops and DECERR requests included, is outstanding
from its admission (section 17.4) to its response handshake on ``amo_rsp``.
The engine keeps a count of outstanding requests for every requester and for
every class, engine-wide, whether or not ENABLE is set, so the limits start
from exact counts when they are enabled in mid-traffic. An admission raises
the count of its requester and of its class at the end of its cycle, and a
response handshake lowers the counts under which its request was admitted at
the end of its cycle. A fenced request is never counted, and its DECERR
response lowers nothing. At most one admission and one response happen in a
cycle. The engine holds fewer than 2,048 atomic requests at once, so the
11-bit counts never wrap or saturate.

Each requester has an effective class. In a cycle in which the count of
requester r is zero, its effective class is its ADMIT_CLASS entry of the
cycle before. While the count is above zero the effective class keeps its
value. A request is counted under the effective class of its requester in
the cycle of its admission. A class write therefore takes effect for a
requester only when it has nothing outstanding, and all the requests that a
requester has outstanding at one time are of one class.

17.3 Admit vector
-----------------

The output ``amo_req_admit`` has one bit per requester. Bit r is high in
cycle t when a request of requester r presented in cycle t would be admitted
without waiting. With e the effective class of r in cycle t, it is

    admit_r(t) = ROOM_e(t) and (not EN or (N_r(t) < REQ_e and N_e(t) < CLASS_e))

where N_r(t) and N_e(t) are the counts of requester r and class e at the
start of cycle t (every admission and response of cycle t-1 included), EN,
REQ_e and CLASS_e are the register values of cycle t-1, and ROOM_e(t) is high
when the class intake of e has a free place in both pipelines at the start
of cycle t (section 17.5). The bit counts every request already taken by the
port, so it is exact, not a hint. It says nothing about ``amo_req_ready``.

``amo_req_admit`` comes from flops, and the flops reset to all ones, which
matches the reset state of the limits. The bits therefore follow the rule
from cycle 0, in which every class intake is empty and ENABLE is 0.

17.4 Admission at the port
--------------------------

At a request handshake in cycle t the port captures bit ``amo_req_src`` of
``amo_req_admit``. Let e be the effective class of the requester in cycle t.
The request is treated as listed below.

==================================  ==========================================
Handshake in cycle t                Outcome
==================================  ==========================================
Admit bit high                      Admitted in cycle t, with no further
                                    check. A legal request enters the class
                                    intake e of its pipeline, an illegal one
                                    is answered DECERR (section 4.5). Counted
Admit bit low, ENABLE set and       Fenced. Answered DECERR, not counted, not
REQ_e or CLASS_e zero (values of    held
cycle t-1)
Admit bit low, not fenced           Held in the port's input register from
                                    cycle t+1
==================================  ==========================================

A held request is checked again in every cycle u from t+1 on, against its
requester's effective class e in cycle u. It is answered DECERR, not
counted, if it is fenced by the values of cycle u-1. Otherwise it is
admitted in cycle u when bit r of ``amo_req_admit`` is high in cycle u, as
if it were presented again. A fenced or illegal request also needs a place
in the DECERR queue, which is always free unless DECERR responses are held
back by ``amo_rsp_ready``. The request leaves the input register in the
cycle it is admitted or fenced.

``amo_req_ready`` is high in a cycle when the engine is out of reset (section
13), the input register is empty and the port's queues have room. It is low
from the cycle after a handshake with a low admit bit that is not fenced
until the cycle after the held request leaves. It comes from flops, so no
combinational path runs from the request inputs to it. A request taken with
its admit bit high never waits in the input register, so an upstream that
presents only requesters whose bits are high is never held back by the
traffic of another requester at the port. The admit bits of the other
requesters keep following the rule while a request is held.

The admission and its counter update sit in the handshake cycle, so no cycle
is added to any latency of section 12, 14 or 15. A request admitted with its
bit high in cycle t is in its pipeline's class intake in cycle t+1, as a
request of release 1.3 was in the pipeline's atomic intake.

17.5 Class intakes and order
----------------------------

Each pipeline has one atomic intake per class, of 4 places. A place of
class e in pipeline p is taken in the cycle a legal request of the class is
admitted for that pipeline, and given back in the second cycle after the
tracker accepts the request. ROOM_e(t) is high when class e holds fewer than
4 places in each pipeline at the start of cycle t. With one requester of a
class sending to one pipeline, four places sustain one request per cycle.

The atomic source of each tracker takes the class intakes round-robin. A
class whose head request is refused for a pool slot, a tracker entry, a
line buffer, a write data store entry, the vector store limit (section 15.5)
or its LINES limit (section 17.6) is left out of the pick until that
resource frees, and the other classes go on. The rule of section 15.5 for a
vector op at the store limit holds per class intake: the one refused
presentation, and from the next cycle on only the intake of the waiting op
left out, until it can take an entry. The round-robin pointer moves past the
class granted in a cycle, whether its head is accepted or refused, and a
class left out keeps its place, so a class whose head can go waits at most
one turn of each other class.

The order of requests is listed below. It adds to section 6.1.

* Requests of one class to one pipeline are accepted in handshake order.
* All the outstanding requests of one requester are of one class (section
  17.2), so a requester's requests to one pipeline keep their handshake
  order, across class writes too.
* Requests of different classes meet at the tracker in the order it accepts
  them, which is free, as between requests of different sources. The
  accept interface shows that order (section 17.11).

A request waits between handshake and acceptance for the requests ahead of
it in its class intake, each at most 4 cycles of class turns times 4
cycles of source turns, and for the resources its own class lacks.

17.6 Lines
----------

Each tracker entry records the class of the atomic that allocated it, until
the entry is freed. Entries allocated by AXI reads, AXI writes and scrub
requests belong to no class. Each pipeline counts the entries that each
class holds. With ENABLE set, an atomic that misses its tracker while its
class holds LINES entries of the pipeline is refused as for an exhausted
resource, and its class intake waits until an entry of its class is freed
in that pipeline, or the limit or ENABLE changes. An atomic that finds its
line write-pending allocates an entry that waits for the write completion
(section 6.3), so it counts against LINES and can be refused by it. An entry
keeps its class through the wait and the re-read until it is freed. A
request that joins an entry already held allocates nothing and is never
refused by LINES.

A LINES limit also bounds the line buffers that the misses of one class can
hold in a pipeline. With the LINES limits of all classes summing to at most
54, atomics alone never bring the free buffers of a pipeline below the 10
that trigger early write-backs of idle lines (section 11.2, the count of the
previous cycle against 8 and the two buffers that one cycle can allocate).

17.7 Context yield
------------------

A context that has issued YIELD_OPS ops (ADMIT_CTRL, reset 64) in its turn
while a READY line of its pipeline waits for a context ends its turn after
its ops retire, as in section 12.2. The field reads back as written. A value
of 0 acts as 1, so the smallest legal value is 1, which ends a turn after
each op while a line waits. The value is sampled in every cycle by every
context, and a turn that has already issued at least the new value of ops
ends at its next op boundary. YIELD_OPS acts whether or not ENABLE is set.

With Y the value in force, the bounds of section 12.2 become the following.
While a line waits, every turn of a context ends after at most Y issued ops
and their retirement, so each of the four contexts is freed at least once in
every Y·max(4s, 6) + 8 cycles, and each context freed loads the READY
candidate. A READY line with m lines ahead of it (section 12.2) is loaded by
the (m + 1)th load after it turns READY, which adds at most

    ceil((m + 1) / 4) · (Y·max(4s, 6) + 8)

cycles to T. The lines ahead can include the lines that were in contexts when
it turned READY, because a line that yields with ops queued turns READY again
and can lie nearer the pointer. So m is at most the number of other lines of
the pipeline that hold ops in some cycle of the wait. A line that finds a
context free at its acceptance waits none of these cycles. A line that yields
with ops still queued adds the same for each further Y of its ops. The term
max(4s, 6) is the issue period of one of four busy contexts, 6 when their ops
are dependent FP adds and the response channel is not shared. A small value shortens the wait of
a line for a context and lowers the rate of a hot line, whose ops then share
the contexts with every waiting line. A turn ended by a yield with ops of its
line still queued makes the residency hot for the retained line cache
(section 14.3), so a value below RETAIN_CTRL.MIN_OPS does not keep such a
line out of the cache.

17.8 What the limits isolate
----------------------------

The limits bound occupancy, not rate. REQ and CLASS bound the pool slots,
response queue places and intake places that the requests of a requester or
class can hold, and LINES bounds the tracker entries and line buffers that
their misses hold. The class intakes keep one class's wait for a resource
from holding back the atomics of another class. The tracker still shares its
acceptance between its four sources and the classes, and DRAM bandwidth is
the scheduler's, so a class at its limits still takes its share of both.
Lines that wait READY for a context are loaded in entry order whatever
their class, so a burst of fills of one class that finds every context busy
can still delay a buffered line of another class (Known Issues document,
section 6.3).

AXI traffic is not limited. The AXI channels carry no requester number, and
a held AXI transfer would hold every transfer behind it on the channel,
whoever sent it. The home node's AXI traffic is bounded in each pipeline by
the 80 reorder slots of its reads and the 128 write data store entries of
its queued writes.

Admitted atomics never wait for a pool slot when the CLASS limits of the
four classes sum to at most 304 and patrol scrub is off, because AXI reads
and writes then hold at most 80 + 128 slots of a pipeline. They never cause
an early write-back when, in addition, the LINES limits sum to at most 54
and AXI requests hold no line buffer.

17.9 Register writes with requests waiting and outstanding
----------------------------------------------------------

A write in the access phase of cycle c holds the new value from cycle c+1,
as every register does (section 10.4), and is in force for the admit bits
and for admission from cycle c+2. No write drops, recalls or reorders a
request that was admitted. The effect of each write is listed below.

=================  ===========================================================
Write              Effect
=================  ===========================================================
Lower REQ or       Admissions from cycle c+2 see the new limit. A count above
CLASS              it stays until responses bring it down, and never rises
                   meanwhile. A request taken in cycle c+1 with its bit high
                   is admitted and can take a count past the new limit by one
Raise REQ or       Admit bits rise from cycle c+2. A held request of the
CLASS              class is admitted from cycle c+2 when its bit is high
REQ or CLASS to 0  The class is fenced from cycle c+2. A held request of it
                   is answered DECERR, outstanding requests are answered as
                   usual
LINES              The tracker refuses by the new limit from cycle c+1, and a
                   class intake waiting for LINES is checked again
ENABLE set         Limits in force from cycle c+2, against the exact counts
ENABLE clear       Admit bits depend on intake room alone from cycle c+2. A
                   held request is admitted once its class intake has room
ADMIT_CLASS        Effective class of a requester with count 0 changes from
                   cycle c+2. A requester with requests outstanding keeps its
                   class until its count is 0
YIELD_OPS          Sampled by the contexts from cycle c+1
=================  ===========================================================

17.10 Reset
-----------

Reset clears every count and every held request, because every request in
the engine is dropped. The effective class of every requester is 0, as is
every ADMIT_CLASS entry, and the limits and ENABLE return to their reset
values. ``amo_req_admit`` is all ones during reset and in cycle 0. A request
presented in cycle 1 of a requester whose bit is high is admitted at its
handshake.

17.11 Observation points
------------------------

The port shows each admission and each fenced request on outputs of
``snd_amo_port``, reached in a testbench as ``<top>.u_amo_port.adm_*``. The
accept interface of each pipeline (section 6.2) gains the requester and
class of each accepted atomic. The room of the class intakes is an output of
``snd_admit``, reached as ``<top>.u_admit.room``. The signals are listed
below.

=================  =====  =====================================================
Signal             Width  Meaning
=================  =====  =====================================================
``adm_valid``      1      A request is admitted or fenced in this cycle
``adm_src``        8      Its requester
``adm_class``      2      The effective class under which it is admitted or
                          fenced
``adm_counted``    1      Admitted and counted (0 for a fenced request)
``adm_held``       1      It leaves the input register (0 for a request
                          admitted at its handshake)
``room``           4      ROOM_e(t) of each class e, bit e
``acc_src``        8      AMO: requester of the accepted atomic
``acc_class``      2      AMO: class under which it was admitted
=================  =====  =====================================================

17.12 Targets
-------------

The figures of the admission limits are listed below. The victims of each
case are 16 requesters of another class sending integer atomics to their own
buffered lines on both pipelines. The upstream presents only requesters
whose admit bits are high, AXI is idle and ``amo_rsp_ready`` is high. Every
target of sections 12, 14, 15 and 16 keeps its figure with ENABLE clear and
with ENABLE set at the reset values of the limits.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Figure
   * - Admission rule, while ENABLE is set
     - An admission raises only counts that are below the limits in force at
       its handshake, and a count above its limit never rises
   * - Aggressor keeping its REQ limit of 32 binary64 FADDs queued on one
       hot line of pipeline 0
     - Every victim atomic responds within 16 cycles of its presentation
   * - The same with vector ops and a CLASS limit above 96, so that
       vector ops hold VEC_STORE_MAX entries
     - Every victim atomic responds within 16 cycles of its presentation
   * - Aggressor sending atomics to distinct lines that miss, LINES 32
     - Every victim atomic responds within 16 cycles of its presentation,
       and no victim line is written back early
   * - Aggressor keeping ops queued on four hot lines of pipeline 0,
       YIELD_OPS 1
     - Every victim atomic within the bound of section 17.7 and within 64
       cycles of its presentation
