#!/usr/bin/env python3
"""Seeded TLS-ESPRIT scenarios for the top-level testbench.

Writes the ESPRIT job sets read by dv/tb into dv/tests/cases, in the job-set
format of gen_scenarios.py, with METHOD 1 in bits 5:4 of the calibration byte:

    python3 dv/scen/gen_esprit.py --seed 3 --lib build/model/libejmodel.so

(make top-cases runs it with the library of its build folder.)
Two cases are found by a search through the bit-exact model, because no rule
gives their snapshots in closed form. For each, seeds are drawn in turn from
the search seed upwards, a job is built from each, and the first whose model
record shows the condition is kept:

* complex pair: M = 16, L = 32, K = 2, two equal sources 0.02 apart at 0 to
  6 dB per channel, one snapshot, until the record has code OK and
  FEWER_PEAKS;
* QR cap: M = 16, L = 32, K = 3 or 4, equal sources 0.03 to 0.06 apart at 0
  to 10 dB, one snapshot, until QR2 (byte 39) is 16 with SWEEP_CAP set.

The noise-only cells are kept only when the model's automatic order is 0.
The testbench checks each of these conditions again on the model's record,
so a model change that loses a case fails the test instead of passing it.
"""

import argparse
import os

import numpy as np

import float_ref
import gen_scenarios as scen

CHANNELS = scen.CHANNELS
METHOD_ESPRIT = 0x10
FLAG_SWEEP_CAP = 0x10
FLAG_FEWER_PEAKS = 0x20
SEARCH_LIMIT = 20000

# tags of the directed cases, which the testbench looks up
TAG_EVERY_M = 0x3E000000
TAG_WIDE_K = 0x3E010000
TAG_END_FIRE = 0x3E020000
TAG_EQUAL_PAIR = 0x3E030000
TAG_NOISE_ONLY = 0x3E040000
TAG_FULL_SCALE = 0x3E050000
TAG_ZERO = 0x3E060000
TAG_SINGLE = 0x3E070000
TAG_COMPLEX = 0x3E080000
TAG_QR_CAP = 0x3E090000
TAG_TWO_D = 0x3E0A0000
TAG_SPEED = 0x3E0B0000
TAG_SPEED_K4 = 0x3E0C0000


def esprit(job, grid_zero):
    """METHOD 1, and with grid_zero the grid fields an ESPRIT driver leaves at 0."""
    job["calset"] |= METHOD_ESPRIT
    if grid_zero:
        job.update(start=0, step=0, count=0)
        if job.get("my"):
            job.update(start_y=0, step_y=0)
    return job


def cells(rng, angles, powers_db, snr_db, amplitude, count):
    if count == 1 or snr_db is None:
        return [scen.snapshot(rng, angles, powers_db, snr_db, amplitude) for _ in range(count)]
    return scen.cell_snapshots(rng, angles, powers_db, snr_db, amplitude, count)


def build(rng, tag, m, l, k, angles, count=1, snr_db=25.0, powers=None, amplitude=20000.0,
          calset=0, grid_zero=False, raw=None):
    """An ESPRIT job from float snapshots, or from raw (re, im) cells."""
    if powers is None:
        powers = [0.0] * len(angles)
    if raw is None:
        raw = [scen.quantize(x) for x in cells(rng, angles, powers, snr_db, amplitude, count)]
    start, step = scen.grid(rng, 64)
    job = {"tag": tag, "m": m, "l": l, "k": k, "calset": calset, "start": start, "step": step,
           "count": 64, "urgent": 0, "re": raw[0][0], "im": raw[0][1],
           "angles": [float(u) for u in angles]}
    if len(raw) > 1:
        job.update(nx=len(raw) - 1, stride=128, cells=raw[1:])
    return esprit(job, grid_zero)


