/* Virtual-memory controls without translation in use (satp is Bare whenever S or U mode
 * runs): satp WARL (Bare and Sv39 are kept with their ASID and PPN, a reserved MODE leaves
 * the register unchanged), the page-fault bits of medeleg, sfence.vma legal in M and in S,
 * mstatus.TVM, SUM and MXR writable and SUM and MXR visible in sstatus; with TVM set,
 * sfence.vma and every satp access in S
 * raise illegal instruction (xtval the encoding); in U, sfence.vma and satp are illegal
 * whatever TVM says, also delegated to S through medeleg. */
#include "wk_test.h"

#define ST_SUM (1 << 18)
#define ST_MXR (1 << 19)
#define ST_TVM (1 << 20)
#define SATP_SV39 (8 << 60)

/* An instruction (32-bit) that must raise illegal instruction in the current mode. */
.macro ILLOP code, insn:vararg
  la s1, .Lo\@
  lwu s1, 0(s1)
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, .Lo\@, 0
  EXPECT_TVAL s1
  .balign 4
.Lo\@:
  \insn
  CHECK_TRAPPED \code
.endm

/* ecall (cause: from S or U) back to M mode, resuming at label. */
.macro TO_M cause, label, code
  EXPECT_TRAP \cause, .Le\@, \label
  EXPECT_PRIV 3
.Le\@:
  ecall
  li a0, \code
  j wk_fail
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* satp: Sv39 with ASID and PPN is kept. */
  li t0, SATP_SV39 | (0xBEEF << 44) | 0x12345
  csrw satp, t0
  csrr t1, satp
  CHECK_REG t1, t0, 1
  /* MODE 1 is reserved on RV64: the write is ignored. (Sv48 and Sv57 are not implemented
     either; standalone Spike offers them, so they are not written here.) */
  li t2, (1 << 60) | 0x777
  csrw satp, t2
  csrr t1, satp
  CHECK_REG t1, t0, 3
  /* Bare with an ASID and PPN. */
  li t0, (0x5 << 44) | 0x9
  csrw satp, t0
  csrr t1, satp
  CHECK_REG t1, t0, 4
  csrw satp, zero
  /* medeleg: the page-fault causes can be delegated, bit 0 (instruction address
     misaligned) and bit 11 (ecall from M) cannot. */
  li t0, -1
  csrw medeleg, t0
  csrr t1, medeleg
  CHECK_EQ t1, 0xCB3FE, 50
  csrw medeleg, zero
  /* sfence.vma in M. */
  sfence.vma
  sfence.vma a0, a1
  /* TVM, SUM, MXR: written through mstatus, SUM and MXR visible and writable in sstatus. */
  li t0, ST_TVM | ST_SUM | ST_MXR
  csrs mstatus, t0
  csrr t1, mstatus
  and t1, t1, t0
  CHECK_REG t1, t0, 5
  csrr t1, sstatus
  and t1, t1, t0
  li t2, ST_SUM | ST_MXR
  CHECK_REG t1, t2, 6
  csrc sstatus, t2
  csrr t1, mstatus
  and t1, t1, t0
  CHECK_EQ t1, ST_TVM, 7

  /* S mode with TVM: sfence.vma and satp are illegal. */
  ENTER_PRIV 1, smode1
smode1:
  ILLOP 10, sfence.vma
  ILLOP 11, sfence.vma a0, zero
  ILLOP 12, csrr a0, satp
  ILLOP 13, csrw satp, a0
  ILLOP 14, csrrs a0, satp, zero
  ILLOP 15, csrrwi a0, satp, 0
  TO_M CAUSE_ECALL_S, mmode1, 16
mmode1:
  /* S mode without TVM: both legal. */
  li t0, ST_TVM
  csrc mstatus, t0
  ENTER_PRIV 1, smode2
smode2:
  sfence.vma
  sfence.vma a0, a1
  csrr a1, satp
  CHECK_EQ a1, 0, 20
  csrw satp, zero
  csrrs a1, satp, zero
  CHECK_EQ a1, 0, 21
  TO_M CAUSE_ECALL_S, mmode2, 22
mmode2:
  /* U mode: sfence.vma and satp are illegal with TVM clear and set; to M, then delegated
     to S. */
  ENTER_PRIV 0, umode1
umode1:
  ILLOP 30, sfence.vma
  ILLOP 31, csrr a0, satp
  TO_M CAUSE_ECALL_U, mmode3, 32
mmode3:
  li t0, ST_TVM
  csrs mstatus, t0
  li t0, 1 << CAUSE_ILLEGAL_INSN
  csrw medeleg, t0
  ENTER_PRIV 0, umode2
umode2:
  ILLOP 40, sfence.vma
  ILLOP 41, csrw satp, zero
  TO_M CAUSE_ECALL_U, mmode4, 42
mmode4:
  csrr t1, scause
  CHECK_EQ t1, CAUSE_ILLEGAL_INSN, 43
  csrw medeleg, zero
  li t0, ST_TVM
  csrc mstatus, t0
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
