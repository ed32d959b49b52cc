#!/usr/bin/env python3
"""Translate straight-line blocks of a guest ELF into native routines.

Writes the translation cache image for the memory model ($readmemh words of
16 bytes from 0x8000_0000): routines, hash buckets and the translated-page
bitmap, laid out as the native code contract describes. A map file lists every
routine and bundle for the testbench and for people reading a failure.
"""
import argparse
import pathlib
import re
import subprocess
import sys

MEMORY_BASE = 0x8000_0000
WORD_BYTES = 16

# Translation cache layout; the programs use the same values (native.h)
TC_BASE = 0x8030_0000
TC_MASK = 0xFF_FFF0_0000
HASH_BASE = 0x8030_0000
HASH_SIZE_LOG2 = 10
BITMAP_BASE = 0x8031_0000
ROUTINE_BASE = 0x8034_0000
FETCH_BYTES = 32

PRIV = {"U": 0, "S": 1, "M": 3}

# Scratch registers of the translation; guest registers are 1 to 31
R_TAKEN = 62
R_FALL = 63
R_COMMIT_PC = (60, 61)

# Slots
LS0, LS1, ALU0, ALU1, MD, FP0, FP1 = range(7)
SLOT_GROUPS = {"ls": (LS0, LS1), "alu": (ALU0, ALU1), "md": (MD,), "fp": (FP0, FP1)}

# ALU OPC values
ALU = {"add": 0x00, "sub": 0x01, "sll": 0x02, "slt": 0x03, "sltu": 0x04, "xor": 0x05, "srl": 0x06,
       "sra": 0x07, "or": 0x08, "and": 0x09, "lui": 0x0A, "auipc": 0x0B, "pass": 0x0C,
       "beq": 0x10, "bne": 0x11, "blt": 0x12, "bge": 0x13, "bltu": 0x14, "bgeu": 0x15,
       "jal": 0x16, "jalr": 0x17, "exit": 0x18,
       "addw": 0x20, "subw": 0x21, "sllw": 0x22, "srlw": 0x26, "sraw": 0x27}

# FP operation numbers (fp_op_e)
FP = {"add": 0, "sub": 1, "mul": 2, "madd": 3, "msub": 4, "nmsub": 5, "nmadd": 6, "div": 7, "sqrt": 8,
      "sgnj": 9, "sgnjn": 10, "sgnjx": 11, "min": 12, "max": 13, "cvt_ff": 14, "cvt_if": 15,
      "cvt_fi": 16, "mv_xf": 17, "mv_fx": 18, "eq": 19, "lt": 20, "le": 21, "class": 22}


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def fits12(value):
    return -2048 <= value <= 2047


class Op:
    """One micro-op: its slot group, word fields, registers read and written."""

    def __init__(self, group, opc, rd=0, rs1=0, rs2=0, f=0, m=0, ext=None, reads=(), writes=(),
                 mem=None, divsqrt=False, ctrl=None, text=""):
        self.group = group
        self.opc = opc
        self.rd, self.rs1, self.rs2, self.f, self.m = rd, rs1, rs2, f, m
        self.ext = ext
        self.reads = {r for r in reads if r != ("x", 0)}
        self.writes = {r for r in writes if r != ("x", 0)}
        self.mem = mem              # "load" or "store"
        self.divsqrt = divsqrt
        self.ctrl = ctrl            # (kind, label) for branches and jumps inside the routine
        self.auipc_target = None    # guest address an AUIPC must produce
        self.text = text
        self.addr_reads = {("x", rs1)} - {("x", 0)} if mem else set()
        self.hoisted = False

    def set_alias(self, index=None, mask=None, offset=0):
        """Protected load (alias entry index) or checking store (check mask), offset in the extension."""
        self.m = 1
        if self.mem == "store":
            self.rd = 0
        else:
            self.rs2 = 0
        self.f = 0
        self.ext = ((offset & 0xFFFF) << 16) | (mask if self.mem == "store" else index)

    def words(self):
        word = (self.f << 26) | (self.rs2 << 20) | (self.rs1 << 14) | (self.rd << 8) | (self.opc << 2) \
            | (self.m << 1) | (1 if self.ext is not None else 0)
        return [word] + ([self.ext & 0xFFFF_FFFF] if self.ext is not None else [])


def alu_reg(name, rd, rs1, rs2, text=""):
    return Op("alu", ALU[name], rd=rd, rs1=rs1, rs2=rs2, reads=[("x", rs1), ("x", rs2)],
              writes=[("x", rd)], text=text)


def alu_imm(name, rd, rs1, imm, text=""):
    if fits12(imm):
        op = Op("alu", ALU[name], rd=rd, rs1=rs1, rs2=imm & 0x3F, f=(imm >> 6) & 0x3F, m=1,
                reads=[("x", rs1)], writes=[("x", rd)], text=text)
    else:
        op = Op("alu", ALU[name], rd=rd, rs1=rs1, ext=imm, reads=[("x", rs1)], writes=[("x", rd)], text=text)
    if name in ("lui", "auipc"):
        op.rs1 = 0
        op.reads = set()
    return op


def auipc_to(rd, guest_address, text=""):
    """rd = guest_address, as an AUIPC relative to the bundle it lands in."""
    op = Op("alu", ALU["auipc"], rd=rd, ext=0, writes=[("x", rd)], text=text)
    op.auipc_target = guest_address
    return op


def mem_op(store, size, unsigned, fp, rd_or_data, rs1, offset, text=""):
    opc = (store << 5) | (fp << 3) | (unsigned << 2) | size
    kind = "f" if fp else "x"
    if store:
        if fits12(offset):
            return Op("ls", opc, rd=offset & 0x3F, rs1=rs1, rs2=rd_or_data, f=(offset >> 6) & 0x3F,
                      reads=[("x", rs1), (kind, rd_or_data)], mem="store", text=text)
        return Op("ls", opc, rs1=rs1, rs2=rd_or_data, ext=offset, reads=[("x", rs1), (kind, rd_or_data)],
                  mem="store", text=text)
    if fits12(offset):
        return Op("ls", opc, rd=rd_or_data, rs1=rs1, rs2=offset & 0x3F, f=(offset >> 6) & 0x3F,
                  reads=[("x", rs1)], writes=[(kind, rd_or_data)], mem="load", text=text)
    return Op("ls", opc, rd=rd_or_data, rs1=rs1, ext=offset, reads=[("x", rs1)], writes=[(kind, rd_or_data)],
              mem="load", text=text)


