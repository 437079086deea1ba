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
once with Verilator (``--binary --timing --assert``), runs the lines in
parallel with ``+test``, ``+seed``, ``+verilator+seed`` set to the same seed
and ``+verilator+rand+reset+2``, and stops a run after 300 seconds (``TIMEOUT``). A line
passes when the binary exits with 0, prints ``TEST PASSED`` and prints no
``TEST FAILED`` and no ``%Error``.

A test that fails stays in the suite. Its line goes into
``dv/known_failures.txt`` as ``<bench> <test> <seed>`` followed by
``# <reason>``. A listed failure is reported as a known issue and does not
fail the run, and a listed test that passes is reported so that its line can
be removed. The run ends with the line ``N passed, N failed``, in which only
failures not listed count as failed, and ``make test`` fails when that count
is not zero.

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
   * - Every accepted instruction gets exactly one response, in order,
       unless a kill flushed it.
     - The core model keeps the accepted tags in a queue and matches each
       response against its head. At ``kill_done_o`` the rest of the queue
       counts as flushed. The watchdog catches a missing response. The
       ``retire`` proof shows the rule for the retire table.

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

A unit-stride segment access of vl segments of nf fields of EEW bits from
base b covers the bytes b to b + vl x nf x EEW / 8 - 1 and must move one
beat for each 32-byte line that holds any of them, in the AR beats of a
load and the AW and W beats of a store, with exactly one strobe bit per
byte. ``top/mem_segment_beats`` checks 52 accesses, loads and stores at nf 2
to 8 and every EEW, from bases on and off a line start, four of them across
a 4 KiB boundary.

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

A mutant that does not build, runs into the 300-second wall-clock limit or
whose line no longer holds the old text is not killed, and neither is a
survivor unless it is waived in ``dv/mutants/waivers`` with a reason (at
most two). The run ends with ``mutants: K killed of N, B not killed or not
run`` and fails when B is not zero. The table is committed before any run.
A row leaves it only when it does not build or its line is gone, and later
draws only add rows. A unit joins ``ci_units`` in the landing where its own
tests first pass.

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
     - ``mvu_issue_decode.sv`` 259 (drawn at 261)
     - 995
     - equivalent, 12 minutes of CPU time on one job
   * - M09
     - ``mvu_seq_sb.sv`` 181
     - 33
     - equivalent, 19 minutes of CPU time on one job (the partition of the
       checker verdict alone took 17 minutes of wall time)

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
assumptions rule out all traffic fails. The cover task of ``lsu_load`` is
slow and runs only with ``FORMAL_FULL=1``. A task that ends without a verdict,
including one stopped by the 600-second limit, fails. Tasks at the shipped
size of a block that is proved smaller by default take several minutes each,
so they run only with ``make formal FORMAL_FULL=1`` and are listed as skipped
otherwise. On two cores of a machine loaded well past its core count,
``make formal`` took 239 seconds for its 17 tasks, of which the two memory
checks took 115 and 81 seconds. Before they were added it took 172 seconds
for 14 tasks on such a machine, and ``make formal FORMAL_FULL=1`` 430
seconds for 16 (not run again since).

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
       open or faulted. The model's invariants are proved first, and the
       claims are then proved with those invariants assumed. The dispatch
       buffer, which carries a uop from its new slot to its unit, is not
       part of the proof and is checked by assertions in simulation.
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
       for it. The byte reaches exactly one register write of that run's
       load, carrying the memory byte, never before its run is taken, before
       the load completes and ahead of every write of a younger load. A
       write enables a byte only when a run of its load covers it, and every
       register write is a full-group write of a live load that has made its
       first move, never of a flushed load and never in its flush cycle.
     - 4 ids, 4 buffer slots, 2 runs, bursts of up to 2 beats, runs of up
       to 64 bytes in 8 KiB, no unit-stride segment runs
     - bounded, 10
   * - ``lsu_store``
     - ``mvu_lsu_store`` with its beat stage, followed through one watched
       memory byte that exactly one run covers. The register file returns
       zero except at the register byte that run names. The byte leaves in
       exactly one W beat, with its strobe and that register byte, only
       while its store is live and has made its first move, and before the
       store completes. Its AW has gone out by the time the first burst of
       any younger store is granted. Every AW uses id 0 with size 5, INCR and no 4 KiB
       crossing, at most 16 bursts are unanswered, and each W beat belongs
       to a burst already sent, with ``last`` on its final beat.
     - 2 runs, 2 issue entries, bursts of up to 2 beats, runs of up to 64
       bytes in 8 KiB
     - bounded, 7

