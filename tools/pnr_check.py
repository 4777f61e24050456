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


# Lines that the corner report must give, each (name, key, rule, limit):
# setup and hold slack at each corner, recovery and removal slack at the
# registers' clears, the earliest arrival at an input port
# (the minimum input delay is zero, so only the neighbours' clock latency
# makes it positive) and the macro pins left off the routing grid
CORNER_CHECKS = [
    ("setup", "WC", ">=", 0.0),
    ("setup", "BC", ">=", 0.0),
    ("hold", "WC", ">=", 0.0),
    ("hold", "BC", ">=", 0.0),
    ("recovery", "WC", ">=", 0.0),
    ("recovery", "BC", ">=", 0.0),
    ("removal", "WC", ">=", 0.0),
    ("removal", "BC", ">=", 0.0),
    ("port_early", "WC", ">", 0.0),
    ("port_early", "BC", ">", 0.0),
    ("macro_pins", "off_grid", "<=", 0),
    ("nets", "unrouted", "<=", 0),
]

# Lines that the corner report gives for the record
CORNER_FIGURES = [("port_late", "WC"), ("port_late", "BC")]

KNOWN_LINES = {(name, key) for name, key, _, _ in CORNER_CHECKS} | set(CORNER_FIGURES)


def corner_slacks(path):
    """Read the corner report; an unknown, repeated or unparsed line fails the check."""
    slacks = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 or (fields[0], fields[1]) not in KNOWN_LINES:
            raise ValueError(f"unparsed line in {path}: {line!r}")
        if (fields[0], fields[1]) in slacks:
            raise ValueError(f"repeated line in {path}: {line!r}")
        try:
            slacks[(fields[0], fields[1])] = float(fields[2])
        except ValueError:
            raise ValueError(f"unparsed value in {path}: {line!r}") from None
    return slacks


def holds(value, rule, limit):
    """Whether a figure meets its rule; a missing figure never does."""
    if value is None:
        return False
    if rule == ">=":
        return float(value) >= limit
    if rule == ">":
        return float(value) > limit
    return float(value) <= limit


def report(label, value):
    """Print a figure kept for the record; return 1 when it is missing."""
    if value is None:
        print(f"FAIL {label} missing")
        return 1
    print(f"     {label} = {value}")
    return 0


def judge(label, value, rule, limit):
    """Print a figure against its rule; return 1 when it fails or is missing."""
    verdict = holds(value, rule, limit)
    print(f"{'PASS' if verdict else 'FAIL'} {label} = {value} ({rule} {limit})")
    return int(not verdict)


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

    # Report the plain figures, a missing one counting as a failure
    failed = 0
    for stage, metric in FIGURES:
        failed += report(metric, stages[stage].get(metric))

    # Judge the rules, a missing figure counting as a failure
    for stage, metric, rule, limit in RULES:
        failed += judge(metric, stages[stage].get(metric), rule, limit)

    # Judge the corner report
    if not corner_file.is_file():
        print(f"FAIL missing {corner_file}")
        return 1
    try:
        slacks = corner_slacks(corner_file)
    except ValueError as error:
        print(f"FAIL {error}")
        return 1
    for name, key in CORNER_FIGURES:
        failed += report(f"{name} {key}", slacks.get((name, key)))
    for name, key, rule, limit in CORNER_CHECKS:
        failed += judge(f"{name} {key}", slacks.get((name, key)), rule, limit)
    total = len(FIGURES) + len(RULES) + len(CORNER_FIGURES) + len(CORNER_CHECKS)
    print(f"pnr check: {failed} of {total} figures and rules failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
