// Fixed point: saturating and averaging add and subtract, vsmul, scaling
// shifts and narrowing clips in every vxrm mode, with vxsat read back
#include "mvu_test.h"

.macro int_operands sew
  load_groups
  load_specials \sew, specials\sew
  li a1, 5
  li a2, 0x8000000000000001
.endm

.macro single sew, lmul, avl
  int_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vsaddu.vv v8, v16, v24
  vsaddu.vx v8, v24, a2, v0.t
  vsaddu.vi v8, v16, 15
  vsadd.vv v8, v24, v16, v0.t
  vsadd.vx v8, v16, a2
  vsadd.vi v8, v24, -16, v0.t
  csrr t1, vxsat
  csrwi vxsat, 0
  vssubu.vv v8, v16, v24
  vssubu.vx v8, v24, a1
  vssub.vv v8, v24, v16, v0.t
  vssub.vx v8, v16, a2
  csrr t1, vxsat
  csrwi vxsat, 0
  vaaddu.vv v8, v16, v24
  vaaddu.vx v8, v24, a1, v0.t
  vaadd.vv v8, v24, v16
  vaadd.vx v8, v16, a2, v0.t
  vasubu.vv v8, v16, v24, v0.t
  vasubu.vx v8, v24, a1
  vasub.vv v8, v24, v16
  vasub.vx v8, v16, a2
  vsmul.vv v8, v16, v24
  vsmul.vv v8, v16, v16, v0.t
  vsmul.vx v8, v24, a2, v0.t
  csrr t1, vxsat
  csrwi vxsat, 0
  vssrl.vv v8, v16, v24
  vssrl.vx v8, v24, a1, v0.t
  vssrl.vi v8, v16, 7
  vssra.vv v8, v24, v16, v0.t
  vssra.vx v8, v16, a1
  vssra.vi v8, v24, 31
.endm

// Narrowing clips from 2 * SEW, LMUL up to 4
.macro narrow sew, lmul, avl
  int_operands \sew
  li a0, \avl
  vsetvli t0, a0, e\sew, \lmul, tu, mu
  vnclipu.wv v8, v16, v24
  vnclipu.wx v8, v24, a1, v0.t
  vnclipu.wi v8, v16, 3
  vnclip.wv v8, v24, v16, v0.t
  vnclip.wx v8, v16, a1
  vnclip.wi v8, v24, 0
  csrr t1, vxsat
  csrwi vxsat, 0
.endm

  TEST_START
  fill_random 256
  int_tables

.irp vxrm, 0, 1, 2, 3
  csrwi vxrm, \vxrm
  single 8, m1, 64
  single 8, m8, 300
  single 16, m2, 40
  single 32, m4, 33
  single 64, m1, 8
  single 64, m8, 50
  single 16, mf2, 9
  narrow 8, mf2, 20
  narrow 8, m2, 128
  narrow 16, m1, 32
  narrow 32, m4, 60
.endr
  csrwi vcsr, 7
  vsetivli t0, 4, e16, m1, tu, mu
  vsadd.vv v8, v16, v16
  csrr t1, vcsr

  TEST_END

  .data
  data_area
