=========================
Matera-VPU port interface
=========================

Matera-VPU is a RISC-V vector unit for V 1.0 with Zvfh. One copy sits beside
each RV64 core and receives the core's vector instructions after scalar
commit. It answers each of them in order, translates its own addresses through
the core's TLB and moves data over a 256-bit AXI4 master to the L2 slice. This
document is what we verify the top level (``mvu_top``) against. Types and
widths are those of ``mvu_pkg``.

The block follows the RISC-V "V" Vector Extension and, where that
specification leaves a choice, does what Spike does in its default
configuration with ``--isa=rv64gcv_zvfh``. Those choices are collected in
`Architectural behaviour`_.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Name
     - Value
     - Meaning
   * - ``VLEN`` / ``ELEN``
     - 512 / 64
     - SEW 8 to 64, LMUL 1/8 to 8
   * - ``VLENB``
     - 64
     - value of the ``vlenb`` CSR
   * - ``IQ_DEPTH``
     - 8
     - issue queue entries
   * - ``NUM_SLOTS``
     - 8
     - instructions in flight past decode
   * - ``TAG_W``
     - 8
     - width of the core's sequence tag
   * - ``PADDR_W``
     - 48
     - physical address width (AXI address width)
   * - ``TLB_MAX_OUTSTANDING``
     - 4
     - translation requests without a response
   * - ``AXI_DATA_W`` / ``AXI_ID_W``
     - 256 / 5
     - AXI data and id widths
   * - ``AXI_MAX_READS`` / ``AXI_MAX_WRITES``
     - 32 / 16
     - bursts outstanding on each channel

Ports
=====

Every port is synchronous to ``clk_i``. Struct fields are listed in the
following sections, from the most significant end, as they are packed.

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - Port
     - Dir
     - Type / width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``issue_valid_i``
     - in
     - 1
     - the core presents an instruction
   * - ``issue_ready_o``
     - out
     - 1
     - the block accepts it
   * - ``issue_i``
     - in
     - ``issue_req_t``
     - instruction, scalar operands, frm, tag
   * - ``kill_i``
     - in
     - 1
     - one-cycle pulse, flush everything uncommitted
   * - ``kill_done_o``
     - out
     - 1
     - one-cycle pulse, the kill has finished
   * - ``resp_valid_o``
     - out
     - 1
     - a response is presented
   * - ``resp_ready_i``
     - in
     - 1
     - the core takes it
   * - ``resp_o``
     - out
     - ``resp_t``
     - retire or trap
   * - ``tlb_req_valid_o``
     - out
     - 1
     - translation request
   * - ``tlb_req_ready_i``
     - in
     - 1
     - the TLB accepts it
   * - ``tlb_req_o``
     - out
     - ``tlb_req_t``
     - id, virtual page number, store
   * - ``tlb_rsp_valid_i``
     - in
     - 1
     - translation response (no ready)
   * - ``tlb_rsp_i``
     - in
     - ``tlb_rsp_t``
     - id, physical page number, page size, status
   * - ``axi_ar_valid_o``, ``axi_ar_ready_i``, ``axi_ar_o``
     - out, in, out
     - 1, 1, ``axi_ar_t``
     - AXI read address channel
   * - ``axi_r_valid_i``, ``axi_r_ready_o``, ``axi_r_i``
     - in, out, in
     - 1, 1, ``axi_r_t``
     - AXI read data channel
   * - ``axi_aw_valid_o``, ``axi_aw_ready_i``, ``axi_aw_o``
     - out, in, out
     - 1, 1, ``axi_aw_t``
     - AXI write address channel
   * - ``axi_w_valid_o``, ``axi_w_ready_i``, ``axi_w_o``
     - out, in, out
     - 1, 1, ``axi_w_t``
     - AXI write data channel
   * - ``axi_b_valid_i``, ``axi_b_ready_o``, ``axi_b_i``
     - in, out, in
     - 1, 1, ``axi_b_t``
     - AXI write response channel
   * - ``bus_err_irq_o``
     - out
     - 1
     - bus-error interrupt, level
   * - ``bus_err_addr_o``
     - out
     - ``PADDR_W``
     - start address of the first failing burst
   * - ``bus_err_clear_i``
     - in
     - 1
     - one-cycle pulse, clears the interrupt
   * - ``idle_o``
     - out
     - 1
     - no vector memory instruction or AXI transaction outstanding

