/* WFI: with mstatus.MIE clear, a line enabled in mie wakes the hart without a trap; with
 * MIE set, the interrupt is taken at the instruction after the WFI. */
#include "wk_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t0, 1 << IRQ_MEI
  csrw mie, t0
  csrci mstatus, 8
  li t0, 300
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
  wfi
  /* Woken without a trap: the line is pending. */
  csrr t1, mip
  srli t1, t1, IRQ_MEI
  andi t1, t1, 1
  CHECK_EQ t1, 1, 1
  la t6, wk_exp
  ld t1, EXP_COUNT(t6)
  CHECK_EQ t1, 0, 2
  /* Lower the line and wait until it reads low. */
  li t0, 0
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_CLR, t0
1:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_IRQ_LEVEL(t6)
  bnez t0, 1b
  /* With MIE set the interrupt is taken after the WFI. */
  EXPECT_IRQ IRQ_CAUSE(IRQ_MEI), WK_IRQ_M_EXT
  la t6, wk_exp
  la t5, 2f
  sd t5, EXP_EPC(t6)
  li t0, 300
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
  csrsi mstatus, 8
  wfi
2:
  WAIT_TRAPS 1, 3
  /* The timer line wakes a second WFI the same way. */
  li t0, 1 << IRQ_MTI
  csrw mie, t0
  EXPECT_IRQ IRQ_CAUSE(IRQ_MTI), WK_IRQ_M_TIMER
  la t6, wk_exp
  la t5, 3f
  sd t5, EXP_EPC(t6)
  li t0, 400
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_TIMER
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
  wfi
3:
  WAIT_TRAPS 2, 4
  csrci mstatus, 8
  csrw mie, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
