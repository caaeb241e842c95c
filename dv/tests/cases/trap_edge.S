/* Access faults at the edges of the address space, each checked by the handler (cause,
 * xepc, xtval):
 * - a 32-bit instruction whose lower half is the last parcel of main memory and whose upper
 *   half lies in the SLVERR window: instruction access fault with xepc the instruction and
 *   xtval the address of the upper half;
 * - loads, stores and a fetch at addresses past the 56-bit physical address space in Bare
 *   mode (bits above bit 55 set, the low bits those of main memory): access faults, not an
 *   access to main memory. */
#include "wk_test.h"

#define LAST_PARCEL (WK_SLVERR_BASE - 2)
#define HIGH_MEM 0x0100000080000000

/* insn reg, 0(addr) must trap with cause and xtval = addr. Uses s1. */
.macro MEMTRAP insn, cause, addr, code
  li s1, \addr
  EXPECT_TRAP \cause, .Lm\@, 0
  EXPECT_TVAL s1
.Lm\@:
  \insn t2, 0(s1)
  CHECK_TRAPPED \code
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* Loads and stores past the physical address space. */
  MEMTRAP ld, CAUSE_LOAD_ACCESS, HIGH_MEM, 1
  MEMTRAP lw, CAUSE_LOAD_ACCESS, 0x8000000080000100, 2
  MEMTRAP sd, CAUSE_STORE_ACCESS, HIGH_MEM + 0x40, 3
  /* A fetch past the physical address space. */
  li s1, HIGH_MEM + 0x80
  EXPECT_TRAP CAUSE_FETCH_ACCESS, main, 4f
  la t6, wk_exp
  sd s1, EXP_EPC(t6)
  EXPECT_TVAL s1
  jalr ra, 0(s1)
4:
  CHECK_TRAPPED 4
  /* A 32-bit instruction straddling the end of main memory: the lower half (of
     "addi x0, x0, 0") is the last parcel before the SLVERR window. */
  li s5, LAST_PARCEL
  li t0, 0x0013
  sh t0, 0(s5)
  fence.i
  li s1, WK_SLVERR_BASE
  EXPECT_TRAP CAUSE_FETCH_ACCESS, main, 5f
  la t6, wk_exp
  sd s5, EXP_EPC(t6)
  EXPECT_TVAL s1
  jalr ra, 0(s5)
5:
  CHECK_TRAPPED 5
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
