/* Exact PMP on fetch: a region boundary inside a fetch access. S mode runs straight-line code
 * (c.addi and addi on a1) written into a buffer; PMP refuses execution from a 4-byte word
 * inside the fetch block. The instructions before the word execute, the first instruction with
 * a parcel in it raises the instruction access fault (xtval is the refused word's address, also
 * for a 32-bit instruction that straddles into it), and a1 counts what ran. Boundaries: in the
 * second, fourth and fifth word of a first access (the last is the extra parcel of the window),
 * after an entry in the middle of a block, in the second access of a block, and at a TOR
 * bound. Bare mode; M arms each fault and resumes after it. */
#include "wk_test.h"
#include "wk_vm.h"

#define R_CODE 0x80560000
#define C_ADDI 0x0585 /* c.addi a1, 1 */
#define ADDI_LO 0x8593 /* addi a1, a1, 1 = 0x00158593 */
#define ADDI_HI 0x0015

/* halfword at R_CODE + off */
.macro PUT off, val
  li t0, R_CODE + (\off)
  li t1, \val
  sh t1, 0(t0)
.endm

/* n c.addi from R_CODE + off */
.macro PUTC off, n
  .set .Lo, \off
  .rept \n
  PUT .Lo, C_ADDI
  .set .Lo, .Lo + 2
  .endr
.endm

/* addi (32 bits) at R_CODE + off */
.macro PUTW off
  PUT (\off), ADDI_LO
  PUT (\off) + 2, ADDI_HI
.endm

/* Run S mode from R_CODE + entry with a1 = 0: it must fault on fetch with xtval R_CODE + bad;
 * then a1 must be count. */
.macro RUN entry, bad, count, code
  li a1, 0
  li s1, R_CODE + (\bad)
  EXPECT_FAULT CAUSE_FETCH_ACCESS, .Lb\@, 3, s1
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x0800
  csrs mstatus, t0
  li t0, R_CODE + (\entry)
  csrw mepc, t0
  mret
.Lb\@:
  CHECK_EQ a1, \count, \code
.endm

/* PMP: entry 0 NA4 without permission over R_CODE + bad, entry 7 NAPOT everything RWX */
.macro DENY bad
  li t0, (R_CODE + (\bad)) >> 2
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1F00000000000010
  csrw pmpcfg0, t0
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* case 1, line 0x000: five c.addi, the fifth in the refused second word */
  PUTC 0x000, 5
  /* case 2, line 0x040: three c.addi, then an addi over the boundary at 0x048 */
  PUTC 0x040, 3
  PUTW 0x046
  PUTC 0x04A, 2
  /* case 3, line 0x080: entered at 0x082: c.addi, addi, then c.addi in the refused word */
  PUTC 0x080, 1
  PUTC 0x082, 1
  PUTW 0x084
  PUTC 0x088, 2
  /* case 4, line 0x0C0: seven c.addi, then an addi from 0x0CE into the next region (the
     window's extra parcel, word 4) */
  PUTC 0x0C0, 7
  PUTW 0x0CE
  PUTC 0x0D2, 2
  /* case 5, line 0x100: ten c.addi, the refused word at 0x114 is in the second access */
  PUTC 0x100, 12
  /* case 6, line 0x140: TOR [0, 0x14C) executable, above it not: c.addi, c.addi, addi, addi,
     then c.addi in the first word above the bound */
  PUTC 0x140, 2
  PUTW 0x144
  PUTW 0x148
  PUTC 0x14C, 2
  fence.i
  DENY 0x008
  RUN 0x000, 0x008, 4, 10
  DENY 0x048
  RUN 0x040, 0x048, 3, 11
  DENY 0x088
  RUN 0x082, 0x088, 2, 12
  DENY 0x0D0
  RUN 0x0C0, 0x0D0, 7, 13
  DENY 0x114
  RUN 0x100, 0x114, 10, 14
  /* the refused word alone: entered there, nothing runs */
  DENY 0x114
  RUN 0x114, 0x114, 0, 15
  /* TOR: entry 0 [0, R_CODE + 0x14C) RWX, entry 1 NAPOT everything RW */
  li t0, (R_CODE + 0x14C) >> 2
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, 0x1B0F
  csrw pmpcfg0, t0
  RUN 0x140, 0x14C, 4, 16
  /* everything allowed again */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
