#!/usr/bin/env python3
"""Collect cocotb results and apply the known-issues list."""

import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def load_known(path, simulator):
    """Known issues by test name; a name that starts with 'verilator:' holds only for the Verilator runs."""
    known = {}
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if name.startswith("verilator:"):
            if simulator != "verilator":
                continue
            name = name.removeprefix("verilator:")
        known[name] = reason.strip()
    return known


def main():
    build = Path(sys.argv[1])
    known = load_known(sys.argv[2], build.name)
    suites = sys.argv[3:]
    passed, failed, known_failed, errors = 0, 0, 0, []
    for suite in suites:
        folder = build / suite
        results = folder / "results.xml"
        code_file = folder / "exit_code"
        if not results.exists() or not code_file.exists():
            errors.append(f"{suite}: no results (simulation did not run to the end)")
            failed += 1
            continue
        code = int(code_file.read_text().strip() or "1")
        try:
            tree = ET.parse(results)
        except ET.ParseError as exc:
            errors.append(f"{suite}: results do not parse ({exc})")
            failed += 1
            continue
        cases = list(tree.iter("testcase"))
        if not cases:
            errors.append(f"{suite}: no test ran")
            failed += 1
            continue
        suite_fail = code != 0
        for case in cases:
            name = f"{suite}.{case.get('name')}"
            bad = case.find("failure") is not None or case.find("error") is not None
            if case.find("skipped") is not None:
                errors.append(f"{name}: skipped")
                bad = True
            if bad and name in known:
                known_failed += 1
                print(f"KNOWN ISSUE {name}: {known[name]}")
            elif bad:
                failed += 1
                errors.append(f"{name}: FAILED")
            else:
                passed += 1
                print(f"PASS {name}")
        if suite_fail:
            if f"{suite}.*" in known:
                print(f"KNOWN ISSUE {suite}: simulator exit {code}: {known[suite + '.*']}")
            else:
                failed += 1
                errors.append(f"{suite}: simulator exit code {code} (assertion or error)")
    for err in errors:
        print(f"FAIL {err}")
    print(f"known issues: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
