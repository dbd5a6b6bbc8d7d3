#!/usr/bin/env python3
"""D&C stage of the model on many synthetic T and whole jobs on graded channels, against the 1e-4 bounds."""

import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from msv_model_ctypes import Model, ModelError, gram_matrix, words_to_float  # noqa: E402
from test_listing import GRADED_K14_DIAGONAL, GRADED_K14_OFF, divide_and_conquer, words  # noqa: E402

SEED_TRIDIAGONAL_PROBE = 77
SEED_CHANNEL_PROBE = 5
MATRICES = 120000
CHANNELS = 2000
ITERS = 10
BOUND = 1e-4
FAMILIES = ("random", "clustered", "graded")
LISTED = 10



def tridiagonal(d, e):
    return np.diag(d.astype(np.float64)) + np.diag(e.astype(np.float64), 1) + np.diag(e.astype(np.float64), -1)


def draw(rng, family, k):
    """Diagonal and non-negative off-diagonal, as the Householder stage delivers them."""
    if family == "random":
        d = rng.uniform(-1, 1, k) * 10 ** rng.uniform(0, 7)
        e = np.abs(rng.normal(size=k - 1)) * 10 ** rng.uniform(-3, 6)
    elif family == "clustered":
        d = np.sort(rng.choice([1e6, 2.5e6, 4e6], size=k) * (1 + 1e-6 * rng.normal(size=k)))
        e = np.abs(rng.normal(size=k - 1)) * 10 ** rng.uniform(-2, 4)
        e[rng.random(k - 1) < 0.3] = 0
    else:
        d = 10.0 ** rng.uniform(0, 8, k)
        e = np.sqrt(d[:-1] * d[1:]) * 10 ** rng.uniform(-4, -0.5, k - 1)
    return d.astype(np.float32), e.astype(np.float32)


def bounds(model, d, e, iters=ITERS):
    k = len(d)
    lam_words, qd_words, _ = model.dc(k, iters, d.view(np.uint32).copy(), e.view(np.uint32).copy())
    lam = words_to_float(lam_words)
    q_d = words_to_float(qd_words).reshape(k, k)
    if not (np.all(np.isfinite(lam)) and np.all(np.isfinite(q_d))):
        return np.inf, np.inf
    t = tridiagonal(d, e)
    residual = float(np.linalg.norm(t @ q_d - q_d * lam) / np.linalg.norm(t))
    orthogonality = float(np.max(np.abs(q_d.T @ q_d - np.eye(k))))
    return residual, orthogonality


def same_as_listing(model, d, e):
    """The model against the NumPy rendering of the stage 3 listing, word for word."""
    k = len(d)
    lam_words, qd_words, ndefl = model.dc(k, ITERS, d.view(np.uint32).copy(), e.view(np.uint32).copy())
    lam, q_d, ndefl_listing = divide_and_conquer(k, ITERS, d, e)
    return (np.array_equal(lam_words, words(lam)) and np.array_equal(qd_words, q_d.view(np.uint32).reshape(-1))
            and ndefl == ndefl_listing)


def graded_channel(rng):
    """Columns with up to 60 dB of power spread and a common component of up to 99 % of the power."""
    k = int(rng.integers(2, 33))
    m = int(rng.integers(k, 129))
    gains = 10 ** (-rng.uniform(0, rng.uniform(0, 60), k) / 20)
    shared = rng.uniform(0, 0.99)
    own = (rng.normal(size=(m, k)) + 1j * rng.normal(size=(m, k))) / np.sqrt(2)
    common = (rng.normal(size=(m, 1)) + 1j * rng.normal(size=(m, 1))) / np.sqrt(2)
    h = (np.sqrt(1 - shared) * own + np.sqrt(shared) * common) * gains * 8000
    return np.clip(np.round(h.real), -32768, 32767) + 1j * np.clip(np.round(h.imag), -32768, 32767)


