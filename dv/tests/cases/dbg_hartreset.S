/* Debugger: a hart reset (dmcontrol.hartreset) without resethaltreq: the hart restarts at once. The reset comes while the hart streams loads and stores over a 64 KiB
 * buffer (D-cache misses and write-backs on AXI). The first pass marks the testbench
 * device's SCRATCH register, which the hart's reset does not clear; the second pass, from
 * the reset vector, finds the mark, waits for the sequence to finish and passes. */
#include "wk_test.h"
#include "wk_dbg.h"

#define MARK 0x5EED0000D0D0D0D0
#define BUF_BYTES 65536

  .bss
  .balign 64
traffic_buf:
  .space BUF_BYTES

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
  DBG_REQUEST SEQ_RESET, 0
  /* Traffic until the reset. */
  la s3, traffic_buf
  LINE_TRAFFIC_FOREVER s3, BUF_BYTES
pass2:
  DBG_WAIT 1
  li t6, WK_TBDEV_BASE
  sd zero, WK_TBDEV_SCRATCH(t6)
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
