// DPI-C layer of the Massa-SVD transaction model
//
// Every array is an open array of int, one FP32 word per element (complex
// words as re then im). The actual arguments must be fixed-size unpacked
// arrays of at least the size the job needs, checked here.

#include <stdio.h>

#include "msv_model.h"
#include "svdpi.h"

// Verilator may compile this file as C++
#ifdef __cplusplus
extern "C" {
#endif

static int checked_array(const svOpenArrayHandle array, int words, const char *function, const char *name,
                         void **pointer) {
  int size = svSize(array, 1);
  *pointer = svGetArrayPtr(array);
  if (size < words || *pointer == NULL) {
    fprintf(stderr, "%s: array %s has %d elements, the job needs %d\n", function, name, size, words);
    return 0;
  }
  return 1;
}

#define ARRAY(handle, words, type, variable)                                  \
  type *variable;                                                             \
  do {                                                                        \
    void *pointer_;                                                           \
    if (!checked_array(handle, words, __func__, #handle, &pointer_)) {        \
      return MSV_MODEL_BAD_ARGS;                                              \
    }                                                                         \
    variable = (type *)pointer_;                                              \
  } while (0)

int msv_dpi_stage_gram(int m, int k, const svOpenArrayHandle h, const svOpenArrayHandle gram) {
  if (!msv_model_params_ok(m, k, 1, 1)) {
    return MSV_MODEL_BAD_ARGS;
  }
  ARRAY(h, m * k, const int32_t, h_words);
  ARRAY(gram, msv_model_gram_words(k), uint32_t, gram_words);
  return msv_model_stage_gram(m, k, h_words, gram_words);
}

int msv_dpi_stage_hh(int k, const svOpenArrayHandle gram, const svOpenArrayHandle tdiag,
                     const svOpenArrayHandle toff, const svOpenArrayHandle refl) {
  if (!msv_model_params_ok(k, k, 1, 1)) {
    return MSV_MODEL_BAD_ARGS;
  }
  ARRAY(gram, msv_model_gram_words(k), const uint32_t, gram_words);
  ARRAY(tdiag, k, uint32_t, tdiag_words);
  ARRAY(toff, k - 1, uint32_t, toff_words);
  ARRAY(refl, msv_model_refl_words(k), uint32_t, refl_words);
  return msv_model_stage_hh(k, gram_words, tdiag_words, toff_words, refl_words);
}

int msv_dpi_stage_dc(int k, int iters, const svOpenArrayHandle tdiag, const svOpenArrayHandle toff,
                     const svOpenArrayHandle lambda, const svOpenArrayHandle qd, int *ndefl) {
  if (!msv_model_params_ok(k, k, 1, iters)) {
    return MSV_MODEL_BAD_ARGS;
  }
  ARRAY(tdiag, k, const uint32_t, tdiag_words);
  ARRAY(toff, k - 1, const uint32_t, toff_words);
  ARRAY(lambda, k, uint32_t, lambda_words);
  ARRAY(qd, k * k, uint32_t, qd_words);
  return msv_model_stage_dc(k, iters, tdiag_words, toff_words, lambda_words, qd_words, ndefl);
}

int msv_dpi_stage_back(int k, int t, int trunc_frac, const svOpenArrayHandle lambda,
                       const svOpenArrayHandle qd, const svOpenArrayHandle refl,
                       const svOpenArrayHandle sigma, const svOpenArrayHandle inv_sigma,
                       const svOpenArrayHandle v, int *rank) {
  if (!msv_model_params_ok(k, k, t, 1)) {
    return MSV_MODEL_BAD_ARGS;
  }
  ARRAY(lambda, k, const uint32_t, lambda_words);
  ARRAY(qd, k * k, const uint32_t, qd_words);
  ARRAY(refl, msv_model_refl_words(k), const uint32_t, refl_words);
  ARRAY(sigma, t, uint32_t, sigma_words);
  ARRAY(inv_sigma, t, uint32_t, inv_sigma_words);
  ARRAY(v, 2 * k * t, uint32_t, v_words);
  return msv_model_stage_back(k, t, (uint32_t)trunc_frac, lambda_words, qd_words, refl_words,
                              sigma_words, inv_sigma_words, v_words, rank);
}

int msv_dpi_stage_ub(int m, int k, int t, int u_int16, const svOpenArrayHandle h,
                     const svOpenArrayHandle v, const svOpenArrayHandle inv_sigma,
                     const svOpenArrayHandle u, const svOpenArrayHandle u_scale) {
  if (!msv_model_params_ok(m, k, t, 1)) {
    return MSV_MODEL_BAD_ARGS;
  }
  ARRAY(h, m * k, const int32_t, h_words);
  ARRAY(v, 2 * k * t, const uint32_t, v_words);
  ARRAY(inv_sigma, t, const uint32_t, inv_sigma_words);
  ARRAY(u, 2 * m * t, uint32_t, u_words);
  ARRAY(u_scale, t, int32_t, u_scale_words);
  return msv_model_stage_ub(m, k, t, u_int16, h_words, v_words, inv_sigma_words, u_words,
                            u_scale_words);
}

int msv_dpi_job(int m, int k, int t, int iters, int trunc_frac, int u_int16, const svOpenArrayHandle h,
                const svOpenArrayHandle gram, const svOpenArrayHandle sigma,
                const svOpenArrayHandle inv_sigma, const svOpenArrayHandle v, const svOpenArrayHandle u,
                const svOpenArrayHandle u_scale, int *rank, int *ndefl) {
  if (!msv_model_params_ok(m, k, t, iters)) {
    return MSV_MODEL_BAD_ARGS;
  }
  ARRAY(h, m * k, const int32_t, h_words);
  ARRAY(gram, msv_model_gram_words(k), uint32_t, gram_words);
  ARRAY(sigma, t, uint32_t, sigma_words);
  ARRAY(inv_sigma, t, uint32_t, inv_sigma_words);
  ARRAY(v, 2 * k * t, uint32_t, v_words);
  ARRAY(u, 2 * m * t, uint32_t, u_words);
  ARRAY(u_scale, t, int32_t, u_scale_words);
  return msv_model_job(m, k, t, iters, (uint32_t)trunc_frac, u_int16, h_words, gram_words, sigma_words,
                       inv_sigma_words, v_words, u_words, u_scale_words, rank, ndefl);
}

#ifdef __cplusplus
}
#endif
