#!/usr/bin/env python3
"""FPU reference vectors for the mln_fpu unit testbench, from Berkeley SoftFloat."""

import argparse
import collections
import math
import random
import struct
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("fpu_reference: the softfloatpy package is not installed (pip install softfloatpy)")

# Operation names as in mln_pkg::fpu_op_e
FMA_OPS = ["FpuMadd", "FpuMsub", "FpuNmsub", "FpuNmadd"]
ARITH_OPS = ["FpuAdd", "FpuSub", "FpuMul", "FpuDiv"]
SIGN_OPS = ["FpuSgnj", "FpuSgnjn", "FpuSgnjx"]
MINMAX_OPS = ["FpuMin", "FpuMax"]
COMPARE_OPS = ["FpuEq", "FpuLt", "FpuLe"]
ALL_OPS = (FMA_OPS + ARITH_OPS + ["FpuSqrt"] + SIGN_OPS + MINMAX_OPS
           + ["FpuCvtFF", "FpuCvtFI", "FpuCvtIF", "FpuMvXF", "FpuMvFX"]
           + COMPARE_OPS + ["FpuClass"])
ROUNDING_OPS = set(FMA_OPS + ARITH_OPS + ["FpuSqrt", "FpuCvtFF", "FpuCvtFI", "FpuCvtIF"])

RM_NAMES = ["rne", "rtz", "rdn", "rup", "rmm"]
SF_RM = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
         sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]

# fflags bits
NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
BOX = 0xFFFF_FFFF_0000_0000


class Format:
    def __init__(self, double):
        self.double = double
        self.width = 64 if double else 32
        self.exp_bits = 11 if double else 8
        self.frac_bits = 52 if double else 23
        self.precision = self.frac_bits + 1
        self.bias = (1 << (self.exp_bits - 1)) - 1
        self.exp_max = (1 << self.exp_bits) - 1
        self.sign_bit = 1 << (self.width - 1)
        self.mask = (1 << self.width) - 1
        self.qnan = (self.exp_max << self.frac_bits) | (1 << (self.frac_bits - 1))
        self.inf = self.exp_max << self.frac_bits
        self.max_normal = ((self.exp_max - 1) << self.frac_bits) | ((1 << self.frac_bits) - 1)
        self.min_normal = 1 << self.frac_bits
        self.sf_type = sf.Float64 if double else sf.Float32
        self.prefix = "f64" if double else "f32"

    def pack(self, sign, exponent, fraction):
        return (sign << (self.width - 1)) | (exponent << self.frac_bits) | fraction

    def fields(self, bits):
        return (bits >> (self.width - 1)) & 1, (bits >> self.frac_bits) & self.exp_max, \
            bits & ((1 << self.frac_bits) - 1)

    def is_nan(self, bits):
        _, e, f = self.fields(bits)
        return e == self.exp_max and f != 0

    def is_snan(self, bits):
        return self.is_nan(bits) and not (bits >> (self.frac_bits - 1)) & 1

    def from_value(self, mantissa, exponent2):
        """Exact encoding of mantissa * 2**exponent2 (must be representable)."""
        sign = 1 if mantissa < 0 else 0
        m = abs(mantissa)
        if m == 0:
            return self.pack(sign, 0, 0)
        while m >= (1 << self.precision):
            if m & 1:
                raise ValueError("not representable")
            m >>= 1
            exponent2 += 1
        while m < (1 << self.frac_bits):
            m <<= 1
            exponent2 -= 1
        biased = exponent2 + self.frac_bits + self.bias
        if biased <= 0:
            shift = 1 - biased
            if m & ((1 << shift) - 1):
                raise ValueError("not representable")
            return self.pack(sign, 0, m >> shift)
        if biased >= self.exp_max:
            raise ValueError("not representable")
        return self.pack(sign, biased, m - (1 << self.frac_bits))

    # Register view: single values are NaN-boxed in 64 bits
    def boxed(self, bits):
        return bits if self.double else BOX | bits

    def unbox(self, register):
        if self.double:
            return register & MASK64
        if register >> 32 != MASK32:
            return self.qnan
        return register & MASK32

    def to_sf(self, bits):
        return self.sf_type.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def from_sf(self, value):
        return int.from_bytes(value.to_bytes(), "big")


SINGLE = Format(False)
DOUBLE = Format(True)


def sext32(value):
    value &= MASK32
    return value | BOX if value >> 31 else value


def sf_call(rm, function, *args):
    sf.set_rounding_mode(SF_RM[rm])
    sf.set_exception_flags(0)
    result = function(*args)
    return result, int(sf.get_exception_flags())


