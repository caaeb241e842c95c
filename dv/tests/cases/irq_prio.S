/* Interrupt priority, delegation and global enables. All six interrupts are made pending at
 * once: the machine external, software and timer lines and the supervisor external line
 * through the testbench device, SSIP and STIP (and later SEIP) as software bits in mip. The
 * program's own M-mode and S-mode handlers record each interrupt (code, privilege before the
 * trap, vector slot, handler mode) and disable it in mie/sie, so the next one is taken on
 * return; the recorded sequence is compared with the order of the privileged
 * specification (MEI, MSI, MTI, SEI, SSI, STI):
 * 1. M mode, nothing delegated: all six to M in priority order.
 * 2. SEI, SSI and STI delegated: none is taken in M, even with sstatus.SIE set; in S with
 *    mstatus.MIE clear the M-level ones are taken first (to M), the S-level ones wait for
 *    sstatus.SIE and then go to S in priority order.
 * 3. U mode: M-level to M, then S-level to S, with both global enables clear.
 * 4. Vectored mtvec and stvec: each interrupt enters at BASE + 4 * code, an ecall at BASE.
 * The M-mode handler takes an ecall as a return to M mode after it, with mstatus.MIE clear. */
#include "wk_test.h"

#define ALL_LINES (WK_IRQ_M_EXT | WK_IRQ_S_EXT | WK_IRQ_M_TIMER | WK_IRQ_M_SOFT)
#define ALL_IE 0xAAA
#define S_IE 0x222
#define DIRECT 0xFF
/* Record: code, privilege before the trap, vector slot, 1 for the S-mode handler. */
#define REC(code, priv, slot, s) ((code) | ((priv) << 8) | ((slot) << 16) | ((s) << 24))

/* Waits until the device reports the lines in mask high, then lets the synchronizers
 * settle. Uses t0, t1, t6. */
.macro WAIT_LEVEL mask, code
  li t1, 100000
.Lwl\@:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_IRQ_LEVEL(t6)
  andi t0, t0, \mask
  li t6, \mask
  beq t0, t6, .Lwl_done\@
  addi t1, t1, -1
  bnez t1, .Lwl\@
  li a0, \code
  j wk_fail
.Lwl_done\@:
  SPIN 50
.endm

/* Waits until the device reports the lines in mask low. Uses t0, t6. */
.macro WAIT_LOW mask
.Lwlo\@:
  li t6, WK_TBDEV_BASE
  ld t0, WK_TBDEV_IRQ_LEVEL(t6)
  andi t0, t0, \mask
  bnez t0, .Lwlo\@
.endm

/* A loop of n iterations. Uses t1. */
.macro SPIN n
  li t1, \n
.Lspin\@:
  addi t1, t1, -1
  bnez t1, .Lspin\@
.endm

/* Fails with code unless count interrupts have been recorded. Uses t0, t1. */
.macro CHECK_COUNT count, code
  la t0, rec_n
  ld t0, 0(t0)
  li t1, \count
  beq t0, t1, .Lcc\@
  li a0, \code
  j wk_fail
.Lcc\@:
.endm

/* Handler for mode x (m or s), ret mret or sret: a direct entry, a vector table of 12
 * slots and the common part. The stubs save t0 in xscratch and t1 in the save area and
 * pass the slot in t1. */
.macro PRIO_HANDLER x, ret, ppshift, ppmask, smode
  .balign 4
p\x\()_entry:
  csrw \x\()scratch, t0
  la t0, p\x\()_save
  sd t1, 0(t0)
  li t1, DIRECT
  j p\x\()_common
  .balign 64
p\x\()_vtab:
  .option push
  .option norvc
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  j p\x\()_vstub_\k
  .endr
  .option pop
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
p\x\()_vstub_\k:
  csrw \x\()scratch, t0
  la t0, p\x\()_save
  sd t1, 0(t0)
  li t1, \k
  j p\x\()_common
  .endr
