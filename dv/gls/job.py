#!/usr/bin/env python3
import argparse
import subprocess
from pathlib import Path

URG_BASE = 0x1000
NRM_BASE = 0x1400
RES_BASE = 0x1800
SNAP_BASE = 0x2000
SNAP_REGION = 0x400
RING_SIZE = 4

REG_CTRL = 0x004
REG_IRQ_ENABLE = 0x010
REG_COAL_COUNT = 0x014
REG_JOB_CFG = 0x020
REG_Y_ARM = 0x038
REG_RING_BASE = {"urg": 0x040, "nrm": 0x060, "res": 0x080}
REG_NRM_PROD = 0x06C
REG_CHMAP = 0x100
REG_CAL = 0x200

CFG_THRESH = 0
CFG_LOAD = 1
CFG_LY = 2
CFG_MAP = 32
CFG_CAL = 128
CAL_UNITY = 0x4000

JOB_WORDS = 40
SNAP_WORDS = 32
SNAPS_MAX = 8


def read_words(path):
    words = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0]
        words += [int(token, 16) for token in line.split()]
    return words


def signed32(word):
    return word - (1 << 32) if word & (1 << 31) else word


def case_job(cases, index):
    """Words of one job of a case file, whose second header word gives the words per job."""
    per_job = cases[1] or JOB_WORDS
    if index >= cases[0]:
        raise SystemExit(f"the case file holds {cases[0]} jobs, job {index} asked for")
    return cases[8 + per_job * index:8 + per_job * (index + 1)]


def snapshot_bytes(words):
    return b"".join(word.to_bytes(4, "little") for word in words)


