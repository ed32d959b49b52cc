#!/usr/bin/env python3
"""Random firmware streams of device loads beside loads that hit, miss, fail or trap, and stores.

Each case is a firmware routine entered through dbtswuint. It sets up its base
registers, runs a stream of random bundles and stores its result registers to
the case's record. The shared exception handler appends cause, tval and PC to
the record and goes on at the bundle after the one that trapped. The model
here predicts every bundle's outcome, the records and the device reads in bus
order, and the run is checked against all three. With --consumers most
bundles also hold MD and FP operations, which together with the ALU
operations and the store data read the bundle's own loads, and some device
loads answer with an error.
"""
import argparse
import math
import random
import struct

DEVICE_BASE = 0x4000_0000
COUNTER = 0x28
SCRATCH = (0x100, 0x108, 0x110, 0x118)

# Lines that answer with a bus error, and lines that every access misses by
# being misaligned, all in reach of one base register. The error ranges are
# given to the bench in dv/tests.mk.
ERROR_BASE = 0x80A0_0800
SLVERR = (0x80A0_0400, 0x80A0_05FF)
DECERR = (0x80A0_0600, 0x80A0_07FF)
MISALIGNED = (0x80A0_0800, 0x80A0_0BFF)

# Device addresses that answer with an error: a range of the bench's device
# window that dv/tests.mk maps to SLVERR or DECERR, and addresses below the
# window, which decode to nothing
DEVICE_ERRORS = ((0x4000_0700, 0x4000_07FF), (0x3FFF_F800, 0x3FFF_FFFF))
DEVICE_WINDOW = 0x1000

HANDLER = 0x8038_0000
CASE_BASE = 0x8038_0400
CASE_STRIDE = 0x400
HIT_WORDS = 64
STORE_WORDS = 32

CAUSE_MISALIGNED = 4
CAUSE_ACCESS = 5
CAUSE_ILLEGAL = 33
UINT_SOFTWARE = 4

# Firmware registers. The handler uses x60 to x63 only.
R_RECORD, R_DEVICE, R_HIT, R_COLD, R_ERROR, R_STORE = range(32, 38)
R_CONSTANTS = (38, 39)
RESULTS = tuple(range(40, 57))
R_UINT_CAUSE, R_EXCEPTIONS, R_TAKEN = 57, 58, 59
R_TEMP = 61
BASE_OF = {"device": R_DEVICE, "device_store": R_DEVICE, "device_error": R_DEVICE, "hit": R_HIT, "cold": R_COLD,
           "error": R_ERROR, "misaligned": R_ERROR, "store": R_STORE}
DEVICE_LOADS = ("device", "device_error")

# FP registers are keyed FP_KEY + number in the model
FP_KEY = 100
FP_RESULTS = tuple(FP_KEY + number for number in range(40, 48))

# Record layout, the same as struct record in the program
RECORD_BYTES = 512
EXCEPTIONS_OFFSET = 192
EXCEPTION_SLOTS = 8
FP_OFFSET = EXCEPTIONS_OFFSET + 32 * EXCEPTION_SLOTS

LOADS = {"lb": (1, True), "lbu": (1, False), "lh": (2, True), "lhu": (2, False), "lw": (4, True),
         "lwu": (4, False), "ld": (8, True)}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}
FP_LOADS = {"flw": (4, False), "fld": (8, False)}
FP_STORES = {"fsw": 4, "fsd": 8}
LOAD_FORMS = {**LOADS, **FP_LOADS}
STORE_SIZES = {**STORES, **FP_STORES}
ALU_REG = ("add", "sub", "xor", "or", "and", "sll", "srl", "sra", "slt", "sltu", "addw", "subw")
ALU_IMM = ("addi", "xori", "ori", "andi", "slli", "srli", "srai")

KINDS = ("none", "device", "hit", "cold", "error", "misaligned", "store", "device_store")
WEIGHTS = (1, 3, 2, 2, 2, 1, 1.5, 1.5)
# LS1 beside a device load in LS0
LS1_WEIGHTS = (1, 2, 2, 3, 3, 2, 1, 1)

# Consumer mode: LS1 beside a device load in LS0, and the kinds of the other bundles
CONSUMER_LS1 = ("none", "hit", "cold", "error", "misaligned", "store", "device_store", "device", "device_error")
CONSUMER_LS1_WEIGHTS = (1, 2, 4, 2, 1.5, 1.5, 1, 0.5, 0.5)
CONSUMER_KINDS = KINDS + ("device_error",)
CONSUMER_WEIGHTS = WEIGHTS + (1,)
MD_OPS = ("mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu", "mulw", "divw", "divuw", "remw", "remuw")
FP_ARITH = ("fadd.d", "fsub.d", "fmul.d", "fdiv.d")
CANONICAL_NAN = 0x7FF8_0000_0000_0000

MASK = (1 << 64) - 1


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def fits12(value):
    return -2048 <= value <= 2047


def extract(word, offset, size, signed):
    value = (word >> (8 * offset)) & ((1 << (8 * size)) - 1)
    return sext(value, 8 * size) & MASK if signed else value


