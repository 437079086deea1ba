#!/usr/bin/env bash
# Build and run every testbench named in a test list and print the tally
set -u
list=${1:?test list}
build=${BUILD:-build}/tests
jobs=${JOBS:-$(nproc)}
known=${KNOWN:-dv/known_failures.txt}
limit=${TIMEOUT:-300}
mkdir -p "$build"

# @BUILD@ in a test line names this run's build folder
mapfile -t lines < <(grep -v '^\s*#' "$list" | grep -v '^\s*$' | sed "s#@BUILD@#${BUILD:-build}#g")
benches=$(printf '%s\n' "${lines[@]}" | awk '{print $1}' | sort -u)

# The design and the reference model compile at -O2. Files that hold test
# coroutines are huge and run once, so they compile at -O0, and without the
# precompiled header, which gcc only takes at the level it was built with.
opt_mk=$(cd "$build" && pwd)/opt.mk
cat > "$opt_mk" <<'EOF'
coroutines = $(shell grep -s -l -m 1 '^VlCoroutine' $*.cpp)
%.o: override OPT_FAST = $(if $(coroutines),-O0,-O2)
%.o: override VK_PCH_I_FAST = $(if $(coroutines),,$(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h.fast)
EOF

build_bench() {
  local bench=$1 out=$2 opt_mk=$3 threads=$4
  local name=${bench##*/} start=$SECONDS
  verilator --binary --timing --assert -j "$threads" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2 -f $opt_mk" \
    -f "dv/$bench/$name.f" --top-module "tb_$name" -Mdir "$out/$name" \
    -o "tb_$name" > "$out/$name.build.log" 2>&1 || return
  echo "build time $bench: $((SECONDS - start)) s"
}
export -f build_bench

run_one() {
  local build=$1 limit=$2 bench=$3 test=$4 seed=$5; shift 5
  local name=${bench##*/}
  local log="$build/$name.$test.$seed.log"
  if [ ! -x "$build/$name/tb_$name" ]; then
    echo "FAIL $bench $test $seed (not built)"; return
  fi
  local start=$SECONDS
  timeout "$limit" "$build/$name/tb_$name" +test="$test" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" > "$log" 2>&1
  local rc=$? seconds=$((SECONDS - start))
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q -E '%Error|TEST FAILED' "$log"; then
    echo "PASS $bench $test $seed ($seconds s)"
  else
    echo "FAIL $bench $test $seed (rc $rc, $seconds s, log $log)"
  fi
}
export -f run_one

# Builds and runs are scheduled by make, so the tests of a bench start as
# soon as it is built. Benches with the most lines build first, and at most
# half as many builds as jobs run at once, each on two cores. The first is
# the one with the most tests, so it takes every core.
schedule=$build/schedule.mk
{
  echo "SHELL := /bin/bash"
  count=0; targets=""
  for bench in $(printf '%s\n' "${lines[@]}" | awk '{ n[$1]++ } END { for (b in n) print n[b], b }' | sort -k1,1nr -k2 | awk '{print $2}'); do
    id=${bench//\//.}
    lane=$(( count % ((jobs + 1) / 2) )); count=$((count + 1))
    echo "build.$id: | ${previous[$lane]:-}"
    threads=2; [ $count -eq 1 ] && threads=$jobs
    echo "	@build_bench '$bench' '$build' '$opt_mk' $threads || echo \"BUILD FAILED: $bench (log in $build/${bench##*/}.build.log)\""
    previous[$lane]=build.$id
    targets="$targets build.$id"
  done
  index=0
  for line in "${lines[@]}"; do
    bench=${line%% *}
    printf '%s\n' "$line" > "$build/line.$index"
    echo "run.$index: build.${bench//\//.}"
    echo "	@xargs -a '$build/line.$index' bash -c 'run_one \"\$\$0\" \"\$\$@\"' '$build' '$limit'"
    targets="$targets run.$index"; index=$((index + 1))
  done
  echo ".PHONY: all$targets"
  echo "all:$targets"
} > "$schedule"
output=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -s -k -j "$jobs" -f "$schedule" all)
grep -E '^(build time|BUILD FAILED)' <<< "$output"
results=$(grep -E '^(PASS|FAIL) ' <<< "$output")
printf '%s\n' "$results" | sort

# Summed run time per bench, from the seconds on each result line
printf '%s\n' "$results" | sed -n 's/^[A-Z]* \([^ ]*\) .*[(, ]\([0-9][0-9]*\) s[,)].*/\1 \2/p' |
  awk '{ total[$1] += $2; count[$1]++ } END { for (b in total) printf "run time %s: %d s over %d lines\n", b, total[b], count[b] }' | sort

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
