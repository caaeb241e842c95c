/* Device (non-cacheable) accesses to the testbench device: stores and loads of every size
 * to the scratch register, the cycle counter (it advances), console output, atomic
 * accesses to device memory, which raise access faults (AMO and SC: store/AMO access fault,
 * LR: load access fault), and instruction fetch from device memory (instruction access
 * fault). */
#include "wk_test.h"

  .section .rodata
msg:
  .string "dev_access: console output\n"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s0, WK_TBDEV_BASE
  li t0, 0x8877665544332211
  sd t0, WK_TBDEV_SCRATCH(s0)
  ld t1, WK_TBDEV_SCRATCH(s0)
  CHECK_REG t1, t0, 1
  lw t1, WK_TBDEV_SCRATCH + 4(s0)
  CHECK_EQ t1, 0xFFFFFFFF88776655, 2
  lwu t1, WK_TBDEV_SCRATCH(s0)
  CHECK_EQ t1, 0x44332211, 3
  lh t1, WK_TBDEV_SCRATCH + 6(s0)
  CHECK_EQ t1, 0xFFFFFFFFFFFF8877, 4
  lhu t1, WK_TBDEV_SCRATCH + 2(s0)
  CHECK_EQ t1, 0x4433, 5
  lb t1, WK_TBDEV_SCRATCH + 7(s0)
  CHECK_EQ t1, 0xFFFFFFFFFFFFFF88, 6
  lbu t1, WK_TBDEV_SCRATCH + 1(s0)
  CHECK_EQ t1, 0x22, 7
  li t0, 0xEE
  sb t0, WK_TBDEV_SCRATCH + 5(s0)
  li t0, 0xCCDD
  sh t0, WK_TBDEV_SCRATCH + 2(s0)
  li t0, 0x0A0B0C0D
  sw t0, WK_TBDEV_SCRATCH + 4(s0)
  ld t1, WK_TBDEV_SCRATCH(s0)
  CHECK_EQ t1, 0x0A0B0C0DCCDD2211, 8
  /* Device accesses stay in program order with memory accesses around them. */
  la s1, word
  li t0, 0x1234
  sd t0, 0(s1)
  sd t0, WK_TBDEV_SCRATCH(s0)
  ld t2, 0(s1)
  ld t1, WK_TBDEV_SCRATCH(s0)
  CHECK_REG t1, t2, 9
  /* The cycle counter advances. */
  ld t1, WK_TBDEV_CYCLE(s0)
  ld t2, WK_TBDEV_CYCLE(s0)
  bgeu t1, t2, 90f
  /* Console output. */
  la a0, msg
  call wk_puts
  /* Atomic accesses to device memory fault. */
  addi s1, s0, WK_TBDEV_SCRATCH
  EXPECT_TRAP CAUSE_STORE_ACCESS, 10f, 0
  EXPECT_TVAL s1
10:
  amoadd.d t2, t0, (s1)
  CHECK_TRAPPED 10
  EXPECT_TRAP CAUSE_LOAD_ACCESS, 11f, 0
  EXPECT_TVAL s1
11:
  lr.d t2, (s1)
  CHECK_TRAPPED 11
  EXPECT_TRAP CAUSE_STORE_ACCESS, 12f, 0
  EXPECT_TVAL s1
12:
  sc.d t2, t0, (s1)
  CHECK_TRAPPED 12
  /* Instruction fetch from device memory is an instruction access fault. */
  li s1, WK_TBDEV_BASE + 0x100
  EXPECT_TRAP CAUSE_FETCH_ACCESS, wk_dev_epc, 13f
  la t6, wk_exp
  sd s1, EXP_EPC(t6)
  EXPECT_TVAL s1
  jalr t0, 0(s1)
13:
  CHECK_TRAPPED 13
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
wk_dev_epc:
  li a0, 91
  j wk_fail
90:
  li a0, 90
  j wk_fail

  .data
  .align 3
word:
  .dword 0
