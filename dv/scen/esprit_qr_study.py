#!/usr/bin/env python3
"""QR step counts of the ESPRIT eigenvalue iteration, float64 model of the rule.

N is formed from the rotated pencil of the K smallest eigenvectors of G and
scaled so that its largest element lies in [2^18, 2^19) units. The iteration
is the Givens Hessenberg reduction and shifted QR of ej_esp with the
exceptional shift and the deflation threshold in those units. Each scenario
reports the distribution of QR steps without a cap, how often a cap would be
reached, the pencil index and the angle error against the numpy eigenvalues
of esprit_ref.

    python3 dv/scen/esprit_qr_study.py --trials 2000
"""

import argparse
import itertools
import sys

import numpy as np

import esprit_ref
import gen_scenarios as scen
import resolution

UNCAPPED = 200
TOP = 1 << 18


def givens(x, y):
    """cos and sin of the rotation that zeroes y and keeps the sign of x."""
    angle = np.arctan2(y, x) if x >= 0 else np.arctan2(-y, -x)
    return np.cos(angle), np.sin(angle)


def rotate_rows(h, i, j, c, s, columns, units):
    top, bottom = h[i, columns].copy(), h[j, columns].copy()
    h[i, columns] = units(c * top + s * bottom)
    h[j, columns] = units(c * bottom - s * top)


def rotate_columns(h, i, j, c, s, rows, units):
    left, right = h[rows, i].copy(), h[rows, j].copy()
    h[rows, i] = units(c * left + s * right)
    h[rows, j] = units(c * right - s * left)


def hessenberg(h, units):
    k = h.shape[0]
    everything = slice(0, k)
    for col in range(k - 2):
        for r in range(k - 1, col + 1, -1):
            c, s = givens(h[r - 1, col], h[r, col])
            rotate_rows(h, r - 1, r, c, s, everything, units)
            h[r, col] = 0.0
            rotate_columns(h, r - 1, r, c, s, everything, units)


def qr_eigenvalues(h, threshold, cap, units):
    """Eigenvalue estimates, QR steps and the cap flag of the finite rule."""
    h = units(h)
    if h.shape[0] >= 3:
        hessenberg(h, units)
    out = []
    hi = h.shape[0] - 1
    steps = 0
    exceptional = False
    while True:
        if hi == 0:
            out.append(h[0, 0])
            return out, steps, False
        lo = hi
        while lo > 0 and abs(h[lo, lo - 1]) > threshold:
            lo -= 1
        if lo == hi:
            out.append(h[hi, hi])
            hi -= 1
            exceptional = False
            continue
        if hi - lo == 1:
            a, b, c, d = h[lo, lo], h[lo, hi], h[hi, lo], h[hi, hi]
            if (a - d) ** 2 + 4 * b * c < 0:
                # complex pair, one angle from the real part
                out.append((a + d) / 2)
                hi -= 2
                exceptional = False
                if hi < 0:
                    return out, steps, False
                continue
        if steps == cap:
            return out + list(np.diag(h)[:hi + 1]), steps, True

        shift = h[hi, hi] + (abs(h[hi, hi - 1]) if exceptional else 0.0)
        before = abs(h[hi, hi - 1])
        block = slice(lo, hi + 1)
        for j in range(lo, hi + 1):
            h[j, j] -= shift
        rotations = []
        for j in range(lo, hi):
            c, s = givens(h[j, j], h[j + 1, j])
            rotate_rows(h, j, j + 1, c, s, block, units)
            h[j + 1, j] = 0.0
            rotations.append((j, c, s))
        for j, c, s in rotations:
            rotate_columns(h, j, j + 1, c, s, block, units)
        for j in range(lo, hi + 1):
            h[j, j] += shift
        steps += 1
        exceptional = 2 * abs(h[hi, hi - 1]) > before


def pencil(e12, e22):
    """The rotated pencil with the largest |det E22'|, ties to the smaller index."""
    k = e12.shape[0]
    best = None
    for index in range(k + 1):
        phi = index * np.pi / (k + 1)
        if phi > np.pi / 2:
            phi -= np.pi
        top = e12 * np.cos(phi) + e22 * np.sin(phi)
        bottom = e22 * np.cos(phi) - e12 * np.sin(phi)
        det = np.linalg.det(bottom)
        if best is None or abs(det) > abs(best[0]):
            best = (det, phi, index, top, bottom)
    return best


