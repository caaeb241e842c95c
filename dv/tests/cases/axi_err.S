/* AXI error injection on line fills: loads from every 16-byte beat of several lines in the
 * SLVERR and DECERR windows fault precisely (load access fault, mtval the address); a
 * faulting line is not installed (a second load faults again); the line just past the
 * DECERR window reads as memory; stores to the windows fault (store/AMO access fault),
 * also with a younger load of the same address behind the store (the load never
 * retires); normal loads and stores work between the faults. */
#include "wk_test.h"

  .data
  .align 4
okbuf:
  .dword 0x1111, 0x2222

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s2, 0
  li s3, 0
  li s4, WK_SLVERR_BASE
  li s5, 16
1:
  /* One load per beat of a line; the index selects the window. */
  slli t0, s2, 4
  add s1, s4, t0
  EXPECT_TRAP CAUSE_LOAD_ACCESS, 2f, 0
  EXPECT_TVAL s1
2:
  ld t2, 0(s1)
  CHECK_TRAPPED 1
  /* The same address faults again: nothing was installed. */
  EXPECT_TRAP CAUSE_LOAD_ACCESS, 3f, 0
  EXPECT_TVAL s1
3:
  lw t2, 0(s1)
  CHECK_TRAPPED 2
  /* A normal access in between. */
  la t0, okbuf
  ld t2, 8(t0)
  CHECK_EQ t2, 0x2222, 3
  addi s2, s2, 1
  blt s2, s5, 1b
  /* Second pass over the DECERR window. */
  bnez s3, 4f
  li s3, 1
  li s2, 0
  li s4, WK_DECERR_BASE + 0x800
  j 1b
4:
  /* The last double word of the DECERR window faults, the next one is memory. */
  li s1, WK_DECERR_BASE + 0xFFF8
  EXPECT_TRAP CAUSE_LOAD_ACCESS, 5f, 0
  EXPECT_TVAL s1
5:
  ld t2, 0(s1)
  CHECK_TRAPPED 4
  li s1, WK_DECERR_BASE + 0x10000
  ld t2, 0(s1)
  CHECK_EQ t2, 0, 5
  /* Stores into the windows. */
  li s1, WK_SLVERR_BASE + 0x3008
  EXPECT_TRAP CAUSE_STORE_ACCESS, 6f, 0
  EXPECT_TVAL s1
6:
  sd t2, 0(s1)
  CHECK_TRAPPED 6
  li s1, WK_DECERR_BASE + 0x2004
  EXPECT_TRAP CAUSE_STORE_ACCESS, 7f, 0
  EXPECT_TVAL s1
7:
  sw t2, 0(s1)
  CHECK_TRAPPED 7
  /* A store that faults with a younger load of the same address behind it: the load must
     not retire (the store's data is never forwarded to an instruction that commits). */
  li s1, WK_SLVERR_BASE + 0x4000
  li t1, 0x7777
  li t2, 0x1234
  EXPECT_TRAP CAUSE_STORE_ACCESS, 9f, 10f
  EXPECT_TVAL s1
9:
  sd t1, 0(s1)
  ld t2, 0(s1)
10:
  CHECK_TRAPPED 9
  CHECK_EQ t2, 0x1234, 10
  la t0, okbuf
  li t1, 0x3333
  sd t1, 0(t0)
  ld t2, 0(t0)
  CHECK_EQ t2, 0x3333, 8
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
