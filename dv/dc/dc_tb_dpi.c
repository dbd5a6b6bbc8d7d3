// DPI helpers of the D&C testbench: test matrices and float64 checks
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "msv_fp.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 256
#define KM 32

typedef struct {
  uint32_t d[KM], e[KM];
  uint32_t got_lambda[KM], got_q[KM * KM];
} slot_t;

static slot_t slots[SLOTS];

void dc_tb_set_got(int slot, int kmax, int lambda, int r, int c, int value) {
  if (lambda)
    slots[slot & 255].got_lambda[c] = (uint32_t)value;
  else
    slots[slot & 255].got_q[r * kmax + c] = (uint32_t)value;
}

// Eigenvalues below x of the float64 tridiagonal (Sturm count)
static int sturm_count(int k, const double *d, const double *e, double x) {
  int count = 0;
  double q = 1.0;
  for (int i = 0; i < k; i++) {
    double off = (i > 0) ? e[i - 1] * e[i - 1] : 0.0;
    q = d[i] - x - ((i > 0) ? off / q : 0.0);
    if (q == 0.0) q = -1e-300;
    if (q < 0.0) count++;
  }
  return count;
}

// Largest relative eigenvalue error, max |Q^T Q - I| and ||T Q - Q L||_F / ||T||_F
void dc_tb_numeric(int slot, int k, int kmax, double *eig_err, double *orth, double *resid) {
  slot_t *s = &slots[slot & 255];
  double d[KM], e[KM], lam[KM], ref[KM], q[KM][KM];
  double bound = 0.0, scale = 0.0, tnorm = 0.0, rnorm = 0.0;

  for (int i = 0; i < k; i++) {
    d[i] = msv_fp_to_double(s->d[i]);
    e[i] = (i < k - 1) ? msv_fp_to_double(s->e[i]) : 0.0;
    lam[i] = msv_fp_to_double(s->got_lambda[i]);
    for (int c = 0; c < k; c++) q[i][c] = msv_fp_to_double(s->got_q[i * kmax + c]);
  }
  for (int i = 0; i < k; i++) {
    double b = fabs(d[i]) + ((i > 0) ? fabs(e[i - 1]) : 0.0) + fabs(e[i]);
    if (b > bound) bound = b;
    tnorm += d[i] * d[i] + 2.0 * e[i] * e[i];
  }
  bound += 1.0;
  for (int m = 0; m < k; m++) {
    double lo = -bound, hi = bound;
    for (int it = 0; it < 200; it++) {
      double mid = 0.5 * (lo + hi);
      if (sturm_count(k, d, e, mid) > m)
        hi = mid;
      else
        lo = mid;
    }
    ref[m] = 0.5 * (lo + hi);
    if (fabs(ref[m]) > scale) scale = fabs(ref[m]);
  }
  // Lambda comes ascending from the stage
  *eig_err = 0.0;
  for (int m = 0; m < k; m++) {
    // A zero matrix has no scale, and bisection leaves about 1e-60 there
    double err = fabs(lam[m] - ref[m]) / (scale > 1e-30 ? scale : 1.0);
    if (!(err <= *eig_err)) *eig_err = err;
  }
  *orth = 0.0;
  for (int a = 0; a < k; a++) {
    for (int b = 0; b < k; b++) {
      double dot = 0.0;
      for (int r = 0; r < k; r++) dot += q[r][a] * q[r][b];
      double err = fabs(dot - (a == b ? 1.0 : 0.0));
      if (!(err <= *orth)) *orth = err;
    }
  }
  for (int r = 0; r < k; r++) {
    for (int c = 0; c < k; c++) {
      double tq = d[r] * q[r][c];
      if (r > 0) tq += e[r - 1] * q[r - 1][c];
      if (r < k - 1) tq += e[r] * q[r + 1][c];
      double diff = tq - q[r][c] * lam[c];
      rnorm += diff * diff;
    }
  }
  *resid = (tnorm > 0.0) ? sqrt(rnorm / tnorm) : sqrt(rnorm);
}

