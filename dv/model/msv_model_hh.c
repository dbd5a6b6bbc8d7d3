// Stage 2 of the transaction model, Householder tridiagonalization
#include <string.h>

#include "msv_model_int.h"

// Parts with an exponent field below 67 (magnitude below 2^-60) become signed zeros
static uint32_t small_part(uint32_t part) {
  return (((part >> 23) & 0xffu) < 67u) ? (part & 0x80000000u) : part;
}

static msv_cfp_t small_parts(msv_cfp_t value) {
  return complex_of(small_part(value.re), small_part(value.im));
}

static void refl_store(uint32_t *refl, int word, msv_cfp_t value) {
  refl[2 * word] = value.re;
  refl[2 * word + 1] = value.im;
}

int msv_model_stage_hh(int k, const uint32_t *gram, uint32_t *tdiag, uint32_t *toff, uint32_t *refl) {
  msv_cfp_t a[MSV_MODEL_K_MAX][MSV_MODEL_K_MAX];
  msv_cfp_t x[MSV_MODEL_K_MAX];
  msv_cfp_t u[MSV_MODEL_K_MAX];
  msv_cfp_t p[MSV_MODEL_K_MAX];
  msv_cfp_t w[MSV_MODEL_K_MAX];
  msv_cfp_t leaves[MSV_MODEL_K_MAX];
  uint32_t norms[MSV_MODEL_K_MAX];
  msv_cfp_t delta = complex_of(FP_ONE, MSV_FP32_ZERO);
  const msv_cfp_t zero_c = complex_of(MSV_FP32_ZERO, MSV_FP32_ZERO);
  int word = 0;

  if (!msv_model_params_ok(k, k, 1, 1)) {
    return MSV_MODEL_BAD_ARGS;
  }

  // Upper triangle of B
  memset(a, 0, sizeof a);
  for (int row = 0; row < k; row++) {
    for (int col = row; col < k; col++) {
      a[row][col] = complex_of(gram[2 * word], gram[2 * word + 1]);
      word++;
    }
  }

  tdiag[0] = a[0][0].re;
  refl_store(refl, refl_block(0), delta);

  for (int step = 0; step + 1 < k; step++) {
    int first = step + 1;
    uint32_t s;
    uint32_t mag1;
    uint32_t alpha;
    uint32_t beta;
    uint32_t hb;
    uint32_t kk;
    int zero;
    msv_cfp_t ph;
    msv_cfp_t q;

    // Norm and scale
    for (int col = 0; col < k; col++) {
      norms[col] = MSV_FP32_ZERO;
    }
    for (int col = first; col < k; col++) {
      x[col] = small_parts(complex_conj(a[step][col]));
      norms[col] = msv_fp_add(msv_fp_mul(x[col].re, x[col].re), msv_fp_mul(x[col].im, x[col].im));
    }
    mag1 = msv_fp_sqrt(norms[first]);
    s = lane_tree(norms, k);
    alpha = msv_fp_sqrt(s);
    zero = msv_fp_is_zero(s);
    if (msv_fp_is_zero(mag1)) {
      ph = complex_of(FP_ONE, MSV_FP32_ZERO);
    } else {
      ph = complex_scale(x[first], msv_fp_recip(mag1));
    }
    beta = zero ? MSV_FP32_ZERO : msv_fp_recip(msv_fp_add(s, msv_fp_mul(alpha, mag1)));
    hb = msv_fp_mul(beta, FP_HALF);

    // Householder vector
    u[first] = complex_of(msv_fp_add(x[first].re, msv_fp_mul(ph.re, alpha)),
                          msv_fp_add(x[first].im, msv_fp_mul(ph.im, alpha)));
    for (int col = first + 1; col < k; col++) {
      u[col] = x[col];
    }
    if (zero) {
      for (int col = first; col < k; col++) {
        u[col] = zero_c;
      }
    }

    // Matrix-vector product
    for (int row = first; row < k; row++) {
      msv_cfp_t y;
      for (int col = 0; col < k; col++) {
        leaves[col] = zero_c;
      }
      for (int col = first; col < k; col++) {
        msv_cfp_t entry = (col >= row) ? a[row][col] : complex_conj(a[col][row]);
        leaves[col] = msv_fp_cmul(entry, u[col], 0);
      }
      y = lane_tree_complex(leaves, k);
      p[row] = complex_scale(y, beta);
    }

    // Correction and w
    for (int col = 0; col < k; col++) {
      leaves[col] = zero_c;
    }
    for (int col = first; col < k; col++) {
      leaves[col] = msv_fp_cmul(p[col], u[col], 1);
    }
    q = lane_tree_complex(leaves, k);
    kk = msv_fp_mul(q.re, hb);
    for (int col = first; col < k; col++) {
      w[col] = msv_fp_cmac(p[col], u[col], complex_of(kk, MSV_FP32_ZERO), 0, 1);
    }

    // Rank-2 update of the trailing upper triangle
    for (int row = first; row < k; row++) {
      for (int col = row; col < k; col++) {
        msv_cfp_t g = msv_fp_cmac(a[row][col], u[row], w[col], 1, 1);
        a[row][col] = msv_fp_cmac(g, w[row], u[col], 1, 1);
      }
    }

    // Outputs of the step
    toff[step] = alpha;
    tdiag[first] = a[first][first].re;
    delta = msv_fp_cmul(delta, complex_of(msv_fp_neg(ph.re), msv_fp_neg(ph.im)), 0);
    refl_store(refl, refl_block(first), delta);
    refl_store(refl, refl_block(step) + 1, complex_of(beta, MSV_FP32_ZERO));
    for (int row = first; row < k; row++) {
      refl_store(refl, refl_block(row) + 2 + step, u[row]);
    }
  }
  return MSV_MODEL_OK;
}

int msv_model_refl_written(int k, int word) {
  if (k < 1 || k > MSV_MODEL_K_MAX) {
    return 0;
  }
  for (int row = 0; row < k; row++) {
    int offset = word - refl_block(row);
    if (offset < 0 || offset >= row + 2) {
      continue;
    }
    return offset == 1 ? row <= k - 2 : 1;
  }
  return 0;
}
