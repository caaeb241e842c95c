/* Macros of the directed instruction tests: each applies one instruction to constant
 * operands and checks the result against the value the instruction set manual defines for
 * them (worked out by hand in the test). x5, x6 are the sources, x7 the destination. */
#ifndef WK_ISA_MACROS_H
#define WK_ISA_MACROS_H

/* Register-register operation. */
.macro TEST_RR op, code, result, a, b
  li x5, \a
  li x6, \b
  \op x7, x5, x6
  CHECK_EQ x7, \result, \code
.endm

/* Register-immediate operation. */
.macro TEST_RI op, code, result, a, imm
  li x5, \a
  \op x7, x5, \imm
  CHECK_EQ x7, \result, \code
.endm

/* Destination equal to a source (x5 = x5 op x6). */
.macro TEST_RR_SAME op, code, result, a, b
  li x5, \a
  li x6, \b
  \op x5, x5, x6
  CHECK_EQ x5, \result, \code
.endm

/* Writes to x0 are discarded. */
.macro TEST_RR_ZERO op, code, a, b
  li x5, \a
  li x6, \b
  \op x0, x5, x6
  CHECK_EQ x0, 0, \code
.endm

/* Back-to-back dependent operations: x7 = (a op b) op b. */
.macro TEST_RR_CHAIN op, code, result, a, b
  li x5, \a
  li x6, \b
  \op x7, x5, x6
  \op x7, x7, x6
  CHECK_EQ x7, \result, \code
.endm

#endif
