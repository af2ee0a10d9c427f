#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the correction datapath unit testbench
# ============================================================================
# Usage: run.sh BUILD_DIR M N
set -uo pipefail

build=$1
m=$2
n=$3
seed=${SEED:-11}
root=$(cd "$(dirname "$0")/../../.." && pwd)
filter_pkg=${FILTER_PKG:-rtl/skw_filter_pkg.sv}
mkdir -p "$build"
build=$(cd "$build" && pwd)

sources=(
  rtl/skw_pkg.sv
  "$filter_pkg"
  rtl/skw_csa_tree.sv
  rtl/skw_csa_mult.sv
  rtl/skw_carry_add.sv
  rtl/skw_csa_fir.sv
  rtl/skw_fir_sum.sv
  rtl/skw_rotate.sv
  rtl/skw_coef_rotate.sv
  rtl/skw_frame_delay.sv
  rtl/skw_leading_one.sv
  rtl/skw_sample_window.sv
  rtl/skw_product_subtract.sv
  rtl/skw_og_stats.sv
  rtl/skw_og_loop.sv
  rtl/skw_og_cal.sv
  rtl/skw_coarse_corr.sv
  rtl/skw_fine_corr.sv
  rtl/skw_output.sv
  dv/checkers/skw_datapath_checker.sv
  dv/unit/datapath/skw_datapath_tb.sv
)

# THIRD_ORDER=0 or 1 in the environment overrides the default of the build
overrides=(-GM="$m" -GN="$n")
if [ -n "${THIRD_ORDER:-}" ]; then
  overrides+=(-GTHIRD_ORDER="$THIRD_ORDER")
fi

cd "$root" || exit 1
if ! verilator --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
    -Wno-DECLFILENAME -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" -j "${JOBS:-$(nproc)}" \
    --top-module skw_datapath_tb "${overrides[@]}" -Mdir "$build/obj" -o Vskw_datapath_tb \
    "${sources[@]}" > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "datapath: 0 passed, 1 failed"
  exit 3 # build failure, not a failed test
fi

# A failed assertion stops the simulation before the testbench prints its count
timeout 600 "$build/obj/Vskw_datapath_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  > "$build/run.log" 2>&1
status=$?
grep -E '^(FAIL|datapath)|Assertion failed|%Error' "$build/run.log" | tail -40
if ! grep -qE '^datapath: [0-9]+ passed, [0-9]+ failed' "$build/run.log"; then
  tail -20 "$build/run.log"
  echo "datapath: 0 passed, 1 failed"
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -qE '^datapath: [0-9]+ passed, 0 failed' "$build/run.log"; then
  exit 1
fi
exit 0
