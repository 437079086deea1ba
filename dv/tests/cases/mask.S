// Compares into masks, carries and masked arithmetic with tails undisturbed
#include "mvu_test.h"

  TEST_START
  la a0, data
  li a1, 64
  li a2, 0x0123456789abcdef
1:
  sd a2, 0(a0)
  slli a3, a2, 13
  xor a2, a2, a3
  srli a3, a2, 7
  xor a2, a2, a3
  slli a3, a2, 17
  xor a2, a2, a3
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 1b

  la a0, data
  vl8re64.v v8, (a0)
  vl1re8.v v0, (a0)

  // Mask results with vl short of VLMAX leave the tail bits alone
  li a0, 45
  vsetvli t0, a0, e8, m1, tu, mu
  vmseq.vi v1, v8, 0
  vmsne.vv v2, v8, v9
  vmsltu.vv v3, v8, v9, v0.t
  vmsle.vi v4, v9, -1
  vmsgt.vx v5, v10, a0, v0.t
  vmadc.vim v6, v8, 5, v0
  vmsbc.vvm v7, v8, v9, v0

  // The mask feeds the next masked operation
  vmv1r.v v0, v2
  vadd.vi v11, v12, 1, v0.t
  vmv1r.v v0, v3
  vsub.vv v12, v13, v14, v0.t
  li a0, 13
  vsetvli t0, a0, e32, m2, tu, mu
  vmslt.vv v0, v8, v10
  vmerge.vvm v14, v10, v12, v0
  vor.vi v12, v12, 15, v0.t

  // vl 0 writes nothing
  vsetivli t0, 0, e16, m1, tu, mu
  vadd.vv v13, v13, v13
  vmseq.vv v1, v8, v8

  TEST_END

  .data
  .align 6
data: .zero 512
