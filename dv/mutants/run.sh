#!/usr/bin/env bash
# Apply each mutant of the units in CI to a copy and run the test named for it
set -uo pipefail
table=dv/mutants/mutants.tsv
units=$(grep -v '^#' dv/mutants/ci_units 2>/dev/null | tr '\n' ' ')
work=${BUILD:-build}/mutants
mkdir -p "$work"

# A mutant differs from the design in one line, so most of its C++ is the
# same as that of the unmutated bench, and ccache serves it
build_copy() {
  local dir=$1 bench=$2
  (cd "$dir" && verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
     --x-assign unique --x-initial unique \
     -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -f "dv/$bench/${bench##*/}.f" \
     --top-module "tb_${bench##*/}" -Mdir obj -o tb > build.log 2>&1)
}
export -f build_copy

run_mutant() {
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
  build_copy "$dir" "$bench" || { echo "$id NOBUILD"; return; }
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
export -f run_mutant
build_abs=$(realpath "${BUILD:-build}")
export build_abs
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$(realpath "$work")/ccache CCACHE_BASEDIR=$(realpath "$work")
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

rows=$(grep -v '^#' "$table" | awk -F'\t' -v units="$units" '
  { split(units, u, " "); for (i in u) if ($2 ~ ("rtl/mvu_" u[i])) { print; break } }')
[ -n "$rows" ] || { echo "no mutants for the units in CI"; exit 1; }
# The unmutated benches are built first to fill the cache
if [ -n "${OBJCACHE:-}" ]; then
  printf '%s\n' "$rows" | awk -F'\t' '{ split($7, test, " "); print test[1] }' | sort -u |
    xargs -P "$(( (${JOBS:-$(nproc)} + 1) / 2 ))" -I{} bash -c \
      'dir=$0/base.${1//\//.}; rm -rf "$dir"; mkdir -p "$dir"; cp -r rtl dv "$dir"/; build_copy "$dir" "$1"; rm -rf "$dir"' "$work" {}
fi
results=$(printf '%s\n' "$rows" | while IFS=$'\t' read -r id file line kind old new test; do
  read -r bench tname seed extra <<< "$test"
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$bench" "$tname" "$seed" "$work" "$extra"
done | xargs -0 -n 10 -P "${JOBS:-$(nproc)}" bash -c 'run_mutant "$@"' _)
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
