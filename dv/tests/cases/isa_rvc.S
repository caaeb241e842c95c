/* Every RV64C instruction without floating point: immediates, register moves and
 * arithmetic, stack-pointer forms, compressed loads and stores, jumps and branches, and
 * c.ebreak (a breakpoint exception). Encodings are forced with the c. mnemonics. */
#include "wk_test.h"

  .data
  .align 4
buf:
  .zero 64

  .text
  .globl main
main:
  mv s1, ra
  /* c.li, c.addi, c.addiw, c.lui, c.mv, c.add */
  c.li a1, -5
  CHECK_EQ a1, 0xFFFFFFFFFFFFFFFB, 1
  c.addi a1, 7
  CHECK_EQ a1, 2, 2
  c.addiw a1, -3
  CHECK_EQ a1, 0xFFFFFFFFFFFFFFFF, 3
  li a1, 0x7FFFFFFF
  c.addiw a1, 1
  CHECK_EQ a1, 0xFFFFFFFF80000000, 4
  c.lui a2, 0x1F
  CHECK_EQ a2, 0x1F000, 5
  c.lui a2, 0xFFFE1
  CHECK_EQ a2, 0xFFFFFFFFFFFE1000, 6
  c.li a1, 3
  c.mv a3, a2
  c.add a3, a1
  CHECK_EQ a3, 0xFFFFFFFFFFFE1003, 7
  c.nop
  /* Stack-pointer arithmetic. */
  mv a4, sp
  c.addi16sp sp, -64
  addi a5, a4, -64
  CHECK_REG sp, a5, 8
  c.addi4spn a5, sp, 16
  addi a4, sp, 16
  CHECK_REG a5, a4, 9
  c.addi16sp sp, 64
  /* Shifts and c.andi. */
  c.li a1, 1
  c.slli a1, 63
  CHECK_EQ a1, 0x8000000000000000, 10
  c.srai a1, 3
  CHECK_EQ a1, 0xF000000000000000, 11
  c.srli a1, 60
  CHECK_EQ a1, 0xF, 12
  c.andi a1, -2
  CHECK_EQ a1, 0xE, 13
  c.andi a1, 6
  CHECK_EQ a1, 6, 14
  /* Register-register arithmetic. */
  c.li a1, 10
  c.li a2, 3
  c.sub a1, a2
  CHECK_EQ a1, 7, 15
  c.xor a1, a2
  CHECK_EQ a1, 4, 16
  c.or a1, a2
  CHECK_EQ a1, 7, 17
  c.and a1, a2
  CHECK_EQ a1, 3, 18
  li a1, 0x80000000
  c.li a2, 1
  c.subw a1, a2
  CHECK_EQ a1, 0x7FFFFFFF, 19
  c.addw a1, a2
  CHECK_EQ a1, 0xFFFFFFFF80000000, 20
  /* Compressed loads and stores. */
  la s0, buf
  li a1, 0x1122334455667788
  c.sd a1, 8(s0)
  c.ld a2, 8(s0)
  CHECK_REG a1, a2, 21
  li a1, 0x89ABCDEF
  c.sw a1, 16(s0)
  c.lw a2, 16(s0)
  CHECK_EQ a2, 0xFFFFFFFF89ABCDEF, 22
  ld a2, 8(s0)
  CHECK_EQ a2, 0x1122334455667788, 23
  addi sp, sp, -32
  li a1, 0x0123456789ABCDEF
  c.sdsp a1, 8(sp)
  c.ldsp a3, 8(sp)
  CHECK_REG a1, a3, 24
  li a1, 0xFEDCBA98
  c.swsp a1, 16(sp)
  c.lwsp a3, 16(sp)
  CHECK_EQ a3, 0xFFFFFFFFFEDCBA98, 25
  addi sp, sp, 32
  /* Jumps and branches. */
  c.j 1f
  li a0, 26
  j wk_fail
1:
  c.li a1, 0
  c.beqz a1, 2f
  li a0, 27
  j wk_fail
2:
  c.bnez a1, 3f
  c.li a1, 1
  c.bnez a1, 4f
3:
  li a0, 28
  j wk_fail
4:
  c.beqz a1, 3b
  la a5, 5f
  c.jr a5
  li a0, 29
  j wk_fail
5:
  la a5, leaf
  c.jalr a5
6:
  la a4, 6b
  CHECK_REG a4, a3, 30
  /* c.ebreak raises a breakpoint exception at its own PC. */
  EXPECT_TRAP CAUSE_BREAKPOINT, 7f, 0
7:
  c.ebreak
  CHECK_TRAPPED 31
  mv ra, s1
  li a0, 0
  ret

/* Returns to its caller with the return address also copied to a3. */
leaf:
  c.mv a3, ra
  c.jr ra
