#!/usr/bin/env bash
# Run every SymbiYosys task of dv/formal, two at a time or in a parent make's job slots, one line each
set -u
here=$(cd "$(dirname "$0")" && pwd)
work=${BUILD:-build}/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-600}
mkdir -p "$work"
work=$(cd "$work" && pwd)

for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; exit 1; }
done

# A task is named file:task, or file: when the file has no tasks
proofs=()
skipped=()
for file in "$here"/*.sby; do
  name=$(basename "$file" .sby)
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$file")
  if [ -z "$tasks" ]; then
    proofs+=("$name:")
  else
    for task in $tasks; do
      # Tasks at the shipped size of a block that is proved smaller, and slow
      # cover tasks, run on request
      if [[ $task == *_full && ${FORMAL_FULL:-0} != 1 ]]; then
        skipped+=("$name:$task")
      else
        proofs+=("$name:$task")
      fi
    done
  fi
done
[ "${#proofs[@]}" -gt 0 ] || { echo "formal: no .sby files in $here"; exit 1; }

# Longest first, by the time each task took in the last run, new tasks ahead
order=$(for proof in "${proofs[@]}"; do
  name=${proof%%:*} task=${proof#*:}
  last=$(awk 'NR == 1 {print $3}' "$work/$name${task:+_$task}/status" 2> /dev/null)
  echo "${last:-99999} $proof"
done | sort -k1,1nr -k2 | awk '{print $2}')

prove() {
  local here=$1 work=$2 limit=$3 proof=$4
  local name=${proof%%:*} task=${proof#*:}
  local dir=$work/$name${task:+_$task}
  local start end status engine mode depth kind
  start=$(date +%s)
  rm -rf "$dir"
  # The load drain's segment tasks took up to 20 minutes on a loaded machine
  [[ $proof == lsu_load:*_seg_full ]] && limit=$((limit * 3))
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$name.sby" $task > "$dir.log" 2>&1)
  end=$(date +%s)

  # Only the status file counts, and a run without one has no verdict
  status=$(awk 'NR == 1 {print $1}' "$dir/status" 2> /dev/null)
  [ -n "$status" ] || status="NO-VERDICT"
  engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF' "$dir/config.sby" 2> /dev/null |
    head -1)
  mode=$(awk '$1 == "mode" {print $2}' "$dir/config.sby" 2> /dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "$dir/config.sby" 2> /dev/null)
  case "$mode:$engine" in
    prove:abc\ pdr) kind="unbounded, PDR";;
    prove:*) kind="unbounded, k-induction depth ${depth:-20}";;
    bmc:*) kind="bounded, depth ${depth:-20}";;
    cover:*) kind="cover, up to depth ${depth:-20}";;
    *) kind="unknown mode";;
  esac
  printf '%-20s %-10s %-18s %-32s %4d s\n' "$name${task:+:$task}" "$status" "$engine" "$kind" \
    $((end - start))
}
export -f prove

# Under a parent make the tasks take their job slots from its jobserver,
# otherwise FORMAL_JOBS run at once
schedule=$work/schedule.mk
{
  echo "SHELL := /bin/bash"
  targets=""
  for proof in $order; do
    echo "prove.${proof/:/.}:"
    echo "	@prove '$here' '$work' '$limit' '$proof'"
    targets="$targets prove.${proof/:/.}"
  done
  echo ".PHONY: all$targets"
  echo "all:$targets"
} > "$schedule"
begin=$(date +%s)
if [[ ${MAKEFLAGS:-} == *--jobserver-auth=* ]]; then
  results=$(make --no-print-directory -s -k -f "$schedule" all)
else
  results=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -s -k -j "$jobs" \
    -f "$schedule" all)
fi
printf '%s\n' "$results" | sort
for proof in "${skipped[@]}"; do
  echo "skipped: $proof (runs with FORMAL_FULL=1)"
done
total=$(printf '%s\n' "$results" | grep -c .)
passed=$(printf '%s\n' "$results" | awk '$2 == "PASS"' | grep -c .)
failed=$((${#proofs[@]} - passed))
echo "formal: $passed passed, $failed failed of ${#proofs[@]} ($total reported), ${#skipped[@]} skipped, $(($(date +%s) - begin)) s"
[ "$failed" -eq 0 ]
