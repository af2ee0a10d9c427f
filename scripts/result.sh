#!/usr/bin/env bash
# ============================================================================
# result.sh : turn an exit code and a test log into a result line
# ============================================================================
status=$1
name=$2
log=$3
limit=160
summary='^FAIL [^ ]+ failures: [^(]*\('
if [ "$status" -eq 0 ]; then
  echo "PASS $name"
else
  # the first line that reports a failure, else the first that mentions one
  reason=$(grep -m1 -E '^FAIL' "$log" || grep -m1 -iE 'fail|error' "$log")

  # A checker summary keeps its whole category list, however long.
  if [[ $reason =~ $summary ]] && [ "${#BASH_REMATCH[0]}" -gt "$limit" ]; then
    limit=${#BASH_REMATCH[0]}
  fi
  echo "FAIL $name ${reason:0:limit}"
fi
