/* History repair across a mispredict that follows an override. Each loop iteration runs
 * three conditional branches, each the last instruction of its own 32-byte region: B1
 * follows the period-3 pattern T T N (the bimodal counter saturates taken, so the TAGE-class
 * predictor overrides it at P3 on every third iteration once trained), B2 takes bit 0 of a
 * xorshift generator (mispredicted about every other iteration, right after B1's block), and
 * B3 repeats B1's outcome, two blocks later in the global history. B3 is predicted right only
 * if the history that B2's mispredict restores holds B1's overridden direction (the
 * checkpoint of the FTQ entry after the override, doc/bpu.rst); a repair that restored the
 * history from before the override would lose it on every third iteration.
 *
 * The program runs the loop with the predictor enabled (after WARM iterations) and counts
 * the mispredicts (mhpmcounter3) and TAGE overrides (mhpmcounter4) of ITER iterations, and
 * then with the predictor disabled (printed only). With correct repair only B2 mispredicts:
 * about 500 mispredicts per 1000 iterations. Built for edge-application (WK_JUDGE) the
 * program fails above 650 per 1000 iterations or with fewer overrides than one per eight
 * iterations (the scenario did not occur); for sensor-gateway it prints. Both paths of every
 * branch are checked as data. */
#include "wk_test.h"

#define WARM 96
#define ITER 384
#define LIMIT 650
#define EVT_TAGE_OVERRIDE 4
#define EVT_BR_MISPREDICT 7
#define CSR_WKCTRL 0x7C0
#define WKCTRL_TAGE 8
#define FAIL_PATH 0x50
#define FAIL_MISPREDICTS 0x51
#define FAIL_NO_OVERRIDES 0x52

  .section .rodata
name_on:
  .string "hist_repair_mispredicts_per_1000_iter_on"
name_off:
  .string "hist_repair_mispredicts_per_1000_iter_off"
name_ovr:
  .string "hist_repair_overrides_on"
unit_x1000:
  .string "x1000"
unit_ovr:
  .string "overrides"

  .text
  .globl main
main:
  addi sp, sp, -48
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  sd s2, 24(sp)
  li t0, EVT_BR_MISPREDICT
  csrw mhpmevent3, t0
  li t0, EVT_TAGE_OVERRIDE
  csrw mhpmevent4, t0
  call measure
  mv s0, a0
  mv s2, a1
  li t0, WKCTRL_TAGE
  csrc CSR_WKCTRL, t0
  call measure
  mv s1, a0
  li t0, WKCTRL_TAGE
  csrs CSR_WKCTRL, t0
  la a0, name_ovr
  mv a1, s2
  la a2, unit_ovr
  li a3, 0
  call wk_report
  li t1, 1000
  mul a1, s1, t1
  li t2, ITER
  divu a1, a1, t2
  la a0, name_off
  la a2, unit_x1000
  li a3, 0
  call wk_report
  li t1, 1000
  mul s0, s0, t1
  li t2, ITER
  divu s0, s0, t2
  mv a1, s0
  la a0, name_on
  la a2, unit_x1000
  li a3, LIMIT
  call wk_report_max
#ifdef WK_JUDGE
  li t0, LIMIT
  bleu s0, t0, 1f
  li a0, FAIL_MISPREDICTS
  j wk_fail
1:
  li t0, ITER / 8
  bgeu s2, t0, 2f
  li a0, FAIL_NO_OVERRIDES
  j wk_fail
2:
#endif
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  ld s2, 24(sp)
  addi sp, sp, 48
  li a0, 0
  ret

/* measure: WARM iterations, then ITER counted; mispredicts in a0, overrides in a1. */
measure:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li a0, WARM
  call hr_loop
  csrr s0, mhpmcounter3
  csrr s1, mhpmcounter4
  li a0, ITER
  call hr_loop
  csrr t0, mhpmcounter3
  csrr t1, mhpmcounter4
  sub a0, t0, s0
  sub a1, t1, s1
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  ret

  .section .text.wk_hr, "ax", @progbits
  .option push
  .option norvc
  .option norelax

/* hr_loop(a0 iterations). a1 pattern (3 bits), a2 generator, a5 count; s6 counts the
   not-taken paths as they run, s7 as data. */
hr_loop:
  li a1, 0b011
  li a2, 0x2545F4914F6CDD1D
  li s6, 0
  li s7, 0
  mv a5, a0
  j hr_b1 + 4
  .balign 32
hr_b1:
  /* +0 is never reached (the loop branch exits on its fall-through). */
  nop
  andi t1, a1, 1
  srli t2, a1, 1
  slli t3, t1, 2
  or a1, t2, t3
  xori t4, t1, 1
  add s7, s7, t4
  bnez t1, . + 8
  .balign 32
  /* B2: +0 counts B1 not taken; the generator's bit 0. */
  addi s6, s6, 1
  slli t2, a2, 13
  xor a2, a2, t2
  srli t2, a2, 7
  xor a2, a2, t2
  slli t2, a2, 17
  xor a2, a2, t2
  andi t5, a2, 1
  .balign 32
  nop
  xori t4, t5, 1
  add s7, s7, t4
  xori t4, t1, 1
  add s7, s7, t4
  nop
  nop
  bnez t5, . + 8
  .balign 32
  /* B3: +0 counts B2 not taken; repeats B1's outcome. */
  addi s6, s6, 1
  nop
  nop
  nop
  nop
  nop
  nop
  bnez t1, . + 8
  .balign 32
  /* The loop branch: +0 counts B3 not taken. */
  addi s6, s6, 1
  addi a5, a5, -1
  nop
  nop
  nop
  nop
  nop
  bnez a5, hr_b1 + 4
  beq s6, s7, 1f
  li a0, FAIL_PATH
  j wk_fail
1:
  ret
  .option pop
