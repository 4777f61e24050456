#!/usr/bin/env bash
# Formal proof runner

# Take the build folder, then proofs as <folder>/<sby file>:<task>. A proof passes only when
# SymbiYosys reports PASS, so that an undecided or crashed proof fails like a failed one.

set -u

build=$1
shift
here=$(cd "$(dirname "$0")" && pwd)
jobs=${FORMAL_JOBS:-3}

# Check the tools first
missing=0
for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: missing tool $tool"
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  echo "formal: FAIL (missing tools)"
  exit 1
fi

# Run one proof and report its result
run_proof() {
  local proof=$1
  local sby_file=${proof%%:*}
  local task=${proof##*:}
  local name
  name=$(basename "$sby_file" .sby)_$task
  local work=$build/$name
  local start
  start=$(date +%s)
  rm -rf "$work"
  echo "formal: $name running"
  (cd "$here/$(dirname "$sby_file")" &&
    sby -f -d "$work" "$(basename "$sby_file")" "$task" >"$build/$name.log" 2>&1)
  local seconds=$(($(date +%s) - start))
  local status
  status=$(awk '{print $1}' "$work/status" 2>/dev/null)
  if [ "$status" = "PASS" ]; then
    echo "formal: $name PASS (${seconds} s)"
    return 0
  fi
  echo "formal: $name FAIL (${status:-no status}, ${seconds} s, log in $build/$name.log)"
  grep -E "Assert failed|failed assertion|Unreached cover|ERROR" "$build/$name.log" | head -5
  return 1
}

mkdir -p "$build"
failed=0
running=0
for proof in "$@"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n || failed=1
    running=$((running - 1))
  fi
  run_proof "$proof" &
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  wait -n || failed=1
  running=$((running - 1))
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: all proofs passed"
