"""Operands and directed cases of the packed FP16 and FDOT2 opcodes."""

from fractions import Fraction

import fp16_ref as ref
from fp16_ref import BINARY16, BINARY32, pack

SIGN16 = 0x8000
SIGN32 = 0x80000000


def make16(sign, exp, frac):
    return (sign << 15) | ((exp & 0x1F) << 10) | (frac & 0x3FF)


def make32(sign, exp, frac):
    return (sign << 31) | ((exp & 0xFF) << 23) | (frac & 0x7FFFFF)


def exact32(value):
    """Binary32 bits of a value that binary32 holds exactly."""
    if value == 0:
        return 0
    bits = ref.round_exact(value, BINARY32, ref.RM_RTZ)
    if BINARY32.value(bits) != value:
        raise ValueError(f"{value} is not a binary32 value")
    return bits


def power16(exp, sign=0):
    """Binary16 bits of +-2**exp, exp from -24 to 15."""
    if exp < -14:
        return (sign << 15) | (1 << (exp + 24))
    return make16(sign, exp + 15, 0)


class HalfOperands:
    """Draws binary16 elements, and binary32 values for c and F2H2, from weighted classes."""

    def __init__(self, rng):
        self.rng = rng

    def sign(self):
        return self.rng.getrandbits(1)

    def frac(self):
        return self.rng.getrandbits(10)

    def short_frac(self, bits):
        # Keep only the top bits so that products and sums land on exact ties
        return self.rng.getrandbits(bits) << (10 - bits) if bits else 0

    def normal(self, lo=1, hi=30):
        return make16(self.sign(), self.rng.randint(lo, hi), self.frac())

    def subnormal(self):
        r = self.rng.random()
        if r < 0.3:
            frac = 1 << self.rng.randint(0, 9)
        elif r < 0.45:
            frac = self.rng.choice([1, 2, 3, 0x3FF, 0x200, 0x201])
        else:
            frac = max(1, self.frac())
        return make16(self.sign(), 0, frac)

    def special(self):
        r = self.rng.random()
        if r < 0.3:
            return make16(self.sign(), 0, 0)
        if r < 0.5:
            return make16(self.sign(), 0x1F, 0)
        if r < 0.75:
            return make16(self.sign(), 0x1F, 0x200 | self.rng.getrandbits(9))
        return make16(self.sign(), 0x1F, max(1, self.rng.getrandbits(9)))

    def extreme(self):
        exp = self.rng.choice([1, 1, 2, 29, 30, 30, 14, 15, 16])
        frac = self.rng.choice([0, 0x3FF, 1, self.frac()])
        return make16(self.sign(), exp, frac)

    def any(self):
        r = self.rng.random()
        if r < 0.40:
            return self.rng.getrandbits(16)
        if r < 0.55:
            return self.normal(8, 22)
        if r < 0.72:
            return self.subnormal()
        if r < 0.85:
            return self.special()
        return self.extreme()

    def near(self, ref_bits, spread):
        exp = (ref_bits >> 10) & 0x1F
        exp = min(30, max(0, exp + self.rng.randint(-spread, spread)))
        return make16(self.sign(), exp, self.frac())

    def any32(self):
        r = self.rng.random()
        if r < 0.3:
            return self.rng.getrandbits(32)
        if r < 0.6:
            return make32(self.sign(), self.rng.randint(100, 154), self.rng.getrandbits(23))
        if r < 0.75:
            return make32(self.sign(), 0, max(1, self.rng.getrandbits(self.rng.randint(1, 23))))
        if r < 0.9:
            return self.rng.choice([0, SIGN32, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
                                    0xFFA00000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000])
        return make32(self.sign(), self.rng.choice([1, 2, 253, 254]), self.rng.getrandbits(23))

    # Element triples of each opcode

    def add_elements(self):
        rng = self.rng
        r = rng.random()
        if r < 0.30:
            return self.any(), self.any(), 0
        if r < 0.50:
            # Close exponents, often opposite signs for cancellation
            x = self.normal()
            return x, self.near(x, 2), 0
        if r < 0.65:
            # Ties: y is half or one and a half ulp of x
            exp = rng.randint(13, 30)
            x = make16(self.sign(), exp, self.frac())
            y = make16(self.sign(), exp - rng.choice([11, 12, 10]), self.short_frac(rng.randint(0, 2)))
            return (x, y, 0) if rng.random() < 0.5 else (y, x, 0)
        if r < 0.78:
            return self.subnormal(), rng.choice([self.subnormal(), self.normal(1, 3)]), 0
        if r < 0.90:
            # Overflow boundary
            return make16(self.sign(), 30, self.frac()), make16(self.sign(), rng.randint(18, 30), self.frac()), 0
        # Massive cancellation: x and -x with the low bits disturbed
        x = self.normal()
        return x, (x ^ SIGN16) ^ rng.getrandbits(rng.randint(0, 4)), 0

    def mul_elements(self):
        rng = self.rng
        r = rng.random()
        if r < 0.30:
            return self.any(), self.any(), 0
        if r < 0.50:
            # Short significands give exact products and ties
            bits_x = rng.randint(0, 10)
            x = make16(self.sign(), rng.randint(8, 22), self.short_frac(bits_x))
            y = make16(self.sign(), rng.randint(8, 22), self.short_frac(rng.randint(0, 10 - bits_x)))
            return x, y, 0
        if r < 0.72:
            # Product exponent near and inside the subnormal range
            total = rng.randint(-27, -12) + 30
            ex = rng.randint(max(1, total - 30), min(30, total - 1))
            x = make16(self.sign(), ex, self.frac() if rng.random() < 0.6 else self.short_frac(2))
            return x, make16(self.sign(), total - ex, self.frac()), 0
        if r < 0.87:
            # Overflow boundary
            total = rng.randint(14, 17) + 30
            ex = rng.randint(total - 30, 30)
            return make16(self.sign(), ex, self.frac()), make16(self.sign(), total - ex, self.frac()), 0
        return self.subnormal(), self.normal(10, 30), 0

    def fma_elements(self):
        rng = self.rng
        r = rng.random()
        if r < 0.25:
            return self.any(), self.any(), self.any()
        if r < 0.40:
            # Product and addend of similar size
            x, y = self.normal(8, 22), self.normal(8, 22)
            pexp = ((x >> 10) & 0x1F) + ((y >> 10) & 0x1F) - 15
            return x, y, make16(self.sign(), min(30, max(1, pexp + rng.randint(-12, 12))), self.frac())
        if r < 0.55:
            # Massive cancellation: z close to -(x*y)
            x, y = self.normal(6, 24), self.normal(6, 24)
            prod = ref.half_mul(x, y, ref.RM_RNE)
            if BINARY16.is_nan(prod) or BINARY16.is_inf(prod):
                return x, y, self.any()
            return x, y, (prod ^ SIGN16) ^ rng.getrandbits(rng.randint(0, 3))
        if r < 0.70:
            # Short significands for exact ties
            ex, ey = rng.randint(10, 20), rng.randint(10, 20)
            x = make16(self.sign(), ex, self.short_frac(rng.randint(0, 5)))
            y = make16(self.sign(), ey, self.short_frac(rng.randint(0, 5)))
            z = make16(self.sign(), min(30, max(1, ex + ey - 15 + rng.randint(-12, 12))),
                       self.short_frac(rng.randint(0, 10)))
            return x, y, z
        if r < 0.82:
            # Subnormal products, addends and results
            x = rng.choice([self.subnormal(), self.normal(1, 8)])
            y = rng.choice([self.normal(10, 18), self.subnormal()])
            return x, y, rng.choice([self.subnormal(), self.normal(1, 3), make16(self.sign(), 0, 0)])
        if r < 0.90:
            # Tiny product against a large addend, and the reverse
            if rng.random() < 0.5:
                return self.normal(1, 10), self.normal(1, 10), self.normal(10, 30)
            return self.normal(20, 30), self.normal(15, 30), self.subnormal()
        # Overflow boundary
        total = rng.randint(14, 17) + 30
        ex = rng.randint(total - 30, 30)
        return make16(self.sign(), ex, self.frac()), make16(self.sign(), total - ex, self.frac()), \
            rng.choice([self.normal(25, 30), self.special(), make16(self.sign(), 30, 0x3FF)])

    def compare_elements(self):
        rng = self.rng
        r = rng.random()
        if r < 0.40:
            return self.any(), self.any(), 0
        if r < 0.55:
            # Equal values and signed zeros
            x = self.any()
            if rng.random() < 0.5:
                return x, x, 0
            return make16(self.sign(), 0, 0), make16(self.sign(), 0, 0), 0
        if r < 0.75:
            # Neighbours that differ in the last bits or only in sign
            x = self.any()
            return x, x ^ rng.choice([1, 2, SIGN16, SIGN16 | 1, 0x0400]), 0
        if r < 0.9:
            return self.special(), rng.choice([self.special(), self.any()]), 0
        return self.subnormal(), self.subnormal(), 0

    def single32(self):
        """A binary32 value for F2H2, weighted to the binary16 range edges and ties."""
        rng = self.rng
        r = rng.random()
        if r < 0.20:
            return self.any32()
        if r < 0.40:
            # Inside the normal range, often a tie or one step off it
            frac = self.rng.getrandbits(10) << 13
            frac |= rng.choice([0, 0x1000, 0x1000, 0x0FFF, 0x1001, rng.getrandbits(13)])
            return make32(self.sign(), rng.randint(127 - 14, 127 + 15), frac)
        if r < 0.60:
            # Subnormal range, on multiples of a quarter of the smallest subnormal
            quarters = rng.randint(1, 4 << 10)
            value = Fraction(quarters, 4) * Fraction(2) ** -24
            return exact32(value) | (self.sign() << 31)
        if r < 0.75:
            # Overflow boundary around 65504, 65520 and 65536
            return (self.sign() << 31) | rng.choice([0x477FE000, 0x477FEFFF, 0x477FF000, 0x477FF001,
                                                     0x477FFFFF, 0x47800000, 0x47800001,
                                                     make32(0, 142, rng.getrandbits(23)),
                                                     make32(0, rng.randint(143, 254), rng.getrandbits(23))])
        if r < 0.88:
            # Below the smallest subnormal, around its half
            return (self.sign() << 31) | rng.choice([0x33000000, 0x33000001, 0x32FFFFFF, 0x33400000,
                                                     make32(0, rng.randint(1, 101), rng.getrandbits(23)),
                                                     make32(0, 0, max(1, rng.getrandbits(23)))])
        return rng.choice([0, SIGN32, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFFFFFFF,
                           0x7FBFFFFF])


