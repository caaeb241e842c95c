/* Shared definitions of the test programs (assembly and C).
 *
 * Testbench device (non-cacheable, served by the AXI memory agent), base WK_TBDEV_BASE:
 *   0x00 CONSOLE   W   low byte is appended to the test log (line buffered)
 *   0x08 CYCLE     R   free-running core-cycle counter (64 bit)
 *   0x10 IRQ_DELAY W   delay in core cycles applied to the following IRQ_SET/IRQ_CLR writes
 *   0x18 IRQ_SET   W   mask of interrupt lines to raise after the delay
 *   0x20 IRQ_CLR   W   mask of interrupt lines to lower after the delay
 *   0x28 IRQ_LEVEL R   current level of the interrupt lines
 *   0x30 SCRATCH   RW  8-byte scratch register, any access size
 *   0x38 QREQ      W   1 requests a quiesce (QREQn low), 0 releases it
 *   0x40 QSTATUS   R   {QACTIVE, QDENY, not QACCEPTn, not QREQn} in bits 3..0
 *   0x48 BUSERR_IRQ R  level of the core's bus-error interrupt output (bit 0)
 *   0x50 RDERR_SKIP W  read bursts of the armed line answered normally first
 *   0x58 RDERR_LINE W  arms one SLVERR read burst (every beat) of this line address
 *   0x60 QCOUNT    R   quiesce denials in [63:32], acceptances in [31:0]
 *   0x68 QREQ_IRQ  W   request a quiesce and raise the lines of the mask in the same core
 *                      cycle, IRQ_DELAY cycles after the write
 *   0x70 BHOLD     W   hold every AXI write response for the given number of AXI cycles
 *   0x88 RHOLD     R   reads held by +axi_rhold: answered in [63:32], accepted in [31:0]
 *   0x90 WCOUNT    RW  a write (any size, any data) adds one; a read returns the count
 * Interrupt line bits: 0 machine external, 1 supervisor external, 2 machine timer,
 * 3 machine software.
 *
 * End of test: a store of (code << 1 | 1) to the symbol tohost; code 0 passes.
 * Register t6 (x31) is reserved for the checking macros; a0 carries the fail code.
 */
#ifndef WK_TEST_H
#define WK_TEST_H

#define WK_TBDEV_BASE 0x11000000
#define WK_TBDEV_CONSOLE 0x00
#define WK_TBDEV_CYCLE 0x08
#define WK_TBDEV_IRQ_DELAY 0x10
#define WK_TBDEV_IRQ_SET 0x18
#define WK_TBDEV_IRQ_CLR 0x20
#define WK_TBDEV_IRQ_LEVEL 0x28
#define WK_TBDEV_SCRATCH 0x30
#define WK_TBDEV_QREQ 0x38
#define WK_TBDEV_QSTATUS 0x40
#define WK_TBDEV_BUSERR_IRQ 0x48
#define WK_TBDEV_RDERR_SKIP 0x50
#define WK_TBDEV_RDERR_LINE 0x58
#define WK_TBDEV_QCOUNT 0x60
#define WK_TBDEV_QREQ_IRQ 0x68
#define WK_TBDEV_BHOLD 0x70
#define WK_TBDEV_RHOLD 0x88
#define WK_TBDEV_WCOUNT 0x90

#define WK_IRQ_M_EXT 0x1
#define WK_IRQ_S_EXT 0x2
#define WK_IRQ_M_TIMER 0x4
#define WK_IRQ_M_SOFT 0x8

/* Addresses whose AXI accesses the testbench answers with an error response. */
#define WK_SLVERR_BASE 0xF0000000
#define WK_DECERR_BASE 0xF0010000
#define WK_DEV_DECERR_BASE 0x20000000

/* Exception and interrupt causes (privileged architecture, mcause). */
#define CAUSE_MISALIGNED_FETCH 0
#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ILLEGAL_INSN 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_MISALIGNED_LOAD 4
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_MISALIGNED_STORE 6
#define CAUSE_STORE_ACCESS 7
#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_S 9
#define CAUSE_ECALL_M 11
#define IRQ_CAUSE(n) (0x8000000000000000 | (n))
#define IRQ_SSI 1
#define IRQ_MSI 3
#define IRQ_STI 5
#define IRQ_MTI 7
#define IRQ_SEI 9
#define IRQ_MEI 11

/* Fields of the trap expectation block wk_exp (see crt0.S). */
#define EXP_CAUSE 0
#define EXP_EPC 8
#define EXP_TVAL 16
#define EXP_TVAL_CHECK 24
#define EXP_RESUME 32
#define EXP_PRIV 40
#define EXP_COUNT 48
#define EXP_IRQ_CLR 56
#define EXP_NEXT_CAUSE 64
#define EXP_NEXT_CLR 72
#define EXP_NONE (-2)
#define EXP_ANY (-1)

/* Fail codes raised by the trap handlers. */
#define FAIL_UNEXPECTED_TRAP 0x700
#define FAIL_TRAP_EPC 0x7E0
#define FAIL_TRAP_TVAL 0x7E1
#define FAIL_TIMEOUT 0x7E2

