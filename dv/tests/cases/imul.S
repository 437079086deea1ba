// Integer multiply, multiply-add and divide at every SEW, with divide by
// zero and overflow operands
#include "mvu_test.h"

.macro int_operands sew
  load_groups
  load_specials \sew, specials\sew
  li a1, -3
  li a2, 0x7654321fedcba987
  li a3, 0
  li a4, -1
.endm

.macro single sew, lmul, avl
  int_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vmul.vv v8, v16, v24
  vmul.vx v8, v24, a1, v0.t
  vmulh.vv v8, v16, v24, v0.t
  vmulh.vx v8, v16, a2
  vmulhu.vv v8, v24, v16
  vmulhu.vx v8, v16, a1, v0.t
  vmulhsu.vv v8, v16, v24
  vmulhsu.vx v8, v24, a2, v0.t
  vdivu.vv v8, v16, v24
  vdivu.vv v8, v24, v16, v0.t
  vdivu.vx v8, v24, a3, v0.t
  vdiv.vv v8, v24, v16, v0.t
  vdiv.vv v8, v16, v24
  vdiv.vx v8, v16, a4
  vdiv.vx v8, v24, a1, v0.t
  vremu.vv v8, v16, v24
  vremu.vx v8, v24, a3
  vrem.vv v8, v24, v16, v0.t
  vrem.vx v8, v16, a4
  vrem.vx v8, v24, a2
  vmacc.vv v8, v16, v24
  vmacc.vx v8, a1, v24, v0.t
  vnmsac.vv v8, v24, v16, v0.t
  vnmsac.vx v8, a2, v16
  vmadd.vv v8, v16, v24
  vmadd.vx v8, a1, v24, v0.t
  vnmsub.vv v8, v24, v16
  vnmsub.vx v8, a2, v16, v0.t
  vdiv.vv v16, v8, v24
  vmul.vv v24, v16, v8, v0.t
.endm

// Widening multiply and multiply-add, LMUL up to 4
.macro wide sew, lmul, avl
  int_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vwmulu.vv v8, v16, v24
  vwmulu.vx v8, v24, a1, v0.t
  vwmul.vv v8, v24, v16, v0.t
  vwmul.vx v8, v16, a2
  vwmulsu.vv v8, v16, v24
  vwmulsu.vx v8, v24, a1
  vwmaccu.vv v8, v16, v24
  vwmaccu.vx v8, a1, v24, v0.t
  vwmacc.vv v8, v24, v16
  vwmacc.vx v8, a2, v16, v0.t
  vwmaccsu.vv v8, v16, v24, v0.t
  vwmaccsu.vx v8, a1, v24
  vwmaccus.vx v8, a2, v16
.endm

  TEST_START
  fill_random 256
  int_tables

.irp lmul, m1, m2, m4, m8
  single 8, \lmul, 100
  single 16, \lmul, 30
  single 32, \lmul, 64
  single 64, \lmul, 5
.endr
  single 8, mf8, 7
  single 16, mf2, 16
  single 32, mf2, 3

.irp lmul, mf2, m1, m2, m4
  wide 8, \lmul, 29
  wide 16, \lmul, 64
  wide 32, \lmul, 6
.endr
  wide 8, mf8, 8

  TEST_END

  .data
  data_area
