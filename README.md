# Soundings-AMO

Soundings-AMO is a memory-side atomic and partial-write engine for one DDR5
RDIMM channel. It sits between the home node of a coherent fabric and the DRAM
command scheduler, owns the channel's chipkill ECC, and is the single ordering
point for every request to a line. Atomics that hit a hot line are queued and
replayed against one copy of the line instead of being nacked.

The RTL is Verilog-2005 and runs on one clock, with a target of 320 MHz on
ASAP7. The testbenches are SystemVerilog.

This revision adds requester admission limits to release 1.3 and is not
a release. Each atomic request now carries a requester number, software
puts each of 256 requesters in one of four classes with limits on what the
requester, the class and the misses of the class may hold, and a registered
admit vector tells the upstream which requesters can send without waiting.
Each pipeline keeps one atomic intake per class, so a class that waits for
a resource no longer holds the others back, and a line waiting READY for a
context keeps its place until it is loaded. One of the four victim figures
of the feature is missed after two attempts. A lone read whose corrected
line finds no free context or buffer now keeps the line in its reorder
slot until a buffer is free, where it used to read the line again and
could lose the correction. The minimum port delays of the constraints now
follow their stated basis, and the layout, equivalence and gate-level runs
were repeated on this RTL with them. Open points are in the Known Issues
document.

Release 1.3 is tagged `v1.3`. It adds an ECC mode for x8 RDIMMs to
release 1.2: with `MODE.ECC_X8` set, the same codewords are decoded for
five x8 devices per subchannel, single-DQ and single-nibble faults are
corrected, the failure of a whole x8 device is detected and poisoned except
in the cases that the specification states, and the error log records the
mode and the x8 device of every event. The poison pattern is now one for
both modes, so a line written in either mode is read in the other. The
layout now also requires every pin within the slew and capacitance limits.

Release 1.2 (`v1.2`) added the vector reduce atomics VFADD32
and VFADDBF16 to release 1.1 (`v1.1`): 64-byte ops that add a vector to a
whole line, lane by lane, in binary32 or bfloat16, with their own adder per
pipeline and a limit on the write data store entries they may hold. A patrol
read that finds the DRAM copy of a retained line uncorrectable now takes the
retained line and writes it back. One figure of the vector plan is missed by
2 cycles, the hold of a line from allocation to encoder capture (Known
issues, at the end of this file).

Release 1.1 (`v1.1`) added the retained line cache to release 1.0 (`v1.0`),
registered the read command pick so that the whole engine meets 320 MHz by
the estimate of synthesis, and named the tracker's signals in whole words.

## Block diagram

```
        AXI4 slave              atomic request              APB4
            |                         |                       |
    +-------v--------+        +-------v-------+        +------v------+
    |   axi_front    |        |amo_port, admit|        |    regs     |---> irq
    | bursts, reorder|        | limits, route |        +--+-------^--+
    +---+--------^---+        +---+-------+---+           |cfg    |
        |beats   |lines           |       | DECERR    +---v----+  |
        |        |                |       |           |scrubber|  |
  +-----v--------+----------------v--+    |           +---+----+  |
  | snd_pipe, one per subchannel     |<---|---------------+       |
  |  intake, source arbiter          |    |           +-----------+--+
  |  hazard tracker (ordering point) |----|---------->|  error_log   |
  |  write-pending table             |    |  err_*    +--------------+
  |  op pool, line buffer            |    |
  |  replay sequencer, amo_alu,      |    |
  |  fp_add, merge                   |    |
  |  ecc_encoder, ecc_decoder        |    |
  |  sched_if (credits), retain_cache|    |
  +---+-------------------------+----+    |
      | atomic responses        | schN_* (640-bit codewords)
  +---v-------------------------|----v---+
  |        resp_return          |        |----> atomic response
  +-----------------------------|--------+
                                v
                     DRAM command scheduler
```

## Features

- AXI4 slave, 512-bit data, 8-bit IDs: INCR, WRAP and FIXED bursts of every
  size, full-line and strobed partial writes, per-ID read order through an
  80-slot reorder buffer per pipeline, RUSER poison flag.
