#!/usr/bin/env bash
# Netlist tests of the synthesized mvu_top (make netlist-test, make netlist-reset)
set -u -o pipefail
mode=${1:?test or reset}
build=${BUILD:-build}
netlist=${NETLIST:-$build/syn/results/asap7/mvu_top/base/1_2_yosys.v}
out=$build/netlist
lib=${FLOW_HOME:-}/platforms/asap7/lib/NLDM

die() {
  echo "NETLIST FAILED: $*"
  exit 1
}

[ -f "$netlist" ] || die "no netlist at $netlist (make synth writes it)"
[ -n "${FLOW_HOME:-}" ] && [ -d "$lib" ] || die "FLOW_HOME does not lead to the ASAP7 Liberty files"
mkdir -p "$out"

# Cell models from the Liberty files that synthesis maps to (RVT, slow corner)
libs=("$lib"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
for file in "${libs[@]}"; do
  [ -f "$file" ] || die "missing Liberty file $file"
done
python3 syn/cell_models.py "${libs[@]}" --out "$out/cells.v" || die "cell models not written"

# Every cell and macro of the netlist must have a model
used=$(grep -oE '^\s*[A-Za-z0-9_]+_ASAP7_75t_R\b|^\s*fake[a-z0-9_]+\b' "$netlist" | tr -d ' ' | sort -u)
for cell in $used; do
  grep -q "^module $cell\b" "$out/cells.v" syn/models/*.sv || die "no model of cell $cell"
done

case $mode in
  test)
    test_name=${NETLIST_TEST:-smoke}
    packages=$(grep -E '_pkg\.sv$' rtl/mvu_top.f)
    benches=$(grep -vE '^-f |^\+incdir' dv/top/top/top.f)
    echo "netlist-test: building tb_top on the netlist"
    start=$SECONDS
    verilator --binary --timing -j "${JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -DMVU_NETLIST \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      +incdir+rtl +incdir+dv/ref +incdir+dv/top/top $packages "$out/cells.v" \
      syn/models/fakeregfile_128x64.sv "$netlist" $benches \
      --top-module tb_top -Mdir "$out/verilator" -o tb_top > "$out/verilator.log" 2>&1 ||
      die "Verilator build failed (log $out/verilator.log)"
    echo "netlist-test: built in $((SECONDS - start)) s; running top/top $test_name 1"
    start=$SECONDS
    timeout "${TIMEOUT:-3600}" "$out/verilator/tb_top" +test="$test_name" +seed=1 +verilator+seed+1 \
      +verilator+rand+reset+2 > "$out/$test_name.log" 2>&1
    rc=$?
    echo "netlist-test: ran in $((SECONDS - start)) s"
    if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$out/$test_name.log" && ! grep -q -E '%Error|TEST FAILED' "$out/$test_name.log"; then
      echo "NETLIST TEST PASSED: top/top $test_name 1"
    else
      tail -20 "$out/$test_name.log"
      die "top/top $test_name 1 on the netlist (rc $rc, log $out/$test_name.log)"
    fi
    ;;
  reset)
    python3 syn/netlist_reset_tb.py "$netlist" --out "$out/tb_netlist_reset.v" || die "testbench not written"
    start=$SECONDS
    iverilog -g2012 -o "$out/reset.vvp" -s tb_netlist_reset "$out/cells.v" syn/models/fakeregfile_128x64.sv \
      "$netlist" "$out/tb_netlist_reset.v" > "$out/iverilog.log" 2>&1 ||
      die "Icarus build failed (log $out/iverilog.log)"
    echo "netlist-reset: built in $((SECONDS - start)) s"
    start=$SECONDS
    timeout "${TIMEOUT:-3600}" vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1
    rc=$?
    echo "netlist-reset: ran in $((SECONDS - start)) s"
    cat "$out/reset.log"
    [ $rc -eq 0 ] && grep -q '^NETLIST RESET PASSED' "$out/reset.log" || die "reset from unknown state (log $out/reset.log)"
    ;;
  *)
    die "unknown mode $mode"
    ;;
esac