def adjugate(x):
    k = x.shape[0]
    adj = np.zeros_like(x)
    for i, j in itertools.product(range(k), repeat=2):
        minor = np.delete(np.delete(x, i, axis=0), j, axis=1)
        adj[j, i] = (-1) ** (i + j) * np.linalg.det(minor)
    return adj


def wrap(u):
    return (u + 1) % 2 - 1


def finite_rule(c, m, k, threshold=8.0, cap=UNCAPPED, rounding=False):
    """Angles of the finite-step rule for one covariance, ascending."""
    g, e12, e22 = esprit_ref.tls(c, m, k)
    if k == 1:
        return {"angles": [np.arctan2(2 * g[0, 1], g[0, 0] - g[1, 1]) / np.pi], "steps": 0,
                "capped": False, "index": 0}
    det, phi, index, top, bottom = pencil(e12, e22)
    n = -top @ adjugate(bottom)
    largest = np.max(np.abs(n))
    scale = 2.0 ** (18 - np.floor(np.log2(largest))) if largest > 0 else 1.0
    units = np.round if rounding else np.copy
    values, steps, capped = qr_eigenvalues(n * scale, threshold, cap, units)
    sign = -1.0 if det < 0 else 1.0
    found = [wrap((2 / np.pi) * (np.arctan2(sign * nu, abs(det) * scale) + phi))
             for nu in values]
    return {"angles": sorted(found), "steps": steps, "capped": capped, "index": index}


def circular_errors(found, reference):
    """Errors of the best one-to-one match, or None if the counts differ."""
    if len(found) != len(reference):
        return None
    best = None
    for order in itertools.permutations(found):
        errors = [wrap(a - b) for a, b in zip(order, reference)]
        if best is None or sum(e * e for e in errors) < sum(e * e for e in best):
            best = errors
    return best


def quantized_cells(rng, truth, cells, snr_db):
    powers = [0.0] * len(truth)
    if cells == 1:
        xs = [scen.snapshot(rng, truth, powers, snr_db, 16000.0)]
    else:
        xs = scen.cell_snapshots(rng, truth, powers, snr_db, 16000.0, cells)
    return [re + 1j * im for re, im in (scen.quantize(x) for x in xs)]


def resolution_set(count, seed, cells, snr_db):
    jobs, truths = resolution.trials(count, seed, 2, cells, snr_db)
    return [[re + 1j * im for re, im in scen.job_cells(job)] for job in jobs], truths


def spread_set(count, seed, k, cells, snr_db):
    rng = np.random.default_rng(seed)
    sets, truths = [], []
    for _ in range(count):
        truth = scen.grid_angles(rng, resolution.START, resolution.STEP, resolution.COUNT, k,
                                 separation=0.15)
        sets.append(quantized_cells(rng, truth, cells, snr_db))
        truths.append(truth)
    return sets, truths


def fixed_set(count, seed, truth, cells, snr_db):
    rng = np.random.default_rng(seed)
    return [quantized_cells(rng, truth, cells, snr_db) for _ in range(count)], [truth] * count


def scenarios(trials, endfire_trials):
    """(name, K, covariances, true angles) of every scenario, L = 32 and M = 16."""
    def covs(name, k, drawn):
        sets, truths = drawn
        return name, k, [esprit_ref.real_covariance(cells, 32, 16) for cells in sets], truths

    def exact(name, truth):
        return name, len(truth), [esprit_ref.exact_covariance(16, truth)], [truth]

    out = [covs("K 2, 0.1 apart, 20 dB, N 1", 2, resolution_set(trials, 11, 1, 20.0)),
           covs("K 2, 0.1 apart, 40 dB, N 8", 2, resolution_set(trials, 12, 8, 40.0))]
    for k in (3, 4):
        out.append(covs(f"K {k}, 0.15 apart, 20 dB, N 1", k,
                        spread_set(trials, 10 + 3 * k, k, 1, 20.0)))
        out.append(covs(f"K {k}, 0.15 apart, 40 dB, N 8", k,
                        spread_set(trials, 11 + 3 * k, k, 8, 40.0)))
    out.append(exact("K 2, +-0.2, exact", [-0.2, 0.2]))
    out.append(covs("K 2, +-0.2, no noise, N 1", 2,
                    fixed_set(endfire_trials, 21, [-0.2, 0.2], 1, None)))
    others = {2: [0.3], 3: [-0.4, 0.3], 4: [-0.75, -0.4, 0.3]}
    for k in (2, 3, 4):
        for edge, label in ((1.0, "1"), (1.0 - 2.0 ** -15, "1 - 2^-15")):
            truth = others[k] + [edge]
            out.append(exact(f"K {k}, {label} beside 0.3, exact", truth))
            out.append(covs(f"K {k}, {label} beside 0.3, 20 dB, N 1", k,
                            fixed_set(endfire_trials, 30 + k, truth, 1, 20.0)))
    return out