Handshakes
----------

Every valid/ready pair transfers in a cycle where both are high. Valid never
depends on ready in the same cycle. Once the block raises a valid it keeps it
high, with the payload unchanged, until the transfer. The one exception is a
translation request of a pre-pass that a kill flushes, which may be withdrawn
from the cycle after ``kill_i``. The core keeps ``issue_valid_i`` and
``issue_i`` stable in the same way, except that it may drop the instruction it
presents in a cycle where it raises ``kill_i``. The TLB response has no ready
and is always taken.

Issue port
==========

The core sends, in program order and after scalar commit:

* every vector instruction (OP-V arithmetic and configuration, and the vector
  loads and stores in the LOAD-FP and STORE-FP opcodes);
* every Zicsr instruction (``csrrw``, ``csrrs``, ``csrrc`` and their
  immediate forms) whose CSR is ``vstart``, ``vxsat``, ``vxrm``, ``vcsr``,
  ``vl``, ``vtype`` or ``vlenb``.

The block never sees ``mstatus.VS``. When VS is Off the core raises the
illegal-instruction trap itself and sends nothing, and it is the core's job to
mark VS dirty.

.. list-table:: ``issue_req_t``
   :header-rows: 1
   :widths: 15 10 75

   * - Field
     - Width
     - Meaning
   * - ``insn``
     - 32
     - instruction bits
   * - ``rs1``
     - 64
     - ``x[rs1]`` for .vx forms, base addresses, ``vsetvl``/``vsetvli`` AVL
       and register-form Zicsr instructions. For .vf forms it is the whole
       64-bit ``f[rs1]`` as held in the f register, so NaN boxing is checked
       by the block.
   * - ``rs2``
     - 64
     - ``x[rs2]``: the stride of strided accesses, the new vtype of ``vsetvl``
   * - ``frm``
     - 3
     - ``fcsr.frm`` when the instruction was sent
   * - ``tag``
     - 8
     - the core's sequence tag, returned unchanged in the response

Fields that an instruction does not use carry any value. ``issue_ready_o`` is
low only while the 8-entry issue queue is full, while ``rst_ni`` is low and
possibly in the first cycle after its release (see `Reset`_), and from the
cycle after ``kill_i`` through the cycle of ``kill_done_o``. An
instruction transferred in the cycle of ``kill_i`` is discarded and gets no
response.

Response port
=============

Every accepted instruction gets exactly one response, in acceptance order,
unless a kill flushes it. A response is either a retire (``trap`` = 0) or a
trap (``trap`` = 1). The block presents a response only for a committed
instruction (see `Kill`_), because it cannot withdraw one once
``resp_valid_o`` is high. While ``resp_ready_i`` is low the block holds the
response and keeps working until its queues are full. It never drops or
reorders a response.

.. list-table:: ``resp_t``
   :header-rows: 1
   :widths: 12 8 80

   * - Field
     - Width
     - Meaning
   * - ``tag``
     - 8
     - ``issue_i.tag`` of the instruction
   * - ``trap``
     - 1
     - 0 retire, 1 trap
   * - ``fflags``
     - 5
     - retire: FP flags raised by the instruction (NV, DZ, OF, UF, NX from
       bit 4 down), which the core ORs into ``fcsr.fflags``
   * - ``vxsat``
     - 1
     - retire: 1 if the instruction saturated (the block sets its own
       ``vxsat`` CSR as well). It is 0 for a Zicsr instruction, including
       one that writes ``vxsat`` or ``vcsr``.
   * - ``vl``
     - 10
     - the ``vl`` CSR after the instruction. A trap leaves ``vl``
       unchanged, so a trap response carries the current value.
   * - ``scalar``
     - 64
     - retire: scalar result, see the table below
   * - ``cause``
     - 5
     - trap: exception cause (``cause_e``)
   * - ``tval``
     - 64
     - trap: instruction bits (illegal instruction, zero-extended) or the
       virtual address of the faulting element (memory faults)
   * - ``vstart``
     - 9
     - trap: the ``vstart`` CSR after the trap, which is the faulting
       element for a memory fault and unchanged for an illegal instruction

