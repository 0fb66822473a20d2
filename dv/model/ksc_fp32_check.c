/* FP32 model check against the C library */

#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

uint32_t ksc_fp_add(uint32_t a, uint32_t b, int neg_a, int neg_b, int rm);
uint32_t ksc_fp_mul(uint32_t a, uint32_t b, int neg, int rm);
uint32_t ksc_fp_fma(uint32_t a, uint32_t b, uint32_t c, int neg_p, int neg_c, int rm);
uint32_t ksc_fp_f2i(uint32_t a, int is_unsigned, int rm);
uint32_t ksc_fp_i2f(uint32_t a, int is_unsigned, int rm);

#define VECTORS 3000000L
#define SHOW 10

static const int modes[4] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};
static uint64_t state = 88172645463325252ull;
static long mismatches;

static float as_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, 4);
  return value;
}

/* Return the bits of a library result, with every NaN made canonical */
static uint32_t as_bits(float value) {
  uint32_t bits;
  if (isnan(value)) return 0x7FC00000u;
  memcpy(&bits, &value, 4);
  return bits;
}

/* Draw operands with many zeros, subnormals, infinities and NaNs */
static uint32_t draw(void) {
  uint32_t value;
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  value = (uint32_t)state;
  switch (value % 8) {
    case 0: return value & 0x807FFFFFu;
    case 1: return (value & 0x80000000u) | 0x7F800000u | ((value >> 8) % 3 ? (value & 0x7FFFFFu) : 0);
    case 2: return value & 0x8FFFFFFFu;
    default: return (uint32_t)(state >> 32);
  }
}

static void report(const char *what, int rm, uint32_t a, uint32_t b, uint32_t want, uint32_t got) {
  if (want == got) return;
  if (mismatches < SHOW) printf("%s rm%d %08x %08x: library %08x, model %08x\n", what, rm, a, b, want, got);
  mismatches++;
}

static uint32_t saturate(double value, int is_unsigned) {
  if (is_unsigned) return value > 4294967295.0 ? 0xFFFFFFFFu : (value < 0 ? 0 : (uint32_t)value);
  if (value > 2147483647.0) return 0x7FFFFFFFu;
  if (value < -2147483648.0) return 0x80000000u;
  return (uint32_t)(int32_t)value;
}

int main(void) {
  for (long n = 0; n < VECTORS; n++) {
    uint32_t a = draw(), b = draw(), c = draw();
    int rm = (int)(n % 4);
    volatile float fa = as_float(a), fb = as_float(b), fc = as_float(c);
    volatile int32_t sa = (int32_t)a;
    volatile uint32_t ua = a;
    volatile double product = (double)fa * (double)fb;
    uint32_t fma_bits, nfma_bits, add_bits, mul_bits, i2f_bits, u2f_bits;
    volatile double rounded;

    /* Round in the library under each directed mode */
    fesetround(modes[rm]);
    fma_bits = as_bits(fmaf(fa, fb, fc));
    nfma_bits = as_bits(fmaf(-fa, fb, -fc));
    add_bits = as_bits(fa + fb);
    mul_bits = as_bits(fa * fb);
    i2f_bits = as_bits((float)sa);
    u2f_bits = as_bits((float)ua);
    rounded = nearbyint((double)fa);
    fesetround(FE_TONEAREST);

    report("fma", rm, a, b, fma_bits, ksc_fp_fma(a, b, c, 0, 0, rm));
    report("fma negated", rm, a, b, nfma_bits, ksc_fp_fma(a, b, c, 1, 1, rm));
    report("add", rm, a, b, add_bits, ksc_fp_add(a, b, 0, 0, rm));
    report("mul", rm, a, b, mul_bits, ksc_fp_mul(a, b, 0, rm));
    report("i2f", rm, a, 0, i2f_bits, ksc_fp_i2f(a, 0, rm));
    report("u2f", rm, a, 0, u2f_bits, ksc_fp_i2f(a, 1, rm));
    report("f2i", rm, a, 0, isnan(fa) ? 0x7FFFFFFFu : saturate(rounded, 0), ksc_fp_f2i(a, 0, rm));
    report("f2u", rm, a, 0, isnan(fa) ? 0xFFFFFFFFu : saturate(rounded, 1), ksc_fp_f2i(a, 1, rm));

    /* Check RMM, which the library lacks, from the exact double product and round() */
    {
      uint32_t want;
      if (isnan(product)) {
        want = 0x7FC00000u;
      } else if (fabs(product) > 3.4028235677973366e38) {
        want = as_bits(product < 0 ? -INFINITY : INFINITY);
      } else {
        volatile float toward_zero;
        float away;
        fesetround(FE_TOWARDZERO);
        toward_zero = (float)product;
        fesetround(FE_TONEAREST);
        away = nextafterf(toward_zero, product < 0 ? -INFINITY : INFINITY);
        if (product != (double)toward_zero && product == ((double)toward_zero + (double)away) / 2)
          want = as_bits(away);
        else
          want = as_bits((float)product);
      }
      report("mul rmm", 4, a, b, want, ksc_fp_mul(a, b, 0, 4));
      report("f2i rmm", 4, a, 0, isnan(fa) ? 0x7FFFFFFFu : saturate(round((double)fa), 0),
             ksc_fp_f2i(a, 0, 4));
    }
  }
  printf("FP32 model check: %ld vectors, %ld mismatches\n", VECTORS, mismatches);
  return mismatches != 0;
}
