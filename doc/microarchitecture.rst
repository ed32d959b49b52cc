Lodi-DBT microarchitecture
==========================

Lodi-DBT is one in-order core with two front doors. The guest decoder turns
RV64GC code into bundles of one or two instructions, the native decoder turns
one native bundle of up to seven micro-ops into the same bundle form, and from
issue onwards the pipeline cannot tell them apart. This document describes the
units, how they talk to each other and the timing they keep. The ports and
registers that software and the SoC see are in the interface specification, and
the native bundle encoding is in the native code contract.

Units
-----

========================  ====================================================
Unit                      Holds
========================  ====================================================
``lod_fetch``             I-cache, ITLB, fetch queue, translation lookup cache
                          (TLC) and its refill engine
``lod_bpu``               next-fetch predictor, BTB, TAGE direction predictor,
                          indirect predictor, return stack, hot-target table,
                          prediction-flip detector
``lod_gdec``              RV64GC decode and pairing
``lod_ndec``              native bundle decode
``lod_issue``             working register files, scoreboard, stage control,
                          bypass network
``lod_int``               two ALUs, branch resolution, multiplier, divider
``lod_fpu``               two FMA pipes, divide and square root
``lod_lsu``               two load/store pipes, D-cache, DTLB, store buffer,
                          alias table, MSHRs, runahead store cache
``lod_mmu``               page walker, L2 TLB, TLB flushes
``lod_commit``            checkpoint, commit and rollback, CSRs, traps,
                          interrupts, micro-interrupts
``lod_runahead``          miss timer, runahead entry and exit
``lod_biu``               AXI4 master
========================  ====================================================

``lod_core`` only instantiates the units and connects them by name. Every
connection between units is one of the packed structs of ``lod_pkg``, so a
field can be added to a connection without touching the port lists.

Pipeline
--------

=====  ======================================================================
Stage  Work
=====  ======================================================================
F1     next fetch address (next-fetch predictor on a hit); I-cache, ITLB, BTB,
       TAGE and TLC arrays read
F2     ITLB and tag compare, way select, block prediction, TLC hit check,
       redirect of F1
F3     32 bytes written into the fetch queue
D1     guest: instruction boundaries and compressed expansion; native: bundle
       boundary from the header
D2     decode, guest pairing, slot steering, bundle register
IS     scoreboard check, register read for E1 consumers
E1     load/store address generation
E2     DTLB, D-cache tag and data read, store buffer pick by virtual address
E3     tag compare, way select, physical check of the pick, merge and align,
       load result; store address and byte mask written to the store buffer;
       alias check
E4     ALUs, branch resolution, multiplier and FMA start; load results read
E5     store data captured into the store buffer
E6     multiplier result
E7     FMA result
W      register files written, fflags accumulated, commit
=====  ======================================================================

==========================  ==============  ==================
Producer                    Result at end   Consumer reads in
==========================  ==============  ==================
load hit                    E3              address: E1
ALU                         E4              ALU, multiply: E4
multiply                    E6              FP: E4
FP (every pipelined op)     E7              store data: E5
divide, square root,        W               (as above)
missed load, atomic, CSR
==========================  ==============  ==================

A consumer in a bundle issued N cycles after its producer reads the result
without a stall when its read stage comes at or after the producer's result
stage. Results are forwarded from every stage between completion and W, across
all seven slots, and read from the register file once written.

Stage control
^^^^^^^^^^^^^

``lod_issue`` owns the stage control and broadcasts it as ``issue_pipe``
(``pipe_ctrl_t``). Every unit that keeps per-stage registers (the execution
units and ``lod_lsu``) moves them with these bits alone.

* ``valid[s]``: stage ``s`` holds a bundle in this cycle.
* ``hold[s]``: the bundle in ``s`` stays in ``s`` for the next cycle. A hold
  of stage ``s`` implies a hold of every younger stage (smaller index), so
  ``hold`` is a thermometer code from IS upwards.
* ``kill[s]``: the bundle in ``s`` is discarded at the end of the cycle,
  whether or not it is held.
* ``region[s]``: region number of the bundle in ``s``.

