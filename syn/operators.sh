#!/bin/sh
# multiply, divide and modulo operators on signals, counted per module
# usage: syn/operators.sh <file list> <report>
set -e
list=$1
report=$2
yosys -q -p "read_slang --keep-hierarchy --ignore-assertions -f $list --top ej_top; proc; \
  tee -q -o $report.mul select -list t:\$mul; \
  tee -q -o $report.div select -list t:\$div t:\$mod t:\$divfloor t:\$modfloor"
{
  sed -n 's#\$.*##; s#/.*##; s#$# multiply#p' "$report.mul"
  sed -n 's#\$.*##; s#/.*##; s#$# divide#p' "$report.div"
} | sort | uniq -c > "$report"
rm -f "$report.mul" "$report.div"
awk '$3 == "multiply" { mul += $1 } $3 == "divide" { div += $1 }
     END { printf "multipliers: %d, divides: %d\n", mul, div }' "$report"
