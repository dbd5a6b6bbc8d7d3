// Stage 3 of the transaction model, divide and conquer on the tridiagonal T
#include "msv_model_int.h"

#define TOL_C 0x35800000u
#define NONE -1

typedef struct {
  int start;  // s, first lane of the block
  int size;   // B = 2^l
  int half;   // H
  int length; // L
  int level;  // l
  uint32_t rho;
  int pos[MSV_MODEL_K_MAX];
  uint32_t d[MSV_MODEL_K_MAX];
  uint32_t z[MSV_MODEL_K_MAX];
  int live[MSV_MODEL_K_MAX];
  uint32_t w[MSV_MODEL_K_MAX];
  int origin[MSV_MODEL_K_MAX];
  uint32_t tau[MSV_MODEL_K_MAX];
  uint32_t root[MSV_MODEL_K_MAX];
  uint32_t zh[MSV_MODEL_K_MAX];
  uint32_t vec[MSV_MODEL_K_MAX][MSV_MODEL_K_MAX];  // U[j][k]
  int rotations;
  int rot_step[MSV_MODEL_K_MAX];
  int rot_i[MSV_MODEL_K_MAX];
  int rot_j[MSV_MODEL_K_MAX];
  uint32_t rot_c[MSV_MODEL_K_MAX];
  uint32_t rot_s[MSV_MODEL_K_MAX];
} merge_t;

typedef struct {
  uint32_t f;
  uint32_t fp;
  uint32_t dpsi;
  uint32_t dphi;
  uint32_t a;
  uint32_t b;
} eval_t;

static uint32_t maxabs(uint32_t x, uint32_t y) {
  return msv_fp_lt(msv_fp_abs(x), msv_fp_abs(y)) ? msv_fp_abs(y) : msv_fp_abs(x);
}

// SUM: positions 0 to B-1 in order into two partial sums by parity
static uint32_t parity_sum(const uint32_t *terms, const int *include, int count) {
  uint32_t partial[2] = {MSV_FP32_ZERO, MSV_FP32_ZERO};
  for (int j = 0; j < count; j++) {
    if (include[j]) {
      partial[j & 1] = msv_fp_add(partial[j & 1], terms[j]);
    }
  }
  return msv_fp_add(partial[0], partial[1]);
}

static uint32_t parity_product(const uint32_t *terms, const int *include, int count) {
  uint32_t partial[2] = {FP_ONE, FP_ONE};
  for (int j = 0; j < count; j++) {
    if (include[j]) {
      partial[j & 1] = msv_fp_mul(partial[j & 1], terms[j]);
    }
  }
  return msv_fp_mul(partial[0], partial[1]);
}

// Rank of lane c among lanes first .. first+count-1, ties to the lower lane
static int rank_of(const uint32_t *lam, int first, int count, int c) {
  int rank = 0;
  for (int other = 0; other < count; other++) {
    uint32_t a = lam[first + other];
    uint32_t b = lam[first + c];
    if (msv_fp_lt(a, b)) {
      rank++;
    } else if (other < c && !msv_fp_lt(b, a)) {
      rank++;
    }
  }
  return rank;
}

static uint32_t delta_of(const merge_t *mg, int j, int k) {
  return msv_fp_sub(msv_fp_sub(mg->d[j], mg->d[mg->origin[k]]), mg->tau[k]);
}

static eval_t evaluate(const merge_t *mg, int origin, uint32_t tau, int p1, int p2) {
  uint32_t deltas[MSV_MODEL_K_MAX];
  uint32_t t_terms[MSV_MODEL_K_MAX];
  uint32_t u_terms[MSV_MODEL_K_MAX];
  int lower[MSV_MODEL_K_MAX];
  int upper[MSV_MODEL_K_MAX];
  uint32_t psi;
  uint32_t phi;
  eval_t result;

  for (int j = 0; j < mg->size; j++) {
    lower[j] = 0;
    upper[j] = 0;
    if (j >= mg->length || !mg->live[j]) {
      continue;
    }
    deltas[j] = msv_fp_sub(msv_fp_sub(mg->d[j], mg->d[origin]), tau);
    uint32_t rj = msv_fp_recip(deltas[j]);
    t_terms[j] = msv_fp_mul(mg->w[j], rj);
    u_terms[j] = msv_fp_mul(t_terms[j], rj);
    lower[j] = j <= p1;
    upper[j] = j > p1;
  }
  psi = parity_sum(t_terms, lower, mg->size);
  phi = parity_sum(t_terms, upper, mg->size);
  result.dpsi = parity_sum(u_terms, lower, mg->size);
  result.dphi = parity_sum(u_terms, upper, mg->size);
  result.f = msv_fp_add(msv_fp_add(psi, phi), FP_ONE);
  result.fp = msv_fp_add(result.dpsi, result.dphi);
  result.a = deltas[p1];
  result.b = deltas[p2];
  return result;
}

