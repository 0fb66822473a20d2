#!/usr/bin/env python3
"""Test vectors for the reference model's arithmetic and for its interpreter.

FP32 results come from Berkeley SoftFloat (softfloatpy). Binary16 and FDOT2 operands and results come from
the FMA testbench's modules (dv/fma/fp16_vectors.py and dv/fma/fp16_ref.py), and IDP4 results and decode
outcomes from the instruction set's rules.
"""

import argparse
import os
import random
import struct
import sys
from fractions import Fraction

import softfloatpy as sf

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fma"))
import fp16_ref  # noqa: E402
import fp16_vectors  # noqa: E402

CANONICAL_NAN = 0x7FC00000
MAX_FINITE = 0x7F7FFFFF
INF = 0x7F800000
SIGN = 0x80000000

OP_FADD = 0x20
OP_FMUL = 0x21
OP_FFMA = 0x22
OP_FMIN = 0x23
OP_FMAX = 0x24
OP_FSETP = 0x25
OP_F2I = 0x26
OP_I2F = 0x27
OP_IDP4 = 0x11
SINGLE = fp16_ref.BINARY32
HALF = fp16_ref.BINARY16

MODES = {0: "RNE", 1: "RTZ", 2: "RDN", 3: "RUP", 4: "RMM"}
CONDITIONS = ["EQ", "NE", "LT", "LE", "GT", "GE", "NUM", "NAN"]

SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7FC12345,
    0x7F800001, 0xFF800001, 0x7FBFFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80800000,
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x3F800000, 0xBF800000, 0x40000000,
    0x3F000000, 0xBF000000, 0x3FC00000, 0x40200000, 0xC0200000, 0x4F000000, 0xCF000000,
    0x4EFFFFFF, 0xCEFFFFFF, 0x4F800000, 0x4F7FFFFF, 0x7F000000, 0x00400000, 0x34000000,
]


def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def is_inf(bits):
    return (bits & 0x7FFFFFFF) == INF


def exact_value(bits):
    """Exact rational value of a finite FP32 word."""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    mant = fraction if exponent == 0 else fraction | 0x800000
    scale = -149 if exponent == 0 else exponent - 150
    if bits & SIGN:
        mant = -mant
    return Fraction(mant << scale) if scale >= 0 else Fraction(mant, 1 << -scale)


def bits_of(value):
    """FP32 word of an exactly representable value, or None."""
    try:
        bits = struct.unpack(">I", struct.pack(">f", float(value)))[0]
    except OverflowError:
        return None
    return bits if exact_value(bits) == value else None


def make_word(sign, exponent, fraction):
    return (sign << 31) | (exponent << 23) | fraction


