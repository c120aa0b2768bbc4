#!/usr/bin/env python3
"""Float references for the bit-exact model.

The model library is loaded through ctypes. eigh_of_model() returns the
quantized matrix A that the model hands to its eigensolver, the model's
eigenvalues and V, and SciPy's float64 eigendecomposition of the same A.
music() is a float64 unitary MUSIC with forward-backward spatial smoothing on
the descriptor's grid, with the same minimum rule and parabolic refinement as
the hardware. music_2d() is the float64 form of a 2-D job on the L-shaped
subarray: one such scan on each arm with the arm's model order, then the
least-squares pairing of the u and v estimates.

    python3 dv/scen/float_ref.py --lib build/model/libejmodel.so \\
        --cases dv/tests/cases/every_m.hex --job 5
"""

import argparse
import ctypes
import itertools
import os

import numpy as np
from scipy import linalg

import gen_scenarios as scen

Q15 = 32768
A_ONE = 1 << 23
V_ONE = 1 << 20
STRIDE = 16


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(os.path.abspath(path))
        i32 = ctypes.POINTER(ctypes.c_int32)
        u8 = ctypes.POINTER(ctypes.c_uint8)
        self.lib.ej_model_job.argtypes = [i32, u8, u8, ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                          ctypes.c_int, u8]
        self.lib.ej_model_job_trace.argtypes = [i32] * 6 + [ctypes.POINTER(ctypes.c_int)] * 3

    def job(self, cfg, desc, snap, ring=0, index=0):
        cfg_c = (ctypes.c_int32 * 256)(*cfg)
        desc_c = (ctypes.c_uint8 * 32)(*desc)
        snap_c = (ctypes.c_uint8 * 1024)(*snap)
        rec = (ctypes.c_uint8 * 64)()
        self.lib.ej_model_job(cfg_c, desc_c, snap_c, ring, index, 0, 0, rec)
        return bytes(rec)

    def trace(self):
        arrays = [(ctypes.c_int32 * n)() for n in (512, 256, 256, 256, 16, 16)]
        scalars = [ctypes.c_int() for _ in range(3)]
        self.lib.ej_model_job_trace(*arrays, *[ctypes.byref(s) for s in scalars])
        names = ("snap_prep", "a_in", "a_out", "v_out", "eig", "idx")
        out = {name: np.array(a[:], dtype=np.int64) for name, a in zip(names, arrays)}
        out["trace"], out["blk_exp"], out["sweeps"] = (s.value for s in scalars)
        return out


def record(rec):
    """Fields of a 64-byte record."""
    def signed(value, bits):
        return value - (1 << bits) if value >> (bits - 1) else value

    k = rec[5]
    return {
        "tag": int.from_bytes(rec[0:4], "little"),
        "code": rec[4] & 7,
        "flags": (rec[4] >> 4) & 7,
        "k": k,
        "sweeps": rec[6],
        "exp": signed(rec[7], 8),
        "angles": [signed(int.from_bytes(rec[16 + 2 * j:18 + 2 * j], "little"), 16) / Q15
                   for j in range(k)],
        "peakm": [int.from_bytes(rec[24 + 2 * j:26 + 2 * j], "little") for j in range(k)],
        "peake": [signed(rec[32 + j], 8) for j in range(k)],
        "eig": [signed(int.from_bytes(rec[40 + 4 * j:44 + 4 * j], "little"), 32) for j in range(k)],
    }


def eigh_of_model(model, cfg, job):
    """Runs one job and compares the model's eigensolver with numpy on its A."""
    rec = model.job(cfg, scen.desc_bytes(job), scen.job_snap_bytes(job))
    t = model.trace()
    m = job["m"]
    a_in = t["a_in"].reshape(STRIDE, STRIDE)[:m, :m].astype(float)
    a_out = t["a_out"].reshape(STRIDE, STRIDE)[:m, :m].astype(float)
    v_out = t["v_out"].reshape(STRIDE, STRIDE)[:m, :m].astype(float) / V_ONE
    w_float = np.linalg.eigh(a_in)[0][::-1]
    w_model = np.sort(np.diag(a_out))[::-1]
    return {"rec": record(rec), "a_in": a_in, "a_out": a_out, "v": v_out,
            "w_float": w_float, "w_model": w_model, "sweeps": t["sweeps"]}