def every_m_jobs(rng):
    """Every M with L = M and L = 32, K from 1 to min(4, M - 1) and automatic, N = 1 and 8."""
    jobs = []
    n = 0
    for m in range(4, 17):
        k_max = min(4, m - 1)
        for k in range(0, k_max + 1):
            for variant in range(2):
                l = m if variant == 0 else 32
                count = 1 if (k + variant) % 2 == 0 else 8
                sources = k if k else int(rng.integers(1, k_max + 1))
                separation = min(0.3, 1.6 / max(sources, 1)) if m < 8 else 0.12
                angles = scen.grid_angles(rng, -30000, 240, 251, sources, separation)
                powers = [0.0] + list(rng.uniform(-6, 0, sources - 1))
                job = build(rng, TAG_EVERY_M + n, m, l, k, angles, count,
                            snr_db=rng.uniform(15, 35), powers=powers,
                            amplitude=rng.choice([900.0, 6000.0, 20000.0, 32000.0]),
                            calset=int(rng.integers(0, 4)), grid_zero=n % 2 == 0)
                jobs.append(job)
                n += 1
    return jobs


def edge_jobs(rng):
    jobs = []

    # 2K above M in the second solve
    for n, (m, k) in enumerate([(4, 3), (5, 4), (6, 4), (7, 4)]):
        angles = list(np.linspace(-0.6, 0.6, k))
        for count in (1, 8):
            jobs.append(build(rng, TAG_WIDE_K + 16 * n + count, m, 2 * m, k, angles, count,
                              snr_db=30.0))

    # a source at end-fire beside one at 0.3
    others = [-0.45, -0.1]
    for n, edge in enumerate([1.0, -1.0, 1.0 - 2.0 ** -15]):
        for k in (2, 3, 4):
            angles = [edge, 0.3] + others[:k - 2]
            jobs.append(build(rng, TAG_END_FIRE + 16 * n + k, 16, 32, k, angles, 8,
                              snr_db=30.0))

    # the equal-power pair at +-0.2 without noise, whose QR shift needs the exceptional rule;
    # the two smallest eigenvalues of G are then both zero up to rounding
    for n, (m, l, count) in enumerate([(16, 32, 1), (16, 32, 8), (8, 16, 1), (12, 12, 8)]):
        jobs.append(build(rng, TAG_EQUAL_PAIR + n, m, l, 2, [-0.2, 0.2], count, snr_db=None))

    # K = 1 near and at end-fire, where the angle wraps to -1
    for n, u in enumerate([0.95, -0.999, 1.0, 0.0]):
        jobs.append(build(rng, TAG_SINGLE + n, 10, 20, 1, [u], 1 + 7 * (n % 2), snr_db=30.0))

    # every input at -32768, K given and automatic
    full = (np.full(CHANNELS, -32768), np.full(CHANNELS, -32768))
    for n, (k, count) in enumerate([(2, 1), (0, 1), (2, 8), (4, 8)]):
        jobs.append(build(rng, TAG_FULL_SCALE + n, 16, 32, k, [], raw=[full] * count))

    # all-zero snapshot
    zero = (np.zeros(CHANNELS, dtype=np.int64), np.zeros(CHANNELS, dtype=np.int64))
    for n, (k, count) in enumerate([(2, 1), (0, 8)]):
        jobs.append(build(rng, TAG_ZERO + n, 12, 24, k, [], raw=[zero] * count))
    return jobs


def noise_only_jobs(model, cfg, seed):
    """Noise-only cells whose automatic order is 0 in the model."""
    jobs = []
    for n, (m, l, count) in enumerate([(8, 16, 1), (16, 32, 1), (16, 32, 8), (5, 5, 8)]):
        for trial in range(SEARCH_LIMIT):
            rng = np.random.default_rng([seed, n, trial])
            xs = [(rng.standard_normal(CHANNELS) + 1j * rng.standard_normal(CHANNELS)) * 3000
                  for _ in range(count)]
            job = build(rng, TAG_NOISE_ONLY + n, m, l, 0, [],
                        raw=[scen.quantize(x) for x in xs])
            rec = record(model, cfg, job)
            if rec[4] & 7 == 0 and rec[5] == 0:
                print(f"noise only {n}: seed [{seed}, {n}, {trial}]")
                jobs.append(job)
                break
        else:
            raise SystemExit(f"no noise-only cell with K = 0 for case {n}")
    return jobs


def record(model, cfg, job):
    return model.job(cfg, scen.desc_bytes(job), scen.job_snap_bytes(job))


