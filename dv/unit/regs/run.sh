#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the register unit testbench
# ============================================================================
# Usage: run.sh BUILD_DIR M N
set -uo pipefail

build=$1
m=$2
n=$3
seed=${SEED:-12345}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

sources=(
  dv/unit/regs/skw_regs_lint.vlt
  rtl/skw_pkg.sv
  rtl/skw_reset_sync.sv
  rtl/skw_csa_tree.sv
  rtl/skw_csa_mult.sv
  rtl/skw_carry_add.sv
  rtl/skw_csa_fir.sv
  rtl/skw_regfile_counters.sv
  rtl/skw_regfile_decode.sv
  rtl/skw_regfile.sv
  rtl/skw_coef_store.sv
  rtl/skw_coef_banks.sv
  dv/tb/skw_tb_report_pkg.sv
  dv/checkers/skw_regfile_checker.sv
  dv/checkers/skw_store_checker.sv
  dv/unit/regs/skw_regs_tb.sv
)

# THIRD_ORDER=0 or 1 in the environment overrides the default of the build
overrides=(-GM="$m" -GN="$n")
if [ -n "${THIRD_ORDER:-}" ]; then
  overrides+=(-GTHIRD_ORDER="$THIRD_ORDER")
fi

cd "$root" || exit 1
# built with the coverage options of the top-level testbench, because only
# this test reaches the saturation of the event counters
if ! verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps --x-initial unique --x-assign unique \
    -CFLAGS -O0 -j 2 --coverage-line --coverage-user dv/coverage/skw_coverage.vlt --top-module skw_regs_tb \
    "${overrides[@]}" -Mdir "$build/obj" -o Vskw_regs_tb "${sources[@]}" > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "regs: build failed"
  exit 3 # build failure, not a failed test
fi

rm -f "$build/coverage.dat"
timeout 600 "$build/obj/Vskw_regs_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"$build/coverage.dat" > "$build/run.log" 2>&1
status=$?
grep -E '^(FAIL|regs:)' "$build/run.log" | tail -40
summary=$(grep -E '^regs: [0-9]+ passed, [0-9]+ failed' "$build/run.log" | tail -1)
if [ -z "$summary" ]; then
  tail -20 "$build/run.log"
  echo "regs: no result line, run did not finish"
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q ', 0 failed' <<< "$summary"; then
  exit 1
fi
exit 0
