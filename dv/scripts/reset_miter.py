#!/usr/bin/env python3
"""Prove a drawn mutant equivalent to the original unit by a sequential miter.

Usage: reset_miter.py MUTANT_ID WORK_DIR

The proof file dv/mutant_proofs/m<ID>.miter holds one setting a line:

  engine dprove          the unbounded proof to run, one of these three
  engine pdr
  engine induction K    (K is the depth of the k-induction)
  unit MODULE           the unit to compare, when the mutated line sits in one of
                        its submodules (the unit's copy takes the mutated one)
  cut MODULE ...        modules whose instances are removed from the unit
  differ REGISTER ...   registers of the unit that the induction lets differ
  invariant EXPRESSION  a relation over gold_NAME and gate_NAME that the
                        induction proves as well (for example between the
                        registers that may differ and those that may not)

Every source of rtl/arn.f is read, with black boxes for the RAM macros, so a
unit finds its submodules wherever they are.

The unit of the mutant's row in dv/mutants.tsv and its mutated copy are read
side by side. When the row's line sits in a submodule, the setting unit names
the unit around it, and that unit is compared with a copy of itself whose
instance of the submodule is the mutated copy. Every instance of a cut module,
in the unit or in its submodules, is removed and its pins become ports of the
unit, so both copies see the same values from it while the values each copy
sends to it are compared. A wrapper holds the shared reset low in the
first cycle. Every register without a reset value starts from a free value that
is the same in both copies (the same power-on state), matched by its name, and
a register with no match starts free in each copy. Undefined constants become
zero in both copies. The wrapper compares every output of the two copies in
every cycle after the reset cycle, and the pins towards a cut instance from the
reset cycle on, because a cut instance can hold state that no reset clears (a
RAM).

All three engines are unbounded. pdr runs property-directed reachability
(IC3) in SymbiYosys until it finds an inductive invariant. dprove runs ABC's
sequential equivalence flow: it proves the corresponding registers of the two
copies equal by induction, merges them, and proves the rest of the miter by
induction and PDR. induction K makes every register of the unit an output too
and runs k-induction of depth K in SymbiYosys on the whole set: the outputs,
every register pair but those named by differ, and each invariant, which must
hold in every cycle after the reset cycle. A base case and an induction step
that both pass prove every one of them in all reachable states. A mutant whose
registers are equal only under a condition needs it, because register
correspondence alone cannot hold there. Only a proof counts, and a failed,
undecided or timed-out run is a failure.
"""

import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
PROOFS = ROOT / "dv" / "mutant_proofs"
ENGINES = ("dprove", "pdr", "induction")
TIMEOUT = 1800


def yosys(args, work, step):
    """Run Yosys and stop the proof with the log's last lines if it fails."""
    proc = subprocess.run(["yosys", *args], cwd=work, capture_output=True, text=True)
    if proc.returncode != 0:
        print("\n".join((proc.stdout + proc.stderr).splitlines()[-10:]))
        raise SystemExit(f"reset_miter: {step} failed, so the mutant is not proved equivalent")


def read_row(mutant):
    for line in (ROOT / "dv" / "mutants.tsv").read_text().splitlines():
        fields = line.split("\t")
        if fields and fields[0] == mutant:
            header = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
            return dict(zip(header, fields))
    raise SystemExit(f"reset_miter: mutant {mutant} is not in dv/mutants.tsv")


def read_proof(mutant):
    """Engine and cut modules of the mutant's proof file."""
    path = PROOFS / f"m{mutant}.miter"
    if not path.exists():
        raise SystemExit(f"reset_miter: no proof file m{mutant}.miter")
    settings = {"engine": [], "unit": [], "cut": [], "differ": [], "invariant": []}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split("#")[0].split()
        if not words:
            continue
        if words[0] not in settings or len(words) < 2:
            raise SystemExit(f"reset_miter: m{mutant}.miter line {number} is not understood: {line}")
        if words[0] == "invariant":
            settings["invariant"].append(" ".join(words[1:]))
        else:
            settings[words[0]] += words[1:]
    engine = settings["engine"]
    if not engine or engine[0] not in ENGINES:
        raise SystemExit(f"reset_miter: m{mutant}.miter must name one engine of {', '.join(ENGINES)}")
    if engine[0] == "induction":
        if len(engine) != 2 or not engine[1].isdigit() or int(engine[1]) < 1:
            raise SystemExit(f"reset_miter: m{mutant}.miter must give the induction its depth")
        depth = int(engine[1])
    elif len(engine) != 1 or settings["differ"] or settings["invariant"]:
        raise SystemExit(f"reset_miter: m{mutant}.miter gives {engine[0]} settings of the induction")
    else:
        depth = 0
    if len(settings["unit"]) > 1:
        raise SystemExit(f"reset_miter: m{mutant}.miter names more than one unit")
    unit = settings["unit"][0] if settings["unit"] else None
    return engine[0], depth, unit, settings["cut"], settings["differ"], settings["invariant"]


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


