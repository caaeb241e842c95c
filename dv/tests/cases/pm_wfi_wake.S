/* WFI light idle and wake: for each interrupt source (machine external, supervisor external
 * taken in M mode, machine timer, machine software) the hart executes WFI with the source
 * enabled in mie and mstatus.MIE set; the line rises 800 core cycles later, long after the
 * core has drained into light idle; the interrupt is taken at the instruction after the WFI.
 * The testbench's wake monitor measures the core cycles from the line's edge at the core's
 * port to the first I-cache read and judges the worst against the requirement (12). The
 * program checks that every interrupt was taken once, in order. */
#include "wk_test.h"

.macro WAKE_ONCE mie_bit, cause, line, resume, count, code
  li t0, 1 << \mie_bit
  csrw mie, t0
  EXPECT_IRQ IRQ_CAUSE(\cause), \line
  la t6, wk_exp
  la t5, \resume
  sd t5, EXP_EPC(t6)
  li t0, 800
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, \line
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
  csrsi mstatus, 8
  wfi
\resume:
  WAIT_TRAPS \count, \code
  csrci mstatus, 8
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  WAKE_ONCE IRQ_MEI, IRQ_MEI, WK_IRQ_M_EXT, wake_mei, 1, 1
  WAKE_ONCE IRQ_SEI, IRQ_SEI, WK_IRQ_S_EXT, wake_sei, 2, 2
  WAKE_ONCE IRQ_MTI, IRQ_MTI, WK_IRQ_M_TIMER, wake_mti, 3, 3
  WAKE_ONCE IRQ_MSI, IRQ_MSI, WK_IRQ_M_SOFT, wake_msi, 4, 4
  csrw mie, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
