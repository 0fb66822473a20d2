#!/usr/bin/env python3
"""Test vectors for the FMA pipe."""

import argparse
import os
import random
import sys
import time

import softfloatpy as sf

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fp16_ref  # noqa: E402
import fp16_vectors  # noqa: E402

# Opcodes
OP_FADD = 0x20
OP_FMUL = 0x21
OP_FFMA = 0x22
OP_FMIN = 0x23
OP_FMAX = 0x24
OP_FSETP = 0x25
OP_F2I = 0x26
OP_I2F = 0x27

OP_NAMES = {
    OP_FADD: "FADD",
    OP_FMUL: "FMUL",
    OP_FFMA: "FFMA",
    OP_FMIN: "FMIN",
    OP_FMAX: "FMAX",
    OP_FSETP: "FSETP",
    OP_F2I: "F2I",
    OP_I2F: "I2F",
    **fp16_ref.NEW_OPCODES,
}

# Rounding modes in the encoding order RNE, RTZ, RDN, RUP, RMM
ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
RM_NAMES = ["RNE", "RTZ", "RDN", "RUP", "RMM"]

# Compare conditions
CMP_EQ, CMP_NE, CMP_LT, CMP_LE, CMP_GT, CMP_GE, CMP_NUM, CMP_NAN = range(8)

CANONICAL_NAN = 0x7FC00000
SIGN = 0x80000000
BLOCK = 16


def to_f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_f32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def make(sign, exp, frac):
    return (sign << 31) | ((exp & 0xFF) << 23) | (frac & 0x7FFFFF)


class Operands:
    """Draws binary32 and integer operands from weighted classes."""

    def __init__(self, rng):
        self.rng = rng

    def sign(self):
        return self.rng.getrandbits(1)

    def frac(self):
        return self.rng.getrandbits(23)

    def short_frac(self, bits):
        # Keep only the top bits so that products and sums land on exact ties
        return self.rng.getrandbits(bits) << (23 - bits) if bits else 0

    def normal(self, lo=1, hi=254):
        return make(self.sign(), self.rng.randint(lo, hi), self.frac())

    def subnormal(self):
        r = self.rng.random()
        if r < 0.3:
            frac = 1 << self.rng.randint(0, 22)
        elif r < 0.4:
            frac = self.rng.choice([1, 2, 3, 0x7FFFFF, 0x400000, 0x400001])
        else:
            frac = max(1, self.frac())
        return make(self.sign(), 0, frac)

    def special(self):
        r = self.rng.random()
        if r < 0.3:
            return make(self.sign(), 0, 0)
        if r < 0.5:
            return make(self.sign(), 0xFF, 0)
        if r < 0.75:
            # Quiet NaN
            return make(self.sign(), 0xFF, 0x400000 | self.rng.getrandbits(22))
        # Signaling NaN
        return make(self.sign(), 0xFF, max(1, self.rng.getrandbits(22)))

    def extreme(self):
        exp = self.rng.choice([1, 1, 2, 253, 254, 254, 126, 127, 128])
        frac = self.rng.choice([0, 0x7FFFFF, 1, self.frac()])
        return make(self.sign(), exp, frac)

    def any(self):
        r = self.rng.random()
        if r < 0.45:
            return self.rng.getrandbits(32)
        if r < 0.60:
            return self.normal(97, 157)
        if r < 0.75:
            return self.subnormal()
        if r < 0.87:
            return self.special()
        return self.extreme()

    def near(self, ref, spread):
        # Draw a value whose exponent lies within spread of ref's
        exp = (ref >> 23) & 0xFF
        exp = min(254, max(0, exp + self.rng.randint(-spread, spread)))
        return make(self.sign(), exp, self.frac())


