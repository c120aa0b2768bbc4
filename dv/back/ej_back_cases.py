#!/usr/bin/env python3
"""Write the job list of the model-order and spectrum testbench.

Each job is one line: name, M, L, KREQ, FLAG, START, STEP, COUNT, the 16
sorted eigenvalue codes, their 16 column indices and the 256 codes of V
(row-major). The matrix is the real unitary covariance of one snapshot with
spatial smoothing, as the chain forms it, scaled so that its trace lies in
[1/4, 1/2) of the A format.
"""

import argparse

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


def covariance(rng, m, l, sources, snr_db):
    """Real covariance of one snapshot of l channels, smoothed over subarrays."""
    x = np.zeros(l, dtype=complex)
    for u, power_db in sources:
        amp = 10 ** (power_db / 20) * np.exp(2j * np.pi * rng.random())
        x += amp * np.exp(1j * np.pi * np.arange(l) * u)
    sigma = 10 ** (-snr_db / 20)
    x += sigma * (rng.standard_normal(l) + 1j * rng.standard_normal(l)) / np.sqrt(2)
    qh = unitary(m)
    c = np.zeros((m, m))
    for p in range(l - m + 1):
        y = qh @ x[p:p + m]
        c += np.outer(y.real, y.real) + np.outer(y.imag, y.imag)
    return c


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


def job_line(name, m, l, kreq, flag, start, step, count, eig, idx, v):
    words = [name, m, l, kreq, flag, start, step, count]
    words += [int(e) for e in eig] + [int(i) for i in idx] + [int(x) for x in v.reshape(-1)]
    return " ".join(str(w) for w in words)


def source_job(rng, name, m, l, kreq, start, step, count, sources, snr_db, flag=0):
    eig, idx, v = quantize(rng, covariance(rng, m, l, sources, snr_db))
    return job_line(name, m, l, kreq, flag, q15(start), step, count, eig, idx, v)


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


def flat_job(name, kreq, start, step, count):
    """A zero eigenvector gives D = M in every bin, so only the plateau rule decides."""
    m = 8
    eig = np.zeros(M_MAX, dtype=np.int64)
    eig[:m] = [1 << 21, 1 << 20, 1 << 19] + [100] * (m - 3)
    v = np.zeros((M_MAX, M_MAX), dtype=np.int64)
    return job_line(name, m, 16, kreq, 0, q15(start), step, count, eig, np.arange(M_MAX), v)


def directed(rng):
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=40)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    jobs = directed(rng) + [random_job(rng, i) for i in range(args.random)]
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"{len(jobs)}\n")
        for line in jobs:
            out.write(line + "\n")


if __name__ == "__main__":
    main()