The memory checks are shallow. A load taken in the first cycle after reset
makes its first register write at step 9, so the ``lsu_load`` depth of 10
covers the drain of one load into its first writes and little more. Its
cover task finds the watched byte written and its load completing at step
9, and a younger load writing behind it at step 10. It takes about two
minutes, so it runs with ``FORMAL_FULL=1`` only. A store's first W beat
leaves at step 5, and the ``lsu_store`` cover task finds the watched byte
sent, its store completing and a younger store's first burst. Deeper
checks did not finish in time. Step 10 of the load check ran for five
minutes on SMT and two on ABC's ``bmc3`` without an answer, and step 7 of
the store check for two minutes on SMT. We think the cause is that the
watched byte's lane and the rotation of each run are both free.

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
requester's own unit and held until taken, reports only for live slots, and
slot ages that form a strict order. Writes of the memory units are not gated
by ``mvu_seq``, so the pre-pass rule for loads is left to ``mvu_lsu_data``
and the top-level checks. The read-side proof assumes that the R channel
returns beats only of bursts it was sent, with ``last`` on the final beat,
and that the drain takes only written slots.

The two memory harnesses take their runs as ``mvu_lsu_addr`` gives them. A
first run opens an instruction on a slot that is free, the other runs
continue the open one, and a run is held until taken unless its instruction
is flushed. Runs have at most 64 bytes, lie in the lowest 8 KiB and stay
within the register group they name, and at most one run of an instruction
covers the watched register byte (one run in the whole trace covers the
watched memory byte of a store). ``mvu_seq`` flushes only slots that have
not moved, and ``mvu_lsu_data`` grants a move only when asked and never in
the flush cycle. The register file returns permissions and store data in
request order, holds at most three permissions or two store operands per
requester, never takes a request in its slot's flush cycle, and sets every
mask bit. The memory answers only bursts it was sent, R beats in burst order
per id with ``last`` on the final one and OKAY responses. The load side sees
no stores and the store side no loads.

So the proofs leave out masked-off elements, error responses, the ordering
between loads and stores, and W beats presented ahead of their AW, which
AXI allows but this design never does. They also say nothing beyond their
depth. The ``unit/lsu`` testbench binds both checkers with the watched byte
switched off, so there the rules above and the claims on slots, moves,
bursts and responses are checked, and the data is left to the testbench's
own comparison with the reference model.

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
       a reason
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
     - 30 one-line RTL faults, each run against the test that should catch
       it (``dv/mutants/run.sh``)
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
     - OpenROAD flow on ASAP7, units at reduced size from one config and SDC
     - release, outside CI
   * - ``netlist-test``
     - ``top/top smoke 1`` in Verilator on the netlist of ``make synth``
       (see `Netlist tests`_)
     - release, outside CI
   * - ``netlist-reset``
     - the same netlist leaves reset from unknown state in Icarus with every
       control output known
     - release, outside CI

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

On the netlist of this build (795,178 cells and 44 register-file macros),
both targets pass. ``make netlist-test`` wrote the netlist with its cells in
place in 44 s. Verilator then built the testbench on it in 1,062 s (90 s
elaboration, 517 s conversion and 381 s of C++ on two jobs) at a peak of
6.4 GB, and ``top/top smoke 1`` ran its 628 cycles and 22 responses in 10 s.
``make netlist-reset`` built in Icarus in 142 s at a peak of 9.3 GB and ran
in 90 s. Verilator reports ``UNOPTFLAT`` on the output vector of the
decoder and a few nets that feed it, because it orders a vector as one
signal. Elaboration finds no combinational loop in the RTL.

With ``NETLIST_UNIT=<unit>`` both targets take the netlist of
``make synth-<unit>`` instead. ``netlist-test`` then runs it in place of that
unit inside the RTL of the rest of the design, through a wrapper that keeps
the RTL ports and streams each unpacked array port to the flat netlist port,
which holds element 0 in its top bits. ``NETLIST_TEST`` picks another
top-level test, for a unit that ``smoke`` does not reach. ``netlist-reset``
checks the unit alone, on those of the outputs above that it has and on every
other ``*_valid_o`` and ``*_ready_o`` output, which must be known after
reset. A unit with none of them fails.

Two units were run this way on this build. The netlist of ``mvu_issue``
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
Verilator's ``--coverage-line`` and ``--coverage-user`` added to every bench
build. Each test run writes its own data file. The runner gives the same
verdicts as in ``make test``, known failures included, so CI runs
``make coverage`` in place of ``make test`` and the list runs once.
``make check`` starts the mutants after it even when a coverage figure is
missed, and fails at the end. ``COV_LIST`` names another list, and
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
at most one cycle of each run. Verilator 5.052 increments the block point of
some ``always_comb`` blocks only in its time-0 initial evaluation, never in
the cycle evaluation, so such a point reads 0 after the clear although the
block runs (all 8 block points of ``mvu_vrf_age_arb``, for example).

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
     - Each failing case of the design review (R1 to R14, S1 to S6) occurs.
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
     - ``top/axi_error``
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

Known issues
============

The known issues of this build are listed in the README, a line and a reason
each, and the tests that fail on the current design are listed in
``dv/known_failures.txt``.
