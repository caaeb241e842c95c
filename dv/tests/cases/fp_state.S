/* mstatus.FS and the FP CSRs against Spike, with the traps the handler checks:
 * - FS Off: FP loads, stores, ops, moves, the compressed FP loads and stores and the FP CSRs
 *   raise illegal instruction (xtval the encoding);
 * - FS transitions: Initial stays Initial across an op that writes no FP register and raises
 *   no flag (fmv.x.d, feq of numbers, fsd); an FP register write (op, load, move), a flag
 *   and a write of fflags, frm or fcsr set Dirty (and SD), from Initial and from Clean; the
 *   sstatus view;
 * - frm holding a reserved mode makes every op with a dynamic rounding mode illegal, ops with
 *   a static mode or without a rounding mode stay legal; reserved static modes are illegal;
 * - fcsr, frm and fflags read and write each other's fields; flags accrue across ops;
 * - a context switch of the 32 FP registers and fcsr through memory, with a trap on an FP op
 *   under FS Off in the middle (lazy FP enable). */
#include "wk_test.h"

#define FS_MASK 0x6000
#define FS_INIT 0x2000
#define FS_CLEAN 0x4000
#define FS_DIRTY 0x6000

/* An instruction (32-bit) that must raise illegal instruction. */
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

/* A 16-bit encoding that must raise illegal instruction (xtval zero-extended). */
.macro ILL16 enc, code
  li s1, \enc
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, .Lc\@, 0
  EXPECT_TVAL s1
.Lc\@:
  .half \enc
  CHECK_TRAPPED \code
.endm

/* A 32-bit encoding that must raise illegal instruction. */
.macro ILL32 enc, code
  li s1, \enc
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, .Ld\@, 0
  EXPECT_TVAL s1
.Ld\@:
  .word \enc
  CHECK_TRAPPED \code
.endm

/* Sets FS to the given field value. */
.macro SET_FS val
  li t0, FS_MASK
  csrc mstatus, t0
  li t0, \val
  csrs mstatus, t0
.endm

