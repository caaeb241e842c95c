/* Interrupt latency in a console-style loop of device stores: the machine external line rises
 * IRQ_AT core cycles into a loop of one device byte store (to the testbench device's WCOUNT
 * register, which counts the writes it receives), addi and bnez, and stays high until the
 * handler lowers it. A device store is performed at the ROB head; the interrupt must come
 * before one that has not started or after one that has, never between its performance and
 * its commit, so that every store of the loop is performed exactly once.
 *
 * Bound: BOUND core cycles from the line's rise to the handler's first instruction (its
 * mcycle read): the line's synchronizer and the interrupt register (about four cycles), at
 * most one device store already started at the head (one AXI write to the device, about 40 to
 * 120 core cycles with the seed's clock ratio and latencies), the trap and its flush (two
 * cycles), the handler's fetch, which misses in the I-cache (one AXI read), and the time the
 * IRQ_SET store takes to reach the device after the first mcycle read (one AXI write), which
 * the figure includes. Held off until the loop ends, the interrupt would come about 6,500
 * cycles after the line rose.
 *
 * Also checked: WCOUNT grew by exactly N_ITER (no store lost, none performed twice), one
 * interrupt, taken inside the loop (mepc one of its three instructions). */
#include "wk_test.h"

#define N_ITER 250
#define IRQ_AT 200
#define BOUND 400

  .data
  .balign 8
  IRQ_LAT_DATA

  .section .rodata
perf_name:
  .string "irq_dev_loop_latency"
perf_unit:
  .string "cycles"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  IRQ_LAT_VECTOR lat_trap
  li s0, WK_TBDEV_BASE
  ld s3, WK_TBDEV_WCOUNT(s0)
  li s11, N_ITER
  IRQ_LAT_RAISE IRQ_AT
loop:
  sb s11, WK_TBDEV_WCOUNT(s0)
  addi s11, s11, -1
  bnez s11, loop
loop_end:
  IRQ_LAT_END perf_name, perf_unit, BOUND
  /* Every store of the loop performed once. */
  li s0, WK_TBDEV_BASE
  ld t1, WK_TBDEV_WCOUNT(s0)
  sub t1, t1, s3
  CHECK_EQ t1, N_ITER, 3
  IRQ_LAT_CHECK_ONE loop, loop_end, 4, 5
  CHECK_EQ s11, 0, 6
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  IRQ_LAT_HANDLER lat_trap, IRQ_AT
