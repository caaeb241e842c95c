/* Indirect target predictor: an interpreter-style loop. One dispatch jalr jumps to one of 8
 * handlers, chosen by a 16-byte "bytecode" that repeats: 0 1 2 3 4 5 6 7 7 5 3 1 6 4 2 0.
 * The BTB entry of the dispatch block holds one target, so predicting the last target gets
 * nearly every dispatch wrong; the next handler follows from the last two handlers (their
 * branches back to the dispatch are in the path history), which a target predictor indexed
 * by PC and path history learns.
 *
 * Each handler adds its number to a checksum, counts down and branches back to the
 * dispatch; the count reaching zero ends the loop (one mispredicted exit per run). After
 * WARM dispatches of training, the program counts the branch mispredicts (mhpmcounter3,
 * EVT_BR_MISPREDICT) and indirect overrides (mhpmcounter4) of ITER dispatches, with the
 * indirect target predictor enabled and then disabled (wkctrl bit 4), and prints the
 * dispatches predicted correctly per 1000 (every mispredict of the window is charged to
 * the dispatch) with the target of 900; built for edge-application (WK_JUDGE) it fails
 * below 900 with the predictor enabled, built for sensor-gateway it only prints. The
 * disabled run is printed, not judged. */
#include "wk_test.h"

#define WARM 256
#define ITER 512
#define TARGET 900
#define SEQ_SUM 56
#define EVT_BR_MISPREDICT 7
#define EVT_INDIRECT_OVERRIDE 13
#define CSR_WKCTRL 0x7C0
#define WKCTRL_ITTAGE 16
#define FAIL_CHECKSUM 0x30
#define FAIL_ACCURACY 0x31

  .section .rodata
  .align 3
handler_table:
  .dword handler_0, handler_1, handler_2, handler_3
  .dword handler_4, handler_5, handler_6, handler_7
bytecode:
  .byte 0, 1, 2, 3, 4, 5, 6, 7, 7, 5, 3, 1, 6, 4, 2, 0
name_on:
  .string "indirect_correct_per_1000_on"
name_off:
  .string "indirect_correct_per_1000_off"
name_misp:
  .string "indirect_mispredicts_on"
name_ovr:
  .string "indirect_overrides_on"
unit_x1000:
  .string "x1000"
unit_misp:
  .string "mispredicts"
unit_ovr:
  .string "overrides"

  .text
  .globl main
main:
  addi sp, sp, -48
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  sd s2, 24(sp)
  li t0, EVT_BR_MISPREDICT
  csrw mhpmevent3, t0
  li t0, EVT_INDIRECT_OVERRIDE
  csrw mhpmevent4, t0
  call measure
  mv s0, a0
  mv s2, a1
  li t0, WKCTRL_ITTAGE
  csrc CSR_WKCTRL, t0
  call measure
  mv s1, a0
  li t0, WKCTRL_ITTAGE
  csrs CSR_WKCTRL, t0
  la a0, name_misp
  mv a1, s0
  la a2, unit_misp
  li a3, 0
  call wk_report
  la a0, name_ovr
  mv a1, s2
  la a2, unit_ovr
  li a3, 0
  call wk_report
  /* Correct per 1000: (ITER - mispredicts) * 1000 / ITER, 0 when mispredicts >= ITER. */
  mv a0, s1
  call per_1000
  mv a1, a0
  la a0, name_off
  la a2, unit_x1000
  li a3, 0
  call wk_report
  mv a0, s0
  call per_1000
  mv s1, a0
  mv a1, a0
  la a0, name_on
  la a2, unit_x1000
  li a3, TARGET
  call wk_report
#ifdef WK_JUDGE
  li t0, TARGET
  bgeu s1, t0, 1f
  li a0, FAIL_ACCURACY
  j wk_fail
1:
#endif
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  ld s2, 24(sp)
  addi sp, sp, 48
  li a0, 0
  ret

per_1000:
  li t0, ITER
  bltu a0, t0, 1f
  li a0, 0
  ret
1:
  sub a0, t0, a0
  li t1, 1000
  mul a0, a0, t1
  divu a0, a0, t0
  ret

/* measure: WARM dispatches, then ITER counted; returns the mispredicts of the counted
   dispatches in a0 and the indirect overrides in a1; checks both checksums. */
measure:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li a0, WARM
  call interp
  li t0, (WARM / 16) * SEQ_SUM
  bne a0, t0, 2f
  csrr s0, mhpmcounter3
  csrr s1, mhpmcounter4
  li a0, ITER
  call interp
  csrr t0, mhpmcounter3
  csrr t1, mhpmcounter4
  li t2, (ITER / 16) * SEQ_SUM
  bne a0, t2, 2f
  sub a0, t0, s0
  sub a1, t1, s1
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  ret
2:
  li a0, FAIL_CHECKSUM
  j wk_fail

  .section .text.wk_interp, "ax", @progbits
  .option push
  .option norvc
  .option norelax

/* interp(a0 dispatches, a multiple of 16): returns the checksum. a1 bytecode pointer,
   a2 bytecode index, a3 table, a4 count, a5 checksum, a6 handler address. */
interp:
  la a1, bytecode
  li a2, 0
  la a3, handler_table
  mv a4, a0
  li a5, 0
  .balign 32
interp_dispatch:
  add t0, a1, a2
  lbu t0, 0(t0)
  addi a2, a2, 1
  andi a2, a2, 15
  slli t0, t0, 3
  add t0, t0, a3
  ld a6, 0(t0)
  /* The dispatch: a6 (x16) is not a link register, so this jalr is an indirect jump (with
     x1 or x5 as its source it would be a return, predicted by the return stack). */
  jr a6
interp_done:
  mv a0, a5
  ret

.macro HANDLER k
  .balign 32
handler_\k:
  addi a5, a5, \k
  addi a4, a4, -1
  bnez a4, interp_dispatch
  j interp_done
.endm

  HANDLER 0
  HANDLER 1
  HANDLER 2
  HANDLER 3
  HANDLER 4
  HANDLER 5
  HANDLER 6
  HANDLER 7
  .option pop