// Step 3, close poles on a tree of depth l over the positions
static void close_pole_tree(merge_t *mg, uint32_t tol) {
  int low[MSV_MODEL_K_MAX];
  int high[MSV_MODEL_K_MAX];

  for (int p = 0; p < mg->size; p++) {
    int here = p < mg->length && mg->live[p];
    low[p] = here ? p : NONE;
    high[p] = here ? p : NONE;
  }

  for (int step = 0; step < mg->level; step++) {
    int half = 1 << step;
    int groups = 0;
    int new_low[MSV_MODEL_K_MAX];
    int new_high[MSV_MODEL_K_MAX];

    for (int left = 0; left < mg->size; left += 2 * half) {
      int g_left = left / half;
      int g_right = g_left + 1;
      int left_low = low[g_left];
      int left_high = high[g_left];
      int right_low = low[g_right];
      int right_high = high[g_right];

      if (left_high != NONE && right_low != NONE) {
        int i = left_high;
        int j = right_low;
        uint32_t tg = msv_fp_sub(mg->d[j], mg->d[i]);
        uint32_t zi2 = msv_fp_mul(mg->z[i], mg->z[i]);
        uint32_t zz = msv_fp_add(zi2, msv_fp_mul(mg->z[j], mg->z[j]));
        uint32_t test = msv_fp_mul(msv_fp_mul(tg, mg->z[i]), mg->z[j]);
        uint32_t bound = msv_fp_mul(tol, zz);

        if (!msv_fp_is_nan(test) && fp_le(msv_fp_abs(test), bound)) {
          uint32_t ss = msv_fp_div(zi2, zz);
          uint32_t dd = msv_fp_mul(tg, ss);
          uint32_t tau = msv_fp_sqrt(zz);
          uint32_t r = msv_fp_recip(tau);
          uint32_t c = msv_fp_mul(mg->z[j], r);
          uint32_t sn = msv_fp_mul(mg->z[i], r);
          mg->d[i] = msv_fp_add(mg->d[i], dd);
          mg->d[j] = msv_fp_sub(mg->d[j], dd);
          mg->z[i] = MSV_FP32_ZERO;
          mg->z[j] = tau;
          mg->live[i] = 0;
          mg->rot_step[mg->rotations] = step;
          mg->rot_i[mg->rotations] = i;
          mg->rot_j[mg->rotations] = j;
          mg->rot_c[mg->rotations] = c;
          mg->rot_s[mg->rotations] = sn;
          mg->rotations++;
          if (left_low == i) {
            left_low = NONE;
          }
        }
      }
      new_low[groups] = (left_low != NONE) ? left_low : right_low;
      new_high[groups] = (right_high != NONE) ? right_high : left_high;
      groups++;
    }
    for (int g = 0; g < groups; g++) {
      low[g] = new_low[g];
      high[g] = new_high[g];
    }
  }
}