class Guest:
    """One decoded guest instruction and its translation."""

    def __init__(self, pc, word):
        self.pc = pc
        self.word = word
        self.ops = []           # body micro-ops
        self.end = None         # None, or ("branch", name, rs1, rs2, target), ("jump", target),
        #                         ("jalr", rs1, imm), ("stop",)
        self.decode()

    def decode(self):
        w = self.word
        if w & 3 != 3:
            self.end = ("stop",)
            return
        opcode = w & 0x7F
        rd = (w >> 7) & 0x1F
        f3 = (w >> 12) & 7
        rs1 = (w >> 15) & 0x1F
        rs2 = (w >> 20) & 0x1F
        f7 = w >> 25
        imm_i = sext(w >> 20, 12)
        imm_s = sext(((w >> 25) << 5) | ((w >> 7) & 0x1F), 12)
        imm_b = sext((((w >> 31) & 1) << 12) | (((w >> 7) & 1) << 11) | (((w >> 25) & 0x3F) << 5)
                     | (((w >> 8) & 0xF) << 1), 13)
        imm_u = sext(w & 0xFFFF_F000, 32)
        imm_j = sext((((w >> 31) & 1) << 20) | (((w >> 12) & 0xFF) << 12) | (((w >> 20) & 1) << 11)
                     | (((w >> 21) & 0x3FF) << 1), 21)
        text = f"{self.pc:#x}:{w:08x}"
        ops = self.ops

        if opcode == 0x37:
            ops.append(alu_imm("lui", rd, 0, imm_u, text))
        elif opcode == 0x17:
            ops.append(auipc_to(rd, (self.pc + imm_u) & (2**64 - 1), text))
        elif opcode == 0x13:
            names = {0: "add", 2: "slt", 3: "sltu", 4: "xor", 6: "or", 7: "and"}
            if f3 in names:
                ops.append(alu_imm(names[f3], rd, rs1, imm_i, text))
            elif f3 == 1 and (w >> 26) == 0:
                ops.append(alu_imm("sll", rd, rs1, (w >> 20) & 0x3F, text))
            elif f3 == 5 and (w >> 26) in (0, 0x10):
                ops.append(alu_imm("sra" if (w >> 30) & 1 else "srl", rd, rs1, (w >> 20) & 0x3F, text))
            else:
                self.end = ("stop",)
        elif opcode == 0x1B:
            if f3 == 0:
                ops.append(alu_imm("addw", rd, rs1, imm_i, text))
            elif f3 == 1 and f7 == 0:
                ops.append(alu_imm("sllw", rd, rs1, rs2, text))
            elif f3 == 5 and f7 in (0, 0x20):
                ops.append(alu_imm("sraw" if f7 else "srlw", rd, rs1, rs2, text))
            else:
                self.end = ("stop",)
        elif opcode in (0x33, 0x3B):
            word_form = opcode == 0x3B
            if f7 == 1:
                kinds = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
                if word_form and f3 in (1, 2, 3):
                    self.end = ("stop",)
                    return
                opc = (0x20 if word_form else 0) | f3
                ops.append(Op("md", opc, rd=rd, rs1=rs1, rs2=rs2, reads=[("x", rs1), ("x", rs2)],
                              writes=[("x", rd)], text=f"{text} {kinds[f3]}"))
            else:
                table = {(0, 0): "add", (0, 0x20): "sub", (1, 0): "sll", (2, 0): "slt", (3, 0): "sltu",
                         (4, 0): "xor", (5, 0): "srl", (5, 0x20): "sra", (6, 0): "or", (7, 0): "and"}
                name = table.get((f3, f7))
                if name and word_form:
                    name = {"add": "addw", "sub": "subw", "sll": "sllw", "srl": "srlw", "sra": "sraw"}.get(name)
                if not name:
                    self.end = ("stop",)
                    return
                ops.append(alu_reg(name, rd, rs1, rs2, text))
        elif opcode == 0x03:
            if f3 == 7:
                self.end = ("stop",)
                return
            ops.append(mem_op(0, f3 & 3, f3 >> 2, 0, rd, rs1, imm_i, text))
        elif opcode == 0x23:
            if f3 > 3:
                self.end = ("stop",)
                return
            ops.append(mem_op(1, f3, 0, 0, rs2, rs1, imm_s, text))
        elif opcode == 0x07 and f3 in (2, 3):
            ops.append(mem_op(0, f3, 0, 1, rd, rs1, imm_i, text))
        elif opcode == 0x27 and f3 in (2, 3):
            ops.append(mem_op(1, f3, 0, 1, rs2, rs1, imm_s, text))
        elif opcode == 0x53:
            self.decode_fp(w, rd, f3, rs1, rs2, f7, text)
        elif opcode in (0x43, 0x47, 0x4B, 0x4F):
            fmt = (w >> 25) & 3
            if fmt > 1 or f3 in (5, 6):
                self.end = ("stop",)
                return
            opc = (f3 << 3) | (fmt << 2) | ((opcode >> 2) & 3)
            ops.append(Op("fp", opc, rd=rd, rs1=rs1, rs2=rs2, f=w >> 27, m=1,
                          reads=[("f", rs1), ("f", rs2), ("f", w >> 27)], writes=[("f", rd)], text=text))
        elif opcode == 0x63:
            names = {0: "beq", 1: "bne", 4: "blt", 5: "bge", 6: "bltu", 7: "bgeu"}
            if f3 not in names:
                self.end = ("stop",)
                return
            self.end = ("branch", names[f3], rs1, rs2, (self.pc + imm_b) & (2**64 - 1))
        elif opcode == 0x6F:
            if rd:
                ops.append(auipc_to(rd, self.pc + 4, text))
            self.end = ("jump", (self.pc + imm_j) & (2**64 - 1))
        elif opcode == 0x67 and f3 == 0:
            # target first, so a link into rs1 cannot change it
            self.ops.append(alu_imm("add", R_FALL, rs1, imm_i, text))
            if rd:
                ops.append(auipc_to(rd, self.pc + 4, text))
            self.end = ("jalr",)
        else:
            self.end = ("stop",)

    def decode_fp(self, w, rd, f3, rs1, rs2, f7, text):
        fmt = f7 & 3
        funct5 = f7 >> 2
        if fmt > 1:
            self.end = ("stop",)
            return

        def fp_op(kind, reads, writes, rs2_field=None, f_field=None):
            field = f_field if f_field is not None else f3
            self.ops.append(Op("fp", (fmt << 5) | FP[kind], rd=rd, rs1=rs1,
                               rs2=rs2 if rs2_field is None else rs2_field, f=field,
                               reads=reads, writes=writes, divsqrt=kind in ("div", "sqrt"), text=text))

        arith = {0: "add", 1: "sub", 2: "mul", 3: "div"}
        if funct5 in arith:
            if f3 in (5, 6):
                self.end = ("stop",)
                return
            fp_op(arith[funct5], [("f", rs1), ("f", rs2)], [("f", rd)])
        elif funct5 == 0xB and rs2 == 0:
            fp_op("sqrt", [("f", rs1)], [("f", rd)], rs2_field=0)
        elif funct5 == 4 and f3 <= 2:
            fp_op(["sgnj", "sgnjn", "sgnjx"][f3], [("f", rs1), ("f", rs2)], [("f", rd)])
        elif funct5 == 5 and f3 <= 1:
            fp_op(["min", "max"][f3], [("f", rs1), ("f", rs2)], [("f", rd)])
        elif funct5 == 8 and rs2 in (0, 1) and rs2 != fmt:
            # CVT.S.D or CVT.D.S: F[3] is the source format
            fp_op("cvt_ff", [("f", rs1)], [("f", rd)], rs2_field=0, f_field=(rs2 << 3) | f3)
        elif funct5 == 0x18 and rs2 <= 3:
            fp_op("cvt_if", [("f", rs1)], [("x", rd)], rs2_field=0,
                  f_field=((rs2 >> 1) << 5) | ((rs2 & 1) << 4) | (fmt << 3) | f3)
        elif funct5 == 0x1A and rs2 <= 3:
            fp_op("cvt_fi", [("x", rs1)], [("f", rd)], rs2_field=0,
                  f_field=((rs2 >> 1) << 5) | ((rs2 & 1) << 4) | (fmt << 3) | f3)
        elif funct5 == 0x1C and rs2 == 0 and f3 == 0:
            fp_op("mv_xf", [("f", rs1)], [("x", rd)], rs2_field=0, f_field=fmt << 3)
        elif funct5 == 0x1C and rs2 == 0 and f3 == 1:
            fp_op("class", [("f", rs1)], [("x", rd)], rs2_field=0, f_field=fmt << 3)
        elif funct5 == 0x1E and rs2 == 0 and f3 == 0:
            fp_op("mv_fx", [("x", rs1)], [("f", rd)], rs2_field=0, f_field=fmt << 3)
        elif funct5 == 0x14 and f3 <= 2:
            fp_op(["le", "lt", "eq"][f3], [("f", rs1), ("f", rs2)], [("x", rd)], f_field=(fmt << 3) | f3)
        else:
            self.end = ("stop",)


