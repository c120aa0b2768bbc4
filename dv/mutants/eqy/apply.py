#!/usr/bin/env python3
# writes the mutated copy of one table row's file; where the old text occurs more than
# once, the occurrence nearest the row's line number is the one changed
import csv
import sys

ident, table, source, target = sys.argv[1:5]
with open(table, newline="") as handle:
    rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["id"] == ident]
if not rows:
    sys.exit(f"no mutant {ident}")
old, new, number = rows[0]["old"], rows[0]["new"], int(rows[0]["line"])

lines = open(source).read().split("\n")
hits = [i for i, line in enumerate(lines) if line.strip() == old]
if not hits:
    sys.exit(f"line gone: {old}")
index = min(hits, key=lambda i: abs(i + 1 - number))
if len(hits) > 1:
    print(f"{ident}: old text on lines {', '.join(str(i + 1) for i in hits)}, line {index + 1} changed")
line = lines[index]
lines[index] = line[: len(line) - len(line.lstrip())] + new
open(target, "w").write("\n".join(lines))
