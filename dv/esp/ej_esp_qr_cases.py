#!/usr/bin/env python3
"""Write the matrices of the ESPRIT QR testbench.

Each case is one line: a name, K and the 16 codes of H, row-major with a row
stride of 4 and zero outside the K x K block. Every matrix is scaled as the
pencil phase scales N, so that its largest entry lies in [2^18, 2^19].
"""

import argparse

import numpy as np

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
