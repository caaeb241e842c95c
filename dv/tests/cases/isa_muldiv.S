/* M extension: multiply (low, high signed, high unsigned, high signed-unsigned, word) and
 * divide/remainder (signed, unsigned, word), including division by zero (quotient all ones,
 * remainder the dividend) and signed overflow (quotient the dividend, remainder zero). */
#include "wk_test.h"
#include "wk_isa_macros.h"

  .text
  .globl main
main:
  TEST_RR mul, 1, 21, 3, 7
  TEST_RR mul, 2, 1, -1, -1
  TEST_RR mul, 3, 0xFFFFFFFFFFFFFFFE, 0x7FFFFFFFFFFFFFFF, 2
  TEST_RR mul, 4, 0, 0x100000000, 0x100000000
  TEST_RR mul, 5, 0xFFFFFFFFFFFFFFF9, 7, -1
  TEST_RR mulh, 6, 0, -1, -1
  TEST_RR mulh, 7, 0x4000000000000000, 0x8000000000000000, 0x8000000000000000
  TEST_RR mulh, 8, 0xFFFFFFFFFFFFFFFF, 0x8000000000000000, 1
  TEST_RR mulh, 9, 1, 0x100000000, 0x100000000
  TEST_RR mulhu, 10, 0xFFFFFFFFFFFFFFFE, -1, -1
  TEST_RR mulhu, 11, 1, 0x8000000000000000, 2
  TEST_RR mulhu, 12, 0, 0xFFFFFFFF, 0xFFFFFFFF
  TEST_RR mulhsu, 13, 0xFFFFFFFFFFFFFFFF, -1, -1
  TEST_RR mulhsu, 14, 0, 1, -1
  TEST_RR mulhsu, 15, 0xFFFFFFFFFFFFFFFF, 0x8000000000000000, 2
  TEST_RR mulhsu, 16, 0x7FFFFFFFFFFFFFFE, 0x7FFFFFFFFFFFFFFF, -1
  TEST_RR mulw, 17, 0xFFFFFFFFFFFFFFFE, 0x7FFFFFFF, 2
  TEST_RR mulw, 18, 15, 0x100000003, 5
  TEST_RR mulw, 19, 0xFFFFFFFF80000000, 0x40000000, 2
  TEST_RR div, 20, 3, 20, 6
  TEST_RR div, 21, 0xFFFFFFFFFFFFFFFD, -20, 6
  TEST_RR div, 22, 0xFFFFFFFFFFFFFFFD, 20, -6
  TEST_RR div, 23, 3, -20, -6
  TEST_RR rem, 24, 2, 20, 6
  TEST_RR rem, 25, 0xFFFFFFFFFFFFFFFE, -20, 6
  TEST_RR rem, 26, 2, 20, -6
  TEST_RR divu, 27, 0x7FFFFFFFFFFFFFFF, -1, 2
  TEST_RR remu, 28, 1, -1, 2
  TEST_RR divu, 29, 0, 5, 6
  /* Division by zero. */
  TEST_RR div, 30, 0xFFFFFFFFFFFFFFFF, 1234, 0
  TEST_RR divu, 31, 0xFFFFFFFFFFFFFFFF, 1234, 0
  TEST_RR rem, 32, 1234, 1234, 0
  TEST_RR remu, 33, 0xFFFFFFFFFFFFFFFF, -1, 0
  TEST_RR rem, 34, 0x8000000000000000, 0x8000000000000000, 0
  /* Signed overflow. */
  TEST_RR div, 35, 0x8000000000000000, 0x8000000000000000, -1
  TEST_RR rem, 36, 0, 0x8000000000000000, -1
  /* Word forms: 32-bit operands, result sign-extended from bit 31. */
  TEST_RR divw, 40, 0xFFFFFFFFFFFFFFFD, -20, 6
  TEST_RR divw, 41, 3, 0x100000014, 6
  TEST_RR divw, 42, 0xFFFFFFFF80000000, 0x80000000, -1
  TEST_RR remw, 43, 0, 0x80000000, -1
  TEST_RR divw, 44, 0xFFFFFFFFFFFFFFFF, 5, 0
  TEST_RR remw, 45, 5, 5, 0
  TEST_RR remw, 46, 0xFFFFFFFFFFFFFFFE, -20, 6
  TEST_RR divuw, 47, 0x7FFFFFFF, 0xFFFFFFFF, 2
  TEST_RR divuw, 48, 0xFFFFFFFFFFFFFFFF, 7, 0
  TEST_RR remuw, 49, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFF, 0
  TEST_RR remuw, 50, 3, 0x100000007, 4
  TEST_RR divuw, 51, 0xFFFFFFFF80000000, 0x80000000, 1
  /* Dependent multiply and divide chains. */
  TEST_RR_CHAIN mul, 52, 0x0000000000000064, 4, 5
  TEST_RR_CHAIN divu, 53, 0x0000000000000004, 100, 5
  TEST_RR_ZERO div, 54, 7, 0
  li a0, 0
  ret