class Bundle:
    def __init__(self):
        self.ops = {}              # slot -> Op
        self.commit = False
        self.gpc = 0
        self.gcount = 0
        self.target = False
        self.label = None
        self.guest_pcs = []        # guest instructions whose micro-ops are here
        self.address = None
        self.illegal = None

    def free_slot(self, op):
        if op.group == "fp" and op.divsqrt and any(o.divsqrt for o in self.ops.values()):
            return None
        for slot in SLOT_GROUPS[op.group]:
            if slot not in self.ops:
                return slot
        return None

    def reads(self):
        return set().union(*(o.reads for o in self.ops.values())) if self.ops else set()

    def writes(self):
        return set().union(*(o.writes for o in self.ops.values())) if self.ops else set()

    def forwarded(self, op, register, trial):
        """The contract's same-bundle results: a load feeds ALU, MD, FP and store data; an ALU store data."""
        for writer in trial.values():
            if register not in writer.writes:
                continue
            data_read = op.mem == "store" and register not in op.addr_reads
            if writer.mem == "load" and (op.group in ("alu", "md", "fp") or data_read):
                return True
            if writer.group == "alu" and data_read:
                return True
        return False

    def accepts(self, ops, mode, forward=False):
        """All micro-ops of one guest instruction fit without a same-bundle dependence."""
        trial = dict(self.ops)
        reads, writes = self.reads(), self.writes()
        if any(o.hoisted for o in self.ops.values()):
            return False
        has_store = any(o.mem == "store" for o in self.ops.values())
        has_ctrl = any(o.group == "alu" and o.opc in (0x10, 0x11, 0x12, 0x13, 0x14, 0x15, 0x16, 0x17, 0x18)
                       for o in self.ops.values())
        if mode == "single" and self.guest_pcs:
            return False
        for op in ops:
            if op.writes & (reads | writes):
                return False
            for register in op.reads & writes:
                if not (forward and self.forwarded(op, register, trial)):
                    return False
            if op.mem == "load" and has_store and not forward:
                return False
            if has_ctrl:
                return False
            free = None
            for slot in SLOT_GROUPS[op.group]:
                if slot not in trial:
                    free = slot
                    break
            if free is None:
                return False
            if op.divsqrt and any(o.divsqrt for o in trial.values()):
                return False
            trial[free] = op
            if 1 + sum(len(o.words()) for o in trial.values()) > 8:
                return False
            reads |= op.reads
            writes |= op.writes
            has_store |= op.mem == "store"
        return True

    def add(self, op):
        slot = self.free_slot(op)
        assert slot is not None
        self.ops[slot] = op
        return slot

    def words_count(self):
        return 1 + sum(len(o.words()) for o in self.ops.values())

    def encode(self):
        assert self.words_count() <= 8 or self.illegal, "bundle over 32 bytes"
        slots = 0
        for slot in self.ops:
            slots |= 1 << slot
        header = self.words_count() | (slots << 4) | (int(self.commit) << 11) | (self.gpc << 12) \
            | (self.gcount << 18)
        if self.illegal == "rsv":
            header |= 1 << 26
        words = [header]
        for slot in sorted(self.ops):
            words += self.ops[slot].words()
        return words


