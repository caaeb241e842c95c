/* Interrupts under traffic: the machine timer line is raised again and again after
 * pseudo-random delays (16 to 271 core cycles) while a loop of loads, stores, multiplies,
 * divides, branches, CSR read-modify-writes, AMOs, fences and ecalls runs, so interrupts land
 * in front of every kind of instruction at the ROB head. The program's M-mode handler counts
 * the interrupts, lowers the line, schedules the next one and returns; it also serves the
 * ecalls of the loop. The loop runs once with interrupts disabled and once enabled: the two
 * results must agree, and the scoreboard compares every retired instruction and every
 * interrupt with the reference model. */
#include "wk_test.h"

#define N_IRQ 40
#define N_ITER 600

  .data
  .align 4
arr:
  .zero 8 * 64
save:
  .zero 8 * 4
irq_count:
  .dword 0
lcg:
  .dword 12345
amo_word:
  .dword 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la t0, storm_trap
  csrw mtvec, t0
  csrw mie, zero
  csrci mstatus, 8
  /* Pass 1: interrupts off. */
  call kernel
  mv s10, a0
  /* Pass 2: the timer line fires N_IRQ times during the loop. */
  li t0, 1 << IRQ_MTI
  csrw mie, t0
  csrsi mstatus, 8
  li t0, 100
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_TIMER
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
  call kernel
  mv s11, a0
  /* Let the remaining interrupts come, then stop. */
  li t2, 200000
1:
  la t0, irq_count
  ld t0, 0(t0)
  li t1, N_IRQ
  bge t0, t1, 2f
  addi t2, t2, -1
  bnez t2, 1b
  li a0, 1
  j wk_fail
2:
  csrci mstatus, 8
  csrw mie, zero
  la t0, wk_mtrap_entry
  csrw mtvec, t0
  CHECK_REG s10, s11, 2
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* The loop: returns a checksum in a0. Uses t0-t4, a1-a5, s0-s2. */
kernel:
  la s0, arr
  li s1, N_ITER
  li a0, 0x9E3779B9
  li a1, 0
  csrw sscratch, zero
1:
  andi t0, s1, 63
  slli t0, t0, 3
  add t1, s0, t0
  ld t2, 0(t1)
  add t2, t2, a0
  xor t2, t2, s1
  sd t2, 0(t1)
  mul t3, t2, s1
  add a0, a0, t3
  srli t4, a0, 7
  xor a0, a0, t4
  andi t0, s1, 7
  bnez t0, 2f
  addi t3, s1, 3
  divu t4, a0, t3
  add a0, a0, t4
  csrr t4, sscratch
  addi t4, t4, 1
  csrw sscratch, t4
  li t3, 1
  la t4, amo_word
  amoadd.d t3, t3, (t4)
  add a1, a1, t3
2:
  andi t0, s1, 31
  bnez t0, 3f
  ecall
  fence rw, rw
  lw t2, 4(t1)
  add a0, a0, t2
3:
  addi s1, s1, -1
  bnez s1, 1b
  csrr t4, sscratch
  add a0, a0, t4
  add a0, a0, a1
  /* Reset the data so that both passes start alike. */
  li t0, 64
4:
  sd zero, 0(s0)
  addi s0, s0, 8
  addi t0, t0, -1
  bnez t0, 4b
  la t4, amo_word
  sd zero, 0(t4)
  ret

/* Trap handler: machine timer interrupts and ecalls. */
  .balign 4
storm_trap:
  csrw mscratch, t0
  la t0, save
  sd t1, 0(t0)
  sd t2, 8(t0)
  sd t3, 16(t0)
  csrr t1, mcause
  bltz t1, 5f
  li t2, CAUSE_ECALL_M
  bne t1, t2, 8f
  csrr t1, mepc
  addi t1, t1, 4
  csrw mepc, t1
  j 7f
5:
  li t2, IRQ_CAUSE(IRQ_MTI)
  bne t1, t2, 8f
  /* Lower the line and wait until it reads low. */
  li t2, WK_TBDEV_BASE
  sd zero, WK_TBDEV_IRQ_DELAY(t2)
  li t3, WK_IRQ_M_TIMER
  sd t3, WK_TBDEV_IRQ_CLR(t2)
6:
  ld t3, WK_TBDEV_IRQ_LEVEL(t2)
  andi t3, t3, WK_IRQ_M_TIMER
  bnez t3, 6b
  la t1, irq_count
  ld t3, 0(t1)
  addi t3, t3, 1
  sd t3, 0(t1)
  li t1, N_IRQ
  bge t3, t1, 7f
  /* Next delay: 16 + (lcg >> 16) % 256. */
  la t1, lcg
  ld t3, 0(t1)
  li t2, 1103515245
  mul t3, t3, t2
  addi t3, t3, 1234
  sd t3, 0(t1)
  srli t3, t3, 16
  andi t3, t3, 0xFF
  addi t3, t3, 16
  li t2, WK_TBDEV_BASE
  sd t3, WK_TBDEV_IRQ_DELAY(t2)
  li t3, WK_IRQ_M_TIMER
  sd t3, WK_TBDEV_IRQ_SET(t2)
7:
  la t0, save
  ld t1, 0(t0)
  ld t2, 8(t0)
  ld t3, 16(t0)
  csrr t0, mscratch
  mret
8:
  andi a0, t1, 0xFF
  addi a0, a0, FAIL_UNEXPECTED_TRAP
  j wk_fail
