#!/usr/bin/env python3
"""Run cocotb suites on Verilator with assertions and line and branch coverage.

Usage:
  run_verilator.py build BUILD TOP -- SOURCES...
  run_verilator.py run BUILD SUITE TOP MODULES PYPATH SEED -- SOURCES...
  run_verilator.py coverage BUILD SUITE... [--prefix PATH...] [--exclusions FILE]
                            [--cover SUITE...] [--known FILE]

The build command compiles the model of a top in BUILD/model_TOP, which suites
of one top share. The run command builds it if needed, runs the tests in
BUILD/SUITE and writes results.xml and exit_code there, as the simulator runs
do. COCOTB_TEST_FILTER selects tests. VERILATOR_RESET_FILL picks the initial
state: 2 random (default), 0 zeros. Under make -j the model's compile takes its
jobs from the calling make's job slots, and otherwise runs VERILATOR_BUILD_JOBS
jobs, or one a core that this process may use. The coverage command runs no
suite. It fails when a suite's results are missing, merges the suites'
coverage.dat, drops the points that the exclusion file lists, and fails below
90% of the line or the branch points of the files under each prefix. With
--cover it also merges the coverage.xml of the named suites and fails on any
cover-point bin that no suite hit, unless the known-issues file lists the bin
as `cover.POINT[BIN] reason`, in which case the miss is reported as a known
issue.
"""

import fcntl
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ET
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


def build_jobs():
    """Compile jobs of a model build outside make -j: VERILATOR_BUILD_JOBS, or one a core this process may use."""
    return int(os.environ.get("VERILATOR_BUILD_JOBS", 0)) or len(os.sched_getaffinity(0))


def compile_command(command, shared):
    """The runner's build commands with the compile's job count of this run.

    The runner gives the model's make -j with at most four jobs whatever the
    machine, which overloads two cores beside other jobs and leaves eight half
    used. Under make -j the model's make joins the calling make's job slots
    instead, so that the build and the suites beside it share one count.
    """

    def build_command():
        commands = command()
        for words in commands:
            if words[:1] == ["make"] and "-j" in words:
                at = words.index("-j")
                words[at : at + 2] = [] if shared else ["-j", str(build_jobs())]
        return commands

    return build_command


def build_model(build, top, sources):
    """Build the model of a top, which every suite of that top shares."""
    build = Path(build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    model = build / f"model_{top}"

    # Keep the compiler's optimization low, because the largest generated
    # functions take it tens of minutes at -Os; VERILATOR_OPT trades build time
    # against run time
    options = f"OPT_FAST={os.environ.get('VERILATOR_OPT', '-O1')} OPT_GLOBAL=-O1"
    flags = os.environ.get("MAKEFLAGS", "").split(" -- ")[0]
    shared = "--jobserver-auth=" in flags
    os.environ["MAKEFLAGS"] = f"{flags} -- {options}" if shared else options
    jobs = "the calling make's job slots" if shared else f"{build_jobs()} jobs"
    print(f"verilator: building {top} in {model} with {jobs}", flush=True)
    runner = get_runner("verilator")
    runner._build_command = compile_command(runner._build_command, shared)
    # Suites that make -j starts together would compile the shared model at
    # once, so each takes a lock on it and the later ones find it built
    with open(build / f"model_{top}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=[],
            hdl_toplevel=top,
            build_dir=model,
            build_args=BUILD_ARGS + sources,
            timescale=("1ns", "1ps"),
        )
    return runner, model


def run(build, suite, top, modules, pypath, seed, sources):
    folder = (Path(build) / suite).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    for name in ("results.xml", "exit_code", "coverage.dat", "coverage.xml"):
        (folder / name).unlink(missing_ok=True)
    runner, model = build_model(build, top, sources)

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


def read_exclusions(path):
    """Exclusions as (file, first line, last line, reason), one a line: FILE:LINE[-LAST] REASON."""
    exclusions = []
    if path is None:
        return exclusions
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        name, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        if not reason.strip() or not first.isdigit() or (last and not last.isdigit()):
            raise SystemExit(f"coverage: {path} line {number} needs FILE:LINE[-LAST] and a reason: {line}")
        exclusions.append((name, int(first), int(last or first), reason.strip()))
    return exclusions


def point_fields(line):
    """The key and value pairs of one point of a coverage.dat line."""
    text = line[3 : line.rindex("'")] if line.startswith("C '") else ""
    fields = {}
    for item in text.split("\x01"):
        key, _, value = item.partition("\x02")
        if key:
            fields[key] = value
    return fields


def line_coverage(build, suites, prefixes, exclusions):
    """Merge the suites' line and branch points and judge the files under the prefixes."""
    data = [build / suite / "coverage.dat" for suite in suites]
    missing = [str(path) for path in data if not path.exists()]
    if missing:
        print(f"coverage: no coverage data in {', '.join(missing)}")
        return 1
    merged = build / "coverage.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)

    # Keep the points of the files under the prefixes, less the exclusions, then let the tool count them
    kept = []
    files = set()
    excluded = {exclusion: 0 for exclusion in exclusions}
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            kept.append(line)
            continue
        fields = point_fields(line)
        path = Path(fields.get("f", "")).resolve()
        relative = str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else ""
        if not any(relative.startswith(prefix) for prefix in prefixes):
            continue
        number = int(fields.get("l", "0") or 0)
        hit = [e for e in exclusions if e[0] == relative and e[1] <= number <= e[2]]
        if hit:
            excluded[hit[0]] += 1
            continue
        kept.append(line)
        files.add(relative)
    if not files:
        print(f"coverage: no point under {', '.join(prefixes)} in {merged}")
        return 1
    unused = [f"{e[0]}:{e[1]}" for e, count in excluded.items() if count == 0]
    if unused:
        print(f"coverage: exclusions that match no point: {', '.join(unused)}")
        return 1
    for (name, first, last, reason), count in excluded.items():
        print(f"coverage: excluded {count} points of {name}:{first}-{last}: {reason}")
    selected = build / "coverage_rtl.dat"
    selected.write_text("\n".join(kept) + "\n")
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), str(selected)],
                   check=True, capture_output=True)
    report = subprocess.run(["verilator_coverage", "--report", "summary", str(selected)],
                            check=True, capture_output=True, text=True).stdout
    print(f"coverage: {len(files)} files under {', '.join(prefixes)} over {len(suites)} suites")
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


