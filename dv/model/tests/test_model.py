#!/usr/bin/env python3
"""Stage-by-stage checks of the C transaction model against NumPy float64."""

import os
import sys

# Small matrices only, and threaded BLAS is far slower on them here
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from msv_model_ctypes import Model, gram_matrix, words_to_complex, words_to_float  # noqa: E402

SEED_STAGE_CHECKS = 20261220
TOLERANCE = 1e-4
SHAPES = [(1, 1), (2, 2), (3, 2), (5, 3), (4, 4), (9, 5), (8, 8), (64, 16), (128, 16), (32, 32), (128, 32)]
ITERS = 10

# The residual and orthogonality bounds that depend on converged D&C roots
# form their own group, so that a failure there does not hide the others.
DC_BOUNDS = "dc-bounds"


class Tally:
    def __init__(self, group):
        self.group = group
        self.passed = 0
        self.failed = 0

    def check(self, ok, what, group="core"):
        if group != self.group:
            return
        if ok:
            self.passed += 1
            return
        self.failed += 1
        print(f"FAIL {what}")


def random_channel(rng, m, k, scale=4096.0):
    h = rng.normal(scale=scale, size=(m, k)) + 1j * rng.normal(scale=scale, size=(m, k))
    return np.clip(np.round(h.real), -32768, 32767) + 1j * np.clip(np.round(h.imag), -32768, 32767)


def exact_gram_words(h):
    """Integer H^H H, then one rounding per part (through binary64, exact below 2^53)."""
    re = h.real.astype(np.int64)
    im = h.imag.astype(np.int64)
    k = h.shape[1]
    words = []
    for row in range(k):
        for col in range(row, k):
            sum_re = int(np.sum(re[:, row] * re[:, col] + im[:, row] * im[:, col]))
            sum_im = int(np.sum(re[:, row] * im[:, col] - im[:, row] * re[:, col]))
            words.append(np.float32(float(sum_re)).view(np.uint32))
            words.append(np.float32(float(sum_im)).view(np.uint32))
    return np.array(words, dtype=np.uint32)


def reflector_basis(k, refl):
    """Q_T = H_0 H_1 ... H_{K-2} D from the reflector store words."""
    slot = words_to_complex(refl)

    def block(row):
        return row * (row + 3) // 2

    q = np.eye(k, dtype=complex)
    for step in range(k - 1):
        u = np.zeros(k, dtype=complex)
        for row in range(step + 1, k):
            u[row] = slot[block(row) + 2 + step]
        beta = slot[block(step) + 1].real
        q = q @ (np.eye(k) - beta * np.outer(u, u.conj()))
    delta = np.array([slot[block(row)] for row in range(k)])
    return q @ np.diag(delta)


def tridiagonal(k, tdiag, toff):
    t = np.diag(words_to_float(tdiag))
    if k > 1:
        off = words_to_float(toff[:k - 1])
        t += np.diag(off, 1) + np.diag(off, -1)
    return t


def all_finite(*arrays):
    return all(np.all(np.isfinite(words_to_float(a))) for a in arrays)