- Atomic channel with 10-bit tags: SWAP, ADD, AND, OR, XOR, MIN, MAX, MINU,
  MAXU and CAS of 4, 8 and 16 bytes, FP32 and FP64 add rounded to nearest-even
  with RISC-V NaN rules, and the vector reduce ops VFADD32 and VFADDBF16,
  which add a 64-byte vector to a whole line in binary32 or bfloat16 lanes.
  Illegal requests are answered with DECERR.
- Two line pipelines (address bit 6), each with a 128-entry hazard tracker,
  a 128-slot write-pending table that holds a line from its write-back
  decision to its write completion, 64 line buffers, a 512-slot op pool with
  a 128-entry write data store, of which vector ops hold at most 96, and a
  replay sequencer with four contexts and a vector adder.
  Strict and folding coalescing modes.
- Chipkill ECC of eight RS(10,8) codewords per line over ten x4 devices, with
  the cross-check of the error location, device marking with erasure
  decoding, and a poison pattern that survives a failed device.
- An ECC mode for x8 RDIMMs (`MODE.ECC_X8`) on the same codewords: one-DQ
  errors and one-nibble faults are corrected, a line with a single bad
  codeword only when its error lies on one DQ, marks name a nibble in both
  modes, and a failed x8 device is detected and poisoned except in three
  stated miscorrection cases. Events, records and counters name the x8
  device, and each record carries its decode mode.
- Requester admission limits, off after reset (`ADMIT_CTRL.ENABLE`): an
  8-bit requester number on every atomic, a class of four for each of 256
  requesters, and per class the most atomics outstanding per requester and
  for the class, and the most tracker entries its misses hold in a
  pipeline. The registered 256-bit `amo_req_admit` says which requesters
  are admitted without waiting, a request taken with its bit low waits in
  the port's input register, and a request of a fenced requester or class
  is answered DECERR. One atomic intake per class in each pipeline, a class
  short of a resource passed over, counts, held cycles and a query per
  requester in registers, and the context yield count as a register field
  (`YIELD_OPS`, smallest value 1).
- Poisoned lines returned with RUSER set or answered with SLVERR, by mode.
- Demand scrub, and patrol scrub with a programmable interval and range.
  A corrected line is written back once, also when it arrives for a lone
  read while every context and buffer is held.
- Error log with per-device counters, a 16-entry record FIFO, a threshold
  interrupt, and an APB register file. A corrected event is counted only
  under the ECC mode it was decoded in. `sw/snd_regs.h` is the register header.
- A retained line cache of 16 lines per pipeline, off after reset, which
  keeps the codewords of recently hot lines, written through from the
  encoder, and serves later reads of them without a DRAM read, with lookup
  and hit counters. A patrol read that finds the DRAM copy of a retained
  line uncorrectable takes the retained line and writes it back.

The behaviour at the ports and registers is given in the Interface
Specification, and the microarchitecture in the Design document and the line
pipeline document, all in `doc/`.

## Measured results

The figures below were printed by the tests named, each run with
`make test TESTS=<name>` on the simulator at the fixed seed of its list line.
Targets are those of the requirements.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Integer atomic hit, handshake to response | 6 cycles | 6 cycles | `meas_hit_latency` |
| Hit beside 1 to 3 hot lines replaying | bound of the specification, section 12.2 | 2 cycles inside | `hit_while_hot` |
| k-th folded add of 64 on one word, from the line's data | k+8 cycles | 3 cycles inside k+8 | `meas_fold` |
| The same beside hot lines, reads and writes in both pipelines | bound of the specification, section 12.2 | 4 cycles inside (98 over k+8) | `fold_busy` |
| Dependent FP adds to one word | one every 3 cycles | one every 3.00 cycles | `meas_fadd_chain` |
| Lone read, scheduler data to RVALID, clean, corrected, UE and poison | same for all | 7 cycles for all | `meas_decoder` |
| RMW lines per cycle per pipeline, partial writes, R = W = 120 | 0.5 | 0.51 | `meas_rmw_pwrite`, `rmw_narrow_writes` |
| RMW lines per cycle per pipeline, integer atomics | 0.5 | 0.51 | `meas_rmw_amo` |
| RMW lines per cycle per pipeline, partial writes and atomics | 0.5 | 0.51 | `rmw_writes_amo` |
| RMW lines per cycle per pipeline, one FP add per line | 0.5 | 0.50 | `rmw_fadd` |
| RMW lines per cycle per pipeline, lone reads beside | 0.5 | 0.50 | `meas_rmw_reads`, `pipe_rmw_mixed` |
| Reads and RMW lines per cycle, one pipeline, 2:1 mix | none | 0.92 | `mixed_read_rmw` |
| AXI AR, AW, W and R transfers per cycle | none | 1.00 each | `meas_axi_ports` |
| 256 adds on 4 hot lines, folding against strict | none | 387 and 14,021 cycles | `meas_modes` |