def classify(fmt, bits):
    sign, e, f = fmt.fields(bits)
    if e == fmt.exp_max:
        if f == 0:
            return 1 << 0 if sign else 1 << 7
        return 1 << 9 if f >> (fmt.frac_bits - 1) else 1 << 8
    if e == 0:
        if f == 0:
            return 1 << 3 if sign else 1 << 4
        return 1 << 2 if sign else 1 << 5
    return 1 << 1 if sign else 1 << 6


def compare_key(fmt, bits):
    """Total order of non-NaN values in which -0 sorts below +0."""
    sign, _, _ = fmt.fields(bits)
    magnitude = bits & (fmt.mask >> 1)
    return -magnitude - 1 if sign else magnitude


def ordered(fmt, a, b):
    """-1, 0 or 1 for non-NaN a and b, with -0 equal to +0."""
    if (a | b) & (fmt.mask >> 1) == 0:
        return 0
    ka, kb = compare_key(fmt, a), compare_key(fmt, b)
    return (ka > kb) - (ka < kb)


def reference(op, double, int_word, int_unsigned, rm, reg_a, reg_b, reg_c):
    """Result register value and fflags of one request, as RISC-V F and D define them."""
    fmt = DOUBLE if double else SINGLE
    p = fmt.prefix

    def fp_result(value, flags):
        bits = fmt.from_sf(value)
        if fmt.is_nan(bits):
            bits = fmt.qnan
        return fmt.boxed(bits), flags

    if op in FMA_OPS or op in ARITH_OPS or op == "FpuSqrt":
        a, b, c = fmt.unbox(reg_a), fmt.unbox(reg_b), fmt.unbox(reg_c)
        if op in ("FpuMsub", "FpuNmadd"):
            c ^= fmt.sign_bit
        if op in ("FpuNmsub", "FpuNmadd"):
            a ^= fmt.sign_bit
        fa, fb, fc = fmt.to_sf(a), fmt.to_sf(b), fmt.to_sf(c)
        function = {
            "FpuAdd": (getattr(sf, p + "_add"), (fa, fb)),
            "FpuSub": (getattr(sf, p + "_sub"), (fa, fb)),
            "FpuMul": (getattr(sf, p + "_mul"), (fa, fb)),
            "FpuDiv": (getattr(sf, p + "_div"), (fa, fb)),
            "FpuSqrt": (getattr(sf, p + "_sqrt"), (fa,)),
        }.get(op, (getattr(sf, p + "_mul_add"), (fa, fb, fc)))
        return fp_result(*sf_call(rm, function[0], *function[1]))

    if op in SIGN_OPS:
        a, b = fmt.unbox(reg_a), fmt.unbox(reg_b)
        sign_a, sign_b = a & fmt.sign_bit, b & fmt.sign_bit
        sign = {"FpuSgnj": sign_b, "FpuSgnjn": sign_b ^ fmt.sign_bit, "FpuSgnjx": sign_a ^ sign_b}[op]
        return fmt.boxed((a & ~fmt.sign_bit & fmt.mask) | sign), 0

    if op in MINMAX_OPS:
        a, b = fmt.unbox(reg_a), fmt.unbox(reg_b)
        flags = NV if fmt.is_snan(a) or fmt.is_snan(b) else 0
        if fmt.is_nan(a) and fmt.is_nan(b):
            return fmt.boxed(fmt.qnan), flags
        if fmt.is_nan(a):
            return fmt.boxed(b), flags
        if fmt.is_nan(b):
            return fmt.boxed(a), flags
        a_first = compare_key(fmt, a) < compare_key(fmt, b)
        if op == "FpuMax":
            a_first = not a_first
        return fmt.boxed(a if a_first else b), flags

    if op in COMPARE_OPS:
        a, b = fmt.unbox(reg_a), fmt.unbox(reg_b)
        if fmt.is_nan(a) or fmt.is_nan(b):
            signaling = fmt.is_snan(a) or fmt.is_snan(b)
            return 0, NV if signaling or op != "FpuEq" else 0
        order = ordered(fmt, a, b)
        result = {"FpuEq": order == 0, "FpuLt": order < 0, "FpuLe": order <= 0}[op]
        return int(result), 0

    if op == "FpuClass":
        return classify(fmt, fmt.unbox(reg_a)), 0

    if op == "FpuMvXF":
        return (reg_a & MASK64) if double else sext32(reg_a), 0

    if op == "FpuMvFX":
        return fmt.boxed(reg_a & fmt.mask), 0

    if op == "FpuCvtFF":
        source = SINGLE if double else DOUBLE
        value = source.to_sf(source.unbox(reg_a))
        return fp_result(*sf_call(rm, getattr(sf, source.prefix + ("_to_f64" if double else "_to_f32")), value))

    if op == "FpuCvtFI":
        name = p + "_to_" + ("ui" if int_unsigned else "i") + ("32" if int_word else "64")
        value, flags = sf_call(rm, getattr(sf, name), fmt.to_sf(fmt.unbox(reg_a)), SF_RM[rm], True)
        integer = value.to_int()
        return (sext32(integer) if int_word else integer & MASK64), flags

    if op == "FpuCvtIF":
        if int_word:
            source = reg_a & MASK32
            if not int_unsigned and source >> 31:
                source -= 1 << 32
            kind = "ui32" if int_unsigned else "i32"
        else:
            source = reg_a & MASK64
            if not int_unsigned and source >> 63:
                source -= 1 << 64
            kind = "ui64" if int_unsigned else "i64"
        integer = {"i32": sf.Int32, "ui32": sf.UInt32, "i64": sf.Int64, "ui64": sf.UInt64}[kind].from_int(source)
        return fp_result(*sf_call(rm, getattr(sf, kind + "_to_" + p), integer))

    raise ValueError(op)


