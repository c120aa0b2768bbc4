#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table.

Lines are drawn with shuf from a fixed seed, per unit, alternating control and
datapath lines, and each line's fault is taken from a fixed operator list.
Rows already in the table are kept, and a new draw only adds rows. A row whose
status is "removed" (it does not build, or its line is gone) gets one new row
from the same unit and class, drawn the same way from lines that are not yet in
the table and whose text occurs once in their file.

With --added REV, the draw takes --count lines only from those added to the RTL
since the revision REV, alternating control and datapath lines, starting with
control, so that a later feature gets mutants on its own lines.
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

# unit, its files, mutants drawn, the test that must catch them
UNITS = [
    ("jac", ["rtl/ej_jac.v", "rtl/ej_jac_order.v", "rtl/ej_jac_angle.v",
             "rtl/ej_jac_sort.v", "rtl/ej_jac_rows.v", "rtl/ej_jac_pass.v"], 3, "test-jac"),
    ("cordic", ["rtl/ej_cordic.v"], 3, "test-cordic"),
    ("rot", ["rtl/ej_rot.v"], 3, "test-rot"),
    ("spec", ["rtl/ej_spec.v", "rtl/ej_spec_min.v", "rtl/ej_spec_vbuf.v",
              "rtl/ej_spec_rank.v", "rtl/ej_spec_scan.v", "rtl/ej_spec_peak.v",
              "rtl/ej_spec_issue.v", "rtl/ej_spec_pair.v", "rtl/ej_spec_pair_map.v"], 3, "test-back"),
    ("cov", ["rtl/ej_cov.v", "rtl/ej_cov_scale.v", "rtl/ej_cov_group.v",
             "rtl/ej_cov_ops.v"], 3, "test-front"),
    ("jobq", ["rtl/ej_jobq.v"], 3, "test-jobq"),
    ("reg", ["rtl/ej_reg.v", "rtl/ej_reg_irq.v", "rtl/ej_reg_map.v"], 2, "test-jobq"),
    ("dma", ["rtl/ej_dma.v"], 2, "test-dma"),
    ("prep", ["rtl/ej_prep.v", "rtl/ej_prep_fill.v"], 2, "test-front"),
    ("mdl", ["rtl/ej_mdl.v"], 2, "test-back"),
    ("res", ["rtl/ej_res.v"], 2, "test-dma"),
    ("mstore", ["rtl/ej_mstore.v"], 2, "test-jac"),
    # drawn only from added lines
    ("esp", ["rtl/ej_esp.v", "rtl/ej_esp_tls.v", "rtl/ej_esp_pen.v", "rtl/ej_esp_pen_src.v",
             "rtl/ej_esp_qr.v", "rtl/ej_esp_givens.v", "rtl/ej_esp_ang.v"], 0, "test-esp"),
]

FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "note"]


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


def draw_row(rows, rng, seed, unit, paths, test, kind, note=""):
    # a line whose text is repeated in its file is not drawn, so that the old text
    # names exactly one line and a removed line is seen as gone
    taken = {(row["file"], row["old"]) for row in rows}
    pool = []
    for path in paths:
        texts = [line.strip() for line in open(path).read().splitlines()]
        pool += [(path,) + item for item in candidates(path)
                 if (path, item[2].strip()) not in taken and texts.count(item[2].strip()) == 1]
    next_id = len(rows) + 1
    pool = shuffled(pool, seed + next_id)
    pick = next((c for c in pool if c[2] == kind), pool[0] if pool else None)
    if pick is None:
        return None
    path, number, kind, text = pick
    choices = [(p, r) for p, r in OPERATORS if re.search(p, text)]
    pattern, replacement = rng.choice(choices)
    new = re.sub(pattern, replacement, text, count=1)
    row = dict(id=f"m{next_id:02d}", unit=unit, file=path, line=number, **{"class": kind},
               old=text.strip(), new=new.strip(), test=test, status="drawn", note=note)
    rows.append(row)
    return row


def added_lines(revision):
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], capture_output=True,
                          text=True, check=True).stdout
    added = {}
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            start, _, length = re.search(r"\+(\d+)(,(\d+))?", line).groups()
            first = int(start)
            added.setdefault(path, set()).update(range(first, first + int(length or 1)))
    return added


def draw_added(rows, rng, seed, revision, count):
    added = added_lines(revision)
    taken = {(row["file"], row["old"]) for row in rows}
    pool = []
    for unit, paths, _, test in UNITS:
        for path in paths:
            texts = [line.strip() for line in open(path).read().splitlines()]
            pool += [(unit, test, path) + item for item in candidates(path)
                     if item[0] in added.get(path, ())
                     and (path, item[2].strip()) not in taken
                     and texts.count(item[2].strip()) == 1]
    pool = shuffled(pool, seed + len(rows) + 1)
    want_control = True
    for _ in range(count):
        kind = "control" if want_control else "data"
        pick = next((c for c in pool if c[4] == kind), pool[0] if pool else None)
        if pick is None:
            break
        pool.remove(pick)
        unit, test, path, number, kind, text = pick
        choices = [(p, r) for p, r in OPERATORS if re.search(p, text)]
        pattern, replacement = rng.choice(choices)
        new = re.sub(pattern, replacement, text, count=1)
        rows.append(dict(id=f"m{len(rows) + 1:02d}", unit=unit, file=path, line=number,
                         **{"class": kind}, old=text.strip(), new=new.strip(), test=test,
                         status="drawn", note=f"added since {revision}"))
        want_control = not want_control


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--added", metavar="REV")
    parser.add_argument("--count", type=int, default=2)
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    for row in rows:
        row["note"] = row.get("note") or ""
    drawn = {row["unit"] for row in rows}
    rng = random.Random(args.seed)
    if args.added:
        draw_added(rows, rng, args.seed, args.added, args.count)
    next_id = len(rows) + 1
    want_control = True
    for unit, paths, count, test in UNITS:
        if unit in drawn or not all(os.path.exists(path) for path in paths):
            continue
        pool = [(path,) + item for path in paths for item in candidates(path)]
        pool = shuffled(pool, args.seed + next_id)
        for _ in range(count):
            kind = "control" if want_control else "data"
            pick = next((c for c in pool if c[2] == kind), pool[0] if pool else None)
            if pick is None:
                break
            pool.remove(pick)
            path, number, kind, text = pick
            choices = [(p, r) for p, r in OPERATORS if re.search(p, text)]
            pattern, replacement = rng.choice(choices)
            new = re.sub(pattern, replacement, text, count=1)
            rows.append(dict(id=f"m{next_id:02d}", unit=unit, file=path, line=number,
                             **{"class": kind}, old=text.strip(), new=new.strip(), test=test,
                             status="drawn", note=""))
            next_id += 1
            want_control = not want_control

    # replacements, one per removed row, in id order
    units = {unit: (paths, test) for unit, paths, _, test in UNITS}
    replaced = {match.group(1) for row in rows
                for match in [re.search(r"replaces (m\d+)", row["note"])] if match}
    for row in list(rows):
        if row["status"] != "removed" or row["id"] in replaced:
            continue
        paths, test = units[row["unit"]]
        rng = random.Random(f"{args.seed}-{row['id']}")
        draw_row(rows, rng, args.seed, row["unit"], paths, test, row["class"],
                 note=f"replaces {row['id']}")

    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    live = sum(row["status"] != "removed" for row in rows)
    print(f"{len(rows)} rows in {args.table}, {live} live")


if __name__ == "__main__":
    main()