The retained line cache adds the figures below. The first two are budgets of
its plan, stated in the Interface Specification, section 14.2.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Integer atomic that misses the tracker and is served by the cache, acceptance to `amo_rsp_valid` | 16 cycles | 12 cycles | `meas_retain_hit` |
| Served codeword behind back-to-back scheduler read returns | one cycle per DRAM read outstanding at its lookup | 32 cycles with 32 outstanding | `retain_return_wait` |
| DRAM reads of 16 hot lines per pipeline after their first, hit again after each write-back | 0 | 0 | `meas_retain_rate` |
| Lines per cycle per pipeline of those 16 hot lines at W = 120 | N / (W + 12) = 0.121, a budget | 0.117 | `meas_retain_rate` |
| RMW lines per cycle per pipeline, cache on and no hits: atomics, partial writes, lone reads beside | 0.5 | 0.504, 0.504, 0.500 | `pipe_rmw_amo_retain`, `pipe_rmw_pwrite_retain`, `pipe_rmw_mixed_retain` |
| RMW lines per cycle per pipeline, cache on and no hits: one FP add per line, lone reads beside, partial writes, R = W = 120 | 0.5 | 0.50, 0.50, 0.51 | `retain_rc3`, `retain_rc3_reads`, `retain_rc3_pwrite` |

The vector reduce atomics add the figures below, targets of the Interface
Specification, section 15.6. The figures at the ports are those of the
Test Plan, section 11.3.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Vector op that hits a buffered line, handshake to `amo_rsp_valid` | 9 cycles | 7 cycles | `meas_vec_hit` |
| k-th of 64 vector ops to one filling line, from the line's data | 3k + 8 cycles | 5 cycles inside | `meas_vec_fold` |
| Dependent vector ops to one line | one every 3 cycles | one every 3.00 cycles | `meas_vec_fold` |
| Four lines of one pipeline in contexts with vector ops queued | one op per cycle | 119 ops in 119 cycles | `meas_vec_contexts` |
| One vector op per line, R = W = 120, lines per cycle per pipeline | 0.5 | 0.50 at the ports, 0.504 at the pipeline | `meas_vec_rmw`, `pipe_vec_rmw` |
| Line hold in that run, allocation to encoder capture | 128 cycles | 130 to 137 cycles at the pipeline (missed), 129 to 136 from read command to write command | `pipe_vec_hold`, `meas_vec_rmw` |
| AXI partial writes beside a line with 97 vector ops queued | accepted before a vector op retires | last accepted 765 cycles before the first vector op is answered | `meas_vec_pwrite_beside` |

The ECC mode for x8 RDIMMs adds the figures below. The decoder's latency is
the requirements' target. The miscorrection fractions are the limits stated
in the Interface Specification, section 16.6, over every single-beat error
of both nibbles of an x8 device, and over every stuck value of a whole x8
device on a line of repeated data.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Lone read, scheduler data to RVALID, clean, corrected, UE and poison, x8 mode | same for all, as in x4 mode | 7 cycles for all, as in x4 mode | `meas_decoder_x8` |
| Single-beat errors of both nibbles of one x8 device, CORRECTED on another nibble | stated | 2.67, 4.89, 5.33, 4.89 and 2.67% for x8 devices 0 to 4 | `make ecc-sweep` |
| Whole x8 device stuck, line of repeated data, CORRECTED | stated | 3.11% | `make ecc-sweep` |
| Poisoned lines under every x8 fault class, without a mark and under each mark, decoded CLEAN or CORRECTED | 0 | 0 of 73,110,400 | `make ecc-sweep` |
| Corrected events of fills decoded before a mode write, counted | 0 | 0 of 8, the 18 of the mode in force counted | `x8_mode_offsets` |