Fields marked for one kind of response are zero in the other.

.. list-table:: Scalar results
   :header-rows: 1
   :widths: 35 65

   * - Instruction
     - ``scalar``
   * - ``vmv.x.s``
     - element 0 of vs2 at SEW, sign-extended to 64 bits (read even when
       vl is 0)
   * - ``vfmv.f.s``
     - element 0 of vs2 at SEW, NaN-boxed to 64 bits with ones above SEW
   * - ``vcpop.m``
     - number of active set mask bits below vl
   * - ``vfirst.m``
     - index of the first active set mask bit, or all ones if there is none
   * - ``vsetvl``, ``vsetvli``, ``vsetivli``
     - the new vl (the core writes it to rd unless rd is x0)
   * - Zicsr on a vector CSR
     - the CSR value before the instruction
   * - any other
     - 0

A memory instruction retires once its translation pre-pass has cleared every
element, before its data phase has finished. A retired load's data reach the
registers later, and younger instructions wait for them. A retired store may
still be writing memory (see `Idle`_). Every other instruction retires when
it has completed.

Vector CSRs
===========

The block keeps the vector CSRs and answers the Zicsr instructions the core
forwards. A CSR read returns the value in program order. In particular a read
or write of ``vxsat`` or ``vcsr`` sees the saturation of every older
instruction.

.. list-table::
   :header-rows: 1
   :widths: 10 10 16 44 20

   * - Number
     - Name
     - Reset value
     - Fields
     - Access
   * - 0x008
     - ``vstart``
     - 0
     - bits 8:0 element index, upper bits read 0
     - read/write
   * - 0x009
     - ``vxsat``
     - 0
     - bit 0 saturation flag
     - read/write
   * - 0x00A
     - ``vxrm``
     - 0
     - bits 1:0 fixed-point rounding mode
     - read/write
   * - 0x00F
     - ``vcsr``
     - 0
     - bits 2:1 ``vxrm``, bit 0 ``vxsat``
     - read/write
   * - 0xC20
     - ``vl``
     - 0
     - bits 9:0 element count
     - read only
   * - 0xC21
     - ``vtype``
     - 0x8000_0000_0000_0000
     - bit 63 vill, bit 7 vma, bit 6 vta, bits 5:3 vsew, bits 2:0 vlmul
     - read only
   * - 0xC22
     - ``vlenb``
     - 64
     - vector register length in bytes
     - read only

A write keeps only the implemented bits (``vstart`` takes bits 8:0 of the
value). ``csrrs`` and ``csrrc`` with rs1 = x0, and ``csrrsi`` and ``csrrci``
with a zero immediate, only read. Every other Zicsr instruction counts as a
write, whatever the value of ``x[rs1]``, and raises illegal instruction on
``vl``, ``vtype`` and ``vlenb``. For example ``csrrs t0, vl, t1`` traps even
when t1 holds 0, while ``csrrs t0, vl, x0`` reads vl. Zicsr instructions do
not clear ``vstart``.

Architectural behaviour
=======================

These rules cover where the RISC-V "V" Vector Extension leaves a choice and
the block follows Spike's default configuration. Everything else is as the
specification says.

Illegal instructions
--------------------

* An encoding that Spike treats as illegal is answered with illegal
  instruction. This covers register-group alignment and overlap, EEW or EMUL
  out of range and reserved encodings.
