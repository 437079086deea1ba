// Permutation unit: reductions, slides, gathers, compress, mask operations
// and scalar moves, masked and unmasked, with tails
#include "mvu_test.h"

// Integer reductions, vd overlapping a source in the last one
.macro int_red sew, lmul, avl
  load_groups
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vredsum.vs v8, v16, v24
  vredand.vs v9, v16, v24, v0.t
  vredor.vs v10, v24, v16
  vredxor.vs v11, v24, v17, v0.t
  vredminu.vs v12, v16, v24
  vredmin.vs v13, v16, v25, v0.t
  vredmaxu.vs v14, v24, v16, v0.t
  vredmax.vs v15, v24, v16
  vredsum.vs v16, v16, v24, v0.t
.endm

.macro int_wred sew, lmul, avl
  load_groups
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vwredsumu.vs v8, v16, v24
  vwredsumu.vs v9, v24, v16, v0.t
  vwredsum.vs v10, v16, v24, v0.t
  vwredsum.vs v11, v24, v17
.endm

// Slides, gathers, compress, vid and viota at one SEW and LMUL
.macro move sew, lmul, avl, big
  load_groups
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  li a1, 3
  li a2, \big
  li a3, -1
  vslideup.vx v8, v16, a1, v0.t
  vslideup.vi v8, v24, 31
  vslideup.vx v16, v24, a2
  vslideup.vx v16, v8, a3, v0.t
  vslidedown.vx v8, v16, a1
  vslidedown.vi v8, v24, 5, v0.t
  vslidedown.vx v8, v16, a2, v0.t
  vslidedown.vx v24, v16, a3
  vslide1up.vx v8, v16, a2, v0.t
  vslide1up.vx v24, v8, a3
  vslide1down.vx v8, v24, a2
  vslide1down.vx v16, v8, a1, v0.t
  vrgather.vv v8, v16, v24, v0.t
  vrgather.vx v8, v16, a1
  vrgather.vx v16, v24, a2, v0.t
  vrgather.vi v8, v24, 7, v0.t
  vrgather.vi v8, v16, 31
  load_groups
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vand.vx v24, v24, a2
  vrgather.vv v8, v16, v24
  vrgather.vv v16, v8, v24, v0.t
  vcompress.vm v8, v16, v0
  vcompress.vm v16, v24, v1
  vid.v v8
  vid.v v16, v0.t
  viota.m v8, v1
  viota.m v16, v2, v0.t
.endm

.macro gather16 sew, lmul, avl
  load_groups
  li a0, \avl
  li a2, 0x01ff
  vsetvli t0, x0, e16, m8, tu, mu
  vand.vx v24, v24, a2
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vrgatherei16.vv v8, v16, v24
  vrgatherei16.vv v16, v8, v24, v0.t
.endm

// Mask logic and the mask-to-scalar and set-first operations
.macro mask avl
  load_groups
  vsetvli t0, x0, e8, m1, tu, mu
  vmand.mm v9, v10, v11
  vmand.mm v12, v9, v13
  vmand.mm v12, v12, v14
  li a0, \avl
  vsetvli t0, a0, e8, m8, tu, mu
  vmand.mm v1, v8, v9
  vmnand.mm v2, v8, v10
  vmandn.mm v3, v9, v10
  vmxor.mm v4, v10, v11
  vmor.mm v5, v11, v12
  vmnor.mm v6, v12, v13
  vmorn.mm v7, v13, v14
  vmxnor.mm v15, v14, v8
  vmand.mm v8, v8, v8
  vcpop.m a4, v9
  vcpop.m a4, v10, v0.t
  vfirst.m a5, v12
  vfirst.m a5, v12, v0.t
  vfirst.m a5, v31
  vmsbf.m v2, v12
  vmsif.m v3, v12, v0.t
  vmsof.m v4, v12, v0.t
  vmsbf.m v5, v13, v0.t
  vmsif.m v6, v13
  vmsof.m v7, v13
.endm

// Scalar moves at one SEW; the FP forms only where SEW is an FP width
.macro scalar_moves sew, fp
  load_groups
  li a0, 7
  vsetvli t0, a0, e\sew, m1, tu, mu
  li a1, 0x8123456789abcdef
  vmv.x.s a4, v16
  vmv.x.s a4, v17
  vmv.s.x v8, a1
  vmv.s.x v9, x0
.if \fp
  fp_scalars \sew
  vfmv.f.s ft3, v16
  vfmv.f.s ft3, v18
  vfmv.s.f v10, ft0
  vfmv.s.f v11, ft2
  vfslide1up.vf v8, v16, ft0, v0.t
  vfslide1up.vf v12, v16, ft2
  vfslide1down.vf v8, v24, ft1
  vfslide1down.vf v12, v24, ft2, v0.t
.endif
  vsetivli t0, 0, e\sew, m1, tu, mu
  vmv.x.s a4, v16
  vmv.s.x v8, a1
.if \fp
  vfmv.f.s ft3, v17
  vfmv.s.f v10, ft0
.endif
.endm