class Routine:
    def __init__(self, name, entry_pc, priv):
        self.name = name
        self.entry_pc = entry_pc
        self.priv = priv
        self.bundles = []
        self.base = None
        self.guest_count = 0
        self.loop = False


def translate_block(name, entry, code, priv, options, offset=0):
    """Bundles for the straight-line block at guest address entry, or None when nothing
    translates. The code sits offset bytes below its guest virtual address."""
    page = entry >> 12
    insns = []
    pc = entry
    end = None
    while True:
        if pc - offset not in code or pc >> 12 != page:
            end = ("stop",)
            break
        insn = Guest(pc, code[pc - offset])
        if insn.end == ("stop",):
            end = ("stop",)
            break
        insns.append(insn)
        pc += 4
        if insn.end:
            end = insn.end
            break
        if options.max_block and len(insns) >= options.max_block:
            end = ("stop",)
            break
    if not insns or (end == ("stop",) and not any(i.ops for i in insns)):
        return None
    if options.hoist_loads:
        alias_index = 0
        position = 0
        while position + 1 < len(insns):
            first, second = insns[position], insns[position + 1]
            if len(first.ops) == 1 and len(second.ops) == 1 and first.ops[0].mem == "store" \
                    and second.ops[0].mem == "load" and not (second.ops[0].writes & first.ops[0].reads):
                store, load = first.ops[0], second.ops[0]
                store_offset = sext(((first.word >> 25) << 5) | ((first.word >> 7) & 0x1F), 12)
                load_offset = sext(second.word >> 20, 12)
                load.set_alias(index=alias_index, offset=load_offset)
                store.set_alias(mask=1 << alias_index, offset=store_offset)
                load.hoisted = True
                alias_index = (alias_index + 1) % 16
                insns[position], insns[position + 1] = second, first
                position += 2
            else:
                position += 1
    routine = Routine(name, entry, priv)
    routine.guest_count = len(insns)
    next_pc = pc
    loop = end[0] == "branch" and end[4] == entry and options.loops
    routine.loop = loop

    # Prologue: exit and loop targets in the scratch registers
    prologue = []
    if end[0] == "branch":
        prologue.append(auipc_to(R_TAKEN, end[4], "taken target"))
        prologue.append(auipc_to(R_FALL, next_pc, "fall-through target"))
    elif end[0] == "jump":
        prologue.append(auipc_to(R_FALL, end[1], "jump target"))
    elif end[0] == "stop":
        prologue.append(auipc_to(R_FALL, next_pc, "exit target"))
    bundles = [Bundle()]
    for op in prologue:
        bundles[0].add(op)
    if loop or options.mode == "single":
        bundles.append(Bundle())
    body_start = len(bundles) - 1
    bundles[body_start].label = "head"

    # Body, packed in order
    since_commit = 0
    commit_register = 0
    for index, insn in enumerate(insns):
        if not insn.ops:
            continue
        current = bundles[-1]
        if not current.accepts(insn.ops, options.mode, options.same_bundle):
            current = Bundle()
            bundles.append(current)
        for op in insn.ops:
            current.add(op)
        current.guest_pcs.append(insn.pc)
        since_commit += 1
        is_last_body = index == len(insns) - 1 or (index == len(insns) - 2 and not insns[-1].ops)
        if options.commit_every and since_commit >= options.commit_every and not is_last_body \
                and not any(op.hoisted for op in insn.ops):
            # commit point after this instruction: its guest PC comes from a register
            # written in an earlier bundle, since the header reads it at W
            register = R_COMMIT_PC[commit_register % 2]
            commit_register += 1
            holder_op = auipc_to(register, insn.pc + 4, "commit guest pc")
            if len(bundles) >= 2 and bundles[-2].accepts([holder_op], "pack"):
                bundles[-2].add(holder_op)
            else:
                holder = Bundle()
                holder.add(holder_op)
                bundles.insert(len(bundles) - 1, holder)
            current.commit = True
            current.gpc = register
            current.gcount = since_commit
            since_commit = 0
            bundles.append(Bundle())
    if not bundles[-1].ops and len(bundles) > 1 and not bundles[-1].label:
        bundles.pop()

    def exit_bundle(register, count):
        bundle = Bundle()
        bundle.add(Op("alu", ALU["exit"], rs1=register, reads=[("x", register)], text="exit"))
        bundle.commit = True
        bundle.gpc = register
        bundle.gcount = count
        return bundle

    if end[0] == "branch":
        _, kind, rs1, rs2, _ = end
        branch = Op("alu", ALU[kind], rs1=rs1, rs2=rs2, ext=0, reads=[("x", rs1), ("x", rs2)],
                    text=f"{insns[-1].pc:#x} {kind}")
        branch.ctrl = "taken"
        last = bundles[-1]
        if not last.accepts([branch], "pack") or (loop and last is bundles[0]) \
                or (options.mode == "single" and last.guest_pcs):
            last = Bundle()
            bundles.append(last)
        last.add(branch)
        last.guest_pcs.append(insns[-1].pc)
        since_commit += 1
        bundles.append(exit_bundle(R_FALL, since_commit))
        taken = Bundle()
        taken.label = "taken"
        taken.target = True
        taken.commit = True
        taken.gpc = R_TAKEN
        taken.gcount = since_commit
        if loop:
            jump = Op("alu", ALU["jal"], ext=0, text="loop")
            jump.ctrl = "head"
            taken.add(jump)
            bundles[body_start].target = True
        else:
            taken.add(Op("alu", ALU["exit"], rs1=R_TAKEN, reads=[("x", R_TAKEN)], text="exit taken"))
        bundles.append(taken)
    else:
        if end[0] == "stop":
            count = since_commit
        else:
            count = since_commit if insns[-1].ops else since_commit + 1
        exit_op = Op("alu", ALU["exit"], rs1=R_FALL, reads=[("x", R_FALL)], text="exit")
        last = bundles[-1]
        if len(bundles) > 1 and options.mode != "single" and last.accepts([exit_op], "pack") \
                and not (end[0] == "jalr" and any(("x", R_FALL) in o.writes for o in last.ops.values())):
            last.add(exit_op)
            last.commit = True
            last.gpc = R_FALL
            last.gcount = count
        else:
            bundles.append(exit_bundle(R_FALL, count))
    routine.bundles = bundles
    return routine


