#!/usr/bin/env python3
"""Two-source resolution of the bit-exact model against a float64 MUSIC.

Each trial has two uncorrelated, equal-power sources 0.1 apart in sine at
20 dB per-channel SNR, with L = 32, M = 16, K = 2 and the 256-bin grid of the
speed runs. A source is found when a reported angle lies within half the
separation of it and each angle serves one source. The RMS angle error is
taken over the trials in which both were found.

    python3 dv/scen/resolution.py --lib build/model/libejmodel.so --trials 500
"""

import argparse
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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--trials", type=int, default=500)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()

    model = float_ref.Model(args.lib)
    rng = np.random.default_rng(args.seed)
    cfg = scen.cfg_image(16, 0)
    found = {"model": 0, "float": 0}
    squares = {"model": [], "float": []}
    for n in range(args.trials):
        low = rng.uniform(-0.8, 0.8 - SEPARATION)
        truth = [low, low + SEPARATION]
        job = scen.make_job(rng, n, 16, 32, 2, 2, COUNT, start=START, step=STEP, angles=truth,
                            snr_db=20.0, amplitude=16000.0)
        # equal powers, independent phases
        x = scen.snapshot(rng, truth, [0.0, 0.0], 20.0, 16000.0)
        job["re"], job["im"] = scen.quantize(x)
        rec = float_ref.record(model.job(cfg, scen.desc_bytes(job),
                                         scen.snap_bytes(job["re"], job["im"])))
        ref = float_ref.music(job["re"] + 1j * job["im"], 32, 16, 2, START, STEP, COUNT)
        for name, angles in (("model", rec["angles"] if rec["code"] == 0 else []),
                             ("float", ref)):
            errors = match(angles, truth)
            if errors is not None:
                found[name] += 1
                squares[name] += [e * e for e in errors]

    fraction = found["model"] / args.trials
    rms = {name: np.sqrt(np.mean(v)) if v else float("inf") for name, v in squares.items()}
    ratio = rms["model"] / rms["float"]
    ok = fraction >= FOUND_TARGET and ratio <= RMS_RATIO_TARGET
    print(f"resolution over {args.trials} trials, sources {SEPARATION} apart, 20 dB, "
          f"L = 32, M = 16")
    print(f"  both found, model    {fraction:.3f} (target at least {FOUND_TARGET})")
    print(f"  both found, float64  {found['float'] / args.trials:.3f}")
    print(f"  RMS error, model     {rms['model']:.3e}")
    print(f"  RMS error, float64   {rms['float']:.3e}")
    print(f"  ratio                {ratio:.3f} (target at most {RMS_RATIO_TARGET})")
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
