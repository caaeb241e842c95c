/* Instruction fetch traps. Instruction address misaligned cannot occur: C is always
 * present (IALIGN is 16), jalr clears bit 0 of its target, xepc bit 0 reads zero, xtvec BASE
 * is 4-byte aligned and medeleg bit 0 reads zero; the program checks each of these WARL
 * rules. Instruction access faults from the AXI error windows (SLVERR, DECERR, the device
 * DECERR space) and from unmapped space, reached by jalr, by mret and sret to a faulting
 * xepc, and by falling through from the last instruction before the SLVERR window; in M, S
 * and U mode, not delegated (to M) and delegated through medeleg (to S). Each trap is
 * checked by the handler: cause, xepc and xtval (the target address). */
#include "wk_test.h"

/* A jalr to target that faults: xepc and xtval are the target. */
.macro JUMP_FAULT target, code
  li s1, \target
  EXPECT_TRAP CAUSE_FETCH_ACCESS, .Ljf\@, .Ljf\@
  la t6, wk_exp
  sd s1, EXP_EPC(t6)
  EXPECT_TVAL s1
  jalr ra, 0(s1)
.Ljf\@:
  CHECK_TRAPPED \code
.endm

/* Code written to the end of main memory, in front of the SLVERR window. */
#define END_CODE (WK_SLVERR_BASE - 4)
#define C_NOP 0x0001

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* xepc bit 0 reads zero; an mret to an odd mepc goes to the even address. */
  la t0, warl_mret
  addi t1, t0, 1
  csrw mepc, t1
  csrr t2, mepc
  CHECK_REG t2, t0, 1
  csrw sepc, t1
  csrr t2, sepc
  CHECK_REG t2, t0, 2
  li t3, 0x1800
  csrs mstatus, t3
  csrw mepc, t1
  mret
  li a0, 3
  j wk_fail
warl_mret:
  /* jalr clears bit 0 of the target. */
  la t0, warl_jalr
  jalr ra, 1(t0)
  li a0, 4
  j wk_fail
warl_jalr:
  /* xtvec: MODE 2 (reserved) reads as direct, MODE 3 as vectored; BASE keeps bits [63:2]. */
  csrr s3, mtvec
  ori t0, s3, 2
  csrw mtvec, t0
  csrr t1, mtvec
  CHECK_REG t1, s3, 5
  ori t0, s3, 3
  csrw mtvec, t0
  csrr t1, mtvec
  ori t2, s3, 1
  CHECK_REG t1, t2, 6
  csrw mtvec, s3
  csrr s4, stvec
  ori t0, s4, 2
  csrw stvec, t0
  csrr t1, stvec
  CHECK_REG t1, s4, 7
  csrw stvec, s4
  /* medeleg bit 0 (instruction address misaligned) reads zero. */
  li t0, 1
  csrw medeleg, t0
  csrr t1, medeleg
  CHECK_EQ t1, 0, 8
  csrw medeleg, zero

  /* Instruction access faults in M mode: jalr into the error windows and unmapped space. */
  JUMP_FAULT WK_SLVERR_BASE + 0x300, 10
  JUMP_FAULT WK_SLVERR_BASE + 0xFFFE, 11
  JUMP_FAULT WK_DECERR_BASE + 0x44, 12
  JUMP_FAULT WK_DEV_DECERR_BASE + 0x1000, 13
  JUMP_FAULT 0x08000000, 14
  JUMP_FAULT 0x100000000, 15
  /* A fetch after the faults still works (the faulting lines were not installed). */
  call leaf
  CHECK_EQ a1, 0x5A, 16
  /* The same window again: the fault is repeatable. */
  JUMP_FAULT WK_SLVERR_BASE + 0x300, 17

  /* mret to a faulting mepc in M mode. */
  li s1, WK_DECERR_BASE + 0x100
  EXPECT_TRAP CAUSE_FETCH_ACCESS, main, mret_back
  la t6, wk_exp
  sd s1, EXP_EPC(t6)
  EXPECT_TVAL s1
  li t3, 0x1800
  csrs mstatus, t3
  csrw mepc, s1
  mret
  li a0, 18
  j wk_fail
mret_back:
  CHECK_TRAPPED 19

  /* Falling through from the last instruction of main memory: two 16-bit nops written in
     front of the SLVERR window; the fetch of the next PC faults. */
  li s5, END_CODE
  li t0, C_NOP
  sh t0, 0(s5)
  sh t0, 2(s5)
  fence.i
  li s1, WK_SLVERR_BASE
  EXPECT_TRAP CAUSE_FETCH_ACCESS, main, fall_back
  la t6, wk_exp
  sd s1, EXP_EPC(t6)
  EXPECT_TVAL s1
  jalr ra, 0(s5)
fall_back:
  CHECK_TRAPPED 20

  /* U mode, not delegated: the fault goes to M, which resumes in U. */
  ENTER_PRIV 0, umode
umode:
  JUMP_FAULT WK_SLVERR_BASE + 0x800, 21
  JUMP_FAULT WK_DECERR_BASE + 0x10, 22
  EXPECT_TRAP CAUSE_ECALL_U, 23f, mmode1
  EXPECT_PRIV 3
23:
  ecall
  li a0, 23
  j wk_fail
mmode1:
  /* Delegated through medeleg: from U and from S the fault goes to S. */
  li t0, (1 << CAUSE_FETCH_ACCESS) | (1 << CAUSE_ECALL_U)
  csrw medeleg, t0
  ENTER_PRIV 0, umode2
umode2:
  JUMP_FAULT WK_SLVERR_BASE + 0x900, 24
  JUMP_FAULT WK_DEV_DECERR_BASE + 0x40, 25
  /* Leave U for S through a delegated ecall. */
  EXPECT_TRAP CAUSE_ECALL_U, 27f, smode
  EXPECT_PRIV 1
27:
  ecall
  li a0, 27
  j wk_fail
smode:
  csrr t1, scause
  CHECK_EQ t1, CAUSE_ECALL_U, 26
  JUMP_FAULT WK_SLVERR_BASE + 0xA00, 28
  /* sret to a faulting sepc with SPP = U: the fault is taken in U and goes to S. */
  li s1, WK_DECERR_BASE + 0x200
  EXPECT_TRAP CAUSE_FETCH_ACCESS, main, sret_back
  la t6, wk_exp
  sd s1, EXP_EPC(t6)
  EXPECT_TVAL s1
  EXPECT_PRIV 1
  li t0, 0x100
  csrc sstatus, t0
  csrw sepc, s1
  sret
  li a0, 29
  j wk_fail
sret_back:
  CHECK_TRAPPED 30
  csrr t1, sstatus
  srli t1, t1, 8
  andi t1, t1, 1
  CHECK_EQ t1, 0, 31
  /* Back to M: ecall from S is not delegated. */
  EXPECT_TRAP CAUSE_ECALL_S, 32f, mmode2
  EXPECT_PRIV 3
32:
  ecall
  li a0, 32
  j wk_fail
mmode2:
  /* In M mode a delegated cause still goes to M. */
  JUMP_FAULT WK_SLVERR_BASE + 0xB00, 33
  csrr t1, mcause
  CHECK_EQ t1, CAUSE_FETCH_ACCESS, 34
  csrw medeleg, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

leaf:
  li a1, 0x5A
  ret
