#!/usr/bin/env python3
"""Producer and consumer pairs swept over their distance, for the late register read."""
import argparse
import random

# Producers of t0 (integer) and ft5 (FP). Each writes a value that depends on
# a4, which moves on by 8 every case, so a stale read gives a different value.
# {r} is the destination, {a} an address in the data area, {s} and {f} free
# temporaries.
INT_PRODUCERS = {
    "alu": ([], "addi {r}, {a}, 256"),
    "load": (["sub {s}, {a}, s0", "add {s}, {s}, s1"], "ld {r}, 0({s})"),
    "mul": ([], "mul {r}, {a}, s3"),
    "div": (["slli {s}, {a}, 2"], "divu {r}, {s}, s4"),
    "fmvxd": (["fmv.d.x {f}, {a}"], "fmv.x.d {r}, {f}"),
    "fcvtld": (["fcvt.d.lu {f}, {a}"], "fcvt.lu.d {r}, {f}, rtz"),
}
FP_PRODUCERS = {
    "fmadd": (["fcvt.d.lu {f}, {a}"], "fmadd.d {r}, {f}, fs1, fs2"),
    "fld": (["sub {s}, {a}, s0", "add {s}, {s}, s9"], "fld {r}, 0({s})"),
    "fmvdx": (["sub {s}, {a}, s0", "add {s}, {s}, s9", "ld {s}, 0({s})"], "fmv.d.x {r}, {s}"),
    "fcvtdl": ([], "fcvt.d.lu {r}, {a}"),
    "fdiv": (["fcvt.d.lu {f}, {a}"], "fdiv.d {r}, {f}, fs3"),
}

# Consumers by read stage; each folds what it read into a0 (store data and
# store addresses through a load of the stored word)
INT_CONSUMERS = {
    "address": ["ld t1, 0({r})", "xor a0, a0, t1"],
    "store_address": ["sd a7, 1024({r})", "ld t1, 1024({r})", "xor a0, a0, t1"],
    "alu": ["xor t1, {r}, s5", "xor a0, a0, t1"],
    "mul": ["mul t1, {r}, s6", "xor a0, a0, t1"],
    "fmvdx": ["fmv.d.x ft1, {r}", "fmv.x.d t1, ft1", "xor a0, a0, t1"],
    "store_data": ["sd {r}, 0(a2)", "ld t1, 0(a2)", "xor a0, a0, t1"],
}
FP_CONSUMERS = {
    "fadd": ["fadd.d ft1, {r}, fs4", "fmv.x.d t1, ft1", "xor a0, a0, t1"],
    "fmadd": ["fmadd.d ft1, fs1, fs4, {r}", "fmv.x.d t1, ft1", "xor a0, a0, t1"],
    "fmvxd": ["fmv.x.d t1, {r}", "xor a0, a0, t1"],
    "store_data": ["fsd {r}, 0(a2)", "ld t1, 0(a2)", "xor a0, a0, t1"],
}

# DBT CSR setup as native.h has it for C programs; the reference has no DBT
# CSRs, so the writes are skipped where marchid is not zero
NATIVE_SETUP = """  .section .text.native_setup, "ax"
  .globl native_setup
native_setup:
  csrr t0, marchid
  bnez t0, 1f
  li t0, NATIVE_TC_BASE
  csrw 0x7c4, t0
  li t0, NATIVE_TC_MASK
  csrw 0x7c5, t0
  li t0, NATIVE_HASH_BASE
  csrw 0x7c6, t0
  li t0, NATIVE_HASH_SIZE
  csrw 0x7c7, t0
  li t0, NATIVE_BITMAP_BASE
  csrw 0x7c8, t0
  li t0, NATIVE_DBTCTRL
  csrw 0x7c0, t0
1:
  li t0, 0
  ret
  .size native_setup, .-native_setup
  .globl native_off
native_off:
  csrr t0, marchid
  bnez t0, 1f
  li t0, 1
  csrw 0x7c0, t0
1:
  li t0, 0
  ret
  .size native_off, .-native_off
  .text
""".splitlines()

# Stage whose register read port each consumer uses
PORT_STAGES = {"address": "IS", "store_address": "IS", "alu": "E3", "mul": "E3", "fmvdx": "E3", "fadd": "E3",
               "fmadd": "E3", "fmvxd": "E3", "store_data": "E4"}

