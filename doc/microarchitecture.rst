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
``lod_vpu``               vector register file and its shadow copy, vector
                          pipes V0 and V1, vector bypass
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
D2     decode, guest pairing and vector cracking, slot steering, bundle
       register
IS     scoreboard check, register read for address operands
E1     load/store address generation
E2     DTLB, D-cache tag and data read, store buffer pick by virtual address
E3     tag compare, way select, physical check of the pick, merge and align,
       load result; store address and byte mask written to the store buffer;
       alias check; register read for ALU, multiply and FP operands
E4     ALUs, branch resolution, multiplier, FMA and vector pipes start; load
       results read; vector load parts merged; register read for store data
E5     store data captured into the store buffer
E6     multiplier result
E7     FMA and vector results
W      write register loaded with commit's answer, fflags accumulated, commit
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

The register files are written in the cycle after W, from the write register
(section "Issue and bypass"). A result computed in its result stage can be
forwarded from the next cycle on, never in the cycle it is computed. So a
consumer in a bundle issued N cycles after its producer reads the result without
a stall when N plus its read stage is greater than the producer's result stage.
The table gives the smallest such N. N = 0 is the same bundle, which only the
same-bundle paths allow. Results are forwarded from every stage between
completion and W and from the write register, across all seven slots, and read
from the register file once written.

================  ===========  ==================  ===========
Producer          Address, E1  ALU, MD and FP, E4  Store data,
                                                   E5
================  ===========  ==================  ===========
load hit (E3)     3            0                   0
ALU (E4)          4            1                   0
multiply (E6)     6            3                   2
FP (E7)           7            4                   3
================  ===========  ==================  ===========

