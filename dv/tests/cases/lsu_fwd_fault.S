/* A forwarded store that later faults. Each case stores into the SLVERR window (the store's
 * line fill fails, so the store completes with a store access fault once the fill returns)
 * and loads the stored bytes right behind it, so the load takes the store's data from the
 * store queue long before the fault is known. The store's trap must flush the load: the load's
 * destination keeps its old value, and a store of the loaded value behind it never reaches
 * memory. Cases: a double word forwarded whole; a half word forwarded from inside a word; a
 * store whose address waits for a divide, with the load speculating past it (it reads the
 * error window itself); a forwarded value feeding a branch and a dependent load. */
#include "wk_test.h"

  .data
  .align 4
okbuf:
  .dword 0x1111, 0x2222, 0x3333, 0x4444

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la s2, okbuf
  li s3, 0
  li s4, 8
  li s1, WK_SLVERR_BASE + 0x6000
1:
  /* Case 1: a double word forwarded from the faulting store. */
  li t1, 0x7777
  li t2, 0x1234
  EXPECT_TRAP CAUSE_STORE_ACCESS, 2f, 3f
  EXPECT_TVAL s1
2:
  sd t1, 0(s1)
  ld t2, 0(s1)
  sd t2, 0(s2)
3:
  CHECK_TRAPPED 1
  CHECK_EQ t2, 0x1234, 2
  ld t0, 0(s2)
  CHECK_EQ t0, 0x1111, 3
  /* Case 2: a half word from inside the stored word. */
  addi s5, s1, 0x100
  li t1, 0x5A5A6B6B
  li t3, 0x4321
  EXPECT_TRAP CAUSE_STORE_ACCESS, 4f, 5f
  EXPECT_TVAL s5
4:
  sw t1, 0(s5)
  lhu t3, 2(s5)
  sd t3, 8(s2)
5:
  CHECK_TRAPPED 4
  CHECK_EQ t3, 0x4321, 5
  ld t0, 8(s2)
  CHECK_EQ t0, 0x2222, 6
  /* Case 3: the store's address waits for a divide; the load goes ahead of it. */
  addi s6, s1, 0x200
  li a6, 0x7FFFFFFFFFFF1234
  li a7, 3
  li t1, 0x99
  li t4, 0x5555
  EXPECT_TRAP CAUSE_STORE_ACCESS, 6f, 7f
  EXPECT_TVAL s6
  div t0, a6, a7
  andi t0, t0, 0
  add a3, s6, t0
6:
  sd t1, 0(a3)
  ld t4, 0(s6)
  sd t4, 16(s2)
7:
  CHECK_TRAPPED 7
  CHECK_EQ t4, 0x5555, 8
  ld t0, 16(s2)
  CHECK_EQ t0, 0x3333, 9
  /* Case 4: the forwarded value selects a branch and addresses a load. */
  addi s7, s1, 0x300
  mv t1, s2
  li t2, 0x6666
  EXPECT_TRAP CAUSE_STORE_ACCESS, 8f, 10f
  EXPECT_TVAL s7
8:
  sd t1, 0(s7)
  ld t3, 0(s7)
  beq t3, s2, 9f
  li t2, 0x7777
9:
  ld t2, 16(t3)
  sd t2, 24(s2)
10:
  CHECK_TRAPPED 10
  CHECK_EQ t2, 0x6666, 11
  ld t0, 24(s2)
  CHECK_EQ t0, 0x4444, 12
  /* Next line of the window. */
  addi s1, s1, 0x40
  addi s3, s3, 1
  blt s3, s4, 1b
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