p\x\()_common:
  sd t2, 8(t0)
  sd t3, 16(t0)
  sd a1, 24(t0)
  csrr t2, \x\()cause
  bgez t2, p\x\()_exc
  andi t2, t2, 63
  /* Disable this interrupt so that the next one is taken on return. */
  li a1, 1
  sll a1, a1, t2
  csrc \x\()ie, a1
  csrr t3, \x\()status
  srli t3, t3, \ppshift
  andi t3, t3, \ppmask
  slli t3, t3, 8
  or t2, t2, t3
  slli t1, t1, 16
  or t2, t2, t1
  li t3, \smode << 24
  or t2, t2, t3
  la t3, rec_n
  ld a1, 0(t3)
  addi t1, a1, 1
  sd t1, 0(t3)
  la t3, rec_buf
  slli a1, a1, 3
  add t3, t3, a1
  sd t2, 0(t3)
  j p\x\()_ret
p\x\()_exc:
  .ifc \x, m
  /* ecall from any mode returns to M after the ecall. */
  li t3, CAUSE_ECALL_U
  beq t2, t3, p\x\()_ecall
  li t3, CAUSE_ECALL_S
  beq t2, t3, p\x\()_ecall
  li t3, CAUSE_ECALL_M
  beq t2, t3, p\x\()_ecall
  .endif
  andi a0, t2, 0xFF
  addi a0, a0, FAIL_UNEXPECTED_TRAP
  j wk_fail
p\x\()_ecall:
  .ifc \x, m
  csrr t3, mepc
  addi t3, t3, 4
  csrw mepc, t3
  li t3, 0x1800
  csrs mstatus, t3
  /* MIE stays clear after the return. */
  li t3, 0x80
  csrc mstatus, t3
  .endif
p\x\()_ret:
  ld t1, 0(t0)
  ld t2, 8(t0)
  ld t3, 16(t0)
  ld a1, 24(t0)
  csrr t0, \x\()scratch
  \ret
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  csrw mie, zero
  csrw mideleg, zero
  csrw medeleg, zero
  la t0, pm_entry
  csrw mtvec, t0
  la t0, ps_entry
  csrw stvec, t0
  /* Every source pending: the four lines, SSIP and STIP. */
  li t0, 0
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, ALL_LINES
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
  WAIT_LEVEL ALL_LINES, 1
  li t0, (1 << IRQ_SSI) | (1 << IRQ_STI)
  csrs mip, t0

  /* 1. M mode, nothing delegated: MIE enables all six in priority order. */
  li t0, ALL_IE
  csrw mie, t0
  CHECK_COUNT 0, 2
  csrsi mstatus, 8
  SPIN 20
  csrci mstatus, 8
  CHECK_COUNT 6, 3

  /* 2. Delegate SEI, SSI, STI. In M they are never taken, with SIE and MIE set. */
  li t0, S_IE
  csrw mideleg, t0
  csrsi mstatus, 2
  csrsi mstatus, 8
  li t0, S_IE
  csrw mie, t0
  SPIN 50
  CHECK_COUNT 6, 4
  csrci mstatus, 8
  csrci mstatus, 2
  /* In S with SIE clear: the M-level ones go to M although MIE is clear; the S-level
     ones wait. */
  li t0, ALL_IE
  csrw mie, t0
  ENTER_PRIV 1, smode1
smode1:
  SPIN 50
  CHECK_COUNT 9, 5
  csrsi sstatus, 2
  SPIN 20
  csrci sstatus, 2
  CHECK_COUNT 12, 6
  ecall

  /* 3. U mode, both global enables clear: M-level to M first, then S-level to S. */
  li t0, ALL_IE
  csrw mie, t0
  ENTER_PRIV 0, umode1
