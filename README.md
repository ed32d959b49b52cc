# Lodi-DBT

Lodi-DBT is a 64-bit RISC-V application core in SystemVerilog. It decodes
RV64GC in hardware, two instructions a cycle, and runs firmware-translated
native bundles of up to seven micro-ops a cycle on the same in-order, skewed
pipeline, with checkpointed commit and rollback, runtime alias checks, a
protected translation cache, profiling micro-interrupts and runahead
execution. It targets 400 MHz on ASAP7.

This is release 1.0 with the first feature of the later work, a stride
prefetcher trained during runahead, and an issue unit that reads its registers
late and routes at 400 MHz. Runahead now also starts from a native bundle that
holds in E3 to E5 on its own missing load, an EXIT return into another
translation costs at most two bubbles, and the lookup refill engine queues
eight misses. The second feature of the later work, the RISC-V vector
extension, is specified (`doc/`), and its integer lanes, FP lanes, the guest
decoder's vector front and the vector register file are built as modules with
unit benches of their own. They are not yet part of `lod_core`, so the core
still implements RV64GC without V. The sign-off runs are listed under
"Measured results", and what was not run is listed under "Known issues" and in
the verification plan (`doc/verification.rst`).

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
- registers read in the stage before each operand's read stage, typed read
  ports, and a write register one cycle after W that is a bypass source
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
- runahead on long data misses, in guest and native mode, entered from the
  oldest bundle held in E3 to W on its own miss
- stride prefetcher in the load/store unit, trained in normal mode and in
  runahead, off after reset (`dbtprefetch`)
- AXI4 master with 128-bit data and fixed IDs per requester
- vector extension (V 1.0, VLEN 128, ELEN 64), not yet integrated: the
  specification, the integer and fixed-point lanes of pipes V0 and V1, the FP
  lanes, the guest decoder's vector decode and cracking, and the vector
  register file, each with its unit bench

## Using it

CI (`bash .ci/run`) installs the cross compiler, Spike and softfloatpy, then
runs `make lint`, `make elab`, `make formal`, `make test`, `make coverage` and
`make mutants`. Steps that do not depend on each other overlap. The formal
proofs, the equivalence proofs of the mutant rows marked equivalent and the
build of the coverage models start right after the install. The programs are
built once, and the coverage runs then go beside the tests as soon as their
models are built. The mutants follow the tests and take the tests' passing
results as their baselines. The mutant proofs and the coverage build run at
normal priority and everything else at a lower one, because each proof must
close within its wall-clock budget. All core runs of the tests read one
compile cache that three short runs fill first (`tools/README.rst`). Each step
prints its wall and CPU time
(Lodi-DBT verification, section "Continuous integration"). Lint includes a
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

