/* fence and fence.i:
 * - every predecessor/successor combination in use (rw,rw; r,r; w,w; r,w; w,r; i,o; o,i;
 *   iorw,iorw; fence.tso; pause; the empty sets), between stores still in the store queue
 *   and younger loads of memory and of the testbench device, whose values are checked;
 * - fence.i after a store that rewrites the next instruction in the same fetch block, after
 *   a store that rewrites a called function, and in S and U mode (fence.i is legal in every
 *   mode). */
#include "wk_test.h"

/* Stores a, b to buf, executes the fence, loads them back and checks. Uses t0-t3. */
.macro ST_FENCE_LD fence_insn:vararg
  addi s2, s2, 1
  sd s2, 0(s0)
  addi t0, s2, 0x100
  sw t0, 8(s0)
  sd s2, WK_TBDEV_SCRATCH(s3)
  \fence_insn
  ld t1, 0(s0)
  lw t2, 8(s0)
  ld t3, WK_TBDEV_SCRATCH(s3)
  bne t1, s2, fence_fail
  addi t0, s2, 0x100
  bne t2, t0, fence_fail
  bne t3, s2, fence_fail
.endm

/* Rewrites the first instruction of patch_fn with "li a1, value" (addi a1, zero, value). */
.macro PATCH value
  la t0, patch_fn
  li t1, (\value << 20) | (11 << 7) | 0x13
  sw t1, 0(t0)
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
  la s0, buf
  li s3, WK_TBDEV_BASE
  li s2, 0
  ST_FENCE_LD fence rw, rw
  ST_FENCE_LD fence r, r
  ST_FENCE_LD fence w, w
  ST_FENCE_LD fence r, w
  ST_FENCE_LD fence w, r
  ST_FENCE_LD fence i, o
  ST_FENCE_LD fence o, i
  ST_FENCE_LD fence iorw, iorw
  ST_FENCE_LD fence rw, io
  ST_FENCE_LD fence.tso
  ST_FENCE_LD .word 0x0100000F   /* pause */
  ST_FENCE_LD .word 0x0000000F   /* empty predecessor and successor sets */
  /* A burst of stores ahead of a fence: the fence waits for the store queue to drain. */
  li t0, 12
1:
  sd t0, 16(s0)
  sb t0, 24(s0)
  addi t0, t0, -1
  bnez t0, 1b
  fence w, rw
  ld t1, 16(s0)
  CHECK_EQ t1, 1, 1
  /* fence.i after rewriting the next instruction (same block). */
  la t0, 2f
  li t1, (5 << 20) | (11 << 7) | 0x13
  li a1, 0
  sw t1, 0(t0)
  fence.i
  .balign 4
  .option push
  .option norvc
2:
  li a1, 9
  nop
  .option pop
  CHECK_EQ a1, 5, 2
  /* A called function, called in a loop before the rewrite. */
  li s4, 8
3:
  call patch_fn
  addi s4, s4, -1
  bnez s4, 3b
  CHECK_EQ a1, 1, 3
  PATCH 2
  fence.i
  call patch_fn
  CHECK_EQ a1, 2, 4
  /* fence.i in S and U mode. */
  ENTER_PRIV 1, smode
smode:
  PATCH 3
  fence.i
  call patch_fn
  CHECK_EQ a1, 3, 5
  fence rw, rw
  EXPECT_TRAP CAUSE_ECALL_S, 6f, mmode1
  EXPECT_PRIV 3
6:
  ecall
  li a0, 6
  j wk_fail
mmode1:
  ENTER_PRIV 0, umode
umode:
  PATCH 4
  fence.i
  call patch_fn
  CHECK_EQ a1, 4, 7
  fence.tso
  EXPECT_TRAP CAUSE_ECALL_U, 8f, mmode2
  EXPECT_PRIV 3
8:
  ecall
  li a0, 8
  j wk_fail
mmode2:
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
fence_fail:
  li a0, 0x100
  add a0, a0, s2
  j wk_fail

  .balign 4
patch_fn:
  .option push
  .option norvc
  li a1, 1
  .option pop
  ret
