#!/usr/bin/env python3
"""Write part vectors for the vector FP lanes with expected results and flags.

Results come from Berkeley SoftFloat (softfloatpy), element by element, as the
RISC-V V extension 1.0 defines each instruction; the reciprocal and
reciprocal square-root estimates follow the definition and the tables of the
specification's sections "Vector Floating-Point Reciprocal Square-Root
Estimate Instruction" and "Vector Floating-Point Reciprocal Estimate
Instruction". Each line holds, in hex:

  index funct6 funct3 vs1 vm sew part half frm vs2 vs1 scalar old mask body
  write data flags
"""

import argparse
import os
import random
import sys

import softfloatpy as sf

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fpu"))
from fpu_vectors import (CORNERS_D, CORNERS_S, FMT_D, FMT_S, INT_CORNERS, ROUNDING,  # noqa: E402
                         classify, from_float, is_nan, is_snan, min_max, random_bits, random_int,
                         to_float)

OPFVV, OPFVF = 0b001, 0b101
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
BOX = 0xFFFFFFFF00000000
CANONICAL = {FMT_S: 0x7FC00000, FMT_D: 0x7FF8000000000000}
SIGN = {FMT_S: 1 << 31, FMT_D: 1 << 63}
NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1
SEW_CODE = {32: 0, 64: 1, 16: 2}

# Conversions between 16-bit integers and single, the only FP work at SEW 16
SEW16_NAMES = ("vfwcvt.f.xu.v", "vfwcvt.f.x.v", "vfncvt.xu.f.w", "vfncvt.x.f.w",
               "vfncvt.rtz.xu.f.w", "vfncvt.rtz.x.f.w")

# Tables of the specification, typed in: the reciprocal table indexed by the
# seven fraction bits, the square-root table by exponent parity and six bits
REC7 = [
    127, 125, 123, 121, 119, 117, 116, 114, 112, 110, 109, 107, 105, 104, 102, 100,
    99, 97, 96, 94, 93, 91, 90, 88, 87, 85, 84, 83, 81, 80, 79, 77,
    76, 75, 74, 72, 71, 70, 69, 68, 66, 65, 64, 63, 62, 61, 60, 59,
    58, 57, 56, 55, 54, 53, 52, 51, 50, 49, 48, 47, 46, 45, 44, 43,
    42, 41, 40, 40, 39, 38, 37, 36, 35, 35, 34, 33, 32, 31, 31, 30,
    29, 28, 28, 27, 26, 25, 25, 24, 23, 23, 22, 21, 21, 20, 19, 19,
    18, 17, 17, 16, 15, 15, 14, 14, 13, 12, 12, 11, 11, 10, 9, 9,
    8, 8, 7, 7, 6, 5, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
]
RSQRT7 = [
    52, 51, 50, 48, 47, 46, 44, 43, 42, 41, 40, 39, 38, 36, 35, 34,
    33, 32, 31, 30, 30, 29, 28, 27, 26, 25, 24, 23, 23, 22, 21, 20,
    19, 19, 18, 17, 16, 16, 15, 14, 14, 13, 12, 12, 11, 10, 10, 9,
    9, 8, 7, 7, 6, 6, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
    127, 125, 123, 121, 119, 118, 116, 114, 113, 111, 109, 108, 106, 105, 103, 102,
    100, 99, 97, 96, 95, 93, 92, 91, 90, 88, 87, 86, 85, 84, 83, 82,
    80, 79, 78, 77, 76, 75, 74, 73, 72, 71, 70, 70, 69, 68, 67, 66,
    65, 64, 63, 63, 62, 61, 60, 59, 59, 58, 57, 56, 56, 55, 54, 53,
]

# Instructions: name, funct6, funct3, vs1 field, shape, operation
# shape: same, wide (2*SEW = SEW op SEW), widew (2*SEW = 2*SEW op SEW), narrow
INSTRUCTIONS = []


def instruction(name, funct6, funct3, vs1=0, shape="same", vm_fixed=None):
    INSTRUCTIONS.append(dict(name=name, funct6=funct6, funct3=funct3, vs1=vs1, shape=shape,
                             vm_fixed=vm_fixed))


