#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the offset and gain loop unit testbench
# ============================================================================
# Usage: run.sh BUILD_DIR M N [SEED]
set -uo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 build_dir M N [seed]" >&2
  exit 2
fi

build=$1
m=$2
n=$3
seed=${4:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

sources=(
  rtl/skw_pkg.sv
  rtl/skw_filter_pkg.sv
  rtl/skw_csa_tree.sv
  rtl/skw_csa_mult.sv
  rtl/skw_rotate.sv
  rtl/skw_coef_rotate.sv
  rtl/skw_frame_delay.sv
  rtl/skw_leading_one.sv
  rtl/skw_og_stats.sv
  rtl/skw_og_loop.sv
  rtl/skw_og_cal.sv
  dv/tb/skw_tb_report_pkg.sv
  dv/checkers/skw_og_checker.sv
  dv/checkers/skw_og_bind.sv
  dv/unit/og/skw_og_tb.sv
)

cd "$root" || exit 1

# Reference
if ! python3 dv/unit/og/og_reference.py --m "$m" --n "$n" --seed "$seed" \
    --out "$build/stimulus.txt" > "$build/reference.log" 2>&1; then
  tail -20 "$build/reference.log"
  echo "FAIL og: reference did not run"
  exit 1
fi
cat "$build/reference.log"

# Build
if ! verilator --binary --timing --assert --x-initial unique --x-assign unique \
    -Wno-DECLFILENAME -CFLAGS -O1 -j "${JOBS:-$(nproc)}" \
    --top-module skw_og_tb -GM="$m" -GN="$n" -Mdir "$build/obj" -o Vskw_og_tb \
    "${sources[@]}" > "$build/build.log" 2>&1; then
  grep -v '^ ' "$build/build.log" | grep -i 'error' | head -20
  echo "FAIL og: testbench did not build"
  exit 3 # build failure, not a failed test
fi

# Run
timeout 600 "$build/obj/Vskw_og_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +stimulus="$build/stimulus.txt" > "$build/run.log" 2>&1
status=$?
grep -E '^(FAIL|og:)|Assertion failed|%Error' "$build/run.log" | head -40

# Summary
summary=$(grep -E '^og: [0-9]+ passed, [0-9]+ failed$' "$build/run.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "FAIL og: no result line, exit status $status"
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -qE ' 0 failed$' <<< "$summary"; then
  echo "FAIL $summary"
  exit 1
fi
echo "PASS"
