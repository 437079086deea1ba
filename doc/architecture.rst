=======================
Matera-VPU architecture
=======================

Matera-VPU moves data in element groups of 256 bits, one 64-bit word from each
of four lanes, and every functional unit takes one group per cycle. Up to
eight decoded instructions are in flight at once. They chain on each other
group by group through a scoreboard kept per instruction, so a consumer can
start on the first group its producer writes. Memory instructions first run a
translation pre-pass over every page they touch, and nothing younger changes
architectural state until that pre-pass has cleared. This is what makes every
trap precise without any rollback.

The port-level behaviour is in the interface document. This document is how
we build it.

Block diagram
=============

::

             core                                           TLB
             |  ^                                           ^  |
             v  |                                           |  v
      +--------------+   uop    +--------------+  uop   +--------------+
      |  mvu_issue   |--------->|   mvu_seq    |------->| mvu_lsu_addr |
      |  queue,      |<---------|   8 slots,   |<-------|  pre-pass    |
      |  decode,     | slot info|   scoreboard,| result +--------------+
      |  CSRs,       | commit   |   commit     |               |
      |  retire      | pointer  |   pointer    |               | txn
      +--------------+          +--------------+               v
                                 |     ^      |         +--------------+
                         dispatch|     |      |approved | mvu_lsu_data |<-> AXI4
                                 v     |      v requests|  ROB, store  |
                 +-------------------+ |  +-----------+ |  data        |
                 | mvu_ialu mvu_imul |-+  |  mvu_vrf  | +--------------+
                 | mvu_fma  mvu_fdiv |<-->|  4 lanes, |<------>|
                 | mvu_perm          |    |  4 banks  |
                 +-------------------+    +-----------+

Operand requests from every unit, the two memory units included, pass
through ``mvu_seq``, which forwards them to ``mvu_vrf`` once the scoreboard
allows. Operands and writes go directly between the units and ``mvu_vrf``.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - ``mvu_issue``
     - issue port, 8-entry issue queue, decode and every legality check,
       vector CSRs, retire table, in-order responses, trap and kill handling
   * - ``mvu_seq``
     - 8 in-flight slots, scoreboard, commit pointer, in-order dispatch to
       the units, operand request checking
   * - ``mvu_vrf``
     - 4 lane slices of 32 x 128 bits, each in four 1R1W banks, operand
       arbiter, one operand queue per requester, v0 shadow copy, write
       arbitration
   * - ``mvu_ialu``
     - integer and fixed-point ALU, one group per cycle
   * - ``mvu_imul``
     - multiply, multiply-add, ``vsmul``, iterative divide and remainder
   * - ``mvu_fma``
     - 6-stage fused multiply-add, 4 FP64, 8 FP32 or 16 FP16 per cycle,
       widening forms
   * - ``mvu_fdiv``
     - per-lane divide and square root, conversions, estimates, compares,
       classify, min, max, sign injection
   * - ``mvu_perm``
     - reductions, slides, gathers, ``vcompress``, ``viota``, ``vid``, mask
       operations, scalar moves
   * - ``mvu_lsu_addr``
     - address generation and the translation pre-pass
   * - ``mvu_lsu_data``
     - AXI master, read reorder buffer, load realignment, store data and
       strobes

Instruction flow
================

An instruction passes five steps.

1. **Accept.** The issue queue takes one instruction per cycle while it has
   room.
2. **Decode.** ``mvu_issue`` decodes one instruction per cycle, in order,
   against a running copy of vtype, vl, vstart and vxrm. A resolve stage
   then turns register ranges into group masks and checks FP scalars, and a
   dispatch register hands the result on. ``vset*`` and the Zicsr
   instructions execute right there against the running copy and take only
   a retire-table entry. An illegal instruction takes a retire-table entry
   marked as a trap and stops decode. Everything else gets an in-flight slot
   in ``mvu_seq`` with a fully resolved micro-op (``uop_t``).
3. **Commit.** An instruction is committed when every older memory
   instruction has cleared its pre-pass and, if it is a memory instruction,
   its own pre-pass has cleared. ``mvu_seq`` keeps a commit pointer on the
   oldest memory instruction whose pre-pass has not cleared. Nothing younger
   than the pointer is dispatched to a compute unit or moves data. The
   pointer itself commits early, at its first bus request, which keeps the
   block making progress however often the core kills.
4. **Dispatch and execute.** ``mvu_seq`` takes one instruction per cycle, in
   order, into a free slot and hands it to its unit from a two-entry
   dispatch buffer, at the earliest in the next cycle. Units work through
   their instructions in order, group by group, and every step is approved
   by the scoreboard.
5. **Retire.** Responses leave the retire table in order, and only for
   committed entries. A compute instruction retires when it completes,
   since its flags and scalar result are known only then. A memory
   instruction retires as soon as its pre-pass has cleared, and its data
   phase may run on after the response. A slot is freed once its
   instruction has both retired and completed. The one exception is a slot
   whose pre-pass faulted, which is held until the next ``kill_done_o``
   (see `Traps, kill and reset`_).

The architectural CSR copy is updated in retire order, and the running copy
is reloaded from it after a kill. A CSR instruction that touches
``vxsat`` or ``vcsr`` waits at decode until every older instruction has
completed, because saturation is known only at completion. After a
fault-only-first load, decode waits until that load has committed, since its
pre-pass decides the new vl.

The instruction at the commit pointer may already move the elements its
pre-pass has cleared, because those are written whatever the rest of the
pre-pass finds. Once it has moved any element, it counts as committed and a
kill no longer flushes it. Without this rule a kill could flush
``vluxei64.v v8, (a0), v8`` after it had overwritten part of its own index
register, and the restart would read loaded data as indices.

A move is counted in the first cycle it can no longer be taken back, not at
the handshake, because a raised valid cannot be withdrawn. For both loads and
stores that is the grant of the first burst, one cycle before ARVALID or
AWVALID shows at the port, because the AR and AW channels leave
``mvu_lsu_data`` from registers that the grant sets. ``mvu_seq`` must set the
pointer's committed bit at the clock edge that ends the grant cycle. If it
learned of the move a cycle later, a kill in the next cycle would still see
the pointer uncommitted and flush a store that has already written memory.

``moved_valid`` leaves ``mvu_lsu_data`` from a register, so we send the report
a cycle ahead. When the load side or the store side first asks to move a
slot, ``mvu_lsu_data`` registers the report and holds the request. The
request is granted in a later cycle, once ``moved_valid`` is high or has
been. In the usual case the report is in ``moved_valid`` in exactly the cycle
of the grant, as before, and the first burst of every load and store leaves
one cycle later than it would with an unregistered report. A request that
loses its AR or AW slot in between keeps its report and is granted when it
asks again, so a slot may count as moved a few cycles before its first
burst, which only keeps it from being flushed.

A read changes no memory, so a load could wait longer before it counts as
moved, but counting it at its first read is what gives forward progress.
The pointer's first bus request needs only the translation of the page of
its first active element and, for an indexed access, that element's index
group, however many inactive elements come before it. So when two kills are
further apart than that, the pointer commits between them and then completes
whatever kills follow. Counting a load from its first register write would
not be enough. An ordered indexed load (``vloxei8.v``) fills its first group
one element per memory round trip, 32 elements at e8 or up to several
thousand cycles, and a core that takes an interrupt every few hundred cycles
would flush and reissue it forever. Every group write comes after the
load's reads, so its data phase still uses only translations its pre-pass
has cleared, and a fault that the pre-pass finds later still traps with the
elements below it written.

The price is paid in kill latency. ``kill_done_o`` waits for the response of
the committed pointer, which waits for its whole pre-pass. A strided or
indexed pre-pass runs ahead of its own data phase only by the translation
buffer (8 elements), the run register of ``mvu_lsu_addr_send`` and the issue
ring of the load side (8 runs), so it clears about 17 elements before the
data phase ends. For an ordered indexed load that means (vl - 17) memory
round trips. A ``vloxei8.v`` of 512 elements on a 200-cycle memory keeps
``kill_done_o`` about 100,000 cycles after ``kill_i`` (100,580 in the
top-level test ``mem_irq_progress``, killed just after the load committed).
Unordered accesses keep up to 32 reads in flight and are far quicker.

The kill meets the moves one cycle late, in the flush cycle. ``mvu_issue``
and ``mvu_seq`` register ``kill_i``, and the flush is computed in the
following cycle from state that already holds every move reported in the
``kill_i`` cycle. ``mvu_lsu_data`` also takes ``kill_i``, and it sends no move
report in the ``kill_i`` cycle or in the flush cycle and grants no first
burst in the flush cycle. A report sent in the ``kill_i`` cycle would reach
``mvu_seq`` in the flush cycle, too late to keep its slot, so the flush would
remove a slot that is about to move. Take a store whose first burst would be
granted in cycle t, with its report sent in cycle t - 1 and AWVALID at the
port from cycle t + 1. A ``kill_i`` in cycle t - 1 holds the report back and
flushes in cycle t, and the store is flushed without writing. A ``kill_i`` in
cycle t finds the report in ``moved_valid``, so the flush in cycle t + 1 finds
the pointer committed and keeps the store. The grant in cycle t goes ahead,
and the store raises AWVALID in cycle t + 1 and responds before
``kill_done_o``. A load behaves the same way with its first ARVALID.

Channels
========

