#!/usr/bin/env bash
# Build every Spike program, run it on Spike and write its image and replay file
set -euo pipefail
cd "$(dirname "$0")/../.."
out=${1:-build/tb/spike}
mkdir -p "$out"

for source in dv/tests/cases/*.S; do
  name=$(basename "$source" .S)
  riscv64-unknown-elf-gcc -march=rv64gcv_zvfh -mabi=lp64d -nostdlib -static \
    -T dv/spike/link.ld -I dv/tests/cases "$source" -o "$out/$name.elf"
  riscv64-unknown-elf-objcopy -O verilog "$out/$name.elf" "$out/$name.hex"

  # VLEN is 512 here, so Zvl512b joins the ISA string
  timeout 120 spike --isa=rv64gcv_zvfh_zvl512b --log-commits "$out/$name.elf" \
    2> "$out/$name.log"
  python3 dv/spike/spike_replay.py "$out/$name.log" "$out/$name.replay"
done
