#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf across the units, half in control logic, and gives
each an operator from a fixed list. The table is appended to, never rewritten.
run: applies each mutant of the enabled units to a copy of the tree and runs
the test named in its row. A mutant is killed when that test fails, including
by its cycle watchdog or an assertion; a build error is no kill.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<!\+)\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-:])-(?![->:])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("not-dropped", r"!(?!=)", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|busy|full|empty|count|credit|grant|"
                           r"done|pending|stall|last|push|pop|en|we)\b|_valid|_ready|_q\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|"
                  r"logic|typedef|assert|a_\w+\s*:|end|begin|else\s*$)")

# The test that each unit's mutants run against
UNIT_TESTS = {
    "alloc": "unit_alloc_hz",
    "hz": "unit_alloc_hz",
    "qk": "unit_qk_smx",
    "smx": "unit_qk_smx",
}
TOP_TEST = "top:smoke"

# Short top-level set that mutants of units without a testbench of their own run against
TOP_SMOKE = ("test_reset_values|test_single_job_t0|test_page_boundaries|test_head_counts_adjacent|"
             "test_error_statuses|test_page_read_error|test_commit_between_jobs")

# Watchdog scale for mutant runs; the baseline run shows the unmutated design passes with it
WATCHDOG_SCALE = "0.2"

# Shared floating-point helpers belong to the score array
UNIT_ALIASES = {"fp": "qk"}


def unit_of(path):
    match = re.match(r"arn_([a-z]+)", Path(path).name)
    if not match:
        return None
    return UNIT_ALIASES.get(match.group(1), match.group(1))


def candidates(files):
    lines = []
    for path in files:
        text = (ROOT / path).read_text().splitlines()
        in_assert = False
        for number, line in enumerate(text, start=1):
            if "`ifndef SYNTHESIS" in line:
                in_assert = True
            if in_assert:
                if "`endif" in line:
                    in_assert = False
                continue
            code = line.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            ops = [name for name, pattern, _ in OPERATORS if re.search(pattern, code)]
            if ops:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                lines.append((path, number, kind, line))
    return lines


