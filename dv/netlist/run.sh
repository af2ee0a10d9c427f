#!/usr/bin/env bash
# ============================================================================
# run.sh : netlist reset and replay checks in Icarus
# ============================================================================
set -u

if [ $# -lt 5 ]; then
  echo "usage: $0 netlist build_dir M N case..." >&2
  exit 2
fi

netlist=$1
work=$2
m=$3
n=$4
shift 4
cases=("$@")
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
python=${PYTHON:-python3}
cells_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
results=$work/results
mkdir -p "$work" "$results"
rm -f "$results"/*.res

# ASAP7 cell models with their UDP tables, not the flip-flop rewrite
# meant for Verilator, so that unknown state propagates as in the library.
# A compiled netlist takes about 80 MB, so it is removed after its last run.
cells=()
for group in AO INVBUF OA SEQ SIMPLE; do
  cells+=("$cells_dir"/asap7sc7p5t_${group}_RVT_*.v)
done

check_inputs() {
  local file
  command -v iverilog > /dev/null && command -v vvp > /dev/null || { echo "FAIL iverilog or vvp not found"; return 1; }
  [ -s "$netlist" ] || { echo "FAIL netlist $netlist missing"; return 1; }
  for file in "${cells[@]}"; do
    [ -s "$file" ] || { echo "FAIL cell model $file missing"; return 1; }
  done
}

# ============================================================================
# One testbench build for the reset check and every case
# ============================================================================
build_testbench() {
  check_inputs || return 1
  iverilog -g2012 -o "$work/netlist_tb.vvp" -s skw_netlist_tb \
    -P skw_netlist_tb.M="$m" -P skw_netlist_tb.N="$n" \
    "${cells[@]}" "$netlist" "$here/skw_netlist_tb.sv" > "$work/tb_build.log" 2>&1 \
    || { grep -i error "$work/tb_build.log" | head -20; echo "FAIL netlist testbench does not build"; return 1; }
}

# ============================================================================
# Reset from unknown state
# ============================================================================
run_reset() {
  local latency
  [ -s "$work/netlist_tb.vvp" ] || { echo "FAIL netlist testbench not built"; return 1; }
  latency=$(cd "$root/dv/model" && $python -c "from check import LATENCY; print(LATENCY[($m, $n)])") \
    || { echo "FAIL no latency for M=$m N=$n in the checker's table"; return 1; }
  timeout 1200 vvp -n "$work/netlist_tb.vvp" +check=reset +latency="$latency" > "$work/reset_sim.txt" 2>&1
  local status=$?
  cat "$work/reset_sim.txt"
  [ "$status" -eq 0 ] || { echo "FAIL simulator exit status $status"; return 1; }
  grep -q '^PASS' "$work/reset_sim.txt" && ! grep -q '^FAIL' "$work/reset_sim.txt"
}

# ============================================================================
# Top-level cases replayed into the netlist
# ============================================================================
run_replay() {
  local case_name=$1
  local scenario=$work/$case_name.scn
  local log=$work/$case_name.log
  local clocks last

  [ -s "$work/netlist_tb.vvp" ] || { echo "FAIL netlist testbench not built"; return 1; }
  rm -f "$log"
  (cd "$root" && $python dv/model/gen.py --case "$case_name" --m "$m" --n "$n" --out "$work") \
    || { echo "FAIL scenario of $case_name not generated"; return 1; }
  timeout 3600 vvp -n "$work/netlist_tb.vvp" +check=replay +scenario="$scenario" +log="$log" \
    > "$work/${case_name}_sim.txt" 2>&1
  local status=$?
  tail -n 5 "$work/${case_name}_sim.txt"
  [ "$status" -eq 0 ] || echo "FAIL simulator exit status $status"

  # check.py compares up to the end record only, so a short log fails here
  clocks=$(grep -c '^c ' "$scenario")
  last=$(awk '$1 == "end" { print $2 }' "$log" 2> /dev/null)
  if [ -z "$last" ] || [ $((last + 1)) -lt "$clocks" ]; then
    echo "FAIL log ends at clock ${last:-none} of $clocks scenario clocks"
    return 1
  fi
  (cd "$root" && $python dv/model/check.py --scenario "$scenario" --log "$log" --meta "$work/$case_name.json" \
    --name "netlist_${m}_${n}_$case_name") || return 1
  [ "$status" -eq 0 ]
}

# ============================================================================
# Reset, then every case, each timed
# ============================================================================
overall=0

# one check: its name, then the command that runs it
run_step() {
  local name=netlist_${m}_${n}_$1
  local start status
  shift
  start=$(date +%s)
  "$@" > "$work/$name.txt" 2>&1
  status=$?
  "$root/scripts/result.sh" $status "$name" "$work/$name.txt" > "$results/$name.res"
  grep -E "^(PASS|FAIL|note)" "$work/$name.txt" | head -n 12
  echo "$(cat "$results/$name.res") ($(($(date +%s) - start)) s)"
  [ "$status" -eq 0 ] || overall=1
}

start=$(date +%s)
build_testbench > "$work/tb_build.txt" 2>&1 || { cat "$work/tb_build.txt"; overall=1; }
echo "netlist: testbench built in $(($(date +%s) - start)) s"
run_step reset run_reset
for case_name in "${cases[@]}"; do
  run_step "$case_name" run_replay "$case_name"
done
rm -f "$work/netlist_tb.vvp"
exit $overall