The top-level measuring tests of the first table and `meas_retain_hit`,
`meas_vec_hit`, `meas_vec_fold` and `meas_vec_contexts` print the same
figures with `MODE.ECC_X8` set (`dv/lists/x8meas.list`), apart from the
3 cycles of the register write at their start. The other measuring tests
were not run in x8 mode.

The requester admission limits add the figures below, targets of the
Interface Specification, section 17.12. Victims are 16 requesters of
another class sending integer atomics to their own buffered lines on both
pipelines, behind an upstream that follows `amo_req_admit`, and each figure
is the worst victim latency from presentation to `amo_rsp_valid`.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Aggressor keeping its REQ limit of 32 binary64 FADDs queued on one hot line | 16 cycles | 7 cycles (16 with the limits off) | `admit_victims_fadd`, `admit_victims_fadd_off` |
| Aggressor's vector ops holding the 96 store entries of `VEC_STORE_MAX` | 16 cycles | 9 cycles | `admit_victims_vector` |
| Aggressor missing on distinct lines at LINES 32 | 16 cycles, no victim line written back early | 130 cycles, one victim line written back early (missed) | `admit_victims_misses` |
| Aggressor keeping ops queued on four hot lines, `YIELD_OPS` 1 | 64 cycles and the bound of section 17.7 | 30 cycles, 2 inside the bound (493 at `YIELD_OPS` 64) | `admit_victims_yield`, `admit_victims_yield_reset` |

The measuring tests of the tables above were run again with
`ADMIT_CTRL.ENABLE` set at the reset values of the limits
(`dv/lists/admitmeas.list`) and print the same figures as without it.
The strict run of `meas_modes` takes 14,021 cycles where release 1.3 took
14,025, because the upstream that follows `amo_req_admit` was added to the
top-level testbench as a process of its own, which changes the random
stream of every top-level test at its list seed (Known issues).
`meas_vec_contexts` has counted 119 ops in 119 cycles since the vector
operand read moved to the cycle in which a turn's first op lands from the
pool, before release 1.3, whose notes gave 120 in 120.

The random test `vec_limit` holds the vector store limit of 96 entries for
3,494 and 2,809 cycles in pipelines 0 and 1 among random traffic, and
`vec_limit_strict` for 35,869 and 30,482 cycles (3,645 and 3,646, and
39,457 and 24,412, in release 1.3, whose top-level random streams
differ).

The cache is off after reset, so the first table was measured with it off.
The pipeline tests of the hit latency, folding, dependent FP adds and the RMW
rates print the same cycles with the cache enabled and no hits
(`pipe_hit_latency_retain`, `pipe_fold_retain`, `pipe_fadd_chain_retain` and
the rate tests above).

`make coverage` measured 99.8% of the RTL's lines (1,829 of 1,833) and 99.7%
of its branches (1,194 of 1,197) over every test list, against 90%, and hit
all 163 cover points of the test plan, on the first revision of the
admission limits. That run exited 2 on three rows that failed in the
coverage build's random streams only, whose stimulus and bound were fixed
since.
`make formal` proves 117 properties in 19 tasks at reduced sizes, 116 of
them for every reachable state, among them the 17 of the admission unit at
4 requesters, and the AXI read order to a depth of 10 cycles.
`make mutants` runs 86 deliberate one-line faults, each on a copy of the
RTL: 75 are killed by their tests, 9 are proved equivalent, 2 are waived
and none is open (Mutant Table document). M22, M47, M80, M81 and M84 are
proved at reduced size. The figures add the runs of the five rows of the
admission limits' draw that were open and of the three rows of the
eleventh draw to the earlier runs, and the whole table was not run again.
M90 runs only once `rtl/mgmt/snd_regs_admit.v` is in the list of files
whose rows run, and was killed with the file added for its run.

Every unit meets 320 MHz at the ASAP7 slow corner on its own in synthesis
(`make synth-units`). The whole engine at full size, with the admission
limits and the held line, meets 320 MHz with 10 ps to spare by the
estimate of synthesis (`make synth`), 766,424 cells. The margin is below the 20 ps to 25 ps by
which the estimate has moved between runs of equal logic (Known issues). Figures and paths are in the Synthesis and Timing document
in `syn/`.

## Layout

