/* TAGE-class direction predictor: conditional branches that a bimodal table cannot learn.
 * Kernel 1 is a loop of four branches whose outcomes repeat with periods 2 (T N), 3 (T T N),
 * 4 (T T N N) and 6 (T T T N N N), each taken from a rotating pattern register; a 2-bit
 * counter per branch mispredicts a third to all of them, a predictor on global history
 * learns them (the phase of each pattern is in the last few outcomes). Kernel 2 is a loop
 * of two branches: the first takes bit 0 of a xorshift generator (unpredictable by either
 * predictor), the second repeats the first one's outcome (a bimodal table gets half of it
 * wrong, a predictor that sees the first outcome in its history none).
 *
 * Layout: every conditional branch is the last instruction of its 32-byte region, so each
 * has a fetch block (and a BTB entry) of its own: not taken, the block runs to the region
 * end and the next region starts at +0 (an instruction that counts the not-taken path);
 * taken, the branch goes to +4 of the next region. Both paths also add the not-taken count
 * as data, so the program checks that every branch went the way its pattern says.
 *
 * The program runs both kernels with the TAGE-class predictor disabled (wkctrl bit 3
 * clear), then enabled, each time WARM iterations to train and ITER measured iterations,
 * and counts the branch mispredicts (mhpmcounter3, EVT_BR_MISPREDICT) and TAGE overrides
 * (mhpmcounter4) of the measured iterations. It prints the mispredicts per 1000 conditional
 * branches of each run; built for edge-application (WK_JUDGE) it fails unless the predictor
 * at least halves them, built for sensor-gateway it only prints. */
#include "wk_test.h"

#define WARM 96
#define ITER 192
#define K1_BRANCHES 5
#define K2_BRANCHES 3
#define EVT_TAGE_OVERRIDE 4
#define EVT_BR_MISPREDICT 7
#define CSR_WKCTRL 0x7C0
#define WKCTRL_TAGE 8
#define FAIL_PATH 0x20
#define FAIL_NO_MISPREDICTS 0x21
#define FAIL_NOT_HALVED 0x22

  .section .rodata
name_off:
  .string "tage_mispredicts_per_1000_off"
name_on:
  .string "tage_mispredicts_per_1000_on"
name_ratio:
  .string "tage_mispredict_ratio_on_off"
name_raw_off:
  .string "tage_mispredicts_off"
name_raw_on:
  .string "tage_mispredicts_on"
name_ovr:
  .string "tage_overrides_on"
unit_x1000:
  .string "x1000"
unit_misp:
  .string "mispredicts"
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
  li t0, WKCTRL_TAGE
  csrc CSR_WKCTRL, t0
  call measure
  mv s0, a0
  li t0, WKCTRL_TAGE
  csrs CSR_WKCTRL, t0
  call measure
  mv s1, a0
  mv s2, a1
  la a0, name_raw_off
  mv a1, s0
  la a2, unit_misp
  li a3, 0
  call wk_report
  la a0, name_raw_on
  mv a1, s1
  la a2, unit_misp
  li a3, 0
  call wk_report
  la a0, name_ovr
  mv a1, s2
  la a2, unit_ovr
  li a3, 0
  call wk_report
  /* Mispredicts per 1000 conditional branches of the measured iterations. */
  li t1, 1000
  li t2, ITER * (K1_BRANCHES + K2_BRANCHES)
  mul a1, s0, t1
  divu a1, a1, t2
  la a0, name_off
  la a2, unit_x1000
  li a3, 0
  call wk_report
  li t1, 1000
  li t2, ITER * (K1_BRANCHES + K2_BRANCHES)
  mul a1, s1, t1
  divu a1, a1, t2
  la a0, name_on
  la a2, unit_x1000
  li a3, 0
  call wk_report
  /* Ratio on / off x1000; the target is at most 500 (the predictor halves them). */
  li a1, 1000
  beqz s0, 1f
  li t1, 1000
  mul a1, s1, t1
  divu a1, a1, s0
