/* Interrupts through the testbench device: each of the four lines raised after a delay and
 * taken by the self-checking handler (cause checked, line lowered before mret), masking by
 * mie and by mstatus.MIE (the interrupt waits, pending in mip), priority of two lines
 * raised together (external before timer), and the supervisor external line delegated to
 * S mode. */
#include "wk_test.h"

/* Raises the lines in mask after delay core cycles. Uses t0, t6. */
.macro RAISE mask, delay
  li t0, \delay
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, \mask
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
.endm

/* Waits until the device reports the lines in mask high. Uses t0, t1, t6. */
.macro WAIT_LEVEL mask, code
  li t1, 100000
.Lwl\@:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_IRQ_LEVEL(t6)
  andi t0, t0, \mask
  li t6, \mask
  beq t0, t6, .Lwl_done\@
  addi t1, t1, -1
  bnez t1, .Lwl\@
  li a0, \code
  j wk_fail
.Lwl_done\@:
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t0, (1 << IRQ_MEI) | (1 << IRQ_MTI) | (1 << IRQ_MSI)
  csrw mie, t0
  csrsi mstatus, 8
  /* Machine external, timer and software lines, one at a time. */
  EXPECT_IRQ IRQ_CAUSE(IRQ_MEI), WK_IRQ_M_EXT
  RAISE WK_IRQ_M_EXT, 20
  WAIT_TRAPS 1, 1
  EXPECT_IRQ IRQ_CAUSE(IRQ_MTI), WK_IRQ_M_TIMER
  RAISE WK_IRQ_M_TIMER, 0
  WAIT_TRAPS 2, 2
  EXPECT_IRQ IRQ_CAUSE(IRQ_MSI), WK_IRQ_M_SOFT
  RAISE WK_IRQ_M_SOFT, 500
  WAIT_TRAPS 3, 3
  /* Masked by mie: the line is high, mip shows it, no interrupt until enabled. */
  li t0, 1 << IRQ_MEI
  csrc mie, t0
  RAISE WK_IRQ_M_EXT, 0
  WAIT_LEVEL WK_IRQ_M_EXT, 4
  li t1, 200
1:
  addi t1, t1, -1
  bnez t1, 1b
  csrr t1, mip
  srli t1, t1, IRQ_MEI
  andi t1, t1, 1
  CHECK_EQ t1, 1, 5
  EXPECT_IRQ IRQ_CAUSE(IRQ_MEI), WK_IRQ_M_EXT
  li t0, 1 << IRQ_MEI
  csrs mie, t0
  WAIT_TRAPS 4, 6
  /* Masked by mstatus.MIE, then two lines at once: external is taken first. */
  csrci mstatus, 8
  RAISE WK_IRQ_M_EXT | WK_IRQ_M_TIMER, 10
  WAIT_LEVEL WK_IRQ_M_EXT | WK_IRQ_M_TIMER, 7
  li t1, 200
2:
  addi t1, t1, -1
  bnez t1, 2b
  EXPECT_IRQ IRQ_CAUSE(IRQ_MEI), WK_IRQ_M_EXT
  EXPECT_NEXT_IRQ IRQ_CAUSE(IRQ_MTI), WK_IRQ_M_TIMER
  csrsi mstatus, 8
  WAIT_TRAPS 6, 8
  /* Supervisor external line delegated to S mode. */
  li t0, 1 << IRQ_SEI
  csrw mideleg, t0
  csrs mie, t0
  ENTER_PRIV 1, smode
smode:
  csrsi sstatus, 2
  EXPECT_IRQ IRQ_CAUSE(IRQ_SEI), WK_IRQ_S_EXT
  RAISE WK_IRQ_S_EXT, 50
  WAIT_TRAPS 7, 9
  csrr t1, scause
  CHECK_EQ t1, IRQ_CAUSE(IRQ_SEI), 10
  csrci sstatus, 2
  EXPECT_TRAP CAUSE_ECALL_S, 3f, mmode
  EXPECT_PRIV 3
3:
  ecall
  li a0, 11
  j wk_fail
mmode:
  csrw mideleg, zero
  csrw mie, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
