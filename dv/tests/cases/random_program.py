#!/usr/bin/env python3
"""Random RV64GC instruction streams on a fixed seed, checked against the reference."""
import argparse
import random

REGISTERS = [f"x{n}" for n in range(5, 32) if n not in (8, 27)]
COMPRESSIBLE = ["x9", "x10", "x11", "x12", "x13", "x14", "x15"]
BASE = "x27"
DATA_BYTES = 2048

ALU_RR = ["add", "sub", "xor", "or", "and", "sll", "srl", "sra", "slt", "sltu",
          "addw", "subw", "sllw", "srlw", "sraw"]
ALU_RI = ["addi", "xori", "ori", "andi", "slti", "sltiu", "addiw"]
SHIFT_RI = [("slli", 63), ("srli", 63), ("srai", 63), ("slliw", 31), ("srliw", 31), ("sraiw", 31)]
MULDIV = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu",
          "mulw", "divw", "divuw", "remw", "remuw"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
FP_OPS = ["fadd.d", "fsub.d", "fmul.d", "fmin.d", "fmax.d", "fsgnj.d", "fsgnjx.d"]


def instruction(rng, label_count):
    kind = rng.choices(
        ["alu", "imm", "shift", "muldiv", "load", "store", "branch", "compressed", "fp", "lui"],
        [20, 15, 6, 8, 14, 10, 6, 12, 5, 4])[0]
    rd = rng.choice(REGISTERS)
    rs1 = rng.choice(REGISTERS)
    rs2 = rng.choice(REGISTERS)
    if kind == "alu":
        return [f"{rng.choice(ALU_RR)} {rd}, {rs1}, {rs2}"]
    if kind == "imm":
        return [f"{rng.choice(ALU_RI)} {rd}, {rs1}, {rng.randint(-2048, 2047)}"]
    if kind == "shift":
        name, top = rng.choice(SHIFT_RI)
        return [f"{name} {rd}, {rs1}, {rng.randint(0, top)}"]
    if kind == "muldiv":
        return [f"{rng.choice(MULDIV)} {rd}, {rs1}, {rs2}"]
    if kind == "load":
        name, size = rng.choice(LOADS)
        return [f"{name} {rd}, {rng.randrange(0, DATA_BYTES, size)}({BASE})"]
    if kind == "store":
        name, size = rng.choice(STORES)
        return [f"{name} {rs2}, {rng.randrange(0, DATA_BYTES, size)}({BASE})"]
    if kind == "branch":
        label = f"skip{label_count[0]}"
        label_count[0] += 1
        body = [f"{rng.choice(BRANCHES)} {rs1}, {rs2}, {label}"]
        for _ in range(rng.randint(1, 3)):
            body += instruction_simple(rng)
        return body + [f"{label}:"]
    if kind == "compressed":
        a = rng.choice(COMPRESSIBLE)
        b = rng.choice(COMPRESSIBLE)
        return [rng.choice([f"c.addi {a}, {rng.randint(1, 31)}", f"c.add {a}, {b}", f"c.sub {a}, {b}",
                            f"c.xor {a}, {b}", f"c.and {a}, {b}", f"c.mv {a}, {b}",
                            f"c.slli {a}, {rng.randint(1, 63)}", f"c.srai {a}, {rng.randint(1, 63)}",
                            f"c.li {a}, {rng.randint(-32, 31)}", f"c.addw {a}, {b}"])]
    if kind == "fp":
        f1, f2, f3 = (f"f{rng.randint(0, 7)}" for _ in range(3))
        return [f"fmv.d.x {f2}, {rs1}", f"{rng.choice(FP_OPS)} {f1}, {f2}, {f3}", f"fmv.x.d {rd}, {f1}"]
    return [f"lui {rd}, {rng.randint(0, 0xfffff)}"]


def instruction_simple(rng):
    rd = rng.choice(REGISTERS)
    rs1 = rng.choice(REGISTERS)
    rs2 = rng.choice(REGISTERS)
    return [rng.choice([f"add {rd}, {rs1}, {rs2}", f"addi {rd}, {rs1}, {rng.randint(-100, 100)}",
                        f"ld {rd}, {rng.randrange(0, DATA_BYTES, 8)}({BASE})",
                        f"mul {rd}, {rs1}, {rs2}"])]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=3000)
    parser.add_argument("output")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lines = [f"# Random program, seed {args.seed}", '#include "lib.h"', "", "  .text", "  .globl main",
             "main:", "  addi sp, sp, -16", "  sd ra, 0(sp)", f"  la {BASE}, random_data"]
    for register in REGISTERS:
        lines.append(f"  li {register}, {rng.getrandbits(64) - (1 << 63)}")
    for n in range(8):
        lines.append(f"  fmv.d.x f{n}, {rng.choice(REGISTERS)}")
    label_count = [0]
    for _ in range(args.count):
        lines += [f"  {text}" if not text.endswith(":") else text
                  for text in instruction(rng, label_count)]
    lines += ["  ld ra, 0(sp)", "  addi sp, sp, 16", "  li a0, 0", "  ret", "", "  .data", "  .align 6",
              "random_data:"]
    for _ in range(DATA_BYTES // 8):
        lines.append(f"  .dword 0x{rng.getrandbits(64):016x}")
    with open(args.output, "w") as output:
        output.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
