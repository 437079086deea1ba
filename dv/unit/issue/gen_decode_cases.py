#!/usr/bin/env python3
"""Builds decode_cases.txt, the legality table of the issue testbench.

The expected outcome of every case is written here by hand from the RISC-V
vector specification and Spike's checks, except the widening overlap sweep,
whose legality comes from widen_legal() below. The register groups a legal
vector case reads and writes come from groups(), which works from the
mnemonic and the operand fields, never from the RTL tables. The script
assembles the mnemonics with riscv64-unknown-elf-as. With --spike it also
runs every case on Spike (--isa=rv64gcv_zvfh_zvl512b) in the build folder and
reports any case where Spike disagrees with the table.

Scalar operands: a0 = rs1, a1 = rs2, fa0 = rs1 bits, results go to a2.
"""

import argparse
import os
import re
import subprocess
import sys

AS = "riscv64-unknown-elf-as"
MARCH = "rv64gcv_zvfh"
SPIKE_ISA = "rv64gcv_zvfh_zvl512b"

SEW = {"e8": 0, "e16": 1, "e32": 2, "e64": 3}
LMUL = {"m1": 0, "m2": 1, "m4": 2, "m8": 3, "mf8": 5, "mf4": 6, "mf2": 7}
ILL = 1 << 63


def vtype(text):
    """'e32m2' or 'e8mf8,ta,ma' to a raw vtype value, 'ill' to vill."""
    if text == "ill":
        return ILL
    parts = text.split(",")
    match = re.fullmatch(r"(e\d+)(m\w+)", parts[0])
    value = SEW[match.group(1)] << 3 | LMUL[match.group(2)]
    if "ta" in parts:
        value |= 1 << 6
    if "ma" in parts:
        value |= 1 << 7
    return value