def fadd_operands(ops):
    rng = ops.rng
    r = rng.random()
    if r < 0.35:
        return ops.any(), ops.any(), 0
    if r < 0.55:
        # Close exponents, often opposite signs for cancellation
        a = ops.normal()
        return a, ops.near(a, 3), 0
    if r < 0.70:
        # Exact ties: b is exactly half or one and a half ulp of a
        exp = rng.randint(26, 254)
        a = make(ops.sign(), exp, ops.frac())
        shift = rng.choice([24, 25, 23])
        b = make(ops.sign(), exp - shift, ops.short_frac(rng.randint(0, 2)))
        return (a, b, 0) if rng.random() < 0.5 else (b, a, 0)
    if r < 0.82:
        # Subnormal sums and the normal boundary
        return ops.subnormal(), rng.choice([ops.subnormal(), ops.normal(1, 3)]), 0
    if r < 0.92:
        # Overflow boundary
        return make(ops.sign(), 254, ops.frac()), make(ops.sign(), rng.randint(228, 254), ops.frac()), 0
    # Massive cancellation: a and -a with the low bits disturbed
    a = ops.normal()
    b = (a ^ SIGN) ^ rng.getrandbits(rng.randint(0, 8))
    return a, b, 0


def fmul_operands(ops):
    rng = ops.rng
    r = rng.random()
    if r < 0.35:
        return ops.any(), ops.any(), 0
    if r < 0.55:
        # Short significands give exact ties and exact products
        ea = rng.randint(60, 190)
        eb = rng.randint(60, 190)
        bits_a = rng.randint(0, 23)
        a = make(ops.sign(), ea, ops.short_frac(bits_a))
        b = make(ops.sign(), eb, ops.short_frac(rng.randint(0, 23 - bits_a)))
        return a, b, 0
    if r < 0.75:
        # Underflow boundary: product exponent near the subnormal range
        total = rng.randint(127 - 30, 127 + 3)
        ea = rng.randint(max(0, total - 254), min(254, total))
        a = make(ops.sign(), ea, ops.frac() if rng.random() < 0.6 else ops.short_frac(2))
        return a, make(ops.sign(), total - ea, ops.frac()), 0
    if r < 0.88:
        # Overflow boundary: exponent sum near the largest exponent
        total = rng.randint(127 + 250, 127 + 256)
        ea = rng.randint(total - 254, 254)
        eb = total - ea
        return make(ops.sign(), ea, ops.frac()), make(ops.sign(), eb, ops.frac()), 0
    # Subnormal times normal
    return ops.subnormal(), ops.normal(100, 254), 0


def ffma_operands(ops):
    rng = ops.rng
    r = rng.random()
    if r < 0.25:
        return ops.any(), ops.any(), ops.any()
    if r < 0.40:
        # Product and addend of similar size
        a = ops.normal(90, 165)
        b = ops.normal(90, 165)
        pexp = ((a >> 23) & 0xFF) + ((b >> 23) & 0xFF) - 127
        c = make(ops.sign(), min(254, max(1, pexp + rng.randint(-30, 30))), ops.frac())
        return a, b, c
    if r < 0.55:
        # Massive cancellation: c close to -(a*b)
        a = ops.normal(80, 170)
        b = ops.normal(80, 170)
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        prod = from_f32(sf.f32_mul(to_f32(a), to_f32(b)))
        if is_nan(prod) or (prod & 0x7F800000) == 0x7F800000:
            return a, b, ops.any()
        c = (prod ^ SIGN) ^ rng.getrandbits(rng.randint(0, 3))
        return a, b, c
    if r < 0.70:
        # Short significands for exact ties
        ea = rng.randint(100, 150)
        eb = rng.randint(100, 150)
        a = make(ops.sign(), ea, ops.short_frac(rng.randint(0, 12)))
        b = make(ops.sign(), eb, ops.short_frac(rng.randint(0, 12)))
        pexp = ea + eb - 127
        c = make(ops.sign(), min(254, max(1, pexp + rng.randint(-26, 26))), ops.short_frac(rng.randint(0, 23)))
        return a, b, c
    if r < 0.82:
        # Subnormal products, addends and results
        a = rng.choice([ops.subnormal(), ops.normal(1, 40)])
        b = rng.choice([ops.normal(90, 140), ops.subnormal()])
        c = rng.choice([ops.subnormal(), ops.normal(1, 4), make(ops.sign(), 0, 0)])
        return a, b, c
    if r < 0.90:
        # Tiny product against a large addend, and the reverse
        a = ops.normal(1, 60)
        b = ops.normal(1, 60)
        c = ops.normal(60, 254)
        return (a, b, c) if rng.random() < 0.5 else (ops.normal(150, 254), ops.normal(127, 254), ops.subnormal())
    # Overflow boundary
    total = rng.randint(127 + 250, 127 + 256)
    ea = rng.randint(total - 254, 254)
    return make(ops.sign(), ea, ops.frac()), make(ops.sign(), total - ea, ops.frac()), \
        rng.choice([ops.normal(200, 254), ops.special(), make(ops.sign(), 254, 0x7FFFFF)])


