/* CSR access rules, each illegal access checked by the handler (illegal instruction, xtval
 * the encoding) and every read compared with the reference model by the scoreboard:
 * - WARL write masks of the M-mode registers (medeleg bits 0 to 9, mideleg, mie, mcounteren,
 *   scounteren, mcountinhibit, xtvec, xepc, mstatus.MPP), sie and sip through mideleg, the
 *   PMP registers (entries past the implemented eight read zero);
 * - read-only registers: a write (csrrw/csrrwi always, csrrs/csrrc with a non-zero source)
 *   is illegal, a read through csrrs/csrrc with x0 or a zero immediate is legal, in M mode
 *   too (identification registers and the unprivileged counter views);
 * - unimplemented addresses: RV32-only high halves, odd pmpcfg, hypervisor, debug, state
 *   enable, Sstc and Zkr registers, gaps in the counter and event pages, custom pages;
 * - privilege: every M-mode register from S, every S-mode register from U;
 * - counter enables: cycle, time, instret and hpmcounters from S and U with mcounteren and
 *   scounteren clear, partly set and set. */
#include "wk_test.h"

/* An instruction (32-bit) that must raise illegal instruction in the current mode. */
.macro ILLOP code, insn:vararg
  la s1, .Lo\@
  lwu s1, 0(s1)
  EXPECT_TRAP CAUSE_ILLEGAL_INSN, .Lo\@, 0
  EXPECT_TVAL s1
  .balign 4
.Lo\@:
  \insn
  CHECK_TRAPPED \code
.endm

/* Writes all ones to csr and checks the value read back. */
.macro WARL csr, expect, code
  li t0, -1
  csrw \csr, t0
  csrr t1, \csr
  CHECK_EQ t1, \expect, \code
.endm

/* ecall (cause: from S or U) back to M mode, resuming at label. */
.macro TO_M cause, label, code
  EXPECT_TRAP \cause, .Le\@, \label
  EXPECT_PRIV 3
.Le\@:
  ecall
  li a0, \code
  j wk_fail
.endm

