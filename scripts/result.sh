#!/usr/bin/env bash
# ============================================================================
# result.sh : turn an exit code and a test log into a result line
# ============================================================================
status=$1
name=$2
log=$3
if [ "$status" -eq 0 ]; then
  echo "PASS $name"
else
  # the first line that reports a failure, else the first that mentions one
  reason=$(grep -m1 -E '^FAIL' "$log" || grep -m1 -iE 'fail|error' "$log")
  echo "FAIL $name $(cut -c1-160 <<< "$reason")"
fi
