#!/usr/bin/env python3
"""Float64 checks of the Householder stage results dumped by tb_hh."""
import re
import struct
import sys

import numpy as np

TOLERANCE = 1e-4
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")
MODEL_SUMMARY = re.compile(r"^hh model agreement: (\d+) passed, (\d+) failed")


def as_float(word):
    return struct.unpack("<f", struct.pack("<I", int(word, 16)))[0]


def read_jobs(path):
    jobs = []
    job = None
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "job":
            job = {"id": int(fields[1]), "k": int(fields[2]), "kind": int(fields[3]),
                   "b": {}, "d": {}, "e": {}, "w": {}}
        elif fields[0] == "b":
            job["b"][(int(fields[1]), int(fields[2]))] = complex(as_float(fields[3]),
                                                                 as_float(fields[4]))
        elif fields[0] in ("d", "e"):
            job[fields[0]][int(fields[1])] = (as_float(fields[2]), int(fields[2], 16) >> 31)
        elif fields[0] == "w":
            job["w"][int(fields[1])] = complex(as_float(fields[2]), as_float(fields[3]))
        elif fields[0] == "end":
            jobs.append(job)
    return jobs


def block(row):
    return row * (row + 3) // 2


def check_job(job, fail):
    k = job["k"]
    b = np.zeros((k, k), dtype=complex)
    for (r, c), value in job["b"].items():
        b[r, c] = value
        b[c, r] = np.conj(value)
    d = np.array([job["d"][n][0] for n in range(k)])
    e = np.array([job["e"][n][0] for n in range(k - 1)])
    t = np.diag(d) + np.diag(e, 1) + np.diag(e, -1)
    label = f"job {job['id']} K={k} kind {job['kind']}"

    # T real, finite, with a non-negative off-diagonal
    fail(np.all(np.isfinite(t)), f"{label}: T not finite")
    fail(all(job["e"][n][1] == 0 for n in range(k - 1)), f"{label}: negative off-diagonal")

    # Same spectrum
    scale = max(np.abs(np.linalg.eigvalsh(b)).max(), 0.0)
    spread = np.abs(np.sort(np.linalg.eigvalsh(t)) - np.sort(np.linalg.eigvalsh(b))).max()
    if scale == 0.0:
        fail(spread == 0.0, f"{label}: zero B gave eigenvalues {spread}")
    else:
        fail(spread <= TOLERANCE * scale, f"{label}: eigenvalue error {spread / scale:.3e}")

    # The stored reflectors and phases rebuild B = Q_T T Q_T^H
    words = job["w"]
    needed = [block(r) for r in range(k)]
    needed += [block(r) + 1 for r in range(k - 1)]
    needed += [block(r) + 2 + m for r in range(k) for m in range(r)]
    missing = [w for w in needed if w not in words]
    fail(not missing, f"{label}: reflector words missing {missing[:4]}")
    if missing:
        return
    q = np.diag([words[block(r)] for r in range(k)]).astype(complex)
    for step in range(k - 2, -1, -1):
        u = np.zeros(k, dtype=complex)
        for r in range(step + 1, k):
            u[r] = words[block(r) + 2 + step]
        beta = words[block(step) + 1].real
        q = q - beta * np.outer(u, np.conj(u) @ q)
    unitary = np.abs(q.conj().T @ q - np.eye(k)).max()
    fail(unitary <= TOLERANCE, f"{label}: Q_T not unitary, {unitary:.3e}")
    norm_b = np.linalg.norm(b)
    if norm_b > 0.0:
        residual = np.linalg.norm(q.conj().T @ b @ q - t) / norm_b
        fail(residual <= TOLERANCE, f"{label}: Q_T^H B Q_T - T residual {residual:.3e}")


def main():
    passed = 0
    failed = 0

    def fail(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print("FAIL", what)

    jobs = read_jobs(sys.argv[1])
    fail(len(jobs) > 0, "no jobs in the dump")
    for job in jobs:
        check_job(job, fail)
    print(f"hh numerics: {len(jobs)} jobs, {passed} passed, {failed} failed")

    # Fold in the simulation's own counts, the model agreement among them
    found = {"sim": None, "model": None}
    for line in open(sys.argv[2]):
        text = line.strip()
        if text.startswith("MODEL MISMATCH"):
            print(text)
        model = MODEL_SUMMARY.match(text)
        match = SUMMARY.match(text)
        if model:
            found["model"] = (int(model.group(1)), int(model.group(2)))
        elif match:
            found["sim"] = (int(match.group(1)), int(match.group(2)))
    for name, counts in found.items():
        if counts is None or counts[0] == 0:
            failed += 1
            print(f"FAIL simulation printed no {name} count")
        else:
            passed += counts[0]
            failed += counts[1]
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
