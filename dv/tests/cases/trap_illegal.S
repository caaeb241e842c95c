/* Illegal instruction and breakpoint traps, each checked by the handler (cause, xepc and
 * xtval: the encoding, 16-bit ones zero-extended, or the PC for a breakpoint):
 * - reserved and unimplemented encodings: 32-bit opcodes and functions that no enabled
 *   extension defines, F and D instructions and the FP CSR with mstatus.FS Off (its reset
 *   value), reserved RVC encodings and the compressed FP loads and stores under FS Off;
 * - the privilege rules of the system instructions: mret outside M; sret in U and in S with
 *   mstatus.TSR; wfi in U whatever TW says and in S with mstatus.TW; sfence.vma in U; and the
 *   same instructions where they are legal (wfi in M with TW, sret in M with TSR, wfi in S
 *   with TW clear); the TVM rules are in trap_tvm;
 * - ebreak and c.ebreak in M, S and U;
 * - illegal instruction and breakpoint delegated to S through medeleg, from U and S. */
#include "wk_test.h"

#define ST_TW (1 << 21)
#define ST_TSR (1 << 22)

/* A 32-bit encoding that must raise illegal instruction with xtval = the encoding. */
.macro ILL32 enc, code
  li s1, \enc
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, .Li\@, 0
  EXPECT_TVAL s1
.Li\@:
  .word \enc
  CHECK_TRAPPED \code
.endm

/* A 16-bit encoding, likewise. */
.macro ILL16 enc, code
  li s1, \enc
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, .Lh\@, 0
  EXPECT_TVAL s1
.Lh\@:
  .half \enc
  CHECK_TRAPPED \code
.endm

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

/* ebreak (32-bit) and c.ebreak: breakpoint with xtval = the PC. */
.macro BRK code
  la s1, .Lb\@
  EXPECT_TRAP CAUSE_BREAKPOINT, .Lb\@, 0
  EXPECT_TVAL s1
.Lb\@:
  .option push
  .option norvc
  ebreak
  .option pop
  CHECK_TRAPPED \code
.endm

.macro CBRK code
  la s1, .Lc\@
  EXPECT_TRAP CAUSE_BREAKPOINT, .Lc\@, 0
  EXPECT_TVAL s1
.Lc\@:
  c.ebreak
  CHECK_TRAPPED \code
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* Reserved and unimplemented 32-bit encodings. */
  ILL32 0x20000033, 1    /* OP, funct7 0x10 (no Zba) */
  ILL32 0x0200109B, 2    /* slliw with shamt[5] set */
  ILL32 0x0000200F, 3    /* MISC-MEM funct3 2 (no Zicbom) */
  ILL32 0x2800302F, 4    /* AMO funct5 00101 (no Zacas) */
  ILL32 0x00004073, 5    /* SYSTEM funct3 4 */
  ILL32 0x00200073, 6    /* uret */
  ILL32 0x7B200073, 7    /* dret outside debug mode */
  ILL32 0x000000F3, 8    /* ecall with rd = 1 */
  ILL32 0x0000005B, 9    /* custom-2 */
  /* F and D with mstatus.FS Off. */
  ILL32 0x00012007, 10   /* flw ft0, 0(sp) */
  ILL32 0x02007053, 11   /* fadd.d ft0, ft0, ft0 */
  ILL32 0xE2000553, 12   /* fmv.x.d a0, ft0 */
  ILL32 0x00302573, 13   /* csrr a0, fcsr */
  ILL32 0x00101073, 14   /* fsflags zero */
  /* Reserved RVC encodings and the compressed FP loads and stores. */
  ILL16 0x0004, 20       /* c.addi4spn with a zero immediate */
  ILL16 0x6101, 21       /* c.addi16sp with a zero immediate */
  ILL16 0x6081, 22       /* c.lui with a zero immediate */
  ILL16 0x4002, 23       /* c.lwsp with rd = 0 */
  ILL16 0x6002, 24       /* c.ldsp with rd = 0 */
  ILL16 0x8002, 25       /* c.jr with rs1 = 0 */
  ILL16 0x2001, 26       /* c.addiw with rd = 0 */
  ILL16 0x2000, 27       /* c.fld */
  ILL16 0xA002, 28       /* c.fsdsp */
  /* Breakpoints in M mode. */
  BRK 30
  CBRK 31

  /* M mode: wfi with TW set is legal; it completes with an interrupt pending in mip & mie
     (SSIP, with mstatus.MIE clear, so no trap). */
  li t0, 1 << IRQ_SSI
  csrw mie, t0
  csrs mip, t0
  li t0, ST_TW
  csrs mstatus, t0
  wfi
  csrc mstatus, t0
  li t0, 1 << IRQ_SSI
  csrc mip, t0
  csrw mie, zero
  /* sret in M with TSR set is legal: it enters S mode with TSR and TW set. */
  li t0, ST_TSR | ST_TW
  csrs mstatus, t0
  li t0, 0x100
  csrs mstatus, t0
  la t0, smode1
  csrw sepc, t0
  sret
  li a0, 32
  j wk_fail