# ---------------------------------------------------------------------------
# Reference self-check
# ---------------------------------------------------------------------------

def self_check(rng, count):
    """Known answers for the RISC-V choices, then SoftFloat against the host's
    arithmetic in round-to-nearest-even."""
    errors = []

    def expect(name, got, want):
        if got != want:
            errors.append(f"{name}: got ({got[0]:#x}, {got[1]:#x}) expected ({want[0]:#x}, {want[1]:#x})")

    s = lambda bits: BOX | bits  # noqa: E731
    one_s, one_d = s(0x3F80_0000), 0x3FF0_0000_0000_0000
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)

    # Canonical NaN, never a propagated payload
    expect("qNaN payload add", reference("FpuAdd", 0, 0, 0, 0, s(0x7FC1_2345), one_s, 0), (s(0x7FC0_0000), 0))
    expect("sNaN add", reference("FpuAdd", 1, 0, 0, 0, 0x7FF0_0000_0000_0001, one_d, 0),
           (0x7FF8_0000_0000_0000, NV))
    expect("inf - inf", reference("FpuSub", 0, 0, 0, 0, s(0x7F80_0000), s(0x7F80_0000), 0), (s(0x7FC0_0000), NV))
    expect("0 * inf + qNaN", reference("FpuMadd", 0, 0, 0, 0, s(0), s(0x7F80_0000), s(0x7FC0_0000)),
           (s(0x7FC0_0000), NV))
    expect("sNaN to single", reference("FpuCvtFF", 0, 0, 0, 0, 0x7FF0_0000_0000_0001, 0, 0), (s(0x7FC0_0000), NV))
    expect("unboxed operand", reference("FpuAdd", 0, 0, 0, 0, 0x0000_0000_3F80_0000, one_s, 0), (s(0x7FC0_0000), 0))

    # Tininess after rounding: 2^-126 * (1 - 2^-25) rounds to 2^-126 in RNE
    tiny = DOUBLE.from_value((1 << 25) - 1, -126 - 25)
    expect("tininess rne", reference("FpuCvtFF", 0, 0, 0, 0, tiny, 0, 0), (s(0x0080_0000), NX))
    expect("tininess rtz", reference("FpuCvtFF", 0, 0, 0, 1, tiny, 0, 0), (s(0x007F_FFFF), UF | NX))
    expect("exact subnormal", reference("FpuMul", 0, 0, 0, 0, s(0x0080_0000), s(0x3F00_0000), 0), (s(0x0040_0000), 0))

    # Ties in every mode: 1 + 2^-24 and 1 + 3 * 2^-24 in single
    half = s(0x3380_0000)
    for rm, low, high in [(0, 0x3F80_0000, 0x3F80_0002), (1, 0x3F80_0000, 0x3F80_0001), (2, 0x3F80_0000, 0x3F80_0001),
                          (3, 0x3F80_0001, 0x3F80_0002), (4, 0x3F80_0001, 0x3F80_0002)]:
        expect(f"tie {RM_NAMES[rm]}", reference("FpuAdd", 0, 0, 0, rm, one_s, half, 0), (s(low), NX))
        expect(f"odd tie {RM_NAMES[rm]}", reference("FpuAdd", 0, 0, 0, rm, s(0x3F80_0001), half, 0), (s(high), NX))

    # Overflow in RTZ gives the largest normal
    expect("overflow rtz", reference("FpuMul", 0, 0, 0, 1, s(0x7F7F_FFFF), s(0x4000_0000), 0), (s(0x7F7F_FFFF), OF | NX))
    expect("overflow rne", reference("FpuMul", 0, 0, 0, 0, s(0x7F7F_FFFF), s(0x4000_0000), 0), (s(0x7F80_0000), OF | NX))
    expect("divide by zero", reference("FpuDiv", 1, 0, 0, 0, one_d, 0, 0), (0x7FF0_0000_0000_0000, DZ))

    # Conversions saturate
    for op_args, want in [((0, 0, 0x7FC0_0000), 0x7FFF_FFFF), ((0, 0, 0xFF80_0000), sext32(0x8000_0000)),
                          ((0, 1, 0xBF80_0000), 0), ((0, 1, 0x7FC0_0000), MASK64), ((1, 0, 0x7F80_0000), (1 << 63) - 1),
                          ((1, 1, 0xFFC0_0000), MASK64), ((1, 0, 0xDF80_0000), 1 << 63)]:
        word, unsigned, value = 1 - op_args[0], op_args[1], op_args[2]
        expect(f"saturate {value:#x}", reference("FpuCvtFI", 0, word, unsigned, 1, s(value), 0, 0), (want, NV))
    expect("fcvt.wu.s 3e9", reference("FpuCvtFI", 0, 1, 1, 0, s(0x4F32_D05E), 0, 0), (0xFFFF_FFFF_B2D0_5E00, 0))
    expect("fcvt.wu.s -0.5", reference("FpuCvtFI", 0, 1, 1, 1, s(0xBF00_0000), 0, 0), (0, NX))

    # Minimum and maximum
    expect("fmin -0 +0", reference("FpuMin", 0, 0, 0, 0, s(0), s(0x8000_0000), 0), (s(0x8000_0000), 0))
    expect("fmax sNaN", reference("FpuMax", 0, 0, 0, 0, s(0x7F80_0001), one_s, 0), (one_s, NV))
    expect("fmax NaNs", reference("FpuMax", 0, 0, 0, 0, s(0x7FC0_0001), s(0xFFC0_0000), 0), (s(0x7FC0_0000), 0))

    # Comparisons
    expect("feq qNaN", reference("FpuEq", 0, 0, 0, 0, s(0x7FC0_0000), one_s, 0), (0, 0))
    expect("flt qNaN", reference("FpuLt", 0, 0, 0, 0, s(0x7FC0_0000), one_s, 0), (0, NV))
    expect("fle -0 +0", reference("FpuLe", 0, 0, 0, 0, s(0x8000_0000), s(0), 0), (1, 0))
    expect("fclass unboxed", reference("FpuClass", 0, 0, 0, 0, 0x3F80_0000, 0, 0), (1 << 9, 0))
    expect("fmv.x.w", reference("FpuMvXF", 0, 0, 0, 0, 0x1234_5678_8000_0001, 0, 0), (0xFFFF_FFFF_8000_0001, 0))

    # Values against the host. Binary32 results are the host's binary64 results
    # rounded once more, which is exact for these five operations because
    # 53 >= 2 * 24 + 2.
    for _ in range(count):
        for fmt in (SINGLE, DOUBLE):
            a = fmt.pack(rng.randrange(2), rng.randrange(fmt.bias - 60, fmt.bias + 60), rng.getrandbits(fmt.frac_bits))
            b = fmt.pack(rng.randrange(2), rng.randrange(fmt.bias - 60, fmt.bias + 60), rng.getrandbits(fmt.frac_bits))
            code = "<d" if fmt.double else "<f"
            size = "<Q" if fmt.double else "<I"
            x = struct.unpack(code, struct.pack(size, a))[0]
            y = struct.unpack(code, struct.pack(size, b))[0]
            host = {"FpuAdd": x + y, "FpuSub": x - y, "FpuMul": x * y, "FpuDiv": x / y, "FpuSqrt": math.sqrt(abs(x))}
            for op, value in host.items():
                first = a & ~fmt.sign_bit & fmt.mask if op == "FpuSqrt" else a
                got = reference(op, fmt.double, 0, 0, 0, fmt.boxed(first), fmt.boxed(b), 0)[0]
                want = fmt.boxed(struct.unpack(size, struct.pack(code, value))[0])
                if got != want:
                    errors.append(f"host {op} {fmt.prefix} {a:#x} {b:#x}: softfloat {got:#x} host {want:#x}")
    return errors


