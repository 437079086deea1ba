// FMA unit: single-width and widening FP arithmetic in every rounding mode,
// FP16 included, masked and unmasked, with tails
#include "mvu_test.h"

.macro single sew, lmul, avl
  fp_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfadd.vv v8, v16, v24
  vfadd.vf v8, v24, ft0, v0.t
  vfsub.vv v8, v24, v16, v0.t
  vfsub.vf v8, v16, ft1
  vfrsub.vf v8, v24, ft2, v0.t
  vfrsub.vf v8, v16, ft0
  vfmul.vv v8, v24, v16
  vfmul.vf v8, v24, ft1, v0.t
  vfmacc.vv v8, v16, v24
  vfmacc.vf v8, ft0, v24, v0.t
  vfnmacc.vv v8, v24, v16, v0.t
  vfnmacc.vf v8, ft1, v16
  vfmsac.vv v8, v16, v24
  vfmsac.vf v8, ft0, v16, v0.t
  vfnmsac.vv v8, v24, v16
  vfnmsac.vf v8, ft2, v24
  vfmadd.vv v8, v16, v24
  vfmadd.vf v8, ft0, v24, v0.t
  vfnmadd.vv v8, v24, v16
  vfnmadd.vf v8, ft1, v16, v0.t
  vfmsub.vv v8, v16, v24, v0.t
  vfmsub.vf v8, ft0, v24
  vfnmsub.vv v8, v24, v16
  vfnmsub.vf v8, ft0, v16, v0.t
  vfmul.vv v16, v8, v24
  vfadd.vv v24, v16, v8, v0.t
  vfmacc.vv v16, v24, v8
.endm

// Widening forms, LMUL up to 4
.macro wide sew, lmul, avl
  fp_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vfwadd.vv v8, v16, v24
  vfwadd.vf v8, v24, ft0, v0.t
  vfwsub.vv v8, v24, v16, v0.t
  vfwsub.vf v8, v16, ft1
  vfwadd.wv v8, v8, v24
  vfwadd.wf v8, v8, ft2, v0.t
  vfwsub.wv v8, v8, v16, v0.t
  vfwsub.wf v8, v8, ft0
  vfwmul.vv v8, v16, v24
  vfwmul.vf v8, v24, ft1, v0.t
  vfwmacc.vv v8, v16, v24
  vfwmacc.vf v8, ft0, v24, v0.t
  vfwnmacc.vv v8, v24, v16, v0.t
  vfwnmacc.vf v8, ft1, v16
  vfwmsac.vv v8, v16, v24
  vfwmsac.vf v8, ft2, v16, v0.t
  vfwnmsac.vv v8, v24, v16
  vfwnmsac.vf v8, ft0, v24
.endm

  TEST_START
  fill_random 256
  fp_tables

.irp frm, 0, 1, 2, 3, 4
  fsrmi \frm
  single 16, m1, 32
  single 16, m2, 45
  single 16, m8, 256
  single 32, m1, 16
  single 32, m4, 50
  single 64, m2, 13
  single 64, m8, 64
  single 16, mf2, 11
  single 32, mf2, 8
  wide 16, mf2, 16
  wide 16, m1, 29
  wide 16, m4, 128
  wide 32, m1, 16
  wide 32, m2, 21
  wide 32, m4, 64
.endr

  // vl 0 writes nothing and raises no flag
  fsrmi 0
  fp_operands 32
  vsetivli t0, 0, e32, m1, tu, mu
  vfadd.vv v8, v16, v24
  vfwmacc.vv v8, v16, v24

  TEST_END

  .data
  data_area
