/* Self-modifying code and fence.i: a small function is called in a loop (its blocks and
 * return are predicted), then one of its instructions is overwritten and fence.i issued;
 * the next call must execute the new instruction. Repeated with the store and fence.i
 * right before a call, and with the modified instruction in a branch target block. */
#include "wk_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s2, 0
1:
  call patchme
  addi s2, s2, 1
  li t0, 20
  blt s2, t0, 1b
  CHECK_EQ a1, 1, 1
  /* Replace "li a1, 1" by "li a1, 2" (addi a1, zero, 2). */
  la t0, patch_insn
  li t1, 0x00200593
  sw t1, 0(t0)
  fence.i
  call patchme
  CHECK_EQ a1, 2, 2
  /* Again, store and fence.i immediately before the call, ten times with new values. */
  li s2, 3
2:
  la t0, patch_insn
  slli t1, s2, 20
  li t2, 0x00000593
  or t1, t1, t2
  sw t1, 0(t0)
  fence.i
  call patchme
  CHECK_REG a1, s2, 3
  addi s2, s2, 1
  li t0, 13
  blt s2, t0, 2b
  /* A patched branch target: "j skip" becomes a nop, so the fall-through runs. */
  li s2, 0
3:
  call branchy
  addi s2, s2, 1
  li t0, 10
  blt s2, t0, 3b
  CHECK_EQ a2, 5, 4
  la t0, patch_jump
  li t1, 0x00000013
  sw t1, 0(t0)
  fence.i
  call branchy
  CHECK_EQ a2, 6, 5
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  /* 32-bit encodings only, so that each patched word is aligned. */
  .option push
  .option norvc
  .align 3
patchme:
  nop
patch_insn:
  .word 0x00100593
  ret

  .align 3
branchy:
  li a2, 5
patch_jump:
  j 4f
  li a2, 6
4:
  ret
  .option pop