# ---------------------------------------------------------------------------
# Operands
# ---------------------------------------------------------------------------

def special_values(fmt):
    w = fmt.frac_bits
    values = [
        0, fmt.inf, fmt.qnan, fmt.qnan | 0x5A5, fmt.inf | 1, fmt.inf | (1 << (w - 2)) | 0x33,
        1, (1 << w) - 1, fmt.min_normal, fmt.min_normal + 1, fmt.max_normal, fmt.max_normal - 1,
        fmt.pack(0, fmt.bias, 0), fmt.pack(0, fmt.bias, 1), fmt.pack(0, fmt.bias - 1, (1 << w) - 1),
        fmt.pack(0, fmt.bias, 1 << (w - 1)), fmt.pack(0, fmt.bias + 1, 0), fmt.pack(0, fmt.bias - 1, 0),
        fmt.pack(0, fmt.bias + fmt.frac_bits, 0), fmt.pack(0, 1, 1 << (w - 1)),
    ]
    return [v | sign for v in values for sign in (0, fmt.sign_bit)]


FMA_SPECIALS = 14


def random_float(rng, fmt, near=None):
    """Operand bits. near, an unbiased exponent, keeps the value close to it."""
    w = fmt.frac_bits
    sign = rng.randrange(2)
    if near is not None:
        exponent = min(max(near + rng.randint(-3, 3) + fmt.bias, 0), fmt.exp_max - 1)
        return fmt.pack(sign, exponent, rng.getrandbits(w))
    kind = rng.randrange(100)
    if kind < 25:
        return rng.getrandbits(fmt.width)
    if kind < 55:
        return fmt.pack(sign, fmt.bias + rng.randint(-24, 24), rng.getrandbits(w))
    if kind < 63:
        return rng.choice(special_values(fmt))
    if kind < 72:
        return fmt.pack(sign, 0, rng.getrandbits(rng.randint(1, w)))
    if kind < 82:
        exponent = rng.choice([rng.randint(1, 4 + w), rng.randint(fmt.exp_max - 1 - w, fmt.exp_max - 1)])
        return fmt.pack(sign, exponent, rng.getrandbits(w))
    if kind < 94:
        few = rng.getrandbits(rng.randint(1, 6)) << (w - 6) if w >= 6 else 0
        return fmt.pack(sign, fmt.bias + rng.randint(-10, 10), few & ((1 << w) - 1))
    return fmt.pack(sign, rng.randint(1, fmt.exp_max - 1), (1 << w) - 1 - rng.getrandbits(2))


