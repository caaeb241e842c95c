/* A reset of the core alone under traffic (+core_reset_at): the first pass marks the
 * testbench device's SCRATCH register, which the core's reset does not clear, and streams
 * loads and stores over a 64 KiB buffer (D-cache misses, write-backs and I-cache fills on AXI)
 * until the testbench resets the core. The buffer lies outside the image (the start-up code
 * would take long to clear it in .bss, and the reset must come after the mark); unwritten
 * memory reads zero, in Spike as in the memory agent. The second pass, from the reset
 * vector, finds the mark and streams over the buffer again: it loads only words that neither
 * pass stores (they read zero in Spike's fresh image and in memory) and reads back only what
 * it stored itself, so its results do not depend on how much of the first pass reached
 * memory. It passes with the sum of its read-backs. */
#include "wk_test.h"

#define MARK 0x5EED0000C0C0C0C0
#define BUF_BYTES 65536

  .equ traffic_buf, 0x80400000

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_SCRATCH(t6)
  li t1, MARK
  beq t0, t1, pass2
  sd t1, WK_TBDEV_SCRATCH(t6)
  /* First pass: traffic until the reset. */
  li s3, traffic_buf
  LINE_TRAFFIC_FOREVER s3, BUF_BYTES
pass2:
  sd zero, WK_TBDEV_SCRATCH(t6)
  /* Second pass: store a value per line at offset 48 (after a load of offset 0), then read
   * the stored values back and sum them. */
  li t0, traffic_buf
  li t1, BUF_BYTES
  add t1, t0, t1
  li t3, 0x1357
3:
  ld t2, 0(t0)
  add t2, t2, t3
  sd t2, 48(t0)
  addi t3, t3, 3
  addi t0, t0, 64
  bltu t0, t1, 3b
  li t0, traffic_buf
  li s3, 0
4:
  ld t2, 48(t0)
  add s3, s3, t2
  addi t0, t0, 64
  bltu t0, t1, 4b
  /* 1024 lines: sum of 0x1357 + 3 i for i < 1024 */
  li t4, (1024 * 0x1357 + 3 * 1023 * 1024 / 2)
  beq s3, t4, 5f
  li a0, 1
  j wk_fail
5:
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
