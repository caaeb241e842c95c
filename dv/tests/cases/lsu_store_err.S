/* A committed store whose drain refill fails. The testbench device arms one SLVERR read burst
 * of line X after one normal read (RDERR_SKIP 1, RDERR_LINE X). A store to X probes the line
 * (the normal read: the store completes without a fault) while ten divides hold the ROB head;
 * a load from X's line then releases five loads to lines of the same cache set, which evict X.
 * When the divides retire the store commits, its drain misses, the refill gets the armed error
 * and the store is dropped. The program checks that wkbuserr records a store-drain error
 * (PENDING, DRAIN) with X's line in wkbuserraddr, that the bus-error interrupt output is high,
 * that later stores still drain (a fence rw,rw commits and the stored value reads back), and
 * that clearing PENDING lowers the interrupt. The stream prefetcher is off, so that only the
 * probe and the drain read line X. X is never read after the store (standalone Spike keeps its
 * value, the core drops it). The program reads wkbuserr and the device, so it runs on the core
 * only. */
#include "wk_test.h"

#define WAY_STRIDE 8192
#define WKCTRL_STREAM_PREFETCH 0x2
#define WKBUSERR_PENDING 0x1
#define WKBUSERR_DRAIN 0x100

  .data
  .balign WAY_STRIDE
xline:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
  .balign WAY_STRIDE
e1:
  .dword 1
  .balign WAY_STRIDE
e2:
  .dword 2
  .balign WAY_STRIDE
e3:
  .dword 3
  .balign WAY_STRIDE
e4:
  .dword 4
  .balign WAY_STRIDE
e5:
  .dword 5
  .balign 64
okbuf:
  .dword 0x1111, 0x2222

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t0, WKCTRL_STREAM_PREFETCH
  csrc 0x7C0, t0
  la s1, xline
  la s2, e1
  la s3, e2
  la s4, e3
  la s5, e4
  la s6, e5
  li t0, 1
  TBDEV_WRITE WK_TBDEV_RDERR_SKIP, t0
  TBDEV_WRITE WK_TBDEV_RDERR_LINE, s1
  li a6, 0x7FFFFFFFFFFF1234
  li a7, 3
  li t1, 0xABCD
  /* The device writes are performed before anything younger starts. */
  fence rw,rw
  div t0, a6, a7
  div t0, a6, a7
  div t0, a6, a7
  div t0, a6, a7
  div t0, a6, a7
  div t0, a6, a7
  div t0, a6, a7
  div t0, a6, a7
  div t0, a6, a7
  div t0, a6, a7
  sd t1, 0(s1)
  /* Issued once X's fill has arrived: the evicting loads follow the fill. */
  ld t4, 8(s1)
  andi t4, t4, 0
  add a1, s2, t4
  ld a1, 0(a1)
  add a2, s3, t4
  ld a2, 0(a2)
  add a3, s4, t4
  ld a3, 0(a3)
  add a4, s5, t4
  ld a4, 0(a4)
  add a5, s6, t4
  ld a5, 0(a5)
  /* Wait for the drop to be recorded. */
  li t2, 100000
1:
  csrr t0, 0x7C1
  andi t3, t0, WKBUSERR_PENDING
  bnez t3, 2f
  addi t2, t2, -1
  bnez t2, 1b
  li a0, 1
  j wk_fail
2:
  li t3, WKBUSERR_DRAIN | WKBUSERR_PENDING
  and t2, t0, t3
  beq t2, t3, 3f
  li a0, 2
  j wk_fail
3:
  csrr t0, 0x7C2
  CHECK_REG t0, s1, 3
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_BUSERR_IRQ(t6)
  CHECK_EQ t0, 1, 4
  /* Later stores drain: the fence waits for them, and the value reads back. */
  la s7, okbuf
  li t1, 0x5678
  sd t1, 8(s7)
  fence rw,rw
  ld t0, 8(s7)
  CHECK_EQ t0, 0x5678, 5
  /* Clearing PENDING lowers the interrupt. */
  li t0, WKBUSERR_PENDING
  csrw 0x7C1, t0
  csrr t0, 0x7C1
  andi t0, t0, WKBUSERR_PENDING
  CHECK_EQ t0, 0, 6
  li t2, 1000
4:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_BUSERR_IRQ(t6)
  beqz t0, 5f
  addi t2, t2, -1
  bnez t2, 4b
  li a0, 7
  j wk_fail
5:
  li t0, WKCTRL_STREAM_PREFETCH
  csrs 0x7C0, t0
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