A divide, square root, missed load, atomic or CSR read is forwarded from the
cycle after its result arrives, wherever its bundle then is.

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
A request is valid while its bundle sits in E4 with every operand ready. Each
operand comes from the bypass or from its E4 flop (section "Issue and
bypass"). ALU results (``int_issue_alu_e4``)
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
bundle with a pending load on that pipe, in whatever stage it is. An atomic
and LR/SC are performed only when they are the oldest pending load and their
bundle is in W, after older stores have drained.

A device load is read when it is the oldest pending load, older stores have
drained and its bundle is the oldest one in flight, in E4 or a later stage.
The read cannot wait for W, because a bundle holds in E4 or E5 while one of
its own micro-ops reads a load result there (native code contract, section
"Same-bundle rules"). For example, a firmware bundle with ``ld r52, 0(r50)``
from the device in ``LS0`` and ``addi r54, r52, 1`` in ``ALU0`` holds in E4,
and its read goes out from E4 as soon as the last older bundle has left W.
E3 never sends, so the record already holds the exceptions of both accesses
that the read decision looks at. Once a bundle leads the pipe, nothing
discards it before W. Commit decides only on the bundle in W, a mispredict
kills IS to E4 from a branch bundle in E5, and a runahead exit needs runahead
active, which blocks device reads. A bit per stage in ``lod_lsu_pending``
marks the bundle whose read has been sent and moves with it until it leaves
W. Runahead does not start while a bit is set, and the W bit reaches commit
as ``lsu_commit_device_sent_w``, so a device read is performed exactly once.
``a_device_read_oldest_bundle`` and ``a_device_read_bundle_kept`` in the
load/store checker check that a read goes out only for the leading bundle
and that this bundle is never killed before W.

A device load that its own bundle already discards gets no read and returns
zero at once. That is the load in ``LS1`` when ``LS0`` of its bundle has an
exception, and the load in either pipe of a firmware bundle whose other access
has an exception. The pending record takes the exception from the E3 register
(an E2 exception) or from a returned response. The events that E3 itself
finds, but for the device pair below, are left out to keep the alias and store
buffer checks off the record's path, and they occur only in native regions,
which never read a device.

A firmware bundle is discarded whole by an exception of either access, so an
exception that ``LS1`` learns after the ``LS0`` device read has gone out would
lose the device's value. The ``LS0`` device load of a native bundle therefore
waits while the ``LS1`` record of its stage is in ``PEND_DRAIN``,
``PEND_LOOKUP`` or ``PEND_REFILL``. Lookups normally serve the oldest pending
load only, so during that wait ``LS1`` takes the lookup engine itself, and the
two never wait on each other. For example, with ``ld`` from 0x1000_0100 in
``LS0`` and ``ld`` from a missing line in ``LS1``, the refill goes out first.
If it returns an error, ``LS1`` faults, ``LS0`` is answered without a read, and
the firmware exception follows. If it succeeds, ``LS1`` looks the line up
again, hits, and only then is the device read. An error response to a device
read cannot be foreseen, so a second device load in the same bundle could still
lose the first one's value. A native bundle with device loads in both pipes is
therefore illegal: E3 gives ``LS1`` cause 33, which also enters its pending
record, and neither device is read. ``a_device_read_partner_settled`` and
``a_device_read_partner_no_fault`` in the load/store checker check both rules.
When runahead starts, the pending loads of the W bundle are dropped without a
return, because ``lod_issue`` marks their destinations invalid itself.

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

When the bundle in W is valid, complete and not held, ``lod_issue`` loads its
masked writes into the write register, and the register files take them in the
next cycle. ``commit_retire`` reports what retired; it drives the hot-target
counters, the predictor's retired return stack, runahead re-entry and the
testbench's commit monitor.

A bundle is a commit point in guest mode, in firmware context, and in native
mode when it carries the commit attribute. Only a commit point updates the
checkpoint, advances ``minstret`` and commits its region's gated stores. A
native bundle without the attribute writes the working registers and nothing
else.

``lod_issue`` numbers regions in IS. Every bundle takes the current number,
and the number advances after a commit point has issued, so a commit point
carries the number of the bundles before it back to the previous commit
point. Each stage keeps its bundle's number and a commit-point bit. A
mispredict kill sets the counter to the number of the branch bundle in E5, plus
one if that bundle is a commit point, so the bundles fetched on the right path
continue the region that was live and no live region is ever renumbered. A
flush from ``lod_commit`` sets the counter to zero, which is safe because after
that flush no gated store is left in the store buffer: the flushing bundle
either committed its region or rolled back, and rollback discards every gated
store.

A native bundle without the commit attribute therefore must never flush at W
except by a rollback. If it did, its gated stores would stay in the store
buffer under their old number while the next region starts again at zero, and
a later commit of region 0 could commit them or leave them behind. No such
flush exists today, because every operation that flushes on its own (CSR
writes, fences, returns, micro-interrupt entry) is either a guest instruction,
a firmware operation or taken only at a commit point. The commit checker
asserts the rule on the region reset (``a_flush_settles_regions`` and
``a_translation_flush_rolls_back``) and on the flush itself
(``a_native_flush_needs_commit``), so a new flushing operation in native
bundles must first be made a commit point.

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
``ndec_gdec_flush`` empties the guest decoder alone, while the native decoder
redirects or stands stopped on a bad bundle (section "Decoders").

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

After reset F1 waits for the predictor sweep and then starts at the boot PC.
``lod_commit`` holds the one register of ``boot_address`` that the core
samples, and gives it to fetch as ``commit_fetch_boot_pc``. Its shadow PC loads
the same register one cycle after the sample, so fetch and commit start from
the same address whatever the input does later.

The decode window is not read out of the queue array. The queue keeps copies of
its two oldest blocks in two window registers, so both decoders start D1 from
flops. Each cycle the next window is chosen among the current window and the
blocks at head+2 and head+3 (or the block being pushed, when the queue holds no
more), and only the decoders' pop count selects among them. Reading the window
through the head pointer cost about half the cycle ahead of the native
decoder's D1 and made ``u_ndec/bundle_d1_q`` the worst endpoint of the core.

In F2 the page number from the ITLB is needed by the tag compare, the fill
buffer match, the device and translation cache range checks and the lookup hit.
Each of them is computed for the page of every ITLB way, and the way select is
applied last, so the ITLB's page mux never sits in front of a comparator on the
path to ``f2_accept``.

The I-cache is 128 KB, 4-way, with 64-byte lines, indexed by virtual bits 14:6.
Tags and data sit in single-port RAMs, the data as 32-byte halves per way, and
the valid bits in flops. Two line fill buffers use read IDs 0 and 1. Fetch
resumes as soon as the needed half of a line has arrived, and the line is
written into the arrays in a cycle when F1 does not read them. A refill error,
a walk fault or an address fault travels with its block, and fetch stops until
the next redirect. A mispredict costs the redirect cycle plus three cycles to
reach D1.

Translation lookup
^^^^^^^^^^^^^^^^^^

The translation lookup cache (TLC) maps a guest virtual address and privilege
to the native address of its translation. It has 1,024 entries in 256 sets of
4 ways. The set index is bits 7:0 of the hash fold of the native code contract
(``VA[8:1] ^ VA[24:17] ^ {0, VA[39:33]}``), so loop heads that sit at the same
page offset on different pages do not collide. Each way is a 256 x 106-bit
single-port RAM holding guest address bits 39:1, the privilege, a negative
flag, native address bits 39:4 and the guest physical page number of the entry
point. The 1,024 valid bits are flops.

Every guest-mode block that F1 fetches at a redirect target reads the four
ways in F1: a redirect from issue or a decoder that is not a rollback and does
not carry ``no_lookup``, a taken next-fetch guess, and a taken block prediction
that corrects F1 in F2. The guest target of a predicted EXIT is one of them. A
replayed block keeps its lookup. A native block reads them as well, for the
return address that an ``EXIT x1`` or ``EXIT x5`` in it would go to (section
"Exit prediction"). F2 compares the four tags and the held refill result (below)
with the target and ``csr_cfg.priv``.
A positive hit is used only when the guest fetch of the target translates
without a fault and its physical page equals the entry's page (with
translation off, the target's own page). Fetch then drops the guest block,
sends F1 to the native address with ``native`` set, and discards the block F1
is reading. The guest target is in F1 in cycle 0, the hit is found in F2 in
cycle 1, and the native block is in F1 in cycle 2, so a hit costs two bubbles.
A hit does not wait for the I-cache, so a missing guest line is not refilled.
A target that misses, hits a negative entry or has a different physical page
continues in guest mode.

Lookups are made only while ``dbtctrl`` enables both native execution and
translation lookup. After a rollback to guest PC P, fetch does not look up P
until ``commit_retire`` shows a guest-mode instruction at P that retired
without a trap. Only the last rollback's PC is held, and a rollback in native
mode (runahead exit) holds nothing.

Inside a runahead episode that entered in guest mode, F2 ignores every lookup
hit, and the rule is given in the interface specification, section
"Runahead". Fetch registers ``!csr_cfg.native_mode`` at the ``enter`` pulse
of ``runahead_ctrl`` and clears the flag at ``exit``. We use the flop rather
than the pulse to keep the entry logic of the other units off the F2 hit path,
which is why a hit in the enter cycle still goes native. A target that matches
an entry in the episode neither redirects nor refills, and a miss refills as
usual.

Lookup refill
^^^^^^^^^^^^^

A lookup that misses hands its target and ``csr_cfg.priv`` to the refill
engine (``lod_fetch_refill``). The engine registers the miss, and in the next
cycle it compares the target and privilege with every slot of its queue and
with its held result. A miss that is already there is dropped, and otherwise
it takes a free slot. The queue is a ring of eight flop slots, so eight
distinct misses can wait at once. We compare registered values in a cycle of
their own to keep the compare off the F2 hit path, which already ends at the
TLC ways.

The slots send their bucket reads in queue order over read ID 12, one every
second cycle at most, and up to eight reads are in flight. The bucket address
is added from the oldest waiting slot into a register and sent from the next
cycle. Because one AXI ID returns in order, each burst belongs to the oldest
slot still waiting for data. The engine compares each 16-byte beat with that
slot's target as it arrives and keeps the first match. After the last beat
the slot holds a positive entry, or a negative one when nothing matched.

The oldest complete slot then moves into the held result register, which
the TLC writes in a cycle when F1 does not read it for a guest block (the
return-address probe of a native block waits behind a held result), into the first invalid
way of the set or, with none free, the way named by a two-bit round-robin
counter. F2 compares the held result like a fifth way, so a steady loop that
reads the TLC every cycle still sees the entry. Such a loop would also keep
every later result waiting behind the held one, so when the held result has
waited eight cycles the engine holds F1 for one cycle, and the write takes
the port then. Otherwise fetch never waits for the engine. A lookup of a
block that faults or still needs its ITLB entry refills nothing.

A miss that finds all eight slots taken is dropped and looked up again at the
target's next visit. A visit is a lookup in F2, also one on a wrong path. So
in a loop whose targets miss faster than one bucket read returns, each round
refills the next eight distinct targets in the order F2 met them, provided the
round lasts longer than a bucket read. A target
that is the k-th distinct miss of the first round enters native code at its
visit ceil(k / 8) + 1. For example, take a round that calls four untranslated
routines and then a translated one. Each call target and return site misses,
and the loop head may miss as well after a mispredicted loop entry, so the
translated routine is the ninth or tenth distinct miss. It runs in guest mode
at its first two visits and in native code from the third
(``top.lookup_queue_visits``).

We keep the queue because fetch runs ahead of execution along predicted calls
and returns. With one refill at a time, the lookups of untranslated call and
return sites take the engine, and a translated routine called late in the
round misses every time, most visibly after a rollback replays a routine.

Generation and invalidates
^^^^^^^^^^^^^^^^^^^^^^^^^^

The engine registers ``csr_cfg.generation`` every cycle. In a cycle where it
changes (TLC invalidate, L1 TLB flush, SFENCE.VMA, micro-interrupt entry) or
a TLC invalidate arrives, the engine drops its held result, the registered
miss and every slot that has not shown its bucket read on AR. Slots whose
read is in flight, or shown and not yet taken, are marked stale, because AXI
can neither withdraw a shown request nor abandon a burst. A stale slot keeps
its place until its last beat arrives and then leaves the queue without
installing anything, so a fill never crosses the flush. A miss seen in F2 in
the flush cycle is dropped as well, since it compared the TLC as it was
before the flush. Stale slots still count against the eight, so misses right
after a flush may be dropped until the old reads have returned.

An error response on any beat installs nothing and pulses
``fetch_commit_lookup_error`` after the last beat, which sets
``dbtstatus.LOOKUPERR``. ``tlc_invalidate_all`` clears every valid bit.
``tlc_invalidate_line`` clears the four ways of the set that its guest address
indexes, in every privilege, which may drop other entries of the set as well.
Both answer ``fetch_commit_done`` one cycle later.

Reset clears the ring pointers, the slot valid bits, the held result and the
registered miss, so no miss is taken while reset is asserted and the first
miss after reset finds an empty queue. No bucket read returns after a reset,
because the interconnect must reset with the core (interface specification,
section "Reset").

Native fetch
^^^^^^^^^^^^

In native mode F1 fetches physical native addresses and needs neither the ITLB
nor the TLC for them, so both are read with the return address instead
(section "Exit prediction"). F2
raises an instruction access fault on a native block outside the translation
cache range, outside main memory or above 40 bits, and marks every block it
writes into the queue with the mode of its address. The next-fetch predictor,
BTB, TAGE and return stack keep native and guest blocks apart by the
``native`` bit of their keys. A native JAL or JALR follows its prediction
like a guest jump, and a direct native jump that was not predicted is
redirected by the native decoder from D2. An EXIT is predicted as well, and
fetch leaves native mode at its predicted guest target without waiting for
the exit to resolve (section "Exit prediction" below).

Branch prediction
^^^^^^^^^^^^^^^^^

The predictor answers in two steps. The 16-entry fully associative next-fetch
predictor is looked up in F1 and gives the next fetch address in the same
cycle, so a hit costs no bubble on a taken branch. In parallel F1 reads the
4,096-entry BTB (1,024 sets of 4 ways, one entry per control transfer, keyed by
32-byte block), the TAGE direction predictor (a bimodal base and four tagged
tables with 8, 16, 32 and 64 history bits, banked by BTB way, with usefulness
bits and allocation on a mispredict) and the 256-entry indirect target table.
A tagged table keeps the four banks of one set side by side in a 52-bit row,
and the bimodal table keeps four sets of four banks in a 32-bit row, so that
every array is one RAM on a macro. F2 picks the bimodal set with the two low
index bits.
In F2 the first predicted-taken transfer at or after the fetch offset is
chosen. Its target comes from the 32-entry return stack for returns, from the
indirect table for other register jumps, and from the BTB otherwise, and an
EXIT is predicted by the same rules (section "Exit prediction"). When the
choice differs from the next-fetch guess in its end, its target or the mode of
its target, F1 is redirected, so a BTB-only hit costs one bubble. F2 also
tells fetch when the chosen transfer is an exit return to the address that F1
looked up beside the block (``probe_match``, section "Exit prediction").

Each block shifts two bits into the global history (taken, and where it was
taken). Each accepted block keeps one of 32 prediction records, which
``bpu_meta_t`` names. The record restores history on a mispredict and drives
training one cycle later. A taken transfer missing from the BTB gets a way: a
free one, else one holding a conditional branch or another block's transfer,
else the round-robin way. A new conditional branch never takes the way of a
jump, call or return of its own block, and is not entered when those fill the
set, because a branch without an entry is only predicted not taken while a
lost jump costs a redirect every time. For example, a 32-byte block with two
calls, two returns and a branch that is taken once per loop keeps the calls
and returns, and only the branch mispredicts when it is taken. Training writes wait in a
four-entry queue for cycles when F1 does not read the arrays; writes that
change nothing are dropped, and a full queue holds F1 for one cycle. The RAMs
have no write mask, so a bimodal or tagged write reads its row in one free
cycle and writes the merged row in the next free one, which may be the very
next cycle. A row that the merge leaves unchanged is not written. The
next-fetch predictor trains from the block prediction one cycle after F2, to
keep its update off the F2 array path. All arrays are
cleared by a sweep of 1,024 cycles after reset, so the first fetch comes after
it. During runahead only history and the return stack move. The entry pulse
(``runahead_bpu_ctrl.save``) copies the global history, and the exit pulse
(``restore``) puts it back.

Return stack
^^^^^^^^^^^^

The return stack gives the target of every return that F2 picks. We keep it
in four parts, split by how far a call or return has gone down the pipeline,
so that nothing a wrong path does can reach an entry that is still live.

===================  ==========================  ==============================  ==============================
Part                 Contents                    Written by                      Read by
===================  ==========================  ==============================  ==============================
speculative ring     32 return addresses, each   F2, for an accepted block       F2, while the top entry is
                     with a link to the entry    predicted to end in a call      unresolved
                     below it
resolved stack       32 return addresses and a   calls and returns resolved in   F2 below the ring, and fetch
                     depth                       E5 (``int_bpu_update``)         after a mispredict
retired stack        32 return addresses and a   the same transfers when their   fetch after a commit flush
                     depth                       bundle retires at W
checkpoint stack     32 return addresses and a   a copy of the retired stack at  fetch after a rollback, a
                     depth                       every commit point outside      runahead exit or a
                                                 firmware context                micro-interrupt return
===================  ==========================  ==============================  ==============================

A push in F2 writes the return address into the ring entry at the allocation
index, links it to the current top, makes it the top and adds one to the
speculative depth. A pop follows the link and takes one from the depth. The
predicted target is the top ring entry while that entry is still unresolved,
and otherwise the entry of the resolved stack at the speculative depth. Pushes
always take a fresh entry and pops free nothing, so a wrong path can never
overwrite an entry that a right path still needs. The stacks are circular, so
calls nested more than 32 deep overwrite the oldest return addresses, as in a
plain stack.

Each prediction record keeps the return stack's checkpoint at its block, 18
bits in all.

================  =====  ===================================================
Field             Bits   Meaning
================  =====  ===================================================
``top_valid``     1      the top is a ring entry
``top``           6      ring index of the top (5-bit slot and a lap bit)
``alloc``         6      ring allocation index (5-bit slot and a lap bit)
``depth``         5      speculative depth
================  =====  ===================================================

When a transfer of the block resolves, every ring entry allocated before the
block has resolved too, and its address sits in the resolved stack at the same
depth, so the ring frees those entries. The pipeline never holds 32 unresolved
calls, but if it did, the ring would give up its oldest entry and a return to
it would read the resolved stack.

A mispredict empties the ring and sets the speculative depth to the resolved
depth after the transfer's own call or return. An EXIT through ``x1`` or
``x5`` counts as a return everywhere: F2 pops the ring for it, and its
resolution pops the resolved stack in E5 and the retired stack at W. That is
how a translated function entered by a guest call ends (``EXIT x1``). An EXIT
through any other register moves no part of the stack, as the guest jump
through that register would not, so fetch and resolution always agree on
which transfers pop. Transfers resolve in program order and no wrong-path bundle reaches
E5, so the resolved stack is then exactly the stack that the branch saw plus
its own call or return, whatever the wrong path pushed or popped. For example,
with calls nested 24 deep, say the branch at the bottom is predicted not taken
and the wrong path calls two levels deeper and returns three times. The two
wrong calls take fresh ring entries, and the three wrong returns only move the
speculative top. When the branch resolves, the resolved stack still holds the
24 return addresses, and the next 24 returns are predicted right.

Resolutions wait in a four-entry queue, one entry for each stage from E5 to
W, and move the retired stack when their bundle retires with a control
transfer. A commit flush (``commit_issue_ctrl.flush``: trap, xRET, serializing
instruction, micro-interrupt entry or return) kills bundles that have already
resolved. In the next cycle, when nothing is in F2, E5 or W yet, the queue and
the ring are cleared and the resolved stack and the speculative depth restart
from the retired stack. A rollback restarts the
resolved and retired stacks from the checkpoint stack. In guest mode every
bundle is a commit point, so the checkpoint stack follows the retired stack
exactly. In native mode it keeps the state of the last commit point, so a
rollback also forgets the calls of the discarded bundles. Firmware bundles do
not update it, so during firmware context it keeps the state of the
micro-interrupt's entry. A commit flush taken in firmware context that ends it
(the micro-interrupt return) restarts from the checkpoint stack instead of the
retired one, which forgets any call that the firmware left open, for example
through its exception handler.

A decode redirect is repaired from the checkpoint in the record of the
redirecting bundle's block. The decoder holds that bundle in its output
register in the cycle of its redirect, so ``lod_bpu`` takes both from the
decoders (``gdec_fetch_redirect`` with ``gdec_issue_bundle``, and the same for
``ndec``). For a JAL that fetch did not predict, or predicted with a wrong
target, the return stack goes back to the checkpoint and then pushes the
bundle's ``pc_next`` if the JAL is a call. For a stale taken mark it only goes
back to the checkpoint. The entries that younger blocks had taken are simply
allocated again. A refetch correction (a taken mark that splits an
instruction) has no bundle and is not repaired. The priority in one cycle is a
commit restart, then an E5 repair, then a decode repair, then the F2 push or
pop, whose block a repair always discards.

Nothing retires during runahead, so the retired and checkpoint stacks keep the
state of the runahead entry, and the checkpoint stack is the return stack's
runahead checkpoint. The ring and the resolved stack run and repair as usual on
the runahead path. The exit is a rollback, so the return stack restarts from
the checkpoint stack, which is the state just before the held bundle in guest
mode and the state at the last commit point in native mode. The global history
comes back from the copy taken at the entry pulse instead. When the exit and a
mispredict resolution come in the same cycle, the exit wins and the branch
repair is dropped. ``lod_int`` drops the update because the exit kills E5, and
``lod_bpu`` also ignores ``int_bpu_update`` while ``restore`` is set, so
neither history nor the return stack is repaired from that branch and nothing
trains on it.

Note that the history copy is the F2 state at entry, which already includes
the blocks fetched after the held bundle. After the exit those blocks are
fetched again and shift their bits in a second time. The return stack does not
have this problem, because it restarts from retired state.

Profiling sits beside the predictor in ``lod_bpu_profile`` and has its own
tables in flops, so counting never takes an array cycle from F1. The hot-target
count takes a retirement from ``commit_retire`` together with the taken flag
and target of the W bundle (``issue_commit_w``), registers it, and in the next
cycle reads, compares and writes its table entry. The flip detector takes each
conditional branch from the training step, where the prediction record tells
whether fetch predicted that branch taken, and does the same with its own
table one cycle later. Both feed one request register, ``bpu_commit_uint``,
whose valid, cause and address stay fixed until ``commit_bpu_uint_ack``. A
request that finds the register full is dropped, while its counter is reset
all the same, and nothing is counted while ``csr_cfg.firmware`` or runahead is
active or ``csr_cfg.profile_enable`` is clear. The exact counting rules are in
the interface specification, section "Micro-interrupts".

Exit prediction
^^^^^^^^^^^^^^^

We predict an EXIT like the guest transfer it stands for. A correctly
predicted exit needs no redirect, so a translated function that ends with
``EXIT x1`` returns without the mispredict that every exit used to cost, and
an exit from one translation into another costs what a lookup hit behind a
guest jump costs. The predictor tells two kinds of exit apart by the source
register, which ``lod_int`` reads when the EXIT resolves.

==================  ======================  ==========================================
Kind                EXIT source register    Target predicted from
==================  ======================  ==========================================
``CT_EXIT_RETURN``  ``x1`` or ``x5``        the return stack, which F2 pops
``CT_EXIT``         any other               the BTB entry, or the indirect table once
                                            the entry is marked indirect
==================  ======================  ==========================================

The kind travels to the predictor in ``int_bpu_update.kind`` and is kept in
the BTB entry. The decoded bundle carries ``CT_EXIT`` for both kinds, and that
is what commit reads.

Every EXIT that resolves outside runahead trains the predictor as a taken jump
does, one cycle after E5. An EXIT missing from the BTB gets a way by the
victim rule for jumps, with its kind, its guest target and the indirect flag
clear, so a new conditional branch never takes its way. When a ``CT_EXIT``
entry predicted the exit and the target was wrong, the entry is marked
indirect and the target is written into the indirect table, as for a call
through JALR. An exit that always goes to one guest address, such as the AUIPC
and EXIT that end a region, is therefore predicted from the BTB, and one whose
target changes, such as a translated guest JALR, from the indirect table after
its first miss. A ``CT_EXIT_RETURN`` entry takes no target from training, like
a return. A resolved kind that differs from the entry's rewrites the entry.
TAGE is not trained, because an exit is always taken. The next-fetch predictor
learns the block of the exit one cycle after F2, as it learns any taken block,
and its entry keeps an ``exit`` bit that marks the target as a guest address.

In F2 an exit entry of a native block is taken, and the block prediction
gives the guest target with ``pred.exit`` set. A next-fetch hit on an entry
with the ``exit`` bit does the same in F1. F1 then fetches the target in guest
mode and reads the TLC for it, as for any taken guest target. A hit in F2
sends F1 to the native routine, and a miss or a negative entry continues in
guest mode. F2 corrects F1 when the block prediction and the next-fetch guess
differ in end, target or mode, and F1 then takes the mode of the block
prediction. A replayed block goes back to F1 in its own mode. A
``CT_EXIT_RETURN`` pops the speculative ring in F2 as a return does. An exit
entry that a guest block hits through a partial tag match is taken like any
other entry, without ``pred.exit``, and fetch stays in guest mode. A predicted
EXIT flushes nothing, so its bundle and the bundles at its target follow each
other down the pipeline. The native decoder copies ``pred.exit`` to the bundle
that ends at the taken mark. A JAL under an exit mark is redirected from D2
like a JAL with a wrong target, even when its native target has the value of
the guest one, and the redirected bundle carries no ``pred.exit``.

A translated function ends with ``EXIT x1``, and the return site is often
translated as well. Looked up as its guest block enters F1, the return site's
entry would send fetch native two cycles later, and three cycles after the
exit's block when only the BTB predicts the exit. We look the return address
up earlier, beside the exit's own block, and call this read the return probe.
A native block needs neither the ITLB nor the TLC, so F1 reads both for
``bpu_fetch_return``, the return stack top of the cycle before (registered, so
that the ring's read stays off the array address). F2 checks the hit by the
rule of a guest lookup: the privilege, the entry's page against the ITLB
translation of the return address, no fault and no missing ITLB entry, the
lookup enables, the blocked rollback PC and the guest-mode runahead episode.
The block prediction sets ``probe_match`` when its taken transfer is a
``CT_EXIT_RETURN`` of a native block and the return stack top it pops is the
address that F1 looked up. A hit with ``probe_match`` corrects F1 to the
native address at once. The EXIT's block enters the queue as before, with the
guest target in ``pred.target`` for resolution, and the next-fetch predictor
still learns the guest target.

For example, a guest ``JAL`` calls a translated function whose one block ends
with ``EXIT x1``, and the return site is translated. The function's native
block is in F1 in cycle 0, with the pushed return address in
``bpu_fetch_return``, and both arrays are read for it. In cycle 1 the block is
in F2, the BTB finds the ``CT_EXIT_RETURN`` and F2 finds the hit, and in
cycle 2 the return site's native block is in F1. That is one bubble, where the
lookup of the return site's guest block would have taken two with a
next-fetch hit and three without.

No native address is kept from an earlier lookup. Each use comes from a TLC
read in the cycle before and passes the hit check in F2, so a TLC invalidate,
an SFENCE.VMA, a remapped page or a cleared enable takes effect as it would
for the guest block. A probe that misses refills nothing, because the
target's guest block makes its own lookup when fetch goes there. The probe
gives way to a waiting refill install, so native code, which would otherwise
read the TLC every cycle, never holds an install back. The exit costs what it
cost before when the block just ahead pushed or popped the return stack,
because the registered top is then stale, when an install was waiting in the
probe's F1 cycle, and when the return address misses the TLC. A ``CT_EXIT``
gets no probe, because its target comes out of the BTB only in F2.

When the bundle with the control transfer leaves E4, ``lod_int`` compares the
resolved target and mode with the predicted target and mode that the bundle
carries. The predicted target is ``pred.target`` when ``pred.taken`` is set,
and the predicted mode is guest when ``pred.taken`` and ``pred.exit`` are both
set. The resolved mode is guest when the transfer is an EXIT. The address and
mode of the bundle that follows are never looked at, because after a lookup
hit that bundle is native although the prediction was a guest target. A
difference in address or mode is a mispredict, and the bundle redirects fetch from E5 as for any mispredict: to
the EXIT's target in guest mode with a lookup (cause ``RD_EXIT``), or to the
native address otherwise. An EXIT that was not predicted, or was predicted
with the wrong target, costs a full mispredict as before, and so does a native
jump that a stale entry predicted as an exit. A correctly predicted EXIT
redirects nothing, trains, and moves the resolved stack by the rule of section
"Return stack".

An EXIT fetched on a wrong path shifts its history bits, pops the ring when it
is a ``CT_EXIT_RETURN``, and may start a TLC refill for its target. The
mispredict of the older transfer repairs history and the return stack from its
own record, exactly as after a wrong-path return, and the refill runs to its
end and installs its entry as any refill does.

In runahead an EXIT whose source register is invalid keeps its prediction, as
every transfer does. Predicted taken, it continues at the predicted guest
target without a redirect, and otherwise it falls through in native mode.
Nothing trains during runahead. A ``CT_EXIT_RETURN`` that keeps its taken
prediction pops the resolved stack as a return does, even with ``x1``
invalid, and the runahead exit restarts the stack from the checkpoint stack.
A guest-mode episode takes no lookup hit for a predicted target either.

The table gives the most bubbles that a predicted EXIT costs, counted as the
cycles between the EXIT's bundle and the first bundle of its target at W, less
one, with the code in the I-cache and the target's TLC entry installed. A
target that runs in guest mode misses the lookup or hits a negative entry. The
first two rows also hold for a ``CT_EXIT_RETURN`` whose probe was lost.

=============================================================  ============
Predicted EXIT                                                 Bubbles
=============================================================  ============
next-fetch hit, lookup hit on the target                       2
BTB hit without a next-fetch hit, lookup hit on the target     3
``CT_EXIT_RETURN`` with a hit on the return address            1
next-fetch hit, target runs in guest mode                      0
BTB hit without a next-fetch hit, target runs in guest mode    1
=============================================================  ============

An exit to guest code costs what the guest transfer it stands for costs,
because the guest decoder starts on the target while the native decoder
still holds the EXIT (section "Decoders").

Fewer bubbles show when the fetch queue holds enough blocks to cover the fetch
bubbles, and whether it does depends on the rest of the loop. Take a guest
loop that enters a translation through a lookup hit, exits from it into a
second translation and returns from that one to guest code with ``EXIT x1``.
A round has six bundles in four blocks, but fetch needs nine cycles for them,
three for each of the two blocks behind a lookup hit. The decoders keep up
with fetch, so the queue is empty when the first translation's block arrives,
and its two bundles cover one of the two bubbles of the exit into the second
translation. The other one shows, and the round takes nine cycles. While the
guest decoder still waited for the native decoder to drain, the same round
took ten cycles, with two bubbles at the exit to guest code and none at the
exit into the translation, because the slower decoders let the queue fill.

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
rules, one bundle a cycle.

The two decoders hand the queue over in different ways. The native decoder
pops a used-up head block in the cycle its last bundle enters D1, whatever
the mode of the next block. After a predicted EXIT to guest code the guest
decoder therefore starts on the target one cycle after the EXIT, one stage
behind it. For example, with the EXIT in D1 in cycle 0, the guest decoder's D1
writes the target's first instructions in cycle 1 while the EXIT is in D2.
The EXIT is in IS in cycle 2 and the first guest bundle in cycle 3. Both
decoders take the same ``issue_dec_stall``, so the guest decoder stays one
stage behind and never holds a bundle for IS while the native decoder does.
The select in IS needs no priority, and the core checker asserts that the two
never present a bundle, or redirect fetch, in the same cycle.

What the guest decoder holds at that point is younger than the bundles left
in the native decoder, so a redirect or a stop there makes it wrong-path. The
native decoder drives ``ndec_gdec_flush`` while its redirect register is
valid (a stale taken mark, a JAL under an exit mark or a refetch) and while
it stands stopped on a bad bundle. The flush empties the guest decoder's
instruction buffer, bundle and redirect registers and keeps its D1 from
consuming. None of its bundles has reached IS by then. A mispredicted EXIT,
a rollback or an interrupt empties both decoders through ``issue_dec_flush``,
as any flush from issue does.

The other direction keeps the simple rule. When the guest decoder has used up
the head block and the next block is native, it keeps the block at the head
until its instruction buffer is empty and no redirect is pending, so the
native decoder starts only after the last guest bundle has gone to IS. In the
queue, native code follows guest code only after a lookup hit, whose two
fetch bubbles cover that wait.

Issue and bypass
----------------

In IS every source operand looks for its producer. We look first inside the
bundle, where only the same-bundle paths count (a load feeding ALU, MD, FP or
store-data operands, and an ALU feeding store data), then for the youngest
older bundle in E1 to W with a slot that writes the register in the same file.
A producer found gives the operand a one-hot stage select and a one-hot slot
select. With no producer in flight the select is zero, and the operand will
take its value from the register file. Readiness is a ready bit per slot in
each stage's result register rather than a latency count. The bit is set where
the result arrives: a load hit in E3, an ALU result in E4, a multiply in E6, an
FP result in E7, and a missed load, divide or square root whenever its return
or pulse comes.

Results stay in per-stage, per-slot registers from E3 to W, and after W in the
write register (WR below). The result register of a stage is a flop loaded at
the end of the cycle, from the stage before it when the bundle moves and from
the stage itself when it holds. A result computed in E4 is therefore in E5's
register in the next cycle, or still in E4's register if E4 holds, and the
bypass reads only these flops. A select has one bit for each stage from IS to W
and one for WR. Every cycle a select bit moves from stage t to t+1 when t is
not held, from W to WR when W is not held, and out of WR always. So a select
follows its producer whatever holds its own bundle meets, and a select that has
left WR is zero again, because the file now holds the value. Because ``hold``
is a thermometer, the distance between producer and consumer can only grow.

Register read
^^^^^^^^^^^^^

Each operand reads the register file in the stage before its read stage, and
the value goes into a flop of the read stage. No operand data travels down the
pipe. Between IS and its read stage an operand is only a register number,
which the bundle carries anyway, and a select. The one bit kept after a read
stage is the invalid bit of a load/store base, which the E3 result needs in
runahead.

================================  ==========  ==========  =========================
Operand                           Port stage  Read stage  Files
================================  ==========  ==========  =========================
LS0, LS1 base (A)                 IS          E1          integer
LS0, LS1 store data (B)           E4          E5          integer and FP
ALU0, ALU1, MD (A, B)             E3          E4          integer
FP0, FP1 first source (A)         E3          E4          integer and FP
FP0, FP1 second and third (B, C)  E3          E4          FP
================================  ==========  ==========  =========================

A port exists only on a file that its operand position can name, in either
decoder. FP stores take their data from the FP file, and the conversions and
moves from integer (FCVT.S.W to FCVT.D.LU, FMV.W.X, FMV.D.X) take their first
source from the integer file. Every other FP operand is FP, and every ALU,
multiply, divide and address operand is integer. A position on both files has
a port on each and picks by the operand's type. That makes 12 integer and 8 FP
operand ports, and one more integer port in W reads the register that names the
guest PC of a native commit point. An integer read of ``x0`` gives zero.

In its read stage an operand takes the bypass when its select is set and the
flop when it is zero. An operand that is not used, and the CSR immediate in the
ALU0 operand A of a system bundle, are written into the flop by the port and
never have a select.

Write register
^^^^^^^^^^^^^^

When the bundle in W leaves, its register writes, as ``lod_commit`` answered
them in that cycle (``write_mask`` applied, and ``csr_rdata`` in place of the
ALU0 result when ``csr_rd_valid``), go into the write register. It holds one
entry per slot with the file, register number, data and invalid bit. In the
next cycle, WR, the entries write the register files. The file write enables
therefore come from flops, and commit's decision never drives them in the
cycle it is made. When a bundle writes one register from two slots (an illegal
bundle) only the later slot's entry is kept, so the write register names each
register at most once.

Every read port is write-through from the write register. The port compares
its register number and file with the seven entries and takes the matching
entry's data and invalid bit instead of the file's. The W port for the guest PC
does the same, and then takes the W bundle's own write of that register if it
has one. The write register is never killed by a flush, because its bundle has
already retired.

Bypass
^^^^^^

The bypass of an operand position lists only the stage and slot pairs where a
result can be ready when that operand is in its read stage. The producer is in
the read stage or older, and a result is normally in the register of the stage
after its result stage. A stage that holds keeps the result it computed in its
own register, so the base can also find a load in E3 and an ALU result in E4.
Those two pairs are ready only from the second cycle of a hold. FP operands B
and C only need the slots that write the FP file.

===============================  ===============================================  =======
Operand                          Sources (stage: slots)                           Count
===============================  ===============================================  =======
base (E1)                        E3: LS; E4: LS, ALU; E5 to W: all; WR: all       41
ALU, MD and FP A (E4)            E4: LS; E5 to W: all; WR: all                    37
FP B and C (E4)                  E4: LS; E5 to W: LS, FP; WR: LS, FP              22
store data (E5)                  E5 to W: all; WR: all                            35
===============================  ===============================================  =======

Every result is still forwarded from every stage between completion and its
register write. A select that names a stage outside the list of its position
would name a stage where the result cannot be ready yet, and it reads as not
ready, so the operand waits. The integer bypass stays one cycle, the load-use
three and the FMA chain four.

Held stages
^^^^^^^^^^^

An operand that is not ready in its read stage holds that stage. The port stage
in front of it holds as well, and its port reads again every cycle with the
held bundle's register numbers, because the ports are combinational. In the
read stage itself a select keeps following its producer, through W and WR. The
only way the files change while the pipe holds is through the write register
(a restore comes with a flush), so while a read stage holds, each of its
operand flops takes the write register's entry whenever that entry writes the
operand's register. Reading the file and the bypass again every cycle would
give the same value.

Worked examples
^^^^^^^^^^^^^^^

Cycles count from the producer's issue: it is in IS in cycle 0, in W in cycle 8,
in WR in cycle 9, and the file holds its result from cycle 10.

*Write-through* (design review of the late register read, row 19). The
producer ``add x5`` is in ALU0. The consumer ``add x6,x5,x3``, issued in cycle
6, finds ``add x5`` in E6 and takes the select E6/ALU0. In cycle 9 the consumer
is in E3 and reads ``x5``. The file still holds the old value, but the
write register's ALU0 entry writes ``x5``, so the port takes its data. In cycle
10 the consumer is in E4 and its select has left WR, so the flop gives ``x5``.
Without write-through the flop would hold the old ``x5`` and nothing in the
bypass would still show the new one. The same timing meets a base operand at a
distance of nine (its IS read in cycle 9, where the scoreboard looks at E1 to W
only and finds no producer) and store data at a distance of five (its E4 read
in cycle 9).

*A select that moves* (row 20). Native bundle B0 holds ``add a5`` in ALU0 and
``mul a6`` in MD. B2, issued in cycle 2, reads ``a6`` and holds in E4 in cycle
6, because the product is ready only when B0 reaches E7 in cycle 7. B3, issued
in cycle 3, reads ``a5`` and takes the select E3/ALU0. It holds in E3 in cycles
6 and 7 while B0 moves on, and its select moves with B0 to E6 and E7. In cycle
8 B3 is in E4 and its select names W, where B0 now is. A select that stayed
where IS put it would read whatever bundle sits in E3 by then.

*A held read stage* (row 20). ``addi t0`` in ALU0 is issued in cycle -3, B0
with ``fmadd.d fa0`` in FP0 in cycle 0, and B1 with ``fadd.d fa1,fa0,fa2`` in
FP0 and ``add t1,t0,t2`` in ALU1 in cycle 1. B1 is in E4 from cycle 5 and waits
for ``fa0`` until cycle 8, when B0's result is in W. Its ALU1 operand ``t0``
was read from the file in cycle 4, while ``addi`` was still in E7, and holds an
old value. Its select names W in cycle 5 and WR in cycle 6, and in cycle 6 the
write register writes ``t0``, so the held E4 flop takes the new value. From
cycle 7 the select is zero and the flop is right. Without the flop update, B1
would compute ``t1`` from the old ``t0`` in cycle 8.

*Checkpoint after the write register* (row 21). Native bundle B0 writes ``x5``
and is in W in cycle t. The commit bundle C0 follows in W in cycle t+1, while
B0's ``x5`` is in the write register, and the file takes ``x5`` at the end of
that cycle. In cycle t+2 C0's own writes are in the write register, and the
checkpoint copies the file merged with the write register, which has B0's
``x5`` from the file and C0's writes from the write register. A copy in cycle
t+1 from the file alone would keep the old ``x5``, and a rollback in the next
region would lose B0's write. A rollback whose W cycle is t+2 restores from the
same merged view, because the checkpoint forwards the working registers in its
copy cycle. Runahead entry takes the checkpoint in the same way.

Checkpoint, restore and runahead
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The working registers that ``lod_issue`` gives ``lod_commit``
(``issue_commit_regs_x`` and ``issue_commit_regs_f``, x0 to x31 and f0 to f31)
are the files merged with the write register. This is the state after every
bundle that has left W, so ``lod_commit`` needs no change for the write
register and its copy one cycle after the commit point stays flop to flop from
its side.

A restore writes the lower half of both files in the cycle it comes from W. In
that cycle the write register writes too, and the restore wins in the lower
half. The write register's writes of the upper half go through, and every
invalid bit of both files is cleared. ``lod_commit`` sends an empty
``write_mask`` with every restore, whatever its cause (a rollback at W, a
runahead exit or an interrupt in runahead) and whatever the state of the bundle
in W. So the write register loads nothing in a restore cycle, and nothing lands
on the restored registers a cycle later. The issue unit's checker asserts both.

The restore is the one decision of ``lod_commit`` that acts on the files in the
cycle it is made. It is a single control bit, and its data comes from the
checkpoint flops, or in a copy cycle from the merged view, which starts at the
write register's flops. Delaying it by a cycle would need the checkpoint to
keep its restore view for one more cycle as well, so we keep it and time it.
The write register removes the wide per-slot write enables and the W result
data from the file inputs, which was the path that failed.

In runahead the invalid bits travel with the data: a result register, the
write register and the files each keep one invalid bit per value, and the ports
and the bypass return it with the data. ``x0`` is never written and never
invalid.

=====  ============================================================
Stage  Stalls when
=====  ============================================================
IS     a serializing bundle waits for the pipeline to empty
E1     a base operand is not ready
E2     the load/store unit stalls
E3     the load/store unit stalls
E4     an operand is not ready, or a divide or square root finds its
       unit busy
E5     store data is not ready
W      the bundle is incomplete, or commit holds it
=====  ============================================================

``hold[s]`` is the OR of the stalls from ``s`` up to W. The load/store stalls
and commit's ``w_hold`` never depend on ``issue_pipe.hold`` in the same cycle,
which keeps the stage control free of combinational loops.

This design replaced one that read every operand in IS and carried its 64-bit
value to the read stage, with every carried copy watching W. That issue unit
could not be routed at 400 MHz.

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
                           serves), ``lod_lsu_victim`` (victim way and evicted rows),
                           ``lod_lsu_fill_read`` (tag compare and merged rows) and
                           ``lod_lsu_fill_drive`` (array ports, MSHR allocation and
                           results)
``lod_lsu_write``          array write stage, port arbitration and store drain
``lod_lsu_miss``           MSHRs, writeback buffer and the bus channels
``lod_lsu_rsc``            runahead store cache
``lod_lsu_arrays``         tag and data RAMs of both copies, valid, dirty and
                           prefetch mark bits
``lod_lsu_prefetch``       stride prefetcher: table, request queue and counts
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
forward from (partial overlap, or a                                  overlapping stores to drain
synonym store)
load or store to device memory (below        ``EVT_DEVICE_NATIVE``   performed in order as the
``MEMORY_BASE``)                                                     oldest access
load in ``LS1`` overlapping the store in     ``EVT_ILLEGAL_BUNDLE``  never paired by the guest
``LS0`` of its own bundle                                            decoder; firmware: raised
checking store overlapping an entry of its   ``EVT_ALIAS_FAULT``     no alias attributes
check mask
guest-class store, AMO or SC to a page       ``EVT_CODE_MODIFIED``   guest mode: the same cause,
whose DTLB entry has ``translated`` set                              taken as the micro-interrupt;
                                                                     firmware: no check
fault-only-first vector load faults above    ``EVT_VL_SHORTENED``    ``vl`` shortened at W and every
element 0                                                            younger bundle flushed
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
E3 cycle beside the store buffer check and adds no stall. When the store is in
``LS0`` and the overlapping load is in ``LS1`` of the same bundle, the bundle
is illegal as well, and only the illegal bundle is reported
(``EVT_ILLEGAL_BUNDLE`` on ``LS1``). The store gives up its alias fault only
when ``LS1`` holds a valid load without a fault of its own. A store, an atomic
or a faulting load in ``LS1``, or an empty ``LS1``, leaves the alias fault on
the store. The same holds when the store also finds the store buffer full of
gated stores, because ``LS1`` then reports nothing.

============================================  ===========================================
Event                                         Entries cleared
============================================  ===========================================
commit of region R                            the entries of region R; a protected load
                                              of region R leaving W in that cycle is not
                                              written
rollback (``clear_alias``)                    every entry
runahead exit (``clear_runahead``)            every entry
============================================  ===========================================

Entries of a younger region survive an older region's commit. A check mask
should name only entries that the store's own region has written before the
store or in its bundle. An entry last written in an older region is seen by the
store while that region's commit point is still between E4 and W, and not once
the commit point has left W, so the outcome depends on timing. Because a load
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

The LSU checker asserts that no guest-class store enters the D-cache arrays or
the bus inside the range. It marks every store buffer entry of a guest-class
store that touched the range under the range in force when it was written, and
fails when such an entry leaves the buffer, whether the fill engine merges it
into its row (the array write one cycle later is a plain copy of that row) or
it goes to the bus as a device store. It also checks the row write of every
atomic against the range.

Code modification
^^^^^^^^^^^^^^^^^

The memory unit fills each DTLB entry with the ``translated`` bit of its
physical page, read from the translated-page bitmap. A guest-class store, AMO
or SC whose DTLB entry has ``translated`` set raises ``EVT_CODE_MODIFIED`` in
E2, with the store's virtual address in ``tval``, after every exception and
protection check. The store is not written to the store buffer. In guest mode
commit takes the code-modification micro-interrupt precisely at the store, and
in a native region bundle the region rolls back and the store raises the
micro-interrupt on replay. Firmware context is not checked.

With data translation off, a guest-class store, AMO or SC still looks up the
DTLB while native execution is enabled and the bitmap base is not zero. It
looks for a bare entry, an identity page that carries only the translated bit,
and on a miss sends a request marked bare (``lsu_mmu_dtlb_bare``) with the
physical page number as the VPN. Bare entries match bare lookups only and
translated entries translated lookups only, so a store waits for a bare fill
once per page. Loads never need the bit and look up nothing while translation
is off. An access fault on a bare fill (a bus error on the bitmap read) is the
store's access fault.

Stride prefetcher
^^^^^^^^^^^^^^^^^

The prefetcher (``lod_lsu_prefetch``) sits beside the pipes and behind them. It
learns from the loads that leave E3, keeps its requests in a small queue, and
borrows two resources of the cache: a pipe's tag port in a cycle when the pipe
does not need it, and a fourth MSHR allocation port with the lowest priority.
What it does is specified in the interface specification, section "Stride
prefetcher". This section says how.

=============================  ===================================================
Block                          Holds
=============================  ===================================================
``lod_lsu_prefetch``           enable, clear and event counts, and the two blocks
                               below
``lod_lsu_prefetch_table``     the 32 entries in flops, the training stage T1 and
                               the address stage T2
``lod_lsu_prefetch_queue``     the enqueue stage T3, the four-place queue, the tag
                               check and the allocation
=============================  ===================================================

Load names
""""""""""

The pipes carry each load's name from IS. ``lod_lsu`` sees the bundle in IS
(the same decoder outputs that the issue unit takes) and forms the 5-bit index
and 13-bit tag of each load/store slot there: the guest PC of the slot's
instruction (``pc_second`` for the second of a pair) in guest mode, or the
bundle address with the pipe number in native mode. An E1 register loads the
pair whenever E1 does not hold, which is exactly when the issue unit loads its
own E1 bundle register, and the E2 and E3 records carry it on. The prefetch
checker asserts that E1 never takes a bundle while IS holds none. Forming the
name in IS keeps the hash off the E3 paths.

Training, T1 and T2
"""""""""""""""""""

In its first E3 decision cycle (``e3_first``) each pipe sends a training
event to T1: the index and tag, virtual address bits 15:0, the physical page,
and whether it trains (a load with an address and no fault) or predicts (a
runahead load whose access is invalid). T1 is one cycle later and is
registered, so nothing of E3's late logic reaches the table.

T1 reads the two entries with a 32:1 multiplexer per pipe, compares tags,
forms the 16-bit difference, decides the new count and stride, and writes the
entries back at the end of the cycle. A replay (a difference of 0, or a marked
entry whose difference has the other sign than its stride) writes back the
entry's own stride and count, and makes no request. The zero test and the sign
compare run beside the stride compare, and the replay choice adds one
multiplexer level in front of the entry's write data. Because the write lands
before the next T1 read, consecutive loads of one entry see each other's
updates without a bypass. When both pipes name the same index, ``LS1``'s event
is masked before the read, so one entry is never written twice in a cycle. A
confident training load registers into T2 its page offset, its stride and
``DISTANCE``. A prediction registers ``last``, its stride and a multiplier of
1, and T1 itself advances ``last``, which needs only the 12-bit page-offset
sum that T1 also uses for the page check of a prediction.

T2 multiplies the 13-bit stride by the 4-bit multiplier (four shifted partial
sums), adds the 12-bit offset, and drops a request whose sum leaves 0 to 4095
(*page*). It also drops a request whose page lies below the memory base
(*device*). The stride and the multiply are kept out of T1 so that the table
read, the compare and the write stay within one cycle at 400 MHz.

Runahead moves ``last`` past the addresses that the exit will replay, by the
loads that train in the episode and by the predictions, and the pipeline also
holds younger loads that trained before the episode began. The replay of the
missing load therefore finds a difference of some strides backwards, and
before the marks it took that as a new stride and cleared the count. A linked
list whose every node misses never became confident that way, because each
node's load was replayed before the next node could repeat its stride. The
marks are one flop per entry (``ahead_q``). All of them are set while
``runahead_ctrl.active`` is high and in the cycle after, which covers a
runahead load's event that reaches T1 one cycle after the exit. A training
write clears its entry's mark at other times. Only the first load of each
entry after an episode can be a replay against the stride, so a stream that
changes direction outside runahead is learnt as before.

The table holds 32 entries of 74 bits (valid, 13-bit tag, 16-bit ``last``,
28-bit page, 13-bit stride, 2-bit count, mark), 2,368 flops in all, below the
RAM limit of 4,096 bits. ``ENABLE`` at 0 and a clear (``commit_lsu_ctrl.prefetch_clear``,
which commit raises for SFENCE.VMA and a ``satp`` write) reset every valid bit
and keep T1 from writing in that cycle.

Queue, T3
"""""""""

T3 compares each of the two requests with the translation cache range
(*range*), with the lines of the queue and with each other (*duplicate*), and
writes up to two requests into free places of the queue (*full* when none is
free at the start of the cycle). Places are numbered 0 to 3 and every pick is
by lowest number. Each place holds a valid bit, the 34-bit line, the 8-bit set
and a checked bit.

Tag check
"""""""""

A pipe's tag port is free for the prefetcher when no load needs its read: the
access entering E2, if any, is a plain store, and the access in E2 is absent,
a plain store, or held while W waits on a long refill. The last case is what
gives dense loops a check at all. A stream such as ``c[i] = a[i] + b[i]`` keeps
an access entering both pipes every cycle while it hits, and holds both E2
stages while it misses, so a rule that waited for an empty E2 would never
check. The long refill is ``w_long_wait``: the oldest pending load is in W and
waits on an MSHR that is still probing, waiting for the bus or receiving
beats. Its fill is then at least three cycles away, so the held load, whose
``e2_fresh_q`` the check clears, reads its row again in the next cycle and is
fresh again before W can leave. Runahead entry ends the hold at once, which is
the one case where a check costs the held load a cycle.

In such a cycle, when the fill engine and the write stage leave the port to
the pipe, the lowest place that is not checked and not being checked puts its
set on that pipe's array address, ``LS1`` first. The pipe's array read then
belongs to the prefetcher, and no access reads the result. In the next cycle the queue compares the tag row of that copy with the line,
using the valid bits of the set from a third read port of the valid flops. A
hit drops the request (*cached*). A miss sets the checked bit, unless the fill
engine or the write stage writes that set in this cycle, which leaves the
request unchecked as for an access held in E2. Both copies hold the same
tags, so either port will do.

A refill of the place's line that completes (``fill_done``) in the compare
cycle or later clears the checked bit. The MSHR of a refill stays in use until
the cycle of its ``fill_done``, and the valid bit is written in that cycle, so
a request that saw the line neither in the tags nor in the MSHRs can never
allocate a line that is already cached. Without this rule a request checked
before a demand refill wrote its line could allocate it again in the same set.

Allocation
""""""""""

The lowest checked place is offered to the MSHRs on a fourth allocation port
when the range still allows its line. ``lod_lsu_miss`` serves the port after
the two pipes and the fill engine. It merges it with no entry: a line that
matches an entry in use, or an allocation of the same cycle, is reported as a
match and the request is dropped (*in flight*). Otherwise the port is granted
only when the prefetch bits of the MSHRs count fewer than ``MSHRLIMIT`` at the
start of the cycle and at least three data entries are still free after the
other three ports, so at least two are free after it. The free count comes at
the end of the chain of grants, but it drives only the MSHR and queue
registers. A granted request leaves the queue as issued. A request that is
neither granted nor matched stays checked and is offered again in the next
cycle.

Each data MSHR has a prefetch bit, set by a fourth-port allocation and cleared
when any of the other three ports merges into the entry. A merge by a pipe in
E3 (a load) into an entry with the bit set is reported for ``dbtpfused``; two
pipes merging into one entry in a cycle count once. Nothing else in the MSHR
differs, so the probe, the read, the writeback wait, the victim and the fill of
a prefetch are those of any refill, and an error response on an entry whose
bit is still set simply finds no pending load, drain or walk waiting on it.

Ordering rules
""""""""""""""

The request path reads the cache state in one cycle and writes it later, so
its safety rests on the cycles below, which the memory ordering models check
with a prefetch in flight.

* A refill writes its tag row one cycle after the engine issues its first row
  and its valid bit in the cycle of its ``fill_done``, and its MSHR is free
  from the next cycle. A request that saw neither its line in the tags nor an
  MSHR for it therefore never allocates a line that is cached.
* ``fill_done`` of the line in the compare cycle or any later cycle sends a
  request back to its tag check.
* A write of the set by the fill engine or the write stage in the compare cycle
  leaves the request unchecked.
* Any merge of another port clears the MSHR's prefetch bit in the cycle of the
  merge, also when the fill completes in that cycle.
* A load that merges in the cycle of a ``fill_done``, an error's included,
  retries its lookup instead of waiting on the MSHR.
* A prefetch's MSHR probes the other sets before its read, and the wait for a
  writeback of the same line is decided when the read is sent, after the
  probe.

Marks and the used count
""""""""""""""""""""""""

The valid and dirty flops of the D-cache gain a third bit per line, the mark.
The fill engine writes it when it installs a line (the last row of
``ENG_WRITE_LINE``), with the entry's prefetch bit, cleared if a pipe merges
into the entry in that same cycle. Each pipe reads the marks of its set with
the valid bits in E2. In the first E3 decision cycle a load that hits a marked
way counts one and clears the mark. An E2 read in the cycle of such a clear is
masked with it, so the next load cannot count the same line again, and when
both pipes hit the same set and way only ``LS0`` counts. A fill writing the
mark of a way wins over a clear in the same cycle.

Events and counters
"""""""""""""""""""

``lod_lsu_prefetch`` adds up each cycle's events and registers them in
``lsu_commit_status``: ``prefetch_issued`` (0 or 1), ``prefetch_dropped`` (0 to
8: two each from T2 and T3, one from the tag check and one from the
allocation, or everything waiting at a clear) and ``prefetch_used`` (0 to 2).
The commit unit adds them to the counters in the next cycle, so an event
reaches its counter two cycles after it happens. The counters live in
``lod_commit_prefetch`` with the ``dbtprefetch`` register, whose fields reach
the LSU through ``csr_cfg``.

Checks
""""""

The prefetch checker (``lod_lsu_prefetch_checker``) asserts that a request in
T3, a queue place and an allocation on the fourth port never name a device
line or a line in the range, that each request's line lies in the page of the
load that made it at the offset of the request rule, that the fourth port is
never granted with fewer than three data entries free after the other ports or
at the limit, that two data entries are free in the cycle after a prefetch
allocation, that the queue never holds one line twice, and that every request
is counted once.
Its cover points hit each drop reason, a merge of a demand load into a
prefetch's MSHR, and an error response on a prefetch with and without a demand
access joined. ``make formal`` proves the page, device and range property on
the table and queue alone at four entries and two places, as an immediate
assertion, and the checker runs the same property as a concurrent assertion
in every simulation.

Vector unit
-----------

This section specifies the vector unit ahead of its integration. The integer
and FP lanes, the guest decoder's vector front and the register file exist as
modules with their own unit benches (sections "Vector integer lanes", "Vector
FP lanes", "Vector front of the guest decoder" and "Register file module"),
and ``lod_pkg`` holds the standalone vector types. The rest of ``lod_vpu``,
the vector paths of issue, commit and the load/store unit and the ``vec``
fields of ``uop_t``, ``bundle_t`` and ``w_bundle_t`` are not built yet, so
``lod_core`` still implements RV64GC without V.

The vector extension adds one unit, ``lod_vpu``, and work in five others. The
FP slots become FP/vector slots: ``FP0`` and ``FP1`` each hold a scalar FP
micro-op for ``lod_fpu`` or a vector arithmetic micro-op for ``lod_vpu``, whose
pipes V0 and V1 belong to those slots. Vector loads and stores use ``LS0`` and
``LS1`` and the load/store pipes. ``lod_issue`` keeps the scoreboard of the
vector registers, of ``vl`` and of the reduction carry and moves vector
micro-ops with their bundles like any others. ``lod_vpu`` holds the data: the
register file, its copy of ``v0``, the per-stage result registers, the bypass
multiplexers, the write register and the shadow copy. So issue decides when an
operand is ready and where it comes from, and the vector unit moves the 128-bit
values.

=============================  =================================================
Block                          Holds
=============================  =================================================
``lod_vpu``                    file, ``v0`` copy, shadow copy, result registers
                               E5 to W, write register, bypass, reduction carry
``lod_vpu_lane`` (V0, V1)      integer, fixed-point, mask and FP lanes of one
                               pipe, E4 to E7
``lod_vpu_permute`` (V0)       slides, gathers, compress, ``viota``, ``vid``,
                               element 0 moves, population count and first set
``lod_vpu_iterate`` (V0)       divide, remainder, square root and FP reduction
                               steps, one element at a time
=============================  =================================================

The lane datapaths live in their own packages (``lod_vpu_pkg`` for the integer,
fixed-point and mask lanes, ``lod_vpu_fp_pkg`` for the FP lanes). The types
that ``lod_vpu`` exchanges with the other units are in ``lod_pkg``.

Parts
^^^^^

A vector instruction runs as a sequence of parts, each a micro-op on one
register of each group it touches (the native code contract gives the encoding
and the element range of a part). The guest decoder cracks each instruction
into its parts, and a native translation holds the parts itself. Every part
writes its destination register whole, taking the elements it does not compute
from the old destination, which it reads as an operand. A part with no element
below ``vl`` writes the old value back, with one exception: the last part of a
reduction writes the running value (with nothing of its own added) to element 0
of ``vd`` whenever ``vl`` is above 0, and the parts between pass the carry on
unchanged. For example, ``vredsum.vs v1, v2, v4`` at ``e32,m2`` with ``vl = 3``
writes the sum that part 0 passed on from its last part, which covers elements
4 to 7 only. This keeps the register write a plain 128-bit write, and it is why
a part that writes a register another part of the same instruction also writes
must wait for it.

The decoders give each part the registers it touches, so the scoreboard and the
file add no offsets. In D2 the base registers of the instruction, ``PART``,
``SRC`` and the EMUL of each operand give ``rd``, ``rs1``, ``rs2`` and ``rs3``
of the micro-op, ``rs3`` being the old destination (or a store's data). The
mask ``v0`` is read when ``vm`` is 0.

Cracking
^^^^^^^^

``L`` below is the number of registers of the widest group, at least 1 (LMUL,
or 2 × LMUL for widening and narrowing), and ``p / 2`` rounds down. Parts run
in the order given.
"Paired" parts go two to a bundle, ``2j`` and ``2j + 1`` in ``FP0`` and
``FP1`` or in ``LS0`` and ``LS1``. Every other part is alone in its bundle. A
vector instruction is never paired with another instruction. Each part also
reads ``vl`` and, when it is masked or uses ``v0`` as an operand, ``v0``.

.. list-table::
   :header-rows: 1
   :widths: 24 14 16 46

   * - Instruction class
     - Parts
     - Pipes, pairing
     - Each part reads
   * - single-width integer, fixed-point and FP arithmetic, merges, moves
       (``.vv``, ``.vx``, ``.vf``, ``.vi``)
     - L
     - V0, V1, paired
     - register ``p`` of ``vs1`` and ``vs2``, the scalar, old ``vd`` register ``p``
   * - integer multiply, multiply-add, ``vsmul``
     - L
     - V0, alone
     - as above, old ``vd`` as the addend of the multiply-adds
   * - integer divide and remainder, FP divide, ``vfrdiv``, ``vfsqrt``
     - L
     - V0, alone, iterative
     - as single-width
   * - FP fused multiply-add
     - L
     - V0, V1, paired
     - as above, old ``vd`` as the addend
   * - widening (``vw*``, ``vfw*``, the widening multiply-adds)
     - 2 × LMUL
     - paired (V0 alone for multiplies)
     - half ``p mod 2`` of source register ``p / 2``, a wide source's register
       ``p``, old ``vd`` register ``p``
   * - narrowing (``vn*``, ``vnclip*``, ``vfncvt``)
     - 2 × LMUL
     - V0, V1, alone
     - wide ``vs2`` register ``p``, half ``p mod 2`` of ``vs1`` register
       ``p / 2``, old ``vd`` register ``p / 2`` (written by part ``p - 1``
       when ``p`` is odd)
   * - ``vzext``, ``vsext`` (``.vf2``, ``.vf4``, ``.vf8``)
     - LMUL
     - V0, V1, paired
     - fraction ``p mod f`` of ``vs2`` register ``p / f``, old ``vd`` register ``p``
   * - compares, ``vmadc``, ``vmsbc``, FP compares (mask result)
     - LMUL
     - V0, V1, alone
     - register ``p`` of the sources, old ``vd`` (written by part ``p - 1``)
   * - ``vadc``, ``vsbc``, ``vmerge``, ``vfmerge``
     - LMUL
     - V0, V1, paired
     - as single-width, with ``v0`` as carry or select
   * - integer reductions, ``vwredsum[u]``
     - LMUL
     - V0, alone
     - ``vs2`` register ``p``; part 0 ``vs1`` element 0, later parts the
       reduction carry; the last part old ``vd``
   * - FP reductions, ordered, unordered and widening
     - LMUL
     - V0, alone, iterative
     - as integer reductions
   * - mask-register logical (``vmand.mm`` to ``vmxnor.mm``)
     - 1
     - V0
     - ``vs1``, ``vs2``, old ``vd``
   * - ``vcpop.m``, ``vfirst.m``
     - 1
     - V0
     - ``vs2``; writes an integer register
   * - ``vmsbf``, ``vmsif``, ``vmsof``
     - 1
     - V0
     - ``vs2``, old ``vd``
   * - ``viota.m``
     - LMUL
     - V0, alone
     - ``vs2`` (one register), old ``vd`` register ``p``
   * - ``vid.v``
     - LMUL
     - V0, alone
     - old ``vd`` register ``p``
   * - ``vmv.x.s``, ``vfmv.f.s``
     - 1
     - V0
     - ``vs2`` register 0; writes an integer or FP register
   * - ``vmv.s.x``, ``vfmv.s.f``
     - 1
     - V0
     - the scalar, old ``vd`` register 0
   * - ``vslideup``, ``vslidedown`` ``.vx``
     - one per pair ``(d, s)``: ``s ≤ d`` up, ``s ≥ d`` down; L(L+1)/2
     - V0, alone
     - ``vs2`` register ``s``, the offset, old ``vd`` register ``d``; by ``d``,
       then by ``s``
   * - ``vslideup``, ``vslidedown`` ``.vi``
     - the pairs the immediate reaches, at most 2 per ``d``, and ``(d, d)``
       for a ``d`` that no source register reaches
     - V0, alone
     - as above
   * - ``vslide1up``, ``vslide1down``, ``vfslide1up``, ``vfslide1down``
     - 2L - 1: ``(d, d)`` and ``(d, d ∓ 1)``
     - V0, alone
     - as above; element 0 (up) or element ``vl - 1`` (down) takes the scalar
       in the last part of its destination register (``(d, d)`` up, ``(d, d +
       1)`` down when it exists), and no part takes it from ``vs2``
   * - ``vrgather.vv``, ``vrgatherei16.vv``, ``vrgather.vx``
     - one per destination part and source register: L × LMUL (a fractional
       LMUL counts as 1), by part, then by ``s``
     - V0, alone
     - the index part (``vs1`` or the scalar), ``vs2`` register ``s``, old
       ``vd`` register of the part
   * - ``vrgather.vi``
     - L
     - V0, alone
     - the one source register that holds the immediate's element, or the
       last register of ``vs2`` when the immediate lies past the group
   * - ``vcompress.vm``
     - pairs ``s ≥ d``: L(L+1)/2
     - V0, alone
     - ``vs1`` (the mask), ``vs2`` register ``s``, old ``vd`` register ``d``;
       by ``d``, then by ``s``
   * - ``vmv1r.v`` to ``vmv8r.v``
     - 1, 2, 4, 8
     - V0, alone
     - ``vs2`` register ``p``
   * - unit-stride load or store, fault-only-first
     - EMUL (1 if fractional)
     - LS0, LS1, paired
     - base, old ``vd`` register ``p`` (load) or ``vs3`` register ``p`` (store)
   * - whole-register load or store
     - NF
     - LS0, LS1, paired
     - as above; no mask and no ``vl``
   * - ``vlm.v``, ``vsm.v``
     - 1
     - LS0
     - as above, with ``ceil(vl / 8)`` byte elements
   * - strided
     - EMUL
     - LS0, LS1, paired
     - as unit-stride, and the stride
   * - indexed, ordered and unordered
     - max(data EMUL, index EMUL)
     - LS0, LS1, paired, except loads whose index EEW is above SEW, alone
     - as unit-stride, and the index register of the part
   * - segment (unit-stride, strided, indexed)
     - NF × the number of ranges (max(data EMUL, index EMUL, 1) for loads;
       stores use ranges of at most 16 / NF segments), range by range, field by
       field
     - LS0, LS1, fields of one range paired
     - as the mode, for field ``SRC`` of range ``p``
   * - ``vsetvli``, ``vsetivli``, ``vsetvl``
     - 1 SETVL
     - ALU0
     - ``rs1`` (and ``rs2`` for ``vsetvl``), ``vl`` for AVL source 3

The reduction carry is one 64-bit register in ``lod_vpu``. A reduction part
other than the last writes its running value to the carry at W instead of to
``vd``, and the next part reads it. The carry is needed because V 1.0 lets the
destination of a reduction be a register of the ``vs2`` group: a running value
kept in element 0 of ``vd`` would overwrite a source element that a later part
still reads (design review, row V10). The parts of one reduction therefore
follow each other with no other reduction part between them, which the guest
decoder always does, and which native code must do as well.

A slide down or a gather can have body elements whose source index is VLMAX or
more, and V 1.0 writes zero to them. The first part of each destination
register writes these zeros, along with the elements whose source lies in its
own register, and the later parts of that register keep them as old
destination. This is why every destination register of a slide down gets at
least one part, even when the immediate reaches no source register. For
example, ``vslidedown.vi v8, v16, 31`` at ``e8,m2`` with ``vl = 32`` has the
parts ``(0, 1)``, which writes element 31 of ``vs2`` to element 0 and zeros
above it, and ``(1, 1)``, which writes zeros to all of ``v9``.

Two paired parts never write the same register, because each would take the
other's elements from the value before the bundle and one write would be lost.
The pairing above keeps to this, with one exception that the decoder checks:
an indexed load whose index EEW is above SEW has several parts per data
register (``vluxei64.v v1, (a0), v8`` at ``e8,m1`` has eight parts, all
writing ``v1``), so its parts are cracked alone, one bundle each, and each
reads the old ``vd`` that the part before wrote. A load part's result is
ready at E4, so the chain adds no stall to the element sequencer's cycles.

For example, ``vsetvli t0, a0, e32, m2`` followed by ``vwadd.vv v8, v2, v4``
gives four parts in two bundles: parts 0 and 1 (``v8`` and ``v9`` from ``v2``
and ``v4``) in ``FP0`` and ``FP1``, then parts 2 and 3 (``v10`` and ``v11``
from ``v3`` and ``v5``). ``vmslt.vv v0, v8, v16`` at ``m4`` gives four bundles,
each reading the ``v0`` that the one before wrote, so they issue four cycles
apart.

Guest decoder
^^^^^^^^^^^^^

``lod_gdec`` keeps the ``vtype`` and the ``vstart`` that its next instruction
sees. It cracks a vector instruction at the head of its instruction buffer, one
bundle a cycle, and takes the instruction out of the buffer with its last part.
Each bundle carries ``bundle.vec`` with these fields:

* ``vtype_after``: the decoder's ``vtype`` after the bundle.
* ``vstart_next``: the ``vstart`` that commit writes when the bundle retires.
  For a load or store it is the first element (or segment) of the next part,
  and it is 0 after the last part and for arithmetic.
* ``mid_instruction``: the instruction continues in a later bundle, which is
  true of every part but the last.
* ``range_last`` and ``defer_commit``: the last field part of a segment range,
  and a field part of a segment store range that is not a commit point.

Only the last part has ``guest_count = 1``, and every other part has
``pc_next`` equal to its own ``pc``, so the checkpoint of a part is the
instruction itself with ``vstart_next``.

``vsetvli`` and ``vsetivli`` set the decoder's ``vtype`` in D2, so the next
instruction is cracked with it. ``vsetvl`` takes its ``vtype`` from a register,
so the decoder stops after it and resumes in the cycle after ``commit_retire``
reports its bundle, with ``vtype`` from ``csr_vec_cfg``. The copy is loaded on
every redirect. A mispredict takes ``vtype_after`` of the redirecting bundle
(``issue_dec_vtype`` beside ``issue_dec_flush``) and clears ``vstart``. A flush
from ``lod_commit`` (rollback, trap, xRET, CSR write, runahead exit,
micro-interrupt and its return) takes the committed ``vtype`` and ``vstart``
from ``csr_vec_cfg``. An EXIT with a ``vtype`` field loads it when the EXIT
passes the native decoder's D2, predicted or not (design review, row V5), with
``vta`` and ``vma`` cleared, which changes nothing because both policies run as
undisturbed. The guest decoder's D2 sees the target's first instruction one
cycle after the EXIT's D2 at the earliest (section "Decoders"), so the loaded
value is always in time.

The decoder's ``vstart`` is cleared when it has cracked a vector instruction. A
return to a load or store with ``vstart`` not zero cracks from the part that
holds ``vstart``, and every later instruction sees 0. No part holds a
``vstart`` at or past the instruction's element count (its segment count for a
segment access), for example ``vstart = 5`` for ``vle32.v`` at ``e32,m1``, and
then the decoder cracks the last part alone. It holds only prestart elements,
so it accesses nothing, clears ``vstart`` and counts the instruction (design
review, row V21). A whole-register load or store takes its element width and
part count from the instruction alone, so the decoder cracks it while ``vill``
is set, with ``SEW`` equal to its EEW and ``LMUL`` 1 in the part fields.

A translation must never start where a load or store has to resume. Every
redirect from ``lod_commit`` whose restored ``vstart`` is not zero (trap
return, rollback, runahead exit, micro-interrupt return) therefore carries
``no_lookup``, and fetch makes no lookup for that block. The committed
``vstart`` between the parts of a load or store is not used for this, because
fetch runs ahead of commit and would drop the lookups of later instructions,
which see ``vstart = 0`` when they run (design review, row V27).

The decoder raises the illegal-instruction cases of the interface
specification from its own copies, ``csr_vec_cfg.vs_off`` and ``csr_cfg``
(``fs_off``, ``frm``): ``vill`` (whole-register loads and stores excepted), VS
Off, FS Off, an arithmetic instruction while its ``vstart`` is not zero (row
V8), reserved encodings, EMUL, alignment and overlaps. The longest instruction
is ``vrgather.vv`` at LMUL 8, with 64 parts.

When cracking starts at a part other than 0, pairs are counted from that part.
For example, ``vle32.v v8, (a0)`` at ``e32,m4`` with ``vl = 10`` has four parts
of four elements. Returned to with ``vstart = 6`` after a page fault, it is
cracked from part 1, which holds element 6:

=======  =============  =============================  ===============  =======
Bundle   Slots          Elements                       ``vstart_next``  Counts
=======  =============  =============================  ===============  =======
B0       LS0: part 1    4, 5 prestart; 6, 7 body       12               0
         LS1: part 2    8, 9 body; 10, 11 tail
B1       LS0: part 3    12 to 15 tail (writes ``v11``  0                1
                        back unchanged)
=======  =============  =============================  ===============  =======

An interrupt pending when B0 reaches W is taken there, before the load resumes,
with ``vstart`` still 6. B0 has ``mid_instruction`` set, so an interrupt that
becomes pending after B0 has retired waits until B1 has retired. If element 9
faults instead, B0 traps with ``vstart = 9``: part 1 writes elements 6 and 7,
part 2 writes element 8, and B1 is flushed.

Vector front of the guest decoder
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``lod_gdec_vector`` is the part of D2 that handles V instructions, and
``lod_gdec`` will instantiate it at integration. It takes one instruction (OP-V,
or a vector load or store under LOAD-FP or STORE-FP) with the decoder's
``vtype`` and ``vstart``, ``mstatus.VS`` and the FP state, and gives the
instruction's bundles one a cycle. It is built in two steps:

* ``lod_gdec_vector_decode`` classifies the instruction, gives each register
  operand its EEW and EMUL, and checks every illegal case of the interface
  specification in one combinational pass. It also lays out the parts: their
  number, the first part (for a restarted access), whether they pair, the
  fields of a segment access or the source rule of a pairwise permutation, and
  for each operand a base register and a shift.
* ``lod_gdec_vector`` registers that result as the crack state when it takes
  the instruction, and a part counter then steps through the parts. The
  register of an operand in part ``p`` is ``base + (p >> shift)``, where the
  shift is log2 of the widest EEW over the operand's own EEW (3 for a register
  that every part reads whole, such as a mask or the scalar of a reduction).

So the cycle that takes an instruction holds the decode and the checks, and
the cycles that give its parts hold only the counter, a 5-bit add per operand
and the ``vstart_next`` shift. The next instruction is taken in the cycle that
gives the last bundle, so a one-part instruction takes one cycle.

``vtype_write``, ``vstart_clear`` and ``decode_stop`` are combinational from
``instr`` in the cycle that takes it, so that ``lod_gdec`` updates its copies
at the end of that cycle and the next instruction, taken one cycle later at
the earliest, already sees the new ``vtype``. Synthesized alone at the slow
corner with the unit constraints (``make synth-gdec-vector``), the front has
1,651 cells and 118 flops and meets 400 MHz with 32 ps of slack. Its longest
paths run from ``instr`` through the checks to ``vstart_clear`` and into the
crack state.

.. list-table::
   :header-rows: 1
   :widths: 22 6 72

   * - Port
     - Dir
     - Meaning
   * - ``instr``, ``instr_valid``
     - in
     - the instruction at the head of the buffer
   * - ``vtype``, ``vstart``
     - in
     - the decoder's copies, as the instruction sees them
   * - ``vs_off``, ``fs_off``, ``frm``
     - in
     - ``csr_vec_cfg.vs_off`` and the FP fields of ``csr_cfg``
   * - ``instr_vector``
     - out
     - the instruction is a vector instruction
   * - ``instr_ready``
     - out
     - the instruction is taken this cycle when it is valid and vector (never during ``flush``)
   * - ``vtype_write``, ``vtype_new``
     - out
     - a ``vsetvli`` or ``vsetivli`` was taken, with its new ``vtype`` (``vill`` alone when it is
       unsupported, and for ``vsetvli x0, x0`` while ``vill`` is set or at another SEW/LMUL ratio)
   * - ``vstart_clear``
     - out
     - a legal vector instruction was taken, so the decoder's ``vstart`` becomes 0
   * - ``decode_stop``
     - out
     - a ``vsetvl`` was taken, and decoding waits for its retirement
   * - ``bundle``, ``bundle_valid``, ``bundle_ready``
     - out, out, in
     - one bundle (``vec_front_bundle_t``), held until taken
   * - ``flush``
     - in
     - drops the instruction being cracked

A bundle holds up to two parts (``vec_part_t``), each with its ``vec_attr_t``,
its own ``rd``, ``rs1``, ``rs2`` and ``rs3`` and their register types, and
``memory`` selects ``LS0`` and ``LS1`` for the two slots instead of ``FP0`` and
``FP1``. Its ``vec`` field is the ``vec_bundle_t`` of section "Guest
decoder", and ``last`` marks the bundle with ``guest_count = 1``. An illegal
instruction gives one bundle with ``illegal`` set and no part. A set-length
instruction gives one bundle whose ``setvl`` field names the AVL source and the
``vtype`` (from the instruction, or from ``rs2`` for ``vsetvl``).

For example, ``vwadd.vv v8, v2, v4`` at ``e32,m2`` is taken in one cycle with
four parts, shifts 0 for ``v8`` and 1 for ``v2`` and ``v4``. The next two
cycles give parts 0 and 1 (``v8`` and ``v9`` from ``v2`` and ``v4``) and then
parts 2 and 3 (``v10`` and ``v11`` from ``v3`` and ``v5``). ``vle32.v v8,
(a0)`` at ``e32,m4`` with ``vstart = 6`` starts at part 1, because a part holds
four elements.

A segment access has a second counter for the field. The counter steps through
the fields of one range two at a time, in ``LS0`` and ``LS1``, and then moves
to the next range, so a bundle never holds fields of two ranges. The data
register of a part adds ``field << f`` to the operand's register, where ``f``
is log2 of the registers of one field's group. The bundle with the range's
last field has ``range_last`` set. The earlier bundles of a range have
``vstart_next`` at the range's first segment, and for a store they also have
``defer_commit`` set. A segment store whose range is shorter than a register
(``N`` below ``128 / W``) takes its operand shifts from the range's bits
instead of 128. ``vsseg2e8.v v8, (a0)`` at ``e8,m4``, for example, has eight
ranges of eight segments, and its bundles pair ``v8`` with ``v12`` twice, then
``v9`` with ``v13`` twice, and so on.

A pairwise permutation (the slides, ``vrgather``, ``vrgatherei16`` and
``vcompress``) uses the field counter for its source register. For destination
part ``d`` the counter runs from the first to the last source register that
the cracking table gives for ``d``, one part alone in ``FP0`` per bundle, and
``rs2`` is ``vs2 + SRC``. For the immediate forms the decode step keeps the
offset in whole registers and whether a part register remains, so the first
and last source of each ``d`` are a small add and compare on the counter.
``vslideup.vx v24, v8, a1`` at ``e32,m4``, for example, gives ten parts:
``(0, 0)``, ``(1, 0)``, ``(1, 1)``, ``(2, 0)`` and so on to ``(3, 3)``.

Issue, vl and the reduction carry
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The vector registers are a third file in the scoreboard, with register type
``RT_VEC``. The producers of vector results are ``FP0`` and ``FP1`` (result at
E7, or at W for the iterative operations) and ``LS0`` and ``LS1`` (a load
part's result at E4, or at W when it missed). Selects follow their producers as
for the scalar files.

``vl`` is one more scoreboard entry with one producer slot at a time. SETVL
computes the new ``vl`` in its ALU in E4, and the value is forwarded from E5 to
W like its ``rd`` result. ``vl`` itself is held in ``lod_commit`` and written
at the end of the producer's W cycle, so a reader whose select has reached WR,
or that has none, reads commit's copy (``csr_vec_cfg.vl``). Vector arithmetic
reads ``vl`` in E4 and loads and stores read it in E1 (design review, row V7).
A fault-only-first load that shortens ``vl`` writes it at W and flushes every
younger bundle, so no reader of the old value survives it and it needs no
forwarding. The reduction carry has a scoreboard entry in the same way, with
``FP0`` as its producer from W (the iterative parts) or E7 (integer parts).

Register file and ports
^^^^^^^^^^^^^^^^^^^^^^^

The file is 32 × 128 bits in flops. Each read port reads the file in the stage
before its read stage into a flop of the read stage, and is write-through from
the write register, as for the scalar files. The mask is read from the ``v0``
copy, which is written with the file and needs no port.

================================  ==========  ==========  =====================
Operand                           Port stage  Read stage  Ports
================================  ==========  ==========  =====================
V0, V1: ``vs1``, ``vs2``, old     E3          E4          6
``vd``
LS0, LS1: old ``vd`` of a load    E3          E4          2
LS0, LS1: index register          IS          E1          2
LS0, LS1: store data (``vs3``)    E4          E5          2
================================  ==========  ==========  =====================

That makes 12 read ports of 128 bits. The scalar operand of a ``.vx`` or
``.vf`` part uses the existing ``FP0``/``FP1`` first-source port, which reads
both scalar files. A strided part reads its stride through one new integer port
per load/store slot (port IS, read E1), beside the base.

The write register holds four vector entries (``FP0``, ``FP1``, ``LS0``,
``LS1``), loaded when the W bundle leaves with commit's ``write_mask``, so the
file has four 128-bit write ports, written in WR. Scalar results of vector
micro-ops (``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m``, SETVL's
``rd``) go through the scalar write register of their slot. A load part that
faults keeps its slot in ``write_mask``, because it writes its elements below
the faulting one.

Pipes
^^^^^

Both pipes start in E4 and give all results at the end of E7, so one bypass
rule covers all vector results, and a dependent chain issues once in four
cycles. In E4 the operands come from the bypass or their flops and the mask is
expanded to a byte mask. The element operations run in E4 to E6, with
multiplies and fused multiply-adds over E4 to E6 as in the FP unit. E7 rounds,
merges the computed elements with the old destination under the body, mask and
tail byte mask, and registers the result with its flags. Each pipe handles
sixteen 8-bit, eight 16-bit, four 32-bit or two 64-bit elements a cycle (FP at
32 and 64 bits only).

V0 also runs the cross-element operations and, through ``lod_vpu_iterate``, the
divides, square roots and FP reductions. An iterative part starts when its
bundle leaves E4, makes a younger iterative part wait in E4 while it runs, and
pulses its result once (``vpu_issue_iterate``), which ``lod_issue`` captures in
W. The cycle counts are in the native code contract. A kill of the owning
bundle aborts it.

``vxsat`` and the FP flags of the parts in W are accumulated by ``lod_commit``
at W, and the pipes read ``vxrm`` from ``csr_vec_cfg`` and ``frm`` from
``csr_cfg`` in E4. Both can only change at a CSR write, which flushes the
pipeline.

Bypass distances
^^^^^^^^^^^^^^^^

A vector load part merges the returned bytes with its old destination in E4, so
its result is ready at the end of E4. The table gives the smallest distance N,
in bundles issued one a cycle, at which a consumer reads the result without a
stall, by the rule of section "Pipeline". N = 0 is the same bundle.

========================  ==============  =============  ===========  ========
Producer                  Vector operand  Index or mask  Vector       ``vl``
                          and ``v0``, E4  of an access,  store data,  in E1
                                          E1             E5           or E4
========================  ==============  =============  ===========  ========
vector arithmetic (E7)    4               7              3
vector load hit (E4)      1               4              0
SETVL (E4)                                                            4 or 1
========================  ==============  =============  ===========  ========

A divide, square root, FP reduction or missed vector load is forwarded from the
cycle after its result arrives, wherever its bundle then is. Scalar results of
vector parts follow the FP row of the scalar table (ready at E7).

================================  ===========================================  =====
Operand                           Sources (stage: slots)                       Count
================================  ===========================================  =====
V0, V1 operands and ``v0`` (E4)   E4: LS; E5 to W: LS, FP; WR: LS, FP          22
index and ``v0`` of an access     E4: LS; E5 to W: LS, FP; WR: LS, FP          22
(E1)
store data (E5)                   E5 to W: LS, FP; WR: LS, FP                  20
``vl`` (E1, E4)                   E5 to W: ALU; commit's copy                  8
================================  ===========================================  =====

For example, ``vle32.v v1, (a1)`` in bundle B0 and ``vfadd.vv v2, v1, v3`` in
B1 issue back to back with no stall. ``vfadd.vv v2`` in B0 and ``vse32.v v2,
(a0)`` in B3 meet with no stall, because the store reads its data in E5 while
the add is in W.

Shadow copy and restore
^^^^^^^^^^^^^^^^^^^^^^^

The shadow copy is 32 × 128 bits of flops beside the file. ``lod_vpu`` takes it
from the file merged with its write register on ``commit_vpu.copy``, which
``lod_commit`` asserts one cycle after a commit point's W together with its own
copy of the scalar registers, so the copy holds the commit point's own vector
writes. It restores the file from the copy on ``commit_issue_ctrl.restore``, on
the same cycle and with the same empty write mask as the scalar files, and a
restore in the copy cycle reads the merged view instead. ``vl``, ``vtype``,
``vstart``, ``vxsat``, ``vxrm``, the mid-instruction bit (below) and the
reduction carry's scoreboard entry are reset or restored by ``lod_commit`` and
``lod_issue`` on the same signals. The carry itself needs no copy, because a
restore never returns into the middle of a reduction: runahead starts only at a
load, and native commit points lie between guest instructions.

Neither the file nor the shadow copy is reset, because the architecture gives
the vector registers no reset value. A register holds no defined value until it is
written, and a restore before the first copy leaves the whole file undefined.

In guest mode every part is a commit point (except the field parts of a segment
store range, see below), so the copy follows each part and a runahead episode
entered on a part resumes at that part. In runahead each vector register has an
invalid bit beside its data, in the file, the result registers and the write
register, and a restore clears them. A part with an invalid operand (a vector
register, its scalar, ``vl`` or the mask) gives an invalid result.

Commit
^^^^^^

``lod_commit`` keeps ``vl``, ``vtype``, ``vstart``, ``vxsat``, ``vxrm`` and a
mid-instruction bit in its CSR block and in its checkpoint. At W a guest part
bundle writes ``vstart_next`` into ``vstart``, writes its
``vec.mid_instruction`` into the mid-instruction bit and counts ``guest_count``
into ``minstret``, so only the last part counts. SETVL writes ``vl`` and
``vtype``. Any vector micro-op at W sets ``mstatus.VS`` to Dirty, a load or
store part that traps included, even at element 0. A vector micro-op that
writes an FP register (``vfmv.f.s``) sets ``mstatus.FS`` to Dirty like any FP
register write, and the others set it only with a flag.

An interrupt or micro-interrupt is taken at a W bundle only while the
mid-instruction bit is clear. While it is set the interrupt waits, and it is
taken at the first bundle of the next instruction (design review, rows V6 and
V15). Because the bit is committed state, this also holds after a restore into
the middle of an instruction. For example, a runahead episode entered on parts
2 and 3 of ``vle32.v v8, (a0)`` at ``e32,m4`` restores a checkpoint taken after
parts 0 and 1, with the bit set, and an interrupt that ends the episode waits
for the replayed last part. The code-modification micro-interrupt is the
exception to the rule, because it is taken at the store's own bundle, and its
entry and return leave the bit alone, so a guest interrupt held in firmware
context still waits for the store's last part. A trap entry clears the bit, and
so does a fault-only-first shortening, which completes the instruction. So a
handler that returns to a load or store with ``vstart`` not zero can take an
interrupt before the restart, which the reference does too, because that is an
instruction boundary there.

A trap in a load or store part sets ``vstart`` to the faulting element (for a
segment part, its segment), which the load/store unit returns with the fault
(``ls_vresp_t.element``), and the part's slot keeps its write. The other part
of the bundle writes only when it is older (``LS0``). A store part writes its
entries with the element number of each, and the sequencer writes none at or
past its first faulting element. On the trap ``commit_lsu_ctrl`` commits the
bundle's gated stores with an element limit equal to the new ``vstart``
(``commit_lsu_vec_t``), and the store buffer drops each gated entry of the
bundle at or past the limit before it commits the rest. One limit covers both
slots, because the ``LS1`` part's elements all lie above the ``LS0`` part's.
For example, ``vsse32.v`` at ``e32,m1`` with ``vl = 4`` whose element 2 faults
stores elements 0 and 1, ``vse8.v`` whose second pass faults stores the bytes
of its first pass, and ``vse32.v`` at ``e32,m2`` whose ``LS0`` part faults at
element 2 stores elements 0 and 1 and none of the ``LS1`` part's elements 4 to
7 (design review, row V14).

In guest mode a segment part that faults does not trap. It retires like a part
that completed, and ``lod_commit`` keeps the lowest faulting segment of the
range with its cause and ``tval``. The bundle with ``range_last`` then traps
with ``vstart`` at that segment. For a load, each field part is a commit point
with ``vstart_next`` at the first segment of the range. For a store, only the
range's last field part is a commit point (the others have
``vec.defer_commit``), so the stores of its field parts stay gated in one
region. When the range has no fault they commit together. When it has one,
``commit_lsu_ctrl`` commits them with the limit at that segment, and the store
buffer drops each gated entry of the region whose segment is at or past the
limit before it commits the rest (design review, row V9). A segment store's
entries carry their segment number in place of the element number. A store
range takes at most 16 entries, so its gated entries always fit beside the
committed ones, which drain (row V13). In a native region any fault of a
segment part rolls the region back, as for any access, and the instruction
traps in guest mode.

A fault-only-first load part that finds its first fault above element 0 raises
nothing. At W commit writes the shorter ``vl``, counts the instruction in
``minstret``, clears ``vstart`` and flushes IS to W with a redirect to the next
guest instruction, because the later parts that would have done this are
flushed. The guest decoder takes ``vtype`` from the load's bundle. In a native
region the shortening is a rollback (``EVT_VL_SHORTENED``), and the load runs
again in guest mode.

A code modification by a vector store part is taken as for a scalar store. The
part's bundle does not retire, its gated entries are discarded, and ``vstart``
becomes the first element of the bundle. For a field part of a segment store
range the whole range's gated entries are discarded, and ``vstart`` becomes the
first segment of the range.

A VGUARD or a SETVL with AVL source 3 is checked at W against ``vtype`` and
rolls the region back with ``EVT_VTYPE_GUARD`` when it does not match.

Unit-stride accesses
^^^^^^^^^^^^^^^^^^^^

A unit-stride part reads or writes one window of up to 16 bytes, the bytes of
its element range from its address (the base plus 16 bytes per part, or the
base for a fractional group). Only active body elements take part: the byte
mask of the window is built in E1 from ``vl``, ``vstart``, the part's range and
the mask. A window inside one 16-byte row is one pass of the pipe. A window
that crosses a row takes two passes, the row of its first byte and then the
next, and the part holds in E2 for the second pass. A pass with no active byte
is skipped. Each pass is translated by the DTLB, so a window that crosses a
page gets one translation per page.

Each pass is checked like a scalar access of its bytes: an element whose
address is not a multiple of its EEW raises the misaligned exception, a byte in
device memory raises an access fault, and page faults, protection and the
translation cache range follow the scalar rules. The fault element is the first
active element with a byte in the faulting pass, so a load part that faults on
its second pass writes the elements of the first. A missed pass is pending like
a scalar miss and returns its row through ``lsu_vpu_return``, and the part is
complete when both of its passes have returned. ``lsu_issue_return`` reports
each returned pass as it does a scalar load, without data, so ``lod_issue``
keeps one pending record for vector and scalar loads alike.

A vector store takes one store buffer entry for each doubleword that holds
active bytes of its window, up to three for an unaligned window, and writes
their addresses and byte masks in E3 of each pass, each with the number of its
lowest active element for the element limit of a trap (section "Commit"). An
element never spans two doublewords, so every element of an entry lies at or
above that number and in the same pass. Its data is read in E5 and captured
into all entries of the part. The entries are gated, commit and drain like
scalar stores. In guest mode a part waits in E3 while the buffer has too few
free entries for it. In a native region a part whose gated entries do not fit
raises ``EVT_SB_FULL_GATED``. A vector load pass forwards under the scalar
rule, from one older entry that covers every active byte of the pass, and
otherwise waits for the overlapping stores to drain, or rolls the region back
while one of them is gated (``EVT_NO_FORWARD``).

A protected part holds the alias entry its micro-op names and the next one.
Each pass writes the physical row and byte mask of its bytes into its own
entry, and an aligned part leaves the second entry empty. The alias entries
hold a 16-byte row with a 16-bit byte mask for this (a scalar protected load
uses the same form). The first entry also records a pair bit, which a scalar
protected load writes clear. A checking store, scalar or vector, that names an
entry whose pair bit is set also checks the next one (entry 15 pairs with entry
0), so the store's mask is widened by a one-place rotate of its named entries
that have the pair bit (design review, rows V3, V11 and V24). A store that
names a scalar protected load's entry checks that entry alone.

Strided, indexed and segment parts go through an element sequencer in their
pipe, one element a cycle while the bundle holds in E1, and each element is
translated and checked as a scalar access of its width and takes its own store
buffer entry, with its element number (its segment number for a segment
access). The sequencer stops at the part's first faulting element. The entries
of the ``LS0`` part precede those of the ``LS1`` part, so memory sees the
elements of one instruction in element order. A segment store is the exception:
its range is cracked field by field, so memory sees the fields of a range one
after another, each in segment order, and where fields of two segments overlap
the data left differs from the reference's (design review, row V22). In
runahead a vector load part that misses starts its refills while MSHRs are free
and returns invalid, a part with an invalid base or index is dropped, and
vector stores write the runahead store cache element by element. Vector
accesses neither train nor use the stride prefetcher.

Ports of the vector unit
^^^^^^^^^^^^^^^^^^^^^^^^

All connections of ``lod_vpu`` are packed structs of ``lod_pkg``, and it moves
its stage registers with ``issue_pipe``.

.. list-table::
   :header-rows: 1
   :widths: 26 6 26 42

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``issue_pipe``
     - in
     - ``pipe_ctrl_t``
     - stage control
   * - ``issue_vpu_read_is``
     - in
     - ``vpu_read_ls_t``
     - index register numbers of LS0 and LS1
   * - ``issue_vpu_read_e3``
     - in
     - ``vpu_read_e3_t``
     - ``vs1``, ``vs2`` and old ``vd`` of V0 and V1, old ``vd`` of the load parts
   * - ``issue_vpu_read_e4``
     - in
     - ``vpu_read_ls_t``
     - store data register numbers of LS0 and LS1
   * - ``issue_vpu_e4``
     - in
     - ``vpu_req_t [1:0]``
     - V0 and V1 parts in E4: micro-op, scalar operand, ``vl``, operand, mask and carry selects
   * - ``issue_vpu_ls_e4``
     - in
     - ``vpu_ls_req_t [1:0]``
     - load parts to merge in E4, with the select of the old destination
   * - ``issue_vpu_select_e1``
     - in
     - ``vpu_select_t [1:0][1:0]``
     - index and mask selects of LS0 and LS1 in E1
   * - ``issue_vpu_select_e5``
     - in
     - ``vpu_select_t [1:0]``
     - store data selects of LS0 and LS1 in E5
   * - ``vpu_lsu_e1``
     - out
     - ``vpu_lsu_e1_t [1:0]``
     - index register and mask of each access part
   * - ``vpu_lsu_e5``
     - out
     - ``vpu_lsu_e5_t [1:0]``
     - store data of each access part
   * - ``lsu_vpu_e3``
     - in
     - ``lsu_vpu_data_t [1:0]``
     - bytes of a pass that hit, in register byte order, and the bytes it writes
   * - ``lsu_vpu_return``
     - in
     - ``lsu_vpu_data_t``
     - bytes of a pass returned after a miss, oldest first
   * - ``vpu_issue_e7``
     - out
     - ``vpu_result_t [1:0]``
     - scalar result, FP flags and ``vxsat`` of V0 and V1
   * - ``vpu_issue_iterate``
     - out
     - ``vpu_iterate_t``
     - busy and result pulse of the iterative unit, with its flags
   * - ``commit_issue_ctrl``
     - in
     - ``commit_ctrl_t``
     - ``write_mask`` and ``restore``
   * - ``commit_vpu``
     - in
     - ``commit_vpu_t``
     - shadow copy
   * - ``runahead_ctrl``
     - in
     - ``runahead_ctrl_t``
     - entry, to mark the missing load parts' destinations invalid
   * - ``csr_vec_cfg``, ``csr_cfg``
     - in
     - ``csr_vec_cfg_t``, ``csr_cfg_t``
     - ``vxrm``, ``frm``

The load/store unit returns the vector side of each access part's outcome
beside ``ls_resp_t`` as ``ls_vresp_t`` (the fault element, a deferred segment
fault, a fault-only-first shortening), and commit sends the element limit of a
store bundle that traps, or the segment limit of a faulting segment store
range, as ``commit_lsu_vec_t``.

The testbench reads the file merged with the write register
(``vpu_commit_regs``, ``v0`` to ``v31``) at each commit point to compare it
with the reference.

Register file module
^^^^^^^^^^^^^^^^^^^^

``lod_vpu_regs`` is the storage half of ``lod_vpu``: the file, the ``v0``
copy, the 12 read ports with their operand flops, the result registers of E4
to W, the bypass, the write register and the shadow copy. It is built and
tested on its own (``make lint-vpu-regs``, ``make elab-vpu-regs``), and
``lod_vpu`` will instantiate it beside the lanes. Its types are in
``lod_vpu_regs_pkg``. The reduction carry, the merge of a load row with its
old destination and the runahead entry marks are not part of it.

The module counts the four vector slots in write register order: ``LS0``,
``LS1``, ``FP0``, ``FP1``. Its read ports are one flat array in the order
V0 ``vs1``, ``vs2``, old ``vd``, then V1 likewise, the old ``vd`` of the two
load parts, the two index registers and the two store data registers. Each
port takes its register number in the port stage and gives its operand in the
read stage, with the select that ``lod_issue`` keeps for it there. The selects
are moved by ``lod_issue`` as for the scalar files. The module only decodes
them.

.. list-table::
   :header-rows: 1
   :widths: 26 6 68

   * - Port
     - Dir
     - Meaning
   * - ``issue_pipe``
     - in
     - ``valid``, ``hold`` and ``kill`` of IS to W
   * - ``issue_vpu_read_is``, ``issue_vpu_read_e3``, ``issue_vpu_read_e4``
     - in
     - register numbers of the ports, as in the port table above
   * - ``port_select``, ``pipe_mask_select_e4``, ``access_mask_select_e1``
     - in
     - selects of the 12 ports and of the four masks in their read stages
   * - ``port_operand``, ``pipe_mask_e4``, ``access_mask_e1``
     - out
     - operands with their invalid bit, and ``ready`` clear while the select
       names a result that has not arrived
   * - ``load_result_e4``
     - in
     - a load part's merged destination, in E4
   * - ``pipe_result_e7``
     - in
     - a V0 or V1 part's destination, in E7
   * - ``late_result``
     - in
     - a missed load's or an iterative part's destination, for the bundle in
       the stage given
   * - ``write_w``
     - in
     - the vector destination of each vector slot of the W bundle
   * - ``commit_issue_ctrl``, ``commit_vpu``
     - in
     - ``write_mask`` and ``restore``, and ``copy``
   * - ``write_wr``
     - out
     - the write register
   * - ``vpu_commit_regs``
     - out
     - the file merged with the write register

A port reads the file through a 32-to-1 multiplexer in the port stage, and a
match with one of the four write register entries replaces the value. The
operand flop loads every cycle in which its read stage does not hold. While
the read stage holds, the flop keeps its register number and takes any write
register entry of that register. The read stage then has one AND-OR level of
128 bits: the flop when the select is zero, otherwise the one result register
or write register entry that it names. Only the sources of the bypass table
are wired, so a select of another stage reads as not ready. A mask reads the
``v0`` copy in its read stage directly, because a select covers every
producer until the copy holds its value.

The result registers of the load slots run from E4 to W, those of the pipe
slots from E5 to W. Each takes the result computed in its stage, or arriving
late for its bundle, when the stage holds. When the bundle moves on, the next
stage's register takes the value with the result of that cycle, and a stage
that moves while the stage before it holds takes a bubble. A kill clears the
ready bit. For example, a load part that hits and holds in E4 for two cycles
has its destination in E4's register in the second cycle, and an index read
in E1 three bundles behind it takes it there.

When the W bundle leaves, each vector slot with a destination and its bit in
``write_mask`` loads its entry of the write register with the whole 128 bits,
because every part writes its destination whole. If two slots name one
register, the later slot keeps its entry. In WR the entries write the file and
the ``v0`` copy. A restore writes all 32 registers from the shadow copy
instead, or from the merged view when ``copy`` is asserted in the same cycle,
and clears every invalid bit. The shadow copy loads the merged view on
``copy``. The ready, valid and invalid bits have an asynchronous reset, and
the data flops have none.

Synthesized alone at the slow corner with the unit constraints (``make
synth-vpu-regs``), the module has 123,728 cells and 12,724 flops and meets
400 MHz with 33 ps of slack in the synthesis estimate (327 ps on the mapped
netlist). Its longest path runs from a select input through the bypass to
its operand output, and the port reads into the operand flops have more
slack than that.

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

A walk that fills a DTLB reads the translated-page bitmap after its leaf is
known, through the same D-cache port as its PTE reads, and carries the bit in
``tlb_entry_t.translated``. While native execution is enabled, a DTLB fill
therefore costs one more D-cache read, even on an L2 hit.
The two walk records interleave their PTE and bitmap reads on the port, so two
walks stay in flight.

Each PTE read is compared with the translation cache range when the walk sends
it, the root PTE included. A read inside the range is not sent, and the walk
fills its requesters with an access fault, which each L1 TLB turns into the
access fault of the waiting fetch, load or store.

A flush of every address and ASID clears the valid flops in one cycle, a flush
of one page reads and compares that set, and a flush of one ASID sweeps all 256
sets in about 258 cycles. A flush or a change of the generation count marks
every walk in flight stale; a stale walk lets its PTE or bitmap read return,
drops the result and starts again from the lookup. No fill, L2 write or bitmap
bit from before the change survives it. In the cycle of the flush the walks
only hold back their L2 writes and fills, and the restart itself follows from
the stale flag a cycle later, so the flush stays off the request paths.

A walk takes the ASID and the root page number of ``satp`` together when it
starts and again when it restarts, so it never tags a translation from one page
table with the ASID of another. Both come from a copy of ``satp`` that is one
cycle old, which is safe because a ``satp`` write flushes the pipeline and no
access after the write reaches the walker in the cycle after it. A miss request
joins a walk whose VPN matches and whose ASID equals the ``satp`` ASID of that
copy, which is the ASID a new walk would take, and the ASID carried by the
request is not used. After a ``satp`` write without a flush, a restarting walk
can take the same VPN and ASID as the other walk in flight. It then hands its
requesters over to that walk and ends without a fill. When both restart in the
same cycle, walk 1 hands over to walk 0. Two walks in flight therefore never
hold the same VPN and ASID.

Bus interface
-------------

Each request channel from a unit (fetch AR, load/store AR, AW and W) enters a
two-entry skid buffer, so the ready a unit sees comes from a flop. The two read
buffers take turns into one AR register when both hold a request. The lookup
refill (read ID 12) shares the fetch AR port with the two I-cache fill buffers.
Fetch takes turns between the refill and the line fills when both wait, and
keeps a request on the port until the skid buffer takes it. Beats with ID 12
return on the fetch R port, where only the refill engine takes them. R and B are
registered once and routed by ID. A request reaches the bus two cycles after
the unit's handshake at the earliest, and a response reaches the unit one
cycle after the bus handshake. The skid buffers and the AR register are reset
with their payload, so every AXI output of the core is known from reset on,
also before the first request of its channel.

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

When the second instruction of a guest pair faults, the first instruction's
writes and stores still land and ``minstret`` advances by one before the trap.

A guest bundle whose device read has been sent (``lsu_commit_device_sent_w``)
is never discarded, because its replay would read the device again. The read
may have gone out from E4 to E7, while the bundle led the pipe, and the flag
is set from the bundle's first cycle in W. Nothing that commit does can
discard the bundle before then, since commit decides only on the bundle in W.
In W a pending interrupt waits for the next bundle, and the bundle retires or
traps on the load's own access fault. The other ways of leaving W keep the
load as they are:

* An exception or code modification of the second instruction of a pair
  retires the first, which keeps a device load that comes first.
* A device load that comes second follows a load or an instruction that
  cannot fault, because the decoder never pairs a store with a later load. The
  load/store unit sends no read behind an exception of that first load.
* The other internal events belong to native regions, where a device access
  raises ``EVT_DEVICE_NATIVE`` in E2 and no read is sent.
* Runahead does not start while such a bundle is in flight, so its exit never
  rolls one back.
* A micro-interrupt is taken only after its bundle has retired.

* In firmware context an exception of any access discards the whole bundle,
  so the load/store unit holds the ``LS0`` device read back until the ``LS1``
  load can no longer fault, and a bundle with device loads in both pipes is
  illegal before either read is sent (see "Load/store pipes"). No other
  micro-op of a firmware bundle raises an exception at W, because a firmware
  operation is alone in its bundle and an illegal bundle carries no micro-op.

Because the flag is a flop output, the interrupt path to the flush gains one
AND gate.

Checkpoint
^^^^^^^^^^

The checkpoint is the guest state at the last commit point: the shadow copy of
x1 to x31, f0 to f31 and ``fcsr``, the guest PC, the privilege mode, and the
native address of the bundle after the commit point. The small fields are
taken at the commit point itself. The registers are copied one cycle later,
all 63 at once, from the working registers as ``lod_issue`` presents them on
``issue_commit_regs_x`` and ``issue_commit_regs_f``. That view is the register
file merged with the write register, and in the copy cycle the write register
holds the commit point's own writes while the file holds every older write of
the region. The copy adds nothing to the W decision. When a rollback comes in
the copy cycle, the restore reads the working registers instead of the shadow
copy, which gives the same values.

==================  ================================  ======================
Commit point        Guest PC taken                    Native address taken
==================  ================================  ======================
guest bundle        next PC (branch target if taken)  none (marked invalid)
native bundle       register ``GPC`` after the        next bundle (branch
                    bundle's own writes               target if taken), none
                                                      for an EXIT
firmware bundle     unchanged                         unchanged
==================  ================================  ======================

``minstret`` advances by the number of guest instructions of a guest bundle
and by ``GCOUNT`` at a native commit point. Firmware bundles count nothing.
``commit_retire.native_count`` gives ``GCOUNT`` at a native commit point and
is zero otherwise. ``commit_lsu_ctrl.commit`` is sent with the W bundle's
region only for a commit point. ``csr_cfg.native_mode`` is 1 while the code at
W is a native translation outside firmware context, and ``csr_cfg.firmware``
is 1 in firmware context; both are registered and follow the bundle at W or the
redirect of a flush. Decisions about a single access use the request's own
flag instead (``ls_req_t.native_mode``, the bundle's ``native`` bit, so set for
firmware bundles too), because the bundles in E1 to E3 can belong to another
mode than the one at W.

Rollback
^^^^^^^^

A native bundle outside firmware context rolls back when it reaches W with any
fault (an exception of one of its accesses, an illegal bundle, or one of the
internal events: alias fault, store buffer full of gated stores, a load that
cannot forward from a gated store, a device access, code modification), and
when an interrupt is pending and enabled. Every older bundle has already left
W, so the rollback acts at once. It writes nothing of the W bundle, restores
the checkpoint registers, ``fcsr`` and the privilege mode, marks the checkpoint
native address invalid, sends ``discard_gated`` and ``clear_alias``, flushes
IS to W and redirects fetch with ``RD_ROLLBACK`` to the checkpoint guest PC in
guest mode and without a lookup.
``commit_retire`` reports it with ``rollback`` set and the internal cause or
the exception or interrupt cause. The guest replay then reaches the fault
precisely, or takes the interrupt at its first bundle, so ``mepc`` or ``sepc``
holds the checkpoint PC. A checkpoint between two parts of a vector instruction
has the mid-instruction bit set, and the interrupt then waits for that
instruction's last part (section "Vector unit").

Micro-interrupts and firmware context
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Three requests can be pending: a code modification reported by a guest store,
a write of ``dbtswuint``, and the predictor's ``bpu_commit_uint`` (hot target
or prediction flip), in that order of priority. The last two are taken only
after a commit point retires at W with no flush of its own, outside firmware
context and runahead, while native execution is enabled in ``dbtctrl`` and no
interrupt is taken. The commit point retires normally and the micro-interrupt
replaces its redirect: ``fwresumepc`` and ``fwresumemode`` get the resume
point and privilege given in the interface specification, section "Firmware
CSRs" (an EXIT commit point resumes in guest mode at its exit target), and
``fwuintcause`` and ``fwuintaddr`` get the request. The predictor's request is
acknowledged with ``commit_bpu_uint_ack`` in that cycle.

A guest-class store to a translated page arrives as ``EVT_CODE_MODIFIED`` on
its bundle. In guest mode it is taken at the store: the store's bundle does
not retire (the first instruction of a pair does), its gated store is
discarded and ``fwresumepc`` is the address of the store. In native mode the
region rolls back first and the store raises the event again in guest mode.

Entry flushes the pipeline, redirects with ``RD_TRAP`` to ``dbtuintvec`` in
native mode, sets firmware context and advances the generation count. In
firmware context every bundle is a commit point, interrupts stay pending and no
micro-interrupt is taken. An exception or illegal bundle there never rolls
back. It writes ``fwexccause`` (the cause code, or the internal code
``EVT_ILLEGAL_BUNDLE`` = 33), ``fwexcpc`` (the bundle address), ``fwexctval``
and ``fwexcpriv``, discards the bundle's stores and redirects with ``RD_TRAP``
to ``dbtfwvec``, still in firmware context. ``SYS_UINT_RETURN`` retires,
leaves firmware context and redirects with ``RD_RETURN`` to ``fwresumepc`` in
the mode of ``fwresumemode`` bit 0. A return to guest mode also sets the
checkpoint guest PC to ``fwresumepc`` and marks the checkpoint native
address invalid, and a return to native mode sets the checkpoint native
address to it. A firmware that resumes a translation other
than the interrupted one writes the guest PC of its entry point to
``fwckptpc`` first, so that a rollback before the translation's first commit
point replays the right guest code. Entry leaves the privilege mode alone,
and the return takes the privilege in ``fwresumemode`` bits 2:1, by the rule
in the interface specification, section "Firmware CSRs".

The firmware operations are performed at W. CSR access follows the guest
instructions, with firmware context counted as M-mode for every privilege
check listed in the interface specification, section "Firmware CSRs".
The TLC invalidate, L1 TLB flush, I-cache invalidate and D-cache clean run as
W sequences like FENCE.I: each waits for the store buffer to drain, sends its
request (``commit_fetch_ctrl``, ``commit_mmu_ctrl`` or ``commit_lsu_ctrl``
with the ``rs1`` value as the address, or the whole structure when ``RS1`` is
register 0) and retires when the unit answers done. The TLC invalidate and the
TLB flush advance the generation count.

Runahead
--------

``lod_runahead`` counts the cycles that the held bundle waits on a cacheable
data miss and pulses ``enter`` when the count reaches ``dbtmisstimer``. The
held bundle is the oldest one in E3 to W, once every older bundle has left W.
It can wait in W for its load, or hold earlier when one of its own micro-ops
reads the missing load: an ALU, multiply or FMA operand in E4, or store data
in E5. Translations put a load and its consumer in one bundle whenever they
can, so in native mode the E4 and E5 cases are the common ones. The entry
pulse tells issue to mark the held bundle's pending loads ready and invalid,
the load/store unit to drop them, and the predictor to save its global
history. In the next cycle the held stage proceeds. While runahead is active,
bundles pass W without committing, trapping or counting, and their writes
reach only the working registers. The returning miss or an enabled interrupt
causes a registered ``exit`` pulse, which ``lod_commit`` performs as a
rollback to the checkpoint. Runahead then stays off until the next commit
point, so the re-executed load always makes progress.

The count runs while all of the following hold, and restarts from zero when
one of them fails:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Source
   * - the held bundle has a pending load and holds
     - issue: ``held_waiting_load``. W always holds while a load is pending,
       E4 and E5 use their own stall, and E3 its hold of the cycle before
   * - the write register is empty
     - issue: no ``register_write_wr`` entry is valid, so the checkpoint copy
       of the last commit point is complete (design review row 21)
   * - the oldest pending load waits for a refill
     - load/store unit: ``oldest_miss_wait`` (kind ``PEND_REFILL``, and no
       bundle in flight whose device read has been sent)
   * - that load belongs to the held bundle
     - ``oldest_stage`` equals ``held_stage``

E4 and E5 use their stall, not the hold, and the load/store unit reports the
stage of its oldest load rather than matching it against the pipe itself.
Both keep the pipe control and commit, which depend on ``enter``, off the
entry path, so that no combinational loop forms.

The held bundle's loads are all dropped, the trigger (the oldest one) and any
other pending load of the bundle. Their results become invalid in place, and
every select that points at them, from the same bundle or a younger one,
reads an invalid operand from the next cycle on. An ALU or FMA consumer then
produces an invalid result, and a branch with an invalid operand follows its
prediction. For example, in the loop bundle ``ld x5, 0(x10)`` in LS0 and
``add x11, x11, x5`` in ALU0, the add issues in the cycle after entry with an
invalid ``x5`` and writes an invalid ``x11``. A store of the held bundle that
waits for its data in E5 got a store buffer entry in E3, before runahead. At
entry its record becomes a runahead store, and the runahead store cache marks
its bytes through the E3 mark port, which no runahead store uses in the entry
cycle. When its data comes in E5, invalid or not, it goes to the runahead
store cache with its invalid bit, so a later runahead load of those bytes
returns invalid. The same data also reaches the store buffer entry, which is
never committed, because commit is suppressed, and which the exit discards
with the other gated stores.

Younger bundles in E3 to W can have loads of their own waiting when the entry
comes. In a loop whose next bundle loads another array, for example, that
bundle's load misses one cycle after the held one and has sent its refill by
the time of the entry. From the entry cycle to the exit, the load/store unit
turns every pending load of a younger bundle that waits for a refill or for
a drain into a ready result with the invalid bit set. A drain can last the
whole episode, because stores that are still gated never commit in runahead.
These loads
return through the normal return port, oldest first and one a cycle, so
issue marks their destinations invalid as it does for any returning load,
and a consumer in the same bundle, a bypass select that points at the load
and store data read an invalid operand. The refill keeps its MSHR and only
fills the cache, because no pending load waits for it any more. Outside
runahead nothing changes, and a bundle still waits in W for its load.

Stores of younger bundles that got their entries before runahead write their
data to the store buffer, not to the runahead store cache. So every store data
word written to the store buffer in runahead also writes an invalid bit in its
entry, for the held bundle's stores as well. A runahead load that forwards
from an entry with the bit set returns invalid, in E3 or when the data comes
while it waits. The waiting case is the common one. When a loop stores a
loaded value and reads it back in the next bundle, for example, the load one
bundle behind the held store found that store buffer entry in E3 before
runahead started and never looks at the runahead store cache. The exit
discards these entries with the other gated stores, and the bit is never read
outside runahead.

The exit flushes every stage, so no load that was pending during the episode
is left in the pipe afterwards. A refill sent by a younger bundle before or
during the episode can therefore never write a restored register. When the
bundle runs again after the exit, its load finds the line in the cache, or
merges into the MSHR that is still open and waits in W like any other miss.

The trigger can return in the entry cycle. The load/store unit then records
it as arrived at entry, ``trigger_returned`` is raised in the next cycle, and
the episode ends with the shortest possible length (``exit`` two cycles
after ``enter``). An interrupt pending in the entry cycle blocks entry, so it
is taken at W after the miss. A bus error on the trigger's refill also counts
as its return and ends the episode; the load runs again after the exit and
takes its access fault there. Clearing the runahead bit of ``dbtctrl`` while
a bundle waits only stops entry, because the CSR write leaves W before the
held bundle.

In guest mode the checkpoint is the state just before the held bundle. In
native mode it is the last commit point, and runahead starts only when that
commit point was a native one, so that the checkpoint has a native address; a
region entered from guest code waits for its miss until its first commit
point. The mode is that of the last bundle that left W, so the held bundle
must be in it: a native held bundle behind a guest one waits for its miss.
Invalid bits cover all 64 registers of both files and every slot.
``lod_commit`` latches the mode of the episode at entry: it is native when the
held bundle is native and the checkpoint has a native address. The bundles
that pass W during the episode can leave the region through its exit, so
their mode says nothing about where the replay starts. The
exit of a native episode redirects with ``RD_ROLLBACK`` in native mode to the
checkpoint native address, restores x1 to x31, f0 to f31 and ``fcsr``, and
discards the gated stores and alias entries of the uncommitted region; the
runahead store cache is cleared and the predictor restores its history and
return stack. An exit caused by an interrupt (one pending in the cycle before
the exit or in the exit cycle) instead rolls back to the checkpoint guest PC in guest mode, where the
interrupt is taken at the first bundle. When a mispredict in E5 meets the exit
in one cycle, the exit wins: the E5 bundle is killed, and ``lod_int`` drops
its redirect and its predictor update.

Vector integer lanes
--------------------

Each of the two vector pipes of ``lod_vpu`` carries one integer lane,
``lod_vpu_int_pipe``. V0 is built with the multiplier and the divider
(``HAS_MULTIPLY = 1``), V1 without them. A lane takes one part per cycle,
starting when the part's bundle leaves E4, and presents the part's
destination register at the end of E7. Its stage registers move with
``issue_pipe`` exactly like those of the scalar multiplier and the FMA pipes
(section "Stage control"). We compute every element width in its own
datapath and select the width at the end of each stage, so no carry or shift
chain ever has to be cut at an element boundary that changes with SEW.

Lane operation encoding
^^^^^^^^^^^^^^^^^^^^^^^

The decoders carry the RVV fields unchanged (``funct6``, ``funct3``, the
``vs1`` field and ``vm``), and ``lod_vpu_pkg::vpu_int_decode`` turns them into
a ``vpu_int_ctrl_t`` in the read stage. The operation says what each element
does. The other fields say where the operands come from and at which width.

=================  ===========================================================
Field              Meaning
=================  ===========================================================
``legal``          the fields name an integer or fixed-point operation that
                   this lane executes
``op``             ``vpu_int_op_e``, listed below
``source``         second operand: ``SRC_VECTOR`` (vs1), ``SRC_SCALAR`` (rs1)
                   or ``SRC_IMMEDIATE``
``masked``         ``vm`` = 0. For ``VI_ADC``, ``VI_SBC``, ``VI_MADC``,
                   ``VI_MSBC`` and ``VI_MERGE`` the v0 bit is a data operand
                   (carry, borrow or select), and no element is masked off
``widen``          vs1 and vs2 have SEW elements, the result 2 × SEW
``wide_source``    vs2 already has 2 × SEW elements (``.wv``, ``.wx`` and
                   narrowing)
``narrow``         the result has SEW elements taken from a 2 × SEW vs2
``vs2_signed``     sign-extend narrow vs2 elements (widening, ``vsext``) and
                   treat vs2 as signed in ``vmulh*`` and ``vsmul``, which
                   needs both set
``vs1_signed``     the same for vs1 or the scalar, ``vsmul`` included
``extend``         ``vzext``/``vsext`` factor as log2 (1, 2, 3 for vf2, vf4,
                   vf8)
``mask_result``    the result is one bit per element (compares, ``vmadc``,
                   ``vmsbc``)
``needs_v0``       only pipe V0 executes it (multiply, multiply-add, divide)
``divide``         iterative, result at W
=================  ===========================================================

``vpu_int_op_e`` has one value per element function. The widening, narrowing
and extending forms share the value of their base operation and set the width
fields above. For example ``vwsubu.wx`` decodes to ``VI_SUB`` with
``source = SRC_SCALAR``, ``widen``, ``wide_source`` and both signed bits
clear, and ``vnclip.wi`` to ``VI_CLIP`` with ``narrow`` and
``source = SRC_IMMEDIATE``.

=====================================  =======================================
Values                                 Instructions
=====================================  =======================================
``VI_ADD``, ``VI_SUB``, ``VI_RSUB``    ``vadd``, ``vsub``, ``vrsub``,
                                       ``vwadd[u]``, ``vwsub[u]`` (all forms)
``VI_ADC``, ``VI_SBC``, ``VI_MADC``,   ``vadc``, ``vsbc``, ``vmadc``,
``VI_MSBC``                            ``vmsbc``
``VI_AND``, ``VI_OR``, ``VI_XOR``      ``vand``, ``vor``, ``vxor``
``VI_SLL``, ``VI_SRL``, ``VI_SRA``     ``vsll``, ``vsrl``, ``vsra``,
                                       ``vnsrl``, ``vnsra``
``VI_SEQ`` to ``VI_SGT``               ``vmseq``, ``vmsne``, ``vmsltu``,
                                       ``vmslt``, ``vmsleu``, ``vmsle``,
                                       ``vmsgtu``, ``vmsgt``
``VI_MINU``, ``VI_MIN``, ``VI_MAXU``,  ``vminu``, ``vmin``, ``vmaxu``,
``VI_MAX``                             ``vmax``
``VI_MERGE``, ``VI_MOVE``              ``vmerge``, ``vmv.v.v``/``.v.x``/
                                       ``.v.i``
``VI_EXTEND``                          ``vzext``, ``vsext`` (vf2, vf4, vf8)
``VI_SADDU``, ``VI_SADD``,             ``vsaddu``, ``vsadd``, ``vssubu``,
``VI_SSUBU``, ``VI_SSUB``              ``vssub``
``VI_AADDU``, ``VI_AADD``,             ``vaaddu``, ``vaadd``, ``vasubu``,
``VI_ASUBU``, ``VI_ASUB``              ``vasub``
``VI_SSRL``, ``VI_SSRA``,              ``vssrl``, ``vssra``, ``vnclipu``,
``VI_CLIPU``, ``VI_CLIP``              ``vnclip``
``VI_MUL``, ``VI_MULH``,               ``vmul``, ``vmulh``, ``vmulhu``,
``VI_MULHU``, ``VI_MULHSU``            ``vmulhsu``, ``vwmul[u|su]``
``VI_MACC``, ``VI_NMSAC``,             ``vmacc``, ``vnmsac``, ``vmadd``,
``VI_MADD``, ``VI_NMSUB``              ``vnmsub``, ``vwmacc[u|su|us]``
``VI_SMUL``                            ``vsmul``
``VI_DIVU``, ``VI_DIV``, ``VI_REMU``,  ``vdivu``, ``vdiv``, ``vremu``,
``VI_REM``                             ``vrem``
=====================================  =======================================

The decode function checks the fields alone. The rules that need ``vtype``
(no widening or narrowing at SEW = 64, the ``vf`` factor against SEW and
LMUL, register overlaps) belong to the cracker.

Operands and results
^^^^^^^^^^^^^^^^^^^^

The read stage presents one part as ``vpu_lane_req_e4``
(``vpu_int_req_t``). The mask and body bits index the elements of the
destination register at its own element width, bit 0 being the register's
first element. For a mask-producing part they index the part's source
elements.

===============  ===========  ================================================
Field            Width        Content
===============  ===========  ================================================
``valid``        1            a part for this lane is in E4
``ctrl``         struct       decoded operation (``vpu_int_ctrl_t``)
``sew``          2            SEW as log2(SEW / 8)
``part``         3            index of the destination register in its group
                              (for a mask result, of the source register)
``section``      3            which half (widening, narrowing) or which
                              half, quarter or eighth (``vzext``, ``vsext``)
                              of a narrow source register the part reads; for
                              narrowing, also which half of the destination
                              register it writes
``vs2``          128          vs2 register of the part
``vs1``          128          vs1 register of the part
``scalar``       64           rs1, taken at SEW as the V specification says
``immediate``    5            ``simm5``, or ``uimm5`` for shifts and clips
``old``          128          old destination register
``mask``         16           v0 bits of the part's elements
``body``         16           elements with ``vstart`` <= index < ``vl``
``vxrm``         2            fixed-point rounding mode
===============  ===========  ================================================

An element is active when its body bit is set and, for a masked operation,
its v0 bit is set. Every inactive element keeps its old value, so a lane is
always undisturbed, which both tail and mask policies allow. A part with no
body element clears ``write``. A mask-producing part writes the whole
destination register. It places its bits at indices ``part`` × 128 / SEW
onwards and keeps every other bit from ``old``, so the parts of one compare
chain through ``old``.

==========================  ====================================================
Output                      Content
==========================  ====================================================
``lane_vpu_result_e7``      ``valid``, ``write``, ``data`` (128 bits) and
                            ``vxsat``, while the part is in E7
``lane_vpu_divide``         the same for a divide part, one cycle, when the
                            divider finishes (V0 only)
``lane_vpu_divide_busy``    the divider holds a part (V0 only)
==========================  ====================================================

``vxsat`` is set when any active element saturated. A divide part has
``valid`` clear in ``lane_vpu_result_e7``, because its result comes later.

Stages
^^^^^^

=====  ========================================================================
Stage  Work
=====  ========================================================================
E4     second operand selected and splatted at SEW; narrow sources picked by
       ``section`` and extended; active bits; V0: the multiplier of
       ``vnmsac``/``vnmsub`` negated, and both factors cut into the 16-bit
       inputs of the multiplier array, sign corrections
E5     one add or subtract with carry per element, compares, min/max, logic,
       merge, shifts with the guard and sticky bits; saturating add and
       subtract clamped; fixed-point rounding increment chosen; V0: 16 × 16
       chunk products, each left as a sum and a carry row
E6     rounding increment added (averaging add, scaling shift, clip); V0:
       carry-save reduction with the accumulator
E7     clip to SEW, narrowing and mask bits placed, inactive elements merged
       from ``old``, ``vxsat``; V0: final product add, ``vsmul`` rounding and
       saturation
=====  ========================================================================

The multiplier splits every element into 16-bit chunks and forms 32
unsigned 16 × 16 products (one byte pair each at SEW = 8). A signed element
x = xu - xs × 2^SEW adds -xs × yu × 2^SEW to its product, and likewise for
the other factor, so E4 prepares two correction terms and a constant in the
upper half of each product field, as the scalar multiplier does. The two
rows of every chunk product, the corrections and the accumulator of one
element are summed in a 128-bit field per 64-bit half, with carries cut at
the boundaries of the 2 × SEW products. A widening multiply extends its
sources in E4 and multiplies at 2 × SEW, keeping the low half.

The element adder of E5, the rounding increment of E6 and the subtract and
negations of the divider are written as prefix adders in the RTL, because
synthesis builds a plain ``+`` there as a ripple chain that misses the
clock.

Synthesized alone as V0 at the slow corner of ASAP7 with the unit
constraints (``make synth-vpu-int``), a lane has 84,205 cells and 6,275
flops and meets the 2,500 ps clock with 127 ps of setup slack, the worst
path being the operand cut of the multiplier in E4. It has not been laid
out.

Divider
^^^^^^^

``vdiv``, ``vdivu``, ``vrem`` and ``vremu`` run on one restoring divider in
V0, one quotient bit per cycle, element after element. The divider takes the
part when it leaves E4 and owns its bundle from then on, as the scalar
divider does. An active element takes SEW + 3 cycles (element select, magnitudes,
SEW steps, signs and write), an inactive one takes one cycle, and one more
cycle presents the result. The cycles are counted from the one in which the part
leaves E4, so the result is presented that many cycles later. A part of SEW = 32 with all four elements active
therefore takes 4 × 35 + 1 = 141 cycles. Division by zero gives all ones and
the dividend as remainder, and overflow gives the dividend and a zero
remainder, as the V specification requires.

Vector FP lanes
---------------

The FP datapath of the vector pipes V0 and V1 is built from the scalar FMA
pipe. Each pipe (``lod_vpu_fp_pipe``) holds four ``lod_fpu_pipe`` lanes, so a
part of four single or two double elements goes through in one pass, and every
result is ready at the end of E7 like a scalar FMA. The lanes run under the
same stage control (``issue_pipe``) as the scalar pipes, so a hold keeps a
part in its stage and a kill drops it. Divide and square root do not use the
lanes. V0 has its own iterative unit (``lod_vpu_fp_divide``) around a
``lod_fpu_divsqrt`` instance. ``lod_vpu_fp`` holds both pipes and the divider,
and ``lod_vpu`` instantiates it. It is not yet connected in ``lod_core``, so
``make lint`` and ``make elab`` check it on its own (``lint-vpu-fp`` and
``elab-vpu-fp``).

The pipe registers the lane results and the part record at the end of E7 and
merges them into the old destination in W, so its result (``fp_vpu_w``) comes
from flops through a few levels of selects. It is the W stage of the vector
result for the write register and the bypass, and ``lod_vpu`` must not
register it again.

=======================  =========  ==============================================
Port of ``lod_vpu_fp``   Direction  Meaning
=======================  =========  ==============================================
``issue_pipe``           in         stage control (``pipe_ctrl_t``)
``vpu_fp_e4[1:0]``       in         part request of V0 and V1 in E4 (``vfp_req_t``)
``fp_vpu_w[1:0]``        out        part result of V0 and V1 in W (``vfp_result_t``)
``fp_vpu_divide``        out        divide or square-root part result
                                    (``vfp_result_t``)
``fp_vpu_divide_busy``   out        the divider holds a part
=======================  =========  ==============================================

Lane operations
^^^^^^^^^^^^^^^

``lod_vpu_fp_pkg`` decodes the RVV fields funct6, funct3 (OPFVV or OPFVF), vs1
and vm with ``vfp_decode`` into a ``vfp_uop_t``. The function returns
``valid`` low for every encoding that is not an FP lane operation, the FP
reductions and the moves between ``f`` and vector registers included. It does
not see SEW or vs2, so the decoder must still reject as reserved every FP
instruction at SEW 8, every one at SEW 16 but the six conversions between
16-bit integers and single, the widening and narrowing forms at SEW 64, and
``vfmv.v.f`` with vs2 other than ``v0``.

==============  =============================================================
Field           Meaning
==============  =============================================================
``op``          operation (``vfp_op_e``, table below)
``shape``       ``VFP_SAME`` (SEW op SEW), ``VFP_WIDE`` (2*SEW = SEW op SEW),
                ``VFP_WIDE_W`` (2*SEW = 2*SEW op SEW), ``VFP_NARROW``
                (SEW = 2*SEW op)
``scalar``      the second source is the ``f`` register (OPFVF)
``rtz``         rounds towards zero whatever ``frm`` says
``rod``         rounds to odd (``vfncvt.rod.f.f.w``)
``masked``      vm = 0
``divide``      V0 only: divide or square root
==============  =============================================================

==================  ================================================  ==============
``vfp_op_e``        Instructions                                      Lane operation
==================  ================================================  ==============
``VFP_ADD``         vfadd, vfwadd, vfwadd.w                           FP_ADD
``VFP_SUB``         vfsub, vfwsub, vfwsub.w                           FP_SUB
``VFP_RSUB``        vfrsub                                            FP_SUB
``VFP_MUL``         vfmul, vfwmul                                     FP_MUL
``VFP_MACC`` ...    vfmacc, vfnmacc, vfmsac, vfnmsac and the          FP_MADD ...
                    widening forms
``VFP_MADD`` ...    vfmadd, vfnmadd, vfmsub, vfnmsub                  FP_MADD ...
``VFP_MIN/MAX``     vfmin, vfmax                                      FP_MIN, FP_MAX
``VFP_SGNJ*``       vfsgnj, vfsgnjn, vfsgnjx                          FP_SGNJ ...
``VFP_EQ/NE``       vmfeq, vmfne                                      FP_EQ
``VFP_LT/LE``       vmflt, vmfle                                      FP_LT, FP_LE
``VFP_GT/GE``       vmfgt, vmfge (operands swapped)                   FP_LT, FP_LE
``VFP_CLASS``       vfclass                                           FP_CLASS
``VFP_CVT_XU_F``    vfcvt, vfwcvt, vfncvt to unsigned, .rtz forms     FP_CVT_IF
``VFP_CVT_X_F``     the same to signed                                FP_CVT_IF
``VFP_CVT_F_XU``    vfcvt, vfwcvt, vfncvt from unsigned               FP_CVT_FI
``VFP_CVT_F_X``     the same from signed                              FP_CVT_FI
``VFP_CVT_F_F``     vfwcvt.f.f, vfncvt.f.f, vfncvt.rod.f.f            FP_CVT_FF
``VFP_MERGE``       vfmerge.vfm                                       FP_SGNJ
``VFP_MOVE``        vfmv.v.f                                          FP_SGNJ
``VFP_REC7``        vfrec7                                            none (E4 table)
``VFP_RSQRT7``      vfrsqrt7                                          none (E4 table)
``VFP_DIV``         vfdiv                                             divider
``VFP_RDIV``        vfrdiv                                            divider
``VFP_SQRT``        vfsqrt                                            divider
==================  ================================================  ==============

The FMA forms keep the RVV operand order: the ``acc`` forms add to the old
destination and the ``add``/``sub`` forms multiply it. Merge and move go
through a lane as a sign injection of a value with itself, which copies any
bit pattern and raises no flag.

Operands and results
^^^^^^^^^^^^^^^^^^^^

A request (``vfp_req_t``) holds one part and is read in E4.

==============  =============================================================
Field           Meaning
==============  =============================================================
``valid``       a part is in E4 and its operands are ready
``uop``         decoded operation
``sew``         SEW of ``vtype``: ``VFP_SEW32``, ``VFP_SEW64``, or ``VFP_SEW16``
                for the conversions between 16-bit integers and single
``part``        register of the group (0 to 7)
``half``        widening: half of the narrow sources; narrowing: half of
                the destination
``frm``         dynamic rounding mode (0 to 4)
``vs2``         128 bits
``vs1``         128 bits
``scalar``      the ``f`` register, 64 bits
``old``         old destination, 128 bits
``mask``        ``v0`` bits of the part's elements, bit j for element j
``body``        bit j set when element j lies in [vstart, vl)
==============  =============================================================

Element j of a part is element ``part * 4 + j`` of the instruction at SEW 32
and ``part * 2 + j`` at SEW 64 and in widening and narrowing parts. At SEW 32
a part has four elements in bits ``32j`` upwards, and at SEW 64 two in bits
``64j`` upwards. A widening part has two elements. Its narrow sources take
elements ``2 * half + j`` of their register and its wide sources and result
use 64-bit element j. A narrowing part reads 64-bit elements 0 and 1 of
``vs2`` and writes elements ``2 * half`` and ``2 * half + 1`` of the 32-bit
destination. For example, ``vfwadd.vv`` with LMUL = 1 cracks into part 0,
half 0 (elements 0 and 1) and part 1, half 1 (elements 2 and 3).

At SEW 16 the lanes do only ``vfwcvt.f.x.v`` and ``vfwcvt.f.xu.v`` (16-bit
integer to single) and ``vfncvt.x.f.w``, ``vfncvt.xu.f.w`` and their ``.rtz``
forms (single to 16-bit integer). Such a part has four elements, element
``part * 4 + j``. A widening part reads 16-bit elements ``4 * half + j`` of
``vs2`` and writes single element j. A narrowing part reads single element j
and writes 16-bit element ``4 * half + j``. The lane converts to a 32-bit
integer, and W saturates a value outside the 16-bit range to the largest or
smallest 16-bit integer with NV as its only flag, as the scalar conversions do
at their own width.

An element is active when its body bit is set and, for a masked operation,
its mask bit is set. ``vfmerge.vfm`` uses the mask bit to choose between the
scalar and ``vs2`` and treats every body element as active. Inactive elements
and the rest of the destination keep the old destination, so the unit always
behaves as undisturbed. A compare writes bit ``part * 4 + j`` (or
``part * 2 + j``) of the destination for each active element and keeps every
other bit of the old destination, so the parts of one compare chain through
the destination.

At SEW 32 the ``f`` operand must be NaN-boxed. A value whose upper 32 bits are
not all ones is taken as the canonical NaN (``0x7fc00000``), in the arithmetic
as well as in ``vfmerge`` and ``vfmv.v.f``.

===========  ===============================================================
Output       Meaning
===========  ===============================================================
``valid``    a part result is in W (pipes), or the divider's part is done
``write``    the part has at least one body element and must be written
``data``     128-bit destination value
``flags``    fflags of the part's active elements, {NV, DZ, OF, UF, NX}
===========  ===============================================================

Stages
^^^^^^

=====  =====================================================================
Stage  Work
=====  =====================================================================
E4     element select, NaN-box of the scalar, exact widening of single
       operands, lane requests; reciprocal and square-root estimates;
       lane E4 (unpack, special cases, first product rows)
E5     lane product and addend alignment
E6     lane add and leading-zero count
E7     lane round and pack; lane results and part record registered
W      round to odd, 16-bit saturation, compare bits and inactive elements
       merged with the old destination; flags
=====  =====================================================================

Lane k computes the element whose result lands in 32-bit word k of the
destination. At SEW 32 that is element k. A 64-bit result (SEW 64 or a
widening part) of element j goes to lane 2j and fills words 2j and 2j + 1, and
a narrowed element j goes to lane ``2 * half + j``. A compare at SEW 64 uses
lane ``2 * part[0] + j``, so mask bit b always comes from lane b mod 4. A
16-bit result of lane k goes to halfword ``4 * half + k``. With this mapping
every destination bit chooses between a few sources in W (its own lane, the
lane below for the upper half of a double, a lane's 16-bit result, and the old
destination), with selects taken from registers only.

Beside the lanes, a side register carries the part from E4 to W: the old
destination with the estimate results already in place, a take bit per lane,
the estimate flags and the placement fields. The estimate tables are constant
tables generated by ``rtl/lod_vpu_fp_estimate_table.py``.

Round to odd uses the lane's round towards zero and then sets the result's
least significant bit when the result is inexact. An overflow gives the largest
finite value, which is already odd, and a result that would be zero gives the
smallest subnormal.

Synthesized alone at the slow corner (``make synth-vpu-fp``, lanes kept as
modules), ``lod_vpu_fp`` has 191,121 cells and 15,064 flops and meets the
2,500 ps clock with 4 ps to spare in the estimate, far less than the 50 ps
that the synthesis notes call safe for a unit run alone (netlist without
buffering: -788 ps, where ``lod_fpu`` alone gives -211 ps). The worst paths
are the lane result into the W register and the operand select in front of
the lane's E4 product tree. Three choices keep them short: the widening normalize uses a
one-hot leading-one select instead of a count and a shifter, the half and
scalar selects come after the widening, and the lane results go into W flops
without a load enable (``lane_fresh_w``), with a second copy
(``lane_held_w``) taken after the first W cycle for a bundle that W holds.
No layout was run.

Divide and square root
^^^^^^^^^^^^^^^^^^^^^^

The divider takes the part when its bundle leaves E4 and runs the active
elements one after another through one ``lod_fpu_divsqrt``. Its bundle must
wait in W until ``fp_vpu_divide.valid`` is asserted, and the result then
stays valid until the bundle leaves W. ``fp_vpu_divide_busy`` is asserted
from the cycle after the part leaves E4 until its bundle has left W, and a
second divide part must wait in E4 while it is asserted. A kill of the bundle
in any stage aborts the part.

===========================  ==================
Element                      Cycles per element
===========================  ==================
SEW 64 divide or square      34
root
SEW 32 divide                19
SEW 32 square root           20
NaN, infinity or zero        3
operand (no iteration)
inactive element             0
===========================  ==================

A part's result is valid one cycle after its last element completes, and a
part with no active element is valid in the cycle after it leaves E4.