/* Reads a counter view (value not kept: it depends on timing). */
.macro RDCNT csr
  csrr a0, \csr
  li a0, 0
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* WARL write masks. medeleg: bit 0 reads zero (the page-fault bits are checked in
     trap_tvm). */
  li t0, 0x3FF
  csrw medeleg, t0
  csrr t1, medeleg
  CHECK_EQ t1, 0x3FE, 1
  WARL mideleg, 0x222, 2
  WARL mie, 0xAAA, 3
  WARL mcounteren, 0xFFFFFFFF, 4
  WARL scounteren, 0xFFFFFFFF, 5
  WARL mcountinhibit, 0xFFFFFFFD, 6
  WARL mscratch, -1, 7
  WARL sscratch, -1, 8
  WARL mepc, -2, 9
  WARL sepc, -2, 10
  WARL mcause, -1, 11
  WARL mtval, -1, 12
  WARL stval, -1, 13
  csrw medeleg, zero
  csrw mcountinhibit, zero
  csrw mscratch, zero
  csrw sscratch, zero
  csrw mtval, zero
  csrw stval, zero
  csrw mcause, zero
  /* sie and sip: only the delegated bits (mideleg is 0x222 now). */
  csrw mie, zero
  li t0, -1
  csrw sie, t0
  csrr t1, sie
  CHECK_EQ t1, 0x222, 14
  csrr t1, mie
  CHECK_EQ t1, 0x222, 15
  csrw mideleg, zero
  csrr t1, sie
  CHECK_EQ t1, 0, 16
  li t0, -1
  csrw sie, t0
  csrr t1, mie
  CHECK_EQ t1, 0x222, 17
  csrw mie, zero
  /* mstatus.MPP: 2 is reserved and reads as U; S and M are kept. */
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x1000
  csrs mstatus, t0
  csrr t1, mstatus
  srli t1, t1, 11
  andi t1, t1, 3
  CHECK_EQ t1, 0, 18
  li t0, 0x0800
  csrs mstatus, t0
  csrr t1, mstatus
  srli t1, t1, 11
  andi t1, t1, 3
  CHECK_EQ t1, 1, 19
  li t0, 0x1800
  csrc mstatus, t0
  /* mstatus fields writable in M and their sstatus view. */
  li t0, (1 << 1) | (1 << 5) | (1 << 7) | (1 << 8) | (1 << 17) | (1 << 21) | (1 << 22)
  csrs mstatus, t0
  csrr t1, mstatus
  and t2, t1, t0
  CHECK_REG t2, t0, 20
  csrr t1, sstatus
  li t2, (1 << 1) | (1 << 5) | (1 << 8)
  and t3, t1, t2
  CHECK_REG t3, t2, 21
  csrc mstatus, t0
  csrr t1, mstatus
  and t2, t1, t0
  CHECK_EQ t2, 0, 22
  /* PMP registers: entry 0 is open (start-up code); entries 8 and up read zero. */
  csrr t1, pmpcfg0
  csrr t1, pmpaddr0
  li t0, -1
  csrw pmpaddr7, t0
  csrr t1, pmpaddr7
  csrw pmpaddr7, zero
  csrw pmpaddr8, t0
  csrr t1, pmpaddr8
  CHECK_EQ t1, 0, 23
  csrw pmpcfg2, t0
  csrr t1, pmpcfg2
  CHECK_EQ t1, 0, 24
  csrr t1, pmpaddr63
  CHECK_EQ t1, 0, 25

  /* Read-only registers in M mode: reads, and the read forms that do not write. */
  /* (marchid is not read: the reference model reports its own architecture ID.) */
  csrr t1, mvendorid
  csrr t1, mimpid
  csrr t1, mhartid
  csrr t1, mconfigptr
  csrrs t1, mhartid, zero
  csrrc t1, mvendorid, zero
  csrrsi t1, mvendorid, 0
  csrrci t1, mimpid, 0
  RDCNT cycle
  RDCNT time
  RDCNT instret
  RDCNT hpmcounter3
  RDCNT hpmcounter31
  ILLOP 30, csrw mvendorid, zero
  ILLOP 31, csrrw t1, marchid, t1
  ILLOP 32, csrrwi t1, mimpid, 0
  ILLOP 33, csrrs t1, mhartid, t0
  ILLOP 34, csrrci t1, mconfigptr, 1
  ILLOP 35, csrrc t1, cycle, t0
  ILLOP 36, csrw time, zero
  ILLOP 37, csrrsi t1, instret, 4
  ILLOP 38, csrw hpmcounter3, zero
  ILLOP 39, csrwi hpmcounter31, 1
  /* The machine counters are writable. */
  csrw mhpmcounter3, zero
  csrw mhpmevent3, zero
  li t0, 1000
  csrw minstret, t0
  csrw mcycle, t0

  /* Unimplemented addresses. */
  ILLOP 40, csrr t1, 0x310       /* mstatush (RV32 only) */
  ILLOP 41, csrr t1, 0x31A       /* menvcfgh */
  ILLOP 42, csrr t1, 0xC80       /* cycleh */
  ILLOP 43, csrr t1, 0xB80       /* mcycleh */
  ILLOP 44, csrr t1, 0x3A1       /* pmpcfg1: odd pmpcfg do not exist on RV64 */
  ILLOP 45, csrr t1, 0x3F0       /* past pmpaddr63 */
  ILLOP 46, csrr t1, 0x600       /* hstatus */
  ILLOP 47, csrr t1, 0x34A       /* mtinst */
  ILLOP 48, csrr t1, 0x7B0       /* dcsr outside debug mode */
  ILLOP 49, csrr t1, 0x30C       /* mstateen0 */
  ILLOP 50, csrr t1, 0x10C       /* sstateen0 */
  ILLOP 51, csrr t1, 0x14D       /* stimecmp */
  ILLOP 52, csrr t1, 0x015       /* seed */
  ILLOP 53, csrr t1, 0x747       /* mseccfg */
  ILLOP 54, csrr t1, 0x321       /* gap before mhpmevent3 */
  ILLOP 55, csrr t1, 0xB01       /* no machine time counter */
  ILLOP 56, csrr t1, 0x8FF       /* custom, unprivileged */
  ILLOP 57, csrr t1, 0xCC0       /* custom, unprivileged read-only */
  ILLOP 58, csrr t1, 0x5C0       /* custom, supervisor */
  ILLOP 59, csrw 0x101, zero

  /* S mode: every M-mode register is illegal. */
  csrw mcounteren, zero
  csrw scounteren, zero
  ENTER_PRIV 1, smode1