Every channel is a valid/ready handshake unless its table or text says
otherwise.
The types are in ``mvu_pkg``.

Issue and sequencer
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 18 36

   * - Signal
     - From
     - To
     - Type
     - Meaning
   * - ``disp_valid/ready``, ``disp_uop``
     - issue
     - seq
     - ``uop_t``
     - decoded instruction, one per cycle
   * - ``disp_slot``
     - seq
     - issue
     - slot index
     - slot the uop takes if accepted this cycle
   * - ``slot_info[8]``
     - seq
     - issue
     - ``slot_info_t``
     - per slot: complete, pre-pass done, fault or trim with cause, tval
       and element, fflags, vxsat, scalar
   * - ``commit_ptr``
     - seq
     - issue
     - ``commit_ptr_t``
     - the pointer slot and whether it counts as committed
   * - ``retire_valid``, ``retire_slot``
     - issue
     - seq
     - slot index, no ready
     - the response of that slot was transferred in the cycle before
   * - ``flush``
     - seq
     - vrf, lsu_addr, lsu_data
     - ``flush_t``, no ready
     - in the cycle after ``kill_i``: every valid slot younger than the
       pointer, and the pointer slot unless committed

Both ``disp_valid`` and ``disp_ready`` come straight from registers, and
``disp_ready`` says only that ``mvu_seq`` has a free slot, room in its
dispatch buffer, no flush and no open fault. It cannot look at the uop, so
the rule that a compute uop waits behind an open pre-pass is applied by both
sides from ``commit_ptr``. A uop is transferred in a cycle with
``disp_valid`` and ``disp_ready`` high where it is a memory uop or
``commit_ptr.valid`` is low. It takes its slot (``disp_slot``) and its
retire-table entry in that cycle.

``uop_t`` carries everything a unit needs: unit and operation, SEW, LMUL and
the EEWs of destination (``eew_d``), first source (``eew_a``, vs1 or scalar)
and second source (``eew_b``, vs2), whether the destination is a mask, the
effective vl (whole-register and mask accesses resolved), vstart, vm, vta,
vma, register numbers, the scalar operand (already NaN-box checked for FP),
the stride, the resolved frm (never DYN), vxrm and the memory fields. It also
carries ``rd_groups`` and ``wr_groups``, the absolute masks of every group the
instruction may read and write. ``rd_groups`` includes v0 when masked and vd
when it is also a source. Both cover whole EMUL x NF ranges.

Micro-op conventions
--------------------

Decode resolves the special forms into the ordinary fields, so the units see
no whole-register or mask-access cases of their own.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Instruction
     - Fields
   * - Whole-register load or store (``vl<nr>re<eew>.v``, ``vs<nr>r.v``)
     - ``sew`` is the EEW (the encoded one for loads, 8 for stores),
       ``lmul`` is nr, and ``vl`` is the element count at that EEW,
       nr x 64 / (EEW / 8)
   * - ``vmv<nr>r.v``
     - ``sew`` is SEW, which is its EEW, ``lmul`` is nr, and ``vl`` is
       nr x 64 / (SEW / 8)
   * - ``vlm.v``, ``vsm.v``
     - ``vl`` is the byte count, ceil(vl / 8)
   * - Any load or store
     - ``src_a`` is scalar, with the base address in ``scalar`` and
       ``eew_a`` 64. ``rs2`` holds the stride and a store has vs3 in
       ``vd``. ``eew_d`` is the data EEW, except for indexed access, where
       ``eew_d`` is SEW and ``eew_b`` the index EEW. ``mem.eew`` is the data
       EEW for unit-stride and strided access and the index EEW for indexed
       access.
   * - FP scalar operand (.vf forms, ``vfmv.v.f``, ``vfmv.s.f``,
       ``vfmerge.vfm``)
     - ``scalar`` holds the value at SEW, zero-extended to 64 bits. A value
       that is not NaN-boxed at SEW becomes the canonical NaN of that SEW.
   * - ``vfmerge.vfm``, ``vfmv.v.f``
     - unit ``mvu_ialu``, with the operations of ``vmerge`` and ``vmv.v``,
       because they only move the checked scalar

``rd_groups`` and ``wr_groups`` mark whole registers, with three exceptions
in which only the first group of a register (2r) can hold live data and only
that group is marked:

* an operand of fractional EMUL, which fits in 256 bits;
* a mask register, whether v0 used as a mask or a mask source or
  destination of a compare or mask instruction, unless more than 256 mask
  bits can be live, which happens only at SEW 8 with LMUL 8;
* the single-element operands of reductions (vs1 and vd) and of the scalar
  moves.

Marking only the live group keeps an instruction from waiting on a hazard in
the other half of a register, which it never touches.

Dispatch and operands
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 18 36

   * - Signal
     - From
     - To
     - Type
     - Meaning
   * - ``unit_disp_valid[6]/ready``, ``unit_disp``
     - seq
     - units
     - ``disp_t``
     - slot and uop, one shared payload
   * - ``rq_valid/ready``, ``rq``
     - units
     - seq
     - ``op_req_t``
     - operand request per requester (``rq_e``)
   * - ``vrf_rq_valid/ready``, ``vrf_rq``
     - seq
     - vrf
     - ``op_req_t``
     - the same request, forwarded unchanged once approved
   * - ``slot_older[8]``
     - seq
     - vrf
     - bit matrix
     - ``slot_older[i][j]`` = slot j is older than slot i
   * - ``opnd_valid/ready``, ``opnd``
     - vrf
     - units
     - ``opnd_t``
     - operands of each request, in request order per requester
   * - ``rd_done[9]``
     - vrf
     - seq
     - ``rd_done_t``, no ready
     - groups whose last read by a slot has been performed

``unit_disp_valid`` and ``unit_disp`` come from the front entry of the
dispatch buffer in ``mvu_seq``, whose slot is already allocated. The second
entry takes the next uop while a unit refuses the front one, so one uop per
cycle reaches the units whenever they accept. Nothing is offered in the flush
cycle. An entry that the flush spares is offered again in the cycle after
it, and one that it flushes is dropped. A memory uop is not offered while a
pre-pass fault is open, because ``mvu_lsu_addr`` has already dropped every
instruction younger than the fault, and the kill that follows flushes it. For example a ``vfmacc.vv`` taken
from ``mvu_issue`` in cycle t is offered to ``mvu_fma`` in cycle t + 1, and
the next uop, taken in t + 1, follows in t + 2.

The requesters are ``RQ_IALU``, ``RQ_IMUL``, ``RQ_FMA``, ``RQ_FDIV`` and
``RQ_PERM`` for the compute units, ``RQ_LPX`` (pre-pass index and mask
reads) and ``RQ_LDX`` (data-phase index and mask reads) for ``mvu_lsu_addr``,
and ``RQ_LDW`` (load write permission) and ``RQ_STD`` (store data) for
``mvu_lsu_data``. Requests of one requester stay in order.

.. list-table:: ``op_req_t``
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``slot``, ``ctx``
     - requesting slot, and the unit's own tag, returned unchanged
   * - ``a``, ``b``, ``c``
     - three operand selectors (``opnd_sel_t``)
   * - ``mask_valid``, ``mask_base``
     - deliver the v0 bits from ``mask_base`` to the end of its
       32-element block, bit k for element ``mask_base + k``, with zeros
       past the block. ``mask_base`` is a multiple of 4, because a step of
       E elements starts on a multiple of E.
   * - ``mask_last``
     - last use of the v0 group holding ``mask_base``
   * - ``dst_valid``, ``dst_group``
     - the group this step will write, checked for WAR and WAW

.. list-table:: ``opnd_sel_t``
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``valid``
     - the operand is wanted
   * - ``read``
     - 1 reads ``group`` from the banks. 0 reuses the group this operand of
       this requester read last, to spread one group over several beats.
       Reuse is allowed only on an operand that the requester may spread.
   * - ``group``
     - absolute group number 0 to 63
   * - ``last``
     - the slot's last read of this group (releases WAR)
   * - ``eew``, ``ratio``, ``part``, ``sext``
     - spreading of a narrow source, below

With ``ratio`` r > 0, beat ``part`` p holds source elements p x M to
(p + 1) x M - 1 of the group, where M = (256 / eew) >> r. Each is placed at
the position of a destination element of EEW eew << r and zero-extended, or
sign-extended when ``sext`` is 1. With ratio 0 the group is delivered as it
is. For example ``vwadd.vv`` at SEW 16 reads a source group of 16 elements
once and gets it as two beats of 8 sign-extended 32-bit elements (ratio 1,
parts 0 and 1). A request with only a destination is legal. Loads use it to
get write permission, and the register file answers it with an empty
``opnd_t``.

Writes and completion
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 18 36

   * - Signal
     - From
     - To
     - Type
     - Meaning
   * - ``wr_valid/ready``, ``wr``
     - units
     - vrf
     - ``wr_req_t``
     - one write port per unit (``wp_e``)
   * - ``wr_done[6]``
     - vrf
     - seq
     - ``wr_done_t``, no ready
     - the bank write was performed this cycle
   * - ``cpl_valid[6]``, ``cpl``
     - units
     - seq
     - ``cpl_t``, no ready
     - the instruction has finished, with its fflags, vxsat and scalar