The whole engine has 766,424 cells after synthesis, more than ten times the
40,000 cells up to which a block is laid out whole, so `make pnr` lays it out
at reduced sizes: 32 tracker entries, 32 line buffers, 64 pool slots,
16 store entries (12 of them for vector ops), 16 reorder slots and 32
write-pending slots per pipeline. Every unit and every datapath is kept, the
retained line caches at their full 16 lines and the vector adders at their
16 lanes. The table gives the runs of `make pnr` on the first revision
of this revision (commit 739d380), on the first revision with the
admission limits (commit 08547b3) and on the RTL of release 1.3 (commit
1f3d1a4), at 320 MHz, with slacks in picoseconds after routing and
extraction.

| Run | Cells | Core area | Utilization | WC setup | WC hold | BC setup | BC hold | Slew and load over limit | Unrouted nets | Router DRC |
|---|---|---|---|---|---|---|---|---|---|---|
| `make pnr`, 739d380 | 565,884 (136 macros) | 217,754 um2 | 42.5% | 522.6 | 38.9 | 1,340.0 | 12.2 | 0 | 0 | 0 |
| `make pnr`, 08547b3 | 557,982 (136 macros) | 216,270 um2 | 42.4% | 375.9 | 37.5 | 1,298.2 | 9.7 | 0 | 0 | 0 |
| `make pnr`, release 1.3 | 433,528 (136 macros) | 175,391 um2 | 42.6% | 222.1 | 46.0 | 1,255.9 | 11.9 | 0 | 0 | 0 |

The run of this revision passed every criterion of `make pnr` (Synthesis
and Timing document, section 6): every net routed with no router DRC
violation, setup and hold met at the slow (WC) and fast (BC) corners, with
minimum and maximum delays on every port, the hold slack of the ports at
least 46.8 ps (inputs) and 64.5 ps (outputs) at WC and 22.8 ps and 14.4 ps
at BC, and no pin above the slew or capacitance limit of the libraries at
either corner. Its layout step took about 25 minutes with 4 threads on a
machine of 2 cores. The two earlier runs passed every criterion that
`make pnr` had then, with minimum port delays of 50 ps at the inputs and
20 ps at the outputs, looser for hold than the present ones (Synthesis and
Timing document, section 2), and no report of the port hold slacks.

`make equiv` proved the routed netlists of the three layouts, and their
synthesized netlists, equal to their RTL at the same sizes, and each routed
netlist equal to its synthesized one. `make gate` ran nine tests on the
full-size netlist of synthesis of this revision from an unknown state,
among them `gate_admit` with the admission limits on, and all passed with
the netlist equal to an RTL copy in every compared cycle. On release 1.3
eight tests ran from an unknown state:
every control output was known through and after reset, and `rand_mixed`,
`err_correctable`, `reset_mid`, `vec_smoke`, a shortened `vec_rand_shared`
and a random x8 run with mode writes every 40 cycles passed against the
reference model, with the netlist equal to an RTL copy in every compared
cycle. These targets run outside CI.

## Building and testing

The test command is

```
make lint test ecc-sweep elab coverage formal mutants
```

`make lint` runs Verilator -Wall and slang on the simulation and synthesis
builds and checks the Verible format. `make test` checks the register header
against the RTL and runs every test listed in `dv/lists/`, or those named in
`TESTS`. With `SEEDS` (for example `SEEDS=101-120`) each test runs once on
every seed given instead of on its list seed. `make ecc-sweep` decodes every
fault class of one x8 device under the x8 rules and fails on a
miscorrection that the specification does not state. It needs the Python
packages galois and reedsolo, which `.ci/run` installs. `make elab` reads
the whole design in synthesis and refuses latches, combinational loops and
undriven or multiply driven nets. `make coverage` runs the test lists in
Verilator and fails below 90% of lines or branches or on a cover point of
the Test Plan that is not hit. It also runs `cycle_stamps` in the simulator
and fails when its cycle stamps differ from those of the Verilator run.
`make formal` runs the SymbiYosys proofs
of `dv/formal/`, listed in the Formal Proofs document. `make mutants` runs the mutant
table of deliberate one-line faults, each applied to a copy of the RTL
(Mutant Table document). CI (`.ci/run`) runs these seven targets.

