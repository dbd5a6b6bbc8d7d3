// Helpers shared by the stages of the transaction model
#ifndef MSV_MODEL_INT_H
#define MSV_MODEL_INT_H

#include "msv_model.h"

#define FP_ONE 0x3f800000u
#define FP_HALF 0x3f000000u
#define FP_TWO 0x40000000u
#define FP_FOUR 0x40800000u
#define FP_SHRINK 0x39800000u
#define FP_SLACK 0x3f800800u
#define FP_NEG_INF 0xff800000u

static inline msv_cfp_t complex_of(uint32_t re, uint32_t im) {
  msv_cfp_t value;
  value.re = re;
  value.im = im;
  return value;
}

static inline msv_cfp_t complex_add(msv_cfp_t a, msv_cfp_t b) {
  return complex_of(msv_fp_add(a.re, b.re), msv_fp_add(a.im, b.im));
}

static inline msv_cfp_t complex_conj(msv_cfp_t a) { return complex_of(a.re, msv_fp_neg(a.im)); }

static inline msv_cfp_t complex_scale(msv_cfp_t a, uint32_t scale) {
  return complex_of(msv_fp_mul(a.re, scale), msv_fp_mul(a.im, scale));
}

// Lane tree: pairwise by index, an odd last node passing up unchanged.
// Both trees overwrite their leaves.
static inline uint32_t lane_tree(uint32_t *nodes, int count) {
  while (count > 1) {
    int next = 0;
    for (int i = 0; i < count; i += 2) {
      nodes[next++] = (i + 1 < count) ? msv_fp_add(nodes[i], nodes[i + 1]) : nodes[i];
    }
    count = next;
  }
  return nodes[0];
}

static inline msv_cfp_t lane_tree_complex(msv_cfp_t *nodes, int count) {
  while (count > 1) {
    int next = 0;
    for (int i = 0; i < count; i += 2) {
      nodes[next++] = (i + 1 < count) ? complex_add(nodes[i], nodes[i + 1]) : nodes[i];
    }
    count = next;
  }
  return nodes[0];
}

static inline int fp_le(uint32_t a, uint32_t b) { return !msv_fp_lt(b, a); }

static inline int fp_sign(uint32_t a) { return (int)(a >> 31); }

// Reflector store slot: block r starts at word r(r+3)/2
static inline int refl_block(int row) { return row * (row + 3) / 2; }

#endif
