#!/usr/bin/env bash
# runs every check as its own make target and counts the outcomes
# usage: dv/ci.sh TARGET...
set -u
known=dv/known_failures.txt
log_dir=${BUILD:-build}/ci
mkdir -p "$log_dir"
passed=0
failed=0
expected=0
failures=()
for target in "$@"; do
  log="$log_dir/$target.log"
  start=$(date +%s)
  if timeout "${CHECK_TIMEOUT:-1800}" make --no-print-directory "$target" >"$log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  took=$(($(date +%s) - start))
  if grep -qE "^$target[[:space:]]" "$known" 2>/dev/null; then
    if [ "$result" = fail ]; then
      expected=$((expected + 1))
      echo "KNOWN FAIL  $target (${took}s)"
      continue
    fi
    echo "PASS        $target (${took}s), listed as a known failure"
    passed=$((passed + 1))
    continue
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    echo "PASS        $target (${took}s)"
  else
    failed=$((failed + 1))
    failures+=("$target")
    echo "FAIL        $target (${took}s)"
    tail -n 25 "$log" | sed 's/^/    /'
  fi
done
echo "known failures run and not counted: $expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
