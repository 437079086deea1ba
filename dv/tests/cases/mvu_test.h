// Start and end of a bare-metal vector test program run on Spike

#define TEST_START          \
  .section .text.init;      \
  .globl _start;            \
_start:                     \
  li t0, (1 << 9) | (1 << 13); \
  csrs mstatus, t0;         \
  csrwi fcsr, 0

#define TEST_END            \
  fence;                    \
  li t0, 1;                 \
  la t1, tohost;            \
  sd t0, 0(t1);             \
1: j 1b;                    \
  .section .tohost, "aw";   \
  .align 6;                 \
  .globl tohost;            \
tohost: .dword 0;           \
  .align 6;                 \
  .globl fromhost;          \
fromhost: .dword 0

// xorshift64 doublewords at data, count of them in the argument
.macro fill_random count
  la a0, data
  li a1, \count
  li a2, 0x2545f4914f6cdd1d
1:
  slli a3, a2, 13
  xor a2, a2, a3
  srli a3, a2, 7
  xor a2, a2, a3
  slli a3, a2, 17
  xor a2, a2, a3
  sd a2, 0(a0)
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 1b
.endm

// v0 (mask), v8, v16 and v24 groups from the first 2 KiB at data
.macro load_groups
  la a0, data
  vl8re64.v v0, (a0)
  addi a0, a0, 512
  vl8re64.v v8, (a0)
  addi a0, a0, 512
  vl8re64.v v16, (a0)
  addi a0, a0, 512
  vl8re64.v v24, (a0)
.endm

// A table of special values at SEW goes into v16 and, three elements on,
// into v25, so special operands meet each other and ordinary ones
.macro load_specials sew, table
  la a0, \table
  vsetvli t0, x0, e\sew, m1, tu, mu
  vle\sew\().v v16, (a0)
  addi a0, a0, 3 * \sew / 8
  li a1, 512 / \sew - 3
  vsetvli t0, a1, e\sew, m1, tu, mu
  vle\sew\().v v25, (a0)
.endm

// Exponents of the v16 and v24 groups pulled into a window around 1.0 (v24
// narrow, v16 wide), so that sums cancel and products stay finite. The sign,
// fraction and low exponent bits stay random.
.macro tame sew
  vsetvli t0, x0, e\sew, m8, tu, mu
.if \sew == 16
  li t1, 0x9fff
  li t2, 0x2000
  li t3, 0x8fff
  li t4, 0x3000
.elseif \sew == 32
  li t1, 0x87ffffff
  li t2, 0x38000000
  li t3, 0x81ffffff
  li t4, 0x3e000000
.else
  li t1, 0x81ffffffffffffff
  li t2, 0x3e00000000000000
  li t3, 0x803fffffffffffff
  li t4, 0x3fc0000000000000
.endif
  vand.vx v16, v16, t1
  vor.vx v16, v16, t2
  vand.vx v24, v24, t3
  vor.vx v24, v24, t4
.endm

// ft0 holds an ordinary value and ft1 a special one, both NaN-boxed. ft2 is not
// boxed below 64 bits and reads as the canonical NaN.
.macro fp_scalars sew
.if \sew == 16
  li t0, 0xffffffffffff3d55
  li t1, 0xffffffffffff0201
  li t2, 0x00000000ffff4000
.elseif \sew == 32
  li t0, 0xffffffff3fa00001
  li t1, 0xffffffff00400000
  li t2, 0x000000003f800000
.else
  li t0, 0x3ff4000000000001
  li t1, 0x0008000000000000
  li t2, 0xc00921fb54442d18
.endif
  fmv.d.x ft0, t0
  fmv.d.x ft1, t1
  fmv.d.x ft2, t2
.endm

// Fresh operands at SEW: random groups, tamed, with specials in v16 and v25
.macro fp_operands sew
  load_groups
  tame \sew
  load_specials \sew, specials\sew
  fp_scalars \sew
.endm