A write is one of three kinds. ``WR_FULL`` writes a group with byte enables.
``WR_NARROW`` writes half a group: lane l supplies 32 bits in
``data[64l +: 32]`` with enables ``be[8l +: 4]``, and they land in half
``half`` of the group, in lane 2 x half + l / 2, bytes 4 x (l mod 2) to
4 x (l mod 2) + 3. ``WR_MASK`` writes mask bits ``data[31:0]`` with bit
enables ``be[31:0]`` at bit ``bit_offset`` of the group, which is a
multiple of 4. ``last`` marks the slot's final write to that group. A step
that carries ``last`` but has no active element is still sent, with every
enable off, so that the group is reported written. There is one write per
bank per cycle. A read granted in the cycle after ``wr_done`` sees the
write. A unit reports completion only after the register file has performed
its last write.

Memory
------

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 18 36

   * - Signal
     - From
     - To
     - Type
     - Meaning
   * - ``prepass_valid``, ``prepass``
     - lsu_addr
     - seq
     - ``prepass_t``, no ready
     - pre-pass result: ``PP_CLEAR``, ``PP_FAULT`` (cause, tval, element)
       or ``PP_TRIM`` (new vl)
   * - ``moved_valid``, ``moved_slot``
     - lsu_data
     - seq
     - slot index, no ready
     - first irreversible move of a slot, reported in the cycle its first
       burst is granted
   * - ``txn_valid/ready``, ``txn``
     - lsu_addr
     - lsu_data
     - ``mem_txn_t``
     - one contiguous physical byte run, mapped onto consecutive bytes of
       its register group, or onto the field registers for a unit-stride
       segment access. A run still presented in the flush cycle of its slot
       is withdrawn after it, taken or not.
   * - ``lsu_kill_busy``
     - lsu_addr
     - issue
     - level
     - a TLB request is still without its response
   * - ``mem_idle`` (issue, seq), ``idle`` (lsu)
     - units
     - top
     - level
     - ANDed into ``idle_o``

Element layout and register file
================================

Register r holds groups 2r (bytes 0 to 31) and 2r + 1 (bytes 32 to 63), and
group numbers 0 to 63 are used as absolute addresses everywhere inside. At
EEW e, element i of a register group lies in group (first group) +
i div (256 / e), lane (i mod (256 / e)) div (64 / e), slot i mod (64 / e).
Lane l holds bytes 8l to 8l + 7 of each group, which is the memory byte
order, so unit-stride data needs only rotation. For example, element 5 of v2
at SEW 32 is in group 4, lane 2, slot 1.

Widening, narrowing and extension move data between lanes. That move happens
in the operand queues (spreading) and at write-back (narrow writes), never
inside a unit.

Each lane slice holds four 1R1W banks of 16 x 64 bits, and a group uses the
same bank in all four lanes. With ``r`` the register number (group >> 1):

* bank = {r[4] ^ r[1], r[3] ^ r[2] ^ r[0]}
* address in the bank = {r[4:2], group[0]}

These are ``bank_of`` and ``bank_addr_of`` in ``mvu_pkg``. The hash puts
these registers in each bank:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bank
     - Registers
   * - 0
     - v0 v5 v9 v12 v18 v23 v27 v30
   * - 1
     - v1 v4 v8 v13 v19 v22 v26 v31
   * - 2
     - v2 v7 v11 v14 v16 v21 v25 v28
   * - 3
     - v3 v6 v10 v15 v17 v20 v24 v29

Two register groups of the same LMUL share a bank at some offset when their
registers at that offset share a bank. The pairs below share a bank at every
offset, which follows from the hash. Every pair not listed shares none.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - LMUL
     - Conflicting
     - Pairs
   * - 1 and below
     - 112 of 496
     - two registers of the same bank (table above)
   * - 2
     - 24 of 120
     - v0/v12 v0/v18 v0/v30 v2/v14 v2/v16 v2/v28 v4/v8 v4/v22 v4/v26
       v6/v10 v6/v20 v6/v24 v8/v22 v8/v26 v10/v20 v10/v24 v12/v18 v12/v30
       v14/v16 v14/v28 v16/v28 v18/v30 v20/v24 v22/v26
   * - 4
     - 4 of 28
     - v0/v12 v4/v8 v16/v28 v20/v24
   * - 8
     - 0 of 6
     - none

A plain "register modulo 4" mapping would make every aligned pair conflict
from LMUL 4 up, because aligned groups share their low register bits.

v0 is kept as a shadow copy beside the banks. A masked step gets its 32 mask bits
with its operands and needs no bank read for them. v0 is still scoreboarded
like any other register. Writes from all units pass a write arbiter with one
write per bank per cycle. ``mvu_fma`` and ``mvu_imul`` cannot stall their
pipelines, so they hold results in a write-back buffer and request operands
only while their own credits, returned by each write handshake, cover every
result in flight.

Operand collection
------------------

Each requester keeps its accepted requests in a short row of positions,
oldest first, and has one queue for each operand it reads. Every operand
walks the positions in request order with a pointer of its own. At each
position it reads its group from the banks, spreads the group its last read
left behind (``read`` = 0), or passes the position when the request leaves the
operand out. A read lands, spread, in the operand's queue entry in the cycle
after its grant. A position is pushed once every operand has passed it, and
its beat is offered in the next cycle, so a request whose reads are granted in
the cycle it is accepted gives its beat two cycles later. The mask window is
taken from the v0 shadow at the push. The WAR release (``rd_done``) of the
position leaves from a register in the cycle after the push, which is the
earliest cycle its beat can leave too. Pushes go in request order, one per
cycle.

Because the operands walk apart, one operand can read ahead of the others
while the head request still waits for a lost read, and the requester takes
further requests while it has free positions. A request is accepted only
after the sequencer has approved it, so a read made ahead of its step has
passed the scoreboard like any other, and nothing reads a group that its
producer has not written.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Requester
     - Operands read
     - Queue entries
     - Positions
   * - ``RQ_FMA``
     - a, b, c
     - 2, 4, 2
     - 5
   * - ``RQ_IMUL``
     - a, b, c
     - 2 each
     - 3
   * - ``RQ_IALU``, ``RQ_FDIV``, ``RQ_PERM``
     - a, b
     - 2 each
     - 3
   * - ``RQ_LPX``, ``RQ_LDX``, ``RQ_STD``
     - a
     - 2
     - 3
   * - ``RQ_LDW``
     - none
     -
     - 3

Two entries give one beat per cycle while the operands read in lockstep. The
FMA's vs2 queue has four, so vs2 can run two groups ahead of the accumulator.
One group of lead is not enough, because both groups of a register sit in one
bank, and the copies described below need the same four entries at LMUL 2.
The row has one position more than the deepest queue, because
``rq_ready`` is registered and a request must be taken in every cycle of a
stream.

The operand arbiter grants each bank to the oldest requesting slot
(``slot_older``), so a younger instruction never starves an older one. A
requester bids with the slot of its oldest position not yet pushed, for the
reads of all its operands, so a read made ahead across an instruction
boundary borrows the older instruction's age, for at most the depth of its
queue. Each operand bids only while its queue has an entry free after this
cycle. A unit's ``opnd_ready`` can depend on its own write handshake in the
same cycle, so the bids do not wait for it. An operand whose queue is full
bids as if the head beat leaves, and when the beat stays the grant is dropped
and the read is made again. If the unit held its beat in the previous cycle,
such a bid yields on its bank to every other bid, so a stalled unit only takes
banks that no other requester wants.

When operands of one requester want different groups of one bank, only one of
them bids. Each operand has a key of twice its position, plus three when it
reads the first group of a register (an even group number), and the lowest
key goes first, the lower operand on a tie. Operands that name the same group
share its read and its lowest key. So the operand further behind usually reads
first and the lead shrinks without a lost beat. The exception is an operand
one position behind on the first group of a register. Its second group would
meet the leader in the same bank again, so the leader reads first and the
lead grows to two positions, after which the pair no longer meets.

For example, ``vfmacc.vf v12, f0, v0`` at LMUL 4 reads vs2 from groups 0 to 7
and the accumulator from groups 24 to 31, in the same bank at every step.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Cycle
     - vs2 (b)
     - Accumulator (c)
   * - 0
     - group 0, bank 0
     - waits, bank 0 taken
   * - 1
     - group 1, bank 0
     - waits, bank 0 taken
   * - 2
     - group 2, bank 1
     - group 24, bank 0
   * - 3
     - group 3, bank 1
     - group 25, bank 0
   * - 4
     - group 4, bank 2
     - group 26, bank 1

The first beat is offered in cycle 4 instead of 2, and every later beat
follows one cycle apart, also into the next instruction on the same pair.

The FMA's vs2 walker can also take a group from its own queue instead of the
banks. When one of the two oldest entries of its queue holds a plain read
(ratio 0) of the group the walker wants, that word is taken into the
operand's reuse register, which also serves ``read`` = 0, and lands in the
walker's entry in the next cycle as a read would. No bank is read. A
register-blocked kernel keeps one vs2 for several instructions, so at LMUL 2
the same group comes back every four steps, which is exactly the reach of a
four-entry queue once vs2 leads by two groups. From then on vs2 reads no
bank at all and every accumulator has its bank to itself, whatever pairs the
instructions form. At LMUL 1 the group comes back every two steps and below
LMUL 1 at every step, so a smaller lead is enough. At LMUL 4 and 8 it comes
back only after eight steps, and vs2 is read every time.

