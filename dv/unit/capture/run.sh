#!/bin/sh
# ============================================================================
# run.sh : build and run the capture unit testbench
# ============================================================================
set -u

if [ $# -lt 3 ]; then
  echo "usage: $0 build_dir M N [seed]" >&2
  exit 2
fi

build=$1
m=$2
n=$3
seed=${4:-1}
here=$(cd "$(dirname "$0")" && pwd)
work=$build/capture_m${m}_n${n}
mkdir -p "$work"

# Build
if ! verilator --binary --timing --assert --x-initial unique --x-assign unique \
  -GM="$m" -GN="$n" --top-module skw_capture_tb -Mdir "$work/obj" -j "$(nproc)" \
  -F "$here/capture.f" >"$work/build.log" 2>&1; then
  grep -v '^ ' "$work/build.log" | grep -i 'error' | head -20
  echo "capture: 0 passed, 1 failed"
  exit 3 # build failure, not a failed test
fi

# Run
timeout 600 "$work/obj/Vskw_capture_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+error+limit+100000 >"$work/run.log" 2>&1
status=$?
grep '^capture: case' "$work/run.log"
grep -m 20 'Assertion failed\|scoreboard:\|%Error\|%Fatal' "$work/run.log"

# Summary
summary=$(grep '^capture: [0-9]* passed, [0-9]* failed$' "$work/run.log" | tail -n 1)
passed=$(echo "$summary" | sed -n 's/^capture: \([0-9]*\) passed.*/\1/p')
failed=$(echo "$summary" | sed -n 's/.* \([0-9]*\) failed$/\1/p')
if [ -z "$summary" ]; then
  passed=0
  failed=1
elif [ "$status" -ne 0 ] && [ "$failed" -eq 0 ]; then
  failed=1
fi
echo "capture: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
