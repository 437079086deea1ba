# Matera-VPU

Matera-VPU is a RISC-V vector unit for V 1.0 plus Zvfh with VLEN 512 and ELEN
64. One copy sits beside each RV64 core. It receives vector instructions after
scalar commit, answers each of them in order, translates its own addresses
through the core's TLB and moves data over a 256-bit AXI4 master. Data moves in
256-bit element groups over four 64-bit lanes, and up to eight instructions are
in flight, chained through a group-granular scoreboard.

```
             issue port            response port        kill / kill done
                 |                       ^                    |
                 v                       |                    v
  +--------------------------------------------------------------------+
  | mvu_issue   issue queue (8), decode and legality, vector CSRs,     |
  |             retire table, in-order responses, trap and kill        |
  +--------------------------------------------------------------------+
                 | micro-op                 ^ slot state, commit pointer
                 v                          |
  +--------------------------------------------------------------------+
  | mvu_seq     8 in-flight slots, scoreboard by group masks,          |
  |             commit pointer, in-order dispatch, kill flush          |
  +--------------------------------------------------------------------+
        | dispatch            | checked operand requests     ^ write and read reports
        v                     v                              |
  +-----------+   +---------------------------------------------------+
  | mvu_ialu  |<->| mvu_vrf   4 lanes x 4 banks (1R1W, 16 x 64 bits), |
  | mvu_imul  |   |           age-ordered operand arbiter, operand    |
  | mvu_fma   |   |           queues, spreading, v0 shadow, write     |
  | mvu_fdiv  |   |           arbiter                                 |
  | mvu_perm  |   +---------------------------------------------------+
  +-----------+          ^ store data, load writes        ^ index reads
                         |                                |
  +----------------------------+   runs   +-----------------------------+
  | mvu_lsu_data  AXI master,  |<---------| mvu_lsu_addr  pre-pass,     |
  | reorder buffer, realign,   |          | translation buffer, data    |
  | store beats, ordering      |          | phase address engine        |
  +----------------------------+          +-----------------------------+
         |  AXI4 256-bit to the L2 slice          |  TLB port
```

## Features working today

- Decode and every legality check of V 1.0 and Zvfh, as Spike applies them.
- vsetvl, vsetvli, vsetivli and the vector CSRs (vstart, vxsat, vxrm, vcsr,
  vl, vtype, vlenb) forwarded as Zicsr instructions.
- The integer ALU: add, subtract, logic, shifts, min and max, compares into
  masks, merge and moves, add and subtract with carry, widening add and
  subtract, extension, narrowing shifts and whole-register moves, and fixed
  point (saturating and averaging add and subtract, scaling shifts, narrowing
  clips) with vxrm rounding and vxsat, one group per cycle.
- Integer multiply, multiply-add, the widening forms and `vsmul` at one group
  per cycle, and divide and remainder with the specification's results for
  division by zero and overflow (`mvu_imul`).
- FP add, subtract, multiply and the eight fused multiply-adds with their
  widening forms in FP16, FP32 and FP64, one group per cycle in six stages,
  subnormals at full rate (`mvu_fma`).
- FP divide and square root by SRT iteration per lane, conversions including
  round to odd and the Zvfh 8-bit forms, `vfrec7` and `vfrsqrt7`, compares,
  classify, min, max and sign injection (`mvu_fdiv`).
- Reductions (integer, widening, FP ordered and the fixed unordered tree),
  slides, gathers, `vcompress`, mask logic, `vcpop`, `vfirst`,
  `vmsbf`/`vmsif`/`vmsof`, `viota`, `vid` and the scalar moves, with a
  three-stage FP adder of its own (`mvu_perm`).
- Unit-stride loads and stores at EEW 8 to 64, masked, resuming from vstart,
  mask loads and stores, whole-register loads and stores and fault-only-first
  loads, with a per-page translation pre-pass and precise traps.
- Kill, registered at the port, with committed-instruction completion,
  in-order responses, the bus-error interrupt and the idle output.

## Build and test

The test command is `make check`, which runs `make lint`, then `make elab`
beside `make test` followed by `make mutants`. It needs Verilator 5.052, slang, Yosys with
read_slang and Verible on the PATH, the Python packages softfloatpy and spike,
and the Debian packages gcc-riscv64-unknown-elf and picolibc-riscv64-unknown-elf.
`.ci/run` installs the packages and runs it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/mvu_top.f`); waivers are in `rtl/lint.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design as synthesis does and fails on a latch, a combinational loop, an undriven bit or a multiply driven net, also after the coarse synthesis passes |
| `make test` | every line of `dv/tests.list`; prints `N passed, N failed` |
| `make mutants` | planted faults of the units in `dv/mutants/ci_units` against their tests |
| `make fpvec` | the FP acceptance run through the FMA, FP divide and reduction adder testbenches, `FPVEC_COUNT` sets per operation, format and rounding mode (one million by default), outside CI |
| `make synth`, `make synth-<unit>` | ORFS synthesis and timing on ASAP7 of the whole design or of one unit alone, with cells per unit and each unit's largest parts, outside CI |
| `make model` | the Murphi protocol models (outside CI) |

