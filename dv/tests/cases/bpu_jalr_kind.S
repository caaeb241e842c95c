/* Decode-time resteer of a jalr predicted with another indirect class. One block address F
 * holds a jalr whose kind changes by self-modifying code (store, fence.i), so the BTB entry
 * trained for the old kind predicts the new one:
 *
 * 1. F = jr t3 (an indirect jump, trained with target jk_land), rewritten into ret: the
 *    return is predicted as an indirect jump to jk_land.
 * 2. F = ret (trained as a return), rewritten into jr t3 with t3 = jk_land: the indirect
 *    jump is predicted as a return (to the return-stack top, the caller).
 *
 * The fetch unit's decode rule (doc/ifu.rst, decode-time resteer) resteers a jalr at the
 * predicted offset whose class differs from the predicted type, writes its class into the
 * BTB and repairs the return stack with it; the branch unit then corrects the target. So the
 * first call after each rewrite has exactly one decode-time resteer (mhpmcounter3,
 * EVT_RESTEER) and at most two mispredicts (mhpmcounter4: the target, which the branch unit
 * corrects, and possibly the return of jk_land: the resteer goes to the predicted target,
 * and that wrong-path return may resolve and be counted before the older mispredict flushes
 * it; EVT_BR_MISPREDICT counts every report of the branch unit), and the REPEAT calls
 * after it none of either (the entry now has the right class and target). The counted
 * window runs to the return of F's caller, so a return stack left wrong by the repair
 * shows as a mispredicted return. Every call checks the path it took (a1). */
#include "wk_test.h"

#define EVT_BR_MISPREDICT 7
#define EVT_RESTEER 11
#define TRAIN 8
#define REPEAT 6
/* ret (jalr x0, 0(x1)) and jr t3 (jalr x0, 0(x28)): x28 is not a link register, so this
   jalr is an indirect jump (with x1 or x5 as its source it would be a return). */
#define WORD_RET 0x00008067
#define WORD_JR_T3 0x000E0067
#define FAIL_PATH 0x60
#define FAIL_RESTEERS_1 0x61
#define FAIL_MISPREDICTS_1 0x62
#define FAIL_RESTEERS_2 0x63
#define FAIL_MISPREDICTS_2 0x64
#define FAIL_REPEAT_1 0x65
#define FAIL_REPEAT_2 0x66

  .bss
  .align 3
jk_counts:
  .skip 16 * (REPEAT + 2)

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li t0, EVT_RESTEER
  csrw mhpmevent3, t0
  li t0, EVT_BR_MISPREDICT
  csrw mhpmevent4, t0

  /* Case 1: F = jr t3, trained. */
  li a2, WORD_JR_T3
  call jk_patch
  li a0, TRAIN
  li a2, 2
  call jk_run
  /* F = ret: predicted as an indirect jump. */
  li a2, WORD_RET
  call jk_patch
  li a0, REPEAT + 2
  li a2, 1
  call jk_run
  li a0, FAIL_RESTEERS_1
  li a1, FAIL_MISPREDICTS_1
  li a2, FAIL_REPEAT_1
  call jk_check

  /* Case 2: F = ret, trained (the calls above trained it). F = jr t3 with t3 = jk_land:
     predicted as a return. */
  li a2, WORD_JR_T3
  call jk_patch
  li a0, REPEAT + 2
  li a2, 2
  call jk_run
  li a0, FAIL_RESTEERS_2
  li a1, FAIL_MISPREDICTS_2
  li a2, FAIL_REPEAT_2
  call jk_check
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  li a0, 0
  ret

/* jk_check(a0, a1, a2 fail codes): the first call after the rewrite had exactly one resteer
   and at most two mispredicts, the REPEAT calls after it none (the last call of the run is
   not checked: its window may hold the mispredicted exit of jk_run's loop). */
jk_check:
  la t0, jk_counts
  ld t1, 0(t0)
  ld t2, 8(t0)
  li t3, 1
  beq t1, t3, 1f
  j wk_fail
1:
  li t3, 3
  bltu t2, t3, 2f
  mv a0, a1
  j wk_fail
2:
  li t4, REPEAT
3:
  addi t0, t0, 16
  ld t1, 0(t0)
  ld t2, 8(t0)
  or t1, t1, t2
  beqz t1, 4f
  mv a0, a2
  j wk_fail
4:
  addi t4, t4, -1
  bnez t4, 3b
  ret

  .section .text.wk_jk, "ax", @progbits
  .option push
  .option norvc
  .option norelax

/* jk_patch(a2): writes a2 into F and executes fence.i. */
jk_patch:
  la t0, jk_f
  sw a2, 0(t0)
  fence.i
  ret

/* jk_run(a0 calls, a2 the path every call must take): calls jk_outer a0 times and stores
   each call's resteers and mispredicts into jk_counts. Branch-free between the calls, so
   that no branch of its own (younger than a window's end, resolved early) is counted in a
   window, and the same code for training and measuring, so that none of it is new (an
   unpredicted jump decoded before a window closes would count as a resteer). */
jk_run:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  sd s2, 24(sp)
  mv s0, a0
  la s1, jk_counts
  li s2, 0
  .balign 32
1:
  jal ra, jk_outer
  sd a3, 0(s1)
  sd a4, 8(s1)
  addi s1, s1, 16
  xor t4, a1, a2
  or s2, s2, t4
  addi s0, s0, -1
  bnez s0, 1b
  beqz s2, 2f
  li a0, FAIL_PATH
  j wk_fail
2:
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  ld s2, 24(sp)
  addi sp, sp, 32
  ret

/* jk_outer: calls F through jk_mid (two return addresses on the return stack) and returns
   the path in a1 and the resteers and mispredicts from just before the call of F to the
   return from jk_mid (F, its target and jk_mid's return) in a3 and a4. */
  .balign 32
jk_outer:
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, jk_mid
  csrr a3, mhpmcounter3
  csrr a4, mhpmcounter4
  sub a3, a3, t1
  sub a4, a4, t2
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

/* jk_mid: a1 = 1, unless F goes through jk_land (a1 = 2); no branch on the path. */
  .balign 32
jk_mid:
  addi sp, sp, -16
  sd ra, 0(sp)
  la t3, jk_land
  li a1, 1
  csrr t1, mhpmcounter3
  csrr t2, mhpmcounter4
  jal ra, jk_f
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

/* F, at a block start of its own. */
  .balign 32
jk_f:
  jr t3
  nop
  nop
  nop
  nop
  nop
  nop
  nop

/* The indirect jump's target: marks the path and returns to F's caller. */
  .balign 32
jk_land:
  li a1, 2
  ret
  .option pop
