#!/usr/bin/env python3
"""Prove a drawn mutant equivalent to the original unit by a sequential miter.

Usage: reset_miter.py MUTANT_ID WORK_DIR [--cut MODULE ...] [--source FILE ...]

The unit of the mutant's row in dv/mutants.tsv and its mutated copy are read
side by side. Every instance of a --cut module is removed and its pins become
ports of the unit, so both copies see the same values there and the proof stays
within the one module. A wrapper holds the shared reset low in the first cycle,
starts every register without a reset value from a free value in each copy, and
asserts that every output of the two copies is equal in every later cycle. The
proof runs to an unbounded result (PDR), and only a pass counts.
"""

import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"


def read_row(mutant):
    for line in (ROOT / "dv" / "mutants.tsv").read_text().splitlines():
        fields = line.split("\t")
        if fields and fields[0] == mutant:
            header = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
            return dict(zip(header, fields))
    raise SystemExit(f"reset_miter: mutant {mutant} is not in dv/mutants.tsv")


def mutate(row, work):
    """Copy the unit with the mutated line, its module renamed with the suffix _mutant."""
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        raise SystemExit(f"reset_miter: line of mutant {row['id']} is gone from {row['file']}")
    index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    text = "".join(lines)
    top = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    text = re.sub(rf"^module\s+{top}\b", f"module {top}_mutant", text, count=1, flags=re.M)
    gate = work / f"{top}_mutant.sv"
    gate.write_text(text)
    return top, source, gate


def stub(module, work):
    """A black box with the ports of a module, taken from its header."""
    matches = list(RTL.rglob(f"{module}.sv"))
    if not matches:
        raise SystemExit(f"reset_miter: no source for {module}")
    text = matches[0].read_text()
    header = re.search(rf"^module\s+{module}\b.*?^\);", text, re.M | re.S)
    if not header:
        raise SystemExit(f"reset_miter: no port list found for {module}")
    path = work / f"{module}_box.sv"
    path.write_text("(* blackbox *)\n" + header.group(0) + "\nendmodule\n")
    return path


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def wrapper(ports, gold, gate):
    """Shared inputs, reset held low in the first cycle, every output compared."""
    lines = ["module reset_miter ("]
    inputs = [
        f"    input logic [{len(port['bits']) - 1}:0] {escape('in_' + name)}"
        for name, port in ports.items()
        if port["direction"] == "input"
    ]
    lines += [",\n".join(inputs), ");", "  logic started = 1'b0;", "  always @(posedge in_clk_i) started <= 1'b1;"]
    gold_pins, gate_pins, checks = [], [], []
    for name, port in ports.items():
        width = len(port["bits"]) - 1
        if port["direction"] == "output":
            for side, pins in (("gold", gold_pins), ("gate", gate_pins)):
                lines.append(f"  logic [{width}:0] {escape(side + '_' + name)};")
                pins.append(f"      .{escape(name)}({escape(side + '_' + name)})")
            checks.append(f"      assert ({escape('gold_' + name)} == {escape('gate_' + name)});")
        else:
            value = "started && in_rst_ni" if name == "rst_ni" else escape("in_" + name)
            gold_pins.append(f"      .{escape(name)}({value})")
            gate_pins.append(f"      .{escape(name)}({value})")
    lines.append(f"  {gold} u_gold (\n" + ",\n".join(gold_pins) + "\n  );")
    lines.append(f"  {gate} u_gate (\n" + ",\n".join(gate_pins) + "\n  );")
    lines += ["  always @(posedge in_clk_i) begin", "    if (started) begin", *checks, "    end", "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    mutant, work = sys.argv[1], Path(sys.argv[2]).resolve()
    args = sys.argv[3:]
    cuts, sources = [], []
    target = None
    for arg in args:
        if arg in ("--cut", "--source"):
            target = cuts if arg == "--cut" else sources
        elif target is not None:
            target.append(arg)
    work.mkdir(parents=True, exist_ok=True)
    row = read_row(mutant)
    print(f"reset_miter: mutant {mutant} of {row['file']}: '{row['old']}' -> '{row['new']}'", flush=True)
    top, gold, gate = mutate(row, work)
    boxes = [stub(module, work) for module in cuts]
    files = [RTL / "pkg" / "arn_pkg.sv", *[RTL / source for source in sources], *boxes, gold, gate]

    # Read both copies, turn each cut instance into ports, and list the ports
    evert = " ".join(f"t:{module}" for module in cuts)
    script = (
        f"read_slang -DSYNTHESIS {' '.join(map(str, files))} --top {top} --top {top}_mutant; proc; "
        + (f"expose -evert {evert}; " if cuts else "")
        + "opt_clean; write_rtlil units.il; write_json units.json"
    )
    subprocess.run(["yosys", "-q", "-p", script], cwd=work, check=True)
    modules = json.loads((work / "units.json").read_text())["modules"]
    ports = modules[top]["ports"]
    if ports.keys() != modules[f"{top}_mutant"]["ports"].keys():
        raise SystemExit("reset_miter: the two copies have different ports")
    (work / "reset_miter.sv").write_text(wrapper(ports, top, f"{top}_mutant"))
    (work / "reset_miter.sby").write_text(
        "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\nread_rtlil units.il\n"
        "read_verilog -sv -formal reset_miter.sv\nhierarchy -top reset_miter\nproc\nflatten\nasync2sync\n"
        "setundef -zero\nopt_clean\n\n[files]\nunits.il\nreset_miter.sv\n"
    )
    print(f"reset_miter: proving {top} against its mutant, {len(ports)} ports compared or shared", flush=True)
    proc = subprocess.run(["sby", "-f", "-d", "proof", "reset_miter.sby"], cwd=work, capture_output=True, text=True)
    summary = [line for line in proc.stdout.splitlines() if "summary" in line or "DONE" in line]
    print("\n".join(summary))
    if proc.returncode == 0 and "DONE (PASS" in proc.stdout:
        print(f"reset_miter: mutant {mutant} is equivalent (proved)")
        return 0
    print(f"reset_miter: mutant {mutant} is not proved equivalent")
    return 1


if __name__ == "__main__":
    sys.exit(main())