def unbiased(fmt, bits):
    _, e, _ = fmt.fields(bits)
    return max(e, 1) - fmt.bias


def random_integer(rng, word):
    kind = rng.randrange(10)
    width = 32 if word else 64
    if kind < 3:
        value = rng.getrandbits(64)
    elif kind < 6:
        value = rng.getrandbits(rng.randint(1, width))
        if rng.randrange(2):
            value = -value
    elif kind < 8:
        bits = rng.randint(24, width)
        value = (1 << (bits - 1)) | rng.getrandbits(bits - 1)
        value |= 1
    else:
        value = rng.choice([0, 1, -1, (1 << 31) - 1, -(1 << 31), (1 << 32) - 1, 1 << 31, (1 << 63) - 1,
                            -(1 << 63), MASK64, (1 << 24) + 1, (1 << 53) + 1, (1 << 25) + 3, (1 << 54) + 3])
    if word and rng.randrange(2):
        value = (value & MASK32) | (rng.getrandbits(32) << 32)
    return value & MASK64


def integer_like(rng, fmt):
    """Floats near the integer range limits and near small integers."""
    kind = rng.randrange(4)
    sign = rng.randrange(2)
    if kind == 0:
        exponent = rng.choice([30, 31, 32, 62, 63, 64])
    elif kind == 1:
        exponent = rng.randint(-2, 4)
    else:
        exponent = rng.randint(-1, 65)
    fraction = rng.getrandbits(fmt.frac_bits)
    if rng.randrange(3) == 0:
        fraction = rng.choice([0, (1 << fmt.frac_bits) - 1, 1 << (fmt.frac_bits - 1)])
    return fmt.pack(sign, exponent + fmt.bias, fraction)


# ---------------------------------------------------------------------------
# Directed cases
# ---------------------------------------------------------------------------

def split_product(target, precision, rng):
    """Two factors below 2^precision whose product is target, or None."""
    limit = 1 << precision
    for factor in range(3, 1 << 17, 2):
        if target % factor == 0:
            other = target // factor
            if other < limit and factor < limit:
                # Move small factors across so both look random
                return factor, other
    return None


def rounding_targets(fmt, rng, count):
    """Odd integers with precision + 1 bits (ties) or near-ties, split into two factors."""
    p = fmt.precision
    found = []
    candidates = [(1 << (p + 1)) - 1, (1 << (p + 1)) - 3, (1 << p) + 1, (1 << p) + 3]
    while len(found) < count:
        target = candidates.pop() if candidates else (1 << p) | rng.getrandbits(p) | 1
        split = split_product(target, p, rng)
        if split:
            found.append((target, split))
    return found


