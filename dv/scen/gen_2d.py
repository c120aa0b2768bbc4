#!/usr/bin/env python3
"""Seeded 2-D scenarios on the L-shaped subarray for the top-level testbench.

Writes the 2-D job sets read by dv/tb, and the 2-D job of the gate-level
check in dv/gls, into dv/tests/cases, in the job-set format of
gen_scenarios.py:

    python3 dv/scen/gen_2d.py --seed 2

The x arm is virtual channels 0 to L - 1 with the corner at channel 0, and
the y arm is the corner followed by channels L to L + LY - 2. A source at
(u, v) reaches x-arm element i with phase pi i u and y-arm element j with
phase pi j v. Each job carries the LY it was drawn for, which the tests
write to Y_ARM before they run it.
"""

import argparse
import os

import numpy as np

import gen_scenarios as scen

Q15 = scen.Q15
CHANNELS = scen.CHANNELS

# the scenario of the 2-D figures: L = LY = 16, M = MY = 12, the 256-bin grid on both arms
FIGURE_L, FIGURE_M = 16, 12
FIGURE_START, FIGURE_STEP, FIGURE_COUNT = -32640, 255, 256
FIGURE_SOURCES = [(0.0, 0.0), (0.1, 0.1)]


def l_steering(u, v, l, ly):
    """Response of all L + LY - 1 channels, zero above them."""
    out = np.zeros(CHANNELS, dtype=complex)
    out[:l] = np.exp(1j * np.pi * np.arange(l) * u)
    out[l:l + ly - 1] = np.exp(1j * np.pi * np.arange(1, ly) * v)
    return out


def arm_scale(l, ly, x_db=0.0, y_db=0.0):
    """Channel gains of an arm set below the other. A weak arm takes the
    corner with it, so that its own normalization shift has to lift it."""
    scale = np.zeros(CHANNELS)
    scale[:l] = 10 ** (-x_db / 20)
    scale[l:l + ly - 1] = 10 ** (-y_db / 20)
    if y_db > x_db:
        scale[0] = 10 ** (-y_db / 20)
    return scale


def cells_2d(rng, sources, powers_db, snr_db, amplitude, cells, l, ly, gains=None,
             coherent=False, x_db=0.0, y_db=0.0):
    """Snapshots of all channels as float, before quantization.

    Every cell draws its own source phases and its own noise, unless the
    sources are coherent, when one phase per cell is shared. snr_db is the
    per-channel ratio of the strongest source to the noise, and one scale for
    all cells keeps their relative powers.
    """
    used = l + ly - 1
    scale = arm_scale(l, ly, x_db, y_db)
    out = []
    for _ in range(cells):
        x = np.zeros(CHANNELS, dtype=complex)
        common = rng.uniform(0, 2 * np.pi)
        for (u, v), p_db in zip(sources, powers_db):
            phase = common if coherent else rng.uniform(0, 2 * np.pi)
            x += 10 ** (p_db / 20) * np.exp(1j * phase) * l_steering(u, v, l, ly)
        if snr_db is not None:
            sigma = 10 ** ((max(powers_db) - snr_db) / 20)
            noise = rng.standard_normal(used) + 1j * rng.standard_normal(used)
            x[:used] += sigma * noise / np.sqrt(2)
        x *= scale
        out.append(x if gains is None else x * gains)
    peak = max(max(np.max(np.abs(x.real)), np.max(np.abs(x.imag))) for x in out)
    return [x * amplitude / max(peak, 1e-12) for x in out]


def grid_2d(rng, count):
    """Grids of both arms, each spanning less than 2 in sine."""
    return scen.grid(rng, count) + scen.grid(rng, count)


def sources_in(rng, grid, count, n, separation=0.12):
    """(u, v) pairs inside both grids, at least separation apart in u or v."""
    start, step, start_y, step_y = grid
    us = scen.grid_angles(rng, start, step, count, n, separation)
    vs = list(rng.permutation(scen.grid_angles(rng, start_y, step_y, count, n, separation)))
    return list(zip(us, vs))