def compare_operands(ops):
    rng = ops.rng
    r = rng.random()
    if r < 0.4:
        return ops.any(), ops.any(), 0
    if r < 0.55:
        # Equal values and signed zeros
        a = ops.any()
        if rng.random() < 0.5:
            return a, a, 0
        return make(ops.sign(), 0, 0), make(ops.sign(), 0, 0), 0
    if r < 0.75:
        # Neighbours that differ in the last bits or only in sign
        a = ops.any()
        return a, a ^ rng.choice([1, 2, SIGN, SIGN | 1, 0x00800000]), 0
    if r < 0.9:
        # NaN against numbers and NaN
        return ops.special(), rng.choice([ops.special(), ops.any()]), 0
    return ops.subnormal(), ops.subnormal(), 0


def f2i_operands(ops):
    rng = ops.rng
    r = rng.random()
    if r < 0.25:
        return ops.any(), 0, 0
    if r < 0.55:
        # Values with few fraction bits, so halves and ties come often
        exp = rng.randint(120, 160)
        return make(ops.sign(), exp, ops.frac() & ~((1 << rng.randint(0, 23)) - 1)), 0, 0
    if r < 0.75:
        # Integer range limits
        exp = rng.choice([157, 158, 158, 159, 159, 160])
        frac = rng.choice([0, 1, 0x7FFFFF, 0x7FFFFE, ops.frac()])
        return make(ops.sign(), exp, frac), 0, 0
    if r < 0.88:
        # Small magnitudes around one half and one
        exp = rng.randint(118, 128)
        return make(ops.sign(), exp, ops.short_frac(rng.randint(0, 4))), 0, 0
    return rng.choice([ops.subnormal(), ops.special(), ops.extreme()]), 0, 0


def i2f_operands(ops):
    rng = ops.rng
    r = rng.random()
    if r < 0.3:
        return rng.getrandbits(32), 0, 0
    if r < 0.6:
        # More than 24 significant bits with tie patterns below the rounding point
        width = rng.randint(25, 32)
        top = (1 << (width - 1)) | rng.getrandbits(width - 1)
        drop = width - 24
        pattern = rng.choice([1 << (drop - 1), (1 << (drop - 1)) | 1, (1 << (drop - 1)) - 1, 0])
        value = (top & ~((1 << drop) - 1)) | pattern
        if rng.random() < 0.5:
            value = (-value) & 0xFFFFFFFF
        return value & 0xFFFFFFFF, 0, 0
    if r < 0.8:
        return rng.choice([0, 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x80000001, 0x00FFFFFF,
                           0x01000000, 0x01000001, 0xFF000000, 0xFFFFFF80, 0x7FFFFFC0]), 0, 0
    # Small magnitudes
    return rng.getrandbits(rng.randint(1, 24)) * rng.choice([1, -1]) & 0xFFFFFFFF, 0, 0


def expected_fadd(a, b, c, neg_a, neg_c, func):
    a_in = a ^ (SIGN if neg_a else 0)
    b_in = b ^ (SIGN if neg_c else 0)
    return from_f32(sf.f32_add(to_f32(a_in), to_f32(b_in))), 0


def expected_fmul(a, b, c, neg_a, neg_c, func):
    # Negate through a, which equals rounding the negated exact product
    a_in = a ^ (SIGN if neg_a else 0)
    return from_f32(sf.f32_mul(to_f32(a_in), to_f32(b))), 0


def expected_ffma(a, b, c, neg_a, neg_c, func):
    a_in = a ^ (SIGN if neg_a else 0)
    c_in = c ^ (SIGN if neg_c else 0)
    return from_f32(sf.f32_mul_add(to_f32(a_in), to_f32(b), to_f32(c_in))), 0


