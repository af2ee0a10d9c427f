#!/bin/sh
# ============================================================================
# run.sh : build and run the correlator unit testbench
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
python=${PYTHON:-python3}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
work=$(cd "$build" && pwd)/corr_m${m}_n${n}
mkdir -p "$work"

# Vectors
if ! "$python" "$here/skw_corr_vectors.py" --m "$m" --n "$n" --seed "$seed" --out "$work/vectors" \
  >"$work/vectors.log" 2>&1; then
  tail -20 "$work/vectors.log"
  echo "FAIL corr: vector generation"
  exit 1
fi

# Build
if ! verilator --binary --timing --assert --x-initial unique --x-assign unique -Wno-DECLFILENAME \
  -GM="$m" -GN="$n" --top-module skw_corr_tb -Mdir "$work/obj" -j "${JOBS:-$(nproc)}" \
  -F "$here/corr.f" >"$work/build.log" 2>&1; then
  grep -v '^ ' "$work/build.log" | grep -i 'error' | head -20
  echo "FAIL corr: build"
  exit 3 # build failure, not a failed test
fi

# Run
timeout 300 "$work/obj/Vskw_corr_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+error+limit+100000 +vectors="$work/vectors" >"$work/run.log" 2>&1
status=$?
cat "$work/vectors.log"
grep -m 20 '^corr:\|^\[\|Assertion failed\|%Error\|%Fatal' "$work/run.log"

# Summary
result=$(grep '^PASS$\|^FAIL' "$work/run.log" | tail -n 1)
if [ "$status" -ne 0 ] || [ "$result" != "PASS" ]; then
  echo "${result:-FAIL corr: no result, exit status $status}"
  exit 1
fi
echo "PASS"
