/* WFI outside M mode and with mstatus.TW:
 * - S mode, TW clear: wfi waits until the machine timer line rises; the interrupt (M-level,
 *   enabled in S whatever mstatus.MIE says) is taken at the instruction after the wfi and the
 *   handler returns to S;
 * - S mode, a delegated supervisor external interrupt with sstatus.SIE clear: the line wakes
 *   the wfi (pending and enabled in mie) without a trap;
 * - S mode with TW set: wfi is an illegal instruction (to M, xtval the encoding);
 * - M mode with TW set: wfi is legal and waits for the machine software line, mstatus.MIE
 *   clear, no trap. */
#include "wk_test.h"

#define ST_TW (1 << 21)

/* Raises the lines in mask after delay core cycles. Uses t0, t6. */
.macro RAISE mask, delay
  li t0, \delay
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, \mask
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
.endm

/* Lowers the lines in mask and waits until they read low. Uses t0, t6. */
.macro LOWER mask
  li t0, 0
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, \mask
  TBDEV_WRITE WK_TBDEV_IRQ_CLR, t0
.Llow\@:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_IRQ_LEVEL(t6)
  andi t0, t0, \mask
  bnez t0, .Llow\@
.endm

/* ecall (cause: from S or U) back to M mode, resuming at label. */
.macro TO_M cause, label, code
  EXPECT_TRAP \cause, .Le\@, \label
  EXPECT_PRIV 3
.Le\@:
  ecall
  li a0, \code
  j wk_fail
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  csrci mstatus, 8
  /* S mode, TW clear: the timer interrupt wakes the wfi and is taken after it. */
  li t0, 1 << IRQ_MTI
  csrw mie, t0
  ENTER_PRIV 1, smode1
smode1:
  EXPECT_IRQ IRQ_CAUSE(IRQ_MTI), WK_IRQ_M_TIMER
  la t6, wk_exp
  la t5, 1f
  sd t5, EXP_EPC(t6)
  RAISE WK_IRQ_M_TIMER, 400
  wfi
1:
  WAIT_TRAPS 1, 1
  /* A delegated supervisor external interrupt with SIE clear wakes the wfi, no trap. */
  TO_M CAUSE_ECALL_S, mmode1, 2
mmode1:
  li t0, 1 << IRQ_SEI
  csrw mideleg, t0
  csrw mie, t0
  ENTER_PRIV 1, smode2
smode2:
  csrci sstatus, 2
  RAISE WK_IRQ_S_EXT, 400
  wfi
  la t6, wk_exp
  ld t1, EXP_COUNT(t6)
  CHECK_EQ t1, 2, 3
  csrr t1, sip
  srli t1, t1, IRQ_SEI
  andi t1, t1, 1
  CHECK_EQ t1, 1, 4
  LOWER WK_IRQ_S_EXT
  TO_M CAUSE_ECALL_S, mmode2, 5
mmode2:
  csrw mideleg, zero
  csrw mie, zero
  /* S mode with TW set: wfi is illegal. */
  li t0, ST_TW
  csrs mstatus, t0
  ENTER_PRIV 1, smode3
smode3:
  la s1, 6f
  lwu s1, 0(s1)
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 6f, 0
  EXPECT_TVAL s1
  .balign 4
6:
  wfi
  CHECK_TRAPPED 6
  TO_M CAUSE_ECALL_S, mmode3, 7
mmode3:
  /* M mode with TW set: wfi waits for the software line, MIE clear (the returns to M
     restored it from MPIE), no trap. */
  csrci mstatus, 8
  li t0, 1 << IRQ_MSI
  csrw mie, t0
  RAISE WK_IRQ_M_SOFT, 300
  wfi
  csrr t1, mip
  srli t1, t1, IRQ_MSI
  andi t1, t1, 1
  CHECK_EQ t1, 1, 8
  la t6, wk_exp
  ld t1, EXP_COUNT(t6)
  CHECK_EQ t1, 5, 9
  LOWER WK_IRQ_M_SOFT
  csrw mie, zero
  li t0, ST_TW
  csrc mstatus, t0
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
