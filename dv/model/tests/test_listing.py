#!/usr/bin/env python3
"""Second rendering of the stage 2 to 5 listings in NumPy float32, compared word for word with the C model.

Both are written from the listings, so a mismatch is a coding slip in one of
them or an ambiguity in a listing. NumPy float32 arithmetic rounds like the
operators, and every result is flushed when it is below 2^-126. Tininess is
taken before rounding here, which differs from the operators only within
half an ulp of 2^-126, and no NaN is canonicalized, so the inputs are
random channels whose intermediate values stay far from both.
"""

import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from msv_model_ctypes import Model  # noqa: E402

SEED_LISTINGS = 4711
F = np.float32
TINY = F(2.0 ** -126)
ZERO = F(0.0)
ONE = F(1.0)
HALF = F(0.5)
TWO = F(2.0)
FOUR = F(4.0)
TOL_C = F(2.0 ** -20)
SHRINK = F(2.0 ** -12)
SLACK = F(1.0 + 2.0 ** -12)

# Graded K = 14 T in which a level-3 root lies 2.6e-5 above its pole (weight 5e-5,
# gap 5e6), so the lane bisects from the midpoint before its first accepted step
GRADED_K14_DIAGONAL = [0x402BF776, 0x47EA1262, 0x414471B1, 0x45130A3D, 0x43C3820D, 0x4C791972, 0x4A5BC5A8,
                       0x41CA7D1D, 0x4A4B7768, 0x4555C450, 0x40DAFA44, 0x4B38D0D4, 0x4AF26182, 0x43096CEB]
GRADED_K14_OFF = [0x410200ED, 0x42CB47D2, 0x3D437B69, 0x4272032C, 0x466B7A82, 0x4A30800A, 0x413EAB02,
                  0x3FCBE66B, 0x42A72033, 0x416F372B, 0x429A20D1, 0x4A329E07, 0x41A545E4]


def flush(value):
    value = F(value)
    if value != 0 and abs(value) < TINY:
        return F(np.copysign(F(0.0), value))
    return value


def add(a, b):
    return flush(F(flush(a)) + F(flush(b)))


def sub(a, b):
    return flush(F(flush(a)) - F(flush(b)))


def mul(a, b):
    return flush(F(flush(a)) * F(flush(b)))


def div(a, b):
    with np.errstate(divide="ignore", invalid="ignore"):
        return flush(F(flush(a)) / F(flush(b)))


def recip(a):
    return div(ONE, a)


def sqrt(a):
    with np.errstate(invalid="ignore"):
        return flush(np.sqrt(F(flush(a))))


def neg(a):
    return F(-F(a))


def is_zero(a):
    return abs(F(a)) < TINY


def lt(a, b):
    a = ZERO if is_zero(a) else F(a)
    b = ZERO if is_zero(b) else F(b)
    return bool(a < b)


def le(a, b):
    return not lt(b, a)


def cmac(acc, a, b, conj_b, subtract):
    b_im = neg(b[1]) if conj_b else b[1]
    p_rr = mul(a[0], b[0])
    p_ii = mul(a[1], b_im)
    p_ri = mul(a[0], b_im)
    p_ir = mul(a[1], b[0])
    s_re = sub(p_rr, p_ii)
    s_im = add(p_ri, p_ir)
    if subtract:
        return (sub(acc[0], s_re), sub(acc[1], s_im))
    return (add(acc[0], s_re), add(acc[1], s_im))


def cmul(a, b, conj_b):
    return cmac((ZERO, ZERO), a, b, conj_b, 0)


