#!/usr/bin/env python3
"""Seeded scenarios for the top-level testbench.

Writes the job sets and register images read by dv/tb into dv/tests/cases:

    python3 dv/scen/gen_scenarios.py --seed 1

Every file starts with a comment line that names the command which wrote it.
A job set then holds its job count, the number of words per job (0 for 40)
and six zero words. Each job has tag, {calset, K, M, L}, {step, start},
count, {LY, MY, urgent}, NX, STRIDE, {STEP_Y, START_Y}, the 32 channels of
snapshot 0 as {imag, real}, and then 32 words for each of snapshots 1 to NX,
padded with zero words to 40 + 32 times the largest NX of the set. MY, LY
and the y grid are zero in a 1-D job, and LY is the Y_ARM value that a 2-D
job was drawn for. A register image is the model's 256-word configuration
(threshold, loading, LY, channel map, calibration).
"""

import argparse
import os

import numpy as np

CHANNELS = 32
Q15 = 32768
CAL_ONE = 1 << 14
# configuration word of the Y_ARM register's LY
CFG_LY = 2


def steering(u, channels=CHANNELS):
    """Array response at sine u for half-wavelength spacing."""
    return np.exp(1j * np.pi * np.arange(channels) * u)


def snapshot(rng, angles, powers_db, snr_db, amplitude, coherent=False, gains=None):
    """One complex snapshot of all channels as float, before quantization.

    Each source has its own random phase unless the set is coherent. snr_db is
    the per-channel ratio of the strongest source to the noise.
    """
    x = np.zeros(CHANNELS, dtype=complex)
    common = rng.uniform(0, 2 * np.pi)
    for u, p_db in zip(angles, powers_db):
        phase = common if coherent else rng.uniform(0, 2 * np.pi)
        x += 10 ** (p_db / 20) * np.exp(1j * phase) * steering(u)
    peak = max(powers_db) if len(powers_db) else 0.0
    sigma = 10 ** ((peak - snr_db) / 20) if snr_db is not None else 0.0
    x += sigma * (rng.standard_normal(CHANNELS) + 1j * rng.standard_normal(CHANNELS)) / np.sqrt(2)
    if gains is not None:
        x = x * gains
    scale = amplitude / max(np.max(np.abs(x.real)), np.max(np.abs(x.imag)), 1e-12)
    return x * scale


def quantize(x):
    re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    return re, im


def snap_words(re, im):
    return [((int(i) & 0xFFFF) << 16) | (int(r) & 0xFFFF) for r, i in zip(re, im)]


def snap_bytes(re, im):
    out = bytearray(128)
    for ch, (r, i) in enumerate(zip(re, im)):
        out[4 * ch:4 * ch + 2] = int(r & 0xFFFF).to_bytes(2, "little")
        out[4 * ch + 2:4 * ch + 4] = int(i & 0xFFFF).to_bytes(2, "little")
    return bytes(out)


def cell_snapshots(rng, angles, powers_db, snr_db, amplitude, cells, gains=None):
    """Snapshots of neighbouring Doppler cells as float, before quantization.

    The angles are common, but every cell draws its own source phases and its
    own noise. One scale for all cells keeps their relative powers.
    """
    out = []
    for _ in range(cells):
        x = np.zeros(CHANNELS, dtype=complex)
        for u, p_db in zip(angles, powers_db):
            x += 10 ** (p_db / 20) * np.exp(1j * rng.uniform(0, 2 * np.pi)) * steering(u)
        sigma = 10 ** ((max(powers_db) - snr_db) / 20)
        x += sigma * (rng.standard_normal(CHANNELS) + 1j * rng.standard_normal(CHANNELS)) / np.sqrt(2)
        out.append(x if gains is None else x * gains)
    peak = max(max(np.max(np.abs(x.real)), np.max(np.abs(x.imag))) for x in out)
    return [x * amplitude / max(peak, 1e-12) for x in out]


def job_cells(job):
    """Snapshots 0 to NX of a job as (re, im) pairs."""
    return [(job["re"], job["im"])] + job.get("cells", [])


def job_snap_bytes(job):
    """The 1,024-byte snapshot image that the model takes."""
    out = b"".join(snap_bytes(re, im) for re, im in job_cells(job))
    return out + bytes(1024 - len(out))


