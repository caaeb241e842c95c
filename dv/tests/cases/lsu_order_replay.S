/* Memory-ordering violations and the load-wait predictor. Each iteration of the kernel stores
 * to a word whose address depends on a long-latency divide and then loads the same word with
 * an address known at once: the load executes before the store's address resolves, the store's
 * search finds it and the load replays (ordering replay, hpm event 10). The kernel runs ITER
 * iterations with the load-wait predictor enabled (wkctrl.LOAD_WAIT), then with it disabled;
 * mhpmcounter3 counts the ordering replays of each run. Every loaded value is checked (the
 * store's value of the same iteration, whether forwarded or replayed). The program prints both
 * counts and fails unless the run without the predictor replays in at least half of the
 * iterations and the predictor removes at least three quarters of those replays. It reads
 * counters, so it runs on the core only (not on the scoreboard's reference core). */
#include "wk_test.h"

#define ITER 64
#define EVT_ORDER_REPLAY 10
#define WKCTRL_LOAD_WAIT 0x20

  .section .rodata
name_on:
  .string "order_replays_load_wait_on"
name_off:
  .string "order_replays_load_wait_off"
unit_rep:
  .string "replays"

  .data
  .align 6
slot:
  .dword 0, 0

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  sd s2, 24(sp)
  li t0, EVT_ORDER_REPLAY
  csrw mhpmevent3, t0
  /* Run 1: predictor enabled (reset value). */
  li t0, WKCTRL_LOAD_WAIT
  csrs 0x7C0, t0
  csrw mhpmcounter3, zero
  call kernel
  csrr s0, mhpmcounter3
  /* Run 2: predictor disabled: every load speculates. */
  li t0, WKCTRL_LOAD_WAIT
  csrc 0x7C0, t0
  csrw mhpmcounter3, zero
  call kernel
  csrr s1, mhpmcounter3
  li t0, WKCTRL_LOAD_WAIT
  csrs 0x7C0, t0
  csrw mhpmevent3, zero
  la a0, name_on
  mv a1, s0
  la a2, unit_rep
  li a3, 0
  call wk_report
  la a0, name_off
  mv a1, s1
  la a2, unit_rep
  li a3, 0
  call wk_report
  /* Without the predictor at least ITER / 2 replays; with it at most a quarter of those. */
  li t0, ITER / 2
  bgeu s1, t0, 1f
  li a0, 1
  j wk_fail
1:
  slli t0, s0, 2
  bltu t0, s1, 2f
  li a0, 2
  j wk_fail
2:
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  ld s2, 24(sp)
  addi sp, sp, 32
  li a0, 0
  ret

/* ITER iterations: the store's address waits for a divide, the younger load's does not. */
kernel:
  la a4, slot
  li a5, ITER
  li a6, 0x7FFFFFFFFFFF1234
  li a7, 3
3:
  div t0, a6, a7
  andi t0, t0, 0
  add t1, a4, t0
  addi t2, a5, 0x100
  sd t2, 0(t1)
  ld t3, 0(a4)
  beq t3, t2, 4f
  li a0, 3
  j wk_fail
4:
  addi a5, a5, -1
  bnez a5, 3b
  ret
