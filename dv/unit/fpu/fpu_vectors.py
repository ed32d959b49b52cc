#!/usr/bin/env python3
"""Write FPU test vectors with expected results and flags from Berkeley SoftFloat.

Each line holds, in hex: op fmt src_fmt rm frm int_unsigned int_long a b c
result flags. frm is 8 where the vector does not depend on it.
"""

import argparse
import random

import softfloatpy as sf

# fp_op_e
FP_ADD, FP_SUB, FP_MUL, FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD = range(7)
FP_DIV, FP_SQRT, FP_SGNJ, FP_SGNJN, FP_SGNJX, FP_MIN, FP_MAX = range(7, 14)
FP_CVT_FF, FP_CVT_IF, FP_CVT_FI, FP_MV_XF, FP_MV_FX = range(14, 19)
FP_EQ, FP_LT, FP_LE, FP_CLASS = range(19, 23)

FMT_S, FMT_D = 0, 1
FRM_ANY = 8

ROUNDING = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
            sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]

ROUNDED_OPS = {FP_ADD, FP_SUB, FP_MUL, FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD,
               FP_DIV, FP_SQRT, FP_CVT_IF, FP_CVT_FI}

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
BOX = 0xFFFFFFFF00000000
CANONICAL = {FMT_S: 0x7FC00000, FMT_D: 0x7FF8000000000000}
SIGN = {FMT_S: 1 << 31, FMT_D: 1 << 63}

# Directed values
CORNERS_S = [
    0x00000000, 0x80000000,                      # zeros
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,  # subnormal min, max
    0x00800000, 0x80800000, 0x00800001, 0x00FFFFFF,  # min normal and above
    0x7F7FFFFF, 0xFF7FFFFF, 0x7F7FFFFE, 0x7EFFFFFF,  # max normal and below
    0x3F800000, 0xBF800000, 0x3F800001, 0x3FFFFFFF,  # around one
    0x40000000, 0x40400000, 0x3F000000, 0xBFC00000,
    0x33800000, 0x33800001, 0x337FFFFF, 0xB3800000,  # half an ulp of one
    0x0C000000, 0x1F800000, 0x5F800000, 0x60000000,  # products that underflow or overflow
    0x7F800000, 0xFF800000,                      # infinities
    0x7FC00000, 0xFFC00000, 0x7FC12345,          # quiet NaNs
    0x7F800001, 0xFFA00000, 0x7FBFFFFF,          # signalling NaNs
    0x4F000000, 0xCF000000, 0x4F800000, 0x5F000000, 0xDF000000,  # 2^31, 2^32, 2^63
    0x4EFFFFFF, 0xCF000001, 0x3EFFFFFF, 0x3FC00000, 0x40200000, 0xC0200000,
]

CORNERS_D = [
    0x0000000000000000, 0x8000000000000000,
    0x0000000000000001, 0x8000000000000001, 0x000FFFFFFFFFFFFF, 0x800FFFFFFFFFFFFF,
    0x0010000000000000, 0x8010000000000000, 0x0010000000000001, 0x001FFFFFFFFFFFFF,
    0x7FEFFFFFFFFFFFFF, 0xFFEFFFFFFFFFFFFF, 0x7FEFFFFFFFFFFFFE, 0x7FDFFFFFFFFFFFFF,
    0x3FF0000000000000, 0xBFF0000000000000, 0x3FF0000000000001, 0x3FFFFFFFFFFFFFFF,
    0x4000000000000000, 0x4008000000000000, 0x3FE0000000000000, 0xBFF8000000000000,
    0x3CA0000000000000, 0x3CA0000000000001, 0x3C9FFFFFFFFFFFFF, 0xBCA0000000000000,
    0x0180000000000000, 0x1FF0000000000000, 0x5FF0000000000000, 0x7FE0000000000000,
    0x7FF0000000000000, 0xFFF0000000000000,
    0x7FF8000000000000, 0xFFF8000000000000, 0x7FF8000000012345,
    0x7FF0000000000001, 0xFFF4000000000000, 0x7FF7FFFFFFFFFFFF,
    0x41E0000000000000, 0xC1E0000000000000, 0x41F0000000000000,
    0x43E0000000000000, 0xC3E0000000000000, 0x43F0000000000000,
    0x41DFFFFFFFC00000, 0x41DFFFFFFFE00000, 0xC1E0000000100000, 0xC1E0000000200000,
    0x41EFFFFFFFE00000, 0x41EFFFFFFFF00000, 0x43DFFFFFFFFFFFFF, 0x43EFFFFFFFFFFFFF,
    0x3FDFFFFFFFFFFFFF, 0x3FF8000000000000, 0x4004000000000000, 0xC004000000000000,
    0x36A0000000000000, 0x3690000000000000, 0x47EFFFFFE0000000, 0x47EFFFFFF0000000,
]

