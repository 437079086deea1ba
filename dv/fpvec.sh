#!/usr/bin/env bash
# FP acceptance run: every line of dv/unit/*/fpvec.list against softfloat vectors
set -u -o pipefail

build=${BUILD:-build}/fpvec
count=${FPVEC_COUNT:-1000000}
shard_size=${FPVEC_SHARD:-250000}
jobs=${JOBS:-$(nproc)}
run_timeout=${FPVEC_TIMEOUT:-14400}
seed_base=${FPVEC_SEED:-1}
only=${FPVEC_BENCHES:-}  # space-separated bench names, all when empty

die() {
  echo "fpvec: $*" >&2
  echo "FPVEC FAILED: $*"
  exit 1
}

for tool in verilator python3 mkfifo timeout xargs; do
  command -v "$tool" > /dev/null || die "missing tool $tool"
done
python3 -c 'import softfloatpy' 2> /dev/null || die "missing Python package softfloatpy"

# Parse every list first, so that a bad line fails before anything runs
lists=(dv/unit/*/fpvec.list)
[ -e "${lists[0]}" ] || die "no dv/unit/*/fpvec.list"
combos=()
for list in "${lists[@]}"; do
  while IFS= read -r raw || [ -n "$raw" ]; do
    line=$(printf '%s' "$raw" | sed 's/#.*//; s/^[[:space:]]*//; s/[[:space:]]*$//')
    [ -z "$line" ] && continue
    read -r bench op width rm extra <<< "$line"
    if [ -n "${extra:-}" ] || [ -z "${rm:-}" ] || ! [[ $width =~ ^(16|32|64)$ ]] ||
      ! [[ $rm =~ ^[0-9]+$ ]] || ! [[ $bench =~ ^[a-z0-9_]+$ ]] || ! [[ $op =~ ^[a-z0-9_]+$ ]]; then
      die "unparsed line in $list: $raw"
    fi
    if [ -n "$only" ] && ! [[ " $only " == *" $bench "* ]]; then
      continue
    fi
    [ -f "dv/unit/$bench/gen_${bench}_vectors.py" ] || die "$list: no generator for bench $bench"
    [ -f "dv/unit/$bench/$bench.f" ] || die "$list: no file list for bench $bench"
    combos+=("$bench $op $width $rm")
  done < "$list"
done
[ ${#combos[@]} -gt 0 ] || die "no combinations listed"
(( count > 0 )) || die "FPVEC_COUNT must be positive"

# Build each bench once, optimized, since these runs are long
mkdir -p "$build/runs"
benches=$(printf '%s\n' "${combos[@]}" | awk '{print $1}' | sort -u)
for bench in $benches; do
  echo "fpvec: building tb_$bench"
  verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -f "dv/unit/$bench/$bench.f" --top-module "tb_$bench" -Mdir "$build/$bench" \
    -o "tb_$bench" > "$build/$bench.build.log" 2>&1 || die "build of tb_$bench failed (log $build/$bench.build.log)"
done

# One job per shard: the generator writes into a FIFO that the testbench reads
run_shard() {
  local build=$1 index=$2 shard=$3 sets=$4 seed=$5 timeout_s=$6 bench=$7 op=$8 width=$9 rm=${10}
  local name="$bench.$op.$width.$rm.$shard"
  local fifo="$build/runs/$name.fifo" log="$build/runs/$name.log"
  rm -f "$fifo"
  mkfifo "$fifo" || { echo "$index $shard 0 0 FAIL no-fifo"; return; }
  timeout "$timeout_s" python3 "dv/unit/$bench/gen_${bench}_vectors.py" --op "$op" --width "$width" \
    --rm "$rm" --count "$sets" --seed "$seed" > "$fifo" 2> "$log.gen" &
  local gen=$!
  timeout "$timeout_s" "$build/$bench/tb_$bench" +test=vectors +seed="$seed" \
    +verilator+seed+"$seed" +vectors="$fifo" > "$log" 2>&1
  local rc=$?
  wait $gen
  local gen_rc=$?
  rm -f "$fifo"
  local checked special
  read -r checked special < <(sed -n 's/^checked \([0-9]*\) sets, \([0-9]*\) special$/\1 \2/p' "$log")
  checked=${checked:-0}
  special=${special:-0}
  if [ $rc -eq 0 ] && [ $gen_rc -eq 0 ] && grep -q '^TEST PASSED' "$log" && [ "$checked" -eq "$sets" ]; then
    echo "$index $shard $checked $special PASS"
  else
    echo "$index $shard $checked $special FAIL tb-rc=$rc gen-rc=$gen_rc log=$log"
  fi
}
export -f run_shard

shards=$(( (count + shard_size - 1) / shard_size ))
jobs_file="$build/jobs.txt"
: > "$jobs_file"
for index in "${!combos[@]}"; do
  for (( shard = 0; shard < shards; shard++ )); do
    sets=$(( count / shards + (shard < count % shards ? 1 : 0) ))
    (( sets > 0 )) || continue
    seed=$(( seed_base + 1000 * index + shard ))
    echo "$build $index $shard $sets $seed $run_timeout ${combos[$index]}" >> "$jobs_file"
  done
done

echo "fpvec: ${#combos[@]} combinations, $count sets each, $(wc -l < "$jobs_file") shards on $jobs jobs"
results=$(xargs -P "$jobs" -L 1 bash -c 'run_shard "$@"' _ < "$jobs_file")

# One summary line per combination, then the total
status=0
total=0
total_special=0
for index in "${!combos[@]}"; do
  lines=$(printf '%s\n' "$results" | awk -v i="$index" '$1 == i')
  checked=$(printf '%s\n' "$lines" | awk '{s += $3} END {print s + 0}')
  special=$(printf '%s\n' "$lines" | awk '{s += $4} END {print s + 0}')
  done_shards=$(printf '%s\n' "$lines" | grep -c ' PASS$')
  verdict=PASS
  if [ "$done_shards" -ne "$shards" ] || [ "$checked" -ne "$count" ]; then
    verdict=FAIL
    status=1
  fi
  printf '%-36s %10d sets %10d special  %s\n' "${combos[$index]}" "$checked" "$special" "$verdict"
  printf '%s\n' "$lines" | grep ' FAIL' | sed 's/^/    /'
  total=$((total + checked))
  total_special=$((total_special + special))
done
echo "total: $total sets, $total_special special, ${#combos[@]} combinations"
if [ $status -eq 0 ]; then
  echo "FPVEC PASSED"
else
  echo "FPVEC FAILED"
fi
exit $status
