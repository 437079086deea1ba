=================
Verification plan
=================

We verify Matera-VPU at the top level against one transaction-level reference
model, and give only the hardest units (``mvu_seq``, ``mvu_vrf``, the memory
units, ``mvu_fma``, ``mvu_fdiv`` and ``mvu_perm``) testbenches of their own. Expected values
always come from the model or from an independent implementation, never from
the RTL. Assertions are on in every run.

Reference model
===============

The reference model is written in SystemVerilog from the interface and
architecture documents by engineers who have not read the RTL. It executes
each accepted instruction on architectural state (32 vector registers, the
vector CSRs, memory) and gives the expected response, register writes and
memory contents. It implements the unordered reduction tree of the
architecture document exactly. Its FP arithmetic is its own bit-accurate
code, which is itself checked against softfloatpy vectors. Where the model
and the RTL disagree, the specification decides which one is fixed.

Testbench
=========

The top-level testbench surrounds ``mvu_top`` with models of the outside
world:

* a core that issues instructions with random gaps, applies random
  backpressure on responses, raises kills after trap responses and at random
  for interrupts, follows the kill protocol, and holds its own scalar
  accesses while ``idle_o`` is low;
* a TLB with 4 KiB and 2 MiB pages, injectable page and access faults,
  random latency from 1 cycle and random request backpressure;
* an AXI memory with random 20 to 200 cycle latency, backpressure on every
  channel, out-of-order read ids with interleaved beats, and injectable
  SLVERR and DECERR responses.

Every test runs with a cycle watchdog. A test is run as
``<binary> +test=<name> +seed=<n>`` and prints exactly one line,
``TEST PASSED`` or ``TEST FAILED: <reason>``. It ends with ``$finish`` when
it passes and ``$fatal`` when it fails.