* An arithmetic instruction (OP-V, other than ``vset*``) with ``vstart`` not
  zero raises illegal instruction. Reductions, ``vcompress``, ``vmv.x.s``,
  ``vfirst.m`` and ``vmv<nr>r.v`` are arithmetic in this sense.
* With ``vtype.vill`` set, every vector instruction except ``vset*`` and the
  whole-register loads and stores raises illegal instruction. This includes
  ``vmv<nr>r.v``, which needs ``vill`` = 0 as well as ``vstart`` = 0.
* Whole-register loads and stores are legal with ``vill`` set and with any
  ``vstart`` (see `Memory faults`_ for what ``vstart`` counts).
* Every FP vector instruction raises illegal instruction when ``frm`` is 5, 6
  or 7, even if it does not round (for example ``vfsgnj``, ``vfmv.f.s``,
  ``vfmv.s.f``, ``vfmv.v.f`` and ``vfmerge.vfm``), and when SEW is 8, except
  the Zvfh conversions between FP16 and 8-bit integers (``vfwcvt.f.x.v``,
  ``vfwcvt.f.xu.v``, ``vfncvt.x.f.w``, ``vfncvt.xu.f.w`` and their ``rtz``
  forms).
* An illegal instruction traps with ``tval`` = the instruction bits and
  ``vstart`` unchanged.

Configuration
-------------

``vset*`` follows the RISC-V "V" Vector Extension, section 6
(Configuration-Setting Instructions), with these choices:

* vl = min(AVL, VLMAX). With rs1 = x0 and rd != x0, AVL is VLMAX. With
  rs1 = x0 and rd = x0, vl is kept. ``vsetivli`` always takes its immediate as
  AVL.
* The new vtype is unsupported, and then vtype becomes 0x8000_0000_0000_0000
  and vl 0, when any of these holds: vlmul is 100, vsew is 1xx, a fractional
  LMUL has SEW larger than LMUL x 64 (SEW 16 at LMUL 1/8, SEW 32 at 1/8 and
  1/4, SEW 64 at 1/8, 1/4 and 1/2), any bit from 8 up is set, or
  rs1 = rd = x0 and VLMAX would change (VLMAX counts as 0 while vill is
  set).
* Every ``vset*`` clears ``vstart``, including one that sets ``vill``.

Elements and masking
--------------------

* Tail and inactive elements are left undisturbed whatever vta and vma say.
* Every vector instruction that retires clears ``vstart``.
* With vl = 0, or ``vstart`` >= vl, an instruction writes no element, raises
  no flag and accesses no memory, and still retires and clears ``vstart``.
  Whole-register loads, stores and moves use the register length instead of
  vl, and the scalar results above are returned whatever vl is.
* Inactive elements of a memory instruction are not accessed and never
  fault.

Floating point
--------------

* ``fflags`` is the OR over active body elements only.
* Every NaN result of an arithmetic operation or conversion is the canonical
  NaN. Sign injection, moves, merges and slides copy NaN bits unchanged, as
  does a reduction that passes vs1[0] through (below).
* A scalar FP operand narrower than 64 bits that is not NaN-boxed in
  ``issue_i.rs1`` is taken as the canonical NaN.
* ``vfredosum`` and ``vfwredosum`` add in element order. ``vfredusum`` and
  ``vfwredusum`` use the fixed tree given in the architecture document
  (section "Unordered reduction tree"), which is not Spike's element order.
* A reduction with vl = 0 writes nothing. With vl > 0 and no active element,
  the ordered sums, min and max write vs1[0] unchanged, while the unordered
  sums write it canonicalized and raise NV if it is a signaling NaN.
* The widening reductions widen every active element exactly first, as
  ``vfwcvt.f.f.v`` does, so a signaling NaN element raises NV even where the
  tree passes it on without an add.
* ``vfredmin`` and ``vfredmax`` follow ``vfmin`` and ``vfmax``.

Memory faults
-------------

