/* Load and store traps beyond the M-mode cases of trap_sync, each checked by the handler
 * (cause, xepc, xtval the address):
 * - atomics: LR and SC misaligned (load and store/AMO address misaligned), AMOs and LR to
 *   the SLVERR and DECERR windows and AMOs and SC to device space (store/AMO access fault
 *   for AMO and SC, load access fault for LR), and a misaligned AMO to an error window
 *   (misaligned is reported);
 * - from U mode, not delegated (to M) and delegated through medeleg (to S): misaligned
 *   loads and stores, load and store access faults, an AMO access fault;
 * - from S mode, delegated: the same causes stay in S; in M mode they go to M. */
#include "wk_test.h"

/* insn reg, 0(addr) must trap with cause and xtval = addr. Uses s1. */
.macro MEMTRAP insn, cause, addr, code
  li s1, \addr
  EXPECT_TRAP \cause, .Lm\@, 0
  EXPECT_TVAL s1
.Lm\@:
  \insn t2, 0(s1)
  CHECK_TRAPPED \code
.endm

/* The same with an address in buf (base s0 plus off). Uses s1. */
.macro BUFTRAP insn, cause, off, code
  addi s1, s0, \off
  EXPECT_TRAP \cause, .Lb\@, 0
  EXPECT_TVAL s1
.Lb\@:
  \insn t2, 0(s1)
  CHECK_TRAPPED \code
.endm

/* An AMO-form instruction (rd, rs2, (rs1)) that must trap. Uses s1. */
.macro AMOTRAP insn, cause, addr, code
  li s1, \addr
  EXPECT_TRAP \cause, .La\@, 0
  EXPECT_TVAL s1
.La\@:
  \insn t2, t3, (s1)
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

/* The memory trap causes raised from the current mode. */
.macro MEM_CAUSES base
  BUFTRAP lw, CAUSE_MISALIGNED_LOAD, 2, \base + 0
  BUFTRAP ld, CAUSE_MISALIGNED_LOAD, 4, \base + 1
  BUFTRAP sh, CAUSE_MISALIGNED_STORE, 1, \base + 2
  BUFTRAP sd, CAUSE_MISALIGNED_STORE, 6, \base + 3
  MEMTRAP ld, CAUSE_LOAD_ACCESS, WK_SLVERR_BASE + 0x2000, \base + 4
  MEMTRAP lbu, CAUSE_LOAD_ACCESS, WK_DECERR_BASE + 0x2001, \base + 5
  MEMTRAP sw, CAUSE_STORE_ACCESS, WK_SLVERR_BASE + 0x3000, \base + 6
  MEMTRAP sb, CAUSE_STORE_ACCESS, WK_DEV_DECERR_BASE + 0x7, \base + 7
  AMOTRAP amoadd.w, CAUSE_STORE_ACCESS, WK_DECERR_BASE + 0x3000, \base + 8
.endm

  .data
  .align 4
buf:
  .zero 32

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la s0, buf
  li t3, 1
  /* Atomics. */
  addi s1, s0, 4
  EXPECT_TRAP CAUSE_MISALIGNED_LOAD, 1f, 0
  EXPECT_TVAL s1
1:
  lr.d t2, (s1)
  CHECK_TRAPPED 1
  addi s1, s0, 2
  EXPECT_TRAP CAUSE_MISALIGNED_STORE, 2f, 0
  EXPECT_TVAL s1
2:
  sc.w t2, t3, (s1)
  CHECK_TRAPPED 2
  AMOTRAP amoswap.d, CAUSE_STORE_ACCESS, WK_SLVERR_BASE + 0x100, 3
  AMOTRAP amoor.w, CAUSE_STORE_ACCESS, WK_DECERR_BASE + 0x104, 4
  AMOTRAP amomaxu.d, CAUSE_STORE_ACCESS, WK_DEV_DECERR_BASE + 0x200, 5
  /* SC to device space (the DECERR range outside main memory): access fault by the PMA.
     (An SC without a reservation inside main memory fails without an access, so the
     error windows there do not fault it.) */
  AMOTRAP sc.d, CAUSE_STORE_ACCESS, WK_DEV_DECERR_BASE + 0x300, 6
  AMOTRAP amoadd.d, CAUSE_MISALIGNED_STORE, WK_SLVERR_BASE + 0x404, 7
  li s1, WK_DECERR_BASE + 0x500
  EXPECT_TRAP CAUSE_LOAD_ACCESS, 8f, 0
  EXPECT_TVAL s1
8:
  lr.w t2, (s1)
  CHECK_TRAPPED 8
  /* The atomics still work on memory after the faults. */
  li t0, 40
  sd t0, 0(s0)
  li t1, 2
  amoadd.d t2, t1, (s0)
  CHECK_EQ t2, 40, 9
  lr.d t2, (s0)
  sc.d t4, t1, (s0)
  CHECK_EQ t4, 0, 10
  ld t2, 0(s0)
  CHECK_EQ t2, 2, 11
  li t3, 1

  /* M mode. */
  MEM_CAUSES 20
  /* U mode, not delegated. */
  ENTER_PRIV 0, umode1
umode1:
  MEM_CAUSES 40
  TO_M CAUSE_ECALL_U, mmode1, 59
mmode1:
  /* Delegated to S. */
  li t0, (1 << CAUSE_MISALIGNED_LOAD) | (1 << CAUSE_LOAD_ACCESS) \
         | (1 << CAUSE_MISALIGNED_STORE) | (1 << CAUSE_STORE_ACCESS)
  csrw medeleg, t0
  ENTER_PRIV 0, umode2
umode2:
  MEM_CAUSES 60
  TO_M CAUSE_ECALL_U, mmode2, 79
mmode2:
  ENTER_PRIV 1, smode1
smode1:
  MEM_CAUSES 80
  csrr t1, scause
  CHECK_EQ t1, CAUSE_STORE_ACCESS, 99
  TO_M CAUSE_ECALL_S, mmode3, 100
mmode3:
  /* In M mode the delegated causes go to M. */
  MEM_CAUSES 110
  csrr t1, mcause
  CHECK_EQ t1, CAUSE_STORE_ACCESS, 130
  csrw medeleg, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
