/* A extension: every AMO in word and double-word form (the old value returned, the new
 * one stored), LR/SC success and failure, and a misaligned AMO (store/AMO address
 * misaligned). Atomic accesses to device memory are in dev_access. */
#include "wk_test.h"

  .data
  .align 4
abuf:
  .zero 32

  .text
  .globl main
main:
  la s0, abuf
  li t0, 5
  sd t0, 0(s0)
  li t1, 3
  amoadd.d t2, t1, (s0)
  CHECK_EQ t2, 5, 1
  ld t2, 0(s0)
  CHECK_EQ t2, 8, 2
  amoswap.d t2, t1, (s0)
  CHECK_EQ t2, 8, 3
  li t1, 0x0F
  amoor.d t2, t1, (s0)
  CHECK_EQ t2, 3, 4
  li t1, 0x3C
  amoand.d t2, t1, (s0)
  CHECK_EQ t2, 0x0F, 5
  li t1, 0xFF
  amoxor.d t2, t1, (s0)
  CHECK_EQ t2, 0x0C, 6
  ld t2, 0(s0)
  CHECK_EQ t2, 0xF3, 7
  li t1, -1
  amomax.d t2, t1, (s0)
  CHECK_EQ t2, 0xF3, 8
  ld t2, 0(s0)
  CHECK_EQ t2, 0xF3, 9
  amomaxu.d t2, t1, (s0)
  ld t2, 0(s0)
  CHECK_EQ t2, 0xFFFFFFFFFFFFFFFF, 10
  li t1, 7
  amomin.d t2, t1, (s0)
  ld t2, 0(s0)
  CHECK_EQ t2, 0xFFFFFFFFFFFFFFFF, 11
  amominu.d t2, t1, (s0)
  ld t2, 0(s0)
  CHECK_EQ t2, 7, 12
  /* Word forms: 32-bit memory operand, the old value sign-extended. */
  li t0, 0x7FFFFFFF
  sw t0, 8(s0)
  addi s1, s0, 8
  li t1, 1
  amoadd.w t2, t1, (s1)
  CHECK_EQ t2, 0x7FFFFFFF, 13
  lw t2, 8(s0)
  CHECK_EQ t2, 0xFFFFFFFF80000000, 14
  li t1, 5
  amomax.w t2, t1, (s1)
  CHECK_EQ t2, 0xFFFFFFFF80000000, 15
  lw t2, 8(s0)
  CHECK_EQ t2, 5, 16
  li t1, 0x80000000
  amomaxu.w t2, t1, (s1)
  lwu t2, 8(s0)
  CHECK_EQ t2, 0x80000000, 17
  li t1, 9
  amominu.w t2, t1, (s1)
  lw t2, 8(s0)
  CHECK_EQ t2, 9, 18
  amomin.w t2, t0, (s1)
  CHECK_EQ t2, 9, 19
  amoswap.w t2, t0, (s1)
  amoxor.w t2, t1, (s1)
  amoor.w t2, t1, (s1)
  amoand.w t2, t1, (s1)
  lw t2, 8(s0)
  CHECK_EQ t2, 9, 20
  /* LR/SC: success writes and returns 0; an SC without a reservation fails. */
  li t1, 0x1234
  lr.d t2, (s0)
  CHECK_EQ t2, 7, 21
  sc.d t3, t1, (s0)
  CHECK_EQ t3, 0, 22
  ld t2, 0(s0)
  CHECK_EQ t2, 0x1234, 23
  li t1, 0x5678
  sc.d t3, t1, (s0)
  beqz t3, 1f
  ld t2, 0(s0)
  CHECK_EQ t2, 0x1234, 24
  lr.w t2, (s1)
  CHECK_EQ t2, 9, 25
  sc.w t3, t1, (s1)
  CHECK_EQ t3, 0, 26
  lw t2, 8(s0)
  CHECK_EQ t2, 0x5678, 27
  /* A misaligned AMO. */
  addi s1, s0, 4
  EXPECT_TRAP CAUSE_MISALIGNED_STORE, 2f, 0
  EXPECT_TVAL s1
2:
  amoadd.d t2, t1, (s1)
  CHECK_TRAPPED 28
  /* The reservation is the exact address: an SC to another word of the reserved line fails;
     a plain store does not clear it; an SC.W at an LR.D's address succeeds. */
  lr.d t2, (s0)
  addi s1, s0, 8
  sc.d t3, t1, (s1)
  CHECK_EQ t3, 1, 31
  lr.d t2, (s0)
  sd t1, 0(s0)
  sc.d t3, t1, (s0)
  CHECK_EQ t3, 0, 32
  lr.d t2, (s0)
  sc.w t3, t1, (s0)
  CHECK_EQ t3, 0, 33
  li a0, 0
  ret
1:
  li a0, 30
  j wk_fail
