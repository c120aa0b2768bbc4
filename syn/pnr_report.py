#!/usr/bin/env python3
import json
import sys
from pathlib import Path

# usage: syn/pnr_report.py <layout folder> <unit>...
# One line per unit. A missing report or figure makes the unit fail.
FIELDS = ("cells", "area", "util", "wns WC", "whs WC", "wns BC", "whs BC", "drc", "routed")


def unit_line(folder, unit):
    logs = folder / unit / "logs/asap7" / unit / "base"
    reports = folder / unit / "reports/asap7" / unit / "base"
    finish = json.loads((logs / "6_report.json").read_text())
    route = json.loads((logs / "5_2_route.json").read_text())
    slack = {}
    for line in (reports / "route_slack.txt").read_text().splitlines():
        first, second, value = line.split()
        slack[first, second] = float(value)
    values = [
        finish["finish__design__instance__count__stdcell"],
        finish["finish__design__instance__area__stdcell"],
        finish["finish__design__instance__utilization"] * 100,
        slack["max", "WC"], slack["min", "WC"], slack["max", "BC"], slack["min", "BC"],
        route["detailedroute__route__drc_errors"],
    ]
    routed = slack["unrouted", "nets"] == 0
    passed = routed and values[7] == 0 and min(values[3:7]) >= 0
    text = "%7d %9.1f %5.1f %8.1f %8.1f %8.1f %8.1f %5d %6s" % (*values, "yes" if routed else "no")
    return passed, text


def main():
    folder = Path(sys.argv[1])
    failures = 0
    print("%-10s %7s %9s %5s %8s %8s %8s %8s %5s %6s" % ("unit", *FIELDS))
    for unit in sys.argv[2:]:
        try:
            passed, text = unit_line(folder, unit)
        except (OSError, KeyError, ValueError) as error:
            passed, text = False, f"no result ({error.__class__.__name__}: {error})"
        failures += not passed
        print(f"{unit:<10} {text}{'' if passed else '  FAIL'}")
    print(f"{len(sys.argv) - 2 - failures} passed, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
