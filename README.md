# Lodi-DBT

Lodi-DBT is a 64-bit RISC-V application core in SystemVerilog. It decodes
RV64GC in hardware, two instructions a cycle, and runs firmware-translated
native bundles of up to seven micro-ops a cycle on the same in-order, skewed
pipeline, with checkpointed commit and rollback, runtime alias checks, a
protected translation cache, profiling micro-interrupts and runahead
execution. It targets 400 MHz on ASAP7.

This is release 1.0. Its sign-off runs are listed under "Measured results",
and what was not run is listed under "Known issues" and in the verification
plan (`doc/verification.rst`, section "Runs of release 1.0").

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
  predictor, 32-entry return stack; a native EXIT is predicted like the guest
  transfer it stands for, and its guest target is looked up in fetch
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
- stride prefetcher in the load/store unit, trained in normal mode and in
  runahead, off after reset (`dbtprefetch`)
- AXI4 master with 128-bit data and fixed IDs per requester

## Using it

CI (`bash .ci/run`) installs the cross compiler, Spike and softfloatpy, then
runs `make lint`, `make elab`, `make formal`, `make test`, `make coverage` and
`make mutants`. Steps that do not depend on each other overlap. The formal
proofs, the equivalence proofs of the mutant rows marked equivalent and the
build of the coverage models start right after the install, and the coverage
runs go beside the mutants once the tests are done. The mutant proofs run at
normal priority and everything else at a lower one, because each proof must
close within its wall-clock budget. Each step prints its time. Lint includes a
check that every RTL file is in the Verible layout given by
`rtl/verible.flags`, and `make format` applies it. `make model` runs the
Murphi models of the memory ordering protocol.

Sign-off runs outside CI, because each takes far longer than CI may:

| Target | What it does |
| --- | --- |
| `make synth` | synthesis and timing of the full core at the slow corner |
| `make pnr`, `make pnr-report` | layout of every unit on its own (synthesis, then the router under the OpenROAD flow scripts) and one line per unit (`syn/README.rst`, section "Layout") |
| `make equiv` | each unit's netlist, synthesized or routed, proved equal to its RTL (`syn/README.rst`, section "Equivalence with the RTL") |
| `make gate` | `hello` and `native_basic` on the full-core netlist that `make synth` writes, started from unknown values (Lodi-DBT verification, section "Netlist simulation") |

The tools and the steps they run are listed in `tools/README.rst`.

The specification is in `doc/`: `interface.rst` (ports, bus, CSRs, ordering),
`native_contract.rst` (the native bundle encoding for translation firmware),
`microarchitecture.rst`, `verification.rst` and `design_review.rst`. The
headers for software are `sw/lod_csr.h` (CSRs) and `sw/lod_bundle.h` (native
bundle fields).

## Measured results

Every figure below was measured on the release RTL by the make target named
with it. The top-level figures come from gcc-built programs, in guest mode or
through their translations in native mode, checked against Spike where Spike
models the program.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| guest instructions per cycle, independent RV64GC code | at least 1.8 | 1.99 | `make ipc` (`top.ipc`) |
| bubbles per taken branch, next-fetch predictor hit | 0 | 0.05 | `make ipc` (`top.branch_nfp`) |
| bubbles per taken branch, BTB hit only | 1 | 1.03 | `make ipc` (`top.branch_btb`) |
| data refills outstanding in one runahead episode, 150-cycle memory, 64 B and 4 KB stride | at least 4 | 8 and 8 in guest mode, 8 and 8 in native mode | `make runahead-figure` (`top.runahead_64`, `_4k`, `top.runahead_native_64`, `_4k`) |
| micro-ops per cycle, seven-slot bundle loop, 0 to 7 words of padding ahead of the loop (the loop head starts its fetch block, as the native code contract requires of a branch target) | at least 6.0 | 6.58 in every variant | `make native-figure` (`top.native_loop_a0` to `_a7`) |
| bubbles on a translation lookup hit | at most 2 | 2.00 | `make lookup-figure` (`top.native_lookup`) |
| the four target figures with the stride prefetcher on (`dbtprefetch` 0x441: distance 4, at most 4 MSHRs) | as above | 1.99 guest IPC, 6.58 micro-ops per cycle in every variant, 2.00 bubbles, 8 refills in every runahead variant | `make TOP_BUILD=build/top_prefetch PREFETCH=0x441 ipc native-figure lookup-figure runahead-figure` |
| bubbles on a predicted EXIT into another translation | at most 2 | 0.00 with a next-fetch hit, 0.00 with the BTB only | `make exit-native-figure` (`top.exit_to_native`), `make exit-btb-figure` (`top.exit_to_native_btb`) |
| bubbles on a predicted `EXIT x1` back to guest code | 0, as a predicted guest return | 2.00 (missed) | `make exit-guest-figure` (`top.exit_to_guest`) |
| line and branch coverage of the RTL (procedural code) over every top-level test that runs the core, guest and native, and the FPU, native-decoder and page walker benches | 90 %, every cover point | 98.3 % of lines and 97.2 % of branches; every cover point hit but `c_r_stalled`, excluded with its reason | `make coverage` |
| mutants: 30 one-line faults, each killed by its test or proved equivalent, at most two waived | 30 | 25 killed, 4 proved equivalent in the same run (M09, M15, M16, M17), 1 waived by reading (M31) | `make mutants`, `make mutants-prove` |
| formal proofs (SymbiYosys) | every run passes | 9 runs pass: 6 full proofs, 3 bounded at 15, 7 and 6 cycles (`formal/README.rst`), on the RTL with the stride prefetcher | `make formal` |
| clock at the slow corner of ASAP7, full core, synthesis estimate | 400 MHz | met by the estimate with 96 ps to spare; 829,258 cells, 126,046 flops, 128 macros (netlist without buffering: -359 ps) | `make synth` |
| layout of each unit at 400 MHz, full size with its SRAM macros: every net routed, no router DRC violation, no negative setup slack at the slow corner (WC) or hold slack at the fast one (BC) | 12 units | 11 of 12 units meet every figure at both corners; the issue unit misses setup at WC by about 600 ps after global routing and was not routed (below) | `make pnr`, `make pnr-report` |
| routed netlist of each unit proved equal to its RTL | 12 units | 11 routed netlists proved; the issue unit, which has no routed netlist, proved on its synthesized netlist from reset | `make equiv` |
| full-core netlist from unknown values: top-level tests against Spike, AXI control outputs known after reset | both pass | both pass, with commit logs equal to the RTL runs; no unknown control output in 9,356 and 36,483 cycles after reset | `make gate` |

