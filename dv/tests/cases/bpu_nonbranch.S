/* Decode-time resteer of a prediction at a non-branch instruction: the bad entry is removed
 * from both BTBs. A conditional branch at the start of a block is trained, then replaced by
 * a nop (store, fence.i), so the BTB entry of the block predicts a branch where there is
 * none. Two cases, each in a 4 KiB section of its own:
 *
 * 1. nb1: beq zero, zero (always taken): the stale entry predicts taken.
 * 2. nb2: bnez a0 taken once, then not taken (a0 = 0) until the counters predict not taken:
 *    the stale entry predicts not taken.
 *
 * The fetch unit's decode rule (doc/ifu.rst) resteers both (taken or not) and invalidates the
 * entry: the L1-BTB entry becomes a negative entry and, through its L2 way hint, the L2-BTB
 * copy is removed (doc/bpu.rst, NONE requests). After the rewrite the program runs ROUNDS
 * rounds of: the block, then a chain of jumps in the block's L1-BTB set that evicts the
 * negative entry (negative entries are not written back to the L2-BTB). A stale L2-BTB copy
 * would hit again after each eviction and be resteered again; with the copy removed, the
 * rounds have exactly one decode-time resteer (mhpmcounter3, EVT_RESTEER), the first one.
 * The rounds' code, the chain included, runs once before the rewrite so that it has no
 * resteer of its own. The L1-BTB demand misses of the rounds (mhpmcounter4) are printed.
 * The path of every run is checked (a1: 2 taken, 1 not taken or nop). */
#include "wk_test.h"

#define EVT_L1BTB_DEMAND_MISS 1
#define EVT_RESTEER 11
#define ROUNDS 4
#define TRAIN 8
#define WORD_NOP 0x00000013
#define FAIL_PATH 0x70
#define FAIL_RESTEERS_TAKEN 0x71
#define FAIL_RESTEERS_NOT_TAKEN 0x72

  .section .rodata
name_r1:
  .string "nonbranch_taken_resteers"
name_r2:
  .string "nonbranch_not_taken_resteers"
name_m1:
  .string "nonbranch_taken_round_demand_misses"
name_m2:
  .string "nonbranch_not_taken_round_demand_misses"
unit_rst:
  .string "resteers"
unit_miss:
  .string "misses"

  .text
  .globl main
main:
  addi sp, sp, -48
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  sd s2, 24(sp)
  sd s3, 32(sp)
  li t0, EVT_RESTEER
  csrw mhpmevent3, t0
  li t0, EVT_L1BTB_DEMAND_MISS
  csrw mhpmevent4, t0

  /* Case 1: train, run the rounds once (taken path), rewrite, run the rounds. */
  li s0, TRAIN
1:
  call nb1_run
  CHECK_EQ a1, 2, FAIL_PATH
  addi s0, s0, -1
  bnez s0, 1b
  call nb1_rounds
  CHECK_EQ a5, 2 * ROUNDS, FAIL_PATH
  la t0, nb1_p
  li t1, WORD_NOP
  sw t1, 0(t0)
  fence.i
  call nb1_rounds
  CHECK_EQ a5, ROUNDS, FAIL_PATH
  mv s0, a3
  mv s1, a4

  /* Case 2: taken once, then not taken; the rounds once; rewrite; the rounds. */
  li a0, 1
  call nb2_run
  CHECK_EQ a1, 2, FAIL_PATH
  li s2, TRAIN
2:
  li a0, 0
  call nb2_run
  CHECK_EQ a1, 1, FAIL_PATH
  addi s2, s2, -1
  bnez s2, 2b
  call nb2_rounds
  CHECK_EQ a5, ROUNDS, FAIL_PATH
  la t0, nb2_p
  li t1, WORD_NOP
  sw t1, 0(t0)
  fence.i
  call nb2_rounds
  CHECK_EQ a5, ROUNDS, FAIL_PATH
  mv s2, a3
  mv s3, a4

  la a0, name_r1
  mv a1, s0
  la a2, unit_rst
  li a3, 1
  call wk_report
  la a0, name_m1
  mv a1, s1
  la a2, unit_miss
  li a3, 0
  call wk_report
  la a0, name_r2
  mv a1, s2
  la a2, unit_rst
  li a3, 1
  call wk_report
  la a0, name_m2
  mv a1, s3
  la a2, unit_miss
  li a3, 0
  call wk_report
  CHECK_EQ s0, 1, FAIL_RESTEERS_TAKEN
  CHECK_EQ s2, 1, FAIL_RESTEERS_NOT_TAKEN
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  ld s2, 24(sp)
  ld s3, 32(sp)
  addi sp, sp, 48
  li a0, 0
  ret

/* One case in a 4 KiB section: name_run (a0 for the branch) reaches the block P at offset
   512 as a block start; P's branch goes to name_t (a1 = 2), its fall-through sets a1 = 1 and
   returns from the next region. name_rounds runs ROUNDS rounds of name_run with a0 = 0 and
   the chain, returning the sum of the paths in a5 and the resteers and demand misses of the
   rounds in a3 and a4. The chain's jumps sit at P + 512 k: the set index takes S[8:1] only, on
   both configurations, so they all fall in P's L1-BTB set (six, more than its ways). */
.macro NBCASE name, br:vararg
  .section .text.wk_\name, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  .balign 4096
\name\()_run:
  li a1, 0
  j \name\()_p
  .org 32
\name\()_t:
  li a1, 2
  ret
  .org 64
\name\()_rounds:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  li s0, ROUNDS
  li a5, 0
  csrr t3, mhpmcounter3
  csrr t4, mhpmcounter4
  .balign 32
1:
  li a0, 0
  jal ra, \name\()_run
  add a5, a5, a1
  jal ra, \name\()_chain
  addi s0, s0, -1
  bnez s0, 1b
  csrr a3, mhpmcounter3
  csrr a4, mhpmcounter4
  sub a3, a3, t3
  sub a4, a4, t4
  ld ra, 0(sp)
  ld s0, 8(sp)
  addi sp, sp, 32
  ret
  .org 512
\name\()_p:
  \br \name\()_t
  li a1, 1
  nop
  nop
  nop
  nop
  nop
  nop
  ret
  .irp k, 1, 2, 3, 4, 5, 6
  .org 512 + 512 * \k
  .if \k == 1
\name\()_chain:
  .endif
  .if \k < 6
  j . + 512
  .else
  ret
  .endif
  .endr
  .option pop
.endm

  NBCASE nb1, beq zero, zero,
  NBCASE nb2, bnez a0,