A unit's register for stage ``s+1`` loads from stage ``s`` when
``!hold[s+1]``; the new bundle in ``s+1`` is live when
``valid[s] & !hold[s] & !kill[s]``. So a held stage sends a bubble to the next
older stage, and older stages keep draining.

Kills come from registered sources only. A mispredict found in E4 is
registered; in the next cycle the branch bundle sits in E5 and ``kill`` is set
for IS to E4, the decoders and the fetch queue are flushed and fetch is
redirected. A trap, rollback, serializing redirect or runahead exit from
``lod_commit`` kills IS to W.

Stalls that hold a stage come from three places: an operand that is not ready
at its read stage (``lod_issue``), the load/store pipes (``lsu_issue_status``
``e2_stall`` and ``e3_stall``), and W waiting for a pending result or for
``lod_commit`` (``commit_issue_ctrl.w_hold``).

Bundles and micro-ops
^^^^^^^^^^^^^^^^^^^^^

Both decoders deliver a ``bundle_t`` from their D2 register. ``lod_issue``
takes the valid one; only one decoder is active at a time, chosen by the mode
of the fetch block at the head of the queue. The seven slots are indexed by
``slot_e``. In guest mode the decoder places instructions as follows.

===========================================  =================================
Instruction                                  Slot
===========================================  =================================
load, store, FP load and store, atomic       LS0 (older memory op), LS1
ALU, LUI, AUIPC, branch, JAL, JALR           ALU0, ALU1
multiply and divide                          MD
FP arithmetic, conversion, move, compare     FP0, FP1
CSR, system, fence, SFENCE.VMA               ALU0, ``unit = UNIT_SYS``, alone
===========================================  =================================

Micro-op fields:

* ``seq``: 0 for the first instruction of a guest pair, 1 for the second. Every
  micro-op of a native bundle has ``seq = 0``. The micro-op's PC is ``pc``
  when ``seq = 0`` and ``pc_second`` otherwise.
* ``imm``: the sign-extended immediate of the I, S, B, J and U formats (U
  already shifted). For CSR instructions ``imm[11:0]`` is the CSR address and
  ``rs1`` is the zero-extended immediate of the I forms, with ``use_imm`` set.
* ``use_imm``: operand B is ``imm`` instead of ``rs2``.
* ``word``: the W form of an ALU, multiply or divide operation.
* Register types say which file each operand is read from and which file the
  result goes to. A field of type ``RT_NONE`` is not read or written.
* Branch targets are the micro-op's PC plus ``imm``; JALR targets are
  ``(rs1 + imm) & ~1``; the link value of JAL and JALR is the bundle's
  ``pc_next``, because a control transfer always ends its bundle.
* ``bundle.serialize``: ``lod_issue`` issues this bundle only once every older
  bundle has left W, and nothing after it until it has left W. CSR access,
  system instructions, fences, atomics and the firmware-only operations
  serialize.
* ``bundle.fault``: a fault found before issue (fetch fault, illegal
  instruction or illegal bundle), for the instruction given by ``fault_seq``.
  ``inst_first`` and ``inst_second`` hold the raw instructions for ``mtval``.

ALU0 of a system bundle executes ``ALU_PASS_A``, so its E4 result is the
``rs1`` value (or the zero-extended immediate), and ``lod_issue`` carries it to
W as ``sys_a``, with the ``rs2`` value as ``sys_b``.

Execution units
^^^^^^^^^^^^^^^

``issue_int_e4`` holds ALU0, ALU1 and MD; ``issue_fpu_e4`` holds FP0 and FP1.
A request is valid while its bundle sits in E4 with every operand present; the
operands are already bypassed and captured. ALU results (``int_issue_alu_e4``)
are combinational and are taken by ``lod_issue`` when the bundle leaves E4. The
multiplier starts when the bundle leaves E4, follows the bundle with the stage
control, and presents ``int_issue_mul_e6`` while the bundle is in E6. The FMA
pipes do the same and present ``fpu_issue_e7`` in E7, with the operation's
exception flags.

The divider and the FP divide/square-root unit start when their bundle leaves
E4, report ``busy`` while they run, and pulse their result once
(``int_issue_div``, ``fpu_issue_divsqrt``). ``lod_issue`` holds a younger
divide in E4 while the unit is busy, and captures the result into the stage
where its bundle is, which is W unless a consumer in the same bundle holds it
earlier. A kill of the owning bundle aborts the operation.

