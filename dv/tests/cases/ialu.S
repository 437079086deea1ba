// Integer ALU over every SEW and LMUL, masked and unmasked, with tails
#include "mvu_test.h"

.macro fill_data
  la a0, data
  li a1, 256
  li a2, 0x9e3779b97f4a7c15
  li a3, 88172645463325252
1:
  mul a3, a3, a2
  addi a3, a3, 1
  sd a3, 0(a0)
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 1b
.endm

// Single-width operations at one vtype, vl = avl
.macro single sew, lmul, avl
  li a0, \avl
  vsetvli t0, a0, \sew, \lmul, tu, mu
  li a1, -3
  li a2, 0x55
  vadd.vv v8, v16, v24
  vadd.vx v8, v16, a1, v0.t
  vadd.vi v8, v24, -7
  vsub.vv v16, v24, v8, v0.t
  vsub.vx v24, v8, a2
  vrsub.vx v8, v16, a1
  vrsub.vi v16, v8, 9, v0.t
  vand.vv v24, v8, v16
  vor.vx v8, v24, a2, v0.t
  vxor.vi v16, v24, -1
  vsll.vv v8, v16, v24
  vsll.vi v24, v8, 5, v0.t
  vsrl.vx v16, v24, a2
  vsra.vv v8, v16, v24, v0.t
  vsra.vi v24, v8, 31
  vminu.vv v16, v8, v24
  vmin.vx v8, v16, a1, v0.t
  vmaxu.vx v24, v8, a2
  vmax.vv v16, v24, v8, v0.t
  vmseq.vv v1, v8, v16
  vmsne.vi v2, v24, 3, v0.t
  vmsltu.vx v3, v16, a2
  vmslt.vv v4, v8, v24, v0.t
  vmsleu.vi v5, v16, 7
  vmsle.vx v6, v24, a1, v0.t
  vmsgtu.vi v7, v8, 2
  vmsgt.vx v1, v16, a1, v0.t
  vmerge.vvm v8, v16, v24, v0
  vmerge.vxm v16, v24, a1, v0
  vmerge.vim v24, v8, 11, v0
  vmv.v.v v8, v16
  vmv.v.x v16, a2
  vmv.v.i v24, -9
  vadc.vvm v8, v16, v24, v0
  vadc.vim v16, v24, 4, v0
  vsbc.vxm v24, v8, a1, v0
  vmadc.vvm v2, v16, v24, v0
  vmadc.vx v3, v8, a2
  vmsbc.vvm v4, v24, v8, v0
  vmsbc.vv v5, v16, v24
.endm

// Widening, narrowing and extension, for LMUL up to 4
.macro wide sew, lmul, avl
  li a0, \avl
  vsetvli t0, a0, \sew, \lmul, tu, mu
  li a1, -100
  vwaddu.vv v8, v16, v20
  vwadd.vx v8, v20, a1, v0.t
  vwsubu.vx v8, v16, a1
  vwsub.vv v8, v20, v16, v0.t
  vwaddu.wv v8, v8, v20
  vwadd.wx v24, v8, a1
  vwsubu.wv v24, v8, v16, v0.t
  vwsub.wx v8, v24, a1
  vnsrl.wi v4, v8, 3
  vnsrl.wx v6, v24, a1, v0.t
  vnsra.wv v4, v8, v16
  vnsra.wi v6, v24, 17, v0.t
.endm

  TEST_START
  fill_data
  la a0, data
  vl8re64.v v0, (a0)
  addi a0, a0, 512
  vl8re64.v v8, (a0)
  addi a0, a0, 512
  vl8re64.v v16, (a0)
  addi a0, a0, 512
  vl8re64.v v24, (a0)

.irp lmul, m1, m2, m4, m8
  single e8, \lmul, 37
  single e16, \lmul, 200
  single e32, \lmul, 9
  single e64, \lmul, 1000
.endr
  single e8, mf8, 5
  single e8, mf4, 16
  single e16, mf2, 11
  single e32, mf2, 8

.irp lmul, mf2, m1, m2
  wide e8, \lmul, 60
  wide e16, \lmul, 13
  wide e32, \lmul, 100
.endr
  wide e8, mf8, 3
  wide e16, mf4, 4

  // Extensions
  li a0, 29
  vsetvli t0, a0, e64, m8, tu, mu
  vzext.vf2 v8, v20
  vsext.vf4 v16, v28, v0.t
  vzext.vf8 v24, v9
  vsetvli t0, a0, e32, m4, tu, mu
  vsext.vf2 v8, v22
  vzext.vf4 v16, v29, v0.t
  vsetvli t0, a0, e16, m1, tu, mu
  vsext.vf2 v9, v3, v0.t

  // Whole-register moves ignore vl
  vsetivli t0, 1, e8, m1, tu, mu
  vmv1r.v v3, v12
  vmv2r.v v6, v10
  vmv4r.v v12, v20
  vmv8r.v v24, v8

  TEST_END

  .data
  .align 6
data: .zero 2048
