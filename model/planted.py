#!/usr/bin/env python3
"""Run each model once per deliberate test bug and expect the checker to find it.

Every row below is a deliberate test bug, applied to a copy of a model in the
build folder. The models themselves are never changed.
"""

import subprocess
import sys
from pathlib import Path

PLANTED = [
    ("lifecycle", "read of the gated row before its write response",
     "& !(pages[jobs[s].reg[lp]].gated & jobs[s].reg[lp] = jobs[s].tail)", ""),
    ("lifecycle", "free not deferred while a read is pending",
     "if pages[p].hz > 0 then\n    pages[p].deferred := true;",
     "if false then\n    pages[p].deferred := true;"),
    ("lifecycle", "acknowledgement before old-epoch retirement",
     "ackpending & !oldjobs(1 - cur)\n==>", "ackpending\n==>"),
    ("lifecycle", "child of a FORK not reserved at dispatch",
     "      seqs[c].st := SChild;\n      seqs[c].used := true;\n", ""),
    ("lifecycle", "copy source registered after its count is released",
     "        pages[old].hz := pages[old].hz + 1;\n        if pages[old].cnt > 0 then",
     "        if pages[old].cnt > 0 then"),
    ("pipeline", "no forwarding in the count read-modify-write",
     "if s2.valid & s2.page = s1.page then", "if false then"),
    ("pipeline", "fill does not merge a block-table write still in flight",
     "if wvalid then fdata[went] := wval; endif;", ""),
    ("pipeline", "write does not update a fill in flight of the same line",
     "if fvalid then fdata[e] := v; endif;", ""),
    ("pipeline", "free not deferred by the tracker",
     "if k != 0 & hz[k].pend > 0 then", "if false then"),
    ("pipeline", "deferred free never pushed back",
     "        if hz[i].deferred then\n          push_page(hz[i].page);",
     "        if false then\n          push_page(hz[i].page);"),
    ("reconfig", "slide takes the new ring page before it releases the old one",
     "      -- Release the slot's page before the new one is taken\n"
     "      if seqs[s].ring[k].page != 0 then\n"
     "        assert seqs[s].ring[k].lp != jobs[s][j].t \"logical page mapped twice\";\n"
     "        decref(seqs[s].ring[k].page);\n"
     "        seqs[s].ring[k].page := 0;\n"
     "      endif;\n"
     "      pop(PLocal, p);\n",
     "      pop(PLocal, p);\n"
     "      if seqs[s].ring[k].page != 0 then\n"
     "        decref(seqs[s].ring[k].page);\n"
     "      endif;\n"),
    ("reconfig", "local to global resize checks only the free count",
     "& lfree >= NMOVE & lsize - NMOVE >= committed + HZN", "& lfree >= NMOVE"),
    ("reconfig", "grow flip not checked against the limit",
     "  & committed + (RMAX - rcur()) * open_count() <= lsize - HZN\n", ""),
    ("reconfig", "CLOSE returns RING_LEN instead of max(RING_LEN, R)",
     "committed := committed - maxlen(seqs[s].hdr, rcur());",
     "committed := committed - seqs[s].hdr;"),
    ("reconfig", "grow flip not held while an OPEN is in progress",
     "rcur() < RMAX\n  & !command_busy() & !remap_busy()", "rcur() < RMAX\n  & !remap_busy()"),
    ("reconfig", "shrink remap frees a page without the tracker",
     "      else\n        decref(seqs[s].ring[k].page);",
     "      elsif pages[seqs[s].ring[k].page].cnt = 0 then\n"
     "        pages[seqs[s].ring[k].page].cnt := -1;\n"
     "        push(seqs[s].ring[k].page);\n"
     "      else\n        decref(seqs[s].ring[k].page);"),
    ("reconfig", "job after a shrink attends the header's ring length",
     "& seqs[s].ring[m].lp + jobs[s][j].rj > jobs[s][j].t",
     "& seqs[s].ring[m].lp + seqs[s].hdr > jobs[s][j].t"),
    ("reconfig", "next job releases a page before the job ahead has registered it",
     "      & !listing() & wseq != s\n", "      & wseq != s\n"),
    ("reconfig", "walker starts before the old epoch has retired",
     "seqs[s].hdr != rcur() & !oldjobs(1 - cur)\n", "seqs[s].hdr != rcur()\n"),
    ("reconfig", "receiving pool pops from its own stack while IDs are owed",
     "    if owedg > 0 then\n      take(OnLocal, p);",
     "    if false then\n      take(OnLocal, p);"),
    ("reconfig", "opposite resize does not cancel the IDs still owed",
     "  if owedg >= NMOVE then\n    owedg := owedg - NMOVE;\n  else\n"
     "    owedl := owedl + NMOVE - owedg;\n    owedg := 0;\n  endif;",
     "  owedl := owedl + NMOVE;"),
    ("reconfig", "page from the giving stack keeps its old pool",
     "  pages[p].pool := l;\n", ""),
    ("reconfig", "global to local resize takes pages held for an OPEN",
     "& gfree - held >= NMOVE", "& gfree >= NMOVE"),
    ("reconfig", "job passes a table halfway through its remap",
     "      & !listing() & wseq != s\n", "      & !listing()\n"),
    ("reconfig", "CLOSE walks a table halfway through its remap",
     "seqs[s].st = SClosing & idle(s) & wseq != s\n", "seqs[s].st = SClosing & idle(s)\n"),
]


def run(build, model, old, new, index):
    text = Path(f"{model}.m").read_text()
    if old not in text:
        return "text to change not found"
    folder = Path(build) / "planted"
    folder.mkdir(parents=True, exist_ok=True)
    src = folder / f"{model}_{index}.m"
    src.write_text(text.replace(old, new, 1))
    csrc = src.with_suffix(".c")
    exe = src.with_suffix("")
    subprocess.run(["rumur", "--deadlock-detection", "stuck", "--output", str(csrc), str(src)],
                   check=True, capture_output=True)
    subprocess.run(["cc", "-O2", "-mcx16", "-std=gnu11", "-o", str(exe), str(csrc), "-lpthread"],
                   check=True, capture_output=True)
    try:
        out = subprocess.run([str(exe)], capture_output=True, text=True, timeout=300).stdout
    except subprocess.TimeoutExpired:
        return "time-out"
    if "No error found" in out:
        return "missed"
    for line in out.splitlines():
        if "failed" in line or "out-of-range" in line or "deadlock" in line:
            return "caught: " + line.strip()
    return "caught"


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else "build"
    only = sys.argv[2:]
    missed = 0
    for index, (model, what, old, new) in enumerate(PLANTED):
        if only and model not in only:
            continue
        result = run(build, model, old, new, index)
        print(f"planted {index} [{model}] {what}: {result}")
        if not result.startswith("caught"):
            missed += 1
    total = sum(1 for row in PLANTED if not only or row[0] in only)
    print(f"planted: {total - missed} caught, {missed} missed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
