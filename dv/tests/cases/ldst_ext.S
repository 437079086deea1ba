// Strided, indexed and segment loads and stores, masked, with vstart
// resume, vl 0 and index widths other than SEW
#include "mvu_test.h"

.macro fill_data
  la a0, data
  li a1, 1024
  li a2, 0x2545f4914f6cdd1d
  li a3, 0x853c49e6748fea9b
1:
  mul a3, a3, a2
  addi a3, a3, 7
  sd a3, 0(a0)
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 1b
.endm

// 512 indices at idx, element k = ((k * 37) mod count) * scale at width
// ieew, so any count consecutive elements are distinct
.macro index_table ieew, count, scale
  la a0, idx
  li a1, 0
  li a4, 512
1:
  li a2, 37
  mul a2, a1, a2
  andi a2, a2, \count - 1
  li a3, \scale
  mul a2, a2, a3
.if \ieew == 8
  sb a2, 0(a0)
.elseif \ieew == 16
  sh a2, 0(a0)
.elseif \ieew == 32
  sw a2, 0(a0)
.else
  sd a2, 0(a0)
.endif
  addi a0, a0, \ieew / 8
  addi a1, a1, 1
  blt a1, a4, 1b
.endm

.macro strided_load eew, lmul, avl, stride
  li a0, \avl
  vsetvli t0, a0, e\eew, \lmul, tu, mu
  li a3, \stride
  la a1, data + 4096
  vlse\eew\().v v8, (a1), a3
  vlse\eew\().v v16, (a1), a3, v0.t
.endm

// Strides of at least the element size, so no two elements meet
.macro strided_store eew, lmul, avl, stride
  strided_load \eew, \lmul, \avl, \stride
  la a2, out + 4096
  vsse\eew\().v v8, (a2), a3
  vsse\eew\().v v16, (a2), a3, v0.t
.endm

// Index group at v24 (EMUL ieew / sew * lmul), data at v8 and v16
.macro indexed ieew, sew, lmul, avl, count, scale
  index_table \ieew, \count, \scale
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  la a1, idx
  vle\ieew\().v v24, (a1)
  la a1, data
  vluxei\ieew\().v v8, (a1), v24
  vloxei\ieew\().v v16, (a1), v24, v0.t
  la a2, out
  vsuxei\ieew\().v v8, (a2), v24
  vsoxei\ieew\().v v16, (a2), v24, v0.t
  vloxei\ieew\().v v8, (a2), v24
.endm

// Unit-stride, fault-only-first and strided segments at SEW = eew
.macro segment nf, eew, lmul, avl, stride
  li a0, \avl
  vsetvli t0, a0, e\eew, \lmul, tu, mu
  la a1, data + 4096
  li a3, \stride
  vlseg\nf\()e\eew\().v v8, (a1)
  vlseg\nf\()e\eew\().v v16, (a1), v0.t
  vlseg\nf\()e\eew\()ff.v v8, (a1)
  csrr t1, vl
  vlsseg\nf\()e\eew\().v v16, (a1), a3
  vlsseg\nf\()e\eew\().v v8, (a1), a3, v0.t
  la a2, out + 4096
  vsseg\nf\()e\eew\().v v8, (a2)
  vsseg\nf\()e\eew\().v v16, (a2), v0.t
  vssseg\nf\()e\eew\().v v16, (a2), a3
  vssseg\nf\()e\eew\().v v8, (a2), a3, v0.t
.endm

// Indexed segments, one segment every 64 bytes
.macro seg_indexed nf, ieew, sew, lmul, avl
  index_table \ieew, 64, 64
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  la a1, idx
  vle\ieew\().v v24, (a1)
  la a1, data
  vluxseg\nf\()ei\ieew\().v v8, (a1), v24
  vloxseg\nf\()ei\ieew\().v v16, (a1), v24, v0.t
  la a2, out
  vsuxseg\nf\()ei\ieew\().v v8, (a2), v24
  vsoxseg\nf\()ei\ieew\().v v16, (a2), v24, v0.t
