#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf across the units, half in control logic, and gives
each an operator from a fixed list. The table is appended to, never rewritten.
run: applies each mutant of the enabled units to a copy of the tree and runs
the test named in its row on the simulator that the row names. A mutant is
killed when that test fails, including by its cycle watchdog or an assertion;
a build error is no kill. A surviving mutant with a proof in dv/mutant_proofs
counts as equivalent only by that proof. Its record (m<ID>.record) holds the
SHA-256 of every file that the proof reads and the proof's result, and a run
counts the recorded result only when every hash matches, and reruns the test
and then the proof otherwise. A row whose record proves it equivalent runs no
test.
record: runs the proofs of the rows given and writes their records.
measure: times each row's test on the simulator and on Verilator (the model
build included, as a mutated copy builds its own) on the unmutated tree, and
with --write puts the faster one in the rows' simulator column.
"""

import argparse
import csv
import hashlib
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
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "simulator"]
SIMULATORS = ("event", "verilator")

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

# Wall-clock limit of one proof in a mutant run; a proof that runs out of it is undecided, never a pass
PROOF_TIMEOUT = 2400

# A mutant run is one job of several, so a Verilator model build of its own compiles with one job
RUN_ENV = {"ARN_WATCHDOG_SCALE": WATCHDOG_SCALE, "VERILATOR_BUILD_JOBS": "1"}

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
            "test": UNIT_TESTS.get(unit, TOP_TEST), "simulator": "event",
        })
    write_table(rows)
    print(f"mutants: {len(picked)} drawn, table has {len(rows)} rows; "
          "run mutants.py measure --write to pick their simulators")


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
        handle.write("# simulator: where the row's test runs, event (the simulator) or verilator; "
                     "mutants.py measure --write sets the faster one\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def copy_tree(work):
    """A fresh copy of the files that a test run needs."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ["rtl", "dv", "tools", "syn", "lint", "Makefile"]:
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, work / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(src, work / item)


def mutated_text(row):
    """The text of the row's file with its line mutated, or None when the line is gone."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    # Follow the line if edits above it moved it
    matches = [i + 1 for i, l in enumerate(lines) if l.strip() == row["old"]]
    if not matches:
        return None
    number = min(matches, key=lambda n: abs(n - int(row["line"])))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    return "".join(lines)


def run_one(row, build):
    """Run one row and return it with its result, a note and the seconds it took."""
    begin = time.monotonic()
    result, note = run_row(row, build)
    return row, result, note, time.monotonic() - begin


def run_row(row, build):
    work = build / f"m{row['id']}"
    copy_tree(work)
    if row["id"] == "baseline":
        return run_test(row, work), ""
    text = mutated_text(row)
    if text is None:
        return "line gone", ""
    (work / row["file"]).write_text(text)
    if not builds(work):
        return "build error", ""

    # Skip the test of a mutant whose matching record proves it equivalent,
    # because no test can kill it
    recorded = proved_record(row)
    if recorded:
        print(f"mutant {row['id']}: used the proof record {record_path(row).name}, every hash matches: {recorded}; "
              "its test was not run", flush=True)
        return recorded, "from its proof record"

    result = run_test(row, work)
    if result != "survived" or proof_file(row) is None:
        return result, ""

    # Count a recorded proof only while every file it read is unchanged
    recorded, reason = read_record(row, proof_hashes(row))
    if recorded:
        print(f"mutant {row['id']}: used the proof record {record_path(row).name}, every hash matches: {recorded}",
              flush=True)
        return recorded, "from its proof record"
    print(f"mutant {row['id']}: {reason}, so the proof runs", flush=True)
    return run_proof(row, work), "proof rerun"


# Proof records: the files each proof reads and the tools it runs
RECORDED_RESULTS = ("equivalent (proved)", "equivalent (proved by the reset miter)",
                    "survived (proof failed)", "survived (miter proof failed)")
PROVED = RECORDED_RESULTS[:2]


def proved_record(row):
    """The recorded proof of equivalence of a row whose record matches every current hash, else None."""
    if proof_file(row) is None or mutated_text(row) is None:
        return None
    recorded, _ = read_record(row, proof_hashes(row))
    return recorded if recorded in PROVED else None


def proof_file(row):
    for suffix in ("eqy", "miter"):
        path = PROOFS / f"m{row['id']}.{suffix}"
        if path.exists():
            return path
    return None


def record_path(row):
    return PROOFS / f"m{row['id']}.record"


def proof_inputs(row):
    """Every file that the row's proof reads, beside the mutated copy of the row's file."""
    proof = proof_file(row)
    files = {proof, ROOT / row["file"]}
    if proof.suffix == ".eqy":
        for folder, name in re.findall(r"\{(rtl|proofs)\}/(\S+)", proof.read_text()):
            files.add((ROOT / "rtl" if folder == "rtl" else PROOFS) / name)
    else:
        listing = ROOT / "rtl" / "arn.f"
        files |= {listing, PROOFS / "macro_stubs.sv", ROOT / "dv" / "scripts" / "reset_miter.py"}
        files |= {ROOT / "rtl" / name for name in listing.read_text().split()}
    return sorted(files)


def tool_version(command):
    try:
        proc = subprocess.run(command, capture_output=True, text=True, timeout=60)
    except (OSError, subprocess.TimeoutExpired):
        return "missing"
    if proc.returncode != 0:
        return "missing"
    # Keep the name and version, without the build details in parentheses
    return re.sub(r"\s*\(.*?\)", "", (proc.stdout + proc.stderr).strip().splitlines()[0])


def proof_hashes(row):
    """Hashes of the proof's inputs by path, and the versions of its tools, as the record holds them."""
    hashes = {}
    for path in proof_inputs(row):
        relative = str(path.relative_to(ROOT))
        hashes[relative] = hashlib.sha256(path.read_bytes()).hexdigest() if path.exists() else "missing"
    text = mutated_text(row)
    hashes[f"mutated {row['file']}"] = hashlib.sha256(text.encode()).hexdigest() if text is not None else "missing"
    tools = [("yosys", ["yosys", "-V"])]
    tools.append(("eqy", ["eqy", "--version"]) if proof_file(row).suffix == ".eqy" else ("sby", ["sby", "--version"]))
    for name, command in tools:
        hashes[f"tool {name}"] = tool_version(command)
    return hashes


