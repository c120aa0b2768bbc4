#!/usr/bin/env python3
"""Release 1.0 descriptors through the model of release 1.0 and the current one.

The model of release 1.0 is taken from the git history and built in a
temporary folder, so this script needs a clone with its history. NX and
STRIDE are zero in every descriptor, and so are the reserved bytes unless the
descriptor is drawn to break that release 1.0 check. No snapshot runs past
2^40 - 1, because release 1.0 read such a snapshot wrapped round to address 0
and the current block finds it MALFORMED.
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

import gen_scenarios as scen

RELEASE = "1e57bb0"
ADDR_W = 40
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

# bus word of a job in the case file
BUS_DESC = 1
BUS_SNAP = 2
BUS_DECERR = 4
BUS_BEAT_LSB = 8

CODES = ("OK", "MALFORMED", "DESC_ERROR", "SNAP_ERROR")
FLAG_CAP = 1
FLAG_FEWER = 2
FLAG_ZERO = 4

# fields of a record: name, offset, bytes, signed
RECORD_FIELDS = [("tag", 0, 4, False), ("status", 4, 1, False), ("k", 5, 1, False),
                 ("sweeps", 6, 1, False), ("exp", 7, 1, True), ("sat", 8, 4, False),
                 ("noise", 12, 4, True)]
RECORD_FIELDS += [(f"angle{n}", 16 + 2 * n, 2, True) for n in range(4)]
RECORD_FIELDS += [(f"peakm{n}", 24 + 2 * n, 2, False) for n in range(4)]
RECORD_FIELDS += [(f"peake{n}", 32 + n, 1, True) for n in range(4)]
RECORD_FIELDS += [(f"eig{n}", 40 + 4 * n, 4, True) for n in range(4)]
RECORD_FIELDS += [("reserved36", 36, 4, False), ("reserved56", 56, 8, False)]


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


def check_release(release_model, current_model=None):
    """Fails unless the libraries tell a two-snapshot descriptor apart.

    Release 1.0 finds byte 22 (NX) reserved and the descriptor MALFORMED, and
    the current model computes it.
    """
    cfg = scen.cfg_image(16, 0)
    desc = bytearray(32)
    desc[0:8] = (0x1000).to_bytes(8, "little")
    desc[12:16] = bytes([8, 4, 1, 0])
    desc[20] = 8
    desc[22] = 1
    desc[24:28] = (128).to_bytes(4, "little")
    snap = bytes(range(128))
    job = {"desc": bytes(desc), "snap": snap, "ring": 0, "index": 0, "bus": 0}
    if release_model.record(cfg, job)[4] & 7 != 1:
        raise SystemExit("the release library computed a descriptor with NX = 1")
    if current_model is not None and current_model.record(cfg, job, snap)[4] & 7 != 0:
        raise SystemExit("the current library did not compute a descriptor with NX = 1")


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


def draw_snapshot(rng, chmap, l):
    """32 channels of int16 pairs and the kind of the draw."""
    kind = str(rng.choice(["sources", "noise", "gauss", "extreme", "zero", "zero_mapped", "tiny"],
                          p=[0.45, 0.1, 0.1, 0.15, 0.05, 0.03, 0.12]))
    n = scen.CHANNELS
    if kind == "sources":
        sources = int(rng.integers(1, 5))
        angles = list(rng.uniform(-1, 1, sources))
        powers = [0.0] + list(rng.uniform(-20, 0, sources - 1))
        snr = None if rng.random() < 0.1 else float(rng.uniform(-5, 60))
        amplitude = float(rng.choice([3.0, 40.0, 900.0, 6000.0, 20000.0, 32767.0]))
        x = scen.snapshot(rng, angles, powers, snr, amplitude, coherent=bool(rng.random() < 0.2))
        re, im = scen.quantize(x)
    elif kind == "noise":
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
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    return kind, re, im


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
        # byte 23 and bytes 28 to 31 are still reserved, bytes 22 and 24 to 27 are NX and STRIDE now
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


def draw_group(seed, index, plan=None, map_kind=None, thresh=None):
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
    taken = []
    jobs = []
    for n in range(len(plan) if plan else GROUP_JOBS):
        job = draw_job(rng, chmap, map_kind, taken, plan[n] if plan else {})
        job["ring"] = ring
        job["index"] = n
        jobs.append(job)
    padding = rng.integers(0, 256, 1024 - 128, dtype=np.uint8).tobytes()
    return {"index": index, "cfg": cfg, "map": map_kind, "cal": cal_kinds, "ring": ring,
            "jobs": jobs, "padding": padding}


def model_group(seed, index):
    """A group of the random comparison, one in ten of them with slow jobs."""
    if index % 10 != 9:
        return draw_group(seed, index)
    plan = [{"m": 16, "auto": False, "slow": True} if n % 2 == 0 else {} for n in range(GROUP_JOBS)]
    return draw_group(seed, index, plan, "identity", 31)


def case_plan(groups):
    """Fixed fields of the jobs of the case file.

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