def compose(cases, spec, stride):
    """Descriptor fields of the first listed job, and one snapshot from each listed job.

    A job given alone keeps its own NX, STRIDE and snapshots."""
    indices = [int(text) for text in spec.split(",")]
    first = case_job(cases, indices[0])
    if len(indices) == 1:
        nx, stride = first[5] & 0xFF, signed32(first[6])
        snaps = [snapshot_bytes(first[8 + SNAP_WORDS * n:8 + SNAP_WORDS * (n + 1)])
                 for n in range(nx + 1)]
    else:
        nx = len(indices) - 1
        snaps = [snapshot_bytes(case_job(cases, index)[8:8 + SNAP_WORDS]) for index in indices]
    if nx >= SNAPS_MAX or (nx > 0 and (stride == 0 or stride % 16 != 0)):
        raise SystemExit(f"job {spec}: {nx + 1} snapshots with a stride of {stride} bytes")
    return first, nx, stride, snaps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cfg", required=True)
    parser.add_argument("--cases", required=True, help="case file of the jobs that name none")
    parser.add_argument("--job", action="append", required=True,
                        help="case job, or a comma-separated list whose snapshots make one job, "
                        "after FILE: when the jobs are those of another case file")
    parser.add_argument("--stride", type=lambda text: int(text, 0), default=-0x200)
    parser.add_argument("--model", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    if len(args.job) >= RING_SIZE:
        raise SystemExit(f"at most {RING_SIZE - 1} jobs fit the rings")

    cfg = (read_words(args.cfg) + [0] * 256)[:256]
    files = {}
    jobs = []
    for spec in args.job:
        path, _, indices = spec.rpartition(":")
        path = path or args.cases
        if path not in files:
            files[path] = read_words(path)
        jobs.append((spec, *compose(files[path], indices, args.stride)))

    # a 2-D job has MY set, and the LY that it was drawn for goes to Y_ARM,
    # which holds one value for the whole run and which a 1-D job does not read
    arms = {job[4] >> 16 & 0xFF for _, job, _, _, _ in jobs if job[4] >> 8 & 0xFF}
    if len(arms) > 1:
        raise SystemExit(f"the 2-D jobs were drawn for LY {sorted(arms)}, Y_ARM holds one")
    if arms:
        cfg[CFG_LY] = arms.pop()

    # every job gets its own region, with snapshot 0 placed so that the others stay inside it
    memory = {}
    records = []
    for slot, (spec, job, nx, stride, snaps) in enumerate(jobs):
        region = SNAP_BASE + slot * SNAP_REGION * SNAPS_MAX
        addr = region + max(0, -stride * nx)
        if max(0, stride * nx) + addr + 128 > region + SNAP_REGION * SNAPS_MAX:
            raise SystemExit(f"job {spec}: a stride of {stride} bytes leaves its region")
        for n, snap in enumerate(snaps):
            memory[addr + n * stride] = snap

        # descriptor as the interface specification lays it out
        length, m, k, calset = (job[1] >> shift & 0xFF for shift in (0, 8, 16, 24))
        desc = bytearray(32)
        desc[0:8] = addr.to_bytes(8, "little")
        desc[8:12] = job[0].to_bytes(4, "little")
        desc[12:16] = bytes((length, m, k, calset))
        desc[16:20] = job[2].to_bytes(4, "little")
        desc[20:22] = (job[3] & 0xFFFF).to_bytes(2, "little")
        desc[22] = nx
        desc[23] = job[4] >> 8 & 0xFF
        desc[24:28] = (stride & 0xFFFFFFFF).to_bytes(4, "little")
        desc[28:32] = job[7].to_bytes(4, "little")
        memory[NRM_BASE + 32 * slot] = bytes(desc)

        # expected record from the C model, normal ring, no bus error
        numbers = cfg + list(desc) + list(b"".join(snaps)) + [0, slot, 0, 0]
        result = subprocess.run([args.model], input=" ".join(f"{word:x}" for word in numbers),
                                capture_output=True, text=True, check=True)
        record = next((line.split()[1:] for line in result.stdout.splitlines()
                       if line.startswith("record")), [])
        if len(record) != 64:
            raise SystemExit(f"job {spec}: model gave no 64-byte record")
        records.append(record)
        y_arm = f" MY {desc[23]} LY {cfg[CFG_LY]}" if desc[23] else ""
        print(f"job {slot}: case job {spec}, M {m} L {length}{y_arm} K {k}, NX {nx}, "
              f"stride {stride}, snapshot 0 at {addr:#x}")

    # registers, with the map and gains written only where they leave their reset values
    writes = []
    for ring, base in (("urg", URG_BASE), ("nrm", NRM_BASE), ("res", RES_BASE)):
        writes += [(REG_RING_BASE[ring], base), (REG_RING_BASE[ring] + 4, 0),
                   (REG_RING_BASE[ring] + 8, RING_SIZE)]
    writes.append((REG_JOB_CFG, cfg[CFG_THRESH] | cfg[CFG_LOAD] << 8))
    if cfg[CFG_LY]:
        writes.append((REG_Y_ARM, cfg[CFG_LY]))
    writes += [(REG_CHMAP + 4 * n, cfg[CFG_MAP + n]) for n in range(32) if cfg[CFG_MAP + n] != n]
    writes += [(REG_CAL + 4 * n, cfg[CFG_CAL + n]) for n in range(128)
               if cfg[CFG_CAL + n] != CAL_UNITY]
    writes += [(REG_COAL_COUNT, len(records)), (REG_IRQ_ENABLE, 1), (REG_CTRL, 1),
               (REG_NRM_PROD, len(records))]
    (out / "apb.hex").write_text(
        f"{len(writes):016x}\n" + "".join(f"{addr:08x}{data:08x}\n" for addr, data in writes))

    # 16-byte memory words with their word addresses
    text = ""
    for addr in sorted(memory):
        data = memory[addr]
        text += f"@{addr // 16:x}\n"
        for n in range(0, len(data), 16):
            text += data[n:n + 16][::-1].hex() + "\n"
    (out / "mem.hex").write_text(text)

    (out / "expected.hex").write_text(f"{RES_BASE:x}\n{len(records):x}\n" +
                                      "".join("\n".join(record) + "\n" for record in records))


if __name__ == "__main__":
    main()