def read_record(row, current):
    """The recorded result when the record matches every current hash, else None and the reason."""
    path = record_path(row)
    if not path.exists():
        return None, f"no proof record {path.name}"
    recorded = {}
    result = None
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "result" and len(fields) == 2:
            result = fields[1]
        elif fields[0] == "sha256" and len(fields) == 3:
            recorded[fields[2]] = fields[1]
        elif fields[0] == "tool" and len(fields) == 3:
            recorded[f"tool {fields[1]}"] = fields[2]
        elif fields[0] != "seconds":
            return None, f"{path.name} has a line that is not understood: {line}"
    if result not in RECORDED_RESULTS:
        return None, f"{path.name} holds no result"
    changed = sorted(key for key in set(current) | set(recorded) if current.get(key) != recorded.get(key))
    if changed:
        return None, f"{path.name} does not match {', '.join(changed)}"
    if "missing" in current.values():
        return None, f"a file or tool of the proof is missing"
    return result, ""


def write_record(row, hashes, result, seconds):
    lines = [f"# Proof record of mutant {row['id']}, written by dv/scripts/mutants.py record. A mutant run counts",
             "# the result only while every hash below matches, and reruns the proof otherwise",
             f"result\t{result}", f"seconds\t{seconds:.0f}"]
    lines += [f"tool\t{key.removeprefix('tool ')}\t{value}" for key, value in hashes.items() if key.startswith("tool ")]
    lines += [f"sha256\t{value}\t{key}" for key, value in hashes.items() if not key.startswith("tool ")]
    record_path(row).write_text("\n".join(lines) + "\n")


def proof_jobs():
    return int(os.environ.get("MUTANT_PROOF_JOBS", 0)) or len(os.sched_getaffinity(0))


def run_proof(row, work, timeout=PROOF_TIMEOUT):
    if proof_file(row).suffix == ".eqy":
        return prove(row, work, timeout)
    return prove_miter(row, work, timeout)


