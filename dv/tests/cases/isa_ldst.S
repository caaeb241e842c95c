/* Loads and stores of every size: sign and zero extension, positive and negative offsets,
 * little-endian byte order, store then load of each size; fence. */
#include "wk_test.h"

  .data
  .align 4
src:
  .dword 0x8182838485868788
  .dword 0x0102030405060708
  .dword 0xF0F1F2F3F4F5F6F7
  .dword 0x7F6E5D4C3B2A1908
dst:
  .zero 64

  .text
  .globl main
main:
  la x10, src
  /* Loads from a fixed image (byte 0 is the least significant). */
  lb x7, 0(x10)
  CHECK_EQ x7, 0xFFFFFFFFFFFFFF88, 1
  lbu x7, 0(x10)
  CHECK_EQ x7, 0x0000000000000088, 2
  lb x7, 8(x10)
  CHECK_EQ x7, 0x0000000000000008, 3
  lb x7, 7(x10)
  CHECK_EQ x7, 0xFFFFFFFFFFFFFF81, 4
  lh x7, 0(x10)
  CHECK_EQ x7, 0xFFFFFFFFFFFF8788, 5
  lhu x7, 0(x10)
  CHECK_EQ x7, 0x0000000000008788, 6
  lh x7, 14(x10)
  CHECK_EQ x7, 0x0000000000000102, 7
  lw x7, 0(x10)
  CHECK_EQ x7, 0xFFFFFFFF85868788, 8
  lwu x7, 0(x10)
  CHECK_EQ x7, 0x0000000085868788, 9
  lw x7, 4(x10)
  CHECK_EQ x7, 0xFFFFFFFF81828384, 10
  lw x7, 12(x10)
  CHECK_EQ x7, 0x0000000001020304, 11
  ld x7, 0(x10)
  CHECK_EQ x7, 0x8182838485868788, 12
  ld x7, 24(x10)
  CHECK_EQ x7, 0x7F6E5D4C3B2A1908, 13
  /* Negative offsets. */
  addi x11, x10, 32
  ld x7, -16(x11)
  CHECK_EQ x7, 0xF0F1F2F3F4F5F6F7, 14
  lhu x7, -2(x11)
  CHECK_EQ x7, 0x0000000000007F6E, 15
  lb x7, -1(x11)
  CHECK_EQ x7, 0x000000000000007F, 16
  lbu x7, -9(x11)
  CHECK_EQ x7, 0x00000000000000F0, 17
  /* Stores of each size, checked by loads of every size. */
  la x12, dst
  li x5, 0x1122334455667788
  sd x5, 0(x12)
  ld x7, 0(x12)
  CHECK_EQ x7, 0x1122334455667788, 20
  li x5, 0xAB
  sb x5, 1(x12)
  ld x7, 0(x12)
  CHECK_EQ x7, 0x112233445566AB88, 21
  li x5, 0xFFFFFFFFFFFFCDEF
  sh x5, 6(x12)
  ld x7, 0(x12)
  CHECK_EQ x7, 0xCDEF33445566AB88, 22
  li x5, 0x99AABBCC
  sw x5, 4(x12)
  ld x7, 0(x12)
  CHECK_EQ x7, 0x99AABBCC5566AB88, 24
  lw x7, 4(x12)
  CHECK_EQ x7, 0xFFFFFFFF99AABBCC, 25
  lwu x7, 4(x12)
  CHECK_EQ x7, 0x0000000099AABBCC, 26
  lh x7, 6(x12)
  CHECK_EQ x7, 0xFFFFFFFFFFFF99AA, 27
  lbu x7, 7(x12)
  CHECK_EQ x7, 0x0000000000000099, 28
  /* Byte stores fill a double word one byte at a time. */
  li x5, 0
  li x6, 8
1:
  add x13, x12, x5
  addi x14, x5, 0x10
  sb x14, 8(x13)
  addi x5, x5, 1
  blt x5, x6, 1b
  ld x7, 8(x12)
  CHECK_EQ x7, 0x1716151413121110, 29
  /* Store of x0 and load into x0. */
  sd x0, 16(x12)
  ld x7, 16(x12)
  CHECK_EQ x7, 0, 30
  ld x0, 0(x12)
  CHECK_EQ x0, 0, 31
  /* Halfword stores across the double word. */
  li x5, 0x1234
  sh x5, 24(x12)
  li x5, 0x5678
  sh x5, 26(x12)
  li x5, 0x9ABC
  sh x5, 28(x12)
  li x5, 0xDEF0
  sh x5, 30(x12)
  ld x7, 24(x12)
  CHECK_EQ x7, 0xDEF09ABC56781234, 32
  /* Fences order nothing visible to a single hart: the data stays. */
  li x5, 0x4321
  sd x5, 32(x12)
  fence
  fence rw, rw
  fence w, r
  ld x7, 32(x12)
  CHECK_EQ x7, 0x4321, 33
  li a0, 0
  ret