def packed(draw):
    """Pack two element triples drawn independently."""
    first, second = draw(), draw()
    return tuple(pack(x, y) for x, y in zip(first, second))


def hadd2_operands(ops):
    return packed(ops.add_elements)


def hmul2_operands(ops):
    return packed(ops.mul_elements)


def hfma2_operands(ops):
    return packed(ops.fma_elements)


def hminmax_operands(ops):
    return packed(ops.compare_elements)


def f2h2_operands(ops):
    return ops.single32(), ops.single32(), ops.rng.getrandbits(32)


def h2f_operands(ops):
    rng = ops.rng
    return pack(ops.any(), ops.any()), rng.getrandbits(32), rng.getrandbits(32)


def fdot2_operands(ops):
    rng = ops.rng
    r = rng.random()
    if r < 0.20:
        return pack(ops.any(), ops.any()), pack(ops.any(), ops.any()), ops.any32()
    if r < 0.40:
        # Cancelling products and a small c
        x, y = ops.normal(4, 26), ops.normal(4, 26)
        x1 = x ^ rng.getrandbits(rng.randint(0, 3))
        y1 = (y ^ SIGN16) ^ rng.getrandbits(rng.randint(0, 3))
        pexp = ((x >> 10) & 0x1F) + ((y >> 10) & 0x1F) - 30
        cexp = pexp - rng.randint(0, 50) + 127
        c = make32(ops.sign(), cexp, rng.getrandbits(23)) if cexp >= 1 else \
            make32(ops.sign(), 0, max(1, rng.getrandbits(rng.randint(1, 23))))
        if rng.random() < 0.15:
            c = rng.choice([0, SIGN32, 1, SIGN32 | 1])
        return (pack(x, x1), pack(y, y1), c) if rng.random() < 0.5 else (pack(x1, x), pack(y1, y), c)
    if r < 0.55:
        # Ties: a product of half an ulp of c, the other product zero, tiny or one more half ulp
        cexp = rng.randint(-24, 54)
        c = make32(ops.sign(), cexp + 127, rng.getrandbits(23))
        half_ulp = cexp - 24
        ex = rng.randint(max(-24, half_ulp - 15), min(15, half_ulp + 24))
        x, y = power16(ex, ops.sign()), power16(half_ulp - ex, ops.sign())
        second = rng.random()
        if second < 0.4:
            x1, y1 = ops.sign() << 15, ops.normal()
        elif second < 0.7:
            tiny = max(-48, half_ulp - rng.randint(1, 30))
            ex1 = rng.randint(max(-24, tiny - 15), min(15, tiny + 24))
            x1, y1 = power16(ex1, ops.sign()), power16(tiny - ex1, ops.sign())
        else:
            x1, y1 = x ^ (ops.sign() << 15), y
        return pack(x, x1), pack(y, y1), c
    if r < 0.70:
        # Subnormal elements and subnormal or small c
        a = pack(ops.subnormal(), rng.choice([ops.subnormal(), ops.normal(1, 6)]))
        b = pack(*(rng.choice([ops.normal(10, 20), ops.subnormal()]) for _ in range(2)))
        c = rng.choice([make32(ops.sign(), 0, max(1, rng.getrandbits(23))),
                        make32(ops.sign(), rng.randint(1, 110), rng.getrandbits(23)), 0, SIGN32])
        return a, b, c
    if r < 0.82:
        # Overflow: the largest products against a c near the top of binary32
        big = [make16(ops.sign(), 30, rng.choice([0x3FF, ops.frac()])) for _ in range(4)]
        c = make32(ops.sign(), 254, rng.choice([0x7FFFFF, 0x7FFFFE, rng.getrandbits(23)]))
        return pack(big[0], big[1]), pack(big[2], big[3]), c
    if r < 0.92:
        # c far below the products, so only its sticky bit counts
        x, y = ops.normal(1, 30), ops.normal(1, 30)
        x1, y1 = ops.normal(1, 30), ops.normal(1, 30)
        pexp = ((x >> 10) & 0x1F) + ((y >> 10) & 0x1F) - 30
        cexp = max(1, pexp + 127 - rng.randint(25, 80))
        return pack(x, x1), pack(y, y1), make32(ops.sign(), cexp, rng.getrandbits(23))
    # Products of similar size and c of any kind
    x, y = ops.normal(8, 22), ops.normal(8, 22)
    return pack(x, ops.near(x, 3)), pack(y, ops.near(y, 3)), ops.any32()


