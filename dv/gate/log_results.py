#!/usr/bin/env python3
"""Write results.xml for a testbench that runs without cocotb, from its log and exit code.

The test passes only when the simulator exited 0 and the log holds the
testbench's own pass line and no error line.
"""

import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def main():
    folder, suite, test, pass_line = Path(sys.argv[1]), sys.argv[2], sys.argv[3], sys.argv[4]
    log = (folder / "sim.log").read_text(errors="replace") if (folder / "sim.log").exists() else ""
    code_file = folder / "exit_code"
    code = code_file.read_text().strip() if code_file.exists() else "missing"

    # Judge the run
    problems = []
    if code != "0":
        problems.append(f"simulator exit code {code}")
    if pass_line not in log.splitlines():
        problems.append(f"no line '{pass_line}' in sim.log")
    errors = [line for line in log.splitlines() if line.startswith(("ERROR", "FATAL"))]
    if errors:
        problems.append(f"{len(errors)} error lines, first: {errors[0]}")

    # Write one test case
    suites = ET.Element("testsuites")
    cases = ET.SubElement(suites, "testsuite", name=suite, tests="1", failures=str(int(bool(problems))))
    case = ET.SubElement(cases, "testcase", classname=test.rpartition(".")[0], name=test.rpartition(".")[2])
    if problems:
        ET.SubElement(case, "failure", message="; ".join(problems))
    ET.ElementTree(suites).write(folder / "results.xml", encoding="utf-8", xml_declaration=True)
    print(f"{suite}.{test.rpartition('.')[2]}: {'; '.join(problems) if problems else 'passed'}")


if __name__ == "__main__":
    main()