# Hand-written native routines, one line each:
#   routine NAME at ADDRESS [entry GUEST_SYMBOL_OR_ADDRESS] [priv M|S|U]
#   bundle [commit xN COUNT] [label NAME] [illegal]
#   SLOT OPERATION OPERANDS        (slot: ls0 ls1 alu0 alu1 md fp0 fp1)
#   a load or store takes .n for native class, a load .pN for a protected
#   load with alias entry N and a store .cMASK for a checking store; fp0 and
#   fp1 take the arithmetic and fused forms, fcvt.D.l(u) and fmv.x.D, with
#   D the format (s or d), rounding from frm
SLOT_NAMES = {"ls0": LS0, "ls1": LS1, "alu0": ALU0, "alu1": ALU1, "md": MD, "fp0": FP0, "fp1": FP1}
LOADS = {"lb": (0, 0), "lh": (1, 0), "lw": (2, 0), "ld": (3, 0), "lbu": (0, 1), "lhu": (1, 1), "lwu": (2, 1)}
STORES = {"sb": 0, "sh": 1, "sw": 2, "sd": 3}
FIRMWARE = {"uint_return": 0x3B, "tlc_inval": 0x3C, "tlb_flush": 0x3D, "icache_inval": 0x3E, "dcache_clean": 0x3F}
CSR_OPS = {"csrrw": 0x38, "csrrs": 0x39, "csrrc": 0x3A}
MD_OPS = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]


def register(text):
    text = text.strip()
    if not re.fullmatch(r"[xf]\d+", text) or int(text[1:]) > 63:
        raise ValueError(f"bad register {text}")
    return int(text[1:])


def number(text, symbols):
    text = text.strip()
    if text in symbols:
        return symbols[text]
    return int(text, 0)


def native_op(slot_name, operation, operands, symbols):
    """One micro-op of a hand-written bundle."""
    args = [a.strip() for a in operands.split(",")] if operands.strip() else []
    store_like = operation.split(".")[0]
    suffixes = operation.split(".")[1:]
    native_class = "n" in suffixes
    # .pN: protected load with alias entry N; .cMASK: checking store with that mask
    alias = [(item[0], int(item[1:], 0)) for item in suffixes if item[:1] in ("p", "c") and item[1:]]
    if store_like in LOADS or store_like in ("flw", "fld"):
        fp = store_like in ("flw", "fld")
        size, unsigned = (2, 0) if store_like == "flw" else (3, 0) if fp else LOADS[store_like]
        offset, base = re.fullmatch(r"(.*)\((.*)\)", args[1]).groups()
        op = mem_op(0, size, unsigned, int(fp), register(args[0]), register(base), number(offset or "0", symbols))
        op.opc |= native_class << 4
        for kind, value in alias:
            op.set_alias(index=value, offset=number(offset or "0", symbols))
        return op
    if store_like in STORES or store_like in ("fsw", "fsd"):
        fp = store_like in ("fsw", "fsd")
        size = 2 if store_like == "fsw" else 3 if fp else STORES[store_like]
        offset, base = re.fullmatch(r"(.*)\((.*)\)", args[1]).groups()
        op = mem_op(1, size, 0, int(fp), register(args[0]), register(base), number(offset or "0", symbols))
        op.opc |= native_class << 4
        for kind, value in alias:
            op.set_alias(mask=value, offset=number(offset or "0", symbols))
        return op
    if operation in CSR_OPS:
        csr = number(args[1], symbols)
        op = Op("alu", CSR_OPS[operation], rd=register(args[0]), rs1=register(args[2]), rs2=csr & 0x3F,
                f=csr >> 6, reads=[("x", register(args[2]))], writes=[("x", register(args[0]))])
        return op
    if operation in FIRMWARE:
        rs1 = register(args[0]) if args else 0
        return Op("alu", FIRMWARE[operation], rs1=rs1, reads=[("x", rs1)])
    if operation in MD_OPS or operation.rstrip("w") in MD_OPS and operation.endswith("w"):
        word = operation.endswith("w") and operation not in MD_OPS
        kind = MD_OPS.index(operation[:-1] if word else operation)
        return Op("md", (0x20 if word else 0) | kind, rd=register(args[0]), rs1=register(args[1]),
                  rs2=register(args[2]), reads=[("x", register(args[1])), ("x", register(args[2]))],
                  writes=[("x", register(args[0]))])
    if operation in ("beq", "bne", "blt", "bge", "bltu", "bgeu"):
        op = Op("alu", ALU[operation], rs1=register(args[0]), rs2=register(args[1]), ext=0,
                reads=[("x", register(args[0])), ("x", register(args[1]))])
        op.ctrl = args[2]
        return op
    if operation == "jal":
        op = Op("alu", ALU["jal"], rd=register(args[0]) if len(args) > 1 else 0, ext=0)
        op.ctrl = args[-1]
        return op
    if operation == "jalr":
        offset, base = re.fullmatch(r"(.*)\((.*)\)", args[1]).groups()
        return alu_imm("jalr", register(args[0]), register(base), number(offset or "0", symbols))
    if operation == "exit":
        return Op("alu", ALU["exit"], rs1=register(args[0]), reads=[("x", register(args[0]))])
    if operation == "la":
        return auipc_to(register(args[0]), number(args[1], symbols), "la")
    if operation == "li":
        return alu_imm("add", register(args[0]), 0, sext(number(args[1], symbols), 32), "li")
    if operation in ("lui", "auipc"):
        return alu_imm(operation, register(args[0]), 0, sext(number(args[1], symbols), 32))
    if operation == "mv":
        return Op("alu", ALU["pass"], rd=register(args[0]), rs1=register(args[1]),
                  reads=[("x", register(args[1]))], writes=[("x", register(args[0]))])
    if slot_name in ("fp0", "fp1"):
        return native_fp_op(operation, [register(a) for a in args])
    name = operation[:-1] if operation.endswith("i") and operation[:-1] in ALU else operation
    if name.endswith("iw") and name[:-2] + "w" in ALU:
        name = name[:-2] + "w"
    if name in ALU and len(args) == 3:
        if re.fullmatch(r"[xf]\d+", args[2]):
            return alu_reg(name, register(args[0]), register(args[1]), register(args[2]))
        return alu_imm(name, register(args[0]), register(args[1]), sext(number(args[2], symbols), 32))
    raise ValueError(f"unknown native operation {operation}")