# Operand source and func choices per opcode, where every opcode but H2F ignores func
ANY_FUNC = list(range(8))
OPERANDS = {
    ref.OP_HADD2: (hadd2_operands, ANY_FUNC),
    ref.OP_HMUL2: (hmul2_operands, ANY_FUNC),
    ref.OP_HFMA2: (hfma2_operands, ANY_FUNC),
    ref.OP_HMIN2: (hminmax_operands, ANY_FUNC),
    ref.OP_HMAX2: (hminmax_operands, ANY_FUNC),
    ref.OP_F2H2: (f2h2_operands, ANY_FUNC),
    ref.OP_H2F: (h2f_operands, [0, 1]),
    ref.OP_FDOT2: (fdot2_operands, ANY_FUNC),
}


def fdot2_special_cases():
    """Operands of every row of the FDOT2 specials table, as (a, b, c)."""
    one, two, inf, zero, qnan, snan = 0x3C00, 0x4000, 0x7C00, 0x0000, 0x7E00, 0x7C01
    neg = SIGN16
    cases = []

    # A NaN in each position, against numbers and infinities
    for nan in (qnan, snan, qnan | neg):
        cases += [(pack(nan, one), pack(one, one), 0x3F800000),
                  (pack(one, nan), pack(one, one), 0x3F800000),
                  (pack(one, one), pack(nan, one), 0x3F800000),
                  (pack(one, one), pack(one, nan), 0x3F800000),
                  (pack(inf, one), pack(one, inf), 0xFF800001),
                  (pack(zero, zero), pack(zero, zero), 0x7FC00000),
                  (pack(inf, nan), pack(zero, one), 0x00000000)]
    cases.append((pack(one, one), pack(one, one), 0x7F800001))

    # An infinity times a zero in either product
    cases += [(pack(inf, one), pack(zero, one), 0x3F800000),
              (pack(one, zero | neg), pack(one, inf), 0),
              (pack(zero, inf), pack(inf | neg, zero), 0x7F800000),
              (pack(inf, one), pack(zero, one), 0xFF800000)]

    # Infinities of opposite sign
    cases += [(pack(inf, inf), pack(one, one | neg), 0),
              (pack(inf, one), pack(two, one), 0xFF800000),
              (pack(one, inf | neg), pack(one, one), 0x7F800000),
              (pack(inf, inf | neg), pack(inf, inf), 0x3F800000)]

    # Infinities of one sign
    cases += [(pack(inf, one), pack(one, one), 0x3F800000),
              (pack(one, inf), pack(one, two | neg), 0xC0000000),
              (pack(one, one), pack(one, one), 0x7F800000),
              (pack(one, one), pack(one, one), 0xFF800000),
              (pack(inf, inf), pack(one, one), 0x7F800000),
              (pack(inf | neg, one), pack(inf, one), 0xFF800000),
              (pack(0x7BFF, 0x7BFF), pack(0x7BFF, 0x7BFF), 0x7F800000)]

    # Products that cancel exactly against a nonzero c
    for c in (0x00000001, 0x80000001, 0x007FFFFF, 0x3F800000, 0xC2280000, 0x7F7FFFFF):
        cases += [(pack(one, one), pack(one, one | neg), c),
                  (pack(zero, zero | neg), pack(one, one), c),
                  (pack(0x0001, 0x0001), pack(0x0001 | neg, 0x0001), c)]

    # Every term a zero: one sign, mixed signs, and through the negations
    for a_word in (pack(zero, zero), pack(zero | neg, zero | neg), pack(zero, zero | neg), pack(one, zero)):
        for b_word in (pack(zero, zero), pack(one | neg, one)):
            for c in (0, SIGN32):
                cases.append((a_word, b_word, c))

    # Exact zero sums of nonzero terms
    cases += [(pack(one, one), pack(one, one | neg), 0),
              (pack(one, one), pack(one, one | neg), SIGN32),
              (pack(one, one), pack(one, one), 0xC0000000),
              (pack(two, 0x0001), pack(one, 0x0001 | neg), 0xC0000000),
              (pack(0x7BFF, 0x7BFF), pack(0x7BFF, 0x7BFF | neg), 0)]
    return cases


