#!/usr/bin/env bash
# Run the equivalence proofs of surviving mutants, every one or the ids given
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=$(cd "$root" && mkdir -p "${BUILD:-build}/proofs" && cd "${BUILD:-build}/proofs" && pwd)
ids=${*:-$(ls "$root"/dv/mutants/proofs/*.eqy | xargs -n1 basename | cut -d_ -f1 | tr a-z A-Z)}
bad=0

for id in $ids; do
  script=$(ls "$root"/dv/mutants/proofs/"${id,,}"_*.eqy)
  IFS=$'\t' read -r _ file line _ old new _ < <(grep -P "^$id\t" "$table")
  dir=$work/$id
  rm -rf "$dir"; mkdir -p "$dir"

  # Mutated copy of the one file, applied as dv/mutants/run.sh does: a line
  # that moved keeps its mutant at the nearest line with the same text
  cp "$root/$file" "$dir/mutant.sv"
  if [ "$(sed -n "${line}p" "$dir/mutant.sv" | sed 's/^\s*//')" != "$old" ]; then
    found=$(grep -n -x -F -e "$old" <(sed 's/^\s*//' "$dir/mutant.sv") | cut -d: -f1 |
      awk -v at="$line" '{ d = $1 - at; if (d < 0) d = -d; if (best == "" || d < bestd) { best = $1; bestd = d } } END { print best }')
    [ -n "$found" ] || { echo "$id GONE (line $file:$line changed)"; bad=1; continue; }
    echo "$id: line $file:$line moved to $found"
    line=$found
  fi
  python3 - "$dir/mutant.sv" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY

  sed -e "s#@ROOT@#$root#g" -e "s#@MUTANT@#$dir/mutant.sv#g" "$script" > "$dir/proof.eqy"
  if (cd "$dir" && eqy -j "${JOBS:-2}" -f proof.eqy > eqy.log 2>&1); then
    echo "$id EQUIVALENT"
  else
    echo "$id NOT PROVED (see $dir/eqy.log)"
    bad=1
  fi
done
exit $bad
