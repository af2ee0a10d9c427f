#!/usr/bin/env bash
# ============================================================================
# run_mutants.sh : apply each planted fault to a copy and run its test
# ============================================================================
# Usage: run_mutants.sh TABLE WORKDIR
# A mutant is killed when its test fails, the testbench's cycle watchdog
# included. A copy that does not build, in the lint check below or in the
# testbench build (exit status 3 of a unit run.sh), or whose line has changed
# is reported as such and counts neither way. Rows with a waiver reason in column 9 may
# survive.
set -u

table=$1
work=$(realpath -m "$2")
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"
root=$(pwd)

run_one() {
  local id=$1 unit=$2 class=$3 file=$4 line=$5 old=$6 new=$7 test_name=$8
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # a line that moved since the table was last updated is found again by its
  # text, when that text is unique in the file
  local current moved
  current=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^[[:space:]]+//')
  if [ "$current" != "$old" ]; then
    moved=$(awk -v old="$old" '{ text = $0; sub(/^[ \t]+/, "", text) } text == old { print FNR }' "$copy/$file")
    if [ "$(wc -w <<< "$moved")" -ne 1 ]; then
      echo "$id LINE-GONE $file:$line"
      return
    fi
    line=$moved
  fi
  local indent
  indent=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^([[:space:]]*).*/\1/')
  NEW_TEXT="$indent$new" LINE_NUMBER=$line python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
lines[int(os.environ["LINE_NUMBER"]) - 1] = os.environ["NEW_TEXT"]
open(path, "w").write("\n".join(lines))
PY

  # a test runs at M = 4, N = 12 unless the row names its configuration, and
  # the copy must build there, so that an elaboration error is never a kill
  local status unit_test=${test_name%@*} config=4_12
  [[ "$test_name" == *@* ]] && config=${test_name#*@}
  if ! (cd "$copy" && verilator --lint-only -Wno-fatal -Werror-USERFATAL -Wno-lint -Wno-style -Irtl -f rtl/skw.f \
        --top-module skw_top -GM="${config%_*}" -GN="${config#*_}" > "$copy/mutant_build.txt" 2>&1); then
    echo "$id BUILD-ERROR $file:$line"
    return
  fi
  case "$unit_test" in
    capture | regs | datapath | corr | og | solver | supervisor)
      (cd "$copy" && timeout 900 "dv/unit/$unit_test/run.sh" "$copy/build/unit" "${config%_*}" "${config#*_}" \
        > "$copy/mutant_test.txt" 2>&1)
      status=$?
      ;;
    *)
      echo "$id NO-TEST $test_name"
      return
      ;;
  esac
  if [ "$status" -eq 124 ]; then
    echo "$id TIMEOUT $file:$line"
  elif [ "$status" -eq 3 ]; then
    echo "$id BUILD-ERROR $file:$line (testbench)"
  elif [ "$status" -ne 0 ]; then
    echo "$id KILLED $file:$line"
  else
    echo "$id SURVIVED $file:$line"
  fi
}
export -f run_one
export work root

rows=$(grep -P '^M\d+\t' "$table")
if [ -z "$rows" ]; then
  echo "mutants: table $table has no rows"
  exit 1
fi

outcome=$(while IFS=$'\t' read -r id unit class file line old new test_name waiver; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test_name"
done <<< "$rows" | xargs -0 -n 8 -P "$jobs" bash -c 'run_one "$@"' _ | sort)
echo "$outcome"

killed=$(grep -c ' KILLED ' <<< "$outcome" || true)
survived_ids=$(awk '$2 == "SURVIVED" {print $1}' <<< "$outcome")
unwaived=0
for id in $survived_ids; do
  waiver=$(awk -F'\t' -v id="$id" '$1 == id {print $9}' "$table")
  if [ -n "$waiver" ]; then
    echo "$id waived: $waiver"
  else
    unwaived=$((unwaived + 1))
  fi
done
other=$(grep -cvE ' (KILLED|SURVIVED) ' <<< "$outcome" || true)
echo "mutants: $killed passed, $unwaived failed"
[ "$other" -eq 0 ] || echo "mutants: $other rows could not run (see above)"
[ "$unwaived" -eq 0 ] && [ "$other" -eq 0 ]