for base, funct6, forms in (
        ("vfadd", 0b000000, "vv vf"), ("vfsub", 0b000010, "vv vf"), ("vfrsub", 0b100111, "vf"),
        ("vfmul", 0b100100, "vv vf"), ("vfdiv", 0b100000, "vv vf"), ("vfrdiv", 0b100001, "vf"),
        ("vfmin", 0b000100, "vv vf"), ("vfmax", 0b000110, "vv vf"),
        ("vfsgnj", 0b001000, "vv vf"), ("vfsgnjn", 0b001001, "vv vf"), ("vfsgnjx", 0b001010, "vv vf"),
        ("vmfeq", 0b011000, "vv vf"), ("vmfne", 0b011100, "vv vf"), ("vmflt", 0b011011, "vv vf"),
        ("vmfle", 0b011001, "vv vf"), ("vmfgt", 0b011101, "vf"), ("vmfge", 0b011111, "vf"),
        ("vfmacc", 0b101100, "vv vf"), ("vfnmacc", 0b101101, "vv vf"), ("vfmsac", 0b101110, "vv vf"),
        ("vfnmsac", 0b101111, "vv vf"), ("vfmadd", 0b101000, "vv vf"), ("vfnmadd", 0b101001, "vv vf"),
        ("vfmsub", 0b101010, "vv vf"), ("vfnmsub", 0b101011, "vv vf")):
    for form in forms.split():
        instruction(base + "." + form, funct6, OPFVV if form == "vv" else OPFVF)

for base, funct6, shape in (("vfwadd", 0b110000, "wide"), ("vfwsub", 0b110010, "wide"),
                            ("vfwadd.w", 0b110100, "widew"), ("vfwsub.w", 0b110110, "widew"),
                            ("vfwmul", 0b111000, "wide"), ("vfwmacc", 0b111100, "wide"),
                            ("vfwnmacc", 0b111101, "wide"), ("vfwmsac", 0b111110, "wide"),
                            ("vfwnmsac", 0b111111, "wide")):
    for form in ("vv", "vf"):
        suffix = {"wide": form, "widew": "wv" if form == "vv" else "wf"}[shape]
        name = base.replace(".w", "") + "." + suffix
        instruction(name, funct6, OPFVV if form == "vv" else OPFVF, shape=shape)

for name, vs1 in (("vfsqrt.v", 0b00000), ("vfrsqrt7.v", 0b00100), ("vfrec7.v", 0b00101),
                  ("vfclass.v", 0b10000)):
    instruction(name, 0b010011, OPFVV, vs1=vs1)

for name, vs1, shape in (
        ("vfcvt.xu.f.v", 0b00000, "same"), ("vfcvt.x.f.v", 0b00001, "same"),
        ("vfcvt.f.xu.v", 0b00010, "same"), ("vfcvt.f.x.v", 0b00011, "same"),
        ("vfcvt.rtz.xu.f.v", 0b00110, "same"), ("vfcvt.rtz.x.f.v", 0b00111, "same"),
        ("vfwcvt.xu.f.v", 0b01000, "wide"), ("vfwcvt.x.f.v", 0b01001, "wide"),
        ("vfwcvt.f.xu.v", 0b01010, "wide"), ("vfwcvt.f.x.v", 0b01011, "wide"),
        ("vfwcvt.f.f.v", 0b01100, "wide"), ("vfwcvt.rtz.xu.f.v", 0b01110, "wide"),
        ("vfwcvt.rtz.x.f.v", 0b01111, "wide"),
        ("vfncvt.xu.f.w", 0b10000, "narrow"), ("vfncvt.x.f.w", 0b10001, "narrow"),
        ("vfncvt.f.xu.w", 0b10010, "narrow"), ("vfncvt.f.x.w", 0b10011, "narrow"),
        ("vfncvt.f.f.w", 0b10100, "narrow"), ("vfncvt.rod.f.f.w", 0b10101, "narrow"),
        ("vfncvt.rtz.xu.f.w", 0b10110, "narrow"), ("vfncvt.rtz.x.f.w", 0b10111, "narrow")):
    instruction(name, 0b010010, OPFVV, vs1=vs1, shape=shape)

