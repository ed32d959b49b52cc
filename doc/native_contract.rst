Native code contract
====================

Translation firmware writes native routines as a sequence of bundles. A bundle
is one 32-bit header followed by up to seven 32-bit micro-ops, some of which
carry one 32-bit extension word. The whole bundle is at most 32 bytes, starts
on a 4-byte boundary and issues in one cycle, with one micro-op in each slot it
names. This document fixes the encoding, the rules the hardware relies on, the
decoded micro-op that each encoding produces, and the in-memory tables that the
fetch unit reads for the translation lookup. Words are little-endian and the
header is at the lowest address.

Bundle layout
-------------

The header names the used slots with a seven-bit mask. The micro-ops follow
the header in ascending slot order, so the first micro-op goes to the lowest
set bit of the mask, the second to the next one, and so on. A micro-op with its
``X`` bit set is followed directly by its extension word, which is never a
micro-op itself.

==========  =======  ===========================================================
Field       Bits     Meaning
==========  =======  ===========================================================
``LEN``     3:0      bundle length in 32-bit words, header included (1 to 8)
``SLOTS``   10:4     used slots, bit ``4 + s`` for slot ``s`` of the table below
``C``       11       commit attribute present
``GPC``     17:12    integer register holding the guest PC of the next guest
                     instruction (valid with ``C``)
``GCOUNT``  25:18    guest instructions completed since the previous commit
                     point (valid with ``C``)
``RSV``     31:26    reserved, must be zero
==========  =======  ===========================================================

====  ========  ====================  =========================================
Slot  Name      Unit                  Micro-op classes
====  ========  ====================  =========================================
0     ``LS0``   load/store pipe 0     loads and stores, older in memory order
1     ``LS1``   load/store pipe 1     loads and stores
2     ``ALU0``  ALU 0                 ALU, branches, exit, firmware operations
3     ``ALU1``  ALU 1                 ALU, branches, exit
4     ``MD``    multiply/divide       RV64M
5     ``FP0``   FP pipe 0             F and D
6     ``FP1``   FP pipe 1             F and D
====  ========  ====================  =========================================

The number of words implied by the mask and the ``X`` bits, one for the
header, one for each micro-op and one for each extension word, must equal
``LEN``. A header with ``SLOTS = 0`` and ``LEN = 1`` is an empty bundle. It is
the padding the firmware uses to move the next bundle to a block boundary, and
with ``C`` set it is a commit point that does nothing else.

For example, a bundle with a load in ``LS0``, an add with a 32-bit immediate in
``ALU0`` and a multiply in ``MD`` is five words long: header
(``LEN = 5``, ``SLOTS = 0b0010101``), load, add, the add's immediate, multiply.

Micro-op word
^^^^^^^^^^^^^

Every micro-op word has the same field positions. The class comes from the
slot, and ``OPC`` is read with the table of that class.

=========  =======  ===========================================================
Field      Bits     Meaning
=========  =======  ===========================================================
``X``      0        an extension word follows
``M``      1        class modifier: ``I`` for ALU and firmware operations,
                    ``P`` for loads and stores, ``R4`` for FP, zero for MD
``OPC``    7:2      operation
``RD``     13:8     destination register
``RS1``    19:14    first source register
``RS2``    25:20    second source register
``F``      31:26    function bits, third source register or immediate bits
=========  =======  ===========================================================

Registers are numbered 0 to 63 in each file. Integer register 0 reads as zero
and ignores writes. Registers 1 to 31 of each file hold the guest registers at
every commit point, and 32 to 63 are scratch (see "Commit attribute").

Immediates
^^^^^^^^^^

The decoded micro-op has one 32-bit immediate, ``imm``, which comes from one of
three places.

===================  ==========================================================
Form                 ``imm``
===================  ==========================================================
``X = 1``            the extension word
short I (``X = 0``)  bits 31:20 of the micro-op, sign-extended
short S (``X = 0``)  bits 31:26 and 13:8 of the micro-op (``{F, RD}``),
                     sign-extended
none                 zero
===================  ==========================================================

ALU and firmware operations take the short I form when ``I = 1`` and
``X = 0``. Loads always take the short I form and stores the short S form
when ``X = 0``, so a zero offset needs no extension word. ``I`` and ``X`` are
never both set. Branch targets and jump targets are byte offsets from the
bundle's own address, so a routine can be moved as a whole.

Micro-op classes
----------------

The tables below give every legal ``OPC`` value and the ``uop_t`` that both
decoders produce for it. Every ``OPC`` value not listed is an unknown opcode.
The following holds for every class:

* ``valid`` is set for each slot in ``SLOTS`` and ``seq`` is 0.
* ``rd``, ``rs1``, ``rs2`` and ``rs3`` are copied from the word where their
  type is not ``RT_NONE``, and are zero otherwise.
* An integer destination of register 0 is given ``rd_type = RT_NONE`` and
  ``rd = 0``. An integer source of register 0 keeps ``RT_INT`` and reads zero.
* ``mem`` and ``fp`` are zero unless the class table sets them.

ALU
^^^

ALU micro-ops are placed in ``ALU0`` or ``ALU1``, with ``unit = UNIT_ALU``,
``op = OPC[4:0]`` (an ``alu_op_e`` value) and ``word = OPC[5]``.

==============  ============  =====  =====  =====  ==========  ===============
Operation       ``OPC``       rs1    rs2    rd     Immediate   ``use_imm``
==============  ============  =====  =====  =====  ==========  ===============
ADD             0x00          INT    INT    INT    optional    when I or X
SUB             0x01          INT    INT    INT    none        0
SLL, SLT, SLTU  0x02 to 0x04  INT    INT    INT    optional    when I or X
XOR, SRL, SRA   0x05 to 0x07  INT    INT    INT    optional    when I or X
OR, AND         0x08, 0x09    INT    INT    INT    optional    when I or X
LUI             0x0A          NONE   NONE   INT    required    1
AUIPC           0x0B          NONE   NONE   INT    required    1
PASS_A (move)   0x0C          INT    NONE   INT    none        0
BEQ to BGEU     0x10 to 0x15  INT    INT    NONE   X required  0
JAL             0x16          NONE   NONE   INT    X required  1
JALR            0x17          INT    NONE   INT    optional    1
EXIT            0x18          INT    NONE   NONE   optional    1
SETVL           0x19          INT    NONE   INT    X required  1
VGUARD          0x1A          NONE   NONE   NONE   X required  0
ADDW, SUBW      0x20, 0x21    INT    INT    INT    as ADD/SUB  as ADD/SUB
SLLW            0x22          INT    INT    INT    optional    when I or X
SRLW, SRAW      0x26, 0x27    INT    INT    INT    optional    when I or X
==============  ============  =====  =====  =====  ==========  ===============

