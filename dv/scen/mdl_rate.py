#!/usr/bin/env python3
"""How often the automatic model order picks the true source count.

Each trial has one to four uncorrelated, equal-power sources at 20 dB
per-channel SNR, at least 0.1 apart in sine, with L = 32, M = 16 and the
descriptor's source count at 0. The rate is measured on the bit-exact model,
and with --sim the first --rtl-trials trials of each count also run through
the top-level testbench, which checks every record against the model. The
rate is a figure, not a target, so the script fails only when the RTL run
fails or a record differs from the model.

With --cells 1 4 the same table follows for jobs of four Doppler-neighbour
snapshots, each with its own source phases and noise at the same angles.
Their sets are drawn from a generator of their own, so the single-snapshot
rows do not change.

    python3 dv/scen/mdl_rate.py --lib build/model/libejmodel.so --trials 200 \\
        --sim build/top/Vtb_top --rtl-trials 10 --cells 1 4
"""

import argparse
import sys

import numpy as np

import float_ref
import gen_scenarios as scen
import resolution

SEPARATION = 0.1


def trials(rng, sources, count, tag_base, cells=1):
    jobs = []
    for n in range(count):
        job = scen.make_job(rng, tag_base + n, 16, 32, 0, sources, resolution.COUNT,
                            start=resolution.START, step=resolution.STEP, snr_db=20.0,
                            amplitude=16000.0, angles=[0.0] * sources, cells=cells,
                            stride=resolution.CELL_STRIDE)
        job["angles"] = scen.grid_angles(rng, resolution.START, resolution.STEP,
                                         resolution.COUNT, sources, SEPARATION)
        if cells == 1:
            x = scen.snapshot(rng, job["angles"], [0.0] * sources, 20.0, 16000.0)
            job["re"], job["im"] = scen.quantize(x)
        else:
            xs = scen.cell_snapshots(rng, job["angles"], [0.0] * sources, 20.0, 16000.0, cells)
            quantized = [scen.quantize(x) for x in xs]
            job["re"], job["im"] = quantized[0]
            job["cells"] = quantized[1:]
        jobs.append(job)
    return jobs


def histogram(records):
    counts = np.zeros(5, dtype=int)
    for rec in records:
        counts[min(rec["k"], 4)] += 1
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--sim", help="top-level testbench binary")
    parser.add_argument("--rtl-trials", type=int, default=10)
    parser.add_argument("--out", default="build/top/mdl_rate")
    parser.add_argument("--cells", type=int, nargs="+", default=[1],
                        help="snapshots per job of each table")
    args = parser.parse_args()

    model = float_ref.Model(args.lib)
    ok = True
    for cells in args.cells:
        ok = rate(args, model, cells) and ok
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


def rate(args, model, cells):
    """One table of rates, and its RTL run with --sim."""
    cfg = scen.cfg_image(16, 0)
    rng = np.random.default_rng(args.seed if cells == 1 else [args.seed, cells])
    tag_base = 0x4D00_0000 + 0x10_0000 * (cells - 1)
    sets = {k: trials(rng, k, args.trials, tag_base + 0x1000 * k, cells) for k in range(1, 5)}
    model_recs = {k: [model.job(cfg, scen.desc_bytes(j), scen.job_snap_bytes(j)) for j in jobs]
                  for k, jobs in sets.items()}

    snapshots = "one snapshot" if cells == 1 else f"{cells} snapshots summed"
    print(f"automatic model order, M = 16, L = 32, 20 dB, equal powers, sources at least "
          f"{SEPARATION} apart in sine, {snapshots}")
    print("  sources  trials  right   chosen K = 0 1 2 3 4")
    for k, recs in model_recs.items():
        hist = histogram([float_ref.record(r) for r in recs])
        print(f"  {k:7d}  {len(recs):6d}  {hist[k] / len(recs):5.3f}   model    "
              + " ".join(f"{c:d}" for c in hist))

    if not args.sim:
        return True
    jobs = [j for k in sets for j in sets[k][:args.rtl_trials]]
    expected = [r for k in sets for r in model_recs[k][:args.rtl_trials]]
    out = args.out if cells == 1 else f"{args.out}_n{cells}"
    rtl_recs, problem = resolution.run_rtl(args.sim, out, jobs, cfg)
    if rtl_recs is None:
        print(problem)
        return False
    same = sum(a == b for a, b in zip(rtl_recs, expected))
    for n, k in enumerate(sets):
        recs = [float_ref.record(r) for r in rtl_recs[n * args.rtl_trials:(n + 1) * args.rtl_trials]]
        hist = histogram(recs)
        print(f"  {k:7d}  {len(recs):6d}  {hist[k] / len(recs):5.3f}   RTL      "
              + " ".join(f"{c:d}" for c in hist))
    print(f"RTL records equal to the model: {same} of {len(jobs)}")
    if problem:
        print(problem)
    return same == len(jobs) and problem is None


if __name__ == "__main__":
    sys.exit(main())
