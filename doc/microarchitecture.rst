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
load, an atomic and LR/SC are performed only when their bundle is in W with no
other incomplete load, after older stores have drained; so a device read is
sent at most once per commit.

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
