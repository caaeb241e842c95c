/* F and D arithmetic against Spike: fadd, fsub, fmul, fmadd, fmsub, fnmadd, fnmsub, fdiv and
 * fsqrt in binary64 and binary32 on a table of hard operands (signed zeros, subnormals, the
 * largest finite value, infinities, quiet and signaling NaNs, values one ULP apart), for
 * operand triples drawn from the table, in each of the five rounding modes through frm (the
 * dynamic mode) and once with every static mode. After every op the flags are read and
 * cleared (fsflags), so each op's exception flags are compared. Then a block of independent
 * and of dependent fmadd.d at full issue rate, and the exact results of a few ops checked by
 * the program itself. */
#include "wk_test.h"

/* One op in the dynamic mode, then its flags into t0 (read and clear). */
.macro OP3 insn
  \insn ft4, ft1, ft2, ft3
  fsflags t0, zero
.endm
.macro OP2 insn
  \insn ft4, ft1, ft2
  fsflags t0, zero
.endm

/* All ops of one format on ft1, ft2, ft3. */
.macro ALL_OPS f
  OP2 fadd.\f
  OP2 fsub.\f
  OP2 fmul.\f
  OP3 fmadd.\f
  OP3 fmsub.\f
  OP3 fnmadd.\f
  OP3 fnmsub.\f
  OP2 fdiv.\f
  fsqrt.\f ft4, ft1
  fsflags t0, zero
  fsqrt.\f ft4, ft2
  fsflags t0, zero
.endm

/* Every static rounding mode of one op. */
.macro STATIC f, insn
  \insn\().\f ft4, ft1, ft2, rne
  \insn\().\f ft5, ft1, ft2, rtz
  \insn\().\f ft6, ft1, ft2, rdn
  \insn\().\f ft7, ft1, ft2, rup
  \insn\().\f ft8, ft1, ft2, rmm
  fsflags t0, zero
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* FS = Initial */
  li t0, 0x2000
  csrs mstatus, t0
  fsflags zero

  li s6, 0                  /* rounding mode */
.Lmode:
  fsrm s6
  li s2, 0                  /* i */
.Li:
  li s3, 0                  /* k */
.Lk:
  /* j = (i + 5k + 1) mod 16, c = (3i + k) mod 16 */
  slli t1, s3, 2
  add t1, t1, s3
  add t1, t1, s2
  addi t1, t1, 1
  andi t1, t1, 15
  slli t2, s2, 1
  add t2, t2, s2
  add t2, t2, s3
  andi t2, t2, 15
  slli t3, s2, 3
  slli t1, t1, 3
  slli t2, t2, 3
  la s4, dtab
  add a1, s4, t3
  add a2, s4, t1
  add a3, s4, t2
  fld ft1, 0(a1)
  fld ft2, 0(a2)
  fld ft3, 0(a3)
  ALL_OPS d
  la s5, stab
  add a1, s5, t3
  add a2, s5, t1
  add a3, s5, t2
  flw ft1, 0(a1)
  flw ft2, 0(a2)
  flw ft3, 0(a3)
  ALL_OPS s
  addi s3, s3, 1
  li t4, 4
  blt s3, t4, .Lk
  addi s2, s2, 1
  li t4, 16
  blt s2, t4, .Li
  addi s6, s6, 1
  li t4, 5
  blt s6, t4, .Lmode

  /* Static rounding modes on values that round differently in each. */
  fsrm zero
  la s4, dtab
  fld ft1, 13*8(s4)         /* 0.1 */
  fld ft2, 3*8(s4)          /* -1.5 */
  STATIC d, fmul
  STATIC d, fdiv
  STATIC d, fadd
  fld ft1, 12*8(s4)         /* 1 + ulp */
  fld ft2, 5*8(s4)          /* min subnormal */
  STATIC d, fmul
  STATIC d, fsub
  la s5, stab
  flw ft1, 13*4*2(s5)
  flw ft2, 3*4*2(s5)
  STATIC s, fmul
  STATIC s, fdiv
  STATIC s, fsub

  /* Full-rate block: 12 independent fmadd.d, then a chain of 8 dependent ones. */
  fld ft1, 2*8(s4)
  fld ft2, 13*8(s4)
  fld ft3, 12*8(s4)
  fmadd.d f0, ft2, ft2, ft3
  fmadd.d f1, ft2, ft3, ft2
  fmadd.d f2, ft3, ft2, ft2
  fmadd.d f3, ft3, ft3, ft3
  fmadd.d f10, ft2, ft2, ft2
  fmadd.d f11, ft1, ft2, ft3
  fmadd.d f12, ft3, ft1, ft2
  fmadd.d f13, ft2, ft3, ft1
  fmsub.d f14, ft2, ft2, ft3
  fnmadd.d f15, ft2, ft3, ft2
  fnmsub.d f16, ft3, ft2, ft2
  fmul.d f17, ft3, ft3
  fmadd.d f18, ft2, ft3, ft1
  fmadd.d f18, f18, ft2, ft1
  fmadd.d f18, f18, ft2, ft1
  fmadd.d f18, f18, ft2, ft1
  fmadd.d f18, f18, ft2, ft1
  fmadd.d f18, f18, ft2, ft1
  fmadd.d f18, f18, ft2, ft1
  fmadd.d f18, f18, ft2, ft1
  fsflags t0, zero

  /* Exact results checked by the program: 1.5 * 2 + 0.5 = 3.5, sqrt(2.25) = 1.5. */
  la a1, chk
  fld ft1, 0(a1)
  fld ft2, 8(a1)
  fld ft3, 16(a1)
  fmadd.d ft4, ft1, ft2, ft3
  fmv.x.d t1, ft4
  CHECK_EQ t1, 0x400C000000000000, 1
  fld ft1, 24(a1)
  fsqrt.d ft4, ft1
  fmv.x.d t1, ft4
  CHECK_EQ t1, 0x3FF8000000000000, 2
  fdiv.d ft4, ft1, ft2
  fmv.x.d t1, ft4
  CHECK_EQ t1, 0x3FF2000000000000, 3
  frflags t1
  CHECK_EQ t1, 0, 4

  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .data
  .balign 8
dtab:
  .dword 0x0000000000000000, 0x8000000000000000, 0x3ff0000000000000, 0xbff8000000000000
  .dword 0x000fffffffffffff, 0x0000000000000001, 0x7fefffffffffffff, 0x7ff0000000000000
  .dword 0xfff0000000000000, 0x7ff8000000000000, 0x7ff4000000000000, 0x0010000000000000
  .dword 0x3ff0000000000001, 0x3fb999999999999a, 0xc3e0000000000000, 0x4340000000000001
stab:
  .dword 0xffffffff00000000, 0xffffffff80000000, 0xffffffff3f800000, 0xffffffffbfc00000
  .dword 0xffffffff007fffff, 0xffffffff00000001, 0xffffffff7f7fffff, 0xffffffff7f800000
  .dword 0xffffffffff800000, 0xffffffff7fc00000, 0xffffffff7fa00000, 0xffffffff00800000
  .dword 0xffffffff3f800001, 0xffffffff3dcccccd, 0xffffffffdf000000, 0xffffffff4b800001
chk:
  .dword 0x3ff8000000000000, 0x4000000000000000, 0x3fe0000000000000, 0x4002000000000000