class Operands:
    """Operand mixes weighted to specials, subnormals, ties, overflow and cancellation."""

    def __init__(self, rng):
        self.rng = rng

    def short(self, exponent_low=100, exponent_high=154):
        """A normal word with few significant bits, so results land on ties often."""
        rng = self.rng
        bits = rng.randint(1, 13)
        fraction = (rng.getrandbits(bits) | 1) << (23 - bits) if bits < 24 else rng.getrandbits(23)
        return make_word(rng.getrandbits(1), rng.randint(exponent_low, exponent_high), fraction & 0x7FFFFF)

    def any(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.15:
            return rng.choice(SPECIALS)
        if pick < 0.30:
            return make_word(rng.getrandbits(1), 0, rng.getrandbits(23) >> rng.randint(0, 22))
        if pick < 0.40:
            return make_word(rng.getrandbits(1), rng.randint(240, 254), rng.getrandbits(23))
        if pick < 0.50:
            return make_word(rng.getrandbits(1), rng.randint(1, 12), rng.getrandbits(23))
        if pick < 0.75:
            return self.short()
        if pick < 0.97:
            return make_word(rng.getrandbits(1), rng.randint(100, 154), rng.getrandbits(23))
        return rng.getrandbits(32)

    def tie_partner(self, value_bits, low_sign):
        """A word that puts the sum with value_bits on a midpoint, when representable."""
        rng = self.rng
        exponent = (value_bits >> 23) & 0xFF
        lsb = (exponent if exponent else 1) - 150
        odd = 2 * rng.getrandbits(rng.randint(0, 20)) + 1
        partner = bits_of(Fraction(odd) * Fraction(2) ** (lsb - 1))
        if partner is None:
            return self.any()
        return partner | (low_sign << 31)


def rounded_class(exact, result_bits, fmt=SINGLE):
    """Classify a finite exact result, a dyadic Fraction or a pair (n, e) for n * 2^e, against its rounding."""
    if isinstance(exact, Fraction):
        assert exact.denominator & (exact.denominator - 1) == 0
        exact = (exact.numerator, 1 - exact.denominator.bit_length())
    numerator, scale = exact
    classes = []
    if numerator == 0:
        return classes
    magnitude = abs(numerator)
    top = magnitude.bit_length() - 1 + scale
    dropped = max(top, fmt.emin) - fmt.frac_bits - scale
    rest = magnitude & ((1 << dropped) - 1) if dropped > 0 else 0
    if dropped > 0 and rest == 1 << (dropped - 1):
        classes.append("tie")

    # Compare with the largest finite value, (2^(p+1) - 1) * 2^(bias - p)
    largest_mant = (1 << (fmt.frac_bits + 1)) - 1
    largest_exp = fmt.bias - fmt.frac_bits
    if scale >= largest_exp:
        beyond = magnitude << (scale - largest_exp) > largest_mant
    else:
        beyond = magnitude > largest_mant << (largest_exp - scale)
    if fmt.is_inf(result_bits) or (result_bits & ~fmt.sign) == fmt.max_finite and beyond:
        classes.append("overflow")
    elif top < fmt.emin:
        classes.append("tiny")
    if rest:
        classes.append("inexact")
    return classes
    numerator, denominator = abs(exact.numerator), exact.denominator
    top = numerator.bit_length() - denominator.bit_length()
    if (denominator << top if top >= 0 else denominator) > (numerator if top >= 0 else numerator << -top):
        top -= 1
    lsb = max(top, fmt.emin) - fmt.frac_bits
    scaled = Fraction(numerator << -lsb, denominator) if lsb < 0 else Fraction(numerator, denominator << lsb)
    magnitude = abs(exact)
    if scaled.denominator == 2:
        classes.append("tie")
    if fmt.is_inf(result_bits) or (result_bits & ~fmt.sign) == fmt.max_finite and \
            magnitude > fmt.value(fmt.max_finite):
        classes.append("overflow")
    elif top < fmt.emin:
        classes.append("tiny")
    if scaled.denominator != 1:
        classes.append("inexact")
    return classes


class Generator:

    def __init__(self, seed, count, setp_count):
        self.rng = random.Random(seed)
        self.operands = Operands(self.rng)
        self.count = count
        self.setp_count = setp_count
        self.lines = []
        self.stats = {}
        self.nan_fixes = 0
        self.f2i_fixes = 0

    def note(self, name, mode, classes):
        entry = self.stats.setdefault((name, mode), {"vectors": 0})
        entry["vectors"] += 1
        for item in classes:
            entry[item] = entry.get(item, 0) + 1

    def emit(self, op, func, rm, neg_a, neg_c, a, b, c, expect):
        self.lines.append(f"{op:02x} {func:x} {rm:x} {neg_a:x} {neg_c:x} {a:08x} {b:08x} {c:08x} {expect:08x}\n")

    def canonical(self, bits):
        """Every NaN result is the canonical NaN (FP32 arithmetic)."""
        if is_nan(bits):
            if bits != CANONICAL_NAN:
                self.nan_fixes += 1
            return CANONICAL_NAN
        return bits

    def arithmetic_classes(self, exact, result, terms):
        """Classes of a result, where terms are the exact values summed."""
        if exact is None:
            return ["nan"] if is_nan(result) else []
        classes = rounded_class(exact, result)
        if exact == 0 and all(term != 0 for term in terms):
            classes.append("cancel")
        return classes

    # FADD with each negation pair
    def fadd(self, rm):
        rng = self.rng
        for index in range(self.count):
            neg_a, neg_c = index & 1, (index >> 1) & 1
            a = self.operands.any()
            pick = rng.random()
            effective_a = (a >> 31) ^ neg_a
            if pick < 0.25:
                b = self.operands.any()
            elif pick < 0.45:
                # Cancel: equal or nearby magnitude of the opposite effective sign
                magnitude = a & 0x7FFFFFFF
                if rng.random() < 0.5 and magnitude < INF:
                    magnitude = max(0, min(MAX_FINITE, magnitude + rng.randint(-3, 3)))
                b = magnitude | ((effective_a ^ 1 ^ neg_c) << 31)
            elif pick < 0.70:
                a = self.operands.short(1, 254)
                b = self.operands.tie_partner(a, rng.getrandbits(1))
            elif pick < 0.85:
                a = make_word(rng.getrandbits(1), rng.randint(252, 254), rng.getrandbits(23))
                b = make_word((a >> 31) ^ neg_a ^ neg_c, rng.randint(250, 254), rng.getrandbits(23))
            else:
                a = make_word(rng.getrandbits(1), rng.randint(0, 3), rng.getrandbits(23))
                b = make_word(rng.getrandbits(1), rng.randint(0, 3), rng.getrandbits(23))
            x = a ^ (neg_a << 31)
            y = b ^ (neg_c << 31)
            result = self.canonical(to_bits(sf.f32_add(to_float(x), to_float(y))))
            exact, terms = None, []
            if not (is_nan(x) or is_nan(y) or is_inf(x) or is_inf(y)):
                terms = [exact_value(x), exact_value(y)]
                exact = sum(terms)
            self.emit(OP_FADD, 0, rm, neg_a, neg_c, a, b, 0, result)
            self.note("FADD", MODES[rm], self.arithmetic_classes(exact, result, terms))

    # FMUL with and without negation
    def fmul(self, rm):
        rng = self.rng
        for index in range(self.count):
            neg = index & 1
            pick = rng.random()
            if pick < 0.30:
                a, b = self.operands.any(), self.operands.any()
            elif pick < 0.60:
                # Odd short significands whose product has 24 to 26 bits
                width = rng.randint(10, 15)
                a = make_word(rng.getrandbits(1), rng.randint(100, 154),
                              ((rng.getrandbits(width - 1) << 1 | 1) << (24 - width)) & 0x7FFFFF)
                width = 26 - width + rng.randint(-1, 0)
                b = make_word(rng.getrandbits(1), rng.randint(100, 154),
                              ((rng.getrandbits(width - 1) << 1 | 1) << (24 - width)) & 0x7FFFFF)
            elif pick < 0.75:
                # Products near the overflow threshold
                exponent = rng.randint(190, 200)
                a = make_word(rng.getrandbits(1), exponent, rng.getrandbits(23))
                b = make_word(rng.getrandbits(1), 254 + 127 - exponent - rng.randint(-1, 1), rng.getrandbits(23))
            else:
                # Products in and below the subnormal range
                exponent = rng.randint(20, 60)
                a = self.operands.short(exponent, exponent) if rng.random() < 0.5 else \
                    make_word(rng.getrandbits(1), exponent, rng.getrandbits(23))
                b = make_word(rng.getrandbits(1), max(1, 127 - 126 - exponent + 127 - rng.randint(-2, 26)),
                              rng.getrandbits(23))
            x = a ^ (neg << 31)
            result = self.canonical(to_bits(sf.f32_mul(to_float(x), to_float(b))))
            exact = None
            if not (is_nan(x) or is_nan(b) or is_inf(x) or is_inf(b)):
                exact = exact_value(x) * exact_value(b)
            self.emit(OP_FMUL, 0, rm, neg, 0, a, b, 0, result)
            self.note("FMUL", MODES[rm], self.arithmetic_classes(exact, result, [0]))

    # FFMA with each negation pair
    def ffma(self, rm):
        rng = self.rng
        for index in range(self.count):
            neg_a, neg_c = index & 1, (index >> 1) & 1
            pick = rng.random()
            if pick < 0.25:
                a, b, c = self.operands.any(), self.operands.any(), self.operands.any()
            else:
                a = self.operands.short(90, 164)
                b = self.operands.short(90, 164)
                product = to_bits(sf.f32_mul(to_float(a ^ (neg_a << 31)), to_float(b)))
                if is_nan(product) or is_inf(product):
                    c = self.operands.any()
                elif pick < 0.50:
                    # Cancel against the rounded product
                    magnitude = product & 0x7FFFFFFF
                    magnitude = max(0, min(MAX_FINITE, magnitude + rng.randint(-2, 2)))
                    c = magnitude | (((product >> 31) ^ 1 ^ neg_c) << 31)
                elif pick < 0.75:
                    c = self.operands.tie_partner(product, rng.getrandbits(1))
                elif pick < 0.85:
                    # Addend far below or far above the product
                    exponent = (product >> 23) & 0xFF
                    shift = rng.choice([-60, -40, -26, -25, -24, 24, 25, 26, 40])
                    c = make_word(rng.getrandbits(1), max(0, min(254, exponent + shift)), rng.getrandbits(23))
                else:
                    # Results near the overflow threshold and in the subnormal range
                    if rng.random() < 0.5:
                        a = make_word(rng.getrandbits(1), rng.randint(190, 200), rng.getrandbits(23))
                        b = make_word(rng.getrandbits(1), 381 - ((a >> 23) & 0xFF) + rng.randint(-1, 1),
                                      rng.getrandbits(23))
                        c = make_word(rng.getrandbits(1), rng.randint(240, 254), rng.getrandbits(23))
                    else:
                        a = make_word(rng.getrandbits(1), rng.randint(20, 60), rng.getrandbits(23))
                        b = make_word(rng.getrandbits(1), max(1, 128 - ((a >> 23) & 0xFF) - rng.randint(0, 25)),
                                      rng.getrandbits(23))
                        c = make_word(rng.getrandbits(1), rng.randint(0, 2), rng.getrandbits(23))
            x = a ^ (neg_a << 31)
            z = c ^ (neg_c << 31)
            result = self.canonical(to_bits(sf.f32_mul_add(to_float(x), to_float(b), to_float(z))))
            exact, terms = None, []
            if not any(is_nan(w) or is_inf(w) for w in (x, b, z)):
                terms = [exact_value(x) * exact_value(b), exact_value(z)]
                exact = sum(terms)
            self.emit(OP_FFMA, 0, rm, neg_a, neg_c, a, b, c, result)
            self.note("FFMA", MODES[rm], self.arithmetic_classes(exact, result, terms))

    def pair(self):
        """Operand pairs for FMIN, FMAX and FSETP."""
        rng = self.rng
        pick = rng.random()
        a = self.operands.any()
        if pick < 0.25:
            return a, a
        if pick < 0.45:
            return a, a ^ SIGN
        if pick < 0.60:
            return a, max(0, min(0xFFFFFFFF, a + rng.randint(-2, 2)))
        if pick < 0.70:
            return rng.choice([0, SIGN]), rng.choice([0, SIGN])
        return a, self.operands.any()

    # FMIN and FMAX: minimumNumber and maximumNumber (FP32 arithmetic)
    def min_max(self):
        for op, name in ((OP_FMIN, "FMIN"), (OP_FMAX, "FMAX")):
            for _ in range(self.count):
                a, b = self.pair()
                if is_nan(a) and is_nan(b):
                    result = CANONICAL_NAN
                elif is_nan(a):
                    result = b
                elif is_nan(b):
                    result = a
                elif (a | b) & 0x7FFFFFFF == 0 and a != b:
                    result = (a | b) if op == OP_FMIN else (a & b)
                else:
                    a_first = sf.f32_lt_quiet(to_float(a), to_float(b))
                    if op == OP_FMAX:
                        a_first = sf.f32_lt_quiet(to_float(b), to_float(a))
                    result = a if a_first else b
                self.emit(op, 0, 0, 0, 0, a, b, 0, result)
                classes = ["nan"] if is_nan(a) or is_nan(b) else []
                if is_nan(a) and is_nan(b):
                    classes.append("both_nan")
                if (a | b) & 0x7FFFFFFF == 0 and a != b:
                    classes.append("zeros")
                self.note(name, "-", classes)

    # FSETP in every condition (FP compare conditions)
    def setp(self):
        for cond, name in enumerate(CONDITIONS):
            for _ in range(self.setp_count):
                a, b = self.pair()
                x, y = to_float(a), to_float(b)
                unordered = is_nan(a) or is_nan(b)
                result = {
                    "EQ": sf.f32_eq(x, y),
                    "NE": not sf.f32_eq(x, y),
                    "LT": sf.f32_lt_quiet(x, y),
                    "LE": sf.f32_le_quiet(x, y),
                    "GT": sf.f32_lt_quiet(y, x),
                    "GE": sf.f32_le_quiet(y, x),
                    "NUM": not unordered,
                    "NAN": unordered,
                }[name]
                self.emit(OP_FSETP, cond, 0, 0, 0, a, b, 0, int(result))
                self.note("FSETP." + name, "-", ["nan"] if unordered else [])

    # F2I and F2IU, saturating out of range (FP32 arithmetic)
    def f2i(self, rm):
        rng = self.rng
        for is_unsigned, name in ((0, "F2I"), (1, "F2IU")):
            for _ in range(self.count):
                pick = rng.random()
                if pick < 0.25:
                    a = self.operands.any()
                elif pick < 0.50:
                    # Halves and quarters, which round on ties
                    value = Fraction(rng.randint(-2**rng.randint(1, 24), 2**rng.randint(1, 24)), rng.choice([2, 4]))
                    a = bits_of(value)
                    if a is None:
                        a = self.operands.any()
                elif pick < 0.75:
                    # The edges of both ranges
                    a = make_word(rng.getrandbits(1), rng.randint(156, 160), rng.getrandbits(23))
                else:
                    a = make_word(rng.getrandbits(1), rng.randint(110, 158), rng.getrandbits(23))
                low, high = (0, 2**32 - 1) if is_unsigned else (-2**31, 2**31 - 1)
                low_word, high_word = (0, 0xFFFFFFFF) if is_unsigned else (0x80000000, 0x7FFFFFFF)
                classes = []
                x = to_float(a)
                if is_nan(a):
                    expect = high_word
                    classes.append("saturate")
                else:
                    rounded = to_bits(sf.f32_round_to_int(x, sf.RoundingMode(rm), False))
                    if is_inf(rounded) or not low <= exact_value(rounded) <= high:
                        negative = bool(rounded & SIGN)
                        expect = low_word if negative else high_word
                        classes.append("saturate")
                    else:
                        expect = int(exact_value(rounded)) & 0xFFFFFFFF
                        value = exact_value(a)
                        if value.denominator == 2:
                            classes.append("tie")
                        if value.denominator != 1:
                            classes.append("inexact")
                convert = sf.f32_to_ui32 if is_unsigned else sf.f32_to_i32
                raw = convert(x, sf.RoundingMode(rm), False).to_int() & 0xFFFFFFFF
                if raw != expect:
                    self.f2i_fixes += 1
                self.emit(OP_F2I, is_unsigned, rm, 0, 0, a, 0, 0, expect)
                self.note(name, MODES[rm], classes)

    # I2F and I2FU
    def i2f(self, rm):
        rng = self.rng
        edges = [0, 1, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x80000001, 0x01000001, 0xFEFFFFFF, 0x00FFFFFF]
        for is_unsigned, name in ((0, "I2F"), (1, "I2FU")):
            for _ in range(self.count):
                pick = rng.random()
                if pick < 0.05:
                    a = rng.choice(edges)
                elif pick < 0.45:
                    # Integers of 25 to 32 bits that sit on a tie
                    width = rng.randint(25, 32)
                    drop = width - 24
                    magnitude = ((rng.getrandbits(23) | (1 << 23)) << drop) | (1 << (drop - 1))
                    a = magnitude & 0xFFFFFFFF
                    if not is_unsigned and rng.random() < 0.5 and magnitude <= 2**31:
                        a = (-magnitude) & 0xFFFFFFFF
                elif pick < 0.70:
                    a = rng.getrandbits(rng.randint(1, 32))
                else:
                    a = rng.getrandbits(32)
                value = a if is_unsigned else a - (a >> 31 << 32)
                if is_unsigned:
                    result = to_bits(sf.ui32_to_f32(sf.UInt32.from_int(a)))
                else:
                    result = to_bits(sf.i32_to_f32(sf.Int32.from_int(value)))
                self.emit(OP_I2F, is_unsigned, rm, 0, 0, a, 0, 0, result)
                self.note(name, MODES[rm], rounded_class(Fraction(value), result))

    def run(self):
        sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
        for rm, mode in MODES.items():
            sf.set_rounding_mode(sf.RoundingMode(rm))
            print(f"  generating {mode}", flush=True)
            self.fadd(rm)
            self.fmul(rm)
            self.ffma(rm)
            self.f2i(rm)
            self.i2f(rm)
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        self.min_max()
        self.setp()


def idp4_products(a, b, func):
    """Sum of the four byte products, with the signedness that func selects."""
    total = 0
    for index in range(4):
        x = (a >> (8 * index)) & 0xFF
        y = (b >> (8 * index)) & 0xFF
        if not func & 1:
            x -= (x & 0x80) << 1
        if not func & 2:
            y -= (y & 0x80) << 1
        total += x * y
    return total


def idp4_result(a, b, c, func):
    return (c + idp4_products(a, b, func)) & 0xFFFFFFFF


def units(bits, fmt):
    """Signed value of a finite word in units of the format's smallest subnormal."""
    exponent = (bits & fmt.exp_mask) >> fmt.frac_bits
    mant = bits & fmt.frac_mask
    if exponent:
        mant = (mant | (1 << fmt.frac_bits)) << (exponent - 1)
    return -mant if fmt.negative(bits) else mant


# Smallest subnormals, 2^-24 and 2^-149
HALF_UNIT = HALF.emin - HALF.frac_bits
SINGLE_UNIT = SINGLE.emin - SINGLE.frac_bits

READS_ABC = (OP_IDP4, fp16_ref.OP_HFMA2, fp16_ref.OP_FDOT2)
IDP4_BYTES = [0x00, 0x01, 0x7F, 0x80, 0x81, 0xFF]
IDP4_ADDENDS = [0x00000000, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x80000001, 0x7FFFFF00]
REGISTER_COUNTS = [4, 8, 16, 32, 48, 63, 64]


class HalfGenerator:
    """Vectors of the packed FP16, FDOT2 and IDP4 opcodes, and interpreter runs of them.

    The packed FP16 and FDOT2 operands are those of the FMA testbench (dv/fma/fp16_vectors.py).
    """

    def __init__(self, generator, seed, count, idp4_count, inst_count, extra_count=100):
        self.out = generator
        self.rng = random.Random((seed << 8) | 0x16)
        self.half = fp16_vectors.HalfOperands(self.rng)
        self.count = count
        self.idp4_count = idp4_count
        self.inst_count = inst_count
        self.extra_count = extra_count
        self.worked_errors = []

    def idp4_operands(self):
        rng = self.rng
        all_extreme = rng.random() < 0.2
        words = []
        for _ in range(2):
            word = 0
            for index in range(4):
                byte = rng.choice(IDP4_BYTES) if all_extreme or rng.random() < 0.5 else rng.getrandbits(8)
                word |= byte << (8 * index)
            words.append(word)
        c = rng.choice(IDP4_ADDENDS) if rng.random() < 0.4 else rng.getrandbits(32)
        return words[0], words[1], c

    def operands(self, op):
        """Register values a, b and c for one thread of op."""
        if op == OP_IDP4:
            return self.idp4_operands()
        return fp16_vectors.OPERANDS[op][0](self.half)

    def dot_products(self, a, b, neg_a):
        """The two exact products in units of 2^-48, or None when an element is not finite."""
        elements = fp16_ref.elements(a) + fp16_ref.elements(b)
        if any(HALF.is_nan(h) or HALF.is_inf(h) for h in elements):
            return None
        sign = -1 if neg_a else 1
        return [sign * units(x, HALF) * units(y, HALF) for x, y in zip(fp16_ref.elements(a), fp16_ref.elements(b))]

    # Classes that the statistics count, per element where the result is packed
    def classes(self, op, func, neg_a, neg_c, a, b, c, result):
        found = set()
        if op == OP_IDP4:
            wide = [(w >> (8 * i)) & 0xFF for w in (a, b) for i in range(4)]
            if all(byte in IDP4_BYTES for byte in wide):
                found.add("extreme")
            if not 0 <= c + idp4_products(a, b, func) < 1 << 32:
                found.add("wrap")
            return found
        if op == fp16_ref.OP_FDOT2:
            return self.dot_classes(a, b, c, neg_a, neg_c, result)
        if op == fp16_ref.OP_F2H2:
            for word, element in zip((a, b), fp16_ref.elements(result)):
                if is_nan(word):
                    found.add("nan")
                elif not is_inf(word) and word & 0x7FFFFFFF:
                    found.update(rounded_class(exact_value(word), element, HALF))
            return found
        if op == fp16_ref.OP_H2F:
            element = fp16_ref.elements(a)[func & 1]
            if HALF.is_nan(element):
                found.add("nan")
            elif element & 0x7C00 == 0 and element & 0x3FF:
                found.add("subnormal")
            return found
        for x, y, z, element in zip(*(fp16_ref.elements(word) for word in (a, b, c, result))):
            if op in (fp16_ref.OP_HMIN2, fp16_ref.OP_HMAX2):
                if HALF.is_nan(x) or HALF.is_nan(y):
                    found.add("nan")
                if HALF.is_nan(x) and HALF.is_nan(y):
                    found.add("both_nan")
                if (x | y) & 0x7FFF == 0 and x != y:
                    found.add("zeros")
                continue
            if HALF.is_nan(element):
                found.add("nan")
            x ^= neg_a << 15
            y ^= neg_c << 15 if op == fp16_ref.OP_HADD2 else 0
            z ^= neg_c << 15
            words = (x, y, z) if op == fp16_ref.OP_HFMA2 else (x, y)
            if any(HALF.is_nan(w) or HALF.is_inf(w) for w in words):
                continue

            # Exact terms in units of 2^-48
            if op == fp16_ref.OP_HADD2:
                terms = [units(x, HALF) << -HALF_UNIT, units(y, HALF) << -HALF_UNIT]
            elif op == fp16_ref.OP_HMUL2:
                terms = [units(x, HALF) * units(y, HALF)]
            else:
                terms = [units(x, HALF) * units(y, HALF), units(z, HALF) << -HALF_UNIT]
            exact = sum(terms)
            found.update(rounded_class((exact, 2 * HALF_UNIT), element, HALF))
            if exact == 0 and len(terms) == 2 and all(term != 0 for term in terms):
                found.add("cancel")
        return found

    def dot_classes(self, a, b, c, neg_a, neg_c, result):
        found = set()
        if result == CANONICAL_NAN:
            found.add("nan")
        products = self.dot_products(a, b, neg_a)
        if products is None or is_nan(c) or is_inf(c):
            if is_inf(result):
                found.add("inf")
            return found

        # Sum in units of 2^-149
        terms = [product << (2 * HALF_UNIT - SINGLE_UNIT) for product in products]
        terms.append(units(c ^ (neg_c << 31), SINGLE))
        total = sum(terms)
        if products[0] != 0 and sum(products) == 0:
            found.add("cancel")
        if total == 0:
            found.add("zero")
            if any(terms):
                found.add("cancel")
        else:
            found.update(rounded_class((total, SINGLE_UNIT), result))
        return found

    def emit(self, op, func, rm, neg_a, neg_c, a, b, c):
        if op == OP_IDP4:
            name, mode = f"IDP4.F{func}", "-"
            result = idp4_result(a, b, c, func)
        else:
            name, mode = fp16_ref.NEW_OPCODES[op], MODES.get(rm, f"rm{rm}")
            result = fp16_ref.execute(op, rm, func, neg_a, neg_c, a, b, c)
        self.out.emit(op, func, rm, neg_a, neg_c, a, b, c, result)
        self.out.note(name, mode, self.classes(op, func, neg_a, neg_c, a, b, c, result))
        return result

    # Random vectors of every new FMA-pipe opcode in one rounding mode field value
    def fma_pipe(self, rm):
        for op, (_, funcs) in fp16_vectors.OPERANDS.items():
            for index in range(self.count):
                a, b, c = self.operands(op)
                self.emit(op, self.rng.choice(funcs), rm, index & 1, (index >> 1) & 1, a, b, c)

    # Directed vectors of the FMA testbench, with FDOT2's worked results checked against the reference
    def directed(self):
        worked = {(a, b, c): want for a, b, c, want in fp16_ref.FDOT2_WORKED}
        for op, rm, func, neg_a, neg_c, a, b, c in fp16_vectors.directed_cases():
            seen = self.emit(op, func, rm, neg_a, neg_c, a, b, c)
            want = worked.get((a, b, c))
            if op == fp16_ref.OP_FDOT2 and not neg_a and not neg_c and want is not None and seen != want:
                self.worked_errors.append(f"FDOT2 a={a:08x} b={b:08x} c={c:08x} {MODES[rm]}: reference {seen:08x}, "
                                          f"worked result {want:08x}")

    # Cases that the shared mixes reach less often: an HFMA2 addend that is exactly minus the product, FDOT2
    # products that cancel exactly against a subnormal c, and FDOT2 products of one sign against the largest
    # finite c of that sign
    def supplement(self, rm):
        half = self.half
        for index in range(self.extra_count):
            neg_a, neg_c = index & 1, (index >> 1) & 1
            elements = []
            for _ in range(2):
                x = fp16_vectors.make16(half.sign(), self.rng.randint(10, 20), half.short_frac(3))
                y = fp16_vectors.make16(half.sign(), self.rng.randint(10, 20), half.short_frac(3))
                product = fp16_ref.half_mul(x ^ (neg_a << 15), y, fp16_ref.RM_RNE)
                elements.append((x, y, product ^ 0x8000 ^ (neg_c << 15)))
            a, b, c = (fp16_ref.pack(low, high) for low, high in zip(*elements))
            self.emit(fp16_ref.OP_HFMA2, self.rng.randrange(8), rm, neg_a, neg_c, a, b, c)

            x, y = half.normal(1, 30), half.normal(1, 30)
            c = fp16_vectors.make32(half.sign(), 0, max(1, self.rng.getrandbits(23)))
            self.emit(fp16_ref.OP_FDOT2, self.rng.randrange(8), rm, neg_a, neg_c, fp16_ref.pack(x, x),
                      fp16_ref.pack(y, y ^ 0x8000), c)

            sign = half.sign()
            large = [half.normal(28, 30) & 0x7FFF for _ in range(4)]
            a = fp16_ref.pack(large[0], large[1])
            b = fp16_ref.pack(large[2] | sign << 15, large[3] | sign << 15)
            c = MAX_FINITE | (sign ^ neg_a ^ neg_c) << 31
            self.emit(fp16_ref.OP_FDOT2, self.rng.randrange(8), rm, neg_a, neg_c, a, b, c)

    def idp4(self):
        for func in range(4):
            for _ in range(self.idp4_count):
                self.emit(OP_IDP4, func, 0, 0, 0, *self.idp4_operands())

    # One instruction on a fresh warp: legality, register-count traps, sources, guard and result
    def instructions(self):
        rng = self.rng
        for op in [OP_IDP4] + list(fp16_ref.NEW_OPCODES):
            name = "IDP4" if op == OP_IDP4 else fp16_ref.NEW_OPCODES[op]
            for _ in range(self.inst_count):
                registers = rng.choice(REGISTER_COUNTS)
                rd, ra, rb, rc = (rng.randrange(registers) if registers == 64 or rng.random() < 0.93 else
                                  rng.randrange(registers, 64) for _ in range(4))
                b_imm = int(rng.random() < 0.15)
                if rng.random() < 0.25:
                    func = rng.randrange(8)
                else:
                    func = rng.randrange({OP_IDP4: 4, fp16_ref.OP_H2F: 2}.get(op, 8))
                rm = rng.randrange(8) if rng.random() < 0.25 else rng.randrange(5)
                neg_a, neg_c = rng.getrandbits(1), rng.getrandbits(1)
                guard_en = int(rng.random() < 0.2)
                guard_neg, guard_pred = rng.getrandbits(1), rng.getrandbits(2)
                inst = (op << 58 | guard_en << 57 | guard_neg << 56 | guard_pred << 54 | rd << 48 | ra << 42 |
                        rb << 36 | b_imm << 35 | func << 32 | rc << 26 | rm << 23 | neg_a << 22 | neg_c << 21 |
                        rng.getrandbits(21))

                # Registers as the testbench fills them: a, then b, then c
                a, b, c = self.operands(op)
                values = {ra: a}
                values[rb] = b
                values[rc] = c

                # Decode outcome from the instruction set's rules
                illegal = (op == OP_IDP4 and (b_imm or func > 3)) or (op == fp16_ref.OP_H2F and func > 1) or \
                    (op in fp16_ref.ROUNDING_OPCODES and rm > 4)
                if op in READS_ABC:
                    reads = {ra, rb, rc}
                elif op == fp16_ref.OP_H2F:
                    reads = {ra}
                else:
                    reads = {ra, rb}
                if illegal:
                    cause = 1
                elif max(reads | {rd}) >= registers:
                    cause = 2
                else:
                    cause = 0

                # Predicates start clear, so a guard passes only when it is negated
                value = values.get(rd, 0)
                if cause == 0 and (not guard_en or guard_neg):
                    x, y, z = values[ra], values[rb], values[rc]
                    if op == OP_IDP4:
                        value = idp4_result(x, y, z, func)
                    else:
                        value = fp16_ref.execute(op, rm, func, neg_a, neg_c, x, y, z)
                self.out.lines.append(
                    f"i {inst:016x} {registers:x} {a:08x} {b:08x} {c:08x} {cause:x} {value:08x}\n")
                self.out.note("run." + name, "-", [["exec", "ill", "range"][cause]])

    def run(self):
        for rm, mode in MODES.items():
            print(f"  generating packed FP16 and FDOT2, rm field {mode}", flush=True)
            self.fma_pipe(rm)
            self.supplement(rm)
        print("  generating directed packed FP16 and FDOT2 vectors, IDP4 and interpreter runs", flush=True)
        self.directed()
        self.idp4()
        self.instructions()


# Each rounding operation must reach these cases in every mode
REQUIRED = {
    "FADD": ["tie", "overflow", "tiny", "cancel", "nan"],
    "FMUL": ["tie", "overflow", "tiny", "nan"],
    "FFMA": ["tie", "overflow", "tiny", "cancel", "nan"],
    "F2I": ["tie", "saturate"],
    "F2IU": ["tie", "saturate"],
    "I2F": ["tie"],
    "I2FU": ["tie"],
    "FMIN": ["nan", "both_nan", "zeros"],
    "FMAX": ["nan", "both_nan", "zeros"],
    "HADD2": ["tie", "overflow", "tiny", "cancel", "nan"],
    "HMUL2": ["tie", "overflow", "tiny", "nan"],
    "HFMA2": ["tie", "overflow", "tiny", "cancel", "nan"],
    "HMIN2": ["nan", "both_nan", "zeros"],
    "HMAX2": ["nan", "both_nan", "zeros"],
    "F2H2": ["tie", "overflow", "tiny", "nan"],
    "H2F": ["nan", "subnormal"],
    "FDOT2": ["tie", "tiny", "cancel", "nan", "inf", "zero"],
    "run.HMIN2": ["exec", "range"],
    "run.HMAX2": ["exec", "range"],
}
for _name in ("IDP4.F0", "IDP4.F1", "IDP4.F2", "IDP4.F3"):
    REQUIRED[_name] = ["extreme", "wrap"]
for _name in ("IDP4", "HADD2", "HMUL2", "HFMA2", "F2H2", "H2F", "FDOT2"):
    REQUIRED["run." + _name] = ["exec", "ill", "range"]

# The products stay below 2^33, so FDOT2 passes the largest finite value only where a directed mode rounds
# a c next to it away from zero
REQUIRED_IN_MODE = {("FDOT2", "RDN"): ["overflow"], ("FDOT2", "RUP"): ["overflow"]}
REQUIRED_MIN = 50


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=8000, help="vectors per operation and mode")
    parser.add_argument("--setp-count", type=int, default=4000, help="vectors per compare condition")
    parser.add_argument("--half-count", type=int, default=2000,
                        help="vectors per packed FP16 or FDOT2 opcode and rounding mode field")
    parser.add_argument("--idp4-count", type=int, default=2000, help="IDP4 vectors per func value")
    parser.add_argument("--inst-count", type=int, default=1000, help="interpreter runs per new opcode")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    print(f"FP vectors: seed {args.seed}, {args.count} per operation and mode", flush=True)
    generator = Generator(args.seed, args.count, args.setp_count)
    generator.run()
    half_generator = HalfGenerator(generator, args.seed, args.half_count, args.idp4_count, args.inst_count)
    half_generator.run()
    with open(args.out, "w") as out:
        out.writelines(generator.lines)
        out.write(f"end {len(generator.lines)}\n")

    # Report the mix and check that every required case is present
    short = []
    keys = ["tie", "inexact", "overflow", "tiny", "cancel", "saturate", "nan", "both_nan", "zeros", "zero", "inf",
            "subnormal", "extreme", "wrap", "exec", "ill", "range"]
    print(f"{'operation':<10} {'mode':<4} {'vectors':>7} " + " ".join(f"{k:>8}" for k in keys), flush=True)
    for (name, mode), entry in generator.stats.items():
        print(f"{name:<10} {mode:<4} {entry['vectors']:>7} " + " ".join(f"{entry.get(k, 0):>8}" for k in keys))
        # Directed vectors with a mode field of 5 to 7, on opcodes that ignore it, have no quota
        if mode not in MODES.values() and mode != "-":
            continue
        for item in REQUIRED.get(name, []) + REQUIRED_IN_MODE.get((name, mode), []):
            if entry.get(item, 0) < REQUIRED_MIN:
                short.append(f"{name} {mode} {item} {entry.get(item, 0)}")
    print(f"FP vectors: {len(generator.lines)} written to {args.out}")
    print(f"FP vectors: {generator.nan_fixes} NaN results set to the canonical NaN, "
          f"{generator.f2i_fixes} conversions where the library's value differs from the saturation rule")
    for line in half_generator.worked_errors:
        print(f"FP vectors: the reference misses a worked result of the instruction set: {line}")
    if short:
        print(f"FP vectors: fewer than {REQUIRED_MIN} vectors of a required case:")
        for line in short:
            print("  " + line)
    return 1 if short or half_generator.worked_errors else 0


if __name__ == "__main__":
    sys.exit(main())