def order_lt(a, b):
    """Less-than with -0 below +0, for non-NaN operands."""
    fa, fb = to_f32(a), to_f32(b)
    if sf.f32_lt_quiet(fa, fb):
        return True
    if sf.f32_eq(fa, fb):
        return (a & SIGN) != 0 and (b & SIGN) == 0
    return False


def expected_minmax(a, b, pick_max):
    nan_a, nan_b = is_nan(a), is_nan(b)
    if nan_a and nan_b:
        return CANONICAL_NAN
    if nan_a:
        return b
    if nan_b:
        return a
    a_first = order_lt(b, a) if pick_max else order_lt(a, b)
    return a if a_first else b


def expected_fmin(a, b, c, neg_a, neg_c, func):
    return expected_minmax(a, b, False), 0


def expected_fmax(a, b, c, neg_a, neg_c, func):
    return expected_minmax(a, b, True), 0


def expected_fsetp(a, b, c, neg_a, neg_c, func):
    fa, fb = to_f32(a), to_f32(b)
    unordered = sf.f32_is_nan(fa) or sf.f32_is_nan(fb)
    eq = sf.f32_eq(fa, fb)
    lt = sf.f32_lt_quiet(fa, fb)
    gt = sf.f32_lt_quiet(fb, fa)
    outcome = {
        CMP_EQ: eq,
        CMP_NE: not eq,
        CMP_LT: lt,
        CMP_LE: lt or eq,
        CMP_GT: gt,
        CMP_GE: gt or eq,
        CMP_NUM: not unordered,
        CMP_NAN: unordered,
    }[func]
    return 0, int(outcome)


def expected_f2i(a, b, c, neg_a, neg_c, func, rm=None):
    if func & 1:
        return sf.f32_to_ui32(to_f32(a), rm, False).to_int() & 0xFFFFFFFF, 0
    return sf.f32_to_i32(to_f32(a), rm, False).to_int() & 0xFFFFFFFF, 0


def expected_i2f(a, b, c, neg_a, neg_c, func):
    if func & 1:
        return from_f32(sf.ui32_to_f32(sf.UInt32.from_int(a))), 0
    signed = a - (1 << 32) if a & SIGN else a
    return from_f32(sf.i32_to_f32(sf.Int32.from_int(signed))), 0


# Operand source, expected value and func choices; only FADD, FMUL and FFMA read the negate bits
OPS = {
    OP_FADD: (fadd_operands, expected_fadd, [0]),
    OP_FMUL: (fmul_operands, expected_fmul, [0]),
    OP_FFMA: (ffma_operands, expected_ffma, [0]),
    OP_FMIN: (compare_operands, expected_fmin, [0]),
    OP_FMAX: (compare_operands, expected_fmax, [0]),
    OP_FSETP: (compare_operands, expected_fsetp, list(range(8))),
    OP_F2I: (f2i_operands, expected_f2i, [0, 1]),
    OP_I2F: (i2f_operands, expected_i2f, [0, 1]),
}


def check_fp16(op, rm, result):
    """Stop on a non-canonical NaN, which the reference must never give."""
    if op in (fp16_ref.OP_H2F, fp16_ref.OP_FDOT2):
        bad = is_nan(result) and result != CANONICAL_NAN
    else:
        bad = any(fp16_ref.BINARY16.is_nan(e) and e != fp16_ref.CANONICAL_NAN_HALF
                  for e in fp16_ref.elements(result))
    if bad:
        sys.exit(f"error: non-canonical NaN {result:08x} for {OP_NAMES[op]} rm {rm}")


