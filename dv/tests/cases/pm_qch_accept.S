/* Q-Channel quiesce accepted: (1) with dirty lines in the D-cache: the program writes a 4 KiB
 * pattern, requests a quiesce and polls the acceptance count; the core stops dispatch,
 * drains, cleans the D-cache and accepts; at the acceptance the testbench compares the memory
 * image of the writable range with Spike's memory (every dirty line must be written back);
 * the Q-Channel agent releases the request 200 cycles later and the program resumes and reads
 * the pattern back. (2) With a WFI waiting at the ROB head: the request comes while the core
 * drains into light idle; after the exit the core returns to light idle and an interrupt
 * wakes it. */
#include "wk_test.h"

  .bss
  .balign 64
qbuf:
  .space 4096

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* (1) 512 dirty double words: value = address ^ constant */
  la t0, qbuf
  li t1, 512
  li t2, 0x5a5a0000a5a50000
1:
  xor t3, t0, t2
  sd t3, 0(t0)
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 1b
  li t0, 1
  TBDEV_WRITE WK_TBDEV_QREQ, t0
  li t5, 100000
2:
  li t6, WK_TBDEV_BASE
  lw t0, WK_TBDEV_QCOUNT(t6)
  bnez t0, 3f
  addi t5, t5, -1
  bnez t5, 2b
  li a0, 1
  j wk_fail
3:
  CHECK_EQ t0, 1, 2
  /* The pattern reads back after the exit. */
  la t0, qbuf
  li t1, 512
  li t2, 0x5a5a0000a5a50000
4:
  ld t3, 0(t0)
  xor t4, t0, t2
  CHECK_REG t3, t4, 3
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 4b
  /* (2) A quiesce while a WFI waits, then the wake. */
  la t0, qbuf
  li t1, 0x1234
  sd t1, 0(t0)
  li t0, 1 << IRQ_MEI
  csrw mie, t0
  EXPECT_IRQ IRQ_CAUSE(IRQ_MEI), WK_IRQ_M_EXT
  la t6, wk_exp
  la t5, 5f
  sd t5, EXP_EPC(t6)
  li t0, 3000
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
  li t0, 1
  TBDEV_WRITE WK_TBDEV_QREQ, t0
  csrsi mstatus, 8
  wfi
5:
  WAIT_TRAPS 1, 4
  csrci mstatus, 8
  csrw mie, zero
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_QCOUNT(t6)
  CHECK_EQ t0, 2, 5
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
