#!/usr/bin/env bash
# applies one mutant from the table to a copy of the tree and runs its test
# exit 0 when the test catches the mutant, 1 when it survives, 2 when it cannot be run
set -u
id=$1
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "no mutant $id"; exit 2; }
file=$(cut -f3 <<<"$row")
old=$(cut -f6 <<<"$row")
new=$(cut -f7 <<<"$row")
test=$(cut -f8 <<<"$row")

copy=${BUILD:-build}/mutants/$id
rm -rf "$copy"
mkdir -p "$copy"
git ls-files -z | xargs -0 cp --parents -t "$copy"

OLD="$old" NEW="$new" python3 - "$copy/$file" <<'PY' || { echo "line gone: $old"; exit 2; }
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
old, new = os.environ["OLD"], os.environ["NEW"]
hits = [i for i, line in enumerate(lines) if line.strip() == old]
if not hits:
    sys.exit(1)
indent = lines[hits[0]][: len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
lines[hits[0]] = indent + new
open(path, "w").write("\n".join(lines))
PY

area=${test#test-}
area=${area%%-*}
if ! make -C "$copy" --no-print-directory BUILD=build "build-$area" >"$copy/build.log" 2>&1; then
  echo "$id does not build: not a kill"
  tail -5 "$copy/build.log"
  exit 2
fi
# a fault can stop simulated time in an endless loop, where no watchdog fires
timeout "${MUTANT_TIMEOUT:-600}" make -C "$copy" --no-print-directory BUILD=build "$test" \
  >"$copy/test.log" 2>&1
status=$?
if [ "$status" -eq 124 ]; then
  echo "$id: wall-clock time-out in $test, not a kill"
  exit 1
fi
if [ "$status" -eq 0 ]; then
  echo "$id survived $test"
  exit 1
fi
echo "$id killed by $test"
grep -m3 -E "FAIL|Assertion|watchdog|mismatch" "$copy/test.log"
exit 0