1:
  la a0, name_ratio
  la a2, unit_x1000
  li a3, 500
  call wk_report_max
#ifdef WK_JUDGE
  bnez s0, 2f
  li a0, FAIL_NO_MISPREDICTS
  j wk_fail
2:
  slli t0, s1, 1
  bleu t0, s0, 3f
  li a0, FAIL_NOT_HALVED
  j wk_fail
3:
#endif
  li t0, -1
  csrs CSR_WKCTRL, t0
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  ld s2, 24(sp)
  addi sp, sp, 48
  li a0, 0
  ret

/* measure: both kernels WARM iterations, then ITER measured; returns the mispredicts of the
   measured iterations in a0 and the TAGE overrides in a1. */
measure:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li a0, WARM
  call kernel1
  li a0, WARM
  call kernel2
  csrr s0, mhpmcounter3
  csrr s1, mhpmcounter4
  li a0, ITER
  call kernel1
  li a0, ITER
  call kernel2
  csrr t0, mhpmcounter3
  csrr t1, mhpmcounter4
  sub a0, t0, s0
  sub a1, t1, s1
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  ret

  .section .text.wk_tage, "ax", @progbits
  .option push
  .option norvc
  .option norelax

/* A region with a pattern branch: +0 counts the previous branch's not-taken path; from +4
   the outcome is bit 0 of the n-bit pattern in r, which rotates right by one; the branch at
   +28 goes to +4 of the next region when the bit is one. s7 adds the not-taken outcome as
   data. */
.macro PATBR r, n
  .balign 32
  addi s6, s6, 1
  andi t1, \r, 1
  srli t2, \r, 1
  slli t3, t1, \n - 1
  or \r, t2, t3
  xori t4, t1, 1
  add s7, s7, t4
  bnez t1, . + 8
.endm

/* kernel1(a0 iterations): the four pattern branches and the loop branch. */
kernel1:
  li a1, 0b01
  li a2, 0b011
  li a3, 0b0011
  li a4, 0b000111
  li s6, 0
  li s7, 0
  mv a5, a0
  j k1_first + 4
  .balign 32
k1_first:
  PATBR a1, 2
  PATBR a2, 3
  PATBR a3, 4
  PATBR a4, 6
  .balign 32
  /* +0: the last pattern branch's not-taken path; the loop branch at +28. */
  addi s6, s6, 1
  addi a5, a5, -1
  nop
  nop
  nop
  nop
  nop
  bnez a5, k1_first + 4
  /* The loop exit: every not-taken path was counted twice, once per path and once as
     data (the loop branch's last, not-taken, outcome is counted by neither). */
  beq s6, s7, 1f
  li a0, FAIL_PATH
  j wk_fail
1:
  ret

/* kernel2(a0 iterations): a xorshift bit, a branch on it, a branch repeating it, and the
   loop branch. */
kernel2:
  li a1, 0x2545F4914F6CDD1D
  li s6, 0
  li s7, 0
  mv a5, a0
  j k2_head + 4
  .balign 32
k2_head:
  /* +0: the loop branch's fall-through does not come here (it exits). */
  nop
  slli t2, a1, 13
  xor a1, a1, t2
  srli t2, a1, 7
  xor a1, a1, t2
  slli t2, a1, 17
  xor a1, a1, t2
  andi t5, a1, 1
  .balign 32
  /* Branch on the generator bit at +28. */
  nop
  xori t4, t5, 1
  slli t4, t4, 1
  add s7, s7, t4
  nop
  nop
  nop
  bnez t5, . + 8
  .balign 32
  /* The same outcome again: a bimodal table cannot see it, global history can. */
  addi s6, s6, 1
  nop
  nop
  nop
  nop
  nop
  nop
  bnez t5, . + 8
  .balign 32
  addi s6, s6, 1
  addi a5, a5, -1
  nop
  nop
  nop
  nop
  nop
  bnez a5, k2_head + 4
  beq s6, s7, 1f
  li a0, FAIL_PATH
  j wk_fail
1:
  ret
  .option pop
