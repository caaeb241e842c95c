/* Debugger: system bus access asked for while the core is in Q_STOPPED. The hart waits in
 * wfi with no interrupt enabled; the debugger has the Q-Channel agent quiesce the core twice
 * and, in Q_STOPPED, asks for a system bus read of dbg_qch_sba_table and then a write of
 * dbg_qch_sba_buf. Each access waits for the exit, which QACTIVE asks for, and completes after
 * it. A halt request ends the wfi. The program checks the written doubleword and the two
 * acceptances. dbg_qch_sba_buf lies outside the image; the hart loads it only after the wfi,
 * which retires after both accesses completed. */
#include "wk_test.h"
#include "wk_dbg.h"

  .globl dbg_qch_sba_buf
  .equ dbg_qch_sba_buf, 0x80440000

  .section .rodata
  .balign 16
  .globl dbg_qch_sba_table
dbg_qch_sba_table:
  .dword 0x8899aabbccddeeff
  .dword 0x0011223344556677

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  csrw mie, zero
  csrci mstatus, 8
  DBG_REQUEST SEQ_QCH_SBA, 0
  wfi
  DBG_WAIT 1
  li t0, dbg_qch_sba_buf
  ld t1, 0(t0)
  li t2, 0x5A3C96F00FE17D2B
  beq t1, t2, 1f
  li a0, 1
  j wk_fail
1:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_QCOUNT(t6)
  li t1, 0xFFFFFFFF
  and t2, t0, t1
  li t3, 2
  beq t2, t3, 1f
  li a0, 2
  j wk_fail
1:
  srli t2, t0, 32
  beqz t2, 1f
  li a0, 3
  j wk_fail
1:
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
