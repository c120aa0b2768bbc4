#!/bin/sh
# runs one gate-level simulation and prints its wall-clock time
# usage: dv/gls/run.sh <vvp file> <job folder> [plusargs]
set -e
image=$1
job=$2
shift 2
start=$(date +%s)
status=0
vvp -n "$image" +job="$job" "$@" || status=$?
echo "run time: $(( $(date +%s) - start )) s"
exit $status