def make_job(rng, tag, l, ly, m, my, k, sources, count=None, grid=None, cells=1, stride=0,
             snr_db=None, amplitude=None, powers=None, gains=None, chmap=None, calset=0,
             coherent=False, x_db=0.0, y_db=0.0):
    if count is None:
        count = int(rng.integers(32, 129))
    if grid is None:
        grid = grid_2d(rng, count)
    if isinstance(sources, int):
        sources = sources_in(rng, grid, count, sources)
    if powers is None:
        powers = [0.0] + list(rng.uniform(-6, 0, len(sources) - 1))
    if snr_db is None:
        snr_db = rng.uniform(10, 30)
    if amplitude is None:
        amplitude = rng.choice([900.0, 6000.0, 20000.0, 32000.0])
    if cells > 1 and stride == 0:
        stride = 128
    xs = cells_2d(rng, sources, powers, snr_db, amplitude, cells, l, ly, gains, coherent,
                  x_db, y_db)
    quantized = []
    for x in xs:
        if chmap is not None:
            # snapshot channel chmap[c] carries virtual channel c
            raw = x.copy()
            for c in range(CHANNELS):
                raw[chmap[c]] = x[c]
            x = raw
        quantized.append(scen.quantize(x))
    start, step, start_y, step_y = grid
    job = {"tag": tag, "m": m, "l": l, "k": k, "calset": calset, "start": start, "step": step,
           "count": count, "urgent": 0, "re": quantized[0][0], "im": quantized[0][1],
           "angles": [(float(u), float(v)) for u, v in sources], "my": my, "ly": ly,
           "start_y": start_y, "step_y": step_y}
    if cells > 1:
        job.update(nx=cells - 1, stride=stride, cells=quantized[1:])
    return job


def geometry_jobs(rng, gains, chmap):
    """Arm lengths and subarrays over their ranges, at N = 1, 2 and 8.

    The named geometries come first: L + LY - 1 = 32, the smallest arms,
    M = L with MY = LY, and odd and even subarrays. Then one job for each of
    the 16 pairs of L mod 4 and LY mod 4.
    """
    named = [(16, 17, 12, 12), (20, 13, 16, 13), (17, 16, 16, 16), (4, 4, 4, 4), (5, 4, 5, 4),
             (4, 5, 4, 5), (12, 12, 12, 12), (7, 9, 7, 9), (13, 10, 11, 9), (10, 13, 8, 7),
             (15, 14, 15, 5), (6, 27, 5, 16), (29, 4, 16, 4)]
    shapes = list(named)
    for lmod in range(4):
        for lymod in range(4):
            while True:
                l = 4 * int(rng.integers(1, 8)) + lmod
                ly = 4 * int(rng.integers(1, 8)) + lymod
                if l >= 4 and ly >= 4 and l + ly - 1 <= 32:
                    break
            m = int(rng.integers(4, min(16, l) + 1))
            my = int(rng.integers(4, min(16, ly) + 1))
            shapes.append((l, ly, m, my))
    jobs = []
    for n, (l, ly, m, my) in enumerate(shapes):
        kmax = min(4, m - 1, my - 1)
        sources = int(rng.integers(1, min(3, kmax) + 1))
        k = [0, sources, kmax][n % 3]
        cells = (1, 2, 8)[n % 3]
        jobs.append(make_job(rng, 0x2D000000 + n, l, ly, m, my, k, sources, cells=cells,
                             stride=(128, 4096, 4176)[n % 3], calset=n % 4, gains=gains,
                             chmap=chmap, coherent=(n % 7 == 5)))
    return jobs


def three_source_jobs(rng):
    """Three sources on two v (one y direction holds two of them) at N = 1, 2
    and 4, with K given as 3 and automatic, and once in phase."""
    sources = [(0.0, 0.0), (0.3, 0.0), (-0.3, 0.3)]
    grid = (FIGURE_START, FIGURE_STEP, FIGURE_START, FIGURE_STEP)
    jobs = []
    n = 0
    for cells in (1, 2, 4):
        for k in (3, 3, 0):
            jobs.append(make_job(rng, 0x2D100000 + n, FIGURE_L, FIGURE_L, FIGURE_M, FIGURE_M, k, sources,
                                 FIGURE_COUNT, grid, cells, powers=[0.0] * 3, snr_db=20.0,
                                 amplitude=16000.0))
            n += 1
    jobs.append(make_job(rng, 0x2D100000 + n, FIGURE_L, FIGURE_L, FIGURE_M, FIGURE_M, 3, sources,
                         FIGURE_COUNT, grid, 1, powers=[0.0] * 3, snr_db=20.0, amplitude=16000.0,
                         coherent=True))
    return jobs


def same_u_jobs(rng):
    """Two sources at one u and two v, K given as 2 and automatic."""
    sources = [(0.0, 0.0), (0.0, 0.3)]
    grid = (FIGURE_START, FIGURE_STEP, FIGURE_START, FIGURE_STEP)
    jobs = []
    n = 0
    for cells in (1, 2):
        for k in (2, 0, 2, 0):
            jobs.append(make_job(rng, 0x2D200000 + n, FIGURE_L, FIGURE_L, FIGURE_M, FIGURE_M, k, sources,
                                 FIGURE_COUNT, grid, cells, powers=[0.0, 0.0], snr_db=20.0,
                                 amplitude=16000.0))
            n += 1
    return jobs


