#!/usr/bin/env python3
import argparse
import subprocess
from pathlib import Path

URG_BASE = 0x1000
NRM_BASE = 0x1400
RES_BASE = 0x1800
SNAP_ADDR = 0x2000
RING_SIZE = 2

REG_CTRL = 0x004
REG_IRQ_ENABLE = 0x010
REG_COAL_COUNT = 0x014
REG_JOB_CFG = 0x020
REG_RING_BASE = {"urg": 0x040, "nrm": 0x060, "res": 0x080}
REG_NRM_PROD = 0x06C
REG_CHMAP = 0x100
REG_CAL = 0x200

CFG_THRESH = 0
CFG_LOAD = 1
CFG_MAP = 32
CFG_CAL = 128
CAL_UNITY = 0x4000


def read_words(path):
    words = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0]
        words += [int(token, 16) for token in line.split()]
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cfg", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--job", type=int, default=0)
    parser.add_argument("--model", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    cfg = (read_words(args.cfg) + [0] * 256)[:256]
    cases = read_words(args.cases)
    if args.job >= cases[0]:
        raise SystemExit(f"{args.cases} holds {cases[0]} jobs")
    job = cases[8 + 40 * args.job:8 + 40 * (args.job + 1)]
    snap = b"".join(word.to_bytes(4, "little") for word in job[8:40])

    # descriptor as the interface specification lays it out
    length, m, k, calset = (job[1] >> shift & 0xFF for shift in (0, 8, 16, 24))
    desc = bytearray(32)
    desc[0:8] = SNAP_ADDR.to_bytes(8, "little")
    desc[8:12] = job[0].to_bytes(4, "little")
    desc[12:16] = bytes((length, m, k, calset))
    desc[16:20] = job[2].to_bytes(4, "little")
    desc[20:22] = (job[3] & 0xFFFF).to_bytes(2, "little")

    # registers, with the map and gains written only where they leave their reset values
    writes = []
    for ring, base in (("urg", URG_BASE), ("nrm", NRM_BASE), ("res", RES_BASE)):
        writes += [(REG_RING_BASE[ring], base), (REG_RING_BASE[ring] + 4, 0),
                   (REG_RING_BASE[ring] + 8, RING_SIZE)]
    writes.append((REG_JOB_CFG, cfg[CFG_THRESH] | cfg[CFG_LOAD] << 8))
    writes += [(REG_CHMAP + 4 * n, cfg[CFG_MAP + n]) for n in range(32) if cfg[CFG_MAP + n] != n]
    writes += [(REG_CAL + 4 * n, cfg[CFG_CAL + n]) for n in range(128)
               if cfg[CFG_CAL + n] != CAL_UNITY]
    writes += [(REG_COAL_COUNT, 1), (REG_IRQ_ENABLE, 1), (REG_CTRL, 1), (REG_NRM_PROD, 1)]
    (out / "apb.hex").write_text(
        f"{len(writes):016x}\n" + "".join(f"{addr:08x}{data:08x}\n" for addr, data in writes))

    # 16-byte memory words with their word addresses
    def beats(addr, data):
        text = f"@{addr // 16:x}\n"
        for n in range(0, len(data), 16):
            text += data[n:n + 16][::-1].hex() + "\n"
        return text

    (out / "mem.hex").write_text(beats(NRM_BASE, bytes(desc)) + beats(SNAP_ADDR, snap))

    # expected record from the C model, normal ring, slot 0, no bus error
    stdin = " ".join(f"{word:x}" for word in cfg + list(desc) + list(snap) + [0, 0, 0, 0])
    result = subprocess.run([args.model], input=stdin, capture_output=True, text=True, check=True)
    record = next(line.split()[1:] for line in result.stdout.splitlines()
                  if line.startswith("record"))
    if len(record) != 64:
        raise SystemExit("model gave no 64-byte record")
    (out / "expected.hex").write_text(f"{RES_BASE:x}\n" + "\n".join(record) + "\n")


if __name__ == "__main__":
    main()
