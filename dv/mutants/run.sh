#!/usr/bin/env bash
# Apply each mutant of the units in CI to a copy and run the test named for it
set -uo pipefail
table=dv/mutants/mutants.tsv
units=$(grep -v '^#' dv/mutants/ci_units 2>/dev/null | tr '\n' ' ')
work=${BUILD:-build}/mutants
mkdir -p "$work"

# A mutant's build is mostly compile time, so it compiles at -O0. A test
# that reads an FP vector sample goes through all of it, which takes minutes
# at -O0, so its bench compiles as the test runner's do, the design at -O1
# and the test coroutines and one-time code at -O0.
opt_mk=$(realpath "$work")/opt.mk
cat > "$opt_mk" <<'EOF'
coroutines = $(shell grep -s -l -m 1 '^VlCoroutine' $*.cpp)
%.o: override OPT_FAST = $(if $(coroutines),-O0,-O1)
%.o: override VK_PCH_I_FAST = $(if $(coroutines),,$(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h.fast)
EOF
export opt_mk

# The C++ is compiled by a make of its own, which takes its job slots from
# the jobserver of a parent make when there is one
build_copy() {
  local dir=$1 bench=$2 fast=$3 name=${2##*/} slots=() options=() levels
  [[ ${MAKEFLAGS:-} == *--jobserver-auth=* ]] || slots=(-j 2)
  [ -n "${MUTANT_SLOTS:-}" ] && slots=(-j "$MUTANT_SLOTS")
  levels=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
  if [ "$fast" = 1 ]; then
    options=(--output-groups 0)
    levels=(-f "$opt_mk" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2)
  fi
  (cd "$dir" && verilator --main --exe --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
     --x-assign unique --x-initial unique "${options[@]}" -f "dv/$bench/$name.f" \
     --top-module "tb_$name" -Mdir obj -o tb > build.log 2>&1 &&
   make --no-print-directory "${slots[@]}" -C obj -f "Vtb_$name.mk" "${levels[@]}" >> build.log 2>&1)
}
export -f build_copy

mutant_verdict() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 bench=$6 test=$7 seed=$8 work=$9 extra=${10}
  local dir=$work/$id name=${bench##*/}
  # An input the test needs but make test has not made is no kill
  local arg
  for arg in ${extra//@BUILD@/$build_abs}; do
    case $arg in
      +*=/*) [ -e "${arg#*=}" ] || { echo "$id NOTRUN (missing ${arg#*=})"; return; } ;;
    esac
  done
  rm -rf "$dir"; mkdir -p "$dir"; cp -r rtl dv "$dir"/
  # A line that moved keeps its mutant; the nearest line with the same text is taken
  local current; current=$(sed -n "${line}p" "$dir/$file" | sed 's/^\s*//')
  if [ "$current" != "$old" ]; then
    local found; found=$(grep -n -x -F -e "$old" <(sed 's/^\s*//' "$dir/$file") | cut -d: -f1 |
      awk -v at="$line" '{ d = $1 - at; if (d < 0) d = -d; if (best == "" || d < bestd) { best = $1; bestd = d } } END { print best }')
    [ -n "$found" ] || { echo "$id GONE (line $file:$line changed)"; return; }
    line=$found
  fi
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  local fast=0
  [[ $extra == *+vectors=* ]] && fast=1
  build_copy "$dir" "$bench" "$fast" || { echo "$id NOBUILD"; return; }
  # Plusargs of the test line; @BUILD@ is this run's build folder, which holds
  # the vectors that make test generated
  (cd "$dir" && timeout 300 obj/tb +test="$test" +seed="$seed" +verilator+seed+"$seed" \
     +verilator+rand+reset+2 ${extra//@BUILD@/$build_abs} > run.log 2>&1)
  local rc=$?
  if [ $rc -eq 124 ]; then echo "$id TIMEOUT"; return; fi
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q -E '%Error|TEST FAILED' "$dir/run.log"; then
    echo "$id SURVIVED"
  else
    echo "$id KILLED"
  fi
  rm -rf "$dir/obj"
}
export -f mutant_verdict

# One line per mutant, its verdict with the wall and CPU seconds of its copy,
# build and run
run_mutant() {
  local id=$1 work=$9 wall user system
  { time mutant_verdict "$@" > "$work/$id.verdict" 2>&3; } 3>&2 2> "$work/$id.time"
  read -r wall user system < <(tail -n 1 "$work/$id.time")
  echo "$(cat "$work/$id.verdict") ($wall s, $((user + system)) s CPU)"
}
export -f run_mutant
TIMEFORMAT='%0R %0U %0S'
export TIMEFORMAT
build_abs=$(realpath "${BUILD:-build}")
export build_abs
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$(realpath "$work")/ccache CCACHE_BASEDIR=$(realpath "$work")
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

rows=$(grep -v '^#' "$table" | awk -F'\t' -v units="$units" '
  { split(units, u, " "); for (i in u) if ($2 ~ ("rtl/mvu_" u[i])) { print; break } }')
[ -n "$rows" ] || { echo "no mutants for the units in CI"; exit 1; }

# Mutants of the top-level bench go first, then those whose bench compiles
# the design at -O1, because their builds are the longest. A mutant's CPU
# time from the last run in this folder orders it ahead of those.
order=$(while IFS=$'\t' read -r id file line kind old new test; do
  read -r bench _ _ extra <<< "$test"
  rank=3
  [[ $extra == *+vectors=* ]] && rank=2
  [ "$bench" = top/top ] && rank=1
  last=$(awk 'END { print $2 + $3 }' "$work/$id.time" 2> /dev/null)
  echo "${last:--$rank} $id"
done <<< "$rows" | sort -k1,1nr -k2 | awk '{print $2}')

# With MUTANTS_AFTER set, the mutants run one at a time on a single slot
# until that file exists, and then spread over every slot. make check points
# it at the flag of the coverage run's finished builds, so the top-level
# bench compiles on the free slots first.
run_serial() {
  local work=$1 flag=$2 id; shift 2
  for id in "$@"; do
    [ -e "$flag" ] && break
    MUTANT_SLOTS=1 xargs -0 -a "$work/$id.args" bash -c 'run_mutant "$@"' _
    touch "$work/$id.done"
  done
}
export -f run_serial

# Every mutant is a target of a make schedule, which joins the jobserver of
# a parent make or else runs JOBS at once
schedule=$work/schedule.mk
{
  echo "SHELL := /bin/bash"
  targets=""
  after=""
  while IFS=$'\t' read -r id file line kind old new test; do
    read -r bench tname seed extra <<< "$test"
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" \
      "$bench" "$tname" "$seed" "$work" "$extra" > "$work/$id.args"
    rm -f "$work/$id.done"
  done <<< "$rows"
  if [ -n "${MUTANTS_AFTER:-}" ]; then
    echo "serial:"
    echo "	@run_serial '$work' '$MUTANTS_AFTER' $(tr '\n' ' ' <<< "$order")"
    after=serial
    targets=" serial"
  fi
  for id in $order; do
    echo "mutant.$id: $after"
    echo "	@[ -e '$work/$id.done' ] || xargs -0 -a '$work/$id.args' bash -c 'run_mutant \"\$\$@\"' _"
    targets="$targets mutant.$id"
  done
  echo ".PHONY: all$targets"
  echo "all:$targets"
} > "$schedule"
if [[ ${MAKEFLAGS:-} == *--jobserver-auth=* ]]; then
  results=$(make --no-print-directory -s -k -f "$schedule" all)
else
  results=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -s -k \
    -j "${JOBS:-$(nproc)}" -f "$schedule" all)
fi
printf '%s\n' "$results" | sort
waived=$(grep -v '^#' dv/mutants/waivers 2>/dev/null | awk '{print $1}' | tr '\n' ' ')
proved=$(grep -v '^#' dv/mutants/equivalent 2>/dev/null | awk '{print $1}' | tr '\n' ' ')
[ "$(wc -w <<< "$waived")" -le 2 ] || { echo "more than two waived mutants"; exit 1; }
bad=0
while read -r id verdict _; do
  case $verdict in
    KILLED) ;;
    SURVIVED)
      if [[ " $waived " == *" $id "* ]]; then echo "$id waived (dv/mutants/waivers)"
      elif [[ " $proved " == *" $id "* ]]; then echo "$id proved equivalent (dv/mutants/equivalent)"
      else bad=$((bad + 1)); fi ;;
    *) bad=$((bad + 1)) ;;
  esac
done <<< "$results"
killed=$(grep -c KILLED <<< "$results")
echo "mutants: $killed killed of $(wc -l <<< "$results"), $bad not killed or not run"
[ $bad -eq 0 ]
