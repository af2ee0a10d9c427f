#!/usr/bin/env bash
# ============================================================================
# run_top.sh : generate, simulate and check every top-level case
# ============================================================================
set -u
config=$1
shift
work="$BUILD/top_$config"
sim="$BUILD/tb_$config/Vskw_tb"
mkdir -p "$work" "$RESULTS"

run_case() {
  local case_name=$1
  rm -f "$work/$case_name.dat"
  $PYTHON dv/model/gen.py --case "$case_name" --m "$M" --n "$N" --out "$work" || return 1
  timeout 600 "$sim" +scenario="$work/$case_name.scn" +log="$work/$case_name.log" \
    +verilator+rand+reset+2 +verilator+seed+7 +verilator+coverage+file+"$work/$case_name.dat" \
    > "$work/$case_name.sim.txt" 2>&1
  local sim_status=$?
  [ "$sim_status" -eq 0 ] || echo "FAIL simulator exit status $sim_status"
  $PYTHON dv/model/check.py --scenario "$work/$case_name.scn" --log "$work/$case_name.log" \
    --meta "$work/$case_name.json" --name "top_${config}_${case_name}" || return 1
  [ "$sim_status" -eq 0 ]
}

for case_name in "$@"; do
  name="top_${config}_${case_name}"
  log="$work/$case_name.txt"
  run_case "$case_name" > "$log" 2>&1
  scripts/result.sh $? "$name" "$log" > "$RESULTS/$name.res"
  cat "$RESULTS/$name.res"
done
