/* Interrupt latency in a loop of stores: the machine external line rises IRQ_AT core cycles
 * into a loop of two stores, addi and bnez (every op at the ROB head is a store in most
 * cycles) and stays high until the handler lowers it. The privileged specification takes a
 * pending and enabled interrupt; a loop the program may never leave must not hold it off.
 *
 * Bound: BOUND core cycles from the line's rise to the handler's first instruction (its
 * mcycle read). The path is the line's synchronizer and the interrupt register (about four
 * cycles), the commit of at most one store the LSU had been given at the ROB head (it hits in
 * the D-cache: a few cycles), the trap and its flush (two cycles), the handler's fetch, which
 * misses in the I-cache (one AXI read, about 60 to 150 core cycles with the seed's clock ratio
 * and latencies), and the time the IRQ_SET store takes to reach the device after the first
 * mcycle read (one AXI write), which the figure includes. Held off until the loop ends, the
 * interrupt would come about 9,000 cycles after the line rose.
 *
 * Also checked: one interrupt, taken inside the loop (mepc one of its four instructions), and
 * the loop's stores all done (the last values in memory, the count at zero). */
#include "wk_test.h"

#define N_ITER 700
#define IRQ_AT 200
#define BOUND 400

  .data
  .balign 64
buf:
  .zero 64
irq_count:
  .dword 0
irq_lat:
  .dword 0
irq_epc:
  .dword 0

  .section .rodata
perf_name:
  .string "irq_store_loop_latency"
perf_unit:
  .string "cycles"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la t0, lat_trap
  csrw mtvec, t0
  li t0, 1 << IRQ_MEI
  csrw mie, t0
  la s0, buf
  li t3, 0x0123456789ABCDEF
  li t4, 0x7EDCBA9876543210
  /* Copies for the checks after the report call, which may change t3 and t4. */
  mv s3, t3
  mv s4, t4
  li s11, N_ITER
  li t0, IRQ_AT
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  csrsi mstatus, 8
  /* The line rises IRQ_AT cycles after the IRQ_SET write reaches the device, which is after
   * this read: the latency below is never less than the core's. */
  csrr s2, mcycle
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
loop:
  sd t3, 0(s0)
  sd t4, 8(s0)
  addi s11, s11, -1
  bnez s11, loop
loop_end:
  /* An interrupt held off by the loop is taken here at the latest. */
  li t0, 100000
1:
  la t1, irq_count
  ld t1, 0(t1)
  bnez t1, 2f
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 1
  j wk_fail
2:
  csrci mstatus, 8
  csrw mie, zero
  la t0, wk_mtrap_entry
  csrw mtvec, t0
  la a0, perf_name
  la t0, irq_lat
  ld a1, 0(t0)
  la a2, perf_unit
  li a3, BOUND
  call wk_report_max
  la t0, irq_lat
  ld t1, 0(t0)
  li t2, BOUND
  bleu t1, t2, 3f
  li a0, 2
  j wk_fail
3:
  la t0, irq_count
  ld t1, 0(t0)
  CHECK_EQ t1, 1, 3
  la t0, irq_epc
  ld t1, 0(t0)
  la t2, loop
  bltu t1, t2, 4f
  la t2, loop_end
  bltu t1, t2, 5f
4:
  li a0, 4
  j wk_fail
5:
  CHECK_EQ s11, 0, 5
  ld t1, 0(s0)
  CHECK_REG t1, s3, 6
  ld t1, 8(s0)
  CHECK_REG t1, s4, 7
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* Handler of the external interrupt: the latency, mepc and the count; lowers the line and
 * waits until it reads low. Uses t2, t5, t6 only (the loop does not use them). */
  .balign 64
lat_trap:
  csrr t5, mcycle
  csrr t6, mcause
  li t2, IRQ_CAUSE(IRQ_MEI)
  bne t6, t2, lat_bad
  sub t5, t5, s2
  addi t5, t5, -IRQ_AT
  la t6, irq_lat
  sd t5, 0(t6)
  csrr t5, mepc
  la t6, irq_epc
  sd t5, 0(t6)
  la t6, irq_count
  ld t5, 0(t6)
  addi t5, t5, 1
  sd t5, 0(t6)
  li t6, WK_TBDEV_BASE
  sd zero, WK_TBDEV_IRQ_DELAY(t6)
  li t5, WK_IRQ_M_EXT
  sd t5, WK_TBDEV_IRQ_CLR(t6)
6:
  ld t2, WK_TBDEV_IRQ_LEVEL(t6)
  andi t2, t2, WK_IRQ_M_EXT
  bnez t2, 6b
  mret
lat_bad:
  andi a0, t6, 0xFF
  addi a0, a0, FAIL_UNEXPECTED_TRAP
  j wk_fail
