#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the supervisor unit testbench
# ============================================================================
# Usage: run.sh BUILD_DIR M N
set -uo pipefail

build=$1
m=$2
n=$3
seed=${SEED:-7}
windows=${WINDOWS:-3000}
python=${PYTHON:-python3}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

sources=(
  dv/unit/supervisor/skw_supervisor_lint.vlt
  rtl/skw_pkg.sv
  rtl/skw_leading_one.sv
  rtl/skw_supervisor.sv
  dv/tb/skw_tb_report_pkg.sv
  dv/checkers/skw_supervisor_checker.sv
  dv/unit/supervisor/skw_supervisor_tb.sv
)

cd "$root" || exit 1

# Expected verdicts from the reference written from the specification
if ! "$python" dv/unit/supervisor/skw_supervisor_ref.py --m "$m" --n "$n" --seed "$seed" \
    --windows "$windows" --out "$build/vectors.txt" > "$build/vectors.log" 2>&1; then
  cat "$build/vectors.log"
  echo "FAIL supervisor: vector generation"
  exit 1
fi

if ! verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps --x-initial unique \
    --x-assign unique -CFLAGS -O1 -j 2 --top-module skw_supervisor_tb -GM="$m" -GN="$n" \
    -Mdir "$build/obj" -o Vskw_supervisor_tb "${sources[@]}" > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL supervisor: build"
  exit 3 # build failure, not a failed test
fi

timeout 300 "$build/obj/Vskw_supervisor_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +vectors="$build/vectors.txt" > "$build/run.log" 2>&1
status=$?
grep -E '^(FAIL|PASS|supervisor)|Assertion failed|%Error' "$build/run.log" | tail -40
if [ "$status" -ne 0 ] || ! grep -q '^PASS$' "$build/run.log" || grep -q '^FAIL' "$build/run.log"; then
  grep -q '^FAIL' "$build/run.log" || echo "FAIL supervisor: run ended with status $status and no PASS line"
  exit 1
fi
exit 0
