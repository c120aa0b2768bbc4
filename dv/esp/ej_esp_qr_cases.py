#!/usr/bin/env python3
"""Write the matrices of the ESPRIT QR testbench.

Each case is one line: a name, K and the 16 codes of H, row-major with a row
stride of 4 and zero outside the K x K block. Every matrix is scaled as the
pencil phase scales N, so that its largest entry lies in [2^18, 2^19]. The
real pencils take E12 and E22 from the float64 TLS-ESPRIT reference and the
rotation of the pencil with the largest |det E22'|.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scen"))

import esprit_ref  # noqa: E402

LOW = 1 << 18
HIGH = 1 << 19


def scaled(n, rng, top=None):
    """Round n to codes whose largest magnitude lies in [2^18, 2^19]."""
    n = np.asarray(n, dtype=float)
    peak = np.max(np.abs(n))
    if top is None:
        top = rng.uniform(LOW, HIGH)
    h = np.rint(n * (top / peak)).astype(np.int64)
    return np.clip(h, -HIGH, HIGH)


def conjugated(rng, k, block):
    """T block T^-1 for a random, well conditioned T."""
    while True:
        t = rng.standard_normal((k, k))
        if np.linalg.cond(t) < 12:
            return t @ block @ np.linalg.inv(t)


def pencil(rng, angles, phi=0.0):
    """N = d Psi' for sources at the angles u, rotated by phi."""
    nu = np.tan(np.pi * np.asarray(angles) / 2 - phi)
    return rng.uniform(0.2, 1.0) * conjugated(rng, len(angles), np.diag(nu))


def real_pencil(rng, m, sources, snr_db=None, l=32, snapshots=1):
    """N = -E12' adj(E22') of a covariance, scaled by a power of two as H is."""
    k = len(sources)
    if snr_db is None:
        c = esprit_ref.exact_covariance(m, sources)
    else:
        sigma = 10 ** (-snr_db / 20)
        cells = []
        for _ in range(snapshots):
            x = np.zeros(l, dtype=complex)
            for u in sources:
                x += np.exp(2j * np.pi * rng.random()) * np.exp(1j * np.pi * np.arange(l) * u)
            x += sigma * (rng.standard_normal(l) + 1j * rng.standard_normal(l)) / np.sqrt(2)
            cells.append(x)
        c = esprit_ref.real_covariance(cells, l, m)
    _, e12, e22 = esprit_ref.tls(c, m, k)
    best = None
    for index in range(k + 1):
        phi = index * np.pi / (k + 1)
        if phi > np.pi / 2:
            phi -= np.pi
        e22r = e22 * np.cos(phi) - e12 * np.sin(phi)
        e12r = e12 * np.cos(phi) + e22 * np.sin(phi)
        d = np.linalg.det(e22r)
        if best is None or abs(d) > abs(best[0]):
            best = (d, e12r, e22r)
    d, e12r, e22r = best
    n = -e12r @ (d * np.linalg.inv(e22r))
    q = 18 - int(np.floor(np.log2(np.max(np.abs(n)))))
    return np.clip(np.rint(n * 2.0 ** q), -HIGH, HIGH).astype(np.int64)


def first_rotation(k, x, y, rest):
    """A matrix whose first Givens rotation acts on (x, y)."""
    h = np.array(rest, dtype=np.int64).reshape(k, k)
    if k == 2:
        # the first step works on the shifted column (h00 - h11, h10), and b c >= 0
        # keeps the eigenvalues real
        h[0, 0] = h[1, 1] + x
        h[1, 0] = y
        h[0, 1] = abs(h[0, 1]) * (-1 if y < 0 else 1)
    else:
        h[k - 2, 0] = x
        h[k - 1, 0] = y
    return h


