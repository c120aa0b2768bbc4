#!/bin/sh
# runs one gate-level simulation and prints its wall-clock time
set -e
start=$(date +%s)
status=0
vvp -n "$1" +job="$2" || status=$?
echo "run time: $(( $(date +%s) - start )) s"
exit $status