def tree(values, count, add_function):
    """Lane tree, by the rule that a node whose right child starts at lane K or beyond passes its left child."""
    width = 1
    while width < count:
        width *= 2

    def node(first, size):
        if size == 1:
            return values[first]
        right_first = first + size // 2
        left = node(first, size // 2)
        if right_first >= count:
            return left
        return add_function(left, node(right_first, size // 2))

    return node(0, width)


def complex_add(a, b):
    return (add(a[0], b[0]), add(a[1], b[1]))


def words(values):
    return np.array(values, dtype=np.float32).view(np.uint32)


def floats(word_array):
    return np.asarray(word_array, dtype=np.uint32).view(np.float32)


# Stage 2

def small(value):
    """Parts with an exponent field below 67 become signed zeros."""
    return F(np.copysign(F(0.0), value)) if abs(F(value)) < F(2.0 ** -60) else F(value)


def householder(k, gram_words):
    g = floats(gram_words)
    a = {}
    index = 0
    for r in range(k):
        for c in range(r, k):
            a[(r, c)] = (g[2 * index], g[2 * index + 1])
            index += 1
    d = [a[(0, 0)][0]]
    e = []
    delta = (ONE, ZERO)
    slot = {0: delta}

    def block(row):
        return row * (row + 3) // 2

    for step in range(k - 1):
        x = {c: (small(a[(step, c)][0]), small(neg(a[(step, c)][1]))) for c in range(step + 1, k)}
        leaves = [ZERO] * k
        for c in range(step + 1, k):
            leaves[c] = add(mul(x[c][0], x[c][0]), mul(x[c][1], x[c][1]))
        s = tree(leaves, k, add)
        mag1 = sqrt(leaves[step + 1])
        alpha = sqrt(s)
        zero = is_zero(s)
        if is_zero(mag1):
            ph = (ONE, ZERO)
        else:
            r1 = recip(mag1)
            ph = (mul(x[step + 1][0], r1), mul(x[step + 1][1], r1))
        am = mul(alpha, mag1)
        den = add(s, am)
        beta = ZERO if zero else recip(den)
        hb = mul(beta, HALF)
        u = dict(x)
        u[step + 1] = (add(x[step + 1][0], mul(ph[0], alpha)), add(x[step + 1][1], mul(ph[1], alpha)))
        if zero:
            u = {c: (ZERO, ZERO) for c in u}
        p = {}
        for t in range(step + 1, k):
            leaves = [(ZERO, ZERO)] * k
            for c in range(step + 1, k):
                a_tc = a[(t, c)] if c >= t else (a[(c, t)][0], neg(a[(c, t)][1]))
                leaves[c] = cmul(a_tc, u[c], 0)
            y = tree(leaves, k, complex_add)
            p[t] = (mul(y[0], beta), mul(y[1], beta))
        leaves = [(ZERO, ZERO)] * k
        for c in range(step + 1, k):
            leaves[c] = cmul(p[c], u[c], 1)
        q = tree(leaves, k, complex_add)
        kk = mul(q[0], hb)
        w = {c: cmac(p[c], u[c], (kk, ZERO), 0, 1) for c in range(step + 1, k)}
        for t in range(step + 1, k):
            for c in range(t, k):
                g_value = cmac(a[(t, c)], u[t], w[c], 1, 1)
                a[(t, c)] = cmac(g_value, w[t], u[c], 1, 1)
        e.append(alpha)
        d.append(a[(step + 1, step + 1)][0])
        delta = cmul(delta, (neg(ph[0]), neg(ph[1])), 0)
        slot[block(step + 1)] = delta
        slot[block(step) + 1] = (beta, ZERO)
        for r in range(step + 1, k):
            slot[block(r) + 2 + step] = u[r]
    return d, e, slot


# Stage 3

def secular_sum(terms, members, size):
    partial = [ZERO, ZERO]
    for j in range(size):
        if j in members:
            partial[j % 2] = add(partial[j % 2], terms[j])
    return add(partial[0], partial[1])


def secular_product(terms, members, size):
    partial = [ONE, ONE]
    for j in range(size):
        if j in members:
            partial[j % 2] = mul(partial[j % 2], terms[j])
    return mul(partial[0], partial[1])


def maxabs(x, y):
    return abs(F(y)) if lt(abs(F(x)), abs(F(y))) else abs(F(x))


def ranks(values):
    count = len(values)
    result = []
    for c in range(count):
        below = sum(1 for other in range(count) if lt(values[other], values[c]))
        equal = sum(1 for other in range(c) if not lt(values[other], values[c]) and not lt(values[c], values[other]))
        result.append(below + equal)
    return result


def divide_and_conquer(k, iters, d_in, e_in):
    e_ext = [ZERO] + list(e_in) + [ZERO]
    lam = [sub(sub(d_in[i], e_ext[i]), e_ext[i + 1]) for i in range(k)]
    q = np.zeros((k, k), dtype=np.float32)
    for i in range(k):
        q[i, i] = ONE
    levels = 0
    while (1 << levels) < k:
        levels += 1
    ndefl = 0
    for level in range(1, levels + 1):
        size = 1 << level
        for s in range(0, k, size):
            if s + size // 2 >= k:
                continue
            half = size // 2
            length = min(size, k - s)
            n = s + half - 1
            rho = e_in[n]
            pos = ranks([lam[s + c] for c in range(length)])
            d = [ZERO] * length
            z = [ZERO] * length
            for c in range(length):
                d[pos[c]] = lam[s + c]
                z[pos[c]] = q[n, s + c] if c < half else q[n + 1, s + c]

            dmax = abs(d[0])
            zmax = abs(z[0])
            for position in range(1, length):
                dmax = maxabs(dmax, d[position])
                zmax = maxabs(zmax, z[position])
            tol = mul(TOL_C, maxabs(dmax, mul(rho, zmax)))
            live = {position for position in range(length) if lt(tol, abs(mul(rho, z[position])))}
            w0 = {j: mul(rho, mul(z[j], z[j])) for j in range(length)}
            sumw = mul(secular_sum(w0, set(range(length)), size), SLACK)

            # Close-pole tree over groups of positions
            rotations = []
            for step in range(level):
                group = 1 << (step + 1)
                for first in range(0, size, group):
                    left = [position for position in range(first, first + group // 2) if position in live]
                    right = [position for position in range(first + group // 2, first + group) if position in live]
                    if not left or not right:
                        continue
                    i, j = left[-1], right[0]
                    tg = sub(d[j], d[i])
                    zi2 = mul(z[i], z[i])
                    zz = add(zi2, mul(z[j], z[j]))
                    test = mul(mul(tg, z[i]), z[j])
                    bound = mul(tol, zz)
                    if not np.isnan(test) and le(abs(test), bound):
                        dd = mul(tg, div(zi2, zz))
                        tau = sqrt(zz)
                        r = recip(tau)
                        c_value = mul(z[j], r)
                        sn = mul(z[i], r)
                        d[i] = add(d[i], dd)
                        d[j] = sub(d[j], dd)
                        z[i] = ZERO
                        z[j] = tau
                        live.discard(i)
                        rotations.append((step, i, j, c_value, sn))
            ndefl += length - len(live)

            w = {j: mul(rho, mul(z[j], z[j])) for j in live}
            ordered = sorted(live)
            origin = {}
            tau_of = {}
            root = {}

            def evaluate(o, tau, p1, p2):
                delta = {j: sub(sub(d[j], d[o]), tau) for j in live}
                t_terms = {}
                u_terms = {}
                for j in live:
                    rj = recip(delta[j])
                    t_terms[j] = mul(w[j], rj)
                    u_terms[j] = mul(t_terms[j], rj)
                low = {j for j in live if j <= p1}
                high = {j for j in live if j > p1}
                psi = secular_sum(t_terms, low, size)
                phi = secular_sum(t_terms, high, size)
                dpsi = secular_sum(u_terms, low, size)
                dphi = secular_sum(u_terms, high, size)
                return add(add(psi, phi), ONE), add(dpsi, dphi), dpsi, dphi, delta[p1], delta[p2]

            for index, p in enumerate(ordered):
                interior = index + 1 < len(ordered)
                if interior:
                    p1, p2 = p, ordered[index + 1]
                elif index > 0:
                    p1, p2 = ordered[index - 1], p
                else:
                    p1, p2 = p, p
                gap = sub(d[ordered[index + 1]], d[p]) if interior else sumw
                mid = mul(gap, HALF)
                fmid = evaluate(p, mid, p1, p2)[0]
                if le(ZERO, fmid):
                    o, lo, hi = p, ZERO, mid
                elif interior:
                    o, lo, hi = ordered[index + 1], neg(mid), ZERO
                else:
                    o, lo, hi = p, mid, gap
                tau = mul(add(lo, hi), HALF)
                for _ in range(iters):
                    f, fp, dpsi, dphi, a_value, b_value = evaluate(o, tau, p1, p2)
                    if is_zero(f):
                        continue
                    if lt(f, ZERO):
                        lo = tau
                    else:
                        hi = tau
                    ab = mul(a_value, b_value)
                    bq = sub(mul(add(a_value, b_value), f), mul(ab, fp))
                    cq_big = mul(ab, f)
                    cq = sub(sub(f, mul(a_value, dpsi)), mul(b_value, dphi))
                    disc = abs(sub(mul(bq, bq), mul(cq, mul(mul(FOUR, ab), f))))
                    sq = sqrt(disc)
                    if interior:
                        eta = div(sub(bq, sq), mul(TWO, cq)) if le(bq, ZERO) else div(mul(TWO, cq_big), add(bq, sq))
                    else:
                        eta = div(add(bq, sq), mul(TWO, cq)) if le(ZERO, bq) else div(mul(TWO, cq_big), sub(bq, sq))
                    if np.isnan(eta) or is_zero(eta) or np.signbit(eta) == np.signbit(f):
                        eta = div(neg(f), fp)
                    tn = add(tau, eta)
                    shrunk = mul(tau, SHRINK)
                    crossed = not np.isnan(tn) and (is_zero(tn) or np.signbit(tn) != np.signbit(tau))
                    if not np.isnan(tn) and not is_zero(tn) and le(lo, tn) and le(tn, hi):
                        tau = tn
                    elif crossed and not is_zero(shrunk) and le(lo, shrunk) and le(shrunk, hi):
                        tau = shrunk
                    else:
                        tau = mul(add(lo, hi), HALF)
                origin[p] = o
                tau_of[p] = tau
                root[p] = add(d[o], tau)

            def delta_between(j, kk):
                return sub(sub(d[j], d[origin[kk]]), tau_of[kk])

            zh = {}
            for i in live:
                factors = {kk: delta_between(i, i) if kk == i else div(delta_between(i, kk), sub(d[i], d[kk]))
                           for kk in live}
                zsq = div(neg(secular_product(factors, live, size)), rho)
                zh[i] = F(np.copysign(sqrt(abs(zsq)), z[i]))

            vec = np.zeros((length, length), dtype=np.float32)
            for kk in range(length):
                if kk not in live:
                    vec[kk, kk] = ONE
                    continue
                x = {j: div(zh[j], delta_between(j, kk)) for j in live}
                squares = {j: mul(x[j], x[j]) for j in live}
                inv = recip(sqrt(secular_sum(squares, live, size)))
                for j in range(length):
                    vec[j, kk] = mul(x[j], inv) if j in live else mul(ZERO, inv)

            for step in range(level - 1, -1, -1):
                for (rotation_step, i, j, c_value, sn) in rotations:
                    if rotation_step != step:
                        continue
                    row_i = vec[i].copy()
                    row_j = vec[j].copy()
                    for kk in range(length):
                        vec[i, kk] = add(mul(c_value, row_i[kk]), mul(sn, row_j[kk]))
                        vec[j, kk] = sub(mul(c_value, row_j[kk]), mul(sn, row_i[kk]))

            merged = np.zeros((length, length), dtype=np.float32)
            for kk in range(length):
                for r in range(s, s + length):
                    first, count = (0, half) if r <= n else (half, length - half)
                    terms = {c: mul(q[r, s + first + c], vec[pos[first + c], kk]) for c in range(count)}
                    merged[r - s, kk] = secular_sum(terms, set(range(count)), count)
            q[s:s + length, s:s + length] = merged
            for kk in range(length):
                lam[s + kk] = root[kk] if kk in live else d[kk]

    final = ranks(lam)
    lam_out = [ZERO] * k
    qd = np.zeros((k, k), dtype=np.float32)
    for lane in range(k):
        lam_out[final[lane]] = lam[lane]
        qd[:, final[lane]] = q[:, lane]
    return lam_out, qd, ndefl


# Stage 4

def back_transformation(k, t, trunc_frac, lam_words, qd_words, refl_words):
    lam = floats(lam_words)
    qd = floats(qd_words).reshape(k, k)
    slot = floats(refl_words)

    def word(index):
        return (slot[2 * index], slot[2 * index + 1])

    def block(row):
        return row * (row + 3) // 2

    def key(index):
        value = lam[index]
        return (-np.inf if np.isnan(value) else (0.0 if is_zero(value) else float(value)), -index)

    order = sorted(range(k), key=key, reverse=True)
    sigma_all = []
    for index in order:
        value = lam[index]
        if np.isnan(value) or is_zero(value) or lt(value, ZERO):
            value = ZERO
        sigma_all.append(sqrt(value))
    threshold = mul(trunc_frac, sigma_all[0])
    sigma = []
    inv_sigma = []
    for position in range(t):
        cut = is_zero(sigma_all[position]) or (not np.isnan(threshold) and lt(sigma_all[position], threshold))
        sigma.append(ZERO if cut else sigma_all[position])
        inv_sigma.append(ZERO if cut else recip(sigma_all[position]))
    rank = sum(1 for value in sigma if not is_zero(value))

    y = {}
    for column in range(t):
        for row in range(k):
            delta = word(block(row))
            y[(row, column)] = (mul(delta[0], qd[row, order[column]]), mul(delta[1], qd[row, order[column]]))
    for step in range(k - 2, -1, -1):
        beta = word(block(step) + 1)[0]
        for column in range(t):
            leaves = [(ZERO, ZERO)] * k
            for row in range(step + 1, k):
                leaves[row] = cmul(y[(row, column)], word(block(row) + 2 + step), 1)
            g_value = tree(leaves, k, complex_add)
            h_value = (mul(g_value[0], beta), mul(g_value[1], beta))
            for row in range(step + 1, k):
                y[(row, column)] = cmac(y[(row, column)], word(block(row) + 2 + step), h_value, 0, 1)
    v = []
    for column in range(t):
        for row in range(k):
            v.extend(y[(row, column)])
    return sigma, inv_sigma, v, rank


# Stage 5

def f2i16(value, shift):
    """Round value x 2^shift to nearest even and saturate, in binary64 where it is exact."""
    if np.isnan(value):
        return 0
    scaled = np.ldexp(np.float64(flush(value)), shift)
    return int(max(-32768, min(32767, np.rint(scaled))))


def u_int16_column(parts):
    exponents = [int(words([part])[0] >> 23) & 0xFF for part in parts]
    e_max = max(exponents)
    shift = 0 if e_max == 0 else min(141 - e_max, 127)
    return [f2i16(part, shift) for part in parts], shift


def u_builder(h, t, v_words, inv_words):
    m, k = h.shape
    v = floats(v_words)
    rinv = floats(inv_words)
    u = []
    for column in range(t):
        for row in range(m):
            products = []
            for layer in range(k):
                sample = (F(h[row, layer].real), F(h[row, layer].imag))
                entry = (v[2 * (column * k + layer)], v[2 * (column * k + layer) + 1])
                products.append(cmul(sample, entry, 0))
            total = tree(products, k, complex_add)
            if is_zero(rinv[column]):
                u.extend((ZERO, ZERO))
            else:
                u.extend((mul(total[0], rinv[column]), mul(total[1], rinv[column])))
    return u


def clustered_tridiagonal(rng, k, spread):
    centres = rng.choice([1.0e6, 2.5e6, 4.0e6], size=k)
    diagonal = (centres * (1 + spread * rng.normal(size=k))).astype(np.float32)
    off = (np.abs(rng.normal(size=k - 1)) * 1e3).astype(np.float32)
    off[rng.random(k - 1) < 0.3] = 0
    return diagonal.view(np.uint32).copy(), off.view(np.uint32).copy()


def repeated_blocks(rng, k, block, coupling):
    """Copies of one tridiagonal block joined by a small coupling, so that equal poles meet in the merges."""
    diagonal = np.tile(rng.uniform(1e6, 4e6, size=block).astype(np.float32), k // block)
    inner = rng.uniform(1e5, 1e6, size=block - 1).astype(np.float32)
    off = np.full(k - 1, np.float32(coupling), dtype=np.float32)
    for first in range(0, k, block):
        off[first:first + block - 1] = inner
    return diagonal.view(np.uint32).copy(), off.view(np.uint32).copy()


def main():
    if len(sys.argv) != 2:
        print("usage: test_listing.py libmsv_model.so")
        print("0 passed, 1 failed")
        return 1
    model = Model(sys.argv[1])
    model.set_build(128, 32)
    rng = np.random.default_rng(SEED_LISTINGS)
    passed = 0
    failed = 0

    def check(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {what}")

    for m, k, t, iters in ((2, 2, 2, 10), (5, 3, 3, 10), (8, 4, 2, 10), (9, 5, 5, 7), (16, 8, 8, 10),
                           (40, 11, 6, 10), (64, 16, 16, 10), (32, 32, 16, 10)):
        h = np.round(rng.normal(scale=4096, size=(m, k))) + 1j * np.round(rng.normal(scale=4096, size=(m, k)))
        name = f"M={m} K={k} T={t} iters={iters}"
        gram = model.gram(h)

        tdiag, toff, refl = model.hh(k, gram)
        d, e, slot = householder(k, gram)
        check(np.array_equal(tdiag, words(d)), f"{name}: stage 2 diagonal")
        check(np.array_equal(toff[:k - 1], words(e)), f"{name}: stage 2 off-diagonal")
        written = [word for word in range(k * (k + 3) // 2) if model.lib.msv_model_refl_written(k, word)]
        check(sorted(slot) == written, f"{name}: stage 2 reflector words written")
        check(all(refl[2 * word] == words([slot[word][0]])[0] and refl[2 * word + 1] == words([slot[word][1]])[0]
                  for word in written), f"{name}: stage 2 reflector words")

        lam_words, qd_words, ndefl = model.dc(k, iters, tdiag, toff)
        lam, qd, ndefl_listing = divide_and_conquer(k, iters, floats(tdiag), floats(toff[:k - 1]))
        check(np.array_equal(lam_words, words(lam)), f"{name}: stage 3 Λ")
        check(np.array_equal(qd_words, qd.view(np.uint32).reshape(-1)), f"{name}: stage 3 Q_D")
        check(ndefl == ndefl_listing, f"{name}: stage 3 ndefl {ndefl} and {ndefl_listing}")

        for fraction in (0.0, 0.2):
            trunc = int(words([fraction])[0])
            sigma_words, inv_words, v_words, rank = model.back(k, t, trunc, lam_words, qd_words, refl)
            sigma, inv_sigma, v, rank_listing = back_transformation(k, t, F(fraction), lam_words, qd_words, refl)
            check(np.array_equal(sigma_words, words(sigma)) and np.array_equal(inv_words, words(inv_sigma)),
                  f"{name} fraction {fraction}: stage 4 σ and 1/σ")
            check(np.array_equal(v_words, words(v)), f"{name} fraction {fraction}: stage 4 V")
            check(rank == rank_listing, f"{name} fraction {fraction}: stage 4 rank {rank} and {rank_listing}")

            u_words, _ = model.ub(h, t, v_words, inv_words)
            u_listing = u_builder(h, t, v_words, inv_words)
            check(np.array_equal(u_words, words(u_listing)), f"{name} fraction {fraction}: stage 5 U")

            u_int_words, scales = model.ub(h, t, v_words, inv_words, u_int16=1)
            expected = []
            expected_scales = []
            for column in range(t):
                parts, shift = u_int16_column(u_listing[2 * m * column:2 * m * (column + 1)])
                expected.extend(parts)
                expected_scales.append(shift)
            check(list(u_int_words.view(np.int32)) == expected and list(scales) == expected_scales,
                  f"{name} fraction {fraction}: stage 5 int16 U and shifts")

    # Close poles, so that the rotation tree and its undoing run
    cases = [(f"clustered T K={k} spread {spread:g}", k, clustered_tridiagonal(rng, k, spread))
             for k, spread in ((4, 0.0), (8, 1e-7), (13, 1e-6), (16, 0.0), (32, 1e-5))]
    cases += [(f"repeated blocks K={k} of {block} coupling {coupling:g}", k, repeated_blocks(rng, k, block, coupling))
              for k, block, coupling in ((16, 4, 1e3), (32, 4, 1e3), (12, 4, 1e3), (32, 8, 1e3), (32, 4, 1.0))]
    for name, k, (tdiag, toff) in cases:
        lam_words, qd_words, ndefl = model.dc(k, 10, tdiag, toff)
        lam, qd, ndefl_listing = divide_and_conquer(k, 10, floats(tdiag), floats(toff))
        check(ndefl > 0 and ndefl == ndefl_listing, f"{name}: stage 3 ndefl {ndefl} and {ndefl_listing}")
        check(np.array_equal(lam_words, words(lam)), f"{name}: stage 3 Λ")
        check(np.array_equal(qd_words, qd.view(np.uint32).reshape(-1)), f"{name}: stage 3 Q_D")

    # Secular iterations whose step lands on a bracket end (K = 2) or rounds to tau = 0 (K = 14)
    directed = [("directed T K=2", [0x4E6AAC4F, 0x4F1CB01B], [0x4DE6F9D3]),
                ("directed graded T K=14", GRADED_K14_DIAGONAL, GRADED_K14_OFF)]
    for name, diagonal, off in directed:
        tdiag = np.array(diagonal, dtype=np.uint32)
        toff = np.array(off, dtype=np.uint32)
        k = len(diagonal)
        lam_words, qd_words, ndefl = model.dc(k, 10, tdiag, toff)
        lam, qd, ndefl_listing = divide_and_conquer(k, 10, floats(tdiag), floats(toff))
        check(ndefl == ndefl_listing, f"{name}: stage 3 ndefl {ndefl} and {ndefl_listing}")
        check(np.array_equal(lam_words, words(lam)), f"{name}: stage 3 Λ")
        check(np.array_equal(qd_words, qd.view(np.uint32).reshape(-1)), f"{name}: stage 3 Q_D")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
