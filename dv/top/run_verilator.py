#!/usr/bin/env python3
"""Run cocotb suites on Verilator with assertions and line and branch coverage.

Usage:
  run_verilator.py run BUILD SUITE TOP MODULES PYPATH SEED -- SOURCES...
  run_verilator.py coverage BUILD SUITE... [--prefix PATH...]

The run command builds the model of the suite's top in BUILD/model_TOP, which
suites of one top share, runs the tests in BUILD/SUITE and writes results.xml
and exit_code there, as the simulator runs do.
COCOTB_TEST_FILTER selects tests. VERILATOR_RESET_FILL picks the initial
state: 2 random (default), 0 zeros. The coverage command merges the suites'
coverage.dat and prints line and branch coverage of the files under each prefix.
"""

import fcntl
import os
import subprocess
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
RESET_FILL = os.environ.get("VERILATOR_RESET_FILL", "2")
BUILD_ARGS = [
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "--output-split-cfuncs",
    "1000",
]


def run(build, suite, top, modules, pypath, seed, sources):
    folder = (Path(build) / suite).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    # Suites of one top share its model, so that it is compiled once
    model = folder.parent / f"model_{top}"
    for name in ("results.xml", "exit_code", "coverage.dat"):
        (folder / name).unlink(missing_ok=True)

    # Keep the compiler's optimization low, because the largest generated
    # functions take it tens of minutes at -Os; VERILATOR_OPT trades build time
    # against run time
    os.environ["MAKEFLAGS"] = f"OPT_FAST={os.environ.get('VERILATOR_OPT', '-O1')} OPT_GLOBAL=-O1"
    print(f"verilator: building {top} for {suite} in {model}", flush=True)
    runner = get_runner("verilator")
    # Suites that make -j starts together would compile the shared model at
    # once, so each takes a lock on it and the later ones find it built
    with open(folder.parent / f"model_{top}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=[],
            hdl_toplevel=top,
            build_dir=model,
            build_args=BUILD_ARGS + sources,
            timescale=("1ns", "1ps"),
        )

    # The runner hands its own sys.path to the tests as PYTHONPATH
    sys.path[:0] = pypath.split(os.pathsep)
    print(f"verilator: running {modules} from a reset fill of {RESET_FILL}", flush=True)
    code = 0
    try:
        runner.test(
            test_module=modules.split(","),
            hdl_toplevel=top,
            hdl_toplevel_lang="verilog",
            build_dir=model,
            test_dir=folder,
            results_xml=str(folder / "results.xml"),
            test_filter=os.environ.get("COCOTB_TEST_FILTER") or None,
            plusargs=[f"+verilator+rand+reset+{RESET_FILL}", f"+verilator+seed+{int(seed) + 1}"],
            seed=int(seed),
        )
    except (RuntimeError, SystemExit) as exc:
        print(f"verilator: {suite} ended with an error: {exc}", flush=True)
        code = 1
    (folder / "exit_code").write_text(f"{code}\n")
    print(f"verilator: {suite} results in {folder / 'results.xml'}", flush=True)


def coverage(build, suites, prefixes):
    build = Path(build).resolve()
    data = [build / suite / "coverage.dat" for suite in suites]
    missing = [str(path) for path in data if not path.exists()]
    if missing:
        print(f"coverage: no coverage data in {', '.join(missing)}")
        return 1
    merged = build / "coverage.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)

    # Keep the points of the files under the prefixes, then let the tool count them
    kept = []
    files = set()
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            kept.append(line)
            continue
        name = line.split("\x01f\x02", 1)[1].split("\x01", 1)[0] if "\x01f\x02" in line else ""
        path = Path(name).resolve()
        relative = str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else ""
        if any(relative.startswith(prefix) for prefix in prefixes):
            kept.append(line)
            files.add(relative)
    if not files:
        print(f"coverage: no point under {', '.join(prefixes)} in {merged}")
        return 1
    selected = build / "coverage_rtl.dat"
    selected.write_text("\n".join(kept) + "\n")
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), str(selected)],
                   check=True, capture_output=True)
    report = subprocess.run(["verilator_coverage", "--report", "summary", str(selected)],
                            check=True, capture_output=True, text=True).stdout
    print(f"coverage: {len(files)} files under {', '.join(prefixes)} over {', '.join(suites)}")
    print(report.rstrip())
    figures = {}
    for row in report.splitlines():
        kind, _, rest = row.partition(":")
        if kind.strip() in ("line", "branch"):
            figures[kind.strip()] = float(rest.split("%")[0])
    if set(figures) != {"line", "branch"}:
        print("coverage: the summary has no line or branch figure")
        return 1
    goal = 90.0
    if min(figures.values()) < goal:
        print(f"coverage: below the {goal:.0f}% goal for lines and branches")
        return 1
    print(f"coverage: line and branch coverage meet the {goal:.0f}% goal")
    return 0


def main():
    if len(sys.argv) < 2 or sys.argv[1] not in ("run", "coverage"):
        print(__doc__)
        return 2
    if sys.argv[1] == "run":
        split = sys.argv.index("--")
        build, suite, top, modules, pypath, seed = sys.argv[2:split]
        run(build, suite, top, modules, pypath, seed, sys.argv[split + 1 :])
        return 0
    args = sys.argv[2:]
    prefixes = []
    if "--prefix" in args:
        split = args.index("--prefix")
        args, prefixes = args[:split], args[split + 1 :]
    return coverage(args[0], args[1:], prefixes or ["rtl/"])


if __name__ == "__main__":
    sys.exit(main())
