/* TLB thrashing under Sv39: S-mode code loads from 48 virtual pages (aliases of 8 physical
 * pages) and calls code through 40 virtual pages (aliases of one code page), four rounds, so
 * that both TLBs and the L2 TLB miss on most accesses and instruction and data walks overlap.
 * In the last round every step also executes sfence.vma: the loads and fetches after it start
 * walks before it commits, and those walks are in flight when the fence advances the
 * generation. The sum of the loaded values and the call count are checked. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_DATA 0x80600000
#define N_DATA 48
#define N_CODE 40
#define CODE_IDX 64
#define ROUNDS 4

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  VM_BASE_MAP vm_root
  /* physical data page p holds p + 1 */
  .set p, 0
  .rept 8
  li t3, PA_DATA+p*4096
  li t4, p+1
  sd t4, 0(t3)
  .set p, p+1
  .endr
  .set i, 0
  .rept N_DATA
  VM_SET_PA vm_l0, i, (PA_DATA+(i&7)*4096), PTE_LEAF|PTE_R
  .set i, i+1
  .endr
  la t3, code_page
  .set i, 0
  .rept N_CODE
  VM_SET vm_l0, (CODE_IDX+i), t3, PTE_LEAF|PTE_X
  .set i, i+1
  .endr
  VM_ON vm_root, 7
  la s0, s_code
  RUN_AT 1, s0
  li t0, 6*36*ROUNDS
  CHECK_REG a2, t0, 10
  li t0, N_DATA*ROUNDS
  CHECK_REG a3, t0, 11
  csrw satp, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

s_code:
  li a2, 0
  li a3, 0
  li s2, ROUNDS
1:
  li s3, 0
  li s4, VM_4K_BASE
  li s5, 0
2:
  /* load through data page s3, call through code page s5 */
  ld t4, 0(s4)
  add a2, a2, t4
  li t3, VM_4K_BASE + CODE_IDX*4096
  slli t4, s5, 12
  add t3, t3, t4
  jalr t3
  li t4, 4096
  add s4, s4, t4
  addi s3, s3, 1
  addi s5, s5, 1
  li t4, 1
  bne s2, t4, 4f
  sfence.vma
4:
  li t4, N_CODE
  bne s5, t4, 3f
  li s5, 0
3:
  li t4, N_DATA
  bne s3, t4, 2b
  addi s2, s2, -1
  bnez s2, 1b
  VM_RET 1

  .balign 4096
code_page:
  addi a3, a3, 1
  ret

  VM_TABLES
