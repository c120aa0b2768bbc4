#!/usr/bin/env python3
"""Two-source resolution of TLS-ESPRIT jobs against a float64 unitary TLS-ESPRIT.

The trials are those of resolution.py (two uncorrelated, equal-power sources
0.1 apart at 20 dB, L = 32, M = 16, 500 seeded trials) with METHOD 1 in the
descriptor and the grid fields zero, because TLS-ESPRIT reads none of them.
The found rule and the RMS rule are those of resolution.py. Angles come in
ascending order, so any two reported angles may serve the two sources, and a
record with FEWER_PEAKS holds K - 1 angles. The float64 reference runs with
K = 2 on the same snapshots, also for --k 0.

    python3 dv/scen/resolution_esprit.py --lib build/model/libejmodel.so --trials 500 \\
        --sim build/top/Vtb_top --out build/top/resolution_esprit
    python3 dv/scen/resolution_esprit.py --float-only --trials 500
"""

import argparse
import itertools
import sys

import numpy as np

import esprit_ref
import float_ref
import gen_scenarios as scen
import resolution

METHOD_ESPRIT = 1
FEWER_PEAKS = 1 << 1


def esprit_jobs(count, seed, k):
    jobs, truths = resolution.trials(count, seed, k)
    for job in jobs:
        # byte 15 of the descriptor: CALSET in bits 1:0, METHOD in bits 5:4
        job["calset"] = job["calset"] | METHOD_ESPRIT << 4
        job["start"] = job["step"] = job["count"] = 0
    return jobs, truths


def reported(rec):
    """The angles that a record holds."""
    if rec["code"] != 0:
        return []
    count = rec["k"] - 1 if rec["flags"] & FEWER_PEAKS else rec["k"]
    return rec["angles"][:max(count, 0)]


def match(angles, truth):
    """Errors of the two sources over every pair of reported angles, or None."""
    best = None
    for pair in itertools.permutations(angles, 2):
        errors = resolution.match(list(pair), truth)
        if errors is not None and (best is None or sum(e * e for e in errors)
                                   < sum(e * e for e in best)):
            best = errors
    return best


def score(angle_sets, truths):
    found, squares = 0, []
    for angles, truth in zip(angle_sets, truths):
        errors = match(angles, truth)
        if errors is not None:
            found += 1
            squares += [e * e for e in errors]
    rms = np.sqrt(np.mean(squares)) if squares else float("inf")
    return found / len(truths), rms


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--trials", type=int, default=500)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--k", type=int, default=2, choices=(0, 2))
    parser.add_argument("--figure", action="store_true",
                        help="print the figures without the verdict against the targets")
    parser.add_argument("--float-only", action="store_true",
                        help="the float64 figure alone, without the model or the RTL")
    parser.add_argument("--sim", help="top-level testbench binary")
    parser.add_argument("--out", default="build/top/resolution_esprit")
    args = parser.parse_args()

    jobs, truths = esprit_jobs(args.trials, args.seed, args.k)
    refs = [esprit_ref.angles([re + 1j * im for re, im in scen.job_cells(job)], 32, 16, 2)
            for job in jobs]
    rows = {"float64": score(refs, truths)}
    verdict = "float64"
    problem = None
    if not args.float_only:
        model = float_ref.Model(args.lib)
        cfg = scen.cfg_image(16, 0)
        model_recs = [model.job(cfg, scen.desc_bytes(job), scen.job_snap_bytes(job))
                      for job in jobs]
        rows["model"] = score([reported(float_ref.record(r)) for r in model_recs], truths)
        failed = sum(float_ref.record(r)["code"] != 0 for r in model_recs)
        if failed:
            print(f"model records with a code other than OK: {failed} of {len(jobs)}")
        verdict = "model"
        if args.sim:
            rtl_recs, problem = resolution.run_rtl(args.sim, args.out, jobs, cfg)
            if rtl_recs is None:
                print(problem)
                print("FAIL")
                return 1
            same = sum(a == b for a, b in zip(rtl_recs, model_recs))
            print(f"RTL records equal to the model: {same} of {len(jobs)}")
            rows["RTL"] = score([reported(float_ref.record(r)) for r in rtl_recs], truths)
            failed = sum(float_ref.record(r)["code"] != 0 for r in rtl_recs)
            if failed:
                print(f"RTL records with a code other than OK: {failed} of {len(jobs)}")
            verdict = "RTL"

    rms_float = rows["float64"][1]
    print(f"TLS-ESPRIT resolution over {args.trials} trials, sources {resolution.SEPARATION} "
          f"apart, 20 dB, L = 32, M = 16, K {'given as 2' if args.k else 'automatic'}")
    for name, (fraction, rms) in rows.items():
        print(f"  {name:8s} both found {fraction:.3f}, RMS error {rms:.3e}, "
              f"{rms / rms_float:.3f} times float64")
    if args.figure:
        if problem:
            print(problem)
        print("FAIL" if problem else "PASS")
        return 1 if problem else 0
    fraction, rms = rows[verdict]
    ok = (fraction >= resolution.FOUND_TARGET and rms / rms_float <= resolution.RMS_RATIO_TARGET
          and problem is None)
    if problem:
        print(problem)
    print(f"  verdict on the {verdict}: both found at least {resolution.FOUND_TARGET}, "
          f"RMS at most {resolution.RMS_RATIO_TARGET} times float64")
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