def vlmax(raw):
    if raw & ILL:
        return 0
    sew = 8 << ((raw >> 3) & 7)
    lmul = raw & 7
    frac = {5: 8, 6: 4, 7: 2}
    return (512 // sew) // frac[lmul] if lmul in frac else (512 // sew) << lmul


def opv(funct6, vm, vs2, vs1, funct3, vd):
    return ".word 0x%08x" % (funct6 << 26 | vm << 25 | vs2 << 20 | vs1 << 15 | funct3 << 12 |
                             vd << 7 | 0x57)


def mem(opcode, nf, mew, mop, vm, lumop, rs1, width, vd):
    return ".word 0x%08x" % (nf << 29 | mew << 28 | mop << 26 | vm << 25 | lumop << 20 |
                             rs1 << 15 | width << 12 | vd << 7 | opcode)


CASES = []


def case(asm, vt="e32m1", legal=True, avl=8, vstart=0, frm=0, rs1=0, rs2=0, **checks):
    CASES.append(dict(asm=asm, vt=vt, legal=legal, avl=avl, vstart=vstart, frm=frm, rs1=rs1,
                      rs2=rs2, checks=checks))


def ill(asm, vt="e32m1", **kwargs):
    case(asm, vt, False, **kwargs)


def widen_legal(dest, dest_emul, source, source_emul):
    """A wider destination may overlap a narrow source only in the destination's
    highest-numbered part, and only when the source EMUL is 1 or more (RISC-V V
    extension 1.0, section 5.2)."""
    dest_regs = 1 << max(dest_emul, 0)
    source_regs = 1 << max(source_emul, 0)
    if dest % dest_regs or source % source_regs:
        return False
    if source + source_regs <= dest or dest + dest_regs <= source:
        return True
    return source_emul >= 0 and source == dest + dest_regs - source_regs


# Integer arithmetic, SSS shape
case("vadd.vv v1,v2,v3")
case("vadd.vv v2,v4,v6", "e32m2")
ill("vadd.vv v1,v4,v6", "e32m2")
ill("vadd.vv v2,v5,v6", "e32m2")
ill("vadd.vv v2,v4,v7", "e32m2")
case("vadd.vx v8,v16,a0", "e8m8", rs1=7, usc=7)
ill("vadd.vx v8,v17,a0", "e8m8")
ill("vadd.vi v0,v1,5,v0.t", "e8m1")
case("vadd.vi v1,v2,-3,v0.t", "e8m1", usc=0xfffffffffffffffd)
ill("vadd.vv v1,v2,v3", vstart=1)
ill("vadd.vv v1,v2,v3", "ill")
case("vadd.vv v1,v2,v3", "e8mf8", avl=100, evl=8)
case("vsub.vx v1,v2,a0")
case("vrsub.vi v1,v2,4", usc=4)
ill(opv(0x02, 1, 2, 1, 3, 1))
case("vminu.vv v1,v2,v3")
case("vmax.vx v1,v2,a0")
ill(opv(0x04, 1, 2, 1, 3, 1))
case("vand.vi v1,v2,15")
case("vor.vx v4,v8,a0", "e16m4")
case("vxor.vv v4,v8,v12", "e16m4")
ill("vxor.vv v4,v8,v13", "e16m4")
case("vadc.vvm v1,v2,v3,v0")
ill("vadc.vvm v0,v2,v3,v0")
ill(opv(0x10, 1, 2, 3, 0, 1))
case("vmadc.vvm v0,v2,v3,v0")
case("vmadc.vv v1,v2,v3")
case("vmadc.vv v2,v2,v4", "e32m2")
ill("vmadc.vv v3,v2,v4", "e32m2")
case("vmsbc.vx v1,v2,a0")
case("vsbc.vxm v1,v2,a0,v0")
ill(opv(0x12, 0, 2, 1, 3, 1))
case("vmerge.vvm v1,v2,v3,v0")
ill("vmerge.vvm v0,v2,v3,v0")
case("vmv.v.v v2,v4", "e32m2")
ill("vmv.v.v v2,v5", "e32m2")
case("vmv.v.x v2,a0", "e32m2")
case("vmv.v.i v3,-1", usc=0xffffffffffffffff)
ill(opv(0x17, 1, 1, 2, 0, 3))
case("vmseq.vv v0,v2,v4,v0.t", "e32m2")
case("vmslt.vv v1,v2,v4", "e32m2")
ill("vmslt.vv v3,v2,v4", "e32m2")
case("vmseq.vv v2,v2,v4", "e32m2")
ill("vmsne.vv v1,v2,v5", "e32m2")
case("vmsgt.vi v1,v2,3")
ill(opv(0x1b, 1, 2, 3, 3, 1))
ill(opv(0x1e, 1, 2, 3, 0, 1))
case("vmsleu.vi v1,v2,-1", usc=0xffffffffffffffff)
case("vsadd.vv v1,v2,v3")
case("vsaddu.vi v1,v2,-2", usc=0xfffffffffffffffe)
ill(opv(0x23, 1, 2, 3, 3, 1))
case("vsll.vi v1,v2,31", usc=31)
case("vsra.vx v1,v2,a0")
case("vssrl.vi v1,v2,17", usc=17)
case("vsmul.vv v1,v2,v3")
case("vmul.vv v1,v2,v3")
case("vdivu.vx v1,v2,a0")
case("vmacc.vv v2,v4,v6", "e32m2")
ill("vmacc.vv v3,v4,v6", "e32m2")
case("vmulh.vv v1,v2,v3", "e64m1")
case("vaadd.vv v1,v2,v3")
case("vasubu.vx v1,v2,a0")

# Whole-register moves
case("vmv1r.v v1,v2", evl=16)
case("vmv2r.v v2,v4", "e32m1", evl=32)
ill("vmv2r.v v1,v4")
case("vmv4r.v v4,v8", "e8m1", evl=256)
case("vmv8r.v v8,v16", "e64m1", evl=64)
ill("vmv8r.v v8,v17")
ill(opv(0x27, 1, 2, 2, 3, 1))
ill("vmv1r.v v1,v2", vstart=2)
ill("vmv1r.v v1,v2", "ill")

# Narrowing
case("vnsrl.wv v1,v2,v3", "e16m1")
case("vnsrl.wv v2,v2,v3", "e16m1")
ill("vnsrl.wv v3,v2,v4", "e16m1")
ill("vnsrl.wi v1,v2,3", "e64m1")
ill("vnsrl.wv v8,v16,v3", "e8m8")
ill("vnsrl.wv v1,v3,v4", "e8m1")
case("vnclipu.wi v1,v2,3", "e16mf2", usc=3)
ill("vnsrl.wv v4,v2,v6", "e16m2")
case("vnsrl.wv v4,v8,v6", "e16m2")
ill("vnsrl.wv v0,v4,v8,v0.t", "e16m2")
case("vnclip.wx v1,v2,a0", "e32m1")
case("vnsra.wv v4,v8,v12", "e8m4")

# Widening
case("vwadd.vv v2,v4,v6")
ill("vwadd.vv v1,v4,v6")
ill("vwadd.vv v2,v2,v6")
case("vwadd.vv v2,v3,v6")
case("vwadd.vv v4,v6,v8", "e32m2")
ill("vwadd.vv v4,v5,v8", "e32m2")
ill("vwadd.vv v2,v4,v6", "e64m1")
ill("vwadd.vv v8,v16,v24", "e32m8")
case("vwadd.vv v2,v4,v6", "e16mf2")
ill("vwadd.vv v2,v2,v6", "e16mf2")
case("vwadd.wv v2,v4,v6")
ill("vwadd.wv v2,v3,v6")
case("vwadd.wv v2,v2,v6")
case("vwadd.wv v2,v4,v3")
ill("vwadd.wv v2,v4,v2")
case("vwaddu.wx v2,v4,a0")
case("vwmacc.vx v2,a0,v4")
case("vwmaccus.vx v2,a0,v4")
ill(opv(0x3e, 1, 4, 6, 2, 2))
case("vwmul.vv v4,v8,v12", "e32m2")
case("vwmulu.vx v8,v16,a0", "e16m4")
ill("vwmulu.vx v4,v8,a0", "e16m4")
case("vwadd.vv v2,v4,v6,v0.t")
ill("vwadd.vv v0,v4,v6,v0.t")

# Extension
case("vzext.vf2 v2,v4", "e16m1")
ill("vzext.vf2 v2,v4", "e8m1")
ill("vsext.vf4 v2,v4", "e16m1")
case("vsext.vf4 v2,v4", "e32m1")
case("vsext.vf8 v8,v1", "e64m8")
case("vzext.vf8 v8,v15", "e64m8")
ill("vzext.vf8 v8,v8", "e64m8")
ill("vzext.vf2 v2,v2", "e16m1")
case("vzext.vf4 v1,v2", "e32mf2")
ill("vzext.vf4 v1,v2", "e16mf4")
case("vzext.vf2 v2,v3", "e32m2")
ill("vzext.vf2 v2,v3", "e32m4")

# Reductions
case("vredsum.vs v1,v2,v3", "e32m2")
ill("vredsum.vs v1,v3,v4", "e32m2")
case("vredsum.vs v0,v2,v3,v0.t", "e32m2")
ill("vredsum.vs v1,v2,v3", vstart=1)
ill("vwredsum.vs v1,v2,v3", "e64m1")
case("vwredsumu.vs v1,v2,v3", "e32m1")
ill(opv(0x00, 1, 2, 3, 6, 1))
case("vredmaxu.vs v1,v8,v3", "e8m8")

# Slides and gathers
case("vslideup.vx v2,v4,a0", "e32m2")
ill("vslideup.vx v4,v4,a0", "e32m2")
case("vslidedown.vx v4,v4,a0", "e32m2")
case("vslideup.vi v1,v2,31", usc=31)
ill("vslide1up.vx v1,v1,a0")
case("vslide1down.vx v1,v1,a0")
ill(opv(0x0f, 1, 2, 3, 0, 1))
case("vslideup.vx v1,v2,a0,v0.t")
ill("vslideup.vx v0,v2,a0,v0.t")
case("vrgather.vv v1,v2,v3")
ill("vrgather.vv v1,v1,v3")
ill("vrgather.vv v3,v2,v3")
case("vrgather.vi v1,v2,7", usc=7)
ill("vrgather.vx v2,v2,a0")
ill("vrgatherei16.vv v1,v2,v3", "e8m1")
case("vrgatherei16.vv v1,v2,v4", "e8m1")
ill("vrgatherei16.vv v4,v2,v4", "e8m1")
ill("vrgatherei16.vv v8,v16,v24", "e8m8")
case("vrgatherei16.vv v2,v4,v6", "e64m1")

# Mask instructions and permutations
case("vcompress.vm v1,v2,v3")
ill("vcompress.vm v2,v2,v3")
ill("vcompress.vm v2,v4,v3", "e32m2")
ill("vcompress.vm v1,v2,v3", vstart=1)
case("vmand.mm v1,v2,v3")
ill("vmand.mm v1,v2,v3", "ill")
case("vmnand.mm v0,v0,v0")
ill(opv(0x19, 0, 2, 3, 2, 1))
case("vmxnor.mm v3,v3,v3", "e64m8")
case("vmsbf.m v1,v2")
ill("vmsbf.m v2,v2")
ill("vmsbf.m v0,v2,v0.t")
case("vmsif.m v1,v2,v0.t")
case("vmsof.m v1,v2")
case("viota.m v2,v1", "e32m2")
ill("viota.m v2,v3", "e32m2")
ill("viota.m v2,v1", "e32m2", vstart=3)
ill("viota.m v0,v2,v0.t")
case("vid.v v2", "e32m2")
ill("vid.v v1", "e32m2")
ill("vid.v v0,v0.t")
case("vcpop.m a2,v2")
case("vfirst.m a2,v2,v0.t")
ill("vcpop.m a2,v2", vstart=1)
case("vmv.x.s a2,v3", "e8m8")
ill("vmv.x.s a2,v3", vstart=1)
case("vmv.s.x v3,a0")
ill("vmv.s.x v3,a0", "ill")
ill(opv(0x10, 0, 3, 0, 2, 12))

# Floating point
case("vfadd.vv v1,v2,v3")
ill("vfadd.vv v1,v2,v3", "e8m1")
case("vfadd.vv v1,v2,v3", "e16m1")
case("vfadd.vv v1,v2,v3", "e64m1")
ill("vfadd.vv v1,v2,v3", frm=5)
ill("vfadd.vv v1,v2,v3", frm=7)
case("vfadd.vv v1,v2,v3", frm=4)
ill("vfadd.vv v1,v2,v3", vstart=1)
case("vfadd.vf v1,v2,fa0", "e16m1", rs1=0xffffffffffff3c00, usc=0x3c00)
case("vfadd.vf v1,v2,fa0", "e16m1", rs1=0x0000000000003c00, usc=0x7e00)
case("vfadd.vf v1,v2,fa0", "e32m1", rs1=0x3f800000, usc=0x7fc00000)
case("vfadd.vf v1,v2,fa0", "e32m1", rs1=0xffffffff3f800000, usc=0x3f800000)
case("vfmul.vf v1,v2,fa0", "e64m1", rs1=0x3ff0000000000000, usc=0x3ff0000000000000)
case("vfwadd.vv v2,v4,v6", "e16m1")
case("vfwadd.vv v2,v4,v6", "e32m1")
ill("vfwadd.vv v2,v4,v6", "e64m1")
ill("vfwadd.vv v2,v4,v6", "e8m1")
case("vfwadd.wf v2,v4,fa0", "e16m1")
case("vfwmacc.vf v4,fa0,v2", "e32m2")
ill("vfwmacc.vf v4,fa0,v5", "e32m2")
case("vfredusum.vs v1,v2,v3")
ill("vfredosum.vs v1,v2,v3", vstart=2)
case("vfwredusum.vs v1,v2,v3", "e16m1")
ill("vfwredosum.vs v1,v2,v3", "e64m1")
ill("vfredmax.vs v1,v2,v3", "e8m1")
case("vfcvt.x.f.v v1,v2")
ill("vfcvt.x.f.v v1,v2", "e8m1")
case("vfwcvt.f.x.v v2,v4", "e8m1")
ill("vfwcvt.f.f.v v2,v4", "e8m1")
case("vfwcvt.f.f.v v2,v4", "e16m1")
case("vfwcvt.xu.f.v v2,v4", "e32m1")
ill("vfwcvt.xu.f.v v2,v4", "e8m1")
case("vfwcvt.rtz.x.f.v v2,v4", "e16mf2")
case("vfncvt.xu.f.w v1,v2", "e8m1")
ill("vfncvt.f.xu.w v1,v2", "e8m1")
case("vfncvt.f.f.w v1,v2", "e16m1")
case("vfncvt.rod.f.f.w v1,v2", "e32m1")
ill("vfncvt.rod.f.f.w v1,v2", "e64m1")
case("vfncvt.x.f.w v2,v2", "e32m1")
ill("vfncvt.x.f.w v3,v2", "e32m1")
case("vfsqrt.v v1,v2")
case("vfclass.v v1,v2", "e16m1")
case("vfrec7.v v1,v2", "e16m1")
case("vfrsqrt7.v v1,v2", "e64m1")
ill(opv(0x13, 1, 2, 1, 1, 1))
case("vfmv.f.s fa2,v3")
ill("vfmv.f.s fa2,v3", "e8m1")
ill("vfmv.f.s fa2,v3", frm=5)
case("vfmv.s.f v3,fa0", rs1=0xffffffff40000000, usc=0x40000000)
case("vfmv.v.f v2,fa0", "e32m2")
case("vfmerge.vfm v2,v4,fa0,v0", "e32m2")
ill("vfmerge.vfm v0,v4,fa0,v0", "e32m2")
ill("vfmerge.vfm v2,v4,fa0,v0", "e32m2", frm=6)
case("vmfeq.vv v0,v2,v4")
case("vmfgt.vf v1,v2,fa0")
ill(opv(0x1d, 1, 2, 4, 1, 1))
ill("vmfle.vv v3,v2,v4", "e32m2")
ill("vfslide1up.vf v1,v1,fa0")
case("vfslide1down.vf v1,v1,fa0")
case("vfmacc.vv v1,v2,v3")
case("vfdiv.vf v1,v2,fa0")
case("vfrdiv.vf v1,v2,fa0")
ill(opv(0x21, 1, 2, 3, 1, 1))
case("vfmin.vv v1,v2,v3", "e16m1")
case("vfsgnjx.vf v1,v2,fa0", "e64m1")

# Unit-stride, strided and segment loads and stores
case("vle32.v v1,(a0)", unit="lsu", usc=0x1000, rs1=0x1000)
ill("vle32.v v1,(a0)", "e32m2")
case("vle8.v v1,(a0)", "e32m2")
ill("vle64.v v1,(a0)", "e8m1")
case("vle64.v v8,(a0)", "e8m1")
ill("vle64.v v8,(a0)", "e8m2")
case("vle8.v v1,(a0)", "e64m1")
case("vle8.v v1,(a0)", "e32mf2")
case("vle8.v v1,(a0)", "e16mf4")
case("vle64.v v1,(a0)", "e8mf8")
ill("vle32.v v0,(a0),v0.t")
case("vle32.v v1,(a0),v0.t")
case("vse32.v v0,(a0),v0.t")
case("vle32.v v1,(a0)", vstart=3)
ill("vle32.v v1,(a0)", "ill")
case("vlseg8e32.v v0,(a0)")
case("vlseg8e32.v v24,(a0)")
ill("vlseg8e32.v v25,(a0)")
case("vlseg2e32.v v0,(a0)", "e32m4")
ill("vlseg4e32.v v0,(a0)", "e32m4")
case("vlseg4e32.v v0,(a0)", "e32m2")
ill("vlseg5e32.v v0,(a0)", "e32m2")
case("vlseg2e8.v v0,(a0)", "e32m4")
case("vlseg8e8.v v0,(a0)", "e8mf2")
ill("vsseg8e32.v v25,(a0)")
case("vlseg2e64.v v30,(a0)", "e64m1")
ill("vlseg2e64.v v31,(a0)", "e64m1")
case("vlse32.v v2,(a0),a1", "e32m2")
case("vsse16.v v1,(a0),a1")
case("vle32ff.v v1,(a0)")
ill("vse32.v v1,(a0)", "e64m8")
ill(mem(0x27, 0, 0, 0, 1, 16, 10, 6, 1))

# Indexed
case("vluxei32.v v2,(a0),v4", "e32m2")
ill("vluxei8.v v2,(a0),v3", "e32m2")
case("vluxei8.v v2,(a0),v6", "e32m2")
case("vluxei64.v v2,(a0),v2")
case("vluxei64.v v2,(a0),v4")
ill("vluxei64.v v3,(a0),v2")
case("vluxei16.v v4,(a0),v5", "e32m2")
ill("vluxei16.v v4,(a0),v4", "e32m2")
ill("vloxseg2ei32.v v2,(a0),v2")
case("vloxseg2ei32.v v2,(a0),v8")
ill("vluxei32.v v0,(a0),v8,v0.t")
case("vsuxei32.v v4,(a0),v4")
case("vluxei64.v v8,(a0),v16", "e8m1")
ill("vluxei64.v v8,(a0),v16", "e8m2")
ill("vsoxei64.v v8,(a0),v17", "e8m1")

# Mask and whole-register accesses
case("vlm.v v1,(a0)", "e32m2", avl=17, evl=3)
case("vsm.v v1,(a0)", "e8m8", avl=300, evl=38)
ill(mem(0x07, 0, 0, 0, 0, 11, 10, 0, 1))
case("vl1re32.v v1,(a0)", evl=16)
ill("vl2re32.v v1,(a0)")
case("vl2re32.v v2,(a0)", evl=32)
case("vl8re64.v v8,(a0)", evl=64)
case("vl4re8.v v4,(a0)", evl=256)
case("vl1re8.v v1,(a0)", "ill", evl=64)
case("vl1re16.v v1,(a0)", vstart=3, evl=32)
case("vs1r.v v1,(a0)", evl=64)
ill("vs2r.v v3,(a0)")
case("vs8r.v v8,(a0)", "ill", evl=512)
ill(mem(0x07, 2, 0, 0, 1, 8, 10, 0, 1))
ill(mem(0x27, 0, 0, 0, 1, 8, 10, 6, 1))
ill(mem(0x07, 0, 1, 0, 1, 0, 10, 0, 1))

# Register groups of masks, fractional EMUL, vd sources and single elements
case("vadd.vv v8,v16,v24,v0.t", "e8m8")
case("vadd.vv v8,v16,v24,v0.t", "e16m8")
case("vadd.vv v1,v2,v3,v0.t", "e8mf2")
case("vmseq.vv v1,v8,v16", "e8m8")
case("vmseq.vv v1,v8,v16", "e16m8")
case("vmseq.vx v0,v8,a0,v0.t", "e8m8")
case("vmand.mm v1,v2,v3", "e8m8")
case("vmsof.m v1,v2,v0.t", "e8m8")
case("vcpop.m a2,v2,v0.t", "e8m8")
case("viota.m v8,v1", "e8m8")
case("vcompress.vm v8,v16,v1", "e8m8")
case("vmacc.vv v4,v8,v12", "e32m4")
case("vnmsub.vx v2,a0,v4", "e32m2")
case("vfmadd.vf v1,fa0,v2", "e16mf2")
case("vwmacc.vv v8,v4,v6", "e16m2")
case("vfwmacc.vf v2,fa0,v1", "e16mf2")
case("vwmaccu.vx v4,a0,v3", "e8mf2")
case("vnsrl.wv v1,v2,v3", "e16mf2")
case("vsext.vf8 v1,v2", "e64m1")
case("vzext.vf2 v8,v4", "e16m8")
case("vrgatherei16.vv v8,v16,v24", "e8m4")
case("vrgatherei16.vv v1,v2,v3", "e64m1")
case("vredsum.vs v1,v8,v2,v0.t", "e8m8")
case("vwredsum.vs v1,v2,v3", "e8mf4")
case("vmv.s.x v3,a0", "e8m8")
case("vmv.x.s a2,v3", "e64m8")
case("vfmv.f.s fa2,v5", "e16m4")
case("vmerge.vvm v4,v8,v12,v0", "e32m4")
case("vfmerge.vfm v1,v2,fa0,v0", "e16mf4")
case("vadc.vim v8,v16,3,v0", "e8m8", usc=3)
case("vmadc.vvm v1,v8,v16,v0", "e8m8")
case("vmv.v.v v8,v16", "e8m8")
case("vid.v v4,v0.t", "e16m4")
case("vslidedown.vi v8,v16,3,v0.t", "e8m8")
case("vlseg3e16.v v4,(a0),v0.t", "e32m1")
case("vsseg2e64.v v4,(a0)", "e32m2")
case("vsuxseg2ei8.v v4,(a0),v2", "e32m2")
case("vloxei16.v v8,(a0),v16", "e8m4")
case("vlse8.v v1,(a0),a1,v0.t", "e32mf2")
case("vlm.v v3,(a0)", "e8m8", avl=512)
case("vsm.v v3,(a0)", "e32mf2")
case("vl4re16.v v4,(a0)")
case("vs2r.v v6,(a0)", "e8mf8")
case("vmv4r.v v4,v8", "e8mf8")

# No active element, so no group is held
case("vadd.vv v8,v16,v24,v0.t", "e8m8", avl=0)
case("vfmacc.vv v4,v8,v12", "e32m4", avl=0)
case("vredsum.vs v1,v8,v2", "e8m8", avl=0)
case("vcpop.m a2,v2,v0.t", "e8m8", avl=0)
case("vmv.s.x v3,a0", "e8m8", avl=0)
case("vmv.x.s a2,v3", "e64m8", avl=0)
case("vfmv.f.s fa2,v5", "e16m4", avl=0)
case("vmv2r.v v2,v4", "e32m1", avl=0, evl=32)
case("vle32.v v1,(a0)", avl=8, vstart=8)
case("vluxei16.v v8,(a0),v16,v0.t", "e8m4", avl=40, vstart=100)
case("vsse64.v v4,(a0),a1", "e64m2", avl=0)
case("vlm.v v3,(a0)", "e8m8", avl=0, evl=0)
case("vlm.v v3,(a0)", "e8m8", avl=9, vstart=1, evl=2)
case("vsm.v v3,(a0)", "e8m8", avl=16, vstart=2, evl=2)
case("vl1re16.v v1,(a0)", vstart=32, evl=32)
case("vl2re8.v v2,(a0)", "ill", vstart=127, evl=128)
case("vs4r.v v4,(a0)", "e8m1", avl=0, vstart=255, evl=256)
case("vs4r.v v4,(a0)", "e8m1", vstart=256, evl=256)

# Widening overlap at every LMUL. The destination is v8 and one narrow source
# walks across it, so a destination of the wrong size moves the legal spot.
for name, lmul in [("mf8", -3), ("mf4", -2), ("mf2", -1), ("m1", 0), ("m2", 1), ("m4", 2)]:
    span = 1 << max(lmul, 0)
    for source in range(8 - 2 * span, 8 + 2 * span + 1):
        legal = widen_legal(8, lmul + 1, source, lmul)
        case("vwadd.vv v8,v%d,v24" % source, "e8" + name, legal)
        case("vwadd.vv v8,v24,v%d" % source, "e8" + name, legal)
        case("vwadd.wv v8,v24,v%d" % source, "e8" + name, legal)
        case("vwmacc.vv v8,v%d,v24" % source, "e8" + name, legal)
for name, lmul in [("mf4", -2), ("m1", 0), ("m4", 2)]:
    span = 1 << max(lmul, 0)
    for source in (8, 8 + span, 8 + 2 * span - span):
        case("vfwadd.vv v8,v%d,v24" % source, "e16" + name, widen_legal(8, lmul + 1, source, lmul))
ill("vwadd.vv v8,v16,v24", "e8m8")
ill("vwadd.wv v8,v16,v24", "e16m8")

# vset*
case("vsetvli a2,a0,e32,m1,ta,ma", rs1=5, scalar=5, vl=5)
case("vsetvli a2,a0,e32,m1,ta,ma", rs1=100, scalar=16, vl=16)
case("vsetvli a2,zero,e8,m8,ta,ma", scalar=512, vl=512)
case("vsetvli zero,zero,e16,m1,ta,ma", "e32m2", avl=10, scalar=10, vl=10)
case("vsetvli zero,zero,e16,m2,ta,ma", "e32m2", avl=10, scalar=0, vl=0)
case("vsetvli zero,zero,e8,m1,ta,ma", "ill", scalar=0, vl=0)
case("vsetivli a2,31,e64,m8,ta,ma", scalar=31, vl=31)
case("vsetivli a2,0,e8,m1,ta,ma", scalar=0, vl=0)
case("vsetvli a2,zero,e16,mf4,ta,ma", scalar=8, vl=8)
case("vsetvli a2,a0,e64,mf2,ta,ma", rs1=4, scalar=0, vl=0)
case("vsetvli a2,a0,e8,mf8,ta,ma", rs1=100, scalar=8, vl=8)
case("vsetvl a2,a0,a1", rs1=5, rs2=1 << 63, scalar=0, vl=0)
case("vsetvl a2,a0,a1", rs1=5, rs2=0x100, scalar=0, vl=0)
case("vsetvl a2,a0,a1", rs1=5, rs2=0x4, scalar=0, vl=0)
case("vsetvl a2,a0,a1", rs1=5, rs2=0x20, scalar=0, vl=0)
case("vsetvl a2,a0,a1", rs1=3, rs2=0xd0, scalar=3, vl=3)
case("vsetvl a2,a0,a1", rs1=1 << 40, rs2=0x13, scalar=128, vl=128)
case("vsetvli a2,a0,e32,m1,ta,ma", "e8m1", vstart=5, rs1=6, scalar=6, vl=6)
ill(opv(0x21, 0, 2, 10, 7, 12))

# Zicsr on the vector CSRs
case("csrr a2,vl", "e32m2", avl=9, scalar=9)
case("csrr a2,vtype", "e32m2,ta", scalar=0x51)
case("csrr a2,vtype", "ill", scalar=1 << 63)
case("csrr a2,vlenb", scalar=64)
ill("csrw vl,a0", rs1=3)
ill("csrrs a2,vtype,a0", rs1=0)
case("csrrs a2,vlenb,zero", scalar=64)
case("csrr a2,vstart", vstart=7, scalar=7)
case("csrrw a2,vstart,a0", vstart=2, rs1=0x3ff, scalar=2)
case("csrwi vxrm,3")
case("csrr a2,vxrm", scalar=3)
case("csrwi vxsat,0")
case("csrr a2,vcsr", scalar=6)
case("csrrsi a2,vxsat,1", scalar=0)
case("csrrci a2,vstart,1", vstart=3, scalar=3)
# The core forwards only the vector CSRs, so other CSRs are not compared with Spike
ill("csrr a2,fflags", spike=False)
ill(".word 0x00c04673")
ill(".word 0x00000000")
ill(".word 0xffffffff")


MULTIPLY_ADD = {"vmacc", "vnmsac", "vmadd", "vnmsub", "vwmacc", "vwmaccu", "vwmaccsu", "vwmaccus",
                "vfmacc", "vfnmacc", "vfmsac", "vfnmsac", "vfmadd", "vfnmadd", "vfmsub", "vfnmsub",
                "vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac"}
NARROWING = {"vnsrl", "vnsra", "vnclip", "vnclipu", "vfncvt"}


def register_groups(base, emul, fields=1):
    """Group mask of a register group. At fractional EMUL only the first group
    of each register can hold data."""
    mask = 0
    for reg in range(base, base + fields * (1 << max(emul, 0))):
        mask |= (1 if emul < 0 else 3) << (2 * reg)
    return mask


def first_group(reg):
    return 1 << (2 * reg)


def effective_vl(name, word, vt, avl):
    """Element count of an instruction (RISC-V V extension 1.0, sections 7.8,
    7.9 and 16.6): whole-register accesses and moves ignore vl, and vlm.v and
    vsm.v move ceil(vl / 8) bytes."""
    raw = vtype(vt)
    vl = min(avl, vlmax(raw))
    whole = re.fullmatch(r"v(?:l(\d)re(\d+)|s(\d)r)\.v", name)
    move = re.fullmatch(r"vmv(\d)r\.v", name)
    if whole:
        regs = int(whole.group(1) or whole.group(3))
        eew = int(whole.group(2) or 8)
        return regs * 512 // eew
    if move:
        return int(move.group(1)) * 512 // (8 << ((raw >> 3) & 7))
    if name in ("vlm.v", "vsm.v"):
        return (vl + 7) // 8
    return vl


def groups(asm, word, vt, avl=8, vstart=0):
    """(read, write) group masks of a vector instruction, None for vset* and CSR
    accesses, which dispatch nothing. An instruction with no active element
    (vstart at or past its element count) holds no group, except vmv.x.s and
    vfmv.f.s, which read element 0 whatever vl is (section 16.1)."""
    name = asm.split()[0]
    if name.startswith(("vset", "csr")):
        return None
    if vstart >= effective_vl(name, word, vt, avl) and name not in ("vmv.x.s", "vfmv.f.s"):
        return 0, 0
    vd, vs1, vs2 = (word >> 7) & 31, (word >> 15) & 31, (word >> 20) & 31
    masked = not (word >> 25) & 1
    sew = lmul = 0
    if vt != "ill":
        raw = vtype(vt)
        sew, lmul = (raw >> 3) & 7, raw & 7
        lmul = lmul - 8 if lmul > 3 else lmul

    def single(reg):
        return register_groups(reg, lmul)

    def wide(reg):
        return register_groups(reg, lmul + 1)

    # More than 256 mask bits are live only at SEW 8 with LMUL 8
    def mask(reg):
        return register_groups(reg, 0) if (sew, lmul) == (0, 3) else first_group(reg)

    read = mask(0) if masked else 0
    write = 0
    base, _, suffix = name.partition(".")

    indexed = re.fullmatch(r"v([ls])[uo]x(?:seg(\d))?ei(\d+)\.v", name)
    strided = re.fullmatch(r"v([ls])s?(?:seg(\d))?e(\d+)(?:ff)?\.v", name)
    whole = re.fullmatch(r"v(?:l(\d)re\d+|s(\d)r)\.v", name)
    move = re.fullmatch(r"vmv(\d)r\.v", name)
    if indexed or strided or whole or name in ("vlm.v", "vsm.v"):
        store = name.startswith("vs")
        if indexed:
            fields = int(indexed.group(2) or 1)
            data = register_groups(vd, lmul, fields)
            index_emul = (int(indexed.group(3)).bit_length() - 4) - sew + lmul
            read |= register_groups(vs2, index_emul)
        elif strided:
            fields = int(strided.group(2) or 1)
            data = register_groups(vd, (int(strided.group(3)).bit_length() - 4) - sew + lmul, fields)
        elif whole:
            regs = int(whole.group(1) or whole.group(2))
            data = register_groups(vd, regs.bit_length() - 1)
        else:
            data = register_groups(vd, 0)
        if store:
            read |= data
        else:
            write = data
    elif move:
        regs = int(move.group(1))
        write = register_groups(vd, regs.bit_length() - 1)
        read |= register_groups(vs2, regs.bit_length() - 1)
    elif suffix == "mm":
        write = mask(vd)
        read |= mask(vs2) | mask(vs1)
    elif base in ("vmsbf", "vmsif", "vmsof"):
        write = mask(vd)
        read |= mask(vs2)
    elif base == "viota":
        write = single(vd)
        read |= mask(vs2)
    elif base == "vid":
        write = single(vd)
    elif base in ("vcpop", "vfirst"):
        read |= mask(vs2)
    elif name in ("vmv.x.s", "vfmv.f.s"):
        read |= first_group(vs2)
    elif name in ("vmv.s.x", "vfmv.s.f"):
        write = first_group(vd)
    elif base == "vcompress":
        write = single(vd)
        read |= single(vs2) | mask(vs1)
    elif suffix == "vs":
        write = first_group(vd)
        read |= single(vs2) | first_group(vs1)
    elif base in ("vzext", "vsext"):
        write = single(vd)
        read |= register_groups(vs2, lmul - (int(suffix[2:]).bit_length() - 1))
    elif base == "vrgatherei16":
        write = single(vd)
        read |= single(vs2) | register_groups(vs1, 1 - sew + lmul)
    elif name == "vmv.v.v":
        write = single(vd)
        read |= single(vs1)
    elif name in ("vmv.v.x", "vmv.v.i", "vfmv.v.f"):
        write = single(vd)
    else:
        compare = base.startswith(("vms", "vmf")) or base == "vmadc"
        widening = base.startswith(("vw", "vfw"))
        if compare:
            write = mask(vd)
        elif widening:
            write = wide(vd)
        else:
            write = single(vd)
        if base in NARROWING or (widening and suffix.startswith("w")):
            read |= wide(vs2)
        else:
            read |= single(vs2)
        if suffix in ("vv", "wv", "vvm"):
            read |= single(vs1)
        if base in MULTIPLY_ADD:
            read |= write
    return read, write


def assemble(lines, build):
    source = os.path.join(build, "decode_cases.s")
    obj = os.path.join(build, "decode_cases.o")
    with open(source, "w") as out:
        out.write(".option norvc\n")
        for line in lines:
            out.write(line + "\n")
    subprocess.run([AS, "-march=" + MARCH, source, "-o", obj], check=True)
    dump = subprocess.run(["riscv64-unknown-elf-objdump", "-d", "-z", obj], check=True,
                          capture_output=True, text=True).stdout
    words = re.findall(r"^\s+[0-9a-f]+:\s+([0-9a-f]{8})\s", dump, re.M)
    if len(words) != len(lines):
        sys.exit("assembled %d words for %d cases" % (len(words), len(lines)))
    return [int(word, 16) for word in words]


def write_table(path, words):
    with open(path, "w") as out:
        out.write("# Generated by gen_decode_cases.py from its case list; do not edit.\n")
        out.write("# insn vtype avl setup_vl vstart frm rs1 rs2 legal checks scalar vl evl "
                  "uop_scalar rd_groups wr_groups # case\n")
        for entry, word in zip(CASES, words):
            checks = entry["checks"]
            mask = 0
            values = []
            for bit, key in enumerate(["scalar", "vl", "evl", "usc"]):
                if key in checks:
                    mask |= 1 << bit
                values.append(checks.get(key, 0))
            # Bit 4: a legal case that dispatches one micro-op with these groups
            read, write = 0, 0
            found = groups(entry["asm"], word, entry["vt"], entry["avl"], entry["vstart"])
            if entry["legal"] and found is not None:
                mask |= 1 << 4
                read, write = found
            if mask & 0xc and not mask & 0x10:
                sys.exit("micro-op checks on a case that dispatches nothing: " + entry["asm"])
            raw = vtype(entry["vt"])
            setup_vl = min(entry["avl"], vlmax(raw))
            out.write("%08x %016x %d %d %d %d %016x %016x %d %x %016x %d %d %016x %016x %016x "
                      "# %s %s\n" %
                      (word, raw, entry["avl"], setup_vl, entry["vstart"], entry["frm"],
                       entry["rs1"], entry["rs2"], entry["legal"], mask, values[0], values[1],
                       values[2], values[3], read, write, entry["asm"], entry["vt"]))


SPIKE_HEAD = """
  .option norvc
  .section .text.init
  .globl _start
_start:
  la t0, trap
  csrw mtvec, t0
  li t0, (3 << 9) | (3 << 13)
  csrs mstatus, t0
  la s0, results
"""

SPIKE_TAIL = """
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1: j 1b

  .align 4
trap:
  csrr t6, mcause
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret

  .data
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
  .align 6
  .globl begin_signature
begin_signature:
results: .space %d
  .globl end_signature
end_signature: .dword 0
  .align 6
scratch: .space 8192
"""


LINK = """OUTPUT_ARCH(riscv)
ENTRY(_start)
SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.init) *(.text) }
  . = ALIGN(0x1000);
  .data : { *(.data) }
}
"""


def run_spike(build, words):
    lines = [SPIKE_HEAD]
    for index, entry in enumerate(CASES):
        raw = vtype(entry["vt"])
        memory = (words[index] & 0x7f) in (0x07, 0x27)
        lines += [
            "  li a0, %d" % entry["avl"], "  li a1, 0x%x" % raw, "  vsetvl t0, a0, a1",
            "  li t1, %d" % entry["vstart"], "  csrw vstart, t1", "  li t1, %d" % entry["frm"],
            "  fsrm t1", "  li a0, 0x%x" % entry["rs1"], "  li a1, 0x%x" % entry["rs2"],
            "  fmv.d.x fa0, a0", "  la a0, scratch" if memory else "  nop", "  li a2, 0",
            "  li t6, 0", "  .word 0x%08x" % words[index], "  csrr t2, vl", "  sd t6, 0(s0)",
            "  sd a2, 8(s0)", "  sd t2, 16(s0)", "  addi s0, s0, 24"
        ]
    lines.append(SPIKE_TAIL % (24 * len(CASES)))
    source = os.path.join(build, "spike_cases.S")
    script = os.path.join(build, "spike_cases.ld")
    elf = os.path.join(build, "spike_cases.elf")
    signature = os.path.join(build, "spike_cases.sig")
    with open(source, "w") as out:
        out.write("\n".join(lines))
    with open(script, "w") as out:
        out.write(LINK)
    subprocess.run([
        "riscv64-unknown-elf-gcc", "-march=" + MARCH, "-mabi=lp64d", "-nostdlib", "-nostartfiles",
        "-T", script, source, "-o", elf
    ], check=True)
    subprocess.run(["spike", "--isa=" + SPIKE_ISA, "+signature=" + signature,
                    "+signature-granularity=8", elf], check=True, timeout=300)
    with open(signature) as sig:
        values = [int(line, 16) for line in sig if line.strip()]
    failures = 0
    for index, entry in enumerate(CASES):
        cause, rd_value, vl_value = values[3 * index:3 * index + 3]
        # Index data may fault in memory; only illegal instruction counts here
        legal = cause != 2
        problems = []
        if legal != entry["legal"]:
            problems.append("legal %d (cause %d)" % (legal, cause))
        checks = entry["checks"]
        if legal and "scalar" in checks and " a2," in " " + entry["asm"] and \
                rd_value != checks["scalar"]:
            problems.append("rd 0x%x" % rd_value)
        if legal and "vl" in checks and vl_value != checks["vl"]:
            problems.append("vl %d" % vl_value)
        if problems and checks.get("spike", True):
            failures += 1
            print("MISMATCH %-40s %-12s %s" % (entry["asm"], entry["vt"], ", ".join(problems)))
    print("%d cases, %d mismatches against Spike" % (len(CASES), failures))
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=".")
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "..",
                                                      "tests", "cases", "decode_cases.txt"))
    parser.add_argument("--spike", action="store_true")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    words = assemble([entry["asm"] for entry in CASES], args.build)
    write_table(args.out, words)
    if args.spike:
        sys.exit(1 if run_spike(args.build, words) else 0)


if __name__ == "__main__":
    main()