``lod_int`` resolves branches in the cycle their bundle leaves E4. It registers
the outcome, so ``int_issue_redirect`` (on a mispredict or an exit) and
``int_bpu_update`` are valid in the next cycle. In runahead a branch whose
condition is invalid (``a_invalid`` or ``b_invalid``) follows its prediction
and raises no redirect.

Load/store pipes
^^^^^^^^^^^^^^^^

``issue_lsu_e1`` carries the memory micro-op of each pipe with its base
register value, valid while the bundle is in E1 with the base present. The
address is added in E1. ``lod_lsu`` keeps its own stage registers from E1 to W
with the stage control.

In E3, ``lsu_issue_e3`` gives each pipe's outcome:

* ``LS_DONE``: the load data is in ``data``, or the store has written its
  address and byte mask.
* ``LS_PENDING``: the load's data comes later through ``lsu_issue_return``.
  This covers a miss, a forward whose store data is not captured yet, a device
  load and an atomic.
* ``LS_INVALID``: runahead only; the result is invalid.
* ``fault.valid``: an exception for this access; the access has no other
  effect, and a younger memory micro-op of the same bundle writes nothing to
  the store buffer either.

``lsu_issue_return`` delivers pending loads strictly in program order (LS0
before LS1 within a bundle). ``lod_issue`` gives each return to the oldest
bundle with a pending load on that pipe, in whatever stage it is. A device
load, an atomic and LR/SC are performed only when they are the oldest pending
load and their bundle is in W, after older stores have drained. Runahead never
reads a device, and does not start on a bundle in W whose device read has been
sent, so a device read is performed exactly once. When runahead starts, the
pending loads of the W bundle are dropped without a return, because
``lod_issue`` marks their destinations invalid itself.

Store data arrives in E5 through ``issue_lsu_e5``, valid once the data operand
is present. A load that forwards from a store whose data is not yet captured
is pending until that data arrives (at most two cycles).

The store buffer tail follows the stage control: entries written by a bundle
that is killed are dropped. ``commit_lsu_ctrl.commit`` marks the gated entries
of ``commit_region`` committed; ``discard_gated`` drops every gated entry. When
both come in one cycle the commit is applied first.

Write-back and commit
^^^^^^^^^^^^^^^^^^^^^

``issue_commit_w`` describes the bundle in W. ``complete`` is set once no
result is pending. In that cycle ``lod_commit`` answers through
``commit_issue_ctrl``:

* ``w_hold``: keep the bundle in W (a fence waiting for the store buffer, WFI,
  a FENCE.I or SFENCE.VMA sequence).
* ``write_mask``: which slots' register writes take effect. All valid writes
  normally; on an exception of the second instruction of a guest pair only
  the writes with ``seq = 0``.
* ``csr_rd_valid``, ``csr_rdata``: the CSR read value that replaces the ALU0
  write.
* ``flush``: kill IS to W at the end of the cycle, after this cycle's masked
  writes. ``commit_issue_redirect`` carries the new fetch address.
* ``restore``: copy ``commit_issue_shadow_x`` and ``commit_issue_shadow_f``
  into the lower working registers and clear every invalid bit.

``lod_issue`` writes the register files at W when the bundle is valid, complete
and not held. ``commit_retire`` reports what retired; it drives the hot-target
counters, runahead re-entry and the testbench's commit monitor.

In guest mode and in firmware context every bundle is a commit point: the
shadow copy in ``lod_commit`` takes the same writes and the bundle's stores are
committed by region. In native mode this happens only for bundles with the
commit attribute.

Fetch queue and decoders
^^^^^^^^^^^^^^^^^^^^^^^^

``fetch_dec_window`` shows the two oldest fetch blocks. Bytes ``[start,
finish)`` of a block are valid. When ``pred.taken`` is set, a predicted-taken
control transfer ends at ``finish`` and the next block is its target. A block
continues into the next one when the next block's ``pc`` is 32 higher, this
block's ``finish`` is 32 and the next block's ``start`` is 0. A decoder
reports what it used with ``*_fetch_consume``: ``pop`` whole blocks leave the
queue and ``start`` is the new start offset in the block that is head
afterwards. A block's ``fault`` applies to every byte in it.

