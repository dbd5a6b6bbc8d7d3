// Stage 5 of the transaction model, U = H V Σ^-1
#include "msv_model_int.h"

static int32_t sample_part(int32_t sample, int high) {
  return high ? (int16_t)((uint32_t)sample >> 16) : (int16_t)(sample & 0xffff);
}

int msv_model_stage_ub(int m, int k, int t, int u_int16, const int32_t *h, const uint32_t *v,
                       const uint32_t *inv_sigma, uint32_t *u, int32_t *u_scale) {
  msv_cfp_t products[MSV_MODEL_K_MAX];

  if (!msv_model_params_ok(m, k, t, 1)) {
    return MSV_MODEL_BAD_ARGS;
  }

  for (int column = 0; column < t; column++) {
    uint32_t rinv = inv_sigma[column];
    uint32_t *entries = &u[2 * column * m];
    int exponent_max = 0;
    int shift;

    for (int row = 0; row < m; row++) {
      msv_cfp_t sum;
      uint32_t *entry = &entries[2 * row];

      for (int layer = 0; layer < k; layer++) {
        int32_t sample = h[row * k + layer];
        msv_cfp_t h_value;
        msv_cfp_t v_value;
        h_value.re = msv_fp_i2f(sample_part(sample, 0));
        h_value.im = msv_fp_i2f(sample_part(sample, 1));
        v_value.re = v[2 * (column * k + layer)];
        v_value.im = v[2 * (column * k + layer) + 1];
        products[layer] = msv_fp_cmul(h_value, v_value, 0);
      }
      sum = lane_tree_complex(products, k);

      // Truncated column, a select rather than a multiply
      if (msv_fp_is_zero(rinv)) {
        entry[0] = MSV_FP32_ZERO;
        entry[1] = MSV_FP32_ZERO;
      } else {
        entry[0] = msv_fp_mul(sum.re, rinv);
        entry[1] = msv_fp_mul(sum.im, rinv);
      }
    }

    // Block-scaled int16, one shift per column
    u_scale[column] = 0;
    if (!u_int16) {
      continue;
    }
    for (int part = 0; part < 2 * m; part++) {
      int exponent = (int)((entries[part] >> 23) & 0xffu);
      exponent_max = exponent > exponent_max ? exponent : exponent_max;
    }
    shift = (exponent_max == 0) ? 0 : (141 - exponent_max < 127 ? 141 - exponent_max : 127);
    u_scale[column] = shift;
    for (int part = 0; part < 2 * m; part++) {
      entries[part] = (uint32_t)msv_fp_f2i16(entries[part], shift);
    }
  }
  return MSV_MODEL_OK;
}
