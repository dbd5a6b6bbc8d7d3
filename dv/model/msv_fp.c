// FP32 operators of the Massa-SVD datapath, bit-exact to the operator rules
//
// Each operator reads its operands with subnormals as signed zeros, computes
// the exact or binary64-rounded result, and rounds once to binary32. Rounding
// a binary64 result of +, -, *, / or sqrt again to binary32 gives the
// correctly rounded binary32 result because 53 >= 2 * 24 + 2, and every
// binary32 product, quotient and root is a normal binary64 number. The
// tininess test therefore runs on the binary64 value, scaled so that its
// 24-bit rounding is normal in binary32.
//
// Build with -ffp-contract=off so that no multiply and add are fused.

#include "msv_fp.h"

#include <math.h>
#include <string.h>

static float bits_to_float(uint32_t a) {
  float f;
  memcpy(&f, &a, sizeof f);
  return f;
}

uint32_t msv_fp_from_float(float f) {
  uint32_t a;
  memcpy(&a, &f, sizeof a);
  return a;
}

// Operand with a subnormal read as a zero of the same sign
static double operand(uint32_t a) {
  if (((a >> 23) & 0xffu) == 0) {
    return (a >> 31) ? -0.0 : 0.0;
  }
  return (double)bits_to_float(a);
}

double msv_fp_to_double(uint32_t a) { return operand(a); }

// One rounding to binary32 with flush of tiny results and the canonical NaN
static uint32_t round_result(double d) {
  double magnitude;

  if (isnan(d)) {
    return MSV_FP32_QNAN;
  }

  magnitude = fabs(d);
  if (magnitude != 0.0 && magnitude < 0x1p-126) {
    // Round to 24 bits with the exponent unbounded, 2^32 above the threshold
    float scaled = (float)(magnitude * 0x1p32);
    if (scaled < 0x1p-94f) {
      return signbit(d) ? MSV_FP32_NEG_ZERO : MSV_FP32_ZERO;
    }
  }
  return msv_fp_from_float((float)d);
}

uint32_t msv_fp_add(uint32_t a, uint32_t b) { return round_result(operand(a) + operand(b)); }

uint32_t msv_fp_sub(uint32_t a, uint32_t b) { return round_result(operand(a) - operand(b)); }

uint32_t msv_fp_mul(uint32_t a, uint32_t b) { return round_result(operand(a) * operand(b)); }

uint32_t msv_fp_div(uint32_t a, uint32_t b) { return round_result(operand(a) / operand(b)); }

uint32_t msv_fp_recip(uint32_t a) { return round_result(1.0 / operand(a)); }

uint32_t msv_fp_sqrt(uint32_t a) { return round_result(sqrt(operand(a))); }

// Signed 40-bit integer, bits 63:40 of the argument ignored
uint32_t msv_fp_i2f(int64_t a) {
  uint64_t low = (uint64_t)a & ((1ull << 40) - 1);
  int64_t value = (low & (1ull << 39)) ? (int64_t)(low | ~((1ull << 40) - 1)) : (int64_t)low;
  return msv_fp_from_float((float)value);
}

int32_t msv_fp_f2i16(uint32_t a, int32_t shift) {
  double scaled;
  double rounded;

  if (msv_fp_is_nan(a)) {
    return 0;
  }

  // Exact in binary64 for every shift from -128 to 127
  scaled = ldexp(operand(a), shift);
  rounded = nearbyint(scaled);
  if (rounded > 32767.0) {
    return 32767;
  }
  if (rounded < -32768.0) {
    return -32768;
  }
  return (int32_t)rounded;
}

msv_cfp_t msv_fp_cmac(msv_cfp_t acc, msv_cfp_t a, msv_cfp_t b, int conj_b, int sub) {
  uint32_t b_im = conj_b ? msv_fp_neg(b.im) : b.im;
  uint32_t p_rr = msv_fp_mul(a.re, b.re);
  uint32_t p_ii = msv_fp_mul(a.im, b_im);
  uint32_t p_ri = msv_fp_mul(a.re, b_im);
  uint32_t p_ir = msv_fp_mul(a.im, b.re);
  uint32_t s_re = msv_fp_sub(p_rr, p_ii);
  uint32_t s_im = msv_fp_add(p_ri, p_ir);
  msv_cfp_t y;

  y.re = sub ? msv_fp_sub(acc.re, s_re) : msv_fp_add(acc.re, s_re);
  y.im = sub ? msv_fp_sub(acc.im, s_im) : msv_fp_add(acc.im, s_im);
  return y;
}

msv_cfp_t msv_fp_cmul(msv_cfp_t a, msv_cfp_t b, int conj_b) {
  msv_cfp_t zero = {MSV_FP32_ZERO, MSV_FP32_ZERO};
  return msv_fp_cmac(zero, a, b, conj_b, 0);
}

void msv_fp_cmac_words(const uint32_t acc[2], const uint32_t a[2], const uint32_t b[2], int conj_b,
                       int sub, uint32_t y[2]) {
  msv_cfp_t acc_c = {acc[0], acc[1]};
  msv_cfp_t a_c = {a[0], a[1]};
  msv_cfp_t b_c = {b[0], b[1]};
  msv_cfp_t y_c = msv_fp_cmac(acc_c, a_c, b_c, conj_b, sub);
  y[0] = y_c.re;
  y[1] = y_c.im;
}

uint32_t msv_fp_neg(uint32_t a) { return a ^ 0x80000000u; }

uint32_t msv_fp_abs(uint32_t a) { return a & 0x7fffffffu; }

int msv_fp_is_zero(uint32_t a) { return ((a >> 23) & 0xffu) == 0; }

int msv_fp_is_nan(uint32_t a) { return ((a >> 23) & 0xffu) == 0xffu && (a & 0x7fffffu) != 0; }

// a < b on non-NaN values, with subnormals and both zeros equal to zero
int msv_fp_lt(uint32_t a, uint32_t b) {
  int a_zero = msv_fp_is_zero(a);
  int b_zero = msv_fp_is_zero(b);
  int a_neg = (a >> 31) && !a_zero;
  int b_neg = (b >> 31) && !b_zero;

  if (a_zero && b_zero) {
    return 0;
  }
  if (a_neg != b_neg) {
    return a_neg;
  }
  if (a_zero) {
    return !b_neg;
  }
  if (b_zero) {
    return a_neg;
  }
  if (a_neg) {
    return (a & 0x7fffffffu) > (b & 0x7fffffffu);
  }
  return (a & 0x7fffffffu) < (b & 0x7fffffffu);
}
