/* Light idle entered while the front end still predicts. Each round: a chain of jumps that
 * evicts the L1-BTB; the machine software line armed to rise 400 cycles later; a divide, a
 * load, byte and doubleword stores and a device store; then an mret into a chain of dependent
 * adds ending in a wfi at 2 modulo 4 (M mode, MIE clear: the line wakes it without a trap).
 * The mret redirects the prediction unit, and the blocks after the wfi, a chain of jumps held
 * in the L2-BTB but no longer in the L1-BTB, raise a prefetch trigger every few cycles while
 * the adds before the wfi commit; the round's entry point into the adds (one add fewer per
 * round, modulo 32) moves the light-idle entry through that stream of triggers. The power
 * controller's checkers judge every entry (doc/pmu.rst, Light idle); the run asks them for
 * at least one entry that began with a trigger at the prefetcher's input
 * (+pmu_held_trig_min). The program checks each wake and the values stored. */
#include "wk_test.h"

#define ROUNDS 48
#define EVICT_LINKS 96
#define WAKE_LINKS 24
#define SLED 32
#define MSTATUS_MPP (3 << 11)
#define MSTATUS_MPIE (1 << 7)

  .bss
  .balign 64
pm_lines:
  .space 64 * ROUNDS

  .section .rodata
  .balign 8
pm_seed:
  .dword 0x0123456789abcdef

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  csrci mstatus, 8
  li t0, 1 << IRQ_MSI
  csrw mie, t0
  li s0, 0
  la s1, pm_lines
  li s2, WK_TBDEV_BASE
  la s3, pm_seed
round:
  j evict
  .balign 32
evict:
  .rept EVICT_LINKS
  j 1f
  .balign 32
1:
  .endr
  li t0, 400
  sd t0, WK_TBDEV_IRQ_DELAY(s2)
  li t0, WK_IRQ_M_SOFT
  sd t0, WK_TBDEV_IRQ_SET(s2)
  li t1, 1000003
  addi t2, s0, 3
  divu t3, t1, t2
  ld t4, 0(s3)
  add t4, t4, t3
  sb t3, 0(s1)
  sd t4, 8(s1)
  sd t4, WK_TBDEV_SCRATCH(s2)
  /* The mret enters a chain of dependent adds SLED - (round mod SLED) adds before the wfi:
     the wfi reaches the ROB head one cycle later per add while the prediction unit runs
     ahead, so the light-idle entry moves through the stream of triggers. */
  andi t0, s0, SLED - 1
  slli t0, t0, 2
  la t1, pm_sled
  add t0, t0, t1
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  li t0, MSTATUS_MPIE
  csrc mstatus, t0
  li t5, 0
  mret
  .balign 4
pm_sled:
  .option push
  .option norvc
  .rept SLED
  addi t5, t5, 1
  .endr
  .option pop
  .2byte 0x0001
pm_wfi:
  wfi
  j wake
  .balign 32
wake:
  .rept WAKE_LINKS
  j 1f
  .balign 32
1:
  .endr
  /* The line woke the wfi: it is pending; lower it and wait until it reads low. */
  csrr t0, mip
  andi t0, t0, 1 << IRQ_MSI
  bnez t0, 1f
  li a0, 1
  j wk_fail
1:
  sd zero, WK_TBDEV_IRQ_DELAY(s2)
  li t0, WK_IRQ_M_SOFT
  sd t0, WK_TBDEV_IRQ_CLR(s2)
2:
  ld t0, WK_TBDEV_IRQ_LEVEL(s2)
  andi t0, t0, WK_IRQ_M_SOFT
  bnez t0, 2b
  /* The stores of the round. */
  lbu t0, 0(s1)
  andi t1, t3, 0xff
  beq t0, t1, 1f
  li a0, 2
  j wk_fail
1:
  ld t0, 8(s1)
  beq t0, t4, 1f
  li a0, 3
  j wk_fail
1:
  addi s1, s1, 64
  addi s0, s0, 1
  li t0, ROUNDS
  bltu s0, t0, round
  csrw mie, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
