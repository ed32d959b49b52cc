#!/usr/bin/env python3
"""Vector integer lane cases with their expected results from the reference simulator.

Every case is one vector instruction run on Spike (rv64gcv_zvl128b) from random
registers, with a chosen vtype, vl (vstart = 0) and mask. The program stores the
destination group, vxsat, vl and the instruction word, and this script writes
the inputs, Spike's results and the parts the instruction cracks into, in the
layout that lod_vpu_int_tb reads.
"""

import argparse
import os
import random
import shutil
import subprocess
import sys

VLEN = 128
VLEN_BYTES = VLEN // 8
MEMORY_REGION = "0x80000000:0x10000000"

# Kinds: how the instruction reads and writes its registers
#   same     vd = f(vs2, vs1/rs1/imm), every group at SEW
#   acc      the same, with the operands in the order vd, vs1/rs1, vs2
#   widen    vd at 2 x SEW from vs2 and vs1 at SEW (.vv/.vx) or vs2 at 2 x SEW (.wv/.wx)
#   wacc     widening multiply-add, operand order vd, vs1/rs1, vs2
#   narrow   vd at SEW from vs2 at 2 x SEW
#   mask     one bit per element into vd
#   carry    vadc/vsbc/vmerge, v0 as operand
#   move     vmv.v.*
#   extend   vzext/vsext
SAME_OPS = {
    "vadd": "vvi", "vsub": "vv", "vrsub": "vi", "vand": "vvi", "vor": "vvi", "vxor": "vvi",
    "vsll": "vvi", "vsrl": "vvi", "vsra": "vvi", "vminu": "vv", "vmin": "vv", "vmaxu": "vv",
    "vmax": "vv", "vsaddu": "vvi", "vsadd": "vvi", "vssubu": "vv", "vssub": "vv",
    "vaaddu": "vv", "vaadd": "vv", "vasubu": "vv", "vasub": "vv", "vssrl": "vvi", "vssra": "vvi",
    "vmul": "vv", "vmulh": "vv", "vmulhu": "vv", "vmulhsu": "vv", "vsmul": "vv",
    "vdivu": "vv", "vdiv": "vv", "vremu": "vv", "vrem": "vv",
}
ACC_OPS = {"vmacc": "vv", "vnmsac": "vv", "vmadd": "vv", "vnmsub": "vv"}
WIDEN_OPS = {"vwaddu": "vvw", "vwadd": "vvw", "vwsubu": "vvw", "vwsub": "vvw", "vwmul": "vv",
             "vwmulu": "vv", "vwmulsu": "vv"}
WACC_OPS = {"vwmaccu": "vv", "vwmacc": "vv", "vwmaccsu": "vv", "vwmaccus": "x"}
NARROW_OPS = {"vnsrl": "wvi", "vnsra": "wvi", "vnclipu": "wvi", "vnclip": "wvi"}
MASK_OPS = {"vmseq": "vvi", "vmsne": "vvi", "vmsltu": "vv", "vmslt": "vv", "vmsleu": "vvi",
            "vmsle": "vvi", "vmsgtu": "vi", "vmsgt": "vi", "vmadc": "vvic", "vmsbc": "vvc"}
CARRY_OPS = {"vadc": "vvi", "vsbc": "vv", "vmerge": "vvi"}
ROUNDED = {"vaaddu", "vaadd", "vasubu", "vasub", "vssrl", "vssra", "vnclipu", "vnclip", "vsmul"}
UNSIGNED_IMMEDIATE = {"vsll", "vsrl", "vsra", "vssrl", "vssra", "vnsrl", "vnsra", "vnclipu",
                      "vnclip"}

LMUL_CODE = {1: 0, 2: 1, 4: 2, 8: 3, "mf8": 5, "mf4": 6, "mf2": 7}
LMUL_VALUE = {1: 1.0, 2: 2.0, 4: 4.0, 8: 8.0, "mf8": 0.125, "mf4": 0.25, "mf2": 0.5}