A decoder corrects the front end through ``*_fetch_redirect`` when decode finds
a prediction on something that is not a control transfer, a direct jump that
was not predicted, or a predicted target that differs from a direct target.
``issue_dec_stall`` holds D2 and D1; ``issue_dec_flush`` empties both.

Front end
---------

Fetch brings one 32-byte block a cycle into an eight-entry fetch queue, and the
two oldest blocks form the decode window. F1 sends the next address to the
I-cache, the ITLB and the predictor. The address comes from the next-fetch
predictor on a hit and is otherwise the next sequential block. F1 issues only
while the queue has room for every block in flight, so F2 and F3 never stall.
F2 translates through the 128-entry 4-way ITLB, checks permissions, the
canonical form, device memory and the translation cache range, compares the
physical tags of the four ways and checks the block prediction against the
next-fetch guess. F3 writes the block into the queue. A TLB or cache miss sends
the block back to F1, which waits for the fill.

The I-cache is 128 KB, 4-way, with 64-byte lines, indexed by virtual bits 14:6.
Tags and data sit in single-port RAMs, the data as 32-byte halves per way, and
the valid bits in flops. Two line fill buffers use read IDs 0 and 1. Fetch
resumes as soon as the needed half of a line has arrived, and the line is
written into the arrays in a cycle when F1 does not read them. A refill error,
a walk fault or an address fault travels with its block, and fetch stops until
the next redirect. A mispredict costs the redirect cycle plus three cycles to
reach D1.

The predictor answers in two steps. The 16-entry fully associative next-fetch
predictor is looked up in F1 and gives the next fetch address in the same
cycle, so a hit costs no bubble on a taken branch. In parallel F1 reads the
4,096-entry BTB (1,024 sets of 4 ways, one entry per control transfer, keyed by
32-byte block), the TAGE direction predictor (a bimodal base and four tagged
tables with 8, 16, 32 and 64 history bits, banked by BTB way, with usefulness
bits and allocation on a mispredict) and the 256-entry indirect target table.
In F2 the first predicted-taken transfer at or after the fetch offset is
chosen. Its target comes from the 32-entry return stack for returns, from the
indirect table for other register jumps, and from the BTB otherwise. When it
differs from the next-fetch guess, F1 is redirected, so a BTB-only hit costs
one bubble.

Each block shifts two bits into the global history (taken, and where it was
taken). Each accepted block keeps one of 32 prediction records, which
``bpu_meta_t`` names. The record restores history and return stack on a
mispredict and drives training one cycle later. Training writes wait in a
four-entry queue for cycles when F1 does not read the array; writes that change
nothing are dropped, and a full queue holds F1 for one cycle. All arrays are
cleared by a sweep of 1,024 cycles after reset, so the first fetch comes after
it. During runahead only history and the return stack move, and the runahead
checkpoint keeps a full copy of both.

Decoders
--------

``lod_gdec`` treats the fetch window as one stream of 16-bit parcels: the valid
bytes of the head block, then those of the next guest block. An instruction
that straddles two blocks, or the first instruction at a predicted target,
therefore comes out like any other. D1 finds up to two instruction boundaries,
expands compressed instructions, attaches each instruction's PC, fall-through
PC, fetch fault and prediction, and writes them into a four-entry instruction
buffer. D1 takes two instructions whenever the buffer will have room after D2
has taken at least one, so it never waits on the pairing decision. D2 decodes
the two oldest entries, pairs them under the bundle rules and registers the
bundle; that register is the IS stage. A JAL that was not predicted taken, or
was predicted with the wrong target, registers a decode redirect beside its
bundle, and so does a taken mark on something that is not a control transfer.
Either redirect clears everything younger. A fetch fault or an illegal
instruction stops the decoder until the pipeline is flushed.

``lod_ndec`` reads the header at the head of the window in D1 and checks that
every word of the bundle is present; a bundle may continue into the next block
only when that block is contiguous. D1 also sorts the words into micro-ops and
extension words. D2 sends the n-th micro-op to the n-th slot named in the
header, decodes all seven slots in parallel and applies the illegal-bundle
rules, one bundle a cycle. When a decoder has used up the head block, it pops
it at once if the next block is in its own mode. Otherwise it keeps the block
at the head until its own pipeline is empty and no redirect is pending, so the
other decoder starts only after the first has delivered everything and bundles
stay in program order.

