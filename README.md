# Soundings-AMO

Soundings-AMO is a memory-side atomic and partial-write engine for one DDR5
RDIMM channel. It sits between the home node of a coherent fabric and the DRAM
command scheduler, owns the channel's chipkill ECC, and is the single ordering
point for every request to a line. Atomics that hit a hot line are queued and
replayed against one copy of the line instead of being nacked.

The RTL is Verilog-2005 and runs on one clock, with a target of 320 MHz on
ASAP7. The testbenches are SystemVerilog.

## Block diagram

```
        AXI4 slave              atomic request              APB4
            |                         |                       |
    +-------v--------+        +-------v-------+        +------v------+
    |   axi_front    |        |   amo_port    |        |    regs     |---> irq
    | bursts, reorder|        | decode, route |        +--+-------^--+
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
  |  sched_if (credits)              |    |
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
  with RISC-V NaN rules. Illegal requests are answered with DECERR.
- Two line pipelines (address bit 6), each with a 128-entry hazard tracker,
  a 128-slot write-pending table that holds a line from its write-back
  decision to its write completion, 64 line buffers, a 512-slot op pool with
  a 64-entry write data store and a replay sequencer with four contexts.
  Strict and folding coalescing modes.
- Chipkill ECC of eight RS(10,8) codewords per line over ten x4 devices, with
  the cross-check of the error location, device marking with erasure
  decoding, and a poison pattern that survives a failed device.
- Poisoned lines returned with RUSER set or answered with SLVERR, by mode.
- Demand scrub, and patrol scrub with a programmable interval and range.
- Error log with per-device counters, a 16-entry record FIFO, a threshold
  interrupt, and an APB register file. `sw/snd_regs.h` is the register header.

The specification is `doc/interface.rst`; the microarchitecture is in
`doc/design.rst` and `doc/design_pipeline.rst`.

## Measured results

The figures below were printed by the tests named, each run with
`make test TESTS=<name>` on the simulator at the fixed seed of its list line.
Targets are those of the requirements.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Integer atomic hit, handshake to response | 6 cycles | 6 cycles | `meas_hit_latency` |
| Hit beside 1 to 3 hot lines replaying | bound of the specification, section 12.2 | 2 cycles inside | `hit_while_hot` |
| k-th folded add of 64 on one word, from the line's data | k+8 cycles | 3 cycles inside k+8 | `meas_fold` |
| The same beside hot lines, reads and writes in both pipelines | bound of the specification, section 12.2 | 4 cycles inside (100 over k+8) | `fold_busy` |
| Dependent FP adds to one word | one every 3 cycles | one every 3.00 cycles | `meas_fadd_chain` |
| Lone read, scheduler data to RVALID, clean, corrected, UE and poison | same for all | 7 cycles for all | `meas_decoder` |
| RMW lines per cycle per pipeline, partial writes, R = W = 120 | 0.5 | 0.51 | `meas_rmw_pwrite`, `rmw_narrow_writes` |
| RMW lines per cycle per pipeline, integer atomics | 0.5 | 0.51 | `meas_rmw_amo` |
| RMW lines per cycle per pipeline, partial writes and atomics | 0.5 | 0.51 | `rmw_writes_amo` |
| RMW lines per cycle per pipeline, one FP add per line | 0.5 | 0.50 | `rmw_fadd` |
| RMW lines per cycle per pipeline, lone reads beside | 0.5 | 0.50 | `meas_rmw_reads`, `pipe_rmw_mixed` |
| Reads and RMW lines per cycle, one pipeline, 2:1 mix | none | 0.92 | `mixed_read_rmw` |
| AXI AR, AW, W and R transfers per cycle | none | 1.00 each | `meas_axi_ports` |
| 256 adds on 4 hot lines, folding against strict | none | 387 and 14,026 cycles | `meas_modes` |

`make coverage` measured 99.8% of the RTL's lines (1,322 of 1,324) and 99.8%
of its branches (921 of 923) over every test list, against 90%, and hit all
96 cover points of the test plan.
`make formal` proves 65 properties in 15 tasks at reduced sizes, 64 of them
for every reachable state and the AXI read order to a depth of 10 cycles.
`make mutants` runs 30 deliberate one-line faults, each on a copy of the
RTL: 28 are killed by their tests and 2 are proved equivalent, none waived.

Every unit meets 320 MHz at the ASAP7 slow corner on its own in synthesis
(`make synth-units`). The whole engine misses by 216 ps by the estimate of
synthesis (`make synth`). Figures and paths are in `syn/README.rst`. Layout,
equivalence and gate-level simulation have not been run.

## Building and testing

The test command is

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator -Wall and slang on the simulation and synthesis
builds and checks the Verible format. `make test` checks the register header
against the RTL and runs every test listed in `dv/lists/`. `make elab` reads
the whole design in synthesis and refuses latches, combinational loops and
undriven or multiply driven nets. `make coverage` runs the test lists in
Verilator and fails below 90% of lines or branches or on a cover point of
`doc/test_plan.rst` that is not hit. `make formal` runs the SymbiYosys proofs
of `dv/formal/`, listed in `doc/formal.rst`. `make mutants` runs the mutant
table of deliberate one-line faults, each applied to a copy of the RTL
(`doc/mutants.rst`). CI (`.ci/run`) runs these six targets.

Outside CI, `make synth` synthesizes the whole engine and `make synth-units`
each unit, and `make model` runs the protocol models of the ordering protocol
(`doc/protocol_models.rst`), which need the Debian package `rumur`. The
installed tools and which one runs each step are described in
`tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, include files and file lists (`snd_top.f`, `snd_syn.f`) |
| `model/` | protocol models of the per-line ordering protocol |
| `dv/` | testbenches, bound checkers, reference model, test lists, test inputs |
| `doc/` | specification, design, review table, test plan, proofs, mutants, known issues |
| `syn/` | constraints and synthesis results |
| `sw/` | register header |
| `tools/` | commands of the installed EDA tools |

Known issues are listed in `doc/known_issues.rst`.