// Test inputs
enum {
  CASE_RANDOM,
  CASE_ZERO,
  CASE_DIAGONAL,
  CASE_EQUAL_DIAG,
  CASE_EQUAL_BLOCKS,
  CASE_IDENTITY,
  CASE_CLOSE,
  CASE_GRADED,
  CASE_GRADED_PATH,
  CASE_ZERO_LEVEL,
  CASE_SCALED_IDENTITY,
  CASE_KINDS
};

static uint64_t rng_state;

static double rng_uniform(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (double)(rng_state >> 11) * 0x1p-53;
}

static double rng_normal(void) {
  double u = rng_uniform() + 0x1p-60, v = rng_uniform();
  return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

static uint32_t to_fp(double x) { return msv_fp_from_float((float)x); }

// Merge level at which e_i is the coupling rho: one more than the trailing ones of i
static int coupling_level(int i) {
  int level = 1;
  while (i & 1) {
    i >>= 1;
    level++;
  }
  return level;
}

// Torn poles all near zero, with the coupling of level l about 2^(spacing l) times that
// of level l - 1. A merge then sees its child spectra as runs of poles that lie within
// the close-pole tolerance of that level, so every tree step rotates. The seed adds a
// relative jitter of up to 2^-12 to the couplings.
static void graded_path(slot_t *s, int k, int spacing) {
  double e[KM + 1];
  int base = -3 * spacing;
  for (int i = 0; i < k - 1; i++) {
    e[i] = ldexp(1.0 + ldexp(rng_uniform(), -12), spacing * coupling_level(i) + base);
  }
  for (int i = 0; i < KM; i++) {
    double left = (i > 0 && i < k) ? e[i - 1] : 0.0;
    double right = (i < k - 1) ? e[i] : 0.0;
    s->d[i] = (i < k) ? to_fp(left + right) : 0u;
    s->e[i] = (i < k - 1) ? to_fp(e[i]) : 0u;
  }
}

int dc_tb_case_kinds(void) { return CASE_KINDS; }

void dc_tb_make_case(int slot, int kind, int k, int seed, int param) {
  slot_t *s = &slots[slot & 255];
  rng_state = 0x9e3779b97f4a7c15ull ^ (uint64_t)(uint32_t)seed * 0x100000001b3ull;
  if (kind == CASE_GRADED_PATH) {
    graded_path(s, k, param);
    return;
  }
  for (int i = 0; i < KM; i++) {
    double d = 0.0, e = 0.0;
    switch (kind) {
      case CASE_RANDOM:
        d = 100.0 * rng_normal();
        e = fabs(100.0 * rng_normal());
        break;
      case CASE_DIAGONAL:
        d = rng_normal();
        break;
      case CASE_EQUAL_DIAG:
        d = 3.0;
        e = 1.0;
        break;
      case CASE_EQUAL_BLOCKS:
        d = 2.0;
        e = (i % 2 == 0) ? 1.0 : 0.0;
        break;
      case CASE_IDENTITY:
        d = 1.0;
        break;
      case CASE_CLOSE:
        d = 5.0 + 1e-6 * rng_normal();
        e = 1e-3 * fabs(rng_normal());
        break;
      case CASE_GRADED:
        d = pow(10.0, -3.0 + 6.0 * rng_uniform());
        e = pow(10.0, -3.0 + 6.0 * rng_uniform());
        break;
      case CASE_ZERO_LEVEL:
        d = 100.0 * rng_normal();
        e = (coupling_level(i) == param) ? 0.0 : fabs(100.0 * rng_normal());
        break;
      case CASE_SCALED_IDENTITY:
        d = ldexp(1.0, param);
        break;
      default:
        break;
    }
    s->d[i] = (i < k) ? to_fp(d) : 0u;
    s->e[i] = (i < k - 1) ? to_fp(e) : 0u;
  }
}

int dc_tb_get_t(int slot, int index, int offdiag) {
  return (int)(offdiag ? slots[slot & 255].e[index] : slots[slot & 255].d[index]);
}

#ifdef __cplusplus
}
#endif