def check_stages(model, tally, h, iters, name, trunc_frac=0, accurate=True):
    """With accurate False (too few iterations to converge) the residual bounds of stages 3 and 4 are not checked."""
    m, k = h.shape
    t = k

    # Stage 1
    gram = model.gram(h)
    tally.check(np.array_equal(gram, exact_gram_words(h)), f"{name}: Gram equals H^H H rounded once")
    b = gram_matrix(gram, k)
    scale_b = max(np.linalg.norm(b), 1e-300)

    # Stage 2
    tdiag, toff, refl = model.hh(k, gram)
    tmat = tridiagonal(k, tdiag, toff)
    eig_b = np.linalg.eigvalsh(b)
    eig_t = np.linalg.eigvalsh(tmat)
    top = max(np.max(np.abs(eig_b)), 1e-300)
    tally.check(np.max(np.abs(eig_b - eig_t)) / top < TOLERANCE, f"{name}: T has the eigenvalues of B")
    if k > 1:
        tally.check(np.all(words_to_float(toff[:k - 1]) >= 0), f"{name}: off-diagonal of T non-negative")
    q_t = reflector_basis(k, refl)
    tally.check(np.max(np.abs(q_t.conj().T @ q_t - np.eye(k))) < TOLERANCE, f"{name}: Q_T unitary")
    tally.check(np.linalg.norm(q_t @ tmat @ q_t.conj().T - b) / scale_b < TOLERANCE,
                f"{name}: B = Q_T T Q_T^H from the reflector store")

    # Stage 3
    lam_words, qd_words, ndefl = model.dc(k, iters, tdiag, toff)
    lam = words_to_float(lam_words)
    q_d = words_to_float(qd_words).reshape(k, k)
    scale_t = max(np.linalg.norm(tmat), 1e-300)
    tally.check(np.all(np.diff(lam) >= 0), f"{name}: Λ ascending")
    if accurate:
        tally.check(np.max(np.abs(q_d.T @ q_d - np.eye(k))) < TOLERANCE, f"{name}: Q_D orthonormal",
                    group=DC_BOUNDS)
        tally.check(np.linalg.norm(tmat @ q_d - q_d * lam) / scale_t < TOLERANCE,
                    f"{name}: T Q_D = Q_D Λ", group=DC_BOUNDS)
    tally.check(0 <= ndefl <= k * max(1, int(np.ceil(np.log2(max(k, 1))))), f"{name}: ndefl in range")

    # Stage 4
    sigma_words, inv_words, v_words, rank = model.back(k, t, trunc_frac, lam_words, qd_words, refl)
    sigma = words_to_float(sigma_words)
    v = words_to_complex(v_words).reshape(t, k).T
    tally.check(np.all(np.diff(sigma) <= 0) or rank < t, f"{name}: σ descending")
    if accurate:
        tally.check(np.max(np.abs(v.conj().T @ v - np.eye(k))) < TOLERANCE, f"{name}: V orthonormal",
                    group=DC_BOUNDS)
        tally.check(np.linalg.norm(b @ v - v * lam[::-1][:t]) / scale_b < TOLERANCE,
                    f"{name}: B V = V Λ", group=DC_BOUNDS)

    # Stage 5
    u_words, u_scale = model.ub(h, t, v_words, inv_words)
    u = words_to_complex(u_words).reshape(t, m).T
    inv_sigma = words_to_float(inv_words)
    want = (h.astype(complex) @ v) * inv_sigma
    column_scale = np.maximum(np.linalg.norm(want, axis=0), 1e-300)
    tally.check(np.max(np.abs(u - want) / column_scale) < 1e-5, f"{name}: U = H V Σ^-1")
    tally.check(np.all(u_words.reshape(t, 2 * m)[inv_sigma == 0] == 0), f"{name}: truncated U columns +0")
    tally.check(np.all(u_scale == 0), f"{name}: FP32 format leaves the shifts zero")

    # Block-scaled int16 against the FP32 entries
    q_words, shifts = model.ub(h, t, v_words, inv_words, u_int16=1)
    q = Model.u_matrix(q_words, m, t, 1)
    for column in range(t):
        parts = np.concatenate([u[:, column].real, u[:, column].imag])
        q_parts = np.concatenate([q[:, column].real, q[:, column].imag])
        if not np.any(parts):
            tally.check(shifts[column] == 0 and not np.any(q_parts), f"{name}: int16 zero column {column}")
            continue
        scale = 2.0 ** int(shifts[column])
        largest = np.max(np.abs(q_parts))
        tally.check(2 ** 14 <= largest <= 32767, f"{name}: int16 column {column} largest part {largest:.0f}")
        tally.check(np.max(np.abs(q_parts - np.clip(parts * scale, -32768, 32767))) <= 0.5,
                    f"{name}: int16 column {column} within half a step of U × 2^s")

    # Whole job against the stages
    job = model.job(h, t, iters, trunc_frac)
    same = (np.array_equal(job["gram"], gram) and np.array_equal(job["words"]["sigma"], sigma_words)
            and np.array_equal(job["words"]["v"], v_words) and np.array_equal(job["u_words"], u_words)
            and job["rank"] == rank and job["ndefl"] == ndefl)
    tally.check(same, f"{name}: job equals its stages")
    tally.check(all_finite(gram, tdiag, toff[:max(k - 1, 0)], lam_words, qd_words, sigma_words, inv_words,
                           v_words, u_words), f"{name}: no NaN or infinity")
    return job


def check_dc_directed(model, tally):
    """A 2 x 2 T whose smaller root lands on an end of its bracket before iters = 10 are done."""
    tdiag = np.array([0x4E6AAC4F, 0x4F1CB01B], dtype=np.uint32)
    toff = np.array([0x4DE6F9D3], dtype=np.uint32)
    tmat = tridiagonal(2, tdiag, toff)
    exact = np.linalg.eigvalsh(tmat)
    lam_words, qd_words, _ = model.dc(2, 10, tdiag, toff)
    error = np.max(np.abs(words_to_float(lam_words) - exact)) / np.max(np.abs(exact))
    tally.check(error < TOLERANCE, f"directed D&C K=2: eigenvalue error {error:.2e}", group=DC_BOUNDS)


