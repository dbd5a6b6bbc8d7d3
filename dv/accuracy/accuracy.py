#!/usr/bin/env python3
"""Accuracy of the transaction model against a float64 SVD on the two cases of the requirements.

Channels are i.i.d. Rayleigh, CN(0, 1) per entry, at 0 dB SNR per link (unit
transmit power per user, unit noise power). Each channel is quantized to
int16 with 4096 counts per unit amplitude, so a real or imaginary part
clips only beyond 11 standard deviations. A clipped sample stops the run.
Rates and capacities are evaluated on the quantized channel for both the
model and the float64 reference, so the difference is the SVD alone.
"""

import argparse
import os
import sys
import time

# Small matrices only, and threaded BLAS is far slower on them here
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from msv_model_ctypes import Model, ModelError, gram_matrix  # noqa: E402

SEED_MASSIVE_MIMO = 1601
SEED_DMIMO = 3208
COUNTS_PER_UNIT = 4096.0
DRAWS = 200
ITERS = 10
RATE_TOLERANCE = 0.01
ORTHOGONALITY_BOUND = 1e-4
RESIDUAL_BOUND = 1e-4


def rayleigh_int16(rng, m, k):
    h = (rng.normal(size=(m, k)) + 1j * rng.normal(size=(m, k))) / np.sqrt(2.0)
    scaled = h * COUNTS_PER_UNIT
    re = np.round(scaled.real)
    im = np.round(scaled.imag)
    if np.any(np.abs(re) > 32767) or np.any(np.abs(im) > 32767):
        raise ModelError("a channel sample would clip in int16")
    return re + 1j * im


def achievable_rate(h, u, v):
    """Sum rate of individual user decoding with the post-processed SINR of U^H H V."""
    g = u.conj().T @ h @ v
    signal = np.abs(np.diag(g)) ** 2
    interference = np.sum(np.abs(g) ** 2, axis=1) - signal
    noise = np.sum(np.abs(u) ** 2, axis=0)
    return float(np.sum(np.log2(1.0 + signal / (interference + noise))))


def reduced_capacity(panels, reductions):
    """Capacity log2 det(I + G^H R^-1 G) after per-panel reduction z_p = U_p^H y_p.

    R is block diagonal with the blocks U_p^H U_p, so G^H R^-1 G is a sum over panels.
    """
    k = panels[0].shape[1]
    gram = np.eye(k, dtype=complex)
    for h, u in zip(panels, reductions):
        g = u.conj().T @ h
        gram += g.conj().T @ np.linalg.solve(u.conj().T @ u, g)
    sign, logdet = np.linalg.slogdet(gram)
    if sign.real <= 0:
        raise ModelError("reduced channel covariance is not positive definite")
    return float(logdet / np.log(2.0))


def vector_checks(job, k):
    """max |V^H V - I| and ||B V - V Λ||_F / ||B||_F with the model's own B and σ."""
    v = job["v"]
    b = gram_matrix(job["gram"], k)
    lam = job["sigma"].astype(np.float64) ** 2
    orthogonality = float(np.max(np.abs(v.conj().T @ v - np.eye(v.shape[1]))))
    residual = float(np.linalg.norm(b @ v - v * lam) / np.linalg.norm(b))
    return orthogonality, residual


def finite(job):
    return all(np.all(np.isfinite(job[name])) for name in ("sigma", "inv_sigma", "v", "u"))


def run_massive_mimo(model, draws, iters):
    rng = np.random.default_rng(SEED_MASSIVE_MIMO)
    m, k = 128, 16
    model_rates = []
    reference_rates = []
    worst = [0.0, 0.0]
    problems = []
    for draw in range(draws):
        h_int = rayleigh_int16(rng, m, k)
        h = h_int / COUNTS_PER_UNIT
        job = model.job(h_int, k, iters)
        if not finite(job):
            problems.append(f"massive MIMO draw {draw}: NaN or infinity in the results")
            continue
        # U from the int16 channel carries the 1/4096 scale of H in 1/σ, so it is already unit-norm
        u_ref, s_ref, vh_ref = np.linalg.svd(h, full_matrices=False)
        model_rates.append(achievable_rate(h, job["u"], job["v"]))
        reference_rates.append(achievable_rate(h, u_ref, vh_ref.conj().T))
        orthogonality, residual = vector_checks(job, k)
        worst = [max(worst[0], orthogonality), max(worst[1], residual)]
    return np.array(model_rates), np.array(reference_rates), worst, problems