CI runs fixed-seed samples of the FP vectors instead of `make fpvec`: 2,000
sets per FMA operation, format and rounding mode (`unit/fma vectors`), 100 per
FP divide combination (`unit/fdiv vectors`), 2,000 per reduction adder
combination (`unit/perm_fadd vectors`) and 2,000 per combination of the
reference model's own FP arithmetic (`unit/ref/ref_fp sample`).

Test inputs the team writes are in `dv/tests/cases/`, and tests that fail on
the current design stay in the suite and are listed in
`dv/known_failures.txt`. The specification is in `doc/` (reStructuredText),
the register header for software in `sw/mvu_csr.h`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| copy bandwidth, vle64/vse64 at LMUL 8, 40-cycle memory, unit testbench | 80% of 32 B/cycle per channel | read 86.6%, write 86.1% | `make test` (`unit/lsu bandwidth 1`) |
| copy bandwidth, same kernel at the top level | 80% of 32 B/cycle per channel | read 87.9%, write 87.9% | `make test` (`top/top copy_bw 1`) |
| chaining, producer's first write to consumer's first read, at the ports | 3 cycles | 3 cycles | `make test` (`top/top chain_latency 1`) |
| chaining inside the block, first `wr_done` of a group to its first approved read | 3 cycles | 1 cycle (ALU to ALU, load to ALU), 2 cycles (ALU to store at LMUL 8) | `make test` (`top/top chain_latency 1`) |
| page fault, TLB response to trap response | 64 cycles | 2 cycles, 1 cycle behind older work (91 from the TLB response there) | `make test` (`top/top fault_latency 1`) |
| FMA rate, register-blocked `vfmacc.vf` kernel, conflict-free register pairs | 90% of peak, FP64 and FP32 | 100%, 100% | `make test` (`top/top fp_rate64_free 1`, `fp_rate32_free 1`) |
| FMA rate, same kernel on the LMUL 4 pairs v0/v12 and v4/v8, which share banks | 90% of peak | 85.7%, 85.7% (known issue) | `make test` (`top/top fp_rate64 1`, `fp_rate32 1`) |
| FMA results and flags per element against softfloat (CI sample) | no mismatch | 0 mismatches in 540,000 sets, 69% special | `make test` (`unit/fma vectors 1` to `4`) |
| FP divide unit results and flags per element against softfloat (CI sample) | no mismatch | 0 mismatches in 25,800 sets, 38% special | `make test` (`unit/fdiv vectors 1`) |
| reference-model FP arithmetic against softfloat (CI sample) | no mismatch | 0 mismatches in 906,000 sets | `make test` (`unit/ref/ref_fp sample 1`) |
| reduction FP adder results and flags against softfloat (CI sample) | no mismatch | 0 mismatches in 110,000 sets, 58% special | `make test` (`unit/perm_fadd vectors 1`) |
| chaining of reductions and slide-ups on a producer, first write to first read | 3 cycles | 1 cycle (vadd to vredsum, vfadd to vfredosum and vfredusum, vadd to vslideup, LMUL 8) | `make test` (`top/top perm_chain_latency 1`) |
| reduction FP adder, acceptance run at 20,000 sets per combination | no mismatch | 0 mismatches in 1,100,000 sets, 58% special | `make fpvec` with `FPVEC_COUNT=20000 FPVEC_BENCHES=perm_fadd` |

Synthesis of each unit alone at 400 MHz (2.5 ns) at the slow corner, from
`make synth-<unit>` with the register-file macros. The plan gives the whole
block about 250,000 cells.

| unit | cells | worst setup slack | plan |
|---|---|---|---|
| `mvu_issue` | 33,223 | +660 ps | |
| `mvu_seq` | 51,424 | +934 ps | |
| `mvu_vrf` | 102,493 | +427 ps | under 100,000 |
| `mvu_ialu` | 47,585 | +254 ps | |
| `mvu_imul` | 131,733 | +267 ps | about 50,000 |
| `mvu_fma` | 152,760 | +533 ps | about 60,000 |
| `mvu_fdiv` | 101,361 | +868 ps | about 40,000 |
| `mvu_lsu_addr` | 19,881 | +667 ps | |
| `mvu_lsu_data` | 56,620 | +549 ps | under 60,000 |
| `mvu_perm_fadd` (in `mvu_perm`) | 5,307 | +713 ps | |
| `mvu_perm_move` (in `mvu_perm`) | 41,014 | not reported | |
| `mvu_perm_mask` (in `mvu_perm`) | 24,853 | not reported | |

