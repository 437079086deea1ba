#!/usr/bin/env bash
# Run the SymbiYosys proofs of dv/formal, two at a time, and print one line each
set -u
here=$(cd "$(dirname "$0")" && pwd)
work=${BUILD:-build}/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-600}
mkdir -p "$work"
work=$(cd "$work" && pwd)

for tool in sby yosys yosys-smtbmc yices-smt2 yosys-abc; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; exit 1; }
done

# One proof is one task of one .sby file, named file:task
proofs=()
for file in "$here"/*.sby; do
  name=$(basename "$file" .sby)
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$file")
  if [ -z "$tasks" ]; then
    proofs+=("$name:")
  else
    for task in $tasks; do proofs+=("$name:$task"); done
  fi
done

prove() {
  local here=$1 work=$2 limit=$3 proof=$4
  local name=${proof%%:*} task=${proof#*:}
  local dir=$work/$name${task:+_$task}
  local start end status engine mode depth
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$name.sby" $task > "$dir.log" 2>&1)
  end=$(date +%s)
  status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
  [ -n "$status" ] || status="NO VERDICT (timeout or crash, log in $dir.log)"
  engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF' "$dir/config.sby" 2>/dev/null | head -1)
  mode=$(awk '$1 == "mode" {print $2}' "$dir/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "$dir/config.sby" 2>/dev/null)
  case $mode in
    prove) mode="full proof, induction depth ${depth:-20}";;
    bmc) mode="bounded, depth ${depth:-20}";;
  esac
  printf '%-22s %-6s %-28s %-36s %4d s\n' "$name${task:+ $task}" "$status" "$engine" "$mode" $((end - start))
}
export -f prove

results=$(printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'prove "$@"' _ "$here" "$work" "$limit" {})
printf '%s\n' "$results"
failed=$(printf '%s\n' "$results" | awk '$0 !~ / PASS /' | grep -c .)
echo "formal: $(( ${#proofs[@]} - failed )) passed, $failed failed"
[ "$failed" -eq 0 ]
