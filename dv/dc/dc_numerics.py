#!/usr/bin/env python3
"""Float64 accuracy checks of the model's D&C stage against numpy.linalg.eigh."""
import ctypes
import sys

import numpy as np

KMAX = 32


def load(path):
    lib = ctypes.CDLL(path)
    u32p = ctypes.POINTER(ctypes.c_uint32)
    lib.msv_model_stage_dc.argtypes = [ctypes.c_int, ctypes.c_int, u32p, u32p, u32p, u32p,
                                       ctypes.POINTER(ctypes.c_int)]
    return lib


def f2u(x):
    return np.asarray(x, dtype=np.float32).view(np.uint32)


def u2f(x):
    return np.asarray(x, dtype=np.uint32).view(np.float32).astype(np.float64)


def run(lib, d, e, iters):
    k = len(d)
    d32 = np.zeros(KMAX, np.uint32)
    e32 = np.zeros(KMAX, np.uint32)
    d32[:k] = f2u(d)
    e32[:k - 1] = f2u(e)
    lam = np.zeros(KMAX, np.uint32)
    qd = np.zeros(KMAX * KMAX, np.uint32)
    nd = ctypes.c_int(0)
    p = ctypes.POINTER(ctypes.c_uint32)
    status = lib.msv_model_stage_dc(k, iters, d32.ctypes.data_as(p), e32.ctypes.data_as(p),
                                    lam.ctypes.data_as(p), qd.ctypes.data_as(p), ctypes.byref(nd))
    if status != 0:
        raise RuntimeError(f"msv_model_stage_dc returned {status} for k={k}")
    return lam[:k], qd[:k * k].reshape(k, k), nd.value


def metrics(d, e, lam_bits, qd_bits):
    k = len(d)
    d64 = np.asarray(np.float32(d), np.float64)
    e64 = np.asarray(np.float32(e), np.float64)
    t = np.diag(d64) + np.diag(e64, 1) + np.diag(e64, -1)
    lam = u2f(lam_bits)[:k]
    q = u2f(qd_bits)[:k, :k]
    ref = np.linalg.eigvalsh(t)
    scale = max(np.max(np.abs(ref)), 1e-30)
    norm_t = max(np.linalg.norm(t), 1e-30)
    eig_err = np.max(np.abs(np.sort(lam) - ref)) / scale
    orth = np.max(np.abs(q.T @ q - np.eye(k)))
    resid = np.linalg.norm(t @ q - q * lam) / norm_t
    finite = np.all(np.isfinite(u2f(lam_bits))) and np.all(np.isfinite(u2f(qd_bits)))
    return eig_err, orth, resid, finite


def cases(rng):
    for k in range(1, KMAX + 1):
        for _ in range(6):
            yield f"random k={k}", rng.normal(size=k) * 100, np.abs(rng.normal(size=k - 1)) * 100
    for k in (4, 9, 16, 32):
        yield f"zero k={k}", np.zeros(k), np.zeros(k - 1)
        yield f"diagonal k={k}", rng.normal(size=k), np.zeros(k - 1)
        yield f"equal diag k={k}", np.full(k, 3.0), np.ones(k - 1)
        yield f"equal blocks k={k}", np.full(k, 2.0), np.tile([1.0, 0.0], k)[:k - 1]
        yield f"identity k={k}", np.ones(k), np.zeros(k - 1)
        yield f"close k={k}", 5.0 + 1e-6 * rng.normal(size=k), 1e-3 * np.abs(rng.normal(size=k - 1))
        yield f"graded k={k}", 10.0 ** rng.uniform(-3, 3, size=k), 10.0 ** rng.uniform(-3, 3, size=k - 1)
        g = rng.normal(size=(3 * k, k)) + 1j * rng.normal(size=(3 * k, k))
        b = g.conj().T @ g
        yield f"gram entries k={k}", np.diag(b).real, np.abs(np.diag(b, 1))

def main():
    lib = load(sys.argv[1])
    iters = int(sys.argv[2]) if len(sys.argv) > 2 else 10
    rng = np.random.default_rng(20261220)
    passed = failed = 0
    worst = [0.0, 0.0, 0.0]
    for name, d, e in cases(rng):
        lam, qd, nd = run(lib, d, e, iters)
        eig_err, orth, resid, finite = metrics(d, e, lam, qd)
        worst = [max(worst[0], eig_err), max(worst[1], orth), max(worst[2], resid)]
        ok = finite and eig_err < 1e-4 and orth < 1e-4 and resid < 1e-4
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {name}: eig {eig_err:.2e} orth {orth:.2e} resid {resid:.2e} finite {finite} ndefl {nd}")
    print(f"worst eig {worst[0]:.2e} orth {worst[1]:.2e} resid {worst[2]:.2e}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