def alu(name, a, b):
    shift = b & 63
    results = {
        "add": lambda: a + b, "addi": lambda: a + b, "sub": lambda: a - b,
        "xor": lambda: a ^ b, "xori": lambda: a ^ b, "or": lambda: a | b, "ori": lambda: a | b,
        "and": lambda: a & b, "andi": lambda: a & b,
        "sll": lambda: a << shift, "slli": lambda: a << shift,
        "srl": lambda: a >> shift, "srli": lambda: a >> shift,
        "sra": lambda: sext(a, 64) >> shift, "srai": lambda: sext(a, 64) >> shift,
        "slt": lambda: int(sext(a, 64) < sext(b, 64)), "sltu": lambda: int(a < b),
        "addw": lambda: sext(a + b, 32), "subw": lambda: sext(a - b, 32),
    }
    return results[name]() & MASK


def divide(a, b):
    """Quotient rounded towards zero."""
    quotient = abs(a) // abs(b)
    return -quotient if (a < 0) != (b < 0) else quotient


def muldiv(name, a, b):
    word = name.endswith("w")
    if word:
        signed_a, signed_b = sext(a, 32), sext(b, 32)
        unsigned_a, unsigned_b = a & 0xFFFF_FFFF, b & 0xFFFF_FFFF
        lowest = -(1 << 31)
    else:
        signed_a, signed_b = sext(a, 64), sext(b, 64)
        unsigned_a, unsigned_b = a, b
        lowest = -(1 << 63)
    base = name[:-1] if word else name
    overflow = signed_a == lowest and signed_b == -1
    if base == "mul":
        result = a * b
    elif base == "mulh":
        result = (signed_a * signed_b) >> 64
    elif base == "mulhsu":
        result = (signed_a * b) >> 64
    elif base == "mulhu":
        result = (a * b) >> 64
    elif base == "div":
        result = -1 if signed_b == 0 else signed_a if overflow else divide(signed_a, signed_b)
    elif base == "divu":
        result = -1 if unsigned_b == 0 else unsigned_a // unsigned_b
    elif base == "rem":
        result = signed_a if signed_b == 0 else 0 if overflow else signed_a - signed_b * divide(signed_a, signed_b)
    else:
        result = unsigned_a if unsigned_b == 0 else unsigned_a % unsigned_b
    return (sext(result, 32) if word else result) & MASK


def double_of(bits):
    return struct.unpack("<d", struct.pack("<Q", bits & MASK))[0]


def bits_of(value):
    return CANONICAL_NAN if math.isnan(value) else struct.unpack("<Q", struct.pack("<d", value))[0]


def fp(name, a, b):
    """FP operations of the consumer mode, rounding to nearest even (frm is 0)."""
    if name == "fmv.x.d":
        return a
    if name == "fmv.x.s":
        return sext(a, 32) & MASK
    if name == "fcvt.d.l":
        return bits_of(float(sext(a, 64)))
    if name == "fcvt.d.lu":
        return bits_of(float(a))
    x, y = double_of(a), double_of(b)
    if name == "fadd.d":
        return bits_of(x + y)
    if name == "fsub.d":
        return bits_of(x - y)
    if name == "fmul.d":
        return bits_of(x * y)
    if y == 0:
        return CANONICAL_NAN if x == 0 or math.isnan(x) else bits_of(math.copysign(math.inf, x) * math.copysign(1, y))
    return bits_of(x / y)


def register_name(register):
    return f"f{register - FP_KEY}" if register >= FP_KEY else f"x{register}"


def words_of(line):
    """Words of one micro-op as the translator encodes it."""
    parts = line.replace(",", " ").split()
    if parts[1] == "la":
        return 2
    if parts[1] == "li":
        return 1 if fits12(sext(int(parts[3], 0), 32)) else 2
    return 1


class Access:
    def __init__(self, kind, slot):
        self.kind = kind
        self.slot = slot
        self.store = kind in ("store", "device_store")
        self.mnemonic = None
        self.size = 0
        self.signed = False
        self.fp = False
        self.native = True
        self.offset = 0          # from the base register
        self.address = None      # absolute, where the generator knows it
        self.area_offset = 0     # byte in the hit, cold or store area
        self.register = None     # destination or store data

    def text(self):
        suffix = ".n" if self.native else ""
        return (f"ls{self.slot} {self.mnemonic}{suffix} {register_name(self.register)}, "
                f"{self.offset}(x{BASE_OF[self.kind]})")

    def fault(self):
        if self.kind == "misaligned":
            return CAUSE_MISALIGNED, self.address
        if self.kind in ("error", "device_error"):
            return CAUSE_ACCESS, self.address
        return None


class Bundle:
    def __init__(self, number):
        self.number = number
        self.accesses = []
        self.alus = []           # (slot, name, rd, rs1, rs2, imm), rs2 None for the immediate forms
        self.others = []         # MD and FP: (slot, name, rd, rs1, rs2), rs2 None with one source
        self.address = None
        self.outcome = None      # (cause, tval) of its firmware exception

    def lines(self):
        lines = [access.text() for access in self.accesses]
        for slot, name, rd, rs1, rs2, imm in self.alus:
            lines.append(f"alu{slot} {name} x{rd}, x{rs1}, {imm if rs2 is None else f'x{rs2}'}")
        for slot, name, rd, rs1, rs2 in self.others:
            sources = [rs1] if rs2 is None else [rs1, rs2]
            lines.append(f"{slot} {name} " + ", ".join(register_name(r) for r in [rd] + sources))
        return lines

    def words(self):
        return 1 + len(self.accesses) + len(self.alus) + len(self.others)

    def describe(self):
        kinds = {access.slot: access.kind for access in self.accesses}
        text = f"{kinds.get(0, 'none')}, {kinds.get(1, 'none')}"
        if self.outcome:
            return f"{text}: cause {self.outcome[0]} tval {self.outcome[1]:#x}"
        return f"{text}: retires"


