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
  echo "FAIL $name $(grep -m1 -iE 'fail|error' "$log" | cut -c1-160)"
fi