INT_CORNERS = [
    0, 1, MASK64, 2, 3, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x100000000,
    0xFFFFFFFF80000000, 0xFFFFFFFF7FFFFFFF, 0x7FFFFFFFFFFFFFFF, 0x8000000000000000,
    0x8000000000000001, 0x1000001, 0x1000003, 0xFFFFFFFFFEFFFFFF, 0x20000000000001,
    0x20000000000003, 0xFFDFFFFFFFFFFFFF, 0x12345678_9ABCDEF1, 0xDEADBEEF_01000001,
]


def to_float(fmt, bits):
    if fmt == FMT_S:
        return sf.Float32.from_bytes((bits & MASK32).to_bytes(4, "big"))
    return sf.Float64.from_bytes((bits & MASK64).to_bytes(8, "big"))


def from_float(value):
    return int.from_bytes(value.to_bytes(), "big")


def unbox(fmt, reg):
    if fmt == FMT_D:
        return reg
    if reg >> 32 != MASK32:
        return CANONICAL[FMT_S]
    return reg & MASK32


def box(fmt, bits):
    return BOX | bits if fmt == FMT_S else bits


def is_nan(fmt, bits):
    if fmt == FMT_S:
        return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0
    return (bits >> 52) & 0x7FF == 0x7FF and bits & ((1 << 52) - 1) != 0


def is_snan(fmt, bits):
    if fmt == FMT_S:
        return is_nan(fmt, bits) and not bits & (1 << 22)
    return is_nan(fmt, bits) and not bits & (1 << 51)


def canonical(fmt, bits):
    return CANONICAL[fmt] if is_nan(fmt, bits) else bits


def sext32(value):
    value &= MASK32
    return value | BOX if value & (1 << 31) else value


def classify(fmt, bits):
    exp_bits, man_bits = (8, 23) if fmt == FMT_S else (11, 52)
    sign = bits >> (exp_bits + man_bits) & 1
    exp = (bits >> man_bits) & ((1 << exp_bits) - 1)
    man = bits & ((1 << man_bits) - 1)
    if exp == (1 << exp_bits) - 1:
        if man == 0:
            return 1 << 0 if sign else 1 << 7
        return 1 << 9 if man >> (man_bits - 1) else 1 << 8
    if exp == 0:
        if man == 0:
            return 1 << 3 if sign else 1 << 4
        return 1 << 2 if sign else 1 << 5
    return 1 << 1 if sign else 1 << 6


def min_max(fmt, x, y, want_max):
    flags = 16 if is_snan(fmt, x) or is_snan(fmt, y) else 0
    if is_nan(fmt, x) and is_nan(fmt, y):
        return CANONICAL[fmt], flags
    if is_nan(fmt, x):
        return y, flags
    if is_nan(fmt, y):
        return x, flags
    sign = SIGN[fmt]
    if (x | y) & ~sign & (sign - 1) == 0:
        # Both zero: -0 is below +0
        if want_max:
            return (x if not x & sign else y), flags
        return (x if x & sign else y), flags
    less = (sf.f32_lt_quiet if fmt == FMT_S else sf.f64_lt_quiet)(to_float(fmt, x), to_float(fmt, y))
    if want_max:
        return (y if less else x), flags
    return (x if less else y), flags