instruction("vfmerge.vfm", 0b010111, OPFVF, vm_fixed=0)
instruction("vfmv.v.f", 0b010111, OPFVF, vm_fixed=1)


# ---------------------------------------------------------------------------
# Element reference
# ---------------------------------------------------------------------------

def fmt_of(width):
    return FMT_S if width == 32 else FMT_D


def canonical(fmt, bits):
    return CANONICAL[fmt] if is_nan(fmt, bits) else bits


def run(function, *args):
    """Call a SoftFloat function; return the result bits and the flags it raised."""
    sf.set_exception_flags(0)
    value = function(*args)
    return value, int(sf.get_exception_flags())


def arith(name, fmt, operands):
    """Same-width and widened arithmetic on FP bit patterns of format fmt."""
    single = fmt == FMT_S
    f = [to_float(fmt, x) for x in operands]
    sign = SIGN[fmt]
    table = {
        "add": sf.f32_add if single else sf.f64_add,
        "sub": sf.f32_sub if single else sf.f64_sub,
        "mul": sf.f32_mul if single else sf.f64_mul,
        "div": sf.f32_div if single else sf.f64_div,
    }
    fma = sf.f32_mul_add if single else sf.f64_mul_add
    if name in table:
        value, flags = run(table[name], f[0], f[1])
    elif name == "sqrt":
        value, flags = run(sf.f32_sqrt if single else sf.f64_sqrt, f[0])
    else:
        # Fused forms: product x*y, addend z, with signs as named
        x, y, z = operands
        negate_product, negate_addend = {"pp": (0, 0), "np": (1, 1), "pm": (0, 1), "nm": (1, 0)}[name]
        fx = to_float(fmt, x ^ sign) if negate_product else f[0]
        fz = to_float(fmt, z ^ sign) if negate_addend else f[2]
        value, flags = run(fma, fx, f[1], fz)
    return canonical(fmt, from_float(value)), flags


def widen(bits):
    """Exact single to double; a signalling NaN comes back quiet with NV in the flags."""
    value, flags = run(sf.f32_to_f64, to_float(FMT_S, bits))
    return from_float(value), flags


def to_int(fmt, bits, width, unsigned, rm):
    if width == 16:
        # Round to a 32-bit integer; a value outside the 16-bit range is
        # invalid and saturates, and the flags of the rounding are dropped
        value, flags = to_int(fmt, bits, 32, unsigned, rm)
        signed = value - (1 << 32) if not unsigned and value >> 31 else value
        low, high = (0, 0xFFFF) if unsigned else (-0x8000, 0x7FFF)
        if signed > high:
            return high & 0xFFFF, NV
        if signed < low:
            return low & 0xFFFF, NV
        return signed & 0xFFFF, flags
    single = fmt == FMT_S
    if single:
        convert = {(32, 0): sf.f32_to_i32, (64, 0): sf.f32_to_i64, (32, 1): sf.f32_to_ui32, (64, 1): sf.f32_to_ui64}
    else:
        convert = {(32, 0): sf.f64_to_i32, (64, 0): sf.f64_to_i64, (32, 1): sf.f64_to_ui32, (64, 1): sf.f64_to_ui64}
    sf.set_exception_flags(0)
    value = convert[(width, unsigned)](to_float(fmt, bits), ROUNDING[rm], True).to_int()
    flags = int(sf.get_exception_flags())
    if flags & NV:
        if is_nan(fmt, bits) or not bits & SIGN[fmt]:
            value = (1 << width) - 1 if unsigned else (1 << (width - 1)) - 1
        else:
            value = 0 if unsigned else -(1 << (width - 1))
    return value & ((1 << width) - 1), flags


