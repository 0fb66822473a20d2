#!/usr/bin/env python3
"""Reference results of the packed FP16 and FDOT2 opcodes."""

import random
import sys
from fractions import Fraction

import softfloatpy as sf

# Opcodes
OP_HADD2 = 0x28
OP_HMUL2 = 0x29
OP_HFMA2 = 0x2A
OP_HMIN2 = 0x2B
OP_HMAX2 = 0x2C
OP_F2H2 = 0x2D
OP_H2F = 0x2E
OP_FDOT2 = 0x2F

NEW_OPCODES = {
    OP_HADD2: "HADD2",
    OP_HMUL2: "HMUL2",
    OP_HFMA2: "HFMA2",
    OP_HMIN2: "HMIN2",
    OP_HMAX2: "HMAX2",
    OP_F2H2: "F2H2",
    OP_H2F: "H2F",
    OP_FDOT2: "FDOT2",
}

# Opcodes that round and so take only modes 0 to 4
ROUNDING_OPCODES = (OP_HADD2, OP_HMUL2, OP_HFMA2, OP_F2H2, OP_FDOT2)

# Rounding modes in the encoding order
RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM = range(5)
RM_NAMES = ["RNE", "RTZ", "RDN", "RUP", "RMM"]
SOFTFLOAT_MODES = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]

CANONICAL_NAN_HALF = 0x7E00
CANONICAL_NAN = 0x7FC00000


class Format:
    """Field widths of one IEEE 754 binary format."""

    def __init__(self, width, exp_bits):
        self.width = width
        self.exp_bits = exp_bits
        self.frac_bits = width - 1 - exp_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.emin = 1 - self.bias
        self.sign = 1 << (width - 1)
        self.exp_mask = ((1 << exp_bits) - 1) << self.frac_bits
        self.frac_mask = (1 << self.frac_bits) - 1
        self.inf = self.exp_mask
        self.max_finite = self.exp_mask - 1

    def is_nan(self, bits):
        return (bits & self.exp_mask) == self.exp_mask and (bits & self.frac_mask) != 0

    def is_inf(self, bits):
        return (bits & ~self.sign) == self.inf

    def is_zero(self, bits):
        return (bits & ~self.sign) == 0

    def negative(self, bits):
        return (bits & self.sign) != 0

    def value(self, bits):
        """Exact value of a finite encoding."""
        exp = (bits & self.exp_mask) >> self.frac_bits
        frac = bits & self.frac_mask
        if exp == 0:
            magnitude = Fraction(frac) * Fraction(2) ** (self.emin - self.frac_bits)
        else:
            significand = frac | (1 << self.frac_bits)
            magnitude = Fraction(significand) * Fraction(2) ** (exp - self.bias - self.frac_bits)
        return -magnitude if self.negative(bits) else magnitude


BINARY16 = Format(16, 5)
BINARY32 = Format(32, 8)


def floor_log2(value):
    """Largest e with 2**e <= value, for a positive Fraction."""
    e = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** e > value:
        e -= 1
    return e


def round_exact(value, fmt, rm):
    """Round a nonzero finite Fraction once to fmt with mode rm, overflow as the instruction set directs."""
    negative = value < 0
    magnitude = -value if negative else value
    exp = max(floor_log2(magnitude), fmt.emin)
    quantum = Fraction(2) ** (exp - fmt.frac_bits)
    scaled = magnitude / quantum
    kept = scaled.numerator // scaled.denominator
    rest = scaled - kept

    # Decide the increment on the magnitude
    if rm == RM_RNE:
        up = rest > Fraction(1, 2) or (rest == Fraction(1, 2) and kept & 1)
    elif rm == RM_RTZ:
        up = False
    elif rm == RM_RDN:
        up = rest != 0 and negative
    elif rm == RM_RUP:
        up = rest != 0 and not negative
    elif rm == RM_RMM:
        up = rest >= Fraction(1, 2)
    else:
        raise ValueError(f"rounding mode {rm} does not round")
    kept += int(up)

    # Encode the result. A carry out of the significand moves into the exponent field.
    bits = ((exp - fmt.emin) << fmt.frac_bits) + kept
    if bits >= fmt.inf:
        toward_inf = rm in (RM_RNE, RM_RMM) or (rm == RM_RDN and negative) or (rm == RM_RUP and not negative)
        bits = fmt.inf if toward_inf else fmt.max_finite
    return bits | (fmt.sign if negative else 0)


