# Lodi-DBT

Lodi-DBT is a 64-bit RISC-V application core in SystemVerilog. It decodes
RV64GC in hardware, two instructions a cycle, and runs firmware-translated
native bundles of up to seven micro-ops a cycle on the same in-order, skewed
pipeline, with checkpointed commit and rollback, runtime alias checks, a
protected translation cache, profiling micro-interrupts and runahead
execution. It targets 400 MHz on ASAP7.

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
- 1,024-entry 4-way translation lookup cache in fetch, refilled by hardware
  from the hash table in memory; a lookup hit enters native code
- native commit points with a shadow-register checkpoint, rollback to guest
  mode on faults, interrupts, illegal bundles and alias faults
- 32-entry gated store buffer with region numbers, 16-entry alias table
- translation cache protection against guest accesses and page-table reads,
  translated-page bitmap with the code-modification micro-interrupt
- hot-target counters and prediction-flip events, firmware context with its
  own vectors and CSRs
- runahead on long data misses, in guest and native mode
- AXI4 master with 128-bit data and fixed IDs per requester

## Using it

CI (`bash .ci/run`) installs the cross compiler, Spike and softfloatpy, then
runs `make lint`, `make elab`, `make formal`, `make test`, `make coverage` and
`make mutants`. Steps that do not depend on each other overlap. The formal
proofs, the equivalence proofs of the mutant rows marked equivalent and the
build of the coverage models start right after the install, and the coverage
runs go beside the mutants once the tests are done. The mutant proofs run at
normal priority and everything else at a lower one, because each proof must
close within its wall-clock budget. Each step prints its time. Lint includes a check that every RTL file
is in the Verible layout given by `rtl/verible.flags`, and `make format`
applies it. `make model` runs the Murphi models of the memory ordering
protocol. Outside CI, `make gate` runs `hello` and `native_basic` on the
netlist that `make synth` writes, started from unknown values, and fails on
any unknown AXI control output after reset. The tools and the steps they run
are listed in `tools/README.rst`.
protocol. `make pnr` lays out every unit on its own (synthesis, then the
router under the OpenROAD flow scripts) and `make pnr-report` prints one line
per unit. Layout takes far longer than CI may, so CI does not run it
(`syn/README.rst`, section "Layout"). The tools and the steps they
run are listed in `tools/README.rst`.

The specification is in `doc/`: `interface.rst` (ports, bus, CSRs, ordering),
`native_contract.rst` (the native bundle encoding for translation firmware),
`microarchitecture.rst`, `verification.rst` and `design_review.rst`. The
headers for software are `sw/lod_csr.h` (CSRs) and `sw/lod_bundle.h` (native
bundle fields).

## Measured results

Every figure below was measured on this tree by the make target named with it.
The top-level figures come from gcc-built programs, in guest mode or through
their translations in native mode, checked against Spike where Spike models
the program.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| guest instructions per cycle, independent RV64GC code | at least 1.8 | 1.99 | `make ipc` (`top.ipc`) |
| bubbles per taken branch, next-fetch predictor hit | 0 | 0.05 | `make ipc` (`top.branch_nfp`) |
| bubbles per taken branch, BTB hit only | 1 | 1.03 | `make ipc` (`top.branch_btb`) |
| data refills outstanding in one runahead episode, 150-cycle memory, 64 B and 4 KB stride | at least 4 | 8 and 8 in guest mode, 8 and 8 in native mode | `make runahead-figure` (`top.runahead_64`, `_4k`, `top.runahead_native_64`, `_4k`) |
| micro-ops per cycle, seven-slot bundle loop, 0 to 7 words of padding ahead of the loop (the loop head starts its fetch block, as the native code contract requires of a branch target) | at least 6.0 | 6.58 in every variant | `make native-figure` (`top.native_loop_a0` to `_a7`) |
| bubbles on a translation lookup hit | at most 2 | 2.00 | `make lookup-figure` (`top.native_lookup`) |
| clock at the slow corner of ASAP7 (synthesis estimate, no layout) | 400 MHz | met with 48 ps to spare (netlist without buffering: -454 ps) | `make synth` |
| line and branch coverage of the RTL (procedural code) over every top-level test that runs the core, guest and native, and the FPU, native-decoder and page walker benches | 90 % | 98.3 % and 97.3 % | `make coverage` |
| synthesized netlist of the whole core from unknown values: top-level tests against Spike, AXI control outputs after reset | one test passes, every control output known | `hello` and `native_basic` pass, with commit logs equal to the RTL runs; no unknown control output in 9,356 and 41,315 cycles after reset | `make gate` (outside CI) |
| layout of each unit at 400 MHz, full size with its SRAM macros (the core, at about 835,000 cells, is too large for one layout run) | every net routed, no router DRC violation, no negative setup slack at the slow corner or hold slack at the fast one | met by 10 of the 12 units; the issue and load/store units were not laid out (`syn/README.rst`, section "Layout") | `make pnr`, `make pnr-report` |
| line and branch coverage of the RTL (procedural code) | 90 % | 95.7 % and 95.0 % | `make coverage` |

The test suite (`make test`) holds 140 top-level tests and figures (guest
programs against Spike, native programs against Spike at every commit point
and against the reference model at every bundle, directed and random, and
self-checking feature tests) and 13 unit testbench runs (FPU against
SoftFloat, native decoder against a reference decoder, the native reference
model, the page walker, the ITLB, the return stack, the alias table and the
profiling counters). Known failures are listed in `dv/known_failures.txt` and
summarized below.

## Known issues

Native execution, the lookup cache and its refill, commit points, rollback,
firmware context, the alias table, translation cache protection, code
modification, profiling and native runahead are built and run at the top
level. What still fails or is missing is listed, a line each with its reason,
in `dv/known_failures.txt`. The main items are:

- two mutants (M09, M15) are waived as equivalent by reading, because no
  proof closed, and M31 survives its test without a proof of equivalence, so
  it counts as a known failure (`dv/mutants/README.rst`);
- the netlist slack of the whole core is negative without buffering (the
  estimate meets the clock), and no layout has been run;
- the netlist runs leave out eight of the fourteen bound checkers, the formal
  checkers and the store scoreboard's drain, D-cache and bus checks, which read
  signals inside the units (Lodi-DBT verification, section "Netlist
  simulation");
  estimate meets the clock); ten units are laid out and meet the clock at
  both corners, but the issue and load/store units, which that path
  crosses, have not been laid out, and neither has the full core;
- the lookup refill engine serves one refill and one pending miss at a time,
  so a translated routine that is called late in a loop of several
  untranslated call sites can take several visits before its entry arrives;
- a predicted native EXIT back to guest code costs two bubbles while the
  native decoder hands the fetch queue to the guest decoder, where a predicted
  guest return costs none, and an EXIT into another translation that only the
  BTB predicts costs three bubbles (two with a next-fetch hit).