def known_misses(path):
    """Bins listed as known misses in the known-issues file, with their reasons."""
    known = {}
    if path:
        for line in Path(path).read_text().splitlines():
            match = re.match(r"^cover\.(\S+?)\[(.+?)\]\s+(.*)$", line.strip())
            if match:
                known[(match.group(1), match.group(2))] = match.group(3)
    return known


def cover_points(build, suites, known=None):
    """Merge the cover-point databases of the suites and fail on a bin that none hit."""
    known = known or {}
    files = [build / suite / "coverage.xml" for suite in suites]
    missing = [str(path) for path in files if not path.exists()]
    if missing:
        print(f"coverage: no cover-point database in {', '.join(missing)}")
        return 1
    points = {}
    for path in files:
        try:
            root = ET.parse(path).getroot()
        except ET.ParseError as exc:
            print(f"coverage: {path} does not parse ({exc})")
            return 1
        for element in root.iter():
            if "hits" not in element.attrib:
                continue
            point = element.attrib["abs_name"].rsplit(".", 1)[0]
            bins = points.setdefault(point, {})
            label = element.attrib.get("bin", element.tag)
            bins[label] = bins.get(label, 0) + int(element.attrib["hits"])
    if not points:
        print("coverage: the cover-point databases hold no bin")
        return 1
    missed = 0
    excused = 0
    for point in sorted(points):
        bins = points[point]
        unhit = [label for label, hits in bins.items() if hits == 0]
        print(f"cover {point}: {len(bins) - len(unhit)} of {len(bins)} bins hit"
              + (f", missed {'; '.join(unhit)}" if unhit else ""))
        for label in unhit:
            if (point, label) in known:
                excused += 1
                print(f"KNOWN ISSUE cover {point} [{label}]: {known[(point, label)]}")
            else:
                missed += 1
    total = sum(len(bins) for bins in points.values())
    print(f"coverage: {total - missed - excused} of {total} cover-point bins hit over {', '.join(suites)}, "
          f"{excused} listed as known misses")
    (build / "cover_points.txt").write_text(
        "".join(f"{point} {label} {hits}\n" for point in sorted(points) for label, hits in points[point].items()))
    if missed:
        print(f"coverage: {missed} cover-point bins missed")
        return 1
    return 0


def coverage(build, suites, prefixes, exclusions, cover_suites, known_file=None):
    build = Path(build).resolve()
    missing = [suite for suite in suites
               if not ((build / suite / "results.xml").exists() and (build / suite / "exit_code").exists())]
    if missing:
        print(f"coverage: no results of {', '.join(missing)} in {build}; make test runs the suites")
        return 1
    status = line_coverage(build, suites, prefixes, read_exclusions(exclusions))
    if cover_suites:
        status |= cover_points(build, cover_suites, known_misses(known_file))
    return status


def options(args, names):
    """Split args into the leading words and the lists after each option name."""
    found = {name: [] for name in names}
    current = None
    leading = []
    for arg in args:
        if arg in found:
            current = arg
        elif current:
            found[current].append(arg)
        else:
            leading.append(arg)
    return leading, found


def main():
    if len(sys.argv) < 2 or sys.argv[1] not in ("build", "run", "coverage"):
        print(__doc__)
        return 2
    if sys.argv[1] in ("build", "run"):
        split = sys.argv.index("--")
        if sys.argv[1] == "build":
            build, top = sys.argv[2:split]
            build_model(build, top, sys.argv[split + 1 :])
            return 0
        build, suite, top, modules, pypath, seed = sys.argv[2:split]
        run(build, suite, top, modules, pypath, seed, sys.argv[split + 1 :])
        return 0
    leading, found = options(sys.argv[2:], ("--prefix", "--exclusions", "--cover", "--known"))
    if len(found["--exclusions"]) > 1 or len(found["--known"]) > 1:
        print("coverage: one exclusion file and one known-issues file at most")
        return 2
    exclusions = found["--exclusions"][0] if found["--exclusions"] else None
    known_file = found["--known"][0] if found["--known"] else None
    return coverage(leading[0], leading[1:], found["--prefix"] or ["rtl/"], exclusions, found["--cover"],
                    known_file)


if __name__ == "__main__":
    sys.exit(main())