A memory instruction checks its elements in element order (for segment
accesses, segment by segment and field by field within a segment). The first
faulting element i stops it.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Fault
     - Cause
     - ``tval``
   * - element address not a multiple of EEW/8
     - 4 load, 6 store
     - element virtual address
   * - TLB status ``TLB_ACCESS_FAULT``
     - 5 load, 7 store
     - element virtual address
   * - TLB status ``TLB_PAGE_FAULT``
     - 13 load, 15 store
     - element virtual address

The pre-pass looks at active elements only, in element order, and the first
one that would trap decides the trap. For that element alignment is checked
before translation, as Spike does without Zicclsm. An element whose address
is not a multiple of EEW/8 raises address-misaligned with ``tval`` its own
address, even if its page would give a page or access fault and even if it
straddles a page boundary. Every element of a unit-stride access has the
alignment of the base, so a misaligned access traps at its first active
element without a TLB request. For example a masked ``vle32.v`` at 0x2ffa
whose first active element is element 3 traps with ``tval`` 0x3006 and
``vstart`` 3. The elements below i are written
(for segments, also the earlier fields of segment i), ``vstart`` becomes i and
nothing younger is executed. Mask loads and stores (``vlm.v``, ``vsm.v``) have
EEW 8 and cannot be misaligned.

Whole-register loads (``vl<nr>re<eew>.v``) use their encoded EEW, both for
the alignment check and for ``vstart``, which counts elements of that EEW.
Whole-register stores (``vs<nr>r.v``) store bytes (EEW 8), so they never
raise address-misaligned and their ``vstart`` counts bytes. For example
``vs2r.v v4, (a0)`` with a0 = 0x0ff3 is legal, and if the page at 0x1000
is unmapped it traps with ``vstart`` 13 and ``tval`` 0x1000.

A fault-only-first load
traps only when the faulting element is element 0. A fault of any cause at
element i > 0 sets vl to i, and the load retires without a trap. With
``vstart`` > 0 a fault-only-first load therefore never traps. A fault that
sets vl to i in a segment load leaves the fields of segment i below the
faulting field written, as a trap does, although segment i is then in the
tail.

This build
----------

This build contains every unit and every memory access kind of the V
specification, chapter 7.

Kill
====

The core raises ``kill_i`` for one cycle after it has taken a trap response,
or to take an interrupt. It may raise it in the cycle in which it takes the
trap response. It never raises ``kill_i`` again before ``kill_done_o``.

The block registers ``kill_i``, and the kill takes effect in the cycle after
it, the flush cycle. Everything the block does in the cycle of ``kill_i``
itself stands, and the flush is decided from the state at the end of that
cycle.

An instruction is committed once it has been decoded, every older memory
instruction has cleared its translation pre-pass and, for a memory
instruction, its own pre-pass has cleared. The oldest memory instruction whose
pre-pass has not cleared also counts as committed once it has moved, or once
its pre-pass has found a trapping fault. A load has moved from the cycle in
which its first read burst is granted, and a store from the cycle in which
its first write burst is granted. That is the cycle before
``axi_ar_valid_o`` or ``axi_aw_valid_o`` rises for the burst, because both
address channels are driven from registers. The block grants no first burst
in the flush cycle. So with ``kill_i`` in cycle t, a load or store whose
first ARVALID or AWVALID rises in cycle t + 1 or earlier has moved and
responds, and one that would raise it in cycle t + 2 or later is flushed
before it reads or writes anything.

This rule guarantees forward progress however often the core kills. The
oldest memory instruction commits at its first bus request, which needs only
the translation of its first page and, for an indexed access, its first index
group. If two kills are further apart than that, the instruction commits
between them, and from then on it completes and responds whatever kills
follow. The cost is a long kill in the worst case. ``kill_done_o`` waits for
the response of a committed memory instruction, and that response waits for
its whole pre-pass, which for a strided or indexed access stays only about 17
elements ahead of the data phase. The slowest case is an ordered indexed load,
which reads one element per memory round trip, so ``kill_done_o`` can come
about (vl - 17) round trips after ``kill_i``. For a ``vloxei8.v`` of 512
elements on a memory with 200-cycle reads that is about 100,000 cycles.

