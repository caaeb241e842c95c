/* mret and sret: the privilege they return to and their mstatus updates, checked after each
 * return (the scoreboard also compares the privilege of every retired instruction):
 * - mret with MPP = M, S, U: privilege = MPP, MIE = MPIE, MPIE = 1, MPP = U; MPRV kept when
 *   MPP was M and cleared otherwise;
 * - sret from S with SPP = S and U, and from M: privilege = SPP, SIE = SPIE, SPIE = 1,
 *   SPP = U, MPRV cleared;
 * - MPRV set with MPP = U and S: loads and stores in M mode (PMP entry 0 is open to every
 *   mode), a trap taken in M with MPRV set (MPRV is kept, MPP becomes M). */
#include "wk_test.h"

#define ST_SIE (1 << 1)
#define ST_MIE (1 << 3)
#define ST_SPIE (1 << 5)
#define ST_MPIE (1 << 7)
#define ST_SPP (1 << 8)
#define ST_MPP (3 << 11)
#define ST_MPP_S (1 << 11)
#define ST_MPRV (1 << 17)

/* Fails with code unless (mstatus & mask) == value. Uses t0, t6. */
.macro CHECK_MST mask, value, code
  csrr t0, mstatus
  li t6, \mask
  and t0, t0, t6
  CHECK_EQ t0, \value, \code
.endm

/* Likewise for sstatus. */
.macro CHECK_SST mask, value, code
  csrr t0, sstatus
  li t6, \mask
  and t0, t0, t6
  CHECK_EQ t0, \value, \code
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

  .data
  .align 4
buf:
  .dword 0x1122334455667788, 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  csrw mie, zero
  /* mret with MPP = M, MPIE = 0: stays in M, MIE = 0, MPIE = 1, MPP = U. */
  li t0, ST_MIE | ST_MPIE | ST_MPP
  csrc mstatus, t0
  li t0, ST_MPP
  csrs mstatus, t0
  la t0, 1f
  csrw mepc, t0
  mret
1:
  CHECK_MST ST_MIE | ST_MPIE | ST_MPP, ST_MPIE, 1
  /* mret with MPP = M, MPIE = 1: MIE = 1 (no interrupt is enabled in mie). */
  li t0, ST_MPP
  csrs mstatus, t0
  la t0, 2f
  csrw mepc, t0
  mret
2:
  CHECK_MST ST_MIE | ST_MPIE | ST_MPP, ST_MIE | ST_MPIE, 2
  csrci mstatus, ST_MIE
  /* MPRV with MPP = M is kept by an mret to M. */
  li t0, ST_MPRV | ST_MPP
  csrs mstatus, t0
  la t0, 3f
  csrw mepc, t0
  mret
3:
  CHECK_MST ST_MPRV | ST_MPP, ST_MPRV, 3
  /* MPRV with MPP = U: loads and stores in M mode use U-mode permissions (entry 0 allows
     them); a trap in M keeps MPRV and sets MPP to M. */
  la s0, buf
  ld t1, 0(s0)
  CHECK_EQ t1, 0x1122334455667788, 4
  li t2, 0x5566
  sd t2, 8(s0)
  lhu t1, 8(s0)
  CHECK_EQ t1, 0x5566, 5
  EXPECT_TRAP CAUSE_ECALL_M, 6f, 0
6:
  ecall
  CHECK_TRAPPED 6
  CHECK_MST ST_MPRV, ST_MPRV, 7
  /* MPRV with MPP = S, then mret to S clears MPRV. */
  li t0, ST_MPP
  csrc mstatus, t0
  li t0, ST_MPRV | ST_MPP_S | ST_MPIE
  csrs mstatus, t0
  ld t1, 0(s0)
  CHECK_EQ t1, 0x1122334455667788, 8
  la t0, smode1
  csrw mepc, t0
  mret
smode1:
  /* In S: sstatus readable, mstatus not (the handler checks the trap). */
  csrr t1, sstatus
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 9f, 0
9:
  csrr t1, mscratch
  CHECK_TRAPPED 9
  TO_M CAUSE_ECALL_S, mmode1, 10
mmode1:
  CHECK_MST ST_MPRV, 0, 11
  /* mret with MPP = U and MPRV set: U mode, MPRV cleared, MPP = U. */
  li t0, ST_MPP
  csrc mstatus, t0
  li t0, ST_MPRV
  csrs mstatus, t0
  la t0, umode1
  csrw mepc, t0
  mret
umode1:
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 12f, 0
12:
  csrr t1, sscratch
  CHECK_TRAPPED 12
  TO_M CAUSE_ECALL_U, mmode2, 13
mmode2:
  CHECK_MST ST_MPRV | ST_MPP, 0, 14

  /* sret from M with SPP = S, SPIE = 1, SIE = 0, MPRV set: S mode, SIE = 1, SPIE = 1,
     SPP = U, MPRV cleared. */
  li t0, ST_SIE
  csrc mstatus, t0
  li t0, ST_SPP | ST_SPIE | ST_MPRV | ST_MPP
  csrs mstatus, t0
  la t0, smode2
  csrw sepc, t0
  sret
smode2:
  CHECK_SST ST_SIE | ST_SPIE | ST_SPP, ST_SIE | ST_SPIE, 20
  /* sret from S with SPP = S, SPIE = 0: stays in S, SIE = 0, SPIE = 1. */
  li t0, ST_SPIE
  csrc sstatus, t0
  li t0, ST_SPP
  csrs sstatus, t0
  la t0, smode3
  csrw sepc, t0
  sret
smode3:
  CHECK_SST ST_SIE | ST_SPIE | ST_SPP, ST_SPIE, 21
  csrr t1, sscratch
  /* sret from S with SPP = U: U mode. */
  li t0, ST_SPP
  csrc sstatus, t0
  la t0, umode2
  csrw sepc, t0
  sret
umode2:
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 22f, 0
22:
  csrr t1, sstatus
  CHECK_TRAPPED 22
  TO_M CAUSE_ECALL_U, mmode3, 23
mmode3:
  CHECK_MST ST_MPRV | ST_SPP | ST_SPIE, ST_SPIE, 24
  /* A trap to S from U sets SPP = U, SPIE = SIE, SIE = 0; from S, SPP = S. */
  li t0, 1 << CAUSE_ECALL_U | 1 << CAUSE_BREAKPOINT
  csrw medeleg, t0
  li t0, ST_SIE
  csrs mstatus, t0
  ENTER_PRIV 0, umode3
umode3:
  EXPECT_TRAP CAUSE_ECALL_U, 30f, smode4
  EXPECT_PRIV 1
30:
  ecall
  li a0, 30
  j wk_fail
smode4:
  /* The S handler returned with sret after setting SPP = S: SIE = SPIE (1 from before). */
  csrr t1, scause
  CHECK_EQ t1, CAUSE_ECALL_U, 31
  CHECK_SST ST_SIE | ST_SPIE | ST_SPP, ST_SIE | ST_SPIE, 32
  csrci sstatus, ST_SIE
  EXPECT_TRAP CAUSE_BREAKPOINT, 33f, 0
33:
  ebreak
  CHECK_TRAPPED 33
  CHECK_SST ST_SIE | ST_SPIE | ST_SPP, ST_SPIE, 34
  TO_M CAUSE_ECALL_S, mmode4, 35
mmode4:
  csrw medeleg, zero
  CHECK_MST ST_MPP, 0, 36
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
