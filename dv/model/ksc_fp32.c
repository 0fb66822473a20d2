/* FP32 reference arithmetic */

#include <stdint.h>

/* Keep C linkage when a simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define CANONICAL_NAN 0x7FC00000u
#define EXP_MASK 0xFFu
#define FRAC_MASK 0x7FFFFFu

enum { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4 };

typedef unsigned __int128 u128;

typedef struct {
  int sign;
  int cls; /* 0 zero, 1 finite, 2 inf, 3 nan */
  uint32_t mant;
  int exp; /* value = mant * 2^exp */
} unpacked_t;

static unpacked_t unpack(uint32_t bits) {
  unpacked_t u;
  uint32_t e = (bits >> 23) & EXP_MASK;
  uint32_t f = bits & FRAC_MASK;
  u.sign = (int)(bits >> 31);
  u.mant = 0;
  u.exp = 0;
  if (e == EXP_MASK) {
    u.cls = f ? 3 : 2;
  } else if (e == 0) {
    u.cls = f ? 1 : 0;
    u.mant = f;
    u.exp = -149;
  } else {
    u.cls = 1;
    u.mant = f | 0x800000u;
    u.exp = (int)e - 150;
  }
  return u;
}

static int msb128(u128 x) {
  int p = -1;
  while (x) {
    x >>= 1;
    p++;
  }
  return p;
}

/* Decide the increment from the discarded part: cmp is -1, 0, 1 against half an ulp */
static int round_up(int rm, int sign, int lsb, int cmp, int inexact) {
  switch (rm) {
    case RM_RNE: return cmp > 0 || (cmp == 0 && lsb);
    case RM_RTZ: return 0;
    case RM_RDN: return sign && inexact;
    case RM_RUP: return !sign && inexact;
    default: return cmp >= 0;
  }
}

static uint32_t overflow_result(int sign, int rm) {
  uint32_t inf = 0x7F800000u | ((uint32_t)sign << 31);
  uint32_t max = 0x7F7FFFFFu | ((uint32_t)sign << 31);
  switch (rm) {
    case RM_RTZ: return max;
    case RM_RDN: return sign ? inf : max;
    case RM_RUP: return sign ? max : inf;
    default: return inf;
  }
}

/* Round sign * m * 2^e (m nonzero, exact) to binary32 */
static uint32_t round_pack(int sign, u128 m, int e, int rm) {
  int p = msb128(m);
  int top = p + e;
  int q = (top < -126 ? -126 : top) - 23;
  int shift = q - e;
  u128 sig;
  uint32_t bits;

  if (shift <= 0) {
    sig = m << (-shift);
  } else {
    u128 rem;
    u128 half;
    int cmp;
    if (shift >= 128) {
      sig = 0;
      cmp = -1;
      rem = m;
    } else {
      sig = m >> shift;
      rem = m & ((((u128)1) << shift) - 1);
      half = ((u128)1) << (shift - 1);
      cmp = rem > half ? 1 : (rem == half ? 0 : -1);
    }
    if (round_up(rm, sign, (int)(sig & 1), cmp, rem != 0)) sig++;
  }

  if (sig >> 24) {
    sig >>= 1;
    q++;
  }
  if (sig >> 23) {
    int biased = q + 23 + 127;
    if (biased >= 255) return overflow_result(sign, rm);
    bits = ((uint32_t)biased << 23) | ((uint32_t)sig & FRAC_MASK);
  } else {
    bits = (uint32_t)sig;
  }
  return bits | ((uint32_t)sign << 31);
}

static uint32_t zero_sum_sign(int rm) { return rm == RM_RDN ? 0x80000000u : 0; }

/* Fused (-1)^neg_p * a * b + (-1)^neg_c * c with one rounding, or the product alone */
static uint32_t fma_core(uint32_t a, uint32_t b, uint32_t c, int has_c, int neg_p, int neg_c,
                         int rm) {
  unpacked_t ua = unpack(a);
  unpacked_t ub = unpack(b);
  unpacked_t uc = unpack(c);
  int sp = ua.sign ^ ub.sign ^ neg_p;
  int sc = uc.sign ^ neg_c;
  int p_inf;
  int p_zero;

  /* Handle NaN and infinity */
  if (ua.cls == 3 || ub.cls == 3 || (has_c && uc.cls == 3)) return CANONICAL_NAN;
  if ((ua.cls == 2 && ub.cls == 0) || (ua.cls == 0 && ub.cls == 2)) return CANONICAL_NAN;
  p_inf = ua.cls == 2 || ub.cls == 2;
  if (p_inf) {
    if (has_c && uc.cls == 2 && sc != sp) return CANONICAL_NAN;
    return 0x7F800000u | ((uint32_t)sp << 31);
  }
  if (has_c && uc.cls == 2) return 0x7F800000u | ((uint32_t)sc << 31);

  /* Handle zero operands */
  p_zero = ua.cls == 0 || ub.cls == 0;
  if (!has_c) {
    if (p_zero) return (uint32_t)sp << 31;
    return round_pack(sp, (u128)ua.mant * ub.mant, ua.exp + ub.exp, rm);
  }
  if (p_zero && uc.cls == 0) {
    if (sp == sc) return (uint32_t)sp << 31;
    return zero_sum_sign(rm);
  }
  if (p_zero) return (c & 0x7FFFFFFFu) | ((uint32_t)sc << 31);
  if (uc.cls == 0) return round_pack(sp, (u128)ua.mant * ub.mant, ua.exp + ub.exp, rm);

  /* Align both terms with the larger at bit 100 and jam lost bits */
  {
    u128 mp = (u128)ua.mant * ub.mant;
    int ep = ua.exp + ub.exp;
    u128 mc = uc.mant;
    int ec = uc.exp;
    int top_p = msb128(mp) + ep;
    int top_c = msb128(mc) + ec;
    u128 mx, my, sum;
    int ex, ey, sx, sy, ealign, shift;

    if (top_p >= top_c) {
      mx = mp; ex = ep; sx = sp;
      my = mc; ey = ec; sy = sc;
    } else {
      mx = mc; ex = ec; sx = sc;
      my = mp; ey = ep; sy = sp;
    }
    ealign = ex - (100 - msb128(mx));
    mx <<= (100 - msb128(mx));
    shift = ey - ealign;
    if (shift >= 0) {
      my <<= shift;
    } else if (-shift >= 128) {
      my = 1;
    } else {
      u128 lost = my & ((((u128)1) << (-shift)) - 1);
      my >>= (-shift);
      if (lost) my |= 1;
    }

    if (sx == sy) {
      sum = mx + my;
      return round_pack(sx, sum, ealign, rm);
    }
    if (mx == my) return zero_sum_sign(rm);
    if (mx > my) return round_pack(sx, mx - my, ealign, rm);
    return round_pack(sy, my - mx, ealign, rm);
  }
}

