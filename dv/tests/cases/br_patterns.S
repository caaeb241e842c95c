/* Branches, jumps, calls and returns: every conditional branch taken and not taken in both
 * directions, jal/jalr with link, a counted loop, indirect jumps through a table, a call
 * chain 24 deep (deeper than the 16-entry return stack), recursion, and a return to an
 * address other than the call's (the return stack mispredicts). */
#include "wk_test.h"

/* Branch b on (x5, x6) must go the way named by taken (1) or not (0). */
.macro TEST_BR b, code, taken, a, c
  li x5, \a
  li x6, \c
  \b x5, x6, .Lt\@
  .if \taken
  li a0, \code
  j wk_fail
  .else
  j .Ldone\@
  .endif
.Lt\@:
  .if !\taken
  li a0, \code
  j wk_fail
  .endif
.Ldone\@:
.endm

  .section .rodata
  .align 3
jtab:
  .dword case0, case1, case2, case3

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  TEST_BR beq, 1, 1, 5, 5
  TEST_BR beq, 2, 0, 5, 6
  TEST_BR bne, 3, 1, 5, 6
  TEST_BR bne, 4, 0, -1, -1
  TEST_BR blt, 5, 1, -1, 0
  TEST_BR blt, 6, 0, 0, -1
  TEST_BR blt, 7, 0, 3, 3
  TEST_BR bge, 8, 1, 3, 3
  TEST_BR bge, 9, 1, 0, -1
  TEST_BR bge, 10, 0, -1, 0
  TEST_BR bltu, 11, 1, 0, -1
  TEST_BR bltu, 12, 0, -1, 0
  TEST_BR bgeu, 13, 1, -1, 0
  TEST_BR bgeu, 14, 0, 0, -1
  TEST_BR bgeu, 15, 1, 0x8000000000000000, 0x7FFFFFFFFFFFFFFF
  /* Backward taken branch: a counted loop of 100 iterations. */
  li x5, 0
  li x6, 100
  li x7, 0
1:
  add x7, x7, x5
  addi x5, x5, 1
  bne x5, x6, 1b
  CHECK_EQ x7, 4950, 20
  /* Nested loops: 10 x 7. */
  li x8, 0
  li x5, 10
2:
  li x6, 7
3:
  addi x8, x8, 1
  addi x6, x6, -1
  bnez x6, 3b
  addi x5, x5, -1
  bnez x5, 2b
  CHECK_EQ x8, 70, 21
  /* jal and jalr link to the next instruction. */
  jal x1, 4f
5:
  j 6f
4:
  la x5, 5b
  CHECK_REG x1, x5, 22
  jalr x0, 0(x1)
6:
  la x5, 7f
  jalr x7, 2(x5)
  /* jalr target with offset: lands past the 2-byte filler. */
7:
  c.nop
  la x6, 7b
  CHECK_REG x7, x6, 23
  /* Indirect jumps through a table, each case adds its index. */
  li x9, 0
  li x8, 0
8:
  la x5, jtab
  slli x6, x8, 3
  add x5, x5, x6
  ld x5, 0(x5)
  jalr x1, 0(x5)
  addi x8, x8, 1
  li x6, 4
  blt x8, x6, 8b
  CHECK_EQ x9, 0x123, 24
  /* Call chain deeper than the return stack. */
  li a1, 24
  li a2, 0
  call chain
  CHECK_EQ a2, 24, 25
  /* Recursion: sum 1..30. */
  li a1, 30
  call rsum
  CHECK_EQ a1, 465, 26
  /* A return to an address other than the call's. */
  call swap_return
  li a0, 27
  j wk_fail
9:
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

case0:
  slli x9, x9, 4
  ret
case1:
  slli x9, x9, 4
  addi x9, x9, 1
  ret
case2:
  slli x9, x9, 4
  addi x9, x9, 2
  ret
case3:
  slli x9, x9, 4
  addi x9, x9, 3
  ret

/* chain(a1): calls itself a1 times, counting in a2. */
chain:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a2, a2, 1
  addi a1, a1, -1
  beqz a1, 1f
  call chain
1:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

/* rsum(a1) = a1 + rsum(a1 - 1), rsum(0) = 0, result in a1. */
rsum:
  beqz a1, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a1, 0(sp)
  addi a1, a1, -1
  call rsum
  ld t0, 0(sp)
  add a1, a1, t0
  ld ra, 8(sp)
  addi sp, sp, 16
1:
  ret

swap_return:
  la ra, 9b
  ret