A kill flushes every instruction not yet decoded (those in the issue queue
and in the decode stages) and every uncommitted instruction. Which
instructions have been decoded is not visible at the ports. Flushed
instructions get no response and leave no trace in registers, CSRs or memory.
Committed instructions complete and respond as usual, so responses, including
a trap response, can arrive between ``kill_i`` and ``kill_done_o``. In
particular a load or store whose first burst has been raised always responds.
``kill_done_o`` is a one-cycle pulse, at the earliest in the second cycle
after ``kill_i``. It comes once the response of the last committed
instruction has been transferred and no translation request is outstanding,
including those of a flushed pre-pass and of a pre-pass that stopped at a
fault. The core must keep taking responses in the meantime.

The issue port around a kill behaves as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Instruction presented on the issue port
   * - ``kill_i`` high
     - ``issue_ready_o`` is as usual. An instruction transferred in this
       cycle is discarded and gets no response.
   * - After ``kill_i``, through ``kill_done_o``
     - ``issue_ready_o`` is low. The instruction is held by the handshake.
   * - After ``kill_done_o``
     - ``issue_ready_o`` is high again. The instruction is accepted and
       decoded against the CSR values left by the last retired instruction.

For example, take vl = 8 and a ``vle32.v`` whose pre-pass is still waiting
for the TLB, followed by ``vsetvli t0, a0, e32, m1`` with a0 = 3, and then a
kill. If the core presents ``csrr t1, vl`` in the cycle of ``kill_i`` and it
is transferred, it gets no response. If the core presents it in the cycle
after ``kill_i``, it is accepted in the cycle after ``kill_done_o`` and
returns 8, because the load and the ``vsetvli`` were flushed.

At ``kill_done_o`` the instructions that got a response form a prefix of the
accepted ones, and the core counts every other accepted instruction as
flushed.

A detected trap (an illegal instruction at decode, or a fault found by a
pre-pass) stops everything younger. Nothing younger than the trapping
instruction is committed, so its trap response is the last response before
the next ``kill_done_o``, even when younger instructions were decoded before
the fault was found. Of two faulting loads in a row only the older responds.
The trapping instruction holds decode and dispatch until the next
``kill_done_o``, whether the kill came before or after the fault was found,
and that kill flushes every younger instruction. A trap that responds between
``kill_i`` and ``kill_done_o`` needs no second kill. The core takes that trap,
since it is older than everything the kill flushed.

A load that has issued a read has moved, so no read of a flushed load is
ever outstanding. ``kill_done_o`` does not wait for the data phase of
committed loads and stores, whose reads and writes may still be outstanding
then.

Translation port
================

The block asks the TLB for the translation of each page an instruction
touches, in element order, during the pre-pass. The data phase uses only the
translations its own pre-pass gathered and never asks again.

.. list-table:: ``tlb_req_t``
   :header-rows: 1
   :widths: 12 8 80

   * - Field
     - Width
     - Meaning
   * - ``id``
     - 3
     - request id, echoed in the response
   * - ``vpn``
     - 52
     - virtual address bits 63:12
   * - ``store``
     - 1
     - 1 for a store (write permission checked)

.. list-table:: ``tlb_rsp_t``
   :header-rows: 1
   :widths: 12 8 80

   * - Field
     - Width
     - Meaning
   * - ``id``
     - 3
     - id of the request answered
   * - ``ppn``
     - 36
     - physical page number
   * - ``huge``
     - 1
     - 1 for a 2 MiB page
   * - ``status``
     - 2
     - ``TLB_OK`` (0), ``TLB_PAGE_FAULT`` (1), ``TLB_ACCESS_FAULT`` (2);
       3 is never sent

The physical address is {ppn, vaddr[11:0]} for a 4 KiB page and
{ppn[35:9], vaddr[20:0]} for a 2 MiB page. At most 4 requests are outstanding.
The TLB answers every request, in request order, one or more cycles after the
request transfer. It may be asked for the same page more than once. A
response owed to a pre-pass that a kill has flushed, or to a pre-pass that
has stopped at a fault, is dropped.