/* Fails with code unless FS reads val. */
.macro CHECK_FS val, code
  csrr t1, mstatus
  li t0, FS_MASK
  and t1, t1, t0
  CHECK_EQ t1, \val, \code
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la s7, fpbuf

  /* ---- FS Off (reset value) */
  CHECK_FS 0, 1
  ILLOP 2, fadd.d ft0, ft1, ft2
  ILLOP 3, fld ft0, 0(s7)
  ILLOP 4, fsw ft0, 0(s7)
  ILLOP 5, fmv.x.d a0, ft0
  ILLOP 6, fmv.w.x ft0, a0
  ILLOP 7, frflags a0
  ILLOP 8, fsrm a0
  ILLOP 9, csrr a0, fcsr
  ILLOP 10, fcvt.d.l ft0, a0
  ILLOP 11, fmadd.s ft0, ft1, ft2, ft3
  ILLOP 12, fsqrt.d ft0, ft1
  ILL16 0x2000, 13        /* c.fld fs0, 0(s0) */
  ILL16 0xA002, 14        /* c.fsdsp ft0, 0(sp) */
  CHECK_FS 0, 15

  /* ---- Initial: no FP write and no flag keeps it */
  SET_FS FS_INIT
  CHECK_FS FS_INIT, 16
  fmv.d.x ft0, zero         /* registers are unknown after reset: write before reading */
  SET_FS FS_INIT
  fmv.x.d a0, ft0
  CHECK_FS FS_INIT, 17
  fsd ft0, 0(s7)
  CHECK_FS FS_INIT, 18
  frflags a0
  CHECK_FS FS_INIT, 19
  /* Op writing an FP register: Dirty, SD set in mstatus and sstatus */
  li a0, 0x3ff0000000000000
  fmv.d.x ft1, a0
  CHECK_FS FS_DIRTY, 20
  csrr t1, mstatus
  srli t1, t1, 63
  CHECK_EQ t1, 1, 21
  csrr t1, sstatus
  srli t1, t1, 63
  CHECK_EQ t1, 1, 22

  /* ---- Clean, then each kind of Dirty update */
  SET_FS FS_CLEAN
  csrr t1, sstatus
  feq.d a0, ft1, ft1
  CHECK_FS FS_CLEAN, 23
  fsd ft1, 8(s7)
  CHECK_FS FS_CLEAN, 24
  fld ft2, 8(s7)
  CHECK_FS FS_DIRTY, 25
  SET_FS FS_CLEAN
  li a0, 0x7ff4000000000000
  fmv.d.x ft3, a0
  SET_FS FS_CLEAN
  feq.d a0, ft3, ft1        /* signaling NaN: NV, no FP register write */
  CHECK_FS FS_DIRTY, 26
  frflags a0
  CHECK_EQ a0, 0x10, 27
  SET_FS FS_CLEAN
  csrr a0, fflags
  CHECK_FS FS_CLEAN, 28
  csrwi fflags, 0
  CHECK_FS FS_DIRTY, 29
  SET_FS FS_CLEAN
  csrwi frm, 2
  CHECK_FS FS_DIRTY, 30
  SET_FS FS_CLEAN
  csrw fcsr, zero
  CHECK_FS FS_DIRTY, 31
  SET_FS FS_CLEAN
  fmv.x.w a0, ft1
  CHECK_FS FS_CLEAN, 32
  fcvt.l.d a0, ft1
  CHECK_FS FS_CLEAN, 33
  fcvt.s.d ft4, ft1
  CHECK_FS FS_DIRTY, 34
  SET_FS FS_INIT
  fadd.d ft4, ft1, ft3      /* from Initial */
  CHECK_FS FS_DIRTY, 35

  /* ---- fcsr, frm and fflags views; flags accrue */
  li a0, 0xff
  csrw fcsr, a0
  frrm a1
  CHECK_EQ a1, 7, 36
  frflags a1
  CHECK_EQ a1, 0x1f, 37
  csrwi fflags, 0
  csrr a1, fcsr
  CHECK_EQ a1, 0xe0, 38
  fsrmi 0
  li a0, 0x3ff0000000000000
  fmv.d.x ft1, a0
  li a0, 0x4008000000000000
  fmv.d.x ft2, a0
  fdiv.d ft4, ft1, ft2      /* NX */
  fmv.d.x ft5, zero
  fdiv.d ft4, ft1, ft5      /* DZ */
  frflags a1
  CHECK_EQ a1, 0x09, 39
  li a0, 0x7fefffffffffffff
  fmv.d.x ft6, a0
  fmul.d ft4, ft6, ft6      /* OF, NX */
  frflags a1
  CHECK_EQ a1, 0x0d, 40
  csrr a1, fcsr
  CHECK_EQ a1, 0x0d, 41

  /* ---- A reserved frm: dynamic-mode ops illegal, others legal */
  fsrmi 5
  ILLOP 42, fadd.d ft4, ft1, ft2
  ILLOP 43, fmadd.s ft4, ft1, ft2, ft3
  ILL32 0x4200f253, 44      /* fcvt.d.s ft4, ft1, dyn */
  ILLOP 45, fcvt.w.d a0, ft1
  ILL32 0xd2057253, 46      /* fcvt.d.w ft4, a0, dyn */
  ILLOP 47, fdiv.d ft4, ft1, ft2
  ILLOP 48, fsqrt.s ft4, ft1
  fadd.d ft4, ft1, ft2, rtz
  fsgnj.d ft4, ft1, ft2
  fmin.d ft4, ft1, ft2
  feq.d a0, ft1, ft2
  fmv.x.d a0, ft4
  fclass.d a0, ft4
  fsrmi 7
  ILLOP 49, fmul.d ft4, ft1, ft2
  fsrmi 6
  ILLOP 50, fsub.s ft4, ft1, ft2
  fsrmi 0
  ILL32 0x0220d253, 51      /* fadd.d ft4, ft1, ft2 with rm = 5 */
  ILL32 0x0220e253, 52      /* rm = 6 */
  fadd.d ft4, ft1, ft2

  /* ---- Context switch of the FP registers through memory, with a trap in the middle */
  la a1, fpinit
  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fld f\r, \r*8(a1)
  .endr
  fsrmi 3
  csrwi fflags, 0x5
  call save_fp
  /* Another context: clobber every register and fcsr */
  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fcvt.d.w f\r, zero
  .endr
  csrw fcsr, zero
  /* The switch leaves FS Off: the next FP op traps, the handler resumes after it */
  SET_FS 0
  ILLOP 53, fadd.d ft0, ft1, ft2
  SET_FS FS_CLEAN
  call restore_fp
  CHECK_FS FS_DIRTY, 54
  csrr a1, fcsr
  CHECK_EQ a1, 0x65, 55
  /* Every register holds its saved value again */
  la a1, fpinit
  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fmv.x.d t1, f\r
  ld t2, \r*8(a1)
  li a0, 60+\r
  beq t1, t2, 1f
  j wk_fail
1:
  .endr

  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

save_fp:
  la a1, fpsave
  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fsd f\r, \r*8(a1)
  .endr
  frcsr t1
  sd t1, 256(a1)
  ret

restore_fp:
  la a1, fpsave
  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fld f\r, \r*8(a1)
  .endr
  ld t1, 256(a1)
  fscsr t1
  ret

  .data
  .balign 8
fpbuf:
  .zero 16
fpinit:
  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  .dword 0x4000000000000000 + \r * 0x0001234500000001
  .endr
fpsave:
  .zero 264