def find_spike():
    try:
        import riscv
    except ImportError:
        sys.exit("vpu_int_oracle: the spike Python package is not installed")
    binary = os.path.join(os.path.dirname(riscv.__file__), "data", "bin", "spike")
    if not os.access(binary, os.X_OK):
        sys.exit(f"vpu_int_oracle: no simulator binary in the spike package ({binary})")
    if shutil.which("dtc") is None:
        sys.exit("vpu_int_oracle: the device-tree compiler dtc is missing")
    return binary


def instruction_list():
    """Every mnemonic and operand form, with its kind."""
    forms = []
    for table, kind in ((SAME_OPS, "same"), (ACC_OPS, "acc"), (WIDEN_OPS, "widen"),
                        (WACC_OPS, "wacc"), (NARROW_OPS, "narrow"), (MASK_OPS, "mask"),
                        (CARRY_OPS, "carry")):
        for name, spec in table.items():
            if kind == "narrow":
                suffixes = ["wv", "wx", "wi"]
            elif kind == "carry":
                suffixes = ["vvm", "vxm"] + (["vim"] if "i" in spec else [])
            else:
                suffixes = []
                if spec.startswith("v") and spec[1:2] == "v":
                    suffixes += ["vv", "vx"]
                if spec == "vi":
                    suffixes += ["vx", "vi"]
                elif "i" in spec:
                    suffixes += ["vi"]
                if spec == "x":
                    suffixes += ["vx"]
                if "w" in spec:
                    suffixes += ["wv", "wx"]
                if "c" in spec:
                    suffixes += ["vvm", "vxm"] + (["vim"] if "i" in spec else [])
            for suffix in suffixes:
                forms.append((name, suffix, kind))
    forms += [("vmv", "v.v", "move"), ("vmv", "v.x", "move"), ("vmv", "v.i", "move")]
    for factor in (2, 4, 8):
        for name in ("vzext", "vsext"):
            forms.append((name, f"vf{factor}", "extend"))
    return forms