def describe(job):
    fields = (f"tag {job['tag']:08x} M {job['m']} L {job['l']} K {job['k']} calset "
              f"{job['calset']} start {job['start']} step {job['step']} count {job['count']} "
              f"snapshot {job['kind']} addr {job['addr']:x}")
    if job["rule"]:
        fields += f" malformed {job['rule']}"
    if job["bus"]:
        what = "descriptor" if job["bus"] & BUS_DESC else "snapshot"
        resp = "DECERR" if job["bus"] & BUS_DECERR else "SLVERR"
        fields += f" {resp} on {what} beat {job['bus'] >> BUS_BEAT_LSB}"
    return fields


def field_diff(expected, seen):
    out = []
    for name, offset, size, signed in RECORD_FIELDS:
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


def write_cases(path, groups, records, command):
    with open(path, "w") as f:
        f.write(f"// generated by {command}, do not edit\n")
        f.write("// group count, then per group the register image, job count and ring (1 urgent),\n")
        f.write("// then per job a bus word (bit 0 descriptor error, 1 snapshot error, 2 DECERR,\n")
        f.write("// 15:8 beat), the descriptor, the snapshot and the record of release 1.0\n")
        f.write(f"{len(groups):08x}\n")
        for group, recs in zip(groups, records):
            f.write(f"// group {group['index']} THRESH {group['cfg'][0]} LOAD {group['cfg'][1]} "
                    f"map {group['map']} calibration {' '.join(group['cal'])}\n")
            f.write(hex_rows([w & 0xFFFFFFFF for w in group["cfg"]]))
            f.write(f"{len(group['jobs']):08x} {group['ring']:08x}\n")
            for job, rec in zip(group["jobs"], recs):
                f.write(f"// {describe(job)}\n")
                f.write(hex_rows([job["bus"]] + words_of(job["desc"]) + words_of(job["snap"])
                                 + words_of(rec)))


def new_summary():
    return {"jobs": 0, "codes": [0] * 8, "zero_signal": 0, "cap": 0, "fewer": 0, "ml": set(),
            "mk": set(), "sweeps": set(), "calset": set(), "load": set(), "count": set(), "kinds": {}, "rules": {},
            "bus": {}, "mismatches": []}


def tally(summary, cfg, job, rec):
    summary["jobs"] += 1
    code = rec[4] & 7
    summary["codes"][code] += 1
    if job["rule"]:
        summary["rules"][job["rule"]] = summary["rules"].get(job["rule"], 0) + 1
    if job["bus"]:
        what = ("desc " if job["bus"] & BUS_DESC else "snap ") + ("DECERR" if job["bus"] & BUS_DECERR
                                                              else "SLVERR")
        summary["bus"][what] = summary["bus"].get(what, 0) + 1
    if code == 0:
        flags = rec[4] >> 4
        summary["cap"] += flags & FLAG_CAP != 0
        summary["fewer"] += flags & FLAG_FEWER != 0
        summary["zero_signal"] += flags & FLAG_ZERO != 0
        summary["ml"].add((job["m"], job["l"]))
        summary["mk"].add((job["m"], job["k"]))
        summary["sweeps"].add(rec[6])
        summary["calset"].add(job["calset"])
        summary["load"].add(cfg[1] != 0)
        summary["count"].add(job["count"] if job["count"] in (1, 512) else 2)
        summary["kinds"][job["kind"]] = summary["kinds"].get(job["kind"], 0) + 1


def merge(total, summary):
    for key in ("jobs", "zero_signal", "cap", "fewer"):
        total[key] += summary[key]
    total["codes"] = [a + b for a, b in zip(total["codes"], summary["codes"])]
    for key in ("ml", "mk", "sweeps", "calset", "load", "count"):
        total[key] |= summary[key]
    for key in ("kinds", "rules", "bus"):
        for name, count in summary[key].items():
            total[key][name] = total[key].get(name, 0) + count
    total["mismatches"] += summary["mismatches"]


def print_summary(total):
    codes = total["codes"]
    print("  release 1.0 codes: " + ", ".join(f"{name} {codes[n]}" for n, name in enumerate(CODES)))
    print("  malformed by rule: " + ", ".join(f"{rule} {total['rules'].get(rule, 0)}" for rule in RULES))
    print("  bus errors: " + ", ".join(f"{name} {count}" for name, count in sorted(total["bus"].items())))
    print(f"  computed: {len(total['ml'])} (M, L) pairs, {len(total['mk'])} (M, K) pairs, "
          f"CALSET {sorted(total['calset'])}, ZERO_SIGNAL {total['zero_signal']}, "
          f"FEWER_PEAKS {total['fewer']}, SWEEP_CAP {total['cap']}, sweeps {sorted(total['sweeps'])}")
    print("  computed by snapshot: " + ", ".join(f"{kind} {count}"
                                                for kind, count in sorted(total["kinds"].items())))


