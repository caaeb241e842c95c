/* Sv39 page-table helpers of the MMU test programs (assembly; include after wk_test.h).
 *
 * The program owns three 4 KiB-aligned tables in .bss: vm_root (level 2), vm_l1 (level 1)
 * and vm_l0 (level 0), plus a second root vm_root2 for a second address space. The usual
 * layout (VM_BASE_MAP):
 *   VA 0x8000_0000, 1 GiB: identity, S-mode RWX (code, data, handlers, page tables);
 *   VA 0x4000_0000, 1 GiB: the same physical GiB with U set (U-mode code and data through
 *                    the alias VM_UVA(label) = label - 0x4000_0000);
 *   VA 0x0000_0000, 1 GiB: vm_l1 (2 MiB leaves and, at 2 MiB index 1, vm_l0 for 4 KiB pages).
 * A PTE is (PA >> 12) << 10 | flags, which is PA >> 2 | flags for a page-aligned PA.
 * Macros use t0 to t2 unless stated; they never touch a0 or t5/t6 across calls of the checks.
 */
#ifndef WK_VM_H
#define WK_VM_H

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_RWX (PTE_R | PTE_W | PTE_X)
#define PTE_LEAF (PTE_V | PTE_A | PTE_D)

#define SATP_SV39 (8 << 60)
#define ST_MPRV (1 << 17)
#define ST_SUM (1 << 18)
#define ST_MXR (1 << 19)

#define CAUSE_FETCH_PAGE 12
#define CAUSE_LOAD_PAGE 13
#define CAUSE_STORE_PAGE 15

#define VM_UALIAS 0x40000000
/* 4 KiB pages of vm_l0 start at this VA; 2 MiB leaves of vm_l1 at index i map VA i << 21 */
#define VM_4K_BASE 0x00200000

#ifdef __ASSEMBLER__

/* table[idx] = pa_reg >> 2 | flags (pa_reg page aligned). */
.macro VM_SET table, idx, pa_reg, flags
  la t0, \table
  li t1, (\idx) * 8
  add t0, t0, t1
  srli t1, \pa_reg, 2
  li t2, \flags
  or t1, t1, t2
  sd t1, 0(t0)
.endm

/* table[idx] = a leaf for the physical address imm (page aligned). */
.macro VM_SET_PA table, idx, pa, flags
  li t2, \pa
  srli t1, t2, 2
  li t2, \flags
  or t1, t1, t2
  la t0, \table
  li t2, (\idx) * 8
  add t0, t0, t2
  sd t1, 0(t0)
.endm

/* table[idx] = a pointer to the table next. */
.macro VM_PTR table, idx, next
  la t0, \table
  li t1, (\idx) * 8
  add t0, t0, t1
  la t1, \next
  srli t1, t1, 2
  ori t1, t1, PTE_V
  sd t1, 0(t0)
.endm

/* table[idx] = 0 */
.macro VM_CLR table, idx
  la t0, \table
  li t1, (\idx) * 8
  add t0, t0, t1
  sd zero, 0(t0)
.endm

/* The base layout in vm_root: identity GiB 2 (S), U alias GiB 1, vm_l1 at GiB 0 with vm_l0 at
 * 2 MiB index 1. */
.macro VM_BASE_MAP root
  VM_SET_PA \root, 2, 0x80000000, PTE_LEAF | PTE_RWX
  VM_SET_PA \root, 1, 0x80000000, PTE_LEAF | PTE_RWX | PTE_U
  VM_PTR \root, 0, vm_l1
  VM_PTR vm_l1, 1, vm_l0
.endm

/* satp = Sv39, asid, root; then sfence.vma (the stored tables become visible to the walk). */
.macro VM_ON root, asid
  la t0, \root
  srli t0, t0, 12
  li t1, SATP_SV39 | ((\asid) << 44)
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
.endm

/* Register reg = the U alias of label. */
.macro VM_UVA reg, label
  la \reg, \label
  li t0, VM_UALIAS
  sub \reg, \reg, t0
.endm

/* Arms a trap with any EPC: cause, resume label, resume privilege (3 M, 1 S, 0 U), xtval. */
.macro EXPECT_FAULT cause, resume, priv, tval_reg
  la t6, wk_exp
  li t5, \cause
  sd t5, EXP_CAUSE(t6)
  li t5, EXP_ANY
  sd t5, EXP_EPC(t6)
  la t5, \resume
  sd t5, EXP_RESUME(t6)
  sd \tval_reg, EXP_TVAL(t6)
  li t5, 1
  sd t5, EXP_TVAL_CHECK(t6)
  li t5, \priv
  sd t5, EXP_PRIV(t6)
.endm

/* Runs the code at VA va_reg in privilege priv (1 S, 0 U); that code ends with VM_RET, which
 * returns to M at the label after this macro. Uses t0, t5, t6. */
.macro RUN_AT priv, va_reg
  la t6, vm_back
  la t5, .Lra_back\@
  sd t5, 0(t6)
  li t6, 0x1800
  csrc mstatus, t6
  li t6, (\priv << 11)
  csrs mstatus, t6
  csrw mepc, \va_reg
  mret
.Lra_back\@:
.endm

/* End of code run by RUN_AT in privilege priv: ecall back to M. Uses t5, t6. */
.macro VM_RET priv
  la t6, wk_exp
  li t5, (8 + \priv)
  sd t5, EXP_CAUSE(t6)
  li t5, EXP_ANY
  sd t5, EXP_EPC(t6)
  la t5, vm_back
  ld t5, 0(t5)
  sd t5, EXP_RESUME(t6)
  sd zero, EXP_TVAL_CHECK(t6)
  li t5, 3
  sd t5, EXP_PRIV(t6)
  ecall
.endm

/* The page tables and the return slot of RUN_AT (in .bss). */
.macro VM_TABLES
  .bss
  .balign 8
vm_back:
  .space 8
  .balign 4096
vm_root:
  .space 4096
vm_root2:
  .space 4096
vm_l1:
  .space 4096
vm_l0:
  .space 4096
.endm

#endif
#endif