FP_ARITH = {"fadd": "add", "fsub": "sub", "fmul": "mul", "fdiv": "div"}
FP_FUSED = {"fmadd": 0, "fmsub": 1, "fnmsub": 2, "fnmadd": 3}
FP_DYNAMIC_ROUNDING = 7


def native_fp_op(operation, regs):
    """FP micro-ops of a hand-written bundle, double format, rounding from frm."""
    if operation.startswith("fcvt."):
        # fcvt.FMT.L or fcvt.FMT.LU: the result format comes first
        _, fmt_text, integer = operation.split(".")
        name = f"fcvt.d.{integer}"
    else:
        name, _, fmt_text = operation.rpartition(".")
    fmt = {"s": 0, "d": 1}[fmt_text]
    if name in FP_ARITH:
        return Op("fp", (fmt << 5) | FP[FP_ARITH[name]], rd=regs[0], rs1=regs[1], rs2=regs[2],
                  f=FP_DYNAMIC_ROUNDING, reads=[("f", regs[1]), ("f", regs[2])], writes=[("f", regs[0])],
                  divsqrt=name == "fdiv")
    if name in FP_FUSED:
        return Op("fp", (FP_DYNAMIC_ROUNDING << 3) | (fmt << 2) | FP_FUSED[name], rd=regs[0], rs1=regs[1],
                  rs2=regs[2], f=regs[3], m=1, reads=[("f", regs[1]), ("f", regs[2]), ("f", regs[3])],
                  writes=[("f", regs[0])])
    if name in ("fcvt.d.l", "fcvt.d.lu"):
        unsigned = name.endswith("u")
        return Op("fp", (fmt << 5) | FP["cvt_fi"], rd=regs[0], rs1=regs[1],
                  f=(1 << 5) | (unsigned << 4) | (fmt << 3) | FP_DYNAMIC_ROUNDING,
                  reads=[("x", regs[1])], writes=[("f", regs[0])])
    if name == "fmv.x":
        return Op("fp", (fmt << 5) | FP["mv_xf"], rd=regs[0], rs1=regs[1], f=fmt << 3,
                  reads=[("f", regs[1])], writes=[("x", regs[0])])
    raise ValueError(f"unknown native FP operation {operation}")


def read_native(path, symbols):
    routines = []
    for number_, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = raw.split("#")[0].strip()
        if not line:
            continue
        words = line.split()
        try:
            if words[0] == "routine":
                fields = dict(zip(words[2::2], words[3::2]))
                routine = Routine(words[1], None, PRIV[fields.get("priv", "M")])
                routine.fixed = number(fields["at"], symbols)
                routine.entry_symbol = fields.get("entry")
                routines.append(routine)
            elif words[0] == "bundle":
                bundle = Bundle()
                if "commit" in words:
                    at = words.index("commit")
                    bundle.commit = True
                    bundle.gpc = register(words[at + 1])
                    bundle.gcount = int(words[at + 2], 0)
                if "label" in words:
                    bundle.label = words[words.index("label") + 1]
                    bundle.target = True
                if "illegal" in words:
                    bundle.illegal = "rsv"
                routines[-1].bundles.append(bundle)
            else:
                slot = SLOT_NAMES[words[0]]
                operation = words[1]
                op = native_op(words[0], operation, " ".join(words[2:]), symbols)
                routines[-1].bundles[-1].ops[slot] = op
        except (ValueError, KeyError, IndexError, AttributeError) as error:
            sys.exit(f"translate: {path}:{number_}: {error}")
    return routines


def layout(routine, base):
    """Addresses: the entry is 16-byte aligned, targets end inside their first fetch block."""
    position = base
    padding = []
    for bundle in routine.bundles:
        size = 4 * bundle.words_count()
        if (bundle.target or bundle is routine.bundles[0]) and (position % FETCH_BYTES) + size > FETCH_BYTES:
            while position % FETCH_BYTES:
                padding.append(position)
                position += 4
        bundle.address = position
        position += size
    routine.padding = padding
    labels = {b.label: b.address for b in routine.bundles if b.label}
    for bundle in routine.bundles:
        for op in bundle.ops.values():
            if op.auipc_target is not None:
                op.ext = (op.auipc_target - bundle.address) & 0xFFFF_FFFF
                if not -2**31 <= op.auipc_target - bundle.address < 2**31:
                    sys.exit(f"translate: {routine.name}: guest address out of AUIPC reach")
            if op.ctrl:
                op.ext = (labels[op.ctrl] - bundle.address) & 0xFFFF_FFFF
    return position


