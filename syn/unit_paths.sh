#!/bin/sh
# one line per unit from synth_unit_paths.rpt: slack, logic levels, start and end points
awk '/^Startpoint/ { start = $2; levels = 0 }
     /^Endpoint/ { finish = $2 }
     /ASAP7/ && !/\/(CLK|D|Q|QN) / { levels++ }
     /slack \(/ { printf "%9.1f %4d  %s -> %s\n", $1, levels, start, finish }' "$1" | sort -n
