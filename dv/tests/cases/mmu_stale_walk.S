/* A walk made stale by many generation advances installs nothing (MMU, "sfence.vma, satp and
 * the generation rule"). Two Sv39 address spaces with ASID 1 are alike but for page VA_X:
 * root 1 maps it to PA_A (through L1_A and L0_A), root 2 to PA_B (through L1_B and L0_B). Both
 * map GiB 0 (the testbench device) and GiB 2 (code, data, stack) as global identity leaves, so
 * those TLB entries survive the satp writes and the ASID fences below and no fetch or data
 * access needs a walk meanwhile. The testbench holds every AXI read of root 1's line with the
 * VA_X entry, of L1_A and of L0_A for 700 AXI cycles (+axi_rhold, WK_ARGS_mmu_stale_walk);
 * these lines are evicted from the D-cache first, so the walker reads them over AXI.
 * Per run, in S mode with satp = root 1: a branch that waits for a device read is taken but
 * predicted not taken (its first execution: no BTB entry), and its wrong path loads VA_X,
 * whose walk through root 1 reads the held level-2 entry. The correct path writes satp =
 * root 2 (same ASID) and executes N sfence.vma x0, ASID (N + 1 generation advances), then
 * loads VA_X, waits until every held read has been answered, and loads VA_X again: both must
 * read PA_B's value. The device register RHOLD (held reads answered and accepted) shows that
 * the held read was accepted before the satp write and still unanswered after the last fence,
 * so the walk was in flight across every advance. Runs with N = 7 and N = 15 (8 and 16
 * advances). RHOLD is the testbench's: core only (Spike is handed the device values). */
#include "wk_test.h"
#include "wk_vm.h"

#define VA_X 0x400000000
#define ROOT_2 0x80800000
#define L1_B 0x80801000
#define L0_B 0x80802000
#define ROOT_1 0x80803000
#define L1_A 0x80804000
#define L0_A 0x80805000
#define PA_A 0x80810000
#define PA_B 0x80811000
#define VAL_A 0x254dadda13974fda
#define VAL_B 0x4c28dd809c8a20bd
#define IDX_X 16 /* VA_X[38:30]; VA_X[29:12] is zero */
#define ASID 1
/* Eviction: 32 loads at a 2 KiB stride from EVICT_BUF, at the target line's offset modulo
 * 2 KiB, fill every way of the target's set in either configuration (edge: 8 KiB per way,
 * every fourth load; sensor: 2 KiB per way, every load). */
#define EVICT_BUF 0x80900000
#define EVICT_N 32

/* reg = PTE of a pointer to the table at pa */
.macro PTR_AT reg, pa
  li \reg, ((\pa) >> 2) | PTE_V
.endm

/* *(table + idx * 8) = leaf of pa with flags */
.macro LEAF_AT table, idx, pa, flags
  li t0, (\table) + (\idx) * 8
  li t1, ((\pa) >> 2) | (\flags)
  sd t1, 0(t0)
.endm

.macro EVICT_LINE pa
  li t0, EVICT_BUF + ((\pa) & 0x7C0)
  li t1, EVICT_N
  li t2, 0x800
.Lev\@:
  ld t3, 0(t0)
  add t0, t0, t2
  addi t1, t1, -1
  bnez t1, .Lev\@
.endm

/* Fails with code unless the low (accepted) halves differ and the high (answered) halves are
 * equal: a held read accepted since base and none answered. Uses t0 to t2. */
.macro CHECK_HELD base, now, code
  slli t0, \base, 32
  slli t1, \now, 32
  bgeu t0, t1, .Lheld_bad\@
  srli t0, \base, 32
  srli t1, \now, 32
  beq t0, t1, .Lheld_ok\@
.Lheld_bad\@:
  li a0, \code
  j wk_fail
.Lheld_ok\@:
.endm