FILLER = "addi a7, a7, 1"
MISS = "ld a1, {offset}(s10)"


def producer_lines(kind, destination, address, temporary, fp_temporary="fa4"):
    """Set-up lines and the producing instruction."""
    table = INT_PRODUCERS if kind in INT_PRODUCERS else FP_PRODUCERS
    setup, operation = table[kind]
    fields = {"r": destination, "a": address, "s": temporary, "f": fp_temporary}
    return [line.format(**fields) for line in setup], operation.format(**fields)


def consumer_lines(kind, floating, register):
    table = FP_CONSUMERS if floating else INT_CONSUMERS
    return [line.format(r=register) for line in table[kind]]


def table_calls(warm_calls, rounds, native, counter, step):
    """Calls of every routine in lr_table: warm_calls each first, then the
    checked rounds. Every call goes through one register jump, so the
    lookup cache holds the routines and one return site, nothing else."""

    def one_call():
        return ["  ld t1, 0(s7)", "  mv a0, s8", "  jalr t1", "  mv s8, a0"] + [f"  {line}" for line in step]

    lines = []
    if warm_calls:
        # The first call of each routine runs in guest mode and installs its
        # lookup entry; the calls after it run the translation
        lines += ["  la s7, lr_table", "1:"]
        for _ in range(warm_calls):
            lines += one_call()
        lines += ["  addi s7, s7, 8", "  la t0, lr_table_end", "  bltu s7, t0, 1b"]
    if native:
        lines += ["  .globl checked_begin", "checked_begin:", "  nop"]
    lines += [f"  li {counter}, {rounds}", "2:", "  la s7, lr_table", "3:"] + one_call()
    lines += ["  addi s7, s7, 8", "  la t0, lr_table_end", "  bltu s7, t0, 3b", f"  addi {counter}, {counter}, -1",
              f"  bnez {counter}, 2b"]
    if native:
        lines += ["  .globl checked_end", "checked_end:", "  nop", "  call native_off"]
    return lines