def desc_bytes(job, addr=None):
    nx = job.get("nx", 0)
    stride = job.get("stride", 0)
    if addr is None:
        addr = 0x1000 + max(0, -nx * stride)
    out = bytearray(32)
    out[0:8] = addr.to_bytes(8, "little")
    out[8:12] = (job["tag"] & 0xFFFFFFFF).to_bytes(4, "little")
    out[12] = job["l"]
    out[13] = job["m"]
    out[14] = job["k"]
    out[15] = job.get("calset", 0)
    out[16:18] = (job["start"] & 0xFFFF).to_bytes(2, "little")
    out[18:20] = (job["step"] & 0xFFFF).to_bytes(2, "little")
    out[20:22] = (job["count"] & 0xFFFF).to_bytes(2, "little")
    out[22] = nx
    out[23] = job.get("my", 0)
    out[24:28] = (stride & 0xFFFFFFFF).to_bytes(4, "little")
    out[28:30] = (job.get("start_y", 0) & 0xFFFF).to_bytes(2, "little")
    out[30:32] = (job.get("step_y", 0) & 0xFFFF).to_bytes(2, "little")
    return bytes(out)


def grid(rng, count):
    """A grid of count bins whose span stays below 2 in sine."""
    width = rng.uniform(1.0, 1.9)
    step = max(1, min(int(width * Q15 / max(count - 1, 1)), (2 * Q15 - 1) // max(count - 1, 1)))
    span = step * (count - 1)
    start = int(rng.integers(-Q15, max(-Q15 + 1, Q15 - span)))
    return start, step


def grid_angles(rng, start, step, count, sources, separation=0.08):
    """Source angles inside the grid, at least separation apart."""
    low = start / Q15
    high = (start + step * (count - 1)) / Q15
    margin = min(0.05, (high - low) / 8)
    for _ in range(100):
        u = np.sort(rng.uniform(low + margin, high - margin, sources))
        if sources < 2 or np.min(np.diff(u)) >= separation:
            return list(u)
    return list(np.linspace(low + margin, high - margin, sources))


def cfg_image(thresh, load, chmap=None, cal=None, ly=0):
    cfg = [0] * 256
    cfg[0] = thresh
    cfg[1] = load
    cfg[CFG_LY] = ly
    for m in range(CHANNELS):
        cfg[32 + m] = m if chmap is None else chmap[m]
    for i in range(128):
        cfg[128 + i] = CAL_ONE if cal is None else cal[i]
    return cfg


def cal_word(g):
    re = int(np.clip(np.round(g.real * CAL_ONE), -32768, 32767)) & 0xFFFF
    im = int(np.clip(np.round(g.imag * CAL_ONE), -32768, 32767)) & 0xFFFF
    return (im << 16) | re


def make_job(rng, tag, m, l, k, sources, count, calset=0, snr_db=None, coherent=False,
             gains=None, chmap=None, angles=None, start=None, step=None, amplitude=None,
             cells=1, stride=0):
    if start is None:
        start, step = grid(rng, count)
    if angles is None:
        angles = grid_angles(rng, start, step, count, sources)
    powers = [0.0] + list(rng.uniform(-6, 0, len(angles) - 1))
    if snr_db is None:
        snr_db = rng.uniform(10, 30)
    if amplitude is None:
        amplitude = rng.choice([900.0, 6000.0, 20000.0, 32000.0])
    if cells == 1:
        xs = [snapshot(rng, angles, powers, snr_db, amplitude, coherent, gains)]
    else:
        xs = cell_snapshots(rng, angles, powers, snr_db, amplitude, cells, gains)
    quantized = []
    for x in xs:
        if chmap is not None:
            # snapshot channel chmap[m] carries virtual channel m
            raw = x.copy()
            for v in range(CHANNELS):
                raw[chmap[v]] = x[v]
            x = raw
        quantized.append(quantize(x))
    re, im = quantized[0]
    job = {"tag": tag, "m": m, "l": l, "k": k, "calset": calset, "start": start,
           "step": step, "count": count, "urgent": 0, "re": re, "im": im,
           "angles": angles}
    if cells > 1:
        job.update(nx=cells - 1, stride=stride, cells=quantized[1:])
    return job


def header(seed):
    return f"// generated by python3 dv/scen/gen_scenarios.py --seed {seed}, do not edit\n"


def write_jobs(path, jobs, seed, origin=None):
    nx_max = max(job.get("nx", 0) for job in jobs)
    size = 40 + 32 * nx_max if nx_max else 0
    with open(path, "w") as f:
        f.write(origin if origin else header(seed))
        f.write(f"{len(jobs):08x} {size:08x} 00000000 00000000 00000000 00000000 00000000 00000000\n")
        for job in jobs:
            nx = job.get("nx", 0)
            stride = job.get("stride", 0)
            cells = f" N {nx + 1} stride {stride}" if nx else ""
            my = job.get("my", 0)
            arms = f" MY {my} LY {job['ly']}" if my else ""
            if my:
                angles = "u v " + " ".join(f"{u:+.4f} {v:+.4f}" for u, v in job["angles"])
            else:
                angles = "u " + " ".join(f"{u:+.4f}" for u in job["angles"])
            f.write(f"// tag {job['tag']:08x} M {job['m']} L {job['l']}{arms} K {job['k']}{cells} "
                    f"{angles}\n")
            head = [job["tag"], job["l"] | job["m"] << 8 | job["k"] << 16 | job["calset"] << 24,
                    (job["start"] & 0xFFFF) | (job["step"] & 0xFFFF) << 16, job["count"],
                    job["urgent"] | my << 8 | job.get("ly", 0) << 16, nx, stride & 0xFFFFFFFF,
                    (job.get("start_y", 0) & 0xFFFF) | (job.get("step_y", 0) & 0xFFFF) << 16]
            f.write(" ".join(f"{w:08x}" for w in head) + "\n")
            cell_words = [snap_words(re, im) for re, im in job_cells(job)]
            cell_words += [[0] * CHANNELS] * (nx_max - nx)
            for words in cell_words:
                for row in range(4):
                    f.write(" ".join(f"{w:08x}" for w in words[8 * row:8 * row + 8]) + "\n")


def write_cfg(path, cfg, seed, origin=None):
    with open(path, "w") as f:
        f.write(origin if origin else header(seed))
        for row in range(32):
            f.write(" ".join(f"{w & 0xFFFFFFFF:08x}" for w in cfg[8 * row:8 * row + 8]) + "\n")


def smoke_jobs(rng):
    jobs = []
    for n in range(24):
        sources = 1 + n % 2
        k = 0 if n in (5, 17) else sources
        l = 4 + n % 5
        count = int(rng.integers(16, 65))
        jobs.append(make_job(rng, 0x01000000 + n, 4, l, k, sources, count,
                             coherent=(n % 7 == 3)))
    return jobs


def every_m_jobs(rng, gains, chmap):
    jobs = []
    n = 0
    for m in range(4, 17):
        for variant in range(3):
            l = [m, int(rng.integers(m + 1, 33)) if m < 32 else m, 32][variant]
            sources = int(rng.integers(1, min(4, m - 1) + 1))
            k = [0, sources, min(4, m - 1)][variant]
            count = int(rng.integers(32, 129))
            jobs.append(make_job(rng, 0x02000000 + n, m, l, k, sources, count,
                                 calset=n % 4, gains=gains, chmap=chmap,
                                 coherent=(variant == 2)))
            n += 1
    return jobs


def corner_jobs(rng):
    jobs = []
    tag = 0x04000000

    def add(job):
        nonlocal tag
        job["tag"] = tag
        tag += 1
        jobs.append(job)

    # no smoothing, and automatic K one channel above it
    for m, k in ((4, 1), (9, 0), (16, 2), (16, 0)):
        add(make_job(rng, 0, m, m, k, 2, 64))
    for m in (8, 15):
        add(make_job(rng, 0, m, m + 1, 0, 2, 64))

    # minima in the first and the last bin, with sources exactly on them
    start, step, count = -16384, 512, 64
    add(make_job(rng, 0, 8, 16, 1, 1, count, start=start, step=step, angles=[start / Q15],
                 snr_db=30))
    add(make_job(rng, 0, 8, 16, 1, 1, count, start=start, step=step,
                 angles=[(start + step * (count - 1)) / Q15], snr_db=30))

    # two sources a bin apart on a coarse grid, and midway between two bins
    start, step, count = -19661, 3277, 13
    add(make_job(rng, 0, 12, 24, 2, 2, count, start=start, step=step,
                 angles=[(start + 5 * step) / Q15, (start + 6 * step) / Q15], snr_db=40))
    add(make_job(rng, 0, 12, 24, 1, 1, count, start=start, step=step,
                 angles=[(start + 6.5 * step) / Q15], snr_db=40))

    # a source exactly on a bin at very high SNR, so D is zero there
    start, step, count = -8192, 256, 64
    add(make_job(rng, 0, 16, 32, 1, 1, count, start=start, step=step,
                 angles=[(start + 20 * step) / Q15], snr_db=90, amplitude=30000.0))

    # coherent equal-power pair, and two exactly equal-power sources
    add(make_job(rng, 0, 10, 20, 2, 2, 96, coherent=True))
    for m in (5, 7, 11, 13):
        add(make_job(rng, 0, m, 32, 0, 3, 128))

    # a single non-zero channel, so most pivots of the first sweep are zero
    job = make_job(rng, 0, 6, 6, 1, 1, 32)
    job["re"][:] = 0
    job["im"][:] = 0
    job["re"][2] = 12000
    add(job)

    # candidates for the sweep cap
    for job in cap_jobs(rng, 0, 6):
        add(job)
    return jobs


def cap_jobs(rng, tag, count):
    """M = L = 16 jobs without smoothing, which need the most sweeps."""
    return [make_job(rng, tag + n, 16, 16, 2, int(rng.integers(1, 5)), 256, start=-32640,
                     step=255, snr_db=rng.uniform(0, 40)) for n in range(count)]


def speed_jobs(rng):
    jobs = []
    start, step, count = -32640, 255, 256
    for n in range(200):
        angles = grid_angles(rng, start, step, count, 2, separation=0.1)
        jobs.append(make_job(rng, 0x03000000 + n, 16, 32, 2, 2, count, start=start, step=step,
                             angles=angles))
    return jobs


# strides of the doppler sets: adjacent cells, cells a page apart, one
# that makes most snapshots cross 4 KB, and the same downwards
DOPPLER_STRIDES = (128, 4096, 4176, 65536, -128, -4096, -4176, -65536)


def doppler_speed_jobs(rng):
    """The speed set with eight snapshots per job."""
    jobs = []
    start, step, count = -32640, 255, 256
    for n in range(200):
        angles = grid_angles(rng, start, step, count, 2, separation=0.1)
        jobs.append(make_job(rng, 0x03200000 + n, 16, 32, 2, 2, count, start=start, step=step,
                             angles=angles, cells=8,
                             stride=int(rng.choice(DOPPLER_STRIDES))))
    return jobs


def doppler_cap_jobs(rng, count):
    """Eight-snapshot jobs of the speed geometry for the runs at the sweep cap."""
    return [make_job(rng, 0x03300000 + n, 16, 32, 2, int(rng.integers(1, 5)), 256, start=-32640,
                     step=255, snr_db=rng.uniform(0, 40), cells=8,
                     stride=int(rng.choice(DOPPLER_STRIDES))) for n in range(count)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests",
                                                      "cases"))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # channel gain errors, corrected by calibration set 1
    gains = (1 + rng.uniform(-0.2, 0.2, CHANNELS)) * np.exp(1j * rng.uniform(-0.5, 0.5, CHANNELS))
    cal = []
    for s in range(4):
        for m in range(CHANNELS):
            if s == 0:
                g = 1.0
            elif s == 1:
                g = 1 / gains[m]
            else:
                g = rng.uniform(0.5, 1.9) * np.exp(1j * rng.uniform(-np.pi, np.pi))
            cal.append(cal_word(np.complex128(g)))
    chmap = list(range(CHANNELS))
    chmap[0], chmap[1] = 1, 0

    write_cfg(os.path.join(args.out, "cfg_default.hex"), cfg_image(16, 0), args.seed)
    write_cfg(os.path.join(args.out, "cfg_cal.hex"), cfg_image(14, 6, chmap, cal), args.seed)
    write_jobs(os.path.join(args.out, "smoke_m4.hex"), smoke_jobs(rng), args.seed)
    write_jobs(os.path.join(args.out, "every_m.hex"), every_m_jobs(rng, gains, chmap), args.seed)
    write_jobs(os.path.join(args.out, "corners.hex"), corner_jobs(rng), args.seed)
    write_jobs(os.path.join(args.out, "speed.hex"), speed_jobs(rng), args.seed)
    write_jobs(os.path.join(args.out, "speed_cap.hex"), cap_jobs(rng, 0x03100000, 30), args.seed)

    # drawn after every single-snapshot set, which stays as it was
    write_jobs(os.path.join(args.out, "speed_doppler.hex"), doppler_speed_jobs(rng), args.seed)
    write_jobs(os.path.join(args.out, "speed_doppler_cap.hex"), doppler_cap_jobs(rng, 30),
               args.seed)


if __name__ == "__main__":
    main()