/* One run with n fences; fail codes base + 0 to 4. */
.macro STALE_RUN n, base
  /* satp = root 1; the fence orders the table stores before the walks */
  li t0, SATP_SV39 | (ASID << 44) | (ROOT_1 >> 12)
  csrw satp, t0
  sfence.vma
  EVICT_LINE (ROOT_1 + IDX_X * 8)
  EVICT_LINE L1_A
  EVICT_LINE L0_A
  li t0, WK_TBDEV_BASE
  ld s4, WK_TBDEV_RHOLD(t0)
  li s1, VA_X
  li s2, SATP_SV39 | (ASID << 44) | (ROOT_2 >> 12)
  li s3, WK_TBDEV_BASE
  li s9, ASID
  la t0, .Ls_code\@
  RUN_AT 1, t0
  j .Lcheck\@
.Ls_code\@:
  ld t1, WK_TBDEV_RHOLD(s3) /* the device page's translation into the DTLB */
  ld t1, WK_TBDEV_RHOLD(s3) /* at the ROB head, over AXI: the branch resolves late */
  ori t1, t1, 1
  li t2, 3
  div t1, t1, t2
  div t1, t1, t2
  addi t1, t1, 1
  bnez t1, .Ls_taken\@
  ld a5, 0(s1) /* wrong path: the walk of VA_X through root 1 */
.Ls_taken\@:
  ld s7, WK_TBDEV_RHOLD(s3)
  csrw satp, s2
  .rept \n
  sfence.vma zero, s9
  .endr
  ld s8, WK_TBDEV_RHOLD(s3)
  ld s5, 0(s1)
  li t2, 100000
.Ls_wait\@:
  ld t0, WK_TBDEV_RHOLD(s3)
  srli t1, t0, 32
  slli t0, t0, 32
  srli t0, t0, 32
  addi t2, t2, -1
  beqz t2, .Ls_wait_done\@
  bne t0, t1, .Ls_wait\@
.Ls_wait_done\@:
  mv s10, t2
  li t2, 2000
.Ls_delay\@:
  addi t2, t2, -1
  bnez t2, .Ls_delay\@
  ld s6, 0(s1)
  VM_RET 1
.Lcheck\@:
  CHECK_HELD s4, s7, (\base)
  CHECK_HELD s4, s8, (\base + 1)
  li t0, VAL_B
  CHECK_REG s5, t0, (\base + 2)
  CHECK_REG s6, t0, (\base + 3)
  bnez s10, .Lwait_ok\@
  li a0, (\base + 4)
  j wk_fail
.Lwait_ok\@:
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t0, PA_A
  li t1, VAL_A
  sd t1, 0(t0)
  li t0, PA_B
  li t1, VAL_B
  sd t1, 0(t0)
  /* both roots: GiB 0 and GiB 2 global identity; VA_X to PA_A in root 1, PA_B in root 2 */
  LEAF_AT ROOT_1, 0, 0x0, PTE_LEAF | PTE_R | PTE_W | PTE_G
  LEAF_AT ROOT_1, 2, 0x80000000, PTE_LEAF | PTE_RWX | PTE_G
  LEAF_AT ROOT_2, 0, 0x0, PTE_LEAF | PTE_R | PTE_W | PTE_G
  LEAF_AT ROOT_2, 2, 0x80000000, PTE_LEAF | PTE_RWX | PTE_G
  li t0, ROOT_1 + IDX_X * 8
  PTR_AT t1, L1_A
  sd t1, 0(t0)
  li t0, L1_A
  PTR_AT t1, L0_A
  sd t1, 0(t0)
  LEAF_AT L0_A, 0, PA_A, PTE_LEAF | PTE_R | PTE_W
  li t0, ROOT_2 + IDX_X * 8
  PTR_AT t1, L1_B
  sd t1, 0(t0)
  li t0, L1_B
  PTR_AT t1, L0_B
  sd t1, 0(t0)
  LEAF_AT L0_B, 0, PA_B, PTE_LEAF | PTE_R | PTE_W
  STALE_RUN 7, 0x10
  STALE_RUN 15, 0x20
  csrw satp, zero
  sfence.vma
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  VM_TABLES