Issue and bypass
----------------

In IS every source operand looks for its producer. We look first inside the
bundle, where only the same-bundle paths count (a load feeding ALU, MD, FP or
store-data operands, and an ALU feeding store data), then for the youngest
older bundle in E1 to W with a slot that writes the register in the same file.
With no producer the register-file value is final and the operand is present
from IS on. Otherwise the operand gets a one-hot stage select and a one-hot
slot select. Readiness is a ready bit per slot in each stage's result register
rather than a latency count. The bit is set where the result arrives: a load
hit in E3, an ALU result in E4, a multiply in E6, an FP result in E7, and a
missed load, divide or square root whenever its return or pulse comes.

Results stay in per-stage, per-slot registers from E3 to W, which gives 42
bypass sources. At its read stage an operand that is not yet present picks its
source through the one-hot select, and once captured it lives in the
consumer's own flops. Before the read stage an operand only watches W, the
last place its producer can be before the register file is written. A select
bit moves from stage t to t+1 whenever t is not held, so it follows its
producer. Because ``hold`` is a thermometer, the distance between producer and
consumer can only grow. In the case of design-review row 1, ``add t2,t0,t1``
captures ``t1`` in its first E4 cycle while the select of ``t0`` follows the
missed load into W.

=====  ============================================================
Stage  Stalls when
=====  ============================================================
IS     a serializing bundle waits for the pipeline to empty
E1     a base operand is missing
E2     the load/store unit stalls
E3     the load/store unit stalls
E4     an operand is missing, or a divide or square root finds its
       unit busy
E5     store data is missing
W      the bundle is incomplete, or commit holds it
=====  ============================================================

``hold[s]`` is the OR of the stalls from ``s`` up to W. The load/store stalls
and commit's ``w_hold`` never depend on ``issue_pipe.hold`` in the same cycle,
which keeps the stage control free of combinational loops.

The divider retires two quotient bits a cycle by radix-2 SRT division with the
partial remainder kept in carry-save form, so each step picks its digit from a
4-bit sum of the top bits and no carry chain runs through the loop. One set-up
cycle takes the magnitudes and normalizes the divisor, and a fix-up cycle at the
end adds the remainder, corrects a negative one, applies the signs and
registers the result. The result pulse comes 35 cycles after the bundle leaves
E4 (19 for the W forms). Divide by zero gives all ones and the dividend, as
RISC-V defines. The multiplier spreads a 64x64 product over E4 to
E6.

FP unit
-------

Each FP pipe is one fused multiply-add datapath over four stages. In E4 the
operands are unpacked and their exponents compared, and the 53x53 significand
product is built as 53 AND rows reduced to 8 by carry-save adders. In E5 the
tree is reduced to two rows while the addend is shifted into a 165-bit window;
an addend far above the product turns the product into a sticky bit. E6 adds,
computing product minus addend and addend minus product in parallel, and counts
leading zeros. E7 normalizes, never past the minimum exponent so that
subnormal results come from the same shifter, then rounds, packs and raises the
flags. Conversions use the same adder path; conversions to integer shift in E5
and round and saturate in E6. Compares, min and max, sign injection, class and
moves are done in E4 and carried to E7.

Divide and square root share one iterative unit, which normalizes the
significands and runs a radix-4 restoring recurrence, two result bits a cycle
from three trial subtractions. The remainder gives the sticky bit and the
pipes' rounder finishes the result.

=============================  =====================================
Operation                      Cycles from leaving E4 to the result
=============================  =====================================
single divide                  18
single square root             19
double divide or square root   33
NaN, infinity or zero operand  2
=============================  =====================================

For conversions to integer ``fp.fmt`` is the FP source format, for conversions
from integer it is the destination, and FCVT.S.D and FCVT.D.S take the
destination in ``fmt`` and the source in ``src_fmt``. FMV.X.W and FMV.W.X use
``fmt = FMT_S``.

Load/store unit
---------------