In the immediate form ``rs2`` is not read (``rs2_type = RT_NONE``). Shift
amounts are ``imm[5:0]``, or ``imm[4:0]`` for the W forms. LUI writes the
sign-extended ``imm`` and AUIPC adds it to the bundle address, so a 32-bit
constant takes one micro-op and its extension word. ``RD`` must be zero for the
branches, and holds the guest ``vtype`` field for EXIT (see "Control
transfers"). An immediate marked "required" must come from ``I`` or
``X``, "X required" only from ``X``, and "none" from neither. Any other
combination is an unknown opcode.

Control transfers
^^^^^^^^^^^^^^^^^

A bundle holds at most one control transfer, in ``ALU0`` or ``ALU1``. It acts
after the whole bundle, which executes as a unit, and its link value is the
address of the next bundle (``pc_next``).

=============================  ================================  ============
Micro-op                       Target                            ``pred.kind``
=============================  ================================  ============
BEQ to BGEU                    bundle address + ``imm``          CT_BRANCH
JAL                            bundle address + ``imm``          CT_CALL if
                                                                 ``RD`` is 1
                                                                 or 5, else
                                                                 CT_JAL
JALR                           ``(rs1 + imm) & ~1``              see below
EXIT                           guest address ``rs1 + imm``       CT_EXIT
=============================  ================================  ============

JALR is ``CT_CALL`` when ``RD`` is 1 or 5, ``CT_RETURN`` when ``RD`` is 0 and
``RS1`` is 1 or 5, and ``CT_JALR`` otherwise, as for the guest instructions.
Native targets must be 4-byte aligned.

EXIT also tells the guest decoder the ``vtype`` in force at its target, in its
``RD`` field, because the region may have changed it and the decoder cracks
vector instructions by it (design review, row V5). With ``RD[5] = 1``,
``RD[4:3]`` is ``vsew`` and ``RD[2:0]`` is ``vlmul``, and ``vlmul = 4`` stands
for ``vill``. The guest decoder loads the field when the EXIT passes D2,
predicted or not, and the EXIT's bundle carries it for a later redirect. With
``RD = 0`` the decoder keeps the ``vtype`` it held when native execution was
entered, which is right only when no SETVL can have run since then, so a
translation with vector code gives the field on each EXIT. ``vta``, ``vma``
and ``vl`` are not needed to crack, and commit holds them.

EXIT leaves native mode. Its target is a guest virtual address, which is
looked up in the translation lookup cache like any guest redirect, so an exit
to a translated address can land in another native routine directly. A bundle
with an EXIT must carry the commit attribute, and its ``GPC`` register must
hold the exit target. The core predicts an EXIT through ``x1`` or ``x5`` from
its return stack, so a translated function that a guest call enters should
end with ``EXIT x1`` (or ``x5``, as the guest's return does), and other exits
should use other registers. An EXIT pushes nothing, so a region that reaches a
guest call (JAL or JALR that writes ``x1`` or ``x5``) should end with an EXIT to
the call instruction itself. The call then runs in guest mode and pushes its
return address, and the EXIT at the end of the callee's translation is
predicted from it.

Multiply and divide
^^^^^^^^^^^^^^^^^^^

MD micro-ops are placed in ``MD``, with ``unit = UNIT_MD``,
``op = OPC[2:0]`` (an ``md_op_e`` value), ``word = OPC[5]``, integer ``rs1``,
``rs2`` and ``rd``, and ``use_imm = 0``. ``M`` and ``X`` must be zero.

=================================================  ==========================
Operation                                          ``OPC``
=================================================  ==========================
MUL, MULH, MULHSU, MULHU, DIV, DIVU, REM, REMU     0x00 to 0x07
MULW                                               0x20
DIVW, DIVUW, REMW, REMUW                           0x24 to 0x27
=================================================  ==========================

Loads and stores
^^^^^^^^^^^^^^^^

Loads and stores are placed in ``LS0`` or ``LS1`` with ``unit = UNIT_LSU``.
``OPC`` is a set of attribute bits.

==========  ==================================================================
``OPC``     Meaning
==========  ==================================================================
1:0         ``mem.size`` (``mem_size_e``)
2           ``mem.is_unsigned`` (loads of B, H and W only)
3           data register is an FP register (sizes W and D only, never
            unsigned)
4           ``mem.native_class``
5           store (``op = MEM_STORE``), else load (``op = MEM_LOAD``)
==========  ==================================================================

========================  ======  ==========  ======  ========================
Micro-op                  rs1     rs2         rd      ``imm``
========================  ======  ==========  ======  ========================
load                      INT     NONE        INT/FP  short I or extension
store                     INT     INT/FP      NONE    short S or extension
protected load (``P``)    INT     NONE        INT/FP  ``sext(ext[31:16])``
checking store (``P``)    INT     INT/FP      NONE    ``sext(ext[31:16])``
========================  ======  ==========  ======  ========================

The address is ``rs1 + imm`` and ``use_imm`` is 1. ``aq`` and ``rl`` are zero.
With ``P = 1`` the extension word is required and holds a 16-bit offset and the
alias attribute.

=====================  =======================================================
Attribute              Decoded fields
=====================  =======================================================
protected load         ``mem.protect = 1``, ``mem.alias_index = ext[3:0]``,
                       ``ext[15:4]`` ignored
checking store         ``mem.check = 1``, ``mem.check_mask = ext[15:0]``
=====================  =======================================================

A guest-class access is translated and checked exactly as the same access in
guest mode, with the guest privilege for data (``csr_cfg.data_priv``). A
native-class access uses its address as a physical address, bypasses the
translation cache protection and is allowed only in native mode. A load or
store to device memory in a native region bundle rolls the region back, after
which the guest code makes a guest-class access. A native-class device access
is possible only in firmware context. Within one bundle the loads are performed
before the stores, so a device load is read before a device store of its own
bundle is written, whatever their slots. A store that must come first goes in
an earlier bundle. A bundle reads at most one device, and device loads in both
``LS0`` and ``LS1`` make it illegal. The ``LS0`` device load waits until the
``LS1`` load can no longer fault (its refill has returned), so a firmware
exception never loses a device value. Unsigned D-size loads, unsigned stores, unsigned FP accesses
and B or H FP accesses are unknown opcodes.

FP
^^

FP micro-ops are placed in ``FP0`` or ``FP1`` with ``unit = UNIT_FPU``. With
``R4 = 0``, ``op = OPC[4:0]`` (an ``fp_op_e`` value), ``fp.fmt = OPC[5]``, and
the function bits give the remaining attributes.

=========  ===================================================================
``F``      Decoded field
=========  ===================================================================
2:0        ``fp.rm``
3          ``fp.src_fmt``
4          ``fp.int_unsigned``
5          ``fp.int_long``
=========  ===================================================================

With ``R4 = 1`` the micro-op is a fused multiply-add: ``OPC[1:0]`` selects
MADD, MSUB, NMSUB or NMADD (``op = 3 + OPC[1:0]``), ``OPC[2]`` is ``fp.fmt``,
``OPC[5:3]`` is ``fp.rm``, ``F`` is ``RS3``, and ``fp.src_fmt = fp.fmt``.
``X`` must be zero in both forms.

=====================  ==========  ======  ======  ======  ======  =======================
``fp_op_e``            ``op``      rs1     rs2     rs3     rd      Guest instructions
=====================  ==========  ======  ======  ======  ======  =======================
ADD, SUB, MUL, DIV     0, 1, 2, 7  FP      FP      NONE    FP      FADD, FSUB, FMUL, FDIV
MADD to NMADD (R4)     3 to 6      FP      FP      FP      FP      FMADD to FNMADD
SQRT                   8           FP      NONE    NONE    FP      FSQRT
SGNJ, SGNJN, SGNJX     9 to 11     FP      FP      NONE    FP      FSGNJ, FSGNJN, FSGNJX
MIN, MAX               12, 13      FP      FP      NONE    FP      FMIN, FMAX
CVT_FF                 14          FP      NONE    NONE    FP      FCVT.S.D, FCVT.D.S
CVT_IF                 15          FP      NONE    NONE    INT     FCVT.{W,WU,L,LU}.{S,D}
CVT_FI                 16          INT     NONE    NONE    FP      FCVT.{S,D}.{W,WU,L,LU}
MV_XF                  17          FP      NONE    NONE    INT     FMV.X.W, FMV.X.D
MV_FX                  18          INT     NONE    NONE    FP      FMV.W.X, FMV.D.X
EQ, LT, LE             19 to 21    FP      FP      NONE    INT     FEQ, FLT, FLE
CLASS                  22          FP      NONE    NONE    INT     FCLASS
=====================  ==========  ======  ======  ======  ======  =======================

``fp.fmt`` is the format of the FP result, or of the FP source for CVT_IF,
MV_XF, the comparisons and CLASS. ``fp.src_fmt`` is the source format of
CVT_FF, and equals ``fp.fmt`` for every other operation. ``fp.int_long`` and
``fp.int_unsigned`` describe the integer side of CVT_IF and CVT_FI and are
zero otherwise. ``fp.rm`` is decoded as written. The operations that round
(ADD, SUB, MUL, DIV, SQRT, the fused forms, CVT_IF, CVT_FI, and CVT_FF to
single format) check it: 5 and 6 are illegal, and 7 selects ``frm``, which is
illegal when it holds 5, 6 or 7 at decode. Other operations ignore it.

Vector micro-ops
^^^^^^^^^^^^^^^^

The vector micro-ops below are specified ahead of the vector unit's
integration. Until then the native decoder treats them as unknown opcodes, so a
bundle that holds one is an illegal bundle.

A vector micro-op works on one part of a V instruction: one 128-bit register of
each register group it touches, or a fraction of one. It keeps the V
instruction's own fields, so the guest and native decoders share one operation
decode, and adds the part fields in its extension word, which is always present
(``X = 1``). Register fields are six bits wide as everywhere in the contract. A
vector register number uses bits 4:0 with bit 5 zero, and a scalar register
operand or destination names any of the 64 registers of its file.

Vector micro-ops never read ``vtype``. Their SEW, LMUL and part are static, so
a translation is correct only for the ``vtype`` that its firmware assumed, and
the ``vtype`` guard below checks it. They read ``vl`` as a source operand (see
"Same-bundle rules") and neither read nor write ``vstart``. A native region
always runs with ``vstart = 0``, because the lookup is not used at a return
into a load or store with ``vstart`` not zero, and any other native bundle
reaches W only after the guest load or store before it has completed.

Because a vector micro-op takes two words, a bundle holds at most three of
them, and then one more micro-op without an extension word. For example, ``LS0:
vle32.v v12, (r10)`` (part 0 at ``e32,m2``), ``vfmacc.vf v8, f1, v4`` at parts
0 and 1 in ``FP0`` and ``FP1``, and ``ALU0: addi r10, r10, 32`` is eight words:
the header (``LEN = 8``, ``SLOTS = 0b1100101``), the load and its part fields,
the add, and the two FMAs with theirs. The load writes ``v12``, and the FMAs
read ``v4`` and ``v5`` and write ``v8`` and ``v9``.

Vector arithmetic
^^^^^^^^^^^^^^^^^

Vector arithmetic micro-ops are placed in ``FP0`` (pipe V0) or ``FP1`` (pipe
V1), with ``unit = UNIT_VPU``. They use ``OPC`` values that no scalar FP
operation uses (bits 4:3 both set with ``R4 = 0``).

=========  =======  ===========================================================
Field      Bits     Meaning
=========  =======  ===========================================================
``X``      0        1
``M``      1        0
``OPC``    4:2      ``OPC[2:0]``: ``funct3`` of the V instruction (OPIVV to
                    OPMVX; 7 is an unknown opcode here)
``OPC``    6:5      ``OPC[4:3]``: ``2'b11``
``OPC``    7        ``OPC[5]``: ``vm``
``RD``     13:8     ``vd``, or the scalar destination of ``vmv.x.s``,
                    ``vcpop.m``, ``vfirst.m`` (integer) and ``vfmv.f.s`` (FP)
``RS1``    19:14    ``vs1``; the scalar source of the ``.vx`` and ``.vf``
                    forms, ``vmv.s.x`` and ``vfmv.s.f``; ``simm5`` or
                    ``uimm5`` in bits 18:14 for the ``.vi`` forms; the
                    sub-opcode of the unary groups (``VWXUNARY0``,
                    ``VXUNARY0``, ``VFUNARY0`` and the others)
``RS2``    25:20    ``vs2``
``F``      31:26    ``funct6``
=========  =======  ===========================================================

So ``vfmacc.vf v8, fa0, v4`` at part 1 is a word with ``OPC = {vm, 2'b11,
3'b101}``, ``RD = 8``, ``RS1`` the FP register that holds ``fa0``, ``RS2 = 4``
and ``F = 0b101100``, followed by its part fields. The registers it touches are
``v9`` and ``v5`` at ``e32,m2``. Register types follow the operation:
``RT_VEC`` for vector operands, ``RT_INT`` or ``RT_FP`` for the scalar ones,
and ``RT_NONE`` for an immediate in ``RS1``. ``imm`` is the sign-extended
``simm5`` (the ``uimm5`` zero-extended for the unsigned forms) of a ``.vi``
form and zero otherwise, and ``use_imm`` is set for the ``.vi`` forms.

Both pipes run integer and fixed-point add, subtract, logic, shift, compare,
min and max, merge, move, extension, averaging, saturating and clipping
operations, and the FP add, multiply, fused multiply-add, min and max, sign
injection, compare, classify, estimate and conversion operations. Only ``FP0``
runs integer multiply and multiply-add (``vsmul`` included), divide and
remainder, FP divide and square root, reductions, mask-register logical
operations, ``vcpop``, ``vfirst``, ``viota``, ``vid``, ``vmsbf``, ``vmsif``,
``vmsof``, slides, ``vrgather``, ``vrgatherei16``, ``vcompress``, the
whole-register moves and the moves between a scalar and element 0. One of these
in ``FP1`` makes the bundle illegal.

The parts of one reduction run in order, from part 0, which takes the start
value from element 0 of ``vs1``, to the last part, which writes ``vd``. A part
with no element below ``vl`` passes the running value on unchanged, and the
last part writes it to element 0 of ``vd`` whenever ``vl`` is above 0, also
when none of its own elements lies below ``vl``. The parts pass the running
value through the vector unit's reduction carry, so no part of another
reduction may come between them (design review, row V10). The hardware does not
check this.

Vector loads and stores
^^^^^^^^^^^^^^^^^^^^^^^

Vector loads and stores are placed in ``LS0`` or ``LS1`` with ``unit =
UNIT_LSU``. They use the FP-register byte access, which has no scalar meaning:
``OPC[3:0]`` is ``4'b1000``.

=========  =======  ===========================================================
Field      Bits     Meaning
=========  =======  ===========================================================
``X``      0        1
``M``      1        ``P``: protected load (unit-stride only) or checking store
``OPC``    5:2      ``OPC[3:0]``: ``4'b1000``
``OPC``    6        ``OPC[4]``: ``native_class``
``OPC``    7        ``OPC[5]``: store
``RD``     13:8     ``vd`` of a load, ``vs3`` (the data) of a store
``RS1``    19:14    base address register (integer)
``RS2``    25:20    ``lumop`` or ``sumop`` (bits 24:20 of the V instruction)
                    for unit-stride, the stride register (integer) for
                    strided, ``vs2`` (the index group) for indexed
``F``      28:26    ``vm``, then ``mop``: bit 26 ``vm``, bits 28:27 ``mop``
``F``      31:29    ``nf``
=========  =======  ===========================================================

The address is the base register, with no immediate. ``mop`` and ``nf`` keep
their V meaning: unit-stride, indexed unordered, strided, indexed ordered, and
NF - 1 fields (or registers for a whole-register access). A native-class vector
access is allowed under the same rules as a scalar one and uses physical
addresses. With ``P = 1`` a load holds alias entries ``ext[19:16]`` and the
next one (entry 15 pairs with entry 0), and marks the first as a pair. A store
checks the entries set in ``ext[31:16]`` and, for each of them that is marked
as a pair, the next one as well. So a translation names only the first entry of
a protected vector part in its checking stores, and a store that names a scalar
protected load's entry is not widened. The same holds for the entry mask of a
scalar checking store. A protected load that is not unit-stride, or whose mode
is whole-register, mask or fault-only-first, is an unknown opcode.

Vector part fields
^^^^^^^^^^^^^^^^^^

The extension word of a vector micro-op holds its part fields in bits 15:0.
Bits 31:16 are zero except for the alias attribute of a vector access with ``P
= 1``.

=========  =======  ===========================================================
Field      Bits     Meaning
=========  =======  ===========================================================
``PART``   2:0      element range of the part, see below
``SRC``    5:3      source register of a pairwise part, or field of a segment
                    part; zero otherwise
``SEW``    7:6      SEW: 8, 16, 32 or 64 bits (``vsew`` 0 to 3)
``LMUL``   10:8     ``vlmul`` as in ``vtype``; 4 is reserved
``EEW``    12:11    accesses: the data EEW of a unit-stride or strided access,
                    the index EEW of an indexed one (``width`` of the V
                    instruction); zero for arithmetic
``TA``     13       ``vta``
``MA``     14       ``vma``
``RSV``    15       zero
=========  =======  ===========================================================

A part covers a contiguous range of elements. With ``W`` the widest element
width among the instruction's vector group operands (a mask and the
single-element operands of a reduction do not count), a part holds ``N = 128 /
W`` elements and part ``p`` covers elements ``p × N`` to ``(p + 1) × N - 1``.
Each group operand finds those elements in one register, register ``floor(p × N
× EEW / 128)`` of its group, where they fill the whole register (EEW = ``W``)
or a half, quarter or eighth of it. A fractional group holds one part. The
instruction has as many parts as its widest group has registers, at least one.
Widening and narrowing instructions therefore have twice as many parts as LMUL,
and an indexed access whose index EEW is four times its SEW has four times as
many. A segment access has one part for each range and field (``SRC`` the
field), and a pairwise operation one part for each destination range and source
register (``SRC`` the source register).

A segment store has smaller ranges, so that the stores of one range fit in half
the store buffer: ``N`` is the largest power of two that is at most ``16 / NF``
and at most ``128 / W``, ``W`` being, as above, the wider of the data EEW and
the index EEW. So ``vsuxseg2ei8.v`` at ``e64,m4`` has ranges of two segments,
whose fields each lie in one data register. ``vsseg8e8.v`` therefore has eight
ranges of two segments, and ``vsseg2e8.v`` at ``m4`` has two ranges of eight in
each of its four registers. Because NF × EMUL is at most 8, no field has more
than eight ranges (design review, row V13).

For example, ``vwadd.vv v8, v2, v4`` at ``e16,m1`` has two parts. Part 0 adds
elements 0 to 3 of ``v2`` and ``v4`` (the low half) into ``v8``, and part 1
adds elements 4 to 7 into ``v9``. ``vluxei64.v v1, (a0), v8`` at ``e8,m1`` has
eight parts of two elements, part ``p`` reading index register ``v(8 + p)`` and
writing bytes ``2p`` and ``2p + 1`` of ``v1``. Because they all write ``v1``,
no two of them may share a bundle, which the register rule of "Illegal bundles"
enforces. A ``PART`` or ``SRC`` past the instruction's own count is an unknown
opcode. A whole-register access does not depend on ``vtype``, and its part
fields hold ``SEW`` equal to its EEW and ``LMUL`` 1.

A part writes its destination register whole. Elements of that register that
the part does not compute (other parts' elements, prestart, tail and masked-off
elements) are taken from the old destination, which the part reads as an
operand, so ``TA`` and ``MA`` change nothing in this design. A part whose
elements all lie at or past ``vl`` writes the old value back, except the last
part of a reduction (see "Vector arithmetic"). A mask result is written the
same way, one part's bits at a time.

A slide down or gather writes zero to a body element whose source index is
VLMAX or more, and the first part of each destination register writes these
zeros. Every destination register of a slide down therefore has at least one
part: where a ``.vi`` immediate reaches no source register for register ``d``,
the part is ``(d, d)``. A ``vrgather.vi`` whose immediate lies past the
group has ``SRC`` naming the last register of ``vs2`` in every part. The source
of such a part is never read for those elements. In ``vslide1down`` and ``vfslide1down`` element ``vl - 1`` takes the
scalar in the last part of its register, ``(d, d + 1)`` when it exists and
otherwise ``(d, d)``, and no part takes it from ``vs2``.

Set length and vtype guard
^^^^^^^^^^^^^^^^^^^^^^^^^^

Both are ALU micro-ops in ``ALU0`` or ``ALU1`` with ``unit = UNIT_ALU``.

===========  ======  =====  =====  =====  ===================================
Operation    OPC     rs1    rs2    rd     Extension word
===========  ======  =====  =====  =====  ===================================
SETVL        0x19    INT    NONE   INT    ``vtype`` bits 7:0 in 7:0, AVL
                                          source in 9:8, the rest zero
VGUARD       0x1A    NONE   NONE   NONE   ``vtype`` bits 7:0 in 7:0, the
                                          rest zero
===========  ======  =====  =====  =====  ===================================

SETVL sets ``vtype`` to its immediate and ``vl`` from the AVL source: 0 the
register ``RS1``, 1 the unsigned value of ``RS1`` itself (as ``vsetivli``), 2
VLMAX, 3 the current ``vl``. The new ``vl`` is written to ``RD`` (register 0
for none) and is its ALU result, and ``vl`` and ``vtype`` are written at W.
``rs1_type`` is ``RT_INT`` for source 0 and ``RT_NONE`` otherwise. Source 3
needs the new SEW/LMUL ratio to equal the one in force. SETVL checks this at W
and rolls the region back when it differs, since the guest instruction would
set ``vill``. An immediate ``vtype`` that is not supported (see the interface
specification, section "Vector extension") is an unknown opcode, so native code
never sets ``vill``. ``I`` must be zero, ``X`` one.

VGUARD compares its immediate with ``vtype`` at W, where every older bundle has
written it. When ``vill`` is set, or ``vsew`` or ``vlmul`` differ, the region
rolls back with ``EVT_VTYPE_GUARD``. ``vta`` and ``vma`` are not compared. A
region whose vector micro-ops depend on the ``vtype`` at its entry starts with
a guard, in its first bundle or before any of them. For example, a translation
of a loop body that the guest enters after ``vsetvli t0, a0, e32, m2`` starts
with ``VGUARD e32,m2``. When it is entered after ``vsetvli ... e8, m8`` the
guard rolls it back, and the guest decoder runs the body with the right parts.
The rollback marks the entry point, so the lookup is not repeated there until
an instruction has retired in guest mode (design review, row 11).

In firmware context nothing rolls back. A VGUARD or a SETVL with AVL source 3
that does not match goes to the firmware exception vector with ``fwexccause``
38 (``EVT_VTYPE_GUARD``), and a fault-only-first load that shortens ``vl``
writes it, after which the pipeline is flushed and fetch continues at the next
bundle, as in guest mode.

Iterative vector operations
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Divide, remainder, square root and FP reductions run in ``FP0``, element by
element, and their bundle waits in W for the result, as for a scalar divide. A
part's result comes ``S + n × C`` cycles after its bundle leaves E4, where
``n`` is the number of the part's elements below ``vl``, active or masked off,
and a part with ``n = 0`` gives its result at E7 like any other. The integer
divider instead steps through every element of the part, and its ``C``
depends on whether the element is active. It has no early finish for special
operands. The FP divider steps through the active elements only, and it
finishes an element with a NaN, infinity or zero operand, or a negative square
root operand, in 3 cycles.

=================================================  =====  ===================
Operation                                          S      C (per element)
=================================================  =====  ===================
integer divide and remainder                       1      SEW + 3 active,
                                                          1 inactive
FP divide, single / double                         1      19 / 34 active,
                                                          0 inactive
FP square root, single / double                    1      20 / 34 active,
                                                          0 inactive
FP reduction, ordered or unordered, widening too   2      2
=================================================  =====  ===================

An FP reduction adds in element order, one element every two cycles, so its
result equals the reference bit for bit. An integer reduction runs in the pipe
and gives its part's result at E7. For example, ``vfredosum.vs v1, v8, v1`` at
``e32,m1`` with ``vl = 4`` gives its result 10 cycles after leaving E4, and a
consumer in the next bundle reads it from W. A ``vdiv.vv`` part at ``e32``
with four active elements gives its result 4 × 35 + 1 = 141 cycles after
leaving E4, and a ``vfdiv.vv`` part 4 × 19 + 1 = 77.

Firmware operations
^^^^^^^^^^^^^^^^^^^

Firmware operations are placed in ``ALU0`` with ``unit = UNIT_SYS`` and are
legal only in firmware context (``csr_cfg.firmware``). A bundle holding one has
no other micro-op, is serializing (``bundle.serialize = 1``) and is performed
at W by ``lod_commit``. ``X`` must be zero.

==========  ===================  =====  ======  =============================
``OPC``     ``sys_op_e``         rs1    rd      Operands
==========  ===================  =====  ======  =============================
0x38        SYS_CSRRW            INT    INT     CSR address in ``imm[11:0]``
0x39        SYS_CSRRS            INT    INT     as above
0x3A        SYS_CSRRC            INT    INT     as above
0x3B        SYS_UINT_RETURN      NONE   NONE    none
0x3C        SYS_TLC_INVAL        INT    NONE    guest address; r0: all
0x3D        SYS_TLB_FLUSH        INT    NONE    page address; r0: all
0x3E        SYS_ICACHE_INVAL     INT    NONE    line address; r0: all
0x3F        SYS_DCACHE_CLEAN     INT    NONE    line address; r0: all
==========  ===================  =====  ======  =============================

The CSR address is bits 31:20 of the micro-op, zero-extended into ``imm``,
and the other operations take ``imm = 0``. ``I`` is used by the CSR
operations only. With ``I = 1`` a CSR operation takes ``RS1`` as a 6-bit zero-extended
immediate, decoded as ``use_imm = 1``, ``rs1`` equal to the field and
``rs1_type = RT_NONE``, as the guest immediate forms are. The TLC, TLB, I-cache
and D-cache operations read ``rs1``, and register 0 as ``RS1`` selects the
whole structure. The D-cache clean completes only when the write response of
its writeback has returned, so the firmware can invalidate a TLC entry right
after cleaning the hash bucket line it changed.

Guest system instructions (ECALL, EBREAK, MRET, SRET, WFI, fences, SFENCE.VMA,
LR, SC and the AMOs) have no native encoding. The firmware ends a region with
an exit before them.

Same-bundle rules
-----------------

All micro-ops of a bundle issue together, and each reads its operands at its
own stage of the skewed pipeline. So a micro-op sees the result of another
micro-op of the same bundle only where that result is complete first.

======================  ======================================================
Result of               Seen in the same bundle by
======================  ======================================================
load                    ALU, MD and FP operands, store data
vector load             store data (a vector store's data)
ALU operation           store data, SETVL's ``RD`` included
anything else           nothing: the value from before the bundle is read
======================  ======================================================

For example, ``LS0: ld r40, 0(r10)`` with ``ALU0: add r41, r40, r11`` adds the
loaded value, but ``ALU0: addi r10, r10, 8`` with ``LS0: ld r40, 0(r10)`` loads
from the old ``r10``. Address operands never see a result of their own bundle.

Vector micro-ops read ``vl`` as it was before their bundle, so a SETVL changes
``vl`` for the bundles after it and not for its own. Vector arithmetic reads
its vector operands in E4, vector loads and stores read ``vl``, their base,
stride and index in E1, and vector store data is read in E5. The bypass
distances are in the microarchitecture description.

In memory order ``LS0`` is older than ``LS1``. A load in ``LS1`` that overlaps a
store in ``LS0`` makes the bundle illegal. The load/store unit finds this at run
time, because the addresses are not known before. A load in ``LS0`` and a store
in ``LS1`` to the same bytes are legal, and the load reads the old data.

A bundle at a lookup entry point or at the target of any native control
transfer must end inside its first 32-byte fetch block. Other bundles may
straddle two blocks. The hardware does not check this rule: a bundle that
breaks it still executes correctly but costs a fetch cycle, and the lookup-hit
and loop budgets of the core assume it.

A translation covers guest code of one guest page only. The lookup checks the
physical page of the entry point alone, so guest code from another page must
be reached through an exit (which goes through the lookup again), never by
falling through or by a direct native branch into code translated from the
next page. A guest instruction that straddles two pages is left to guest
mode. Otherwise a remap of the second page, which no guest store touches and
the translated-page bitmap therefore never reports, would keep running the
translation of the old page.

Commit attribute
----------------

A bundle with ``C = 1`` is a commit point. When it reaches W, the checkpoint
takes the guest registers (integer and FP registers 1 to 31, ``fcsr``) with that
bundle's own writes included, the guest PC from integer register ``GPC``, and
the address of the next bundle, and ``minstret`` advances by ``GCOUNT``. Stores
and alias entries of the region become permanent. Registers 32 to 63 are not
checkpointed, so a translation keeps no value live in them across a commit
point. In firmware context every bundle is a commit point and ``C`` is not
needed.

Outside firmware context a bundle without ``C`` never ends in a pipeline flush
at W except by a rollback. Every flush restarts the region numbering at zero,
and the gated stores of an open region would otherwise stay in the store
buffer under their old number. No native operation breaks this today, since
the operations that flush on their own are guest instructions or firmware
operations, and micro-interrupts are taken only at commit points. A new
operation that flushes must be given the commit attribute.

The decoders copy the attribute into ``bundle.commit``:
``commit.valid = C``, ``commit.guest_pc_reg = GPC`` and
``commit.guest_count = GCOUNT``. ``bundle.guest_count`` is zero for native
bundles.

Illegal bundles
---------------

An illegal bundle executes nothing and causes a rollback to the last commit
point (in firmware context, the firmware exception vector). The native decoder
delivers it with ``fault.cause = EVT_ILLEGAL_BUNDLE``, ``fault.tval`` equal to
the bundle address, no valid slot and ``commit.valid = 0``, and stops decoding
until the pipeline is flushed.

=============================================  ===============================
Condition                                      Found by
=============================================  ===============================
``LEN`` is 0 or over 8 (over 32 bytes)         native decoder
``RSV`` not zero                               native decoder
micro-ops and extension words do not fill      native decoder
exactly ``LEN`` words (too few, or past the
header's length)
unknown opcode, or an immediate form the       native decoder
tables do not allow, or ``P = 1`` without
``X``
one register written by two micro-ops          native decoder
(integer register 0 excepted; vector
registers by the part's own register, and
``vl`` by two SETVL micro-ops)
more than one control transfer                 native decoder
firmware operation in ``ALU1``, with another   native decoder
micro-op, or outside firmware context
EXIT without the commit attribute              native decoder
``fp.rm`` of 5 or 6, or 7 while ``frm`` is     native decoder
5 to 7, on an operation that rounds
bundle address not 4-byte aligned              native decoder
divide or square root in both ``FP0`` and      native decoder
``FP1`` (they share one unit; vector
operations do not count)
vector micro-op, SETVL or VGUARD while         native decoder
``mstatus.VS`` is Off
vector FP micro-op while ``mstatus.FS`` is     native decoder
Off or ``frm`` holds 5 to 7
vector micro-op whose V instruction the        native decoder
interface specification makes illegal for its
encoding, element widths, EMUL, register
alignment or overlaps (``vill`` and
``vstart`` do not apply)
``FP0``-only vector operation in ``FP1``       native decoder
load in ``LS1`` overlapping a store in         load/store unit, at run time
``LS0``
device loads in both ``LS0`` and ``LS1``       load/store unit, at run time
(firmware context, where a native-class
device access is allowed)
=============================================  ===============================

A slot cannot be named twice, because the mask names each slot once and a
micro-op count that differs from the mask fails the length rule. Guest system
instructions have no encoding, so they are unknown opcodes.

A fetch fault on any byte of a bundle is delivered in the same way with the
fetch fault's cause, and ``tval`` is the address of the first faulting byte the
bundle needs. The header decides which bytes a bundle needs, so the checks run
in this order: a fault of the block that holds the header, then a header whose
address is not 4-byte aligned or whose ``LEN`` is 0 or over 8 (an illegal
bundle), then a fault of the next block when the bundle reaches into it. For
example, a header at an address ending in 2 in a block without a fault is an
illegal bundle even if the next block faults.

Decoded bundle
--------------

==================  ==========================================================
``bundle_t`` field  Native value
==================  ==========================================================
``native``          1
``pc``              bundle address
``pc_second``       bundle address
``pc_next``         bundle address + 4 × ``LEN``
``guest_count``     0
``serialize``       1 for a firmware operation
``has_ctrl``        1 for a bundle with a branch, JAL, JALR or EXIT
``pred``            prediction of the fetch block whose predicted-taken
                    control transfer ends at this bundle (``taken = 1``);
                    otherwise that block's ``meta`` with ``taken = 0``;
                    ``kind`` from the table above, ``CT_NONE`` without a
                    control transfer
``commit``          from the header
``fault``           fetch fault or illegal bundle
``fault_seq``       0
``inst_first``      header word
``inst_second``     first micro-op word, or zero
``vec``             ``vtype_after`` is the guest decoder's ``vtype``, loaded
                    from an EXIT's field when it has one; the other fields
                    are zero
==================  ==========================================================

Translation lookup tables
-------------------------

The fetch unit looks up the translation of a guest redirect target in its
translation lookup cache (TLC). On a miss it reads one 64-byte bucket of the
hash table in memory and installs the entry that matches, or a negative entry
if none does. The firmware places the table and the translated-page bitmap
inside the translation cache range, writes them with native-class stores, and
cleans each changed line from the D-cache before it invalidates the TLC entry.

The TLC is looked up only while ``dbtctrl`` enables both native execution
and translation lookup, and only for a guest-mode redirect target: a taken
branch or jump, predicted or resolved, an EXIT, a trap entry, an ``MRET`` or
``SRET``, and a micro-interrupt return to guest mode. The refetch after a
mispredicted branch that was not taken, and after a serializing instruction,
is a redirect as well and is looked up too. A rollback target is never looked
up, and after a rollback the checkpoint guest PC is not looked up again until
an instruction at that PC has retired in guest mode. Guest code reached by
falling through is not looked up, so a translation is entered only through a
redirect.

An entry installed by a refill stays until it is replaced or invalidated, and
a negative entry hides the whole bucket for its address in the same way. When
the firmware adds, changes or removes a bucket entry, it cleans the bucket's
line from the D-cache and then invalidates the TLC entry of that guest address
(``SYS_TLC_INVAL``), which also removes a negative entry. The invalidate may
drop other entries as well. A refill that was queued or in flight across the
invalidate is dropped, so the next lookup reads the new bucket. A bus error on a bucket
read installs nothing and sets ``dbtstatus.LOOKUPERR``. A remap of the guest
page needs no invalidate, because the physical page check turns the stale
entry into a miss (which starts no refill).

Hash
^^^^

With ``H = min(hash_size_log2, 16)`` and ``VA`` the guest virtual address of
the entry point:

.. code-block:: text

   fold   = VA[16:1] ^ VA[32:17] ^ {9'b0, VA[39:33]}
   bucket = hash_base + (fold & (2**H - 1)) * 64

``VA`` is taken as 40 bits, bits 5:0 of ``hash_base`` are ignored and the sum
wraps at 40 bits. For example, with ``H = 10`` and ``hash_base =
0x8010_0000``, the entry point ``0x8000_1A3E`` folds to ``0x4D1F`` and its
bucket is at ``0x8010_47C0``. The bucket is read as one burst of four
16-byte beats at that address.

Bucket
^^^^^^

A bucket holds four entries of 16 bytes at offsets 0, 16, 32 and 48. An entry
is two 64-bit words.

======  =======  =============================================================
Word    Bits     Field
======  =======  =============================================================
0       0        ``V``: entry valid
0       2:1      ``PRIV``: guest privilege (``priv_e``: 0 U, 1 S, 3 M)
0       41:3     guest virtual address bits 39:1
0       63:42    reserved, zero
1       35:0     native address bits 39:4
1       63:36    guest physical page number of the entry point (PA[39:12])
======  =======  =============================================================

An entry matches when ``V`` is set, its address bits equal bits 39:1 of the
target and ``PRIV`` equals the current privilege. A hit is used only when the
ITLB translation of the target has the same physical page, so a remapped page
never runs a stale translation. Native entry points are 16-byte aligned,
because the entry keeps bits 39:4 of their address. Entries that match the same
target are not allowed, and the first match in offset order is taken if they
occur.

Translated-page bitmap
^^^^^^^^^^^^^^^^^^^^^^

The bitmap has one bit for each 4 KB guest physical page. The bit for page
number ``ppn`` (``PA[39:12]``) is bit ``ppn & 7`` of the byte at
``bitmap_base + (ppn >> 3)``, and it is set while any translation from that
page is installed. The bit is read when a DTLB entry is filled, so the firmware
sets it, cleans the line and flushes the L1 TLBs before it installs the first
lookup entry for a page.

The walker reads the bitmap through the D-cache as the little-endian
doubleword that holds the byte, so it takes bit ``8 * (B & 7) + (ppn & 7)`` of
the doubleword at ``B & ~7``, where ``B = bitmap_base + (ppn >> 3)``. For
example, with ``bitmap_base = 0x8810_0000`` the page at ``0x8000_5000``
(``ppn = 0x80005``) has its bit in byte ``0x8811_0000``, bit 5, which is bit 5
of the doubleword at ``0x8811_0000``. ``bitmap_base`` needs no alignment.

==============================================  ==============================
Condition                                       DTLB fill
==============================================  ==============================
``dbtctrl`` bit 1 (native execution) clear, or  no bitmap read, ``translated``
``dbtbitmap = 0``                               is 0
the walk fills only the ITLB                    no bitmap read
the walk fills a DTLB                           one bitmap read after the
                                                leaf is known, ``translated``
                                                is the bit read
error response on the bitmap read               access fault of the load or
                                                store that caused the walk
==============================================  ==============================

The L2 TLB does not keep the bit, so every DTLB fill reads it again, whether
the leaf came from the L2 TLB or from the page tables. With data translation
off there is no page table, so a DTLB request can be marked bare
(``lsu_mmu_dtlb_bare``, with ``vpn = PA[38:12]``). The walker then fills an
identity entry with ``bare = 1``, ``global_page = 1`` and every permission
set, which carries the bitmap bit and nothing else. Bare and translated
requests for the same number are separate walks. A DTLB request that
joins a walk after the walk has its leaf delays the fill until the bitmap has
been read. The bitmap read is not checked against the translation cache range.
A bitmap read that is in flight when the generation count advances (TLC
invalidate, L1 TLB flush, SFENCE.VMA or micro-interrupt entry) is dropped, and
its walk starts again from the L2 TLB lookup and reads the bitmap again, so a
bit the firmware set before the flush always reaches the DTLB entry.

Guest instructions
------------------

The guest decoder produces the same micro-ops for RV64GC instructions, so the
execution units see one format. Compressed instructions decode as their 32-bit
expansion. The fields not given by the tables above are set as follows.

======================  ======================================================
Instruction             Micro-op
======================  ======================================================
OP, OP-32               ALU or MD class, register form, ``word`` for OP-32
OP-IMM, OP-IMM-32       ALU class, ``use_imm = 1``, ``imm`` is the I
                        immediate, or the shift amount for shifts
LUI, AUIPC              ALU_LUI, ALU_AUIPC, ``imm`` is the U immediate
                        (already shifted)
branches, JAL, JALR     as the native micro-ops, ``imm`` is the B, J or I
                        immediate; targets are relative to the instruction
loads, stores           LSU class, guest class, ``imm`` is the I or S
                        immediate; FLW, FLD, FSW and FSD use the FP file
LR, SC, AMOs            ``mem_op_e`` of the instruction, size W or D, ``aq``
                        and ``rl`` from bits 26 and 25, ``imm = 0``,
                        ``use_imm = 1``; LR reads no ``rs2``
OP-FP, FMA              FP class; ``fp.fmt`` from bits 26:25, ``fp.rm`` from
                        bits 14:12 for every OP-FP and FMA instruction;
                        CVT_FF takes ``src_fmt`` from bit 20; CVT_IF and CVT_FI
                        take ``int_long`` from bit 21 and ``int_unsigned`` from
                        bit 20
CSRRW, CSRRS, CSRRC     UNIT_SYS, ``imm`` is the zero-extended CSR address;
                        the immediate forms set ``use_imm = 1`` and give the
                        immediate in ``rs1`` with ``rs1_type = RT_NONE``
ECALL, EBREAK, MRET,    UNIT_SYS with the ``sys_op_e`` of the instruction and
SRET, WFI, FENCE,       no register operand; SFENCE.VMA reads ``rs1`` and
FENCE.I, SFENCE.VMA     ``rs2``; FENCE keeps bits 31:20 in ``imm``
OP-V arithmetic         one vector micro-op per part, with the fields the
                        native word would hold, SEW, LMUL, ``TA`` and ``MA``
                        from the decoder's ``vtype`` and scalar registers in
                        0 to 31
LOAD-FP, STORE-FP       as vector loads and stores, ``EEW`` from ``width``
with a vector width
``vsetvli``,            SETVL, AVL source 0, 1, 2 or 3 by the table of the
``vsetivli``            interface specification; an unsupported immediate,
                        or source 3 with another SEW/LMUL ratio than the
                        decoder's ``vtype``, gives a SETVL whose ``vtype`` has
                        ``vill``, which writes ``vl = 0``
``vsetvl``              ``ALU_SETVL_REG``: as SETVL with ``vtype`` taken from
                        ``rs2`` (``rs2_type = RT_INT``); it has no native
                        encoding
======================  ======================================================

The decoded vector fields are ``uop.vec`` (``vec_attr_t``), filled as
follows for both decoders.

======================  ======================================================
``vec_attr_t`` field    Value
======================  ======================================================
``funct6``, ``funct3``  arithmetic: ``F`` and ``OPC[2:0]``; accesses: zero
``vm``                  ``OPC[5]`` for arithmetic, ``F[0]`` for accesses
``mode``                ``mop`` of an access
``unit_kind``           from ``lumop`` or ``sumop``: normal, whole register,
                        mask, fault-only-first
``nf``                  ``nf`` of an access
``part``, ``source``    ``PART`` and ``SRC``
``sew``, ``lmul``,      from the part fields
``eew``, ``ta``,
``ma``
``vtype``, ``avl``      SETVL and VGUARD: the immediate ``vtype`` and AVL
                        source
``vstart``              guest: the decoder's ``vstart`` for every part of the
                        instruction; native: zero
======================  ======================================================

The guest decoder cracks an instruction into the words that the firmware would
write, and both decoders then turn the base registers of the word into the
registers of the part, from ``PART``, ``SRC`` and the EMUL of each operand. So
``rd``, ``rs1``, ``rs2`` and ``rs3`` of the decoded micro-op name the registers
that the part writes and reads, and the units add no offsets.

================================  ============================================
Operand                           Decoded register
================================  ============================================
``vd`` written                    ``rd`` (``RT_VEC``); a part that writes the
                                  reduction carry instead has ``RT_NONE``
old ``vd``, FMA addend, store     ``rs3`` (``RT_VEC``)
data
``vs1``, index of a gather        ``rs1`` (``RT_VEC``)
``vs2``, index of an access       ``rs2`` (``RT_VEC``)
scalar source                     ``rs1`` (``RT_INT`` or ``RT_FP``)
base, stride                      ``rs1``, ``rs2`` (``RT_INT``)
scalar destination                ``rd`` (``RT_INT`` or ``RT_FP``)
================================  ============================================

The mask ``v0`` is read when ``vm`` is 0, without a register field. A part
that the cracking table of the microarchitecture description shows without an
operand has that field's type ``RT_NONE``, for example ``vs1`` after the first
part of a reduction.
