/* fence.i racing stale prefetched BTB entries. Block X holds one jump, j X_old; the call C
 * just before it (X is C's return point) is trained into the BTBs, then a chain of jumps in
 * the L1-BTB sets of C and X evicts both into the L2-BTB. The next call C misses the L1-BTB
 * and hits the L2-BTB: an initial trigger whose prefetch address is X (the fall-through of
 * a call), so X's old entry is queued, reserved or in the prefetch buffer while the callee
 * runs. The callee waits DELAY loop iterations (swept from 0 to 32, so that the fence finds
 * the prefetch queued, in flight or arrived), rewrites X into j X_new and executes fence.i,
 * then returns to X.
 *
 * Checks: the path taken is the new one (X_new sets a1 = 2; X_old would set 1), in every
 * trial; the scoreboard compares every retired instruction with Spike, so a core that ran
 * the old code fails there too. And no prefetch-buffer hit (mhpmcounter3, EVT_PFB_HIT) is
 * counted from after the fence to the end of X_new: fence.i empties the buffer and drops
 * every prefetch in flight (doc/btbpf.rst), and no block of that window is a trigger. The
 * window opens behind a trained loop after the fence, so that no lookup from before the
 * fence (the front end fetches ahead) falls into it. */
#include "wk_test.h"

#define EVT_PFB_HIT 2
#define TRAIN 3
#define FAIL_OLD_PATH 0x40
#define FAIL_NEW_PATH 0x41
#define FAIL_STALE_PFB_HIT 0x42
/* j +32 and j +64 (J-type immediates 32 and 64, rd x0). */
#define WORD_J_OLD 0x0200006F
#define WORD_J_NEW 0x0400006F
#define THRASH 6

  .section .rodata
  .align 3
delays:
  .dword 0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 16, 24, 32
delays_end:

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li t0, EVT_PFB_HIT
  csrw mhpmevent3, t0
  la s0, delays
  la s1, delays_end
1:
  /* X back to the old jump, then TRAIN trials that keep it. */
  la t0, fpf_x
  li t1, WORD_J_OLD
  sw t1, 0(t0)
  fence.i
  li s2, TRAIN
2:
  li a0, 0
  li a2, WORD_J_OLD
  call fpf_trial
  CHECK_EQ a1, 1, FAIL_OLD_PATH
  addi s2, s2, -1
  bnez s2, 2b
  /* C and X out of the L1-BTB, then the trial that rewrites X. */
  call fpf_thrash
  ld a0, 0(s0)
  li a2, WORD_J_NEW
  call fpf_trial
  CHECK_EQ a1, 2, FAIL_NEW_PATH
  sub t0, a4, a3
  CHECK_EQ t0, 0, FAIL_STALE_PFB_HIT
  addi s0, s0, 8
  bltu s0, s1, 1b
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  li a0, 0
  ret

/* Fixed layout, uncompressed and not relaxed: C at offset 508, X at 512 (a region start),
   X_old at 544, X_new at 576, and the chain's jumps at C + 512 k and X + 512 k, in the same
   L1-BTB sets as C and X (the set index takes S[8:1] only, on both configurations). */
  .section .text.wk_fpf, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  .balign 4096
fpf_base:

/* fpf_trial(a0 delay, a2 word for X): returns a1 from the path X took, a3 and a4 the
   prefetch-buffer hit counts at the window's start and end. */
fpf_trial:
  addi sp, sp, -16
  sd ra, 0(sp)
  j fpf_call

/* The callee: waits a0 iterations, writes a2 into X, fence.i, then opens the window behind
   a trained loop of 24 iterations and returns to X. */
fpf_callee:
  beqz a0, 2f
1:
  addi a0, a0, -1
  bnez a0, 1b
2:
  la t0, fpf_x
  sw a2, 0(t0)
  fence.i
  csrr a3, mhpmcounter3
  li t0, 24
3:
  addi t0, t0, -1
  bnez t0, 3b
  ret

fpf_join:
  csrr a4, mhpmcounter3
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .org 508
fpf_call:
  jal ra, fpf_callee
fpf_x:
  j fpf_x_old
  .org 544
fpf_x_old:
  li a1, 1
  j fpf_join
  .org 576
fpf_x_new:
  li a1, 2
  j fpf_join

/* The chain: THRASH jumps in C's set and THRASH in X's, alternating; the last returns. */
  .irp k, 1, 2, 3, 4, 5, 6
  .org 508 + 512 * \k
  .if \k == 1
fpf_thrash:
  .endif
  j . + 4
  .if \k < THRASH
  j . + 508
  .else
  ret
  .endif
  .endr
  .option pop