def check_u_int16_directed(model, tally):
    """Corners of the block-scaled int16 format, with values worked out by hand from the format rules."""
    h = np.array([[32767 + 1j, 3, 100 + 50j, 3],
                  [4 - 1j, 2, 100 + 50j, -2],
                  [5, 2, 100 + 50j, 1],
                  [-7 + 2j, 2, 100 + 50j, 0]])
    v = np.zeros((4, 4), dtype=complex)
    v[0, 0], v[1, 0] = 1.0, 0.25
    v[3, 2] = 1.0
    v[2, 1] = 1.0
    v_words = np.zeros(32, dtype=np.uint32)
    v_words[0::2] = v.T.reshape(-1).real.astype(np.float32).view(np.uint32)
    v_words[1::2] = v.T.reshape(-1).imag.astype(np.float32).view(np.uint32)
    inv_words = np.array([2.0 ** -16, 0.0, 2.0 ** -120, 2.0 ** -16], dtype=np.float32).view(np.uint32)
    q_words, shifts = model.ub(h, 4, v_words, inv_words, u_int16=1)
    q = q_words.view(np.int32).reshape(4, 4, 2)

    # Column 0 peaks at 32767.75 x 2^-16 (exponent field 125), so s = 16, that row
    # saturates, and 4.5, 5.5 and -6.5 round to even
    tally.check(shifts[0] == 16, f"int16 directed: column 0 shift {shifts[0]}, want 16")
    tally.check(list(q[0, :, 0]) == [32767, 4, 6, -6] and list(q[0, :, 1]) == [1, -1, 0, 2],
                f"int16 directed: column 0 samples {q[0].tolist()}")

    # Column 1 is truncated (1/σ = 0), column 3 has a zero V column
    for column in (1, 3):
        tally.check(shifts[column] == 0 and not np.any(q[column]),
                    f"int16 directed: zero column {column} shift {shifts[column]} samples {q[column].tolist()}")

    # Column 2 peaks at 3 x 2^-120 (exponent field 8), so 141 - 8 = 133 clamps to 127
    tally.check(shifts[2] == 127, f"int16 directed: column 2 shift {shifts[2]}, want the clamp at 127")
    tally.check(list(q[2, :, 0]) == [384, -256, 128, 0] and not np.any(q[2, :, 1]),
                f"int16 directed: column 2 samples {q[2].tolist()}")