def to_f16(bits):
    return sf.Float16.from_bytes((bits & 0xFFFF).to_bytes(2, "big"))


def to_f32(bits):
    return sf.Float32.from_bytes((bits & 0xFFFFFFFF).to_bytes(4, "big"))


def from_soft(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical_half(bits):
    return CANONICAL_NAN_HALF if BINARY16.is_nan(bits) else bits


def set_mode(rm):
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_rounding_mode(SOFTFLOAT_MODES[rm])


# Element operations on binary16 bits


def half_add(a, b, rm):
    set_mode(rm)
    return canonical_half(from_soft(sf.f16_add(to_f16(a), to_f16(b))))


def half_mul(a, b, rm):
    set_mode(rm)
    return canonical_half(from_soft(sf.f16_mul(to_f16(a), to_f16(b))))


def half_fma(a, b, c, rm):
    set_mode(rm)
    return canonical_half(from_soft(sf.f16_mul_add(to_f16(a), to_f16(b), to_f16(c))))


def half_below(a, b):
    """a orders below b, with -0 below +0; neither is a NaN."""
    if sf.f16_lt_quiet(to_f16(a), to_f16(b)):
        return True
    return BINARY16.is_zero(a) and BINARY16.is_zero(b) and BINARY16.negative(a) and not BINARY16.negative(b)


def half_min(a, b):
    if BINARY16.is_nan(a) and BINARY16.is_nan(b):
        return CANONICAL_NAN_HALF
    if BINARY16.is_nan(a):
        return b
    if BINARY16.is_nan(b):
        return a
    return b if half_below(b, a) else a


def half_max(a, b):
    if BINARY16.is_nan(a) and BINARY16.is_nan(b):
        return CANONICAL_NAN_HALF
    if BINARY16.is_nan(a):
        return b
    if BINARY16.is_nan(b):
        return a
    return b if half_below(a, b) else a


def f32_to_half(x, rm):
    set_mode(rm)
    return canonical_half(from_soft(sf.f32_to_f16(to_f32(x))))


def half_to_f32(h):
    if BINARY16.is_nan(h):
        return CANONICAL_NAN
    return from_soft(sf.f16_to_f32(to_f16(h)))


# Instruction results on 32-bit register values


def elements(x):
    return x & 0xFFFF, (x >> 16) & 0xFFFF


def pack(e0, e1):
    return (e1 << 16) | e0


def negate_half(h, neg):
    return h ^ (BINARY16.sign if neg else 0)


def hadd2(a, b, rm, neg_a, neg_c):
    return pack(*(half_add(negate_half(x, neg_a), negate_half(y, neg_c), rm)
                  for x, y in zip(elements(a), elements(b))))


def hmul2(a, b, rm, neg_a):
    # Rounding the negated product equals rounding the product of the negated a
    return pack(*(half_mul(negate_half(x, neg_a), y, rm) for x, y in zip(elements(a), elements(b))))


def hfma2(a, b, c, rm, neg_a, neg_c):
    return pack(*(half_fma(negate_half(x, neg_a), y, negate_half(z, neg_c), rm)
                  for x, y, z in zip(elements(a), elements(b), elements(c))))


def hmin2(a, b):
    return pack(*(half_min(x, y) for x, y in zip(elements(a), elements(b))))


def hmax2(a, b):
    return pack(*(half_max(x, y) for x, y in zip(elements(a), elements(b))))


def f2h2(a, b, rm):
    return pack(f32_to_half(a, rm), f32_to_half(b, rm))


def h2f(a, func):
    return half_to_f32(elements(a)[func & 1])


def fdot2(a, b, c, rm, neg_a, neg_c):
    """Dot product of the element pairs plus c, exact, with the specials table settled first."""
    a_elems = elements(a)
    b_elems = elements(b)
    c_term = c ^ (BINARY32.sign if neg_c else 0)

    # Return the canonical NaN for a NaN operand
    if any(BINARY16.is_nan(h) for h in a_elems + b_elems) or BINARY32.is_nan(c):
        return CANONICAL_NAN

    # Classify each term as zero, infinite or finite, with its sign and value
    terms = []
    for x, y in zip(a_elems, b_elems):
        sign = BINARY16.negative(x) ^ BINARY16.negative(y) ^ bool(neg_a)
        x_inf, y_inf = BINARY16.is_inf(x), BINARY16.is_inf(y)
        x_zero, y_zero = BINARY16.is_zero(x), BINARY16.is_zero(y)
        if (x_inf and y_zero) or (y_inf and x_zero):
            return CANONICAL_NAN
        if x_inf or y_inf:
            terms.append(("inf", sign, None))
        elif x_zero or y_zero:
            terms.append(("zero", sign, Fraction(0)))
        else:
            product = BINARY16.value(x) * BINARY16.value(y)
            terms.append(("finite", sign, -product if neg_a else product))
    c_sign = BINARY32.negative(c_term)
    if BINARY32.is_inf(c_term):
        terms.append(("inf", c_sign, None))
    elif BINARY32.is_zero(c_term):
        terms.append(("zero", c_sign, Fraction(0)))
    else:
        terms.append(("finite", c_sign, BINARY32.value(c_term)))

    # Settle the infinities
    inf_signs = {sign for kind, sign, _ in terms if kind == "inf"}
    if len(inf_signs) == 2:
        return CANONICAL_NAN
    if inf_signs:
        return BINARY32.inf | (BINARY32.sign if inf_signs.pop() else 0)

    # Settle the exact zero sums
    total = sum(value for _, _, value in terms)
    if total == 0:
        if all(kind == "zero" for kind, _, _ in terms) and len({sign for _, sign, _ in terms}) == 1:
            return BINARY32.sign if terms[0][1] else 0
        return BINARY32.sign if rm == RM_RDN else 0

    # Round the exact sum once. Products that cancel against a nonzero c' land here and give c' exactly.
    return round_exact(total, BINARY32, rm)


def execute(opcode, rm, func, neg_a, neg_c, a, b, c):
    """Result of one new FMA-pipe opcode for one thread."""
    if opcode in ROUNDING_OPCODES and rm > RM_RMM:
        raise ValueError(f"rounding mode {rm} is illegal on {NEW_OPCODES[opcode]}")
    if opcode == OP_HADD2:
        return hadd2(a, b, rm, neg_a, neg_c)
    if opcode == OP_HMUL2:
        return hmul2(a, b, rm, neg_a)
    if opcode == OP_HFMA2:
        return hfma2(a, b, c, rm, neg_a, neg_c)
    if opcode == OP_HMIN2:
        return hmin2(a, b)
    if opcode == OP_HMAX2:
        return hmax2(a, b)
    if opcode == OP_F2H2:
        return f2h2(a, b, rm)
    if opcode == OP_H2F:
        return h2f(a, func)
    if opcode == OP_FDOT2:
        return fdot2(a, b, c, rm, neg_a, neg_c)
    raise ValueError(f"opcode {opcode:#04x} is not a packed FP16 or FDOT2 opcode")


# Worked FDOT2 results of the instruction set, in every mode with both negations clear
FDOT2_WORKED = [
    (0x3C003C00, 0xBC003C00, 0x00000001, 0x00000001),
    (0x00000001, 0x00000001, 0x21800000, 0x27800800),
    (0x3C003C01, 0xBC023C01, 0x2B800000, 0x35800008),
    (0x7BFF7BFF, 0x7BFF7BFF, 0x00000000, 0x4FFFC004),
    (0x80008000, 0x3C003C00, 0x80000000, 0x80000000),
]


def random_float(rng, fmt):
    """Raw bits weighted to subnormals, extremes and specials."""
    r = rng.random()
    sign = rng.getrandbits(1) << (fmt.width - 1)
    top = (1 << fmt.exp_bits) - 1
    if r < 0.4:
        return rng.getrandbits(fmt.width)
    if r < 0.55:
        return sign | rng.randint(1, fmt.frac_mask)
    if r < 0.65:
        return sign | rng.choice([0, fmt.inf, fmt.inf | 1, fmt.inf | (fmt.frac_mask + 1) >> 1, fmt.max_finite])
    exp = rng.choice([1, 2, top - 1, top - 2, fmt.bias, fmt.bias - 1, rng.randint(1, top - 1)])
    frac = rng.choice([0, 1, fmt.frac_mask, rng.getrandbits(fmt.frac_bits),
                       rng.getrandbits(3) << (fmt.frac_bits - 3)])
    return sign | (exp << fmt.frac_bits) | frac


def self_check(count, seed):
    """Compare the exact rounding and FDOT2 with SoftFloat's fused multiply-add."""
    rng = random.Random(seed)
    failures = 0

    def fail(text):
        nonlocal failures
        failures += 1
        if failures <= 10:
            print(f"fp16_ref: MISMATCH {text}", flush=True)

    # Check the worked vectors
    for a, b, c, want in FDOT2_WORKED:
        for rm in range(5):
            seen = fdot2(a, b, c, rm, 0, 0)
            if seen != want:
                fail(f"worked FDOT2 a {a:08x} b {b:08x} c {c:08x} {RM_NAMES[rm]}: {seen:08x}, "
                     f"{want:08x} expected")
    print(f"fp16_ref: {len(FDOT2_WORKED) * 5} worked FDOT2 results checked", flush=True)

    # Compare the exact rounding with SoftFloat in both formats
    for fmt, fused, to_soft in ((BINARY32, sf.f32_mul_add, to_f32), (BINARY16, sf.f16_mul_add, to_f16)):
        checked = 0
        while checked < count:
            a, b, c = (random_float(rng, fmt) for _ in range(3))
            if any(fmt.is_nan(x) or fmt.is_inf(x) for x in (a, b, c)):
                continue
            exact = fmt.value(a) * fmt.value(b) + fmt.value(c)
            if exact == 0:
                continue
            rm = rng.randrange(5)
            set_mode(rm)
            want = from_soft(fused(to_soft(a), to_soft(b), to_soft(c)))
            seen = round_exact(exact, fmt, rm)
            if seen != want:
                fail(f"binary{fmt.width} {a:x}*{b:x}+{c:x} {RM_NAMES[rm]}: {seen:x}, SoftFloat {want:x}")
            checked += 1
        print(f"fp16_ref: {checked} binary{fmt.width} roundings checked against SoftFloat", flush=True)

    # Compare FDOT2 with a binary32 fused multiply-add, the other product a zero of the same sign
    for _ in range(count):
        x = random_float(rng, BINARY16)
        y = random_float(rng, BINARY16)
        c = random_float(rng, BINARY32)
        rm = rng.randrange(5)
        neg_a = rng.getrandbits(1)
        neg_c = rng.getrandbits(1)
        zero_x = x & BINARY16.sign
        zero_y = y & BINARY16.sign
        if rng.getrandbits(1):
            a, b = pack(x, zero_x), pack(y, zero_y)
        else:
            a, b = pack(zero_x, x), pack(zero_y, y)
        set_mode(rm)
        x32 = half_to_f32(x) ^ (BINARY32.sign if neg_a else 0)
        want = from_soft(sf.f32_mul_add(to_f32(x32), to_f32(half_to_f32(y)),
                                        to_f32(c ^ (BINARY32.sign if neg_c else 0))))
        seen = fdot2(a, b, c, rm, neg_a, neg_c)
        if seen != want:
            fail(f"FDOT2 a {a:08x} b {b:08x} c {c:08x} {RM_NAMES[rm]} neg {neg_a}{neg_c}: {seen:08x}, "
                 f"SoftFloat {want:08x}")
    print(f"fp16_ref: {count} single-product FDOT2 results checked against SoftFloat", flush=True)

    # Convert every binary16 value to binary32 and back
    for h in range(1 << 16):
        back = f32_to_half(half_to_f32(h), rng.randrange(5))
        if back != canonical_half(h):
            fail(f"half {h:04x} converts back to {back:04x}")
    print("fp16_ref: every binary16 value converted to binary32 and back", flush=True)

    return failures


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 20000
    failures = self_check(count, 1)
    if failures:
        print(f"fp16_ref: FAIL, {failures} mismatches", flush=True)
        sys.exit(1)
    print("fp16_ref: PASS", flush=True)


if __name__ == "__main__":
    main()
