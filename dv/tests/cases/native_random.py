#!/usr/bin/env python3
"""Write a random program of short translated blocks and its translator options.

Each block is straight-line RV64G code (ALU, multiply and divide, loads and
stores into a 512-byte buffer, FP moves and double arithmetic) that ends in a
return. The main loop calls the blocks through a table in an order that
depends on the running value. A few bundles of the translations are made
illegal. With --interrupts the program also runs with random machine software
interrupts and compares the result with a run in guest mode.
"""
import argparse
import random

INT_REGS = ["a0", "a2", "a3", "a4", "a5", "a6", "a7", "t0", "t1", "t2", "t3", "t4", "t5", "t6"]
FP_REGS = [f"ft{i}" for i in range(12)]
ALU_REG = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
           "addw", "subw", "sllw", "srlw", "sraw"]
ALU_IMM = ["addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"]
SHIFT_IMM = ["slli", "srli", "srai"]
SHIFT_IMM_W = ["slliw", "srliw", "sraiw"]
MD = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu", "mulw", "divw", "divuw", "remw", "remuw"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]


def instruction(rng, defined, defined_fp, window=512):
    """One instruction that reads only registers the block has written (or a0, a1)."""
    choice = rng.random()
    rd = rng.choice(INT_REGS)
    rs1 = rng.choice(sorted(defined) + ["zero"])
    rs2 = rng.choice(sorted(defined) + ["zero"])
    if choice >= 0.89 and not defined_fp:
        choice = 0.0
        fd = rng.choice(FP_REGS)
        defined_fp.add(fd)
        return f"fmv.d.x {fd}, {rs1}"
    if choice < 0.30:
        defined.add(rd)
        return f"{rng.choice(ALU_REG)} {rd}, {rs1}, {rs2}"
    if choice < 0.89 and not (0.76 <= choice):
        defined.add(rd)
    if choice < 0.45:
        return f"{rng.choice(ALU_IMM)} {rd}, {rs1}, {rng.randint(-2048, 2047)}"
    if choice < 0.52:
        if rng.random() < 0.5:
            return f"{rng.choice(SHIFT_IMM)} {rd}, {rs1}, {rng.randint(0, 63)}"
        return f"{rng.choice(SHIFT_IMM_W)} {rd}, {rs1}, {rng.randint(0, 31)}"
    if choice < 0.55:
        return f"lui {rd}, {rng.randint(0, 0xFFFFF)}"
    if choice < 0.63:
        return f"{rng.choice(MD)} {rd}, {rs1}, {rs2}"
    if choice < 0.76:
        name, size = rng.choice(LOADS)
        return f"{name} {rd}, {size * rng.randint(0, window // size - 1)}(a1)"
    if choice < 0.89:
        name, size = rng.choice(STORES)
        return f"{name} {rs2}, {size * rng.randint(0, window // size - 1)}(a1)"
    fd = rng.choice(FP_REGS)
    fs1 = rng.choice(sorted(defined_fp))
    fs2 = rng.choice(sorted(defined_fp))
    kind = rng.random()
    if kind < 0.4:
        defined.add(rd)
        return f"fmv.x.d {rd}, {fs1}"
    if kind >= 0.9:
        return f"fsd {fs1}, {8 * rng.randint(0, 63)}(a1)"
    defined_fp.add(fd)
    if kind < 0.5:
        return f"fmv.d.x {fd}, {rs1}"
    if kind < 0.55:
        return f"fsgnjx.d {fd}, {fs1}, {fs2}"
    if kind < 0.7:
        return f"fadd.d {fd}, {fs1}, {fs2}, rne"
    if kind < 0.8:
        return f"fmul.d {fd}, {fs1}, {fs2}, rne"
    return f"fld {fd}, {8 * rng.randint(0, 63)}(a1)"


ALIAS_WINDOW = 32