def evaluate(op, fmt, src_fmt, rm_effective, int_unsigned, int_long, a, b, c):
    """Return (result register value, fflags) as the RISC-V F and D extensions define them."""
    sf.set_exception_flags(0)
    sf.set_rounding_mode(ROUNDING[rm_effective])
    sign = SIGN[fmt]
    single = fmt == FMT_S
    x, y, z = unbox(fmt, a), unbox(fmt, b), unbox(fmt, c)
    fx, fy, fz = to_float(fmt, x), to_float(fmt, y), to_float(fmt, z)

    if op in (FP_ADD, FP_SUB, FP_MUL, FP_DIV, FP_SQRT):
        table = {
            FP_ADD: sf.f32_add if single else sf.f64_add,
            FP_SUB: sf.f32_sub if single else sf.f64_sub,
            FP_MUL: sf.f32_mul if single else sf.f64_mul,
            FP_DIV: sf.f32_div if single else sf.f64_div,
        }
        if op == FP_SQRT:
            value = (sf.f32_sqrt if single else sf.f64_sqrt)(fx)
        else:
            value = table[op](fx, fy)
        return box(fmt, canonical(fmt, from_float(value))), int(sf.get_exception_flags())

    if op in (FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD):
        negate_product = op in (FP_NMSUB, FP_NMADD)
        negate_addend = op in (FP_MSUB, FP_NMADD)
        mx = to_float(fmt, x ^ sign) if negate_product else fx
        mz = to_float(fmt, z ^ sign) if negate_addend else fz
        value = (sf.f32_mul_add if single else sf.f64_mul_add)(mx, fy, mz)
        return box(fmt, canonical(fmt, from_float(value))), int(sf.get_exception_flags())

    if op in (FP_SGNJ, FP_SGNJN, FP_SGNJX):
        if op == FP_SGNJ:
            new_sign = y & sign
        elif op == FP_SGNJN:
            new_sign = ~y & sign
        else:
            new_sign = (x ^ y) & sign
        return box(fmt, (x & ~sign & (sign | (sign - 1))) | new_sign), 0

    if op in (FP_MIN, FP_MAX):
        value, flags = min_max(fmt, x, y, op == FP_MAX)
        return box(fmt, value), flags

    if op in (FP_EQ, FP_LT, FP_LE):
        table = {
            FP_EQ: sf.f32_eq if single else sf.f64_eq,
            FP_LT: sf.f32_lt if single else sf.f64_lt,
            FP_LE: sf.f32_le if single else sf.f64_le,
        }
        value = table[op](fx, fy)
        return int(bool(value)), int(sf.get_exception_flags())

    if op == FP_CLASS:
        return classify(fmt, x), 0

    if op == FP_CVT_FF:
        source = unbox(src_fmt, a)
        if fmt == FMT_S:
            value = sf.f64_to_f32(to_float(FMT_D, source))
        else:
            value = sf.f32_to_f64(to_float(FMT_S, source))
        return box(fmt, canonical(fmt, from_float(value))), int(sf.get_exception_flags())

    if op == FP_CVT_IF:
        mode = ROUNDING[rm_effective]
        if single:
            convert = [[sf.f32_to_i32, sf.f32_to_i64], [sf.f32_to_ui32, sf.f32_to_ui64]]
        else:
            convert = [[sf.f64_to_i32, sf.f64_to_i64], [sf.f64_to_ui32, sf.f64_to_ui64]]
        value = convert[int_unsigned][int_long](fx, mode, True).to_int()
        flags = int(sf.get_exception_flags())
        if flags & 16:
            # Invalid: NaN and positive overflow give the largest value, negative the smallest
            width = 64 if int_long else 32
            if is_nan(fmt, x) or not x & sign:
                value = (1 << width) - 1 if int_unsigned else (1 << (width - 1)) - 1
            else:
                value = 0 if int_unsigned else -(1 << (width - 1))
        value &= MASK64
        if not int_long:
            value = sext32(value)
        return value, flags

    if op == FP_CVT_FI:
        if int_long:
            source = a
            if int_unsigned:
                value = (sf.ui64_to_f32 if single else sf.ui64_to_f64)(sf.UInt64.from_int(source))
            else:
                signed = source - (1 << 64) if source >> 63 else source
                value = (sf.i64_to_f32 if single else sf.i64_to_f64)(sf.Int64.from_int(signed))
        else:
            source = a & MASK32
            if int_unsigned:
                value = (sf.ui32_to_f32 if single else sf.ui32_to_f64)(sf.UInt32.from_int(source))
            else:
                signed = source - (1 << 32) if source >> 31 else source
                value = (sf.i32_to_f32 if single else sf.i32_to_f64)(sf.Int32.from_int(signed))
        return box(fmt, from_float(value)), int(sf.get_exception_flags())

    if op == FP_MV_XF:
        return (sext32(a) if single else a), 0

    if op == FP_MV_FX:
        return box(fmt, a & MASK32 if single else a), 0

    raise ValueError(op)


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.static = []
        self.dynamic = {mode: [] for mode in range(5)}

    def add(self, op, fmt, a, b=0, c=0, rm=0, src_fmt=None, int_unsigned=0, int_long=0, dynamic=False):
        src_fmt = fmt if src_fmt is None else src_fmt
        if op in ROUNDED_OPS or (op == FP_CVT_FF and fmt == FMT_S):
            effective = rm
            field = 7 if dynamic else rm
            frm = rm if dynamic else FRM_ANY
        else:
            # Operations that do not round ignore the field, so give them any value
            effective = 0
            field = self.rng.randrange(8)
            frm = FRM_ANY
        result, flags = evaluate(op, fmt, src_fmt, effective, int_unsigned, int_long, a, b, c)
        line = "%x %x %x %x %x %x %x %016x %016x %016x %016x %02x" % (
            op, fmt, src_fmt, field, frm, int_unsigned, int_long, a, b, c, result, flags)
        if frm == FRM_ANY:
            self.static.append(line)
        else:
            self.dynamic[frm].append(line)

    def lines(self):
        """Static vectors spread over five groups, one per frm value, in random order."""
        self.rng.shuffle(self.static)
        out = []
        share = (len(self.static) + 4) // 5
        for mode in range(5):
            group = self.static[mode * share:(mode + 1) * share] + self.dynamic[mode]
            self.rng.shuffle(group)
            out.extend(group)
        return out