#ifdef __ASSEMBLER__

/* Traffic until a reset: a load and a store per 64-byte line of the buffer whose address is
 * in register base (bytes long), over and over; never falls through. Uses s2, t0, t1, t2. */
.macro LINE_TRAFFIC_FOREVER base, bytes
  li s2, 0
.Ltraffic_pass\@:
  mv t0, \base
  li t1, \bytes
  add t1, t0, t1
.Ltraffic_line\@:
  ld t2, 0(t0)
  add t2, t2, s2
  sd t2, 32(t0)
  addi t0, t0, 64
  bltu t0, t1, .Ltraffic_line\@
  addi s2, s2, 1
  j .Ltraffic_pass\@
.endm

/* Interrupt latency in a loop (irq_store_loop, irq_dev_loop): the records, the arming, the end
 * of the measurement and the handler. IRQ_LAT_DATA goes into .data; IRQ_LAT_VECTOR sets mtvec
 * to handler and enables the machine external interrupt; IRQ_LAT_RAISE raises its line `at`
 * cycles after the IRQ_SET write (s2: mcycle before it, for the handler). Both use t0. */
.macro IRQ_LAT_DATA
irq_count:
  .dword 0
irq_lat:
  .dword 0
irq_epc:
  .dword 0
.endm

.macro IRQ_LAT_VECTOR handler
  la t0, \handler
  csrw mtvec, t0
  li t0, 1 << IRQ_MEI
  csrw mie, t0
.endm

.macro IRQ_LAT_RAISE at
  li t0, \at
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  csrsi mstatus, 8
  /* The line rises `at` cycles after the IRQ_SET write reaches the device, which is after
   * this read: the latency measured is never less than the core's. */
  csrr s2, mcycle
  li t0, WK_IRQ_M_EXT
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
.endm

/* After the loop: waits for the interrupt (an interrupt held off by the loop is taken here at
 * the latest; fail 1 if none), restores the default trap entry, reports the latency as the
 * PERF figure name/unit (labels) with its bound, fail 2 above it. */
.macro IRQ_LAT_END name, unit, bound
  li t0, 100000
.Lirq_wait\@:
  la t1, irq_count
  ld t1, 0(t1)
  bnez t1, .Lirq_taken\@
  addi t0, t0, -1
  bnez t0, .Lirq_wait\@
  li a0, 1
  j wk_fail
.Lirq_taken\@:
  csrci mstatus, 8
  csrw mie, zero
  la t0, wk_mtrap_entry
  csrw mtvec, t0
  la a0, \name
  la t0, irq_lat
  ld a1, 0(t0)
  la a2, \unit
  li a3, \bound
  call wk_report_max
  la t0, irq_lat
  ld t1, 0(t0)
  li t2, \bound
  bleu t1, t2, .Lirq_in_bound\@
  li a0, 2
  j wk_fail
.Lirq_in_bound\@:
.endm

/* One interrupt (fail code_count) taken inside the loop, mepc in [first, end) (fail code_epc). */
.macro IRQ_LAT_CHECK_ONE first, end, code_count, code_epc
  la t0, irq_count
  ld t1, 0(t0)
  CHECK_EQ t1, 1, \code_count
  la t0, irq_epc
  ld t1, 0(t0)
  la t2, \first
  bltu t1, t2, .Lirq_epc_bad\@
  la t2, \end
  bltu t1, t2, .Lirq_epc_ok\@
.Lirq_epc_bad\@:
  li a0, \code_epc
  j wk_fail
.Lirq_epc_ok\@:
.endm

/* Handler of the external interrupt: records the latency (mcycle - s2 - at), mepc and the
 * count, lowers the line and waits until it reads low. Uses t2, t5, t6 only. */
.macro IRQ_LAT_HANDLER name, at
  .balign 64
\name:
  csrr t5, mcycle
  csrr t6, mcause
  li t2, IRQ_CAUSE(IRQ_MEI)
  bne t6, t2, .Lirq_bad\@
  sub t5, t5, s2
  addi t5, t5, -\at
  la t6, irq_lat
  sd t5, 0(t6)
  csrr t5, mepc
  la t6, irq_epc
  sd t5, 0(t6)
  la t6, irq_count
  ld t5, 0(t6)
  addi t5, t5, 1
  sd t5, 0(t6)
  li t6, WK_TBDEV_BASE
  sd zero, WK_TBDEV_IRQ_DELAY(t6)
  li t5, WK_IRQ_M_EXT
  sd t5, WK_TBDEV_IRQ_CLR(t6)
.Lirq_low\@:
  ld t2, WK_TBDEV_IRQ_LEVEL(t6)
  andi t2, t2, WK_IRQ_M_EXT
  bnez t2, .Lirq_low\@
  mret
.Lirq_bad\@:
  andi a0, t6, 0xFF
  addi a0, a0, FAIL_UNEXPECTED_TRAP
  j wk_fail
.endm

