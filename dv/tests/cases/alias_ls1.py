#!/usr/bin/env python3
"""Checking stores in LS0 beside every kind of LS1 access, for the alias table."""
import argparse

SIZES = {"b": 1, "h": 2, "w": 4, "d": 8}

# LS1 beside the checking store: guest instruction after the load, and its
# micro-op. "same" writes the doubleword of the checking store, "store" and
# "load" another doubleword.
LS1_KINDS = {
    "same": ("sd a6, 0(a3)", "ls1 sd x16, 0(x13)"),
    "store": ("sd a6, 0(a3)", "ls1 sd x16, 0(x13)"),
    "load": ("ld a4, 0(a3)", "ls1 ld x14, 0(x13)"),
    "none": (None, None),
}

ROUTINE_BASE = 0x80380000
ROUTINE_STRIDE = 0x80

# Registers of every routine: a0 x10 store address, a1 x11 load address,
# a2 x12 loaded value, a3 x13 LS1 address, a4 x14 LS1 loaded value, a5 x15
# store data, a6 x16 LS1 store data, a7 x17 counter


class Routine:
    def __init__(self, name, guest, bundles, calls):
        self.name = name
        self.guest = guest
        self.bundles = bundles
        self.calls = calls


def pair_routine(index, size, load, kind, name=None):
    """The checking store and the LS1 access in one bundle, the protected load one bundle ahead."""
    name = name or f"alias_ls1_s{size}_l{load}_{kind}"
    store_bytes = SIZES[size]
    entry = index % 16
    ls1_guest, ls1_op = LS1_KINDS[kind]
    guest = [f"s{size} a5, 0(a0)", f"l{load} a2, 0(a1)"] + ([ls1_guest] if ls1_guest else [])
    last = [f"ls0 s{size}.c{1 << entry:#x} x15, 0(x10)"] + ([ls1_op] if ls1_op else []) + ["alu0 exit x1"]
    bundles = [("", [f"ls0 l{load}.p{entry} x12, 0(x11)"]),
               (f"commit x1 {len(guest) + 1}", last)]

    # (store offset, load offset, LS1 offset) from the target doubleword; the
    # second doubleword takes accesses that must not overlap
    ls1 = 0 if kind == "same" else 16
    calls = []
    slots = 8 // store_bytes
    for slot in range(slots):
        offset = slot * store_bytes
        if load == "d":
            calls.append((offset, 0, ls1))
        else:
            calls.append((offset, offset, ls1))
            calls.append((offset, ((slot + 1) % slots) * store_bytes if slots > 1 else 8, ls1))
    if load == "d":
        calls.append((0, 8, ls1))
    return Routine(name, guest, bundles, calls)


def stale_routine(index, kind, distance):
    """An LS1 access to the target doubleword, then the checking store with LS1 empty distance bundles later."""
    name = f"alias_ls1_stale_{kind}_{distance}"
    entry = index % 16
    fillers = distance - 1 if kind == "load" else distance - 2
    guest = ["ld a4, 0(a3)" if kind == "load" else "sd a6, 0(a3)"] + ["addi a7, a7, 1"] * fillers \
        + ["sb a5, 0(a0)", "lb a2, 0(a1)"]
    protected = f"ls0 lb.p{entry} x12, 0(x11)"
    if kind == "load":
        bundles = [("", [protected, "ls1 ld x14, 0(x13)"])]
    else:
        bundles = [("", ["ls1 sd x16, 0(x13)"]), ("", [protected])]
    bundles += [("", ["alu0 addi x17, x17, 1"])] * fillers
    bundles.append((f"commit x1 {len(guest) + 1}", [f"ls0 sb.c{1 << entry:#x} x15, 0(x10)", "alu0 exit x1"]))
    calls = [(offset, offset, 0) for offset in range(8)] + [(0, 8, 0), (5, 3, 0)]
    return Routine(name, guest, bundles, calls)


def routines(kind):
    result = []
    if kind == "pairs":
        for size in SIZES:
            for load in sorted({size, "d"}):
                for ls1 in LS1_KINDS:
                    result.append(pair_routine(len(result), size, load, ls1))
    else:
        result.append(pair_routine(0, "b", "b", "none", "alias_ls1_entry"))
        for distance in (1, 2, 3, 4, 6):
            result.append(stale_routine(len(result), "load", distance))
        for distance in (2, 3, 4, 6):
            result.append(stale_routine(len(result), "store", distance))
    return result


