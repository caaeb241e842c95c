/* Hardware A/D update (Svadu) against the Svade faults of menvcfg.ADUE = 0. With ADUE = 0 a
 * leaf with A clear, or D clear for a store, is a page fault and the PTE is left alone; with
 * ADUE = 1 a load or fetch sets A, a store or AMO sets A and D, and an access that fails its
 * permissions faults without setting A. Then: a PTE rewritten by a store and fenced between
 * two accesses (the second access walks the new PTE and sets its A/D bits), a store to a page
 * whose PTE was just stored (its line dirty in the D-cache), an entry already in the TLBs
 * without A (fetched under ADUE = 0) used after ADUE is set, an update that PMP refuses (the
 * leaf table read-only: the access fault of the load, A left clear, also for a TLB entry that
 * was waiting for the update), and the PTE values read back through the identity map after
 * each step. Everything runs in S mode; M toggles ADUE and the PMP entries. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_PG 0x80600000
#define PG(i) (VM_4K_BASE + (i) * 4096)
#define PTE_AD (PTE_A | PTE_D)

/* access at va (a register set from the immediate) must raise cause; resume in S */
.macro FAULT cause, va, code, insn:vararg
  li s1, \va
  EXPECT_FAULT \cause, .Lr\@, 1, s1
  \insn
  li a0, \code
  j wk_fail
.Lr\@:
.endm

/* the A and D bits of vm_l0[idx] must be ad */
.macro CHECK_AD idx, ad, code
  la t0, vm_l0
  ld t4, (\idx) * 8(t0)
  andi t4, t4, PTE_AD
  CHECK_EQ t4, \ad, \code
.endm

/* menvcfg.ADUE (bit 61) set or cleared from M */
.macro ADUE_SET
  li t0, 1
  slli t0, t0, 61
  csrs menvcfg, t0
.endm
.macro ADUE_CLR
  li t0, 1
  slli t0, t0, 61
  csrc menvcfg, t0
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* the first doubleword of data page i is 0x100 + i */
  li t3, PA_PG
  li t4, 0x100
  li t5, 12
1:
  sd t4, 0(t3)
  li t0, 4096
  add t3, t3, t0
  addi t4, t4, 1
  addi t5, t5, -1
  bnez t5, 1b
  VM_BASE_MAP vm_root
  VM_SET_PA vm_l0, 0, (PA_PG+0*4096), PTE_V|PTE_R|PTE_W
  VM_SET_PA vm_l0, 1, (PA_PG+1*4096), PTE_V|PTE_A|PTE_R|PTE_W
  VM_SET_PA vm_l0, 2, (PA_PG+2*4096), PTE_V|PTE_R|PTE_W
  VM_SET_PA vm_l0, 3, (PA_PG+3*4096), PTE_V|PTE_R
  VM_SET_PA vm_l0, 4, (PA_PG+4*4096), PTE_V|PTE_X
  VM_SET_PA vm_l0, 5, (PA_PG+5*4096), PTE_V|PTE_R|PTE_W
  VM_SET_PA vm_l0, 6, (PA_PG+6*4096), PTE_LEAF|PTE_R|PTE_W
  VM_SET_PA vm_l0, 7, (PA_PG+7*4096), PTE_LEAF|PTE_R|PTE_W
  VM_SET_PA vm_l0, 9, (PA_PG+9*4096), PTE_V|PTE_R|PTE_W
  VM_SET_PA vm_l0, 12, (PA_PG+10*4096), PTE_V|PTE_R|PTE_W
  /* page 10: the code page x_page (a ret), executable, A clear */
  la t3, x_page
  VM_SET vm_l0, 10, t3, PTE_V|PTE_X
  VM_ON vm_root, 1
  /* ADUE = 0 (its reset value): Svade faults */
  csrr t4, menvcfg
  srli t4, t4, 61
  andi t4, t4, 1
  CHECK_EQ t4, 0, 10
  la s0, s_svade
  RUN_AT 1, s0
  ADUE_SET
  csrr t4, menvcfg
  srli t4, t4, 61
  CHECK_EQ t4, 1, 11
  la s0, s_svadu
  RUN_AT 1, s0
  ADUE_CLR
  la s0, s_svade2
  RUN_AT 1, s0
  ADUE_SET
  la s0, s_rewrite
  RUN_AT 1, s0
  /* PMP: entry 0 NAPOT over vm_l0 (4 KiB) read-only, entry 7 everything RWX */
  la t0, vm_l0
  srli t0, t0, 2
  ori t0, t0, 0x1FF
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1F00000000000019
  csrw pmpcfg0, t0
  la s0, s_pmp_ad
  RUN_AT 1, s0
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  ADUE_CLR
  csrw satp, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

