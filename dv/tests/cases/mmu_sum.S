/* SUM, MXR and MPRV under Sv39: S loads and stores of a U page fault without SUM and work with
 * it, an S fetch from a U page faults even with SUM; loads from an execute-only page fault
 * without MXR and work with it, in S and in U; M-mode loads and stores with MPRV use the
 * translation and the permissions of MPP (S, then U); a load page fault delegated to S through
 * medeleg reaches the S handler with scause and stval. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_PG 0x80600000
#define PG(i) (VM_4K_BASE + (i) * 4096)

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
  VM_SET_PA vm_l0, 0, (PA_PG+0*4096), PTE_LEAF|PTE_R|PTE_W|PTE_U
  VM_SET_PA vm_l0, 1, (PA_PG+1*4096), PTE_LEAF|PTE_X
  VM_SET_PA vm_l0, 2, (PA_PG+2*4096), PTE_LEAF|PTE_X|PTE_U
  VM_SET_PA vm_l0, 3, (PA_PG+3*4096), PTE_LEAF|PTE_R|PTE_W
  VM_SET_PA vm_l0, 4, (PA_PG+4*4096), PTE_LEAF|PTE_R|PTE_X|PTE_U
  li t3, PA_PG + 1*4096
  li t4, 0x1111
  sd t4, 0(t3)
  li t3, PA_PG + 2*4096
  li t4, 0x2222
  sd t4, 0(t3)
  li t3, PA_PG + 3*4096
  li t4, 0x3333
  sd t4, 0(t3)
  VM_ON vm_root, 5
  la s0, s_code
  RUN_AT 1, s0
  /* U mode with MXR set */
  li t0, ST_MXR
  csrs mstatus, t0
  VM_UVA s0, u_code
  RUN_AT 0, s0
  li t0, ST_MXR | ST_SUM
  csrc mstatus, t0
  /* MPRV with MPP = S: M-mode loads and stores are translated */
  li t0, 0x1800
  csrc mstatus, t0
  li t0, (1 << 11) | ST_MPRV
  csrs mstatus, t0
  li t3, PG(3)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x3333, 60
  sd t4, 8(t3)
  FAULT CAUSE_LOAD_PAGE, PG(0), 3, 61, ld t4, 0(s1)
  /* mret left MPP = U with MPRV set: U pages work, S pages fault. The expectation is armed
     with MPRV clear (wk_exp is on an S page). */
  li t0, ST_MPRV | 0x1800
  csrc mstatus, t0
  li s1, PG(3)+16
  EXPECT_FAULT CAUSE_STORE_PAGE, .Lmprv_u_done, 3, s1
  li t0, ST_MPRV
  csrs mstatus, t0
  li t3, PG(0)
  ld t4, 0(t3)
  sd t4, 0(s1)
  li t0, ST_MPRV
  csrc mstatus, t0
  li a0, 62
  j wk_fail
.Lmprv_u_done:
  li t0, ST_MPRV | 0x1800
  csrc mstatus, t0
  li t3, PA_PG + 3*4096 + 8
  ld t4, 0(t3)
  CHECK_EQ t4, 0x3333, 63
  /* load page fault delegated to S */
  li t0, 1 << CAUSE_LOAD_PAGE
  csrw medeleg, t0
  la s0, s_deleg
  RUN_AT 1, s0
  csrw medeleg, zero
  csrw satp, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

s_code:
  FAULT CAUSE_LOAD_PAGE, PG(0), 1, 20, ld t4, 0(s1)
  FAULT CAUSE_STORE_PAGE, PG(0)+8, 1, 21, sd t4, 0(s1)
  li t0, ST_SUM
  csrs sstatus, t0
  li t3, PG(0)
  sd t3, 0(t3)
  ld t4, 0(t3)
  CHECK_REG t3, t4, 22
  FAULT CAUSE_FETCH_PAGE, PG(4), 1, 23, jalr s1
  FAULT CAUSE_LOAD_PAGE, PG(1), 1, 24, ld t4, 0(s1)
  li t0, ST_MXR
  csrs sstatus, t0
  li t3, PG(1)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x1111, 25
  FAULT CAUSE_STORE_PAGE, PG(1), 1, 26, sd t4, 0(s1)
  li t0, ST_MXR
  csrc sstatus, t0
  FAULT CAUSE_LOAD_PAGE, PG(1)+8, 1, 27, ld t4, 0(s1)
  VM_RET 1

u_code:
  li t3, PG(2)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x2222, 40
  li t3, PG(0)
  ld t4, 0(t3)
  FAULT CAUSE_LOAD_PAGE, PG(3), 0, 41, ld t4, 0(s1)
  VM_RET 0

s_deleg:
  FAULT CAUSE_LOAD_PAGE, PG(5)+0x18, 1, 50, ld t4, 0(s1)
  VM_RET 1

  VM_TABLES