def arm_level_jobs(rng):
    """One arm 15 dB and 90 dB under the other, each way, and a y arm of
    noise alone beside an x arm with one source, whose automatic K is 0."""
    jobs = []
    n = 0
    for l, ly, m, my in ((16, 16, 12, 12), (28, 4, 16, 4), (8, 25, 6, 16)):
        for x_db, y_db in ((15.0, 0.0), (0.0, 15.0), (90.0, 0.0), (0.0, 90.0)):
            jobs.append(make_job(rng, 0x2D300000 + n, l, ly, m, my, 2, 2, cells=1 + n % 2,
                                 snr_db=25.0, amplitude=30000.0, x_db=x_db, y_db=y_db))
            n += 1
    for l, ly, m, my in ((16, 16, 12, 12), (12, 20, 8, 16)):
        grid = grid_2d(rng, 64)
        job = make_job(rng, 0x2D300000 + n, l, ly, m, my, 0, [(0.2, 0.0)], 64, grid,
                       snr_db=30.0, amplitude=20000.0, y_db=200.0)
        noise = np.zeros(CHANNELS, dtype=complex)
        noise[l:l + ly - 1] = rng.standard_normal(ly - 1) + 1j * rng.standard_normal(ly - 1)
        re, im = scen.quantize(noise * 3000.0)
        job["re"][l:l + ly - 1] = re[l:l + ly - 1]
        job["im"][l:l + ly - 1] = im[l:l + ly - 1]
        job["angles"] = [(0.2, float("nan"))]
        jobs.append(job)
        n += 1
    return jobs


def figure_jobs(rng, tag, count, cells, k=2, sources=None, snr_db=20.0):
    """Jobs of the scenario of the 2-D figures, each with its own phases and noise."""
    grid = (FIGURE_START, FIGURE_STEP, FIGURE_START, FIGURE_STEP)
    sources = FIGURE_SOURCES if sources is None else sources
    return [make_job(rng, tag + n, FIGURE_L, FIGURE_L, FIGURE_M, FIGURE_M, k, sources, FIGURE_COUNT, grid,
                     cells, stride=128, powers=[0.0] * len(sources), snr_db=snr_db,
                     amplitude=16000.0) for n in range(count)]


def gls_jobs(rng):
    """The 2-D job of the gate-level check, short enough for the netlist: L = LY
    = 8, M = MY = 6, two sources at distinct u and v, K given as 2, one
    snapshot, 64 bins on each arm."""
    grid = (-32256, 1024, -32256, 1024)
    return [make_job(rng, 0x2D600000, 8, 8, 6, 6, 2, [(-0.4, 0.35), (0.3, -0.25)], 64, grid,
                     powers=[0.0, 0.0], snr_db=25.0, amplitude=16000.0)]


def scen_gains(seed):
    """The gain errors drawn first by gen_scenarios.py with the same seed."""
    rng = np.random.default_rng(seed)
    return (1 + rng.uniform(-0.2, 0.2, CHANNELS)) * np.exp(1j * rng.uniform(-0.5, 0.5, CHANNELS))


def header(seed):
    return f"// generated by python3 dv/scen/gen_2d.py --seed {seed}, do not edit\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=2)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests",
                                                      "cases"))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # the channel gain errors that calibration set 1 of cfg_cal.hex corrects
    gains = scen_gains(1)
    chmap = list(range(CHANNELS))
    chmap[0], chmap[1] = 1, 0

    origin = header(args.seed)
    sets = {"two_d.hex": geometry_jobs(rng, gains, chmap),
            "two_d_three.hex": three_source_jobs(rng),
            "two_d_same_u.hex": same_u_jobs(rng),
            "two_d_arms.hex": arm_level_jobs(rng),
            "speed_2d.hex": figure_jobs(rng, 0x2D400000, 200, 1),
            "speed_2d_n8.hex": figure_jobs(rng, 0x2D500000, 200, 8),
            # a generator of its own, so that the sets above keep their draws
            "gls_2d.hex": gls_jobs(np.random.default_rng(args.seed))}
    for name, jobs in sets.items():
        scen.write_jobs(os.path.join(args.out, name), jobs, args.seed, origin)


if __name__ == "__main__":
    main()
