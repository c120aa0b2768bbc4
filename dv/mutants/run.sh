#!/usr/bin/env bash
# applies one mutant from the table to a copy of the tree and runs its test
# exit 0 killed, 1 survived, 2 not run (no build, wall-clock limit), 3 line gone
set -u
id=$1
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "mutant $id: not in the table"; exit 2; }
file=$(cut -f3 <<<"$row")
old=$(cut -f6 <<<"$row")
new=$(cut -f7 <<<"$row")
test=$(cut -f8 <<<"$row")

copy=${BUILD:-build}/mutants/$id
rm -rf "$copy"
mkdir -p "$copy"
git ls-files -z | xargs -0 cp --parents -t "$copy"

if ! python3 dv/mutants/eqy/apply.py "$id" "$table" "$copy/$file" "$copy/$file" >"$copy/apply.log" 2>&1; then
  echo "mutant $id: line gone from $file ($old)"
  exit 3
fi
cat "$copy/apply.log"

# build first, so that a build error is reported as such and never as a kill
area=${test#test-}
area=${area%%-*}
start=$(date +%s)
if ! make -C "$copy" --no-print-directory BUILD=build "build-$area" >"$copy/build.log" 2>&1; then
  tail -n 5 "$copy/build.log"
  echo "mutant $id: does not build (build-$area), not a kill"
  exit 2
fi
built=$(date +%s)

# the testbench's own cycle watchdog ends a hung run; the wall-clock limit is a backstop only
timeout -k 10 "${MUTANT_TIMEOUT:-900}" make -C "$copy" --no-print-directory BUILD=build "$test" \
  >"$copy/test.log" 2>&1
status=$?
took="build $((built - start)) s, test $(($(date +%s) - built)) s"
rm -rf "$copy/build"
if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  echo "mutant $id: wall-clock limit of ${MUTANT_TIMEOUT:-900} s in $test, not a kill ($took)"
  exit 2
fi
if [ "$status" -eq 0 ]; then
  echo "mutant $id: survived $test ($took)"
  exit 1
fi
grep -m 3 -E "FAIL|Assertion|watchdog|mismatch|timeout" "$copy/test.log"
echo "mutant $id: killed by $test ($took)"
exit 0
