#!/usr/bin/env python3
# writes the mutated copy of one table row's file, found by its old text as run.sh finds it
import csv
import sys

ident, table, source, target = sys.argv[1:5]
with open(table, newline="") as handle:
    rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["id"] == ident]
if not rows:
    sys.exit(f"no mutant {ident}")
old, new = rows[0]["old"], rows[0]["new"]

lines = open(source).read().split("\n")
hits = [i for i, line in enumerate(lines) if line.strip() == old]
if not hits:
    sys.exit(f"line gone: {old}")
line = lines[hits[0]]
lines[hits[0]] = line[: len(line) - len(line.lstrip())] + new
open(target, "w").write("\n".join(lines))