Each pipe reads its own copy of the D-cache tags and data in E2, using the
address added in E1, so the two pipes never conflict. A fill engine uses the
copies when it needs them, one job at a time in this priority: refill, synonym
probe, walker read, retried lookup or atomic of the oldest pending load, store
drain, clean. Its reads use copy 0 and its writes go to both copies through a
register stage, one cycle after the engine issues them. An access in E2 is held
while a write to its set is on its way, and it reads the arrays again after any
cycle in which the engine or the write stage used its port.

A load decides in its first E3 cycle. If it cannot finish there, it keeps a
record in the unit's own stage registers from E3 to W and waits for store data,
a drain, a refill or a device read; results return oldest first. Store buffer
entries are doublewords with a byte mask, because misaligned accesses trap. The
eight data MSHRs and the two walker MSHRs are merged by physical line, and a
refill read waits for the write response of a writeback of the same line. The
memory ordering protocol that these tables keep is model-checked, and the
models, what they leave out and what they found are described in the memory
ordering document.

=========================  ==========================================================
Block                      Holds
=========================  ==========================================================
``lod_lsu_pipe``           E1 to E3 of both pipes: address, array reads, store
                           buffer pick, hit, forwarding, allocation and the outcome
``lod_lsu_translate``      DTLB lookup and every exception and rollback cause found
                           in E2
``lod_lsu_alias``          alias table and the checks of checking stores
``lod_lsu_sb``             gated store buffer
``lod_lsu_pending``        stage registers E3 to W of loads that did not finish in E3
``lod_lsu_fill``           fill engine, with ``lod_lsu_fill_select`` (which MSHR it
                           serves) and ``lod_lsu_victim`` (victim way and evicted rows)
``lod_lsu_write``          array write stage, port arbitration and store drain
``lod_lsu_miss``           MSHRs, writeback buffer and the bus channels
``lod_lsu_rsc``            runahead store cache
``lod_lsu_arrays``         tag and data RAMs of both copies, valid and dirty bits
=========================  ==========================================================

Store buffer regions
^^^^^^^^^^^^^^^^^^^^

Every store buffer entry records the region number of its bundle
(``issue_pipe.region`` in E3). A commit
(``commit_lsu_ctrl.commit`` with ``commit_region``) marks committed exactly the
gated entries whose region equals ``commit_region``. A rollback
(``discard_gated``) drops every entry still gated after that cycle's commit.
A kill cuts the tail back to the oldest store of a killed bundle, so the gated
entries always form the tail of the buffer, in program order.

The store buffer trusts the region numbers it is given. Because a native
region spans many bundles, a region number must stay the same for every
bundle from one commit point to the next, whatever is killed in between. For
example, when a mispredicted branch in region 5 kills a younger commit point
in E2, the bundles fetched after the redirect still belong to region 5, and
the next commit point commits them together with the stores before the
branch. The issue unit therefore numbers the next bundle after a kill from the
youngest bundle that survives (its region, plus one if it is a commit point),
and never resets the count while a gated store or alias entry may hold an
older number. The LSU checker asserts the consequence: when region R commits,
no gated entry of another region is older than an entry of R.

Access classes and modes
^^^^^^^^^^^^^^^^^^^^^^^^

Every request carries the mode of its own bundle (``ls_req_t.native_mode``),
and the LSU keeps it with the access up to W. ``csr_cfg.native_mode`` is not
used for a request, because bundles of both modes can be in the pipeline
together. Firmware context is taken from ``csr_cfg.firmware``, which is
stable for every bundle in flight because entry and return flush the pipeline.
Below, a native region bundle is a native bundle outside firmware context.

A guest-class access is translated and checked exactly as the same access in
guest mode, with ``csr_cfg.data_priv``, ``sum`` and ``mxr``. A native-class
access uses its address as a physical address, with no translation and no
translation cache protection. A native-class access in a guest bundle raises
an illegal instruction exception with ``tval`` 0. The guest decoder never
produces one, so this is a guard only.

Rollback causes
^^^^^^^^^^^^^^^