def hash_bucket(va, base=HASH_BASE, size_log2=HASH_SIZE_LOG2):
    bits = min(size_log2, 16)
    fold = ((va >> 1) & 0xFFFF) ^ ((va >> 17) & 0xFFFF) ^ ((va >> 33) & 0x7F)
    return base + (fold & ((1 << bits) - 1)) * 64


def lookup_entry(va, priv, native, guest_ppn):
    word0 = 1 | (priv << 1) | (((va >> 1) & ((1 << 39) - 1)) << 3)
    word1 = ((native >> 4) & ((1 << 36) - 1)) | (guest_ppn << 36)
    return word0, word1


def read_program(elf, prefix):
    dump = subprocess.run([f"{prefix}objdump", "-d", "-z", elf], check=True, capture_output=True,
                          text=True).stdout
    code = {}
    for line in dump.splitlines():
        match = re.match(r"\s*([0-9a-f]+):\s+([0-9a-f]{4,8})\s", line)
        if match:
            address, word = int(match.group(1), 16), match.group(2)
            code[address] = int(word, 16) if len(word) == 8 else int(word, 16) & 0xFFFF
            if len(word) == 4:
                code[address] = int(word, 16)  # compressed: stops a block
    symbols = {}
    sizes = {}
    listing = subprocess.run([f"{prefix}nm", "-S", elf], check=True, capture_output=True, text=True).stdout
    for line in listing.splitlines():
        parts = line.split()
        if len(parts) == 4:
            symbols[parts[3]] = int(parts[0], 16)
            sizes[parts[3]] = int(parts[1], 16)
        elif len(parts) == 3:
            symbols[parts[2]] = int(parts[0], 16)
    return code, symbols, sizes


def selftest():
    # The native code contract's hash example
    assert hash_bucket(0x8000_1A3E, 0x8010_0000, 10) == 0x8010_47C0, hex(hash_bucket(0x8000_1A3E, 0x8010_0000, 10))
    word0, word1 = lookup_entry(0x8000_1A3E, 3, 0x8034_0010, 0x80001)
    assert word0 & 1 and (word0 >> 1) & 3 == 3 and (word0 >> 3) << 1 == 0x8000_1A3E
    assert (word1 & ((1 << 36) - 1)) << 4 == 0x8034_0010 and word1 >> 36 == 0x80001
    # The contract's five-word example: load LS0, add with immediate ALU0, multiply MD
    bundle = Bundle()
    bundle.add(mem_op(0, 3, 0, 0, 5, 6, 0))
    bundle.add(alu_imm("add", 7, 8, 0x12345))
    bundle.add(Op("md", 0, rd=9, rs1=10, rs2=11))
    words = bundle.encode()
    assert len(words) == 5 and words[0] & 0xF == 5 and (words[0] >> 4) & 0x7F == 0b0010101, words
    print("translate: self-test passed")


