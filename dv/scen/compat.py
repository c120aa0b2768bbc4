#!/usr/bin/env python3
"""Descriptors of an earlier release through the model of that release and the current one.

The model of a release is taken from the git history and built in a
temporary folder, so this script needs a clone with its history.

Release 1.0 descriptors have NX and STRIDE zero, and so are the reserved
bytes unless the descriptor is drawn to break that release 1.0 check. No
snapshot runs past 2^40 - 1, because release 1.0 read such a snapshot
wrapped round to address 0 and the current block finds it MALFORMED.

Release 1.1 descriptors are 1-D jobs of up to eight snapshots, with MY and
bytes 28 to 31 zero. The model of release 1.1 gets the register image that
it knows, with word 2 zero, and the current model gets the same image with
Y_ARM drawn from 0 to 29, which such a job must not read.

Release 1.2 descriptors use every field of that release, 2-D jobs included,
and the register image carries Y_ARM. A descriptor drawn to break the CALSET
check never holds 16 to 19 in byte 15, because bits 5:4 of that byte select
the method from the next release on, and those values then describe a
computed TLS-ESPRIT job. Release 1.0 and 1.1 descriptors are drawn as those
releases allow, so one that breaks the CALSET check with 16 to 19 is
counted apart, and it passes only if the current model computes it.
"""

import argparse
import ctypes
import io
import multiprocessing
import os
import subprocess
import sys
import tarfile
import tempfile

import numpy as np

import gen_2d
import gen_scenarios as scen

# commit of each release whose descriptors are kept
RELEASES = {"1.0": "1e57bb0", "1.1": "4209d7d", "1.2": "c52ce5d"}
CASE_RELEASES = ("1.0", "1.2")
LY_MAX = 29
ADDR_W = 40
CFG_LY = scen.CFG_LY
GROUP_JOBS = 16
SLOW_JOBS = 2
CAL_ONE = 1 << 14
EXTREMES = (-32768, -32767, -1, 0, 1, 32766, 32767)

# rings and records of the top-level testbench, which no snapshot may overlap
TB_WINDOW = (0x1_0000, 0x2_0000_0000)

# malformed rules of release 1.0 that a drawn descriptor can break. A map
# entry at or above L is not drawn as a rule, because a permuted map breaks
# it for every L below 32.
DRAWN_RULES = ("m", "l", "k", "calset", "count", "span", "reserved", "addr_low", "addr_high")
RULES = DRAWN_RULES + ("map",)

# malformed rules of release 1.2 for any job, those of a 1-D job alone, and
# those of a 2-D job alone
RULES_12 = ("m", "l", "k", "calset", "count", "span", "addr_low", "addr_high", "nx", "stride_low",
            "stride_zero", "reach")
RULES_12_1D = ("y_grid",)
RULES_12_2D = ("my", "ly", "channels", "k_y", "span_y")
ALL_RULES_12 = RULES_12 + RULES_12_1D + RULES_12_2D + ("map",)

# malformed rules of release 1.1 that hold with MY and bytes 28 to 31 zero
RULES_11 = RULES_12
ALL_RULES_11 = RULES_11 + ("map",)

# bus word of a job in the case file
BUS_DESC = 1
BUS_SNAP = 2
BUS_DECERR = 4
BUS_BEAT_LSB = 8
BUS_SNAPSHOT_LSB = 16

CODES = ("OK", "MALFORMED", "DESC_ERROR", "SNAP_ERROR")
FLAG_CAP = 1
FLAG_FEWER = 2
FLAG_ZERO = 4
STATUS_WEAK_PAIR = 0x08
STATUS_TWO_D = 0x80

# fields of a record: name, offset, bytes, signed
RECORD_FIELDS = [("tag", 0, 4, False), ("status", 4, 1, False), ("k", 5, 1, False),
                 ("sweeps", 6, 1, False), ("exp", 7, 1, True), ("sat", 8, 4, False),
                 ("noise", 12, 4, True)]
RECORD_FIELDS += [(f"angle{n}", 16 + 2 * n, 2, True) for n in range(4)]
RECORD_FIELDS += [(f"peakm{n}", 24 + 2 * n, 2, False) for n in range(4)]
RECORD_FIELDS += [(f"peake{n}", 32 + n, 1, True) for n in range(4)]
RECORD_FIELDS += [(f"eig{n}", 40 + 4 * n, 4, True) for n in range(4)]
RECORD_FIELDS += [("reserved36", 36, 4, False), ("reserved56", 56, 8, False)]

# the same for a 2-D record
RECORD_FIELDS_2D = RECORD_FIELDS[:7]
RECORD_FIELDS_2D += [f for f in RECORD_FIELDS if f[0][:-1] in ("angle", "peakm", "peake")]
RECORD_FIELDS_2D += [("sweeps_y", 36, 1, False), ("exp_y", 37, 1, True), ("reserved38", 38, 2, False)]
RECORD_FIELDS_2D += [(f"angle_y{n}", 40 + 2 * n, 2, True) for n in range(4)]
RECORD_FIELDS_2D += [("noise_y", 48, 4, True), ("reserved52", 52, 12, False)]


def repo_root():
    here = os.path.dirname(os.path.abspath(__file__))
    return subprocess.run(["git", "-C", here, "rev-parse", "--show-toplevel"], check=True,
                          capture_output=True, text=True).stdout.strip()


def build_release(work, release):
    """Builds the model library of a release in work and returns its path."""
    tar = subprocess.run(["git", "-C", repo_root(), "archive", release, "dv/model"], check=True,
                         capture_output=True).stdout
    with tarfile.open(fileobj=io.BytesIO(tar)) as archive:
        archive.extractall(work)
    subprocess.run(["make", "-s", "-C", work, "-f", "dv/model/rules.mk", "BUILD=build", "model-lib"],
                   check=True, stdout=subprocess.DEVNULL)
    return os.path.join(work, "build", "model", "libejmodel.so")


class Model:
    """ej_model_job of one model library."""

    def __init__(self, path, snap_bytes):
        # each library keeps its own symbols, because both define the same names
        mode = ctypes.RTLD_LOCAL | getattr(os, "RTLD_DEEPBIND", 0)
        self.lib = ctypes.CDLL(os.path.abspath(path), mode=mode)
        i32 = ctypes.POINTER(ctypes.c_int32)
        u8 = ctypes.POINTER(ctypes.c_uint8)
        self.lib.ej_model_job.argtypes = [i32, u8, u8, ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                          ctypes.c_int, u8]
        self.snap_bytes = snap_bytes

    def record(self, cfg, job, padding=b""):
        cfg_c = (ctypes.c_int32 * 256).from_buffer_copy(np.array(cfg, dtype="<u4").tobytes())
        desc_c = (ctypes.c_uint8 * 32).from_buffer_copy(job["desc"])
        snap = (job["snap"] + padding).ljust(self.snap_bytes, b"\0")[:self.snap_bytes]
        snap_c = (ctypes.c_uint8 * self.snap_bytes).from_buffer_copy(snap)
        rec = (ctypes.c_uint8 * 64)()
        self.lib.ej_model_job(cfg_c, desc_c, snap_c, job["ring"], job["index"],
                              int(job["bus"] & BUS_DESC != 0), int(job["bus"] & BUS_SNAP != 0), rec)
        return bytes(rec)


# descriptors that tell the releases apart, and the code of each release
PROBES = {"nx": "a descriptor with NX = 1", "my": "a 2-D descriptor"}
PROBE_CODES = {"1.0": {"nx": 1}, "1.1": {"nx": 0, "my": 1}, "1.2": {"my": 0}}