def from_int(value, in_width, unsigned, fmt):
    single = fmt == FMT_S
    value &= (1 << in_width) - 1
    if not unsigned and value >> (in_width - 1):
        value -= 1 << in_width
    table = {
        (32, 1): (sf.ui32_to_f32, sf.ui32_to_f64, sf.UInt32), (64, 1): (sf.ui64_to_f32, sf.ui64_to_f64, sf.UInt64),
        (32, 0): (sf.i32_to_f32, sf.i32_to_f64, sf.Int32), (64, 0): (sf.i64_to_f32, sf.i64_to_f64, sf.Int64),
    }
    to_single, to_double, kind = table[(max(in_width, 32), unsigned)]
    result, flags = run(to_single if single else to_double, kind.from_int(value))
    return from_float(result), flags


def estimate(bits, width, root, rm):
    """vfrsqrt7 and vfrec7 as the specification defines them."""
    exp_w, frac_w = (8, 23) if width == 32 else (11, 52)
    bias = (1 << (exp_w - 1)) - 1
    ones = (1 << exp_w) - 1
    sign = bits >> (width - 1)
    exp = (bits >> frac_w) & ones
    sig = bits & ((1 << frac_w) - 1)
    nan = CANONICAL[fmt_of(width)]
    inf = ones << frac_w
    if exp == ones and sig:
        return nan, NV if not sig >> (frac_w - 1) else 0
    if exp == 0 and sig == 0:
        return sign << (width - 1) | inf, DZ
    if root:
        if sign:
            return nan, NV
        if exp == ones:
            return 0, 0
    elif exp == ones:
        return sign << (width - 1), 0
    # Normalize: exponent 0 minus the leading zeros, significand shifted by 1 - exponent
    if exp == 0:
        zeros = frac_w - sig.bit_length()
        exp = -zeros
        sig = (sig << (1 - exp)) & ((1 << frac_w) - 1)
    if root:
        index = (exp & 1) << 6 | sig >> (frac_w - 6)
        out_exp = (3 * bias - 1 - exp) // 2
        return out_exp << frac_w | RSQRT7[index] << (frac_w - 7), 0
    out_exp = 2 * bias - 1 - exp
    out_sig = REC7[sig >> (frac_w - 7)] << (frac_w - 7)
    if out_exp > 2 * bias or out_exp < -1:
        # RUP and RTZ give the largest finite value for negatives, RDN and RTZ for positives
        largest = rm == 1 or (rm == 3 and sign) or (rm == 2 and not sign)
        value = (ones - 1) << frac_w | ((1 << frac_w) - 1) if largest else inf
        return sign << (width - 1) | value, NX | OF
    if out_exp in (0, -1):
        out_sig = ((1 << frac_w) | out_sig) >> (1 - out_exp)
        out_sig &= (1 << frac_w) - 1
        out_exp = 0
    return sign << (width - 1) | out_exp << frac_w | out_sig, 0