def fp_reg(rng, fmt, bits, unboxed_percent=3):
    """FP register value for a format; single values are NaN-boxed except now and then."""
    if fmt == FMT_D:
        return bits
    if rng.randrange(100) < unboxed_percent:
        return (rng.getrandbits(32) & 0xFFFFFFFE) << 32 | bits
    return BOX | bits


def random_bits(rng, fmt, corners):
    """Random operand biased towards edges: corners, small and large exponents, full range."""
    kind = rng.randrange(10)
    if kind == 0:
        return rng.choice(corners)
    exp_bits, man_bits = (8, 23) if fmt == FMT_S else (11, 52)
    sign = rng.getrandbits(1)
    if kind == 1:
        exp = rng.choice([0, 1, 2, (1 << exp_bits) - 2, (1 << exp_bits) - 3, (1 << exp_bits) - 1])
    elif kind == 2:
        bias = (1 << (exp_bits - 1)) - 1
        exp = bias + rng.randrange(-4, 5)
    else:
        exp = rng.randrange(1 << exp_bits)
    man_kind = rng.randrange(4)
    if man_kind == 0:
        man = rng.choice([0, 1, (1 << man_bits) - 1, 1 << (man_bits - 1)])
    else:
        man = rng.getrandbits(man_bits)
    return sign << (exp_bits + man_bits) | exp << man_bits | man


