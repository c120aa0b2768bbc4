#!/usr/bin/env python3
"""Write the job lists of the model-order, spectrum and pairing testbench.

Each job is one line: name, M, L, NX, KREQ, FLAG, START, STEP, COUNT, the K
and NOISE of the MDL reference below, the 16 sorted eigenvalue codes, their
16 column indices and the 256 codes of V (row-major). The matrix is the real
unitary covariance of NX + 1 snapshots with spatial smoothing, as the chain
forms it, scaled so that its trace lies in [1/4, 1/2) of the A format. The
plateau job is searched for with the model's CORDIC and lane arithmetic, so
the model library is needed.

A pairing case is a 2-D job: a header line (name, L, LY, NX, JOB_EXP), the job
lines of the x arm and the y arm, the pairing windows of the snapshots (32
channels of real and imaginary part each) and the expected pairs (K,
FEWER_PEAKS, WEAK_PAIR and ANGLE, ANGLE_Y, PEAKM, PEAKE of four slots). The arm
angles come from the model, and the pairs from the pairing reference below.
"""

import argparse
import ctypes
import itertools
import os

import numpy as np

M_MAX = 16
A_ONE = 1 << 23
V_ONE = 1 << 20
FLAG_ZERO_SIGNAL = 4


def unitary(m):
    """Rows of Q^H: cosine of pair i at row 2i, sine at 2i + 1, center last."""
    n = m // 2
    q = np.zeros((m, m), dtype=complex)
    for i in range(n):
        q[2 * i, i] = 1
        q[2 * i, m - 1 - i] = 1
        q[2 * i + 1, i] = -1j
        q[2 * i + 1, m - 1 - i] = 1j
    q /= np.sqrt(2)
    if m & 1:
        q[m - 1, n] = 1
    return q


def covariance(rng, m, l, sources, snr_db, snapshots=1):
    """Real covariance of snapshots of l channels, smoothed over subarrays and summed."""
    qh = unitary(m)
    c = np.zeros((m, m))
    for _ in range(snapshots):
        x = np.zeros(l, dtype=complex)
        for u, power_db in sources:
            amp = 10 ** (power_db / 20) * np.exp(2j * np.pi * rng.random())
            x += amp * np.exp(1j * np.pi * np.arange(l) * u)
        sigma = 10 ** (-snr_db / 20)
        x += sigma * (rng.standard_normal(l) + 1j * rng.standard_normal(l)) / np.sqrt(2)
        for p in range(l - m + 1):
            y = qh @ x[p:p + m]
            c += np.outer(y.real, y.real) + np.outer(y.imag, y.imag)
    return c


# MDL of the arithmetic specification, kept apart from the model
LOG_TABLE = [round(4096 * np.log2(1 + f / 64)) for f in range(64)]
ENTROPY = [0] + [round(4096 * n * np.log2(n)) for n in range(1, 17)]
MEAN_MULT = [0, 65536] + [round(2 ** 17 / n) for n in range(2, 17)]


def lg(value):
    assert 1 <= value < 1 << 27
    lead = value.bit_length() - 1
    return 4096 * lead + LOG_TABLE[((value << 6) >> lead) - 64]


def sat40(value):
    return min(max(value, -(1 << 39)), (1 << 39) - 1)


def dot(a0, b0, a1, b1):
    """acc0 of a DOT request, with the operand ranges of the lanes."""
    assert all(-(1 << 23) <= a < 1 << 23 for a in (a0, a1))
    assert all(-(1 << 17) <= b < 1 << 17 for b in (b0, b1))
    return sat40(a0 * b0 + a1 * b1)


def rnd(value, shift):
    return (value + (1 << (shift - 1)) - (1 if value < 0 else 0)) >> shift


def mdl_reference(m, l, nx, kreq, flag, eig):
    """K and NOISE of a context: the model order section, with N = 2 (L - M + 1)(NX + 1)."""
    if flag & FLAG_ZERO_SIGNAL:
        return 0, 0
    lam = [max(int(e), 1) for e in eig[:m]]
    n_obs = 2 * (l - m + 1) * (nx + 1)
    rank = min(m, n_obs)
    if kreq:
        k = kreq
    else:
        best = None
        for order in range(min(4, rank - 1) + 1):
            tail = lam[order:rank]
            x = dot(lg(sum(tail)), rank - order,
                    -(ENTROPY[rank - order] + sum(lg(v) for v in tail)), 1)
            w = dot(x, 2 * n_obs, lg(n_obs), order * (2 * rank - order))
            if best is None or w < best:
                best, k = w, order
    count = m - k
    noise = rnd(min(sum(lam[k:]), (1 << 23) - 1) * MEAN_MULT[count], 16 if count == 1 else 17)
    return k, min(max(noise, -(1 << 23)), (1 << 23) - 1)


