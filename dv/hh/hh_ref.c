// Stage 2 reference of the Householder unit test, written from doc/ops_hh.rst
// on the operator model of dv/model. It keeps one job in static state and is
// read back word by word through DPI.

#include <stdint.h>
#include <string.h>

#include "../model/msv_fp.h"

#ifdef __cplusplus
extern "C" {
#endif
void hh_ref_set_b(int row, int col, uint32_t re, uint32_t im);
void hh_ref_run(int k);
uint32_t hh_ref_d(int index);
uint32_t hh_ref_e(int index);
uint32_t hh_ref_slot_re(int word);
uint32_t hh_ref_slot_im(int word);
int hh_ref_slot_written(int word);
#ifdef __cplusplus
}
#endif

#define REF_K_MAX 64
#define REF_SLOT_WORDS (REF_K_MAX * (REF_K_MAX + 3) / 2)

static msv_cfp_t ref_b[REF_K_MAX][REF_K_MAX];
static uint32_t ref_d[REF_K_MAX];
static uint32_t ref_e[REF_K_MAX];
static msv_cfp_t ref_slot[REF_SLOT_WORDS];
static int ref_written[REF_SLOT_WORDS];

static const msv_cfp_t c_zero = {MSV_FP32_ZERO, MSV_FP32_ZERO};
static const msv_cfp_t c_one = {MSV_FP32_ONE, MSV_FP32_ZERO};

static msv_cfp_t conj_of(msv_cfp_t z) {
  z.im = msv_fp_neg(z.im);
  return z;
}

static int block_of(int row) { return row * (row + 3) / 2; }

// Parts of x below 2^-60 become a zero of the same sign
static uint32_t flush_small(uint32_t value) {
  if (((value >> 23) & 0xffu) < 67u) return value & 0x80000000u;
  return value;
}

static msv_cfp_t column_entry(msv_cfp_t z) {
  z = conj_of(z);
  z.re = flush_small(z.re);
  z.im = flush_small(z.im);
  return z;
}

static void slot_put(int word, msv_cfp_t value) {
  ref_slot[word] = value;
  ref_written[word] = 1;
}

// Lane tree with the pass-through rule at lane k
static msv_cfp_t lane_tree(const msv_cfp_t *leaf, int k) {
  msv_cfp_t level[REF_K_MAX];
  int width = 1;
  int span;
  int lane;

  while (width < k) width *= 2;
  for (lane = 0; lane < width; lane++) level[lane] = (lane < k) ? leaf[lane] : c_zero;

  for (span = 1; width > 1; span *= 2) {
    int node;
    for (node = 0; node < width / 2; node++) {
      int right_lane = (2 * node + 1) * span;
      msv_cfp_t left = level[2 * node];
      msv_cfp_t right = level[2 * node + 1];
      if (right_lane >= k) {
        level[node] = left;
      } else {
        level[node].re = msv_fp_add(left.re, right.re);
        level[node].im = msv_fp_add(left.im, right.im);
      }
    }
    width /= 2;
  }
  return level[0];
}

static msv_cfp_t entry(int t, int c) { return (c >= t) ? ref_b[t][c] : conj_of(ref_b[c][t]); }

void hh_ref_set_b(int row, int col, uint32_t re, uint32_t im) {
  ref_b[row][col].re = re;
  ref_b[row][col].im = im;
}