class Case:
    def __init__(self, number, cold_start):
        self.number = number
        self.base = CASE_BASE + number * CASE_STRIDE
        self.cold_start = cold_start
        self.cold_lines = 0
        self.prologue = []
        self.stream = []
        self.epilogue = []
        self.registers = []
        self.fp_registers = []
        self.exceptions = []


class Generator:
    def __init__(self, seed, cases, results_later=False, consumers=False):
        self.rng = random.Random(seed)
        self.seed = seed
        self.results_later = results_later
        self.consumers = consumers
        self.options = (f"--seed {seed}" + (" --device-results-later" if results_later else "")
                        + (" --consumers" if consumers else ""))
        self.case_count = cases
        self.hit = [self.rng.getrandbits(64) for _ in range(HIT_WORDS)]
        self.cold = []
        self.store_initial = [self.rng.getrandbits(64) for _ in range(STORE_WORDS)]
        self.store = bytearray(b"".join(word.to_bytes(8, "little") for word in self.store_initial))
        self.scratch_initial = {offset: self.rng.getrandbits(64) for offset in SCRATCH}
        self.scratch = dict(self.scratch_initial)
        self.counter = 0
        self.reads = []          # (address, where)
        self.cases = []
        self.retired = 0

    # Accesses of one slot
    def access(self, kind, slot, case, mnemonics=None):
        rng = self.rng
        access = Access(kind, slot)
        if kind == "device":
            register = rng.choice((COUNTER,) + SCRATCH)
            access.mnemonic = rng.choice(mnemonics or ("ld", "ld", "ld", "lw", "lwu"))
            access.size, access.signed = LOAD_FORMS[access.mnemonic]
            access.offset = register + (rng.choice((0, 4)) if access.size == 4 else 0)
            access.address = DEVICE_BASE + access.offset
        elif kind == "device_store":
            access.mnemonic = rng.choice(mnemonics or ("sd", "sd", "sd", "sw"))
            access.size = STORE_SIZES[access.mnemonic]
            access.offset = rng.choice(SCRATCH) + (rng.choice((0, 4)) if access.size == 4 else 0)
            access.address = DEVICE_BASE + access.offset
        elif kind == "device_error":
            access.mnemonic = rng.choice(mnemonics or sorted(LOADS))
            access.size, access.signed = LOAD_FORMS[access.mnemonic]
            low, high = rng.choice(DEVICE_ERRORS)
            access.address = low + access.size * rng.randrange((high + 1 - low) // access.size)
            access.offset = access.address - DEVICE_BASE
        elif kind == "misaligned":
            access.mnemonic = rng.choice(("lh", "lhu", "lw", "lwu", "ld"))
            access.size, access.signed = LOADS[access.mnemonic]
            access.native = rng.random() < 0.5
            inner = rng.choice([byte for byte in range(1, 64 - access.size) if byte % access.size])
            access.address = MISALIGNED[0] + 64 * rng.randrange(16) + inner
            access.offset = access.address - ERROR_BASE
        elif kind == "store":
            access.mnemonic = rng.choice(mnemonics or sorted(STORES))
            access.size = STORE_SIZES[access.mnemonic]
            access.native = rng.random() < 0.5
            access.area_offset = access.size * rng.randrange(8 * STORE_WORDS // access.size)
            access.offset = access.area_offset
        else:
            access.mnemonic = rng.choice(mnemonics or sorted(LOADS))
            access.size, access.signed = LOAD_FORMS[access.mnemonic]
            access.native = rng.random() < 0.5
            inner = access.size * rng.randrange(64 // access.size)
            if kind == "hit":
                access.area_offset = 64 * rng.randrange(HIT_WORDS // 8) + inner
                access.offset = access.area_offset
            elif kind == "cold":
                # A line of its own, never touched before
                access.offset = 64 * case.cold_lines + inner
                access.area_offset = case.cold_start + access.offset
                case.cold_lines += 1
            else:
                low, high = rng.choice((SLVERR, DECERR))
                access.address = low + 64 * rng.randrange((high + 1 - low) // 64) + inner
                access.offset = access.address - ERROR_BASE
        assert fits12(access.offset)
        access.fp = access.mnemonic in FP_LOADS or access.mnemonic in FP_STORES
        return access

    def load_value(self, access, where):
        if access.kind == "device":
            register = access.offset & ~7
            if register == COUNTER:
                word = self.counter
                self.counter += 1
            else:
                word = self.scratch[register]
            self.reads.append((access.address, where))
            value = extract(word, access.offset & 7, access.size, access.signed)
        else:
            if access.kind == "hit":
                word = self.hit[access.area_offset // 8]
            else:
                word = self.cold[access.area_offset // 8]
            value = extract(word, access.area_offset & 7, access.size, access.signed)
        if access.mnemonic == "flw":
            # NaN-boxed in the 64-bit FP register
            value |= 0xFFFF_FFFF_0000_0000
        return value

    def store_value(self, access, value):
        data = (value & ((1 << (8 * access.size)) - 1)).to_bytes(access.size, "little")
        if access.kind == "device_store":
            register = access.offset & ~7
            word = bytearray(self.scratch[register].to_bytes(8, "little"))
            word[access.offset & 7:(access.offset & 7) + access.size] = data
            self.scratch[register] = int.from_bytes(word, "little")
        else:
            self.store[access.area_offset:access.area_offset + access.size] = data

    # Stream bundles
    def pick_kinds(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.35:
            return "device", rng.choices(KINDS, LS1_WEIGHTS)[0]
        if draw < 0.45:
            return rng.choice(("error", "misaligned", "cold")), "device"
        return rng.choices(KINDS, WEIGHTS)[0], rng.choices(KINDS, WEIGHTS)[0]

    def random_bundle(self, case, free, known):
        rng = self.rng
        bundle = Bundle(len(case.stream))
        kinds = self.pick_kinds()
        loads = {}
        for slot, kind in enumerate(kinds):
            if kind == "none":
                continue
            access = self.access(kind, slot, case)
            if not access.store:
                access.register = free.pop(0)
                loads[slot] = access.register
            bundle.accesses.append(access)
        readable = dict(loads)
        if self.results_later and "device" in kinds:
            readable = {}

        # ALU slots read earlier results and this bundle's loads
        alu_results = []
        for slot in (0, 1):
            if rng.random() >= 0.45 or not free:
                continue
            sources = sorted(known) + sorted(readable.values())
            rd = free.pop(0)
            if rng.random() < 0.5:
                bundle.alus.append((slot, rng.choice(ALU_REG), rd, rng.choice(sources), rng.choice(sources), None))
            else:
                name = rng.choice(ALU_IMM)
                imm = rng.randrange(64) if name in ("slli", "srli", "srai") else rng.randint(-2048, 2047)
                bundle.alus.append((slot, name, rd, rng.choice(sources), None, imm))
            alu_results.append(rd)

        # Store data from earlier results. A store in LS1 may also take the
        # LS0 load and the ALU results of its own bundle.
        for access in bundle.accesses:
            if access.store:
                choices = sorted(known)
                if access.slot == 1:
                    choices += [readable[0]] if 0 in readable else []
                    choices += alu_results
                access.register = rng.choice(choices)
        return bundle, set(loads.values()) | set(alu_results)

    # Consumer mode bundles
    def consumer_kinds(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.3:
            return "device", rng.choices(CONSUMER_LS1, CONSUMER_LS1_WEIGHTS)[0]
        if draw < 0.5:
            return rng.choice(("cold", "cold", "hit", "error", "misaligned")), rng.choice(DEVICE_LOADS + ("device",))
        if draw < 0.6:
            return "device_error", rng.choice(("none", "hit", "cold", "cold", "error", "misaligned", "store"))
        if draw < 0.75:
            return rng.choice(("store", "device_store")), "device"
        return tuple(rng.choices(CONSUMER_KINDS, CONSUMER_WEIGHTS, k=2))

    def consumer_bundle(self, case, free, free_fp, known, known_fp):
        """Bundles whose ALU, MD and FP operations and store data read the bundle's own loads."""
        rng = self.rng
        bundle = Bundle(len(case.stream))
        kinds = self.consumer_kinds()
        accesses = {}
        for slot, kind in enumerate(kinds):
            if kind in ("none", "store", "device_store"):
                continue
            use_fp = kind in ("device", "device_error", "hit", "cold") and free_fp and rng.random() < 0.3
            access = self.access(kind, slot, case, ("fld", "fld", "flw") if use_fp else None)
            access.register = (free_fp if use_fp else free).pop(0)
            accesses[slot] = access
        loads = {slot: access.register for slot, access in accesses.items()}
        int_loads = sorted(r for r in loads.values() if r < FP_KEY)
        fp_loads = sorted(r for r in loads.values() if r >= FP_KEY)

        # Store data: mostly the other slot's load, whichever slot the store is in
        data_of = {}
        for slot, kind in enumerate(kinds):
            if kind not in ("store", "device_store"):
                continue
            other = loads.get(1 - slot)
            if other is not None and rng.random() < 0.7:
                data_of[slot] = other
            elif known_fp and rng.random() < 0.15:
                data_of[slot] = rng.choice(sorted(known_fp))
            else:
                data_of[slot] = None
            use_fp = data_of[slot] is not None and data_of[slot] >= FP_KEY
            accesses[slot] = self.access(kind, slot, case, ("fsd", "fsw") if use_fp else None)

        def int_source():
            if int_loads and rng.random() < 0.75:
                return rng.choice(int_loads)
            return rng.choice(sorted(known) + int_loads)

        def fp_source():
            if fp_loads and rng.random() < 0.75:
                return rng.choice(fp_loads)
            return rng.choice(sorted(known_fp) + fp_loads)

        written, written_fp = set(int_loads), set(fp_loads)
        alu_results = []
        for slot in (0, 1):
            if rng.random() >= 0.7 or not free:
                continue
            rd = free.pop(0)
            if rng.random() < 0.5:
                bundle.alus.append((slot, rng.choice(ALU_REG), rd, int_source(), int_source(), None))
            else:
                name = rng.choice(ALU_IMM)
                imm = rng.randrange(64) if name in ("slli", "srli", "srai") else rng.randint(-2048, 2047)
                bundle.alus.append((slot, name, rd, int_source(), None, imm))
            alu_results.append(rd)
        written |= set(alu_results)

        if free and rng.random() < 0.6:
            rd = free.pop(0)
            bundle.others.append(("md", rng.choice(MD_OPS), rd, int_source(), int_source()))
            written.add(rd)

        divides = 0
        for slot in ("fp0", "fp1"):
            if rng.random() >= 0.6:
                continue
            choices = []
            if free and (fp_loads or known_fp):
                choices += ["fmv.x.d", "fmv.x.s"]
            if free_fp:
                choices += ["fcvt.d.l", "fcvt.d.lu"]
                if fp_loads or known_fp:
                    choices += [name for name in FP_ARITH if name != "fdiv.d" or not divides]
            if not choices:
                continue
            name = rng.choice(choices)
            if name.startswith("fmv"):
                rd = free.pop(0)
                bundle.others.append((slot, name, rd, fp_source(), None))
                written.add(rd)
            elif name.startswith("fcvt"):
                rd = free_fp.pop(0)
                bundle.others.append((slot, name, rd, int_source(), None))
                written_fp.add(rd)
            else:
                rd = free_fp.pop(0)
                divides += name == "fdiv.d"
                bundle.others.append((slot, name, rd, fp_source(), fp_source()))
                written_fp.add(rd)

        for slot, register in data_of.items():
            if register is None:
                register = rng.choice(alu_results) if alu_results and rng.random() < 0.5 else rng.choice(sorted(known))
            accesses[slot].register = register
        bundle.accesses = [accesses[slot] for slot in sorted(accesses)]
        return bundle, written, written_fp

    def resolve(self, bundle, registers):
        """The bundle's outcome under the memory ordering rules. A bundle that retires updates the model."""
        slots = {access.slot: access for access in bundle.accesses}
        ls0, ls1 = slots.get(0), slots.get(1)
        where = f"bundle {bundle.address:#x}"
        # A device error is known only from the read's response, so it comes last
        fault = ls0.fault() if ls0 and ls0.kind != "device_error" else None
        if fault is None and ls0 and ls1 and ls0.kind in DEVICE_LOADS and ls1.kind in DEVICE_LOADS:
            # A bundle reads one device: LS1 makes it illegal and neither is read
            fault = (CAUSE_ILLEGAL, ls1.address)
        if (fault is None and ls0 and ls1 and ls0.kind == "device_store" and ls1.kind == "device"
                and ls0.address < ls1.address + ls1.size and ls1.address < ls0.address + ls0.size):
            # An LS1 load over the LS0 store of its bundle is illegal at the load's address
            fault = (CAUSE_ILLEGAL, ls1.address)
        if fault is None and ls1 and ls1.kind != "device_error":
            fault = ls1.fault()
        for access in (ls0, ls1):
            if fault is None and access and access.kind == "device_error":
                self.reads.append((access.address, f"{where} ls{access.slot}, error"))
                fault = access.fault()
        if fault:
            # Discarded whole: no register or store, and a device load beside
            # the faulting access is never read
            bundle.outcome = fault
            return
        self.retired += 1

        # Loads, then the ALU, MD and FP operations that read them, then the
        # stores, whose data sees the loads and ALU results of the bundle
        values = {}
        for access in (ls0, ls1):
            if access and not access.store:
                values[access.register] = self.load_value(access, f"{where} ls{access.slot}")
        seen = dict(registers)
        seen.update(values)
        for _, name, rd, rs1, rs2, imm in bundle.alus:
            values[rd] = alu(name, seen[rs1], imm & MASK if rs2 is None else seen[rs2])
        later = {}
        for _, name, rd, rs1, rs2 in bundle.others:
            second = 0 if rs2 is None else seen[rs2]
            later[rd] = muldiv(name, seen[rs1], second) if name in MD_OPS else fp(name, seen[rs1], second)
        data = dict(registers)
        data.update(values)
        for access in (ls0, ls1):
            if access and access.store:
                self.store_value(access, data[access.register])
        registers.update(values)
        registers.update(later)

    # Cases
    def setup(self, case, poison, constants, full):
        prologue = [[f"alu0 csrrs x{R_RECORD}, 0x7e3, x0"], [f"alu0 csrrs x{R_UINT_CAUSE}, 0x7e2, x0"]]
        if full:
            prologue += [
                [f"alu0 la x{R_DEVICE}, {DEVICE_BASE:#x}", f"alu1 la x{R_HIT}, hit_area"],
                [f"alu0 la x{R_COLD}, cold_area", f"alu1 la x{R_ERROR}, {ERROR_BASE:#x}"],
                [f"alu0 la x{R_STORE}, store_area", f"alu1 li x{R_TEMP}, {case.cold_start}"],
                [f"alu0 add x{R_COLD}, x{R_COLD}, x{R_TEMP}",
                 f"alu1 addi x{R_EXCEPTIONS}, x{R_RECORD}, {EXCEPTIONS_OFFSET}"],
                [f"alu0 li x{R_CONSTANTS[0]}, {constants[0]}", f"alu1 li x{R_CONSTANTS[1]}, {constants[1]}"],
            ]
        else:
            prologue.append([f"alu0 la x{R_DEVICE}, {DEVICE_BASE:#x}",
                             f"alu1 addi x{R_EXCEPTIONS}, x{R_RECORD}, {EXCEPTIONS_OFFSET}"])
        setups = [(R_TAKEN, 0)] + list(zip(RESULTS, poison))
        for index in range(0, len(setups), 2):
            prologue.append([f"alu{slot} li x{r}, {v}" for slot, (r, v) in enumerate(setups[index:index + 2])])
        # FP results start as the first integer poison values
        pairs = list(zip(FP_RESULTS, RESULTS)) if self.consumers else []
        for index in range(0, len(pairs), 2):
            prologue.append([f"fp{slot} fcvt.d.l {register_name(f)}, x{r}"
                             for slot, (f, r) in enumerate(pairs[index:index + 2])])
        case.prologue = prologue

        stored = list(RESULTS) + [R_UINT_CAUSE, R_TAKEN]
        for index in range(0, len(stored), 2):
            case.epilogue.append([f"ls{slot} sd.n x{r}, {8 * (index + slot)}(x{R_RECORD})"
                                  for slot, r in enumerate(stored[index:index + 2])])
        stored = list(FP_RESULTS) if self.consumers else []
        for index in range(0, len(stored), 2):
            case.epilogue.append([f"ls{slot} fsd.n {register_name(f)}, {FP_OFFSET + 8 * (index + slot)}(x{R_RECORD})"
                                  for slot, f in enumerate(stored[index:index + 2])])
        case.epilogue.append(["alu0 uint_return"])

    def run_case(self, case, registers):
        address = case.base + 4 * sum(1 + sum(words_of(op) for op in ops) for ops in case.prologue)
        for bundle in case.stream:
            bundle.address = address
            address += 4 * bundle.words()
            self.resolve(bundle, registers)
            if bundle.outcome:
                case.exceptions.append((bundle.outcome[0], bundle.outcome[1], bundle.address))
        assert len(case.exceptions) <= EXCEPTION_SLOTS
        assert address + 4 * sum(1 + len(ops) for ops in case.epilogue) <= case.base + CASE_STRIDE
        case.registers = [registers[r] for r in RESULTS]
        case.fp_registers = [registers[f] for f in FP_RESULTS] if self.consumers else []

    def random_case(self, number):
        rng = self.rng
        case = Case(number, 8 * len(self.cold))
        constants = [sext(rng.getrandbits(32), 32) for _ in R_CONSTANTS]
        poison = [((number * 37 + k * 101) % 4000) - 2000 for k in range(len(RESULTS))]
        self.setup(case, poison, constants, True)
        registers = {r: value & MASK for r, value in zip(R_CONSTANTS + RESULTS, constants + poison)}
        free = list(RESULTS)
        known = set(R_CONSTANTS)
        if self.consumers:
            registers.update({f: bits_of(float(value)) for f, value in zip(FP_RESULTS, poison)})
            free_fp = list(FP_RESULTS)
            known_fp = set()
            for _ in range(rng.randint(2, 6)):
                if len(free) < 3:
                    break
                bundle, written, written_fp = self.consumer_bundle(case, free, free_fp, known, known_fp)
                case.stream.append(bundle)
                known |= written
                known_fp |= written_fp
        for _ in range(0 if self.consumers else rng.randint(2, 6)):
            if len(free) < 4:
                break
            bundle, written = self.random_bundle(case, free, known)
            case.stream.append(bundle)
            known |= written
        self.cold += [rng.getrandbits(64) for _ in range(8 * case.cold_lines)]
        self.run_case(case, registers)
        return case

    def readback_case(self, number):
        """Every device register once, one load a bundle, so that the last stores are read too."""
        case = Case(number, 0)
        poison = [((number * 37 + k * 101) % 4000) - 2000 for k in range(len(RESULTS))]
        self.setup(case, poison, None, False)
        registers = {r: value & MASK for r, value in zip(RESULTS, poison)}
        registers.update({f: bits_of(float(value)) for f, value in zip(FP_RESULTS, poison)})
        for register, result in zip(SCRATCH + (COUNTER,), RESULTS):
            bundle = Bundle(len(case.stream))
            access = Access("device", 0)
            access.mnemonic, access.size, access.signed = "ld", 8, True
            access.offset = register
            access.address = DEVICE_BASE + register
            access.register = result
            bundle.accesses.append(access)
            case.stream.append(bundle)
        self.run_case(case, registers)
        return case

    def build(self):
        for number in range(self.case_count):
            self.cases.append(self.random_case(number))
        self.cases.append(self.readback_case(self.case_count))

    # Outputs
    def nat_text(self):
        lines = [f"# Generated by device_firmware_random.py {self.options}",
                 "# Firmware exception handler: cause, tval and PC to the case's next exception",
                 "# slot, then on at the bundle after the one that trapped (its LEN field)",
                 f"routine device_firmware_exception at {HANDLER:#x}"]
        handler = [
            ["alu0 csrrs x60, 0x7e4, x0"], ["alu0 csrrs x61, 0x7e6, x0"], ["alu0 csrrs x62, 0x7e5, x0"],
            [f"alu0 slli x63, x{R_TAKEN}, 5"],
            [f"alu0 add x63, x63, x{R_EXCEPTIONS}", f"alu1 addi x{R_TAKEN}, x{R_TAKEN}, 1"],
            ["ls0 sd.n x60, 0(x63)", "ls1 sd.n x61, 8(x63)"],
            ["ls0 sd.n x62, 16(x63)", "ls1 lw.n x60, 0(x62)"],
            ["alu0 andi x60, x60, 15"], ["alu0 slli x60, x60, 2"], ["alu0 add x60, x60, x62"],
            ["alu0 jalr x0, 0(x60)"],
        ]
        for ops in handler:
            lines.append("bundle")
            lines += [f"  {op}" for op in ops]
        for case in self.cases:
            lines += ["", f"routine device_firmware_case_{case.number} at {case.base:#x}"]
            for ops in case.prologue:
                lines.append("bundle")
                lines += [f"  {op}" for op in ops]
            for bundle in case.stream:
                lines.append(f"bundle  # {bundle.address:#x} {bundle.describe()}")
                lines += [f"  {op}" for op in bundle.lines()]
            for ops in case.epilogue:
                lines.append("bundle")
                lines += [f"  {op}" for op in ops]
        return "\n".join(lines) + "\n"

    def reads_text(self):
        lines = [f"# Device reads of device_firmware_random.py {self.options}, in bus order"]
        lines += [f"{address:010x}  # {where}" for address, where in self.reads]
        return "\n".join(lines) + "\n"

    def exceptions_taken(self):
        return sum(len(case.exceptions) for case in self.cases)

    def expect_text(self, reads_path):
        # The bench counts the reads of its own device window only
        window = sum(DEVICE_BASE <= address < DEVICE_BASE + DEVICE_WINDOW for address, _ in self.reads)
        return "\n".join([
            f"--device-reads={reads_path}",
            f"--expect=^console: device_firmware_random: {len(self.cases)} cases, "
            f"{self.exceptions_taken()} firmware exceptions, 0 errors$",
            f"--expect=^lines: [0-9]+ forbidden refills, {window} device reads$",
        ]) + "\n"

    def program_text(self):
        def table(values, width=4):
            items = [f"{value:#x}ul" for value in values]
            rows = [", ".join(items[i:i + width]) for i in range(0, len(items), width)]
            return ",\n  ".join(rows)

        cold = self.cold or [0] * 8
        registers = ",\n".join(f"  {{{', '.join(f'{v:#x}ul' for v in case.registers)}}}" for case in self.cases)
        taken = ", ".join(str(len(case.exceptions)) for case in self.cases)
        exceptions = []
        for case in self.cases:
            slots = case.exceptions + [(0, 0, 0)] * (EXCEPTION_SLOTS - len(case.exceptions))
            exceptions.append("  {" + ", ".join(f"{{{c}, {t:#x}ul, {p:#x}ul}}" for c, t, p in slots) + "}")
        store = [int.from_bytes(self.store[i:i + 8], "little") for i in range(0, len(self.store), 8)]
        routines = ", ".join(f"{case.base:#x}ul" for case in self.cases)
        scratch = ", ".join(f"{{{offset:#x}, {value:#x}ul}}" for offset, value in self.scratch_initial.items())
        tail = (RECORD_BYTES - FP_OFFSET) // 8
        tail_field = f"tail[{tail}]"
        fp_define = fp_table = fp_check = ""
        if self.consumers:
            assert tail == len(FP_RESULTS)
            tail_field = "fp_registers[FP_RESULTS]"
            fp_define = f"#define FP_RESULTS {len(FP_RESULTS)}\n"
            rows = ",\n".join(f"  {{{', '.join(f'{v:#x}ul' for v in case.fp_registers)}}}" for case in self.cases)
            fp_table = f"static const uint64_t expected_fp_registers[CASES][FP_RESULTS] = {{\n{rows}\n}};\n"
            fp_check = ("    for (int r = 0; r < FP_RESULTS; r++) {\n"
                        "      compare(\"register f\", i, 40 + r, record->fp_registers[r], "
                        "expected_fp_registers[i][r]);\n"
                        "    }\n")
        return f"""// Generated by device_firmware_random.py {self.options}
#include "lib.h"
#include "native.h"

#define CSR_DBTUINTVEC 0x7c9
#define CSR_DBTFWVEC 0x7ca
#define CSR_DBTSWUINT 0x7cc
#define HANDLER {HANDLER:#x}ul
#define CASES {len(self.cases)}
#define RESULTS {len(RESULTS)}
{fp_define}#define EXCEPTION_SLOTS {EXCEPTION_SLOTS}
#define UINT_SOFTWARE {UINT_SOFTWARE}

struct record {{
  uint64_t registers[RESULTS];
  uint64_t uint_cause;
  uint64_t taken;
  uint64_t unused[{EXCEPTIONS_OFFSET // 8 - len(RESULTS) - 2}];
  uint64_t exceptions[EXCEPTION_SLOTS][4];
  uint64_t {tail_field};
}};

_Static_assert(sizeof(struct record) == {RECORD_BYTES}, "record layout");

uint64_t hit_area[{HIT_WORDS}] __attribute__((aligned(64))) = {{
  {table(self.hit)}
}};

uint64_t cold_area[{len(cold)}] __attribute__((aligned(64))) = {{
  {table(cold)}
}};

uint64_t store_area[{STORE_WORDS}] __attribute__((aligned(64))) = {{
  {table(self.store_initial)}
}};

struct record records[CASES] IN_IMAGE __attribute__((aligned(64)));

static const uint64_t routines[CASES] = {{{routines}}};
static const uint64_t scratch[][2] = {{{scratch}}};
static const uint64_t expected_registers[CASES][RESULTS] = {{
{registers}
}};
{fp_table}static const uint8_t expected_taken[CASES] = {{{taken}}};
static const uint64_t expected_exceptions[CASES][EXCEPTION_SLOTS][3] = {{
{chr(10).join(line + "," for line in exceptions)}
}};
static const uint64_t expected_store[{STORE_WORDS}] = {{
  {table(store)}
}};

static int errors;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{{
  (void)regs;
  printf_lite("guest trap cause %lx epc %lx tval %lx\\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}}

static void compare(const char *what, int index, int field, uint64_t seen, uint64_t expected)
{{
  if (seen != expected) {{
    if (errors < 40) {{
      printf_lite("case %d %s %d: %lx, expected %lx\\n", index, what, field, seen, expected);
    }}
    errors++;
  }}
}}

static void warm(void)
{{
  for (int i = 0; i < {HIT_WORDS}; i += 8) {{
    (void)((volatile uint64_t *)hit_area)[i];
  }}
}}

int main(void)
{{
  int exceptions = 0;
  native_setup();
  csr_write(CSR_DBTFWVEC, HANDLER);
  for (unsigned i = 0; i < sizeof scratch / sizeof scratch[0]; i++) {{
    dev_write(DEVICE_BASE + scratch[i][0], scratch[i][1]);
  }}
  for (int i = 0; i < CASES; i++) {{
    warm();
    csr_write(CSR_DBTUINTVEC, routines[i]);
    asm volatile ("fence" ::: "memory");
    csr_write(CSR_DBTSWUINT, (uint64_t)&records[i]);
    asm volatile ("nop\\n nop\\n fence" ::: "memory");
  }}
  native_off();

  for (int i = 0; i < CASES; i++) {{
    const struct record *record = &records[i];
    for (int r = 0; r < RESULTS; r++) {{
      compare("register x", i, 40 + r, record->registers[r], expected_registers[i][r]);
    }}
{fp_check}    compare("micro-interrupt cause", i, 0, record->uint_cause, UINT_SOFTWARE);
    compare("exceptions taken", i, 0, record->taken, expected_taken[i]);
    for (int e = 0; e < expected_taken[i] && e < EXCEPTION_SLOTS; e++) {{
      compare("exception cause", i, e, record->exceptions[e][0], expected_exceptions[i][e][0]);
      compare("exception tval", i, e, record->exceptions[e][1], expected_exceptions[i][e][1]);
      compare("exception pc", i, e, record->exceptions[e][2], expected_exceptions[i][e][2]);
    }}
    exceptions += (int)record->taken;
  }}
  for (int i = 0; i < {STORE_WORDS}; i++) {{
    compare("store area word", 0, i, store_area[i], expected_store[i]);
  }}
  printf_lite("device_firmware_random: %d cases, %d firmware exceptions, %d errors\\n", CASES, exceptions, errors);
  return errors ? 1 : 0;
}}
"""

    def summary(self):
        faulting = self.exceptions_taken()
        return (f"device_firmware_random: {self.options}, {len(self.cases)} cases, "
                f"{sum(len(c.stream) for c in self.cases)} stream bundles, {self.retired} retire, "
                f"{faulting} trap, {len(self.reads)} device reads")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("program")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--cases", type=int, default=48)
    parser.add_argument("--nat", required=True)
    parser.add_argument("--expect", required=True)
    parser.add_argument("--reads", required=True)
    parser.add_argument("--device-results-later", action="store_true",
                        help="no micro-op of a bundle with a device load reads a load result of that bundle")
    parser.add_argument("--consumers", action="store_true",
                        help="ALU, MD and FP operations and store data that read the device load of their own "
                        "bundle or a load beside it in most bundles, and device error responses")
    options = parser.parse_args()
    generator = Generator(options.seed, options.cases, options.device_results_later, options.consumers)
    generator.build()
    texts = ((options.program, generator.program_text()), (options.nat, generator.nat_text()),
             (options.reads, generator.reads_text()), (options.expect, generator.expect_text(options.reads)))
    for name, text in texts:
        with open(name, "w") as output:
            output.write(text)
    print(generator.summary())


if __name__ == "__main__":
    main()