def check_dc_clusters(model, tally, rng):
    """T with clustered diagonals, or repeated blocks, so that close poles deflate and rotate together."""
    cases = []
    for k, spread in ((8, 1e-7), (16, 1e-6), (32, 1e-5), (13, 0.0)):
        centres = rng.choice([1.0e6, 2.5e6, 4.0e6], size=k)
        diagonal = (centres * (1 + spread * rng.normal(size=k))).astype(np.float32)
        off = (np.abs(rng.normal(size=k - 1)) * 1e-3 * 1.0e6).astype(np.float32)
        off[rng.random(k - 1) < 0.3] = 0
        cases.append((f"clustered T K={k} spread {spread:g}", k, diagonal, off))
    for k, block, coupling in ((16, 4, 1e3), (32, 4, 1e3), (32, 8, 1.0), (16, 4, 1.0)):
        diagonal = np.tile(rng.uniform(1e6, 4e6, size=block).astype(np.float32), k // block)
        off = np.full(k - 1, np.float32(coupling), dtype=np.float32)
        inner = rng.uniform(1e5, 1e6, size=block - 1).astype(np.float32)
        for first in range(0, k, block):
            off[first:first + block - 1] = inner
        cases.append((f"repeated blocks K={k} of {block} coupling {coupling:g}", k, diagonal, off))
    for name, k, diagonal, off in cases:
        tdiag = diagonal.view(np.uint32).copy()
        toff = off.view(np.uint32).copy()
        tmat = tridiagonal(k, tdiag, toff)
        lam_words, qd_words, ndefl = model.dc(k, ITERS, tdiag, toff)
        lam = words_to_float(lam_words)
        q_d = words_to_float(qd_words).reshape(k, k)
        tally.check(np.all(np.isfinite(lam)) and np.all(np.isfinite(q_d)), f"{name}: no NaN or infinity")
        tally.check(ndefl > 0, f"{name}: deflations counted ({ndefl})")
        tally.check(np.max(np.abs(q_d.T @ q_d - np.eye(k))) < TOLERANCE, f"{name}: Q_D orthonormal",
                    group=DC_BOUNDS)
        tally.check(np.linalg.norm(tmat @ q_d - q_d * lam) / np.linalg.norm(tmat) < TOLERANCE,
                    f"{name}: T Q_D = Q_D Λ", group=DC_BOUNDS)


def check_sort_rule(model, tally):
    """Stage 4 order with NaN, infinities, signed zeros, a subnormal and ties, under identity reflectors."""
    k = 9
    lam = np.array([0x3F800000, 0x7FC00000, 0x80000000, 0x00000000, 0x40800000, 0xFF800000, 0x40800000,
                    0x00000005, 0xC0000000], dtype=np.uint32)
    order = [4, 6, 0, 2, 3, 7, 8, 1, 5]
    qd = np.eye(k, dtype=np.float32).view(np.uint32).reshape(-1).copy()
    refl = np.zeros(k * (k + 3), dtype=np.uint32)
    for row in range(k):
        refl[2 * (row * (row + 3) // 2)] = 0x3F800000
    sigma, inv_sigma, v, rank = model.back(k, k, 0, lam, qd, refl)
    tally.check(list(words_to_float(sigma)) == [2.0, 2.0, 1.0] + [0.0] * 6, "sort rule: σ")
    tally.check(list(words_to_float(inv_sigma)) == [0.5, 0.5, 1.0] + [0.0] * 6, "sort rule: 1/σ")
    tally.check(rank == 3, f"sort rule: rank {rank}")
    columns = words_to_complex(v).reshape(k, k)
    tally.check(all(columns[t][order[t]] == 1 and np.count_nonzero(columns[t]) == 1 for t in range(k)),
                "sort rule: V columns follow the order 4, 6, 0, 2, 3, 7, 8, 1, 5")


def check_truncation(model, tally, rng):
    """Truncation rule reimplemented in float32 from the stage 4 listing."""
    for fraction in (0.0, 0.05, 0.3, 0.7, 1.0):
        h = random_channel(rng, 24, 8)
        h[:, 5] = h[:, 2]  # one zero singular value
        frac_word = int(np.array([fraction], dtype=np.float32).view(np.uint32)[0])
        job = model.job(h, 8, 12, frac_word)
        lam = np.sort(np.linalg.eigvalsh(gram_matrix(job["gram"], 8)))[::-1]
        sigma = job["sigma"]
        kept = sigma > 0
        threshold = np.float32(np.float32(fraction) * np.float32(max(sigma[0], 0)))
        tally.check(job["rank"] == int(np.sum(kept)), f"truncation {fraction}: rank counts kept σ")
        tally.check(np.all(sigma[kept] >= threshold), f"truncation {fraction}: kept σ at or above the threshold")
        tally.check(np.all((job["inv_sigma"] == 0) == ~kept), f"truncation {fraction}: 1/σ zero where cut")
        tally.check(abs(sigma[0] - np.sqrt(lam[0])) <= 1e-4 * np.sqrt(lam[0]), f"truncation {fraction}: σ_max")


def degenerate_channels(rng):
    hadamard = np.array([[1]])
    while hadamard.shape[0] < 32:
        hadamard = np.block([[hadamard, hadamard], [hadamard, -hadamard]])
    rank_two = random_channel(rng, 40, 2) @ np.array([[1, 0, 1, 1, 0, 1, 0, 1], [0, 1, 1, 0, 1, 1, 1, 0]])
    cases = [
        ("all-zero M=64 K=16", np.zeros((64, 16), dtype=complex)),
        ("all-zero M=1 K=1", np.zeros((1, 1), dtype=complex)),
        ("-32768 everywhere M=128 K=32", np.full((128, 32), -32768 - 32768j)),
        ("-32768 columns M=64 K=16", np.where(np.arange(16) % 3 == 0, -32768 - 32768j,
                                              random_channel(rng, 64, 16))),
        ("rank-deficient duplicate columns M=32 K=8", np.repeat(random_channel(rng, 32, 4), 2, axis=1)),
        ("rank 2 of 8 M=40", np.clip(np.round(rank_two.real / 2), -32768, 32767)
         + 1j * np.clip(np.round(rank_two.imag / 2), -32768, 32767)),
        ("equal-norm orthogonal columns M=32 K=32", hadamard[:, :32] * 16384.0),
        ("equal-norm orthogonal columns M=32 K=16", hadamard[:, :16] * (8192 + 8192j)),
        ("one non-zero sample M=16 K=4", np.pad(np.array([[1000 - 7j]]), ((0, 15), (0, 3)))),
        ("single antenna row M=8 K=8", np.pad(random_channel(rng, 1, 8), ((0, 7), (0, 0)))),
        ("zero leading element M=32 K=4", np.stack([hadamard[:, 1], hadamard[:, 2], hadamard[:, 1] + hadamard[:, 3],
                                                     hadamard[:, 4] - hadamard[:, 2]], axis=1) * 8192.0),
    ]
    return cases


def check_degenerate(model, tally, rng):
    for name, h in degenerate_channels(rng):
        m, k = h.shape
        job = model.job(h, k, ITERS, int(np.array([1e-3], dtype=np.float32).view(np.uint32)[0]))
        finite = (np.all(np.isfinite(job["sigma"])) and np.all(np.isfinite(job["inv_sigma"]))
                  and np.all(np.isfinite(job["v"])) and np.all(np.isfinite(job["u"]))
                  and np.all(np.isfinite(words_to_float(job["gram"]))))
        tally.check(finite, f"{name}: no NaN or infinity")
        singular = np.linalg.svd(h.astype(complex), compute_uv=False)
        expected_rank = int(np.sum(singular > 1e-3 * singular[0])) if singular[0] > 0 else 0
        if "orthogonal" in name or "zero" in name or "-32768 everywhere" in name:
            tally.check(job["rank"] == expected_rank, f"{name}: rank {job['rank']} is {expected_rank}")
        else:
            tally.check(abs(job["rank"] - expected_rank) <= 1, f"{name}: rank {job['rank']} near {expected_rank}")
        v = job["v"]
        tally.check(np.max(np.abs(v.conj().T @ v - np.eye(k))) < TOLERANCE, f"{name}: V orthonormal",
                    group=DC_BOUNDS)
        if singular[0] > 0:
            tally.check(np.max(np.abs(job["sigma"][:expected_rank] - singular[:expected_rank])) <= 1e-3 * singular[0],
                        f"{name}: kept σ match float64")
        if "orthogonal" in name:
            tally.check(job["ndefl"] > 0, f"{name}: merges deflate (ndefl {job['ndefl']})")


def check_latency(model, tally, rng):
    """The latency call takes no data. We also check it carries no state from the jobs run between calls."""
    shapes = [(64, 16, 16, 10), (32, 32, 32, 10), (128, 32, 8, 31), (1, 1, 1, 1)]
    before = [model.latency(*shape) for shape in shapes]
    for m, k, t, iters in shapes:
        for channel in (random_channel(rng, m, k), np.zeros((m, k)), np.full((m, k), -32768 - 32768j)):
            model.job(channel, t, iters)
    after = [model.latency(*shape) for shape in shapes]
    tally.check(before == after, "latency unchanged by the jobs run between two calls")
    stages = [[model.latency(*shape, stage) for stage in range(1, 6)] for shape in shapes]
    tally.check(all(sum(parts) == total for parts, total in zip(stages, before)),
                "latency total is the sum of the stages")


def main():
    arguments = sys.argv[1:]
    group = "core"
    if len(arguments) == 3 and arguments[0] == "--group" and arguments[1] in ("core", DC_BOUNDS):
        group = arguments[1]
        arguments = arguments[2:]
    if len(arguments) != 1:
        print("usage: test_model.py [--group core|dc-bounds] libmsv_model.so")
        print("0 passed, 1 failed")
        return 1
    model = Model(arguments[0])
    model.set_build(128, 32)
    rng = np.random.default_rng(SEED_STAGE_CHECKS)
    tally = Tally(group)
    print(f"check group {group}")

    for m, k in SHAPES:
        for draw in range(3):
            check_stages(model, tally, random_channel(rng, m, k), ITERS, f"random M={m} K={k} draw {draw}")
    for k in range(1, 33):
        m = int(rng.integers(k, 129))
        iters = int(rng.integers(8, 32))
        check_stages(model, tally, random_channel(rng, m, k), iters, f"sweep M={m} K={k} iters={iters}")
    check_stages(model, tally, random_channel(rng, 64, 16), 31, "random M=64 K=16 iters=31")
    print("random M=16 K=4 iters=1: residual bounds not checked, one iteration does not converge")
    check_stages(model, tally, random_channel(rng, 16, 4), 1, "random M=16 K=4 iters=1", accurate=False)
    check_dc_directed(model, tally)
    check_u_int16_directed(model, tally)
    check_dc_clusters(model, tally, rng)
    check_sort_rule(model, tally)
    check_truncation(model, tally, rng)
    check_degenerate(model, tally, rng)
    check_latency(model, tally, rng)

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
