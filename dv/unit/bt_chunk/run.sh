#!/bin/sh
# Build and run the chunk testbench of the block-table unit on Verilator.
# Usage: dv/unit/bt_chunk/run.sh [build folder], from the top of the tree.
set -e
out="${1:-build}/bt_chunk"
mkdir -p "$out"
files=$(grep -v arn_top rtl/arn.f | sed 's#^#rtl/#')
echo "bt_chunk: building in $out"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  -Wno-TIMESCALEMOD -j 2 --Mdir "$out/obj_dir" -o tb rtl/macros/*.sv $files \
  dv/unit/bt_chunk/arn_bt_chunk_tb.sv --top-module arn_bt_chunk_tb > "$out/build.log" 2>&1 ||
  { echo "bt_chunk: build failed, see $out/build.log"; exit 1; }
echo "bt_chunk: running"
"$out/obj_dir/tb" | tee "$out/run.log"
grep -q "^PASS arn_bt_chunk_tb" "$out/run.log"
