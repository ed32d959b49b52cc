# Lodi-DBT

Lodi-DBT is a 64-bit RISC-V application core in SystemVerilog. It decodes
RV64GC in hardware, two instructions a cycle, and is built to run
firmware-translated native bundles of up to seven micro-ops a cycle on the same
in-order, skewed pipeline, with checkpointed commit and rollback, runtime alias
checks and runahead execution. It targets 400 MHz on ASAP7.

```
            +-----------+   +-----------+
            | lod_bpu   |<->| lod_fetch |<------------------+
            +-----------+   | I$ ITLB   |                   |
                            | queue TLC |                   |
                            +-----+-----+                   |
                         32 B/cycle  |                       |
                    +-------------+-+-----------+           |
                    | lod_gdec    | lod_ndec    |           |
                    | RV64GC x2   | bundles x7  |           |
                    +------+------+------+------+           |
                           +------+------+                  |
                                  v                         |
  +----------+   +-----------------------------------+      |
  | lod_     |<->| lod_issue: registers, scoreboard, |      |
  | runahead |   | stage control, bypass (7 slots)   |      |
  +----------+   +--+---------+----------+------+----+      |
                    |         |          |      |           |
              +-----v--+ +----v---+ +----v----+ +v---------+ |
              |lod_lsu | |lod_int | |lod_fpu  | |lod_commit| |
              |D$ DTLB | |ALU x2  | |FMA x2   | |CSRs traps| |
              |SB MSHR | |MUL DIV | |DIV SQRT | |checkpoint| |
              +--+--+--+ +--------+ +---------+ +----------+ |
                 |  |                                        |
            +----v+ +--------------------------------+       |
            |lod_ |                                  |       |
            |mmu  |                          +-------v-------+
            +-----+                          |   lod_biu     |
                                             | AXI4 master   |
                                             +---------------+
```

## Features

- RV64IMAFDC with Zicsr and Zifencei, M, S and U modes, Sv39, Sstc
- two instructions a cycle in guest mode, paired when independent
- seven-slot bundles: two load/store pipes, two ALUs, multiply/divide, two FMA
  pipes; loads in E3, ALUs in E4, FMA results in E7
- 128 KB 4-way I-cache, 64 KB 4-way non-blocking D-cache with 8 MSHRs,
  duplicated per load/store pipe
- next-fetch predictor, 4K-entry BTB, TAGE direction predictor, indirect
  predictor, 32-entry return stack
- 32-entry gated store buffer with region numbers, shadow-register checkpoint
- runahead on long data misses
- AXI4 master with 128-bit data and fixed IDs per requester

## Using it

`make lint`, `make test` and `make elab` are what CI runs (`bash .ci/run`
installs the cross compiler, Spike and softfloatpy first). `make model` runs
the Murphi models of the memory ordering protocol. The tools and the steps they
run are listed in `tools/README.rst`.

The specification is in `doc/`: `interface.rst` (ports, bus, CSRs, ordering),
`native_contract.rst` (the native bundle encoding for translation firmware),
`microarchitecture.rst`, `verification.rst` and `design_review.rst`. The
headers for software are `sw/lod_csr.h` (CSRs) and `sw/lod_bundle.h` (native
bundle fields).

## Measured results

Every figure below was measured on this tree by the make target named with it.
The top-level figures come from gcc-built programs in guest mode, checked
instruction by instruction against Spike where Spike models the program.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| guest instructions per cycle, independent RV64GC code | at least 1.8 | 1.98 | `make ipc` (`top.ipc`) |
| bubbles per taken branch, next-fetch predictor hit | 0 | 0.05 | `make ipc` (`top.branch_nfp`) |
| bubbles per taken branch, BTB hit only | 1 | 1.03 | `make ipc` (`top.branch_btb`) |
| data refills outstanding in one runahead episode, 150-cycle memory, 64 B and 4 KB stride | at least 4 | 8 and 8 | `make runahead-figure` |
| micro-ops per cycle, seven-slot bundle loop, loop head at each of the eight 4-byte alignments | at least 6.0 | 6.58 at every alignment | `make native-figure` (`top.native_loop_a0` to `_a7`) |
| bubbles on a translation lookup hit | at most 2 | 2.00 | `make lookup-figure` (`top.native_lookup`) |
| clock at the slow corner of ASAP7 (synthesis estimate, no layout) | 400 MHz | met with 56 ps to spare | `make synth` |
| line and branch coverage of the RTL (procedural code) | 90 % | 95.7 % and 93.6 % | `make coverage` |

The test suite (`make test`) holds 35 top-level programs and figures and three
unit testbenches (FPU against SoftFloat, native decoder against a reference
decoder, native reference model). Known failures and features not yet built
are listed in `dv/known_failures.txt` and in the note below.

## Not built yet

Native execution at the top level (translation lookup cache and its refill,
commit points in native mode, rollback, the alias table, micro-interrupts,
firmware context, hot-target counters and prediction-flip events) is not
built. The native decoder, the shadow checkpoint, region numbers and the
runahead machinery that native mode uses are in place and tested in guest mode
or in their own testbenches.
