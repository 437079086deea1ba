// vset* at every SEW and LMUL with AVLs around VLMAX, the x0 forms and
// vsetvl with reserved vtype bits, each read back through the CSRs
#include "mvu_test.h"

.macro config sew, lmul, avl
  li a0, \avl
  vsetvli t0, a0, \sew, \lmul, tu, mu
  csrr t1, vl
  csrr t2, vtype
.endm

.macro every_avl sew, lmul
  config \sew, \lmul, 0
  config \sew, \lmul, 1
  config \sew, \lmul, 7
  config \sew, \lmul, 64
  config \sew, \lmul, 65
  config \sew, \lmul, 4096
.endm

  TEST_START

.irp sew, e8, e16, e32, e64
.irp lmul, mf8, mf4, mf2, m1, m2, m4, m8
  every_avl \sew, \lmul
.endr
.endr

  // rd != x0 with rs1 = x0 asks for VLMAX
  vsetvli t0, x0, e16, m2, ta, ma
  csrr t1, vl
  vsetvli t0, x0, e8, mf2, ta, mu

  // rd = rs1 = x0 keeps vl while VLMAX stays
  li a0, 5
  vsetvli t0, a0, e32, m1, tu, mu
  vsetvli x0, x0, e16, mf2, ta, ma
  csrr t1, vl
  csrr t2, vtype
  vsetvli x0, x0, e64, m2, tu, ma
  csrr t1, vl

  // vsetivli
  vsetivli t0, 31, e8, mf8, tu, mu
  vsetivli t0, 0, e16, m4, ta, mu
  vsetivli t0, 17, e64, m8, ta, ma
  csrr t2, vtype

  // vsetvl with vtype from a register, then reserved bits
  li a0, 33
  li a1, 0x49
  vsetvl t0, a0, a1
  csrr t2, vtype
  li a1, 0x149
  vsetvl t0, a0, a1
  csrr t1, vl
  csrr t2, vtype
  li a1, 0x24
  vsetvl t0, a0, a1
  li a1, 0x1d
  vsetvl t0, a0, a1
  csrr t2, vtype
  li a0, -1
  li a1, 0x1b
  vsetvl t0, a0, a1
  csrr t1, vl
  vsetvl t0, x0, a1
  csrr t3, vlenb

  // A vill vtype still allows whole-register moves through memory
  li a1, 0x100
  vsetvl t0, a0, a1
  la a2, buffer
  vs1r.v v1, (a2)
  vl1re32.v v2, (a2)
  vsetvli t0, x0, e64, m1, ta, ma

  TEST_END

  .data
  .align 6
buffer: .zero 64
