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
(Interface) and the Soundings-AMO Design chapter (Design).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A dirty idle line starts its write-back, and its codeword waits for a
       write credit while the line still counts as resident. An ADD hits the
       line and is answered, then the old codeword is written and the entry
       freed. The ADD is lost.
     - high
     - The entry enters WB_WAIT when the write-back is decided. Later
       requests queue and replay on a new read after the write completes
       (Design 3.5 and 4.3, Interface 6.3).
     - Not yet written. Needs ops at every cycle offset around a write-back
       with write credits withheld.
   * - DR-2
     - The sequencer releases a clean line in the same cycle as the tracker
       queues an atomic to it. The atomic is never answered and its pool
       slot leaks.
     - high
     - Only the tracker changes entry state. Release and write-back are
       requests that it grants only without a same-cycle accept for the line
       (Design 3.2).
     - Not yet written. Needs an atomic swept cycle by cycle against the last
       op of a clean line, and the protocol model.
   * - DR-3
     - A context ends while an FP add is in its three stages. The next line
       is loaded into the working register and the FP result is merged into
       it.
     - high
     - A context ends only after all its ops retire, and FP results carry
       their context (Design 5.2, 5.3).
     - Not yet written. Needs an FP add as the last op of a line while
       another line is READY, and a checker that results land in their own
       context.
   * - DR-4
     - In strict mode a line made dirty by a folded ADD, an immediate merge
       or a demand-scrub correction gets a turn for a read and is released
       without a write-back.
     - high
     - Strict mode decides on the line's dirty bit, not on the op
       (Interface 11.1).
     - Not yet written. Needs a change from folding to strict with a dirty
       idle line, a partial write then a read in strict mode, and a corrected
       fill then a read.
   * - DR-5
     - The engine resets and the scheduler does not. Read data for an old
       command returns under an entry ID that a new line has taken, and
       fills it with another line's data. Credits are lost for good.
     - high
     - The scheduler shares the engine's reset, drops every earlier command
       and grants its credits afresh (Interface 13).
     - Not yet written. Needs a reset in mid-traffic with reads and writes
       outstanding, then an access in the first cycle after reset.
   * - DR-6
     - Two partial writes together cover a line whose fill is uncorrectable.
       If both merge before the fill the line ends clean, if the fill lands
       between them it ends poisoned. One arrival order gives two outcomes.
     - medium
     - Only a full write keeps fill poison off a line or clears it
       (Interface 9.1).
     - Not yet written. Needs both timings with the same arrival order.
   * - DR-7
     - Immediate merges, fills and saves share one write port of the line
       buffer. Narrow writes need 1.5 buffer writes per line, which caps a
       pipeline at a third of a line per cycle.
     - high
     - Fills go straight into contexts, write-backs encode from the context,
       and the buffer has two banks by index parity (Design 3.3, 6).
     - Not yet written. Needs the 0.5 lines per cycle measurement with
       narrow partial writes and with atomics.
   * - DR-8
     - Buffer hold from allocation to release adds up to 129 to 132 cycles
       at a 120-cycle read, more than the 128 that 64 buffers allow at 0.5
       lines per cycle.
     - high
     - Fills go straight into contexts, and the buffer is released at the
       encoder's capture instead of at write completion. DR-15 later moved
       the release to the line's entry into a context.
     - Not yet written. Needs the throughput measurement at a fixed
       120-cycle read, with buffer hold recorded.
   * - DR-9
     - Every read miss holds a buffer for about 126 cycles, so a 2:1 mix of
       reads and writes runs out of buffers below the pipeline's line rate.
     - medium
     - A lone read takes no buffer. Its fill goes to its reorder buffer
       slot, 80 per pipeline (Design 4.2, Interface 12.4).
     - Not yet written. Needs a mixed read and RMW throughput measurement.
   * - DR-10
     - A hit waits behind another line's 32-op turn, about 41 cycles, so
       the 6-cycle hit holds only when the sequencer is idle.
     - high
     - Four contexts issue round-robin at one op per cycle, so a hit waits
       at most three issue cycles behind other lines. The worst case under
       contention is stated (Interface 12.2).
     - Not yet written. Needs hit latency alone and with a hot line
       replaying in the same pipeline.
   * - DR-11
     - With a 32-op turn limit, op 33 of 64 folded adds waits for another
       line's turn and misses k+8.
     - medium
     - No turn limit while contexts are free. A context yields after 64 ops
       only while a READY line waits. The bound with both pipelines
       replaying is stated (Interface 12.2).
     - Not yet written. Needs folding with 64 requesters and unrelated
       traffic in the same pipeline.
   * - DR-12
     - Writes queued behind fills hold a 32-entry write data store for about
       126 cycles. Queued writes are capped at a quarter per cycle, and a
       full store stalls atomics and reads as well.
     - medium
     - The store has 64 entries per pipeline, and a full store holds back
       only the AXI write source (Design 3.1, 6).
     - Not yet written. Needs the store kept full while atomics keep
       flowing.

2 Second Review
===============

A second pass over the fixed architecture found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - With the same poison constant K in all eight codewords (S0 = K,
       S1 = 0), one device error repeated in every codeword, of value
       K/(1 + alpha) on device 8, makes every codeword point at device 9.
       The decoder returns the poisoned line as corrected, and the poison is
       lost. With K_j per codeword but the pattern on devices 8 and 9 only,
       a poisoned line of zeros read with device 8 stuck at 0 still decodes
       as CORRECTED on device 9, because the stuck device returns exactly
       its unpoisoned symbol (device 9 stuck likewise shows as device 8).
     - high
     - Each codeword has its own constant K_j = alpha^j + alpha^(j+1), so no
       error that repeats one value on one device can make all eight
       codewords point at one position. The pattern is carried as three
       shares on devices 0, 8 and 9, chosen so that losing any one share,
       or any stuck DQs on a line of repeated data, never leaves a
       correctable line, and the decoder removes the device 0 share from
       the data of a poisoned line (Interface 8.5).
     - Top-level tests ``poison_uniform`` (every uniform value on every
       device) and ``poison_stuck_marked`` (stuck DQs, then errors under a
       mark on each device). ECC vector classes poison_uniform,
       poison_uniform_marked, poison_review, poison_share_lost,
       poison_stuck and poison_stuck_marked (every DQ subset of every device
       stuck at 0 and at 1 on poisoned lines of zeros, ones and repeated
       data, with and without a mark). The vector generator also checks the
       shares against every mark and every repeated line.
   * - DR-14
     - A line read by a lone AXI read was never repaired by demand scrub,
       because its fill went straight to the reorder buffer and the entry
       was freed. The correctable error stays in DRAM, where a second error
       can make it uncorrectable.
     - medium
     - The read data is returned at once and the corrected line is still
       written back (Interface 9.3, Design 3.3).
     - Not yet written. Needs a lone read of a line with a single-device
       error, checking the response and the codeword written.
   * - DR-15
     - The buffer budget left out pipeline stages. With one FP add per line
       at a 120-cycle read, a buffer is held about 130 cycles, and 64 / 130
       = 0.49 lines per cycle misses the 0.5 target.
     - high
     - A line's buffer is released when the line enters a context, so the
       hold is about 125 cycles (Design 3.3 and 5.3, Interface 12.4).
     - Not yet written. Needs the throughput measurement with one FP add per
       line at a 120-cycle read.

3 Protocol Model Findings
=========================

The findings of the protocol models are listed in the Protocol Models
chapter until they are entered in this table.
