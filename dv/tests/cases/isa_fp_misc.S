/* F and D non-arithmetic ops against Spike: conversions between integers (w, wu, l, lu) and
 * both formats in every rounding mode, fcvt.s.d and fcvt.d.s, feq, flt, fle, fmin, fmax,
 * fsgnj, fsgnjn, fsgnjx, fclass and the moves, on the hard-operand tables; NaN-boxing (an
 * improperly boxed binary32 operand reads as the canonical NaN, flw and fmv.w.x box,
 * fmv.x.w does not check the box); FP loads and stores of both sizes, with the compressed
 * forms c.fld, c.fsd, c.fldsp and c.fsdsp. The flags of every op are read and cleared. */
#include "wk_test.h"

.macro FL insn:vararg
  \insn
  fsflags t0, zero
.endm

/* Ops on ft1, ft2 in format f, integer results in a4. */
.macro PAIR f
  FL feq.\f a4, ft1, ft2
  FL flt.\f a4, ft1, ft2
  FL fle.\f a4, ft1, ft2
  FL fmin.\f ft4, ft1, ft2
  FL fmax.\f ft4, ft1, ft2
  FL fsgnj.\f ft4, ft1, ft2
  FL fsgnjn.\f ft4, ft1, ft2
  FL fsgnjx.\f ft4, ft1, ft2
  FL fclass.\f a4, ft1
  FL fcvt.w.\f a4, ft1
  FL fcvt.wu.\f a4, ft1
  FL fcvt.l.\f a4, ft1
  FL fcvt.lu.\f a4, ft1
  FL fcvt.w.\f a4, ft1, rtz
  FL fcvt.wu.\f a4, ft1, rup
  FL fcvt.l.\f a4, ft1, rdn
  FL fcvt.lu.\f a4, ft1, rmm
  FL fcvt.w.\f a4, ft1, rne
.endm

/* Integer a5 to both formats. */
.macro FROM_INT
  FL fcvt.d.w ft4, a5
  FL fcvt.d.wu ft4, a5
  FL fcvt.d.l ft4, a5
  FL fcvt.d.lu ft4, a5
  FL fcvt.s.w ft4, a5
  FL fcvt.s.wu ft4, a5
  FL fcvt.s.l ft4, a5
  FL fcvt.s.lu ft4, a5
  FL fcvt.s.l ft4, a5, rtz
  FL fcvt.s.lu ft4, a5, rup
  FL fcvt.d.l ft4, a5, rdn
  FL fcvt.d.lu ft4, a5, rmm
.endm

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  li t0, 0x2000
  csrs mstatus, t0
  fsflags zero

  li s6, 0
.Lmode:
  fsrm s6
  li s2, 0
.Li:
  li s3, 0
