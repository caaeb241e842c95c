/* Start-up code of every test program: clears the integer registers (the core leaves
 * reset with unknown register values), installs the self-checking M-mode and S-mode trap
 * handlers, opens PMP entry 0 over the whole address space for S and U mode, sets the
 * stack, clears .bss and calls main. main returns 0 to pass or a fail code.
 *
 * The trap handlers compare the trap with the expectation block wk_exp (armed by the
 * EXPECT_* macros of wk_test.h): cause, optionally the trapping PC and xtval; then they
 * resume at the armed PC (or the instruction after the trapping one) in the armed
 * privilege. An interrupt writes the armed mask to the device IRQ_CLR register and waits
 * until the lines read low; with no mask it clears the cause's bit in xip (software
 * interrupts). A consumed expectation is replaced by the queued next one (EXP_NEXT_*). Any
 * other trap fails the test with FAIL_UNEXPECTED_TRAP+cause.
 */
#include "wk_test.h"

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  la t0, wk_mtrap_entry
  csrw mtvec, t0
  la t0, wk_strap_entry
  csrw stvec, t0
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  la sp, _stack_top
  la t0, _bss_start
  la t1, _bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  la t0, wk_exp
  li t1, EXP_NONE
  sd t1, EXP_CAUSE(t0)
  sd t1, EXP_NEXT_CAUSE(t0)
  call main
  bnez a0, wk_fail
  .globl wk_pass
wk_pass:
  li a0, 1
  j wk_exit
  .globl wk_fail
wk_fail:
  bnez a0, 1f
  li a0, 0xFFF
1:
  slli a0, a0, 1
  ori a0, a0, 1
wk_exit:
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

/* Trap handler body for mode x (m or s): ret is mret or sret. */
.macro WK_TRAP_HANDLER x, ret
  .align 2
  .globl wk_\x\()trap_entry
wk_\x\()trap_entry:
  csrw \x\()scratch, t0
  la t0, wk_trap_save_\x
  sd t1, 0(t0)
  sd t2, 8(t0)
  sd t3, 16(t0)
  sd a0, 24(t0)
  la t3, wk_exp
  csrr t1, \x\()cause
  ld t2, EXP_CAUSE(t3)
  bne t1, t2, .Lunexpected_\x
  ld t2, EXP_EPC(t3)
  li a0, EXP_ANY
  beq t2, a0, .Lepc_ok_\x
  csrr a0, \x\()epc
  bne a0, t2, .Lbad_epc_\x
.Lepc_ok_\x:
  ld a0, EXP_TVAL_CHECK(t3)
  beqz a0, .Ltval_ok_\x
  ld t2, EXP_TVAL(t3)
  csrr a0, \x\()tval
  bne a0, t2, .Lbad_tval_\x
.Ltval_ok_\x:
  ld a0, EXP_COUNT(t3)
  addi a0, a0, 1
  sd a0, EXP_COUNT(t3)
  ld a0, EXP_NEXT_CAUSE(t3)
  sd a0, EXP_CAUSE(t3)
  li a0, EXP_NONE
  sd a0, EXP_NEXT_CAUSE(t3)
  bltz t1, .Lirq_\x
  ld t2, EXP_RESUME(t3)
  bnez t2, .Lset_pc_\x
  csrr t2, \x\()epc
  lhu a0, 0(t2)
  andi a0, a0, 3
  addi t2, t2, 2
  li t1, 3
  bne a0, t1, .Lset_pc_\x
  addi t2, t2, 2
.Lset_pc_\x:
  csrw \x\()epc, t2
  ld t2, EXP_PRIV(t3)
  bltz t2, .Lreturn_\x
  .ifc \x, m
  li a0, 0x1800
  csrc mstatus, a0
  slli t2, t2, 11
  csrs mstatus, t2
  .else
  li a0, 0x100
  csrc sstatus, a0
  slli t2, t2, 8
  csrs sstatus, t2
  .endif
  j .Lreturn_\x
.Lirq_\x:
  ld t2, EXP_IRQ_CLR(t3)
  ld a0, EXP_NEXT_CLR(t3)
  sd a0, EXP_IRQ_CLR(t3)
  bnez t2, .Lirq_line_\x
  andi t2, t1, 63
  li a0, 1
  sll a0, a0, t2
  csrc \x\()ip, a0
  j .Lreturn_\x
.Lirq_line_\x:
  li a0, WK_TBDEV_BASE
  sd t2, WK_TBDEV_IRQ_CLR(a0)
.Lirq_wait_\x:
  ld t1, WK_TBDEV_IRQ_LEVEL(a0)
  and t1, t1, t2
  bnez t1, .Lirq_wait_\x
.Lreturn_\x:
  la t0, wk_trap_save_\x
  ld t1, 0(t0)
  ld t2, 8(t0)
  ld t3, 16(t0)
  ld a0, 24(t0)
  csrr t0, \x\()scratch
  \ret
.Lunexpected_\x:
  andi a0, t1, 0xFF
  addi a0, a0, FAIL_UNEXPECTED_TRAP
  j .Lfail_\x
.Lbad_epc_\x:
  li a0, FAIL_TRAP_EPC
  j .Lfail_\x
.Lbad_tval_\x:
  li a0, FAIL_TRAP_TVAL
.Lfail_\x:
  /* The exit store to tohost works from S and U mode as well: PMP entry 0 is open. */
  j wk_fail
.endm

  .text
  WK_TRAP_HANDLER m, mret
  WK_TRAP_HANDLER s, sret

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  .data
  .align 4
  .globl wk_exp
wk_exp:
  .dword EXP_NONE
  .dword 0
  .dword 0
  .dword 0
  .dword 0
  .dword -1
  .dword 0
  .dword 0
  .dword EXP_NONE
  .dword 0
wk_trap_save_m:
  .dword 0, 0, 0, 0
wk_trap_save_s:
  .dword 0, 0, 0, 0
