// Independent implementation of the stage 3 listing (doc/ops_dc.rst) for the D&C testbench
#include "dc_ref.h"

#include <string.h>

#include "msv_fp.h"

#define ONE 0x3f800000u
#define HALF 0x3f000000u
#define TWO 0x40000000u
#define FOUR 0x40800000u
#define TOL_C 0x35800000u
#define SHRINK 0x39800000u
#define SLACK 0x3f800800u
#define PZERO 0x00000000u

typedef uint32_t fp;

static fp add(fp a, fp b) { return msv_fp_add(a, b); }
static fp sub(fp a, fp b) { return msv_fp_sub(a, b); }
static fp mul(fp a, fp b) { return msv_fp_mul(a, b); }
static fp dvd(fp a, fp b) { return msv_fp_div(a, b); }
static fp rcp(fp a) { return msv_fp_recip(a); }
static fp sqr(fp a) { return msv_fp_sqrt(a); }
static fp neg(fp a) { return a ^ 0x80000000u; }
static fp fabs32(fp a) { return a & 0x7fffffffu; }
static int lt(fp a, fp b) { return msv_fp_lt(a, b); }
static int le(fp a, fp b) { return !msv_fp_lt(b, a); }
static int is_zero(fp a) { return msv_fp_is_zero(a); }
static int is_nan(fp a) { return msv_fp_is_nan(a); }

static fp maxabs(fp a, fp b) { return lt(fabs32(a), fabs32(b)) ? fabs32(b) : fabs32(a); }

// Lane sum: two partial sums by the parity of the index, skipped terms left out
typedef struct {
  fp part[2];
} lsum_t;

static void lsum_init(lsum_t *s, fp start) { s->part[0] = s->part[1] = start; }
static void lsum_add(lsum_t *s, int j, fp t) { s->part[j & 1] = add(s->part[j & 1], t); }
static void lsum_mul(lsum_t *s, int j, fp t) { s->part[j & 1] = mul(s->part[j & 1], t); }
static fp lsum_sum(const lsum_t *s) { return add(s->part[0], s->part[1]); }
static fp lsum_prod(const lsum_t *s) { return mul(s->part[0], s->part[1]); }

// Rank with ties going to the lower index
static void rank_of(const fp *v, int n, int *pos) {
  for (int c = 0; c < n; c++) {
    int r = 0;
    for (int c2 = 0; c2 < n; c2++) {
      if (lt(v[c2], v[c])) {
        r++;
      } else if (c2 < c && !lt(v[c], v[c2])) {
        r++;
      }
    }
    pos[c] = r;
  }
}

typedef struct {
  int t, i, j;
  fp c, sn;
} rot_t;

typedef struct {
  int interior;
  int p1, p2;
  int org;
  fp tau;
} root_t;

typedef struct {
  fp f, fp_, dpsi, dphi, a, b;
} eval_t;

static eval_t secular_eval(int B, const int *live, const fp *d, const fp *w, int p1, int p2,
                           int o, fp tau) {
  lsum_t psi, phi, dpsi, dphi;
  eval_t r;
  fp delta[DC_REF_K_MAX];

  lsum_init(&psi, PZERO);
  lsum_init(&phi, PZERO);
  lsum_init(&dpsi, PZERO);
  lsum_init(&dphi, PZERO);
  for (int j = 0; j < B; j++) {
    if (!live[j]) continue;
    delta[j] = sub(sub(d[j], d[o]), tau);
    fp rj = rcp(delta[j]);
    fp tj = mul(w[j], rj);
    fp uj = mul(tj, rj);
    if (j <= p1) {
      lsum_add(&psi, j, tj);
      lsum_add(&dpsi, j, uj);
    } else {
      lsum_add(&phi, j, tj);
      lsum_add(&dphi, j, uj);
    }
  }
  fp psis = lsum_sum(&psi);
  fp phis = lsum_sum(&phi);
  r.dpsi = lsum_sum(&dpsi);
  r.dphi = lsum_sum(&dphi);
  r.f = add(add(psis, phis), ONE);
  r.fp_ = add(r.dpsi, r.dphi);
  r.a = delta[p1];
  r.b = delta[p2];
  return r;
}

