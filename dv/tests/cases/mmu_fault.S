/* Every page-fault cause under Sv39, each precise with its xtval: invalid PTE, W without R,
 * reserved bits, A clear, D clear on a store, no R for a load (and LR), no W for a store (and
 * SC, AMO), no X for a fetch, U pages from S without SUM and S pages from U, S fetch from a U
 * page, a pointer at level 0, a pointer with A set, misaligned 2 MiB and 1 GiB superpages and
 * non-canonical addresses; SLVERR and DECERR on a PTE read raise the access fault of the load,
 * store or fetch that walked. Traps go to M (Bare), which checks cause and mtval and resumes in
 * S or U. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_PG 0x80600000
#define PG(i) (VM_4K_BASE + (i) * 4096)

/* access at va (a register set from the immediate) must raise cause; resume in priv */
.macro FAULT cause, va, priv, code, insn:vararg
  li s1, \va
  EXPECT_FAULT \cause, .Lr\@, \priv, s1
  \insn
  li a0, \code
  j wk_fail
.Lr\@:
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  VM_BASE_MAP vm_root
  VM_SET_PA vm_l0, 0, (PA_PG+0*4096), PTE_LEAF|PTE_R|PTE_W
  VM_SET_PA vm_l0, 1, (PA_PG+1*4096), PTE_A|PTE_D|PTE_R|PTE_W
  VM_SET_PA vm_l0, 2, (PA_PG+2*4096), PTE_LEAF|PTE_R
  VM_SET_PA vm_l0, 3, (PA_PG+3*4096), PTE_LEAF|PTE_X
  VM_SET_PA vm_l0, 4, (PA_PG+4*4096), PTE_LEAF|PTE_W
  VM_SET_PA vm_l0, 5, (PA_PG+5*4096), PTE_V|PTE_D|PTE_R|PTE_W
  VM_SET_PA vm_l0, 6, (PA_PG+6*4096), PTE_V|PTE_A|PTE_R|PTE_W
  VM_SET_PA vm_l0, 7, (PA_PG+7*4096), PTE_LEAF|PTE_R|PTE_W|PTE_X|PTE_U
  VM_SET_PA vm_l0, 8, (PA_PG+8*4096), PTE_LEAF|PTE_R|PTE_W
  /* page 9: bit 63 (Svnapot N) set, not implemented: reserved */
  li t3, PA_PG + 9*4096
  VM_SET vm_l0, 9, t3, PTE_LEAF|PTE_R
  la t0, vm_l0
  ld t1, 9*8(t0)
  li t2, 1
  slli t2, t2, 63
  or t1, t1, t2
  sd t1, 9*8(t0)
  /* page 10: a pointer at level 0 */
  VM_PTR vm_l0, 10, vm_l0
  /* 2 MiB index 3: leaf with a PPN not 2 MiB aligned; index 4: pointer with A set */
  VM_SET_PA vm_l1, 3, 0x80601000, PTE_LEAF|PTE_R|PTE_W
  VM_PTR vm_l1, 4, vm_l0
  la t0, vm_l1
  ld t1, 4*8(t0)
  ori t1, t1, PTE_A
  sd t1, 4*8(t0)
  /* 2 MiB index 5 and 6: pointers to last-level tables in the SLVERR and DECERR windows */
  li t3, WK_SLVERR_BASE
  VM_SET vm_l1, 5, t3, PTE_V
  li t3, WK_DECERR_BASE
  VM_SET vm_l1, 6, t3, PTE_V
  /* 1 GiB index 3 (VA 0xC000_0000): leaf with a PPN not 1 GiB aligned */
  VM_SET_PA vm_root, 3, 0x80200000, PTE_LEAF|PTE_R|PTE_W
  VM_ON vm_root, 3
  la s0, s_code
  RUN_AT 1, s0
  VM_UVA s0, u_code
  RUN_AT 0, s0
  csrw satp, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

s_code:
  /* valid page: loads and stores work */
  li t3, PG(0)
  sd t3, 0(t3)
  ld t4, 0(t3)
  CHECK_REG t3, t4, 20
  FAULT CAUSE_LOAD_PAGE, PG(1), 1, 21, ld t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, PG(1)+8, 1, 22, sd t4, 0(s1)
  FAULT CAUSE_FETCH_PAGE, PG(1), 1, 23, jalr s1
  FAULT CAUSE_STORE_PAGE, PG(2)+16, 1, 24, sd t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, PG(2)+24, 1, 25, amoadd.d t4, t4, (s1)
  FAULT CAUSE_STORE_PAGE, PG(2)+32, 1, 26, sc.d t4, t4, (s1)
  li t3, PG(2)
  ld t4, 0(t3)
  FAULT CAUSE_LOAD_PAGE, PG(3)+8, 1, 27, ld t4, 0(s1)
  FAULT CAUSE_LOAD_PAGE, PG(3)+16, 1, 28, lr.d t4, (s1)
  FAULT CAUSE_LOAD_PAGE, PG(4), 1, 29, ld t4, 0(s1)
  FAULT CAUSE_LOAD_PAGE, PG(5)+40, 1, 30, lw t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, PG(6)+48, 1, 31, sw t4, 0(s1)
  li t3, PG(6)
  ld t4, 0(t3)
  FAULT CAUSE_LOAD_PAGE, PG(7)+8, 1, 32, ld t4, 0(s1)
  FAULT CAUSE_FETCH_PAGE, PG(7), 1, 33, jalr s1
  FAULT CAUSE_FETCH_PAGE, PG(8), 1, 34, jalr s1
  FAULT CAUSE_LOAD_PAGE, PG(9), 1, 35, ld t4, 0(s1)
  FAULT CAUSE_LOAD_PAGE, PG(10), 1, 36, ld t4, 0(s1)
  FAULT CAUSE_LOAD_PAGE, 0x00600000, 1, 37, ld t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, 0x00800010, 1, 38, sd t4, 0(s1)
  FAULT CAUSE_LOAD_PAGE, 0xC0000000, 1, 39, ld t4, 0(s1)
  FAULT CAUSE_LOAD_PAGE, 0x0000004000000000, 1, 40, ld t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, 0xFFFFFF8000000000-0x1000000000, 1, 41, sd t4, 0(s1)
  FAULT CAUSE_FETCH_PAGE, 0x0000008000000000, 1, 42, jalr s1
  FAULT CAUSE_LOAD_ACCESS, 0x00A01008, 1, 43, ld t4, 0(s1)
  FAULT CAUSE_STORE_ACCESS, 0x00A02010, 1, 44, sd t4, 0(s1)
  FAULT CAUSE_FETCH_ACCESS, 0x00C03000, 1, 45, jalr s1
  VM_RET 1

u_code:
  FAULT CAUSE_LOAD_PAGE, 0x80001000, 0, 50, ld t4, 0(s1)
  FAULT CAUSE_FETCH_PAGE, 0x80000000, 0, 51, jalr s1
  FAULT CAUSE_STORE_PAGE, PG(0), 0, 52, sd t4, 0(s1)
  li t3, PG(7)
  sd t3, 0(t3)
  VM_RET 0

  VM_TABLES
