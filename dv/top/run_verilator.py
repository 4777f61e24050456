#!/usr/bin/env python3
"""Run the top-level cocotb tests on Verilator, with line and branch coverage.

Usage: run_verilator.py BUILD_DIR [RTL_DIR] [TEST_FILTER]

VERILATOR_RESET_FILL picks the initial state: 2 random (default), 0 zeros.
"""

import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
RESET_FILL = os.environ.get("VERILATOR_RESET_FILL", "2")
ROOT = HERE.parents[1]


def sources(rtl):
    files = []
    for listing in ("macros.f", "arn.f"):
        for line in (rtl / listing).read_text().split():
            files.append(rtl / line)
    return files + [HERE / "arn_tb_top.sv"]


def main():
    build = Path(sys.argv[1]).resolve()
    rtl = Path(sys.argv[2]).resolve() if len(sys.argv) > 2 else ROOT / "rtl"
    test_filter = sys.argv[3] if len(sys.argv) > 3 else None
    sys.path[:0] = [str(HERE), str(ROOT / "dv")]

    # Compile the generated model without optimization, because the largest
    # generated functions take the compiler tens of minutes at -Os
    os.environ["MAKEFLAGS"] = "OPT_FAST=-O0 OPT_GLOBAL=-O1"
    print(f"verilator: building arn_tb_top in {build}", flush=True)
    runner = get_runner("verilator")
    runner.build(
        sources=sources(rtl),
        hdl_toplevel="arn_tb_top",
        build_dir=build,
        build_args=[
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
        ],
        timescale=("1ns", "1ps"),
    )
    print("verilator: running test_main", flush=True)
    results = runner.test(
        test_module="test_main",
        hdl_toplevel="arn_tb_top",
        build_dir=build,
        test_dir=build,
        test_filter=test_filter,
        extra_env={"PYTHONPATH": f"{HERE}:{ROOT / 'dv'}"},
        plusargs=["+verilator+rand+reset+" + RESET_FILL],
        seed=1,
    )
    print(f"verilator: results in {results}", flush=True)


if __name__ == "__main__":
    main()
