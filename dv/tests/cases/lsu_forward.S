/* Store-to-load forwarding: a load right after the store it reads (same size, contained,
 * from the youngest of several stores), partial overlaps (a load wider than the store, or
 * covering two stores), stores and loads to the same line at other offsets, an address
 * formed differently for the store and the load, and a copy loop with byte stores and
 * double-word loads. */
#include "wk_test.h"

  .data
  .align 6
fbuf:
  .zero 128

  .text
  .globl main
main:
  la a1, fbuf
  /* Same address and size. */
  li t0, 0x0123456789ABCDEF
  sd t0, 0(a1)
  ld t1, 0(a1)
  CHECK_REG t1, t0, 1
  /* Contained loads. */
  lw t1, 4(a1)
  CHECK_EQ t1, 0x0000000001234567, 2
  lbu t1, 7(a1)
  CHECK_EQ t1, 0x01, 3
  lh t1, 2(a1)
  CHECK_EQ t1, 0xFFFFFFFFFFFF89AB, 4
  /* The youngest of three stores to the same address. */
  li t0, 1
  sd t0, 8(a1)
  li t0, 2
  sd t0, 8(a1)
  li t0, 3
  sd t0, 8(a1)
  ld t1, 8(a1)
  CHECK_EQ t1, 3, 5
  /* A byte store inside a double word, then a double-word load (partial overlap). */
  li t0, 0xFF
  sb t0, 3(a1)
  ld t1, 0(a1)
  CHECK_EQ t1, 0x01234567FFABCDEF, 6
  /* Two word stores covering one double-word load. */
  li t0, 0x11112222
  sw t0, 16(a1)
  li t0, 0x33334444
  sw t0, 20(a1)
  ld t1, 16(a1)
  CHECK_EQ t1, 0x3333444411112222, 7
  /* A half-word load made of two byte stores. */
  li t0, 0xAA
  sb t0, 26(a1)
  li t0, 0xBB
  sb t0, 27(a1)
  lhu t1, 26(a1)
  CHECK_EQ t1, 0xBBAA, 8
  /* Store and load at other offsets of the same line: no forwarding. */
  li t0, 0x5555
  sd t0, 32(a1)
  ld t1, 40(a1)
  CHECK_EQ t1, 0, 9
  ld t1, 32(a1)
  CHECK_EQ t1, 0x5555, 10
  /* Address formed differently: base + offset for the store, index for the load. */
  addi a2, a1, 48
  li t0, -7
  sd t0, 0(a2)
  li a3, 6
  slli a3, a3, 3
  add a3, a1, a3
  ld t1, 0(a3)
  CHECK_EQ t1, 0xFFFFFFFFFFFFFFF9, 11
  /* Store whose data comes from a load just before it, then a load of it. */
  ld t2, 0(a1)
  sd t2, 56(a1)
  lw t1, 60(a1)
  CHECK_EQ t1, 0x0000000001234567, 12
  /* Byte copy of 32 bytes, then double-word loads of the copy. */
  li t3, 0
  li t4, 32
1:
  add t5, a1, t3
  lbu t0, 0(t5)
  sb t0, 64(t5)
  addi t3, t3, 1
  blt t3, t4, 1b
  ld t1, 64(a1)
  CHECK_EQ t1, 0x01234567FFABCDEF, 13
  ld t1, 72(a1)
  CHECK_EQ t1, 3, 14
  ld t1, 80(a1)
  CHECK_EQ t1, 0x3333444411112222, 15
  ld t1, 88(a1)
  CHECK_EQ t1, 0x00000000BBAA0000, 16
  /* A load-store-load chain on one address. */
  li t0, 10
  sd t0, 96(a1)
  li t3, 0
2:
  ld t0, 96(a1)
  addi t0, t0, 1
  sd t0, 96(a1)
  addi t3, t3, 1
  li t4, 20
  blt t3, t4, 2b
  ld t1, 96(a1)
  CHECK_EQ t1, 30, 17
  li a0, 0
  ret