smode1:
  ILLOP 60, csrr t1, mstatus
  ILLOP 61, csrr t1, misa
  ILLOP 62, csrw medeleg, zero
  ILLOP 63, csrr t1, mideleg
  ILLOP 64, csrr t1, mie
  ILLOP 65, csrr t1, mtvec
  ILLOP 66, csrr t1, mcounteren
  ILLOP 67, csrr t1, mscratch
  ILLOP 68, csrr t1, mepc
  ILLOP 69, csrr t1, mcause
  ILLOP 70, csrr t1, mtval
  ILLOP 71, csrr t1, mip
  ILLOP 72, csrr t1, menvcfg
  ILLOP 73, csrr t1, mcountinhibit
  ILLOP 74, csrr t1, mhpmevent3
  ILLOP 75, csrr t1, mcycle
  ILLOP 76, csrr t1, minstret
  ILLOP 77, csrr t1, mhpmcounter3
  ILLOP 78, csrr t1, pmpcfg0
  ILLOP 79, csrr t1, pmpaddr0
  ILLOP 80, csrr t1, mvendorid
  ILLOP 81, csrr t1, mhartid
  ILLOP 82, csrr t1, mconfigptr
  /* ... while the S-mode registers are legal. */
  csrr t1, sstatus
  csrr t1, sie
  csrr t1, stvec
  csrr t1, scounteren
  csrr t1, senvcfg
  csrr t1, sscratch
  csrr t1, sepc
  csrr t1, scause
  csrr t1, stval
  csrr t1, sip
  /* Counters with mcounteren clear: illegal in S. */
  ILLOP 83, csrr t1, cycle
  ILLOP 84, csrr t1, time
  ILLOP 85, csrr t1, instret
  ILLOP 86, csrr t1, hpmcounter3
  ILLOP 87, csrr t1, hpmcounter31
  TO_M CAUSE_ECALL_S, mmode1, 88
mmode1:
  /* mcounteren enables TM and HPM17 only. */
  li t0, (1 << 1) | (1 << 17)
  csrw mcounteren, t0
  ENTER_PRIV 1, smode2
smode2:
  RDCNT time
  RDCNT hpmcounter17
  ILLOP 90, csrr t1, cycle
  ILLOP 91, csrr t1, instret
  ILLOP 92, csrr t1, hpmcounter16
  TO_M CAUSE_ECALL_S, mmode2, 93
mmode2:
  /* U mode: with scounteren clear every counter is illegal, also when mcounteren is set;
     every S-mode register is illegal. */
  li t0, -1
  csrw mcounteren, t0
  ENTER_PRIV 0, umode1
umode1:
  ILLOP 100, csrr t1, cycle
  ILLOP 101, csrr t1, time
  ILLOP 102, csrr t1, instret
  ILLOP 103, csrr t1, hpmcounter5
  ILLOP 104, csrr t1, sstatus
  ILLOP 105, csrr t1, sie
  ILLOP 106, csrr t1, stvec
  ILLOP 107, csrr t1, scounteren
  ILLOP 108, csrr t1, senvcfg
  ILLOP 109, csrr t1, sscratch
  ILLOP 110, csrr t1, sepc
  ILLOP 111, csrr t1, scause
  ILLOP 112, csrr t1, stval
  ILLOP 113, csrr t1, sip
  ILLOP 114, csrr t1, satp
  ILLOP 115, csrr t1, mstatus
  TO_M CAUSE_ECALL_U, mmode3, 116
mmode3:
  /* scounteren enables CY and IR; mcounteren IR only: U reads instret alone. */
  li t0, (1 << 0) | (1 << 2)
  csrw scounteren, t0
  li t0, (1 << 2)
  csrw mcounteren, t0
  ENTER_PRIV 0, umode2
umode2:
  RDCNT instret
  ILLOP 120, csrr t1, cycle
  ILLOP 121, csrr t1, time
  /* ... and both set: every counter view is legal in U, still read-only. */
  TO_M CAUSE_ECALL_U, mmode4, 122
mmode4:
  li t0, -1
  csrw mcounteren, t0
  csrw scounteren, t0
  ENTER_PRIV 0, umode3
umode3:
  RDCNT cycle
  RDCNT time
  RDCNT instret
  RDCNT hpmcounter3
  RDCNT hpmcounter31
  ILLOP 130, csrw cycle, zero
  ILLOP 131, csrrs t1, instret, t0
  TO_M CAUSE_ECALL_U, mmode5, 132
mmode5:
  csrw mcounteren, zero
  csrw scounteren, zero
  csrw medeleg, zero
  csrw mideleg, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