// One merge of the block at lanes s .. s+L-1; returns its deflations
static int merge_block(merge_t *mg, uint32_t *lam, uint32_t q[][MSV_MODEL_K_MAX], int iters) {
  int s = mg->start;
  int length = mg->length;
  int half = mg->half;
  int n = s + half - 1;
  uint32_t rho = mg->rho;
  uint32_t dmax;
  uint32_t zmax;
  uint32_t tol;
  uint32_t sumw;
  int deflated = 0;
  int next[MSV_MODEL_K_MAX];
  int prev[MSV_MODEL_K_MAX];
  int p1[MSV_MODEL_K_MAX];
  int p2[MSV_MODEL_K_MAX];
  int interior[MSV_MODEL_K_MAX];
  uint32_t lo[MSV_MODEL_K_MAX];
  uint32_t hi[MSV_MODEL_K_MAX];
  uint32_t merged[MSV_MODEL_K_MAX][MSV_MODEL_K_MAX];

  // Step 1, sort
  for (int c = 0; c < length; c++) {
    int p = rank_of(lam, s, length, c);
    mg->pos[c] = p;
    mg->d[p] = lam[s + c];
    mg->z[p] = (c < half) ? q[n][s + c] : q[n + 1][s + c];
  }

  // Step 2, tolerance and small weights
  dmax = msv_fp_abs(mg->d[0]);
  zmax = msv_fp_abs(mg->z[0]);
  for (int p = 1; p < length; p++) {
    dmax = maxabs(dmax, mg->d[p]);
    zmax = maxabs(zmax, mg->z[p]);
  }
  tol = msv_fp_mul(TOL_C, maxabs(dmax, msv_fp_mul(rho, zmax)));
  for (int p = 0; p < mg->size; p++) {
    mg->live[p] = p < length && msv_fp_lt(tol, msv_fp_abs(msv_fp_mul(rho, mg->z[p])));
  }

  // Weight bound of the last root, from every position before the rotations
  {
    uint32_t w0[MSV_MODEL_K_MAX];
    int every[MSV_MODEL_K_MAX];
    for (int p = 0; p < mg->size; p++) {
      every[p] = p < length;
      w0[p] = every[p] ? msv_fp_mul(rho, msv_fp_mul(mg->z[p], mg->z[p])) : MSV_FP32_ZERO;
    }
    sumw = msv_fp_mul(parity_sum(w0, every, mg->size), FP_SLACK);
  }

  // Step 3, close poles
  mg->rotations = 0;
  close_pole_tree(mg, tol);
  for (int p = 0; p < length; p++) {
    deflated += !mg->live[p];
  }

  // Step 4, secular equation setup
  for (int p = 0; p < length; p++) {
    if (mg->live[p]) {
      mg->w[p] = msv_fp_mul(rho, msv_fp_mul(mg->z[p], mg->z[p]));
    }
  }
  for (int p = 0; p < length; p++) {
    next[p] = NONE;
    prev[p] = NONE;
    for (int other = p + 1; other < length && next[p] == NONE; other++) {
      if (mg->live[other]) {
        next[p] = other;
      }
    }
    for (int other = p - 1; other >= 0 && prev[p] == NONE; other--) {
      if (mg->live[other]) {
        prev[p] = other;
      }
    }
  }

  for (int p = 0; p < length; p++) {
    uint32_t gap;
    uint32_t mid;
    eval_t at_mid;

    if (!mg->live[p]) {
      continue;
    }
    interior[p] = next[p] != NONE;
    if (interior[p]) {
      p1[p] = p;
      p2[p] = next[p];
    } else if (prev[p] != NONE) {
      p1[p] = prev[p];
      p2[p] = p;
    } else {
      p1[p] = p;
      p2[p] = p;
    }

    gap = interior[p] ? msv_fp_sub(mg->d[next[p]], mg->d[p]) : sumw;
    mid = msv_fp_mul(gap, FP_HALF);
    at_mid = evaluate(mg, p, mid, p1[p], p2[p]);
    if (fp_le(MSV_FP32_ZERO, at_mid.f)) {
      mg->origin[p] = p;
      lo[p] = MSV_FP32_ZERO;
      hi[p] = mid;
    } else if (interior[p]) {
      mg->origin[p] = next[p];
      lo[p] = msv_fp_neg(mid);
      hi[p] = MSV_FP32_ZERO;
    } else {
      mg->origin[p] = p;
      lo[p] = mid;
      hi[p] = gap;
    }
    mg->tau[p] = msv_fp_mul(msv_fp_add(lo[p], hi[p]), FP_HALF);
  }

  // Step 5, iterations
  for (int p = 0; p < length; p++) {
    if (!mg->live[p]) {
      mg->root[p] = mg->d[p];
      continue;
    }
    for (int iteration = 0; iteration < iters; iteration++) {
      uint32_t tau = mg->tau[p];
      eval_t e = evaluate(mg, mg->origin[p], tau, p1[p], p2[p]);
      uint32_t ab;
      uint32_t bq;
      uint32_t cq_big;
      uint32_t cq;
      uint32_t disc;
      uint32_t sq;
      uint32_t eta;
      uint32_t tn;
      uint32_t shrunk;
      int crossed;

      if (msv_fp_is_zero(e.f)) {
        continue;
      }
      if (msv_fp_lt(e.f, MSV_FP32_ZERO)) {
        lo[p] = tau;
      } else {
        hi[p] = tau;
      }
      ab = msv_fp_mul(e.a, e.b);
      bq = msv_fp_sub(msv_fp_mul(msv_fp_add(e.a, e.b), e.f), msv_fp_mul(ab, e.fp));
      cq_big = msv_fp_mul(ab, e.f);
      cq = msv_fp_sub(msv_fp_sub(e.f, msv_fp_mul(e.a, e.dpsi)), msv_fp_mul(e.b, e.dphi));
      disc = msv_fp_abs(msv_fp_sub(msv_fp_mul(bq, bq),
                                   msv_fp_mul(cq, msv_fp_mul(msv_fp_mul(FP_FOUR, ab), e.f))));
      sq = msv_fp_sqrt(disc);
      if (interior[p]) {
        if (fp_le(bq, MSV_FP32_ZERO)) {
          eta = msv_fp_div(msv_fp_sub(bq, sq), msv_fp_mul(FP_TWO, cq));
        } else {
          eta = msv_fp_div(msv_fp_mul(FP_TWO, cq_big), msv_fp_add(bq, sq));
        }
      } else {
        if (fp_le(MSV_FP32_ZERO, bq)) {
          eta = msv_fp_div(msv_fp_add(bq, sq), msv_fp_mul(FP_TWO, cq));
        } else {
          eta = msv_fp_div(msv_fp_mul(FP_TWO, cq_big), msv_fp_sub(bq, sq));
        }
      }
      if (msv_fp_is_nan(eta) || msv_fp_is_zero(eta) || fp_sign(eta) == fp_sign(e.f)) {
        eta = msv_fp_div(msv_fp_neg(e.f), e.fp);
      }
      tn = msv_fp_add(tau, eta);
      shrunk = msv_fp_mul(tau, FP_SHRINK);
      crossed = !msv_fp_is_nan(tn) && (msv_fp_is_zero(tn) || fp_sign(tn) != fp_sign(tau));
      if (!msv_fp_is_nan(tn) && !msv_fp_is_zero(tn) && fp_le(lo[p], tn) && fp_le(tn, hi[p])) {
        mg->tau[p] = tn;
      } else if (crossed && !msv_fp_is_zero(shrunk) && fp_le(lo[p], shrunk) &&
                 fp_le(shrunk, hi[p])) {
        mg->tau[p] = shrunk;
      } else {
        mg->tau[p] = msv_fp_mul(msv_fp_add(lo[p], hi[p]), FP_HALF);
      }
    }
    mg->root[p] = msv_fp_add(mg->d[mg->origin[p]], mg->tau[p]);
  }

  // Step 6, rank-one vector from the roots
  for (int i = 0; i < length; i++) {
    uint32_t factors[MSV_MODEL_K_MAX];
    uint32_t zsq;
    if (!mg->live[i]) {
      continue;
    }
    for (int k = 0; k < length; k++) {
      if (!mg->live[k]) {
        continue;
      }
      factors[k] = (k == i) ? delta_of(mg, i, i)
                            : msv_fp_div(delta_of(mg, i, k), msv_fp_sub(mg->d[i], mg->d[k]));
    }
    zsq = msv_fp_div(msv_fp_neg(parity_product(factors, mg->live, mg->size)), rho);
    mg->zh[i] = (msv_fp_sqrt(msv_fp_abs(zsq)) & 0x7fffffffu) | (mg->z[i] & 0x80000000u);
  }

  // Step 7, eigenvectors
  for (int k = 0; k < length; k++) {
    uint32_t x[MSV_MODEL_K_MAX];
    uint32_t squares[MSV_MODEL_K_MAX];
    uint32_t inv;
    if (!mg->live[k]) {
      for (int j = 0; j < length; j++) {
        mg->vec[j][k] = (j == k) ? FP_ONE : MSV_FP32_ZERO;
      }
      continue;
    }
    for (int j = 0; j < length; j++) {
      x[j] = mg->live[j] ? msv_fp_div(mg->zh[j], delta_of(mg, j, k)) : MSV_FP32_ZERO;
      squares[j] = msv_fp_mul(x[j], x[j]);
    }
    inv = msv_fp_recip(msv_fp_sqrt(parity_sum(squares, mg->live, mg->size)));
    for (int j = 0; j < length; j++) {
      mg->vec[j][k] = msv_fp_mul(x[j], inv);
    }
  }

  // Step 8, undo the rotations, last tree step first
  for (int step = mg->level - 1; step >= 0; step--) {
    for (int r = 0; r < mg->rotations; r++) {
      if (mg->rot_step[r] != step) {
        continue;
      }
      int i = mg->rot_i[r];
      int j = mg->rot_j[r];
      uint32_t c = mg->rot_c[r];
      uint32_t sn = mg->rot_s[r];
      for (int k = 0; k < length; k++) {
        uint32_t u_i = mg->vec[i][k];
        uint32_t u_j = mg->vec[j][k];
        mg->vec[i][k] = msv_fp_add(msv_fp_mul(c, u_i), msv_fp_mul(sn, u_j));
        mg->vec[j][k] = msv_fp_sub(msv_fp_mul(c, u_j), msv_fp_mul(sn, u_i));
      }
    }
  }

  // Step 9, merge multiply
  for (int k = 0; k < length; k++) {
    for (int r = s; r < s + length; r++) {
      uint32_t terms[MSV_MODEL_K_MAX];
      int include[MSV_MODEL_K_MAX];
      int left_rows = r <= n;
      int first = left_rows ? 0 : half;
      int count = left_rows ? half : length - half;
      for (int c = 0; c < count; c++) {
        terms[c] = msv_fp_mul(q[r][s + first + c], mg->vec[mg->pos[first + c]][k]);
        include[c] = 1;
      }
      merged[r - s][k] = parity_sum(terms, include, count);
    }
  }
  for (int r = s; r < s + length; r++) {
    for (int k = 0; k < length; k++) {
      q[r][s + k] = merged[r - s][k];
    }
  }
  for (int k = 0; k < length; k++) {
    lam[s + k] = mg->root[k];
  }
  return deflated;
}