def shuf(items, count, seed):
    """Draw with shuf, fed by a fixed random source."""
    source = ROOT / "build" / "shuf_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed.encode() * 4096)[:65536])
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", "-n", str(count), "--random-source", str(source)],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def draw(args):
    files = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl" / "units").glob("arn_*.sv"))
    rows = read_table()
    drawn = {(r["file"], r["old"]) for r in rows} | {(r["file"], r["old"]) for r in read_removed()}
    pool = [c for c in candidates(files) if (c[0], c[3].strip()) not in drawn]
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    picked = shuf(control, args.count // 2, args.seed + "c") + \
        shuf(data, args.count - args.count // 2, args.seed + "d")
    next_id = max((int(r["id"]) for r in rows + read_removed()), default=0) + 1
    for index, (path, number, kind, line) in enumerate(picked):
        usable = [(n, p, r) for n, p, r in OPERATORS if re.search(p, line.split("//")[0])]
        name, pattern, repl = usable[(next_id + index) % len(usable)]
        code, sep, comment = line.partition("//")
        new = re.sub(pattern, repl, code, count=1) + sep + comment
        unit = unit_of(path)
        rows.append({
            "id": str(next_id + index), "unit": unit, "file": path, "line": str(number),
            "kind": kind, "operator": name, "old": line.strip(), "new": new.strip(),
            "test": UNIT_TESTS.get(unit, TOP_TEST),
        })
    write_table(rows)
    print(f"mutants: {len(picked)} drawn, table has {len(rows)} rows")


REMOVED = ROOT / "dv" / "mutants_removed.tsv"
PROOFS = ROOT / "dv" / "mutant_proofs"


def read_removed():
    """Rows taken out of the table because they do not build, with the reason."""
    if not REMOVED.exists():
        return []
    with REMOVED.open() as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(
            (l for l in handle if not l.startswith("#")), delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run_one(row, build):
    """Run one row and return it with its result and the seconds it took."""
    begin = time.monotonic()
    row, result = run_row(row, build)
    return row, result, time.monotonic() - begin


def run_row(row, build):
    work = build / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ["rtl", "dv", "tools", "lint", "Makefile"]:
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, work / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(src, work / item)
    if row["id"] == "baseline":
        return run_test(row, work)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # Follow the line if edits above it moved it
    matches = [i + 1 for i, l in enumerate(lines) if l.strip() == row["old"]]
    if not matches:
        return row, "line gone"
    number = min(matches, key=lambda n: abs(n - int(row["line"])))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    if not builds(work):
        return row, "build error"
    row, result = run_test(row, work)
    if result == "survived" and (PROOFS / f"m{row['id']}.eqy").exists():
        result = prove(row, work)
    elif result == "survived" and (PROOFS / f"m{row['id']}.miter").exists():
        result = prove_miter(row, work)
    return row, result


def prove_miter(row, work):
    """Prove a surviving reset-value mutant equivalent with the sequential miter."""
    try:
        proc = subprocess.run([sys.executable, str(ROOT / "dv/scripts/reset_miter.py"), row["id"],
                               str(work / "miter")], capture_output=True, text=True, timeout=2400)
    except subprocess.TimeoutExpired:
        return "survived (miter proof timed out)"
    if proc.returncode == 0 and "is equivalent (proved)" in proc.stdout:
        return "equivalent (proved by the reset miter)"
    return "survived (miter proof failed)"


def prove(row, work):
    """Prove a surviving mutant equivalent to the original with eqy."""
    config = (PROOFS / f"m{row['id']}.eqy").read_text()
    config = config.replace("{rtl}", str(ROOT / "rtl")).replace("{gold}", str(ROOT / row["file"]))
    config = config.replace("{proofs}", str(PROOFS))
    config = config.replace("{gate}", str((work / row["file"]).resolve()))
    folder = work / "proof"
    folder.mkdir()
    (folder / "proof.eqy").write_text(config)
    try:
        # Run the partitions side by side, because a flattened unit gives thousands
        # of small proofs whose tool start-up dominates on a loaded machine
        proc = subprocess.run(["eqy", "-j", str(os.cpu_count() or 1), "-f", "proof.eqy"], cwd=folder,
                              capture_output=True, text=True,
                              timeout=2400)
    except subprocess.TimeoutExpired:
        return "survived (proof timed out)"
    if proc.returncode == 0 and "DONE (PASS" in proc.stdout:
        return "equivalent (proved)"
    return "survived (proof failed)"


def builds(work):
    """A mutant counts only if the mutated design still passes the lint parser."""
    rtl = work / "rtl"
    files = [str(rtl / l) for listing in ("macros.f", "arn.f") for l in (rtl / listing).read_text().split()]
    proc = subprocess.run(["slang", "--top", "arn_top", *files], capture_output=True, text=True)
    return proc.returncode == 0


def run_test(row, work):
    suite, _, subset = row["test"].partition(":")
    env = dict(os.environ)
    env["ARN_WATCHDOG_SCALE"] = WATCHDOG_SCALE
    if subset == "smoke":
        env["COCOTB_TEST_FILTER"] = TOP_SMOKE
    elif subset:
        env["COCOTB_TEST_FILTER"] = subset
    proc = subprocess.run(["make", "-s", "-C", str(work), f"sim-{suite}", "BUILD=build"],
                          capture_output=True, text=True, env=env)
    folder = work / "build" / "sim" / suite
    log = (folder / "sim.log").read_text(errors="replace") if (folder / "sim.log").exists() else ""
    if proc.returncode != 0 or not (folder / "exit_code").exists():
        return row, "build error"
    if re.search(r"error:|syntax error|Unknown module|elaboration failed", log, re.I) and \
            not (folder / "results.xml").exists():
        return row, "build error"
    check = subprocess.run([sys.executable, str(ROOT / "dv/scripts/check_results.py"),
                            str(work / "build" / "sim"), str(ROOT / "dv/known_issues.txt"), suite],
                           capture_output=True, text=True)
    return row, "killed" if check.returncode != 0 else "survived"


def baseline_tests(rows):
    """One test entry a suite that selects every test the rows name in it."""
    filters = {}
    for row in rows:
        suite, _, subset = row["test"].partition(":")
        subset = TOP_SMOKE if subset == "smoke" else subset
        filters.setdefault(suite, set()).add(subset)
    tests = []
    for suite, subsets in sorted(filters.items()):
        whole = "" in subsets
        tests.append(suite if whole else f"{suite}:{'|'.join(sorted(subsets))}")
    return tests


def run(args):
    began = time.monotonic()
    rows = read_table()
    enabled = set(args.units.split(",")) if args.units else set()
    chosen = set(args.ids.split(",")) if args.ids else set()
    todo = [r for r in rows if r["unit"] in enabled or r["id"] in chosen]
    if not todo:
        print("mutants: no unit or row enabled, nothing to run")
        print("0 passed, 0 failed")
        return 0
    # Work below the caller's build folder, which make passes down as BUILD
    build = ROOT / os.environ.get("BUILD", "build") / "mutants"
    build.mkdir(parents=True, exist_ok=True)
    waived = {}
    waiver_file = ROOT / "dv" / "mutant_waivers.txt"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mid, _, reason = line.partition(" ")
                waived[mid] = reason.strip()
    # The rules allow two waivers at most, each with its reason
    if len(waived) > 2 or not all(waived.values()):
        print(f"mutants: {len(waived)} waivers, or a waiver without its reason, in {waiver_file.name}")
        print("0 passed, 1 failed")
        return 1
    # The unmutated tree must pass every test that the mutants run against,
    # in one run a suite with the union of the rows' test filters
    tests = baseline_tests(todo)
    baselines = [{"id": "baseline", "unit": "-", "file": "-", "line": "0", "operator": "none",
                  "test": t, "old": "", "new": ""} for t in tests]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = list(pool.map(lambda r: run_one(dict(r, id="baseline"), build / f"base_{tests.index(r['test'])}"),
                             baselines))
    for row, result, seconds in base:
        print(f"baseline {row['test']}: {'passes' if result == 'survived' else result} ({seconds:.0f} s)")
        if result != "survived":
            print("mutants: the unmutated design fails a mutant test, so no mutant result counts")
            print("0 passed, 1 failed")
            return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, build), todo))
    killed = survived = 0
    for row, result, seconds in results:
        note = ""
        if result.startswith("survived") and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
            killed += 1
        elif result in ("killed", "equivalent (proved)", "equivalent (proved by the reset miter)"):
            killed += 1
        else:
            survived += 1
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {result}{note} "
              f"({seconds:.0f} s)")
    print(f"mutants: units {args.units} took {time.monotonic() - began:.0f} s with {args.jobs} jobs")
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="arneb")
    r = sub.add_parser("run")
    r.add_argument("--units", default="")
    r.add_argument("--ids", default="", help="rows to run by id, beside those of --units")
    r.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
