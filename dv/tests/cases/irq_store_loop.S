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
  IRQ_LAT_DATA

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
  IRQ_LAT_VECTOR lat_trap
  la s0, buf
  li t3, 0x0123456789ABCDEF
  li t4, 0x7EDCBA9876543210
  /* Copies for the checks after the report call, which may change t3 and t4. */
  mv s3, t3
  mv s4, t4
  li s11, N_ITER
  IRQ_LAT_RAISE IRQ_AT
loop:
  sd t3, 0(s0)
  sd t4, 8(s0)
  addi s11, s11, -1
  bnez s11, loop
loop_end:
  IRQ_LAT_END perf_name, perf_unit, BOUND
  IRQ_LAT_CHECK_ONE loop, loop_end, 3, 4
  CHECK_EQ s11, 0, 5
  ld t1, 0(s0)
  CHECK_REG t1, s3, 6
  ld t1, 8(s0)
  CHECK_REG t1, s4, 7
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  IRQ_LAT_HANDLER lat_trap, IRQ_AT