umode1:
  SPIN 50
  CHECK_COUNT 18, 7
  ecall

  /* 4. Vectored. SEI now from the software SEIP bit: the line is lowered. */
  li t0, WK_IRQ_S_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_CLR, t0
  WAIT_LOW WK_IRQ_S_EXT
  SPIN 50
  li t0, 1 << IRQ_SEI
  csrs mip, t0
  csrw mideleg, zero
  la t0, pm_vtab
  ori t0, t0, 1
  csrw mtvec, t0
  la t0, ps_vtab
  ori t0, t0, 1
  csrw stvec, t0
  li t0, ALL_IE
  csrw mie, t0
  csrsi mstatus, 8
  SPIN 20
  csrci mstatus, 8
  CHECK_COUNT 24, 8
  /* Delegated, taken in U through the vectored stvec; the ecall back enters mtvec BASE. */
  li t0, S_IE
  csrw mideleg, t0
  csrw mie, t0
  ENTER_PRIV 0, umode2
umode2:
  SPIN 50
  CHECK_COUNT 27, 9
  ecall

  /* Clean up: every source low, the handlers of the start-up code back. */
  csrw mie, zero
  csrw mideleg, zero
  li t0, (1 << IRQ_SSI) | (1 << IRQ_STI) | (1 << IRQ_SEI)
  csrc mip, t0
  li t0, ALL_LINES
  TBDEV_WRITE WK_TBDEV_IRQ_CLR, t0
  WAIT_LOW ALL_LINES
  la t0, wk_mtrap_entry
  csrw mtvec, t0
  la t0, wk_strap_entry
  csrw stvec, t0

  /* The recorded sequence. */
  la s0, rec_buf
  la s1, rec_exp
  li s2, 0
  li s3, 27
1:
  ld t0, 0(s0)
  ld t1, 0(s1)
  beq t0, t1, 2f
  addi a0, s2, 0x100
  j wk_fail
2:
  addi s0, s0, 8
  addi s1, s1, 8
  addi s2, s2, 1
  blt s2, s3, 1b
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  PRIO_HANDLER m, mret, 11, 3, 0
  PRIO_HANDLER s, sret, 8, 1, 1

  .section .rodata
  .align 3
rec_exp:
  /* 1 */
  .dword REC(IRQ_MEI, 3, DIRECT, 0), REC(IRQ_MSI, 3, DIRECT, 0), REC(IRQ_MTI, 3, DIRECT, 0)
  .dword REC(IRQ_SEI, 3, DIRECT, 0), REC(IRQ_SSI, 3, DIRECT, 0), REC(IRQ_STI, 3, DIRECT, 0)
  /* 2 */
  .dword REC(IRQ_MEI, 1, DIRECT, 0), REC(IRQ_MSI, 1, DIRECT, 0), REC(IRQ_MTI, 1, DIRECT, 0)
  .dword REC(IRQ_SEI, 1, DIRECT, 1), REC(IRQ_SSI, 1, DIRECT, 1), REC(IRQ_STI, 1, DIRECT, 1)
  /* 3 */
  .dword REC(IRQ_MEI, 0, DIRECT, 0), REC(IRQ_MSI, 0, DIRECT, 0), REC(IRQ_MTI, 0, DIRECT, 0)
  .dword REC(IRQ_SEI, 0, DIRECT, 1), REC(IRQ_SSI, 0, DIRECT, 1), REC(IRQ_STI, 0, DIRECT, 1)
  /* 4 */
  .dword REC(IRQ_MEI, 3, IRQ_MEI, 0), REC(IRQ_MSI, 3, IRQ_MSI, 0), REC(IRQ_MTI, 3, IRQ_MTI, 0)
  .dword REC(IRQ_SEI, 3, IRQ_SEI, 0), REC(IRQ_SSI, 3, IRQ_SSI, 0), REC(IRQ_STI, 3, IRQ_STI, 0)
  .dword REC(IRQ_SEI, 0, IRQ_SEI, 1), REC(IRQ_SSI, 0, IRQ_SSI, 1), REC(IRQ_STI, 0, IRQ_STI, 1)

  .data
  .align 3
rec_n:
  .dword 0
rec_buf:
  .zero 8 * 32
pm_save:
  .zero 32
ps_save:
  .zero 32