s_svade:
  FAULT CAUSE_LOAD_PAGE, PG(0), 20, ld t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, PG(1)+8, 21, sd t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, PG(1)+16, 22, amoadd.d t4, t4, (s1)
  FAULT CAUSE_FETCH_PAGE, PG(10), 23, jalr s1
  CHECK_AD 0, 0, 24
  CHECK_AD 1, PTE_A, 25
  CHECK_AD 10, 0, 26
  /* page 1 has A: loads work, and leave D clear */
  li t3, PG(1)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x101, 27
  CHECK_AD 1, PTE_A, 28
  /* page 12: its entry (A clear) is in the DTLB after this fault */
  FAULT CAUSE_LOAD_PAGE, PG(12)+8, 29, ld t4, 0(s1)
  VM_RET 1

s_svadu:
  /* a load sets A only */
  li t3, PG(0)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x100, 30
  CHECK_AD 0, PTE_A, 31
  /* a store to that page sets D */
  li t4, 0x200
  sd t4, 8(t3)
  CHECK_AD 0, PTE_AD, 32
  ld t4, 8(t3)
  CHECK_EQ t4, 0x200, 33
  /* a store to a page with A and D clear sets both */
  li t3, PG(2)
  li t4, 0x202
  sd t4, 8(t3)
  CHECK_AD 2, PTE_AD, 34
  /* page 1 (A set, D clear, its D fault seen under ADUE = 0): an AMO sets D */
  li t3, PG(1)
  li t4, 5
  amoadd.d t5, t4, (t3)
  CHECK_EQ t5, 0x101, 35
  CHECK_AD 1, PTE_AD, 36
  ld t4, 0(t3)
  CHECK_EQ t4, 0x106, 37
  /* read-only page: a load sets A, a store faults on W and leaves D clear */
  li t3, PG(3)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x103, 38
  CHECK_AD 3, PTE_A, 39
  FAULT CAUSE_STORE_PAGE, PG(3)+8, 40, sd t4, 0(s1)
  CHECK_AD 3, PTE_A, 41
  /* execute-only page: a load faults (no MXR) and A stays clear */
  FAULT CAUSE_LOAD_PAGE, PG(4), 42, ld t4, 0(s1)
  CHECK_AD 4, 0, 43
  /* the code page, whose ITLB entry without A was filled under ADUE = 0: a fetch sets A */
  li t3, PG(10)
  jalr t3
  CHECK_AD 10, PTE_A, 44
  /* page 9: an LR sets A, the SC sets D */
  li t3, PG(9)
  lr.d t4, (t3)
  CHECK_EQ t4, 0x109, 45
  li t5, 0x309
  sc.d t6, t5, (t3)
  CHECK_EQ t6, 0, 46
  CHECK_AD 9, PTE_AD, 47
  VM_RET 1

s_svade2:
  /* ADUE = 0 again: page 5 has A clear */
  FAULT CAUSE_LOAD_PAGE, PG(5)+16, 50, lw t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, PG(5)+24, 51, sw t4, 0(s1)
  CHECK_AD 5, 0, 52
  VM_RET 1

s_rewrite:
  /* page 5 under ADUE = 1 */
  li t3, PG(5)
  lw t4, 16(t3)
  CHECK_AD 5, PTE_A, 60
  /* page 6 maps data page 6; then its PTE is rewritten to data page 11 with A and D clear */
  li t3, PG(6)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x106, 61
  VM_SET_PA vm_l0, 6, (PA_PG+11*4096), PTE_V|PTE_R|PTE_W
  li t3, PG(6)
  sfence.vma t3, zero
  ld t4, 0(t3)
  CHECK_EQ t4, 0x10b, 62
  CHECK_AD 6, PTE_A, 63
  li t4, 0x40b
  sd t4, 16(t3)
  CHECK_AD 6, PTE_AD, 64
  li t5, PA_PG+11*4096
  ld t4, 16(t5)
  CHECK_EQ t4, 0x40b, 65
  /* page 7: its PTE stored (the line dirty in the D-cache) and fenced, then a store at once */
  VM_SET_PA vm_l0, 7, (PA_PG+8*4096), PTE_V|PTE_R|PTE_W
  sfence.vma
  li t3, PG(7)
  li t4, 0x508
  sd t4, 24(t3)
  CHECK_AD 7, PTE_AD, 66
  li t5, PA_PG+8*4096
  ld t4, 24(t5)
  CHECK_EQ t4, 0x508, 67
  ld t4, 0(t5)
  CHECK_EQ t4, 0x108, 68
  VM_RET 1

s_pmp_ad:
  /* the leaf table is read-only for S: the walk reads it, the A update is an access fault */
  FAULT CAUSE_LOAD_ACCESS, PG(12)+8, 70, ld t4, 0(s1)
  FAULT CAUSE_STORE_ACCESS, PG(12)+16, 71, sd t4, 0(s1)
  CHECK_AD 12, 0, 72
  /* pages with A (and D) set still work */
  li t3, PG(0)
  ld t4, 8(t3)
  CHECK_EQ t4, 0x200, 73
  VM_RET 1

  /* a code page of its own: a ret at offset 0 */
  .balign 4096
x_page:
  ret
  .balign 4096

  VM_TABLES