class Program:
    def __init__(self, options):
        self.options = options
        self.rng = random.Random(options.seed)
        self.functions = []
        self.misses = 0
        self.cases = []

    def labels(self, producer, consumer):
        """Labels in front of a case's producer and consumer, for the distance check."""
        index = len(self.cases)
        self.cases.append(f"{index} {producer} {consumer} {PORT_STAGES[consumer]}")
        return f"lr_p_{index}:", f"lr_c_{index}:"

    def miss_line(self):
        # Each load of a call gets a line of its own, so every one misses
        line = MISS.format(offset=64 * (self.misses % 32))
        self.misses += 1
        return line

    def fillers(self, count):
        body = [FILLER] * count
        if self.options.kind == "hold" and self.rng.random() < 0.7:
            body.insert(self.rng.randint(0, count), self.miss_line())
        return body

    def distance_case(self, producer, consumer, distance):
        floating = producer in FP_PRODUCERS
        register = "ft5" if floating else "t0"
        body = ["add a4, s0, a6", "add a2, s2, a6"]
        if self.options.kind == "hold" and self.rng.random() < 0.3:
            body.append(self.miss_line())
        setup, operation = producer_lines(producer, register, "a4", "a3")
        producer_label, consumer_label = self.labels(producer, consumer)
        body += setup + [producer_label, operation]
        body += self.fillers(distance)
        body += [consumer_label] + consumer_lines(consumer, floating, register)
        return body + ["addi a6, a6, 8"]

    def rewrite_case(self, first, second, consumer, distance):
        # Two writes of one register in consecutive bundles, from two
        # addresses, and a reader of the second value
        floating = first in FP_PRODUCERS
        register = "ft5" if floating else "t0"
        body = ["add a4, s0, a6", "addi a5, a4, 64", "add a2, s2, a6"]
        first_setup, first_operation = producer_lines(first, register, "a5", "a3", "fa4")
        second_setup, second_operation = producer_lines(second, register, "a4", "t2", "fa3")
        producer_label, consumer_label = self.labels(second, consumer)
        body += first_setup + second_setup + [first_operation, producer_label, second_operation]
        body += [FILLER] * distance
        body += [consumer_label] + consumer_lines(consumer, floating, register)
        return body + ["addi a6, a6, 8"]

    def files_case(self, int_first, consumer_floating, distance):
        # x5 and f5 written in one bundle: a read of one must not see the other
        body = ["add a4, s0, a6", "add a2, s2, a6"]
        producer_label, consumer_label = self.labels("fcvtdl" if consumer_floating else "alu",
                                                     "fadd" if consumer_floating else "alu")
        integer = "addi t0, a4, 256"
        floating = "fcvt.d.lu f5, a4"
        writes = [integer, floating] if int_first else [floating, integer]
        writes.insert(writes.index(floating if consumer_floating else integer), producer_label)
        body += writes + [FILLER] * distance + [consumer_label]
        if consumer_floating:
            body += consumer_lines("fadd", True, "f5") + consumer_lines("store_data", True, "f5")
        else:
            body += consumer_lines("alu", False, "t0") + consumer_lines("store_data", False, "t0")
        return body + ["addi a6, a6, 8"]

    def add_function(self, name, cases):
        self.functions.append((name, cases))

    def build(self):
        options = self.options
        distances = range(options.distances)
        if options.kind in ("distance", "hold"):
            for producer in INT_PRODUCERS:
                for consumer in INT_CONSUMERS:
                    self.add_function(f"{producer}_{consumer}",
                                      [self.distance_case(producer, consumer, d) for d in distances])
            for producer in FP_PRODUCERS:
                for consumer in FP_CONSUMERS:
                    self.add_function(f"{producer}_{consumer}",
                                      [self.distance_case(producer, consumer, d) for d in distances])
        else:
            for group, consumers in ((INT_PRODUCERS, ("address", "alu", "store_data")),
                                     (FP_PRODUCERS, ("fadd", "store_data"))):
                for first in group:
                    for second in group:
                        for consumer in consumers:
                            self.add_function(f"{first}_{second}_{consumer}",
                                              [self.rewrite_case(first, second, consumer, d) for d in distances])
            for int_first in (True, False):
                for consumer_floating in (False, True):
                    name = f"files_{'int' if int_first else 'fp'}_{'fp' if consumer_floating else 'int'}"
                    self.add_function(name, [self.files_case(int_first, consumer_floating, d) for d in distances])

    def text(self):
        options = self.options
        native = options.mode == "native"
        prefix = "xlate_lr_" if native else "lr_"
        lines = [f"# Generated by late_read.py --kind {options.kind} --mode {options.mode} --seed {options.seed}",
                 '#include "lib.h"']
        if native:
            lines += ["#define NATIVE_NO_SETUP_CODE", '#include "native.h"']
        lines += ["", "  .text", "  .globl main", "main:", "  addi sp, sp, -128"]
        lines += [f"  sd s{n}, {8 * n}(sp)" for n in range(12)] + ["  sd ra, 96(sp)"]
        lines += ["  la s0, lr_data", "  la s1, lr_pointers", "  la s2, lr_scratch", "  la s9, lr_doubles",
                  "  li s3, 1", "  li s4, 4", "  li s5, 0x5a5a5a5a5a5a5a5a", "  li s6, 0x9e3779b97f4a7c15",
                  "  li s10, 0x81000000", "  la t0, lr_constants", "  fld fs1, 0(t0)", "  fld fs2, 8(t0)",
                  "  fld fs3, 16(t0)", "  fld fs4, 24(t0)", "  li s8, 0", "  li a7, 0"]
        if native:
            lines.append("  call native_setup")
        step = ["addi s10, s10, 2047", "addi s10, s10, 1"]
        lines += table_calls(options.warm_calls if native else 0, options.rounds, native, "s11", step)
        lines += [f"  ld s{n}, {8 * n}(sp)" for n in range(12)] + ["  ld ra, 96(sp)", "  addi sp, sp, 128",
                                                                   "  li a0, 0", "  ret", ""]
        if native:
            lines += NATIVE_SETUP
        lines += ["  .balign 4096" if native else "  .balign 4", "  .globl lr_routines_begin", "lr_routines_begin:"]
        for index, (name, cases) in enumerate(self.functions):
            body = ["li a6, 0"] + [line for case in cases for line in case] + ["ret"]
            if native:
                # A translation covers one guest page, so each routine keeps to
                # its own. The entry is moved by 8 bytes a routine, because
                # page-aligned entries would all fall into one lookup set.
                shift = 8 * index
                assert shift + 4 * len(body) <= 4096, f"{name} is {4 * len(body)} bytes"
                lines += ["  .balign 4096", f"  .skip {shift}"]
            lines += [f"  .globl {prefix}{name}", f"{prefix}{name}:"] + [f"  {line}" for line in body] + [""]
        lines += ["  .globl lr_routines_end", "lr_routines_end:", "  nop", ""]
        lines += ["  .data", "  .balign 64", "lr_table:"] + [f"  .dword {prefix}{name}" for name, _ in self.functions]
        lines += ["lr_table_end:", "  .balign 64", "lr_constants:",
                  "  .double 1.5, 0.25, 3.0, 1.0", "  .balign 64", "lr_data:"]
        value = 0x2545F4914F6CDD1D
        for _ in range(256):
            lines.append(f"  .dword {value:#x}")
            value = (value * 6364136223846793005 + 1442695040888963407) & (2**64 - 1)
        lines += ["lr_pointers:"] + [f"  .dword lr_data + {512 + 8 * ((5 * i + 3) % 64)}" for i in range(64)]
        lines += ["lr_doubles:"] + [f"  .double {1.0 + i * 0.375 + i * i / 1024.0!r}" for i in range(64)]
        lines += ["  .balign 64", "lr_scratch:", "  .zero 2048", ""]
        return "\n".join(lines)