def quantize(rng, c, residue=True):
    """Sorted eigenvalue codes, their columns and V codes, columns shuffled."""
    m = c.shape[0]
    c = c * (0.375 / np.trace(c))
    lam, vec = np.linalg.eigh(c)
    order = np.argsort(-lam, kind="stable")
    lam = lam[order]
    vec = vec[:, order]
    vec *= np.where(rng.random(m) < 0.5, -1.0, 1.0)
    perm = rng.permutation(m)
    v = np.zeros((M_MAX, M_MAX), dtype=np.int64)
    idx = np.zeros(M_MAX, dtype=np.int64)
    eig = np.zeros(M_MAX, dtype=np.int64)
    for rank in range(m):
        col = perm[rank]
        idx[rank] = col
        code = int(round(lam[rank] * A_ONE))
        if residue and abs(code) < 4:
            code = int(rng.integers(-3, 3))
        eig[rank] = code
        v[:m, col] = np.clip(np.round(vec[:, rank] * V_ONE), -V_ONE, V_ONE - 1)
    eig[:m] = np.sort(eig[:m])[::-1]
    return eig, idx, v


def q15(value):
    code = int(round(value * 32768))
    return ((code + 32768) % 65536) - 32768


def steering(m, u):
    return unitary(m) @ np.exp(1j * np.pi * (np.arange(m) - (m - 1) / 2) * u)


def job_line(name, m, l, kreq, flag, start, step, count, eig, idx, v, nx=0):
    words = [name, m, l, nx, kreq, flag, start, step, count]
    words += mdl_reference(m, l, nx, kreq, flag, eig)
    words += [int(e) for e in eig] + [int(i) for i in idx] + [int(x) for x in v.reshape(-1)]
    return " ".join(str(w) for w in words)


def source_job(rng, name, m, l, kreq, start, step, count, sources, snr_db, flag=0, nx=0):
    eig, idx, v = quantize(rng, covariance(rng, m, l, sources, snr_db, nx + 1))
    return job_line(name, m, l, kreq, flag, q15(start), step, count, eig, idx, v, nx)


def vertex_job(rng):
    """Signal subspace holding a(u_b) with a slight excess, so D(u_b) clamps to zero."""
    m, start, step, count, bin_at = 16, -0.5, 512, 64, 20
    u = q15(start) / 32768 + bin_at * step / 32768
    r = steering(m, u).real
    cos_part = np.where(np.arange(m) % 2 == 0, r, 0.0)
    sin_part = np.where(np.arange(m) % 2 == 1, r, 0.0)
    basis, _ = np.linalg.qr(rng.standard_normal((m, m)))
    basis[:, 0] = cos_part / np.linalg.norm(cos_part) * (1 + 2 ** -12)
    basis[:, 1] = sin_part / np.linalg.norm(sin_part) * (1 + 2 ** -12)
    v = np.zeros((M_MAX, M_MAX), dtype=np.int64)
    v[:m, :m] = np.clip(np.round(basis * V_ONE), -V_ONE, V_ONE - 1)
    eig = np.zeros(M_MAX, dtype=np.int64)
    eig[:m] = [1 << 21, 1 << 20] + [1000 - 10 * i for i in range(m - 2)]
    idx = np.arange(M_MAX)
    return job_line("vertex", m, 32, 2, 0, q15(start), step, count, eig, idx, v)


