// Stage 4 of the transaction model, back transformation
#include "msv_model_int.h"

// λ_a strictly greater under the sort rule: zeros equal, NaN as -infinity
static int sorts_greater(uint32_t a, uint32_t b) {
  if (msv_fp_is_nan(a)) {
    return 0;
  }
  if (msv_fp_is_nan(b)) {
    return a != FP_NEG_INF;
  }
  return msv_fp_lt(b, a);
}

static int sorts_before(const uint32_t *lambda, int a, int b) {
  if (sorts_greater(lambda[a], lambda[b])) {
    return 1;
  }
  return !sorts_greater(lambda[b], lambda[a]) && a < b;
}

int msv_model_stage_back(int k, int t, uint32_t trunc_frac, const uint32_t *lambda, const uint32_t *qd,
                         const uint32_t *refl, uint32_t *sigma, uint32_t *inv_sigma, uint32_t *v,
                         int *rank) {
  int order[MSV_MODEL_K_MAX];
  uint32_t sigma_all[MSV_MODEL_K_MAX];
  msv_cfp_t y[MSV_MODEL_K_MAX][MSV_MODEL_K_MAX];
  msv_cfp_t leaves[MSV_MODEL_K_MAX];
  const msv_cfp_t zero_c = complex_of(MSV_FP32_ZERO, MSV_FP32_ZERO);
  uint32_t threshold;
  int kept = 0;

  if (!msv_model_params_ok(k, k, t, 1)) {
    return MSV_MODEL_BAD_ARGS;
  }

  // Descending sort, insertion with the strict rule
  for (int i = 0; i < k; i++) {
    int position = i;
    while (position > 0 && sorts_before(lambda, i, order[position - 1])) {
      order[position] = order[position - 1];
      position--;
    }
    order[position] = i;
  }

  // Singular values and truncation
  for (int position = 0; position < k; position++) {
    uint32_t value = lambda[order[position]];
    if (msv_fp_is_nan(value) || msv_fp_is_zero(value) || msv_fp_lt(value, MSV_FP32_ZERO)) {
      value = MSV_FP32_ZERO;
    }
    sigma_all[position] = msv_fp_sqrt(value);
  }
  threshold = msv_fp_mul(trunc_frac, sigma_all[0]);
  for (int position = 0; position < t; position++) {
    uint32_t value = sigma_all[position];
    int cut = msv_fp_is_zero(value) || (!msv_fp_is_nan(threshold) && msv_fp_lt(value, threshold));
    sigma[position] = cut ? MSV_FP32_ZERO : value;
    inv_sigma[position] = cut ? MSV_FP32_ZERO : msv_fp_recip(value);
    kept += !cut;
  }
  *rank = kept;

  // Phases
  for (int column = 0; column < t; column++) {
    for (int row = 0; row < k; row++) {
      int word = refl_block(row);
      msv_cfp_t delta = complex_of(refl[2 * word], refl[2 * word + 1]);
      y[row][column] = complex_scale(delta, qd[row * k + order[column]]);
    }
  }

  // Reflectors in reverse order
  for (int step = k - 2; step >= 0; step--) {
    uint32_t beta = refl[2 * (refl_block(step) + 1)];
    for (int column = 0; column < t; column++) {
      msv_cfp_t g;
      msv_cfp_t h;
      for (int row = 0; row < k; row++) {
        leaves[row] = zero_c;
      }
      for (int row = step + 1; row < k; row++) {
        int word = refl_block(row) + 2 + step;
        leaves[row] = msv_fp_cmul(y[row][column], complex_of(refl[2 * word], refl[2 * word + 1]), 1);
      }
      g = lane_tree_complex(leaves, k);
      h = complex_scale(g, beta);
      for (int row = step + 1; row < k; row++) {
        int word = refl_block(row) + 2 + step;
        y[row][column] = msv_fp_cmac(y[row][column], complex_of(refl[2 * word], refl[2 * word + 1]), h, 0, 1);
      }
    }
  }

  for (int column = 0; column < t; column++) {
    for (int row = 0; row < k; row++) {
      v[2 * (column * k + row)] = y[row][column].re;
      v[2 * (column * k + row) + 1] = y[row][column].im;
    }
  }
  return MSV_MODEL_OK;
}
