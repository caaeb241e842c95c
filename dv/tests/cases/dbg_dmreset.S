/* Debugger: the Debug Module's reset (rst_dm_ni) while the hart is parked in the debug ROM.
 * The hart halts at an ebreak (dcsr.ebreakm); the debugger holds rst_dm_ni low for 20 core
 * cycles, activates the DM again, must see the hart halted, reads registers by abstract
 * commands (Spike's values), moves dpc past the ebreak and resumes: once with the pulse at a
 * time unrelated to the hart's window accesses, once during the entry's line read of the ROM. The
 * program then checks that its registers kept their values. */
#include "wk_test.h"
#include "wk_dbg.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  DBG_RUN SEQ_EBREAK_ON, 1, 1
  li s1, 0x5a5a0123456789ab
  li s2, 0x0fedcba987654321
  li a0, 0x1111222233334444
  DBG_REQUEST SEQ_DM_RESET, 0
  .option push
  .option norvc
  ebreak
  .option pop
  DBG_WAIT 2
  jal check_regs
  DBG_REQUEST SEQ_DM_RESET, 1
  .option push
  .option norvc
  ebreak
  .option pop
  DBG_WAIT 3
  jal check_regs
  DBG_RUN SEQ_EBREAK_ON, 0, 4
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* s1, s2 and a0 still hold the values set before the halts. */
check_regs:
  li t0, 0x5a5a0123456789ab
  bne s1, t0, 1f
  li t0, 0x0fedcba987654321
  bne s2, t0, 1f
  li t0, 0x1111222233334444
  bne a0, t0, 1f
  ret
1:
  li a0, 1
  j wk_fail