The copy is made only for a position the sequencer has already approved, like
any read. Each entry is marked stale by a bank write of its group from the
cycle of its read on, and a stale entry is never copied. The cycle of the read
counts, because a read and a write of one word in the same cycle return the
old word. A position that the scoreboard let in after a write of its group
therefore always reads the banks.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Cost
   * - vs2 and accumulator of a listed pair at LMUL 2 or 4, in a stream
       that starts in lockstep
     - two cycles at the start, then one beat per cycle
   * - any pair at LMUL 2 and below on the FMA, once vs2 is the previous
       instruction's and has built its lead
     - none, vs2 is copied from its queue
   * - a listed pair after another instruction whose accumulator ends in the
       bank where the next vs2 starts
     - two cycles at the boundary
   * - a pair not listed, after a lead built on a listed pair
     - none, the lead is given up while the accumulator keeps reading
   * - two registers of one bank at LMUL 1 and below, when vs2 is not
       copied
     - one beat every two cycles, because every step reads that bank twice
   * - a listed pair on any other requester (two entries per operand)
     - one cycle at every step, because no operand can lead by two groups

In the register-blocked ``vfmacc.vf`` kernel at LMUL 4, with six
accumulators taking turns on two vs2 sources, a listed pair costs two cycles
where it follows an instruction that needs no lead, and nothing else. At LMUL 2
an instruction has only four steps, so without the copy those two cycles
would weigh twice as much. A lead that has to move between two and zero
groups from one instruction to the next would cost two cycles in every
round of the kernel, because a walker can only gain lead while the other
operand loses a beat. With the copy the kernel pays the two cycles once,
when vs2 first meets an accumulator in its bank, and again only where vs2
changes.

Scoreboard
==========

The scoreboard sits in ``mvu_seq`` and is kept per slot as group masks:

* ``dst``, the groups the slot may write (``uop.wr_groups``);
* ``rd_pend``, the groups it has still to read (``uop.rd_groups``), cleared
  bit by bit by ``rd_done`` and all at once at completion;
* ``written``, set by ``wr_done`` with ``last`` = 1;
* ``complete``.

A request of slot s is forwarded to the register file only when all of these
hold:

* RAW: for every source group g read with ``read`` = 1, and for the v0 group
  of the mask, no valid slot t older than s has ``dst[t][g]`` and neither
  ``written[t][g]`` nor ``complete[t]``;
* WAW: the same condition for the destination group;
* WAR: no valid slot t older than s has ``rd_pend[t][g]`` for the
  destination group g.

A read counts for WAR only at its last use (``last``, ``mask_last``). A v0
group used as a mask is last used by the last step whose elements lie in it.
A unit therefore sends no ``last`` on a source read of a v0 group that the
mask of the same or a later step still reads (``vsub.vv v24, v0, v8, v0.t``),
and the group is released by ``mask_last``, or at completion when vl ends
before the mask reaches it.
Two sources that share a group but cover different registers read it in
different steps. In ``vfwadd.w.vv v16, v4, v4`` at e16 m2 the wide vs2 reads
group g at step g, while the narrow vs1 reads it at steps 2g and 2g+1, so the
last read of vs2 would release the group while vs1 still needs it. The issue
unit marks such an instruction (``uop.rd_hold``) when two of its read ranges
differ and overlap, and the scoreboard then ignores its ``rd_done`` and frees
its reads at completion. The case is rare, because the specification reserves
reading one register at two widths, and the block executes it as Spike does.
The index and mask operands of a memory instruction are last used by its data
phase, not by its pre-pass. These conditions only ever clear over time, so a
request once approved stays valid while it waits for a bank.

An instruction with no active element, whose ``vstart`` is at or past its
element count, reads and writes no register, so the resolve stage of
``mvu_issue`` gives it empty ``rd_groups`` and ``wr_groups`` and it holds
nothing here. It still takes a slot and completes in order in its unit. The
element count is ``uop.vl``, which is vl for most instructions, the
whole-register count for whole-register accesses and ``vmv<nr>r.v``, and
ceil(vl / 8) for ``vlm.v`` and ``vsm.v``. ``vmv.x.s`` and ``vfmv.f.s`` keep
the first group of vs2, because they read element 0 whatever vl and
``vstart`` are. For example, ``vfsqrt.v v4, v2`` with vl 0 behind a long
``vfdiv.vv v8, v16, v24`` completes after the divide, but a younger
``vadd.vv v6, v4, v4`` reads v4 at once. A simulation assertion in
``mvu_seq_sb`` checks that no unit sends a request or a write for such a
slot. Instructions whose body turns out empty only in their unit, such as a
``vslideup`` by vl or more, keep their groups until they complete.

We check every older writer of a group instead of recording one producer per
operand at dispatch. Two writers of one group can be in flight at once
(``vfmacc.vf v8, f0, v16`` twice around a reader), a producer at LMUL 8 and
one at LMUL 1 can cover the same group, and a segment load writes its fields'
groups in an order that no single counter follows. A recorded producer or a
per-register count gets each of these wrong, and the mask check gets them all
right without special cases. A group that a short instruction skips (its
tail) is not in ``written``, but the slot becomes ``complete`` only after its
last write, and any older writer that has not written the group still blocks
the reader. An empty instruction has the group in neither mask, so the older
writer blocks the reader directly. A short producer therefore never hides an
older long one.

Because the checks are made when the operands are read, writes never wait on
a hazard and a compute pipeline never stalls on one. Loads are the exception,
since their data arrive late. A load group leaves the reorder buffer only
after its write-permission request (``RQ_LDW``, destination only) has been
approved. For readers in group order, the write that makes a group readable
and the consumer's first read grant of it are at most 3 cycles apart.

Arithmetic units
================

Every arithmetic unit keeps its dispatched instructions in order and steps
through them one destination group at a time, with one operand request per
step. Narrow sources arrive already spread by the register file, so a
widening operation runs as a single-width operation at the destination width
on exactly widened operands. Only active body elements are written, and
fflags and vxsat are the OR over exactly those elements.

In ``mvu_ialu``, ``mvu_imul``, ``mvu_fma`` and ``mvu_fdiv`` an instruction
with no active element (vl 0, or a ``vmv<nr>r.v`` whose vstart is at or past
vl) takes no step, and in ``mvu_imul`` and ``mvu_fma`` no write-back credit
either. It is marked finished at dispatch, and completions leave in dispatch
order from a queue of slots, so it completes only after every older
instruction of its unit. A last step that drains in the cycle in which such
an instruction leaves is marked finished as well and completes one cycle
later. Other instructions lose no step and no write cycle to it. Because
an empty instruction holds no group in the scoreboard (see `Scoreboard`_), a
later reader or writer of its registers does not wait for its completion.

``mvu_ialu`` computes a step across the four lanes in one stage and writes it
in the next. Fixed-point steps take one more stage, in which the vxrm rounding
increment is added and the result saturated or clipped, so a plain step right
behind a fixed-point step waits one cycle. Plain steps keep their depth, which
keeps the 3-cycle chaining figure. The execute stage waits when the register
file refuses a write, and an operand that arrives then is held in a skid
register. ``opnd_ready`` is simply "skid register empty", so the stall never
reaches the register file in the same cycle, and an operand that meets a free
execute stage passes the skid without a cycle of its own.

``mvu_imul`` and ``mvu_fma`` cannot stall their pipelines. Each holds its
results in a write-back buffer and takes a step's operands only while it
holds a credit for the step's result. A credit returns with every write
handshake. The buffer is 32 groups deep in ``mvu_fma``, where it sits in the
RAM wrapper, and it covers the round trip from operand request to register
file write, so a stream of steps never waits for a credit. Every step of
these two units writes a whole group with ``last`` set, so the write valid is
the buffer's own valid register.

``mvu_imul`` computes its ``opnd_ready`` one cycle ahead into a register,
from its credits and from what its operand stage will hold. A credit that a
write returns can then only be spent in the next cycle, so the unit has five
credits. Its buffer is a write register with a 4-entry queue behind it. A
result goes straight into the write register when the queue is empty, so the
register adds no latency.

``mvu_imul`` has one radix-4 Booth array of 64 x 64 bits per lane, which also
serves two 32 x 32, four 16 x 16 or eight 8 x 8 products with the carries cut
at element boundaries. Its three stages are the carry-save tree, the final
add, and the choice of the low or high half or the ``vsmul`` rounding and
saturation. ``vnmsac`` and ``vnmsub`` are computed as ~(p + ~c), which needs
no negated product. Divide and remainder use a radix-4 restoring divider per
lane against D, 2D and 3D, one element per lane at a time. An element takes
SEW / 2 + 3 cycles, so a group at SEW 64 takes 35 cycles. The divider holds
the unit's operand stage, so results stay in order.

``mvu_fma`` has six stages: the multiplier array with the exponent logic,
the alignment of the addend and its merge into the carry-save rows, the
wide add, the magnitude, the normalization and the rounding. Each lane has
one 53 x 53 array shared by all formats (one FP64, two FP32 or four FP16
products). Every element has its own unpacking front and its own rounding,
while alignment, the wide add, magnitude and normalization run on one
165-bit frame that is split into one, two or four sections by the format.
Subnormal inputs and outputs take the same path as normal ones. ``vfadd``,
``vfsub`` and ``vfmul`` run through the same pipeline as the fused forms.

