/* Debugger: a system bus read across a reset of the core alone. The first pass marks the
 * testbench device's SCRATCH register, asks for the sequence and waits in wfi (no interrupt
 * enabled), so nothing of the hart's own is on AXI; the debugger reads dbg_sba_table by
 * system bus and the testbench resets the core alone on that read's R beat
 * (+core_reset_sba_r). The second pass, from the reset vector, finds the mark, waits for the
 * sequence (which checks the read's end, its data and later accesses) and passes.
 * dbg_sba_buf lies outside the image and the hart never touches it. */
#include "wk_test.h"
#include "wk_dbg.h"

#define MARK 0x5EED0000B0B0B0B0

  .globl dbg_sba_buf
  .equ dbg_sba_buf, 0x80400000

  .section .rodata
  .balign 16
  .globl dbg_sba_table
dbg_sba_table:
  .dword 0x8877665544332211
  .dword 0x0123456789abcdef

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
  csrw mie, zero
  DBG_REQUEST SEQ_SBA_RESET, 0
1:
  wfi
  j 1b
pass2:
  DBG_WAIT 1
  li t6, WK_TBDEV_BASE
  sd zero, WK_TBDEV_SCRATCH(t6)
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