def enclose(unit, sub, work):
    """Copy the unit with its instance of the mutated submodule renamed to the mutated copy."""
    matches = list(RTL.rglob(f"{unit}.sv"))
    if not matches:
        raise SystemExit(f"reset_miter: no source for {unit}")
    text = matches[0].read_text()
    text, renamed = re.subn(rf"^module\s+{unit}\b", f"module {unit}_mutant", text, count=1, flags=re.M)
    text, placed = re.subn(rf"^(\s*){sub}\b(?=\s*[#\w])", rf"\g<1>{sub}_mutant", text, flags=re.M)
    if not renamed or not placed:
        raise SystemExit(f"reset_miter: {unit} has no instance of {sub}")
    gate = work / f"{unit}_mutant.sv"
    gate.write_text(text)
    return matches[0], gate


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


def wrapper(ports, unit_ports, gold, gate, registers=(), differ=(), invariants=()):
    """Shared inputs, reset held low in the first cycle, one output flags any difference."""
    lines = ["module reset_miter (", "    output logic differ,"]
    inputs = [
        f"    input logic [{len(port['bits']) - 1}:0] {escape('in_' + name)}"
        for name, port in ports.items()
        if port["direction"] == "input"
    ]
    lines += [",\n".join(inputs), ");", "  logic started = 1'b0;", "  always @(posedge in_clk_i) started <= 1'b1;"]
    gold_pins, gate_pins, after_reset, always = [], [], [], []
    for name, port in ports.items():
        width = len(port["bits"]) - 1
        if port["direction"] == "output":
            for side, pins in (("gold", gold_pins), ("gate", gate_pins)):
                lines.append(f"  logic [{width}:0] {escape(side + '_' + name)};")
                pins.append(f"      .{escape(name)}({escape(side + '_' + name)})")
            check = f"({escape('gold_' + name)} != {escape('gate_' + name)})"
            if name in differ:
                continue
            (after_reset if name in unit_ports or name in registers else always).append(check)
        else:
            value = "started && in_rst_ni" if name == "rst_ni" else escape("in_" + name)
            gold_pins.append(f"      .{escape(name)}({value})")
            gate_pins.append(f"      .{escape(name)}({value})")
    lines.append(f"  {gold} u_gold (\n" + ",\n".join(gold_pins) + "\n  );")
    lines.append(f"  {gate} u_gate (\n" + ",\n".join(gate_pins) + "\n  );")
    outputs = " ||\n      ".join(after_reset) or "1'b0"
    cut_pins = " ||\n      ".join(always) or "1'b0"
    lines.append(f"  assign differ = (started && (\n      {outputs})) ||\n      {cut_pins};")
    lines.append("  always @* assert (!differ);")
    for invariant in invariants:
        # A register of a submodule keeps its instance path in its name, which needs escaping
        invariant = re.sub(r"\b(?:gold|gate)_\w+(?:\.\w+)+", lambda m: escape(m.group(0)), invariant)
        lines.append(f"  always @* if (started) assert ({invariant});")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def share_start(netlist):
    """Start each mutant register without reset from its original's start value.

    Each such register of the mutant copy gets a multiplexer on its output that
    shows the original copy's register of the same name until the wrapper's
    first cycle has passed. A register with a reset shows its reset value in the
    first cycle through the reset multiplexer, and its own output has no name, so
    it is left free. Returns the number of bits matched, the number of named bits
    left free in the mutant copy, and the number of registers without a name.
    """
    module = netlist["modules"]["reset_miter"]
    cells, names = module["cells"], module["netnames"]
    started = names["started"]["bits"][0]
    named = {}
    for name, net in names.items():
        if net.get("hide_name") or not name.startswith(("u_gold.", "u_gate.")):
            continue
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                named.setdefault(bit, (name, index))
    gold_starts = {bit for cell in cells.values() if cell["type"] == "$anyinit"
                   for bit in cell["connections"]["Q"] if isinstance(bit, int)}
    next_bit = 1 + max(bit for net in names.values() for bit in net["bits"] if isinstance(bit, int))
    next_bit = max(next_bit, 1 + max(bit for cell in cells.values() for pins in cell["connections"].values()
                                     for bit in pins if isinstance(bit, int)))
    matched = unmatched = nameless = 0
    for cell_name, cell in list(cells.items()):
        if cell["type"] != "$anyinit":
            continue
        q = cell["connections"]["Q"]
        owners = {named.get(bit, ("",))[0].split(".")[0] for bit in q} - {""}
        if not owners:
            nameless += 1
        if owners != {"u_gate"}:
            continue
        pairs = []
        for position, bit in enumerate(q):
            name, index = named.get(bit, ("", 0))
            if not name.startswith("u_gate."):
                continue
            gold = names.get("u_gold." + name[len("u_gate."):])
            gold_bit = gold["bits"][index] if gold and index < len(gold["bits"]) else None
            if gold_bit in gold_starts:
                pairs.append((position, gold_bit))
        unmatched += sum(1 for bit in q if named.get(bit, ("",))[0].startswith("u_gate.")) - len(pairs)
        if not pairs:
            continue
        matched += len(pairs)
        raw = list(q)
        for position, _ in pairs:
            raw[position] = next_bit
            next_bit += 1
        cell["connections"]["Q"] = raw
        cells[cell_name + "$start"] = {
            "hide_name": 1, "type": "$mux", "parameters": {"WIDTH": format(len(pairs), "032b")},
            "attributes": {}, "port_directions": {"A": "input", "B": "input", "S": "input", "Y": "output"},
            "connections": {"A": [gold_bit for _, gold_bit in pairs], "B": [raw[p] for p, _ in pairs],
                            "S": [started], "Y": [q[p] for p, _ in pairs]},
        }
    return matched, unmatched, nameless