def main():
    parser = argparse.ArgumentParser(fromfile_prefix_chars="@")
    parser.add_argument("elf", nargs="?")
    parser.add_argument("hex", nargs="?")
    parser.add_argument("--map", help="routine and bundle listing")
    parser.add_argument("--prefix", default="riscv64-unknown-elf-")
    parser.add_argument("--entry-prefix", default="xlate_",
                        help="symbols starting with this are block entries")
    parser.add_argument("--function", action="append", default=[],
                        help="translate this function's entry and every direct branch target in it")
    parser.add_argument("--priv", action="append", default=[], help="SYMBOL=U|S|M, privilege of an entry")
    parser.add_argument("--default-priv", default="M")
    parser.add_argument("--ppn", action="append", default=[],
                        help="SYMBOL=HEX guest physical page of an entry (identity otherwise)")
    parser.add_argument("--va", action="append", default=[],
                        help="SYMBOL=HEX guest virtual address of an entry (the symbol address otherwise)")
    parser.add_argument("--mode", choices=("pack", "single"), default="pack",
                        help="pack independent instructions, or one guest instruction a bundle")
    parser.add_argument("--commit-every", type=int, default=0,
                        help="commit point after every N guest instructions (0: at the exit only)")
    parser.add_argument("--max-block", type=int, default=0)
    parser.add_argument("--no-loops", dest="loops", action="store_false",
                        help="exit on a branch back to the entry instead of looping natively")
    parser.add_argument("--illegal", action="append", default=[],
                        help="SYMBOL=N: bundle N of that routine gets a reserved header bit set")
    parser.add_argument("--prologue-words", action="append", default=[],
                        help="SYMBOL=N: N empty bundles at the routine entry, which shift the alignment of the rest")
    parser.add_argument("--same-bundle", action="store_true",
                        help="use the contract's same-bundle results, and pair a store with a later load")
    parser.add_argument("--hoist-loads", action="store_true",
                        help="move a load above the store before it, as a protected load and checking store")
    parser.add_argument("--native", action="append", default=[],
                        help="hand-written native routines (see dv/tests/cases/*.nat)")
    parser.add_argument("--selftest", action="store_true")
    options = parser.parse_args()
    if options.selftest:
        selftest()
        return 0
    if not options.elf or not options.hex:
        parser.error("elf and hex are required")

    code, symbols, sizes = read_program(options.elf, options.prefix)
    pairs = lambda items: dict(item.split("=", 1) for item in items)
    privs = pairs(options.priv)
    ppns = {k: int(v, 16) for k, v in pairs(options.ppn).items()}
    vas = {k: int(v, 16) for k, v in pairs(options.va).items()}
    illegal = {k: int(v) for k, v in pairs(options.illegal).items()}
    prologue_words = {k: int(v) for k, v in pairs(options.prologue_words).items()}

    entries = []
    for name, address in sorted(symbols.items(), key=lambda item: item[1]):
        if name.startswith(options.entry_prefix):
            entries.append((name, address))
    for function in options.function:
        if function not in symbols:
            sys.exit(f"translate: no function {function}")
        start = symbols[function]
        end = start + sizes.get(function, 0)
        targets = {start}
        for pc in range(start, end, 2):
            if pc in code and code[pc] & 3 == 3:
                insn = Guest(pc, code[pc])
                if insn.end and insn.end[0] == "branch" and start <= insn.end[4] < end:
                    targets.add(insn.end[4])
                if insn.end and insn.end[0] == "jump" and start <= insn.end[1] < end:
                    targets.add(insn.end[1])
        entries += [(f"{function}+{target - start:#x}", target) for target in sorted(targets)]

    routines = []
    position = ROUTINE_BASE
    for name, address in entries:
        priv = PRIV[privs.get(name, options.default_priv)]
        va = vas.get(name, address)
        routine = translate_block(name, va, code, priv, options, va - address)
        if routine is None:
            continue
        if name in illegal:
            routine.bundles[illegal[name]].illegal = "rsv"
        routine.va = va
        routine.ppn = ppns.get(name, address >> 12)
        position = (position + 15) & ~15
        for _ in range(prologue_words.get(name, 0)):
            routine.bundles.insert(0, Bundle())
        routine.base = position
        position = layout(routine, position)
        routines.append(routine)
    for path in options.native:
        for routine in read_native(path, symbols):
            routine.base = routine.fixed
            layout(routine, routine.fixed)
            if routine.entry_symbol:
                routine.va = number(routine.entry_symbol, symbols)
                routine.ppn = ppns.get(routine.name, routine.va >> 12)
            routines.append(routine)
    if position > TC_BASE + ((~TC_MASK) & 0xFF_FFFF_FFFF):
        sys.exit("translate: routines overflow the translation cache")

    # Memory image: routines, buckets, bitmap
    memory = {}

    def put32(address, value):
        for i in range(4):
            memory[address + i] = (value >> (8 * i)) & 0xFF

    def put64(address, value):
        put32(address, value & 0xFFFF_FFFF)
        put32(address + 4, value >> 32)

    buckets = {}
    for routine in routines:
        for address in routine.padding:
            put32(address, 0x1)
        for bundle in routine.bundles:
            for i, word in enumerate(bundle.encode()):
                put32(bundle.address + 4 * i, word)
        entry_native = routine.bundles[0].address
        routine.entry_native = entry_native
        if getattr(routine, "fixed", None) is not None and not routine.entry_symbol:
            continue
        bucket = hash_bucket(routine.va)
        buckets.setdefault(bucket, [])
        if any(e[0] == routine.va and e[1] == routine.priv for e in buckets[bucket]):
            continue
        if len(buckets[bucket]) >= 4:
            sys.exit(f"translate: bucket {bucket:#x} is full")
        buckets[bucket].append((routine.va, routine.priv, entry_native, routine.ppn))
    for bucket, entries_here in buckets.items():
        for slot, (va, priv, native, ppn) in enumerate(entries_here):
            word0, word1 = lookup_entry(va, priv, native, ppn)
            put64(bucket + 16 * slot, word0)
            put64(bucket + 16 * slot + 8, word1)
    for routine in routines:
        if getattr(routine, "fixed", None) is not None and not routine.entry_symbol:
            continue
        byte = BITMAP_BASE + (routine.ppn >> 3)
        memory[byte] = memory.get(byte, 0) | (1 << (routine.ppn & 7))

    words = {}
    for address, value in memory.items():
        index = (address - MEMORY_BASE) // WORD_BYTES
        words[index] = words.get(index, 0) | (value << (8 * ((address - MEMORY_BASE) % WORD_BYTES)))
    lines = []
    previous = None
    for index in sorted(words):
        if previous is None or index != previous + 1:
            lines.append(f"@{index:x}")
        lines.append(f"{words[index]:032x}")
        previous = index
    pathlib.Path(options.hex).write_text("\n".join(lines) + "\n")

    # Head of the first native loop, for the bench's micro-ops-per-cycle window
    heads = [b.address for r in routines if r.loop for b in r.bundles if b.label == "head"]
    window = pathlib.Path(options.hex).with_suffix(".window")
    window.write_text(f"+native_window={heads[0]:x}\n" if heads else "\n")

    if options.map:
        text = [f"layout tc_base {TC_BASE:x} tc_mask {TC_MASK:x} hash_base {HASH_BASE:x} "
                f"hash_size {HASH_SIZE_LOG2} bitmap {BITMAP_BASE:x}"]
        for routine in routines:
            if getattr(routine, "fixed", None) is not None and not routine.entry_symbol:
                text.append(f"firmware {routine.name} native {routine.bundles[0].address:x}")
                text += [f"bundle {b.address:x} slots {len(b.ops)}"
                         f"{f' commit gpc x{b.gpc} count {b.gcount}' if b.commit else ''} words "
                         + " ".join(f"{w:08x}" for w in b.encode()) for b in routine.bundles]
                continue
            text.append(f"routine {routine.name} guest {routine.va:x} priv {routine.priv} native "
                        f"{routine.entry_native:x} ppn {routine.ppn:x} bucket {hash_bucket(routine.va):x} "
                        f"guest_count {routine.guest_count} loop {int(routine.loop)}")
            for bundle in routine.bundles:
                words_text = " ".join(f"{w:08x}" for w in bundle.encode())
                attributes = f" commit gpc x{bundle.gpc} count {bundle.gcount}" if bundle.commit else ""
                label = f" {bundle.label}" if bundle.label else ""
                text.append(f"bundle {bundle.address:x} slots {len(bundle.ops)}{attributes}{label} "
                            f"guest {' '.join(hex(p) for p in bundle.guest_pcs)} words {words_text}")
        pathlib.Path(options.map).write_text("\n".join(text) + "\n")
    print(f"translate: {len(routines)} routines, {sum(len(r.bundles) for r in routines)} bundles, "
          f"{len(buckets)} buckets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
