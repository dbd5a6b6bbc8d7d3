// Massa-SVD transaction model of one job, stage by stage
#ifndef MSV_MODEL_H
#define MSV_MODEL_H

#include <stdint.h>

#include "msv_fp.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MSV_MODEL_M_MAX 128
#define MSV_MODEL_K_MAX 32
#define MSV_MODEL_ITERS_MAX 31
#define MSV_MODEL_REFL_WORDS_MAX (MSV_MODEL_K_MAX * (MSV_MODEL_K_MAX + 3))

// Status of every model call
#define MSV_MODEL_OK 0
#define MSV_MODEL_BAD_ARGS -1

// Stage numbers of msv_model_latency
#define MSV_STAGE_TOTAL 0
#define MSV_STAGE_GRAM 1
#define MSV_STAGE_HH 2
#define MSV_STAGE_DC 3
#define MSV_STAGE_BACK 4
#define MSV_STAGE_UB 5

// Build maximums that the schedule and the parameter check follow, 128 and 32 by default
int msv_model_set_build(int m_max, int k_max);

// Array layouts, all dense for the job's own M, K and T:
//   h          M x K complex int16, h[m * K + k], re in bits 15:0, im in bits 31:16
//   gram       K(K+1)/2 complex words, upper triangle row by row, re then im
//   tdiag      K words, toff K-1 words (T[i][i+1])
//   refl       reflector store slot, K(K+3)/2 complex words re then im, block r at
//              word r(r+3)/2; words the stage does not write are left as passed
//   lambda     K words, qd K x K words row-major (qd[row * K + col])
//   sigma      T words, inv_sigma T words
//   v          K x T complex words, column-major (v[2 * (t * K + k)] re, +1 im)
//   u          M x T complex, column-major, FP32 words, or with u_int16 set the
//              int16 parts sign-extended to 32 bits
//   u_scale    T shifts
int msv_model_stage_gram(int m, int k, const int32_t *h, uint32_t *gram);
int msv_model_stage_hh(int k, const uint32_t *gram, uint32_t *tdiag, uint32_t *toff, uint32_t *refl);
int msv_model_stage_dc(int k, int iters, const uint32_t *tdiag, const uint32_t *toff, uint32_t *lambda,
                       uint32_t *qd, int *ndefl);
int msv_model_stage_back(int k, int t, uint32_t trunc_frac, const uint32_t *lambda, const uint32_t *qd,
                         const uint32_t *refl, uint32_t *sigma, uint32_t *inv_sigma, uint32_t *v,
                         int *rank);
int msv_model_stage_ub(int m, int k, int t, int u_int16, const int32_t *h, const uint32_t *v,
                       const uint32_t *inv_sigma, uint32_t *u, int32_t *u_scale);

int msv_model_job(int m, int k, int t, int iters, uint32_t trunc_frac, int u_int16, const int32_t *h,
                  uint32_t *gram, uint32_t *sigma, uint32_t *inv_sigma, uint32_t *v, uint32_t *u,
                  int32_t *u_scale, int *rank, int *ndefl);

// Deflations of the last msv_model_stage_dc call at one merge level, and the
// close-pole rotations among them at one tree step of that level
int msv_model_dc_deflations(int level);
int msv_model_dc_rotations(int level, int step);

// Cycles from a stage's start pulse to its done pulse, or the sum over stages
int msv_model_latency(int m, int k, int t, int iters, int stage);

// 32-bit words of the Gram array and of the reflector store slot of a job
int msv_model_gram_words(int k);
int msv_model_refl_words(int k);

// 1 when the Householder stage writes complex word `word` of the slot for a job of K = k
int msv_model_refl_written(int k, int word);
int msv_model_params_ok(int m, int k, int t, int iters);

#ifdef __cplusplus
}
#endif

#endif