def search(model, cfg, seed, tag, draw, wanted, what):
    for trial in range(SEARCH_LIMIT):
        rng = np.random.default_rng([seed, tag, trial])
        job = draw(rng)
        rec = record(model, cfg, job)
        if wanted(rec):
            print(f"{what}: seed [{seed}, {tag:#x}, {trial}], record byte 4 {rec[4]:#04x}, "
                  f"QR2 {rec[39]}")
            return job
    raise SystemExit(f"{what}: no case in {SEARCH_LIMIT} seeds")


def complex_pair(rng):
    centre = rng.uniform(-0.5, 0.5)
    return build(rng, TAG_COMPLEX, 16, 32, 2, [centre - 0.01, centre + 0.01], 1,
                 snr_db=rng.uniform(0, 6))


def qr_cap(rng):
    k = int(rng.integers(3, 5))
    gap = rng.uniform(0.03, 0.06)
    centre = rng.uniform(-0.4, 0.4)
    angles = [centre + gap * (i - (k - 1) / 2) for i in range(k)]
    return build(rng, TAG_QR_CAP + k, 16, 32, k, angles, 1, snr_db=rng.uniform(0, 10))


def two_d_jobs(rng):
    """2-D ESPRIT jobs in the 2-D figure's geometry and two smaller ones, LY in each."""
    import gen_2d
    jobs = []
    shapes = [(16, 16, 12, 12, 2, 1), (16, 16, 12, 12, 0, 8), (8, 9, 6, 7, 3, 1),
              (20, 13, 16, 9, 4, 2), (5, 4, 4, 4, 1, 1)]
    for n, (l, ly, m, my, k, count) in enumerate(shapes):
        sources = k if k else 2
        grid = gen_2d.grid_2d(rng, 64)
        job = gen_2d.make_job(rng, TAG_TWO_D + n, l, ly, m, my, k, sources, 64, grid, count,
                              snr_db=25.0)
        jobs.append(esprit(job, n % 2 == 0))
    return jobs


def speed_jobs(rng, tag, k, count):
    """The speed geometry (M = 16, L = 32, one snapshot, 20 dB) with K sources 0.1 apart."""
    jobs = []
    for n in range(count):
        angles = scen.grid_angles(rng, -32640, 255, 256, k, separation=0.1)
        jobs.append(build(rng, tag + n, 16, 32, k, angles, 1, snr_db=20.0, grid_zero=True))
    return jobs


def header(seed):
    return (f"// generated by python3 dv/scen/gen_esprit.py --seed {seed} --lib build/model/libejmodel.so,"
            " do not edit\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests",
                                                      "cases"))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    model = float_ref.Model(args.lib)
    cfg = scen.cfg_image(16, 0)

    # the model must know the method, or every search below would run to its limit
    probe = build(np.random.default_rng(0), 1, 8, 16, 1, [0.25], 1, snr_db=30.0)
    if record(model, cfg, probe)[4] & 7 != 0:
        raise SystemExit("the model library does not run TLS-ESPRIT jobs")

    origin = header(args.seed)
    sets = {"esprit_every_m.hex": every_m_jobs(rng),
            "esprit_edges.hex": edge_jobs(rng) + noise_only_jobs(model, cfg, args.seed),
            "esprit_search.hex": [
                search(model, cfg, args.seed, TAG_COMPLEX, complex_pair,
                       lambda rec: rec[4] & 7 == 0 and rec[4] & FLAG_FEWER_PEAKS, "complex pair"),
                search(model, cfg, args.seed, TAG_QR_CAP, qr_cap,
                       lambda rec: rec[4] & 7 == 0 and rec[39] == 16 and rec[4] & FLAG_SWEEP_CAP,
                       "QR cap")],
            "esprit_2d.hex": two_d_jobs(rng),
            "esprit_speed.hex": speed_jobs(rng, TAG_SPEED, 2, 200),
            "esprit_speed_k4.hex": speed_jobs(rng, TAG_SPEED_K4, 4, 50)}
    for name, jobs in sets.items():
        scen.write_jobs(os.path.join(args.out, name), jobs, args.seed, origin)


if __name__ == "__main__":
    main()
