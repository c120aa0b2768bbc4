#!/usr/bin/env python3
"""Float64 unitary TLS-ESPRIT, the reference for the ESPRIT figures.

The covariance is the forward-backward averaged, spatially smoothed one of
float_ref, taken into the real form of ej_cov's unitary transform and element
order. Es holds the eigenvectors of the K largest eigenvalues, and the angles
are (2 / pi) atan of the real parts of the eigenvalues of the TLS solution
Psi = -E12 E22^-1, in ascending order.

    python3 dv/scen/esprit_ref.py --check
"""

import argparse
import sys

import numpy as np

import float_ref


def unitary_rows(m):
    """Q^H of ej_cov: pair i = (lo, hi) = (i, M - 1 - i) gives a cosine row
    2i and a sine row 2i + 1, and odd M ends with the center element."""
    q_h = np.zeros((m, m), dtype=complex)
    for i in range(m // 2):
        lo, hi = i, m - 1 - i
        q_h[2 * i, lo] = q_h[2 * i, hi] = 1 / np.sqrt(2)
        q_h[2 * i + 1, hi] = 1j / np.sqrt(2)
        q_h[2 * i + 1, lo] = -1j / np.sqrt(2)
    if m % 2:
        q_h[m - 1, m // 2] = 1
    return q_h


def selection(m):
    """K1 and K2, real (M - 1) x M, from the shift onto the last M - 1 elements."""
    shift = np.eye(m)[1:]
    w = unitary_rows(m - 1) @ shift @ unitary_rows(m).conj().T
    return 2 * w.real, 2 * w.imag


def steering(m, u):
    """Real steering vector Q^H a(u) of a centered subarray of M elements."""
    a = np.exp(1j * np.pi * (np.arange(m) - (m - 1) / 2) * u)
    return (unitary_rows(m) @ a).real


def real_covariance(cells, l, m):
    q_h = unitary_rows(m)
    return (q_h @ float_ref.smoothed_cov(cells, l, m) @ q_h.conj().T).real


def signal_subspace(c, k):
    w, v = np.linalg.eigh(c)
    return v[:, np.argsort(w)[::-1][:k]]


def tls(c, m, k):
    """G and the K smallest eigenvectors of G, split into E12 and E22."""
    k1, k2 = selection(m)
    es = signal_subspace(c, k)
    z = np.hstack([k1 @ es, k2 @ es])
    g = z.T @ z
    w, v = np.linalg.eigh(g)
    e = v[:, np.argsort(w)[:k]]
    return g, e[:k], e[k:]


def angles_of_covariance(c, m, k):
    if k == 0:
        return []
    _, e12, e22 = tls(c, m, k)
    psi = -np.linalg.solve(e22.T, e12.T).T
    omega = np.linalg.eig(psi)[0]
    return sorted((2 / np.pi) * np.arctan(omega.real))


def angles(cells, l, m, k):
    """Angles of a job from its snapshots (complex channel vectors)."""
    return angles_of_covariance(real_covariance(cells, l, m), m, k)


def exact_covariance(m, sources):
    d = np.array([steering(m, u) for u in sources]).T
    return d @ d.T


def check(rng):
    failures = []
    sines = np.concatenate((np.linspace(-1, 1, 257), rng.uniform(-1, 1, 64)))
    for m in range(4, 17):
        k1, k2 = selection(m)

        # invariance on exact steering vectors
        worst = 0.0
        for u in sines:
            d = steering(m, u)
            worst = max(worst, np.max(np.abs(np.cos(np.pi * u / 2) * (k2 @ d)
                                             - np.sin(np.pi * u / 2) * (k1 @ d))))
            if abs(u) < 1:
                worst = max(worst, np.max(np.abs(np.tan(np.pi * u / 2) * (k1 @ d) - k2 @ d))
                            / max(1.0, abs(np.tan(np.pi * u / 2))))
        if worst > 1e-12:
            failures.append(f"M {m}: invariance residual {worst:.2e}")

        # at most two non-zeros a row, each +-1 or +-sqrt 2
        for name, sel in (("K1", k1), ("K2", k2)):
            values = np.abs(sel[np.abs(sel) > 1e-12])
            rows = np.max(np.sum(np.abs(sel) > 1e-12, axis=1))
            odd = values[(np.abs(values - 1) > 1e-12) & (np.abs(values - np.sqrt(2)) > 1e-12)]
            if rows > 2 or odd.size:
                failures.append(f"M {m}: {name} has {rows} non-zeros in a row, values {odd}")

        # real covariance of the unitary transform equals the sum of y y^T
        l = min(32, m + int(rng.integers(0, 8)))
        cells = [rng.standard_normal(l) + 1j * rng.standard_normal(l) for _ in range(2)]
        q_h = unitary_rows(m)
        full = q_h @ float_ref.smoothed_cov(cells, l, m) @ q_h.conj().T
        direct = np.zeros((m, m))
        for cell in cells:
            for p in range(l - m + 1):
                y = q_h @ cell[p:p + m]
                direct += np.outer(y.real, y.real) + np.outer(y.imag, y.imag)
        if np.max(np.abs(full.imag)) > 1e-9 or np.max(np.abs(full.real - direct)) > 1e-9:
            failures.append(f"M {m}: unitary covariance is not the real sum of y y^H")

        # noise-free sources come back exactly
        for k in range(1, min(4, m - 1) + 1):
            truth = sorted(rng.uniform(-0.9, 0.9, k))
            if k > 1 and np.min(np.diff(truth)) < 0.1:
                truth = list(np.linspace(-0.8, 0.8, k))
            found = angles_of_covariance(exact_covariance(m, truth), m, k)
            error = np.max(np.abs(np.array(found) - truth))
            if error > 1e-8:
                failures.append(f"M {m} K {k}: angles {found} for {truth}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="invariance identity and exact-source recovery at M = 4 to 16")
    parser.add_argument("--m", type=int, default=16)
    parser.add_argument("--angles", type=float, nargs="*", default=[-0.05, 0.05])
    args = parser.parse_args()
    if args.check:
        failures = check(np.random.default_rng(7))
        for line in failures:
            print(line)
        print(f"invariance, selection rows, covariance and exact sources at M = 4 to 16: "
              f"{len(failures)} failures")
        print("FAIL" if failures else "PASS")
        return 1 if failures else 0
    found = angles_of_covariance(exact_covariance(args.m, args.angles), args.m, len(args.angles))
    print(" ".join(f"{u:+.6f}" for u in found))
    return 0


if __name__ == "__main__":
    sys.exit(main())
