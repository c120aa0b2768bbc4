#!/usr/bin/env bash
# runs every check as its own make target and counts the outcomes
# usage: dv/ci.sh TARGET...
# mutant targets run four at a time after the other checks
set -u
known=dv/known_failures.txt
log_dir=${BUILD:-build}/ci
rm -rf "$log_dir"
mkdir -p "$log_dir"

run_one() {
  target=$1
  start=$(date +%s)
  if timeout "${CHECK_TIMEOUT:-2400}" make --no-print-directory "$target" >"$log_dir/$target.log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  echo "$result $(($(date +%s) - start))" >"$log_dir/$target.result"
}
export -f run_one
export log_dir

checks=()
mutants=()
for target in "$@"; do
  case "$target" in
    mutant-*) mutants+=("$target") ;;
    *) checks+=("$target") ;;
  esac
done
for target in "${checks[@]}"; do
  run_one "$target"
done
if [ "${#mutants[@]}" -gt 0 ]; then
  printf '%s\n' "${mutants[@]}" | xargs -P "${MUTANT_JOBS:-4}" -I{} bash -c 'run_one {}'
fi

passed=0
failed=0
expected=0
for target in "$@"; do
  read -r result took <"$log_dir/$target.result" || { result=fail; took=0; }
  if grep -qE "^$target[[:space:]]" "$known" 2>/dev/null; then
    if [ "$result" = fail ]; then
      expected=$((expected + 1))
      echo "KNOWN FAIL  $target (${took}s)"
    else
      passed=$((passed + 1))
      echo "PASS        $target (${took}s), listed as a known failure"
    fi
  elif [ "$result" = pass ]; then
    passed=$((passed + 1))
    echo "PASS        $target (${took}s)"
  else
    failed=$((failed + 1))
    echo "FAIL        $target (${took}s)"
    tail -n 25 "$log_dir/$target.log" | sed 's/^/    /'
  fi
done
echo "known failures run and not counted: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