def prepare(work):
    """Flatten the miter, turn registers without reset into free starts, and share them."""
    (work / "miter_prep.ys").write_text(
        "read_rtlil units.il\nread_verilog -sv -formal reset_miter.sv\nhierarchy -top reset_miter\nproc\n"
        "flatten\nasync2sync\nsetundef -zero\nopt_clean\nmemory_map -formal\nopt -fast\n"
        "formalff -clk2ff -ff2anyinit\nopt_clean\nwrite_json miter_prep.json\n"
    )
    yosys(["-q", "-l", "miter_prep.log", "miter_prep.ys"], work, "flattening the miter")
    netlist = json.loads((work / "miter_prep.json").read_text())
    matched, unmatched, nameless = share_start(netlist)
    (work / "miter_shared.json").write_text(json.dumps(netlist))
    print(f"reset_miter: {matched} register bits without reset start alike in both copies, {unmatched} "
          f"named bits start free in the mutant copy, {nameless} registers have no name (reset)", flush=True)


def run_dprove(work):
    """Write the miter as an AIG and run ABC's dprove on it."""
    (work / "miter_aig.ys").write_text(
        "read_json miter_shared.json\nhierarchy -top reset_miter\nchformal -remove\nsetundef -undriven -anyseq\n"
        "techmap\nsetundef -zero\nopt -fast\ndffunmap\naigmap\nopt_clean\n"
        "write_aiger -zinit -map miter.aim miter.aig\n"
    )
    yosys(["-q", "-l", "miter_aig.log", "miter_aig.ys"], work, "writing the miter AIG")
    header = (work / "miter.aig").read_bytes().split(b"\n", 1)[0].decode()
    print(f"reset_miter: miter AIG {header}", flush=True)
    fields = header.split()
    if len(fields) < 6 or fields[4] != "1" or any(f != "0" for f in fields[6:]):
        print("reset_miter: the miter AIG must have exactly one output and no other property")
        return False
    try:
        proc = subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; print_stats; dprove"], cwd=work,
                              capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        print(f"reset_miter: dprove did not finish in {TIMEOUT} s")
        return False
    (work / "dprove.log").write_text(proc.stdout + proc.stderr)
    verdicts = re.findall(r"Networks are (\w+)", proc.stdout)
    print("\n".join(l for l in proc.stdout.splitlines() if "Networks are" in l or "i/o =" in l))
    return proc.returncode == 0 and verdicts == ["equivalent"]


