/* ASIDs, global pages and every sfence.vma operand form. Two address spaces (ASID 1 and 2)
 * map the same VA to different pages, and both map a global page. Switching satp between them
 * needs no fence (entries carry the ASID); after each PTE change the program executes the
 * fence form that covers it (rs1 = VA and rs2 = ASID, rs1 = VA, rs2 = ASID, neither; in M and
 * in S) and checks that the new mapping is used. Loads are made from M mode with MPRV and
 * MPP = S, so they use the current translation. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_A 0x80600000
#define PA_B 0x80601000
#define PA_C 0x80602000
#define PA_D 0x80603000
#define PA_E 0x80604000
#define VA_X VM_4K_BASE
#define VA_G (VM_4K_BASE + 4096)

/* reg = the translated doubleword at va (M mode, MPRV with MPP = S). Uses t0. */
.macro LD_VA reg, va
  li t0, 0x1800
  csrc mstatus, t0
  li t0, (1 << 11) | ST_MPRV
  csrs mstatus, t0
  li \reg, \va
  ld \reg, 0(\reg)
  li t0, ST_MPRV
  csrc mstatus, t0
.endm

.macro CHECK_VA va, val, code
  LD_VA t4, \va
  CHECK_EQ t4, \val, \code
.endm

.macro SATP root, asid
  la t0, \root
  srli t0, t0, 12
  li t1, SATP_SV39 | ((\asid) << 44)
  or t0, t0, t1
  csrw satp, t0
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* values of the five pages */
  li t3, PA_A
  li t4, 0xA
  sd t4, 0(t3)
  li t3, PA_B
  li t4, 0xB
  sd t4, 0(t3)
  li t3, PA_C
  li t4, 0xC
  sd t4, 0(t3)
  li t3, PA_D
  li t4, 0xD
  sd t4, 0(t3)
  li t3, PA_E
  li t4, 0xE
  sd t4, 0(t3)
  /* ASID 1: vm_root, vm_l1, vm_l0; ASID 2: vm_root2, vm_l1b, vm_l0b */
  VM_BASE_MAP vm_root
  VM_SET_PA vm_l0, 0, PA_A, PTE_LEAF|PTE_R|PTE_W
  VM_SET_PA vm_l0, 1, PA_C, PTE_LEAF|PTE_R|PTE_W|PTE_G
  VM_SET_PA vm_root2, 2, 0x80000000, PTE_LEAF|PTE_RWX
  VM_PTR vm_root2, 0, vm_l1b
  VM_PTR vm_l1b, 1, vm_l0b
  VM_SET_PA vm_l0b, 0, PA_B, PTE_LEAF|PTE_R|PTE_W
  VM_SET_PA vm_l0b, 1, PA_C, PTE_LEAF|PTE_R|PTE_W|PTE_G
  VM_ON vm_root, 1
  CHECK_VA VA_X, 0xA, 10
  CHECK_VA VA_G, 0xC, 11
  SATP vm_root2, 2
  CHECK_VA VA_X, 0xB, 12
  CHECK_VA VA_G, 0xC, 13
  SATP vm_root, 1
  CHECK_VA VA_X, 0xA, 14
  /* rs1 = VA, rs2 = ASID */
  VM_SET_PA vm_l0, 0, PA_D, PTE_LEAF|PTE_R|PTE_W
  li a1, VA_X
  li a2, 1
  sfence.vma a1, a2
  CHECK_VA VA_X, 0xD, 15
  /* rs1 = VA, rs2 = x0, executed in S */
  VM_SET_PA vm_l0, 0, PA_A, PTE_LEAF|PTE_R|PTE_W
  li a1, VA_X
  la s0, s_fence_va
  RUN_AT 1, s0
  CHECK_VA VA_X, 0xA, 16
  /* rs1 = x0, rs2 = ASID 2 while ASID 1 is current, then switch */
  VM_SET_PA vm_l0b, 0, PA_D, PTE_LEAF|PTE_R|PTE_W
  li a2, 2
  sfence.vma zero, a2
  CHECK_VA VA_X, 0xA, 17
  SATP vm_root2, 2
  CHECK_VA VA_X, 0xD, 18
  /* global page changed in both spaces: rs1 = VA, rs2 = x0 covers global entries */
  VM_SET_PA vm_l0, 1, PA_E, PTE_LEAF|PTE_R|PTE_W|PTE_G
  VM_SET_PA vm_l0b, 1, PA_E, PTE_LEAF|PTE_R|PTE_W|PTE_G
  li a1, VA_G
  sfence.vma a1, zero
  CHECK_VA VA_G, 0xE, 19
  SATP vm_root, 1
  CHECK_VA VA_G, 0xE, 20
  /* rs1 = x0, rs2 = x0 in S, after changes in both spaces */
  VM_SET_PA vm_l0, 0, PA_B, PTE_LEAF|PTE_R|PTE_W
  VM_SET_PA vm_l0b, 0, PA_C, PTE_LEAF|PTE_R|PTE_W
  la s0, s_fence_all
  RUN_AT 1, s0
  CHECK_VA VA_X, 0xB, 21
  SATP vm_root2, 2
  CHECK_VA VA_X, 0xC, 22
  /* rs1 = VA, rs2 = ASID in S for the current space */
  VM_SET_PA vm_l0b, 0, PA_E, PTE_LEAF|PTE_R|PTE_W
  li a1, VA_X
  li a2, 2
  la s0, s_fence_va_asid
  RUN_AT 1, s0
  CHECK_VA VA_X, 0xE, 23
  /* a page made invalid and fenced faults */
  VM_CLR vm_l0b, 0
  li a1, VA_X
  li a2, 2
  sfence.vma a1, a2
  li s1, VA_X
  EXPECT_FAULT CAUSE_LOAD_PAGE, .Linval_done, 3, s1
  LD_VA t4, VA_X
  li a0, 24
  j wk_fail
.Linval_done:
  li t0, ST_MPRV | 0x1800
  csrc mstatus, t0
  csrw satp, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

s_fence_va:
  sfence.vma a1, zero
  VM_RET 1
s_fence_all:
  sfence.vma
  VM_RET 1
s_fence_va_asid:
  sfence.vma a1, a2
  VM_RET 1

  VM_TABLES
  .balign 4096
vm_l1b:
  .space 4096
vm_l0b:
  .space 4096