Every figure below was measured by the make target named with it, on the
current RTL, except where a row says otherwise. The top-level figures come from gcc-built programs, in
guest mode or through their translations in native mode, checked against
Spike where Spike models the program.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| guest instructions per cycle, independent RV64GC code | at least 1.8 | 1.99 | `make ipc` (`top.ipc`) |
| bubbles per taken branch, next-fetch predictor hit | 0 | 0.05 | `make ipc` (`top.branch_nfp`) |
| bubbles per taken branch, BTB hit only | 1 | 1.03 | `make ipc` (`top.branch_btb`) |
| data refills outstanding in one runahead episode, 150-cycle memory, 64 B and 4 KB stride | at least 4 | 8 and 8 in guest mode, 8 and 8 in native mode | `make runahead-figure` (`top.runahead_64`, `_4k`, `top.runahead_native_64`, `_4k`) |
| the same, native strided sum and copy loop whose consumer reads the missing load in its own bundle (the bundle holds in E4 or E5) | at least 4 | 8 and 8 | `make runahead-figure` (`top.runahead_native_same_bundle`, `_copy`) |
| the same, consumers of the missing load in its own bundle (FMA operand, store data, the second of two misses) and a younger bundle's miss | at least 4 | 8 in each | `make runahead-entry-figure` (`top.runahead_entry_fma`, `_store`, `_two_misses`, `_younger_miss`) |
| micro-ops per cycle, seven-slot bundle loop, 0 to 7 words of padding ahead of the loop (the loop head starts its fetch block, as the native code contract requires of a branch target) | at least 6.0 | 6.58 in every variant | `make native-figure` (`top.native_loop_a0` to `_a7`) |
| bubbles on a translation lookup hit | at most 2 | 2.00 | `make lookup-figure` (`top.native_lookup`) |
| the four targets with the stride prefetcher on (distance 4, four MSHRs, set by a CSR write at the start of each program) | as above | guest IPC 1.99; 6.58 micro-ops per cycle in every variant; 2.00 bubbles on a lookup hit; 8 and 8 refills in one runahead episode in guest mode, 8 and 8 in native mode | `make ipc` (`top.pf_ipc`), `make native-figure` (`top.pf_native_loop_a0` to `_a7`), `make lookup-figure` (`top.pf_native_lookup`), `make runahead-figure` (`top.pf_runahead_64`, `_4k`, `top.pf_runahead_native_64`, `_4k`) |
| prefetch figure: strided kernel, 512 loads 64 bytes apart that all miss, 150-cycle memory | none; prefetched lines must be used by demand loads | table below | `make prefetch-figure` (`top.pf_figure_base`, `_prefetch`, `_runahead`, `_both`) |
| lines sent in one runahead episode for a linked list at a 256-byte stride, each address loaded from the node before, and then used by the program | none; at least 4 checked | 5 with the first four nodes cached, 4 with no node cached | `make build/top/run/pf_runahead_chase.result`, `make build/top/run/pf_runahead_chase_cold.result` (`top.pf_runahead_chase`, `_cold`) |
| bubbles on a predicted EXIT into another translation | at most 2 | 1.00 with a next-fetch hit, 0.00 with the BTB only | `make exit-native-figure` (`top.exit_to_native`), `make exit-btb-figure` (`top.exit_to_native_btb`) |
| bubbles on a predicted EXIT into another translation, BTB only, fetch queue empty | at most 2 | 1.00 (3.00 before the return-address probe, design review row D1) | `make exit-btb-empty-figure` (`top.exit_to_native_btb_empty`) |
| bubbles on a predicted `EXIT x1` back to guest code | 0, as a predicted guest return | 0.00 | `make exit-guest-figure` (`top.exit_to_guest`) |
| line and branch coverage of the RTL (procedural code) over every top-level test that runs the core, guest and native, and the FPU, native-decoder and page walker benches | 90 %, every cover point | 98.5 % of lines and 97.5 % of branches over 288 runs; of the lines and branch arms added since the release, all ran but three lines and one arm of the write register's filter for two writes of one register in a bundle (`lod_issue_wr`) and one line and one arm of the load/store unit's drop of a device answer whose bundle is killed while its read is out, which no bundle reaches (`lod_lsu_pending`); every cover point hit but `c_r_stalled`, excluded with its reason (Lodi-DBT verification, section "Runs of the tree with the early device read"). The vector modules are not in the core and are not counted | `make coverage` |
| mutants: 30 one-line faults drawn across the units, and 6 more on the prefetcher's lines, each killed by its test or proved equivalent, at most two waived | 36 | 31 killed, 4 proved equivalent (M15, M16, M17, M38), 1 waived by reading (M31) | `make mutants`, `make mutants-prove` |
| formal proofs (SymbiYosys) | every run passes | 9 runs pass: 6 full proofs, 3 bounded at 15, 7 and 6 cycles (`formal/README.rst`), on the RTL with the stride prefetcher | `make formal` |
| clock at the slow corner of ASAP7, full core, synthesis estimate | 400 MHz | met by the estimate with 70 ps to spare; 830,562 cells, 129,020 flops, 128 macros (netlist without buffering: -509 ps, on a path from the issue unit's operand selects into an FP product row of E5) | `make synth` |
| layout of each unit at 400 MHz, full size with its SRAM macros: every net routed, no router DRC violation, no negative setup slack at the slow corner (WC) or hold slack at the fast one (BC) | 12 units | 12 of 12 units meet every figure at both corners (below) | `make pnr`, `make pnr-report`, `make pnr-UNIT` for the rows run again |
| routed netlist of each unit proved equal to its RTL | 12 units | 12 routed netlists proved for any power-up of the RTL (`replace` mode), the MMU's and the FPU's also from reset | `make equiv`, `make equiv-UNIT` for the rows run again |
| full-core netlist from unknown values: top-level tests against Spike, AXI control outputs known after reset | both pass | both pass, with commit logs equal to the RTL runs; no unknown control output in 9,356 and 36,272 cycles after reset | `make gate` |

The layout runs unit by unit because the core, at about 835,000 cells, is far
past what one layout run can take. The units are not joined into one layout.

The table is the output of `make pnr-report`, one run of each unit on the RTL
that the unit has now: the int and biu rows from `make pnr` on the release RTL,
and every other row from `make pnr-UNIT` after a later change to that unit
(`syn/README.rst`, section "Layout"). The lsu row comes from `make pnr-lsu`
after a device read was allowed to go out from E4 once its bundle is the
oldest in flight, and its routed netlist is proved by `make equiv-lsu` on the
same tree. Cells
count every placed instance but the macros, tap and fill cells.

| Unit | Cells | Macros | Core area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Unrouted | DRC | Status |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| fetch | 157,869 | 28 | 153,378 | 153.4 | 48.5 | 817.5 | 16.4 | 0 | 0 | met |
| bpu | 171,715 | 54 | 83,385 | 421.0 | 3.8 | 953.9 | 2.3 | 0 | 0 | met |
| gdec | 23,443 | 0 | 4,871 | 98.5 | 91.0 | 787.3 | 20.3 | 0 | 0 | met |
| ndec | 19,736 | 0 | 3,733 | 132.0 | 99.9 | 812.6 | 21.2 | 0 | 0 | met |
| issue | 323,904 | 0 | 62,726 | 165.8 | 87.5 | 945.2 | 14.6 | 0 | 0 | met |
| int | 28,989 | 0 | 6,750 | 69.4 | 86.8 | 802.5 | 20.0 | 0 | 0 | met |
| fpu | 50,179 | 0 | 11,857 | 78.1 | 97.3 | 1046.4 | 19.0 | 0 | 0 | met |
| lsu | 378,666 | 34 | 191,626 | 113.6 | 22.2 | 830.8 | 8.4 | 0 | 0 | met |
| mmu | 16,647 | 12 | 13,205 | 340.1 | 61.5 | 967.0 | 22.0 | 0 | 0 | met |
| commit | 62,424 | 0 | 8,487 | 51.4 | 103.9 | 753.0 | 22.0 | 0 | 0 | met |
| runahead | 194 | 0 | 33 | 847.3 | 103.2 | 1156.2 | 25.1 | 0 | 0 | met |
| biu | 7,684 | 0 | 1,036 | 861.3 | 103.4 | 1165.8 | 23.6 | 0 | 0 | met |

The issue unit of release 1.0 did not route: after global routing its worst
setup slack at WC was -598 ps, with a congestion overflow of about 82,000
around the bypass network. It now reads each operand in the stage before its
read stage, has read ports only on the files that an operand position can name
(20 instead of 42), and writes the register files one cycle after W from a
write register. With about the same 16,062 port bits it routes with no
violation and, on the current RTL, 166 ps of setup slack at WC
(`syn/README.rst`, section "Layout").

The prefetch figure runs one strided kernel four times, with the prefetcher
(distance 4, four MSHRs) and runahead (miss timer 16) each off and on. A
demand miss is a load of the array, outside runahead, that waited for a
refill, whether it sent the refill or joined one already in flight. The used
and issued columns are the program's readings of `dbtpfused` and
`dbtpfissued`. There is no target for this figure.

| Prefetcher | Runahead | Cycles per iteration | Demand misses | Prefetched lines used | Prefetches issued |
| --- | --- | ---: | ---: | ---: | ---: |
| off | off | 180.1 | 512 of 512 | - | - |
| on | off | 52.1 | 130 of 512 | 477 | 477 |
| off | on | 32.3 | 2 of 512 | - | - |
| on | on | 29.1 | 113 of 512 | 320 | 320 |

The first four lines of each page are never prefetched, because a request
never leaves the page of the load that made it.

The test suite (`make test`) holds 262 top-level tests and figures (guest
programs against Spike, native programs against Spike at every commit point
and against the reference model at every bundle, directed and random, and
self-checking feature tests) and 27 unit testbench runs (FPU against
SoftFloat, native decoder against a reference decoder, the native reference
model, the page walker, the ITLB, the return stack, the alias table, the
profiling counters, the lookup refill engine, the vector integer lanes
against Spike, the vector FP lanes against SoftFloat, the guest decoder's
vector front with its legality and set-length results from Spike, and the
vector register file).

## Known issues

Every feature of release 1.0 and of the stride prefetcher is built and runs at
the top level, and no test shows data corruption or a hang. What still fails
is listed, a line each with its reason, in `dv/known_failures.txt`, and the
other limits are below.

- The vector extension is not in the core. Its specification, lanes, guest
  decoder front and register file exist with unit benches only. Not built
  yet: the rest of `lod_vpu` (its pipes around the lanes, mask operations,
  reductions, permutations and moves), the vector paths of `lod_gdec`,
  `lod_ndec`, `lod_issue`, `lod_commit` and `lod_lsu`, the vector CSRs, and
  every vector load and store (unit-stride, strided, indexed, segment,
  whole-register, mask and fault-only-first). No vector code runs at the top
  level, and no test compares vector state with Spike.
- The vector specification orders the stores of an indexed segment store
  field by field, where V 1.0 orders them segment by segment, so the bytes
  left where two segments overlap can differ from the reference (design
  review row V22).
- The vector FP lanes meet 400 MHz in their synthesis estimate with only
  4 ps to spare, and no vector module has been through layout or an
  equivalence proof.
- The return-address probe that takes an `EXIT x1` or `EXIT x5` into another
  translation in one bubble does not cover other transfers: an EXIT through
  another register, or a guest jump or return, into a translation that only
  the BTB predicts still costs three bubbles with an empty fetch queue.
  No test measures that case.
- A native bundle whose LS1 load overlaps its LS0 store rolls back with the
  store's alias fault or store-buffer-full event, not as an illegal bundle,
  when that store also finds the store buffer full of gated stores. The
  rollback is the same.
- The form of the lost alias fault with an empty LS1 whose E3 address register
  still holds an earlier overlapping access is fixed by the same condition,
  but `top.alias_ls1_stale` did not reach that state on the RTL before the
  fix, so no test is known to show it.
- Mutant M31 survives its test and is waived as equivalent by reading, the
  only waived row (`dv/mutants/README.rst`).
- Runahead loads that return invalid are checked for their invalid bit, but
  no test checks the value of a runahead load that reads valid store data.
- The lookup refill engine sends at most one bucket read every second cycle,
  and after a flush its stale reads keep their slots until they return, so
  new misses are dropped until then. It keeps up to eight bucket reads in
  flight on read ID 12, which the interconnect must accept.
- The prefetcher's counter write in the exact cycle whose events it loses
  (project review row 27) is not tested.
- The full core meets 400 MHz by the synthesis estimate with 70 ps to spare,
  against 76, 13 and 27 ps on the three trees before, and its worst path runs
  from the issue unit's write register to the integer multiplier's E5
  register.
  Runahead entry
  from a held bundle is decided in the cycle it acts, from the issue unit's
  stall of E4 and E5, so the entry pulse reaches commit's kills and the
  load/store unit's entry marks through four units in one cycle. The estimate
  meets it, but the unbuffered netlist misses it by 437 ps, second only to the
  FP product rows (-509 ps), and the units' layouts time it only against
  their port budgets.
- Layout runs unit by unit and the units are not joined, so the paths between
  units, among them the D-cache address path from the W flush decision through
  the issue unit, are timed only by the synthesis estimate of the full core.
  No DRC or LVS deck beyond the router's own DRC was run, and no routed
  netlist was simulated.
- The netlist runs leave out 11 of the 17 bound checkers, the formal
  checkers and the store scoreboard's drain, D-cache and bus checks, which
  read signals inside the units (Lodi-DBT verification, section "Netlist
  simulation").
