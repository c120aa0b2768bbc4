#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table.

Lines are drawn with shuf from a fixed seed, per unit, alternating control and
datapath lines, and each line's fault is taken from a fixed operator list.
Rows already in the table are kept; a new draw only adds rows.
"""
import argparse
import csv
import os
import random
import re
import subprocess

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~(?!\^)", ""),
    (r"!(?!=)", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|busy|done|abort|count|last|full|empty|own|_en\b|sel|"
    r"step|sweep|stall|start|clear|wr_|rd_|err|pending|enable|phase")

SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|`|module|"
                  r"endmodule|end\b|begin\b|else\s*$|\)|\.|[a-z_0-9]+,$)")

# unit file, mutants drawn, test target that must catch them
UNITS = [
    ("rtl/ej_jac.v", 3, "test-jac"),
    ("rtl/ej_cordic.v", 3, "test-cordic"),
    ("rtl/ej_rot.v", 3, "test-jac"),
    ("rtl/ej_spec.v", 3, "test-back"),
    ("rtl/ej_cov.v", 3, "test-front"),
    ("rtl/ej_jobq.v", 3, "test-top-smoke_m4"),
    ("rtl/ej_reg.v", 2, "test-top-smoke_m4"),
    ("rtl/ej_dma.v", 2, "test-top-smoke_m4"),
    ("rtl/ej_prep.v", 2, "test-front"),
    ("rtl/ej_mdl.v", 2, "test-back"),
    ("rtl/ej_res.v", 2, "test-top-smoke_m4"),
    ("rtl/ej_mstore.v", 2, "test-jac"),
]

FIELDS = ["id", "file", "line", "class", "old", "new", "test", "status"]


def candidates(path):
    lines = open(path).read().splitlines()
    out = []
    for number, text in enumerate(lines, 1):
        if SKIP.match(text) or "include" in text:
            continue
        if not any(re.search(pattern, text) for pattern, _ in OPERATORS):
            continue
        kind = "control" if CONTROL.search(text) else "data"
        out.append((number, kind, text))
    return out


def shuffled(items, seed):
    source = f"/tmp/ej_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    text = "\n".join(str(index) for index in range(len(items)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout
    return [items[int(index)] for index in order.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    drawn = {row["file"] for row in rows}
    rng = random.Random(args.seed)
    next_id = len(rows) + 1
    want_control = True
    for path, count, test in UNITS:
        if path in drawn or not os.path.exists(path):
            continue
        pool = shuffled(candidates(path), args.seed + next_id)
        for _ in range(count):
            kind = "control" if want_control else "data"
            pick = next((c for c in pool if c[1] == kind), pool[0] if pool else None)
            if pick is None:
                break
            pool.remove(pick)
            number, kind, text = pick
            choices = [(p, r) for p, r in OPERATORS if re.search(p, text)]
            pattern, replacement = rng.choice(choices)
            new = re.sub(pattern, replacement, text, count=1)
            rows.append(dict(id=f"m{next_id:02d}", file=path, line=number, **{"class": kind},
                             old=text.strip(), new=new.strip(), test=test, status="drawn"))
            next_id += 1
            want_control = not want_control

    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {args.table}")


if __name__ == "__main__":
    main()
