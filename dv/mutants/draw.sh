#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the mutant table
# usage: draw.sh <files> <count> <test>   (files: a glob; test: "<bench> <test> <seed>")
set -euo pipefail
files=$1 count=$2 test=$3
unit=$(basename "$files" .sv)
table=${TABLE:-dv/mutants/mutants.tsv}
half=$(( (count + 1) / 2 ))

# Candidate lines: logic statements of the unit's own files, not comments,
# declarations, assertions or port connections
candidates() {
  grep -n -H -E '(<=|=|\?|&&|\|\||==|!=|<|>|\+|-)' $files \
    | grep -v -E ':\s*(//|`|logic|input|output|typedef|localparam|parameter|import|\.)' \
    | grep -v -E 'MVU_(ASSERT|COVER)|\$(error|fatal|display)|\|->|\|=>|\bfor \(|genvar' \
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
  done
}

# Ids continue after the highest one, because rows whose line is gone leave the table
next_id=$(( $(grep -v '^#' "$table" 2>/dev/null | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -1) + 1 ))
for kind in control data; do
  want=$half; [ "$kind" = data ] && want=$((count - half))
  taken=0
  while IFS= read -r row; do
    [ $taken -lt "$want" ] || break
    file=${row%%:*}; rest=${row#*:}; line=${rest%%:*}; text=${rest#*:}
    new=$(python3 dv/mutants/mutate.py "$text") || continue
    taken=$((taken + 1))
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$kind" \
      "$(echo "$text" | sed 's/^\s*//')" "$(echo "$new" | sed 's/^\s*//')" "$test" >> "$table"
    next_id=$((next_id + 1))
  done < <(pick "$kind" "$want")
done