The `mvu_imul` row was measured one step before the RTL of this build, before
its last Booth-row change (that lane alone measured 23,052 cells, +976 ps).
The `mvu_fma` row was measured on this build's RTL before one unused
assignment was removed. The `mvu_perm_move` and `mvu_perm_mask` rows are the
cell counts of their synthesis runs, whose timing reports were not reached,
and `mvu_perm_red` and `mvu_perm` as a whole were not synthesized. `make
synth` of the whole design was started twice in this build and stopped
unfinished both times, to free the machine for tests.

## Known issues

Each line is a known gap of this build and its reason.

- Strided, indexed and segment accesses are answered with illegal
  instruction (`MEM_MODES_BUILT` is 0). Their reference model, top-level
  tests (`top/top mem_*`, `random_mem`) and Spike program (`ldst_ext`) are
  in, and the model matches Spike on that program (`unit/ref spike 9`). The
  memory units' RTL for them was written but left out of this build, because
  at the top level it left every store with its write addresses sent and no
  write data, so every test ending in a store hung.
- The permutation unit's engines had no simulation run before they were
  integrated. At the top level every perm test passes except
  `top/top perm_gather 1`, where `vrgather` results are wrong at its item 304
  (66 mismatching bytes; v7 holds one element repeated where the model
  gathers different elements). The cause is not found. The reduction, mask
  and move engines have no testbench of their own.
- The arithmetic units are far over their share of the planned area: `mvu_fma`
  152,760 cells against about 60,000, `mvu_imul` 131,733 against about
  50,000 and `mvu_fdiv` 101,361 against about 40,000 (`make synth-<unit>`).
  The FMA and multiply units each had a redesign for area in this build, and
  the figures are their best. Four full-rate 64 x 64 multiplier arrays cannot
  fit 50,000 cells with this flow; the FP divide unit keeps four element
  slices per lane where one splittable datapath would do.
- `mvu_vrf` is 102,493 cells against the target of under 100,000
  (`make synth-mvu_vrf`). Its nine operand queues of up to three 256-bit
  operands dominate. Dropping the unused third operand of the permutation
  requester gave 99,715 cells, +431 ps, but the register-file testbench still
  sends that requester a third operand in `unit/vrf conflict`, so the change
  was taken back for this build.
- The final multiply-unit RTL, the permutation unit and the whole design
  have not been synthesized at full size, so their timing at 400 MHz is not
  measured. The move engine alone is 41,014 cells and the mask engine
  24,853, well over what their work needs (the move engine's `vcompress`
  accumulator and slide funnel, the mask engine's per-entry scalar and
  enable vectors). In `mvu_vrf`,
  `opnd_ready` now feeds the read arbitration combinationally, so at the top
  level a unit's write-ready path can chain into the bank arbitration.
- `top/top fp_rate64 1` and `fp_rate32 1` reach 85.7% of peak FMA rate
  against 90%, because their kernel reads register pairs that the bank hash
  puts in one bank at LMUL 4 (v0/v12 and v4/v8, listed in the
  specification). The same kernel on conflict-free pairs reaches 100%.
- The FP acceptance run (`make fpvec`) has not been run at the one million
  sets per combination that the acceptance asks for: the FMA and FP divide
  lines at 200 sets each, the reduction adder lines at 20,000. CI runs the
  samples above.
- `mvu_lsu_data` deadlocks `unit/lsu flush_busy 6` and `top/top ff 1` when
  its load run ring is cut from 8 to 4 entries; the cause is not found, and
  the ring stays at 8.
- A load may wait longer than it needs behind completed stores, because
  completed stores are kept as two byte spans.
- An instruction with vl 0 can complete in the ALU, the FP divide unit and
  the mask engine of `mvu_perm` before older instructions of the same unit.
- `make pnr` has not completed on any unit.
- Mutant M29 survives and is waived (`dv/mutants/waivers`); its waiver
  reason was written for the load path before this build's changes and has
  not been checked again. Mutants M02 and M09 were proved equivalent with eqy
  outside CI on earlier RTL, and the proofs have not been rerun.
- The permutation unit has no mutant rows yet, because its tests had not
  passed when this build was cut.
- The Murphi protocol models were written when `kill_i` acted directly and
  have not been run again since the kill was registered.
- The coverage and formal targets are not in CI yet.
- CI takes far longer than the 10-minute aim (the last run took 64
  minutes). `make elab` now runs beside the tests, but it still takes about
  20 minutes on an idle machine, most of it in the FSM and memory passes of
  the coarse synthesis, and building the top-level testbench takes about 20
  minutes, most of it compiling one generated C++ file at `-O0`.
- Design-review rows S4 and S6 and the segment cover point C1 have their
  tests written (`top/top mem_s4`, `mem_ordered`, `mem_resume`) but not run
  against the design, since the accesses are not built.