# Binary16 specials and edges
HALF_SPECIALS = [0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7C01, 0xFD55, 0x0001, 0x8001,
                 0x03FF, 0x0400, 0x3C00, 0xBC00, 0x7BFF, 0xFBFF, 0x3800, 0x3555]


def directed_cases():
    """Directed vectors as (opcode, rm, func, neg_a, neg_c, a, b, c) in every rounding mode."""
    cases = []
    modes = range(5)
    negs = [(n >> 1, n & 1) for n in range(4)]

    # Worked FDOT2 vectors, and the largest products of both signs
    worked = [(a, b, c) for a, b, c, _ in ref.FDOT2_WORKED]
    worked += [(0xFBFFFBFF, 0x7BFF7BFF, 0), (0xFBFF7BFF, 0x7BFF7BFF, 0), (0x7BFFFBFF, 0x7BFF7BFF, 0),
               (0x7BFF7BFF, 0x7BFF7BFF, 0x7F7FFFFF), (0xFBFFFBFF, 0x7BFF7BFF, 0xFF7FFFFF),
               (0x7BFF7BFF, 0x7BFF7BFF, 0xFF7FFFFF), (0x7BFF7BFF, 0xFBFFFBFF, 0x4FFFC004),
               (0x7BFF7BFF, 0x7BFF7BFF, 0x7F7FFF00), (0x7BFF7BFF, 0x7BFF7BFF, 0xCFFFC004)]
    for a, b, c in worked + fdot2_special_cases():
        for rm in modes:
            for neg_a, neg_c in negs:
                cases.append((ref.OP_FDOT2, rm, 0, neg_a, neg_c, a, b, c))

    # Smallest product sums against a tiny c of the other sign, at every exponent of c below the
    # products. The result lies just under a power of two, so every low bit of c down to 2^-74 counts.
    smallest = [(0x00010000, 0x00010000), (0x00010001, 0x00010001), (0x80010000, 0x00010000),
                (0x00030001, 0x00010001)]
    for a, b in smallest:
        for exp in range(0, 79):
            for frac in (1, 0x400001, 0x7FFFFF):
                for sign in (0, 1):
                    for rm in modes:
                        cases.append((ref.OP_FDOT2, rm, 0, 0, 0, a, b, make32(sign, exp, frac)))

    # Binary16 specials, element by element, in each opcode
    pairs = [(x, y) for x in HALF_SPECIALS for y in HALF_SPECIALS]
    for rm in modes:
        for neg_a, neg_c in negs:
            for index, (x, y) in enumerate(pairs):
                z = pairs[(index * 7 + rm) % len(pairs)][0]
                a, b, c = pack(x, y), pack(y, x), pack(z, y)
                cases.append((ref.OP_HADD2, rm, 0, neg_a, neg_c, a, b, 0))
                cases.append((ref.OP_HMUL2, rm, 0, neg_a, neg_c, a, b, 0))
                cases.append((ref.OP_HFMA2, rm, 0, neg_a, neg_c, a, b, c))
        for x, y in pairs:
            cases.append((ref.OP_HMIN2, rm, 0, 0, 0, pack(x, y), pack(y, x), 0))
            cases.append((ref.OP_HMAX2, rm, 0, 0, 0, pack(x, y), pack(y, x), 0))

    # Conversions at the range edges
    edges32 = [0, SIGN32, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001, 0x477FE000,
               0x477FEFFF, 0x477FF000, 0x477FF001, 0x47800000, 0xC77FF000, 0xC7800000, 0x7F7FFFFF,
               0x38800000, 0x387FC000, 0x387FE000, 0x33800000, 0x33000000, 0x33000001, 0xB3000000,
               0x32FFFFFF, 0x00000001, 0x80000001, 0x3F801000, 0x3F803000, 0x3F800FFF, 0xBF801000]
    for rm in modes:
        for index, x in enumerate(edges32):
            cases.append((ref.OP_F2H2, rm, 0, 0, 0, x, edges32[(index * 5 + 1) % len(edges32)], 0))
    for func in (0, 1):
        for x in HALF_SPECIALS:
            cases.append((ref.OP_H2F, 0, func, 0, 0, pack(x, x ^ 0x8001), 0, 0))

    # Opcodes that do not round take rm 5 to 7 as well
    for rm in (5, 6, 7):
        for x, y in pairs[::7]:
            cases.append((ref.OP_HMIN2, rm, 0, 1, 1, pack(x, y), pack(y, x), 0))
            cases.append((ref.OP_HMAX2, rm, 0, 1, 1, pack(x, y), pack(y, x), 0))
            cases.append((ref.OP_H2F, rm, rm & 1, 1, 1, pack(x, y), 0, 0))
    return cases
