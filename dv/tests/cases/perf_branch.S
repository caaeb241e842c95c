/* Taken-branch throughput: a loop body of 15 taken jumps, each starting a new fetch block,
 * plus the loop's own taken branch (16 taken branches per iteration), so every prediction is
 * an L1-BTB taken hit once warm. After a warm-up run the program times a run of ITER and one
 * of 2 * ITER iterations with mcycle; their difference is ITER iterations without the fixed
 * cost of the call, the return, the loop exit and the counter reads. It prints the cycles per
 * taken branch (x1000) with the requirement's target of at most one cycle per taken branch
 * (one prediction per cycle). */
#include "wk_test.h"

#define ITER 200

  .section .rodata
name_cyc:
  .string "taken_branch_cycles"
name_cpb:
  .string "taken_branch_cycles_per_branch"
unit_cyc:
  .string "cycles"
unit_cpb:
  .string "x1000"

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li a0, ITER
  call chain
  csrr s0, mcycle
  li a0, ITER
  call chain
  csrr s1, mcycle
  sub s1, s1, s0
  csrr s0, mcycle
  li a0, 2 * ITER
  call chain
  csrr t0, mcycle
  sub t0, t0, s0
  /* The difference of the two runs: ITER iterations of 16 taken branches. */
  sub s1, t0, s1
  la a0, name_cyc
  mv a1, s1
  la a2, unit_cyc
  li a3, 0
  call wk_report
  /* Rounded to the nearest unit: the fixed costs of the two runs can differ by a cycle. */
  li t0, 1000
  mul a1, s1, t0
  li t0, (ITER * 16) / 2
  add a1, a1, t0
  li t0, ITER * 16
  divu a1, a1, t0
  la a0, name_cpb
  la a2, unit_cpb
  li a3, 1000
  call wk_report_max
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  li a0, 0
  ret

/* chain(a0): a0 iterations of 15 jumps and a loop branch. */
  .align 5
chain:
  j 1f
  .align 5
1:
  j 2f
  .align 5
2:
  j 3f
  .align 5
3:
  j 4f
  .align 5
4:
  j 5f
  .align 5
5:
  j 6f
  .align 5
6:
  j 7f
  .align 5
7:
  j 8f
  .align 5
8:
  j 9f
  .align 5
9:
  j 10f
  .align 5
10:
  j 11f
  .align 5
11:
  j 12f
  .align 5
12:
  j 13f
  .align 5
13:
  j 14f
  .align 5
14:
  j 15f
  .align 5
15:
  addi a0, a0, -1
  bnez a0, chain
  ret
