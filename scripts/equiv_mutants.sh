#!/usr/bin/env bash
# ============================================================================
# equiv_mutants.sh : prove surviving planted faults equivalent to the design
# ============================================================================
# Usage: equiv_mutants.sh TABLE WORKDIR
# Takes every row whose reason starts with "Equivalent, proved", and proves
# the unit of the copy that run_mutants.sh left in WORKDIR/ID equivalent to
# the unit of this tree, flattened, at the configuration of the row's test or
# at the one that the reason names after the script ("by SCRIPT at (M, N)"), with
# Yosys's equivalence checker (equiv_make, equiv_simple, equiv_induct).
set -u

table=$1
work=$(realpath -m "$2")
root=$(pwd)
status=0

sources() {
  sed -e 's/#.*//' "$root/rtl/skw.f" | grep -v '^[[:space:]]*$' | sed "s|^|$1/|" | tr '\n' ' '
}

while IFS=$'\t' read -r id unit class file line old new test_name reason; do
  [[ "$reason" == "Equivalent, proved"* ]] || continue
  # the configuration of the row's test, or the one that the reason names
  config=4_12
  [[ "$test_name" == *@* ]] && config=${test_name#*@}
  if [[ "$reason" =~ ^Equivalent,\ proved\ by\ [^\ ]+\ at\ \(([0-9]+),\ ([0-9]+)\) ]]; then
    config=${BASH_REMATCH[1]}_${BASH_REMATCH[2]}
  fi
  m=${config%_*}
  n=${config#*_}
  third=$([ "$n" = 14 ] && echo 1 || echo 0)
  if [ ! -d "$work/$id" ]; then
    echo "FAIL $id no copy in $work/$id, run make mutants first"
    status=1
    continue
  fi
  script="$work/$id/equiv.ys"
  {
    for side in gold gate; do
      tree=$root
      [ "$side" = gate ] && tree=$work/$id
      echo "read_slang --top skw_$unit -G M=$m -G N=$n -G THIRD_ORDER=$third $(sources "$tree")"
      echo "prep -flatten -top skw_$unit"
      echo "async2sync"
      echo "opt_clean"
      echo "rename skw_$unit $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_simple -seq 2"
    echo "equiv_induct"
    echo "equiv_status -assert"
  } > "$script"
  if timeout 3600 yosys -q -l "$work/$id/equiv.log" "$script" > /dev/null 2>&1; then
    echo "$id EQUIVALENT skw_$unit at ($m, $n)"
  else
    echo "FAIL $id not proved equivalent, see $work/$id/equiv.log"
    status=1
  fi
done < <(grep -P '^M\d+\t' "$table")
exit $status
