/* Trap delegation: with medeleg and mideleg, exceptions and interrupts raised in S and U
 * mode go to the S-mode handler (scause, sepc, stval, sstatus.SPP), those not delegated and
 * those raised in M mode go to M. Also mret/sret privilege changes and mstatus.MPP/SPP. */
#include "wk_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* Delegate ecall from U, illegal instruction and breakpoint to S. */
  li t0, (1 << CAUSE_ECALL_U) | (1 << CAUSE_ILLEGAL_INSN) | (1 << CAUSE_BREAKPOINT)
  csrw medeleg, t0
  csrr t1, medeleg
  CHECK_REG t1, t0, 1
  /* In M mode a delegated cause still traps to M. */
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 2f, 0
2:
  .word 0x0000000B
  CHECK_TRAPPED 2
  ENTER_PRIV 1, smode
smode:
  /* In S mode: ebreak goes to S (delegated); sret leaves SPP at U. */
  EXPECT_TRAP CAUSE_BREAKPOINT, 3f, 0
3:
  ebreak
  CHECK_TRAPPED 3
  csrr t1, scause
  CHECK_EQ t1, CAUSE_BREAKPOINT, 4
  csrr t1, sstatus
  srli t1, t1, 8
  andi t1, t1, 1
  CHECK_EQ t1, 0, 40
  /* ecall from S is not delegated: it goes to M, which resumes in S. */
  EXPECT_TRAP CAUSE_ECALL_S, 5f, 0
  EXPECT_PRIV 1
5:
  ecall
  CHECK_TRAPPED 5
  /* Enter U from S through sret. */
  li t0, 0x100
  csrc sstatus, t0
  la t0, umode
  csrw sepc, t0
  sret
umode:
  /* ecall from U is delegated to S; S returns to U. */
  EXPECT_TRAP CAUSE_ECALL_U, 6f, 0
  EXPECT_PRIV 0
6:
  ecall
  CHECK_TRAPPED 6
  /* Illegal instruction in U goes to S. */
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 7f, 0
7:
  csrr t1, sstatus
  CHECK_TRAPPED 7
  /* A load access fault is not delegated: it goes to M, which resumes in U. */
  li s1, WK_SLVERR_BASE
  EXPECT_TRAP CAUSE_LOAD_ACCESS, 8f, 0
  EXPECT_TVAL s1
8:
  ld t2, 0(s1)
  CHECK_TRAPPED 8
  /* A delegated ecall from U that the S handler resumes in S mode. */
  EXPECT_TRAP CAUSE_ECALL_U, 9f, smode2
  EXPECT_PRIV 1
9:
  ecall
  li a0, 9
  j wk_fail
smode2:
  /* The delegated ecall went to S, which resumed in S at smode2: SPP was U. */
  csrr t1, scause
  CHECK_EQ t1, CAUSE_ECALL_U, 10
  EXPECT_TRAP CAUSE_ECALL_S, 11f, mmode
  EXPECT_PRIV 3
11:
  ecall
  li a0, 11
  j wk_fail
mmode:
  csrr t1, mcause
  CHECK_EQ t1, CAUSE_ECALL_S, 12
  /* mret leaves MPP at the least privileged mode, U. */
  csrr t1, mstatus
  srli t1, t1, 11
  andi t1, t1, 3
  CHECK_EQ t1, 0, 13
  /* Delegate the supervisor software interrupt and raise it from M through mip.SSIP:
     it is taken in S mode once S enables it. */
  li t0, 1 << IRQ_SSI
  csrw mideleg, t0
  csrw mie, t0
  ENTER_PRIV 1, smode3
smode3:
  EXPECT_IRQ IRQ_CAUSE(IRQ_SSI), 0
  li t0, 2
  csrs sie, t0
  csrs sip, t0
  csrs sstatus, t0
  li t1, 10000
14:
  la t6, wk_exp
  ld t6, EXP_CAUSE(t6)
  addi t6, t6, 2
  beqz t6, 15f
  addi t1, t1, -1
  bnez t1, 14b
  li a0, 14
  j wk_fail
15:
  /* The S handler cleared SSIP; leave S with ecall. */
  li t0, 2
  csrc sstatus, t0
  EXPECT_TRAP CAUSE_ECALL_S, 16f, mmode2
  EXPECT_PRIV 3
16:
  ecall
  li a0, 16
  j wk_fail
mmode2:
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