``mvu_fdiv`` runs every operation except divide and square root through a
three-stage pipeline per lane (unpack and normalize, align, round and pack)
with element slices of 64, 32, 16 and 16 bits, one group per cycle. The
estimates ``vfrec7`` and ``vfrsqrt7`` read a constant table generated from the
specification's tables by ``rtl/gen_fdiv_est_table.py``. Divide and square
root use one iterator per lane, a radix-2 SRT recurrence with a carry-save
remainder that retires two quotient digits per cycle. Subnormal operands are
normalized in the datapath, so they take no longer than normal ones. FP16
elements pass through the lane's iterator one after another, so a group takes
32 cycles at FP64, 34 at FP32 and 44 at FP16. The unit's later instructions
wait behind a running divide, in order. Like ``mvu_ialu``, the unit has a
skid register in front of its capture stage, so ``opnd_ready`` comes from a
register.

Permutation unit
================

``mvu_perm`` holds three engines behind one set of unit channels: reductions
(``mvu_perm_red``), data moves (``mvu_perm_move``) and mask operations with
the scalar moves (``mvu_perm_mask``). An instruction goes to its engine only
while the other two are idle, so requests, operands, writes and completions
stay in program order and the channels are an OR of the engines' outputs.
The unit reads operands a and b only.

Every port of ``mvu_perm`` is registered. Requests and writes leave from a
register each, which takes the next request or write from the engines while
it is empty or being emptied, so it costs a cycle of latency but no rate.
A micro-op goes straight to its engine and lands in a skid register only
when the engine cannot take it. Operand beats pass through two registers,
the head that the engines read and a spare that takes a beat arriving while
the head waits, so an operand reaches the engine a cycle after its handshake
and still one beat per cycle. The ready of either channel is the empty flag
of the skid or spare register. An engine reports a completion
once its last write is in the write register, so the completion waits in a
hold register while that write waits for the register file. It leaves one
cycle after the handshake of its last write at the earliest, as in the other
units. Every engine decides a completion only in a cycle where its write
ready is high, including the instructions that write nothing (vl 0 and the
scalar results), so no second completion can arrive while one is held and
completions stay in program order.

The reduction engine holds one instruction at a time. It requests vs2 in
group order, one request per source group (two beats for a widening form),
with vs1 on the first request and vd on the last. Integer beats are reduced
as they arrive. Inactive elements take the identity of the operation, and the
beat is folded into a 256-bit accumulator, so an integer reduction takes one
group per cycle. After the last beat the accumulator is halved down to one
element and vs1[0] is added. FP beats are walked one active element per
cycle, each widened first by the widening forms, into its accumulator
through the single three-stage adder (``mvu_perm_fadd``, one 64-bit datapath
for all formats). Adds of different accumulators overlap in the adder, and
results are forwarded to a waiting add. The accumulators are kept by slot and
lane, so the unordered tree below is a pairwise reduction of that index run
through the same adder, with vs1[0] added last. ``vfredmin`` and
``vfredmax`` use the same walk with the adder's min and max, since their
result and flags do not depend on order. The ordered sums send every element
to one accumulator that starts from vs1[0], so they take FADD_STAGES + 2
cycles per active element.

The move engine holds up to two instructions. Slides and ``vcompress`` share
a two-stage path. The first stage is a compaction network that moves the kept
bytes of a group down towards byte 0. ``vcompress`` keeps the bytes that its
vs1 mask selects (vs1 is read with every step), and a slide keeps every
source byte except those past VLMAX of a fractional group, which become zero.
The second stage rotates the group by a byte amount and merges it with the
bytes held from the step before. A slide rotates each source group by its
offset and holds it for the next destination group, so slides write one
destination group per cycle. A slide-up by OFFSET starts at destination group
q = OFFSET x SEW / 256 and reads source group d - q for destination group d,
in group order. A slide-down reads group q once to prime the funnel and then
group q + d + 1 for destination group d, a lead of q + 1 groups.
``vcompress`` rotates each packed group up to the fill level of its
accumulator and writes the accumulator when it fills, and once more at the
end, at one source group per cycle.

``vrgather`` and ``vrgatherei16`` first copy the source register group into a
buffer with one copy per lane (four 16 x 256-bit RAMs). Each index group then
stays on the operand channel while every lane reads one element per cycle,
and it is taken with the last read. The .vx and .vi forms copy only the group
that holds the selected element. Gather and compress reads never carry
``last``.

The mask engine steps one mask group (256 bits) per request for the mask
logic, ``vcpop``, ``vfirst`` and ``vmsbf``/``vmsif``/``vmsof``, and one
destination group per request for ``viota`` and ``vid``. Each operand beat
is computed where it stands in the unit's operand head register, which
holds it until the step moves into the write register. A running count, a found bit and the first
index are carried from step to step. A masked mask result reads v0 as
operand b. An unmasked mask result is written as whole bytes with byte
enables, plus one ``WR_MASK`` run when the body ends inside a byte. A
masked ``vmsbf``, ``vmsif`` or ``vmsof`` writes one ``WR_MASK`` run for every
32-bit window with an enabled bit, so it takes up to eight writes per group.
The scalar of ``vmv.s.x`` and ``vfmv.s.f`` has one register, so dispatch to
the engine waits until that beat has been computed. A vl 0 instruction
completes only after the steps of older instructions are written. Scalar
results travel with the completion.

Unordered reduction tree
========================

``vfredusum`` and ``vfwredusum`` add in one fixed order, which the reference
model copies. The widening forms first widen each element exactly and then
use the tree at the doubled width, so in the description below W is SEW for
the single-width forms and 2 x SEW for the widening ones. With n = 256 / W
elements per group and k = 64 / W slots per lane, element i goes to
accumulator j = i mod n, which belongs to lane j div k and slot j mod k.

1. Each accumulator adds its elements in increasing i, that is across groups
   in group order: a[j] = ((e[j] + e[j+n]) + e[j+2n]) + ...
2. For each slot s, the lanes are added as
   t[s] = (a[s] + a[k+s]) + (a[2k+s] + a[3k+s]).
3. The slots are added pairwise by index.
4. The scalar vs1[0] is added last.

.. list-table::
   :header-rows: 1
   :widths: 8 8 8 76

   * - W
     - n
     - k
     - Tree after the accumulators
   * - 64
     - 4
     - 1
     - r = (a0 + a1) + (a2 + a3), result = r + vs1[0]
   * - 32
     - 8
     - 2
     - t0 = (a0 + a2) + (a4 + a6), t1 = (a1 + a3) + (a5 + a7),
       r = t0 + t1, result = r + vs1[0]
   * - 16
     - 16
     - 4
     - ts = (as + a(4+s)) + (a(8+s) + a(12+s)) for s = 0 to 3,
       r = (t0 + t1) + (t2 + t3), result = r + vs1[0]

For example, ``vfredusum.vs`` at SEW 64 with vl 10 and all elements active
gives a0 = (e0 + e4) + e8, a1 = (e1 + e5) + e9, a2 = e2 + e6, a3 = e3 + e7,
then ((a0 + a1) + (a2 + a3)) + vs1[0]. FP16 widening (``vfwredusum`` at SEW
16) uses the W = 32 row on the FP32 values.

Inactive and tail elements are skipped, never replaced by an identity. An
add whose two inputs are both live rounds in the instruction's frm and raises
flags as usual. A node with one live input passes it through without rounding
and without flags, and a node with none is dead. When no element is active
the result is vs1[0], canonicalized, with NV raised if it is a signaling NaN
(see the interface document). With vl 0 nothing is written.

Spike adds unordered sums in element order. Whole-program runs against Spike
therefore use unordered FP reductions only on data whose sum is exact in any
order, and the reference model checks the rest.

Memory pipeline
===============

Pre-pass
--------

``mvu_lsu_addr`` takes memory instructions in program order. For each one it
first walks the element addresses in element order, checks alignment, and
requests one translation per page touched (4 KiB or 2 MiB, as the TLB says).
TLB requests of several instructions are pipelined, up to 4 outstanding, so
a TLB hit does not stall the stream. The pre-pass stops at the lowest
faulting element i and reports ``PP_FAULT``, or ``PP_TRIM`` with vl = i for a
fault-only-first load with i > 0. Otherwise it reports ``PP_CLEAR``. A trap
response therefore leaves before the data phase moves the elements below i,
and "elements below i written" still holds because those elements are
committed. The pre-pass reads index and mask operands through ``RQ_LPX`` and
does not release them for WAR.

The walker (``mvu_lsu_addr_walk``) cuts each instruction into steps. A
unit-stride access steps a 4 KiB page or a mask word at a time. Strided,
indexed and segment accesses step one active field element at a time, with
addresses from the element stepper (``mvu_lsu_addr_elem``), which holds the
address of the current segment. The stepper passes a run of inactive elements
inside a mask word or index group in one step, and a mask word or index group
with no active element in one cycle. A masked access therefore asks for the
page of its first active element after about one cycle per mask word or
index group of leading inactive elements, not one per element. A mask word
holds 32 elements, and an index group 32, 16, 8 or 4 at index EEW 8, 16, 32
or 64. A strided stepper adds the distance passed times the stride to its
address with a serial shift-add multiply, one bit of the distance per cycle,
after the skipping stops. For example, a ``vlse8.v`` at vl 512 whose only
active element is 511 passes mask words 0 to 14 in a cycle each and elements
480 to 510 in one step, multiplies the 511 elements passed by the stride in
9 cycles, and asks for the page of element 511 about 25 cycles later than it
would for element 0. With no mask bit set, the same load passes its
16 mask words in about 16 cycles, clears its pre-pass and responds about as
soon as a masked ``vle8.v``.