def element(name, sew, rm, vs2, op1, vd, mask_bit):
    """Result bits and flags of one active element; op1 is vs1[i] or the scalar."""
    base = name.split(".")[0]
    fmt = fmt_of(sew)
    wide_fmt = FMT_D
    mode = ROUNDING[rm]
    sf.set_rounding_mode(mode)
    if base in ("vfadd", "vfsub", "vfmul", "vfdiv"):
        return arith(base[2:], fmt, [vs2, op1])
    if base == "vfrsub":
        return arith("sub", fmt, [op1, vs2])
    if base == "vfrdiv":
        return arith("div", fmt, [op1, vs2])
    if base == "vfsqrt":
        return arith("sqrt", fmt, [vs2])
    fused = {"macc": "pp", "nmacc": "np", "msac": "pm", "nmsac": "nm",
             "madd": "pp", "nmadd": "np", "msub": "pm", "nmsub": "nm"}
    if base[2:] in fused:
        kind = fused[base[2:]]
        if base[2:] in ("macc", "nmacc", "msac", "nmsac"):
            return arith(kind, fmt, [op1, vs2, vd])
        return arith(kind, fmt, [op1, vd, vs2])
    if base in ("vfwadd", "vfwsub", "vfwmul") or base in ("vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac"):
        widened_vs2, flags2 = (vs2, 0) if name.endswith((".wv", ".wf")) else widen(vs2)
        widened_op1, flags1 = widen(op1)
        sf.set_rounding_mode(mode)
        if base in ("vfwadd", "vfwsub", "vfwmul"):
            result, flags = arith(base[3:], wide_fmt, [widened_vs2, widened_op1])
        else:
            kind = fused[base[3:]]
            result, flags = arith(kind, wide_fmt, [widened_op1, widened_vs2, vd])
        return result, flags | flags1 | flags2
    if base in ("vfmin", "vfmax"):
        return min_max(fmt, vs2, op1, base == "vfmax")
    if base in ("vfsgnj", "vfsgnjn", "vfsgnjx"):
        sign = SIGN[fmt]
        new = {"vfsgnj": op1 & sign, "vfsgnjn": ~op1 & sign, "vfsgnjx": (vs2 ^ op1) & sign}[base]
        return (vs2 & (sign - 1)) | new, 0
    if base.startswith("vmf"):
        single = fmt == FMT_S
        eq, lt, le = ((sf.f32_eq, sf.f32_lt, sf.f32_le) if single else (sf.f64_eq, sf.f64_lt, sf.f64_le))
        a, b = to_float(fmt, vs2), to_float(fmt, op1)
        if base == "vmfeq":
            value, flags = run(eq, a, b)
        elif base == "vmfne":
            value, flags = run(eq, a, b)
            value = not value
        elif base == "vmflt":
            value, flags = run(lt, a, b)
        elif base == "vmfle":
            value, flags = run(le, a, b)
        elif base == "vmfgt":
            value, flags = run(lt, b, a)
        else:
            value, flags = run(le, b, a)
        return int(bool(value)), flags
    if base == "vfclass":
        return classify(fmt, vs2), 0
    if base == "vfrsqrt7":
        return estimate(vs2, sew, True, rm)
    if base == "vfrec7":
        return estimate(vs2, sew, False, rm)
    if base == "vfmerge":
        return (op1 if mask_bit else vs2), 0
    if base == "vfmv":
        return op1, 0
    if base in ("vfcvt", "vfwcvt", "vfncvt"):
        parts = name.split(".")
        rtz = "rtz" in parts
        rod = "rod" in parts
        effective = 1 if (rtz or rod) else rm
        kind = [p for p in parts[1:] if p not in ("rtz", "rod")][:2]
        dest, source = kind
        if base == "vfcvt":
            in_w = out_w = sew
        elif base == "vfwcvt":
            in_w, out_w = sew, 2 * sew
        else:
            in_w, out_w = 2 * sew, sew
        if source == "f" and dest in ("x", "xu"):
            return to_int(fmt_of(in_w), vs2, out_w, dest == "xu", effective)
        if dest == "f" and source in ("x", "xu"):
            sf.set_rounding_mode(ROUNDING[effective])
            return from_int(vs2, in_w, source == "xu", fmt_of(out_w))
        # FP to FP
        if base == "vfwcvt":
            value, flags = run(sf.f32_to_f64, to_float(FMT_S, vs2))
            return canonical(FMT_D, from_float(value)), flags
        sf.set_rounding_mode(ROUNDING[effective])
        value, flags = run(sf.f64_to_f32, to_float(FMT_D, vs2))
        result = canonical(FMT_S, from_float(value))
        if rod and flags & NX:
            # Round to odd: truncate, then set the last bit when inexact
            result |= 1
        return result, flags
    raise ValueError(name)


# ---------------------------------------------------------------------------
# Part reference
# ---------------------------------------------------------------------------

