#!/usr/bin/env python3
"""Record the ports of arn_tb_top in one run and replay them on another design.

`replay.py bench DIR` reads the port list of dv/top/arn_tb_top.sv and writes two
testbench modules into DIR (a build folder, never the tree):

- arn_gate_recorder.sv, which runs beside arn_tb_top under cocotb and writes
  every input and output of arn_tb_top once a cycle to ports.txt, a quarter
  period after the falling edge of clk_i, where no input changes.
- arn_gate_replay_tb.sv, which drives arn_tb_top with its own clock, forces the
  recorded inputs of each cycle a quarter period before that point and, at
  that point, compares every output bit that the recording holds as 0 or 1.

The replay ends with `PASS arn_gate_replay_tb` when no bit differed and at
least one cycle was replayed.
"""

import re
import sys
from pathlib import Path

TB_TOP = Path(__file__).resolve().parents[1] / "top" / "arn_tb_top.sv"
PORT = re.compile(r"^\s*(input|output)\s+logic\s+(?:\[(\d+):0\]\s+)?(\w+)\s*,?\s*$")
CLOCK = "clk_i"
MISMATCH_LIMIT = 20


def ports():
    """Ports of arn_tb_top as (direction, width, name), clock left out."""
    found = []
    for line in TB_TOP.read_text().splitlines():
        match = PORT.match(line)
        if match and match.group(3) != CLOCK:
            direction, high, name = match.groups()
            found.append((direction, int(high) + 1 if high else 1, name))
    return found


def concatenation(names, prefix="arn_tb_top."):
    return "{\n" + ",\n".join(f"    {prefix}{name}" for name in names) + "\n  }"


def recorder(inputs, outputs):
    return f"""// Port recorder of arn_tb_top, written by dv/gate/replay.py

`timescale 1ns / 1ps

module arn_gate_recorder;

  integer file;

  initial file = $fopen("ports.txt", "w");

  always @(negedge arn_tb_top.clk_i) begin
    #0.625;
    $fwrite(file, "%b %b\\n", {concatenation(inputs)}, {concatenation(outputs)});
    $fflush(file);
  end

endmodule
"""


def replay(inputs, outputs, widths):
    in_width = sum(widths[name] for name in inputs)
    out_width = sum(widths[name] for name in outputs)
    compares = []
    low = 0
    for name in reversed(outputs):
        high = low + widths[name] - 1
        compares.append(
            f'    compare("{name}", {widths[name]}, recorded_out[{high}:{low}], arn_tb_top.{name});'
        )
        low = high + 1
    compare_lines = "\n".join(reversed(compares))
    return f"""// Replay of recorded ports on arn_tb_top, written by dv/gate/replay.py

`timescale 1ns / 1ps

module arn_gate_replay_tb;

  logic clk = 1'b0;
  logic [{in_width - 1}:0] recorded_in;
  logic [{out_width - 1}:0] recorded_out;
  integer file;
  integer cycles = 0;
  integer mismatches = 0;
  integer compared = 0;
  integer read;

  always #1.25 clk = ~clk;

  initial begin
    force arn_tb_top.clk_i = clk;
    force {concatenation(inputs)} = recorded_in;
  end

  // Compare one output with the bits of the recording that are 0 or 1
  task automatic compare(string name, int width, logic [1023:0] want, logic [1023:0] seen);
    for (int index = 0; index < width; index++) begin
      if (want[index] !== 1'bx && want[index] !== 1'bz) begin
        compared++;
        if (seen[index] !== want[index]) begin
          mismatches++;
          if (mismatches <= {MISMATCH_LIMIT}) begin
            $error("cycle %0d: %s[%0d] is %b, recorded %b", cycles, name, index, seen[index], want[index]);
          end
        end
      end
    end
  endtask

  task automatic compare_outputs();
{compare_lines}
  endtask

  // Apply each recorded cycle, then compare its outputs
  initial begin
    file = $fopen("ports.txt", "r");
    if (file == 0) $fatal(1, "no ports.txt");
    read = $fscanf(file, "%b %b\\n", recorded_in, recorded_out);
    if (read != 2) $fatal(1, "ports.txt holds no cycle");
    #0.001;
    forever begin
      @(negedge clk);
      #0.3125;
      if (cycles > 0) begin
        read = $fscanf(file, "%b %b\\n", recorded_in, recorded_out);
        if (read != 2) break;
      end
      #0.3125;
      compare_outputs();
      cycles++;
      if (cycles % 500 == 0) begin
        $display("replay: %0d cycles, %0d bits compared, %0d differ", cycles, compared, mismatches);
      end
    end
    $display("replay: %0d cycles, %0d bits compared, %0d differ", cycles, compared, mismatches);
    if (mismatches == 0 && cycles > 0) $display("PASS arn_gate_replay_tb");
    else $error("FAIL arn_gate_replay_tb: %0d bits differ", mismatches);
    $finish;
  end

endmodule
"""


def main():
    if len(sys.argv) != 3 or sys.argv[1] != "bench":
        sys.exit("usage: replay.py bench DIR")
    folder = Path(sys.argv[2])
    folder.mkdir(parents=True, exist_ok=True)
    found = ports()
    widths = {name: width for _, width, name in found}
    inputs = [name for direction, _, name in found if direction == "input"]
    outputs = [name for direction, _, name in found if direction == "output"]
    if not inputs or not outputs or max(widths.values()) > 1024:
        sys.exit(f"port list of {TB_TOP} not understood: {len(inputs)} inputs, {len(outputs)} outputs")
    (folder / "arn_gate_recorder.sv").write_text(recorder(inputs, outputs))
    (folder / "arn_gate_replay_tb.sv").write_text(replay(inputs, outputs, widths))
    print(f"replay: {len(inputs)} inputs, {len(outputs)} outputs of arn_tb_top, testbench in {folder}")


if __name__ == "__main__":
    main()