Outside CI, `make synth` synthesizes the whole engine and `make synth-units`
each unit, `make pnr` lays out the reduced engine, `make equiv` proves its
netlists equal to the RTL, `make gate` runs the gate-level tests on the
netlist of `make synth`, and `make model` runs the protocol models of the
ordering protocol, the retained line cache with the repair of a line that
patrol finds uncorrectable, and the vector adds with the write data store
limit and the wait of the atomic source at it, and the class intakes of the
admission limits (Protocol Models document),
which need the Debian package `rumur`. `make equiv-release` synthesizes the hazard tracker and the
write-pending table from the RTL of a released revision (`RELEASE`, `v1.0` by
default) and proves each netlist equal to the same unit of the work tree.
With `RELEASE_SIZES='$(PNR_SIZES)'` both are read at the reduced sizes of
`make pnr`, where both proofs pass. At full size the write-pending table
passes and the proof of the tracker ends without an answer. The installed tools and which one runs each step are described in
the tools document in `tools/`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, include files and file lists (`snd_top.f`, `snd_syn.f`) |
| `model/` | protocol models of the per-line ordering protocol, the retained line cache and the vector adds |
| `dv/` | testbenches, bound checkers, reference model, test lists, test inputs |
| `doc/` | specification, design, review table, test plan, proofs, mutants, known issues |
| `syn/` | constraints and synthesis results |
| `sw/` | register header |
| `tools/` | commands of the installed EDA tools |

## Known issues

The Known Issues document in `doc/` holds, in short:

- victims of an aggressor class missing on distinct lines at its LINES
  limit answer within 130 cycles against 16, missed after two attempts,
  because the aggressor's fills wait READY ahead of their buffered lines
  and a context end whose save loses its bank to a fill writes its line
  back early;
- a class at its LINES limit waits for its own entries to be freed, for up
  to WB_DELAY cycles behind idle lines and for as long as AXI requests keep
  one of its lines busy;
- three READY tests (`ready_fair`, `ready_fair_ri`, `ready_class_fair`)
  no longer see a line wait for a context, which their own checks require,
  now that the READY candidate is held until it is loaded;
- the proof of the admission unit holds at 4 requesters only, and three
  mutants of its lines are proved at reduced size only;
- a held line with the retained line cache on, a reset while a line is held
  and the R-beat wait of a read-back cycle have no test, and `held_rand_writes`
  misses its own count of full pipelines in the coverage build's random
  stream;
- the upstream that follows `amo_req_admit` runs as a process of its own in
  the top-level testbench, so the top-level random streams differ from
  those of release 1.3;
- the whole engine meets 320 MHz by the estimate of synthesis with 10 ps to
  spare, where the estimate has moved 20 ps to 25 ps between runs of equal
  logic;
- the vector reduce ops hold a line 130 cycles from allocation to encoder
  capture against 128, 2 cycles over the plan before the line reaches its
  context, as an integer op does (129);
- in x8 mode, the miscorrection cases that the specification states for
  faults of both nibbles of one x8 device, among them the failing case of
  the review that led to the single-DQ rule, and counters that keep the
  counts of the old geometry after a mode change;
- the fault sweep of the x8 mode samples some of its classes, the random x8
  tests draw no miscorrecting fault, and the proof of the record's mode
  covers a record that arrives in an empty log only;
- in the specification's worst-case latency, the cycles from a write-back
  decision to its write command are not checked at the ports;
- layout and equivalence cover the engine at reduced sizes, and gate-level
  simulation runs the netlist of synthesis without delays;
- the renamed hazard tracker is proved equal to release 1.0 by the make
  target at reduced size only, and at full size by a run outside it;
- the reduced engine is simulated outside any make target;
- the cycle stamps of the two simulators are compared on one directed test,
  because their random streams differ, and not in the unit testbenches;
- mutant M22 is proved equivalent at reduced size only, and the protocol
  models hold the retained line cache and the vector adds at cut-down sizes
  only;
- the proof of the retained line cache runs at 4 entries, four of its
  cover points are inferred at the ports, and the random test of the
  repair from the cache checks every repair it sees but cannot tell a patrol
  read of a held line that was not repaired;
- mutant M47, like M22, is proved equivalent at reduced size only, M48 and
  M55 are waived, and the proof of M62 rests on an assumption asserted in
  simulation only;
- limits stated in the specification: poison against proportional errors,
  the buffer margin above a 123-cycle read, write-backs without credits, the
  wait with every write-pending slot busy, device faults under a retained
  line, and retain writes that a write-back displaces.