def grid_sines(start, step, count):
    codes = (start + step * np.arange(count)) & 0xFFFF
    return np.where(codes >= Q15, codes - 2 * Q15, codes) / Q15


def spectrum_float(x, l, m, k, sines):
    """D(u) = M - |E_s^H a(u)|^2 with forward-backward spatial smoothing.

    x is one snapshot or a list of them, whose covariances are summed.
    """
    cells = x if isinstance(x, list) else [x]
    r = np.zeros((m, m), dtype=complex)
    for cell in cells:
        for p in range(l - m + 1):
            sub = cell[p:p + m]
            r += np.outer(sub, sub.conj())
    exchange = np.eye(m)[::-1]
    r = (r + exchange @ r.conj() @ exchange) / 2
    w, e = linalg.eigh(r)
    signal = e[:, np.argsort(w)[::-1][:k]]
    phase = np.pi * np.outer(np.arange(m) - (m - 1) / 2, sines)
    steer = np.exp(1j * phase)
    proj = signal.conj().T @ steer
    return np.maximum(m - np.sum(np.abs(proj) ** 2, axis=0), 0.0)


def music(x, l, m, k, start, step, count):
    """Angles (strongest first) with the hardware's minimum and refinement rules."""
    sines = grid_sines(start, step, count)
    return scan(spectrum_float(x, l, m, k, sines), sines, step, count, k)


def smoothed_cov(cells, l, m):
    """Forward-backward averaged covariance of the M-element subarrays."""
    r = np.zeros((m, m), dtype=complex)
    for cell in cells:
        for p in range(l - m + 1):
            sub = cell[p:p + m]
            r += np.outer(sub, sub.conj())
    exchange = np.eye(m)[::-1]
    return (r + exchange @ r.conj() @ exchange) / 2


def mdl_order(w, m, observations):
    """MDL estimate on the r = min(M, N) largest eigenvalues.

    Each eigenvalue is floored at one LSB of the 24-bit matrix, whose trace is
    scaled into [1/4, 1/2), as the hardware takes codes below 1 as 1.
    """
    w = np.sort(np.asarray(w, dtype=float))[::-1]
    trace = np.sum(w)
    if trace <= 0:
        return 0
    exponent = -np.floor(np.log2(trace)) - 2
    w = np.maximum(w * 2.0 ** (exponent + 23), 1.0)
    r = min(m, observations)
    best, best_k = None, 0
    for k in range(min(4, r - 1) + 1):
        tail = w[k:r]
        x = (r - k) * (np.log2(np.mean(tail)) - np.mean(np.log2(tail)))
        value = observations * x + k * (2 * r - k) / 2 * np.log2(observations)
        if best is None or value < best:
            best, best_k = value, k
    return best_k


def scan(d, sines, step, count, k):
    """Minima of D with the hardware's rules, refined, strongest first."""
    circle = count * step == 2 * Q15
    found = []
    for b in range(count):
        left = b - 1 if b > 0 else (count - 1 if circle else None)
        right = b + 1 if b < count - 1 else (0 if circle else None)
        if (left is None or d[b] < d[left]) and (right is None or d[b] <= d[right]):
            found.append(b)
    found = sorted(found, key=lambda b: (d[b], b))[:k]
    peaks = []
    for b in found:
        left = b - 1 if b > 0 else (count - 1 if circle else None)
        right = b + 1 if b < count - 1 else (0 if circle else None)
        delta = 0.0
        vertex = d[b]
        if left is not None and right is not None:
            num = d[left] - d[right]
            den = d[left] - 2 * d[b] + d[right]
            delta = float(np.clip(num / den / 2, -0.5, 0.5)) if den > 0 else 0.0
            vertex = max(d[b] - num * delta / 4, 0.0)
        u = sines[b] + delta * step / Q15
        u = (u + 1) % 2 - 1
        peaks.append((vertex, u))
    peaks.sort(key=lambda p: p[0])
    return [u for _, u in peaks]