def study(name, k, covariances, truths, threshold, cap, rounding):
    steps, indices, squares = [], [0] * (k + 1), []
    unmatched = worst = truth_worst = 0
    for c, truth in zip(covariances, truths):
        rule = finite_rule(c, 16, k, threshold, rounding=rounding)
        reference = esprit_ref.angles_of_covariance(c, 16, k)
        steps.append(rule["steps"])
        indices[rule["index"]] += 1
        errors = circular_errors(rule["angles"], reference)
        if errors is None:
            unmatched += 1
        else:
            squares += [e * e for e in errors]
            worst = max(worst, max(abs(e) for e in errors))
        errors = circular_errors(rule["angles"], truth)
        truth_worst = max(truth_worst, max(abs(e) for e in errors) if errors else 2.0)
    steps = np.array(steps)
    return {"name": name, "trials": len(covariances), "max": int(steps.max()),
            "p999": float(np.percentile(steps, 99.9)), "p99": float(np.percentile(steps, 99)),
            "mean": float(steps.mean()), "over": int(np.sum(steps > cap)),
            "never": int(np.sum(steps >= UNCAPPED)), "indices": indices,
            "unmatched": unmatched, "rms": float(np.sqrt(np.mean(squares))) if squares else 0.0,
            "worst": worst, "truth": truth_worst}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--endfire-trials", type=int, default=200)
    parser.add_argument("--cap", type=int, default=16, help="cap whose reach is counted")
    parser.add_argument("--threshold", type=float, default=8.0,
                        help="deflation threshold in units of the scaled N")
    parser.add_argument("--round", action="store_true",
                        help="round the working matrix to whole units after every rotation")
    args = parser.parse_args()

    rows = [study(name, k, covs, truths, args.threshold, args.cap, args.round)
            for name, k, covs, truths in scenarios(args.trials, args.endfire_trials)]
    rounded = ", rounded to units" if args.round else ""
    print(f"QR steps of the finite rule, threshold {args.threshold:g} units{rounded}, "
          f"L = 32, M = 16, no cap; angle error against numpy eig and the truth")
    print(f"{'scenario':36s} {'trials':>6s} {'max':>4s} {'99.9%':>6s} {'99%':>5s} {'mean':>5s} "
          f"{'>' + str(args.cap):>4s} {'pencil index':16s} {'pair':>4s} {'RMS':>9s} {'worst':>9s} "
          f"{'truth':>9s}")
    for r in rows:
        pencils = "/".join(str(n) for n in r["indices"])
        print(f"{r['name']:36s} {r['trials']:6d} {r['max']:4d} {r['p999']:6.1f} {r['p99']:5.1f} "
              f"{r['mean']:5.2f} {r['over']:4d} {pencils:16s} {r['unmatched']:4d} "
              f"{r['rms']:9.2e} {r['worst']:9.2e} {r['truth']:9.2e}")

    # cap: no trial of the K = 2 resolution sets may reach it
    needed = max(r["max"] for r in rows[:2])
    never = sum(r["never"] for r in rows)
    print(f"most QR steps in the K = 2 resolution sets: {needed}")
    if never:
        print(f"{never} trials did not converge within {UNCAPPED} steps")
    print("FAIL" if never else "PASS")
    return 1 if never else 0


if __name__ == "__main__":
    sys.exit(main())
