#!/usr/bin/env python3
"""FP32 test vectors for the reference model, with results from Berkeley SoftFloat (softfloatpy)."""

import argparse
import random
import struct
import sys
from fractions import Fraction

import softfloatpy as sf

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


def rounded_class(exact, result_bits):
    """Classify a finite exact result against its FP32 rounding."""
    classes = []
    if exact == 0:
        return classes
    numerator, denominator = abs(exact.numerator), exact.denominator
    top = numerator.bit_length() - denominator.bit_length()
    if (denominator << top if top >= 0 else denominator) > (numerator if top >= 0 else numerator << -top):
        top -= 1
    lsb = max(top - 23, -149)
    scaled = Fraction(numerator << -lsb, denominator) if lsb < 0 else Fraction(numerator, denominator << lsb)
    magnitude = abs(exact)
    if scaled.denominator == 2:
        classes.append("tie")
    if is_inf(result_bits) or (result_bits & 0x7FFFFFFF) == MAX_FINITE and magnitude > exact_value(MAX_FINITE):
        classes.append("overflow")
    elif top < -126:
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
}
REQUIRED_MIN = 50


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=8000, help="vectors per operation and mode")
    parser.add_argument("--setp-count", type=int, default=4000, help="vectors per compare condition")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    print(f"FP vectors: seed {args.seed}, {args.count} per operation and mode", flush=True)
    generator = Generator(args.seed, args.count, args.setp_count)
    generator.run()
    with open(args.out, "w") as out:
        out.writelines(generator.lines)
        out.write(f"end {len(generator.lines)}\n")

    # Report the mix and check that every required case is present
    short = []
    keys = ["tie", "inexact", "overflow", "tiny", "cancel", "saturate", "nan", "both_nan", "zeros"]
    print(f"{'operation':<10} {'mode':<4} {'vectors':>7} " + " ".join(f"{k:>8}" for k in keys), flush=True)
    for (name, mode), entry in generator.stats.items():
        print(f"{name:<10} {mode:<4} {entry['vectors']:>7} " + " ".join(f"{entry.get(k, 0):>8}" for k in keys))
        for item in REQUIRED.get(name, []):
            if entry.get(item, 0) < REQUIRED_MIN:
                short.append(f"{name} {mode} {item} {entry.get(item, 0)}")
    print(f"FP vectors: {len(generator.lines)} written to {args.out}")
    print(f"FP vectors: {generator.nan_fixes} NaN results set to the canonical NaN, "
          f"{generator.f2i_fixes} conversions where the library's value differs from the saturation rule")
    if short:
        print(f"FP vectors: fewer than {REQUIRED_MIN} vectors of a required case:")
        for line in short:
            print("  " + line)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