class Spectrum:
    """D(u) of one bin in the model's arithmetic (LSB 2^-18), for signal vectors of V codes."""

    DOT = 2
    ROTATE = 0

    def __init__(self, path):
        self.lib = ctypes.CDLL(os.path.abspath(path))
        self.back = self.lib.ej_model_back_nx
        self.back.argtypes = [ctypes.c_int] * 8 + [ctypes.POINTER(ctypes.c_int32)] * 3 + \
            [ctypes.POINTER(ctypes.c_int)] * 2 + [ctypes.POINTER(ctypes.c_int32)] * 5 + \
            [ctypes.POINTER(ctypes.c_int)]
        self.back_arm = self.lib.ej_model_back_arm
        self.back_arm.argtypes = [ctypes.c_int] * 9 + [ctypes.POINTER(ctypes.c_int32)] * 3 + \
            [ctypes.POINTER(ctypes.c_int)] * 2 + [ctypes.POINTER(ctypes.c_int32)] * 5 + \
            [ctypes.POINTER(ctypes.c_int)] * 2

    def cordic_rotate(self, phase):
        out = [ctypes.c_int() for _ in range(4)]
        self.lib.ej_model_cordic(self.ROTATE, 1, 0, 0, phase, *[ctypes.byref(o) for o in out])
        return out[0].value, out[1].value

    def cordic_rotate_g1(self, phase):
        out = [ctypes.c_int() for _ in range(4)]
        self.lib.ej_model_cordic(self.ROTATE, 0, 0, 0, phase, *[ctypes.byref(o) for o in out])
        return out[0].value, out[1].value

    def dot(self, a0, a1, b0, b1, b2, b3):
        acc = [ctypes.c_int64(0), ctypes.c_int64(0)]
        out = [ctypes.c_int() for _ in range(3)]
        self.lib.ej_model_lane(self.DOT, 0, 0, a0, a1, b0, b1, b2, b3,
                               *[ctypes.byref(a) for a in acc], *[ctypes.byref(o) for o in out])
        return acc[0].value, acc[1].value

    def depth(self, m, columns, sine):
        weight = [[min(max((int(c[row]) + 4) >> 3, -(1 << 17)), (1 << 17) - 1) for row in range(m)]
                  for c in columns] + [[0] * m for _ in range(4 - len(columns))]
        proj = [weight[j][m - 1] << 21 if m & 1 else 0 for j in range(4)]
        for i in range(m // 2 - 1, -1, -1):
            x, y = self.cordic_rotate(((2 * i - m + 1) * sine * 128) & 0xFFFFFF)
            for lane in range(2):
                first, second = weight[2 * lane], weight[2 * lane + 1]
                acc = self.dot(x >> 1, y >> 1, first[2 * i], first[2 * i + 1], second[2 * i],
                               second[2 * i + 1])
                proj[2 * lane] += acc[0]
                proj[2 * lane + 1] += acc[1]
        q = [(p + (1 << 17)) >> 18 for p in proj]
        high = [v >> 6 for v in q]
        low = [v - 64 * h for v, h in zip(q, high)]
        squares = [self.dot(q[2 * j], q[2 * j + 1], high[2 * j], high[2 * j + 1], low[2 * j],
                            low[2 * j + 1]) for j in range(2)]
        square = 64 * (squares[0][0] + squares[1][0]) + squares[0][1] + squares[1][1]
        return min(max((m * (1 << 40) - square + (1 << 21)) >> 22, 0), (1 << 22) - 1)

    def run_back(self, m, l, nx, kreq, flag, start, step, count, eig, idx, v):
        def ints(values, n):
            return (ctypes.c_int32 * n)(*[int(x) for x in values])

        k, noise, flags = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
        out = [(ctypes.c_int32 * 4)() for _ in range(5)]
        self.back(m, l, nx, kreq, flag, start, step, count, ints(eig, 16), ints(idx, 16),
                  ints(np.asarray(v).reshape(-1), 256), ctypes.byref(k), ctypes.byref(noise),
                  *out, ctypes.byref(flags))
        return k.value, noise.value, list(out[2])[:k.value]

    def run_back_arm(self, m, l, nx, kreq, alt_m, start, step, count, eig, idx, v):
        def ints(values, n):
            return (ctypes.c_int32 * n)(*[int(x) for x in values])

        k, noise, flags, found = ctypes.c_int(), ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
        out = [(ctypes.c_int32 * 4)() for _ in range(5)]
        self.back_arm(m, l, nx, kreq, alt_m, 0, start, step, count, ints(eig, 16), ints(idx, 16),
                      ints(np.asarray(v).reshape(-1), 256), ctypes.byref(k), ctypes.byref(noise),
                      *out, ctypes.byref(flags), ctypes.byref(found))
        return k.value, noise.value, list(out[2])[:k.value]

    def angles(self, m, l, kreq, start, step, count, eig, idx, v):
        return self.run_back(m, l, 0, kreq, 0, start, step, count, eig, idx, v)[2]


def grid_code(start, step, b):
    return ((start + b * step + 32768) % 65536) - 32768


def plateau_job(seed, spectrum):
    """One signal vector between the steering vectors of bins b and b + 1, moved until
    the quantized D of the two bins is exactly equal."""
    m, l, start, step, count, b = 8, 16, q15(-0.3), 512, 40, 17
    sines = [grid_code(start, step, b + d) for d in (-1, 0, 1, 2)]
    left = steering(m, sines[1] / 32768).real
    right = steering(m, sines[2] / 32768).real
    # a generator of its own keeps the other jobs of the seed unchanged
    basis, _ = np.linalg.qr(np.random.default_rng([seed, 1]).standard_normal((m, m)))
    tilts = np.linspace(-2 ** -8, 2 ** -8, 4097)
    for tilt in tilts[np.argsort(np.abs(tilts), kind="stable")]:
        e = left * (1 + tilt) + right * (1 - tilt)
        e /= np.linalg.norm(e)
        column = np.clip(np.round(e * V_ONE), -V_ONE, V_ONE - 1).astype(np.int64)
        d = [spectrum.depth(m, [column], s) for s in sines]
        if d[1] == d[2] and d[0] > d[1] and d[3] > d[2]:
            break
    else:
        raise SystemExit("plateau: no signal vector gives equal D in bins 17 and 18")
    v = np.zeros((M_MAX, M_MAX), dtype=np.int64)
    v[:m, :m] = np.clip(np.round(basis * V_ONE), -V_ONE, V_ONE - 1)
    v[:m, 0] = column
    eig = np.zeros(M_MAX, dtype=np.int64)
    eig[:m] = [1 << 21] + [3000 - 100 * i for i in range(m - 1)]
    idx = np.arange(M_MAX)

    # the lower bin is the minimum and the vertex lies half a bin above it
    angles = spectrum.angles(m, l, 1, start, step, count, eig, idx, v)
    if angles != [sines[1] + step // 2]:
        raise SystemExit(f"plateau: model reports {angles}, expected {sines[1] + step // 2}")
    return job_line("plateau", m, l, 1, 0, start, step, count, eig, idx, v)


def flat_job(name, kreq, start, step, count):
    """A zero eigenvector gives D = M in every bin, so only the plateau rule decides."""
    m = 8
    eig = np.zeros(M_MAX, dtype=np.int64)
    eig[:m] = [1 << 21, 1 << 20, 1 << 19] + [100] * (m - 3)
    v = np.zeros((M_MAX, M_MAX), dtype=np.int64)
    return job_line(name, m, 16, kreq, 0, q15(start), step, count, eig, np.arange(M_MAX), v)


def directed(rng, seed, spectrum):
    jobs = [vertex_job(rng)]
    jobs.append(flat_job("flat", 2, -0.5, 256, 100))
    jobs.append(flat_job("flat_wrap", 1, -1.0, 512, 128))
    jobs.append(source_job(rng, "first_bin", 8, 16, 0, 0.3, 512, 40, [(0.3, 0)], 25))
    jobs.append(source_job(rng, "last_bin", 8, 16, 0, 0.3, 512, 40,
                           [(0.3 + 39 * 512 / 32768, 0)], 25))
    jobs.append(source_job(rng, "adjacent", 16, 32, 2, -0.25, 256, 128,
                           [(0.1, 0), (0.1 + 256 / 32768, 0)], 30))
    jobs.append(source_job(rng, "review_rank", 16, 16, 0, -1.0, 256, 256, [(0.2, 0)], 20))
    jobs.append(source_job(rng, "review_rank_l17", 16, 17, 0, -1.0, 256, 256, [(0.2, 0)], 20))
    jobs.append(source_job(rng, "review_wrap_k2", 16, 32, 2, -1.0, 256, 256,
                           [(0.99609375, 0), (0.3, -6)], 20))
    jobs.append(source_job(rng, "review_wrap_k1", 16, 32, 1, -1.0, 256, 256,
                           [(0.99609375, 0)], 20))
    jobs.append(source_job(rng, "zero_signal", 16, 32, 0, -1.0, 256, 256, [(0.2, 0)], 20,
                           FLAG_ZERO_SIGNAL))
    jobs.append(source_job(rng, "budget", 16, 32, 0, -1.0, 256, 256,
                           [(-0.3, 0), (0.25, 0)], 20))
    jobs.append(source_job(rng, "odd_center", 15, 24, 0, -0.9, 300, 200,
                           [(-0.2, 0), (0.4, -3)], 20))
    jobs.append(source_job(rng, "single_bin", 6, 12, 1, 0.1, 100, 1, [(0.1, 0)], 20))
    jobs.append(source_job(rng, "two_bin_wrap", 4, 8, 1, 0.0, 32768, 2, [(0.5, 0)], 20))
    jobs.append(plateau_job(seed, spectrum))
    return jobs


def random_job(rng, number):
    m = int(rng.integers(4, 17))
    l = int(rng.integers(m, 33))
    k = int(rng.integers(1, min(3, m - 1) + 1))
    count = int(rng.integers(1, 513))
    step_max = max(1, (65535 // max(count - 1, 1)))
    step = int(rng.integers(1, min(step_max, 1024) + 1))
    if rng.random() < 0.2 and count > 1:
        count = 1 << int(rng.integers(1, 10))
        step = 65536 // count
    start = rng.uniform(-1, 1)
    sources = [(rng.uniform(-1, 1), rng.uniform(-6, 0)) for _ in range(k)]
    kreq = 0 if rng.random() < 0.6 else int(rng.integers(1, min(4, m - 1) + 1))
    return source_job(rng, f"random{number}", m, l, kreq, start, step, count, sources,
                      float(rng.uniform(5, 30)))


def snapshot_jobs(seed):
    """Jobs of up to eight snapshots, where N and so r, kmax and lg(N) change with NX."""
    # a generator of its own keeps the other jobs of the seed unchanged
    rng = np.random.default_rng([seed, 2])
    jobs = []
    for nx in range(8):
        jobs.append(source_job(rng, f"nx{nx}_m16_l16", 16, 16, 0, -1.0, 256, 256,
                               [(0.2, 0), (-0.35, -3)], 20, nx=nx))
        jobs.append(source_job(rng, f"nx{nx}_m4_l32", 4, 32, 0, -0.5, 256, 200,
                               [(0.1, 0)], 10, nx=nx))
    for nx in (1, 3, 7):
        jobs.append(source_job(rng, f"nx{nx}_m16_l17", 16, 17, 0, -1.0, 256, 256,
                               [(0.3, 0), (-0.1, -2), (0.6, -4)], 15, nx=nx))
        jobs.append(source_job(rng, f"nx{nx}_m8_l12", 8, 12, 0, -0.8, 400, 100,
                               [(-0.4, 0), (0.35, -1)], 12, nx=nx))
    jobs.append(source_job(rng, "nx1_m12_l14", 12, 14, 0, -1.0, 256, 256,
                           [(0.05, 0), (0.5, 0)], 25, nx=1))
    jobs.append(source_job(rng, "nx5_m15_l24", 15, 24, 0, -0.9, 300, 200,
                           [(-0.2, 0), (0.4, -3)], 20, nx=5))
    jobs.append(source_job(rng, "nx6_m16_l32_kreq", 16, 32, 3, -1.0, 256, 256,
                           [(-0.3, 0), (0.25, 0)], 20, nx=6))
    jobs.append(source_job(rng, "nx7_zero_signal", 16, 16, 0, -1.0, 256, 256, [(0.2, 0)], 20,
                           FLAG_ZERO_SIGNAL, nx=7))

    # the same eigenvalues give K = 1 at NX = 0, 2 at NX = 1 to 6 and 3 at NX = 7
    basis, _ = np.linalg.qr(rng.standard_normal((4, 4)))
    v = np.zeros((M_MAX, M_MAX), dtype=np.int64)
    v[:4, :4] = np.clip(np.round(basis * V_ONE), -V_ONE, V_ONE - 1)
    eig = np.zeros(M_MAX, dtype=np.int64)
    eig[:4] = [2049859, 711547, 429434, 306328]
    for nx in range(8):
        jobs.append(job_line(f"nx{nx}_sweep", 4, 23, 0, 0, q15(-0.5), 512, 64, eig,
                             np.arange(M_MAX), v, nx))

    for number in range(16):
        m = int(rng.integers(4, 17))
        l = int(rng.integers(m, 33))
        k = int(rng.integers(1, min(3, m - 1) + 1))
        sources = [(rng.uniform(-1, 1), rng.uniform(-6, 0)) for _ in range(k)]
        kreq = 0 if rng.random() < 0.8 else int(rng.integers(1, min(4, m - 1) + 1))
        jobs.append(source_job(rng, f"nx_random{number}", m, l, kreq, rng.uniform(-1, 1), 256,
                               int(rng.integers(1, 257)), sources, float(rng.uniform(0, 30)),
                               nx=int(rng.integers(0, 8))))
    return jobs


# pairing of the arithmetic specification, kept apart from the model
CORDIC_ANGLES = [536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838,
                 5340245, 2670163, 1335087, 667544, 333772]
CORDIC_START_G1 = 163008225


def rotate_g1(phase):
    """ROTATE with g = 1: cos and sin of a 24-bit binary angle in Q2.22."""
    z, sign = phase & 0xFFFFFF, 1
    if ((z >> 23) & 1) != ((z >> 22) & 1):
        z, sign = z ^ 0x800000, -1
    z = (z - (1 << 24) if z & 0x800000 else z) << 8
    x, y = sign * CORDIC_START_G1, 0
    for i, angle in enumerate(CORDIC_ANGLES):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
    zr = (z * 25736) >> 17
    return ((x << 21) - (y >> 6) * zr + (1 << 26)) >> 27, ((y << 21) + (x >> 6) * zr + (1 << 26)) >> 27


def arm_channels(l, ly, arm):
    return list(range(l)) if arm == 0 else [0] + [l - 1 + j for j in range(1, ly)]


def beam(window, angle, channels, shift):
    """Rounded beam of one angle over the channels of its arm, both parts."""
    re = im = 0
    for element, channel in enumerate(channels):
        x_o, y_o = rotate_g1(element * angle * 256)
        c, s = (x_o + 32) >> 6, (y_o + 32) >> 6
        xr, xi = window[channel]
        re += xr * c + xi * s
        im += xi * c - xr * s
    assert max(abs(re), abs(im)) < 1 << 39
    result = ((re + (1 << (shift - 1))) >> shift, (im + (1 << (shift - 1))) >> shift)
    assert all(-(1 << 17) <= part < 1 << 17 for part in result)
    return result


def pair_reference(us, vs, l, ly, windows, job_exp):
    """K, FEWER_PEAKS, WEAK_PAIR and the four slots of the pairing section."""
    empty = [(0, 0, 0, 0)] * 4
    if not us or not vs:
        return 0, 1, 0, empty
    shift = 15 + (max(l, ly) - 1).bit_length()
    x_long = len(us) >= len(vs)
    n_long, n_short = (len(us), len(vs)) if x_long else (len(vs), len(us))
    l_long, l_short = (l, ly) if x_long else (ly, l)
    p = [[0] * len(vs) for _ in us]
    g = {}
    for window in windows:
        bx = [beam(window, u, arm_channels(l, ly, 0), shift) for u in us]
        by = [beam(window, v, arm_channels(l, ly, 1), shift) for v in vs]
        for i, b_i in enumerate(bx):
            for j, b_j in enumerate(by):
                p[i][j] += b_i[0] * b_j[0] + b_i[1] * b_j[1]
        long_beams = bx if x_long else by
        for i, k in itertools.combinations(range(n_long), 2):
            b_i, b_k = long_beams[i], long_beams[k]
            g[i, k] = g.get((i, k), 0) + b_i[0] * b_k[0] + b_i[1] * b_k[1]

    def power(i, m):
        return p[i][m] if x_long else p[m][i]

    best = None
    for m in itertools.product(range(n_short), repeat=n_long):
        if len(set(m)) != n_short:
            continue
        score = l_long * sum(power(i, m[i]) for i in range(n_long))
        if n_long != n_short:
            score -= l_short * sum(g[i, k] for i, k in itertools.combinations(range(n_long), 2)
                                   if m[i] == m[k])
        assert abs(score) < 1 << 45
        if best is None or score > best[0]:
            best = (score, m)
    m = best[1]
    order = sorted(range(n_long), key=lambda i: (-power(i, m[i]), i))
    slots, weak = [], 0
    for i in order:
        w = power(i, m[i])
        u, v = (us[i], vs[m[i]]) if x_long else (us[m[i]], vs[i])
        if w > 0:
            lead = w.bit_length() - 1
            slots.append((u, v, (w << 15) >> lead, lead + 2 * shift + job_exp - 54))
        else:
            weak = 1
            slots.append((u, v, 0, 0))
    return n_long, 0, weak, slots + empty[len(slots):]


def arm_covariance(snapshots, m):
    qh = unitary(m)
    c = np.zeros((m, m))
    for x in snapshots:
        for p in range(len(x) - m + 1):
            y = qh @ x[p:p + m]
            c += np.outer(y.real, y.real) + np.outer(y.imag, y.imag)
    return c


def pair_case(rng, spectrum, name, l, ly, m, my, nx, kreq, sources, snr_db, job_exp=6,
              grid=(-1.0, 256, 256), flat_x=False):
    """Snapshots of an L-shaped array, each arm's job line and the expected pairs."""
    channels = l + ly - 1
    snapshots = []
    for _ in range(nx + 1):
        x = np.zeros(channels, dtype=complex)
        for u, v, power_db in sources:
            amp = 10 ** (power_db / 20) * np.exp(2j * np.pi * rng.random())
            x[:l] += amp * np.exp(1j * np.pi * np.arange(l) * u)
            x[l:] += amp * np.exp(1j * np.pi * np.arange(1, ly) * v)
        sigma = 10 ** (-snr_db / 20)
        x += sigma * (rng.standard_normal(channels) + 1j * rng.standard_normal(channels)) / np.sqrt(2)
        snapshots.append(x)
    scale = 2 ** 14.5 / max(np.max(np.abs(np.r_[x.real, x.imag])) for x in snapshots)
    windows = []
    for x in snapshots:
        parts = [(int(np.clip(np.round(z.real * scale), -32768, 32767)),
                  int(np.clip(np.round(z.imag * scale), -32768, 32767))) for z in x]
        windows.append(parts + [(0, 0)] * (32 - channels))
    start, step, count = q15(grid[0]), grid[1], grid[2]
    lines, angles = [], []
    for arm, (size, length) in enumerate(((m, l), (my, ly))):
        arm_x = [np.array([x[c] for c in arm_channels(l, ly, arm)]) for x in snapshots]
        if arm == 0 and flat_x:
            eig = np.zeros(M_MAX, dtype=np.int64)
            eig[:size] = 1 << 19
            idx, v = np.arange(M_MAX), np.zeros((M_MAX, M_MAX), dtype=np.int64)
        else:
            eig, idx, v = quantize(rng, arm_covariance(arm_x, size))
        lines.append(job_line(f"{name}_arm{arm}", size, length, kreq, 0, start, step, count, eig,
                              idx, v, nx))
        other_m = my if arm == 0 else m
        angles.append(spectrum.run_back_arm(size, length, nx, kreq, other_m, start, step, count,
                                            eig, idx, v)[2])
    k, fewer, weak, slots = pair_reference(angles[0], angles[1], l, ly, windows, job_exp)
    numbers = [k, fewer, weak] + [n for slot in slots for n in slot]
    return "\n".join([f"{name} {l} {ly} {nx} {job_exp}"] + lines +
                      [" ".join(f"{re} {im}" for w in windows for re, im in w),
                       " ".join(str(n) for n in numbers)])


def pair_cases(seed, spectrum):
    # the model's ROTATE and this reference's must agree before the reference is trusted
    for phase in range(0, 1 << 24, 9973):
        if spectrum.cordic_rotate_g1(phase) != rotate_g1(phase):
            raise SystemExit(f"pairing reference: ROTATE of {phase} differs from the model")
    rng = np.random.default_rng([seed, 3])
    return [
        pair_case(rng, spectrum, "pair_two", 16, 16, 12, 12, 0, 2,
                  [(0.2, -0.3, 0), (-0.4, 0.25, 0)], 20),
        pair_case(rng, spectrum, "pair_three_on_two", 16, 16, 12, 12, 0, 3,
                  [(0.0, 0.0, 0), (0.3, 0.0, 0), (-0.3, 0.3, 0)], 25),
        pair_case(rng, spectrum, "pair_y_long", 16, 16, 12, 12, 1, 0,
                  [(0.1, -0.2, 0), (0.1, 0.4, 0)], 25),
        pair_case(rng, spectrum, "pair_nx3_l12_ly9", 12, 9, 8, 6, 3, 2,
                  [(-0.25, 0.5, 0), (0.35, -0.1, -3)], 20, job_exp=-14),
        pair_case(rng, spectrum, "pair_four", 16, 16, 12, 12, 1, 4,
                  [(-0.6, 0.1, 0), (-0.2, -0.5, 0), (0.25, 0.6, -2), (0.7, -0.1, -1)], 30),
        pair_case(rng, spectrum, "pair_four_spurious", 16, 16, 12, 12, 0, 4,
                  [(-0.6, 0.1, 0), (-0.2, -0.5, 0), (0.25, 0.1, 0), (0.7, 0.6, -1)], 30),
        pair_case(rng, spectrum, "pair_four_on_three", 16, 16, 12, 12, 3, 0,
                  [(-0.6, 0.1, 0), (-0.2, -0.5, 0), (0.25, 0.1, 0), (0.7, 0.6, -1)], 30),
        pair_case(rng, spectrum, "pair_l29_ly4", 29, 4, 16, 4, 7, 1, [(0.45, -0.3, 0)], 20,
                  job_exp=28),
        pair_case(rng, spectrum, "pair_no_x_angle", 8, 8, 6, 6, 0, 0, [(0.2, 0.3, 0)], 20,
                  flat_x=True),
        # one arm sees sources that share a direction on the other, so the counts differ
        pair_case(rng, spectrum, "pair_x1_y3", 16, 16, 12, 12, 3, 3,
                  [(0.2, -0.4, 0), (0.2, 0.1, 0), (0.2, 0.5, 0)], 30),
        pair_case(rng, spectrum, "pair_x1_y4", 16, 16, 12, 12, 3, 4,
                  [(0.2, -0.6, 0), (0.2, -0.2, 0), (0.2, 0.25, 0), (0.2, 0.7, 0)], 30),
        pair_case(rng, spectrum, "pair_x2_y4", 16, 16, 12, 12, 3, 4,
                  [(-0.3, -0.6, 0), (-0.3, -0.2, 0), (0.4, 0.25, 0), (0.4, 0.7, 0)], 30),
        pair_case(rng, spectrum, "pair_x4_y1", 16, 16, 12, 12, 3, 4,
                  [(-0.6, 0.2, 0), (-0.2, 0.2, 0), (0.25, 0.2, 0), (0.7, 0.2, 0)], 30),
        pair_case(rng, spectrum, "pair_x4_y2", 16, 16, 12, 12, 3, 4,
                  [(-0.6, -0.3, 0), (-0.2, -0.3, 0), (0.25, 0.4, 0), (0.7, 0.4, 0)], 30),
    ]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=40)
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--pairs", help="file of the pairing cases")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    spectrum = Spectrum(args.lib)
    jobs = directed(rng, args.seed, spectrum)
    jobs += [random_job(rng, i) for i in range(args.random)]
    jobs += snapshot_jobs(args.seed)

    # the reference and the model must agree before either is used as the expectation
    for line in jobs:
        words = line.split()
        m, l, nx, kreq, flag, start, step, count, ref_k, ref_noise = map(int, words[1:11])
        numbers = [int(w) for w in words[11:]]
        k, noise, _ = spectrum.run_back(m, l, nx, kreq, flag, start, step, count, numbers[:16],
                                        numbers[16:32], numbers[32:])
        if (k, noise) != (ref_k, ref_noise):
            raise SystemExit(f"{words[0]}: MDL reference gives K {ref_k} NOISE {ref_noise}, "
                             f"the model K {k} NOISE {noise}")
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"{len(jobs)}\n")
        for line in jobs:
            out.write(line + "\n")
    if args.pairs:
        cases = pair_cases(args.seed, spectrum)
        with open(args.pairs, "w", encoding="ascii") as out:
            out.write(f"{len(cases)}\n")
            for case in cases:
                out.write(case + "\n")


if __name__ == "__main__":
    main()