Translations gathered by the pre-pass are kept in a translation buffer, and
the data phase uses only these, so it cannot fault. When an instruction
touches more pages than the buffer holds (strided and indexed access), the
pre-pass runs ahead of the same instruction's data phase by the buffer depth,
and the commit pointer still waits for the whole pre-pass. The pre-pass
engine and the data-phase address engine are separate, so a younger
pre-pass waiting for index operands never blocks an older data phase.

Data phase
----------

The address side turns each instruction into contiguous physical byte runs
(``mem_txn_t``) for ``mvu_lsu_data``. That unit runs the data phases of up to
four loads and four stores at once, in program order per kind. A 40-cycle
memory needs about 46 beats in flight for 80 % of a channel, and a single
``vle64.v`` at LMUL 8 has only 16. Reads use up to 32 AXI ids and return in
any order into a reorder buffer, which is drained in order, realigned and
written to the register file one group per cycle. Writes use one id, so
writes to one address complete in program order. Bursts never cross 4 KiB,
and write bursts have at least 3 beats where the access allows, since 16
outstanding writes must cover the memory latency.

A load run enters three structures at once. The issue ring (8 runs) holds
it until its read bursts are asked for. The run ring (32 runs) holds what
the drain needs until its beats have been merged into groups. The
permission queue (8 entries) holds the range of groups it writes, and runs
that continue the newest range extend it, so a 64-bit strided load needs
one entry per group rather than one per element. Write permissions
(``RQ_LDW``) are asked for from that queue in write order. The register file
holds only three permissions per requester, and they are consumed by the
writes, so the permission side can run only a few groups ahead of the data.
Keeping it apart from the issue ring lets read bursts go out at one per
cycle while the permissions wait, and a 20-cycle memory then sees one
element read per cycle.

Every ring keeps a run until each pointer that works on it has passed. An
earlier design asked the permissions from the run ring itself, whose head
moves when the drain has merged a run, and the drain can merge a run before
its permission has been asked for, because the merged group only waits for the
permission at the register file write. With the ring cut to 4 runs the head
then overtook the permission pointer, a new run overwrote the entry it was
about to read, and it asked for groups of the wrong run under the wrong slot.
In ``unit/lsu flush_busy 6`` one of those requests waited for a group that an
older load had not yet written, and every later permission request waited
behind it. The unit testbench runs a set of tests with every load ring cut to
4 runs and the permission queue to 2 entries, and assertions in
``mvu_lsu_load`` check that the read side's run is still in the run ring.

The same sizes are checked formally by a bounded model check of
``mvu_lsu_load`` alone (``load.sby`` in the unit testbench), against a
register file that returns permissions in order and a memory that returns
beats in any order and at any time. Its runs belong to one field each, so
segment accesses are left out. On the earlier design it finds the permission
pointer behind the run ring head after 8 cycles. On this one it finds no
run outside its ring and no write under another group's permission within
11 cycles, which is long enough for the run ring to wrap.

The store side has an issue ring of 8 runs, which a run leaves once its
store data reads (``RQ_STD``) and its write bursts are decided, so the bursts
can run that far ahead of the data reads.

Strided and indexed accesses leave ``mvu_lsu_addr`` as one run per active
element, and a strided or indexed segment access as one run per active field
element, in element order and within a segment in field order. Inactive
elements get no run. Unit-stride segment accesses move in longer runs (see
the next section). For field f the run names the field's own register group (vd + f x EMUL,
or vd + f for a fractional EMUL), so the data unit finds the mask bits of the
group from the run alone. Each field element has its own translation buffer
entry, so a fault in field f of segment i still sends the runs of fields 0
to f - 1 of segment i before the closing run. A one-beat load run that falls
in the 32-byte line its predecessor of the same load read last reuses that
beat instead of reading again, so small strides read each line once. Single-element store runs give one AW per cycle until 16
writes are open. The index and mask groups of these accesses are read by the
pre-pass and released for WAR when the instruction completes.

A load completes (``cpl`` on ``WP_LSD``) once every group has been written.
A store completes once all its write beats have been sent, without waiting
for the B responses, so its slot can be freed and reused early. We keep
tracking the outstanding write responses in ``mvu_lsu_data`` itself,
independent of slots, because they still matter in three places: a younger
overlapping load waits for them (below), ``idle_o`` stays low until they
have arrived, and an error among them raises the bus-error interrupt.

Unit-stride segment accesses
----------------------------

A unit-stride segment access covers one contiguous byte range, nf x EEW/8
bytes per segment from the base, so we move it like a unit-stride access of
the same bytes. The pre-pass still keeps one translation buffer entry per
active field element. Faults, masks, ``vstart`` and fault-only-first trimming
therefore resolve exactly as for the other segment accesses.

An unmasked access covers at most 512 bytes, because nf x EMUL never exceeds
8 registers. It moves in at most two runs, split where a unit-stride access of
the same bytes splits its bursts: at the page end or 16 lines after the first
line. ``mvu_lsu_addr`` works out both runs in the three cycles after dispatch,
well before the first translation can arrive. The data-phase engine sends
each run as soon as its first entry resolves and then counts off the entries
behind it, so the first burst needs only the first page's translation and the
access commits as early as a unit-stride one. Such a run leaves before the
pre-pass has reached its last element, so it never closes the instruction.
When the last entry resolves, an empty closing run follows, and the access
completes only after its pre-pass result. For example ``vsseg2e8.v`` at vl 256
from a page start sends its 512 bytes as one run of 16 lines right after the
first translation, and its closing run 511 cycles later.

A masked access can skip segments anywhere, so the engine joins its resolved
entries into one run while they stay physically contiguous. A joined run ends
16 lines after its first line, at a 4 KiB boundary, before an inactive
segment, and at the instruction's last element, where the closing run is
folded into it. The instruction's first joined run already ends at its first
line boundary, so the first burst waits for at most one line of field
elements. The runs of a unit-stride segment access have ``seg`` set in
``mem_txn_t`` and carry these fields:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``vreg``
     - first register of field 0 (vd)
   * - ``seg_nf``, ``seg_step``
     - number of fields minus one, and log2 of the registers per field
   * - ``seg_field``
     - field of the run's first element
   * - ``seg_first``, ``seg_last``
     - byte offset, inside each field's register group, of the segment of the
       first and of the last element
   * - ``vrf_byte``
     - register byte of the first element

Both sides of ``mvu_lsu_data`` spread the fields through a field buffer, a RAM
of 16 groups. Each side has its own, because a segment load and a segment
store can be in flight at once, and both sit in the RAM wrapper, so synthesis
builds them from register-file macros rather than flops. Take the group number
G of an element as its byte offset in the field's register group divided by
32. Entry {G bit 0, field} holds group G of a field, so the buffer holds two
group numbers of every field at once.

A segment load goes through the reorder buffer and the drain like any run.
The merge then takes the beat on the buffer output one field element per
cycle, rotates it onto its register lane with the rotator of the other runs
and writes it into its entry under a byte mask. Each entry keeps the range of
bytes written, since the elements of a field arrive in order and only
masked-off elements can fall between them. When the elements move on to
another group number, or the load closes, the entries of the finished group
number leave in field order, one whole group write per cycle, while the next
group number fills the other half. Every field of a group number that the
access touches is written, with no byte enabled where a field has no element
(the fields from a faulting field on in the last segment). The permission
queue can then ask for the same groups in the same order, because a segment
range in it stands for its group numbers times every field. For example
``vlseg4e32.v v8, (a0)`` at vl 16 reads its 8 lines in one burst and writes
the first groups of v8 to v11, then their second groups, eight writes in all.
The groups leave out of ascending order, which the scoreboard's group masks
allow (design review row S4).

A segment store asks ``RQ_STD`` for the same groups in the same order, each
read once and released for WAR at that read. ``mvu_lsu_store_beat`` takes them
with their byte enables into its own field buffer, at most one group number
ahead of the element it is gathering. Each write beat is gathered one field
element per cycle: the entry is read, the element is shifted onto its memory
lane by the shifter of the other runs and merged into the beat with its byte
enables, and the beat is queued once its last element is in. The beat is
gathered in the two-group window that other runs use for their source groups,
since a segment run never needs it, and the buffer output enters the shifter
where a new operand does. A run that ends inside a group number, at a fault
for example, may gather its last element before it has asked for the fields
that it does not store. Its last beat then waits until the run has asked for
all its reads, and the store completes only once none of its reads is still
presented.

A run that starts in a group number that the previous run of its
instruction already touched, after a page boundary inside a segment for
example, asks for that group number again neither on the permission side
nor on the read side. The field buffers keep their state from one run of an
instruction to the next.

Spreading and gathering take one field element per cycle, the rate of the
pre-pass, which also walks one active field element per cycle. A segment
access at EEW 8 thus moves about one byte per cycle, while the bus and the
register file see only whole beats and whole groups. Strided and indexed segment
accesses still go one run per field element. ``unit/lsu segment_beats`` and
``unit/lsu segment_layout`` count beats, bursts and register writes against
the layout of the specification for every field count and EEW.

Ordering
--------