// Zeros, infinities, quiet and signaling NaNs, subnormals, extremes and a few
// ordinary values, 64 bytes per SEW at specials<SEW>. The tables are stored
// by the program, so they reach the replay as scalar stores.
.macro fp_tables
  // FP16: +-0, +-inf, qNaN, sNaN, -qNaN, subnormals, min and max normals,
  // 1.0, -1.0, 1/3, -pi and a few more, low element first
  la a0, specials16
  li t0, 0xfc007c0080000000
  sd t0, 0(a0)
  li t0, 0x0001fe007c017e00
  sd t0, 8(a0)
  li t0, 0x7bff040003ff8001
  sd t0, 16(a0)
  li t0, 0x3555bc003c00fbff
  sd t0, 24(a0)
  li t0, 0x3bff040182000200
  sd t0, 32(a0)
  li t0, 0x1400780000024000
  sd t0, 40(a0)
  li t0, 0x7d5584005bf00c00
  sd t0, 48(a0)
  li t0, 0x20000100c2483e00
  sd t0, 56(a0)
  // FP32: +-0, +-inf, qNaN, sNaN, subnormals, min normal, +-max, 1.0, -1/3
  // and the two examples the V specification gives for the estimates
  la a0, specials32
  li t0, 0x8000000000000000
  sd t0, 0(a0)
  li t0, 0xff8000007f800000
  sd t0, 8(a0)
  li t0, 0x7f8000017fc00000
  sd t0, 16(a0)
  li t0, 0x807fffff00000001
  sd t0, 24(a0)
  li t0, 0x7f7fffff00800000
  sd t0, 32(a0)
  li t0, 0x3f800000ff7fffff
  sd t0, 40(a0)
  li t0, 0x00400000beaaaaab
  sd t0, 48(a0)
  li t0, 0x7f76543200718abc
  sd t0, 56(a0)
  // FP64: +-0, +inf, qNaN, sNaN, min subnormal, -max subnormal, max
  la a0, specials64
  li t0, 0x0000000000000000
  sd t0, 0(a0)
  li t0, 0x8000000000000000
  sd t0, 8(a0)
  li t0, 0x7ff0000000000000
  sd t0, 16(a0)
  li t0, 0x7ff8000000000000
  sd t0, 24(a0)
  li t0, 0x7ff0000000000001
  sd t0, 32(a0)
  li t0, 0x0000000000000001
  sd t0, 40(a0)
  li t0, 0x800fffffffffffff
  sd t0, 48(a0)
  li t0, 0x7fefffffffffffff
  sd t0, 56(a0)
.endm

// Integers at the edges of the range, 64 bytes per SEW
.macro int_tables
  // 0, 1, -1, min and max of each width and their neighbours
  la a0, specials8
  li t0, 0xff80007f80ff0100
  sd t0, 0(a0)
  li t0, 0xfd03c0407e81fe02
  sd t0, 8(a0)
  li t0, 0xffff80017f00ff80
  sd t0, 16(a0)
  li t0, 0x7ffe018007aa5500
  sd t0, 24(a0)
  li t0, 0xffff80017f00ff80
  sd t0, 32(a0)
  li t0, 0x7ffe018007aa5500
  sd t0, 40(a0)
  li t0, 0xffff80017f00ff80
  sd t0, 48(a0)
  li t0, 0x7ffe018007aa5500
  sd t0, 56(a0)
  la a0, specials16
  li t0, 0x8000ffff00010000
  sd t0, 0(a0)
  li t0, 0xffff800000007fff
  sd t0, 8(a0)
  li t0, 0x7ffe8001fffe0002
  sd t0, 16(a0)
  li t0, 0xfffd0003c0004000
  sd t0, 24(a0)
  li t0, 0x7fff0000ffff8000
  sd t0, 32(a0)
  li t0, 0xffffffff80000001
  sd t0, 40(a0)
  li t0, 0x0007aaaa55550000
  sd t0, 48(a0)
  li t0, 0x7ffffffe00018000
  sd t0, 56(a0)
  la a0, specials32
  li t0, 0x0000000100000000
  sd t0, 0(a0)
  li t0, 0x80000000ffffffff
  sd t0, 8(a0)
  li t0, 0x000000007fffffff
  sd t0, 16(a0)
  li t0, 0xffffffff80000000
  sd t0, 24(a0)
  li t0, 0xfffffffe00000002
  sd t0, 32(a0)
  li t0, 0x7ffffffe80000001
  sd t0, 40(a0)
  li t0, 0xc000000040000000
  sd t0, 48(a0)
  li t0, 0xfffffffd00000003
  sd t0, 56(a0)
  la a0, specials64
  li t0, 0x0000000000000000
  sd t0, 0(a0)
  li t0, 0x0000000000000001
  sd t0, 8(a0)
  li t0, 0xffffffffffffffff
  sd t0, 16(a0)
  li t0, 0x8000000000000000
  sd t0, 24(a0)
  li t0, 0x7fffffffffffffff
  sd t0, 32(a0)
  li t0, 0x8000000000000000
  sd t0, 40(a0)
  li t0, 0xffffffffffffffff
  sd t0, 48(a0)
  li t0, 0x4000000000000000
  sd t0, 56(a0)
.endm

// Room for the tables and 2 KiB of random data
.macro data_area
  .align 6
specials8: .zero 64
specials16: .zero 64
specials32: .zero 64
specials64: .zero 64
data: .zero 2048
.endm
