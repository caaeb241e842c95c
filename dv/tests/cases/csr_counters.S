/* Counter semantics, checked by the program itself (the scoreboard hands the counter values
 * over to the reference model, so only these checks compare them with the specification):
 * - minstret counts every retired instruction exactly, across blocks that commit several
 *   instructions per cycle, in M and in U mode (instret view);
 * - a CSR write of minstret or mcycle is done instead of the increment: the next read returns
 *   the written value (minstret) or at least it (mcycle);
 * - mcountinhibit stops minstret, mcycle and mhpmcounter3 and releases them;
 * - mcycle advances; mhpmcounter3 with event 0 (none) keeps its written value. */
#include "wk_test.h"

#define INH_CY 1
#define INH_IR 4
#define INH_HPM3 8

/* Fails with code unless b - a equals n. Uses t6. */
.macro CHECK_DELTA a, b, n, code
  sub t6, \b, \a
  addi t6, t6, -(\n)
  beqz t6, .Ld\@
  li a0, \code
  j wk_fail
.Ld\@:
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  csrw mcountinhibit, zero
  /* Ten independent instructions between two reads: the first read and the ten. */
  csrr s0, minstret
  addi t0, zero, 1
  addi t1, zero, 2
  addi t2, zero, 3
  addi t3, zero, 4
  addi t4, zero, 5
  addi t5, zero, 6
  addi a1, zero, 7
  addi a2, zero, 8
  addi a3, zero, 9
  addi a4, zero, 10
  csrr s1, minstret
  CHECK_DELTA s0, s1, 11, 1
  /* A loop: 1 + 3 * 50 + 1 instructions between the reads (li, 50 times addi/addi/bnez,
     and the first read). */
  csrr s0, minstret
  li t0, 50
1:
  addi t1, t1, 1
  addi t0, t0, -1
  bnez t0, 1b
  csrr s1, minstret
  CHECK_DELTA s0, s1, 152, 2
  /* Loads and stores count like any instruction. */
  la t2, cnt_buf
  csrr s0, minstret
  sd t1, 0(t2)
  ld t3, 0(t2)
  sw t3, 8(t2)
  lw t4, 8(t2)
  csrr s1, minstret
  CHECK_DELTA s0, s1, 5, 3
  /* A write of minstret replaces the increment of the writing instruction. */
  li t0, 5000
  csrw minstret, t0
  csrr s1, minstret
  CHECK_EQ s1, 5000, 4
  /* Then it counts again: the read, li (two instructions) and beq of the check. */
  csrr s1, minstret
  CHECK_EQ s1, 5004, 5
  /* mcountinhibit.IR stops minstret. */
  csrwi mcountinhibit, INH_IR
  csrr s0, minstret
  addi t0, zero, 1
  addi t0, zero, 2
  csrr s1, minstret
  CHECK_DELTA s0, s1, 0, 6
  csrwi mcountinhibit, 0
  csrr s0, minstret
  csrr s1, minstret
  CHECK_DELTA s0, s1, 1, 7
  /* mcycle advances, stops under mcountinhibit.CY, and is writable. */
  csrr s0, mcycle
  nop
  csrr s1, mcycle
  bgeu s0, s1, fail8
  csrwi mcountinhibit, INH_CY
  csrr s0, mcycle
  nop
  nop
  csrr s1, mcycle
  CHECK_DELTA s0, s1, 0, 9
  csrwi mcountinhibit, 0
  li t0, 1000000
  csrw mcycle, t0
  csrr s1, mcycle
  bltu s1, t0, fail10
  /* mhpmcounter3 with no event keeps its value; mcountinhibit keeps it too. */
  csrw mhpmevent3, zero
  li t0, 77
  csrw mhpmcounter3, t0
  nop
  csrr s1, mhpmcounter3
  CHECK_EQ s1, 77, 11
  csrwi mcountinhibit, INH_HPM3
  csrr s1, mhpmcounter3
  CHECK_EQ s1, 77, 12
  csrwi mcountinhibit, 0
  /* The instret view in U mode counts the same. */
  li t0, 1 << 2
  csrw mcounteren, t0
  csrw scounteren, t0
  ENTER_PRIV 0, umode
umode:
  rdinstret s0
  addi t0, zero, 1
  addi t1, zero, 2
  addi t2, zero, 3
  rdinstret s1
  CHECK_DELTA s0, s1, 4, 20
  li s0, 0
  li s1, 0
  EXPECT_TRAP CAUSE_ECALL_U, 21f, mmode
  EXPECT_PRIV 3
21:
  ecall
  li a0, 21
  j wk_fail
mmode:
  csrw mcounteren, zero
  csrw scounteren, zero
  li s0, 0
  li s1, 0
  li s2, 0
  li s3, 0
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
fail8:
  li a0, 8
  j wk_fail
fail10:
  li a0, 10
  j wk_fail

  .data
  .align 4
cnt_buf:
  .zero 16