def fp16_blocks(seed, blocks_per_mode):
    """Random and directed blocks of the packed FP16 and FDOT2 opcodes."""
    rng = random.Random(f"fp16-{seed}")
    ops = fp16_vectors.HalfOperands(rng)
    blocks = []

    # Check the worked FDOT2 results of the instruction set first
    for a, b, c, want in fp16_ref.FDOT2_WORKED:
        for rm in range(5):
            seen = fp16_ref.fdot2(a, b, c, rm, 0, 0)
            if seen != want:
                sys.exit(f"error: reference FDOT2 gives {seen:08x} for a {a:08x} b {b:08x} c {c:08x} "
                         f"{RM_NAMES[rm]}, {want:08x} expected")

    # Random blocks in every rounding mode
    for op, (operands, funcs) in fp16_vectors.OPERANDS.items():
        for rm in range(5):
            for index in range(blocks_per_mode):
                func = funcs[index % len(funcs)]
                neg_a = rng.getrandbits(1)
                neg_c = rng.getrandbits(1)
                block = []
                for _ in range(BLOCK):
                    a, b, c = operands(ops)
                    result = fp16_ref.execute(op, rm, func, neg_a, neg_c, a, b, c)
                    check_fp16(op, rm, result)
                    block.append((op, rm, func, neg_a, neg_c, a, b, c, result, 0))
                blocks.append(block)
            print(f"gen_fma_vectors: {OP_NAMES[op]:5s} {RM_NAMES[rm]} "
                  f"{blocks_per_mode * BLOCK} vectors", flush=True)

    # Directed blocks, grouped by their controls
    groups = {}
    for op, rm, func, neg_a, neg_c, a, b, c in fp16_vectors.directed_cases():
        result = fp16_ref.execute(op, rm, func, neg_a, neg_c, a, b, c)
        check_fp16(op, rm, result)
        controls = (op, rm, func, neg_a, neg_c)
        groups.setdefault(controls, []).append(controls + (a, b, c, result, 0))
    directed = 0
    for lines in groups.values():
        for start in range(0, len(lines), BLOCK):
            blocks.append(lines[start:start + BLOCK])
        directed += len(lines)
    print(f"gen_fma_vectors: {directed} directed packed FP16 and FDOT2 vectors", flush=True)
    return blocks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--per-mode", type=int, default=2000,
                        help="vectors per operation and rounding mode, rounded up to blocks of 16")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    ops = Operands(rng)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    blocks_per_mode = (args.per_mode + BLOCK - 1) // BLOCK
    start = time.time()

    # Build blocks of one opcode, rounding mode, func and negate setting
    blocks = []
    for op, (operands, expected, funcs) in OPS.items():
        for rm, mode in enumerate(ROUNDING):
            for index in range(blocks_per_mode):
                func = funcs[index % len(funcs)]
                neg_a = rng.getrandbits(1)
                neg_c = rng.getrandbits(1)
                block = []
                for _ in range(BLOCK):
                    a, b, c = operands(ops)
                    sf.set_rounding_mode(mode)
                    if op == OP_F2I:
                        result, pred = expected_f2i(a, b, c, neg_a, neg_c, func, mode)
                    else:
                        result, pred = expected(a, b, c, neg_a, neg_c, func)
                    if op not in (OP_F2I, OP_FMIN, OP_FMAX) and is_nan(result) and result != CANONICAL_NAN:
                        sys.exit(f"error: SoftFloat gave a non-canonical NaN {result:08x} for {OP_NAMES[op]}")
                    block.append((op, rm, func, neg_a, neg_c, a, b, c, result, pred))
                blocks.append(block)
            print(f"gen_fma_vectors: {OP_NAMES[op]:5s} {RM_NAMES[rm]} "
                  f"{blocks_per_mode * BLOCK} vectors", flush=True)

    # Packed FP16 and FDOT2 from a stream of their own, so the FP32 vectors stay as they were
    blocks += fp16_blocks(args.seed, blocks_per_mode)

    # Interleave rounding modes and operations
    # Each line is one lane in hex: opcode rm func neg_a neg_c a b c result pred. A block of 16 lines
    # shares its controls, so it fills one half-warp.
    rng.shuffle(blocks)
    count = 0
    with open(args.out, "w", encoding="ascii") as out:
        for block in blocks:
            for op, rm, func, neg_a, neg_c, a, b, c, result, pred in block:
                out.write(f"{op:02x} {rm:x} {func:x} {neg_a:x} {neg_c:x} "
                          f"{a:08x} {b:08x} {c:08x} {result:08x} {pred:x}\n")
                count += 1
    print(f"gen_fma_vectors: wrote {count} vectors to {args.out} "
          f"in {time.time() - start:.1f} s (seed {args.seed})", flush=True)


if __name__ == "__main__":
    main()