def main():
    if len(sys.argv) != 2:
        print("usage: test_dc_probe.py libmsv_model.so")
        print("0 passed, 1 failed")
        return 1
    try:
        model = Model(sys.argv[1])
        model.set_build(128, 32)
    except (OSError, ModelError) as error:
        print(f"ERROR: the model could not be loaded: {error}")
        print("0 passed, 1 failed")
        return 1
    rng = np.random.default_rng(SEED_TRIDIAGONAL_PROBE)
    passed = 0
    failures = []
    worst = {family: [0.0, 0.0] for family in FAMILIES}
    failing_t = []

    # Directed case
    d = np.array(GRADED_K14_DIAGONAL, dtype=np.uint32).view(np.float32)
    e = np.array(GRADED_K14_OFF, dtype=np.uint32).view(np.float32)
    residual, orthogonality = bounds(model, d, e)
    if residual < BOUND and orthogonality < BOUND:
        passed += 1
    else:
        failures.append(f"graded K=14 directed: residual {residual:.2e}, orthogonality {orthogonality:.2e}")
        failing_t.append((d, e))

    # Random T
    for index in range(MATRICES):
        k = int(rng.integers(2, 33))
        family = FAMILIES[index % 3]
        d, e = draw(rng, family, k)
        residual, orthogonality = bounds(model, d, e)
        worst[family] = [max(worst[family][0], residual), max(worst[family][1], orthogonality)]
        if residual < BOUND and orthogonality < BOUND:
            passed += 1
        else:
            failures.append(f"{family} T number {index} K={k}: residual {residual:.2e}, "
                            f"orthogonality {orthogonality:.2e}")
            failing_t.append((d, e))

    # The failing T against the listing, so that a miss is the listing's and not a model slip
    listing_mismatches = 0
    for failure in failing_t:
        if same_as_listing(model, *failure):
            passed += 1
        else:
            listing_mismatches += 1
            failures.append(f"model differs from the listing rendering on a failing T of K={len(failure[0])}")

    # Whole jobs on graded and correlated channels
    rng = np.random.default_rng(SEED_CHANNEL_PROBE)
    worst_channel = 0.0
    for index in range(CHANNELS):
        h = graded_channel(rng)
        k = h.shape[1]
        job = model.job(h, k, ITERS)
        b = gram_matrix(job["gram"], k)
        v = job["v"]
        residual = float(np.linalg.norm(b @ v - v * job["sigma"].astype(np.float64) ** 2) / np.linalg.norm(b))
        orthogonality = float(np.max(np.abs(v.conj().T @ v - np.eye(k))))
        if not (np.isfinite(residual) and np.isfinite(orthogonality)):
            residual = np.inf
        worst_channel = max(worst_channel, residual)
        if residual < BOUND and orthogonality < BOUND:
            passed += 1
        else:
            failures.append(f"graded channel {index} M={h.shape[0]} K={k}: residual {residual:.2e}, "
                            f"orthogonality {orthogonality:.2e}")

    print(f"iters = {ITERS}, {MATRICES} random T from K = 2 to 32 plus one directed T, bound {BOUND:.0e}")
    for family in FAMILIES:
        print(f"{family}: worst ||T Q_D - Q_D Λ||_F / ||T||_F {worst[family][0]:.2e}, "
              f"worst max |Q_D^T Q_D - I| {worst[family][1]:.2e}")
    more_iters = sum(1 for d, e in failing_t if max(bounds(model, d, e, iters=15)) < BOUND)
    print(f"{len(failing_t)} T over the bound, {listing_mismatches} of them differing from the listing rendering, "
          f"{more_iters} within the bound at iters = 15")
    print(f"{CHANNELS} graded channels: worst ||B V - V Λ||_F / ||B||_F {worst_channel:.2e}")
    for failure in failures[:LISTED]:
        print(f"FAIL {failure}")
    if len(failures) > LISTED:
        print(f"... and {len(failures) - LISTED} more")
    print(f"{passed} passed, {len(failures)} failed")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
