#!/usr/bin/env python3
"""Layout sign-off figures of one block, read from the flow's metrics."""

import json
import sys
from pathlib import Path

# Figures that must hold, as (stage file, metric, rule, limit)
RULES = [
    ("6_report.json", "finish__timing__setup__ws", ">=", 0.0),
    ("6_report.json", "finish__timing__hold__ws", ">=", 0.0),
    ("6_report.json", "finish__timing__setup__tns", ">=", 0.0),
    ("6_report.json", "finish__timing__hold__tns", ">=", 0.0),
    ("5_2_route.json", "detailedroute__route__drc_errors", "<=", 0),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "<=", 0),
]

# Figures that are reported beside them
FIGURES = [
    ("6_report.json", "finish__design__instance__count__stdcell"),
    ("6_report.json", "finish__design__instance__count__macros"),
    ("6_report.json", "finish__design__instance__area"),
    ("6_report.json", "finish__design__die__area"),
    ("6_report.json", "finish__timing__drv__max_slew"),
    ("6_report.json", "finish__timing__drv__max_cap"),
    ("5_2_route.json", "detailedroute__route__net"),
]


# Slacks that the corner report must give, each at least zero
CORNER_CHECKS = [("setup", "WC"), ("setup", "BC"), ("hold", "WC"), ("hold", "BC")]


def corner_slacks(path):
    """Read the per-corner slack lines; an unparsed line fails the check."""
    slacks = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3:
            raise ValueError(f"unparsed line in {path}: {line!r}")
        slacks[(fields[0], fields[1])] = float(fields[2])
    return slacks


def main() -> int:
    if len(sys.argv) != 3:
        print("usage: pnr_check.py LOG_FOLDER CORNER_SLACK_FILE")
        return 2
    folder = Path(sys.argv[1])
    corner_file = Path(sys.argv[2])
    print(f"pnr check: metrics in {folder}")

    # Read every stage file once
    stages = {}
    for name in {rule[0] for rule in RULES} | {figure[0] for figure in FIGURES}:
        path = folder / name
        if not path.is_file():
            print(f"FAIL missing {path}")
            return 1
        stages[name] = json.loads(path.read_text())

    # Report the plain figures
    for stage, metric in FIGURES:
        print(f"     {metric} = {stages[stage].get(metric, 'missing')}")

    # Judge the rules, a missing figure counting as a failure
    failed = 0
    for stage, metric, rule, limit in RULES:
        value = stages[stage].get(metric)
        if value is None:
            verdict = False
        elif rule == ">=":
            verdict = float(value) >= limit
        else:
            verdict = float(value) <= limit
        print(f"{'PASS' if verdict else 'FAIL'} {metric} = {value} ({rule} {limit})")
        failed += not verdict

    # Judge setup and hold at each corner
    if not corner_file.is_file():
        print(f"FAIL missing {corner_file}")
        return 1
    try:
        slacks = corner_slacks(corner_file)
    except ValueError as error:
        print(f"FAIL {error}")
        return 1
    for check, corner in CORNER_CHECKS:
        value = slacks.get((check, corner))
        verdict = value is not None and value >= 0.0
        print(f"{'PASS' if verdict else 'FAIL'} {check} slack at {corner} = {value} (>= 0)")
        failed += not verdict
    total = len(RULES) + len(CORNER_CHECKS)
    print(f"pnr check: {failed} of {total} rules failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
