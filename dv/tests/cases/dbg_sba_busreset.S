/* Debugger: a system bus access lost with a reset of the core and the AXI side together. The
 * first pass (the testbench device's DBG_REQS reads 0: no debugger sequence asked for yet)
 * asks for the sequence and waits in wfi (no interrupt enabled), so nothing of the hart's own
 * is on AXI; the debugger reads dbg_sba_busreset_table or writes dbg_sba_busreset_buf by
 * system bus and the testbench resets the core and the AXI side together after that access's
 * address handshake (+bus_reset_sba_r, +bus_reset_sba_w). The second pass, from the reset
 * vector, finds the request counted (no reset clears DBG_REQS; the AXI reset clears SCRATCH
 * and the memory agent reloads the image), waits for the sequence, which checks the lost
 * access's end and later accesses, and passes. dbg_sba_busreset_buf lies outside the image
 * and the hart never touches it. */
#include "wk_test.h"
#include "wk_dbg.h"

  .globl dbg_sba_busreset_buf
  .equ dbg_sba_busreset_buf, 0x80400000

  .section .rodata
  .balign 16
  .globl dbg_sba_busreset_table
dbg_sba_busreset_table:
  .dword 0x1032547698badcfe
  .dword 0x5e3779b97f4a7c15

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_DBG_REQS(t6)
  bnez t0, pass2
  csrw mie, zero
  DBG_REQUEST SEQ_SBA_BUSRESET, 0
1:
  wfi
  j 1b
pass2:
  DBG_WAIT 1
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