AXI4 master
===========

The block is an AXI4 master with 256-bit data and 5-bit ids. Only the fields
in the tables below are driven. The integration ties the other AXI signals to
normal, non-secure, non-exclusive data access.

.. list-table:: ``axi_ar_t`` and ``axi_aw_t``
   :header-rows: 1
   :widths: 12 8 80

   * - Field
     - Width
     - Meaning
   * - ``id``
     - 5
     - reads 0 to 31, writes always 0
   * - ``addr``
     - 48
     - physical start address
   * - ``len``
     - 8
     - beats minus one
   * - ``size``
     - 3
     - always 5 (32 bytes)
   * - ``burst``
     - 2
     - always INCR (01)

.. list-table:: ``axi_r_t``, ``axi_w_t`` and ``axi_b_t``
   :header-rows: 1
   :widths: 20 8 72

   * - Field
     - Width
     - Meaning
   * - ``r.id``
     - 5
     - id of the read burst
   * - ``r.data``
     - 256
     - read data, byte k on bits 8k+7:8k
   * - ``r.resp``
     - 2
     - OKAY (00), SLVERR (10) or DECERR (11)
   * - ``r.last``
     - 1
     - last beat of the burst
   * - ``w.data``
     - 256
     - write data
   * - ``w.strb``
     - 32
     - byte strobes
   * - ``w.last``
     - 1
     - last beat of the burst
   * - ``b.id``
     - 5
     - always 0
   * - ``b.resp``
     - 2
     - OKAY, SLVERR or DECERR

Burst rules:

* Bursts are INCR with size 5 and never cross a 4 KiB boundary, so a burst
  has at most 128 beats. A start address that is not 32-byte aligned follows
  the AXI4 rules for unaligned transfers.
* Each read id has at most one outstanding burst, so at most 32 reads are
  outstanding. R beats of different ids may interleave in any order.
* Writes use id 0 only, at most 16 bursts are outstanding, and W data follow
  AW order. W beats may be presented before their AW transfer, as AXI4
  allows.
* Write strobes are set for exactly the bytes of active body elements.
  Reads may also cover bytes of prestart, inactive or tail elements, but only
  within a 4 KiB region that holds a byte of an active element of the same
  instruction.
* A read burst that covers a byte an older store writes (strobe set) is
  issued only after the B response of the burst writing that byte.
* A write burst that sets the strobe of a byte of an active element of an
  older load is issued only after that load has received all its read data,
  even if the load has not issued that read yet.
* ``axi_r_ready_o`` and ``axi_b_ready_o`` may be low.

A load writes the data returned whatever its ``resp``. SLVERR and DECERR on R
or B raise the bus-error interrupt.

Bus-error interrupt
===================

``bus_err_irq_o`` rises in the cycle after the transfer of an R beat or B
response with SLVERR or DECERR, if it was low. ``bus_err_addr_o`` then holds
the ``addr`` of that burst's AR or AW, and is meaningful only while
``bus_err_irq_o`` is high. Further errors while it is high are not recorded.
A pulse on ``bus_err_clear_i`` drops ``bus_err_irq_o`` in the next cycle,
unless an error is transferred in the same cycle as the clear. That error is
recorded afresh, so the interrupt stays high with the new address. If an R
error and a B error are transferred in the same cycle while the interrupt is
low, either address may be recorded.

The interrupt is imprecise. Write errors arrive after the store has retired,
and a load with a read error has usually retired too.

Idle
====

``idle_o`` is high when no accepted vector memory instruction is unfinished
(queued, decoded, in its pre-pass or in its data phase) and no AXI transaction
is outstanding. It falls in the cycle after a vector memory instruction is
accepted. A vector memory instruction that decode finds illegal is finished
once it leaves decode. Instructions that do not access memory do not affect
it. It may also be low for a few cycles after an instruction that a kill
discarded or flushed.