def program_text(kind, items, preludes):
    guest = []
    for routine in items:
        guest.append(f'  ".globl {routine.name}\\n"\n  "{routine.name}:\\n"')
        guest += [f'  "  {line}\\n"' for line in routine.guest]
        guest.append('  "  ret\\n"')
    # The lookup cache holds fewer entries than there are routines, so each
    # routine is warmed again before its calls in every round
    calls = []
    for round_ in range(2):
        for number, routine in enumerate(items):
            calls.append(f"  WARM({routine.name});")
            for store, load, ls1 in routine.calls:
                value = 0x0123456789ABCD00 + ((number * 16 + store * 2 + load + round_ * 64) & 0xFF) | 0x80
                calls.append(f"  sum += CASE({routine.name}, {store}, {load}, {ls1}, {value:#x}ul);")
    if preludes:
        # An LS1 access from guest mode right before the lookup hit: the
        # second of a pair of loads, and an atomic behind a load
        first = items[0].name
        calls.append(f"  WARM({first});")
        for store in range(8):
            calls.append(f"  sum += CASE_AFTER({first}, \"ld t1, 8(%[target])\\n  ld t2, 0(%[target])\", "
                         f"{store}, {store}, 0x5a5a5a5a5a5a5aa5ul);")
            calls.append(f"  sum += CASE_AFTER({first}, \"ld t1, 8(%[target])\\n  amoor.d t2, zero, (%[target])\", "
                         f"{store}, {store}, 0xa5a5a5a5a5a5a5a5ul);")
    return f"""// Generated by alias_ls1.py --kind {kind}
#include "lib.h"
#include "native.h"

asm(
  "  .section .text.translated, \\"ax\\"\\n"
  "  .balign 4096\\n"
{chr(10).join(guest)}
  "  .balign 4096\\n"
  "  .text\\n");

static uint64_t area[4] __attribute__((aligned(32)));
static uint64_t counter;

#define CALL(name, prelude, store, load, ls1, value)                           \\
  ({{                                                                           \\
    register uint64_t a0_ asm("a0") = (uint64_t)area + 8 + (store);            \\
    register uint64_t a1_ asm("a1") = (uint64_t)area + 8 + (load);             \\
    register uint64_t a2_ asm("a2");                                           \\
    register uint64_t a3_ asm("a3") = (uint64_t)area + 8 + (ls1);              \\
    register uint64_t a4_ asm("a4") = 0;                                       \\
    register uint64_t a5_ asm("a5") = (value);                                 \\
    register uint64_t a6_ asm("a6") = ~(value) ^ 0xff00000000000000ul;         \\
    register uint64_t a7_ asm("a7") = counter;                                 \\
    asm volatile (prelude "\\n  call " #name                                   \\
                  : "=r"(a2_), "+r"(a4_), "+r"(a7_)                             \\
                  : "r"(a0_), "r"(a1_), "r"(a3_), "r"(a5_), "r"(a6_),          \\
                    [target] "r"((uint64_t)area + 8)                            \\
                  : "ra", "t1", "t2", "memory");                                \\
    counter = a7_ + 1;                                                         \\
    for (volatile int wait_ = 0; wait_ < 60; wait_++) {{                        \\
    }}                                                                         \\
    a2_ * 3 + a4_ + a7_;                                                       \\
  }})

#define CASE(name, store, load, ls1, value) CALL(name, "", store, load, ls1, value)
#define CASE_AFTER(name, prelude, store, load, value) CALL(name, prelude, store, load, 0, value)

// The first call of a routine misses in the lookup and runs in guest mode;
// the pause leaves time for its refill
#define WARM(name)                                                             \\
  do {{                                                                         \\
    sum += CASE(name, 0, 8, 16, 0x4444444444444444ul);                         \\
    for (volatile int wait_ = 0; wait_ < 100; wait_++) {{                       \\
    }}                                                                         \\
  }} while (0)

int main(void)
{{
  uint64_t sum = 0;
  for (int i = 0; i < 4; i++) {{
    area[i] = 0x1111111111111111ul * (uint64_t)(i + 1);
  }}
  native_setup();
{chr(10).join(calls)}
  native_off();
  printf_lite("{kind}: sum %lx area %lx %lx %lx\\n", sum, area[1], area[2], area[3]);
  return 0;
}}
"""


def nat_text(items):
    lines = ["# Translations of the generated alias routines: the protected load is",
             "# hoisted above the checking store, whose bundle also holds the LS1 access"]
    for number, routine in enumerate(items):
        lines.append("")
        lines.append(f"routine {routine.name}_native at {ROUTINE_BASE + number * ROUTINE_STRIDE:#x} "
                     f"entry {routine.name}")
        for attributes, ops in routine.bundles:
            lines.append(f"bundle {attributes}".rstrip())
            lines += ops
    return "\n".join(lines) + "\n"


def expect_text(items):
    # Every routine has an overlapping call, and a call without overlap commits
    lines = [f"--expect-rollback={routine.name}:32" for routine in items]
    lines.append(f"--min-native-commits={len(items)}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("program")
    parser.add_argument("--kind", choices=("pairs", "stale"), required=True)
    parser.add_argument("--nat", required=True)
    parser.add_argument("--expect", required=True)
    options = parser.parse_args()
    items = routines(options.kind)
    texts = ((options.program, program_text(options.kind, items, options.kind == "stale")),
             (options.nat, nat_text(items)), (options.expect, expect_text(items)))
    for name, text in texts:
        with open(name, "w") as output:
            output.write(text)


if __name__ == "__main__":
    main()