.Lk:
  /* j = (i + 3k + 1) mod 16 */
  slli t1, s3, 1
  add t1, t1, s3
  add t1, t1, s2
  addi t1, t1, 1
  andi t1, t1, 15
  slli t3, s2, 3
  slli t1, t1, 3
  la s4, dtab
  add a1, s4, t3
  add a2, s4, t1
  fld ft1, 0(a1)
  fld ft2, 0(a2)
  PAIR d
  FL fcvt.s.d ft4, ft1
  FL fcvt.s.d ft4, ft1, rtz
  la s5, stab
  add a1, s5, t3
  add a2, s5, t1
  flw ft1, 0(a1)
  flw ft2, 0(a2)
  PAIR s
  FL fcvt.d.s ft4, ft1
  la s4, itab
  add a1, s4, t3
  ld a5, 0(a1)
  FROM_INT
  addi s3, s3, 1
  li t4, 3
  blt s3, t4, .Lk
  addi s2, s2, 1
  li t4, 16
  blt s2, t4, .Li
  addi s6, s6, 1
  li t4, 5
  blt s6, t4, .Lmode
  fsrm zero

  /* NaN-boxing: an improperly boxed binary32 value is the canonical NaN for arithmetic,
     sign injection and class; fmv.x.w reads the low word as it is. */
  li a5, 0x000000003f800000
  fmv.d.x ft1, a5
  li a5, 0xffffffff40000000
  fmv.d.x ft2, a5
  FL fadd.s ft4, ft1, ft2
  fmv.x.d a4, ft4
  CHECK_EQ a4, 0xffffffff7fc00000, 1
  FL fsgnj.s ft4, ft2, ft1
  FL fsgnjn.s ft4, ft2, ft1
  FL fclass.s a4, ft1
  CHECK_EQ a4, 0x200, 2
  FL fmin.s ft4, ft1, ft2
  fmv.x.d a4, ft4
  CHECK_EQ a4, 0xffffffff40000000, 3
  FL feq.s a4, ft1, ft1
  fmv.x.w a4, ft1
  CHECK_EQ a4, 0x3f800000, 4
  FL fcvt.d.s ft4, ft1
  FL fmv.w.x ft4, a5
  fmv.x.d a4, ft4
  CHECK_EQ a4, 0xffffffff40000000, 5
  FL fcvt.w.s a4, ft1
  FL fmax.d ft4, ft1, ft2

  /* Loads and stores of both sizes; flw boxes, fsw stores the low word. */
  la a1, buf
  li a5, 0x123456789abcdef0
  sd a5, 0(a1)
  flw ft5, 0(a1)
  fmv.x.d a4, ft5
  CHECK_EQ a4, 0xffffffff9abcdef0, 6
  flw ft6, 4(a1)
  fld ft7, 0(a1)
  fsw ft7, 8(a1)
  fsd ft6, 16(a1)
  fsw ft6, 28(a1)
  ld a4, 8(a1)
  ld a4, 16(a1)
  ld a4, 24(a1)
  fld ft8, 16(a1)
  fmv.x.d a4, ft8
  CHECK_EQ a4, 0xffffffff12345678, 7
  /* A store of an FP value right after the op that writes it, and a load feeding an op. */
  fadd.d ft9, ft7, ft7
  fsd ft9, 32(a1)
  fld ft10, 32(a1)
  fmul.d ft11, ft10, ft7
  fsd ft11, 40(a1)
  ld a4, 40(a1)
  fsflags t0, zero

  /* Compressed FP loads and stores (registers f8 to f15 and sp-relative). */
  mv s1, a1
  c.fld fs0, 0(s1)
  c.fsd fs0, 48(s1)
  c.fld fs1, 48(s1)
  fmv.x.d a4, fs1
  CHECK_EQ a4, 0x123456789abcdef0, 8
  fsd fs1, 8(sp)
  c.fldsp fa0, 8(sp)
  c.fsdsp fa0, 16(sp)
  ld a4, 16(sp)
  CHECK_EQ a4, 0x123456789abcdef0, 9

  ld ra, 0(sp)
  addi sp, sp, 32
  li a0, 0
  ret

  .data
  .balign 8
dtab:
  .dword 0x0000000000000000, 0x8000000000000000, 0x3ff0000000000000, 0xbff8000000000000
  .dword 0x000fffffffffffff, 0x41dfffffffe00000, 0x7fefffffffffffff, 0x7ff0000000000000
  .dword 0xfff0000000000000, 0x7ff8000000000000, 0x7ff4000000000000, 0xc1e0000000100000
  .dword 0x43e0000000000000, 0x3fe8000000000000, 0xc3e0000000000000, 0x41efffffffffffff
stab:
  .dword 0xffffffff00000000, 0xffffffff80000000, 0xffffffff3f800000, 0xffffffffbfc00000
  .dword 0xffffffff007fffff, 0xffffffff4f000000, 0xffffffff7f7fffff, 0xffffffff7f800000
  .dword 0xffffffffff800000, 0xffffffff7fc00000, 0xffffffff7fa00000, 0xffffffffcf000001
  .dword 0xffffffff5f000000, 0xffffffff3f400000, 0xffffffffdf000000, 0xffffffffbf000000
itab:
  .dword 0, 1, -1, 0x7fffffff, 0x80000000, 0x7fffffffffffffff, 0x8000000000000000
  .dword 0xffffffffffffffff, 12345678901, -3, 0x0000000100000001, 0x20000001
  .dword 0x00ffffffffffffff, 0x8000000000000001, 0x1fffffffffffff, -16777217
buf:
  .zero 64
