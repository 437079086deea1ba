// Unit-stride loads and stores at every EEW, masked, with tails, mask and
// whole-register forms, fault-only-first without a fault and vstart resume
#include "mvu_test.h"

.macro fill_data
  la a0, data
  li a1, 512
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

.macro memory eew, lmul, avl, offset
  li a0, \avl
  vsetvli t0, a0, e\eew, \lmul, tu, mu
  la a1, data + \offset
  la a2, out + \offset
  vle\eew\().v v8, (a1)
  vse\eew\().v v8, (a2)
  vle\eew\().v v16, (a1), v0.t
  vse\eew\().v v16, (a2), v0.t
  vle\eew\()ff.v v24, (a1)
  csrr t1, vl
.endm

  TEST_START
  fill_data
  la a0, data
  vl8re8.v v0, (a0)
  vl8re64.v v8, (a0)
  vl8re32.v v16, (a0)
  vl8re16.v v24, (a0)

.irp lmul, m1, m2, m4, m8
  memory 8, \lmul, 100, 0
  memory 16, \lmul, 1000, 64
  memory 32, \lmul, 13, 128
  memory 64, \lmul, 64, 256
.endr
  memory 8, mf8, 7, 8
  memory 16, mf4, 3, 32
  memory 32, mf2, 8, 4

  // Mixed EEW against SEW
  li a0, 24
  vsetvli t0, a0, e16, m2, tu, mu
  la a1, data + 1024
  vle8.v v3, (a1)
  vle32.v v4, (a1), v0.t
  vle64.v v8, (a1)
  vse8.v v3, (a1)
  vse64.v v8, (a1), v0.t

  // Mask loads and stores
  li a0, 77
  vsetvli t0, a0, e8, m1, tu, mu
  la a1, data + 2048
  vlm.v v5, (a1)
  la a2, out + 2048
  vsm.v v5, (a2)

  // Whole registers
  la a1, data + 3000
  vl1re8.v v1, (a1)
  vl2re16.v v2, (a1)
  vl4re32.v v4, (a1)
  vl8re64.v v16, (a1)
  la a2, out + 3072
  vs1r.v v1, (a2)
  vs2r.v v2, (a2)
  vs4r.v v4, (a2)
  vs8r.v v16, (a2)

  // A load resumes from vstart, a store too
  li a0, 16
  vsetvli t0, a0, e32, m1, tu, mu
  la a1, data + 320
  csrwi vstart, 3
  vle32.v v9, (a1)
  csrr t1, vstart
  csrwi vstart, 5
  vse32.v v9, (a1), v0.t

  // vstart at or above vl and vl 0 touch nothing
  csrwi vstart, 16
  vle32.v v10, (a1)
  csrwi vstart, 20
  vse32.v v10, (a1)
  vsetivli t0, 0, e64, m1, tu, mu
  vle64.v v11, (a1), v0.t
  vse64.v v11, (a1)

  TEST_END

  .data
  .align 12
data: .zero 4096
out: .zero 4096