def arm_music(cells, l, m, kreq, start, step, count):
    """One arm of a 2-D job: K is the MDL estimate, limited by a non-zero
    KREQ, and the angles are those of the scan, strongest first."""
    r = smoothed_cov(cells, l, m)
    w, e = linalg.eigh(r)
    if np.sum(w) <= 0:
        return []
    k = mdl_order(w, m, 2 * (l - m + 1) * len(cells))
    if kreq:
        k = min(k, kreq)
    if k == 0:
        return []
    signal = e[:, np.argsort(w)[::-1][:k]]
    sines = grid_sines(start, step, count)
    phase = np.pi * np.outer(np.arange(m) - (m - 1) / 2, sines)
    proj = signal.conj().T @ np.exp(1j * phase)
    d = np.maximum(m - np.sum(np.abs(proj) ** 2, axis=0), 0.0)
    return scan(d, sines, step, count, k)


def arms(cells, l, ly):
    """The x arm (channels 0 to L - 1) and the y arm (the corner, then
    channels L to L + LY - 2) of every snapshot."""
    xs = [cell[:l] for cell in cells]
    ys = [np.concatenate(([cell[0]], cell[l:l + ly - 1])) for cell in cells]
    return xs, ys


def beams(arm_cells, angles):
    """a(u)^H x of every snapshot (rows) and angle (columns), referred to
    the corner element."""
    length = len(arm_cells[0])
    steer = np.exp(1j * np.pi * np.outer(np.arange(length), angles))
    return np.array([steer.conj().T @ cell for cell in arm_cells])


def onto_maps(long_count, short_count):
    """Maps from the long arm's angles onto the short arm's, in the order
    of (map[0], map[1], ...) read as digits."""
    for digits in itertools.product(range(short_count), repeat=long_count):
        if len(set(digits)) == short_count:
            yield digits


def pair(xs, ys, us, vs):
    """Least-squares pairing: (u, v, P) of every pair, largest P first."""
    if not us or not vs:
        return []
    bx = beams(xs, us)
    by = beams(ys, vs)
    p = np.real(bx.T @ by.conj())
    x_long = len(us) >= len(vs)
    long_beams, long_len, short_len = (bx, len(xs[0]), len(ys[0])) if x_long else \
        (by, len(ys[0]), len(xs[0]))
    p_long = p if x_long else p.T
    g = np.real(long_beams.T @ long_beams.conj())
    best, best_map = None, None
    for mapping in onto_maps(p_long.shape[0], p_long.shape[1]):
        total_p = sum(p_long[i, j] for i, j in enumerate(mapping))
        total_g = sum(g[i, k] for i in range(len(mapping)) for k in range(i + 1, len(mapping))
                      if mapping[i] == mapping[k])
        value = long_len * total_p - short_len * total_g
        if best is None or value > best:
            best, best_map = value, mapping
    pairs = []
    for i, j in enumerate(best_map):
        if x_long:
            pairs.append((us[i], vs[j], p[i, j]))
        else:
            pairs.append((us[j], vs[i], p[j, i]))
    pairs.sort(key=lambda t: -t[2])
    return pairs


def music_2d(cells, l, ly, m, my, kreq, start, step, start_y, step_y, count):
    """Pairs (u, v, P) of a 2-D job, largest P first, none if an arm found
    no angle."""
    xs, ys = arms(cells, l, ly)
    us = arm_music(xs, l, m, kreq, start, step, count)
    vs = arm_music(ys, ly, my, kreq, start_y, step_y, count)
    return pair(xs, ys, us, vs)


