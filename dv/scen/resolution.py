#!/usr/bin/env python3
"""Two-source resolution of the RTL and the bit-exact model against a float64 MUSIC.

Each trial has two uncorrelated, equal-power sources 0.1 apart in sine at
20 dB per-channel SNR, with L = 32, M = 16 and the 256-bin grid of the speed
runs. K is given as 2, or is left to the automatic model order with --k 0. A
source is found when a reported angle lies within half the separation of it
and each angle serves one source. The RMS angle error is taken over the
trials in which both were found.

With --cells N each trial has N Doppler-neighbour snapshots of the same two
angles, each with its own source phases and noise, and the float64 MUSIC
runs on the same summed covariance. --snr sets the per-channel SNR. The
requirements' targets are set for one snapshot at 20 dB, so with --figure
the figures are printed and the run fails only when the RTL run fails.

With --sim the trials also run through the top-level testbench, which checks
every record against the model and writes the records back, and the verdict
is taken from the RTL records. Without it the figures are the model's.

    python3 dv/scen/resolution.py --lib build/model/libejmodel.so --trials 500 \\
        --sim build/top/Vtb_top --out build/top/resolution
    python3 dv/scen/resolution.py --lib build/model/libejmodel.so --trials 500 \\
        --cells 4 --snr 10 --figure
"""

import argparse
import os
import subprocess
import sys

import numpy as np

import float_ref
import gen_scenarios as scen

FOUND_TARGET = 0.90
RMS_RATIO_TARGET = 1.25
SEPARATION = 0.1
START, STEP, COUNT = -32640, 255, 256


def match(angles, truth):
    """Errors of the two sources, or None if not both found."""
    if len(angles) < 2:
        return None
    best = None
    for first, second in ((0, 1), (1, 0)):
        errors = (angles[first] - truth[0], angles[second] - truth[1])
        if max(abs(e) for e in errors) < SEPARATION / 2:
            if best is None or sum(e * e for e in errors) < sum(e * e for e in best):
                best = errors
    return best


def run_rtl(sim, out, jobs, cfg, plusargs=()):
    """Runs the jobs through the top-level testbench.

    Returns the records it wrote back, or None, and the reason the run failed,
    or None. A run that fails or writes no records fails the caller's verdict.
    """
    os.makedirs(out, exist_ok=True)
    scen.write_jobs(os.path.join(out, "scenario.hex"), jobs, None,
                    "// written by python3 dv/scen/resolution.py for one run\n")
    scen.write_cfg(os.path.join(out, "cfg_default.hex"), cfg, None,
                   "// written by python3 dv/scen/resolution.py for one run\n")
    records = os.path.join(out, "records.hex")
    if os.path.exists(records):
        os.remove(records)
    log = os.path.join(out, "sim.log")
    cmd = [sim, "+verilator+rand+reset+2", "+test=scenario", "+seed=1", f"+cases={out}",
           f"+records={records}", *plusargs]
    with open(log, "w") as f:
        status = subprocess.run(cmd, stdout=f, stderr=subprocess.STDOUT).returncode
    with open(log) as f:
        text = f.read()
    problem = None
    if status != 0 or "\nPASS scenario" not in "\n" + text:
        summary = [line for line in text.splitlines()
                   if line.startswith(("scoreboard", "ERROR", "FAIL"))]
        problem = f"top-level run failed (status {status}, log {log}): " + "; ".join(summary[-3:])
    if not os.path.exists(records):
        return None, problem or "no records written"
    with open(records) as f:
        recs = [bytes.fromhex(line.strip()) for line in f if line.strip()]
    if len(recs) != len(jobs):
        return None, f"{len(recs)} records from the RTL for {len(jobs)} jobs"
    return recs, problem


# stride of the multi-snapshot trials, which only places them in memory
CELL_STRIDE = 128


def trials(count, seed, k, cells=1, snr_db=20.0):
    """The seeded jobs and their true angles."""
    rng = np.random.default_rng(seed)
    jobs, truths = [], []
    for n in range(count):
        low = rng.uniform(-0.8, 0.8 - SEPARATION)
        truth = [low, low + SEPARATION]
        job = scen.make_job(rng, n, 16, 32, k, 2, COUNT, start=START, step=STEP, angles=truth,
                            snr_db=snr_db, amplitude=16000.0, cells=cells, stride=CELL_STRIDE)
        # equal powers, independent phases
        if cells == 1:
            x = scen.snapshot(rng, truth, [0.0, 0.0], snr_db, 16000.0)
            job["re"], job["im"] = scen.quantize(x)
        else:
            xs = scen.cell_snapshots(rng, truth, [0.0, 0.0], snr_db, 16000.0, cells)
            quantized = [scen.quantize(x) for x in xs]
            job["re"], job["im"] = quantized[0]
            job["cells"] = quantized[1:]
        jobs.append(job)
        truths.append(truth)
    return jobs, truths


def score(records, truths):
    found, squares = 0, []
    for rec, truth in zip(records, truths):
        errors = match(rec["angles"] if rec["code"] == 0 else [], truth)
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
    parser.add_argument("--cells", type=int, default=1, choices=range(1, 9),
                        help="Doppler-neighbour snapshots per job")
    parser.add_argument("--snr", type=float, default=20.0, help="per-channel SNR in dB")
    parser.add_argument("--figure", action="store_true",
                        help="print the figures without the verdict against the targets")
    parser.add_argument("--sim", help="top-level testbench binary")
    parser.add_argument("--out", default="build/top/resolution")
    args = parser.parse_args()

    model = float_ref.Model(args.lib)
    cfg = scen.cfg_image(16, 0)
    jobs, truths = trials(args.trials, args.seed, args.k, args.cells, args.snr)
    model_recs = [model.job(cfg, scen.desc_bytes(job), scen.job_snap_bytes(job)) for job in jobs]
    refs = [float_ref.music([re + 1j * im for re, im in scen.job_cells(job)], 32, 16, 2, START,
                            STEP, COUNT) for job in jobs]

    rows = {"model": score([float_ref.record(r) for r in model_recs], truths),
            "float64": score([{"code": 0, "angles": a} for a in refs], truths)}
    verdict = "model"
    problem = None
    if args.sim:
        rtl_recs, problem = run_rtl(args.sim, args.out, jobs, cfg)
        if rtl_recs is None:
            print(problem)
            print("FAIL")
            return 1
        same = sum(a == b for a, b in zip(rtl_recs, model_recs))
        print(f"RTL records equal to the model: {same} of {len(jobs)}")
        rows["RTL"] = score([float_ref.record(r) for r in rtl_recs], truths)
        verdict = "RTL"

    rms_float = rows["float64"][1]
    cells = f", {args.cells} snapshots summed" if args.cells > 1 else ""
    print(f"resolution over {args.trials} trials, sources {SEPARATION} apart, {args.snr:g} dB, "
          f"L = 32, M = 16, K {'given as 2' if args.k else 'automatic'}{cells}")
    for name, (fraction, rms) in rows.items():
        ratio = rms / rms_float
        print(f"  {name:8s} both found {fraction:.3f}, RMS error {rms:.3e}, "
              f"{ratio:.3f} times float64")
    if args.figure:
        if problem:
            print(problem)
        print("FAIL" if problem else "PASS")
        return 1 if problem else 0
    fraction, rms = rows[verdict]
    ok = fraction >= FOUND_TARGET and rms / rms_float <= RMS_RATIO_TARGET and problem is None
    if problem:
        print(problem)
    print(f"  verdict on the {verdict}: both found at least {FOUND_TARGET}, "
          f"RMS at most {RMS_RATIO_TARGET} times float64")
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