// Ordered sums, min and max on special and tame values
.macro fp_red sew, lmul, avl
  fp_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfredosum.vs v8, v16, v24
  vfredosum.vs v9, v24, v16, v0.t
  vfredosum.vs v10, v24, v25
  vfredmin.vs v11, v16, v24
  vfredmax.vs v12, v16, v25, v0.t
  vfredmin.vs v13, v24, v16, v0.t
  vfredmax.vs v14, v24, v26
  vfredosum.vs v24, v24, v16, v0.t
.endm

.macro fp_wred sew, lmul, avl
  fp_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfwredosum.vs v8, v16, v24
  vfwredosum.vs v9, v24, v8, v0.t
  vfwredosum.vs v10, v24, v25
.endm

// Unordered sums on small integers, exact in any order, so Spike's element
// order gives the same value as the tree
.macro fp_usum sew, lmul, avl
  load_groups
  vsetvli t0, x0, e\sew, m8, tu, mu
  vand.vi v16, v16, 15
  vadd.vi v16, v16, -8
  vfcvt.f.x.v v16, v16
  vand.vi v24, v24, 7
  vfcvt.f.x.v v24, v24
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfredusum.vs v8, v16, v24
  vfredusum.vs v9, v16, v25, v0.t
  vfredusum.vs v16, v16, v24, v0.t
.endm

.macro fp_wusum sew, lmul, avl
  load_groups
  vsetvli t0, x0, e\sew, m8, tu, mu
  vand.vi v16, v16, 15
  vadd.vi v16, v16, -8
  vfcvt.f.x.v v16, v16
  vsetvli t0, x0, e\sew, m1, tu, mu
  vfwcvt.f.f.v v2, v16
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfwredusum.vs v8, v16, v2
  vfwredusum.vs v9, v16, v3, v0.t
.endm

// No active element, then vl 0. vs1[0] is a signaling NaN, which the
// unordered sums canonicalize with NV and the others pass on.
.macro fp_none sew, wsew, snan, wide_snan
  fp_operands \sew
  li t0, \snan
  fmv.d.x ft5, t0
  li t0, \wide_snan
  fmv.d.x ft6, t0
  vsetvli t0, x0, e\wsew, m1, tu, mu
  vfmv.s.f v5, ft6
  vsetvli t0, x0, e\sew, m1, tu, mu
  vfmv.s.f v4, ft5
  vsetvli t0, x0, e8, m8, tu, mu
  vmxor.mm v0, v0, v0
  li a0, 9
  vsetvli t0, a0, e\sew, m2, tu, mu
  vfredusum.vs v8, v16, v4, v0.t
  vfredosum.vs v9, v16, v4, v0.t
  vfredmin.vs v10, v16, v4, v0.t
  vfredmax.vs v11, v16, v4, v0.t
.if \sew != 64
  vfwredusum.vs v12, v16, v5, v0.t
  vfwredosum.vs v13, v16, v5, v0.t
.endif
  vsetivli t0, 0, e\sew, m2, tu, mu
  vfredusum.vs v8, v16, v4
  vfredosum.vs v9, v16, v4
  vfredmin.vs v10, v16, v4
  vfredmax.vs v11, v16, v4
  vredsum.vs v12, v16, v4
.endm

  TEST_START
  fill_random 256
  fp_tables

  int_red 8, m1, 64
  int_red 8, m4, 200
  int_red 16, mf2, 9
  int_red 16, m2, 64
  int_red 32, m8, 128
  int_red 64, m1, 5
  int_red 64, m8, 61
  int_wred 8, m2, 100
  int_wred 16, m8, 256
  int_wred 32, m1, 16
  int_wred 32, mf2, 3

  move 8, m1, 64, 60
  move 8, m8, 500, 300
  move 16, m2, 40, 63
  move 16, mf4, 8, 100
  move 32, m4, 64, 127
  move 32, m1, 11, 15
  move 64, m8, 64, 61
  move 64, m2, 15, 7
  gather16 8, m1, 64
  gather16 8, m4, 256
  gather16 32, m2, 30
  gather16 64, m8, 64

  mask 512
  mask 77
  mask 1
  scalar_moves 8, 0
  scalar_moves 16, 1
  scalar_moves 32, 1
  scalar_moves 64, 1

.irp frm, 0, 1, 2, 3, 4
  fsrmi \frm
  fp_red 16, m1, 32
  fp_red 16, m8, 256
  fp_red 32, m2, 29
  fp_red 32, mf2, 8
  fp_red 64, m4, 32
  fp_red 64, m1, 3
  fp_wred 16, m2, 50
  fp_wred 32, m8, 128
  fp_wred 16, mf4, 4
.endr

  fsrmi 0
  fp_usum 16, m1, 32
  fp_usum 16, m8, 256
  fp_usum 32, m4, 61
  fp_usum 64, m2, 13
  fp_usum 64, m8, 64
  fp_wusum 16, m1, 32
  fp_wusum 16, m4, 100
  fp_wusum 32, m2, 19
  fp_none 16, 32, 0xffffffffffff7c01, 0xffffffff7f800001
  fp_none 32, 64, 0xffffffff7f800001, 0x7ff0000000000001
  fp_none 64, 64, 0x7ff0000000000001, 0x7ff0000000000001

  TEST_END

  .data
  data_area