def probe_job(probe):
    desc = bytearray(32)
    desc[0:8] = (0x1000).to_bytes(8, "little")
    desc[12:16] = bytes([8, 4, 1, 0])
    desc[20] = 8
    if probe == "nx":
        cfg = scen.cfg_image(16, 0)
        desc[22] = 1
        desc[24:28] = (128).to_bytes(4, "little")
    else:
        cfg = scen.cfg_image(16, 0, ly=4)
        desc[23] = 4
    job = {"desc": bytes(desc), "snap": bytes(range(128)), "ring": 0, "index": 0, "bus": 0}
    return cfg, job


def check_release(release, release_model, current_model=None):
    """Fails unless the libraries are those of the release and of a later tree.

    Release 1.0 finds byte 22 (NX) reserved, so it stops a descriptor with
    NX = 1 that the current model computes. Release 1.1 finds byte 23 (MY)
    reserved, so a 2-D descriptor tells release 1.2 apart from it.
    """
    for probe, code in PROBE_CODES[release].items():
        cfg, job = probe_job(probe)
        seen = release_model.record(cfg, job)[4] & 7
        if seen != code:
            raise SystemExit(f"the release {release} library gave code {seen} for {PROBES[probe]}, "
                             f"not {code}")
        if current_model is not None and current_model.record(cfg, job, job["snap"])[4] & 7 != 0:
            raise SystemExit(f"the current library did not compute {PROBES[probe]}")


def draw_cal(rng):
    kind = rng.choice(["unity", "gains", "full", "extreme", "zero", "mixed"],
                      p=[0.3, 0.25, 0.17, 0.15, 0.03, 0.1])
    words = []
    for _ in range(scen.CHANNELS):
        pick = kind if kind != "mixed" else rng.choice(["unity", "gains", "full", "extreme", "zero"])
        if pick == "unity":
            re, im = CAL_ONE, 0
        elif pick == "gains":
            g = rng.uniform(0.5, 1.9) * np.exp(1j * rng.uniform(-np.pi, np.pi))
            words.append(scen.cal_word(np.complex128(g)))
            continue
        elif pick == "full":
            re, im = (int(v) for v in rng.integers(-32768, 32768, 2))
        elif pick == "extreme":
            re, im = (int(v) for v in rng.choice(EXTREMES, 2))
        else:
            re, im = 0, 0
        words.append(((im & 0xFFFF) << 16) | (re & 0xFFFF))
    if kind == "extreme" and rng.random() < 0.3:
        value = int(rng.choice([-32768, 32767]))
        words = [((value & 0xFFFF) << 16) | (value & 0xFFFF)] * scen.CHANNELS
    return str(kind), words


# channel maps of successive groups
MAP_KINDS = ("identity", "below", "permutation", "below", "identity")


def draw_cfg(rng, map_kind):
    """A register image and the kinds of its calibration sets."""
    thresh = int(rng.integers(12, 21)) if rng.random() < 0.7 else int(rng.integers(0, 32))
    draw = rng.random()
    if draw < 0.4:
        load = 0
    elif draw < 0.85:
        load = int(rng.integers(1, 11))
    else:
        load = int(rng.integers(11, 64))

    # a map whose entry m is at most m suits every L
    if map_kind == "identity":
        chmap = list(range(scen.CHANNELS))
    elif map_kind == "below":
        chmap = [int(rng.integers(0, m + 1)) for m in range(scen.CHANNELS)]
    else:
        chmap = [int(v) for v in rng.permutation(scen.CHANNELS)]

    cal = []
    cal_kinds = []
    for _ in range(4):
        name, words = draw_cal(rng)
        cal_kinds.append(name)
        cal += words
    return scen.cfg_image(thresh, load, chmap, cal), cal_kinds


SNAP_KINDS = ["sources", "noise", "gauss", "extreme", "zero", "zero_mapped", "tiny"]
SNAP_WEIGHTS = [0.45, 0.1, 0.1, 0.15, 0.05, 0.03, 0.12]
AMPLITUDES = [3.0, 40.0, 900.0, 6000.0, 20000.0, 32767.0]


def draw_snapshot(rng, chmap, l):
    """32 channels of int16 pairs and the kind of the draw."""
    kind = str(rng.choice(SNAP_KINDS, p=SNAP_WEIGHTS))
    if kind == "sources":
        sources = int(rng.integers(1, 5))
        angles = list(rng.uniform(-1, 1, sources))
        powers = [0.0] + list(rng.uniform(-20, 0, sources - 1))
        snr = None if rng.random() < 0.1 else float(rng.uniform(-5, 60))
        amplitude = float(rng.choice(AMPLITUDES))
        x = scen.snapshot(rng, angles, powers, snr, amplitude, coherent=bool(rng.random() < 0.2))
        re, im = scen.quantize(x)
        return kind, np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)
    re, im = plain_snapshot(rng, kind, chmap, l)
    return kind, re, im


def plain_snapshot(rng, kind, chmap, l):
    """32 channels of a draw without sources, of which the first l are mapped."""
    n = scen.CHANNELS
    if kind == "noise":
        re, im = rng.integers(-32768, 32768, n), rng.integers(-32768, 32768, n)
    elif kind == "gauss":
        sigma = 10 ** rng.uniform(0, 4)
        re = np.clip(np.round(rng.normal(0, sigma, n)), -32768, 32767)
        im = np.clip(np.round(rng.normal(0, sigma, n)), -32768, 32767)
    elif kind == "extreme":
        style = int(rng.integers(0, 4))
        if style == 0:
            value = int(rng.choice([-32768, 32767]))
            re, im = np.full(n, value), np.full(n, value)
        elif style == 1:
            re, im = np.full(n, -32768), np.full(n, 32767)
        elif style == 2:
            re, im = rng.choice([-32768, 32767], n), rng.choice([-32768, 32767], n)
        else:
            re, im = rng.choice(EXTREMES, n), rng.choice(EXTREMES, n)
    elif kind == "zero":
        re, im = np.zeros(n), np.zeros(n)
    elif kind == "zero_mapped":
        # zero on the channels that the map reads, anything on the others
        re, im = rng.integers(-32768, 32768, n), rng.integers(-32768, 32768, n)
        for m in range(min(l, n)):
            re[chmap[m]] = 0
            im[chmap[m]] = 0
    else:
        re, im = rng.integers(-1, 2, n), rng.integers(-1, 2, n)
        if rng.random() < 0.5:
            re, im = np.zeros(n), np.zeros(n)
            channel = int(rng.integers(0, n))
            re[channel] = int(rng.choice(EXTREMES))
            im[channel] = int(rng.choice(EXTREMES))
    return np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)


def slow_snapshot(rng):
    """Sources in noise for M = L = 16, which take the most sweeps."""
    sources = int(rng.integers(1, 5))
    angles = scen.grid_angles(rng, -32640, 255, 256, sources)
    powers = [0.0] + list(rng.uniform(-6, 0, sources - 1))
    x = scen.snapshot(rng, angles, powers, float(rng.uniform(0, 40)),
                      float(rng.choice([900.0, 6000.0, 20000.0, 32000.0])))
    re, im = scen.quantize(x)
    return "slow", re, im


def draw_grid(rng, most=512):
    draw = rng.random()
    if draw < 0.05:
        count = 1
    elif draw < 0.15:
        count = most
    else:
        count = int(rng.integers(1, most + 1))
    if count == 1:
        step = int(rng.integers(0, 65536))
    else:
        widest = 65535 // (count - 1)
        draw = rng.random()
        step = 0 if draw < 0.03 else widest if draw < 0.15 else int(rng.integers(1, widest + 1))
    draw = rng.random()
    start = -32768 if draw < 0.05 else 32767 if draw < 0.1 else int(rng.integers(-32768, 32768))
    return start, step, count


