/* CSR instructions: csrrw/csrrs/csrrc and their immediate forms on read-write CSRs
 * (old value returned, new value written), reads of read-only identification CSRs and
 * counters, writes to read-only CSRs (illegal instruction), M-mode CSRs accessed from S and
 * U mode (illegal instruction, caught by the self-checking handler), and counter access
 * from U mode gated by mcounteren and scounteren. */
#include "wk_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t0, 0x1234
  csrrw t1, mscratch, t0
  CHECK_EQ t1, 0, 1
  csrrw t1, mscratch, x0
  CHECK_EQ t1, 0x1234, 2
  li t0, 0xF0
  csrw mscratch, t0
  li t0, 0x0F
  csrrs t1, mscratch, t0
  CHECK_EQ t1, 0xF0, 3
  csrr t1, mscratch
  CHECK_EQ t1, 0xFF, 4
  li t0, 0x3C
  csrrc t1, mscratch, t0
  CHECK_EQ t1, 0xFF, 5
  csrr t1, mscratch
  CHECK_EQ t1, 0xC3, 6
  csrrwi t1, mscratch, 0x15
  CHECK_EQ t1, 0xC3, 7
  csrrsi t1, mscratch, 0x0A
  CHECK_EQ t1, 0x15, 8
  csrrci t1, mscratch, 0x1F
  CHECK_EQ t1, 0x1F, 9
  csrr t1, mscratch
  CHECK_EQ t1, 0, 10
  /* csrrs/csrrc with x0 only read. */
  li t0, -1
  csrw sscratch, t0
  csrrs t1, sscratch, x0
  CHECK_EQ t1, 0xFFFFFFFFFFFFFFFF, 11
  csrrc t1, sscratch, x0
  CHECK_EQ t1, 0xFFFFFFFFFFFFFFFF, 12
  /* Identification CSRs: hart 0; misa shows RV64 with I, M, A, C, S, U. */
  csrr t1, mhartid
  CHECK_EQ t1, 0, 13
  csrr t1, misa
  srli t2, t1, 62
  CHECK_EQ t2, 2, 14
  li t2, (1 << 8) | (1 << 12) | (1 << 0) | (1 << 2) | (1 << 18) | (1 << 20)
  and t3, t1, t2
  CHECK_REG t3, t2, 15
  /* Counters advance (their values are not compared with the reference). */
  csrr t1, mcycle
  csrr t2, minstret
  nop
  nop
  csrr t3, minstret
  bgeu t2, t3, 91f
  /* Counter values are timing-dependent: keep them out of later stores. */
  li t1, 0
  li t2, 0
  li t3, 0
  /* Writing a read-only CSR is an illegal instruction. */
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 16f, 0
16:
  csrw mhartid, t0
  CHECK_TRAPPED 16
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 17f, 0
17:
  csrw cycle, t0
  CHECK_TRAPPED 17
  /* An unimplemented CSR number is an illegal instruction. */
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 18f, 0
18:
  csrr t1, 0x8FF
  CHECK_TRAPPED 18
  /* S mode: sscratch works, mscratch is illegal. */
  ENTER_PRIV 1, smode
smode:
  li t0, 0x55
  csrw sscratch, t0
  csrr t1, sscratch
  CHECK_EQ t1, 0x55, 19
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 20f, 0
20:
  csrr t1, mscratch
  CHECK_TRAPPED 20
  /* Back to M mode through ecall. */
  EXPECT_TRAP CAUSE_ECALL_S, 21f, mmode1
  EXPECT_PRIV 3
21:
  ecall
  li a0, 21
  j wk_fail
mmode1:
  /* U mode: sscratch illegal; cycle illegal while mcounteren.CY is clear. */
  csrw mcounteren, zero
  ENTER_PRIV 0, umode
umode:
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 22f, 0
22:
  csrr t1, sscratch
  CHECK_TRAPPED 22
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, 23f, 0
23:
  rdcycle t1
  CHECK_TRAPPED 23
  EXPECT_TRAP CAUSE_ECALL_U, 24f, mmode2
  EXPECT_PRIV 3
24:
  ecall
  li a0, 24
  j wk_fail
mmode2:
  /* With mcounteren.CY and scounteren.CY set, U mode reads cycle. */
  li t0, 1
  csrw mcounteren, t0
  csrw scounteren, t0
  ENTER_PRIV 0, umode2
umode2:
  rdcycle t1
  li t1, 0
  EXPECT_TRAP CAUSE_ECALL_U, 25f, mmode3
  EXPECT_PRIV 3
25:
  ecall
  li a0, 25
  j wk_fail
mmode3:
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
91:
  li a0, 90
  j wk_fail
