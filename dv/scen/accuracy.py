#!/usr/bin/env python3
"""Eigensolver accuracy of the bit-exact model against numpy.linalg.eigh.

Runs seeded jobs of every size, a fifth of them built to stop at the sweep
cap, and reports the worst eigenvalue
error relative to lambda_max, the worst max|V^T V - I| and the worst trace
drift against the requirements' targets.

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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--jobs", type=int, default=200)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    model = float_ref.Model(args.lib)
    rng = np.random.default_rng(args.seed)
    worst_eig = worst_orth = worst_drift = 0.0
    worst_drift_rel = 0.0
    capped = 0
    for n in range(args.jobs):
        # every fifth job is M = L without loading, which mostly ends at the cap
        at_cap = n % 5 == 4
        m = int(rng.integers(12, 17)) if at_cap else int(rng.integers(4, 17))
        l = m if at_cap else int(rng.integers(m, 33))
        sources = int(rng.integers(1, min(4, m - 1) + 1))
        job = scen.make_job(rng, n, m, l, 0, sources, 64, snr_db=rng.uniform(0, 40),
                            coherent=bool(rng.integers(0, 2)))
        load = 0 if at_cap else int(rng.choice([0, 0, 4, 8]))
        cfg = scen.cfg_image(20 if at_cap else 16, load)
        result = float_ref.eigh_of_model(model, cfg, job)
        if result["rec"]["flags"] & SWEEP_CAP:
            capped += 1
        w_float = result["w_float"]
        lam_max = np.max(np.abs(w_float))
        if lam_max == 0:
            continue
        eig_err = np.max(np.abs(result["w_model"] - w_float)) / lam_max
        v = result["v"]
        orth = np.max(np.abs(v.T @ v - np.eye(m)))
        drift = abs(np.trace(result["a_out"]) - np.trace(result["a_in"]))
        worst_eig = max(worst_eig, eig_err)
        worst_orth = max(worst_orth, orth)
        worst_drift = max(worst_drift, drift)
        worst_drift_rel = max(worst_drift_rel, drift / np.trace(result["a_in"]))

    ok = worst_eig <= EIG_TARGET and worst_orth <= ORTH_TARGET
    print(f"accuracy over {args.jobs} jobs, {capped} at the sweep cap")
    print(f"  worst eigenvalue error  {worst_eig:.3e} of lambda_max "
          f"(2^{np.log2(max(worst_eig, 1e-30)):.2f}), target 2^-13")
    print(f"  worst max|V^T V - I|    {worst_orth:.3e} "
          f"(2^{np.log2(max(worst_orth, 1e-30)):.2f}), target 2^-14")
    print(f"  worst trace drift       {worst_drift:.0f} LSB of A "
          f"({worst_drift_rel:.2e} of the trace), reported only")
    print("PASS" if ok else "FAIL")
    if capped == 0:
        print("note: no job reached the sweep cap")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