def random_int(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return rng.choice(INT_CORNERS)
    if kind == 1:
        return rng.getrandbits(rng.randrange(1, 65))
    if kind == 2:
        return (-rng.getrandbits(rng.randrange(1, 64))) & MASK64
    return rng.getrandbits(64)


def directed(writer, rng):
    for fmt, corners in ((FMT_S, CORNERS_S), (FMT_D, CORNERS_D)):
        reg = [box(fmt, value) for value in corners]
        small = reg[::5]

        # Two-operand arithmetic on every pair: round to nearest even and one other mode
        for op in (FP_ADD, FP_SUB, FP_MUL, FP_DIV):
            for a in reg:
                for b in reg:
                    modes = [0, rng.randrange(1, 5)] if op in (FP_ADD, FP_MUL) else [rng.randrange(5)]
                    for rm in modes:
                        writer.add(op, fmt, a, b, rm=rm, dynamic=rng.randrange(8) == 0)
        for a in reg:
            for rm in range(5):
                writer.add(FP_SQRT, fmt, a, rm=rm, dynamic=rm == 1)

        # Fused forms on a fifth of the corners, all three operands
        for op in (FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD):
            for a in small:
                for b in small:
                    for c in small:
                        writer.add(op, fmt, a, b, c, rm=rng.randrange(5))

        # Min, max and compares on every pair, sign injection on a fifth
        for op in (FP_MIN, FP_MAX, FP_EQ, FP_LT, FP_LE):
            for a in reg:
                for b in reg:
                    writer.add(op, fmt, a, b)
        for op in (FP_SGNJ, FP_SGNJN, FP_SGNJX):
            for a in small:
                for b in reg:
                    writer.add(op, fmt, a, b)

        # Classify and moves
        for a in reg:
            writer.add(FP_CLASS, fmt, a)
            writer.add(FP_MV_XF, fmt, a)
            writer.add(FP_MV_XF, fmt, a & MASK32 if fmt == FMT_S else a)
        for value in INT_CORNERS + corners:
            writer.add(FP_MV_FX, fmt, value)

        # Conversions to integer at the limits, every type and rounding mode
        for a in reg:
            for int_unsigned in (0, 1):
                for int_long in (0, 1):
                    for rm in range(5):
                        writer.add(FP_CVT_IF, fmt, a, rm=rm, int_unsigned=int_unsigned, int_long=int_long,
                                   dynamic=rm == 2)

        # Conversions from integer
        for value in INT_CORNERS:
            for int_unsigned in (0, 1):
                for int_long in (0, 1):
                    for rm in range(5):
                        writer.add(FP_CVT_FI, fmt, value, rm=rm, int_unsigned=int_unsigned, int_long=int_long)

    # Format conversions both ways
    for value in CORNERS_D:
        for rm in range(5):
            writer.add(FP_CVT_FF, FMT_S, value, rm=rm, src_fmt=FMT_D, dynamic=rm == 3)
    for value in CORNERS_S:
        writer.add(FP_CVT_FF, FMT_D, box(FMT_S, value), rm=rng.randrange(8), src_fmt=FMT_S)

    # Single operands that are not NaN-boxed read as the canonical NaN
    for op in (FP_ADD, FP_MUL, FP_MADD, FP_DIV, FP_SQRT, FP_SGNJ, FP_SGNJX, FP_MIN, FP_MAX,
               FP_EQ, FP_LE, FP_CLASS, FP_CVT_IF, FP_CVT_FF):
        for upper in (0x00000000, 0xFFFFFFFE, 0x7FFFFFFF, 0x12345678):
            a = upper << 32 | 0x3F800000
            b = BOX | 0x40000000
            if op == FP_CVT_FF:
                writer.add(op, FMT_D, a, src_fmt=FMT_S)
            else:
                writer.add(op, FMT_S, a, b, BOX | 0x3F800000, rm=rng.randrange(5))
                writer.add(op, FMT_S, b, a, BOX | 0x3F800000, rm=rng.randrange(5))
    writer.add(FP_MADD, FMT_S, BOX | 0x3F800000, BOX | 0x40000000, 0x3F800000)

    # Halfway cases for every rounding mode: 1 + ulp/2 with each parity of the lsb, positive and negative
    for fmt, one, half_ulp, ulp in ((FMT_S, 0x3F800000, 0x33800000, 1), (FMT_D, 0x3FF0000000000000, 0x3CA0000000000000, 1)):
        sign = SIGN[fmt]
        for base in (one, one + ulp, one + 2 * ulp, one + 3 * ulp):
            for negative in (0, sign):
                for rm in range(5):
                    writer.add(FP_ADD, fmt, box(fmt, base | negative), box(fmt, half_ulp | negative), rm=rm)
                    writer.add(FP_SUB, fmt, box(fmt, base | negative), box(fmt, half_ulp | (negative ^ sign)), rm=rm)


def random_vectors(writer, rng, count):
    ops = list(range(23))
    for _ in range(count):
        op = rng.choice(ops)
        fmt = rng.randrange(2)
        corners = CORNERS_S if fmt == FMT_S else CORNERS_D
        a = fp_reg(rng, fmt, random_bits(rng, fmt, corners))
        b = fp_reg(rng, fmt, random_bits(rng, fmt, corners))
        c = fp_reg(rng, fmt, random_bits(rng, fmt, corners))
        rm = rng.randrange(5)
        dynamic = rng.randrange(4) == 0
        if op in (FP_CVT_FI, FP_MV_FX):
            a = random_int(rng)
        if op in (FP_CVT_IF, FP_CVT_FI):
            writer.add(op, fmt, a, rm=rm, int_unsigned=rng.randrange(2), int_long=rng.randrange(2), dynamic=dynamic)
        elif op == FP_CVT_FF:
            src_fmt = 1 - fmt
            source = fp_reg(rng, src_fmt, random_bits(rng, src_fmt, CORNERS_S if src_fmt == FMT_S else CORNERS_D))
            writer.add(op, fmt, source, rm=rm, src_fmt=src_fmt, dynamic=dynamic)
        elif op == FP_MV_XF and rng.randrange(2):
            writer.add(op, fmt, rng.getrandbits(64))
        else:
            writer.add(op, fmt, a, b, c, rm=rm, dynamic=dynamic)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=20000, help="number of random vectors")
    parser.add_argument("--directed", action="store_true", help="include the directed corner vectors")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    writer = Writer(rng)
    if args.directed:
        directed(writer, rng)
    random_vectors(writer, rng, args.random)
    lines = writer.lines()
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("%s: %d vectors" % (args.output, len(lines)))


if __name__ == "__main__":
    main()
