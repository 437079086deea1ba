#!/usr/bin/env bash
# Netlist tests of the synthesized mvu_top (make netlist-test, make netlist-reset)
set -u -o pipefail
mode=${1:?test or reset}
build=${BUILD:-build}
unit=${NETLIST_UNIT:-}
top=${unit:-mvu_top}
netlist=${NETLIST:-$build/syn/results/asap7/$top/base/1_2_yosys.v}
out=$build/netlist/$top
lib=${FLOW_HOME:-}/platforms/asap7/lib/NLDM

die() {
  echo "NETLIST FAILED: $*"
  exit 1
}

# Peak memory and wall time of one step, from GNU time
timed() {
  local log=$1
  shift
  command time -f '%e s, %M kB peak' -o "$log.time" "$@"
}

[ -f "$netlist" ] || die "no netlist at $netlist (make synth or make synth-$top writes it)"
[ -n "${FLOW_HOME:-}" ] && [ -d "$lib" ] || die "FLOW_HOME does not lead to the ASAP7 Liberty files"
[ -n "$(type -P time)" ] || die "GNU time is missing"
mkdir -p "$out"

# Cell models from the Liberty files that synthesis maps to (RVT, slow corner)
libs=("$lib"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
for file in "${libs[@]}"; do
  [ -f "$file" ] || die "missing Liberty file $file"
done
# Both targets may run at once, so the file is replaced whole
python3 syn/cell_models.py "${libs[@]}" --out "$out/cells.v.$$" && mv "$out/cells.v.$$" "$out/cells.v" ||
  die "cell models not written"

# Every cell and macro of the netlist must have a model
used=$(grep -oE '^\s*[A-Za-z0-9_]+_ASAP7_75t_R\b|^\s*fake[a-z0-9_]+\b' "$netlist" | tr -d ' ' | sort -u)
for cell in $used; do
  grep -q "^module $cell\b" "$out/cells.v" syn/models/*.sv || die "no model of cell $cell"
done

case $mode in
  test)
    test_name=${NETLIST_TEST:-smoke}

    # Verilator's module inlining takes time quadratic in the cell instances
    # of one module and stalled on the whole design. We write every cell as
    # its function in place instead, so Verilator reads plain assignments and
    # flops.
    echo "netlist-test: writing the netlist of $top with its cells in place"
    timed "$out/inline" python3 syn/cell_models.py "${libs[@]}" --inline "$netlist" \
      --out "$out/netlist_inline.v" || die "cells of $netlist not written in place"
    echo "netlist-test: $(cat "$out/inline.time")"

    # A unit's netlist runs inside the RTL of the rest of the design. Its
    # wrapper keeps the RTL ports and streams unpacked arrays to the flat
    # netlist ports, which hold element 0 in their top bits.
    if [ -n "$unit" ]; then
      [ -f "rtl/$unit.sv" ] || die "no RTL module $unit"
      sed -i -E "s/^module $unit\(/module ${unit}_netlist(/" "$out/netlist_inline.v"
      grep -q "^module ${unit}_netlist(" "$out/netlist_inline.v" || die "no module $unit in $netlist"
      python3 - "$unit" "rtl/$unit.sv" > "$out/wrapper.sv" <<'WRAPPER' || die "no wrapper of $unit"
import re
import sys

unit, path = sys.argv[1:]
text = open(path).read()
header = re.search(rf"^module {unit}\b.*?^\);", text, re.M | re.S)
if not header:
    sys.exit(f"no port list of {unit} in {path}")
connections = []
body = []
for m in re.finditer(r"^\s*(input|output)\b[^\n]*?(\w+)\s*(\[[^\]\n]+\])?\s*,?\s*(//.*)?$", header.group(0), re.M):
    direction, name, unpacked = m.group(1), m.group(2), m.group(3)
    if not unpacked:
        connections.append(f".{name}({name})")
    elif direction == "input":
        connections.append(f".{name}({{>>{{{name}}}}})")
    else:
        body.append(f"  logic [$bits({name})-1:0] {name}_flat;")
        body.append(f"  assign {{>>{{{name}}}}} = {name}_flat;")
        connections.append(f".{name}({name}_flat)")
print(header.group(0))
print("\n".join(body))
print(f"  {unit}_netlist u_netlist (")
print(",\n".join(f"    {c}" for c in connections))
print("  );")
print("endmodule")
WRAPPER
      design="$(grep -vE "^\+incdir|^rtl/$unit\.sv$" rtl/mvu_top.f) $out/wrapper.sv"
    else
      design=$(grep -E '_pkg\.sv$' rtl/mvu_top.f)
    fi
    benches=$(grep -vE '^-f |^\+incdir' dv/top/top/top.f)

    echo "netlist-test: building tb_top on the netlist of $top"
    timed "$out/verilator" verilator --binary --timing --assert -j "${JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -DMVU_NETLIST \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      +incdir+rtl +incdir+dv/ref +incdir+dv/top/top $design "$out/netlist_inline.v" \
      syn/models/fakeregfile_128x64.sv $benches \
      --top-module tb_top -Mdir "$out/verilator" -o tb_top > "$out/verilator.log" 2>&1 ||
      die "Verilator build failed (log $out/verilator.log)"
    echo "netlist-test: built in $(cat "$out/verilator.time")"
    grep -h 'Verilator: Walltime' "$out/verilator.log"

    echo "netlist-test: running top/top $test_name 1"
    timed "$out/run" timeout "${TIMEOUT:-3600}" "$out/verilator/tb_top" +test="$test_name" +seed=1 \
      +verilator+seed+1 +verilator+rand+reset+2 > "$out/$test_name.log" 2>&1
    rc=$?
    echo "netlist-test: ran in $(cat "$out/run.time")"
    if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$out/$test_name.log" &&
      ! grep -q -E '%Error|TEST FAILED' "$out/$test_name.log"; then
      echo "NETLIST TEST PASSED: top/top $test_name 1 on the netlist of $top"
    else
      tail -20 "$out/$test_name.log"
      die "top/top $test_name 1 on the netlist of $top (rc $rc, log $out/$test_name.log)"
    fi
    ;;
  reset)
    python3 syn/netlist_reset_tb.py "$netlist" --top "$top" --out "$out/tb_netlist_reset.v" ||
      die "testbench not written"
    timed "$out/iverilog" iverilog -g2012 -o "$out/reset.vvp" -s tb_netlist_reset "$out/cells.v" \
      syn/models/fakeregfile_128x64.sv "$netlist" "$out/tb_netlist_reset.v" > "$out/iverilog.log" 2>&1 ||
      die "Icarus build failed (log $out/iverilog.log)"
    echo "netlist-reset: built in $(cat "$out/iverilog.time")"
    timed "$out/vvp" timeout "${TIMEOUT:-3600}" vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1
    rc=$?
    echo "netlist-reset: ran in $(cat "$out/vvp.time")"
    cat "$out/reset.log"
    [ $rc -eq 0 ] && grep -q '^NETLIST RESET PASSED' "$out/reset.log" || die "reset from unknown state (log $out/reset.log)"
    ;;
  *)
    die "unknown mode $mode"
    ;;
esac