def part_result(ins, sew, part, half, rm, vs2, vs1, scalar, old, mask, body, vm):
    shape = ins["shape"]
    name = ins["name"]
    vf = ins["funct3"] == OPFVF
    count = 4 if ((shape == "same" and sew == 32) or sew == 16) else 2
    data = old
    flags = 0
    compare = name.startswith("vmf")
    merge = name.startswith("vfmerge")
    for j in range(count):
        active = body >> j & 1 and (vm or mask >> j & 1 or merge)
        if not active:
            continue
        # Operand widths by shape
        narrow_index = j if shape == "same" else 2 * half + j
        if sew == 16 and shape == "wide":
            e_vs2 = vs2 >> (16 * (4 * half + j)) & 0xFFFF
            e_vs1 = e_old = 0
        elif sew == 16:
            e_vs2 = vs2 >> (32 * j) & MASK32
            e_vs1 = e_old = 0
        elif shape == "same":
            width = sew
            e_vs2 = vs2 >> (width * j) & ((1 << width) - 1)
            e_vs1 = vs1 >> (width * j) & ((1 << width) - 1)
            e_old = old >> (width * j) & ((1 << width) - 1)
        elif shape in ("wide", "widew"):
            e_vs2 = (vs2 >> (64 * j) & MASK64) if shape == "widew" else (vs2 >> (32 * narrow_index) & MASK32)
            e_vs1 = vs1 >> (32 * narrow_index) & MASK32
            e_old = old >> (64 * j) & MASK64
            if name.startswith("vfwcvt"):
                e_vs2 = vs2 >> (32 * narrow_index) & MASK32
        else:
            e_vs2 = vs2 >> (64 * j) & MASK64
            e_vs1 = 0
            e_old = 0
        if vf:
            if sew == 32:
                e_op1 = scalar & MASK32 if scalar >> 32 == MASK32 else CANONICAL[FMT_S]
            else:
                e_op1 = scalar
        else:
            e_op1 = e_vs1
        result, element_flags = element(name, sew, rm, e_vs2, e_op1, e_old, mask >> j & 1)
        flags |= element_flags
        if compare:
            bit = part * count + j
            data = data & ~(1 << bit) | (result & 1) << bit
        elif sew == 16 and shape == "wide":
            data = data & ~(MASK32 << (32 * j)) | (result & MASK32) << (32 * j)
        elif sew == 16:
            position = 4 * half + j
            data = data & ~(0xFFFF << (16 * position)) | (result & 0xFFFF) << (16 * position)
        elif shape == "same":
            width = sew
            data = data & ~(((1 << width) - 1) << (width * j)) | (result & ((1 << width) - 1)) << (width * j)
        elif shape in ("wide", "widew"):
            data = data & ~(MASK64 << (64 * j)) | (result & MASK64) << (64 * j)
        else:
            position = 2 * half + j
            data = data & ~(MASK32 << (32 * position)) | (result & MASK32) << (32 * position)
    write = int(any(body >> j & 1 for j in range(count)))
    return write, data, flags


# ---------------------------------------------------------------------------
# Operands
# ---------------------------------------------------------------------------

def fp_value(rng, width):
    return random_bits(rng, fmt_of(width), CORNERS_S if width == 32 else CORNERS_D)


def int_value(rng, width):
    value = random_int(rng)
    return value & ((1 << width) - 1)


