/* Debug programs: requests to the testbench's debugger (dv/tests/dbg).
 *
 * Testbench device registers (base WK_TBDEV_BASE):
 *   0x78 DBG_SEQ   W   starts debugger sequence [7:0] with the argument [63:8]; sequences run
 *                      one at a time in the order requested
 *   0x80 DBG_DONE  R   number of debugger sequences finished
 *   0x98 DBG_REQS  R   number of debugger sequences requested (no reset clears it)
 * The sequence numbers mirror wk_dbg_tb_pkg.sv. The debugger halts the hart, changes its state
 * and resumes it; the program then checks the effects.
 */
#ifndef WK_DBG_H
#define WK_DBG_H

#define WK_TBDEV_DBG_SEQ 0x78
#define WK_TBDEV_DBG_DONE 0x80
#define WK_TBDEV_DBG_REQS 0x98

#define SEQ_EXAMINE 1
#define SEQ_GPR 2
#define SEQ_FPR 3
#define SEQ_CSR 4
#define SEQ_PROGBUF 5
#define SEQ_SBA 6
#define SEQ_STEP 7
#define SEQ_TRIGGER 8
#define SEQ_EBREAK_ON 9
#define SEQ_EXPECT_HALT 10
#define SEQ_RESET_HALT 11
#define SEQ_RESET 12
#define SEQ_HALT_WFI 13
#define SEQ_HALT_QCH 14
#define SEQ_SBA_RESET 15
#define SEQ_DM_RESET 16
#define SEQ_HALT_LOOP 17
#define SEQ_QCH_SBA 18
#define SEQ_SBA_BUSRESET 19

/* SEQ_EXPECT_HALT argument: dcsr cause, privilege and what the debugger does then. */
#define EXPECT_ARG(cause, prv) ((cause) | ((prv) << 4))
#define EXPECT_SKIP_EBREAK (1 << 8)
#define EXPECT_CLEAR_TRIGGER(n) ((1 << 9) | ((n) << 12))
#define EXPECT_STEP_OVER_TRIGGER(n) ((1 << 10) | ((n) << 12))
#define DCAUSE_EBREAK 1
#define DCAUSE_TRIGGER 2
#define DCAUSE_HALTREQ 3
#define DCAUSE_STEP 4
#define DCAUSE_RESETHALT 5

#ifdef __ASSEMBLER__

/* Requests sequence seq with argument arg (an expression). Uses t5, t6. */
.macro DBG_REQUEST seq, arg
  li t5, ((\arg) << 8) | \seq
  li t6, WK_TBDEV_BASE
  sd t5, WK_TBDEV_DBG_SEQ(t6)
.endm

/* Waits until count sequences have finished. Uses t5, t6. */
.macro DBG_WAIT count
.Ldbgw\@:
  li t6, WK_TBDEV_BASE
  ld t5, WK_TBDEV_DBG_DONE(t6)
  li t6, \count
  bltu t5, t6, .Ldbgw\@
.endm

/* Requests a sequence and waits until count sequences have finished, doing nothing else. */
.macro DBG_RUN seq, arg, count
  DBG_REQUEST \seq, \arg
  DBG_WAIT \count
.endm

#endif
#endif
