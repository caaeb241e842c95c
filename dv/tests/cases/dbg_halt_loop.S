/* Debugger: a halt request while the hart runs a loop of two stores, addi and bnez, in which
 * the op at the ROB head is a store in most cycles. The first request only starts the
 * debugger; the second writes dmcontrol.haltreq while the loop runs, and the sequence judges
 * the core cycles from the request to the debug-mode entry against its bound (a few tens of
 * cycles; dv/tests/dbg/seq/wk_dbg_seq_halt_loop.svh gives it and why), compares dcsr, dpc
 * and the loop count with Spike and resumes. The loop is long enough (about 40,000 cycles)
 * that the request, one DMI write after the program asks for it, lands inside it; the
 * program then checks that the loop ran to its end with every store done. */
#include "wk_test.h"
#include "wk_dbg.h"

#define N_ITER 3000

  .data
  .balign 64
buf:
  .zero 64

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  DBG_RUN SEQ_HALT_LOOP, 0, 1
  la s0, buf
  li t3, 0x0123456789ABCDEF
  li t4, 0x7EDCBA9876543210
  li s11, N_ITER
  DBG_REQUEST SEQ_HALT_LOOP, 1
loop:
  sd t3, 0(s0)
  sd t4, 8(s0)
  addi s11, s11, -1
  bnez s11, loop
  DBG_WAIT 2
  CHECK_EQ s11, 0, 1
  ld t1, 0(s0)
  CHECK_REG t1, t3, 2
  ld t1, 8(s0)
  CHECK_REG t1, t4, 3
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