def cases(rng, random_count, pencil_count):
    out = []

    # random entries
    for k in (2, 3, 4):
        for i in range(random_count):
            out.append((f"random_k{k}_{i}", k, scaled(rng.uniform(-1, 1, (k, k)), rng)))

    # pencils of sources at known angles, each rotation of the table
    for k in (2, 3, 4):
        phis = [m * np.pi / (k + 1) for m in range(k + 1)]
        phis = [p - np.pi if p > np.pi / 2 else p for p in phis]
        for i in range(pencil_count):
            angles = np.sort(rng.uniform(-0.95, 0.95, k))
            phi = phis[i % len(phis)]
            out.append((f"pencil_k{k}_{i}", k, scaled(pencil(rng, angles, phi), rng)))
        for i, gap in enumerate((0.1, 0.05, 0.02)):
            angles = np.linspace(-gap * (k - 1) / 2, gap * (k - 1) / 2, k) + rng.uniform(-0.3, 0.3)
            out.append((f"close_k{k}_{i}", k, scaled(pencil(rng, angles), rng)))

    # real pencils: noise-free sources, end-fire, and the resolution case at 20 and 40 dB
    for k in (2, 3, 4):
        for i in range(12):
            m = int(rng.integers(max(k + 2, 6), 17))
            sources = np.sort(rng.uniform(-0.9, 0.9, k))
            out.append((f"exact_k{k}_m{m}_{i}", k, real_pencil(rng, m, sources)))
        for edge in (1.0, 1.0 - 2.0 ** -15, -1.0):
            sources = np.linspace(-0.5, 0.3, k - 1).tolist() + [edge]
            out.append((f"endfire_k{k}_{edge:+.5f}", k, real_pencil(rng, 16, sources)))
        for i in range(8):
            centre = rng.uniform(-0.6, 0.6)
            sources = centre + 0.1 * (np.arange(k) - (k - 1) / 2)
            out.append((f"snr20_k{k}_{i}", k, real_pencil(rng, 16, sources, 20)))
            out.append((f"snr40_n8_k{k}_{i}", k, real_pencil(rng, 16, sources, 40, snapshots=8)))
    out.append(("equal_pencil", 2, real_pencil(rng, 16, [-0.2, 0.2])))

    # noise-free equal-power pair at +-0.2, zero diagonal
    out.append(("equal_pair", 2, scaled([[0, 0.3127], [0.2759, 0]], rng, HIGH)))
    out.append(("equal_pair_neg", 2, scaled([[0, -0.2759], [-0.3127, 0]], rng, LOW)))
    out.append(("swap_symmetric", 2, scaled([[0, 1], [1, 0]], rng)))

    # complex pairs
    for i in range(4):
        a, b = rng.uniform(-1, 1), rng.uniform(0.3, 1)
        out.append((f"complex_k2_{i}", 2, scaled([[a, b], [-b * rng.uniform(0.5, 2), a]], rng)))
    for k in (3, 4):
        for i in range(3):
            block = np.diag(rng.uniform(-1, 1, k))
            a, b = rng.uniform(-1, 1), rng.uniform(0.2, 1)
            block[0:2, 0:2] = [[a, b], [-b, a]]
            out.append((f"complex_k{k}_{i}", k, scaled(conjugated(rng, k, block), rng)))
    block = np.array([[0.3, 0.8, 0, 0], [-0.8, 0.3, 0, 0], [0, 0, -0.2, 0.9], [0, 0, -0.9, -0.2]])
    out.append(("complex_two_k4", 4, scaled(conjugated(rng, 4, block), rng)))

    # equal eigenvalues
    for k in (2, 3, 4):
        lam = rng.uniform(-1, 1)
        diag = np.full(k, lam)
        diag[-1] = rng.uniform(-1, 1) if k > 2 else lam
        out.append((f"equal_k{k}", k, scaled(conjugated(rng, k, np.diag(diag)), rng)))
        jordan = np.diag(np.full(k, lam)) + np.diag(np.full(k - 1, 0.5), 1)
        out.append((f"jordan_k{k}", k, scaled(conjugated(rng, k, jordan), rng)))
        out.append((f"scalar_k{k}", k, scaled(np.eye(k) * lam, rng)))

    # givens angles near 0, 45, 90 and -90 degrees and on the split at 45
    targets = [
        ("deg0", 300000, 9), ("deg0_neg", 300000, -9), ("deg0_small", 300000, 40),
        ("deg45", 200000, -200013), ("deg45_tie", 200000, -200000), ("deg45_low", 200000, -199990),
        ("degm45_tie", 200000, 200000), ("degm45", 200000, 200013),
        ("deg90", 3, -300000), ("deg90_zero", 0, -300000), ("deg90_neg", -3, 300000),
        ("degm90", 3, 300000), ("degm90_zero", 0, 300000), ("degm90_neg", -3, -300000),
        ("deg180", -300000, 9), ("deg180_neg", -300000, -9),
    ]
    for k in (2, 3, 4):
        for name, x, y in targets:
            rest = rng.integers(-150000, 150000, k * k)
            out.append((f"{name}_k{k}", k, first_rotation(k, x, y, rest)))
    for k in (3, 4):
        for name, x, y in (("ident", 250000, 0), ("ident_neg", -250000, 0), ("unit", 250000, 1),
                           ("quarter", 0, 250000)):
            rest = rng.integers(-150000, 150000, k * k)
            out.append((f"hess_{name}_k{k}", k, first_rotation(k, x, y, rest)))

    # slow convergence of two close eigenvalues
    for i, (b, c) in enumerate(((1 << 18, 16), (1 << 19, 12), (400000, 40), (-(1 << 18), -20))):
        a = int(rng.integers(-100000, 100000))
        out.append((f"slow_k2_{i}", 2, np.array([[a, b], [c, a]])))

    # two complex pairs never split into real blocks, so the step cap ends the iteration
    for i in range(3):
        block = np.zeros((4, 4))
        for j in (0, 2):
            a, b = rng.uniform(-1, 1), rng.uniform(0.3, 1)
            block[j:j + 2, j:j + 2] = [[a, b], [-b, a]]
        out.append((f"cap_k4_{i}", 4, scaled(conjugated(rng, 4, block), rng)))

    # the extremes of the scaled range
    for k in (2, 3, 4):
        h = rng.integers(-LOW, LOW, (k, k))
        h[0, k - 1] = -HIGH
        h[k - 1, 0] = HIGH
        out.append((f"extreme_k{k}", k, h))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=150)
    parser.add_argument("--pencils", type=int, default=60)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    with open(args.out, "w") as f:
        for name, k, h in cases(rng, args.random, args.pencils):
            h = np.asarray(h, dtype=np.int64)
            full = np.zeros((4, 4), dtype=np.int64)
            full[:k, :k] = h
            assert np.max(np.abs(full)) <= HIGH, name
            f.write(f"{name} {k} " + " ".join(str(v) for v in full.flatten()) + "\n")


if __name__ == "__main__":
    main()
