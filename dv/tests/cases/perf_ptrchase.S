/* Load-to-use latency on a D-cache hit: a pointer chase through a 1 KiB ring of 64-byte
 * nodes (resident in the L1 after a warm-up run); each load's address is the previous
 * load's data. The program times a chase of LAPS laps and one of 2 * LAPS laps with mcycle;
 * their difference is LAPS laps without the fixed cost of the call, the return, the loop
 * exit and the counter reads. It prints the cycles per load (x1000) with the requirement's
 * target of at most three cycles. */
#include "wk_test.h"

#define NODES 16
#define LAPS 64

  .section .rodata
name_cyc:
  .string "ptr_chase_cycles"
name_cpl:
  .string "ptr_chase_cycles_per_load"
unit_cyc:
  .string "cycles"
unit_cpl:
  .string "x1000"

  .data
  .align 6
ring:
  .zero NODES * 64

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  /* Node i points to node (i * 5 + 1) mod 16, a full cycle over the ring. */
  la t0, ring
  li t1, 0
1:
  li t2, 5
  mul t3, t1, t2
  addi t3, t3, 1
  andi t3, t3, NODES - 1
  slli t3, t3, 6
  add t3, t3, t0
  slli t4, t1, 6
  add t4, t4, t0
  sd t3, 0(t4)
  addi t1, t1, 1
  li t2, NODES
  blt t1, t2, 1b
  /* Warm-up run, then the two timed runs (8 loads per loop iteration). */
  la a0, ring
  li a1, LAPS * NODES / 8
  call chase
  li a1, LAPS * NODES / 8
  csrr s0, mcycle
  call chase
  csrr s1, mcycle
  sub s1, s1, s0
  li a1, 2 * LAPS * NODES / 8
  csrr s0, mcycle
  call chase
  csrr t0, mcycle
  sub t0, t0, s0
  /* The difference of the two runs: LAPS laps. */
  sub s1, t0, s1
  /* The chase must end where it started: every lap returns to node 0. */
  la t0, ring
  CHECK_REG a0, t0, 1
  la a0, name_cyc
  mv a1, s1
  la a2, unit_cyc
  li a3, 0
  call wk_report
  /* Rounded to the nearest unit: the fixed costs of the two runs can differ by a cycle. */
  li t0, 1000
  mul a1, s1, t0
  li t0, (LAPS * NODES) / 2
  add a1, a1, t0
  li t0, LAPS * NODES
  divu a1, a1, t0
  la a0, name_cpl
  la a2, unit_cpl
  li a3, 3000
  call wk_report_max
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  li a0, 0
  ret

/* chase(a0 = node, a1 = groups of 8 loads): returns the node reached in a0. */
chase:
  ld a0, 0(a0)
  ld a0, 0(a0)
  ld a0, 0(a0)
  ld a0, 0(a0)
  ld a0, 0(a0)
  ld a0, 0(a0)
  ld a0, 0(a0)
  ld a0, 0(a0)
  addi a1, a1, -1
  bnez a1, chase
  ret