# Hand-laid bundles for stages that hold while a producer drains (review row
# 20). Each routine is written twice, as guest code and as native bundles, and
# the translation's state must equal the guest code's at its exit. Registers
# by number: a0 x10, a1 x11, a2 x12, a3 x13, a4 x14, a5 x15, a6 x16, a7 x17,
# t0 x5, t1 x6, t2 x7, t3 x28, t4 x29, t5 x30, s10 x26, fa0 to fa6 f10 to f16.
HELD_BASE = 0x80380000
HELD_STEP = 0x100


def held_routines():
    """(name, [bundle, ...]) with a bundle a list of (slot, native text, guest text)."""
    filler = [("alu0", "addi x7, x7, 1", "addi t2, t2, 1")]
    folds = {"t3": [("alu0", "xor x10, x10, x28", "xor a0, a0, t3")],
             "t4": [("alu0", "xor x10, x10, x29", "xor a0, a0, t4")],
             "t5": [("alu0", "xor x10, x10, x30", "xor a0, a0, t5")],
             "a7": [("alu0", "xor x10, x10, x17", "xor a0, a0, a7")],
             "t0": [("alu0", "xor x10, x10, x5", "xor a0, a0, t0")]}
    consumers = {
        "alu": [[("alu0", "add x28, x15, x14", "add t3, a5, a4")]],
        "address": [[("ls0", "ld x28, 0(x15)", "ld t3, 0(a5)")]],
        "store_data": [[("ls0", "sd x15, 0(x12)", "sd a5, 0(a2)")], [("ls0", "ld x28, 0(x12)", "ld t3, 0(a2)")]],
    }
    routines = []

    # B0 writes a5 by ALU and a6 by multiply; B2 reads the product and holds in
    # E4 for two, one or no cycles; a younger bundle reads a5
    for before in range(3):
        for after in range(3):
            for kind, consumer in consumers.items():
                bundles = [[("alu0", "add x15, x11, x14", "add a5, a1, a4"),
                            ("md", "mul x16, x14, x13", "mul a6, a4, a3")]]
                bundles += [filler] * before
                bundles += [[("alu0", "add x17, x16, x14", "add a7, a6, a4")]]
                bundles += [filler] * after + consumer + [folds["a7"], folds["t3"]]
                routines.append((f"held_mul_{kind}_{before}_{after}", bundles))

    # A missing load feeds an ALU operation of its own bundle, which holds in
    # E4, and the bundle's other operand and store data come from a bundle
    # that drains into the file meanwhile; a younger bundle reads it too
    for gap in range(4):
        bundles = [[("alu0", "add x6, x11, x14", "add t1, a1, a4")]]
        bundles += [filler] * gap
        bundles += [[("ls0", "ld x5, 0(x26)", "ld t0, 0(s10)"), ("ls1", "sd x6, 0(x12)", "sd t1, 0(a2)"),
                     ("alu0", "add x28, x5, x6", "add t3, t0, t1")]]
        bundles += [[("alu0", "add x29, x6, x14", "add t4, t1, a4")], [("ls0", "ld x30, 0(x12)", "ld t5, 0(a2)")]]
        bundles += [folds["t3"], folds["t4"], folds["t5"]]
        routines.append((f"held_miss_bundle_{gap}", bundles))

    # A missing load waits in W while younger bundles hold behind it and read,
    # at each read stage, a register that an older bundle wrote just before
    for gap in range(3):
        for after in range(3):
            bundles = [[("alu0", "add x6, x11, x14", "add t1, a1, a4")]]
            bundles += [filler] * gap
            bundles += [[("ls0", "ld x5, 0(x26)", "ld t0, 0(s10)")]]
            bundles += [filler] * after
            bundles += [[("alu0", "add x28, x6, x14", "add t3, t1, a4")], [("ls0", "ld x29, 0(x6)", "ld t4, 0(t1)")],
                        [("ls0", "sd x6, 8(x12)", "sd t1, 8(a2)")], [("ls0", "ld x30, 8(x12)", "ld t5, 8(a2)")]]
            bundles += [folds["t0"], folds["t3"], folds["t4"], folds["t5"]]
            routines.append((f"held_miss_wait_{gap}_{after}", bundles))
    # The worked example of a held read stage: B1 waits in E4 for an FMA
    # result while its ALU operand's producer, issued three or more cycles
    # before the FMA, goes through W and the write register into the file
    for gap in range(4):
        bundles = [[("fp0", "fcvt.d.lu f15, x14", "fcvt.d.lu fa5, a4")],
                   [("alu0", "add x5, x11, x14", "add t0, a1, a4")]]
        bundles += [filler] * gap
        bundles += [[("fp0", "fmadd.d f10, f15, f11, f12", "fmadd.d fa0, fa5, fa1, fa2")],
                    [("fp0", "fadd.d f16, f10, f13", "fadd.d fa6, fa0, fa3"),
                     ("alu1", "add x6, x5, x7", "add t1, t0, t2")],
                    [("fp0", "fmv.x.d x28, f16", "fmv.x.d t3, fa6")]]
        bundles += [folds["t3"], [("alu0", "xor x10, x10, x6", "xor a0, a0, t1")]]
        routines.append((f"held_fma_{gap}", bundles))
    return routines