def alias_access(rng, defined, store):
    names = STORES if store else LOADS
    name, size = rng.choice(names)
    offset = size * rng.randint(0, ALIAS_WINDOW // size - 1)
    if store:
        return f"{name} {rng.choice(sorted(defined))}, {offset}(a1)", None
    rd = rng.choice(INT_REGS)
    return f"{name} {rd}, {offset}(a1)", rd


def alias_group(rng, defined):
    """A store, then a load that the translation hoists above it, then a store,
    a load or an ALU operation that can share the store's bundle."""
    store, _ = alias_access(rng, defined, True)
    data = store.split()[1].rstrip(",")
    load, rd = alias_access(rng, defined, False)
    while rd == data:
        load, rd = alias_access(rng, defined, False)
    group = [store, load]
    defined.add(rd)
    third = rng.random()
    if third < 0.45:
        group.append(alias_access(rng, defined, True)[0])
    elif third < 0.8:
        access, target = alias_access(rng, defined, False)
        group.append(access)
        defined.add(target)
    else:
        target = rng.choice(INT_REGS)
        group.append(f"addi {target}, {rng.choice(sorted(defined))}, {rng.randint(-64, 64)}")
        defined.add(target)
    return group


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=24)
    parser.add_argument("--calls", type=int, default=160)
    parser.add_argument("--interrupts", action="store_true")
    parser.add_argument("--alias", action="store_true",
                        help="accesses within 32 bytes and store, load, access groups, translated with "
                        "the loads hoisted as protected loads")
    parser.add_argument("program")
    parser.add_argument("options")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    blocks = []
    options = []
    for index in range(args.blocks):
        length = rng.randint(4, 24)
        defined = {"a0"}
        defined_fp = set()
        if args.alias:
            body = []
            while len(body) < length:
                if rng.random() < 0.4:
                    body += alias_group(rng, defined)
                else:
                    body.append(instruction(rng, defined, defined_fp, ALIAS_WINDOW))
        else:
            body = [instruction(rng, defined, defined_fp) for _ in range(length)]
        lines = "".join(f'"  {line}\\n"\n' for line in body)
        blocks.append(f'"  .globl xlate_random_{index}\\n"\n"xlate_random_{index}:\\n"\n{lines}"  ret\\n"\n')
        if rng.random() < 0.2:
            options.append(f"--illegal=xlate_random_{index}={rng.choice([1, 2, -1])}")
    if args.alias:
        options += ["--hoist-loads", "--same-bundle"]
    declarations = "\n".join(f"uint64_t xlate_random_{i}(uint64_t a, uint64_t *b);" for i in range(args.blocks))
    table = ", ".join(f"xlate_random_{i}" for i in range(args.blocks))
    interrupt_setup = ""
    interrupt_handler = ""
    if args.interrupts:
        interrupt_handler = """
  if (cause == ((1ul << 63) | 3)) {
    interrupts++;
    dev_write(DEV_MSIP, 0);
    (void)dev_read(DEV_MSIP);
    return epc;
  }"""
    main_body = """  uint64_t value = run();
  printf_lite("native_random %lx\\n", value);
  return 0;"""
    if args.interrupts:
        main_body = """  uint64_t guest;
  uint64_t translated;
  native_off();
  guest = run();
  native_setup();
  dev_write(DEV_RANDOM_MASK, 1);
  csr_set(mie, 1 << 3);
  csr_set(mstatus, MSTATUS_MIE);
  translated = run();
  csr_clear(mstatus, MSTATUS_MIE);
  dev_write(DEV_RANDOM_MASK, 0);
  dev_write(DEV_MSIP, 0);
  printf_lite("native_random %lx %lx interrupts %ld\\n", guest, translated, interrupts);
  return guest == translated && interrupts > 5 ? 0 : 1;"""

    flags = (" --interrupts" if args.interrupts else "") + (" --alias" if args.alias else "")
    text = f"""// Generated by native_random.py --seed {args.seed}{flags}
#include "lib.h"
#include "native.h"

{declarations}

typedef uint64_t (*block_t)(uint64_t, uint64_t *);
static block_t const blocks[{args.blocks}] = {{{table}}};
static uint64_t buffer[64] __attribute__((aligned(64)));
static volatile uint64_t interrupts;

asm(
"  .text\\n"
"  .option norvc\\n"
{"".join(blocks)});

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{{
  (void)tval;
  (void)regs;{interrupt_handler}
  printf_lite("unexpected trap cause %lx epc %lx\\n", cause, epc);
  exit(0x80 | (int)(cause & 0x3f));
}}

static uint64_t run(void)
{{
  uint64_t value = {rng.getrandbits(63)}ull;
  for (int i = 0; i < 64; i++) {{
    buffer[i] = 0x9e3779b97f4a7c15ull * (uint64_t)(i + 1);
  }}
  for (int i = 0; i < {args.calls}; i++) {{
    value = blocks[(value ^ (value >> 17) ^ (uint64_t)i) % {args.blocks}](value, buffer);
  }}
  for (int i = 0; i < 64; i++) {{
    value += buffer[i] * (uint64_t)(2 * i + 1);
  }}
  return value;
}}

int main(void)
{{
  native_setup();
{main_body}
}}
"""
    with open(args.program, "w") as program:
        program.write(text)
    with open(args.options, "w") as file:
        file.write("\n".join(options) + "\n")


if __name__ == "__main__":
    main()
