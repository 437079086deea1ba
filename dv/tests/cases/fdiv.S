// FP divide unit: divide, square root, estimates, min and max, sign
// injection, compares, classify and every conversion, in every rounding mode
#include "mvu_test.h"

.macro single sew, lmul, avl
  fp_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfdiv.vv v8, v16, v24
  vfdiv.vv v8, v24, v16, v0.t
  vfdiv.vf v8, v24, ft0, v0.t
  vfdiv.vf v8, v16, ft1
  vfrdiv.vf v8, v16, ft1
  vfrdiv.vf v8, v24, ft2, v0.t
  vfsqrt.v v8, v24, v0.t
  vfsqrt.v v8, v16
  vfrec7.v v8, v16
  vfrec7.v v8, v24, v0.t
  vfrsqrt7.v v8, v16
  vfrsqrt7.v v8, v24, v0.t
  vfmin.vv v8, v16, v24
  vfmin.vf v8, v24, ft1, v0.t
  vfmax.vv v8, v24, v16, v0.t
  vfmax.vf v8, v16, ft2
  vfsgnj.vv v8, v16, v24
  vfsgnj.vf v8, v24, ft1, v0.t
  vfsgnjn.vv v8, v24, v16
  vfsgnjn.vf v8, v16, ft0
  vfsgnjx.vv v8, v16, v24, v0.t
  vfsgnjx.vf v8, v24, ft1
  vmfeq.vv v1, v16, v24
  vmfeq.vf v2, v16, ft1, v0.t
  vmfne.vv v3, v24, v16
  vmfne.vf v4, v24, ft0
  vmflt.vv v5, v16, v24, v0.t
  vmflt.vf v6, v16, ft1
  vmfle.vv v7, v24, v16
  vmfle.vf v1, v24, ft2, v0.t
  vmfgt.vf v2, v16, ft0
  vmfge.vf v3, v24, ft1, v0.t
  vfclass.v v8, v16
  vfclass.v v8, v24, v0.t
  vfcvt.xu.f.v v8, v16
  vfcvt.x.f.v v8, v24, v0.t
  vfcvt.rtz.xu.f.v v8, v24
  vfcvt.rtz.x.f.v v8, v16, v0.t
  vfcvt.f.xu.v v8, v16
  vfcvt.f.x.v v8, v24, v0.t
  vfcvt.x.f.v v16, v8
  vfcvt.f.x.v v24, v16, v0.t
.endm

// Widening conversions from SEW, LMUL up to 4; from int8 only the
// integer-to-FP16 forms exist
.macro widen sew, lmul, avl
.if \sew == 8
  load_groups
.else
  fp_operands \sew
.endif
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfwcvt.f.xu.v v8, v16
  vfwcvt.f.x.v v8, v24, v0.t
.if \sew > 8
  vfwcvt.xu.f.v v8, v16
  vfwcvt.x.f.v v8, v24, v0.t
  vfwcvt.rtz.xu.f.v v8, v24
  vfwcvt.rtz.x.f.v v8, v16, v0.t
  vfwcvt.f.f.v v8, v16, v0.t
  vfwcvt.f.f.v v8, v24
.endif
.endm

// Narrowing conversions to SEW from 2 * SEW operands
.macro narrow sew, wide, lmul, avl
  fp_operands \wide
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfncvt.xu.f.w v8, v16
  vfncvt.x.f.w v8, v24, v0.t
  vfncvt.rtz.xu.f.w v8, v24
  vfncvt.rtz.x.f.w v8, v16, v0.t
.if \sew > 8
  vfncvt.f.xu.w v8, v16
  vfncvt.f.x.w v8, v24, v0.t
  vfncvt.f.f.w v8, v16
  vfncvt.f.f.w v8, v24, v0.t
  vfncvt.rod.f.f.w v8, v16, v0.t
  vfncvt.rod.f.f.w v8, v24
.endif
.endm

  TEST_START
  fill_random 256
  fp_tables

.irp frm, 0, 1, 2, 3, 4
  fsrmi \frm
  single 16, m1, 32
  single 16, m8, 200
  single 32, m2, 25
  single 64, m1, 8
  single 64, m8, 61
  single 16, mf4, 7
  widen 8, mf2, 30
  widen 16, m1, 32
  widen 16, m4, 100
  widen 32, m2, 19
  narrow 8, 16, m1, 64
  narrow 16, 32, m2, 40
  narrow 16, 32, mf2, 9
  narrow 32, 64, m4, 64
.endr

  TEST_END

  .data
  data_area