def run_pdr(work):
    """Prove every comparison with PDR in SymbiYosys."""
    (work / "reset_miter.sby").write_text(
        "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\nread_json miter_shared.json\n"
        "hierarchy -top reset_miter\n\n[files]\nmiter_shared.json\n"
    )
    try:
        proc = subprocess.run(["sby", "-f", "-d", "proof", "reset_miter.sby"], cwd=work, capture_output=True,
                              text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        print(f"reset_miter: pdr did not finish in {TIMEOUT} s")
        return False
    print("\n".join(line for line in proc.stdout.splitlines() if "summary" in line or "DONE" in line))
    return proc.returncode == 0 and "DONE (PASS" in proc.stdout


def run_induction(work, depth):
    """Prove every comparison and invariant by k-induction in SymbiYosys."""
    (work / "reset_miter.sby").write_text(
        f"[options]\nmode prove\ndepth {depth}\n\n[engines]\nsmtbmc yices\n\n[script]\n"
        "read_json miter_shared.json\nhierarchy -top reset_miter\n\n[files]\nmiter_shared.json\n"
    )
    try:
        proc = subprocess.run(["sby", "-f", "-d", "proof", "reset_miter.sby"], cwd=work, capture_output=True,
                              text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        print(f"reset_miter: induction did not finish in {TIMEOUT} s")
        return False
    print("\n".join(line for line in proc.stdout.splitlines() if "summary" in line or "DONE" in line))
    return proc.returncode == 0 and "DONE (PASS" in proc.stdout


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    mutant, work = sys.argv[1], Path(sys.argv[2]).resolve()
    engine, depth, unit, cuts, differ, invariants = read_proof(mutant)
    work.mkdir(parents=True, exist_ok=True)
    row = read_row(mutant)
    print(f"reset_miter: mutant {mutant} of {row['file']}: '{row['old']}' -> '{row['new']}'", flush=True)
    top, gold, gate = mutate(row, work)
    gates = [gate]
    if unit:
        gold, unit_gate = enclose(unit, top, work)
        gates.append(unit_gate)
        top = unit
    boxes = [stub(module, work) for module in cuts]
    cut_files = {f"{module}.sv" for module in cuts}
    design = [RTL / name for name in (RTL / "arn.f").read_text().split()
              if Path(name).name not in cut_files and RTL / name != gold]
    files = [*design, PROOFS / "macro_stubs.sv", *boxes, gold, *gates]

    # Read both copies, list the unit's own ports, then turn each cut instance into ports
    evert = " ".join(f"t:{module}" for module in cuts)
    script = (
        f"read_slang -DSYNTHESIS {' '.join(map(str, files))} --top {top} --top {top}_mutant; proc; "
        "write_json unit_ports.json; "
        + (f"expose -evert {evert}; " if cuts else "")
        + "opt_clean; write_json units_cut.json; "
        + ("setattr -mod -unset top; flatten; memory_map; opt_clean; expose -dff; opt_clean; "
           if engine == "induction" else "")
        + "write_rtlil units.il; write_json units.json"
    )
    yosys(["-q", "-p", script], work, "reading the two copies")
    unit_ports = json.loads((work / "unit_ports.json").read_text())["modules"][top]["ports"]
    modules = json.loads((work / "units.json").read_text())["modules"]
    ports = modules[top]["ports"]
    if ports.keys() != modules[f"{top}_mutant"]["ports"].keys():
        raise SystemExit("reset_miter: the two copies have different ports")
    cut_ports = json.loads((work / "units_cut.json").read_text())["modules"][top]["ports"]
    if cuts and len(cut_ports) == len(unit_ports):
        raise SystemExit(f"reset_miter: no instance of {', '.join(cuts)} was cut")
    registers = set(ports) - set(cut_ports)
    missing = set(differ) - registers
    if missing:
        raise SystemExit(f"reset_miter: no register {', '.join(sorted(missing))} in {top}")
    (work / "reset_miter.sv").write_text(
        wrapper(ports, unit_ports, top, f"{top}_mutant", registers, differ, invariants))
    print(f"reset_miter: proving {top} against its mutant with {engine}, {len(unit_ports)} ports, "
          f"{len(cut_ports) - len(unit_ports)} pins of cut instances, {len(registers)} registers compared, "
          f"{len(differ)} left to {len(invariants)} invariants", flush=True)
    prepare(work)
    if engine == "dprove":
        proved = run_dprove(work)
    elif engine == "pdr":
        proved = run_pdr(work)
    else:
        proved = run_induction(work, depth)
    if proved:
        print(f"reset_miter: mutant {mutant} is equivalent (proved)")
        return 0
    print(f"reset_miter: mutant {mutant} is not proved equivalent")
    return 1


if __name__ == "__main__":
    sys.exit(main())