smode1:
  ILLOP 40, sret
  ILLOP 41, mret
  ILLOP 42, wfi
  /* M-mode CSRs from S. */
  ILLOP 47, csrr a0, mstatus
  /* ebreak in S is not delegated: it goes to M, which resumes in S. */
  BRK 48
  CBRK 49
  EXPECT_TRAP CAUSE_ECALL_S, 50f, mmode1
  EXPECT_PRIV 3
50:
  ecall
  li a0, 50
  j wk_fail
mmode1:
  /* S mode with TSR and TW clear: wfi is legal. It completes with SSI pending and enabled
     in mie but delegated and masked by sstatus.SIE. */
  li t0, ST_TSR | ST_TW
  csrc mstatus, t0
  li t0, 1 << IRQ_SSI
  csrw mideleg, t0
  csrw mie, t0
  ENTER_PRIV 1, smode2
smode2:
  li t0, 1 << IRQ_SSI
  csrs sip, t0
  wfi
  csrc sip, t0
  EXPECT_TRAP CAUSE_ECALL_S, 52f, mmode2
  EXPECT_PRIV 3
52:
  ecall
  li a0, 52
  j wk_fail
mmode2:
  csrw mideleg, zero
  csrw mie, zero
  /* U mode: every system instruction but ecall and ebreak is illegal, wfi also with TW
     clear; S-mode CSRs too. Not delegated: the traps go to M, which resumes in U. */
  ENTER_PRIV 0, umode1
umode1:
  ILLOP 60, sret
  ILLOP 61, mret
  ILLOP 62, wfi
  ILLOP 63, sfence.vma
  ILLOP 64, csrr a0, sstatus
  ILLOP 65, csrw sscratch, a0
  BRK 66
  CBRK 67
  ILL32 0x00012007, 68
  ILL16 0x4002, 69
  EXPECT_TRAP CAUSE_ECALL_U, 70f, mmode3
  EXPECT_PRIV 3
70:
  ecall
  li a0, 70
  j wk_fail
mmode3:
  /* Delegated to S: illegal instruction and breakpoint from U and from S. */
  li t0, (1 << CAUSE_ILLEGAL_INSN) | (1 << CAUSE_BREAKPOINT)
  csrw medeleg, t0
  ENTER_PRIV 0, umode2
umode2:
  ILLOP 80, wfi
  ILLOP 81, mret
  ILL32 0x20000033, 82
  ILL16 0x6101, 83
  BRK 84
  CBRK 85
  /* Through ecall to M (not delegated), then to S. */
  EXPECT_TRAP CAUSE_ECALL_U, 86f, smode3
  EXPECT_PRIV 1
86:
  ecall
  li a0, 86
  j wk_fail
smode3:
  ILLOP 87, mret
  csrr t1, scause
  CHECK_EQ t1, CAUSE_ILLEGAL_INSN, 88
  csrr t1, stval
  CHECK_REG t1, s1, 89
  BRK 90
  csrr t1, scause
  CHECK_EQ t1, CAUSE_BREAKPOINT, 91
  ILLOP 92, csrr a0, mscratch
  EXPECT_TRAP CAUSE_ECALL_S, 93f, mmode4
  EXPECT_PRIV 3
93:
  ecall
  li a0, 93
  j wk_fail
mmode4:
  /* In M mode the delegated causes still go to M. */
  ILL32 0x20000033, 94
  BRK 95
  csrr t1, mcause
  CHECK_EQ t1, CAUSE_BREAKPOINT, 96
  csrw medeleg, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