.endm

  TEST_START
  fill_data
  la a0, data
  vl8re8.v v0, (a0)
  vl8re64.v v8, (a0)
  vl8re32.v v16, (a0)
  vl8re16.v v24, (a0)

  // Strided: zero, negative, odd and wide strides
  strided_load 8, m1, 64, 0
  strided_store 8, m1, 64, 3
  strided_store 8, m2, 100, -5
  strided_store 8, mf2, 19, 17
  strided_load 16, m2, 50, 0
  strided_store 16, m2, 50, -6
  strided_store 16, m4, 64, 34
  strided_load 32, mf2, 8, -4
  strided_store 32, m1, 16, 12
  strided_store 32, m4, 60, -36
  strided_load 64, m8, 64, 0
  strided_store 64, m8, 64, 24
  strided_store 64, m1, 8, -8
  strided_store 64, m2, 11, 64

  // EEW against SEW
  li a0, 40
  vsetvli t0, a0, e8, m1, tu, mu
  li a3, -24
  la a1, data + 4096
  vlse64.v v8, (a1), a3
  vlse16.v v16, (a1), a3, v0.t
  la a2, out + 4096
  vsse64.v v8, (a2), a3, v0.t

  // A zero stride store of equal elements and of a single element
  li a0, 9
  vsetvli t0, a0, e32, m1, tu, mu
  li a3, 0x5a5a1234
  vmv.v.x v9, a3
  li a3, 0
  la a2, out + 64
  vsse32.v v9, (a2), a3
  vsetivli t0, 1, e64, m1, tu, mu
  vsse64.v v10, (a2), a3

  // Indexed: every index EEW at every SEW that gives a legal index EMUL
  indexed 8, 8, m1, 64, 64, 1
  indexed 8, 16, m2, 64, 64, 2
  indexed 8, 32, m4, 64, 64, 4
  indexed 8, 64, m4, 32, 32, 8
  indexed 16, 8, m4, 256, 512, 1
  indexed 16, 16, m1, 32, 512, 2
  indexed 16, 32, m2, 32, 512, 4
  indexed 16, 64, m8, 64, 512, 8
  indexed 32, 8, m2, 128, 512, 1
  indexed 32, 16, mf2, 16, 512, 2
  indexed 32, 32, m8, 128, 512, 4
  indexed 32, 64, m1, 8, 512, 8
  indexed 64, 8, m1, 64, 512, 1
  indexed 64, 16, m2, 64, 512, 2
  indexed 64, 32, mf2, 8, 512, 4
  indexed 64, 64, m8, 64, 512, 8

  // Indices wrap at 64 bits: base + 2^64 - 8
  li a0, 4
  vsetvli t0, a0, e64, m1, tu, mu
  li a3, -8
  vmv.v.x v24, a3
  la a1, data + 64
  vluxei64.v v8, (a1), v24
  vsoxei64.v v8, (a1), v24

  // Segments, nf 2 to 8
  segment 2, 8, m4, 200, 16
  segment 3, 8, m2, 100, -3
  segment 4, 16, m2, 50, 8
  segment 5, 16, m1, 32, -10
  segment 6, 32, m1, 16, 24
  segment 7, 32, mf2, 8, -28
  segment 8, 64, m1, 8, 64
  segment 8, 8, mf4, 16, -8
  segment 2, 64, m4, 30, -16
  seg_indexed 2, 16, 8, m4, 64
  seg_indexed 3, 64, 16, m2, 32
  seg_indexed 4, 32, 32, m2, 32
  seg_indexed 8, 16, 64, m1, 8
  seg_indexed 5, 64, 8, mf2, 32
  seg_indexed 6, 32, 16, m1, 32

  // Segments resumed from vstart, and vstart at or above vl
  li a0, 64
  vsetvli t0, a0, e8, m1, tu, mu
  la a1, data + 4096
  csrwi vstart, 29
  vlseg8e8.v v8, (a1)
  csrwi vstart, 5
  vlseg8e8.v v16, (a1), v0.t
  li a3, -40
  csrwi vstart, 17
  vlsseg3e8.v v8, (a1), a3
  la a2, out + 512
  csrwi vstart, 11
  vssseg4e8.v v16, (a2), a3, v0.t
  index_table 16, 64, 64
  la a1, idx
  vle16.v v24, (a1)
  la a1, data
  csrwi vstart, 9
  vloxseg2ei16.v v8, (a1), v24, v0.t
  csrwi vstart, 31
  vsoxseg3ei16.v v16, (a1), v24
  li a0, 16
  vsetvli t0, a0, e32, m1, tu, mu
  csrwi vstart, 16
  vlseg2e32.v v8, (a1)
  csrwi vstart, 20
  vssseg3e32.v v8, (a2), a3
  csrwi vstart, 3
  vlseg4e32ff.v v12, (a1), v0.t
  csrr t1, vl

  // vl 0
  vsetivli t0, 0, e16, m1, tu, mu
  vlseg5e16.v v8, (a1), v0.t
  vsseg5e16.v v8, (a2)
  vlse16.v v16, (a1), a3
  vluxei16.v v16, (a1), v24

  TEST_END

  .data
  .align 12
data: .zero 8192
out: .zero 8192
idx: .zero 4096
