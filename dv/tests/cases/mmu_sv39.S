/* Sv39 translation in S and U mode with 1 GiB, 2 MiB and 4 KiB pages: S-mode code runs from
 * the 1 GiB identity mapping, loads through a 2 MiB leaf and through eight scrambled 4 KiB
 * pages, stores through a 4 KiB page and calls code on a 4 KiB page; U-mode code runs from
 * the U alias GiB and loads and stores a U page. M mode checks every value through the
 * physical addresses. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_2M 0x80400000
#define PA_4K 0x80600000
#define VA_2M 0x00400000

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  VM_BASE_MAP vm_root
  VM_SET_PA vm_l1, 2, PA_2M, PTE_LEAF|PTE_R|PTE_W
  /* 4 KiB page i (VA 0x20_0000 + i * 4 KiB) maps physical page 7 - i of PA_4K. */
  .set i, 0
  .rept 8
  VM_SET_PA vm_l0, i, (PA_4K+(7-i)*4096), PTE_LEAF|PTE_R|PTE_W
  .set i, i+1
  .endr
  /* Page 8: a U page; page 9: the code page of code_4k, execute only. */
  VM_SET_PA vm_l0, 8, (PA_4K+8*4096), PTE_LEAF|PTE_R|PTE_W|PTE_U
  la t3, code_4k
  VM_SET vm_l0, 9, t3, PTE_LEAF|PTE_X
  /* Values through the physical addresses (M mode, Bare). */
  li t3, PA_2M + 0x1F8
  li t4, 0x2222
  sd t4, 0(t3)
  .set i, 0
  .rept 8
  li t3, PA_4K+(7-i)*4096+8*i
  li t4, 0x4000+i
  sd t4, 0(t3)
  .set i, i+1
  .endr
  li t3, PA_4K + 8*4096 + 0x40
  li t4, 0x5555
  sd t4, 0(t3)
  VM_ON vm_root, 1
  /* S mode */
  la s0, s_code
  RUN_AT 1, s0
  /* U mode, at the U alias of u_code */
  VM_UVA s0, u_code
  RUN_AT 0, s0
  /* The stores of S and U mode, seen through the physical addresses. */
  li t3, PA_4K + 4*4096 + 0x80
  ld t4, 0(t3)
  CHECK_EQ t4, 0xABCD, 12
  li t3, PA_4K + 8*4096 + 0x48
  ld t4, 0(t3)
  CHECK_EQ t4, 0x5556, 13
  la t3, s_result
  ld t4, 0(t3)
  CHECK_EQ t4, 0x77, 14
  csrw satp, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* S mode, translated */
s_code:
  li t3, VA_2M + 0x1F8
  ld t4, 0(t3)
  CHECK_EQ t4, 0x2222, 20
  .set i, 0
  .rept 8
  li t3, VM_4K_BASE+i*4096+8*i
  ld t4, 0(t3)
  CHECK_EQ t4, 0x4000+i, 21+i
  .set i, i+1
  .endr
  /* store through 4 KiB page 3 (physical page 4) */
  li t3, VM_4K_BASE + 3*4096 + 0x80
  li t4, 0xABCD
  sd t4, 0(t3)
  /* code on a 4 KiB page: call its VA */
  la t3, code_4k
  li t4, 0xFFF
  and t3, t3, t4
  li t4, VM_4K_BASE + 9*4096
  add t3, t3, t4
  jalr t3
  la t3, s_result
  sd a1, 0(t3)
  VM_RET 1

/* U mode, at the U alias */
u_code:
  li t3, VM_4K_BASE + 8*4096 + 0x40
  ld t4, 0(t3)
  CHECK_EQ t4, 0x5555, 40
  addi t4, t4, 1
  sd t4, 8(t3)
  la t3, u_word
  ld t4, 0(t3)
  CHECK_EQ t4, 0x600D, 41
  VM_RET 0

  .balign 4096
code_4k:
  li a1, 0x77
  ret

  .data
  .balign 8
u_word:
  .dword 0x600D
s_result:
  .dword 0

  VM_TABLES