The LSU reports every rollback cause as a fault of the access
(``ls_resp_t.fault`` in E3 or ``ls_return_t.fault``), with the internal cause
codes of the package. Only native region bundles raise them, with two
exceptions: every native bundle, in firmware context too, raises the illegal
bundle, and guest bundles raise code modification. In guest mode and in
firmware context every bundle is a commit point, so the other situations
simply wait, as the last column says.

===========================================  ======================  ===========================
Condition                                    Cause                   Guest mode and firmware
===========================================  ======================  ===========================
store finds the store buffer full and no     ``EVT_SB_FULL_GATED``   E3 stalls until an entry
committed entry to drain                                             drains
load overlaps a gated store it cannot        ``EVT_NO_FORWARD``      the load waits for the
forward from (partial overlap, or more                               overlapping stores to drain
than one store)
load or store to device memory (below        ``EVT_DEVICE_NATIVE``   performed at W in order
``MEMORY_BASE``)
load in ``LS1`` overlapping the store in     ``EVT_ILLEGAL_BUNDLE``  never paired by the guest
``LS0`` of its own bundle                                            decoder; firmware: raised
checking store overlapping an entry of its   ``EVT_ALIAS_FAULT``     no alias attributes
check mask
guest-class store, AMO or SC to a page       ``EVT_CODE_MODIFIED``   guest mode: the same cause,
whose DTLB entry has ``translated`` set                              taken as the micro-interrupt;
                                                                     firmware: no check
===========================================  ======================  ===========================

A load that overlaps only committed stores waits for them to drain, also in
native mode, and a store that commits in the same cycle as the load's first
E3 cycle still counts as gated. In runahead none of these causes is raised:
the access is dropped or returns invalid, as runahead does with every fault. A fault found in E2 (an exception, a protection
fault, code modification or a device access) and a rollback cause of a load
in ``LS0`` keep the ``LS1`` access of the same bundle out of the store buffer.
An alias fault does not: the stores of that bundle are written to the store
buffer and discarded by the rollback, so the alias check stays off the store
buffer allocation path.

Alias table
^^^^^^^^^^^

The table has 16 entries, each holding a valid bit, a region number and the
physical doubleword and byte mask of one protected load. An entry is written
when its load's bundle leaves W, with the region of that bundle. A store that
checks therefore compares against two sources in E3: the table, and the
protected loads still in flight from its own bundle to W. For each entry
named in its check mask, the youngest older-or-same-bundle protected load with
that index is used, and the table only when there is none in flight. Within one
bundle the protected loads of both pipes count before the checking stores of
both pipes, so a store in ``LS0`` is checked against a protected load in
``LS1`` of the same bundle, and when both pipes protect the same index, ``LS1``
wins. Writing the table at W keeps loads of killed bundles out of it, and the
in-flight comparison covers the bundle ahead and every other bundle that has
not reached the table yet.

An overlap (same doubleword, at least one common byte) raises
``EVT_ALIAS_FAULT`` on the store in E3. The check is done in the store's first
E3 cycle beside the store buffer check and adds no stall.

============================================  ===========================================
Event                                         Entries cleared
============================================  ===========================================
commit of region R                            the entries of region R; a protected load
                                              of region R leaving W in that cycle is not
                                              written
rollback (``clear_alias``)                    every entry
runahead exit (``clear_runahead``)            every entry
============================================  ===========================================

Entries of a younger region survive an older region's commit. Because a load
is written only when its bundle has retired, and a commit of its region clears
it, the table only ever holds loads of retired bundles in regions that have not
committed yet. Clearing every entry on a rollback or runahead exit is
therefore the same as clearing the current region's entries. Protected loads
and checking stores in firmware context, in guest bundles and in runahead
record and check nothing.

When the faulting store is the last store before a commit point, the fault
travels with the store's bundle and reaches W before the commit point does, or
with it when both are the same bundle. Commit then rolls back instead of
committing, so the region's stores, which are still gated, are discarded and
none reaches the D-cache or the bus.

Translation cache protection
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A guest-class load, store, AMO, LR or SC whose bytes touch the range
``[dbttcbase, dbttcbase | ~dbttcmask]`` raises an access fault in E2: a load
or LR raises ``EXC_LOAD_ACCESS``, a store, AMO or SC ``EXC_STORE_ACCESS``, with
the virtual address in ``tval``. A mask of 0 disables the range. The test
uses the first and the last byte of the access, so an access that straddles
either end of the range faults. In a native region bundle the fault rolls the
region back and recurs precisely in guest mode. Native-class accesses are not
checked, so the firmware writes the range with native-class stores.