def held_text(options):
    """Guest program and native routines of the held-stage cases."""
    routines = held_routines()
    lines = ["# Generated by late_read.py --kind held", "#define NATIVE_NO_SETUP_CODE", '#include "lib.h"',
             '#include "native.h"', "", "  .text", "  .globl main", "main:", "  addi sp, sp, -48",
             "  sd s7, 32(sp)", "  sd s8, 0(sp)", "  sd s9, 40(sp)", "  sd s10, 8(sp)", "  sd s11, 16(sp)",
             "  sd ra, 24(sp)", "  la a1, lr_data", "  la a2, lr_scratch", "  li a3, 3", "  li a4, 8",
             "  la s10, lr_miss", "  li s11, 64", "  li s8, 0", "  la t0, lr_constants", "  fld fa1, 0(t0)",
             "  fld fa2, 8(t0)", "  fld fa3, 16(t0)", "  call native_setup"]
    # a4 moves on every call, so a stale read of anything derived from it
    # differs, and every call's missing load reads a line of its own
    lines += table_calls(options.warm_calls, options.rounds, True, "s9",
                         ["add s10, s10, s11", "addi a4, a4, 8", "andi a4, a4, 248"])
    lines += ["  ld s7, 32(sp)", "  ld s8, 0(sp)", "  ld s9, 40(sp)", "  ld s10, 8(sp)", "  ld s11, 16(sp)",
              "  ld ra, 24(sp)", "  addi sp, sp, 48", "  li a0, 0", "  ret", ""]
    lines += NATIVE_SETUP
    lines += ["  .balign 4096", "  .globl lr_routines_begin", "lr_routines_begin:"]
    nat = ["# Native bundles of the held-stage cases, generated with the guest code"]
    for index, (name, bundles) in enumerate(routines):
        guest = [text for bundle in bundles for _, _, text in bundle] + ["ret"]
        # Entries 8 bytes apart in their 512-byte blocks fall into different lookup sets
        lines += ["  .balign 512", f"  .skip {8 * (index % 32)}", f"  .globl {name}", f"{name}:"]
        lines += [f"  {text}" for text in guest] + [""]
        nat += ["", f"routine {name}_native at {HELD_BASE + HELD_STEP * index:#x} entry {name}"]
        for bundle in bundles:
            nat.append("bundle")
            nat += [f"{slot} {text}" for slot, text, _ in bundle]
        nat += [f"bundle commit x1 {len(guest)}", "alu0 exit x1"]
    lines += ["  .globl lr_routines_end", "lr_routines_end:", "  nop", ""]
    lines += ["  .data", "  .balign 64", "lr_table:"] + [f"  .dword {name}" for name, _ in routines]
    lines += ["lr_table_end:", "  .balign 64", "lr_constants:", "  .double 1.5, 0.25, 1.0", "  .balign 64",
              "lr_data:"]
    lines += [f"  .dword lr_data + {8 * ((7 * i + 5) % 64)}" for i in range(64)]
    lines += ["  .balign 64", "lr_scratch:", "  .zero 256", "  .balign 64", "lr_miss:"]
    calls = len(routines) * (options.warm_calls + options.rounds)
    lines += [f"  .dword {0x0123456789ABCDEF ^ (i * 0x9E3779B97F4A7C15) & (2**64 - 1):#x}" for i in range(8 * calls)]
    lines.append("")
    return "\n".join(lines), "\n".join(nat) + "\n"


