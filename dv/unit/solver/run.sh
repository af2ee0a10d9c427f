#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the solver and store unit testbench
# ============================================================================
# Usage: run.sh BUILD_DIR M N
set -uo pipefail

build=$1
m=$2
n=$3
seed=${SEED:-7}
windows=${WINDOWS:-300}
python=${PYTHON:-python3}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

sources=(
  rtl/skw_lint.vlt
  rtl/skw_pkg.sv
  rtl/skw_leading_one.sv
  rtl/skw_split_mac.sv
  rtl/skw_solver.sv
  rtl/skw_coef_store.sv
  dv/tb/skw_tb_report_pkg.sv
  dv/checkers/skw_solver_checker.sv
  dv/checkers/skw_store_checker.sv
  dv/unit/solver/skw_solver_tb.sv
)

cd "$root" || exit 1

# Windows and expected results
if ! "$python" dv/unit/solver/skw_solver_cases.py --m "$m" --n "$n" --windows "$windows" --seed "$seed" \
    --out "$build/cases.txt" > "$build/cases.log" 2>&1; then
  tail -20 "$build/cases.log"
  echo "solver: 0 passed, 1 failed"
  echo "FAIL case generation"
  exit 1
fi

# Build
if ! verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps --x-initial unique \
    --x-assign unique -CFLAGS -O0 -j "$(nproc)" --top-module skw_solver_tb -GM="$m" -GN="$n" \
    -Mdir "$build/obj" -o Vskw_solver_tb "${sources[@]}" > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "solver: 0 passed, 1 failed"
  echo "FAIL build"
  exit 3 # build failure, not a failed test
fi

# Run
timeout 600 "$build/obj/Vskw_solver_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +cases="$build/cases.txt" > "$build/run.log" 2>&1
status=$?
cat "$build/cases.log"
grep -E '^(FAIL|PASS|solver:)|Assertion failed|%Error' "$build/run.log" | tail -40
summary=$(grep -E '^solver: [0-9]+ passed, [0-9]+ failed' "$build/run.log" | tail -1)
if [ -z "$summary" ]; then
  tail -20 "$build/run.log"
  echo "solver: 0 passed, 1 failed"
  echo "FAIL no result line, run did not finish"
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q ', 0 failed' <<< "$summary" || ! grep -qx 'PASS' "$build/run.log"; then
  exit 1
fi
exit 0
