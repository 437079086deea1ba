#!/usr/bin/env bash
# Build and run every testbench named in a test list and print the tally
set -u
list=${1:?test list}
build=${BUILD:-build}/tests
jobs=${JOBS:-$(nproc)}
# Under a parent make the schedule takes its job slots from the parent's
# jobserver, whose job count sets the verilation threads of the first bench
jobserver=0
if [[ ${MAKEFLAGS:-} == *--jobserver-auth=* ]]; then
  jobserver=1
  [[ $MAKEFLAGS =~ (^| )-j([0-9]+) ]] && jobs=${BASH_REMATCH[2]}
fi
known=${KNOWN:-dv/known_failures.txt}
limit=${TIMEOUT:-300}
mkdir -p "$build"

# @BUILD@ in a test line names this run's build folder
mapfile -t lines < <(grep -v '^\s*#' "$list" | grep -v '^\s*$' | sed "s#@BUILD@#${BUILD:-build}#g")

# The design and the reference model compile at -O1. At -O2, gcc's tree-PRE
# pass spent 409 s of a 446-s compile on one sequential function of the
# top-level bench with coverage, and the runs at -O1 are no slower. Files
# that hold test coroutines are huge and run once, so they compile at -O0,
# and without the precompiled header, which gcc only takes at the level it
# was built with.
opt_mk=$(cd "$build" && pwd)/opt.mk
cat > "$opt_mk" <<'EOF'
coroutines = $(shell grep -s -l -m 1 '^VlCoroutine' $*.cpp)
%.o: override OPT_FAST = $(if $(coroutines),-O0,-O1)
%.o: override VK_PCH_I_FAST = $(if $(coroutines),,$(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h.fast)
EOF

# The Verilator runtime compiles the same in every bench, so ccache serves
# it after the first
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$(cd "$build" && pwd)/ccache CCACHE_BASEDIR=$PWD
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Wall and CPU seconds of a command, the CPU time of all its processes
TIMEFORMAT='%0R %0U %0S'
export TIMEFORMAT

# The C++ of a bench is compiled by a make of its own, which joins the
# schedule's jobserver, so the top-level bench spreads over every free slot
verilate_bench() {
  local bench=$1 out=$2 opt_mk=$3 threads=$4 name=${1##*/}
  verilator --main --exe --timing --assert -j "$threads" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --output-groups 0 \
    -f "dv/$bench/$name.f" --top-module "tb_$name" -Mdir "$out/$name" -o "tb_$name" &&
    make --no-print-directory -C "$out/$name" -f "Vtb_$name.mk" -f "$opt_mk" \
      OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2
}
export -f verilate_bench

build_bench() {
  local bench=$1 out=$2 name=${1##*/} times wall user system
  times=$( { time verilate_bench "$@" > "$out/$name.build.log" 2>&1; } 2>&1) || return
  read -r wall user system <<< "$times"
  echo "build time $bench: $wall s, $((user + system)) s CPU"
}
export -f build_bench

run_one() {
  local build=$1 limit=$2 bench=$3 test=$4 seed=$5; shift 5
  local name=${bench##*/}
  local log="$build/$name.$test.$seed.log"
  if [ ! -x "$build/$name/tb_$name" ]; then
    echo "FAIL $bench $test $seed (not built)"; return
  fi
  local times rc wall user system
  times=$( { time timeout "$limit" "$build/$name/tb_$name" +test="$test" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" > "$log" 2>&1; } 2>&1)
  rc=$?
  read -r wall user system <<< "$times"
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q -E '%Error|TEST FAILED' "$log"; then
    echo "PASS $bench $test $seed ($wall s, $((user + system)) s CPU)"
  else
    echo "FAIL $bench $test $seed (rc $rc, $wall s, $((user + system)) s CPU, log $log)"
  fi
}
export -f run_one

# Builds and runs are scheduled by make, and make starts the targets of
# "all" in their order as slots come free. The bench with the most lines
# builds first and verilates on every core, because its build and its runs
# are the longest chain. The other builds follow and then the runs, longest
# first by their CPU seconds in the last run in this folder or else in
# dv/test_times.txt. A line in neither goes after them, by its bench.
schedule=$build/schedule.mk
times=$build/times.txt
done_flag=$build/builds.done
rm -f "$done_flag"
benches=$(printf '%s\n' "${lines[@]}" | awk '{ n[$1]++ } END { for (b in n) print n[b], b }' |
  sort -k1,1nr -k2 | awk '{print $2}')
for index in "${!lines[@]}"; do
  echo "$index ${lines[$index]}"
done > "$build/lines.txt"
sources=()
for file in "$times" dv/test_times.txt; do
  [ -f "$file" ] && sources+=("$file")
done
order=$(awk -v benches="$benches" -v list="$build/lines.txt" '
  BEGIN { count = split(benches, names, "\n"); for (i = 1; i <= count; i++) rank[names[i]] = i }
  FILENAME != list { key = $1 " " $2 " " $3; if (!(key in cpu)) cpu[key] = $4; next }
  { key = $2 " " $3 " " $4; print (key in cpu ? cpu[key] : -rank[$2]), $1 }
' "${sources[@]}" "$build/lines.txt" | sort -k1,1nr -k2,2n | awk '{print $2}')
{
  echo "SHELL := /bin/bash"
  count=0; builds=""; runs=""
  for bench in $benches; do
    id=${bench//\//.}
    threads=2; [ $count -eq 0 ] && threads=$jobs
    count=$((count + 1))
    echo "build.$id:"
    echo "	@build_bench '$bench' '$build' '$opt_mk' $threads || echo \"BUILD FAILED: $bench (log in $build/${bench##*/}.build.log)\""
    builds="$builds build.$id"
  done
  echo "builds:$builds"
  echo "	@touch '$done_flag'"
  for index in $order; do
    bench=${lines[$index]%% *}
    printf '%s\n' "${lines[$index]}" > "$build/line.$index"
    echo "run.$index: build.${bench//\//.}"
    echo "	@xargs -a '$build/line.$index' bash -c 'run_one \"\$\$0\" \"\$\$@\"' '$build' '$limit'"
    runs="$runs run.$index"
  done
  echo ".PHONY: all builds$builds$runs"
  echo "all:$builds builds$runs"
} > "$schedule"
if [ "$jobserver" = 1 ]; then
  output=$(make --no-print-directory -s -k -f "$schedule" all)
else
  output=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -s -k -j "$jobs" -f "$schedule" all)
fi
grep -E '^(build time|BUILD FAILED)' <<< "$output"
results=$(grep -E '^(PASS|FAIL) ' <<< "$output")
printf '%s\n' "$results" | sort

# Summed run time per bench, from the seconds on each result line
printf '%s\n' "$results" |
  sed -n 's/^[A-Z]* \([^ ]*\) .*[(, ]\([0-9][0-9]*\) s, \([0-9][0-9]*\) s CPU[,)].*/\1 \2 \3/p' |
  awk '{ total[$1] += $2; cpu[$1] += $3; count[$1]++ }
    END { for (b in total) printf "run time %s: %d s, %d s CPU over %d lines\n", b, total[b], cpu[b], count[b] }' |
  sort
awk '/^build time/ { build += $(NF - 2) } /^(PASS|FAIL) / && match($0, /[0-9]+ s CPU/) { run += substr($0, RSTART, RLENGTH - 6) }
  END { printf "CPU time: %d s in builds, %d s in runs\n", build, run }' <<< "$output"

# CPU seconds of each line, which order the runs of the next schedule
printf '%s\n' "$results" |
  sed -n 's/^[A-Z]* \([^ ]*\) \([^ ]*\) \([^ ]*\) .* \([0-9][0-9]*\) s CPU[,)].*/\1 \2 \3 \4/p' > "$times"

passed=0; failed=0; expected=0; unexpected_pass=0
while read -r verdict bench test seed _; do
  key="$bench $test $seed"
  listed=0
  grep -q -F -x -e "$key" <(sed 's/\s*#.*//' "$known" 2>/dev/null | sed 's/\s*$//') && listed=1
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    [ $listed -eq 1 ] && { echo "NOTE: known failure now passes: $key"; unexpected_pass=$((unexpected_pass + 1)); }
  elif [ $listed -eq 1 ]; then
    expected=$((expected + 1)); echo "KNOWN ISSUE: $key"
  else
    failed=$((failed + 1))
  fi
done <<< "$results"


echo "known issues that failed as listed: $expected"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
