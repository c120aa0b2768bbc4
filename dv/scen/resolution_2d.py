#!/usr/bin/env python3
"""Two-source resolution of 2-D jobs against a float64 model of the method.

Each trial is a job on the L-shaped subarray:
L = LY = 16, M = MY = 12, the 256-bin grid of the speed runs on both arms,
and two uncorrelated, equal-power sources at 20 dB per-channel SNR, at
(0, 0) and (0.1, 0.1), or with --same-u at (0, 0) and (0, 0.3). K is given
as 2, the upper limit of each arm's model order, or is automatic with --k 0.

A source is found when one of the two strongest reported pairs lies within
0.05 of it in both u and v, each pair serving one source, so a pair with the
u of one source and the v of the other is not counted. The RMS errors of u
and of v are taken over the trials in which both sources were found, and
each must be at most 1.25 times that of the float64 model of the same method
(float_ref.music_2d) on the same snapshots, with both found in at least 90 %
of the trials. With --figure the figures are printed and the run fails only
when the top-level run fails or a record differs from the model.

With --sim the trials also run through the top-level testbench, which
checks every record against the bit-exact model and writes the records back,
and the verdict is taken from the RTL records.

    python3 dv/scen/resolution_2d.py --lib build/model/libejmodel.so --trials 500 \\
        --sim build/top/Vtb_top --out build/top/resolution_2d
"""

import argparse
import itertools
import sys

import numpy as np

import float_ref
import gen_2d
import gen_scenarios as scen
import resolution

FOUND_TARGET = 0.90
RMS_RATIO_TARGET = 1.25
TOLERANCE = 0.05
SAME_U_SOURCES = [(0.0, 0.0), (0.0, 0.3)]


def match(pairs, truth):
    """Errors (du, dv) of each source, or None if not both found and paired."""
    best = None
    for order in itertools.permutations(pairs[:2], len(truth)):
        errors = [(u - su, v - sv) for (u, v), (su, sv) in zip(order, truth)]
        if all(abs(du) < TOLERANCE and abs(dv) < TOLERANCE for du, dv in errors):
            total = sum(du * du + dv * dv for du, dv in errors)
            if best is None or total < best[0]:
                best = (total, errors)
    return None if best is None else best[1]


def score(records, truth):
    found, du, dv = 0, [], []
    for rec in records:
        errors = match(rec["pairs"] if rec["code"] == 0 else [], truth)
        if errors is not None:
            found += 1
            du += [e[0] for e in errors]
            dv += [e[1] for e in errors]

    def rms(values):
        return float(np.sqrt(np.mean(np.square(values)))) if values else float("inf")

    return found / len(records), rms(du), rms(dv)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--trials", type=int, default=500)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--k", type=int, default=2, choices=(0, 2))
    parser.add_argument("--same-u", action="store_true",
                        help="sources at one u and two v")
    parser.add_argument("--cells", type=int, default=1, choices=range(1, 9),
                        help="Doppler-neighbour snapshots per job")
    parser.add_argument("--snr", type=float, default=20.0, help="per-channel SNR in dB")
    parser.add_argument("--figure", action="store_true",
                        help="print the figures without the verdict against the targets")
    parser.add_argument("--sim", help="top-level testbench binary")
    parser.add_argument("--out", default="build/top/resolution_2d")
    args = parser.parse_args()

    truth = SAME_U_SOURCES if args.same_u else gen_2d.FIGURE_SOURCES
    rng = np.random.default_rng([args.seed, args.k, int(args.same_u), args.cells])
    jobs = gen_2d.figure_jobs(rng, 0x2D600000, args.trials, args.cells, args.k, truth, args.snr)
    l, m = gen_2d.FIGURE_L, gen_2d.FIGURE_M
    cfg = scen.cfg_image(16, 0, ly=l)

    model = float_ref.Model(args.lib)
    model_recs = [model.job(cfg, scen.desc_bytes(job), scen.job_snap_bytes(job)) for job in jobs]
    refs = []
    for job in jobs:
        cells = [re + 1j * im for re, im in scen.job_cells(job)]
        pairs = float_ref.music_2d(cells, l, l, m, m, args.k, job["start"], job["step"],
                                   job["start_y"], job["step_y"], job["count"])
        refs.append({"code": 0, "pairs": [(u, v) for u, v, _ in pairs]})

    rows = {"model": score([float_ref.record_2d(r) for r in model_recs], truth),
            "float64": score(refs, truth)}
    verdict = "model"
    problem = None
    if args.sim:
        rtl_recs, problem = resolution.run_rtl(args.sim, args.out, jobs, cfg)
        if rtl_recs is None:
            print(problem)
            print("FAIL")
            return 1
        same = sum(a == b for a, b in zip(rtl_recs, model_recs))
        print(f"RTL records equal to the model: {same} of {len(jobs)}")
        if same != len(jobs) and problem is None:
            problem = f"{len(jobs) - same} RTL records differ from the model"
        rows["RTL"] = score([float_ref.record_2d(r) for r in rtl_recs], truth)
        verdict = "RTL"

    where = " and ".join(f"({u:g}, {v:g})" for u, v in truth)
    cells = f", {args.cells} snapshots summed" if args.cells > 1 else ""
    print(f"2-D resolution over {args.trials} trials, sources at {where}, {args.snr:g} dB, "
          f"L = LY = {l}, M = MY = {m}, K {'given as 2' if args.k else 'automatic'}{cells}")
    _, rms_u_float, rms_v_float = rows["float64"]
    for name, (fraction, rms_u, rms_v) in rows.items():
        print(f"  {name:8s} both found and paired {fraction:.3f}, RMS error u {rms_u:.3e} "
              f"({rms_u / rms_u_float:.3f} times float64), v {rms_v:.3e} "
              f"({rms_v / rms_v_float:.3f} times float64)")
    if problem:
        print(problem)
    if args.figure:
        print("FAIL" if problem else "PASS")
        return 1 if problem else 0
    fraction, rms_u, rms_v = rows[verdict]
    ok = (fraction >= FOUND_TARGET and rms_u / rms_u_float <= RMS_RATIO_TARGET and
          rms_v / rms_v_float <= RMS_RATIO_TARGET and problem is None)
    print(f"  verdict on the {verdict}: both found and paired in at least {FOUND_TARGET}, "
          f"RMS of u and of v at most {RMS_RATIO_TARGET} times float64")
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