uint32_t ksc_fp_add(uint32_t a, uint32_t b, int neg_a, int neg_b, int rm) {
  return fma_core(a, 0x3F800000u, b, 1, neg_a, neg_b, rm);
}

uint32_t ksc_fp_mul(uint32_t a, uint32_t b, int neg, int rm) {
  return fma_core(a, b, 0, 0, neg, 0, rm);
}

uint32_t ksc_fp_fma(uint32_t a, uint32_t b, uint32_t c, int neg_p, int neg_c, int rm) {
  return fma_core(a, b, c, 1, neg_p, neg_c, rm);
}

static int is_nan(uint32_t x) { return (x & 0x7F800000u) == 0x7F800000u && (x & FRAC_MASK); }

/* Order two non-NaN values: -1, 0 or 1, with zeros equal */
static int fp_order(uint32_t a, uint32_t b) {
  int32_t ka, kb;
  if (((a | b) & 0x7FFFFFFFu) == 0) return 0;
  ka = (a >> 31) ? -(int32_t)(a & 0x7FFFFFFFu) : (int32_t)a;
  kb = (b >> 31) ? -(int32_t)(b & 0x7FFFFFFFu) : (int32_t)b;
  return ka < kb ? -1 : (ka > kb ? 1 : 0);
}

static uint32_t fp_minmax(uint32_t a, uint32_t b, int want_max) {
  int order;
  if (is_nan(a) && is_nan(b)) return CANONICAL_NAN;
  if (is_nan(a)) return b;
  if (is_nan(b)) return a;
  order = fp_order(a, b);
  if (order == 0) {
    /* Order -0 below +0 */
    if ((a >> 31) == (b >> 31)) return a;
    if (want_max) return (a >> 31) ? b : a;
    return (a >> 31) ? a : b;
  }
  if (want_max) return order > 0 ? a : b;
  return order < 0 ? a : b;
}

uint32_t ksc_fp_min(uint32_t a, uint32_t b) { return fp_minmax(a, b, 0); }

uint32_t ksc_fp_max(uint32_t a, uint32_t b) { return fp_minmax(a, b, 1); }

int ksc_fp_cmp(uint32_t a, uint32_t b, int cond) {
  int unordered = is_nan(a) || is_nan(b);
  int order;
  if (cond == 6) return !unordered;
  if (cond == 7) return unordered;
  if (unordered) return cond == 1;
  order = fp_order(a, b);
  switch (cond) {
    case 0: return order == 0;
    case 1: return order != 0;
    case 2: return order < 0;
    case 3: return order <= 0;
    case 4: return order > 0;
    default: return order >= 0;
  }
}

/* Convert to int32 or uint32 with rounding and saturation */
uint32_t ksc_fp_f2i(uint32_t a, int is_unsigned, int rm) {
  unpacked_t u = unpack(a);
  uint32_t max = is_unsigned ? 0xFFFFFFFFu : 0x7FFFFFFFu;
  uint32_t min = is_unsigned ? 0u : 0x80000000u;
  uint64_t mag;
  int64_t value;

  if (u.cls == 3) return max;
  if (u.cls == 2) return u.sign ? min : max;
  if (u.cls == 0) return 0;

  if (u.exp >= 0) {
    if (u.exp > 32) return u.sign ? min : max;
    mag = (uint64_t)u.mant << u.exp;
  } else {
    int shift = -u.exp;
    uint64_t m = u.mant;
    uint64_t rem, half;
    int cmp;
    if (shift >= 40) {
      mag = 0;
      rem = m;
      cmp = -1;
    } else {
      mag = m >> shift;
      rem = m & ((1ull << shift) - 1);
      half = 1ull << (shift - 1);
      cmp = rem > half ? 1 : (rem == half ? 0 : -1);
    }
    if (round_up(rm, u.sign, (int)(mag & 1), cmp, rem != 0)) mag++;
  }

  value = u.sign ? -(int64_t)mag : (int64_t)mag;
  if (is_unsigned) {
    if (value < 0) return min;
    if (value > 0xFFFFFFFFll) return max;
    return (uint32_t)value;
  }
  if (value < -2147483648ll) return min;
  if (value > 2147483647ll) return max;
  return (uint32_t)(int32_t)value;
}

uint32_t ksc_fp_i2f(uint32_t a, int is_unsigned, int rm) {
  int sign = 0;
  uint64_t mag = a;
  if (!is_unsigned && (a >> 31)) {
    sign = 1;
    mag = (uint64_t)(-(int64_t)(int32_t)a);
  }
  if (mag == 0) return 0;
  return round_pack(sign, (u128)mag, 0, rm);
}

#ifdef __cplusplus
}
#endif