def register(rng, width, integer=False):
    """A 128-bit register of width-bit elements, each drawn with corner bias."""
    value = 0
    for j in range(128 // width):
        element_bits = int_value(rng, width) if integer else fp_value(rng, width)
        value |= element_bits << (width * j)
    return value


def operands(rng, ins, sew):
    name = ins["name"]
    shape = ins["shape"]
    narrow_w = 32 if shape != "same" else sew
    integer_source = ".f.x" in name or ".f.xu" in name
    if sew == 16:
        if shape == "wide":
            vs2, old = register(rng, 16, integer=True), register(rng, 32)
        else:
            vs2, old = register(rng, 32), register(rng, 16, integer=True)
            if rng.randrange(2):
                # Values around the 16-bit limits
                near = [0x46FFFE00, 0x46FFFF00, 0x47000000, 0xC7000000, 0xC7000080, 0x477FFF00, 0x477FFF80,
                        0x47800000, 0x477FFFFF & 0xFFFFFF80, 0xBF000000, 0xBF800000, 0x46FFFF80, 0xC7000100]
                vs2 = sum(rng.choice(near) << (32 * j) for j in range(4))
        return vs2, register(rng, 32), fp_value(rng, 32) | BOX, old
    if shape == "same":
        vs2 = register(rng, sew, integer_source)
        vs1 = register(rng, sew)
        old = register(rng, sew)
    elif shape in ("wide", "widew"):
        vs2 = register(rng, 64) if shape == "widew" else register(rng, 32, integer_source)
        vs1 = register(rng, 32)
        old = register(rng, 64)
    else:
        vs2 = register(rng, 64, integer_source)
        vs1 = register(rng, 32)
        old = register(rng, 32)
    if narrow_w == 32:
        scalar = fp_value(rng, 32)
        scalar = scalar | BOX if rng.randrange(100) >= 5 else rng.getrandbits(32) << 32 | scalar
    else:
        scalar = fp_value(rng, 64)
    return vs2, vs1, scalar, old


def sews(ins):
    if ins["name"] in SEW16_NAMES:
        return [16, 32]
    if ins["shape"] != "same":
        return [32]
    return [32, 64]


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.flag_counts = [0] * 5

    def add(self, index, sew, rm, vs2=None, vs1=None, scalar=None, old=None, mask=None, body=None, vm=None,
            part=None, half=None):
        rng = self.rng
        ins = INSTRUCTIONS[index]
        fresh = operands(rng, ins, sew)
        vs2 = fresh[0] if vs2 is None else vs2
        vs1 = fresh[1] if vs1 is None else vs1
        scalar = fresh[2] if scalar is None else scalar
        old = fresh[3] if old is None else old
        if mask is None:
            mask = rng.getrandbits(4)
        if body is None:
            body = 0xF if rng.randrange(3) else rng.getrandbits(4)
        if vm is None:
            vm = ins["vm_fixed"] if ins["vm_fixed"] is not None else rng.randrange(2)
        if part is None:
            part = rng.randrange(8) if ins["name"].startswith("vmf") or rng.randrange(2) else rng.randrange(2)
        if half is None:
            half = part & 1 if ins["shape"] != "same" else rng.randrange(2)
        write, data, flags = part_result(ins, sew, part, half, rm, vs2, vs1, scalar, old, mask, body, vm)
        for bit in range(5):
            if flags >> bit & 1:
                self.flag_counts[bit] += 1
        self.lines.append("%x %x %x %x %x %x %x %x %x %032x %032x %016x %032x %x %x %x %032x %02x" % (
            index, ins["funct6"], ins["funct3"], ins["vs1"], vm, SEW_CODE[sew], part, half, rm,
            vs2, vs1, scalar, old, mask, body, write, data, flags))


def directed(writer, rng, per_mode):
    """Every instruction at every SEW and rounding mode, with corner operands."""
    for index, ins in enumerate(INSTRUCTIONS):
        for sew in sews(ins):
            for rm in range(5):
                for _ in range(per_mode):
                    writer.add(index, sew, rm)
                # All elements active, unmasked
                writer.add(index, sew, rm, mask=0xF, body=0xF, vm=ins["vm_fixed"] if ins["vm_fixed"] is not None else 1)
                # Nothing in the body: no write, no flags
                writer.add(index, sew, rm, body=0)
    # Zero divisors and estimates of zero: divide by zero in every element
    by_name = {ins["name"]: i for i, ins in enumerate(INSTRUCTIONS)}
    for sew in (32, 64):
        zeros = [0, 1 << (sew - 1)]
        per_reg = 128 // sew
        zero_reg = sum(rng.choice(zeros) << (sew * j) for j in range(per_reg))
        scalar = rng.choice(zeros) | (BOX if sew == 32 else 0)
        for rm in range(5):
            writer.add(by_name["vfdiv.vv"], sew, rm, vs1=zero_reg, mask=0xF, body=0xF, vm=1)
            writer.add(by_name["vfdiv.vf"], sew, rm, scalar=scalar, mask=0xF, body=0xF, vm=1)
            writer.add(by_name["vfrdiv.vf"], sew, rm, vs2=zero_reg, mask=0xF, body=0xF, vm=1)
            writer.add(by_name["vfrec7.v"], sew, rm, vs2=zero_reg, mask=0xF, body=0xF, vm=1)
            writer.add(by_name["vfrsqrt7.v"], sew, rm, vs2=zero_reg, mask=0xF, body=0xF, vm=1)

    # Estimates over every exponent near the ends and every table index
    for name in ("vfrec7.v", "vfrsqrt7.v"):
        index = [i for i, ins in enumerate(INSTRUCTIONS) if ins["name"] == name][0]
        for sew, exp_w, frac_w in ((32, 8, 23), (64, 11, 52)):
            values = []
            ones = (1 << exp_w) - 1
            for exp in (0, 1, 2, ones - 2, ones - 1, ones, (ones >> 1), (ones >> 1) - 1):
                for top in range(0, 128, 3):
                    for sign in (0, 1):
                        values.append(sign << (exp_w + frac_w) | exp << frac_w | top << (frac_w - 7) | rng.getrandbits(frac_w - 7))
            for shift in range(frac_w):
                values.append(1 << shift)
                values.append(1 << (exp_w + frac_w) | 1 << shift | rng.getrandbits(max(shift, 1)) >> 1)
            per_reg = 128 // sew
            for start in range(0, len(values), per_reg):
                chunk = values[start:start + per_reg]
                chunk += [0] * (per_reg - len(chunk))
                vs2 = sum(v << (sew * j) for j, v in enumerate(chunk))
                writer.add(index, sew, rng.randrange(5), vs2=vs2, mask=0xF, body=0xF, vm=1)


def random_parts(writer, rng, count):
    for _ in range(count):
        index = rng.randrange(len(INSTRUCTIONS))
        ins = INSTRUCTIONS[index]
        writer.add(index, rng.choice(sews(ins)), rng.randrange(5))


def decode_table():
    """Every funct6, funct3 (OPFVV, OPFVF), vs1 and vm with the decode expected of it."""
    lines = []
    unary = (0b010010, 0b010011)
    for funct6 in range(64):
        for funct3 in (OPFVV, OPFVF):
            for vs1 in range(32):
                for vm in (0, 1):
                    match = [ins for ins in INSTRUCTIONS
                             if ins["funct6"] == funct6 and ins["funct3"] == funct3
                             and (funct6 not in unary or ins["vs1"] == vs1)
                             and (ins["vm_fixed"] is None or ins["vm_fixed"] == vm)]
                    valid = int(bool(match))
                    divide = int(bool(match) and match[0]["name"].split(".")[0] in ("vfdiv", "vfrdiv", "vfsqrt"))
                    lines.append("%x %x %x %x %x %x" % (funct6, funct3, vs1, vm, valid, divide))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=4000, help="number of random parts")
    parser.add_argument("--directed", type=int, default=0, help="parts per instruction, SEW and rounding mode")
    parser.add_argument("--output", required=True)
    parser.add_argument("--names", help="write the instruction names, one a line, to this file")
    parser.add_argument("--decode", help="write the expected decode of every OPFVV and OPFVF encoding")
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    writer = Writer(rng)
    if args.directed:
        directed(writer, rng, args.directed)
    random_parts(writer, rng, args.random)
    rng.shuffle(writer.lines)
    with open(args.output, "w") as handle:
        handle.write("\n".join(writer.lines) + "\n")
    if args.decode:
        with open(args.decode, "w") as handle:
            handle.write("\n".join(decode_table()) + "\n")
    if args.names:
        with open(args.names, "w") as handle:
            handle.write("\n".join(ins["name"] for ins in INSTRUCTIONS) + "\n")
    print("%s: %d parts; parts raising NV %d, DZ %d, OF %d, UF %d, NX %d" % (
        args.output, len(writer.lines), *reversed(writer.flag_counts)))


if __name__ == "__main__":
    main()
