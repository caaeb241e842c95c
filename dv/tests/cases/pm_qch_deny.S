/* Q-Channel quiesce denied: (1) an interrupt enabled in mie is pending (mstatus.MIE clear, so
 * it is not taken) when the request arrives: the core denies and runs on. (2) The race of the
 * requirements: a quiesce request and a wake interrupt reach the core in the same cycle while
 * a write-back is still on AXI (its write response held back by the memory agent): the request
 * is denied, the interrupt is taken, the write-back completes and its data reads back. */
#include "wk_test.h"

/* Lines that map to one D-cache set in both configurations (8 KiB apart). */
#define SET_STRIDE 8192

  .bss
  .balign 64
evbuf:
  .space 9 * SET_STRIDE

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* (1) Pending enabled interrupt, MIE clear: denied. */
  li t0, 1 << IRQ_MEI
  csrw mie, t0
  li t0, 0
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
1:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_IRQ_LEVEL(t6)
  beqz t0, 1b
  li t0, 1
  TBDEV_WRITE WK_TBDEV_QREQ, t0
  li t5, 100000
2:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_QCOUNT(t6)
  srli t0, t0, 32
  bnez t0, 3f
  addi t5, t5, -1
  bnez t5, 2b
  li a0, 1
  j wk_fail
3:
  CHECK_EQ t0, 1, 2
  li t6, WK_TBDEV_BASE
  lw t0, WK_TBDEV_QCOUNT(t6)
  CHECK_EQ t0, 0, 3
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_CLR, t0
4:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_IRQ_LEVEL(t6)
  bnez t0, 4b
  /* (2) Dirty one line, hold write responses, evict it with eight more lines of its set. */
  la t0, evbuf
  li t1, 0x0123456789abcdef
  sd t1, 0(t0)
  li t2, 4000
  TBDEV_WRITE WK_TBDEV_BHOLD, t2
  li t2, 8
  li t3, SET_STRIDE
5:
  add t0, t0, t3
  ld t4, 0(t0)
  addi t2, t2, -1
  bnez t2, 5b
  /* Request and interrupt in the same core cycle, 40 cycles from now. */
  EXPECT_IRQ IRQ_CAUSE(IRQ_MEI), WK_IRQ_M_EXT
  csrsi mstatus, 8
  li t0, 40
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_QREQ_IRQ, t0
  WAIT_TRAPS 1, 4
  csrci mstatus, 8
  csrw mie, zero
  li t5, 100000
6:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_QCOUNT(t6)
  srli t0, t0, 32
  li t1, 2
  beq t0, t1, 7f
  addi t5, t5, -1
  bnez t5, 6b
  li a0, 5
  j wk_fail
7:
  li t6, WK_TBDEV_BASE
  lw t0, WK_TBDEV_QCOUNT(t6)
  CHECK_EQ t0, 0, 6
  /* The evicted line's data is intact. */
  la t0, evbuf
  ld t1, 0(t0)
  li t2, 0x0123456789abcdef
  CHECK_REG t1, t2, 7
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
