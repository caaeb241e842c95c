/* Page-table stores made visible by sfence.vma alone: the walkers read PTEs through the D-cache,
 * so a PTE stored immediately before an sfence.vma (its line dirty in the cache, the store
 * perhaps still draining from the store queue when the fence issues) is used by the access
 * right after it. One virtual page is remapped to eight data pages in turn (full fences and
 * fences by address), a store goes through each new mapping at once, a virtual code page is
 * remapped between two code pages and called, and a 2 MiB leaf replaces a pointer. Last, the
 * leaf table is written through a virtual alias whose bit 12 differs from its physical address
 * (the edge D-cache then holds the PTE line in the other synonym set, where the walker's probe
 * finds it on its second try), and the remapped page is used at once. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_PG 0x80600000
#define PG(i) (VM_4K_BASE + (i) * 4096)

/* VA page 0 -> data page i, fenced with form (0 full, 1 by address), then load and check */
.macro REMAP i, form, code
  VM_SET_PA vm_l0, 0, (PA_PG + (\i) * 4096), PTE_LEAF|PTE_R|PTE_W
  li t3, PG(0)
  .if \form
  sfence.vma t3, zero
  .else
  sfence.vma
  .endif
  ld t4, 0(t3)
  CHECK_EQ t4, (0x100 + (\i)), \code
  /* a store through the new mapping lands in data page i */
  li t4, (0x700 + (\i))
  sd t4, 8(t3)
  li t5, (PA_PG + (\i) * 4096)
  ld t4, 8(t5)
  CHECK_EQ t4, (0x700 + (\i)), (\code + 100)
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t3, PA_PG
  li t4, 0x100
  li t5, 8
1:
  sd t4, 0(t3)
  li t0, 4096
  add t3, t3, t0
  addi t4, t4, 1
  addi t5, t5, -1
  bnez t5, 1b
  /* 2 MiB data region at PA 0x80800000 */
  li t3, 0x80800000
  li t4, 0x2222
  sd t4, 0x100(t3)
  VM_BASE_MAP vm_root
  VM_SET_PA vm_l0, 0, PA_PG, PTE_LEAF|PTE_R|PTE_W
  la t3, x_one
  VM_SET vm_l0, 1, t3, PTE_LEAF|PTE_X
  /* page 2 or 3, whichever has VA[12] unlike the PA of vm_l0: vm_l0 itself, read/write */
  la t3, vm_l0
  srli t4, t3, 12
  andi t4, t4, 1
  xori t4, t4, 1
  addi t4, t4, 2
  slli t4, t4, 3
  la t0, vm_l0
  add t0, t0, t4
  srli t1, t3, 2
  ori t1, t1, PTE_LEAF|PTE_R|PTE_W
  sd t1, 0(t0)
  VM_ON vm_root, 1
  la s0, s_code
  RUN_AT 1, s0
  csrw satp, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

s_code:
  li t3, PG(0)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x100, 10
  REMAP 1, 0, 11
  REMAP 2, 1, 12
  REMAP 3, 0, 13
  REMAP 4, 1, 14
  REMAP 5, 0, 15
  REMAP 6, 1, 16
  REMAP 7, 0, 17
  REMAP 0, 1, 18
  /* a code page remapped between two code pages */
  li t3, PG(1)
  jalr t3
  CHECK_EQ a1, 1, 20
  la t3, x_two
  VM_SET vm_l0, 1, t3, PTE_LEAF|PTE_X
  li t3, PG(1)
  sfence.vma t3, zero
  jalr t3
  CHECK_EQ a1, 2, 21
  la t3, x_one
  VM_SET vm_l0, 1, t3, PTE_LEAF|PTE_X
  sfence.vma
  li t3, PG(1)
  jalr t3
  CHECK_EQ a1, 1, 22
  /* 2 MiB index 2 (VA 0x400000): a leaf stored over an invalid entry, used at once */
  li t3, 0x80800000
  VM_SET vm_l1, 2, t3, PTE_LEAF|PTE_R|PTE_W
  sfence.vma
  li t3, 0x400000
  ld t4, 0x100(t3)
  CHECK_EQ t4, 0x2222, 23
  /* s2 = the alias VA of vm_l0 (page 2 or 3 of the 4 KiB range) */
  la t3, vm_l0
  srli t4, t3, 12
  andi t4, t4, 1
  xori t4, t4, 1
  addi t4, t4, 2
  slli t4, t4, 12
  li s2, VM_4K_BASE
  add s2, s2, t4
  /* through the alias: VA page 0 -> data page 5, fenced, used at once */
  li t3, PA_PG + 5 * 4096
  srli t1, t3, 2
  ori t1, t1, PTE_LEAF|PTE_R|PTE_W
  sd t1, 0(s2)
  li t3, PG(0)
  sfence.vma t3, zero
  ld t4, 0(t3)
  CHECK_EQ t4, 0x105, 24
  /* again, data page 6, and a store through the new mapping */
  li t3, PA_PG + 6 * 4096
  srli t1, t3, 2
  ori t1, t1, PTE_LEAF|PTE_R|PTE_W
  sd t1, 0(s2)
  sfence.vma
  li t3, PG(0)
  li t4, 0x906
  sd t4, 16(t3)
  ld t4, 0(t3)
  CHECK_EQ t4, 0x106, 25
  li t5, PA_PG + 6 * 4096
  ld t4, 16(t5)
  CHECK_EQ t4, 0x906, 26
  VM_RET 1

  /* two code pages */
  .balign 4096
x_one:
  li a1, 1
  ret
  .balign 4096
x_two:
  li a1, 2
  ret
  .balign 4096

  VM_TABLES