def coverage_gaps(total):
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
    gaps += [f"rule {rule}" for rule in RULES if not total["rules"].get(rule)]
    gaps += [f"{what} {resp}" for what in ("desc", "snap") for resp in ("SLVERR", "DECERR")
             if not total["bus"].get(f"{what} {resp}")]
    for key, name in (("zero_signal", "ZERO_SIGNAL"), ("fewer", "FEWER_PEAKS")):
        if not total[key]:
            gaps.append(name)
    return gaps


def command_cases(args):
    plans = case_plan(args.groups)
    groups = [draw_group(args.seed, g, plan) for g, plan in enumerate(plans)]
    slow = [{"m": 16, "auto": False, "slow": True, "rule": None, "bus": None}] * SLOW_JOBS
    groups.append(draw_group(args.seed, args.groups - 1, slow, "identity", 31))
    with tempfile.TemporaryDirectory(prefix="ej-release-") as work:
        release = Model(build_release(work, args.release), 128)
        check_release(release)
        records = [[release.record(group["cfg"], job) for job in group["jobs"]] for group in groups]

    total = new_summary()
    for group, recs in zip(groups, records):
        for job, rec in zip(group["jobs"], recs):
            tally(total, group["cfg"], job, rec)
    out = os.path.relpath(args.out, repo_root())
    command = f"python3 dv/scen/compat.py cases --seed {args.seed} --groups {args.groups} --out {out}"
    write_cases(args.out, groups, records, command)
    print(f"{out}: {total['jobs']} jobs in {len(groups)} groups")
    print_summary(total)
    gaps = coverage_gaps(total)
    if gaps:
        print("  missing: " + ", ".join(gaps))
        return 1
    return 0


worker_models = {}


def start_worker(release_path, current_path):
    worker_models["release"] = Model(release_path, 128)
    worker_models["current"] = Model(current_path, 1024)


def compare_group(seed_index):
    seed, index = seed_index
    group = model_group(seed, index)
    release, current = worker_models["release"], worker_models["current"]
    summary = new_summary()
    for n, job in enumerate(group["jobs"]):
        expected = release.record(group["cfg"], job)
        # bytes past snapshot 0 must not matter with NX = 0
        seen = current.record(group["cfg"], job, group["padding"])
        tally(summary, group["cfg"], job, expected)
        if expected != seen:
            summary["mismatches"].append((index, n, job, group["cfg"], expected, seen))
    return summary


def command_model(args):
    with tempfile.TemporaryDirectory(prefix="ej-release-") as work:
        release_path = build_release(work, args.release)
        check_release(Model(release_path, 128), Model(args.lib, 1024))
        tasks = [(args.seed, g) for g in range(args.groups)]
        total = new_summary()
        with multiprocessing.Pool(args.workers, start_worker, (release_path, args.lib)) as pool:
            for summary in pool.imap(compare_group, tasks, chunksize=16):
                merge(total, summary)

    print(f"release {args.release} against {args.lib}: {total['jobs']} jobs in {args.groups} "
          f"groups of seed {args.seed}")
    print_summary(total)
    mismatches = total["mismatches"]
    if args.out:
        os.makedirs(args.out, exist_ok=True)
        with open(os.path.join(args.out, "mismatches.txt"), "w") as f:
            for index, n, job, cfg, expected, seen in mismatches:
                f.write(f"group {index} job {n}: {describe(job)}\n")
                f.write(f"  descriptor {job['desc'].hex()}\n  snapshot {job['snap'].hex()}\n")
                f.write(f"  register image\n{hex_rows([w & 0xFFFFFFFF for w in cfg])}")
                f.write(f"  1.0     {expected.hex()}\n  current {seen.hex()}\n")
                f.write(f"  {field_diff(expected, seen)}\n")
    for index, n, job, cfg, expected, seen in mismatches[:args.show]:
        print(f"  group {index} job {n}: {describe(job)} THRESH {cfg[0]} LOAD {cfg[1]}")
        print(f"    1.0     {expected.hex()}\n    current {seen.hex()}")
        print(f"    {field_diff(expected, seen)}")
    print(f"  records that differ: {len(mismatches)}")
    print("PASS" if not mismatches else "FAIL")
    return 0 if not mismatches else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)

    cases = commands.add_parser("cases", help="write the case file of the top-level test")
    cases.add_argument("--seed", type=int, default=10)
    cases.add_argument("--groups", type=int, default=6)
    cases.add_argument("--release", default=RELEASE)
    cases.add_argument("--out", default=os.path.join(repo_root(), "dv", "tests", "cases",
                                                     "compat10.hex"))

    model = commands.add_parser("model", help="compare the current model with release 1.0")
    model.add_argument("--lib", default="build/model/libejmodel.so")
    model.add_argument("--seed", type=int, default=10)
    model.add_argument("--groups", type=int, default=6250)
    model.add_argument("--release", default=RELEASE)
    model.add_argument("--workers", type=int, default=2)
    model.add_argument("--show", type=int, default=10, help="mismatches printed in full")
    model.add_argument("--out", help="folder for the list of every mismatch")

    args = parser.parse_args()
    return {"cases": command_cases, "model": command_model}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