/* Fails with code when reg differs from the immediate value. */
.macro CHECK_EQ reg, val, code
  li t6, \val
  beq \reg, t6, .Lchk_ok\@
  li a0, \code
  j wk_fail
.Lchk_ok\@:
.endm

/* Fails with code when the two registers differ. */
.macro CHECK_REG a, b, code
  beq \a, \b, .Lchkr_ok\@
  li a0, \code
  j wk_fail
.Lchkr_ok\@:
.endm

/* Arms the handler for one trap: cause, PC of the trapping instruction (label or EXP_ANY
 * through t5), and the PC to resume at (0: the next instruction). Uses t5 and t6. */
.macro EXPECT_TRAP cause, epc_label, resume_label
  la t6, wk_exp
  li t5, \cause
  sd t5, EXP_CAUSE(t6)
  la t5, \epc_label
  sd t5, EXP_EPC(t6)
  la t5, \resume_label
  sd t5, EXP_RESUME(t6)
  sd zero, EXP_TVAL_CHECK(t6)
  li t5, -1
  sd t5, EXP_PRIV(t6)
.endm

/* Adds an mtval/stval check to the armed expectation. */
.macro EXPECT_TVAL reg
  la t6, wk_exp
  sd \reg, EXP_TVAL(t6)
  li t5, 1
  sd t5, EXP_TVAL_CHECK(t6)
.endm

/* The handler resumes in privilege priv (0 U, 1 S, 3 M). */
.macro EXPECT_PRIV priv
  la t6, wk_exp
  li t5, \priv
  sd t5, EXP_PRIV(t6)
.endm

/* Arms the handler for one interrupt with the given cause; the handler writes clr_mask to
 * IRQ_CLR and waits for the lines to drop. */
.macro EXPECT_IRQ cause, clr_mask
  la t6, wk_exp
  li t5, \cause
  sd t5, EXP_CAUSE(t6)
  li t5, -1
  sd t5, EXP_EPC(t6)
  sd t5, EXP_PRIV(t6)
  sd zero, EXP_TVAL_CHECK(t6)
  sd zero, EXP_RESUME(t6)
  li t5, \clr_mask
  sd t5, EXP_IRQ_CLR(t6)
.endm

/* Queues a second interrupt expectation, armed when the current one is consumed. */
.macro EXPECT_NEXT_IRQ cause, clr_mask
  la t6, wk_exp
  li t5, \cause
  sd t5, EXP_NEXT_CAUSE(t6)
  li t5, \clr_mask
  sd t5, EXP_NEXT_CLR(t6)
.endm

/* Fails with code unless the armed expectation was consumed (the trap happened). */
.macro CHECK_TRAPPED code
  la t6, wk_exp
  ld t6, EXP_CAUSE(t6)
  addi t6, t6, 2
  beqz t6, .Lchkt_ok\@
  li a0, \code
  j wk_fail
.Lchkt_ok\@:
.endm

/* Writes a device register: reg offset, value register. Uses t6. */
.macro TBDEV_WRITE off, reg
  li t6, WK_TBDEV_BASE
  sd \reg, \off(t6)
.endm

/* Waits until the trap count reaches count, at most 200000 iterations. */
.macro WAIT_TRAPS count, code
  li t5, 200000
.Lwait\@:
  la t6, wk_exp
  ld t6, EXP_COUNT(t6)
  li a0, \count
  bge t6, a0, .Lwait_done\@
  addi t5, t5, -1
  bnez t5, .Lwait\@
  li a0, \code
  j wk_fail
.Lwait_done\@:
.endm

/* Enters a lower privilege at label: priv 1 S, 0 U. Uses t5, t6. */
.macro ENTER_PRIV priv, label
  li t6, 0x1800
  csrc mstatus, t6
  li t6, (\priv << 11)
  csrs mstatus, t6
  la t5, \label
  csrw mepc, t5
  mret
.endm

#else

#include <stdint.h>

#define WK_TBDEV_REG(off) (*(volatile uint64_t *)(uintptr_t)(WK_TBDEV_BASE + (off)))

void wk_putc(int c);
void wk_puts(const char *s);
void wk_putu(uint64_t v);
/* PERF lines: wk_report judges figure >= target (0: printed only), wk_report_max
   figure <= target; the top-level test flow judges them (see wk_lib.c). */
void wk_report(const char *name, uint64_t figure, const char *unit, uint64_t target);
void wk_report_max(const char *name, uint64_t figure, const char *unit, uint64_t target);
void wk_fail(uint64_t code) __attribute__((noreturn));
void wk_pass(void) __attribute__((noreturn));

/* The memory clobber keeps the compiler from moving loads, stores and calls across a
   counter read, so that a timed region holds exactly the code written between two reads. */
static inline uint64_t wk_rdcycle(void) {
  uint64_t v;
  __asm__ volatile("csrr %0, mcycle" : "=r"(v) : : "memory");
  return v;
}

static inline uint64_t wk_rdinstret(void) {
  uint64_t v;
  __asm__ volatile("csrr %0, minstret" : "=r"(v) : : "memory");
  return v;
}

#endif
#endif