def prove_miter(row, work, timeout=PROOF_TIMEOUT):
    """Prove a surviving reset-value mutant equivalent with the sequential miter."""
    try:
        proc = subprocess.run([sys.executable, str(ROOT / "dv/scripts/reset_miter.py"), row["id"],
                               str(work / "miter")], capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "survived (miter proof timed out)"
    (work / "miter.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode == 0 and "is equivalent (proved)" in proc.stdout:
        return "equivalent (proved by the reset miter)"
    return "survived (miter proof failed)"


def prove(row, work, timeout=PROOF_TIMEOUT):
    """Prove a surviving mutant equivalent to the original with eqy."""
    config = (PROOFS / f"m{row['id']}.eqy").read_text()
    config = config.replace("{rtl}", str(ROOT / "rtl")).replace("{gold}", str(ROOT / row["file"]))
    config = config.replace("{proofs}", str(PROOFS))
    config = config.replace("{gate}", str((work / row["file"]).resolve()))
    folder = work / "proof"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir()
    (folder / "proof.eqy").write_text(config)
    try:
        # Run the partitions side by side, because a flattened unit gives thousands
        # of small proofs whose tool start-up dominates on a loaded machine
        proc = subprocess.run(["eqy", "-j", str(proof_jobs()), "-f", "proof.eqy"], cwd=folder,
                              capture_output=True, text=True, timeout=timeout)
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


def test_filter(subset):
    return TOP_SMOKE if subset == "smoke" else subset


def run_test(row, work):
    """Run the row's test in the copy on its simulator: killed, survived or build error."""
    suite, _, subset = row["test"].partition(":")
    env = dict(os.environ, **RUN_ENV)
    if subset:
        env["COCOTB_TEST_FILTER"] = test_filter(subset)
    verilator = row["simulator"] == "verilator"
    results = work / "build" / ("verilator" if verilator else "sim")
    target = f"sim-verilator-{suite}" if verilator else f"sim-{suite}"
    proc = subprocess.run(["make", "-s", "-C", str(work), target, "BUILD=build"],
                          capture_output=True, text=True, env=env)
    (work / "make.log").write_text(proc.stdout + proc.stderr)
    folder = results / suite
    log = (folder / "sim.log").read_text(errors="replace") if (folder / "sim.log").exists() else ""
    if proc.returncode != 0 or not (folder / "exit_code").exists():
        return "build error"
    if re.search(r"error:|syntax error|Unknown module|elaboration failed", log, re.I) and \
            not (folder / "results.xml").exists():
        return "build error"
    check = subprocess.run([sys.executable, str(ROOT / "dv/scripts/check_results.py"),
                            str(results), str(ROOT / "dv/known_issues.txt"), suite],
                           capture_output=True, text=True)
    return "killed" if check.returncode != 0 else "survived"


def baseline_tests(rows):
    """One test entry a suite and simulator that selects every test the rows name in it."""
    filters = {}
    for row in rows:
        suite, _, subset = row["test"].partition(":")
        filters.setdefault((suite, row["simulator"]), set()).add(test_filter(subset))
    tests = []
    for (suite, simulator), subsets in sorted(filters.items()):
        whole = "" in subsets
        tests.append((suite if whole else f"{suite}:{'|'.join(sorted(subsets))}", simulator))
    return tests


def build_folder():
    """The mutant work folder below the caller's build folder, which make passes down as BUILD."""
    build = ROOT / os.environ.get("BUILD", "build") / "mutants"
    build.mkdir(parents=True, exist_ok=True)
    return build


def check_simulators(rows):
    wrong = [r["id"] for r in rows if r.get("simulator") not in SIMULATORS]
    if wrong:
        print(f"mutants: rows {', '.join(wrong)} name no simulator of {', '.join(SIMULATORS)}")
    return not wrong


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
    if not check_simulators(todo):
        print("0 passed, 1 failed")
        return 1
    build = build_folder()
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
    # The unmutated tree must pass every test that the mutants run against, on
    # the simulator they run it on, in one run a suite with the union of the rows' test filters
    # The baselines leave out the tests of rows that their proof records settle
    tests = baseline_tests([r for r in todo if not proved_record(r)])
    baselines = [{"id": "baseline", "unit": "-", "file": "-", "line": "0", "operator": "none",
                  "test": test, "simulator": simulator, "old": "", "new": ""} for test, simulator in tests]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = list(pool.map(lambda i: run_one(baselines[i], build / f"base_{i}"), range(len(baselines))))
    for row, result, _, seconds in base:
        print(f"baseline {row['test']} on {row['simulator']}: {'passes' if result == 'survived' else result} "
              f"({seconds:.0f} s)")
        if result != "survived":
            print("mutants: the unmutated design fails a mutant test, so no mutant result counts")
            print("0 passed, 1 failed")
            return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, build), todo))
    killed = survived = recorded = 0
    for row, result, note, seconds in results:
        if note == "from its proof record":
            recorded += 1
        note = f" ({note})" if note else ""
        if result.startswith("survived") and row["id"] in waived:
            note += f" (waived: {waived[row['id']]})"
            killed += 1
        elif result == "killed" or result in PROVED:
            killed += 1
        else:
            survived += 1
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']} on {row['simulator']}: "
              f"{result}{note} ({seconds:.0f} s)")
    print(f"mutants: {len(todo)} rows of units {args.units or '-'} and ids {args.ids or '-'} took "
          f"{time.monotonic() - began:.0f} s with {args.jobs} jobs, {recorded} proofs counted from their records")
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