int msv_model_stage_dc(int k, int iters, const uint32_t *tdiag, const uint32_t *toff, uint32_t *lambda,
                       uint32_t *qd, int *ndefl) {
  uint32_t lam[MSV_MODEL_K_MAX];
  uint32_t q[MSV_MODEL_K_MAX][MSV_MODEL_K_MAX];
  uint32_t e[MSV_MODEL_K_MAX + 1];
  merge_t mg;
  int levels = 0;
  int deflations = 0;

  if (!msv_model_params_ok(k, k, 1, iters)) {
    return MSV_MODEL_BAD_ARGS;
  }

  // Tearing into 1 x 1 leaves, e[i + 1] holding e_i
  e[0] = MSV_FP32_ZERO;
  for (int i = 0; i + 1 < k; i++) {
    e[i + 1] = toff[i];
  }
  e[k] = MSV_FP32_ZERO;
  for (int i = 0; i < k; i++) {
    lam[i] = msv_fp_sub(msv_fp_sub(tdiag[i], e[i]), e[i + 1]);
    for (int r = 0; r < k; r++) {
      q[r][i] = (r == i) ? FP_ONE : MSV_FP32_ZERO;
    }
  }

  while ((1 << levels) < k) {
    levels++;
  }

  for (int level = 1; level <= levels; level++) {
    int size = 1 << level;
    for (int start = 0; start < k; start += size) {
      if (start + size / 2 >= k) {
        continue;
      }
      mg.start = start;
      mg.size = size;
      mg.half = size / 2;
      mg.length = (start + size < k) ? size : k - start;
      mg.level = level;
      mg.rho = e[start + size / 2];
      deflations += merge_block(&mg, lam, q, iters);
    }
  }

  // Ascending order over the whole job, ties in lane order
  for (int lane = 0; lane < k; lane++) {
    int p = rank_of(lam, 0, k, lane);
    lambda[p] = lam[lane];
    for (int r = 0; r < k; r++) {
      qd[r * k + p] = q[r][lane];
    }
  }
  *ndefl = deflations;
  return MSV_MODEL_OK;
}
