#!/usr/bin/env python3
"""Eigensolver accuracy of the bit-exact model against numpy.linalg.eigh.

Runs seeded jobs of every size, a fifth of them with M = L and no loading,
the slowest family to converge (none has reached the sweep cap), and reports
the worst and median eigenvalue error relative to lambda_max and the worst
and median max|V^T V - I| against the requirements' targets, and the worst
trace drift. The Jacobi cluster testbench runs the same
matrices on the RTL (make test-jac-accuracy).

    python3 dv/scen/accuracy.py --lib build/model/libejmodel.so --jobs 200
"""

import argparse
import sys

import numpy as np

import float_ref
import gen_scenarios as scen

EIG_TARGET = 2.0 ** -13
ORTH_TARGET = 2.0 ** -14
SWEEP_CAP = 1


def seeded_jobs(model, jobs, seed):
    """Yields the threshold register and the model's eigensolver run of each job."""
    rng = np.random.default_rng(seed)
    for n in range(jobs):
        # every fifth job is M = L without loading, the slowest to converge
        at_cap = n % 5 == 4
        m = int(rng.integers(12, 17)) if at_cap else int(rng.integers(4, 17))
        l = m if at_cap else int(rng.integers(m, 33))
        sources = int(rng.integers(1, min(4, m - 1) + 1))
        job = scen.make_job(rng, n, m, l, 0, sources, 64, snr_db=rng.uniform(0, 40),
                            coherent=bool(rng.integers(0, 2)))
        load = 0 if at_cap else int(rng.choice([0, 0, 4, 8]))
        thresh = 20 if at_cap else 16
        cfg = scen.cfg_image(thresh, load)
        yield thresh, float_ref.eigh_of_model(model, cfg, job)


def errors(w_float, w_found, v):
    """Eigenvalue error relative to lambda_max and max|V^T V - I|, or None for a zero matrix."""
    lam_max = np.max(np.abs(w_float))
    if lam_max == 0:
        return None
    eig_err = np.max(np.abs(w_found - w_float)) / lam_max
    orth = np.max(np.abs(v.T @ v - np.eye(v.shape[0])))
    return eig_err, orth


def log2(value):
    return np.log2(max(value, 1e-30))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--jobs", type=int, default=200)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    model = float_ref.Model(args.lib)
    eig_errs = []
    orths = []
    worst_drift = 0.0
    worst_drift_rel = 0.0
    capped = 0
    for _, result in seeded_jobs(model, args.jobs, args.seed):
        if result["rec"]["flags"] & SWEEP_CAP:
            capped += 1
        found = errors(result["w_float"], result["w_model"], result["v"])
        if found is None:
            continue
        eig_errs.append(found[0])
        orths.append(found[1])
        drift = abs(np.trace(result["a_out"]) - np.trace(result["a_in"]))
        worst_drift = max(worst_drift, drift)
        worst_drift_rel = max(worst_drift_rel, drift / np.trace(result["a_in"]))

    worst_eig = max(eig_errs)
    worst_orth = max(orths)
    ok = worst_eig <= EIG_TARGET and worst_orth <= ORTH_TARGET
    print(f"accuracy over {args.jobs} jobs, {capped} at the sweep cap")
    print(f"  eigenvalue error  worst {worst_eig:.3e} (2^{log2(worst_eig):.2f}), "
          f"median 2^{log2(np.median(eig_errs)):.2f} of lambda_max, target 2^-13")
    print(f"  max|V^T V - I|    worst {worst_orth:.3e} (2^{log2(worst_orth):.2f}), "
          f"median 2^{log2(np.median(orths)):.2f}, target 2^-14")
    print(f"  worst trace drift {worst_drift:.0f} LSB of A "
          f"({worst_drift_rel:.2e} of the trace), reported only")
    print("PASS" if ok else "FAIL")
    if capped == 0:
        print("note: no job reached the sweep cap")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
