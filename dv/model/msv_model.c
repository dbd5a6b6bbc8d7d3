// Massa-SVD transaction model: parameters, schedule, Gram stage and the job
#include "msv_model.h"

#include <string.h>

int msv_model_gram_words(int k) { return k * (k + 1); }

int msv_model_refl_words(int k) { return k * (k + 3); }

// Build parameters that the schedule depends on

static int build_m_max = MSV_MODEL_M_MAX;
static int build_k_max = MSV_MODEL_K_MAX;

int msv_model_set_build(int m_max, int k_max) {
  if (k_max < 1 || k_max > MSV_MODEL_K_MAX || m_max < k_max || m_max > MSV_MODEL_M_MAX) {
    return MSV_MODEL_BAD_ARGS;
  }
  build_m_max = m_max;
  build_k_max = k_max;
  return MSV_MODEL_OK;
}

int msv_model_params_ok(int m, int k, int t, int iters) {
  return k >= 1 && k <= build_k_max && m >= k && m <= build_m_max && t >= 1 && t <= k && iters >= 1 &&
         iters <= MSV_MODEL_ITERS_MAX;
}

// Schedule table, the latency functions of msv_sched_pkg

#define LAT_ADD 2
#define LAT_MUL 2
#define LAT_CMAC 6
#define LAT_I2F 2
#define LAT_F2I 2
#define CHBUF_RD_LAT 2

static int clog2_small(int k) {
  int levels = 0;
  for (int step = 0; step < 7; step++) {
    if ((1 << step) < k) {
      levels = step + 1;
    }
  }
  return levels;
}

static int lat_gram(int m, int k) {
  int lanes = 2 * build_k_max;
  int entries = k * (k + 1) / 2;
  int passes = (entries + lanes - 1) / lanes;
  int period = m > lanes ? m : lanes;
  return (passes - 1) * period + m + (entries - (passes - 1) * lanes) + 9;
}

static int lat_hh(int k) {
  if (k < 2) {
    return 4;
  }
  return 4 + (k - 1) * (64 + 4 * clog2_small(build_k_max)) + ((k * (k - 1)) >> 1);
}

static int lat_dc(int k, int iters) {
  int cycles = 3 * k + 10;
  for (int level = 1; level <= clog2_small(k); level++) {
    int block = 1 << level;
    cycles += 7 * block + 105 + 22 * level + iters * (block + 48) + block * block / 4;
  }
  return cycles;
}

static int lat_back(int k, int t) {
  int sort_levels = clog2_small(build_k_max);
  int sort_cycles = (sort_levels * (sort_levels + 1) / 2 + 1) / 2;
  int sorted = 2 + sort_cycles;
  int first = (k + 6 > sorted) ? k + 6 : sorted;
  int period = 17 + 2 * clog2_small(k);
  int out_start;

  if (t > period) {
    period = t;
  }
  if (k + 1 > period) {
    period = k + 1;
  }
  out_start = first + (k - 1) * period;
  if (sorted + 17 + t > out_start) {
    out_start = sorted + 17 + t;
  }
  return out_start + t * ((k + 3) >> 2) + 4;
}

static int lat_ub(int m, int k, int t) {
  int rows = (m + 3) & ~3;
  int group_log2 = (k > build_k_max / 2) ? 0 : (k > build_k_max / 4) ? 1 : 2;
  int passes = (t + (1 << group_log2) - 1) >> group_log2;
  int last_groups = t - ((passes - 1) << group_log2);
  return passes * rows + last_groups * (rows >> 2) + CHBUF_RD_LAT + LAT_I2F + LAT_CMAC +
         clog2_small(build_k_max) * LAT_ADD + LAT_MUL + LAT_F2I + 4;
}

int msv_model_latency(int m, int k, int t, int iters, int stage) {
  switch (stage) {
    case MSV_STAGE_GRAM:
      return lat_gram(m, k);
    case MSV_STAGE_HH:
      return lat_hh(k);
    case MSV_STAGE_DC:
      return lat_dc(k, iters);
    case MSV_STAGE_BACK:
      return lat_back(k, t);
    case MSV_STAGE_UB:
      return lat_ub(m, k, t);
    case MSV_STAGE_TOTAL:
      return lat_gram(m, k) + lat_hh(k) + lat_dc(k, iters) + lat_back(k, t) + lat_ub(m, k, t);
    default:
      return -1;
  }
}

// Stage 1, Gram matrix

static int64_t sample_re(int32_t sample) { return (int16_t)(sample & 0xffff); }

static int64_t sample_im(int32_t sample) { return (int16_t)((uint32_t)sample >> 16); }

// B = H^H H is exact in 40 bits for every M up to 128, so the order of the
// integer sums does not matter. Each entry is converted once.
int msv_model_stage_gram(int m, int k, const int32_t *h, uint32_t *gram) {
  int word = 0;

  if (!msv_model_params_ok(m, k, 1, 1)) {
    return MSV_MODEL_BAD_ARGS;
  }

  for (int row = 0; row < k; row++) {
    for (int col = row; col < k; col++) {
      int64_t sum_re = 0;
      int64_t sum_im = 0;
      for (int antenna = 0; antenna < m; antenna++) {
        int32_t left = h[antenna * k + row];
        int32_t right = h[antenna * k + col];
        sum_re += sample_re(left) * sample_re(right) + sample_im(left) * sample_im(right);
        sum_im += sample_re(left) * sample_im(right) - sample_im(left) * sample_re(right);
      }
      gram[2 * word] = msv_fp_i2f(sum_re);
      gram[2 * word + 1] = msv_fp_i2f(sum_im);
      word++;
    }
  }
  return MSV_MODEL_OK;
}

// Whole job

int msv_model_job(int m, int k, int t, int iters, uint32_t trunc_frac, int u_int16, const int32_t *h,
                  uint32_t *gram, uint32_t *sigma, uint32_t *inv_sigma, uint32_t *v, uint32_t *u,
                  int32_t *u_scale, int *rank, int *ndefl) {
  uint32_t tdiag[MSV_MODEL_K_MAX];
  uint32_t toff[MSV_MODEL_K_MAX];
  uint32_t refl[MSV_MODEL_REFL_WORDS_MAX];
  uint32_t lambda[MSV_MODEL_K_MAX];
  uint32_t qd[MSV_MODEL_K_MAX * MSV_MODEL_K_MAX];
  int status;

  if (!msv_model_params_ok(m, k, t, iters)) {
    return MSV_MODEL_BAD_ARGS;
  }

  memset(refl, 0, sizeof refl);
  status = msv_model_stage_gram(m, k, h, gram);
  if (status == MSV_MODEL_OK) {
    status = msv_model_stage_hh(k, gram, tdiag, toff, refl);
  }
  if (status == MSV_MODEL_OK) {
    status = msv_model_stage_dc(k, iters, tdiag, toff, lambda, qd, ndefl);
  }
  if (status == MSV_MODEL_OK) {
    status = msv_model_stage_back(k, t, trunc_frac, lambda, qd, refl, sigma, inv_sigma, v, rank);
  }
  if (status == MSV_MODEL_OK) {
    status = msv_model_stage_ub(m, k, t, u_int16, h, v, inv_sigma, u, u_scale);
  }
  return status;
}