def run_dmimo(model, draws, iters):
    rng = np.random.default_rng(SEED_DMIMO)
    panels, m, k, t = 8, 32, 32, 16
    model_capacity = []
    reference_capacity = []
    worst = [0.0, 0.0]
    problems = []
    for draw in range(draws):
        channels = []
        model_u = []
        reference_u = []
        for panel in range(panels):
            h_int = rayleigh_int16(rng, m, k)
            h = h_int / COUNTS_PER_UNIT
            job = model.job(h_int, t, iters)
            if not finite(job):
                problems.append(f"D-MIMO draw {draw} panel {panel}: NaN or infinity in the results")
                break
            channels.append(h)
            model_u.append(job["u"])
            reference_u.append(np.linalg.svd(h, full_matrices=False)[0][:, :t])
            orthogonality, residual = vector_checks(job, k)
            worst = [max(worst[0], orthogonality), max(worst[1], residual)]
        if len(channels) != panels:
            continue
        model_capacity.append(reduced_capacity(channels, model_u))
        reference_capacity.append(reduced_capacity(channels, reference_u))
    return np.array(model_capacity), np.array(reference_capacity), worst, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("library")
    parser.add_argument("--draws", type=int, default=DRAWS)
    parser.add_argument("--iters", type=int, default=ITERS)
    options = parser.parse_args()

    if options.draws != DRAWS:
        print(f"NOTE: {options.draws} draws per case instead of the {DRAWS} of the requirements")
    print(f"iters = {options.iters}, {COUNTS_PER_UNIT:.0f} int16 counts per unit amplitude")

    misses = []
    figures = []
    try:
        model = Model(options.library)
        model.set_build(128, 32)
        started = time.time()
        rates, rates_ref, worst_mimo, problems_mimo = run_massive_mimo(model, options.draws, options.iters)
        capacity, capacity_ref, worst_dmimo, problems_dmimo = run_dmimo(model, options.draws, options.iters)
        elapsed = time.time() - started
    except (OSError, ModelError) as error:
        print(f"ERROR: a case could not run: {error}")
        print("0 passed, 1 failed")
        return 1

    misses.extend(problems_mimo + problems_dmimo)
    cases = [
        ("achievable rate, K=16 M=128 (bit/s/Hz)", rates, rates_ref, options.draws),
        ("capacity after reduction, 8 panels M=32 K=32 T=16 (bit/s/Hz)", capacity, capacity_ref, options.draws),
    ]
    for name, value, reference, wanted in cases:
        if len(value) != wanted:
            misses.append(f"{name}: only {len(value)} of {wanted} draws ran")
            continue
        deviation = abs(value.mean() - reference.mean()) / reference.mean()
        worst_draw = float(np.max(np.abs(value - reference) / reference))
        ok = deviation <= RATE_TOLERANCE
        figures.append(ok)
        print(f"{name}: model {value.mean():.4f}, float64 {reference.mean():.4f}, "
              f"deviation {100 * deviation:.3f} % (target at most {100 * RATE_TOLERANCE:.0f} %), "
              f"worst draw {100 * worst_draw:.3f} % {'ok' if ok else 'MISS'}")
        if not ok:
            misses.append(f"{name}: deviation {100 * deviation:.3f} %")

    for name, worst in (("K=16 M=128", worst_mimo), ("M=32 K=32 T=16", worst_dmimo)):
        for label, value, bound in (("max |V^H V - I|", worst[0], ORTHOGONALITY_BOUND),
                                    ("||BV - VΛ||_F / ||B||_F", worst[1], RESIDUAL_BOUND)):
            ok = value < bound
            figures.append(ok)
            print(f"{label}, {name}, worst of all jobs: {value:.3e} (target below {bound:.0e}) "
                  f"{'ok' if ok else 'MISS'}")
            if not ok:
                misses.append(f"{label}, {name}: {value:.3e}")

    print(f"run time {elapsed:.1f} s")
    if misses:
        print("Misses:")
        for miss in misses:
            print(f"  {miss}")
    failed = sum(1 for ok in figures if not ok) + len(problems_mimo + problems_dmimo)
    failed += sum(1 for _, value, _, wanted in cases if len(value) != wanted)
    passed = sum(1 for ok in figures if ok)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