The core holds every scalar load, store, AMO and fence while ``idle_o`` is
low. A vector store responds before its writes are done, and a scalar access
must not pass it. In the cycle in which the core hands over a vector memory
instruction ``idle_o`` is still high, so the core also holds a younger scalar
access in that cycle. ``idle_o`` can stay low after ``kill_done_o`` while
committed loads and stores drain.

Reset
=====

``rst_ni`` is asserted asynchronously and released synchronously to
``clk_i``. Reset clears all control state and sets the CSRs to the reset
values in `Vector CSRs`_. The register file and data buffers are not reset,
so registers read before they are written hold unknown values.

While ``rst_ni`` is low, ``issue_ready_o``, ``resp_valid_o``,
``tlb_req_valid_o``, ``axi_ar_valid_o``, ``axi_r_ready_o``,
``axi_aw_valid_o``, ``axi_w_valid_o``, ``axi_b_ready_o``, ``kill_done_o`` and
``bus_err_irq_o`` are low and ``idle_o`` is high. Inputs other than
``rst_ni`` are ignored while it is low.

Each port shows ready as soon as the logic behind it can accept.
``issue_ready_o`` may still be low in the first cycle after the release and
is high from the second. An instruction that the core presents in the first
cycle is held by the handshake and accepted when ``issue_ready_o`` rises.

There is one clock domain. The core, the TLB and the AXI slave must be reset
together with the block, because an outstanding response that arrives after
the reset would match nothing the block expects. Instructions in flight at
the reset are lost without a response.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Issue transfer in the cycle of ``kill_i``
     - The instruction is discarded and gets no response.
   * - Response transfer in the cycle of ``kill_i``
     - It stands, because only committed instructions respond.
   * - Trap response and kill
     - The core kills after taking the trap response (or in the same
       cycle). If a trap response is pending when the core kills for an
       interrupt, it arrives before ``kill_done_o`` and the core takes it.
   * - Fault found after a kill
     - It belongs to a committed instruction, so it responds with a trap
       before ``kill_done_o``. No second kill is needed, and decode resumes
       after ``kill_done_o``.
   * - Two faulting memory instructions in a row
     - Only the older responds, with its trap. The kill flushes the younger.
   * - Kill two or more cycles before an uncommitted load or store would
       raise its first ARVALID or AWVALID
     - The burst is not raised and the instruction is flushed. A kill one
       cycle before the first ARVALID or AWVALID or later finds it
       committed, and it responds before ``kill_done_o``.
   * - Response backpressure during a kill
     - ``kill_done_o`` waits until the committed responses are taken.
   * - Load and store to one address
     - Program order. A younger load reads the older store's data, and a
       younger store does not change an older load's data. This holds
       through two virtual pages mapped to one physical page, because the
       check uses physical addresses.
   * - Two stores to one address
     - Program order. Both use AXI id 0 and their bursts are issued in
       program order.
   * - Two elements of one store to one byte
     - The byte of the last active element in element order remains.
   * - Vector store and younger scalar access to one address
     - Program order, because the core holds scalar accesses while
       ``idle_o`` is low.
   * - ``vxsat`` CSR access behind a saturating instruction
     - Program order. ``csrwi vxsat, 0`` after a saturating ``vsadd.vv``
       leaves 0.
   * - TLB response after a kill
     - Dropped if its pre-pass was flushed or has stopped at a fault.
       ``kill_done_o`` waits for it.
   * - Response backpressure
     - Responses are held in order and none is lost. Once the queues are
       full, ``issue_ready_o`` falls.
   * - Bus-error clear in the cycle of a new error
     - The new error is recorded, the interrupt stays high with its address.
   * - R and B errors in one cycle
     - Either address may be recorded.
   * - Issue in the first cycle after reset
     - Accepted in the first cycle ``issue_ready_o`` is high, at the latest
       the second cycle after the release.
   * - Kill with nothing in flight
     - ``kill_done_o`` follows two or more cycles later.