Every flop and memory starts with a random value, not only the register
file and buffers. Testbenches are built with ``--x-assign unique
--x-initial unique`` and run with ``+verilator+rand+reset+2``, so anything
that relies on an initial value fails. A testbench starts with ``rst_ni``
released and drives it low one time step later (``#1``), so the asynchronous
reset sees a falling edge. Outputs checked during reset would otherwise
show random values.

Running the tests
=================

``make test`` runs every line of ``dv/tests.list``. A line reads
``<bench> <test> <seed>``, optionally followed by plusargs, where the bench
is a folder under ``dv`` (for example ``unit/issue`` or ``top/top``) holding
``tb_<name>.sv`` and the file list ``<name>.f``. ``@BUILD@`` in a line stands
for the build folder. The runner (``dv/run_tests.sh``) builds each bench
once with Verilator (``--main --exe --timing --assert``, the C++ compiled by
a make of its own through ccache), runs the lines in parallel with
``+test``, ``+seed``, ``+verilator+seed`` set to the same seed and
``+verilator+rand+reset+2``, and stops a run after 300 seconds of wall time
(``TIMEOUT``). A line passes when the binary exits with 0, prints ``TEST
PASSED`` and prints no ``TEST FAILED`` and no ``%Error``. The runner prints
the wall and CPU seconds of every build and every run, their sums per bench
and the CPU time of all builds and all runs.

A test that fails stays in the suite. Its line goes into
``dv/known_failures.txt`` as ``<bench> <test> <seed>`` followed by
``# <reason>``. A listed failure is reported as a known issue and does not
fail the run, and a listed test that passes is reported so that its line can
be removed. The run ends with the line ``N passed, N failed``, in which only
failures not listed count as failed, and ``make test`` fails when that count
is not zero.

Test times
----------

No line may take longer than 150 s of wall time on a loaded eight-core
machine, half the runner's limit. A test whose instruction or cycle count
grows past what it checks is shortened, and it must still reach the cover
points and coverage it reached before. Two tests were shortened this way.

``top/top random_mem`` draws a stream of 400 memory, ALU, ``vset`` and CSR
instructions per seed, where it drew 1,200, and ``+instructions=<n>`` sets
another count. Each seed still takes its two resets in the middle of
traffic. The eight seeds answer 519 to 555 instructions in 19,551 to 91,759
cycles, with 113 to 193 traps, 166 to 255
kills and 35 to 65 TLB faults each, where they ran 111,005 to 234,453
cycles. In the coverage build they took 5 to 22 s of CPU time, against 29
to 60 s. We compared the coverage data of every run of the list. The new
seeds miss five points that the old ones reached, the C1 property
``c1_seg8_resume_mid_register`` (reached by one old seed) and four line and
branch points of ``mvu_lsu_addr_elem`` (lines 158 to 184). ``top/top
mem_fault 1`` and ``top/top mem_resume 1`` reach all five, so the figures of
the list do not change. Every seed also passes at 300 instructions.

A random stream can end on a write of ``vstart``, and a whole-register store
counts ``vstart`` in bytes. The final register dump therefore clears
``vstart`` before its first ``vs8r.v``, because otherwise that store would
leave the low bytes of v0 out of the dump area and the compare would read
them as zero. Seed 4 at 300 instructions ends on ``csrwi vstart, 4`` and
failed this way before the clear was added.

``top/top perm_fred_nan 1`` runs each of its four NaN patterns in one rounding
mode, a different one per SEW, and its three zero patterns in all five. A NaN
result is the same in every rounding mode, while the sign of an exact zero
sum depends on it. It answers 1,138 instructions in 57,825 cycles, where it
answered 2,018 in 102,908, and took 19 s of CPU time in the coverage build
against 33 to 38 s. It reaches 2,449 coverage points as before, among them
the ``signed_zeros`` bins of ``cg_fredosum`` at all three SEWs, which no
other line fills.

Tests
=====

Every line of ``dv/tests.list`` runs one of the tests below on one seed, and
a test usually has a line per seed. A unit testbench compares every result
with its own model or the reference model, and the checkers of the formal
proofs are bound into the ``issue``, ``seq``, ``vrf`` and ``lsu`` benches.
``make lint`` runs ``dv/doc_check.py``, which fails when a test of the list
is missing from these tables, or when this plan or the design review names a
test or line that the list does not hold. A new seed of a listed test needs
no change here, and a new test joins the row of its group or gets a row of
its own.

Issue unit
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``unit/issue decode``
     - the legality table of ``gen_decode_cases.py``, written by hand from
       the specification and Spike's checks, with the trap or the uops and
       register groups of every case
   * - ``unit/issue widen_overlap``
     - every vd below v16 against every narrow source of ``vwadd.vv`` and
       ``vwadd.wv`` at every LMUL of e8
   * - ``unit/issue kill``, ``unit/issue kill_cycle``
     - kills with and without a commit pointer, and an issue in the kill
       cycle, which is discarded, or in the next one, which waits for kill
       done and decodes against the architectural CSRs
   * - ``unit/issue trap_hold``, ``unit/issue trap_behind``
     - an illegal instruction or a faulting load holds everything younger
       until kill done, and memory instructions behind a fault stay
       unanswered in the retire table
   * - ``unit/issue r5_vxsat``, ``unit/issue r7_kill_trap``,
       ``unit/issue s2_fault_after_kill``
     - design-review cases R5, R7 and S2
   * - ``unit/issue ff_trim``
     - a fault-only-first load trims vl, and decode waits for it
   * - ``unit/issue reset``
     - reset in mid traffic, then an issue right after it

Integer units
-------------

The ``ialu`` and ``imul`` benches drive their unit's dispatch, operand and
write ports with random backpressure and compare each write with a model of
their own.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``unit/ialu random``, ``unit/imul random``
     - random instructions at every SEW and LMUL
   * - ``unit/ialu stall``, ``unit/ialu dense``, ``unit/ialu stream``,
       ``unit/imul stall``, ``unit/imul dense``, ``unit/imul stream``
     - heavy backpressure, registers packed into 16 so hazards are dense,
       and a stream with every port always ready
   * - ``unit/ialu rate``, ``unit/imul rate``
     - a full-rate stream, against one group written per cycle with 5 %
       and 20 cycles to spare
   * - ``unit/ialu widen_scalar``
     - the widening scalar forms at every SEW and scalar sign
   * - ``unit/ialu fixed``, ``unit/ialu fixed_stall``,
       ``unit/ialu fixed_dense``
     - fixed-point instructions under every ``vxrm``, also with heavy
       backpressure and dense hazards
   * - ``unit/ialu write_last``, ``unit/imul write_last``
     - every group a slot writes ends with exactly one write marked last
   * - ``unit/ialu vl0_order``, ``unit/imul vl0_order``
     - empty instructions behind long ones complete in order, with the write
       port held back
   * - ``unit/ialu vl0_rate``
     - the rate test with half of the adds empty
   * - ``unit/imul divide``, ``unit/imul edge``
     - divide and remainder alone, and every form, on data that is mostly
       zero, all ones and the extreme signed values

FP units
--------

The FMA, FP divide and reduction adder benches read softfloatpy sets (see
`FP vectors`_) and check the value and flags of every element.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``unit/fma vectors``
     - the CI sample of every FMA operation, format and rounding mode, split
       over four lines
   * - ``unit/fma stall``, ``unit/fma backpressure``
     - a write port that is rarely ready, and backpressure on every port
   * - ``unit/fma vl0``, ``unit/fma vl0_order``
     - many vl 0 instructions, and empty instructions behind LMUL 8 work
       completing in order
   * - ``unit/fma write_last``
     - the last mark of every write under write backpressure, masks and
       vl 0
   * - ``unit/fma widen_subnormal``
     - the widening FP16 sets with a subnormal input (C4)
   * - ``unit/fma rate``
     - a stream of LMUL 8 multiply-adds, against one operand request per
       cycle with 2 % to spare
   * - ``unit/fdiv vectors``
     - the CI sample of every FP divide unit combination, and with no
       ``+vectors`` a few sets per combination made by the bench
   * - ``unit/fdiv stall``, ``unit/fdiv rate``
     - heavy backpressure, and at least 95 operand groups taken per 100
       cycles
   * - ``unit/fdiv write_last``, ``unit/fdiv vl0_order``
     - last marks, and empty instructions behind divides and square roots
       at the largest LMUL
   * - ``unit/perm_fadd vectors``, ``unit/perm_fadd gaps``,
       ``unit/perm_fadd reset``
     - the reduction adder's CI sample back to back, with issue gaps, and
       with a reset in mid stream

Permutation unit
----------------

``unit/perm`` takes its expected values from the reference model, and its
other checks are given under `FP vectors`_.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``unit/perm reduce``, ``unit/perm move``, ``unit/perm mask``,
       ``unit/perm scalar``
     - one engine at a time (reductions, slides and gathers, mask
       instructions, scalar moves), with its edge cases
   * - ``unit/perm compress``
     - directed ``vcompress`` cases
   * - ``unit/perm vl0``
     - half of the instructions with vl 0
   * - ``unit/perm random``, ``unit/perm stall``, ``unit/perm stream``
     - all engines with random, heavy and no backpressure

Memory units
------------

``unit/lsu`` runs ``mvu_lsu_addr`` and ``mvu_lsu_data`` with models of the
TLB, the AXI memory and the register file, and compares memory and register
contents with the reference model. ``unit/lsu/ring4`` runs the same tests
with the load rings cut to 4 runs and 2 permission ranges.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``unit/lsu random``, ``unit/lsu eew``, ``unit/lsu masked``,
       ``unit/lsu vstart``, ``unit/lsu mask_ls``, ``unit/lsu whole``
     - unit-stride accesses at random, at every EEW, masked, from
       ``vstart``, mask loads and stores, and whole-register forms
   * - ``unit/lsu ff``, ``unit/lsu page_fault``, ``unit/lsu misaligned``
     - fault-only-first trims (R8), page and access faults, and misaligned
       elements
   * - ``unit/lsu alias``, ``unit/lsu order``, ``unit/lsu drain``
     - two virtual pages of one frame (S5), a load and a store meeting
       behind loads that fill the reorder buffer (R3), and a load behind a
       completed store whose write response is slow
   * - ``unit/lsu bus_error``
     - SLVERR and DECERR with random interrupt clears
   * - ``unit/lsu flush``, ``unit/lsu flush_busy``
     - random kills, also while slow translations hold the commit pointer
       in its data phase (R6)
   * - ``unit/lsu reset``, ``unit/lsu reset_page``,
       ``unit/lsu reset_page0``
     - reset in mid traffic, and a first access after reset on the page of
       a stale translation entry or on virtual page 0
   * - ``unit/lsu bandwidth``, ``unit/lsu rate``
     - the copy kernel of R10, and one strided or indexed element request
       per cycle while the bus accepts
   * - ``unit/lsu bandwidth_frames``
     - the copy kernel of R10 on 4 KiB pages, with source and destination
       frames interleaved or scattered at random over the physical space,
       from a page-aligned base and from one inside the page (``bw_offset``).
       Each channel must reach 80 percent of 32 bytes per cycle over the
       middle 80 percent of its beats.
   * - ``unit/lsu order_frames``
     - stores to frames F + 4, F and F + 2 complete while their write
       responses take 300 cycles more. Loads of frame F + 1 and of other
       lines of frames F and F + 2 must read before the first response, and
       loads of the stored bytes only after the response of their store.
   * - ``unit/lsu modes_basic``, ``unit/lsu modes_fault``,
       ``unit/lsu modes_random``
     - one small access of each strided, indexed and segment kind, faults at
       chosen elements and fields, and all kinds mixed under kills,
       backpressure and faults
   * - ``unit/lsu strided``, ``unit/lsu indexed``, ``unit/lsu segment``
     - random accesses of one kind, indexed at every index EEW
   * - ``unit/lsu segment_beats``, ``unit/lsu segment_layout``
     - unit-stride segment accesses move one beat per line and write each
       group once, and their register layout at EMUL 2, resumed inside a
       group and across a page boundary inside a segment
   * - ``unit/lsu segment_first_burst``
     - unit-stride segment loads, stores and fault-only-first loads at every
       EEW raise their first AR or AW within 24 cycles of their first
       translation (64 when masked), also resumed and from just before a page
       end
   * - ``unit/lsu masked_skip``
     - masked strided, indexed and segment loads and stores whose first k
       elements are inactive (k = 0, 1, 31, 32, 64, 255 and vl - 1), also
       resumed, and ones with no active element. The first AR or AW must
       come within 48 cycles of acceptance (80 for unit-stride segment
       forms, which gather their first line), and an access with no active
       element must complete within 48 cycles.
   * - ``unit/lsu/ring4 random``, ``unit/lsu/ring4 ff``,
       ``unit/lsu/ring4 flush``, ``unit/lsu/ring4 flush_busy``,
       ``unit/lsu/ring4 drain``, ``unit/lsu/ring4 order``,
       ``unit/lsu/ring4 alias``, ``unit/lsu/ring4 reset``,
       ``unit/lsu/ring4 modes_fault``, ``unit/lsu/ring4 strided``,
       ``unit/lsu/ring4 indexed``, ``unit/lsu/ring4 segment``,
       ``unit/lsu/ring4 segment_layout``
     - the tests of the same names on the smaller rings

Register file
-------------

The tests of ``unit/vrf`` are described one by one in the bench's own notes
(``dv/unit/vrf/README.rst``).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``unit/vrf random``, ``unit/vrf spread``,
       ``unit/vrf narrow_mask``, ``unit/vrf backpressure``
     - random traffic on all nine requesters and six write ports, mostly
       spread sources, mostly narrow and mask writes, and full operand
       queues
   * - ``unit/vrf flush``, ``unit/vrf reset``
     - flushes cut at a slot age, and short resets in mid traffic
   * - ``unit/vrf conflict``, ``unit/vrf age``, ``unit/vrf latency``,
       ``unit/vrf stream``, ``unit/vrf stall``
     - bank conflicts and age order against hand-worked cycles, a read the
       cycle after a write, back-to-back requests, and held beats that must
       not block younger requesters
   * - ``unit/vrf pair``, ``unit/vrf kernel``, ``unit/vrf pairs_m4``,
       ``unit/vrf pairs_m2``, ``unit/vrf pairs_m1``
     - reads made ahead on a conflicting pair, and the FMA kernel's rate on
       every pairing of the conflict table
   * - ``unit/vrf copy_stale``, ``unit/vrf ahead``,
       ``unit/vrf flush_ahead``, ``unit/vrf stall_ahead``
     - a held entry made stale by a write, and reads made ahead under a
       busy bank, a flush and a held beat
   * - ``unit/vrf/vrf_macro random``, ``unit/vrf/vrf_macro latency``,
       ``unit/vrf/vrf_macro stream``
     - the same tests with the banks on the register-file macro model
   * - ``unit/vrf/ram ram``, ``unit/vrf/ram_macro ram``
     - the RAM wrapper at four sizes against its own model, on both bodies

Sequencer
---------

``unit/seq`` models the issue unit, the units, the memory units and the
register file around ``mvu_seq``, and checks its outputs against a model
of the slots and of the data order of every group.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``unit/seq random``, ``unit/seq random_kill``,
       ``unit/seq random_stress``, ``unit/seq random_dense``
     - random hazard streams, with faults and kills, with heavy
       backpressure, and with every port ready on few registers
   * - ``unit/seq reset_mid``
     - a reset in mid stream and an access right after it
   * - ``unit/seq r1_two_producers``, ``unit/seq r2_skip``,
       ``unit/seq r4_mask_war``, ``unit/seq r4_index_war``,
       ``unit/seq s3_mixed_lmul``, ``unit/seq s4_segment_order``,
       ``unit/seq r6_kill_moved``
     - design-review cases R1, R2, R4 (a and b), S3, S4 and R6
   * - ``unit/seq fault_hold``, ``unit/seq fault_release``
     - a faulted pre-pass holds every dispatch until its slot leaves, and a
       faulted load still writing below its fault holds nothing after the
       kill
   * - ``unit/seq forward_latency``
     - cycles from the last hazard clearing to the forward on a chain of
       in-order readers
   * - ``unit/seq vl0_free``
     - a slot with no active element behind a long divide of its unit holds
       no group, so a reader of its destination and writers of its sources
       and of v0 go ahead, while it still completes after the divide (V4)

Reference model self-tests
--------------------------

These benches hold no RTL.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``unit/ref vset``, ``unit/ref csr``, ``unit/ref legal``,
       ``unit/ref int``, ``unit/ref mask_tail``, ``unit/ref load``,
       ``unit/ref store``, ``unit/ref imul``, ``unit/ref fixed``,
       ``unit/ref fp``
     - the model's results against hand-worked values for ``vset*``, the
       CSRs, legality, integer, multiply and fixed-point arithmetic,
       undisturbed elements, unit-stride accesses with traps, and FP operand
       handling
   * - ``unit/ref spike``
     - the model alone against the Spike replay of each program, one per
       seed
   * - ``unit/ref/ref_fp sample``, ``unit/ref/ref_fp spike``
     - the model's FP arithmetic against the softfloatpy sample, and against
       the Spike replays of the FP, FP divide, multiply and fixed-point
       programs
   * - ``unit/ref/ref_perm tree``, ``unit/ref/ref_perm spike``
     - sums that are exact only in the reduction tree, empty and vl 0
       reductions, and the permutation program on Spike

Top level
---------

In every top-level test the core model compares each response with the
reference model, the port and commit checks run (see `Invariants`_), and
registers and memory are compared with the model at the test's check
points.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``top/top smoke``, ``top/top vset``, ``top/top csr``,
       ``top/top ialu``, ``top/top ldst``
     - a few adds, loads and stores, ``vset*`` over every SEW, LMUL and AVL
       edge, the vector CSRs through Zicsr, every integer ALU instruction at
       every SEW and LMUL, and every unit-stride form
   * - ``top/top ff``, ``top/top page_fault``, ``top/top misaligned``,
       ``top/top masked_misaligned``
     - fault-only-first trims, page faults at the first, a middle and the
       last element of both page sizes, access faults and misaligned
       elements, and masked loads from a misaligned base (C2, C13)
   * - ``top/top vl0``, ``top/top units_vl0``
     - vl 0 and ``vstart`` at or above vl under mask-undisturbed, for the
       ALU and unit-stride accesses, and for the multiply and fixed-point
       instructions (C5)
   * - ``top/top vmvnr_self``, ``top/top vmvnr_after_fault``
     - whole-register moves onto their own source, and behind masked
       accesses that fault
   * - ``top/top r1``, ``top/top r2``, ``top/top r3``, ``top/top r4``,
       ``top/top r5``, ``top/top r6``, ``top/top r7``, ``top/top s3``,
       ``top/top alias``, ``top/top scalar_order``
     - the design-review cases R1 to R7, S3, S5 and S1
   * - ``top/top vl0_order``, ``top/top vl0_order_fdiv``,
       ``top/top vl0_order_ialu``, ``top/top vl0_order_vstart``,
       ``top/top r1_fma``, ``top/top r2_fdiv``, ``top/top r4_fp``,
       ``top/top r7_fsqrt``
     - see `Ordering tests`_
   * - ``top/top war_v0``
     - a masked ``vsub.vv`` at LMUL 8 that reads v0 as its mask, in one
       shape also as vs2, waits on a slow source while a younger load
       writes v0 (V2)
   * - ``top/top war_wide``
     - ``.w`` forms at e16 and e32 whose wide vs2 and narrow vs1 are the
       same register, in the FMA, the ALU and the multiplier, while a
       younger instruction of another unit writes that register (V3)
   * - ``top/top random``, ``top/top random_fault``,
       ``top/top random_illegal``
     - random ALU, memory, ``vset`` and CSR streams, with page faults and
       interrupt kills, and with reserved encodings that must trap
   * - ``top/top random_units``, ``top/top random_units_fault``
     - the same with multiply, divide and fixed-point instructions
   * - ``top/top backpressure``, ``top/top axi_error``,
       ``top/top bus_error_irq``
     - heavy backpressure on every channel, random bus errors and
       interrupt clears, and the interrupt cases of C11 (see
       `Memory, kill and reset tests`_)
   * - ``top/top kill``, ``top/top kill_illegal``, ``top/top kill_cycle``,
       ``top/top kill_load``
     - kills with the queue empty and full, held responses and the trap
       hold, also with illegal encodings, the kill timing around a
       ``vset`` and its dependents, and a kill across a load's first
       ARVALID (C8)
   * - ``top/top reset``, ``top/top reset_response``
     - reset in mid traffic with an issue in the first cycle after it, and
       reset with a response held (C9)
   * - ``top/top imul``, ``top/top div_chain``, ``top/top fixed``
     - every multiply and divide form at every SEW and LMUL, a consumer and
       kills on a running divide, and fixed point in every rounding mode
   * - ``top/top fp_random``, ``top/top fp_vl0``,
       ``top/top fp_div_hazard``, ``top/top fp_wfma_subnormal``,
       ``top/top cover_configs``
     - random FP work mixed with the rest, FP vl 0 on signaling NaNs, a
       running divide meeting a consumer, a kill and an older trap, the
       widening FP16 subnormals of C4, and one instruction of every unit at
       every legal vtype
   * - ``top/top copy_bw``, ``top/top copy_bw_interleaved``,
       ``top/top copy_bw_scattered``, ``top/top fault_latency``,
       ``top/top chain_latency``, ``top/top perm_chain_latency``,
       ``top/top mem_rate``
     - the measured targets of copy bandwidth (R10) on rising, interleaved
       and randomly scattered page frames, trap latency (R11), chaining
       (R12) and strided and indexed request rate
   * - ``top/top fp_rate64``, ``top/top fp_rate32``,
       ``top/top fp_rate64_free``, ``top/top fp_rate32_free``,
       ``top/top fp_pairs64_m4``, ``top/top fp_pairs32_m4``,
       ``top/top fp_pairs64_m2``, ``top/top fp_pairs32_m2``
     - the FMA rate of the register-blocked kernel, with and without bank
       conflicts, and on every register pairing (see
       `FMA rate by register pairing`_)
   * - ``top/top spike``
     - the Spike programs (see `Spike comparison`_), one per seed
   * - ``top/top perm_red_smoke``, ``top/top perm_move_smoke``,
       ``top/top perm_mask_smoke``
     - a few instructions of each permutation engine
   * - ``top/top perm_red``, ``top/top perm_fred``,
       ``top/top perm_fred_nan``, ``top/top perm_fred_empty``
     - integer and FP reductions at every SEW and LMUL, the NaN and signed
       zero cases of C3, and the empty reductions of R9
   * - ``top/top perm_slide``, ``top/top perm_gather``,
       ``top/top perm_compress_full``, ``top/top perm_mask``,
       ``top/top perm_scalar``, ``top/top perm_vl0``
     - slides, gathers and ``vcompress`` (also one that ends on the last
       group of vd), the mask instructions, the scalar moves, and vl 0 and
       ``vstart`` for the unit
   * - ``top/top perm_chain``, ``top/top random_perm``
     - slides, reductions, gathers and ``vcompress`` behind producers still
       writing their sources, and random permutation work mixed with the
       rest
   * - ``top/top mem_strided``, ``top/top mem_indexed``,
       ``top/top mem_segment``
     - every stride kind at every EEW, every index EEW at every SEW, and
       segment accesses at nf 2 to 8 and every EEW
   * - ``top/top mem_fault``, ``top/top mem_resume``, ``top/top mem_ff``,
       ``top/top mem_ordered``, ``top/top mem_vl0``
     - faults at chosen elements and fields, then C1, C2, S6 and C5 (see
       `Memory, kill and reset tests`_)
   * - ``top/top mem_r3``, ``top/top mem_r4``, ``top/top mem_s4``,
       ``top/top mem_alias``
     - R3, R4, S4 and S5 with strided, indexed and segment accesses
   * - ``top/top random_mem``
     - random memory work of every kind, with faults, kills and two resets
       (see `Test times`_)
   * - ``top/top mem_kill``, ``top/top mem_kill_fault``,
       ``top/top mem_kill_progress``, ``top/top mem_irq_progress``
     - kills in long pre-passes (R6, S2), and the commit of long loads under
       repeated kills
   * - ``top/top mem_seg_kill``, ``top/top mem_kill_kinds_single``,
       ``top/top mem_kill_kinds_seg_unit``,
       ``top/top mem_kill_kinds_seg_strided``,
       ``top/top mem_kill_kinds_seg_indexed``,
       ``top/top mem_kill_masked_late``, ``top/top mem_kill_masked_none``
     - forward progress of every memory access kind under interrupt kills
       200 cycles apart, also of masked strided, indexed and segment
       accesses whose only active element is the last or that have none
   * - ``top/top mem_first_request_load``,
       ``top/top mem_first_request_store``
     - the time from acceptance to the first ARVALID or AWVALID of masked
       strided, indexed and segment accesses over k leading inactive
       elements, below
   * - ``top/top mem_sparse``
     - random strided, indexed and segment loads and stores under sparse
       masks, with mask words and index groups that hold no active element,
       unmapped or faulting pages under inactive elements only (never
       touched, never a trap) and faults at the first active element after a
       gap
   * - ``top/top mem_reset``, ``top/top mem_segment_beats``
     - resets in the middle of long accesses, and the beats of unit-stride
       segment accesses
   * - ``top/top seg_fault_kill``, ``top/top seg_fault_kill_sweep``
     - segment loads and stores that fault on a later page with younger
       memory instructions behind them, killed 0 to 4 cycles after the trap
       response and retried once the handler maps the page, also with every
       slot taken so that younger stores reuse the slots of older loads that
       have just retired

Invariants
==========

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Invariant
     - How it is checked
   * - No element group is read before its producer writes it.
     - An assertion in ``mvu_seq`` recomputes the RAW condition from the
       slot masks for every forwarded request. End to end, the model
       compares every register write. The ``seq`` proof shows it for every
       request (`Formal proofs`_).
   * - No instruction younger than an uncleared pre-pass writes
       architectural state.
     - Assertions flag a register write or an AXI write burst of a slot
       that is neither committed nor the commit pointer, or that is in the
       same cycle's ``flush_o``. After every kill the testbench compares
       registers and memory with the model, which has applied only the
       instructions that responded. The ``seq`` proof shows that no compute
       uop is dispatched or given a register write behind an open pre-pass.
       At the top level every load write and every store burst and beat is
       checked against the commit pointer (below).
   * - Every accepted instruction gets exactly one response, in order,
       unless a kill flushed it.
     - The core model keeps the accepted tags in a queue and matches each
       response against its head. At ``kill_done_o`` the rest of the queue
       counts as flushed. The watchdog catches a missing response. The
       ``retire`` proof shows the rule for the retire table.

Every top-level run binds ``tb_commit_checks`` into ``mvu_top`` to check the
memory side of the second invariant. It orders the memory slots by their
dispatch to ``mvu_lsu_addr`` and reads each slot's pre-pass state from
``slot_info``. A pre-pass is open until it clears, or after a fault until the
flush that follows. A load write on ``WP_LSD`` is checked when the register
file takes it, and AW and W in every cycle their valid is high. The moving
slot must have no older open slot and must not be in that cycle's flush, and
if its own pre-pass is open it must be the commit pointer and count as
committed. AW and W carry no slot, so the check follows the store runs into
``mvu_lsu_data`` and assigns bursts and beats in run order. After a fault or a
trim at element i, a slot may have moved at most (i x nf + nf - 1) x EEW / 8
bytes, where nf is 1 except for segment accesses. A load counts the distinct
register bytes it wrote and a store its W strobes. A slot that has moved must
not be flushed. The bind is left out of netlist builds. Mutant M65 keeps
``mvu_lsu_addr`` from dropping the instructions younger than a pre-pass fault,
and in ``top/top random_fault 3`` the check reports the AW of a younger store
behind the faulted slot.

Memory, kill and reset tests
============================

Most memory and kill cases are reached by the random tests, but the rules
with an exact boundary have directed top-level tests of their own. Each of
them compares registers and memory with the model after its accesses. The
tests that count bus requests run each access alone, so every request in
the window belongs to the access under test.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``top/mem_resume``
     - 8-field segment loads and stores, unit-stride, strided and indexed,
       started from a ``vstart`` inside a register (37 at EEW 8, 5 at EEW
       64, 3 at LMUL 1/2), and a load that faults at element 37 field 5 and
       is retried from ``vstart`` 37 once the handler has mapped the page
       (C1)
   * - ``top/mem_ff``
     - fault-only-first segment loads: a fault at element 0 traps whichever
       field faults, a fault at element 5 trims vl to 5, a fault at
       ``vstart`` 3 trims vl to 3, and a masked-off element 5 moves the trim
       to element 6 (C2)
   * - ``top/mem_ordered``
     - ordered indexed loads at index EEW 8 to 64, and a 3-field one, against
       a 20 to 200 cycle memory: no element read starts before the previous
       one has returned its data, and the reads follow element order. The
       unordered form must keep more than one read in flight (S6).
   * - ``top/vl0``, ``top/mem_vl0``
     - vl 0, and ``vstart`` equal to and above vl, under the
       mask-undisturbed policy: no trap, nothing written and ``vstart``
       cleared, for arithmetic and unit-stride accesses (``top/vl0``) and
       for every strided, indexed and segment form, with no TLB or AXI
       request (``top/mem_vl0``) (C5)
   * - ``top/mem_kill_progress``
     - the commit of long loads under kills, below
   * - ``top/mem_irq_progress``
     - a ``vloxei8.v`` of 512 elements on a 200-cycle memory under interrupt
       kills responds, and the longest ``kill_i`` to ``kill_done_o`` is printed
   * - ``top/kill_load``
     - ``kill_i`` swept across the first ARVALID of a ``vle64.v`` whose second
       page is slow or faulting
   * - ``top/mem_seg_kill``, ``top/mem_kill_kinds_single``,
       ``top/mem_kill_kinds_seg_unit``, ``top/mem_kill_kinds_seg_strided``,
       ``top/mem_kill_kinds_seg_indexed``, ``top/mem_kill_masked_late``,
       ``top/mem_kill_masked_none``
     - every access kind commits under interrupt kills, below
   * - ``top/mem_first_request_load``, ``top/mem_first_request_store``
     - leading inactive elements do not delay the first bus request, below
   * - ``top/mem_segment_beats``
     - the beats of unit-stride segment accesses, below
   * - ``top/reset_response``
     - reset while the core holds ``resp_ready_i`` low with a response
       offered, once behind compute work and once with reads and writes
       outstanding. For 16 cycles after the release, with nothing issued,
       the block must offer no response, raise no request or ``kill_done_o``
       and keep ``idle_o`` high, and ``issue_ready_o`` must be high from
       the second cycle. The lost instructions then run again (C9).
   * - ``top/bus_error_irq``
     - bus errors in consecutive cycles, on B alone (12 stores), on R alone
       (6 loads) and on both (8 and 6), each access 32 bytes in a line of
       its own. Every burst of a round gets an error response. The responses are held
       back until all bursts of the round are waiting, or until no new burst
       has come for 300 cycles, and are then released with no gaps. The core
       clears the interrupt in the cycle after it sees it high and every
       second cycle after that, so the second error meets the interrupt high
       and the third meets the clear. The interrupt level and
       ``bus_err_addr_o`` are checked every cycle against the interface
       rules, and a round fails unless both cases occur in it (C11).

A load counts as moved, and so committed, from the cycle in which its first
read burst is granted, the cycle before ``axi_ar_valid_o`` rises. With
``kill_i`` in cycle t a load whose first ARVALID rises in t + 1 or earlier
must respond before ``kill_done_o``, and a load that the kill flushes must
not have raised ARVALID at all. ``top/mem_kill_progress`` checks this at
every kill that meets one of eight long loads (``vloxei64``, ``vloxei16``,
``vloxei8``, ``vluxei64``, ``vluxei32``, ``vlse64``, a descending ``vlse32``
and ``vlsseg2e32``, each with 64 field elements, more than the translation
buffer holds). It kills each of them in the cycle after its first ARVALID,
sweeps a kill from three cycles before to three after the first ARVALID of a
``vle64.v`` whose second page translates 30 cycles late, and then runs the
loads twice while the core kills 150 to 400 cycles after every
``kill_done_o``.

Under those kills a load is flushed at most once, because its reissue makes
its first read request before the next kill can come. Its response must
therefore come within

   400 + 100 + 20 + 130 + n (L + 40)

cycles of its first acceptance, for the longest gap between kills, the
length of a kill with nothing older unanswered, the reissue after
``kill_done_o``, the time to the first read request, and n field elements
read one after the other, each in a round trip of at most the memory's
latency L (200 cycles) and 40 more. The test also fails when a first read
request takes more than 130 cycles after an issue, because the bound then
no longer follows from the rule.

The forward-progress tests run one access at a time with every ready high
and a 40-cycle memory. The core kills 200 cycles after it hands the access
over and again 200 cycles after every ``kill_done_o``, and presents the
flushed access again. An access whose first bus request needs only its first
page commits well before the first kill and then responds, so a case fails
once the access has been flushed four times. The core then stops killing,
so the access still completes and is compared with the model. A case also
fails when a flushed attempt had raised ARVALID or AWVALID, and when the
access run without kills responds within 200 cycles, because no kill would
then meet it.

``top/mem_seg_kill`` runs a ``vsseg2e8.v`` at e8, m4 (vl 256), a
``vlseg8e8.v`` at e8, m1 and a ``vlseg2e8ff.v`` at e8, m4, each 512 bytes on
one page with the TLB answering in the next cycle, so the pre-pass walks one
field element per cycle for about 512 cycles. The ``top/mem_kill_kinds_*``
tests cover unit-stride, fault-only-first, strided, ordered and unordered
indexed, whole-register and mask accesses (``_single``) and unit-stride,
fault-only-first, strided and indexed segments at NF 2 to 8
(``_seg_unit``, ``_seg_strided``, ``_seg_indexed``), at EEW 8, 16, 32 and
64, with masked forms whose first 8 elements are inactive and a few with a
non-zero ``vstart``. Each access starts on a page that translates at once
and puts its last eighth of elements on a page that the TLB answers 300
cycles late, so its pre-pass outlasts the kill gap, and a case fails unless
the last translation of the access run alone comes after 200 cycles. Indexed
accesses use distinct offsets in shuffled order with the first active element
on the fast page, and at most 64 elements and 128 field elements.

``top/mem_kill_masked_late`` (only the last mask bit set) and
``top/mem_kill_masked_none`` (no mask bit set) run the masked ``vlse8.v`` (stride 1), ``vluxei8.v`` (indices 0) and
``vlseg2e8.v`` and the stores ``vsse8.v``, ``vsuxei8.v`` and ``vsseg2e8.v``,
at e8 m8 (vl 512) and the segment forms at e8 m4 (vl 256). Every page is
mapped and the TLB answers in the next cycle. Each access runs alone and then under the kills above, and a case fails
when the access is flushed a second time, because its first bus request
needs only the translation of its first active element's page. These
accesses may respond before the first kill, so the rule that an access run
alone must outlast the kill gap does not apply to them.

``top/mem_first_request_load`` and ``top/mem_first_request_store`` run the
same six forms alone, without kills (the indexed ones with indices 0 and
with spread indices), for k = 0, 1, 31, 32, 64, 255 and vl - 1, once with
elements k on active and once with only element k active, and with no
element active. A first ARVALID or AWVALID may come at most vl / 32 + 16
cycles later than that of the same form with every element active, which
allows one cycle for each mask word the pre-pass reads. An access with no
active element may respond at most as much later than the masked
``vle8.v`` or ``vse8.v`` of the same vl.

A unit-stride segment access of vl segments of nf fields of EEW bits from
base b covers the bytes b to b + vl x nf x EEW / 8 - 1 and must move one
beat for each 32-byte line that holds any of them, in the AR beats of a
load and the AW and W beats of a store, with exactly one strobe bit per
byte. ``top/mem_segment_beats`` checks 52 accesses, loads and stores at nf 2
to 8 and every EEW, from bases on and off a line start, four of them across
a 4 KiB boundary.

Ordering tests
==============

Responses leave in program order whatever order the units finish in. An
instruction with nothing to do, such as one with vl 0, can finish in its
unit before older work. These tests put such an instruction behind a long
one, in another unit and in the same unit, and
then read the register that both name. Every response is compared with the
model as it arrives, fflags and vxsat included, and registers and memory are
compared after every round. A round also fails when the short instruction
was accepted only after the long one had responded, since it would then not
have had both in flight. The review cases R1, R2, R4 and R7 run here as the
review gives them, with the FP units.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``top/vl0_order``
     - ``vfdiv.vv v8, v16, v24`` at e64 LMUL 8 and vl 64, then
       ``vfadd.vv`` and ``vfmacc.vv`` on v8 with vl 0, one of them masked,
       then ``vse64.v v8`` and ``vadd.vv v16, v8, v24`` at vl 64, in six
       rounds, four of them with a ``vfmul.vv`` reading v8 first. The last
       group of the divide raises NV, DZ, OF, UF and NX, and elements 0 and
       1 would make the vl 0 instructions raise NV and OF if they computed
       anything, so their retires must carry no flag. In the last two
       rounds a kill comes 40 and 50 cycles after the vl 0 work is accepted,
       while the divide runs. The divide and the vl 0 instructions must
       respond, in order, before ``kill_done_o``, and registers and memory
       are compared after the kill (V1).
   * - ``top/vl0_order_fdiv``
     - the same with ``vfsqrt.v`` and ``vfdiv.vv`` at vl 0 in the FP divide
       unit behind the divide, and ``vfsgnjn.vv`` as that unit's reader of
       v8 (V1)
   * - ``top/vl0_order_ialu``
     - four or five LMUL 8 integer instructions, most of them on v8, whose
       head waits for a load on a 150 to 200 cycle memory, then ``vadd.vv``
       and ``vsadd.vv`` on v8 with vl 0, one of them masked, then the
       consumers. The ``vsadd.vv`` of the stream saturate, and the one with
       vl 0 must retire with vxsat 0. The last two of six rounds kill
       while the stream waits, as in ``top/vl0_order`` (V1).
   * - ``top/vl0_order_vstart``
     - behind the divide, masked and unmasked ``vle64.v v8`` and
       ``vse64.v v8`` at vl 4 with ``vstart`` 4, 9 and 31, and a masked
       ``vle64.v v8`` at vl 0, all on an unmapped page, so any access traps.
       Then a ``vfadd.vv`` with ``vstart`` 4 behind another divide must trap
       with illegal instruction after the divide has retired (V1).
   * - ``top/vl0_chain``
     - a long producer, an instruction with no active element in its unit,
       then ``vadd.vv v6, v4, v4`` and a writer of one of the empty
       instruction's registers at vl 16, each round run with and without the
       empty instruction. The producers are ``vfdiv.vv`` at e64 LMUL 8 (with
       ``vfsqrt.v v4, v2`` and a masked ``vfdiv.vv v4, v2, v2`` at vl 0) and
       a ``vle64.v`` at LMUL 8 on a 300-cycle memory (with ``vle64.v v4`` at
       vl 0 and ``vse64.v v4`` at ``vstart`` 20 and vl 16). From its
       acceptance, the first read of v4 and the first write of the watched
       register may come at most 3 cycles later than without the empty
       instruction, the chaining target, and behind the divide they must
       come before the divide responds (V4).
   * - ``top/r1_fma``
     - ``vfmacc.vf v8, f0, v16``, ``vfadd.vv v24, v8, v9``,
       ``vfmacc.vf v8, f1, v17`` and ``vse.v v8`` at LMUL 1 and SEW 64, 32
       and 16, half the rounds behind a slow load of v16 (R1)
   * - ``top/r2_fdiv``
     - ``vfdiv.vv v8`` at e64 LMUL 8, a write of v8 at vl 4 (``vadd.vi``
       unmasked and masked, ``vfadd.vv``, ``vfsgnj.vv``), then
       ``vse64.v v8`` at vl 64 (R2)
   * - ``top/r4_fp``
     - a masked ``vfadd.vv v8, v8, v16, v0.t`` at LMUL 8 and SEW 64, 32 and
       16 behind a slow load of v16, then ``vmflt.vf v0``, which must not
       write v0 before the ``vfadd.vv`` has read its last mask bits (R4)
   * - ``top/r7_fsqrt``
     - a ``vfsqrt.v`` at e64 LMUL 8, then a ``vle64.v`` that faults at
       element 4, with a kill 0 to 400 cycles after the faulting TLB response
       and within 2 cycles of the trap response. The test fails when the
       trap response comes less than 420 cycles after the fault (R7).

Write-after-read tests
======================

A register group is released for a younger writer at its reader's last read
of it, so a release that comes one read too early lets the writer change a
group that the reader still needs. These tests put a long reader at LMUL 8
(or the widest LMUL its form allows) behind a slow producer, so that it
stalls between its steps, and a younger writer of one of its source groups
right behind it in another unit. The producer divides one of the reader's
sources or its destination by one, with ``vfdiv.vf`` or, when the reader is
in the FP divide unit, with ``vdivu.vx``, and writes one group every 32 to
35 cycles. A divide or square root as the reader needs no producer. The
writer inverts the target with ``vxor.vi`` by -1 in the ALU, or negates it
with ``vmul.vx`` by -1 when the reader is in the ALU. An index table is
first kept small and aligned by a ``vand.vx`` and is then moved by 8 with
``vadd.vi``. Each case is one round that ends with a compare of every
register and of memory with the model. A round also fails when the reader
traps, because it would then test nothing, and when the writer was accepted
only after the reader had responded. ``+war_case=<n>`` runs case n of a test
alone.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Cases
   * - ``top/war_units``
     - vs1, vs2, the accumulator, v0 as the mask and v0 as a source and the
       mask in the ALU, the multiply unit, the FMA and the FP divide unit,
       carry and merge through v0, widening and narrowing forms whose
       source group is read by two steps, ``vzext``, ``vsext``,
       ``vmv<nr>r.v``, and vl ending inside a register
   * - ``top/war_perm``
     - vs1 and the mask of integer and FP reductions, slides up and down
       by 3, 5, 9 and 37 elements, ``vrgather`` and ``vrgatherei16`` on
       their source and index (also an index read by four steps, and an
       index inside the source), ``vcompress``, mask logic, ``viota``,
       ``vid``, ``vmsbf`` and ``vcpop``
   * - ``top/war_mem``
     - store data of unit-stride, strided, whole-register, mask and segment
       stores, the mask of masked loads and stores, and the index of indexed
       loads and stores, also an index read by eight steps and an index
       inside the store data, stored before or after the last index read
   * - ``top/war_overlap``
     - a group that two operands of one instruction read at different
       steps: ``vwadd.wv``, ``vnsrl.wv``, ``vnclipu.wv`` and ``vfwadd.wv``
       with vs1 inside vs2, and ``vredsum.vs``, ``vwredsumu.vs`` and
       ``vfwredusum.vs`` with vs1 in the last register of vs2. It is a
       known failure of this build. ``vfredosum.vs`` in the same shape
       passes in ``top/war_perm``.
   * - ``top/war_v0_sources``
     - v0 as vs1 and the mask, as vs2 of reductions, slides and gathers
       and the mask, as the index of a gather, and as store data, index and
       mask at once

Spike comparison
================

Whole programs are written by the team in assembly and kept in
``dv/tests/cases/``. They are built with ``riscv64-unknown-elf-gcc`` (Debian
package gcc-riscv64-unknown-elf) and run on Spike with
``--isa=rv64gcv_zvfh_zvl512b --log-commits`` (Spike's own VLEN is 128, so
Zvl512b is added to match ours). The testbench replays the program's
vector instructions and vector CSR accesses from the log, taking rs1 and rs2
from the scalar register values the log implies, with memory preloaded from
the program image and an identity-mapped TLB. Every vector register write and
every change of ``vl``, ``vtype``, ``vstart``, ``vxsat``, ``vxrm`` and
``fflags`` is compared with the log. Spike adds unordered FP sums in element
order, so the programs use ``vfredusum`` and ``vfwredusum`` only on data whose
sum is exact in any order. Logs are produced at run time and never
committed.

FP vectors
==========

FP results are checked against softfloatpy. The generator
(``dv/ref/gen_fp_vectors.py``) draws operand sets per operation, format and
rounding mode and computes the expected result and flags with softfloatpy.
Each FP operand is drawn with probability 0.4 from subnormals, zeros,
infinities, NaNs and values near overflow and underflow. Acceptance asks for
at least 30 % of the sets to hold such a value, and the arithmetic
operations have well over that. The generator covers add, subtract,
multiply, the four signs of the fused multiply-add, divide and square root in
FP16, FP32 and FP64, the widening add, subtract, multiply and multiply-add
from FP16 and FP32, the six compares, min and max, sign injection and
classify, and conversions between the FP formats and to and from the integer
widths of the V conversions (8 to 64 bits), in all five rounding modes where
the operation rounds. The estimates ``vfrec7`` and ``vfrsqrt7`` are not in
softfloat, so the model's estimates are checked against Spike instead
(``unit/ref/ref_fp spike 2``). softfloatpy has no round-to-odd, so the expected ``vfncvt.rod``
result is the round-towards-zero result with the inexact flag ORed into its
least significant bit, unless it is an infinity or NaN.

In CI, ``make test`` first generates 2,000 sets per operation, format and
rounding mode (seed 1) into the build folder, and the FP sample test
(``unit/ref/ref_fp sample``) checks the reference model's own FP arithmetic
against them. Every mismatch in value or flags is printed. The vectors are
generated at test time and never written to the repository.

The unit testbenches of ``mvu_fma`` and ``mvu_fdiv`` have generators of
their own (``dv/unit/fma/gen_fma_vectors.py``,
``dv/unit/fdiv/gen_fdiv_vectors.py``), which reuse the operand drawing above
and write the same line format to standard output. Each testbench checks the
value and the flags of every element on its own, not only the OR that the
completion carries. ``make test`` generates a fixed-seed sample for each
(2,000 sets per FMA operation, format and rounding mode, 100 per FP divide
combination), and the ``unit/fma`` and ``unit/fdiv`` lines run it.

The FP adder of the reduction engine has its own testbench
(``dv/unit/perm_fadd``) with a generator of the same kind. It covers add, min
and max at FP16, FP32 and FP64 and the exact widening from FP16 and FP32, in
every rounding mode, with 2,000 sets per combination in CI. The reduction
order itself is checked at the top level against the reference model, whose
tree is checked by hand-worked sums (``unit/ref/ref_perm tree``).

The testbench of ``mvu_perm`` (``dv/unit/perm``) stands in for the sequencer
and the register file and takes its expected values from the reference model
run on the same instruction stream. Besides results and completion scalars,
it fails on a read outside the slot's groups, a write to a group that no
request named as destination, ``last`` on a gather or compress read, a
reduction or slide-up reading vs2 out of group order, and completions out of
program order. It builds in about a minute, so the unit's mutants run
against it.

The testbenches of ``mvu_ialu``, ``mvu_imul``, ``mvu_fma`` and ``mvu_fdiv``
fail on a completion that leaves ahead of an older instruction of the unit.
Their ``vl0_order`` tests follow each long instruction with one to three
instructions that have no active element. The long instructions are divides
at LMUL 8 in ``unit/imul``, operations on eight destination registers in
``unit/fma``, and divides and square roots at the largest LMUL in
``unit/fdiv``. The write port is held back in ``unit/ialu``, ``unit/imul``
and ``unit/fma``. ``unit/ialu vl0_rate`` repeats the rate test with half of
the adds empty, against the same bound on cycles per group written.

The acceptance run is ``make fpvec`` (``dv/fpvec.sh``), outside CI. Every
line of ``dv/unit/*/fpvec.list`` names a testbench, an operation, a format
and a rounding mode. The script builds each testbench once,
pipes its generator through a FIFO into it, ``FPVEC_COUNT`` sets per line
(one million by default), sharded over the cores, and prints a line per
combination and a total. It fails on any mismatch, a run that does not
finish, a missing tool or an unparsed line.

Mutants
=======

Mutant testing puts one-line faults into the RTL and checks that the test
named for each fault catches it. The flow is in ``dv/mutants``:

* ``draw.sh <unit> <count> "<bench> <test> <seed>"`` draws lines of the
  unit's RTL with ``shuf`` from a fixed random source, half of them control
  logic and half data path, leaving out comments, declarations, assertions,
  port connections and lines already drawn. It appends one row per mutant
  to the table ``dv/mutants/mutants.tsv``: id, file, line, kind, old text,
  new text and the test.
* ``mutate.py`` makes the new text by applying the first operator of its
  fixed list that fits the line (for example ``==`` to ``!=``, ``&&`` to
  ``||``, ``+`` to ``-``, a dropped negation or an inverted constant bit).
* ``run.sh`` takes the mutants of the units listed in
  ``dv/mutants/ci_units``, applies each to its own copy of ``rtl`` and
  ``dv``, builds the named testbench and runs the test. The mutant is killed when the test fails.
  A mutant's build is mostly compile time, so it compiles at -O0. A mutant
  whose test reads an FP vector sample (``+vectors=``) goes through all of
  it, so its bench compiles as the test runner's do, the design at -O1 and
  the test coroutines at -O0. At -O0 the FMA mutants ran past the
  300-second limit on a loaded machine.

A mutant that does not build, runs into the 300-second wall-clock limit or
whose line no longer holds the old text is not killed, and neither is a
survivor unless it is waived in ``dv/mutants/waivers`` with a reason (at
most two). The run ends with ``mutants: K killed of N, B not killed or not
run`` and fails when B is not zero. The table is committed before any run.
A row leaves it only when it does not build or its line is gone, and later
draws only add rows. A unit joins ``ci_units`` in the landing where its own
tests first pass.

The table holds 56 mutants, each run against one line of the test list.
Its numbers run to M68 with gaps, because M12, M17, M21, M23, M24, M26 to
M29, M36, M41 and M56 left it when their lines were gone. M42 survives its test
and is waived, and M02 and M09 are proved equivalent (below). M65 and M67
are the only mutants that run against top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - Mutants
     - Files
   * - ``unit/issue decode 1``
     - M01, M02, M03, M04, M68
     - ``mvu_issue_decode.sv``, ``mvu_issue_optable.sv``,
       ``mvu_issue_resolve.sv``
   * - ``unit/issue trap_hold 2``
     - M05
     - ``mvu_issue_retire.sv``
   * - ``unit/issue kill 2``
     - M06
     - ``mvu_issue.sv``
   * - ``unit/seq random 1``
     - M07, M08, M09, M66
     - ``mvu_seq_sb.sv``, ``mvu_seq.sv``
   * - ``unit/seq random_kill 1``
     - M10, M11
     - ``mvu_seq.sv``
   * - ``unit/vrf random 1``
     - M13, M14, M15, M16
     - ``mvu_vrf_write_arb.sv``, ``mvu_vrf_collect.sv``, ``mvu_vrf.sv``
   * - ``unit/vrf copy_stale 1``
     - M60
     - ``mvu_vrf_collect.sv``
   * - ``unit/ialu random 1``
     - M18, M19
     - ``mvu_ialu.sv``
   * - ``unit/ialu widen_scalar 1``
     - M20
     - ``mvu_ialu.sv``
   * - ``unit/imul random 1``
     - M35, M37, M38
     - ``mvu_imul.sv``, ``mvu_imul_tree.sv``
   * - ``unit/fma vectors 1``
     - M39, M40, M42
     - ``mvu_fma_core.sv``, ``mvu_fma_front.sv``
   * - ``unit/fdiv vectors 1``
     - M31, M32, M34
     - ``mvu_fdiv_elem.sv``, ``mvu_fdiv.sv``
   * - ``unit/fdiv write_last 1``
     - M33
     - ``mvu_fdiv.sv``
   * - ``unit/perm reduce 1``
     - M43, M44, M45, M46
     - ``mvu_perm_red_beat.sv``, ``mvu_perm_red_acc.sv``,
       ``mvu_perm_red.sv``
   * - ``unit/perm move 1``
     - M47, M48, M49, M50
     - ``mvu_perm_move_gather.sv``, ``mvu_perm_move.sv``,
       ``mvu_perm_move_step.sv``
   * - ``unit/perm mask 1``
     - M51, M52, M53, M54
     - ``mvu_perm_mask.sv``, ``mvu_perm_mask_step.sv``
   * - ``unit/lsu random 1``
     - M22
     - ``mvu_lsu_addr.sv``
   * - ``unit/lsu reset_page0 1``
     - M25
     - ``mvu_lsu_addr_walk.sv``
   * - ``unit/lsu modes_basic 1``
     - M55
     - ``mvu_lsu_addr_elem.sv``
   * - ``unit/lsu flush_busy 1``
     - M30, M57, M58, M59
     - ``mvu_lsu_store.sv``, ``mvu_lsu_store_beat.sv``,
       ``mvu_lsu_load_read.sv``
   * - ``unit/lsu segment 1``
     - M61
     - ``mvu_lsu_load_merge.sv``
   * - ``unit/lsu segment_layout 1``
     - M62, M63, M64
     - ``mvu_lsu_load_merge.sv``, ``mvu_lsu_addr_send.sv``
   * - ``top/top random_fault 3``
     - M65
     - ``mvu_lsu_addr.sv``
   * - ``top/top war_wide 1``
     - M67
     - ``mvu_issue_resolve.sv``

Equivalence proofs
------------------

A survivor whose fault changes nothing the design can show is proved
equivalent with eqy instead of waived. ``dv/mutants/equivalent`` names each
such mutant with its eqy script and the reason, and ``run.sh`` accepts a
survivor listed there. ``dv/mutants/proofs/prove.sh <id>`` reruns a proof
outside CI. It applies the mutant to a copy of its file as ``run.sh`` does,
also at a line that moved, and runs eqy with a depth-2 induction on every
partition. A partition that fails or stays undecided leaves the mutant not
proved.

.. list-table::
   :header-rows: 1
   :widths: 8 30 22 40

   * - Mutant
     - Line
     - Partitions
     - Result
   * - M02
     - ``mvu_issue_decode.sv`` 257 (drawn at 261)
     - 996
     - equivalent, about 4 minutes of wall time on one job
   * - M09
     - ``mvu_seq_sb.sv`` 192 (drawn at 181)
     - 34
     - equivalent, about 6 minutes of wall time on one job

Formal proofs
=============

``make formal`` (``dv/formal/run.sh``) runs SymbiYosys on the blocks whose
ordering rules are easiest to get wrong and hardest to reach in simulation.
Each checker keeps a small model of what the block owes, built from the
block's ports, and compares it with the block every cycle. A proof harness
leaves every input free except for the rules the checker assumes of the
block's surroundings. The same checkers are bound into the unit testbenches
(``unit/issue``, ``unit/seq``, ``unit/vrf``, ``unit/lsu``), where the
assumptions become assertions as well, so a testbench that breaks one of
them fails.

The sby front end reads no implication, so the properties are immediate
assertions on the present cycle over checker state. Proofs use k-induction
on SMT (``smtbmc bitwuzla``) or PDR (``abc pdr``). Both give an unbounded
proof, and the depth below is the induction depth. The data paths of the
memory unit (``lsu_load`` and ``lsu_store``) are checked by bounded model
checking instead, which shows that no trace of up to the stated number of
cycles from reset breaks a claim. It says nothing about longer traces, so
for these two the depth is part of the result. Every proof has a cover
task, a bounded search that must reach a few named events (a kill that cuts
the retire table, a read held back by an older write), so a proof whose
assumptions rule out all traffic fails. A task that ends without a verdict,
including one stopped by the 600-second limit (1,800 seconds for the
segment tasks of ``lsu_load``), fails. Tasks at the shipped
size of a block that is proved smaller by default take several minutes each,
so they run only with ``make formal FORMAL_FULL=1`` and are listed as skipped
otherwise. On two cores of a machine loaded well past its core count,
``make formal`` took 489 seconds for its 19 tasks, of which the bounded
memory checks ``lsu_load:bmc`` and ``lsu_store:bmc`` took 316 and 352
seconds and their cover tasks 65 and 18. The four ``seq`` tasks took 8 to 14
seconds each. ``make formal FORMAL_FULL=1`` took 1,111 seconds for its 23
tasks, as long as ``lsu_load:bmc_seg_full`` alone, and the full-size
``seq:state_full`` and ``seq:claims_full`` took 120 and 167 seconds.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - Proof
     - What is shown
     - Size
     - Engine, depth
   * - ``fifo``
     - ``mvu_fifo`` against a reference queue: every pushed item pops once,
       in order, with the right count, valid and ready, and a flush empties
       it.
     - depth 3 and 4, 2-bit items
     - PDR
   * - ``retire``
     - ``mvu_issue_retire`` against a queue of the entries owed a response:
       the head responds exactly when its slot is ready and no trap blocks,
       with the head's tag, a vector head retires its own slot, and a kill
       cuts the queue behind the commit pointer's entry (behind the head
       after a trap response).
     - full (16 entries)
     - k-induction, 1
   * - ``seq``
     - ``mvu_seq`` against a slot model. No request is passed to the
       register file while an older slot may still write a group it reads
       (including its mask group), or while an older slot may still write or
       read its destination group. A passed request stays passed until taken
       or flushed. No compute uop is dispatched and no compute request with
       a destination is passed while an older memory slot's pre-pass is
       open or faulted. Every accepted uop is offered to its own unit
       with its slot and fields, in acceptance order, and taken exactly
       once. A refused offer stays unchanged until it is taken. A kill
       drops exactly the buffered uops of flushed slots, and the spared
       ones are offered again after the flush cycle. Nothing is offered in
       the flush cycle, no memory uop while a pre-pass fault is open and
       no compute uop behind an open pre-pass. The model's invariants are
       proved first (``state``), and the claims are then proved with those
       invariants assumed (``claims``).
     - 4 slots and 16 groups, and the shipped 8 slots and 64 groups with
       ``FORMAL_FULL=1``
     - k-induction, 1
   * - ``vrf_arb``
     - Operand and write arbiters of ``mvu_vrf``: at most one read and one
       write per bank and cycle, every grant of a bank served by that read,
       no bank idle while a request bids for it, no winner beaten by another
       bidder, a bid that no other bidder beats granted in the cycle it
       is made, and the oldest bid of a bank granted in that cycle unless it
       yields to a bid that does not.
     - full
     - k-induction, 1
   * - ``lsu_read``
     - Read ids and reorder buffer of the load path
       (``mvu_lsu_load_read``) against a model of the bursts in flight. A
       burst is issued only on a free id and into room, its AR length is the
       length it reserved, every read beat is written to the buffer in the
       next cycle, in the next slot of its own burst and with that burst's
       load entry, no slot is written twice, and every reserved slot is
       owed to exactly one burst until it is written.
     - 4 ids, 8 buffer slots, bursts of up to 4 beats
     - k-induction, 1
   * - ``lsu_load``
     - ``mvu_lsu_load`` with its read side and merge stage, followed through
       one watched register byte. The run that covers it is picked at
       intake, and memory reads zero except at the address that run names
       for it. A plain run puts its bytes on consecutive register bytes. A
       unit-stride segment run spreads its field elements over the register
       groups of its fields, so the checker finds the byte from its field,
       segment and lane. The byte reaches exactly one register write of that
       run's load, carrying the memory byte, never before its run is taken,
       before the load completes and ahead of every write of a younger load.
       If the load is masked and the byte's element is off, no write enables
       it. A write enables a byte only when a run of its load covers it, and
       every register write is a full-group write of a live load that has
       made its first move, never of a flushed load and never in its flush
       cycle. An R beat with SLVERR or DECERR raises the error output in its
       transfer cycle, and in the next cycle the error address is the
       address of that beat's AR.
     - 4 ids, 4 buffer slots, 2 runs, bursts of up to 2 beats, runs of up
       to 64 bytes in 8 KiB. With ``FORMAL_FULL=1``, segment runs alone
       with 2 ids, 2 buffer slots and runs of up to 32 bytes.
     - bounded, 10 (``bmc``), which holds a whole load (step 9), and 14
       (``bmc_seg_full``), which holds a whole segment load (step 13)
   * - ``lsu_store``
     - ``mvu_lsu_store`` with its beat stage, followed through one watched
       memory byte that exactly one run covers. The register file returns
       zero except at the register byte that run names, found for a segment
       run as on the load side. The byte leaves in exactly one W beat, with
       its strobe and that register byte, only while its store is live and
       has made its first move, and before the store completes. If the store
       is masked and the byte's element is off, no beat sets its strobe. Its
       AW has gone out by the time the first burst of any younger store is
       granted. Every AW uses id 0 with size 5, INCR and no 4 KiB crossing,
       and stays unchanged until taken, and at most 16 bursts are
       unanswered. Each W beat belongs to a burst already sent or to the one
       presented on AW, with ``last`` on its final beat. A B response with
       SLVERR or DECERR raises the error output in its transfer cycle, with
       the address of the oldest unanswered burst.
     - 2 runs, 2 issue entries, bursts of up to 2 beats, runs of up to 64
       bytes in 8 KiB
     - bounded, 7, which holds a whole store (step 5)

The memory checks are shallow, and each depth is chosen so that one whole
instruction fits. A plain load taken in the first cycle after reset makes
its first register write at step 9. The ``lsu_load`` cover task finds the
watched byte written and its load completing at step 9, and a younger load
writing behind it at step 10, so the depth of 10 holds one whole load and
little more. A segment load is four cycles slower, because its elements go
through the field buffer one a cycle before its groups leave. Its first
group is written at step 12 and it completes at step 13, so ``bmc`` sees
segment runs taken, asked for and read, but never written. The segment
tasks take segment runs alone at depth 14, where ``cover_seg_full`` finds a
watched segment byte written at step 12 and its load completing at step 13.
On a machine loaded well past its core count ``bmc_seg_full`` took 1,214
seconds (587 of CPU) and ``cover_seg_full`` 355 seconds (134 of CPU), so
the formal runner gives these two three times the limit. A store's
first W beat leaves at step 5, and the ``lsu_store`` cover task finds a
younger store's first burst at step 3 and the watched byte sent and its
store completing at step 5, so the depth of 7 holds one whole store of one
beat.

Deeper checks did not finish in time. Step 10 of the plain load check ran
for four and a half minutes and step 7 of the store check for six without
an answer. We think the cause is that the watched byte's lane and the
rotation of each run are both free.

The ``seq`` checker follows the dispatch buffer with a queue of the uops
that have been accepted and not yet taken, oldest first. A uop joins the
queue when ``mvu_issue`` hands it over and leaves it when its unit takes it,
or in the flush cycle when its slot is in ``flush_o``. The queue holds two
uops, as the buffer does, and a uop accepted into a full queue fails
``AcceptedIntoRoom``, because it would be lost. The head must be offered to
its own unit with its own slot and fields in every cycle except the flush
cycle and, for a memory uop, the cycles with an open pre-pass fault. A
dropped uop stays in the queue, so its head is then not offered or is
offered with another payload. A duplicated uop is offered again after it
has left the queue, which ``OfferOfHead`` and ``TakenOnce`` refuse. The
harness lets a unit complete only a uop it has taken, because otherwise a
slot could be freed and given to a new uop while its old one still waits
in the buffer. The invariants tie the queue to the offer and skid registers
of ``mvu_seq``, while the claims name only its ports and the model. The ``cover_buffer`` task reaches a full buffer, a take and an accept
in one cycle, a buffered uop flushed, a spared one offered again after its
flush and a memory uop held by an open fault, all by step 4. Mutant M66
drops the uop that arrives while the offer is refused. On a copy with M66
the induction of ``seq:state`` fails on ``BufferCount``, and a bounded run
of that task to depth 8 fails it at step 4. The mutant runner runs tests
only, and in ``unit/seq random 1`` the same checker, bound into the
testbench, stops M66 at ``BufferCount``.

The arbiters grant the oldest slot first, with a yielding requester behind
every other and the lower requester index on a tie. We prove two bounds. The
absolute one covers the oldest bid of a bank, taken by slot age alone. It is
granted in the cycle it is made (a bound of zero cycles) whenever it does
not yield, or every bid of the bank yields. Every write is of this kind,
since writes never yield. For every other bid only a relative bound holds.
A bid that nobody beats is granted in the cycle it is made, and in every
cycle a bid waits the bank serves a bid that beats it. A bid thus waits at
most as many cycles as the bank has reads or writes of bids that beat it.

The arbiters alone give no absolute bound for any other bid. A younger bid
waits as long as older bids keep coming, and how many an older instruction
makes depends on its length and its unit, which the arbiter proofs leave
free. A yielding bid gives way to every bid that does not yield, and a
younger requester can bid on the bank in every cycle. How long the
collector takes for a whole request is not proved.

The assumptions are the block's interface rules, among them: pushes into the
retire table only into room and never in the kill cycle, each slot in at
most one table entry, operand requests only from live slots of the
requester's own unit and held until taken, reports only for live slots,
completions only of uops their unit has taken, and slot ages that form a
strict order. Writes of the memory units are not gated
by ``mvu_seq``, so the pre-pass rule for loads is left to ``mvu_lsu_data``
and the top-level checks. The read-side proof assumes that the R channel
returns beats only of bursts it was sent, with ``last`` on the final beat,
and that the drain takes only written slots.

The two memory harnesses take their runs as ``mvu_lsu_addr`` gives them. A
first run opens an instruction on a slot that is free, the other runs
continue the open one, and a run is held until taken unless its instruction
is flushed. A run of no bytes is the last of its instruction. Runs have at
most 64 bytes, lie in the lowest 8 KiB and stay within the register group
they name, and at most one run of an instruction covers the watched register
byte (one run in the whole trace covers the watched memory byte of a store).
The runs of an instruction agree on the mask, the element width and whether
they are segment runs, and every run into one register group names the same
register, so each byte has one element index. A segment run holds whole
field elements inside its fields' register groups, with the register layout
of its instruction. It starts at field 0 of a segment or where the previous
run of its instruction stopped, and skips only whole segments, as
``mvu_lsu_addr`` ends its runs at a page, after 16 lines and before an
inactive segment. ``mvu_seq`` flushes only slots that have not moved, and
``mvu_lsu_data`` grants a move only when asked and never in the flush
cycle. The register file returns permissions and store data in
request order, holds at most three permissions or two store operands per
requester and never takes a request in its slot's flush cycle. Its mask
bits are free, except that the watched element's bit is fixed for the
trace. The memory answers only bursts it was sent, R beats in burst order
per id with ``last`` on the final one, and any response on R and B. The
load side sees no stores and the store side no loads.

So the proofs leave out the ordering between loads and stores, and W beats
that come before their AW is presented. AXI allows such beats and the store
checker fails on them, but this design never sends one. They also say
nothing beyond their depth, and in CI nothing about the register writes of
segment loads. The ``unit/lsu`` testbench binds both checkers with the
watched byte switched off, so there the rules above and the claims on
slots, moves, bursts, responses and errors are checked, and the data is
left to the testbench's own comparison with the reference model.

Make targets
============

.. list-table::
   :header-rows: 1
   :widths: 15 60 25

   * - Target
     - What it runs
     - When
   * - ``lint``
     - Verilator ``-Wall`` and slang on the shipped build, every waiver with
       a reason, and ``dv/doc_check.py`` on the tests named in the documents
       (see `Tests`_)
     - CI
   * - ``test``
     - every line of ``dv/tests.list`` (unit and top-level tests on fixed
       seeds, with backpressure, errors, kills and reset under traffic, the
       measured targets and the FP sample)
     - CI, through ``coverage``
   * - ``elab``
     - Yosys reads the whole design and checks for latches, combinational
       loops, undriven and multiply driven nets
     - CI, beside ``coverage`` and ``mutants``
   * - ``model``
     - Murphi models of the kill and commit protocol, checked with rumur
     - outside CI
   * - ``coverage``
     - the test list built with coverage, line and branch coverage (90 %)
       and the cover points below
     - CI, in place of ``test``
   * - ``formal``
     - SymbiYosys proofs of ordering, nothing lost or duplicated and
       progress (``dv/formal``, see `Formal proofs`_)
     - CI
   * - ``mutants``
     - the one-line RTL faults of ``dv/mutants/mutants.tsv``, each run
       against the test that should catch it (``dv/mutants/run.sh``)
     - CI, unit by unit
   * - ``fpvec``
     - the full softfloatpy run through the FMA, FP divide and reduction
       adder testbenches, sharded over the cores
     - outside CI
   * - ``synth``
     - synthesis and timing of the full-size design, or of one unit alone
       (``make synth-<unit>``), with cells per unit and its largest parts
     - outside CI
   * - ``pnr``
     - OpenROAD flow on ASAP7 of every unit, whole or by the modules it is
       built from, from one config and SDC, then ``pnr-table``
     - outside CI
   * - ``netlist-test``
     - ``top/top smoke 1`` in Verilator on the netlist of ``make synth``
       (see `Netlist tests`_)
     - outside CI
   * - ``netlist-reset``
     - the same netlist leaves reset from unknown state in Icarus with every
       control output known
     - outside CI

CI time
=======

``make check`` runs its five checks under one make jobserver with a job
slot per core (``CHECK_JOBS``, ``nproc`` by default). The test, mutant and
formal runners give make every bench build, test run, mutant and proof as a
job of that jobserver, and a bench's C++ is compiled by a make of its own
that joins it. No more jobs run than there are slots, so on two cores a
test takes about its CPU time and the checks do not push each other's runs
into the 300-second limit.

The longest chain of the run is the top-level bench of the coverage run,
its build and then its 175 test lines, so the schedule is built around it.

* The mutants keep to one slot until every bench of the coverage run is
  built (``make check`` points ``MUTANTS_AFTER`` at the flag that the test
  runner sets then). On that slot they run one at a time, and afterwards
  they spread over every slot. The mutant of the top-level bench goes
  first, then those whose test reads an FP vector sample, because their
  benches compile the design at ``-O1``, and then the rest in table order.
  A mutant's CPU time from the last run in the same build folder orders it
  instead, when there is one.
* The test runner starts the top-level bench's build first, with as many
  verilation threads as there are slots, and the other builds beside it.
  The runs follow, longest first by their CPU times in the last run in the
  same folder (``times.txt`` beside the logs), or else in
  ``dv/test_times.txt``, which is that file from a ``make check`` run. A
  line found in neither goes after them. In CI the folder is new, so the
  committed file orders the runs there.
* The design compiles at ``-O1`` in the test runner and in those mutant
  builds. One file of the top-level coverage bench holds a single
  sequential function of the move engine's compaction stage with 2,459
  coverage counters, and gcc's tree-PRE pass spent 409 s of its 446-s
  compile at ``-O2`` on it. At ``-O1`` it compiles in 6 s, and the whole
  bench compiles in 350 s of CPU instead of about 1,000 s. The runs are
  no slower. ``top/top random_mem 8`` took 24.0 s of CPU at ``-O1`` and
  26.7 s at ``-O2``, run side by side, and the top-level lines took
  1,039 s of CPU in the eight-core run below against 1,046 s at ``-O2``
  in the six-core run.

We measured the earlier schedule from the log and the file times of the
six-core run in the table below, with times counted from the start of
``make check``. The top-level bench took 1,903 s to build for 1,141 s of
CPU. Its verilation ended at 150 s, and the file above was done at
1,778 s. From 450 s to 1,800 s two to five mutants ran beside that build,
and the test runner got no slot for its other builds. Its last 14 unit
benches were built between 2,226 s and 2,576 s, and the runs of the
top-level bench started at 1,921 s. The columns below count the jobs that
were running, averaged over each window.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Time (s)
     - Bench builds
     - Test runs
     - Mutants
     - Formal, elab, lint
     - Jobs
     - Cores busy
   * - 0 to 450
     - 1.6 to 2.9
     - 0
     - 0.9 to 1.3
     - 2.0 to 3.2
     - 5.1 to 6.0
     - 2.9 to 4.1
   * - 450 to 1,800
     - 1.0
     - 0 to 0.4
     - 2.1 to 4.6
     - 0 to 1.0
     - 4.1 to 5.6
     - 1.6 to 2.5
   * - 1,800 to 2,250
     - 0 to 0.8
     - 1.4 to 5.2
     - 0.1 to 2.7
     - 0
     - 4.9 to 5.7
     - 3.0 to 3.9
   * - 2,250 to 2,576
     - 0.2 to 2.5
     - 0 to 1.0
     - 0
     - 0
     - 0.2 to 3.5
     - 0.4 to 4.0

The busy cores are the CPU seconds of each job spread over its wall time.
That run shared the machine with other work, so from 450 s to 1,800 s its
jobs got about half a core each.

Each check prints its wall time and the CPU time of all its processes. The
test runner prints both for every build and run, and the mutant runner for
every mutant.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - Wall time
     - CPU time
     - Verdict
   * - ``.ci/run`` on a clean clone of this build's start, 8 cores under a
       load of 20 to 27
     - 2,859 s
     - 5,909 s
     - failed, nine test runs and three FMA mutants past the 300-second
       limit
   * - ``.ci/run`` on a clean clone of this build before coverage counted
       from reset, pinned to cores 0 and 1 with every other process kept
       off them
     - 3,554 s
     - 6,077 s
     - passed
   * - ``.ci/run`` on a clean clone of this build's RTL, pinned to cores 2
       to 7 while the run above held cores 0 and 1
     - 2,587 s
     - 7,108 s
     - passed
   * - ``make check`` on a clean clone with the schedule above and an
       empty HOME, 8 cores, niced, beside a synthesis, a layout, other
       bench builds, test runs and proofs (load average 16 to 25)
     - 4,406 s
     - 6,548 s
     - failed, two formal BMC tasks past the 600-second limit, the other
       four checks passed
   * - ``make check`` on a clean clone of the same schedule with the test
       times committed and an empty HOME, 8 cores, niced, beside a layout
       and a synthesis (load average 12)
     - 1,557 s
     - 6,253 s
     - passed
   * - ``.ci/run`` on a clean clone of this build's final RTL with an
       empty HOME, 8 cores, beside a layout and a netlist build
     - 1,533 s
     - 6,648 s
     - passed
   * - the same on a later commit that changed documents and the wrapper
       of an equivalence proof only, 8 cores with no other work
     - 928 s
     - 6,265 s
     - passed
   * - ``.ci/run`` on a clean clone of this build's RTL with an empty
       HOME, pinned to cores 0 and 1 while a whole-design synthesis, the
       long runs and the netlist tests were held on cores 2 to 7
     - 3,488 s
     - 6,932 s
     - passed
   * - the same on 8 cores with no other work
     - 1,310 s
     - 9,260 s
     - passed
   * - the same on the final commit of this build, which changed only the
       map type of the sparse-mask test, 8 cores with no other work
     - 1,154 s
     - 8,552 s
     - passed
   * - ``.ci/run`` on a clean clone of the layout build, whose RTL changes
       only the mask engine, on a later machine at 2.0 GHz (the runs above
       were at 2.6 GHz), 8 cores with no other work
     - 1,738 s
     - 12,788 s
     - passed

The checks of the first eight-core run took these wall and CPU times.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Check
     - Wall time
     - CPU time
     - Verdict
   * - ``make coverage``
     - 4,267 s
     - 3,108 s
     - passed, 410 of 410 lines
   * - ``make mutants``
     - 4,001 s
     - 2,662 s
     - passed, 51 of 54 killed, the other three waived or proved
   * - ``make elab``
     - 2,157 s
     - 365 s
     - passed
   * - ``make formal``
     - 908 s
     - 272 s
     - failed, ``lsu_load:bmc`` and ``lsu_store:bmc`` without a verdict
   * - ``make lint``
     - 754 s
     - 108 s
     - passed

The top-level bench built in 2,063 s for 506 s of CPU, and the 17 unit
benches took 1,142 s of CPU together. The run held all eight slots nearly
all the time (eight running jobs in 377 of 416 samples taken every 10 s),
but the machine had 19 runnable processes on average, so the run got 1.5
cores. That is why the two BMC tasks, which took 92 s and 119 s in the
six-core run, reached the limit. No test line took more than 127 s
(``top/top mem_segment 1``, 41 s of CPU). The runs of that measurement
were ordered by bench, because ``dv/test_times.txt`` was written from it.

In the second eight-core run the machine had 12 runnable processes on
average, and the checks took 1,529 s and 2,990 s of CPU (coverage), 1,508 s
and 2,433 s (mutants), 662 s and 343 s (elab), 304 s and 362 s (formal)
and 184 s and 91 s (lint). The top-level bench built in 679 s for 471 s of
CPU, and all benches were built 733 s after the start. The longest line,
``top/top spike 10``, took 175 s for 76 s of CPU, past the 150 s that a
line may take on a loaded machine. It replays a Spike program of 368
instructions over 318,672 cycles, and the program has to be shortened.

On two cores one slot holds the coverage builds and the other the mutants
until the builds are done, and then every job shares both, so the slots
stay busy and the wall time is about half the CPU time. Pinned to two cores,
this build's run took 3,488 s: coverage 3,101 s, mutants 1,997 s, elab
310 s, formal 362 s and lint 76 s. On eight cores the final run took
1,154 s: coverage 792 s, mutants 1,122 s, elab 358 s, formal 218 s and lint
105 s, and its longest line was ``top/top spike 10`` at 76 s of CPU.

The layout build's run on the slower machine took 1,738 s on eight cores:
coverage 1,106 s, mutants 1,647 s, elab 399 s, formal 256 s and lint 120 s.
It was not run pinned to two cores. With its 12,788 s of CPU it would take
about 107 minutes there even with both slots busy throughout, past the
100-minute target.

The first eight-core run of this build took 1,310 s and 2,939 s of CPU in
its test runs, against 1,916 s in the final one, with the same cycles. The
sparse-mask test looked up bit-valued sets in a test-coroutine file, which
the runner compiles at -O0, and the linker kept that file's unoptimized copy
of the map lookup that the memory model's state compare also uses. The
pinned run was on that commit. The test's sets now hold int values.

Elaboration checks
==================

``make elab`` reads the whole design with the front end of the synthesis flow
and fails on a latch, a combinational loop, an undriven bit or a multiply
driven bit. slang names latches first. Yosys then looks for bits that
read_slang fills with an x constant, and runs ``check`` three times: on the
RTL as written (after ``proc``), after the coarse passes that decide which
cell drives a net (``opt`` and ``memory -nomap``, whose ``memory_dff`` once
stripped a driver), and on the flattened design, which adds loops across
module boundaries and input ports that no instance connects. The other coarse
passes of ``synth`` (``fsm``, ``wreduce``, ``peepopt``, ``alumacc``,
``share`` and two more rounds of ``opt``) rewrite logic inside a module and
are left out.

read_slang makes one module per instance, about 7,900 for this design, and
all but 200 of them are levels of the recursive leading-zero counters.
``memory_dff`` sets up a cell index of the whole design for every module it
visits, so it took 512 s of a 19-minute run. It is now given only the modules
that hold a RAM read port, which does the same work on those modules in under
a second. ``fsm_opt`` has the same cost, one more reason it is left out.

The other memory passes and the ``opt_clean`` runs between them are given
only the modules that hold a memory, because ``opt`` leaves every other
module clean and the memory passes change no other module. The set is taken
again after ``memory_bmux2rom``, which can make a ROM in any module. The
undriven-bit check works on a copy pushed with ``design -push-copy`` and
drops it with ``design -pop``, instead of loading a saved copy back. In a
profile of the run before these changes (403 s of wall time on a shared
machine, 234 s of CPU time), the restricted passes took 79 s and loading the
copy back 18 s.

Each class of fault was planted once in a copy of the RTL outside the
repository and run through ``make elab``, on the RTL of an earlier build
(``dispatch_allowed`` has since left ``mvu_seq``). The design as committed passed and
every planted copy failed where the table says. The times are wall times on a
shared machine while other builds ran, so they vary by a third or more. The
clean run spent 311 s of CPU time in Yosys, against 775 s before
``memory_dff`` was restricted, so it needs about five minutes of one core.

.. list-table::
   :header-rows: 1
   :widths: 16 44 28 12

   * - Class
     - Planted fault
     - Failed at
     - Wall time
   * - none
     - the RTL as committed
     - passes
     - 721 s
   * - latch
     - ``default: scalar = '0;`` emptied in ``mvu_issue_decode``
     - slang, latch inferred for ``scalar``
     - 1 s
   * - undriven bit
     - the assignment of the 8-bit ``merge_tag`` in ``mvu_lsu_load_merge``
       removed
     - the x-constant selection, naming ``merge_tag``
     - 106 s
   * - loop
     - ``dispatch_allowed`` of ``mvu_seq`` also gated by ``disp_ready_o``
     - ``check`` after ``proc``, a logic loop in ``mvu_seq`` through
       ``dispatch_allowed`` and ``disp_ready_o``
     - 189 s
   * - multiply driven bit
     - ``lsu_data_idle`` in ``mvu_top`` made a wire and also assigned from
       ``seq_mem_idle``
     - ``check`` after ``proc``, two drivers of ``lsu_data_idle``
     - 133 s
   * - undriven input port
     - the ``bus_err_clear_i`` connection of ``u_lsu_data`` removed
     - ``check`` on the flattened design, ``bus_err_clear_i`` of
       ``u_lsu_data`` used but not driven
     - 728 s

Netlist tests
=============

Two targets run the netlist that ``make synth`` writes for ``mvu_top``.
``make netlist-test`` builds the top-level testbench on it with Verilator and
runs ``top/top smoke 1``. ``make netlist-reset`` starts it from unknown state
in Icarus with every input unknown, holds reset for 16 cycles, then drives the
inputs to zero and releases reset. Every valid and ready output,
``kill_done_o``, ``bus_err_irq_o`` and ``idle_o`` must be at its reset value
from the second cycle of reset on, and these outputs and ``resp_o`` must have no unknown bit in
the 16 cycles after it.

Both read the cells from functional models that ``syn/cell_models.py`` writes
from the ASAP7 Liberty files synthesis maps to (RVT, slow corner). We don't
use the PDK's Verilog models, because their flops go through timing-check
nets and UDPs that neither simulator evaluates the way the Liberty does. The
register-file macro has its own model in ``syn/models``.

Icarus takes the cells as modules. Verilator does not, because its module
inlining takes time that grows with the square of the cell instances in one
module (see the table below), and the whole design holds about 800,000 cells.
The script therefore writes the netlist again with every cell replaced by its
function in place, as one assignment per output and one ``always`` block per
flop. Tie cells on a flop's set or clear are folded, so a reset flop reads
``always @(posedge clk_i or negedge rst_ni)``. The generated C++ is compiled
at ``-O0``, since the test runs for a few hundred cycles only.

The two forms were measured on the netlist of ``mvu_fma`` alone, flattened to
one module of 152,737 cells, by building it without a testbench on two cores
of a shared machine. The C++ levels differ as listed, so the front end is the
fair comparison.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Form
     - Verilator front end
     - C++ build
     - Peak memory
   * - cells as modules, ``-O1``
     - 302 s, of which 159 s inlining
     - 370 s
     - 2.5 GB
   * - cells in place, ``-O0``
     - 133 s
     - 131 s
     - 1.3 GB

Both targets pass on the netlist of the previous build's whole-design run
(823,627 cells with the register-file macros), whose RTL differs from this
build's only in the mask engine of ``mvu_perm``. They were not run again on
this build's netlist.
``make netlist-test`` wrote the netlist with its cells in place in 18 s,
built the testbench on it in Verilator in 841 s at a peak of 6.7 GB, and
``top/top smoke 1`` passed on it in 5 s. ``make netlist-reset`` built it in
Icarus in 67 s at a peak of 9.6 GB and ran in 66 s, and all 12 control
outputs, ``resp_o`` included, were known after reset. Verilator reports
``UNOPTFLAT`` on the output vector of the decoder and a few nets that feed
it, because it orders a vector as one signal. Elaboration finds no
combinational loop in the RTL.

With ``NETLIST_UNIT=<unit>`` both targets take the netlist of
``make synth-<unit>`` instead. ``netlist-test`` then runs it in place of that
unit inside the RTL of the rest of the design, through a wrapper that keeps
the RTL ports and streams each unpacked array port to the flat netlist port,
which holds element 0 in its top bits. ``NETLIST_TEST`` picks another
top-level test, for a unit that ``smoke`` does not reach. ``netlist-reset``
checks the unit alone, on those of the outputs above that it has and on every
other ``*_valid_o`` and ``*_ready_o`` output, which must be known after
reset. A unit with none of them fails.

Two units were run this way on the previous build. The netlist of ``mvu_issue``
(32,904 cells) passes ``top/top smoke 1`` and the reset test on six
outputs. The netlist of ``mvu_fma`` (152,755 cells) passes
``top/top fp_random 1``, 12,363 cycles and 744 responses, after a build of
384 s at a peak of 1.8 GB, and the reset test on five outputs. To see that
the test can fail, the ``mvu_issue`` netlist was run once with the set and
clear of the flop that holds bit 0 of the issue queue's count swapped, so it
leaves reset at one. ``smoke`` then fails in cycle 9 with a response out of
order.

Coverage
========

``make coverage`` measures line and branch coverage of the RTL over the
tests of ``dv/tests.list`` and checks that every cover point was reached.
It generates the same FP samples and Spike logs as ``make test`` and then
runs ``dv/coverage.py``, which hands the list to the test runner with
Verilator's ``--coverage-line``, ``--coverage-user`` and ``-fno-split``
added to every bench build. Each test run writes its own data file. The
runner gives the same verdicts as in ``make test``, known failures
included, so CI runs ``make coverage`` in place of ``make test`` and the
list runs once. ``make check`` starts the mutants after it even when a
coverage figure is missed, and fails at the end. ``COV_LIST`` names another list, and
``dv/coverage.py --report-only`` reads the data of the last run again.

A cover point or unit figure that misses its target and has no fix yet is
listed in ``dv/known_failures.txt`` as ``coverage <point>`` (or
``coverage <unit>``) with its reason. The report prints it as a known issue
and it does not fail the target, and a listed miss that is met again is
noted, as the test runner does for tests. A listed point or unit that is not
in the data at all fails, because a run that never built it cannot show
that it is still missed. This happens with a ``COV_LIST`` that leaves out the
bench holding the point.

Only ``rtl/*.sv`` is counted for lines and branches. The testbench code is
built without line coverage, which keeps the top-level bench small, but its
cover properties and covergroups are kept. A run that fails or times out
writes no data, so what only that test reaches is missing from the figures.

Counting
--------

Counting starts when the first reset of a run has ended. Every flop starts
with a random value, so a point reached before then shows only what random
state can do. Each bench holds ``tb_coverage_reset``
(``dv/tb_coverage_reset.sv``), which watches the bench's ``rst_n`` and, at
the first rising clock edge after its first rise, clears every counter of
the run through ``zero()`` of Verilator's coverage context. That takes in
lines, branches, cover properties and covergroup bins. A rise at time 0
comes from the random initial value and is skipped. We clear at the clock
edge and not at the release itself, because Verilator counts the cover
properties of a clock edge after the processes that the edge wakes, so a
property of the release edge would still count its sampled reset values.
The points reached between the release and that edge are lost, which is
at most one cycle of each run.

Since counting starts after the first reset, a reset arm (``if (!rst_ni)``)
is counted only when a test resets again later in its run, as
``top/top mem_reset``, ``unit/issue reset``, ``unit/vrf reset`` and
``unit/perm_fadd reset`` do. The RAM wrapper
bench has no reset, so its hook is released at the first clock edge and
counting starts at the second, the first at which the RAMs sample inputs
that the bench has driven. The reference-model benches hold no RTL and
write no points, so they have no hook.

The hook has one cover property and one covergroup bin of its own, both hit
at every clock edge up to the release and at none after it. They are left
out of the cover point figures. Instead the report reads them in every data
file that holds points, and fails a run whose file lacks either (its bench
has no hook) or holds a count of either (the counters were not cleared).
The clear is a line of C++ that needs Verilator's coverage runtime, which
only a coverage build compiles in, so it is built only when
``MVU_COVERAGE`` is defined. ``dv/coverage.py`` defines it for every bench.

Points counted at time 0
------------------------

Verilator splits an always block whose statements do not depend on one
another into several blocks, so that it can order them apart. A coverage
counter is an impure statement to this pass, so all counters of the block
end up in one new block, together with the ``if`` and ``case`` statements
that hold some of them. When the original block has no ``if`` or ``case``
left after its loops are unrolled, the new block reads no signal, and
Verilator runs a combinational block that reads no signal once at time 0,
as it would run an initial block. Its counters then count only in the
time-0 evaluation, and the reset clear drops them although the original
block runs whenever its inputs change. Both blocks of ``mvu_vrf_age_arb``
lost their points this way. Over the test list, 105 points of the RTL were
affected, 32 of them in ``mvu_vrf`` and 6 in ``mvu_seq``, and they held
``mvu_vrf`` at 75.1 % and ``mvu_seq`` at 85.7 % of lines.

The coverage build passes ``-fno-split`` to Verilator, which turns this
pass off and keeps every always block whole. The counters of a block then
run whenever the block does. The option changes only how Verilator groups
statements for evaluation, not what the RTL computes, and the tests give
the same verdicts. Its cost is small. The top-level bench compiled in
about the same CPU time as before (about 1,000 s) and ran ``top/top random
1`` in 5.9 s of CPU time against 7.1 s. The ``unit/vrf`` bench took 247 s of
CPU time to build against 112 s, and ran ``random 2`` in 1.1 s against
2.9 s.

To catch the problem in any form, the report also reads the generated C++
of every bench of the run. It finds the functions of Verilator's evaluation
phases and follows the calls between functions. A point of the RTL whose
counters are incremented only from the static, initial and settle phases is
counted only at time 0, while code reached from a phase of the cycle loop or
from a coroutine runs later as well. The report prints how many points of
the RTL are counted only at time 0, and each such point that no exclusion
takes fails the run, since its figure would read 0 whatever the tests do.
So does a point with an increment in a function that no phase calls. A point
in code that runs after reset but that no test reaches is an ordinary miss
and stays in the figures. We checked both cases on a copy of
``mvu_vrf_age_arb`` with two added loops, run in ``unit/vrf random 1``. The
arm of an ``if (!rst_ni)`` inside the first loop read 0 and counted as a
missed branch and line, while the check found no point counted at time 0 in
it. The second loop assigned constants and read no signal, and the check
reported its two points as counted only at time 0 and failed the run.

Note that Verilator evaluates a combinational block whenever the logic
that drives its inputs is evaluated, not only when an input changes. In an
earlier version of the copy, a loop that assigned ``!rst_ni`` kept counting
after reset, although ``rst_ni`` no longer changed. The block point of an ``always_comb`` without branches therefore
shows that its module was evaluated, and little more.

With ``-fno-split``, four points are still counted only at time 0, because
their code runs only then. Two are in ``rows_after`` of ``mvu_imul_tree``,
which runs at elaboration and in an initial parameter check. The other two
are the genvar start values of the ``g_pass`` loops of ``mvu_imul_tree``
and ``mvu_fma_csa``, which Verilator 5.052 files as line points and
increments only at time 0. All four are excluded with their reasons (see
`Exclusions`_).

The data files are merged with ``verilator_coverage``, which also writes
annotated copies of the sources with missed points to ``coverage/annotated``
in the build folder. The points of every instance of a module are added up,
so a line counts as reached when any instance reached it.

* A branch is an arm of an ``if``, an ``else if`` chain or a ``case``, or
  one side of a ``?:``.
* A line is covered when a point spanning it was reached. An arm that is
  never taken leaves its own lines uncovered, while a ``?:`` alternative
  that never occurs shows only in the branch figure.

Verilator puts no point on a continuous assignment without ``?:``, so such
lines are not measured, and code in a generate branch that no instance
elaborates is not seen at all.

Files count towards their unit by name. ``mvu_lsu_load*`` and
``mvu_lsu_store*`` belong to ``mvu_lsu_data``, every other
``mvu_<unit>_*`` file to its unit, and the rest (``mvu_top``, ``mvu_fifo``,
``mvu_ram_1r1w``, ``mvu_lzc``, ``mvu_pkg``) to the shared modules. The
target is 90 % of lines and 90 % of branches for each unit, for the shared
modules and for the whole block. The report prints these figures, the files
below 90 % and every cover point not reached. It fails when

* a figure misses 90 %, or a unit has no data,
* a cover point was not reached, or an illegal bin was hit,
* a test fails that is not a known failure, or a test passed without
  writing data,
* a data file lacks the reset hook's points or holds a count of them,
* a point of the RTL is counted only at time 0, or the coverage counters in
  a bench's C++ cannot be read,
* a listed miss is not in the data,
* a line of the exclusion file cannot be parsed or matches no point.

Cover points are read from the merged data file, because
``get_coverage()`` of a Verilator covergroup returns 0. Every
``cover property`` of the RTL and the testbenches counts, and so does every
bin of a covergroup, the bins of a cross included. Ignore and default bins
are no goal. Verilator does not write ``option.at_least`` into the data, so
a bin counts as reached after one hit. New points join without a change to
the script.

Exclusions
----------

Every exclusion is a line of ``dv/coverage_exclude.txt`` with a file
pattern, the point kinds it applies to, a piece of text and the reason. A
point is left out when it spans a line holding the text. A text that opens
a function, an ```ifndef`` block or a labelled block (``begin : g_align``)
takes in all of it, and functions and labelled blocks named this way are
also left uninstrumented at build time. The report gives for each line how
many points it removed and how many of them were reached, or how many source
lines it left uninstrumented.

We exclude code that cannot run in the built design, such as a ``default``
arm that the encoding leaves unreachable, functions evaluated only at
elaboration and the checking code under ```ifndef SYNTHESIS``. Unreachable
means unreachable once reset has been applied. The ``default`` arm of the
write arbiter's placement (``mvu_vrf_write_arb``) is reached by the random
state before the first reset in ``top/top ialu 2`` and ``ldst 2``, which is
not counted, and the report shows it with no reached point. One rule
covers a gap of the tool: Verilator 5.052 counts an arm after its last
statement, so an arm that ends in ``return`` never counts, even when it
runs. The small helpers of the FMA core that place the element sections
are called only with constant element numbers. Instrumented, their
thousands of inlined copies could not be folded and the FMA testbench ran
about five times slower, so they are left out at build time. The same holds
for the per-bit shift blocks of the FMA core (``g_align`` and ``g_norm``).
Their few points fold into one for all copies and every FMA operation
reaches them, but their counters made the FMA testbench about four times
slower.

The ``g_pass`` loops of ``mvu_imul_tree`` and ``mvu_fma_csa`` and the
function ``rows_after`` of ``mvu_imul_tree`` are excluded because their
points are counted only at time 0 (see `Points counted at time 0`_).

Code that no test happens to reach is never excluded. It stays in the
figures until a test reaches it.

Cover points
============

.. list-table::
   :header-rows: 1
   :widths: 10 55 35

   * - ID
     - What
     - Where checked
   * - C1
     - An 8-field segment load resumes from a ``vstart`` in the middle of a
       register.
     - ``top/mem_resume``
   * - C2
     - A fault-only-first load faults at element 0 (trap) and at element 5
       (vl 5, no trap), and at element ``vstart`` = 3.
     - ``lsu/ff``, ``top/ff``, ``top/mem_ff``
   * - C3
     - Ordered reductions over NaN payloads and signed zeros, at every FP
       SEW, and with no active element.
     - ``perm`` unit tests, ``top/perm_fred``, ``top/perm_fred_nan``,
       ``top/perm_fred_empty``
   * - C4
     - Widening FP16 FMA with subnormal inputs and results, in every
       rounding mode.
     - ``fma/widen_subnormal``, ``top/fp_wfma_subnormal``, ``make fpvec``
   * - C5
     - Masked instructions with vma = 0 and vl 0, and masked loads and
       stores with ``vstart`` equal to and above vl. Nothing is written or
       accessed, and ``vstart`` is cleared.
     - ``top/vl0``, ``top/mem_vl0``, ``top/units_vl0``, ``top/fp_vl0``,
       ``top/perm_vl0``
   * - C6
     - Each failing case of the design review (R1 to R14, S1 to S6, V1 and
       V2) occurs.
     - the test named in the design review table
   * - C7
     - Two requests for the same bank in one cycle, for each bank, and
       streamed operands of a conflicting pair at LMUL 2 and 4.
     - ``mvu_vrf`` cover properties, top (``fp_pairs64_m4``,
       ``fp_pairs32_m4``, ``fp_pairs64_m2``, ``fp_pairs32_m2``)
   * - C8
     - A kill with the issue queue empty and full, during decode hold after
       a trap, with a pre-pass waiting for the TLB, with the pointer
       instruction moved, during a data phase, with a response held by
       backpressure, between fault detection and its trap response, and
       with TLB responses still owed.
     - ``issue/kill``, ``seq/random_kill``, ``lsu/flush``, ``top/kill``,
       ``top/kill_cycle``, ``top/mem_kill``, ``top/mem_kill_fault``,
       ``top/mem_kill_progress``
   * - C9
     - Reset with AXI reads and writes and TLB requests outstanding and a
       response held, then an issue in the first cycle after reset.
     - ``top/reset``, ``top/mem_reset``, ``top/reset_response``
   * - C10
     - 32 reads, 16 writes and 4 TLB requests outstanding, the issue queue
       full, a burst ending at a 4 KiB boundary and an access over a 2 MiB
       page.
     - ``mvu_lsu_data`` cover properties, top
   * - C11
     - R and B errors, an error while the interrupt is high, and a clear in
       the cycle of a new error.
     - ``top/axi_error``, ``top/bus_error_irq``
   * - C12
     - Every unsupported ``vtype`` case of ``vset*``, reserved ``frm`` on an
       FP instruction, and an arithmetic instruction with ``vstart`` not
       zero.
     - ``issue`` tests, Spike programs
   * - C13
     - A page or access fault at the first, a middle and the last element,
       at a 4 KiB and a 2 MiB page boundary, and a masked access whose first
       active element faults.
     - ``lsu/page_fault``, ``top/page_fault``, ``top/mem_fault``

At the top level the cover points are counted by ``tb_top_cover``, which is
bound into the top-level testbench and sees only the testbench's own traffic
at the ports (accepted instructions, responses, kills, resets and the TLB and
AXI handshakes). It classifies a response just before the core model steps
the reference model for it, so the model still holds the CSRs and registers
that the instruction ran with. The counts are in the coverage data file of a
build with ``--coverage-user``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Counts
   * - ``c1_seg8_resume_mid_register``
     - an 8-field segment load that retires after starting from a
       ``vstart`` below vl whose element is not at the start of a register
   * - ``c2_ff_fault_element0``
     - a fault-only-first load that traps
   * - ``c2_ff_trim_element5``
     - a fault-only-first load from ``vstart`` 0 that retires with vl
       trimmed to 5
   * - ``c2_ff_trim_at_vstart``
     - a fault-only-first load that retires with vl trimmed to its own
       ``vstart``, which is not 0
   * - ``c5_masked_mu_vl0_arith``, ``c5_masked_mu_vl0_mem``
     - a masked arithmetic or memory instruction that retires with vl 0 and
       vma = 0
   * - ``c5_masked_mu_vstart_eq_vl_mem``, ``c5_masked_mu_vstart_gt_vl_mem``
     - a masked load or store that retires with vma = 0 and ``vstart`` equal
       to a vl above 0, or above vl
   * - ``c8_kill_issue_queue_full``
     - ``kill_i`` while ``issue_ready_o`` holds back a presented instruction
       outside a kill and the first cycle after reset, which the interface
       allows only when the issue queue is full
   * - ``c8_kill_issue_queue_empty``
     - ``kill_i`` with every accepted instruction answered
   * - ``c8_kill_after_trap``, ``c8_kill_with_trap_response``
     - ``kill_i`` after a trap response (the decode hold), or in the cycle
       of the trap response itself
   * - ``c8_kill_tlb_request_presented``, ``c8_kill_tlb_responses_owed``
     - ``kill_i`` while a translation request waits for ``tlb_req_ready_i``,
       or while accepted requests still wait for their response
   * - ``c8_kill_axi_reads_outstanding``, ``c8_kill_axi_writes_outstanding``
     - ``kill_i`` during a data phase, with a read or a write burst
       outstanding
   * - ``c8_kill_response_held``
     - ``kill_i`` while a response is held by backpressure
   * - ``c8_kill_issue_discarded``, ``c8_kill_response_transferred``
     - an issue transfer, which is discarded, or a response transfer, which
       stands, in the cycle of ``kill_i``
   * - ``c8_trap_response_in_kill``
     - a trap response between ``kill_i`` and ``kill_done_o``, from a fault
       found after the kill
   * - ``cg_kill_outcome``
     - every instruction unanswered at ``kill_i``, by kind (load, store,
       compute, configuration), by whether it responded before
       ``kill_done_o`` or was flushed, and by whether it was the oldest
       unanswered one. A load or store that is the oldest and responds is
       the port's view of a commit pointer that had moved or cleared its
       pre-pass at the kill.
   * - ``c9_reset_insns_in_flight``, ``c9_reset_axi_reads_outstanding``,
       ``c9_reset_axi_writes_outstanding``,
       ``c9_reset_tlb_requests_outstanding``, ``c9_reset_response_held``
     - ``rst_ni`` falling with an accepted instruction unanswered, an AXI
       read or write burst or a TLB request outstanding, or a response held
       by backpressure
   * - ``c9_issue_first_cycle_after_reset``
     - an instruction presented in the first cycle after the release
   * - ``c10_issue_queue_full``
     - ``issue_ready_o`` low with an instruction presented, outside a kill
       and the first cycle after reset
   * - ``c10_axi_reads_all_ids``, ``c10_axi_writes_all``,
       ``c10_tlb_requests_all``
     - 32 read bursts, 16 write bursts or 4 translation requests
       outstanding at once
   * - ``c10_read_burst_ends_at_4k``, ``c10_write_burst_ends_at_4k``
     - a read or write burst whose last beat ends at a 4 KiB boundary
   * - ``c10_huge_page_translation``
     - a translation of a 2 MiB page that succeeds
   * - ``c11_read_error``, ``c11_write_error``
     - an R beat or a B response with SLVERR or DECERR
   * - ``c11_error_while_irq_high``, ``c11_clear_with_new_error``
     - a bus error while ``bus_err_irq_o`` is high, and one in the cycle of
       ``bus_err_clear_i``
   * - ``cg_trap_cause``
     - trap responses, one bin per cause of the interface
   * - ``cg_int_unit_config``, ``cg_fp_unit_config``,
       ``cg_fdiv_sew8_config``
     - retired instructions by unit and by the SEW and LMUL they ran with,
       one bin per legal vtype. The FP units have no SEW 8 bins apart from
       the FP divide unit's conversions between FP16 and 8-bit integers,
       which widen or narrow and so stop at LMUL 4. The directed test
       ``cover_configs`` runs one instruction of each unit at every legal
       vtype.
   * - ``cg_fredosum``
     - retired ``vfredosum`` and ``vfwredosum`` by source SEW, with an
       operand that is a NaN other than the canonical one, with only zeros
       of which at least one is negative, or with no active element
   * - ``cg_wfma16_subnormal``
     - retired ``vfwmacc``, ``vfwnmacc``, ``vfwmsac`` and ``vfwnmsac`` at
       SEW 16 with a subnormal active input, by ``frm``

FMA rate by register pairing
============================

The FMA rate target holds for a register-blocked ``vfmacc.vf`` kernel
whatever registers it uses. ``fp_pairs64_m4``, ``fp_pairs32_m4``,
``fp_pairs64_m2`` and ``fp_pairs32_m2`` run the kernel on every pair of
aligned register groups at that LMUL (28 at LMUL 4, 120 at LMUL 2), each way
round as vs2 and accumulator. Each test first checks the bank hash against
the conflict table in the architecture document (section "Element layout and
register file"), and its lines are labelled conflicting or free by that
table. In each run vs2 feeds the pair's accumulator on every fourth
instruction and three filler accumulators, which share no bank with vs2, in
between, so that no accumulator is read again within the FMA latency. The
rate is counted in element groups per cycle between the completions of the
5th and the 13th of the 13 instructions of a pairing, against one group per
cycle. A test prints one line per pairing and the lowest rate of each label,
compares every register with the model after every 16 pairings and every
register and all of memory at the end, and fails when any pairing is under
90 %. A conflicting pair takes a quarter of the instructions, so a pair read
at half rate shows as 80 %.

Results in detail
=================

Features of this build
----------------------

* Decode and every legality check of V 1.0 and Zvfh, as Spike applies them.
* ``vsetvl``, ``vsetvli`` and ``vsetivli``, and the vector CSRs (``vstart``,
  ``vxsat``, ``vxrm``, ``vcsr``, ``vl``, ``vtype``, ``vlenb``), which are
  forwarded as Zicsr instructions.
* The integer ALU at one group per cycle. It covers add, subtract, logic,
  shifts, min and max, compares into masks, merge and moves, add and
  subtract with carry, widening add and subtract, extension, narrowing shifts
  and whole-register moves. Its fixed-point instructions (saturating and
  averaging add and subtract, scaling shifts, narrowing clips) round by
  ``vxrm`` and set ``vxsat``.
* Integer multiply, multiply-add, their widening forms and ``vsmul`` at one
  group per cycle, and divide and remainder with the specification's results
  for division by zero and overflow (``mvu_imul``).
* FP add, subtract, multiply and the eight fused multiply-adds with their
  widening forms in FP16, FP32 and FP64, at one group per cycle in six stages
  and with subnormals at full rate (``mvu_fma``).
* FP divide and square root by SRT iteration in each lane, conversions
  including round to odd and the 8-bit forms of Zvfh, ``vfrec7`` and
  ``vfrsqrt7``, compares, classify, min, max and sign injection
  (``mvu_fdiv``).
* Reductions (integer, widening, FP ordered and the fixed unordered tree),
  slides, gathers, ``vcompress``, mask logic, ``vcpop``, ``vfirst``,
  ``vmsbf``, ``vmsif``, ``vmsof``, ``viota``, ``vid`` and the scalar moves,
  with a three-stage FP adder of its own (``mvu_perm``).
* Unit-stride, strided, indexed (ordered and unordered) and segment loads and
  stores at EEW 8 to 64, masked and resuming from ``vstart``, mask loads and
  stores, whole-register loads and stores, and fault-only-first loads, with
  a translation pre-pass per page and precise traps. Unit-stride segment
  accesses move whole beats, in the bursts that a unit-stride access of the
  same bytes would use, and write whole register groups.
* Kill, registered at the port, with completion of the committed
  instructions, in-order responses, the bus-error interrupt and the idle
  output. A memory instruction commits at its first bus request, so repeated
  interrupt kills cannot hold it back forever.

How make check runs
-------------------

``make check`` first makes the test inputs, which are the FP vector samples
and the images and replay files of the Spike programs. It then runs
``make lint``, ``make elab``, ``make formal``, ``make coverage`` and
``make mutants`` side by side. Each prints its wall time and exit status, and
a failure of one does not stop the others. Because ``make coverage`` gives
the verdicts of ``make test`` (see `Coverage`_), the test list runs once.

The test runner schedules the bench builds and the runs with make, so the
tests of a bench start as soon as that bench is built. The mutant runner
makes each mutant a job of its own, which copies the RTL, applies the
mutant, builds the named bench and runs its test. How the two share the
cores is given under `CI time`_.

The wall and CPU times of ``.ci/run`` are given under `CI time`_. The
longest part is the coverage run of the test list.

Build of each figure
--------------------

The figures of the measured-results table that ``make test`` or ``make
coverage`` measures were read from the logs of one ``.ci/run`` on this
build's RTL, the eight-core run of the CI row. Later commits of the build
changed the documents only. The long random runs of ``make long`` and the
protocol models of ``make model`` ran on this build. The acceptance runs of
``make fpvec`` come from earlier builds, and the RTL of the FMA, the FP
divide unit and the reduction adder has not changed since. The equivalence
proofs of mutants M02 and M09 ran on the RTL of ``mvu_issue`` and
``mvu_seq``, which this build does not change.

Unit synthesis
--------------

Each row of the area table is one unit synthesized alone with
``make synth-<unit>``. ``mvu_perm`` was synthesized on this build's RTL,
and ``mvu_lsu_addr`` on the previous one, whose RTL of that unit is the same.
The RTL of the other eight has not changed since their rows were measured,
apart from one assertion of ``mvu_imul``, which synthesis does not read.
The cell counts leave out the register-file macros, and in ``mvu_lsu_data``
the two field buffers of the segment path and the error-address table of its
read ids are such macros. Five units are past their budget, all within a tenth
of it.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Unit
     - Past budget
     - Note
   * - ``mvu_perm``
     - 7.2 %
     - It registers every port now and was 70,797 cells before.
   * - ``mvu_lsu_addr``
     - 6.7 %
     - Most of the excess is the run plan of unmasked unit-stride segment
       accesses (see `Unit-stride segment accesses`_).
   * - ``mvu_vrf``
     - 6.6 %
     - About 3,000 cells are buffers on operand fields that are constant
       zero, because a requester never reads that operand. The unit's ports
       force these fields on it.
   * - ``mvu_fdiv``
     - 1.3 %
     -
   * - ``mvu_lsu_data``
     - 0.9 %
     -

``mvu_perm`` meets 400 MHz alone with +601 ps (``make synth-mvu_perm``),
since the mask engine reads a beat's fields from a register and sums the
steps of a vcpop at its write stage. The registers
on its ports cost it about 6 % of its own throughput in ``unit/perm
compress 1`` and ``scalar 1``, because requests, writes and completions
leave a cycle later.

Whole-design synthesis
----------------------

``make synth`` of the whole of ``mvu_top`` meets 400 MHz on this build's RTL.
It gives 824,566 cells, and the worst setup slack at the slow corner is
+158 ps, with no failing endpoint of 75,435. It ran in 1.8 hours beside the
layouts. The least slack is inside ``mvu_ialu``, on the fanout of a step
register into its write register, and the ports meet the clock by
+1,166 ps. On the previous build, whose RTL differs only in the mask engine,
paths between units met the clock by +382 ps or more (a register-file macro
of ``mvu_fma`` into the gather engine of ``mvu_perm``). They were not
extracted again. The table gives each unit of this build's run.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - Unit
     - Cells
     - Worst setup slack
   * - ``mvu_fma``
     - 154,975
     - +603 ps
   * - ``mvu_imul``
     - 134,182
     - +721 ps
   * - ``mvu_fdiv``
     - 106,801
     - +466 ps
   * - ``mvu_vrf``
     - 106,668
     - +508 ps
   * - ``mvu_perm``
     - 75,580
     - +338 ps
   * - ``mvu_lsu_data``
     - 65,779
     - +313 ps
   * - ``mvu_seq``
     - 54,419
     - +895 ps
   * - ``mvu_ialu``
     - 50,048
     - +158 ps
   * - ``mvu_lsu_addr``
     - 42,641
     - +551 ps
   * - ``mvu_issue``
     - 33,472
     - +643 ps
   * - top level
     - 1
     -

The largest parts in the previous build's run are these.

.. list-table::
   :header-rows: 1
   :widths: 50 30

   * - Part
     - Cells
   * - lanes of ``mvu_fma``
     - 144,470
   * - lanes of ``mvu_fdiv``
     - 93,313
   * - lanes of ``mvu_imul``, and its divider
     - 96,273 and 17,676
   * - operand collectors of ``mvu_vrf``
     - 83,110
   * - scoreboard of ``mvu_seq``
     - 39,230
   * - lanes of ``mvu_ialu``
     - 35,564
   * - load and store sides of ``mvu_lsu_data``
     - 34,597 and 29,174
   * - walker of ``mvu_lsu_addr``
     - 18,855
   * - retire table of ``mvu_issue``
     - 15,519
   * - reduction, move and mask engines of ``mvu_perm``
     - 24,875, 24,444 and 17,960

The netlist tests (see `Netlist tests`_) pass on this netlist.

Layout runs
-----------

Every entry of the layout table was laid out alone by ``make pnr-<entry>``
from ``syn/config.mk`` and ``syn/constraint.sdc``, several side by side on
eight cores and 24 GB. The detailed router is where the time and memory go.
A unit of 20,000 cells starts it with 7,000 to 10,000 violations, which take
five to eight iterations to clear, and its memory peaks at 9 to 14 GB in the
stubborn-tile iterations that the last few violations need. Two such routers
fill the machine, so a queue let at most two run and stopped the younger when
memory ran short.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Entry
     - Run
   * - ``mvu_perm_mask``
     - On the RTL before this build's change to the mask engine, the worst
       path after global routing was -31.6 ps, from ``opnd_i`` (the step
       limit in ``ctx``) through the 256-bit popcount of a vcpop step and the
       13-bit add into ``run_count_q``. With the sum moved to the write stage
       it passed at +96.3 ps. Its first detailed route was killed by the
       kernel at 11.6 GB in the sixth stubborn-tile iteration with 8
       violations left, when another router also grew. On the rerun from the
       global route the router took 60 minutes with three threads and
       peaked at 13.6 GB.
   * - ``mvu_perm_move``
     - 2.1 hours in all, 98 minutes of it in the router, with three
       threads, at up to 10.7 GB. Violations after each iteration: 9,557,
       1,606, 1,180, 60, 9, 5, 5 and 0.
   * - ``mvu_issue``
     - Its first detailed route was stopped to free memory. The rerun from
       the global route took 44 minutes with four threads, at up to 9.2 GB.
       Violations: 6,919, 864, 472, 9 and 0.
   * - ``mvu_vrf_lane``
     - 930 cells around four register-file macros, at up to 2.7 GB.
   * - ``mvu_lsu_addr``
     - laid out whole (39,986 cells after the flow's synthesis). Its first
       detailed route was stopped to free memory. The rerun from the global
       route took 63 minutes with four threads, at up to
       13.6 GB. Violations: 10,620, 1,223, 685, 17, 2, 2 and 0.
   * - ``mvu_fma_lane``
     - Its first detailed route was stopped to free memory. On the rerun
       from the global route the router took 33 minutes with six threads,
       at up to 11.6 GB. Violations: 7,792, 1,127, 720, 17, 2, 2 and 0.
   * - ``mvu_ialu_lane``, ``mvu_imul_lane``, ``mvu_fdiv_lane``,
       ``mvu_perm_red``
     - laid out on earlier builds whose RTL of these modules is the same as
       this build's, with the same flow settings, and not run again
   * - ``mvu_seq``
     - 54,687 cells. Its detailed router held 11.8 GB after 30% of the first
       iteration (19 minutes), with 8,388 violations so far, and was stopped
       to let the other units route. Its whole route would need the machine
       to itself for several hours.
   * - ``mvu_lsu_data``
     - 65,575 cells at a 16-entry reorder buffer. Clock tree synthesis fails
       in its detailed placement. The macro placer packs the register-file
       macros into the corners 4 um apart, so their 2 um halos close the
       channels between them, and three clock buffers of the macros' own
       clock net (36 sinks) are put in such a channel at the top edge. The
       nearest free rows are about 34 um away, beyond the placer's
       displacement limit of 100 rows.
   * - ``mvu_imul_div``, ``mvu_vrf_collect``
     - synthesized (17,944 and 16,830 cells) and floorplanned without fault,
       not routed for lack of time
   * - ``mvu_vrf_read_arb``, ``mvu_vrf_write_arb``, ``mvu_fma_wb``
     - not entries. The arbiters have no registers, so the constraint file's
       reference register is missing, and the write buffer is five macros
       with 89 cells, which the macro placer cannot fit into a core sized
       for 40% utilization of its cells.

The fast-corner Liberty files have arcs on XOR2, XNOR2 and half-adder cells
that the slow-corner ones lack (STA-1111 warnings), so the fast-corner timing
of those cells may be off.

Known issues
============

The README lists each known issue of this build in one line with its reason,
and the tests that fail on the current design are listed in
``dv/known_failures.txt``. The longer stories follow here. Those of the
layout runs, the whole-design synthesis and the CI time are given under
`Layout runs`_, `Whole-design synthesis`_ and `How make check runs`_.

Seed sweep of the random tests
------------------------------

A sweep of the seven random top-level tests over new seeds (101 to 140 at
their default length for five of them, 101 to 124 of ``random_perm`` and 101
of ``random_mem``, and seed 201 of each at 200,000 cycles) failed five runs
of 244 at default length and one of seven long runs. Four of the failures
(``random``, ``random_fault`` and ``random_illegal`` at seed 104 and
``random_units_fault`` at seed 116) were one fault, row V2 of the design
review, reduced to ``top/top war_v0 1``. In ``vsub.vv v24, v0, v8, v0.t`` at
e16 and LMUL 8 with a slow operand, followed by ``vle16.v v0``, groups 0 to 6
of v24 were right, and from group 7 on the mask bits came from the younger
load. The units marked the source read of v0 group 0 as the instruction's
last read of that group, so the register file released it for WAR at step
0, while the mask still needed it in every later step. The same fault
reached the multiplier through ``vrem.vv v16, v16, v0, v0.t`` followed by
``vl8re32.v v0`` (``random_units_fault 116``). With the fix of this build,
``top/top war_v0 1`` and the four sweep runs at their seeds pass.

``random_units_fault 123`` (11 memory bytes) and ``random 201`` at 200,000
cycles (single bits of v1 and 15 memory bytes, traced back to v25) were not
reduced. Both pass on this build, ``random 201`` in 211,308 cycles, so we
do not know whether they were the same fault.

Unit-stride segment accesses
----------------------------

The field buffers take each beat apart into field elements, and put it back
together, at one field element per cycle, so an EEW 8 segment access moves
about one byte per cycle. The runs of a masked segment access break at each
inactive segment, so a line can be read or written twice. When a fault or a
fault-only-first trim falls in the last segment, a load writes every field of
each group it touches and enables no byte for a field that has no element.
The load merge is still about 2,500 cells larger than before whole-beat
segments.

A masked unit-stride segment access joins its field elements into runs as
they resolve, so its first burst waits for the field elements of its first
32-byte line, up to 32 cycles at EEW 8 (``unit/lsu segment_first_burst 1``
allows 64 cycles from the first translation for these cases, against 24 for
unmasked ones). The specification gives no bound for this wait, and it is far
inside the 200-cycle kill gap of the forward-progress tests.

The run plan of unmasked unit-stride segment accesses takes about 2,400
cells of ``mvu_lsu_addr``, mostly its per-slot plan registers and the
multiply that finds the segment of the first run's last byte.

Pre-pass rate of indexed accesses
---------------------------------

No test bounds the pre-pass rate of an indexed access across index-group
boundaries at index EEW 16 to 64, where a group holds 16, 8 or 4 elements.
A planted fault in the element stepper's test for a group's last element
(``to_chunk_end == 1`` replaced by ``cur_offset == '1``) costs a cycle at
each such boundary, because the next group is refilled from the queue a
cycle late, and passes ``unit/lsu masked_skip``, ``strided``, ``indexed``,
``segment`` and ``modes_random`` and ``top/top mem_sparse 1`` and ``2``. The
data stay right, so only the rate would go unnoticed.

Kill behind a committed load
----------------------------

A memory instruction commits at its first bus request, so a kill that
follows must wait for its response, which comes only when its whole pre-pass
has cleared. For an ordered indexed load over many pages the pre-pass runs
only a few elements ahead of the data phase. The README's figure comes from
``top/top mem_irq_progress 1``, a 512-element ``vloxei8.v`` on a 200-cycle
memory, and is its longest time from ``kill_i`` to ``kill_done_o``.

Channels with logic on both sides
---------------------------------

Besides the four channels of the README, the dispatch ready of
``mvu_lsu_addr`` leaves through one AND with the reset. The architecture
document (section "Unit boundaries") gives the reason for each and what a
register would cost. For example, a register on ``wr_done`` or
``vrf_rq_valid``, which form the chaining loop, makes chaining from the ALU to
the ALU 4 cycles. The logic levels were counted on each unit synthesized
alone. Where only the near side of a channel changed, its depth on the far
side was not measured again.

Bounded memory proofs
---------------------

The proofs of the load drain and the store side are bounded at depths 10 and
7, which reach the first register writes of one load and the first W beat of
a store. They leave out unit-stride segment runs. With segment runs the load
drain proof fails at step 7 on ``ByteBeforeCompletion``. Its watched-byte
checker places the bytes of a run in one register group, while a segment run
spreads them over several, and the counterexample was not analysed further.
Segment data is checked in simulation against the reference model.

The proofs also leave out masked writes, error responses, the ordering
between loads and stores, and W beats sent ahead of their AW. The absolute
bound of the arbiters holds only for the oldest bid of a bank, and younger
bids can wait without bound behind older traffic. The pre-pass rule is proved
for compute writes only, since ``mvu_seq`` does not gate memory writes. For
loads and stores it is checked in simulation by the top-level assertions of
the commit rule (see `Invariants`_). In CI
the sequencer and the read side of the load path are proved at reduced size,
and ``make formal FORMAL_FULL=1`` adds the full-size sequencer and the full
cover of the load drain.

Coverage before reset
---------------------

A point reached before reset, while the flops hold random initial values,
counts as covered. The exclusion of the ``default`` arm of
``mvu_vrf_write_arb`` claims that the arm cannot be reached, yet
``top/top ialu 2`` and ``ldst 2`` reach it, most likely in that way. The
exclusion of arms that end in ``return`` removes 109 points that Verilator
cannot count, as the ``make coverage`` report gives.

Chaining from the ALU into a store
----------------------------------

Chaining from the ALU to a store at LMUL 8 measures 3 cycles inside the
block, but the wait is not in the chaining loop. In
``top/top chain_latency 1`` the store's first data request reaches
``mvu_seq`` 8 cycles after the store's dispatch and 3 cycles after the first
write of the ``vadd``, and ``mvu_seq`` forwards it in the cycle it arrives.
The 3 cycles are the store's own start-up in the memory units. The operand
read-ahead of the register file made them visible by moving the first write
of the ``vadd`` a cycle earlier, and the figure was 2 cycles before.

Protocol models
---------------

The specification allows a flushed pre-pass to withdraw its TLB request. The
RTL never does, and the models, which take a request in the step that raises
it, do not cover it. Each program of the models has at most one interrupt, so
a livelock under repeated kills cannot show.