void hh_ref_run(int k) {
  msv_cfp_t x[REF_K_MAX];
  msv_cfp_t u[REF_K_MAX];
  msv_cfp_t p[REF_K_MAX];
  msv_cfp_t w[REF_K_MAX];
  msv_cfp_t leaf[REF_K_MAX];
  msv_cfp_t delta = c_one;
  int step;
  int c;
  int t;

  memset(ref_written, 0, sizeof ref_written);
  memset(ref_d, 0, sizeof ref_d);
  memset(ref_e, 0, sizeof ref_e);

  ref_d[0] = ref_b[0][0].re;
  slot_put(0, delta);
  for (c = 0; c < k; c++) x[c] = column_entry(ref_b[0][c]);

  for (step = 0; step + 1 < k; step++) {
    uint32_t s;
    uint32_t mag1;
    uint32_t alpha;
    uint32_t beta;
    uint32_t hb;
    uint32_t kk;
    int zero;
    msv_cfp_t ph;
    msv_cfp_t neg_ph;
    msv_cfp_t q;
    int lead = step + 1;

    // Norm and scale
    for (c = 0; c < k; c++) {
      leaf[c] = c_zero;
      if (c > step) {
        leaf[c].re = msv_fp_add(msv_fp_mul(x[c].re, x[c].re), msv_fp_mul(x[c].im, x[c].im));
      }
    }
    s = lane_tree(leaf, k).re;
    mag1 = msv_fp_sqrt(leaf[lead].re);
    alpha = msv_fp_sqrt(s);
    zero = msv_fp_is_zero(s);
    if (msv_fp_is_zero(mag1)) {
      ph = c_one;
    } else {
      uint32_t r1 = msv_fp_recip(mag1);
      ph.re = msv_fp_mul(x[lead].re, r1);
      ph.im = msv_fp_mul(x[lead].im, r1);
    }
    beta = zero ? MSV_FP32_ZERO : msv_fp_recip(msv_fp_add(s, msv_fp_mul(alpha, mag1)));
    hb = msv_fp_mul(beta, 0x3f000000u);

    // Householder vector
    for (c = 0; c < k; c++) u[c] = c_zero;
    u[lead].re = msv_fp_add(x[lead].re, msv_fp_mul(ph.re, alpha));
    u[lead].im = msv_fp_add(x[lead].im, msv_fp_mul(ph.im, alpha));
    for (c = lead + 1; c < k; c++) u[c] = x[c];
    if (zero) {
      for (c = 0; c < k; c++) u[c] = c_zero;
    }

    // p = beta A u
    for (t = lead; t < k; t++) {
      msv_cfp_t y;
      for (c = 0; c < k; c++) leaf[c] = (c > step) ? msv_fp_cmul(entry(t, c), u[c], 0) : c_zero;
      y = lane_tree(leaf, k);
      p[t].re = msv_fp_mul(y.re, beta);
      p[t].im = msv_fp_mul(y.im, beta);
    }

    // Correction and w
    for (c = 0; c < k; c++) leaf[c] = (c > step) ? msv_fp_cmul(p[c], u[c], 1) : c_zero;
    q = lane_tree(leaf, k);
    kk = msv_fp_mul(q.re, hb);
    for (c = lead; c < k; c++) {
      msv_cfp_t kk_c = {kk, MSV_FP32_ZERO};
      w[c] = msv_fp_cmac(p[c], u[c], kk_c, 0, 1);
    }

    // Rank-2 update of the upper triangle
    for (t = lead; t < k; t++) {
      for (c = t; c < k; c++) {
        msv_cfp_t g = msv_fp_cmac(ref_b[t][c], u[t], w[c], 1, 1);
        ref_b[t][c] = msv_fp_cmac(g, w[t], u[c], 1, 1);
      }
    }

    // Outputs of the step
    ref_e[step] = alpha;
    ref_d[lead] = ref_b[lead][lead].re;
    for (c = 0; c < k; c++) x[c] = column_entry(ref_b[lead][c]);
    neg_ph.re = msv_fp_neg(ph.re);
    neg_ph.im = msv_fp_neg(ph.im);
    delta = msv_fp_cmul(delta, neg_ph, 0);

    slot_put(block_of(lead), delta);
    {
      msv_cfp_t beta_word = {beta, MSV_FP32_ZERO};
      slot_put(block_of(step) + 1, beta_word);
    }
    for (c = lead; c < k; c++) slot_put(block_of(c) + 2 + step, u[c]);
  }
}

uint32_t hh_ref_d(int index) { return ref_d[index]; }
uint32_t hh_ref_e(int index) { return ref_e[index]; }
uint32_t hh_ref_slot_re(int word) { return ref_slot[word].re; }
uint32_t hh_ref_slot_im(int word) { return ref_slot[word].im; }
int hh_ref_slot_written(int word) { return ref_written[word]; }
