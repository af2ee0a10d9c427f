#!/usr/bin/env bash
# ============================================================================
# draw_mutants.sh : draw one-line RTL faults and append them to the table
# ============================================================================
# Usage: draw_mutants.sh TABLE UNIT TEST CONTROL_COUNT DATA_COUNT FILE...
# Lines are drawn with shuf from the unit's files. Each drawn line gets the
# first operator of the fixed list below that occurs in it. Rows are only ever
# appended, so earlier draws keep their identifiers. With DRAW_SINCE set to a
# git revision, only lines added since that revision are candidates, so that
# new logic gets its own share of faults.
set -euo pipefail

table=$1
unit=$2
test_name=$3
control_count=$4
data_count=$5
shift 5

control_words='\b(if|else|case|valid|ready|state|lock|locked|skip|bank|rot|count|pending|fault|error|timeout|swap|decide|sample|measured|tvalid|pready|pslverr)\b|_en\b|_en_|_valid|_we\b|_req|_sel\b|_q2?\b.*<= *1'

# fixed operator list, first one found in the line wins
from_list=(" == " " != " " && " " || " "1'b1" "1'b0" " + " " - " " < " " > " ">>>" "~" "!" " & " " | " " ^ " "'1" "'0")
to_list=(" != " " == " " || " " && " "1'b0" "1'b1" " - " " + " " <= " " >= " ">>" "" "" " | " " & " " | " "'0" "'1")

mutate() {
  local text=$1 index
  for index in "${!from_list[@]}"; do
    if [[ "$text" == *"${from_list[$index]}"* ]]; then
      printf '%s' "${text/"${from_list[$index]}"/"${to_list[$index]}"}"
      return 0
    fi
  done
  return 1
}

# line numbers of a file added since DRAW_SINCE, or every line without it
added_lines() {
  local file=$1
  if [ -z "${DRAW_SINCE:-}" ]; then
    seq 1 "$(wc -l < "$file")"
    return
  fi
  git diff -U0 "$DRAW_SINCE" -- "$file" | awk '/^@@/ {
    split($3, range, ",")
    start = substr(range[1], 2)
    count = (2 in range) ? range[2] : 1
    for (i = 0; i < count; i++) print start + i
  }'
}

candidates() {
  local class=$1 file line text kind
  shift
  for file in "$@"; do
    declare -A wanted=()
    for line in $(added_lines "$file"); do wanted[$line]=1; done
    line=0
    while IFS= read -r text; do
      line=$((line + 1))
      [ -n "${wanted[$line]:-}" ] || continue
      [[ "$text" =~ ^[[:space:]]*(//|module|import|parameter|localparam|input|output|typedef|function|endfunction|\`) ]] && continue
      # elaboration-time width checks and loop bounds change no hardware or
      # only index past an array end
      [[ "$text" =~ (longint\'|\$fatal|\$error|_BOUND|_bound|for\ \(|:\ g_[a-z_]*error) ]] && continue
      # a line of parameters and literals alone is part of an elaboration
      # constant, unless it sets a parameter of an instance
      [[ "$text" =~ ^[[:space:]]*\. ]] || grep -qP '\b(?![A-Z0-9_]+\b)[A-Za-z_]\w*' <<< "$(sed -E "s/'[0-9]*[bdh][0-9a-fA-F_]+|'[01]//g" <<< "$text")" || continue
      # a line that already carries a row of the table is not drawn twice
      grep -qxF "$(sed -E 's/^[[:space:]]+//' <<< "$text")" <(awk -F'\t' -v file="$file" '$4 == file {print $6}' "$table") \
        && continue
      mutate "$text" > /dev/null || continue
      if grep -qE "$control_words" <<< "$text"; then kind=control; else kind=data; fi
      [ "$kind" = "$class" ] && echo "$file:$line"
    done < "$file"
  done
}

# identifiers continue after the largest one in the table
last_id=$(grep -oP '^M\K\d+' "$table" 2>/dev/null | sort -n | tail -1)
next_id=$((10#${last_id:-0} + 1))

for class in control data; do
  if [ "$class" = control ]; then count=$control_count; else count=$data_count; fi
  [ "$count" -gt 0 ] || continue
  while IFS=: read -r file line; do
    [ -n "$file" ] || continue
    old=$(sed -n "${line}p" "$file")
    new=$(mutate "$old")
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$file" "$line" \
      "$(sed -E 's/^[[:space:]]+//' <<< "$old")" "$(sed -E 's/^[[:space:]]+//' <<< "$new")" \
      "$test_name" >> "$table"
    next_id=$((next_id + 1))
  done < <(candidates "$class" "$@" | shuf -n "$count" --random-source=<(yes "sekondi-$unit-$class${DRAW_SINCE:+-$DRAW_SINCE}"))
done