The block keeps its own accesses in order by physical byte range. The
pre-pass accumulates each instruction's ranges over every page it
translates, so two virtual pages that alias one physical page are caught. A
load does not issue a read overlapping an older store until that store's
overlapping writes have their B responses, even when the store has already
completed and left its slot. We compare each read burst, by 32-byte line,
with the store runs not yet cut into bursts and with every write burst still
owed its response. Every burst stays inside one 4 KiB page, so the store side
keeps each unanswered burst as a page number and a line range, next to its
store entry. A load waits on the runs and bursts of older stores, and on
every burst of a completed store whatever its age, since such a store needs
nothing more to finish. For example, a load of frame 0x90001 does not wait
for stores to frames 0x90000 and 0x90002, however slow their responses, and
a load of other lines of frame 0x90000 does not wait either. A load may
still wait on a younger completed store that wrote other bytes of the same
line, but never on a younger store that has not completed. A store does not issue a write
overlapping any older load that has not received all its data, whether or
not that load has issued its reads yet.

``vloxei`` (indexed-ordered loads) issues each element's read only after the
previous element's data has returned, because other agents may observe the
order. The unordered indexed loads (``vluxei``) go at full rate.

For segment accesses the element order is segment by segment and field by
field, so a fault in field f of segment i leaves the earlier fields of
segment i written, as Spike does.

Read and write response errors arrive after commit. Both raise the imprecise
bus-error interrupt, and a load writes the data returned.

Traps, kill and reset
=====================

Traps come only from decode (illegal instruction) and from the pre-pass
(misaligned, page fault, access fault). A detected trap holds decode and
dispatch of everything younger. An illegal instruction stops decode behind
it. A pre-pass fault marks its slot faulted, and while any slot is faulted
``mvu_issue`` decodes nothing and ``mvu_seq`` dispatches nothing. The decode
hold is released at the next ``kill_done_o``, so a fault found after a kill
but before kill done responds and needs no second kill. The dispatch hold
ends with the flush of that kill, since nothing new reaches ``mvu_seq``
before kill done anyway.

A faulted slot stays the commit pointer until the kill that follows its
fault has flushed, even once it has retired and completed, and only then can
it be freed. A load that faults on element 0 completes at once. If its slot
were freed at its trap response there would be no pointer, the younger
decoded entries would look committed, and they would dispatch and respond
before the kill. A load that faults further in may still be writing the
elements below the fault when the kill comes. Its slot then stays until it
completes, but from the flush on it is neither the pointer nor a dispatch
hold (``killed`` in ``mvu_seq``). Otherwise the instructions decoded after
kill done would wait behind it, and the next kill would cut them from the
retire table as if they were younger than an unanswered trap, even one whose
response is already presented. Together with responses only for committed
entries this gives:

* nothing younger than a trap responds before the next ``kill_done_o``;
* of two faulting loads in a row only the older traps, because the younger
  is behind the faulted pointer and never commits;
* the kill after a trap response flushes every younger decoded entry.

``mvu_issue`` and ``mvu_seq`` each register ``kill_i``, and both act on the
kill in the cycle after it, the flush cycle. ``mvu_lsu_data`` uses ``kill_i``
only to hold back move reports, through a few gates into its report
registers, so the port still has most of a cycle. In the ``kill_i`` cycle
itself decode, dispatch, first bursts already reported and responses go on
as usual, and the flush judges what they did. The protocol models take their kill to be this flush
cycle. Registering the port only delays an input that the core may raise in
any cycle, and holding every first move in the flush cycle is stricter than
their rule D5, so the models still hold.

In the flush cycle ``mvu_seq`` computes ``flush_o`` from registered state. It
holds every valid slot younger than the commit pointer, and the pointer slot
unless it counts as committed. ``flush_o.valid`` is the registered kill, and
no uop is dispatched in that cycle. ``mvu_issue`` drops ``issue_ready_o``
from the flush cycle on and empties the issue queue and its decode stages,
whose instructions are not yet in the retire table and count as part of the
queue. An instruction that entered the queue in the ``kill_i`` cycle goes
with them. The retire table is truncated the same way from ``commit_ptr``,
flushing the entries younger than the pointer's entry, and the pointer's
entry unless it is committed. With no valid pointer nothing in the retire
table is flushed. After a trap response everything left in the retire table
is younger than the trap and is flushed.

``mvu_lsu_data`` grants no first read or write burst in the flush cycle, for
any slot. Units drive ``prepass``, ``cpl`` and ``moved`` from registers, so in
the flush cycle one of them may report a slot that the same flush removes.
``mvu_seq`` ignores such reports. An operand request of a flushed slot that is still presented
in the flush cycle is dropped untaken and must be gone in the next cycle,
because ``mvu_seq`` checks that every presented request names a valid slot. For the same reason a unit never completes a slot while one of its
requests is still presented.

Committed instructions complete and respond. ``kill_done_o`` comes once the
retire table is empty and no TLB request is outstanding at all
(``lsu_kill_busy`` low), including the requests of a pre-pass that stopped
at a fault. Otherwise a late answer to such a request would be taken for a
translation of the next instruction after the restart. AXI reads of a
flushed load may still be outstanding at ``kill_done_o``. ``mvu_lsu_data``
drops their data on return and keeps their ids in use until then, and
``idle_o`` stays low meanwhile. A read changes no state, so we do not delay
the restart for it. The running CSR copy is reloaded at ``kill_done_o``.

The correctness of the block rests on three invariants:

* no element group is read before its producer writes it;
* no instruction younger than an uncleared memory pre-pass writes
  architectural state;
* every accepted instruction gets exactly one response, in order, unless a
  kill flushed it.

Reset clears all control state in every unit and sets the CSRs to their reset
values (vtype.vill set, vl 0). The register file banks, the v0 shadow copy,
the reorder buffer and the store data buffers hold data only and are not
reset. A buffer entry is read only after it has been filled, because the
queue pointers start empty. A vector register read before software writes it
returns an unknown value, which the RISC-V "V" Vector Extension allows
(section 3.11, State of Vector Extension at Reset).

Area and clock
==============

The block runs on one core clock of 400 MHz (2.5 ns) and is timed at the slow
corner of ASAP7. Every unit must meet that clock alone, and a path that crosses
a unit boundary should be registered on one side of it, so that the units
also meet it together (see the unit boundaries below). Cell counts are those of the flow's synthesis with ``-noabc``, with
the register-file banks, the reorder buffer and the FMA write-back buffer in
register-file macros. The whole block is budgeted at about 800,000 cells. A
unit that grows more than a tenth past its share is redesigned before it lands.

.. list-table::
   :header-rows: 1
   :widths: 30 20

   * - Unit
     - Cells
   * - ``mvu_fma``
     - 155,000
   * - ``mvu_imul``
     - 135,000
   * - ``mvu_fdiv``
     - 105,000
   * - ``mvu_vrf``
     - 100,000
   * - ``mvu_perm``
     - 70,000
   * - ``mvu_lsu_data``
     - 65,000
   * - ``mvu_seq``
     - 55,000
   * - ``mvu_ialu``
     - 50,000
   * - ``mvu_lsu_addr``
     - 40,000
   * - ``mvu_issue``
     - 35,000

Four FP64-capable FMA lanes and four full-rate 64 x 64 integer multipliers
take more than a third of the block. Layout runs unit by unit, and a unit
whose layout would take most of the machine is laid out by the modules it is
built from or at a reduced depth.

Unit boundaries
---------------

A path between two units is only covered by their own timing when one side
of the boundary is registered. Either the driving unit's output comes
straight from a register, or the receiving unit's input goes straight into
registers. Where both sides have logic, each unit can meet its 500 ps port
budget alone while the path between them does not fit in the cycle.

The table gives, for each channel between the units of ``mvu_top``, the
deepest logic on each side of the boundary. It is counted in gate levels of
the unit synthesized alone by Yosys (``synth -flatten -noabc``, so two-input
gates and 2:1 multiplexers, inverters and buffers not counted), from the
port to the nearest register or output port. These are levels before
technology mapping, a measure of shape, not of delay. A zero marks a
registered side, and a dash a side that has no logic on that channel at all
(a constant). A channel that passes through a unit on wires alone, such as
the micro-op through ``mvu_seq`` or the request fields that ``mvu_seq``
forwards to ``mvu_vrf``, is counted from the unit that drives it. Where a
channel goes to several units, the deepest is given.