def record_2d(rec):
    """Fields of a 2-D record."""
    def signed(value, bits):
        return value - (1 << bits) if value >> (bits - 1) else value

    k = rec[5]
    angle = [signed(int.from_bytes(rec[16 + 2 * j:18 + 2 * j], "little"), 16) / Q15
             for j in range(4)]
    angle_y = [signed(int.from_bytes(rec[40 + 2 * j:42 + 2 * j], "little"), 16) / Q15
               for j in range(4)]
    return {
        "tag": int.from_bytes(rec[0:4], "little"),
        "code": rec[4] & 7,
        "weak_pair": (rec[4] >> 3) & 1,
        "flags": (rec[4] >> 4) & 7,
        "two_d": rec[4] >> 7,
        "k": k,
        "sweeps": (rec[6], rec[36]),
        "exp": (signed(rec[7], 8), signed(rec[37], 8)),
        "pairs": [(angle[j], angle_y[j]) for j in range(min(k, 4))],
        "power": [(int.from_bytes(rec[24 + 2 * j:26 + 2 * j], "little"), signed(rec[32 + j], 8))
                  for j in range(min(k, 4))],
    }


def load_cases(path):
    """Jobs of a case file written by gen_scenarios.py."""
    words = []
    with open(path) as f:
        for line in f:
            line = line.split("//")[0]
            words += [int(w, 16) for w in line.split()]
    size = words[1] or 40
    jobs = []
    for n in range(words[0]):
        w = words[8 + size * n:8 + size * (n + 1)]
        nx = w[5]
        cells = []
        for cell in range(nx + 1):
            snap = w[8 + 32 * cell:40 + 32 * cell]
            cells.append((np.array([((v & 0xFFFF) ^ 0x8000) - 0x8000 for v in snap]),
                          np.array([((v >> 16) ^ 0x8000) - 0x8000 for v in snap])))
        start = ((w[2] & 0xFFFF) ^ 0x8000) - 0x8000
        job = {"tag": w[0], "l": w[1] & 0xFF, "m": (w[1] >> 8) & 0xFF,
               "k": (w[1] >> 16) & 0xFF, "calset": w[1] >> 24, "start": start,
               "step": w[2] >> 16, "count": w[3], "urgent": w[4] & 1, "re": cells[0][0],
               "im": cells[0][1], "angles": []}
        if nx:
            job.update(nx=nx, stride=((w[6] ^ 0x80000000) - 0x80000000), cells=cells[1:])
        if (w[4] >> 8) & 0xFF:
            job.update(my=(w[4] >> 8) & 0xFF, ly=(w[4] >> 16) & 0xFF,
                       start_y=((w[7] & 0xFFFF) ^ 0x8000) - 0x8000, step_y=w[7] >> 16)
        jobs.append(job)
    return jobs


def main():
    parser = argparse.ArgumentParser(description="model against float64 on one job")
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--cases", default="dv/tests/cases/every_m.hex")
    parser.add_argument("--job", type=int, default=0)
    parser.add_argument("--thresh", type=int, default=16)
    parser.add_argument("--load", type=int, default=0)
    args = parser.parse_args()

    model = Model(args.lib)
    job = load_cases(args.cases)[args.job]
    cfg = scen.cfg_image(args.thresh, args.load)
    result = eigh_of_model(model, cfg, job)
    lam_max = max(abs(result["w_float"][0]), 1.0)
    print(f"M {job['m']} L {job['l']} K {job['k']} sweeps {result['sweeps']}")
    print("eigenvalues, model  :", " ".join(f"{v:.0f}" for v in result["w_model"]))
    print("eigenvalues, float64:", " ".join(f"{v:.1f}" for v in result["w_float"]))
    err = np.max(np.abs(result["w_model"] - result["w_float"])) / lam_max
    orth = np.max(np.abs(result["v"].T @ result["v"] - np.eye(job["m"])))
    print(f"worst eigenvalue error {err:.3e} of lambda_max, max|V^T V - I| {orth:.3e}")
    k = result["rec"]["k"]
    x = [re + 1j * im for re, im in scen.job_cells(job)]
    ref = music(x, job["l"], job["m"], k, job["start"], job["step"], job["count"])
    print("angles, model  :", " ".join(f"{u:+.5f}" for u in result["rec"]["angles"]))
    print("angles, float64:", " ".join(f"{u:+.5f}" for u in ref))


if __name__ == "__main__":
    main()