// One merge of the block starting at lane s
static int merge_block(int level, int s, int K, int iters, fp *lam, fp q[][DC_REF_K_MAX],
                       const fp *e) {
  const int B = 1 << level;
  const int H = B / 2;
  const int L = (K - s < B) ? K - s : B;
  const int L2 = L - H;
  const int n = s + H - 1;
  const fp rho = e[n];
  int pos[DC_REF_K_MAX], src[DC_REF_K_MAX], live[DC_REF_K_MAX];
  fp d[DC_REF_K_MAX], z[DC_REF_K_MAX], w[DC_REF_K_MAX], zh[DC_REF_K_MAX];
  fp u[DC_REF_K_MAX][DC_REF_K_MAX];
  fp qn[DC_REF_K_MAX][DC_REF_K_MAX];
  fp lam_new[DC_REF_K_MAX];
  root_t root[DC_REF_K_MAX];
  rot_t rots[DC_REF_K_MAX];
  int nrot = 0;
  int ndefl = 0;

  // Sort and z
  rank_of(&lam[s], L, pos);
  for (int c = 0; c < L; c++) {
    int p = pos[c];
    src[p] = c;
    d[p] = lam[s + c];
    z[p] = (c < H) ? q[n][s + c] : q[n + 1][s + c];
  }

  // Tolerance and small weights
  fp dmax = PZERO, zmax = PZERO;
  for (int p = 0; p < L; p++) {
    dmax = maxabs(dmax, d[p]);
    zmax = maxabs(zmax, z[p]);
  }
  fp tol = mul(TOL_C, maxabs(dmax, mul(rho, zmax)));
  for (int p = 0; p < B; p++) {
    live[p] = (p < L) ? lt(tol, fabs32(mul(rho, z[p]))) : 0;
  }

  // Weight bound of the last root, before any rotation
  lsum_t sw;
  lsum_init(&sw, PZERO);
  for (int j = 0; j < L; j++) lsum_add(&sw, j, mul(rho, mul(z[j], z[j])));
  fp sumw = mul(lsum_sum(&sw), SLACK);

  // Close-pole tree
  for (int t = 0; t < level; t++) {
    int g = 1 << (t + 1);
    for (int base = 0; base < L; base += g) {
      int left_end = base + (g >> 1);
      int i = -1, j = -1;
      for (int p = base; p < left_end && p < L; p++)
        if (live[p]) i = p;
      for (int p = base + g - 1; p >= left_end; p--)
        if (p < L && live[p]) j = p;
      if (i < 0 || j < 0) continue;
      fp tg = sub(d[j], d[i]);
      fp zi2 = mul(z[i], z[i]);
      fp zz = add(zi2, mul(z[j], z[j]));
      fp test = mul(mul(tg, z[i]), z[j]);
      fp bound = mul(tol, zz);
      if (!is_nan(test) && le(fabs32(test), bound)) {
        fp dd = mul(tg, dvd(zi2, zz));
        fp tau = sqr(zz);
        fp r = rcp(tau);
        fp c = mul(z[j], r);
        fp sn = mul(z[i], r);
        d[i] = add(d[i], dd);
        d[j] = sub(d[j], dd);
        z[i] = PZERO;
        z[j] = tau;
        live[i] = 0;
        rots[nrot].t = t;
        rots[nrot].i = i;
        rots[nrot].j = j;
        rots[nrot].c = c;
        rots[nrot].sn = sn;
        nrot++;
      }
    }
  }
  for (int p = 0; p < L; p++) ndefl += !live[p];

  // Secular setup
  for (int j = 0; j < B; j++) {
    if (!live[j]) continue;
    w[j] = mul(rho, mul(z[j], z[j]));
  }
  fp lo[DC_REF_K_MAX], hi[DC_REF_K_MAX];
  for (int p = 0; p < L; p++) {
    if (!live[p]) continue;
    int nx = -1, pv = -1;
    for (int j = p + 1; j < L && nx < 0; j++)
      if (live[j]) nx = j;
    for (int j = p - 1; j >= 0 && pv < 0; j--)
      if (live[j]) pv = j;
    root_t *rt = &root[p];
    rt->interior = nx >= 0;
    if (rt->interior) {
      rt->p1 = p;
      rt->p2 = nx;
    } else {
      rt->p1 = (pv >= 0) ? pv : p;
      rt->p2 = p;
    }
    fp gap = rt->interior ? sub(d[nx], d[p]) : sumw;
    fp mid = mul(gap, HALF);
    eval_t ev = secular_eval(B, live, d, w, rt->p1, rt->p2, p, mid);
    if (le(PZERO, ev.f)) {
      rt->org = p;
      lo[p] = PZERO;
      hi[p] = mid;
    } else if (rt->interior) {
      rt->org = nx;
      lo[p] = neg(mid);
      hi[p] = PZERO;
    } else {
      rt->org = p;
      lo[p] = mid;
      hi[p] = gap;
    }
    rt->tau = mul(add(lo[p], hi[p]), HALF);
  }

  // Iterations
  for (int it = 0; it < iters; it++) {
    for (int p = 0; p < L; p++) {
      if (!live[p]) continue;
      root_t *rt = &root[p];
      eval_t ev = secular_eval(B, live, d, w, rt->p1, rt->p2, rt->org, rt->tau);
      fp f = ev.f;
      if (is_zero(f)) continue;
      if (lt(f, PZERO))
        lo[p] = rt->tau;
      else
        hi[p] = rt->tau;
      fp a = ev.a, b = ev.b;
      fp ab = mul(a, b);
      fp bq = sub(mul(add(a, b), f), mul(ab, ev.fp_));
      fp cq_ = mul(ab, f);
      fp cq = sub(sub(f, mul(a, ev.dpsi)), mul(b, ev.dphi));
      fp disc = fabs32(sub(mul(bq, bq), mul(cq, mul(mul(FOUR, ab), f))));
      fp sq = sqr(disc);
      fp eta;
      if (rt->interior) {
        if (le(bq, PZERO))
          eta = dvd(sub(bq, sq), mul(TWO, cq));
        else
          eta = dvd(mul(TWO, cq_), add(bq, sq));
      } else {
        if (le(PZERO, bq))
          eta = dvd(add(bq, sq), mul(TWO, cq));
        else
          eta = dvd(mul(TWO, cq_), sub(bq, sq));
      }
      if (is_nan(eta) || is_zero(eta) || ((eta >> 31) == (f >> 31))) eta = dvd(neg(f), ev.fp_);
      fp tn = add(rt->tau, eta);
      fp sh = mul(rt->tau, SHRINK);
      int crossed = !is_nan(tn) && (is_zero(tn) || ((tn >> 31) != (rt->tau >> 31)));
      if (!is_nan(tn) && !is_zero(tn) && le(lo[p], tn) && le(tn, hi[p]))
        rt->tau = tn;
      else if (crossed && !is_zero(sh) && le(lo[p], sh) && le(sh, hi[p]))
        rt->tau = sh;
      else
        rt->tau = mul(add(lo[p], hi[p]), HALF);
    }
  }
  for (int p = 0; p < L; p++) lam_new[p] = live[p] ? add(d[root[p].org], root[p].tau) : d[p];

  // Rank-one vector from the roots
#define DELTA(j, k) sub(sub(d[(j)], d[root[(k)].org]), root[(k)].tau)
  for (int i = 0; i < L; i++) {
    if (!live[i]) continue;
    lsum_t pr;
    lsum_init(&pr, ONE);
    for (int k = 0; k < B; k++) {
      if (!live[k]) continue;
      fp g = (k == i) ? DELTA(i, i) : dvd(DELTA(i, k), sub(d[i], d[k]));
      lsum_mul(&pr, k, g);
    }
    fp zsq = dvd(neg(lsum_prod(&pr)), rho);
    zh[i] = (sqr(fabs32(zsq)) & 0x7fffffffu) | (z[i] & 0x80000000u);
  }

  // Eigenvectors
  for (int k = 0; k < L; k++) {
    if (!live[k]) {
      for (int j = 0; j < L; j++) u[j][k] = (j == k) ? ONE : PZERO;
      continue;
    }
    fp x[DC_REF_K_MAX];
    lsum_t n2;
    lsum_init(&n2, PZERO);
    for (int j = 0; j < L; j++) {
      x[j] = live[j] ? dvd(zh[j], DELTA(j, k)) : PZERO;
      if (live[j]) lsum_add(&n2, j, mul(x[j], x[j]));
    }
    fp inv = rcp(sqr(lsum_sum(&n2)));
    for (int j = 0; j < L; j++) u[j][k] = mul(x[j], inv);
  }
#undef DELTA

  // Undo rotations, last tree step first
  for (int r = nrot - 1; r >= 0; r--) {
    const rot_t *g = &rots[r];
    for (int k = 0; k < L; k++) {
      fp ui = u[g->i][k], uj = u[g->j][k];
      u[g->i][k] = add(mul(g->c, ui), mul(g->sn, uj));
      u[g->j][k] = sub(mul(g->c, uj), mul(g->sn, ui));
    }
  }

  // Merge multiply
  for (int k = 0; k < L; k++) {
    for (int r = s; r < s + L; r++) {
      lsum_t acc;
      lsum_init(&acc, PZERO);
      if (r <= n) {
        for (int c = 0; c < H; c++) lsum_add(&acc, c, mul(q[r][s + c], u[pos[c]][k]));
      } else {
        for (int c = 0; c < L2; c++) lsum_add(&acc, c, mul(q[r][s + H + c], u[pos[H + c]][k]));
      }
      qn[r][s + k] = lsum_sum(&acc);
    }
  }
  for (int k = 0; k < L; k++) {
    for (int r = s; r < s + L; r++) q[r][s + k] = qn[r][s + k];
    lam[s + k] = lam_new[k];
  }
  (void)src;
  return ndefl;
}

