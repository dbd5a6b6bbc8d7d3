// FP32 operators of the Massa-SVD datapath, bit-exact to the operator rules
#ifndef MSV_FP_H
#define MSV_FP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MSV_FP32_ZERO 0x00000000u
#define MSV_FP32_NEG_ZERO 0x80000000u
#define MSV_FP32_ONE 0x3f800000u
#define MSV_FP32_QNAN 0x7fc00000u
#define MSV_FP32_INF 0x7f800000u

typedef struct {
  uint32_t re;
  uint32_t im;
} msv_cfp_t;

uint32_t msv_fp_add(uint32_t a, uint32_t b);
uint32_t msv_fp_sub(uint32_t a, uint32_t b);
uint32_t msv_fp_mul(uint32_t a, uint32_t b);
uint32_t msv_fp_div(uint32_t a, uint32_t b);
uint32_t msv_fp_recip(uint32_t a);
uint32_t msv_fp_sqrt(uint32_t a);
uint32_t msv_fp_i2f(int64_t a);
int32_t msv_fp_f2i16(uint32_t a, int32_t shift);

msv_cfp_t msv_fp_cmac(msv_cfp_t acc, msv_cfp_t a, msv_cfp_t b, int conj_b, int sub);
msv_cfp_t msv_fp_cmul(msv_cfp_t a, msv_cfp_t b, int conj_b);

// Flat forms for ctypes, complex operands as (re, im) word pairs
void msv_fp_cmac_words(const uint32_t acc[2], const uint32_t a[2], const uint32_t b[2], int conj_b,
                       int sub, uint32_t y[2]);

// Bit-pattern helpers, no rounding
uint32_t msv_fp_neg(uint32_t a);
uint32_t msv_fp_abs(uint32_t a);
int msv_fp_is_zero(uint32_t a);
int msv_fp_is_nan(uint32_t a);
int msv_fp_lt(uint32_t a, uint32_t b);
double msv_fp_to_double(uint32_t a);
uint32_t msv_fp_from_float(float f);

#ifdef __cplusplus
}
#endif

#endif