def directed(rng, fmt):
    """(op, int_word, int_unsigned, rm, a, b, c) tuples in register form."""
    cases = []
    specials = special_values(fmt)
    box = fmt.boxed
    w = fmt.frac_bits
    p = fmt.precision
    one = fmt.pack(0, fmt.bias, 0)

    def add(op, rm, a, b=0, c=0, word=0, unsigned=0):
        cases.append((op, word, unsigned, rm, a, b, c))

    # Every pair of special values, in every rounding mode when both are finite
    # and not zero
    def finite(bits):
        _, e, f = fmt.fields(bits)
        return e != fmt.exp_max and (e | f) != 0

    for op in ARITH_OPS + MINMAX_OPS + COMPARE_OPS + SIGN_OPS:
        for a in specials:
            for b in specials:
                rounds = op in ROUNDING_OPS and finite(a) and finite(b)
                modes = range(5) if rounds else [rng.randrange(5)]
                for rm in modes:
                    add(op, rm, box(a), box(b), box(rng.choice(specials)))
    for a in specials:
        for rm in (range(5) if finite(a) else [rng.randrange(5)]):
            add("FpuSqrt", rm, box(a), box(rng.choice(specials)))
        add("FpuClass", rng.randrange(5), box(a))
        add("FpuMvXF", rng.randrange(5), box(a))
    fma_specials = specials[::len(specials) // FMA_SPECIALS][:FMA_SPECIALS]
    for op in FMA_OPS:
        for a in fma_specials:
            for b in fma_specials:
                for c in fma_specials:
                    add(op, rng.randrange(5), box(a), box(b), box(c))

    # Operands that are not NaN-boxed read as the canonical NaN
    if not fmt.double:
        for op in ALL_OPS:
            if op in ("FpuCvtIF", "FpuMvFX"):
                continue
            for _ in range(8):
                a = box(one) if rng.randrange(2) else rng.getrandbits(32) | (rng.getrandbits(31) << 32)
                b = box(one) if rng.randrange(2) else rng.getrandbits(32) | (rng.getrandbits(31) << 32)
                c = box(one) if rng.randrange(2) else rng.getrandbits(32)
                word, unsigned = (rng.randrange(2), rng.randrange(2)) if op == "FpuCvtFI" else (0, 0)
                add(op, rng.randrange(5), a, b, c, word, unsigned)

    # Exact ties, near ties, overflow and underflow edges, every mode and sign
    for target, (f1, f2) in rounding_targets(fmt, rng, 12):
        product_bits = target.bit_length()
        for scale_name in ("middle", "max", "min"):
            if scale_name == "middle":
                scale = -product_bits + 1
            elif scale_name == "max":
                scale = fmt.exp_max - 1 - fmt.bias - product_bits + 1
            else:
                scale = 1 - fmt.bias - product_bits
            e1 = scale // 2
            e2 = scale - e1
            try:
                a = fmt.from_value(f1, e1)
                b = fmt.from_value(f2, e2)
            except ValueError:
                continue
            for sign_a in (0, fmt.sign_bit):
                for rm in range(5):
                    add("FpuMul", rm, box(a ^ sign_a), box(b))
                    add("FpuMadd", rm, box(a ^ sign_a), box(b), box(fmt.sign_bit if sign_a else 0))

    # Sums that tie or sit just off a tie, near 1, near the largest normal and
    # across the smallest normal
    for rm in range(5):
        for sign in (0, fmt.sign_bit):
            for base in (one, one + 1, fmt.max_normal, fmt.max_normal - 1, fmt.min_normal,
                         fmt.min_normal + 1, fmt.pack(0, 1, (1 << w) - 1)):
                _, e, _ = fmt.fields(base)
                unit = max(e, 1) - fmt.bias - w
                for delta_mantissa, delta_exponent in ((1, unit - 1), (3, unit - 2), (1, unit - 2), (-1, unit - 1),
                                                       (-1, unit - 2), (1, unit - 3), ((1 << p) - 1, unit - p - 1)):
                    try:
                        delta = fmt.from_value(delta_mantissa, delta_exponent)
                    except ValueError:
                        continue
                    add("FpuAdd", rm, box(base ^ sign), box(delta ^ sign))
                    add("FpuSub", rm, box(base ^ sign), box(delta ^ fmt.sign_bit ^ sign))
                    add("FpuMadd", rm, box(base ^ sign), box(one), box(delta ^ sign))
                    add("FpuNmsub", rm, box(base ^ sign), box(one), box(delta ^ fmt.sign_bit ^ sign))

    # Products that land just below the smallest normal (tininess after rounding)
    for rm in range(5):
        for sign in (0, fmt.sign_bit):
            add("FpuMul", rm, box(fmt.min_normal ^ sign), box(fmt.pack(0, fmt.bias - 1, (1 << w) - 1)))
            add("FpuMul", rm, box(fmt.min_normal ^ sign), box(fmt.pack(0, fmt.bias - 1, (1 << w) - 2)))
            add("FpuMul", rm, box(fmt.max_normal ^ sign), box(fmt.pack(0, 0, 1)))
            add("FpuMul", rm, box(fmt.max_normal ^ sign), box(fmt.pack(0, fmt.bias + 1, 0)))
            add("FpuDiv", rm, box(fmt.min_normal ^ sign), box(fmt.pack(0, fmt.bias, 1)))
            add("FpuDiv", rm, box(fmt.pack(0, 1, (1 << w) - 1) ^ sign), box(fmt.pack(0, fmt.bias, (1 << w) - 1)))
            add("FpuDiv", rm, box(fmt.max_normal ^ sign), box(fmt.pack(0, fmt.bias - 1, (1 << w) - 1)))
            add("FpuSqrt", rm, box(fmt.pack(0, 0, 1)), 0)
            add("FpuSqrt", rm, box(fmt.pack(0, fmt.bias, 1)), 0)
            add("FpuSqrt", rm, box(fmt.max_normal), 0)

    # Conversions between the formats
    source = SINGLE if fmt.double else DOUBLE
    for value in special_values(source):
        for rm in range(5):
            add("FpuCvtFF", rm, source.boxed(value))
    if not fmt.double:
        for rm in range(5):
            for sign in (0, 1 << 63):
                for mantissa, exponent in (((1 << 25) - 1, -126 - 25), ((1 << 25) + 1, -126 - 25),
                                           ((1 << 25) - 3, -126 - 25), ((1 << 24) - 1, -126 - 24),
                                           (3, -150), (1, -150), (1, -151), (3, -151), ((1 << 25) + 1, 0),
                                           ((1 << 25) + 3, 0), ((1 << 25) - 1, 128 - 25), ((1 << 24) - 1, 128 - 24)):
                    add("FpuCvtFF", rm, DOUBLE.from_value(mantissa, exponent) ^ sign)

    # Floats to integers around every limit
    for word in (0, 1):
        for unsigned in (0, 1):
            bits = 32 if word else 64
            points = [0, 1, 2, (1 << (bits - 1)), (1 << bits)]
            values = set()
            for point in points:
                for sign in (1, -1):
                    for offset in (-1, 0, 1):
                        for mantissa, exponent in ((point * 2 + offset, -1), (point * 4 + offset, -2), (point + offset, 0)):
                            for fit in range(8):
                                try:
                                    values.add(fmt.from_value(sign * mantissa, exponent))
                                    break
                                except ValueError:
                                    mantissa >>= 1
                                    exponent += 1
            for value in sorted(values) + specials:
                for rm in range(5):
                    add("FpuCvtFI", rm, box(value), word=word, unsigned=unsigned)
            for half in (0.5, 1.5, 2.5, 0.75):
                for sign in (1, -1):
                    numerator = int(half * 4) * sign
                    for rm in range(5):
                        add("FpuCvtFI", rm, box(fmt.from_value(numerator, -2)), word=word, unsigned=unsigned)

    # Integers to floats around ties and limits
    for word in (0, 1):
        for unsigned in (0, 1):
            values = [0, 1, MASK64, (1 << 31) - 1, 1 << 31, MASK32, (1 << 63) - 1, 1 << 63,
                      (1 << p) + 1, (1 << p) + 3, (1 << (p + 1)) + 2, (1 << (p + 1)) + 6, (1 << p) - 1,
                      ((1 << p) + 1) << 5, MASK64 - (1 << 10), (MASK32 << 32) | ((1 << 31) + 1)]
            values += [-v & MASK64 for v in values]
            for value in values:
                for rm in range(5):
                    add("FpuCvtIF", rm, value & MASK64, word=word, unsigned=unsigned)

    # Moves from integer registers
    for value in (0, MASK64, 0x7FC0_0000, 0x1234_5678_7F80_0001, 1 << 63, 0xFFFF_FFFF_0000_0000):
        add("FpuMvFX", rng.randrange(5), value)
    return cases


# ---------------------------------------------------------------------------
# Random cases
# ---------------------------------------------------------------------------

def random_case(rng, fmt, op):
    box = fmt.boxed

    def operand(near=None):
        value = box(random_float(rng, fmt, near))
        if not fmt.double and rng.randrange(100) < 2:
            value &= rng.getrandbits(64) | MASK32
        return value

    rm = rng.randrange(5)
    word = unsigned = 0
    noise = [rng.getrandbits(64) for _ in range(3)]
    if op in FMA_OPS:
        a, b = operand(), operand()
        near = None
        if rng.randrange(2):
            near = unbiased(fmt, a & fmt.mask) + unbiased(fmt, b & fmt.mask)
            if not (1 - fmt.bias <= near <= fmt.bias):
                near = None
        return rm, a, b, operand(near), word, unsigned
    if op in ("FpuAdd", "FpuSub", "FpuMin", "FpuMax") + tuple(COMPARE_OPS):
        a = operand()
        near = unbiased(fmt, a & fmt.mask) if rng.randrange(2) else None
        b = operand(near)
        if op in COMPARE_OPS and rng.randrange(4) == 0:
            b = a
        return rm, a, b, noise[2], word, unsigned
    if op in ("FpuMul", "FpuDiv") + tuple(SIGN_OPS):
        return rm, operand(), operand(), noise[2], word, unsigned
    if op in ("FpuSqrt", "FpuClass", "FpuMvXF"):
        a = operand()
        if op == "FpuSqrt" and rng.randrange(4):
            a &= ~fmt.sign_bit & MASK64
        if op == "FpuMvXF":
            a = noise[0] if fmt.double else (noise[0] if rng.randrange(2) else a)
        return rm, a, noise[1], noise[2], word, unsigned
    if op == "FpuCvtFF":
        source = SINGLE if fmt.double else DOUBLE
        value = random_float(rng, source)
        if not fmt.double and rng.randrange(2):
            value = source.pack(rng.randrange(2), source.bias + rng.randint(-160, 140), rng.getrandbits(source.frac_bits))
        return rm, source.boxed(value), noise[1], noise[2], word, unsigned
    if op == "FpuCvtFI":
        word, unsigned = rng.randrange(2), rng.randrange(2)
        value = integer_like(rng, fmt) if rng.randrange(3) else random_float(rng, fmt)
        return rm, box(value), noise[1], noise[2], word, unsigned
    if op == "FpuCvtIF":
        word, unsigned = rng.randrange(2), rng.randrange(2)
        return rm, random_integer(rng, word), noise[1], noise[2], word, unsigned
    if op == "FpuMvFX":
        return rm, noise[0], noise[1], noise[2], word, unsigned
    raise ValueError(op)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=2000, help="random cases per operation and format")
    parser.add_argument("--div-random", type=int, default=None,
                        help="random cases per format for divide and square root (default --random)")
    parser.add_argument("--self-check", type=int, default=2000, help="host comparisons per format")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    errors = self_check(rng, args.self_check)
    if errors:
        for line in errors[:40]:
            print("fpu_reference: FAIL", line)
        print(f"fpu_reference: reference self-check failed with {len(errors)} errors")
        return 1
    print(f"fpu_reference: reference self-check passed (known answers and {2 * args.self_check} "
          "host comparisons per operation)")

    counts = collections.Counter()
    with open(args.out, "w") as out:
        def emit(op, double, word, unsigned, rm, a, b, c, kind):
            result, flags = reference(op, double, word, unsigned, rm, a, b, c)
            out.write(f"{op} {double} {word} {unsigned} {rm} {a:016x} {b:016x} {c:016x} {result:016x} {flags:02x} "
                      f"{kind}\n")
            counts[(op, double, kind)] += 1

        for fmt in (SINGLE, DOUBLE):
            for op, word, unsigned, rm, a, b, c in directed(rng, fmt):
                emit(op, int(fmt.double), word, unsigned, rm, a & MASK64, b & MASK64, c & MASK64, "directed")
            for op in ALL_OPS:
                total = args.random
                if op in ("FpuDiv", "FpuSqrt") and args.div_random is not None:
                    total = args.div_random
                for _ in range(total):
                    rm, a, b, c, word, unsigned = random_case(rng, fmt, op)
                    emit(op, int(fmt.double), word, unsigned, rm, a & MASK64, b & MASK64, c & MASK64, "random")

    total = sum(counts.values())
    print(f"fpu_reference: {total} vectors in {args.out} (seed {args.seed})")
    for op in ALL_OPS:
        row = " ".join(f"{name}={counts[(op, d, 'directed')]}+{counts[(op, d, 'random')]}"
                       for d, name in ((0, "s"), (1, "d")))
        print(f"fpu_reference:   {op:10s} {row}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