void dc_ref_stage(int K, int kmax, int iters, const uint32_t *d_in, const uint32_t *e_in,
                  uint32_t *lambda, uint32_t *qd, int *ndefl) {
  fp lam[DC_REF_K_MAX];
  fp e[DC_REF_K_MAX];
  static fp q[DC_REF_K_MAX][DC_REF_K_MAX];
  int pos[DC_REF_K_MAX];
  int total = 0;
  int nlev = 0;

  while ((1 << nlev) < K) nlev++;
  for (int i = 0; i < DC_REF_K_MAX; i++) e[i] = (i < K - 1) ? e_in[i] : PZERO;

  // Tearing
  for (int i = 0; i < K; i++) {
    fp el = (i > 0) ? e[i - 1] : PZERO;
    lam[i] = sub(sub(d_in[i], el), e[i]);
    for (int r = 0; r < DC_REF_K_MAX; r++) q[r][i] = (r == i) ? ONE : PZERO;
  }

  for (int level = 1; level <= nlev; level++) {
    int B = 1 << level;
    for (int s = 0; s < K; s += B) {
      if (s + B / 2 >= K) continue;
      total += merge_block(level, s, K, iters, lam, q, e);
    }
  }

  rank_of(lam, K, pos);
  for (int i = 0; i < kmax; i++) lambda[i] = PZERO;
  for (int i = 0; i < kmax * kmax; i++) qd[i] = PZERO;
  for (int k = 0; k < K; k++) {
    lambda[pos[k]] = lam[k];
    for (int r = 0; r < K; r++) qd[r * kmax + pos[k]] = q[r][k];
  }
  *ndefl = total;
}
