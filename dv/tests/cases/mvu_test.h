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