def record(args):
    """Run the proofs of the rows given and write their records."""
    rows = [r for r in read_table() if proof_file(r)]
    chosen = set(args.ids.split(",")) if args.ids else {r["id"] for r in rows}
    todo = [r for r in rows if r["id"] in chosen]
    unknown = chosen - {r["id"] for r in todo}
    if unknown:
        print(f"mutants: no proof for rows {', '.join(sorted(unknown))}")
        return 1
    build = build_folder() / "records"

    def one(row):
        work = build / f"m{row['id']}"
        if work.exists():
            shutil.rmtree(work)
        text = mutated_text(row)
        if text is None:
            return row, "line gone", 0.0, False
        (work / row["file"]).parent.mkdir(parents=True)
        (work / row["file"]).write_text(text)
        hashes = proof_hashes(row)
        print(f"mutant {row['id']}: proving with {proof_file(row).name}", flush=True)
        begin = time.monotonic()
        result = run_proof(row, work, args.timeout)
        seconds = time.monotonic() - begin
        # Write no record of an undecided proof, or of one whose files changed while it ran
        written = result in RECORDED_RESULTS and proof_hashes(row) == hashes
        if written:
            write_record(row, hashes, result, seconds)
        return row, result, seconds, written

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, todo))
    status = 0
    for row, result, seconds, written in results:
        print(f"mutant {row['id']}: {result} ({seconds:.0f} s), "
              + (f"recorded in {record_path(row).name}" if written else "no record written"))
        if not written or result not in PROVED:
            status = 1
    return status


def timed_make(work, target, env):
    begin = time.monotonic()
    proc = subprocess.run(["make", "-s", "-C", str(work), target, "BUILD=build"], capture_output=True, text=True,
                          env=env)
    return proc, time.monotonic() - begin


def measure(args):
    """Time each row's test on both simulators in an unmutated copy, the Verilator model build included."""
    rows = read_table()
    chosen = set(args.ids.split(",")) if args.ids else {r["id"] for r in rows}
    todo = [r for r in rows if r["id"] in chosen]
    tests = sorted({r["test"] for r in todo})
    work = build_folder() / "measure"
    copy_tree(work)
    env = dict(os.environ, **RUN_ENV)
    env.pop("COCOTB_TEST_FILTER", None)

    def suite_env(test):
        suite, _, subset = test.partition(":")
        return suite, dict(env, COCOTB_TEST_FILTER=test_filter(subset)) if subset else env

    def verilator_side():
        builds_of = {}
        times = {}
        for test in tests:
            suite, test_env = suite_env(test)
            top = subprocess.run(["make", "-s", "-C", str(work), f"suite-top-{suite}"], capture_output=True,
                                 text=True, check=True).stdout.strip()
            if top not in builds_of:
                proc, seconds = timed_make(work, f"verilator-model-{top}", env)
                builds_of[top] = seconds if proc.returncode == 0 else None
                print(f"measure: Verilator model of {top} built in {seconds:.0f} s", flush=True)
            proc, seconds = timed_make(work, f"sim-verilator-{suite}", test_env)
            times[test] = (builds_of[top], seconds if proc.returncode == 0 else None)
            print(f"measure: {test} on Verilator {seconds:.0f} s after the model build", flush=True)
        return times

    def event_side():
        times = {}
        for test in tests:
            suite, test_env = suite_env(test)
            proc, seconds = timed_make(work, f"sim-{suite}", test_env)
            times[test] = seconds if proc.returncode == 0 else None
            print(f"measure: {test} on the simulator {seconds:.0f} s", flush=True)
        return times

    with ThreadPoolExecutor(max_workers=2) as pool:
        verilator_job = pool.submit(verilator_side)
        event_job = pool.submit(event_side)
        verilator_times, event_times = verilator_job.result(), event_job.result()
    faster = {}
    status = 0
    print("measure: test, simulator seconds, Verilator build and run seconds, faster")
    for test in tests:
        build, run_seconds = verilator_times[test]
        event = event_times[test]
        if None in (build, run_seconds, event):
            print(f"measure: {test} did not run on both simulators, so it keeps its simulator")
            status = 1
            continue
        faster[test] = "verilator" if build + run_seconds < event else "event"
        print(f"measure: {test}\t{event:.0f}\t{build:.0f} + {run_seconds:.0f}\t{faster[test]}")
    if args.write:
        for row in rows:
            if row["id"] in chosen and row["test"] in faster:
                row["simulator"] = faster[row["test"]]
        write_table(rows)
        print(f"measure: simulator column written for {sum(r['test'] in faster for r in todo)} rows")
    return status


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
    p = sub.add_parser("record", help="run the proofs of the rows given and write their records")
    p.add_argument("--ids", default="", help="rows by id, every row with a proof when empty")
    p.add_argument("--jobs", type=int, default=1)
    p.add_argument("--timeout", type=int, default=PROOF_TIMEOUT, help="seconds a proof may take")
    m = sub.add_parser("measure", help="time each row's test on both simulators")
    m.add_argument("--ids", default="", help="rows by id, every row when empty")
    m.add_argument("--write", action="store_true", help="write the faster simulator into the rows")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return {"run": run, "record": record, "measure": measure}[args.cmd](args)


if __name__ == "__main__":
    sys.exit(main())