The checker asserts at the store drain that no guest-class store enters the
D-cache arrays or the bus inside the range. It watches the store buffer entry
that the fill engine merges into its row (the array write one cycle later is a
plain copy of that row), the atomic write, and the device store on the bus.

Code modification
^^^^^^^^^^^^^^^^^

The memory unit fills each DTLB entry with the ``translated`` bit of its
physical page, read from the translated-page bitmap. A guest-class store, AMO
or SC whose DTLB entry has ``translated`` set raises ``EVT_CODE_MODIFIED`` in
E2, with the store's virtual address in ``tval``, after every exception and
protection check. The store is not written to the store buffer. In guest mode
commit takes the code-modification micro-interrupt precisely at the store, and
in a native region bundle the region rolls back and the store raises the
micro-interrupt on replay. Firmware context is not checked. With data
translation off there is no DTLB entry and no check.

Translation
-----------

The walker keeps two walk records. A miss request whose VPN and ASID match a
walk in flight joins it at once, and one new walk a cycle is started for the
others, in round-robin order over the ITLB and the two DTLB ports. The L2 TLB is
four single-port RAMs of 256 entries, one per way, with the 1,024 valid bits in
flops; one access a cycle goes to the RAMs, a flush sweep first, then a fill,
then a lookup. An L2 hit fills the L1 TLB four cycles after the request is
taken, and a miss costs one D-cache read per level. A good leaf is split into
its 4 KB granule, written into the L2 TLB and filled to every requester of the
walk. An L1 TLB can receive a fill for a page it already holds, and replaces
the entry.

A flush of every address and ASID clears the valid flops in one cycle, a flush
of one page reads and compares that set, and a flush of one ASID sweeps all 256
sets in about 258 cycles. A flush or a change of the generation count marks
every walk in flight stale; a stale walk lets its page-table read return, drops
the result and starts again from the lookup.

Bus interface
-------------

Each request channel from a unit (fetch AR, load/store AR, AW and W) enters a
two-entry skid buffer, so the ready a unit sees comes from a flop. The two read
buffers take turns into one AR register when both hold a request. R and B are
registered once and routed by ID. A request reaches the bus two cycles after
the unit's handshake at the earliest, and a response reaches the unit one
cycle after the bus handshake.

Commit
------

``lod_commit`` looks at the bundle in W once it is complete and makes one
decision a cycle: retire, hold, trap or roll back. An interrupt chosen in the
previous cycle goes first, then a fault carried with the bundle, then the
system instruction itself. CSR reads and writes, illegal-instruction checks,
ECALL, EBREAK, xRET and WFI are settled in that one cycle. A CSR write lands at
the end of the retire cycle together with a flush and a redirect to the next
PC, so younger code is decoded under the new state. FENCE waits for the store
buffer to drain. FENCE.I drains, cleans the D-cache and invalidates the
I-cache, and SFENCE.VMA drains and then sends one TLB flush request; W holds
through each sequence.

In guest mode every bundle is a commit point. Its masked writes also go to the
shadow registers, its stores are committed by region, and the shadow guest PC
moves on. When the second instruction of a pair faults, the first
instruction's writes and stores still land and ``minstret`` advances by one
before the trap. A rollback copies the shadow registers, ``fcsr`` and the mode
back, discards the gated stores and redirects to the checkpoint without a
lookup.

Runahead
--------

``lod_runahead`` counts the cycles that the W bundle waits on a cacheable miss
and pulses ``enter`` when the count reaches ``dbtmisstimer``. That pulse tells
issue to mark the missing destinations invalid, the load/store unit to drop the
pending loads, and the predictor to save its history and return stack. While
runahead is active, bundles pass W without committing, trapping or counting,
and their writes reach only the working registers. The returning miss or an
enabled interrupt causes a registered ``exit`` pulse, which ``lod_commit``
performs as a rollback to the held bundle. Runahead then stays off until the
next commit point, so the re-executed load always makes progress.
