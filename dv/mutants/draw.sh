#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the mutant table
# usage: draw.sh <unit> <count> <test>   (test: "<bench> <test> <seed>")
set -euo pipefail
unit=$1 count=$2 test=$3
table=dv/mutants/mutants.tsv
half=$(( (count + 1) / 2 ))

# Candidate lines: logic statements of the unit's own files, not comments,
# declarations, assertions or port connections
candidates() {
  grep -n -H -E '(<=|=|\?|&&|\|\||==|!=|<|>|\+|-)' rtl/mvu_"$unit"*.sv \
    | grep -v -E ':\s*(//|`|logic|input|output|typedef|localparam|parameter|import|\.)' \
    | grep -v -E 'MVU_(ASSERT|COVER)|\$(error|fatal|display)' \
    | grep -v -F -f <(cut -f2,3 "$table" 2>/dev/null | tr '\t' ':' | sed 's/$/:/' | grep . || echo '@@none@@')
}
is_control() { grep -q -E '\bif\b|\bcase\b|valid|ready|_q\b.*\?|==|!=|&&|\|\||state|count|ptr|last|stall|hold|kill|flush'; }

pick() {
  local kind=$1 want=$2
  candidates | shuf --random-source=<(yes "$unit$kind") | while IFS= read -r row; do
    text=${row#*:*:}
    if [ "$kind" = control ]; then echo "$text" | is_control || continue
    else echo "$text" | is_control && continue; fi
    printf '%s\n' "$row"
  done | head -n "$want"
}

next_id=$(( $(grep -c -v '^#' "$table" 2>/dev/null || echo 0) + 1 ))
for kind in control data; do
  want=$half; [ "$kind" = data ] && want=$((count - half))
  while IFS= read -r row; do
    file=${row%%:*}; rest=${row#*:}; line=${rest%%:*}; text=${rest#*:}
    new=$(python3 dv/mutants/mutate.py "$text") || continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$kind" \
      "$(echo "$text" | sed 's/^\s*//')" "$(echo "$new" | sed 's/^\s*//')" "$test" >> "$table"
    next_id=$((next_id + 1))
  done < <(pick "$kind" "$want")
done