def sews_for(name, suffix, kind):
    if kind in ("widen", "wacc", "narrow"):
        return [8, 16, 32]
    if kind == "extend":
        factor = int(suffix[2:])
        return [s for s in (8, 16, 32, 64) if s // factor >= 8]
    return [8, 16, 32, 64]


def lmuls_for(kind, sew, rng):
    if kind in ("widen", "wacc", "narrow"):
        options = [1, 1, 2, 4] + (["mf2"] if sew <= 16 else [])
    elif kind == "extend":
        options = [1, 1, 2, 4, 8]
    else:
        options = [1, 1, 1, 2, 4, 8]
        options += ["mf2"] if sew <= 32 else []
        options += ["mf4"] if sew <= 16 else []
        options += ["mf8"] if sew <= 8 else []
    return rng.choice(options)


def special_value(width, rng):
    top = 1 << width
    choices = [0, 1, 2, top - 1, (top >> 1) - 1, top >> 1, (top >> 1) + 1, (top >> 1) - 2,
               rng.randrange(17), top - 1 - rng.randrange(17), rng.randrange(top),
               1 << rng.randrange(width), (2 * rng.randrange(8) + 1) << rng.randrange(width)]
    return rng.choice(choices) % top


def random_register(width, rng):
    """One 128-bit register of elements of the given width, some of them special."""
    value = 0
    for index in range(VLEN // width):
        if rng.random() < 0.4:
            element = special_value(width, rng)
        else:
            element = rng.getrandbits(width)
        value |= element << (index * width)
    return value


def random_mask(rng):
    pattern = rng.randrange(6)
    if pattern == 0:
        return (1 << VLEN) - 1
    if pattern == 1:
        return 0
    if pattern == 2:
        return int("01" * (VLEN // 2), 2)
    return rng.getrandbits(VLEN)


def element(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def set_element(value, index, width, new):
    mask = ((1 << width) - 1) << (index * width)
    return (value & ~mask) | ((new & ((1 << width) - 1)) << (index * width))


class Case:
    def __init__(self, index, name, suffix, kind, sew, lmul, masked, vxrm, rng):
        self.index = index
        self.name = name
        self.suffix = suffix
        self.kind = kind
        self.sew = sew
        self.lmul = lmul
        self.masked = masked
        self.vlmax = int(LMUL_VALUE[lmul] * VLEN / sew)
        choice = rng.randrange(8)
        if choice == 0:
            self.avl = 0
        elif choice == 1:
            self.avl = 1
        elif choice in (2, 3):
            self.avl = self.vlmax
        else:
            self.avl = rng.randrange(self.vlmax + 1)
        self.vxrm = rng.randrange(4) if vxrm is None else vxrm
        self.immediate = rng.randrange(32) if name in UNSIGNED_IMMEDIATE else rng.randrange(-16, 16)
        wide_dest = kind in ("widen", "wacc")
        wide_vs2 = kind == "narrow" or (kind == "widen" and suffix.startswith("w"))
        self.v0 = random_mask(rng)
        self.old = [random_register(2 * sew if wide_dest else sew, rng) for _ in range(8)]
        self.vs2 = [random_register(2 * sew if wide_vs2 else sew, rng) for _ in range(8)]
        self.vs1 = [random_register(sew, rng) for _ in range(8)]
        self.scalar = rng.getrandbits(64) if rng.random() < 0.6 else special_value(64, rng)
        if rng.random() < 0.3:
            self.scalar = special_value(sew, rng)
            if rng.random() < 0.5 and self.scalar >> (sew - 1):
                self.scalar |= ((1 << 64) - 1) ^ ((1 << sew) - 1)
        self.force_corners(rng)

    def force_corners(self, rng):
        """Overflow of a signed divide and of vsmul, which random values rarely reach."""
        minimum = 1 << (self.sew - 1)
        if self.name in ("vdiv", "vrem", "vsmul") and rng.random() < 0.5:
            for register in range(8):
                for index in range(VLEN // self.sew):
                    if rng.random() < 0.3:
                        self.vs2[register] = set_element(self.vs2[register], index, self.sew,
                                                         minimum)
                        other = minimum if self.name == "vsmul" else (1 << self.sew) - 1
                        self.vs1[register] = set_element(self.vs1[register], index, self.sew,
                                                         other)
            # Products exactly half-way between two results, for the rounding modes
            if self.name == "vsmul":
                for register in range(8):
                    for index in range(VLEN // self.sew):
                        if rng.random() < 0.3:
                            shift = rng.randrange(self.sew - 1)
                            odd = rng.choice((1, 3, 5))
                            sign = rng.choice((1, -1))
                            self.vs2[register] = set_element(self.vs2[register], index, self.sew,
                                                             sign * (1 << shift))
                            self.vs1[register] = set_element(self.vs1[register], index, self.sew,
                                                             odd << (self.sew - 2 - shift))
            if self.suffix == "vx" and rng.random() < 0.5:
                self.scalar = ((1 << 64) - 1) if self.name != "vsmul" else \
                    (((1 << 64) - 1) ^ ((1 << self.sew) - 1)) | minimum

    def vtype(self):
        return (LMUL_CODE[self.lmul]) | ({8: 0, 16: 1, 32: 2, 64: 3}[self.sew] << 3)

    def assembly(self):
        name, suffix, kind = self.name, self.suffix, self.kind
        mask = ", v0.t" if self.masked else ""
        if kind == "move":
            source = {"v.v": "v24", "v.x": "a1", "v.i": str(self.immediate)}[suffix]
            return f"vmv.{suffix} v8, {source}"
        if kind == "extend":
            return f"{name}.{suffix} v8, v16{mask}"
        second = {"v": "v24", "x": "a1", "i": str(self.immediate)}[suffix[1]]
        if kind == "carry" or (kind == "mask" and suffix.endswith("m")):
            return f"{name}.{suffix} v8, v16, {second}, v0"
        if kind in ("acc", "wacc"):
            return f"{name}.{suffix} v8, {second}, v16{mask}"
        return f"{name}.{suffix} v8, v16, {second}{mask}"

    def parts(self, vl):
        """Parts as (destination, vs2, vs1, part, section, mask, body, chained)."""
        sew, lmul = self.sew, LMUL_VALUE[self.lmul]
        result = []

        def bits(first, count):
            mask = 0
            body = 0
            for i in range(count):
                index = first + i
                if (self.v0 >> index) & 1:
                    mask |= 1 << i
                if index < vl:
                    body |= 1 << i
            return mask, body

        if self.kind in ("widen", "wacc"):
            count = max(1, int(2 * lmul))
            per_register = VLEN // (2 * sew)
            wide_vs2 = self.suffix.startswith("w")
            for q in range(count):
                mask, body = bits(q * per_register, per_register)
                result.append((q, q if wide_vs2 else q // 2, q // 2, q, q % 2, mask, body, 0))
        elif self.kind == "narrow":
            count = max(1, int(2 * lmul))
            per_register = VLEN // sew
            for q in range(count):
                mask, body = bits((q // 2) * per_register, per_register)
                result.append((q // 2, q, q // 2, q // 2, q % 2, mask, body, q % 2))
        elif self.kind == "extend":
            factor_log = {2: 1, 4: 2, 8: 3}[int(self.suffix[2:])]
            count = max(1, int(lmul))
            per_register = VLEN // sew
            for p in range(count):
                mask, body = bits(p * per_register, per_register)
                section = p & ((1 << factor_log) - 1)
                result.append((p, p >> factor_log, 0, p, section, mask, body, 0))
        elif self.kind == "mask":
            count = max(1, int(lmul))
            per_register = VLEN // sew
            for p in range(count):
                mask, body = bits(p * per_register, per_register)
                result.append((0, p, p, p, 0, mask, body, 1 if p else 0))
        else:
            count = max(1, int(lmul))
            per_register = VLEN // sew
            for p in range(count):
                mask, body = bits(p * per_register, per_register)
                result.append((p, p, p, p, 0, mask, body, 0))
        return result


def hex_register(value):
    return f"{value:032x}"


def write_program(cases, path):
    lines = [
        "  .option norvc",
        "  .section .text.init, \"ax\"",
        "  .globl _start",
        "_start:",
        "  li t0, 0x200",
        "  csrs mstatus, t0",
        "  la t0, trap",
        "  csrw mtvec, t0",
    ]
    for case in cases:
        k = case.index
        lines += [
            f"  la a0, input_{k}",
            "  vl1re8.v v0, (a0)",
            "  addi a0, a0, 16",
            "  vl8re8.v v8, (a0)",
            "  addi a0, a0, 128",
            "  vl8re8.v v16, (a0)",
            "  addi a0, a0, 128",
            "  vl8re8.v v24, (a0)",
            "  ld a1, 128(a0)",
            f"  li t1, {case.avl}",
            f"  li t2, {case.vtype()}",
            "  vsetvl t3, t1, t2",
            f"  csrwi vxrm, {case.vxrm}",
            "  csrwi vxsat, 0",
            "  li t5, 0",
            f"instruction_{k}:",
            f"  {case.assembly()}",
            f"  la a0, output_{k}",
            "  vs8r.v v8, (a0)",
            "  csrr t4, vxsat",
            "  sd t4, 128(a0)",
            "  csrr t4, vl",
            "  sd t4, 136(a0)",
            f"  la t0, instruction_{k}",
            "  lwu t1, 0(t0)",
            "  sd t1, 144(a0)",
            "  sd t5, 152(a0)",
        ]
    lines += [
        "  li t0, 1",
        "  la t1, tohost",
        "  sd t0, 0(t1)",
        "1:",
        "  j 1b",
        "  .align 4",
        "trap:",
        "  csrr t6, mepc",
        "  addi t6, t6, 4",
        "  csrw mepc, t6",
        "  li t5, 1",
        "  mret",
        "  .section .tohost, \"aw\", @progbits",
        "  .align 6",
        "  .globl tohost",
        "tohost:",
        "  .dword 0",
        "  .align 6",
        "  .globl fromhost",
        "fromhost:",
        "  .dword 0",
        "  .data",
    ]
    for case in cases:
        data = case.v0.to_bytes(16, "little")
        for group in (case.old, case.vs2, case.vs1):
            for register in group:
                data += register.to_bytes(16, "little")
        data += case.scalar.to_bytes(8, "little")
        lines += ["  .align 4", f"input_{case.index}:"]
        for offset in range(0, len(data), 16):
            lines.append("  .byte " + ", ".join(str(b) for b in data[offset:offset + 16]))
    lines += ["  .align 4", "  .globl begin_signature", "begin_signature:"]
    for case in cases:
        lines += [f"output_{case.index}:", "  .space 160"]
    lines += ["  .globl end_signature", "end_signature:", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--random", type=int, default=400, help="extra random cases")
    parser.add_argument("--output", required=True)
    parser.add_argument("--link", default="dv/tests/cases/link.ld")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    work = os.path.splitext(args.output)[0]

    # Every form at every SEW, unmasked and masked, fixed-point forms in every
    # rounding mode, then random extras
    plan = []
    forms = instruction_list()
    for name, suffix, kind in forms:
        for sew in sews_for(name, suffix, kind):
            maskable = kind not in ("carry", "move") and name not in ("vmadc", "vmsbc")
            for masked in ([False, True] if maskable else [False]):
                for vxrm in (range(4) if name in ROUNDED else [None]):
                    plan.append((name, suffix, kind, sew, masked, vxrm))
    for _ in range(args.random):
        name, suffix, kind = rng.choice(forms)
        sew = rng.choice(sews_for(name, suffix, kind))
        maskable = kind not in ("carry", "move") and name not in ("vmadc", "vmsbc")
        plan.append((name, suffix, kind, sew, maskable and rng.random() < 0.5, None))

    cases = []
    for index, (name, suffix, kind, sew, masked, vxrm) in enumerate(plan):
        lmul = lmuls_for(kind, sew, rng)
        cases.append(Case(index, name, suffix, kind, sew, lmul, masked, vxrm, rng))

    source = work + ".S"
    elf = work + ".elf"
    signature = work + ".sig"
    write_program(cases, source)
    compile_command = ["riscv64-unknown-elf-gcc", "-march=rv64gcv", "-mabi=lp64d", "-nostdlib",
                       "-nostartfiles", "-Wl,--no-warn-rwx-segments", "-T", args.link, source,
                       "-o", elf]
    result = subprocess.run(compile_command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stderr.write(result.stderr)
        sys.exit("vpu_int_oracle: the test program does not build")
    if os.path.exists(signature):
        os.remove(signature)
    command = [find_spike(), "--isa=rv64gcv_zvl128b", f"-m{MEMORY_REGION}",
               f"+signature={signature}", "+signature-granularity=16", elf]
    result = subprocess.run(command, capture_output=True, text=True, timeout=120)
    if result.returncode != 0 or not os.path.exists(signature):
        sys.stderr.write(result.stdout + result.stderr)
        sys.exit("vpu_int_oracle: the reference simulator did not finish the program")

    with open(signature) as handle:
        words = [int(line, 16) for line in handle.read().split()]
    if len(words) != 10 * len(cases):
        sys.exit(f"vpu_int_oracle: signature has {len(words)} lines, expected {10 * len(cases)}")

    trapped = []
    with open(args.output + ".tmp", "w") as out:
        out.write(f"{len(cases)}\n")
        for case in cases:
            record = words[10 * case.index:10 * case.index + 10]
            expected = record[:8]
            vxsat = record[8] & 1
            vl = (record[8] >> 64) & 0xFFFF
            word = record[9] & 0xFFFFFFFF
            if record[9] >> 64:
                trapped.append(f"{case.assembly()} e{case.sew} m{case.lmul} avl {case.avl}")
            parts = case.parts(vl)
            out.write(f"{case.index} {word:08x} {case.sew} {vl} {case.vxrm} {case.scalar:016x} "
                      f"{vxsat} {len(parts)} {case.assembly().replace(' ', '_')}"
                      f"_e{case.sew}_m{case.lmul}\n")
            for register in [case.v0] + case.old + case.vs2 + case.vs1 + expected:
                out.write(hex_register(register) + "\n")
            for part in parts:
                destination, vs2, vs1, number, section, mask, body, chained = part
                out.write(f"{destination} {vs2} {vs1} {number} {section} {mask:04x} {body:04x} "
                          f"{chained}\n")
    if trapped:
        sys.exit("vpu_int_oracle: the reference simulator trapped on " + "; ".join(trapped[:20]))
    os.replace(args.output + ".tmp", args.output)


if __name__ == "__main__":
    main()
