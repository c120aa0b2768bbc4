#!/bin/sh
# synthesis figures from the flow's reports; a missing report or figure fails
# usage: syn/synth_report.sh <report folder>
reports=$1
stat=$reports/synth_stat.txt
for report in "$stat" "$reports/synth_slack.txt" "$reports/synth_mults.txt" \
  "$reports/synth_setup_endpoints.rpt"; do
  test -s "$report" || { echo "missing report $report"; exit 1; }
done

# totals of the top module, submodules included
awk '
  /Chip area for top module/ { chip = $NF }
  /=== design hierarchy ===/ { hierarchy = 1 }
  hierarchy && $3 == "cells" { cells = $1 }
  hierarchy && $3 ~ /^fake/ { macros += $1; macro_area += $2 }
  END {
    if (chip == "" || cells == "") { print "no top-level totals in synth_stat.txt"; exit 1 }
    printf "standard-cell area without macros: %.1f um2\n", chip - macro_area
    printf "macros: %d, area %.1f um2\n", macros, macro_area
    printf "cells: %d standard cells and %d macros\n", cells - macros, macros
  }' "$stat" || exit 1

awk '$3 == "multiply" { mul += $1 } $3 == "divide" { div += $1 }
     END { printf "multipliers: %d, divide and modulo operators: %d\n", mul, div }' "$reports/synth_mults.txt"

awk '
  $1 == "max" && $2 == "WC" { setup = $3 }
  $1 == "min" && $2 == "BC" { hold = $3 }
  END {
    if (setup !~ /^-?[0-9.]+$/ || hold !~ /^-?[0-9.]+$/) { print "no slack in synth_slack.txt"; exit 1 }
    printf "worst setup slack, WC, data pins: %.1f ps\n", setup
    printf "worst hold slack, BC, data pins, ideal clock: %.1f ps\n", hold
  }' "$reports/synth_slack.txt" || exit 1
echo "failing setup endpoints, WC: $(grep -c VIOLATED "$reports/synth_setup_endpoints.rpt")"