# Writes around a commit point, then a rollback in the next region (review
# row 21). Registers as for the held cases, plus a6 x16 and a5 x15, the
# address that the rollback's cause uses.
COMMIT_BASE = 0x80390000
COMMIT_CAUSES = {
    # cause: (guest lines, native bundles, rollback cause)
    "alias": (["sd a4, 0(a2)", "ld t1, 0(a3)"], [["ls0 ld.p0 x6, 0(x13)"], ["ls0 sd.c1 x14, 0(x12)"]], 32),
    "illegal": (["addi t1, a4, 5"], [["alu0 addi x6, x14, 5", "illegal"]], 33),
    "device": (["ld t1, 0(a5)"], [["ls0 ld x6, 0(x15)"]], 36),
    "fault": (["ld t1, 0(a5)"], [["ls0 ld x6, 0(x15)"]], 5),
    "miss": (["ld t1, 0(a5)"], [["ls0 ld x6, 0(x15)"]], None),
    "none": (["addi t1, a4, 5", "addi t2, t2, 1", "addi t2, t2, 1", "addi t2, t2, 1"],
             [["alu0 addi x6, x14, 5"], ["alu0 addi x7, x7, 1"], ["alu0 addi x7, x7, 1"], ["alu0 addi x7, x7, 1"]],
             None),
}
# Where the checkpointed writes sit: x5 written by the bundle before the
# commit bundle, by the commit bundle itself, or two bundles before it. The
# guest PC register x60 is written one or two bundles before the commit bundle.
COMMIT_PLACES = {
    "before": [["alu0 add x5, x11, x14", "alu1 la x60, {region}"], ["alu0 addi x16, x14, 3", "commit"]],
    "own": [["alu0 addi x16, x14, 3", "alu1 la x60, {region}"], ["alu0 add x5, x11, x14", "commit"]],
    "two": [["alu0 add x5, x11, x14", "alu1 la x60, {region}"], ["alu0 addi x7, x7, 1"],
            ["alu0 addi x16, x14, 3", "commit"]],
}
COMMIT_GUEST = {
    "before": ["add t0, a1, a4", "addi a6, a4, 3"],
    "own": ["addi a6, a4, 3", "add t0, a1, a4"],
    "two": ["add t0, a1, a4", "addi t2, t2, 1", "addi a6, a4, 3"],
}