def snap_span(l):
    return 16 * max(1, (l + 3) // 4)


def draw_addr(rng, l, taken):
    """A snapshot address whose last byte is at most 2^40 - 1.

    The snapshot overlaps no other of its group and no ring, because the
    testbench places every job of a group before the first record returns.
    """
    span = snap_span(l)
    highest = ((1 << ADDR_W) - span) & ~0xF
    while True:
        draw = rng.random()
        if draw < 0.05:
            addr = 0
        elif draw < 0.1:
            addr = highest
        else:
            addr = int(rng.integers(0, (highest >> 4) + 1)) << 4
        end = addr + span
        clear = end <= TB_WINDOW[0] or addr >= TB_WINDOW[1]
        if clear and all(end <= low or addr >= high for low, high in taken):
            taken.append((addr, end))
            return addr


def break_rule(rng, job, rule):
    """Breaks one malformed rule of release 1.0 in the job's fields."""
    if rule == "m":
        job["m"] = int(rng.choice([0, 1, 2, 3, 17, 18, 32, 255]))
        job["l"] = max(job["l"], min(job["m"], 32))
    elif rule == "l":
        job["l"] = int(rng.integers(0, job["m"])) if rng.random() < 0.5 else int(rng.integers(33, 256))
    elif rule == "k":
        job["k"] = int(rng.integers(min(4, job["m"] - 1) + 1, 256))
    elif rule == "calset":
        job["calset"] = int(rng.integers(4, 256))
    elif rule == "count":
        job["count"] = 0 if rng.random() < 0.4 else int(rng.integers(513, 65536))
        job["step"] = int(rng.integers(0, 2))
    elif rule == "span":
        job["count"] = int(rng.integers(3, 513))
        job["step"] = int(rng.integers(65535 // (job["count"] - 1) + 1, 65536))
    elif rule == "reserved":
        # bytes 22 and 24 to 27 are NX and STRIDE now. Byte 23 is MY from release 1.2 on, and
        # stays malformed only because the release 1.0 images leave Y_ARM at 0.
        job["reserved"] = (int(rng.choice([23, 28, 29, 30, 31])), int(rng.integers(1, 256)))
    elif rule == "addr_low":
        low = int(rng.integers(1, 16))
        if job["addr"] + low + 4 * job["l"] > 1 << ADDR_W:
            job["addr"] -= 16
        job["addr"] += low
    else:
        job["addr"] |= int(rng.integers(1, 1 << 24)) << ADDR_W


def pack_desc(job):
    desc = bytearray(32)
    desc[0:8] = job["addr"].to_bytes(8, "little")
    desc[8:12] = job["tag"].to_bytes(4, "little")
    desc[12:16] = bytes([job["l"], job["m"], job["k"], job["calset"]])
    desc[16:18] = (job["start"] & 0xFFFF).to_bytes(2, "little")
    desc[18:20] = job["step"].to_bytes(2, "little")
    desc[20:22] = job["count"].to_bytes(2, "little")
    desc[22] = job.get("nx", 0)
    desc[23] = job.get("my", 0)
    desc[24:28] = (job.get("stride", 0) & 0xFFFFFFFF).to_bytes(4, "little")
    desc[28:30] = (job.get("start_y", 0) & 0xFFFF).to_bytes(2, "little")
    desc[30:32] = job.get("step_y", 0).to_bytes(2, "little")
    if "reserved" in job:
        offset, value = job["reserved"]
        desc[offset] = value
    return bytes(desc)


def map_breaks(chmap, l):
    return any(chmap[m] >= l for m in range(min(l, scen.CHANNELS)))


def draw_job(rng, chmap, map_kind, taken, want):
    """One job. want may fix M, the parity of L, automatic K, the largest bin
    count, a rule to break, a bus error or a slow job."""
    m = want.get("m", int(rng.integers(4, 17)))
    draw = rng.random()
    l = m if draw < 0.2 else 32 if draw < 0.4 else int(rng.integers(m, 33))
    if map_kind == "permutation" and rng.random() < 0.8:
        l = 32
    if "odd" in want and l % 2 != want["odd"]:
        l = l + 1 if l < 32 else l - 1
    if want.get("rule") == "map":
        while not map_breaks(chmap, l):
            l = int(rng.integers(m, 32))
    draw = rng.random()
    auto = want.get("auto", draw < 0.4)
    k = 0 if auto else int(rng.integers(1, min(4, m - 1) + 1))
    start, step, count = draw_grid(rng, want.get("bins", 512))
    job = {"tag": int(rng.integers(0, 1 << 32)), "m": m, "l": l, "k": k,
           "calset": int(rng.integers(0, 4)), "start": start, "step": step, "count": count}
    if want.get("slow"):
        job.update(l=m, start=-32640, step=255, count=256)
        job["kind"], job["re"], job["im"] = slow_snapshot(rng)
    else:
        job["kind"], job["re"], job["im"] = draw_snapshot(rng, chmap, l)

    # the address is drawn for the final L, so that it stays inside
    if "rule" in want:
        rule = want["rule"]
    else:
        rule = str(rng.choice(DRAWN_RULES)) if rng.random() < 0.08 else None
    if rule in DRAWN_RULES and not rule.startswith("addr"):
        break_rule(rng, job, rule)
    job["addr"] = draw_addr(rng, job["l"], taken)
    if rule in ("addr_low", "addr_high"):
        break_rule(rng, job, rule)
    if rule is None and map_breaks(chmap, job["l"]):
        rule = "map"
    job["rule"] = rule

    # a bus error on one beat of the descriptor or snapshot read
    draw = rng.random()
    bus = want.get("bus", "desc" if draw < 0.01 else "snap" if draw < 0.02 else None)
    job["bus"] = 0
    if bus is not None:
        beats = 2 if bus == "desc" else snap_span(job["l"]) // 16
        job["bus"] = (BUS_DESC if bus == "desc" else BUS_SNAP) | int(rng.integers(0, beats)) << BUS_BEAT_LSB
        resp = want.get("resp", "DECERR" if rng.random() < 0.5 else "SLVERR")
        if resp == "DECERR":
            job["bus"] |= BUS_DECERR
    job["desc"] = pack_desc(job)
    job["snap"] = scen.snap_bytes(job["re"], job["im"])

    # a snapshot past the top of the address space is never drawn
    addr = job["addr"]
    assert addr >> ADDR_W or addr + 4 * job["l"] - 1 <= (1 << ADDR_W) - 1
    return job


def channels_of(job, ly):
    """C of a release 1.2 job, L + LY - 1 in a 2-D job."""
    return job["l"] + ly - 1 if job["my"] else job["l"]


def stored_snapshots(nx):
    """Snapshots that the case file holds for a job, one when NX is above 7."""
    return nx + 1 if nx <= 7 else 1


def pick(rng, low, high, odd=None):
    """A number from low to high, odd or even if that parity is in range."""
    values = list(range(low, high + 1))
    if odd is not None and any(v % 2 == odd for v in values):
        values = [v for v in values if v % 2 == odd]
    return int(rng.choice(values))


def draw_arms(rng, job, ly, map_kind, want):
    """M, L and MY of a 2-D job that suits LY, or MY alone above LY when LY
    is below 4."""
    if ly < 4:
        job["m"] = want.get("m", pick(rng, 4, 16, want.get("odd_m")))
        job["l"] = int(rng.integers(job["m"], 33))
        job["my"] = want.get("my", pick(rng, 4, 16, want.get("odd_my")))
        return
    longest = 33 - ly
    job["m"] = want.get("m", pick(rng, 4, min(16, longest), want.get("odd_m")))
    job["my"] = want.get("my", pick(rng, 4, min(16, ly), want.get("odd_my")))
    draw = rng.random()
    l = job["m"] if draw < 0.2 else longest if draw < 0.45 else int(rng.integers(job["m"], longest + 1))
    if map_kind == "permutation":
        l = longest
    job["l"] = want.get("l", l)


def draw_grid_y(rng, count):
    """START_Y and STEP_Y for a grid of count bins."""
    if count == 1:
        step = int(rng.integers(0, 65536))
    else:
        widest = 65535 // (count - 1)
        step = widest if rng.random() < 0.15 else int(rng.integers(1, widest + 1))
    draw = rng.random()
    start = -32768 if draw < 0.05 else 32767 if draw < 0.1 else int(rng.integers(-32768, 32768))
    return start, step


def draw_stride(rng, nx, span, negative, overlap=False):
    """STRIDE for NX extra snapshots of span bytes, now and then so short
    that the snapshots overlap. With NX = 0 a stride is unused but legal."""
    if nx == 0:
        if rng.random() < 0.8:
            return 0
        return int(rng.choice([-16, 16])) * int(rng.integers(1, 4096))
    draw = 0.0 if overlap else rng.random()
    if draw < 0.06 and span > 16:
        size = 16 * int(rng.integers(1, span // 16))
    elif draw < 0.3:
        size = span
    elif draw < 0.7:
        size = int(rng.choice([128, 4096, 4176, 65536]))
    elif draw < 0.9:
        size = 16 * int(rng.integers(max(1, span // 16), 1 << 16))
    else:
        size = 16 * int(rng.integers(1 << 16, 1 << 27))
    return -size if negative else size


def draw_cells(rng, chmap, channels, cells, arms):
    """Snapshots of a release 1.2 job as 128-byte images, and the kind of
    the draw. arms holds L and LY of a 2-D job whose channels fit in 32."""
    kind = str(rng.choice(SNAP_KINDS, p=SNAP_WEIGHTS))
    if kind != "sources":
        return kind, [scen.snap_bytes(*plain_snapshot(rng, kind, chmap, channels)) for _ in range(cells)]
    sources = int(rng.integers(1, 5))
    u = rng.uniform(-1, 1, sources)
    v = rng.uniform(-1, 1, sources) if arms else np.zeros(sources)
    powers = [0.0] + list(rng.uniform(-20, 0, sources - 1))
    snr = None if rng.random() < 0.1 else float(rng.uniform(-5, 60))
    amplitude = float(rng.choice(AMPLITUDES))
    l, ly = arms if arms else (scen.CHANNELS, 1)
    xs = gen_2d.cells_2d(rng, list(zip(u, v)), powers, snr, amplitude, cells, l, ly,
                         coherent=bool(rng.random() < 0.2))
    return kind, [scen.snap_bytes(*scen.quantize(x)) for x in xs]


def slow_cells(rng, cells, arms):
    """Sources in noise on the 256-bin grid, which take the most sweeps."""
    sources = int(rng.integers(1, 5))
    u = scen.grid_angles(rng, -32640, 255, 256, sources)
    v = scen.grid_angles(rng, -32640, 255, 256, sources) if arms else [0.0] * sources
    powers = [0.0] + list(rng.uniform(-6, 0, sources - 1))
    l, ly = arms if arms else (scen.CHANNELS, 1)
    xs = gen_2d.cells_2d(rng, list(zip(u, v)), powers, float(rng.uniform(0, 40)),
                         float(rng.choice([900.0, 6000.0, 20000.0, 32000.0])), cells, l, ly)
    return "slow", [scen.snap_bytes(*scen.quantize(x)) for x in xs]


def feasible_rules(job, ly, release):
    """Rules of the release that a job can be drawn to break."""
    if release == "1.1":
        return RULES_11
    if not job["my"]:
        return RULES_12 + RULES_12_1D
    rules = RULES_12 + ("my", "channels", "span_y")
    if ly < 16:
        rules += ("ly",)
    if ly <= 28:
        rules += ("k_y",)
    return rules


def break_rule_12(rng, job, rule, ly):
    """Breaks one malformed rule of release 1.2 other than the address rules."""
    if rule == "calset":
        # bits 5:4 select the method in the next release
        job["calset"] = int(rng.choice([v for v in range(4, 256) if not 16 <= v <= 19]))
    elif rule in ("m", "l", "k", "count", "span"):
        break_rule(rng, job, rule)
    elif rule == "y_grid":
        draw = rng.random()
        if draw < 0.6:
            job["start_y"] = int(rng.choice([-1, 1])) * int(rng.integers(1, 32768))
        if draw >= 0.4:
            job["step_y"] = int(rng.integers(1, 65536))
    elif rule == "nx":
        job["nx"] = int(rng.integers(8, 256))
        job["stride"] = job["stride"] or 16 * int(rng.integers(1, 4096))
    elif rule == "stride_low":
        job["stride"] += int(rng.integers(1, 16))
    elif rule == "stride_zero":
        job["nx"] = job["nx"] or int(rng.integers(1, 8))
        job["stride"] = 0
    elif rule == "my":
        job["my"] = int(rng.choice([1, 2, 3, 17, 18, 32, 255]))
    elif rule == "ly":
        job["my"] = int(rng.integers(max(4, ly + 1), 17))
    elif rule == "channels":
        job["l"] = int(rng.integers(max(job["m"], 34 - ly), 33))
    elif rule == "k_y":
        job["my"] = 4
        if job["m"] < 5:
            job["m"] = 5
            job["l"] = max(job["l"], 5)
        job["k"] = 4
    elif rule == "span_y":
        if job["count"] < 3:
            job["count"] = int(rng.integers(3, 513))
            job["step"] = int(rng.integers(0, 65535 // (job["count"] - 1) + 1))
        job["step_y"] = int(rng.integers(65535 // (job["count"] - 1) + 1, 65536))


def clear_of(taken, spans):
    """True when no span meets the testbench's rings or a taken span."""
    for low, high in spans:
        if not (high <= TB_WINDOW[0] or low >= TB_WINDOW[1]):
            return False
        if any(low < end and high > start for start, end in taken):
            return False
    return True


def snapshot_spans(addr, job, span):
    """Spans of the stored snapshots that lie inside the 40-bit space."""
    spans = []
    for n in range(stored_snapshots(job["nx"])):
        low = addr + n * job["stride"]
        if low >= 0 and low + span <= 1 << ADDR_W:
            spans.append((low, low + span))
    return spans


def place_snapshots(rng, job, channels, taken):
    """An ADDR that keeps every snapshot inside the 40-bit space."""
    span = snap_span(channels)
    offsets = [n * job["stride"] for n in range(stored_snapshots(job["nx"]))]
    lowest = (-min(offsets) + 15) & ~0xF
    highest = ((1 << ADDR_W) - span - max(offsets)) & ~0xF
    while True:
        draw = rng.random()
        if draw < 0.05:
            addr = lowest
        elif draw < 0.1:
            addr = highest
        else:
            addr = int(rng.integers(lowest >> 4, (highest >> 4) + 1)) << 4
        spans = snapshot_spans(addr, job, span)
        if clear_of(taken, spans):
            taken += spans
            return addr


def reach_addr(rng, job, channels, taken):
    """An ADDR that puts the first byte of a snapshot below 0 or its last
    byte above 2^40 - 1, and every snapshot inside the space clear of the
    others."""
    length = 4 * channels
    if job["nx"] > 7 or (job["nx"] == 0 and length <= 16):
        job["nx"] = int(rng.integers(1, 8))
        job["stride"] = int(rng.choice([-16, 16])) * int(rng.integers(1, 4096))
    for strides in range(10):
        reach = job["nx"] * job["stride"]
        for tries in range(1000):
            if reach < 0 and (length <= 16 or rng.random() < 0.7):
                addr = 16 * int(rng.integers(0, (-reach - 1) // 16 + 1))
            else:
                addr = (1 << ADDR_W) - 16 * int(rng.integers(1, (max(reach, 0) + length - 1) // 16 + 1))
            spans = snapshot_spans(addr, job, snap_span(channels))
            if clear_of(taken, spans):
                taken += spans
                return addr

        # other jobs of the group hold both ends of the space, so a longer stride is drawn
        job["nx"] = job["nx"] or int(rng.integers(1, 8))
        job["stride"] = int(rng.choice([-16, 16])) * int(rng.integers(1 << 12, 1 << 20))
    raise SystemExit(f"no address breaks the reach rule for {job['nx']} snapshots {job['stride']} apart")


def settle_overlaps(cells, stride, channels):
    """Snapshots that overlap are given the bytes that memory holds once all
    of them have been written in turn, as the testbench writes them."""
    length = 4 * min(channels, scen.CHANNELS)
    if len(cells) < 2 or abs(stride) >= length:
        return cells
    image = {}
    for n, cell in enumerate(cells):
        for i in range(length):
            image[n * stride + i] = cell[i]
    return [bytes(image[n * stride + i] for i in range(length)) + cell[length:]
            for n, cell in enumerate(cells)]


def draw_job_12(rng, cfg, map_kind, taken, want, release="1.2"):
    """One release 1.2 job, or a 1-D job of release 1.1. want may fix 2-D,
    M, MY, L, their parities, automatic K, NX, the sign of STRIDE, the
    largest bin count, a rule to break, a bus error or a slow job."""
    chmap = cfg[scen.CHANNELS:2 * scen.CHANNELS]
    ly = cfg[CFG_LY]
    two_d = want.get("two_d", rng.random() < 0.35) and release != "1.1"
    job = {"tag": int(rng.integers(0, 1 << 32)), "calset": int(rng.integers(0, 4)), "my": 0,
           "start_y": 0, "step_y": 0}

    # arms and subarrays
    if two_d:
        draw_arms(rng, job, ly, map_kind, want)
    else:
        job["m"] = want.get("m", pick(rng, 4, 16, want.get("odd_m")))
        draw = rng.random()
        l = job["m"] if draw < 0.2 else 32 if draw < 0.4 else int(rng.integers(job["m"], 33))
        if map_kind == "permutation" and rng.random() < 0.8:
            l = 32
        if "odd" in want and l % 2 != want["odd"]:
            l = l + 1 if l < 32 else l - 1
        job["l"] = want.get("l", l)
    if want.get("slow"):
        job["l"] = job["m"]
    kmax = min(4, job["m"] - 1, job["my"] - 1 if job["my"] else 4)
    auto = want.get("auto", rng.random() < 0.4)
    job["k"] = 0 if auto else int(rng.integers(1, kmax + 1))

    # grids
    if want.get("slow"):
        job["start"], job["step"], job["count"] = -32640, 255, 256
    else:
        job["start"], job["step"], job["count"] = draw_grid(rng, want.get("bins", 512))
    if two_d:
        job["start_y"], job["step_y"] = ((job["start"], job["step"]) if want.get("slow")
                                         else draw_grid_y(rng, job["count"]))

    # snapshots
    nx = want.get("nx", 0 if rng.random() < 0.35 else int(rng.integers(1, 8)))
    job["nx"] = nx
    job["stride"] = draw_stride(rng, nx, snap_span(channels_of(job, ly)),
                                want.get("negative", rng.random() < 0.5), want.get("overlap", False))

    # a rule to break, then the address for the final fields
    if "rule" in want:
        rule = want["rule"]
    elif two_d and ly < 4:
        rule = "ly"
    else:
        rule = str(rng.choice(feasible_rules(job, ly, release))) if rng.random() < 0.08 else None
    if rule == "map":
        while not map_breaks(chmap, channels_of(job, ly)):
            job["l"] = int(rng.integers(job["m"], 32 - (ly - 1 if two_d else 0)))
    elif rule is not None and rule not in ("addr_low", "addr_high", "reach"):
        break_rule_12(rng, job, rule, ly)
    channels = channels_of(job, ly)
    if rule == "reach":
        job["addr"] = reach_addr(rng, job, channels, taken)
    else:
        job["addr"] = place_snapshots(rng, job, channels, taken)
    if rule == "addr_low":
        low = int(rng.integers(1, 16))
        top = max(n * job["stride"] for n in range(stored_snapshots(job["nx"])))
        if job["addr"] + top + low + 4 * channels > 1 << ADDR_W:
            job["addr"] -= 16
        job["addr"] += low
    elif rule == "addr_high":
        job["addr"] |= int(rng.integers(1, 1 << 24)) << ADDR_W
    if rule is None and map_breaks(chmap, min(channels, scen.CHANNELS)):
        rule = "map"
    job["rule"] = rule

    cells = stored_snapshots(job["nx"])
    arms = (job["l"], ly) if job["my"] and channels <= scen.CHANNELS else None
    if want.get("slow"):
        job["kind"], images = slow_cells(rng, cells, arms)
    else:
        job["kind"], images = draw_cells(rng, chmap, min(channels, scen.CHANNELS), cells, arms)
    images = settle_overlaps(images, job["stride"], channels)

    # a bus error on one beat of the descriptor or of one snapshot
    draw = rng.random()
    bus = want.get("bus", "desc" if draw < 0.01 else "snap" if draw < 0.02 else None)
    job["bus"] = 0
    if bus is not None:
        snapshot = 0 if bus == "desc" else int(rng.integers(0, cells))
        beats = 2 if bus == "desc" else snap_span(channels) // 16
        job["bus"] = ((BUS_DESC if bus == "desc" else BUS_SNAP) | int(rng.integers(0, beats)) << BUS_BEAT_LSB
                      | snapshot << BUS_SNAPSHOT_LSB)
        resp = want.get("resp", "DECERR" if rng.random() < 0.5 else "SLVERR")
        if resp == "DECERR":
            job["bus"] |= BUS_DECERR
    job["desc"] = pack_desc(job)
    job["snap"] = b"".join(images)
    return job


def draw_ly(rng):
    """LY of a random group, now and then below 4, when every 2-D job is malformed."""
    return int(rng.integers(0, 4)) if rng.random() < 0.05 else int(rng.integers(4, 30))


def draw_group(seed, index, plan=None, map_kind=None, thresh=None, release="1.0", ly=None):
    """Group index of the seed: a register image, a ring and its jobs.

    The jobs of a group take ring slots from 0 in turn, as in the top-level
    test, so that a DESC_ERROR record holds the same index there.
    """
    rng = np.random.default_rng([seed, index])
    map_kind = map_kind or MAP_KINDS[index % len(MAP_KINDS)]
    cfg, cal_kinds = draw_cfg(rng, map_kind)
    if thresh is not None:
        cfg[0] = thresh
    chmap = cfg[scen.CHANNELS:2 * scen.CHANNELS]
    ring = int(rng.integers(0, 2))
    if release == "1.1":
        cfg[CFG_LY] = int(rng.integers(0, LY_MAX + 1))
    elif release != "1.0":
        cfg[CFG_LY] = draw_ly(rng) if ly is None else ly
    taken = []
    jobs = []
    for n in range(len(plan) if plan else GROUP_JOBS):
        want = plan[n] if plan else {}
        if release == "1.0":
            job = draw_job(rng, chmap, map_kind, taken, want)
        else:
            job = draw_job_12(rng, cfg, map_kind, taken, want, release)
        job["ring"] = ring
        job["index"] = n
        jobs.append(job)
    padding = rng.integers(0, 256, 1024 - 128, dtype=np.uint8).tobytes()
    return {"index": index, "cfg": cfg, "map": map_kind, "cal": cal_kinds, "ring": ring,
            "jobs": jobs, "padding": padding}


def model_group(seed, index, release):
    """A group of the random comparison, one in ten of them with slow jobs."""
    if index % 10 != 9:
        return draw_group(seed, index, release=release)
    if release == "1.0":
        plan = [{"m": 16, "auto": False, "slow": True} if n % 2 == 0 else {} for n in range(GROUP_JOBS)]
        return draw_group(seed, index, plan, "identity", 31)
    if release == "1.1":
        plan = [{"m": 16, "l": 16, "auto": False, "slow": True} if n % 2 == 0 else {}
                for n in range(GROUP_JOBS)]
        return draw_group(seed, index, plan, "identity", 31, release)
    plan = [{"two_d": n % 4 == 2, "m": 16, "my": 16, "l": 16, "auto": False, "slow": True}
            if n % 2 == 0 else {} for n in range(GROUP_JOBS)]
    return draw_group(seed, index, plan, "identity", 31, release, 16)


def case_plan(groups):
    """Fixed fields of the jobs of the release 1.0 case file.

    The last group runs at THRESH 31 with jobs of M = L = 16, which take the
    most sweeps. No release 1.0 descriptor is known to reach the sweep cap,
    so SWEEP_CAP is counted but not required. The other groups hold every
    rule and bus error once. The remaining jobs of the groups without a
    permuted map step through M, the parity of L and automatic K, three in
    four of them with at most 128 bins to keep the test short. A permuted map
    suits only L = 32, so its group is half as long.
    """
    special = [{"rule": rule, "bus": None} for rule in DRAWN_RULES]
    special += [{"rule": None, "bus": bus, "resp": resp} for bus in ("desc", "snap")
                for resp in ("SLVERR", "DECERR")]
    plans = []
    step = 0
    for g in range(groups - 1):
        permuted = MAP_KINDS[g % len(MAP_KINDS)] == "permutation"
        plan = []
        for n in range(GROUP_JOBS // 2 if permuted else GROUP_JOBS):
            if permuted and n == 3:
                plan.append({"rule": "map", "bus": None})
            elif n in ((6,) if permuted else (3, 8, 13)) and special:
                plan.append(special.pop(0))
            elif permuted:
                plan.append({"rule": None, "bus": None})
            else:
                plan.append({"m": 4 + step % 13, "odd": step // 13 % 2, "auto": step // 26 % 2 == 1,
                             "bins": 512 if step % 4 == 0 else 128, "rule": None, "bus": None})
                step += 1
        plans.append(plan)
    if special:
        raise SystemExit(f"{len(special)} special jobs left out, more groups are needed")
    return plans


# LY and channel map of the 2-D groups of the release 1.2 case file, and the
# jobs of each that break a rule or meet a bus error
TWO_D_GROUPS = (
    (16, "identity", [{"rule": "channels"}, {"rule": "k_y"}]),
    (5, "below", [{"rule": "ly"}, {"rule": "my"}]),
    (9, "permutation", [{"rule": "map"}, {"rule": "span_y"}]),
    (29, "identity", [{"rule": None, "bus": "snap", "resp": "SLVERR", "nx": 5}]),
    (12, "below", [{"rule": None, "bus": "snap", "resp": "DECERR", "nx": 2}]),
)
TWO_D_GROUP_JOBS = 8


def case_plan_12():
    """Groups of the release 1.2 case file, each with its plan, channel map,
    LY (None for a drawn one) and THRESH (None for a drawn one).

    The 1-D groups follow the plan of release 1.0 and also step through NX
    and the sign of STRIDE, now and then with overlapping snapshots, under a
    drawn Y_ARM that their jobs must ignore. The 2-D groups each have their
    own LY and hold one 1-D job. Their 2-D jobs step through the parities of
    M and MY, automatic K and NX, five in six of them with at most 128 bins.
    Every rule and bus error is met once, and the last group runs slow 1-D
    and 2-D jobs at THRESH 31.
    """
    special = [{"two_d": False, "rule": rule, "bus": None} for rule in RULES_12 + RULES_12_1D]
    special += [{"two_d": False, "rule": None, "bus": bus, "resp": resp, "nx": 3}
                for bus in ("desc", "snap") for resp in ("SLVERR", "DECERR")]
    groups = []
    step = 0
    for map_kind in MAP_KINDS:
        permuted = map_kind == "permutation"
        plan = []
        for n in range(GROUP_JOBS // 2 if permuted else GROUP_JOBS):
            if permuted and n == 3:
                plan.append({"two_d": False, "rule": "map", "bus": None})
            elif n in ((6,) if permuted else (3, 7, 11, 14)) and special:
                plan.append(special.pop(0))
            elif permuted:
                plan.append({"two_d": False, "rule": None, "bus": None})
            else:
                plan.append({"two_d": False, "m": 4 + step % 13, "odd": step // 13 % 2,
                             "auto": step // 26 % 2 == 1, "bins": 512 if step % 4 == 0 else 128,
                             "nx": (step + step // 8) % 8, "negative": step // 3 % 2 == 1,
                             "overlap": step % 11 == 5, "rule": None, "bus": None})
                step += 1
        groups.append({"plan": plan, "map": map_kind, "ly": None, "thresh": None})
    if special:
        raise SystemExit(f"{len(special)} special jobs left out, more groups are needed")

    step = 0
    for ly, map_kind, wanted in TWO_D_GROUPS:
        wanted = [dict(want, two_d=True, bus=want.get("bus")) for want in wanted]
        plan = []
        for n in range(TWO_D_GROUP_JOBS):
            if n in (2, 6) and wanted:
                plan.append(wanted.pop(0))
            elif n == 4:
                plan.append({"two_d": False, "rule": None, "bus": None})
            else:
                plan.append({"two_d": True, "odd_m": step % 2, "odd_my": step // 2 % 2,
                             "auto": step // 4 % 2 == 1, "nx": (3 * step + step // 8) % 8,
                             "bins": 512 if step % 6 == 0 else 128, "rule": None, "bus": None})
                step += 1
        groups.append({"plan": plan, "map": map_kind, "ly": ly, "thresh": None})

    slow = [{"two_d": False, "m": 16, "auto": False, "slow": True, "nx": nx, "rule": None, "bus": None}
            for nx in (0, 2)]
    slow.append({"two_d": True, "m": 16, "my": 16, "l": 16, "auto": False, "slow": True, "nx": 0,
                 "rule": None, "bus": None})
    groups.append({"plan": slow, "map": "identity", "ly": 16, "thresh": 31})
    return groups


def describe(job):
    fields = (f"tag {job['tag']:08x} M {job['m']} L {job['l']} K {job['k']} calset "
              f"{job['calset']} start {job['start']} step {job['step']} count {job['count']} "
              f"snapshot {job['kind']} addr {job['addr']:x}")
    if "nx" in job:
        fields += f" NX {job['nx']} stride {job['stride']}"
        if job["my"] or job["start_y"] or job["step_y"]:
            fields += f" MY {job['my']} start_y {job['start_y']} step_y {job['step_y']}"
    if job["rule"]:
        fields += f" malformed {job['rule']}"
    if job["bus"]:
        what = "descriptor" if job["bus"] & BUS_DESC else "snapshot"
        if "nx" in job and job["bus"] & BUS_SNAP:
            what += f" {job['bus'] >> BUS_SNAPSHOT_LSB & 7}"
        resp = "DECERR" if job["bus"] & BUS_DECERR else "SLVERR"
        fields += f" {resp} on {what} beat {job['bus'] >> BUS_BEAT_LSB & 0xFF}"
    return fields


def field_diff(expected, seen):
    out = []
    for name, offset, size, signed in RECORD_FIELDS_2D if expected[4] & STATUS_TWO_D else RECORD_FIELDS:
        a = int.from_bytes(expected[offset:offset + size], "little", signed=signed)
        b = int.from_bytes(seen[offset:offset + size], "little", signed=signed)
        if a != b:
            out.append(f"{name} {a} -> {b}")
    return ", ".join(out)


def words_of(data):
    return [int.from_bytes(data[n:n + 4], "little") for n in range(0, len(data), 4)]


def hex_rows(words):
    return "".join(" ".join(f"{w:08x}" for w in words[n:n + 8]) + "\n"
                   for n in range(0, len(words), 8))


def write_cases(path, groups, records, command, release):
    with open(path, "w") as f:
        f.write(f"// generated by {command}, do not edit\n")
        f.write("// group count, then per group the register image, job count and ring (1 urgent),\n")
        f.write("// then per job a bus word (bit 0 descriptor error, 1 snapshot error, 2 DECERR,\n")
        f.write("// 15:8 beat, 18:16 snapshot), the descriptor, snapshots 0 to NX (snapshot 0 alone\n")
        f.write(f"// when NX is above 7) and the record of release {release}\n")
        f.write(f"{len(groups):08x}\n")
        for group, recs in zip(groups, records):
            y_arm = f" Y_ARM {group['cfg'][CFG_LY]}" if release != "1.0" else ""
            f.write(f"// group {group['index']} THRESH {group['cfg'][0]} LOAD {group['cfg'][1]}{y_arm} "
                    f"map {group['map']} calibration {' '.join(group['cal'])}\n")
            f.write(hex_rows([w & 0xFFFFFFFF for w in group["cfg"]]))
            f.write(f"{len(group['jobs']):08x} {group['ring']:08x}\n")
            for job, rec in zip(group["jobs"], recs):
                f.write(f"// {describe(job)}\n")
                f.write(hex_rows([job["bus"]] + words_of(job["desc"]) + words_of(job["snap"])
                                 + words_of(rec)))


def new_summary():
    return {"jobs": 0, "codes": [0] * 8, "zero_signal": 0, "cap": 0, "fewer": 0, "ml": set(),
            "mk": set(), "sweeps": set(), "calset": set(), "load": set(), "count": set(), "kinds": {},
            "rules": {}, "bus": {}, "mismatches": [], "nx": set(), "sign": set(), "arms": set(),
            "arm_k": set(), "ly": set(), "full": 0, "weak": 0, "overlap": 0, "ignored_y_arm": 0,
            "rings": set(), "snap_later": 0, "y_arm": set(), "method": 0}


def tally(summary, cfg, job, rec):
    summary["jobs"] += 1
    code = rec[4] & 7
    summary["codes"][code] += 1
    summary["rings"].add(job["ring"])
    two_d = job.get("my", 0) != 0
    if job["rule"]:
        summary["rules"][job["rule"]] = summary["rules"].get(job["rule"], 0) + 1
    if job["bus"]:
        what = ("desc " if job["bus"] & BUS_DESC else "snap ") + ("DECERR" if job["bus"] & BUS_DECERR
                                                              else "SLVERR")
        summary["bus"][what] = summary["bus"].get(what, 0) + 1
        if job["bus"] & BUS_SNAP and (job["bus"] >> BUS_SNAPSHOT_LSB & 7 or two_d):
            summary["snap_later"] += 1
    if code == 0:
        flags = rec[4] >> 4 & 7
        summary["cap"] += flags & FLAG_CAP != 0
        summary["fewer"] += flags & FLAG_FEWER != 0
        summary["zero_signal"] += flags & FLAG_ZERO != 0
        if two_d:
            summary["arms"].add((job["m"] % 2, job["my"] % 2))
            summary["arm_k"].add(job["k"] == 0)
            summary["ly"].add(cfg[CFG_LY])
            summary["full"] += job["l"] + cfg[CFG_LY] - 1 == scen.CHANNELS
            summary["weak"] += rec[4] & STATUS_WEAK_PAIR != 0
        else:
            summary["ml"].add((job["m"], job["l"]))
            summary["mk"].add((job["m"], job["k"]))
            summary["ignored_y_arm"] += cfg[CFG_LY] != 0
            summary["y_arm"].add(cfg[CFG_LY])
        nx = job.get("nx", 0)
        summary["nx"].add((two_d, nx))
        if nx:
            summary["sign"].add((two_d, job["stride"] < 0))
            summary["overlap"] += abs(job["stride"]) < 4 * (job["l"] + (cfg[CFG_LY] - 1 if two_d else 0))
        summary["sweeps"].add(rec[6])
        summary["calset"].add(job["calset"])
        summary["load"].add(cfg[1] != 0)
        summary["count"].add(job["count"] if job["count"] in (1, 512) else 2)
        summary["kinds"][job["kind"]] = summary["kinds"].get(job["kind"], 0) + 1


def merge(total, summary):
    for key, value in summary.items():
        if key == "codes":
            total[key] = [a + b for a, b in zip(total[key], value)]
        elif isinstance(value, set):
            total[key] |= value
        elif isinstance(value, dict):
            for name, count in value.items():
                total[key][name] = total[key].get(name, 0) + count
        else:
            total[key] += value


def print_summary(total, release):
    codes = total["codes"]
    rules = {"1.0": RULES, "1.1": ALL_RULES_11}.get(release, ALL_RULES_12)
    print(f"  release {release} codes: " + ", ".join(f"{name} {codes[n]}" for n, name in enumerate(CODES)))
    print("  malformed by rule: " + ", ".join(f"{rule} {total['rules'].get(rule, 0)}" for rule in rules))
    print("  bus errors: " + ", ".join(f"{name} {count}" for name, count in sorted(total["bus"].items())))
    print(f"  computed: {len(total['ml'])} (M, L) pairs, {len(total['mk'])} (M, K) pairs, "
          f"CALSET {sorted(total['calset'])}, ZERO_SIGNAL {total['zero_signal']}, "
          f"FEWER_PEAKS {total['fewer']}, SWEEP_CAP {total['cap']}, sweeps {sorted(total['sweeps'])}")
    if release != "1.0":
        for two_d, name in ((False, "1-D"), (True, "2-D"))[:1 if release == "1.1" else 2]:
            nx = sorted(n for d, n in total["nx"] if d == two_d)
            signs = sorted("negative" if s else "positive" for d, s in total["sign"] if d == two_d)
            print(f"  computed {name}: NX {nx}, STRIDE {' and '.join(signs) or 'none'}")
    if release == "1.1":
        print(f"  computed under Y_ARM {sorted(total['y_arm'])}: {total['codes'][0] - total['ignored_y_arm']} "
              f"jobs under 0, {total['ignored_y_arm']} under a nonzero Y_ARM; overlapping snapshots "
              f"{total['overlap']}")
    elif release != "1.0":
        print(f"  computed 2-D: LY {sorted(total['ly'])}, (M, MY) parities {sorted(total['arms'])}, "
              f"L + LY - 1 = 32 in {total['full']}, WEAK_PAIR {total['weak']}; overlapping snapshots "
              f"{total['overlap']}; 1-D under a nonzero Y_ARM {total['ignored_y_arm']}")
    print("  computed by snapshot: " + ", ".join(f"{kind} {count}"
                                                for kind, count in sorted(total["kinds"].items())))


def coverage_gaps(total, release):
    """Items that the case file must hold, as text, those missing."""
    gaps = []
    for m in range(4, 17):
        for odd in (0, 1):
            if not any(pm == m and l % 2 == odd for pm, l in total["ml"]):
                gaps.append(f"M {m} with {'odd' if odd else 'even'} L")
        if not any(pm == m and k == 0 for pm, k in total["mk"]):
            gaps.append(f"M {m} with automatic K")
        if not any(pm == m and k != 0 for pm, k in total["mk"]):
            gaps.append(f"M {m} with K given")
    if not any(m == l for m, l in total["ml"]):
        gaps.append("M = L")
    gaps += [f"CALSET {s}" for s in range(4) if s not in total["calset"]]
    gaps += [f"LOAD {'nonzero' if v else 'zero'}" for v in (False, True) if v not in total["load"]]
    gaps += [f"COUNT {c}" for c in (1, 512) if c not in total["count"]]
    gaps += [f"rule {rule}" for rule in (RULES if release == "1.0" else ALL_RULES_12)
             if not total["rules"].get(rule)]
    gaps += [f"{what} {resp}" for what in ("desc", "snap") for resp in ("SLVERR", "DECERR")
             if not total["bus"].get(f"{what} {resp}")]
    for key, name in (("zero_signal", "ZERO_SIGNAL"), ("fewer", "FEWER_PEAKS")):
        if not total[key]:
            gaps.append(name)
    if release == "1.0":
        return gaps

    for two_d, name in ((False, "1-D"), (True, "2-D")):
        gaps += [f"{name} NX {n}" for n in range(8) if (two_d, n) not in total["nx"]]
        gaps += [f"{name} {'negative' if s else 'positive'} STRIDE" for s in (False, True)
                 if (two_d, s) not in total["sign"]]
    gaps += [f"2-D with {'odd' if a else 'even'} M and {'odd' if b else 'even'} MY"
             for a in (0, 1) for b in (0, 1) if (a, b) not in total["arms"]]
    gaps += [f"2-D with K {'automatic' if auto else 'given'}" for auto in (False, True)
             if auto not in total["arm_k"]]
    if len(total["ly"]) < 4:
        gaps.append("four values of LY")
    for key, name in (("full", "L + LY - 1 = 32"), ("overlap", "overlapping snapshots"),
                      ("ignored_y_arm", "a 1-D job under a nonzero Y_ARM"),
                      ("snap_later", "a snapshot error past snapshot 0 or in a 2-D job")):
        if not total[key]:
            gaps.append(name)
    gaps += [f"{'urgent' if r else 'normal'} ring" for r in (0, 1) if r not in total["rings"]]
    return gaps


def command_cases(args):
    if args.release == "1.0":
        plans = case_plan(args.groups)
        groups = [draw_group(args.seed, g, plan) for g, plan in enumerate(plans)]
        slow = [{"m": 16, "auto": False, "slow": True, "rule": None, "bus": None}] * SLOW_JOBS
        groups.append(draw_group(args.seed, args.groups - 1, slow, "identity", 31))
        snap_bytes = 128
    else:
        groups = [draw_group(args.seed, g, group["plan"], group["map"], group["thresh"], args.release,
                             group["ly"]) for g, group in enumerate(case_plan_12())]
        snap_bytes = 1024
    with tempfile.TemporaryDirectory(prefix="ej-release-") as work:
        release = Model(build_release(work, RELEASES[args.release]), snap_bytes)
        check_release(args.release, release)
        records = [[release.record(group["cfg"], job) for job in group["jobs"]] for group in groups]

    total = new_summary()
    for group, recs in zip(groups, records):
        for job, rec in zip(group["jobs"], recs):
            tally(total, group["cfg"], job, rec)
    out = os.path.relpath(args.out, repo_root())
    command = f"python3 dv/scen/compat.py cases --release {args.release} --seed {args.seed}"
    if args.release == "1.0":
        command += f" --groups {args.groups}"
    write_cases(args.out, groups, records, f"{command} --out {out}", args.release)
    print(f"{out}: {total['jobs']} jobs in {len(groups)} groups")
    print_summary(total, args.release)
    gaps = coverage_gaps(total, args.release)
    if gaps:
        print("  missing: " + ", ".join(gaps))
        return 1
    return 0


worker_models = {}


def start_worker(release, release_path, current_path):
    worker_models["release"] = Model(release_path, 128 if release == "1.0" else 1024)
    worker_models["current"] = Model(current_path, 1024)
    worker_models["name"] = release


def known_image(cfg, release):
    """The register image of a release, in which releases 1.0 and 1.1 leave
    word 2 (Y_ARM) zero."""
    if release not in ("1.0", "1.1"):
        return cfg
    return cfg[:CFG_LY] + [0] + cfg[CFG_LY + 1:]


def now_esprit(job, expected, seen):
    """A byte 15 of 16 to 19 was MALFORMED up to release 1.2 and selects
    TLS-ESPRIT since, so such a job must now be computed."""
    malformed = 1
    return (16 <= job["desc"][15] <= 19 and expected[4] & 7 == malformed
            and seen[4] & 7 != malformed)


def compare_group(seed_index):
    seed, index = seed_index

    # a SystemExit would end the worker, and the pool would then wait for its group for ever
    try:
        group = model_group(seed, index, worker_models["name"])
    except SystemExit as error:
        raise RuntimeError(f"group {index} of seed {seed}: {error}") from None
    release, current = worker_models["release"], worker_models["current"]
    known = known_image(group["cfg"], worker_models["name"])
    summary = new_summary()
    for n, job in enumerate(group["jobs"]):
        expected = release.record(known, job)
        # bytes past snapshot NX must not matter
        seen = current.record(group["cfg"], job, group["padding"])
        tally(summary, group["cfg"], job, expected)
        if expected != seen and now_esprit(job, expected, seen):
            summary["method"] += 1
        elif expected != seen:
            summary["mismatches"].append((index, n, job, group["cfg"], expected, seen))
    return summary


def command_model(args):
    name = args.release
    with tempfile.TemporaryDirectory(prefix="ej-release-") as work:
        release_path = build_release(work, RELEASES[name])
        check_release(name, Model(release_path, 128 if name == "1.0" else 1024), Model(args.lib, 1024))
        tasks = [(args.seed, g) for g in range(args.groups)]
        total = new_summary()
        with multiprocessing.Pool(args.workers, start_worker, (name, release_path, args.lib)) as pool:
            for summary in pool.imap(compare_group, tasks, chunksize=16):
                merge(total, summary)

    print(f"release {name} ({RELEASES[name]}) against {args.lib}: {total['jobs']} jobs in "
          f"{args.groups} groups of seed {args.seed}")
    print_summary(total, name)
    mismatches = total["mismatches"]
    label = f"{name:8}"
    if args.out:
        os.makedirs(args.out, exist_ok=True)
        with open(os.path.join(args.out, "mismatches.txt"), "w") as f:
            for index, n, job, cfg, expected, seen in mismatches:
                f.write(f"group {index} job {n}: {describe(job)}\n")
                f.write(f"  descriptor {job['desc'].hex()}\n  snapshot {job['snap'].hex()}\n")
                f.write(f"  register image\n{hex_rows([w & 0xFFFFFFFF for w in cfg])}")
                f.write(f"  {label}{expected.hex()}\n  current {seen.hex()}\n")
                f.write(f"  {field_diff(expected, seen)}\n")
    for index, n, job, cfg, expected, seen in mismatches[:args.show]:
        print(f"  group {index} job {n}: {describe(job)} THRESH {cfg[0]} LOAD {cfg[1]} Y_ARM {cfg[CFG_LY]}")
        print(f"    {label}{expected.hex()}\n    current {seen.hex()}")
        print(f"    {field_diff(expected, seen)}")
    print(f"  MALFORMED by a byte 15 of 16 to 19, now computed as TLS-ESPRIT jobs: {total['method']}")
    print(f"  records that differ: {len(mismatches)}")
    print("PASS" if not mismatches else "FAIL")
    return 0 if not mismatches else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)

    cases = commands.add_parser("cases", help="write the case file of a top-level test")
    cases.add_argument("--release", choices=CASE_RELEASES, default="1.0")
    cases.add_argument("--seed", type=int, default=10)
    cases.add_argument("--groups", type=int, default=6, help="groups of the release 1.0 file")
    cases.add_argument("--out", required=True)

    model = commands.add_parser("model", help="compare the current model with a release")
    model.add_argument("--release", choices=sorted(RELEASES), default="1.0")
    model.add_argument("--lib", default="build/model/libejmodel.so")
    model.add_argument("--seed", type=int, default=10)
    model.add_argument("--groups", type=int, default=6250)
    model.add_argument("--workers", type=int, default=2)
    model.add_argument("--show", type=int, default=10, help="mismatches printed in full")
    model.add_argument("--out", help="folder for the list of every mismatch")

    args = parser.parse_args()
    return {"cases": command_cases, "model": command_model}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