The layout runs unit by unit because the core, at about 835,000 cells, is far
past what one layout run can take. The units are not joined into one layout.

The table is the output of `make pnr-report` on the release RTL, except the
lsu and commit rows, which come from runs with the stride prefetcher. Cells
count every placed instance but the macros, tap and fill cells.

| Unit | Cells | Macros | Core area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Unrouted | DRC | Status |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| fetch | 149,284 | 28 | 151,880 | 117.8 | 92.7 | 811.7 | 20.3 | 0 | 0 | met |
| bpu | 168,847 | 54 | 83,401 | 335.1 | 47.1 | 918.8 | 19.2 | 0 | 0 | met |
| gdec | 23,519 | 0 | 4,875 | 147.7 | 99.0 | 813.5 | 20.5 | 0 | 0 | met |
| ndec | 19,816 | 0 | 3,737 | 222.0 | 99.7 | 861.1 | 22.8 | 0 | 0 | met |
| issue | - | - | - | - | - | - | - | - | - | no report |
| int | 28,989 | 0 | 6,750 | 69.4 | 86.8 | 802.5 | 20.0 | 0 | 0 | met |
| fpu | 50,671 | 0 | 11,869 | 70.4 | 102.7 | 1038.2 | 21.6 | 0 | 0 | met |
| lsu | 368,234 | 34 | 188,073 | 29.9 | 28.4 | 793.2 | 14.4 | 0 | 0 | met |
| mmu | 16,519 | 12 | 13,186 | 316.4 | 63.5 | 968.1 | 20.6 | 0 | 0 | met |
| commit | 62,070 | 0 | 8,442 | 84.7 | 101.7 | 757.9 | 21.4 | 0 | 0 | met |
| runahead | 182 | 0 | 31 | 800.0 | 99.6 | 1129.2 | 24.6 | 0 | 0 | met |
| biu | 7,684 | 0 | 1,036 | 861.3 | 103.4 | 1165.8 | 23.6 | 0 | 0 | met |

The issue unit (16,062 port bits) misses. After global routing and the
flow's timing repair its worst setup slack at WC was -598 ps over 1,844
endpoints, the worst at the register file's write data, with heavy routing
congestion around the bypass network, and the run was stopped before
detailed routing. Closing it needs RTL work in the issue unit (a registered
bypass select or a split register file write), which this release does not
contain. An earlier attempt on a loaded machine stopped in global placement.

The test suite (`make test`) holds 140 top-level tests and figures (guest
programs against Spike, native programs against Spike at every commit point
and against the reference model at every bundle, directed and random, and
self-checking feature tests) and 13 unit testbench runs (FPU against
SoftFloat, native decoder against a reference decoder, the native reference
model, the page walker, the ITLB, the return stack, the alias table and the
profiling counters).

## Known issues

Every feature of the specification is built and runs at the top level, and no
test shows data corruption or a hang. What still fails is listed, a line each
with its reason, in `dv/known_failures.txt`, and the other limits of this
release are below.

- A predicted `EXIT x1` back to guest code costs two bubbles, where a
  predicted guest return costs none (`top.exit_to_guest`). The native decoder
  keeps the exit's block until its own stages are empty, and the guest decoder
  starts after that. Starting the guest decoder one cycle after the exit
  enters decode needs the guest decoder emptied on a native decode redirect,
  a change to the guest decoder and the issue unit that this release does not
  make.
- An EXIT into another translation that only the BTB predicts is given three
  bubbles by the microarchitecture description (design review row D1), but
  `top.exit_to_native_btb` measures none, because the fetch queue hides the
  bubbles in that loop. No test forces the fetch queue empty ahead of such an
  exit.
- Mutant M31 survives its test and is waived as equivalent by reading, the
  only waived row (`dv/mutants/README.rst`).
- The lookup refill engine serves one refill and one pending miss at a time,
  so a translated routine that is called late in a loop of several
  untranslated call sites can take several visits before its entry arrives.
- The issue unit's layout misses setup at the slow corner by about 600 ps
  after global routing and was not routed, so it has no routed netlist (see
  "Measured results"). Its synthesized netlist is proved equal to its RTL.
- Layout runs unit by unit and the units are not joined, so the paths between
  units, among them the D-cache address path from the W flush decision through
  the issue unit, are timed only by the synthesis estimate of the full core.
  No DRC or LVS deck beyond the router's own DRC was run, and no routed
  netlist was simulated.
- The netlist runs leave out eight of the fourteen bound checkers, the formal
  checkers and the store scoreboard's drain, D-cache and bus checks, which
  read signals inside the units (Lodi-DBT verification, section "Netlist
  simulation").
- A few address bits of the page walkers have no reset and are tied to 0 by
  synthesis, so the MMU netlist is proved equal to its RTL only for some
  power-up of the RTL (`replace` mode), not from reset alone (`syn/README.rst`,
  section "Registers without reset").