def commit_text(options):
    """C program, native routines and the comparison's expectations of the commit cases."""
    causes = options.causes.split(",")
    routines = []
    for cause in causes:
        for place in COMMIT_PLACES:
            for gap in range(options.distances):
                routines.append((f"commit_{cause}_{place}_{gap}", cause, place, gap))
    runahead = "miss" in causes
    interrupts = "none" in causes
    guest = []
    nat = ["# Native bundles of the commit cases, generated with the guest code"]
    expect = []
    for index, (name, cause, place, gap) in enumerate(routines):
        cause_guest, cause_bundles, rollback_cause = COMMIT_CAUSES[cause]
        region = f"{name}_region"
        body_guest = ["addi t2, t2, 1"] * gap + cause_guest + ["add t3, t0, a6", "add t3, t3, t1",
                                                               "xor a0, a0, t3", "ret"]
        # Entries 8 bytes apart in their 512-byte blocks fall into different lookup sets
        guest += ["  .balign 512", f"  .skip {8 * (index % 32)}", f"  .globl {name}", f"{name}:"]
        guest += [f"  {line}" for line in COMMIT_GUEST[place]]
        guest += [f"  .globl {region}", f"{region}:"] + [f"  {line}" for line in body_guest]
        nat += ["", f"routine {name}_native at {COMMIT_BASE + 0x100 * index:#x} entry {name}"]
        for bundle in COMMIT_PLACES[place]:
            ops = [op.format(region=region) for op in bundle if op != "commit"]
            nat.append(f"bundle commit x60 {len(COMMIT_GUEST[place])}" if "commit" in bundle else "bundle")
            nat += ops
        bundles = [["alu0 addi x7, x7, 1"]] * gap + cause_bundles
        bundles += [["alu0 add x28, x5, x16"], ["alu0 add x28, x28, x6"], ["alu0 xor x10, x10, x28"]]
        for bundle in bundles:
            nat.append("bundle illegal" if "illegal" in bundle else "bundle")
            nat += [op for op in bundle if op != "illegal"]
        nat += [f"bundle commit x1 {len(body_guest)}", "alu0 exit x1"]
        if rollback_cause is not None:
            expect += ["--expect-rollback", f"{region}:{rollback_cause}"]
    if runahead:
        expect += ["--expect", "runahead: native episodes [1-9]"]
    if interrupts:
        expect += ["--expect", "rollback to 0x[0-9a-f]+ cause 3 interrupt 1"]

    names = [name for name, *_ in routines]
    lines = [f"// Generated by late_read.py --kind commit --causes {options.causes}", '#include "lib.h"',
             '#include "native.h"']
    if runahead:
        lines.append('#include "native_runahead.h"')
    lines += ["", "asm("]
    lines += [f'  "{line}\\n"' for line in ["  .section .text.translated, \\\"ax\\\"", "  .balign 4096",
                                              "  .globl lr_routines_begin", "lr_routines_begin:"] + guest
              + ["  .globl lr_routines_end", "lr_routines_end:", "  nop", "  .balign 4096", "  .text"]]
    lines += [");", ""]
    lines += [f"uint64_t {name}(uint64_t, uint64_t *, uint64_t *, uint64_t *, uint64_t, uint64_t);"
              for name in names]
    lines += ["", "typedef uint64_t (*routine_t)(uint64_t, uint64_t *, uint64_t *, uint64_t *, uint64_t, uint64_t);",
              f"static routine_t const routines[{len(names)}] = {{"]
    lines += [f"  {name}," for name in names] + ["};", ""]
    lines += ["static uint64_t data[64];", "static uint64_t cells[4];", "static uint64_t interrupts;",
              "static uint64_t faults;", ""]
    # The special address: the device scratch word, an address past the
    # physical range, a line never read before, or unused
    special = {"device": "DEV_SCRATCH", "fault": "(1ul << 40) + 8", "miss": "next_line()"}
    if runahead:
        lines += ["static uint64_t line = 0x81000000;", "", "static uint64_t next_line(void)", "{",
                  "  line += 4096 + 64;", "  return line;", "}", ""]
    lines += ["uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)", "{",
              "  (void)tval;", "  (void)regs;", "  if (cause == 5) {", "    faults++;", "    return epc + 4;", "  }",
              "  if (cause == ((1ul << 63) | 3)) {", "    interrupts++;", "    dev_write(DEV_MSIP, 0);",
              "    (void)dev_read(DEV_MSIP);", "    return epc;", "  }",
              '  printf_lite("unexpected trap cause %lx epc %lx\\n", cause, epc);',
              "  exit(0x80 | (int)(cause & 0x3f));", "}", ""]
    # One call: the alias routines overlap their store and load on odd calls
    lines += ["static uint64_t call(int index, uint64_t value, uint64_t round)", "{",
              "  uint64_t *store = &cells[0];", "  uint64_t *load = (round & 1) ? &cells[0] : &cells[1];",
              "  uint64_t special = 0;"]
    for cause in causes:
        first = names.index(next(n for n in names if n.startswith(f"commit_{cause}_")))
        count = sum(1 for n in names if n.startswith(f"commit_{cause}_"))
        if cause in special:
            lines.append(f"  if (index >= {first} && index < {first + count}) special = {special[cause]};")
    lines += ["  return routines[index](value, data, store, load, 8 * (round & 31), special);", "}", ""]
    lines += ["static uint64_t run(uint64_t rounds, int timers)", "{", "  uint64_t value = 0x5555;",
              "  for (uint64_t round = 0; round < rounds; round++) {",
              f"    for (int index = 0; index < {len(names)}; index++) {{"]
    if runahead:
        lines += ["      if (timers) {", "        native_setup_runahead(1 + round % 16);", "      }"]
    if interrupts:
        lines += ["      if (timers) {", "        dev_write(DEV_DELAY, (round * 7 + index * 3) % 64);",
                  "        dev_write(DEV_DELAY_MASK, IRQ_LINE_MSI);", "      }"]
    lines += ["      value = call(index, value, round);", "    }", "  }", "  return value;", "}", ""]
    lines += ["int main(void)", "{", "  for (int i = 0; i < 64; i++) {",
              "    data[i] = 0x0101010101010101ul * (uint64_t)(i + 1);", "  }",
              "  dev_write(DEV_SCRATCH, 0x600d);"]
    if interrupts:
        # A run in guest mode gives the expected value, as the interrupts are
        # outside the reference
        lines += [f"  uint64_t guest = run({options.rounds}, 0);", "  native_setup();", "  (void)run(3, 0);",
                  "  csr_set(mie, 1 << 3);", "  csr_set(mstatus, MSTATUS_MIE);",
                  f"  uint64_t translated = run({options.rounds}, 1);", "  csr_clear(mstatus, MSTATUS_MIE);", "  native_off();",
                  '  printf_lite("late_read_commit %lx %lx interrupts %ld\\n", guest, translated, interrupts);',
                  "  return guest == translated && interrupts > 10 ? 0 : 1;", "}", ""]
    else:
        lines += ["  native_setup();", "  (void)run(3, 0);", f"  uint64_t value = run({options.rounds}, 1);",
                  "  native_off();", '  printf_lite("late_read_commit %lx faults %ld\\n", value, faults);',
                  "  return 0;", "}", ""]
    return "\n".join(lines), "\n".join(nat) + "\n", "\n".join(expect) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--kind", choices=("distance", "rewrite", "hold", "held", "commit"), default="distance")
    parser.add_argument("--mode", choices=("guest", "native"), default="guest")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--distances", type=int, default=16, help="filler counts 0 to N-1")
    parser.add_argument("--rounds", type=int, default=2)
    parser.add_argument("--warm-calls", type=int, default=4)
    parser.add_argument("--nat", help="native routines of --kind held and commit")
    parser.add_argument("--cases", help="case list for the distance check: index, producer, consumer, port stage")
    parser.add_argument("--causes", default="alias,illegal,device,fault",
                        help="rollback causes of --kind commit: alias illegal device fault miss none")
    parser.add_argument("--expect", help="comparison options of --kind commit")
    options = parser.parse_args()
    if options.kind == "commit":
        program_text, nat_text, expect_text = commit_text(options)
        for name, text in ((options.output, program_text), (options.nat, nat_text), (options.expect, expect_text)):
            with open(name, "w") as output:
                output.write(text)
        return
    if options.kind == "held":
        program_text, nat_text = held_text(options)
        with open(options.output, "w") as output:
            output.write(program_text)
        with open(options.nat, "w") as output:
            output.write(nat_text)
        return
    program = Program(options)
    program.build()
    with open(options.output, "w") as output:
        output.write(program.text())
    if options.cases:
        with open(options.cases, "w") as output:
            output.write("\n".join(program.cases) + "\n")


if __name__ == "__main__":
    main()