.. list-table::
   :header-rows: 1
   :widths: 26 15 17 10 10 22

   * - Channel
     - From
     - To
     - Driver levels
     - Receiver levels
     - Registered side
   * - ``disp_valid``
     - issue
     - seq
     - 0
     - 21
     - issue
   * - ``disp_uop``
     - issue
     - seq, units
     - 0
     - 34
     - issue
   * - ``disp_ready``
     - seq
     - issue
     - 0
     - 19
     - seq
   * - ``disp_slot``
     - seq
     - issue
     - 8
     - 0
     - issue
   * - ``slot_info``
     - seq
     - issue
     - 0
     - 36
     - seq
   * - ``commit_ptr``
     - seq
     - issue
     - 0
     - 33
     - seq
   * - ``retire_valid``, ``retire_slot``
     - issue
     - seq
     - 0
     - 27
     - issue
   * - ``flush``
     - seq
     - vrf, lsu_addr, lsu_data
     - 0
     - 52
     - seq
   * - ``lsu_kill_busy``
     - lsu_addr
     - issue
     - 0
     - 1
     - lsu_addr
   * - ``unit_disp_valid``
     - seq
     - units
     - 0
     - 14
     - seq
   * - ``unit_disp.slot``
     - seq
     - units
     - 0
     - 4
     - seq
   * - ``unit_disp_ready``
     - ialu, imul, fma, fdiv
     - seq
     - \-
     - 23
     - constant 1
   * - ``unit_disp_ready``
     - perm
     - seq
     - 0
     - 22
     - perm
   * - ``unit_disp_ready``
     - lsu_addr
     - seq
     - 1
     - 22
     - neither (reset gate only)
   * - ``rq_valid``, ``rq``
     - ialu, imul, fma, fdiv, lsu_addr, lsu_data
     - seq, and vrf through seq
     - 0
     - 43
     - units
   * - ``rq_valid``, ``rq``
     - perm
     - seq, and vrf through seq
     - 0
     - 35
     - perm
   * - ``rq_ready``
     - seq
     - units
     - 17
     - 16
     - neither
   * - ``vrf_rq_valid``
     - seq
     - vrf
     - 16
     - 43
     - neither
   * - ``vrf_rq_ready``
     - vrf
     - seq
     - 0
     - 1
     - vrf
   * - ``slot_older``
     - seq
     - vrf
     - 0
     - 33
     - seq
   * - ``opnd_valid``, ``opnd``
     - vrf
     - units
     - 0
     - 69
     - vrf
   * - ``opnd_ready``
     - ialu, imul, fma, fdiv, perm, lsu_addr, lsu_data
     - vrf
     - 0
     - 11
     - units
   * - ``rd_done``
     - vrf
     - seq
     - 0
     - 37
     - vrf
   * - ``wr_valid``, ``wr``
     - ialu, imul, fma, fdiv, perm, lsu_data
     - vrf, and seq through vrf
     - 0
     - 33
     - units
   * - ``wr_ready``
     - vrf
     - units
     - 14
     - 22
     - neither
   * - ``wr_done.valid``
     - vrf
     - seq
     - 14
     - 30
     - neither
   * - ``cpl_valid``, ``cpl``
     - units
     - seq
     - 0
     - 36
     - units
   * - ``prepass_valid``, ``prepass``
     - lsu_addr
     - seq
     - 0
     - 23
     - lsu_addr
   * - ``moved_valid``, ``moved_slot``
     - lsu_data
     - seq
     - 0
     - 15
     - lsu_data
   * - ``txn_valid``, ``txn``
     - lsu_addr
     - lsu_data
     - 0
     - 32
     - lsu_addr
   * - ``txn_ready``
     - lsu_data
     - lsu_addr
     - 0
     - 9
     - lsu_data

Each register was placed where it moves no target figure.

* Dispatch. ``mvu_issue`` computes ``disp_valid`` from the next state of its
  dispatch register, the retire table and the kill. ``mvu_seq`` drives
  ``disp_ready`` from a register that means a free slot, room in its
  dispatch buffer, no flush and no open fault. Because that ready cannot
  look at the micro-op, a compute micro-op is transferred only while
  ``commit_ptr.valid`` is low, and both units check this from the registered
  pointer. The units are offered micro-ops from the front entry of a
  two-entry dispatch buffer in ``mvu_seq``, whose second entry catches the
  next micro-op while a unit refuses. Full rate is kept at the cost of one
  cycle between issue and the unit.
* The ALU and the FP divide unit take their operands through a one-operand
  skid register, and ``opnd_ready`` is its empty flag. ``mvu_imul`` computes
  its ready one cycle ahead from its credits, and writes from a register in
  front of its write-back queue. ``mvu_fma`` drives ``wr_valid`` from the
  head flop of its write-back buffer.
* ``mvu_perm`` registers every port. Requests and writes leave from
  registers a cycle later at full rate, operands pass a head and a spare
  register, and a micro-op that cannot be taken lands in a skid register. A
  completion whose last write is still in the write register waits in a
  hold register.
* Each collector of ``mvu_vrf`` registers its WAR release and sends it on
  ``rd_done`` a cycle after the push, which is the earliest cycle the beat
  of that position can leave.
* The memory units report ``moved`` from a register a cycle ahead of the
  grant, take runs and operands through skid registers, and register
  ``kill_busy``, the mask operand ready and the dispatch ready. The dispatch
  ready of ``mvu_lsu_addr`` keeps one gate, an AND with the reset, because it
  must be low in reset and take a micro-op in the first cycle after it.

Four channels still have logic on both sides.

* ``wr_done`` and ``vrf_rq_valid`` form the chaining loop. A group written in
  one cycle lets a dependent read be granted in the next, and chaining from
  the ALU to the ALU takes exactly its 3 cycles at the ports. A register on
  either side of either channel made it 4 cycles in a trial build.
* ``rq_ready`` could come from a skid buffer in ``mvu_seq``, but the request
  into ``mvu_vrf`` would then pass a multiplexer, which puts logic on both
  sides of that channel instead. A plain request register adds a cycle to
  every request and takes chaining into a store at LMUL 8 to 4 cycles.
* ``wr_ready`` from a register in ``mvu_vrf`` needs a held write per port. A
  trial build of that was 114,442 cells, past the unit's limit, and a held
  write can land after its unit has reported completion, so a consumer could
  read the old data. The cut belongs in the units instead, each of which
  would hold a second 309-bit write entry (about 1,300 cells per unit).

Layout
======

Each unit is laid out alone with the OpenROAD flow on ASAP7 (``make pnr``),
from the same flow configuration and constraint file as its synthesis. Units
of up to about 55,000 cells are laid out whole. The others are laid out by the
modules they are built from, because the detailed router of a 20,000-cell
module already takes 6 to 12 GB and one to two hours.

.. list-table::
   :header-rows: 1
   :widths: 25 45

   * - Unit
     - Laid out as
   * - ``mvu_issue``, ``mvu_seq``, ``mvu_lsu_addr``
     - the whole unit
   * - ``mvu_lsu_data``
     - the whole unit with a 16-entry reorder buffer (``ROB_DEPTH`` 16)
   * - ``mvu_fma``
     - one lane (``mvu_fma_lane``)
   * - ``mvu_imul``
     - one lane (``mvu_imul_lane``) and the divider (``mvu_imul_div``)
   * - ``mvu_fdiv``, ``mvu_ialu``
     - one lane (``mvu_fdiv_lane``, ``mvu_ialu_lane``)
   * - ``mvu_vrf``
     - one lane slice with its four banks (``mvu_vrf_lane``) and the
       operand collector of the FMA's row (``mvu_vrf_collect``), the largest
       of its nine
   * - ``mvu_perm``
     - its three engines (``mvu_perm_red``, ``mvu_perm_move``,
       ``mvu_perm_mask``)

The logic that each of the lane and engine units keeps at its own level is in
no layout. That is their control and queues, the eight smaller operand
collectors and both arbiters of ``mvu_vrf``, and the write buffer of
``mvu_fma``. The arbiters have no registers, so the constraint file, whose
port delays count from a register of the unit, cannot time them alone, and
the write buffer is five register-file macros with 89 cells around them.
``make synth`` synthesizes and times all of it with the rest.

Every unit uses the same flow settings. The core is a square at 40 %
utilization with a 2 um margin, and the register-file macros are placed with a
2 um halo. Global placement aims at a density a fifth of the way from an even
spread of the cells towards full rows (0.54 at 40 % utilization), which leaves
the detailed router more room at the M1 pins than the platform's default of
0.60. Setup and hold are repaired to 20 ps past zero, because repair works on
global-route parasitics and the checks after routing use extracted ones. The
clock tree is built by the flow, and every check after it uses the propagated
clock.

Port timing is the same for every unit. An input arrives at most 500 ps and
at least 50 ps after the clock edge, and an output must be valid 500 ps
before the next edge and held 0 ps after it. These delays are counted from
the clock pin of one of the unit's own registers instead of from the clock
port. A neighbouring unit hangs on the same clock tree, so its launch edge
arrives as late as ours does. Counted from the port, every input that goes
straight into a register would need hold buffers for the whole insertion
delay.

A layout passes when all of the following hold:

* The detailed router leaves no DRC violation.
* Every signal net with two or more pins has a wire.
* Setup and hold slack are zero or more at the slow corner (WC) and at the
  fast corner (BC), with the extracted parasitics.

The detailed router starts out with thousands of violations, mostly
end-of-line keep-outs on M2, and clears most of them by iteration 3. A few
spacing faults beside the power vias on M3 and at macro pins can last into
the stubborn-tile iterations, whose larger regions almost double the
router's memory. ``mvu_perm_move`` (24,855 cells after layout) had 9,557 violations after
iteration 0, 1,606 after iteration 1, 60 after iteration 3, 5 after
iteration 6 and none after iteration 7. Its whole layout took 2.1 hours with
three threads beside other layouts, at up to 10.7 GB.

``make pnr`` runs every unit of the list even after one fails, and then
``make pnr-table``, so it fails when any unit lacks a passing report.
``make pnr-table`` reads each unit's report into one row (cells, area, setup
and hold slack per corner, DRC count, unrouted nets). It fails when a report
is missing, when a section of it is missing, or when it cannot parse a line,
so a layout that did not finish never reads as a pass. For a run that has not
finished, the row gives the last step it completed and, during detailed
routing, the violations left after the last iteration.
