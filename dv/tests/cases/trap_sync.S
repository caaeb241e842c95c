/* Every synchronous exception the core raises in Bare mode, each caught and checked by the
 * M-mode handler (cause, PC and, where defined, mtval): misaligned loads and stores of every
 * size, illegal instructions, ecall from M, S and U mode, ebreak, load and store access
 * faults from the SLVERR and DECERR windows and from device DECERR space, and an
 * instruction access fault (fetch from an error window). */
#include "wk_test.h"

.macro MISALIGNED insn, cause, reg, off, code
  la s1, buf
  addi s1, s1, \off
  EXPECT_TRAP \cause, .Lm\@, 0
  EXPECT_TVAL s1
.Lm\@:
  \insn \reg, 0(s1)
  CHECK_TRAPPED \code
.endm

.macro ACCESS insn, cause, addr, code
  li s1, \addr
  EXPECT_TRAP \cause, .La\@, 0
  EXPECT_TVAL s1
.La\@:
  \insn t2, 0(s1)
  CHECK_TRAPPED \code
.endm

  .data
  .align 4
buf:
  .zero 32

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  MISALIGNED lh, CAUSE_MISALIGNED_LOAD, t2, 1, 1
  MISALIGNED lhu, CAUSE_MISALIGNED_LOAD, t2, 3, 2
  MISALIGNED lw, CAUSE_MISALIGNED_LOAD, t2, 2, 3
  MISALIGNED lwu, CAUSE_MISALIGNED_LOAD, t2, 1, 4
  MISALIGNED ld, CAUSE_MISALIGNED_LOAD, t2, 4, 5
  MISALIGNED ld, CAUSE_MISALIGNED_LOAD, t2, 7, 6
  MISALIGNED sh, CAUSE_MISALIGNED_STORE, t2, 1, 7
  MISALIGNED sw, CAUSE_MISALIGNED_STORE, t2, 2, 8
  MISALIGNED sd, CAUSE_MISALIGNED_STORE, t2, 4, 9
  /* A misaligned load does not write its destination. */
  li t2, 0x77
  MISALIGNED ld, CAUSE_MISALIGNED_LOAD, t2, 1, 10
  CHECK_EQ t2, 0x77, 11
  /* Illegal instructions: a custom-0 opcode, the all-zero parcel, a custom-3 opcode; mret
     from U mode below. mtval holds the encoding. */
  li s1, 0x0000000B
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 12f, 0
  EXPECT_TVAL s1
12:
  .word 0x0000000B
  CHECK_TRAPPED 12
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 13f, 0
13:
  .half 0x0000
  CHECK_TRAPPED 13
  li s1, 0x0000707B
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 14f, 0
  EXPECT_TVAL s1
14:
  .word 0x0000707B
  CHECK_TRAPPED 14
  /* ecall and ebreak from M mode. */
  EXPECT_TRAP CAUSE_ECALL_M, 15f, 0
15:
  ecall
  CHECK_TRAPPED 15
  EXPECT_TRAP CAUSE_BREAKPOINT, 16f, 0
16:
  ebreak
  CHECK_TRAPPED 16
  /* Access faults from AXI error responses and from device DECERR space. */
  ACCESS ld, CAUSE_LOAD_ACCESS, WK_SLVERR_BASE, 20
  ACCESS lw, CAUSE_LOAD_ACCESS, WK_SLVERR_BASE + 0x1004, 21
  ACCESS lbu, CAUSE_LOAD_ACCESS, WK_DECERR_BASE + 0x23, 22
  ACCESS lh, CAUSE_LOAD_ACCESS, WK_DEV_DECERR_BASE + 0x102, 23
  ACCESS sd, CAUSE_STORE_ACCESS, WK_SLVERR_BASE + 0x40, 24
  ACCESS sb, CAUSE_STORE_ACCESS, WK_DECERR_BASE + 0x81, 25
  /* A load after the faults still works. */
  la s1, buf
  li t0, 0x5A5A
  sd t0, 0(s1)
  ld t2, 0(s1)
  CHECK_EQ t2, 0x5A5A, 26
  /* Instruction access fault: a jump into an error window. The handler resumes at the
     given label; mtval holds the target. (Fetch from device memory: dev_access.) */
  li s1, WK_SLVERR_BASE + 0x200
  EXPECT_TRAP CAUSE_FETCH_ACCESS, wk_any_epc, 30f
  la t6, wk_exp
  sd s1, EXP_EPC(t6)
  EXPECT_TVAL s1
  jalr t0, 0(s1)
30:
  CHECK_TRAPPED 30
  /* ecall from S and U mode. */
  ENTER_PRIV 1, smode
smode:
  EXPECT_TRAP CAUSE_ECALL_S, 32f, umode_entry
  EXPECT_PRIV 0
32:
  ecall
  li a0, 32
  j wk_fail
umode_entry:
  EXPECT_TRAP CAUSE_ECALL_U, 33f, mmode
  EXPECT_PRIV 3
33:
  ecall
  li a0, 33
  j wk_fail
mmode:
  /* mret executed in U mode is illegal. */
  ENTER_PRIV 0, umode2
umode2:
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 34f, mmode2
  EXPECT_PRIV 3
34:
  mret
  li a0, 34
  j wk_fail
mmode2:
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* Placeholder label for expectations whose PC is filled in afterwards. */
wk_any_epc:
  li a0, 35
  j wk_fail
